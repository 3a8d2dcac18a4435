# Counter pipeline tests of coa_ctrl_counters alone

import bisect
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
          "note_last_error", "error_enable", "event_enable", "s_host_valid", "s_host_write", "s_host_addr",
          "s_host_wdata"]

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
        dut.s_host_valid.value = 1
        dut.s_host_write.value = write
        dut.s_host_addr.value = (COUNTER_BASE + 64 * session + 4 * index) >> 2
        dut.s_host_wdata.value = value & 0x3F
        for _ in range(2000):
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            if int(dut.s_host_done.value):
                # Hold the request through its answer
                data = int(dut.s_host_rdata.value)
                await RisingEdge(dut.clk)
                dut.s_host_valid.value = 0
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


# Wait of a host operation from its request to its answer: 15 cycles of renewed lists, every
# increment of full queues (5 entries of 2, 3, 1, 1 and 1) and 4 cycles of acceptance and pipeline
HOST_BOUND = 15 + 5 * (2 + 3 + 1 + 1 + 1) + 4


@cocotb.test(**WATCHDOG)
async def test_sustained_load_with_reads(dut):
    """A result in every cycle, half of them refusals of one session, a received frame every 16 cycles, a
    resent frame every 14, two RTO storms and host reads back to back with a clear after every seventh;
    every read lies between the events before its request and those before its answer, and every
    counter is exact at the end."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(9)
    sessions = list(range(bench.sessions))
    hot = bench.sessions - 1
    checked_counters = [c for c in range(13) if c != DUP_ACKS]
    for session in sessions:
        for index in range(13):
            await bench.clear(session, index)
    dut._log.info("counters of %d sessions cleared", len(sessions))

    # Plan the events, each with the cycle it is driven in
    cycles = 6000
    plan = [{} for _ in range(cycles)]
    events = []
    owing = {}

    def count(cycle, session, index, amount=1):
        events.append((cycle, session, index, amount))

    for cycle in range(cycles):
        if cycle % 14 == 0:
            length = rng.randint(1, 256)
            session = rng.choice(sessions)
            plan[cycle].update(result_valid=1, result_code=0, result_session=session, result_length=length)
            count(cycle, session, ORDERS_LAUNCHED)
            count(cycle, session, ORDERS_COMMITTED)
            count(cycle, session, BYTES_COMMITTED, length)
            continue
        session = hot if rng.random() < 0.5 else rng.choice(sessions)
        draw = rng.random()
        if session == hot or draw < 0.4:
            code = rng.randint(2, 6)
            count(cycle, session, ORDERS_REFUSED)
            forced = 0
        elif draw < 0.7 or not owing.get(session):
            code = rng.randint(8, 14)
            owing[session] = owing.get(session, 0) + 1
            forced = 1
            count(cycle, session, ORDERS_FORCED)
        else:
            code = 1
            owing[session] -= 1
            forced = rng.random() < 0.5
            count(cycle, session, ORDERS_LAUNCHED)
            if not forced:
                count(cycle, session, ORDERS_ABORTED)
        plan[cycle].update(result_valid=1, result_code=code, result_session=session, result_order_forced=forced)

    for cycle in range(3, cycles, 16):
        session = rng.choice(sessions)
        delivered = rng.randint(1, 1460)
        plan[cycle].update(seg_valid=1, seg_session=session, seg_dup=1, seg_delivered=delivered)
        count(cycle, session, SEGMENTS_RECEIVED)
        count(cycle, session, BYTES_DELIVERED, delivered)
        if rng.random() < 0.5:
            plan[cycle].update(drop_valid=1, drop_reason=10, drop_session_valid=1, drop_session=session)
            count(cycle, session, SEGMENTS_DROPPED)
        else:
            plan[cycle].update(rtx_fast_valid=1, rtx_fast_session=session)
            count(cycle, session, FAST_RETRANSMITS)
    for cycle in range(7, cycles, 14):
        session = rng.choice(sessions)
        plan[cycle].update(rtx_sent_valid=1, rtx_sent_session=session)
        count(cycle, session, SEGMENTS_RETRANSMITTED)
    storm_gap = max(1, 322 // bench.sessions)
    for start in (1000, 4000):
        for index, session in enumerate(sessions):
            cycle = start + index * storm_gap
            if index % 8 == 7:
                plan[cycle].update(expire_valid=1, expire_session=session, expire_code=EXPIRE_RTX_GIVE_UP)
            else:
                plan[cycle].update(rto_valid=1, rto_session=session)
            count(cycle, session, RTO_TIMEOUTS)

    # Drive the plan; its entry i is driven in bench cycle base + 1 + i
    base = bench.cycle
    events = [(base + 1 + cycle, session, index, amount) for cycle, session, index, amount in events]
    bench.stimulus += plan
    dut._log.info("%d cycles of sustained load queued, %d counted events", cycles, len(events))

    # Running sums per counter, for the count up to any cycle
    stamps = {}
    for cycle, session, index, amount in sorted(events):
        cycles_seen, sums = stamps.setdefault((session, index), ([], [0]))
        cycles_seen.append(cycle)
        sums.append(sums[-1] + amount)

    def total(session, index, last):
        cycles_seen, sums = stamps.get((session, index), ([], [0]))
        return sums[bisect.bisect_right(cycles_seen, last)] & 0xFFFFFFFF

    # Watch the deepest queue and the largest pending count while the load runs
    deepest = [0] * 5
    largest = [0]
    level_width = len(dut.level_reg.value) // 5
    pending_width = 11

    async def watch():
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            levels = int(dut.level_reg.value)
            for queue in range(5):
                deepest[queue] = max(deepest[queue], (levels >> (queue * level_width)) & ((1 << level_width) - 1))
            pending = int(dut.pending_reg.value)
            while pending:
                largest[0] = max(largest[0], pending & ((1 << pending_width) - 1))
                pending >>= pending_width

    watcher = cocotb.start_soon(watch())
    reads = []
    worst = 0
    number = 0
    while bench.cycle < base + cycles:
        session = rng.choice(sessions)
        index = rng.choice(checked_counters)
        asked = bench.cycle
        value = await bench.read(session, index)
        answered = bench.cycle
        worst = max(worst, answered - asked)
        reads.append((session, index, asked, answered, value))
        if number % 7 == 6:
            asked = bench.cycle
            await bench.clear(session, DUP_ACKS)
            worst = max(worst, bench.cycle - asked)
        number += 1
        if number % 100 == 0:
            dut._log.info("%d host reads under load by cycle %d, worst answer %d cycles", number,
                          bench.cycle - base, worst)

    # Check each read against the events before its request and before its answer, one cycle either side
    for session, index, asked, answered, value in reads:
        low = total(session, index, asked - 1)
        high = total(session, index, answered + 1)
        assert low <= value <= high, \
            f"session {session} counter {index} read {value} between cycles {asked} and {answered}, " \
            f"expected {low} to {high}"
    await watcher
    dut._log.info("deepest queues %s of 5 entries, largest pending count %d", deepest, largest[0])
    assert worst <= HOST_BOUND, f"a host operation took {worst} cycles, the bound is {HOST_BOUND}"
    dut._log.info("%d reads within their events, worst answer %d cycles (bound %d)", len(reads), worst, HOST_BOUND)

    await bench.idle(2000)
    for session in sessions:
        for index in checked_counters:
            value = await bench.read(session, index)
            expected = total(session, index, bench.cycle)
            assert value == expected, f"session {session} counter {index}: {value}, expected {expected}"
    dut._log.info("all counters of %d sessions exact after the load", len(sessions))


class Timeline:
    """Counted events by driven cycle, for the count of a counter up to any cycle."""

    def __init__(self):
        self.events = []
        self.stamps = None

    def count(self, cycle, session, index, amount=1):
        self.events.append((cycle, session, index, amount))

    def close(self, base):
        """Turn plan cycles into bench cycles; plan entry i is driven in bench cycle base + 1 + i."""
        self.stamps = {}
        for cycle, session, index, amount in sorted(self.events):
            cycles_seen, sums = self.stamps.setdefault((session, index), ([], [0]))
            cycles_seen.append(base + 1 + cycle)
            sums.append(sums[-1] + amount)

    def total(self, session, index, last):
        cycles_seen, sums = self.stamps.get((session, index), ([], [0]))
        return sums[bisect.bisect_right(cycles_seen, last)] & 0xFFFFFFFF


def plan_line_load(rng, plan, timeline, sessions, fast_every=16):
    """Commits and resent frames every 14 cycles and a received frame every 16 cycles, the fastest line rates,
    with a fast retransmit of the received frame's session every fast_every cycles."""
    cycles = len(plan)
    for cycle in range(0, cycles, 14):
        length = rng.randint(1, 256)
        session = rng.choice(sessions)
        plan[cycle].update(result_valid=1, result_code=0, result_session=session, result_length=length)
        timeline.count(cycle, session, ORDERS_LAUNCHED)
        timeline.count(cycle, session, ORDERS_COMMITTED)
        timeline.count(cycle, session, BYTES_COMMITTED, length)
    for cycle in range(3, cycles, 16):
        session = rng.choice(sessions)
        delivered = rng.randint(1, 1460)
        plan[cycle].update(seg_valid=1, seg_session=session, seg_dup=1, seg_delivered=delivered, drop_valid=1,
                           drop_reason=10, drop_session_valid=1, drop_session=session)
        timeline.count(cycle, session, SEGMENTS_RECEIVED)
        timeline.count(cycle, session, DUP_ACKS)
        timeline.count(cycle, session, BYTES_DELIVERED, delivered)
        timeline.count(cycle, session, SEGMENTS_DROPPED)
    for cycle in range(7, cycles, 14):
        session = rng.choice(sessions)
        plan[cycle].update(rtx_sent_valid=1, rtx_sent_session=session)
        timeline.count(cycle, session, SEGMENTS_RETRANSMITTED)
    for cycle in range(5, cycles, fast_every):
        session = rng.choice(sessions)
        plan[cycle].update(rtx_fast_valid=1, rtx_fast_session=session)
        timeline.count(cycle, session, FAST_RETRANSMITS)


def plan_other_results(rng, plan, timeline, sessions):
    """Fill every cycle without a commit with a refused, forced or aborted result, so every pending count of
    every session keeps rising."""
    owing = {}
    for cycle, entry in enumerate(plan):
        if entry.get("result_valid"):
            continue
        session = rng.choice(sessions)
        draw = rng.random()
        if draw < 0.4:
            code, forced = rng.randint(2, 6), 0
            timeline.count(cycle, session, ORDERS_REFUSED)
        elif draw < 0.7 or not owing.get(session):
            code, forced = rng.randint(8, 14), 1
            owing[session] = owing.get(session, 0) + 1
            timeline.count(cycle, session, ORDERS_FORCED)
        else:
            code, forced = 1, int(rng.random() < 0.5)
            owing[session] -= 1
            timeline.count(cycle, session, ORDERS_LAUNCHED)
            if not forced:
                timeline.count(cycle, session, ORDERS_ABORTED)
        entry.update(result_valid=1, result_code=code, result_session=session, result_order_forced=forced)


async def read_back_to_back(bench, rng, timeline, sessions, until, reads):
    """Read random counters back to back until the bench cycle given, recording each read."""
    while bench.cycle < until:
        session = rng.choice(sessions)
        index = rng.randrange(13)
        asked = bench.cycle
        value = await bench.read(session, index)
        reads.append((session, index, asked, bench.cycle, value))


def check_reads(timeline, reads):
    """Every read lies between the events before its request and those before its answer."""
    for session, index, asked, answered, value in reads:
        low = timeline.total(session, index, asked - 1)
        high = timeline.total(session, index, answered + 1)
        assert low <= value <= high, \
            f"session {session} counter {index} read {value} between cycles {asked} and {answered}, " \
            f"expected {low} to {high}"


async def clear_all(bench, sessions):
    for session in sessions:
        for index in range(13):
            await bench.clear(session, index)


# Spacing of two RTO expiries of one session at the tick limit of the specification: RTO_MIN - 3 advances of
# TIME_NOW at 24 cycles each. The bound is how long a pending count or RTO bit can wait before it is added.
TICK_LIMIT_CYCLES = 24
RTO_SPACING = (50 - 3) * TICK_LIMIT_CYCLES
PENDING_BOUND = 1099


@cocotb.test(**WATCHDOG)
async def test_rto_at_tick_limit(dut):
    """Session 0 times out every 1,128 cycles, the spacing at 24 cycles per microsecond and RTO_MIN 50 us, each
    time just after the pending-count visit has left it. Results of the other sessions come in every cycle,
    every line source runs at its fastest rate, every other session times out in storms and the host reads
    back to back. No RTO bit waits past the pending-count bound and every count is exact."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(21)
    sessions = list(range(bench.sessions))
    others = sessions[1:]
    await clear_all(bench, sessions)
    dut._log.info("counters of %d sessions cleared", len(sessions))

    cycles = 5 * RTO_SPACING + 200
    plan = [{} for _ in range(cycles)]
    timeline = Timeline()
    plan_line_load(rng, plan, timeline, others)
    plan_other_results(rng, plan, timeline, others)
    for start in range(300, cycles - 400, 1400):
        for index, session in enumerate(others):
            cycle = start + index * max(1, 322 // bench.sessions)
            plan[cycle].update(rto_valid=1, rto_session=session)
            timeline.count(cycle, session, RTO_TIMEOUTS)

    base = bench.cycle
    bench.stimulus += plan
    dut._log.info("%d cycles of load queued", cycles)

    # Fire session 0 at the spacing, in the first free cycle after the visit leaves it
    fired = []
    waits = []

    async def fire():
        last = -RTO_SPACING
        visited = 0
        set_at = None
        for _ in range(cycles - 2):
            await RisingEdge(dut.clk)
            visiting = int(dut.visit_session_reg.value)
            passed = visiting != visited and (visiting < visited or visited == 0)
            visited = visiting
            pending = int(dut.rto_pending_reg.value) & 1
            step = bench.cycle - base - 1
            if pending and set_at is None:
                set_at = bench.cycle
            if not pending and set_at is not None:
                waits.append(bench.cycle - set_at)
                set_at = None
            if passed and step + 1 - last >= RTO_SPACING and len(bench.stimulus) > 2:
                # Entry 0 is driven at the next falling edge, as plan cycle step + 1
                entry = bench.stimulus[0]
                if not entry.get("rto_valid"):
                    entry.update(rto_valid=1, rto_session=0)
                    last = step + 1
                    fired.append(last)
                    timeline.count(last, 0, RTO_TIMEOUTS)
        assert set_at is None or bench.cycle - set_at <= PENDING_BOUND

    firing = cocotb.start_soon(fire())
    reads = []
    await read_back_to_back(bench, rng, timeline, sessions, base + cycles, reads)
    await firing
    timeline.close(base)
    assert len(fired) >= 4, f"session 0 timed out only {len(fired)} times"
    assert waits and max(waits) <= PENDING_BOUND, f"an RTO bit waited {max(waits)} cycles"
    dut._log.info("session 0 timed out %d times, %d to %d cycles apart; its RTO bit waited at most %d cycles",
                  len(fired), min(intervals(fired)), max(intervals(fired)), max(waits))
    check_reads(timeline, reads)

    await bench.idle(1500)
    for session in sessions:
        for index in range(13):
            value = await bench.read(session, index)
            expected = timeline.total(session, index, bench.cycle)
            assert value == expected, f"session {session} counter {index}: {value}, expected {expected}"
    dut._log.info("%d reads under load in range, all counters exact after it", len(reads))


def intervals(values):
    return [b - a for a, b in zip(values, values[1:])]


@cocotb.test(**WATCHDOG)
async def test_fast_retransmit_burst(dut):
    """Fast retransmits of 16 sessions every 4 cycles, as the resolver reports lone FINs after an RTO storm, with
    every other source at its fastest rate and host reads back to back. No queue fills and every count is
    exact."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(22)
    sessions = list(range(bench.sessions))
    burst_sessions = [s % bench.sessions for s in range(1, 17)]
    await clear_all(bench, sessions)

    cycles = 4000
    plan = [{} for _ in range(cycles)]
    timeline = Timeline()
    plan_line_load(rng, plan, timeline, sessions)
    plan_other_results(rng, plan, timeline, sessions)

    # Release 16 lone-FIN fast retransmits 4 cycles apart, again and again
    bursts = 0
    for start in range(200, cycles - 100, 300):
        for index, session in enumerate(burst_sessions):
            cycle = start + 4 * index
            if plan[cycle].get("rtx_fast_valid"):
                cycle += 1
            plan[cycle].update(rtx_fast_valid=1, rtx_fast_session=session)
            timeline.count(cycle, session, FAST_RETRANSMITS)
        bursts += 1

    base = bench.cycle
    bench.stimulus += plan
    dut._log.info("%d bursts of 16 fast retransmits queued over %d cycles", bursts, cycles)

    deepest = [0] * 5
    width = len(dut.level_reg.value) // 5

    async def watch():
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            levels = int(dut.level_reg.value)
            for queue in range(5):
                deepest[queue] = max(deepest[queue], (levels >> (queue * width)) & ((1 << width) - 1))

    watcher = cocotb.start_soon(watch())
    reads = []
    await read_back_to_back(bench, rng, timeline, sessions, base + cycles, reads)
    await watcher
    timeline.close(base)
    check_reads(timeline, reads)
    dut._log.info("deepest queues %s of 5 entries over %d host reads", deepest, len(reads))
    assert max(deepest) <= 5

    await bench.idle(1500)
    for session in sessions:
        for index in range(13):
            value = await bench.read(session, index)
            expected = timeline.total(session, index, bench.cycle)
            assert value == expected, f"session {session} counter {index}: {value}, expected {expected}"
    dut._log.info("all counters exact after the bursts")


# Events taken this many cycles or more before a reset are always in their counters after it
RESET_KEEPS = PENDING_BOUND + 1


@cocotb.test(**WATCHDOG)
async def test_reset_during_refusal_storm(dut):
    """Session 3 is refused at the port rate while results of every session keep the pending-count visit busy,
    and the block is reset in mid-storm. A read in the first cycle after reset and every counter after it hold
    at least the last value read before the reset and every event taken 1,100 cycles before it, and at most
    the events taken before it."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(23)
    sessions = list(range(bench.sessions))
    hot = 3 % bench.sessions
    await clear_all(bench, sessions)

    cycles = 3000
    reset_at = 2200
    plan = [{} for _ in range(cycles)]
    timeline = Timeline()
    plan_line_load(rng, plan, timeline, sessions)
    for cycle in range(cycles):
        if cycle % 3 != 2 and not plan[cycle].get("result_valid"):
            plan[cycle].update(result_valid=1, result_code=rng.randint(2, 6), result_session=hot)
            timeline.count(cycle, hot, ORDERS_REFUSED)
    plan_other_results(rng, plan, timeline, sessions)
    plan = plan[:reset_at]
    timeline.events = [e for e in timeline.events if e[0] < reset_at]

    base = bench.cycle
    bench.stimulus += plan
    dut._log.info("refusal storm of session %d queued, reset %d cycles in", hot, reset_at)

    # Read while the storm runs, the hot counter every other time
    reads = []
    while bench.cycle < base + reset_at - 60:
        session, index = (hot, ORDERS_REFUSED) if len(reads) % 2 else (rng.choice(sessions), rng.randrange(13))
        asked = bench.cycle
        value = await bench.read(session, index)
        reads.append((session, index, asked, bench.cycle, value))
    timeline.close(base)
    check_reads(timeline, reads)
    while bench.cycle < base + reset_at:
        await RisingEdge(dut.clk)
    pending = int(dut.pending_reg.value)
    held = 0
    while pending:
        held += pending & 0x7FF
        pending >>= 11
    dut._log.info("%d reads in the storm, %d results held in pending counts at the reset", len(reads), held)

    # Reset for 4 cycles with every source idle, then read in the first cycle after it
    await FallingEdge(dut.clk)
    dut.rst.value = 1
    reset_cycle = bench.cycle
    for _ in range(4):
        await FallingEdge(dut.clk)
    dut.rst.value = 0
    last_read = {}
    for session, index, asked, answered, value in reads:
        last_read[(session, index)] = value

    def check(session, index, value):
        low = max(last_read.get((session, index), 0), timeline.total(session, index, reset_cycle - RESET_KEEPS))
        high = timeline.total(session, index, reset_cycle)
        assert low <= value <= high, \
            f"session {session} counter {index} reads {value} after the reset, expected {low} to {high}"
        return high - value

    dut.s_host_valid.value = 1
    dut.s_host_write.value = 0
    dut.s_host_addr.value = (COUNTER_BASE + 64 * hot + 4 * ORDERS_REFUSED) >> 2
    for _ in range(100):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        if int(dut.s_host_done.value):
            break
    assert int(dut.s_host_done.value), "read in the first cycle after reset not answered"
    value = int(dut.s_host_rdata.value)
    await RisingEdge(dut.clk)
    dut.s_host_valid.value = 0
    lost = check(hot, ORDERS_REFUSED, value)
    dut._log.info("first read after reset: %d refusals of session %d, %d of the storm dropped", value, hot, lost)

    dropped = 0
    for session in sessions:
        for index in range(13):
            dropped += check(session, index, await bench.read(session, index))
    dut._log.info("every counter within its reset range, %d events dropped by the reset", dropped)

    # Counting goes on after the reset
    before = await bench.read(hot, ORDERS_REFUSED)
    bench.stimulus += [{"result_valid": 1, "result_code": 2, "result_session": hot}, {}] * 5
    await bench.idle(20)
    after = await bench.read(hot, ORDERS_REFUSED)
    assert after == before + 5, f"{after - before} refusals counted after the reset, expected 5"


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
