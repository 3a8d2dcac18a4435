# Transmit arbiter tests

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from clock_reset import start_in_reset  # noqa: E402

# Request types and frame kinds
REQUEST = {"ACK": 0, "SYN": 1, "FIN": 2, "RST": 3, "PROBE": 4, "KEEPALIVE": 5}
FLAGS = {"ACK": 0x10, "SYN": 0x02, "FIN": 0x11, "RST": 0x14, "RST_SEQ": 0x04, "PROBE": 0x10}
ACKNOWLEDGING = {"ACK", "FIN", "RST", "PROBE"}

# Classes in priority order, and the kinds of a class in the order one session's requests are served
CLASSES = [["RST_SEQ", "RST"], ["SYN", "FIN"], ["PROBE", "ACK"]]
CLASS_OF = {kind: index for index, kinds in enumerate(CLASSES) for kind in kinds}

ORDER_MARK = 0xD0
RTX_MARK = 0xE0
MASK32 = 0xFFFFFFFF
ST_PORTS = ["st_snd_una", "st_snd_nxt", "st_rcv_nxt", "st_loc_mss", "st_rcv_scale", "st_ws_ok",
            "st_rcv_wnd", "st_syn_wnd", "st_ip_sum", "st_tcp_sum"]


def ones_sum(data):
    """Fold the ones'-complement sum of big-endian 16-bit words."""
    if len(data) % 2:
        data = bytes(data) + b"\x00"
    total = 0
    for i in range(0, len(data), 2):
        total += (data[i] << 8) | data[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def checksum(data):
    return ~ones_sum(data) & 0xFFFF


class Session:
    """Header template and session table state of one session."""

    def __init__(self, index, rng):
        self.index = index
        self.remote_mac = bytes([0x02, 0x10, 0x20, 0x30, 0x40 + (index >> 8), index & 0xFF])
        self.local_mac = bytes([0x02, 0xAA, 0xBB, 0xCC, 0xDD, 0xEE])
        self.local_ip = bytes([10, 0, 0, 1])
        self.remote_ip = bytes([10, 1, index >> 8, index & 0xFF])
        self.local_port = 40000 + index
        self.remote_port = 5000 + (index * 7) % 1000
        self.snd_una = rng.getrandbits(32)
        self.snd_nxt = (self.snd_una + 1) & MASK32
        self.rcv_nxt = rng.getrandbits(32)
        self.loc_mss = rng.choice([64, 536, 1460, rng.randint(64, 1460)])
        self.rcv_scale = rng.randint(0, 14)
        self.rcv_wnd = rng.getrandbits(16)
        self.syn_wnd = rng.getrandbits(16)
        self.ws_ok = rng.getrandbits(1)

    def header(self):
        """Return the 56 template bytes with every per-frame field zero."""
        b = bytearray(56)
        b[0:6] = self.remote_mac
        b[6:12] = self.local_mac
        b[12:14] = b"\x08\x00"
        b[14] = 0x45
        b[20:22] = b"\x40\x00"
        b[22] = 64
        b[23] = 6
        b[26:30] = self.local_ip
        b[30:34] = self.remote_ip
        b[34:36] = self.local_port.to_bytes(2, "big")
        b[36:38] = self.remote_port.to_bytes(2, "big")
        return bytes(b)

    def words(self):
        h = self.header()
        return [int.from_bytes(h[4 * j:4 * j + 4], "little") for j in range(14)]

    def ip_sum(self):
        return ones_sum(b"\x45\x00\x40\x00\x40\x06" + self.local_ip + self.remote_ip)

    def tcp_sum(self):
        ports = self.local_port.to_bytes(2, "big") + self.remote_port.to_bytes(2, "big")
        return ones_sum(self.local_ip + self.remote_ip + b"\x00\x06" + ports)

    def snapshot(self):
        return {
            "snd_una": self.snd_una,
            "snd_nxt": self.snd_nxt,
            "rcv_nxt": self.rcv_nxt,
            "rcv_wnd": self.rcv_wnd,
            "syn_wnd": self.syn_wnd,
            "ws_ok": self.ws_ok,
        }

    def entry(self):
        """Return the session table fields that the arbiter reads, by port name."""
        return {
            "st_snd_una": self.snd_una,
            "st_snd_nxt": self.snd_nxt,
            "st_rcv_nxt": self.rcv_nxt,
            "st_loc_mss": self.loc_mss,
            "st_rcv_scale": self.rcv_scale,
            "st_ws_ok": self.ws_ok,
            "st_rcv_wnd": self.rcv_wnd,
            "st_syn_wnd": self.syn_wnd,
            "st_ip_sum": self.ip_sum(),
            "st_tcp_sum": self.tcp_sum(),
        }


def expected_frame(session, kind, state, rst_seq=None):
    """Build a control frame from the template and table state, checksums included."""
    b = bytearray(session.header())
    syn = kind == "SYN"
    b[16:18] = (48 if syn else 40).to_bytes(2, "big")
    b[24:26] = checksum(bytes(b[14:34])).to_bytes(2, "big")
    if syn:
        seq = state["snd_una"]
    elif kind == "RST_SEQ":
        seq = rst_seq
    elif kind in ("FIN", "PROBE"):
        seq = (state["snd_nxt"] - 1) & MASK32
    else:
        seq = state["snd_nxt"]
    ack = 0 if kind in ("SYN", "RST_SEQ") else state["rcv_nxt"]
    window = state["rcv_wnd"] if (state["ws_ok"] and not syn) else state["syn_wnd"]
    b[38:42] = seq.to_bytes(4, "big")
    b[42:46] = ack.to_bytes(4, "big")
    b[46] = 0x70 if syn else 0x50
    b[47] = FLAGS[kind]
    b[48:50] = window.to_bytes(2, "big")
    if syn:
        b.extend(bytes(6))
        b[54:62] = bytes([2, 4, session.loc_mss >> 8, session.loc_mss & 0xFF, 1, 3, 3, session.rcv_scale])
        frame = b[:62]
    else:
        frame = b[:54]
    segment = bytes(frame[34:])
    pseudo = session.local_ip + session.remote_ip + b"\x00\x06" + len(segment).to_bytes(2, "big")
    frame[50:52] = checksum(pseudo + segment).to_bytes(2, "big")
    return bytes(frame)


def check_with_scapy(frame):
    """Let scapy recompute both checksums of a control frame."""
    from scapy.layers.inet import IP, TCP
    from scapy.layers.l2 import Ether

    packet = Ether(frame)
    ip_sum = packet[IP].chksum
    tcp_sum = packet[TCP].chksum
    del packet[IP].chksum
    del packet[TCP].chksum
    rebuilt = Ether(bytes(packet))
    assert rebuilt[IP].chksum == ip_sum, "IPv4 checksum differs from scapy"
    assert rebuilt[TCP].chksum == tcp_sum, "TCP checksum differs from scapy"


class Bench:
    """Drives the arbiter's neighbours and checks everything it sends."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.sw = int(dut.SESSION_WIDTH.value)
        self.count = 1 << self.sw
        self.sessions = [Session(s, self.rng) for s in range(self.count)]
        self.cycle = 0
        self.log = dut._log

        # Stimulus policy
        self.ready_probability = 1.0
        self.grant_probability = 1.0
        self.trigger_probability = 0.0
        self.refuse_probability = 0.0
        self.rtx_probability = 0.0
        self.rtx_poison_probability = 0.0
        self.request_probability = 0.0
        self.reset_probability = 0.0
        self.poke_probability = 0.0
        self.hot_probability = 0.0
        self.nxt_probability = 0.0
        self.nxt_on_order_end = 0.7
        self.force_trigger = False
        self.retry_refused = False
        self.pass_on_turn = False
        self.passed_on_turn = None
        self.order_beats = (2, 30)
        self.rtx_beats = (1, 20)
        self.ctl_queue = []
        self.rx_queue = []
        self.tmr_queue = []
        self.rtx_req_queue = []
        self.reset_queue = []

        # Fake launch and retransmit sources
        self.orders = []
        self.order_id = 0
        self.turns = set()
        self.rtx_frame = None
        self.rtx_index = 0
        self.rtx_id = 0
        self.rtx_user = False
        self.rtx_poisoned = 0
        self.sent_orders = []

        # Observed state of the previous cycle
        self.prev = None
        self.grant_read = None

        # Reference model of requests, picks and builds
        self.pending = {}
        self.pointers = [0, 0, 0]
        self.rst_seqs = {s: [] for s in range(self.count)}
        self.resets = {s: [] for s in range(self.count)}
        self.builds = []
        self.history = {}
        self.deferred = None

        # Line monitor
        self.frame = None
        self.frames = []
        self.control_frames = []
        self.checked_frames = 0
        self.cuts = 0
        self.forwarded = 0
        self.errors = []

        # Acknowledgment reports and order latency
        self.ack_expected = {}
        self.ack_reports = 0
        self.last_end = None
        self.last_end_source = None
        self.order_latency = []

    def error(self, text):
        self.log.error(text)
        self.errors.append(f"cycle {self.cycle}: {text}")

    def idle_inputs(self):
        d = self.dut
        for name in ("s_order_tvalid", "s_order_tlast", "s_order_tuser", "order_wait", "order_checked", "s_rtx_tvalid",
                     "s_rtx_tlast", "s_rtx_tuser", "ctl_req_valid", "rx_req_valid", "rx_req_seq_valid", "reset_valid",
                     "nxt_wr_valid", "m_hdr_rd_grant", "ctl_req_session", "ctl_req_type", "rx_req_session",
                     "rx_req_type", "reset_session", "nxt_wr_session", "tmr_req_valid", "tmr_req_session",
                     "tmr_req_type", "rtx_req_valid", "rtx_req_session", "rtx_req_type"):
            getattr(d, name).value = 0
        d.s_order_tdata.value = 0
        d.s_order_tkeep.value = 0
        d.s_rtx_tdata.value = 0
        d.s_rtx_tkeep.value = 0
        d.rx_req_seq.value = 0
        d.nxt_wr_value.value = 0
        d.m_hdr_rd_data.value = 0
        for port in ST_PORTS:
            getattr(d, port).value = 0
        d.m_axis_tx_tready.value = 0
        d.cfg_bg_cap.value = 1518

    async def start(self, clock=True):
        if clock:
            start_in_reset(self.dut)
        self.idle_inputs()
        self.dut.rst.value = 1
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        self.dut.rst.value = 0

        # Run the first cycle after reset as an ordinary cycle
        self.begin_cycle()
        await FallingEdge(self.dut.clk)
        self.check_quiet("in the first cycle after reset")
        self.end_cycle()

    def check_quiet(self, when):
        d = self.dut
        assert int(d.m_axis_tx_tvalid.value) == 0, f"tvalid high {when}"
        assert int(d.pending.value) == 0, f"pending not clear {when}"
        assert int(d.m_hdr_rd_en.value) == 0, f"header read {when}"

    # Stimulus for one cycle

    def any_session(self):
        """Draw a session, favouring the first few so that events meet on them."""
        if self.rng.random() < self.hot_probability:
            return self.rng.randrange(min(4, self.count))
        return self.rng.randrange(self.count)

    def make_order(self, refused=False):
        self.order_id += 1
        beats = self.rng.randint(*self.order_beats)
        data = [((ORDER_MARK << 24) | ((self.order_id & 0xFFF) << 12) | i) for i in range(beats)]
        keep = self.rng.choice([1, 3, 7, 15])
        return {
            "id": self.order_id,
            "data": data,
            "keep": keep,
            "user": self.rng.random() < 0.2,
            "avail": self.cycle + 3,
            "trigger": self.cycle,
            "refused": refused,
            "index": 0,
            "started": False,
            "session": self.any_session(),
        }

    def trigger(self, refused=False):
        """Accept a trigger in this cycle if launch could."""
        if any(not o["started"] for o in self.orders) or len(self.orders) >= 2:
            return False
        self.orders.append(self.make_order(refused))
        return True

    def begin_cycle(self):
        d = self.dut
        rng = self.rng
        prev = self.prev

        # Advance the sources
        if prev is not None:
            if prev["order_transfer"]:
                head = self.orders[0]
                head["started"] = True
                head["index"] += 1
                if head["index"] == len(head["data"]):
                    self.sent_orders.append(self.orders.pop(0))
                    self.sent_orders = self.sent_orders[-8:]
            if prev["rtx_transfer"]:
                self.rtx_index += 1
                if self.rtx_index == len(self.rtx_frame):
                    self.rtx_frame = None
        # Drop refused orders after their check and note the cycle that follows it
        for order in self.orders:
            if order["refused"] and self.cycle >= order["avail"]:
                self.turns.add(order["avail"])
        self.orders = [o for o in self.orders if not (o["refused"] and self.cycle >= o["avail"])]

        # Commit last cycle's SND.NXT write
        if self.deferred is not None:
            session, value = self.deferred
            self.sessions[session].snd_nxt = value
            self.deferred = None

        # Move the table under the arbiter
        if rng.random() < self.poke_probability:
            s = self.sessions[rng.randrange(self.count)]
            field = rng.choice(["rcv_nxt", "snd_una", "ws_ok", "rcv_wnd", "syn_wnd"])
            if field == "ws_ok":
                s.ws_ok ^= 1
            elif field in ("rcv_wnd", "syn_wnd"):
                setattr(s, field, rng.getrandbits(16))
            else:
                setattr(s, field, (getattr(s, field) + rng.randint(1, 3000)) & MASK32)

        # Trigger orders
        if self.force_trigger:
            assert self.trigger(), "fake launch could not take the trigger"
            self.force_trigger = False
        elif self.retry_refused:
            passing = self.pass_on_turn and self.cycle in self.turns
            if self.trigger(not passing) and passing:
                self.pass_on_turn = False
                self.passed_on_turn = (self.cycle, self.order_id)
        elif rng.random() < self.trigger_probability:
            self.trigger(rng.random() < self.refuse_probability)

        # Count orders as launch does: from the handshake, except a handshake in the cycle after a
        # refusal, and as checked from cycle 3 unless refused
        order_wait = any(not o["started"] and not (o["trigger"] == self.cycle and self.cycle in self.turns)
                         for o in self.orders)
        order_checked = any(not o["started"] and not o["refused"] and self.cycle >= o["avail"]
                            for o in self.orders)
        head = self.orders[0] if self.orders else None
        order_valid = head is not None and not head["refused"] and head["avail"] <= self.cycle
        d.order_wait.value = int(order_wait)
        d.order_checked.value = int(order_checked)
        d.s_order_tvalid.value = int(order_valid)
        if order_valid:
            last = head["index"] == len(head["data"]) - 1
            d.s_order_tdata.value = head["data"][head["index"]]
            d.s_order_tkeep.value = head["keep"] if last else 15
            d.s_order_tlast.value = int(last)
            d.s_order_tuser.value = int(last and head["user"])
        else:
            d.s_order_tdata.value = rng.getrandbits(32)
            d.s_order_tlast.value = rng.getrandbits(1)

        # Offer a retransmitted frame
        offer_on_turn = self.passed_on_turn is not None and self.passed_on_turn[0] == self.cycle
        if self.rtx_frame is None and (offer_on_turn or rng.random() < self.rtx_probability):
            self.rtx_id += 1
            beats = rng.randint(*self.rtx_beats)
            self.rtx_frame = [((RTX_MARK << 24) | ((self.rtx_id & 0xFFF) << 12) | i) for i in range(beats)]
            self.rtx_index = 0
            self.rtx_user = rng.random() < self.rtx_poison_probability
        d.s_rtx_tvalid.value = int(self.rtx_frame is not None)
        if self.rtx_frame is not None:
            last = self.rtx_index == len(self.rtx_frame) - 1
            d.s_rtx_tdata.value = self.rtx_frame[self.rtx_index]
            d.s_rtx_tkeep.value = 15
            d.s_rtx_tlast.value = int(last)
            d.s_rtx_tuser.value = int(last and self.rtx_user)
        else:
            d.s_rtx_tuser.value = rng.getrandbits(1)

        # Random requests
        if rng.random() < self.request_probability:
            kind = rng.choice(["SYN", "SYN", "SYN", "FIN", "FIN", "RST"])
            self.ctl_queue.append((self.any_session(), kind, None))
        if rng.random() < self.request_probability:
            kind = rng.choice(["ACK"] * 6 + ["PROBE", "KEEPALIVE", "RST", "RST_SEQ"])
            seq = rng.getrandbits(32) if kind == "RST_SEQ" else None
            self.rx_queue.append((self.any_session(), kind, seq))
        if rng.random() < self.request_probability:
            kind = rng.choice(["ACK", "ACK", "PROBE", "KEEPALIVE"])
            self.tmr_queue.append((self.any_session(), kind, None))
        if rng.random() < self.request_probability / 2:
            self.rtx_req_queue.append((self.any_session(), rng.choice(["SYN", "FIN"]), None))
        if rng.random() < self.reset_probability:
            self.reset_queue.append(self.any_session())

        ctl = self.ctl_queue.pop(0) if self.ctl_queue else None
        rx = self.rx_queue.pop(0) if self.rx_queue else None
        tmr = self.tmr_queue.pop(0) if self.tmr_queue else None
        rtx_req = self.rtx_req_queue.pop(0) if self.rtx_req_queue else None
        reset = self.reset_queue.pop(0) if self.reset_queue else None
        d.ctl_req_valid.value = int(ctl is not None)
        if ctl is not None:
            d.ctl_req_session.value = ctl[0]
            d.ctl_req_type.value = REQUEST[ctl[1]]
        d.rx_req_valid.value = int(rx is not None)
        d.rx_req_seq_valid.value = int(rx is not None and rx[1] == "RST_SEQ")
        if rx is not None:
            d.rx_req_session.value = rx[0]
            d.rx_req_type.value = REQUEST["RST" if rx[1] == "RST_SEQ" else rx[1]]
            d.rx_req_seq.value = rx[2] if rx[2] is not None else rng.getrandbits(32)
        for port, request in (("tmr", tmr), ("rtx", rtx_req)):
            getattr(d, f"{port}_req_valid").value = int(request is not None)
            if request is not None:
                getattr(d, f"{port}_req_session").value = request[0]
                getattr(d, f"{port}_req_type").value = REQUEST[request[1]]
            else:
                getattr(d, f"{port}_req_session").value = rng.randrange(self.count)
                getattr(d, f"{port}_req_type").value = rng.randrange(8)
        d.reset_valid.value = int(reset is not None)
        if reset is not None:
            d.reset_session.value = reset

        # MAC and header memory
        d.m_axis_tx_tready.value = int(rng.random() < self.ready_probability)
        d.m_hdr_rd_grant.value = int(rng.random() < self.grant_probability)

        # Record inputs and table state
        states = {s.index: s.snapshot() for s in self.sessions}
        self.history[self.cycle] = {
            "ctl": ctl,
            "rx": rx,
            "tmr": tmr,
            "rtx_req": rtx_req,
            "reset": reset,
            "order_wait": order_wait,
            "order_checked": order_checked,
            "order_valid": order_valid,
            "order_head": head["id"] if order_valid else None,
            "states": states,
            "nxt": None,
            "requeue": None,
        }
        self.history.pop(self.cycle - 2000, None)
        self.turns.discard(self.cycle - 2000)

    # Observation of one cycle

    def end_cycle(self):
        d = self.dut
        now = self.history[self.cycle]
        tvalid = int(d.m_axis_tx_tvalid.value)
        tready = int(d.m_axis_tx_tready.value)
        transfer = tvalid and tready
        sample = {
            "tvalid": tvalid,
            "transfer": transfer,
            "tlast": int(d.m_axis_tx_tlast.value),
            "order_transfer": int(d.s_order_tvalid.value) and int(d.s_order_tready.value),
            "rtx_transfer": int(d.s_rtx_tvalid.value) and int(d.s_rtx_tready.value),
            "hdr_en": int(d.m_hdr_rd_en.value),
            "ack_sent": int(d.ack_sent_valid.value),
        }
        hdr_addr = int(d.m_hdr_rd_addr.value)

        # Expect the build's header read
        sample["word0"] = sample["hdr_en"] and (hdr_addr & 15) == 0

        # Answer the header read granted last cycle
        if self.grant_read is not None:
            s, word = self.grant_read
            d.m_hdr_rd_data.value = self.sessions[s].words()[word] if word < 14 else 0
        else:
            d.m_hdr_rd_data.value = self.rng.getrandbits(32)
        self.grant_read = None
        if sample["hdr_en"] and int(d.m_hdr_rd_grant.value):
            self.grant_read = (hdr_addr >> 4, hdr_addr & 15)

        # Show the table entry
        for port, field in self.sessions[int(d.st_rd_session.value)].entry().items():
            getattr(d, port).value = field

        # Write SND.NXT as launch does
        nxt = None
        order_end = sample["order_transfer"] and int(d.s_order_tlast.value)
        if order_end and self.rng.random() < self.nxt_on_order_end:
            session = self.orders[0]["session"]
            nxt = (session, (self.sessions[session].snd_nxt + len(self.orders[0]["data"])) & MASK32)
        elif self.rng.random() < self.nxt_probability:
            session = self.any_session()
            nxt = (session, (self.sessions[session].snd_nxt + self.rng.randint(1, 256)) & MASK32)
        d.nxt_wr_valid.value = int(nxt is not None)
        if nxt is not None:
            d.nxt_wr_session.value = nxt[0]
            d.nxt_wr_value.value = nxt[1]
            self.deferred = nxt
            now["nxt"] = nxt
            now["states"][nxt[0]] = dict(now["states"][nxt[0]], snd_nxt=nxt[1])

        self.monitor_line(sample, now)

        # Run the request model one cycle behind, so a pick is seen by its first read
        if self.prev is not None:
            if sample["word0"] and not self.prev["word0"]:
                self.model_pick(self.cycle - 1, hdr_addr >> 4)
            self.model_inputs(self.cycle - 1)
            self.check_pending(int(d.pending.value))
        self.prev = sample

    def model_pick(self, cycle, session):
        """Predict the pick from the pending requests and the round-robin pointers."""
        for index, kinds in enumerate(CLASSES):
            sessions = sorted({s for (s, k) in self.pending if k in kinds})
            if not sessions:
                continue
            pointer = self.pointers[index]
            upper = [s for s in sessions if s >= pointer]
            chosen = upper[0] if upper else sessions[0]
            kind = next(k for k in kinds if (chosen, k) in self.pending)
            self.pointers[index] = (chosen + 1) % self.count
            del self.pending[(chosen, kind)]

            # A probe acknowledges as well, so it serves a pending ACK of its session
            if kind == "PROBE":
                self.pending.pop((chosen, "ACK"), None)
            if chosen != session:
                self.error(f"pick of session {session} in cycle {cycle}, model expects {kind} of session {chosen}")

            # The sequence register is read after the pick, so a same-cycle RST lands in it
            seqs = [seq for (c, seq) in self.rst_seqs[chosen] if c <= cycle]
            rx = self.history[cycle]["rx"]
            if rx is not None and rx[0] == chosen and rx[1] == "RST_SEQ":
                seqs.append(rx[2])
            self.builds.append({
                "session": chosen,
                "kind": kind,
                "pick": cycle,
                "rst_seq": seqs[-1] if seqs else None,
            })
            return
        self.error(f"header read for session {session} with nothing pending")

    def model_inputs(self, cycle):
        """Apply one cycle's resets and requests to the model."""
        event = self.history[cycle]
        if event["reset"] is not None:
            s = event["reset"]
            self.resets[s].append(cycle)
            for key in [key for key in self.pending if key[0] == s]:
                del self.pending[key]
        for port in ("ctl", "rx", "tmr", "rtx_req"):
            request = event[port]
            if request is None:
                continue
            s, kind, seq = request
            if kind == "KEEPALIVE":
                kind = "PROBE"
            if kind == "RST_SEQ":
                self.rst_seqs[s].append((cycle, seq))
            self.pending[(s, kind)] = True

        # Ask again for a cut SYN
        if event["requeue"] is not None:
            build = event["requeue"]
            if not self.reset_between(build["session"], build["pick"], cycle):
                self.pending[(build["session"], "SYN")] = True

    def check_pending(self, pending):
        for (s, _kind) in self.pending:
            if not (pending >> s) & 1:
                self.error(f"session {s} has a request but pending is low")

    def reset_between(self, session, first, last):
        return any(first <= c <= last for c in self.resets[session])

    def monitor_line(self, sample, now):
        d = self.dut
        tvalid = sample["tvalid"]
        prev = self.prev

        # Match ACK reports to their frames
        expected = self.ack_expected.pop(self.cycle, None)
        if sample["ack_sent"]:
            if expected is None:
                self.error("ack_sent pulse with no acknowledging control frame")
            else:
                session, value = int(d.ack_sent_session.value), int(d.ack_sent_value.value)
                if (session, value) != expected:
                    self.error(f"ack_sent session {session} value {value:#x}, expected {expected[0]} "
                               f"{expected[1]:#x}")
                self.ack_reports += 1
        elif expected is not None:
            self.error(f"no ack_sent pulse for the control frame of session {expected[0]}")

        # No gap inside a frame
        if self.frame is not None and self.frame["beats"] and not tvalid:
            self.error("tvalid gap inside a frame")

        # Never idle under a waiting order
        if now["order_valid"] and not tvalid:
            self.error("order beat offered but the line is idle")

        if tvalid:
            data = int(d.m_axis_tx_tdata.value)
            fresh = prev is None or not prev["tvalid"] or prev["transfer"]
            if self.frame is None:
                self.frame = {"first": self.cycle, "beats": [], "loads": []}
                self.frame["source"] = self.classify(data)
                if self.frame["source"] != "order" and self.cycle - 1 in self.history:
                    if self.history[self.cycle - 1]["order_wait"]:
                        self.error(f"{self.frame['source']} frame started while an order waited")
                if self.frame["source"] == "order" and prev is not None and prev["transfer"] and prev["tlast"]:
                    self.frame["back_to_back"] = True
                if self.frame["source"] == "ctrl":
                    self.frame["build"] = self.match_build(self.cycle)
                if self.frame["source"] == "order":
                    self.note_order_start(data)
            if fresh:
                self.frame["loads"].append(self.cycle)
                cut = int(d.m_axis_tx_tuser.value) and self.frame["source"] == "ctrl"
                if cut and self.frame["build"] is not None and self.frame["build"]["kind"] == "SYN":
                    self.history[self.cycle - 1]["requeue"] = self.frame["build"]
            if sample["transfer"]:
                beat = {
                    "data": data,
                    "keep": int(d.m_axis_tx_tkeep.value),
                    "last": int(d.m_axis_tx_tlast.value),
                    "user": int(d.m_axis_tx_tuser.value),
                    "cycle": self.cycle,
                    "order_wait": now["order_wait"],
                    "order_checked": now["order_checked"],
                }
                if not self.frame["beats"] and self.frame["source"] == "ctrl":
                    self.expect_ack_report(self.frame)
                self.frame["beats"].append(beat)
                if beat["last"]:
                    self.last_end = self.cycle
                    self.last_end_source = self.frame["source"]
                    self.finish_frame(self.frame)
                    self.frame = None

        # Check the order's first beat
        if prev is not None and prev["transfer"] and prev["tlast"] and self.history[self.cycle - 1]["order_wait"]:
            if now["order_valid"] and not (tvalid and self.classify(int(d.m_axis_tx_tdata.value)) == "order"):
                self.error("waiting order did not follow the last beat")

    def expect_ack_report(self, frame):
        """Expect a report in the next cycle when the frame carries the ACK flag."""
        build = frame["build"]
        if build is None or build["kind"] not in ACKNOWLEDGING:
            return
        state = self.history[frame["first"] - 1]["states"][build["session"]]
        self.ack_expected[self.cycle + 1] = (build["session"], state["rcv_nxt"])

    def note_order_start(self, data):
        """Bound an order's first beat by its trigger and the end of the frame it waited for."""
        ident = (data >> 12) & 0xFFF
        order = next((o for o in self.orders if (o["id"] & 0xFFF) == ident), None)
        if order is None:
            return
        behind = self.last_end if self.last_end is not None and self.last_end >= order["trigger"] else None
        bound = order["trigger"] + 3 if behind is None else max(order["trigger"] + 3, behind + 1)
        waited_for = self.last_end_source if behind is not None and bound > order["trigger"] + 3 else None
        self.order_latency.append((self.cycle - order["trigger"], bound - order["trigger"], waited_for))
        if self.cycle > bound:
            self.error(f"order {order['id']} first beat {self.cycle - order['trigger']} cycles after its trigger, "
                       f"bound {bound - order['trigger']}")

    def match_build(self, first):
        """Take the oldest build, skipping those a session reset cancelled before the start."""
        while self.builds:
            build = self.builds.pop(0)
            if build["kind"] not in ("RST", "RST_SEQ") and self.reset_between(build["session"], build["pick"], first - 2):
                continue
            return build
        self.error("control frame started with no build")
        return None

    def classify(self, word):
        if word >> 24 == ORDER_MARK:
            return "order"
        if word >> 24 == RTX_MARK:
            return "rtx"
        return "ctrl"

    def finish_frame(self, frame):
        self.frames.append(frame)
        beats = frame["beats"]
        data = bytearray()
        for beat in beats:
            for lane in range(4):
                if (beat["keep"] >> lane) & 1:
                    data.append((beat["data"] >> (8 * lane)) & 0xFF)
        frame["bytes"] = bytes(data)
        if frame["source"] == "order":
            self.check_order(frame)
        elif frame["source"] == "rtx":
            got = [b["data"] for b in beats]
            if got != self.rtx_frame:
                self.error("retransmit frame changed on the way")

            # A poisoned resend keeps tuser on its last beat, and only there
            users = [b["user"] for b in beats]
            if users != [0] * (len(beats) - 1) + [int(self.rtx_user)]:
                self.error(f"retransmit frame tuser {users}, poisoned {self.rtx_user}")
            self.rtx_poisoned += int(self.rtx_user)
        else:
            self.check_control(frame)

    def check_order(self, frame):
        beats = frame["beats"]
        ident = (beats[0]["data"] >> 12) & 0xFFF
        order = next((o for o in self.sent_orders + self.orders if (o["id"] & 0xFFF) == ident), None)
        if order is None:
            self.error("order frame that no order sent")
            return
        if [b["data"] for b in beats] != order["data"]:
            self.error(f"order {order['id']} beats changed on the way")
        if beats[-1]["user"] != int(order["user"]) or beats[-1]["keep"] != order["keep"]:
            self.error(f"order {order['id']} last beat flags changed")

    def check_control(self, frame):
        beats = frame["beats"]
        data = frame["bytes"]

        build = frame["build"]
        if build is None:
            return
        session = self.sessions[build["session"]]
        if data[0:6] != session.remote_mac[:len(data[0:6])]:
            self.error(f"frame {data[:12].hex()} from cycle {frame['first']} is not for session "
                       f"{build['session']} picked in cycle {build['pick']}")
            return
        if len(data) > 47 and data[47] != FLAGS[build["kind"]]:
            self.error(f"frame flags {data[47]:#x} but {build['kind']} was picked")
            return

        start = frame["first"] - 1
        state = self.history[start]["states"][session.index]
        if self.history[start]["nxt"] is not None and self.history[start]["nxt"][0] == session.index:
            self.forwarded += 1
        expected = expected_frame(session, build["kind"], state, build["rst_seq"])
        self.checked_frames += 1
        self.control_frames.append((build, frame))

        if build["kind"] == "SYN":
            cut_at = None
            for i, beat in enumerate(beats[:-1]):
                if beat["order_checked"] and i + 1 < 15:
                    cut_at = i + 1
                    break
            if cut_at is not None:
                self.cuts += 1
                if len(beats) != cut_at + 1 or not beats[-1]["user"] or not beats[-1]["last"]:
                    self.error(f"SYN not cut at beat {cut_at} after an order arrived")
                prefix = [b["data"] for b in beats[:-1]]
                want = [int.from_bytes(expected[4 * i:4 * i + 4], "little") for i in range(len(prefix))]
                if prefix != want:
                    self.error("cut SYN beats differ from the expected frame")
                return
        if beats[-1]["user"]:
            self.error(f"{build['kind']} frame ended with tuser")
        if data != expected:
            self.error(f"{build['kind']} frame of session {session.index} differs: "
                       f"got {data.hex()} expected {expected.hex()}")

    async def run(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            self.begin_cycle()
            await FallingEdge(self.dut.clk)
            self.end_cycle()

    async def drain(self, limit=20000):
        """Stop new work and wait until every request has left on the line."""
        self.trigger_probability = 0.0
        self.request_probability = 0.0
        self.reset_probability = 0.0
        self.rtx_probability = 0.0
        self.ready_probability = max(self.ready_probability, 0.5)
        for _ in range(limit):
            await self.run(1)
            quiet = (not self.ctl_queue and not self.rx_queue and not self.tmr_queue and not self.rtx_req_queue
                     and not self.orders and self.rtx_frame is None
                     and self.frame is None and int(self.dut.pending.value) == 0)
            if quiet:
                break
        await self.run(40)
        assert int(self.dut.pending.value) == 0, "pending still set after the drain"
        assert not self.pending, f"requests never served: {sorted(self.pending)}"
        assert not self.ack_expected, "acknowledgment report missing at the end"
        left = [b for b in self.builds if b["kind"] in ("RST", "RST_SEQ")
                or not self.resets[b["session"]] or self.resets[b["session"]][-1] < b["pick"]]
        self.builds = []
        assert not left, f"builds never sent: {left}"

    def finish(self):
        assert not self.errors, "\n".join(self.errors[:10])


async def setup(dut, seed):
    bench = Bench(dut, seed)
    await bench.start()
    return bench


# Fail a test that runs past 100,000 cycles
WATCHDOG = {"timeout_time": 100_000 * 3103, "timeout_unit": "ps"}


@cocotb.test(**WATCHDOG)
async def test_reset_quiet(dut):
    """Outputs stay quiet through reset and the first cycle after it."""
    bench = Bench(dut, 1)
    bench.ctl_queue.append((0, "SYN", None))
    await bench.start()
    assert int(dut.pending.value) == 0, "request took effect in its own cycle"
    await bench.run(1)
    assert int(dut.pending.value) == 1, "request in the first cycle after reset was lost"
    await bench.drain()
    assert bench.checked_frames == 1
    bench.finish()
    dut._log.info("reset and first-cycle request passed")


@cocotb.test(**WATCHDOG)
async def test_control_frames(dut):
    """Every control frame kind, byte for byte, checked by scapy as well."""
    bench = await setup(dut, 2)
    bench.grant_probability = 0.5
    session = bench.count - 1
    for kind, port in [("SYN", "ctl"), ("ACK", "rx"), ("FIN", "ctl"), ("RST", "ctl"), ("RST_SEQ", "rx"),
                       ("PROBE", "rx"), ("KEEPALIVE", "ctl")]:
        seq = 0x89ABCDEF if kind == "RST_SEQ" else None
        queue = bench.ctl_queue if port == "ctl" else bench.rx_queue
        queue.append((session, kind, seq))
        bench.sessions[session].ws_ok ^= 1
        await bench.run(100)
        dut._log.info(f"{kind} request sent, {bench.checked_frames} frames checked")
    await bench.drain()
    assert bench.checked_frames == 7, f"{bench.checked_frames} control frames"
    assert bench.ack_reports == 5, f"{bench.ack_reports} acknowledgment reports for 5 acknowledging frames"
    for build, frame in bench.control_frames:
        check_with_scapy(frame["bytes"])
        if build["kind"] == "RST_SEQ":
            assert frame["bytes"][38:42] == bytes.fromhex("89ABCDEF"), "RST lost its sequence number"
    bench.finish()


@cocotb.test(**WATCHDOG)
async def test_priority_round_robin(dut):
    """Queued requests leave RST first, then SYN and FIN, then ACK, round-robin within each."""
    bench = await setup(dut, 3)
    count = bench.count
    bench.ready_probability = 0.0
    bench.rx_queue.append((0, "ACK", None))
    await bench.run(40)
    bench.ctl_queue.append((0, "FIN", None))
    await bench.run(40)
    dut._log.info("an ACK holds the line and a FIN the builder, queueing the rest")
    for s in [count - 1, 1, 0]:
        bench.rx_queue.append((s, "ACK", None))
    bench.rx_queue.append((0, "ACK", None))
    bench.ctl_queue.append((2 % count, "RST", None))
    bench.rx_queue.append((0, "RST_SEQ", 0x11112222))
    bench.ctl_queue.append((0, "RST", None))
    bench.ctl_queue.append((1, "FIN", None))
    bench.ctl_queue.append((count - 1, "SYN", None))
    bench.ctl_queue.append((1, "SYN", None))
    await bench.run(20)
    bench.ready_probability = 1.0
    await bench.drain()
    order = [(b["kind"], b["session"]) for b, _ in bench.control_frames]
    wanted = [("ACK", 0), ("FIN", 0), ("RST_SEQ", 0)]
    rst_sessions = sorted({0, 2 % count})
    rest = [s for s in rst_sessions if s > 0] + [0]
    wanted += [("RST", s) for s in rest]
    wanted += [("SYN", 1), ("SYN", count - 1), ("FIN", 1)]
    wanted += [("ACK", s) for s in sorted({count - 1, 1, 0}) if s >= 1] + [("ACK", 0)]
    dut._log.info(f"frames left in order {order}")
    assert order == wanted, f"order {order}, expected {wanted}"
    bench.finish()


@cocotb.test(**WATCHDOG)
async def test_syn_cut(dut):
    """An order that passes its check during a SYN cuts it at the next beat and the SYN is sent again."""
    bench = await setup(dut, 4)
    bench.ctl_queue.append((1 % bench.count, "SYN", None))
    while not (bench.frame is not None and len(bench.frame["beats"]) >= 5):
        await bench.run(1)
    bench.force_trigger = True
    trigger_cycle = bench.cycle + 1
    dut._log.info(f"order triggered in cycle {trigger_cycle} during the SYN")
    await bench.drain()
    kinds = [(f["source"], len(f["beats"]), f["beats"][-1]["user"]) for f in bench.frames]
    dut._log.info(f"frames on the line {kinds}")
    assert bench.cuts == 1, "SYN was not cut"
    assert kinds[0][0] == "ctrl" and kinds[0][2] == 1
    follow = max(trigger_cycle + 3, bench.frames[0]["beats"][-1]["cycle"] + 1)
    assert kinds[1][0] == "order" and bench.frames[1]["first"] == follow, "order did not follow the cut"
    assert kinds[2] == ("ctrl", 16, 0), "SYN was not sent again whole"
    bench.finish()


@cocotb.test(**WATCHDOG)
async def test_refused_retries(dut):
    """Triggers refused at the port rate let background frames start in the cycle after each refusal."""
    bench = await setup(dut, 13)
    count = bench.count
    bench.retry_refused = True
    await bench.run(12)

    # Queue a SYN, an ACK per session and a resend behind the retries
    bench.ctl_queue.append((1 % count, "SYN", None))
    for s in range(count):
        bench.rx_queue.append((s, "ACK", None))
    bench.rtx_beats = (15, 15)
    bench.rtx_probability = 1.0
    await bench.run(1)
    bench.rtx_probability = 0.0
    limit = bench.cycle + 20 * (count + 2) + 200
    while (bench.pending or bench.rx_queue or bench.ctl_queue or bench.rtx_frame is not None or bench.frame
           or int(dut.pending.value)):
        assert bench.cycle < limit, f"background frames stalled under refused retries: {sorted(bench.pending)}"
        await bench.run(1)
    background = [f for f in bench.frames if f["source"] != "order"]
    refusals = bench.order_id
    dut._log.info(f"{len(background)} background frames under {refusals} refused triggers in {bench.cycle} cycles")
    assert len(background) == count + 2, f"{len(background)} background frames for {count + 2} requests"
    assert bench.cuts == 0, "a refused trigger cut the SYN"
    syn = [f for b, f in bench.control_frames if b["kind"] == "SYN"]
    assert len(syn) == 1 and len(syn[0]["beats"]) == 16, "SYN not sent whole"
    late = [f["first"] for f in background if f["first"] - 1 not in bench.turns]
    assert not late, f"background frames started outside the cycle after a refusal: {late}"
    assert refusals * 3 >= bench.cycle - 12, "triggers were not retried at the port rate"

    # Pass a trigger in a cycle after a refusal, as a resend becomes ready
    bench.pass_on_turn = True
    while bench.pass_on_turn or bench.orders and not bench.orders[0]["refused"]:
        await bench.run(1)
    bench.retry_refused = False
    await bench.drain()
    turn, ident = bench.passed_on_turn
    order = next(f for f in bench.frames if f["source"] == "order")
    resend = bench.frames[-2]
    assert resend["source"] == "rtx" and resend["first"] == turn + 1, "resend did not start in the turn"
    latency = order["first"] - turn
    capped = 15
    dut._log.info(f"order passed in the cycle after a refusal, first beat after {latency} cycles behind "
                  f"a {len(resend['beats'])}-beat resend")
    assert order["first"] == resend["beats"][-1]["cycle"] + 1, "order did not follow the resend"
    assert latency <= capped + 3, f"order latency {latency} above one capped frame plus 3"
    bench.finish()


@cocotb.test(**WATCHDOG)
async def test_order_timing(dut):
    """Orders start 3 cycles after the trigger on an idle line and right behind a control frame."""
    bench = await setup(dut, 5)
    bench.force_trigger = True
    trigger_cycle = bench.cycle + 1
    await bench.run(6)
    first = bench.frames[0]["first"] if bench.frames else bench.frame["first"]
    assert first == trigger_cycle + 3, f"first beat in cycle {first - trigger_cycle} after the trigger"
    dut._log.info("idle-line order latency is 3 cycles")
    await bench.drain()

    # Hold an ACK, then trigger
    bench.ready_probability = 0.0
    bench.rx_queue.append((0, "ACK", None))
    await bench.run(40)
    bench.force_trigger = True
    await bench.run(1)
    bench.ready_probability = 1.0
    await bench.drain()
    assert bench.frames[-1]["source"] == "order" and bench.frames[-1].get("back_to_back")
    dut._log.info("order followed the control frame's last beat")
    bench.finish()


@cocotb.test(**WATCHDOG)
async def test_seq_forwarding(dut):
    """An ACK that starts as an order ends carries the SND.NXT written in that cycle."""
    bench = await setup(dut, 6)
    session = 0
    bench.order_beats = (40, 40)
    bench.nxt_on_order_end = 1.0
    bench.force_trigger = True
    await bench.run(1)
    bench.orders[0]["session"] = session
    await bench.run(3)
    bench.rx_queue.append((session, "ACK", None))
    before = bench.sessions[session].snd_nxt
    await bench.drain()
    build, frame = bench.control_frames[-1]
    seq = int.from_bytes(frame["bytes"][38:42], "big")
    assert seq != before, "ACK carries SND.NXT from before the order"
    assert frame["first"] == bench.frames[0]["beats"][-1]["cycle"] + 1, "ACK did not start at the order's end"
    assert bench.forwarded >= 1, "no same-cycle write met the start"
    dut._log.info(f"ACK sequence {seq:#x} took the write made in its start cycle")
    bench.finish()


@cocotb.test(**WATCHDOG)
async def test_control_throughput(dut):
    """Back-to-back ACKs for every session, to measure the control frame rate."""
    bench = await setup(dut, 10)
    for s in range(bench.count):
        bench.rx_queue.append((s, "ACK", None))
    await bench.drain()
    starts = [f["first"] for f in bench.frames]
    assert len(starts) == bench.count, f"{len(starts)} frames for {bench.count} requests"
    gaps = [b - a for a, b in zip(starts[1:], starts[2:])]
    dut._log.info(f"{len(starts)} ACK frames, start to start {min(gaps)} to {max(gaps)} cycles")
    assert max(gaps) <= 18, "next header is not read while a frame is sent"
    bench.finish()


@cocotb.test(**WATCHDOG)
async def test_random_traffic(dut):
    """Random requests, orders, retransmissions, grants, backpressure and session resets."""
    bench = await setup(dut, int(os.environ.get("ARB_SEED", "7")))
    bench.ready_probability = 0.8
    bench.grant_probability = 0.6
    bench.trigger_probability = 0.03
    bench.refuse_probability = 0.2
    bench.rtx_probability = 0.05
    bench.rtx_poison_probability = 0.3
    bench.request_probability = 0.012
    bench.reset_probability = 0.005
    bench.poke_probability = 0.2
    bench.nxt_probability = 0.05
    bench.hot_probability = 0.5
    for block in range(8):
        # Tighten backpressure and grants
        if block == 4:
            bench.ready_probability = 0.4
            bench.grant_probability = 0.3
        await bench.run(1500)
        dut._log.info(f"block {block}: {len(bench.frames)} frames, {bench.checked_frames} control, "
                      f"{bench.cuts} SYN cuts, {bench.forwarded} forwarded starts")
        assert not bench.errors, "\n".join(bench.errors[:10])
    await bench.drain()
    kinds = {}
    for build, _frame in bench.control_frames:
        kinds[build["kind"]] = kinds.get(build["kind"], 0) + 1
    dut._log.info(f"control frames by kind {kinds}, {bench.cuts} SYN cuts")
    assert bench.checked_frames > 100
    assert bench.ack_reports > 50, f"only {bench.ack_reports} acknowledgment reports"
    assert kinds.get("PROBE", 0) > 5, "too few probes"
    assert any(f["source"] == "rtx" for f in bench.frames)
    assert bench.rtx_poisoned > 3, f"only {bench.rtx_poisoned} poisoned retransmit frames"
    assert sum(1 for f in bench.frames if f["source"] == "order") > 50
    bench.finish()


@cocotb.test(**WATCHDOG)
async def test_reset_in_traffic(dut):
    """A reset in mid-frame drops tvalid and every pending request, and work resumes at once."""
    bench = await setup(dut, 8)
    bench.ready_probability = 0.7
    bench.request_probability = 0.3
    bench.trigger_probability = 0.02
    await bench.run(300)
    while bench.frame is None or not bench.frame["beats"]:
        await bench.run(1)
    dut._log.info(f"reset in cycle {bench.cycle} inside a {bench.frame['source']} frame")
    bench.idle_inputs()
    dut.rst.value = 1
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.m_axis_tx_tvalid.value) == 0, "tvalid held in reset"
    bench = Bench(dut, 9)
    bench.ctl_queue.append((0, "FIN", None))
    await bench.start(clock=False)
    await bench.run(1)
    assert int(dut.pending.value) == 1, "request after reset was lost"
    await bench.drain()
    assert bench.checked_frames == 1
    bench.finish()


async def hold_line(bench):
    """Stall the MAC under an ACK of session 0 and park a FIN of session 0 in the builder."""
    bench.ready_probability = 0.0
    bench.rx_queue.append((0, "ACK", None))
    await bench.run(40)
    bench.ctl_queue.append((0, "FIN", None))
    await bench.run(40)


@cocotb.test(**WATCHDOG)
async def test_four_sources(dut):
    """Requests from control, parser, timer wheel and retransmit builder in one cycle merge and leave in class order."""
    bench = await setup(dut, 11)
    s = [i % bench.count for i in range(4)]
    await hold_line(bench)

    # Request every source twice
    bench.ctl_queue += [(s[2], "RST", None), (s[1], "FIN", None)]
    bench.rx_queue += [(s[0], "ACK", None), (s[1], "ACK", None)]
    bench.tmr_queue += [(s[1], "PROBE", None), (s[3], "ACK", None)]
    bench.rtx_req_queue += [(s[3], "SYN", None), (s[0], "FIN", None)]
    await bench.run(1)
    both = [bench.history[bench.cycle][port] is not None for port in ("ctl", "rx", "tmr", "rtx_req")]
    assert all(both), "the four sources did not request in one cycle"
    await bench.run(20)
    bench.ready_probability = 1.0
    await bench.drain()
    order = [(b["kind"], b["session"]) for b, _ in bench.control_frames]
    dut._log.info(f"frames left in order {order}")
    wanted = [("ACK", s[0]), ("FIN", s[0]), ("RST", s[2]), ("FIN", s[1]), ("SYN", s[3]), ("FIN", s[0]),
              ("PROBE", s[1]), ("ACK", s[3]), ("ACK", s[0])]
    assert order == wanted, f"order {order}, expected {wanted}"
    bench.finish()


@cocotb.test(**WATCHDOG)
async def test_probe_and_ack(dut):
    """A probe serves a pending ACK of its session, but an ACK never replaces a probe."""
    bench = await setup(dut, 12)
    session = bench.count - 1

    # Merge a pending ACK and probe
    await hold_line(bench)
    bench.tmr_queue += [(session, "ACK", None), (session, "KEEPALIVE", None)]
    bench.rx_queue.append((session, "ACK", None))
    await bench.run(10)
    bench.ready_probability = 1.0
    await bench.drain()
    kinds = [(b["kind"], b["session"]) for b, _ in bench.control_frames]
    dut._log.info(f"ACK then keepalive pending: {kinds}")
    assert kinds == [("ACK", 0), ("FIN", 0), ("PROBE", session)], kinds

    # Keep the probe behind a built ACK
    bench.control_frames = []
    bench.grant_probability = 0.0
    bench.tmr_queue.append((session, "ACK", None))
    await bench.run(6)
    bench.tmr_queue.append((session, "PROBE", None))
    await bench.run(6)
    bench.grant_probability = 1.0
    await bench.drain()
    kinds = [b["kind"] for b, _ in bench.control_frames]
    dut._log.info(f"probe behind an ACK in the builder: {kinds}")
    assert kinds == ["ACK", "PROBE"], kinds

    # Send both behind a built probe
    bench.control_frames = []
    bench.grant_probability = 0.0
    bench.tmr_queue.append((session, "PROBE", None))
    await bench.run(6)
    bench.rx_queue.append((session, "ACK", None))
    await bench.run(6)
    bench.grant_probability = 1.0
    await bench.drain()
    kinds = [b["kind"] for b, _ in bench.control_frames]
    dut._log.info(f"ACK behind a probe in the builder: {kinds}")
    assert kinds == ["PROBE", "ACK"], kinds
    assert bench.ack_reports == 7
    bench.finish()


@cocotb.test(**WATCHDOG)
async def test_probe_forwarding(dut):
    """A probe that starts as an order ends sits one below the SND.NXT written in that cycle."""
    bench = await setup(dut, 13)
    session = 0
    bench.order_beats = (40, 40)
    bench.nxt_on_order_end = 1.0
    bench.force_trigger = True
    await bench.run(1)
    bench.orders[0]["session"] = session
    await bench.run(3)
    bench.tmr_queue.append((session, "PROBE", None))
    before = bench.sessions[session].snd_nxt
    await bench.drain()
    build, frame = bench.control_frames[-1]
    assert build["kind"] == "PROBE"
    seq = int.from_bytes(frame["bytes"][38:42], "big")
    after = bench.sessions[session].snd_nxt
    assert after != before, "the order did not move SND.NXT"
    assert seq == (after - 1) & MASK32, f"probe sequence {seq:#x}, SND.NXT {after:#x}"
    assert frame["first"] == bench.frames[0]["beats"][-1]["cycle"] + 1, "probe did not start at the order's end"
    assert bench.forwarded >= 1, "no same-cycle write met the start"
    check_with_scapy(frame["bytes"])
    dut._log.info(f"probe sequence {seq:#x} took the write made in its start cycle")
    bench.finish()


@cocotb.test(**WATCHDOG)
async def test_saturating_retransmission(dut):
    """Orders behind retransmitted frames start within the rest of that frame plus 3 cycles."""
    bench = await setup(dut, 14)
    bench.rtx_probability = 1.0
    bench.trigger_probability = 0.03
    bench.request_probability = 0.01
    bench.poke_probability = 0.1
    bench.nxt_probability = 0.02
    for block, (ready, beats) in enumerate([(1.0, (16, 16)), (0.6, (16, 16)), (0.8, (16, 380))]):
        bench.ready_probability = ready
        bench.rtx_beats = beats
        await bench.run(4000)
        behind = [entry for entry in bench.order_latency if entry[2] == "rtx"]
        worst = max((entry[0] - entry[1] for entry in bench.order_latency), default=0)
        dut._log.info(f"block {block}: {len(bench.order_latency)} orders, {len(behind)} behind a retransmitted "
                      f"frame, worst first beat {worst} cycles against the bound")
        assert not bench.errors, "\n".join(bench.errors[:10])
    await bench.drain()
    rtx = sum(1 for f in bench.frames if f["source"] == "rtx")
    behind_rtx = sum(1 for entry in bench.order_latency if entry[2] == "rtx")
    dut._log.info(f"{rtx} retransmitted frames, {behind_rtx} orders waited for one")
    assert rtx > 50 and behind_rtx > 30
    bench.finish()


@cocotb.test(**WATCHDOG)
async def test_reset_in_retransmission(dut):
    """A reset inside a retransmitted frame drops the line at once, and every source works after it."""
    bench = await setup(dut, 15)
    bench.rtx_probability = 1.0
    bench.rtx_beats = (30, 30)
    bench.ready_probability = 0.8
    bench.request_probability = 0.2
    while bench.frame is None or bench.frame["source"] != "rtx" or len(bench.frame["beats"]) < 5:
        await bench.run(1)
    dut._log.info(f"reset in cycle {bench.cycle} at beat {len(bench.frame['beats'])} of a retransmitted frame")
    bench.idle_inputs()
    dut.s_rtx_tvalid.value = 1
    dut.m_axis_tx_tready.value = 1
    dut.rst.value = 1
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert int(dut.m_axis_tx_tvalid.value) == 0, "tvalid held in reset"
    assert int(dut.s_rtx_tready.value) == 0, "retransmit stream taken in reset"
    bench = Bench(dut, 16)
    bench.tmr_queue.append((0, "PROBE", None))
    bench.rtx_req_queue.append((1 % bench.count, "FIN", None))
    await bench.start(clock=False)
    await bench.run(1)
    assert int(dut.pending.value) != 0, "requests after reset were lost"
    bench.rtx_probability = 1.0
    bench.rtx_beats = (5, 5)
    await bench.run(200)
    await bench.drain()
    kinds = sorted(b["kind"] for b, _ in bench.control_frames)
    assert kinds == ["FIN", "PROBE"], kinds
    assert any(f["source"] == "rtx" for f in bench.frames), "no retransmitted frame after reset"
    bench.finish()


@cocotb.test(**WATCHDOG)
async def test_reset_at_pick(dut):
    """A session reset in the cycle its request is picked drops the frame but keeps the session pending meanwhile."""
    bench = await setup(dut, 17)
    for delay, kind in [(1, "PROBE"), (1, "ACK"), (1, "FIN"), (2, "SYN"), (3, "ACK")]:
        session = bench.rng.randrange(bench.count)
        port = bench.tmr_queue if kind in ("PROBE", "ACK") else bench.rtx_req_queue
        port.append((session, kind, None))
        await bench.run(1)
        for _ in range(delay - 1):
            await bench.run(1)
        bench.reset_queue.append(session)
        await bench.run(1)
        await bench.run(1)
        building = (int(dut.pending.value) >> session) & 1
        dut._log.info(f"{kind} of session {session} reset {delay} cycles after its request, pending {building}")
        assert building, "session not pending while its cancelled build runs"
        await bench.drain()
    assert not bench.control_frames, f"cancelled frames were sent: {[b['kind'] for b, _ in bench.control_frames]}"
    bench.finish()


BUILDS = {"small": 2, "large": 6}


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_tx_arbiter_runner(build):
    from sim import DV, RTL, run

    run(
        top="coa_tx_arbiter",
        sources=[RTL / "coa_tx_arbiter.v", RTL / "coa_tx_ctrl_frame.v", DV / "checkers" / "coa_tx_arbiter_checker.sv"],
        test_module="test_tx_arbiter",
        build_name=f"arb/tx_arbiter_{build}",
        parameters={"SESSION_WIDTH": BUILDS[build]},
    )
