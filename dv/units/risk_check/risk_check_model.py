# Field capture and check pipeline model

from dataclasses import dataclass, field, replace

# Verdict codes of the risk gate specification
PASS = 0
DISABLED = 1
SESSION_KILLED = 2
NO_DESCRIPTOR = 3
INSTRUMENT_BLOCKED = 4
RATE = 5
FIELD = 6
QUANTITY = 7
PRICE = 8
NOTIONAL = 9
POSITION = 10
CREDIT = 11
CODE_NAMES = {
    PASS: "PASS", DISABLED: "DISABLED", SESSION_KILLED: "SESSION_KILLED", NO_DESCRIPTOR: "NO_DESCRIPTOR",
    INSTRUMENT_BLOCKED: "INSTRUMENT_BLOCKED", RATE: "RATE", FIELD: "FIELD", QUANTITY: "QUANTITY",
    PRICE: "PRICE", NOTIONAL: "NOTIONAL", POSITION: "POSITION", CREDIT: "CREDIT",
}

VERSIONS = 16
EVALUATION_CYCLES = 6
VIEW_CYCLE = 3


@dataclass
class Descriptor:
    valid: int = 1
    price_offset: int = 0
    quantity_offset: int = 4
    price_constant: int = 0
    quantity_constant: int = 0
    price_word: int = 0
    quantity_word: int = 0
    big_endian: int = 0


@dataclass
class Context:
    valid: int = 1
    instrument_enable: int = 1
    max_quantity: int = 0xFFFFFFFF
    price_low: int = 0
    price_high: int = 0xFFFFFFFF
    max_notional: int = (1 << 64) - 1
    position_limit: int = 0xFFFFFFFF
    credit: int = (1 << 63) - 1


@dataclass
class Cycle:
    """Inputs of one cycle."""

    rst: int = 0
    start: int = 0
    session: int = 0
    open: int = 0
    field_valid: int = 0
    field_offset: int = 0
    field_data: int = 0
    desc: Descriptor = field(default_factory=Descriptor)
    enabled: int = 1
    kill: int = 0
    session_kill: int = 0
    ctx: Context = field(default_factory=Context)
    rate_valid: int = 0
    rate_ok: int = 0
    exposure: int = 0
    used: int = 0


@dataclass
class Held:
    """Field capture outputs held in one cycle; None marks a value the specification leaves open."""

    price: int | None = None
    quantity: int | None = None
    price_set: int = 0
    quantity_set: int = 0
    fault: int = 0
    version: int = 0


def lanes_to_value(lanes, big_endian):
    """Read four bytes, lane 0 at the lowest frame offset, in the descriptor's byte order."""
    frame_bytes = lanes.to_bytes(4, "little")
    return int.from_bytes(frame_bytes, "big" if big_endian else "little")


def value_to_lanes(value, big_endian):
    """Return the field data that places value at its offset in the given byte order."""
    frame_bytes = value.to_bytes(4, "big" if big_endian else "little")
    return int.from_bytes(frame_bytes, "little")


def touches(field_offset, value_offset):
    """A field touches a value when one of its four bytes is one of the value's four bytes."""
    return bool(set(range(field_offset, field_offset + 4)) & set(range(value_offset, value_offset + 4)))


def initial_values(desc, version):
    """Values of an order before any field: the constants, or nothing supplied."""
    held = Held(price=0, quantity=0, version=version)
    if not desc.valid:
        return held
    if desc.price_constant:
        held.price = lanes_to_value(desc.price_word, desc.big_endian)
        held.price_set = 1
    if desc.quantity_constant:
        held.quantity = lanes_to_value(desc.quantity_word, desc.big_endian)
        held.quantity_set = 1
    return held


def apply_field(held, desc, offset, data):
    """Apply one late field to the order's values; return whether it touched a value."""
    touched = False
    for name in ("price", "quantity"):
        value_offset = getattr(desc, f"{name}_offset")
        if not touches(offset, value_offset):
            continue
        touched = True
        if not getattr(desc, f"{name}_constant") and offset == value_offset:
            setattr(held, name, lanes_to_value(data, desc.big_endian))
            setattr(held, f"{name}_set", 1)
        else:
            held.fault = 1
    if touched:
        held.version = (held.version + 1) % VERSIONS
    return touched


def early_code(cfg_cycle, ctx_cycle, session):
    """Trigger-time checks: enable and kill bits of cycle 1, descriptor, instrument and rate of cycle 2."""
    if not cfg_cycle.enabled or cfg_cycle.kill:
        return DISABLED
    if (cfg_cycle.session_kill >> session) & 1:
        return SESSION_KILLED
    if not ctx_cycle.ctx.valid:
        return NO_DESCRIPTOR
    if not ctx_cycle.ctx.instrument_enable:
        return INSTRUMENT_BLOCKED
    if not (ctx_cycle.rate_valid and ctx_cycle.rate_ok):
        return RATE
    return PASS


def evaluation_code(cycle, session, early, held, ctx, exposure, used):
    """First failing check of one evaluation."""
    notional = held.price * held.quantity
    checks = [
        (DISABLED, not cycle.enabled or cycle.kill or early == DISABLED),
        (SESSION_KILLED, (cycle.session_kill >> session) & 1 or early == SESSION_KILLED),
        (early, early in (NO_DESCRIPTOR, INSTRUMENT_BLOCKED, RATE)),
        (FIELD, held.fault or not held.price_set or not held.quantity_set),
        (QUANTITY, held.quantity == 0 or held.quantity > ctx.max_quantity),
        (PRICE, held.price < ctx.price_low or held.price > ctx.price_high),
        (NOTIONAL, notional > ctx.max_notional),
        (POSITION, exposure + held.quantity > ctx.position_limit),
        (CREDIT, used + notional > ctx.credit),
    ]
    for code, failed in checks:
        if failed:
            return code
    return PASS


@dataclass
class Expected:
    """Expected outputs of one cycle; None marks an output not checked in that cycle."""

    held: Held | None = None
    touch: int = 0
    early: tuple | None = None
    verdict: tuple | None = None
    evaluation: int | None = None


def expect(trace):
    """Return the expected outputs of every cycle of an input trace and the orders seen."""
    cycles = len(trace)
    out = [Expected() for _ in range(cycles)]
    state = None
    orders = []
    order = None

    # Follow the field state and the touch output
    for c, inputs in enumerate(trace):
        out[c].held = replace(state) if state is not None else None
        if inputs.rst:
            state = Held()
            order = None
            continue
        applies = inputs.field_valid and inputs.open
        if order is not None and c == order["start"] + 1:
            desc = inputs.desc
            order["desc"] = desc
            order["active"] = bool(desc.valid)
            loaded = initial_values(desc, state.version)
            if desc.valid:
                if order["first_field"] is not None:
                    apply_field(loaded, desc, *order["first_field"])
                if applies and not inputs.start:
                    apply_field(loaded, desc, inputs.field_offset, inputs.field_data)
            state = loaded
        elif order is not None and order["active"] and c >= order["start"] + 2 and applies and not inputs.start:
            out[c].touch = int(apply_field(state, order["desc"], inputs.field_offset, inputs.field_data))
        if inputs.start:
            order = {
                "start": c,
                "session": inputs.session,
                "first_field": (inputs.field_offset, inputs.field_data) if applies else None,
                "active": False,
                "desc": None,
            }
            orders.append(order)

    # Mark the cycles before the first reset as unknown
    first_reset = next(c for c, inputs in enumerate(trace) if inputs.rst)
    for c in range(first_reset + 1):
        out[c].held = None
    for c in range(first_reset + 1, cycles):
        out[c].early = (0, None)
        out[c].verdict = (0, None, None, None, None)

    # Give each order its trigger-time result in cycle 3, unless a reset or a newer order cuts it
    starts = [c for c, inputs in enumerate(trace) if inputs.start]
    resets = [c for c, inputs in enumerate(trace) if inputs.rst]
    for order in orders:
        s = order["start"]
        order["next"] = next((c for c in starts if c > s), cycles + EVALUATION_CYCLES + 1)
        order["reset"] = next((c for c in resets if c >= s), cycles + EVALUATION_CYCLES + 1)
        order["early"] = None
        end = min(order["next"], order["reset"])
        if end > s + 2 and s + 3 < cycles:
            code = early_code(trace[s + 1], trace[s + 2], order["session"])
            order["early"] = code
            out[s + 3].early = (1, code)

    # Run an evaluation in every cycle from cycle 2 while no reset or newer order cuts it
    for order in orders:
        s = order["start"]
        end = min(order["next"], order["reset"])
        order["verdicts"] = {}
        for t in range(s + 2, min(end - EVALUATION_CYCLES + 1, cycles - EVALUATION_CYCLES)):
            held = out[t].held
            ctx = trace[s + 2].ctx
            code = evaluation_code(trace[t], order["session"], order["early"], held, ctx,
                                   trace[t + VIEW_CYCLE].exposure, trace[t + VIEW_CYCLE].used)
            verdict = (1, code, held.version, held.quantity, held.price * held.quantity)
            out[t + EVALUATION_CYCLES].verdict = verdict
            out[t + EVALUATION_CYCLES].evaluation = t
            order["verdicts"][t - s] = verdict
    return out, orders
