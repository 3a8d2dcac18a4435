# Order tracker reference model

PASS = 0
DISABLED = 1
SESSION_KILLED = 2
STRATEGY_ABORT = 12

COMMITTED = 0
ABORTED = 1
REFUSED_CODES = range(2, 7)

TRACK_DEPTH = 4
VERSION_MODULUS = 16

# Cycles of an order
READY_SHOWN = 3
FIRST_FORWARD = 4
FIRST_VERDICT = 8

# Registered outputs, shown in the cycle after their cause
QUIET = dict(m_verdict_valid=0, m_commit_add_valid=0, m_undo_valid=0)

# Event pulses, shown in the cycle of their cause
NO_EVENTS = dict(event_decision_drop=0, event_result_drop=0, event_mismatch=0, event_engine_reset=0)


class Order:
    """One tracked order as the gate sees it."""

    def __init__(self, start, session, template):
        self.start = start
        self.session = session
        self.template = template
        self.instrument = None
        self.side = None
        self.outcome = None
        self.strategy = None
        self.flop = None
        self.forwarded = None
        self.commit_values = None
        self.code = None
        self.result = None

    def age(self, cycle):
        return cycle - self.start

    def open_at(self, cycle):
        return self.forwarded is None and self.outcome != "refused"

    def commit_forwarded_before(self, cycle):
        return self.forwarded is not None and self.forwarded[0] == "commit" and self.forwarded[1] < cycle


class TrackModel:
    """The tracker rules of the risk gate specification, one call per cycle."""

    def __init__(self):
        self.cycle = 0
        self.registered = dict(QUIET)
        self.reset_state()
        self.max_records = 0
        self.reuses = 0
        self.stops = 0
        self.log = []

    def reset_state(self):
        self.draining = True
        self.newest = None
        self.records = []

    def peek(self, inp):
        """Return order_start and order_open of this cycle from its inputs, without a step."""
        rst, engine_rst = inp["rst"], inp["engine_rst"]
        active = not rst and not engine_rst
        start = bool(inp["s_trig_valid"] and inp["s_trig_ready"] and active)
        newest = self.newest
        open_now = False
        if active and newest is not None and newest.open_at(self.cycle):
            refused_now = (newest.outcome is None and newest.age(self.cycle) == READY_SHOWN
                           and inp["s_trig_ready"])
            open_now = not refused_now
        return start, start or open_now

    def commit_flop(self):
        """Return the values of the commit flop presented in this cycle, or None."""
        newest = self.newest
        if newest is not None and newest.flop is not None and newest.flop[0] == "commit":
            return newest.flop
        return None

    @staticmethod
    def stopped(inp, session):
        """Return the abort code of a disabled or killed gate for the session, or 0."""
        if not inp["cfg_enabled"] or inp["cfg_kill"]:
            return DISABLED
        if inp["cfg_session_kill"] >> session & 1:
            return SESSION_KILLED
        return 0

    def step(self, inp):
        """Apply one cycle and return the outputs expected in it."""
        cycle = self.cycle
        rst, engine_rst = inp["rst"], inp["engine_rst"]
        active = not rst and not engine_rst
        expect = dict(self.registered, **NO_EVENTS)
        expect["draining"] = int(self.draining)
        registered = dict(QUIET)

        if rst:
            expect.update(order_start=0, order_open=0, m_decision_commit=0, m_decision_abort=0)
            self.reset_state()
            self.registered = registered
            self.cycle += 1
            return expect

        start, order_open = self.peek(inp)
        newest = self.newest

        # Tell refused from accepted in cycle 3
        if newest is not None and newest.outcome is None and newest.age(cycle) == READY_SHOWN:
            newest.outcome = "refused" if inp["s_trig_ready"] else "accepted"

        # Strategy decision
        decision = None
        if inp["s_decision_abort"]:
            decision = "abort"
        elif inp["s_decision_commit"]:
            decision = "commit"
        new_strategy = None
        if decision is not None:
            if start:
                new_strategy = (decision, cycle)
            elif order_open and newest.strategy is None:
                newest.strategy = (decision, cycle)
            else:
                expect["event_decision_drop"] = 1

        # Forwarded decisions
        commit = abort = False
        if active and newest is not None and newest.flop is not None:
            if newest.flop[0] == "abort":
                abort = True
            elif not inp["field_touch"]:
                commit = True
        drain = self.draining and not inp["s_trig_ready"] and active
        expect.update(order_start=int(start), order_open=int(order_open), m_decision_commit=int(commit),
                      m_decision_abort=int(abort or drain))
        if commit or abort:
            newest.forwarded = ("commit" if commit else "abort", cycle)
            code = PASS if commit else newest.flop[1]
            newest.code = code
            registered.update(m_verdict_valid=1, m_verdict_code=code, m_verdict_session=newest.session,
                              m_verdict_template=newest.template)
            if commit:
                newest.commit_values = (newest.instrument, newest.side, newest.session,
                                        newest.flop[1], newest.flop[2])
                registered.update(m_commit_add_valid=1, m_commit_add_instrument=newest.instrument,
                                  m_commit_add_side=newest.side, m_commit_add_session=newest.session,
                                  m_commit_add_quantity=newest.flop[1], m_commit_add_notional=newest.flop[2])

        # Decision flops for the next cycle
        if newest is not None:
            flop = None
            if (active and not start and newest.open_at(cycle) and newest.outcome == "accepted"):
                age = newest.age(cycle)
                early_failed = not inp["early_valid"] or inp["early_fail"]
                stop = self.stopped(inp, newest.session)
                if age == READY_SHOWN and early_failed:
                    flop = ("abort", inp["early_code"] if inp["early_valid"] else DISABLED)
                elif newest.strategy is not None and newest.strategy[0] == "abort":
                    flop = ("abort", STRATEGY_ABORT)
                elif newest.strategy is not None and stop:
                    flop = ("abort", stop)
                    self.stops += 1
                elif (newest.strategy is not None and age >= FIRST_VERDICT and inp["verdict_valid"]
                      and inp["verdict_version"] == inp["version"] and not inp["field_touch"]):
                    if inp["verdict_code"] == PASS:
                        flop = ("commit", inp["verdict_quantity"], inp["verdict_notional"])
                    else:
                        flop = ("abort", inp["verdict_code"])
            newest.flop = flop
        if newest is not None and inp["ctx_valid"]:
            newest.instrument = inp["ctx_instrument"]
            newest.side = inp["ctx_side"]

        # Match a final result, never to a record whose decision is not yet forwarded
        matched = None
        full = len(self.records) == TRACK_DEPTH
        if engine_rst:
            self.records = []
            self.newest = None
            expect["event_engine_reset"] = 1
        code = inp["s_result_code"]
        final = code in (COMMITTED, ABORTED) or code in REFUSED_CODES
        if inp["s_result_valid"] and final:
            want = "accepted" if code in (COMMITTED, ABORTED) else "refused"
            oldest = next((record for record in self.records if record.outcome == want), None)
            undecided = (want == "accepted" and oldest is not None
                         and (oldest.forwarded is None or oldest.forwarded[1] >= cycle))
            if undecided:
                expect["event_mismatch"] = 1
            else:
                matched = oldest
            if matched is None:
                expect["event_result_drop"] = 1
            else:
                self.records.remove(matched)
                matched.result = (cycle, code)
                if (matched.session != inp["s_result_session"]
                        or (code == COMMITTED and not matched.commit_forwarded_before(cycle))):
                    expect["event_mismatch"] = 1
                if matched.commit_values is not None and code != COMMITTED:
                    instrument, side, session, quantity, notional = matched.commit_values
                    registered.update(m_undo_valid=1, m_undo_instrument=instrument, m_undo_side=side,
                                      m_undo_session=session, m_undo_quantity=quantity,
                                      m_undo_notional=notional)
        self.matched = matched

        # Take the new order
        if start:
            self.reuses += full and matched is not None
            order = Order(cycle, inp["s_trig_session"], inp["s_trig_template"])
            order.strategy = new_strategy
            assert len(self.records) < TRACK_DEPTH, f"cycle {cycle}: a handshake finds {TRACK_DEPTH} records"
            self.records.append(order)
            self.newest = order
            self.log.append(order)
        self.max_records = max(self.max_records, len(self.records))

        if inp["s_trig_ready"]:
            self.draining = False
        self.registered = registered
        self.cycle += 1
        return expect
