# Risk rate limiter tests

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from clock_reset import start_in_reset  # noqa: E402

TOKEN = 256
WORD_RATE = 0
WORD_BURST = 1
WORD_TOKENS = 2

# Cycles from the take of a host access to its answer, as built
CONFIG_READ_LATENCY = 2
LATENCY = 1


class RateModel:
    """Token buckets, tick and refill passes written from the rate bucket rules, one cycle per step.

    Within one cycle a visit is applied first, then a give, then a take, each capped at the
    burst the bucket had when it was read: a visit uses the rate and burst written two or more
    cycles earlier, a give the burst written one or more cycles earlier.
    """

    def __init__(self, session_width):
        self.sessions = 1 << session_width
        self.rate = [None] * self.sessions
        self.burst = [None] * self.sessions
        self.reset()

    def reset(self):
        self.tokens = [0] * self.sessions
        self.phase = 0
        self.pass_start = None
        self.queued = False
        self.lost = 0
        self.busy = False
        self.request = None
        self.answers = {}
        self.checks = {}
        self.starts = {}
        self.rate_prev = list(self.rate)
        self.burst_prev = list(self.burst)

    def visit(self, cycle):
        if self.pass_start is not None and self.pass_start < cycle <= self.pass_start + self.sessions:
            return cycle - self.pass_start - 1
        return None

    def step(self, cycle, inputs):
        out = {"ready": not self.busy, "done": self.answers.pop(cycle, None), "check": self.checks.pop(cycle, None)}
        if out["done"] is not None:
            self.busy = False

        # Compare the trigger's bucket in cycle 1
        session = self.starts.pop(cycle - 1, None)
        if session is not None:
            self.checks[cycle + 1] = int(self.tokens[session] >= TOKEN)
        if inputs.get("start") is not None:
            self.starts[cycle] = inputs["start"]

        # Host request
        host = inputs.get("host")
        if host is not None:
            assert out["ready"], "stimulus offered a host request while the model is busy"
            self.request = dict(host)
            self.busy = True
        writes = []
        if self.request is not None:
            request = self.request
            session = request["index"]
            if request["select"] != 0 or (request["word"] not in (WORD_RATE, WORD_BURST, WORD_TOKENS)):
                self.answers[cycle + LATENCY] = 0
                self.request = None
            elif request["word"] == WORD_TOKENS:
                self.answers[cycle + LATENCY] = 0 if request["write"] else self.tokens[session]
                self.request = None
            elif request["write"]:
                writes.append((request["word"], session, request["wdata"] & 0xFFFF))
                self.answers[cycle + LATENCY] = 0
                self.request = None
            elif inputs.get("give") is None:
                table = self.burst if request["word"] == WORD_BURST else self.rate
                self.answers[cycle + CONFIG_READ_LATENCY] = table[session]
                self.request = None

        # Tick and refill pass
        visit = self.visit(cycle)
        if self.pass_start is not None and cycle == self.pass_start + self.sessions and self.queued:
            self.pass_start = cycle
            self.queued = False
        total = self.phase + inputs["increment"]
        tick = total >= inputs["modulus"]
        self.phase = (total - inputs["modulus"]) if tick else total
        if tick:
            if self.pass_start is not None and cycle + 1 <= self.pass_start + self.sessions:
                if self.queued:
                    self.lost += 1
                self.queued = True
            else:
                self.pass_start = cycle
        out["visit"] = visit

        # Apply visit, give and take
        if visit is not None:
            cap = TOKEN * self.burst_prev[visit]
            self.tokens[visit] = min(self.tokens[visit] + self.rate_prev[visit], cap)
        if inputs.get("give") is not None:
            session = inputs["give"]
            self.tokens[session] = min(self.tokens[session] + TOKEN, TOKEN * self.burst[session])
        if inputs.get("take") is not None:
            session = inputs["take"]
            self.tokens[session] = max(self.tokens[session] - TOKEN, 0)

        # Apply the host writes for later cycles
        self.rate_prev = list(self.rate)
        self.burst_prev = list(self.burst)
        for word, session, value in writes:
            (self.rate if word == WORD_RATE else self.burst)[session] = value
        return out


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.session_width = int(os.environ["RATE_SESSION_WIDTH"])
        self.sessions = 1 << self.session_width
        self.model = RateModel(self.session_width)
        self.cycle = 0
        self.increment = 64
        self.modulus = 20625
        self.counts = {"checks": 0, "ok": 0, "refused": 0, "token_reads": 0, "full_gives": 0, "capped": 0,
                       "takes": 0, "gives": 0, "visits": 0, "config_reads": 0}
        self.idle()

    def idle(self):
        dut = self.dut
        dut.order_start.value = 0
        dut.s_trig_session.value = 0
        dut.s_take_valid.value = 0
        dut.s_take_session.value = 0
        dut.s_give_valid.value = 0
        dut.s_give_session.value = 0
        dut.s_host_valid.value = 0
        dut.s_host_write.value = 0
        dut.s_host_select.value = 0
        dut.s_host_index.value = 0
        dut.s_host_word.value = 0
        dut.s_host_wdata.value = 0
        dut.cfg_tick_increment.value = self.increment
        dut.cfg_tick_modulus.value = self.modulus

    def drive(self, inputs):
        dut = self.dut
        self.idle()
        if inputs.get("start") is not None:
            dut.order_start.value = 1
            dut.s_trig_session.value = inputs["start"]
        if inputs.get("take") is not None:
            dut.s_take_valid.value = 1
            dut.s_take_session.value = inputs["take"]
        if inputs.get("give") is not None:
            dut.s_give_valid.value = 1
            dut.s_give_session.value = inputs["give"]
        host = inputs.get("host")
        if host is not None:
            dut.s_host_valid.value = 1
            dut.s_host_write.value = host["write"]
            dut.s_host_select.value = host["select"]
            dut.s_host_index.value = host["index"]
            dut.s_host_word.value = host["word"]
            dut.s_host_wdata.value = host["wdata"]

    async def step(self, inputs=None):
        dut = self.dut
        inputs = dict(inputs or {})
        inputs["increment"] = self.increment
        inputs["modulus"] = self.modulus
        self.drive(inputs)
        await ReadOnly()
        before = None
        if inputs.get("give") is not None:
            before = self.model.tokens[inputs["give"]]
        expected = self.model.step(self.cycle, inputs)
        where = f"cycle {self.cycle}"
        assert int(dut.s_host_ready.value) == int(expected["ready"]), f"{where}: s_host_ready"
        done = int(dut.m_host_done.value)
        assert done == int(expected["done"] is not None), f"{where}: m_host_done {done}"
        if done:
            rdata = int(dut.m_host_rdata.value)
            assert rdata == expected["done"], f"{where}: m_host_rdata {rdata:#x} expected {expected['done']:#x}"
        valid = int(dut.rate_ok_valid.value)
        assert valid == int(expected["check"] is not None), f"{where}: rate_ok_valid {valid}"
        if valid:
            ok = int(dut.rate_ok.value)
            assert ok == expected["check"], f"{where}: rate_ok {ok} expected {expected['check']}"
            self.counts["checks"] += 1
            self.counts["ok" if ok else "refused"] += 1

        # Count the cases reached
        host = inputs.get("host")
        if host is not None and host["word"] == WORD_TOKENS and not host["write"]:
            self.counts["token_reads"] += 1
        if host is not None and host["word"] in (WORD_RATE, WORD_BURST) and not host["write"]:
            self.counts["config_reads"] += 1
        if before is not None:
            self.counts["gives"] += 1
            burst = self.model.burst[inputs["give"]]
            if burst and before == TOKEN * burst:
                self.counts["full_gives"] += 1
        if inputs.get("take") is not None:
            self.counts["takes"] += 1
        visit = expected["visit"]
        if visit is not None:
            self.counts["visits"] += 1
            if self.model.tokens[visit] == TOKEN * (self.model.burst_prev[visit] or 0):
                self.counts["capped"] += 1
        await FallingEdge(dut.clk)
        self.cycle += 1

    async def access(self, write, word, index, wdata=0, select=0):
        """Issue one host request and wait for its answer."""
        while self.model.busy:
            await self.step()
        await self.step({"host": {"write": write, "select": select, "index": index, "word": word,
                                  "wdata": wdata}})
        while self.model.busy:
            await self.step()

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst.value = 1
        for _ in range(cycles):
            self.drive({})
            await ReadOnly()
            assert int(dut.s_host_ready.value) == 0, "s_host_ready high in reset"
            await FallingEdge(dut.clk)
        dut.rst.value = 0
        self.model.reset()
        self.cycle = 0


async def start(dut):
    start_in_reset(dut)
    bench = Bench(dut)
    await FallingEdge(dut.clk)
    await bench.reset()
    return bench


async def configure(bench, rng, slow=False):
    """Write a rate and burst for every session, with zero, small and large values, or with
    rates small enough that the buckets rarely fill."""
    increment = bench.increment
    bench.increment = 0
    for session in range(bench.sessions):
        if slow:
            rate = rng.randrange(1, 40)
            burst = rng.choice([rng.randrange(200, 2000), 0xFFFF])
        else:
            rate = rng.choice([0, 1, 100, 256, 1000, rng.randrange(1 << 16), 0xFFFF])
            burst = rng.choice([0, 1, 2, 5, rng.randrange(1, 64), 0xFFFF])
        await bench.access(1, WORD_RATE, session, rate | (rng.randrange(1 << 16) << 16))
        await bench.access(1, WORD_BURST, session, burst)
    bench.increment = increment


async def traffic(bench, rng, cycles, label, take_rate=0.05, give_rate=0.05):
    """Random order starts, takes, gives and host accesses."""
    sessions = bench.sessions
    hot = rng.randrange(sessions)
    next_start = 0
    for _ in range(cycles):
        inputs = {}
        if bench.cycle >= next_start and rng.random() < 0.3:
            inputs["start"] = hot if rng.random() < 0.5 else rng.randrange(sessions)
            next_start = bench.cycle + rng.choice([1, 3, 5, 8])
        pick = rng.random()
        if pick < take_rate:
            inputs["take"] = hot if rng.random() < 0.5 else rng.randrange(sessions)
        elif pick < take_rate + give_rate:
            inputs["give"] = hot if rng.random() < 0.5 else rng.randrange(sessions)
        if not bench.model.busy and rng.random() < 0.3:
            word = rng.choice([WORD_TOKENS, WORD_TOKENS, WORD_TOKENS, WORD_RATE, WORD_BURST, 5])
            write = int(rng.random() < 0.15) if word != WORD_TOKENS else int(rng.random() < 0.05)
            wdata = rng.choice([0, 1, 3, 300, rng.randrange(1 << 16)])
            select = 0 if rng.random() < 0.95 else rng.choice([1, 2, 3])
            index = hot if rng.random() < 0.6 else rng.randrange(sessions)
            inputs["host"] = {"write": write, "select": select, "index": index, "word": word, "wdata": wdata}
        await bench.step(inputs)
    bench.dut._log.info("%s: %s, %d ticks lost", label, bench.counts, bench.model.lost)


WATCHDOG = {"timeout_time": 400_000 * 3103, "timeout_unit": "ps"}


@cocotb.test(**WATCHDOG)
async def refill_take_give(dut):
    """Random traffic at the default tick, a fast tick that outruns the pass, and after a reset."""
    rng = random.Random(31)
    bench = await start(dut)
    await configure(bench, rng)

    # Refill at the reset tick, then with ticks closer than a pass
    await traffic(bench, rng, 8000, "default tick", take_rate=0.1, give_rate=0.1)
    for increment, modulus in ((1000, 3000), (700, 2 * 700 * bench.sessions // 3 + 1), (50, 3200)):
        bench.increment, bench.modulus = increment, modulus
        await traffic(bench, rng, 5000, f"tick {increment}/{modulus}", take_rate=0.2, give_rate=0.15)

    # Count every refill with buckets that rarely fill
    await configure(bench, rng, slow=True)
    for increment, modulus in ((1000, 3000), (700, 2 * 700 * bench.sessions // 3 + 1), (1, 1 + bench.sessions)):
        bench.increment, bench.modulus = increment, modulus
        await traffic(bench, rng, 4000, f"slow rates, tick {increment}/{modulus}", take_rate=0.03, give_rate=0.02)

    assert bench.model.lost > 0, "no tick was lost during a pass"

    # Reset in mid-traffic: tokens and phase go to zero, rates and bursts stay
    await bench.reset(cycles=2)
    await bench.step({"start": 0, "host": {"write": 0, "select": 0, "index": 0, "word": WORD_TOKENS, "wdata": 0}})
    for session in range(bench.sessions):
        await bench.access(0, WORD_BURST, session)
        await bench.access(0, WORD_TOKENS, session)
    await traffic(bench, rng, 5000, "after reset", take_rate=0.15, give_rate=0.1)
    counts = bench.counts
    for name in ("ok", "refused", "token_reads", "config_reads", "full_gives", "capped", "takes", "gives"):
        assert counts[name] > 5, f"too few cases of {name}: {counts}"


@cocotb.test(**WATCHDOG)
async def give_at_the_burst(dut):
    """A give into a full bucket leaves it full, and the take after it leaves one token less."""
    rng = random.Random(37)
    bench = await start(dut)
    sessions = bench.sessions
    bench.increment, bench.modulus = 0, 1
    for session in range(sessions):
        await bench.access(1, WORD_RATE, session, 0)
        await bench.access(1, WORD_BURST, session, 3)

    # Fill one session's bucket with gives, then give at the burst in every pattern
    session = sessions - 1
    for _ in range(4):
        await bench.step({"give": session})
    await bench.access(0, WORD_TOKENS, session)
    assert bench.model.tokens[session] == 3 * TOKEN
    for pattern in (["give", "take"], ["give", "start", "take"], ["give", "give", "take", "take", "give"]):
        for action in pattern:
            await bench.step({action: session})
            await bench.access(0, WORD_TOKENS, session)
        for _ in range(3):
            await bench.step()

    # Refill with a rate, then take, give and visit the same bucket in adjacent cycles
    await bench.access(1, WORD_RATE, session, 200)
    bench.increment, bench.modulus = 1, 6 + sessions
    for step in range(600):
        action = rng.choice(["take", "give", "start", None, None])
        await bench.step({action: session} if action else {})
        if step % 7 == 0:
            await bench.access(0, WORD_TOKENS, session)
    dut._log.info("burst cases: %s", bench.counts)
    assert bench.counts["full_gives"] > 3, "no give at the burst"


@pytest.mark.parametrize("build", ["large", "small"])
def test_risk_rate_runner(build):
    from sim import DV, RTL, run

    width = {"large": 6, "small": 2}[build]
    run(
        top="coa_risk_rate",
        sources=[RTL / "coa_ram_1r1w.v", RTL / "coa_risk_rate.v", DV / "checkers" / "coa_risk_rate_checker.sv"],
        test_module="test_risk_rate",
        build_name=f"risk_store/rate_{build}",
        parameters={"SESSION_WIDTH": width},
        extra_env={"RATE_SESSION_WIDTH": str(width)},
    )
