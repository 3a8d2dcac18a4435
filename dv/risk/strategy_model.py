# Strategy model for the risk gate testbench

from dataclasses import dataclass, field

from model import MASK32, byte_swap, touches


@dataclass
class StrategyOptions:
    mode: str = "random"
    gap: tuple = (0, 12)
    commit: float = 0.75
    both: float = 0.06
    abandon_refused: float = 0.7
    extra_decision: float = 0.05
    touching_field: float = 0.06
    unrelated_field: float = 0.2
    stray: float = 0.004
    invalid_template: float = 0.04
    late_decision: float = 0.1


@dataclass
class OrderPlan:
    session: int
    template: int
    fields: dict = field(default_factory=dict)
    decision: tuple = None
    extra: list = field(default_factory=list)
    n0: int = None
    refused_seen: bool = False
    values: tuple = None

    @property
    def last_action(self):
        cycles = list(self.fields) + [c for c, _ in self.extra]
        if self.decision is not None:
            cycles.append(self.decision[0])
        return max(cycles, default=0)


def encode(desc, value):
    """Return the late field word that carries value in the descriptor's byte order."""
    return byte_swap(value) if desc["big_endian"] else value & MASK32


class StrategyModel:
    """Triggers orders and drives their late fields and decisions.

    drive(n, ready, hold) gives the strategy's inputs of cycle n; a trigger handshake in that cycle
    (valid with the engine's ready) starts the plan of the new order.
    """

    def __init__(self, rng, config, options=None):
        self.rng = rng
        self.config = config
        self.options = options or StrategyOptions()
        self.current = None
        self.next = None
        self.wait_until = 0
        self.scripted = []
        self.paused = False
        self.force_trigger = False
        self.started = []
        self.stats = {"triggers": 0, "fields": 0, "decisions": 0, "stray": 0, "touching": 0, "rewrites": 0}

    # Directed plans

    def script(self, plan, at=None):
        """Queue a fixed plan; with at, its trigger is raised no earlier than that cycle."""
        self.scripted.append((plan, at))

    # Plan making

    def _value(self, low, high, bound=MASK32):
        rng = self.rng
        pick = rng.random()
        if pick < 0.85 and low <= high:
            return rng.randint(low, high)
        if pick < 0.93:
            return rng.choice([low, high, max(low - 1, 0), min(high + 1, bound)])
        if pick < 0.96:
            return 0
        return rng.getrandbits(32)

    def _free_cycle(self, plan, cycle):
        while cycle in plan.fields:
            cycle += 1
        return cycle

    def _field_cycle(self, style):
        rng = self.rng
        if style == "fast":
            return rng.randint(0, 2)
        pick = rng.random()
        if pick < 0.35:
            return rng.randint(0, 2)
        if pick < 0.75 or style == "normal":
            return rng.randint(3, 12)
        return rng.randint(13, 35)

    def make_plan(self):
        rng, options, config = self.rng, self.options, self.config
        session = rng.choice(config.active_sessions)
        templates = config.templates_of(session)
        if not templates or rng.random() < options.invalid_template:
            template = rng.randrange(config.build.templates)
        else:
            template = rng.choice(templates)
        plan = OrderPlan(session=session, template=template)
        desc = config.descriptors.get((session, template))
        line_rate = options.mode == "line_rate"

        # Fast orders decide early after early fields, normal ones after their last field, slow ones
        # late, and racy ones while fields still come
        pick = rng.random()
        if line_rate or pick < 0.25:
            style = "fast"
        elif pick < 0.75:
            style = "normal"
        elif pick < 1 - options.late_decision:
            style = "racy"
        else:
            style = "slow"
        last_field = 0
        if desc is not None:
            limits = config.instruments[desc["instrument"]]
            price = self._value(limits["price_low"], limits["price_high"])
            quantity = self._value(1, min(limits["max_quantity"], 5000))
            plan.values = (price, quantity)
            for offset, constant, value in ((desc["price_offset"], desc["price_constant"], price),
                                            (desc["quantity_offset"], desc["quantity_constant"], quantity)):
                if constant:
                    continue
                writes = rng.choice([0] + [1] * 14 + [2] * 4 + [3] * 2) if not line_rate else 1
                if line_rate and rng.random() < 0.02:
                    writes = 0
                cycles = []
                for _ in range(writes):
                    cycle = rng.randint(0, 1) if line_rate else self._field_cycle(style)
                    cycle = self._free_cycle(plan, cycle)
                    plan.fields[cycle] = None
                    cycles.append(cycle)
                for cycle in sorted(cycles)[:-1]:
                    plan.fields[cycle] = (offset, encode(desc, self._value(0, 2 * value + 1)))
                    self.stats["rewrites"] += 1
                if cycles:
                    plan.fields[max(cycles)] = (offset, encode(desc, value))
            if rng.random() < options.touching_field and not line_rate:
                target = rng.choice([desc["price_offset"], desc["quantity_offset"]])
                offset = (target + rng.choice([-3, -2, -1, 1, 2, 3, 508, 509, 510, 511])) % 512
                cycle = self._free_cycle(plan, self._field_cycle(style))
                plan.fields[cycle] = (offset, rng.getrandbits(32))
                self.stats["touching"] += 1
            if rng.random() < options.unrelated_field:
                for _ in range(20):
                    offset = rng.choice([rng.randrange(0, 512), rng.choice([0, 1, 507, 508, 509, 510, 511])])
                    if not touches(offset, desc["price_offset"]) and not touches(offset, desc["quantity_offset"]):
                        break
                else:
                    offset = None
                if offset is not None:
                    cycle = self._free_cycle(plan, self._field_cycle(style))
                    plan.fields[cycle] = (offset, rng.getrandbits(32))
            last_field = max(plan.fields, default=0)
        elif rng.random() < 0.3:
            plan.fields[rng.randint(0, 5)] = (rng.randrange(0, 509), rng.getrandbits(32))

        # Decision
        pick = rng.random()
        kind = "commit" if pick < options.commit else ("both" if pick < options.commit + options.both else "abort")
        if line_rate:
            cycle = rng.randint(0, 2)
        elif style == "fast":
            cycle = rng.randint(max(0, last_field - 2), 3) if last_field <= 3 else last_field
        elif style == "normal":
            cycle = last_field + rng.randint(0, 12)
        elif style == "racy":
            cycle = rng.randint(0, max(last_field, 4))
        else:
            cycle = rng.randint(30, 90)
        plan.decision = (cycle, kind)
        if rng.random() < options.extra_decision and not line_rate:
            plan.extra.append((cycle + rng.randint(1, 10), rng.choice(["commit", "abort"])))
        return plan

    # Cycle interface

    def drive(self, n, ready, hold):
        out = {"trig_valid": 0, "trig_session": 0, "trig_template": 0, "field_valid": 0, "field_offset": 0,
               "field_data": 0, "decision_commit": 0, "decision_abort": 0}
        rng = self.rng

        # Actions of the current order
        current = self.current
        if current is not None:
            age = n - current.n0
            if age == 3 and ready:
                current.refused_seen = True
                if rng.random() < self.options.abandon_refused:
                    self.current = current = None
            if current is not None:
                self._actions(current, age, out)
                if age >= current.last_action:
                    self.current = None
        elif rng.random() < self.options.stray and not self.paused:
            self._stray(out)

        # Next trigger, once the current order is decided or known refused
        if self.next is None and not self.paused:
            ready_for_next = self.current is None or (
                self.current.decision is not None and n - self.current.n0 > self.current.decision[0])
            if ready_for_next and n >= self.wait_until:
                if self.scripted:
                    plan, at = self.scripted[0]
                    if at is None or n >= at:
                        self.scripted.pop(0)
                        self.next = plan
                elif self.options.mode != "scripted":
                    self.next = self.make_plan()
        if self.force_trigger and self.next is None:
            self.next = self.scripted.pop(0)[0] if self.scripted else self.make_plan()
        if self.next is not None and (self.force_trigger or (not hold and not self.paused)):
            out.update(trig_valid=1, trig_session=self.next.session, trig_template=self.next.template)
            if ready:
                plan, self.next = self.next, None
                plan.n0 = n
                self.current = plan
                self.started.append(plan)
                if len(self.started) > 256:
                    del self.started[:128]
                self.stats["triggers"] += 1
                for key in ("field_valid", "field_offset", "field_data", "decision_commit", "decision_abort"):
                    out[key] = 0
                self._actions(plan, 0, out)
                low, high = self.options.gap
                self.wait_until = n + 1 + rng.randint(low, high)
        return out

    def _actions(self, plan, age, out):
        if age in plan.fields:
            offset, data = plan.fields[age]
            out.update(field_valid=1, field_offset=offset, field_data=data)
            self.stats["fields"] += 1
        decisions = ([plan.decision] if plan.decision is not None else []) + plan.extra
        for cycle, kind in decisions:
            if cycle == age:
                out["decision_commit"] = int(kind in ("commit", "both"))
                out["decision_abort"] = int(kind in ("abort", "both"))
                self.stats["decisions"] += 1

    def _stray(self, out):
        rng = self.rng
        self.stats["stray"] += 1
        if rng.random() < 0.5:
            out["decision_commit" if rng.random() < 0.5 else "decision_abort"] = 1
        else:
            out.update(field_valid=1, field_offset=rng.randrange(0, 512), field_data=rng.getrandbits(32))
