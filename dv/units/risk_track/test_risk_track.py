# Order tracker tests

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

from track_env import CheckStandIn, Config, Engine, Env, Strategy  # noqa: E402
from track_model import COMMITTED, DISABLED, PASS, SESSION_KILLED, STRATEGY_ABORT  # noqa: E402

QUANTITY = 7
PRICE = 8

# Fail a test that runs past 40,000 cycles
WATCHDOG = {"timeout_time": 40_000 * 3103, "timeout_unit": "ps"}


def directed_env(dut, seed, beats=(20, 20), refuse=0.0, stall=0.0):
    """An environment with scripted triggers, decisions and check results only."""
    env = Env(dut, seed)
    env.engine = Engine(random.Random(seed + 1), refuse=refuse, beats=beats, stall=stall)
    env.strategy = Strategy(random.Random(seed + 2), env.sessions, env.templates, rate=0, stray=0)
    env.check = CheckStandIn(random.Random(seed + 3), env.instruments, early_fail=0, verdict_pass=1,
                             verdict_drop=0, touch=0, mask=0)
    return env


def order_plan(case):
    """Check stand-in plan of one directed case."""
    plan = dict(touch_at=set(case.get("touch", ())), drop_at=set(case.get("drop", ())),
                codes=dict(case.get("codes", {})))
    if "early" in case:
        plan.update(early_fail=True, early_code=case["early"])
    if case.get("early_missing"):
        plan.update(early_valid=False)
    return plan


def tracked(env):
    """The model's orders, oldest first."""
    return env.model.log


def event_cycles(env, name):
    return [cycle for cycle, (_, got) in enumerate(env.history) if got[name]]


@cocotb.test(**WATCHDOG)
async def test_decision_cycles(dut):
    """Each forwarding rule on one order at a time, against cycles worked out by hand."""
    env = directed_env(dut, 11)
    code = QUANTITY
    cases = [
        dict(name="abort in cycle 0", decisions=[(0, "abort")], expect=("abort", 4, STRATEGY_ABORT)),
        dict(name="abort in cycle 1", decisions=[(1, "abort")], expect=("abort", 4, STRATEGY_ABORT)),
        dict(name="abort in cycle 2", decisions=[(2, "abort")], expect=("abort", 4, STRATEGY_ABORT)),
        dict(name="abort in cycle 3", decisions=[(3, "abort")], expect=("abort", 4, STRATEGY_ABORT)),
        dict(name="abort in cycle 4", decisions=[(4, "abort")], expect=("abort", 5, STRATEGY_ABORT)),
        dict(name="abort in cycle 6", decisions=[(6, "abort")], expect=("abort", 7, STRATEGY_ABORT)),
        dict(name="both strobes in cycle 2", decisions=[(2, "both")], expect=("abort", 4, STRATEGY_ABORT)),
        dict(name="commit in cycle 0", decisions=[(0, "commit")], expect=("commit", 9, PASS)),
        dict(name="commit in cycle 12", decisions=[(12, "commit")], expect=("commit", 13, PASS)),
        dict(name="commit in cycle 20", decisions=[(20, "commit")], expect=("commit", 21, PASS)),
        dict(name="commit, last field in cycle 10", decisions=[(0, "commit")], touch=(5, 10),
             expect=("commit", 18, PASS)),
        dict(name="commit, field in cycle 3", decisions=[(0, "commit")], touch=(3,), expect=("commit", 11, PASS)),
        dict(name="trigger-time failure with a commit", decisions=[(0, "commit")], early=3,
             expect=("abort", 4, 3)),
        dict(name="trigger-time failure with a late abort", decisions=[(6, "abort")], early=5,
             expect=("abort", 4, 5), drops=(6,)),
        dict(name="trigger-time failure with an early abort", decisions=[(1, "abort")], early=2,
             expect=("abort", 4, 2)),
        dict(name="failing verdict", decisions=[(2, "commit")], codes={0: code}, expect=("abort", 9, code)),
        dict(name="failing verdict, then a passing one", decisions=[(0, "commit")], codes={0: code, 1: PASS},
             touch=(5,), expect=("commit", 13, PASS)),
        dict(name="failing verdict met by a field", decisions=[(0, "commit")], codes={0: code, 1: PASS},
             touch=(8,), expect=("commit", 16, PASS)),
        dict(name="verdict late", decisions=[(0, "commit")], drop=(8, 9, 10, 11), expect=("commit", 13, PASS)),
        dict(name="field masks the commit", decisions=[(0, "commit")], touch=(9,), expect=("commit", 17, PASS)),
        dict(name="field masks the commit twice", decisions=[(0, "commit")], touch=(9, 17),
             expect=("commit", 25, PASS)),
        dict(name="second decision", decisions=[(5, "commit"), (7, "abort")], expect=("commit", 9, PASS),
             drops=(7,)),
        dict(name="trigger-time result missing", decisions=[(0, "commit")], early_missing=True,
             expect=("abort", 4, DISABLED)),
        dict(name="abort after a ready verdict", decisions=[(10, "abort")], expect=("abort", 11, STRATEGY_ABORT)),
    ]
    at = 2
    for case in cases:
        env.strategy.script.append(dict(at=at, decisions=case["decisions"]))
        env.check.script.append(order_plan(case))
        at += 45

    # Refused orders take nothing, and a decision in cycle 3 of one is dropped
    refused = [dict(name="refused with a commit", decisions=[(0, "commit")]),
               dict(name="refused with a decision in cycle 3", decisions=[(1, "abort"), (3, "commit")],
                    drops=(3,))]
    for case in refused:
        env.engine.plan[len(env.strategy.script)] = True
        env.strategy.script.append(dict(at=at, decisions=case["decisions"]))
        env.check.script.append(order_plan(case))
        at += 45
    await env.start()
    await env.run_until_quiet(limit=at + 200)

    # Stray decision with no order
    env.strategy.add(env.cycle + 3, "commit")
    await env.run(8)

    orders = tracked(env)
    assert len(orders) == len(cases) + len(refused), f"{len(orders)} orders tracked"
    drops = []
    for order, case in zip(orders, cases + refused):
        drops += [order.start + cycle for cycle in case.get("drops", ())]
        if "expect" not in case:
            assert order.forwarded is None, f"{case['name']}: decision forwarded for a refused order"
            continue
        kind, cycle, verdict = case["expect"]
        assert order.forwarded == (kind, order.start + cycle), (
            f"{case['name']}: forwarded {order.forwarded[0]} in cycle {order.forwarded[1] - order.start}, "
            f"expected {kind} in cycle {cycle}")
        assert order.code == verdict, f"{case['name']}: verdict {order.code}, expected {verdict}"
        dut._log.info("%s: %s in cycle %d, verdict %d", case["name"], kind, cycle, verdict)
    stray = env.cycle - 8 + 3
    assert event_cycles(env, "event_decision_drop") == drops + [stray], (
        f"decision drops in cycles {event_cycles(env, 'event_decision_drop')}, expected {drops + [stray]}")

    # The masked commit adds the values of the new version's verdict
    index = [case["name"] for case in cases].index("field masks the commit")
    masked = orders[index]
    plan = env.check.plans[index]
    assert masked.commit_values[3:] == plan["values"][1], "masked commit carries the old verdict's values"
    assert env.counts["masked"] == 3, f"{env.counts['masked']} masked commits"
    assert env.check_decided() == len(orders)
    dut._log.info("%s", env.summary())


@cocotb.test(**WATCHDOG)
async def test_commit_masked(dut):
    """A field in the commit cycle masks the commit, which then waits for the new verdict."""
    env = directed_env(dut, 12)
    at = 2
    cases = [(0, {9}, 17), (12, {13}, 21), (0, {9, 17}, 25), (0, {8}, 16), (0, {10}, 9), (15, {16, 17}, 25)]
    for commit, touches, _ in cases:
        env.strategy.script.append(dict(at=at, decisions=[(commit, "commit")]))
        env.check.script.append(dict(touch_at=touches))
        at += 50
    await env.start()
    await env.run_until_quiet(limit=at + 200)
    orders = tracked(env)
    got = [order.forwarded[1] - order.start for order in orders]
    assert got == [cycle for _, _, cycle in cases], f"commits in cycles {got}"
    assert all(order.forwarded[0] == "commit" for order in orders)
    assert env.counts["masked"] == 5, f"{env.counts['masked']} masked commits"
    dut._log.info("commits in cycles %s of their orders, %d masked", got, env.counts["masked"])


@cocotb.test(**WATCHDOG)
async def test_refusal_after_next_trigger(dut):
    """A refusal queued behind an older result is issued after the next trigger and still finds its order."""
    env = directed_env(dut, 13, beats=(30, 30))
    env.strategy.script = [dict(at=2, decisions=[(0, "commit")]),
                           dict(at=33, decisions=[(1, "abort")]),
                           dict(at=36, decisions=[(0, "commit")])]
    env.engine.plan[1] = True
    await env.start()
    await env.run_until_quiet(limit=300)

    first, refused, after = env.engine.orders
    assert (refused.handshake - first.handshake, after.handshake - refused.handshake) == (31, 3), (
        f"handshakes in cycles {first.handshake}, {refused.handshake}, {after.handshake}")
    results = [(cycle, values["s_result_code"]) for cycle, (values, _) in enumerate(env.history)
               if values["s_result_valid"]]
    refusal = [cycle for cycle, code in results if 2 <= code <= 6]
    assert refusal == [refused.handshake + 4], f"refusal in cycles {refusal}"
    assert results[0] == (refused.handshake + 3, COMMITTED), f"results {results}"

    orders = tracked(env)
    assert orders[1].outcome == "refused" and orders[1].forwarded is None
    assert orders[2].forwarded == ("commit", after.handshake + 9), f"third order {orders[2].forwarded}"
    assert after.final == COMMITTED
    assert env.counts["mismatches"] == 0 and env.counts["result_drops"] == 0
    assert env.counts["true_matches"] == 3
    assert env.check_decided() == 3
    dut._log.info("refusal in cycle 4 matched to its order, next order committed in cycle 9")


@cocotb.test(**WATCHDOG)
async def test_reset_drain(dut):
    """A gate reset with an accepted open order drains it, and a trigger right after a reset is tracked."""
    env = directed_env(dut, 14, beats=(30, 30))
    env.pause_after_reset = False
    env.strategy.script = [dict(at=2, decisions=[(40, "commit")]),
                           dict(at=11, decisions=[(0, "commit")])]
    env.reset_gate(8, 3)
    await env.start()
    await env.run_until_quiet(limit=300)

    held, after = env.engine.orders[:2]
    assert held.decisions == 1 and held.decision[0] == "abort", f"held order took {held.decision}"
    assert held.decision[1] == 11, f"drain abort taken in cycle {held.decision[1]}"
    assert held.final != COMMITTED
    assert after.handshake == 12, f"next trigger in cycle {after.handshake}"
    orders = [order for order in tracked(env) if order.start > held.handshake]
    assert len(orders) == 1 and orders[0].start == after.handshake
    assert orders[0].forwarded == ("commit", after.handshake + 9)
    drains = event_cycles(env, "m_decision_abort")
    assert drains[0] == 11, f"aborts in cycles {drains}"
    assert env.counts["drain_aborts"] == 1 and env.counts["result_drops"] == 1
    dut._log.info("drain abort in cycle 11, next order tracked from cycle 12")

    # Trigger in the first cycle after a reset of an idle gate
    base = env.cycle + 5
    env.reset_gate(base, 2)
    env.strategy.script = [dict(at=base + 2, decisions=[(0, "commit")])]
    await env.run_until_quiet(limit=300)
    last = tracked(env)[-1]
    assert last.start == base + 2, f"trigger after reset tracked in cycle {last.start}"
    assert last.forwarded == ("commit", base + 11)
    assert env.counts["drain_aborts"] == 1
    dut._log.info("trigger in the first cycle after a reset tracked and committed")


@cocotb.test(**WATCHDOG)
async def test_reset_stale_results(dut):
    """Results of orders from before a gate reset are dropped or matched to new records as specified."""
    env = directed_env(dut, 23, beats=(60, 60))
    env.pause_after_reset = False
    env.strategy.script = [dict(at=2, session=1, decisions=[(0, "commit")]),
                           dict(at=12, session=1, decisions=[(0, "commit")]),
                           dict(at=30, session=2, decisions=[(0, "commit")])]
    env.reset_gate(25, 3)
    await env.start()
    await env.run_until_quiet(limit=400)

    line, staged, after = env.engine.orders
    assert after.handshake == line.end + 1, f"first order after the reset in cycle {after.handshake}"
    drains = event_cycles(env, "m_decision_abort")
    assert drains == list(range(28, after.handshake)), f"drain aborts in cycles {drains}"
    assert env.engine.dropped == len(drains), "the engine took a drain abort with no open order"

    # The line order's result finds no record, the staged one's takes the new order's record
    assert event_cycles(env, "event_result_drop") == [line.end + 2, after.end + 2], (
        f"result drops in cycles {event_cycles(env, 'event_result_drop')}")
    assert event_cycles(env, "event_mismatch") == [staged.end + 2], (
        f"mismatches in cycles {event_cycles(env, 'event_mismatch')}")
    assert tracked(env)[-1].forwarded == ("commit", after.handshake + 9)
    dut._log.info("%d drain aborts, stale results dropped and one matched with the wrong session", len(drains))

    # A stale abort result meets a new order that is still undecided, and the order keeps its record
    base = env.cycle
    mismatches = len(event_cycles(env, "event_mismatch"))
    env.strategy.script = [dict(at=base + 2, session=3, decisions=[(0, "commit")]),
                           dict(at=base + 12, session=3, decisions=[(0, "commit")]),
                           dict(at=base + 30, session=3, decisions=[(80, "commit")])]
    env.engine.force.add(len(env.engine.orders) + 1)
    env.reset_gate(base + 25, 3)
    await env.run_until_quiet(limit=400)
    line, staged, after = env.engine.orders[-3:]
    assert staged.final != COMMITTED and staged.issued
    assert after.handshake < staged.end + 2 < after.decision[1], "new order decided before the stale result"
    assert event_cycles(env, "event_mismatch")[mismatches:] == [staged.end + 2], (
        f"mismatches in cycles {event_cycles(env, 'event_mismatch')[mismatches:]}")
    assert event_cycles(env, "event_result_drop")[-2:] == [line.end + 2, staged.end + 2], (
        f"result drops in cycles {event_cycles(env, 'event_result_drop')[-2:]}")
    assert tracked(env)[-1].forwarded == ("commit", after.handshake + 81)
    assert tracked(env)[-1].result == (after.end + 2, after.final), f"own result {tracked(env)[-1].result}"
    dut._log.info("stale abort result dropped at an undecided order, which later took its own result")

    # A stale commit result meets a new order that was aborted
    base = env.cycle
    env.strategy.script = [dict(at=base + 2, session=0, decisions=[(0, "commit")]),
                           dict(at=base + 12, session=0, decisions=[(0, "commit")]),
                           dict(at=base + 30, session=0, decisions=[(0, "abort")])]
    env.reset_gate(base + 25, 3)
    await env.run_until_quiet(limit=400)
    line, staged, after = env.engine.orders[-3:]
    assert staged.final == COMMITTED and after.decision == ("abort", after.handshake + 4)
    assert event_cycles(env, "event_mismatch")[-1] == staged.end + 2
    dut._log.info("stale commit result matched to an aborted order")


@cocotb.test(**WATCHDOG)
async def test_stale_result_undecided(dut):
    """A stale COMMITTED result in the first cycles of a new order is dropped while that order is undecided."""
    env = directed_env(dut, 24)
    env.pause_after_reset = False

    # Cycle of the new order that sees the stale result, and the new order's own decision
    cases = [(k, "commit") for k in range(2, 10)] + [(3, "disabled"), (4, "disabled"), (5, "disabled")]
    await env.start()
    for k, kind in cases:
        base = env.cycle
        beats = 12 + k
        env.engine.beats = (beats, beats)
        env.strategy.script = [dict(at=base + 2, session=1, decisions=[(0, "commit")]),
                               dict(at=base + 18, session=2, decisions=[(0, "commit")])]
        env.check.script = [{}, {}]
        env.config.windows = []
        env.reset_gate(base + 14, 3)

        # Before SETTLED the effective enable is low, so the trigger-time check fails as well
        if kind == "disabled":
            env.check.script[1] = dict(early_fail=True, early_code=DISABLED)
            env.config.add(base + 14, base + 30, enabled=0)
        drops = len(event_cycles(env, "event_result_drop"))
        mismatches = len(event_cycles(env, "event_mismatch"))
        await env.run_until_quiet(limit=400)

        old, new = env.engine.orders[-2:]
        stale = old.end + 2
        assert old.final == COMMITTED and new.handshake == base + 18 and stale == new.handshake + k, (
            f"stale result in cycle {stale - new.handshake} of the new order")
        order = tracked(env)[-1]
        assert order.start == new.handshake
        got_drops = event_cycles(env, "event_result_drop")[drops:]
        got_mismatches = event_cycles(env, "event_mismatch")[mismatches:]

        # The new order gets its own decision, and its own result unless it was decided before the stale one
        if kind == "disabled":
            assert order.forwarded == ("abort", new.handshake + 4) and order.code == DISABLED, (
                f"cycle {k}: new order took {order.forwarded} with verdict {order.code}")
        else:
            assert order.forwarded == ("commit", new.handshake + 9), f"cycle {k}: new order took {order.forwarded}"
        assert new.decisions == 1, f"cycle {k}: the engine took {new.decisions} decisions"
        undecided = 3 <= k and order.forwarded[1] >= stale
        if undecided or k < 3:
            assert order.result == (new.end + 2, new.final), f"cycle {k}: own result {order.result}"
            assert got_drops == [stale], f"cycle {k}: result drops in cycles {got_drops}"
            assert got_mismatches == ([stale] if undecided else []), (
                f"cycle {k}: mismatches in cycles {got_mismatches}")
        else:
            assert order.result == (stale, COMMITTED), f"cycle {k}: record took {order.result}"
            assert got_drops == [new.end + 2] and got_mismatches == [stale], (
                f"cycle {k}: result drops in cycles {got_drops}, mismatches in {got_mismatches}")
        dut._log.info("stale COMMITTED result in cycle %d of an order that takes a %s: %s", k,
                      "commit" if kind == "commit" else "DISABLED abort",
                      "dropped as undecided" if undecided else "dropped with no accepted record" if k < 3
                      else "matched to the decided record")


@cocotb.test(**WATCHDOG)
async def test_kill_stops_held_commit(dut):
    """A disable or a kill turns a held commit into an abort in the next cycle, from cycle 4."""
    env = directed_env(dut, 25)
    code = QUANTITY
    cases = [
        dict(name="global kill while held", decisions=[(0, "commit")], stop=(6, 7, "kill"),
             expect=("abort", 7, DISABLED)),
        dict(name="disable while held", decisions=[(0, "commit")], stop=(5, 30, "disable"),
             expect=("abort", 6, DISABLED)),
        dict(name="session kill while held", decisions=[(0, "commit")], stop=(7, 30, "session"),
             expect=("abort", 8, SESSION_KILLED)),
        dict(name="session and global kill", decisions=[(0, "commit")], stop=(7, 30, "session kill"),
             expect=("abort", 8, DISABLED)),
        dict(name="session kill and disable", decisions=[(0, "commit")], stop=(7, 30, "session disable"),
             expect=("abort", 8, DISABLED)),
        dict(name="kill from cycle 1", decisions=[(0, "commit")], stop=(1, 12, "kill"),
             expect=("abort", 4, DISABLED)),
        dict(name="session kill in cycle 3 only", decisions=[(0, "commit")], stop=(3, 3, "session"),
             expect=("abort", 4, SESSION_KILLED)),
        dict(name="kill in the commit cycle", decisions=[(6, "commit")], stop=(6, 6, "kill"),
             expect=("abort", 7, DISABLED)),
        dict(name="kill with a failing verdict", decisions=[(0, "commit")], stop=(8, 8, "kill"),
             codes={0: code}, expect=("abort", 9, DISABLED)),
        dict(name="kill of a masked commit", decisions=[(0, "commit")], stop=(9, 9, "kill"), touch=(9,),
             expect=("abort", 10, DISABLED)),
        dict(name="strategy abort while killed", decisions=[(5, "abort")], stop=(3, 12, "kill"),
             expect=("abort", 6, STRATEGY_ABORT)),
        dict(name="trigger-time failure while killed", decisions=[(0, "commit")], stop=(1, 12, "kill"), early=4,
             expect=("abort", 4, 4)),
        dict(name="kill cleared by cycle 3", decisions=[(0, "commit")], stop=(1, 2, "kill"),
             expect=("commit", 9, PASS)),
        dict(name="kill cleared before the commit", decisions=[(7, "commit")], stop=(4, 6, "kill"),
             expect=("commit", 9, PASS)),
        dict(name="disable cleared before a late commit", decisions=[(12, "commit")], stop=(4, 10, "disable"),
             expect=("commit", 13, PASS)),
        dict(name="kill in the forward cycle", decisions=[(0, "commit")], stop=(9, 20, "kill"),
             expect=("commit", 9, PASS)),
        dict(name="kill of every other session", decisions=[(0, "commit")], stop=(1, 30, "others"),
             expect=("commit", 9, PASS)),
    ]
    at = 2
    for index, case in enumerate(cases):
        session = index % env.sessions
        env.strategy.script.append(dict(at=at, session=session, decisions=case["decisions"]))
        env.check.script.append(order_plan(case))
        first, last, kind = case["stop"]
        mask = 1 << session
        if kind == "others":
            mask = ((1 << env.sessions) - 1) ^ mask
        env.config.add(at + first, at + last, enabled=int("disable" not in kind), kill=int("kill" in kind.split()),
                       session_kill=mask if kind.split()[0] in ("session", "others") else 0)
        case["start"] = at
        at += 45
    await env.start()
    await env.run_until_quiet(limit=at + 200)

    orders = tracked(env)
    assert len(orders) == len(cases), f"{len(orders)} orders tracked"
    for order, case, engine_order in zip(orders, cases, env.engine.orders):
        assert order.start == case["start"], f"{case['name']}: handshake in cycle {order.start}"
        kind, cycle, verdict = case["expect"]
        assert order.forwarded == (kind, order.start + cycle), (
            f"{case['name']}: forwarded {order.forwarded[0]} in cycle {order.forwarded[1] - order.start}, "
            f"expected {kind} in cycle {cycle}")
        assert order.code == verdict, f"{case['name']}: verdict {order.code}, expected {verdict}"
        assert engine_order.decision[0] == kind and engine_order.decisions == 1, (
            f"{case['name']}: the engine took {engine_order.decisions} decisions, {engine_order.decision}")
        dut._log.info("%s: %s in cycle %d, verdict %d", case["name"], kind, cycle, verdict)
    stops = sum(case["expect"][2] in (DISABLED, SESSION_KILLED) and "failure" not in case["name"] for case in cases)
    assert env.model.stops == stops, f"{env.model.stops} commits stopped, expected {stops}"
    assert env.check_decided() == len(orders)


@cocotb.test(**WATCHDOG)
async def test_no_second_forward(dut):
    """Nothing is forwarded in the cycle after a forward, which is the earliest handshake of the next order."""
    env = directed_env(dut, 26)
    code = PRICE
    cases = [
        dict(name="commit with passing verdicts after it", decisions=[(0, "commit")], forward=("commit", 9)),
        dict(name="commit with a kill in its cycle", decisions=[(0, "commit")], stop=(9, 12),
             forward=("commit", 9)),
        dict(name="trigger-time failure with a held commit and a kill", decisions=[(0, "commit")], early=3,
             stop=(3, 6), forward=("abort", 4)),
        dict(name="strategy abort", decisions=[(0, "abort")], forward=("abort", 4)),
        dict(name="kill abort with the kill held", decisions=[(0, "commit")], stop=(6, 9), forward=("abort", 7)),
        dict(name="failing verdict", decisions=[(0, "commit")], codes={0: code}, forward=("abort", 9)),
        dict(name="commit after a masked one", decisions=[(0, "commit")], touch=(9,), forward=("commit", 17)),
    ]

    # Present the next trigger from cycle 1, so it meets the engine's ready in its first cycle
    at = 2
    for case in cases:
        env.strategy.script.append(dict(at=at, decisions=case["decisions"]))
        env.check.script.append(order_plan(case))
        env.strategy.script.append(dict(at=at + 1, decisions=[(0, "abort")]))
        env.check.script.append({})
        if "stop" in case:
            first, last = case["stop"]
            env.config.add(at + first, at + last, kill=1)
        case["start"] = at
        at += 60
    await env.start()
    await env.run_until_quiet(limit=at + 200)

    orders = tracked(env)
    assert len(orders) == 2 * len(cases), f"{len(orders)} orders tracked"
    forwards = set(event_cycles(env, "m_decision_commit")) | set(event_cycles(env, "m_decision_abort"))
    for index, case in enumerate(cases):
        first, second = orders[2 * index:2 * index + 2]
        kind, cycle = case["forward"]
        assert first.start == case["start"] and first.forwarded == (kind, first.start + cycle), (
            f"{case['name']}: forwarded {first.forwarded}")
        assert second.start == first.start + cycle + 1, (
            f"{case['name']}: next handshake in cycle {second.start - first.start}")
        assert second.start not in forwards, f"{case['name']}: decision forwarded in the next handshake cycle"
        assert second.forwarded == ("abort", second.start + 4), f"{case['name']}: next order took {second.forwarded}"
        dut._log.info("%s: %s in cycle %d, next handshake in cycle %d with nothing forwarded", case["name"], kind,
                      cycle, cycle + 1)
    assert env.check_decided() == len(orders)


@cocotb.test(**WATCHDOG)
async def test_three_records_line_rate(dut):
    """Back-to-back 30-beat orders committed in cycle 0 keep three records and a full line."""
    env = directed_env(dut, 15, beats=(30, 30))
    count = 40
    env.strategy.script = [dict(at=0, decisions=[(0, "commit")]) for _ in range(count)]
    await env.start()
    await env.run_until_quiet(limit=3000)

    orders = env.engine.orders
    assert len(orders) == count and all(order.final == COMMITTED for order in orders)
    gaps = [b.first - a.end - 1 for a, b in zip(orders, orders[1:])]
    assert not any(gaps), f"idle line cycles between orders: {gaps}"
    assert env.model.max_records == 3, f"{env.model.max_records} records at most"
    assert env.counts["commits"] == count and env.counts["undos"] == 0
    assert env.counts["true_matches"] == count
    assert env.check_decided() == count
    dut._log.info("%d orders on a full line with three records, %s", count, env.summary())


@cocotb.test(**WATCHDOG)
async def test_four_records(dut):
    """Refusals and results held in the engine's queue reach the four-record bound."""
    env = Env(dut, 16)
    env.engine = Engine(random.Random(17), refuse=0.5, beats=(14, 30), stall=0.6)
    env.strategy = Strategy(random.Random(18), env.sessions, env.templates, rate=1.0, commit_at=(0, 2),
                            late=0, extra=0, stray=0)
    env.check = CheckStandIn(random.Random(19), env.instruments, early_fail=0.05, touch=0, mask=0,
                             verdict_drop=0)
    await env.start()
    await env.run(4000)
    assert env.model.max_records == 4, f"{env.model.max_records} records at most"
    assert env.counts["mismatches"] == 0 and env.counts["result_drops"] == 0
    env.check_decided()
    dut._log.info("%s", env.summary())


@cocotb.test(**WATCHDOG)
async def test_record_reuse(dut):
    """A handshake that finds four records takes the one freed by a result in the same cycle."""
    env = directed_env(dut, 22, beats=(30, 30))
    env.strategy.script = [dict(at=2, decisions=[(0, "commit")]), dict(at=12, decisions=[(0, "commit")]),
                           dict(at=35, decisions=[(0, "commit")]), dict(at=38, decisions=[(1, "abort")]),
                           dict(at=41, decisions=[(0, "commit")])]
    env.engine.plan.update({2: True, 3: True})

    # Hold the first order's result past the engine bound, into the fifth handshake
    env.engine.hold[0] = 41
    await env.start()
    await env.run_until_quiet(limit=400)
    handshakes = [order.handshake for order in env.engine.orders]
    assert handshakes == [2, 12, 35, 38, 41], f"handshakes in cycles {handshakes}"
    assert env.model.max_records == 4 and env.model.reuses == 1, (
        f"{env.model.max_records} records at most, {env.model.reuses} reused")
    assert env.counts["true_matches"] == 5 and env.counts["mismatches"] == 0
    assert env.check_decided() == 5
    dut._log.info("four records, the first result freed one for the handshake of cycle 41")


@cocotb.test(**WATCHDOG)
async def test_engine_reset(dut):
    """Engine resets in mid-traffic drop the records and the open order and keep the gate running."""
    env = Env(dut, 20)
    env.engine = Engine(random.Random(21), refuse=0.2, beats=(14, 40), stall=0.3, forced=0.1)
    await env.start()
    lengths = {300: 1, 1100: 2, 1500: 4, 2300: 3}
    for at, length in lengths.items():
        env.reset_engine(at, length)
    await env.run(3000)
    await env.run_until_quiet()
    resets = event_cycles(env, "event_engine_reset")
    expected = [at + k for at, length in lengths.items() for k in range(length)]
    assert resets == expected, f"engine reset events in {resets}, expected {expected}"
    assert env.counts["engine_resets"] == 4
    assert env.counts["mismatches"] == 0 and env.counts["result_drops"] == 0
    assert env.counts["commits"] > 50
    env.check_decided()
    dut._log.info("%s", env.summary())


async def random_run(dut, seed, cycles, gate_resets, engine_resets, dense=False):
    env = Env(dut, seed)
    if dense:
        env.engine = Engine(random.Random(seed + 1), refuse=0.35, beats=(14, 20), stall=0.5, forced=0.1,
                            noise=0.01)
        env.strategy = Strategy(random.Random(seed + 2), env.sessions, env.templates, rate=1.0, commit_at=(0, 3),
                                late=0.02)
        env.check = CheckStandIn(random.Random(seed + 3), env.instruments, touch=0.1, mask=0.5, verdict_drop=0.2)
    else:
        env.engine = Engine(random.Random(seed + 1), refuse=0.2, beats=(14, 60), stall=0.3, forced=0.1,
                            noise=0.01)
    env.config = Config(random.Random(seed + 4), env.sessions, stop=0.004)
    await env.start()
    rng = random.Random(seed + 5)
    for _ in range(gate_resets):
        env.reset_gate(rng.randrange(200, cycles - 400), rng.randint(1, 4))
    for _ in range(engine_resets):
        env.reset_engine(rng.randrange(200, cycles - 400), rng.randint(1, 4))
    await env.run(cycles)
    await env.run_until_quiet()
    counts = env.counts
    assert counts["commits"] > cycles // 80 and counts["aborts"] > cycles // 400, env.summary()
    assert counts["undos"] > 0 and counts["masked"] > 0 and counts["refusals"] > 0, env.summary()
    assert counts["true_matches"] > cycles // 100, env.summary()
    assert env.model.stops > 0, env.summary()
    checked = env.check_decided()
    dut._log.info("seed %d: %s, %d orders checked against the engine", seed, env.summary(), checked)
    return env


@cocotb.test(**WATCHDOG)
async def test_random_1(dut):
    """Random traffic with gate and engine resets in mid-traffic."""
    await random_run(dut, 101, 12000, gate_resets=3, engine_resets=3)


@cocotb.test(**WATCHDOG)
async def test_random_2(dut):
    """Random traffic with frequent gate resets."""
    env = await random_run(dut, 202, 12000, gate_resets=8, engine_resets=2)
    assert env.counts["drain_aborts"] > 0, env.summary()


@cocotb.test(**WATCHDOG)
async def test_random_3(dut):
    """Short frames back to back with many refusals, held results and touching fields."""
    env = await random_run(dut, 303, 12000, gate_resets=3, engine_resets=3, dense=True)
    assert env.model.max_records == 4, env.summary()


def run_build(build, parameters):
    from sim import DV, RTL, run

    sources = [RTL / "coa_risk_track.v", RTL / "coa_risk_track_records.v",
               DV / "checkers" / "coa_risk_track_checker.sv"]
    run("coa_risk_track", sources, "test_risk_track", f"risk_track/{build}", parameters=parameters,
        test_dir=HERE, extra_env={"PYTHONPATH": os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])})


@pytest.mark.parametrize("build", ["large", "small"])
def test_risk_track_runner(build):
    sys.path.insert(0, str(HERE.parents[1]))
    from sim import LARGE, SMALL
    widths = LARGE if build == "large" else SMALL
    parameters = {"SESSION_WIDTH": widths["SESSION_WIDTH"], "TEMPLATE_WIDTH": widths["TEMPLATE_WIDTH"],
                  "INSTRUMENT_WIDTH": 8 if build == "large" else 4}
    run_build(build, parameters)
