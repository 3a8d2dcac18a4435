# Order tracker testbench environment

import random

from cocotb.triggers import ReadOnly, RisingEdge, Timer

from clock_reset import start_in_reset
from track_model import ABORTED, COMMITTED, QUIET, VERSION_MODULUS, TrackModel

FORCED_UNDECIDED = 13
REFUSAL_LIMIT = 6
FINAL_LIMIT = 5

INPUTS = ("rst", "engine_rst", "s_trig_valid", "s_trig_ready", "s_trig_session", "s_trig_template",
          "s_decision_commit", "s_decision_abort", "s_result_valid", "s_result_code", "s_result_session",
          "cfg_enabled", "cfg_kill", "cfg_session_kill", "field_touch", "ctx_valid", "ctx_instrument",
          "ctx_side", "early_valid", "early_fail", "early_code", "verdict_valid", "verdict_code",
          "verdict_version", "verdict_quantity", "verdict_notional", "version")

FIELDS = {
    "m_verdict_valid": ("m_verdict_code", "m_verdict_session", "m_verdict_template"),
    "m_commit_add_valid": ("m_commit_add_instrument", "m_commit_add_side", "m_commit_add_session",
                           "m_commit_add_quantity", "m_commit_add_notional"),
    "m_undo_valid": ("m_undo_instrument", "m_undo_side", "m_undo_session", "m_undo_quantity",
                     "m_undo_notional"),
}
STROBES = ("m_decision_commit", "m_decision_abort", "order_start", "order_open", "draining",
           "event_decision_drop", "event_result_drop", "event_mismatch", "event_engine_reset")


class EngineOrder:
    """One trigger handshake as the engine sees it."""

    def __init__(self, number, handshake, session, refused, beats):
        self.number = number
        self.handshake = handshake
        self.session = session
        self.refused = refused
        self.beats = beats
        self.decision = None
        self.decisions = 0
        self.first = None
        self.sent = 0
        self.end = None
        self.forced = None
        self.final = None
        self.issued = False
        self.untrusted = False


class Engine:
    """An order port that keeps the engine contract of the specification."""

    def __init__(self, rng, refuse=0.0, beats=(14, 40), stall=0.0, forced=0.0, noise=0.0):
        self.rng = rng
        self.refuse = refuse
        self.beats = beats
        self.stall = stall
        self.forced = forced
        self.noise = noise
        self.plan = {}
        self.hold = {}
        self.force = set()
        self.orders = []
        self.count = 0
        self.dropped = 0
        self.clear()

    def clear(self):
        self.open = None
        self.flight = []
        self.awaiting = []
        self.queue = []
        self.line_free = 0

    def ready(self, cycle, engine_rst):
        if engine_rst or self.open is not None:
            return 0
        return int(len(self.flight) <= 1)

    def result(self, cycle):
        """Issue at most one result, oldest cause first, stalling only within the contract bounds."""
        if not self.queue or self.queue[0]["cause"] >= cycle:
            return None
        if cycle < self.hold.get(self.queue[0]["order"].number, 0):
            return None
        if self.stall and self.rng.random() < self.stall:
            if all(cycle + 1 + k <= entry["deadline"] for k, entry in enumerate(self.queue)):
                return None
        entry = self.queue.pop(0)
        if entry["code"] == entry["order"].final:
            entry["order"].issued = True
        assert cycle <= entry["deadline"] or self.hold, (
            f"cycle {cycle}: engine model issued a result past its bound")
        return entry

    def push(self, cause, code, order, deadline):
        self.queue.append(dict(cause=cause, code=code, session=order.session, order=order, deadline=deadline))

    def step(self, cycle, engine_rst, trig_valid, trig_session, commit, abort):
        """Apply this cycle's decision, beats and trigger at the clock edge."""
        if engine_rst:
            self.clear()
            return None
        ready = self.ready(cycle, engine_rst)
        order = self.open
        if (commit or abort) and order is not None and not order.refused:
            order.decision = ("abort" if abort else "commit", cycle)
            order.decisions += 1
            self.open = None
        elif (commit or abort) and order is None:
            self.dropped += 1
        if order is not None and order.refused and cycle >= order.handshake + 2:
            self.open = None

        # Send one beat of the order on the line
        if self.flight:
            active = self.flight[0]
            if active.first is None and cycle >= max(active.handshake + 3, self.line_free):
                active.first = cycle
                if active.number in self.force:
                    active.forced = cycle
                    self.push(cycle, 8, active, cycle + FINAL_LIMIT)
            if active.first is not None:
                last = active.sent == active.beats - 1
                if active.decision and active.decision[0] == "abort" and cycle >= active.decision[1] + 1:
                    last = True
                active.sent += 1
                if self.forced and active.forced is None and self.rng.random() < self.forced / active.beats:
                    active.forced = cycle
                    self.push(cycle, self.rng.choice([8, 9, 10, 11, 12, 14]), active, cycle + FINAL_LIMIT)
                if last:
                    active.end = cycle
                    self.line_free = cycle + 1
                    self.flight.pop(0)
                    if active.decision is None or active.decision[1] > cycle - 1:
                        if active.forced is None:
                            active.forced = cycle - 1
                            self.push(cycle - 1, FORCED_UNDECIDED, active, cycle + FINAL_LIMIT)
        for active in list(self.awaiting):
            if active.end is not None and active.decision and cycle == max(active.end, active.decision[1]):
                committed = active.decision[0] == "commit" and active.forced is None
                active.final = COMMITTED if committed else ABORTED
                self.push(cycle + 1, active.final, active, cycle + FINAL_LIMIT)
                self.awaiting.remove(active)
        if self.noise and self.rng.random() < self.noise and self.orders:
            self.push(cycle, self.rng.choice([7, 15]), self.orders[-1], cycle + FINAL_LIMIT)

        # Take a trigger
        taken = None
        if trig_valid and ready:
            refused = self.plan.pop(self.count, None)
            if refused is None:
                refused = self.rng.random() < self.refuse
            low, high = self.beats
            taken = EngineOrder(self.count, cycle, trig_session, refused, self.rng.randint(low, high))
            self.count += 1
            self.orders.append(taken)
            self.open = taken
            if refused:
                taken.final = 2 + self.rng.randrange(5)
                self.push(cycle + 2, taken.final, taken, cycle + REFUSAL_LIMIT)
            else:
                self.flight.append(taken)
                self.awaiting.append(taken)
        self.queue.sort(key=lambda entry: (entry["cause"], entry["order"].number, entry["code"] < 8))
        return taken


class Strategy:
    """Triggers and decisions, each decision timed from its order's handshake."""

    def __init__(self, rng, sessions, templates, rate=0.3, late=0.05, both=0.03, extra=0.05, stray=0.002,
                 abort=0.2, commit_at=(0, 14)):
        self.rng = rng
        self.sessions = sessions
        self.templates = templates
        self.rate = rate
        self.late = late
        self.both = both
        self.extra = extra
        self.stray = stray
        self.abort = abort
        self.commit_at = commit_at
        self.valid = False
        self.session = 0
        self.template = 0
        self.decisions = {}
        self.script = []
        self.paused = False
        self.stopped = False

    def trigger(self, cycle):
        if not self.valid and not self.paused and not self.stopped:
            if self.script:
                if cycle >= self.script[0]["at"]:
                    self.valid = True
                    self.session = self.script[0].get("session", self.rng.randrange(self.sessions))
                    self.template = self.script[0].get("template", self.rng.randrange(self.templates))
            elif self.rate and self.rng.random() < self.rate:
                self.valid = True
                self.session = self.rng.randrange(self.sessions)
                self.template = self.rng.randrange(self.templates)
        return self.valid

    def decision(self, cycle):
        kind = self.decisions.pop(cycle, None)
        if kind is None and self.stray and self.rng.random() < self.stray:
            kind = self.rng.choice(["commit", "abort"])
        return kind

    def add(self, cycle, kind):
        have = self.decisions.get(cycle)
        if have is None or have == kind:
            self.decisions[cycle] = kind
        else:
            self.decisions[cycle] = "both" if "both" in (have, kind) or "commit" in (have, kind) else "abort"

    def handshake(self, cycle):
        """Plan the decisions of the order whose handshake is in this cycle."""
        self.valid = False
        if self.script:
            item = self.script.pop(0)
            for offset, kind in item.get("decisions", ()):
                self.add(cycle + offset, kind)
            return
        low, high = self.commit_at
        at = self.rng.randint(low, high)
        if self.rng.random() < self.late:
            at = self.rng.randint(30, 80)
        kind = "abort" if self.rng.random() < self.abort else "commit"
        if self.rng.random() < self.both:
            kind = "both"
        self.add(cycle + at, kind)
        if self.rng.random() < self.extra:
            self.add(cycle + at + self.rng.randint(0, 6), self.rng.choice(["commit", "abort"]))


class Config:
    """Live enable and kill bits from scripted windows, and random stretches of a disable or a kill.

    Outside the windows the kill bits of sessions other than the newest order's are random, so a
    kill of another session must never reach the order.
    """

    def __init__(self, rng, sessions, stop=0.0, length=(1, 40), noise=True):
        self.rng = rng
        self.sessions = sessions
        self.stop = stop
        self.length = length
        self.noise = noise
        self.windows = []
        self.until = -1
        self.bits = {}

    def add(self, first, last, enabled=1, kill=0, session_kill=0):
        """Apply the bits in cycles first to last."""
        bits = dict(cfg_enabled=enabled, cfg_kill=kill, cfg_session_kill=session_kill)
        self.windows.append((first, last, bits))

    def drive(self, cycle, session):
        rng = self.rng
        values = dict(cfg_enabled=1, cfg_kill=0, cfg_session_kill=0)
        if self.noise:
            values["cfg_session_kill"] = rng.getrandbits(self.sessions)
            if session is not None:
                values["cfg_session_kill"] &= ~(1 << session)

        # Start a random stretch, often on the newest order's session
        if self.stop and cycle > self.until and rng.random() < self.stop:
            low, high = self.length
            self.until = cycle + rng.randint(low, high) - 1
            kind = rng.choice(["disable", "kill", "both", "session", "session"])
            mask = 1 << (session if session is not None and rng.random() < 0.7 else rng.randrange(self.sessions))
            self.bits = dict(cfg_enabled=int(kind not in ("disable", "both")), cfg_kill=int(kind in ("kill", "both")),
                             cfg_session_kill=mask if kind in ("session", "both") else 0)
        windows = [bits for first, last, bits in self.windows if first <= cycle <= last]
        if cycle <= self.until:
            windows.append(self.bits)
        for bits in windows:
            values["cfg_enabled"] &= bits["cfg_enabled"]
            values["cfg_kill"] |= bits["cfg_kill"]
            values["cfg_session_kill"] |= bits["cfg_session_kill"]
        return values


class CheckStandIn:
    """Table, field and check outputs for the tracker, from a plan per tracked order.

    A plan gives the trigger-time result, a verdict code and values for each number of
    touching fields seen so far, and optionally the cycles of the order that carry a touching
    field or lose their verdict. Evaluation E(t) uses the version and plan of cycle t, and its
    verdict comes in cycle t + 6, so cycles 2 to 7 of an order carry the previous order's verdicts.
    """

    def __init__(self, rng, instruments, early_fail=0.1, verdict_pass=0.85, verdict_drop=0.1, touch=0.05,
                 mask=0.3, touch_until=40):
        self.rng = rng
        self.instruments = instruments
        self.early_fail = early_fail
        self.verdict_pass = verdict_pass
        self.verdict_drop = verdict_drop
        self.touch = touch
        self.mask = mask
        self.touch_until = touch_until
        self.version = rng.randrange(VERSION_MODULUS)
        self.evaluations = {}
        self.context = None
        self.newest = None
        self.script = []
        self.plans = []

    def plan(self, start):
        rng = self.rng
        plan = dict(start=start, instrument=rng.randrange(self.instruments), side=rng.getrandbits(1),
                    early_valid=True, early_fail=rng.random() < self.early_fail, early_code=rng.randint(1, 5),
                    codes={}, touches=0, touch_at=None, drop_at=None)
        if self.script:
            plan.update(self.script.pop(0))
        self.plans.append(plan)
        return plan

    def verdict_of(self, plan):
        """Return the code and values of the plan's current field version."""
        key = plan["touches"]
        if key not in plan["codes"]:
            passed = self.rng.random() < self.verdict_pass
            plan["codes"][key] = 0 if passed else self.rng.choice([1, 2, 6, 7, 8, 9, 10, 11])
        code = plan["codes"][key]
        values = plan.setdefault("values", {})
        if key not in values:
            values[key] = (self.rng.getrandbits(32), self.rng.getrandbits(64))
        return code, values[key]

    def drive(self, cycle, start, order_open, commit_flop):
        """Return this cycle's inputs from tables, fields and check."""
        rng = self.rng
        if start:
            self.newest = self.plan(cycle)
        newest = self.newest
        age = cycle - newest["start"] if newest else None
        values = {}

        # Context in cycle 2 and the trigger-time result in cycle 3
        values["ctx_valid"] = int(newest is not None and age == 2)
        values["ctx_instrument"] = newest["instrument"] if values["ctx_valid"] else rng.randrange(self.instruments)
        values["ctx_side"] = newest["side"] if values["ctx_valid"] else rng.getrandbits(1)
        values["early_valid"] = int(newest is not None and age == 3 and newest["early_valid"])
        if values["early_valid"]:
            values["early_fail"] = int(newest["early_fail"])
            values["early_code"] = newest["early_code"] if newest["early_fail"] else 0
        else:
            values["early_fail"] = rng.getrandbits(1)
            values["early_code"] = rng.randrange(16)

        # Touching fields from cycle 2 of the open order
        touch = 0
        if order_open and not start and age is not None and 2 <= age:
            if newest["touch_at"] is not None:
                touch = int(age in newest["touch_at"])
            elif age <= self.touch_until:
                chance = self.mask if commit_flop is not None else self.touch
                touch = int(rng.random() < chance)
        values["field_touch"] = touch

        # Evaluation of this cycle, verdict of cycle - 6
        if newest is not None and age >= 2:
            self.context = newest
        if self.context is not None:
            code, (quantity, notional) = self.verdict_of(self.context)
            self.evaluations[cycle] = (self.version, code, quantity, notional)
        verdict = self.evaluations.pop(cycle - 6, None)
        if newest is not None and newest["drop_at"] is not None:
            dropped = age in newest["drop_at"]
        else:
            dropped = rng.random() < self.verdict_drop
        values["verdict_valid"] = int(verdict is not None and not dropped)
        if verdict is not None:
            version, code, quantity, notional = verdict
            values.update(verdict_version=version, verdict_code=code, verdict_quantity=quantity,
                          verdict_notional=notional)
        else:
            values.update(verdict_version=rng.randrange(16), verdict_code=rng.randrange(16),
                          verdict_quantity=rng.getrandbits(32), verdict_notional=rng.getrandbits(64))
        values["version"] = self.version
        if touch:
            self.version = (self.version + 1) % VERSION_MODULUS
            newest["touches"] += 1
        return values

    def after_reset(self):
        self.newest = None
        self.context = None


class Env:
    """Drives coa_risk_track from engine, strategy and check models and compares with the model."""

    def __init__(self, dut, seed, engine=None, strategy=None, check=None, config=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = dut._log
        self.sessions = 1 << len(dut.s_trig_session)
        self.templates = 1 << len(dut.s_trig_template)
        self.instruments = 1 << len(dut.ctx_instrument)
        self.engine = engine or Engine(random.Random(seed + 1))
        self.strategy = strategy or Strategy(random.Random(seed + 2), self.sessions, self.templates)
        self.check = check or CheckStandIn(random.Random(seed + 3), self.instruments)
        self.config = config or Config(random.Random(seed + 4), self.sessions)
        self.model = TrackModel()
        self.cycle = 0
        self.resets = set()
        self.engine_resets = set()
        self.history = []
        self.settling = False
        self.pause_after_reset = True
        self.counts = dict(orders=0, refusals=0, commits=0, aborts=0, masked=0, undos=0, decision_drops=0,
                           result_drops=0, mismatches=0, drain_aborts=0, verdicts=0, true_matches=0,
                           gate_resets=0, engine_resets=0)
        self.forwards = {}

    async def start(self, cycles=4):
        dut = self.dut
        start_in_reset(dut)
        for name in INPUTS:
            getattr(dut, name).value = 0
        dut.rst.value = 1
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        self.model.step(dict({name: 0 for name in INPUTS}, rst=1))
        self.model.cycle = 0

    def reset_gate(self, at, length):
        self.resets.update(range(at, at + length))

    def reset_engine(self, at, length):
        self.engine_resets.update(range(at, at + length))

    def inputs(self):
        """Choose every input of this cycle."""
        cycle = self.cycle
        engine = self.engine
        rst = int(cycle in self.resets)
        engine_rst = int(cycle in self.engine_resets)
        values = dict(rst=rst, engine_rst=engine_rst)
        values["s_trig_ready"] = engine.ready(cycle, engine_rst)
        values["s_trig_valid"] = int(self.strategy.trigger(cycle))
        values["s_trig_session"] = self.strategy.session
        values["s_trig_template"] = self.strategy.template
        if values["s_trig_valid"] and values["s_trig_ready"]:
            self.strategy.handshake(cycle)
        kind = self.strategy.decision(cycle)
        values["s_decision_commit"] = int(kind in ("commit", "both"))
        values["s_decision_abort"] = int(kind in ("abort", "both"))
        result = None if engine_rst else engine.result(cycle)
        values["s_result_valid"] = int(result is not None)
        values["s_result_code"] = result["code"] if result else self.rng.randrange(16)
        values["s_result_session"] = result["session"] if result else self.rng.randrange(self.sessions)
        newest = self.model.newest
        values.update(self.config.drive(cycle, newest.session if newest is not None else None))
        start, order_open = self.model.peek(values)
        values.update(self.check.drive(cycle, start, order_open, self.model.commit_flop()))
        return values, result

    def compare(self, expect, got):
        cycle = self.cycle
        for name in STROBES:
            assert got[name] == expect[name], (
                f"cycle {cycle}: {name} is {got[name]}, expected {expect[name]}")
        for valid, fields in FIELDS.items():
            assert got[valid] == expect[valid], f"cycle {cycle}: {valid} is {got[valid]}, expected {expect[valid]}"
            if expect[valid]:
                for name in fields:
                    assert got[name] == expect[name], (
                        f"cycle {cycle}: {name} is {got[name]:#x}, expected {expect[name]:#x}")

    def sample(self):
        dut = self.dut
        got = {name: int(getattr(dut, name).value) for name in STROBES}
        for valid, fields in FIELDS.items():
            got[valid] = int(getattr(dut, valid).value)
            if got[valid]:
                for name in fields:
                    got[name] = int(getattr(dut, name).value)
        return got

    def account(self, values, expect, result, flop):
        """Count what happened and check it against the true orders of the engine."""
        counts = self.counts
        model = self.model
        drain = expect["m_decision_abort"] and expect["draining"]
        tracked_abort = expect["m_decision_abort"] and not expect["draining"]
        counts["commits"] += expect["m_decision_commit"]
        counts["aborts"] += tracked_abort
        counts["drain_aborts"] += drain
        counts["decision_drops"] += expect["event_decision_drop"]
        counts["result_drops"] += expect["event_result_drop"]
        counts["mismatches"] += expect["event_mismatch"]
        counts["undos"] += expect["m_undo_valid"]
        counts["verdicts"] += expect["m_verdict_valid"]
        counts["orders"] += expect["order_start"]
        if flop is not None and values["field_touch"] and not values["rst"] and not values["engine_rst"]:
            counts["masked"] += 1

        # A final result of a trusted order goes to that order's own record
        if result is not None and (result["code"] in (COMMITTED, ABORTED) or 2 <= result["code"] <= 6):
            order = result["order"]
            counts["refusals"] += 2 <= result["code"] <= 6
            if not order.untrusted and not values["rst"]:
                matched = model.matched
                assert matched is not None, f"cycle {self.cycle}: result of order {order.number} dropped"
                assert matched.start == order.handshake, (
                    f"cycle {self.cycle}: result of order {order.number} (cycle {order.handshake}) matched "
                    f"to the record of cycle {matched.start}")
                assert not expect["event_mismatch"], f"cycle {self.cycle}: mismatch on a trusted order"
                counts["true_matches"] += 1

        # A tracked decision lands on the engine order it was made for
        if expect["m_decision_commit"] or tracked_abort:
            order = self.engine.open
            tracked = model.newest
            assert order is not None and not order.refused, f"cycle {self.cycle}: decision with no open order"
            assert tracked.start == order.handshake, (
                f"cycle {self.cycle}: decision of the order of cycle {tracked.start} lands on order "
                f"{order.number} of cycle {order.handshake}")
            if expect["m_decision_commit"]:
                assert tracked.strategy is not None and tracked.strategy[0] == "commit", (
                    f"cycle {self.cycle}: commit forwarded for an order the strategy did not commit")
            self.forwards[order.handshake] = self.forwards.get(order.handshake, 0) + 1

    def after_resets(self, values):
        engine = self.engine
        if values["rst"]:
            for order in engine.orders[-8:]:
                order.untrusted |= not order.issued
            self.check.after_reset()
            self.strategy.decisions = {}
            if self.pause_after_reset:
                self.strategy.paused = True
            self.settling = True
            if self.cycle + 1 not in self.resets:
                self.counts["gate_resets"] += 1
        if values["engine_rst"]:
            self.strategy.decisions = {}
            if self.cycle + 1 not in self.engine_resets:
                self.counts["engine_resets"] += 1

        # Trust the matching again once every order from before the gate reset has its result
        if self.settling:
            if not values["rst"] and engine.open is None and not engine.flight and not engine.queue:
                self.settling = False
                self.strategy.paused = False

    async def run(self, cycles):
        dut = self.dut
        for _ in range(cycles):
            await Timer(1, unit="ns")
            values, result = self.inputs()
            for name, value in values.items():
                getattr(dut, name).value = value
            flop = self.model.commit_flop()
            await ReadOnly()
            got = self.sample()
            expect = self.model.step(values)
            self.compare(expect, got)
            self.account(values, expect, result, flop)
            taken = self.engine.step(self.cycle, values["engine_rst"], values["s_trig_valid"],
                                     values["s_trig_session"], got["m_decision_commit"], got["m_decision_abort"])
            if taken is not None and (self.settling or values["rst"]):
                taken.untrusted = True
            self.after_resets(values)
            self.history.append((values, got))
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.cycle % 2000 == 0:
                self.log.info("cycle %d: %s", self.cycle, self.summary())

    def summary(self):
        return ", ".join(f"{name} {value}" for name, value in self.counts.items()) + \
            f", stopped commits {self.model.stops}, most records {self.model.max_records}"

    async def run_until_quiet(self, limit=3000):
        """Run until the engine has no order in flight, no result waits and no decision is planned."""
        engine = self.engine
        self.strategy.stopped = not self.strategy.script
        for _ in range(limit):
            await self.run(1)
            busy = (engine.open is not None or engine.flight or engine.queue or self.strategy.valid
                    or self.strategy.script or any(at >= self.cycle for at in self.strategy.decisions))
            if not busy and self.model.registered == QUIET:
                await self.run(2)
                self.strategy.stopped = False
                return
        opened = engine.open
        raise AssertionError(
            f"testbench did not go quiet by cycle {self.cycle}: open order "
            f"{(opened.number, opened.handshake, opened.refused) if opened else None}, "
            f"{len(engine.flight)} in flight, {len(engine.queue)} results queued, trigger {self.strategy.valid}, "
            f"decisions planned {sorted(at for at in self.strategy.decisions if at >= self.cycle)}")

    def check_decided(self):
        """Every trusted accepted order took exactly one decision, and every refused one none."""
        checked = 0
        for order in self.engine.orders:
            if order.untrusted:
                continue
            forwarded = self.forwards.get(order.handshake, 0)
            if order.refused:
                assert forwarded == 0, f"refused order {order.number} got {forwarded} decisions"
            elif order.final is not None:
                assert forwarded == 1 and order.decisions == 1, (
                    f"order {order.number} got {forwarded} forwarded and {order.decisions} taken decisions")
            checked += 1
        return checked
