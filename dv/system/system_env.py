# System testbench environment: the risk gate in front of the Coari-TOE

import bisect
import logging
import os
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import gate_model as g  # noqa: E402
from tb import model as m  # noqa: E402
from tb.env import ABORT, BOTH, COMMIT, Field, TopEnv  # noqa: E402
from tb.pcap import ALLOWED_WARNINGS  # noqa: E402


@dataclass
class RawAccess:
    """One AXI4-Lite transfer driven by hand from a chosen cycle, outside cocotbext-axi."""

    prefix: str
    kind: str
    address: int
    data: int = 0
    start: int = None
    address_cycle: int = None
    data_cycle: int = None
    response_cycle: int = None
    response: int = None
    read_data: int = None
    done: object = None


@dataclass
class ResetWindow:
    """Cycles of one reset: the first cycle with the reset high and the first cycle after it."""

    which: str
    first: int
    end: int = None

    def covers(self, cycle):
        return self.first <= cycle and (self.end is None or cycle < self.end)


class SystemEnv(TopEnv):
    """TopEnv around coa_risk_system: the engine environment plus the gate's port, reset and model.

    The strategy drives the trigger, fields and decisions as in TopEnv, the decisions now going to
    the gate. The engine-side checks (frames, results, peer, tshark) use the decisions the engine
    took, recorded from the wrapper's seen_decision_* ports. The gate is checked against GateModel.
    """

    def __init__(self, dut, seed=1, **kwargs):
        super().__init__(dut, seed=seed, reset_name="rst_engine", **kwargs)
        self.instrument_width = int(os.environ.get("COA_INSTRUMENT_WIDTH", "8" if self.session_width == 6 else "4"))
        self.instruments = 1 << self.instrument_width
        self.gate_reset_port = dut.rst_gate
        self.gaxil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_gaxil"), dut.clk, dut.rst_gate)
        self.gaxil.write_if.log.setLevel(logging.WARNING)
        self.gaxil.read_if.log.setLevel(logging.WARNING)
        self.gate = g.GateModel(self.build.sessions, self.build.templates, self.instruments)
        self._gate_rst = 1
        self._gate_request = None
        self._gate_until = None
        self.last_cycle_actions = []
        self._gate_rst_seen = 1
        self._engine_rst_seen = 1
        self.forwarded = []
        self.verdicts = []
        self.raw_fields = []
        self.override_decisions = []
        self.overrides = {}
        self.actions = {}
        self.resets = []
        self.first_cycle_actions = {"gate": [], "engine": []}
        self.ready_log = {}
        self.record_ready = False
        self.lost_orders = []
        self.engine_drops = []
        self._assigned = 0
        self.activity = 0
        self.line_log = []
        self.measure_line = False
        self.irq_high = []
        self.irq_enabled = False
        self.counters_from = 0
        self.settled_from = 0
        self.samplers.append(self._sample_gate)

    # Clock, resets and the gate sampler

    async def start(self, reset_cycles=8):
        self.gate_reset_port.value = 1
        await super().start(reset_cycles)

    async def reset(self, cycles=8, engine=True, gate=True):
        """Hold the chosen resets for cycles, release them together and wait two cycles."""
        if engine:
            self._rst = 1
        if gate:
            self._gate_rst = 1
        await self.cycles(cycles)
        self._rst = 0
        self._gate_rst = 0
        await self.cycles(2)

    def _sample_gate(self, cycle):
        dut = self.dut
        engine_reset = bool(self._rst)

        # Time the gate's reset here, so that its first and last cycles are known exactly
        if self._gate_request is not None:
            self._gate_rst = 1
            self._gate_until = cycle + self._gate_request
            self._gate_request = None
        if self._gate_until is not None and cycle >= self._gate_until:
            self._gate_rst = 0
            self._gate_until = None
        gate_reset = bool(self._gate_rst)
        self.gate_reset_port.value = int(gate_reset)
        if gate_reset and self._gate_until == cycle + 1:
            actions, self.last_cycle_actions = self.last_cycle_actions, []
            for action in actions:
                action(cycle)

        # Note reset edges and run the first-cycle actions
        for which, now, before in (("engine", engine_reset, self._engine_rst_seen),
                                   ("gate", gate_reset, self._gate_rst_seen)):
            if now and not before:
                self.resets.append(ResetWindow(which, cycle))
            if before and not now:
                window = self._open_reset(which)
                if window is not None:
                    window.end = cycle
                actions, self.first_cycle_actions[which] = self.first_cycle_actions[which], []
                for action in actions:
                    action(cycle)
        self._engine_rst_seen = engine_reset
        self._gate_rst_seen = gate_reset

        # Run the actions timed for this cycle
        for action in self.actions.pop(cycle, []):
            action(cycle)

        # Present the fields the newest order has after its decision, on a free port
        handshakes = self.strategy.handshakes
        newest = handshakes[-1] if handshakes else None
        later = getattr(newest, "later_fields", None)
        if later and newest.t0 < cycle and not engine_reset:
            due = [item for item in later if newest.t0 + item[0] <= cycle]
            port_free = not (self.field_log and self.field_log[-1][0] == cycle)
            if due and port_free:
                later.remove(due[0])
                self.strobe_now(cycle, field=due[0][1:])

        # Drive the strobes chosen for this cycle over the strategy's
        strobes = self.overrides.pop(cycle, None)
        if strobes is not None:
            self.strobe_now(cycle, **strobes)

        # Record the decision the engine took in the previous cycle and this cycle's verdict
        commit = int(dut.seen_decision_commit.value)
        abort = int(dut.seen_decision_abort.value)
        if (commit or abort) and cycle > 2:
            self.forwarded.append((cycle - 1, ABORT if abort else COMMIT))
            self.activity = cycle
        if int(dut.m_verdict_valid.value):
            self.verdicts.append((cycle, int(dut.m_verdict_code.value), int(dut.m_verdict_session.value),
                                  int(dut.m_verdict_template.value)))
            self.activity = cycle
        if self.record_ready:
            self.ready_log[cycle] = int(dut.s_trig_ready.value)
        if int(dut.gate_irq.value):
            self.irq_high.append(cycle)
        if self.measure_line and self.mac.tready and not engine_reset:
            self.line_log.append((cycle, int(dut.m_axis_tx_tvalid.value)))

    def _open_reset(self, which):
        for window in reversed(self.resets):
            if window.which == which and window.end is None:
                return window
        return None

    def in_reset(self, which, cycle):
        return any(w.which == which and w.covers(cycle) for w in self.resets)

    def _quiet(self):
        # Keep every cycle while the gate may still forward, decide or count
        if self.record_ready or self.measure_line:
            return False
        newest = self.strategy.handshakes[-1] if self.strategy.handshakes else None
        if self._gate_rst or self._gate_request is not None or self.overrides or self.actions \
                or any(self.first_cycle_actions.values()) or getattr(newest, "later_fields", None):
            return False
        if any(o.final is None for o in self.orders):
            return False
        if self.cycle - self.activity < 32 or (self.handshake_log and self.cycle - self.handshake_log[-1][0] < 32):
            return False
        return super()._quiet()

    def _result(self, result):
        self.activity = self.loop_cycle
        super()._result(result)

    async def gate_reset(self, cycles=8):
        """Hold the gate's reset for cycles; returns its ResetWindow once the first cycle after it has passed."""
        self._gate_request = cycles
        self.wake.set()
        count = len([w for w in self.resets if w.which == "gate"])
        await self.wait_for(lambda: len([w for w in self.resets if w.which == "gate" and w.end is not None]) > count,
                            cycles + 100, "the end of the gate reset")
        await self.cycles(1)
        return [w for w in self.resets if w.which == "gate"][-1]

    def at_last_reset_cycle(self, action):
        """Run action(cycle) in the last cycle of the next gate reset that gate_reset() times."""
        self.last_cycle_actions.append(action)

    async def engine_reset(self, cycles=8):
        """Hold the engine's reset for cycles, then forget the orders it ended without a result."""
        self._rst = 1
        await self.cycles(cycles)
        self._rst = 0
        await self.cycles(2)
        window = [w for w in self.resets if w.which == "engine"][-1]
        lost = [o for o in self.orders if o.final is None and o.t0 < window.first]
        for order in lost:
            order.lost = True
            order.checked = True
            self.orders.remove(order)
            if order in self.strategy.handshakes:
                self.strategy.handshakes.remove(order)
            if order in self.awaiting_frame:
                self.awaiting_frame.remove(order)
            if self.strategy.open is order:
                self.strategy.open = None
        self.lost_orders += lost
        self.log(f"engine reset in cycles {window.first} to {window.end - 1}: {len(lost)} orders ended without"
                 f" a result")
        return lost

    def at_first_cycle(self, which, action):
        """Run action(cycle) in the first cycle after the next end of the engine's or the gate's reset."""
        self.first_cycle_actions[which].append(action)

    def at_cycle(self, cycle, action):
        """Run action(cycle) in the cycle loop in an exact cycle."""
        self.actions.setdefault(cycle, []).append(action)
        self.wake.set()

    def override(self, cycle, field=None, decision=None):
        """Present a field (offset, data) and/or a decision in one cycle, also during the engine's reset."""
        self.overrides[cycle] = dict(field=field, decision=decision)
        self.wake.set()

    def strobe_now(self, cycle, field=None, decision=None):
        """Drive a field and/or a decision in this cycle over the strategy; call from the loop only."""
        dut = self.dut
        if field is not None:
            dut.s_field_valid.value = 1
            dut.s_field_offset.value = field[0]
            dut.s_field_data.value = field[1]
            self.raw_fields.append((cycle, field[0], field[1]))
            self.field_log.append((cycle, field[0], field[1]))
        if decision is not None:
            dut.s_decision_commit.value = int(decision in (COMMIT, BOTH))
            dut.s_decision_abort.value = int(decision in (ABORT, BOTH))
            self.override_decisions.append((cycle, COMMIT if decision == COMMIT else ABORT))

    def raw_field(self, cycle, offset, data):
        """Present a late field at an absolute cycle, whatever order is open."""
        self.raw_fields.append((cycle, offset, data))
        self.strategy.raw(cycle, field=(offset, data))

    # Hand-driven AXI4-Lite transfers

    def raw_access(self, prefix, kind, address, data=0):
        """Drive an AXI4-Lite transfer from this cycle on; call from an action in the cycle loop.

        The transfer bypasses cocotbext-axi, whose master for that port must be idle. Its response is
        taken from the master's own B or R sink.
        """
        access = RawAccess(prefix=prefix, kind=kind, address=address, data=data, start=self.loop_cycle,
                           done=cocotb.triggers.Event())
        dut = self.dut
        if kind == "write":
            getattr(dut, f"{prefix}_awaddr").value = address
            getattr(dut, f"{prefix}_wdata").value = data
            getattr(dut, f"{prefix}_wstrb").value = 0xF
            getattr(dut, f"{prefix}_awvalid").value = 1
            getattr(dut, f"{prefix}_wvalid").value = 1
        else:
            getattr(dut, f"{prefix}_araddr").value = address
            getattr(dut, f"{prefix}_arvalid").value = 1
        cocotb.start_soon(self._raw_run(access))
        return access

    async def _raw_run(self, access):
        dut = self.dut
        prefix = access.prefix
        master = self.axil if prefix == "s_axil" else self.gaxil
        channels = ("aw", "w") if access.kind == "write" else ("ar",)
        pending = set(channels)
        while pending:
            await RisingEdge(dut.clk)
            cycle = self.cycle
            taken = [c for c in pending if int(getattr(dut, f"{prefix}_{c}valid").value)
                     and int(getattr(dut, f"{prefix}_{c}ready").value)]
            if not taken:
                continue
            await FallingEdge(dut.clk)
            for channel in taken:
                pending.discard(channel)
                getattr(dut, f"{prefix}_{channel}valid").value = 0
                if channel in ("aw", "ar"):
                    access.address_cycle = cycle
                else:
                    access.data_cycle = cycle
        if access.kind == "write":
            response = await master.write_if.b_channel.recv()
            access.response = int(response.bresp)
        else:
            response = await master.read_if.r_channel.recv()
            access.response = int(response.rresp)
            access.read_data = int(response.rdata)
        access.response_cycle = self.cycle
        access.done.set()

    # Gate registers

    async def gwrite(self, address, value, expect=AxiResp.OKAY):
        if address == g.REG_IRQ_ENABLE and value:
            self.irq_enabled = True
        response = await self.gaxil.write(address, (value & g.MASK32).to_bytes(4, "little"))
        if expect is not None and response.resp != expect:
            raise AssertionError(f"gate write {address:#07x} answered {response.resp}, expected {expect}")
        return response.resp

    async def gread(self, address, expect=AxiResp.OKAY):
        response = await self.gaxil.read(address, 4)
        if expect is not None and response.resp != expect:
            raise AssertionError(f"gate read {address:#07x} answered {response.resp}, expected {expect}")
        return int.from_bytes(response.data, "little")

    async def gwrite64(self, address, value):
        value &= (1 << 64) - 1
        await self.gwrite(address, value & g.MASK32)
        await self.gwrite(address + 4, value >> 32)

    async def gread64(self, address, signed=True):
        low = await self.gread(address)
        high = await self.gread(address + 4)
        value = high << 32 | low
        if signed and value >> 63:
            value -= 1 << 64
        return value

    async def set_control(self, enable=None, kill=None):
        value = int(self.gate.enable if enable is None else enable)
        value |= int(self.gate.kill if kill is None else kill) << 1
        await self.gwrite(g.REG_CONTROL, value)
        self.gate.set_control(self.cycle, enable=enable, kill=kill)

    async def set_session_kill(self, sessions):
        bits = sum(1 << s for s in sessions)
        await self.gwrite(g.REG_SESSION_KILL_LO, bits & g.MASK32)
        if self.build.sessions > 32:
            await self.gwrite(g.REG_SESSION_KILL_HI, bits >> 32)
        self.gate.set_control(self.cycle, session_kill=sessions)

    async def set_descriptor(self, session, template, descriptor):
        """Write a descriptor, words first, and keep the model's copy."""
        base = g.desc_address(session, template)
        await self.gwrite(base + 4, descriptor.price_word)
        await self.gwrite(base + 8, descriptor.quantity_word)
        await self.gwrite(base, descriptor.control_word())
        self.gate.descriptors[(session, template)] = descriptor

    async def set_descriptor_valid(self, session, template, valid):
        descriptor = self.gate.descriptor(session, template)
        descriptor.valid = valid
        await self.gwrite(g.desc_address(session, template), descriptor.control_word())

    async def set_instrument(self, index, instrument):
        base = g.instr_address(index)
        await self.gwrite(base + 0x04, instrument.max_quantity)
        await self.gwrite(base + 0x08, instrument.price_low)
        await self.gwrite(base + 0x0C, instrument.price_high)
        await self.gwrite64(base + 0x10, instrument.max_notional)
        await self.gwrite(base + 0x18, instrument.buy_limit)
        await self.gwrite(base + 0x1C, instrument.sell_limit)
        await self.gwrite(base, int(instrument.enable))
        self.gate.instruments[index] = instrument

    async def set_instrument_enable(self, index, enable):
        self.gate.instrument(index).enable = enable
        await self.gwrite(g.instr_address(index), int(enable))

    async def set_session_limits(self, session, limits):
        base = g.session_address(session)
        await self.gwrite64(base, limits.credit)
        await self.gwrite(base + 0x08, limits.rate)
        await self.gwrite(base + 0x0C, limits.burst)
        self.gate.limits[session] = limits

    async def set_rate(self, session, rate):
        self.gate.session_limits(session).rate = rate
        await self.gwrite(g.session_address(session) + 0x08, rate)

    async def gate_status(self):
        return await self.gread(g.REG_STATUS)

    async def wait_settled(self, timeout=20000):
        """Poll STATUS until SETTLED; returns (cycle of the first read that saw it, cycle of the last that did not)."""
        start = self.cycle
        last_unsettled = None
        while True:
            before = self.cycle
            status = await self.gate_status()
            if status & g.STATUS_SETTLED:
                return before, last_unsettled
            last_unsettled = self.cycle
            if self.cycle - start > timeout:
                raise AssertionError(f"gate not SETTLED after {timeout} cycles (STATUS {status:#x})")

    async def enable_gate(self, timeout=20000):
        """Wait for SETTLED and set the enable."""
        await self.wait_settled(timeout)
        await self.set_control(enable=True)

    # Engine-side checks with the decisions the engine took

    def engine_decision(self, order):
        """The decision (kind, cycle) the engine took for an accepted order, or None."""
        return getattr(order, "engine_side", None)

    def assign_engine_decisions(self):
        """Give each accepted order the first decision the engine saw while it was open.

        Accepted orders are open one at a time, from the handshake to the decision. A decision with
        no open order is dropped by the engine, and so is one in a cycle of the engine's reset.
        Returns the dropped ones.
        """
        orders = sorted(self.strategy.handshakes + self.lost_orders, key=lambda o: o.t0)
        starts = [o.t0 for o in orders]
        for cycle, kind in self.forwarded[self._assigned:]:
            index = bisect.bisect_right(starts, cycle) - 1
            target = orders[index] if index >= 0 else None
            if target is None or target.refused or getattr(target, "engine_side", None) is not None \
                    or self.in_reset("engine", cycle):
                self.engine_drops.append((cycle, kind))
                continue
            target.engine_side = (kind, cycle)
        self._assigned = len(self.forwarded)
        return self.engine_drops

    def check_order(self, order, check_timing=True):
        """Check an order on the engine side, with the decision the engine took and every raw field."""
        for cycle, offset, data in self.raw_fields:
            if offset is None or cycle < order.t0:
                continue
            later = [o for o in self.strategy.handshakes if order.t0 < o.t0 <= cycle]
            if later or any(f.presented == cycle for f in order.fields):
                continue
            order.fields.append(Field(offset, data, presented=cycle))
        self.assign_engine_decisions()
        saved = (order.decision, order.decided)
        engine_side = self.engine_decision(order)
        if engine_side is not None:
            order.decision, order.decided = engine_side
        else:
            order.decision, order.decided = None, None
        try:
            return super().check_order(order, check_timing)
        finally:
            order.decision, order.decided = saved

    # Gate expectation

    def strategy_decisions(self):
        """Every decision strobe on the strategy port, (cycle, kind), in cycle order."""
        decisions = [(c, COMMIT if d == COMMIT else ABORT) for c, d in self.decision_log]
        decisions += [d for d in self.override_decisions if d[0] not in {c for c, _ in decisions}]
        return sorted(decisions)

    def gate_handshakes(self):
        """Handshakes the gate tracks: (cycle, OrderRequest), outside the resets."""
        orders = sorted(self.strategy.handshakes + self.lost_orders, key=lambda o: o.t0)
        return [o for o in orders if not self.in_reset("gate", o.t0) and not self.in_reset("engine", o.t0)]

    def expect_gate(self, orders=None):
        """Run the gate model over handshaken orders not modelled before; returns their GateOrders.

        Call when the orders have their results and before the configuration changes, because the
        model uses the configuration as it stands.
        """
        tracked = self.gate_handshakes()
        chosen = None if orders is None else {id(o) for o in orders}
        decisions = self.strategy_decisions()
        fields = sorted(self.field_log)
        out = []
        for index, order in enumerate(tracked):
            if getattr(order, "gate", None) is not None or (chosen is not None and id(order) not in chosen):
                continue
            following = tracked[index + 1].t0 if index + 1 < len(tracked) else None
            expected = g.GateOrder(t0=order.t0, session=order.session, template=order.template,
                                   refused=order.refused)
            order.gate = expected
            window = [d for d in decisions if d[0] >= order.t0 and (following is None or d[0] < following)]
            order_fields = [f for f in fields if f[0] >= order.t0 and (following is None or f[0] < following)]
            if expected.refused:
                used = [d for d in window if d[0] <= order.t0 + 2]
                expected.decision_strobes = used[:1]
                if any(d[0] == order.t0 + 3 for d in window):
                    expected.notes.append("strategy decision in cycle 3 of a refused order")
                out.append(expected)
                continue
            decision = window[0] if window else None
            settled = self.settled_from is not None and order.t0 + 1 >= self.settled_from
            self.gate.decide(expected, settled, None if decision is None else (decision[1], decision[0]),
                             order_fields)
            # A strategy decision in the cycle of a trigger-time abort still applies to the order
            if expected.trigger_time and decision is not None and decision[0] >= order.t0 + g.FIRST_DECISION:
                if decision[0] == order.t0 + g.FIRST_DECISION:
                    expected.notes.append("strategy decision in the cycle of the forwarded abort")
                else:
                    decision = None
            expected.decision_strobes = [] if decision is None else [decision]

            # Orders that a reset ends before their decision get none
            for window_reset in self.resets:
                if order.t0 < window_reset.first <= expected.cycle:
                    expected.notes.append(f"{window_reset.which} reset in cycle {window_reset.first}")
                    expected.cut = window_reset.which
                    if expected.forwarded_commit:
                        self.gate.updates = [u for u in self.gate.updates
                                             if not (u.kind == "add" and u.cycle == expected.cycle + 1)]
                        expected.forwarded_commit = False
                    expected.kind = expected.cycle = None
                    break
            if expected.kind is not None:
                self.gate.count_verdict(expected.code)

            # Undo a forwarded commit that did not end COMMITTED
            final = order.final
            if expected.forwarded_commit and final is not None and final.code != m.COMMITTED:
                busy = {o.t0 + 1 for o in tracked}
                busy |= {u.cycle for u in self.gate.updates if u.kind == "add"}
                busy |= {u.cycle for u in self.gate.updates if u.kind == "undo"}
                cycle = final.cycle + 1
                while cycle in busy:
                    cycle += 1
                self.gate.undo(expected, cycle)
            out.append(expected)
        return out

    def compare_gate(self, orders):
        """Compare forwarded decisions and verdicts with the model for handshaken orders; returns faults."""
        faults = []
        verdicts = {v[0]: v for v in self.verdicts}
        used_verdicts = set()
        forwarded = {}
        for cycle, kind in self.forwarded:
            forwarded.setdefault(cycle, kind)
        for order in orders:
            expected = getattr(order, "gate", None)
            if expected is None:
                continue
            name = f"order {order.session}/{order.template} t0 {order.t0}"
            for note in expected.notes:
                self.log(f"{name}: model note: {note}")
            if expected.refused or getattr(expected, "cut", None):
                continue
            if expected.kind is None:
                faults.append(f"{name}: the model has no decision ({expected.notes})")
                continue
            seen = self.engine_decision(order)
            want = (expected.kind, expected.cycle)
            if seen is None or (seen[0], seen[1]) != want:
                relative = None if seen is None else (seen[0], seen[1] - order.t0)
                faults.append(f"{name}: forwarded decision {relative}, expected {expected.kind} in cycle"
                              f" {expected.cycle - order.t0} ({g.VERDICT_NAMES[expected.code]})")
            verdict = verdicts.get(expected.verdict_cycle)
            want_verdict = (expected.verdict_cycle, expected.code, order.session, order.template)
            if verdict != want_verdict:
                near = [v for c, v in sorted(verdicts.items()) if abs(c - expected.verdict_cycle) < 40
                        and c not in used_verdicts and v[2:] == want_verdict[2:]]
                shown = [(v[0] - order.t0, g.VERDICT_NAMES[v[1]] if v[1] < g.VERDICT_CODES else v[1]) for v in near[:2]]
                faults.append(f"{name}: verdict {shown or 'missing'}, expected {g.VERDICT_NAMES[expected.code]} in"
                              f" cycle {expected.verdict_cycle - order.t0}")
            else:
                used_verdicts.add(verdict[0])
        return faults

    def unexpected_verdicts(self, since=0):
        """Verdicts that no modelled order expects, from cycle since on."""
        expected = {o.gate.verdict_cycle for o in self.strategy.handshakes + self.lost_orders
                    if getattr(o, "gate", None) is not None and o.gate.kind is not None}
        return [f"unexpected verdict {g.VERDICT_NAMES[v[1]] if v[1] < g.VERDICT_CODES else v[1]} for"
                f" {v[2]}/{v[3]} in cycle {v[0]}" for v in self.verdicts if v[0] >= since and v[0] not in expected]

    def expected_counters(self, since):
        """Counter values the model expects for events from cycle since (the last gate reset's end) on."""
        counters = {address: 0 for address in g.COUNTER_NAMES}
        verdicts = [0] * g.VERDICT_CODES
        tracked = [o for o in self.gate_handshakes() if o.t0 >= since]
        counters[g.REG_TRIGGERS] = len(tracked)
        notes = []
        for order in tracked:
            expected = getattr(order, "gate", None)
            if expected is None:
                notes.append(f"order t0 {order.t0} not modelled")
                continue
            if expected.kind is not None:
                verdicts[expected.code] += 1
            notes += expected.notes
        counters[g.REG_UNDOS] = sum(1 for u in self.gate.updates if u.kind == "undo" and u.cycle >= since)

        # Results by code, and final results with no record
        for result in self.results:
            if result.cycle < since or self.in_reset("gate", result.cycle):
                continue
            if result.code == m.COMMITTED:
                counters[g.REG_RESULT_COMMITTED] += 1
            elif result.code == m.ABORTED:
                counters[g.REG_RESULT_ABORTED] += 1
            elif result.code in g.ENGINE_REFUSALS:
                counters[g.REG_RESULT_REFUSED] += 1
            elif result.code in g.ENGINE_FORCED:
                counters[g.REG_RESULT_FORCED] += 1
            else:
                counters[g.REG_RESULT_OTHER] += 1

        # Final results that the tracker drops, and the events they set
        counters[g.REG_RESULT_DROPS] = sum(1 for match in self.tracker_matches(since) if match.dropped)

        # Strategy decisions with no open order
        applied = set()
        for order in tracked:
            expected = getattr(order, "gate", None)
            for strobe in getattr(expected, "decision_strobes", []):
                applied.add(strobe[0])
        counters[g.REG_DECISION_DROPS] = sum(1 for c, _ in self.strategy_decisions()
                                             if c >= since and c not in applied)
        return counters, verdicts, notes

    def tracker_matches(self, since):
        """Follow the gate's tracker over every tracked order and result; returns the matches from cycle since on."""
        orders = []
        for order in self.gate_handshakes():
            expected = getattr(order, "gate", None)
            forward = None if expected is None or expected.kind is None else expected.cycle
            commit = expected is not None and expected.forwarded_commit
            orders.append((order, order.t0, order.session, order.refused, forward, commit))
        results = [(r.cycle, r.code, r.session) for r in self.results if not self.in_reset("gate", r.cycle)]
        resets = [(w.first, w.end if w.end is not None else self.cycle + 1) for w in self.resets]
        return [match for match in g.match_results(orders, results, resets) if match.cycle >= since]

    def expected_events(self, since):
        """RESULT_DROP and MISMATCH as the tracker sets them from cycle since on, with a note per odd match."""
        events = 0
        notes = []
        owners = {r.cycle: self._result_owner(r) for r in self.results if r.cycle >= since}
        for match in self.tracker_matches(since):
            if match.dropped:
                events |= g.EVENT_RESULT_DROP
            if match.mismatch:
                events |= g.EVENT_MISMATCH
            owner = owners.get(match.cycle)
            if match.key is not owner or match.mismatch:
                what = "dropped" if match.key is None else f"matched to the record of t0 {match.key.t0}"
                notes.append(f"result code {match.code} in cycle {match.cycle} of order t0"
                             f" {None if owner is None else owner.t0} {what}{', MISMATCH' if match.mismatch else ''}")
        return events, notes

    def _result_owner(self, result):
        for order in self.strategy.handshakes:
            if any(r is result for r in order.results):
                return order
        return None

    async def check_gate_registers(self, since, instruments=(), sessions=()):
        """Read the counters, verdict counts, exposures and used notional and compare with the model."""
        faults = []
        counters, verdicts, notes = self.expected_counters(since)
        for note in sorted(set(notes)):
            self.log(f"model note: {note}")
        for code in range(g.VERDICT_CODES):
            value = await self.gread(g.REG_VERDICT_COUNT + 4 * code)
            if value != verdicts[code]:
                faults.append(f"VERDICT_COUNT {g.VERDICT_NAMES[code]} reads {value}, expected {verdicts[code]}")
        for address, name in g.COUNTER_NAMES.items():
            value = await self.gread(address)
            if value != counters[address]:
                faults.append(f"{name} reads {value}, expected {counters[address]}")
        self.log(f"gate verdicts {dict((g.VERDICT_NAMES[c], n) for c, n in enumerate(verdicts) if n)},"
                 f" counters {dict((g.COUNTER_NAMES[a], v) for a, v in counters.items())}")
        events, notes = self.expected_events(since)
        for note in notes:
            self.log(f"tracker: {note}")
        tracked = g.EVENT_RESULT_DROP | g.EVENT_MISMATCH
        value = await self.gread(g.REG_EVENTS)
        if value & tracked != events:
            faults.append(f"EVENTS {value:#x}: RESULT_DROP and MISMATCH read {value & tracked:#x},"
                          f" expected {events:#x}")
        for instrument in instruments:
            for side in (0, 1):
                value = await self.gread64(g.exposure_address(instrument, side))
                want = self.gate.exposure(instrument, side)
                if value != want:
                    faults.append(f"EXPOSURE of instrument {instrument} side {side} reads {value}, expected {want}")
        for session in sessions:
            value = await self.gread64(g.session_address(session) + 0x14)
            want = self.gate.used(session)
            if value != want:
                faults.append(f"SESSION_USED of session {session} reads {value}, expected {want}")
        return faults

    def finish(self, name, extra=(), peer=True, allowed=None):
        """TopEnv.finish with every fault logged, not only the first ones."""
        faults = list(extra) + self.check_mac()
        faults += self.check_peer() if peer else list(self.peer.all_errors())
        if self.irq_high and not self.irq_enabled:
            faults.append(f"gate irq high in cycle {self.irq_high[0]} with IRQ_ENABLE clear")
        try:
            self.pcap(name, allowed=allowed or ALLOWED_WARNINGS)
        except AssertionError as error:
            faults.append(str(error))
        for fault in faults:
            self.log(f"FAULT {fault}")
        assert not faults, f"{len(faults)} faults, first: {faults[0]}"

    def start_line_measure(self):
        self.line_log = []
        self.measure_line = True

    def stop_line_measure(self, first, last):
        """Beats and MAC-ready cycles from cycle first to cycle last."""
        self.measure_line = False
        window = [valid for cycle, valid in self.line_log if first <= cycle <= last]
        return sum(window), len(window)
