# Risk gate model tests

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import model as m  # noqa: E402
from model import GateModel, Inputs  # noqa: E402

SESSION = 1
TEMPLATE = 2
INSTRUMENT = 3
PRICE_OFFSET = 60
QUANTITY_OFFSET = 68


class Bench:
    """Steps the model with an engine that is always ready unless told otherwise."""

    def __init__(self, build=m.SMALL):
        self.model = GateModel(build)
        self.outputs = []
        self.ready = 1

    @property
    def now(self):
        return self.model.cycle

    def step(self, **values):
        values.setdefault("trig_ready", self.ready)
        out = self.model.step(Inputs(**values))
        assert not self.model.errors, self.model.errors
        self.outputs.append(out)
        return out

    def idle(self, cycles, **values):
        return [self.step(**values) for _ in range(cycles)]

    def reset(self, cycles=2):
        for _ in range(cycles):
            self.step(rst=1)

    def write(self, address, data, strobes=0xF):
        self.step(write=(address, data, strobes))
        response = self.model.write_expect[1]
        if address == m.ADJUST_COMMAND and response == m.OKAY:
            while self.model.adjust_taken is None:
                self.step()
        self.step(write_response=response)
        return response

    def read(self, address, data):
        """Read with a one-cycle gap; record whether data was accepted."""
        self.step(read=address)
        self.model.step(Inputs(trig_ready=self.ready, read_response=(data, m.OKAY)))
        errors, self.model.errors = self.model.errors, []
        return not errors

    def write64(self, low_address, value):
        self.write(low_address, value & m.MASK32)
        self.write(low_address + 4, value >> 32)

    def configure(self, big_endian=False, price_constant=False, quantity_constant=False, price_word=0,
                  quantity_word=0, side=0, burst=4, rate=1024, refill=False):
        """Settle, describe one template and instrument, fill the bucket and enable the gate."""
        self.reset()
        self.write(m.TICK_INCREMENT, 0)
        self.write(m.TICK_MODULUS, 80)
        self.write(m.SETTLE_TIME, 8)
        sessions = self.model.build.sessions
        for session in range(sessions):
            self.write(m.SESSION_BASE + 0x20 * session + m.SESSION_RATE, rate)
            self.write(m.SESSION_BASE + 0x20 * session + m.SESSION_BURST, burst)
            self.write64(m.SESSION_BASE + 0x20 * session + m.SESSION_CREDIT_LO, 10 ** 12)
        base = m.DESC_BASE + 0x200 * SESSION + 0x10 * TEMPLATE
        self.write(base + m.DESC_PRICE_WORD, price_word)
        self.write(base + m.DESC_QUANTITY_WORD, quantity_word)
        self.write(base, m.desc_control(INSTRUMENT, side, big_endian, PRICE_OFFSET, QUANTITY_OFFSET,
                                        price_constant, quantity_constant))
        instr = m.INSTR_BASE + 0x20 * INSTRUMENT
        self.write(instr + m.INSTR_MAX_QUANTITY, 1000)
        self.write(instr + m.INSTR_PRICE_LOW, 100)
        self.write(instr + m.INSTR_PRICE_HIGH, 200)
        self.write64(instr + m.INSTR_MAX_NOTIONAL_LO, 150_000)
        self.write(instr + m.INSTR_BUY_LIMIT, 5000)
        self.write(instr + m.INSTR_SELL_LIMIT, 5000)
        self.write(instr + m.INSTR_ENABLE, 1)
        self.write(m.TICK_INCREMENT, 10)
        while not self.model.settled or self.model.token_values[SESSION] < 256 * burst:
            self.step()
        if not refill:
            self.write(m.TICK_INCREMENT, 0)
            while self.model.visit is not None:
                self.step()
        self.write(m.CONTROL, 1)

    def order(self, fields=(), decision=(0, "commit"), cycles=30, refuse=False, session=SESSION,
              template=TEMPLATE, extra=None, results=True):
        """Trigger an order and drive its fields and decision; return (n0, outputs by order cycle).
        With results, the engine's final result follows two cycles after the forwarded decision."""
        n0 = self.now
        seen = {}
        fields = dict(fields)
        result_at = {3: 2} if refuse and results else {}
        for age in range(cycles):
            values = {}
            if age in result_at:
                values.update(result_valid=1, result_code=result_at[age], result_session=session)
            if age == 0:
                values.update(trig_valid=1, trig_session=session, trig_template=template)
            if age in (1, 2):
                values["trig_ready"] = 0
            if age >= 3:
                values["trig_ready"] = int(refuse)
            if age in fields:
                offset, data = fields[age]
                values.update(field_valid=1, field_offset=offset, field_data=data)
            if decision is not None and age == decision[0]:
                values["decision_" + decision[1]] = 1
            if extra and age in extra:
                values.update(extra[age])
            seen[age] = self.step(**values)
            if not refuse and age >= 3 and (seen[age].decision_commit or seen[age].decision_abort):
                if results:
                    result_at[age + 2] = m.COMMITTED if seen[age].decision_commit else m.ABORTED
        self.ready = 1
        return n0, seen


def forwarded(seen):
    """Return (order cycle, 'commit' or 'abort') of every forwarded decision."""
    return [(age, "commit" if out.decision_commit else "abort") for age, out in sorted(seen.items())
            if out.decision_commit or out.decision_abort]


def verdicts(seen):
    return [(age, out.verdict[0]) for age, out in sorted(seen.items()) if out.verdict is not None]


def counter(bench, name):
    return bench.model.counter_values[name]


def test_commit_with_constants_is_forwarded_in_cycle_9():
    bench = Bench()
    bench.configure(price_constant=True, quantity_constant=True, price_word=150, quantity_word=10)
    _, seen = bench.order()
    assert forwarded(seen) == [(9, "commit")]
    assert verdicts(seen) == [(10, m.PASS)]
    print("commit forwarded in cycle 9, verdict PASS in cycle 10")


def test_strategy_abort_timing():
    bench = Bench()
    bench.configure(price_constant=True, quantity_constant=True, price_word=150, quantity_word=10)
    for cycle, expected in ((0, 4), (2, 4), (3, 4), (4, 5), (12, 13)):
        _, seen = bench.order(decision=(cycle, "abort"))
        assert forwarded(seen) == [(expected, "abort")], (cycle, forwarded(seen))
        assert verdicts(seen) == [(expected + 1, m.STRATEGY_ABORT)]
    print("strategy aborts forwarded in max(c + 1, 4)")


def test_late_field_sets_the_commit_cycle():
    bench = Bench()
    bench.configure(quantity_constant=True, quantity_word=10, refill=True)
    for field_cycle, expected in ((0, 9), (1, 9), (2, 10), (5, 13), (8, 16)):
        _, seen = bench.order(fields={field_cycle: (PRICE_OFFSET, 150)}, cycles=30)
        assert forwarded(seen) == [(expected, "commit")], (field_cycle, forwarded(seen))

    # A current failing verdict in cycle 8 turns the commit into an abort before a later field
    _, seen = bench.order(fields={11: (PRICE_OFFSET, 150)}, cycles=30)
    assert forwarded(seen) == [(9, "abort")] and verdicts(seen) == [(10, m.FIELD)]
    _, seen = bench.order(fields={11: (PRICE_OFFSET, 150)}, decision=(11, "commit"), cycles=30)
    assert forwarded(seen) == [(19, "commit")]
    _, seen = bench.order(fields={0: (PRICE_OFFSET, 150)}, decision=(14, "commit"))
    assert forwarded(seen) == [(15, "commit")]
    print("commit forwarded in max(c + 1, F + 8, 9)")


def test_missing_late_value_fails_with_field():
    bench = Bench()
    bench.configure(quantity_constant=True, quantity_word=10)
    _, seen = bench.order(fields={})
    assert forwarded(seen) == [(9, "abort")]
    assert verdicts(seen) == [(10, m.FIELD)]


def test_byte_order_and_touching_fields():
    bench = Bench()
    bench.configure(big_endian=True, quantity_constant=True, quantity_word=0x0A000000)
    _, seen = bench.order(fields={0: (PRICE_OFFSET, 0x96000000)})
    assert verdicts(seen) == [(10, m.PASS)]
    _, seen = bench.order(fields={0: (PRICE_OFFSET, 150)})
    assert verdicts(seen) == [(10, m.PRICE)]
    _, seen = bench.order(fields={0: (PRICE_OFFSET, 0x96000000), 1: (PRICE_OFFSET + 2, 0)})
    assert verdicts(seen) == [(10, m.FIELD)]
    _, seen = bench.order(fields={0: (PRICE_OFFSET, 0x96000000), 1: (QUANTITY_OFFSET - 3, 0)})
    assert verdicts(seen) == [(10, m.FIELD)]
    _, seen = bench.order(fields={0: (PRICE_OFFSET, 0x96000000), 1: (QUANTITY_OFFSET + 4, 0)})
    assert verdicts(seen) == [(10, m.PASS)]
    print("big-endian values, touching fields fail with FIELD, neighbours do not")


def test_constant_price_overwrite_fails():
    bench = Bench()
    bench.configure(price_constant=True, quantity_constant=True, price_word=150, quantity_word=10)
    _, seen = bench.order(fields={5: (PRICE_OFFSET, 5_000_000)})
    assert forwarded(seen) == [(13, "abort")]
    assert verdicts(seen) == [(14, m.FIELD)]


def test_field_in_commit_cycle_masks_the_commit():
    bench = Bench()
    bench.configure(quantity_constant=True, quantity_word=10)
    _, seen = bench.order(fields={0: (PRICE_OFFSET, 150), 9: (PRICE_OFFSET, 160)})
    assert not seen[9].decision_commit
    assert forwarded(seen) == [(17, "commit")]
    _, seen = bench.order(fields={0: (PRICE_OFFSET, 150), 9: (PRICE_OFFSET, 5000)})
    assert forwarded(seen) == [(17, "abort")]
    assert verdicts(seen) == [(18, m.PRICE)]
    _, seen = bench.order(fields={0: (PRICE_OFFSET, 150), 9: (PRICE_OFFSET + 40, 5000)})
    assert forwarded(seen) == [(9, "commit")]
    print("a touching field in the commit cycle holds the commit for 8 cycles")


def test_failing_verdict_is_forwarded_after_the_commit():
    bench = Bench()
    bench.configure(quantity_constant=True, quantity_word=10)
    _, seen = bench.order(fields={0: (PRICE_OFFSET, 250)}, decision=(20, "commit"))
    assert forwarded(seen) == [(21, "abort")]
    assert verdicts(seen) == [(22, m.PRICE)]


def test_trigger_time_failures_abort_in_cycle_4():
    bench = Bench()
    bench.configure(price_constant=True, quantity_constant=True, price_word=150, quantity_word=10)
    _, seen = bench.order(template=TEMPLATE + 1)
    assert forwarded(seen) == [(4, "abort")] and verdicts(seen) == [(5, m.NO_DESCRIPTOR)]
    bench.write(m.SESSION_KILL_LO, 1 << SESSION)
    _, seen = bench.order()
    assert verdicts(seen) == [(5, m.SESSION_KILLED)]
    bench.write(m.SESSION_KILL_LO, 0)
    bench.write(m.CONTROL, 3)
    _, seen = bench.order()
    assert verdicts(seen) == [(5, m.DISABLED)]
    bench.write(m.CONTROL, 1)
    bench.write(m.INSTR_BASE + 0x20 * INSTRUMENT, 0)
    _, seen = bench.order()
    assert verdicts(seen) == [(5, m.INSTRUMENT_BLOCKED)]
    bench.write(m.INSTR_BASE + 0x20 * INSTRUMENT, 1)
    for _ in range(4):
        _, seen = bench.order(decision=(0, "commit"))
    assert verdicts(seen) == [(10, m.PASS)]
    _, seen = bench.order(decision=(0, "commit"))
    assert verdicts(seen) == [(5, m.RATE)]
    print("trigger-time checks abort in cycle 4, four tokens give four commits")


def test_kill_reaches_a_held_commit():
    """A disable or kill held in cycle t - 1 turns a held commit into an abort in cycle t."""
    bench = Bench()
    bench.configure(quantity_constant=True, quantity_word=10)
    extra = {10: {"write": (m.CONTROL, 3, 0xF)}, 11: {"write_response": m.OKAY}}
    _, seen = bench.order(fields={6: (PRICE_OFFSET, 150)}, extra=extra)
    assert forwarded(seen) == [(12, "abort")] and verdicts(seen) == [(13, m.DISABLED)]
    bench.write(m.CONTROL, 1)
    extra = {2: {"write": (m.SESSION_KILL_LO, 1 << SESSION, 0xF)}, 3: {"write_response": m.OKAY}}
    _, seen = bench.order(fields={1: (PRICE_OFFSET, 150)}, extra=extra)
    assert forwarded(seen) == [(4, "abort")] and verdicts(seen) == [(5, m.SESSION_KILLED)]
    bench.write(m.SESSION_KILL_LO, 0)

    # Without a strategy commit a kill forwards nothing, and a later commit is aborted at once
    extra = {5: {"write": (m.CONTROL, 0, 0xF)}, 6: {"write_response": m.OKAY}}
    _, seen = bench.order(fields={1: (PRICE_OFFSET, 150)}, decision=(15, "commit"), extra=extra)
    assert forwarded(seen) == [(16, "abort")] and verdicts(seen) == [(17, m.DISABLED)]


def test_refused_order_takes_no_decision():
    bench = Bench()
    bench.configure(price_constant=True, quantity_constant=True, price_word=150, quantity_word=10)
    drops = counter(bench, "decision_drops")
    _, seen = bench.order(refuse=True, decision=(1, "commit"), cycles=12, results=False)
    assert forwarded(seen) == [] and verdicts(seen) == []
    assert counter(bench, "decision_drops") == drops
    _, seen = bench.order(refuse=True, decision=(3, "commit"), cycles=12, results=False)
    assert counter(bench, "decision_drops") == drops + 1
    bench.step(result_valid=1, result_code=2, result_session=SESSION)
    bench.step(result_valid=1, result_code=3, result_session=SESSION)
    assert counter(bench, "result_drops") == 0 and counter(bench, "refused") == 2
    bench.step(result_valid=1, result_code=3, result_session=SESSION)
    assert counter(bench, "result_drops") == 1


def test_refusal_behind_the_next_trigger():
    """A refusal issued after the next handshake goes to the order marked refused."""
    bench = Bench()
    bench.configure(price_constant=True, quantity_constant=True, price_word=150, quantity_word=10)
    first = bench.now
    bench.step(trig_valid=1, trig_session=SESSION, trig_template=TEMPLATE, decision_abort=1)
    bench.idle(2, trig_ready=0)
    assert not bench.outputs[-1].decision_abort
    _, seen = bench.order(extra={1: {"result_valid": 1, "result_code": 4, "result_session": SESSION}})
    assert bench.model.orders[-2].n0 == first and bench.model.orders[-2].result_code == 4
    assert forwarded(seen) == [(9, "commit")]
    assert bench.model.orders[-1].result_code == m.COMMITTED
    assert counter(bench, "result_drops") == 0 and not bench.model.events[m.EVENT_MISMATCH]


def test_exposure_updates_and_undo():
    bench = Bench()
    bench.configure(price_constant=True, quantity_constant=True, price_word=150, quantity_word=10)
    n0, seen = bench.order(cycles=12, results=False)
    index = 2 * INSTRUMENT
    assert bench.model.exposure_values[index] == 10
    assert bench.model.used_values[SESSION] == 1500
    assert bench.model.store_log[-1][:2] == (n0 + 10, "commit")
    tokens = bench.model.token_values[SESSION]
    assert tokens == 3 * 256
    bench.step(result_valid=1, result_code=m.ABORTED, result_session=SESSION, trig_valid=1,
               trig_session=SESSION, trig_template=TEMPLATE)
    result = bench.now - 1
    bench.idle(3, trig_ready=0)
    # The undo waits from the cycle after the result and skips cycle 1 of the order
    assert bench.model.store_log[-1][:2] == (result + 2, "undo")
    assert bench.model.exposure_values[index] == 0 and bench.model.token_values[SESSION] == 4 * 256


def test_adjustment_seen_five_cycles_later():
    bench = Bench()
    bench.configure(price_constant=True, quantity_constant=True, price_word=150, quantity_word=10)
    index = 2 * INSTRUMENT
    bench.write(m.ADJUST_TARGET, index)
    bench.write64(m.ADJUST_DELTA_LO, 4991)
    outcomes = set()
    for delay in range(1, 8):
        n0 = bench.now
        extra = {delay: {"write": (m.ADJUST_COMMAND, 1, 0xF)}, delay + 4: {"write_response": m.OKAY}}
        _, seen = bench.order(extra=extra, cycles=14, results=False)
        taken = bench.model.adjust_taken
        assert taken is not None
        code = verdicts(seen)[0][1]
        # E(2) is ready in cycle 8 and sees updates of cycle 3 or earlier
        assert (code == m.POSITION) == (taken - n0 <= 3), (delay, taken - n0, code)
        outcomes.add(code)
        bench.write64(m.ADJUST_DELTA_LO, -4991 & m.MASK64)
        bench.write(m.ADJUST_COMMAND, 1)
        bench.write64(m.ADJUST_DELTA_LO, 4991)
        bench.step(result_valid=1, result_code=m.COMMITTED if code == m.PASS else m.ABORTED,
                   result_session=SESSION)
        bench.idle(3)
        if code == m.PASS:
            bench.write64(m.ADJUST_DELTA_LO, -10 & m.MASK64)
            bench.write(m.ADJUST_COMMAND, 1)
            bench.write64(m.ADJUST_DELTA_LO, 4991)
        bench.write(m.TICK_INCREMENT, 10)
        bench.idle(40)
        bench.write(m.TICK_INCREMENT, 0)
        while bench.model.visit is not None:
            bench.step()
    assert outcomes == {m.PASS, m.POSITION}
    print("adjustments taken in cycle 3 or earlier are seen by E(2)")


def test_drain_after_reset():
    bench = Bench()
    bench.reset()
    bench.ready = 0
    outs = bench.idle(5)
    assert all(o.decision_abort for o in outs)
    assert outs[0].readies_low and not outs[1].readies_low
    bench.ready = 1
    out = bench.step(trig_valid=1, trig_session=SESSION, trig_template=TEMPLATE)
    assert not out.decision_abort and not bench.model.draining
    assert bench.model.orders[-1].n0 == bench.now - 1
    bench.idle(2, trig_ready=0)
    outs = bench.idle(3, trig_ready=0)
    assert outs[1].decision_abort and outs[2].verdict == (m.DISABLED, SESSION, TEMPLATE)


def test_refill_pass_timing():
    bench = Bench()
    bench.reset()
    bench.write(m.TICK_INCREMENT, 0)
    for session in range(4):
        bench.write(m.SESSION_BASE + 0x20 * session + m.SESSION_RATE, 100 + session)
        bench.write(m.SESSION_BASE + 0x20 * session + m.SESSION_BURST, 10)
    bench.write(m.TICK_MODULUS, 300)
    bench.write(m.TICK_INCREMENT, 30)
    while len(bench.model.tick_log) < 1 or bench.model.visit is not None:
        bench.step()
    tick = bench.model.tick_log[0]
    visits = [entry for entry in bench.model.token_log if entry[4]]
    assert [(cycle - tick, session) for cycle, session, *_ in visits[:4]] == [(1, 0), (2, 1), (3, 2), (4, 3)]
    assert bench.model.token_values[:4] == [100, 101, 102, 103]
    while len(bench.model.tick_log) < 2 or bench.model.visit is not None:
        bench.step()
    assert bench.model.tick_log[1] - tick == 10
    assert bench.model.token_values[:4] == [200, 202, 204, 206]


def test_fast_ticks_lose_refills():
    bench = Bench()
    bench.reset()
    bench.write(m.TICK_INCREMENT, 0)
    bench.write(m.TICK_MODULUS, 80)
    for session in range(4):
        bench.write(m.SESSION_BASE + 0x20 * session + m.SESSION_RATE, 1)
        bench.write(m.SESSION_BASE + 0x20 * session + m.SESSION_BURST, 100)
    start = bench.now
    bench.write(m.TICK_INCREMENT, 40)
    bench.idle(200)
    ticks = len([t for t in bench.model.tick_log if t > start])
    refills = bench.model.token_values[0]
    assert ticks >= 99 and refills < ticks
    # One pass in 4 cycles and at most one waiting tick: a pass every 4 cycles
    assert abs(refills - (bench.now - start) // 4) <= 2
    print(f"{ticks} ticks gave {refills} refills")


def test_token_give_capped_at_burst():
    bench = Bench()
    bench.configure(price_constant=True, quantity_constant=True, price_word=150, quantity_word=10, burst=2)
    bench.order(cycles=12, results=False)
    assert bench.model.token_values[SESSION] == 256
    bench.write(m.TICK_INCREMENT, 10)
    bench.idle(20)
    bench.write(m.TICK_INCREMENT, 0)
    while bench.model.visit is not None:
        bench.step()
    assert bench.model.token_values[SESSION] == 512
    bench.step(result_valid=1, result_code=m.ABORTED, result_session=SESSION)
    bench.idle(2)
    assert bench.model.token_values[SESSION] == 512


def test_events_and_irq():
    bench = Bench()
    bench.configure(price_constant=True, quantity_constant=True, price_word=150, quantity_word=10)
    bench.write(m.IRQ_ENABLE, 1 << m.EVENT_DECISION_DROP)
    out = bench.step(decision_commit=1)
    cause = bench.now - 1
    outs = bench.idle(3)
    assert not out.irq and outs[0].irq == 0 and outs[1].irq == 1
    assert bench.model.events[m.EVENT_DECISION_DROP] == 1
    assert bench.read(m.EVENTS, 1 << m.EVENT_DECISION_DROP)
    bench.write(m.EVENTS, 1 << m.EVENT_DECISION_DROP)
    outs = bench.idle(2)
    assert outs[-1].irq == 0
    assert bench.read(m.EVENTS, 0)
    assert cause > 0


def test_registers_and_responses():
    bench = Bench(m.SMALL)
    bench.reset()
    assert bench.read(m.ID, m.ID_VALUE)
    assert bench.read(m.BUILD, 0x00100804)
    assert bench.read(m.SETTLE_TIME, 1024) and bench.read(m.TICK_MODULUS, 20625)
    assert bench.write(m.DESC_BASE + 0x200 * 4, 1) == m.SLVERR
    assert bench.write(m.INSTR_BASE + 0x20 * 16, 1) == m.SLVERR
    assert bench.write(m.CONTROL, 1, strobes=0x3) == m.SLVERR
    assert bench.read(m.CONTROL, 0)
    assert bench.write(m.SESSION_KILL_LO, 0xFFFFFFFF) == m.OKAY
    assert bench.read(m.SESSION_KILL_LO, 0xF)
    assert bench.read(0x00008, 0)
    assert not bench.read(m.SETTLE_TIME, 1023)
    bench.write(m.SESSION_BASE + 0x20 * 2 + m.SESSION_CREDIT_LO, 5)
    bench.write(m.SESSION_BASE + 0x20 * 2 + m.SESSION_CREDIT_HI, 0xFFFFFFFF)
    assert bench.read(m.SESSION_BASE + 0x20 * 2 + m.SESSION_CREDIT_LO, 5)
    assert bench.read(m.SESSION_BASE + 0x20 * 2 + m.SESSION_CREDIT_HI, 0x7FFFFFFF)


def test_engine_reset_drops_records():
    bench = Bench()
    bench.configure(price_constant=True, quantity_constant=True, price_word=150, quantity_word=10)
    bench.step(trig_valid=1, trig_session=SESSION, trig_template=TEMPLATE)
    bench.idle(4, trig_ready=0)
    bench.idle(2, engine_rst=1, trig_ready=0, decision_commit=1)
    assert counter(bench, "decision_drops") == 2 and bench.model.events[m.EVENT_ENGINE_RESET]
    outs = bench.idle(12)
    assert not any(o.decision_commit or o.decision_abort for o in outs)
    bench.step(result_valid=1, result_code=m.ABORTED, result_session=SESSION)
    assert counter(bench, "result_drops") == 1


@pytest.mark.parametrize("build", [m.LARGE, m.SMALL], ids=["large", "small"])
def test_settled_after_clear_and_quiet_time(build):
    bench = Bench(build)
    bench.reset()
    bench.write(m.SETTLE_TIME, 20)
    while not bench.model.settled:
        bench.step()
    assert bench.model.settled_cycle >= build.clear_cycles + 20
    print(f"{build.name}: SETTLED in cycle {bench.model.settled_cycle}")


@pytest.mark.parametrize("build", [m.LARGE, m.SMALL], ids=["large", "small"])
def test_testbench_against_the_model(build):
    """Strategy, engine and register traffic keep every rule the model relies on, with the model as design."""
    import random

    from env import Bench, ModelLoop, random_config, setup_writes

    config = random_config(random.Random(5), build)
    bench = Bench(build, 5, config)
    loop = ModelLoop(bench)
    bench.rst_left = 3
    bench.hold_triggers = True
    loop.run(4)
    for address, value in setup_writes(config) + [(m.IRQ_ENABLE, 0x1F)]:
        loop.write(address, value)
    while not loop.idle() or not bench.model.settled:
        loop.run(1)
    loop.write(m.CONTROL, 1)
    bench.hold_triggers = False
    rng = random.Random(6)
    for block in range(12):
        loop.run(1000)
        for address in rng.sample(sorted(m.COUNTER_ADDRESSES), 4):
            loop.read(address)
        target = 2 * rng.choice(sorted(config.instruments))
        loop.write(m.ADJUST_TARGET, target)
        loop.write(m.ADJUST_DELTA_LO, -bench.model.exposure_values[target] & m.MASK32)
        loop.write(m.ADJUST_DELTA_HI, (-bench.model.exposure_values[target] >> 32) & m.MASK32)
        loop.write(m.ADJUST_COMMAND, 1)
        if block == 5:
            bench.request_engine_reset(3)
        if block == 8:
            while not loop.idle():
                loop.run(1)
            bench.rst_left = 2
            loop.run(3)
            for address, value in setup_writes(config):
                loop.write(address, value)
            while not loop.idle() or not bench.model.settled:
                loop.run(1)
            loop.write(m.COUNTER_CLEAR, 1)
            loop.write(m.EVENTS, 0x1F)
            loop.write(m.CONTROL, 1)
    engine = bench.engine.stats
    print(f"{build.name}: {bench.cycle} cycles, engine {engine}, verdicts {bench.counts['verdicts']}")
    assert engine["accepted"] > 200 and engine["refused"] > 10 and engine["decision_drops"] >= 0
    assert bench.counts["verdicts"][m.PASS] > 20 and engine["max_waiting"] >= 2


def test_take_and_visit_in_one_cycle():
    """A take meeting a refill visit comes off the visit's capped sum."""
    bench = Bench()
    bench.configure(price_constant=True, quantity_constant=True, price_word=150, quantity_word=10, burst=1,
                    rate=300)
    model = bench.model
    assert model.token_values[SESSION] == 256
    model.tick_increment = 10
    while True:
        # Look ahead for a trigger whose commit add in order cycle 10 meets the visit of the session
        visit_in = None
        phase, visit, pending = model.phase, model.visit, model.tick_pending
        for ahead in range(1, 12):
            total = phase + model.tick_increment
            tick = total >= model.tick_modulus
            phase = total - model.tick_modulus if tick else total
            if visit is None:
                visit = 0 if tick else None
            elif visit == model.build.sessions - 1:
                visit, pending = (0 if tick or pending else None), False
            else:
                visit, pending = visit + 1, pending or tick
            if visit == SESSION:
                visit_in = ahead + 1
        if visit_in == 11:
            break
        bench.step()
    bench.order(cycles=12, results=False)
    entry = [e for e in model.token_log if e[1] == SESSION and e[2]][-1]
    assert entry[4], "the take did not meet a visit"
    assert entry[5] == 0 and model.token_values[SESSION] == 0


def test_result_for_an_undecided_record_is_dropped():
    bench = Bench()
    bench.configure(price_constant=True, quantity_constant=True, price_word=150, quantity_word=10)
    extra = {6: {"result_valid": 1, "result_code": m.ABORTED, "result_session": SESSION}}
    _, seen = bench.order(decision=(12, "commit"), extra=extra)
    assert counter(bench, "result_drops") == 1 and bench.model.events[m.EVENT_MISMATCH] == 1
    assert bench.model.events[m.EVENT_RESULT_DROP] == 1
    assert forwarded(seen) == [(13, "commit")] and bench.model.orders[-1].result_code == m.COMMITTED


def test_engine_reset_holds_the_decision_outputs_low():
    bench = Bench()
    bench.configure(price_constant=True, quantity_constant=True, price_word=150, quantity_word=10)
    _, seen = bench.order(extra={9: {"engine_rst": 1}}, cycles=14, results=False)
    assert forwarded(seen) == [] and verdicts(seen) == []
    assert bench.model.open_order is None and not bench.model.records
    _, seen = bench.order(extra={10: {"engine_rst": 1}}, cycles=14, results=False)
    assert forwarded(seen) == [(9, "commit")] and verdicts(seen) == [(10, m.PASS)]
    assert bench.model.store_log[-1][1] == "commit" and not bench.model.records


def test_counter_clear_and_read_boundaries():
    bench = Bench()
    bench.configure(price_constant=True, quantity_constant=True, price_word=150, quantity_word=10)
    bench.step(decision_commit=1)
    bench.step(decision_commit=1, write=(m.COUNTER_CLEAR, 1, 0xF))
    bench.step(decision_commit=1, write_response=m.OKAY)
    assert counter(bench, "decision_drops") == 2

    # A read counts the events up to two cycles before its handshake
    bench.step(decision_commit=1)
    assert bench.read(m.DECISION_DROPS, 2)
    assert bench.read(m.DECISION_DROPS, 3)


@pytest.mark.parametrize("settle", [1, 5, 20])
def test_settled_rule(settle):
    bench = Bench()
    bench.reset()
    bench.write(m.SETTLE_TIME, settle)
    while bench.model.clear_left:
        bench.step()
    quiet_from = bench.now
    while not bench.model.settled:
        bench.step()
    assert bench.model.settled_cycle == quiet_from + settle
