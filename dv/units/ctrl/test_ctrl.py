# Control unit tests

import itertools
import logging
import random
import struct
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv"))

from clock_reset import start_in_reset  # noqa: E402

OKAY = 0
SLVERR = 2

# Register map
ID = 0x000000
BUILD = 0x000004
LOCAL_MAC_LO = 0x000010
LOCAL_MAC_HI = 0x000014
LOCAL_IP = 0x000018
BG_CAP = 0x000020
FIELD_DROPS = 0x0000C0
DECISION_DROPS = 0x0000C4
OPEN_REMOTE_MAC_LO = 0x000100
OPEN_REMOTE_MAC_HI = 0x000104
OPEN_REMOTE_IP = 0x000108
OPEN_PORTS = 0x00010C
OPEN_MSS = 0x000110
OPEN_RCV_WINDOW = 0x000114
OPEN_RCV_SCALE = 0x000118
OPEN_ISN = 0x00011C
COMMAND = 0x000140
COMMAND_STATUS = 0x000144
SESSION_BASE = 0x010000
DESC_BASE = 0x040000
TEMPLATE_BASE = 0x100000
RING_BASE = 0x180000

# Read-write global registers and their field masks
RW_MASKS = {
    LOCAL_MAC_LO: 0xFFFFFFFF,
    LOCAL_MAC_HI: 0x0000FFFF,
    LOCAL_IP: 0xFFFFFFFF,
    OPEN_REMOTE_MAC_LO: 0xFFFFFFFF,
    OPEN_REMOTE_MAC_HI: 0x0000FFFF,
    OPEN_REMOTE_IP: 0xFFFFFFFF,
    OPEN_PORTS: 0xFFFFFFFF,
    OPEN_MSS: 0x000007FF,
    OPEN_RCV_WINDOW: 0x3FFFFFFF,
    OPEN_RCV_SCALE: 0x0000000F,
    OPEN_ISN: 0xFFFFFFFF,
}

# Timer registers: mask and reset value
TICK_INCREMENT = 0x000024
TICK_MODULUS = 0x000028
RTO_MIN = 0x00002C
RTO_MAX = 0x000030
RTO_INITIAL = 0x000034
RETRY_LIMIT = 0x000038
DELACK_TIME = 0x00003C
KEEPALIVE_IDLE = 0x000040
KEEPALIVE_INTERVAL = 0x000044
KEEPALIVE_COUNT = 0x000048
TIME_WAIT_TIME = 0x00004C
TIME_NOW = 0x000050
TIMER_REGISTERS = {
    TICK_INCREMENT: (0xFFFF, 64, "cfg_tick_increment"),
    TICK_MODULUS: (0xFFFF, 20625, "cfg_tick_modulus"),
    RTO_MIN: (0xFFFFF, 1000, "cfg_rto_min"),
    RTO_MAX: (0xFFFFF, 1000000, "cfg_rto_max"),
    RTO_INITIAL: (0xFFFFF, 1000000, "cfg_rto_initial"),
    RETRY_LIMIT: (0xFF, 8, "cfg_retry_limit"),
    DELACK_TIME: (0xFFFF, 200, "cfg_delack_time"),
    KEEPALIVE_IDLE: (0x7FFFFFFF, 0, "cfg_keepalive_idle"),
    KEEPALIVE_INTERVAL: (0x7FFFFFFF, 1000000, "cfg_keepalive_interval"),
    KEEPALIVE_COUNT: (0xFF, 5, "cfg_keepalive_count"),
    TIME_WAIT_TIME: (0x7FFFFFFF, 1000000, "cfg_time_wait"),
}
RTO_REGISTERS = [RTO_MIN, RTO_MAX, RTO_INITIAL]

# Error status, interrupt and drop counters
ERROR_STATUS = 0x000080
ERROR_ENABLE = 0x000084
EVENT_ENABLE = 0x000088
IRQ_STATUS = 0x00008C
EVENT_SESSIONS_LO = 0x000090
EVENT_SESSIONS_HI = 0x000094
DROP_COUNT = 0x0000C8
COUNTER_BASE = 0x020000
RW_MASKS[ERROR_ENABLE] = 0x3F
RW_MASKS[EVENT_ENABLE] = 0x1F

ID_VALUE = 0x434F4131
BG_CAP_RESET = 1518

# States, events and command results
CLOSED, SYN_SENT, ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2 = 0, 1, 2, 3, 4
CLOSING, TIME_WAIT, CLOSE_WAIT, LAST_ACK = 5, 6, 7, 8
ALL_STATES = list(range(9))
EVENT_SYN_ACK, EVENT_FIN, EVENT_RST, EVENT_FIN_ACKED = 1, 2, 3, 4
REQUEST_SYN, REQUEST_RST = 1, 3
RESULT_DONE, RESULT_NOT_CLOSED, RESULT_NOT_OPEN, RESULT_BAD_PARAMETER, RESULT_UNSUPPORTED = 0, 1, 2, 3, 4
RESULT_WRONG_STATE = 5


# Entry fields with their widths
ENTRY_LAYOUT = [
    ("snd_una", 32),
    ("snd_nxt", 32),
    ("re", 32),
    ("snd_wnd", 32),
    ("wl1", 32),
    ("wl2", 32),
    ("rcv_nxt", 32),
    ("credit", 14),
    ("dup", 2),
    ("eff_mss", 11),
    ("loc_mss", 11),
    ("peer_scale", 4),
    ("rcv_scale", 4),
    ("ws_ok", 1),
    ("fin_sent", 1),
    ("rcv_wnd", 16),
    ("syn_wnd", 16),
    ("ip_sum", 16),
    ("tcp_sum", 16),
    ("state", 4),
    ("closing", 1),
]
WIDTH = dict(ENTRY_LAYOUT)

# Session table fields that control reads, each on port st_<field>
READ_FIELDS = ["state", "closing", "snd_una", "snd_nxt", "re", "rcv_nxt", "ws_ok", "peer_scale",
               "eff_mss", "credit"]


def empty_entry():
    return {name: 0 for name, _ in ENTRY_LAYOUT}


def show_entry(dut, entry):
    """Drive the session table read port with the fields of one entry."""
    for name in READ_FIELDS:
        getattr(dut, f"st_{name}").value = entry[name] & ((1 << WIDTH[name]) - 1)


def next_state(state, event):
    """Connection state after a parser event, from the connection state table."""
    table = {
        (SYN_SENT, EVENT_SYN_ACK): ESTABLISHED,
        (ESTABLISHED, EVENT_FIN): CLOSE_WAIT,
        (FIN_WAIT_1, EVENT_FIN): CLOSING,
        (FIN_WAIT_2, EVENT_FIN): TIME_WAIT,
        (FIN_WAIT_1, EVENT_FIN_ACKED): FIN_WAIT_2,
        (CLOSING, EVENT_FIN_ACKED): TIME_WAIT,
        (LAST_ACK, EVENT_FIN_ACKED): CLOSED,
    }
    if event == EVENT_RST and state != CLOSED:
        return CLOSED
    return table.get((state, event), state)


def ones_complement_sum(data):
    """Fold the big-endian 16-bit words of data into a ones'-complement sum."""
    total = 0
    for index in range(0, len(data), 2):
        total += (data[index] << 8) | data[index + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def header_frame(local_mac, remote_mac, local_ip, remote_ip, local_port, remote_port):
    """Build the 56 bytes of header words 0 to 13 with every per-frame field zero."""
    ethernet = remote_mac.to_bytes(6, "big") + local_mac.to_bytes(6, "big") + b"\x08\x00"
    ipv4 = struct.pack("!BBHHHBBH4s4s", 0x45, 0, 0, 0, 0x4000, 64, 6, 0,
                       local_ip.to_bytes(4, "big"), remote_ip.to_bytes(4, "big"))
    tcp = struct.pack("!HHIIBBHHH", local_port, remote_port, 0, 0, 0, 0, 0, 0, 0)
    frame = ethernet + ipv4 + tcp + bytes(2)
    assert len(frame) == 56
    return frame


def expected_open(config):
    """Expected session table init, lookup key and header words of an open."""
    frame = header_frame(config["local_mac"], config["remote_mac"], config["local_ip"],
                         config["remote_ip"], config["local_port"], config["remote_port"])
    ipv4 = frame[14:34]
    # Leave out total length, ID and checksum
    ip_sum = ones_complement_sum(ipv4[0:2] + ipv4[6:10] + ipv4[12:20])
    pseudo = frame[26:34] + b"\x00\x06" + frame[34:38]
    tcp_sum = ones_complement_sum(pseudo)
    window = config["window"]
    words = [int.from_bytes(frame[4 * index:4 * index + 4], "little") for index in range(14)]
    return {
        "isn": config["isn"],
        "loc_mss": config["mss"],
        "rcv_scale": config["scale"],
        "rcv_wnd": min(window >> config["scale"], 65535),
        "syn_wnd": min(window, 65535),
        "ip_sum": ip_sum,
        "tcp_sum": tcp_sum,
        "cam": (config["remote_ip"], config["remote_port"], config["local_port"]),
        "words": words,
    }


# Inputs driven by the stimulus list, idle at zero
SOURCE_PORTS = ["result_valid", "result_code", "result_session", "result_length", "result_order_forced",
                "seg_valid",
                "seg_session", "seg_dup", "seg_delivered", "rtx_sent_valid", "rtx_sent_session",
                "rtx_fast_valid", "rtx_fast_session", "rto_valid", "rto_session", "expire_valid",
                "expire_session", "expire_code", "drop_valid", "drop_reason", "drop_session_valid",
                "drop_session"]


class Harness:
    """Models of the session table, template store, rings and launch around coa_ctrl."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.session_width = int(dut.SESSION_WIDTH.value)
        self.template_width = int(dut.TEMPLATE_WIDTH.value)
        self.ring_width = int(dut.RING_WIDTH.value)
        self.sessions = 1 << self.session_width
        self.templates = 1 << self.template_width
        self.cycle = 0
        self.table = [empty_entry() for _ in range(self.sessions)]
        self.state_writes = []
        self.init_writes = []
        self.cam_writes = []
        self.resets = []
        self.requests = []
        self.header_writes = []
        self.tpl_requests = []
        self.ring_requests = []
        self.tpl_memory = {}
        self.tpl_errors = set()
        self.pending = set()
        self.inflight = [None, None]
        self.offered = None
        self.field_drops = 0
        self.decision_drops = 0
        self.hdr_ready_chance = 1.0
        self.tpl_ready_chance = 1.0
        self.ring_ready_chance = 1.0
        self.max_delay = 4
        self.tpl_responses = []
        self.ring_responses = []
        self.events = []
        self.drop_pulses = []
        self.in_reset = False
        self.axil = None
        self.fin_requests = []
        self.fin_ready_chance = 1.0
        self.fin_delay = 4
        self.fin_held = None
        self.fin_dones = []
        self.stimulus = []
        self.applied = []
        self.plan = {}
        self.windows = []
        self.request_hold = 0
        self.checks = []

    def drive_idle(self):
        dut = self.dut
        for name in ["s_axil_awvalid", "s_axil_wvalid", "s_axil_bready", "s_axil_arvalid",
                     "s_axil_rready", "s_axil_awaddr", "s_axil_wdata", "s_axil_araddr",
                     "ev_valid", "ev_session", "ev_code", "drop_valid", "drop_reason",
                     "seg_valid", "seg_session", "seg_dup", "seg_delivered", "rtx_sent_valid",
                     "rtx_sent_session", "rtx_fast_valid", "rtx_fast_session", "rto_valid",
                     "rto_session", "expire_valid", "expire_session", "expire_code",
                     "result_length", "result_order_forced", "time_now",
                     "drop_session_valid", "drop_session", "m_fin_req_ready", "fin_done_valid",
                     "fin_done_session", "inflight_valid", "inflight_session", "rtx_offer_valid",
                     "rtx_offer_session", "field_drop",
                     "decision_drop", "result_valid", "result_code", "result_session",
                     "bg_pending", "m_hdr_wr_ready", "m_tpl_ready", "m_tpl_rsp_valid", "m_tpl_rsp_data",
                     "m_tpl_rsp_error", "m_ring_ready", "m_ring_rsp_valid", "m_ring_rsp_data"] + [
                         f"st_{name}" for name in READ_FIELDS]:
            getattr(dut, name).value = 0
        dut.s_axil_wstrb.value = 0xF

    async def start(self, master=True):
        dut = self.dut
        self.drive_idle()
        start_in_reset(dut)
        cocotb.start_soon(self.model())
        if master:
            logging.getLogger("cocotb.coa_ctrl.s_axil").setLevel(logging.WARNING)
            self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst)
        await self.reset()

    async def reset(self, cycles=4):
        self.dut.rst.value = 1
        self.in_reset = True
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst.value = 0
        self.in_reset = False
        await RisingEdge(self.dut.clk)

    def clear_table(self):
        """Return every session to CLOSED, as the session table does in reset."""
        for entry in self.table:
            entry["state"] = CLOSED
            entry["closing"] = 0

    def apply_init(self, session, values):
        entry = self.table[session]
        isn = values["isn"]
        entry.update(snd_una=isn, snd_nxt=(isn + 1) & 0xFFFFFFFF, re=(isn + 1) & 0xFFFFFFFF,
                     credit=0, snd_wnd=0, wl1=0, wl2=0, rcv_nxt=0, dup=0, peer_scale=0, ws_ok=0,
                     fin_sent=0, eff_mss=values["loc_mss"],
                     loc_mss=values["loc_mss"], rcv_scale=values["rcv_scale"],
                     rcv_wnd=values["rcv_wnd"], syn_wnd=values["syn_wnd"],
                     ip_sum=values["ip_sum"], tcp_sum=values["tcp_sum"])

    async def model(self):
        """Drive the unit's neighbours at every falling edge and record what it writes."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.in_reset or int(dut.rst.value):
                self.clear_table()
                self.tpl_responses.clear()
                self.ring_responses.clear()
                dut.m_tpl_rsp_valid.value = 0
                dut.m_ring_rsp_valid.value = 0
                show_entry(dut, self.table[0])
                for name in SOURCE_PORTS + ["ev_valid", "fin_done_valid", "field_drop", "decision_drop"]:
                    getattr(dut, name).value = 0
                self.fin_held = None
                continue

            # Show the entry as last written
            session = int(dut.st_rd_session.value)
            show_entry(dut, self.table[session])

            # Record the writes of this cycle
            if int(dut.init_valid.value):
                values = {
                    "session": int(dut.init_session.value),
                    "isn": int(dut.init_isn.value),
                    "loc_mss": int(dut.init_loc_mss.value),
                    "rcv_scale": int(dut.init_rcv_scale.value),
                    "rcv_wnd": int(dut.init_rcv_wnd.value),
                    "syn_wnd": int(dut.init_syn_wnd.value),
                    "ip_sum": int(dut.init_ip_sum.value),
                    "tcp_sum": int(dut.init_tcp_sum.value),
                    "cycle": self.cycle,
                }
                self.init_writes.append(values)
                self.apply_init(values["session"], values)
            if int(dut.state_wr_valid.value):
                write = (self.cycle, int(dut.state_wr_session.value), int(dut.state_wr_state.value),
                         int(dut.state_wr_closing.value))
                self.state_writes.append(write)
                self.table[write[1]]["state"] = write[2]
                self.table[write[1]]["closing"] = write[3]
            if int(dut.cam_wr_valid.value):
                enable = int(dut.cam_wr_enable.value)
                key = None
                if enable:
                    key = (int(dut.cam_wr_remote_ip.value), int(dut.cam_wr_remote_port.value),
                           int(dut.cam_wr_local_port.value))
                self.cam_writes.append((self.cycle, int(dut.cam_wr_session.value), enable, key))
            if int(dut.reset_valid.value):
                self.resets.append((self.cycle, int(dut.reset_session.value)))
            if int(dut.req_valid.value):
                request = (self.cycle, int(dut.req_session.value), int(dut.req_type.value))
                self.requests.append(request)
                if self.request_hold and request[2] == REQUEST_RST:
                    # Make the RST pending in the arbiter from the next cycle until it is sent
                    self.windows.append(("pending", request[1], self.cycle + 1, self.cycle + self.request_hold))
            # Note the command's check step on its inner port, the one timing reference of an open
            if int(dut.u_cmd.u_state.sequence_check.value):
                self.checks.append(self.cycle)

            # Accept header writes with random backpressure
            ready = self.rng.random() < self.hdr_ready_chance
            dut.m_hdr_wr_ready.value = int(ready)
            if ready and int(dut.m_hdr_wr_valid.value):
                self.header_writes.append((self.cycle, int(dut.m_hdr_wr_addr.value),
                                           int(dut.m_hdr_wr_data.value)))

            self.serve_template()
            self.serve_ring()
            self.drive_launch()
            self.drive_fin()
            self.drive_stimulus()
            self.drive_plan()

    def drive_plan(self):
        """Apply the inputs planned for this cycle over those of the other models."""
        for name, value in self.plan.pop(self.cycle, {}).items():
            getattr(self.dut, name).value = value

    def window_hits(self, kind, cycle):
        return [session for name, session, first, last in self.windows
                if name == kind and first <= cycle <= last]

    def drive_fin(self):
        """Launch model: hold one FIN at a time, send it after a delay, drop it on a session reset."""
        dut = self.dut
        dut.fin_done_valid.value = 0
        if self.fin_held is not None:
            session, delay = self.fin_held
            if int(dut.reset_valid.value) and int(dut.reset_session.value) == session:
                self.fin_held = None
            elif delay <= 0:
                dut.fin_done_valid.value = 1
                dut.fin_done_session.value = session
                self.fin_dones.append((self.cycle, session))
                self.fin_held = None
            else:
                self.fin_held = (session, delay - 1)

        # Record the coming handshake
        ready = self.fin_held is None and self.rng.random() < self.fin_ready_chance
        dut.m_fin_req_ready.value = int(ready)
        if ready and int(dut.m_fin_req_valid.value):
            session = int(dut.m_fin_req_session.value)
            self.fin_requests.append((self.cycle, session))
            self.fin_held = (session, self.fin_delay)

    def drive_stimulus(self):
        """Apply one cycle of counter and timer source inputs."""
        dut = self.dut
        for name in SOURCE_PORTS:
            getattr(dut, name).value = 0
        dut.time_now.value = self.cycle & 0xFFFFFFFF
        if self.stimulus:
            values = self.stimulus.pop(0)
            for name, value in values.items():
                getattr(dut, name).value = value
            if values:
                self.applied.append((self.cycle, values))

    def serve_template(self):
        dut = self.dut

        # Answer from the next cycle on
        dut.m_tpl_rsp_valid.value = 0
        if self.tpl_responses:
            self.tpl_responses[0][0] -= 1
            if self.tpl_responses[0][0] <= 0:
                _, data, error = self.tpl_responses.pop(0)
                dut.m_tpl_rsp_valid.value = 1
                dut.m_tpl_rsp_data.value = data
                dut.m_tpl_rsp_error.value = error

        ready = self.rng.random() < self.tpl_ready_chance
        dut.m_tpl_ready.value = int(ready)
        if ready and int(dut.m_tpl_valid.value):
            request = {
                "write": int(dut.m_tpl_write.value),
                "desc": int(dut.m_tpl_desc.value),
                "addr": int(dut.m_tpl_addr.value),
                "wdata": int(dut.m_tpl_wdata.value),
            }
            self.tpl_requests.append(request)
            key = (request["desc"], request["addr"])
            if request["write"]:
                self.tpl_memory[key] = request["wdata"]
            data = self.tpl_memory.get(key, (request["addr"] * 2654435761 + request["desc"]) & 0xFFFFFFFF)
            delay = self.rng.randint(1, self.max_delay)
            self.tpl_responses.append([delay, data, int(key in self.tpl_errors)])

    def serve_ring(self):
        dut = self.dut
        dut.m_ring_rsp_valid.value = 0
        if self.ring_responses:
            self.ring_responses[0][0] -= 1
            if self.ring_responses[0][0] <= 0:
                _, data = self.ring_responses.pop(0)
                dut.m_ring_rsp_valid.value = 1
                dut.m_ring_rsp_data.value = data

        ready = self.rng.random() < self.ring_ready_chance
        dut.m_ring_ready.value = int(ready)
        if ready and int(dut.m_ring_valid.value):
            addr = int(dut.m_ring_addr.value)
            self.ring_requests.append(addr)
            delay = self.rng.randint(1, self.max_delay)
            self.ring_responses.append([delay, self.ring_word(addr)])

    @staticmethod
    def ring_word(addr):
        return (addr * 0x9E3779B1 + 0x1234567) & 0xFFFFFFFF

    def drive_launch(self):
        dut = self.dut
        pending = 0
        for session in self.pending | set(self.window_hits("pending", self.cycle)):
            pending |= 1 << session
        dut.bg_pending.value = pending
        valid = 0
        sessions = 0
        inflight = list(self.inflight)
        for session in self.window_hits("inflight", self.cycle)[:1]:
            inflight[1] = session
        for slot, session in enumerate(inflight):
            if session is not None:
                valid |= 1 << slot
                sessions |= session << (slot * self.session_width)
        dut.inflight_valid.value = valid
        dut.inflight_session.value = sessions
        offered = self.offered
        for session in self.window_hits("offer", self.cycle)[:1]:
            offered = session
        dut.rtx_offer_valid.value = int(offered is not None)
        dut.rtx_offer_session.value = offered or 0

        dut.ev_valid.value = 0
        if self.events:
            session, code = self.events.pop(0)
            dut.ev_valid.value = 1
            dut.ev_session.value = session
            dut.ev_code.value = code

        dut.field_drop.value = 0
        dut.decision_drop.value = 0
        if self.drop_pulses:
            field, decision = self.drop_pulses.pop(0)
            dut.field_drop.value = field
            dut.decision_drop.value = decision
            self.field_drops += field
            self.decision_drops += decision

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def read(self, addr):
        response = await self.axil.read(addr, 4)
        return int.from_bytes(response.data, "little"), int(response.resp)

    async def write(self, addr, value):
        response = await self.axil.write(addr, value.to_bytes(4, "little"))
        return int(response.resp)

    async def read_okay(self, addr):
        value, resp = await self.read(addr)
        assert resp == OKAY, f"read 0x{addr:06x} answered {resp}"
        return value

    async def write_okay(self, addr, value):
        resp = await self.write(addr, value)
        assert resp == OKAY, f"write 0x{addr:06x} answered {resp}"

    async def command(self, code, session):
        await self.write_okay(COMMAND, (code << 28) | session)

    async def wait_idle(self, limit=2000):
        """Poll COMMAND_STATUS until busy clears and return the result."""
        for _ in range(limit):
            status = await self.read_okay(COMMAND_STATUS)
            if not status & 1:
                return (status >> 8) & 0xF
        raise AssertionError("command stayed busy")

    def random_config(self):
        rng = self.rng
        return {
            "local_mac": rng.getrandbits(48),
            "remote_mac": rng.getrandbits(48),
            "local_ip": rng.getrandbits(32),
            "remote_ip": rng.getrandbits(32),
            "local_port": rng.getrandbits(16),
            "remote_port": rng.getrandbits(16),
            "mss": rng.randint(64, 1460),
            "window": rng.getrandbits(30),
            "scale": rng.randint(0, 14),
            "isn": rng.getrandbits(32),
        }

    async def configure(self, config):
        await self.write_okay(LOCAL_MAC_LO, config["local_mac"] & 0xFFFFFFFF)
        await self.write_okay(LOCAL_MAC_HI, config["local_mac"] >> 32)
        await self.write_okay(LOCAL_IP, config["local_ip"])
        await self.write_okay(OPEN_REMOTE_MAC_LO, config["remote_mac"] & 0xFFFFFFFF)
        await self.write_okay(OPEN_REMOTE_MAC_HI, config["remote_mac"] >> 32)
        await self.write_okay(OPEN_REMOTE_IP, config["remote_ip"])
        await self.write_okay(OPEN_PORTS, (config["remote_port"] << 16) | config["local_port"])
        await self.write_okay(OPEN_MSS, config["mss"])
        await self.write_okay(OPEN_RCV_WINDOW, config["window"])
        await self.write_okay(OPEN_RCV_SCALE, config["scale"])
        await self.write_okay(OPEN_ISN, config["isn"])

    def mark(self):
        """Remember how much has been recorded so far."""
        return {name: len(getattr(self, name)) for name in
                ["state_writes", "init_writes", "cam_writes", "resets", "requests",
                 "header_writes", "tpl_requests", "ring_requests"]}

    def since(self, mark, name):
        return getattr(self, name)[mark[name]:]

    def check_open(self, mark, session, config, after=None):
        """Check every write of one successful open against the expected values.

        after leaves out the state writes, key writes and requests of the old connection up to that cycle.
        """
        expect = expected_open(config)
        if after is not None:
            mark = dict(mark)
            for name in ["state_writes", "cam_writes", "requests"]:
                mark[name] += sum(1 for record in self.since(mark, name) if record[0] <= after)
        inits = self.since(mark, "init_writes")
        assert len(inits) == 1, f"expected one init write, saw {inits}"
        init = inits[0]
        assert init["session"] == session
        for name in ["isn", "loc_mss", "rcv_scale", "rcv_wnd", "syn_wnd", "ip_sum", "tcp_sum"]:
            assert init[name] == expect[name], f"init {name}: 0x{init[name]:x} != 0x{expect[name]:x}"

        cams = self.since(mark, "cam_writes")
        assert len(cams) == 1 and cams[0][1:] == (session, 1, expect["cam"]), f"lookup key {cams}"

        headers = self.since(mark, "header_writes")
        assert len(headers) == 14, f"expected 14 header words, saw {len(headers)}"
        for word, (_, addr, data) in enumerate(headers):
            assert addr == (session << 4) | word, f"header address 0x{addr:x} for word {word}"
            assert data == expect["words"][word], \
                f"header word {word}: 0x{data:08x} != 0x{expect['words'][word]:08x}"

        states = self.since(mark, "state_writes")
        assert [write[1:] for write in states] == [(session, SYN_SENT, 0)], f"state writes {states}"
        requests = self.since(mark, "requests")
        assert [request[1:] for request in requests] == [(session, REQUEST_SYN)], f"requests {requests}"

        # Expect init, key, header, state, SYN
        assert init["cycle"] < cams[0][0] <= headers[0][0]
        assert headers[-1][0] < states[0][0] < requests[0][0]

    async def open_session(self, session, config, configure=True):
        if configure:
            await self.configure(config)
        mark = self.mark()
        await self.command(1, session)
        result = await self.wait_idle()
        assert result == RESULT_DONE, f"open of session {session} gave result {result}"
        self.check_open(mark, session, config)


async def setup(dut, seed, master=True):
    harness = Harness(dut, seed)
    await harness.start(master)
    dut._log.info("build: %d sessions, %d templates, ring 2^%d bytes",
                  harness.sessions, harness.templates, harness.ring_width)
    return harness


def pause_pattern(rng, length=97, chance=0.3):
    return itertools.cycle([rng.random() < chance for _ in range(length)])


# Fail a test that runs past 50,000 cycles
WATCHDOG = {"timeout_time": 50_000 * 3103, "timeout_unit": "ps"}


@cocotb.test(**WATCHDOG)
async def test_reset_values(dut):
    """Read every global register after reset and check the configuration outputs."""
    harness = await setup(dut, 1)
    assert await harness.read_okay(ID) == ID_VALUE
    build = await harness.read_okay(BUILD)
    assert build == harness.sessions | (harness.templates << 8) | (harness.ring_width << 16), hex(build)
    for addr in list(RW_MASKS) + [FIELD_DROPS, DECISION_DROPS, COMMAND, COMMAND_STATUS]:
        value = await harness.read_okay(addr)
        assert value == 0, f"0x{addr:06x} reads 0x{value:x} after reset"
    assert await harness.read_okay(BG_CAP) == BG_CAP_RESET
    assert int(dut.cfg_bg_cap.value) == BG_CAP_RESET
    for addr, (_, reset, port) in TIMER_REGISTERS.items():
        value = await harness.read_okay(addr)
        assert value == reset, f"0x{addr:06x} reads {value} after reset, expected {reset}"
        assert int(getattr(dut, port).value) == reset, f"{port} after reset"
    for addr in [ERROR_STATUS, IRQ_STATUS, EVENT_SESSIONS_LO, EVENT_SESSIONS_HI]:
        assert await harness.read_okay(addr) == 0, f"0x{addr:06x} after reset"
    assert int(dut.cfg_local_mac.value) == 0 and int(dut.cfg_local_ip.value) == 0
    assert int(dut.irq.value) == 0
    dut._log.info("reset values checked")


@cocotb.test(**WATCHDOG)
async def test_register_access(dut):
    """Write and read the global registers against a register model, with backpressure."""
    harness = await setup(dut, 2)
    rng = harness.rng
    axil = harness.axil
    axil.write_if.aw_channel.set_pause_generator(pause_pattern(rng))
    axil.write_if.w_channel.set_pause_generator(pause_pattern(rng))
    axil.write_if.b_channel.set_pause_generator(pause_pattern(rng))
    axil.read_if.ar_channel.set_pause_generator(pause_pattern(rng))
    axil.read_if.r_channel.set_pause_generator(pause_pattern(rng))

    model = {addr: 0 for addr in RW_MASKS}
    model[BG_CAP] = BG_CAP_RESET
    for addr, (_, reset, _) in TIMER_REGISTERS.items():
        model[addr] = reset
    for step in range(300):
        addr = rng.choice(list(RW_MASKS) + list(TIMER_REGISTERS) +
                          [BG_CAP, ID, BUILD, COMMAND_STATUS, 0x54, 0x98, 0xBC, 0xF8, 0x120, 0x1FC])
        if rng.random() < 0.5:
            value = rng.getrandbits(32)
            if addr == BG_CAP and rng.random() < 0.5:
                value = rng.choice([0, 63, 64, 65, 1517, 1518, 1519, 2047, 0x10000 | 100])
            await harness.write_okay(addr, value)
            if addr in RW_MASKS:
                model[addr] = value & RW_MASKS[addr]
            elif addr in RTO_REGISTERS:
                model[addr] = min(max(value & 0xFFFFF, 50), 1000000)
            elif addr in TIMER_REGISTERS:
                model[addr] = value & TIMER_REGISTERS[addr][0]
            elif addr == BG_CAP:
                model[addr] = min(max(value & 0x7FF, 64), 1518)
        else:
            value = await harness.read_okay(addr)
            if addr in model:
                expect = model[addr]
            elif addr == ID:
                expect = ID_VALUE
            elif addr == BUILD:
                expect = harness.sessions | (harness.templates << 8) | (harness.ring_width << 16)
            else:
                expect = 0
            assert value == expect, f"step {step}: 0x{addr:06x} reads 0x{value:x}, expected 0x{expect:x}"
        if step % 100 == 99:
            dut._log.info("register access step %d", step + 1)

    mac = (model[LOCAL_MAC_HI] << 32) | model[LOCAL_MAC_LO]
    assert int(dut.cfg_local_mac.value) == mac
    assert int(dut.cfg_local_ip.value) == model[LOCAL_IP]
    assert int(dut.cfg_bg_cap.value) == model[BG_CAP]
    for addr, (_, _, port) in TIMER_REGISTERS.items():
        assert int(getattr(dut, port).value) == model[addr], f"{port}"


@cocotb.test(**WATCHDOG)
async def test_bg_cap_clamp(dut):
    """Clamp the background frame cap to 64..1518."""
    harness = await setup(dut, 3)
    for value, expect in [(0, 64), (63, 64), (64, 64), (65, 65), (1000, 1000), (1518, 1518),
                          (1519, 1518), (2047, 1518)]:
        await harness.write_okay(BG_CAP, value)
        assert await harness.read_okay(BG_CAP) == expect, f"BG_CAP {value}"
        assert int(dut.cfg_bg_cap.value) == expect
    dut._log.info("background cap clamp checked")


@cocotb.test(**WATCHDOG)
async def test_slverr(dut):
    """Answer SLVERR for partial strobes and absent sessions or templates, with no effect."""
    harness = await setup(dut, 4)
    rng = harness.rng
    await harness.write_okay(LOCAL_IP, 0x0A000001)

    # Partial strobes
    for offset, length in [(0, 1), (0, 2), (1, 2), (2, 2), (3, 1), (1, 3), (0, 3)]:
        response = await harness.axil.write(LOCAL_IP + offset, bytes([0xEE] * length))
        assert int(response.resp) == SLVERR, f"partial write {offset},{length} answered {response.resp}"
    assert await harness.read_okay(LOCAL_IP) == 0x0A000001
    mark = harness.mark()
    response = await harness.axil.write(DESC_BASE, b"\x01\x02")
    assert int(response.resp) == SLVERR
    response = await harness.axil.write(COMMAND, b"\x00\x00\x00")
    assert int(response.resp) == SLVERR
    assert not harness.since(mark, "tpl_requests")
    assert (await harness.read_okay(COMMAND_STATUS)) & 1 == 0

    # Address absent sessions and templates
    absent = []
    if harness.sessions < 64:
        session = rng.randrange(harness.sessions, 64)
        absent += [SESSION_BASE + 64 * session, SESSION_BASE + 64 * session + 0x1C,
                   DESC_BASE + 256 * session, TEMPLATE_BASE + 8192 * session + 4,
                   RING_BASE + 8192 * session, 0x020000 + 64 * session]
    if harness.templates < 32:
        template = rng.randrange(harness.templates, 32)
        absent += [DESC_BASE + 8 * template + 4, TEMPLATE_BASE + 256 * template + 8]
    for addr in absent:
        assert await harness.write(addr, 0x12345678) == SLVERR, f"write 0x{addr:06x}"
        value, resp = await harness.read(addr)
        assert resp == SLVERR and value == 0, f"read 0x{addr:06x} answered {resp}"
    assert not harness.since(mark, "tpl_requests") and not harness.since(mark, "ring_requests")
    dut._log.info("SLVERR checked on %d absent addresses", len(absent))

    # Reserved addresses read zero and answer OKAY
    for addr in [0x8, 0x54, 0x7C, 0x98, 0xBC, 0xF8, 0xFC, 0x120, 0x13C, 0x148, 0x1FC, 0x200,
                 0x8000, 0x011000, 0x020034, 0x02003C, 0x020074, 0x044000, 0x0FFFFC,
                 SESSION_BASE + 0x24, SESSION_BASE + 0x3C]:
        assert await harness.write(addr, 0xFFFFFFFF) == OKAY, f"write 0x{addr:06x}"
        assert await harness.read_okay(addr) == 0, f"reserved 0x{addr:06x}"
    assert await harness.read_okay(LOCAL_IP) == 0x0A000001
    assert not harness.since(mark, "tpl_requests") and not harness.since(mark, "ring_requests")


@cocotb.test(**WATCHDOG)
async def test_drop_counters(dut):
    """Count field and decision drop pulses, including both in one cycle."""
    harness = await setup(dut, 5)
    rng = harness.rng
    for _ in range(3):
        harness.drop_pulses = [(int(rng.random() < 0.4), int(rng.random() < 0.4)) for _ in range(300)]
        harness.drop_pulses += [(1, 1)] * 5
        while harness.drop_pulses:
            await harness.cycles(10)
        await harness.cycles(2)
        assert await harness.read_okay(FIELD_DROPS) == harness.field_drops
        assert await harness.read_okay(DECISION_DROPS) == harness.decision_drops
        dut._log.info("drops: %d fields, %d decisions", harness.field_drops, harness.decision_drops)
    # A write of any value clears a counter
    await harness.write_okay(FIELD_DROPS, 0x5A5A5A5A)
    assert await harness.read_okay(FIELD_DROPS) == 0
    assert await harness.read_okay(DECISION_DROPS) == harness.decision_drops
    await harness.write_okay(DECISION_DROPS, 0)
    assert await harness.read_okay(DECISION_DROPS) == 0


@cocotb.test(**WATCHDOG)
async def test_open(dut):
    """Open a session after its in-flight order, pending frame and offered resend clear."""
    harness = await setup(dut, 6)
    rng = harness.rng
    harness.hdr_ready_chance = 0.6
    for round_index in range(3):
        session = rng.randrange(harness.sessions)
        config = harness.random_config()
        await harness.configure(config)

        # Hold the open behind traffic
        harness.inflight = [None, session] if round_index % 2 else [session, None]
        harness.pending = {session}
        mark = harness.mark()
        await harness.command(1, session)
        await harness.cycles(40)
        status = await harness.read_okay(COMMAND_STATUS)
        assert status & 1, "open not busy while waiting"
        harness.inflight = [None, None]
        await harness.cycles(40)
        assert not harness.since(mark, "init_writes") and not harness.since(mark, "header_writes")
        assert not harness.since(mark, "cam_writes") and not harness.since(mark, "state_writes")
        harness.pending = set()

        # Hold the open for an offered resend
        harness.offered = session
        await harness.cycles(40)
        assert not harness.since(mark, "init_writes") and not harness.since(mark, "state_writes"), (
            "open went ahead of an offered resend")
        harness.offered = (session + 1) % harness.sessions
        result = await harness.wait_idle()
        harness.offered = None
        assert result == RESULT_DONE, f"open gave {result}"
        harness.check_open(mark, session, config)
        dut._log.info("session %d opened", session)

        # Read back the session state
        state = await harness.read_okay(SESSION_BASE + 64 * session)
        assert state == SYN_SENT, f"state {state}"

        # A second open is refused
        mark = harness.mark()
        await harness.command(1, session)
        assert await harness.wait_idle() == RESULT_NOT_CLOSED
        assert not harness.since(mark, "init_writes") and not harness.since(mark, "state_writes")
        harness.table[session]["state"] = CLOSED


@cocotb.test(**WATCHDOG)
async def test_open_boundaries(dut):
    """Open at the parameter limits and check the window clamps."""
    harness = await setup(dut, 7)
    session = 0
    for mss, scale, window in [(64, 0, 0x3FFFFFFF), (1460, 14, 0x3FFFFFFF), (536, 1, 100000),
                               (1000, 0, 65535), (1000, 0, 65536), (1000, 2, 0), (1000, 14, 65535 << 14)]:
        config = harness.random_config()
        config.update(mss=mss, scale=scale, window=window)
        await harness.open_session(session, config)
        harness.table[session]["state"] = CLOSED
        dut._log.info("open with MSS %d, scale %d, window %d checked", mss, scale, window)


@cocotb.test(**WATCHDOG)
async def test_open_refused(dut):
    """Refuse bad parameters, absent sessions and unsupported commands."""
    harness = await setup(dut, 8)
    config = harness.random_config()
    await harness.configure(config)
    mark = harness.mark()
    for mss, scale in [(63, 0), (1461, 0), (0, 0), (2047, 3), (536, 15)]:
        await harness.write_okay(OPEN_MSS, mss)
        await harness.write_okay(OPEN_RCV_SCALE, scale)
        await harness.command(1, 0)
        assert await harness.wait_idle() == RESULT_BAD_PARAMETER, f"MSS {mss} scale {scale}"
    await harness.write_okay(OPEN_MSS, 1460)
    await harness.write_okay(OPEN_RCV_SCALE, 14)

    # Report a bad parameter first
    session = 1 % harness.sessions
    harness.table[session]["state"] = ESTABLISHED
    await harness.write_okay(OPEN_MSS, 10)
    await harness.command(1, session)
    assert await harness.wait_idle() == RESULT_BAD_PARAMETER
    await harness.write_okay(OPEN_MSS, 1460)
    for state in ALL_STATES[1:]:
        harness.table[session]["state"] = state
        await harness.command(1, session)
        assert await harness.wait_idle() == RESULT_NOT_CLOSED, f"state {state}"

    # Send wrong-state and unknown commands
    for code in [2, 3]:
        await harness.command(code, 0)
        assert await harness.wait_idle() == RESULT_NOT_OPEN, f"command {code} on CLOSED"
    for state in ALL_STATES[1:]:
        if state in (ESTABLISHED, CLOSE_WAIT):
            continue
        harness.table[session]["state"] = state
        await harness.command(2, session)
        assert await harness.wait_idle() == RESULT_WRONG_STATE, f"close in state {state}"
    for code in [0, 4, 7, 15]:
        await harness.command(code, 0)
        assert await harness.wait_idle() == RESULT_UNSUPPORTED, f"command {code}"
    if harness.sessions < 64:
        for code in [1, 2, 3]:
            await harness.command(code, harness.rng.randrange(harness.sessions, 64))
            assert await harness.wait_idle() == RESULT_BAD_PARAMETER, f"command {code} on absent session"
    assert not harness.since(mark, "init_writes") and not harness.since(mark, "state_writes")
    assert not harness.since(mark, "header_writes") and not harness.since(mark, "requests")
    assert not harness.since(mark, "cam_writes")
    dut._log.info("refusals checked")


@cocotb.test(**WATCHDOG)
async def test_abort(dut):
    """Abort an open session, then reopen it once its RST has gone."""
    harness = await setup(dut, 16)
    rng = harness.rng
    for state in ALL_STATES[1:]:
        session = rng.randrange(harness.sessions)
        harness.table[session]["state"] = state
        harness.table[session]["closing"] = rng.randint(0, 1)
        mark = harness.mark()
        await harness.command(3, session)
        assert await harness.wait_idle() == RESULT_DONE
        writes = harness.since(mark, "state_writes")
        assert [write[1:] for write in writes] == [(session, CLOSED, 0)], f"abort state writes {writes}"
        cycle = writes[0][0]
        assert harness.since(mark, "resets") == [(cycle, session)]
        assert [cam[:3] for cam in harness.since(mark, "cam_writes")] == [(cycle, session, 0)]
        requests = harness.since(mark, "requests")
        assert [request[1:] for request in requests] == [(session, REQUEST_RST)], f"{requests}"
        assert requests[0][0] > cycle
        dut._log.info("abort from state %d checked", state)

    # Reopen behind a pending RST
    session = 0
    harness.table[session]["state"] = ESTABLISHED
    await harness.command(3, session)
    assert await harness.wait_idle() == RESULT_DONE
    harness.pending = {session}
    config = harness.random_config()
    await harness.configure(config)
    mark = harness.mark()
    await harness.command(1, session)
    await harness.cycles(50)
    assert not harness.since(mark, "init_writes")
    harness.pending = set()
    assert await harness.wait_idle() == RESULT_DONE
    harness.check_open(mark, session, config)

    # Reset and abort back to back
    harness.table[session]["state"] = ESTABLISHED
    mark = harness.mark()
    write = cocotb.start_soon(harness.command(3, session))
    for _ in range(12):
        await harness.cycles(1)
        if int(dut.u_cmd.busy_reg.value):
            harness.events.append((session, EVENT_RST))
            break
    await write
    result = await harness.wait_idle()
    writes = harness.since(mark, "state_writes")
    assert [write[1:] for write in writes] == [(session, CLOSED, 0)], f"{writes}"
    assert len(harness.since(mark, "resets")) == 1
    requests = harness.since(mark, "requests")
    if result == RESULT_DONE:
        assert [request[1:] for request in requests] == [(session, REQUEST_RST)]
    else:
        assert result == RESULT_NOT_OPEN and not requests
    dut._log.info("abort against a parser RST gave result %d", result)


@cocotb.test(**WATCHDOG)
async def test_command_held_while_busy(dut):
    """Hold a COMMAND write, with its response, until the open in progress is done."""
    harness = await setup(dut, 9)
    session = harness.sessions - 1
    config = harness.random_config()
    await harness.configure(config)
    harness.pending = {session}
    mark = harness.mark()
    await harness.command(1, session)
    second = cocotb.start_soon(harness.write(COMMAND, (1 << 28) | session))
    await harness.cycles(60)
    assert not second.done(), "COMMAND write answered while busy"
    harness.pending = set()
    assert await second == OKAY
    assert await harness.wait_idle() == RESULT_NOT_CLOSED
    harness.check_open(mark, session, config)
    dut._log.info("held command checked")


@cocotb.test(**WATCHDOG)
async def test_events(dut):
    """Apply every parser event in every state."""
    harness = await setup(dut, 10)
    rng = harness.rng
    for state in ALL_STATES:
        for event in [EVENT_SYN_ACK, EVENT_FIN, EVENT_RST, EVENT_FIN_ACKED, 0, 5, 7]:
            session = rng.randrange(harness.sessions)
            closing = rng.randint(0, 1)
            harness.table[session]["state"] = state
            harness.table[session]["closing"] = closing
            mark = harness.mark()
            harness.events.append((session, event))
            await harness.cycles(6)
            expect = next_state(state, event)
            writes = harness.since(mark, "state_writes")
            cams = harness.since(mark, "cam_writes")
            resets = harness.since(mark, "resets")
            if expect == state:
                assert not writes and not cams and not resets, f"{state} {event}: {writes} {cams} {resets}"
                continue
            keep = 0 if expect == CLOSED else closing
            assert [write[1:] for write in writes] == [(session, expect, keep)], \
                f"state {state} event {event}: {writes}"
            if event == EVENT_RST:
                assert resets == [(writes[0][0], session)], f"reset {resets}"
            else:
                assert not resets
            if expect == CLOSED:
                assert [cam[:3] for cam in cams] == [(writes[0][0], session, 0)], f"key {cams}"
            else:
                assert not cams
    dut._log.info("event table checked")


@cocotb.test(**WATCHDOG)
async def test_events_random(dut):
    """Run back-to-back random events, several on one session, against the state model."""
    harness = await setup(dut, 11)
    rng = harness.rng
    for session in range(harness.sessions):
        harness.table[session]["state"] = rng.choice(ALL_STATES)
    model = [entry["state"] for entry in harness.table]
    expect_writes = []
    expect_resets = []
    mark = harness.mark()
    count = 0
    for _ in range(200):
        burst = rng.randint(1, 8)
        for _ in range(burst):
            session = rng.randrange(min(harness.sessions, 3))
            event = rng.choice([EVENT_SYN_ACK, EVENT_FIN, EVENT_RST, EVENT_FIN_ACKED])
            harness.events.append((session, event))
            state = model[session]
            after = next_state(state, event)
            if after != state:
                expect_writes.append((session, after))
                if event == EVENT_RST:
                    expect_resets.append(session)
                model[session] = after
            count += 1
        while harness.events:
            await harness.cycles(1)
        await harness.cycles(4)
        # Move closed sessions on
        for session, state in enumerate(model):
            if state == CLOSED and rng.random() < 0.5:
                model[session] = rng.choice([SYN_SENT, ESTABLISHED, FIN_WAIT_1, LAST_ACK])
                harness.table[session]["state"] = model[session]
    writes = [(write[1], write[2]) for write in harness.since(mark, "state_writes")]
    assert writes == expect_writes, "state write sequence differs from the model"
    assert [reset[1] for reset in harness.since(mark, "resets")] == expect_resets
    dut._log.info("%d random events gave %d state writes", count, len(writes))


@cocotb.test(**WATCHDOG)
async def test_status_window(dut):
    """Read every session status register against the table model."""
    harness = await setup(dut, 12)
    rng = harness.rng
    sessions = rng.sample(range(harness.sessions), min(harness.sessions, 6))
    for session in sessions:
        entry = harness.table[session]
        for name, width in ENTRY_LAYOUT:
            entry[name] = rng.getrandbits(width)
        entry["state"] = rng.choice(ALL_STATES)
        base = SESSION_BASE + 64 * session
        expect = [
            entry["state"] | (entry["closing"] << 4),
            entry["snd_una"],
            entry["snd_nxt"],
            (entry["re"] - entry["snd_una"]) & 0xFFFFFFFF,
            entry["rcv_nxt"],
            entry["eff_mss"] | (entry["peer_scale"] << 16) | (entry["ws_ok"] << 20),
            entry["credit"],
        ] + [0] * 9
        for offset in range(16):
            value = await harness.read_okay(base + 4 * offset)
            assert value == expect[offset], \
                f"session {session} offset 0x{4 * offset:02x}: 0x{value:x} != 0x{expect[offset]:x}"
        assert await harness.write(base + 4, 0) == OKAY
        assert await harness.read_okay(base + 4) == entry["snd_una"]
        dut._log.info("status of session %d checked", session)


@cocotb.test(**WATCHDOG)
async def test_template_and_ring(dut):
    """Forward descriptor, template and ring accesses with random response delays."""
    harness = await setup(dut, 13)
    rng = harness.rng
    harness.tpl_ready_chance = 0.5
    harness.ring_ready_chance = 0.5
    tw, rw = harness.template_width, harness.ring_width
    for _ in range(40):
        session = rng.randrange(harness.sessions)
        template = rng.randrange(harness.templates)
        word = rng.randrange(64)
        value = rng.getrandbits(32)

        # Template word
        addr = TEMPLATE_BASE + 8192 * session + 256 * template + 4 * word
        tpl_addr = (session << (tw + 6)) | (template << 6) | word
        mark = harness.mark()
        assert await harness.write(addr, value) == OKAY
        assert await harness.read_okay(addr) == value
        assert harness.since(mark, "tpl_requests") == [
            {"write": 1, "desc": 0, "addr": tpl_addr, "wdata": value},
            {"write": 0, "desc": 0, "addr": tpl_addr, "wdata": value},
        ]

        # Descriptor and its status
        addr = DESC_BASE + 256 * session + 8 * template
        desc_addr = (session << (tw + 6)) | (template << 6)
        mark = harness.mark()
        assert await harness.write(addr, value) == OKAY
        assert await harness.read_okay(addr) == value
        status = await harness.read_okay(addr + 4)
        assert await harness.write(addr + 4, 0) == OKAY
        requests = harness.since(mark, "tpl_requests")
        assert [(r["write"], r["desc"], r["addr"]) for r in requests] == [
            (1, 1, desc_addr), (0, 1, desc_addr), (0, 1, desc_addr | 1)], f"{requests}"
        assert requests[0]["wdata"] == value
        assert status == (((desc_addr | 1) * 2654435761 + 1) & 0xFFFFFFFF)

        # Ring word
        ring_words = 1 << (rw - 2)
        word = rng.randrange(ring_words)
        addr = RING_BASE + 8192 * session + 4 * word
        mark = harness.mark()
        assert await harness.read_okay(addr) == harness.ring_word((session << (rw - 2)) | word)
        assert await harness.write(addr, 0) == OKAY
        assert harness.since(mark, "ring_requests") == [(session << (rw - 2)) | word]
        if ring_words < 2048:
            beyond = RING_BASE + 8192 * session + 4 * rng.randrange(ring_words, 2048)
            assert await harness.read_okay(beyond) == 0
            assert len(harness.since(mark, "ring_requests")) == 1
    dut._log.info("template, descriptor and ring forwarding checked")

    # Errors from the template store
    addr = TEMPLATE_BASE + 4
    harness.tpl_errors.add((0, 1))
    assert await harness.write(addr, 5) == SLVERR
    _, resp = await harness.read(addr)
    assert resp == SLVERR
    dut._log.info("template store errors answered SLVERR")


@cocotb.test(**WATCHDOG)
async def test_reset_mid_open(dut):
    """Reset in the middle of an open, then open again."""
    harness = await setup(dut, 14)
    rng = harness.rng
    session = rng.randrange(harness.sessions)
    config = harness.random_config()

    # Reset while waiting and writing
    for phase in ["waiting", "header"]:
        await harness.configure(config)
        mark = harness.mark()
        if phase == "waiting":
            harness.pending = {session}
        else:
            harness.hdr_ready_chance = 0.0
        await harness.command(1, session)
        if phase == "waiting":
            await harness.cycles(30)
            assert not harness.since(mark, "init_writes")
        else:
            for _ in range(200):
                await harness.cycles(1)
                if int(dut.m_hdr_wr_valid.value):
                    break
            assert int(dut.m_hdr_wr_valid.value), "header write never started"
            await harness.cycles(5)
        await harness.reset(3)
        harness.pending = set()
        harness.hdr_ready_chance = 1.0
        await harness.cycles(1)
        assert int(dut.m_hdr_wr_valid.value) == 0 and int(dut.init_valid.value) == 0
        assert harness.table[session]["state"] == CLOSED
        mark = harness.mark()
        await harness.cycles(30)
        assert not harness.since(mark, "state_writes") and not harness.since(mark, "requests")
        status = await harness.read_okay(COMMAND_STATUS)
        assert status == 0, f"COMMAND_STATUS 0x{status:x} after reset"
        assert await harness.read_okay(OPEN_ISN) == 0
        dut._log.info("reset while %s checked", phase)

    await harness.open_session(session, config)
    dut._log.info("open after reset checked")


@cocotb.test(**WATCHDOG)
async def test_access_first_cycle_after_reset(dut):
    """Hold a read and a write valid through reset and check the first cycles after it."""
    harness = Harness(dut, 15)
    harness.drive_idle()
    start_in_reset(dut)
    cocotb.start_soon(harness.model())
    for kind in ["read", "write"]:
        dut.rst.value = 1
        harness.in_reset = True
        if kind == "read":
            dut.s_axil_araddr.value = ID
            dut.s_axil_arvalid.value = 1
            dut.s_axil_rready.value = 1
        else:
            dut.s_axil_awaddr.value = LOCAL_IP
            dut.s_axil_wdata.value = 0xC0A80001
            dut.s_axil_wstrb.value = 0xF
            dut.s_axil_awvalid.value = 1
            dut.s_axil_wvalid.value = 1
            dut.s_axil_bready.value = 1
        for _ in range(4):
            await FallingEdge(dut.clk)
            assert not int(dut.s_axil_arready.value) and not int(dut.s_axil_awready.value)
        await RisingEdge(dut.clk)
        dut.rst.value = 0
        harness.in_reset = False

        # First cycle after reset
        await FallingEdge(dut.clk)
        assert not int(dut.s_axil_arready.value) and not int(dut.s_axil_awready.value)
        assert not int(dut.s_axil_wready.value)
        for cycle in range(20):
            await FallingEdge(dut.clk)
            if kind == "read" and int(dut.s_axil_arready.value):
                break
            if kind == "write" and int(dut.s_axil_awready.value):
                assert int(dut.s_axil_wready.value)
                break
        else:
            raise AssertionError("access after reset never accepted")
        dut._log.info("%s accepted in cycle %d after reset", kind, cycle + 2)
        await RisingEdge(dut.clk)
        dut.s_axil_arvalid.value = 0
        dut.s_axil_awvalid.value = 0
        dut.s_axil_wvalid.value = 0
        for _ in range(20):
            await FallingEdge(dut.clk)
            if kind == "read" and int(dut.s_axil_rvalid.value):
                assert int(dut.s_axil_rdata.value) == ID_VALUE and int(dut.s_axil_rresp.value) == OKAY
                break
            if kind == "write" and int(dut.s_axil_bvalid.value):
                assert int(dut.s_axil_bresp.value) == OKAY
                break
        else:
            raise AssertionError("no response after reset")
        await RisingEdge(dut.clk)
    assert int(dut.cfg_local_ip.value) == 0xC0A80001
    dut._log.info("accesses in the first cycles after reset checked")


# Counter word indexes
(ORDERS_LAUNCHED, ORDERS_COMMITTED, ORDERS_ABORTED, ORDERS_FORCED, ORDERS_REFUSED, BYTES_COMMITTED,
 SEGMENTS_RETRANSMITTED, RTO_TIMEOUTS, FAST_RETRANSMITS, DUP_ACKS, SEGMENTS_RECEIVED,
 BYTES_DELIVERED, SEGMENTS_DROPPED) = range(13)
REQUEST_FIN = 2
EXPIRE_TIME_WAIT, EXPIRE_RTX_GIVE_UP, EXPIRE_KEEPALIVE_GIVE_UP = 1, 2, 3
ERROR_RTX, ERROR_KEEPALIVE, ERROR_RST, ERROR_FIFO, ERROR_FORCED, ERROR_STRATEGY = range(6)
EVENT_BIT_ESTABLISHED, EVENT_BIT_PEER_FIN, EVENT_BIT_RST, EVENT_BIT_CLOSED, EVENT_BIT_GIVE_UP = range(5)
LAST_NONE, LAST_RST, LAST_RTX, LAST_KEEPALIVE, LAST_ABORT = range(5)
DROP_FIFO_FULL = 11


def session_register(session, offset):
    return SESSION_BASE + 64 * session + offset


def counter_address(session, index):
    return COUNTER_BASE + 64 * session + 4 * index


def close_outcome(state, source, code):
    """State, session event bits and last error after one parser event or timer expiry."""
    if source == "event":
        after = next_state(state, code)
        events = 0
        last = LAST_NONE
        if code == EVENT_SYN_ACK and after != state:
            events |= 1 << EVENT_BIT_ESTABLISHED
        if code == EVENT_FIN and after != state:
            events |= 1 << EVENT_BIT_PEER_FIN
        if code == EVENT_RST and state != CLOSED:
            events |= 1 << EVENT_BIT_RST
            last = LAST_RST
    else:
        after, events, last = state, 0, LAST_NONE
        if code == EXPIRE_TIME_WAIT and state == TIME_WAIT:
            after = CLOSED
        if code in (EXPIRE_RTX_GIVE_UP, EXPIRE_KEEPALIVE_GIVE_UP) and state != CLOSED:
            after = CLOSED
            events |= 1 << EVENT_BIT_GIVE_UP
            last = LAST_RTX if code == EXPIRE_RTX_GIVE_UP else LAST_KEEPALIVE
    if after == CLOSED and state != CLOSED:
        events |= 1 << EVENT_BIT_CLOSED
    return after, events, last


async def wait_for(harness, condition, limit=400):
    for _ in range(limit):
        if condition():
            return
        await harness.cycles(1)
    raise AssertionError("condition not reached")


@cocotb.test(**WATCHDOG)
async def test_close(dut):
    """Close from ESTABLISHED and CLOSE_WAIT, send the FIN through launch and move on."""
    harness = await setup(dut, 20)
    rng = harness.rng
    for start, after in [(ESTABLISHED, FIN_WAIT_1), (CLOSE_WAIT, LAST_ACK)] * 2:
        session = rng.randrange(harness.sessions)
        harness.table[session]["state"] = start
        harness.table[session]["closing"] = 0
        harness.fin_ready_chance = 0.0
        mark = harness.mark()
        fins = len(harness.fin_requests)
        await harness.command(2, session)
        assert await harness.wait_idle() == RESULT_DONE, "close refused"
        writes = harness.since(mark, "state_writes")
        assert [write[1:] for write in writes] == [(session, start, 1)], f"closing write {writes}"
        assert harness.table[session]["closing"] == 1
        assert await harness.read_okay(session_register(session, 0)) == start | 0x10

        # Close again while the FIN waits
        await harness.command(2, session)
        assert await harness.wait_idle() == RESULT_DONE
        assert len(harness.since(mark, "state_writes")) == 1
        assert int(dut.m_fin_req_valid.value) and int(dut.m_fin_req_session.value) == session

        # Take the FIN
        harness.fin_ready_chance = 1.0
        await wait_for(harness, lambda: len(harness.since(mark, "state_writes")) == 2)
        await harness.cycles(3)
        assert [f[1] for f in harness.fin_requests[fins:]] == [session], "one FIN request"
        writes = harness.since(mark, "state_writes")
        assert writes[1][1:] == (session, after, 1), f"state after the FIN {writes}"
        requests = harness.since(mark, "requests")
        assert [r[1:] for r in requests] == [(session, REQUEST_FIN)], f"requests {requests}"
        assert requests[0][0] == writes[1][0] + 1, "FIN request one cycle after the state write"
        assert not harness.since(mark, "resets") and not harness.since(mark, "cam_writes")

        # Close in the new state
        await harness.command(2, session)
        assert await harness.wait_idle() == RESULT_WRONG_STATE
        harness.table[session]["state"] = CLOSED
        harness.table[session]["closing"] = 0
        dut._log.info("close from state %d reached state %d", start, after)


@cocotb.test(**WATCHDOG)
async def test_close_many(dut):
    """Close several sessions at once and abort some while their FIN waits."""
    harness = await setup(dut, 21)
    rng = harness.rng
    for round_index in range(4):
        sessions = rng.sample(range(harness.sessions), min(harness.sessions, 4))
        for session in sessions:
            harness.table[session]["state"] = rng.choice([ESTABLISHED, CLOSE_WAIT])
            harness.table[session]["closing"] = 0
        start_states = {session: harness.table[session]["state"] for session in sessions}
        harness.fin_ready_chance = 0.0
        harness.fin_delay = rng.randint(0, 12)
        mark = harness.mark()
        fins = len(harness.fin_requests)
        for session in sessions:
            await harness.command(2, session)
            assert await harness.wait_idle() == RESULT_DONE

        # Abort the offered session
        assert int(dut.m_fin_req_valid.value), "no FIN offered"
        offered = int(dut.m_fin_req_session.value)
        assert offered == sessions[0], "first closed session not offered"
        aborted = [offered]
        if round_index % 2 and len(sessions) > 1:
            aborted.append(sessions[-1])
        for session in aborted:
            await harness.command(3, session)
            assert await harness.wait_idle() == RESULT_DONE
        harness.fin_ready_chance = 0.4
        for _ in range(600):
            await harness.cycles(1)
        sent = [f[1] for f in harness.fin_requests[fins:]]
        assert sorted(sent) == sorted(set(sessions) - set(aborted)), f"FIN requests {sent}"
        requests = [r[1:] for r in harness.since(mark, "requests")]
        for session in sessions:
            if session in aborted:
                assert (session, REQUEST_RST) in requests and (session, REQUEST_FIN) not in requests
                assert harness.table[session]["state"] == CLOSED
            else:
                expect = FIN_WAIT_1 if start_states[session] == ESTABLISHED else LAST_ACK
                assert harness.table[session]["state"] == expect, f"session {session}"
                assert requests.count((session, REQUEST_FIN)) == 1
            harness.table[session]["state"] = CLOSED
            harness.table[session]["closing"] = 0
        dut._log.info("round %d: %d FINs sent, %d aborted", round_index, len(sent), len(aborted))


@cocotb.test(**WATCHDOG)
async def test_close_transitions(dut):
    """Walk every closing path and apply every event and expiry in every state."""
    harness = await setup(dut, 22)
    rng = harness.rng
    await harness.write_okay(EVENT_ENABLE, 0x1F)
    paths = [
        [("event", EVENT_FIN_ACKED), ("event", EVENT_FIN), ("expire", EXPIRE_TIME_WAIT)],
        [("event", EVENT_FIN), ("event", EVENT_FIN_ACKED), ("expire", EXPIRE_TIME_WAIT)],
        [("event", EVENT_FIN_ACKED), ("event", EVENT_FIN), ("event", EVENT_FIN), ("event", EVENT_RST)],
    ]
    cases = [(FIN_WAIT_1, path) for path in paths] + [(LAST_ACK, [("event", EVENT_FIN_ACKED)])]
    for state in ALL_STATES:
        for source, code in [("expire", EXPIRE_TIME_WAIT), ("expire", EXPIRE_RTX_GIVE_UP),
                             ("expire", EXPIRE_KEEPALIVE_GIVE_UP), ("event", EVENT_RST)]:
            cases.append((state, [(source, code)]))
    for start, path in cases:
        session = rng.randrange(harness.sessions)
        harness.table[session]["state"] = start
        harness.table[session]["closing"] = 1 if start != CLOSED else 0
        await harness.write_okay(ERROR_STATUS, 0x3F)
        await harness.write_okay(session_register(session, 0x1C), 0x1F)
        last_before = await harness.read_okay(session_register(session, 0x20))
        state = start
        events = 0
        last = last_before
        errors = 0
        for source, code in path:
            mark = harness.mark()
            if source == "event":
                harness.events.append((session, code))
            else:
                harness.stimulus.append({"expire_valid": 1, "expire_session": session, "expire_code": code})
            await harness.cycles(8)
            after, new_events, new_last = close_outcome(state, source, code)
            events |= new_events
            if new_last != LAST_NONE:
                last = new_last
                errors |= {LAST_RST: 1 << ERROR_RST, LAST_RTX: 1 << ERROR_RTX,
                           LAST_KEEPALIVE: 1 << ERROR_KEEPALIVE}[new_last]
            writes = [w[1:3] for w in harness.since(mark, "state_writes")]
            resets = harness.since(mark, "resets")
            requests = [r[1:] for r in harness.since(mark, "requests")]
            cams = [c[1:3] for c in harness.since(mark, "cam_writes")]
            assert writes == ([(session, after)] if after != state else []), \
                f"{start} {source} {code} from {state}: {writes}"
            reset = after == CLOSED and state != CLOSED and (code == EVENT_RST if source == "event"
                                                             else code != EXPIRE_TIME_WAIT)
            assert bool(resets) == reset, f"reset {resets} from {state} by {source} {code}"
            assert requests == ([(session, REQUEST_RST)] if reset and source == "expire" else []), \
                f"requests {requests}"
            assert cams == ([(session, 0)] if after == CLOSED and state != CLOSED else []), f"{cams}"
            state = after
        assert await harness.read_okay(session_register(session, 0x1C)) == events, \
            f"SESSION_EVENTS after {path} from {start}"
        assert await harness.read_okay(session_register(session, 0x20)) == last
        assert await harness.read_okay(ERROR_STATUS) == errors
        shown = await harness.read_okay(EVENT_SESSIONS_LO) | (await harness.read_okay(EVENT_SESSIONS_HI) << 32)
        assert (shown >> session) & 1 == int(events != 0), "EVENT_SESSIONS"
        harness.table[session]["state"] = CLOSED
        harness.table[session]["closing"] = 0
    dut._log.info("%d closing paths and expiries checked", len(cases))


@cocotb.test(**WATCHDOG)
async def test_error_status_and_irq(dut):
    """Set every error and event bit, clear them by writing 1 and follow them on irq."""
    harness = await setup(dut, 23)
    rng = harness.rng
    sources = {
        ERROR_FIFO: {"drop_valid": 1, "drop_reason": DROP_FIFO_FULL},
        ERROR_FORCED: {"result_valid": 1, "result_code": 0xE, "result_session": 0},
        ERROR_STRATEGY: {"field_drop": 1},
    }
    for bit, values in sources.items():
        harness.stimulus.append(values)
        await harness.cycles(6)
        assert await harness.read_okay(ERROR_STATUS) == 1 << bit, f"error bit {bit}"
        assert int(dut.irq.value) == 0, "irq raised with nothing enabled"
        await harness.write_okay(ERROR_STATUS, 1 << bit)
        assert await harness.read_okay(ERROR_STATUS) == 0
    harness.stimulus.append({"decision_drop": 1})
    await harness.cycles(4)
    assert await harness.read_okay(ERROR_STATUS) == 1 << ERROR_STRATEGY

    # Enable and check the interrupt
    await harness.write_okay(ERROR_ENABLE, 1 << ERROR_STRATEGY)
    await harness.cycles(3)
    assert int(dut.irq.value) == 1 and await harness.read_okay(IRQ_STATUS) == 1
    harness.stimulus.append(sources[ERROR_FIFO])
    await harness.cycles(4)
    await harness.write_okay(ERROR_STATUS, 1 << ERROR_STRATEGY)
    await harness.cycles(3)
    assert int(dut.irq.value) == 0, "irq stays high after its bit cleared"
    assert await harness.read_okay(ERROR_STATUS) == 1 << ERROR_FIFO, "RW1C cleared another bit"
    await harness.write_okay(ERROR_ENABLE, 0x3F)
    for _ in range(3):
        await harness.cycles(1)
    assert int(dut.irq.value) == 1, "irq did not follow the enable"
    await harness.write_okay(ERROR_ENABLE, 0)
    await harness.cycles(3)
    assert int(dut.irq.value) == 0
    await harness.write_okay(ERROR_STATUS, 0x3F)

    # Raise session events
    sessions = [0, harness.sessions - 1] + ([33] if harness.sessions > 33 else [])
    for session in sessions:
        harness.table[session]["state"] = SYN_SENT
        harness.events.append((session, EVENT_SYN_ACK))
    await harness.cycles(8)
    expect_mask = sum(1 << session for session in sessions)
    assert await harness.read_okay(EVENT_SESSIONS_LO) == 0, "events shown while not enabled"
    await harness.write_okay(EVENT_ENABLE, 1 << EVENT_BIT_ESTABLISHED)
    await harness.cycles(3)
    assert int(dut.irq.value) == 1
    lo = await harness.read_okay(EVENT_SESSIONS_LO)
    hi = await harness.read_okay(EVENT_SESSIONS_HI)
    assert lo | (hi << 32) == expect_mask, f"EVENT_SESSIONS 0x{hi:08x}{lo:08x}"
    assert await harness.read_okay(IRQ_STATUS) == 2
    for session in sessions:
        assert await harness.read_okay(session_register(session, 0x1C)) == 1 << EVENT_BIT_ESTABLISHED
        await harness.write_okay(session_register(session, 0x1C), rng.choice([1, 0x1F]))
    await harness.cycles(3)
    assert int(dut.irq.value) == 0 and await harness.read_okay(EVENT_SESSIONS_LO) == 0
    dut._log.info("error status, session events and irq checked")


class CounterModel:
    """Counter events stamped with their cycle, and clear windows, for range checks of reads."""

    def __init__(self, harness):
        self.harness = harness
        self.events = {}
        self.clears = {}
        self.mark = len(harness.applied)

    def sync(self):
        """Take in every stimulus cycle applied since the last call."""
        for cycle, values in self.harness.applied[self.mark:]:
            count_stimulus(self, cycle, values)
        self.mark = len(self.harness.applied)

    def add(self, key, cycle, amount=1):
        if amount:
            self.events.setdefault(key, []).append((cycle, amount))

    def clear(self, key, start, end):
        self.clears[key] = (start, end)

    def bounds(self, key, start, end):
        """Lowest and highest value a read between start and end may return."""
        self.sync()
        clear_start, clear_end = self.clears[key]
        low = high = 0
        for cycle, amount in self.events.get(key, []):
            if clear_end + 1 < cycle < start - 1:
                low += amount
            if clear_start - 2 < cycle < end + 2:
                high += amount
        return low, high


def count_stimulus(model, cycle, values):
    """Add the counter increments of one applied stimulus cycle to the model."""
    if values.get("result_valid"):
        session = values["result_session"]
        code = values["result_code"]
        if code == 0:
            model.add((session, ORDERS_LAUNCHED), cycle)
            model.add((session, ORDERS_COMMITTED), cycle)
            model.add((session, BYTES_COMMITTED), cycle, values["result_length"])
        elif code == 1:
            model.add((session, ORDERS_LAUNCHED), cycle)
            if not values.get("result_order_forced"):
                model.add((session, ORDERS_ABORTED), cycle)
        elif 8 <= code <= 14:
            model.add((session, ORDERS_FORCED), cycle)
        elif 2 <= code <= 6:
            model.add((session, ORDERS_REFUSED), cycle)
    if values.get("seg_valid"):
        session = values["seg_session"]
        model.add((session, SEGMENTS_RECEIVED), cycle)
        model.add((session, DUP_ACKS), cycle, values["seg_dup"])
        model.add((session, BYTES_DELIVERED), cycle, values["seg_delivered"])
    if values.get("drop_valid"):
        model.add(("drop", values["drop_reason"]), cycle)
        if values["drop_session_valid"]:
            model.add((values["drop_session"], SEGMENTS_DROPPED), cycle)
    if values.get("rtx_sent_valid"):
        model.add((values["rtx_sent_session"], SEGMENTS_RETRANSMITTED), cycle)
    if values.get("rtx_fast_valid"):
        model.add((values["rtx_fast_session"], FAST_RETRANSMITS), cycle)
    if values.get("rto_valid"):
        model.add((values["rto_session"], RTO_TIMEOUTS), cycle)
    if values.get("expire_valid") and values["expire_code"] == EXPIRE_RTX_GIVE_UP:
        model.add((values["expire_session"], RTO_TIMEOUTS), cycle)
    if values.get("field_drop"):
        model.add(("field",), cycle)
    if values.get("decision_drop"):
        model.add(("decision",), cycle)


class SourceGenerator:
    """Random per-cycle source inputs; the results of one session follow its orders in turn."""

    def __init__(self, rng, sessions):
        self.rng = rng
        self.sessions = sessions
        self.plans = {}
        self.index = 0
        self.last_timer = {}
        self.last = {}

    def timer_free(self, session):
        """A session's timer fires at most once per RTO_MIN, far more than 200 cycles."""
        if self.index - self.last_timer.get(session, -1000) < 200:
            return False
        self.last_timer[session] = self.index
        return True

    def result(self, session):
        plan = self.plans.setdefault(session, [])
        if not plan:
            rng = self.rng
            kind = rng.random()
            if kind < 0.4:
                plan += [(0, rng.randint(1, 256), 0)]
            elif kind < 0.6:
                plan += [(1, rng.randint(1, 256), 0)]
            elif kind < 0.8:
                plan += [(rng.randint(8, 14), 64, 1), (1, 64, 1)]
            else:
                plan += [(rng.randint(2, 6), rng.randint(0, 256), 0)]
        code, length, forced = plan.pop(0)
        return {"result_valid": 1, "result_code": code, "result_session": session, "result_length": length,
                "result_order_forced": forced}

    def spaced(self, source, spacing):
        """Segments and frames are at least 14 or 15 cycles apart on the line."""
        if self.index - self.last.get(source, -1000) < spacing:
            return False
        self.last[source] = self.index
        return True

    def cycle(self, chance):
        rng = self.rng
        pick = lambda: rng.choice(self.sessions)
        values = {}
        if rng.random() < chance * 0.3:
            values.update(self.result(pick()))
        if rng.random() < chance * 0.5 and self.spaced("segment", 15):
            session = pick()
            values.update(seg_valid=1, seg_session=session, seg_dup=rng.randint(0, 1),
                          seg_delivered=rng.choice([0, rng.randint(1, 1460)]))
            if rng.random() < 0.3:
                values.update(rtx_fast_valid=1, rtx_fast_session=session)
        if rng.random() < chance * 0.5 and self.spaced("drop", 15):
            values.update(drop_valid=1, drop_reason=rng.randint(1, 12),
                          drop_session_valid=rng.randint(0, 1), drop_session=pick())
        if rng.random() < chance * 0.5 and self.spaced("sent", 14):
            values.update(rtx_sent_valid=1, rtx_sent_session=pick())
        session = pick()
        if rng.random() < chance * 0.06 and self.timer_free(session):
            values.update(rto_valid=1, rto_session=session)
        session = pick()
        if rng.random() < chance * 0.04 and self.timer_free(session):
            values.update(expire_valid=1, expire_session=session, expire_code=rng.randint(1, 3))
        if rng.random() < chance * 0.1:
            values.update(field_drop=1)
        if rng.random() < chance * 0.1:
            values.update(decision_drop=1)
        self.index += 1
        return values

    def burst(self, session):
        """Every source in one cycle, all on one session."""
        values = {**self.result(session), "seg_valid": 1, "seg_session": session, "seg_dup": 1,
                  "seg_delivered": 100, "drop_valid": 1, "drop_reason": 10, "drop_session_valid": 1,
                  "drop_session": session, "rtx_sent_valid": 1, "rtx_sent_session": session,
                  "rtx_fast_valid": 1, "rtx_fast_session": session, "field_drop": 1,
                  "decision_drop": 1}
        for source in ["segment", "drop", "sent"]:
            self.last[source] = self.index
        if self.timer_free(session):
            values.update(rto_valid=1, rto_session=session)
            values.update(expire_valid=1, expire_session=session, expire_code=EXPIRE_RTX_GIVE_UP)
        self.index += 1
        return values

    def timer_sweep(self):
        """The wheel firing the RTO of every session in consecutive cycles."""
        plan = []
        for session in self.sessions:
            if self.timer_free(session):
                plan.append({"rto_valid": 1, "rto_session": session})
                self.index += 1
        return plan


def counter_keys(sessions):
    keys = [(session, index) for session in sessions for index in range(13)]
    return keys + [("field",), ("decision",)] + [("drop", reason) for reason in range(1, 13)]


def key_address(key):
    if key[0] == "field":
        return FIELD_DROPS
    if key[0] == "decision":
        return DECISION_DROPS
    if key[0] == "drop":
        return DROP_COUNT + 4 * (key[1] - 1)
    return counter_address(*key)


async def clear_counter(harness, model, key):
    start = harness.cycle
    await harness.write_okay(key_address(key), harness.rng.getrandbits(32))
    model.clear(key, start, harness.cycle)


async def check_counter(harness, model, key):
    start = harness.cycle
    value = await harness.read_okay(key_address(key))
    low, high = model.bounds(key, start, harness.cycle)
    assert low <= value <= high, f"counter {key} reads {value}, expected {low} to {high}"
    return value


@cocotb.test(**WATCHDOG)
async def test_counters_random(dut):
    """Count random simultaneous increments against a model while the host reads and clears."""
    harness = await setup(dut, 24)
    rng = harness.rng
    sessions = sorted(set([0, 1, harness.sessions - 1] + ([33] if harness.sessions > 33 else [])))
    keys = counter_keys(sessions)
    model = CounterModel(harness)
    generator = SourceGenerator(rng, sessions)
    for key in keys:
        await clear_counter(harness, model, key)
    dut._log.info("%d counters cleared", len(keys))

    reads = 0
    for phase in range(6):
        # Run traffic, bursts and back-to-back counts
        plan = [generator.cycle(0.5) for _ in range(50)]
        plan += [generator.burst(rng.choice(sessions))]
        plan += [generator.cycle(0.5) for _ in range(50)]
        plan += [{"seg_valid": 1, "seg_session": sessions[0], "seg_dup": 0, "seg_delivered": 1,
                  "field_drop": 1}] * 4
        plan += generator.timer_sweep()
        plan += [generator.cycle(0.5) for _ in range(100)]
        harness.stimulus += plan
        while harness.stimulus:
            key = rng.choice(keys)
            if rng.random() < 0.25:
                await clear_counter(harness, model, key)
            else:
                await check_counter(harness, model, key)
                reads += 1
        await harness.cycles(40)
        for key in keys:
            await check_counter(harness, model, key)
        dut._log.info("phase %d: %d stimulus cycles so far, %d host reads", phase, len(harness.applied), reads)

    # Check exact counters when quiet
    exact = 0
    for key in keys:
        clear_start, clear_end = model.clears[key]
        events = model.events.get(key, [])
        if any(clear_start - 2 < cycle < clear_end + 2 for cycle, _ in events):
            continue
        value = await check_counter(harness, model, key)
        expect = sum(amount for cycle, amount in events if cycle >= clear_end + 2)
        assert value == expect, f"counter {key}: {value} != {expect}"
        exact += 1
    dut._log.info("%d counters matched exactly", exact)


@cocotb.test(**WATCHDOG)
async def test_counter_clear_meets_increment(dut):
    """Clear counters while their own increments arrive in the cycles around the clear."""
    harness = await setup(dut, 25)
    rng = harness.rng
    session = harness.sessions - 1
    model = CounterModel(harness)
    keys = [(session, ORDERS_REFUSED), (session, SEGMENTS_RECEIVED), ("field",)]
    for key in keys:
        await clear_counter(harness, model, key)
    for trial in range(40):
        # Refuse every 3 cycles, send every 15
        plan = []
        for index in range(120):
            values = {"field_drop": int(rng.random() < 0.6)}
            if index % 3 == 0 and rng.random() < 0.8:
                values.update(result_valid=1, result_code=2, result_session=session, result_length=0)
            if index % 15 == 0:
                values.update(seg_valid=1, seg_session=session, seg_dup=0, seg_delivered=0)
            plan.append(values)
        harness.stimulus += plan
        key = rng.choice(keys)
        await harness.cycles(rng.randint(0, 20))
        await clear_counter(harness, model, key)
        while harness.stimulus:
            await harness.cycles(1)
        await harness.cycles(20)
        for key in keys:
            await check_counter(harness, model, key)
    dut._log.info("clears met increments in 40 trials")


@cocotb.test(**WATCHDOG)
async def test_reset_mid_traffic(dut):
    """Reset with increments queued, a FIN waiting and an open running, then work again."""
    harness = await setup(dut, 26)
    rng = harness.rng
    sessions = [0, harness.sessions - 1]
    generator = SourceGenerator(rng, sessions)

    # Leave state everywhere
    await harness.write_okay(RTO_MIN, 7)
    await harness.write_okay(ERROR_ENABLE, 0x3F)
    await harness.write_okay(EVENT_ENABLE, 0x1F)
    harness.table[1 % harness.sessions]["state"] = ESTABLISHED
    harness.fin_ready_chance = 0.0
    await harness.command(2, 1 % harness.sessions)
    assert await harness.wait_idle() == RESULT_DONE
    harness.stimulus += [generator.burst(sessions[0])] + [generator.cycle(1.0) for _ in range(40)]
    await harness.cycles(2)
    assert int(dut.m_fin_req_valid.value)
    dut.rst.value = 1
    harness.in_reset = True
    await harness.cycles(3)
    harness.stimulus.clear()
    dut.rst.value = 0
    harness.in_reset = False
    await harness.cycles(1)
    harness.fin_ready_chance = 1.0
    harness.clear_table()

    # Nothing leaves after reset
    mark = harness.mark()
    fins = len(harness.fin_requests)
    for _ in range(30):
        await harness.cycles(1)
        assert not int(dut.m_fin_req_valid.value) and not int(dut.irq.value)
    assert not harness.since(mark, "state_writes") and not harness.since(mark, "requests")
    assert len(harness.fin_requests) == fins
    assert await harness.read_okay(RTO_MIN) == 1000
    for addr in [ERROR_STATUS, ERROR_ENABLE, EVENT_ENABLE, IRQ_STATUS, FIELD_DROPS, COMMAND_STATUS]:
        assert await harness.read_okay(addr) == 0, f"0x{addr:06x} after reset"
    assert await harness.read_okay(session_register(1 % harness.sessions, 0x1C)) == 0

    # Counting works after reset
    model = CounterModel(harness)
    keys = counter_keys(sessions)
    for key in keys:
        await clear_counter(harness, model, key)
    harness.stimulus += [generator.cycle(0.5) for _ in range(100)]
    while harness.stimulus:
        await harness.cycles(10)
    await harness.cycles(40)
    for key in keys:
        await check_counter(harness, model, key)
    dut._log.info("reset in mid-traffic checked")


@cocotb.test(**WATCHDOG)
async def test_counter_read_first_cycle_after_reset(dut):
    """Hold a counter read through reset and take its answer right after."""
    harness = await setup(dut, 27)
    model = CounterModel(harness)
    key = (0, SEGMENTS_RECEIVED)
    await clear_counter(harness, model, key)
    harness.stimulus += [{"seg_valid": 1, "seg_session": 0, "seg_dup": 0, "seg_delivered": 0}] * 5
    await harness.cycles(20)
    dut.rst.value = 1
    harness.in_reset = True
    # Drive the read after reset rises, because the AXI master idles its channels then
    await harness.cycles(1)
    dut.s_axil_araddr.value = key_address(key)
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    await harness.cycles(3)
    dut.rst.value = 0
    harness.in_reset = False
    await FallingEdge(dut.clk)
    assert not int(dut.s_axil_arready.value), "arready in the first cycle after reset"
    for cycle in range(40):
        await FallingEdge(dut.clk)
        if int(dut.s_axil_arready.value):
            await RisingEdge(dut.clk)
            dut.s_axil_arvalid.value = 0
        if int(dut.s_axil_rvalid.value):
            assert int(dut.s_axil_rdata.value) == 5 and int(dut.s_axil_rresp.value) == OKAY
            break
    else:
        raise AssertionError("no counter read answer after reset")
    dut.s_axil_rready.value = 0
    await RisingEdge(dut.clk)
    dut._log.info("counter read answered %d cycles after reset", cycle + 2)


def every_source(session, other, result_code, length):
    """One cycle with every counter and timer source valid."""
    return {"result_valid": 1, "result_code": result_code, "result_session": session,
            "result_length": length, "seg_valid": 1, "seg_session": session, "seg_dup": 1,
            "seg_delivered": length + 60, "drop_valid": 1, "drop_reason": 10, "drop_session_valid": 1,
            "drop_session": other, "rtx_sent_valid": 1, "rtx_sent_session": session,
            "rtx_fast_valid": 1, "rtx_fast_session": other, "rto_valid": 1, "rto_session": session,
            "expire_valid": 1, "expire_session": other, "expire_code": EXPIRE_RTX_GIVE_UP,
            "field_drop": 1, "decision_drop": 1}


@cocotb.test(**WATCHDOG)
async def test_sources_first_cycle_after_reset(dut):
    """Pulse every source in the first two cycles a source can after reset and clear a counter at once."""
    harness = await setup(dut, 30)
    sessions = sorted({0, harness.sessions - 1})
    other = sessions[-1]
    keys = counter_keys(sessions)
    model = CounterModel(harness)
    for key in keys:
        await clear_counter(harness, model, key)
    dut._log.info("%d counters cleared before reset", len(keys))

    # Pulse every source in the second and third cycles after reset. The first cycle carries no
    # event, because the sources are reset with control. The sessions swap in the third cycle, because
    # a timer fires a session again only after its last expiry was counted.
    dut.rst.value = 1
    harness.in_reset = True
    await harness.cycles(3)
    harness.stimulus += [{}, every_source(0, other, 0, 40), every_source(other, 0, 0, 24)]
    reset_cycle = harness.cycle
    first = harness.cycle + 1
    dut.rst.value = 0
    harness.in_reset = False
    for key in keys:
        if len(key) == 1 or key[0] == "drop":
            model.clear(key, reset_cycle, reset_cycle)

    # Clear a counter while the increments are queued
    cleared = (0, ORDERS_LAUNCHED)
    await clear_counter(harness, model, cleared)
    dut._log.info("clear of ORDERS_LAUNCHED answered in cycle %d, reset ended in cycle %d",
                  harness.cycle, first)
    pulsed = [cycle for cycle, values in harness.applied if cycle >= first and values.get("result_valid")]
    assert pulsed[:2] == [first + 1, first + 2], pulsed

    await harness.cycles(40)
    for key in keys:
        value = await check_counter(harness, model, key)
        if key != cleared:
            low, high = model.bounds(key, harness.cycle, harness.cycle)
            assert low == high == value, f"counter {key}: {value}, expected {low}"
    dut._log.info("the pulses of both cycles were counted on %d counters", len(keys))

    # Count on after the clear
    harness.stimulus += [every_source(0, other, 2, 0)] + [{}] * 30
    while harness.stimulus:
        await harness.cycles(1)
    await harness.cycles(20)
    for key in keys:
        await check_counter(harness, model, key)
    dut._log.info("counting goes on after the clear")


def fin_outcome(state):
    """State after launch reports the FIN sent."""
    return {ESTABLISHED: FIN_WAIT_1, CLOSE_WAIT: LAST_ACK}.get(state, state)


@cocotb.test(**WATCHDOG)
async def test_state_sources_random(dut):
    """Parser events, timer expiries and sent FINs in the same cycles, against a cycle model."""
    harness = await setup(dut, 28)
    rng = harness.rng
    sessions = list(range(min(harness.sessions, 4)))
    states = {session: rng.choice(ALL_STATES) for session in sessions}
    closing = {session: int(states[session] in (ESTABLISHED, CLOSE_WAIT)) for session in sessions}
    for session in sessions:
        harness.table[session]["state"] = states[session]
        harness.table[session]["closing"] = closing[session]

    # Plan inputs and step the model
    pending = set()
    expire_codes = {}
    fins = []
    blocked = {}
    reopens = {}
    expect_writes, expect_resets, expect_requests = [], [], []
    plan = []
    for index in range(400):
        values = {}
        if index in reopens:
            session, state = reopens.pop(index)
            values["_reopen"] = (session, state)
            states[session] = state
            closing[session] = 0
        free = [session for session in sessions if blocked.get(session, -1) < index]
        if free and rng.random() < 0.35:
            values.update(ev_valid=1, ev_session=rng.choice(free),
                          ev_code=rng.choice([EVENT_SYN_ACK, EVENT_FIN, EVENT_RST, EVENT_FIN_ACKED]))
        session = rng.choice(sessions)
        if rng.random() < 0.3 and session not in pending and session in free:
            values.update(expire_valid=1, expire_session=session, expire_code=rng.randint(1, 3))
        if free and rng.random() < 0.15 and not fins:
            values.update(fin_done_valid=1, fin_done_session=rng.choice(free))
        if index > 350:
            values = {key: value for key, value in values.items() if key == "_reopen"}
        plan.append(values)

        # Apply the parser event, expiries, then FINs
        owner = None
        if values.get("ev_valid"):
            owner = ("event", values["ev_session"], values["ev_code"])
        elif pending:
            session = min(pending)
            pending.discard(session)
            owner = ("expire", session, expire_codes[session])
        elif fins:
            owner = ("fin", fins.pop(0), None)
        if owner:
            kind, session, code = owner
            state = states[session]
            if kind == "fin":
                after = fin_outcome(state)
            else:
                after = close_outcome(state, kind, code)[0]
            keep = 0 if after == CLOSED else closing[session]
            if after != state:
                expect_writes.append((session, after, keep))
                reset = after == CLOSED and (kind == "event" and code == EVENT_RST or
                                             kind == "expire" and code != EXPIRE_TIME_WAIT)
                if reset:
                    expect_resets.append(session)
                if reset and kind == "expire":
                    expect_requests.append((session, REQUEST_RST))
                if kind == "fin":
                    expect_requests.append((session, REQUEST_FIN))
            states[session] = after
            closing[session] = keep
            if after == CLOSED and state != CLOSED and index < 330:
                # Reopen once CLOSED has landed
                blocked[session] = index + 8
                reopens[index + 6] = (session, rng.choice([SYN_SENT, ESTABLISHED, CLOSE_WAIT,
                                                           FIN_WAIT_1, LAST_ACK]))
        if values.get("expire_valid"):
            pending.add(values["expire_session"])
            expire_codes[values["expire_session"]] = values["expire_code"]
        if values.get("fin_done_valid"):
            fins.append(values["fin_done_session"])

    mark = harness.mark()
    for values in plan:
        reopen = values.pop("_reopen", None)
        if reopen:
            harness.table[reopen[0]]["state"] = reopen[1]
            harness.table[reopen[0]]["closing"] = 0
        harness.stimulus.append(values)
        await FallingEdge(dut.clk)
    await harness.cycles(20)
    writes = [w[1:] for w in harness.since(mark, "state_writes")]
    assert writes == expect_writes, f"state writes differ at {next((i for i, (a, b) in enumerate(zip(writes, expect_writes)) if a != b), min(len(writes), len(expect_writes)))}"
    assert [r[1] for r in harness.since(mark, "resets")] == expect_resets
    assert [r[1:] for r in harness.since(mark, "requests")] == expect_requests
    dut._log.info("%d state changes from three sources matched the model", len(writes))


# First cycle after the check of an open in which the open tests for quiet (Interface specification,
# Opening a session), and how long the bench holds a request, order or resend that meets it
QUIET_START = 7
QUIET_HOLD = 20


async def timed_open(harness, session, config, windows=(), expire=None, gap=0, reply_delay=None):
    """Open a session with its check in a planned cycle and return when each step of the open came.

    windows are (kind, offset) pairs: a pending bit, an order in flight or an offered resend of the
    session from offset cycles after the check, held for QUIET_HOLD cycles. expire is a timer expiry
    code that closes the session gap cycles before the check, and reply_delay makes a reply of the
    old connection pending that many cycles after its CLOSED write.
    """
    other = 0 if session else 1
    assert harness.table[other]["state"] == CLOSED
    await harness.configure(config)
    await harness.cycles(2)
    start = harness.cycle + 2
    release = start + 40

    # Hold the table port with parser non-events of another session, so the check comes after the release
    block = {"ev_valid": 1, "ev_session": other, "ev_code": 0}
    for cycle in range(start, release):
        harness.plan[cycle] = dict(block)
    closed = None
    if expire is None:
        check = release + 1
    else:
        # Let the expiry take the port at the release and the open gap cycles later
        harness.plan[release - 4].update(expire_valid=1, expire_session=session, expire_code=expire)
        for cycle in range(release + 1, release + 1 + gap):
            harness.plan[cycle] = dict(block)
        closed = release + 2
        check = closed + gap
    for kind, offset in windows:
        harness.windows.append((kind, session, check + offset, check + offset + QUIET_HOLD - 1))
    if reply_delay is not None:
        harness.windows.append(("pending", session, closed + reply_delay, closed + reply_delay + QUIET_HOLD - 1))

    # Run the open
    mark = harness.mark()
    checks = len(harness.checks)
    await harness.command(1, session)
    while harness.cycle < check + QUIET_HOLD + 60:
        await harness.cycles(1)
    result = await harness.wait_idle()
    assert harness.checks[checks:] == [check], f"check in cycles {harness.checks[checks:]}, planned {check}"
    assert result == RESULT_DONE, f"open gave result {result}"
    old = None
    if expire is not None:
        closes = [write for write in harness.since(mark, "state_writes") if write[1:3] == (session, CLOSED)]
        assert [write[0] for write in closes] == [closed], f"CLOSED writes {closes}, planned {closed}"
        old = closed + 1
    harness.check_open(mark, session, config, after=old)

    # Find the first quiet cycle of the tested ones
    quiet = check + QUIET_START
    while any(session in harness.window_hits(kind, quiet) for kind in ["pending", "inflight", "offer"]):
        quiet += 1
    keys = [cam[0] for cam in harness.since(mark, "cam_writes") if cam[1:3] == (session, 1)]
    harness.windows.clear()
    harness.request_hold = 0
    return {
        "check": check,
        "quiet": quiet,
        "init": harness.since(mark, "init_writes")[0]["cycle"],
        "key": keys[0],
        "header": harness.since(mark, "header_writes")[0][0],
    }


@cocotb.test(**WATCHDOG)
async def test_open_quiet_window(dut):
    """Hold an open for a request of the old connection that is pending up to 7 cycles after its check."""
    harness = await setup(dut, 29)
    session = harness.sessions - 1

    # Time an open that meets nothing
    base = await timed_open(harness, session, harness.random_config())
    latency = base["init"] - base["check"]
    assert latency > QUIET_START, f"init {latency} cycles after the check, before the quiet test"
    dut._log.info("open with nothing pending: init %d cycles after the check", latency)
    harness.table[session]["state"] = CLOSED

    # Sweep a pending bit, then an order in flight and a resend, and the old connection's replies
    cases = [(f"pending at check{offset:+d}", {"windows": [("pending", offset)]}) for offset in range(-2, 11)]
    cases += [("order in flight at check+7", {"windows": [("inflight", QUIET_START)]}),
              ("resend offered at check+7", {"windows": [("offer", QUIET_START)]})]
    for code, gap in [(EXPIRE_RTX_GIVE_UP, 0), (EXPIRE_RTX_GIVE_UP, 1), (EXPIRE_RTX_GIVE_UP, 2),
                      (EXPIRE_KEEPALIVE_GIVE_UP, 0)]:
        name = "retransmit" if code == EXPIRE_RTX_GIVE_UP else "keepalive"
        cases.append((f"{name} give-up RST, CLOSED write at check-{gap}",
                      {"expire": code, "gap": gap, "rst": True}))
    for delay in [QUIET_START - 1, QUIET_START]:
        cases.append((f"TIME_WAIT expiry, reply pending {delay} cycles after CLOSED",
                      {"expire": EXPIRE_TIME_WAIT, "reply_delay": delay}))

    failures = []
    for label, case in cases:
        if "expire" in case:
            harness.table[session]["state"] = TIME_WAIT if case["expire"] == EXPIRE_TIME_WAIT else ESTABLISHED
        if case.pop("rst", False):
            harness.request_hold = QUIET_HOLD
        times = await timed_open(harness, session, harness.random_config(), **case)
        check, quiet = times["check"], times["quiet"]
        steps = ", ".join(f"{name} at check+{times[name] - check}" for name in ["init", "key", "header"])
        dut._log.info("%s: quiet from check+%d, %s", label, quiet - check, steps)

        # Nothing of the open before its quiet cycle, then no more delay than a whole open
        early = [name for name in ["init", "key", "header"] if times[name] <= quiet]
        if early:
            failures.append(f"{label}: {', '.join(early)} before the quiet cycle check+{quiet - check}")
        elif quiet == check + QUIET_START and times["init"] - check != latency:
            failures.append(f"{label}: init at check+{times['init'] - check} with the tested cycles quiet, "
                            f"expected check+{latency}")
        elif times["init"] - quiet > latency:
            failures.append(f"{label}: init {times['init'] - quiet} cycles after the quiet cycle")
        harness.table[session]["state"] = CLOSED

    for failure in failures:
        dut._log.error("%s", failure)
    assert not failures, f"{len(failures)} of {len(cases)} opens broke the quiet rule"
    dut._log.info("%d opens against requests of the old connection checked", len(cases))


CTRL_SOURCES = ["coa_ram_1r1w.v", "coa_fifo.v", "coa_ctrl_config.v", "coa_ctrl_regs.v", "coa_ctrl_open.v",
                "coa_ctrl_state.v", "coa_ctrl_cmd.v", "coa_ctrl_counters.v", "coa_ctrl.v"]
CTRL_CHECKERS = ["coa_fifo_checker.sv", "coa_ctrl_checker.sv", "coa_ctrl_config_checker.sv",
                 "coa_ctrl_regs_checker.sv", "coa_ctrl_state_checker.sv", "coa_ctrl_cmd_checker.sv",
                 "coa_ctrl_counters_checker.sv"]


@pytest.mark.parametrize("build", ["small", "large"])
def test_ctrl_runner(build):
    from sim import LARGE, RTL, SMALL, run

    parameters = SMALL if build == "small" else LARGE
    checkers = ROOT / "dv" / "checkers"
    run(
        top="coa_ctrl",
        sources=[RTL / name for name in CTRL_SOURCES] + [ROOT / "dv" / "models" / "fakeregfile_128x64.v"] +
        [checkers / name for name in CTRL_CHECKERS],
        test_module="test_ctrl",
        build_name=f"ctrl/{build}",
        parameters=parameters,
        test_dir=Path(__file__).resolve().parent,
    )
