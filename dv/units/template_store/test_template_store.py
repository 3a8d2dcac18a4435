# Template store tests

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from clock_reset import start_in_reset  # noqa: E402

HEADER_BYTES = 54
MAX_LENGTH = 256
TEMPLATE_WORDS = 64
HEADER_WORDS = 16
VALID_BIT = 1 << 31

INVALID = "invalid"
PENDING = "pending"
VALID = "valid"


def fold(total):
    """Fold a sum to 16 bits with end-around carry."""
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def template_sum(words, length):
    """Ones'-complement sum of the first length message bytes as TCP checksum words."""
    data = b"".join(word.to_bytes(4, "little") for word in words)[:length]
    if len(data) % 2:
        data += b"\x00"
    return fold(sum((data[i] << 8) | data[i + 1] for i in range(0, len(data), 2)))


def well_formed(length, pad_mode, pad):
    """Descriptor rule of the interface specification."""
    if not 1 <= length <= MAX_LENGTH:
        return False
    if pad_mode:
        return pad % 2 == 0 and pad >= HEADER_BYTES and pad + 2 <= HEADER_BYTES + length
    return True


def desc_register(length, pad_mode, pad, junk=0):
    """DESC register value, with optional bits outside the fields."""
    return (length & 0x1FF) | (pad_mode << 9) | ((pad & 0x1FF) << 16) | (junk & 0xFE00FC00)


class Model:
    """Transaction-level view of the memories and the descriptor valid bits."""

    def __init__(self, session_width, template_width):
        self.session_width = session_width
        self.template_width = template_width
        self.slots = 1 << (session_width + template_width)
        self.words = {}
        self.header = {}
        self.desc = {}
        self.state = {}
        self.expected_sum = {}

    def slot_words(self, slot, length):
        count = (length + 3) // 4
        return [self.words.get((slot << 6) | j) for j in range(count)]

    def write_word(self, address, data):
        self.words[address] = data
        self.state[address >> 6] = INVALID

    def write_desc(self, slot, value):
        length = value & 0x1FF
        pad_mode = (value >> 9) & 1
        pad = (value >> 16) & 0x1FF
        # A DESC write waits for a running sum, so every other pending sum is done
        for other, state in self.state.items():
            if state == PENDING and other != slot:
                self.state[other] = VALID
        self.desc[slot] = (length, pad_mode, pad)
        if well_formed(length, pad_mode, pad):
            words = self.slot_words(slot, length)
            assert None not in words, f"slot {slot}: template not fully written"
            self.expected_sum[slot] = template_sum(words, length)
            self.state[slot] = PENDING
        else:
            self.state[slot] = INVALID

    def reset(self):
        self.state = {}

    def check_status(self, slot, valid, total, where):
        """Check a valid bit and sum seen at a port, resolving a pending sum."""
        state = self.state.get(slot, INVALID)
        if state == INVALID:
            assert not valid, f"{where}: slot {slot} valid, expected invalid"
        elif state == VALID:
            assert valid, f"{where}: slot {slot} invalid, expected valid"
        if valid:
            assert total == self.expected_sum[slot], (
                f"{where}: slot {slot} sum {total:#06x}, expected {self.expected_sum[slot]:#06x}"
            )
            self.state[slot] = VALID


class HostRequest:
    def __init__(self, write, desc, address, wdata, check):
        self.write = write
        self.desc = desc
        self.address = address
        self.wdata = wdata
        self.check = check
        self.accepted = None
        self.replied = None
        self.data = None


class HostAgent:
    """Drives s_host_* with valid/ready: at most one read and one write outstanding."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.queue = deque()
        self.current = None
        self.read_out = None
        self.write_out = None
        self.gap = 0
        self.max_gap = 2
        self.allow_same_slot = False
        self.longest_wait = 0
        self.writes_in_use = 0
        self.overlapped = 0

    def can_present(self, request):
        """One request of each kind, and never a read and a write of one slot together."""
        own = self.write_out if request.write else self.read_out
        other = self.read_out if request.write else self.write_out
        if own is not None:
            return False
        if other is not None and not self.allow_same_slot:
            return (other.address >> 6) != (request.address >> 6)
        return True

    def drive(self):
        if (self.current is None and self.queue and self.gap == 0
                and self.can_present(self.queue[0])):
            self.current = self.queue.popleft()
        request = self.current
        self.dut.s_host_valid.value = int(request is not None)
        if request is not None:
            self.dut.s_host_write.value = int(request.write)
            self.dut.s_host_desc.value = int(request.desc)
            self.dut.s_host_addr.value = request.address
            self.dut.s_host_wdata.value = request.wdata

    def sample(self):
        cycle = self.bench.cycle
        if int(self.dut.s_host_rsp_valid.value):
            # With both outstanding the response is the read's
            if self.read_out is not None:
                request, self.read_out = self.read_out, None
            else:
                assert self.write_out is not None, f"cycle {cycle}: host response with no request"
                request, self.write_out = self.write_out, None
            assert int(self.dut.s_host_rsp_error.value) == 0, f"cycle {cycle}: host response error"
            request.replied = cycle
            request.data = int(self.dut.s_host_rsp_data.value)
            self.longest_wait = max(self.longest_wait, cycle - request.accepted)
            request.check(request)
        if self.current is not None and int(self.dut.s_host_ready.value):
            request = self.current
            assert not self.bench.in_reset, f"cycle {cycle}: host request taken in reset"
            request.accepted = cycle
            if request.write and (request.address >> 6) in self.bench.launch.use:
                self.writes_in_use += 1
            if request.write:
                self.write_out = request
            else:
                self.read_out = request
            if self.read_out is not None and self.write_out is not None:
                self.overlapped += 1
            self.current = None
            self.gap = self.bench.rng.randint(0, self.max_gap)
        elif self.gap:
            self.gap -= 1

    def drop_outstanding(self):
        self.read_out = None
        self.write_out = None

    def idle(self):
        return (self.current is None and not self.queue and self.read_out is None
                and self.write_out is None)


class LaunchAgent:
    """Launch reads of the three memories, checked the cycle after each read."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.desc_rate = 0.0
        self.hdr_rate = 0.0
        self.msg_rate = 0.0
        self.desc_slots = []
        self.hdr_addresses = []
        self.msg_addresses = []
        self.use = [None, None]
        self.use_timer = [0, 0]
        self.hold_desc_slot = None
        self.issued = []
        self.previous = []
        self.checked = 0
        self.hdr_now = False
        self.handshake_cycles = {}
        self.unchecked = set()

    def drive(self):
        rng = self.bench.rng
        model = self.bench.model
        self.issued = []
        desc_en = bool(self.desc_slots) and rng.random() < self.desc_rate
        desc_slot = rng.choice(self.desc_slots) if desc_en else 0
        if self.hold_desc_slot is not None:
            desc_en = True
            desc_slot = self.hold_desc_slot
        if desc_en:
            self.issued.append(("desc", desc_slot))
            self.handshake_cycles.setdefault(desc_slot, set()).add(self.bench.cycle)
        self.hdr_now = bool(self.hdr_addresses) and rng.random() < self.hdr_rate
        hdr_address = rng.choice(self.hdr_addresses) if self.hdr_now else 0
        if self.hdr_now:
            self.issued.append(("hdr", hdr_address, model.header.get(hdr_address)))
        msg_en = bool(self.msg_addresses) and rng.random() < self.msg_rate
        msg_address = rng.choice(self.msg_addresses) if msg_en else 0
        if msg_en:
            self.issued.append(("msg", msg_address, model.words.get(msg_address)))
        self.dut.desc_rd_en.value = int(desc_en)
        self.dut.desc_rd_addr.value = desc_slot
        self.dut.hdr_rd_en.value = int(self.hdr_now)
        self.dut.hdr_rd_addr.value = hdr_address
        self.dut.msg_rd_en.value = int(msg_en)
        self.dut.msg_rd_addr.value = msg_address
        slot_width = model.session_width + model.template_width
        for index in range(2):
            if self.use_timer[index]:
                self.use_timer[index] -= 1
                if not self.use_timer[index]:
                    self.use[index] = None
        valid = 0
        address = 0
        for index, slot in enumerate(self.use):
            if slot is not None:
                valid |= 1 << index
                address |= slot << (index * slot_width)
        self.dut.use_valid.value = valid
        self.dut.use_addr.value = address

    def sample(self):
        model = self.bench.model
        cycle = self.bench.cycle
        for read in self.previous:
            if read[0] == "desc":
                slot = read[1]
                data = int(self.dut.desc_rd_data.value)
                if slot in self.unchecked:
                    continue
                if slot in model.desc:
                    length, pad_mode, pad = model.desc[slot]
                    fields = (data & 0x1FF, (data >> 9) & 1, (data >> 10) & 0x1FF)
                    assert fields == (length, pad_mode, pad), (
                        f"cycle {cycle}: launch desc {slot} fields {fields}, expected {model.desc[slot]}"
                    )
                    model.check_status(
                        slot, int(self.dut.desc_rd_valid.value), (data >> 19) & 0xFFFF,
                        f"cycle {cycle}: launch desc"
                    )
                    self.checked += 1
                else:
                    assert not int(self.dut.desc_rd_valid.value), (
                        f"cycle {cycle}: never-written descriptor {slot} valid"
                    )
            else:
                kind, address, expected = read
                port = self.dut.hdr_rd_data if kind == "hdr" else self.dut.msg_rd_data
                if expected is not None:
                    value = int(port.value)
                    assert value == expected, (
                        f"cycle {cycle}: launch {kind} {address:#x} read {value:#010x}, "
                        f"expected {expected:#010x}"
                    )
                    self.checked += 1
        self.previous = self.issued

    def stop(self):
        self.desc_rate = self.hdr_rate = self.msg_rate = 0.0
        self.hold_desc_slot = None
        self.use = [None, None]


class ArbiterAgent:
    """Arbiter header reads: request held until the combinational grant."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.rate = 0.0
        self.addresses = []
        self.current = None
        self.previous = None
        self.strict = False
        self.asking = False
        self.grants = 0
        self.denied = 0

    def drive(self):
        if self.current is None and self.addresses and self.bench.rng.random() < self.rate:
            self.current = self.bench.rng.choice(self.addresses)
        self.asking = self.current is not None
        self.dut.s_arb_rd_en.value = int(self.asking)
        self.dut.s_arb_rd_addr.value = self.current if self.current is not None else 0

    def sample(self):
        cycle = self.bench.cycle
        if self.previous is not None:
            address, expected = self.previous
            value = int(self.dut.s_arb_rd_data.value)
            assert value == expected, (
                f"cycle {cycle}: arbiter read {address:#x} gave {value:#010x}, expected {expected:#010x}"
            )
            self.previous = None
        grant = int(self.dut.s_arb_rd_grant.value)
        launch = self.bench.launch.hdr_now
        requested = self.current is not None
        assert not (grant and launch), f"cycle {cycle}: arbiter granted with a launch header read"
        assert not grant or requested, f"cycle {cycle}: arbiter granted with no request"
        if self.bench.in_reset or self.bench.after_reset:
            assert not grant, f"cycle {cycle}: arbiter granted in or just after reset"
        elif self.strict:
            want = int(requested and not launch and not self.bench.header.pending)
            assert grant == want, f"cycle {cycle}: arbiter grant {grant}, expected {want}"
        if grant:
            expected = self.bench.model.header.get(self.current)
            if expected is not None:
                self.previous = (self.current, expected)
            self.current = None
            self.grants += 1
        elif requested:
            self.denied += 1


class HeaderWriter:
    """Control header writes, valid/ready."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.queue = deque()
        self.current = None
        self.written = 0
        self.pending = False

    def drive(self):
        if self.current is None and self.queue:
            self.current = self.queue.popleft()
        self.dut.s_hdr_wr_valid.value = int(self.current is not None)
        if self.current is not None:
            self.dut.s_hdr_wr_addr.value = self.current[0]
            self.dut.s_hdr_wr_data.value = self.current[1]

    def sample(self):
        if self.bench.in_reset:
            self.pending = False
        elif self.pending and not self.bench.launch.hdr_now:
            self.pending = False
        if self.current is not None and int(self.dut.s_hdr_wr_ready.value):
            assert not self.bench.in_reset, f"cycle {self.bench.cycle}: header write taken in reset"
            self.bench.model.header[self.current[0]] = self.current[1]
            self.current = None
            self.written += 1
            self.pending = True


class RetransmitAgent:
    """Retransmit builder header reads: granted only when launch and the arbiter do not ask."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.rate = 0.0
        self.addresses = []
        self.current = None
        self.previous = None
        self.strict = False
        self.grants = 0
        self.denied = 0
        self.lost_to_arbiter = 0
        self.longest_wait = 0
        self.asked_at = None

    def drive(self):
        if self.current is None and self.addresses and self.bench.rng.random() < self.rate:
            self.current = self.bench.rng.choice(self.addresses)
            self.asked_at = self.bench.cycle
        self.dut.s_rtx_hdr_rd_en.value = int(self.current is not None)
        self.dut.s_rtx_hdr_rd_addr.value = self.current if self.current is not None else 0

    def sample(self):
        cycle = self.bench.cycle
        if self.previous is not None:
            address, expected = self.previous
            value = int(self.dut.s_rtx_hdr_rd_data.value)
            assert value == expected, (
                f"cycle {cycle}: retransmit read {address:#x} gave {value:#010x}, "
                f"expected {expected:#010x}"
            )
            self.previous = None
        grant = int(self.dut.s_rtx_hdr_rd_grant.value)
        arbiter = self.bench.arbiter.asking
        launch = self.bench.launch.hdr_now
        requested = self.current is not None
        assert not (grant and launch), f"cycle {cycle}: retransmit granted with a launch header read"
        assert not (grant and arbiter), f"cycle {cycle}: retransmit granted while the arbiter asks"
        assert not (grant and int(self.dut.s_arb_rd_grant.value)), f"cycle {cycle}: two grants"
        assert not grant or requested, f"cycle {cycle}: retransmit granted with no request"
        if self.bench.in_reset or self.bench.after_reset:
            assert not grant, f"cycle {cycle}: retransmit granted in or just after reset"
        elif self.strict:
            want = int(requested and not launch and not arbiter and not self.bench.header.pending)
            assert grant == want, f"cycle {cycle}: retransmit grant {grant}, expected {want}"
        if grant:
            expected = self.bench.model.header.get(self.current)
            if expected is not None:
                self.previous = (self.current, expected)
            self.longest_wait = max(self.longest_wait, cycle - self.asked_at)
            self.current = None
            self.grants += 1
        elif requested:
            self.denied += 1
            if arbiter and not launch:
                self.lost_to_arbiter += 1


class HoldMonitor:
    """Checks hold_valid and hold_addr against the outstanding host write and the launch uses.

    The hold rises the cycle after a pending write first meets an order in use or a trigger
    handshake on its template, and falls the cycle after the write lands. So the last hold cycle
    is the landing cycle, in which neither an order that was in use when the hold rose nor a
    handshake may touch the template.
    """

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.request = None
        self.holds = 0
        self.new_uses = 0
        self.landings = []

    def drive(self):
        pass

    def reset(self):
        self.request = None

    def matches(self, slot):
        launch = self.bench.launch
        uses = {index for index, used in enumerate(launch.use) if used == slot}
        trigger = ("desc", slot) in launch.issued
        return uses, trigger

    def sample(self):
        bench = self.bench
        cycle = bench.cycle
        hold = int(self.dut.hold_valid.value)
        address = int(self.dut.hold_addr.value)
        if bench.in_reset:
            self.request = None
            return
        if bench.after_reset:
            assert not hold, f"cycle {cycle}: hold up in the cycle after reset"
        out = bench.host.write_out
        request = self.request
        if request is not None and request.replied is not None:
            assert request.replied != cycle or not hold, f"cycle {cycle}: hold up at the response"
            request = self.request = None
        if request is None and out is not None and out.accepted < cycle:
            request = self.request = out
            request.slot = out.address >> 6
            request.changes = not (out.desc and out.address & 1)
            request.met = None
            request.candidate = None
            request.landed = None
            request.mask = set()
            request.last_old = None
        if request is None:
            assert not hold, f"cycle {cycle}: hold with no write outstanding"
            return
        slot = request.slot
        uses, trigger = self.matches(slot)

        # Settle a meet that came after the first pending cycle
        if request.candidate is not None:
            met_at, mask = request.candidate
            request.candidate = None
            if hold:
                request.met, request.mask = met_at, mask
            else:
                request.landed = met_at - 1

        if hold:
            assert request.changes, f"cycle {cycle}: hold for a DESC_STATUS write"
            assert request.met is not None and request.met < cycle, f"cycle {cycle}: hold before a meet"
            assert request.landed is None, f"cycle {cycle}: hold after the write landed"
            assert address == slot, f"cycle {cycle}: hold address {address:#x}, expected {slot:#x}"
            if cycle == request.met + 1:
                self.holds += 1
        elif request.met is not None and request.landed is None:
            assert cycle != request.met + 1, f"cycle {cycle}: no hold after the write met slot {slot:#x}"
            request.landed = cycle - 1
            self.landings.append((request.met, request.landed, request.last_old))

        # Follow the orders the write waits for, and meets that raise the hold
        if request.met is not None and request.landed is None:
            request.mask &= uses
            if request.mask:
                request.last_old = cycle
                assert hold, f"cycle {cycle}: an order the write waits for is in use without the hold"
            if uses - request.mask or trigger:
                self.new_uses += 1
        elif request.met is None and request.landed is None and request.changes and (uses or trigger):
            if cycle == request.accepted + 1:
                request.met, request.mask = cycle, set(uses)
                if uses:
                    request.last_old = cycle
            else:
                request.candidate = (cycle, set(uses))
        if request.landed is not None and request.landed == cycle - 1 and request.met is not None:
            # Check what was in use in the landing cycle, the previous one
            assert request.last_old is None or request.last_old < request.landed, (
                f"cycle {cycle}: write landed at {request.landed} while an older order used it"
            )
            assert request.landed not in self.handshakes(slot), (
                f"cycle {cycle}: write landed in a trigger handshake on its template"
            )

    def handshakes(self, slot):
        return self.bench.launch.handshake_cycles.get(slot, set())


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        session_width = len(dut.hdr_rd_addr) - 4
        template_width = len(dut.desc_rd_addr) - session_width
        self.model = Model(session_width, template_width)
        self.sessions = 1 << session_width
        self.templates = 1 << template_width
        self.slots = self.model.slots
        self.host = HostAgent(self)
        self.launch = LaunchAgent(self)
        self.arbiter = ArbiterAgent(self)
        self.retransmit = RetransmitAgent(self)
        self.header = HeaderWriter(self)
        self.hold = HoldMonitor(self)
        self.agents = [self.host, self.launch, self.arbiter, self.retransmit, self.header, self.hold]
        self.cycle = 0
        self.reset_cycles = 0
        self.in_reset = False
        self.after_reset = False

    async def start(self):
        dut = self.dut
        dut._log.info(
            "build: %d sessions, %d templates per session", self.sessions, self.templates
        )
        start_in_reset(dut)
        for agent in self.agents:
            agent.drive()
        await self.reset(4)
        await self.run(2)

    async def step(self):
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        was_reset = self.in_reset
        self.in_reset = self.reset_cycles > 0
        self.after_reset = was_reset and not self.in_reset
        if self.reset_cycles:
            self.reset_cycles -= 1
        self.dut.rst.value = int(self.in_reset)
        for agent in self.agents:
            agent.drive()
        await ReadOnly()
        if self.in_reset or self.after_reset:
            assert not int(self.dut.s_host_ready.value), f"cycle {self.cycle}: s_host_ready in reset"
            assert not int(self.dut.s_hdr_wr_ready.value), f"cycle {self.cycle}: s_hdr_wr_ready in reset"
        if self.in_reset:
            assert not int(self.dut.s_host_rsp_valid.value), f"cycle {self.cycle}: response in reset"
            self.host.drop_outstanding()
        for agent in self.agents:
            agent.sample()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def reset(self, cycles):
        self.reset_cycles = cycles
        while self.reset_cycles or self.in_reset:
            await self.step()
        self.model.reset()

    async def wait_for(self, condition, limit, what):
        start = self.cycle
        while not condition():
            assert self.cycle - start < limit, f"cycle {self.cycle}: timeout waiting for {what}"
            await self.step()

    # Host operations

    def slot_of(self, session, template):
        return (session << self.model.template_width) | template

    def submit(self, request):
        self.host.queue.append(request)
        return request

    async def finish(self, request, limit=2000):
        await self.wait_for(lambda: request.replied is not None, limit, "host response")
        return request

    def word_write(self, address, data):
        def check(request):
            self.model.write_word(address, data)

        return self.submit(HostRequest(True, False, address, data, check))

    def word_read(self, address):
        def check(request):
            expected = self.model.words.get(address)
            if expected is not None:
                assert request.data == expected, (
                    f"cycle {self.cycle}: template word {address:#x} read {request.data:#010x}, "
                    f"expected {expected:#010x}"
                )

        return self.submit(HostRequest(False, False, address, 0, check))

    def desc_write(self, slot, value):
        def check(request):
            self.model.write_desc(slot, value)

        return self.submit(HostRequest(True, True, slot << 6, value, check))

    def desc_read(self, slot):
        def check(request):
            if slot in self.model.desc:
                length, pad_mode, pad = self.model.desc[slot]
                assert request.data == desc_register(length, pad_mode, pad), (
                    f"cycle {self.cycle}: DESC {slot} read {request.data:#010x}"
                )

        return self.submit(HostRequest(False, True, slot << 6, 0, check))

    def status_read(self, slot):
        def check(request):
            assert request.data & 0x7FFF0000 == 0, f"DESC_STATUS {slot} reserved bits set"
            self.model.check_status(
                slot, bool(request.data & VALID_BIT), request.data & 0xFFFF,
                f"cycle {self.cycle}: DESC_STATUS"
            )

        return self.submit(HostRequest(False, True, (slot << 6) | 1, 0, check))

    async def write_template(self, slot, words):
        for j, word in enumerate(words):
            self.word_write((slot << 6) | j, word)
        await self.drain()

    async def drain(self, limit=20000):
        await self.wait_for(self.host.idle, limit, "host queue to drain")

    async def poll_valid(self, slot, limit=1000):
        """Read DESC_STATUS until the valid bit is set."""
        start = self.cycle
        while True:
            request = await self.finish(self.status_read(slot))
            if request.data & VALID_BIT:
                return self.cycle - start
            assert self.model.state.get(slot) == PENDING, f"slot {slot}: no sum pending"
            assert self.cycle - start < limit, f"slot {slot}: sum not valid after {limit} cycles"

    def random_descriptor(self, valid_only=False):
        """A random descriptor, with lengths near the edges and both modes."""
        rng = self.rng
        length = rng.choice([1, 2, 3, 4, 5, 63, 64, 65, 255, 256, rng.randint(1, 256)])
        pad_mode = rng.random() < 0.5
        pad = 0
        if pad_mode:
            pad = HEADER_BYTES + 2 * rng.randint(0, (length - 2) // 2) if length >= 2 else 0
            if length < 2:
                pad_mode = False
        if not valid_only and rng.random() < 0.3:
            choice = rng.randrange(5)
            if choice == 0:
                length = rng.choice([0, 257, 300, 511])
            elif choice == 1:
                pad_mode, pad = True, rng.choice([53, 55, 57]) if length > 4 else 55
            elif choice == 2:
                pad_mode, pad = True, rng.choice([0, 50, 52])
            elif choice == 3:
                pad_mode, pad = True, HEADER_BYTES + length - 1 + (length % 2)
            else:
                pad_mode, pad = True, HEADER_BYTES + length
        return length, int(pad_mode), pad


def random_words(rng, count=TEMPLATE_WORDS):
    return [rng.getrandbits(32) for _ in range(count)]


def carry_words(rng, count):
    """Whole words whose raw sum has low half 0xFFFF and a carry out, so the fold carries twice."""
    words = random_words(rng, count - 1)
    data = b"".join(word.to_bytes(4, "little") for word in words)
    total = sum((data[i] << 8) | data[i + 1] for i in range(0, len(data), 2))
    tail = (0xFFFF - total) & 0xFFFF
    if total + tail < 0x10000:
        tail += 0x10000
    high = min(tail, 0xFFFF)
    low = tail - high
    last = bytes([high >> 8, high & 0xFF, low >> 8, low & 0xFF])
    return words + [int.from_bytes(last, "little")]


# Fail a test that runs past 200,000 cycles
WATCHDOG = {"timeout_time": 200_000 * 3103, "timeout_unit": "ps"}


@cocotb.test(**WATCHDOG)
async def test_sums(dut):
    """Template sums for random templates and lengths, odd and even."""
    bench = Bench(dut, 101)
    await bench.start()
    rng = bench.rng
    for round_index in range(30):
        slot = rng.randrange(bench.slots)
        length, pad_mode, pad = bench.random_descriptor(valid_only=True)
        if round_index < 4:
            length, pad_mode, pad = [1, 2, 255, 256][round_index], 0, 0
        words = random_words(rng, min(TEMPLATE_WORDS, (length + 3) // 4 + 2))
        await bench.write_template(slot, words)
        bench.desc_write(slot, desc_register(length, pad_mode, pad, rng.getrandbits(32)))
        cycles = await bench.poll_valid(slot)
        await bench.finish(bench.desc_read(slot))
        dut._log.info(
            "round %d: slot %d length %d pad mode %d sum %#06x valid after %d cycles",
            round_index, slot, length, pad_mode, bench.model.expected_sum[slot], cycles
        )

    # Sums whose fold carries a second time
    for count in (2, 5, 16, 64):
        slot = rng.randrange(bench.slots)
        words = carry_words(rng, count)
        await bench.write_template(slot, words)
        bench.desc_write(slot, desc_register(4 * count, 0, 0))
        await bench.poll_valid(slot)
        dut._log.info("carry case: %d words, sum %#06x", count, bench.model.expected_sum[slot])
    dut._log.info("sums checked")


@cocotb.test(**WATCHDOG)
async def test_pad_rules(dut):
    """Descriptor validity at the edges of the length and pad rules."""
    bench = Bench(dut, 202)
    await bench.start()
    rng = bench.rng
    slot = bench.slot_of(bench.sessions - 1, 1)
    await bench.write_template(slot, random_words(rng))
    cases = [
        (0, 0, 0), (1, 0, 0), (256, 0, 0), (257, 0, 0), (511, 0, 0),
        (2, 1, 54), (1, 1, 54), (3, 1, 54), (4, 1, 56), (4, 1, 58),
        (10, 1, 53), (10, 1, 52), (10, 1, 62), (10, 1, 64), (11, 1, 63),
        (11, 1, 64), (256, 1, 308), (256, 1, 310), (256, 1, 54), (0, 1, 54),
    ]
    for _ in range(30):
        cases.append(bench.random_descriptor())
    for length, pad_mode, pad in cases:
        bench.desc_write(slot, desc_register(length, pad_mode, pad))
        await bench.drain()
        await bench.run(150)
        request = await bench.finish(bench.status_read(slot))
        expected = well_formed(length, pad_mode, pad)
        valid = bool(request.data & VALID_BIT)
        assert valid == expected, f"length {length} pad mode {pad_mode} pad {pad}: valid {valid}"
        await bench.finish(bench.desc_read(slot))
        dut._log.info("length %d pad mode %d pad %d: valid %d", length, pad_mode, pad, valid)
    dut._log.info("%d descriptor cases checked", len(cases))


@cocotb.test(**WATCHDOG)
async def test_cancel_sum(dut):
    """A template write during its sum keeps the descriptor invalid until the next DESC write."""
    bench = Bench(dut, 303)
    await bench.start()
    rng = bench.rng
    slot = bench.slot_of(1, bench.templates - 1)
    bench.host.max_gap = 0
    for delay in range(0, 30):
        await bench.write_template(slot, random_words(rng, 16))
        request = bench.desc_write(slot, desc_register(64, 0, 0))
        await bench.finish(request)
        await bench.run(delay)
        write = await bench.finish(bench.word_write((slot << 6) | 3, rng.getrandbits(32)))
        await bench.run(150)
        await bench.finish(bench.status_read(slot))
        await bench.finish(bench.desc_write(slot, desc_register(64, 0, 0)))
        cycles = await bench.poll_valid(slot)
        dut._log.info(
            "word 3 written %d cycles after the DESC response: stayed invalid, "
            "rewritten sum %#06x valid after %d cycles",
            write.replied - request.replied, bench.model.expected_sum[slot], cycles
        )


@cocotb.test(**WATCHDOG)
async def test_desc_write_waits(dut):
    """A second DESC write waits for the running sum, which still completes."""
    bench = Bench(dut, 404)
    await bench.start()
    rng = bench.rng
    first = bench.slot_of(0, 0)
    second = bench.slot_of(bench.sessions - 1, bench.templates - 1)
    reader = bench.slot_of(0, 1)
    await bench.write_template(first, random_words(rng))
    await bench.write_template(second, random_words(rng))
    await bench.write_template(reader, random_words(rng))
    bench.launch.msg_addresses = [(reader << 6) | j for j in range(TEMPLATE_WORDS)]
    for rate in (0.0, 0.5, 0.9):
        bench.launch.msg_rate = rate
        one = bench.desc_write(first, desc_register(256, 0, 0))
        two = bench.desc_write(second, desc_register(rng.randint(1, 256), 0, 0))
        await bench.finish(two, limit=5000)
        # The model marks the first sum done when the second write is answered
        await bench.finish(bench.status_read(first))
        await bench.poll_valid(second, limit=5000)
        dut._log.info(
            "launch rate %.1f: second DESC answered %d cycles after the first",
            rate, two.replied - one.replied
        )
    bench.launch.stop()


@cocotb.test(**WATCHDOG)
async def test_launch_full_rate(dut):
    """Launch reads every cycle are exact and never delayed while the host works."""
    bench = Bench(dut, 505)
    await bench.start()
    rng = bench.rng
    launch_slots = [bench.slot_of(0, 0), bench.slot_of(bench.sessions - 1, 2)]
    host_slots = [bench.slot_of(1 % bench.sessions, 3), bench.slot_of(bench.sessions - 1, 0)]
    for slot in launch_slots + host_slots:
        await bench.write_template(slot, random_words(rng))
    for slot in launch_slots:
        length, pad_mode, pad = bench.random_descriptor(valid_only=True)
        bench.desc_write(slot, desc_register(length, pad_mode, pad))
        await bench.poll_valid(slot)
    launch_sessions = sorted({slot >> bench.model.template_width for slot in launch_slots})
    for session in range(bench.sessions):
        for j in range(HEADER_WORDS):
            bench.header.queue.append(((session << 4) | j, rng.getrandbits(32)))
    await bench.wait_for(lambda: not bench.header.queue and bench.header.current is None,
                         8000, "header writes")
    await bench.run(2)
    launch = bench.launch
    launch.desc_slots = launch_slots
    launch.hdr_addresses = [(s << 4) | j for s in launch_sessions for j in range(HEADER_WORDS)]
    launch.msg_addresses = [(slot << 6) | j for slot in launch_slots for j in range(TEMPLATE_WORDS)]
    bench.arbiter.addresses = [(s << 4) | j for s in range(bench.sessions) for j in range(HEADER_WORDS)]
    bench.arbiter.rate = 0.5
    bench.arbiter.strict = True
    for rate, cycles in ((1.0, 400), (0.8, 3000)):
        launch.desc_rate = launch.hdr_rate = launch.msg_rate = rate
        start = bench.cycle
        done = 0
        while bench.cycle - start < cycles:
            slot = rng.choice(host_slots)
            action = rng.randrange(5)
            if action == 0:
                bench.word_write((slot << 6) | rng.randrange(TEMPLATE_WORDS), rng.getrandbits(32))
            elif action == 1:
                length, pad_mode, pad = bench.random_descriptor()
                bench.desc_write(slot, desc_register(length, pad_mode, pad))
            elif action == 2:
                bench.status_read(rng.choice(host_slots + launch_slots))
            elif action == 3:
                bench.desc_read(rng.choice(host_slots + launch_slots))
            else:
                bench.word_read((rng.choice(host_slots + launch_slots) << 6) | rng.randrange(64))
            while bench.host.queue or bench.host.current is not None:
                await bench.step()
                if bench.cycle - start >= cycles:
                    break
            done += 1
        dut._log.info(
            "launch rate %.1f: %d cycles, %d host requests issued, %d launch reads checked",
            rate, cycles, done, launch.checked
        )
    launch.stop()
    await bench.drain()
    for slot in host_slots:
        length, pad_mode, pad = bench.random_descriptor(valid_only=True)
        bench.desc_write(slot, desc_register(length, pad_mode, pad))
        await bench.poll_valid(slot)
    dut._log.info(
        "arbiter: %d grants, %d cycles denied; %d launch reads checked",
        bench.arbiter.grants, bench.arbiter.denied, launch.checked
    )
    assert launch.checked > 3000


@cocotb.test(**WATCHDOG)
async def test_arbiter_and_header_writes(dut):
    """Arbiter grants lose to launch, and header writes land under launch traffic."""
    bench = Bench(dut, 606)
    await bench.start()
    rng = bench.rng
    launch = bench.launch
    first_half = [s for s in range(bench.sessions) if s < max(1, bench.sessions // 2)]
    second_half = [s for s in range(bench.sessions) if s not in first_half]
    for session in first_half:
        for j in range(HEADER_WORDS):
            bench.header.queue.append(((session << 4) | j, rng.getrandbits(32)))
    await bench.wait_for(lambda: not bench.header.queue and bench.header.current is None,
                         4000, "header writes")
    await bench.run(2)

    # Write the rest during reads
    launch.hdr_addresses = [(s << 4) | j for s in first_half for j in range(HEADER_WORDS)]
    launch.hdr_rate = 0.6
    bench.arbiter.addresses = list(launch.hdr_addresses)
    bench.arbiter.rate = 0.7
    start = bench.header.written
    for session in second_half:
        for j in range(HEADER_WORDS):
            bench.header.queue.append(((session << 4) | j, rng.getrandbits(32)))
    await bench.wait_for(lambda: not bench.header.queue and bench.header.current is None,
                         8000, "header writes under traffic")
    await bench.run(2)
    dut._log.info("%d header writes under launch traffic", bench.header.written - start)

    # Read back with exact grants
    bench.arbiter.addresses = [(s << 4) | j for s in range(bench.sessions) for j in range(HEADER_WORDS)]
    launch.hdr_addresses = list(bench.arbiter.addresses)
    bench.arbiter.strict = True
    for rate in (0.0, 0.5, 1.0):
        launch.hdr_rate = rate
        before = bench.arbiter.grants
        await bench.run(800)
        dut._log.info(
            "launch header rate %.1f: %d arbiter grants", rate, bench.arbiter.grants - before
        )
        if rate < 1.0:
            assert bench.arbiter.grants > before
        else:
            assert bench.arbiter.grants == before
    launch.stop()
    bench.arbiter.rate = 0.0
    await bench.run(4)
    assert bench.arbiter.current is None, "arbiter request not granted once launch stopped"


@cocotb.test(**WATCHDOG)
async def test_held_writes(dut):
    """Writes to a template in use wait for the order; reads do not."""
    bench = Bench(dut, 707)
    await bench.start()
    rng = bench.rng
    launch = bench.launch
    busy = bench.slot_of(0, 1)
    staged = bench.slot_of(bench.sessions - 1, 2)
    trigger = bench.slot_of(0, 2)
    free = bench.slot_of(bench.sessions - 1, 1)
    for slot in (busy, staged, trigger, free):
        await bench.write_template(slot, random_words(rng))
        bench.desc_write(slot, desc_register(200, 1, 60))
        await bench.poll_valid(slot)

    for index, (slot, kind) in enumerate([(busy, "word"), (staged, "desc"), (trigger, "word"),
                                          (trigger, "desc")]):
        if slot == trigger:
            launch.hold_desc_slot = slot
        else:
            launch.use[index % 2] = slot
        launch.msg_addresses = [(slot << 6) | j for j in range(TEMPLATE_WORDS)]
        launch.msg_rate = 0.5
        launch.desc_slots = [slot]
        launch.desc_rate = 0.0 if slot == trigger else 0.5
        await bench.run(3)
        if kind == "word":
            held = bench.word_write((slot << 6) | rng.randrange(TEMPLATE_WORDS), rng.getrandbits(32))
        else:
            held = bench.desc_write(slot, desc_register(100, 0, 0))
        await bench.run(60)
        assert held.accepted is not None and held.replied is None, f"{kind} write to slot {slot} not held"

        # Read the same template while its write is held
        bench.host.allow_same_slot = True
        await bench.finish(bench.word_read((slot << 6) | rng.randrange(TEMPLATE_WORDS)), limit=20)
        if slot != trigger:
            await bench.finish(bench.status_read(slot), limit=20)
            await bench.finish(bench.desc_read(slot), limit=20)
        bench.host.allow_same_slot = False
        assert held.replied is None, f"{kind} write to slot {slot} answered while in use"
        launch.stop()
        launch.msg_addresses = []
        launch.desc_slots = []
        await bench.finish(held, limit=20)
        dut._log.info(
            "%s write to slot %d held %d cycles until the order left",
            kind, slot, held.replied - held.accepted
        )
        await bench.finish(bench.status_read(slot))
        if kind == "desc":
            await bench.poll_valid(slot)
        else:
            bench.desc_write(slot, desc_register(200, 1, 60))
            await bench.poll_valid(slot)

    # Reads of a template in use and writes to other templates are not held
    launch.use = [busy, staged]
    for slot in (busy, staged):
        await bench.finish(bench.word_read((slot << 6) | rng.randrange(64)), limit=20)
        await bench.finish(bench.status_read(slot), limit=20)
        await bench.finish(bench.desc_read(slot), limit=20)
    launch.hold_desc_slot = trigger
    await bench.finish(bench.word_read((trigger << 6) | rng.randrange(64)), limit=20)
    await bench.finish(bench.word_write((free << 6) | 7, rng.getrandbits(32)), limit=20)
    dut._log.info("reads of templates in use and a write elsewhere answered without a hold")
    launch.stop()


@cocotb.test(**WATCHDOG)
async def test_reset(dut):
    """Reset in mid-sum and mid-traffic clears every valid bit and keeps the memories."""
    bench = Bench(dut, 808)
    await bench.start()
    rng = bench.rng
    slots = [bench.slot_of(s, t) for s in range(min(2, bench.sessions)) for t in range(2)]
    for slot in slots:
        await bench.write_template(slot, random_words(rng))
        bench.desc_write(slot, desc_register(256, 0, 0))
        await bench.poll_valid(slot)
    for session in range(bench.sessions):
        for j in range(HEADER_WORDS):
            bench.header.queue.append(((session << 4) | j, rng.getrandbits(32)))
    await bench.wait_for(lambda: not bench.header.queue and bench.header.current is None,
                         8000, "header writes")

    for attempt in range(3):
        # Reset during a sum and traffic
        bench.launch.msg_addresses = [(slots[0] << 6) | j for j in range(TEMPLATE_WORDS)]
        bench.launch.msg_rate = 0.5
        bench.arbiter.addresses = [(s << 4) | j for s in range(bench.sessions) for j in range(16)]
        bench.arbiter.rate = 0.5
        bench.desc_write(slots[1], desc_register(256, 0, 0))
        await bench.drain()
        await bench.run(10 + 10 * attempt)
        bench.host.gap = 0
        lost = bench.status_read(slots[0])
        await bench.step()
        assert lost.accepted == bench.cycle, "status read not taken before the reset"
        early = bench.word_read((slots[2] << 6) | 9)
        bench.reset_cycles = 3
        bench.model.reset()
        await bench.step()
        while bench.in_reset:
            await bench.step()

        # Refuse, then accept after reset
        assert bench.after_reset and early.accepted is None, "host request taken too early"
        await bench.step()
        assert early.accepted == bench.cycle, "host request not taken in the second cycle after reset"
        bench.launch.stop()
        await bench.finish(early)
        assert lost.replied is None, "a request taken before reset was answered"
        await bench.run(300)
        for slot in slots:
            await bench.finish(bench.status_read(slot))
            await bench.finish(bench.desc_read(slot))
            await bench.finish(bench.word_read((slot << 6) | rng.randrange(64)))
        dut._log.info("reset %d: valid bits cleared, templates and descriptors kept", attempt)
        for slot in slots:
            bench.desc_write(slot, desc_register(256, 0, 0))
            await bench.poll_valid(slot)
    bench.arbiter.rate = 0.0
    await bench.run(4)


@cocotb.test(**WATCHDOG)
async def test_random_mix(dut):
    """Random host traffic against the model with launch, arbiter and use holds."""
    seed = int(os.environ.get("TEMPLATE_STORE_SEED", "909"))
    bench = Bench(dut, seed)
    await bench.start()
    rng = bench.rng
    launch = bench.launch
    launch_slots = [bench.slot_of(rng.randrange(bench.sessions), rng.randrange(bench.templates))
                    for _ in range(3)]
    host_slots = [s for s in {bench.slot_of(rng.randrange(bench.sessions),
                                             rng.randrange(bench.templates)) for _ in range(6)}
                  if s not in launch_slots]
    for slot in set(launch_slots + host_slots):
        await bench.write_template(slot, random_words(rng))
    for slot in set(launch_slots):
        bench.desc_write(slot, desc_register(rng.randint(1, 256), 0, 0))
        await bench.poll_valid(slot)
    for session in range(bench.sessions):
        for j in range(HEADER_WORDS):
            bench.header.queue.append(((session << 4) | j, rng.getrandbits(32)))
    await bench.wait_for(lambda: not bench.header.queue and bench.header.current is None,
                         8000, "header writes")
    await bench.run(2)
    launch.desc_slots = list(launch_slots)
    launch.msg_addresses = [(slot << 6) | j for slot in launch_slots for j in range(TEMPLATE_WORDS)]
    launch.hdr_addresses = [(s << 4) | j for s in range(bench.sessions) for j in range(16)]
    bench.arbiter.addresses = list(launch.hdr_addresses)
    bench.arbiter.rate = 0.3
    bench.arbiter.strict = True
    bench.host.max_gap = 3
    requests = 0
    for phase in range(6):
        launch.desc_rate = rng.choice([0.2, 0.6, 0.9])
        launch.msg_rate = rng.choice([0.3, 0.7, 0.9])
        launch.hdr_rate = rng.choice([0.2, 0.5])
        for _ in range(150):
            slot = rng.choice(host_slots)
            action = rng.randrange(8)
            if action < 3:
                bench.word_write((slot << 6) | rng.randrange(TEMPLATE_WORDS), rng.getrandbits(32))
            elif action < 5:
                length, pad_mode, pad = bench.random_descriptor()
                bench.desc_write(slot, desc_register(length, pad_mode, pad, rng.getrandbits(32)))
            elif action == 5:
                bench.status_read(rng.choice(host_slots + launch_slots))
            elif action == 6:
                bench.desc_read(rng.choice(host_slots + launch_slots))
            else:
                bench.word_read((rng.choice(host_slots + launch_slots) << 6) | rng.randrange(64))
            # Mark a host slot in use now and then
            if rng.random() < 0.1:
                index = rng.randrange(2)
                launch.use[index] = rng.choice(host_slots)
                launch.use_timer[index] = rng.randint(2, 60)
            await bench.wait_for(lambda: len(bench.host.queue) < 2, 5000, "host queue")
            requests += 1
        await bench.drain(limit=5000)
        launch.use = [None, None]
        dut._log.info(
            "phase %d: %d host requests, %d launch reads checked, %d arbiter grants",
            phase, requests, launch.checked, bench.arbiter.grants
        )
    launch.stop()
    for slot in host_slots:
        bench.desc_write(slot, desc_register(rng.randint(1, 256), 0, 0))
        await bench.poll_valid(slot)
    dut._log.info(
        "random mix done: %d host requests, %d writes to templates in use, %d reads beside a write, "
        "longest wait %d cycles",
        requests, bench.host.writes_in_use, bench.host.overlapped, bench.host.longest_wait
    )
    assert bench.host.writes_in_use > 0, "no host write met a template in use"
    assert bench.host.overlapped > 0, "no read was taken while a write was outstanding"


@cocotb.test(**WATCHDOG)
async def test_retransmit_port(dut):
    """The retransmit header port yields to launch, a header write and the arbiter."""
    bench = Bench(dut, 1001)
    await bench.start()
    rng = bench.rng
    for session in range(bench.sessions):
        for j in range(HEADER_WORDS):
            bench.header.queue.append(((session << 4) | j, rng.getrandbits(32)))
    await bench.wait_for(lambda: not bench.header.queue and bench.header.current is None,
                         8000, "header writes")
    await bench.run(2)
    everything = [(s << 4) | j for s in range(bench.sessions) for j in range(HEADER_WORDS)]
    launch = bench.launch
    arbiter = bench.arbiter
    retransmit = bench.retransmit
    launch.hdr_addresses = list(everything)
    arbiter.addresses = list(everything)
    retransmit.addresses = list(everything)
    arbiter.strict = True
    retransmit.strict = True

    # Compete alone, with the arbiter, then launch
    retransmit.rate = 1.0
    for launch_rate, arbiter_rate, expect_grants in ((0.0, 0.0, True), (0.0, 1.0, False),
                                                     (1.0, 0.0, False), (0.5, 0.5, True)):
        launch.hdr_rate = launch_rate
        arbiter.rate = arbiter_rate
        before = retransmit.grants
        await bench.run(300)
        granted = retransmit.grants - before
        dut._log.info(
            "launch rate %.1f, arbiter rate %.1f: %d retransmit grants in 300 cycles",
            launch_rate, arbiter_rate, granted
        )
        assert (granted > 0) == expect_grants, f"{granted} retransmit grants"
        if arbiter_rate == 0.0 and launch_rate == 0.0:
            assert granted >= 299, "retransmit not granted every cycle on an idle port"
    launch.stop()
    arbiter.rate = 0.0
    await bench.run(4)
    assert arbiter.current is None and retransmit.current is None, "a request was left waiting"

    # Wait behind a header stream
    session_zero = [j for j in range(HEADER_WORDS)]
    launch.hdr_addresses = list(session_zero)
    arbiter.addresses = list(session_zero)
    retransmit.addresses = list(session_zero)
    for session in range(1, bench.sessions):
        for j in range(HEADER_WORDS):
            bench.header.queue.append(((session << 4) | j, rng.getrandbits(32)))
    arbiter.rate = 0.6
    retransmit.rate = 0.6
    launch.hdr_rate = 0.3
    await bench.wait_for(lambda: not bench.header.queue and bench.header.current is None,
                         8000, "header writes beside both readers")
    await bench.run(400)
    launch.stop()
    arbiter.rate = retransmit.rate = 0.0
    await bench.run(6)
    dut._log.info(
        "retransmit: %d grants, %d cycles lost to the arbiter, longest wait %d cycles; "
        "arbiter: %d grants",
        retransmit.grants, retransmit.lost_to_arbiter, retransmit.longest_wait, arbiter.grants
    )
    assert retransmit.lost_to_arbiter > 0


async def hold_case(bench, kind, old_ends, refused_every):
    """Write to a template with orders in flight while new triggers keep arriving on it.

    Old order k is in use from the write's request until cycle old_ends[k]. A new trigger every
    refused_every cycles, when a launch slot is free, is a handshake followed by two cycles in
    that slot, as a refused trigger would be.
    """
    rng = bench.rng
    launch = bench.launch
    slot = bench.slot_of(bench.sessions - 1, bench.templates - 1)
    launch.unchecked = {slot}
    if kind == "word":
        request = bench.word_write((slot << 6) | rng.randrange(TEMPLATE_WORDS), rng.getrandbits(32))
    else:
        request = bench.desc_write(slot, desc_register(rng.randint(1, 256), 0, 0))
    origin = bench.cycle
    refused = [None, None]
    handshakes = 0
    last_old = None
    while request.replied is None:
        now = bench.cycle + 1 - origin
        launch.hold_desc_slot = None
        for index in range(2):
            if index < len(old_ends) and now < old_ends[index]:
                launch.use[index] = slot
                last_old = bench.cycle + 1
            elif refused[index] is not None and refused[index] - 2 <= now < refused[index]:
                launch.use[index] = slot
            else:
                launch.use[index] = None
                refused[index] = None if refused[index] is not None and now >= refused[index] \
                    else refused[index]
        started = request.accepted is not None
        if refused_every and started and now % refused_every == 0:
            free = [i for i in range(2) if launch.use[i] is None and refused[i] is None]
            if free:
                launch.hold_desc_slot = slot
                refused[free[0]] = now + 3
                handshakes += 1
        assert now < 400, f"{kind} write not answered after 400 cycles"
        await bench.step()
    launch.hold_desc_slot = None
    launch.use = [None, None]
    await bench.run(2)
    launch.unchecked = set()
    return request, last_old, handshakes


@cocotb.test(**WATCHDOG)
async def test_hold_address(dut):
    """A write waits only for the orders in flight when it met them, whatever triggers follow."""
    bench = Bench(dut, 1101)
    await bench.start()
    rng = bench.rng
    slot = bench.slot_of(bench.sessions - 1, bench.templates - 1)
    bench.host.max_gap = 0
    cases = [
        ("word", [40], 3),
        ("desc", [40], 3),
        ("word", [20, 50], 3),
        ("desc", [50, 20], 4),
        ("word", [], 3),
        ("word", [1], 0),
        ("word", [], 0),
    ]
    for case_index, (kind, old_ends, refused_every) in enumerate(cases):
        await bench.write_template(slot, random_words(rng))
        bench.desc_write(slot, desc_register(120, 0, 0))
        await bench.poll_valid(slot)
        landings = len(bench.hold.landings)
        request, last_old, handshakes = await hold_case(bench, kind, old_ends, refused_every)
        wait = request.replied - request.accepted
        if len(bench.hold.landings) > landings:
            met, landed, _ = bench.hold.landings[-1]
            last = last_old if last_old is not None else met
            dut._log.info(
                "case %d: %s write met the template %d cycles after it was taken and landed %d "
                "cycles after the last older order, answered after %d cycles, %d triggers meanwhile",
                case_index, kind, met - request.accepted, landed - last, wait, handshakes
            )
            assert 0 < landed - last <= 4, f"write landed {landed - last} cycles after the orders"
        else:
            dut._log.info("case %d: %s write never waited, answered after %d cycles",
                          case_index, kind, wait)
            assert wait <= 4, f"unheld write took {wait} cycles"
        if kind == "word" and old_ends and old_ends[0] > 10:
            assert len(bench.hold.landings) > landings, f"case {case_index}: no hold"

        # Expect the rewritten template invalid
        status = await bench.finish(bench.status_read(slot))
        if kind == "word":
            assert not status.data & VALID_BIT, "descriptor still valid after a template write"
        else:
            await bench.poll_valid(slot)
    assert bench.hold.holds >= 4, f"only {bench.hold.holds} holds seen"
    assert bench.hold.new_uses > 0, "no trigger met a held template"
    dut._log.info("hold cases done: %d holds, %d cycles with new triggers on a held template",
                  bench.hold.holds, bench.hold.new_uses)


@cocotb.test(**WATCHDOG)
async def test_hold_random(dut):
    """Random header reads on both ports with launch traffic, host writes and held templates."""
    seed = int(os.environ.get("TEMPLATE_STORE_SEED", "1201"))
    bench = Bench(dut, seed)
    await bench.start()
    rng = bench.rng
    launch = bench.launch
    picked = list(dict.fromkeys(bench.slot_of(rng.randrange(bench.sessions),
                                              rng.randrange(bench.templates)) for _ in range(7)))
    slots, read_slots = picked[:-2], picked[-2:]
    for slot in picked:
        await bench.write_template(slot, random_words(rng))
    for session in range(bench.sessions):
        for j in range(HEADER_WORDS):
            bench.header.queue.append(((session << 4) | j, rng.getrandbits(32)))
    await bench.wait_for(lambda: not bench.header.queue and bench.header.current is None,
                         8000, "header writes")
    await bench.run(2)
    everything = [(s << 4) | j for s in range(bench.sessions) for j in range(HEADER_WORDS)]
    launch.hdr_addresses = list(everything)
    launch.msg_addresses = [(slot << 6) | j for slot in read_slots for j in range(TEMPLATE_WORDS)]
    launch.desc_slots = list(slots)
    launch.unchecked = set(slots)
    bench.arbiter.addresses = list(everything)
    bench.retransmit.addresses = list(everything)
    bench.arbiter.strict = True
    bench.retransmit.strict = True
    bench.host.max_gap = 3
    requests = 0
    for phase in range(5):
        launch.hdr_rate = rng.choice([0.1, 0.4, 0.7])
        launch.msg_rate = rng.choice([0.2, 0.5])
        launch.desc_rate = rng.choice([0.1, 0.3])
        bench.arbiter.rate = rng.choice([0.1, 0.4])
        bench.retransmit.rate = rng.choice([0.3, 0.8])
        for _ in range(120):
            slot = rng.choice(slots)
            action = rng.randrange(6)
            if action < 3:
                bench.word_write((slot << 6) | rng.randrange(TEMPLATE_WORDS), rng.getrandbits(32))
            elif action == 3:
                bench.desc_write(slot, desc_register(rng.randint(1, 256), 0, 0))
            elif action == 4:
                bench.word_read((slot << 6) | rng.randrange(TEMPLATE_WORDS))
            else:
                bench.desc_read(slot)
            if rng.random() < 0.15:
                index = rng.randrange(2)
                launch.use[index] = None
                await bench.step()
                launch.use[index] = rng.choice(slots)
                launch.use_timer[index] = rng.randint(2, 40)
            await bench.wait_for(lambda: len(bench.host.queue) < 2, 5000, "host queue")
            requests += 1
        dut._log.info(
            "phase %d: %d host requests, %d holds, %d arbiter and %d retransmit grants",
            phase, requests, bench.hold.holds, bench.arbiter.grants, bench.retransmit.grants
        )
    launch.stop()
    bench.arbiter.rate = bench.retransmit.rate = 0.0
    await bench.drain(limit=5000)
    await bench.run(6)
    assert bench.hold.holds > 10, f"only {bench.hold.holds} holds"
    assert bench.retransmit.grants > 100 and bench.retransmit.lost_to_arbiter > 0
    dut._log.info(
        "random hold mix done: %d requests, %d holds, %d landings checked, longest retransmit "
        "wait %d cycles", requests, bench.hold.holds, len(bench.hold.landings),
        bench.retransmit.longest_wait
    )


@pytest.mark.parametrize("size", ["small", "large"])
def test_template_store_runner(size):
    from sim import DV, LARGE, RTL, SMALL, run

    sources = [
        RTL / "coa_template_store.v",
        RTL / "coa_ram_sp.v",
        *sorted((DV / "models").glob("*.v")),
        DV / "checkers" / "coa_template_store_checker.sv",
    ]
    build = SMALL if size == "small" else LARGE
    print(f"template store: {size} build")
    run(
        top="coa_template_store",
        sources=sources,
        test_module="test_template_store",
        build_name=f"tstore/template_store_{size}",
        parameters={
            "SESSION_WIDTH": build["SESSION_WIDTH"],
            "TEMPLATE_WIDTH": build["TEMPLATE_WIDTH"],
        },
        test_dir=Path(__file__).resolve().parent,
    )
