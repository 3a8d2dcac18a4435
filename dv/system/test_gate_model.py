# Gate expectation model cases

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gate_model as g  # noqa: E402

T0 = 1000


def model(buy_limit=1000, credit=1 << 40, exact_tokens=None):
    """A model with one enabled session, one descriptor with late price at 60 and quantity at 64."""
    gate = g.GateModel(4, 8, 16)
    gate.set_control(0, enable=True)
    gate.descriptors[(0, 0)] = g.Descriptor(valid=True, instrument=1, side=0, price_offset=60, quantity_offset=64)
    gate.instruments[1] = g.Instrument(enable=True, max_quantity=1000, price_low=100, price_high=100000,
                                       max_notional=50_000_000, buy_limit=buy_limit, sell_limit=1000)
    gate.limits[0] = g.SessionLimits(credit=credit, rate=0, burst=2)
    if exact_tokens is not None:
        gate.exact_tokens[0] = (exact_tokens, 0)
    return gate


def decide(gate, decision, fields, t0=T0, template=0):
    order = g.GateOrder(t0=t0, session=0, template=template)
    kind, cycle = decision
    relative = [(t0 + c, offset, data) for c, offset, data in fields]
    gate.decide(order, True, (kind, t0 + cycle), relative)
    return order.kind, order.cycle - t0, order.code


GOOD = [(0, 60, 500), (1, 64, 100)]


@pytest.mark.parametrize("commit, fields, cycle", [
    (2, GOOD, 9),
    (12, GOOD, 13),
    (2, [(0, 60, 500), (5, 64, 100)], 13),
    (2, GOOD + [(9, 60, 600)], 17),
    (2, GOOD + [(8, 60, 600)], 16),
    (2, GOOD + [(9, 80, 1)], 9),
    (2, GOOD + [(9, 60, 600), (16, 60, 700), (23, 60, 800)], 31),
])
def test_commit_cycle(commit, fields, cycle):
    """A commit is forwarded in the first cycle from max(c + 1, 9) with no checked field in the last 8."""
    assert decide(model(), (g.COMMIT, commit), fields) == (g.COMMIT, cycle, g.PASS)


def test_failing_verdict_turns_the_commit_into_an_abort():
    assert decide(model(), (g.COMMIT, 2), [(0, 60, 50), (1, 64, 100)]) == (g.ABORT, 9, g.PRICE)
    assert decide(model(), (g.COMMIT, 2), [(0, 60, 500), (1, 64, 0)]) == (g.ABORT, 9, g.QUANTITY)
    assert decide(model(), (g.COMMIT, 2), [(1, 64, 100)]) == (g.ABORT, 9, g.FIELD)
    assert decide(model(), (g.COMMIT, 2), [(0, 58, 500), (1, 64, 100)]) == (g.ABORT, 9, g.FIELD)


def test_a_field_in_the_forwarding_cycle_masks_only_a_commit():
    """A failing verdict is forwarded even when a checked field comes in the same cycle."""
    fields = [(0, 60, 50), (1, 64, 100), (9, 60, 60)]
    assert decide(model(), (g.COMMIT, 2), fields) == (g.ABORT, 9, g.PRICE)


def test_trigger_time_checks_abort_in_cycle_4():
    gate = model()
    gate.descriptors[(0, 0)].valid = False
    assert decide(gate, (g.COMMIT, 1), GOOD) == (g.ABORT, 4, g.NO_DESCRIPTOR)
    gate = model()
    gate.instruments[1].enable = False
    assert decide(gate, (g.ABORT, 1), GOOD) == (g.ABORT, 4, g.INSTRUMENT_BLOCKED)
    gate = model()
    gate.set_control(0, session_kill={0})
    assert decide(gate, (g.COMMIT, 8), GOOD) == (g.ABORT, 4, g.SESSION_KILLED)
    assert decide(model(exact_tokens=0), (g.COMMIT, 1), GOOD) == (g.ABORT, 4, g.RATE)


def test_strategy_abort():
    assert decide(model(), (g.ABORT, 1), GOOD) == (g.ABORT, 4, g.STRATEGY_ABORT)
    assert decide(model(), (g.ABORT, 7), GOOD) == (g.ABORT, 8, g.STRATEGY_ABORT)


def test_notional_is_64_bits():
    gate = model()
    gate.instruments[1] = g.Instrument(enable=True, max_quantity=g.MASK32, price_low=1, price_high=g.MASK32,
                                       max_notional=(1 << 32) + 5, buy_limit=g.MASK32, sell_limit=g.MASK32)
    assert decide(gate, (g.COMMIT, 2), [(0, 60, 3), (1, 64, 0x55555557)]) == (g.COMMIT, 9, g.PASS)
    assert decide(gate, (g.COMMIT, 2), [(0, 60, 3), (1, 64, 0x55555558)]) == (g.ABORT, 9, g.NOTIONAL)
    assert decide(gate, (g.COMMIT, 2), [(0, 60, g.MASK32), (1, 64, g.MASK32)]) == (g.ABORT, 9, g.NOTIONAL)


def test_big_endian_values():
    assert g.word_value(g.value_word(0x01020304, True), True) == 0x01020304
    assert g.value_word(0x01020304, True) == 0x04030201
    gate = model()
    gate.descriptors[(0, 0)].big_endian = True
    fields = [(0, 60, g.value_word(500, True)), (1, 64, g.value_word(100, True))]
    assert decide(gate, (g.COMMIT, 2), fields) == (g.COMMIT, 9, g.PASS)


def test_position_sees_updates_five_cycles_before_the_verdict():
    """The commit add of an order taken in its cycle t + 1 is seen by verdicts from t + 6 on."""
    gate = model(buy_limit=250)
    assert decide(gate, (g.COMMIT, 2), GOOD) == (g.COMMIT, 9, g.PASS)
    assert decide(gate, (g.COMMIT, 2), GOOD, t0=T0 + 10) == (g.COMMIT, 9, g.PASS)
    assert decide(gate, (g.COMMIT, 2), GOOD, t0=T0 + 20) == (g.ABORT, 9, g.POSITION)
    assert gate.exposure(1, 0) == 200


def test_tokens_run_out():
    gate = model(exact_tokens=2)
    assert decide(gate, (g.COMMIT, 2), GOOD)[2] == g.PASS
    assert decide(gate, (g.COMMIT, 2), GOOD, t0=T0 + 10)[2] == g.PASS
    assert decide(gate, (g.COMMIT, 2), GOOD, t0=T0 + 20)[2] == g.RATE


def test_kill_reaches_evaluations_from_the_cycle_after_the_write():
    fields = GOOD + [(9, 60, 600), (16, 60, 700)]
    gate = model()
    gate.set_control(T0 + 17, kill=True)
    assert decide(gate, (g.COMMIT, 4), fields) == (g.ABORT, 24, g.DISABLED)
    gate = model()
    gate.set_control(T0 + 18, kill=True)
    assert decide(gate, (g.COMMIT, 4), fields) == (g.COMMIT, 24, g.PASS)
