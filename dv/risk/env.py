# Risk gate testbench environment

import random
from collections import deque

import model as m
from engine_model import EngineModel, EngineOptions
from model import GateModel, Inputs, ModelError
from strategy_model import StrategyModel, StrategyOptions, encode

TABLE_FIRST = m.DESC_BASE
TABLE_END = m.EXPOSURE_BASE

# Trigger hold after a table write handshake, so that no order reads a table in the cycles in which
# the write may still wait for its memory
TABLE_WRITE_GUARD = 2

INPUTS = ("rst", "engine_rst", "s_trig_valid", "s_trig_ready", "s_trig_session", "s_trig_template",
          "s_field_valid", "s_field_offset", "s_field_data", "s_decision_commit", "s_decision_abort",
          "s_result_valid", "s_result_code", "s_result_session", "s_result_seq", "s_result_length")
INPUT_KEYS = ("rst", "engine_rst", "trig_valid", "trig_ready", "trig_session", "trig_template", "field_valid",
              "field_offset", "field_data", "decision_commit", "decision_abort", "result_valid", "result_code",
              "result_session", "result_seq", "result_length")


class Config:
    """Table contents that a test writes and the strategy uses to choose its values."""

    def __init__(self, build):
        self.build = build
        self.descriptors = {}
        self.instruments = {}
        self.sessions = {}
        self.active_sessions = []

    def templates_of(self, session):
        return [t for (s, t) in self.descriptors if s == session]

    def descriptor_writes(self, session, template):
        desc = self.descriptors[(session, template)]
        for name in ("price", "quantity"):
            if desc.get(name + "_value") is not None:
                desc[name + "_word"] = encode(desc, desc[name + "_value"])
        base = m.DESC_BASE + 0x200 * session + 0x10 * template
        control = m.desc_control(desc["instrument"], desc["side"], desc["big_endian"], desc["price_offset"],
                                 desc["quantity_offset"], desc["price_constant"], desc["quantity_constant"],
                                 desc.get("valid", True))
        return [(base + m.DESC_PRICE_WORD, desc["price_word"]), (base + m.DESC_QUANTITY_WORD, desc["quantity_word"]),
                (base + m.DESC_CONTROL, control)]

    def instrument_writes(self, instrument):
        limits = self.instruments[instrument]
        base = m.INSTR_BASE + 0x20 * instrument
        notional = limits["max_notional"]
        return [(base + m.INSTR_MAX_QUANTITY, limits["max_quantity"]),
                (base + m.INSTR_PRICE_LOW, limits["price_low"]),
                (base + m.INSTR_PRICE_HIGH, limits["price_high"]),
                (base + m.INSTR_MAX_NOTIONAL_LO, notional & m.MASK32),
                (base + m.INSTR_MAX_NOTIONAL_HI, notional >> 32),
                (base + m.INSTR_BUY_LIMIT, limits["buy_limit"]),
                (base + m.INSTR_SELL_LIMIT, limits["sell_limit"]),
                (base + m.INSTR_ENABLE, int(limits["enable"]))]

    def session_writes(self, session):
        values = self.sessions[session]
        base = m.SESSION_BASE + 0x20 * session
        return [(base + m.SESSION_CREDIT_LO, values["credit"] & m.MASK32),
                (base + m.SESSION_CREDIT_HI, values["credit"] >> 32),
                (base + m.SESSION_RATE, values["rate"]), (base + m.SESSION_BURST, values["burst"])]

    def writes(self):
        out = []
        for instrument in sorted(self.instruments):
            out += self.instrument_writes(instrument)
        for session in sorted(self.sessions):
            out += self.session_writes(session)
        for key in sorted(self.descriptors):
            out += self.descriptor_writes(*key)
        return out


def random_limits(rng):
    low = rng.randint(1, 5000)
    high = low + rng.choice([0, rng.randint(0, 200), rng.randint(0, 20000)])
    if rng.random() < 0.05:
        high = m.MASK32
    quantity = rng.choice([rng.randint(1, 100), rng.randint(1, 5000), rng.randint(1, 100000)])
    if rng.random() < 0.05:
        quantity = m.MASK32
    typical = min(quantity, 5000) * min(high, 30000)
    notional = rng.choice([typical * 2, typical * 2, typical, typical // 2, rng.getrandbits(64), (1 << 64) - 1])
    return {"enable": rng.random() < 0.95, "max_quantity": quantity, "price_low": low, "price_high": high,
            "max_notional": notional,
            "buy_limit": rng.choice([rng.randint(0, 20000), rng.randint(0, 2000000), m.MASK32]),
            "sell_limit": rng.choice([rng.randint(0, 20000), rng.randint(0, 2000000), m.MASK32])}


def random_descriptor(rng, build, instruments):
    pick = rng.random()
    if pick < 0.1:
        price_offset = rng.choice([0, 1, 2, 3, 505, 506, 507, 508, 509, 510, 511])
    else:
        price_offset = rng.randint(54, 300)
    pick = rng.random()
    if pick < 0.06:
        # Overlapping values: a field can supply one and touch the other
        quantity_offset = max(0, min(511, price_offset + rng.choice([-3, -2, -1, 0, 1, 2, 3])))
    else:
        while True:
            quantity_offset = rng.choice([price_offset + 4, price_offset - 4, rng.randint(0, 511)])
            if abs(quantity_offset - price_offset) >= 4 and 0 <= quantity_offset <= 511:
                break
    instrument = rng.choice(instruments)
    return {"instrument": instrument, "side": rng.randint(0, 1), "big_endian": rng.random() < 0.5,
            "price_offset": price_offset, "quantity_offset": quantity_offset,
            "price_constant": rng.random() < 0.25, "quantity_constant": rng.random() < 0.25,
            "price_word": 0, "quantity_word": 0}


def random_config(rng, build, sessions=None, templates=4, instruments=None):
    """Random limits for a few sessions, templates and instruments of a build."""
    config = Config(build)
    sessions = sessions or min(build.sessions, 6)
    count = instruments or min(build.instruments, 6)
    chosen_sessions = sorted(rng.sample(range(build.sessions), sessions))
    if build.sessions - 1 not in chosen_sessions:
        chosen_sessions[-1] = build.sessions - 1
    chosen_instruments = sorted(rng.sample(range(build.instruments), count))
    if build.instruments - 1 not in chosen_instruments:
        chosen_instruments[-1] = build.instruments - 1
    for instrument in chosen_instruments:
        config.instruments[instrument] = random_limits(rng)
    for session in chosen_sessions:
        config.sessions[session] = {
            "credit": rng.choice([rng.randint(10 ** 6, 10 ** 9), rng.randint(10 ** 9, 10 ** 13), (1 << 63) - 1]),
            "rate": rng.choice([rng.randint(64, 1024), rng.randint(1024, 65535), rng.randint(4096, 65535)]),
            "burst": rng.choice([1, 2, rng.randint(1, 8), rng.randint(8, 64)])}
        for template in rng.sample(range(build.templates), min(templates, build.templates)):
            desc = random_descriptor(rng, build, chosen_instruments)
            limits = config.instruments[desc["instrument"]]
            desc["price_value"] = rng.randint(limits["price_low"], min(limits["price_high"], 1 << 20))
            desc["quantity_value"] = rng.randint(1, min(limits["max_quantity"], 1000))
            desc["price_word"] = encode(desc, desc["price_value"])
            desc["quantity_word"] = encode(desc, desc["quantity_value"])
            config.descriptors[(session, template)] = desc
    config.active_sessions = chosen_sessions
    return config


class Bench:
    """One cycle of the testbench: drive the strategy and engine, step the model, compare the design."""

    def __init__(self, build, seed, config, engine_options=None, strategy_options=None, log=None):
        self.build = build
        self.rng = random.Random(seed)
        self.model = GateModel(build)
        self.config = config
        self.engine = EngineModel(random.Random(seed * 7 + 1), build.sessions, engine_options or EngineOptions())
        self.strategy = StrategyModel(random.Random(seed * 7 + 2), config, strategy_options or StrategyOptions())
        self.log = log
        self.cycle = 0
        self.rst = 1
        self.rst_left = 0
        self.on_reset_end = None
        self.resets = {"rst": 0, "engine_rst": 0}
        self.guard = 0
        self.irq_expected = deque(maxlen=4)
        self.irq_seen = None
        self.errors = []
        self.watchers = []
        self.engine_reset_cycles = 0
        self.trace = deque(maxlen=24)
        self.values = None
        self.last_out = None
        self.hold_triggers = False
        self.trigger_with_table_write = False
        self.last_write = None
        self.inject = None
        self.inject_after = None
        self.first_cycle = None
        self.actions = {}
        self.previous = {"rst": 1, "engine_rst": 0}
        self.counts = {"commits": 0, "aborts": 0, "verdicts": [0] * 13, "masked": 0, "drain_aborts": 0,
                       "cycles": 0, "irq_cycles": 0}

    def request_engine_reset(self, cycles):
        self.engine_reset_cycles = cycles

    def drive(self, table_write_pending, table_write_now=False):
        """Return the input values of this cycle. With trigger_with_table_write, a trigger is presented in
        the cycle of a table write handshake instead of waiting for the write to land."""
        n = self.cycle

        # Resets, with a callback in the last cycle of each
        last_reset = None
        if self.rst_left > 0:
            self.rst = 1
            self.rst_left -= 1
            if self.rst_left == 0:
                last_reset = "rst"
        else:
            self.rst = 0
        if self.engine_reset_cycles and not self.rst:
            self.engine.request_reset(self.engine_reset_cycles)
            self.engine_reset_cycles = 0
        if self.engine.reset_left == 1:
            last_reset = "engine_rst"
        values = dict(self.engine.drive(n))

        # Actions placed in this exact cycle, ahead of the strategy and the injections
        for action in self.actions.pop(n, []):
            action()
        hold = (table_write_pending or self.guard > 0 or self.model.trigger_hazard() or self.hold_triggers)
        if self.trigger_with_table_write:
            hold = not table_write_now or self.model.trigger_hazard()
        values.update(self.strategy.drive(n, values["trig_ready"], hold))
        values["rst"] = self.rst

        # Accesses held for the first cycle after a reset of the gate or of the engine
        after = self.inject_after
        if after is not None and not values["rst"] and not values["engine_rst"] and self.previous[after]:
            self._inject(values)
            self.inject_after = None
            self.strategy.force_trigger = False
        elif self.inject is not None and self.inject_after is None:
            self._inject(values)
        for kind in ("rst", "engine_rst"):
            if self.previous[kind] and not values[kind]:
                self.resets[kind] += 1
        self.previous = {"rst": values["rst"], "engine_rst": values["engine_rst"]}
        self.values = values
        if last_reset is not None and self.on_reset_end is not None:
            callback, self.on_reset_end = self.on_reset_end, None
            callback()
        return values

    def first_cycle_accesses(self, after, result_code):
        """Present a trigger, a field, a decision and a result in the first cycle after a reset of the
        gate (after 'rst') or of the engine (after 'engine_rst')."""
        self.inject_after = after
        self.strategy.force_trigger = True
        self.inject = {"field_valid": 1, "field_offset": self.rng.randrange(0, 509),
                       "field_data": self.rng.getrandbits(32), "decision_commit": 1, "result_valid": 1,
                       "result_code": result_code, "result_session": self.rng.randrange(self.build.sessions),
                       "result_seq": 0, "result_length": 1}

    def inject_result(self, code, session):
        """Present one result in the next cycle in which the engine issues none."""
        self.inject = {"result_valid": 1, "result_code": code, "result_session": session, "result_seq": 0,
                       "result_length": 1}

    def _inject(self, values):
        inject, self.inject = self.inject, None
        lone_result = "field_valid" not in inject
        if values["result_valid"]:
            if lone_result:
                # Keep a lone result for a cycle in which the engine issues none
                self.inject = inject
                return
            inject = {k: v for k, v in inject.items() if not k.startswith("result")}
        if values["field_valid"]:
            inject = {k: v for k, v in inject.items() if not k.startswith("field")}
        if values["decision_commit"] or values["decision_abort"]:
            inject.pop("decision_commit", None)
        values.update(inject)
        if not lone_result:
            self.first_cycle = {k: values[k] for k in ("trig_valid", "trig_ready", "field_valid",
                                                       "decision_commit", "decision_abort", "result_valid")}

    def settle(self, axi, dut):
        """Step the model with this cycle's inputs and compare the design's outputs (dut), or with dut
        None take the model's own outputs."""
        n = self.cycle
        values = self.values
        inputs = Inputs(**{k: values[k] for k in INPUT_KEYS if k not in ("result_seq", "result_length")},
                        write=axi.get("write"), read=axi.get("read"), write_response=axi.get("bresp"),
                        read_response=axi.get("rdata"))
        try:
            out = self.model.step(inputs)
        except ModelError as error:
            self.errors.append(f"cycle {n}: testbench broke a rule the model relies on: {error}")
            out = None
        if out is not None:
            if dut is None:
                dut = {"commit": out.decision_commit, "abort": out.decision_abort, "irq": out.irq or 0,
                       "verdict": out.verdict, "readies": 0}
            self._compare(n, out, dut)
        for error in self.model.errors:
            self.errors.append(error)
        self.model.errors = []
        if axi.get("write") is not None:
            self.last_write = (n, axi["write"][0])

        # Engine and strategy see the decision strobes of the design
        handshake = bool(values["trig_valid"] and values["trig_ready"])
        self.engine.observe(n, handshake, values["trig_session"], values["trig_template"], dut["commit"],
                            dut["abort"], values["trig_ready"])
        if axi.get("write") is not None and TABLE_FIRST <= axi["write"][0] < TABLE_END:
            self.guard = TABLE_WRITE_GUARD
        elif self.guard:
            self.guard -= 1
        self.trace.append((n, values, dut))
        for watcher in list(self.watchers):
            watcher(n, values, dut, out)
        self.last_out = out
        self.cycle += 1
        self.counts["cycles"] += 1

    def bucket_context(self, session):
        """The model's recent bucket updates of one session, for a failure report."""
        model = self.model
        updates = [f"{cycle}:{'take ' if take else ''}{'give ' if give else ''}{'visit ' if visit else ''}-> {tokens}"
                   for cycle, s, take, give, visit, tokens in model.token_log[-4000:] if s == session][-10:]
        ticks = model.tick_log[-4:]
        return (f"session {session} bucket (model): {', '.join(updates)}; last ticks {ticks}; rate "
                f"{model.rate[session]}, burst {model.burst[session]}")

    def _describe(self, order):
        if order is None:
            return "no tracked order"
        return (f"order {order.number} (session {order.session}, template {order.template}, "
                f"cycle {self.cycle - order.n0} after its trigger in cycle {order.n0})")

    def _compare(self, n, out, dut):
        expected = ("commit" if out.decision_commit else "") + ("abort" if out.decision_abort else "")
        seen = ("commit" if dut["commit"] else "") + ("abort" if dut["abort"] else "")
        if expected != seen:
            order = self.model.flop_order or (self.model.orders[-1] if self.model.orders else None)
            self.errors.append(f"cycle {n}: m_decision {seen or 'none'}, expected {expected or 'none'}; "
                               f"{self._describe(order)}")
            if order is not None and not self.errors[:-1]:
                self.errors.append(self.bucket_context(order.session))
        if out.check_verdict and out.verdict != dut["verdict"]:
            self.errors.append(f"cycle {n}: m_verdict {self._verdict(dut['verdict'])}, expected "
                               f"{self._verdict(out.verdict)}")
        if dut["verdict"] is not None:
            self.counts["verdicts"][dut["verdict"][0] % 13] += 1
        if dut["commit"]:
            self.counts["commits"] += 1
        if dut["abort"]:
            self.counts["aborts"] += 1
        # Check irq one cycle late, against the model from two cycles before to one cycle after, because
        # the specification does not fix how many cycles an event takes to reach its bit
        if self.rst:
            self.irq_expected.clear()
            self.irq_seen = None
        else:
            self.irq_expected.appendleft(out.irq)
            if self.irq_seen is not None:
                allowed = list(self.irq_expected)
                if None not in allowed and self.irq_seen not in allowed:
                    self.errors.append(f"cycle {n - 1}: irq {self.irq_seen}, expected {allowed[1]} "
                                       f"(or up to two cycles later)")
            self.irq_seen = dut["irq"]
            self.counts["irq_cycles"] += dut["irq"]
        if out.readies_low and dut["readies"]:
            self.errors.append(f"cycle {n}: an s_axil ready is high in reset or in the cycle after it")

    @staticmethod
    def _verdict(verdict):
        if verdict is None:
            return "none"
        code, session, template = verdict
        name = m.VERDICT_NAMES[code] if code < len(m.VERDICT_NAMES) else str(code)
        return f"{name} session {session} template {template}"


class ModelLoop:
    """Runs a Bench with the model standing in for the design and a simple register port."""

    def __init__(self, bench):
        self.bench = bench
        self.ops = deque()
        self.in_flight = None
        self.results = []

    def write(self, address, data, strobes=0xF):
        self.ops.append(("write", address, data, strobes))

    def read(self, address):
        self.ops.append(("read", address, None, None))

    def run(self, cycles):
        bench = self.bench
        for _ in range(cycles):
            axi = {}
            model = bench.model
            if self.in_flight is not None:
                kind, address, data, strobes, since = self.in_flight
                if kind == "write" and bench.cycle > since and (
                        address != m.ADJUST_COMMAND or (model.adjust_taken is not None
                                                        and model.adjust_taken < bench.cycle)):
                    axi["bresp"] = model.write_expect[1]
                    self.in_flight = None
                elif kind == "read" and bench.cycle > since:
                    response, candidates, _ = model.read_candidates(address, since, bench.cycle)
                    value = next((c for c in candidates if c is not None and not isinstance(c, tuple)), 0)
                    axi["rdata"] = (value & m.MASK32, response)
                    self.results.append((address, value & m.MASK32))
                    self.in_flight = None
            elif self.ops and not bench.rst and not bench.rst_left:
                kind, address, data, strobes = self.ops.popleft()
                if kind == "write":
                    axi["write"] = (address, data, strobes)
                else:
                    axi["read"] = address
                self.in_flight = (kind, address, data, strobes, bench.cycle)
            pending = any(op[0] == "write" and TABLE_FIRST <= op[1] < TABLE_END for op in list(self.ops)[:1])
            bench.drive(pending)
            bench.settle(axi, None)
            if bench.errors:
                raise AssertionError("\n".join(bench.errors[:10]))

    def idle(self):
        return not self.ops and self.in_flight is None


def setup_writes(config, settle_time=64, tick_modulus=2000, tick_increment=64):
    """Register writes that stop the tick, program the tables and start the tick again."""
    writes = [(m.TICK_INCREMENT, 0), (m.SETTLE_TIME, settle_time)]
    writes += config.writes()
    writes += [(m.TICK_MODULUS, tick_modulus), (m.TICK_INCREMENT, tick_increment)]
    return writes


class GateEnv:
    """cocotb environment of coa_risk_gate: a monitor compares the design with the model every cycle."""

    def __init__(self, dut, build, seed, config=None, engine_options=None, strategy_options=None):
        import cocotb
        from cocotb.triggers import Lock
        from cocotbext.axi import AxiLiteBus, AxiLiteMaster

        self.dut = dut
        self.build = build
        self.seed = seed
        self.rng = random.Random(seed)
        self.config = config or random_config(random.Random(seed + 1000), build)
        self.bench = Bench(build, seed, self.config, engine_options, strategy_options, log=dut._log)
        self.log = dut._log
        self.lock = Lock()
        # The master has no reset so that a request raised in the last reset cycle is presented in the
        # first cycle after it
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk)
        self.inputs = [getattr(dut, name) for name in INPUTS]
        self.monitor_task = None
        self.cocotb = cocotb
        self.max_errors = 8
        self.read_faults = None

    @property
    def model(self):
        return self.bench.model

    @property
    def engine(self):
        return self.bench.engine

    @property
    def strategy(self):
        return self.bench.strategy

    @property
    def cycle(self):
        return self.bench.cycle

    async def start(self, reset_cycles=4):
        """Start the clock and the monitor with the gate and the engine in reset."""
        from cocotb.triggers import FallingEdge

        from clock_reset import start_clock

        for handle in self.inputs:
            handle.value = 0
        self.dut.rst.value = 1
        start_clock(self.dut)
        await FallingEdge(self.dut.clk)
        self.bench.rst_left = reset_cycles
        self.bench.hold_triggers = True
        self.monitor_task = self.cocotb.start_soon(self._monitor())
        await self.until(lambda: self.bench.resets["rst"] > 0, 100, "end of the first reset")

    async def power_up(self, accesses=()):
        """Start from the power-up state with rst high at the first rising edge only, and raise register
        requests so that they are presented in the first cycle after it; return their tasks."""
        from cocotb.triggers import Timer

        from clock_reset import power_up, start_clock

        power_up(self.dut)
        for handle in self.inputs:
            if handle is not self.dut.rst:
                handle.value = 0
        start_clock(self.dut)
        self.bench.hold_triggers = True
        tasks = []
        self._launch(accesses, tasks)

        # The monitor drives the first cycle after the reset from the first falling edge
        self.monitor_task = self.cocotb.start_soon(self._monitor())
        # Check the reset cycle, which the monitor does not see
        await Timer(1, "ns")
        dut = self.dut
        decisions = (int(dut.m_decision_commit.value), int(dut.m_decision_abort.value))
        readies = (int(dut.s_axil_awready.value), int(dut.s_axil_wready.value), int(dut.s_axil_arready.value))
        self.log.info("power-up: decision outputs %s and readies %s with rst high", decisions, readies)
        if any(decisions) or any(readies):
            self.bench.errors.append("power-up: a decision output or a ready is high while rst is high")
        await self.until(lambda: self.bench.resets["rst"] > 0, 10, "first cycle after the reset")
        return tasks

    async def _monitor(self):
        from cocotb.triggers import FallingEdge, ReadOnly

        dut = self.dut
        bench = self.bench
        awvalid, awaddr, awready = dut.s_axil_awvalid, dut.s_axil_awaddr, dut.s_axil_awready
        wdata, wstrb, wvalid, wready = dut.s_axil_wdata, dut.s_axil_wstrb, dut.s_axil_wvalid, dut.s_axil_wready
        bvalid, bready, bresp = dut.s_axil_bvalid, dut.s_axil_bready, dut.s_axil_bresp
        arvalid, araddr, arready = dut.s_axil_arvalid, dut.s_axil_araddr, dut.s_axil_arready
        rvalid, rready, rdata, rresp = dut.s_axil_rvalid, dut.s_axil_rready, dut.s_axil_rdata, dut.s_axil_rresp
        commit, abort, irq = dut.m_decision_commit, dut.m_decision_abort, dut.irq
        verdict_valid, verdict_code = dut.m_verdict_valid, dut.m_verdict_code
        verdict_session, verdict_template = dut.m_verdict_session, dut.m_verdict_template
        handles = list(zip(self.inputs, INPUT_KEYS))
        written = {key: None for key in INPUT_KEYS}
        while True:
            await FallingEdge(dut.clk)
            pending = bool(int(awvalid.value)) and TABLE_FIRST <= int(awaddr.value) < TABLE_END
            now = pending and bool(int(awready.value) and int(wvalid.value) and int(wready.value))
            injected = bench.first_cycle
            values = bench.drive(pending, now)
            if bench.first_cycle is not injected:
                bench.first_cycle.update(awvalid=int(awvalid.value), arvalid=int(arvalid.value))

            # Write only the inputs that change
            for handle, key in handles:
                value = values[key]
                if written[key] != value:
                    handle.value = value
                    written[key] = value
            await ReadOnly()
            try:
                axi = {}
                aw = int(awvalid.value) and int(awready.value)
                w = int(wvalid.value) and int(wready.value)
                if aw and w:
                    axi["write"] = (int(awaddr.value), int(wdata.value), int(wstrb.value))
                elif aw or w:
                    bench.errors.append(f"cycle {bench.cycle}: AW and W taken in different cycles")
                if int(arvalid.value) and int(arready.value):
                    axi["read"] = int(araddr.value)
                if int(bvalid.value) and int(bready.value):
                    axi["bresp"] = int(bresp.value)
                if int(rvalid.value) and int(rready.value):
                    axi["rdata"] = (int(rdata.value), int(rresp.value))
                verdict = None
                if int(verdict_valid.value):
                    verdict = (int(verdict_code.value), int(verdict_session.value), int(verdict_template.value))
                sampled = {"commit": int(commit.value), "abort": int(abort.value), "irq": int(irq.value),
                           "verdict": verdict,
                           "readies": int(awready.value) | int(wready.value) | int(arready.value)}
            except ValueError as error:
                bench.errors.append(f"cycle {bench.cycle}: an output is not 0 or 1 ({error})")
                sampled = {"commit": 0, "abort": 0, "irq": 0, "verdict": None, "readies": 0}
                axi = {}
            logged = len(bench.errors)
            bench.settle(axi, sampled)
            for error in bench.errors[logged:self.max_errors]:
                self.log.error(error)

    # Waiting

    def check(self):
        if self.read_faults is not None:
            # Collect the read mismatches that the model finds, so that a test can report them all
            kept = []
            for error in self.bench.errors:
                (self.read_faults if ": read 0x" in error else kept).append(error)
            self.bench.errors[:] = kept
        if self.bench.errors:
            context = "; ".join(f"{n}:{'c' if d['commit'] else ''}{'a' if d['abort'] else ''}"
                                f"{'v' if d['verdict'] else ''}" for n, _, d in list(self.bench.trace)[-8:])
            raise AssertionError("\n".join(self.bench.errors[:self.max_errors]) + f"\nlast cycles: {context}")

    async def cycles(self, count):
        from cocotb.triggers import FallingEdge

        for _ in range(count):
            await FallingEdge(self.dut.clk)
        self.check()

    async def until(self, condition, limit=100000, what="condition"):
        from cocotb.triggers import FallingEdge

        for _ in range(limit):
            if condition():
                self.check()
                return
            await FallingEdge(self.dut.clk)
        self.check()
        raise AssertionError(f"cycle {self.cycle}: {what} not reached in {limit} cycles")

    # Register port

    async def write(self, address, value, strobes=0xF):
        data = (value & m.MASK32).to_bytes(4, "little")
        async with self.lock:
            if strobes == 0xF:
                response = await self.axil.write(address, data)
            else:
                first = (strobes & -strobes).bit_length() - 1
                last = strobes.bit_length()
                response = await self.axil.write(address + first, data[first:last])
        return int(response.resp)

    async def read(self, address):
        async with self.lock:
            response = await self.axil.read(address, 4)
        return int.from_bytes(response.data, "little")

    async def write_all(self, writes):
        for address, value in writes:
            await self.write(address, value)

    async def read64(self, low_address):
        low = await self.read(low_address)
        high = await self.read(low_address + 4)
        return high << 32 | low

    async def setup(self, settle_time=64, tick_modulus=2000, tick_increment=64, enable=True):
        """Program the tables, wait for SETTLED and enable the gate."""
        await self.write_all(setup_writes(self.config, settle_time, tick_modulus, tick_increment))
        await self.wait_settled()
        if enable:
            await self.write(m.CONTROL, 1)
        self.log.info("cycle %d: tables written, gate settled%s", self.cycle, " and enabled" if enable else "")

    async def wait_settled(self, limit=20000):
        start = self.cycle
        while not (await self.read(m.STATUS)) & 2:
            if self.cycle - start > limit:
                raise AssertionError(f"cycle {self.cycle}: SETTLED not set {limit} cycles after reset")
            await self.cycles(8)

    def at_cycle(self, cycle, action):
        """Run action at the start of cycle's drive, before the strategy and injected inputs."""
        if cycle <= self.cycle:
            raise AssertionError(f"cycle {self.cycle}: an action for cycle {cycle} comes too late")
        self.bench.actions.setdefault(cycle, []).append(action)

    def launch_at(self, cycle, accesses):
        """Raise register requests in cycle; return the list that their tasks join."""
        tasks = []
        self.at_cycle(cycle, lambda: self._launch(accesses, tasks))
        return tasks

    def _launch(self, accesses, tasks):
        """Start register accesses on the master; their requests are presented from the next cycle."""
        for access in accesses:
            if access[0] == "read":
                tasks.append(self.cocotb.start_soon(self.axil.read(access[1], 4)))
            else:
                data = (access[2] & m.MASK32).to_bytes(4, "little")
                tasks.append(self.cocotb.start_soon(self.axil.write(access[1], data)))

    async def reset_gate(self, cycles=3, first_cycle=False, accesses=()):
        """Reset the gate alone while the engine and the strategy carry on. With first_cycle, every port
        is accessed in the first cycle after the reset; accesses are register requests raised then."""
        async with self.lock:
            if first_cycle:
                self.bench.first_cycle_accesses("rst", m.ABORTED)
            tasks = []
            self.bench.on_reset_end = lambda: self._launch(accesses, tasks)
            count = self.bench.resets["rst"]
            self.bench.rst_left = cycles
            await self.until(lambda: self.bench.resets["rst"] > count, cycles + 10, "end of the gate reset")
            results = [await task for task in tasks]
        self.log.info("cycle %d: gate reset for %d cycles ended", self.cycle, cycles)
        return results

    async def reset_engine(self, cycles=3, first_cycle=False, accesses=()):
        """Reset the engine alone while the gate and the strategy carry on."""
        async with self.lock:
            if first_cycle:
                self.bench.first_cycle_accesses("engine_rst", 13)
            tasks = []
            self.bench.on_reset_end = lambda: self._launch(accesses, tasks)
            count = self.bench.resets["engine_rst"]
            self.bench.request_engine_reset(cycles)
            await self.until(lambda: self.bench.resets["engine_rst"] > count, 2000, "end of the engine reset")
            results = [await task for task in tasks]
        self.log.info("cycle %d: engine reset for %d cycles ended", self.cycle, cycles)
        return results

    def summary(self):
        bench = self.bench
        verdicts = ", ".join(f"{m.VERDICT_NAMES[k]} {count}" for k, count in enumerate(bench.counts["verdicts"])
                             if count)
        return (f"cycle {self.cycle}: {bench.strategy.stats['triggers']} triggers, {bench.engine.stats['accepted']} "
                f"accepted, {bench.engine.stats['refused']} refused, {bench.counts['commits']} commits and "
                f"{bench.counts['aborts']} aborts forwarded, {self.model.masked_total} commits masked; "
                f"verdicts {verdicts}")
