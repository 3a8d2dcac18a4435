# Counter pipeline tests of coa_ctrl_counters alone

import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, RisingEdge

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv"))

from clock_reset import start_in_reset  # noqa: E402

COUNTER_BASE = 0x020000
ORDERS_LAUNCHED, ORDERS_COMMITTED, ORDERS_ABORTED, ORDERS_FORCED, ORDERS_REFUSED = range(5)
BYTES_COMMITTED, SEGMENTS_RETRANSMITTED, RTO_TIMEOUTS, FAST_RETRANSMITS = 5, 6, 7, 8
DUP_ACKS, SEGMENTS_RECEIVED, BYTES_DELIVERED, SEGMENTS_DROPPED = 9, 10, 11, 12
EXPIRE_RTX_GIVE_UP = 2

INPUTS = ["result_valid", "result_code", "result_session", "result_length", "result_order_forced", "field_drop",
          "decision_drop", "seg_valid", "seg_session", "seg_dup", "seg_delivered", "drop_valid",
          "drop_reason", "drop_session_valid", "drop_session", "rtx_sent_valid", "rtx_sent_session",
          "rtx_fast_valid", "rtx_fast_session", "rto_valid", "rto_session", "expire_valid",
          "expire_session", "expire_code", "note_valid", "note_session", "note_events",
          "note_last_error", "error_enable", "event_enable", "host_valid", "host_write", "host_addr",
          "host_wdata"]

# Fail a test that runs past 40,000 cycles
WATCHDOG = {"timeout_time": 40_000 * 3103, "timeout_unit": "ps"}


class Bench:
    """Drives the sources at falling edges and runs host accesses on the counter port."""

    def __init__(self, dut):
        self.dut = dut
        self.sessions = 1 << int(dut.SESSION_WIDTH.value)
        self.cycle = 0
        self.stimulus = []
        self.expect = {}

    async def start(self):
        dut = self.dut
        for name in INPUTS:
            getattr(dut, name).value = 0
        start_in_reset(dut)
        cocotb.start_soon(self.drive())
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst.value = 0
        await RisingEdge(dut.clk)

    async def drive(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            for name in INPUTS[:24]:
                getattr(dut, name).value = 0
            if self.stimulus:
                for name, value in self.stimulus.pop(0).items():
                    getattr(dut, name).value = value

    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def access(self, write, session, index, value=0):
        """One host access; returns the read data."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.host_valid.value = 1
        dut.host_write.value = write
        dut.host_addr.value = (COUNTER_BASE + 64 * session + 4 * index) >> 2
        dut.host_wdata.value = value & 0x3F
        for _ in range(2000):
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            if int(dut.host_done.value):
                # Hold the request through its answer
                data = int(dut.host_rdata.value)
                await RisingEdge(dut.clk)
                dut.host_valid.value = 0
                return data
        raise AssertionError("host access never answered")

    async def clear(self, session, index):
        await self.access(1, session, index)
        self.expect[(session, index)] = 0

    async def read(self, session, index):
        return await self.access(0, session, index)

    def add(self, session, index, amount=1):
        key = (session, index)
        self.expect[key] = (self.expect[key] + amount) & 0xFFFFFFFF


@cocotb.test(**WATCHDOG)
async def test_forwarding_distances(dut):
    """Increment one counter at every distance from 1 to 6 cycles and read it exactly."""
    bench = Bench(dut)
    await bench.start()
    session = bench.sessions - 1
    await bench.clear(session, ORDERS_REFUSED)
    for spacing in range(1, 7):
        for _ in range(12):
            bench.stimulus.append({"result_valid": 1, "result_code": 2, "result_session": session})
            bench.stimulus += [{}] * (spacing - 1)
            bench.add(session, ORDERS_REFUSED)
        await bench.idle(12 * spacing + 10)
        value = await bench.read(session, ORDERS_REFUSED)
        assert value == bench.expect[(session, ORDERS_REFUSED)], f"spacing {spacing}: {value}"
        dut._log.info("refusals %d cycles apart counted, total %d", spacing, value)


@cocotb.test(**WATCHDOG)
async def test_same_counter_two_sources(dut):
    """Count RTO expiries and give-ups of one session in the same and in consecutive cycles."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(3)
    for session in range(min(bench.sessions, 4)):
        await bench.clear(session, RTO_TIMEOUTS)
    for trial in range(20):
        session = rng.randrange(min(bench.sessions, 4))
        gap = rng.randint(0, 2)
        bench.stimulus.append({"rto_valid": 1, "rto_session": session})
        bench.stimulus += [{}] * gap
        bench.stimulus.append({"expire_valid": 1, "expire_session": session, "expire_code": EXPIRE_RTX_GIVE_UP,
                               "rto_valid": 1, "rto_session": (session + 1) % min(bench.sessions, 4)})
        bench.add(session, RTO_TIMEOUTS, 2)
        bench.add((session + 1) % min(bench.sessions, 4), RTO_TIMEOUTS)
        await bench.idle(gap + 12)
    for session in range(min(bench.sessions, 4)):
        value = await bench.read(session, RTO_TIMEOUTS)
        assert value == bench.expect[(session, RTO_TIMEOUTS)], f"session {session}: {value}"
    dut._log.info("RTO and give-up counts matched on %d sessions", min(bench.sessions, 4))


@cocotb.test(**WATCHDOG)
async def test_three_sources_consecutive(dut):
    """Results, segments and drops in consecutive cycles, several on one counter, then exact reads."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(4)
    session = 0
    indexes = [ORDERS_LAUNCHED, ORDERS_COMMITTED, BYTES_COMMITTED, SEGMENTS_RECEIVED, BYTES_DELIVERED, 12]
    for index in indexes:
        await bench.clear(session, index)
    for trial in range(30):
        length = rng.randint(1, 256)
        delivered = rng.randint(1, 1460)
        bench.stimulus += [
            {"result_valid": 1, "result_code": 0, "result_session": session, "result_length": length},
            {"seg_valid": 1, "seg_session": session, "seg_delivered": delivered},
            {"drop_valid": 1, "drop_reason": 10, "drop_session_valid": 1, "drop_session": session},
        ]
        bench.add(session, ORDERS_LAUNCHED)
        bench.add(session, ORDERS_COMMITTED)
        bench.add(session, BYTES_COMMITTED, length)
        bench.add(session, SEGMENTS_RECEIVED)
        bench.add(session, BYTES_DELIVERED, delivered)
        bench.add(session, 12)
        await bench.idle(rng.randint(3, 20))

        # Read before and after settling
        index = rng.choice(indexes)
        value = await bench.read(session, index)
        assert value <= bench.expect[(session, index)], f"read ahead of the events: {value}"
    await bench.idle(20)
    for index in indexes:
        value = await bench.read(session, index)
        assert value == bench.expect[(session, index)], f"counter {index}: {value}"
    dut._log.info("%d rounds of three sources counted", 30)


@cocotb.test(**WATCHDOG)
async def test_clear_then_count(dut):
    """Clear a counter while its increments are in the pipeline and count on from zero."""
    bench = Bench(dut)
    await bench.start()
    session = 1 % bench.sessions
    await bench.clear(session, SEGMENTS_RECEIVED)
    for trial in range(10):
        bench.stimulus += [{"seg_valid": 1, "seg_session": session}] * 3
        await bench.idle(1)
        await bench.clear(session, SEGMENTS_RECEIVED)
        bench.stimulus += [{"seg_valid": 1, "seg_session": session}, {}] * 2
        await bench.idle(12)
        value = await bench.read(session, SEGMENTS_RECEIVED)
        assert value == 2, f"trial {trial}: {value} after a clear and two segments"
    dut._log.info("clears checked")


@cocotb.test(**WATCHDOG)
async def test_aborted_exact_at_every_read(dut):
    """Two orders of one session end in every order of forced and plain aborts; read after each result."""
    bench = Bench(dut)
    await bench.start()
    session = bench.sessions - 1
    counters = [ORDERS_LAUNCHED, ORDERS_ABORTED, ORDERS_FORCED]
    for index in counters:
        await bench.clear(session, index)

    # List (code, order forced) in result order, with 9 for FORCED_RANGE and 1 for ABORTED
    cases = {
        "younger forced, older ends after it": [(9, 1), (1, 0), (1, 1)],
        "older forced, younger aborted plainly": [(9, 1), (1, 1), (1, 0)],
        "plain abort between two forced orders": [(9, 1), (9, 1), (1, 0), (1, 1), (1, 1)],
    }
    for name, results in cases.items():
        for code, order_forced in results:
            bench.stimulus.append({"result_valid": 1, "result_code": code, "result_session": session,
                                   "result_order_forced": order_forced})
            if code == 1:
                bench.add(session, ORDERS_LAUNCHED)
                if not order_forced:
                    bench.add(session, ORDERS_ABORTED)
            else:
                bench.add(session, ORDERS_FORCED)
            await bench.idle(12)
            for index in counters:
                value = await bench.read(session, index)
                assert value == bench.expect[(session, index)], \
                    f"{name}: counter {index} reads {value} after result {code}, expected " \
                    f"{bench.expect[(session, index)]}"
        dut._log.info("%s: counters exact after each of %d results", name, len(results))


def worst_results(rng, cycles):
    """Results at the fastest rates the launch can give, with their counter increments."""
    plan = [None] * cycles
    next_commit = 0
    for cycle in range(0, cycles - 4, 3):
        # Commit one order per frame
        if cycle >= next_commit:
            plan[cycle] = (0, rng.randint(1, 256))
            next_commit = cycle + 14
        elif rng.random() < 0.5:
            plan[cycle] = (1, 0)
        else:
            plan[cycle] = (rng.randint(2, 6), 0)

    # Empty the result queue at once
    for start in range(40, cycles - 8, 97):
        plan[start:start + 4] = [(rng.randint(8, 14), 0), (1, 0), (rng.randint(2, 6), 0), (1, 0)]
        plan[start + 4:start + 6] = [None, None]
    return plan


@cocotb.test(**WATCHDOG)
async def test_worst_bursts(dut):
    """Every source at its fastest spacing with RTO storms on every session, then exact reads."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(5)
    sessions = list(range(bench.sessions))
    counters = [ORDERS_LAUNCHED, ORDERS_COMMITTED, ORDERS_ABORTED, ORDERS_FORCED, ORDERS_REFUSED,
                BYTES_COMMITTED, SEGMENTS_RETRANSMITTED, RTO_TIMEOUTS, FAST_RETRANSMITS, DUP_ACKS,
                SEGMENTS_RECEIVED, BYTES_DELIVERED, SEGMENTS_DROPPED]
    watched = sorted(set([0, bench.sessions - 1]))
    for session in watched:
        for index in counters:
            await bench.clear(session, index)
    dut._log.info("counters of sessions %s cleared", watched)

    cycles = 3000
    results = worst_results(rng, cycles)
    owing = []
    plan = [{} for _ in range(cycles)]
    for cycle, result in enumerate(results):
        if result is None:
            continue
        code, length = result
        session = rng.choice(watched)
        order_forced = 0
        if code == 1 and owing:
            session = owing.pop(0)
            order_forced = 1
        elif code >= 8:
            owing.append(session)
            order_forced = 1
        plan[cycle].update(result_valid=1, result_code=code, result_session=session, result_length=length,
                           result_order_forced=order_forced)
        if code == 0:
            bench.add(session, ORDERS_LAUNCHED)
            bench.add(session, ORDERS_COMMITTED)
            bench.add(session, BYTES_COMMITTED, length)
        elif code == 1:
            bench.add(session, ORDERS_LAUNCHED)
            if not order_forced:
                bench.add(session, ORDERS_ABORTED)
        elif code >= 8:
            bench.add(session, ORDERS_FORCED)
        else:
            bench.add(session, ORDERS_REFUSED)

    # Receive a frame every 16 cycles
    for cycle in range(1, cycles, 16):
        session = rng.choice(watched)
        if rng.random() < 0.7:
            delivered = rng.randint(1, 1460)
            plan[cycle].update(seg_valid=1, seg_session=session, seg_dup=1, seg_delivered=delivered)
            bench.add(session, SEGMENTS_RECEIVED)
            bench.add(session, DUP_ACKS)
            bench.add(session, BYTES_DELIVERED, delivered)
            plan[cycle].update(rtx_fast_valid=1, rtx_fast_session=session)
            bench.add(session, FAST_RETRANSMITS)
        else:
            plan[cycle].update(seg_valid=1, seg_session=session, drop_valid=1, drop_reason=10,
                               drop_session_valid=1, drop_session=session)
            bench.add(session, SEGMENTS_RECEIVED)
            bench.add(session, SEGMENTS_DROPPED)

    # Resend every 14 cycles
    for cycle in range(2, cycles, 14):
        session = rng.choice(watched)
        plan[cycle].update(rtx_sent_valid=1, rtx_sent_session=session)
        bench.add(session, SEGMENTS_RETRANSMITTED)

    # Fire every RTO twice
    storm_gap = max(1, 322 // bench.sessions)
    for start in (500, 2000):
        for index, session in enumerate(sessions):
            cycle = start + index * storm_gap
            if index % 8 == 7:
                plan[cycle].update(expire_valid=1, expire_session=session, expire_code=EXPIRE_RTX_GIVE_UP)
            else:
                plan[cycle].update(rto_valid=1, rto_session=session)
            if session in watched:
                bench.add(session, RTO_TIMEOUTS)

    bench.stimulus += plan
    dut._log.info("%d cycles of worst-case traffic queued", cycles)
    deepest = [0] * 5
    width = len(dut.level_reg.value) // 5
    for step in range(cycles):
        await RisingEdge(dut.clk)
        levels = int(dut.level_reg.value)
        for queue in range(5):
            deepest[queue] = max(deepest[queue], (levels >> (queue * width)) & ((1 << width) - 1))
        if step % 500 == 499:
            dut._log.info("cycle %d of the worst-case traffic, deepest queues %s", step + 1, deepest)
    await bench.idle(200)
    for session in watched:
        for index in counters:
            value = await bench.read(session, index)
            assert value == bench.expect[(session, index)], \
                f"session {session} counter {index}: {value}, expected {bench.expect[(session, index)]}"
        dut._log.info("session %d: all 13 counters exact", session)


@pytest.mark.parametrize("build", ["small", "large"])
def test_ctrl_counters_runner(build):
    from sim import LARGE, RTL, SMALL, run

    parameters = SMALL if build == "small" else LARGE
    checkers = ROOT / "dv" / "checkers"
    run(
        top="coa_ctrl_counters",
        sources=[RTL / "coa_ram_1r1w.v", RTL / "coa_fifo.v", RTL / "coa_ctrl_counters.v",
                 ROOT / "dv" / "models" / "fakeregfile_128x64.v", checkers / "coa_fifo_checker.sv",
                 checkers / "coa_ctrl_counters_checker.sv"],
        test_module="test_ctrl_counters",
        build_name=f"ctrl_counters/{build}",
        parameters={"SESSION_WIDTH": parameters["SESSION_WIDTH"]},
        test_dir=Path(__file__).resolve().parent,
    )
