# Receive, register and reset test bench

import os
import random
import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from clock_reset import power_up  # noqa: E402
from tb import model as m  # noqa: E402
from tb import sender_model as sm  # noqa: E402
from tb.mac import RxSource, TxMac  # noqa: E402
from tb.pcap import Capture, write_and_check  # noqa: E402

CLOCK_PS = 3103
LOCAL_MAC = 0x02AA00000001
LOCAL_IP = 0x0A000001
REMOTE_MAC = 0x02BB00000002
REMOTE_IP_BASE = 0x0A000100
LOCAL_PORT_BASE = 40000
REMOTE_PORT = 9001


def frame_text(frame):
    """One line for a transmitted frame or frame bytes: its first-beat cycle where known, ports, flags,
    sequence numbers, window and payload length."""
    data = frame if isinstance(frame, (bytes, bytearray)) else frame.data
    seg = m.parse_frame(data)
    if seg is None:
        return f"{len(data)} bytes, not TCP"
    cycle = f"cycle {frame.start_cycle} " if hasattr(frame, "start_cycle") else ""
    return (f"{cycle}{seg.sport}->{seg.dport} flags 0x{seg.flags:02x} seq 0x{seg.seq:08x} ack 0x{seg.ack:08x}"
            f" win {seg.window} len {len(seg.payload)}")


class BenchError(AssertionError):
    pass


@dataclass
class HostPacket:
    dest: int
    data: bytes
    start_cycle: int
    end_cycle: int


@dataclass
class Result:
    cycle: int
    code: int
    session: int
    seq: int
    length: int

    def key(self):
        return (self.code, self.session, self.seq, self.length)


@dataclass
class Peer:
    """Remote end of one session as the tests drive it."""

    session: int
    remote_mac: int
    remote_ip: int
    remote_port: int
    local_port: int
    seq: int = 0
    window: int = 8192
    received: bytearray = field(default_factory=bytearray)


@dataclass
class Trigger:
    session: int
    template: int
    decisions: dict = field(default_factory=dict)
    fields: dict = field(default_factory=dict)
    cycle: int = -1


class Bench:
    """Cycle loop, port drivers and monitors for the receive, register and reset tests."""

    def __init__(self, dut, seed=1, host_ready=1.0, tx_backpressure=0.0, pacing=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.seed = seed
        self.build = m.build_for_session_width(len(dut.s_trig_session))
        self.model = m.EngineModel(self.build)
        self.log = dut._log
        self.cycle = 0
        self.in_reset = False
        self.host_ready = host_ready
        self.host_stall = False
        self.tx = TxMac(rng=random.Random(seed + 1), backpressure=tx_backpressure, pacing=pacing)
        self.rx = RxSource(rng=random.Random(seed + 2), gap_min=0, gap_max=0)
        self.host_packets = []
        self.host_current = None
        self.host_bytes_out = 0
        self.results = []
        self.errors = []
        self.triggers = []
        self.trigger_active = None
        self.strobes = {}
        self.ready_log = {}
        self.record_ready = False
        self.peers = {}
        self.frame_cursor = 0
        self.host_cursor = 0
        self.result_cursor = 0
        self.delivered_total = 0
        self.rx_stall = 0.0
        self.rx_gap = (21, 30)
        self.rx_pad = False
        self.fifo_room = False
        self.reset_left = 0
        self.driving_reset = False
        self.reset_done = Event()
        self.raw_axil = False

    # Start and reset

    async def start(self, reset_cycles=8, raw_axil=False):
        dut = self.dut
        # Drive reset before the first rising edge, which comes half a period in
        dut.rst.value = 1
        Clock(dut.clk, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2).start(start_high=False)
        self._idle_inputs()
        self.raw_axil = raw_axil
        self.raw_ops = []
        self.raw_active = {}
        if not raw_axil:
            self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst)
        cocotb.start_soon(self._loop())
        self.begin_reset(reset_cycles)
        await self.wait_reset_end()

    async def power_up(self, requests=(), triggers=()):
        """Start from the power-up state with rst high at the first rising edge only.

        Raw register requests (kind, address, data) and triggers (session, template) are presented from
        the first cycle after the reset; return the request records and the triggers.
        """
        dut = self.dut
        power_up(dut)
        Clock(dut.clk, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2).start(start_high=False)
        self._idle_inputs()
        self.raw_axil = True
        self.raw_ops = []
        self.raw_active = {}
        self.begin_reset(0)

        # Let the first drive end the reset, because rst is already high for the first edge
        self.driving_reset = True
        ops = [self.raw_request(kind, address, data) for kind, address, data in requests]
        queued = [self.trigger(session, template) for session, template in triggers]
        cocotb.start_soon(self._loop())

        # Check the readies in the reset cycle, which the loop does not sample
        await Timer(1, "ns")
        readies = [int(ready.value) for ready in (dut.s_trig_ready, dut.s_axis_rx_tready, dut.s_axil_awready,
                                                  dut.s_axil_wready, dut.s_axil_arready)]
        if any(readies):
            self._error(f"a ready is high in the power-up reset cycle: {readies}")
        await self.wait_reset_end()
        return ops, queued

    def _idle_inputs(self):
        dut = self.dut
        for name in ("s_trig_valid", "s_trig_session", "s_trig_template", "s_field_valid",
                     "s_field_offset", "s_field_data", "s_decision_commit", "s_decision_abort",
                     "s_axis_rx_tvalid", "s_axis_rx_tdata", "s_axis_rx_tkeep", "s_axis_rx_tlast",
                     "s_axis_rx_tuser", "s_axil_awaddr", "s_axil_awvalid", "s_axil_wdata",
                     "s_axil_wstrb", "s_axil_wvalid", "s_axil_bready", "s_axil_araddr",
                     "s_axil_arvalid", "s_axil_rready"):
            getattr(dut, name).value = 0
        dut.m_axis_tx_tready.value = 1
        dut.m_axis_host_tready.value = 1

    def begin_reset(self, cycles=8):
        """Assert rst from the next cycle for the given number of cycles and drop queued work."""
        self.log.info("cycle %d: reset for %d cycles", self.cycle, cycles)
        self.reset_left = cycles
        self.reset_done = Event()
        self.trigger_active = None
        self.triggers = []
        self.strobes.clear()
        self.rx.queue.clear()

    async def wait_reset_end(self):
        """Return in the first cycle after reset, after that cycle's inputs are driven."""
        await self.reset_done.wait()

    async def reset(self, cycles=8):
        self.begin_reset(cycles)
        await self.wait_reset_end()

    def _reset_ended(self):
        self.model.reset()
        self.rx.current = None
        self.delivered_total = self.host_bytes_out
        self.reset_end = self.cycle
        self.log.info("cycle %d: first cycle after reset", self.cycle)
        self.reset_done.set()

    # Cycle loop

    async def _loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            self._drive()
            await ReadOnly()
            self._sample()

    def _drive(self):
        dut = self.dut
        cycle = self.cycle

        # Drive reset
        if self.reset_left > 0:
            dut.rst.value = 1
            self.reset_left -= 1
            self.driving_reset = True
        else:
            dut.rst.value = 0
            if self.driving_reset:
                self.driving_reset = False
                self._reset_ended()
        in_reset = self.driving_reset

        # Drive the receive stream
        if in_reset and self.rx.current is None:
            beat = (0, 0, 0, 0, 0)
        else:
            beat = self.rx.drive(cycle)
            if beat[0] and self.rx.offset and self.rx_stall and self.rng.random() < self.rx_stall:
                self.rx.beat = None
                beat = (0, 0, 0, 0, 0)
        dut.s_axis_rx_tvalid.value = beat[0]
        dut.s_axis_rx_tdata.value = beat[1]
        dut.s_axis_rx_tkeep.value = beat[2]
        dut.s_axis_rx_tlast.value = beat[3]
        dut.s_axis_rx_tuser.value = beat[4]

        # Drive MAC and host readiness
        dut.m_axis_tx_tready.value = int(self.tx.ready(cycle))
        if self.host_stall:
            host = 0
        else:
            host = int(self.host_ready >= 1.0 or self.rng.random() < self.host_ready)
        dut.m_axis_host_tready.value = host

        # Drive the trigger
        if self.trigger_active is None and self.triggers and not in_reset:
            self.trigger_active = self.triggers.pop(0)
        if self.trigger_active is not None:
            dut.s_trig_valid.value = 1
            dut.s_trig_session.value = self.trigger_active.session
            dut.s_trig_template.value = self.trigger_active.template
        else:
            dut.s_trig_valid.value = 0

        # Drive fields and decisions
        strobe = self.strobes.pop(cycle, {})
        if "field" in strobe:
            offset, data = strobe["field"]
            dut.s_field_valid.value = 1
            dut.s_field_offset.value = offset
            dut.s_field_data.value = data
        else:
            dut.s_field_valid.value = 0
        dut.s_decision_commit.value = int(strobe.get("decision") == "commit")
        dut.s_decision_abort.value = int(strobe.get("decision") == "abort")

        # Drive raw AXI4-Lite requests
        if self.raw_axil:
            self._drive_raw_axil(in_reset)

    def _drive_raw_axil(self, in_reset):
        dut = self.dut
        if not in_reset:
            for op in list(self.raw_ops):
                if op["start"] <= self.cycle and op["kind"] not in self.raw_active:
                    op["active"] = self.cycle
                    self.raw_active[op["kind"]] = op
                    self.raw_ops.remove(op)
        write = self.raw_active.get("write")
        read = self.raw_active.get("read")

        # Present address and data
        lag = write["lag"] if write else 0
        aw_on = bool(write) and not write["aw_done"] and self.cycle >= write["active"] + max(lag, 0)
        w_on = bool(write) and not write["w_done"] and self.cycle >= write["active"] + max(-lag, 0)
        dut.s_axil_awvalid.value = int(aw_on)
        dut.s_axil_wvalid.value = int(w_on)
        if write:
            dut.s_axil_awaddr.value = write["addr"]
            dut.s_axil_wdata.value = write["data"]
            dut.s_axil_wstrb.value = write["strobe"]
        dut.s_axil_arvalid.value = int(bool(read) and not read["ar_done"])
        if read:
            dut.s_axil_araddr.value = read["addr"]

        # Hold responses back
        dut.s_axil_bready.value = int(not write or write["b_seen"] >= write["resp_wait"])
        dut.s_axil_rready.value = int(not read or read["r_seen"] >= read["resp_wait"])

    def _sample_raw_axil(self):
        dut = self.dut
        write = self.raw_active.get("write")
        read = self.raw_active.get("read")
        if write:
            if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
                write["aw_done"] = True
                write["aw_cycle"] = self.cycle
            if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
                write["w_done"] = True
                write["w_cycle"] = self.cycle
        if write and int(dut.s_axil_bvalid.value) and not int(dut.s_axil_bready.value):
            write["b_seen"] += 1
        elif int(dut.s_axil_bvalid.value):
            if not write or not (write["aw_done"] and write["w_done"]):
                self._error("write response without a request")
            else:
                write["resp"] = int(dut.s_axil_bresp.value)
                write["b_cycle"] = self.cycle
                write["event"].set()
                del self.raw_active["write"]
        if read and int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
            read["ar_done"] = True
            read["ar_cycle"] = self.cycle
        if read and int(dut.s_axil_rvalid.value) and not int(dut.s_axil_rready.value):
            read["r_seen"] += 1
        elif int(dut.s_axil_rvalid.value):
            if not read or not read["ar_done"]:
                self._error("read response without a request")
            else:
                read["resp"] = int(dut.s_axil_rresp.value)
                read["data"] = int(dut.s_axil_rdata.value)
                read["r_cycle"] = self.cycle
                read["event"].set()
                del self.raw_active["read"]

    def raw_request(self, kind, addr, data=0, strobe=0xF, start=0, lag=0, resp_wait=0):
        """Queue a raw AXI4-Lite access that starts no earlier than cycle start.

        lag delays the address (positive) or the data (negative) of a write by that many cycles, and
        resp_wait holds bready or rready low for that many cycles of response valid.
        """
        op = {"kind": kind, "addr": addr, "data": data, "strobe": strobe, "start": start,
              "aw_done": kind != "write", "w_done": kind != "write", "ar_done": kind != "read",
              "lag": lag, "resp_wait": resp_wait, "b_seen": 0, "r_seen": 0, "event": Event()}
        self.raw_ops.append(op)
        return op

    def _sample(self):
        dut = self.dut
        cycle = self.cycle
        self.in_reset = bool(dut.rst.value)

        if self.record_ready:
            self.ready_log[cycle] = {
                "rst": int(dut.rst.value),
                "trig": int(dut.s_trig_ready.value),
                "rx": int(dut.s_axis_rx_tready.value),
                "aw": int(dut.s_axil_awready.value),
                "w": int(dut.s_axil_wready.value),
                "ar": int(dut.s_axil_arready.value),
                "tx_valid": int(dut.m_axis_tx_tvalid.value),
                "host_valid": int(dut.m_axis_host_tvalid.value),
                "result_valid": int(dut.m_result_valid.value),
            }

        # Transmit stream
        self.tx.sample(cycle, int(dut.m_axis_tx_tvalid.value), int(dut.m_axis_tx_tdata.value),
                       int(dut.m_axis_tx_tkeep.value), int(dut.m_axis_tx_tlast.value),
                       int(dut.m_axis_tx_tuser.value), in_reset=self.in_reset)

        # Receive stream
        self.rx.sample(cycle, int(dut.s_axis_rx_tready.value) and not self.in_reset)

        # Host stream
        self._sample_host(cycle)

        # Raw register port
        if self.raw_axil:
            self._sample_raw_axil()

        # Results
        if int(dut.m_result_valid.value):
            result = Result(cycle, int(dut.m_result_code.value), int(dut.m_result_session.value),
                            int(dut.m_result_seq.value), int(dut.m_result_length.value))
            self.results.append(result)
            self.log.info("cycle %d: result code %d session %d seq 0x%08x length %d",
                          cycle, result.code, result.session, result.seq, result.length)
            if result.code not in m.RESULT_CODES:
                self._error(f"undefined result code {result.code}")

        # Trigger handshake
        if self.trigger_active is not None and int(dut.s_trig_valid.value) and \
                int(dut.s_trig_ready.value):
            trigger = self.trigger_active
            trigger.cycle = cycle
            self.trigger_active = None
            for offset, decision in trigger.decisions.items():
                self.strobes.setdefault(cycle + offset, {})["decision"] = decision
            for offset, value in trigger.fields.items():
                self.strobes.setdefault(cycle + offset, {})["field"] = value
            self.log.info("cycle %d: trigger session %d template %d", cycle, trigger.session,
                          trigger.template)

    def _sample_host(self, cycle):
        dut = self.dut
        valid = int(dut.m_axis_host_tvalid.value)
        if self.in_reset:
            if self.host_current is not None:
                self.log.info("cycle %d: host packet cut by reset after %d bytes", cycle,
                              len(self.host_current.data))
                self.host_current = None
            return
        if not (valid and int(dut.m_axis_host_tready.value)):
            return
        keep = int(dut.m_axis_host_tkeep.value)
        last = int(dut.m_axis_host_tlast.value)
        dest = int(dut.m_axis_host_tdest.value)
        if keep not in (0x1, 0x3, 0x7, 0xF) or (not last and keep != 0xF):
            self._error(f"host tkeep {keep:x} (tlast {last})")
        lanes = int(dut.m_axis_host_tdata.value).to_bytes(4, "little")
        count = {0x1: 1, 0x3: 2, 0x7: 3}.get(keep, 4)
        if self.host_current is None:
            self.host_current = HostPacket(dest, b"", cycle, -1)
        elif self.host_current.dest != dest:
            self._error(f"host tdest changed inside a packet ({self.host_current.dest} to {dest})")
        self.host_current.data += lanes[:count]
        self.host_bytes_out += count
        if last:
            self.host_current.end_cycle = cycle
            self.host_packets.append(self.host_current)
            self.log.info("cycle %d: host packet session %d, %d bytes", cycle, dest,
                          len(self.host_current.data))
            self.host_current = None

    def _error(self, text):
        message = f"cycle {self.cycle}: {text}"
        self.log.error(message)
        self.errors.append(message)

    # Waiting

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def wait_until(self, predicate, timeout, what):
        start = self.cycle
        while not predicate():
            if self.cycle - start > timeout:
                raise BenchError(f"cycle {self.cycle}: timed out after {timeout} cycles waiting for {what}")
            await RisingEdge(self.dut.clk)

    async def settle(self, quiet=60, timeout=4000):
        """Wait until the receive source is empty and nothing moved on tx or host for quiet cycles."""
        await self.wait_until(self.rx.idle, timeout, "receive source to drain")
        last_activity = self.cycle
        start = self.cycle
        while self.cycle - last_activity < quiet:
            if self.cycle - start > timeout:
                raise BenchError(f"cycle {self.cycle}: block did not go quiet")
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            dut = self.dut
            if int(dut.m_axis_tx_tvalid.value) or self.tx.current is not None or \
                    (int(dut.m_axis_host_tvalid.value) and not self.host_stall):
                last_activity = self.cycle
        await RisingEdge(self.dut.clk)

    # Register access

    async def read(self, addr):
        if self.raw_axil:
            op = self.raw_request("read", addr, start=self.cycle)
            await op["event"].wait()
            return op["resp"], op["data"]
        response = await self.axil.read(addr, 4)
        return int(response.resp), int.from_bytes(response.data, "little")

    async def write(self, addr, data, strobe=0xF):
        """Write with a contiguous strobe pattern; returns the response."""
        if self.raw_axil:
            op = self.raw_request("write", addr, data, strobe, start=self.cycle)
            await op["event"].wait()
            return op["resp"]
        lanes = [i for i in range(4) if strobe >> i & 1]
        first, count = lanes[0], len(lanes)
        payload = data.to_bytes(4, "little")[first:first + count]
        response = await self.axil.write(addr + first, payload)
        return int(response.resp)

    async def write_checked(self, addr, data):
        expected = self.model.write(addr, data)
        resp = await self.write(addr, data)
        if expected is not None and resp != expected:
            raise BenchError(f"write 0x{addr:06x}: response {resp}, expected {expected}")
        return resp

    async def expect_read(self, addr, what=""):
        """Read a register and compare it with the model's known bits."""
        exp_resp, exp_data, mask = self.model.read(addr)
        resp, data = await self.read(addr)
        if exp_resp is not None and resp != exp_resp:
            raise BenchError(f"read 0x{addr:06x} {what}: response {resp}, expected {exp_resp}")
        if (data ^ exp_data) & mask:
            raise BenchError(f"cycle {self.cycle}: read 0x{addr:06x} {what}: 0x{data:08x}, "
                             f"expected 0x{exp_data:08x} under mask 0x{mask:08x}")
        return data

    async def session_register(self, session, register):
        return (await self.read(m.SESSION_BASE + m.SESSION_STRIDE * session + register))[1]

    async def check_session(self, session, registers=None):
        """Compare a session's status registers with the model."""
        registers = registers or (m.SESSION_STATE, m.SESSION_SND_UNA, m.SESSION_SND_NXT,
                                  m.SESSION_SND_WND, m.SESSION_RCV_NXT, m.SESSION_PEER,
                                  m.SESSION_CREDIT)
        for register in registers:
            await self.expect_read(m.SESSION_BASE + m.SESSION_STRIDE * session + register,
                                   f"session {session} register 0x{register:02x}")

    # Configuration and sessions

    async def configure(self, local_mac=LOCAL_MAC, local_ip=LOCAL_IP, delack_time=0):
        await self.write_checked(m.REG_LOCAL_MAC_LO, local_mac & m.MASK32)
        await self.write_checked(m.REG_LOCAL_MAC_HI, local_mac >> 32)
        await self.write_checked(m.REG_LOCAL_IP, local_ip)

        # Acknowledge at once by default
        if await self.write(sm.REG_DELACK_TIME, delack_time) != m.OKAY:
            raise BenchError("DELACK_TIME write not accepted")
        self.model.delack_time = delack_time

    def make_peer(self, session, window=8192):
        peer = Peer(session, REMOTE_MAC + session, REMOTE_IP_BASE + session, REMOTE_PORT + session,
                    LOCAL_PORT_BASE + session, window=window)
        self.peers[session] = peer
        return peer

    async def command(self, value):
        """Write COMMAND and wait until busy clears; returns the result field."""
        await self.write_checked(m.REG_COMMAND, value)
        return await self.command_result(f"COMMAND 0x{value:08x}", 200)

    async def command_result(self, what, reads=400):
        """Read COMMAND_STATUS until busy clears and return the result field; fail after reads reads."""
        for _ in range(reads):
            _, status = await self.read(m.REG_COMMAND_STATUS)
            if not status & 1:
                return (status >> 8) & 0xF
        raise BenchError(f"{what} still busy after {reads} status reads")

    async def write_open_registers(self, peer, isn, mss=1460, window=65535, scale=0):
        """Write the open registers for a connection to peer."""
        for addr, value in ((m.REG_OPEN_REMOTE_MAC_LO, peer.remote_mac & m.MASK32),
                            (m.REG_OPEN_REMOTE_MAC_HI, peer.remote_mac >> 32), (m.REG_OPEN_REMOTE_IP, peer.remote_ip),
                            (m.REG_OPEN_PORTS, (peer.remote_port << 16) | peer.local_port), (m.REG_OPEN_MSS, mss),
                            (m.REG_OPEN_RCV_WINDOW, window), (m.REG_OPEN_RCV_SCALE, scale), (m.REG_OPEN_ISN, isn)):
            await self.write_checked(addr, value)

    async def start_open(self, session, isn, mss=1460, window=65535, scale=0, expect=m.CMD_DONE):
        peer = self.peers.get(session) or self.make_peer(session)
        await self.write_open_registers(peer, isn, mss, window, scale)
        value = (m.CMD_OPEN << 28) | session
        expected = self.model.command(value)
        result = await self.command(value)
        if result != expected or result != expect:
            raise BenchError(f"open session {session}: result {result}, model {expected}, test {expect}")
        return peer

    async def open_session(self, session, isn=1000, peer_isn=5000, peer_window=8192, peer_mss=1460,
                           peer_scale=None, mss=1460, window=65535, scale=0):
        """Open a session, check the SYN, answer with a SYN-ACK and check the ACK."""
        peer = await self.start_open(session, isn, mss, window, scale)
        self.log.info("session %d: open requested, waiting for the SYN", session)
        syn = await self.expect_frame(self.model.syn_frame(session), "SYN")
        peer.seq = peer_isn
        peer.window = peer_window
        options = m.options_syn(peer_mss, peer_scale)
        await self.peer_send(session, m.SYN | m.ACK, seq=peer_isn, ack=m.seq_add(isn, 1),
                             window=peer_window, options=options)
        peer.seq = m.seq_add(peer_isn, 1)
        await self.settle()
        if self.model.sessions[session].state != m.ESTABLISHED:
            raise BenchError("model did not reach ESTABLISHED")
        await self.check_session(session)
        self.log.info("session %d: ESTABLISHED", session)
        return peer, syn

    # Frames from the peer

    def peer_frame(self, session, flags, seq=None, ack=None, window=None, payload=b"", options=b""):
        peer = self.peers[session]
        s = self.model.sessions[session]
        return m.build_frame(LOCAL_MAC, peer.remote_mac, peer.remote_ip, LOCAL_IP, peer.remote_port,
                             peer.local_port, peer.seq if seq is None else seq,
                             s.snd_nxt if ack is None else ack, flags,
                             peer.window if window is None else window, payload, options)

    async def peer_send(self, session, flags, seq=None, ack=None, window=None, payload=b"",
                        options=b"", frame=None, tuser=False, check=True, note=""):
        """Send one frame, apply it to the model and check what it causes once the block is quiet."""
        if frame is None:
            frame = self.peer_frame(session, flags, seq, ack, window, payload, options)
        # The model sees queued frames before the host drains them, so a test that keeps the FIFO
        # far from full says so to avoid a false overflow
        free = m.RX_FIFO_BYTES - (self.delivered_total - self.host_bytes_out)
        if self.fifo_room:
            free = m.RX_FIFO_BYTES
        outcome = self.model.receive(frame, tuser, fifo_free=free)
        self.delivered_total += len(outcome.delivered)
        self.log.info("cycle %d: peer sends %d bytes (%s): drop %d, deliver %d, ack %s, rst %s %s",
                      self.cycle, len(frame), note, outcome.drop, len(outcome.delivered),
                      outcome.ack, outcome.rst_seq, " ".join(outcome.notes))
        if self.rx_pad and len(frame) < 60:
            frame = frame + bytes(60 - len(frame))
        self.rx.send(frame, user=tuser, gap=self.rng.randint(*self.rx_gap))
        if check:
            await self.settle()
            self.check_outcome(session, outcome)
        return outcome

    def new_frames(self):
        frames = self.tx.passed()[self.frame_cursor:]
        self.frame_cursor = len(self.tx.passed())
        return frames

    def new_host_packets(self):
        packets = self.host_packets[self.host_cursor:]
        self.host_cursor = len(self.host_packets)
        return packets

    def new_results(self):
        results = self.results[self.result_cursor:]
        self.result_cursor = len(self.results)
        return results

    def check_outcome(self, session, outcome):
        """Compare frames sent and payload delivered since the last check with a receive outcome."""
        frames = self.new_frames()
        if self.host_stall:
            pass
        elif outcome.delivered:
            packets = self.new_host_packets()
            if len(packets) != 1 or packets[0].data != outcome.delivered or packets[0].dest != session:
                got = [(p.dest, len(p.data)) for p in packets]
                raise BenchError(f"cycle {self.cycle}: host got {got}, expected one packet of "
                                 f"{len(outcome.delivered)} bytes for session {session}")
        else:
            packets = self.new_host_packets()
            if packets:
                raise BenchError(f"cycle {self.cycle}: unexpected host packets "
                                 f"{[(p.dest, len(p.data)) for p in packets]}")
        expected = []
        if outcome.rst_seq is not None:
            expected.append(self.model.rst_reply_frame(outcome.session, outcome.rst_seq))
        if outcome.ack:
            expected.append(self.model.ack_frame(outcome.session))
        self.compare_frames(frames, expected)

    def compare_frames(self, frames, expected):
        got = [f.data for f in frames]
        if got != expected:
            lines = [f"cycle {self.cycle}: transmitted frames differ from the model"]
            for label, items in (("got", got), ("expected", expected)):
                for data in items:
                    seg = m.parse_frame(data)
                    text = "not TCP" if seg is None else (
                        f"flags 0x{seg.flags:02x} seq 0x{seg.seq:08x} ack 0x{seg.ack:08x} "
                        f"win {seg.window} len {len(seg.payload)} csum_ok {seg.tcp_checksum_ok}")
                    lines.append(f"  {label}: {len(data)} bytes, {text}, {data.hex()}")
            raise BenchError("\n".join(lines))

    async def expect_frame(self, expected, what, timeout=2000):
        await self.wait_until(lambda: len(self.tx.passed()) > self.frame_cursor, timeout,
                              f"the {what} frame")
        frame = self.new_frames()[0]
        self.compare_frames([frame], [expected])
        self.log.info("cycle %d: %s frame matches the model", frame.end_cycle, what)
        return frame

    # Templates and orders

    async def load_template(self, session, template, message, pad_mode=0, pad_offset=0):
        """Write a template and its descriptor and wait for valid."""
        base = m.TEMPLATE_BASE + 8192 * session + 256 * template
        padded = message + bytes(-len(message) % 4)
        for j in range(len(padded) // 4):
            await self.write_checked(base + 4 * j, int.from_bytes(padded[4 * j:4 * j + 4], "little"))
        desc = m.DESC_BASE + 256 * session + 8 * template
        await self.write_checked(desc, m.descriptor_word(len(message), pad_mode, pad_offset))
        for _ in range(100):
            resp, status = await self.read(desc + 4)
            if status >> 31:
                break
        await self.expect_read(desc + 4, f"DESC_STATUS {session}/{template}")

    def trigger(self, session, template, decisions=None, fields=None):
        """Queue a trigger; decisions and fields map a cycle offset after the handshake to a strobe."""
        trigger = Trigger(session, template, decisions or {}, fields or {})
        self.triggers.append(trigger)
        return trigger

    async def run_order(self, session, template, commit_cycle=8):
        """Trigger one order with a commit, wait for it and check its frame and results."""
        code, order = self.model.accept_order(session, template)
        trigger = self.trigger(session, template, decisions={} if code is not None else {commit_cycle: "commit"})
        results = await self.wait_results(1, timeout=2000)
        await self.settle()
        frames = self.new_frames()
        if code is not None:
            seq, length = self.model.launch_check(session, template)[1:]
            if [r.key() for r in results] != [(code, session, seq, length)] or frames:
                raise BenchError(f"refused order: results {[r.key() for r in results]}, expected "
                                 f"{(code, session, seq, length)}, {len(frames)} frame(s)")
            if results[0].cycle != trigger.cycle + 3:
                raise BenchError(f"refusal in cycle {results[0].cycle - trigger.cycle} of the order, not 3")
            self.log.info("order on session %d refused with code %d as expected", session, code)
            return code, None
        order.decide(True)
        if [r.key() for r in results] != order.results():
            raise BenchError(f"order results {[r.key() for r in results]}, expected {order.results()}")
        self.compare_frames(frames, [order.frame()])
        self.model.order_end(order)
        self.log.info("order on session %d sent %d bytes at 0x%08x", session, order.length, order.seq)
        return None, order

    async def wait_results(self, count, timeout=500):
        await self.wait_until(lambda: len(self.results) - self.result_cursor >= count, timeout,
                              f"{count} results")
        return self.new_results()

    def finish(self, name=None):
        """Raise if a monitor saw a protocol error, then check every frame sent with scapy and tshark."""
        problems = self.errors + self.tx.errors
        if problems:
            raise BenchError("protocol errors:\n" + "\n".join(problems[:20]))
        capture = Capture()
        for frame in self.tx.passed():
            capture.add(frame.start_cycle, "tx", frame.data)
        if len(capture):
            # Ignore the sequence analysis warnings, because only the engine's frames are captured.
            # This check is for the checksum verdicts.
            build = Path(os.environ.get("COA_BUILD", Path(__file__).resolve().parents[2] / "build"))
            folder = Path(os.environ.get("COA_PCAP_DIR", build / "pcap"))
            path = folder / f"receive_{name or self.seed}.pcap"
            write_and_check(capture, path, allowed=("",), log=self.log.info)
        self.log.info("bench finished at cycle %d with no protocol error, %d frames checked by tshark",
                      self.cycle, len(capture))


# Broken frames

DAMAGES = ("tuser", "dest_mac", "ethertype", "version", "ihl", "more_fragments", "fragment_offset",
           "protocol", "ip_checksum", "dest_ip", "total_length_long", "total_length_low",
           "total_length_high", "data_offset_small", "data_offset_large", "tcp_checksum",
           "remote_ip", "remote_port", "local_port", "closed_session", "truncated")


def damage_frame(bench, kind, payload):
    """Return (frame, tuser) for a segment at RCV.NXT broken in one way."""
    session = 0
    frame = bytearray(bench.peer_frame(session, m.ACK | m.PSH, payload=payload))

    def fix_ip():
        frame[24:26] = b"\x00\x00"
        frame[24:26] = m.ip_checksum(bytes(frame[14:34])).to_bytes(2, "big")

    def fix_tcp():
        total = int.from_bytes(frame[16:18], "big")
        tcp = bytes(frame[34:14 + total])
        src = int.from_bytes(frame[26:30], "big")
        dst = int.from_bytes(frame[30:34], "big")
        frame[50:52] = m.tcp_checksum(src, dst, tcp).to_bytes(2, "big")

    peer = bench.peers[session]
    if kind == "dest_mac":
        frame[5] ^= 0x01
    elif kind == "ethertype":
        frame[12:14] = b"\x86\xdd"
    elif kind == "version":
        frame[14] = 0x65
        fix_ip()
    elif kind == "ihl":
        frame[14] = 0x46
        fix_ip()
    elif kind == "more_fragments":
        frame[20] |= 0x20
        fix_ip()
    elif kind == "fragment_offset":
        frame[21] = 0x08
        fix_ip()
    elif kind == "protocol":
        frame[23] = 17
        fix_ip()
    elif kind == "ip_checksum":
        frame[25] ^= 0x40
    elif kind == "dest_ip":
        frame[33] ^= 0x02
        fix_ip()
        fix_tcp()
    elif kind == "total_length_long":
        frame[16:18] = (len(frame) - 14 + 2).to_bytes(2, "big")
        fix_ip()
    elif kind == "total_length_low":
        frame[16:18] = (39).to_bytes(2, "big")
        fix_ip()
    elif kind == "total_length_high":
        big = bench.peer_frame(session, m.ACK | m.PSH, payload=payload + bytes(1500))
        frame = bytearray(big)
        frame[16:18] = (1501).to_bytes(2, "big")
        fix_ip()
        fix_tcp()
    elif kind == "data_offset_small":
        frame[46] = 0x40
        fix_tcp()
    elif kind == "data_offset_large":
        frame[46] = 0xF0
        fix_tcp()
    elif kind == "tcp_checksum":
        frame[-1] ^= 0x80
    elif kind == "remote_ip":
        frame[29] ^= 0x04
        fix_ip()
        fix_tcp()
    elif kind == "remote_port":
        frame[34:36] = (peer.remote_port + 100).to_bytes(2, "big")
        fix_tcp()
    elif kind == "local_port":
        frame[36:38] = (peer.local_port + 100).to_bytes(2, "big")
        fix_tcp()
    elif kind == "closed_session":
        closed = [s.index for s in bench.model.sessions if s.state == m.CLOSED]
        index = closed[0] if closed else 0
        port = LOCAL_PORT_BASE + index if closed else 1
        frame = bytearray(m.build_frame(bench.model.local_mac, REMOTE_MAC + index, REMOTE_IP_BASE + index,
                                        bench.model.local_ip, REMOTE_PORT + index, port, 0, 0, m.ACK,
                                        100, payload))
    elif kind == "truncated":
        frame = frame[:-2]
    return bytes(frame), kind == "tuser"
