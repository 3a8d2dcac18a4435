# Order engine model for the risk gate testbench

from dataclasses import dataclass, field

COMMITTED = 0
ABORTED = 1
REFUSAL_CODES = (2, 3, 4, 5, 6)
FORCED_FIELD_CODES = (8, 9, 10, 11, 12)
FORCED_UNDECIDED = 13
FORCED_RESET = 14
MIN_BEATS = 14


@dataclass
class EngineOptions:
    refuse: float = 0.1
    forced: float = 0.05
    beats: tuple = (14, 40)
    mac_ready: float = 0.85
    ready_low: float = 0.02
    result_stall: float = 0.1


@dataclass
class EngineOrder:
    number: int
    n0: int
    session: int
    template: int
    refused: bool
    refuse_code: int
    beats: int
    forced_at: int = None
    forced_code: int = None
    decision: str = None
    decision_cycle: int = None
    forced: int = None
    cut: bool = False
    loaded: int = 0
    last_loaded: int = None
    last_transfer: int = None
    final_caused: bool = False
    late_commit: bool = False
    result_delay: int = 0
    results: list = field(default_factory=list)

    @property
    def final_code(self):
        if self.decision == "commit" and self.forced is None and not self.late_commit:
            return COMMITTED
        return ABORTED


@dataclass
class Result:
    cause: int
    number: int
    rank: int
    code: int
    session: int
    seq: int
    length: int
    deadline: int = None
    hold: int = 0


class EngineModel:
    """An order engine that keeps the engine contract of the risk gate specification.

    drive(n) gives the engine's outputs in cycle n; observe(n, ...) takes the trigger handshake and the
    gate's decision strobes of cycle n and advances to cycle n + 1.
    """

    def __init__(self, rng, sessions, options=None):
        self.rng = rng
        self.sessions = sessions
        self.options = options or EngineOptions()
        self.number = 0
        self.pending = None
        self.open = None
        self.staged = None
        self.line = None
        self.bus = None
        self.finishing = []
        self.queue = []
        self.reset_left = 0
        self.plans = []
        self.tamper = None
        self.ready_reg = 0
        self.stats = {"accepted": 0, "refused": 0, "committed": 0, "aborted": 0, "forced": 0,
                      "undecided": 0, "late_commits": 0, "decision_drops": 0, "decisions": 0,
                      "drain_aborts": 0, "resets": 0, "max_waiting": 0, "delayed_refusals": 0,
                      "stalls": 0, "line_gaps": 0, "line_beats": 0}
        self.orders = []
        self.log = []

    # Planning hooks for directed tests

    def plan_next(self, **overrides):
        """Give the next trigger fixed properties: refused, refuse_code, beats, forced_at, forced_code."""
        self.plans.append(overrides)

    def request_reset(self, cycles):
        self.reset_left = cycles

    @property
    def in_reset(self):
        return self.reset_left > 0

    def awaiting_results(self):
        """Accepted orders whose final result has not been issued."""
        return [o for o in self.orders
                if not o.refused and not any(r in (COMMITTED, ABORTED, "reset") for r in o.results)]

    def idle(self):
        return (self.pending is None and self.open is None and self.staged is None and self.line is None
                and not self.finishing and not self.queue)

    # Outputs of cycle n

    def drive(self, n):
        out = {"engine_rst": 0, "trig_ready": 0, "result_valid": 0, "result_code": 0, "result_session": 0,
               "result_seq": 0, "result_length": 0}
        if self.reset_left > 0:
            out["engine_rst"] = 1
            self.ready_reg = 0
            return out
        pending = self.pending
        if pending is not None and n - pending.n0 == 3:
            ready = pending.refused
        else:
            ready = pending is None and self.open is None and self.staged is None
            if ready and self.rng.random() < self.options.ready_low:
                ready = False
        out["trig_ready"] = int(ready)
        self.ready_reg = int(ready)

        # Issue one result, held back now and then while that keeps every final within 5 cycles
        if self.queue:
            head = self.queue[0]
            stall = head.hold > n or (
                self.rng.random() < self.options.result_stall
                and all(r.deadline is not None and r.deadline > n + len(self.queue) for r in self.queue))
            if stall:
                self.stats["stalls"] += 1
            else:
                self.queue.pop(0)
                if self.tamper is not None:
                    head = self.tamper(head) or head
                out.update(result_valid=1, result_code=head.code, result_session=head.session,
                           result_seq=head.seq, result_length=head.length)
                self.log.append((n, head.number, head.code))
                order = self._order(head.number)
                if order is not None:
                    order.results.append(head.code)
                    if head.code in REFUSAL_CODES and n > order.n0 + 3:
                        self.stats["delayed_refusals"] += 1
        return out

    def _order(self, number):
        for order in reversed(self.orders[-16:]):
            if order.number == number:
                return order
        return None

    # Clock edge at the end of cycle n

    def observe(self, n, handshake, session, template, commit, abort, ready):
        if self.reset_left > 0:
            self.reset_left -= 1
            self._clear()
            if self.reset_left == 0:
                self.stats["resets"] += 1
            return
        caused = []

        # Trigger handshake
        if handshake:
            if not ready:
                raise AssertionError("engine model: handshake with ready low")
            caused += self._trigger(n, session, template)

        # Decision of the open order
        if commit or abort:
            caused += self._decision(n, "abort" if abort else "commit")

        # Planned forced abort of an order not yet fully loaded
        for order in (self.line, self.staged):
            if order is not None and order.forced_at == n and order.last_loaded is None and order.forced is None:
                order.forced = order.forced_code
                order.cut = True
                caused.append(Result(n, order.number, 0, order.forced, order.session, 0, 0))
                self.stats["forced"] += 1

        # Refusal check in cycle 2
        pending = self.pending
        if pending is not None and n - pending.n0 == 2 and pending.refused:
            caused.append(Result(n, pending.number, 1, pending.refuse_code, pending.session, 0, 0))
        if pending is not None and n - pending.n0 >= (3 if pending.refused else 2):
            self.pending = None

        # Line: transfer the beat on the bus, then load the next one
        caused += self._line(n)

        # Final results two cycles after the later of the decision and the last transfer
        still = []
        for order in self.finishing:
            if order.decision is not None and order.last_transfer is not None:
                if max(order.decision_cycle, order.last_transfer) + 1 == n:
                    code = order.final_code
                    caused.append(Result(n, order.number, 1, code, order.session, 0, order.beats,
                                         deadline=max(order.decision_cycle, order.last_transfer) + 5,
                                         hold=n + 1 + order.result_delay))
                    self.stats["committed" if code == COMMITTED else "aborted"] += 1
                    continue
            still.append(order)
        self.finishing = still

        # Results caused together are issued older order first, a forced abort before its final
        caused.sort(key=lambda r: (r.number, r.rank))
        for result in caused:
            result.seq = self.rng.getrandbits(32)
            result.length = result.length or self.rng.randrange(1, 512)
        self.queue += caused
        if len(self.queue) > 4:
            raise AssertionError("engine model: result queue overflow")
        waiting = len(self.finishing) + sum(1 for r in self.queue if r.rank == 1 and r.code in (COMMITTED, ABORTED))
        if waiting > self.stats["max_waiting"]:
            self.stats["max_waiting"] = waiting

    def _clear(self):
        self.pending = self.open = self.staged = self.line = self.bus = None
        self.finishing = []
        self.queue = []
        for order in self.orders:
            if not order.results or order.results[-1] not in (0, 1, 2, 3, 4, 5, 6):
                order.results.append("reset")

    def _trigger(self, n, session, template):
        self.number += 1
        plan = self.plans.pop(0) if self.plans else {}
        options = self.options
        refused = plan.get("refused", self.rng.random() < options.refuse)
        forced_at = plan.get("forced_at")
        if forced_at is None and not refused and self.rng.random() < options.forced:
            forced_at = n + self.rng.randrange(3, 40)
        elif forced_at is not None:
            forced_at += n
        order = EngineOrder(number=self.number, n0=n, session=session, template=template, refused=refused,
                            refuse_code=plan.get("refuse_code", self.rng.choice(REFUSAL_CODES)),
                            beats=max(MIN_BEATS, plan.get("beats", self.rng.randint(*options.beats))),
                            forced_at=forced_at, result_delay=plan.get("result_delay", 0),
                            forced_code=plan.get("forced_code", self.rng.choice(FORCED_FIELD_CODES + (FORCED_RESET,))))
        self.orders.append(order)
        if len(self.orders) > 64:
            del self.orders[:32]
        self.pending = order
        if refused:
            self.stats["refused"] += 1
        else:
            self.stats["accepted"] += 1
            self.open = order
            self.staged = order
            self.finishing.append(order)
        return []

    def _decision(self, n, kind):
        pending = self.pending
        if pending is not None and pending.refused and n - pending.n0 <= 2:
            # A refused trigger discards decisions of cycles 0 to 2
            return []
        order = self.open
        if order is None:
            self.stats["decision_drops"] += 1
            return []
        self.open = None
        order.decision = kind
        order.decision_cycle = n
        self.stats["decisions"] += 1
        if kind == "abort":
            order.cut = True
        elif order.last_loaded is not None or order.forced is not None:
            order.late_commit = order.last_loaded is not None
            if order.late_commit:
                self.stats["late_commits"] += 1
        return []

    def _line(self, n):
        caused = []
        mac_ready = self.rng.random() < self.options.mac_ready
        line = self.line

        # Count beats, and cycles in which the MAC is ready and an order could have had a beat on the bus
        staged = self.staged
        if self.bus is not None:
            self.stats["line_beats"] += int(mac_ready)
        elif mac_ready and (line is not None or (staged is not None and n >= staged.n0 + 3)):
            self.stats["line_gaps"] += 1
        if self.bus is not None and mac_ready:
            if line.last_loaded is not None and self.bus == line.loaded - 1:
                line.last_transfer = n
                self.line = line = None
                self.bus = None
            else:
                caused += self._load(line, n)
        if self.line is None and self.staged is not None and n >= self.staged.n0 + 2:
            self.line = self.staged
            self.staged = None
            caused += self._load(self.line, n)
        return caused

    def _load(self, order, n):
        index = order.loaded
        order.loaded += 1
        self.bus = index
        if index == order.beats - 1 or order.cut:
            order.last_loaded = n
            if order.decision is None and order.forced is None:
                order.forced = FORCED_UNDECIDED
                self.stats["undecided"] += 1
                return [Result(n, order.number, 0, FORCED_UNDECIDED, order.session, 0, 0)]
        return []
