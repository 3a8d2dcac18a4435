# Risk exposure store tests

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from clock_reset import start_in_reset  # noqa: E402

MASK64 = (1 << 64) - 1
MAX64 = (1 << 63) - 1
MIN64 = -(1 << 63)

SELECT_EXPOSURE = 0
SELECT_USED = 1
WORD_READ = 0
WORD_ADJUST = 1

# Cycles from the take of a host access to its answer, as built
READ_LATENCY = 2
WRITE_LATENCY = 1

# Longest wait of a store access outside the clear, from the register map
HOST_WAIT_LIMIT = 16


def signed64(value):
    value &= MASK64
    return value - (1 << 64) if value >> 63 else value


def saturate(value):
    return max(MIN64, min(MAX64, value))


class ExposureModel:
    """Exposure store written from the update order and visibility rules, one cycle per step."""

    def __init__(self, session_width, instrument_width):
        self.sessions = 1 << session_width
        self.entries = 2 << instrument_width
        self.reset()

    def reset(self):
        self.exposure = [0] * self.entries
        self.used = [0] * self.sessions
        self.undos = deque()
        self.request = None
        self.busy = False
        self.answers = {}
        self.clear_left = self.entries
        self.key = None
        self.view_from = None
        self.history = {}
        self.waits = {"host": 0, "undo": 0}

    def step(self, cycle, inputs):
        """Apply one cycle's inputs and return the outputs expected in that cycle."""
        out = {"take": None, "give": None, "clearing": self.clear_left > 0, "ready": not self.busy}
        out["done"] = self.answers.pop(cycle, None)
        if out["done"] is not None:
            self.busy = False
            out["busy_after"] = False

        # Accept a host request
        host = inputs.get("host")
        if host is not None and out["ready"]:
            self.request = dict(host, since=cycle)
            self.busy = True
        if host is not None and not out["ready"]:
            raise AssertionError("stimulus offered a host request while the model is busy")
        if inputs.get("undo") is not None:
            self.undos.append(dict(inputs["undo"], since=cycle))

        # Take one update in priority order
        update = None
        if self.clear_left > 0:
            pass
        elif inputs.get("base") is not None:
            instrument, side, session = inputs["base"]
            self.key = (2 * instrument + side, session)
            self.view_from = cycle + 2
        elif inputs.get("commit") is not None:
            update = ("commit", inputs["commit"])
            out["take"] = inputs["commit"]["session"]
        elif self.undos:
            update = ("undo", self.undos.popleft())
            out["give"] = update[1]["session"]
            self.waits["undo"] = max(self.waits["undo"], cycle - update[1]["since"])
        elif self.request is not None and self.request["kind"] in ("adjust", "read"):
            request = self.request
            self.request = None
            # Count the wait from the end of the clear
            self.waits["host"] = max(self.waits["host"], cycle - max(request["since"], self.entries))
            if request["kind"] == "adjust":
                update = ("adjust", request)
                self.answers[cycle + WRITE_LATENCY] = 0
            else:
                table = self.used if request["select"] == SELECT_USED else self.exposure
                self.answers[cycle + READ_LATENCY] = table[request["index"]] & MASK64
        if self.request is not None and self.request["kind"] == "other":
            self.request = None
            self.answers[cycle + WRITE_LATENCY] = 0
        if inputs.get("base") is not None and self.clear_left > 0:
            # A base read during the clear sees a half-cleared memory
            instrument, side, session = inputs["base"]
            self.key = (2 * instrument + side, session)
            self.view_from = None

        # Apply it
        out["entry"] = None
        if update is not None:
            kind, item = update
            if kind in ("commit", "undo"):
                out["entry"] = ("exposure", 2 * item["instrument"] + item["side"])
                sign = 1 if kind == "commit" else -1
                entry = 2 * item["instrument"] + item["side"]
                self.exposure[entry] = saturate(self.exposure[entry] + sign * item["quantity"])
                self.used[item["session"]] = saturate(self.used[item["session"]] + sign * item["notional"])
            else:
                used = item["select"] == SELECT_USED
                out["entry"] = ("used" if used else "exposure", item["index"])
                table = self.used if used else self.exposure
                table[item["index"]] = saturate(table[item["index"]] + item["delta"])
        if self.key is not None:
            self.history[cycle] = (self.exposure[self.key[0]], self.used[self.key[1]])
        self.history.pop(cycle - 4, None)
        if self.clear_left > 0:
            self.clear_left -= 1
        return out

    def view(self, cycle):
        """Return the view expected in a cycle, or None when it is not defined."""
        if self.view_from is None or cycle < self.view_from:
            return None
        return self.history.get(cycle - 2)


class Stimulus:
    """Draw inputs that keep the order engine's contract: one base per order, commit adds
    at least 4 cycles after it, the next base after the add, and bounded undo bursts."""

    def __init__(self, rng, session_width, instrument_width, density):
        self.rng = rng
        self.sessions = 1 << session_width
        self.instruments = 1 << instrument_width
        self.density = density
        self.hot_instruments = rng.sample(range(self.instruments), min(2, self.instruments))
        self.hot_sessions = rng.sample(range(self.sessions), min(2, self.sessions))
        self.next_base = 0
        self.order = None
        self.undo_burst = 0
        self.undo_quiet = 0

    def instrument(self):
        return self.rng.choice(self.hot_instruments) if self.rng.random() < 0.8 else \
            self.rng.randrange(self.instruments)

    def session(self):
        return self.rng.choice(self.hot_sessions) if self.rng.random() < 0.8 else \
            self.rng.randrange(self.sessions)

    def item(self, key=None):
        rng = self.rng
        instrument, side, session = key or (self.instrument(), rng.randrange(2), self.session())
        quantity = rng.choice([1, rng.randrange(1 << 16), rng.randrange(1 << 32), (1 << 32) - 1])
        notional = rng.choice([quantity, rng.randrange(1 << 40), rng.randrange(1 << 64), MASK64])
        return {"instrument": instrument, "side": side, "session": session, "quantity": quantity,
                "notional": notional}

    def delta(self):
        rng = self.rng
        return rng.choice([rng.randrange(-1000, 1000), rng.randrange(-(1 << 40), 1 << 40),
                           rng.randrange(MIN64, MAX64 + 1), MAX64, MIN64, rng.choice([1 << 62, -(1 << 62)])])

    def host(self):
        rng = self.rng
        pick = rng.random()
        select = rng.choice([SELECT_EXPOSURE, SELECT_USED])
        if select == SELECT_EXPOSURE:
            index = 2 * self.instrument() + rng.randrange(2)
        else:
            index = self.session()
        if pick < 0.45:
            return {"kind": "adjust", "write": 1, "select": select, "index": index, "word": WORD_ADJUST,
                    "delta": self.delta()}
        if pick < 0.9:
            return {"kind": "read", "write": 0, "select": select, "index": index, "word": WORD_READ,
                    "delta": 0}
        if rng.random() < 0.5:
            return {"kind": "other", "write": 1, "select": select, "index": index, "word": WORD_READ,
                    "delta": self.delta()}
        return {"kind": "other", "write": rng.randrange(2), "select": rng.choice([2, 3]), "index": index,
                "word": rng.randrange(8), "delta": self.delta()}

    def draw(self, cycle, clearing, host_free):
        """Return the inputs of one cycle."""
        rng = self.rng
        inputs = {}

        # Orders: base in cycle 1, commit add from cycle 5
        if self.order is None and cycle >= self.next_base and rng.random() < self.density:
            key = (self.instrument(), rng.randrange(2), self.session())
            inputs["base"] = key
            commit = None if clearing else (cycle + 4 + rng.choice([0, 0, 1, 2, 5, 9]))
            if commit is not None and rng.random() < 0.7:
                self.order = {"commit": commit, "key": key}
            else:
                self.next_base = cycle + 5 + rng.randrange(4)
        elif self.order is not None and cycle == self.order["commit"]:
            key = self.order["key"] if rng.random() < 0.7 else None
            inputs["commit"] = self.item(key)
            self.next_base = cycle + 1 + rng.choice([0, 0, 1, 3])
            self.order = None
            if rng.random() < 0.3:
                # Same-cycle undo of the same entries
                inputs["undo"] = self.item((inputs["commit"]["instrument"], inputs["commit"]["side"],
                                            inputs["commit"]["session"]))

        # Undos, sometimes in a burst of consecutive cycles
        if "undo" not in inputs and not clearing:
            if self.undo_burst > 0:
                self.undo_burst -= 1
                inputs["undo"] = self.item()
                self.undo_quiet = 10
            elif self.undo_quiet > 0:
                self.undo_quiet -= 1
            elif rng.random() < self.density * 0.25:
                inputs["undo"] = self.item()
                self.undo_burst = rng.choice([0, 0, 1, 3])
                self.undo_quiet = 3
        if host_free and rng.random() < 0.35:
            inputs["host"] = self.host()
        return inputs


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.session_width = int(os.environ["EXP_SESSION_WIDTH"])
        self.instrument_width = int(os.environ["EXP_INSTRUMENT_WIDTH"])
        self.model = ExposureModel(self.session_width, self.instrument_width)
        self.cycle = 0
        self.counts = {"commits": 0, "undos": 0, "adjusts": 0, "reads": 0, "views": 0, "same_cycle": 0,
                       "saturated": 0, "back_to_back": 0}
        self.last_update = None
        self.idle()

    def idle(self):
        dut = self.dut
        dut.base_valid.value = 0
        dut.base_instrument.value = 0
        dut.base_side.value = 0
        dut.base_session.value = 0
        for port in ("s_commit_add", "s_undo"):
            getattr(dut, f"{port}_valid").value = 0
            getattr(dut, f"{port}_instrument").value = 0
            getattr(dut, f"{port}_side").value = 0
            getattr(dut, f"{port}_session").value = 0
            getattr(dut, f"{port}_quantity").value = 0
            getattr(dut, f"{port}_notional").value = 0
        dut.s_host_valid.value = 0
        dut.s_host_write.value = 0
        dut.s_host_select.value = 0
        dut.s_host_index.value = 0
        dut.s_host_word.value = 0
        dut.s_host_wdata.value = 0

    def drive(self, inputs):
        dut = self.dut
        self.idle()
        if "base" in inputs:
            instrument, side, session = inputs["base"]
            dut.base_valid.value = 1
            dut.base_instrument.value = instrument
            dut.base_side.value = side
            dut.base_session.value = session
        for name, port in (("commit", "s_commit_add"), ("undo", "s_undo")):
            item = inputs.get(name)
            if item is not None:
                getattr(dut, f"{port}_valid").value = 1
                for field in ("instrument", "side", "session", "quantity", "notional"):
                    getattr(dut, f"{port}_{field}").value = item[field]
        host = inputs.get("host")
        if host is not None:
            dut.s_host_valid.value = 1
            dut.s_host_write.value = host["write"]
            dut.s_host_select.value = host["select"]
            dut.s_host_index.value = host["index"]
            dut.s_host_word.value = host["word"]
            dut.s_host_wdata.value = host["delta"] & MASK64

    async def cycle_step(self, inputs):
        """Drive one cycle, compare every output with the model, and pass the edge."""
        dut = self.dut
        self.drive(inputs)
        await ReadOnly()
        expected = self.model.step(self.cycle, inputs)
        where = f"cycle {self.cycle}"
        assert int(dut.clearing.value) == int(expected["clearing"]), f"{where}: clearing"
        assert int(dut.s_host_ready.value) == int(expected["ready"]), f"{where}: s_host_ready"
        take = int(dut.m_take_valid.value)
        assert take == int(expected["take"] is not None), f"{where}: m_take_valid {take}"
        if take:
            assert int(dut.m_take_session.value) == expected["take"], f"{where}: m_take_session"
        give = int(dut.m_give_valid.value)
        assert give == int(expected["give"] is not None), f"{where}: m_give_valid {give}"
        if give:
            assert int(dut.m_give_session.value) == expected["give"], f"{where}: m_give_session"

        # UNDOS counts an undo in the cycle in which the store takes it
        undo_event = int(dut.event_undo.value)
        assert undo_event == int(expected["give"] is not None), f"{where}: event_undo {undo_event}"
        done = int(dut.m_host_done.value)
        assert done == int(expected["done"] is not None), f"{where}: m_host_done {done}"
        if done:
            rdata = int(dut.m_host_rdata.value)
            assert rdata == expected["done"], f"{where}: m_host_rdata {rdata:#x} expected {expected['done']:#x}"
        view = self.model.view(self.cycle)
        if view is not None:
            exposure = signed64(int(dut.view_exposure.value))
            used = signed64(int(dut.view_used.value))
            assert (exposure, used) == view, f"{where}: view {(exposure, used)} expected {view}"
            self.counts["views"] += 1
            if MAX64 in view or MIN64 in view:
                self.counts["saturated"] += 1

        # Count the cases reached
        if take:
            self.counts["commits"] += 1
            if inputs.get("undo") is not None:
                self.counts["same_cycle"] += 1
        if give:
            self.counts["undos"] += 1
        host = inputs.get("host")
        if host is not None and expected["ready"]:
            self.counts["adjusts" if host["kind"] == "adjust" else "reads"] += 1
        entry = expected["entry"]
        if entry is not None and self.last_update == (self.cycle - 1, entry):
            self.counts["back_to_back"] += 1
        if entry is not None:
            self.last_update = (self.cycle, entry)
        await FallingEdge(dut.clk)
        self.cycle += 1

    def host_free(self):
        return not self.model.busy

    async def reset(self, cycles=3):
        """Hold rst for some cycles and restart the model."""
        dut = self.dut
        dut.rst.value = 1
        for held in range(cycles):
            self.drive({})
            await ReadOnly()
            assert int(dut.s_host_ready.value) == 0, "s_host_ready high in reset"
            assert held == 0 or int(dut.clearing.value) == 1, "clearing low in reset"
            await FallingEdge(dut.clk)
        dut.rst.value = 0
        self.model.reset()
        self.cycle = 0
        self.last_update = None


async def start(dut):
    start_in_reset(dut)
    bench = Bench(dut)
    await FallingEdge(dut.clk)
    await bench.reset()
    return bench


async def run_traffic(bench, rng, cycles, density, label):
    stimulus = Stimulus(rng, bench.session_width, bench.instrument_width, density)
    for _ in range(cycles):
        inputs = stimulus.draw(bench.cycle, bench.model.clear_left > 0, bench.host_free())
        await bench.cycle_step(inputs)
    waits = bench.model.waits
    bench.dut._log.info("%s: %s, longest waits %s", label, bench.counts, waits)
    assert waits["host"] <= HOST_WAIT_LIMIT, f"a host access waited {waits['host']} cycles"


async def read_back(bench):
    """Read every exposure and used notional and compare with the model."""
    dut = bench.dut
    for select, count in ((SELECT_EXPOSURE, bench.model.entries), (SELECT_USED, bench.model.sessions)):
        for index in range(count):
            while not bench.host_free():
                await bench.cycle_step({})
            await bench.cycle_step({"host": {"kind": "read", "write": 0, "select": select, "index": index,
                                             "word": WORD_READ, "delta": 0}})
    while bench.host_free() is False:
        await bench.cycle_step({})
    dut._log.info("read back %d exposures and %d used notionals", bench.model.entries, bench.model.sessions)


WATCHDOG = {"timeout_time": 200_000 * 3103, "timeout_unit": "ps"}


@cocotb.test(**WATCHDOG)
async def clear_after_reset(dut):
    """The clear takes 2 x 2^I cycles, host reads wait for it, and every entry then reads zero."""
    bench = await start(dut)
    entries = bench.model.entries

    # Ask for a read in the first cycle after reset
    first = {"kind": "read", "write": 0, "select": SELECT_EXPOSURE, "index": entries - 1, "word": WORD_READ,
             "delta": 0}
    await bench.cycle_step({"host": first})
    while bench.model.clear_left > 0 or bench.model.busy:
        await bench.cycle_step({})
    assert bench.cycle >= entries + READ_LATENCY, "read answered during the clear"
    await read_back(bench)

    # Reset in mid-clear with a request waiting, then ask again in the first cycle after it
    await bench.reset(cycles=2)
    for _ in range(entries // 2):
        await bench.cycle_step({})
    await bench.cycle_step({"host": dict(first, select=SELECT_USED, index=0)})
    await bench.cycle_step({})
    await bench.reset(cycles=2)
    await bench.cycle_step({"host": dict(first, select=SELECT_USED, index=0)})
    while bench.model.busy:
        await bench.cycle_step({})
    dut._log.info("clear of %d entries checked across two resets", entries)


@cocotb.test(**WATCHDOG)
async def random_updates(dut):
    """Random commit adds, undos, adjustments, host reads and base reads, checked every cycle."""
    rng = random.Random(11)
    bench = await start(dut)
    while bench.model.clear_left > 0:
        await bench.cycle_step({})

    # Run dense and sparse traffic, then reset in mid-traffic and run again
    await run_traffic(bench, rng, 6000, 0.9, "dense")
    await run_traffic(bench, rng, 3000, 0.3, "sparse")
    await read_back(bench)
    await bench.reset(cycles=2)
    await run_traffic(bench, rng, 4000, 0.9, "after reset")
    await read_back(bench)
    counts = bench.counts
    for name in ("commits", "undos", "adjusts", "reads", "views", "same_cycle", "saturated", "back_to_back"):
        assert counts[name] > 10, f"too few cases of {name}: {counts}"


@cocotb.test(**WATCHDOG)
async def one_entry_back_to_back(dut):
    """Every update lands on one entry in consecutive cycles, with saturation at both ends."""
    rng = random.Random(23)
    bench = await start(dut)
    while bench.model.clear_left > 0:
        await bench.cycle_step({})
    key = (1 % (1 << bench.instrument_width), 1, 1 % (1 << bench.session_width))

    def item(quantity, notional):
        return {"instrument": key[0], "side": key[1], "session": key[2], "quantity": quantity,
                "notional": notional}

    # Load the view, then a commit add and an undo in one cycle and four more undos behind it
    await bench.cycle_step({"base": key})
    for _ in range(3):
        await bench.cycle_step({})
    await bench.cycle_step({"commit": item(5, 1 << 63), "undo": item(3, MASK64)})
    for quantity in (7, 11, (1 << 32) - 1):
        await bench.cycle_step({"undo": item(quantity, rng.randrange(1 << 64))})
    for _ in range(8):
        await bench.cycle_step({})

    # Push both values to the top and bottom with adjustments on one entry
    for delta in (MAX64, MAX64, -5, MIN64, MIN64, MIN64, 9, MAX64):
        for select, index in ((SELECT_EXPOSURE, 2 * key[0] + key[1]), (SELECT_USED, key[2])):
            while not bench.host_free():
                await bench.cycle_step({})
            await bench.cycle_step({"host": {"kind": "adjust", "write": 1, "select": select, "index": index,
                                             "word": WORD_ADJUST, "delta": delta}})
    while not bench.host_free():
        await bench.cycle_step({})

    # Commit adds into a saturated used notional in every other cycle
    for step in range(6):
        await bench.cycle_step({"base": key})
        await bench.cycle_step({"commit": item(step + 1, MASK64 - step)})
    for _ in range(6):
        await bench.cycle_step({})
    await run_traffic(bench, rng, 500, 1.0, "one entry")
    await read_back(bench)
    assert bench.counts["saturated"] > 0, "no saturated view seen"


@pytest.mark.parametrize("build", ["large", "small"])
def test_risk_exposure_runner(build):
    from sim import DV, RTL, run

    widths = {"large": (6, 8), "small": (2, 4)}[build]
    run(
        top="coa_risk_exposure",
        sources=[
            RTL / "coa_ram_1r1w.v",
            RTL / "coa_risk_exposure.v",
            DV / "models" / "fakeregfile_128x64.v",
            DV / "checkers" / "coa_risk_exposure_checker.sv",
        ],
        test_module="test_risk_exposure",
        build_name=f"risk_store/exposure_{build}",
        parameters={"SESSION_WIDTH": widths[0], "INSTRUMENT_WIDTH": widths[1]},
        extra_env={"EXP_SESSION_WIDTH": str(widths[0]), "EXP_INSTRUMENT_WIDTH": str(widths[1])},
    )
