# Risk gate tests

import logging
import os
import random
import sys
import time
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent))

import cocotb  # noqa: E402

import model as m  # noqa: E402
from engine_model import EngineOptions  # noqa: E402
from env import Config, GateEnv, random_config, random_limits  # noqa: E402
from strategy_model import OrderPlan, StrategyOptions, encode  # noqa: E402

# Watchdog of every test, in simulated time
WATCHDOG = {"timeout_time": 2_000_000, "timeout_unit": "ns"}

# Directed tables: sessions, instruments and templates
S0 = 1
I0 = 2
T_CONSTANT = 0
T_LATE = 1
T_MIXED = 2
T_BLOCKED = 3
T_NONE = 4
PRICE_OFFSET = 70
QUANTITY_OFFSET = 78


def build_of(dut):
    return m.BUILDS[os.environ.get("COA_RISK_BUILD", "large")]


def directed_config(build):
    """Known tables: one session with ample credit, a second with little, two instruments."""
    config = Config(build)
    s1 = build.sessions - 1
    i1 = build.instruments - 1
    config.instruments[I0] = {"enable": True, "max_quantity": 1000, "price_low": 100, "price_high": 200,
                              "max_notional": 150_000, "buy_limit": 5000, "sell_limit": 7000}
    config.instruments[i1] = {"enable": False, "max_quantity": 1000, "price_low": 100, "price_high": 200,
                              "max_notional": 150_000, "buy_limit": 5000, "sell_limit": 5000}
    for session, credit in ((S0, 10 ** 9), (s1, 1000)):
        config.sessions[session] = {"credit": credit, "rate": 4096, "burst": 4}
        base = {"side": 0, "price_offset": PRICE_OFFSET, "quantity_offset": QUANTITY_OFFSET, "instrument": I0}
        config.descriptors[(session, T_CONSTANT)] = dict(base, big_endian=False, price_constant=True,
                                                         quantity_constant=True, price_word=150, quantity_word=10)
        config.descriptors[(session, T_LATE)] = dict(base, big_endian=True, price_constant=False,
                                                     quantity_constant=False, price_word=0, quantity_word=0)
        config.descriptors[(session, T_MIXED)] = dict(base, side=1, big_endian=False, price_constant=False,
                                                      quantity_constant=True, price_word=0, quantity_word=20)
        config.descriptors[(session, T_BLOCKED)] = dict(base, instrument=i1, big_endian=False, price_constant=True,
                                                        quantity_constant=True, price_word=150, quantity_word=10)
    config.active_sessions = [S0, s1]
    return config


def calm_engine(**changes):
    """An engine with no refusal, forced abort, stall or backpressure unless asked."""
    values = dict(refuse=0.0, forced=0.0, beats=(30, 30), mac_ready=1.0, ready_low=0.0, result_stall=0.0)
    values.update(changes)
    return EngineOptions(**values)


def scripted():
    return StrategyOptions(mode="scripted", stray=0.0, gap=(0, 0))


async def directed_env(dut, seed, engine=None, strategy=None, tick_increment=64, settle_time=64):
    build = build_of(dut)
    env = GateEnv(dut, build, seed, directed_config(build), engine or calm_engine(), strategy or scripted())
    logging.getLogger("cocotb.coa_risk_gate.s_axil").setLevel(logging.WARNING)
    await env.start()
    await env.setup(settle_time=settle_time, tick_modulus=20625 // 8, tick_increment=tick_increment)
    if tick_increment:
        await env.until(lambda: env.model.token_values[S0] == 4 * 256, 20000, "full bucket")
    env.bench.hold_triggers = False
    return env


def plan(env, session, template, fields=None, decision=(0, "commit"), extra=None):
    """An order whose fields carry values, encoded in the byte order of the descriptor."""
    desc = env.config.descriptors.get((session, template))
    encoded = {}
    for cycle, (offset, value) in (fields or {}).items():
        encoded[cycle] = (offset, encode(desc, value) if desc else value)
    return OrderPlan(session=session, template=template, fields=encoded, decision=decision, extra=extra or [])


def model_order(env, order_plan):
    for order in reversed(env.model.orders):
        if order.n0 == order_plan.n0:
            return order
    raise AssertionError(f"no tracked order with its trigger in cycle {order_plan.n0}")


async def run_order(env, order_plan, engine_plan=None, at=None, after=12):
    """Trigger one scripted order and wait for its decision, verdict and final result."""
    if engine_plan is not None:
        env.engine.plan_next(**engine_plan)
    env.strategy.script(order_plan, at)
    await env.until(lambda: order_plan.n0 is not None and env.model.cycle > order_plan.n0, 5000,
                    "trigger handshake")
    order = model_order(env, order_plan)
    await env.until(lambda: order.forwarded is not None or order.refused or not order.open, 2000, "decision")
    await env.until(lambda: not order.has_record, 2000, "final result")
    await env.cycles(after)
    return order


def describe(order):
    return (f"order {order.number}: trigger in cycle {order.n0}, {order.forwarded or 'nothing'} forwarded "
            f"in order cycle {None if order.forward_cycle is None else order.forward_cycle - order.n0}, verdict "
            f"{m.VERDICT_NAMES[order.verdict_code] if order.verdict_code is not None else 'none'}")


async def read_counters(env):
    """Read every counter; the monitor checks each value against the model."""
    values = {}
    for address, name in sorted(m.COUNTER_ADDRESSES.items()):
        values[name] = await env.read(address)
    return values


# Random traffic

async def host_activity(env, rng, stop):
    """Random register traffic: reads, limit and descriptor writes, kills, adjustments and clears."""
    config, build = env.config, env.build
    sessions = config.active_sessions
    instruments = sorted(config.instruments)
    counts = {}
    while not stop():
        pick = rng.random()
        if pick < 0.25:
            address = rng.choice(list(m.COUNTER_ADDRESSES) + [m.STATUS, m.EVENTS, m.CONTROL])
            await env.read(address)
            kind = "read register"
        elif pick < 0.4:
            instrument = rng.choice(instruments)
            side = rng.randint(0, 1)
            await env.read64(m.EXPOSURE_BASE + 0x10 * instrument + 8 * side)
            session = rng.choice(sessions)
            await env.read64(m.SESSION_BASE + 0x20 * session + m.SESSION_USED_LO)
            await env.read(m.SESSION_BASE + 0x20 * session + m.SESSION_TOKENS)
            kind = "read store"
        elif pick < 0.5:
            # Take back part of the exposure so that position and credit checks keep passing now and then
            if rng.random() < 0.5:
                instrument = rng.choice(instruments)
                target = 2 * instrument + rng.randint(0, 1)
                current = env.model.exposure_values[target]
            else:
                target = 1 << 31 | rng.choice(sessions)
                current = env.model.used_values[target & 0x1FF]
            delta = rng.choice([-current, -(current // 2), rng.randint(-1000, 1000), rng.getrandbits(20)])
            await env.write(m.ADJUST_TARGET, target)
            await env.write(m.ADJUST_DELTA_LO, delta & m.MASK32)
            await env.write(m.ADJUST_DELTA_HI, (delta >> 32) & m.MASK32)
            await env.write(m.ADJUST_COMMAND, 1)
            kind = "adjustment"
        elif pick < 0.6:
            instrument = rng.choice(instruments)
            limits = dict(config.instruments[instrument])
            limits.update({key: value for key, value in random_limits(rng).items() if rng.random() < 0.4})
            config.instruments[instrument] = limits
            await env.write_all(config.instrument_writes(instrument))
            kind = "limits"
        elif pick < 0.65:
            key = rng.choice(sorted(config.descriptors))
            desc = config.descriptors[key]
            desc["price_constant"] = rng.random() < 0.25
            desc["big_endian"] = rng.random() < 0.5
            desc["valid"] = rng.random() < 0.9
            await env.write_all(config.descriptor_writes(*key))
            kind = "descriptor"
        elif pick < 0.7:
            kill = 1 << rng.choice(sessions)
            for value in (kill, 0):
                await env.write(m.SESSION_KILL_LO, value & m.MASK32)
                await env.write(m.SESSION_KILL_HI, value >> 32)
                await env.cycles(rng.randint(10, 300))
            kind = "session kill"
        elif pick < 0.74:
            await env.write(m.CONTROL, rng.choice([3, 0]))
            await env.cycles(rng.randint(10, 150))
            await env.write(m.CONTROL, 1)
            kind = "control"
        elif pick < 0.8:
            await env.write(m.EVENTS, rng.getrandbits(5))
            await env.write(m.IRQ_ENABLE, rng.getrandbits(5))
            kind = "events"
        elif pick < 0.82:
            # Clear the counters with no order in flight, because a count in the cycles around a clear
            # may land on either side of it
            env.bench.hold_triggers = True
            env.strategy.paused = True
            await env.until(lambda: env.model.quiet() and env.engine.idle(), 5000, "quiet gate")
            await env.cycles(4)
            await env.write(m.COUNTER_CLEAR, 1)
            await env.cycles(4)
            env.bench.hold_triggers = False
            env.strategy.paused = False
            kind = "counter clear"
        else:
            await env.cycles(rng.randint(5, 60))
            kind = "idle"
        counts[kind] = counts.get(kind, 0) + 1
    return counts


async def random_run(dut, seed, cycles, strategy=None, engine=None, config_seed=None):
    build = build_of(dut)
    rng = random.Random(seed)
    config = random_config(random.Random(config_seed or seed + 1), build)
    env = GateEnv(dut, build, seed, config, engine, strategy)
    logging.getLogger("cocotb.coa_risk_gate.s_axil").setLevel(logging.WARNING)
    await env.start()
    await env.setup()
    await env.write(m.IRQ_ENABLE, 0x1F)
    env.bench.hold_triggers = False
    end = env.cycle + cycles
    host = cocotb.start_soon(host_activity(env, rng, lambda: env.cycle >= end))
    while env.cycle < end:
        await env.cycles(1000)
        dut._log.info(env.summary())
    counts = await host
    await read_counters(env)
    dut._log.info("host: %s", ", ".join(f"{k} {v}" for k, v in sorted(counts.items())))
    return env


@cocotb.test(**WATCHDOG)
async def random_traffic(dut):
    """Random limits, fields, rewrites, decisions, refusals, forced aborts and host traffic."""
    env = await random_run(dut, 101, 16000)
    counts = env.bench.counts
    assert counts["commits"] > 50 and counts["aborts"] > 50, env.summary()
    failing = sum(1 for code in range(1, 12) if counts["verdicts"][code])
    assert failing >= 7, f"only {failing} failing verdict codes reached: {env.summary()}"
    assert env.engine.stats["delayed_refusals"] > 0 or env.engine.stats["refused"] < 10
    dut._log.info("random traffic: %s; engine %s", env.summary(), env.engine.stats)


@cocotb.test(**WATCHDOG)
async def random_traffic_busy_line(dut):
    """Random traffic with heavy MAC backpressure, short frames and many refusals."""
    engine = EngineOptions(refuse=0.25, forced=0.1, beats=(14, 20), mac_ready=0.5, ready_low=0.05,
                           result_stall=0.3)
    strategy = StrategyOptions(gap=(0, 3), late_decision=0.2, touching_field=0.15, stray=0.01)
    env = await random_run(dut, 202, 12000, strategy=strategy, engine=engine)
    assert env.engine.stats["undecided"] > 0 and env.engine.stats["refused"] > 0, env.engine.stats
    dut._log.info("busy line: %s; engine %s", env.summary(), env.engine.stats)


# Directed orders

@cocotb.test(**WATCHDOG)
async def every_verdict_code(dut):
    """Reach every verdict code with one directed order each and read the verdict counters."""
    env = await directed_env(dut, 3)
    build = env.build
    s1, i1 = build.sessions - 1, build.instruments - 1
    seen = {}

    async def order(code, order_plan, **kwargs):
        done = await run_order(env, order_plan, **kwargs)
        seen[code] = done.verdict_code
        dut._log.info("%s: %s", m.VERDICT_NAMES[code], describe(done))

    await order(m.PASS, plan(env, S0, T_CONSTANT))
    await order(m.STRATEGY_ABORT, plan(env, S0, T_CONSTANT, decision=(5, "abort")))
    await order(m.NO_DESCRIPTOR, plan(env, S0, T_NONE))
    await order(m.INSTRUMENT_BLOCKED, plan(env, S0, T_BLOCKED))
    await order(m.FIELD, plan(env, S0, T_LATE, {0: (PRICE_OFFSET, 150)}))
    await order(m.QUANTITY, plan(env, S0, T_LATE, {0: (PRICE_OFFSET, 150), 1: (QUANTITY_OFFSET, 1001)}))
    await order(m.PRICE, plan(env, S0, T_LATE, {0: (PRICE_OFFSET, 99), 1: (QUANTITY_OFFSET, 10)}))
    await order(m.NOTIONAL, plan(env, S0, T_LATE, {0: (PRICE_OFFSET, 200), 1: (QUANTITY_OFFSET, 1000)}))
    await order(m.CREDIT, plan(env, s1, T_LATE, {0: (PRICE_OFFSET, 100), 1: (QUANTITY_OFFSET, 11)}))

    # Position: a buy of 10 over an exposure of 4995 exceeds the limit of 5000
    await env.write(m.ADJUST_TARGET, 2 * I0)
    await env.write(m.ADJUST_DELTA_LO, 4995 - env.model.exposure_values[2 * I0])
    await env.write(m.ADJUST_DELTA_HI, 0)
    await env.write(m.ADJUST_COMMAND, 1)
    await order(m.POSITION, plan(env, S0, T_CONSTANT))

    await env.write(m.SESSION_KILL_LO, 1 << S0)
    await order(m.SESSION_KILLED, plan(env, S0, T_CONSTANT))
    await env.write(m.SESSION_KILL_LO, 0)
    await env.write(m.CONTROL, 3)
    await order(m.DISABLED, plan(env, S0, T_CONSTANT))
    await env.write(m.CONTROL, 1)

    # Rate: stop the refill and spend the bucket of four tokens
    await env.write(m.TICK_INCREMENT, 0)
    await env.cycles(3 * build.sessions)
    await env.write(m.ADJUST_TARGET, 2 * I0)
    await env.write(m.ADJUST_DELTA_LO, -4995 & m.MASK32)
    await env.write(m.ADJUST_DELTA_HI, m.MASK32)
    await env.write(m.ADJUST_COMMAND, 1)
    for _ in range(5):
        await order(m.RATE, plan(env, S0, T_CONSTANT))
    for code in range(13):
        assert seen.get(code) == code, f"{m.VERDICT_NAMES[code]} not reached: {seen}"
    counts = await read_counters(env)
    dut._log.info("verdict counters: %s", [counts["verdict%d" % k] for k in range(13)])
    assert all(counts["verdict%d" % k] >= 1 for k in range(13))


@cocotb.test(**WATCHDOG)
async def rewrite_while_commit_held(dut):
    """Price rewrites while the commit waits: the commit goes 8 cycles after the last checked field."""
    env = await directed_env(dut, 4)
    for last in (6, 9, 14):
        fields = {0: (PRICE_OFFSET, 300), 1: (QUANTITY_OFFSET, 10), last: (PRICE_OFFSET, 150)}
        order = await run_order(env, plan(env, S0, T_LATE, fields, decision=(0, "commit")))
        dut._log.info("rewrite in cycle %d: %s", last, describe(order))
        if last < 7:
            assert order.forwarded == "commit" and order.forward_cycle - order.n0 == last + 8, describe(order)
        else:
            assert order.forwarded == "abort" and order.verdict_code == m.PRICE, describe(order)
    order = await run_order(env, plan(env, S0, T_LATE, {0: (PRICE_OFFSET, 300), 1: (QUANTITY_OFFSET, 10),
                                                        12: (PRICE_OFFSET, 150)}, decision=(12, "commit")))
    assert order.forwarded == "commit" and order.forward_cycle - order.n0 == 20, describe(order)


@cocotb.test(**WATCHDOG)
async def masked_commit(dut):
    """A field that touches a checked value in the commit cycle masks the commit on the port."""
    env = await directed_env(dut, 5)
    cases = [
        ("price rewrite", {0: (PRICE_OFFSET, 150), 1: (QUANTITY_OFFSET, 10), 9: (PRICE_OFFSET, 160)}, "commit", 17),
        ("overlapping field", {0: (PRICE_OFFSET, 150), 1: (QUANTITY_OFFSET, 10), 9: (PRICE_OFFSET + 2, 0)},
         "abort", 17),
        ("quantity rewrite", {0: (PRICE_OFFSET, 150), 1: (QUANTITY_OFFSET, 10), 9: (QUANTITY_OFFSET, 2000)},
         "abort", 17),
        ("neighbouring field", {0: (PRICE_OFFSET, 150), 1: (QUANTITY_OFFSET, 10), 9: (QUANTITY_OFFSET + 4, 1)},
         "commit", 9),
    ]
    for name, fields, kind, cycle in cases:
        order = await run_order(env, plan(env, S0, T_LATE, fields))
        dut._log.info("%s in cycle 9: %s", name, describe(order))
        assert order.forwarded == kind and order.forward_cycle - order.n0 == cycle, describe(order)
        assert (order.masked_cycles == [order.n0 + 9]) == (cycle == 17)


@cocotb.test(**WATCHDOG)
async def constant_price_overwrite(dut):
    """A late field over a constant price fails the order with FIELD (review R1)."""
    env = await directed_env(dut, 6)
    for cycle in (0, 3, 7):
        order = await run_order(env, plan(env, S0, T_CONSTANT, {cycle: (PRICE_OFFSET, 5_000_000)}))
        dut._log.info("constant price written in cycle %d: %s", cycle, describe(order))
        assert order.forwarded == "abort" and order.verdict_code == m.FIELD, describe(order)
    order = await run_order(env, plan(env, S0, T_MIXED, {0: (PRICE_OFFSET, 150), 2: (QUANTITY_OFFSET + 1, 7)}))
    assert order.verdict_code == m.FIELD, describe(order)


@cocotb.test(**WATCHDOG)
async def late_field_in_commit_cycle(dut):
    """Commit presented in cycle 9 and the price rewritten in cycle 9 (review R2)."""
    env = await directed_env(dut, 7)
    for value, kind in ((5_000_000, "abort"), (120, "commit")):
        fields = {0: (PRICE_OFFSET, 150), 0 + 1: (QUANTITY_OFFSET, 10), 9: (PRICE_OFFSET, value)}
        order = await run_order(env, plan(env, S0, T_LATE, fields))
        dut._log.info("price %d in cycle 9: %s", value, describe(order))
        assert order.masked_cycles == [order.n0 + 9], describe(order)
        assert order.forwarded == kind and order.forward_cycle - order.n0 == 17, describe(order)


@cocotb.test(**WATCHDOG)
async def refusal_after_next_trigger(dut):
    """A refusal queued behind an older result comes after the next trigger (review R3)."""
    env = await directed_env(dut, 8)
    first = plan(env, S0, T_CONSTANT)
    env.engine.plan_next(beats=20)
    env.strategy.script(first)
    await env.until(lambda: first.n0 is not None, 2000, "first trigger")
    refused = plan(env, S0, T_CONSTANT, decision=(0, "abort"))
    second = plan(env, S0, T_CONSTANT)
    env.engine.plan_next(refused=True, refuse_code=4)
    env.strategy.script(refused, at=first.n0 + 21)
    env.strategy.script(second)
    await env.until(lambda: second.n0 is not None and env.model.cycle > second.n0, 2000, "second trigger")
    assert refused.n0 == first.n0 + 21 and second.n0 == refused.n0 + 3, (first.n0, refused.n0, second.n0)
    await env.cycles(40)
    log = {number: cycle for cycle, number, code in env.engine.log if code == 4}
    order_refused, order_second = model_order(env, refused), model_order(env, second)
    issued = log.get(env.engine.orders[-2].number)
    dut._log.info("refusal issued in cycle %s, %d cycles after its trigger; %s", issued,
                  issued - refused.n0, describe(order_second))
    assert issued == refused.n0 + 4, "refusal not held behind the older result"
    assert order_refused.refused and order_refused.result_code == 4
    assert order_second.forwarded == "commit" and order_second.result_code == m.COMMITTED
    assert not env.model.events[m.EVENT_MISMATCH] and env.model.counter_values["result_drops"] == 0


@cocotb.test(**WATCHDOG)
async def three_orders_awaiting_results(dut):
    """Orders of 30 beats at line rate keep three records in use (review R5)."""
    build = build_of(dut)
    env = GateEnv(dut, build, 9, directed_config(build), calm_engine(beats=(30, 30)),
                  StrategyOptions(mode="line_rate", gap=(0, 0), stray=0.0, invalid_template=0.0))
    logging.getLogger("cocotb.coa_risk_gate.s_axil").setLevel(logging.WARNING)
    await env.start()
    for session in env.config.sessions:
        env.config.sessions[session].update(rate=65535, burst=64)
    env.config.instruments[I0].update(buy_limit=m.MASK32, sell_limit=m.MASK32)
    for key in list(env.config.descriptors):
        if key[1] != T_CONSTANT:
            del env.config.descriptors[key]
    env.config.sessions[build.sessions - 1]["credit"] = (1 << 63) - 1
    await env.setup(tick_modulus=20625 // 8)
    records = []
    env.bench.watchers.append(lambda n, values, dut_out, out: records.append(len(env.model.records)))
    env.bench.hold_triggers = False
    await env.cycles(3000)
    engine = env.engine.stats
    dut._log.info("line rate: %s; most records %d, engine %s", env.summary(), max(records), engine)
    dut._log.info("line rate: %d beats with %d cycles in which an order could have sent a beat and did not",
                  engine["line_beats"], engine["line_gaps"])
    assert max(records) == 3, max(records)
    assert env.bench.counts["commits"] > 80
    assert engine["line_gaps"] == 0, engine


async def full_bucket_above_burst(env):
    """Fill the bucket of S0 to four tokens, stop the refill and lower the burst to three."""
    await env.until(lambda: env.model.token_values[S0] == 4 * 256, 5000, "full bucket")
    await env.write(m.TICK_INCREMENT, 0)
    await env.cycles(2 * env.build.sessions + 4)
    await env.write(m.SESSION_BASE + 0x20 * S0 + m.SESSION_BURST, 3)


@cocotb.test(**WATCHDOG)
async def undo_meets_commit(dut):
    """An undo waiting in the cycle of a commit add is taken after it, which a bucket above its burst shows."""
    env = await directed_env(dut, 10)
    await full_bucket_above_burst(env)

    # Order A commits, is force-aborted in cycle 16 and ends ABORTED in cycle 19; order B, triggered in
    # cycle 10, has its commit forwarded in cycle 19, so its add meets A's undo in cycle 20
    first = plan(env, S0, T_CONSTANT)
    env.engine.plan_next(beats=40, forced_at=16, forced_code=8)
    env.strategy.script(first)
    await env.until(lambda: first.n0 is not None, 2000, "first trigger")
    second = plan(env, S0, T_CONSTANT)
    env.strategy.script(second, at=first.n0 + 10)
    await env.until(lambda: second.n0 is not None, 2000, "second trigger")
    env.bench.hold_triggers = True
    await env.cycles(40)
    a, b = model_order(env, first), model_order(env, second)
    log = [entry for entry in env.model.store_log if entry[0] > first.n0][:3]
    dut._log.info("store updates after cycle %d: %s", first.n0, log)
    assert second.n0 == first.n0 + 10, (first.n0, second.n0)
    assert a.result_code == m.ABORTED and a.result_cycle == b.forward_cycle, (describe(a), describe(b))
    assert [entry[1] for entry in log[1:3]] == ["commit", "undo"] and log[2][0] == log[1][0] + 1, log

    # Four tokens less two takes is two, and the give brings three back to the burst of three; had the
    # undo gone first, its give would have been capped at three and the take left two
    tokens = await env.read(m.SESSION_BASE + 0x20 * S0 + m.SESSION_TOKENS)
    dut._log.info("tokens after the commit add and the undo: %d", tokens)
    assert tokens == 3 * 256, tokens


@cocotb.test(**WATCHDOG)
async def token_given_back_at_burst(dut):
    """An undo gives its token back to a bucket at its burst, which stays at the burst."""
    env = await directed_env(dut, 11)
    await full_bucket_above_burst(env)
    order_plan = plan(env, S0, T_CONSTANT)
    env.engine.plan_next(beats=60, forced_at=30, forced_code=9)
    env.strategy.script(order_plan)
    await env.until(lambda: order_plan.n0 is not None and env.model.cycle > order_plan.n0, 2000, "trigger")
    order = model_order(env, order_plan)
    await env.until(lambda: not order.has_record, 5000, "final result")
    await env.cycles(10)
    gives = [entry for entry in env.model.token_log if entry[1] == S0 and entry[3]]
    tokens = await env.read(m.SESSION_BASE + 0x20 * S0 + m.SESSION_TOKENS)
    dut._log.info("tokens %d after the give in cycle %s: %s", tokens, gives[-1][0] if gives else None,
                  describe(order))
    assert gives and gives[-1][5] == 3 * 256 and tokens == 3 * 256, (gives, tokens)

    # Spend the bucket: three orders pass and the fourth fails RATE
    codes = []
    for _ in range(4):
        done = await run_order(env, plan(env, S0, T_CONSTANT), after=2)
        codes.append(done.verdict_code)
    dut._log.info("verdicts while the bucket empties: %s", [m.VERDICT_NAMES[c] for c in codes])
    assert codes == [m.PASS, m.PASS, m.PASS, m.RATE], codes


@cocotb.test(**WATCHDOG)
async def adjustment_meets_check(dut):
    """Adjustments taken in cycle 3 of an order or earlier are seen by its first verdict, later ones not."""
    env = await directed_env(dut, 12)
    await env.write(m.ADJUST_TARGET, 2 * I0)
    outcomes = {}
    for delay in range(0, 7):
        # Bring the exposure to 4991 so that a buy of 10 fails until the adjustment of -1 lands
        await env.write(m.ADJUST_DELTA_LO, (4991 - env.model.exposure_values[2 * I0]) & m.MASK32)
        await env.write(m.ADJUST_DELTA_HI, 0 if 4991 >= env.model.exposure_values[2 * I0] else m.MASK32)
        await env.write(m.ADJUST_COMMAND, 1)
        await env.write(m.ADJUST_DELTA_LO, m.MASK32)
        await env.write(m.ADJUST_DELTA_HI, m.MASK32)
        order_plan = plan(env, S0, T_CONSTANT)
        env.strategy.script(order_plan)
        await env.until(lambda: order_plan.n0 is not None, 2000, "trigger")
        await env.cycles(delay)
        await env.write(m.ADJUST_COMMAND, 1)
        await env.cycles(20)
        order = model_order(env, order_plan)
        taken = env.model.adjust_taken - order.n0
        outcomes[taken] = order.verdict_code
        dut._log.info("adjustment taken in order cycle %d: %s", taken, describe(order))
        await env.until(lambda: not order.has_record, 2000, "final result")
    assert m.PASS in outcomes.values() and m.POSITION in outcomes.values(), outcomes
    for taken, code in outcomes.items():
        assert (code == m.PASS) == (taken <= 3), outcomes


@cocotb.test(**WATCHDOG)
async def latency_target(dut):
    """Measure the verdict latency after the last checked field and the strategy abort latency."""
    env = await directed_env(dut, 13)
    rng = random.Random(13)
    verdict_latency, abort_latency = [], []
    for _ in range(30):
        field_cycle = rng.randint(2, 20)
        fields = {0: (PRICE_OFFSET, 150), 1: (QUANTITY_OFFSET, 10), field_cycle: (PRICE_OFFSET, rng.randint(100, 200))}
        # Commit with or after the last field, so that the commit waits for its verdict
        decision = (field_cycle + rng.randint(0, 6), "commit")
        order = await run_order(env, plan(env, S0, T_LATE, fields, decision=decision), after=2)
        assert order.forwarded == "commit", describe(order)
        verdict_latency.append((order.forward_cycle - 1 - order.last_touch,
                                (field_cycle, decision[0], order.forward_cycle - order.n0)))
        abort_cycle = rng.randint(0, 25)
        order = await run_order(env, plan(env, S0, T_LATE, fields, decision=(abort_cycle, "abort")), after=2)
        abort_latency.append((abort_cycle, order.forward_cycle - order.n0))
    worst = max(latency for latency, _ in verdict_latency)
    dut._log.info("verdict ready %d to %d cycles after the last checked field (target at most 8)",
                  min(latency for latency, _ in verdict_latency), worst)
    late = [(c, f) for c, f in abort_latency if f != max(c + 1, 4)]
    dut._log.info("strategy aborts forwarded in cycle max(c + 1, 4) in %d of %d orders",
                  len(abort_latency) - len(late), len(abort_latency))
    assert worst <= 8, [entry for entry in verdict_latency if entry[0] > 8]
    assert not late, late


@cocotb.test(**WATCHDOG)
async def four_records(dut):
    """A delayed result, an order on the line, a refused order and a new one keep four records."""
    env = await directed_env(dut, 21)
    records = []
    env.bench.watchers.append(lambda n, values, dut_out, out: records.append(len(env.model.records)))
    first, second = plan(env, S0, T_CONSTANT), plan(env, S0, T_CONSTANT)
    refused, last = plan(env, S0, T_CONSTANT, decision=(0, "abort")), plan(env, S0, T_CONSTANT)
    env.engine.plan_next(beats=30, result_delay=3)
    env.engine.plan_next(beats=30)
    env.engine.plan_next(refused=True, refuse_code=2)
    env.engine.plan_next(beats=30)
    for order_plan in (first, second, refused, last):
        env.strategy.script(order_plan)
    await env.until(lambda: last.n0 is not None, 2000, "fourth trigger")
    await env.cycles(60)
    orders = [model_order(env, p) for p in (first, second, refused, last)]
    dut._log.info("triggers in cycles %s, results %s, most records %d", [p.n0 for p in (first, second, refused, last)],
                  [(o.result_code, o.result_cycle) for o in orders], max(records))
    assert max(records) == 4, max(records)
    assert [o.result_code for o in orders] == [m.COMMITTED, m.COMMITTED, 2, m.COMMITTED]
    assert not env.model.events[m.EVENT_MISMATCH] and env.model.counter_values["result_drops"] == 0


@cocotb.test(**WATCHDOG)
async def table_write_meets_trigger(dut):
    """A trigger in the cycle of a table write handshake reads the old entry; the next order the new one."""
    env = await directed_env(dut, 22)
    desc = m.DESC_BASE + 0x200 * S0 + 0x10 * T_CONSTANT
    instr = m.INSTR_BASE + 0x20 * I0
    credit = m.SESSION_BASE + 0x20 * S0
    control = env.model.desc_words[(S0, T_CONSTANT)][m.DESC_CONTROL]
    cases = [
        ("descriptor cleared", [(desc, control & 0x7FFFFFFF)], m.NO_DESCRIPTOR, [(desc, control)]),
        ("instrument disabled", [(instr + m.INSTR_ENABLE, 0)], m.INSTRUMENT_BLOCKED, [(instr + m.INSTR_ENABLE, 1)]),
        ("maximum quantity lowered", [(instr + m.INSTR_MAX_QUANTITY, 5)], m.QUANTITY,
         [(instr + m.INSTR_MAX_QUANTITY, 1000)]),
        ("buy limit lowered", [(instr + m.INSTR_BUY_LIMIT, 3)], m.POSITION, [(instr + m.INSTR_BUY_LIMIT, 1 << 30)]),
        ("credit lowered", [(credit + m.SESSION_CREDIT_LO, 100), (credit + m.SESSION_CREDIT_HI, 0)], m.CREDIT,
         [(credit + m.SESSION_CREDIT_LO, 10 ** 9 & m.MASK32), (credit + m.SESSION_CREDIT_HI, 10 ** 9 >> 32)]),
    ]
    for name, writes, code, restore in cases:
        await env.write_all(writes[:-1])
        order_plan = plan(env, S0, T_CONSTANT)
        env.strategy.script(order_plan)
        env.bench.trigger_with_table_write = True
        await env.write(*writes[-1])
        await env.until(lambda: order_plan.n0 is not None, 100, "trigger with the write")
        env.bench.trigger_with_table_write = False
        written = env.bench.last_write[0]
        same = await run_order(env, order_plan)
        after = await run_order(env, plan(env, S0, T_CONSTANT))
        dut._log.info("%s in cycle %d: trigger in cycle %d gives %s, the next order %s", name, written, same.n0,
                      m.VERDICT_NAMES[same.verdict_code], m.VERDICT_NAMES[after.verdict_code])
        assert same.n0 == written and same.verdict_code == m.PASS, describe(same)
        assert after.verdict_code == code, describe(after)
        await env.write_all(restore)
        await env.cycles(3 * env.build.sessions)


@cocotb.test(**WATCHDOG)
async def kill_reaches_held_commit(dut):
    """A disable, kill or session kill written while a commit waits turns it into an abort."""
    env = await directed_env(dut, 23)
    fields = {0: (PRICE_OFFSET, 150), 1: (QUANTITY_OFFSET, 10), 5: (PRICE_OFFSET, 151), 8: (PRICE_OFFSET, 152),
              11: (PRICE_OFFSET, 153), 14: (PRICE_OFFSET, 154)}
    for register, value, code in ((m.CONTROL, 3, m.DISABLED), (m.CONTROL, 0, m.DISABLED),
                                  (m.SESSION_KILL_LO, 1 << S0, m.SESSION_KILLED)):
        order_plan = plan(env, S0, T_LATE, fields, decision=(0, "commit"))
        env.strategy.script(order_plan)
        await env.until(lambda: order_plan.n0 is not None, 2000, "trigger")
        await env.cycles(6)
        await env.write(register, value)
        await env.cycles(30)
        order = model_order(env, order_plan)
        dut._log.info("0x%05x = %d in order cycle %d: %s", register, value, env.bench.last_write[0] - order.n0,
                      describe(order))
        assert order.forwarded == "abort" and order.verdict_code == code, describe(order)
        await env.write_all([(m.CONTROL, 1), (m.SESSION_KILL_LO, 0)])
        await env.until(lambda: not order.has_record, 2000, "final result")


# Counters at the cycle of their event

# Each counter with the scenario that gives it exactly one event at a fixed cycle after the scenario
# starts. A late commit is forwarded after the order's frame of 14 beats has ended, so the engine
# answers FORCED_UNDECIDED and then ABORTED, and the store takes the undo.
COUNTER_EVENTS = (
    ("undos", m.UNDOS, "late_commit"),
    ("aborted", m.RESULT_ABORTED, "late_commit"),
    ("forced", m.RESULT_FORCED, "late_commit"),
    ("verdict0", m.VERDICT_COUNT, "late_commit"),
    ("triggers", m.TRIGGERS, "late_commit"),
    ("committed", m.RESULT_COMMITTED, "commit"),
    ("refused", m.RESULT_REFUSED, "refused"),
    ("decision_drops", m.DECISION_DROPS, "late_decision"),
    ("result_drops", m.RESULT_DROPS, "stray_result"),
    ("other", m.RESULT_OTHER, "other_result"),
)

# Read and clear handshakes from one cycle before the event to three after it
EVENT_OFFSETS = (-1, 0, 1, 2, 3)


def start_scenario(env, kind, start):
    """Script one scenario from cycle start; return its order plan, or None for a lone result."""
    if kind in ("stray_result", "other_result"):
        code = m.ABORTED if kind == "stray_result" else 7
        env.at_cycle(start, lambda: env.bench.inject_result(code, S0))
        return None
    if kind == "late_commit":
        env.engine.plan_next(beats=14)
        order_plan = plan(env, S0, T_CONSTANT, decision=(16, "commit"))
    elif kind == "commit":
        env.engine.plan_next(beats=14)
        order_plan = plan(env, S0, T_CONSTANT)
    elif kind == "refused":
        env.engine.plan_next(refused=True, refuse_code=2)
        order_plan = plan(env, S0, T_CONSTANT, decision=(0, "abort"))
    else:
        env.engine.plan_next(beats=14)
        order_plan = plan(env, S0, T_CONSTANT, extra=[(30, "abort")])
    env.strategy.script(order_plan, at=start)
    return order_plan


async def finish_scenario(env, order_plan, start):
    """Wait until the scenario's events are over and the gate is quiet."""
    if order_plan is not None:
        await env.until(lambda: order_plan.n0 is not None, 200, "trigger")
        assert order_plan.n0 == start, f"trigger in cycle {order_plan.n0}, placed in cycle {start}"
    await env.until(lambda: env.cycle > start + 45 and env.model.quiet() and env.engine.idle(), 2000,
                    "quiet gate")
    await env.cycles(4)


def counted_at(env, name, first):
    """Cycles from first on in which the model counted an event of one counter."""
    return [cycle for cycle, counted in env.model.count_log if counted == name and cycle >= first]


async def access_latency(env, access):
    """Cycles from raising a request to its handshake on an idle port."""
    start = env.cycle + 4
    tasks = env.launch_at(start, [access])
    await env.cycles(6)
    await tasks[0]
    handshake = env.model.read_first if access[0] == "read" else env.bench.last_write[0]
    return handshake - start


@cocotb.test(**WATCHDOG)
async def counters_at_event_cycle(dut):
    """A counter read counts the events up to two cycles before its handshake, and COUNTER_CLEAR removes
    those up to the cycle before its handshake, for every counter and its event cycle."""
    env = await directed_env(dut, 24)
    read_latency = await access_latency(env, ("read", m.ID))
    write_latency = await access_latency(env, ("write", m.IRQ_ENABLE, 0))
    dut._log.info("handshakes %d (read) and %d (write) cycles after the request is raised", read_latency,
                  write_latency)

    # Find each event's cycle in the scenario with the model
    offsets = {}
    for kind in dict.fromkeys(kind for _, _, kind in COUNTER_EVENTS):
        start = env.cycle + 10
        await finish_scenario(env, start_scenario(env, kind, start), start)
        for name, _, scenario in COUNTER_EVENTS:
            if scenario == kind:
                cycles = counted_at(env, name, start)
                assert len(cycles) == 1, f"{kind}: {name} counted in cycles {cycles}, expected once"
                offsets[name] = cycles[0] - start
        if kind == "late_commit":
            late = env.engine.orders[-1]
            assert late.late_commit and late.decision_cycle > late.last_transfer, "commit not after the frame"
    undo = [entry for entry in env.model.store_log if entry[1] == "undo"]
    dut._log.info("event cycles after the scenario start: %s; last undo %s", offsets, undo[-1:])
    assert undo and offsets["undos"] == offsets["aborted"] + 1, "undo not taken in the cycle after ABORTED"

    # Place a read or a clear handshake at each offset from the event, and collect the model's
    # mismatches as well as those of the rule below
    faults = []
    env.read_faults = []
    for name, address, kind in COUNTER_EVENTS:
        for offset in EVENT_OFFSETS:
            for access in ("read", "clear"):
                # Start every case from zero, so that one wrong count does not carry into the next
                await env.write(m.COUNTER_CLEAR, 1)
                await env.cycles(4)
                assert await env.read(address) == 0, f"{name} not cleared"
                start = env.cycle + 10
                event = start + offsets[name]
                if access == "read":
                    tasks = env.launch_at(event + offset - read_latency, [("read", address)])
                else:
                    tasks = env.launch_at(event + offset - write_latency, [("write", m.COUNTER_CLEAR, 1)])
                await finish_scenario(env, start_scenario(env, kind, start), start)
                response = await tasks[0]
                handshake = env.model.read_first if access == "read" else env.bench.last_write[0]
                assert counted_at(env, name, start) == [event], f"{name}: event not in cycle {event}"
                assert handshake == event + offset, \
                    f"{name}: {access} handshake in cycle {handshake}, placed in cycle {event + offset}"

                # Expected from the register map rule, independently of the model
                if access == "read":
                    value = int.from_bytes(response.data, "little")
                    expected = int(handshake - 2 >= event)
                else:
                    value = await env.read(address)
                    expected = int(handshake <= event)
                line = f"{name} {access} handshake at event cycle {offset:+d}: {value}, expected {expected}"
                dut._log.info(line)
                if value != expected:
                    faults.append(line)
    model_faults, env.read_faults = env.read_faults, None
    assert not faults and not model_faults, "\n".join(faults + model_faults)


# Rate buckets

@cocotb.test(**WATCHDOG)
async def rate_refill(dut):
    """Refill passes at the configured tick, with a tick faster than one pass per microsecond."""
    env = await directed_env(dut, 14, tick_increment=0)
    build = env.build
    base = m.SESSION_BASE + 0x20 * S0
    await env.write(base + m.SESSION_BURST, 3)
    await env.write(base + m.SESSION_RATE, 100)
    for increment in (64, 640, 2400):
        await env.write(m.TICK_INCREMENT, increment)
        for _ in range(6):
            await env.cycles(37)
            await env.read(base + m.SESSION_TOKENS)
            order = await run_order(env, plan(env, S0, T_CONSTANT), after=1)
            dut._log.info("increment %d: %s, bucket %s", increment, describe(order), env.model.token_values[S0])
        await env.write(m.TICK_INCREMENT, 0)
        await env.cycles(2 * build.sessions)

    # A bucket of 65535 tokens refilled by 255 a microsecond holds more than 16 bits of 1/256 token
    await env.write(base + m.SESSION_BURST, 0xFFFF)
    await env.write(base + m.SESSION_RATE, 0xFFFF)
    await env.write(m.TICK_INCREMENT, 640)
    for _ in range(6):
        await env.cycles(4 * build.sessions)
        tokens = await env.read(base + m.SESSION_TOKENS)
    dut._log.info("large bucket holds %d after %d ticks", tokens, len(env.model.tick_log))
    assert tokens > 0xFFFF
    ticks = len(env.model.tick_log)
    assert ticks > 10, ticks


# Events and interrupt

@cocotb.test(**WATCHDOG)
async def events_and_irq(dut):
    """Each event sets its bit, irq follows the enables, and a write of 1 clears a bit."""
    env = await directed_env(dut, 15)
    for enables in (0x1F, 1 << m.EVENT_MISMATCH | 1 << m.EVENT_RESULT_DROP):
        await env.write(m.IRQ_ENABLE, enables)
        await env.write(m.EVENTS, 0x1F)
        await env.cycles(5)
        assert await env.read(m.EVENTS) == 0

        # A decision drop, a reject, a mismatch, a result drop and an engine reset
        await run_order(env, plan(env, S0, T_CONSTANT, decision=(0, "commit"), extra=[(30, "abort")]), after=30)
        env.engine.tamper = lambda result: result.__class__(**dict(result.__dict__, session=result.session ^ 1))
        await run_order(env, plan(env, S0, T_NONE))
        env.engine.tamper = None
        env.bench.inject_result(m.COMMITTED, S0)
        await env.cycles(10)
        for code in (7, 15):
            env.bench.inject_result(code, S0)
            await env.cycles(3)
        await env.reset_engine(2)
        await env.cycles(10)
        events = await env.read(m.EVENTS)
        dut._log.info("events 0x%02x with enables 0x%02x, irq %d", events, enables, int(dut.irq.value))
        assert events == 0x1F, hex(events)
        assert env.bench.counts["irq_cycles"] > 0
    await env.write(m.EVENTS, 0x1F)
    await env.cycles(4)
    assert int(dut.irq.value) == 0

    # A final result while the only accepted record is undecided is dropped with a mismatch, and the
    # order still gets its decision
    await env.write(m.EVENTS, 0x1F)
    order_plan = plan(env, S0, T_CONSTANT, decision=(14, "commit"))
    env.strategy.script(order_plan)
    await env.until(lambda: order_plan.n0 is not None, 2000, "trigger")
    await env.cycles(5)
    env.bench.inject_result(m.ABORTED, S0)
    await env.cycles(30)
    order = model_order(env, order_plan)
    assert order.forwarded == "commit" and order.result_code == m.COMMITTED, describe(order)
    assert await env.read(m.EVENTS) == 1 << m.EVENT_MISMATCH | 1 << m.EVENT_RESULT_DROP
    await env.write(m.EVENTS, 0x1F)

    # A COMMITTED result for an order whose abort was forwarded contradicts its record
    env.engine.tamper = lambda result: result.__class__(**dict(result.__dict__, code=m.COMMITTED)) \
        if result.code == m.ABORTED else result
    order = await run_order(env, plan(env, S0, T_CONSTANT, decision=(2, "abort")))
    env.engine.tamper = None
    assert order.result_code == m.COMMITTED and await env.read(m.EVENTS) == 1 << m.EVENT_MISMATCH
    counts = await read_counters(env)
    assert counts["other"] == 4, counts


# Settling, resets

@cocotb.test(**WATCHDOG)
async def settle_and_enable(dut):
    """Orders before SETTLED are aborted DISABLED although the enable bit is set; triggers restart the count."""
    build = build_of(dut)
    env = GateEnv(dut, build, 16, directed_config(build), calm_engine(), scripted())
    logging.getLogger("cocotb.coa_risk_gate.s_axil").setLevel(logging.WARNING)
    await env.start()
    await env.write(m.TICK_INCREMENT, 0)
    await env.write(m.SETTLE_TIME, 0xFFFF)
    await env.write(m.CONTROL, 1)
    await env.write_all(env.config.writes() + [(m.TICK_MODULUS, 2000), (m.TICK_INCREMENT, 64)])
    env.bench.hold_triggers = False
    codes = []
    for _ in range(6):
        order = await run_order(env, plan(env, S0, T_CONSTANT), after=30)
        codes.append(order.verdict_code)
    dut._log.info("verdicts before SETTLED: %s", codes)
    assert all(code == m.DISABLED for code in codes)
    await env.write(m.SETTLE_TIME, 200)
    await env.wait_settled()
    order = await run_order(env, plan(env, S0, T_CONSTANT))
    assert order.verdict_code in (m.PASS, m.RATE), describe(order)
    dut._log.info("after SETTLED: %s", describe(order))


@cocotb.test(**WATCHDOG)
async def gate_reset_with_open_order(dut):
    """Reset the gate while the engine holds an open order; the drain aborts it (review R4)."""
    env = await directed_env(dut, 17)
    # An order whose decision would come late, so it is open at the engine when the gate resets
    order_plan = plan(env, S0, T_CONSTANT, decision=(60, "commit"))
    env.strategy.script(order_plan)
    await env.until(lambda: order_plan.n0 is not None, 2000, "trigger")
    await env.cycles(6)
    env.bench.hold_triggers = True
    assert env.engine.open is not None
    await env.reset_gate(3, first_cycle=True, accesses=[("write", m.TICK_INCREMENT, 0)])
    drain_start = env.cycle
    await env.until(lambda: env.engine.open is None, 2000, "drain abort consumed")
    dut._log.info("cycle %d: engine order decided by the drain %d cycles after the reset", env.cycle,
                  env.cycle - drain_start)
    await env.until(lambda: not env.model.draining, 2000, "end of the drain")
    await env.write_all([(m.SETTLE_TIME, 64), (m.TICK_MODULUS, 20625 // 8), (m.TICK_INCREMENT, 64)]
                        + [w for key in env.config.descriptors for w in env.config.descriptor_writes(*key)]
                        + [w for i in env.config.instruments for w in env.config.instrument_writes(i)])
    await env.wait_settled()
    await env.write(m.COUNTER_CLEAR, 1)
    await env.write(m.EVENTS, 0x1F)
    await env.write(m.CONTROL, 1)
    await env.cycles(200)
    env.bench.hold_triggers = False
    order = await run_order(env, plan(env, S0, T_CONSTANT))
    dut._log.info("after SETTLED and enable: %s", describe(order))
    assert order.verdict_code == m.PASS
    await read_counters(env)


def assert_every_port(seen):
    """A trigger, a field, a decision, a result and a register request were presented."""
    assert seen["trig_valid"] and seen["field_valid"] and seen["result_valid"], seen
    assert seen["decision_commit"] or seen["decision_abort"], seen
    assert seen["awvalid"] or seen["arvalid"], seen


@cocotb.test(**WATCHDOG)
async def gate_reset_mid_traffic(dut):
    """Reset the gate alone in random traffic, access every port in the first cycle after it, and recover."""
    build = build_of(dut)
    env = GateEnv(dut, build, 18, random_config(random.Random(18), build), EngineOptions(), StrategyOptions())
    logging.getLogger("cocotb.coa_risk_gate.s_axil").setLevel(logging.WARNING)
    await env.start()
    await env.setup()
    env.bench.hold_triggers = False
    for round_number in range(3):
        await env.cycles(1500 + 211 * round_number)
        write, read = await env.reset_gate(2 + round_number, first_cycle=True,
                                           accesses=[("write", m.TICK_INCREMENT, 0), ("read", m.ID)])
        assert int(write.resp) == m.OKAY and int.from_bytes(read.data, "little") == m.ID_VALUE
        dut._log.info("gate reset %d: first cycle after it %s", round_number, env.bench.first_cycle)
        assert_every_port(env.bench.first_cycle)
        await env.cycles(50)
        env.bench.hold_triggers = True
        await env.write_all(env.config.writes() + [(m.TICK_MODULUS, 2000), (m.TICK_INCREMENT, 64),
                                                   (m.SETTLE_TIME, 64)])
        await env.wait_settled()
        await env.write(m.COUNTER_CLEAR, 1)
        await env.write(m.EVENTS, 0x1F)
        await env.write(m.CONTROL, 1)
        env.bench.hold_triggers = False
        dut._log.info(env.summary())
    await env.cycles(1500)
    await read_counters(env)
    assert env.bench.counts["commits"] > 20, env.summary()


@cocotb.test(**WATCHDOG)
async def engine_reset_mid_traffic(dut):
    """Reset the engine alone in random traffic and access every port in the first cycle after it."""
    build = build_of(dut)
    env = GateEnv(dut, build, 19, random_config(random.Random(19), build), EngineOptions(), StrategyOptions())
    logging.getLogger("cocotb.coa_risk_gate.s_axil").setLevel(logging.WARNING)
    await env.start()
    await env.setup()
    await env.write(m.IRQ_ENABLE, 1 << m.EVENT_ENGINE_RESET)
    env.bench.hold_triggers = False
    for round_number in range(4):
        await env.cycles(1200 + 97 * round_number)
        records = len(env.model.records)
        (read,) = await env.reset_engine(1 + round_number, first_cycle=True, accesses=[("read", m.CONTROL)])
        assert int.from_bytes(read.data, "little") == 1
        dut._log.info("engine reset %d with %d records: first cycle after it %s", round_number, records,
                      env.bench.first_cycle)
        assert_every_port(env.bench.first_cycle)
        await env.cycles(20)
        assert await env.read(m.EVENTS) & 1 << m.EVENT_ENGINE_RESET
        await env.write(m.EVENTS, 1 << m.EVENT_ENGINE_RESET)
    await env.cycles(1000)
    await read_counters(env)
    assert env.bench.counts["commits"] > 20, env.summary()
    dut._log.info(env.summary())


@cocotb.test(**WATCHDOG)
async def power_up_one_cycle_reset(dut):
    """rst high for one cycle from power-up, checkers on from the next; register requests and a trigger
    in the first cycle after it get the stated outcome, orders run and the registers read back, and the
    same holds after a one-cycle reset in mid-traffic."""
    build = build_of(dut)
    env = GateEnv(dut, build, 25, directed_config(build), calm_engine(), scripted())
    logging.getLogger("cocotb.coa_risk_gate.s_axil").setLevel(logging.WARNING)
    env.bench.first_cycle_accesses("rst", m.ABORTED)
    tasks = await env.power_up([("write", m.SETTLE_TIME, 64), ("read", m.ID)])
    write, read = [await task for task in tasks]
    assert_every_port(env.bench.first_cycle)
    dut._log.info("first cycle after the reset: %s; write handshake in cycle %d, read in cycle %d",
                  env.bench.first_cycle, env.bench.last_write[0], env.model.read_first)
    assert int(write.resp) == m.OKAY and int.from_bytes(read.data, "little") == m.ID_VALUE
    assert min(env.bench.last_write[0], env.model.read_first) >= 1

    # The trigger of the first cycle ends the drain and is aborted DISABLED in its cycle 4
    await env.cycles(10)
    first = env.model.orders[0]
    dut._log.info("first order: %s", describe(first))
    assert first.n0 == 0 and first.forwarded == "abort" and first.forward_cycle == 4, describe(first)
    assert first.verdict_code == m.DISABLED, describe(first)

    # Program the tables, enable the gate and run orders
    await env.setup(settle_time=64, tick_modulus=20625 // 8, tick_increment=64)
    await env.until(lambda: env.model.token_values[S0] == 4 * 256, 20000, "full bucket")
    env.bench.hold_triggers = False
    passed = await run_order(env, plan(env, S0, T_CONSTANT))
    aborted = await run_order(env, plan(env, S0, T_LATE, {0: (PRICE_OFFSET, 150), 1: (QUANTITY_OFFSET, 10)},
                                        decision=(6, "abort")))
    late = await run_order(env, plan(env, S0, T_CONSTANT, decision=(16, "commit")), engine_plan={"beats": 14})
    refused = await run_order(env, plan(env, S0, T_CONSTANT, decision=(0, "abort")),
                              engine_plan={"refused": True, "refuse_code": 3})
    for order in (passed, aborted, late, refused):
        dut._log.info("%s, result %s", describe(order), order.result_code)
    assert passed.verdict_code == m.PASS and passed.result_code == m.COMMITTED, describe(passed)
    assert aborted.verdict_code == m.STRATEGY_ABORT and aborted.result_code == m.ABORTED, describe(aborted)
    assert late.forwarded == "commit" and late.result_code == m.ABORTED, describe(late)
    assert refused.refused and refused.result_code == 3, describe(refused)

    # Read back; the monitor compares every read with the model
    counts = await read_counters(env)
    exposure = await env.read64(m.EXPOSURE_BASE + 0x10 * I0)
    used = await env.read64(m.SESSION_BASE + 0x20 * S0 + m.SESSION_USED_LO)
    tokens = await env.read(m.SESSION_BASE + 0x20 * S0 + m.SESSION_TOKENS)
    dut._log.info("counters %s; exposure %d, used notional %d, tokens %d",
                  {k: v for k, v in counts.items() if v}, exposure, used, tokens)
    assert counts["triggers"] == 5 and counts["undos"] == 1 and counts["refused"] == 1, counts
    assert exposure == 10 and used == 1500, (exposure, used)

    # Reset the gate alone for one cycle while the engine holds an open order, and access every port in
    # the first cycle after it
    order_plan = plan(env, S0, T_CONSTANT, decision=(60, "commit"))
    env.strategy.script(order_plan)
    await env.until(lambda: order_plan.n0 is not None, 2000, "trigger")
    await env.cycles(6)
    env.bench.hold_triggers = True
    assert env.engine.open is not None
    write, read = await env.reset_gate(1, first_cycle=True,
                                       accesses=[("write", m.TICK_INCREMENT, 0), ("read", m.ID)])
    dut._log.info("one-cycle gate reset: first cycle after it %s", env.bench.first_cycle)
    assert_every_port(env.bench.first_cycle)
    assert int(write.resp) == m.OKAY and int.from_bytes(read.data, "little") == m.ID_VALUE
    await env.until(lambda: env.engine.open is None, 2000, "drain abort consumed")
    await env.until(lambda: not env.model.draining, 2000, "end of the drain")

    # Program the cleared tables again and run an order
    await env.write_all([(m.SETTLE_TIME, 64), (m.TICK_MODULUS, 20625 // 8), (m.TICK_INCREMENT, 64)]
                        + [w for key in env.config.descriptors for w in env.config.descriptor_writes(*key)]
                        + [w for i in env.config.instruments for w in env.config.instrument_writes(i)])
    await env.wait_settled()
    await env.write(m.CONTROL, 1)
    await env.until(lambda: env.model.token_values[S0] == 4 * 256, 20000, "full bucket")
    env.bench.hold_triggers = False
    order = await run_order(env, plan(env, S0, T_CONSTANT))
    dut._log.info("after the one-cycle gate reset: %s", describe(order))
    assert order.verdict_code == m.PASS and order.result_code == m.COMMITTED, describe(order)
    await read_counters(env)


# Registers

@cocotb.test(**WATCHDOG)
async def registers(dut):
    """Reset values, ID and BUILD, masks, reserved addresses, SLVERR and 64-bit halves."""
    build = build_of(dut)
    env = GateEnv(dut, build, 20, directed_config(build), calm_engine(), scripted())
    logging.getLogger("cocotb.coa_risk_gate.s_axil").setLevel(logging.WARNING)
    await env.start(reset_cycles=3)
    for address in (m.ID, m.BUILD, m.CONTROL, m.SETTLE_TIME, m.TICK_INCREMENT, m.TICK_MODULUS, m.EVENTS,
                    m.IRQ_ENABLE, m.SESSION_KILL_LO, m.SESSION_KILL_HI, m.STATUS, *m.COUNTER_ADDRESSES):
        value = await env.read(address)
        dut._log.info("0x%05x = 0x%08x", address, value)
    assert await env.read(m.ID) == m.ID_VALUE
    assert await env.read(m.BUILD) == build.build_register
    for address in (m.CONTROL, m.SETTLE_TIME, m.IRQ_ENABLE, m.SESSION_KILL_LO, m.SESSION_KILL_HI):
        assert await env.write(address, m.MASK32) == m.OKAY
        await env.read(address)
        await env.write(address, 0)

    # Adjustment target: unused bits read zero, and an entry beyond the build is refused
    assert await env.write(m.ADJUST_TARGET, 0x7FFFFE00 | 2 * I0 + 1) == m.OKAY
    assert await env.read(m.ADJUST_TARGET) == 2 * I0 + 1
    assert await env.write(m.ADJUST_TARGET, 1 << 31 | build.sessions) == m.SLVERR
    if 2 * build.instruments < 0x200:
        assert await env.write(m.ADJUST_TARGET, 2 * build.instruments) == m.SLVERR
    assert await env.read(m.ADJUST_TARGET) == 2 * I0 + 1
    for address in (0x00008, 0x0003C, 0x00134, 0x0013C, 0x00170, 0x0FFFC, 0x50000, 0xFFFFC,
                    m.DESC_BASE + 0xC, m.SESSION_BASE + 0x1C):
        assert await env.write(address, m.MASK32) == m.OKAY
        assert await env.read(address) == 0
    assert await env.write(m.ID, 0) == m.OKAY and await env.read(m.ID) == m.ID_VALUE
    for strobes in (0x1, 0x3, 0x7):
        assert await env.write(m.SETTLE_TIME, 0x1234, strobes) == m.SLVERR
    assert await env.read(m.SETTLE_TIME) == 0
    if build.sessions < 64:
        for address in (m.DESC_BASE + 0x200 * build.sessions, m.DESC_BASE + 0x10 * build.templates,
                        m.INSTR_BASE + 0x20 * build.instruments, m.SESSION_BASE + 0x20 * build.sessions,
                        m.EXPOSURE_BASE + 0x10 * build.instruments):
            assert await env.write(address, 1) == m.SLVERR
            await env.read(address)

    # The adjustment delta words are plain registers
    await env.write(m.ADJUST_DELTA_LO, 0x89ABCDEF)
    assert await env.read(m.ADJUST_DELTA_LO) == 0x89ABCDEF
    await env.write(m.ADJUST_DELTA_HI, 0x01234567)
    assert await env.read(m.ADJUST_DELTA_HI) == 0x01234567
    assert await env.read(m.ADJUST_DELTA_LO) == 0x89ABCDEF

    # A descriptor naming an instrument that the build does not have is refused
    if build.instruments < 256:
        control = m.desc_control(build.instruments, 0, False, 100, 200)
        assert await env.write(m.DESC_BASE + 0x200 * S0 + 0x10 * 5, control) == m.SLVERR
        await env.read(m.DESC_BASE + 0x200 * S0 + 0x10 * 5)

    # A 64-bit value changes only with its high word, and a read of the low word captures the high one
    notional = m.INSTR_BASE + 0x20 * I0 + m.INSTR_MAX_NOTIONAL_LO
    await env.write(notional, 0x11111111)
    await env.write(notional + 4, 0x22222222)
    await env.write(notional, 0x33333333)
    assert await env.read(notional) == 0x11111111
    await env.write(notional + 4, 0x44444444)
    assert await env.read64(notional) == 0x4444444433333333
    credit = m.SESSION_BASE + 0x20 * S0
    await env.write(credit, 0xFFFFFFFF)
    await env.write(credit + 4, 0xFFFFFFFF)
    assert await env.read64(credit) == (1 << 63) - 1
    for k in range(3):
        base = m.DESC_BASE + 0x200 * S0 + 0x10 * k
        await env.write(base + 4, 0x01020304 * (k + 1))
        await env.write(base, m.desc_control(I0, k & 1, True, 100 + k, 200, valid=True) | 1 << 30)
        await env.read(base)
        await env.read(base + 4)


# Runner

BUILDS = ("large", "small")
TESTS = ("random_traffic", "random_traffic_busy_line", "every_verdict_code", "rewrite_while_commit_held",
         "masked_commit", "constant_price_overwrite", "late_field_in_commit_cycle", "refusal_after_next_trigger",
         "three_orders_awaiting_results", "undo_meets_commit", "token_given_back_at_burst",
         "counters_at_event_cycle",
         "adjustment_meets_check", "latency_target", "four_records", "table_write_meets_trigger",
         "kill_reaches_held_commit", "rate_refill", "events_and_irq", "settle_and_enable",
         "gate_reset_with_open_order", "gate_reset_mid_traffic", "engine_reset_mid_traffic", "registers")

# Power-up states of the one-cycle reset test, as Verilator seeds
POWER_UP_SEEDS = tuple(range(1, 9))


@pytest.mark.parametrize("name", TESTS)
@pytest.mark.parametrize("size", BUILDS)
def test_risk_gate(size, name):
    run_gate(size, name)


@pytest.mark.parametrize("seed", POWER_UP_SEEDS)
@pytest.mark.parametrize("size", BUILDS)
def test_risk_gate_power_up(size, seed):
    run_gate(size, "power_up_one_cycle_reset", seed)


def run_gate(size, name, seed=None):
    from sim import run, sim_sources

    build = m.BUILDS[size]
    origin = "" if seed is None else f" from power-up seed {seed}"
    print(f"running {name} on the {size} build of coa_risk_gate{origin}", flush=True)
    start = time.time()
    run(
        top="coa_risk_gate",
        sources=sim_sources(f"coa_risk_gate_{size}"),
        test_module="test_risk_gate",
        build_name=f"risk_gate_{size}",
        parameters=build.parameters,
        test_dir=HERE,
        testcase=name,
        test_filter=rf"^test_risk_gate\.{name}$",
        extra_env={"COA_RISK_BUILD": size},
        init_seed=seed,
    )
    print(f"{name} on the {size} build{origin} passed in {time.time() - start:.0f} s", flush=True)
