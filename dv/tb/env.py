# Top-level testbench environment

import logging
import os
import random
import warnings
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, First, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

from . import model as m
from . import sender_model as sm
from .mac import CLOCK_PERIOD_PS, OK, RxSource, TxMac, pad_frame
from .pcap import ALLOWED_WARNINGS, Capture, write_and_check
from .peer import Peer, PeerOptions

LOCAL_MAC = 0x02C0A1000001
LOCAL_IP = 0x0A000001
PEER_MAC = 0x02E0C4000002
PEER_IP = 0x0A000002
LOCAL_PORT_BASE = 40000
PEER_PORT_BASE = 9000

RX_GAP_MIN = 5

COMMIT = "commit"
ABORT = "abort"
BOTH = "both"

RESULT_NAMES = {
    m.COMMITTED: "COMMITTED", m.ABORTED: "ABORTED", m.REFUSED_STATE: "REFUSED_STATE",
    m.REFUSED_CLOSING: "REFUSED_CLOSING", m.REFUSED_TEMPLATE: "REFUSED_TEMPLATE",
    m.REFUSED_MSS: "REFUSED_MSS", m.REFUSED_CREDIT: "REFUSED_CREDIT", m.FORCED_DEADLINE: "FORCED_DEADLINE",
    m.FORCED_RANGE: "FORCED_RANGE", m.FORCED_OVERLAP: "FORCED_OVERLAP", m.FORCED_PAD: "FORCED_PAD",
    m.FORCED_COUNT: "FORCED_COUNT", m.FORCED_UNDECIDED: "FORCED_UNDECIDED", m.FORCED_RESET: "FORCED_RESET",
}
REFUSALS = (m.REFUSED_STATE, m.REFUSED_CLOSING, m.REFUSED_TEMPLATE, m.REFUSED_MSS, m.REFUSED_CREDIT)
FORCED = (m.FORCED_DEADLINE, m.FORCED_RANGE, m.FORCED_OVERLAP, m.FORCED_PAD, m.FORCED_COUNT,
          m.FORCED_UNDECIDED, m.FORCED_RESET)


def kind_of_forced_is_field(order):
    """True when the order's forced abort came from a late field."""
    return order.forced is not None and order.forced.code in (m.FORCED_DEADLINE, m.FORCED_RANGE,
                                                              m.FORCED_OVERLAP, m.FORCED_PAD, m.FORCED_COUNT)


def beats_of(length):
    """Beats of an order frame with length message bytes."""
    return (m.HEADER_BYTES + length + 3) // 4


@dataclass
class Result:
    """One m_result beat."""

    cycle: int
    code: int
    session: int
    seq: int
    length: int

    def __str__(self):
        return (f"{RESULT_NAMES.get(self.code, self.code)} session {self.session} seq {self.seq:08x}"
                f" length {self.length} at cycle {self.cycle}")


@dataclass
class Field:
    """A late field: offset and data, presented at cycle (after the handshake) or when beat at_beat of
    the order is first on the bus."""

    offset: int
    data: int
    cycle: int = None
    at_beat: int = None
    presented: int = None


@dataclass
class OrderRequest:
    """An order as the strategy gives it, and what became of it.

    decision is COMMIT, ABORT, BOTH (both strobes) or None (never decided). It is presented at
    decision_cycle after the handshake, when beat decision_beat is first on the bus, or, with
    decision_at_last_load, in the cycle in which the last beat is loaded; the last two fall back to
    the end of the frame when it is cut earlier. A refused order takes no decision. delay is the
    number of cycles the trigger waits after it could first be presented.
    """

    session: int
    template: int
    fields: list = field(default_factory=list)
    decision: str = COMMIT
    decision_cycle: int = None
    decision_beat: int = None
    decision_at_last_load: bool = False
    delay: int = 0

    # Filled in by the environment
    t0: int = None
    decided: int = None
    results: list = field(default_factory=list)
    frame: object = None
    length: int = 0
    frame_beats: int = 0
    seq: int = None
    expected: object = None
    done: object = None
    checked: bool = False

    @property
    def refused(self):
        return any(r.code in REFUSALS for r in self.results)

    @property
    def final(self):
        for r in self.results:
            if r.code in (m.COMMITTED, m.ABORTED) or r.code in REFUSALS:
                return r
        return None

    @property
    def forced(self):
        for r in self.results:
            if r.code in FORCED:
                return r
        return None


@dataclass
class SessionInfo:
    """What the testbench opened on a session and everything committed on it."""

    index: int
    remote_port: int
    local_port: int
    mss: int
    window: int
    scale: int
    isn: int
    peer: PeerOptions
    committed: bytearray = field(default_factory=bytearray)
    orders: list = field(default_factory=list)

    @property
    def first_seq(self):
        return m.seq_add(self.isn, 1)

    @property
    def next_seq(self):
        return m.seq_add(self.first_seq, len(self.committed))

    @property
    def ws_ok(self):
        return self.peer.scale is not None

    @property
    def advertised(self):
        if self.ws_ok:
            return min(self.window >> self.scale, 0xFFFF)
        return min(self.window, 0xFFFF)


@dataclass
class AxilAccess:
    """One AXI4-Lite transfer: the address handshake cycle, the response cycle, address and data."""

    start: int
    end: int
    address: int
    data: int

    @property
    def latency(self):
        return self.end - self.start


class AxilLog:
    """Stamps of every AXI4-Lite read (AR to R handshake) and write (AW to B handshake)."""

    def __init__(self, dut):
        self.dut = dut
        self.reads = []
        self.writes = []
        self._read_starts = []
        self._write_starts = []

    def sample(self, cycle):
        dut = self.dut
        if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
            self._read_starts.append((cycle, int(dut.s_axil_araddr.value)))
        if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
            self._write_starts.append((cycle, int(dut.s_axil_awaddr.value), int(dut.s_axil_wdata.value)))
        if int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value) and self._read_starts:
            start, address = self._read_starts.pop(0)
            self.reads.append(AxilAccess(start, cycle, address, int(dut.s_axil_rdata.value)))
        if int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value) and self._write_starts:
            start, address, data = self._write_starts.pop(0)
            self.writes.append(AxilAccess(start, cycle, address, data))

    def last_write(self, address):
        return next(w for w in reversed(self.writes) if w.address == address)


class Strategy:
    """Cycle-exact driver of the trigger, late-field and decision ports.

    Orders queued with queue() are triggered one after the other; each order's fields and decision
    are presented relative to its own handshake cycle (cycle 0). raw() presents a field or decision
    at an absolute cycle, whatever order is open.
    """

    def __init__(self, env):
        self.env = env
        self.pending = []
        self.open = None
        self.wait = 0
        self.raw_items = {}
        self.handshakes = []
        self.retry_at_once = False

    def queue(self, order):
        order.done = Event()
        self.pending.append(order)
        self.env.wake.set()
        return order

    def raw(self, cycle, field=None, decision=None):
        """Present a field (offset, data) and/or a decision at an absolute cycle."""
        self.raw_items.setdefault(cycle, []).append((field, decision))
        self.env.wake.set()

    def idle(self):
        return not self.pending and self.open is None

    def _h(self, order, tx_valid):
        """Beat index of the order on the bus in this cycle (-1 before its first beat)."""
        frame = order.frame
        if frame is None:
            return -1
        if isinstance(frame, str):
            return 0
        if frame is self.env.mac.current:
            return len(frame.beat_cycles) if tx_valid else len(frame.beat_cycles) - 1
        return frame.beats - 1

    def _ended(self, order):
        """True once the order's frame has left the bus (or it was refused)."""
        if order.refused:
            return True
        frame = order.frame
        return frame is not None and not isinstance(frame, str) and frame is not self.env.mac.current

    def drive(self, cycle, trig_ready, tx_valid, tx_ready):
        """Return (trig_valid, session, template, field, decision) for this cycle."""
        env = self.env
        trig = (0, 0, 0)
        fields = []
        decision = None

        # Retry in the cycle of a refusal when asked, which is the port rate
        if self.retry_at_once and self.open is not None and self.open.refused:
            self.open = None

        # Trigger the next order
        candidate = None
        if self.pending and self.open is None:
            if self.wait < self.pending[0].delay:
                self.wait += 1
            else:
                candidate = self.pending[0]
                trig = (1, candidate.session, candidate.template)
        if candidate is not None and trig_ready:
            self.wait = 0
            self.pending.pop(0)
            candidate.t0 = cycle
            candidate.length = env.descriptors.get((candidate.session, candidate.template), (0, 0, 0))[0]
            candidate.frame_beats = beats_of(candidate.length)
            self.open = candidate
            self.handshakes.append(candidate)
            env.awaiting_frame.append(candidate)
            env.orders.append(candidate)

        # Drive fields and decision of the open order. A refused order takes none.
        order = self.open
        if order is not None and order.refused:
            self.open = None
            order = None
        if order is not None:
            relative = cycle - order.t0
            h = self._h(order, tx_valid)
            on_bus = order.frame is not None and (order.frame is env.mac.current or order.frame == "pending")
            for f in order.fields:
                if f.presented is not None:
                    continue
                if f.cycle is not None and f.cycle <= relative:
                    fields.append(f)
                elif f.at_beat is not None and (h >= f.at_beat or self._ended(order)):
                    fields.append(f)
            if order.decided is None and order.decision is not None:
                take = False
                if order.decision_cycle is not None and order.decision_cycle <= relative:
                    take = True
                elif order.decision_beat is not None and (h >= order.decision_beat or self._ended(order)):
                    take = True
                elif order.decision_at_last_load and on_bus and tx_valid and tx_ready \
                        and h == order.frame_beats - 2:
                    take = True
                elif order.decision_at_last_load and self._ended(order):
                    take = True
                elif order.decision_cycle is None and order.decision_beat is None \
                        and not order.decision_at_last_load:
                    take = True
                if take:
                    decision = order.decision
                    order.decided = cycle
                    self.open = None
        chosen = fields[0] if fields else None
        if chosen is not None:
            chosen.presented = cycle
            env.field_log.append((cycle, chosen.offset, chosen.data))

        # Raw items at this cycle
        for raw_field, raw_decision in self.raw_items.pop(cycle, []):
            if raw_field is not None:
                chosen = Field(raw_field[0], raw_field[1], presented=cycle)
                env.field_log.append((cycle, chosen.offset, chosen.data))
            if raw_decision is not None:
                decision = raw_decision
        if decision is not None:
            env.decision_log.append((cycle, decision))
        return trig, chosen, decision


def valid_gaps(frame):
    """Beats of a frame before which tvalid was low for a cycle after the previous beat's transfer."""
    count = min(len(frame.first_valid), frame.beats + 1)
    return [k for k in range(1, count) if frame.first_valid[k] != frame.beat_cycles[k - 1] + 1]


class ReadyHold:
    """MAC ready held low for a number of cycles, from an absolute cycle or from a cycle counted from one
    order's handshake."""

    def __init__(self, env):
        self.env = env
        self.ready = env.mac.ready
        self.order = None
        self.start = None
        self.length = 0
        env.mac.ready = self

    def hold(self, start, length, order=None):
        """Hold tready low in cycles start to start + length - 1, counted from order's handshake if given."""
        self.start, self.length, self.order = start, length, order

    def release(self):
        self.hold(None, 0)

    def __call__(self, cycle):
        ready = self.ready(cycle)
        first = self.start
        if first is not None and self.order is not None:
            first = None if self.order.t0 is None else self.order.t0 + first
        if first is not None and first <= cycle < first + self.length:
            ready = False
        self.env.mac.tready = ready
        return ready


class TopEnv:
    """Environment around coa_toe.

    Cycle n runs from rising edge n to rising edge n + 1. Every cycle the environment reads the
    outputs at the falling edge, drives the inputs for the cycle, and counts a transfer when valid
    and ready were both high. All stamps (results, beats, frames, handshakes) are such cycle numbers.

    Attributes for tests: mac (TxMac), rx (RxSource), peer (Peer), capture (Capture), strategy
    (Strategy), results (list of Result), host_packets (list of (session, bytes)), orders (every
    handshaken OrderRequest), sessions (SessionInfo by index), errors (testbench-detected faults).

    reset_name names the reset port, for a wrapper with more than one. Callables in samplers run at
    the end of every cycle the loop runs, like monitors, but leave the idle fast-forward on, so a
    sampler must not need the cycles that the loop skips.
    """

    def __init__(self, dut, seed=1, mac_backpressure=0.0, host_ready=1.0, rx_gap_max=0, log=None,
                 reset_name="rst"):
        self.dut = dut
        self.reset_port = getattr(dut, reset_name)
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = log or dut._log.info
        self.session_width = len(dut.s_trig_session)
        self.template_width = len(dut.s_trig_template)
        self.ring_width = int(os.environ.get("COA_RING_WIDTH", "13" if self.session_width == 6 else "12"))
        self.build = m.Build(self.session_width, self.template_width, self.ring_width)
        self.loop_cycle = 0
        self._time_ref = None
        self.reset_cycles = 0
        self.mac = TxMac(rng=random.Random(seed * 7 + 1), backpressure=mac_backpressure)
        # A 10GBASE-R MAC delivers frames padded to 60 bytes with at least FCS, IFG and preamble between
        self.rx = RxSource(rng=random.Random(seed * 7 + 2), gap_min=RX_GAP_MIN, gap_max=max(RX_GAP_MIN, rx_gap_max))
        self.peer = Peer(PEER_MAC, PEER_IP, rng=random.Random(seed * 7 + 3))
        self.capture = Capture()
        self.strategy = Strategy(self)
        self.host_ready = host_ready
        self.host_rng = random.Random(seed * 7 + 4)
        self.results = []
        self.result_watchers = []
        self.host_packets = []
        self.host_current = bytearray()
        self.orders = []
        self.awaiting_frame = []
        self.background = []
        self.sessions = {}
        self.templates = {}
        self.descriptors = {}
        self.field_log = []
        self.decision_log = []
        self.handshake_log = []
        self.errors = []
        self.monitors = []
        self.samplers = []
        self.gap_cycles = 0
        self.gap_log = []
        self.measure_gaps = False
        self.fast_forward = False
        self._driving = False
        self.wake = Event()
        self.skipped_cycles = 0
        self.mac.on_frame.append(self._tx_frame)
        self.peer.on_output = self.wake.set
        self.rx.on_start.append(lambda f: self.capture.add(f.start_cycle, "rx", f.data))
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, self.reset_port)
        self.axil.write_if.log.setLevel(logging.WARNING)
        self.axil.read_if.log.setLevel(logging.WARNING)
        warnings.filterwarnings("ignore", category=DeprecationWarning)
        self._rst = 1
        self._claim = None
        self.local_mac = LOCAL_MAC
        self.local_ip = LOCAL_IP
        self.timers = dict(sm.TIMER_RESET)
        self.segment_log = {}
        self.order_frames = set()
        self.sent_edge = {}
        self.tick = sm.Tick()
        self.axil_log = None

    # Clock, reset and the cycle loop

    async def start(self, reset_cycles=8):
        """Start the clock and the cycle loop, apply reset and wait until the ports accept transfers."""
        dut = self.dut
        # Drive reset before the first rising edge, which comes half a period in
        self.reset_port.value = 1
        cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps", period_high=CLOCK_PERIOD_PS // 2)
                          .start(start_high=False))
        for name in ("m_axis_tx_tready", "s_axis_rx_tvalid", "s_axis_rx_tdata", "s_axis_rx_tkeep",
                     "s_axis_rx_tlast", "s_axis_rx_tuser", "s_trig_valid", "s_trig_session", "s_trig_template",
                     "s_field_valid", "s_field_offset", "s_field_data", "s_decision_commit",
                     "s_decision_abort", "m_axis_host_tready"):
            getattr(dut, name).value = 0
        await FallingEdge(dut.clk)
        cocotb.start_soon(self._loop())
        await self.reset(reset_cycles)

    async def reset(self, cycles=8):
        """Hold rst for cycles, release it and wait two cycles (ready is low in the first)."""
        self._rst = 1
        await self.cycles(cycles)
        self._rst = 0
        await self.cycles(2)

    def assert_reset(self):
        """Raise rst from the next cycle on (for reset-in-traffic tests); release with release_reset()."""
        self._rst = 1

    def release_reset(self):
        self._rst = 0

    async def cycles(self, count=1):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def wait_for(self, predicate, timeout=100000, what="condition"):
        """Wait until predicate() is true at a falling edge; fail after timeout cycles."""
        start = self.cycle
        while not predicate():
            if self.cycle - start > timeout:
                raise AssertionError(f"timeout after {timeout} cycles waiting for {what}")
            await FallingEdge(self.dut.clk)

    async def _loop(self):
        dut = self.dut
        clk = dut.clk
        tx_valid_h = dut.m_axis_tx_tvalid
        tx_data_h = dut.m_axis_tx_tdata
        tx_keep_h = dut.m_axis_tx_tkeep
        tx_last_h = dut.m_axis_tx_tlast
        tx_user_h = dut.m_axis_tx_tuser
        tx_ready_h = dut.m_axis_tx_tready
        rx_ready_h = dut.s_axis_rx_tready
        trig_ready_h = dut.s_trig_ready
        result_valid_h = dut.m_result_valid
        host_valid_h = dut.m_axis_host_tvalid
        host_ready_h = dut.m_axis_host_tready
        last_time = None
        while True:
            if self.fast_forward and self._quiet():
                await self._skip(last_time)
            else:
                await FallingEdge(clk)
            now = get_sim_time("ps")
            if self._time_ref is None:
                self._time_ref = now - CLOCK_PERIOD_PS
            self.loop_cycle = round((now - self._time_ref) / CLOCK_PERIOD_PS)
            last_time = now
            cycle = self.loop_cycle
            in_reset = self._rst
            self.reset_port.value = in_reset

            # Read the outputs of this cycle
            tx_valid = int(tx_valid_h.value)
            if tx_valid:
                tx_beat = (int(tx_data_h.value), int(tx_keep_h.value), int(tx_last_h.value), int(tx_user_h.value))
            else:
                tx_beat = (0, 0, 0, 0)
            rx_ready = int(rx_ready_h.value)
            trig_ready = int(trig_ready_h.value)
            if int(result_valid_h.value) and not in_reset:
                self._result(Result(cycle, int(dut.m_result_code.value), int(dut.m_result_session.value),
                                    int(dut.m_result_seq.value), int(dut.m_result_length.value)))
            host_valid = int(host_valid_h.value)

            # Drive MAC ready and receive beats
            tx_ready = self.mac.ready(cycle) and not in_reset
            tx_ready_h.value = int(tx_ready)
            self.mac.tready = tx_ready
            starting = tx_valid and self.mac.current is None and not in_reset
            if starting:
                self._frame_start(cycle)
            rx_beat = self.rx.drive(cycle) if not in_reset else (0, 0, 0, 0, 0)
            dut.s_axis_rx_tvalid.value = rx_beat[0]
            dut.s_axis_rx_tdata.value = rx_beat[1]
            dut.s_axis_rx_tkeep.value = rx_beat[2]
            dut.s_axis_rx_tlast.value = rx_beat[3]
            dut.s_axis_rx_tuser.value = rx_beat[4]

            # Drive the strategy ports
            if in_reset:
                trig, chosen, decision = (0, 0, 0), None, None
            else:
                trig, chosen, decision = self.strategy.drive(cycle, trig_ready, tx_valid, tx_ready)
            dut.s_trig_valid.value = trig[0]
            dut.s_trig_session.value = trig[1]
            dut.s_trig_template.value = trig[2]
            dut.s_field_valid.value = int(chosen is not None)
            dut.s_field_offset.value = chosen.offset if chosen is not None else 0
            dut.s_field_data.value = chosen.data if chosen is not None else 0
            dut.s_decision_commit.value = int(decision in (COMMIT, BOTH))
            dut.s_decision_abort.value = int(decision in (ABORT, BOTH))
            if trig[0] and trig_ready:
                self.handshake_log.append((cycle, trig[1], trig[2]))
            self._driving = bool(rx_beat[0] or trig[0] or chosen is not None or decision is not None)

            # Host stream sink
            host_ready = int(self.host_rng.random() < self.host_ready)
            host_ready_h.value = host_ready
            if host_valid and host_ready and not in_reset:
                self._host_beat(cycle)

            # Count transfers of this cycle
            if self.measure_gaps and tx_ready and not tx_valid and self._order_waiting(cycle):
                self.gap_cycles += 1
                self.gap_log.append(cycle)
            self.mac.sample(cycle, tx_valid, *tx_beat, in_reset=bool(in_reset))
            if starting:
                self._frame_started()
            self.rx.sample(cycle, rx_ready and rx_beat[0] and not in_reset, in_reset=bool(in_reset))
            if in_reset:
                self.reset_cycles += 1
                self.host_current = bytearray()

            # Peer responses
            for frame in self.peer.poll(cycle):
                self.rx.send(pad_frame(frame))
            for monitor in self.monitors:
                monitor(cycle)
            for sampler in self.samplers:
                sampler(cycle)

    @property
    def cycle(self):
        """The current cycle, taken from the simulation time so that it also moves while the loop skips."""
        if self._time_ref is None:
            return self.loop_cycle
        return int((get_sim_time("ps") - self._time_ref) // CLOCK_PERIOD_PS)

    # Idle fast-forward

    def _quiet(self):
        """True when no port of the block is busy and no testbench event is due in the next cycles."""
        dut = self.dut
        if self._rst or self._driving or self.monitors or self.measure_gaps:
            return False
        if self.mac.current is not None or self.host_current or not self.rx.idle() or self.peer.outbox:
            return False
        if not self.strategy.idle() or self.strategy.raw_items:
            return False
        return not (int(dut.m_axis_tx_tvalid.value) or int(dut.m_result_valid.value)
                    or int(dut.m_axis_host_tvalid.value))

    async def _skip(self, last_time):
        """Let the clock run without the cycle loop until an output rises or a testbench event is due.

        Only the block's timers move while the ports are quiet, so the loop resumes at the first falling
        edge after tx, result or host valid rises, or after at most a bounded number of cycles. The
        inputs driven in the last cycle were all idle, so they stay as they are.
        """
        dut = self.dut
        limit = min(4096, self.peer.next_event(self.cycle) - self.cycle)
        if limit < 16:
            await FallingEdge(dut.clk)
            return
        dut.m_axis_tx_tready.value = 1
        dut.m_axis_host_tready.value = 1
        self.mac.tready = True
        self.wake.clear()
        await First(RisingEdge(dut.m_axis_tx_tvalid), RisingEdge(dut.m_result_valid),
                    RisingEdge(dut.m_axis_host_tvalid), self.wake.wait(),
                    Timer((limit - 1) * CLOCK_PERIOD_PS, unit="ps"))
        await FallingEdge(dut.clk)
        skipped = round((get_sim_time("ps") - last_time) / CLOCK_PERIOD_PS) - 1
        self.skipped_cycles += skipped
        self.mac.gap = max(0, self.mac.gap - skipped)

    async def sleep(self, cycles):
        """Wait about cycles cycles without waking every cycle, then align to a falling edge."""
        if cycles > 1:
            await Timer((cycles - 1) * CLOCK_PERIOD_PS, unit="ps")
        await FallingEdge(self.dut.clk)

    async def wait_until(self, predicate, timeout, what="condition", step=64):
        """Like wait_for, but checks the predicate every step cycles, for long waits."""
        start = self.cycle
        while not predicate():
            if self.cycle - start > timeout:
                raise AssertionError(f"timeout after {timeout} cycles waiting for {what}")
            await self.sleep(step)

    # Monitors

    def _frame_start(self, cycle):
        """Mark the oldest accepted order without a frame as owning the frame starting now."""
        self._claim = None
        for order in self.awaiting_frame:
            if order.refused:
                continue
            if cycle >= order.t0 + 3:
                self.awaiting_frame.remove(order)
                order.frame = "pending"
                self._claim = order
            return

    def _frame_started(self):
        """Attach the MAC's frame object to the order that claimed it."""
        order, self._claim = self._claim, None
        frame = self.mac.current if self.mac.current is not None else self.mac.frames[-1]
        if order is None:
            self.background.append(frame)
        else:
            order.frame = frame
            self.order_frames.add(id(frame))

    def _tx_frame(self, frame):
        self.capture.add(frame.start_cycle, "tx", frame.data)
        self._log_segment(frame)
        self.peer.receive(frame.data, frame.end_cycle)

    def _log_segment(self, frame):
        """Classify a passed frame and append it to its session's segment log."""
        seg = m.parse_frame(frame.data)
        if seg is None:
            return
        session = None
        for index, info in self.sessions.items():
            if seg.dport == info.remote_port and seg.sport == info.local_port:
                session = index
        if session is None:
            return
        info = self.sessions[session]
        item = sm.SentSegment(cycle=frame.start_cycle, end_cycle=frame.end_cycle, seq=seg.seq, ack=seg.ack,
                              flags=seg.flags, window=seg.window, payload=seg.payload)
        snd_nxt = self.sent_edge.get(session, info.first_seq)
        if id(frame) in self.order_frames:
            item.kind = "order"
        else:
            item.kind = sm.classify(seg, snd_nxt)
        if item.kind in ("order", "data", "fin", "syn"):
            self.sent_edge[session] = m.seq_max(snd_nxt, item.end)
        self.segment_log.setdefault(session, []).append(item)

    def _result(self, result):
        self.results.append(result)
        code = result.code
        target = None
        if code in REFUSALS:
            candidates = [o for o in self.strategy.handshakes if o.final is None and o.t0 + 3 <= result.cycle]
            target = candidates[-1] if candidates else None
        elif code == m.FORCED_RESET:
            candidates = [o for o in self.strategy.handshakes if o.final is None and o.forced is None
                          and not o.refused and o.session == result.session]
            target = candidates[0] if candidates else None
        elif code in FORCED:
            # Field and undecided aborts only reach the open order, the newest accepted one
            candidates = [o for o in self.strategy.handshakes if o.final is None and not o.refused]
            target = candidates[-1] if candidates and candidates[-1].forced is None else None
        else:
            candidates = [o for o in self.strategy.handshakes if o.final is None and not o.refused
                          and o.session == result.session]
            target = candidates[0] if candidates else None
        if target is None:
            self.errors.append(f"result with no order to take it: {result}")
            return
        target.results.append(result)
        if code in REFUSALS and target in self.awaiting_frame:
            self.awaiting_frame.remove(target)
        if target.final is not None:
            target.done.set()
        for watcher in self.result_watchers:
            watcher(result)

    def _host_beat(self, cycle):
        dut = self.dut
        data = int(dut.m_axis_host_tdata.value)
        keep = int(dut.m_axis_host_tkeep.value)
        last = int(dut.m_axis_host_tlast.value)
        if not last and keep != 0xF:
            self.errors.append(f"cycle {cycle}: host beat with partial tkeep {keep:x} before tlast")
        count = {0x1: 1, 0x3: 2, 0x7: 3, 0xF: 4}.get(keep)
        if count is None:
            self.errors.append(f"cycle {cycle}: host tkeep {keep:x} not contiguous")
            count = 4
        self.host_current += data.to_bytes(4, "little")[:count]
        if last:
            self.host_packets.append((int(dut.m_axis_host_tdest.value), bytes(self.host_current)))
            self.host_current = bytearray()

    def _order_waiting(self, cycle):
        for order in self.strategy.handshakes:
            if order.refused or order.t0 + 3 > cycle:
                continue
            if order.frame is None and order.final is None:
                return True
            if isinstance(order.frame, str) or order.frame is self.mac.current:
                return True
        return False

    # Registers

    async def write(self, address, value, expect=AxiResp.OKAY):
        """Write one register with all strobes and check the response."""
        response = await self.axil.write(address, value.to_bytes(4, "little"))
        if expect is not None and response.resp != expect:
            raise AssertionError(f"write {address:#08x} answered {response.resp}, expected {expect}")
        return response.resp

    def record_axil(self):
        """Stamp every AXI4-Lite transfer from now on (this stops the idle fast-forward); returns the log."""
        if self.axil_log is None:
            self.axil_log = AxilLog(self.dut)
            self.monitors.append(self.axil_log.sample)
        return self.axil_log

    async def read(self, address, expect=AxiResp.OKAY):
        """Read one register and return its value."""
        response = await self.axil.read(address, 4)
        if expect is not None and response.resp != expect:
            raise AssertionError(f"read {address:#08x} answered {response.resp}, expected {expect}")
        return int.from_bytes(response.data, "little")

    async def configure(self, local_mac=LOCAL_MAC, local_ip=LOCAL_IP, bg_cap=None):
        """Write the local MAC and IP (and BG_CAP when given)."""
        await self.write(m.REG_LOCAL_MAC_LO, local_mac & 0xFFFFFFFF)
        await self.write(m.REG_LOCAL_MAC_HI, local_mac >> 32)
        await self.write(m.REG_LOCAL_IP, local_ip)
        if bg_cap is not None:
            await self.write(m.REG_BG_CAP, bg_cap)
        self.local_mac = local_mac
        self.local_ip = local_ip

    async def write_template(self, session, template, message, length=None, pad_mode=0, pad_offset=0,
                             wait=True):
        """Write template words and the descriptor, wait for valid and check the template sum.

        Returns the sum. length defaults to len(message); pad_offset is a frame byte offset.
        """
        data = bytes(message).ljust(256, b"\x00")
        length = len(message) if length is None else length
        words = (length + 3) // 4
        base = m.TEMPLATE_BASE + 8192 * session + 256 * template
        for j in range(words):
            await self.write(base + 4 * j, int.from_bytes(data[4 * j:4 * j + 4], "little"))
        self.templates[(session, template)] = data
        return await self.write_descriptor(session, template, length, pad_mode, pad_offset, wait=wait)

    async def write_descriptor(self, session, template, length, pad_mode=0, pad_offset=0, wait=True,
                               timeout=5000):
        """Write a descriptor; with wait, poll DESC_STATUS until valid and check the sum."""
        address = m.DESC_BASE + 256 * session + 8 * template
        await self.write(address, m.descriptor_word(length, pad_mode, pad_offset))
        self.descriptors[(session, template)] = (length, pad_mode, pad_offset)
        if not wait:
            return None
        start = self.cycle
        while True:
            status = await self.read(address + 4)
            if status >> 31:
                break
            if self.cycle - start > timeout:
                raise AssertionError(f"descriptor {session}/{template} not valid after {timeout} cycles")
        expected = m.template_sum(self.templates.get((session, template), bytes(256)), length)
        if status & 0xFFFF != expected:
            self.errors.append(f"template sum {session}/{template}: read {status & 0xFFFF:04x},"
                               f" expected {expected:04x}")
        return status & 0xFFFF

    async def session_registers(self, session):
        """Read the seven session registers into a dict."""
        base = m.SESSION_BASE + 64 * session
        names = ("state", "snd_una", "snd_nxt", "snd_wnd", "rcv_nxt", "peer", "credit")
        values = {}
        for i, name in enumerate(names):
            values[name] = await self.read(base + 4 * i)
        values["closing"] = (values["state"] >> 4) & 1
        values["state"] &= 0xF
        return values

    async def close_window(self, session):
        """Make the peer advertise a zero window, so the session's triggers are refused for credit, and
        return a fault if its credit does not fall to 0."""
        self.peer.set_window(self.peer.connection(self.sessions[session].remote_port), 0, cycle=self.cycle)
        await self.drain()
        credit = (await self.session_registers(session))["credit"]
        self.log(f"session {session} credit {credit} after the zero window")
        return [] if credit == 0 else [f"session {session} credit {credit} after a zero window, expected 0"]

    async def snd_nxt_faults(self, sessions):
        """Compare each session's SND.NXT register with the model's next sequence number."""
        faults = []
        for session in sessions:
            expected = self.sessions[session].next_seq
            snd_nxt = (await self.session_registers(session))["snd_nxt"]
            if snd_nxt != expected:
                faults.append(f"session {session}: SND.NXT {snd_nxt:08x}, expected {expected:08x}")
        return faults

    async def command(self, code, session, timeout=20000):
        """Issue a COMMAND, wait until not busy and return the result field."""
        await self.write(m.REG_COMMAND, (code << 28) | session)
        start = self.cycle
        while True:
            status = await self.read(m.REG_COMMAND_STATUS)
            if not status & 1:
                return (status >> 8) & 0xF
            if self.cycle - start > timeout:
                raise AssertionError(f"command {code} on session {session} still busy after {timeout} cycles")

    async def open_session(self, session, peer_options=None, mss=1460, window=65535, scale=0, isn=None,
                           remote_port=None, local_port=None, established=True, timeout=20000):
        """Open a session against the peer and, with established, wait for ESTABLISHED.

        Returns its SessionInfo. The peer listens on remote_port with peer_options.
        """
        peer_options = peer_options or PeerOptions(isn=self.rng.getrandbits(32))
        isn = self.rng.getrandbits(32) if isn is None else isn
        remote_port = PEER_PORT_BASE + session if remote_port is None else remote_port
        local_port = LOCAL_PORT_BASE + session if local_port is None else local_port
        self.peer.listen(remote_port, peer_options)
        await self.write(m.REG_OPEN_REMOTE_MAC_LO, PEER_MAC & 0xFFFFFFFF)
        await self.write(m.REG_OPEN_REMOTE_MAC_HI, PEER_MAC >> 32)
        await self.write(m.REG_OPEN_REMOTE_IP, PEER_IP)
        await self.write(m.REG_OPEN_PORTS, (remote_port << 16) | local_port)
        await self.write(m.REG_OPEN_MSS, mss)
        await self.write(m.REG_OPEN_RCV_WINDOW, window)
        await self.write(m.REG_OPEN_RCV_SCALE, scale)
        await self.write(m.REG_OPEN_ISN, isn)
        info = SessionInfo(index=session, remote_port=remote_port, local_port=local_port, mss=mss,
                           window=window, scale=scale, isn=isn, peer=peer_options)
        self.sessions[session] = info
        result = await self.command(m.CMD_OPEN, session)
        if result != m.CMD_DONE:
            raise AssertionError(f"open of session {session} answered {result}")
        if established:
            await self.wait_established(session, timeout)
        return info

    async def wait_established(self, session, timeout=20000):
        """Poll SESSION_STATE until ESTABLISHED; check the peer saw the handshake complete."""
        start = self.cycle
        while True:
            state = await self.read(m.SESSION_BASE + 64 * session) & 0xF
            if state == m.ESTABLISHED:
                break
            if self.cycle - start > timeout:
                raise AssertionError(f"session {session} in state {state}, not ESTABLISHED, after {timeout} cycles")
        info = self.sessions[session]
        conn = self.peer.connection(info.remote_port)
        await self.wait_for(lambda: conn is not None and conn.state == "ESTABLISHED", timeout, "peer ESTABLISHED")

    async def read_ring(self, session, seq, length):
        """Read length bytes of a session's ring starting at sequence number seq."""
        ring = 1 << self.ring_width
        out = bytearray()
        first = seq & ~3
        for position in range(first, seq + length, 4):
            word = (position % ring) // 4
            value = await self.read(m.RING_BASE + 8192 * session + 4 * word)
            out += value.to_bytes(4, "little")
        start = seq - first
        return bytes(out[start:start + length])

    async def configure_timers(self, **values):
        """Write timer registers by name (tick_increment, rto_min, delack_time, ...)."""
        for name, value in values.items():
            await self.write(sm.TIMER_REGISTERS[name], value)
        self.timers.update(values)
        self.tick = sm.Tick(self.timers["tick_increment"], self.timers["tick_modulus"])

    async def time_now(self):
        """Read TIME_NOW; returns (cycle of the read request, value)."""
        cycle = self.cycle
        return cycle, await self.read(sm.REG_TIME_NOW)

    async def session_state(self, session):
        return await self.read(m.SESSION_BASE + 64 * session) & 0xF

    async def counter(self, session, offset):
        return await self.read(m.COUNTER_BASE + 64 * session + offset)

    async def clear_counters(self, session, offsets):
        """Clear session counters; they keep their contents through reset, so they start undefined."""
        for offset in offsets:
            await self.write(m.COUNTER_BASE + 64 * session + offset, 0)

    def engine_segments(self, session, kinds=None, after=0):
        """Frames the MAC passed for a session, classified, in line order (optionally by kind and
        starting at or after a cycle)."""
        return [item for item in self.segment_log.get(session, [])
                if (kinds is None or item.kind in kinds) and item.cycle >= after]

    async def wait_segment(self, session, kinds, after, timeout, what=None, step=32):
        """Wait for the first frame of a session of one of kinds that starts at or after a cycle."""
        what = what or f"a {'/'.join(kinds)} frame of session {session}"
        found = []
        await self.wait_until(lambda: found.extend(self.engine_segments(session, kinds, after)[:1]) or found,
                              timeout, what, step=step)
        return found[0]

    def first_beat_bound(self, cap):
        """Return bound(frame, t0), the latest cycle in which an order's first beat may be valid and
        whether a background frame is ahead of it: cycle 3 on an idle line, else the cycle after the
        frame ahead, and behind a background frame no later than the remainder of one capped frame
        plus 3 cycles."""
        frames = sorted(self.mac.frames, key=lambda f: f.start_cycle)
        position = {id(f): i for i, f in enumerate(frames)}
        background = {id(f) for f in self.background}
        remainder = (cap - 4 + 3) // 4

        def bound(frame, t0):
            allowed = t0 + 3
            index = position[id(frame)]
            before = frames[index - 1] if index > 0 else None
            if before is None or before.end_cycle + 1 <= allowed:
                return allowed, False
            if id(before) in background:
                return min(before.end_cycle + 1, t0 + 3 + remainder), True
            return before.end_cycle + 1, False

        return bound

    def check_stream(self, session, size, fin=False):
        """Check every data segment of a session against the committed bytes; returns faults.

        Call after check_orders, which fills the committed bytes. size is the largest retransmitted
        payload; with fin, no data may cover the FIN's sequence number.
        """
        info = self.sessions[session]
        fin_seq = info.next_seq if fin else None
        check = sm.StreamCheck(first_seq=info.first_seq, committed=bytes(info.committed), size=size,
                               fin_seq=fin_seq)
        for item in self.engine_segments(session):
            if item.payload:
                check.data(item, item.kind != "order")
        return [f"session {session}: {fault}" for fault in check.faults]

    def timing(self, what, start, event, us, early=0, late=400):
        """Check that an event in cycle event follows a timer of us microseconds armed in cycle start.

        early and late widen the window in cycles for frame building on either side. Returns a list
        with the fault, or an empty one; logs the measured time either way.
        """
        earliest, latest = self.tick.window(us, late)
        earliest -= early
        if latest is None:
            # A sped-up tick lets the wheel fall behind, so allow 1% of the time on top
            latest = self.tick.cycles(us + us // 100 + 1 + sm.WHEEL_LATE_US) + late
        elapsed = event - start
        measured = elapsed * self.tick.increment / self.tick.modulus
        self.log(f"{what}: {elapsed} cycles ({measured:.1f} us) after cycle {start}, timer {us} us,"
                 f" allowed {earliest} to {latest} cycles")
        if not earliest <= elapsed <= latest:
            return [f"{what}: {elapsed} cycles after cycle {start}, expected {earliest} to {latest}"
                    f" for a {us} us timer"]
        return []

    def peer_ack(self, session, ack=None, window=None):
        """Make the peer send an ACK now, past the link faults, with a chosen acknowledgment and window."""
        conn = self.peer.connection(self.sessions[session].remote_port)
        return self.peer.send_raw(conn, m.ACK, ack=ack, window=window, cycle=self.cycle)

    # Orders

    def order(self, session, template, **kwargs):
        """Queue an OrderRequest for the strategy driver and return it."""
        return self.strategy.queue(OrderRequest(session=session, template=template, **kwargs))

    async def send_order(self, session, template, timeout=20000, **kwargs):
        """Queue an order and wait for its final result; returns the OrderRequest."""
        order = self.order(session, template, **kwargs)
        await self.wait_order(order, timeout)
        return order

    async def wait_order(self, order, timeout=20000):
        await self.wait_for(lambda: order.final is not None, timeout, f"final result of {order.session}/{order.template}")

    async def drain(self, timeout=50000):
        """Wait until every queued order has its final result and the line and peer are quiet."""
        try:
            await self.wait_for(lambda: self.strategy.idle() and all(o.final is not None for o in self.orders),
                                timeout, "every order to finish")
        except AssertionError:
            for order in self.orders:
                if order.final is None:
                    self.log(f"unfinished: session {order.session} template {order.template} t0 {order.t0}"
                             f" decided {order.decided} results {[str(r) for r in order.results]}"
                             f" frame {getattr(order.frame, 'beats', order.frame)}")
            self.log(f"{len(self.strategy.pending)} orders not triggered, open {self.strategy.open}")
            raise
        await self.wait_for(lambda: self.mac.current is None and self.rx.idle() and not self.peer.outbox,
                            timeout, "quiet line")
        await self.cycles(64)

    # Checks

    def h_at(self, order, cycle):
        """Highest beat of the order loaded into the output register as seen in cycle (-1 before)."""
        frame = order.frame
        if frame is None or isinstance(frame, str):
            return -1
        h = -1
        for j, first in enumerate(frame.first_valid):
            if first <= cycle:
                h = j
        return h

    def expected_order(self, order):
        """Build the model Order for a handshaken request from what the testbench wrote."""
        info = self.sessions[order.session]
        length, pad_mode, pad_offset = self.descriptors[(order.session, order.template)]
        conn = self.peer.connection(info.remote_port)
        # Count peer data once the engine has taken it
        ack = m.seq_add(info.peer.isn, 1)
        if conn is not None:
            ack = m.seq_add(conn.iss, 1 + len(conn.send_buffer) + int(conn.fin_sent))
        header = m.build_frame(PEER_MAC, self.local_mac, self.local_ip, PEER_IP, info.local_port, info.remote_port,
                               0, ack, m.ACK | m.PSH, info.advertised)[:m.HEADER_BYTES]
        return m.Order(session=order.session, template=order.template, length=length, seq=order.seq,
                       pad_mode=pad_mode, pad_offset=pad_offset,
                       message=self.templates[(order.session, order.template)], header=header)

    def check_order(self, order, check_timing=True):
        """Check one finished order against the model; returns a list of faults (empty when good).

        Applies the order's fields and decision in cycle order with h taken from the bus, predicts
        the forced abort, the final code, the frame (or its cut prefix) and the results.
        """
        faults = []
        info = self.sessions.get(order.session)
        name = f"order {order.session}/{order.template} t0 {order.t0}"
        if info is None:
            return [f"{name}: session not opened by the testbench"]
        order.seq = info.next_seq
        if order.refused:
            final = order.final
            if len(order.results) != 1:
                faults.append(f"{name}: refused with {len(order.results)} results")
            if not self._queued_in_time(order.t0 + 3, final.cycle):
                faults.append(f"{name}: refusal in cycle {final.cycle - order.t0}, expected 3")
            if final.seq != order.seq or final.length != order.length:
                faults.append(f"{name}: refusal carries seq {final.seq:08x} length {final.length},"
                              f" expected {order.seq:08x} {order.length}")
            if order.frame is not None and not isinstance(order.frame, str):
                faults.append(f"{name}: refused but a frame was sent")
            return faults
        expected = self.expected_order(order)
        order.expected = expected
        frame = order.frame
        if frame is None or isinstance(frame, str):
            return faults + [f"{name}: accepted but no frame finished on the line"]

        # No background frame may start while the order waits, except in the cycle after a refusal
        # issued in the order's handshake cycle
        turn = any(o.refused and o.t0 + 3 == order.t0 for o in self.strategy.handshakes)
        for other in self.background:
            if turn and other.start_cycle == order.t0 + 1:
                continue
            if order.t0 < other.start_cycle < frame.start_cycle:
                faults.append(f"{name}: background frame started in cycle {other.start_cycle} while the order waited")

        # Replay fields and decision in cycle order
        last_load = frame.first_valid[-1] - 1 if len(frame.first_valid) == order.frame_beats else None
        events = []
        for f in order.fields:
            if f.presented is not None:
                events.append((f.presented, 0, f))
        if order.decided is not None:
            events.append((order.decided, 1, order.decision))
        if last_load is not None:
            events.append((last_load, 2, None))
        events.sort(key=lambda e: (e[0], e[1]))
        abort_cycle = None
        forced_cycle = None
        for cycle, kind, item in events:
            if kind == 0:
                if expected.decision is not None or expected.forced is not None:
                    continue
                code = expected.apply_field(item.offset, item.data, self.h_at(order, cycle))
                if code is not None:
                    abort_cycle = cycle
                    forced_cycle = cycle
            elif kind == 1:
                if expected.decision is None:
                    expected.decide(item == COMMIT)
                    if item != COMMIT and expected.forced is None:
                        abort_cycle = cycle
            elif expected.last_beat_loaded() is not None:
                abort_cycle = cycle
                forced_cycle = cycle
        if expected.decision is None:
            faults.append(f"{name}: the testbench never decided the order")

        # Frame shape
        full = expected.frame()
        total_beats = beats_of(expected.length)
        if abort_cycle is None:
            if frame.status != OK:
                faults.append(f"{name}: committed order ended {frame.status}")
            if frame.data != full:
                faults.append(f"{name}: frame differs from the model: {_diff(frame.data, full)}")
        else:
            cut = min(self.h_at(order, abort_cycle) + 2, total_beats)
            if frame.status == OK:
                faults.append(f"{name}: aborted order passed the MAC without tuser")
            if frame.beats != cut:
                faults.append(f"{name}: aborted frame has {frame.beats} beats, expected {cut}"
                              f" (abort in cycle {abort_cycle}, h {self.h_at(order, abort_cycle)})")
            prefix = min(len(frame.data), 4 * (cut - 1), len(full))
            compare = [i for i in range(prefix) if not 48 <= i < 52]
            bad = [i for i in compare if frame.data[i] != full[i]]
            if bad:
                shown = ", ".join(f"{i}: {frame.data[i]:02x} vs {full[i]:02x}" for i in bad[:8])
                faults.append(f"{name}: aborted frame differs from the model at bytes {shown}")

        # Results
        want = expected.results()
        got = [(r.code, r.session, r.seq, r.length) for r in order.results]
        if got != want:
            faults.append(f"{name}: results {[_fmt(r) for r in got]}, expected {[_fmt(r) for r in want]}")
        # A field fault before the check is reported after it, in cycle 3 (Results)
        forced_due = None if forced_cycle is None else forced_cycle + 1
        if forced_due is not None and kind_of_forced_is_field(order) and forced_cycle - order.t0 <= 1:
            forced_due = order.t0 + 3
        if forced_due is not None and order.forced is not None \
                and not self._queued_in_time(forced_due, order.forced.cycle):
            faults.append(f"{name}: forced result in cycle {order.forced.cycle}, cause in {forced_cycle}")
        final = order.final
        if final is not None and (order.decided is None or final.cycle <= order.decided):
            faults.append(f"{name}: final result in cycle {final.cycle} before the decision"
                          f" (decided {order.decided})")
        if final is not None and final.cycle <= frame.end_cycle:
            faults.append(f"{name}: final result in cycle {final.cycle}, last beat in {frame.end_cycle}")
        if expected.committed:
            info.committed += expected.payload()
        if faults:
            faults.append(f"{name}: {self.describe(order, expected)}")
        return faults

    def _queued_in_time(self, due, cycle):
        """A result due in cycle due may wait behind results issued in every cycle before it."""
        if cycle < due:
            return False
        issued = {r.cycle for r in self.results}
        return all(c in issued for c in range(due, cycle))

    def describe(self, order, expected=None):
        """One line with everything the checker knows about an order, for fault reports."""
        length, pad_mode, pad_offset = self.descriptors.get((order.session, order.template), (0, 0, 0))
        fields = [(f.offset, f.presented - order.t0, self.h_at(order, f.presented)) for f in order.fields
                  if f.presented is not None]
        frame = order.frame
        beats = getattr(frame, "beats", None)
        start = getattr(frame, "first_valid", [None])[0] if beats else None
        text = (f"session {order.session} template {order.template} t0 {order.t0} length {length}"
                f" {'pad at ' + str(pad_offset) if pad_mode else 'in-order'} fields (offset, cycle, h) {fields}"
                f" decision {order.decision} at {None if order.decided is None else order.decided - order.t0}"
                f" frame {beats} beats from cycle {None if start is None else start - order.t0}")
        if expected is not None:
            text += f" model fields {sorted(expected.fields)} forced {expected.forced}"
        return text

    def check_orders(self, orders=None):
        """Check every handshaken order not checked before, in handshake order; returns the faults.

        Each order is checked once, because checking adds its bytes to the session's committed stream.
        """
        faults = []
        for order in orders or self.orders:
            if not order.checked:
                order.checked = True
                faults += self.check_order(order)
        return faults

    def check_peer(self, sessions=None):
        """Every committed byte reached the peer exactly once, and the peer saw no fault."""
        faults = list(self.peer.all_errors())
        for index in sessions or self.sessions:
            info = self.sessions[index]
            conns = self.peer.all_connections(info.remote_port)
            if not conns:
                faults.append(f"session {index}: no peer connection")
                continue
            delivered = conns[-1].delivered
            if delivered != bytes(info.committed):
                faults.append(f"session {index}: peer received {len(delivered)} bytes, committed"
                              f" {len(info.committed)}: {_diff(delivered, bytes(info.committed))}")
        return faults

    def check_mac(self, allow_underrun=False):
        faults = list(self.mac.errors) + list(self.errors)
        if not allow_underrun:
            faults += [f"underrun of a frame started in cycle {f.start_cycle}" for f in self.mac.underruns()
                       if not f.during_reset]
        return faults

    def pcap(self, name, allowed=ALLOWED_WARNINGS):
        """Write the capture to build/.../<name>.pcap, read it back and run tshark; raise on faults."""
        base = Path(os.environ.get("COA_PCAP_DIR", Path.cwd()))
        path = base / f"{name}.pcap"
        write_and_check(self.capture, path, allowed=allowed, log=self.log)
        return path

    def finish(self, name, extra=(), peer=True, allowed=ALLOWED_WARNINGS):
        """Run the MAC, peer and tshark checks plus any extra faults and fail with all of them.

        With peer False, only the peer's own faults are checked, not the delivered bytes.
        """
        faults = list(extra) + self.check_mac()
        faults += self.check_peer() if peer else list(self.peer.all_errors())
        try:
            self.pcap(name, allowed=allowed)
        except AssertionError as error:
            faults.append(str(error))
        for fault in faults[:40]:
            self.log(f"FAULT {fault}")
        assert not faults, f"{len(faults)} faults, first: {faults[0]}"


def _fmt(result):
    code, session, seq, length = result
    return f"{RESULT_NAMES.get(code, code)}/{session}/{seq:08x}/{length}"


def _diff(got, want):
    if len(got) != len(want):
        prefix = f"length {len(got)} vs {len(want)}; "
    else:
        prefix = ""
    bad = [i for i, (a, b) in enumerate(zip(got, want)) if a != b]
    if bad:
        shown = ", ".join(f"{i}: {got[i]:02x} vs {want[i]:02x}" for i in bad[:12])
        return prefix + f"first difference at byte {bad[0]}: {got[bad[0]]:02x} vs {want[bad[0]]:02x}" \
            + f" ({len(bad)} bytes differ: {shown})"
    return prefix + "common part equal"
