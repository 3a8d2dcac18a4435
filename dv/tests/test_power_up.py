# Power-up tests

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))

from ctrl_bench import CtrlBench, message  # noqa: E402
from rx_bench import BenchError, m  # noqa: E402
from test_reset import check_ready_log  # noqa: E402


@cocotb.test()
async def power_up_one_cycle_reset(dut):
    """rst high for one cycle from power-up, checkers on from the next; a register access and a trigger
    in the first cycle after it get the stated outcome, a session opens and orders run, and the same
    holds after a one-cycle reset in mid-traffic."""
    bench = CtrlBench(dut, seed=46)
    bench.record_ready = True
    (write, read), (trigger,) = await bench.power_up(
        requests=[("write", m.REG_LOCAL_IP, 0x0A0A0A0A), ("read", m.REG_BG_CAP, 0)], triggers=[(0, 0)])
    first = bench.reset_end
    results = await bench.wait_results(1, timeout=50)
    await write["event"].wait()
    await read["event"].wait()
    await bench.cycles(4)
    check_ready_log(bench, first)

    # Register access: taken from the second cycle, with reset values
    dut._log.info("reset ends at cycle %d: aw %s w %s b %s ar %s r %s, trigger %d", first, write.get("aw_cycle"),
                  write.get("w_cycle"), write.get("b_cycle"), read.get("ar_cycle"), read.get("r_cycle"),
                  trigger.cycle)
    if min(write["aw_cycle"], write["w_cycle"], read["ar_cycle"]) != first + 1:
        raise BenchError("a register request was not taken in the second cycle after reset")
    if write["resp"] != m.OKAY or read["resp"] != m.OKAY:
        raise BenchError(f"responses {write['resp']} and {read['resp']}")
    if read["data"] != m.BG_CAP_RESET:
        raise BenchError(f"BG_CAP read 0x{read['data']:08x} right after reset")
    bench.model.write(m.REG_LOCAL_IP, 0x0A0A0A0A)
    await bench.expect_read(m.REG_LOCAL_IP, "written right after reset")

    # Trigger: taken in the second cycle and refused, because every session is CLOSED after reset
    result = results[0]
    dut._log.info("trigger result code %d session %d in cycle %d", result.code, result.session, result.cycle)
    if trigger.cycle != first + 1:
        raise BenchError(f"trigger handshake in cycle {trigger.cycle}, expected {first + 1}")
    if result.code != m.REFUSED_STATE or result.session != 0 or result.cycle != trigger.cycle + 3:
        raise BenchError(f"result {result.key()} in cycle {result.cycle}, expected REFUSED_STATE in cycle "
                         f"{trigger.cycle + 3}")

    # Open a session, send orders and read the block back
    await bench.prepare()
    await bench.open_session(0, peer_window=6000)
    await bench.load_template(0, 2, message(120, 1))
    for _ in range(3):
        await bench.run_order(0, 2)
    await bench.run_unfinished_order(0, 2, "abort")
    await bench.peer_send(0, m.ACK, note="acknowledge the orders")
    await bench.check_session(0)
    await bench.check_counters(0, "after the orders")
    await bench.check_drop_counts("after the orders")
    await bench.check_status((0,), "after the orders")

    # Reset for one cycle while an order streams, with a register access and a trigger queued for the
    # first cycle after it
    bench.trigger(0, 2, decisions={40: "commit"})
    await bench.wait_until(lambda: bench.tx.current is not None and bench.tx.current.beats > 8, 200,
                           "the order to stream")
    bench.ready_log.clear()
    bench.result_cursor = len(bench.results)
    bench.begin_reset(1)
    await RisingEdge(dut.clk)
    trigger = bench.trigger(0, 2)
    write = bench.raw_request("write", m.REG_BG_CAP, 200)
    read = bench.raw_request("read", m.SESSION_BASE)
    await bench.wait_reset_end()
    first = bench.reset_end
    results = await bench.wait_results(1, timeout=50)
    await write["event"].wait()
    await read["event"].wait()
    await bench.cycles(4)
    check_ready_log(bench, first)
    result = results[0]
    dut._log.info("one-cycle reset ends at cycle %d: aw %d ar %d, trigger %d, result code %d in cycle %d", first,
                  write["aw_cycle"], read["ar_cycle"], trigger.cycle, result.code, result.cycle)
    cut = [f for f in bench.tx.frames if f.during_reset]
    if len(cut) != 1 or cut[0].status != "underrun":
        raise BenchError(f"order frame not cut by the reset: {[(f.status, f.beats) for f in bench.tx.frames]}")
    if min(write["aw_cycle"], write["w_cycle"], read["ar_cycle"]) != first + 1:
        raise BenchError("a register request was not taken in the second cycle after the one-cycle reset")
    if write["resp"] != m.OKAY or read["resp"] != m.OKAY or read["data"] & 0xF != m.CLOSED:
        raise BenchError(f"responses {write['resp']} and {read['resp']}, session 0 state 0x{read['data']:x}")
    if trigger.cycle != first + 1 or result.code != m.REFUSED_STATE or result.cycle != first + 4 or \
            result.session != 0 or result.length != 120:
        raise BenchError(f"trigger in cycle {trigger.cycle} gave {result.key()} in cycle {result.cycle}, "
                         f"expected REFUSED_STATE for 120 bytes in cycle {first + 4}")
    bench.model.write(m.REG_BG_CAP, 200)
    await bench.expect_read(m.REG_BG_CAP, "written right after the one-cycle reset")
    await bench.expect_read(m.DESC_BASE + 8 * 2 + 4, "descriptor valid cleared")
    seed = next((arg.split("+")[-1] for arg in cocotb.plusargs if arg.startswith("verilator+seed+")), "1")
    bench.finish(f"power_up_{seed}")
