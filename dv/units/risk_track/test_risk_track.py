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

from track_env import CheckStandIn, Engine, Env, Strategy  # noqa: E402
from track_model import COMMITTED, DISABLED, PASS, STRATEGY_ABORT  # noqa: E402

QUANTITY = 7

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
             expect=("abort", 4, 5), drops=(7,)),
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
             drops=(8,)),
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
                    drops=(4,))]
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
    stray = env.cycle - 8 + 3 + 1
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
    assert event_cycles(env, "event_result_drop") == [line.end + 3, after.end + 3], (
        f"result drops in cycles {event_cycles(env, 'event_result_drop')}")
    assert event_cycles(env, "event_mismatch") == [staged.end + 3], (
        f"mismatches in cycles {event_cycles(env, 'event_mismatch')}")
    assert tracked(env)[-1].forwarded == ("commit", after.handshake + 9)
    dut._log.info("%d drain aborts, stale results dropped and one matched with the wrong session", len(drains))

    # A stale abort result meets a new order that is still undecided
    base = env.cycle
    env.strategy.script = [dict(at=base + 2, session=3, decisions=[(0, "commit")]),
                           dict(at=base + 12, session=3, decisions=[(0, "commit")]),
                           dict(at=base + 30, session=3, decisions=[(80, "commit")])]
    env.engine.force.add(len(env.engine.orders) + 1)
    env.reset_gate(base + 25, 3)
    await env.run_until_quiet(limit=400)
    line, staged, after = env.engine.orders[-3:]
    assert staged.final != COMMITTED and staged.issued
    assert after.handshake < staged.end + 2 < after.decision[1], "new order decided before the stale result"
    assert event_cycles(env, "event_mismatch")[-1] == staged.end + 3
    assert event_cycles(env, "event_result_drop")[-2:] == [line.end + 3, after.end + 3]
    assert tracked(env)[-1].forwarded == ("commit", after.handshake + 81)
    dut._log.info("stale abort result matched to an undecided order")

    # A stale commit result meets a new order that was aborted
    base = env.cycle
    env.strategy.script = [dict(at=base + 2, session=0, decisions=[(0, "commit")]),
                           dict(at=base + 12, session=0, decisions=[(0, "commit")]),
                           dict(at=base + 30, session=0, decisions=[(0, "abort")])]
    env.reset_gate(base + 25, 3)
    await env.run_until_quiet(limit=400)
    line, staged, after = env.engine.orders[-3:]
    assert staged.final == COMMITTED and after.decision == ("abort", after.handshake + 4)
    assert event_cycles(env, "event_mismatch")[-1] == staged.end + 3
    dut._log.info("stale commit result matched to an aborted order")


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
    expected = [at + k + 1 for at, length in lengths.items() for k in range(length)]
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
