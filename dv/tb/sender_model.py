# Retransmission and timer reference model

from dataclasses import dataclass, field

from .model import ACK, FIN, HEADER_BYTES, PSH, RST, SYN, seq_add, seq_diff

CLOCK_HZ = 322265625

# Timer and status registers
REG_TICK_INCREMENT = 0x024
REG_TICK_MODULUS = 0x028
REG_RTO_MIN = 0x02C
REG_RTO_MAX = 0x030
REG_RTO_INITIAL = 0x034
REG_RETRY_LIMIT = 0x038
REG_DELACK_TIME = 0x03C
REG_KEEPALIVE_IDLE = 0x040
REG_KEEPALIVE_INTERVAL = 0x044
REG_KEEPALIVE_COUNT = 0x048
REG_TIME_WAIT_TIME = 0x04C
REG_TIME_NOW = 0x050
REG_ERROR_STATUS = 0x080

TIMER_REGISTERS = {
    "tick_increment": REG_TICK_INCREMENT,
    "tick_modulus": REG_TICK_MODULUS,
    "rto_min": REG_RTO_MIN,
    "rto_max": REG_RTO_MAX,
    "rto_initial": REG_RTO_INITIAL,
    "retry_limit": REG_RETRY_LIMIT,
    "delack_time": REG_DELACK_TIME,
    "keepalive_idle": REG_KEEPALIVE_IDLE,
    "keepalive_interval": REG_KEEPALIVE_INTERVAL,
    "keepalive_count": REG_KEEPALIVE_COUNT,
    "time_wait_time": REG_TIME_WAIT_TIME,
}

TIMER_RESET = {
    "tick_increment": 64,
    "tick_modulus": 20625,
    "rto_min": 1000,
    "rto_max": 1000000,
    "rto_initial": 1000000,
    "retry_limit": 8,
    "delack_time": 200,
    "keepalive_idle": 0,
    "keepalive_interval": 1000000,
    "keepalive_count": 5,
    "time_wait_time": 1000000,
}

# Session registers past the first seven
SESSION_EVENTS = 0x1C
SESSION_LAST_ERROR = 0x20

# Session counters by byte offset
COUNTER_SEGMENTS_RETRANSMITTED = 0x18
COUNTER_RTO_TIMEOUTS = 0x1C
COUNTER_FAST_RETRANSMITS = 0x20
COUNTER_DUP_ACKS = 0x24

# Error status and session event bits
ERROR_RTX_GIVE_UP = 1 << 0
ERROR_KEEPALIVE_GIVE_UP = 1 << 1
EVENT_CLOSED = 1 << 3
EVENT_GIVE_UP = 1 << 4
LAST_ERROR_RTX_GIVE_UP = 2
LAST_ERROR_KEEPALIVE = 3

# A timer fires at the first wheel visit at or after its deadline, at most this late while a
# microsecond lasts at least WHEEL_CYCLES_PER_US cycles
WHEEL_LATE_US = 2
WHEEL_CYCLES_PER_US = 160

# RTT samples saturate at 20 bits
SAMPLE_MAX = (1 << 20) - 1

# RTO registers are clamped to this range
RTO_LIMITS = (50, 1000000)

# Retransmitted segments carry the FCS inside the cap
CAP_OVERHEAD = HEADER_BYTES + 4


class Tick:
    """The microsecond counter: a phase accumulator that adds increment every cycle.

    When the phase reaches modulus it loses modulus and TIME_NOW advances by one, so after n cycles
    from phase 0 TIME_NOW has advanced by floor(n * increment / modulus).
    """

    def __init__(self, increment=64, modulus=20625):
        if not 0 < increment < modulus:
            raise ValueError("the modulus must be above the increment")
        self.increment = increment
        self.modulus = modulus

    def us(self, cycles):
        """Microseconds counted in cycles cycles from phase 0."""
        return cycles * self.increment // self.modulus

    def cycles(self, us):
        """Fewest cycles from phase 0 after which us microseconds have been counted."""
        return -(-us * self.modulus // self.increment)

    def step(self, phase, now):
        """One cycle of the accumulator as (phase, TIME_NOW), for the self-test."""
        phase += self.increment
        if phase >= self.modulus:
            return phase - self.modulus, (now + 1) & 0xFFFFFFFF
        return phase, now

    @property
    def bounded(self):
        """True when a microsecond is long enough for the wheel to keep its lateness bound."""
        return self.modulus >= WHEEL_CYCLES_PER_US * self.increment

    def window(self, duration_us, slack_cycles=0):
        """Cycles from the arming cycle to the expiry of a timer of duration_us, as (earliest, latest).

        The arming cycle can fall anywhere within a microsecond, and the wheel can be late by up to
        WHEEL_LATE_US, so the expiry lies between duration - 1 and duration + 1 + WHEEL_LATE_US
        microseconds after the arm. slack_cycles covers building the frame that shows the expiry.
        With a sped-up tick the wheel has no bound, and latest is None.
        """
        earliest = self.cycles(max(duration_us - 1, 0))
        if not self.bounded:
            return earliest, None
        latest = self.cycles(duration_us + 1 + WHEEL_LATE_US) + slack_cycles
        return earliest, latest


def clamp_rto(value, minimum, maximum):
    """Clamp to RTO_MIN and RTO_MAX; a maximum below the minimum wins."""
    return min(max(value, minimum), maximum)


def rto_register(value):
    """Value an RTO register takes when written (RTO_MIN, RTO_MAX and RTO_INITIAL are clamped)."""
    return min(max(value, RTO_LIMITS[0]), RTO_LIMITS[1])


class RtoEstimator:
    """RFC 6298 with a 1 us granularity in fixed point.

    SRTT is kept in eighths and RTTVAR in quarters of a microsecond, every division is an arithmetic
    shift right, and a sample saturates at 2^20 - 1 us. RTO = SRTT + max(1, 4 RTTVAR), and 4 RTTVAR
    is the quarter-microsecond value itself.
    """

    def __init__(self, initial=1000000, minimum=1000, maximum=1000000):
        self.minimum = minimum
        self.maximum = maximum
        self.srtt8 = None
        self.rttvar4 = None
        self.base = clamp_rto(initial, minimum, maximum)
        self.backoff = 0

    @property
    def srtt(self):
        return None if self.srtt8 is None else self.srtt8 / 8

    @property
    def rttvar(self):
        return None if self.rttvar4 is None else self.rttvar4 / 4

    def sample(self, rtt):
        """Take one RTT sample in us and return the new RTO."""
        rtt = min(rtt, SAMPLE_MAX)
        if self.srtt8 is None:
            self.srtt8 = rtt << 3
            self.rttvar4 = rtt << 1
        else:
            error8 = (rtt << 3) - self.srtt8
            self.rttvar4 += ((abs(error8) >> 1) - self.rttvar4) >> 2
            self.srtt8 += error8 >> 3
        self.base = clamp_rto((self.srtt8 >> 3) + max(1, self.rttvar4), self.minimum, self.maximum)
        self.backoff = 0
        return self.base

    @property
    def rto(self):
        """The RTO with the current backoff applied."""
        value = self.base
        for _ in range(self.backoff):
            value = min(2 * value, self.maximum)
        return value

    def expire(self):
        """Apply an expiry: the next interval doubles, up to the maximum."""
        self.backoff += 1
        return self.rto

    def restart(self):
        self.backoff = 0


def rto_intervals(rto, maximum, retry_limit):
    """Intervals between the arm and each expiry while nothing is acknowledged.

    The first retry_limit expiries each start a go-back; the last one is the give-up.
    """
    out = []
    value = rto
    for _ in range(retry_limit + 1):
        out.append(value)
        value = min(2 * value, maximum)
    return out


def probe_intervals(rto, maximum, count):
    """The first count zero-window probe intervals, doubling up to RTO_MAX without a limit of count."""
    out = []
    value = rto
    for _ in range(count):
        out.append(value)
        value = min(2 * value, maximum)
    return out


def keepalive_times(idle, interval, count):
    """Times after the last received segment of every keepalive and, last, of the give-up."""
    interval = max(interval, 1)
    count = max(count, 1)
    return [idle + k * interval for k in range(count + 1)]


def max_payload(eff_mss, bg_cap):
    """Largest payload of a retransmitted data segment."""
    return min(eff_mss, bg_cap - CAP_OVERHEAD)


def split(start, end, size):
    """Segments (sequence number, length) that cover [start, end) from start in pieces of size."""
    out = []
    offset = 0
    total = seq_diff(end, start)
    while offset < total:
        length = min(size, total - offset)
        out.append((seq_add(start, offset), length))
        offset += length
    return out


def go_back(snd_una, snd_nxt, fin_sent, size):
    """Frames of a go-back with no ACK arriving: data segments, then the FIN when it was sent.

    Returns a list of (kind, sequence number, length) with kind "data" or "fin".
    """
    data_end = seq_add(snd_nxt, -1) if fin_sent else snd_nxt
    out = [("data", seq, length) for seq, length in split(snd_una, data_end, size)]
    if fin_sent:
        out.append(("fin", data_end, 0))
    return out


@dataclass
class SentSegment:
    """An engine frame as seen on the line, classified."""

    cycle: int
    end_cycle: int
    seq: int
    ack: int
    flags: int
    window: int
    payload: bytes
    kind: str = ""

    @property
    def end(self):
        return seq_add(self.seq, len(self.payload) + int(bool(self.flags & (SYN | FIN))))


def classify(seg, snd_nxt_before):
    """Name an engine segment by its flags and its place against SND.NXT before it was sent."""
    if seg.flags & RST:
        return "rst"
    if seg.flags & SYN:
        return "syn"
    if seg.flags & FIN:
        return "fin"
    if seg.payload:
        return "data" if seq_diff(seq_add(seg.seq, len(seg.payload)), snd_nxt_before) > 0 else "retransmit"
    if seg.flags == ACK and seq_add(seg.seq, 1) == snd_nxt_before:
        return "probe"
    return "ack"


@dataclass
class StreamCheck:
    """Checks engine data segments of one session against the bytes committed on it."""

    first_seq: int
    committed: bytes
    size: int
    fin_seq: int = None
    faults: list = field(default_factory=list)

    def data(self, segment, retransmitted):
        offset = seq_diff(segment.seq, self.first_seq)
        length = len(segment.payload)
        where = f"cycle {segment.cycle} seq {segment.seq:08x} length {length}"
        if offset < 0 or offset + length > len(self.committed):
            self.faults.append(f"{where}: data outside the committed stream (offset {offset},"
                               f" {len(self.committed)} bytes committed)")
            return
        if segment.payload != self.committed[offset:offset + length]:
            bad = next(i for i in range(length) if segment.payload[i] != self.committed[offset + i])
            self.faults.append(f"{where}: byte {offset + bad} is {segment.payload[bad]:02x}, committed"
                               f" {self.committed[offset + bad]:02x}")
        if retransmitted and length > self.size:
            self.faults.append(f"{where}: retransmitted segment above the limit of {self.size} bytes")
        if retransmitted and segment.flags != ACK | PSH:
            self.faults.append(f"{where}: retransmitted segment with flags {segment.flags:02x}")
        if self.fin_seq is not None and seq_diff(seq_add(segment.seq, length), self.fin_seq) > 0:
            self.faults.append(f"{where}: data covers the FIN at {self.fin_seq:08x}")


class DelayedAck:
    """Pending-ACK state of one session on the receive side.

    arrive() takes a segment that passed the session lookup and returns "now", "delay" or "none";
    sent() takes every engine frame with ACK set.
    """

    def __init__(self, delack_us, mss):
        self.delack_us = delack_us
        self.mss = mss
        self.full_segments = 0
        self.pending = False

    def arrive(self, new_bytes, in_order, fin=False, old=False):
        if fin or old or not in_order:
            return "now"
        if not new_bytes:
            return "none"
        if new_bytes >= self.mss:
            self.full_segments += 1
        if not self.delack_us or self.full_segments >= 2:
            return "now"
        self.pending = True
        return "delay"

    def sent(self):
        """An engine frame carrying the acknowledgment cancels the pending ACK."""
        self.pending = False
        self.full_segments = 0


class TimeWait:
    """TIME_WAIT of one session after RFC 9293.

    It starts when the peer's FIN moves the session into TIME_WAIT, and every FIN that the peer sends
    again is acknowledged and starts the time again. fin() takes the cycle in which a FIN took effect
    and returns the frame it draws.
    """

    def __init__(self, wait_us):
        self.wait_us = max(wait_us, 1)
        self.start = None

    def fin(self, cycle):
        self.start = cycle
        return "ack"

    def expiry_window(self, tick, slack_cycles=0):
        """Cycles (earliest, latest) in which the session becomes CLOSED, counted from cycle 0."""
        earliest, latest = tick.window(self.wait_us, slack_cycles)
        return self.start + earliest, None if latest is None else self.start + latest


@dataclass
class GoBackSpan:
    """A go-back seen on the line: the start of its first resent segment and of its last (None until seen)."""

    start: int
    end: int = None

    def state(self, cycle, before, after):
        """"in", "out" or "near" for an event in cycle, where near means within before cycles ahead of the
        last segment's start or after cycles behind it, because the go-back's end is not seen exactly."""
        if cycle < self.start:
            return "out"
        if self.end is None or cycle < self.end - before:
            return "in"
        return "near" if cycle <= self.end + after else "out"


def fast_retransmits(snd_una, snd_nxt, snd_wnd, wl1, wl2, writes, segments, spans, near=(300, 20)):
    """Replay one session's SND.NXT writes and received segments and classify every third duplicate ACK.

    writes are (cycle, new SND.NXT), segments (cycle in which the segment takes effect, Segment) with an
    unscaled window, spans the session's GoBackSpan list. A write is seen by a segment that takes effect
    in a later cycle. Returns (cycle, outcome) for each duplicate ACK that brings the count to 3 outside
    recovery: "fast" when a fast retransmit is taken and counted, "go-back" when it only enters recovery
    during a go-back, "closed" when the peer's zero window leaves it nothing to send, and "either" when it
    lies within near of a go-back's end. The FIN is not replayed, so data is taken to end at SND.NXT.
    """
    # A write in the cycle a segment takes effect counts as later
    events = [(cycle, 2, value) for cycle, value in writes] + [(cycle, 1, seg) for cycle, seg in segments]
    events.sort(key=lambda e: (e[0], e[1]))
    dup = 0
    recover = None
    out = []
    for cycle, kind, item in events:
        if kind == 2:
            snd_nxt = item
            continue
        seg = item
        if not seg.flags & ACK or seg.flags & (RST | SYN):
            continue
        una_before = snd_una
        if seq_diff(seg.ack, snd_una) > 0 and seq_diff(seg.ack, snd_nxt) <= 0:
            snd_una = seg.ack
            dup = 0
            if recover is not None and seq_diff(snd_una, recover) >= 0:
                recover = None
        elif seq_diff(seg.ack, snd_nxt) > 0:
            continue
        same = seg.window == snd_wnd
        if seq_diff(seg.ack, una_before) >= 0 and seq_diff(seg.ack, snd_nxt) <= 0 and \
                (seq_diff(seg.seq, wl1) > 0 or (seg.seq == wl1 and seq_diff(seg.ack, wl2) >= 0)):
            snd_wnd = seg.window
            wl1 = seg.seq
            wl2 = seg.ack
        if seg.payload or seg.flags & FIN or seg.ack != una_before or not same or una_before == snd_nxt:
            continue
        if dup == 3:
            continue
        dup += 1
        if dup == 3 and recover is None:
            recover = snd_nxt
            states = {span.state(cycle, *near) for span in spans}
            if "in" in states:
                out.append((cycle, "go-back"))
            elif snd_wnd == 0:
                out.append((cycle, "closed"))
            elif "near" in states:
                out.append((cycle, "either"))
            else:
                out.append((cycle, "fast"))
    return out
