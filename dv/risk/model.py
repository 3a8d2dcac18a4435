# Risk gate reference model

from collections import deque
from dataclasses import dataclass, field

# Verdict codes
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
STRATEGY_ABORT = 12
VERDICT_NAMES = ("PASS", "DISABLED", "SESSION_KILLED", "NO_DESCRIPTOR", "INSTRUMENT_BLOCKED", "RATE",
                 "FIELD", "QUANTITY", "PRICE", "NOTIONAL", "POSITION", "CREDIT", "STRATEGY_ABORT")

# Engine result codes
COMMITTED = 0
ABORTED = 1
REFUSALS = (2, 3, 4, 5, 6)
FORCED = (8, 9, 10, 11, 12, 13, 14)
FORCED_UNDECIDED = 13

# Event bits
EVENT_RESULT_DROP = 0
EVENT_DECISION_DROP = 1
EVENT_MISMATCH = 2
EVENT_REJECT = 3
EVENT_ENGINE_RESET = 4
EVENT_BITS = 5

# AXI responses
OKAY = 0
SLVERR = 2

# Global registers
ID = 0x00000
BUILD = 0x00004
CONTROL = 0x00010
STATUS = 0x00014
SETTLE_TIME = 0x00018
TICK_INCREMENT = 0x0001C
TICK_MODULUS = 0x00020
EVENTS = 0x00024
IRQ_ENABLE = 0x00028
COUNTER_CLEAR = 0x0002C
SESSION_KILL_LO = 0x00030
SESSION_KILL_HI = 0x00034
ADJUST_TARGET = 0x00040
ADJUST_DELTA_LO = 0x00044
ADJUST_DELTA_HI = 0x00048
ADJUST_COMMAND = 0x0004C
VERDICT_COUNT = 0x00100
RESULT_COMMITTED = 0x00140
RESULT_ABORTED = 0x00144
RESULT_REFUSED = 0x00148
RESULT_FORCED = 0x0014C
RESULT_OTHER = 0x00150
DECISION_DROPS = 0x00160
RESULT_DROPS = 0x00164
UNDOS = 0x00168
TRIGGERS = 0x0016C
ID_VALUE = 0x434F5247

# Tables
DESC_BASE = 0x10000
INSTR_BASE = 0x20000
SESSION_BASE = 0x30000
EXPOSURE_BASE = 0x40000
DESC_CONTROL = 0x0
DESC_PRICE_WORD = 0x4
DESC_QUANTITY_WORD = 0x8
INSTR_ENABLE = 0x00
INSTR_MAX_QUANTITY = 0x04
INSTR_PRICE_LOW = 0x08
INSTR_PRICE_HIGH = 0x0C
INSTR_MAX_NOTIONAL_LO = 0x10
INSTR_MAX_NOTIONAL_HI = 0x14
INSTR_BUY_LIMIT = 0x18
INSTR_SELL_LIMIT = 0x1C
SESSION_CREDIT_LO = 0x00
SESSION_CREDIT_HI = 0x04
SESSION_RATE = 0x08
SESSION_BURST = 0x0C
SESSION_TOKENS = 0x10
SESSION_USED_LO = 0x14
SESSION_USED_HI = 0x18

COUNTER_NAMES = ["verdict%d" % k for k in range(13)] + [
    "committed", "aborted", "refused", "forced", "other", "decision_drops", "result_drops", "undos",
    "triggers"]
COUNTER_ADDRESSES = {VERDICT_COUNT + 4 * k: "verdict%d" % k for k in range(13)}
COUNTER_ADDRESSES.update({RESULT_COMMITTED: "committed", RESULT_ABORTED: "aborted",
                          RESULT_REFUSED: "refused", RESULT_FORCED: "forced", RESULT_OTHER: "other",
                          DECISION_DROPS: "decision_drops", RESULT_DROPS: "result_drops", UNDOS: "undos",
                          TRIGGERS: "triggers"})

MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1
SIGNED_MAX = (1 << 63) - 1
SIGNED_MIN = -(1 << 63)

# Cycles of slack before a read handshake, for counters and status that lag their cause
READ_SLACK = 3


@dataclass(frozen=True)
class Build:
    name: str
    session_width: int
    template_width: int
    instrument_width: int

    @property
    def sessions(self):
        return 1 << self.session_width

    @property
    def templates(self):
        return 1 << self.template_width

    @property
    def instruments(self):
        return 1 << self.instrument_width

    @property
    def build_register(self):
        return (self.sessions & 0xFF) | (self.templates & 0xFF) << 8 | (self.instruments & 0xFFFF) << 16

    @property
    def clear_cycles(self):
        return 2 * self.instruments

    @property
    def parameters(self):
        return {"SESSION_WIDTH": self.session_width, "TEMPLATE_WIDTH": self.template_width,
                "INSTRUMENT_WIDTH": self.instrument_width}


LARGE = Build("large", 6, 5, 8)
SMALL = Build("small", 2, 3, 4)
BUILDS = {"large": LARGE, "small": SMALL}


class ModelError(Exception):
    """The stimulus broke a rule that the model relies on, such as the engine contract."""


def saturate(value):
    return max(SIGNED_MIN, min(SIGNED_MAX, value))


def to_signed64(value):
    value &= MASK64
    return value - (1 << 64) if value >> 63 else value


def byte_swap(word):
    return int.from_bytes((word & MASK32).to_bytes(4, "little"), "big")


def touches(offset, value_offset):
    """A 4-byte field at offset touches the 4-byte value at value_offset."""
    return abs(offset - value_offset) <= 3


@dataclass
class Descriptor:
    valid: bool
    instrument: int
    side: int
    big_endian: bool
    price_offset: int
    quantity_offset: int
    price_constant: bool
    quantity_constant: bool
    price_word: int
    quantity_word: int

    @staticmethod
    def from_control(control, price_word, quantity_word, valid):
        return Descriptor(valid=valid, instrument=(control >> 18) & 0xFF, side=(control >> 26) & 1,
                          big_endian=bool(control >> 27 & 1), price_offset=control & 0x1FF,
                          quantity_offset=(control >> 9) & 0x1FF, price_constant=bool(control >> 28 & 1),
                          quantity_constant=bool(control >> 29 & 1), price_word=price_word,
                          quantity_word=quantity_word)

    def value_of(self, word):
        return byte_swap(word) if self.big_endian else word & MASK32


def desc_control(instrument, side, big_endian, price_offset, quantity_offset, price_constant=False,
                 quantity_constant=False, valid=True):
    """Return a DESC_CONTROL word."""
    return ((price_offset & 0x1FF) | (quantity_offset & 0x1FF) << 9 | (instrument & 0xFF) << 18
            | (side & 1) << 26 | int(big_endian) << 27 | int(price_constant) << 28
            | int(quantity_constant) << 29 | int(valid) << 31)


@dataclass
class Limits:
    enable: bool
    max_quantity: int
    price_low: int
    price_high: int
    max_notional: int
    buy_limit: int
    sell_limit: int
    credit: int


@dataclass
class Snapshot:
    """What evaluation E(t) starts from in cycle t."""

    t: int
    version: int
    price: int
    quantity: int
    price_set: bool
    quantity_set: bool
    fault: bool
    enabled: bool
    kill: bool
    session_killed: bool


@dataclass
class Verdict:
    version: int
    code: int
    quantity: int
    notional: int


@dataclass
class Order:
    """An order as the gate sees it, from its tracked handshake."""

    number: int
    n0: int
    session: int
    template: int
    desc: Descriptor
    limits: Limits
    has_record: bool = True
    refused: bool = False
    accepted: bool = False
    open: bool = True
    forwarded: str = None
    forward_cycle: int = None
    verdict_code: int = None
    early_code: int = None
    strategy: str = None
    strategy_cycle: int = None
    price: int = 0
    quantity: int = 0
    price_set: bool = False
    quantity_set: bool = False
    fault: bool = False
    version: int = 0
    last_touch: int = None
    commit_quantity: int = 0
    commit_notional: int = 0
    result_code: int = None
    result_cycle: int = None
    masked_cycles: list = field(default_factory=list)
    verdicts: dict = field(default_factory=dict)

    @property
    def side_limit(self):
        return self.limits.sell_limit if self.desc.side else self.limits.buy_limit


@dataclass
class Inputs:
    """Every input of one cycle, and the AXI4-Lite handshakes seen in it."""

    rst: int = 0
    engine_rst: int = 0
    trig_valid: int = 0
    trig_ready: int = 0
    trig_session: int = 0
    trig_template: int = 0
    field_valid: int = 0
    field_offset: int = 0
    field_data: int = 0
    decision_commit: int = 0
    decision_abort: int = 0
    result_valid: int = 0
    result_code: int = 0
    result_session: int = 0
    write: tuple = None
    read: int = None
    write_response: int = None
    read_response: tuple = None


@dataclass
class Outputs:
    decision_commit: int = 0
    decision_abort: int = 0
    verdict: tuple = None
    check_verdict: bool = True
    irq: int = None
    readies_low: bool = False


class History:
    """Values of one observable over recent cycles."""

    def __init__(self, value, cycle=-1000):
        self.points = [(cycle, value)]

    def set(self, cycle, value):
        if self.points[-1][1] == value and not isinstance(value, tuple):
            return
        if self.points[-1][0] == cycle:
            self.points[-1] = (cycle, value)
        else:
            self.points.append((cycle, value))
        if len(self.points) > 64:
            del self.points[:32]

    @property
    def value(self):
        return self.points[-1][1]

    def window(self, first, last):
        """Every value held in cycles first to last."""
        values = []
        for index, (cycle, value) in enumerate(self.points):
            following = self.points[index + 1][0] if index + 1 < len(self.points) else None
            if cycle <= last and (following is None or following > first):
                values.append(value)
        return values


def matches(candidate, seen):
    """A candidate is None (any value), an int, or (value, mask of bits that may differ)."""
    if candidate is None:
        return True
    if isinstance(candidate, tuple):
        value, loose = candidate
        if value is None:
            return True
        return ((value ^ seen) & ~loose & MASK32) == 0
    return (candidate & MASK32) == seen


class GateModel:
    """Cycle-stepped model of coa_risk_gate: step() takes one cycle's inputs and returns its outputs."""

    def __init__(self, build):
        self.build = build
        self.cycle = 0
        self.order_count = 0
        self.orders = []
        self.errors = []

        # Memory contents that a reset keeps, unknown until written
        self.desc_words = {}
        self.instr_words = {}
        self.credit = [None] * build.sessions
        self.rate = [None] * build.sessions
        self.burst = [None] * build.sessions

        # Observables kept with their history for register reads
        self.counters = {name: History(0) for name in COUNTER_NAMES}
        self.events_history = History(0)
        self.status_history = History(0)
        self.exposure = [History(0) for _ in range(2 * build.instruments)]
        self.used = [History(0) for _ in range(build.sessions)]
        self.tokens = [History(0) for _ in range(build.sessions)]

        # Host transfer in flight
        self.read_address = None
        self.read_first = None
        self.write_expect = None
        self.adjust_taken = None
        self.captured = None

        # Logs for directed checks
        self.store_log = []
        self.token_log = []
        self.tick_log = []
        self.forward_log = []
        self.count_log = []
        self.masked_total = 0

        self.rst_prev = True
        self._reset_state()

    # Reset

    def _reset_state(self):
        build = self.build
        self.enable = 0
        self.kill = 0
        self.settle_time = 1024
        self.tick_increment = 64
        self.tick_modulus = 20625
        self.events = [0] * EVENT_BITS
        self.event_cycles = [None] * EVENT_BITS
        self.events_value = (0, 0)
        self.irq_enable = 0
        self.irq_reg = 0
        self.session_kill = 0
        self.adjust_target = None
        self.adjust_delta_low = None
        self.adjust_delta_high = None
        self.held_low = {"notional": None, "credit": None}
        self.desc_valid = {}
        self.instr_enable = [0] * build.instruments
        self.token_values = [0] * build.sessions
        for history in self.tokens:
            history.set(self.cycle + 1, 0)
        self.phase = 0
        self.visit = None
        self.tick_pending = False
        self.open_order = None
        self.records = []
        self.commit_flop = False
        self.abort_flop = False
        self.flop_code = None
        self.flop_order = None
        self.verdict_flop = None
        self.commit_add = None
        self.undos = deque()
        self.adjust_pending = None
        self.pending_evaluations = []
        self.draining = True
        self.drain_end = None
        self.clear_left = build.clear_cycles
        self.clear_end = None
        self.settle_count = 0
        self.settled = False
        self.settled_cycle = None
        self.counter_values = {name: 0 for name in COUNTER_NAMES}
        for name in COUNTER_NAMES:
            self.counters[name].set(self.cycle + 1, 0)
        self.exposure_values = [0] * (2 * build.instruments)
        self.used_values = [0] * build.sessions
        for history in self.exposure + self.used:
            history.set(self.cycle + 1, 0)
        self.events_history.set(self.cycle + 1, 0)
        self.held_cfg = (0, 0, 0)
        self.counter_base = dict(self.counter_values)

    # Tables

    def descriptor(self, session, template):
        if not self.desc_valid.get((session, template), 0):
            return Descriptor(False, 0, 0, False, 0, 0, False, False, 0, 0)
        words = self.desc_words[(session, template)]
        desc = Descriptor.from_control(words[DESC_CONTROL], words.get(DESC_PRICE_WORD),
                                       words.get(DESC_QUANTITY_WORD), True)
        if desc.instrument >= self.build.instruments:
            raise ModelError(f"descriptor ({session}, {template}) names instrument {desc.instrument}")
        if (desc.price_constant and desc.price_word is None) or (
                desc.quantity_constant and desc.quantity_word is None):
            raise ModelError(f"descriptor ({session}, {template}) uses a constant never written")
        return desc

    def instrument_limits(self, instrument, session):
        words = self.instr_words.get(instrument, {})
        return Limits(enable=bool(self.instr_enable[instrument]), max_quantity=words.get(INSTR_MAX_QUANTITY),
                      price_low=words.get(INSTR_PRICE_LOW), price_high=words.get(INSTR_PRICE_HIGH),
                      max_notional=words.get("notional"), buy_limit=words.get(INSTR_BUY_LIMIT),
                      sell_limit=words.get(INSTR_SELL_LIMIT), credit=self.credit[session])

    # Derived state

    @property
    def enabled(self):
        return int(self.enable and self.settled)

    def settle_uncertain(self, margin=4):
        """SETTLED rises within margin cycles of now, either way."""
        if self.settled:
            return self.cycle - self.settled_cycle <= margin
        if self.draining or self.clear_left > margin:
            return False
        return self.clear_left > 0 or self.settle_count + margin >= self.settle_time

    def trigger_hazard(self):
        """A trigger in this cycle would meet an edge of SETTLED that the specification leaves inexact."""
        return bool(self.enable) and self.settle_uncertain(6)

    def quiet(self):
        """No order, decision or store update is in flight at the gate."""
        return (self.open_order is None and not self.records and not self.undos and self.commit_add is None
                and self.adjust_pending is None and not self.commit_flop and not self.abort_flop)

    def _error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def _count(self, name, amount=1, delay=1):
        self.count_log.append((self.cycle, name))
        self.counter_values[name] = (self.counter_values[name] + amount) & MASK32
        self.counters[name].set(self.cycle + delay, self.counter_values[name])

    # Field capture

    def _apply_field(self, order, offset, data):
        """Apply a late field to the order; return True when it touches a checked value."""
        desc = order.desc
        if not desc.valid:
            return False
        touch_price = touches(offset, desc.price_offset)
        touch_quantity = touches(offset, desc.quantity_offset)
        if touch_price:
            if not desc.price_constant and offset == desc.price_offset:
                order.price = desc.value_of(data)
                order.price_set = True
            else:
                order.fault = True
        if touch_quantity:
            if not desc.quantity_constant and offset == desc.quantity_offset:
                order.quantity = desc.value_of(data)
                order.quantity_set = True
            else:
                order.fault = True
        if touch_price or touch_quantity:
            order.version += 1
            order.last_touch = self.cycle
            return True
        return False

    @staticmethod
    def _field_touches(order, offset):
        desc = order.desc
        return desc.valid and (touches(offset, desc.price_offset) or touches(offset, desc.quantity_offset))

    # Evaluation

    def _snapshot(self, order):
        enabled, kill, session_kill = self.held_cfg
        return Snapshot(t=self.cycle, version=order.version, price=order.price, quantity=order.quantity,
                        price_set=order.price_set, quantity_set=order.quantity_set, fault=order.fault,
                        enabled=bool(enabled), kill=bool(kill),
                        session_killed=bool(session_kill >> order.session & 1))

    def _evaluate(self, order, snap):
        limits = order.limits
        notional = snap.price * snap.quantity
        if not snap.enabled or snap.kill:
            code = DISABLED
        elif snap.session_killed:
            code = SESSION_KILLED
        elif not (snap.price_set and snap.quantity_set) or snap.fault:
            code = FIELD
        else:
            for name in ("max_quantity", "price_low", "price_high", "max_notional", "credit"):
                if getattr(limits, name) is None:
                    raise ModelError(f"order {order.number} checks {name}, never written")
            if order.side_limit is None:
                raise ModelError(f"order {order.number} checks a position limit never written")
            exposure = self.exposure_values[2 * order.desc.instrument + order.desc.side]
            used = self.used_values[order.session]
            if snap.quantity == 0 or snap.quantity > limits.max_quantity:
                code = QUANTITY
            elif snap.price < limits.price_low or snap.price > limits.price_high:
                code = PRICE
            elif notional > limits.max_notional:
                code = NOTIONAL
            elif exposure + snap.quantity > order.side_limit:
                code = POSITION
            elif used + notional > limits.credit:
                code = CREDIT
            else:
                code = PASS
        return Verdict(version=snap.version, code=code, quantity=snap.quantity, notional=notional)

    # Exposure store and rate buckets

    def _store_add(self, kind, index, session, quantity, notional):
        if index is not None:
            self.exposure_values[index] = saturate(self.exposure_values[index] + quantity)
            self.exposure[index].set(self.cycle + 1, self.exposure_values[index])
        if session is not None:
            self.used_values[session] = saturate(self.used_values[session] + notional)
            self.used[session].set(self.cycle + 1, self.used_values[session])
        self.store_log.append((self.cycle, kind, index, session, quantity, notional))

    def _rate_cycle(self, take, give):
        """Apply this cycle's tick, refill visit, take and give."""
        sessions = self.build.sessions
        total = self.phase + self.tick_increment
        tick = total >= self.tick_modulus
        if tick:
            total -= self.tick_modulus
            self.tick_log.append(self.cycle)
        self.phase = total

        # Refill pass, one session a cycle from the cycle after the tick
        visited = self.visit
        if visited is None:
            if tick:
                self.visit = 0
        elif visited == sessions - 1:
            self.visit = 0 if (tick or self.tick_pending) else None
            self.tick_pending = False
        else:
            self.visit = visited + 1
            if tick:
                self.tick_pending = True

        # Take, give and visit of one session are all applied: the give and the visit are capped at the
        # burst, and the take comes off the capped sum
        for session in {s for s in (take, give, visited) if s is not None}:
            tokens = self.token_values[session]
            burst = self.burst[session]
            if session == visited and self.rate[session] is None:
                tokens = None
            if tokens is not None:
                tokens += (256 if session == give else 0) + (self.rate[session] if session == visited else 0)
            if session == give or session == visited:
                if burst is None:
                    tokens = None
                elif tokens is None:
                    tokens = 0 if burst == 0 else None
                else:
                    tokens = min(tokens, 256 * burst)
            if session == take and tokens is not None:
                tokens = max(0, tokens - 256)
            self.token_values[session] = tokens
            self.tokens[session].set(self.cycle + 1, tokens)
            self.token_log.append((self.cycle, session, session == take, session == give,
                                   session == visited, tokens))

    # Register map

    def decode(self, address):
        """Return (kind, key): kind is register, desc, instr, session, exposure, reserved or slverr."""
        build = self.build
        if address < DESC_BASE:
            return "register", address
        if address < INSTR_BASE:
            offset = address - DESC_BASE
            session, template, word = offset >> 9, offset >> 4 & 0x1F, offset & 0xF
            if session >= build.sessions or template >= build.templates:
                return "slverr", None
            return ("desc", (session, template, word)) if word <= 8 else ("reserved", None)
        if address < SESSION_BASE:
            offset = address - INSTR_BASE
            if offset >> 5 >= build.instruments:
                return "slverr", None
            return "instr", (offset >> 5, offset & 0x1F)
        if address < EXPOSURE_BASE:
            offset = address - SESSION_BASE
            session, word = offset >> 5, offset & 0x1F
            if session >= build.sessions:
                return "slverr", None
            return ("session", (session, word)) if word <= SESSION_USED_HI else ("reserved", None)
        if address < EXPOSURE_BASE + 0x10000:
            offset = address - EXPOSURE_BASE
            if offset >> 4 >= build.instruments:
                return "slverr", None
            return "exposure", (2 * (offset >> 4) + (offset >> 3 & 1), offset >> 2 & 1)
        return "reserved", None

    def _write(self, address, data, strobes):
        """Apply a write handshake at the end of this cycle; return the expected response."""
        kind, key = self.decode(address)
        if strobes != 0xF or kind == "slverr":
            return SLVERR
        if kind == "register":
            if address == ADJUST_TARGET:
                used, index = data >> 31, data & 0x1FF
                if index >= (self.build.sessions if used else 2 * self.build.instruments):
                    return SLVERR
            self._write_register(address, data)
        elif kind == "desc":
            session, template, word = key
            if word == DESC_CONTROL and (data >> 18 & 0xFF) >= self.build.instruments:
                return SLVERR
            self.desc_words.setdefault((session, template), {})[word] = data
            if word == DESC_CONTROL:
                self.desc_valid[(session, template)] = data >> 31 & 1
        elif kind == "instr":
            instrument, word = key
            words = self.instr_words.setdefault(instrument, {})
            if word == INSTR_ENABLE:
                self.instr_enable[instrument] = data & 1
            elif word == INSTR_MAX_NOTIONAL_LO:
                self.held_low["notional"] = data
            elif word == INSTR_MAX_NOTIONAL_HI:
                low = self.held_low["notional"]
                words["notional"] = None if low is None else data << 32 | low
            else:
                words[word] = data
        elif kind == "session":
            session, word = key
            if word == SESSION_CREDIT_LO:
                self.held_low["credit"] = data
            elif word == SESSION_CREDIT_HI:
                low = self.held_low["credit"]
                self.credit[session] = None if low is None else (data & 0x7FFFFFFF) << 32 | low
            elif word == SESSION_RATE:
                self.rate[session] = data & 0xFFFF
            elif word == SESSION_BURST:
                self.burst[session] = data & 0xFFFF
        return OKAY

    def _write_register(self, address, data):
        kill_mask = (1 << self.build.sessions) - 1
        if address == CONTROL:
            self.enable, self.kill = data & 1, data >> 1 & 1
        elif address == SETTLE_TIME:
            self.settle_time = data & 0xFFFFFF
        elif address == TICK_INCREMENT:
            self.tick_increment = data & 0xFFFF
        elif address == TICK_MODULUS:
            # The carried phase must stay below a new modulus: the specification does not say how a
            # phase at or above a smaller modulus wraps
            self.tick_modulus = data & 0xFFFF
            if self.phase + self.tick_increment >= 2 * self.tick_modulus:
                raise ModelError(f"tick phase {self.phase} meets a modulus of {self.tick_modulus}")
        elif address == EVENTS:
            self.events_clear = data & (1 << EVENT_BITS) - 1
        elif address == IRQ_ENABLE:
            self.irq_enable = data & (1 << EVENT_BITS) - 1
        elif address == COUNTER_CLEAR:
            self.counter_clear = bool(data & 1)
        elif address == SESSION_KILL_LO:
            self.session_kill = (self.session_kill & ~MASK32 | data) & kill_mask
        elif address == SESSION_KILL_HI:
            self.session_kill = (self.session_kill & MASK32 | data << 32) & kill_mask
        elif address == ADJUST_TARGET:
            self.adjust_target = data & 0x800001FF
        elif address == ADJUST_DELTA_LO:
            self.adjust_delta_low = data
        elif address == ADJUST_DELTA_HI:
            self.adjust_delta_high = data
        elif address == ADJUST_COMMAND:
            if self.adjust_target is None or self.adjust_delta_low is None or self.adjust_delta_high is None:
                raise ModelError("ADJUST_COMMAND with its target or delta never written")
            used, index = self.adjust_target >> 31, self.adjust_target & 0x1FF
            if index >= (self.build.sessions if used else 2 * self.build.instruments):
                raise ModelError(f"adjustment of entry {index} that the build does not have")
            delta = to_signed64(self.adjust_delta_high << 32 | self.adjust_delta_low)
            self.adjust_pending = (self.cycle + 1, used, index, delta)
            self.adjust_taken = None

    def read_candidates(self, address, first, last):
        """Return (response, candidates, wide) for a read sampled in cycles first to last. A candidate
        is None (not checked), a value or (value, bits that may differ); wide names a 64-bit value."""
        kind, key = self.decode(address)
        first -= READ_SLACK
        if kind == "slverr":
            return SLVERR, [None], None
        if kind == "reserved":
            return OKAY, [0], None
        if kind == "register":
            return (OKAY,) + self._register_candidates(address, first, last)
        if kind == "desc":
            session, template, word = key
            value = self.desc_words.get((session, template), {}).get(word)
            if word == DESC_CONTROL and value is not None:
                value = value & 0x3FFFFFFF | self.desc_valid.get((session, template), 0) << 31
            return OKAY, [value], None
        if kind == "instr":
            instrument, word = key
            if word == INSTR_ENABLE:
                return OKAY, [self.instr_enable[instrument]], None
            words = self.instr_words.get(instrument, {})
            if word in (INSTR_MAX_NOTIONAL_LO, INSTR_MAX_NOTIONAL_HI):
                return OKAY, [words.get("notional")], ("notional", instrument, word == INSTR_MAX_NOTIONAL_HI)
            return OKAY, [words.get(word)], None
        if kind == "session":
            session, word = key
            if word in (SESSION_CREDIT_LO, SESSION_CREDIT_HI):
                return OKAY, [self.credit[session]], ("credit", session, word == SESSION_CREDIT_HI)
            if word == SESSION_RATE:
                return OKAY, [self.rate[session]], None
            if word == SESSION_BURST:
                return OKAY, [self.burst[session]], None
            if word == SESSION_TOKENS:
                return OKAY, self.tokens[session].window(first, last), None
            return OKAY, self.used[session].window(first, last), ("used", session, word == SESSION_USED_HI)
        index, high = key
        return OKAY, self.exposure[index].window(first, last), ("exposure", index, bool(high))

    def _register_candidates(self, address, first, last):
        fixed = {ID: ID_VALUE, BUILD: self.build.build_register, CONTROL: self.enable | self.kill << 1,
                 SETTLE_TIME: self.settle_time, TICK_INCREMENT: self.tick_increment,
                 TICK_MODULUS: self.tick_modulus, IRQ_ENABLE: self.irq_enable,
                 SESSION_KILL_LO: self.session_kill & MASK32, SESSION_KILL_HI: self.session_kill >> 32,
                 ADJUST_TARGET: self.adjust_target, ADJUST_DELTA_LO: self.adjust_delta_low,
                 ADJUST_DELTA_HI: self.adjust_delta_high, COUNTER_CLEAR: None, ADJUST_COMMAND: None}
        if address in fixed:
            return [fixed[address]], None
        if address == STATUS:
            return self.status_history.window(first, last), None
        if address == EVENTS:
            return self.events_history.window(first, last), None
        name = COUNTER_ADDRESSES.get(address)
        if name is not None:
            # A counter read counts the events up to two cycles before its read handshake
            handshake = first + READ_SLACK
            return self.counters[name].window(handshake - 1, handshake - 1), None
        return [0], None

    def _check_read(self, data, response):
        """Check a read response against the read in flight."""
        address, first = self.read_address, self.read_first
        self.read_address = None
        if address is None:
            self._error("read response with no read in flight")
            return
        expected, candidates, wide = self.read_candidates(address, first, self.cycle)
        if response != expected:
            self._error(f"read 0x{address:05x}: response {response}, expected {expected}")
            return
        if wide is None:
            if not any(matches(c, data) for c in candidates):
                self._error(f"read 0x{address:05x}: 0x{data:08x}, expected one of {self._show(candidates)}")
            return
        name, index, high = wide
        if not high:
            kept = [c for c in candidates if c is None or c & MASK32 == data]
            self.captured = ((name, index), kept)
            if not kept:
                self._error(f"read 0x{address:05x} (low word): 0x{data:08x}, expected one of "
                            f"{self._show(candidates)}")
            return
        captured, self.captured = self.captured, None
        if captured is None or captured[0] != (name, index):
            return
        highs = [None if c is None else c >> 32 & MASK32 for c in captured[1]]
        if not any(matches(h, data) for h in highs):
            self._error(f"read 0x{address:05x} (high word): 0x{data:08x}, expected one of {self._show(highs)}")

    @staticmethod
    def _show(values):
        shown = []
        for value in values[:6]:
            if value is None or isinstance(value, tuple) and value[0] is None:
                shown.append("any")
            elif isinstance(value, tuple):
                shown.append(f"0x{value[0] & MASK64:x} (bits 0x{value[1]:x} free)")
            else:
                shown.append(f"0x{value & MASK64:x}")
        return "[" + ", ".join(shown) + "]"

    # One cycle

    def step(self, inputs):
        """Take one cycle's inputs and return the outputs expected in it."""
        out = Outputs()
        n = self.cycle
        if inputs.rst:
            out.readies_low = True
            out.check_verdict = False
            self.rst_prev = True
            if inputs.write is not None or inputs.read is not None:
                self._error("AXI4-Lite handshake while rst is high")
            self.write_expect = self.read_address = self.captured = None
            self._reset_state()
            self._record_status()
            self.cycle += 1
            return out
        out.readies_low = self.rst_prev
        self.rst_prev = False
        self.new_events = 0
        self.events_clear = 0
        self.counter_clear = False
        self.counter_base = dict(self.counter_values)

        # Interrupt of the next cycle from the bits and enables held in this one
        value, loose = self.events_value
        enabled = self.irq_enable
        next_irq = 1 if value & enabled else (None if loose & enabled else 0)

        # Drain after reset
        drain_abort = False
        drain_cycle = self.draining
        if self.draining:
            if inputs.trig_ready:
                self.draining = False
                self.drain_end = n
            else:
                drain_abort = True

        # Flop outputs and the masked commit
        order = self.flop_order
        touch_now = bool(inputs.field_valid and order is not None and order.open
                         and self._field_touches(order, inputs.field_offset))
        engine_rst = bool(inputs.engine_rst)
        out.decision_commit = int(self.commit_flop and not touch_now and not engine_rst)
        out.decision_abort = int((self.abort_flop or drain_abort) and not engine_rst)
        out.verdict = self.verdict_flop
        out.irq = self.irq_reg
        forwarded = None
        if engine_rst:
            pass
        elif self.commit_flop:
            if touch_now:
                order.masked_cycles.append(n)
                self.masked_total += 1
            else:
                forwarded = "commit"
        elif self.abort_flop:
            forwarded = "abort"

        # Settings held in this cycle
        self.held_cfg = (self.enabled, self.kill, self.session_kill)

        # Engine reset drops the records and the open order
        if engine_rst:
            self.new_events |= 1 << EVENT_ENGINE_RESET
            if inputs.trig_valid and inputs.trig_ready:
                raise ModelError("trigger handshake during engine_rst")
            for dropped in self.records:
                dropped.has_record = False
            self.records = []
            if self.open_order is not None:
                self.open_order.open = False
                self.open_order = None

        # Cycle 3 tells a refused order from an accepted one
        live = self.open_order
        if live is not None and n - live.n0 == 3:
            if inputs.trig_ready:
                live.refused = True
                live.open = False
                self.open_order = None
            else:
                live.accepted = True

        # Evaluation E(n) starts from the state held in this cycle
        live = self.open_order
        if live is not None and n - live.n0 >= 2 and live.early_code == PASS:
            self.pending_evaluations.append((live, self._snapshot(live)))

        # Tracked handshake
        handshake = bool(inputs.trig_valid and inputs.trig_ready and not engine_rst)
        new_order = None
        if handshake:
            if self.open_order is not None:
                raise ModelError(f"trigger handshake while order {self.open_order.number} is open")
            desc = self.descriptor(inputs.trig_session, inputs.trig_template)
            self.order_count += 1
            new_order = Order(number=self.order_count, n0=n, session=inputs.trig_session,
                              template=inputs.trig_template, desc=desc,
                              limits=self.instrument_limits(desc.instrument, inputs.trig_session))
            if desc.valid:
                new_order.price_set = desc.price_constant
                new_order.quantity_set = desc.quantity_constant
                if desc.price_constant:
                    new_order.price = desc.value_of(desc.price_word)
                if desc.quantity_constant:
                    new_order.quantity = desc.value_of(desc.quantity_word)
            self.orders.append(new_order)
            if len(self.orders) > 64:
                del self.orders[:32]
            self.open_order = new_order
            self._count("triggers")

        # Late field, applied before a decision of the same cycle
        target = self.open_order
        touch = False
        if inputs.field_valid and target is not None:
            touch = self._apply_field(target, inputs.field_offset, inputs.field_data)

        # Strategy decision
        if inputs.decision_commit or inputs.decision_abort:
            kind = "abort" if inputs.decision_abort else "commit"
            if not engine_rst and target is not None and target.strategy is None:
                target.strategy = kind
                target.strategy_cycle = n
            else:
                self._count("decision_drops")
                self.new_events |= 1 << EVENT_DECISION_DROP

        # Forwarded decision closes the order
        next_verdict = None
        if forwarded is not None:
            order.forwarded = forwarded
            order.forward_cycle = n
            order.verdict_code = self.flop_code
            order.open = False
            if self.open_order is order:
                self.open_order = None
            next_verdict = (self.flop_code, order.session, order.template)
            self.forward_log.append((n, order.number, forwarded, self.flop_code))
            if forwarded == "commit":
                self.commit_add = order
                order.commit_quantity = order.quantity
                order.commit_notional = order.price * order.quantity

        # Engine result, matched before this cycle's new record is taken
        undo = None
        if inputs.result_valid:
            undo = self._result(inputs.result_code, inputs.result_session)
        if new_order is not None:
            self.records.append(new_order)
            if len(self.records) > 4:
                self._error(f"{len(self.records)} orders await results, beyond the bound of four")

        # Exposure store: cycle 1 of an order, commit add, undo, adjustment
        take = give = None
        blocked = any(o.n0 == n - 1 for o in self.orders[-2:])
        if self.commit_add is not None and self.commit_add.forward_cycle == n - 1:
            added, self.commit_add = self.commit_add, None
            if blocked:
                raise ModelError(f"commit add of order {added.number} meets cycle 1 of an order")
            self._store_add("commit", 2 * added.desc.instrument + added.desc.side, added.session,
                            added.commit_quantity, added.commit_notional)
            take = added.session
        elif not blocked and self.undos and self.undos[0][0] <= n:
            _, undone = self.undos.popleft()
            self._store_add("undo", 2 * undone.desc.instrument + undone.desc.side, undone.session,
                            -undone.commit_quantity, -undone.commit_notional)
            give = undone.session
            self._count("undos")
        elif not blocked and self.adjust_pending is not None and self.adjust_pending[0] <= n \
                and self.clear_left == 0:
            _, used, index, delta = self.adjust_pending
            self.adjust_pending = None
            self.adjust_taken = n
            if used:
                self._store_add("adjust", None, index, 0, delta)
            else:
                self._store_add("adjust", index, None, delta, 0)
        if undo is not None:
            self.undos.append((n + 1, undo))

        # Trigger-time checks use the settings and the bucket held in cycle 1
        for candidate in self.orders[-2:]:
            if candidate.n0 == n - 1 and candidate.early_code is None:
                self._early_checks(candidate)
        self._rate_cycle(take, give)

        # Finish E(n-1) with the store as updated in this cycle; it is ready in cycle n + 5
        waiting = []
        for item in self.pending_evaluations:
            if item[1].t == n - 1:
                item[0].verdicts[n + 5] = self._evaluate(item[0], item[1])
            else:
                waiting.append(item)
        self.pending_evaluations = waiting

        # Decision flops of the next cycle
        self.commit_flop = self.abort_flop = False
        self.flop_code = self.flop_order = None
        if self.open_order is not None and not engine_rst:
            self._decide(self.open_order, n, touch)

        # Verdict port, and the counts and events of this cycle's verdict
        self.verdict_flop = next_verdict
        if out.verdict is not None:
            self._count("verdict%d" % out.verdict[0])
            if 1 <= out.verdict[0] <= 11:
                self.new_events |= 1 << EVENT_REJECT

        # Host transfers
        if inputs.write_response is not None:
            self._check_write_response(inputs.write_response)
        if inputs.read_response is not None:
            self._check_read(*inputs.read_response)
        if inputs.write is not None:
            if self.write_expect is not None or self.read_address is not None:
                self._error("write handshake with a transfer outstanding")
            address, data, strobes = inputs.write
            self.write_expect = (address, self._write(address, data, strobes), n)
        if inputs.read is not None:
            if self.read_address is not None or self.write_expect is not None:
                self._error("read handshake with a transfer outstanding")
            self.read_address = inputs.read
            self.read_first = n

        # Counter clear
        if self.counter_clear:
            for name in COUNTER_NAMES:
                self.counter_values[name] = (self.counter_values[name] - self.counter_base[name]) & MASK32
                self.counters[name].set(n + 1, self.counter_values[name])

        self._events_cycle(n)
        self.irq_reg = next_irq

        # Store clear, drain and SETTLED
        clear_cycle = self.clear_left > 0
        if self.clear_left > 0:
            self.clear_left -= 1
            if self.clear_left == 0:
                self.clear_end = n + 1
        if drain_cycle or clear_cycle or handshake:
            self.settle_count = 0
        else:
            self.settle_count += 1
        if not self.settled and self.settle_count >= self.settle_time:
            self.settled = True
            self.settled_cycle = n + 1
        self._record_status()
        self.cycle += 1
        return out

    def _check_write_response(self, response):
        if self.write_expect is None:
            self._error("write response with no write in flight")
            return
        address, expected, _ = self.write_expect
        self.write_expect = None
        if response != expected:
            self._error(f"write 0x{address:05x}: response {response}, expected {expected}")
        if address == ADJUST_COMMAND and expected == OKAY and (
                self.adjust_taken is None or self.adjust_taken >= self.cycle):
            self._error("ADJUST_COMMAND answered before the store took the adjustment")

    def _early_checks(self, order):
        enabled, kill, session_kill = self.held_cfg
        tokens = self.token_values[order.session]
        if not enabled or kill:
            code = DISABLED
        elif session_kill >> order.session & 1:
            code = SESSION_KILLED
        elif not order.desc.valid:
            code = NO_DESCRIPTOR
        elif not order.limits.enable:
            code = INSTRUMENT_BLOCKED
        elif tokens is None:
            raise ModelError(f"order {order.number} checks the bucket of session {order.session}, never known")
        elif tokens < 256:
            code = RATE
        else:
            code = PASS
        order.early_code = code

    def _decide(self, order, n, touch):
        """Set the decision flops at the end of cycle n for the open order."""
        age = n - order.n0
        if age < 3:
            return
        if age == 3 and order.early_code != PASS:
            self._set_flop("abort", order, order.early_code)
            return
        if order.strategy == "abort":
            if order.strategy_cycle == n or age == 3:
                self._set_flop("abort", order, STRATEGY_ABORT)
            return
        if order.strategy != "commit":
            return

        # A disable or a kill stops a commit that the gate holds, whatever the verdict
        enabled, kill, session_kill = self.held_cfg
        if not enabled or kill:
            self._set_flop("abort", order, DISABLED)
            return
        if session_kill >> order.session & 1:
            self._set_flop("abort", order, SESSION_KILLED)
            return
        if touch:
            return
        verdict = order.verdicts.get(n)
        if verdict is None or verdict.version != order.version:
            return
        self._set_flop("commit" if verdict.code == PASS else "abort", order, verdict.code)

    def _set_flop(self, kind, order, code):
        self.commit_flop = kind == "commit"
        self.abort_flop = kind == "abort"
        self.flop_code = code
        self.flop_order = order

    def _result(self, code, session):
        """Count and match one engine result; return the order to undo, if any."""
        if code in (COMMITTED, ABORTED):
            self._count("committed" if code == COMMITTED else "aborted")
            # A record counts as accepted from cycle 3 of its order
            candidates = [r for r in self.records if r.accepted]
        elif code in REFUSALS:
            self._count("refused")
            candidates = [r for r in self.records if r.refused]
        else:
            self._count("forced" if code in FORCED else "other")
            return None
        if not candidates:
            self._count("result_drops")
            self.new_events |= 1 << EVENT_RESULT_DROP
            return None
        record = candidates[0]
        if code in (COMMITTED, ABORTED) and record.forwarded is None:
            # The oldest accepted record is undecided, so the result cannot be its own: dropped with its
            # count and event, and a mismatch
            self._count("result_drops")
            self.new_events |= 1 << EVENT_MISMATCH | 1 << EVENT_RESULT_DROP
            return None
        self.records.remove(record)
        record.has_record = False
        record.result_code = code
        record.result_cycle = self.cycle
        mismatch = record.session != session
        if code == COMMITTED and record.forwarded != "commit":
            mismatch = True
        if mismatch:
            self.new_events |= 1 << EVENT_MISMATCH
        return record if record.forwarded == "commit" and code != COMMITTED else None

    def _events_cycle(self, n):
        """Set and clear the sticky events of this cycle."""
        for bit in range(EVENT_BITS):
            if self.new_events >> bit & 1:
                self.event_cycles[bit] = n
        for bit in range(EVENT_BITS):
            if self.events_clear >> bit & 1:
                last = self.event_cycles[bit]
                if last is not None and n - last <= 2 and last != n:
                    # The specification does not fix how many cycles an event takes to reach its bit
                    self.events[bit] = None
                else:
                    self.events[bit] = 0
            if self.new_events >> bit & 1:
                self.events[bit] = 1
        value, loose = 0, 0
        for bit in range(EVENT_BITS):
            if self.events[bit] is None:
                loose |= 1 << bit
            elif self.events[bit]:
                value |= 1 << bit
        self.events_value = (value, loose)
        self.events_history.set(n + 1, (value, loose) if loose else value)

    def _record_status(self):
        value = (int(self.draining) | int(self.settled) << 1 | self.enabled << 2
                 | int(self.clear_left > 0) << 3)
        loose = 0
        if self.settle_uncertain():
            loose |= 0b0110
        near_end = self.clear_left > 0 and self.clear_left <= READ_SLACK
        if near_end or (self.clear_end is not None and self.cycle + 1 - self.clear_end <= READ_SLACK):
            loose |= 0b1000
        self.status_history.set(self.cycle + 1, (value, loose) if loose else value)
