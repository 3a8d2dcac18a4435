# System tests: the risk gate in front of the Coari-TOE

import os
import random
import sys
import time
from pathlib import Path

import cocotb
import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent))

import gate_model as g  # noqa: E402
from system_env import SystemEnv  # noqa: E402
from tb import model as m  # noqa: E402
from tb import sender_model as sm  # noqa: E402
from tb.env import ABORT, BOTH, COMMIT, Field, beats_of  # noqa: E402
from tb.mac import ABORTED as ABORTED_FRAME, OK  # noqa: E402
from tb.pcap import LOSS_WARNINGS  # noqa: E402
from tb.peer import PeerOptions  # noqa: E402

SEED = int(os.environ.get("COA_SEED", "21"))

# Frame byte offsets of the checked values in a 64-byte order
PRICE = 60
QUANTITY = 64
QUANTITY_AFTER_CONSTANT = 68
MESSAGE = 64
BLOCKED_TEMPLATE = 3

# Limits of the ordinary instruments
MAX_QUANTITY = 1000
PRICE_LOW = 100
PRICE_HIGH = 100000
MAX_NOTIONAL = 50_000_000
WIDE_NOTIONAL = (1 << 32) + 5
CREDIT = 1 << 40
RATE_FULL = 0xFFFF
BURST = 8
LIMIT = 0x7FFFFFFF


def message(rng, zero=(), words=None):
    """A 64-byte message with zero bytes under late fields and the given constant words."""
    body = bytearray(rng.randrange(256) for _ in range(MESSAGE))
    for offset in zero:
        body[offset - m.HEADER_BYTES:offset - m.HEADER_BYTES + 4] = bytes(4)
    for offset, word in (words or {}).items():
        body[offset - m.HEADER_BYTES:offset - m.HEADER_BYTES + 4] = word.to_bytes(4, "little")
    return bytes(body)


class Layout:
    """Templates, descriptors and instruments of one session.

    Template 0 takes price and quantity as little-endian late fields, template 1 a big-endian
    constant price and a late quantity, template 2 has no valid gate descriptor, template 3 an
    instrument that stays disabled, template 4 no valid engine descriptor, and template 5 both
    values big-endian on an instrument with a 64-bit notional limit.
    """

    def __init__(self, env, session, rng):
        instruments = env.instruments
        spread = 8 if instruments > 16 else 4
        self.session = session
        self.ordinary = (session % spread, spread + session % spread)
        self.wide = 2 * spread + session % spread
        self.blocked = instruments - 1
        self.constant_price = rng.randint(PRICE_LOW, PRICE_HIGH)
        self.constant_word = g.value_word(self.constant_price, True)
        self.descriptors = {
            0: g.Descriptor(valid=True, instrument=self.ordinary[0], side=0, price_offset=PRICE,
                            quantity_offset=QUANTITY),
            1: g.Descriptor(valid=True, instrument=self.ordinary[1], side=1, big_endian=True, price_offset=PRICE,
                            quantity_offset=QUANTITY_AFTER_CONSTANT, price_constant=True,
                            price_word=self.constant_word),
            2: g.Descriptor(valid=False, instrument=self.ordinary[0], price_offset=PRICE, quantity_offset=QUANTITY),
            3: g.Descriptor(valid=True, instrument=self.blocked, price_offset=PRICE, quantity_offset=QUANTITY),
            4: g.Descriptor(valid=True, instrument=self.ordinary[0], price_offset=PRICE, quantity_offset=QUANTITY),
            5: g.Descriptor(valid=True, instrument=self.wide, big_endian=True, price_offset=PRICE,
                            quantity_offset=QUANTITY),
        }

    async def install(self, env, rng, templates):
        session = self.session
        for template in templates:
            if template == 4:
                # Leave the engine descriptor invalid with a known length field
                env.templates[(session, 4)] = bytes(256)
                await env.write_descriptor(session, 4, 0, wait=False)
            elif template == 1:
                await env.write_template(session, 1, message(rng, zero=(QUANTITY_AFTER_CONSTANT,),
                                                             words={PRICE: self.constant_word}))
            else:
                await env.write_template(session, template, message(rng, zero=(56, PRICE, QUANTITY)))
            await env.set_descriptor(session, template, self.descriptors[template])


async def install_instruments(env, layouts):
    """Write the limits of every instrument the layouts use."""
    done = set()
    for layout in layouts:
        for index in layout.ordinary:
            if index not in done:
                await env.set_instrument(index, g.Instrument(enable=True, max_quantity=MAX_QUANTITY,
                                                             price_low=PRICE_LOW, price_high=PRICE_HIGH,
                                                             max_notional=MAX_NOTIONAL, buy_limit=LIMIT,
                                                             sell_limit=LIMIT))
                done.add(index)
        if layout.wide not in done:
            await env.set_instrument(layout.wide, g.Instrument(enable=True, max_quantity=g.MASK32, price_low=1,
                                                               price_high=g.MASK32, max_notional=WIDE_NOTIONAL,
                                                               buy_limit=g.MASK32, sell_limit=g.MASK32))
            done.add(layout.wide)
        if layout.blocked not in done:
            await env.set_instrument(layout.blocked, g.Instrument(enable=False, max_quantity=MAX_QUANTITY,
                                                                  price_low=PRICE_LOW, price_high=PRICE_HIGH,
                                                                  max_notional=MAX_NOTIONAL, buy_limit=LIMIT,
                                                                  sell_limit=LIMIT))
            done.add(layout.blocked)


async def setup(dut, seed, sessions=None, templates=(0,), pacing=True, peer=None, enable=True, **kwargs):
    """Start the system, open sessions, write templates and gate tables, and enable the gate."""
    started = time.monotonic()
    env = SystemEnv(dut, seed=seed, **kwargs)
    env.mac.pacing = pacing
    # Let the clock run without the cycle loop while every port is idle
    env.fast_forward = True
    await env.start()
    await env.configure()
    rng = random.Random(seed + 1000)
    sessions = list(range(env.build.sessions)) if sessions is None else list(sessions)
    for session in range(env.build.sessions):
        await env.set_session_limits(session, g.SessionLimits(credit=CREDIT, rate=RATE_FULL, burst=BURST))
    layouts = {}
    for session in sessions:
        options = peer(session) if peer else PeerOptions(isn=rng.getrandbits(32), scale=3, window=1 << 18)
        await env.open_session(session, peer_options=options, scale=2, window=1 << 16)
        layout = Layout(env, session, rng)
        chosen = templates(session) if callable(templates) else templates
        await layout.install(env, rng, chosen)
        layouts[session] = layout
    await install_instruments(env, layouts.values())
    if enable:
        await env.enable_gate()
    env.log(f"setup done at cycle {env.cycle} in {time.monotonic() - started:.1f} s: {len(sessions)} sessions,"
            f" gate {'enabled' if enable else 'disabled'}")
    return env, layouts


def quantity_fields(layout, template, price, quantity, cycles):
    """Late fields that carry price and quantity for a template, at the given order cycles."""
    descriptor = layout.descriptors[template]
    big = descriptor.big_endian
    fields = []
    if not descriptor.price_constant:
        fields.append(Field(descriptor.price_offset, g.value_word(price, big), cycle=cycles[0]))
    fields.append(Field(descriptor.quantity_offset, g.value_word(quantity, big), cycle=cycles[1]))
    return fields


def scenario(layout, name, rng):
    """OrderRequest arguments for a named case, and the verdict it must get."""
    price = rng.randint(PRICE_LOW, PRICE_HIGH // 20)
    quantity = rng.randint(1, MAX_QUANTITY // 2)
    first = rng.randint(0, 3)
    cycles = (first, first + rng.randint(1, 3))
    decide = cycles[1] + rng.choice((0, 1, 4, 9))
    # Keep clear of cycle 4, where a decision meets the abort of a failed trigger-time check
    decide = 5 if decide == 4 else decide
    late = dict(decision=COMMIT, decision_cycle=decide)
    early = dict(fields=None, decision=COMMIT, decision_cycle=rng.choice((1, 2, 3, 6, 8)))
    if name == "pass_late":
        return 0, dict(fields=quantity_fields(layout, 0, price, quantity, cycles), **late), g.PASS
    if name == "pass_constant":
        return 1, dict(fields=quantity_fields(layout, 1, 0, quantity, cycles), **late), g.PASS
    if name == "strategy_abort":
        return 0, dict(fields=quantity_fields(layout, 0, price, quantity, cycles), decision=ABORT,
                       decision_cycle=decide), g.STRATEGY_ABORT
    if name == "both_strobes":
        return 0, dict(fields=quantity_fields(layout, 0, price, quantity, cycles), decision=BOTH,
                       decision_cycle=decide), g.STRATEGY_ABORT
    if name == "field_missing":
        return 0, dict(fields=quantity_fields(layout, 0, price, quantity, cycles)[1:], **late), g.FIELD
    if name == "field_touch":
        fields = [Field(PRICE - 2, rng.getrandbits(32), cycle=cycles[0]),
                  Field(QUANTITY, quantity, cycle=cycles[1])]
        return 0, dict(fields=fields, **late), g.FIELD
    if name == "field_constant":
        fields = [Field(PRICE, layout.constant_word, cycle=cycles[0])] + quantity_fields(layout, 1, 0, quantity,
                                                                                         (0, cycles[1]))
        return 1, dict(fields=fields, **late), g.FIELD
    if name == "quantity_zero":
        return 0, dict(fields=quantity_fields(layout, 0, price, 0, cycles), **late), g.QUANTITY
    if name == "quantity_high":
        high = rng.choice((MAX_QUANTITY + 1, 0x80000001, g.MASK32))
        return 0, dict(fields=quantity_fields(layout, 0, price, high, cycles), **late), g.QUANTITY
    if name == "price_low":
        return 0, dict(fields=quantity_fields(layout, 0, rng.choice((0, PRICE_LOW - 1)), quantity, cycles),
                       **late), g.PRICE
    if name == "price_high":
        return 0, dict(fields=quantity_fields(layout, 0, rng.choice((PRICE_HIGH + 1, g.MASK32)), quantity,
                                              cycles), **late), g.PRICE
    if name == "notional":
        return 0, dict(fields=quantity_fields(layout, 0, PRICE_HIGH, MAX_QUANTITY, cycles), **late), g.NOTIONAL
    if name == "notional_wide_pass":
        value = rng.choice(((0x10000, 0x10000), (3, 0x55555557)))
        return 5, dict(fields=quantity_fields(layout, 5, value[0], value[1], cycles), **late), g.PASS
    if name == "notional_wide":
        value = rng.choice(((0x10000, 0x10001), (g.MASK32, g.MASK32), (3, 0x55555558)))
        return 5, dict(fields=quantity_fields(layout, 5, value[0], value[1], cycles), **late), g.NOTIONAL
    if name == "no_descriptor":
        early["fields"] = quantity_fields(layout, 2, price, quantity, (0, 1))
        return 2, early, g.NO_DESCRIPTOR
    if name == "instrument_blocked":
        early["fields"] = quantity_fields(layout, 3, price, quantity, (0, 1))
        return BLOCKED_TEMPLATE, early, g.INSTRUMENT_BLOCKED
    if name == "refused":
        return 4, dict(decision=COMMIT, decision_cycle=rng.choice((0, 1, 2))), None
    if name == "engine_forced":
        # A field past the message that the gate does not check: the engine aborts a passed order
        fields = quantity_fields(layout, 0, price, quantity, cycles) + [Field(116, 1, cycle=cycles[1] + 1)]
        return 0, dict(fields=fields, decision=COMMIT, decision_cycle=cycles[1] + 1 + rng.randint(0, 3)), g.PASS
    raise ValueError(name)


# Cases and the templates they need beyond 0 and 1
MIX = ("pass_late", "pass_constant", "strategy_abort", "both_strobes", "field_missing", "field_touch",
       "field_constant", "quantity_zero", "quantity_high", "price_low", "price_high", "notional",
       "notional_wide_pass", "notional_wide", "no_descriptor", "instrument_blocked", "refused", "engine_forced")
NEEDS = {"notional_wide_pass": 5, "notional_wide": 5, "no_descriptor": 2, "instrument_blocked": 3, "refused": 4}


def queue_case(env, layout, name, rng, intended, delay=0):
    template, kwargs, code = scenario(layout, name, rng)
    order = env.order(layout.session, template, delay=delay, **kwargs)
    intended[id(order)] = (name, code)
    return order


def check_intent(env, orders, intended):
    """Every case got the verdict it was built for in the model; a miss is a testbench fault."""
    faults = []
    for order in orders:
        name, code = intended.get(id(order), (None, None))
        expected = getattr(order, "gate", None)
        if name is None or expected is None:
            continue
        if code is None:
            if not expected.refused:
                faults.append(f"testbench: case {name} on session {order.session} was not refused by the engine")
            continue
        if expected.code != code:
            got = None if expected.code is None else g.VERDICT_NAMES[expected.code]
            faults.append(f"testbench: case {name} on session {order.session} models {got},"
                          f" built for {g.VERDICT_NAMES[code]}")
    return faults


async def finish_phase(env, orders, name):
    """Drain, check the orders on both sides and return the faults."""
    await env.drain(timeout=200000)
    faults = env.check_orders(orders)
    env.expect_gate(orders)
    faults += env.compare_gate(orders)
    codes = {}
    for order in orders:
        expected = getattr(order, "gate", None)
        key = "REFUSED" if expected is None or expected.refused else g.VERDICT_NAMES[expected.code]
        codes[key] = codes.get(key, 0) + 1
    env.log(f"{name}: {len(orders)} orders done at cycle {env.cycle}, verdicts {codes}, {len(faults)} faults")
    return faults


def report(env, faults, name):
    """Run the MAC, peer and tshark checks and fail with every fault."""
    env.finish(name, extra=faults)


@cocotb.test()
async def line_rate(dut):
    """64-byte orders over every session, each committed in time through the gate, fill every beat."""
    env, layouts = await setup(dut, SEED)
    rng = random.Random(SEED + 1)
    rounds = 4 if env.build.sessions == 64 else 24
    orders = []
    env.measure_gaps = True
    for _ in range(rounds):
        for session, layout in layouts.items():
            price = rng.randint(PRICE_LOW, PRICE_HIGH // 20)
            quantity = rng.randint(1, MAX_QUANTITY // 2)
            fields = quantity_fields(layout, 0, price, quantity, (0, 1))
            orders.append(env.order(session, 0, fields=fields, decision=COMMIT, decision_cycle=rng.randint(1, 6)))
    env.start_line_measure()
    start = env.cycle
    await env.drain(timeout=200000)
    env.measure_gaps = False
    faults = env.check_orders(orders)
    env.expect_gate(orders)
    faults += env.compare_gate(orders)
    frames = [o.frame for o in orders if o.frame is not None and not isinstance(o.frame, str)]
    first = min(f.first_valid[0] for f in frames)
    last = max(f.end_cycle for f in frames)
    beats, ready = env.stop_line_measure(first, last)
    used = sum(f.beats for f in frames)
    fraction = beats / ready if ready else 0.0
    env.log(f"{len(orders)} orders, {used} order beats in cycles {first} to {last}: {beats} beats in {ready}"
            f" MAC-ready cycles, line-rate fraction {fraction:.4f}; idle MAC-ready cycles with an order"
            f" waiting: {env.gap_cycles}; {env.cycle - start} cycles")
    if env.gap_cycles:
        faults.append(f"{env.gap_cycles} cycles with the MAC ready, an order waiting and no valid beat,"
                      f" first at {env.gap_log[:5]}")
    passed = sum(1 for o in orders if o.final is not None and o.final.code == m.COMMITTED)
    if passed != len(orders):
        faults.append(f"{len(orders) - passed} of {len(orders)} orders did not commit")
    faults += await env.check_gate_registers(env.counters_from, instruments={layouts[s].ordinary[0] for s in layouts},
                                             sessions=list(layouts)[:8])
    report(env, faults, "system_line_rate")


@cocotb.test()
async def trigger_latency(dut):
    """Trigger to first beat is 3 cycles on an idle line with the gate in front, and beat k in cycle 3 + k."""
    env, layouts = await setup(dut, SEED + 2, sessions=(0, 1), templates=(0, 1), pacing=False)
    rng = random.Random(SEED + 3)
    faults = []
    orders = []
    for attempt in range(6):
        await env.cycles(60)
        session = attempt % 2
        template = attempt % 2
        price = rng.randint(PRICE_LOW, PRICE_HIGH // 20)
        fields = quantity_fields(layouts[session], template, price, rng.randint(1, 500), (0, 1))
        order = await env.send_order(session, template, fields=fields, decision=COMMIT,
                                     decision_cycle=rng.choice((1, 4, 8, 12)))
        orders.append(order)
        frame = order.frame
        latency = frame.first_valid[0] - order.t0
        env.assign_engine_decisions()
        seen = env.engine_decision(order)
        env.log(f"order {attempt}: trigger to first valid beat {latency} cycles, strategy commit in cycle"
                f" {order.decided - order.t0}, engine took {seen and (seen[0], seen[1] - order.t0)}")
        if latency != 3:
            faults.append(f"order {attempt}: latency {latency} cycles, expected 3")
        late = [k for k, c in enumerate(frame.first_valid) if c != order.t0 + 3 + k]
        if late:
            faults.append(f"order {attempt}: beats {late[:4]} not valid in cycle 3 + k")
    await env.drain()
    faults += env.check_orders(orders)
    env.expect_gate(orders)
    faults += env.compare_gate(orders)
    report(env, faults, "system_trigger_latency")


async def mix_round(env, layouts, rng, cases, intended, delay=(0, 40)):
    """Queue one case per session, session by session, and return the orders.

    The order after a refused one has no delay, so that it meets cycle 3 of the refusal.
    """
    orders = []
    for session, layout in layouts.items():
        name = cases(session) if callable(cases) else cases
        if name is None:
            continue
        pending = env.strategy.pending
        after_refusal = pending and intended.get(id(pending[-1]), (None,))[0] == "refused"
        wait = 0 if after_refusal else rng.randint(*delay)
        orders.append(queue_case(env, layout, name, rng, intended, delay=wait))
    return orders


@cocotb.test()
async def verdict_mix(dut):
    """Passing and failing orders on every session with every verdict code; only passes reach the peer."""
    large = len(dut.s_trig_session) == 6

    def templates(session):
        return (0, 1, 2, 3, 4, 5) if not large or session < 8 else (0, 1, 2)

    env, layouts = await setup(dut, SEED + 4, templates=templates, enable=False)
    rng = random.Random(SEED + 5)
    # Trigger again in the cycle of a refusal, so that a handshake can meet cycle 3 of a refused order
    env.strategy.retry_at_once = True
    intended = {}
    faults = []
    every = list(layouts.values())
    sessions = list(layouts)
    few = sessions[:8]

    # Disabled until enabled
    orders = []
    for session in few:
        orders.append(queue_case(env, layouts[session], "pass_late", rng, intended))
        intended[id(orders[-1])] = ("disabled", g.DISABLED)

    # Meet the cycle-4 abort with a strategy decision, which applies, and follow it one cycle late, which is dropped
    meeting = []
    for cycle in (4, 5):
        fields = quantity_fields(layouts[few[0]], 0, PRICE_LOW, 1, (0, 1))
        meeting.append(env.order(few[0], 0, fields=fields, decision=COMMIT, decision_cycle=cycle))
        intended[id(meeting[-1])] = ("disabled", g.DISABLED)
    orders += meeting
    faults += await finish_phase(env, orders, "before enable")
    applied = [len(o.gate.decision_strobes) for o in meeting]
    env.log(f"strategy decisions in cycles 4 and 5 of a cycle-4 abort: {applied} applied")
    if applied != [1, 0]:
        faults.append(f"testbench: decisions in cycles 4 and 5 of a cycle-4 abort modelled as {applied} applied")
    await env.enable_gate()

    # Mixed cases, each session a different selection
    per_session = 5 if large else 2 + len(MIX)
    orders = []
    turn = [0]

    def pick(session):
        # Deal the cases round-robin, skipping those a session has no template for
        while True:
            name = MIX[turn[0] % len(MIX)]
            turn[0] += 1
            if NEEDS.get(name) is None or NEEDS[name] in templates(session):
                return name

    for round_index in range(per_session):
        if round_index < 2:
            cases = lambda session: ("pass_late", "pass_constant")[(session + round_index) % 2]  # noqa: E731
        else:
            cases = pick
        orders += await mix_round(env, layouts, rng, cases, intended)
    faults += await finish_phase(env, orders, "mixed cases")
    faults += check_intent(env, orders, intended)
    mixed = orders
    refused = {o.t0 for o in orders if o.refused}
    meets = [o for o in orders if o.t0 - 3 in refused]
    env.log(f"{len(meets)} handshakes in cycle 3 of a refused order")
    if not meets:
        faults.append("testbench: no handshake met cycle 3 of a refused order")

    # Position and credit limits close to the modelled exposure
    orders = []
    for session in few:
        layout = layouts[session]
        instrument = layout.ordinary[0]
        limits = env.gate.instrument(instrument)
        limits.buy_limit = env.gate.exposure(instrument, 0) + 250
        await env.gwrite(g.instr_address(instrument) + 0x18, limits.buy_limit)
    for quantity in (100, 100, 100):
        for session in few:
            layout = layouts[session]
            fields = quantity_fields(layout, 0, 1000, quantity, (0, 1))
            orders.append(env.order(session, 0, fields=fields, decision=COMMIT, decision_cycle=2))
            intended[id(orders[-1])] = ("position", g.PASS if quantity == 100 and len(orders) <= 2 * len(few)
                                        else g.POSITION)
    faults += await finish_phase(env, orders, "position limit")
    faults += check_intent(env, orders, intended)
    for session in few:
        instrument = layouts[session].ordinary[0]
        limits = env.gate.instrument(instrument)
        limits.buy_limit = LIMIT
        await env.gwrite(g.instr_address(instrument) + 0x18, LIMIT)
    orders = []
    for session in few:
        credit = env.gate.used(session) + 150000
        env.gate.session_limits(session).credit = credit
        await env.gwrite64(g.session_address(session), credit)
    for round_index in range(2):
        for session in few:
            fields = quantity_fields(layouts[session], 0, 1000, 100, (0, 1))
            orders.append(env.order(session, 0, fields=fields, decision=COMMIT, decision_cycle=3))
            intended[id(orders[-1])] = ("credit", g.PASS if round_index == 0 else g.CREDIT)
    faults += await finish_phase(env, orders, "credit")
    faults += check_intent(env, orders, intended)
    for session in few:
        env.gate.session_limits(session).credit = CREDIT
        await env.gwrite64(g.session_address(session), CREDIT)

    # Tokens run out with the refill stopped
    rated = sessions[:4]
    await env.cycles(800)
    for session in rated:
        await env.set_rate(session, 0)
        env.gate.exact_tokens[session] = (BURST, env.cycle)
    orders = []
    for index in range(BURST + 1):
        for session in rated:
            fields = quantity_fields(layouts[session], 0, 500, 10, (0, 1))
            orders.append(env.order(session, 0, fields=fields, decision=COMMIT, decision_cycle=2))
            intended[id(orders[-1])] = ("rate", g.PASS if index < BURST else g.RATE)
    faults += await finish_phase(env, orders, "rate")
    faults += check_intent(env, orders, intended)
    for session in rated:
        await env.set_rate(session, RATE_FULL)
        env.gate.exact_tokens.pop(session)
    await env.cycles(800)

    # Session kills, then the global kill, then neither
    killed = sessions[1::2]
    await env.set_session_kill(killed)
    orders = await mix_round(env, layouts, rng, "pass_late", intended)
    for order in orders:
        if order.session in killed:
            intended[id(order)] = ("killed", g.SESSION_KILLED)
    faults += await finish_phase(env, orders, "session kill")
    faults += check_intent(env, orders, intended)
    await env.set_control(kill=True)
    orders = [queue_case(env, layouts[s], "pass_late", rng, intended) for s in few]
    for order in orders:
        intended[id(order)] = ("killed", g.DISABLED)
    faults += await finish_phase(env, orders, "global kill")
    faults += check_intent(env, orders, intended)
    await env.set_control(kill=False)
    await env.set_session_kill(())
    orders = await mix_round(env, layouts, rng, "pass_constant", intended)
    faults += await finish_phase(env, orders, "kills cleared")
    faults += check_intent(env, orders, intended)

    # Check what reached the peer, the tables and the counters
    aborted = [o for o in env.orders if getattr(o, "gate", None) is not None and not o.gate.refused
               and o.gate.code != g.PASS]
    leaked = [o for o in aborted if o.final is not None and o.final.code == m.COMMITTED]
    cut = [o for o in aborted if o.frame is None or isinstance(o.frame, str) or o.frame.status != "aborted"]
    env.log(f"{len(env.orders)} orders, {len(aborted)} rejected or aborted by the gate; cases covered:"
            f" {sorted({intended[id(o)][0] for o in env.orders if id(o) in intended})}")
    for order in leaked:
        faults.append(f"order {order.session}/{order.template} t0 {order.t0} failed {g.VERDICT_NAMES[order.gate.code]}"
                      f" in the gate but was COMMITTED")
    for order in cut:
        faults.append(f"order {order.session}/{order.template} t0 {order.t0} failed in the gate but its frame"
                      f" did not end with tuser")
    covered = {o.gate.code for o in env.orders if getattr(o, "gate", None) is not None and o.gate.code is not None}
    missing = [g.VERDICT_NAMES[c] for c in range(g.VERDICT_CODES) if c not in covered]
    if missing:
        faults.append(f"testbench: verdicts never reached: {missing}")
    instruments = sorted({i for layout in every for i in layout.ordinary + (layout.wide,)})
    faults += await env.check_gate_registers(env.counters_from, instruments=instruments, sessions=sessions)
    events = await env.gread(g.REG_EVENTS)
    if events & g.EVENT_MISMATCH or not events & g.EVENT_REJECT or not events & g.EVENT_DECISION_DROP:
        faults.append(f"EVENTS {events:#x}: expected REJECT and DECISION_DROP set and MISMATCH clear")

    # Raise irq with the sticky REJECT bit, then clear the bit
    quiet_until = env.cycle
    await env.gwrite(g.REG_IRQ_ENABLE, g.EVENT_REJECT)
    await env.cycles(4)
    raised = int(dut.gate_irq.value)
    await env.gwrite(g.REG_EVENTS, g.EVENT_REJECT)
    await env.cycles(4)
    lowered = not int(dut.gate_irq.value)
    events_after = await env.gread(g.REG_EVENTS)
    env.log(f"irq {raised} with REJECT enabled, {int(not lowered)} after the clear; EVENTS {events_after:#x}")
    if not raised or not lowered or events_after & g.EVENT_REJECT \
            or events_after & ~g.EVENT_REJECT != events & ~g.EVENT_REJECT:
        faults.append(f"irq {raised} then {int(not lowered)} with REJECT enabled and cleared, EVENTS"
                      f" {events:#x} then {events_after:#x}")
    early = [c for c in env.irq_high if c <= quiet_until]
    if early:
        faults.append(f"gate irq high in cycle {early[0]} before IRQ_ENABLE was written")
    faults += env.unexpected_verdicts()
    env.log(f"mixed run checked with {len(faults)} faults; {len(mixed)} mixed-case orders")
    report(env, faults, "system_verdict_mix")


@cocotb.test()
async def loss_reorder_duplicate(dut):
    """Orders committed through the gate reach the peer byte-exact under 1% loss, reordering and duplication."""
    seed = SEED + 6
    rng = random.Random(seed)

    def peer(session):
        delayed = rng.random() < 0.5
        return PeerOptions(isn=rng.getrandbits(32), window=rng.choice((16384, 65535, 262144)),
                           scale=rng.choice((None, 0, 3)), ack_every=not delayed,
                           delack_cycles=rng.choice((300, 3000)) if delayed else 0)

    count = min(1 << len(dut.s_trig_session), 8)
    env, layouts = await setup(dut, seed, sessions=range(count), templates=(0, 1), peer=peer)
    await env.configure_timers(rto_min=50, rto_initial=50, rto_max=800, retry_limit=30, delack_time=50)
    for link in (env.peer.to_peer, env.peer.to_engine):
        link.loss = link.duplicate = link.reorder = 0.01

    # Lose the tenth order frame as well, so that at least one order is resent whatever the draw
    seen = []

    def lose_tenth(frame):
        segment = m.parse_frame(frame)
        if segment is None or not segment.payload:
            return False
        seen.append(segment.seq)
        return len(seen) == 10

    env.peer.to_peer.drop_if = lose_tenth
    orders = []
    total = 120
    for index in range(total):
        session = rng.randrange(count)
        template = rng.randrange(2)
        fields = quantity_fields(layouts[session], template, rng.randint(PRICE_LOW, 2000), rng.randint(1, 500),
                                 (rng.randint(0, 2), rng.randint(3, 5)))
        orders.append(env.order(session, template, fields=fields, decision=COMMIT,
                                decision_cycle=rng.randrange(5, 12), delay=rng.randrange(0, 300)))
        if index % 40 == 39:
            await env.wait_until(lambda: all(o.final is not None for o in orders), 300000, "orders", step=32)
            env.log(f"{index + 1} orders done at cycle {env.cycle}")
    await env.wait_until(lambda: all(o.final is not None for o in orders), 300000, "orders", step=32)
    for link in (env.peer.to_peer, env.peer.to_engine):
        link.loss = link.duplicate = link.reorder = 0.0
    faults = env.check_orders()
    env.expect_gate(orders)
    faults += env.compare_gate(orders)

    def all_acked():
        for session in layouts:
            conn = env.peer.connection(env.sessions[session].remote_port)
            if conn is None or conn.rcv_off < len(env.sessions[session].committed):
                return False
        return True

    await env.wait_until(all_acked, env.tick.cycles(5000), "the peer to receive every committed byte", step=256)
    await env.sleep(env.tick.cycles(1000))
    resent = 0
    for session in layouts:
        info = env.sessions[session]
        faults += env.check_stream(session, sm.max_payload(min(info.mss, info.peer.mss), 1518))
        resent += len(env.engine_segments(session, ("retransmit",)))
    lost = env.peer.to_peer.lost + env.peer.to_engine.lost
    committed = sum(1 for o in orders if o.final is not None and o.final.code == m.COMMITTED)
    env.log(f"{len(orders)} orders, {committed} committed, {lost} frames lost, {resent} segments resent")
    if committed != len(orders):
        faults.append(f"{len(orders) - committed} orders did not commit")
    if not resent:
        faults.append("no segment was resent")
    faults += await env.check_gate_registers(env.counters_from, sessions=list(layouts),
                                             instruments=sorted({i for l in layouts.values() for i in l.ordinary}))
    env.finish("system_loss", extra=faults, allowed=LOSS_WARNINGS)


# Pad-mode template with the price at the end of the message, for late rewrites
LATE_PRICE = 108
LATE_PAD = 112
LATE_TEMPLATE = 6


async def install_late_template(env, layout, rng):
    body = bytearray(message(rng, zero=(80, LATE_PRICE), words={QUANTITY: 40}))
    body[LATE_PAD - m.HEADER_BYTES:LATE_PAD - m.HEADER_BYTES + 2] = bytes(2)
    await env.write_template(layout.session, LATE_TEMPLATE, bytes(body), pad_mode=1, pad_offset=LATE_PAD)
    descriptor = g.Descriptor(valid=True, instrument=layout.ordinary[0], side=0, price_offset=LATE_PRICE,
                              quantity_offset=QUANTITY, quantity_constant=True, quantity_word=40)
    await env.set_descriptor(layout.session, LATE_TEMPLATE, descriptor)


@cocotb.test()
async def late_commit(dut):
    """Price rewrites hold the commit for a new verdict: in time up to the last beat, else FORCED_UNDECIDED."""
    env, layouts = await setup(dut, SEED + 7, sessions=(0,), templates=(0,), pacing=False)
    rng = random.Random(SEED + 8)
    layout = layouts[0]
    await install_late_template(env, layout, rng)
    instrument = layout.ordinary[0]
    faults = []
    orders = []
    last_load = 2 + beats_of(MESSAGE) - 1
    # Each rewrite comes before the commit it holds is forwarded, so the chain keeps it held
    cases = [[], [(10, 2000)], [(9, 2000)], [(9, None)], [(9, 1100), (16, 1200), (22, 3000)],
             [(9, 1100), (16, 1200), (23, 3000)], [(9, 1100), (16, 1200), (24, 3000)],
             [(9, 1100), (17, 1200), (25, 3000)], [(9, 1100), (16, 1200), (23, PRICE_LOW - 1)],
             [(9, 1100), (16, 1200), (24, PRICE_HIGH + 1)]]
    for rewrites in cases:
        await env.cycles(40)
        order = env.order(0, LATE_TEMPLATE, fields=[Field(LATE_PRICE, 1000, cycle=2)], decision=COMMIT,
                          decision_cycle=4)
        await env.wait_for(lambda: order.t0 is not None, 1000, "handshake")
        for cycle, price in rewrites:
            if price is None:
                env.raw_field(order.t0 + cycle, 80, 0x5A5A5A5A)
            else:
                env.raw_field(order.t0 + cycle, LATE_PRICE, price)
        await env.wait_order(order)
        orders.append(order)
        env.log(f"rewrites {rewrites}: {[str(r) for r in order.results]}")
    await env.drain()
    faults += env.check_orders(orders)
    env.expect_gate(orders)
    faults += env.compare_gate(orders)
    for rewrites, order in zip(cases, orders):
        expected = order.gate
        in_time = expected.cycle is not None and expected.cycle <= order.t0 + last_load
        want = ([m.COMMITTED] if expected.kind == COMMIT else [m.ABORTED]) if in_time \
            else [m.FORCED_UNDECIDED, m.ABORTED]
        got = [r.code for r in order.results]
        env.log(f"rewrites {rewrites}: gate {expected.kind} in cycle"
                f" {None if expected.cycle is None else expected.cycle - order.t0}"
                f" ({g.VERDICT_NAMES[expected.code]}), last beat loaded in cycle {last_load}, engine {got}")
        if got != want:
            faults.append(f"rewrites {rewrites}: results {got}, expected {want}")
    undone = [o for o in orders if o.gate.forwarded_commit and o.final.code != m.COMMITTED]
    late = [o for o in orders if o.gate.cycle > o.t0 + last_load]
    if len(undone) < 2 or len(late) < 3:
        faults.append(f"testbench: {len(late)} decisions came late and {len(undone)} commits were undone")
    faults += await env.check_gate_registers(env.counters_from, instruments=(instrument,), sessions=(0,))
    events = await env.gread(g.REG_EVENTS)
    if events & g.EVENT_MISMATCH:
        faults.append(f"EVENTS {events:#x}: MISMATCH set by a late commit")
    report(env, faults, "system_late_commit")


class HeldLastBeat:
    """MAC ready that holds the beat first valid in a chosen cycle for a number of extra cycles."""

    def __init__(self, env):
        self.env = env
        self.ready = env.mac.ready
        self.first = None
        self.extra = 0
        env.mac.ready = self

    def __call__(self, cycle):
        ready = self.ready(cycle)
        if self.first is not None and self.first <= cycle < self.first + self.extra:
            ready = False
        self.env.mac.tready = ready
        return ready


@cocotb.test()
async def undo_meets_verdict(dut):
    """The next order's position check sees the undo of a late commit only from 5 cycles before its verdict."""
    env, layouts = await setup(dut, SEED + 16, sessions=(0,), templates=(0,), pacing=False)
    rng = random.Random(SEED + 17)
    layout = layouts[0]
    await install_late_template(env, layout, rng)
    held = HeldLastBeat(env)
    instrument = layout.ordinary[0]
    faults = []
    pairs = []
    for extra in range(6):
        await env.cycles(60)

        # Leave room for one order of 40 on the buy side
        limits = env.gate.instrument(instrument)
        limits.buy_limit = env.gate.exposure(instrument, 0) + 40
        await env.gwrite(g.instr_address(instrument) + 0x18, limits.buy_limit)

        # Hold the last beat of a commit forwarded after it was loaded, so that its undo comes later
        late = env.order(0, LATE_TEMPLATE, fields=[Field(LATE_PRICE, 1000, cycle=2)], decision=COMMIT,
                         decision_cycle=4)
        late.later_fields = [(9, LATE_PRICE, 1100), (16, LATE_PRICE, 1200), (24, LATE_PRICE, 1300)]
        follower = env.order(0, 0, fields=quantity_fields(layout, 0, 1000, 40, (0, 1)), decision=COMMIT,
                             decision_cycle=2)
        await env.wait_for(lambda: late.t0 is not None, 1000, "handshake")
        held.first, held.extra = late.t0 + 3 + beats_of(MESSAGE) - 1, extra
        await env.wait_order(follower)
        await env.drain()
        held.first = None
        env.expect_gate([late, follower])
        pairs.append((extra, late, follower))
    faults += env.check_orders()
    faults += env.compare_gate([o for _, late, follower in pairs for o in (late, follower)])
    outcomes = set()
    for extra, late, follower in pairs:
        undo = [u.cycle for u in env.gate.updates if u.kind == "undo" and u.cycle > late.t0]
        env.log(f"last beat held {extra} cycles: late commit t0 {late.t0}, results"
                f" {[(r.code, r.cycle - late.t0) for r in late.results]}, undo in cycle"
                f" {undo[0] - late.t0 if undo else None}; next order in cycle {follower.t0 - late.t0}, verdict"
                f" in {follower.gate.verdict_cycle - late.t0}: {g.VERDICT_NAMES[follower.gate.code]}")
        outcomes.add(follower.gate.code)
        if [r.code for r in late.results] != [m.FORCED_UNDECIDED, m.ABORTED]:
            faults.append(f"late commit t0 {late.t0} gave {[r.code for r in late.results]}")
    if outcomes != {g.PASS, g.POSITION}:
        faults.append(f"testbench: the sweep gave only {[g.VERDICT_NAMES[c] for c in outcomes]}")
    faults += await env.check_gate_registers(env.counters_from, instruments=(instrument,), sessions=(0,))
    report(env, faults, "system_undo_meets_verdict")


KILL_WRITES = {"kill": (g.REG_CONTROL, g.CONTROL_ENABLE | g.CONTROL_KILL, dict(kill=True)),
               "disable": (g.REG_CONTROL, 0, dict(enable=False)),
               "pulse": (g.REG_CONTROL, g.CONTROL_ENABLE | g.CONTROL_KILL, dict(kill=True))}


@cocotb.test()
async def kill_while_held(dut):
    """A kill or disable held in cycle t - 1 stops a commit still held in cycle t, whatever the verdict."""
    env, layouts = await setup(dut, SEED + 13, sessions=(0, 1), templates=(0,), pacing=False)
    rng = random.Random(SEED + 14)
    for layout in layouts.values():
        await install_late_template(env, layout, rng)
    faults = []
    orders = []

    # Rewrites in cycles 9 and 16 hold a commit of cycle 4 to cycle 24, so a kill held from cycle 23 is the
    # last to stop it. A write presented in cycle p has its handshake in p + 1 and is held from p + 2.
    # Each case: what is written, the cycle it is presented in, the strategy's commit cycle, the intended code.
    cases = [("kill", 5, 10, g.DISABLED), ("kill", 7, 4, g.DISABLED), ("kill", 14, 4, g.DISABLED),
             ("kill", 21, 4, g.DISABLED), ("kill", 22, 4, g.PASS), ("session", 14, 4, g.SESSION_KILLED),
             ("session", 21, 4, g.SESSION_KILLED), ("session", 22, 4, g.PASS), ("disable", 14, 4, g.DISABLED),
             ("disable", 21, 4, g.DISABLED), ("disable", 22, 4, g.PASS), ("pulse", 6, 13, g.PASS),
             ("pulse", 6, 14, g.DISABLED), ("pulse", 6, 18, g.DISABLED), ("pulse", 6, 19, g.PASS)]
    for what, cycle, commit, intended in cases:
        await env.cycles(40)
        session = 1 if what == "session" else 0
        order = env.order(session, LATE_TEMPLATE, fields=[Field(LATE_PRICE, 1000, cycle=2)], decision=COMMIT,
                          decision_cycle=commit)
        await env.wait_for(lambda: order.t0 is not None, 1000, "handshake")

        # Hold the commit with rewrites, except for a kill pulse, which the evaluations alone see
        if what != "pulse":
            env.raw_field(order.t0 + 9, LATE_PRICE, 1500)
            env.raw_field(order.t0 + 16, LATE_PRICE, 1600)
        if what == "session":
            address, value, bits = g.REG_SESSION_KILL_LO, 1 << session, dict(session_kill=(session,))
        else:
            address, value, bits = KILL_WRITES[what]
        writes = []
        env.at_cycle(order.t0 + cycle, lambda c: writes.append(env.raw_access("s_gaxil", "write", address, value)))

        # Clear a pulse five cycles later
        if what == "pulse":
            env.at_cycle(order.t0 + cycle + 5,
                         lambda c: writes.append(env.raw_access("s_gaxil", "write", g.REG_CONTROL, g.CONTROL_ENABLE)))
        await env.wait_order(order)
        await env.wait_for(lambda: len(writes) == (2 if what == "pulse" else 1), 100, "the kill writes")
        for write in writes:
            await write.done.wait()
            if write.response != 0:
                faults.append(f"{what} write answered {write.response}")
        env.gate.set_control(writes[0].address_cycle + 1, **bits)
        if what == "pulse":
            if writes[0].response_cycle >= writes[1].start:
                faults.append(f"testbench: the pulse clear started in cycle {writes[1].start - order.t0}, before"
                              f" the kill's response")
            env.gate.set_control(writes[1].address_cycle + 1, kill=False)
        orders.append(order)
        held = [w.address_cycle + 1 - order.t0 for w in writes]
        env.log(f"{what} presented in cycle {cycle}, held from cycle {held}, commit in cycle {commit}: results"
                f" {[str(r) for r in order.results]}")
        await env.drain()
        env.expect_gate([order])
        await env.set_control(enable=True, kill=False)
        await env.set_session_kill(())
    faults += env.check_orders(orders)
    faults += env.compare_gate(orders)
    for (what, cycle, commit, intended), order in zip(cases, orders):
        expected = order.gate
        env.log(f"{what} presented in cycle {cycle}, commit in {commit}: gate {expected.kind} in cycle"
                f" {expected.cycle - order.t0} ({g.VERDICT_NAMES[expected.code]}), engine"
                f" {[r.code for r in order.results]}")
        if expected.code != intended:
            faults.append(f"testbench: {what} presented in cycle {cycle} with the commit in {commit} was meant to"
                          f" end {g.VERDICT_NAMES[intended]}, the model gives {g.VERDICT_NAMES[expected.code]}")
        want = [m.COMMITTED] if expected.code == g.PASS else [m.ABORTED]
        if [r.code for r in order.results] != want:
            faults.append(f"{what} in cycle {cycle}: results {[r.code for r in order.results]}, expected {want}")
    faults += await env.check_gate_registers(env.counters_from, instruments=(layouts[0].ordinary[0],),
                                             sessions=(0, 1))
    report(env, faults, "system_kill_while_held")


# Pad-mode templates with the price in a chosen beat: (price offset, message length, pad offset)
DEADLINE_TEMPLATES = ((60, 64, 66), (97, 100, 102), (150, 160, 154), (203, 200, 208), (293, 256, 298))
DEADLINE_QUANTITY_OFFSET = 56
DEADLINE_QUANTITY = 25


async def install_deadline_templates(env, layout, rng):
    for template, (offset, length, pad) in enumerate(DEADLINE_TEMPLATES):
        body = bytearray(rng.randrange(256) for _ in range(length))
        for start, size in ((offset, 4), (pad, 2)):
            body[start - m.HEADER_BYTES:start - m.HEADER_BYTES + size] = bytes(size)
        quantity = DEADLINE_QUANTITY_OFFSET - m.HEADER_BYTES
        body[quantity:quantity + 4] = DEADLINE_QUANTITY.to_bytes(4, "little")
        await env.write_template(layout.session, template, bytes(body), pad_mode=1, pad_offset=pad)
        descriptor = g.Descriptor(valid=True, instrument=layout.ordinary[0], side=0, price_offset=offset,
                                  quantity_offset=DEADLINE_QUANTITY_OFFSET, quantity_constant=True,
                                  quantity_word=DEADLINE_QUANTITY)
        await env.set_descriptor(layout.session, template, descriptor)


async def read_exposure(env, instrument, session):
    return await env.gread64(g.exposure_address(instrument, 0)), await env.gread64(g.session_address(session) + 0x14)


@cocotb.test()
async def field_deadline(dut):
    """A checked price is accepted up to cycle floor(B / 4) - 2 through the gate, and a cycle later is forced out."""
    env, layouts = await setup(dut, SEED + 18, sessions=(0,), templates=(), pacing=False)
    rng = random.Random(SEED + 19)
    layout = layouts[0]
    await install_deadline_templates(env, layout, rng)
    instrument = layout.ordinary[0]
    faults = []
    runs = []

    # Present the price in the deadline cycle and one cycle later, with the commit 0 or 7 cycles after it
    for template, (offset, length, pad) in enumerate(DEADLINE_TEMPLATES):
        deadline = offset // 4 - 2
        last_load = 2 + beats_of(length) - 1
        if deadline + 8 > last_load:
            faults.append(f"testbench: template {template} loads its last beat in cycle {last_load}, before the"
                          f" forwarded commit in cycle {deadline + 8}")
        for delay in (0, 7):
            for late in (0, 1):
                await env.cycles(40)
                before = await read_exposure(env, instrument, 0)
                cycle = deadline + late
                price = rng.randint(PRICE_LOW, PRICE_HIGH // 20)
                order = await env.send_order(0, template, fields=[Field(offset, price, cycle=cycle)],
                                             decision=COMMIT, decision_cycle=cycle + delay)
                await env.cycles(24)
                after = await read_exposure(env, instrument, 0)
                runs.append((offset, length, deadline, last_load, late, delay, price, order, before, after))
                env.log(f"B {offset}: price in cycle {cycle}, commit in cycle {cycle + delay}:"
                        f" {[str(r) for r in order.results]}")
    await env.drain()
    orders = [run[7] for run in runs]
    faults += env.check_orders(orders)
    env.expect_gate(orders)
    faults += env.compare_gate(orders)

    # Check each order against the deadline rule on an idle line
    env.assign_engine_decisions()
    accepted_cycles = {}
    forced_cycles = {}
    for offset, length, deadline, last_load, late, delay, price, order, before, after in runs:
        cycle = deadline + late
        name = f"B {offset} price in cycle {cycle} commit in {cycle + delay}"
        frame = order.frame
        sent = frame is not None and not isinstance(frame, str)
        got = [r.code for r in order.results]
        first = frame.first_valid[0] - order.t0 if sent else None
        h = env.h_at(order, order.t0 + cycle)
        if first != 3 or h != cycle - 3:
            faults.append(f"{name}: first beat in cycle {first} and h {h} at the field, the line was not idle")
        seen = env.engine_decision(order)
        due = max(cycle + delay + 1, cycle + 8, g.FIRST_VERDICT + 1)
        if seen is None or seen != (COMMIT, order.t0 + due):
            faults.append(f"{name}: engine took {seen and (seen[0], seen[1] - order.t0)}, expected the commit in"
                          f" cycle {due}")
        if order.gate.code != g.PASS:
            faults.append(f"testbench: {name} models {g.VERDICT_NAMES[order.gate.code]}, built to pass")
        change = (after[0] - before[0], after[1] - before[1])
        if late:
            want = [m.FORCED_DEADLINE, m.ABORTED]
            lasting = (0, 0)
            shaped = sent and frame.status == ABORTED_FRAME
            if got == want:
                forced_cycles.setdefault(offset, set()).add(cycle)
        else:
            want = [m.COMMITTED]
            lasting = (DEADLINE_QUANTITY, price * DEADLINE_QUANTITY)
            shaped = sent and frame.status == OK and frame.beats == beats_of(length)
            if got == want:
                accepted_cycles.setdefault(offset, set()).add(cycle)
        if got != want:
            faults.append(f"{name}: results {got}, expected {want}")
        if not shaped:
            faults.append(f"{name}: frame {getattr(frame, 'beats', frame)} beats, status"
                          f" {getattr(frame, 'status', None)}, expected {'tuser' if late else 'complete'}")
        if change != lasting:
            faults.append(f"{name}: exposure and used notional changed by {change}, expected {lasting}")
        env.log(f"{name}: first beat in cycle {first}, h {h}, commit forwarded in cycle"
                f" {seen and seen[1] - order.t0}, last beat loaded in cycle {last_load}, results {got},"
                f" exposure change {change}")

    # Report the measured deadlines
    measured = {}
    for offset, length, pad in DEADLINE_TEMPLATES:
        accepted = accepted_cycles.get(offset, set())
        forced = forced_cycles.get(offset, set())
        last = max(accepted) if len(accepted) == 1 and len(forced) == 1 and max(accepted) + 1 == min(forced) \
            else None
        measured[offset] = last
        env.log(f"B {offset} (beat {offset // 4}, pad at {pad}, {beats_of(length)} beats): accepted in cycles"
                f" {sorted(accepted)}, FORCED_DEADLINE in cycles {sorted(forced)}, measured deadline cycle {last},"
                f" specified {offset // 4 - 2}")
        if last != offset // 4 - 2:
            faults.append(f"B {offset}: measured deadline cycle {last}, specified {offset // 4 - 2}")
    env.log(f"measured late-field deadline cycles by byte offset: {measured}")

    # Expect one undo per forced order, because the gate forwarded every commit
    forced_count = sum(1 for run in runs if run[4])
    undos = await env.gread(g.REG_UNDOS)
    if undos != forced_count:
        faults.append(f"UNDOS reads {undos}, expected {forced_count}")
    faults += await env.check_gate_registers(env.counters_from, instruments=(instrument,), sessions=(0,))
    faults += env.unexpected_verdicts()
    report(env, faults, "system_field_deadline")


@cocotb.test()
async def random_mix(dut):
    """Random cases, price rewrite chains and strategy decisions under MAC backpressure on every side."""
    seed = SEED + 15
    large = len(dut.s_trig_session) == 6
    env, layouts = await setup(dut, seed, sessions=range(8) if large else None, templates=(0, 1, 2, 3, 4, 5),
                               mac_backpressure=0.2)
    rng = random.Random(seed + 1)
    for layout in layouts.values():
        await install_late_template(env, layout, rng)
    env.strategy.retry_at_once = True
    orders = []
    names = list(MIX) + ["pass_late", "pass_constant", "rewrite_chain", "rewrite_chain", "rewrite_chain"]
    for index in range(160):
        session = rng.choice(list(layouts))
        layout = layouts[session]
        name = rng.choice(names)
        if name == "rewrite_chain":
            decide = rng.randint(1, 8)
            order = env.order(session, LATE_TEMPLATE, fields=[Field(LATE_PRICE, rng.randint(PRICE_LOW, 5000), cycle=1)],
                              decision=rng.choice((COMMIT, COMMIT, COMMIT, ABORT)), decision_cycle=decide,
                              delay=rng.randint(0, 30))
            cycle = decide + rng.randint(1, 9)
            later = []
            for _ in range(rng.randint(1, 3)):
                price = rng.randint(PRICE_LOW, 5000) if rng.random() < 0.8 else rng.choice((0, PRICE_HIGH + 1))
                later.append((cycle, LATE_PRICE, price))
                cycle += rng.randint(3, 9)
            # Fields after the decision, presented while the order is the newest one
            order.later_fields = later
        else:
            order = queue_case(env, layout, name, rng, {}, delay=rng.randint(0, 30))
        orders.append(order)
    await env.drain(timeout=400000)
    faults = env.check_orders(orders)
    env.expect_gate(orders)
    faults += env.compare_gate(orders)
    codes = {}
    for order in orders:
        key = "REFUSED" if order.gate.refused else g.VERDICT_NAMES[order.gate.code]
        codes[key] = codes.get(key, 0) + 1
    undone = sum(1 for o in orders if o.gate.forwarded_commit and o.final.code != m.COMMITTED)
    env.log(f"{len(orders)} orders, verdicts {codes}, {undone} forwarded commits undone")
    leaked = [o for o in orders if not o.gate.refused and o.gate.code != g.PASS and o.final.code == m.COMMITTED]
    faults += [f"order {o.session}/{o.template} t0 {o.t0} failed {g.VERDICT_NAMES[o.gate.code]} but was COMMITTED"
               for o in leaked]
    instruments = sorted({i for layout in layouts.values() for i in layout.ordinary + (layout.wide,)})
    faults += await env.check_gate_registers(env.counters_from, instruments=instruments, sessions=list(layouts))
    events = await env.gread(g.REG_EVENTS)
    if events & g.EVENT_MISMATCH:
        faults.append(f"EVENTS {events:#x}: MISMATCH set")
    faults += env.unexpected_verdicts()
    report(env, faults, "system_random_mix")


def first_cycle_accesses(env, which, log, field=None):
    """Present a transfer on every strategy and register port in the first cycle after a reset ends.

    Queue the trigger and the receive frame before the reset ends, because both wait while it lasts.
    """
    def action(cycle):
        log["cycle"] = cycle
        log["engine"] = env.raw_access("s_axil", "read", m.REG_ID)
        log["gate"] = env.raw_access("s_gaxil", "read", g.REG_ID)
        env.strobe_now(cycle, field=field, decision=COMMIT)
        env.log(f"first cycle after the {which} reset: {cycle}")
    env.at_first_cycle(which, action)


def check_first_cycle(env, which, log, engine_reset):
    """The port in reset takes nothing in the first cycle after it, and the other port works as usual."""
    faults = []
    first = log["cycle"]
    for name, access, in_reset, value in (("engine", log["engine"], engine_reset, m.ID_VALUE),
                                           ("gate", log["gate"], not engine_reset, g.ID_VALUE)):
        env.log(f"{which} reset: {name} ID read presented in cycle {access.start}, AR taken in"
                f" {access.address_cycle}, R in {access.response_cycle}, data {access.read_data:#x}")
        if access.start != first:
            faults.append(f"{which} reset: {name} read presented in cycle {access.start}, not {first}")
        if in_reset and access.address_cycle <= first:
            faults.append(f"{which} reset: {name} AR taken in the first cycle after its reset")
        if access.response != 0 or access.read_data != value:
            faults.append(f"{which} reset: {name} ID read {access.read_data:#x} ({access.response})")
    frame = log.get("rx")
    if frame is not None:
        env.log(f"{which} reset: receive frame presented from cycle {frame.start_cycle}, last beat in"
                f" {frame.end_cycle}")
        if frame.start_cycle != first:
            faults.append(f"{which} reset: receive frame presented from cycle {frame.start_cycle}, not {first}")
    return faults


async def read_times(env, address):
    """Read a gate register; returns (cycle before the read, value, cycle after it)."""
    before = env.cycle
    value = await env.gread(address)
    return before, value, env.cycle


@cocotb.test()
async def gate_reset_in_traffic(dut):
    """A gate reset with an order open: the drain ends it, SETTLED gates the enable, and traffic resumes."""
    env, layouts = await setup(dut, SEED + 9, sessions=(0, 1), templates=(0, 1))
    rng = random.Random(SEED + 10)
    faults = []
    orders = [queue_case(env, layouts[i % 2], "pass_late", rng, {}) for i in range(6)]
    await env.drain()

    # Reset the gate while an order waits for its held commit
    held = env.order(0, 0, fields=quantity_fields(layouts[0], 0, 500, 10, (0, 1)), decision=COMMIT,
                     decision_cycle=2)
    await env.wait_for(lambda: held.t0 is not None and env.cycle >= held.t0 + 5, 1000, "the held order")
    log = {}
    first_cycle_accesses(env, "gate", log, field=(100, 0x01020304))
    after = env.order(1, 0, fields=quantity_fields(layouts[1], 0, 500, 10, (0, 1)), decision=COMMIT,
                      decision_cycle=2)
    conn = env.peer.connection(env.sessions[0].remote_port)
    env.at_last_reset_cycle(lambda cycle: log.update(rx=env.rx.send(env.peer.frame(conn, m.ACK) + bytes(6), gap=0)))
    env.record_ready = True
    earlier = list(env.strategy.handshakes)
    window = await env.gate_reset(6)
    env.expect_gate(earlier)
    env.gate.reset()
    env.settled_from = None
    first = log["cycle"]
    env.counters_from = first
    env.log(f"gate reset in cycles {window.first} to {first - 1}, order open since {held.t0}")
    await env.wait_for(lambda: held.final is not None and after.final is not None, 5000, "the orders")

    # Check the drain: an abort in every cycle with the ready low, until it is first high
    drain_end = next(c for c in sorted(env.ready_log) if c >= first and env.ready_log[c])
    want = [c for c in range(first, drain_end) if not env.ready_log[c]]
    seen = [c for c, kind in env.forwarded if first <= c <= drain_end]
    env.log(f"drain from cycle {first} to {drain_end}: decisions {seen} forwarded, ready low in {want}")
    if seen != want or any(kind != ABORT for c, kind in env.forwarded if first <= c <= drain_end):
        faults.append(f"drain forwarded decisions in cycles {seen}, expected aborts in {want}")
    if [c for c, _ in env.forwarded if window.first <= c < first]:
        faults.append("a decision was forwarded during the gate reset")
    env.assign_engine_decisions()
    side = env.engine_decision(held)
    if side is None or side != (ABORT, first):
        faults.append(f"held order took {side} on the engine side, expected the drain abort in cycle {first}")
    if held.final is None or held.final.code != m.ABORTED:
        faults.append(f"held order ended {held.final}, expected ABORTED")
    faults += check_first_cycle(env, "gate", log, engine_reset=False)

    # Write the valid and enable bits again before SETTLED; an order is still DISABLED
    status = await env.gate_status()
    for session, layout in layouts.items():
        for template in (0, 1):
            await env.set_descriptor_valid(session, template, True)
    for index in sorted({i for layout in layouts.values() for i in layout.ordinary}):
        await env.set_instrument_enable(index, True)
    await env.set_control(enable=True)
    early = queue_case(env, layouts[0], "pass_late", rng, {})
    await env.wait_order(early)
    enabled_early = await env.gate_status()

    # Poll for SETTLED
    quiet_from = max(drain_end, first + 2 * env.instruments, early.t0 + 1)
    due = quiet_from + g.SETTLE_TIME_RESET
    unsettled = None
    while True:
        before, value, end = await read_times(env, g.REG_STATUS)
        if value & g.STATUS_SETTLED:
            break
        unsettled = before
        if env.cycle > due + 2000:
            break
    env.log(f"STATUS {status:#x} after the reset, {enabled_early:#x} with the enable written; SETTLED read from"
            f" cycle {before} to {end}, the last unsettled read from {unsettled}; expected in cycle {due}")
    if not value & g.STATUS_SETTLED:
        faults.append(f"gate not SETTLED by cycle {env.cycle}, expected from cycle {due}")
    elif end < due - 8 or (unsettled is not None and unsettled + 1 > due + 8):
        faults.append(f"SETTLED seen between cycles {unsettled} and {end}, expected in cycle {due}")
    if status & g.STATUS_SETTLED or enabled_early & (g.STATUS_SETTLED | g.STATUS_ENABLED):
        faults.append(f"STATUS {status:#x} and {enabled_early:#x} before SETTLED")
    env.settled_from = due
    if not (await env.gate_status()) & g.STATUS_ENABLED:
        faults.append("STATUS enabled clear once SETTLED with the enable written")

    # Check what the reset kept and cleared
    instrument = layouts[0].ordinary[0]
    for address, want_value, name in (
            (g.REG_SETTLE_TIME, g.SETTLE_TIME_RESET, "SETTLE_TIME"),
            (g.REG_TICK_INCREMENT, g.TICK_INCREMENT_RESET, "TICK_INCREMENT"),
            (g.REG_TICK_MODULUS, g.TICK_MODULUS_RESET, "TICK_MODULUS"),
            (g.REG_SESSION_KILL_LO, 0, "SESSION_KILL_LO"),
            (g.desc_address(0, 1) + 4, layouts[0].descriptors[1].price_word, "DESC_PRICE_WORD"),
            (g.instr_address(instrument) + 4, MAX_QUANTITY, "INSTR_MAX_QUANTITY"),
            (g.session_address(0) + 8, RATE_FULL, "SESSION_RATE"),
            (g.session_address(0) + 12, BURST, "SESSION_BURST"),
            (g.exposure_address(instrument, 0), 0, "EXPOSURE")):
        value = await env.gread(address)
        if value != want_value:
            faults.append(f"{name} reads {value:#x} after the gate reset, expected {want_value:#x}")

    # Resume
    await env.cycles(800)
    resumed = [queue_case(env, layouts[i % 2], ("pass_late", "pass_constant")[i % 2], rng, {}) for i in range(8)]
    await env.drain()
    faults += env.check_orders()
    env.expect_gate()
    faults += env.compare_gate(orders + resumed + [after, early])
    for order in (after, early):
        if getattr(order, "gate", None) is None:
            faults.append(f"order t0 {order.t0} after the reset was not modelled; resets {env.resets}")
        elif order.gate.code != g.DISABLED:
            faults.append(f"order t0 {order.t0} after the reset modelled {order.gate.code}, expected DISABLED")
    faults += await env.check_gate_registers(first, instruments=(instrument,), sessions=(0, 1))
    faults += env.unexpected_verdicts()
    report(env, faults, "system_gate_reset")


@cocotb.test()
async def engine_reset_in_traffic(dut):
    """An engine reset in traffic: the gate drops its records, keeps the exposure and serves the reopened engine."""
    env, layouts = await setup(dut, SEED + 11, sessions=(0, 1), templates=(0, 1))
    rng = random.Random(SEED + 12)
    faults = []
    before = [queue_case(env, layouts[i % 2], "pass_late", rng, {}) for i in range(6)]
    await env.drain()

    # Reset the engine while one order streams and the next waits for its held commit
    streaming = env.order(0, 0, fields=quantity_fields(layouts[0], 0, 700, 20, (0, 1)), decision=COMMIT,
                          decision_cycle=2)
    held = env.order(1, 0, fields=quantity_fields(layouts[1], 0, 800, 30, (0, 1)), decision=COMMIT,
                     decision_cycle=2)
    await env.wait_for(lambda: held.t0 is not None and env.cycle >= held.t0 + 5, 2000, "the held order")
    log = {}
    first_cycle_accesses(env, "engine", log, field=(60, 0x11223344))
    late = env.order(0, 0, decision=COMMIT, decision_cycle=1)
    conn = env.peer.connection(env.sessions[0].remote_port)
    log["rx"] = env.rx.send(env.peer.frame(conn, m.ACK) + bytes(6), gap=0)
    reset_start = env.cycle + 1
    env.override(reset_start + 2, decision=COMMIT)
    lost = await env.engine_reset(6)
    first = log["cycle"]
    env.log(f"engine reset from cycle {reset_start} to {first - 1}: orders ended"
            f" {[(o.session, o.template, o.t0) for o in lost]}")
    await env.wait_for(lambda: late.final is not None, 2000, "the first order after the reset")
    late.checked = True
    if [r.code for r in late.results] != [m.REFUSED_STATE] or late.final.cycle != late.t0 + 3:
        faults.append(f"first order after the engine reset gave {[str(r) for r in late.results]},"
                      f" expected REFUSED_STATE in cycle 3")
    if late.t0 != first + 1:
        faults.append(f"trigger presented from cycle {first} taken in cycle {late.t0}, expected {first + 1}")
    faults += check_first_cycle(env, "engine", log, engine_reset=True)
    if [c for c, _ in env.forwarded if reset_start <= c < first]:
        faults.append("a decision was forwarded during the engine reset")
    events = await env.gread(g.REG_EVENTS)
    if not events & g.EVENT_ENGINE_RESET or events & g.EVENT_MISMATCH:
        faults.append(f"EVENTS {events:#x}: expected ENGINE_RESET set and MISMATCH clear")

    # Check the old connections, then reopen on fresh ports and trade again
    await env.cycles(100)
    faults += env.check_orders()
    faults += env.check_peer()
    for session in layouts:
        env.peer._close(env.peer.connection(env.sessions[session].remote_port))
    await env.configure()
    for session in layouts:
        await env.open_session(session, peer_options=PeerOptions(isn=rng.getrandbits(32)),
                               remote_port=9100 + session, local_port=41000 + session)
        for template in (0, 1):
            await env.write_template(session, template, env.templates[(session, template)][:MESSAGE])
    after = [queue_case(env, layouts[i % 2], ("pass_late", "pass_constant")[i % 2], rng, {}) for i in range(8)]
    await env.drain()
    faults += env.check_orders()
    env.expect_gate()
    faults += env.compare_gate(before + lost + after + [late])
    kept = [o for o in lost if getattr(o, "gate", None) is not None and o.gate.forwarded_commit]
    cut = [o for o in lost if getattr(getattr(o, "gate", None), "cut", None)]
    env.log(f"exposure kept for {len(kept)} orders ended after their commit, {len(cut)} orders dropped open")
    if not kept or not cut:
        faults.append(f"testbench: the engine reset met {len(kept)} committed and {len(cut)} open orders")
    instruments = sorted({i for layout in layouts.values() for i in layout.ordinary})
    faults += await env.check_gate_registers(env.counters_from, instruments=instruments, sessions=(0, 1))
    faults += env.unexpected_verdicts()
    report(env, faults, "system_engine_reset")


# Runner

BUILDS = {"large": dict(SESSION_WIDTH=6, TEMPLATE_WIDTH=5, RING_WIDTH=13, INSTRUMENT_WIDTH=8),
          "small": dict(SESSION_WIDTH=2, TEMPLATE_WIDTH=3, RING_WIDTH=12, INSTRUMENT_WIDTH=4)}
TESTS = ("line_rate", "trigger_latency", "verdict_mix", "loss_reorder_duplicate", "late_commit",
         "undo_meets_verdict", "kill_while_held", "field_deadline", "random_mix", "gate_reset_in_traffic",
         "engine_reset_in_traffic")
# Runs of over two minutes that make test-long takes instead of make test, by build
LONG = {"loss_reorder_duplicate": {"large"}}


def system_sources():
    from sim import DV, file_list
    sources = []
    for name in ("coa_toe", "coa_risk_gate"):
        for path in file_list(name):
            if path not in sources:
                sources.append(path)
    models = sorted((DV / "models").glob("*.v"))
    checkers = sorted((DV / "checkers").glob("*.sv"))
    return sources + models + checkers + [HERE / "coa_risk_system.v"]


@pytest.mark.parametrize("size, name", [pytest.param(size, name, id=f"{size}-{name}",
                                                     marks=[pytest.mark.long] if size in LONG.get(name, ()) else [])
                                        for name in TESTS for size in ("large", "small")])
def test_system_runner(size, name):
    from sim import BUILD, run
    parameters = BUILDS[size]
    pcap_dir = BUILD / f"system_{size}" / "pcap"
    pcap_dir.mkdir(parents=True, exist_ok=True)
    run(
        top="coa_risk_system",
        sources=system_sources(),
        test_module="test_system",
        build_name=f"system_{size}",
        parameters=parameters,
        test_dir=HERE,
        testcase=name,
        test_filter=rf"^test_system\.{name}$",
        extra_env={
            "COA_RING_WIDTH": str(parameters["RING_WIDTH"]),
            "COA_INSTRUMENT_WIDTH": str(parameters["INSTRUMENT_WIDTH"]),
            "COA_BUILD_SIZE": size,
            "COA_PCAP_DIR": str(pcap_dir),
            "PYTHONPATH": os.pathsep.join([str(HERE), str(HERE.parent), os.environ.get("PYTHONPATH", "")]),
        },
    )
