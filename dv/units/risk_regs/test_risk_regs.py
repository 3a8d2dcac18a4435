# Risk gate control register tests of coa_risk_regs alone

import logging
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv"))

from clock_reset import start_in_reset  # noqa: E402

OKAY = 0
SLVERR = 2

# Global registers
ID = 0x00000
BUILD = 0x00004
CONTROL = 0x00010
STATUS = 0x00014
SETTLE_TIME = 0x00018
TICK_INCREMENT = 0x0001C
TICK_MODULUS = 0x00020
EVENTS = 0x00024
IRQ_ENABLE = 0x00028
COUNTER_CLEAR = 0x0002C
SESSION_KILL_LO = 0x00030
SESSION_KILL_HI = 0x00034
ADJUST_TARGET = 0x00040
ADJUST_DELTA_LO = 0x00044
ADJUST_DELTA_HI = 0x00048
ADJUST_COMMAND = 0x0004C
VERDICT_COUNT = 0x00100
RESULT_COMMITTED = 0x00140
RESULT_ABORTED = 0x00144
RESULT_REFUSED = 0x00148
RESULT_FORCED = 0x0014C
RESULT_OTHER = 0x00150
DECISION_DROPS = 0x00160
RESULT_DROPS = 0x00164
UNDOS = 0x00168
TRIGGERS = 0x0016C

# Tables
DESC_BASE = 0x10000
INSTR_BASE = 0x20000
SESSION_BASE = 0x30000
EXPOSURE_BASE = 0x40000

ID_VALUE = 0x434F5247
SETTLE_TIME_RESET = 1024
TICK_INCREMENT_RESET = 64
TICK_MODULUS_RESET = 20625

# Event bits
RESULT_DROP, DECISION_DROP, MISMATCH, REJECT, ENGINE_RESET = range(5)
EVENT_SOURCES = {RESULT_DROP: "event_result_drop", DECISION_DROP: "event_decision_drop",
                 MISMATCH: "event_mismatch", ENGINE_RESET: "event_engine_reset"}

# Host request selects and words
TABLES, EXPOSURE, RATE = "tables", "exposure", "rate"
SELECT_DESCRIPTOR, SELECT_INSTRUMENT, SELECT_SESSION = 0, 1, 2
SELECT_EXPOSURE, SELECT_USED = 0, 1
STORE_READ, STORE_ADJUST = 0, 1

MASK32 = 0xFFFFFFFF
MASK64 = (1 << 64) - 1

PULSES = ["s_verdict_valid", "s_verdict_code", "s_result_valid", "s_result_code", "order_start",
          "event_decision_drop", "event_result_drop", "event_mismatch", "event_engine_reset",
          "event_undo"]
LEVELS = ["draining", "clearing", "s_trig_valid", "s_trig_ready"]

# Fail a test that runs past 60,000 cycles
WATCHDOG = {"timeout_time": 60_000 * 3103, "timeout_unit": "ps"}


def counter_addresses():
    """Every counter address with the sources it counts, as (name, predicate on one cycle)."""
    counters = {}
    for code in range(13):
        counters[VERDICT_COUNT + 4 * code] = (
            lambda v, code=code: v["s_verdict_valid"] and v["s_verdict_code"] == code)
    classes = {
        RESULT_COMMITTED: [0], RESULT_ABORTED: [1], RESULT_REFUSED: [2, 3, 4, 5, 6],
        RESULT_FORCED: list(range(8, 15)), RESULT_OTHER: [7, 15],
    }
    for addr, codes in classes.items():
        counters[addr] = lambda v, codes=codes: v["s_result_valid"] and v["s_result_code"] in codes
    counters[DECISION_DROPS] = lambda v: v["event_decision_drop"]
    counters[RESULT_DROPS] = lambda v: v["event_result_drop"]
    counters[UNDOS] = lambda v: v["event_undo"]
    counters[TRIGGERS] = lambda v: v["order_start"]
    return counters


COUNTERS = counter_addresses()


def saturate(value):
    return max(-(1 << 63), min((1 << 63) - 1, value))


def signed64(value):
    return value - (1 << 64) if value >> 63 else value


class Unit:
    """One host-side unit behind a request port: a store of words, random stalls and answer delays."""

    def __init__(self, harness, name):
        self.harness = harness
        self.name = name
        self.rng = harness.rng
        self.words = {}
        self.requests = []
        self.rises = []
        self.last_valid = 0
        self.outstanding = None
        self.stall_chance = 0.2
        self.max_delay = 5

    def value(self, key):
        # Fill a word never written with noise, so that unused bits are seen
        if key not in self.words:
            self.words[key] = self.rng.getrandbits(64)
        return self.words[key]

    def access(self, request):
        """Apply one request and return its read data."""
        key = (request["select"], request["index"], request["word"])
        if self.name == EXPOSURE:
            key = (request["select"], request["index"])
            if request["write"] and request["word"] == STORE_ADJUST:
                total = saturate(signed64(self.value(key)) + signed64(request["wdata"]))
                self.words[key] = total & MASK64
            return self.value(key)
        if request["write"]:
            self.words[key] = request["wdata"]
        return self.value(key)

    def reset(self):
        self.outstanding = None
        self.last_valid = 0

    def step(self, cycle):
        dut = self.harness.dut
        valid = int(getattr(dut, f"m_{self.name}_valid").value)
        done = getattr(dut, f"s_{self.name}_done")
        rdata = getattr(dut, f"s_{self.name}_rdata")
        if valid and not self.last_valid:
            self.rises.append(cycle)
        self.last_valid = valid

        # Answer the request held
        if self.outstanding and self.outstanding["done_cycle"] == cycle:
            done.value = 1
            rdata.value = self.outstanding["rdata"]
            self.outstanding["answered"] = cycle
            self.outstanding = None
        else:
            done.value = 0
            rdata.value = self.rng.getrandbits(64)

        # Stall at random, and always while a request is held
        ready = 0 if self.outstanding else int(self.rng.random() >= self.stall_chance)
        getattr(dut, f"m_{self.name}_ready").value = ready
        if valid and ready:
            request = {
                "cycle": cycle,
                "write": int(getattr(dut, f"m_{self.name}_write").value),
                "select": int(getattr(dut, f"m_{self.name}_select").value),
                "index": int(getattr(dut, f"m_{self.name}_index").value),
                "word": int(getattr(dut, f"m_{self.name}_word").value),
                "wdata": int(getattr(dut, f"m_{self.name}_wdata").value),
            }
            request["rdata"] = self.access(request)
            request["done_cycle"] = cycle + self.rng.randint(1, self.max_delay)
            self.requests.append(request)
            self.outstanding = request


class Harness:
    """Drives the sources and the three units around coa_risk_regs and records every handshake."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.session_width = int(dut.SESSION_WIDTH.value)
        self.template_width = int(dut.TEMPLATE_WIDTH.value)
        self.instrument_width = int(dut.INSTRUMENT_WIDTH.value)
        self.sessions = 1 << self.session_width
        self.templates = 1 << self.template_width
        self.instruments = 1 << self.instrument_width
        self.units = {name: Unit(self, name) for name in (TABLES, EXPOSURE, RATE)}
        self.cycle = 0
        self.in_reset = True
        self.reset_ends = []
        self.stimulus = []
        self.levels = {name: 0 for name in LEVELS}
        self.applied = {}
        self.samples = {}
        self.writes = []
        self.reads = []
        self.write_responses = []
        self.read_responses = []
        self.axil = None
        self.model = RegisterModel(self)

    def drive_idle(self):
        dut = self.dut
        for name in PULSES + LEVELS + ["s_axil_awvalid", "s_axil_wvalid", "s_axil_bready",
                                       "s_axil_arvalid", "s_axil_rready", "s_axil_awaddr",
                                       "s_axil_wdata", "s_axil_araddr"]:
            getattr(dut, name).value = 0
        dut.s_axil_wstrb.value = 0xF
        for name in self.units:
            getattr(dut, f"m_{name}_ready").value = 1
            getattr(dut, f"s_{name}_done").value = 0
            getattr(dut, f"s_{name}_rdata").value = 0

    async def start(self, master=True):
        dut = self.dut
        self.drive_idle()
        start_in_reset(dut)
        cocotb.start_soon(self.monitor())
        if master:
            logging.getLogger("cocotb.coa_risk_regs.s_axil").setLevel(logging.WARNING)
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

    async def monitor(self):
        """At every falling edge sample the outputs of the cycle and drive its inputs."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            reset = int(dut.rst.value)
            self.samples[cycle] = {
                "reset": reset,
                "cfg_enabled": int(dut.cfg_enabled.value),
                "cfg_kill": int(dut.cfg_kill.value),
                "cfg_session_kill": int(dut.cfg_session_kill.value),
                "cfg_tick_increment": int(dut.cfg_tick_increment.value),
                "cfg_tick_modulus": int(dut.cfg_tick_modulus.value),
                "irq": int(dut.irq.value),
                "awready": int(dut.s_axil_awready.value),
                "wready": int(dut.s_axil_wready.value),
                "arready": int(dut.s_axil_arready.value),
            }
            if reset:
                for unit in self.units.values():
                    unit.reset()
                    getattr(dut, f"s_{unit.name}_done").value = 0
            else:
                if self.samples[cycle - 1]["reset"] if cycle > 1 else True:
                    self.reset_ends.append(cycle)

                # Record the channel handshakes
                if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
                    assert int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value)
                    self.writes.append((cycle, int(dut.s_axil_awaddr.value),
                                        int(dut.s_axil_wdata.value), int(dut.s_axil_wstrb.value)))
                if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
                    self.reads.append((cycle, int(dut.s_axil_araddr.value)))
                if int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value):
                    self.write_responses.append(cycle)
                if int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value):
                    self.read_responses.append(cycle)

                # Serve the request ports, one request at a time
                for unit in self.units.values():
                    unit.step(cycle)
                held = [unit.name for unit in self.units.values() if unit.outstanding]
                assert len(held) <= 1, f"cycle {cycle}: requests held by {held}"

            # Drive the sources of this cycle
            values = dict(self.stimulus.pop(0)) if self.stimulus else {}
            for name in LEVELS:
                if name in values:
                    self.levels[name] = values[name]
            applied = {name: 0 for name in PULSES}
            applied.update(values)
            applied.update(self.levels)
            for name, value in applied.items():
                getattr(dut, name).value = value
            self.applied[cycle] = applied

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def drain_stimulus(self):
        while self.stimulus:
            await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)

    async def read(self, addr):
        response = await self.axil.read(addr, 4)
        return int.from_bytes(response.data, "little"), int(response.resp)

    async def write(self, addr, value):
        response = await self.axil.write(addr, (value & MASK32).to_bytes(4, "little"))
        return int(response.resp)

    async def read_okay(self, addr):
        value, resp = await self.read(addr)
        assert resp == OKAY, f"read 0x{addr:05x} answered {resp}"
        return value

    async def write_okay(self, addr, value):
        resp = await self.write(addr, value)
        assert resp == OKAY, f"write 0x{addr:05x} answered {resp}"
        return self.writes[-1][0]

    def requests(self):
        return sum(len(unit.requests) for unit in self.units.values())

    def requests_since(self, mark):
        found = []
        for unit in self.units.values():
            found += [(unit.name, request) for request in unit.requests if request["cycle"] > mark]
        return found

    def random_address(self, region):
        """An address of a table entry that the build has."""
        rng = self.rng
        if region == "desc":
            return DESC_BASE + 0x200 * rng.randrange(self.sessions) + 0x10 * rng.randrange(self.templates) + \
                4 * rng.randrange(4)
        if region == "instr":
            return INSTR_BASE + 0x20 * rng.randrange(self.instruments) + 4 * rng.randrange(8)
        if region == "session":
            return SESSION_BASE + 0x20 * rng.randrange(self.sessions) + 4 * rng.randrange(8)
        return EXPOSURE_BASE + 0x10 * rng.randrange(self.instruments) + 4 * rng.randrange(4)


class RegisterModel:
    """The register map: what one access must do, from the register map tables."""

    def __init__(self, harness):
        self.harness = harness
        self.reset()

    def reset(self):
        self.control = 0
        self.settle_time = SETTLE_TIME_RESET
        self.tick_increment = TICK_INCREMENT_RESET
        self.tick_modulus = TICK_MODULUS_RESET
        self.irq_enable = 0
        self.session_kill = 0
        self.adjust_target = 0
        self.adjust_delta = 0
        self.held = {"notional": 0, "credit": 0}
        self.capture = None

    def desc_control_mask(self):
        instrument = ((1 << self.harness.instrument_width) - 1) << 18
        return 0xBC03FFFF | instrument

    def kill_masks(self):
        sessions = self.harness.sessions
        return (1 << min(sessions, 32)) - 1, ((1 << max(sessions - 32, 0)) - 1)

    def global_read(self, addr):
        """Value of a global register that holds no live state."""
        h = self.harness
        low_mask, high_mask = self.kill_masks()
        values = {
            ID: ID_VALUE,
            BUILD: (h.instruments << 16) | (h.templates << 8) | h.sessions,
            CONTROL: self.control,
            SETTLE_TIME: self.settle_time,
            TICK_INCREMENT: self.tick_increment,
            TICK_MODULUS: self.tick_modulus,
            IRQ_ENABLE: self.irq_enable,
            SESSION_KILL_LO: self.session_kill & low_mask,
            SESSION_KILL_HI: (self.session_kill >> 32) & high_mask,
            ADJUST_TARGET: self.adjust_target,
            ADJUST_DELTA_LO: self.adjust_delta & MASK32,
            ADJUST_DELTA_HI: self.adjust_delta >> 32,
        }
        return values.get(addr, 0)

    def global_write(self, addr, value):
        """Apply a full-strobe global write that the plan accepted."""
        h = self.harness
        if addr == CONTROL:
            self.control = value & 3
        elif addr == SETTLE_TIME:
            self.settle_time = value & 0xFFFFFF
        elif addr == TICK_INCREMENT:
            self.tick_increment = value & 0xFFFF
        elif addr == TICK_MODULUS:
            self.tick_modulus = value & 0xFFFF
        elif addr == IRQ_ENABLE:
            self.irq_enable = value & 0x1F
        elif addr == SESSION_KILL_LO:
            self.session_kill = ((self.session_kill >> 32) << 32 | value) & ((1 << h.sessions) - 1)
        elif addr == SESSION_KILL_HI:
            self.session_kill = (value << 32 | (self.session_kill & MASK32)) & ((1 << h.sessions) - 1)
        elif addr == ADJUST_TARGET:
            self.adjust_target = value & 0x800001FF
        elif addr == ADJUST_DELTA_LO:
            self.adjust_delta = (self.adjust_delta >> 32) << 32 | value
        elif addr == ADJUST_DELTA_HI:
            self.adjust_delta = value << 32 | (self.adjust_delta & MASK32)

    def plan(self, addr, write, value=0):
        """Outcome of a full-strobe access.

        Returns a dict: kind 'slverr', 'local' (global page or no effect), 'hold' (a low word held),
        'captured' (a high word from the capture) or 'unit' with the request fields, the half and
        the mask of the answer, and whether a read captures the high word.
        """
        h = self.harness
        hit = self.capture is not None and self.capture[0] == addr
        if addr < 0x200:
            if addr == ADJUST_COMMAND and write:
                select = SELECT_USED if self.adjust_target >> 31 else SELECT_EXPOSURE
                return {"kind": "unit", "unit": EXPOSURE, "select": select,
                        "index": self.adjust_target & 0x1FF, "word": STORE_ADJUST,
                        "wdata": self.adjust_delta}
            if addr == ADJUST_TARGET and write:
                limit = h.sessions if value >> 31 else 2 * h.instruments
                if (value & 0x1FF) >= limit:
                    return {"kind": "slverr"}
            return {"kind": "local"}
        if DESC_BASE <= addr < DESC_BASE + 0x8000:
            session, template, word = (addr >> 9) & 0x3F, (addr >> 4) & 0x1F, (addr >> 2) & 3
            if session >= h.sessions or template >= h.templates:
                return {"kind": "slverr"}
            if write and word == 0 and ((value >> 18) & 0xFF) >= h.instruments:
                return {"kind": "slverr"}
            if word == 3:
                return {"kind": "local"}
            mask = self.desc_control_mask() if word == 0 else MASK32
            return {"kind": "unit", "unit": TABLES, "select": SELECT_DESCRIPTOR,
                    "index": session * h.templates + template, "word": word, "wdata": value & mask,
                    "high": False, "mask": mask}
        if INSTR_BASE <= addr < INSTR_BASE + 0x2000:
            instrument, word = (addr >> 5) & 0xFF, (addr >> 2) & 7
            if instrument >= h.instruments:
                return {"kind": "slverr"}
            request = {"kind": "unit", "unit": TABLES, "select": SELECT_INSTRUMENT, "index": instrument,
                       "word": word, "wdata": value, "high": False, "mask": MASK32}
            if word == 0:
                request.update(wdata=value & 1, mask=1)
            if word == 4:
                if write:
                    return {"kind": "hold", "pair": "notional"}
                request["capture"] = addr + 4
            if word == 5:
                if not write and hit:
                    return {"kind": "captured", "mask": MASK32}
                request.update(word=4, high=True, wdata=value << 32 | self.held["notional"])
            return request
        if SESSION_BASE <= addr < SESSION_BASE + 0x800:
            session, word = (addr >> 5) & 0x3F, (addr >> 2) & 7
            if session >= h.sessions:
                return {"kind": "slverr"}
            if word == 0:
                if write:
                    return {"kind": "hold", "pair": "credit"}
                return {"kind": "unit", "unit": TABLES, "select": SELECT_SESSION, "index": session,
                        "word": 0, "high": False, "mask": MASK32, "capture": addr + 4}
            if word == 1:
                if not write and hit:
                    return {"kind": "captured", "mask": 0x7FFFFFFF}
                return {"kind": "unit", "unit": TABLES, "select": SELECT_SESSION, "index": session,
                        "word": 0, "high": True, "mask": 0x7FFFFFFF,
                        "wdata": (value & 0x7FFFFFFF) << 32 | self.held["credit"]}
            if word in (2, 3):
                return {"kind": "unit", "unit": RATE, "select": 0, "index": session, "word": word - 2,
                        "wdata": value & 0xFFFF, "high": False, "mask": 0xFFFF}
            if write or word == 7:
                return {"kind": "local"}
            if word == 4:
                return {"kind": "unit", "unit": RATE, "select": 0, "index": session, "word": 2,
                        "high": False, "mask": 0xFFFFFF}
            if word == 6 and hit:
                return {"kind": "captured", "mask": MASK32}
            return {"kind": "unit", "unit": EXPOSURE, "select": SELECT_USED, "index": session,
                    "word": STORE_READ, "high": word == 6, "mask": MASK32,
                    "capture": addr + 4 if word == 5 else None}
        if EXPOSURE_BASE <= addr < EXPOSURE_BASE + 0x1000:
            instrument, side, high = (addr >> 4) & 0xFF, (addr >> 3) & 1, (addr >> 2) & 1
            if instrument >= h.instruments:
                return {"kind": "slverr"}
            if write:
                return {"kind": "local"}
            if high and hit:
                return {"kind": "captured", "mask": MASK32}
            return {"kind": "unit", "unit": EXPOSURE, "select": SELECT_EXPOSURE,
                    "index": 2 * instrument + side, "word": STORE_READ, "high": bool(high), "mask": MASK32,
                    "capture": None if high else addr + 4}
        return {"kind": "local"}


async def checked_access(harness, addr, write, value=0):
    """One full-strobe access checked against the register model; returns the read data."""
    model = harness.model
    plan = model.plan(addr, write, value)
    mark = harness.cycle
    if write:
        resp = await harness.write(addr, value)
        data = None
    else:
        data, resp = await harness.read(addr)
    await harness.cycles(1)
    requests = harness.requests_since(mark)
    where = f"{'write' if write else 'read'} 0x{addr:05x}"

    if plan["kind"] == "slverr":
        assert resp == SLVERR, f"{where}: answered {resp}, expected SLVERR"
        assert not requests, f"{where}: SLVERR with requests {requests}"
        assert write or data == 0, f"{where}: SLVERR read data 0x{data:x}"
        return data
    assert resp == OKAY, f"{where}: answered {resp}"

    if plan["kind"] == "unit":
        assert len(requests) == 1, f"{where}: requests {requests}"
        unit, request = requests[0]
        handshake = (harness.writes if write else harness.reads)[-1][0]
        rises = [cycle for cycle in harness.units[unit].rises if cycle > mark]
        assert rises == [handshake + 1], \
            f"{where}: handshake in cycle {handshake}, request raised in cycles {rises}"
        expected = {"write": int(write), "select": plan["select"], "index": plan["index"],
                    "word": plan["word"]}
        seen = {name: request[name] for name in expected}
        assert (unit, seen) == (plan["unit"], expected), f"{where}: request {unit} {seen}, expected {plan}"
        if write:
            assert request["wdata"] == plan["wdata"], \
                f"{where}: wdata 0x{request['wdata']:x}, expected 0x{plan['wdata']:x}"
            return None
        half = request["rdata"] >> 32 if plan["high"] else request["rdata"] & MASK32
        assert data == half & plan["mask"], f"{where}: 0x{data:x}, expected 0x{half & plan['mask']:x}"
        if plan.get("capture"):
            model.capture = (plan["capture"], request["rdata"] >> 32)
        elif plan["high"] and model.capture and model.capture[0] == addr:
            model.capture = None
        return data

    assert not requests, f"{where}: unexpected requests {requests}"
    if plan["kind"] == "hold":
        model.held[plan["pair"]] = value
    elif plan["kind"] == "captured":
        expected = model.capture[1] & plan["mask"]
        model.capture = None
        assert data == expected, f"{where}: captured 0x{data:x}, expected 0x{expected:x}"
    elif write and addr < 0x200:
        model.global_write(addr, value)
    elif not write and addr < 0x200:
        expected = model.global_read(addr)
        assert data == expected, f"{where}: 0x{data:x}, expected 0x{expected:x}"
    elif not write:
        assert data == 0, f"{where}: reserved word read 0x{data:x}"
    return data


async def setup(dut, seed, master=True):
    harness = Harness(dut, seed)
    await harness.start(master)
    return harness


def check_cfg(harness, cycle):
    """Compare the configuration outputs in one cycle with the register model."""
    sample = harness.samples[cycle]
    model = harness.model
    assert sample["cfg_kill"] == (model.control >> 1) & 1, f"cycle {cycle}: cfg_kill"
    assert sample["cfg_session_kill"] == model.session_kill, f"cycle {cycle}: cfg_session_kill"
    assert sample["cfg_tick_increment"] == model.tick_increment, f"cycle {cycle}: cfg_tick_increment"
    assert sample["cfg_tick_modulus"] == model.tick_modulus, f"cycle {cycle}: cfg_tick_modulus"


@cocotb.test(**WATCHDOG)
async def test_reset_values(dut):
    """Read every global register and counter after reset, then again after a reset over new values."""
    harness = await setup(dut, 1)
    harness.stimulus.append({"draining": 1, "clearing": 1})
    await harness.drain_stimulus()
    counters = sorted(COUNTERS)

    for round_name in ["first reset", "second reset"]:
        expected = {
            ID: ID_VALUE,
            BUILD: (harness.instruments << 16) | (harness.templates << 8) | harness.sessions,
            CONTROL: 0, STATUS: 0b1001, SETTLE_TIME: SETTLE_TIME_RESET,
            TICK_INCREMENT: TICK_INCREMENT_RESET, TICK_MODULUS: TICK_MODULUS_RESET,
            EVENTS: 0, IRQ_ENABLE: 0, COUNTER_CLEAR: 0, SESSION_KILL_LO: 0, SESSION_KILL_HI: 0,
            ADJUST_TARGET: 0, ADJUST_DELTA_LO: 0, ADJUST_DELTA_HI: 0, ADJUST_COMMAND: 0,
        }
        for addr in counters:
            expected[addr] = 0
        for addr, value in expected.items():
            read = await harness.read_okay(addr)
            assert read == value, f"{round_name}: 0x{addr:05x} reads 0x{read:x}, expected 0x{value:x}"
        sample = harness.samples[harness.cycle]
        assert sample["cfg_enabled"] == 0 and sample["cfg_kill"] == 0 and sample["cfg_session_kill"] == 0
        assert sample["cfg_tick_increment"] == TICK_INCREMENT_RESET
        assert sample["cfg_tick_modulus"] == TICK_MODULUS_RESET and sample["irq"] == 0
        assert harness.requests() == 0, "reset reads reached a unit"
        dut._log.info("%s: %d registers at their reset values", round_name, len(expected))

        # Load other values and events, then reset
        for addr, value in [(CONTROL, 3), (SETTLE_TIME, 7), (TICK_INCREMENT, 99), (TICK_MODULUS, 12345),
                            (IRQ_ENABLE, 0x1F), (SESSION_KILL_LO, MASK32), (SESSION_KILL_HI, MASK32),
                            (ADJUST_TARGET, 1), (ADJUST_DELTA_LO, 5), (ADJUST_DELTA_HI, 6)]:
            await harness.write_okay(addr, value)
        harness.stimulus += [{"event_mismatch": 1, "event_undo": 1, "order_start": 1, "s_result_valid": 1,
                              "s_verdict_valid": 1, "s_verdict_code": 3}]
        await harness.drain_stimulus()
        await harness.cycles(4)
        assert await harness.read_okay(EVENTS) == (1 << MISMATCH) | (1 << REJECT)
        assert await harness.read_okay(UNDOS) == 1
        assert harness.samples[harness.cycle]["irq"] == 1
        await harness.reset()
    dut._log.info("reset values checked twice")


@cocotb.test(**WATCHDOG)
async def test_register_access(dut):
    """Write and read back every RW register, check RO, WO and reserved words and when a write takes effect."""
    harness = await setup(dut, 2)
    rng = harness.rng
    model = harness.model
    read_write = [CONTROL, SETTLE_TIME, TICK_INCREMENT, TICK_MODULUS, IRQ_ENABLE, SESSION_KILL_LO,
                  SESSION_KILL_HI, ADJUST_TARGET, ADJUST_DELTA_LO, ADJUST_DELTA_HI]
    for trial in range(60):
        addr = rng.choice(read_write)
        value = rng.getrandbits(32)
        if addr == ADJUST_TARGET:
            limit = harness.sessions if value >> 31 else 2 * harness.instruments
            value = (value & 0x80000000) | rng.randrange(limit)
        await checked_access(harness, addr, 1, value)
        cycle = harness.writes[-1][0]
        check_cfg(harness, cycle + 1)
        if addr == CONTROL:
            before = harness.samples[cycle]["cfg_kill"]
            assert harness.samples[cycle + 1]["cfg_kill"] == (value >> 1) & 1
            dut._log.debug("kill %d to %d at the cycle after the write handshake", before, (value >> 1) & 1)
        await checked_access(harness, rng.choice(read_write), 0)
    for addr in read_write:
        await checked_access(harness, addr, 0)
    dut._log.info("read-write registers checked against the model")

    # Take effect in the cycle after the write handshake
    for addr, name, value in [(TICK_INCREMENT, "cfg_tick_increment", 0x1234),
                              (TICK_MODULUS, "cfg_tick_modulus", 0x4321),
                              (SESSION_KILL_LO, "cfg_session_kill", 0x5)]:
        await harness.write_okay(addr, value ^ 0xF)
        model.global_write(addr, value ^ 0xF)
        cycle = await harness.write_okay(addr, value)
        model.global_write(addr, value)
        await harness.cycles(2)
        assert harness.samples[cycle][name] != harness.samples[cycle + 1][name], f"{name} unchanged"
        check_cfg(harness, cycle + 1)
    dut._log.info("writes take effect in the cycle after the handshake")

    # Read-only and write-only registers
    mark = harness.requests()
    for addr in [ID, BUILD, STATUS]:
        before = await harness.read_okay(addr)
        await harness.write_okay(addr, ~before)
        assert await harness.read_okay(addr) == before, f"0x{addr:05x} changed by a write"
    for addr in [COUNTER_CLEAR, ADJUST_COMMAND]:
        assert await harness.read_okay(addr) == 0
    for addr in sorted(COUNTERS):
        await harness.write_okay(addr, MASK32)
        assert await harness.read_okay(addr) == 0, f"counter 0x{addr:05x} written"
    dut._log.info("read-only and write-only registers checked")

    # Reserved words answer OKAY, read zero and reach no unit
    reserved = [0x00008, 0x0000C, 0x00038, 0x0003C, 0x00050, 0x000FC, 0x00134, 0x0013C, 0x00154,
                0x0015C, 0x00170, 0x001FC, 0x00200, 0x0FFFC, 0x18000, 0x1FFFC, 0x22000, 0x2FFFC,
                0x30800, 0x3FFFC, 0x41000, 0x50000, 0xFFFFC,
                DESC_BASE + 0xC, SESSION_BASE + 0x1C]
    for addr in reserved:
        await checked_access(harness, addr, 1, rng.getrandbits(32))
        assert await checked_access(harness, addr, 0) == 0
    for addr in [SESSION_BASE + 0x10, SESSION_BASE + 0x14, SESSION_BASE + 0x18, EXPOSURE_BASE,
                 EXPOSURE_BASE + 4]:
        await checked_access(harness, addr, 1, rng.getrandbits(32))
    assert harness.requests() == mark, "a reserved or read-only word reached a unit"
    for addr in read_write:
        await checked_access(harness, addr, 0)
    dut._log.info("%d reserved words checked", len(reserved))


@cocotb.test(**WATCHDOG)
async def test_table_access(dut):
    """Random reads and writes of every table word against the unit models and the register model."""
    harness = await setup(dut, 3)
    rng = harness.rng
    counts = {"desc": 0, "instr": 0, "session": 0, "exposure": 0, "adjust": 0}
    for trial in range(600):
        region = rng.choice(list(counts))
        counts[region] += 1
        if region == "adjust":
            used = rng.random() < 0.5
            if used:
                target = 1 << 31 | rng.randrange(harness.sessions)
            else:
                target = rng.randrange(2 * harness.instruments)
            # Write either delta word, both in either order, or neither before the command
            words = rng.choice([[], [ADJUST_DELTA_LO], [ADJUST_DELTA_HI], [ADJUST_DELTA_LO, ADJUST_DELTA_HI],
                                [ADJUST_DELTA_HI, ADJUST_DELTA_LO]])
            await checked_access(harness, ADJUST_TARGET, 1, target)
            for addr in words:
                await checked_access(harness, addr, 1, rng.getrandbits(32))
            await checked_access(harness, ADJUST_COMMAND, 1, rng.getrandbits(32))
            continue
        addr = harness.random_address(region)
        write = rng.random() < 0.5
        value = rng.getrandbits(32)
        if addr >= DESC_BASE and addr < INSTR_BASE and (addr & 0xC) == 0:
            value = (value & ~(0xFF << 18)) | (rng.randrange(harness.instruments) << 18)
        await checked_access(harness, addr, write, value)
        if rng.random() < 0.2:
            # Read the high word next, from the capture or afresh
            await checked_access(harness, addr | 4 if (addr & 4) == 0 else addr, 0)
    for name, unit in harness.units.items():
        dut._log.info("%s: %d requests", name, len(unit.requests))
    dut._log.info("table accesses checked: %s", counts)


@cocotb.test(**WATCHDOG)
async def test_slverr(dut):
    """Answer SLVERR with no effect for partial strobes and for sessions, templates and instruments not built."""
    harness = await setup(dut, 4)
    rng = harness.rng
    await harness.write_okay(SETTLE_TIME, 77)
    harness.model.settle_time = 77
    mark = harness.requests()

    # Partial strobes on every kind of register
    targets = [SETTLE_TIME, CONTROL, EVENTS, COUNTER_CLEAR, ADJUST_COMMAND, ADJUST_DELTA_LO, 0x00008,
               DESC_BASE, INSTR_BASE + 0x14, INSTR_BASE + 0x10, SESSION_BASE, SESSION_BASE + 4,
               SESSION_BASE + 8, EXPOSURE_BASE]
    for addr in targets:
        for offset, length in [(0, 1), (0, 2), (1, 2), (2, 2), (3, 1), (1, 3), (0, 3)]:
            response = await harness.axil.write(addr + offset, bytes([0xFF] * length))
            assert int(response.resp) == SLVERR, f"0x{addr:05x} strobe {offset},{length}: {response.resp}"
    assert await harness.read_okay(SETTLE_TIME) == 77
    assert harness.requests() == mark, "a partial write reached a unit"
    dut._log.info("partial strobes answered SLVERR on %d registers", len(targets))

    # A held low word is not replaced by a partial write
    await checked_access(harness, INSTR_BASE + 0x10, 1, 0x11223344)
    await harness.axil.write(INSTR_BASE + 0x10, b"\x00\x00")
    await checked_access(harness, INSTR_BASE + 0x14, 1, 0x55667788)

    # Entries the build does not have, in every word of their stride
    absent = []
    if harness.sessions < 64:
        session = rng.randrange(harness.sessions, 64)
        absent += [DESC_BASE + 0x200 * session + 4 * rng.randrange(4),
                   SESSION_BASE + 0x20 * session + 4 * rng.randrange(8), SESSION_BASE + 0x20 * session + 0x1C]
    if harness.templates < 32:
        template = rng.randrange(harness.templates, 32)
        absent += [DESC_BASE + 0x10 * template, DESC_BASE + 0x10 * template + 0xC]
    if harness.instruments < 256:
        instrument = rng.randrange(harness.instruments, 256)
        absent += [INSTR_BASE + 0x20 * instrument + 4 * rng.randrange(8), INSTR_BASE + 0x20 * instrument + 0x14,
                   EXPOSURE_BASE + 0x10 * instrument + 4 * rng.randrange(4)]
    for addr in absent:
        await checked_access(harness, addr, 1, rng.getrandbits(32))
        await checked_access(harness, addr, 0)
    dut._log.info("%d absent entries answered SLVERR", len(absent))

    # Data that names an absent instrument or session
    limits = [(ADJUST_TARGET, 1 << 31 | harness.sessions), (ADJUST_TARGET, 1 << 31 | 0x1FF)]
    if harness.instruments < 256:
        limits += [(ADJUST_TARGET, 2 * harness.instruments), (ADJUST_TARGET, 0x1FF),
                   (DESC_BASE, harness.instruments << 18 | 1 << 31)]
    await checked_access(harness, ADJUST_TARGET, 1, 1 << 31)
    for addr, value in limits:
        await checked_access(harness, addr, 1, value)
    await checked_access(harness, ADJUST_TARGET, 0)
    mark = harness.requests()
    await checked_access(harness, ADJUST_COMMAND, 1, 0)
    assert harness.requests() == mark + 1
    dut._log.info("absent instruments and sessions in write data answered SLVERR")


@cocotb.test(**WATCHDOG)
async def test_wide_values(dut):
    """Write 64-bit values as one request with the high word and read the high half captured by the low read."""
    harness = await setup(dut, 5)
    rng = harness.rng
    instrument = harness.instruments - 1
    session = harness.sessions - 1
    notional = INSTR_BASE + 0x20 * instrument + 0x10
    credit = SESSION_BASE + 0x20 * session
    used = SESSION_BASE + 0x20 * session + 0x14
    exposure = EXPOSURE_BASE + 0x10 * instrument + 8

    # A low word alone reaches no unit
    for low in [notional, credit]:
        mark = harness.requests()
        await checked_access(harness, low, 1, 0xAAAA5555)
        await harness.cycles(20)
        assert harness.requests() == mark, f"low word 0x{low:05x} written alone"
        await checked_access(harness, low + 4, 1, 0xFFFFFFFF)
        assert harness.requests() == mark + 1
    dut._log.info("low words held until the high word")

    # A low read captures the high half, which a later change does not reach
    pairs = [(notional, TABLES), (credit, TABLES), (used, EXPOSURE), (exposure, EXPOSURE)]
    for position, (low, unit) in enumerate(pairs):
        await checked_access(harness, low, 0)
        for key in harness.units[unit].words:
            harness.units[unit].words[key] = rng.getrandbits(64)
        mark = harness.requests()
        await checked_access(harness, low + 4, 0)
        assert harness.requests() == mark, f"captured high word 0x{low + 4:05x} read afresh"
        await checked_access(harness, low + 4, 0)
        assert harness.requests() == mark + 1, f"second read of 0x{low + 4:05x} not fresh"

        # Another low read in between takes the capture
        await checked_access(harness, low, 0)
        await checked_access(harness, pairs[(position + 1) % len(pairs)][0], 0)
        mark = harness.requests()
        await checked_access(harness, low + 4, 0)
        assert harness.requests() == mark + 1
    dut._log.info("high words captured by low reads")

    # The delta words are plain registers: each write replaces its own half, and reads capture nothing
    harness.units[EXPOSURE].stall_chance = 0
    await checked_access(harness, ADJUST_TARGET, 1, 1 << 31)
    steps = [(ADJUST_DELTA_LO, 0x89ABCDEF), (ADJUST_DELTA_HI, 0x01234567), (ADJUST_DELTA_HI, 0xFEDCBA98),
             (ADJUST_DELTA_LO, 0x76543210)]
    for addr, value in steps:
        await checked_access(harness, addr, 1, value)
        mark = harness.cycle
        await checked_access(harness, ADJUST_COMMAND, 1, 0)
        (unit, request), = harness.requests_since(mark)
        assert request["wdata"] == harness.model.adjust_delta, \
            f"delta 0x{request['wdata']:016x} after a write of 0x{addr:05x}"
    assert harness.model.adjust_delta == 0xFEDCBA9876543210
    mark = harness.requests()
    assert await checked_access(harness, ADJUST_DELTA_LO, 0) == 0x76543210
    await checked_access(harness, ADJUST_DELTA_HI, 1, 0x0BADF00D)
    assert await checked_access(harness, ADJUST_DELTA_HI, 0) == 0x0BADF00D, "ADJUST_DELTA_HI read a capture"
    assert harness.requests() == mark, "a delta word reached a unit"
    dut._log.info("delta words written and read as plain registers")

    # Adjustment: one request with the whole delta, answered after the store has taken it
    harness.units[EXPOSURE].max_delay = 12
    for trial in range(20):
        target = rng.randrange(2 * harness.instruments) if trial % 2 else 1 << 31 | rng.randrange(harness.sessions)
        delta = rng.getrandbits(64)
        await checked_access(harness, ADJUST_TARGET, 1, target)
        await checked_access(harness, ADJUST_DELTA_LO, 1, delta & MASK32)
        await checked_access(harness, ADJUST_DELTA_HI, 1, delta >> 32)
        mark = harness.cycle
        await checked_access(harness, ADJUST_COMMAND, 1, 0)
        handshake = harness.writes[-1][0]
        (unit, request), = harness.requests_since(mark)
        assert request["wdata"] == delta
        response = [cycle for cycle in harness.write_responses if cycle > handshake][0]
        assert request["answered"] < response, "ADJUST_COMMAND answered before the store took it"
        if harness.units[EXPOSURE].stall_chance == 0:
            assert request["cycle"] == handshake + 1, "store could not take the adjustment after the write"
        harness.units[EXPOSURE].stall_chance = 0 if trial >= 10 else 0.2
    dut._log.info("adjustments forwarded whole, answered after the store")


def event_model(harness, first, last):
    """Expected EVENTS and irq per cycle from the applied sources and the register writes."""
    events = 0
    enable = 0
    expected = {}
    writes = {cycle: (addr, data) for cycle, addr, data, strobe in harness.writes if strobe == 0xF}
    irq = 0
    for cycle in range(first, last + 1):
        expected[cycle] = (events, irq)
        applied = harness.applied[cycle]
        pulses = 0
        for bit, name in EVENT_SOURCES.items():
            pulses |= applied[name] << bit
        if applied["s_verdict_valid"] and 1 <= applied["s_verdict_code"] <= 11:
            pulses |= 1 << REJECT
        clear = 0
        addr, data = writes.get(cycle, (None, 0))
        next_enable = enable
        if addr == EVENTS:
            clear = data & 0x1F
        if addr == IRQ_ENABLE:
            next_enable = data & 0x1F
        irq = int(bool(events & enable))
        events = (events & ~clear) | pulses
        enable = next_enable
    return expected


@cocotb.test(**WATCHDOG)
async def test_events_irq(dut):
    """Set every event, clear with RW1C against events in the same cycle and follow irq cycle by cycle."""
    harness = await setup(dut, 6)
    rng = harness.rng
    first = harness.cycle + 1

    # Each source alone
    for bit in range(5):
        await harness.write_okay(IRQ_ENABLE, 1 << bit)
        if bit == REJECT:
            harness.stimulus.append({"s_verdict_valid": 1, "s_verdict_code": rng.randint(1, 11)})
        else:
            harness.stimulus.append({EVENT_SOURCES[bit]: 1})
        await harness.drain_stimulus()
        await harness.cycles(2)
        assert await harness.read_okay(EVENTS) == 1 << bit
        assert harness.samples[harness.cycle]["irq"] == 1
        await harness.write_okay(EVENTS, 1 << bit)
    harness.stimulus += [{"s_verdict_valid": 1, "s_verdict_code": code} for code in (0, 12, 13, 14, 15)]
    await harness.drain_stimulus()
    assert await harness.read_okay(EVENTS) == 0, "a pass or strategy abort set REJECT"
    dut._log.info("every event source sets its bit")

    # Random sources, clears and enables
    for trial in range(150):
        harness.stimulus += [
            {name: int(rng.random() < 0.08) for name in EVENT_SOURCES.values()} |
            {"s_verdict_valid": int(rng.random() < 0.1), "s_verdict_code": rng.randrange(16)}
            for _ in range(rng.randint(0, 6))]
        choice = rng.random()
        if choice < 0.4:
            await harness.write_okay(EVENTS, rng.getrandbits(5))
        elif choice < 0.55:
            await harness.write_okay(IRQ_ENABLE, rng.getrandbits(5))
        else:
            await harness.read_okay(EVENTS)
    await harness.drain_stimulus()
    await harness.cycles(3)
    last = harness.cycle
    expected = event_model(harness, first, last)
    for cycle in range(first, last + 1):
        assert harness.samples[cycle]["irq"] == expected[cycle][1], f"cycle {cycle}: irq"
    reads = [cycle for cycle, addr in harness.reads if addr == EVENTS and cycle >= first]

    # Count the clears that met a new event of a bit they clear in their own cycle
    clears_met = 0
    for cycle, addr, data, strobe in harness.writes:
        if addr == EVENTS and cycle >= first:
            applied = harness.applied[cycle]
            pulses = sum(applied[name] << bit for bit, name in EVENT_SOURCES.items())
            clears_met += int(bool(pulses & data))
    dut._log.info("irq followed over %d cycles, %d EVENTS reads, %d clears that met a new event",
                  last - first + 1, len(reads), clears_met)
    assert clears_met > 0, "no clear met an event in its own cycle"

    # Compare the read data with the model at each read handshake
    harness.reads.clear()
    for trial in range(30):
        harness.stimulus += [{EVENT_SOURCES[rng.choice(list(EVENT_SOURCES))]: 1}]
        value = await harness.read_okay(EVENTS)
        cycle = harness.reads[-1][0]
        assert value == event_model(harness, first, cycle)[cycle][0], f"EVENTS read in cycle {cycle}"
        if rng.random() < 0.5:
            await harness.write_okay(EVENTS, rng.getrandbits(5))
    dut._log.info("EVENTS reads matched the model")


def counter_model(harness, addr, read_cycle):
    """Counter value read in read_cycle: sources from the later of the last clear or reset end on,
    up to two cycles before the read."""
    start = max([cycle for cycle in harness.reset_ends if cycle <= read_cycle] or [0])
    for cycle, waddr, data, strobe in harness.writes:
        if waddr == COUNTER_CLEAR and strobe == 0xF and data & 1 and start <= cycle < read_cycle:
            start = max(start, cycle)
    predicate = COUNTERS[addr]
    return sum(1 for cycle in range(start, read_cycle - 1) if predicate(harness.applied[cycle])) & MASK32


@cocotb.test(**WATCHDOG)
async def test_counters(dut):
    """Count every source at random, read while counting and clear against increments in flight."""
    harness = await setup(dut, 7)
    rng = harness.rng
    addresses = sorted(COUNTERS)
    reads = 0
    for trial in range(200):
        for _ in range(rng.randint(0, 5)):
            harness.stimulus.append({
                "s_verdict_valid": int(rng.random() < 0.5), "s_verdict_code": rng.randrange(16),
                "s_result_valid": int(rng.random() < 0.5), "s_result_code": rng.randrange(16),
                "order_start": int(rng.random() < 0.4), "event_decision_drop": int(rng.random() < 0.3),
                "event_result_drop": int(rng.random() < 0.3), "event_undo": int(rng.random() < 0.3)})
        if rng.random() < 0.08:
            await harness.write_okay(COUNTER_CLEAR, rng.getrandbits(32))
        else:
            addr = rng.choice(addresses)
            value = await harness.read_okay(addr)
            cycle = harness.reads[-1][0]
            expected = counter_model(harness, addr, cycle)
            assert value == expected, f"counter 0x{addr:05x} read in cycle {cycle}: {value}, expected {expected}"
            reads += 1
    await harness.drain_stimulus()
    for addr in addresses:
        value = await harness.read_okay(addr)
        assert value == counter_model(harness, addr, harness.reads[-1][0])
    dut._log.info("%d counter reads matched the model", reads)

    # A clear meets sources in the cycles around its write handshake
    for offset in range(8):
        await harness.drain_stimulus()
        burst = [{"order_start": 1, "s_result_valid": 1, "s_result_code": 9}] * 10
        harness.stimulus += [{}] * offset + burst
        await harness.write_okay(COUNTER_CLEAR, 1)
        handshake = harness.writes[-1][0]
        await harness.drain_stimulus()
        await harness.cycles(3)
        value = await harness.read_okay(TRIGGERS)
        assert value == counter_model(harness, TRIGGERS, harness.reads[-1][0]), f"offset {offset}"
        assert value == await harness.read_okay(RESULT_FORCED)
        dut._log.info("clear in cycle %d, sources queued %d cycles ahead: %d counted", handshake, offset, value)

    # Wrap at 32 bits
    await harness.write_okay(COUNTER_CLEAR, 1)
    counter = dut.u_counters.g_slot[27].g_counter.count_reg
    counter.value = MASK32 - 1
    harness.stimulus += [{"order_start": 1}] * 3
    await harness.drain_stimulus()
    await harness.cycles(2)
    assert await harness.read_okay(TRIGGERS) == 1, "TRIGGERS did not wrap"
    dut._log.info("counters wrap at 32 bits")


def settled_model(harness, first, last, settle_times):
    """Expected SETTLED per cycle: set in cycle t + 1 when cycles t - SETTLE_TIME + 1 to t, all after the
    reset, had no drain, no clear and no trigger handshake. With SETTLE_TIME at 0 cycle t only needs no
    drain and no clear."""
    busy = first - 1
    settled = 0
    expected = {}
    for cycle in range(first, last + 1):
        expected[cycle] = settled
        applied = harness.applied[cycle]
        ready = not applied["draining"] and not applied["clearing"]
        handshake = applied["s_trig_valid"] and applied["s_trig_ready"]
        if not ready or handshake:
            busy = cycle
        settle_time = settle_times(cycle)
        if (ready if settle_time == 0 else busy <= cycle - settle_time):
            settled = 1
    return expected


@cocotb.test(**WATCHDOG)
async def test_settled(dut):
    """Follow SETTLED and the effective enable cycle by cycle through drains, clears and handshakes."""
    harness = await setup(dut, 8)
    rng = harness.rng
    for trial in range(12):
        harness.stimulus.append({"draining": 1, "clearing": int(rng.random() < 0.5)})
        await harness.reset()
        harness.model.reset()
        first = harness.reset_ends[-1]
        settle_time = [0, 1, 2, 5, 17, 40][trial % 6] if trial else SETTLE_TIME_RESET
        written = first
        if trial:
            written = await harness.write_okay(SETTLE_TIME, settle_time)
        await harness.write_okay(CONTROL, 1)

        # Drain and clear, then handshakes now and then
        plan = [{"draining": 1, "clearing": 1}] * rng.randint(0, 20)
        plan += [{"draining": 0, "clearing": 1}] * rng.randint(0, 10)
        plan += [{"draining": int(rng.random() < 0.5), "clearing": int(rng.random() < 0.5)}
                 for _ in range(rng.randint(0, 6))]
        plan += [{"draining": 0, "clearing": 0}]
        quiet_span = settle_time + 60 if settle_time < 100 else settle_time + 20
        for _ in range(quiet_span):
            chance = 0.04 if settle_time < 100 else 0.0005
            plan.append({"s_trig_valid": int(rng.random() < 0.3), "s_trig_ready": int(rng.random() < chance * 3)})
        plan.append({"s_trig_valid": 0, "s_trig_ready": 0})
        harness.stimulus += plan
        await harness.drain_stimulus()
        await harness.cycles(settle_time + 4)
        last = harness.cycle

        expected = settled_model(harness, first, last,
                                 lambda cycle: SETTLE_TIME_RESET if cycle <= written else settle_time)
        control = harness.writes[-1][0]
        for cycle in range(first, last + 1):
            enabled = expected[cycle] and cycle > control
            assert harness.samples[cycle]["cfg_enabled"] == enabled, \
                f"trial {trial}, cycle {cycle}: cfg_enabled {harness.samples[cycle]['cfg_enabled']}"
        settled_at = min([cycle for cycle in range(first, last + 1) if expected[cycle]] or [None])
        assert settled_at is not None, f"trial {trial}: never settled"
        status = await harness.read_okay(STATUS)
        assert status == 0b0110, f"STATUS 0x{status:x}"
        dut._log.info("SETTLE_TIME %d: settled %d cycles after reset", settle_time, settled_at - first)

        # A later handshake, drain or clear leaves SETTLED set
        harness.stimulus += [{"s_trig_valid": 1, "s_trig_ready": 1}, {"draining": 1, "clearing": 1},
                             {"draining": 0, "clearing": 0, "s_trig_valid": 0, "s_trig_ready": 0}]
        await harness.drain_stimulus()
        status = await harness.read_okay(STATUS)
        assert status == 0b0110, f"STATUS 0x{status:x} after a handshake"

    # STATUS bits follow the drain and the clear at the read handshake
    for draining, clearing in [(1, 0), (0, 1), (1, 1), (0, 0)]:
        harness.stimulus.append({"draining": draining, "clearing": clearing})
        await harness.drain_stimulus()
        await harness.write_okay(CONTROL, 0)
        status = await harness.read_okay(STATUS)
        assert status == (clearing << 3) | 0b010 | draining, f"STATUS 0x{status:x}"
    dut._log.info("STATUS bits checked")


@cocotb.test(timeout_time=200_000 * 3103, timeout_unit="ps")
async def test_settle_time_wide(dut):
    """Count a SETTLE_TIME above 16 bits in full, restarted by a handshake."""
    harness = await setup(dut, 10)
    rng = harness.rng
    settle_time = 0x10000 + rng.randint(20, 60)
    harness.stimulus.append({"draining": 1, "clearing": 1})
    await harness.reset()
    first = harness.reset_ends[-1]
    written = await harness.write_okay(SETTLE_TIME, settle_time)
    assert await harness.read_okay(SETTLE_TIME) == settle_time
    control = await harness.write_okay(CONTROL, 1)

    # Drain, clear, one handshake after a short quiet run, then quiet
    gap = rng.randint(settle_time & 0xFFFF, 200)
    plan = [{"draining": 1, "clearing": 1}] * 10 + [{"draining": 0, "clearing": 1}] * 20
    plan += [{"draining": 0, "clearing": 0}] * gap
    plan += [{"s_trig_valid": 1, "s_trig_ready": 1}, {"s_trig_valid": 0, "s_trig_ready": 0}]
    harness.stimulus += plan
    await harness.drain_stimulus()
    await harness.cycles(settle_time + 8)
    last = harness.cycle

    expected = settled_model(harness, first, last,
                             lambda cycle: SETTLE_TIME_RESET if cycle <= written else settle_time)
    for cycle in range(first, last + 1):
        enabled = expected[cycle] and cycle > control
        assert harness.samples[cycle]["cfg_enabled"] == enabled, \
            f"cycle {cycle}: cfg_enabled {harness.samples[cycle]['cfg_enabled']}"
    handshake, = [cycle for cycle in range(first, last + 1)
                  if harness.applied[cycle]["s_trig_valid"] and harness.applied[cycle]["s_trig_ready"]]
    settled_at = min(cycle for cycle in range(first, last + 1) if expected[cycle])
    assert settled_at == handshake + settle_time + 1, f"settled in cycle {settled_at}"
    assert await harness.read_okay(STATUS) == 0b0110
    dut._log.info("SETTLE_TIME 0x%x: settled %d cycles after the handshake", settle_time, settled_at - handshake)


@cocotb.test(**WATCHDOG)
async def test_reset_mid_traffic(dut):
    """Reset in mid-access, keep the readies low in and after reset and serve a read held through it."""
    harness = await setup(dut, 9, master=False)
    rng = harness.rng
    dut.s_axil_bready.value = 1
    dut.s_axil_rready.value = 1
    for trial in range(16):
        harness.units[TABLES].max_delay = 8

        # Start an access and reset at a random point of it
        write = trial % 2 == 0
        addr = DESC_BASE + 4 if trial % 4 < 2 else CONTROL
        if write:
            dut.s_axil_awaddr.value = addr
            dut.s_axil_wdata.value = 1
            dut.s_axil_awvalid.value = 1
            dut.s_axil_wvalid.value = 1
        else:
            dut.s_axil_araddr.value = addr
            dut.s_axil_arvalid.value = 1
        for _ in range(rng.randint(0, 6)):
            await FallingEdge(dut.clk)
            if int(dut.s_axil_awready.value) or int(dut.s_axil_arready.value):
                await RisingEdge(dut.clk)
                dut.s_axil_awvalid.value = 0
                dut.s_axil_wvalid.value = 0
                dut.s_axil_arvalid.value = 0
        await RisingEdge(dut.clk)

        # Hold a new access valid through the reset
        dut.s_axil_awvalid.value = 0
        dut.s_axil_wvalid.value = 0
        dut.s_axil_araddr.value = ID
        dut.s_axil_arvalid.value = 1
        dut.rst.value = 1
        for cycle in range(3):
            await FallingEdge(dut.clk)
            assert not int(dut.s_axil_arready.value) and not int(dut.s_axil_awready.value)
            assert not int(dut.s_axil_wready.value)
            if cycle:
                assert not int(dut.m_tables_valid.value) and not int(dut.irq.value)
        await RisingEdge(dut.clk)
        dut.rst.value = 0

        # First cycle after reset
        await FallingEdge(dut.clk)
        assert not int(dut.s_axil_arready.value) and not int(dut.s_axil_awready.value)
        assert not int(dut.s_axil_wready.value)
        assert not int(dut.s_axil_bvalid.value) and not int(dut.s_axil_rvalid.value)
        for cycle in range(10):
            if int(dut.s_axil_arready.value):
                break
            await FallingEdge(dut.clk)
        else:
            raise AssertionError("read held through reset never accepted")
        await RisingEdge(dut.clk)
        dut.s_axil_arvalid.value = 0
        for _ in range(10):
            await FallingEdge(dut.clk)
            if int(dut.s_axil_rvalid.value):
                assert int(dut.s_axil_rdata.value) == ID_VALUE and int(dut.s_axil_rresp.value) == OKAY
                break
        else:
            raise AssertionError("no read answer after reset")
        await RisingEdge(dut.clk)
        assert int(dut.cfg_enabled.value) == 0 and int(dut.cfg_kill.value) == 0
        dut._log.debug("trial %d: read accepted %d cycles after reset", trial, cycle + 2)
    dut._log.info("resets in mid-traffic checked")


@pytest.mark.parametrize("build", ["large", "small"])
def test_risk_regs_runner(build):
    from sim import RTL, run

    widths = {"large": (6, 5, 8), "small": (2, 3, 4)}[build]
    run(
        top="coa_risk_regs",
        sources=[RTL / "coa_risk_regs_counters.v", RTL / "coa_risk_regs.v",
                 ROOT / "dv" / "checkers" / "coa_risk_regs_checker.sv"],
        test_module="test_risk_regs",
        build_name=f"risk_regs/{build}",
        parameters=dict(zip(["SESSION_WIDTH", "TEMPLATE_WIDTH", "INSTRUMENT_WIDTH"], widths)),
        test_dir=Path(__file__).resolve().parent,
    )
