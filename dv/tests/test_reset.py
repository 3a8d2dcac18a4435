# Reset tests

import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))

from ctrl_bench import CtrlBench  # noqa: E402
from rx_bench import Bench, BenchError, m  # noqa: E402


def message(length, salt=0):
    return bytes((i * 5 + salt) & 0xFF for i in range(length))


def check_ready_log(bench, first_after):
    """Check that readies are low in reset and in the first cycle after it, and rx tready high after."""
    for cycle, entry in sorted(bench.ready_log.items()):
        if cycle == min(bench.ready_log):
            continue
        if entry["rst"] and (entry["trig"] or entry["rx"] or entry["aw"] or entry["w"] or entry["ar"]):
            raise BenchError(f"cycle {cycle}: a ready is high during reset: {entry}")
        if entry["rst"] and cycle > min(bench.ready_log) and \
                (entry["tx_valid"] or entry["host_valid"] or entry["result_valid"]):
            previous = bench.ready_log.get(cycle - 1, {})
            if previous.get("rst"):
                raise BenchError(f"cycle {cycle}: an output is valid in the second cycle of reset: {entry}")
    entry = bench.ready_log[first_after]
    if entry["trig"] or entry["rx"] or entry["aw"] or entry["w"] or entry["ar"]:
        raise BenchError(f"cycle {first_after}: a ready is high in the first cycle after reset: {entry}")
    entry = bench.ready_log[first_after + 1]
    if not entry["rx"]:
        raise BenchError(f"cycle {first_after + 1}: s_axis_rx_tready low in the second cycle after reset")


@cocotb.test()
async def test_reset_alone(dut):
    """Reset from random initial state, then again from idle; readies follow the reset rule."""
    bench = Bench(dut, seed=41)
    bench.record_ready = True
    await bench.start(reset_cycles=4)
    first = bench.reset_end
    await bench.cycles(4)
    check_ready_log(bench, first)
    if not bench.ready_log[first + 1]["trig"]:
        raise BenchError("s_trig_ready low in the second cycle after reset with no order open")
    dut._log.info("readies low in reset and in cycle %d, high from cycle %d", first, first + 1)

    # Reset again from idle
    await bench.configure()
    bench.ready_log.clear()
    await bench.reset(1)
    first = bench.reset_end
    await bench.cycles(4)
    check_ready_log(bench, first)
    for addr in (m.REG_ID, m.REG_BUILD, m.REG_LOCAL_MAC_LO, m.REG_LOCAL_IP, m.REG_BG_CAP,
                 m.REG_FIELD_DROPS, m.REG_COMMAND_STATUS):
        await bench.expect_read(addr, "after a one-cycle reset")
    await bench.settle(quiet=100)
    if bench.tx.frames or bench.results or bench.host_packets:
        raise BenchError("the block sent something after reset")
    bench.finish()


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset while an order streams, a host packet waits and a frame arrives."""
    bench = Bench(dut, seed=42)
    bench.record_ready = True
    await bench.start()
    await bench.configure()
    await bench.write_checked(m.REG_DELACK_TIME, 0)
    peer, _ = await bench.open_session(0, peer_window=6000)
    await bench.load_template(0, 2, message(200, 1))
    template_word = bench.model.read(m.TEMPLATE_BASE + 256 * 2 + 4)[1]

    # Stall a host packet
    bench.host_stall = True
    await bench.peer_send(0, m.ACK, payload=message(400, 3), check=False, note="stalled")
    await bench.settle()
    bench.host_stall = False
    await bench.wait_until(lambda: bench.host_current is not None, 200, "a host packet to start")
    bench.host_stall = True

    # Reset mid-order and mid-frame
    bench.trigger(0, 2, decisions={40: "commit"})
    await bench.wait_until(lambda: bench.tx.current is not None and bench.tx.current.beats > 8, 200,
                           "the order to stream")
    bench.rx.send(bench.peer_frame(0, m.ACK, payload=message(300, 4)), gap=0)
    await bench.wait_until(lambda: bench.rx.current is not None and bench.rx.offset > 40, 200,
                           "the receive frame to start")
    reset_cycle = bench.cycle + 1
    await bench.reset(6)
    first = bench.reset_end
    bench.host_stall = False
    await bench.settle(quiet=150)

    # Check the cut frame
    cut = [f for f in bench.tx.frames if f.during_reset]
    if len(cut) != 1 or cut[0].status != "underrun":
        raise BenchError(f"order frame was not cut by reset: {[(f.status, f.beats) for f in bench.tx.frames]}")
    dut._log.info("order frame cut after %d beats at cycle %d", cut[0].beats, cut[0].end_cycle)
    late = [f for f in bench.tx.frames if f.start_cycle >= reset_cycle]
    if late:
        raise BenchError(f"{len(late)} frame(s) sent after reset")
    if any(r.cycle > reset_cycle for r in bench.results):
        raise BenchError(f"results after reset: {[(r.cycle, r.key()) for r in bench.results if r.cycle > reset_cycle]}")
    if any(p.end_cycle >= reset_cycle for p in bench.host_packets):
        raise BenchError("a host packet completed after reset")
    check_ready_log(bench, first)
    await bench.expect_read(m.SESSION_BASE, "session 0 CLOSED")
    await bench.expect_read(m.DESC_BASE + 8 * 2 + 4, "descriptor valid cleared")
    await bench.expect_read(m.DESC_BASE + 8 * 2, "descriptor fields kept")
    value = (await bench.read(m.TEMPLATE_BASE + 256 * 2 + 4))[1]
    if value != template_word:
        raise BenchError(f"template word changed by reset: 0x{value:08x}")
    await bench.expect_read(m.REG_LOCAL_IP, "LOCAL_IP back to zero")
    dut._log.info("sessions CLOSED, valid bits cleared, memories kept")

    # Reopen and receive
    await bench.configure()
    await bench.write_checked(m.REG_DELACK_TIME, 0)
    bench.frame_cursor = len(bench.tx.passed())
    bench.host_cursor = len(bench.host_packets)
    bench.result_cursor = len(bench.results)
    peer, _ = await bench.open_session(0, isn=77, peer_window=6000)
    await bench.peer_send(0, m.ACK, payload=b"after reset", note="after reset")
    bench.finish()


@cocotb.test()
async def test_access_first_cycle_after_reset(dut):
    """Requests on every port from the first cycle after reset get the stated outcome."""
    bench = Bench(dut, seed=43)
    bench.record_ready = True
    await bench.start(raw_axil=True)
    await bench.write_checked(m.DESC_BASE, m.descriptor_word(77))
    await bench.write_checked(m.REG_BG_CAP, 100)

    # Queue requests during reset
    bench.begin_reset(5)
    await RisingEdge(dut.clk)
    bench.trigger(0, 0)
    write = bench.raw_request("write", m.REG_LOCAL_IP, 0x0A0A0A0A)
    read = bench.raw_request("read", m.REG_BG_CAP)
    frame = m.build_frame(0, 1, 2, 3, 4, 5, 6, 7, m.ACK, 8, b"junk")
    sent = bench.rx.send(frame, gap=0)
    await bench.wait_reset_end()
    first = bench.reset_end
    results = await bench.wait_results(1, timeout=50)
    await write["event"].wait()
    await read["event"].wait()
    await bench.cycles(4)
    check_ready_log(bench, first)

    # Check the first handshakes
    dut._log.info("reset ends at cycle %d: aw %s w %s b %s ar %s r %s, rx frame %s to %s", first,
                  write.get("aw_cycle"), write.get("w_cycle"), write.get("b_cycle"),
                  read.get("ar_cycle"), read.get("r_cycle"), sent and sent.start_cycle,
                  sent and sent.end_cycle)
    if write["aw_cycle"] <= first or write["w_cycle"] <= first or read["ar_cycle"] <= first:
        raise BenchError("an AXI4-Lite request was accepted in the first cycle after reset")
    if write["resp"] != m.OKAY or read["resp"] != m.OKAY:
        raise BenchError(f"responses {write['resp']} and {read['resp']}")
    if read["data"] != m.BG_CAP_RESET:
        raise BenchError(f"BG_CAP read 0x{read['data']:08x} right after reset")
    bench.model.write(m.REG_LOCAL_IP, 0x0A0A0A0A)
    await bench.expect_read(m.REG_LOCAL_IP, "written right after reset")

    # The trigger is taken from the second cycle after reset.
    result = results[0]
    dut._log.info("trigger result %s at cycle %d", result.key(), result.cycle)
    if result.code != m.REFUSED_STATE or result.session != 0 or result.length != 77:
        raise BenchError(f"result {result.key()}, expected REFUSED_STATE for length 77")
    if result.cycle != first + 1 + 3:
        raise BenchError(f"refusal in cycle {result.cycle}, expected {first + 4} "
                         "(handshake in the second cycle after reset, result in its cycle 3)")
    if sent.start_cycle != first:
        raise BenchError("receive frame was not presented from the first cycle after reset")

    # Count strobes after reset only
    bench.begin_reset(4)
    for offset in range(1, 5):
        bench.strobes[bench.cycle + offset] = {"field": (60, 1), "decision": "commit"}
    await bench.wait_reset_end()
    bench.strobes[bench.cycle + 1] = {"field": (60, 1), "decision": "abort"}
    await bench.cycles(10)
    bench.model.drop_field()
    bench.model.drop_decision()
    await bench.expect_read(m.REG_FIELD_DROPS, "field in the second cycle after reset")
    await bench.expect_read(m.REG_DECISION_DROPS, "decision in the second cycle after reset")
    bench.finish()


@cocotb.test()
async def test_reset_keeps_counters_and_clears_status(dut):
    """Reset in mid-traffic clears status, enables and irq but keeps the session counters."""
    bench = CtrlBench(dut, seed=44)
    bench.record_ready = True
    await bench.start()
    await bench.prepare()
    await bench.write_checked(m.REG_ERROR_ENABLE, m.ERROR_MASK)
    await bench.open_session(0, peer_window=6000)
    await bench.load_template(0, 2, message(200, 6))
    await bench.run_order(0, 2)
    await bench.peer_send(0, m.ACK | m.PSH, payload=message(100, 7), note="data")
    bench.peers[0].seq = m.seq_add(bench.peers[0].seq, 100)
    bench.strobes[bench.cycle + 3] = {"decision": "commit"}
    bench.model.drop_decision()
    await bench.cycles(10)
    await bench.check_status((0,), "before reset")
    await bench.check_counters(0, "before reset")

    # Reset mid-order and mid-frame
    bench.trigger(0, 2, decisions={40: "commit"})
    await bench.wait_until(lambda: bench.tx.current is not None and bench.tx.current.beats > 8, 200,
                           "the order to stream")
    bench.rx.send(bench.peer_frame(0, m.ACK, payload=message(300, 8)), gap=0)
    await bench.wait_until(lambda: bench.rx.current is not None and bench.rx.offset > 40, 200,
                           "the receive frame to start")
    start = bench.cycle + 1
    await bench.reset(6)
    first = bench.reset_end
    await bench.cycles(4)
    high = [c for c in range(start + 1, first + 2) if bench.irq_log.get(c)]
    if high:
        raise BenchError(f"irq high in cycles {high[:5]} of reset or just after it")
    dut._log.info("irq low from cycle %d, reset ended at %d", start + 1, first)

    # Check status and counters
    for addr in (m.REG_ERROR_STATUS, m.REG_ERROR_ENABLE, m.REG_EVENT_ENABLE, m.REG_IRQ_STATUS,
                 m.REG_FIELD_DROPS, m.REG_DECISION_DROPS, m.REG_DROP_COUNT + 4 * (m.DROP_TCP_CHECKSUM - 1)):
        await bench.expect_read(addr, "after reset")
    await bench.check_counters(0, "after reset")
    await bench.settle(quiet=100)
    if [f for f in bench.tx.frames if f.start_cycle > first]:
        raise BenchError("a frame left after reset")
    bench.finish()


@cocotb.test()
async def test_control_access_first_cycle_after_reset(dut):
    """A command and a counter read presented in the first cycle after reset get the stated outcome."""
    bench = CtrlBench(dut, seed=45)
    bench.record_ready = True
    await bench.start(raw_axil=True)
    await bench.prepare()
    bench.trigger(0, 0)
    await bench.wait_results(1)
    bench.model.count_results([(m.REFUSED_STATE, 0, 0, 0)])
    await bench.cycles(20)

    # Queue a close and a read
    bench.begin_reset(5)
    await RisingEdge(dut.clk)
    write = bench.raw_request("write", m.REG_COMMAND, (m.CMD_CLOSE << 28) | 0)
    read = bench.raw_request("read", m.COUNTER_BASE + 4 * m.ORDERS_REFUSED)
    await bench.wait_reset_end()
    first = bench.reset_end
    await write["event"].wait()
    await read["event"].wait()
    await bench.cycles(4)
    check_ready_log(bench, first)
    dut._log.info("reset ends at cycle %d: command AW %d W %d B %d, counter AR %d R %d value %d", first,
                  write["aw_cycle"], write["w_cycle"], write["b_cycle"], read["ar_cycle"], read["r_cycle"],
                  read["data"])
    if min(write["aw_cycle"], write["w_cycle"], read["ar_cycle"]) <= first:
        raise BenchError("a register request was accepted in the first cycle after reset")
    if read["resp"] != m.OKAY or read["data"] != bench.model.counter(0, m.ORDERS_REFUSED):
        raise BenchError(f"ORDERS_REFUSED read {read['data']} ({read['resp']}) after reset,"
                         f" expected {bench.model.counter(0, m.ORDERS_REFUSED)}")
    expected = bench.model.command((m.CMD_CLOSE << 28) | 0)
    for _ in range(20):
        status = (await bench.read(m.REG_COMMAND_STATUS))[1]
        if not status & 1:
            break
    if write["resp"] != m.OKAY or (status >> 8) & 0xF != expected:
        raise BenchError(f"close after reset: response {write['resp']}, COMMAND_STATUS 0x{status:x},"
                         f" expected result {expected}")
    if any(bench.irq_log.get(c) for c in range(first - 4, bench.cycle)):
        raise BenchError("irq high around reset")
    bench.finish()
