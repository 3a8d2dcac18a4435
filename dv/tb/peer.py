# Exchange TCP peer model

import random
from dataclasses import dataclass, field

from .model import ACK, FIN, PSH, RST, SYN, build_frame, options_syn, parse_frame, parse_options, seq_add, seq_diff

SYN_RCVD = "SYN_RCVD"
ESTABLISHED = "ESTABLISHED"
CLOSE_WAIT = "CLOSE_WAIT"
LAST_ACK = "LAST_ACK"
FIN_WAIT_1 = "FIN_WAIT_1"
FIN_WAIT_2 = "FIN_WAIT_2"
CLOSING = "CLOSING"
TIME_WAIT = "TIME_WAIT"
CLOSED = "CLOSED"


DROP = "drop"
DUPLICATE = "duplicate"
DELAY = "delay"


@dataclass
class Targeted:
    """A fault for the next frame that match(frame) accepts; cycle is set when a frame took it."""

    match: object
    action: str
    cycles: int = 0
    cycle: int = None
    frame: bytes = None


def with_flags(flags, payload=False):
    """Match a TCP frame whose flags are exactly flags, with or without payload."""
    def match(frame):
        seg = parse_frame(frame)
        return seg is not None and seg.flags == flags and bool(seg.payload) == payload
    return match


class Faults:
    """Loss, duplication and reordering of frames on one direction of the link (seeded rng).

    events lists every fault as (cycle, action, frame), the action being DROP, DUPLICATE or DELAY
    (a frame held back for reordering counts as delayed).
    """

    def __init__(self, rng=None, loss=0.0, duplicate=0.0, reorder=0.0, hold_cycles=400):
        self.rng = rng or random.Random(0)
        self.loss = loss
        self.duplicate = duplicate
        self.reorder = reorder
        self.drop_if = None
        self.hold_cycles = hold_cycles
        self.held = None
        self.held_until = 0
        self.targets = []
        self.later = []
        self.events = []
        self.lost = 0
        self.duplicated = 0
        self.reordered = 0

    def on_next(self, match, action, cycles=0):
        """Drop, duplicate or delay the next frame that match(frame) accepts; returns its Targeted.

        A duplicate's copy follows cycles later (at once with 0), and a delayed frame passes cycles
        later. Targeted faults are taken in the order they were set, and a frame that takes one
        skips the random faults.
        """
        target = Targeted(match, action, cycles)
        self.targets.append(target)
        return target

    def push(self, item, cycle=0):
        """Return the frames to deliver now for one frame entering the link.

        drop_if, when set, is called with the frame and drops it when it returns True.
        """
        target = next((t for t in self.targets if t.match(item)), None)
        if target is not None:
            return self._take(target, item, cycle)
        if self.drop_if is not None and self.drop_if(item):
            self.lost += 1
            self.events.append((cycle, DROP, item))
            return []
        if self.loss and self.rng.random() < self.loss:
            self.lost += 1
            self.events.append((cycle, DROP, item))
            return []
        copies = [item]
        if self.duplicate and self.rng.random() < self.duplicate:
            self.duplicated += 1
            self.events.append((cycle, DUPLICATE, item))
            copies.append(item)
        if self.held is not None:
            held, self.held = self.held, None
            return copies + [held]
        if self.reorder and self.rng.random() < self.reorder:
            self.reordered += 1
            self.events.append((cycle, DELAY, copies[0]))
            self.held = copies[0]
            self.held_until = cycle + self.hold_cycles
            return copies[1:]
        return copies

    def _take(self, target, item, cycle):
        self.targets.remove(target)
        target.cycle = cycle
        target.frame = item
        self.events.append((cycle, target.action, item))
        if target.action == DROP:
            self.lost += 1
            return []
        if target.action == DUPLICATE:
            self.duplicated += 1
            if not target.cycles:
                return [item, item]
            self.later.append((cycle + target.cycles, item))
            return [item]
        self.later.append((cycle + target.cycles, item))
        return []

    def next_release(self):
        """First cycle at which a held or delayed frame is due, or None."""
        due = [c for c, _ in self.later]
        if self.held is not None:
            due.append(self.held_until)
        return min(due) if due else None

    def flush(self, cycle=None):
        """Release a frame held back for reordering and delayed frames (with cycle, only once due)."""
        out = []
        if self.held is not None and (cycle is None or cycle >= self.held_until):
            out.append(self.held)
            self.held = None
        if self.later:
            due = [(c, f) for c, f in self.later if cycle is None or c <= cycle]
            self.later = [(c, f) for c, f in self.later if cycle is not None and c > cycle]
            out += [f for _, f in sorted(due, key=lambda d: d[0])]
        return out


@dataclass
class PeerOptions:
    """What the peer answers to a SYN on one port. mss or scale None leaves that option out.

    With ack_every clear, in-order data is acknowledged at every second segment or delack_cycles after
    the first, or never when delack_cycles is 0. buffer, when set, is the receive buffer that the
    application empties only through Peer.read, so the window closes as data arrives.
    """

    isn: int = 0x10000000
    window: int = 65535
    mss: int = 1460
    scale: int = None
    ack_every: bool = True
    buffer: int = None
    delack_cycles: int = 0


@dataclass
class Connection:
    """Peer side of one connection. Stream offsets count from the engine's ISN + 1."""

    port: int
    engine_mac: int
    engine_ip: int
    engine_port: int
    options: PeerOptions
    state: str = SYN_RCVD
    irs: int = 0
    iss: int = 0
    snd_una: int = 0
    snd_nxt: int = 0
    engine_mss: int = 536
    engine_scale: int = None
    ws_ok: bool = False
    window: int = 0
    engine_window: int = 0
    first: bytearray = field(default_factory=bytearray)
    known: bytearray = field(default_factory=bytearray)
    rcv_off: int = 0
    max_right: int = 0
    fin_received: bool = False
    fin_queued: bool = False
    fin_sent: bool = False
    send_buffer: bytearray = field(default_factory=bytearray)
    errors: list = field(default_factory=list)
    log: list = field(default_factory=list)
    retransmitted: int = 0
    beyond_current_window: int = 0
    duplicate_acks: int = 0
    last_send_cycle: int = 0
    reset_by_engine: bool = False
    syn_count: int = 0
    unread: int = 0
    unacked_segments: int = 0
    ack_due: int = None
    acks_sent: int = 0
    probes_answered: int = 0

    @property
    def rcv_nxt(self):
        return seq_add(self.irs, 1 + self.rcv_off + int(self.fin_received))

    @property
    def delivered(self):
        """Bytes received in order, each exactly once."""
        return bytes(self.first[:self.rcv_off])

    def window_field(self):
        if self.ws_ok:
            return min(self.window >> self.options.scale, 0xFFFF)
        return min(self.window, 0xFFFF)

    def advertised_bytes(self):
        return self.window_field() << (self.options.scale if self.ws_ok else 0)


class Peer:
    """The exchange's TCP peer (passive open), from RFC 9293 and the engine's subset.

    receive(frame, cycle) takes a frame the MAC passed; frames the peer sends are collected with
    poll(cycle). Both directions go through Faults (to_peer, to_engine). Every connection records
    errors: a bad checksum, data outside the advertised window, a retransmitted byte that differs
    from the byte first received, and segments the peer cannot place.

    With resend_syn_ack set, a SYN-ACK that is not acknowledged is sent again every rto_cycles. With
    reset_closed set, a segment for no connection is answered with an RST as RFC 9293 asks of a
    CLOSED connection, instead of being recorded as an error; rst_replies lists them as (cycle, port).
    """

    def __init__(self, mac, ip, rng=None, delay=0, log=None):
        self.mac = mac
        self.ip = ip
        self.rng = rng or random.Random(1)
        self.delay = delay
        self.log = log
        self.ports = {}
        self.default_options = PeerOptions()
        self.connections = {}
        self.closed = []
        self.to_peer = Faults(self.rng)
        self.to_engine = Faults(self.rng)
        self.outbox = []
        self.on_output = None
        self.errors = []
        self.rto_cycles = 20000
        self.resend_syn_ack = False
        self.reset_closed = False
        self.rst_replies = []

    # Configuration

    def listen(self, port, options=None):
        """Answer SYNs to port with options (default_options when None)."""
        self.ports[port] = options or self.default_options

    def connection(self, port):
        """Return the live connection on a local port, or None."""
        for conn in self.connections.values():
            if conn.port == port:
                return conn
        return None

    def all_connections(self, port=None):
        conns = self.closed + list(self.connections.values())
        return [c for c in conns if port is None or c.port == port]

    def all_errors(self):
        out = list(self.errors)
        for conn in self.all_connections():
            out += [f"port {conn.port}: {e}" for e in conn.errors]
        return out

    # Output

    def _emit(self, conn, flags, seq=None, payload=b"", options=b"", ack=None, cycle=0):
        seq = conn.snd_nxt if seq is None else seq
        if ack is None:
            ack = conn.rcv_nxt if flags & ACK else 0
        frame = build_frame(conn.engine_mac, self.mac, self.ip, conn.engine_ip, conn.port, conn.engine_port,
                            seq, ack, flags, conn.window_field() if not flags & SYN else min(conn.window, 0xFFFF),
                            payload=payload, options=options)
        if flags & ACK and not flags & SYN:
            conn.max_right = max(conn.max_right, conn.rcv_off + conn.advertised_bytes())
            conn.unacked_segments = 0
            conn.ack_due = None
            conn.acks_sent += 1
        conn.log.append(("tx", cycle, seq, flags, len(payload)))
        for item in self.to_engine.push(frame, cycle):
            self.outbox.append((cycle + self.delay, item))
        if self.on_output is not None:
            self.on_output()
        return frame

    def frame(self, conn, flags, seq=None, ack=None, window=None, payload=b""):
        """Build a frame of one connection from its state, with any field chosen instead."""
        return build_frame(conn.engine_mac, self.mac, self.ip, conn.engine_ip, conn.port, conn.engine_port,
                           conn.snd_nxt if seq is None else seq, conn.rcv_nxt if ack is None else ack, flags,
                           conn.window_field() if window is None else window, payload=payload)

    def send_raw(self, conn, flags, ack=None, window=None, cycle=0):
        """Send one frame past the link faults, with a chosen acknowledgment and window field."""
        frame = self.frame(conn, flags, ack=ack, window=window)
        conn.log.append(("tx", cycle, conn.snd_nxt, flags, 0))
        self.outbox.append((cycle, frame))
        if self.on_output is not None:
            self.on_output()
        return frame

    def poll(self, cycle):
        """Return the frames due for the engine by this cycle."""
        self._timers(cycle)
        for item in self.to_engine.flush(cycle):
            self.outbox.append((cycle, item))
        for item in self.to_peer.flush(cycle):
            self._receive(item, cycle)
        due = [f for c, f in self.outbox if c <= cycle]
        self.outbox = [(c, f) for c, f in self.outbox if c > cycle]
        return due

    def flush(self, cycle):
        for item in self.to_engine.flush():
            self.outbox.append((cycle, item))

    def next_event(self, cycle):
        """First cycle after cycle at which the peer may act on its own (timers, held frames)."""
        due = [cycle + 100000]
        for link in (self.to_engine, self.to_peer):
            release = link.next_release()
            if release is not None:
                due.append(release)
        for conn in self.connections.values():
            if conn.ack_due is not None:
                due.append(conn.ack_due)
            if conn.snd_una != conn.snd_nxt and (conn.state != SYN_RCVD or self.resend_syn_ack):
                due.append(conn.last_send_cycle + self.rto_cycles + 1)
        return max(cycle + 1, min(due))

    # Actions

    def ack_now(self, conn, cycle=0):
        self._emit(conn, ACK, cycle=cycle)

    def set_window(self, conn, window, announce=True, cycle=0):
        """Change the receive window (it may shrink) and announce it with an ACK."""
        conn.window = window
        if announce:
            self.ack_now(conn, cycle)

    def read(self, conn, count=None, announce=True, cycle=0):
        """Let the application read count bytes (all by default) from a buffered connection."""
        count = conn.unread if count is None else min(count, conn.unread)
        conn.unread -= count
        if conn.options.buffer is not None:
            conn.window = conn.options.buffer - conn.unread
        if announce:
            self.ack_now(conn, cycle)

    def send_data(self, conn, data, cycle=0):
        conn.send_buffer += bytes(data)
        self._transmit(conn, cycle)

    def send_fin(self, conn, cycle=0):
        conn.fin_queued = True
        self._transmit(conn, cycle)

    def send_rst(self, conn, seq=None, cycle=0):
        """Send RST with ACK at seq (default SND.NXT) and close."""
        self._emit(conn, RST | ACK, seq=seq, cycle=cycle)
        self._close(conn)

    def _close(self, conn):
        conn.state = CLOSED
        key = (conn.engine_ip, conn.engine_port, conn.port)
        if self.connections.get(key) is conn:
            del self.connections[key]
            self.closed.append(conn)

    def _transmit(self, conn, cycle):
        if conn.state not in (ESTABLISHED, CLOSE_WAIT, FIN_WAIT_1, CLOSING, LAST_ACK):
            return
        sent = seq_diff(conn.snd_nxt, seq_add(conn.iss, 1))
        while sent < len(conn.send_buffer):
            inflight = seq_diff(conn.snd_nxt, conn.snd_una)
            room = conn.engine_window - inflight
            size = min(conn.engine_mss, len(conn.send_buffer) - sent, room)
            if size <= 0:
                break
            self._emit(conn, ACK | PSH, payload=bytes(conn.send_buffer[sent:sent + size]), cycle=cycle)
            conn.snd_nxt = seq_add(conn.snd_nxt, size)
            conn.last_send_cycle = cycle
            sent += size
        if conn.fin_queued and not conn.fin_sent and sent == len(conn.send_buffer):
            self._emit(conn, FIN | ACK, cycle=cycle)
            conn.snd_nxt = seq_add(conn.snd_nxt, 1)
            conn.fin_sent = True
            conn.last_send_cycle = cycle
            if conn.state == ESTABLISHED:
                conn.state = FIN_WAIT_1
            elif conn.state == CLOSE_WAIT:
                conn.state = LAST_ACK

    def _timers(self, cycle):
        for conn in list(self.connections.values()):
            if conn.ack_due is not None and cycle >= conn.ack_due:
                self.ack_now(conn, cycle)
            if conn.snd_una == conn.snd_nxt or cycle - conn.last_send_cycle <= self.rto_cycles:
                continue
            if conn.state != SYN_RCVD:
                self._go_back(conn, cycle)
            elif self.resend_syn_ack:
                self._syn_ack(conn, cycle)

    def _go_back(self, conn, cycle):
        conn.snd_nxt = conn.snd_una
        conn.fin_sent = False
        conn.last_send_cycle = cycle
        self._transmit(conn, cycle)

    # Input

    def receive(self, frame, cycle=0):
        """Take one frame passed by the MAC, through the to_peer faults."""
        for item in self.to_peer.push(frame, cycle):
            self._receive(item, cycle)

    def _receive(self, frame, cycle):
        seg = parse_frame(frame)
        if seg is None:
            self.errors.append(f"cycle {cycle}: frame is not IPv4 TCP")
            return
        if seg.dst_mac != self.mac or seg.dst_ip != self.ip:
            self.errors.append(f"cycle {cycle}: frame to {seg.dst_mac:012x} {seg.dst_ip:08x} is not for the peer")
            return
        if not seg.ip_checksum_ok or not seg.tcp_checksum_ok:
            self.errors.append(f"cycle {cycle}: bad checksum (ip {seg.ip_checksum_ok}, tcp {seg.tcp_checksum_ok})"
                               f" seq {seg.seq:08x} flags {seg.flags:02x}")
            return
        key = (seg.src_ip, seg.sport, seg.dport)
        conn = self.connections.get(key)
        if seg.flags & SYN and not seg.flags & ACK:
            self._syn(seg, key, conn, cycle)
            return
        if conn is None:
            if seg.flags & RST:
                return
            if self.reset_closed:
                self._reset_reply(seg, cycle)
            else:
                self.errors.append(f"cycle {cycle}: segment for no connection, port {seg.dport} flags {seg.flags:02x}")
            return
        conn.log.append(("rx", cycle, seg.seq, seg.flags, len(seg.payload)))
        if seg.flags & RST:
            self._rst(conn, seg, cycle)
            return
        if not seg.flags & ACK:
            conn.errors.append(f"cycle {cycle}: segment without ACK, flags {seg.flags:02x}")
            return
        if not seg.payload and not seg.flags & FIN and conn.state != SYN_RCVD and not self._acceptable(conn, seg):
            # Answer an unacceptable empty segment (a probe or keepalive) with an ACK and drop it
            conn.probes_answered += 1
            self.ack_now(conn, cycle)
            return
        self._ack(conn, seg, cycle)
        if conn.state == CLOSED:
            return
        if seg.payload or seg.flags & FIN:
            self._data(conn, seg, cycle)

    def _acceptable(self, conn, seg):
        """RFC 9293 acceptability test for a segment without payload."""
        offset = seq_diff(seg.seq, conn.rcv_nxt)
        window = conn.advertised_bytes()
        if window == 0:
            return offset == 0
        return 0 <= offset < window

    def _syn(self, seg, key, conn, cycle):
        if conn is not None:
            if conn.state == SYN_RCVD and seg.seq == conn.irs:
                conn.syn_count += 1
                self._syn_ack(conn, cycle)
                return
            # Answer an old duplicate of the opening SYN with an ACK, as for any unacceptable segment
            if seg.seq == conn.irs:
                conn.log.append(("rx", cycle, seg.seq, seg.flags, len(seg.payload)))
                conn.syn_count += 1
                self.ack_now(conn, cycle)
                return
            conn.errors.append(f"cycle {cycle}: SYN on a live connection")
            return
        options = self.ports.get(seg.dport)
        if options is None:
            self.errors.append(f"cycle {cycle}: SYN to port {seg.dport}, which is not listening")
            return
        engine = parse_options(seg.options)
        window = options.window if options.buffer is None else min(options.window, options.buffer)
        conn = Connection(port=seg.dport, engine_mac=seg.src_mac, engine_ip=seg.src_ip, engine_port=seg.sport,
                          options=options, irs=seg.seq, iss=options.isn, snd_una=options.isn,
                          snd_nxt=options.isn, window=window)
        conn.engine_mss = engine.get("mss", 536)
        conn.engine_scale = engine.get("scale")
        conn.ws_ok = conn.engine_scale is not None and options.scale is not None
        conn.engine_window = seg.window
        conn.syn_count = 1
        conn.log.append(("rx", cycle, seg.seq, seg.flags, len(seg.payload)))
        self.connections[key] = conn
        self._syn_ack(conn, cycle)

    def _syn_ack(self, conn, cycle):
        options = options_syn(conn.options.mss, conn.options.scale if conn.engine_scale is not None else None)
        self._emit(conn, SYN | ACK, seq=conn.iss, options=options, ack=seq_add(conn.irs, 1), cycle=cycle)
        conn.snd_nxt = seq_add(conn.iss, 1)
        conn.last_send_cycle = cycle
        conn.max_right = max(conn.max_right, min(conn.window, 0xFFFF))

    def _reset_reply(self, seg, cycle):
        """Answer a segment for no connection: RST at SEG.ACK, or RST ACK of the segment without ACK."""
        if seg.flags & ACK:
            seq, ack, flags = seg.ack, 0, RST
        else:
            length = len(seg.payload) + int(bool(seg.flags & SYN)) + int(bool(seg.flags & FIN))
            seq, ack, flags = 0, seq_add(seg.seq, length), RST | ACK
        frame = build_frame(seg.src_mac, self.mac, self.ip, seg.src_ip, seg.dport, seg.sport, seq, ack, flags, 0)
        self.rst_replies.append((cycle, seg.dport))
        for item in self.to_engine.push(frame, cycle):
            self.outbox.append((cycle + self.delay, item))
        if self.on_output is not None:
            self.on_output()

    def _rst(self, conn, seg, cycle):
        offset = seq_diff(seg.seq, conn.rcv_nxt)
        if conn.state == SYN_RCVD or 0 <= offset < max(conn.advertised_bytes(), 1):
            conn.reset_by_engine = True
            self._close(conn)
        else:
            conn.errors.append(f"cycle {cycle}: RST outside the window, seq {seg.seq:08x}")

    def _ack(self, conn, seg, cycle):
        if conn.state == SYN_RCVD:
            if seg.ack != seq_add(conn.iss, 1):
                conn.errors.append(f"cycle {cycle}: bad ACK {seg.ack:08x} in SYN_RCVD")
                return
            conn.state = ESTABLISHED
            conn.snd_una = seg.ack
        if seq_diff(seg.ack, conn.snd_nxt) > 0:
            conn.errors.append(f"cycle {cycle}: ACK {seg.ack:08x} above SND.NXT {conn.snd_nxt:08x}")
            return
        advanced = seq_diff(seg.ack, conn.snd_una) > 0
        scale = conn.engine_scale if conn.ws_ok else 0
        window = seg.window << scale
        if advanced:
            conn.snd_una = seg.ack
            conn.duplicate_acks = 0
            conn.last_send_cycle = cycle
        elif seg.ack == conn.snd_una and not seg.payload and conn.snd_una != conn.snd_nxt \
                and window == conn.engine_window:
            conn.duplicate_acks += 1
            if conn.duplicate_acks == 3:
                self._go_back(conn, cycle)
        conn.engine_window = window

        # Move the close states on when our FIN is acknowledged
        if conn.fin_sent and seg.ack == conn.snd_nxt:
            if conn.state == LAST_ACK:
                self._close(conn)
                return
            if conn.state == FIN_WAIT_1:
                conn.state = FIN_WAIT_2
            elif conn.state == CLOSING:
                conn.state = TIME_WAIT
        self._transmit(conn, cycle)

    def _data(self, conn, seg, cycle):
        offset = seq_diff(seg.seq, seq_add(conn.irs, 1))
        length = len(seg.payload)
        if length and offset < 0:
            conn.errors.append(f"cycle {cycle}: data below the engine's ISN, seq {seg.seq:08x}")
            return
        if length and offset + length > conn.max_right:
            conn.errors.append(f"cycle {cycle}: data outside the window, seq {seg.seq:08x} length {length},"
                               f" right edge offset {conn.max_right}")
        window_end = conn.rcv_off + conn.advertised_bytes()
        if length and offset + length > window_end:
            conn.beyond_current_window += 1

        # Compare bytes seen before with their first copy
        differ = 0
        for i, byte in enumerate(seg.payload):
            position = offset + i
            if position < len(conn.known) and conn.known[position]:
                conn.retransmitted += 1
                if conn.first[position] != byte:
                    differ += 1
        if differ:
            conn.errors.append(f"cycle {cycle}: {differ} retransmitted bytes differ from the first copy,"
                               f" seq {seg.seq:08x} length {length}")

        # Store new bytes inside the window and trim the rest
        end = offset + length
        stored_end = min(end, window_end)
        if stored_end > len(conn.first):
            grow = stored_end - len(conn.first)
            conn.first += bytes(grow)
            conn.known += bytes(grow)
        for position in range(max(offset, 0), stored_end):
            if not conn.known[position]:
                conn.first[position] = seg.payload[position - offset]
                conn.known[position] = 1
        before = conn.rcv_off
        while conn.rcv_off < len(conn.known) and conn.known[conn.rcv_off]:
            conn.rcv_off += 1
        if conn.options.buffer is not None:
            conn.unread += conn.rcv_off - before
            conn.window = max(0, conn.options.buffer - conn.unread)

        # Take a FIN at the edge
        fin_taken = False
        if seg.flags & FIN and not conn.fin_received and end == conn.rcv_off:
            conn.fin_received = True
            fin_taken = True
            if conn.state == ESTABLISHED:
                conn.state = CLOSE_WAIT
            elif conn.state == FIN_WAIT_1:
                conn.state = CLOSING
            elif conn.state == FIN_WAIT_2:
                conn.state = TIME_WAIT

        # Acknowledge at once unless this is new in-order data that a delayed ACK may cover
        new_in_order = offset <= before < end and end == conn.rcv_off
        if conn.options.ack_every or not new_in_order or fin_taken or seg.flags & FIN:
            self.ack_now(conn, cycle)
            return
        # Without a delay the peer leaves in-order data unacknowledged
        if not conn.options.delack_cycles:
            return
        conn.unacked_segments += 1
        if conn.unacked_segments >= 2:
            self.ack_now(conn, cycle)
        elif conn.ack_due is None:
            conn.ack_due = cycle + conn.options.delack_cycles


def segments(frames):
    """Parse a list of frames, skipping any that are not TCP."""
    out = []
    for frame in frames:
        seg = parse_frame(frame)
        if seg is not None:
            out.append(seg)
    return out

