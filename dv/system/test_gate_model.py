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


HELD = GOOD + [(9, 60, 600), (16, 60, 700)]


def controlled(*changes):
    """A model with control changes (cycle after T0, keyword bits) held from that cycle on."""
    gate = model()
    for cycle, bits in changes:
        gate.set_control(T0 + cycle, **bits)
    return gate


@pytest.mark.parametrize("held_from, expected", [
    (3, (g.ABORT, 5, g.DISABLED)),
    (9, (g.ABORT, 10, g.DISABLED)),
    (17, (g.ABORT, 18, g.DISABLED)),
    (23, (g.ABORT, 24, g.DISABLED)),
    (24, (g.COMMIT, 24, g.PASS)),
])
def test_kill_stops_a_held_commit_in_the_next_cycle(held_from, expected):
    """Rewrites in cycles 9 and 16 hold a commit of cycle 4 to cycle 24, and a kill held in t - 1 aborts in t."""
    assert decide(controlled((held_from, dict(kill=True))), (g.COMMIT, 4), HELD) == expected


def test_session_kill_and_disable_stop_a_held_commit():
    assert decide(controlled((23, dict(session_kill={0}))), (g.COMMIT, 4), HELD) == (g.ABORT, 24, g.SESSION_KILLED)
    assert decide(controlled((24, dict(session_kill={0}))), (g.COMMIT, 4), HELD) == (g.COMMIT, 24, g.PASS)
    assert decide(controlled((23, dict(session_kill={1}))), (g.COMMIT, 4), HELD) == (g.COMMIT, 24, g.PASS)
    assert decide(controlled((23, dict(enable=False))), (g.COMMIT, 4), HELD) == (g.ABORT, 24, g.DISABLED)
    both = controlled((20, dict(session_kill={0})), (22, dict(kill=True)))
    assert decide(both, (g.COMMIT, 4), HELD) == (g.ABORT, 21, g.SESSION_KILLED)
    both = controlled((20, dict(session_kill={0}, kill=True)))
    assert decide(both, (g.COMMIT, 4), HELD) == (g.ABORT, 21, g.DISABLED)


def test_kill_before_the_commit_aborts_from_cycle_4():
    """A kill held from cycle 2 misses the trigger-time checks and aborts the commit once it is given."""
    assert decide(controlled((2, dict(kill=True))), (g.COMMIT, 1), GOOD) == (g.ABORT, 4, g.DISABLED)
    assert decide(controlled((6, dict(kill=True))), (g.COMMIT, 12), GOOD) == (g.ABORT, 13, g.DISABLED)
    assert decide(controlled((1, dict(kill=True))), (g.COMMIT, 8), GOOD) == (g.ABORT, 4, g.DISABLED)
    assert decide(controlled((2, dict(kill=True))), (g.ABORT, 6), GOOD) == (g.ABORT, 7, g.STRATEGY_ABORT)


def test_kill_wins_over_a_failing_verdict_and_a_field():
    """The kill abort takes neither a current verdict nor a cycle free of checked fields."""
    bad = [(0, 60, 50), (1, 64, 100)]
    assert decide(controlled((8, dict(kill=True))), (g.COMMIT, 2), bad) == (g.ABORT, 9, g.DISABLED)
    assert decide(controlled((9, dict(kill=True))), (g.COMMIT, 2), bad) == (g.ABORT, 9, g.PRICE)
    assert decide(controlled((9, dict(kill=True))), (g.COMMIT, 2), GOOD + [(9, 60, 600)]) == (g.ABORT, 10, g.DISABLED)


def test_a_cleared_kill_still_fails_the_evaluations_that_saw_it():
    """A kill held in cycles 5 to 9 fails the verdicts of cycles 11 to 15, after it is cleared."""
    pulse = ((5, dict(kill=True)), (10, dict(kill=False)))
    assert decide(controlled(*pulse), (g.COMMIT, 8), GOOD) == (g.ABORT, 9, g.DISABLED)
    assert decide(controlled(*pulse), (g.COMMIT, 10), GOOD) == (g.COMMIT, 11, g.PASS)
    assert decide(controlled(*pulse), (g.COMMIT, 11), GOOD) == (g.ABORT, 12, g.DISABLED)
    assert decide(controlled(*pulse), (g.COMMIT, 15), GOOD) == (g.ABORT, 16, g.DISABLED)
    assert decide(controlled(*pulse), (g.COMMIT, 16), GOOD) == (g.COMMIT, 17, g.PASS)


def track(orders, results, resets=()):
    """Tracker outcomes as (cycle, matched key or None, dropped, mismatch)."""
    matches = g.match_results(orders, results, list(resets))
    return [(m.cycle, m.key, m.dropped, m.mismatch) for m in matches]


def test_results_match_decided_records_in_order():
    orders = [("A", 100, 0, False, 109, True), ("B", 120, 1, False, 124, False), ("C", 130, 1, True, None, False)]
    results = [(133, 2, 1), (140, 0, 0), (141, 8, 1), (150, 1, 1)]
    assert track(orders, results) == [(133, "C", False, False), (140, "A", False, False), (150, "B", False, False)]


def test_result_at_an_undecided_record_is_dropped_and_the_record_kept():
    orders = [("A", 100, 0, False, 110, False)]
    assert track(orders, [(105, 1, 0), (118, 1, 0)]) == [(105, None, True, True), (118, "A", False, False)]


def test_record_is_taken_as_accepted_from_cycle_3():
    orders = [("A", 100, 0, False, 104, False)]
    assert track(orders, [(102, 1, 0)]) == [(102, None, True, False)]
    assert track(orders, [(103, 1, 0)]) == [(103, None, True, True)]


def test_refusal_matches_the_order_marked_in_its_cycle():
    orders = [("A", 100, 0, False, 109, True), ("R", 110, 1, True, None, False)]
    assert track(orders, [(113, 3, 1), (114, 0, 0)]) == [(113, "R", False, False), (114, "A", False, False)]
    assert track(orders, [(112, 3, 1)]) == [(112, None, True, False)]


def test_contradicting_results_match_and_set_mismatch():
    orders = [("A", 100, 0, False, 104, False), ("B", 120, 0, False, 129, True)]
    assert track(orders, [(110, 0, 0), (135, 0, 1)]) == [(110, "A", False, True), (135, "B", False, True)]


def test_reset_drops_every_record():
    orders = [("A", 100, 0, False, 109, True)]
    assert track(orders, [(120, 0, 0)], resets=[(112, 118)]) == [(120, None, True, False)]
