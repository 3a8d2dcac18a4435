# Field capture and check pipeline tests

import os
import random
import sys
from collections import Counter
from dataclasses import replace
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from clock_reset import start_in_reset  # noqa: E402
from risk_check_model import (  # noqa: E402
    CODE_NAMES, CREDIT, DISABLED, FIELD, INSTRUMENT_BLOCKED, NO_DESCRIPTOR, NOTIONAL, PASS, POSITION, PRICE,
    QUANTITY, RATE, SESSION_KILLED, Context, Cycle, Descriptor, expect, value_to_lanes,
)

MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1
MAX_CREDIT = (1 << 63) - 1

# Cycle inputs and the ports they drive
INPUTS = {
    "rst": "rst", "start": "order_start", "session": "s_trig_session", "open": "order_open",
    "field_valid": "s_field_valid", "field_offset": "s_field_offset", "field_data": "s_field_data",
    "enabled": "cfg_enabled", "kill": "cfg_kill", "session_kill": "cfg_session_kill",
    "rate_valid": "rate_ok_valid", "rate_ok": "rate_ok",
}
DESC_INPUTS = {
    "valid": "desc_valid", "price_offset": "desc_price_offset", "quantity_offset": "desc_quantity_offset",
    "price_constant": "desc_price_constant", "quantity_constant": "desc_quantity_constant",
    "price_word": "desc_price_word", "quantity_word": "desc_quantity_word", "big_endian": "desc_big_endian",
}
CTX_INPUTS = {
    "valid": "ctx_valid", "instrument_enable": "ctx_instrument_enable", "max_quantity": "ctx_max_quantity",
    "price_low": "ctx_price_low", "price_high": "ctx_price_high", "max_notional": "ctx_max_notional",
    "position_limit": "ctx_position_limit", "credit": "ctx_credit",
}

# Descriptor and limits of the directed orders: price at 100, quantity at 200
DESC = Descriptor(price_offset=100, quantity_offset=200)
CTX = Context(max_quantity=1000, price_low=100, price_high=200, max_notional=150_000, position_limit=5000,
              credit=1_000_000)

# Fail a test that runs past 400,000 cycles
WATCHDOG = {"timeout_time": 400_000 * 3103, "timeout_unit": "ps"}


def sessions():
    return 1 << int(os.environ["RC_SESSION_WIDTH"])


class TraceBuilder:
    """Build the input trace of a run, cycle by cycle, with random data on every input not in use."""

    def __init__(self, rng):
        self.rng = rng
        self.trace = []
        self.sessions = sessions()
        self.state = {"enabled": 1, "kill": 0, "session_kill": 0, "exposure": 0, "used": 0}
        self.orders = []

    def random_desc(self):
        rng = self.rng
        return Descriptor(rng.getrandbits(1), rng.getrandbits(9), rng.getrandbits(9), rng.getrandbits(1),
                          rng.getrandbits(1), rng.getrandbits(32), rng.getrandbits(32), rng.getrandbits(1))

    def random_ctx(self):
        rng = self.rng
        return Context(rng.getrandbits(1), rng.getrandbits(1), rng.getrandbits(32), rng.getrandbits(32),
                       rng.getrandbits(32), rng.getrandbits(64), rng.getrandbits(32), rng.getrandbits(63))

    def cycle(self, **inputs):
        """Append one cycle; enable, kill and view inputs hold until changed."""
        for name in self.state:
            if name in inputs:
                self.state[name] = inputs[name]
        rng = self.rng
        cycle = Cycle(desc=self.random_desc(), ctx=self.random_ctx(), rate_valid=rng.getrandbits(1),
                      rate_ok=rng.getrandbits(1), session=rng.randrange(self.sessions),
                      field_offset=rng.getrandbits(9), field_data=rng.getrandbits(32), **self.state)
        for name, value in inputs.items():
            if name not in self.state:
                setattr(cycle, name, value)
        self.trace.append(cycle)

    def reset(self, cycles=3):
        for _ in range(cycles):
            self.cycle(rst=1)

    def idle(self, cycles, **inputs):
        for _ in range(cycles):
            self.cycle(**inputs)

    def order(self, session=1, desc=DESC, ctx=CTX, rate_ok=1, rate_valid=1, fields=None, open_cycles=10,
              length=None, changes=None, label=""):
        """Append an order: fields maps an order cycle to (offset, data), changes to held inputs.

        The next order starts length cycles after this one, by default 6 cycles after the decision.
        """
        fields = fields or {}
        changes = changes or {}
        length = open_cycles + 6 if length is None else length
        start = len(self.trace)
        for k in range(length):
            inputs = dict(changes.get(k, {}))
            inputs["open"] = int(k < open_cycles)
            if k == 0:
                inputs.update(start=1, session=session)
            if k == 1:
                inputs["desc"] = desc
            if k == 2:
                inputs.update(ctx=ctx, rate_ok=rate_ok, rate_valid=rate_valid)
            if k in fields:
                offset, data = fields[k]
                inputs.update(field_valid=1, field_offset=offset, field_data=data)
            self.cycle(**inputs)
        self.orders.append((start, label))
        return start


def write(desc, name, value):
    """Field data that writes value at the descriptor's offset for name, in its byte order."""
    return (getattr(desc, f"{name}_offset"), value_to_lanes(value, desc.big_endian))


def passing_fields(desc=DESC, price=150, quantity=100):
    return {0: write(desc, "price", price), 1: write(desc, "quantity", quantity)}


class Bench:
    """Drive a trace into the testbench top and compare every output with the model in every cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.written = {}
        self.handles = {}
        for port in [*INPUTS.values(), *DESC_INPUTS.values(), *CTX_INPUTS.values(), "view_exposure", "view_used"]:
            self.handles[port] = getattr(dut, port)
        self.counts = Counter()

    async def start(self):
        start_in_reset(self.dut)
        for port, handle in self.handles.items():
            if port != "rst":
                handle.value = 0

    def drive(self, port, value):
        if self.written.get(port) != value:
            self.handles[port].value = value
            self.written[port] = value

    def where(self, builder, c):
        """Name the order and its cycle that cycle c falls in."""
        for start, label in reversed(builder.orders):
            if start <= c:
                return f"cycle {c} (order at {start} '{label}', order cycle {c - start})"
        return f"cycle {c}"

    async def run(self, builder):
        """Run the whole trace; return the expected outputs and the orders of the model."""
        dut = self.dut
        trace = builder.trace
        out, orders = expect(trace)
        for c, inputs in enumerate(trace):
            await FallingEdge(dut.clk)
            for name, port in INPUTS.items():
                self.drive(port, getattr(inputs, name))
            for name, port in DESC_INPUTS.items():
                self.drive(port, getattr(inputs.desc, name))
            for name, port in CTX_INPUTS.items():
                self.drive(port, getattr(inputs.ctx, name))
            self.drive("view_exposure", inputs.exposure & MASK64)
            self.drive("view_used", inputs.used & MASK64)
            await ReadOnly()
            self.check(out[c], lambda: self.where(builder, c))
            if c % 20000 == 19999:
                dut._log.info("cycle %d of %d: %d verdicts and %d touches checked", c + 1, len(trace),
                              self.counts["verdicts"], self.counts["touches"])
        return out, orders

    def check(self, expected, where):
        dut = self.dut
        if expected.early is None:
            return
        touch = int(dut.field_touch.value)
        assert touch == expected.touch, f"{where()}: field_touch {touch}, expected {expected.touch}"
        self.counts["touches"] += touch

        # Check the held values
        held = expected.held
        if held is not None:
            actual = {
                "price_set": int(dut.price_set.value), "quantity_set": int(dut.quantity_set.value),
                "fault": int(dut.field_fault.value), "version": int(dut.version.value),
            }
            if held.price is not None:
                actual["price"] = int(dut.price.value)
                actual["quantity"] = int(dut.quantity.value)
            for name, value in actual.items():
                assert value == getattr(held, name), f"{where()}: {name} {value}, expected {getattr(held, name)}"

        # Check the trigger-time result
        early_valid = int(dut.early_valid.value)
        assert early_valid == expected.early[0], f"{where()}: early_valid {early_valid}"
        if early_valid:
            code = int(dut.early_code.value)
            fail = int(dut.early_fail.value)
            assert code == expected.early[1], \
                f"{where()}: early code {CODE_NAMES.get(code, code)}, expected {CODE_NAMES[expected.early[1]]}"
            assert fail == int(code != PASS), f"{where()}: early_fail {fail} with code {code}"
            self.counts["earlies"] += 1

        # Check the verdict
        verdict_valid = int(dut.verdict_valid.value)
        assert verdict_valid == expected.verdict[0], \
            f"{where()}: verdict_valid {verdict_valid}, expected {expected.verdict[0]}"
        if verdict_valid:
            actual = (1, int(dut.verdict_code.value), int(dut.verdict_version.value),
                      int(dut.verdict_quantity.value), int(dut.verdict_notional.value))
            if actual != expected.verdict:
                names = ("valid", "code", "version", "quantity", "notional")
                diffs = [f"{n} {a} expected {e}" for n, a, e in zip(names, actual, expected.verdict) if a != e]
                raise AssertionError(f"{where()}: verdict of E({expected.evaluation}): {', '.join(diffs)}")
            self.counts["verdicts"] += 1
            self.counts[f"code {CODE_NAMES[actual[1]]}"] += 1


def verdict_of(orders, start, k):
    """Expected verdict of evaluation E(k) of the order that starts in cycle start."""
    order = next(o for o in orders if o["start"] == start)
    return order["verdicts"][k]


def expect_codes(orders, start, codes):
    """Check the model against hand-derived codes: codes maps an order cycle k to the code of E(k)."""
    for k, code in codes.items():
        got = verdict_of(orders, start, k)[1]
        assert got == code, f"model gives E({k}) of order {start} {CODE_NAMES[got]}, derived {CODE_NAMES[code]}"


async def run_directed(dut, builder, label):
    bench = Bench(dut)
    await bench.start()
    out, orders = await bench.run(builder)
    dut._log.info("%s: %d cycles, %d orders, %d verdicts, %d touches, %d trigger-time results checked", label,
                  len(builder.trace), len(builder.orders), bench.counts["verdicts"], bench.counts["touches"],
                  bench.counts["earlies"])
    assert bench.counts["verdicts"] > 0
    return out, orders, bench


@cocotb.test(timeout_time=WATCHDOG["timeout_time"], timeout_unit=WATCHDOG["timeout_unit"])
async def byte_orders(dut):
    """Late fields and constant words in both byte orders."""
    rng = random.Random(11)
    builder = TraceBuilder(rng)
    builder.reset()
    wide = replace(CTX, max_quantity=MASK32, price_low=0, price_high=MASK32, max_notional=MASK64,
                   position_limit=MASK32, credit=MAX_CREDIT)
    cases = []
    for big_endian in (0, 1):
        # Late values from one data word
        desc = replace(DESC, big_endian=big_endian)
        start = builder.order(desc=desc, ctx=wide, fields={0: (100, 0x44332211), 1: (200, 0x000003E8)},
                              label=f"late, big endian {big_endian}")
        price = 0x11223344 if big_endian else 0x44332211
        quantity = 0xE8030000 if big_endian else 0x3E8
        cases.append((start, price, quantity))

        # Constant values from the template words
        desc = replace(DESC, big_endian=big_endian, price_constant=1, quantity_constant=1,
                       price_word=0x000000FA, quantity_word=0x01000000)
        start = builder.order(desc=desc, ctx=wide, label=f"constant, big endian {big_endian}")
        cases.append((start, 0xFA000000 if big_endian else 0xFA, 1 if big_endian else 0x01000000))

        # Constant price and late quantity
        desc = replace(DESC, big_endian=big_endian, price_constant=1, price_word=0x78563412)
        start = builder.order(desc=desc, ctx=wide, fields={5: (200, 0x0A000000)}, label="mixed")
        cases.append((start, 0x12345678 if big_endian else 0x78563412, 10 if big_endian else 0x0A000000))
    builder.idle(12)
    out, orders, bench = await run_directed(dut, builder, "byte orders")

    # Compare the held values with hand-converted ones
    for start, price, quantity in cases:
        held = out[start + 10].held
        assert (held.price, held.quantity) == (price, quantity), \
            f"order {start}: model holds {held.price:#x} x {held.quantity:#x}, derived {price:#x} x {quantity:#x}"
        _, code, _, _, notional = verdict_of(orders, start, 10)
        assert (code, notional) == (PASS, price * quantity)
        dut._log.info("order %d: price %#x, quantity %#x, notional %#x", start, price, quantity, price * quantity)


@cocotb.test(timeout_time=WATCHDOG["timeout_time"], timeout_unit=WATCHDOG["timeout_unit"])
async def overlap_offsets(dut):
    """A field at every offset from 4 bytes before to 4 bytes after each value, in every order cycle group."""
    rng = random.Random(12)
    builder = TraceBuilder(rng)
    builder.reset()
    cases = []
    layouts = [
        ("late", DESC),
        ("constant", replace(DESC, price_constant=1, quantity_constant=1, price_word=150, quantity_word=100)),
        ("edges", replace(DESC, price_offset=0, quantity_offset=508)),
        ("top", replace(DESC, price_offset=3, quantity_offset=511)),
        ("big endian", replace(DESC, big_endian=1)),
    ]
    for layout, desc in layouts:
        for name in ("price", "quantity"):
            good = 150 if name == "price" else 100
            offset = getattr(desc, f"{name}_offset")
            constant = getattr(desc, f"{name}_constant")
            for relative in range(-4, 5):
                field_offset = offset + relative
                if not 0 <= field_offset <= 511:
                    continue
                for cycle in (0, 1, 2, 6):
                    fields = passing_fields(desc) if not (desc.price_constant and desc.quantity_constant) else {}
                    fields = {k + 3: v for k, v in fields.items()} if cycle < 2 else fields
                    data = value_to_lanes(good, desc.big_endian)
                    fields[cycle] = (field_offset, data)
                    start = builder.order(desc=desc, fields=fields, label=f"{layout} {name} {relative:+d} in {cycle}")
                    touch = abs(relative) <= 3
                    fault = touch and (relative != 0 or constant)
                    cases.append((start, cycle, touch, fault))
    builder.idle(12)
    out, orders, bench = await run_directed(dut, builder, "overlap offsets")

    # Compare touch, version step and code with the byte rule
    for start, cycle, touch, fault in cases:
        if cycle >= 2:
            assert out[start + cycle].touch == int(touch), f"order {start}: model touch differs"
            step = (out[start + cycle + 1].held.version - out[start + cycle].held.version) % 16
            assert step == int(touch), f"order {start}: model version step {step}"
        assert verdict_of(orders, start, 10)[1] == (FIELD if fault else PASS), f"order {start}: model code differs"
    dut._log.info("%d overlap cases, %d touching", len(cases), sum(case[2] for case in cases))


@cocotb.test(timeout_time=WATCHDOG["timeout_time"], timeout_unit=WATCHDOG["timeout_unit"])
async def each_code(dut):
    """Every verdict code, its limits at plus and minus one, and the order of the checks."""
    rng = random.Random(13)
    builder = TraceBuilder(rng)
    builder.reset()
    session = 2 % sessions()
    expectations = []

    def case(codes, **order):
        order.setdefault("fields", passing_fields())
        order.setdefault("session", session)
        start = builder.order(label=order.pop("label", ""), **order)
        expectations.append((start, codes))

    # Pass and the trigger-time checks
    case({2: PASS, 10: PASS}, label="pass")
    case({2: DISABLED, 10: DISABLED}, changes={1: {"enabled": 0}, 2: {"enabled": 1}}, label="disabled")
    case({2: DISABLED, 10: DISABLED}, changes={1: {"kill": 1}, 2: {"kill": 0}}, label="killed")
    case({2: SESSION_KILLED, 10: SESSION_KILLED},
         changes={1: {"session_kill": 1 << session}, 2: {"session_kill": 0}}, label="session killed")
    case({2: PASS}, changes={1: {"session_kill": ((1 << sessions()) - 1) ^ (1 << session)}, 2: {"session_kill": 0}},
         label="other sessions killed")
    case({2: NO_DESCRIPTOR, 10: NO_DESCRIPTOR}, desc=replace(DESC, valid=0), ctx=replace(CTX, valid=0),
         label="no descriptor")
    case({2: NO_DESCRIPTOR}, ctx=replace(CTX, valid=0, instrument_enable=0), rate_ok=0,
         label="no descriptor before instrument and rate")
    case({2: INSTRUMENT_BLOCKED}, ctx=replace(CTX, instrument_enable=0), rate_ok=0,
         label="instrument before rate")
    case({2: RATE}, rate_ok=0, label="rate")
    case({2: RATE}, rate_valid=0, label="rate not given")

    # Enable and kill bits of the evaluation
    case({2: PASS, 5: PASS, 6: DISABLED, 8: DISABLED, 9: PASS},
         changes={6: {"enabled": 0}, 9: {"enabled": 1}}, label="disabled in cycle 6")
    case({4: PASS, 5: SESSION_KILLED, 7: PASS}, changes={5: {"session_kill": 1 << session}, 7: {"session_kill": 0}},
         label="session killed in cycle 5")
    case({2: DISABLED, 10: DISABLED}, changes={0: {"enabled": 0}, 2: {"enabled": 1}, 3: {"session_kill": 1 << session},
                                                4: {"session_kill": 0}},
         label="disabled at trigger, then enabled")
    case({2: SESSION_KILLED, 3: DISABLED, 4: SESSION_KILLED, 5: SESSION_KILLED},
         changes={1: {"session_kill": 1 << session}, 3: {"kill": 1}, 4: {"kill": 0}, 6: {"session_kill": 0}},
         label="session killed at trigger, killed in cycle 3")

    # Field
    case({2: FIELD, 10: FIELD}, fields={0: write(DESC, "price", 150)}, label="quantity never written")
    case({2: FIELD, 7: FIELD, 8: PASS}, fields={0: write(DESC, "price", 150), 7: write(DESC, "quantity", 100)},
         label="quantity in cycle 7")
    case({2: FIELD}, fields={0: write(DESC, "price", 0)}, ctx=replace(CTX, price_low=0),
         label="field before quantity and price")

    # Quantity and price bands
    for quantity, code in ((0, QUANTITY), (1, PASS), (1000, PASS), (1001, QUANTITY), (MASK32, QUANTITY)):
        case({2: code}, fields=passing_fields(price=100, quantity=quantity), ctx=replace(CTX, max_notional=MASK64),
             label=f"quantity {quantity}")
    for price, code in ((99, PRICE), (100, PASS), (200, PASS), (201, PRICE), (0, PRICE), (MASK32, PRICE)):
        case({2: code}, fields=passing_fields(price=price, quantity=10), label=f"price {price}")
    case({2: QUANTITY}, fields=passing_fields(price=300, quantity=0), label="quantity before price")

    # Notional
    for notional_limit, code in ((14_999, NOTIONAL), (15_000, PASS), (15_001, PASS)):
        case({2: code}, ctx=replace(CTX, max_notional=notional_limit), label=f"notional limit {notional_limit}")
    case({2: PRICE}, fields=passing_fields(price=201), ctx=replace(CTX, max_notional=0), label="price before notional")

    # Position at the limit, with negative and extreme exposure
    for exposure, code in ((4899, PASS), (4900, PASS), (4901, POSITION), (-1, PASS), (-(1 << 63), PASS),
                           ((1 << 63) - 1, POSITION), (-100, PASS)):
        case({2: code}, changes={0: {"exposure": exposure}}, label=f"exposure {exposure}")
    case({2: PASS, 3: POSITION, 4: PASS}, changes={0: {"exposure": 0}, 6: {"exposure": 4901}, 7: {"exposure": 0}},
         label="exposure over the limit in cycle 6 only")
    case({2: POSITION}, ctx=replace(CTX, position_limit=0, max_notional=MASK64), changes={0: {"exposure": -100}},
         fields=passing_fields(quantity=101), label="negative exposure over a zero limit")
    case({2: PASS}, ctx=replace(CTX, position_limit=0, max_notional=MASK64), changes={0: {"exposure": -100}},
         fields=passing_fields(quantity=100), label="negative exposure at a zero limit")
    case({2: POSITION}, ctx=replace(CTX, max_quantity=MASK32, position_limit=MASK32, max_notional=MASK64,
                                    price_low=0, price_high=MASK32, credit=MAX_CREDIT),
         fields=passing_fields(price=1, quantity=MASK32), changes={0: {"exposure": 1}},
         label="position past 32 bits")
    case({2: NOTIONAL}, ctx=replace(CTX, max_notional=0), changes={0: {"exposure": 4901}},
         label="notional before position")

    # Credit at the limit, with negative and extreme used notional
    for used, code in ((984_999, PASS), (985_000, PASS), (985_001, CREDIT), (-(1 << 63), PASS),
                       ((1 << 63) - 1, CREDIT), (-15_000 - 1_000_000, PASS)):
        case({2: code}, changes={0: {"exposure": 0, "used": used}}, label=f"used {used}")
    extreme = replace(CTX, max_quantity=MASK32, price_low=0, price_high=MASK32, max_notional=MASK64,
                      position_limit=MASK32, credit=0)
    full = passing_fields(price=MASK32, quantity=MASK32)
    case({2: CREDIT}, ctx=extreme, fields=full, changes={0: {"exposure": 0, "used": -(1 << 63)}},
         label="largest notional on the lowest used")
    for credit, code in ((MASK32 * MASK32 - (1 << 63), PASS), (MASK32 * MASK32 - (1 << 63) - 1, CREDIT)):
        case({2: code}, ctx=replace(extreme, credit=credit), fields=full, changes={0: {"used": -(1 << 63)}},
             label=f"largest notional on the lowest used, credit {credit}")
    case({2: CREDIT}, ctx=replace(extreme, credit=MAX_CREDIT), fields=full, changes={0: {"used": (1 << 63) - 1}},
         label="largest notional on the highest used")
    case({2: POSITION}, changes={0: {"exposure": 4901, "used": 985_001}}, label="position before credit")
    builder.idle(12, exposure=0, used=0)

    out, orders, bench = await run_directed(dut, builder, "each code")
    for start, codes in expectations:
        expect_codes(orders, start, codes)
    seen = {key for key in bench.counts if key.startswith("code ")}
    dut._log.info("codes checked: %s", ", ".join(sorted(seen)))
    assert len(seen) == 12, f"codes not reached: {seen}"


@cocotb.test(timeout_time=WATCHDOG["timeout_time"], timeout_unit=WATCHDOG["timeout_unit"])
async def multiply_extremes(dut):
    """Products at the ends of the range and with carries between the partial products."""
    rng = random.Random(14)
    builder = TraceBuilder(rng)
    builder.reset()
    pairs = [(MASK32, MASK32), (MASK32, 1), (1, MASK32), (0x10000, 0x10000), (0xFFFF, 0xFFFF), (0x1FFFF, 0x1FFFF),
             (0x80000000, 2), (0xFFFF0000, 0x0000FFFF), (0x0000FFFF, 0xFFFF0000), (0xFFFF8001, 0xFFFF7FFF)]
    pairs += [(rng.getrandbits(32), rng.getrandbits(32)) for _ in range(40)]
    expectations = []
    for price, quantity in pairs:
        product = price * quantity
        for limit, code in ((product, PASS if product <= MAX_CREDIT else CREDIT), (product - 1, NOTIONAL)):
            ctx = replace(CTX, max_quantity=MASK32, price_low=0, price_high=MASK32, max_notional=limit,
                          position_limit=MASK32, credit=MAX_CREDIT)
            fields = {0: write(DESC, "price", price), 1: write(DESC, "quantity", quantity), 3: (400, 0)}
            start = builder.order(ctx=ctx, fields=fields, open_cycles=9, changes={0: {"exposure": 0, "used": 0}},
                                  label=f"{price:#x} x {quantity:#x}")
            expectations.append((start, product, code))

    # Back-to-back values in every cycle
    desc = replace(DESC, price_offset=64, quantity_offset=68)
    fields = {}
    for k in range(2, 40):
        fields[k] = (64 + 4 * (k % 2), rng.choice([MASK32, 0, 1, rng.getrandbits(32), 0xFFFF0000]))
    builder.order(desc=desc, fields=fields, open_cycles=40, label="a new value every cycle")
    builder.idle(12)

    out, orders, bench = await run_directed(dut, builder, "multiply extremes")
    for start, product, code in expectations:
        verdict = verdict_of(orders, start, 4)
        assert verdict[4] == product and verdict[1] == code, f"order {start}: model verdict {verdict}"


@cocotb.test(timeout_time=WATCHDOG["timeout_time"], timeout_unit=WATCHDOG["timeout_unit"])
async def version_and_timing(dut):
    """Versions, the cycle of each verdict, fields of cycles 0 and 1 and ignored fields."""
    rng = random.Random(15)
    builder = TraceBuilder(rng)
    builder.reset()

    # Touching fields of cycles 0 and 1, then a new price in cycle 6 and a non-touching field in cycle 8
    fields = {0: write(DESC, "price", 150), 1: write(DESC, "quantity", 100), 6: write(DESC, "price", 160),
              8: (300, 0)}
    first = builder.order(fields=fields, open_cycles=20, label="versions")

    # The last exact field of cycles 0 and 1 counts; an overlap in cycle 1 faults
    second = builder.order(fields={0: write(DESC, "price", 300), 1: write(DESC, "price", 150),
                                   4: write(DESC, "quantity", 100)}, label="last exact field counts")
    third = builder.order(fields={0: write(DESC, "price", 150), 1: (101, 0), 4: write(DESC, "quantity", 100)},
                          label="overlap in cycle 1")

    # A refused order with a field in cycle 3, the next order in cycle 3 of the refused one
    refused = builder.order(fields={0: write(DESC, "price", 150), 3: write(DESC, "quantity", 5)}, open_cycles=3,
                            length=4, label="refused")
    after_refused = builder.order(fields=passing_fields(), length=14, label="after refused")

    # A refused order followed in its cycle 3 by a new one, and an order cut by the engine reset
    builder.order(fields=passing_fields(), open_cycles=3, length=3, label="refused, next in cycle 3")
    builder.order(fields={0: write(DESC, "price", 150)}, open_cycles=1, length=2, label="cut in cycle 1")
    cut_next = builder.order(fields={0: write(DESC, "quantity", 100)}, label="after the cut")

    # Fields after the decision and wrapping versions
    builder.order(fields={**passing_fields(), 9: write(DESC, "price", 5000), 10: (201, 0)}, open_cycles=8,
                  length=12, label="fields after the decision")
    wraps = {k: write(DESC, "price", 100 + k) for k in range(2, 40)}
    builder.order(fields={**wraps, 1: write(DESC, "quantity", 10)}, open_cycles=40, label="wrapping versions")

    # A descriptor that is not valid ignores every field
    builder.order(desc=replace(DESC, valid=0), ctx=replace(CTX, valid=0),
                  fields={0: (100, 1), 1: (101, 1), 5: (100, 1)}, label="no descriptor")
    builder.idle(12)

    out, orders, bench = await run_directed(dut, builder, "version and timing")

    # Derive the versions and verdict cycles by hand
    base = out[first].held.version
    assert out[first + 2].held.version == (base + 2) % 16
    assert out[first + 7].held.version == (base + 3) % 16 and out[first + 6].touch == 1
    assert out[first + 8].touch == 0 and out[first + 9].held.version == (base + 3) % 16
    assert out[first + 2 + 6].evaluation == first + 2
    assert out[first + 12].verdict[2] == (base + 2) % 16 and out[first + 13].verdict[2] == (base + 3) % 16
    assert out[first + 12].verdict[4] == 15_000 and out[first + 13].verdict[4] == 16_000
    assert verdict_of(orders, second, 5)[1] == PASS and out[second + 5].held.price == 150
    assert verdict_of(orders, third, 5)[1] == FIELD
    assert all(not out[start + k].touch for start in (first, second, third) for k in (0, 1))
    refused_order = next(o for o in orders if o["start"] == refused)
    assert not refused_order["verdicts"] and out[refused + 3].early == (1, PASS)
    assert out[refused + 4].held.quantity_set == 0
    assert verdict_of(orders, after_refused, 2)[1] == PASS
    assert verdict_of(orders, cut_next, 2)[1] == FIELD
    assert out[first + 7].verdict[0] == 0 and out[first + 8].verdict[0] == 1
    dut._log.info("version steps and verdict cycles match the hand derivation")


@cocotb.test(timeout_time=WATCHDOG["timeout_time"], timeout_unit=WATCHDOG["timeout_unit"])
async def reset_in_mid_order(dut):
    """A reset in mid-order drops its results, and an order in the first cycle after it runs normally."""
    rng = random.Random(16)
    builder = TraceBuilder(rng)
    builder.reset()
    builder.order(fields=passing_fields(), label="before")
    builder.order(fields={**passing_fields(), 4: (98, 0)}, length=6, label="reset in cycle 6")
    builder.reset(2)
    after = builder.order(fields=passing_fields(), label="first cycle after reset")
    builder.order(fields=passing_fields(), length=2, open_cycles=2, label="reset in cycle 2")
    builder.reset(1)
    builder.order(fields={1: write(DESC, "quantity", 100)}, label="after a one-cycle reset")
    builder.idle(12)
    out, orders, bench = await run_directed(dut, builder, "reset in mid-order")
    assert out[after].held.version == 0 and out[after].verdict[0] == 0
    assert verdict_of(orders, after, 2)[1] == PASS


def random_order(builder, rng, count):
    """Append one random order with values and limits near each other."""
    rng_bit = rng.random
    sessions_in_build = builder.sessions
    big_endian = int(rng_bit() < 0.5)
    price_offset = rng.choice([rng.randrange(512), rng.choice([0, 1, 2, 3, 504, 508, 509, 510, 511])])
    if rng_bit() < 0.05:
        quantity_offset = max(0, min(511, price_offset + rng.randint(-3, 3)))
    else:
        quantity_offset = rng.randrange(512)
    price = rng.choice([rng.randrange(1, 1 << 16), rng.getrandbits(32), MASK32, 1])
    quantity = rng.choice([rng.randrange(1, 1 << 12), rng.randrange(1, 1 << 12), rng.getrandbits(32), MASK32, 1])
    if rng_bit() < 0.03:
        quantity = 0
    desc = Descriptor(valid=int(rng_bit() < 0.96), price_offset=price_offset, quantity_offset=quantity_offset,
                      price_constant=int(rng_bit() < 0.25), quantity_constant=int(rng_bit() < 0.25),
                      price_word=value_to_lanes(price, big_endian), quantity_word=value_to_lanes(quantity, big_endian),
                      big_endian=big_endian)
    notional = price * quantity

    def near(value, width):
        return max(0, min((1 << width) - 1, value + rng.randint(-1, 1)))

    def limit(value, width, tight=0.3):
        return near(value, width) if rng_bit() < tight else rng.choice([(1 << width) - 1, rng.getrandbits(width)])

    ctx = Context(
        valid=desc.valid if rng_bit() < 0.97 else 1 - desc.valid,
        instrument_enable=int(rng_bit() < 0.96),
        max_quantity=limit(quantity, 32),
        price_low=near(price, 32) if rng_bit() < 0.15 else rng.choice([0, price // 2]),
        price_high=limit(price, 32),
        max_notional=limit(notional, 64),
        position_limit=limit(quantity, 32, 0.5),
        credit=min(MAX_CREDIT, limit(notional, 63, 0.5)),
    )

    # Choose the order's length and what follows it
    kind = rng.random()
    if kind < 0.08:
        open_cycles, length = 3, rng.choice([3, 4, 6])
    elif kind < 0.11:
        open_cycles, length = 1, 2
    else:
        open_cycles = rng.randint(5, 30)
        length = open_cycles + rng.choice([0, 0, 1, 2, 5, 12])

    # Write the values early, late, twice or never, with overlaps and misses
    fields = {}
    for name, value in (("price", price), ("quantity", quantity)):
        constant = getattr(desc, f"{name}_constant")
        if rng_bit() < (0.05 if constant else 0.95):
            cycle = rng.choice([0, 1, 0, 1, rng.randrange(length + 2)])
            while cycle in fields:
                cycle += 1
            fields[cycle] = (getattr(desc, f"{name}_offset"), value_to_lanes(value, big_endian))
    for k in range(length):
        if k in fields or rng_bit() > 0.1:
            continue
        choice = rng.random()
        target = rng.choice([price_offset, quantity_offset])
        if choice < 0.4:
            fields[k] = (target, value_to_lanes(rng.choice([price, quantity, rng.getrandbits(32)]), big_endian))
        elif choice < 0.5:
            fields[k] = (max(0, min(511, target + rng.choice([-3, -2, -1, 1, 2, 3]))), rng.getrandbits(32))
        else:
            fields[k] = (rng.randrange(512), rng.getrandbits(32))

    # Move the views around their limits, and sometimes the enable and kill bits
    changes = {}
    for k in range(length):
        change = {}
        if rng_bit() < 0.4:
            change["exposure"] = rng.choice([ctx.position_limit - quantity + rng.randint(-2, 2)] * 6 +
                                            [rng.randint(-(1 << 63), (1 << 63) - 1), -(1 << 63), (1 << 63) - 1, 0])
        if rng_bit() < 0.4:
            change["used"] = rng.choice([ctx.credit - notional + rng.randint(-2, 2)] * 6 +
                                        [rng.randint(-(1 << 63), 0), (1 << 63) - 1, -(1 << 63), 0])
        for name in ("exposure", "used"):
            if name in change:
                change[name] = max(-(1 << 63), min((1 << 63) - 1, change[name]))
        if rng_bit() < 0.01:
            change["enabled"] = int(rng_bit() < 0.9)
        if rng_bit() < 0.01:
            change["kill"] = int(rng_bit() < 0.1)
        if rng_bit() < 0.01:
            change["session_kill"] = 1 << rng.randrange(sessions_in_build) if rng_bit() < 0.1 else 0
        if change:
            changes[k] = change
    builder.order(session=rng.randrange(sessions_in_build), desc=desc, ctx=ctx, rate_ok=int(rng_bit() < 0.95),
                  rate_valid=int(rng_bit() < 0.98), fields=fields, open_cycles=open_cycles, length=length,
                  changes=changes, label=f"random {count}")


@cocotb.test(timeout_time=WATCHDOG["timeout_time"], timeout_unit=WATCHDOG["timeout_unit"])
async def random_orders(dut):
    """Random orders, fields, limits, views and configuration on fixed seeds, with two resets."""
    bench = Bench(dut)
    await bench.start()
    for seed in (21, 22):
        rng = random.Random(seed)
        builder = TraceBuilder(rng)
        builder.reset()
        bench.counts.clear()
        orders = 1200
        for count in range(orders):
            random_order(builder, rng, count)
            if count in (orders // 3, 2 * orders // 3):
                builder.reset(rng.randint(1, 3))
            if rng.random() < 0.1:
                builder.idle(rng.randint(1, 8))
        builder.idle(12)
        await bench.run(builder)
        codes = {key: value for key, value in bench.counts.items() if key.startswith("code ")}
        dut._log.info("seed %d: %d cycles, %d orders, %d verdicts, %d touches, %d trigger-time results; %s", seed,
                      len(builder.trace), orders, bench.counts["verdicts"], bench.counts["touches"],
                      bench.counts["earlies"], ", ".join(f"{k[5:]} {v}" for k, v in sorted(codes.items())))
        assert len(codes) == 12, f"seed {seed}: codes not reached: {sorted(codes)}"
        assert bench.counts["touches"] > 500


BUILDS = {"large": 6, "small": 2}


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_risk_check_runner(build):
    from sim import DV, RTL, run

    here = Path(__file__).resolve().parent
    run(
        top="coa_risk_check_tb",
        sources=[here / "coa_risk_check_tb.v", RTL / "coa_risk_fields.v", RTL / "coa_risk_check.v",
                 RTL / "coa_risk_check_multiply.v", DV / "checkers" / "coa_risk_fields_checker.sv",
                 DV / "checkers" / "coa_risk_check_checker.sv"],
        test_module="test_risk_check",
        test_dir=here,
        build_name=f"risk/risk_check_{build}",
        parameters={"SESSION_WIDTH": BUILDS[build]},
        extra_env={"RC_SESSION_WIDTH": str(BUILDS[build])},
    )
