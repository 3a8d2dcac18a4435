# Retransmit builder tests

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from clock_reset import start_in_reset  # noqa: E402

MASK32 = 0xFFFFFFFF
HEADER_BYTES = 54
PAYLOAD_BEAT = 13
HEADER_WORDS = 14
SEG_SPACING = 15

STATE_CLOSED = 0
STATE_SYN_SENT = 1
STATE_ESTABLISHED = 2
STATE_CLOSE_WAIT = 7

REQUEST_SYN = 1
REQUEST_FIN = 2

TABLE_PORTS = ("st_state", "st_snd_una", "st_snd_nxt", "st_snd_wnd", "st_fin_sent", "st_eff_mss", "st_rcv_nxt",
               "st_rcv_wnd", "st_syn_wnd", "st_ws_ok", "st_ip_sum", "st_tcp_sum")


def seq_diff(a, b):
    """Return a - b as a signed 32-bit sequence difference."""
    d = (a - b) & MASK32
    return d - (1 << 32) if d >= 1 << 31 else d


def ones_sum(data):
    """Folded ones'-complement sum of big-endian 16-bit words; an odd last byte is padded."""
    if len(data) % 2:
        data = bytes(data) + b"\x00"
    total = 0
    for index in range(0, len(data), 2):
        total += (data[index] << 8) | data[index + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def fold(value):
    while value >> 16:
        value = (value & 0xFFFF) + (value >> 16)
    return value


class Session:
    """One session as the session table, the launch tap and the peer see it."""

    def __init__(self, index, rng):
        self.index = index
        self.state = STATE_CLOSED
        self.una = self.nxt = self.planned = 0
        self.fin_sent = False
        self.eff_mss = 1460
        self.rcv_nxt = rng.getrandbits(32)
        self.rcv_wnd = rng.randrange(1, 1 << 16)
        self.syn_wnd = rng.randrange(1, 1 << 16)
        self.ws_ok = rng.random() < 0.5
        self.snd_wnd = 1 << 20
        self.edge = 0
        self.recover = 0
        self.recovery = False
        self.ack_checks = []
        self.bytes = {}
        self.acks = {self.rcv_nxt}
        self.goback = None
        self.expect = {"syn": 0, "fin": 0}
        self.seen = {"syn": 0, "fin": 0, "fast": 0, "fast_expected": 0, "recovery": 0, "recovery_expected": 0,
                     "frames": 0, "poisoned": 0}
        self.reset_cycle = None

        # Zero every per-frame header field
        self.remote_mac = bytes(rng.getrandbits(8) for _ in range(6))
        self.local_mac = bytes(rng.getrandbits(8) for _ in range(6))
        self.local_ip = bytes(rng.getrandbits(8) for _ in range(4))
        self.remote_ip = bytes(rng.getrandbits(8) for _ in range(4))
        self.local_port = 1024 + index
        self.remote_port = rng.randrange(1024, 65536)
        header = (self.remote_mac + self.local_mac + b"\x08\x00\x45\x00" + bytes(4) + b"\x40\x00\x40\x06"
                  + bytes(2) + self.local_ip + self.remote_ip + self.local_port.to_bytes(2, "big")
                  + self.remote_port.to_bytes(2, "big") + bytes(18))
        assert len(header) == 56
        self.header = header
        self.words = [int.from_bytes(header[4 * j:4 * j + 4], "little") for j in range(HEADER_WORDS)]
        addresses = self.local_ip + self.remote_ip
        self.ip_sum = fold(0x4500 + 0x4000 + 0x4006 + ones_sum(addresses))
        self.tcp_sum = fold(ones_sum(addresses) + 0x0006 + self.local_port + self.remote_port)

    def settle_recovery(self, edge):
        """Apply the recovery checks of ACKs sampled before the given edge.

        An ACK sampled at edge t is compared with the recovery point as it stands after
        edge t and ends recovery at edge t + 1.
        """
        while self.ack_checks and self.ack_checks[0][0] + 1 <= edge:
            _, value = self.ack_checks.pop(0)
            if self.recovery and seq_diff(value, self.recover) >= 0:
                self.recovery = False

    def end_recovery(self, edge):
        self.settle_recovery(edge)
        self.recovery = False

    def widen(self):
        """Track the highest right edge of the peer's window seen so far."""
        right = (self.una + self.snd_wnd) & MASK32
        if seq_diff(right, self.edge) > 0:
            self.edge = right

    @property
    def window(self):
        return self.rcv_wnd if self.ws_ok else self.syn_wnd

    def open(self, isn, established=True):
        self.state = STATE_ESTABLISHED if established else STATE_SYN_SENT
        self.una = isn if not established else (isn + 1) & MASK32
        self.nxt = self.planned = (isn + 1) & MASK32
        self.fin_sent = False
        self.recover = isn
        self.bytes = {}
        self.edge = (self.una + self.snd_wnd) & MASK32
        self.goback = None
        self.expect = {"syn": 0, "fin": 0}
        self.reset_cycle = None


class Env:
    """Plays the session table, launch tap, parser, timer wheel, template store and arbiter."""

    def __init__(self, dut, seed, grant_rate=0.6, ready_rate=0.8, host_rate=0.05):
        self.dut = dut
        self.rng = random.Random(seed)
        self.session_width = int(os.environ["RTX_SESSION_WIDTH"])
        self.ring_width = int(os.environ["RTX_RING_WIDTH"])
        self.ring_bytes = 1 << self.ring_width
        self.count = 1 << self.session_width
        self.sessions = [Session(index, self.rng) for index in range(self.count)]
        self.by_ports = {(s.local_port, s.remote_port): s for s in self.sessions}
        self.grant_rate = grant_rate
        self.ready_rate = ready_rate
        self.host_rate = host_rate
        self.cap = 1518
        self.cycle = 0
        self.cache = {}
        self.beats = deque()
        self.seg_queue = deque()
        self.last_seg = -SEG_SPACING
        self.events = []
        self.hdr_pending = None
        self.host_request = None
        self.strict_fast = True
        self.ack_hook = None
        self.frame = None
        self.frame_start = None
        self.frame_offered = None
        self.pause = 0
        self.pause_left = 0
        self.idle_ready = []
        self.requests = {}
        self.sent_cycles = {}
        self.recovery_cycles = {}
        self.reports = {}
        self.drive_log = deque(maxlen=8)
        self.frames = []
        self.stats = {"frames": 0, "bytes": 0, "orders": 0, "aborted": 0, "acks": 0, "rtos": 0, "dups": 0,
                      "fast": 0, "recovery": 0, "syn": 0, "fin": 0, "stalls": 0, "cut": 0, "poisoned": 0}

    def drive(self, name, value):
        if self.cache.get(name) != value:
            getattr(self.dut, name).value = value
            self.cache[name] = value

    async def start(self):
        dut = self.dut
        start_in_reset(dut)
        for name in ("tap_valid", "tap_session", "tap_seq", "tap_data", "tap_keep", "tap_first", "tap_last",
                     "tap_commit", "s_host_valid", "s_host_addr", "rto_valid", "rto_session", "seg_valid",
                     "seg_session", "seg_una_en", "seg_una", "seg_dup_third", "init_valid", "init_session",
                     "init_isn", "reset_valid", "reset_session", "state_wr_valid", "state_wr_session", "state_wr_state",
                     "m_hdr_rd_grant", "m_hdr_rd_data", *TABLE_PORTS):
            self.drive(name, 0)
        self.drive("m_rtx_tready", 1)
        self.drive("cfg_bg_cap", self.cap)
        await self.reset()

    async def reset(self, cycles=3):
        """Hold rst, drop what was in flight and close every session."""
        self.drive("rst", 1)
        for _ in range(cycles):
            await self.step(in_reset=True)
        self.drive("rst", 0)
        if self.frame is not None:
            self.stats["cut"] += 1
        self.frame = None
        self.frame_offered = None
        self.beats.clear()
        self.seg_queue.clear()
        self.events = []
        self.hdr_pending = None
        for session in self.sessions:
            session.state = STATE_CLOSED
            session.goback = None
            session.expect = {"syn": 0, "fin": 0}
            session.planned = session.nxt
            session.recovery = False
            session.ack_checks = []

    # Scenario actions

    def init(self, session, isn, established=True):
        """Open a session, with the SYN-ACK already taken when established."""
        self.events.append(("init", session.index, isn))
        session.open(isn, established)
        self.stats.setdefault("opens", 0)
        self.stats["opens"] += 1

    def session_reset(self, session):
        self.events.append(("reset", session.index))
        session.state = STATE_CLOSED
        session.goback = None
        session.expect = {"syn": 0, "fin": 0}

    def state_write(self, session, state):
        """Control writes a new state; CLOSED acts as a session reset."""
        self.events.append(("state", session.index, state))
        session.state = state
        if state == STATE_CLOSED:
            session.goback = None
            session.expect = {"syn": 0, "fin": 0}

    def reset_now(self, session, close=False):
        """Drive a session reset, or a write to CLOSED, at the coming edge."""
        if close:
            assert not self.cache.get("state_wr_valid")
            self.drive("state_wr_valid", 1)
            self.drive("state_wr_session", session.index)
            self.drive("state_wr_state", STATE_CLOSED)
        else:
            assert not self.cache.get("reset_valid")
            self.drive("reset_valid", 1)
            self.drive("reset_session", session.index)
        session.state = STATE_CLOSED
        session.goback = None
        session.expect = {"syn": 0, "fin": 0}
        session.reset_cycle = self.cycle
        session.end_recovery(self.cycle)

    def rto(self, session):
        self.events.append(("rto", session.index))

    def ack(self, session, value):
        self.seg_queue.append(("ack", session.index, value & MASK32))

    def dup(self, session):
        self.seg_queue.append(("dup", session.index, None))

    def fin(self, session):
        """Launch sends the FIN: SND.NXT advances by one and FIN_SENT is set."""
        self.events.append(("fin", session.index))

    def credit(self, session):
        return (session.una & ~3) + self.ring_bytes - session.planned

    def order(self, session, length, abort=False):
        """Queue an order's tap beats; returns False when the ring has no room for it."""
        if seq_diff((session.una & ~3) + self.ring_bytes, session.planned + length) < 0:
            return False
        seq = session.planned
        message = [self.rng.getrandbits(8) for _ in range(length)]
        frame_beats = (HEADER_BYTES + length + 3) // 4
        last = frame_beats - 1
        if abort:
            last = self.rng.randrange(PAYLOAD_BEAT, frame_beats)
        else:
            session.planned = (seq + length) & MASK32
        for _ in range(PAYLOAD_BEAT + self.rng.choice([0, 0, 2, 6])):
            self.beats.append(None)
        for beat in range(PAYLOAD_BEAT, last + 1):
            data = 0
            keep = 0
            for lane in range(4):
                index = beat * 4 + lane - HEADER_BYTES
                if 0 <= index < length:
                    value = message[index]
                    keep |= 1 << lane
                else:
                    value = self.rng.getrandbits(8)
                data |= value << (8 * lane)
            self.beats.append({"session": session.index, "seq": seq, "data": data, "keep": keep,
                               "first": beat == PAYLOAD_BEAT, "last": beat == last,
                               "commit": not abort and beat == last, "message": message})
        self.stats["aborted" if abort else "orders"] += 1
        return True

    def fill(self, session, limit, lengths=(1, 2, 3, 7, 64, 200, 256)):
        """Queue committed orders until about limit bytes are outstanding or the ring is full."""
        while seq_diff(session.planned, session.una) < limit:
            length = self.rng.choice(lengths)
            if not self.order(session, min(length, 256)):
                break

    # One cycle

    async def step(self, in_reset=False):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        if self.pause_left:
            self.pause_left -= 1
            self.ready = 0
        else:
            self.ready = 1 if self.rng.random() < self.ready_rate else 0
        self.drive("m_rtx_tready", self.ready)
        if not in_reset:
            self.monitor()
        self.serve_header()
        self.serve_table()
        if not in_reset:
            self.apply_events()
            self.drive_tap()
        else:
            self.drive_idle()
        self.drive_host()

    def drive_idle(self):
        for name in ("tap_valid", "rto_valid", "seg_valid", "init_valid", "reset_valid", "state_wr_valid"):
            self.drive(name, 0)

    def serve_header(self):
        """Grant header reads at random and return data in the cycle after the grant."""
        dut = self.dut
        if self.hdr_pending is not None:
            session, word = self.hdr_pending
            self.drive("m_hdr_rd_data", self.sessions[session].words[word] if word < HEADER_WORDS else 0)
            self.hdr_pending = None
        else:
            self.drive("m_hdr_rd_data", self.rng.getrandbits(32))
        if int(dut.m_hdr_rd_en.value):
            grant = int(self.rng.random() < self.grant_rate)
            if grant:
                address = int(dut.m_hdr_rd_addr.value)
                self.hdr_pending = (address >> 4, address & 0xF)
        else:
            grant = int(self.rng.random() < 0.3)
        self.drive("m_hdr_rd_grant", grant)

    def serve_table(self):
        """Drive the entry addressed by st_rd_session as written up to the previous edge."""
        index = int(self.dut.st_rd_session.value)
        session = self.sessions[index]
        values = (session.state, session.una, session.nxt, session.snd_wnd, int(session.fin_sent), session.eff_mss,
                  session.rcv_nxt, session.rcv_wnd, session.syn_wnd, int(session.ws_ok), session.ip_sum,
                  session.tcp_sum)
        for name, value in zip(TABLE_PORTS, values):
            self.drive(name, value)
        self.drive_log.append((self.cycle, index, session.una, session.nxt, session.state, session.fin_sent))

    def apply_events(self):
        """Present this cycle's events; their table writes show from the next cycle."""
        rto = init = reset = state = None
        later = []
        for event in self.events:
            kind = event[0]
            if kind == "rto" and rto is None:
                rto = event[1]
            elif kind == "init" and init is None:
                init = event
            elif kind == "reset" and reset is None:
                reset = event[1]
            elif kind == "state" and state is None:
                state = event
            elif kind == "fin":
                session = self.sessions[event[1]]
                session.nxt = session.planned = (session.nxt + 1) & MASK32
                session.fin_sent = True
            else:
                later.append(event)
        self.events = later

        self.drive("rto_valid", int(rto is not None))
        if rto is not None:
            self.drive("rto_session", rto)
            self.expect_rto(self.sessions[rto])
        self.drive("init_valid", int(init is not None))
        if init is not None:
            self.drive("init_session", init[1])
            self.drive("init_isn", init[2])
        self.drive("reset_valid", int(reset is not None))
        if reset is not None:
            self.drive("reset_session", reset)
            self.sessions[reset].reset_cycle = self.cycle
            self.sessions[reset].end_recovery(self.cycle)
        self.drive("state_wr_valid", int(state is not None))
        if state is not None:
            self.drive("state_wr_session", state[1])
            self.drive("state_wr_state", state[2])
            if state[2] == STATE_CLOSED:
                self.sessions[state[1]].reset_cycle = self.cycle
                self.sessions[state[1]].end_recovery(self.cycle)
        if init is not None:
            self.sessions[init[1]].end_recovery(self.cycle)

        # Space parser events 15 cycles apart
        seg = None
        if self.seg_queue and self.cycle - self.last_seg >= SEG_SPACING:
            seg = self.seg_queue.popleft()
            self.last_seg = self.cycle
        self.drive("seg_valid", int(seg is not None))
        if seg is not None:
            kind, index, value = seg
            session = self.sessions[index]
            self.drive("seg_session", index)
            self.drive("seg_una_en", int(kind == "ack"))
            self.drive("seg_dup_third", int(kind == "dup"))
            if kind == "ack":
                # Keep SND.UNA between its old value and SND.NXT
                if seq_diff(value, session.una) <= 0:
                    value = (session.una + 1) & MASK32
                if seq_diff(value, session.nxt) > 0:
                    value = session.nxt
                self.drive("seg_una_en", int(value != session.una))
                self.drive("seg_una", value)
                if value != session.una:
                    session.ack_checks.append((self.cycle, value))
                session.una = value
                session.widen()
                self.stats["acks"] += 1
                if self.ack_hook is not None:
                    self.ack_hook(session, value)
            else:
                self.drive("seg_una", self.rng.getrandbits(32))
                self.stats["dups"] += 1
                session.settle_recovery(self.cycle)
                if (session.state != STATE_SYN_SENT and session.state != STATE_CLOSED
                        and session.una != session.nxt and not session.recovery):
                    session.seen["recovery_expected"] += 1

                    # Only a fast retransmit outside a go-back resends, data into an open window or a lone FIN
                    fin_only = session.fin_sent and seq_diff(session.nxt, session.una) == 1
                    in_go_back = session.goback is not None and bool(self.missing(session))
                    if not in_go_back and (fin_only or session.snd_wnd > 0):
                        session.seen["fast_expected"] += 1

    def expect_rto(self, session):
        """Note what an RTO must cause, from the spec's go-back rules."""
        self.stats["rtos"] += 1
        outstanding = seq_diff(session.nxt, session.una)
        if session.state == STATE_SYN_SENT:
            session.expect["syn"] += 1
        elif session.state == STATE_CLOSED or outstanding == 0:
            return
        elif session.fin_sent and outstanding == 1:
            session.expect["fin"] += 1
            session.goback = None
        else:
            end = (session.nxt - int(session.fin_sent)) & MASK32
            right = (session.una + session.snd_wnd) & MASK32
            cut = seq_diff(right, end) < 0
            if cut:
                end = right
            session.goback = {"end": end, "covered": set(), "fin": session.fin_sent and not cut, "cycle": self.cycle}
            if session.fin_sent and not cut:
                session.expect["fin"] += 1

    def drive_tap(self):
        beat = self.beats.popleft() if self.beats else None
        if beat is None:
            self.drive("tap_valid", 0)
            return
        self.drive("tap_valid", 1)
        self.drive("tap_session", beat["session"])
        self.drive("tap_seq", beat["seq"])
        self.drive("tap_data", beat["data"])
        self.drive("tap_keep", beat["keep"])
        self.drive("tap_first", int(beat["first"]))
        self.drive("tap_last", int(beat["last"]))
        self.drive("tap_commit", int(beat["commit"]))
        if beat["commit"]:
            session = self.sessions[beat["session"]]
            for index, value in enumerate(beat["message"]):
                session.bytes[(beat["seq"] + index) & MASK32] = value
            session.nxt = (beat["seq"] + len(beat["message"])) & MASK32

    def drive_host(self):
        """Contend for the ring port with unchecked host reads, each held until taken."""
        if self.host_request is None and self.rng.random() < self.host_rate:
            self.host_request = self.rng.getrandbits(self.session_width + self.ring_width - 2)
        if self.host_request is None:
            self.drive("s_host_valid", 0)
            return
        self.drive("s_host_valid", 1)
        self.drive("s_host_addr", self.host_request)
        if int(self.dut.s_host_ready.value):
            self.host_request = None

    # Output checks

    def monitor(self):
        dut = self.dut
        valid = int(dut.m_rtx_tvalid.value)

        # Find the offered frame
        if valid and self.frame_offered is None:
            self.frame_offered = self.cycle
            self.visible = {}
        if valid:
            # Find the shown beat
            shown = 0 if self.frame is None else self.frame_beats
            self.visible[self.cycle] = (shown, int(dut.m_rtx_tlast.value))
        elif self.ready and self.frames and self.frame is None:
            self.idle_ready.append(self.cycle)

        # Record the reports
        if int(dut.sent_valid.value):
            assert int(dut.ack_sent_valid.value), "sent_valid without ack_sent_valid"
            assert int(dut.sent_session.value) == int(dut.ack_sent_session.value)
            self.reports[self.cycle] = (int(dut.sent_session.value), int(dut.ack_sent_value.value))
            self.sent_cycles[self.cycle] = int(dut.sent_session.value)
        if int(dut.req_valid.value):
            self.requests[self.cycle] = int(dut.req_session.value)
            self.on_request(int(dut.req_session.value), int(dut.req_type.value))
        if int(dut.u_sched.dup_set.value):
            self.on_recovery(int(dut.u_sched.res_session.value))
        if int(dut.fast_valid.value):
            self.on_fast(int(dut.fast_session.value))

        # Take the coming beat
        if valid and self.ready:
            data = int(dut.m_rtx_tdata.value)
            keep = int(dut.m_rtx_tkeep.value)
            last = int(dut.m_rtx_tlast.value)
            user = int(dut.m_rtx_tuser.value)
            assert not user or last, "tuser on a beat without tlast"
            if self.frame is None:
                self.frame = bytearray()
                self.frame_start = self.cycle
                self.frame_beats = 0
            self.frame_beats += 1
            for lane in range(4):
                if keep >> lane & 1:
                    self.frame.append(data >> (8 * lane) & 0xFF)
            if last:
                if user:
                    self.check_poisoned(bytes(self.frame), self.frame_start, self.frame_offered)
                else:
                    self.check_frame(bytes(self.frame), self.frame_start, self.frame_offered)
                self.frame = None
                self.frame_offered = None
                self.pause_left = self.pause
        elif valid:
            self.stats["stalls"] += 1

    def on_request(self, index, kind):
        session = self.sessions[index]
        if kind == REQUEST_SYN:
            assert session.expect["syn"] > 0, f"session {index}: SYN request with no RTO in SYN_SENT"
            session.expect["syn"] -= 1
            session.seen["syn"] += 1
            self.stats["syn"] += 1
        else:
            assert kind == REQUEST_FIN, f"session {index}: request type {kind}"
            assert session.expect["fin"] > 0, f"session {index}: FIN request with no FIN to resend"
            assert session.fin_sent, f"session {index}: FIN request before the FIN was sent"
            session.expect["fin"] -= 1
            session.seen["fin"] += 1
            self.stats["fin"] += 1

            # The FIN follows every resent byte before it
            if session.goback is not None:
                missing = self.missing(session)
                assert not missing, f"session {index}: FIN requested before {len(missing)} bytes were resent"
                session.goback = None

    def on_recovery(self, index):
        """Check an entry into recovery, applied at the coming edge, against the table values it read."""
        session = self.sessions[index]
        record = [r for r in self.drive_log if r[0] == self.cycle - 2]
        assert record and record[0][1] == index, f"session {index}: recovery not read from the table"
        _, _, una, nxt, state, _ = record[0]
        assert state not in (STATE_CLOSED, STATE_SYN_SENT), f"session {index}: recovery in state {state}"
        assert una != nxt, f"session {index}: recovery with nothing outstanding"

        # Apply ACKs compared before this edge
        apply = self.cycle
        session.settle_recovery(apply - 1)
        assert not session.recovery, f"session {index}: fast retransmit in recovery"
        session.settle_recovery(apply)
        session.recover = nxt
        session.recovery = True
        self.recovery_cycles[index] = apply
        session.seen["recovery"] += 1
        self.stats["recovery"] += 1

    def on_fast(self, index):
        """A fast retransmit report follows its segment's first-beat report or its FIN request."""
        session = self.sessions[index]
        sent = self.sent_cycles.get(self.cycle - 1) == index
        fin = self.recovery_cycles.get(index) in (self.cycle - 2, self.cycle - 3)
        assert sent or fin, f"session {index}: fast retransmit report with no segment sent or FIN requested"
        session.seen["fast"] += 1
        self.stats["fast"] += 1

    def check_poisoned(self, frame, start, offered):
        """A frame with tuser was offered before its session's reset and ends at the next beat loaded."""
        ports = (int.from_bytes(frame[34:36], "big"), int.from_bytes(frame[36:38], "big")) if len(frame) >= 38 else None
        session = self.by_ports.get(ports)
        if session is None:
            # Take the latest reset among the open frames for a frame too short to name its session
            candidates = [s for s in self.sessions if s.reset_cycle is not None and s.reset_cycle >= offered]
            assert candidates, f"poisoned frame of {len(frame)} bytes with no reset after its offer"
            session = max(candidates, key=lambda s: s.reset_cycle)
        index = session.index
        reset = session.reset_cycle
        assert reset is not None and offered <= reset, f"session {index}: frame poisoned with no reset after its offer"
        shown, last = self.visible[reset]
        assert not last, f"session {index}: frame poisoned though its last beat was shown at the reset"
        assert self.frame_beats == shown + 2, (f"session {index}: poisoned frame of {self.frame_beats} beats, "
                                               f"beat {shown} was shown at the reset")
        before = min(16, len(frame) - 4)
        assert frame[:before] == session.header[:before], f"session {index}: poisoned frame starts wrong"
        report = self.reports.pop(start + 1, None)
        assert report is not None and report[0] == index, f"session {index}: first-beat report {report}"
        session.seen["poisoned"] += 1
        self.stats["poisoned"] += 1

    def missing(self, session):
        goback = session.goback
        span = seq_diff(goback["end"], session.una)
        return [s for s in ((session.una + i) & MASK32 for i in range(max(span, 0))) if s not in goback["covered"]]

    def check_frame(self, frame, start, offered):
        """Check one frame byte by byte against the model."""
        length = len(frame)
        assert length + 4 <= max(self.cap, 64), f"frame of {length} bytes over the cap {self.cap}"
        assert length > HEADER_BYTES, f"frame of {length} bytes has no payload"
        ports = (int.from_bytes(frame[34:36], "big"), int.from_bytes(frame[36:38], "big"))
        session = self.by_ports.get(ports)
        assert session is not None, f"frame with unknown ports {ports}"
        index = session.index
        header = session.header
        assert frame[0:16] == header[0:16], f"session {index}: Ethernet header or IPv4 version wrong"
        assert int.from_bytes(frame[16:18], "big") == length - 14, f"session {index}: IPv4 total length"
        assert frame[18:20] == b"\x00\x00", f"session {index}: IPv4 ID not zero"
        assert frame[20:24] == header[20:24] and frame[26:38] == header[26:38], f"session {index}: IPv4 fields"
        assert ones_sum(frame[14:34]) == 0xFFFF, f"session {index}: bad IPv4 checksum"
        pseudo = ones_sum(frame[26:34]) + 0x0006 + (length - 34)
        assert fold(pseudo + ones_sum(frame[34:])) == 0xFFFF, f"session {index}: bad TCP checksum"
        seq = int.from_bytes(frame[38:42], "big")
        ack = int.from_bytes(frame[42:46], "big")
        assert frame[46] == 0x50 and frame[47] == 0x18, f"session {index}: data offset or flags {frame[46:48].hex()}"
        assert int.from_bytes(frame[48:50], "big") == session.window, f"session {index}: window"
        assert frame[52:54] == b"\x00\x00", f"session {index}: urgent pointer"
        assert ack in session.acks, f"session {index}: acknowledgment {ack:#x} never RCV.NXT"

        # Check the payload against the ring
        payload = frame[HEADER_BYTES:]
        limit = min(max(session.eff_mss, 1), max(self.cap, 64) - 58)
        assert len(payload) <= limit, f"session {index}: segment of {len(payload)} bytes over {limit}"
        end = (seq + len(payload)) & MASK32
        top = (session.nxt - int(session.fin_sent)) & MASK32
        assert seq_diff(top, end) >= 0, f"session {index}: segment {seq:#x}+{len(payload)} past SND.NXT {top:#x}"
        assert seq_diff(session.edge, end) >= 0, (f"session {index}: segment {seq:#x}+{len(payload)} past the "
                                                  f"window edge {session.edge:#x}")
        for offset, value in enumerate(payload):
            expected = session.bytes.get((seq + offset) & MASK32)
            assert expected is not None, f"session {index}: byte at {(seq + offset) & MASK32:#x} never committed"
            assert value == expected, (f"session {index}: byte at {(seq + offset) & MASK32:#x} is {value:#04x}, "
                                       f"committed {expected:#04x}")

        # Check frames of a reset session. One offered before the reset leaves whole only when its
        # last beat was already shown.
        if session.reset_cycle is not None:
            assert offered <= session.reset_cycle, f"session {index}: frame offered after its reset"
            if session.reset_cycle in self.visible:
                assert self.visible[session.reset_cycle][1], (
                    f"session {index}: frame sent whole after a reset in cycle {session.reset_cycle}")

        # Expect the report a cycle later
        report = self.reports.pop(start + 1, None)
        assert report == (index, ack), f"session {index}: first-beat report {report}, expected {(index, ack)}"

        if session.goback is not None:
            session.goback["covered"].update((seq + i) & MASK32 for i in range(len(payload)))
        session.seen["frames"] += 1
        self.frames.append((index, seq, len(payload), start))
        self.stats["frames"] += 1
        self.stats["bytes"] += len(payload)

    # Helpers

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def busy(self):
        dut = self.dut
        sched = dut.u_sched
        builder = dut.u_builder
        return (self.beats or self.seg_queue or self.events or self.frame is not None
                or int(dut.m_rtx_tvalid.value) or int(sched.work_reg.value) or int(sched.fast_reg.value)
                or int(sched.rto_pending_reg.value) or int(sched.dup_pending_reg.value)
                or int(sched.syn_req_reg.value) or int(sched.fin_req_reg.value) or int(sched.plan_state_reg.value)
                or int(sched.u_resolve.stage_reg.value) or int(builder.slot_full_reg.value)
                or int(builder.build_state_reg.value))

    async def settle(self, limit=200_000):
        """Run until every queue and the builder are empty."""
        quiet = 0
        for _ in range(limit):
            await self.step()
            quiet = 0 if self.busy() else quiet + 1
            if quiet == 8:
                break
        else:
            raise AssertionError("builder did not go idle")

    def check_done(self, sessions):
        """Check that every go-back finished and every expected request came."""
        for session in sessions:
            if session.goback is not None and session.state != STATE_CLOSED:
                missing = self.missing(session)
                assert not missing, (f"session {session.index}: {len(missing)} bytes of the go-back not resent, "
                                     f"first {missing[0]:#x}")
            assert session.expect["syn"] == 0, f"session {session.index}: SYN request missing"
            assert session.expect["fin"] == 0, f"session {session.index}: FIN request missing"
            assert not self.strict_fast or session.seen["recovery"] == session.seen["recovery_expected"], (
                f"session {session.index}: {session.seen['recovery']} entries into recovery, "
                f"expected {session.seen['recovery_expected']}")
            assert not self.strict_fast or session.seen["fast"] == session.seen["fast_expected"], (
                f"session {session.index}: {session.seen['fast']} fast retransmits, "
                f"expected {session.seen['fast_expected']}")

    def log(self, label):
        self.dut._log.info("cycle %d, %s: %s", self.cycle, label,
                           ", ".join(f"{k} {v}" for k, v in self.stats.items()))


# Fail a test that runs past 400,000 cycles
WATCHDOG = {"timeout_time": 400_000 * 3103, "timeout_unit": "ps"}


def pick_sessions(env, count):
    return [env.sessions[i] for i in sorted(env.rng.sample(range(env.count), min(count, env.count)))]


def open_sessions(env, sessions, near_wrap=True):
    for position, session in enumerate(sessions):
        if near_wrap and position % 2 == 0:
            isn = (MASK32 - env.rng.randrange(600)) & MASK32
        else:
            isn = env.rng.getrandbits(32)
        env.init(session, isn)


@cocotb.test(**WATCHDOG)
async def go_back_segments(dut):
    """Go-back segments of exactly min(MSS, cap - 58) bytes for caps 64 and 1518 and MSS 64 and 1460."""
    env = Env(dut, 11, grant_rate=1.0, ready_rate=1.0, host_rate=0.0)
    await env.start()
    sessions = pick_sessions(env, 3)
    for cap, mss in ((1518, 1460), (64, 1460), (1518, 64), (200, 536), (64, 64)):
        env.cap = cap
        env.drive("cfg_bg_cap", cap)
        open_sessions(env, sessions)
        await env.run(4)
        for session in sessions:
            session.eff_mss = mss
            env.fill(session, min(env.ring_bytes // 2, 30 * min(mss, cap - 58)))
        await env.settle()
        before = len(env.frames)
        for session in sessions:
            env.rto(session)
            await env.run(1)
        await env.settle()
        env.check_done(sessions)

        # Expect full segments from SND.UNA
        size = min(mss, cap - 58)
        for session in sessions:
            frames = [f for f in env.frames[before:] if f[0] == session.index]
            point = session.una
            span = seq_diff(session.nxt, session.una)
            assert frames, f"session {session.index}: no go-back frames"
            for _, seq, length, _ in frames:
                assert seq == point, f"session {session.index}: segment at {seq:#x}, expected {point:#x}"
                remaining = seq_diff(session.nxt, seq)
                assert length == min(size, remaining), f"session {session.index}: segment of {length} bytes"
                point = (point + length) & MASK32
            assert point == session.nxt, f"session {session.index}: go-back ended at {point:#x}"
            assert len(frames) == -(-span // size)

        # Report the segment rate
        starts = [f[3] for f in env.frames[before:]]
        if len(starts) > 1:
            rate = (starts[-1] - starts[0]) / (len(starts) - 1)
            dut._log.info("cap %d, MSS %d: one %d-byte segment every %.1f cycles", cap, mss, size, rate)
        env.log(f"cap {cap}, MSS {mss}")
    assert env.stats["frames"] > 100


@cocotb.test(**WATCHDOG)
async def random_traffic(dut):
    """Orders, aborts, ACKs, RTOs and duplicate ACKs on several sessions with backpressure."""
    env = Env(dut, 12, grant_rate=0.5, ready_rate=0.7, host_rate=0.1)
    env.strict_fast = False
    await env.start()
    sessions = pick_sessions(env, 6)
    open_sessions(env, sessions)
    for session in sessions:
        session.eff_mss = env.rng.choice([64, 300, 536, 1460])
    env.cap = 1518
    await env.run(4)

    for round_index in range(6):
        env.cap = env.rng.choice([64, 128, 600, 1518])
        env.drive("cfg_bg_cap", env.cap)
        for _ in range(400):
            session = env.rng.choice(sessions)
            action = env.rng.random()
            if action < 0.35 and len(env.beats) < 200:
                env.order(session, env.rng.choice([1, 3, 4, 5, 64, 130, 256, env.rng.randrange(1, 257)]),
                          abort=env.rng.random() < 0.15)
            elif action < 0.55:
                outstanding = seq_diff(session.nxt, session.una)
                if outstanding > 0 and len(env.seg_queue) < 3:
                    env.ack(session, session.una + env.rng.randrange(1, outstanding + 1))
            elif action < 0.62:
                env.rto(session)
            elif action < 0.70 and len(env.seg_queue) < 3:
                env.dup(session)
            elif action < 0.72:
                session.rcv_nxt = (session.rcv_nxt + env.rng.randrange(1, 3000)) & MASK32
                session.acks.add(session.rcv_nxt)
            await env.run(env.rng.choice([1, 2, 5, 20]))

        # Stop ACKs and settle
        await env.settle()
        env.check_done(sessions)
        env.log(f"round {round_index + 1}")
    assert env.stats["fast"] > 3, "too few fast retransmits"
    assert env.stats["frames"] > 120


@cocotb.test(**WATCHDOG)
async def ack_during_read(dut):
    """An ACK lands while a segment is read from a full ring and new orders overwrite the freed words."""
    env = Env(dut, 13, grant_rate=0.3, ready_rate=0.9)
    await env.start()
    env.cap = 1518
    sessions = pick_sessions(env, 2)
    open_sessions(env, sessions)
    await env.run(4)
    session = sessions[0]
    session.eff_mss = 1460
    discards = 0
    landed = {}

    def note_ack(target, value):
        # Record the segment's stage
        planning = 1 <= int(dut.u_sched.plan_state_reg.value) <= 5
        reading = int(dut.u_builder.build_state_reg.value) in (1, 2)
        landed["early"] = planning or reading
        landed["una"] = value

    env.ack_hook = note_ack
    for attempt in range(6):
        env.fill(session, env.ring_bytes, lengths=(256, 255, 200))
        await env.settle()
        old_una = session.una
        before = len(env.frames)
        env.rto(session)

        # ACK the segment being read
        await env.run(20 + 40 * attempt)
        env.ack(session, old_una + env.rng.randrange(1, 600))
        while not landed:
            await env.run(1)
        env.fill(session, env.ring_bytes, lengths=(256,))
        await env.settle()
        env.check_done(sessions)
        starts = [f[1] for f in env.frames[before:] if f[0] == session.index]
        if landed["early"]:
            discards += 1
            assert old_una not in starts, "a segment covered while it was read was still sent"
            assert starts and starts[0] == landed["una"], "go-back did not restart at the new SND.UNA"
        env.log(f"attempt {attempt + 1}, ACK during the read {landed['early']}")
        landed.clear()
    assert discards >= 3, f"only {discards} ACKs landed during a ring read"


@cocotb.test(**WATCHDOG)
async def second_rto_restarts(dut):
    """A second RTO during a go-back starts it again from SND.UNA."""
    env = Env(dut, 18, ready_rate=0.9)
    await env.start()
    sessions = pick_sessions(env, 2)
    open_sessions(env, sessions)
    await env.run(3)
    for round_index in range(3):
        for session in sessions:
            session.eff_mss = 200
            env.fill(session, 3000)
        await env.settle()
        for session in sessions:
            env.rto(session)

        # Expire again after a few segments
        while len([f for f in env.frames if f[3] > env.cycle - 2000]) < 4:
            await env.run(1)
        before = len(env.frames)
        for session in sessions:
            env.rto(session)
        await env.settle()
        env.check_done(sessions)
        for session in sessions:
            starts = [f[1] for f in env.frames[before:] if f[0] == session.index]
            assert session.una in starts, f"session {session.index}: second go-back did not restart at SND.UNA"
        for session in sessions:
            env.ack(session, session.nxt)
        await env.settle()
        env.log(f"round {round_index + 1}")


PLAN_TABLE = 1
PLAN_WAIT = 6


async def restart_at(env, session, condition, label):
    """Expire the session's RTO so that the resolver applies it while condition() holds.

    Returns the first job of the session taken after the restart and whether the plan that
    made it read the table while the builder still held a segment of the session.
    """
    dut = env.dut
    sched = dut.u_sched
    applied = None
    for _ in range(50):
        while not condition():
            await env.step()
        env.rto(session)
        for _ in range(12):
            await env.step()
            if int(sched.res_restart.value) and int(sched.res_session.value) == session.index:
                applied = condition()
                break
        if applied:
            break
    assert applied, f"{label}: restart never met its case"

    # Follow the planner after the restart
    chained_read = None
    for _ in range(5000):
        await env.step()
        if int(sched.plan_state_reg.value) == PLAN_TABLE and int(sched.plan_session_reg.value) == session.index:
            chained_read = (int(sched.build_valid_reg.value)
                            and int(sched.build_session_reg.value) == session.index)
        if (int(sched.m_job_valid.value) and int(sched.m_job_ready.value)
                and int(sched.m_job_session.value) == session.index):
            return int(sched.m_job_start.value), chained_read
    raise AssertionError(f"{label}: no segment planned after the restart")


@cocotb.test(**WATCHDOG)
async def restart_behind_built_segment(dut):
    """A second RTO resolved while a go-back segment of the session is built starts again at SND.UNA."""
    env = Env(dut, 27, grant_rate=1.0, ready_rate=1.0, host_rate=0.0)
    await env.start()
    sched = dut.u_sched
    session, other = pick_sessions(env, 2)
    for case in ("waiting plan", "chained plan"):
        open_sessions(env, [session, other])
        await env.run(3)
        session.eff_mss = 1000
        for _ in range(20):
            assert env.order(session, 146)
        await env.settle()
        before = len(env.frames)
        env.rto(session)

        def building(first):
            """The builder holds a go-back segment of the session, the first one or a later one."""
            return (int(sched.build_valid_reg.value) and int(sched.build_session_reg.value) == session.index
                    and (int(sched.build_start_reg.value) == session.una) == first)

        if case == "waiting plan":
            # The last segment is built and the next plan of the session found the go-back over
            def condition():
                return (int(sched.plan_state_reg.value) == PLAN_WAIT
                        and int(sched.plan_session_reg.value) == session.index and building(False))
        else:
            # A later segment is built, and the plan after it has not found the go-back over
            def condition():
                return building(False) and int(sched.plan_state_reg.value) != PLAN_WAIT

        start, chained_read = await restart_at(env, session, condition, case)
        assert start == session.una, (f"{case}: first segment after the restart at {start:#x}, "
                                      f"SND.UNA {session.una:#x}")
        if case == "chained plan":
            assert chained_read, "chained plan: the next plan did not read the table while the segment was built"
        await env.settle()
        env.check_done([session, other])
        starts = [f[1] for f in env.frames[before:] if f[0] == session.index]
        assert starts.count(session.una) == 2, f"{case}: SND.UNA sent {starts.count(session.una)} times"
        env.ack(session, session.nxt)
        await env.settle()
        env.log(case)


@cocotb.test(**WATCHDOG)
async def fast_retransmit(dut):
    """One fast retransmit per recovery point, a segment at SND.UNA, none after a reset."""
    env = Env(dut, 14)
    await env.start()
    sessions = pick_sessions(env, 2)
    open_sessions(env, sessions)
    await env.run(4)
    session = sessions[0]
    session.eff_mss = 536
    for round_index in range(4):
        if session.una != session.nxt:
            env.ack(session, session.nxt)
            await env.settle()
        env.fill(session, 3000)
        await env.settle()

        # Move SND.UNA above the recovery point
        target = (session.recover + 1) & MASK32
        if seq_diff(target, session.una) <= 0:
            target = (session.una + 1) & MASK32
        env.ack(session, target)
        await env.settle()
        before = len(env.frames)
        una = session.una
        env.dup(session)
        await env.settle()
        frames = [f for f in env.frames[before:] if f[0] == session.index]
        assert len(frames) == 1 and frames[0][1] == una, f"fast retransmit frames {frames}"

        # A further third duplicate below the recovery point is ignored
        env.dup(session)
        await env.settle()
        assert len([f for f in env.frames[before:] if f[0] == session.index]) == 1
        env.check_done(sessions)
        env.log(f"round {round_index + 1}")

    # A reset session takes no fast retransmit
    env.session_reset(session)
    await env.run(2)
    env.dup(session)
    await env.settle()
    assert env.stats["fast"] == 4


@cocotb.test(**WATCHDOG)
async def syn_and_fin(dut):
    """SYN_SENT resends only the SYN, a lone FIN only the FIN, and data before a FIN comes first."""
    env = Env(dut, 15, ready_rate=0.5)
    await env.start()
    sessions = pick_sessions(env, 3)

    # SYN_SENT
    env.init(sessions[0], env.rng.getrandbits(32), established=False)
    await env.run(3)
    env.rto(sessions[0])
    await env.settle()
    env.check_done(sessions[:1])
    assert sessions[0].seen["syn"] == 1 and sessions[0].seen["frames"] == 0

    # FIN with data before it, then the FIN alone
    for session in sessions[1:]:
        env.init(session, (MASK32 - env.rng.randrange(300)) & MASK32)
        await env.run(2)
        session.eff_mss = 300
        env.fill(session, 2000)
        await env.settle()
        env.fin(session)
        await env.run(2)
        env.rto(session)
        await env.settle()
        env.check_done([session])
        assert session.seen["fin"] == 1 and session.seen["frames"] > 0
        env.ack(session, session.nxt - 1)
        await env.settle()
        frames = session.seen["frames"]
        env.rto(session)
        await env.settle()
        env.check_done([session])
        assert session.seen["fin"] == 2 and session.seen["frames"] == frames
    env.log("SYN and FIN")


@cocotb.test(**WATCHDOG)
async def session_reset_mid_frame(dut):
    """A session reset drops its waiting frames and go-back while other sessions go on."""
    env = Env(dut, 16, grant_rate=0.1, ready_rate=0.3)
    await env.start()
    sessions = pick_sessions(env, 3)
    for round_index in range(5):
        open_sessions(env, sessions)
        await env.run(3)
        for session in sessions:
            session.eff_mss = 1460
            env.fill(session, env.ring_bytes // 2)
        await env.settle()
        for session in sessions:
            env.rto(session)
        await env.run(env.rng.randrange(50, 900))
        victim = env.rng.choice(sessions)
        env.session_reset(victim)
        await env.settle()
        env.check_done([s for s in sessions if s is not victim])
        env.log(f"round {round_index + 1}, reset session {victim.index}")


@cocotb.test(**WATCHDOG)
async def reset_under_traffic(dut):
    """Reset while frames are built and sent, with an event in the first cycle after reset."""
    env = Env(dut, 17, ready_rate=0.6)
    await env.start()
    sessions = pick_sessions(env, 3)
    for round_index in range(4):
        open_sessions(env, sessions)
        await env.run(3)
        for session in sessions:
            session.eff_mss = 300
            env.fill(session, 3000)
        await env.settle()
        for session in sessions:
            env.rto(session)

        # Reset once a frame is on the line
        while not int(dut.m_rtx_tvalid.value):
            await env.run(1)
        await env.run(env.rng.randrange(1, 60))
        await env.reset(cycles=2)

        # An RTO in the first cycle after reset finds every session closed
        env.rto(sessions[0])
        await env.run(1)
        assert not int(dut.m_rtx_tvalid.value)
        await env.settle()
        assert env.stats["syn"] == 0
        env.log(f"round {round_index + 1}")
    open_sessions(env, sessions)
    await env.run(3)
    for session in sessions:
        env.fill(session, 2000)
    await env.settle()
    for session in sessions:
        env.rto(session)
    await env.settle()
    env.check_done(sessions)
    env.log("after reset")
    assert env.stats["cut"] >= 2, "too few frames cut by reset"
    assert env.stats["frames"] > 20


def window_frames(env, session, before):
    return [f for f in env.frames[before:] if f[0] == session.index]


@cocotb.test(**WATCHDOG)
async def peer_window(dut):
    """Go-back and fast retransmit stop at SND.UNA + SND.WND, send nothing into a zero window."""
    env = Env(dut, 21, grant_rate=0.7, ready_rate=0.8)
    await env.start()
    sessions = pick_sessions(env, 3)
    for round_index, (windows, mss) in enumerate((((0, 1000, 5000), 300), ((1, 77, 640), 64),
                                                  ((299, 300, 65535), 300), ((0, 7, 40), 0))):
        open_sessions(env, sessions)
        await env.run(3)
        for session in sessions:
            session.eff_mss = mss
            env.fill(session, 60 if mss == 0 else 3000)
        await env.settle()

        # RTO with the window read at each segment
        for session, window in zip(sessions, windows):
            session.snd_wnd = window
            session.edge = (session.una + window) & MASK32
        before = len(env.frames)
        for session in sessions:
            env.rto(session)
        await env.settle()
        env.check_done(sessions)
        size = min(max(mss, 1), env.cap - 58)
        for session, window in zip(sessions, windows):
            frames = window_frames(env, session, before)
            outstanding = seq_diff(session.nxt, session.una)
            span = min(outstanding, window)
            point = session.una
            for _, seq, length, _ in frames:
                assert seq == point, f"session {session.index}: segment at {seq:#x}, expected {point:#x}"
                assert length == min(size, span - seq_diff(seq, session.una)), (
                    f"session {session.index}: segment of {length} bytes, window {window}")
                point = (point + length) & MASK32
            assert seq_diff(point, session.una) == span, (
                f"session {session.index}: go-back ended {seq_diff(point, session.una)} bytes past SND.UNA, "
                f"window {window}, outstanding {outstanding}")

        # Fast retransmit within the window
        for session, window in zip(sessions, windows):
            before = len(env.frames)
            env.dup(session)
            await env.settle()
            frames = window_frames(env, session, before)
            length = min(size, window, seq_diff(session.nxt, session.una))
            if length == 0:
                assert not frames, f"session {session.index}: fast retransmit sent into a zero window"
            else:
                assert len(frames) == 1 and frames[0][1] == session.una and frames[0][2] == length, (
                    f"session {session.index}: fast retransmit {frames}, expected {length} bytes")
        env.check_done(sessions)

        # A FIN follows only data that reached SND.NXT inside the window
        for session in sessions:
            env.fin(session)
        await env.run(2)
        for session in sessions:
            env.rto(session)
        await env.settle()
        env.check_done(sessions)
        for session in sessions:
            session.snd_wnd = 1 << 20
            session.widen()
            env.ack(session, session.nxt)
        await env.settle()
        env.log(f"round {round_index + 1}, windows {windows}, MSS {mss}")
    assert env.stats["fin"] >= 2


@cocotb.test(**WATCHDOG)
async def recovery(dut):
    """One fast retransmit per recovery, ended by an ACK at the recovery point, an open or CLOSED."""
    env = Env(dut, 22, ready_rate=0.9)
    await env.start()
    sessions = pick_sessions(env, 2)
    open_sessions(env, sessions)
    await env.run(3)
    session = sessions[0]
    session.eff_mss = 200

    async def dup_frames():
        before = len(env.frames)
        fast = env.stats["fast"]
        env.dup(session)
        await env.settle()
        return window_frames(env, session, before), env.stats["fast"] - fast

    for round_index in range(3):
        env.fill(session, 2000)
        await env.settle()
        env.ack(session, session.una + 100)
        await env.settle()

        # Enter recovery with one segment at SND.UNA
        una = session.una
        frames, fast = await dup_frames()
        assert fast == 1 and len(frames) == 1 and frames[0][1] == una, f"fast retransmit {frames}"
        point = session.nxt

        # Stay in recovery below the recovery point, with new data past it
        env.fill(session, 3000)
        await env.settle()
        env.ack(session, (point - 1) & MASK32)
        await env.settle()
        frames, fast = await dup_frames()
        assert fast == 0 and not frames, "fast retransmit in recovery"

        # Leave it with an ACK exactly at the recovery point
        env.ack(session, point)
        await env.settle()
        frames, fast = await dup_frames()
        assert fast == 1 and len(frames) == 1 and frames[0][1] == point, f"no fast retransmit after recovery {frames}"
        env.check_done(sessions)

        # Move both edges on by 2^31 and retransmit again
        env.ack(session, session.nxt)
        await env.settle()
        frames, fast = await dup_frames()
        assert fast == 0
        env.fill(session, 600)
        await env.settle()
        jump = 1 << 31
        session.bytes = {(seq + jump) & MASK32: value for seq, value in session.bytes.items()}
        session.una = (session.una + jump) & MASK32
        session.nxt = (session.nxt + jump) & MASK32
        session.planned = (session.planned + jump) & MASK32
        session.edge = (session.una + session.snd_wnd) & MASK32
        session.recover = (session.recover + jump) & MASK32
        await env.run(2)
        frames, fast = await dup_frames()
        assert fast == 1 and len(frames) == 1, "no fast retransmit once SND.UNA passed the old point by 2^31"
        env.ack(session, session.nxt)
        await env.settle()
        env.check_done(sessions)
        env.log(f"round {round_index + 1}")

    # A fast retransmit during a go-back only enters recovery
    env.ready_rate = 0.2
    env.fill(session, 3000)
    await env.settle()
    una = session.una
    before = len(env.frames)
    env.rto(session)
    while not window_frames(env, session, before):
        await env.run(1)
    fast = env.stats["fast"]
    entries = env.stats["recovery"]
    env.dup(session)
    await env.settle()
    env.check_done(sessions)
    starts = [f[1] for f in window_frames(env, session, before)]
    assert env.stats["recovery"] == entries + 1, "third duplicate during a go-back did not enter recovery"
    assert env.stats["fast"] == fast, "third duplicate during a go-back counted as a fast retransmit"
    assert starts.count(una) == 1, f"SND.UNA sent {starts.count(una)} times during the go-back"
    frames, fast = await dup_frames()
    assert fast == 0 and not frames, "fast retransmit in recovery after a go-back"
    env.ready_rate = 0.9

    # Opening again ends recovery
    env.init(session, env.rng.getrandbits(32))
    await env.run(3)
    env.fill(session, 1000)
    await env.settle()
    frames, fast = await dup_frames()
    assert fast == 1 and len(frames) == 1, "no fast retransmit after an open"

    # CLOSED ends recovery, and a closed session takes none
    env.state_write(session, STATE_CLOSED)
    await env.run(2)
    frames, fast = await dup_frames()
    assert fast == 0 and not frames, "fast retransmit in CLOSED"
    session.reset_cycle = None
    env.state_write(session, STATE_ESTABLISHED)
    await env.run(2)
    frames, fast = await dup_frames()
    assert fast == 1 and len(frames) == 1, "recovery outlived a state write to CLOSED"
    env.init(session, env.rng.getrandbits(32))
    await env.run(3)
    env.fill(session, 1000)
    await env.settle()
    frames, fast = await dup_frames()
    assert fast == 1 and len(frames) == 1, "no fast retransmit after CLOSED and an open"
    env.log("recovery")


@cocotb.test(**WATCHDOG)
async def closed_drops_work(dut):
    """A state write to CLOSED drops the go-back and waiting frames, other states drop nothing."""
    env = Env(dut, 23, grant_rate=0.2, ready_rate=0.3)
    await env.start()
    sessions = pick_sessions(env, 3)
    for round_index in range(5):
        open_sessions(env, sessions)
        await env.run(3)
        for session in sessions:
            session.eff_mss = 1460
            env.fill(session, env.ring_bytes // 2)
        await env.settle()
        for session in sessions:
            env.rto(session)
        await env.run(env.rng.randrange(50, 900))
        victim, other = env.rng.sample(sessions, 2)
        env.state_write(other, STATE_CLOSE_WAIT)
        await env.run(1)
        env.state_write(victim, STATE_CLOSED)
        await env.settle()
        env.check_done([s for s in sessions if s is not victim])
        env.log(f"round {round_index + 1}, closed session {victim.index}")


@cocotb.test(**WATCHDOG)
async def reset_before_first_beat(dut):
    """A session reset or CLOSED between the start of a slot read and tvalid drops that frame."""
    env = Env(dut, 24, grant_rate=0.8, ready_rate=0.5)
    await env.start()
    sessions = pick_sessions(env, 3)
    builder = dut.u_builder
    for round_index in range(8):
        open_sessions(env, sessions)
        await env.run(3)
        for session in sessions:
            session.eff_mss = 300
            env.fill(session, 3000)
        await env.settle()
        for session in sessions:
            env.rto(session)

        # Find a slot being read
        victim = None
        for _ in range(20_000):
            await env.step()
            if int(builder.send_active_reg.value) and not int(builder.out_valid_reg.value):
                slot = int(builder.send_slot_reg.value)
                index = int(builder.held_session_1.value if slot else builder.held_session_0.value)
                victim = env.sessions[index]
                if env.rng.random() < 0.5:
                    break
                victim = None
        assert victim is not None, "no slot read seen"
        env.reset_now(victim, close=round_index % 2 == 1)
        await env.step()
        await env.settle()
        env.check_done([s for s in sessions if s is not victim])
        env.log(f"round {round_index + 1}, {'closed' if round_index % 2 else 'reset'} session {victim.index}")


@cocotb.test(**WATCHDOG)
async def reset_across_resend(dut):
    """A session reset or CLOSED in every cycle of a resend ends it at the next beat loaded, with tuser."""
    env = Env(dut, 25, grant_rate=1.0, ready_rate=1.0, host_rate=0.0)
    await env.start()
    session, other = pick_sessions(env, 2)
    beats = (HEADER_BYTES + 64 + 3) // 4
    for pass_index, ready_rate in enumerate((1.0, 0.5)):
        env.ready_rate = ready_rate
        for shift in range(beats + 4):
            env.ready_rate = 1.0
            open_sessions(env, [session, other])
            await env.run(3)
            for target in (session, other):
                target.eff_mss = 64
                env.fill(target, 200, lengths=(64,))
            await env.settle()
            env.ready_rate = ready_rate
            poisoned = env.stats["poisoned"]
            frames = len(env.frames)
            env.rto(session)
            env.rto(other)

            # Reset after the first frame is offered
            while not (env.frame_offered == env.cycle
                       and int(dut.u_builder.slot_session_reg[int(dut.u_builder.send_slot_reg.value)].value)
                       == session.index):
                await env.step()
            for _ in range(shift):
                await env.step()
            shown = env.visible.get(env.cycle) if int(dut.m_rtx_tvalid.value) else None
            env.reset_now(session, close=shift % 2 == 1)
            await env.step()
            await env.settle()
            env.check_done([other])

            # Expect a poisoned frame unless the last beat was shown, which is known with the line always ready
            if ready_rate == 1.0 and shift < beats - 1:
                assert shown == (shift, 0), f"beat shown {shown} at shift {shift}"
                assert env.stats["poisoned"] == poisoned + 1, f"shift {shift}: no poisoned frame"
            if ready_rate == 1.0 and shift == beats - 1:
                assert env.stats["poisoned"] == poisoned, f"shift {shift}: last beat shown, yet poisoned"
            sent = [f for f in env.frames[frames:] if f[0] == session.index]
            assert len(sent) <= 1 or shift >= beats - 1, f"shift {shift}: {len(sent)} whole frames after the reset"
            for target in (session, other):
                target.reset_cycle = None
        env.log(f"pass {pass_index + 1}, line ready {ready_rate}")
    assert env.stats["poisoned"] >= beats, "too few poisoned frames"


async def measure_go_back(env, sessions, cap, mss, pause):
    """Resend full rings and return the cycles per segment and the idle ready cycles between frames."""
    env.cap = cap
    env.drive("cfg_bg_cap", cap)
    env.pause = pause
    open_sessions(env, sessions, near_wrap=False)
    await env.run(4)
    for session in sessions:
        session.eff_mss = mss
        env.fill(session, env.ring_bytes)
    await env.settle()
    before = len(env.frames)
    env.idle_ready.clear()
    for session in sessions:
        env.rto(session)
    await env.settle()
    env.check_done(sessions)
    frames = env.frames[before:]
    first, last = frames[0][3], frames[-1][3]
    idle = [c for c in env.idle_ready if first < c < last]
    rate = (last - first) / (len(frames) - 1)
    return len(frames), rate, len(idle)


@cocotb.test(**WATCHDOG)
async def back_to_back_go_back(dut):
    """A go-back over a full ring leaves no ready cycle idle between frames behind a MAC pause of 6 cycles."""
    env = Env(dut, 26, grant_rate=1.0, ready_rate=1.0, host_rate=0.0)
    await env.start()
    sessions = pick_sessions(env, 3)
    for cap in (64, 128, 1518):
        for mss in (64, 1460):
            size = min(mss, cap - 58)
            count, rate, idle = await measure_go_back(env, sessions[:1], cap, mss, pause=6)
            dut._log.info("cap %d, MSS %d, MAC pause 6: %d segments of %d bytes, one every %.1f cycles, "
                          "%d idle ready cycles", cap, mss, count, size, rate, idle)
            assert idle == 0, f"cap {cap}, MSS {mss}: {idle} ready cycles idle between frames"
            count, rate, idle = await measure_go_back(env, sessions[:1], cap, mss, pause=0)
            dut._log.info("cap %d, MSS %d, line always ready: one segment every %.1f cycles, %d idle ready cycles",
                          cap, mss, rate, idle)

    # Let the go-backs of three sessions take turns and report the idle cycles only. A short last
    # segment followed by a full one of another session can leave a few ready cycles idle, because
    # the full one takes longer to build than the short one to send.
    for cap, mss in ((64, 1460), (1518, 64)):
        count, rate, idle = await measure_go_back(env, sessions, cap, mss, pause=6)
        dut._log.info("cap %d, MSS %d, three sessions, MAC pause 6: %d segments, one every %.1f cycles, "
                      "%d idle ready cycles", cap, mss, count, rate, idle)


@pytest.mark.parametrize("build", ["large", "small"])
def test_rtx_builder_runner(build):
    from sim import DV, LARGE, RTL, SMALL, run

    params = LARGE if build == "large" else SMALL
    models = sorted((DV / "models").glob("*.v"))
    sources = [RTL / f"{name}.v" for name in ("coa_ram_sp", "coa_ram_1r1w", "coa_rtx_pick", "coa_rtx_resolve", "coa_rtx_sched", "coa_rtx_builder",
                                              "coa_rtx")]
    run(
        top="coa_rtx",
        sources=[*sources, *models, DV / "checkers" / "coa_rtx_checker.sv", DV / "checkers" / "coa_cover.sv"],
        test_module="test_rtx_builder",
        build_name=f"core/rtx_builder_{build}",
        parameters={"SESSION_WIDTH": params["SESSION_WIDTH"], "RING_WIDTH": params["RING_WIDTH"]},
        extra_env={"RTX_SESSION_WIDTH": str(params["SESSION_WIDTH"]), "RTX_RING_WIDTH": str(params["RING_WIDTH"])},
    )
