# Launch unit tests

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

from launch_env import Env, HeldWrite, OrderScript, check_order_stream, evaluate  # noqa: E402
from launch_model import (  # noqa: E402
    ABORTED, COMMITTED, FORCED_COUNT, FORCED_DEADLINE, FORCED_OVERLAP, FORCED_PAD, FORCED_RANGE,
    FORCED_RESET, FORCED_UNDECIDED, REFUSED_CLOSING, REFUSED_CREDIT, REFUSED_MSS, REFUSED_STATE,
    REFUSED_TEMPLATE, Template, build_frame, frame_beats, split_beats)
from launch_model import CLOSE_WAIT, ESTABLISHED  # noqa: E402


def make_template(rng, length, pad_mode=0, pad_offset=0, zero=((8, 72),), valid=1):
    """Random message with zero bytes where late fields and the pad word go."""
    message = bytearray(rng.getrandbits(8) for _ in range(256))
    for start, end in zero:
        message[start:end] = bytes(end - start)
    if pad_mode:
        message[pad_offset - 54:pad_offset - 52] = bytes(2)
    return Template(message, length, pad_mode, pad_offset, valid)


def install_templates(env, seed):
    """Give every session the same template set."""
    rng = random.Random(seed)
    for session in env.sessions:
        env.templates[(session, 0)] = make_template(rng, 64)
        env.templates[(session, 1)] = make_template(rng, 1)
        env.templates[(session, 2)] = make_template(rng, 256)
        env.templates[(session, 3)] = make_template(rng, 63, pad_mode=1, pad_offset=114)
        env.templates[(session, 4)] = make_template(rng, 100, valid=0)
        env.templates[(session, 5)] = make_template(rng, 31)
        env.templates[(session, 6)] = make_template(rng, 200, pad_mode=1, pad_offset=250, zero=((8, 190),))
        env.templates[(session, 7)] = make_template(rng, 66, zero=((0, 66),))


def results_of(env):
    return [(r["cycle"], r["m_result_code"]) for r in env.records if r["m_result_valid"]]


async def setup(dut, seed, ready_percent=100):
    env = Env(dut, seed, ready_percent)
    install_templates(env, seed + 1)
    await env.start()
    return env


def close_window(session):
    """Leave a session no credit, so that every trigger on it is refused."""
    session.set_credit(0)


# Fail a test that runs past 40,000 cycles
WATCHDOG = {"timeout_time": 40_000 * 10, "timeout_unit": "ns"}


@cocotb.test(**WATCHDOG)
async def test_idle_latency(dut):
    """One committed order per template on an idle line, with the 3-cycle launch."""
    env = await setup(dut, 1)
    env.sessions[0].snd_nxt = 0xFFFFFFD0
    env.sessions[0].set_credit(8000)
    scripts = []
    for template in (0, 1, 2, 3, 5, 6, 7):
        length = env.template(0, template).length
        scripts.append(env.add(OrderScript(0, template, decision=(5 + length // 8, "commit"), gap=100)))
    await env.run_until_idle()
    orders = evaluate(env)
    for order in orders:
        frame = order.frame
        assert frame[0]["first"] == order.handshake + 3, f"first beat at {frame[0]['first'] - order.handshake}"
        for k, beat in enumerate(frame):
            assert beat["first"] == order.handshake + 3 + k, f"beat {k} late"
        assert order.refused is None
    codes = [code for _, code in results_of(env)]
    assert codes == [COMMITTED] * len(scripts), codes
    wrapped = [order for order in orders if order.seq + env.template(0, order.script.template).length > 0xFFFFFFFF]
    assert wrapped, "no order wrapped the sequence space"
    dut._log.info("idle latency and frame bytes checked for %d templates, %d across the sequence wrap",
                  len(scripts), len(wrapped))


@cocotb.test(**WATCHDOG)
async def test_refusals(dut):
    """Every refusal reason, in the order of the refusal table, reported in cycle 3."""
    env = await setup(dut, 2)

    def state(state=ESTABLISHED, closing=0, mss=1460, credit=4000):
        def apply(session):
            session.state = state
            session.closing = closing
            session.eff_mss = mss
            session.set_credit(credit)
        return apply

    plan = [
        (0, state(state=0), REFUSED_STATE),
        (0, state(state=CLOSE_WAIT), None),
        (0, state(closing=1), REFUSED_CLOSING),
        (4, state(), REFUSED_TEMPLATE),
        (0, state(mss=63), REFUSED_MSS),
        (0, state(mss=64), None),
        (0, state(credit=63), REFUSED_CREDIT),
        (0, state(credit=64), None),
        (4, state(state=0, closing=1, mss=10, credit=0), REFUSED_STATE),
        (4, state(closing=1, mss=10, credit=0), REFUSED_CLOSING),
        (4, state(mss=10, credit=0), REFUSED_TEMPLATE),
        (0, state(mss=10, credit=0), REFUSED_MSS),
        (5, state(mss=31, credit=31), None),
    ]
    for template, apply, _ in plan:
        env.add(OrderScript(1, template, decision=(1, "commit"), gap=40, setup=apply))
    # Refuse for the first order's length
    env.add(OrderScript(2, 0, decision=(0, "commit"), gap=40, setup=state(credit=100)))
    env.add(OrderScript(2, 0, decision=(0, "commit"), gap=0))
    env.add(OrderScript(2, 0, decision=(0, "commit"), gap=100, setup=state(credit=64)))
    expected = [code for _, _, code in plan] + [None, REFUSED_CREDIT, None]
    await env.run_until_idle()
    orders = evaluate(env)
    refused = [order.refused for order in orders]
    assert refused == expected, refused
    for order in orders:
        if order.refused is not None:
            hits = [r for r in env.records if r["m_result_valid"] and r["cycle"] == order.handshake + 3]
            assert hits and hits[0]["m_result_code"] == order.refused, f"refusal of {order.handshake} not in cycle 3"
    dut._log.info("refusal codes %s", refused)


@cocotb.test(**WATCHDOG)
async def test_refused_retries(dut):
    """Triggers retried at the port rate into a closed window release the line once per refusal."""
    env = await setup(dut, 14)

    env.add(OrderScript(1, 0, gap=0, setup=close_window))
    for _ in range(11):
        env.add(OrderScript(1, 0, gap=0))

    # Follow the last refusal at once with an order of an open session, then a staged one
    env.add(OrderScript(2, 0, decision=(1, "commit"), gap=0))
    env.add(OrderScript(2, 0, decision=(0, "commit"), gap=0))
    await env.run_until_idle()
    orders = evaluate(env)
    refused = [order.refused for order in orders]
    assert refused == [REFUSED_CREDIT] * 12 + [None, None], refused
    handshakes = [order.handshake for order in orders]
    spacing = [b - a for a, b in zip(handshakes[:12], handshakes[1:13])]
    assert spacing == [3] * 12, f"handshakes not at the port rate: {spacing}"

    # Hold in cycles 1 and 2 of every refused trigger, and in cycle 0 only of the first
    by_cycle = {rec["cycle"]: rec for rec in env.records}
    for index, order in enumerate(orders[:12]):
        held = [by_cycle[order.handshake + k]["order_wait"] for k in range(3)]
        wanted = [1, 1, 1] if index == 0 else [0, 1, 1]
        assert held == wanted, f"trigger {order.handshake}: order_wait {held} in cycles 0 to 2"
        turn = by_cycle[order.handshake + 3]
        assert turn["order_wait"] == 0 and turn["order_checked"] == 0, \
            f"order_wait high in the cycle after the refusal of {order.handshake}"
    first = orders[12]
    held = [by_cycle[first.handshake + k]["order_wait"] for k in range(3)]
    assert held == [0, 1, 1], f"accepted order after a refusal: order_wait {held} in cycles 0 to 2"
    assert first.frame[0]["first"] == first.handshake + 3, "order after a refusal not sent in cycle 3"
    dut._log.info("%d refusals at the port rate, order_wait low in each cycle 3, next order at 3 cycles",
                  len(refused) - 2)


@cocotb.test(**WATCHDOG)
async def test_decided_trigger_holds_ready(dut):
    """A trigger committed in its handshake cycle holds the ready low until its check is done."""
    env = await setup(dut, 15)

    # Refuse a committed trigger, then a 31-byte order of another session at the first ready
    env.add(OrderScript(1, 0, decision=(0, "commit"), gap=20, setup=close_window))
    env.add(OrderScript(0, 5, decision=(0, "commit"), gap=0))

    # Accept a committed trigger, then stage the next at the first ready
    env.add(OrderScript(2, 0, decision=(0, "commit"), gap=60))
    env.add(OrderScript(3, 5, decision=(0, "commit"), gap=0))
    await env.run_until_idle()
    orders = evaluate(env)
    assert [order.refused for order in orders] == [REFUSED_CREDIT, None, None, None]
    by_cycle = {rec["cycle"]: rec for rec in env.records}
    for first, second in ((orders[0], orders[1]), (orders[2], orders[3])):
        ready = [by_cycle[first.handshake + k]["s_trig_ready"] for k in (1, 2, 3)]
        assert ready == [0, 0, 1], f"trigger at {first.handshake}: s_trig_ready {ready} in cycles 1 to 3"
        assert second.handshake == first.handshake + 3, \
            f"next handshake {second.handshake - first.handshake} cycles after a decided trigger"
    assert orders[1].frame[0]["first"] == orders[1].handshake + 3, \
        f"order after a refusal starts in cycle {orders[1].frame[0]['first'] - orders[1].handshake}"
    assert orders[3].frame[0]["first"] == orders[2].frame[-1]["transfer"] + 1, "staged order not next"
    dut._log.info("ready low in cycles 1 and 2 of committed triggers, next handshakes in cycle 3")


@cocotb.test(**WATCHDOG)
async def test_decided_retries(dut):
    """Committed triggers retried at the port rate into a closed window free every cycle 3."""
    env = await setup(dut, 16)

    env.add(OrderScript(1, 0, decision=(0, "commit"), gap=0, setup=close_window))
    for _ in range(11):
        env.add(OrderScript(1, 0, decision=(0, "commit"), gap=0))
    env.add(OrderScript(2, 5, decision=(0, "commit"), gap=0))
    await env.run_until_idle()
    orders = evaluate(env)
    refused = [order.refused for order in orders]
    assert refused == [REFUSED_CREDIT] * 12 + [None], refused
    handshakes = [order.handshake for order in orders]
    spacing = [b - a for a, b in zip(handshakes, handshakes[1:])]
    assert spacing == [3] * 12, f"handshakes not at the port rate: {spacing}"

    # Leave background frames a turn in the handshake cycle after each refusal
    by_cycle = {rec["cycle"]: rec for rec in env.records}
    turns = [by_cycle[order.handshake + 3]["order_wait"] for order in orders[:12]]
    assert turns == [0] * 12, f"order_wait in cycle 3 of the refused triggers: {turns}"
    last = orders[12]
    assert last.frame[0]["first"] == last.handshake + 3, "order after the retries not sent in cycle 3"
    dut._log.info("%d committed retries 3 cycles apart, order_wait low in each cycle 3", len(refused) - 1)


def staged_pair(env, first, cut, behind=True):
    """An order with its cut, and an order of another session triggered at the first ready."""
    session, template, decision, extra = first
    active = env.add(OrderScript(session, template, decision=decision, gap=60, **extra))
    staged = env.add(OrderScript((session + 1) % env.session_count, 0, decision=(0, "commit"), gap=0))
    return active, staged, cut, behind


@cocotb.test(**WATCHDOG)
async def test_staged_behind_cut(dut):
    """A staged order follows a cut frame in the next cycle, as it follows a whole one."""
    env = await setup(dut, 17)
    beats = frame_beats(64)
    pairs = []

    # Abort a 200-byte order, or force it with a field at offset 20, while the MAC holds its beat 6
    # The next order is staged unless the hold ends before its check.
    for hold in (3, 5, 8, 30):
        stalls = list(range(9, 9 + hold))
        decided = 9 + hold // 2
        pairs.append(staged_pair(env, (0, 6, (decided, "abort"), {"stalls": stalls}), f"abort, hold {hold}",
                                 behind=hold > 3))
        pairs.append(staged_pair(env, (0, 6, (decided + 1, "abort"),
                                      {"stalls": stalls, "fields": [(decided, 20, 0x1)]}),
                                 f"field at 20, hold {hold}", behind=hold > 5))

    # Abort an order in its handshake cycle, so it leaves as one beat before the next trigger is checked
    pairs.append(staged_pair(env, (2, 0, (0, "abort"), {}), "abort in cycle 0", behind=False))

    # Reset the session of a committed order in its header and message beats, line ready
    for offset in (6, 8, 11, 14, 15, 20, beats - 2, beats + 1):
        pairs.append(staged_pair(env, (1, 0, (0, "commit"), {"resets": [(offset, 1)]}), f"reset at +{offset}"))

    # Reset it while the MAC holds a beat
    for offset in (10, 16):
        pairs.append(staged_pair(env, (1, 0, (0, "commit"), {"resets": [(offset, 1)], "stalls": range(8, 18)}),
                                 f"reset at +{offset} in a hold"))
    await env.run_until_idle(limit=20000)
    orders = evaluate(env)
    by_script = {id(order.script): order for order in orders}
    for active, staged, cut, behind in pairs:
        first = by_script[id(active)]
        second = by_script[id(staged)]
        assert first.accepted and second.accepted, f"{cut}: refused"
        assert first.frame[-1]["user"] == 1, f"{cut}: frame not cut"
        end = first.frame[-1]["transfer"]
        start = second.frame[0]["first"]
        dut._log.info("%s: %d beats, last transfer +%d, next order triggered +%d, first beat +%d",
                      cut, len(first.frame), end - first.handshake, second.handshake - first.handshake,
                      start - first.handshake)
        assert (end + 1 > second.handshake + 3) == behind, f"{cut}: next order staged {not behind}"
        wanted = max(second.handshake + 3, end + 1)
        assert start == wanted, f"{cut}: first beat {start - end} cycles after the cut frame's last beat"


# Message lengths by template for the look-ahead tests, frames of 24, 15, 14, 16 and 30 beats
LOOKAHEAD_LENGTHS = {0: 40, 1: 6, 2: 1, 3: 7, 5: 64}


def lookahead_templates(env, seed):
    """Give sessions 0 and 2 random messages of the look-ahead lengths, and session 1 no credit."""
    rng = random.Random(seed)
    for session in (0, 2):
        for template, length in LOOKAHEAD_LENGTHS.items():
            env.templates[(session, template)] = make_template(rng, length, zero=())
    close_window(env.sessions[1])


def fill_window(session):
    session.set_credit(8000)


async def settle(env, limit):
    """Run until idle, and name a broken order stream ahead of the hang it leaves."""
    try:
        await env.run_until_idle(limit=limit)
    except AssertionError:
        check_order_stream(env.records)
        raise


def unfinished_frame(records):
    """Data of the beats transferred since the last tlast."""
    beats = []
    finished = True
    for rec in records:
        if rec["m_order_tvalid"] and rec["m_order_tready"]:
            if finished:
                beats = []
            beats.append(rec["m_order_tdata"])
            finished = rec["m_order_tlast"]
    return [] if finished else beats


async def lookahead_case(env, ahead, offset, label, session=0, decision=(0, "commit"), stalls=(),
                         resets=()):
    """An order on an idle line, a trigger refused for credit at offset, and an order in its cycle 3.

    The case is checked against the model on its own, so a sweep costs time in proportion to its
    length. Stalls and resets are timed from the first order's handshake.
    """
    # Trigger the three orders from an idle line
    start = env.cycle + 2
    first = env.add(OrderScript(session, ahead, earliest=start, decision=decision, stalls=stalls,
                                resets=resets, setup=fill_window))
    refused = env.add(OrderScript(1, 0, earliest=start + offset, decision=(0, "commit")))
    staged = env.add(OrderScript(0, 0, earliest=start + offset + 3, decision=(0, "commit"),
                                 setup=fill_window))

    # Compare every beat and result with the model
    try:
        await settle(env, 400)
        orders = evaluate(env)
    except AssertionError as error:
        # Show the first words of a frame left open beside the model's frame for the order in cycle 3
        model = split_beats(build_frame(env.sessions[0], env.template(0, 0), 0, 0, 0, {}))
        env.log.error("%s: open frame begins %s, the model's order in cycle 3 begins %s", label,
                      [f"{data:08x}" for data in unfinished_frame(env.records)[:4]],
                      [f"{data:08x}" for data, _ in model[:4]])
        raise AssertionError(f"{label}: {error}") from error
    by_script = {id(order.script): order for order in orders}
    first, refused, staged = by_script[id(first)], by_script[id(refused)], by_script[id(staged)]

    # Check the planned timing and outcomes
    handshakes = (first.handshake - start, refused.handshake - start, staged.handshake - start)
    assert handshakes == (0, offset, offset + 3), f"{label}: handshakes at {handshakes}"
    assert first.accepted and first.frame[0]["first"] == start + 3, f"{label}: first order not sent at once"
    assert refused.refused == REFUSED_CREDIT, f"{label}: trigger without credit ended {refused.refused}"
    assert staged.accepted and staged.forced is None, f"{label}: order in cycle 3 not accepted whole"
    assert len(staged.frame) == frame_beats(LOOKAHEAD_LENGTHS[0]) and staged.frame[-1]["user"] == 0, \
        f"{label}: order in cycle 3 sent {len(staged.frame)} beats"

    # Start the next case from an empty record
    env.records = []
    env.scripts = []
    return first, refused, staged


def oldest_at_check(first, refused):
    """The frame ahead was sent whole by the refused trigger's handshake."""
    return first.frame[-1]["transfer"] <= refused.handshake


@cocotb.test(**WATCHDOG)
async def test_lookahead_meets_refusal(dut):
    """A refusal whose cycle 2 reads its look-ahead and cycle 3 the last word of the frame ahead."""
    env = await setup(dut, 26)
    lookahead_templates(env, 27)

    # Refuse at +12 behind a 6-byte order, and trigger a 40-byte order in the refusal's cycle 3
    first, refused, staged = await lookahead_case(env, 1, 12, "trigger at +12 behind a 15-beat frame")
    start = first.handshake
    assert len(first.frame) == 15 and first.frame[-1]["transfer"] == start + 17, \
        f"frame ahead ended in cycle {first.frame[-1]['transfer'] - start} with {len(first.frame)} beats"
    assert staged.handshake == start + 15 and staged.frame[0]["first"] == start + 18, \
        f"order in cycle 3 started in cycle {staged.frame[0]['first'] - start}"
    assert staged.frame[-1]["transfer"] == start + 41, \
        f"order in cycle 3 ended in cycle {staged.frame[-1]['transfer'] - start}"
    dut._log.info("trigger at +12 refused at +14, order at +15 sent 24 beats from +18 to +41 behind the "
                  "15-beat frame")


@cocotb.test(**WATCHDOG)
async def test_lookahead_refusal_sweep(dut):
    """Refusals swept across the last reads of frames of 14, 15, 16 and 30 beats, with and without MAC stalls."""
    env = await setup(dut, 27)
    lookahead_templates(env, 28)
    patterns = [
        ("no stall", lambda beats, offset: []),
        ("stall before the last reads", lambda beats, offset: [beats - 4, beats - 3]),
        ("stall in the refusal's cycle 1", lambda beats, offset: [offset + 1]),
    ]

    # Sweep frames of every length with each stall pattern
    oldest = 0
    cases = 0
    for template in (2, 1, 3, 5):
        beats = frame_beats(LOOKAHEAD_LENGTHS[template])
        for name, stalls in patterns:
            # Put the refusal's cycle 3 from 2 cycles before the last read to after the last transfer
            for offset in range(beats - 5, beats + 4):
                label = f"{beats}-beat frame, {name}, refusal at +{offset + 2}"
                first, refused, staged = await lookahead_case(env, template, offset, label,
                                                              stalls=stalls(beats, offset))
                assert len(first.frame) == beats, f"{label}: frame ahead sent {len(first.frame)} beats"
                oldest += oldest_at_check(first, refused)
                cases += 1
        dut._log.info("%d-beat frames ahead checked, %d cases so far, %d with the refused order the oldest",
                      beats, cases, oldest)
    assert oldest and oldest < cases, f"{oldest} of {cases} refused orders were the oldest at their check"


@cocotb.test(**WATCHDOG)
async def test_lookahead_refusal_cut(dut):
    """Refusals swept across the cut beat of a frame ahead aborted or reset, with MAC stalls."""
    env = await setup(dut, 28)
    lookahead_templates(env, 29)
    oldest = 0
    cases = 0

    # Abort a 30-beat order ahead, trigger at the first ready, and hold its cut beat up to 6 cycles
    # An open order holds the trigger port, so only a stall can put the cut in the refusal's cycles.
    for decided in (6, 12, 22):
        for hold in (0, 2, 3, 4, 5, 6):
            label = f"abort at +{decided}, cut beat held {hold}"
            first, refused, staged = await lookahead_case(
                env, 5, decided + 1, label, decision=(decided, "abort"), stalls=range(decided, decided + hold))
            assert first.frame[-1]["user"] == 1, f"{label}: frame ahead not cut"
            oldest += oldest_at_check(first, refused)
            cases += 1
    dut._log.info("aborts of 30-beat frames checked, %d cases so far", cases)

    # Reset the session of a committed order ahead in the refusal's cycle 2 or 3
    # A reset cuts the frame in its own cycle and gives its header read to the look-ahead.
    variants = [
        ("reset in cycle 2", lambda offset: [offset + 2], lambda offset: []),
        ("reset in cycle 2, stall", lambda offset: [offset + 2], lambda offset: [offset + 2]),
        ("reset in cycle 3", lambda offset: [offset + 3], lambda offset: []),
    ]
    for template in (1, 5):
        beats = frame_beats(LOOKAHEAD_LENGTHS[template])
        for name, resets, stalls in variants:
            for offset in range(8, 15):
                label = f"{beats}-beat frame, {name}, refusal at +{offset + 2}"
                first, refused, staged = await lookahead_case(
                    env, template, offset, label, session=2,
                    resets=[(rel, 2) for rel in resets(offset)], stalls=stalls(offset))
                assert first.forced is None or first.forced[0] == FORCED_RESET, f"{label}: {first.forced}"
                oldest += oldest_at_check(first, refused)
                cases += 1
        dut._log.info("resets of %d-beat frames checked, %d cases so far", beats, cases)
    dut._log.info("%d cut cases, %d with the refused order the oldest at its check", cases, oldest)


@cocotb.test(**WATCHDOG)
async def test_decisions(dut):
    """Commit, abort mid-frame, abort and commit on the last beat, late commit, early abort."""
    env = await setup(dut, 3)
    beats = frame_beats(64)
    last_load = beats - 1 + 2
    env.add(OrderScript(0, 0, decision=(last_load, "commit")))
    env.add(OrderScript(0, 0, decision=(12, "abort")))
    env.add(OrderScript(1, 0, decision=(last_load, "abort")))
    env.add(OrderScript(1, 0, decision=(last_load + 1, "commit")))
    env.add(OrderScript(2, 0, decision=(0, "abort")))
    env.add(OrderScript(2, 0, decision=(2, "both")))
    env.add(OrderScript(3, 1, decision=(15, "commit")))
    await env.run_until_idle()
    orders = evaluate(env)
    lengths = [len(order.frame) for order in orders]
    assert lengths == [beats, 11, beats, beats, 1, 1, 14], lengths
    users = [order.frame[-1]["user"] for order in orders]
    assert users == [0, 1, 1, 1, 1, 1, 0], users
    codes = [code for _, code in results_of(env)]
    assert codes == [COMMITTED, ABORTED, ABORTED, FORCED_UNDECIDED, ABORTED, ABORTED, ABORTED,
                     COMMITTED], codes
    dut._log.info("decision cases checked: %s", codes)


@cocotb.test(**WATCHDOG)
async def test_late_fields(dut):
    """Deadlines in both modes, odd and even offsets, checks and replacement."""
    env = await setup(dut, 4)
    # In-order template 2 has zero bytes at frame bytes 62 to 125, so cycle 10 is the deadline
    cases = [
        (2, [(10, 64, 0x11223344)], "commit"),
        (2, [(11, 64, 0x11223344)], "commit"),
        (2, [(10, 63, 0xA1B2C3D4)], "commit"),
        (2, [(11, 63, 0xA1B2C3D4)], "commit"),
        (2, [(10, 121, 0xDEADBEEF)], "commit"),
        (2, [(11, 121, 0xDEADBEEF)], "commit"),
        (2, [(0, 70, 0x01020304), (1, 66, 0x55667788), (2, 81, 0x9ABCDEF0), (3, 70, 0x0BADF00D)], "commit"),
        (2, [(3, 50, 0x1)], "commit"),
        (0, [(3, 116, 0x1)], "commit"),
        (2, [(3, 70, 0x1), (4, 72, 0x2)], "commit"),
        (2, [(1 + i, 62 + 4 * i, 0x100 + i) for i in range(9)], "commit"),
        (2, [(0, 50, 0x5)], "commit"),
        (2, [(0, 70, 0x5), (1, 71, 0x6)], "commit"),
    ]
    # Pad template 3 has its pad word at frame byte 114, template 6 at 250
    cases += [
        (3, [(2, 62, 0x12345678), (3, 67, 0x9ABCDEF0)], "commit"),
        (3, [(110 // 4 - 2, 110, 0xCAFEF00D)], "commit"),
        (3, [(110 // 4 - 1, 110, 0xCAFEF00D)], "commit"),
        (3, [(109 // 4 - 2, 109, 0x0BEEF00D)], "commit"),
        (3, [(109 // 4 - 1, 109, 0x0BEEF00D)], "commit"),
        (3, [(5, 112, 0x1)], "commit"),
        (6, [(15, 80, 0x0F0F0F0F), (40, 181, 0x77777777), (50, 231, 0x12121212)], "commit"),
        (3, [], "commit"),
    ]
    for template, fields, decision in cases:
        length = env.template(0, template).length
        env.add(OrderScript(0, template, fields=fields, decision=(frame_beats(length) - 2, decision), gap=100))
    await env.run_until_idle()
    orders = evaluate(env)
    forced = [order.forced[0] if order.forced else None for order in orders]
    expected = [None, FORCED_DEADLINE, None, FORCED_DEADLINE, None, FORCED_DEADLINE, None, FORCED_RANGE,
                FORCED_RANGE, FORCED_OVERLAP, FORCED_COUNT, FORCED_RANGE, FORCED_OVERLAP,
                None, None, FORCED_DEADLINE, None, FORCED_DEADLINE, FORCED_PAD, None, None]
    assert forced == expected, forced
    dut._log.info("late-field outcomes %s", forced)


@cocotb.test(**WATCHDOG)
async def test_back_to_back(dut):
    """Staged orders follow the previous frame with no idle cycle."""
    env = await setup(dut, 5)
    for index in range(12):
        env.add(OrderScript(index % 4, 0, decision=(0, "commit")))
    await env.run_until_idle()
    orders = evaluate(env)
    frames = [order.frame for order in orders]
    gaps = [frames[i + 1][0]["first"] - frames[i][-1]["transfer"] for i in range(len(frames) - 1)]
    assert all(gap == 1 for gap in gaps[1:]), gaps
    dut._log.info("gaps between frames %s", gaps)


@cocotb.test(**WATCHDOG)
async def test_advance_meets_check(dut):
    """A check around the older order's last transfer sees SND.NXT and the in-flight length in step."""
    env = await setup(dut, 25)
    length = env.template(0, 0).length
    beats = frame_beats(length)
    plan = []
    for credit in (2 * length, 2 * length - 1):
        for stall in (0, 3):
            for offset in range(-2, 3):
                # Put the second check at the first order's last transfer plus offset
                stalls = list(range(2 + beats, 2 + beats + stall))
                first = env.add(OrderScript(0, 0, decision=(0, "commit"), stalls=stalls, gap=60,
                                            setup=lambda entry, credit=credit: entry.set_credit(credit)))
                second = env.add(OrderScript(0, 0, decision=(0, "commit"), gap=beats + stall + offset - 1))
                plan.append((credit, stall, offset, first, second))
    await env.run_until_idle(limit=20000)
    orders = evaluate(env)
    by_script = {id(order.script): order for order in orders}

    # Check each pair against the specification's arithmetic
    seen = set()
    for credit, stall, offset, first, second in plan:
        older = by_script[id(first)]
        younger = by_script[id(second)]
        label = f"credit {credit}, stall {stall}, offset {offset}"
        transfer = older.frame[-1]["transfer"]
        check = younger.handshake + 2
        seen.add(check - transfer)
        writes = [r["cycle"] for r in env.records if r["nxt_wr_valid"] and not r["nxt_wr_fin"]
                  and older.handshake <= r["cycle"] <= transfer + 1]
        assert writes == [transfer], f"{label}: SND.NXT written in cycles {writes}, transfer in {transfer}"
        assert younger.seq == (older.seq + length) & 0xFFFFFFFF, f"{label}: sequence {younger.seq:08x}"
        expected = None if credit == 2 * length else REFUSED_CREDIT
        assert younger.refused == expected, f"{label}: check in cycle {check - transfer} of the transfer, " \
            f"refusal {younger.refused}, expected {expected}"
    assert {-1, 0, 1, 2} <= seen, f"checks at {sorted(seen)} cycles from the last transfer"
    dut._log.info("%d checks from %d to %d cycles after the older order's last transfer agree", len(plan),
                  min(seen), max(seen))


@cocotb.test(**WATCHDOG)
async def test_session_reset(dut):
    """Session reset forces in-flight orders and refuses a trigger in its cycle."""
    env = await setup(dut, 6)
    env.add(OrderScript(1, 0, decision=(20, "commit"), resets=[(10, 1)]))
    env.add(OrderScript(2, 0, decision=(0, "commit"), resets=[(0, 2)]))
    env.add(OrderScript(3, 0, decision=(0, "commit"), resets=[(2, 3)]))
    env.add(OrderScript(0, 0, decision=(5, "commit"), resets=[(7, 2)]))
    await env.run_until_idle()
    orders = evaluate(env)
    outcome = [(order.refused, order.forced[0] if order.forced else None) for order in orders]
    assert outcome == [(None, FORCED_RESET), (REFUSED_STATE, None), (None, FORCED_RESET), (None, None)], outcome
    dut._log.info("session reset outcomes %s", outcome)


@cocotb.test(**WATCHDOG)
async def test_forced_flag_across_orders(dut):
    """An older aborted order ends after the younger order's forced abort; each result names its own order."""
    env = await setup(dut, 12)
    # Force the younger order behind a stall
    env.add(OrderScript(0, 0, decision=(4, "abort"), stalls=range(3, 40)))
    env.add(OrderScript(0, 0, fields=[(3, 50, 0x1)], decision=(6, "abort"), gap=0))
    await env.run_until_idle()
    orders = evaluate(env)
    older, younger = orders
    seen = [(r["m_result_code"], r["m_result_seq"], r["m_result_order_forced"])
            for r in env.records if r["m_result_valid"]]
    expected = [(FORCED_RANGE, younger.seq, 1), (ABORTED, older.seq, 0), (ABORTED, younger.seq, 1)]
    assert seen == expected, f"results {seen}, expected {expected}"
    dut._log.info("results in order %s", [(code, flag) for code, _, flag in seen])


@cocotb.test(**WATCHDOG)
async def test_reset_sweep(dut):
    """Session reset in every cycle from the trigger to after the last transfer, last beat held."""
    env = await setup(dut, 24)
    session = 1
    beats = frame_beats(64)
    last_load = 2 + beats - 1
    stalls = list(range(last_load + 1, last_load + 6))
    last_transfer = stalls[-1] + 1
    offsets = list(range(0, last_transfer + 3))
    start = env.sessions[session].snd_nxt

    def refill(entry):
        entry.set_credit(4000)

    variants = [("commit", (5, "commit")), ("commit_last", (last_load, "commit")),
                ("abort_last", (last_load, "abort")), ("staged", (0, "commit"))]
    plan = []
    for name, decision in variants:
        for offset in offsets:
            first = env.add(OrderScript(session, 0, decision=decision, resets=[(offset, session)],
                                        stalls=stalls, gap=60, setup=refill))
            second = None
            if name == "staged":
                second = env.add(OrderScript(session, 0, decision=(0, "commit"), gap=0))
            plan.append((name, offset, first, second))
    dut._log.info("sweeping a session reset over %d cycles in %d variants", len(offsets), len(variants))
    await env.run_until_idle(limit=30000)
    orders = evaluate(env)
    by_script = {id(order.script): order for order in orders}

    # Check each order against the reset rule
    advanced = 0
    for name, offset, first, second in plan:
        order = by_script[id(first)]
        label = f"{name} reset at +{offset}"
        forced = order.forced[0] if order.forced else None
        if offset < 2:
            assert order.refused == REFUSED_STATE, f"{label}: {order.refused}"
        elif offset <= last_load:
            assert forced == FORCED_RESET, f"{label}: forced {forced}"
            assert order.frame[-1]["user"] == 1, f"{label}: no tuser"
            assert len(order.frame) == min(offset - 1, beats), f"{label}: {len(order.frame)} beats"
        else:
            assert forced is None, f"{label}: forced {forced} after the last beat was loaded"
            assert len(order.frame) == beats, f"{label}: {len(order.frame)} beats"
            assert order.frame[-1]["transfer"] - order.handshake == last_transfer, f"{label}: last beat not held"
            assert order.frame[-1]["user"] == int(name == "abort_last"), f"{label}: tuser"
        spared_commit = offset > last_load and name != "abort_last"
        committed = order.advance_cycle is not None
        assert committed == spared_commit, f"{label}: SND.NXT advanced {committed}"
        advanced += committed
        if second is not None:
            later = by_script[id(second)]
            later_forced = later.forced[0] if later.forced else None
            # Take the reset's cycle from the staged order's own handshake
            age = offset - (later.handshake - order.handshake)
            if age < 0:
                assert later.refused is None and later_forced is None, f"{label}: staged order hit"
                assert later.seq == order.seq, f"{label}: staged order sequence"
            elif age < 2:
                assert later.refused == REFUSED_STATE, f"{label}: staged {later.refused}"
            else:
                assert later_forced == FORCED_RESET, f"{label}: staged order forced {later_forced}"
                assert later.frame[-1]["user"] == 1, f"{label}: staged order without tuser"
                if offset > last_load:
                    assert later.seq == (order.seq + 64) & 0xFFFFFFFF, f"{label}: staged sequence"
            advanced += later.advance_cycle is not None
    final = env.sessions[session].snd_nxt
    assert final == (start + 64 * advanced) & 0xFFFFFFFF, f"SND.NXT {final:08x} after {advanced} orders"
    codes = {}
    for _, code in results_of(env):
        codes[code] = codes.get(code, 0) + 1
    dut._log.info("reset sweep: %d orders, %d advanced SND.NXT, result codes %s", len(orders), advanced,
                  codes)


@cocotb.test(**WATCHDOG)
async def test_fin(dut):
    """FIN waits for the session's order, then writes SND.NXT + 1."""
    env = await setup(dut, 7)
    env.add(OrderScript(3, 0, decision=(3, "commit")))
    env.fin_requests.append((2, 3))
    env.fin_requests.append((3, 1))
    start = env.sessions[3].snd_nxt
    other = env.sessions[1].snd_nxt
    await env.run_until_idle()
    evaluate(env)
    fins = [r for r in env.records if r["nxt_wr_valid"] and r["nxt_wr_fin"]]
    done = [r for r in env.records if r["fin_done_valid"]]
    orders = [r for r in env.records if r["nxt_wr_valid"] and not r["nxt_wr_fin"]]
    assert len(fins) == 2 and len(done) == 2 and len(orders) == 1
    assert fins[0]["cycle"] > orders[0]["cycle"], "FIN before the order finished"
    assert fins[0]["nxt_wr_value"] == (start + 64 + 1) & 0xFFFFFFFF
    assert fins[0]["nxt_wr_session"] == 3 and done[0]["fin_done_session"] == 3
    assert fins[1]["nxt_wr_value"] == (other + 1) & 0xFFFFFFFF
    assert fins[1]["nxt_wr_session"] == 1 and done[1]["fin_done_session"] == 1
    assert env.sessions[3].fin_sent == 1 and env.sessions[1].fin_sent == 1
    dut._log.info("FIN written at cycle %d", fins[0]["cycle"])


@cocotb.test(**WATCHDOG)
async def test_fin_waits_for_credit(dut):
    """FIN on a closed window waits until the credit reaches 1."""
    env = await setup(dut, 12)
    session = env.sessions[2]
    session.set_credit(0)
    start = session.snd_nxt
    env.fin_requests.append((2, 2))

    # Hold the window closed
    await env.run(300)
    taken = [r["cycle"] for r in env.records if r["s_fin_req_valid"] and r["s_fin_req_ready"]]
    dut._log.info("FIN request taken at cycles %s, window closed for %d cycles", taken, env.cycle)
    fins = [r for r in env.records if r["nxt_wr_valid"] and r["nxt_wr_fin"]]
    done = [r for r in env.records if r["fin_done_valid"]]
    assert not fins, f"cycle {fins[0]['cycle'] if fins else None}: FIN written with a credit of 0"
    assert not done, f"cycle {done[0]['cycle'] if done else None}: fin_done with a credit of 0"
    assert session.snd_nxt == start and session.fin_sent == 0

    # Open the window by one byte
    opened = env.cycle
    session.set_credit(1)
    dut._log.info("credit raised to 1 at cycle %d", opened)
    await env.run(40)
    fins = [r for r in env.records if r["nxt_wr_valid"] and r["nxt_wr_fin"]]
    done = [r for r in env.records if r["fin_done_valid"]]
    assert len(fins) == 1 and len(done) == 1, f"{len(fins)} FIN writes and {len(done)} fin_done after the credit"
    assert opened < fins[0]["cycle"] <= opened + 20, f"FIN written at cycle {fins[0]['cycle']}"
    assert opened < done[0]["cycle"] <= opened + 20, f"fin_done at cycle {done[0]['cycle']}"
    assert fins[0]["nxt_wr_session"] == 2 and done[0]["fin_done_session"] == 2
    assert fins[0]["nxt_wr_value"] == (start + 1) & 0xFFFFFFFF, f"FIN value {fins[0]['nxt_wr_value']:08x}"
    assert session.snd_nxt == (start + 1) & 0xFFFFFFFF and session.fin_sent == 1
    evaluate(env)
    dut._log.info("FIN written at cycle %d and done at cycle %d, %d and %d cycles after the credit",
                  fins[0]["cycle"], done[0]["cycle"], fins[0]["cycle"] - opened, done[0]["cycle"] - opened)


@cocotb.test(**WATCHDOG)
async def test_drops(dut):
    """Fields and decisions with no open order are dropped and counted."""
    env = await setup(dut, 8)
    env.add(OrderScript(0, 0, decision=(0, "commit"), fields=[(1, 70, 0x1)]))
    env.events[40] = {"decision": "commit"}
    await env.run_until_idle()
    evaluate(env)
    assert sum(r["field_drop"] for r in env.records) == 1
    assert sum(r["decision_drop"] for r in env.records) == 1
    dut._log.info("drops checked")


@cocotb.test(**WATCHDOG)
async def test_random(dut):
    """Random orders, fields, decisions and MAC backpressure on fixed seeds."""
    seed = int(os.environ.get("LAUNCH_SEED", "11"))
    rng = random.Random(seed)
    env = await setup(dut, seed, ready_percent=rng.choice([50, 70, 90]))
    for session in env.sessions:
        env.sessions[session].set_credit(rng.choice([2000, 5000, 300]))
    count = int(os.environ.get("LAUNCH_ORDERS", "150"))
    for index in range(count):
        session = rng.randrange(min(8, env.session_count))
        template = rng.choice([0, 0, 1, 2, 3, 5, 6, 7, 4])
        length = env.template(session, template).length
        fields = []
        for _ in range(rng.choice([0, 0, 1, 2, 3, 6])):
            if fields and rng.randrange(4) == 0:
                offset = rng.choice(fields)[1]
            else:
                offset = rng.randrange(62, 123)
            fields.append((rng.randrange(0, 20), offset, rng.getrandbits(32)))
        fields.sort()
        decision = (rng.randrange(0, frame_beats(length) + 4), rng.choice(["commit"] * 6 + ["abort", "both"]))
        resets = [(rng.randrange(0, 30), session)] if rng.randrange(40) == 0 else []
        gap = rng.choice([0, 0, 0, 5, 40])
        refill = None
        if rng.randrange(10) == 0:
            refill = lambda entry, credit=rng.choice([300, 2000, 8000]): entry.set_credit(credit)  # noqa: E731
        env.add(OrderScript(session, template, fields=fields, decision=decision, resets=resets, gap=gap,
                            setup=refill))
    for _ in range(count // 20):
        env.fin_requests.append((rng.randrange(count * 25), rng.randrange(min(8, env.session_count))))
    env.fin_requests.sort()
    await env.run_until_idle(limit=count * 200)
    orders = evaluate(env)
    summary = {}
    for order in orders:
        key = order.refused or (order.forced[0] if order.forced else "ok")
        summary[key] = summary.get(key, 0) + 1
    dut._log.info("random outcomes %s", summary)


@cocotb.test(**WATCHDOG)
async def test_reset_mid_traffic(dut):
    """Block reset inside a frame, then a trigger in the first cycle it can be taken."""
    env = await setup(dut, 9, ready_percent=80)
    for index in range(6):
        env.add(OrderScript(index % 3, 2, decision=(30, "commit"), fields=[(4, 70, 0x12345678)]))
    await env.run(120)
    assert env.records[-1]["m_order_tvalid"], "no frame in progress at the reset"
    history = await env.pulse_reset(3)
    during = [r for r in history if r["rst"]]
    assert len(during) == 3
    for rec in during[1:]:
        assert not rec["m_order_tvalid"] and not rec["m_result_valid"] and not rec["nxt_wr_valid"]
    for rec in during:
        assert not rec["s_trig_ready"] and not rec["s_fin_req_ready"]
    first_after = history[-1]
    assert not first_after["rst"] and not first_after["s_trig_ready"], "ready in the first cycle after reset"
    start = env.cycle
    env.scripts = []
    env.ready_percent = 100
    env.add(OrderScript(0, 0, earliest=start, decision=(5, "commit")))
    env.add(OrderScript(1, 3, decision=(5, "commit"), fields=[(3, 62, 0xA5A5A5A5)]))
    await env.run_until_idle()
    orders = evaluate(env)
    assert orders[0].handshake == start, "trigger not taken in the second cycle after reset"
    assert orders[0].frame[0]["first"] == start + 3
    dut._log.info("reset cut the frame, trigger taken at cycle %d after reset", start)


def rewrite(env, kind, rng, revalidate_after=20):
    """A template word or descriptor write as it lands, then the descriptor valid again later."""
    def land(template):
        message = bytearray(template.message)
        length = template.length
        if kind == "word":
            message[rng.randrange(0, 8)] ^= 1 + rng.randrange(255)
        else:
            length = rng.choice([60, 63, 64])
        key = next(k for k, v in env.templates.items() if v is template)

        def revalidate():
            env.templates[key] = Template(message, length, template.pad_mode, template.pad_offset, 1)
            env.log.info("cycle %d: template %s valid again", env.cycle, key)

        env.actions[env.cycle + revalidate_after] = revalidate
        return Template(message, length, template.pad_mode, template.pad_offset, 0)
    return land


async def held_run(dut, seed, decision, arrivals, kinds):
    """Triggers on one template every cycle the port allows, with host writes to it."""
    env = await setup(dut, seed)
    rng = random.Random(seed)
    env.sessions[0].set_credit(8000)
    beats = frame_beats(64)
    for _ in range(len(arrivals) * 40):
        env.add(OrderScript(0, 0, decision=(decision, "commit"), gap=0, cancel_if_refused=True,
                            setup=lambda entry: entry.set_credit(8000)))
    for arrive, kind in zip(arrivals, kinds):
        env.writes.append(HeldWrite(arrive, 0, 0, kind, rewrite(env, kind, rng)))
    await env.run_until_idle(limit=len(arrivals) * 40 * 40)
    orders = evaluate(env)
    assert not env.writes, f"{len(env.writes)} host writes never landed"

    # Check writes against orders in flight
    report = []
    for write in env.write_log:
        assert write.met is not None, f"write at {write.arrive} never met an order"
        waited = [o for o in orders if o.accepted and o.handshake < write.met
                  and o.frame[-1]["transfer"] >= write.met]
        last = max(o.frame[-1]["transfer"] for o in waited) if waited else write.met
        assert write.landed > last, f"write landed at {write.landed}, an order ended at {last}"
        assert write.landed <= last + 3, f"write landed {write.landed - last} cycles after its orders"
        during = [o for o in orders if write.met <= o.handshake <= write.landed]
        assert during, f"write at {write.arrive}: no trigger while it waited"
        codes = {o.refused for o in during}
        assert codes == {REFUSED_TEMPLATE}, f"triggers during the wait ended {codes}"
        wait = write.landed - write.arrive
        report.append((write.kind, wait, len(waited), len(during)))
        dut._log.info(
            "%s write at %d: waited %d cycles (%.2f frame times) for %d orders, %d triggers "
            "refused meanwhile, landed %d cycles after the last of them",
            write.kind, write.arrive, wait, wait / beats, len(waited), len(during), write.landed - last
        )
        assert wait <= len(waited) * beats + 4, f"wait of {wait} cycles for {len(waited)} frames"
    accepted_after = [o for o in orders if o.accepted and o.handshake > env.write_log[-1].landed]
    assert accepted_after, "no order accepted after the last write"
    return env, orders, report, beats


@cocotb.test(**WATCHDOG)
async def test_held_template_one_frame(dut):
    """A write behind one order in flight lands within one frame time, refusing new triggers."""
    beats = frame_beats(64)
    env, orders, report, beats = await held_run(dut, 21, beats + 1, [40, 330, 620, 910],
                                                ["word", "desc", "word", "desc"])
    for kind, wait, frames, refused in report:
        assert frames == 1, f"{frames} orders in flight at the meet"
        assert wait <= beats + 4, f"{kind} write waited {wait} cycles, more than one frame time"
    dut._log.info("one-frame waits %s cycles for %d-beat frames",
                  [wait for _, wait, _, _ in report], beats)


@cocotb.test(**WATCHDOG)
async def test_held_template_staged(dut):
    """With a staged order behind the active one, the write waits for both and no more."""
    env, orders, report, beats = await held_run(dut, 22, 0, [50, 345, 641, 930, 1222],
                                                ["word", "desc", "word", "word", "desc"])
    assert any(frames == 2 for _, _, frames, _ in report), "no write met a staged order"
    dut._log.info("waits behind active and staged orders %s cycles for %d-beat frames",
                  [(wait, frames) for _, wait, frames, _ in report], beats)


@cocotb.test(**WATCHDOG)
async def test_ack_sent(dut):
    """Every order end reports the acknowledgment number its frame carried."""
    env = await setup(dut, 23, ready_percent=70)
    rng = random.Random(23)

    def move_rcv_nxt(entry):
        entry.rcv_nxt = rng.getrandbits(32)

    for index in range(40):
        session = rng.randrange(min(4, env.session_count))
        decision = rng.choice([(0, "commit"), (0, "commit"), (12, "commit"), (5, "abort")])
        env.add(OrderScript(session, rng.choice([0, 1, 5]), decision=decision, gap=rng.choice([0, 0, 3]),
                            setup=move_rcv_nxt))
    env.fin_requests.append((300, 1))
    await env.run_until_idle(limit=20000)
    orders = evaluate(env)
    sent = [r for r in env.records if r["ack_sent_valid"]]
    fins = [r for r in env.records if r["nxt_wr_valid"] and r["nxt_wr_fin"]]
    assert sent and len(sent) == sum(1 for r in env.records if r["nxt_wr_valid"] and not r["nxt_wr_fin"])
    assert fins and not any(r["ack_sent_valid"] for r in fins), "ack_sent with a FIN write"
    values = {r["ack_sent_value"] for r in sent}
    assert len(values) > len(sent) // 2, "acknowledgment numbers did not vary"
    dut._log.info("%d order ends reported with %d different acknowledgments, %d orders",
                  len(sent), len(values), len(orders))


def run_build(name, parameters):
    sys.path.insert(0, str(HERE.parents[1]))
    from sim import RTL, run
    sources = [RTL / "coa_csum.v", RTL / "coa_launch_fields.v", RTL / "coa_launch_results.v",
               RTL / "coa_launch_reader.v", RTL / "coa_launch_beat.v", RTL / "coa_launch.v",
               HERE.parents[1] / "checkers" / "coa_launch_checker.sv",
               HERE.parents[1] / "checkers" / "coa_launch_beat_checker.sv"]
    run("coa_launch", sources, "test_launch", f"launch/{name}", parameters=parameters, test_dir=HERE,
        extra_env={"PYTHONPATH": os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])})


@pytest.mark.parametrize("build", ["large", "small"])
def test_launch_runner(build):
    sys.path.insert(0, str(HERE.parents[1]))
    from sim import LARGE, SMALL
    run_build(build, LARGE if build == "large" else SMALL)
