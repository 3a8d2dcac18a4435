# Timer wheel reference model, in microseconds

import re
from pathlib import Path

MASK32 = 0xFFFFFFFF
RTT_LIMIT = (1 << 20) - 1
DELAY_LIMIT = (1 << 31) - 1


def definitions():
    """Read the states, request types, expiry codes and result codes from the shared definitions."""
    text = (Path(__file__).resolve().parents[3] / "rtl" / "coa_defs.vh").read_text()
    pattern = r"localparam\s+\[\d+:0\]\s+((?:STATE|REQUEST|EXPIRE|RESULT)_\w+)\s*=\s*\d+'([dhb])([0-9A-Fa-f_]+);"
    bases = {"d": 10, "h": 16, "b": 2}
    return {name: int(value, bases[base]) for name, base, value in re.findall(pattern, text)}


DEFS = definitions()
IDLE_STATES = (DEFS["STATE_ESTABLISHED"], DEFS["STATE_CLOSE_WAIT"])

DEFAULT_CONFIG = {
    "tick_increment": 64, "tick_modulus": 20625, "rto_min": 1000, "rto_max": 1000000,
    "rto_initial": 1000000, "retry_limit": 8, "delack_time": 200, "keepalive_idle": 0,
    "keepalive_interval": 1000000, "keepalive_count": 5, "time_wait": 1000000,
}

NONE, RTO, PROBE, KEEPALIVE, TIME_WAIT = "none", "rto", "probe", "keepalive", "time_wait"


def seq_ge(a, b):
    """a >= b in sequence space."""
    return ((a - b) & MASK32) < 1 << 31


def delay(value):
    """A configured delay as used: zero taken as 1, at most 2^31 - 1."""
    return min(max(value, 1), DELAY_LIMIT)


def clamp_rto(value, config):
    """min(max(x, RTO_MIN), RTO_MAX), never below 1 us."""
    return max(min(max(value, config["rto_min"]), config["rto_max"]), 1)


class RttEstimator:
    """RFC 6298 with SRTT and RTTVAR kept in eighths of a microsecond and floor rounding."""

    def __init__(self):
        self.srtt8 = None
        self.rttvar8 = None

    def sample(self, rtt):
        r8 = min(rtt, RTT_LIMIT) * 8
        if self.srtt8 is None:
            self.srtt8 = r8
            self.rttvar8 = r8 // 2
        else:
            error = r8 - self.srtt8
            self.rttvar8 += (abs(error) - self.rttvar8) >> 2
            self.srtt8 += error >> 3

    def rto(self, config):
        if self.srtt8 is None:
            return clamp_rto(config["rto_initial"], config)
        return clamp_rto((self.srtt8 >> 3) + max(1, self.rttvar8 >> 1), config)


class Table:
    """The fields of the session table that the timer wheel reads."""

    def __init__(self, sessions):
        self.state = [DEFS["STATE_CLOSED"]] * sessions
        self.una = [0] * sessions
        self.nxt = [0] * sessions
        self.credit = [0] * sessions
        self.mss = [536] * sessions
        self.wnd_zero = [False] * sessions


class SessionTimers:
    def __init__(self):
        self.open = False
        self.mode = NONE
        self.deadline = 0
        self.rto = 0
        self.retry = 0
        self.probe = 0
        self.keepalive = 0
        self.refused = False
        self.estimator = RttEstimator()
        self.sample = None
        self.ack_armed = False
        self.ack_deadline = 0
        self.ack_target = 0
        self.ack_full = False
        self.ack_now = []


class TimerModel:
    """Expected expiries of every session, from the interface specification and the unit contract."""

    def __init__(self, sessions, config, table, tolerance=3):
        self.sessions = sessions
        self.config = config
        self.table = table
        self.tolerance = tolerance
        self.timers = [SessionTimers() for _ in range(sessions)]
        self.checked = 0

    def reset(self):
        self.timers = [SessionTimers() for _ in range(self.sessions)]

    # Conditions

    def outstanding(self, s):
        return self.table.una[s] != self.table.nxt[s]

    def window_closed(self, s):
        """The peer's window is zero in a synchronized state; in SYN_SENT no window is known yet."""
        return self.table.wnd_zero[s] and self.table.state[s] != DEFS["STATE_SYN_SENT"]

    def use(self, s):
        state = self.table.state[s]
        idle = state in IDLE_STATES and not self.outstanding(s)
        if state == DEFS["STATE_TIME_WAIT"]:
            return TIME_WAIT
        if self.outstanding(s) and state != DEFS["STATE_CLOSED"]:
            return RTO
        if idle and (self.table.credit[s] < self.table.mss[s] or self.timers[s].refused):
            return PROBE
        if idle and self.config["keepalive_idle"]:
            return KEEPALIVE
        return NONE

    def start(self, s, use, now):
        timer = self.timers[s]
        timer.mode = use
        if use == RTO:
            timer.deadline = now + timer.rto
        elif use == PROBE:
            timer.probe = timer.rto
            timer.deadline = now + timer.rto
        elif use == KEEPALIVE:
            timer.keepalive = 0
            timer.deadline = now + delay(self.config["keepalive_idle"])
        elif use == TIME_WAIT:
            timer.deadline = now + delay(self.config["time_wait"])

    # Events

    def init(self, s, now):
        timer = SessionTimers()
        self.timers[s] = timer
        timer.open = True
        timer.rto = clamp_rto(self.config["rto_initial"], self.config)
        timer.mode = RTO
        timer.deadline = now + timer.rto
        timer.sample = {"syn": True, "seq": None, "time": now}

    def state(self, s, state, now):
        timer = self.timers[s]
        if state == DEFS["STATE_CLOSED"]:
            self.timers[s] = SessionTimers()
        elif state == DEFS["STATE_TIME_WAIT"]:
            timer.mode = TIME_WAIT
            timer.deadline = now + delay(self.config["time_wait"])
        else:
            self.state_after(s, now)

    def state_after(self, s, now):
        """A state write that leaves a stopped timer re-evaluates it in the next microsecond."""
        timer = self.timers[s]
        if timer.open and timer.mode == NONE:
            self.start(s, self.use(s), now + 1)

    def nxt(self, s, value, now):
        timer = self.timers[s]
        if timer.sample is None:
            timer.sample = {"syn": False, "seq": value, "time": now}
        if timer.open and timer.mode not in (RTO, TIME_WAIT):
            timer.mode = RTO
            timer.deadline = now + timer.rto

    def segment_ack(self, s, now, ack_delay=False, ack_full=False, rcv_nxt=0, fin=False):
        """The refusal flag, the TIME_WAIT restart and the delayed-ACK part of a segment, in its own cycle."""
        timer = self.timers[s]
        if timer.open and self.table.credit[s] >= self.table.mss[s]:
            timer.refused = False
        if timer.open and fin and timer.mode == TIME_WAIT:
            # A FIN sent again by the peer restarts a TIME_WAIT timer that has not expired
            timer.deadline = now + delay(self.config["time_wait"])
        if not timer.open or not ack_delay:
            return
        if self.config["delack_time"] == 0 or (ack_full and timer.ack_full):
            timer.ack_now.append(now)
            timer.ack_armed = False
            timer.ack_full = False
        else:
            if not timer.ack_armed:
                timer.ack_armed = True
                timer.ack_deadline = now + self.config["delack_time"]
            timer.ack_target = rcv_nxt
            timer.ack_full = timer.ack_full or ack_full

    def segment_rtt(self, s, now, una_en, una):
        """The RTT sample, two cycles after the segment."""
        timer = self.timers[s]
        sample = timer.sample
        if timer.open and una_en and sample is not None and (sample["syn"] or seq_ge(una, sample["seq"])):
            timer.estimator.sample(now - sample["time"])
            timer.sample = None

    def segment_tx(self, s, now, una_en):
        """The transmit timer part, once the new RTO is known."""
        timer = self.timers[s]
        if not timer.open:
            return
        base = timer.estimator.rto(self.config)
        state = self.table.state[s]
        outstanding = self.outstanding(s)
        credit_low = self.table.credit[s] < self.table.mss[s]
        idle = state in IDLE_STATES
        timer.keepalive = 0
        if una_en or (timer.mode == RTO and not outstanding):
            timer.rto = base
            timer.retry = 0
        if timer.mode == TIME_WAIT or state == DEFS["STATE_TIME_WAIT"]:
            pass
        elif outstanding and state != DEFS["STATE_CLOSED"]:
            if una_en:
                timer.mode = RTO
                timer.deadline = now + base
            elif timer.mode != RTO:
                timer.mode = RTO
                timer.deadline = now + timer.rto
        elif idle and (credit_low or timer.refused):
            if timer.mode != PROBE:
                timer.mode = PROBE
                timer.probe = base
                timer.deadline = now + base
        elif idle and self.config["keepalive_idle"]:
            timer.mode = KEEPALIVE
            timer.deadline = now + delay(self.config["keepalive_idle"])
        else:
            timer.mode = NONE

    def refused(self, s, now):
        timer = self.timers[s]
        if not timer.open:
            return
        timer.refused = True
        self.refused_after(s, now)

    def refused_after(self, s, now):
        """A refusal that leaves a stopped timer or a keepalive re-evaluates it in the next microsecond."""
        timer = self.timers[s]
        if timer.open and timer.mode in (NONE, KEEPALIVE):
            self.start(s, self.use(s), now + 1)

    def rtx_sent(self, s):
        self.timers[s].sample = None

    def ack_report(self, s, value):
        timer = self.timers[s]
        if timer.ack_armed and seq_ge(value, timer.ack_target):
            timer.ack_armed = False
            timer.ack_full = False

    # Expiries

    def due(self, deadline, now, what):
        assert deadline <= now, f"{what} at {now}, before its deadline {deadline}"
        assert now <= deadline + self.tolerance, f"{what} at {now}, deadline {deadline} missed"
        self.checked += 1

    def expire(self, kind, s, code, now, later=()):
        """Apply one output of the unit; kind is rto, req or expire. A state write or refusal of the
        session while the expiry was in flight (later) is applied again after it."""
        self.expire_one(kind, s, code, now)
        if kind == "req" and code == DEFS["REQUEST_ACK"]:
            return
        if "state" in later:
            self.state_after(s, now)
        if "refused" in later:
            self.refused_after(s, now)

    def expire_one(self, kind, s, code, now):
        timer = self.timers[s]
        high = max(self.config["rto_max"], 1)
        what = f"session {s} {kind} {code}"
        if kind == "req" and code == DEFS["REQUEST_ACK"]:
            if timer.ack_now:
                start = timer.ack_now.pop(0)
                assert start <= now <= start + self.tolerance, f"{what}: immediate ACK of {start} at {now}"
                self.checked += 1
                return
            assert timer.ack_armed, f"{what}: no ACK pending"
            self.due(timer.ack_deadline, now, what)
            timer.ack_armed = False
            timer.ack_full = False
            return
        if kind == "req" and code == DEFS["REQUEST_PROBE"] and timer.mode == RTO:
            # An RTO expiry into a zero window probes and counts no retry
            assert self.window_closed(s), f"{what}: probe from the RTO with the window open or in SYN_SENT"
            self.due(timer.deadline, now, what)
            timer.sample = None
            timer.rto = min(2 * timer.rto, high)
            timer.deadline = now + timer.rto
            return
        expected = {
            "rto": RTO, "req": {DEFS["REQUEST_PROBE"]: PROBE, DEFS["REQUEST_KEEPALIVE"]: KEEPALIVE}.get(code),
            "expire": {DEFS["EXPIRE_TIME_WAIT"]: TIME_WAIT, DEFS["EXPIRE_RTX_GIVE_UP"]: RTO,
                       DEFS["EXPIRE_KEEPALIVE_GIVE_UP"]: KEEPALIVE}.get(code),
        }[kind]
        assert timer.mode == expected, f"{what}: timer is {timer.mode}, expected {expected}"
        self.due(timer.deadline, now, what)
        if expected == RTO:
            assert not self.window_closed(s), f"{what}: RTO expiry into a zero window"
            give_up = timer.retry >= self.config["retry_limit"]
            assert give_up == (kind == "expire"), f"{what}: retry count {timer.retry}"
            timer.sample = None
            if give_up:
                timer.mode = NONE
            else:
                timer.retry += 1
                timer.rto = min(2 * timer.rto, high)
                timer.deadline = now + timer.rto
        elif expected == PROBE:
            timer.probe = min(2 * timer.probe, high)
            timer.deadline = now + timer.probe
        elif expected == KEEPALIVE:
            limit = self.config["keepalive_count"] or 1
            give_up = timer.keepalive >= limit
            assert give_up == (kind == "expire"), f"{what}: keepalive count {timer.keepalive}"
            if give_up:
                timer.mode = NONE
            else:
                timer.keepalive += 1
                timer.deadline = now + delay(self.config["keepalive_interval"])
        else:
            timer.mode = NONE

    def overdue(self, now):
        """Fail on any expiry that should have happened by now."""
        for s, timer in enumerate(self.timers):
            if timer.mode != NONE:
                assert now <= timer.deadline + self.tolerance, \
                    f"session {s} {timer.mode} due at {timer.deadline} still pending at {now}"
            if timer.ack_armed:
                assert now <= timer.ack_deadline + self.tolerance, \
                    f"session {s} ACK due at {timer.ack_deadline} still pending at {now}"
            for start in timer.ack_now:
                assert now <= start + self.tolerance, f"session {s} immediate ACK of {start} missing at {now}"

    def next_deadline(self):
        """Earliest pending deadline, or None."""
        times = []
        for timer in self.timers:
            if timer.mode != NONE:
                times.append(timer.deadline)
            if timer.ack_armed:
                times.append(timer.ack_deadline)
            times += timer.ack_now
        return min(times) if times else None
