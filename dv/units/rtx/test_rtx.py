# Retransmit ring write tests

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from clock_reset import start_in_reset  # noqa: E402

MASK32 = 0xFFFFFFFF
PAYLOAD_BEAT = 13
HEADER_BYTES = 54
SETTLE_CYCLES = 6


class RingModel:
    """Committed bytes per session, indexed by sequence number."""

    def __init__(self, sessions, ring_width):
        self.ring_bytes = 1 << ring_width
        self.sessions = sessions
        self.una = [0] * sessions
        self.nxt = [0] * sessions
        self.planned = [0] * sessions
        self.stable = [0] * sessions
        self.bytes = [dict() for _ in range(sessions)]
        self.commits = [deque() for _ in range(sessions)]

    def open(self, session, seq):
        self.una[session] = self.nxt[session] = self.stable[session] = self.planned[session] = seq
        self.bytes[session] = {}
        self.commits[session].clear()

    def make_room(self, session, length):
        """Advance SND.UNA so that the order's last word stays within the ring."""
        end = (self.planned[session] + length) & MASK32
        floor = (end - self.ring_bytes + 3) & MASK32 & ~3
        if ((floor - self.una[session]) & MASK32) < 1 << 31:
            self.una[session] = floor
        for seq in [s for s in self.bytes[session] if ((s - self.una[session]) & MASK32) >= 1 << 31]:
            del self.bytes[session][seq]

    def commit(self, session, seq, message, cycle):
        for index, value in enumerate(message):
            self.bytes[session][(seq + index) & MASK32] = value
        self.nxt[session] = (seq + len(message)) & MASK32
        self.commits[session].append((cycle, self.nxt[session]))

    def settle(self, cycle):
        for session in range(self.sessions):
            queue = self.commits[session]
            while queue and queue[0][0] + SETTLE_CYCLES <= cycle:
                self.stable[session] = queue.popleft()[1]

    def expected_word(self, session, word):
        """Return the known bytes of a ring word as a list of four values or None."""
        lanes = []
        settled = (self.stable[session] - self.una[session]) & MASK32
        if settled >= 1 << 31:
            return [None] * 4
        for lane in range(4):
            offset = (word * 4 + lane - self.una[session]) % self.ring_bytes
            seq = (self.una[session] + offset) & MASK32
            inside = ((seq - self.una[session]) & MASK32) < settled
            lanes.append(self.bytes[session].get(seq) if inside else None)
        return lanes


def order_beats(seq, message, abort_beat, rng):
    """Return the tap beats of one order frame as dictionaries, ending at abort_beat if set."""
    length = len(message)
    frame_beats = (HEADER_BYTES + length + 3) // 4
    last_beat = frame_beats - 1 if abort_beat is None else min(abort_beat, frame_beats - 1)
    beats = []
    for beat in range(PAYLOAD_BEAT, last_beat + 1):
        data = 0
        keep = 0
        for lane in range(4):
            index = beat * 4 + lane - HEADER_BYTES
            if 0 <= index < length:
                value = message[index]
                keep |= 1 << lane
            else:
                value = rng.getrandbits(8)
            data |= value << (8 * lane)
        beats.append({"seq": seq, "data": data, "keep": keep, "first": beat == PAYLOAD_BEAT,
                      "last": beat == last_beat, "commit": abort_beat is None and beat == last_beat})
    return beats


class Bench:
    """Drives the tap and the host read port cycle by cycle against the model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.session_width = int(os.environ["RTX_SESSION_WIDTH"])
        self.ring_width = int(os.environ["RTX_RING_WIDTH"])
        self.sessions = 1 << self.session_width
        self.words = 1 << (self.ring_width - 2)
        self.model = RingModel(self.sessions, self.ring_width)
        self.cycle_count = 0
        self.beats = deque()
        self.request = None
        self.pending = deque()
        self.stats = {"orders": 0, "commits": 0, "aborts": 0, "reads": 0, "bytes_checked": 0, "merges": 0}

    async def start(self):
        start_in_reset(self.dut)
        self.idle()
        self.dut.s_host_valid.value = 0
        self.dut.s_host_addr.value = 0
        self.dut.m_rtx_tready.value = 1
        for name in ("st_state", "st_snd_una", "st_snd_nxt", "st_fin_sent", "st_eff_mss", "st_rcv_nxt",
                     "st_rcv_wnd", "st_syn_wnd", "st_ws_ok", "st_ip_sum", "st_tcp_sum", "rto_valid",
                     "rto_session", "seg_valid", "seg_session", "seg_una_en", "seg_una", "seg_dup_third",
                     "init_valid", "init_session", "init_isn", "reset_valid", "reset_session",
                     "st_snd_wnd", "state_wr_valid", "state_wr_session", "state_wr_state",
                     "m_hdr_rd_grant", "m_hdr_rd_data"):
            getattr(self.dut, name).value = 0
        self.dut.cfg_bg_cap.value = 1518
        await self.reset()

    async def reset(self, cycles=3):
        self.dut.rst.value = 1
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            assert int(self.dut.s_host_ready.value) == 0, "s_host_ready high in reset"
            assert int(self.dut.m_rtx_tvalid.value) == 0
        self.dut.rst.value = 0
        self.beats.clear()
        self.request = None
        self.pending.clear()

        # Offer a read right after reset, which must wait a cycle
        assert int(self.dut.s_host_ready.value) == 0, "s_host_ready high in the first cycle after reset"

    def idle(self):
        self.dut.tap_valid.value = 0
        self.dut.tap_session.value = 0
        self.dut.tap_seq.value = 0
        self.dut.tap_data.value = 0
        self.dut.tap_keep.value = 0
        self.dut.tap_first.value = 0
        self.dut.tap_last.value = 0
        self.dut.tap_commit.value = 0

    def queue_order(self, session, length, abort_beat):
        """Schedule an order frame on the tap after its untapped header beats."""
        model = self.model
        model.make_room(session, length)
        seq = model.planned[session]
        if abort_beat is None:
            model.planned[session] = (seq + length) & MASK32
        message = [self.rng.getrandbits(8) for _ in range(length)]
        if seq & 3 and ((seq - model.una[session]) & MASK32) >= 4 - (seq & 3):
            self.stats["merges"] += 1
        beats = order_beats(seq, message, abort_beat, self.rng)
        for _ in range(PAYLOAD_BEAT + self.rng.choice([0, 0, 1, 5])):
            self.beats.append(None)
        for beat in beats:
            beat.update(session=session, message=message)
            self.beats.append(beat)
            while self.rng.random() < 0.15:
                self.beats.append(None)
        self.stats["orders"] += 1
        if abort_beat is None:
            self.stats["commits"] += 1
        else:
            self.stats["aborts"] += 1

    def new_request(self, sessions):
        session = self.rng.choice(sessions)
        model = self.model
        if self.rng.random() < 0.7 and model.stable[session] != model.una[session]:
            span = (model.stable[session] - model.una[session]) & MASK32
            seq = (model.una[session] + self.rng.randrange(span)) & MASK32
            word = (seq >> 2) % self.words
        else:
            word = self.rng.randrange(self.words)
        return session, word

    async def step(self, read_rate, sessions):
        """Run one cycle: check responses, drive the tap and host port, then pass the edge."""
        dut = self.dut
        self.model.settle(self.cycle_count)

        # Check against the request's snapshot
        if int(dut.s_host_rsp_valid.value):
            assert self.pending, "host response with no request"
            session, word, expected = self.pending.popleft()
            value = int(dut.s_host_rsp_data.value)
            for lane, byte in enumerate(expected):
                if byte is not None:
                    got = (value >> (8 * lane)) & 0xFF
                    assert got == byte, f"session {session} word {word:#x} lane {lane}: {got:#04x}, expected {byte:#04x}"
                    self.stats["bytes_checked"] += 1

        # Offer and hold a host read
        if self.request is None and self.rng.random() < read_rate:
            self.request = self.new_request(sessions)
        if self.request is not None:
            session, word = self.request
            dut.s_host_valid.value = 1
            dut.s_host_addr.value = (session << (self.ring_width - 2)) | word
            if int(dut.s_host_ready.value):
                self.pending.append((session, word, self.model.expected_word(session, word)))
                self.stats["reads"] += 1
                self.request = None
        else:
            dut.s_host_valid.value = 0
            dut.s_host_addr.value = self.rng.getrandbits(self.session_width + self.ring_width - 2)

        # Drive the next tap beat
        beat = self.beats.popleft() if self.beats else None
        if beat is None:
            self.idle()
            dut.tap_data.value = self.rng.getrandbits(32)
        else:
            dut.tap_valid.value = 1
            dut.tap_session.value = beat["session"]
            dut.tap_seq.value = beat["seq"]
            dut.tap_data.value = beat["data"]
            dut.tap_keep.value = beat["keep"]
            dut.tap_first.value = int(beat["first"])
            dut.tap_last.value = int(beat["last"])
            dut.tap_commit.value = int(beat["commit"])
            if beat["commit"]:
                self.model.commit(beat["session"], beat["seq"], beat["message"], self.cycle_count)
        await FallingEdge(dut.clk)
        self.cycle_count += 1

    async def drain(self, sessions):
        while self.beats or self.pending or self.request is not None:
            await self.step(0.0, sessions)
        for _ in range(SETTLE_CYCLES + 2):
            await self.step(0.0, sessions)

    async def read_back(self, sessions):
        """Read every word holding committed bytes of each session and compare."""
        for session in sessions:
            model = self.model
            span = (model.nxt[session] - model.una[session]) & MASK32
            first = model.una[session] >> 2
            count = (((model.una[session] & 3) + span + 3) >> 2) if span else 0
            for index in range(count):
                self.request = (session, (first + index) % self.words)
                while self.request is not None:
                    await self.step(0.0, sessions)
        await self.drain(sessions)

    async def traffic(self, orders, sessions, read_rate, abort_rate, long_orders=False):
        """Queue random orders and run until they have streamed."""
        for _ in range(orders):
            session = self.rng.choice(sessions)
            length = self.rng.choice([1, 2, 3, 4, 5, 64, 255, 256, self.rng.randrange(1, 257)])
            if long_orders:
                length = self.rng.randrange(200, 257)
            abort_beat = None
            if self.rng.random() < abort_rate:
                frame_beats = (HEADER_BYTES + length + 3) // 4
                abort_beat = self.rng.choice([PAYLOAD_BEAT, frame_beats - 1, self.rng.randrange(frame_beats)])
            self.queue_order(session, length, abort_beat)
            while len(self.beats) > 8:
                await self.step(read_rate, sessions)
        while self.beats:
            await self.step(read_rate, sessions)

    def log(self, label):
        self.dut._log.info("%s: %s", label, ", ".join(f"{k} {v}" for k, v in self.stats.items()))


def start_sequences(bench, sessions):
    """Open each session at a random sequence number, some just before the wrap."""
    for index, session in enumerate(sessions):
        if index % 2 == 0:
            seq = (MASK32 - bench.rng.randrange(700)) & MASK32
        else:
            seq = bench.rng.getrandbits(32)
        bench.model.open(session, seq)


# Fail a test that runs past 200,000 cycles
WATCHDOG = {"timeout_time": 200_000 * 3103, "timeout_unit": "ps"}


@cocotb.test(**WATCHDOG)
async def random_orders(dut):
    """Random orders on several sessions with commits, aborts, sequence wrap and host reads."""
    bench = Bench(dut, 3)
    await bench.start()
    sessions = sorted(bench.rng.sample(range(bench.sessions), min(6, bench.sessions)))
    start_sequences(bench, sessions)
    wraps_before = {s: bench.model.nxt[s] for s in sessions}
    starts = dict(wraps_before)

    for round_index in range(4):
        await bench.traffic(120, sessions, read_rate=0.3, abort_rate=0.3)
        bench.log(f"round {round_index + 1}")
    wrapped = sum(1 for s in sessions if bench.model.nxt[s] < wraps_before[s])
    dut._log.info("%d sessions wrapped past 2^32", wrapped)
    assert wrapped > 0, "no session wrapped its sequence number"

    # Run twice around the ring
    laps_orders = 2 * bench.model.ring_bytes // 200 + 2
    await bench.traffic(laps_orders, sessions[:1], read_rate=0.3, abort_rate=0.1, long_orders=True)
    bench.log("ring laps")
    laps = sum(1 for s in sessions if ((bench.model.nxt[s] - starts[s]) & MASK32) > bench.model.ring_bytes)
    dut._log.info("%d sessions wrote more than one ring", laps)
    assert laps > 0, "no ring wrapped"

    await bench.drain(sessions)
    checked_before = bench.stats["bytes_checked"]
    await bench.read_back(sessions)
    bench.log("read back")
    assert bench.stats["bytes_checked"] - checked_before > 1000, "read back checked too few bytes"
    assert bench.stats["merges"] > 50, "too few orders merged with a saved tail"


@cocotb.test(**WATCHDOG)
async def short_orders_back_to_back(dut):
    """One- to five-byte orders at every start lane with no gaps inside frames."""
    bench = Bench(dut, 4)
    await bench.start()
    sessions = [0, bench.sessions - 1]
    start_sequences(bench, sessions)
    for _ in range(300):
        session = bench.rng.choice(sessions)
        abort = bench.rng.random() < 0.2
        bench.queue_order(session, bench.rng.randrange(1, 6), PAYLOAD_BEAT if abort else None)
        while len(bench.beats) > 4:
            await bench.step(0.5, sessions)
    await bench.drain(sessions)
    await bench.read_back(sessions)
    bench.log("short orders")
    assert bench.stats["bytes_checked"] > 500


@cocotb.test(**WATCHDOG)
async def reset_mid_order(dut):
    """Reset while an order streams, then reopen the sessions and check new traffic."""
    bench = Bench(dut, 5)
    await bench.start()
    sessions = sorted(bench.rng.sample(range(bench.sessions), min(3, bench.sessions)))
    start_sequences(bench, sessions)
    await bench.traffic(40, sessions, read_rate=0.3, abort_rate=0.2)
    bench.queue_order(sessions[0], 200, None)
    for _ in range(PAYLOAD_BEAT + 10):
        await bench.step(0.3, sessions)
    await bench.reset(cycles=2)

    # Read right after reset
    reads = bench.stats["reads"]
    bench.request = (sessions[0], 0)
    await bench.step(0.0, sessions)
    assert bench.stats["reads"] == reads, "read accepted in the first cycle after reset"
    await bench.step(0.0, sessions)
    assert bench.stats["reads"] == reads + 1, "read not accepted in the second cycle after reset"

    start_sequences(bench, sessions)
    await bench.traffic(80, sessions, read_rate=0.3, abort_rate=0.2)
    await bench.drain(sessions)
    await bench.read_back(sessions)
    bench.log("after reset")
    assert bench.stats["bytes_checked"] > 1000


@cocotb.test(**WATCHDOG)
async def one_cycle_reset_after_read(dut):
    """A one-cycle reset right after a host read drops the read, and the port and checkers carry on."""
    bench = Bench(dut, 7)
    await bench.start()
    sessions = sorted(bench.rng.sample(range(bench.sessions), min(3, bench.sessions)))
    for attempt in range(4):
        start_sequences(bench, sessions)
        await bench.traffic(10, sessions, read_rate=0.3, abort_rate=0.2)

        # Reset in the cycle after a read is taken, so its answer would fall in the first cycle after reset
        reads = bench.stats["reads"]
        while bench.stats["reads"] == reads:
            bench.request = bench.request or bench.new_request(sessions)
            await bench.step(0.0, sessions)
        await bench.reset(cycles=1)
        for _ in range(4):
            assert int(dut.s_host_rsp_valid.value) == 0, "answer to a read taken before the reset"
            await bench.step(0.0, sessions)
    start_sequences(bench, sessions)
    await bench.traffic(40, sessions, read_rate=0.3, abort_rate=0.2)
    await bench.drain(sessions)
    await bench.read_back(sessions)
    bench.log("after one-cycle resets")
    assert bench.stats["bytes_checked"] > 500


@pytest.mark.parametrize("build", ["large", "small"])
def test_rtx_runner(build):
    from sim import DV, LARGE, RTL, SMALL, run

    RTX_SOURCES = [RTL / f"{name}.v" for name in ("coa_ram_sp", "coa_ram_1r1w", "coa_rtx_pick", "coa_rtx_resolve", "coa_rtx_sched",
                                                   "coa_rtx_builder", "coa_rtx")]
    RTX_CHECKERS = [DV / "checkers" / "coa_rtx_checker.sv"]

    params = LARGE if build == "large" else SMALL
    models = sorted((DV / "models").glob("*.v"))
    run(
        top="coa_rtx",
        sources=[*RTX_SOURCES, *models, *RTX_CHECKERS],
        test_module="test_rtx",
        build_name=f"core/rtx_{build}",
        parameters={"SESSION_WIDTH": params["SESSION_WIDTH"], "RING_WIDTH": params["RING_WIDTH"]},
        extra_env={"RTX_SESSION_WIDTH": str(params["SESSION_WIDTH"]), "RTX_RING_WIDTH": str(params["RING_WIDTH"])},
    )
