# Receive parser reference model

from dataclasses import dataclass, field

MASK32 = 0xFFFFFFFF

CLOSED = 0
SYN_SENT = 1
ESTABLISHED = 2
FIN_WAIT_1 = 3
FIN_WAIT_2 = 4
CLOSING = 5
TIME_WAIT = 6
CLOSE_WAIT = 7
LAST_ACK = 8
RECEIVING = (ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2)

FIN = 0x01
SYN = 0x02
RST = 0x04
PSH = 0x08
ACK = 0x10

EVENT_SYN_ACK = 1
EVENT_FIN = 2
EVENT_RST = 3
EVENT_FIN_ACKED = 4

REQUEST_ACK = 0
REQUEST_RST = 3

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

FIFO_WORDS = 1024
FIFO_PACKETS = 32
DEFAULT_MSS = 536
MAX_SCALE = 14


def seq_add(a, b):
    return (a + b) & MASK32


def seq_lt(a, b):
    return ((a - b) & MASK32) >= 0x80000000


def seq_le(a, b):
    return a == b or seq_lt(a, b)


def seq_min(a, b):
    return a if seq_lt(a, b) else b


def ones_fold(value):
    while value >> 16:
        value = (value & 0xFFFF) + (value >> 16)
    return value


def word_sum(data):
    if len(data) % 2:
        data = data + b"\x00"
    return sum(int.from_bytes(data[i:i + 2], "big") for i in range(0, len(data), 2))


@dataclass
class Entry:
    state: int = CLOSED
    closing: int = 0
    una: int = 0
    nxt: int = 0
    re: int = 0
    wnd: int = 0
    wl1: int = 0
    wl2: int = 0
    rcv_nxt: int = 0
    dup: int = 0
    eff_mss: int = 0
    loc_mss: int = 1460
    peer_scale: int = 0
    rcv_scale: int = 0
    ws_ok: int = 0
    fin_sent: int = 0
    rcv_wnd: int = 0
    syn_wnd: int = 0

    def fields(self):
        """Return the session table fields that the parser reads, by port name."""
        fields = {
            "st_state": (self.state, 4), "st_snd_una": (self.una, 32), "st_snd_nxt": (self.nxt, 32),
            "st_snd_wnd": (self.wnd, 32), "st_wl1": (self.wl1, 32), "st_wl2": (self.wl2, 32),
            "st_rcv_nxt": (self.rcv_nxt, 32), "st_dup_count": (self.dup, 2), "st_loc_mss": (self.loc_mss, 11),
            "st_ws_ok": (self.ws_ok, 1), "st_peer_scale": (self.peer_scale, 4),
            "st_rcv_scale": (self.rcv_scale, 4), "st_rcv_wnd": (self.rcv_wnd, 16),
            "st_syn_wnd": (self.syn_wnd, 16), "st_fin_sent": (self.fin_sent, 1),
        }
        return {port: value & ((1 << width) - 1) for port, (value, width) in fields.items()}

    def apply(self, write):
        """Apply one parser write as the session table does."""
        if write.get("una") is not None:
            self.una = write["una"]
        if write.get("wnd") is not None:
            self.wnd, self.wl1, self.wl2 = write["wnd"]
        if write.get("re") is not None:
            self.re = self.nxt if seq_lt(write["re"], self.nxt) else write["re"]
        if write.get("rcv_nxt") is not None:
            self.rcv_nxt = write["rcv_nxt"]
        if write.get("dup") is not None:
            self.dup = write["dup"]
        if write.get("opt") is not None:
            self.eff_mss, self.peer_scale, self.ws_ok = write["opt"]


@dataclass
class Effects:
    writes: list = field(default_factory=list)
    events: list = field(default_factory=list)
    requests: list = field(default_factory=list)
    drops: list = field(default_factory=list)
    packets: list = field(default_factory=list)
    segments: list = field(default_factory=list)

    def extend(self, other):
        for name in ("writes", "events", "requests", "drops", "packets", "segments"):
            getattr(self, name).extend(getattr(other, name))


@dataclass
class Report:
    """One seg_* report: what a segment that reached its session did."""
    session: int
    una: object = None
    dup: bool = False
    dup_third: bool = False
    ack_delay: bool = False
    ack_full: bool = False
    rcv_nxt: int = 0
    delivered: int = 0


@dataclass
class Key:
    remote_ip: int
    remote_port: int
    local_port: int


class RxModel:
    """Expected outcome of every received frame, from the interface specification."""

    def __init__(self, local_mac, local_ip, ring_bytes, sessions):
        self.local_mac = local_mac
        self.local_ip = local_ip
        self.ring_bytes = ring_bytes
        self.table = {s: Entry() for s in range(sessions)}
        self.keys = {}
        self.fifo_words = 0
        self.fifo_packets = 0

    def right_edge(self, una, wnd):
        return seq_min(seq_add(una, wnd), seq_add(una & ~3 & MASK32, self.ring_bytes))

    def lookup(self, key):
        # Take the lowest-numbered session when several enabled keys match
        matches = [session for session, known in self.keys.items() if known == key]
        return min(matches) if matches else None

    def validate(self, frame, tuser):
        """Return the drop reason (0 when valid) and the lookup key when the ports are present."""
        key = None
        if len(frame) >= 38:
            key = Key(int.from_bytes(frame[26:30], "big"), int.from_bytes(frame[34:36], "big"),
                      int.from_bytes(frame[36:38], "big"))
        if tuser:
            return DROP_MAC_ERROR, key
        if len(frame) < 14 or int.from_bytes(frame[0:6], "big") != self.local_mac:
            return DROP_DEST_MAC, key
        if frame[12:14] != b"\x08\x00":
            return DROP_ETHERTYPE, key
        if len(frame) < 34:
            return DROP_LENGTH, key
        ip = frame[14:34]
        if ip[0] != 0x45 or int.from_bytes(ip[6:8], "big") & 0x3FFF or ip[9] != 6:
            return DROP_IP_HEADER, key
        if ones_fold(word_sum(ip)) != 0xFFFF:
            return DROP_IP_CHECKSUM, key
        if int.from_bytes(ip[16:20], "big") != self.local_ip:
            return DROP_DEST_IP, key
        total = int.from_bytes(ip[2:4], "big")
        if not 40 <= total <= 1500 or 14 + total > len(frame):
            return DROP_LENGTH, key
        offset = frame[46] >> 4
        if offset < 5 or 4 * offset > total - 20:
            return DROP_LENGTH, key
        segment = frame[34:14 + total]
        pseudo = ip[12:20] + bytes([0, 6]) + (total - 20).to_bytes(2, "big")
        if ones_fold(word_sum(pseudo + segment)) != 0xFFFF:
            return DROP_TCP_CHECKSUM, key
        return 0, key

    @staticmethod
    def options(data):
        mss = None
        scale = None
        i = 0
        while i < len(data):
            kind = data[i]
            if kind == 0:
                break
            if kind == 1:
                i += 1
                continue
            if i + 1 >= len(data) or data[i + 1] < 2:
                break
            length = data[i + 1]
            if kind == 2 and length == 4 and i + 3 < len(data):
                mss = int.from_bytes(data[i + 2:i + 4], "big")
            if kind == 3 and length == 3 and i + 2 < len(data):
                scale = data[i + 2]
            i += length
        return mss, scale

    def write_key(self, session, key, entry):
        """Apply one close (key None) or open of a session: its lookup key and its entry fields."""
        if key is None:
            self.keys.pop(session, None)
        else:
            self.keys[session] = key
        for name, value in entry.items():
            setattr(self.table[session], name, value)

    def receive_with_key_writes(self, frame, key_writes, beat_11, last_beat, later=None):
        """Process a frame whose sessions are closed or opened around it and return its effects.

        key_writes holds (cycle, session, key, entry) for each close (key None) or open, counted in the
        cycles of beat_11 and last_beat. The writes after the frame are appended to later when it is
        given, for the next frame, and applied otherwise.
        """
        seen_until = last_beat + 4
        writes = sorted(key_writes, key=lambda write: write[0])

        # Take the keys of beat 11 and the entries written up to 4 cycles after the last beat
        for cycle, session, key, entry in writes:
            if cycle < beat_11:
                self.write_key(session, key, entry)
            elif cycle <= seen_until:
                self.write_key(session, self.keys.get(session), entry)

        # A key write of the looked-up session means that it was closed after the lookup, and an open
        # of a session found by the lookup was closed first
        reason, key = self.validate(frame, False)
        session = self.lookup(key) if key is not None else None
        lost = session is not None and any(
            beat_11 <= cycle <= seen_until and written == session for cycle, written, _, _ in writes)
        if lost and not reason:
            out = Effects()
            out.drops.append((DROP_NO_SESSION, session))
        else:
            out = self.receive(frame)

        # Apply the rest after the segment
        for cycle, session, key, entry in writes:
            if beat_11 <= cycle <= seen_until:
                self.write_key(session, key, {})
            elif cycle > seen_until and later is not None:
                later.append((cycle, session, key, entry))
            elif cycle > seen_until:
                self.write_key(session, key, entry)
        return out

    def receive(self, frame, tuser=False, fifo_free_words=None, fifo_free_packets=None):
        """Process one frame at its last beat, update the model and return its effects."""
        out = Effects()
        reason, key = self.validate(frame, tuser)
        session = self.lookup(key) if key is not None else None
        if not reason and (session is None or self.table[session].state == CLOSED):
            reason = DROP_NO_SESSION
        if reason:
            shown = session if session is not None and reason >= DROP_TCP_CHECKSUM else None
            out.drops.append((reason, shown))
            return out

        if fifo_free_words is None:
            fifo_free_words = FIFO_WORDS - self.fifo_words
        if fifo_free_packets is None:
            fifo_free_packets = FIFO_PACKETS - self.fifo_packets
        st = self.table[session]
        total = int.from_bytes(frame[16:18], "big")
        offset = frame[46] >> 4
        seq = int.from_bytes(frame[38:42], "big")
        ack = int.from_bytes(frame[42:46], "big")
        flags = frame[47]
        window = int.from_bytes(frame[48:50], "big")
        payload = frame[34 + 4 * offset:14 + total]
        write = {"session": session}
        report = Report(session)

        def drop(code):
            out.drops.append((code, session))

        def request(kind=REQUEST_ACK, seq_value=None):
            out.requests.append((session, kind, seq_value))

        if st.state == SYN_SENT:
            if flags & ACK and ack != st.nxt:
                if not flags & RST:
                    request(REQUEST_RST, ack)
                drop(DROP_STATE)
            elif flags & RST:
                if flags & ACK:
                    out.events.append((session, EVENT_RST))
                else:
                    drop(DROP_STATE)
            elif flags & SYN and flags & ACK:
                mss, scale = self.options(frame[54:34 + 4 * offset])
                peer_mss = DEFAULT_MSS if mss is None else mss
                write["una"] = ack
                write["wnd"] = (window, seq, ack)
                write["re"] = self.right_edge(ack, window)
                write["rcv_nxt"] = seq_add(seq, 1)
                write["opt"] = (min(st.loc_mss, peer_mss), 0 if scale is None else min(scale, MAX_SCALE),
                                int(scale is not None))
                out.events.append((session, EVENT_SYN_ACK))
                request()
            else:
                drop(DROP_STATE)
        elif flags & RST:
            receive_window = (st.rcv_wnd << st.rcv_scale) if st.ws_ok else st.syn_wnd
            distance = (seq - st.rcv_nxt) & MASK32
            if distance == 0:
                out.events.append((session, EVENT_RST))
            elif distance < receive_window:
                request()
                drop(DROP_STATE)
            else:
                drop(DROP_SEQUENCE)
        elif flags & SYN:
            request()
            drop(DROP_STATE)
        elif not flags & ACK:
            drop(DROP_STATE)
        elif seq_lt(st.nxt, ack):
            request()
            drop(DROP_SEQUENCE)
        else:
            # Acknowledgment and window
            una = st.una
            wnd = st.wnd
            scaled = (window << st.peer_scale) & MASK32 if st.ws_ok else window
            if seq_lt(st.una, ack):
                write["una"] = ack
                write["dup"] = 0
                una = ack
            if seq_le(st.una, ack) and (seq_lt(st.wl1, seq) or (st.wl1 == seq and seq_le(st.wl2, ack))):
                write["wnd"] = (scaled, seq, ack)
                wnd = scaled
            if "una" in write or "wnd" in write:
                write["re"] = self.right_edge(una, wnd)
            if not payload and not flags & FIN and ack == st.una and scaled == st.wnd and st.una != st.nxt:
                write["dup"] = min(st.dup + 1, 3)
                report.dup = True
                report.dup_third = st.dup == 2
            if st.fin_sent and seq_lt(st.una, ack) and ack == st.nxt:
                out.events.append((session, EVENT_FIN_ACKED))

            # Payload and FIN
            if payload or flags & FIN:
                first_new = seq == st.rcv_nxt or (
                    seq_le(seq, st.rcv_nxt) and seq_lt(st.rcv_nxt, seq_add(seq, len(payload))))
                if st.state not in RECEIVING:
                    request()
                    drop(DROP_STATE)
                elif not first_new:
                    request()
                    drop(DROP_SEQUENCE)
                else:
                    new = payload[(st.rcv_nxt - seq) & MASK32:]
                    words = (len(new) + 3) // 4
                    if words > fifo_free_words or (new and fifo_free_packets < 1):
                        drop(DROP_FIFO_FULL)
                    else:
                        if new:
                            out.packets.append((session, bytes(new)))
                            self.fifo_words += words
                            self.fifo_packets += 1
                            report.delivered = len(new)
                        write["rcv_nxt"] = seq_add(seq, len(payload) + (1 if flags & FIN else 0))

                        # New data alone waits for the delayed ACK, a FIN is answered at once
                        if flags & FIN:
                            request()
                            out.events.append((session, EVENT_FIN))
                        else:
                            report.ack_delay = True
                            report.ack_full = len(new) >= st.loc_mss

        report.una = write.get("una")
        report.rcv_nxt = write.get("rcv_nxt", st.rcv_nxt)
        out.segments.append(report)
        if len(write) > 1:
            out.writes.append(write)
            st.apply(write)
        return out
