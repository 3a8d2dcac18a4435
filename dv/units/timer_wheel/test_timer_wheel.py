# Timer wheel tests

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from clock_reset import start_in_reset  # noqa: E402

from timer_model import DEFAULT_CONFIG, DEFS, MASK32, Table, TimerModel  # noqa: E402

CLOSED = DEFS["STATE_CLOSED"]
SYN_SENT = DEFS["STATE_SYN_SENT"]
ESTABLISHED = DEFS["STATE_ESTABLISHED"]
FIN_WAIT_1 = DEFS["STATE_FIN_WAIT_1"]
TIME_WAIT = DEFS["STATE_TIME_WAIT"]
CLOSE_WAIT = DEFS["STATE_CLOSE_WAIT"]
REQUEST_ACK = DEFS["REQUEST_ACK"]
REQUEST_PROBE = DEFS["REQUEST_PROBE"]
REQUEST_KEEPALIVE = DEFS["REQUEST_KEEPALIVE"]
EXPIRE_TIME_WAIT = DEFS["EXPIRE_TIME_WAIT"]
EXPIRE_RTX_GIVE_UP = DEFS["EXPIRE_RTX_GIVE_UP"]
EXPIRE_KEEPALIVE_GIVE_UP = DEFS["EXPIRE_KEEPALIVE_GIVE_UP"]
REFUSED_CREDIT = DEFS["RESULT_REFUSED_CREDIT"]

PERIOD_PS = 3103
SEG_SPACING = 15

# Run 24 cycles to the microsecond where few timers share a slot, which the wheel keeps up with
FAST_TICK = {"tick_increment": 1, "tick_modulus": 24}

# Cycles from seg_valid to the end of the RTT sample step and to the transmit timer action
SEG_RTT_CYCLES = 3
SEG_ACTION_CYCLES = 12

# An expiry leaves 4 cycles after its visit. A state write (not CLOSED or TIME_WAIT) or a refusal
# that finds the timer running outside keepalive, in these 3 cycles, is applied after the expiry.
EXPIRY_WRITE_CYCLES = 3

# Offsets of an event from the cycle in which an expiry acts, the cycle before it leaves
MEET_OFFSETS = range(-6, 4)

IDLE_INPUTS = {
    "table_wr_valid": 0, "table_wr_session": 0, "table_wr_state": 0, "table_wr_una": 0,
    "table_wr_nxt": 0, "table_wr_credit": 0, "table_wr_mss": 0, "table_wr_wnd_zero": 0,
    "init_valid": 0, "init_session": 0, "state_wr_valid": 0, "state_wr_session": 0,
    "state_wr_state": 0, "nxt_wr_valid": 0, "nxt_wr_session": 0, "nxt_wr_value": 0,
    "seg_valid": 0, "seg_session": 0, "seg_una_en": 0, "seg_una": 0, "seg_ack_delay": 0,
    "seg_ack_full": 0, "seg_rcv_nxt": 0, "seg_fin": 0, "rtx_sent_valid": 0, "rtx_sent_session": 0,
    "launch_ack_valid": 0, "launch_ack_session": 0, "launch_ack_value": 0,
    "arb_ack_valid": 0, "arb_ack_session": 0, "arb_ack_value": 0,
    "rtx_ack_valid": 0, "rtx_ack_session": 0, "rtx_ack_value": 0,
    "result_valid": 0, "result_code": 0, "result_session": 0,
}


def watchdog(cycles):
    """Fail a test that runs past the given number of cycles."""
    return {"timeout_time": cycles * PERIOD_PS, "timeout_unit": "ps"}


class Bench:
    """Drives the unit, keeps the fake session table and the model in step, and checks every expiry."""

    def __init__(self, dut, seed=1, tolerance=3):
        self.dut = dut
        self.sessions = 1 << int(os.environ["TW_SESSION_WIDTH"])
        self.rng = random.Random(seed)
        self.config = dict(DEFAULT_CONFIG)
        self.table = Table(self.sessions)
        self.model = TimerModel(self.sessions, self.config, self.table, tolerance)
        self.outputs = []
        self.handled = 0
        self.last_seg_cycle = -SEG_SPACING
        self.cycle = 0
        self.pending = []
        self.writes = []

    async def start(self, **config):
        start_in_reset(self.dut, PERIOD_PS)
        for name, value in IDLE_INPUTS.items():
            getattr(self.dut, name).value = value
        self.configure(**config)
        cocotb.start_soon(self.monitor())
        await self.reset(4)

    def configure(self, **config):
        self.config.update(config)
        for name, value in self.config.items():
            getattr(self.dut, f"cfg_{name}").value = value

    async def reset(self, cycles=2):
        await FallingEdge(self.dut.clk)
        self.dut.rst.value = 1
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)
        self.dut.rst.value = 0
        self.table.__init__(self.sessions)
        self.model.reset()
        self.outputs.clear()
        self.handled = 0
        self.pending.clear()
        self.writes.clear()

    def now(self):
        return int(self.dut.time_now.value)

    async def monitor(self):
        """Record every expiry with the microsecond it left in."""
        dut = self.dut
        while True:
            await RisingEdge(dut.any_valid)
            while True:
                await ReadOnly()
                if not int(dut.any_valid.value) or int(dut.rst.value):
                    break
                now = int(dut.time_before.value)
                cycle = int(dut.cycle_count.value)
                if int(dut.rto_valid.value):
                    self.outputs.append(("rto", int(dut.rto_session.value), 0, now, cycle))
                if int(dut.req_valid.value):
                    self.outputs.append(("req", int(dut.req_session.value), int(dut.req_type.value), now, cycle))
                if int(dut.expire_valid.value):
                    self.outputs.append(("expire", int(dut.expire_session.value), int(dut.expire_code.value), now,
                                         cycle))
                await RisingEdge(dut.clk)

    def run_pending(self):
        """Apply model steps that the unit takes in this cycle."""
        due = [p for p in self.pending if p[0] <= self.cycle]
        self.pending = [p for p in self.pending if p[0] > self.cycle]
        for _, step, before in sorted(due, key=lambda p: p[0]):
            step(int(self.dut.time_before.value) if before else self.now())

    def check(self):
        """Hand new expiries to the model in order, then look for missed ones."""
        while self.handled < len(self.outputs):
            kind, session, code, now, cycle = self.outputs[self.handled]
            self.handled += 1
            later = {w[2] for w in self.writes
                     if w[1] == session and cycle - EXPIRY_WRITE_CYCLES <= w[0] < cycle}
            self.model.expire(kind, session, code, now, later)
        self.writes = [w for w in self.writes if w[0] >= int(self.dut.cycle_count.value) - 8]
        self.model.overdue(self.now())

    def take(self, kinds=None, session=None):
        """Return the expiries seen so far that match."""
        return [o for o in self.outputs[:self.handled]
                if (kinds is None or (o[0], o[2]) in kinds) and (session is None or o[1] == session)]

    # Step one cycle of events

    async def drive(self, table=None, **signals):
        self.check()
        self.run_pending()
        now = self.now()
        self.drive_cycle = int(self.dut.cycle_count.value)
        for name, value in signals.items():
            getattr(self.dut, name).value = value
        if table is not None:
            session = table
            self.dut.table_wr_valid.value = 1
            self.dut.table_wr_session.value = session
            self.dut.table_wr_state.value = self.table.state[session]
            self.dut.table_wr_una.value = self.table.una[session]
            self.dut.table_wr_nxt.value = self.table.nxt[session]
            self.dut.table_wr_credit.value = self.table.credit[session]
            self.dut.table_wr_mss.value = self.table.mss[session]
            self.dut.table_wr_wnd_zero.value = int(self.table.wnd_zero[session])
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        for name in signals:
            getattr(self.dut, name).value = IDLE_INPUTS[name]
        self.dut.table_wr_valid.value = 0
        return now

    async def idle(self, cycles=1):
        """Wait whole cycles from one falling edge to another, stopping where the model has a step."""
        end = self.cycle + cycles
        self.check()
        self.run_pending()
        while self.cycle < end:
            stops = [p[0] for p in self.pending if self.cycle < p[0] < end]
            step = (min(stops) if stops else end) - self.cycle
            await Timer(step * PERIOD_PS, unit="ps")
            self.cycle += step
            self.check()
            self.run_pending()

    async def wait_us(self, microseconds, chunk=256):
        """Let time pass, checking expiries as they come."""
        end = self.now() + microseconds
        while self.now() < end:
            await self.idle(chunk)

    async def wait_for(self, predicate, limit_us, chunk=64):
        end = self.now() + limit_us
        while not predicate():
            assert self.now() < end, f"condition not met within {limit_us} us, expiries {self.outputs}"
            await self.idle(chunk)

    # Events

    async def open(self, session, isn):
        """Open as control does: SYN_SENT, the SYN outstanding, no credit and SND.WND zero until the SYN-ACK."""
        self.table.state[session] = SYN_SENT
        self.table.una[session] = isn
        self.table.nxt[session] = (isn + 1) & MASK32
        self.table.credit[session] = 0
        self.table.wnd_zero[session] = True
        now = await self.drive(table=session, init_valid=1, init_session=session)
        self.model.init(session, now)
        return now

    async def set_state(self, session, state):
        self.table.state[session] = state
        now = await self.drive(table=session, state_wr_valid=1, state_wr_session=session, state_wr_state=state)
        self.model.state(session, state, now)
        if state not in (CLOSED, TIME_WAIT):
            self.writes.append((self.drive_cycle, session, "state"))
        return now

    async def send(self, session, length):
        self.table.nxt[session] = (self.table.nxt[session] + length) & MASK32
        self.table.credit[session] = max(self.table.credit[session] - length, 0)
        value = self.table.nxt[session]
        now = await self.drive(table=session, nxt_wr_valid=1, nxt_wr_session=session, nxt_wr_value=value)
        self.model.nxt(session, value, now)
        return now

    async def segment(self, session, una=None, credit=None, ack_delay=False, ack_full=False, rcv_nxt=0,
                      wnd_zero=None, send=None, fin=False, report=None):
        """A received segment: SND.UNA, credit and zero window as given, an optional delayed ACK, a FIN,
        optionally an order of send bytes that ends in the same cycle, and optionally an ACK report
        (source, value) of the session in the same cycle."""
        while self.cycle - self.last_seg_cycle < SEG_SPACING:
            await self.idle(1)
        una_en = una is not None and una != self.table.una[session]
        if una_en:
            self.table.una[session] = una
        if credit is not None:
            self.table.credit[session] = credit
        if wnd_zero is not None:
            self.table.wnd_zero[session] = wnd_zero
        signals = {"seg_valid": 1, "seg_session": session, "seg_una_en": int(una_en),
                   "seg_una": una if una_en else 0, "seg_ack_delay": int(ack_delay),
                   "seg_ack_full": int(ack_full), "seg_rcv_nxt": rcv_nxt, "seg_fin": int(fin)}
        if report is not None:
            source, value = report
            signals.update({f"{source}_ack_valid": 1, f"{source}_ack_session": session,
                            f"{source}_ack_value": value})
        if send is not None:
            self.table.nxt[session] = (self.table.nxt[session] + send) & MASK32
            signals.update(nxt_wr_valid=1, nxt_wr_session=session, nxt_wr_value=self.table.nxt[session])
        start = self.cycle
        now = await self.drive(table=session, **signals)
        self.last_seg_cycle = start
        self.model.segment_ack(session, now, ack_delay, ack_full, rcv_nxt, fin)
        if report is not None:
            self.model.ack_report(session, report[1])
        if send is not None:
            self.model.nxt(session, self.table.nxt[session], now)
        self.pending.append((start + SEG_RTT_CYCLES, lambda t: self.model.segment_rtt(session, t, una_en, una), True))
        self.pending.append((start + SEG_ACTION_CYCLES, lambda t: self.model.segment_tx(session, t, una_en),
                             False))
        return now

    async def refuse(self, session):
        now = await self.drive(result_valid=1, result_session=session, result_code=REFUSED_CREDIT)
        self.model.refused(session, now)
        self.writes.append((self.drive_cycle, session, "refused"))
        return now

    async def result(self, session, code):
        return await self.drive(result_valid=1, result_session=session, result_code=code)

    async def rtx_sent(self, session):
        now = await self.drive(rtx_sent_valid=1, rtx_sent_session=session)
        self.model.rtx_sent(session)
        return now

    async def ack_report(self, source, session, value):
        now = await self.drive(**{f"{source}_ack_valid": 1, f"{source}_ack_session": session,
                                  f"{source}_ack_value": value})
        self.model.ack_report(session, value)
        return now

    async def establish(self, session, isn, rtt=10, credit=4096, mss=536):
        """Open, take the SYN-ACK after rtt us, and enter ESTABLISHED."""
        self.table.mss[session] = mss
        await self.open(session, isn)
        await self.wait_us(rtt, chunk=16)
        await self.segment(session, una=(isn + 1) & MASK32, credit=credit, wnd_zero=False)
        await self.set_state(session, ESTABLISHED)

    def log(self, text):
        self.dut._log.info("%s: %d expiries checked by the model, time %d us", text, self.model.checked, self.now())


def intervals(times):
    return [b - a for a, b in zip(times, times[1:])]


@cocotb.test(**watchdog(4_000_000))
async def tick_rate(dut):
    """TIME_NOW follows increment / modulus microseconds per cycle, also for small moduli."""
    bench = Bench(dut)
    await bench.start()
    for increment, modulus, cycles in ((64, 20625, 20625 * 12), (3, 7, 70_000), (1, 2, 20_001), (999, 1000, 50_000)):
        bench.configure(tick_increment=increment, tick_modulus=modulus)
        await bench.reset(4)
        for _ in range(10):
            await Timer(cycles // 10 * PERIOD_PS, unit="ps")
            await ReadOnly()
            count = int(dut.cycle_count.value)
            now = int(dut.time_now.value)
            expected = count * increment // modulus
            assert abs(now - expected) <= 1, f"{increment}/{modulus}: {now} us after {count} cycles, expected {expected}"
            await FallingEdge(dut.clk)
        dut._log.info("tick %d/%d: %d us after %d cycles", increment, modulus, now, count)
    assert not bench.outputs


async def advances(dut, cycles):
    """Return the cycle counts at which TIME_NOW moved over the given number of cycles."""
    moves = []
    before = int(dut.time_now.value)
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        await ReadOnly()
        now = int(dut.time_now.value)
        assert now - before in (0, 1), f"TIME_NOW moved from {before} to {now} in one cycle"
        if now != before:
            moves.append(int(dut.cycle_count.value))
        before = now
    await FallingEdge(dut.clk)
    return moves


@cocotb.test(**watchdog(200_000))
async def tick_rate_change(dut):
    """A TICK_MODULUS written below the phase counts as one wrap and the phase restarts from zero. Otherwise the
    first advance under the new values comes when the carried phase reaches the new modulus. From the first
    advance under the new values on, advances are at least TICK_MODULUS / TICK_INCREMENT cycles apart, rounded
    down."""
    bench = Bench(dut)
    await bench.start()
    cases = (((64, 20625), (64, 1000), 200), ((64, 20625), (64, 1000), 5), ((64, 20625), (3, 400), 300),
             ((64, 20625), (128, 20625), 300), ((20, 2000), (1, 24), 90), ((1, 24), (64, 20625), 10),
             ((3, 7), (2, 3), 1), ((999, 1000), (1, 2), 0), ((20000, 20625), (64, 20625), 0),
             ((20624, 20625), (64, 20625), 0))
    tick = dut.u_timer_wheel.u_tick
    for (increment, modulus), (new_increment, new_modulus), after in cases:
        bench.configure(tick_increment=increment, tick_modulus=modulus)
        await bench.reset(4)

        # Write the new setting a number of cycles after an advance
        start = bench.now()
        while bench.now() == start:
            await bench.idle(1)
        await bench.idle(after)
        phase = after * increment
        over = phase >= new_modulus and (after + 3) * increment < modulus
        bench.configure(tick_increment=new_increment, tick_modulus=new_modulus)
        changed = int(dut.cycle_count.value)
        cycles = 40 * new_modulus // new_increment + 10

        # Take the phase carried into the first cycle under the new values. An advance from it comes one cycle
        # after the phase reaches the modulus, and one under the old values can still follow in the next cycle.
        await RisingEdge(dut.clk)
        await ReadOnly()
        carried = int(tick.phase_reg.value)
        applied = int(dut.cycle_count.value)
        await FallingEdge(dut.clk)
        moves = await advances(dut, cycles - 1)
        if carried < new_modulus:
            first = applied + 1 + -(-(new_modulus - carried) // new_increment)
            later = [m for m in moves if m >= applied + 2]
            assert later and later[0] == first, \
                f"phase {carried} of {new_modulus}: first advance in cycle {later[:1]}, expected {first}"

        # The new rate applies within 3 cycles
        settled = [m for m in moves if m > changed + 3]
        shortest = new_modulus // new_increment
        gaps = intervals(settled)
        what = f"{increment}/{modulus} to {new_increment}/{new_modulus} at phase {phase} or more"
        assert gaps and min(gaps) >= shortest, f"{what}: advances {moves[:12]}, gaps under {shortest}"
        expected = (moves[-1] - changed) * new_increment / new_modulus
        assert abs(len(moves) - expected) <= 2, f"{what}: {len(moves)} advances, expected {expected:.1f}"

        # A phase at or above the new modulus wraps once and restarts from zero
        if over:
            wraps = [m for m in moves if m <= changed + 3]
            restart = -(-new_modulus // new_increment)
            assert len(wraps) == 1 and moves[1] - moves[0] == restart, \
                f"{what}: advances {moves[:4]}, expected one wrap and the next {restart} cycles later"
        dut._log.info("tick %s: %d advances in %d cycles, gaps %d to %d, first %d cycles after the change", what,
                      len(moves), cycles, min(gaps), max(gaps), settled[0] - changed)
    assert not bench.outputs


@cocotb.test(**watchdog(1_400_000))
async def rto_backoff_and_give_up(dut):
    """RTO of 50 us for the SYN, doubling to RTO_MAX, then a give-up at RETRY_LIMIT."""
    bench = Bench(dut)
    await bench.start(**FAST_TICK, rto_min=50, rto_initial=50, rto_max=400, retry_limit=5)
    session = bench.sessions - 1
    start = await bench.open(session, 1000)
    await bench.wait_for(lambda: bench.take({("expire", EXPIRE_RTX_GIVE_UP)}), 3000)
    fired = [o[3] for o in bench.take({("rto", 0), ("expire", EXPIRE_RTX_GIVE_UP)}, session)]
    gaps = intervals([start] + fired)
    bench.log(f"RTO intervals {gaps}")
    assert len(fired) == 6, f"{len(fired)} expiries, expected 5 RTOs and a give-up"
    for gap, expected in zip(gaps, [50, 100, 200, 400, 400, 400]):
        assert expected <= gap <= expected + 3, f"RTO interval {gap}, expected {expected}"

    # Close as control would
    await bench.set_state(session, CLOSED)
    await bench.wait_us(500)
    assert len(bench.outputs) == 6


@cocotb.test(**watchdog(1_700_000))
async def rto_one_second(dut):
    """An RTO of 1 s, with 0.67 us per cycle to keep the run short."""

    # The four cycles from visit to expiry take nearly 3 us at this tick
    bench = Bench(dut, tolerance=5)
    await bench.start(tick_increment=2, tick_modulus=3, rto_initial=1000000)
    start = await bench.open(0, 0xFFFFFFF0)
    await bench.wait_us(999_990, chunk=20000)
    assert not bench.outputs, "RTO before 1 s"
    await bench.wait_for(lambda: bench.take({("rto", 0)}), 20)
    fired = bench.take({("rto", 0)})[0][3]
    bench.log(f"RTO after {fired - start} us")
    assert 1_000_000 <= fired - start <= 1_000_005


@cocotb.test(**watchdog(2_000_000))
async def rtt_estimate_and_karn(dut):
    """RFC 6298 estimates from timed samples, and samples dropped by Karn's rule."""
    bench = Bench(dut)
    await bench.start(**FAST_TICK, rto_min=50, rto_initial=1000, rto_max=100000)
    session = 1 % bench.sessions
    await bench.establish(session, 5000, rtt=120)

    # Timed samples, each ACKed in full
    for rtt in (80, 200, 150, 600, 90, 95, 100):
        await bench.send(session, 100)
        await bench.wait_us(rtt, chunk=16)
        await bench.segment(session, una=bench.table.nxt[session])
    await bench.idle(SEG_ACTION_CYCLES + 1)
    estimate = bench.model.timers[session].estimator.rto(bench.config)
    dut._log.info("estimated RTO %d us", estimate)

    # Let one RTO expire
    rtos = len(bench.take({("rto", 0)}, session))
    start = await bench.send(session, 100)
    await bench.wait_for(lambda: len(bench.take({("rto", 0)}, session)) > rtos, estimate + 10, chunk=16)
    fired = bench.take({("rto", 0)}, session)[-1][3]
    assert estimate <= fired - start <= estimate + 3, f"RTO {fired - start} us, estimate {estimate}"
    await bench.segment(session, una=bench.table.nxt[session])
    await bench.idle(SEG_ACTION_CYCLES + 1)

    # Drop the sample on a retransmission
    before = bench.model.timers[session].estimator.srtt8
    await bench.send(session, 100)
    await bench.wait_us(20, chunk=16)
    await bench.rtx_sent(session)
    await bench.wait_us(20, chunk=16)
    await bench.segment(session, una=bench.table.nxt[session])
    await bench.idle(SEG_ACTION_CYCLES + 1)
    assert bench.model.timers[session].estimator.srtt8 == before
    start = await bench.send(session, 100)
    await bench.wait_for(lambda: len(bench.take({("rto", 0)}, session)) == rtos + 2, estimate + 10, chunk=16)
    fired = bench.take({("rto", 0)}, session)[-1][3]
    assert estimate <= fired - start <= estimate + 3, f"RTO {fired - start} us after a dropped sample"
    await bench.segment(session, una=bench.table.nxt[session])

    # Drop the SYN's sample on an RTO
    other = 2 % bench.sessions
    bench.configure(rto_initial=60)
    await bench.wait_us(1)
    await bench.open(other, 77)
    await bench.wait_for(lambda: bench.take({("rto", 0)}, other), 70, chunk=16)
    await bench.segment(other, una=78, credit=4096, wnd_zero=False)
    await bench.set_state(other, ESTABLISHED)
    await bench.idle(SEG_ACTION_CYCLES + 1)
    assert bench.model.timers[other].estimator.srtt8 is None
    start = await bench.send(other, 10)
    await bench.wait_for(lambda: len(bench.take({("rto", 0)}, other)) == 2, 80, chunk=16)
    fired = bench.take({("rto", 0)}, other)[-1][3]
    assert 60 <= fired - start <= 63, f"RTO {fired - start} us after the SYN's dropped sample"
    bench.log("samples and Karn's rule")


@cocotb.test(**watchdog(400_000))
async def many_rtos_in_one_tick(dut):
    """Fourteen RTOs due in one microsecond fire and are re-armed in the same visit."""
    bench = Bench(dut)
    await bench.start(rto_min=50, rto_initial=100, rto_max=100000)
    count = min(14, bench.sessions)
    start = bench.now()
    await bench.wait_for(lambda: bench.now() != start, 2, chunk=1)
    opened = bench.now()
    for session in range(count):
        await bench.open(session, 100 * session)
    assert bench.now() == opened, "opens spread over two microseconds"
    await bench.wait_for(lambda: len(bench.take({("rto", 0)})) == 2 * count, 400)
    first = [o[3] for o in bench.outputs[:count]]
    second = [o[3] for o in bench.outputs[count:2 * count]]
    bench.log(f"first round at {sorted(set(first))}, second at {sorted(set(second))}")
    assert len(set(first)) == 1 and len(set(second)) == 1
    assert 100 <= first[0] - opened <= 101 and 200 <= second[0] - first[0] <= 201


@cocotb.test(**watchdog(600_000))
async def all_sessions_at_once(dut):
    """Every transmit and ACK timer due in one microsecond fires within the bound."""
    bench = Bench(dut, tolerance=2)
    await bench.start(rto_min=50, rto_initial=600, rto_max=100000, delack_time=200)
    for session in range(bench.sessions):
        await bench.establish(session, 1000 * session, rtt=1)

    # Arm every session in one microsecond
    for session in range(bench.sessions):
        await bench.segment(session, ack_delay=True, rcv_nxt=10 + session)
    target = bench.model.timers[bench.sessions - 1].ack_deadline
    rto = bench.model.timers[0].rto
    while bench.now() < target - rto:
        await bench.idle(1)
    for session in range(bench.sessions):
        await bench.send(session, 10)
    await bench.wait_us(target - bench.now() + 600)
    fired = bench.take({("rto", 0)}) + bench.take({("req", REQUEST_ACK)})
    bench.log(f"{len(fired)} expiries in microseconds {sorted(set(o[3] for o in fired))}")
    assert len(fired) >= 2 * bench.sessions

    # Expect every first RTO together
    first = [o[3] for o in bench.take({("rto", 0)})[:bench.sessions]]
    assert len(set(o[1] for o in bench.take({("rto", 0)})[:bench.sessions])) == bench.sessions
    assert max(first) - min(first) <= 1, f"first RTOs spread over {sorted(set(first))}"


@cocotb.test(**watchdog(2_000_000))
async def zero_window_probe(dut):
    """A credit below the effective MSS with nothing outstanding starts probes that back off to RTO_MAX."""
    bench = Bench(dut)
    await bench.start(**FAST_TICK, rto_min=50, rto_initial=100, rto_max=400)
    session = 0
    await bench.establish(session, 9000, rtt=10, credit=100, mss=536)
    await bench.wait_for(lambda: len(bench.take({("req", REQUEST_PROBE)}, session)) == 6, 2000)
    times = [o[3] for o in bench.take({("req", REQUEST_PROBE)}, session)]
    bench.log(f"probe intervals {intervals(times)}")
    assert all(400 <= gap <= 403 for gap in intervals(times)[-2:])

    # Stop the probe with a window
    await bench.segment(session, credit=600)
    probes = len(bench.take({("req", REQUEST_PROBE)}, session))
    await bench.wait_us(1000)
    assert len(bench.take({("req", REQUEST_PROBE)}, session)) == probes

    # Refuse, then send full credit
    await bench.refuse(session)
    await bench.wait_for(lambda: len(bench.take({("req", REQUEST_PROBE)}, session)) == probes + 2, 300)
    await bench.segment(session, credit=700)
    probes = len(bench.take({("req", REQUEST_PROBE)}, session))
    await bench.wait_us(1000)
    assert len(bench.take({("req", REQUEST_PROBE)}, session)) == probes

    # Turn the probe into an RTO
    await bench.segment(session, credit=10)
    await bench.wait_for(lambda: len(bench.take({("req", REQUEST_PROBE)}, session)) == probes + 1, 300)
    await bench.send(session, 10)
    await bench.wait_for(lambda: bench.take({("rto", 0)}, session), 300)
    bench.log("zero-window probe")


@cocotb.test(**watchdog(1_000_000))
async def keepalive(dut):
    """Keepalives after the idle time and every interval, restarted by segments, then a give-up."""
    bench = Bench(dut)
    await bench.start(**FAST_TICK, rto_min=50, rto_initial=100, keepalive_idle=300, keepalive_interval=100, keepalive_count=3)
    session = bench.sessions - 1
    await bench.establish(session, 1, rtt=5)
    await bench.wait_for(lambda: len(bench.take({("req", REQUEST_KEEPALIVE)}, session)) == 2, 600)

    # Restart the idle time
    restart = await bench.segment(session)
    await bench.wait_for(lambda: bench.take({("expire", EXPIRE_KEEPALIVE_GIVE_UP)}, session), 1000)
    times = [o[3] for o in bench.take({("req", REQUEST_KEEPALIVE)}, session)]
    give_up = bench.take({("expire", EXPIRE_KEEPALIVE_GIVE_UP)}, session)[0][3]
    bench.log(f"keepalives at {times}, give-up at {give_up}")
    assert len(times) == 5
    assert 300 <= times[2] - restart <= 303
    assert 100 <= give_up - times[-1] <= 103

    # Take a count of 0 as 1
    await bench.set_state(session, CLOSED)
    bench.configure(keepalive_count=0)
    await bench.wait_us(1)
    await bench.establish(session, 1, rtt=5)
    await bench.wait_for(lambda: len(bench.take({("expire", EXPIRE_KEEPALIVE_GIVE_UP)}, session)) == 2, 600)
    bench.log("keepalive count 0")


@cocotb.test(**watchdog(1_000_000))
async def delayed_ack(dut):
    """Delayed ACK timing, the second full segment, DELACK_TIME 0, and cancels by every ACK source."""
    bench = Bench(dut)
    await bench.start(rto_min=50, rto_initial=100, delack_time=40)
    session = 0
    await bench.establish(session, 1, rtt=5)
    acks = lambda: len(bench.take({("req", REQUEST_ACK)}, session))  # noqa: E731

    # Timer expiry
    start = await bench.segment(session, ack_delay=True, rcv_nxt=1000)
    await bench.wait_for(lambda: acks() == 1, 60, chunk=16)
    assert 40 <= bench.outputs[-1][3] - start <= 43

    # Answer the second full segment
    await bench.segment(session, ack_delay=True, ack_full=True, rcv_nxt=2000)
    await bench.wait_us(5, chunk=16)
    start = await bench.segment(session, ack_delay=True, ack_full=True, rcv_nxt=3000)
    await bench.wait_for(lambda: acks() == 2, 3, chunk=4)
    assert bench.outputs[-1][3] - start <= 1
    await bench.wait_us(100)
    assert acks() == 2

    # Cancel at or above the target
    for source in ("launch", "arb", "rtx"):
        await bench.segment(session, ack_delay=True, rcv_nxt=5000)
        await bench.wait_us(10, chunk=16)
        await bench.ack_report(source, session, 5000 + (source == "rtx"))
        await bench.wait_us(100)
        assert acks() == 2, f"{source} report did not cancel"
    await bench.segment(session, ack_delay=True, rcv_nxt=7000)
    await bench.wait_us(10, chunk=16)
    await bench.ack_report("arb", session, 6999)
    await bench.wait_for(lambda: acks() == 3, 60, chunk=16)

    # Report lower after the arm
    await bench.segment(session, ack_delay=True, rcv_nxt=9000)
    await bench.ack_report("launch", session, 8000)
    await bench.wait_for(lambda: acks() == 4, 60, chunk=16)

    # No delay
    bench.configure(delack_time=0)
    await bench.wait_us(1)
    start = await bench.segment(session, ack_delay=True, rcv_nxt=9500)
    await bench.wait_for(lambda: acks() == 5, 3, chunk=4)
    bench.log("delayed ACK")


@cocotb.test(**watchdog(1_500_000))
async def time_wait_and_close(dut):
    """TIME_WAIT expires after TIME_WAIT_TIME, and CLOSED stops every timer."""
    bench = Bench(dut)
    await bench.start(**FAST_TICK, rto_min=50, rto_initial=100, time_wait=500, keepalive_idle=200, delack_time=100)
    await bench.establish(0, 1, rtt=5)
    start = await bench.set_state(0, TIME_WAIT)
    await bench.segment(0)
    await bench.wait_for(lambda: bench.take({("expire", EXPIRE_TIME_WAIT)}, 0), 600)
    assert 500 <= bench.outputs[-1][3] - start <= 503
    await bench.set_state(0, CLOSED)

    # Arm everything, then close
    session = bench.sessions - 1
    await bench.establish(session, 1, rtt=5, credit=10)
    await bench.send(session, 10)
    await bench.segment(session, ack_delay=True, rcv_nxt=100)
    await bench.refuse(session)
    seen = len(bench.outputs)
    await bench.set_state(session, CLOSED)
    await bench.wait_us(1200)
    assert len(bench.outputs) == seen, f"expiries after CLOSED: {bench.outputs[seen:]}"

    # Close behind an immediate ACK
    bench.configure(delack_time=0)
    for offset in range(SEG_ACTION_CYCLES + 4):
        await bench.establish(session, 1, rtt=1)
        await bench.segment(session, ack_delay=True, rcv_nxt=5)
        if offset:
            await bench.idle(offset)
        await bench.set_state(session, CLOSED)
        await bench.wait_us(5)
    acks = len(bench.take({("req", REQUEST_ACK)}, session))
    dut._log.info("%d immediate ACKs left before the close", acks)
    assert 0 < acks < SEG_ACTION_CYCLES + 4
    bench.log("TIME_WAIT and CLOSED")


@cocotb.test(**watchdog(1_000_000))
async def reset_in_mid_run(dut):
    """Reset with timers armed on every session, then an open in the first cycle after reset."""
    bench = Bench(dut)
    await bench.start(rto_min=50, rto_initial=80, delack_time=30, keepalive_idle=100, keepalive_interval=50)
    for session in range(bench.sessions):
        await bench.establish(session, 7 * session, rtt=2, credit=10 if session % 2 else 4096)
        await bench.segment(session, ack_delay=True, rcv_nxt=1)
    await bench.wait_us(150)
    assert bench.outputs

    await bench.reset(1)
    assert bench.now() == 0
    start = await bench.open(0, 42)
    await bench.wait_for(lambda: bench.take({("rto", 0)}, 0), 100)
    assert 80 <= bench.outputs[0][3] - start <= 83 and len(bench.outputs) == 1
    await bench.set_state(0, CLOSED)
    await bench.wait_us(1000)
    assert len(bench.outputs) == 1
    bench.log("after reset")


@cocotb.test(**watchdog(5_000_000))
async def random_traffic(dut):
    """Random opens, data, ACKs, window changes, refusals, reports and closes on several sessions."""
    bench = Bench(dut, seed=11, tolerance=4)
    await bench.start(rto_min=40, rto_initial=120, rto_max=2000, retry_limit=3, delack_time=25,
                      keepalive_idle=400, keepalive_interval=60, keepalive_count=2, time_wait=300)
    rng = bench.rng
    active = list(range(min(bench.sessions, 6)))
    closed_upto = 0
    for step in range(350):
        session = rng.choice(active)
        state = bench.table.state[session]
        timer = bench.model.timers[session]

        # Close expired sessions
        gave_up = [o[1] for o in bench.outputs[closed_upto:bench.handled] if o[0] == "expire"]
        closed_upto = bench.handled
        for s in gave_up:
            if bench.table.state[s] != CLOSED:
                await bench.set_state(s, CLOSED)

        choice = rng.random()
        if state == CLOSED:
            if choice < 0.3:
                await bench.establish(session, rng.getrandbits(32), rtt=rng.randrange(1, 30),
                                      credit=rng.choice([0, 100, 4096]))
        elif choice < 0.25 and state in (ESTABLISHED, CLOSE_WAIT) and bench.table.credit[session] > 0:
            await bench.send(session, rng.randrange(1, 200))
        elif choice < 0.5:
            una = bench.table.una[session]
            outstanding = (bench.table.nxt[session] - una) & MASK32
            new_una = (una + rng.randrange(outstanding + 1)) & MASK32 if rng.random() < 0.7 else None
            await bench.segment(session, una=new_una, credit=rng.choice([None, 0, 300, 4096]),
                                ack_delay=rng.random() < 0.4, ack_full=rng.random() < 0.5,
                                rcv_nxt=rng.getrandbits(32))
        elif choice < 0.55:
            await bench.refuse(session)
        elif choice < 0.6:
            await bench.rtx_sent(session)
        elif choice < 0.7 and timer.ack_armed:
            value = (timer.ack_target + rng.randrange(-5, 5)) & MASK32
            await bench.ack_report(rng.choice(["launch", "arb", "rtx"]), session, value)
        elif choice < 0.72:
            await bench.set_state(session, CLOSED if state == TIME_WAIT else rng.choice([CLOSE_WAIT, TIME_WAIT, CLOSED]))
        await bench.wait_us(rng.choice([0, 1, 4, 12, 40]), chunk=16)
        if step % 100 == 99:
            bench.log(f"step {step + 1}")
    await bench.wait_us(2200)
    assert bench.model.checked > 100


@cocotb.test(**watchdog(2_500_000))
async def ack_meets_order_end(dut):
    """An order that ends near an ACK of the same session, in the same cycle or close behind it."""
    bench = Bench(dut)
    await bench.start(**FAST_TICK, rto_min=50, rto_initial=100, rto_max=1000)
    session = 3 % bench.sessions
    await bench.establish(session, 0xFFFFFF00, rtt=5)
    rtos = lambda: len(bench.take({("rto", 0)}, session))  # noqa: E731
    for offset in range(-3, SEG_ACTION_CYCLES + 4):
        for empties in (True, False):
            await bench.send(session, 40)
            await bench.wait_us(20, chunk=16)
            una = bench.table.nxt[session] if empties else None
            if offset < 0:
                await bench.send(session, 60)
                await bench.idle(-offset - 1)
                await bench.segment(session, una=una, credit=4096)
            elif offset == 0:
                await bench.segment(session, una=una, credit=4096, send=60)
            else:
                await bench.segment(session, una=una, credit=4096)
                await bench.idle(offset - 1)
                await bench.send(session, 60)
            fired = rtos()

            # Expect the order's RTO
            await bench.wait_for(lambda: rtos() > fired, 1100, chunk=32)
            await bench.segment(session, una=bench.table.nxt[session], credit=4096)
            await bench.idle(SEG_ACTION_CYCLES + 1)
        dut._log.info("order end %d cycles after the ACK: RTO kept", offset)
    bench.log("ACK and order end")


@cocotb.test(**watchdog(1_000_000))
async def delayed_ack_holds_deadline(dut):
    """A second segment raises the target but not the deadline, and a cancel clears the full-size count."""
    bench = Bench(dut)
    await bench.start(rto_min=50, rto_initial=100, delack_time=40)
    session = bench.sessions - 1
    await bench.establish(session, 1, rtt=5)
    acks = lambda: len(bench.take({("req", REQUEST_ACK)}, session))  # noqa: E731

    # Deadline from the first segment
    start = await bench.segment(session, ack_delay=True, rcv_nxt=1000)
    await bench.wait_us(25, chunk=16)
    await bench.segment(session, ack_delay=True, rcv_nxt=2000)
    await bench.wait_for(lambda: acks() == 1, 60, chunk=16)
    sent = bench.take({("req", REQUEST_ACK)}, session)[-1][3]
    dut._log.info("delayed ACK %d us after the first segment", sent - start)
    assert 40 <= sent - start <= 43

    # Cancel each step of the target
    await bench.segment(session, ack_delay=True, rcv_nxt=3000)
    await bench.wait_us(5, chunk=16)
    await bench.segment(session, ack_delay=True, rcv_nxt=4000)
    await bench.wait_us(2, chunk=16)
    await bench.ack_report("launch", session, 3000)
    await bench.wait_for(lambda: acks() == 2, 60, chunk=16)

    # Clear the held full segment
    await bench.segment(session, ack_delay=True, ack_full=True, rcv_nxt=5000)
    await bench.wait_us(3, chunk=16)
    await bench.ack_report("arb", session, 5000)
    await bench.wait_us(3, chunk=16)
    start = await bench.segment(session, ack_delay=True, ack_full=True, rcv_nxt=6000)
    await bench.wait_us(5, chunk=16)
    assert acks() == 2, "full-size segment answered at once after a cancel"
    await bench.wait_for(lambda: acks() == 3, 60, chunk=16)
    assert 40 <= bench.take({("req", REQUEST_ACK)}, session)[-1][3] - start <= 43
    bench.log("delayed ACK deadline")


@cocotb.test(**watchdog(3_000_000))
async def use_chosen_again(dut):
    """A state write or a refusal in any cycle around a segment's action still starts the right use."""
    bench = Bench(dut)
    await bench.start(**FAST_TICK, rto_min=50, rto_initial=60, rto_max=400, keepalive_idle=80, keepalive_interval=50,
                      keepalive_count=2)
    session = 5 % bench.sessions
    for offset in range(SEG_ACTION_CYCLES + 4):
        for credit in (0, 4096):
            # Go quiet after the SYN-ACK
            await bench.open(session, 1000 * offset)
            await bench.wait_us(5, chunk=16)
            await bench.segment(session, una=(1000 * offset + 1) & MASK32, credit=credit, wnd_zero=False)
            await bench.idle(offset)
            await bench.set_state(session, ESTABLISHED)
            kind = ("req", REQUEST_PROBE if credit == 0 else REQUEST_KEEPALIVE)
            await bench.wait_for(lambda: bench.take({kind}, session), 100, chunk=16)
            await bench.set_state(session, CLOSED)
            bench.outputs.clear()
            bench.handled = 0
        dut._log.info("state write %d cycles after the segment: use started", offset)

    # Refuse around the emptying ACK
    bench.configure(keepalive_idle=0)
    await bench.wait_us(1)
    await bench.establish(session, 7, rtt=5, credit=4096)
    for offset in range(SEG_ACTION_CYCLES + 4):
        await bench.send(session, 100)
        await bench.wait_us(3, chunk=16)
        await bench.segment(session, una=bench.table.nxt[session], credit=4096)
        await bench.idle(offset)
        await bench.refuse(session)
        probes = len(bench.take({("req", REQUEST_PROBE)}, session))
        await bench.wait_for(lambda: len(bench.take({("req", REQUEST_PROBE)}, session)) > probes, 120, chunk=16)

        # End the probe with a window
        await bench.segment(session, credit=4096)
        await bench.idle(SEG_ACTION_CYCLES + 1)
        dut._log.info("refusal %d cycles after the segment: probe started", offset)
    bench.log("use chosen again")


@cocotb.test(**watchdog(2_000_000))
async def rto_into_zero_window(dut):
    """An RTO expiry into a zero window probes, backs off and never gives up; an open window counts retries again."""
    bench = Bench(dut)
    await bench.start(**FAST_TICK, rto_min=50, rto_initial=60, rto_max=400, retry_limit=2)
    session = 0
    await bench.establish(session, 500, rtt=5)
    await bench.send(session, 100)
    await bench.segment(session, credit=0, wnd_zero=True)
    await bench.wait_for(lambda: len(bench.take({("req", REQUEST_PROBE)}, session)) == 6, 2500)
    times = [o[3] for o in bench.take({("req", REQUEST_PROBE)}, session)]
    bench.log(f"zero-window RTO probes, intervals {intervals(times)}")
    assert not bench.take({("rto", 0), ("expire", EXPIRE_RTX_GIVE_UP)}, session)
    assert all(400 <= gap <= 403 for gap in intervals(times)[-2:])

    # Open the window until the give-up
    await bench.segment(session, credit=4096, wnd_zero=False)
    await bench.wait_for(lambda: bench.take({("expire", EXPIRE_RTX_GIVE_UP)}, session), 1400)
    assert len(bench.take({("rto", 0)}, session)) == 2
    bench.log("RTO into a zero window")


@cocotb.test(**watchdog(2_500_000))
async def rto_in_syn_sent(dut):
    """In SYN_SENT the peer's window is still zero, and every RTO expiry resends the SYN, backs off and counts
    toward the give-up. Once synchronized, the same zero window makes the RTO probe without a limit."""
    bench = Bench(dut)
    await bench.start(**FAST_TICK, rto_min=50, rto_initial=60, rto_max=400, retry_limit=3)
    session = 3 % bench.sessions
    resends = {("rto", 0), ("expire", EXPIRE_RTX_GIVE_UP)}
    requests = {("req", REQUEST_ACK), ("req", REQUEST_PROBE), ("req", REQUEST_KEEPALIVE)}

    # Lose every SYN
    start = await bench.open(session, 0xFFFFFFFF)
    await bench.wait_for(lambda: bench.take({("expire", EXPIRE_RTX_GIVE_UP)}, session), 1200)
    fired = bench.take(resends, session)
    gaps = intervals([start] + [o[3] for o in fired])
    bench.log(f"SYN_SENT expiries {[o[0] for o in fired]}, intervals {gaps}")
    assert [o[0] for o in fired] == ["rto", "rto", "rto", "expire"], f"expiries {fired}, expected 3 RTOs and a give-up"
    for gap, expected in zip(gaps, [60, 120, 240, 400]):
        assert expected <= gap <= expected + 3, f"SYN_SENT RTO interval {gap}, expected {expected}"
    assert not bench.take(requests, session), f"requests in SYN_SENT: {bench.take(requests, session)}"
    await bench.set_state(session, CLOSED)
    await bench.wait_us(5, chunk=16)

    # Lose the first SYN, then take a SYN-ACK that opens no window
    await bench.open(session, 700)
    await bench.wait_for(lambda: len(bench.take(resends, session)) == 5, 80, chunk=16)
    assert not bench.take(requests, session)
    await bench.segment(session, una=701, credit=0)
    await bench.set_state(session, ESTABLISHED)
    await bench.idle(SEG_ACTION_CYCLES + 1)
    assert bench.table.wnd_zero[session]

    # Send the FIN into the zero window
    await bench.set_state(session, FIN_WAIT_1)
    await bench.send(session, 1)
    probes = len(bench.take({("req", REQUEST_PROBE)}, session))
    await bench.wait_for(lambda: len(bench.take({("req", REQUEST_PROBE)}, session)) >= probes + 6, 2500)
    times = [o[3] for o in bench.take({("req", REQUEST_PROBE)}, session)][probes:]
    bench.log(f"FIN_WAIT_1 zero-window RTO probes, intervals {intervals(times)}")
    assert len(bench.take(resends, session)) == 5, "RTO or give-up once synchronized into a zero window"
    assert all(400 <= gap <= 403 for gap in intervals(times)[-2:])
    await bench.set_state(session, CLOSED)
    bench.log("RTO in SYN_SENT")


@cocotb.test(**watchdog(2_000_000))
async def ack_clears_backoff(dut):
    """An ACK that leaves nothing outstanding clears the backoff and the retry count."""
    bench = Bench(dut)
    await bench.start(**FAST_TICK, rto_min=50, rto_initial=60, rto_max=1000, retry_limit=3)
    session = 2 % bench.sessions
    await bench.establish(session, 64, rtt=5)
    await bench.send(session, 10)
    await bench.wait_for(lambda: len(bench.take({("rto", 0)}, session)) == 2, 300)
    await bench.segment(session, una=bench.table.nxt[session])
    await bench.idle(SEG_ACTION_CYCLES + 1)
    base = bench.model.timers[session].estimator.rto(bench.config)

    # Retry at the base RTO
    start = await bench.send(session, 10)
    await bench.wait_for(lambda: bench.take({("expire", EXPIRE_RTX_GIVE_UP)}, session), 2000)
    fired = [o[3] for o in bench.take({("rto", 0), ("expire", EXPIRE_RTX_GIVE_UP)}, session)][2:]
    gaps = intervals([start] + fired)
    bench.log(f"RTO base {base}, intervals after the ACK {gaps}")
    assert len(fired) == 4
    assert base <= gaps[0] <= base + 3


@cocotb.test(**watchdog(1_000_000))
async def shortest_delays(dut):
    """Delays configured as 0 still put every deadline at least 1 us ahead."""
    bench = Bench(dut, tolerance=2)
    await bench.start(rto_min=0, rto_initial=0, rto_max=0, retry_limit=20, time_wait=0, keepalive_idle=1,
                      keepalive_interval=0, keepalive_count=10)
    start = await bench.open(0, 9)
    await bench.wait_for(lambda: bench.take({("expire", EXPIRE_RTX_GIVE_UP)}, 0), 200)
    fired = [o[3] for o in bench.take({("rto", 0), ("expire", EXPIRE_RTX_GIVE_UP)}, 0)]
    gaps = intervals([start] + fired)
    bench.log(f"RTO intervals {gaps}")
    assert len(fired) == 21 and min(gaps) >= 1
    await bench.set_state(0, CLOSED)

    # TIME_WAIT and keepalives
    session = bench.sessions - 1
    await bench.establish(session, 1, rtt=2)
    await bench.wait_for(lambda: bench.take({("expire", EXPIRE_KEEPALIVE_GIVE_UP)}, session), 200)
    times = [o[3] for o in bench.take({("req", REQUEST_KEEPALIVE), ("expire", EXPIRE_KEEPALIVE_GIVE_UP)}, session)]
    assert len(times) == 11 and min(intervals(times)) >= 1
    await bench.set_state(session, CLOSED)
    await bench.establish(session, 1, rtt=2)
    start = await bench.set_state(session, TIME_WAIT)
    await bench.wait_for(lambda: bench.take({("expire", EXPIRE_TIME_WAIT)}, session), 20)
    assert bench.take({("expire", EXPIRE_TIME_WAIT)}, session)[0][3] - start >= 1
    bench.log("shortest delays")


@cocotb.test(**watchdog(4_000_000))
async def expiry_against_writes(dut):
    """Refusals or state writes on one session every microsecond, at every phase of the tick, never hold
    off its RTO or then its zero-window probe."""
    bench = Bench(dut)
    await bench.start(**FAST_TICK, rto_min=50, rto_initial=60, rto_max=400)
    session = 1 % bench.sessions
    period = FAST_TICK["tick_modulus"] // FAST_TICK["tick_increment"]

    async def align(phase):
        start = bench.now()
        while bench.now() == start:
            await bench.idle(1)
        await bench.idle(phase)

    async def write_until(write, kind, phase):
        """Write once a microsecond at the phase until the session's timer fires; the model fails an overdue one."""
        seen = len(bench.take({kind}, session))
        await align(phase)
        while len(bench.take({kind}, session)) == seen:
            if write == "refused":
                await bench.refuse(session)
            else:
                await bench.set_state(session, ESTABLISHED)
            await bench.idle(period - 1)
        return bench.take({kind}, session)[-1][3]

    for write in ("refused", "state"):
        for phase in range(period):
            await bench.establish(session, 1000 * phase, rtt=2)
            sent = await bench.send(session, 100)
            fired = await write_until(write, ("rto", 0), phase)
            rto = fired - sent

            # Empty the flight below the MSS
            acked = await bench.segment(session, una=bench.table.nxt[session], credit=100)
            probed = await write_until(write, ("req", REQUEST_PROBE), phase)
            dut._log.info("%s every us at phase %d: RTO after %d us, probe %d us after the ACK",
                          write, phase, rto, probed - acked)
            await bench.set_state(session, CLOSED)
    bench.log("expiries against writes")


@cocotb.test(**watchdog(1_000_000))
async def ack_report_meets_arm(dut):
    """An ACK report in the cycle of the segment that arms or raises the delayed ACK is compared with that
    segment's RCV.NXT, and one in the cycle before it leaves the segment a fresh delay."""
    bench = Bench(dut)
    await bench.start(rto_min=50, rto_initial=100, delack_time=40)
    session = 1 % bench.sessions
    await bench.establish(session, 1, rtt=5)
    acks = lambda: len(bench.take({("req", REQUEST_ACK)}, session))  # noqa: E731

    for source in ("launch", "arb", "rtx"):
        # Arm and report together
        base = acks()
        await bench.segment(session, ack_delay=True, rcv_nxt=1000, report=(source, 1000))
        await bench.wait_us(80)
        assert acks() == base, f"{source}: ACK sent again after a frame carried it"

        # Report one below the target
        start = await bench.segment(session, ack_delay=True, rcv_nxt=2000, report=(source, 1999))
        await bench.wait_for(lambda: acks() == base + 1, 60, chunk=16)
        assert 40 <= bench.take({("req", REQUEST_ACK)}, session)[-1][3] - start <= 43
        await bench.wait_us(80)
        assert acks() == base + 1

        # Raise a pending target
        await bench.segment(session, ack_delay=True, rcv_nxt=3000)
        await bench.wait_us(5, chunk=16)
        await bench.segment(session, ack_delay=True, rcv_nxt=4000, report=(source, 4000))
        await bench.wait_us(80)
        assert acks() == base + 1, f"{source}: raised ACK sent after a frame carried it"

        # Report before a segment
        await bench.segment(session, ack_delay=True, rcv_nxt=5000)
        await bench.wait_us(20, chunk=16)
        await bench.idle(SEG_SPACING)
        await bench.ack_report(source, session, 5000)
        start = await bench.segment(session, ack_delay=True, rcv_nxt=6000)
        await bench.wait_for(lambda: acks() == base + 2, 60, chunk=16)
        assert 40 <= bench.take({("req", REQUEST_ACK)}, session)[-1][3] - start <= 43
        await bench.wait_us(80)
        assert acks() == base + 2
        dut._log.info("%s report against a same-cycle arm: one ACK each", source)
    bench.log("ACK report meets arm")


@cocotb.test(**watchdog(1_000_000))
async def time_wait_restart(dut):
    """A FIN received in TIME_WAIT restarts the TIME_WAIT time, a segment without FIN does not."""
    bench = Bench(dut)
    await bench.start(**FAST_TICK, rto_min=50, rto_initial=100, time_wait=300)
    session = 3 % bench.sessions
    await bench.establish(session, 5, rtt=5)
    await bench.set_state(session, TIME_WAIT)
    await bench.wait_us(100, chunk=16)
    await bench.segment(session)
    await bench.wait_us(100, chunk=16)
    again = await bench.segment(session, fin=True)
    await bench.wait_for(lambda: bench.take({("expire", EXPIRE_TIME_WAIT)}, session), 400)
    closed = bench.take({("expire", EXPIRE_TIME_WAIT)}, session)[0][3]
    bench.log(f"TIME_WAIT ended {closed - again} us after the FIN sent again")
    assert 300 <= closed - again <= 303


async def next_tick(bench):
    """Wait for TIME_NOW to advance, so that the next events keep their phase in the tick."""
    start = bench.now()
    while bench.now() == start:
        await bench.idle(1)


async def meet(bench, offset, event):
    """Wait until the cycle offset from the expected expiry's action, then drive the event there."""
    wait = offset - int(bench.dut.cycle_count.value)
    assert wait >= 0, f"event {-wait} cycles too late"
    await bench.idle(wait)
    now = await event()
    assert bench.drive_cycle == offset, f"event in cycle {bench.drive_cycle}, wanted {offset}"
    return now


def expiries_in(bench, kinds, session, first):
    return [o for o in bench.take(kinds, session) if o[4] > first]


@cocotb.test(**watchdog(3_000_000))
async def time_wait_fin_meets_expiry(dut):
    """A FIN received in TIME_WAIT up to the cycle in which the TIME_WAIT expiry acts restarts the timer and
    drops that expiry; a FIN after it leaves the expiry as it was."""
    bench = Bench(dut)
    await bench.start(**FAST_TICK, rto_min=50, rto_initial=100, time_wait=20)
    session = 2 % bench.sessions
    time_wait = {("expire", EXPIRE_TIME_WAIT)}

    async def enter():
        await bench.establish(session, 7, rtt=2)
        await next_tick(bench)
        await bench.set_state(session, TIME_WAIT)
        return bench.drive_cycle

    # Time the expiry without a FIN
    entered = await enter()
    await bench.wait_for(lambda: expiries_in(bench, time_wait, session, entered), 30, chunk=8)
    delay = expiries_in(bench, time_wait, session, entered)[0][4] - entered
    await bench.set_state(session, CLOSED)
    dut._log.info("TIME_WAIT expiry leaves %d cycles after the write", delay)

    for offset in range(-16, 6):
        entered = await enter()
        expected = entered + delay
        fin = await meet(bench, expected - 1 + offset, lambda: bench.segment(session, fin=True))
        await bench.wait_for(lambda: expiries_in(bench, time_wait, session, entered), 30, chunk=8)
        closed = expiries_in(bench, time_wait, session, entered)[0]
        if offset <= 0:
            assert closed[4] != expected and closed[3] - fin >= 20, \
                f"FIN {offset} cycles from the action: TIME_WAIT ended {closed[3] - fin} us after it"
        else:
            assert closed[4] == expected, f"FIN {offset} cycles after the action moved the expiry"
        dut._log.info("FIN %+d cycles from the action: TIME_WAIT ended %d us after it", offset, closed[3] - fin)
        await bench.set_state(session, CLOSED)
    bench.log("FIN meets TIME_WAIT expiry")


@cocotb.test(**watchdog(4_000_000))
async def close_meets_expiry(dut):
    """A write of CLOSED or TIME_WAIT up to the cycle in which a give-up acts cancels it; one after it leaves
    the give-up."""
    bench = Bench(dut)
    await bench.start(**FAST_TICK, rto_min=50, rto_initial=50, retry_limit=0, time_wait=20)
    session = 1 % bench.sessions
    give_up = {("expire", EXPIRE_RTX_GIVE_UP)}
    time_wait = {("expire", EXPIRE_TIME_WAIT)}

    async def arm():
        await bench.establish(session, 11, rtt=2)
        await next_tick(bench)
        await bench.send(session, 10)
        return bench.drive_cycle

    # Time the give-up of the first RTO expiry
    sent = await arm()
    await bench.wait_for(lambda: expiries_in(bench, give_up, session, sent), 60, chunk=8)
    delay = expiries_in(bench, give_up, session, sent)[0][4] - sent
    await bench.set_state(session, CLOSED)
    dut._log.info("give-up leaves %d cycles after the SND.NXT write", delay)

    for state in (CLOSED, TIME_WAIT):
        for offset in MEET_OFFSETS:
            sent = await arm()
            expected = sent + delay
            await meet(bench, expected - 1 + offset, lambda: bench.set_state(session, state))
            if state == TIME_WAIT:
                await bench.wait_for(lambda: expiries_in(bench, time_wait, session, sent), 30, chunk=8)
                await bench.set_state(session, CLOSED)
            else:
                await bench.wait_us(5, chunk=8)
            seen = expiries_in(bench, give_up, session, sent)
            if offset <= 0:
                assert not seen, f"state {state} {offset} cycles from the action: give-up {seen}"
            else:
                assert [o[4] for o in seen] == [expected], f"state {state} {offset} cycles after the action: {seen}"
            dut._log.info("state %d %+d cycles from the action: %d give-ups", state, offset, len(seen))
            if bench.table.state[session] != CLOSED:
                await bench.set_state(session, CLOSED)
    bench.log("CLOSED and TIME_WAIT meet a give-up")


@cocotb.test(**watchdog(4_000_000))
async def refusal_meets_keepalive(dut):
    """A refusal for credit up to the cycle in which a keepalive expiry acts re-evaluates the timer and drops the
    keepalive, and the probe follows; one after it leaves the keepalive."""
    bench = Bench(dut)
    await bench.start(**FAST_TICK, rto_min=50, rto_initial=50, keepalive_idle=30, keepalive_interval=30)
    session = 3 % bench.sessions
    keepalive = {("req", REQUEST_KEEPALIVE)}
    probe = {("req", REQUEST_PROBE)}

    async def arm():
        await bench.establish(session, 13, rtt=2)
        await bench.wait_us(2, chunk=8)
        await next_tick(bench)
        await bench.segment(session)
        return bench.drive_cycle

    # Time the keepalive after a segment
    received = await arm()
    await bench.wait_for(lambda: expiries_in(bench, keepalive, session, received), 40, chunk=8)
    delay = expiries_in(bench, keepalive, session, received)[0][4] - received
    await bench.set_state(session, CLOSED)
    dut._log.info("keepalive leaves %d cycles after the segment", delay)

    for offset in MEET_OFFSETS:
        received = await arm()
        expected = received + delay
        await meet(bench, expected - 1 + offset, lambda: bench.refuse(session))
        await bench.wait_for(lambda: expiries_in(bench, probe, session, received), 60, chunk=8)
        seen = [o[4] for o in expiries_in(bench, keepalive, session, received)]
        if offset <= 0:
            assert not seen, f"refusal {offset} cycles from the action: keepalive in cycles {seen}"
        else:
            assert seen == [expected], f"refusal {offset} cycles after the action: keepalive in cycles {seen}"
        dut._log.info("refusal %+d cycles from the action: %d keepalives, then a probe", offset, len(seen))
        await bench.set_state(session, CLOSED)
    bench.log("refusal meets keepalive")


@cocotb.test(**watchdog(3_000_000))
async def send_meets_time_wait(dut):
    """An SND.NXT write just after the session enters TIME_WAIT, with a segment of the session in flight,
    never arms the RTO, and TIME_WAIT ends at its own deadline. One after the TIME_WAIT expiry has acted and
    before the CLOSED write sends nothing."""
    bench = Bench(dut)
    await bench.start(**FAST_TICK, rto_min=50, rto_initial=100, time_wait=30)
    session = 1 % bench.sessions
    time_wait = {("expire", EXPIRE_TIME_WAIT)}
    retransmit = {("rto", 0), ("expire", EXPIRE_RTX_GIVE_UP)}

    # Enter TIME_WAIT in each cycle up to the segment's action, and send 1 to 3 cycles later
    for entry in range(1, SEG_ACTION_CYCLES + 2):
        for behind in (1, 2, 3):
            await bench.establish(session, 17, rtt=2)
            await bench.segment(session)
            received = bench.drive_cycle
            start = await meet(bench, received + entry, lambda: bench.set_state(session, TIME_WAIT))
            entered = bench.drive_cycle
            await bench.idle(behind - 1)
            await bench.send(session, 10)
            await bench.wait_for(lambda: expiries_in(bench, time_wait, session, entered), 40, chunk=8)
            closed = expiries_in(bench, time_wait, session, entered)[0][3]
            assert 30 <= closed - start <= 33, \
                f"TIME_WAIT {entry} cycles after the segment, send {behind} later: ended after {closed - start} us"
            assert not expiries_in(bench, retransmit, session, entered)
            await bench.set_state(session, CLOSED)
        dut._log.info("TIME_WAIT %d cycles after the segment, sends 1 to 3 cycles later: kept", entry)

    # Time the TIME_WAIT expiry of a session with nothing in flight
    async def enter():
        await bench.establish(session, 19, rtt=2)
        await next_tick(bench)
        await bench.set_state(session, TIME_WAIT)
        return bench.drive_cycle

    entered = await enter()
    await bench.wait_for(lambda: expiries_in(bench, time_wait, session, entered), 40, chunk=8)
    delay = expiries_in(bench, time_wait, session, entered)[0][4] - entered
    await bench.set_state(session, CLOSED)

    # Send 1 to 5 cycles after the expiry acts, before control writes CLOSED 7 cycles after the expiry. The
    # write may arm the RTO, and the CLOSED write stops it again, so nothing follows.
    for behind in range(1, 6):
        entered = await enter()
        expected = entered + delay
        await meet(bench, expected - 1 + behind, lambda: bench.send(session, 10))
        await meet(bench, expected + 7, lambda: bench.set_state(session, CLOSED))
        assert [o[4] for o in expiries_in(bench, time_wait, session, entered)] == [expected]
        closed = bench.drive_cycle
        await bench.wait_us(3 * bench.config["rto_initial"], chunk=64)
        later = [o for o in bench.outputs if o[1] == session and o[4] > closed]
        assert not later, f"send {behind} cycles after the TIME_WAIT expiry: {later} after CLOSED"
        dut._log.info("send %d cycles after the TIME_WAIT expiry acts, CLOSED after it: nothing follows", behind)
    bench.log("SND.NXT write meets TIME_WAIT")


# Group tests of similar length for parallel runs
GROUPS = {
    "timing": ["tick_rate", "tick_rate_change", "many_rtos_in_one_tick", "all_sessions_at_once", "delayed_ack",
               "reset_in_mid_run", "delayed_ack_holds_deadline", "shortest_delays", "ack_report_meets_arm"],
    "transmit": ["rto_backoff_and_give_up", "rtt_estimate_and_karn", "zero_window_probe", "keepalive",
                 "time_wait_and_close", "ack_meets_order_end", "use_chosen_again", "rto_into_zero_window",
                 "rto_in_syn_sent", "ack_clears_backoff", "time_wait_restart"],
    "expiry_against_writes": ["expiry_against_writes"],
    "meets_expiry": ["time_wait_fin_meets_expiry", "close_meets_expiry", "refusal_meets_keepalive",
                     "send_meets_time_wait"],
    "rto_one_second": ["rto_one_second"],
    "random_traffic": ["random_traffic"],
}


# The wheel's units in dependency order, and those with a bound checker
UNITS = ["tick", "slots", "state", "expiry", "rtt", "wheel"]
CHECKED = ["tick", "slots", "state", "expiry", "wheel"]


# Run the large build's 1 s RTO under make test-long, the small build's in make test
@pytest.mark.parametrize("build, group", [
    pytest.param(build, group, marks=[pytest.mark.long] if (build, group) == ("large", "rto_one_second") else [])
    for build in ("large", "small") for group in GROUPS])
def test_timer_wheel_runner(build, group):
    from sim import DV, LARGE, RTL, SMALL, run

    params = LARGE if build == "large" else SMALL
    here = Path(__file__).resolve().parent
    run(
        top="coa_timer_wheel_tb",
        sources=[here / "coa_timer_wheel_tb.v", *(RTL / f"coa_timer_{unit}.v" for unit in UNITS), RTL / "coa_ram_sp.v",
                 *(DV / "checkers" / f"coa_timer_{unit}_checker.sv" for unit in CHECKED)],
        test_module="test_timer_wheel",
        test_dir=here,
        build_name=f"core/timer_wheel_{build}",
        parameters={"SESSION_WIDTH": params["SESSION_WIDTH"]},
        testcase=GROUPS[group] if len(GROUPS[group]) > 1 else group,
        extra_env={"TW_SESSION_WIDTH": str(params["SESSION_WIDTH"])},
    )
