# Coari-TOE reference model

import struct
from dataclasses import dataclass, field, replace

MASK32 = 0xFFFFFFFF

# Session states
CLOSED = 0
SYN_SENT = 1
ESTABLISHED = 2
FIN_WAIT_1 = 3
FIN_WAIT_2 = 4
CLOSING = 5
TIME_WAIT = 6
CLOSE_WAIT = 7
LAST_ACK = 8

# Result codes
COMMITTED = 0
ABORTED = 1
REFUSED_STATE = 2
REFUSED_CLOSING = 3
REFUSED_TEMPLATE = 4
REFUSED_MSS = 5
REFUSED_CREDIT = 6
FORCED_DEADLINE = 8
FORCED_RANGE = 9
FORCED_OVERLAP = 10
FORCED_PAD = 11
FORCED_COUNT = 12
FORCED_UNDECIDED = 13
FORCED_RESET = 14
RESULT_CODES = (0, 1, 2, 3, 4, 5, 6, 8, 9, 10, 11, 12, 13, 14)

# TCP flags
FIN = 0x01
SYN = 0x02
RST = 0x04
PSH = 0x08
ACK = 0x10

# Receive drop reasons
DROP_MAC_ERROR = 1
DROP_DEST_MAC = 2
DROP_ETHERTYPE = 3
DROP_IP_HEADER = 4
DROP_DEST_IP = 5
DROP_IP_CHECKSUM = 6
DROP_LENGTH = 7
DROP_TCP_CHECKSUM = 8
DROP_NO_SESSION = 9
DROP_SEQUENCE = 10
DROP_FIFO_FULL = 11
DROP_STATE = 12
DROP_REASONS = tuple(range(1, 13))

# Command codes and results
CMD_OPEN = 1
CMD_CLOSE = 2
CMD_ABORT = 3
CMD_DONE = 0
CMD_NOT_CLOSED = 1
CMD_NOT_OPEN = 2
CMD_BAD_PARAMETER = 3
CMD_UNSUPPORTED = 4
CMD_WRONG_STATE = 5

HEADER_BYTES = 54
TEMPLATE_BYTES = 256
MAX_FIELDS = 8
RX_FIFO_BYTES = 4096
RX_FIFO_PACKETS = 32
DEFAULT_PEER_MSS = 536
DELACK_TIME_RESET = 200
MAX_SCALE = 14

# Global registers
REG_ID = 0x000
REG_BUILD = 0x004
REG_LOCAL_MAC_LO = 0x010
REG_LOCAL_MAC_HI = 0x014
REG_LOCAL_IP = 0x018
REG_BG_CAP = 0x020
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
REG_ERROR_ENABLE = 0x084
REG_EVENT_ENABLE = 0x088
REG_IRQ_STATUS = 0x08C
REG_EVENT_SESSIONS_LO = 0x090
REG_EVENT_SESSIONS_HI = 0x094
REG_FIELD_DROPS = 0x0C0
REG_DECISION_DROPS = 0x0C4
REG_DROP_COUNT = 0x0C8
REG_OPEN_REMOTE_MAC_LO = 0x100
REG_OPEN_REMOTE_MAC_HI = 0x104
REG_OPEN_REMOTE_IP = 0x108
REG_OPEN_PORTS = 0x10C
REG_OPEN_MSS = 0x110
REG_OPEN_RCV_WINDOW = 0x114
REG_OPEN_RCV_SCALE = 0x118
REG_OPEN_ISN = 0x11C
REG_COMMAND = 0x140
REG_COMMAND_STATUS = 0x144

# Address windows
SESSION_BASE = 0x010000
SESSION_STRIDE = 64
COUNTER_BASE = 0x020000
DESC_BASE = 0x040000
TEMPLATE_BASE = 0x100000
RING_BASE = 0x180000
ADDRESS_SPACE = 0x200000

# Session register offsets
SESSION_STATE = 0x00
SESSION_SND_UNA = 0x04
SESSION_SND_NXT = 0x08
SESSION_SND_WND = 0x0C
SESSION_RCV_NXT = 0x10
SESSION_PEER = 0x14
SESSION_CREDIT = 0x18
SESSION_EVENTS = 0x1C
SESSION_LAST_ERROR = 0x20

# Session counters, by word
ORDERS_LAUNCHED = 0
ORDERS_COMMITTED = 1
ORDERS_ABORTED = 2
ORDERS_FORCED = 3
ORDERS_REFUSED = 4
BYTES_COMMITTED = 5
SEGMENTS_RETRANSMITTED = 6
RTO_TIMEOUTS = 7
FAST_RETRANSMITS = 8
DUP_ACKS = 9
SEGMENTS_RECEIVED = 10
BYTES_DELIVERED = 11
SEGMENTS_DROPPED = 12
COUNTERS = 13
COUNTER_NAMES = ("ORDERS_LAUNCHED", "ORDERS_COMMITTED", "ORDERS_ABORTED", "ORDERS_FORCED",
                 "ORDERS_REFUSED", "BYTES_COMMITTED", "SEGMENTS_RETRANSMITTED", "RTO_TIMEOUTS",
                 "FAST_RETRANSMITS", "DUP_ACKS", "SEGMENTS_RECEIVED", "BYTES_DELIVERED",
                 "SEGMENTS_DROPPED")

# ERROR_STATUS bits
ERROR_RTX_GIVE_UP = 0x01
ERROR_KEEPALIVE_GIVE_UP = 0x02
ERROR_RST_RECEIVED = 0x04
ERROR_FIFO_DROP = 0x08
ERROR_FORCED_ABORT = 0x10
ERROR_STRATEGY_DROP = 0x20
ERROR_MASK = 0x3F

# SESSION_EVENTS bits
EVENT_ESTABLISHED = 0x01
EVENT_PEER_FIN = 0x02
EVENT_RST = 0x04
EVENT_CLOSED = 0x08
EVENT_GIVE_UP = 0x10
EVENT_MASK = 0x1F

# SESSION_LAST_ERROR codes
LAST_ERROR_NONE = 0
LAST_ERROR_RST = 1
LAST_ERROR_RTX_GIVE_UP = 2
LAST_ERROR_KEEPALIVE = 3
LAST_ERROR_HOST_ABORT = 4

ID_VALUE = 0x434F4131
BG_CAP_RESET = 1518
BG_CAP_MIN = 64
RTO_LIMITS = (50, 1000000)

OKAY = 0
SLVERR = 2

# Writable fields of the RW registers
RW_MASKS = {
    REG_LOCAL_MAC_LO: 0xFFFFFFFF,
    REG_LOCAL_MAC_HI: 0x0000FFFF,
    REG_LOCAL_IP: 0xFFFFFFFF,
    REG_BG_CAP: 0x000007FF,
    REG_TICK_INCREMENT: 0x0000FFFF,
    REG_TICK_MODULUS: 0x0000FFFF,
    REG_RTO_MIN: 0x000FFFFF,
    REG_RTO_MAX: 0x000FFFFF,
    REG_RTO_INITIAL: 0x000FFFFF,
    REG_RETRY_LIMIT: 0x000000FF,
    REG_DELACK_TIME: 0x0000FFFF,
    REG_KEEPALIVE_IDLE: 0x7FFFFFFF,
    REG_KEEPALIVE_INTERVAL: 0x7FFFFFFF,
    REG_KEEPALIVE_COUNT: 0x000000FF,
    REG_TIME_WAIT_TIME: 0x7FFFFFFF,
    REG_ERROR_ENABLE: ERROR_MASK,
    REG_EVENT_ENABLE: EVENT_MASK,
    REG_OPEN_REMOTE_MAC_LO: 0xFFFFFFFF,
    REG_OPEN_REMOTE_MAC_HI: 0x0000FFFF,
    REG_OPEN_REMOTE_IP: 0xFFFFFFFF,
    REG_OPEN_PORTS: 0xFFFFFFFF,
    REG_OPEN_MSS: 0x000007FF,
    REG_OPEN_RCV_WINDOW: 0x3FFFFFFF,
    REG_OPEN_RCV_SCALE: 0x0000000F,
    REG_OPEN_ISN: 0xFFFFFFFF,
}
DESC_MASK = 0x01FF03FF

# Reset values of the RW registers that do not reset to zero
RESET_VALUES = {
    REG_BG_CAP: BG_CAP_RESET,
    REG_TICK_INCREMENT: 64,
    REG_TICK_MODULUS: 20625,
    REG_RTO_MIN: 1000,
    REG_RTO_MAX: 1000000,
    REG_RTO_INITIAL: 1000000,
    REG_RETRY_LIMIT: 8,
    REG_DELACK_TIME: 200,
    REG_KEEPALIVE_INTERVAL: 1000000,
    REG_KEEPALIVE_COUNT: 5,
    REG_TIME_WAIT_TIME: 1000000,
}


# Sequence arithmetic

def seq_diff(a, b):
    """Return a - b as a signed 32-bit value."""
    d = (a - b) & MASK32
    return d - (1 << 32) if d & 0x80000000 else d


def seq_lt(a, b):
    return seq_diff(a, b) < 0


def seq_le(a, b):
    return seq_diff(a, b) <= 0


def seq_max(a, b):
    return b if seq_lt(a, b) else a


def seq_min(a, b):
    return a if seq_lt(a, b) else b


def seq_add(a, n):
    return (a + n) & MASK32


# Checksum arithmetic

def fold(value):
    """Fold a sum of 16-bit words into 16 bits with end-around carry."""
    while value >> 16:
        value = (value & 0xFFFF) + (value >> 16)
    return value


def word_sum(data, start=0):
    """Unfolded sum of data as big-endian 16-bit words; start is the byte's parity in the word stream."""
    total = 0
    for i, byte in enumerate(data):
        total += byte << 8 if (start + i) % 2 == 0 else byte
    return total


def ones_sum(data):
    """Folded ones'-complement sum of data as checksum words, an odd last byte padded with zero."""
    return fold(word_sum(data))


def checksum(data):
    """Internet checksum (bitwise NOT of the folded sum)."""
    return ~ones_sum(data) & 0xFFFF


def ones_add(a, b):
    return fold(a + b)


def ip_checksum(header):
    header = bytearray(header)
    header[10:12] = b"\x00\x00"
    return checksum(bytes(header))


def pseudo_header(src_ip, dst_ip, tcp_length):
    return struct.pack(">IIBBH", src_ip, dst_ip, 0, 6, tcp_length)


def tcp_checksum(src_ip, dst_ip, segment):
    segment = bytearray(segment)
    segment[16:18] = b"\x00\x00"
    return checksum(pseudo_header(src_ip, dst_ip, len(segment)) + bytes(segment))


def tcp_checksum_ok(src_ip, dst_ip, segment):
    return ones_sum(pseudo_header(src_ip, dst_ip, len(segment)) + bytes(segment)) == 0xFFFF


def field_words_sum(offset, data):
    """Checksum contribution of a late field as the engine adds it (byte-swapped at an odd offset)."""
    lanes = data.to_bytes(4, "little")
    low = (lanes[0] << 8) | lanes[1]
    high = (lanes[2] << 8) | lanes[3]
    if offset % 2:
        low = ((low & 0xFF) << 8) | (low >> 8)
        high = ((high & 0xFF) << 8) | (high >> 8)
    return fold(low + high)


# Address formats

def mac_bytes(mac):
    return mac.to_bytes(6, "big")


def ip_str(ip):
    return ".".join(str((ip >> s) & 0xFF) for s in (24, 16, 8, 0))


# Frames

@dataclass
class Segment:
    """A parsed Ethernet, IPv4 and TCP frame."""

    dst_mac: int
    src_mac: int
    src_ip: int
    dst_ip: int
    sport: int
    dport: int
    seq: int
    ack: int
    flags: int
    window: int
    payload: bytes
    options: bytes = b""
    ip_total_length: int = 0
    ip_id: int = 0
    ip_flags: int = 0
    ttl: int = 0
    tos: int = 0
    ip_checksum_ok: bool = True
    tcp_checksum_ok: bool = True
    tcp_checksum: int = 0
    urgent: int = 0
    data_offset: int = 5

    def has(self, flag):
        return bool(self.flags & flag)

    def option_mss(self):
        return parse_options(self.options).get("mss")

    def option_scale(self):
        return parse_options(self.options).get("scale")


def parse_options(options):
    found = {}
    i = 0
    while i < len(options):
        kind = options[i]
        if kind == 0:
            break
        if kind == 1:
            i += 1
            continue
        if i + 1 >= len(options) or options[i + 1] < 2:
            break
        size = options[i + 1]
        body = options[i + 2:i + size]
        if kind == 2 and size == 4:
            found["mss"] = int.from_bytes(body, "big")
        if kind == 3 and size == 3:
            found["scale"] = body[0]
        i += size
    return found


def options_syn(mss=None, scale=None):
    """Encode MSS, NOP and window-scale options in the order the engine uses."""
    out = b""
    if mss is not None:
        out += struct.pack(">BBH", 2, 4, mss)
    if scale is not None:
        out += struct.pack(">BBBB", 1, 3, 3, scale)
    while len(out) % 4:
        out += b"\x00"
    return out


def build_frame(dst_mac, src_mac, src_ip, dst_ip, sport, dport, seq, ack, flags, window,
                payload=b"", options=b"", ip_id=0, ttl=64, tos=0, ip_flags=0x4000, urgent=0):
    """Return an Ethernet II frame (no FCS) with correct IPv4 and TCP checksums."""
    tcp_header_length = 20 + len(options)
    data_offset = tcp_header_length // 4
    tcp = struct.pack(">HHIIBBHHH", sport, dport, seq & MASK32, ack & MASK32, data_offset << 4,
                      flags, window, 0, urgent) + options + payload
    tcp = tcp[:16] + struct.pack(">H", tcp_checksum(src_ip, dst_ip, tcp)) + tcp[18:]
    total_length = 20 + len(tcp)
    ip = struct.pack(">BBHHHBBHII", 0x45, tos, total_length, ip_id, ip_flags, ttl, 6, 0,
                     src_ip, dst_ip)
    ip = ip[:10] + struct.pack(">H", ip_checksum(ip)) + ip[12:]
    return mac_bytes(dst_mac) + mac_bytes(src_mac) + b"\x08\x00" + ip + tcp


def parse_frame(frame):
    """Parse a frame into a Segment, or return None if it is not Ethernet, IPv4 and TCP."""
    if len(frame) < 54 or frame[12:14] != b"\x08\x00":
        return None
    ip = frame[14:34]
    total_length = int.from_bytes(ip[2:4], "big")
    tcp = frame[34:14 + total_length]
    if len(tcp) < 20:
        return None
    data_offset = tcp[12] >> 4
    src_ip = int.from_bytes(ip[12:16], "big")
    dst_ip = int.from_bytes(ip[16:20], "big")
    return Segment(
        dst_mac=int.from_bytes(frame[0:6], "big"),
        src_mac=int.from_bytes(frame[6:12], "big"),
        src_ip=src_ip,
        dst_ip=dst_ip,
        sport=int.from_bytes(tcp[0:2], "big"),
        dport=int.from_bytes(tcp[2:4], "big"),
        seq=int.from_bytes(tcp[4:8], "big"),
        ack=int.from_bytes(tcp[8:12], "big"),
        flags=tcp[13],
        window=int.from_bytes(tcp[14:16], "big"),
        payload=bytes(tcp[4 * data_offset:]),
        options=bytes(tcp[20:4 * data_offset]),
        ip_total_length=total_length,
        ip_id=int.from_bytes(ip[4:6], "big"),
        ip_flags=int.from_bytes(ip[6:8], "big"),
        ttl=ip[8],
        tos=ip[1],
        ip_checksum_ok=ones_sum(ip) == 0xFFFF,
        tcp_checksum_ok=tcp_checksum_ok(src_ip, dst_ip, tcp),
        tcp_checksum=int.from_bytes(tcp[16:18], "big"),
        urgent=int.from_bytes(tcp[18:20], "big"),
        data_offset=data_offset,
    )


def frame_beats(frame):
    """Split a frame into 32-bit beats as (tdata, tkeep, tlast), lane 0 first."""
    beats = []
    for i in range(0, len(frame), 4):
        chunk = frame[i:i + 4]
        keep = (1 << len(chunk)) - 1
        beats.append((int.from_bytes(chunk.ljust(4, b"\x00"), "little"), keep, i + 4 >= len(frame)))
    return beats


# Builds

@dataclass(frozen=True)
class Build:
    session_width: int
    template_width: int
    ring_width: int

    @property
    def sessions(self):
        return 1 << self.session_width

    @property
    def templates(self):
        return 1 << self.template_width

    @property
    def ring_bytes(self):
        return 1 << self.ring_width

    @property
    def build_register(self):
        return (self.sessions & 0xFF) | ((self.templates & 0xFF) << 8) | ((self.ring_width & 0xFF) << 16)


LARGE = Build(6, 5, 13)
SMALL = Build(2, 3, 12)


def build_for_session_width(width):
    return LARGE if width == LARGE.session_width else SMALL


# Descriptors and templates

def descriptor_fields(word):
    return word & 0x1FF, (word >> 9) & 1, (word >> 16) & 0x1FF


def descriptor_word(length, pad_mode=0, pad_offset=0):
    return (length & 0x1FF) | ((pad_mode & 1) << 9) | ((pad_offset & 0x1FF) << 16)


def descriptor_can_be_valid(length, pad_mode, pad_offset):
    """True when the engine may set valid for a descriptor with these fields."""
    if length < 1 or length > TEMPLATE_BYTES:
        return False
    if pad_mode:
        if pad_offset % 2:
            return False
        if pad_offset < HEADER_BYTES or pad_offset + 2 > HEADER_BYTES + length:
            return False
    return True


def template_sum(template, length):
    """Folded sum of the first length message bytes as TCP checksum words."""
    return ones_sum(bytes(template[:length]))


def template_bytes(words):
    return b"".join(w.to_bytes(4, "little") for w in words)


# Sessions

@dataclass
class Session:
    index: int
    state: int = CLOSED
    closing: bool = False
    snd_una: int = 0
    snd_nxt: int = 0
    snd_wnd: int = 0
    wl1: int = 0
    wl2: int = 0
    rcv_nxt: int = 0
    dup_count: int = 0
    loc_mss: int = 0
    peer_mss: int = DEFAULT_PEER_MSS
    eff_mss: int = 0
    peer_scale: int = 0
    rcv_scale: int = 0
    ws_ok: bool = False
    fin_sent: bool = False
    isn: int = 0
    remote_mac: int = 0
    remote_ip: int = 0
    remote_port: int = 0
    local_port: int = 0
    rcv_window: int = 0
    syn_wnd: int = 0
    rcv_wnd: int = 0
    inflight_length: int = 0
    ack_full_segments: int = 0
    time_wait_since: int = None

    def right_edge(self, ring_bytes):
        peer_edge = seq_add(self.snd_una, self.snd_wnd)
        ring_edge = seq_add(self.snd_una & ~3 & MASK32, ring_bytes)
        return seq_max(seq_min(peer_edge, ring_edge), self.snd_nxt)

    def credit(self, ring_bytes):
        return (self.right_edge(ring_bytes) - self.snd_nxt) & MASK32

    def snd_wnd_register(self, ring_bytes):
        return (self.right_edge(ring_bytes) - self.snd_una) & MASK32

    def advertised_window(self):
        return self.rcv_wnd if self.ws_ok else self.syn_wnd

    def receive_window(self):
        return (self.rcv_wnd << self.rcv_scale) if self.ws_ok else self.syn_wnd

    def peer_register(self):
        return (self.eff_mss & 0x7FF) | ((self.peer_scale & 0xF) << 16) | (int(self.ws_ok) << 20)

    def state_register(self):
        return (self.state & 0xF) | (int(self.closing) << 4)


# Receive results

@dataclass
class RxOutcome:
    """Everything one received frame causes, as seen at the ports."""

    drop: int = 0
    session: int = -1
    delivered: bytes = b""
    ack: bool = False
    ack_delayed: bool = False
    rst_seq: int = None
    closed: bool = False
    payload_lost: bool = False
    time_wait_started: bool = False
    fast_retransmit: str = None
    notes: list = field(default_factory=list)


@dataclass
class RxLookup:
    """The session a frame found with the keys of its beat 11, and that session's CLOSED entries then."""

    session: int = -1
    closed_entries: int = 0


# Orders

@dataclass
class Order:
    """One accepted order: its fields, decision and expected frame."""

    session: int
    template: int
    length: int
    seq: int
    pad_mode: int
    pad_offset: int
    message: bytes
    header: bytes
    fields: dict = field(default_factory=dict)
    forced: int = None
    decision: str = None

    def field_check(self, offset, h):
        """Return the forced-abort code for a field at offset given h, or None if it is accepted."""
        if offset < HEADER_BYTES or offset + 4 > HEADER_BYTES + self.length:
            return FORCED_RANGE
        if self.pad_mode and offset + 4 > self.pad_offset:
            return FORCED_PAD
        beat = offset // 4
        if h >= beat - 4 or (not self.pad_mode and h >= 8):
            return FORCED_DEADLINE
        for held in self.fields:
            if held != offset and abs(held - offset) < 4:
                return FORCED_OVERLAP
        if offset not in self.fields and len(self.fields) >= MAX_FIELDS:
            return FORCED_COUNT
        return None

    def apply_field(self, offset, data, h):
        """Apply a late field; return the forced-abort code it causes (None when accepted or ignored)."""
        if self.forced is not None or self.decision is not None:
            return None
        code = self.field_check(offset, h)
        if code is None:
            self.fields[offset] = data & MASK32
        else:
            self.forced = code
        return code

    def decide(self, commit):
        if self.decision is None:
            self.decision = "commit" if commit else "abort"

    def last_beat_loaded(self):
        """Call when the last beat is loaded; returns FORCED_UNDECIDED if the order is still undecided."""
        if self.decision is None and self.forced is None:
            self.forced = FORCED_UNDECIDED
            return FORCED_UNDECIDED
        return None

    def reset(self):
        if self.forced is None:
            self.forced = FORCED_RESET
            return FORCED_RESET
        return None

    @property
    def committed(self):
        return self.forced is None and self.decision == "commit"

    def final_code(self):
        return COMMITTED if self.committed else ABORTED

    def results(self):
        """Expected results in issue order as (code, session, seq, length)."""
        out = []
        if self.forced is not None:
            out.append((self.forced, self.session, self.seq, self.length))
        out.append((self.final_code(), self.session, self.seq, self.length))
        return out

    def payload(self):
        data = bytearray(self.message[:self.length])
        field_total = 0
        for offset, value in self.fields.items():
            start = offset - HEADER_BYTES
            data[start:start + 4] = value.to_bytes(4, "little")
            field_total += field_words_sum(offset, value)
        if self.pad_mode:
            start = self.pad_offset - HEADER_BYTES
            data[start:start + 2] = (~fold(field_total) & 0xFFFF).to_bytes(2, "big")
        return bytes(data)

    def frame(self):
        """Expected complete frame bytes for a committed order."""
        payload = self.payload()
        header = bytearray(self.header)
        total_length = 40 + self.length
        header[16:18] = total_length.to_bytes(2, "big")
        header[24:26] = b"\x00\x00"
        header[24:26] = ip_checksum(header[14:34]).to_bytes(2, "big")
        header[38:42] = self.seq.to_bytes(4, "big")
        tcp = bytes(header[34:54]) + payload
        csum = self.tcp_checksum_sent(bytes(header[26:30]), bytes(header[30:34]), tcp)
        header[50:52] = csum.to_bytes(2, "big")
        return bytes(header) + payload

    def tcp_checksum_sent(self, src_ip, dst_ip, tcp):
        src = int.from_bytes(src_ip, "big")
        dst = int.from_bytes(dst_ip, "big")
        if not self.pad_mode:
            return tcp_checksum(src, dst, tcp)
        # Pad mode sends the sum of the bare template and fixes it up in the pad word
        bare = bytearray(tcp)
        for offset in self.fields:
            start = offset - 34
            bare[start:start + 4] = bytes(4)
        start = self.pad_offset - 34
        bare[start:start + 2] = bytes(2)
        return tcp_checksum(src, dst, bytes(bare))

    def beats(self):
        return len(frame_beats(self.frame()))


# Result queue

class ResultQueue:
    """Issue order and cycles of results: one per cycle, in cause order, older order first, forced first."""

    def __init__(self):
        self.pending = []

    def push(self, cause_cycle, order_age, result, forced=False):
        """Record a result caused in cause_cycle by the order with handshake number order_age."""
        self.pending.append((cause_cycle, order_age, 0 if forced else 1, result))

    def refusal(self, handshake_cycle, order_age, result):
        self.push(handshake_cycle + 2, order_age, result)

    def issue(self):
        """Return [(cycle, result)] with each result no earlier than the cycle after its cause."""
        out = []
        last = None
        for cause, _, _, result in sorted(self.pending, key=lambda item: item[:3]):
            cycle = cause + 1 if last is None else max(cause + 1, last + 1)
            out.append((cycle, result))
            last = cycle
        return out


# Engine

class EngineModel:
    """Transaction-level model of the Coari-TOE at its ports and registers."""

    def __init__(self, build=LARGE):
        self.build = build
        self.templates = {}
        self.descriptors = {}
        self.rings = {}
        self.counters = {}
        self.reset()

    # Reset and registers

    def reset(self):
        self.regs = {addr: RESET_VALUES.get(addr, 0) for addr in RW_MASKS}
        self.field_drops = 0
        self.decision_drops = 0
        self.drop_counts = {reason: 0 for reason in DROP_REASONS}
        self.command_status = 0
        self.sessions = [Session(s) for s in range(self.build.sessions)]
        self.valid = {}
        self.fifo_used = 0
        self.error_status = 0
        self.events = {s: 0 for s in range(self.build.sessions)}
        self.last_error = {s: LAST_ERROR_NONE for s in range(self.build.sessions)}
        self.recover = {}
        self.go_back = {}
        self.delack_time = DELACK_TIME_RESET
        self.closed_entries = {s: 0 for s in range(self.build.sessions)}

    @property
    def local_mac(self):
        return (self.regs[REG_LOCAL_MAC_HI] << 32) | self.regs[REG_LOCAL_MAC_LO]

    @property
    def local_ip(self):
        return self.regs[REG_LOCAL_IP]

    def decode(self, addr):
        """Classify an address as (kind, session, template, word)."""
        addr &= ADDRESS_SPACE - 1
        if addr >= RING_BASE:
            offset = addr - RING_BASE
            session, word = offset // 8192, (offset % 8192) // 4
            if session >= self.build.sessions:
                return ("absent", session, 0, word)
            if word >= self.build.ring_bytes // 4:
                return ("reserved", session, 0, word)
            return ("ring", session, 0, word)
        if addr >= TEMPLATE_BASE:
            offset = addr - TEMPLATE_BASE
            session, template, word = offset // 8192, (offset % 8192) // 256, (offset % 256) // 4
            if session >= self.build.sessions or template >= self.build.templates:
                return ("absent", session, template, word)
            return ("template", session, template, word)
        if DESC_BASE <= addr < DESC_BASE + 64 * 256:
            offset = addr - DESC_BASE
            session, template, word = offset // 256, (offset % 256) // 8, (offset % 8) // 4
            if session >= self.build.sessions or template >= self.build.templates:
                return ("absent", session, template, word)
            return ("desc" if word == 0 else "desc_status", session, template, 0)
        if SESSION_BASE <= addr < SESSION_BASE + 64 * SESSION_STRIDE:
            offset = addr - SESSION_BASE
            session, register = offset // SESSION_STRIDE, offset % SESSION_STRIDE
            if session >= self.build.sessions:
                return ("absent", session, 0, register)
            if register <= SESSION_CREDIT and register % 4 == 0:
                return ("session", session, 0, register)
            if register == SESSION_EVENTS:
                return ("events", session, 0, register)
            if register == SESSION_LAST_ERROR:
                return ("last_error", session, 0, register)
            return ("reserved", session, 0, register)
        if COUNTER_BASE <= addr < COUNTER_BASE + 64 * SESSION_STRIDE:
            offset = addr - COUNTER_BASE
            session, word = offset // SESSION_STRIDE, (offset % SESSION_STRIDE) // 4
            if session >= self.build.sessions:
                return ("absent", session, 0, word)
            if word < COUNTERS and addr % 4 == 0:
                return ("counter", session, 0, word)
            return ("reserved", session, 0, word)
        if addr in RW_MASKS:
            return ("rw", 0, 0, addr)
        if REG_DROP_COUNT <= addr < REG_DROP_COUNT + 4 * len(DROP_REASONS) and addr % 4 == 0:
            return ("drop_count", 0, 0, (addr - REG_DROP_COUNT) // 4 + 1)
        if addr in (REG_FIELD_DROPS, REG_DECISION_DROPS):
            return ("global_counter", 0, 0, addr)
        if addr == REG_ERROR_STATUS:
            return ("error_status", 0, 0, addr)
        if addr in (REG_ID, REG_BUILD, REG_COMMAND_STATUS, REG_TIME_NOW, REG_IRQ_STATUS,
                    REG_EVENT_SESSIONS_LO, REG_EVENT_SESSIONS_HI):
            return ("ro", 0, 0, addr)
        if addr == REG_COMMAND:
            return ("command", 0, 0, addr)
        return ("reserved", 0, 0, addr)

    def session_register(self, session, register):
        s = self.sessions[session]
        ring = self.build.ring_bytes
        values = {
            SESSION_STATE: s.state_register(),
            SESSION_SND_UNA: s.snd_una,
            SESSION_SND_NXT: s.snd_nxt,
            SESSION_SND_WND: s.snd_wnd_register(ring),
            SESSION_RCV_NXT: s.rcv_nxt,
            SESSION_PEER: s.peer_register(),
            SESSION_CREDIT: s.credit(ring) & 0x3FFF,
        }
        return values[register]

    def read(self, addr):
        """Return (resp, data, mask) for a register read; mask has the bits the model knows."""
        kind, session, template, word = self.decode(addr)
        if kind == "rw":
            return OKAY, self.regs[word], MASK32
        if kind == "ro":
            if word == REG_TIME_NOW:
                return OKAY, 0, 0
            if word in (REG_IRQ_STATUS, REG_EVENT_SESSIONS_LO, REG_EVENT_SESSIONS_HI):
                return (OKAY, *self.interrupt_register(word))
            values = {
                REG_ID: ID_VALUE,
                REG_BUILD: self.build.build_register,
                REG_COMMAND_STATUS: self.command_status,
            }
            return OKAY, values[word], MASK32
        if kind == "global_counter":
            value = self.field_drops if word == REG_FIELD_DROPS else self.decision_drops
            return OKAY, value & MASK32, MASK32
        if kind == "drop_count":
            return OKAY, self.drop_counts[word] & MASK32, MASK32
        if kind == "error_status":
            return OKAY, self.error_status, MASK32
        if kind == "counter":
            value = self.counters.get((session, word))
            return OKAY, value or 0, 0 if value is None else MASK32
        if kind == "events":
            value = self.events[session]
            return OKAY, value or 0, 0 if value is None else MASK32
        if kind == "last_error":
            value = self.last_error[session]
            return OKAY, value or 0, 0 if value is None else MASK32
        if kind in ("reserved", "command"):
            return OKAY, 0, MASK32 if kind == "reserved" else 0
        if kind == "session":
            known = word == SESSION_STATE or self.sessions[session].state != CLOSED
            mask = MASK32 if known else 0
            if word == SESSION_STATE and self.sessions[session].state not in (ESTABLISHED, CLOSE_WAIT):
                mask &= ~0x10
            return OKAY, self.session_register(session, word), mask
        if kind == "desc":
            desc = self.descriptors.get((session, template))
            return OKAY, desc or 0, 0 if desc is None else MASK32
        if kind == "desc_status":
            key = (session, template)
            if not self.valid.get(key):
                return OKAY, 0, 1 << 31
            length = descriptor_fields(self.descriptors[key])[0]
            total = self.template_sum(session, template, length)
            if total is None:
                return OKAY, 1 << 31, 1 << 31
            return OKAY, (1 << 31) | total, (1 << 31) | 0xFFFF
        if kind == "template":
            words = self.templates.get((session, template), {})
            value = words.get(word)
            return OKAY, value or 0, 0 if value is None else MASK32
        if kind == "ring":
            value = self.ring_word(session, word)
            return OKAY, value or 0, 0 if value is None else MASK32
        return None, 0, 0

    def write(self, addr, data, strobe=0xF):
        """Apply a register write and return the expected response."""
        kind, session, template, word = self.decode(addr)
        if kind == "absent":
            return SLVERR
        if strobe != 0xF:
            return SLVERR
        if kind == "rw":
            value = data & RW_MASKS[word]
            if word == REG_BG_CAP:
                value = min(max(value, BG_CAP_MIN), BG_CAP_RESET)
            if word in (REG_RTO_MIN, REG_RTO_MAX, REG_RTO_INITIAL):
                value = min(max(value, RTO_LIMITS[0]), RTO_LIMITS[1])
            self.regs[word] = value
        elif kind == "desc":
            self.descriptors[(session, template)] = data & DESC_MASK
            self.valid[(session, template)] = descriptor_can_be_valid(*descriptor_fields(data))
        elif kind == "template":
            self.templates.setdefault((session, template), {})[word] = data & MASK32
            self.valid[(session, template)] = False
        elif kind == "global_counter":
            if word == REG_FIELD_DROPS:
                self.field_drops = 0
            else:
                self.decision_drops = 0
        elif kind == "drop_count":
            self.drop_counts[word] = 0
        elif kind == "counter":
            self.counters[(session, word)] = 0
        elif kind == "error_status":
            self.error_status &= ~data & ERROR_MASK
        elif kind == "events":
            if self.events[session] is None and data & EVENT_MASK == EVENT_MASK:
                self.events[session] = 0
            elif self.events[session] is not None:
                self.events[session] &= ~data & EVENT_MASK
        elif kind not in ("reserved", "command", "ro", "last_error", "session", "desc_status", "ring"):
            return None
        return OKAY

    def template(self, session, template):
        """Template bytes, with words never written taken as zero."""
        words = self.templates.get((session, template), {})
        return template_bytes([words.get(j, 0) for j in range(TEMPLATE_BYTES // 4)])

    def template_sum(self, session, template, length):
        """Template sum, or None when a word it covers was never written."""
        words = self.templates.get((session, template), {})
        if any(j not in words for j in range((length + 3) // 4)):
            return None
        return template_sum(self.template(session, template), length)

    # Sessions

    def open_registers(self):
        r = self.regs
        return {
            "remote_mac": (r[REG_OPEN_REMOTE_MAC_HI] << 32) | r[REG_OPEN_REMOTE_MAC_LO],
            "remote_ip": r[REG_OPEN_REMOTE_IP],
            "remote_port": r[REG_OPEN_PORTS] >> 16,
            "local_port": r[REG_OPEN_PORTS] & 0xFFFF,
            "mss": r[REG_OPEN_MSS],
            "window": r[REG_OPEN_RCV_WINDOW],
            "scale": r[REG_OPEN_RCV_SCALE],
            "isn": r[REG_OPEN_ISN],
        }

    def command(self, value):
        """Apply a COMMAND write; return the result code that COMMAND_STATUS will show."""
        code, session = value >> 28, value & 0x3F
        if code == CMD_OPEN:
            result = self.open(session)
        elif code in (CMD_CLOSE, CMD_ABORT):
            if session >= self.build.sessions:
                result = CMD_BAD_PARAMETER
            elif self.sessions[session].state == CLOSED:
                result = CMD_NOT_OPEN
            elif code == CMD_CLOSE:
                result = self.close(session)
            else:
                result = self.host_abort(session)
        else:
            result = CMD_UNSUPPORTED
        if result is not None:
            self.command_status = result << 8
        return result

    def open(self, session):
        if session >= self.build.sessions:
            return CMD_BAD_PARAMETER
        o = self.open_registers()
        if not 64 <= o["mss"] <= 1460 or o["scale"] > MAX_SCALE:
            return CMD_BAD_PARAMETER
        s = self.sessions[session]
        if s.state != CLOSED:
            return CMD_NOT_CLOSED
        isn = o["isn"]
        self.recover[session] = None
        self.go_back.pop(session, None)
        self.sessions[session] = Session(
            index=session, state=SYN_SENT, snd_una=isn, snd_nxt=seq_add(isn, 1), isn=isn,
            loc_mss=o["mss"], eff_mss=o["mss"], rcv_scale=o["scale"],
            remote_mac=o["remote_mac"], remote_ip=o["remote_ip"], remote_port=o["remote_port"],
            local_port=o["local_port"], rcv_window=o["window"],
            syn_wnd=min(o["window"], 65535), rcv_wnd=min(o["window"] >> o["scale"], 65535),
        )
        return CMD_DONE

    # Launch check

    def launch_check(self, session, template, inflight_length=0):
        """Return (code or None, sequence number, length) for a trigger checked now."""
        s = self.sessions[session]
        desc = self.descriptors.get((session, template), 0)
        length, _, _ = descriptor_fields(desc)
        seq = seq_add(s.snd_nxt, inflight_length)
        if s.state not in (ESTABLISHED, CLOSE_WAIT):
            return REFUSED_STATE, seq, length
        if s.closing:
            return REFUSED_CLOSING, seq, length
        if not self.valid.get((session, template)):
            return REFUSED_TEMPLATE, seq, length
        if length > s.eff_mss:
            return REFUSED_MSS, seq, length
        if length + inflight_length > s.credit(self.build.ring_bytes):
            return REFUSED_CREDIT, seq, length
        return None, seq, length

    def accept_order(self, session, template, inflight_length=0):
        """Run the launch check and return (refusal code, Order or None)."""
        code, seq, length = self.launch_check(session, template, inflight_length)
        if code is not None:
            return code, None
        pad_mode, pad_offset = descriptor_fields(self.descriptors[(session, template)])[1:]
        order = Order(session=session, template=template, length=length, seq=seq,
                      pad_mode=pad_mode, pad_offset=pad_offset,
                      message=self.template(session, template),
                      header=self.header_template(session, ACK | PSH))
        return None, order

    def order_end(self, order):
        """Apply the transfer of an order's last beat."""
        s = self.sessions[order.session]
        if order.committed:
            self.ring_store(order.session, order.seq, order.payload())
            s.snd_nxt = seq_add(s.snd_nxt, order.length)
        else:
            self.ring_forget(order.session, order.seq, order.length)

    def drop_field(self):
        self.field_drops += 1
        self.error_status |= ERROR_STRATEGY_DROP

    def drop_decision(self):
        self.decision_drops += 1
        self.error_status |= ERROR_STRATEGY_DROP

    # Rings

    def ring_store(self, session, seq, data):
        ring = self.rings.setdefault(session, {})
        for i, byte in enumerate(data):
            ring[(seq + i) % self.build.ring_bytes] = byte

    def ring_forget(self, session, seq, length):
        ring = self.rings.setdefault(session, {})
        for i in range(length):
            ring.pop((seq + i) % self.build.ring_bytes, None)

    def ring_word(self, session, word):
        """Return the ring word, or None when any of its bytes is unknown."""
        ring = self.rings.get(session, {})
        data = [ring.get(4 * word + i) for i in range(4)]
        if None in data:
            return None
        return int.from_bytes(bytes(data), "little")

    # Frames the engine sends

    def header_template(self, session, flags, data_offset=5):
        s = self.sessions[session]
        frame = build_frame(s.remote_mac, self.local_mac, self.local_ip, s.remote_ip,
                            s.local_port, s.remote_port, 0, s.rcv_nxt, flags,
                            s.advertised_window())
        header = bytearray(frame[:54])
        header[46] = data_offset << 4
        return bytes(header)

    def control_frame(self, session, flags, seq, ack, options=b"", window=None):
        s = self.sessions[session]
        if window is None:
            window = s.syn_wnd if flags & SYN else s.advertised_window()
        return build_frame(s.remote_mac, self.local_mac, self.local_ip, s.remote_ip,
                           s.local_port, s.remote_port, seq, ack, flags, window, options=options)

    def syn_frame(self, session):
        s = self.sessions[session]
        return self.control_frame(session, SYN, s.snd_una, 0, options_syn(s.loc_mss, s.rcv_scale))

    def ack_frame(self, session):
        s = self.sessions[session]
        return self.control_frame(session, ACK, s.snd_nxt, s.rcv_nxt)

    def fin_frame(self, session):
        s = self.sessions[session]
        return self.control_frame(session, FIN | ACK, seq_add(s.snd_nxt, -1), s.rcv_nxt)

    def rst_abort_frame(self, session):
        s = self.sessions[session]
        return self.control_frame(session, RST | ACK, s.snd_nxt, s.rcv_nxt)

    def rst_reply_frame(self, session, seq):
        return self.control_frame(session, RST, seq, 0)

    # Receive path

    def validate(self, frame, tuser=False, lookup=None):
        """Return (drop reason, Segment, session index) for a received frame.

        lookup is the frame's RxLookup from its beat 11 when the session can change before the frame
        takes effect; without it the keys are taken as they stand now.
        """
        if tuser:
            return DROP_MAC_ERROR, None, -1
        if len(frame) < 14 or int.from_bytes(frame[0:6], "big") != self.local_mac:
            return DROP_DEST_MAC, None, -1
        if frame[12:14] != b"\x08\x00":
            return DROP_ETHERTYPE, None, -1
        if len(frame) < 34:
            return DROP_LENGTH, None, -1
        ip = frame[14:34]
        fragment = int.from_bytes(ip[6:8], "big")
        if ip[0] != 0x45 or fragment & 0x3FFF or ip[9] != 6:
            return DROP_IP_HEADER, None, -1
        if ones_sum(ip) != 0xFFFF:
            return DROP_IP_CHECKSUM, None, -1
        if int.from_bytes(ip[16:20], "big") != self.local_ip:
            return DROP_DEST_IP, None, -1
        total_length = int.from_bytes(ip[2:4], "big")
        if not 40 <= total_length <= 1500 or 14 + total_length > len(frame):
            return DROP_LENGTH, None, -1
        data_offset = frame[46] >> 4
        if data_offset < 5 or 4 * data_offset > total_length - 20:
            return DROP_LENGTH, None, -1
        segment = parse_frame(frame)
        if not segment.tcp_checksum_ok:
            return DROP_TCP_CHECKSUM, None, -1
        session = self.lookup(segment) if lookup is None else lookup.session
        if session < 0:
            return DROP_NO_SESSION, segment, -1

        # Drop the segment if its session entered CLOSED after the lookup, also when opened again
        if lookup is not None and self.closed_entries[session] != lookup.closed_entries:
            return DROP_NO_SESSION, segment, session
        return 0, segment, session

    def receive(self, frame, tuser=False, fifo_free=RX_FIFO_BYTES, lookup=None):
        """Process one received frame at its last beat and return what it causes.

        Pass the frame's lookup_at_beat_11() result as lookup when its session can enter CLOSED, or be
        opened, between its beat 11 and 4 cycles after its last beat.
        """
        drop, seg, session = self.validate(frame, tuser, lookup)
        out = RxOutcome(drop=drop, session=session)
        if drop == DROP_NO_SESSION and session >= 0:
            out.notes.append("session entered CLOSED after the lookup")
        before = None
        if not drop:
            s = self.sessions[session]
            before = replace(s)
            if s.state == SYN_SENT:
                self._receive_syn_sent(s, seg, out)
            else:
                self._receive_synchronized(s, seg, out, fifo_free)
            if out.ack:
                self.cancel_delayed_ack(session)
        self.account_receive(frame, out, before, lookup)
        return out

    def cancel_delayed_ack(self, session):
        """A frame that carries RCV.NXT was sent: nothing is pending and the full-segment count restarts."""
        self.sessions[session].ack_full_segments = 0

    def _receive_syn_sent(self, s, seg, out):
        acceptable = seg.has(ACK) and seg.ack == seq_add(s.isn, 1)
        if seg.has(ACK) and not acceptable:
            if not seg.has(RST):
                out.rst_seq = seg.ack
            out.notes.append("unacceptable ack in SYN_SENT")
            return
        if seg.has(RST):
            if acceptable:
                self.session_reset(s.index)
                out.closed = True
            return
        if not (seg.has(SYN) and acceptable):
            out.notes.append("dropped in SYN_SENT")
            return
        s.rcv_nxt = seq_add(seg.seq, 1)
        s.snd_una = seg.ack
        s.snd_wnd = seg.window
        s.wl1 = seg.seq
        s.wl2 = seg.ack
        options = parse_options(seg.options)
        s.peer_mss = options.get("mss", DEFAULT_PEER_MSS)
        s.eff_mss = min(s.loc_mss, s.peer_mss)
        if "scale" in options:
            s.peer_scale = min(options["scale"], MAX_SCALE)
            s.ws_ok = True
        else:
            s.peer_scale = 0
            s.ws_ok = False
        s.state = ESTABLISHED
        out.ack = True

    def _receive_synchronized(self, s, seg, out, fifo_free):
        if seg.has(RST):
            if seg.seq == s.rcv_nxt:
                self.session_reset(s.index)
                out.closed = True
            elif seq_le(s.rcv_nxt, seg.seq) and seq_lt(seg.seq, seq_add(s.rcv_nxt, s.receive_window())):
                out.ack = True
                out.notes.append("challenge ack for rst")
            return
        if seg.has(SYN):
            out.ack = True
            out.notes.append("challenge ack for syn")
            return
        if not seg.has(ACK):
            out.notes.append("no ack flag")
            return

        # Acknowledgment
        una_before = s.snd_una
        if seq_lt(s.snd_una, seg.ack) and seq_le(seg.ack, s.snd_nxt):
            s.snd_una = seg.ack
            s.dup_count = 0
        elif seq_lt(s.snd_nxt, seg.ack):
            out.ack = True
            out.notes.append("ack above snd.nxt")
            return
        window = seg.window << s.peer_scale if s.ws_ok else seg.window
        if seq_le(una_before, seg.ack) and seq_le(seg.ack, s.snd_nxt) and \
                (seq_lt(s.wl1, seg.seq) or (s.wl1 == seg.seq and seq_le(s.wl2, seg.ack))):
            same_window = window == s.snd_wnd
            s.snd_wnd = window
            s.wl1 = seg.seq
            s.wl2 = seg.ack
        else:
            same_window = window == s.snd_wnd
        if not seg.payload and not seg.has(FIN) and seg.ack == una_before and same_window \
                and s.snd_una != s.snd_nxt:
            s.dup_count = min(s.dup_count + 1, 3)
        state_before = s.state
        if self.fin_acknowledged(s, seg):
            return
        if state_before == CLOSING and s.state == TIME_WAIT:
            out.time_wait_started = True

        # Payload and FIN
        length = len(seg.payload)
        if not length and not seg.has(FIN):
            return
        if s.state not in (ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2):
            out.ack = True
            out.notes.append("payload or fin in a state without receive")
            if s.state == TIME_WAIT and seg.has(FIN):
                self._start_time_wait(s, out)
                out.notes.append("TIME_WAIT restarted")
            return
        at_edge = seg.seq == s.rcv_nxt or (
            seq_le(seg.seq, s.rcv_nxt) and seq_lt(s.rcv_nxt, seq_add(seg.seq, length)))
        if not at_edge:
            out.ack = True
            out.notes.append("out of order or old")
            return
        new = seg.payload[(s.rcv_nxt - seg.seq) & MASK32:]
        if len(new) > fifo_free:
            out.payload_lost = True
            out.notes.append("receive fifo full")
            return
        out.delivered = new
        s.rcv_nxt = seq_add(s.rcv_nxt, len(new))
        self._delay_ack(s, seg, len(new), out)
        if seg.has(FIN) and seq_add(seg.seq, length) == s.rcv_nxt:
            s.rcv_nxt = seq_add(s.rcv_nxt, 1)
            s.state = {ESTABLISHED: CLOSE_WAIT, FIN_WAIT_1: CLOSING, FIN_WAIT_2: TIME_WAIT}[s.state]
            if s.state == TIME_WAIT:
                self._start_time_wait(s, out)

    def _start_time_wait(self, s, out):
        """TIME_WAIT runs from this segment; the bench gives its cycle to time_wait_started()."""
        s.time_wait_since = None
        out.time_wait_started = True

    def _delay_ack(self, s, seg, delivered, out):
        """New in-order payload without a FIN waits DELACK_TIME, except at the second full-size segment."""
        if delivered >= s.loc_mss:
            s.ack_full_segments += 1
        if seg.has(FIN) or not delivered or not self.delack_time or s.ack_full_segments >= 2:
            out.ack = True
        else:
            out.ack_delayed = True

    def session_reset(self, session):
        """Close a session after an accepted RST or a host abort."""
        self._enter_closed(self.sessions[session])

    def _enter_closed(self, s):
        """Entering CLOSED ends recovery, a go-back and TIME_WAIT."""
        s.state = CLOSED
        s.closing = False
        s.time_wait_since = None
        self.closed_entries[s.index] += 1
        self.recover[s.index] = None
        self.go_back.pop(s.index, None)

    # Close, abort and timer expiries

    def close(self, session):
        """Apply a close command and return its result; the FIN itself is sent by send_fin()."""
        s = self.sessions[session]
        if s.state not in (ESTABLISHED, CLOSE_WAIT):
            return CMD_WRONG_STATE
        s.closing = True
        return CMD_DONE

    def fin_due(self, session):
        """True when a requested FIN can go: closing, not yet sent and a credit of at least 1."""
        s = self.sessions[session]
        return s.closing and not s.fin_sent and s.state in (ESTABLISHED, CLOSE_WAIT) \
            and s.credit(self.build.ring_bytes) >= 1

    def send_fin(self, session):
        """Take the FIN's sequence number, enter FIN_WAIT_1 or LAST_ACK and return the FIN frame."""
        s = self.sessions[session]
        s.snd_nxt = seq_add(s.snd_nxt, 1)
        s.fin_sent = True
        s.state = FIN_WAIT_1 if s.state == ESTABLISHED else LAST_ACK
        return self.fin_frame(session)

    def host_abort(self, session):
        """Apply an abort command: CLOSED at once; the RST is rst_abort_frame() taken before this call."""
        self.session_reset(session)
        self.set_event(session, EVENT_CLOSED, LAST_ERROR_HOST_ABORT)
        return CMD_DONE

    def fin_acknowledged(self, s, seg):
        """Move the close states on when an ACK covers our FIN; True when the session closed."""
        if not (s.fin_sent and seg.ack == s.snd_nxt):
            return False
        if s.state == FIN_WAIT_1:
            s.state = FIN_WAIT_2
        elif s.state == CLOSING:
            s.state = TIME_WAIT
            s.time_wait_since = None
        elif s.state == LAST_ACK:
            self._enter_closed(s)
            return True
        return False

    def give_up(self, session, keepalive=False):
        """Close a session after a retransmission or keepalive give-up; returns the RST it sends."""
        rst = self.rst_abort_frame(session)
        self.session_reset(session)
        if keepalive:
            self.error_status |= ERROR_KEEPALIVE_GIVE_UP
            self.set_event(session, EVENT_GIVE_UP | EVENT_CLOSED, LAST_ERROR_KEEPALIVE)
        else:
            self.error_status |= ERROR_RTX_GIVE_UP
            self.set_event(session, EVENT_GIVE_UP | EVENT_CLOSED, LAST_ERROR_RTX_GIVE_UP)
        return rst

    def time_wait_started(self, session, cycle):
        """Give the cycle in which the segment that started or restarted TIME_WAIT took effect."""
        self.sessions[session].time_wait_since = cycle

    def time_wait_deadline(self, session):
        """TIME_WAIT of a session as (cycle it last started, microseconds to wait); TIME_WAIT_TIME 0 waits 1 us."""
        s = self.sessions[session]
        if s.state != TIME_WAIT:
            return None
        return s.time_wait_since, max(self.regs[REG_TIME_WAIT_TIME], 1)

    def time_wait_expired(self, session):
        s = self.sessions[session]
        if s.state == TIME_WAIT:
            self._enter_closed(s)
            self.set_event(session, EVENT_CLOSED)

    # Go-back

    def go_back_started(self, session):
        """A retransmission-timer expiry starts a go-back of [SND.UNA, SND.NXT); returns its end E."""
        s = self.sessions[session]
        self.go_back[session] = s.snd_nxt
        return s.snd_nxt

    def go_back_ended(self, session):
        """The bench saw the go-back's last segment start; third duplicate ACKs count again."""
        self.go_back.pop(session, None)

    def fast_retransmit_plan(self, s):
        """What a fast retransmit of a session sends: "data", "fin", "nothing" (window closed) or "unknown".

        Data runs from SND.UNA to min(E, SND.UNA + SND.WND), with E one below SND.NXT once the FIN was sent.
        A lone FIN is sent when only the FIN is outstanding. Whether a zero window holds back a lone FIN is
        not stated, so that case is unknown.
        """
        data_end = seq_add(s.snd_nxt, -1) if s.fin_sent else s.snd_nxt
        window_end = seq_add(s.snd_una, s.snd_wnd)
        if seq_lt(s.snd_una, data_end):
            return "data" if seq_lt(s.snd_una, seq_min(data_end, window_end)) else "nothing"
        if s.fin_sent and s.snd_una == data_end:
            return "fin" if s.snd_wnd else "unknown"
        return "nothing"

    # Counters and status

    def count(self, session, counter, amount=1):
        """Add to a session counter; a counter never cleared since power-up stays unknown."""
        key = (session, counter)
        if self.counters.get(key) is not None:
            self.counters[key] = (self.counters[key] + amount) & MASK32

    def counter(self, session, counter):
        return self.counters.get((session, counter))

    def set_event(self, session, bits, last_error=None):
        if self.events[session] is not None:
            self.events[session] |= bits
        if last_error is not None:
            self.last_error[session] = last_error

    def count_results(self, results):
        """Count the results of one trigger, given as (code, session, seq, length) in issue order."""
        codes = [r[0] for r in results]
        forced = any(8 <= c <= 14 for c in codes)
        for code, session, _, length in results:
            if code == COMMITTED:
                self.count(session, ORDERS_LAUNCHED)
                self.count(session, ORDERS_COMMITTED)
                self.count(session, BYTES_COMMITTED, length)
            elif code == ABORTED:
                self.count(session, ORDERS_LAUNCHED)
                if not forced:
                    self.count(session, ORDERS_ABORTED)
            elif REFUSED_STATE <= code <= REFUSED_CREDIT:
                self.count(session, ORDERS_REFUSED)
            elif FORCED_DEADLINE <= code <= FORCED_RESET:
                self.count(session, ORDERS_FORCED)
                self.error_status |= ERROR_FORCED_ABORT

    def lookup(self, seg):
        """Lowest session with an enabled key that matches a parsed segment, or -1."""
        for s in self.sessions:
            if s.state != CLOSED and s.remote_ip == seg.src_ip and s.remote_port == seg.sport \
                    and s.local_port == seg.dport:
                return s.index
        return -1

    def lookup_at_beat_11(self, frame):
        """Take a frame's session lookup with the keys as they stand in the cycle of its beat 11."""
        seg = parse_frame(frame)
        session = self.lookup(seg) if seg is not None else -1
        return RxLookup(session, self.closed_entries[session] if session >= 0 else 0)

    def session_drop_reason(self, before, seg, out):
        """Drop reason of a segment that passed the checks up to the session lookup (0 for none).

        Returns None for a SYN or a segment without ACK on a synchronized session, which the
        specification drops without naming the reason.
        """
        if before.state == SYN_SENT:
            acceptable = seg.has(ACK) and seg.ack == seq_add(before.isn, 1)
            if seg.has(ACK) and not acceptable:
                return DROP_SEQUENCE
            if seg.has(RST):
                return 0 if acceptable else DROP_SEQUENCE
            return 0 if seg.has(SYN) and acceptable else DROP_STATE
        if seg.has(RST):
            return 0 if seg.seq == before.rcv_nxt else DROP_SEQUENCE
        if seg.has(SYN) or not seg.has(ACK):
            return None
        if seq_lt(before.snd_nxt, seg.ack):
            return DROP_SEQUENCE
        if not seg.payload and not seg.has(FIN):
            return 0
        if before.state not in (ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2):
            return DROP_STATE
        length = len(seg.payload)
        at_edge = seg.seq == before.rcv_nxt or (
            seq_le(seg.seq, before.rcv_nxt) and seq_lt(before.rcv_nxt, seq_add(seg.seq, length)))
        if not at_edge:
            return DROP_SEQUENCE
        if out.payload_lost:
            return DROP_FIFO_FULL
        return 0

    def is_duplicate_ack(self, before, seg):
        """True when a segment counts as a duplicate ACK against the session as it was before it."""
        if before.state == SYN_SENT or seg.has(RST) or seg.has(SYN) or seg.has(FIN) or seg.payload:
            return False
        if not seg.has(ACK) or seg.ack != before.snd_una or before.snd_una == before.snd_nxt:
            return False
        window = seg.window << before.peer_scale if before.ws_ok else seg.window
        return window == before.snd_wnd

    def account_receive(self, frame, out, before, lookup=None):
        """Update drop counts, session counters, events and error bits for one received frame."""
        if out.drop:
            self.drop_counts[out.drop] += 1
            if out.drop >= DROP_TCP_CHECKSUM:
                seg = parse_frame(frame)
                if out.session >= 0:
                    session = out.session
                elif lookup is not None:
                    session = lookup.session
                else:
                    session = self.lookup(seg) if seg is not None else -1
                if session >= 0:
                    self.count(session, SEGMENTS_DROPPED)
            return
        session = out.session
        seg = parse_frame(frame)
        s = self.sessions[session]
        self.count(session, SEGMENTS_RECEIVED)
        reason = self.session_drop_reason(before, seg, out)
        out.notes.append(f"drop reason {reason}")
        if reason:
            self.drop_counts[reason] += 1
            self.count(session, SEGMENTS_DROPPED)
            if reason == DROP_FIFO_FULL:
                self.error_status |= ERROR_FIFO_DROP
        self.count(session, BYTES_DELIVERED, len(out.delivered))

        # Duplicate ACKs and fast retransmit
        if session in self.go_back and seq_le(self.go_back[session], s.snd_una):
            self.go_back.pop(session)
        if self.is_duplicate_ack(before, seg):
            self.count(session, DUP_ACKS)
            recover = self.recover.get(session)
            if before.dup_count == 2 and (recover is None or seq_le(recover, before.snd_una)):
                self.recover[session] = before.snd_nxt
                self._fast_retransmit(session, before, out)

        # Session events
        if before.state == SYN_SENT and s.state == ESTABLISHED:
            self.set_event(session, EVENT_ESTABLISHED)
        if seg.has(FIN) and before.state in (ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2) and \
                s.rcv_nxt == seq_add(seg.seq, len(seg.payload) + 1) and s.rcv_nxt != before.rcv_nxt:
            self.set_event(session, EVENT_PEER_FIN)
        if out.closed:
            self.error_status |= ERROR_RST_RECEIVED
            self.set_event(session, EVENT_RST | EVENT_CLOSED, LAST_ERROR_RST)
        elif before.state != CLOSED and s.state == CLOSED:
            self.set_event(session, EVENT_CLOSED)

    def _fast_retransmit(self, session, before, out):
        """Count a fast retransmit by what it resends.

        Only a segment that is resent counts, at its first beat, so the bench must let the resend start
        before the next segment of the session takes effect. A third duplicate ACK during a go-back only
        enters recovery.
        """
        if session in self.go_back:
            out.fast_retransmit = "go-back"
            out.notes.append("third duplicate ACK during a go-back")
            return
        plan = self.fast_retransmit_plan(before)
        out.fast_retransmit = plan
        if plan == "data":
            out.notes.append("fast retransmit")
            self.count(session, FAST_RETRANSMITS)
            self.count(session, SEGMENTS_RETRANSMITTED)
        elif plan == "fin":
            out.notes.append("fast retransmit of the FIN")
            self.count(session, FAST_RETRANSMITS)
        elif plan == "unknown":
            out.notes.append("fast retransmit of the FIN into a closed window")
            if self.counters.get((session, FAST_RETRANSMITS)) is not None:
                self.counters[(session, FAST_RETRANSMITS)] = None
        else:
            out.notes.append("fast retransmit with nothing to send")

    def interrupt_register(self, register):
        """Return (value, known mask) of IRQ_STATUS, EVENT_SESSIONS_LO or EVENT_SESSIONS_HI."""
        enable = self.regs[REG_EVENT_ENABLE]
        bits = 0
        unknown = 0
        for session, events in self.events.items():
            if events is None and enable:
                unknown |= 1 << session
            elif events is not None and events & enable:
                bits |= 1 << session
        if register == REG_EVENT_SESSIONS_LO:
            return bits & MASK32, ~unknown & MASK32
        if register == REG_EVENT_SESSIONS_HI:
            return (bits >> 32) & MASK32, ~(unknown >> 32) & MASK32
        value = int(bool(self.error_status & self.regs[REG_ERROR_ENABLE])) | (int(bool(bits)) << 1)
        mask = MASK32 if bits or not unknown else MASK32 & ~2
        return value, mask

    def irq(self):
        """Expected irq level, or None when it depends on event bits the model does not know."""
        value, mask = self.interrupt_register(REG_IRQ_STATUS)
        if value:
            return 1
        return 0 if mask & 2 else None
