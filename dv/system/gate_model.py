# Risk gate expectation model

from dataclasses import dataclass, field, replace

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
VERDICT_CODES = 13
VERDICT_NAMES = ("PASS", "DISABLED", "SESSION_KILLED", "NO_DESCRIPTOR", "INSTRUMENT_BLOCKED", "RATE", "FIELD",
                 "QUANTITY", "PRICE", "NOTIONAL", "POSITION", "CREDIT", "STRATEGY_ABORT")
TRIGGER_TIME = (DISABLED, SESSION_KILLED, NO_DESCRIPTOR, INSTRUMENT_BLOCKED, RATE)

# Registers
REG_ID = 0x00000
REG_BUILD = 0x00004
REG_CONTROL = 0x00010
REG_STATUS = 0x00014
REG_SETTLE_TIME = 0x00018
REG_TICK_INCREMENT = 0x0001C
REG_TICK_MODULUS = 0x00020
REG_EVENTS = 0x00024
REG_IRQ_ENABLE = 0x00028
REG_COUNTER_CLEAR = 0x0002C
REG_SESSION_KILL_LO = 0x00030
REG_SESSION_KILL_HI = 0x00034
REG_ADJUST_TARGET = 0x00040
REG_ADJUST_DELTA_LO = 0x00044
REG_ADJUST_DELTA_HI = 0x00048
REG_ADJUST_COMMAND = 0x0004C
REG_VERDICT_COUNT = 0x00100
REG_RESULT_COMMITTED = 0x00140
REG_RESULT_ABORTED = 0x00144
REG_RESULT_REFUSED = 0x00148
REG_RESULT_FORCED = 0x0014C
REG_RESULT_OTHER = 0x00150
REG_DECISION_DROPS = 0x00160
REG_RESULT_DROPS = 0x00164
REG_UNDOS = 0x00168
REG_TRIGGERS = 0x0016C
DESC_BASE = 0x10000
INSTR_BASE = 0x20000
SESSION_BASE = 0x30000
EXPOSURE_BASE = 0x40000

ID_VALUE = 0x434F5247
CONTROL_ENABLE = 0x1
CONTROL_KILL = 0x2
STATUS_DRAINING = 0x1
STATUS_SETTLED = 0x2
STATUS_ENABLED = 0x4
STATUS_CLEARING = 0x8
SETTLE_TIME_RESET = 1024
TICK_INCREMENT_RESET = 64
TICK_MODULUS_RESET = 20625

EVENT_RESULT_DROP = 0x01
EVENT_DECISION_DROP = 0x02
EVENT_MISMATCH = 0x04
EVENT_REJECT = 0x08
EVENT_ENGINE_RESET = 0x10

COUNTER_NAMES = {REG_RESULT_COMMITTED: "RESULT_COMMITTED", REG_RESULT_ABORTED: "RESULT_ABORTED",
                 REG_RESULT_REFUSED: "RESULT_REFUSED", REG_RESULT_FORCED: "RESULT_FORCED",
                 REG_RESULT_OTHER: "RESULT_OTHER", REG_DECISION_DROPS: "DECISION_DROPS",
                 REG_RESULT_DROPS: "RESULT_DROPS", REG_UNDOS: "UNDOS", REG_TRIGGERS: "TRIGGERS"}

# Engine result codes
ENGINE_COMMITTED = 0
ENGINE_ABORTED = 1
ENGINE_REFUSALS = (2, 3, 4, 5, 6)
ENGINE_FORCED = (8, 9, 10, 11, 12, 13, 14)

# Decision timing in cycles after the handshake
FIRST_DECISION = 4
FIRST_VERDICT = 8
FIELD_TO_VERDICT = 7
STORE_TO_VERDICT = 5

MASK32 = 0xFFFFFFFF
INT64_MAX = (1 << 63) - 1
INT64_MIN = -(1 << 63)

COMMIT = "commit"
ABORT = "abort"


def desc_address(session, template):
    return DESC_BASE + 0x200 * session + 0x10 * template


def instr_address(instrument):
    return INSTR_BASE + 0x20 * instrument


def session_address(session):
    return SESSION_BASE + 0x20 * session


def exposure_address(instrument, side):
    return EXPOSURE_BASE + 0x10 * instrument + 0x8 * side


def touches(offset, value_offset):
    """True when a 4-byte field at offset shares a byte with the 4-byte value at value_offset."""
    return offset < value_offset + 4 and value_offset < offset + 4


def word_value(word, big_endian):
    """Value of a late field's data or a constant word, lane 0 at the lowest frame offset."""
    word &= MASK32
    if big_endian:
        return int.from_bytes(word.to_bytes(4, "little"), "big")
    return word


def value_word(value, big_endian):
    """Field data that carries value under the byte order."""
    value &= MASK32
    if big_endian:
        return int.from_bytes(value.to_bytes(4, "big"), "little")
    return value


def saturate(value):
    return max(INT64_MIN, min(INT64_MAX, value))


@dataclass
class Descriptor:
    valid: bool = False
    instrument: int = 0
    side: int = 0
    big_endian: bool = False
    price_offset: int = 0
    quantity_offset: int = 0
    price_constant: bool = False
    quantity_constant: bool = False
    price_word: int = 0
    quantity_word: int = 0

    def control_word(self):
        return ((self.price_offset & 0x1FF) | (self.quantity_offset & 0x1FF) << 9 | (self.instrument & 0xFF) << 18
                | self.side << 26 | int(self.big_endian) << 27 | int(self.price_constant) << 28
                | int(self.quantity_constant) << 29 | int(self.valid) << 31)

    def checked_offsets(self):
        return (self.price_offset, self.quantity_offset)


@dataclass
class Instrument:
    enable: bool = False
    max_quantity: int = 0
    price_low: int = 0
    price_high: int = 0
    max_notional: int = 0
    buy_limit: int = 0
    sell_limit: int = 0

    def limit(self, side):
        return self.sell_limit if side else self.buy_limit


@dataclass
class SessionLimits:
    credit: int = 0
    rate: int = 0
    burst: int = 0


@dataclass
class GateOrder:
    """What the model expects the gate to do with one tracked order."""

    t0: int
    session: int
    template: int
    refused: bool = False
    kind: str = None
    cycle: int = None
    code: int = None
    quantity: int = 0
    notional: int = 0
    instrument: int = 0
    side: int = 0
    forwarded_commit: bool = False
    trigger_time: bool = False
    notes: list = field(default_factory=list)

    @property
    def verdict_cycle(self):
        return None if self.cycle is None else self.cycle + 1


@dataclass
class Update:
    cycle: int
    instrument: int
    side: int
    session: int
    quantity: int
    notional: int
    kind: str


class GateModel:
    """Configuration, exposure and counters of the gate as the specification gives them.

    The model is fed the configuration writes and, after a run, the stimulus seen at the gate's
    inputs in cycle order (handshakes, fields, strategy decisions, engine results). It then
    predicts each order's forwarded decision, its cycle and its verdict, the exposure and used
    notional, and the counters.
    """

    def __init__(self, sessions, templates, instruments):
        self.sessions_count = sessions
        self.templates_count = templates
        self.instruments_count = instruments
        self.enable = False
        self.kill = False
        self.session_kill = set()
        self.control_log = []
        self.descriptors = {}
        self.instruments = {}
        self.limits = {}
        self.exact_tokens = {}
        self.updates = []
        self.counters = {}
        self.verdict_counts = [0] * VERDICT_CODES
        self.events = 0
        self.reset_counters()

    # Configuration

    def reset(self):
        """Gate reset: bits, exposure, tokens and counters cleared, memories kept."""
        self.enable = False
        self.kill = False
        self.session_kill = set()
        self.control_log = []
        for descriptor in self.descriptors.values():
            descriptor.valid = False
        for instrument in self.instruments.values():
            instrument.enable = False
        self.updates = []
        self.exact_tokens = {}
        self.reset_counters()
        self.events = 0

    def reset_counters(self):
        self.counters = {address: 0 for address in COUNTER_NAMES}
        self.verdict_counts = [0] * VERDICT_CODES

    def set_control(self, cycle, enable=None, kill=None, session_kill=None):
        """Change the enable, global kill or session kill bits, held from cycle on (the cycle after the write)."""
        if enable is not None:
            self.enable = enable
        if kill is not None:
            self.kill = kill
        if session_kill is not None:
            self.session_kill = set(session_kill)
        self.control_log.append((cycle, self.enable, self.kill, frozenset(self.session_kill)))

    def control_at(self, cycle):
        """(enable, kill, killed sessions) as held in a cycle."""
        state = (False, False, frozenset())
        for start, enable, kill, killed in self.control_log:
            if start <= cycle:
                state = (enable, kill, killed)
        return state

    def live_code(self, session, cycle):
        """DISABLED or SESSION_KILLED when the bits held in a cycle stop a held commit, else None."""
        enable, kill, killed = self.control_at(cycle)
        if not enable or kill:
            return DISABLED
        if session in killed:
            return SESSION_KILLED
        return None

    def descriptor(self, session, template):
        return self.descriptors.setdefault((session, template), Descriptor())

    def instrument(self, index):
        return self.instruments.setdefault(index, Instrument())

    def session_limits(self, session):
        return self.limits.setdefault(session, SessionLimits())

    # Exposure

    def exposure(self, instrument, side, before=None):
        total = 0
        for update in self.updates:
            if update.instrument == instrument and update.side == side and (before is None or update.cycle <= before):
                total = saturate(total + update.quantity)
        return total

    def used(self, session, before=None):
        total = 0
        for update in self.updates:
            if update.session == session and (before is None or update.cycle <= before):
                total = saturate(total + update.notional)
        return total

    def tokens_at(self, session, cycle):
        """Tokens held in a cycle by a session whose refill is stopped, else None.

        exact_tokens[session] is (tokens, cycle): the bucket held from that cycle on, before takes and gives.
        """
        start = self.exact_tokens.get(session)
        if start is None:
            return None
        tokens, since = start
        cap = self.session_limits(session).burst
        for update in sorted(self.updates, key=lambda u: u.cycle):
            if update.session != session or not since <= update.cycle < cycle:
                continue
            tokens = tokens - 1 if update.kind == "add" else min(cap, tokens + 1)
        return tokens

    # Decisions

    def values(self, descriptor, fields, last_cycle):
        """Price, quantity, whether each was set and the field fault after the fields up to last_cycle."""
        price = word_value(descriptor.price_word, descriptor.big_endian) if descriptor.price_constant else None
        quantity = word_value(descriptor.quantity_word, descriptor.big_endian) if descriptor.quantity_constant else None
        fault = False
        for cycle, offset, data in fields:
            if cycle > last_cycle:
                break
            for constant, value_offset, name in ((descriptor.price_constant, descriptor.price_offset, "price"),
                                                 (descriptor.quantity_constant, descriptor.quantity_offset,
                                                  "quantity")):
                if not touches(offset, value_offset):
                    continue
                if constant or offset != value_offset:
                    fault = True
                elif name == "price":
                    price = word_value(data, descriptor.big_endian)
                else:
                    quantity = word_value(data, descriptor.big_endian)
        return price, quantity, fault

    def check(self, order, descriptor, instrument, limits, fields, verdict_cycle):
        """Code of the evaluation whose verdict is ready in verdict_cycle, and its quantity and notional."""
        enable, kill, killed = self.control_at(verdict_cycle - 6)
        if not enable or kill:
            return DISABLED, 0, 0
        if order.session in killed:
            return SESSION_KILLED, 0, 0
        price, quantity, fault = self.values(descriptor, fields, verdict_cycle - FIELD_TO_VERDICT)
        if price is None or quantity is None or fault:
            return FIELD, 0, 0
        notional = price * quantity
        if quantity == 0 or quantity > instrument.max_quantity:
            return QUANTITY, quantity, notional
        if price < instrument.price_low or price > instrument.price_high:
            return PRICE, quantity, notional
        if notional > instrument.max_notional:
            return NOTIONAL, quantity, notional
        seen = verdict_cycle - STORE_TO_VERDICT
        exposure = self.exposure(descriptor.instrument, descriptor.side, seen)
        loose = self.exposure(descriptor.instrument, descriptor.side)
        if exposure + quantity > instrument.limit(descriptor.side):
            if loose + quantity <= instrument.limit(descriptor.side):
                order.notes.append("POSITION depends on update timing")
            return POSITION, quantity, notional
        used = self.used(order.session, seen)
        if used + notional > limits.credit:
            if self.used(order.session) + notional <= limits.credit:
                order.notes.append("CREDIT depends on update timing")
            return CREDIT, quantity, notional
        return PASS, quantity, notional

    def decide(self, order, settled, decision, fields):
        """Predict the forwarded decision, its cycle and the verdict of an accepted order.

        decision is (kind, cycle) of the strategy decision that applies to the order, or None;
        fields are (cycle, offset, data) of every field presented while the order may be open.
        """
        t0 = order.t0
        descriptor = replace(self.descriptor(order.session, order.template))
        instrument = replace(self.instrument(descriptor.instrument))
        limits = replace(self.session_limits(order.session))
        order.instrument = descriptor.instrument
        order.side = descriptor.side
        tokens = self.tokens_at(order.session, t0 + 1)

        # Trigger-time checks
        code = None
        enable, kill, killed = self.control_at(t0 + 1)
        if not (enable and settled) or kill:
            code = DISABLED
        elif order.session in killed:
            code = SESSION_KILLED
        elif not descriptor.valid:
            code = NO_DESCRIPTOR
        elif not instrument.enable:
            code = INSTRUMENT_BLOCKED
        elif tokens is not None and tokens < 1:
            code = RATE
        if code is not None:
            order.kind, order.cycle, order.code = ABORT, t0 + FIRST_DECISION, code
            order.trigger_time = True
            return order
        if decision is None:
            order.notes.append("never decided by the strategy")
            return order
        kind, cycle = decision
        if kind != COMMIT:
            order.kind, order.cycle, order.code = ABORT, max(cycle + 1, t0 + FIRST_DECISION), STRATEGY_ABORT
            return order

        # Commit held for a current verdict, or stopped by a kill or disable
        touching = [c for c, offset, _ in fields
                    if any(touches(offset, value) for value in descriptor.checked_offsets())]
        t = max(cycle + 1, t0 + FIRST_DECISION)
        while True:
            code = self.live_code(order.session, t - 1)
            if code is not None:
                quantity = notional = 0
                break
            if t - 1 >= t0 + FIRST_VERDICT and not [c for c in touching if t - FIELD_TO_VERDICT <= c < t]:
                code, quantity, notional = self.check(order, descriptor, instrument, limits, fields, t - 1)
                if code != PASS or t not in touching:
                    break
            t += 1
        order.kind = COMMIT if code == PASS else ABORT
        order.cycle, order.code = t, code
        order.quantity, order.notional = quantity, notional
        if order.kind == COMMIT:
            order.forwarded_commit = True
            self.updates.append(Update(t + 1, descriptor.instrument, descriptor.side, order.session, quantity,
                                       notional, "add"))
        return order

    def undo(self, order, cycle):
        """Record the undo of an order's commit, taken by the store in cycle."""
        self.updates.append(Update(cycle, order.instrument, order.side, order.session, -order.quantity,
                                   -order.notional, "undo"))
        self.counters[REG_UNDOS] += 1

    def count_verdict(self, code):
        self.verdict_counts[code] += 1
        if code not in (PASS, STRATEGY_ABORT):
            self.events |= EVENT_REJECT

    def count_result(self, code):
        if code == ENGINE_COMMITTED:
            self.counters[REG_RESULT_COMMITTED] += 1
        elif code == ENGINE_ABORTED:
            self.counters[REG_RESULT_ABORTED] += 1
        elif code in ENGINE_REFUSALS:
            self.counters[REG_RESULT_REFUSED] += 1
        elif code in ENGINE_FORCED:
            self.counters[REG_RESULT_FORCED] += 1
        else:
            self.counters[REG_RESULT_OTHER] += 1


@dataclass
class Record:
    key: object
    t0: int
    session: int
    refused: bool
    decided: int = None
    commit: bool = False


@dataclass
class Match:
    """What the tracker does with one engine result."""

    cycle: int
    code: int
    key: object = None
    dropped: bool = False
    mismatch: bool = False


def match_results(orders, results, resets):
    """Follow the tracker over tracked orders and observed results, cycle by cycle.

    orders are (key, t0, session, refused, forward cycle or None, forwarded commit), results are
    (cycle, code, session) and resets are (first, end) cycles in which every record is dropped.
    In a cycle the refusal marks come first, then the results, then the decisions forwarded and
    the new handshakes. A record is taken as accepted or refused from cycle 3 of its order on.
    Returns one Match per final result, in cycle order.
    """
    records = []
    events = {}
    for key, t0, session, refused, forward, commit in orders:
        record = Record(key, t0, session, refused)
        events.setdefault(t0, []).append(("handshake", record))
        if forward is not None:
            events.setdefault(forward, []).append(("forward", (record, commit)))
    for cycle, code, session in results:
        events.setdefault(cycle, []).append(("result", (code, session)))
    for first, _ in resets:
        events.setdefault(first, [])
    matches = []
    for cycle in sorted(events):
        if any(first <= cycle < end for first, end in resets):
            records = []
            continue
        for kind, item in events[cycle]:
            if kind != "result":
                continue
            code, session = item
            if code not in (ENGINE_COMMITTED, ENGINE_ABORTED) + ENGINE_REFUSALS:
                continue
            match = Match(cycle, code)
            matches.append(match)
            # Cycle 3 of an order tells accepted from refused, so a younger record is neither
            known = [r for r in records if r.t0 + 3 <= cycle]
            candidates = [r for r in known if r.refused == (code in ENGINE_REFUSALS)]
            if not candidates:
                match.dropped = True
                continue
            record = candidates[0]
            if code not in ENGINE_REFUSALS and record.decided is None:
                match.dropped = match.mismatch = True
                continue
            records.remove(record)
            match.key = record.key
            match.mismatch = record.session != session or (code == ENGINE_COMMITTED and not record.commit)
        for kind, item in events[cycle]:
            if kind == "forward":
                record, commit = item
                record.decided, record.commit = cycle, commit
            elif kind == "handshake":
                records.append(item)
    return matches
