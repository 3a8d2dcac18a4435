# Receive parser tests

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge
from scapy.layers.inet import IP, TCP
from scapy.layers.l2 import Ether
from scapy.packet import Raw

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from clock_reset import start_in_reset  # noqa: E402

import rx_model as m  # noqa: E402

LOCAL_MAC = 0x02C0A1000001
LOCAL_IP = 0x0A000001
PEER_MAC = 0x02E0C4000002
PEER_IP_BASE = 0x0A000100
LOCAL_PORT_BASE = 40000
PEER_PORT_BASE = 9000
MIN_FRAME = 60

# Closest last beats of two frames under the MAC receive rule (15 beats, first beats 16 cycles apart)
LAST_BEAT_SPACING = 15


def mac_text(value):
    return ":".join(f"{b:02x}" for b in value.to_bytes(6, "big"))


def ip_text(value):
    return ".".join(str(b) for b in value.to_bytes(4, "big"))


def to_int(signal):
    value = signal.value
    return int(value) if value.is_resolvable else 0


class Peer:
    """Addresses and sequence state of one remote end."""

    def __init__(self, session, index):
        self.session = session
        self.ip = PEER_IP_BASE + index
        self.port = PEER_PORT_BASE + index
        self.local_port = LOCAL_PORT_BASE + index

    def key(self):
        return m.Key(self.ip, self.port, self.local_port)

    def frame(self, seq, ack, flags=m.ACK, window=8192, payload=b"", options=None, pad=True):
        """Build one Ethernet frame from the peer with scapy, padded as the MAC would."""
        tcp = TCP(sport=self.port, dport=self.local_port, seq=seq, ack=ack, flags=flags, window=window,
                  options=options or [])
        packet = Ether(dst=mac_text(LOCAL_MAC), src=mac_text(PEER_MAC)) / \
            IP(src=ip_text(self.ip), dst=ip_text(LOCAL_IP), flags="DF", id=0, ttl=64) / tcp
        if payload:
            packet = packet / Raw(payload)
        data = bytes(packet)
        if pad and len(data) < MIN_FRAME:
            data += bytes(MIN_FRAME - len(data))
        return data


class Harness:
    """Drives the MAC side, models the session table and collects every output."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed + int(os.environ.get("RX_SEED_OFFSET", "0")))
        self.session_width = int(os.environ["RX_SESSION_WIDTH"])
        self.ring_width = int(os.environ["RX_RING_WIDTH"])
        self.sessions = 1 << self.session_width
        self.table = {s: m.Entry() for s in range(self.sessions)}
        self.model = m.RxModel(LOCAL_MAC, LOCAL_IP, 1 << self.ring_width, self.sessions)
        self.got = m.Effects()
        self.want = m.Effects()
        self.pending = deque()
        self.beat = None
        self.beat_ready = False
        self.host_ready_rate = 1.0
        self.host_stalled = False
        self.host_beats = []
        self.cycle = 0
        self.valid_gap_rate = 0.0
        self.accepted_frames = 0
        self.last_beat_cycle = None
        self.last_beat_cycles = []
        self.after_last = []
        self.nxt_writes = []
        self.result_cycles = []
        self.frame_beats = 0
        self.after_beat_11 = []
        self.host_ready_cycles = set()
        self.key_writes_at_beat_11 = []
        self.key_writes = []
        self.key_driving = False
        self.first_beat_cycle = None
        self.beat_11_cycle = None

    async def start(self):
        dut = self.dut
        start_in_reset(dut)
        dut.s_axis_rx_tvalid.value = 0
        dut.s_axis_rx_tdata.value = 0
        dut.s_axis_rx_tkeep.value = 0
        dut.s_axis_rx_tlast.value = 0
        dut.s_axis_rx_tuser.value = 0
        dut.m_axis_host_tready.value = 0
        dut.cfg_local_mac.value = LOCAL_MAC
        dut.cfg_local_ip.value = LOCAL_IP
        dut.cam_wr_valid.value = 0
        dut.cam_wr_session.value = 0
        dut.cam_wr_enable.value = 0
        dut.cam_wr_remote_ip.value = 0
        dut.cam_wr_remote_port.value = 0
        dut.cam_wr_local_port.value = 0
        for port in m.Entry().fields():
            getattr(dut, port).value = 0
        dut.nxt_wr_valid.value = 0
        dut.nxt_wr_session.value = 0
        dut.nxt_wr_value.value = 0
        dut.nxt_wr_fin.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
            assert to_int(dut.s_axis_rx_tready) == 0, "rx tready high in reset"
        dut.rst.value = 0

        # Expect ready low after reset
        assert to_int(dut.s_axis_rx_tready) == 0, "rx tready high in the first cycle after reset"
        cocotb.start_soon(self.run())
        await FallingEdge(dut.clk)

    async def reset(self, cycles=2, after=None):
        """Reset in the middle of traffic, restart every queue and call after as reset ends."""
        dut = self.dut
        dut.rst.value = 1
        self.pending.clear()
        self.beat = None
        self.after_last.clear()
        self.nxt_writes.clear()
        self.frame_beats = 0
        self.key_writes_at_beat_11.clear()
        self.key_writes.clear()
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            assert to_int(dut.s_axis_rx_tready) == 0, "rx tready high in reset"
            assert to_int(dut.m_axis_host_tvalid) == 0, "host tvalid high in reset"
        dut.rst.value = 0
        self.host_beats.clear()
        self.got = m.Effects()
        self.want = m.Effects()
        self.model.fifo_words = 0
        self.model.fifo_packets = 0
        if after is not None:
            after()
        assert to_int(dut.s_axis_rx_tready) == 0, "rx tready high in the first cycle after reset"
        await FallingEdge(dut.clk)
        assert to_int(dut.m_axis_host_tvalid) == 0, "host tvalid high after reset"

    async def load_key(self, session, key, enable=True):
        dut = self.dut
        dut.cam_wr_valid.value = 1
        dut.cam_wr_session.value = session
        dut.cam_wr_enable.value = int(enable)
        dut.cam_wr_remote_ip.value = key.remote_ip
        dut.cam_wr_remote_port.value = key.remote_port
        dut.cam_wr_local_port.value = key.local_port
        await FallingEdge(dut.clk)
        dut.cam_wr_valid.value = 0
        if enable:
            self.model.keys[session] = key
        else:
            self.model.keys.pop(session, None)

    def set_entry(self, session, **fields):
        """Write the same entry into the testbench table and the model."""
        for target in (self.table[session], self.model.table[session]):
            for name, value in fields.items():
                setattr(target, name, value)

    def send(self, frame, tuser=False, gap=1, fifo_free_words=m.FIFO_WORDS, fifo_free_packets=m.FIFO_PACKETS,
             predict=True):
        """Queue a frame followed by idle cycles and predict what it causes, unless the caller does."""
        for i in range(0, len(frame), 4):
            chunk = frame[i:i + 4]
            last = i + 4 >= len(frame)
            self.pending.append((int.from_bytes(chunk.ljust(4, b"\x00"), "little"), (1 << len(chunk)) - 1,
                                 last, tuser and last))
        self.pending.extend([None] * gap)
        if predict:
            self.want.extend(self.model.receive(frame, tuser, fifo_free_words, fifo_free_packets))

    def idle(self, cycles):
        """Queue idle cycles on the MAC side."""
        self.pending.extend([None] * cycles)

    def write_nxt_after_last(self, cycles, session, value, fin=False):
        """Drive a launch SND.NXT write a number of cycles after the next accepted last beat."""
        self.after_last.append((cycles, session, value, fin))

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if to_int(dut.rst):
                continue

            # Serve the session table read
            session = to_int(dut.st_rd_session)
            for port, value in self.table[session].fields().items():
                getattr(dut, port).value = value

            # Collect the segment results of this cycle
            if to_int(dut.rx_wr_valid):
                write = {"session": to_int(dut.rx_wr_session)}
                if to_int(dut.rx_wr_una_en):
                    write["una"] = to_int(dut.rx_wr_una)
                if to_int(dut.rx_wr_wnd_en):
                    write["wnd"] = (to_int(dut.rx_wr_wnd), to_int(dut.rx_wr_wl1), to_int(dut.rx_wr_wl2))
                if to_int(dut.rx_wr_re_en):
                    write["re"] = to_int(dut.rx_wr_re)
                if to_int(dut.rx_wr_rcv_nxt_en):
                    write["rcv_nxt"] = to_int(dut.rx_wr_rcv_nxt)
                if to_int(dut.rx_wr_dup_en):
                    write["dup"] = to_int(dut.rx_wr_dup)
                if to_int(dut.rx_wr_opt_en):
                    write["opt"] = (to_int(dut.rx_wr_eff_mss), to_int(dut.rx_wr_peer_scale),
                                    to_int(dut.rx_wr_ws_ok))
                self.got.writes.append(write)
                self.table[write["session"]].apply(write)
            if to_int(dut.ev_valid):
                self.got.events.append((to_int(dut.ev_session), to_int(dut.ev_code)))
            if to_int(dut.req_valid):
                seq = to_int(dut.req_seq) if to_int(dut.req_seq_valid) else None
                self.got.requests.append((to_int(dut.req_session), to_int(dut.req_type), seq))
            if to_int(dut.drop_valid):
                shown = to_int(dut.drop_session) if to_int(dut.drop_session_valid) else None
                self.got.drops.append((to_int(dut.drop_reason), shown))
            if to_int(dut.seg_valid):
                self.got.segments.append(self.seg_report())
            if to_int(dut.rx_wr_valid) or to_int(dut.req_valid) or to_int(dut.drop_valid) or \
                    to_int(dut.seg_valid):
                self.result_cycles.append(self.cycle)

            # Take the host beat
            ready = self.cycle in self.host_ready_cycles or \
                (not self.host_stalled and self.rng.random() < self.host_ready_rate)
            dut.m_axis_host_tready.value = int(ready)
            if ready and to_int(dut.m_axis_host_tvalid):
                self.take_host_beat()

            # Drive the MAC side, launch writes and timed key writes
            self.drive()
            self.drive_nxt()
            self.drive_keys()

    def seg_report(self):
        dut = self.dut
        return m.Report(
            session=to_int(dut.seg_session),
            una=to_int(dut.seg_una) if to_int(dut.seg_una_en) else None,
            dup=bool(to_int(dut.seg_dup)),
            dup_third=bool(to_int(dut.seg_dup_third)),
            ack_delay=bool(to_int(dut.seg_ack_delay)),
            ack_full=bool(to_int(dut.seg_ack_full)),
            rcv_nxt=to_int(dut.seg_rcv_nxt),
            delivered=to_int(dut.seg_delivered))

    def drive_nxt(self):
        """Drive the launch write of this cycle; the table takes it at the next edge."""
        dut = self.dut
        due = [w for w in self.nxt_writes if w[0] == self.cycle]
        self.nxt_writes = [w for w in self.nxt_writes if w[0] > self.cycle]
        assert len(due) <= 1, "two launch writes in one cycle"
        dut.nxt_wr_valid.value = int(bool(due))
        if not due:
            return
        _, session, value, fin = due[0]
        dut.nxt_wr_session.value = session
        dut.nxt_wr_value.value = value
        dut.nxt_wr_fin.value = int(fin)
        self.table[session].nxt = value
        if fin:
            self.table[session].fin_sent = 1

    def write_key_around_beat_11(self, offset, session, key, entry):
        """Close (key None) or open a session a number of cycles from the next frame's beat 11.

        The key write and the entry change take the same cycle, as control writes them.
        """
        # Drive a close with the key it disables
        shown = key if key is not None else self.model.keys.get(session, m.Key(0, 0, 0))
        self.key_writes_at_beat_11.append((offset, session, key, shown, entry))

    def drive_keys(self):
        """Drive the key write of this cycle and change the entry that the table serves from the next."""
        dut = self.dut
        due = [w for w in self.key_writes if w[0] == self.cycle]
        self.key_writes = [w for w in self.key_writes if w[0] > self.cycle]
        assert len(due) <= 1, "two key writes in one cycle"
        if not due:
            if self.key_driving:
                dut.cam_wr_valid.value = 0
                self.key_driving = False
            return
        _, session, key, shown, entry = due[0]
        dut.cam_wr_valid.value = 1
        dut.cam_wr_session.value = session
        dut.cam_wr_enable.value = int(key is not None)
        dut.cam_wr_remote_ip.value = shown.remote_ip
        dut.cam_wr_remote_port.value = shown.remote_port
        dut.cam_wr_local_port.value = shown.local_port
        self.key_driving = True
        for name, value in entry.items():
            setattr(self.table[session], name, value)

    def take_host_beat(self):
        dut = self.dut
        keep = to_int(dut.m_axis_host_tkeep)
        data = to_int(dut.m_axis_host_tdata).to_bytes(4, "little")[:bin(keep).count("1")]
        self.host_beats.append(data)
        if to_int(dut.m_axis_host_tlast):
            packet = b"".join(self.host_beats)
            self.host_beats.clear()
            self.got.packets.append((to_int(dut.m_axis_host_tdest), packet))
            self.model.fifo_words -= (len(packet) + 3) // 4
            self.model.fifo_packets -= 1

    def drive(self):
        dut = self.dut
        if self.beat is not None and self.beat_ready:
            self.pending.popleft()
        self.beat = None
        self.beat_ready = False
        if self.pending and self.pending[0] is None:
            self.pending.popleft()
        elif self.pending and self.rng.random() >= self.valid_gap_rate:
            self.beat = self.pending[0]
        if self.beat is None:
            dut.s_axis_rx_tvalid.value = 0
            return
        data, keep, last, user = self.beat
        dut.s_axis_rx_tvalid.value = 1
        dut.s_axis_rx_tdata.value = data
        dut.s_axis_rx_tkeep.value = keep
        dut.s_axis_rx_tlast.value = int(last)
        dut.s_axis_rx_tuser.value = int(user)
        self.beat_ready = bool(to_int(dut.s_axis_rx_tready))

        # Place host transfers and key writes from beat 11
        if self.beat_ready:
            if self.frame_beats == 0:
                self.first_beat_cycle = self.cycle
                beat_11 = self.cycle + 11
                self.key_writes += [(beat_11 + offset, *write) for offset, *write in self.key_writes_at_beat_11]
                self.key_writes_at_beat_11.clear()
            if self.frame_beats == 11:
                self.beat_11_cycle = self.cycle
                self.host_ready_cycles.update(self.cycle + cycles for cycles in self.after_beat_11)
                self.after_beat_11.clear()
            self.frame_beats = 0 if last else self.frame_beats + 1

        # Place launch writes at the last beat
        if last and self.beat_ready:
            self.last_beat_cycle = self.cycle
            self.last_beat_cycles.append(self.cycle)
            for cycles, session, value, fin in self.after_last:
                self.nxt_writes.append((self.cycle + cycles, session, value, fin))
            self.after_last.clear()

    async def drain(self, cycles=40):
        """Wait until every queued frame has been sent and processed and the host stream is idle."""
        while self.pending or self.beat is not None:
            await FallingEdge(self.dut.clk)
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        idle = 0
        while idle < 20 and not self.host_stalled:
            await FallingEdge(self.dut.clk)
            idle = 0 if to_int(self.dut.m_axis_host_tvalid) else idle + 1

    def check(self, label):
        """Compare collected results against the model, then clear both."""
        for name in ("drops", "writes", "events", "requests", "packets", "segments"):
            got = getattr(self.got, name)
            want = getattr(self.want, name)
            assert got == want, f"{label}: {name} differ\n got  {got}\n want {want}"
        self.dut._log.info("%s: %d drops, %d writes, %d events, %d requests, %d packets, %d reports match",
                           label, len(self.got.drops), len(self.got.writes), len(self.got.events),
                           len(self.got.requests), len(self.got.packets), len(self.got.segments))
        self.got = m.Effects()
        self.want = m.Effects()


def session_list(harness):
    if harness.sessions == 4:
        return [0, 1, 2, 3]
    return [0, 17, 42, 63]


async def open_sessions(h, state=m.ESTABLISHED):
    """Load lookup keys and established entries for the test sessions."""
    peers = []
    for index, session in enumerate(session_list(h)):
        peer = Peer(session, index)
        await h.load_key(session, peer.key())
        isn = h.rng.getrandbits(32)
        irs = h.rng.getrandbits(32)
        h.set_entry(session, state=state, una=isn, nxt=m.seq_add(isn, 1000), re=m.seq_add(isn, 9000),
                    wnd=8192, wl1=irs, wl2=isn, rcv_nxt=irs, dup=0, loc_mss=1460, eff_mss=1460,
                    peer_scale=0, rcv_scale=7, ws_ok=0, fin_sent=0, rcv_wnd=512, syn_wnd=65535)
        peers.append(peer)
    return peers


def payload_bytes(rng, length):
    return bytes(rng.getrandbits(8) for _ in range(length))


# Fail a test that runs past 150,000 cycles
WATCHDOG = {"timeout_time": 150_000 * 3103, "timeout_unit": "ps"}


@cocotb.test(**WATCHDOG)
async def test_in_order_delivery(dut):
    """Valid data in order, front overlap, out of order, old duplicate and FIN."""
    h = Harness(dut, 1)
    await h.start()
    peers = await open_sessions(h)
    p = peers[1]
    st = h.table[p.session]

    dut._log.info("in-order segments of several sizes")
    for length in (1, 2, 3, 4, 5, 37, 100, 1460):
        data = payload_bytes(h.rng, length)
        h.send(p.frame(h.model.table[p.session].rcv_nxt, st.una, m.ACK | m.PSH, payload=data))
        await h.drain()
        h.check(f"in order {length} bytes")

    dut._log.info("front overlap at every alignment")
    for overlap in (1, 2, 3, 4, 7, 99):
        rcv = h.model.table[p.session].rcv_nxt
        data = payload_bytes(h.rng, 120)
        h.send(p.frame(m.seq_add(rcv, -overlap), st.una, m.ACK, payload=data))
        await h.drain()
        h.check(f"overlap {overlap}")

    dut._log.info("out of order and old segments")
    rcv = h.model.table[p.session].rcv_nxt
    h.send(p.frame(m.seq_add(rcv, 100), st.una, m.ACK, payload=b"x" * 50))
    h.send(p.frame(m.seq_add(rcv, -50), st.una, m.ACK, payload=b"y" * 50), gap=20)
    h.send(p.frame(m.seq_add(rcv, -10), st.una, m.ACK | m.FIN), gap=20)
    await h.drain()
    h.check("out of order and old")

    dut._log.info("segment with options before the payload")
    rcv = h.model.table[p.session].rcv_nxt
    h.send(p.frame(rcv, st.una, m.ACK, payload=payload_bytes(h.rng, 33),
                   options=[("NOP", None), ("NOP", None), ("Timestamp", (1, 2))]))
    await h.drain()
    h.check("options skipped")

    dut._log.info("FIN with data, then state without receive")
    rcv = h.model.table[p.session].rcv_nxt
    h.send(p.frame(rcv, st.una, m.ACK | m.FIN, payload=b"last"))
    await h.drain()
    h.check("fin with data")
    h.set_entry(p.session, state=m.CLOSE_WAIT)
    rcv = h.model.table[p.session].rcv_nxt
    h.send(p.frame(rcv, st.una, m.ACK, payload=b"late"))
    h.send(p.frame(m.seq_add(rcv, -1), st.una, m.ACK | m.FIN), gap=20)
    await h.drain()
    h.check("close wait")


@cocotb.test(**WATCHDOG)
async def test_frame_checks(dut):
    """Every corrupted field is dropped with its reason, and tuser drops the frame."""
    h = Harness(dut, 2)
    await h.start()
    peers = await open_sessions(h)
    p = peers[0]
    st = h.table[p.session]

    def good():
        return bytearray(p.frame(h.model.table[p.session].rcv_nxt, st.una, m.ACK, payload=b"0123456789"))

    cases = []
    frame = good()
    frame[0] ^= 0x01
    cases.append(("destination MAC", frame, False))
    frame = good()
    frame[12] = 0x86
    cases.append(("EtherType", frame, False))
    frame = good()
    frame[14] = 0x46
    cases.append(("IHL", frame, False))
    frame = good()
    frame[20] |= 0x20
    cases.append(("MF set", frame, False))
    frame = good()
    frame[21] = 0x08
    cases.append(("fragment offset", frame, False))
    frame = good()
    frame[23] = 17
    cases.append(("protocol", frame, False))
    frame = good()
    frame[24] ^= 0x10
    cases.append(("IP checksum", frame, False))
    frame = good()
    frame[50] ^= 0x01
    cases.append(("TCP checksum", frame, False))
    frame = good()
    frame[60] ^= 0x40
    cases.append(("payload bit", frame, False))
    frame = good()
    cases.append(("tuser", frame, True))
    frame = good()[:50]
    cases.append(("truncated frame", frame, False))
    cases.append(("runt", good()[:12], False))
    other = Peer(None, 9)
    cases.append(("no session", bytearray(other.frame(1, 2, m.ACK, payload=b"abc")), False))
    wrong_ip = Ether(dst=mac_text(LOCAL_MAC), src=mac_text(PEER_MAC)) / \
        IP(src=ip_text(p.ip), dst=ip_text(LOCAL_IP + 1), flags="DF", id=0) / \
        TCP(sport=p.port, dport=p.local_port, flags="A")
    cases.append(("wrong IP", bytearray(bytes(wrong_ip).ljust(MIN_FRAME, b"\x00")), False))
    long_ip = Ether(dst=mac_text(LOCAL_MAC), src=mac_text(PEER_MAC)) / \
        IP(src=ip_text(p.ip), dst=ip_text(LOCAL_IP), flags="DF", id=0, len=200) / \
        TCP(sport=p.port, dport=p.local_port, flags="A") / Raw(b"z" * 20)
    cases.append(("total length past frame", bytearray(bytes(long_ip)), False))
    short_offset = good()
    short_offset[46] = 0x40
    cases.append(("data offset 4", short_offset, False))
    closed = Peer(None, 3)
    cases.append(("closed session", bytearray(closed.frame(1, 2, m.ACK)), False))

    await h.load_key(session_list(h)[3], closed.key())
    h.set_entry(session_list(h)[3], state=m.CLOSED)
    for label, frame, tuser in cases:
        dut._log.info("corrupted case: %s", label)
        h.send(bytes(frame), tuser=tuser)
        await h.drain()
        h.check(label)

    dut._log.info("padding after the total length is ignored")
    frame = p.frame(h.model.table[p.session].rcv_nxt, st.una, m.ACK, payload=b"pad") + bytes(30)
    h.send(frame)
    await h.drain()
    h.check("padded")


@cocotb.test(**WATCHDOG)
async def test_syn_sent(dut):
    """SYN-ACK with and without options, a wrong ACK and RSTs in SYN_SENT."""
    h = Harness(dut, 3)
    await h.start()
    peers = await open_sessions(h, state=m.SYN_SENT)
    for p in peers:
        isn = h.rng.getrandbits(32)
        h.set_entry(p.session, una=isn, nxt=m.seq_add(isn, 1), re=m.seq_add(isn, 1), wnd=0, wl1=0, wl2=0,
                    rcv_nxt=0, loc_mss=1200, eff_mss=1200)
    a, b, c, d = peers

    dut._log.info("SYN-ACK with MSS and window scale")
    st = h.table[a.session]
    h.send(a.frame(777, st.nxt, m.SYN | m.ACK, window=29200,
                   options=[("MSS", 1400), ("SAckOK", b""), ("Timestamp", (5, 0)), ("NOP", None),
                            ("WScale", 7)]))
    await h.drain()
    h.check("syn-ack with options")

    dut._log.info("SYN-ACK without options and with a large scale")
    st = h.table[b.session]
    h.send(b.frame(0xFFFFFFFF, st.nxt, m.SYN | m.ACK, window=1000, payload=b"ignored"))
    st = h.table[c.session]
    h.send(c.frame(5, st.nxt, m.SYN | m.ACK | m.FIN, window=3000, options=[("WScale", 20), ("MSS", 100)]),
           gap=20)
    await h.drain()
    h.check("syn-ack plain and clamped")

    dut._log.info("wrong ACK answered with RST at SEG.ACK")
    st = h.table[d.session]
    h.send(d.frame(9, m.seq_add(st.nxt, 5), m.SYN | m.ACK))
    h.send(d.frame(9, m.seq_add(st.nxt, -1), m.ACK), gap=20)
    h.send(d.frame(9, m.seq_add(st.nxt, 7), m.RST | m.ACK), gap=20)
    h.send(d.frame(9, 0, m.RST), gap=20)
    h.send(d.frame(9, 0, m.SYN), gap=20)
    await h.drain()
    h.check("syn_sent drops")

    dut._log.info("RST with the right ACK closes")
    h.send(d.frame(9, st.nxt, m.RST | m.ACK))
    await h.drain()
    h.check("syn_sent rst")


@cocotb.test(**WATCHDOG)
async def test_rst_and_challenge(dut):
    """RST at RCV.NXT, in the window and outside it, SYN and segments without ACK."""
    h = Harness(dut, 4)
    await h.start()
    peers = await open_sessions(h)
    p, q = peers[0], peers[1]
    h.set_entry(q.session, ws_ok=1, rcv_scale=3, rcv_wnd=100, peer_scale=2)
    for peer in (p, q):
        st = h.model.table[peer.session]
        window = (st.rcv_wnd << st.rcv_scale) if st.ws_ok else st.syn_wnd
        for offset in (1, window - 1, window, 0x80000000, -1):
            h.send(peer.frame(m.seq_add(st.rcv_nxt, offset), 0, m.RST), gap=20)
        h.send(peer.frame(st.rcv_nxt, st.una, m.SYN | m.ACK), gap=20)
        h.send(peer.frame(st.rcv_nxt, 0, 0, payload=b"noack"), gap=20)
        h.send(peer.frame(st.rcv_nxt, 0, m.RST), gap=20)
    await h.drain()
    h.check("rst cases")


@cocotb.test(**WATCHDOG)
async def test_ack_window_duplicates(dut):
    """ACK advance, window shrink to zero, ACK above SND.NXT and duplicate ACK counting."""
    h = Harness(dut, 5)
    await h.start()
    peers = await open_sessions(h)
    p = peers[2]
    h.set_entry(p.session, ws_ok=1, peer_scale=3)
    st = h.model.table[p.session]
    seq = st.rcv_nxt

    dut._log.info("ACK advances and the window shrinks to zero")
    h.send(p.frame(seq, m.seq_add(st.una, 10), m.ACK, window=4000))
    h.send(p.frame(seq, m.seq_add(st.una, 500), m.ACK, window=0), gap=20)
    await h.drain()
    h.check("advance and shrink")

    dut._log.info("duplicate ACKs saturate at 3")
    st = h.model.table[p.session]
    for _ in range(5):
        h.send(p.frame(seq, st.una, m.ACK, window=0), gap=20)
    await h.drain()
    h.check("duplicates")
    assert h.table[p.session].dup == 3

    dut._log.info("window change is not a duplicate, a new ACK clears the count")
    h.send(p.frame(seq, st.una, m.ACK, window=100), gap=20)
    h.send(p.frame(seq, m.seq_add(st.una, 1), m.ACK, window=100), gap=20)
    await h.drain()
    h.check("window and clear")
    assert h.table[p.session].dup == 0

    dut._log.info("ACK above SND.NXT and an old window")
    st = h.model.table[p.session]
    h.send(p.frame(seq, m.seq_add(st.nxt, 1), m.ACK, window=9), gap=20)
    h.send(p.frame(m.seq_add(seq, -5), st.una, m.ACK, window=9), gap=20)
    await h.drain()
    h.check("above nxt and old window")

    dut._log.info("ring limit and FIN acknowledged")
    h.set_entry(p.session, una=0x1002, nxt=0x1800, wnd=0, fin_sent=1)
    h.send(p.frame(m.seq_add(seq, 1), 0x1003, m.ACK, window=0xFFFF), gap=20)
    h.send(p.frame(seq, 0x1800, m.ACK | m.FIN, window=0xFFFF), gap=20)
    await h.drain()
    h.check("ring edge and fin acked")


@cocotb.test(**WATCHDOG)
async def test_fifo_full(dut):
    """A stalled host fills the FIFO; later segments lose payload and keep their ACK."""
    h = Harness(dut, 6)
    await h.start()
    peers = await open_sessions(h)
    p, q = peers[0], peers[3]
    h.host_stalled = True
    free = m.FIFO_WORDS
    st = h.model.table[p.session]

    dut._log.info("fill the FIFO with four 1000-byte segments")
    for _ in range(4):
        h.send(p.frame(h.model.table[p.session].rcv_nxt, st.una, m.ACK, payload=payload_bytes(h.rng, 1000)),
               fifo_free_words=free)
        free -= 250
        await h.drain()
    dut._log.info("a fifth does not fit, its ACK and window still count")
    h.send(q.frame(h.model.table[q.session].rcv_nxt, m.seq_add(h.model.table[q.session].una, 200), m.ACK | m.FIN,
                   window=1234, payload=payload_bytes(h.rng, 1000)), fifo_free_words=free)
    await h.drain()
    dut._log.info("a small segment still fits")
    h.send(q.frame(h.model.table[q.session].rcv_nxt, h.model.table[q.session].una, m.ACK, window=1234,
                   payload=payload_bytes(h.rng, 40)), fifo_free_words=free)
    await h.drain(100)
    assert h.got.packets == []
    h.host_stalled = False
    h.host_ready_rate = 0.7
    await h.drain(2000)
    h.check("fifo full")


@cocotb.test(**WATCHDOG)
async def test_line_rate(dut):
    """Back-to-back minimum frames at line rate across sessions with host backpressure."""
    h = Harness(dut, 7)
    await h.start()
    peers = await open_sessions(h)
    h.host_ready_rate = 0.5
    for _ in range(120):
        p = h.rng.choice(peers)
        st = h.model.table[p.session]
        length = h.rng.choice((0, 1, 2, 4, 6))
        ack = m.seq_add(st.una, h.rng.choice((0, 0, 1, 3)))
        frame = p.frame(st.rcv_nxt, ack, m.ACK, window=h.rng.choice((8192, 8192, 4000)),
                        payload=payload_bytes(h.rng, length))
        assert len(frame) == MIN_FRAME
        h.send(frame, gap=1)
    await h.drain(200)
    h.check("line rate")

    dut._log.info("unpadded 54-byte frames back to back, then runts with last beats 15 cycles apart")
    gap = 2
    for _ in range(40):
        p = h.rng.choice(peers)
        st = h.model.table[p.session]
        h.send(p.frame(st.rcv_nxt, st.una, m.ACK, pad=False), gap=gap)
    for _ in range(10):
        runt = bytes(h.rng.getrandbits(8) for _ in range(h.rng.randint(1, 20)))
        h.idle(LAST_BEAT_SPACING - gap - (len(runt) + 3) // 4)
        h.send(runt, gap=0)
        gap = 0
    await h.drain(200)
    h.check("short frames")


@cocotb.test(**WATCHDOG)
async def test_closest_spacing(dut):
    """Segments whose last beats are as close as the MAC receive rule allows, with launch writes."""
    h = Harness(dut, 16)
    await h.start()
    peers = await open_sessions(h)
    h.host_ready_rate = 0.7
    for index in range(32):
        p = h.rng.choice(peers)
        q = p if index % 4 < 2 else h.rng.choice(peers)
        long_first = index % 2 == 0
        st = h.model.table[p.session]

        # Write SND.NXT during the segment
        new = m.seq_add(st.nxt, h.rng.choice((1, 64, 1000)))
        cycles = h.rng.randrange(RESULT_DELAY + 3)
        h.write_nxt_after_last(cycles, p.session, new)
        if cycles < RESULT_DELAY:
            st.nxt = new

        # Send two frames at the closest spacing
        length = h.rng.choice((10, 11, 100, 600)) if long_first else 0
        ack = h.rng.choice((st.una, new))
        h.last_beat_cycles.clear()
        h.result_cycles.clear()
        h.send(p.frame(st.rcv_nxt, ack, m.ACK | (m.PSH if length else 0), window=st.wnd,
                       payload=payload_bytes(h.rng, length)), gap=0 if long_first else 1)
        st.nxt = new
        second = h.model.table[q.session]
        length = 0 if long_first else h.rng.choice((10, 100, 600))
        h.send(q.frame(second.rcv_nxt, second.nxt, m.ACK | (m.PSH if length else 0), window=second.wnd,
                       payload=payload_bytes(h.rng, length)), gap=20)
        await h.drain()

        # Expect results 11 cycles after each
        first_end, second_end = h.last_beat_cycles
        if long_first:
            assert second_end - first_end == LAST_BEAT_SPACING, f"last beats {first_end} and {second_end}"
        assert set(h.result_cycles) == {first_end + RESULT_DELAY, second_end + RESULT_DELAY}, \
            f"results in cycles {sorted(set(h.result_cycles))}, last beats in {first_end} and {second_end}"
        h.check(f"pair {index}, {'long' if long_first else 'short'} first, write at {cycles}")


@cocotb.test(**WATCHDOG)
async def test_random_traffic(dut):
    """Random segments, flags, states, corruption, gaps inside frames and host backpressure."""
    h = Harness(dut, 8)
    await h.start()
    peers = await open_sessions(h)
    h.host_ready_rate = 0.9
    h.valid_gap_rate = 0.1
    states = (m.ESTABLISHED, m.ESTABLISHED, m.FIN_WAIT_1, m.FIN_WAIT_2, m.CLOSE_WAIT, m.LAST_ACK, m.TIME_WAIT)
    for batch in range(8):
        for peer in peers:
            h.set_entry(peer.session, state=h.rng.choice(states), fin_sent=int(h.rng.random() < 0.3),
                        ws_ok=int(h.rng.random() < 0.5), peer_scale=h.rng.randint(0, 14),
                        nxt=m.seq_add(h.model.table[peer.session].una, 1000))
        for _ in range(50):
            p = h.rng.choice(peers)
            st = h.model.table[p.session]
            length = h.rng.choice((0, 0, 1, 3, 8, 50, 200, 700))
            offset = h.rng.choice((0, 0, 0, 0, -1, -3, -length, 10, -5000, 70000))
            flags = m.ACK | (m.PSH if length else 0)
            draw = h.rng.random()
            if draw < 0.04:
                flags |= m.FIN
            elif draw < 0.07:
                flags = m.RST | h.rng.choice((0, m.ACK))
            elif draw < 0.09:
                flags |= m.SYN
            elif draw < 0.11:
                flags &= ~m.ACK
            ack = m.seq_add(st.una, h.rng.choice((0, 0, 1, 5, 100, 999, 1000, 1001, -7)))
            frame = bytearray(p.frame(m.seq_add(st.rcv_nxt, offset), ack, flags,
                                      window=h.rng.choice((8192, 8192, 100, 0)),
                                      payload=payload_bytes(h.rng, length)))
            if h.rng.random() < 0.05:
                frame[h.rng.randrange(len(frame))] ^= 1 << h.rng.randrange(8)
            h.send(bytes(frame), tuser=h.rng.random() < 0.02, gap=h.rng.choice((0, 1, 2, 5, 20)))
        await h.drain(300)
        h.check(f"random batch {batch}")


@cocotb.test(**WATCHDOG)
async def test_reset_mid_traffic(dut):
    """Reset during a frame and a host packet, then traffic from the first cycle."""
    h = Harness(dut, 9)
    await h.start()
    peers = await open_sessions(h)
    p = peers[0]
    h.host_ready_rate = 0.3
    for _ in range(3):
        h.send(p.frame(h.model.table[p.session].rcv_nxt, h.model.table[p.session].una, m.ACK,
                       payload=payload_bytes(h.rng, 600)))
    for _ in range(200):
        await FallingEdge(dut.clk)
    dut._log.info("reset with a frame and a host packet in progress")

    def first_frame():
        h.model.keys.clear()
        for session, entry in h.table.items():
            h.model.table[session] = m.Entry(**vars(entry))
        h.send(p.frame(h.table[p.session].rcv_nxt, h.table[p.session].una, m.ACK, payload=b"after"), gap=0)

    await h.reset(after=first_frame)
    dut._log.info("keys were cleared by reset, so a frame offered from the first cycle finds no session")
    await h.drain()
    h.check("after reset without keys")
    await h.load_key(p.session, p.key())
    h.host_ready_rate = 1.0
    h.send(p.frame(h.table[p.session].rcv_nxt, h.table[p.session].una, m.ACK, payload=b"again"))
    await h.drain()
    h.check("after reset with key")


# Cycles from a segment's last beat to its table write and reports
RESULT_DELAY = 11


async def ack_with_launch_write(h, peer, cycles, value, fin=False, payload=b"", other=None):
    """Send an ACK of value while launch writes SND.NXT = value a number of cycles after its last beat."""
    session = peer.session
    st = h.model.table[session]
    seen = cycles < RESULT_DELAY and other is None
    if seen:
        st.nxt = value
        st.fin_sent = st.fin_sent or int(fin)
    if other is not None:
        h.write_nxt_after_last(cycles, other.session, m.seq_add(h.model.table[other.session].nxt, 5000))
        h.model.table[other.session].nxt = m.seq_add(h.model.table[other.session].nxt, 5000)
    else:
        h.write_nxt_after_last(cycles, session, value, fin)
    h.result_cycles.clear()
    h.send(peer.frame(st.rcv_nxt, value, m.ACK | (m.PSH if payload else 0), window=st.wnd, payload=payload), gap=20)
    if not seen and other is None:
        st.nxt = value
        st.fin_sent = st.fin_sent or int(fin)
    await h.drain()

    # Expect all results in one cycle
    assert set(h.result_cycles) == {h.last_beat_cycle + RESULT_DELAY}, \
        f"results in cycles {sorted(set(h.result_cycles))}, last beat in {h.last_beat_cycle}"
    return seen


@cocotb.test(**WATCHDOG)
async def test_nxt_forwarding(dut):
    """An ACK of bytes whose SND.NXT write lands in each cycle of the pipeline is taken."""
    h = Harness(dut, 11)
    await h.start()
    peers = await open_sessions(h)
    p, q = peers[1], peers[2]

    for cycles in range(RESULT_DELAY + 3):
        st = h.model.table[p.session]
        payload = payload_bytes(h.rng, 8) if cycles % 2 else b""
        value = m.seq_add(st.nxt, 64 + cycles)
        seen = await ack_with_launch_write(h, p, cycles, value, payload=payload)
        dut._log.info("write %d cycles after the last beat, %s", cycles, "forwarded" if seen else "after the segment")
        if seen:
            assert h.got.segments and h.got.segments[0].una == value, f"SND.UNA not advanced: {h.got.segments}"
            assert h.got.requests == [], f"ACK requested for an acceptable ACK: {h.got.requests}"
        else:
            assert h.got.drops == [(m.DROP_SEQUENCE, p.session)], f"late write taken: {h.got.drops}"
        h.check(f"ack with write at {cycles}")

    dut._log.info("a write of another session is not forwarded")
    for cycles in (5, 8, 10):
        st = h.model.table[p.session]
        value = m.seq_add(st.nxt, 1)
        st.nxt = value
        h.set_entry(p.session, nxt=value)
        await ack_with_launch_write(h, p, cycles, m.seq_add(value, 1), other=q)
        assert h.got.drops == [(m.DROP_SEQUENCE, p.session)], f"other session forwarded: {h.got.drops}"
        h.check(f"other session at {cycles}")

    dut._log.info("FIN acknowledged while its SND.NXT write is in the pipeline")
    for cycles in (4, 5, 6, 8, 10, 11):
        st = h.model.table[p.session]
        h.set_entry(p.session, fin_sent=0, una=st.nxt)
        seen = await ack_with_launch_write(h, p, cycles, m.seq_add(st.nxt, 1), fin=True)
        assert ((p.session, m.EVENT_FIN_ACKED) in h.got.events) == seen, f"events {h.got.events}"
        h.check(f"fin acked with write at {cycles}")
        h.set_entry(p.session, fin_sent=0)

    dut._log.info("duplicate ACK once data becomes outstanding in the pipeline")
    for cycles in (5, 7, 9, 10, 11, 12):
        st = h.model.table[p.session]
        h.set_entry(p.session, nxt=st.una, dup=0)
        value = m.seq_add(st.una, 100)
        seen = cycles < RESULT_DELAY
        if seen:
            st.nxt = value
        h.write_nxt_after_last(cycles, p.session, value)
        h.send(p.frame(st.rcv_nxt, st.una, m.ACK, window=st.wnd), gap=20)
        st.nxt = value
        await h.drain()
        assert bool(h.got.segments and h.got.segments[0].dup) == seen, f"reports {h.got.segments}"
        h.check(f"duplicate with write at {cycles}")


@cocotb.test(**WATCHDOG)
async def test_nxt_forwarding_random(dut):
    """Random segments with a launch write at a random cycle of the pipeline, every report checked."""
    h = Harness(dut, 15)
    await h.start()
    peers = await open_sessions(h)
    h.host_ready_rate = 0.8
    for index in range(60):
        p = h.rng.choice(peers)
        st = h.model.table[p.session]
        if h.rng.random() < 0.3:
            h.set_entry(p.session, nxt=st.una)
        if h.rng.random() < 0.3:
            h.set_entry(p.session, dup=h.rng.randint(0, 3))
        old = st.nxt
        new = m.seq_add(old, h.rng.choice((1, 7, 64, 1000)))
        fin = h.rng.random() < 0.2
        cycles = h.rng.randrange(RESULT_DELAY + 3)
        seen = cycles < RESULT_DELAY
        ack = m.seq_add(h.rng.choice((st.una, old, new)), h.rng.choice((0, 0, 0, 1, -1)))
        length = h.rng.choice((0, 0, 0, 5, 200))
        seq = m.seq_add(st.rcv_nxt, h.rng.choice((0, 0, 0, -3, 40)))
        flags = m.ACK | (m.FIN if h.rng.random() < 0.1 else 0)
        window = h.rng.choice((st.wnd, st.wnd, 100))

        # Show the write when it must count
        h.write_nxt_after_last(cycles, p.session, new, fin)
        if seen:
            st.nxt = new
            st.fin_sent = st.fin_sent or int(fin)
        h.send(p.frame(seq, ack, flags, window=window, payload=payload_bytes(h.rng, length)), gap=20)
        st.nxt = new
        st.fin_sent = st.fin_sent or int(fin)
        await h.drain()
        h.check(f"random forwarding {index}, write at {cycles}")
        if fin:
            h.set_entry(p.session, fin_sent=0)


@cocotb.test(**WATCHDOG)
async def test_delayed_ack(dut):
    """New in-order data waits for the delayed ACK, other segments are answered at once."""
    h = Harness(dut, 12)
    await h.start()
    peers = await open_sessions(h)
    p = peers[2]
    mss = 100
    h.set_entry(p.session, loc_mss=mss)

    dut._log.info("in-order data of several sizes, some overlapping RCV.NXT")
    cases = ((1, 0), (99, 0), (100, 0), (101, 0), (300, 0), (150, 60), (160, 60), (100, 1))
    for length, overlap in cases:
        st = h.model.table[p.session]
        h.send(p.frame(m.seq_add(st.rcv_nxt, -overlap), st.una, m.ACK | m.PSH, payload=payload_bytes(h.rng, length)),
               gap=20)
    await h.drain()
    assert h.got.requests == [], f"data alone requested an ACK: {h.got.requests}"
    delays = [(r.ack_delay, r.ack_full, r.delivered) for r in h.got.segments]
    expected = [(True, length - overlap >= mss, length - overlap) for length, overlap in cases]
    assert delays == expected, f"delayed ACK reports {delays}, expected {expected}"
    h.check("delayed data")

    dut._log.info("FIN, out of order, old and challenge cases are answered at once")
    st = h.model.table[p.session]
    h.send(p.frame(m.seq_add(st.rcv_nxt, 500), st.una, m.ACK, payload=b"ahead"), gap=20)
    h.send(p.frame(m.seq_add(st.rcv_nxt, -40), st.una, m.ACK, payload=b"old" * 10), gap=20)
    h.send(p.frame(m.seq_add(st.rcv_nxt, 1), st.una, m.RST), gap=20)
    h.send(p.frame(st.rcv_nxt, m.seq_add(st.nxt, 9), m.ACK, payload=b"above"), gap=20)
    h.send(p.frame(st.rcv_nxt, st.una, m.ACK | m.FIN, payload=b"bye"), gap=20)
    await h.drain()
    assert len(h.got.requests) == 5, f"immediate ACKs {h.got.requests}"
    assert not any(r.ack_delay for r in h.got.segments), f"reports {h.got.segments}"
    h.check("immediate answers")


@cocotb.test(**WATCHDOG)
async def test_packet_limit(dut):
    """Short segments reach the 32-packet limit first; the 33rd is dropped until the host drains."""
    h = Harness(dut, 13)
    await h.start()
    peers = await open_sessions(h)
    p = peers[0]
    h.host_stalled = True

    def send_next(ack_step, window):
        st = h.model.table[p.session]
        frame = p.frame(st.rcv_nxt, m.seq_add(st.una, ack_step), m.ACK | m.PSH, window=window,
                        payload=payload_bytes(h.rng, h.rng.randint(1, 3)))
        h.send(frame, fifo_free_words=m.FIFO_WORDS - h.model.fifo_words,
               fifo_free_packets=m.FIFO_PACKETS - h.model.fifo_packets, gap=h.rng.choice((1, 2, 5)))
        return frame

    dut._log.info("fill 32 packets with a stalled host")
    for _ in range(m.FIFO_PACKETS):
        send_next(1, 8192)
    await h.drain()
    assert h.model.fifo_packets == m.FIFO_PACKETS

    dut._log.info("the 33rd loses its payload and keeps its ACK and window")
    st = h.model.table[p.session]
    frame = send_next(3, 6000)
    await h.drain()
    assert h.got.drops == [(m.DROP_FIFO_FULL, p.session)], f"drops {h.got.drops}"
    assert h.got.requests == [], f"a dropped segment was answered: {h.got.requests}"
    assert h.table[p.session].una == st.una, "ACK of the dropped segment not taken"
    h.want.drops.clear()
    h.got.drops.clear()

    dut._log.info("the peer resends it while the host is still stalled")
    h.send(frame, fifo_free_words=m.FIFO_WORDS - h.model.fifo_words, fifo_free_packets=0)
    await h.drain(100)
    assert h.got.packets == []

    dut._log.info("the host drains and the resent segment is delivered")
    h.host_stalled = False
    h.host_ready_rate = 0.6
    await h.drain(300)
    assert h.model.fifo_packets == 0
    h.send(frame)
    await h.drain(300)
    h.check("packet limit")


# Host transfers up to this many cycles after beat 11 count for a segment's FIFO room
ROOM_CYCLES = 4


@cocotb.test(**WATCHDOG)
async def test_packet_room_timing(dut):
    """A packet the host frees near a segment's room check counts only up to the stated cycle."""
    h = Harness(dut, 14)
    await h.start()
    peers = await open_sessions(h)
    p = peers[3]
    h.host_stalled = True

    def send_short(extra=None):
        st = h.model.table[p.session]
        h.send(p.frame(st.rcv_nxt, st.una, m.ACK | m.PSH, payload=payload_bytes(h.rng, 2)),
               fifo_free_packets=m.FIFO_PACKETS - h.model.fifo_packets if extra is None else extra, gap=3)

    for cycles in range(ROOM_CYCLES - 2, ROOM_CYCLES + 3):
        while h.model.fifo_packets < m.FIFO_PACKETS:
            send_short()
        await h.drain()
        h.got.drops.clear()
        h.want.drops.clear()

        # Free one packet after beat 11
        counted = cycles <= ROOM_CYCLES
        dut._log.info("host frees a packet %d cycles after beat 11, %s", cycles,
                      "counted" if counted else "too late")
        h.after_beat_11.append(cycles)
        send_short(extra=1 if counted else 0)
        await h.drain()
        want = [] if counted else [(m.DROP_FIFO_FULL, p.session)]
        assert h.got.drops == want, f"free {cycles} cycles after beat 11: drops {h.got.drops}"
        assert h.want.drops == want
        h.got.drops.clear()
        h.want.drops.clear()

    dut._log.info("drain the host and compare everything")
    h.host_stalled = False
    await h.drain(300)
    h.check("packet room timing")


def shared_key_pairs(harness):
    if harness.sessions == 4:
        return [(3, 1), (2, 0)]
    return [(40, 0), (63, 17)]


def assert_owner(h, owner, label):
    """Check that every collected result names one session."""
    got = h.got
    assert got.writes and got.events and got.requests and got.packets, f"{label}: results missing {got}"
    assert got.drops == [], f"{label}: unexpected drops {got.drops}"
    named = [write["session"] for write in got.writes] + [event[0] for event in got.events] + \
        [request[0] for request in got.requests] + [packet[0] for packet in got.packets]
    assert set(named) == {owner}, f"{label}: sessions {sorted(set(named))} named, expected only {owner}"


@cocotb.test(**WATCHDOG)
async def test_shared_key(dut):
    """One key in two enabled sessions goes to the lower session until it is disabled."""
    h = Harness(dut, 10)
    await h.start()
    h.host_ready_rate = 0.8
    for index, (high, low) in enumerate(shared_key_pairs(h)):
        peer = Peer(None, 20 + index)

        # Load the higher session first, so that load order cannot decide
        for session in (high, low):
            await h.load_key(session, peer.key())
            isn = h.rng.getrandbits(32)
            irs = h.rng.getrandbits(32)
            h.set_entry(session, state=m.ESTABLISHED, una=isn, nxt=m.seq_add(isn, 1000), re=m.seq_add(isn, 9000),
                        wnd=8192, wl1=irs, wl2=isn, rcv_nxt=irs, dup=0, loc_mss=1460, eff_mss=1460,
                        peer_scale=0, rcv_scale=7, ws_ok=0, fin_sent=0, rcv_wnd=512, syn_wnd=65535)

        for owner in (low, high):
            label = f"key of sessions {high} and {low} to {owner}"
            dut._log.info("%s", label)
            st = h.model.table[owner]
            h.send(peer.frame(st.rcv_nxt, m.seq_add(st.una, 10), m.ACK | m.PSH, payload=payload_bytes(h.rng, 64)))
            h.send(peer.frame(st.rcv_nxt, st.una, m.ACK | m.FIN, payload=payload_bytes(h.rng, 9)), gap=20)
            await h.drain()
            assert_owner(h, owner, label)
            h.check(label)

            # Disable sessions in turn
            dut._log.info("disable session %d", owner)
            await h.load_key(owner, peer.key(), enable=False)

        dut._log.info("key of sessions %d and %d with both disabled", high, low)
        st = h.model.table[high]
        h.send(peer.frame(st.rcv_nxt, st.una, m.ACK, payload=b"none"))
        await h.drain()
        assert h.got.drops == [(m.DROP_NO_SESSION, None)], f"both disabled: drops {h.got.drops}"
        h.check(f"key of sessions {high} and {low} disabled")


# Sweep the key writes from 3 cycles before beat 11 to 3 cycles after the segment's start
KEY_WRITE_FIRST = -3
KEY_WRITE_PAST_START = 3
START_AFTER_LAST = 5
RESULT_AFTER_LAST = 11


def opened_entry(rng):
    """Return the entry fields of a session just opened again, in SYN_SENT."""
    iss = rng.getrandbits(32)
    return {"state": m.SYN_SENT, "una": iss, "nxt": m.seq_add(iss, 1), "re": m.seq_add(iss, 1), "wnd": 0,
            "wl1": 0, "wl2": 0, "rcv_nxt": 0, "dup": 0, "fin_sent": 0, "ws_ok": 0, "peer_scale": 0}


def check_offset(h, label, failures):
    """Compare one offset's results with the model, noting a difference and clearing both for the next."""
    try:
        h.check(label)
    except AssertionError as error:
        failures.append(str(error))
        h.got = m.Effects()
        h.want = m.Effects()


def key_write_kinds(peers):
    """Return each kind of key write by name, as a function of the offset from beat 11."""
    low, own, other = peers[0], peers[1], peers[2]
    new_key = m.Key(PEER_IP_BASE + 0x80, PEER_PORT_BASE + 0x80, own.local_port)
    closed = {"state": m.CLOSED}
    return {
        "close": lambda offset, rng: [(offset, own.session, None, closed)],
        "open with its own key": lambda offset, rng: [(offset, own.session, own.key(), opened_entry(rng))],
        "open with another key": lambda offset, rng: [(offset, own.session, new_key, opened_entry(rng))],
        "close and open again": lambda offset, rng: [(offset, own.session, None, closed),
                                                     (offset + 1, own.session, new_key, opened_entry(rng))],
        "close of another session": lambda offset, rng: [(offset, other.session, None, closed)],
        "open of a lower session with this key":
            lambda offset, rng: [(offset, low.session, own.key(), opened_entry(rng))],
    }


@cocotb.test(**WATCHDOG)
async def test_key_write_race(dut):
    """A close or open of the looked-up session from beat 11 on drops the segment for no session."""
    h = Harness(dut, 11)
    await h.start()
    failures = []
    frames = {
        "54-byte ACK": (14, lambda peer, st: peer.frame(st.rcv_nxt, m.seq_add(st.una, 10), m.ACK, pad=False)),
        "data segment": (44, lambda peer, st: peer.frame(st.rcv_nxt, m.seq_add(st.una, 10), m.ACK | m.PSH,
                                                         payload=payload_bytes(h.rng, 120))),
    }
    for frame_name, (beats, make_frame) in frames.items():
        peers = await open_sessions(h)
        kinds = key_write_kinds(peers)
        last = beats - 1 - 11
        start = last + START_AFTER_LAST
        for kind, writes_at in kinds.items():
            dropped = 0
            for offset in range(KEY_WRITE_FIRST, start + KEY_WRITE_PAST_START + 1):
                # Open every test session again, with fresh entries
                peers = await open_sessions(h)
                own = peers[1]
                frame = make_frame(own, h.model.table[own.session])
                assert (len(frame) + 3) // 4 == beats, f"{frame_name}: {len(frame)} bytes"
                label = f"{frame_name}, {kind} {offset:+d} cycles from beat 11 (last beat {last:+d}, start {start:+d})"

                # Predict from the model, then queue the frame and its writes
                writes = writes_at(offset, h.rng)
                h.want.extend(h.model.receive_with_key_writes(frame, writes, 0, last))
                for write in writes:
                    h.write_key_around_beat_11(*write)
                h.result_cycles.clear()
                h.send(frame, gap=1, predict=False)
                await h.drain(20)

                # Check the timing that the offsets assume
                assert h.beat_11_cycle == h.first_beat_cycle + 11, f"{label}: beat 11 not in cycle 11"
                assert h.last_beat_cycle == h.first_beat_cycle + beats - 1, f"{label}: gap inside the frame"
                assert h.result_cycles == [h.last_beat_cycle + RESULT_AFTER_LAST], \
                    f"{label}: results in cycles {h.result_cycles}, last beat {h.last_beat_cycle}"
                assert not h.key_writes and not h.key_writes_at_beat_11, f"{label}: key writes left over"
                dropped += (m.DROP_NO_SESSION, own.session) in h.want.drops
                check_offset(h, label, failures)
            dut._log.info("%s, %s: %d segments dropped for a lost session", frame_name, kind, dropped)
    assert not failures, f"{len(failures)} key write offsets differ from the model:\n" + "\n".join(failures)


@cocotb.test(**WATCHDOG)
async def test_key_write_race_back_to_back(dut):
    """A segment lost to a key write leaves nothing to a runt and a segment right behind it."""
    h = Harness(dut, 12)
    await h.start()
    failures = []
    peers = await open_sessions(h)
    own = peers[1]
    new_key = m.Key(PEER_IP_BASE + 0x80, PEER_PORT_BASE + 0x80, own.local_port)
    closed = {"state": m.CLOSED}
    kinds = {
        "close and open again with its own key": lambda offset: [
            (offset, own.session, None, closed), (offset + 1, own.session, own.key(), opened_entry(h.rng))],
        "open with another key": lambda offset: [(offset, own.session, new_key, opened_entry(h.rng))],
    }

    # Place three frames at the closest spacing: a 54-byte ACK, a runt without beat 11 and an ACK
    runt_beats = 11
    last_beats = [2, 2 + LAST_BEAT_SPACING, 2 + 2 * LAST_BEAT_SPACING]
    beat_11s = [0, last_beats[1], last_beats[2] - 2]
    gaps = [LAST_BEAT_SPACING - runt_beats, LAST_BEAT_SPACING - 14, 1]
    final = last_beats[2] + START_AFTER_LAST + KEY_WRITE_PAST_START
    for kind, writes_at in kinds.items():
        lost = [0, 0]
        for offset in range(KEY_WRITE_FIRST, final + 1):
            peers = await open_sessions(h)
            st = h.model.table[own.session]
            frames = [own.frame(st.rcv_nxt, st.una, m.ACK, pad=False),
                      own.frame(st.rcv_nxt, st.una, m.ACK, pad=False)[:4 * runt_beats],
                      own.frame(st.rcv_nxt, st.una, m.ACK, pad=False)]
            label = f"{kind} {offset:+d} cycles from the first beat 11"

            # Predict each frame with the writes not yet taken by the one before
            writes = writes_at(offset)
            for write in writes:
                h.write_key_around_beat_11(*write)
            for index, frame in enumerate(frames):
                later = [] if index < 2 else None
                want = h.model.receive_with_key_writes(frame, writes, beat_11s[index], last_beats[index], later)
                if index != 1:
                    lost[index // 2] += (m.DROP_NO_SESSION, own.session) in want.drops
                h.want.extend(want)
                writes = later
            h.result_cycles.clear()
            h.last_beat_cycles.clear()
            for frame, gap in zip(frames, gaps):
                h.send(frame, gap=gap, predict=False)
            await h.drain(20)

            # Check the spacing, then the results
            third_last = h.first_beat_cycle + (len(frames[2]) + 3) // 4 - 1
            assert h.last_beat_cycles == [third_last + cycles - last_beats[2] for cycles in last_beats], \
                f"{label}: last beats in cycles {h.last_beat_cycles}, third frame from {h.first_beat_cycle}"
            assert h.result_cycles == [cycle + RESULT_AFTER_LAST for cycle in h.last_beat_cycles], \
                f"{label}: results in cycles {h.result_cycles}, last beats {h.last_beat_cycles}"
            check_offset(h, label, failures)
        dut._log.info("%s: %d first and %d third segments dropped for a lost session", kind, *lost)
    assert not failures, f"{len(failures)} key write offsets differ from the model:\n" + "\n".join(failures)


@pytest.mark.parametrize("build", ["small", "large"])
def test_rx_parser_runner(build):
    from sim import DV, LARGE, RTL, SMALL, run

    parameters = SMALL if build == "small" else LARGE
    sources = [RTL / f"{name}.v" for name in
               ("coa_rx_parser", "coa_rx_header", "coa_rx_segment_decide", "coa_rx_segment", "coa_rx_cam",
                "coa_rx_fifo", "coa_ram_1r1w")]
    sources += sorted((DV / "models").glob("fakeregfile*.v"))
    sources.append(DV / "checkers" / "coa_rx_parser_checker.sv")
    sources.append(DV / "checkers" / "coa_rx_segment_decide_checker.sv")
    sources.append(DV / "checkers" / "coa_cover.sv")
    run(
        top="coa_rx_parser",
        sources=sources,
        test_module="test_rx_parser",
        build_name=f"rx/rx_parser_{build}",
        parameters={"SESSION_WIDTH": parameters["SESSION_WIDTH"], "RING_WIDTH": parameters["RING_WIDTH"]},
        test_dir=Path(__file__).resolve().parent,
        extra_env={"RX_SESSION_WIDTH": str(parameters["SESSION_WIDTH"]),
                   "RX_RING_WIDTH": str(parameters["RING_WIDTH"])},
    )
