# Risk table tests

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from clock_reset import start_in_reset  # noqa: E402

MASK32 = 0xFFFFFFFF
MASK64 = (1 << 64) - 1
CONTROL_MASK = (1 << 30) - 1
CREDIT_MASK = (1 << 63) - 1

SELECT_DESCRIPTOR = 0
SELECT_INSTRUMENT = 1
SELECT_SESSION = 2

# Words of each table, as in the host access table
DESC_WORDS = {0: "control", 1: "price", 2: "quantity"}
INSTR_WORDS = {0: "enable", 1: "max_quantity", 2: "price_low", 3: "price_high", 4: "max_notional",
               6: "buy_limit", 7: "sell_limit"}

# Cycles from the take of a host access to its answer, as built
READ_LATENCY = 2
WRITE_LATENCY = 1


class TablesModel:
    """Descriptor, limit and credit tables with the trigger's reads and the host's accesses."""

    def __init__(self, session_width, template_width, instrument_width):
        self.session_width = session_width
        self.template_width = template_width
        self.instrument_width = instrument_width
        self.descriptors = 1 << (session_width + template_width)
        self.instruments = 1 << instrument_width
        self.sessions = 1 << session_width

        # Memory contents start unknown and survive a reset
        self.desc = {name: [None] * self.descriptors for name in ("control", "price", "quantity")}
        self.limits = {name: [None] * self.instruments for name in INSTR_WORDS.values() if name != "enable"}
        self.credit = [None] * self.sessions
        self.reset()

    def reset(self):
        self.valid = [0] * self.descriptors
        self.enable = [0] * self.instruments
        self.busy = False
        self.request = None
        self.answers = {}
        self.lookup = None
        self.expect_desc = {}
        self.expect_ctx = {}
        self.waits = []

    def read_word(self, request):
        select, word, index = request["select"], request["word"], request["index"]
        if select == SELECT_DESCRIPTOR and word in DESC_WORDS:
            if word == 0:
                control = self.desc["control"][index]
                return None if control is None else (self.valid[index] << 31) | control
            return self.desc[DESC_WORDS[word]][index]
        if select == SELECT_INSTRUMENT and word in INSTR_WORDS:
            if word == 0:
                return self.enable[index]
            return self.limits[INSTR_WORDS[word]][index]
        if select == SELECT_SESSION and word == 0:
            return self.credit[index]
        return 0

    def write_word(self, request):
        select, word, index, data = request["select"], request["word"], request["index"], request["wdata"]
        if select == SELECT_DESCRIPTOR and word in DESC_WORDS:
            if word == 0:
                self.desc["control"][index] = data & CONTROL_MASK
                self.valid[index] = (data >> 31) & 1
            else:
                self.desc[DESC_WORDS[word]][index] = data & MASK32
        elif select == SELECT_INSTRUMENT and word in INSTR_WORDS:
            if word == 0:
                self.enable[index] = data & 1
            elif word == 4:
                self.limits["max_notional"][index] = data & MASK64
            else:
                self.limits[INSTR_WORDS[word]][index] = data & MASK32
        elif select == SELECT_SESSION and word == 0:
            self.credit[index] = data & CREDIT_MASK

    def kind(self, request):
        if request["select"] == SELECT_DESCRIPTOR and request["word"] in DESC_WORDS:
            return "descriptor"
        if request["select"] == SELECT_INSTRUMENT and request["word"] in INSTR_WORDS:
            return "lookup"
        if request["select"] == SELECT_SESSION and request["word"] == 0:
            return "lookup"
        return "other"

    def descriptor(self, index):
        control = self.desc["control"][index]
        out = {"valid": self.valid[index], "price_word": self.desc["price"][index],
               "quantity_word": self.desc["quantity"][index]}
        if control is None:
            return out
        out.update({
            "price_offset": control & 0x1FF,
            "quantity_offset": (control >> 9) & 0x1FF,
            "instrument": (control >> 18) & (self.instruments - 1),
            "side": (control >> 26) & 1,
            "big_endian": (control >> 27) & 1,
            "price_constant": (control >> 28) & 1,
            "quantity_constant": (control >> 29) & 1,
        })
        return out

    def step(self, cycle, inputs):
        out = {"ready": not self.busy, "done": self.answers.pop(cycle, "none"),
               "desc": self.expect_desc.pop(cycle, None), "ctx": self.expect_ctx.pop(cycle, None)}
        if out["done"] != "none":
            self.busy = False
        trigger = inputs.get("trigger")
        handshake = trigger is not None and trigger["valid"] and trigger["ready"]

        # Accept a host request
        host = inputs.get("host")
        if host is not None:
            assert out["ready"], "stimulus offered a host request while the model is busy"
            self.request = dict(host, since=cycle)
            self.busy = True

        # Serve it when its memory is free: no handshake for descriptors, no lookup for the rest
        served = None
        if self.request is not None:
            kind = self.kind(self.request)
            free = {"descriptor": not handshake, "lookup": self.lookup != cycle, "other": True}[kind]
            if free:
                served = self.request
                self.request = None
                self.waits.append((kind, cycle - served["since"]))
                if served["write"] or kind == "other":
                    self.answers[cycle + WRITE_LATENCY] = 0
                else:
                    self.answers[cycle + READ_LATENCY] = self.read_word(served)

        # Read at the trigger and in the lookup cycle, before any write of this cycle
        if self.lookup == cycle:
            desc, session = self.pending
            ctx = {"valid": desc["valid"], "credit": self.credit[session]}
            if "instrument" in desc:
                instrument = desc["instrument"]
                ctx.update({
                    "instrument": instrument,
                    "side": desc["side"],
                    "instrument_enable": self.enable[instrument],
                    "max_quantity": self.limits["max_quantity"][instrument],
                    "price_low": self.limits["price_low"][instrument],
                    "price_high": self.limits["price_high"][instrument],
                    "max_notional": self.limits["max_notional"][instrument],
                    "position_limit": self.limits["sell_limit" if desc["side"] else "buy_limit"][instrument],
                })
            self.expect_ctx[cycle + 1] = ctx
        if handshake:
            index = (trigger["session"] << self.template_width) | trigger["template"]
            desc = self.descriptor(index)
            self.expect_desc[cycle + 1] = desc
            self.lookup = cycle + 1
            self.pending = (desc, trigger["session"])
        if served is not None and served["write"]:
            self.write_word(served)
        return out


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.session_width = int(os.environ["TABLES_SESSION_WIDTH"])
        self.template_width = int(os.environ["TABLES_TEMPLATE_WIDTH"])
        self.instrument_width = int(os.environ["TABLES_INSTRUMENT_WIDTH"])
        self.model = TablesModel(self.session_width, self.template_width, self.instrument_width)
        self.cycle = 0
        self.counts = {"triggers": 0, "desc_checks": 0, "ctx_checks": 0, "reads": 0, "writes": 0}
        self.idle()

    def idle(self):
        dut = self.dut
        dut.s_trig_valid.value = 0
        dut.s_trig_ready.value = 0
        dut.s_trig_session.value = 0
        dut.s_trig_template.value = 0
        dut.s_host_valid.value = 0
        dut.s_host_write.value = 0
        dut.s_host_select.value = 0
        dut.s_host_index.value = 0
        dut.s_host_word.value = 0
        dut.s_host_wdata.value = 0

    def drive(self, inputs):
        dut = self.dut
        self.idle()
        trigger = inputs.get("trigger")
        if trigger is not None:
            dut.s_trig_valid.value = trigger["valid"]
            dut.s_trig_ready.value = trigger["ready"]
            dut.s_trig_session.value = trigger["session"]
            dut.s_trig_template.value = trigger["template"]
        host = inputs.get("host")
        if host is not None:
            dut.s_host_valid.value = 1
            dut.s_host_write.value = host["write"]
            dut.s_host_select.value = host["select"]
            dut.s_host_index.value = host["index"]
            dut.s_host_word.value = host["word"]
            dut.s_host_wdata.value = host["wdata"]

    def compare(self, where, prefix, expected):
        for name, value in expected.items():
            if value is None:
                continue
            actual = int(getattr(self.dut, f"{prefix}_{name}").value)
            assert actual == value, f"{where}: {prefix}_{name} {actual:#x} expected {value:#x}"

    async def step(self, inputs=None):
        dut = self.dut
        inputs = inputs or {}
        self.drive(inputs)
        await ReadOnly()
        expected = self.model.step(self.cycle, inputs)
        where = f"cycle {self.cycle}"
        assert int(dut.s_host_ready.value) == int(expected["ready"]), f"{where}: s_host_ready"
        done = int(dut.m_host_done.value)
        assert done == int(expected["done"] != "none"), f"{where}: m_host_done {done}"
        if done and expected["done"] is not None:
            rdata = int(dut.m_host_rdata.value)
            assert rdata == expected["done"], f"{where}: m_host_rdata {rdata:#x} expected {expected['done']:#x}"
        if expected["desc"] is not None:
            self.compare(where, "desc", expected["desc"])
            self.counts["desc_checks"] += 1
        if expected["ctx"] is not None:
            self.compare(where, "ctx", expected["ctx"])
            self.counts["ctx_checks"] += 1
        host = inputs.get("host")
        if host is not None:
            self.counts["writes" if host["write"] else "reads"] += 1
        trigger = inputs.get("trigger")
        if trigger is not None and trigger["valid"] and trigger["ready"]:
            self.counts["triggers"] += 1
        await FallingEdge(dut.clk)
        self.cycle += 1

    async def access(self, write, select, word, index, wdata=0):
        while self.model.busy:
            await self.step()
        await self.step({"host": {"write": write, "select": select, "word": word, "index": index,
                                  "wdata": wdata}})
        while self.model.busy:
            await self.step()

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst.value = 1
        for _ in range(cycles):
            self.drive({})
            await ReadOnly()
            assert int(dut.s_host_ready.value) == 0, "s_host_ready high in reset"
            await FallingEdge(dut.clk)
        dut.rst.value = 0
        self.model.reset()
        self.cycle = 0


class Stimulus:
    """Triggers at engine spacing (or closer) and random host accesses on a few hot entries."""

    def __init__(self, rng, bench, spacing):
        self.rng = rng
        self.bench = bench
        self.spacing = spacing
        self.next_trigger = 0
        model = bench.model
        self.hot_sessions = rng.sample(range(model.sessions), min(2, model.sessions))
        self.hot_templates = rng.sample(range(1 << bench.template_width), 2)
        self.hot_instruments = rng.sample(range(model.instruments), min(3, model.instruments))

    def control(self):
        rng = self.rng
        instrument = rng.choice(self.hot_instruments)
        if rng.random() < 0.2:
            instrument = rng.randrange(256)
        return (rng.randrange(512) | rng.randrange(512) << 9 | instrument << 18 | rng.randrange(16) << 26
                | rng.randrange(2) << 30 | int(rng.random() < 0.8) << 31)

    def host(self):
        rng = self.rng
        model = self.bench.model
        select = rng.choice([SELECT_DESCRIPTOR, SELECT_DESCRIPTOR, SELECT_INSTRUMENT, SELECT_INSTRUMENT,
                             SELECT_SESSION, 3])
        write = int(rng.random() < 0.6)
        wdata = rng.choice([rng.randrange(1 << 64), rng.randrange(1 << 32), 0, MASK64])
        if select == SELECT_DESCRIPTOR:
            index = (rng.choice(self.hot_sessions) << self.bench.template_width) | rng.choice(self.hot_templates)
            if rng.random() < 0.2:
                index = rng.randrange(model.descriptors)
            word = rng.choice([0, 0, 1, 2, rng.randrange(8)])
            if word == 0:
                wdata = self.control()
        elif select == SELECT_INSTRUMENT:
            index = rng.choice(self.hot_instruments) if rng.random() < 0.8 else rng.randrange(model.instruments)
            word = rng.randrange(8)
            if word == 0:
                wdata = int(rng.random() < 0.8)
        elif select == SELECT_SESSION:
            index = rng.randrange(model.sessions)
            word = 0 if rng.random() < 0.9 else rng.randrange(8)
        else:
            index = rng.randrange(16)
            word = rng.randrange(8)
        return {"write": write, "select": select, "word": word, "index": index, "wdata": wdata}

    def draw(self):
        rng = self.rng
        bench = self.bench
        inputs = {}
        session = rng.choice(self.hot_sessions) if rng.random() < 0.8 else rng.randrange(bench.model.sessions)
        template = rng.choice(self.hot_templates) if rng.random() < 0.8 else \
            rng.randrange(1 << bench.template_width)
        if bench.cycle >= self.next_trigger and rng.random() < 0.5:
            inputs["trigger"] = {"valid": 1, "ready": 1, "session": session, "template": template}
            self.next_trigger = bench.cycle + self.spacing + rng.randrange(4)
        elif rng.random() < 0.3:
            # Valid or ready alone is no handshake
            inputs["trigger"] = {"valid": rng.randrange(2), "ready": 0, "session": session, "template": template}
            if not inputs["trigger"]["valid"]:
                inputs["trigger"]["ready"] = 1
        if not bench.model.busy and rng.random() < 0.4:
            inputs["host"] = self.host()
        return inputs


async def start(dut):
    start_in_reset(dut)
    bench = Bench(dut)
    await FallingEdge(dut.clk)
    await bench.reset()
    return bench


async def fill(bench, rng):
    """Write every instrument and session entry so that every trigger has known limits."""
    for instrument in range(bench.model.instruments):
        for word in (1, 2, 3, 4, 6, 7):
            await bench.access(1, SELECT_INSTRUMENT, word, instrument, rng.randrange(1 << 64))
    for session in range(bench.model.sessions):
        await bench.access(1, SELECT_SESSION, 0, session, rng.randrange(1 << 64))


WATCHDOG = {"timeout_time": 400_000 * 3103, "timeout_unit": "ps"}


@cocotb.test(**WATCHDOG)
async def triggers_and_host(dut):
    """Random triggers with host reads and writes, the waits bounded at engine spacing."""
    rng = random.Random(41)
    bench = await start(dut)
    await fill(bench, rng)

    # Engine spacing: a host access waits at most 2 cycles
    stimulus = Stimulus(rng, bench, spacing=5)
    for _ in range(8000):
        await bench.step(stimulus.draw())
    waits = [wait for _, wait in bench.model.waits]
    dut._log.info("engine spacing: %s, longest wait %d", bench.counts, max(waits))
    assert max(waits) <= 2, "a host access waited more than 2 cycles"
    assert sum(1 for wait in waits if wait > 0) > 20, "no access waited"

    # Handshakes in back-to-back cycles
    stimulus = Stimulus(rng, bench, spacing=1)
    for _ in range(4000):
        await bench.step(stimulus.draw())
    dut._log.info("back-to-back triggers: %s", bench.counts)

    # Reset in mid-traffic: valid and enable bits clear, memory contents stay
    await bench.reset(cycles=2)
    await bench.step({"trigger": {"valid": 1, "ready": 1, "session": stimulus.hot_sessions[0],
                                  "template": stimulus.hot_templates[0]},
                      "host": {"write": 0, "select": SELECT_INSTRUMENT, "word": 0, "index": 0, "wdata": 0}})
    for index in stimulus.hot_sessions:
        await bench.access(0, SELECT_SESSION, 0, index)
    stimulus = Stimulus(rng, bench, spacing=5)
    for _ in range(4000):
        await bench.step(stimulus.draw())
    counts = bench.counts
    dut._log.info("after reset: %s", counts)
    for name in ("triggers", "desc_checks", "ctx_checks", "reads", "writes"):
        assert counts[name] > 100, f"too few {name}: {counts}"


@cocotb.test(**WATCHDOG)
async def write_meets_trigger(dut):
    """A host write offered in a handshake cycle on the same descriptor lands after the read."""
    rng = random.Random(43)
    bench = await start(dut)
    await fill(bench, rng)
    session = bench.model.sessions - 1
    template = 1
    index = (session << bench.template_width) | template
    trigger = {"valid": 1, "ready": 1, "session": session, "template": template}
    for control in (0x8000_0000 | 3 << 18 | 1 << 26 | 17, 0x0000_0000 | 1 << 18 | 5, 0xBFFF_FFFF):
        await bench.access(1, SELECT_DESCRIPTOR, 1, index, rng.randrange(1 << 32))

        # Offer the control word in the handshake cycle, then trigger again once it has landed
        await bench.step({"trigger": trigger, "host": {"write": 1, "select": SELECT_DESCRIPTOR, "word": 0,
                                                        "index": index, "wdata": control}})
        for _ in range(3):
            await bench.step()
        await bench.step({"trigger": trigger})
        for _ in range(3):
            await bench.step()

        # Write a limit in the lookup cycle, which must wait for it
        instrument = (control >> 18) & (bench.model.instruments - 1)
        await bench.step({"trigger": trigger})
        await bench.step({"host": {"write": 1, "select": SELECT_INSTRUMENT, "word": 1, "index": instrument,
                                   "wdata": rng.randrange(1 << 32)}})
        for _ in range(3):
            await bench.step()
        await bench.access(0, SELECT_DESCRIPTOR, 0, index)
    waited = [wait for _, wait in bench.model.waits if wait > 0]
    assert len(waited) >= 6, f"writes did not meet the trigger: {bench.model.waits}"
    dut._log.info("write against trigger: %s", bench.counts)


@pytest.mark.parametrize("build", ["large", "small"])
def test_risk_tables_runner(build):
    from sim import DV, RTL, run

    widths = {"large": (6, 5, 8), "small": (2, 3, 4)}[build]
    run(
        top="coa_risk_tables",
        sources=[
            RTL / "coa_ram_sp.v",
            RTL / "coa_risk_tables.v",
            DV / "models" / "fakeram7_2048x39.v",
            DV / "models" / "fakeram7_256x32.v",
        ],
        test_module="test_risk_tables",
        build_name=f"risk_store/tables_{build}",
        parameters={"SESSION_WIDTH": widths[0], "TEMPLATE_WIDTH": widths[1], "INSTRUMENT_WIDTH": widths[2]},
        extra_env={"TABLES_SESSION_WIDTH": str(widths[0]), "TABLES_TEMPLATE_WIDTH": str(widths[1]),
                   "TABLES_INSTRUMENT_WIDTH": str(widths[2])},
    )
