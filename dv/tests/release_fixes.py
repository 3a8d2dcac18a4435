# Release fix tests

import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb import model as m  # noqa: E402
from tb import sender_model as sm  # noqa: E402
from tb.env import ABORT, COMMIT, LOCAL_PORT_BASE, PEER_IP, PEER_MAC, PEER_PORT_BASE, Field, TopEnv  # noqa: E402
from tb.mac import ABORTED as MAC_ABORTED  # noqa: E402
from tb.mac import OK as MAC_OK  # noqa: E402
from tb.mac import pad_frame  # noqa: E402
from tb.pcap import LOSS_WARNINGS, WINDOW_WARNINGS  # noqa: E402
from tb.peer import PeerOptions  # noqa: E402

SEED = 97
WATCHDOG_MS = 40
FAST_RTO = {"rto_min": 50, "rto_initial": 50, "rto_max": 400, "retry_limit": 8}


def message(rng, length):
    return bytes(rng.randrange(256) for _ in range(length))


async def setup(dut, seed, sessions=(0,), timers=None, bg_cap=None, pacing=True, fast=True, peer=None,
                **open_args):
    """Start the environment, write the globals and the timers, and open the sessions."""
    env = TopEnv(dut, seed=seed)
    env.mac.pacing = pacing
    env.fast_forward = fast
    await env.start()
    await env.configure(bg_cap=bg_cap)
    await env.configure_timers(**(timers or {}))
    for session in sessions:
        options = peer(session) if peer else None
        await env.open_session(session, peer_options=options, **open_args)
    env.log(f"setup done at cycle {env.cycle}: sessions {list(sessions)}, timers {timers}, cap {bg_cap}")
    return env


def connection(env, session=0):
    return env.peer.connection(env.sessions[session].remote_port)


class Schedule:
    """Actions run in the cycle loop at exact cycles; a frame sent in cycle c starts in cycle c + 1."""

    def __init__(self, env):
        self.env = env
        self.items = {}
        self.watchers = []

    def at(self, cycle, action):
        if cycle <= self.env.cycle:
            raise AssertionError(f"cycle {cycle} for a scheduled action has passed (now {self.env.cycle})")
        self.items.setdefault(cycle, []).append(action)
        self._attach()

    def watch(self, watcher):
        """Call watcher(cycle) every cycle until it returns True."""
        self.watchers.append(watcher)
        self._attach()

    def _attach(self):
        if self._tick not in self.env.monitors:
            self.env.monitors.append(self._tick)
        # End an idle fast-forward, which does not call the monitors
        self.env.wake.set()

    def _tick(self, cycle):
        for due in sorted(c for c in self.items if c <= cycle):
            if due < cycle:
                raise AssertionError(f"an action scheduled for cycle {due} ran in cycle {cycle}")
            for action in self.items.pop(due):
                action(cycle)
        self.watchers = [w for w in self.watchers if not w(cycle)]
        if not self.items and not self.watchers:
            # Rebind the list so the loop that calls this monitor is not disturbed
            self.env.monitors = [f for f in self.env.monitors if f != self._tick]


def peer_frame(env, conn, flags, seq=None, ack=None, window=None, payload=b""):
    """A frame of the peer on one connection, built from its own state."""
    return m.build_frame(conn.engine_mac, env.peer.mac, env.peer.ip, conn.engine_ip, conn.port, conn.engine_port,
                         conn.snd_nxt if seq is None else seq, conn.rcv_nxt if ack is None else ack, flags,
                         conn.window_field() if window is None else window, payload=payload)


def inject(env, frame, note=""):
    """Queue a peer frame on the receive port past the link faults, with no idle cycles before it."""
    return env.rx.send(pad_frame(frame), gap=0, note=note)


def retransmitted_frame(env, session, seq, length, rcv_nxt):
    """The model's frame of a resent data segment: committed bytes, ACK and PSH, RCV.NXT and the window."""
    info = env.sessions[session]
    offset = m.seq_diff(seq, info.first_seq)
    payload = bytes(info.committed[offset:offset + length])
    return m.build_frame(PEER_MAC, env.local_mac, env.local_ip, PEER_IP, info.local_port, info.remote_port, seq,
                         rcv_nxt, m.ACK | m.PSH, info.advertised, payload)


async def wait_orders(env, orders, timeout=200000):
    await env.wait_until(lambda: all(o.final is not None for o in orders), timeout, "orders to finish", step=16)


# Stale resend after a session reset

async def resend_round(env, schedule, rng, index, offset, kind, latency):
    """Commit orders with the peer's ACKs lost, draw a fast retransmit and reset the session around it.

    The reset takes effect offset cycles after the predicted first beat of the resend. Returns
    (resend frame or None, reset cycle, first beat predicted, third duplicate ACK end).
    """
    session = 0
    info = await env.open_session(session, mss=64, isn=rng.getrandbits(32), remote_port=PEER_PORT_BASE + index,
                                  local_port=LOCAL_PORT_BASE + index,
                                  peer_options=PeerOptions(isn=rng.getrandbits(32)))
    conn = connection(env, session)
    env.peer.to_engine.loss = 1.0
    orders = [env.order(session, 0, decision=COMMIT, decision_cycle=4) for _ in range(5)]
    await wait_orders(env, orders)
    faults = env.check_orders(orders)
    if faults:
        raise AssertionError(f"round {index}: orders differ from the model: {faults[0]}")
    await env.wait_for(lambda: env.mac.current is None and not env.peer.outbox, 2000, "a quiet line")
    await env.cycles(50)
    env.peer.to_engine.loss = 0.0

    # Three duplicate ACKs of SND.UNA with the window the engine holds
    start = env.cycle + 20
    dups = []
    for k in range(3):
        schedule.at(start + 20 * k - 1, lambda c: dups.append(inject(env, peer_frame(env, conn, m.ACK,
                                                                                      ack=info.first_seq))))
    third_end = start + 40 + 14
    predicted = None if latency is None else third_end + latency
    reset_cycle = None
    handshakes = []
    rst_sent = []

    def watch_axil(cycle):
        dut = env.dut
        if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
            handshakes.append(cycle)
        return len(handshakes) > 0

    if predicted is not None and kind == "rst":
        # The RST takes effect RST_EFFECT cycles after its last beat, and its 15 beats start one cycle after this
        rst = peer_frame(env, conn, m.RST | m.ACK)
        schedule.at(predicted + offset - RST_EFFECT - 14 - 1, lambda c: rst_sent.append(inject(env, rst, "RST")))
    elif predicted is not None:
        async def abort_at(cycle):
            await env.wait_for(lambda: env.cycle >= cycle, 5000, "the abort cycle")
            await env.write(m.REG_COMMAND, (m.CMD_ABORT << 28) | session)
        schedule.watch(watch_axil)
        cocotb.start_soon(abort_at(predicted + offset - 2))

    # Wait for the resend and whatever the reset causes
    await env.wait_for(lambda: env.cycle > third_end + (latency or 0) + 200 and env.mac.current is None, 20000,
                       "the end of the resend")
    await env.cycles(100)
    if kind == "abort" and handshakes:
        reset_cycle = handshakes[0] + ABORT_EFFECT
    if rst_sent:
        reset_cycle = rst_sent[0].end_cycle + RST_EFFECT
    # The resend is the first frame after the duplicate ACKs that is not the RST of an abort
    resend = [f for f in env.mac.frames if f.start_cycle > third_end and (len(f.data) < 48 or not f.data[47] & m.RST)]
    frame = resend[0] if resend else None
    expected = retransmitted_frame(env, session, info.first_seq, 64, conn.snd_nxt)
    if kind == "rst" and predicted is not None:
        env.peer._close(conn)
    return frame, reset_cycle, predicted, third_end, expected


# Cycles from an RST's last beat, and from a host abort's write handshake, to the reset's cycle
RST_EFFECT = 13
ABORT_EFFECT = 5


@cocotb.test(timeout_time=WATCHDOG_MS * 3, timeout_unit="ms")
async def resend_reset_sweep(dut):
    """An RST or a host abort swept across every beat of a fast retransmit: once the first beat is offered,
    the resend ends with tuser unless its last beat went before the reset."""
    rng = random.Random(SEED + 1)
    env = await setup(dut, SEED + 1, sessions=(), pacing=False, fast=False)
    schedule = Schedule(env)
    length = 64
    beats = (m.HEADER_BYTES + length + 3) // 4

    await env.write_template(0, 0, message(rng, length))
    # Measure the fast retransmit's build time once, with no reset
    frame, _, _, third_end, expected = await resend_round(env, schedule, rng, 0, 0, "none", None)
    if frame is None or frame.status != MAC_OK:
        raise AssertionError("no fast retransmit on the line after three duplicate ACKs")
    latency = frame.first_valid[0] - third_end
    faults = [] if frame.data == expected else ["calibration: the fast retransmit differs from the model"]
    env.log(f"fast retransmit of {frame.beats} beats offered {latency} cycles after the third duplicate ACK")
    await env.write(m.REG_COMMAND, (m.CMD_ABORT << 28) | 0)
    await env.cycles(200)

    # One round per offset of the reset from the first beat, for both kinds of reset
    outcomes = {}
    index = 1
    for kind in ("rst", "abort"):
        for offset in range(-4, beats + 3):
            frame, reset_cycle, predicted, third_end, expected = await resend_round(env, schedule, rng, index,
                                                                                     offset, kind, latency)
            index += 1
            status = "none" if frame is None else frame.status
            if frame is not None and frame.first_valid[0] != predicted:
                env.log(f"{kind} at {offset}: resend offered in cycle {frame.first_valid[0]}, predicted {predicted}")
            if frame is None or reset_cycle is None:
                where = None
            else:
                where = sum(1 for c in frame.first_valid if c < reset_cycle) - 1
            outcomes[(kind, offset)] = (status, where)
            env.log(f"{kind} taken in cycle {reset_cycle}, {offset} from the predicted first beat: resend {status},"
                    f" {0 if frame is None else frame.beats} beats, reset while beat {where} was offered")
            if frame is None:
                continue
            last_offered = frame.first_valid[-1]
            # The cut beat is valid the cycle after the reset's cycle; an abort waits a cycle for each event
            # that control applies first, so its boundary is wider
            margin = 2 if kind == "rst" else 4
            if reset_cycle is None:
                faults.append(f"{kind} at {offset}: the reset was not issued")
            elif reset_cycle < frame.first_valid[0] - margin:
                if frame.status == MAC_OK:
                    faults.append(f"{kind} at {offset}: a resend started {frame.first_valid[0] - reset_cycle}"
                                  f" cycles after the session was reset and passed the MAC")
            elif reset_cycle <= last_offered - margin and frame.status != MAC_ABORTED:
                faults.append(f"{kind} at {offset}: reset while beat {where} of {frame.beats} was offered, the"
                              f" resend ended {frame.status} (cycle {reset_cycle}, last beat in {frame.end_cycle})")
            elif reset_cycle > frame.end_cycle + margin and frame.status != MAC_OK:
                faults.append(f"{kind} at {offset}: reset after the last beat, the resend ended {frame.status}")
            if frame.status == MAC_OK and frame.data != expected:
                faults.append(f"{kind} at {offset}: the resend differs from the model")
            if frame.status == MAC_ABORTED and frame.data[:len(frame.data) - 4] != expected[:len(frame.data) - 4]:
                faults.append(f"{kind} at {offset}: the cut resend differs from the model before its last beat")
            later = [f for f in env.mac.passed() if f.start_cycle > frame.start_cycle
                     and m.parse_frame(f.data).payload]
            if later:
                faults.append(f"{kind} at {offset}: {len(later)} data frames after the reset")
    shown = {f"{k[0]}{k[1]}": v for k, v in outcomes.items()}
    env.log(f"outcomes (status, beat offered at the reset): {shown}")
    env.finish("resend_reset_sweep", extra=faults, peer=False, allowed=LOSS_WARNINGS)


# Resend throughput

THROUGHPUT_CASES = [(64, 64), (64, 1460), (128, 64), (128, 1460), (1518, 64), (1518, 1460)]


async def resend_back_to_back(dut, cap, mss):
    """A go-back over a full ring on an idle line leaves its segments with no idle MAC-ready cycle between them."""
    rng = random.Random(SEED + cap + mss)
    # ISN + 1 on a word boundary lets the whole ring be committed
    env = await setup(dut, SEED + 2, timers=FAST_RTO, bg_cap=cap, mss=mss, isn=0x3FFFFFFF)
    info = env.sessions[0]
    length = min(mss, 256)
    await env.write_template(0, 0, message(rng, length))
    ring = env.build.ring_bytes
    env.peer.to_engine.loss = 1.0
    orders = [env.order(0, 0, decision=COMMIT, decision_cycle=4) for _ in range(ring // length)]
    await wait_orders(env, orders, timeout=400000)
    faults = env.check_orders()
    regs = await env.session_registers(0)
    if regs["credit"] != 0 or len(info.committed) != ring:
        faults.append(f"{len(info.committed)} bytes committed and credit {regs['credit']}, expected a full ring")
    size = sm.max_payload(mss, cap)
    expected = [(seq, n) for _, seq, n in sm.go_back(info.first_seq, info.next_seq, False, size)]
    env.log(f"cap {cap}, MSS {mss}: ring of {ring} bytes full, go-back of {len(expected)} segments of at most"
            f" {size} bytes expected")

    # Record every cycle in which the MAC is ready and nothing is offered
    idle = []

    def watch(cycle):
        if env.mac.tready and not int(dut.m_axis_tx_tvalid.value):
            idle.append(cycle)
        return False

    env.monitors.append(watch)
    first = await env.wait_segment(0, ("retransmit",), orders[-1].frame.end_cycle + 1, env.tick.cycles(80),
                                   "the go-back")
    await env.wait_until(lambda: len(env.engine_segments(0, ("retransmit",), first.cycle)) >= len(expected),
                         200000, "every segment of the go-back", step=16)
    env.monitors.remove(watch)
    env.peer.to_engine.loss = 0.0
    resent = env.engine_segments(0, ("retransmit",), first.cycle)[:len(expected)]
    got = [(s.seq, len(s.payload)) for s in resent]
    if got != expected:
        faults.append(f"go-back segments {[(hex(q), n) for q, n in got[:6]]}..., expected"
                      f" {[(hex(q), n) for q, n in expected[:6]]}...")
    others = [s for s in env.engine_segments(0, None, first.cycle) if s.kind != "retransmit"
              and s.cycle < resent[-1].cycle]
    if others:
        faults.append(f"{len(others)} other frames on the line during the go-back")

    # Idle MAC-ready cycles between consecutive resent frames
    gaps = []
    for before, after in zip(resent, resent[1:]):
        gaps.append(sum(1 for c in idle if before.end_cycle < c < after.cycle))
    total = sum(gaps)
    worst = max(gaps, default=0)
    span = resent[-1].end_cycle - resent[0].cycle + 1
    env.log(f"cap {cap}, MSS {mss}: {len(resent)} resent frames in {span} cycles, {total} idle MAC-ready cycles"
            f" between them, at most {worst} between two frames, {sum(1 for g in gaps if g)} gaps with idle cycles")
    print(f"resend_back_to_back cap {cap} MSS {mss}: {total} idle MAC-ready cycles between {len(resent)} frames")
    if total:
        faults.append(f"cap {cap}, MSS {mss}: {total} idle MAC-ready cycles between resent frames (worst {worst})")
    await env.sleep(env.tick.cycles(150))
    env.finish(f"resend_back_to_back_{cap}_{mss}", extra=faults + env.check_stream(0, size), allowed=LOSS_WARNINGS)


def throughput_test(cap, mss):
    async def run(dut):
        await resend_back_to_back(dut, cap, mss)
    run.__doc__ = f"Go-back over a full ring at a cap of {cap} bytes and an MSS of {mss}: no idle MAC-ready cycle."
    return cocotb.test(timeout_time=WATCHDOG_MS * 2, timeout_unit="ms", name=f"resend_back_to_back_{cap}_{mss}")(run)


# One test per cap and MSS, so that each is run and reported on its own
for _cap, _mss in THROUGHPUT_CASES:
    globals()[f"resend_back_to_back_{_cap}_{_mss}"] = throughput_test(_cap, _mss)


# TIME_WAIT

@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def time_wait_fin_again(dut):
    """A FIN that the peer sends again in TIME_WAIT is acknowledged and starts the TIME_WAIT time again."""
    rng = random.Random(SEED + 6)
    wait = 100
    env = await setup(dut, SEED + 6, timers={"time_wait_time": wait})
    await env.write_template(0, 0, message(rng, 64))
    conn = connection(env)
    info = env.sessions[0]
    model = sm.TimeWait(wait)
    await env.send_order(0, 0, decision=COMMIT, decision_cycle=4)
    await env.sleep(1000)
    faults = env.check_orders()
    if await env.command(m.CMD_CLOSE, 0) != m.CMD_DONE:
        faults.append("close refused")
    fin = await env.wait_segment(0, ("fin",), 0, 5000, "our FIN")
    await env.sleep(1000)

    # The peer closes; the engine acknowledges its FIN and enters TIME_WAIT
    env.peer.send_fin(conn, cycle=env.cycle)
    ack = await env.wait_segment(0, ("ack",), fin.cycle + 1, 5000, "the ACK of the peer FIN")
    entered = env.rx.sent[-1].end_cycle + 11
    model.fin(entered)
    state = await env.session_state(0)
    if state != m.TIME_WAIT:
        faults.append(f"state {state} after the peer FIN, expected TIME_WAIT")
    env.log(f"TIME_WAIT entered in cycle {entered}, ACK {ack.ack:08x} in cycle {ack.cycle}")

    # The peer's connection is gone, so it sees no more frames; the FIN is sent again 60 us in
    env.peer.to_peer.drop_if = lambda frame: True
    await env.wait_until(lambda: env.cycle >= entered + env.tick.cycles(60), env.tick.cycles(80), "60 us", step=32)
    again = peer_frame(env, conn, m.FIN | m.ACK, seq=m.seq_add(conn.snd_nxt, -1))
    sent = inject(env, again, "FIN again")
    await env.wait_until(lambda: sent.end_cycle >= 0, 2000, "the second FIN", step=4)
    restarted = sent.end_cycle + 11
    if model.fin(restarted) != "ack":
        raise AssertionError("the model does not acknowledge a FIN in TIME_WAIT")
    reply = await env.wait_segment(0, ("ack",), sent.start_cycle, 2000, "the ACK of the second FIN")
    # Our FIN took the sequence number after the committed bytes
    snd_nxt = m.seq_add(info.next_seq, 1)
    if reply.ack != conn.snd_nxt or reply.seq != snd_nxt or reply.flags != m.ACK:
        faults.append(f"second FIN answered with flags {reply.flags:02x} seq {reply.seq:08x} ack {reply.ack:08x},"
                      f" expected an ACK at {snd_nxt:08x} of {conn.snd_nxt:08x}")
    env.log(f"second FIN took effect in cycle {restarted}, acknowledged in cycle {reply.cycle}")

    # Poll the state until it leaves TIME_WAIT
    earliest, latest = model.expiry_window(env.tick, 300)
    closed = None
    while env.cycle < latest + env.tick.cycles(20):
        await env.sleep(100)
        state = await env.session_state(0)
        if state == m.CLOSED:
            closed = env.cycle
            break
        if state != m.TIME_WAIT:
            faults.append(f"state {state} in TIME_WAIT")
            break
    first_end = entered + env.tick.window(wait)[1]
    if closed is None:
        faults.append(f"still not CLOSED {wait + 20} us after the second FIN")
    else:
        env.log(f"CLOSED seen in cycle {closed}: {closed - entered} cycles after TIME_WAIT began,"
                f" {closed - restarted} after the second FIN")
        if closed < earliest:
            faults.append(f"CLOSED in cycle {closed}, {closed - restarted} cycles after the second FIN; the"
                          f" restarted TIME_WAIT ends no earlier than cycle {earliest}"
                          f"{' (the first TIME_WAIT time ran out)' if closed <= first_end + 400 else ''}")
        faults += env.timing("TIME_WAIT after the second FIN", restarted, closed, wait, late=300)
    later = [s for s in env.engine_segments(0, None, reply.cycle + 1)]
    if later:
        faults.append(f"{len(later)} frames after the ACK of the second FIN")
    env.finish("time_wait_fin_again", extra=faults, peer=False)


# Transmit timer under refusals for credit

class Refusals:
    """Triggers on one session once a microsecond, and back to back inside dense windows.

    Each trigger is expected to be refused for credit; the watcher runs in the cycle loop.
    """

    def __init__(self, env, session, template):
        self.env = env
        self.session = session
        self.template = template
        self.period = env.tick.cycles(1)
        self.dense = []
        self.orders = []
        self.running = True
        self.next = env.cycle + 1
        self.phase = None
        self.paused = False

    def watch(self, cycle):
        if not self.running:
            return True
        env = self.env
        if self.paused:
            return False
        if self.phase is not None:
            # Locked to a tick of a whole number of cycles, at one phase of it
            due = cycle % self.period == self.phase
        else:
            due = cycle >= self.next or any(start <= cycle <= end for start, end in self.dense)
        if env.strategy.idle() and due:
            self.orders.append(env.order(self.session, self.template, decision=COMMIT, decision_cycle=4))
            self.next = cycle + self.period
        return False

    def faults(self):
        wrong = [o for o in self.orders if o.final is not None and o.final.code != m.REFUSED_CREDIT]
        return [f"trigger at cycle {o.t0}: {o.final}, expected REFUSED_CREDIT" for o in wrong[:4]]


async def expiry_under_refusals(env, refusals, what, session, kinds, start, us, faults):
    """Refuse densely from 3 us before a deadline until the expiry shows; check it keeps the bound."""
    deadline = start + env.tick.cycles(us)
    refusals.dense.append((deadline - env.tick.cycles(3), deadline + env.tick.cycles(10)))
    before = len(refusals.orders)
    try:
        item = await env.wait_segment(session, kinds, start + 1, env.tick.cycles(us + 30), what, step=8)
    except AssertionError:
        faults.append(f"{what}: nothing {us + 30} us after cycle {start} with {len(refusals.orders) - before}"
                      f" refusals meanwhile, due {us} us after it")
        return None
    refused = sum(1 for o in refusals.orders[before:] if o.t0 is not None and o.t0 < item.cycle)
    env.log(f"{what}: {refused} refusals for credit between the arm and the expiry")
    # A use chosen again after a refusal may start up to 1 us late, on top of the wheel's bound
    faults += env.timing(what, start, item.cycle, us, late=env.tick.cycles(1) + 300)
    return item


async def refusals_at_every_phase(env, conn, schedule, per_us, faults):
    """With a microsecond of per_us cycles, lock one refusal a microsecond to each phase of the tick in turn
    while the RTO and then the probe are due. Returns the cycles past each deadline."""
    refusals = Refusals(env, 0, 0)
    refusals.period = per_us
    schedule.watch(refusals.watch)
    late = {}
    for phase in range(per_us):
        refusals.paused = True
        env.peer.to_engine.loss = 1.0
        order = await env.send_order(0, 0, decision=COMMIT, decision_cycle=4)
        faults += env.check_orders()
        if order.final.code != m.COMMITTED:
            regs = await env.session_registers(0)
            faults.append(f"phase {phase}: the order that fills the window ended {order.final}, session"
                          f" registers {regs}, peer window {conn.window}")
            env.log(faults[-1])
            break
        refusals.phase = phase
        refusals.paused = False
        resend = await expiry_under_refusals(env, refusals, f"RTO at phase {phase}", 0, ("retransmit",),
                                             order.frame.end_cycle, 50, faults)
        env.peer.to_engine.loss = 0.0
        if resend is None:
            break
        late[("RTO", phase)] = resend.cycle - order.frame.end_cycle - env.tick.cycles(50)
        await env.wait_until(lambda: conn.rcv_nxt == env.sessions[0].next_seq, 2000, "the peer's data", step=4)

        # An ACK of everything with a zero window starts the probe at the RTO
        env.peer.set_window(conn, 0, cycle=env.cycle)
        await env.wait_until(lambda: env.rx.idle() and not env.peer.outbox, 2000, "the zero-window ACK", step=4)
        acked = env.rx.sent[-1].end_cycle + 11
        probe = await expiry_under_refusals(env, refusals, f"probe at phase {phase}", 0, ("probe",), acked, 50,
                                            faults)
        if probe is None:
            break
        late[("probe", phase)] = probe.cycle - acked - env.tick.cycles(50)
        refusals.paused = True
        await env.wait_for(lambda: env.strategy.idle(), 200, "the last refusal")
        env.peer.set_window(conn, 64, cycle=env.cycle)
        await env.wait_until(lambda: env.rx.idle() and not env.peer.outbox, 2000, "the window update", step=4)
        await env.cycles(20)
    refusals.running = False
    await env.cycles(50)
    faults += refusals.faults()
    env.log(f"cycles past the deadline with a {per_us}-cycle microsecond, by use and phase: {late}")
    env.log(f"{len(refusals.orders)} refusals in all with the sped-up tick")


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def timer_under_refusals(dut):
    """Refusals for credit every microsecond while the RTO and then the zero-window probe of the session are
    due: with a sped-up tick one refusal a microsecond at each phase of it in turn, and with the 1 us tick one
    a microsecond and back to back around each deadline. Every expiry keeps the specification's bound."""
    rng = random.Random(SEED + 3)
    per_us = 20
    # Set the fast tick before any timer runs: lowering the modulus below the phase ticks in every cycle
    timers = dict(FAST_RTO, tick_increment=64, tick_modulus=64 * per_us)
    env = await setup(dut, SEED + 3, timers=timers, fast=False,
                      peer=lambda s: PeerOptions(isn=rng.getrandbits(32), window=64))
    await env.write_template(0, 0, message(rng, 64))
    conn = connection(env)
    info = env.sessions[0]
    schedule = Schedule(env)
    faults = []
    await refusals_at_every_phase(env, conn, schedule, per_us, faults)

    # Let an expiry that the refusals held back go, and take the ACK of everything with the window open
    env.peer.to_engine.loss = 0.0
    env.peer.set_window(conn, 64, cycle=env.cycle)
    await env.wait_until(lambda: conn.rcv_nxt == info.next_seq, env.tick.cycles(1000), "the peer's data", step=16)
    await env.sleep(400)
    env.peer.ack_now(conn, cycle=env.cycle)
    await env.sleep(400)

    # Back to the 1 us tick; the RTO runs from the order's last beat and triggers are refused all along
    await env.configure_timers(tick_increment=64, tick_modulus=20625)
    env.peer.to_engine.loss = 1.0
    order = await env.send_order(0, 0, decision=COMMIT, decision_cycle=4)
    faults += env.check_orders()
    regs = await env.session_registers(0)
    if regs["credit"] != 0:
        faults.append(f"credit {regs['credit']} after filling the peer's window, expected 0")
    if order.final.code != m.COMMITTED:
        env.finish("timer_under_refusals", extra=faults + [f"the order that fills the window ended {order.final}"],
                   peer=False, allowed=WINDOW_WARNINGS + LOSS_WARNINGS)
    refusals = Refusals(env, 0, 0)
    schedule.watch(refusals.watch)
    resend = await expiry_under_refusals(env, refusals, "RTO", 0, ("retransmit",), order.frame.end_cycle, 50, faults)

    # An ACK of everything with a zero window leaves nothing outstanding and starts the probe at the RTO
    env.peer.to_engine.loss = 0.0
    if resend is not None:
        await env.wait_until(lambda: conn.rcv_nxt == info.next_seq, 5000, "the peer's data", step=4)
    env.peer.set_window(conn, 0, cycle=env.cycle)
    await env.wait_until(lambda: env.rx.idle() and not env.peer.outbox, 5000, "the zero-window ACK", step=4)
    acked = env.rx.sent[-1].end_cycle + 11
    regs = await env.session_registers(0)
    if regs["snd_una"] != info.next_seq:
        faults.append(f"SND.UNA {regs['snd_una']:08x} after the ACK, expected {info.next_seq:08x}")
    probe = await expiry_under_refusals(env, refusals, "zero-window probe", 0, ("probe",), acked, 50, faults)

    # The probe interval doubles while the window stays closed
    if probe is not None:
        await expiry_under_refusals(env, refusals, "second probe", 0, ("probe",), probe.cycle, 100, faults)
    refusals.running = False
    await env.cycles(50)
    faults += refusals.faults()
    env.log(f"{len(refusals.orders)} refusals in all with the 1 us tick")
    env.finish("timer_under_refusals", extra=faults, peer=False, allowed=WINDOW_WARNINGS + LOSS_WARNINGS)


# Delayed ACK against an ACK report

def peer_data(env, conn, data, cycle):
    """Make the peer's next data segment and account for it as the peer model does."""
    frame = peer_frame(env, conn, m.ACK | m.PSH, payload=data)
    conn.send_buffer += bytes(data)
    conn.snd_nxt = m.seq_add(conn.snd_nxt, len(data))
    conn.last_send_cycle = cycle
    return frame


async def delayed_ack_round(env, schedule, rng, variant, offset, per_us, lead):
    """Send new in-order data so that it takes effect offset cycles from the start of a frame carrying RCV.NXT.

    The frame is an order triggered in cycle zero ("order"), the immediate ACK of an old segment that takes
    effect in cycle zero ("ack"), or the delayed ACK of an earlier small segment that takes effect in cycle
    zero ("delack"). lead is the cycles from zero to that frame's first beat, measured once. Returns the
    faults of the round and (data effect - frame start, frame carries the data, frames acknowledging it).
    """
    conn = connection(env)
    # Cycle zero sits at one phase of the whole-cycle microsecond, so timer frames keep their lead
    zero = env.cycle + 200
    zero += -zero % per_us
    sent = []
    if variant == "order":
        schedule.at(zero - 1, lambda c: env.order(0, 0, decision=COMMIT, decision_cycle=4))
    elif variant == "ack":
        stale = peer_frame(env, conn, m.ACK | m.PSH, seq=m.seq_add(conn.snd_nxt, -6), payload=bytes(6))
        schedule.at(zero - 26, lambda c: sent.append(inject(env, stale, "old data")))
    else:
        first = peer_data(env, conn, message(rng, 8), env.cycle)
        schedule.at(zero - 27, lambda c: sent.append(inject(env, first, "first data")))
    data = message(rng, 8)
    frame = peer_data(env, conn, data, env.cycle)
    received = conn.snd_nxt
    beats = (len(frame) + 3) // 4
    start = zero + lead + offset - 11 - (beats - 1)
    # Receive frames start at least 16 cycles apart
    if variant != "order" and start < zero - 26 + 16:
        start = zero - 26 + 16
    schedule.at(start - 1, lambda c: sent.append(inject(env, frame, "new data")))
    await env.wait_for(lambda: len(sent) == (1 if variant == "order" else 2) and env.rx.idle(), 2000, "the data")
    effect = sent[-1].end_cycle + 11
    await env.sleep(env.tick.cycles(30))
    await env.wait_for(lambda: env.mac.current is None, 2000, "a quiet line")

    # The frame that meets the data, and every frame that acknowledges the data
    frames = env.engine_segments(0, None, zero - 60)
    kind = "order" if variant == "order" else "ack"
    carrier = [s for s in frames if s.kind == kind]
    if not carrier:
        return [f"{variant} at {offset}: no {kind} frame to meet the data"], None
    first_frame = carrier[0]
    carrying = [s for s in frames if s.ack == received]

    # The model: the data arms the delayed ACK, and a frame carrying its acknowledgment cancels it
    model = sm.DelayedAck(env.timers["delack_time"], env.sessions[0].mss)
    if model.arrive(len(data), True) != "delay":
        raise AssertionError("the model does not delay the ACK of a small in-order segment")
    if first_frame.ack == received:
        model.sent()
    expected = (1 if model.pending else 0) + int(first_frame.ack == received)
    faults = []
    if len(carrying) != expected:
        shown = [(s.kind, s.cycle - effect) for s in carrying]
        faults.append(f"{variant} at {offset}: data took effect in cycle {effect}, the {kind} frame from cycle"
                      f" {first_frame.cycle} {'carries' if first_frame.ack == received else 'does not carry'} its"
                      f" acknowledgment, and {len(carrying)} frames acknowledge it (kind, cycles after the data:"
                      f" {shown}); the model expects {expected}")
    return faults, (effect - first_frame.cycle, first_frame.ack == received, len(carrying))


@cocotb.test(timeout_time=WATCHDOG_MS * 2, timeout_unit="ms")
async def delayed_ack_meets_report(dut):
    """New in-order data swept across the cycles in which an order, an immediate ACK or a delayed ACK carrying
    RCV.NXT is sent: exactly one frame acknowledges the data, either that frame or the delayed ACK."""
    rng = random.Random(SEED + 4)
    per_us = 40
    # A microsecond of a whole number of cycles keeps timer frames at one phase; set it before any timer runs
    timers = {"delack_time": 5, "tick_increment": 64, "tick_modulus": 64 * per_us}
    env = await setup(dut, SEED + 4, timers=timers, pacing=False)
    env.peer.rto_cycles = env.tick.cycles(400)
    await env.write_template(0, 0, message(rng, 64))
    schedule = Schedule(env)
    faults = []
    rounds = 0
    for variant, offsets in (("order", range(-45, 8)), ("ack", range(-20, 40)), ("delack", range(-40, 10))):
        # Measure the frame's lead over cycle zero once, with the data well behind the frame
        _, outcome = await delayed_ack_round(env, schedule, rng, variant, 400, per_us, 0)
        lead = 400 - outcome[0]
        env.log(f"{variant}: the frame starts {lead} cycles after cycle zero")
        seen = set()
        for offset in offsets:
            round_faults, outcome = await delayed_ack_round(env, schedule, rng, variant, offset, per_us, lead)
            if outcome is None:
                faults += round_faults
                continue
            # Offsets that the receive spacing moves to the same cycle are counted once
            if outcome[0] in seen:
                continue
            seen.add(outcome[0])
            rounds += 1
            faults += round_faults
            env.log(f"{variant} at {offset}: (data effect - frame start, frame carries the data, frames"
                    f" acknowledging it) = {outcome}{' FAULT' if round_faults else ''}")
    # The orders' acknowledgments depend on where the data fell, so only their results are checked here
    faults += [f"order at t0 {o.t0}: {o.final}" for o in env.orders if o.final is None or o.final.code != m.COMMITTED]
    env.log(f"{rounds} rounds, {len(faults)} faults")
    env.finish("delayed_ack_meets_report", extra=faults, peer=False, allowed=LOSS_WARNINGS)


# Counters against the model

COUNTER_ABORTED = 4 * m.ORDERS_ABORTED
COUNTER_FAST = 4 * m.FAST_RETRANSMITS

# Cycles allowed between a fast retransmit's third duplicate ACK and its count, for the segment's build
FAST_COUNT_CYCLES = 2000

# Cycles allowed between a result on the port and its count
RESULT_COUNT_CYCLES = 4


class CounterRun:
    """Episodes of loss and of order races on several sessions, and counter reads checked against the model."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.faults = []
        self.reads = []
        self.spans = {}
        self.deaf = {}
        self.drops = {}
        self.reached = {"fast": 0, "go-back": 0, "race read": 0}
        self.running = True
        env.peer.to_engine.drop_if = self._to_engine_lost
        env.peer.to_peer.drop_if = self._to_peer_lost

    # Link faults of the episodes

    def _to_engine_lost(self, frame):
        """Frames to a deaf session are lost until its go-back starts on the line."""
        seg = m.parse_frame(frame)
        entry = self.deaf.get(seg.dport)
        if entry is None:
            return False
        session, since = entry
        if self.env.engine_segments(session, ("retransmit",), since):
            del self.deaf[seg.dport]
            return False
        return True

    def _to_peer_lost(self, frame):
        seg = m.parse_frame(frame)
        key = (seg.sport, seg.seq)
        if seg.payload and self.drops.get(key, 0) > 0:
            self.drops[key] -= 1
            return True
        return False

    # The model of the two counters

    def fast_events(self, session):
        """Fast retransmits of a session so far as (earliest, latest, certain) count events."""
        env = self.env
        info = env.sessions[session]
        writes = [(s.end_cycle, m.seq_add(s.seq, len(s.payload))) for s in env.engine_segments(session, ("order",))]
        segments = []
        for frame in env.rx.sent:
            seg = m.parse_frame(frame.data)
            if seg is not None and seg.dport == info.local_port and seg.sport == info.remote_port:
                segments.append((frame.end_cycle + 11, seg))
        outcomes = sm.fast_retransmits(info.first_seq, info.first_seq, info.peer.window, info.peer.isn,
                                       info.first_seq, writes, segments, self.spans.get(session, []))
        return [(cycle, cycle + FAST_COUNT_CYCLES, outcome == "fast") for cycle, outcome in outcomes
                if outcome in ("fast", "either")], outcomes

    def aborted_events(self, session):
        """Final ABORTED results of orders without a forced abort, as count events."""
        return [(o.final.cycle - RESULT_COUNT_CYCLES, o.final.cycle + RESULT_COUNT_CYCLES, True)
                for o in self.env.orders if o.session == session and o.final is not None
                and o.final.code == m.ABORTED and o.forced is None]

    async def read(self, session, offset, what=""):
        """Read a counter and check it against the events before and during the read."""
        env = self.env
        start = env.cycle
        value = await env.counter(session, offset)
        end = env.cycle
        events = self.fast_events(session)[0] if offset == COUNTER_FAST else self.aborted_events(session)
        low = sum(1 for earliest, latest, certain in events if certain and latest < start)
        high = sum(1 for earliest, latest, certain in events if earliest <= end)
        name = "FAST_RETRANSMITS" if offset == COUNTER_FAST else "ORDERS_ABORTED"
        self.reads.append((session, name, start, end, value, low, high))
        text = f"cycle {start}: session {session} {name} read {value}, model {low}" + \
            (f" to {high}" if high != low else "") + (f" ({what})" if what else "")
        env.log(text)
        if not low <= value <= high:
            self.faults.append(text)
        return value, low, high

    async def reader(self):
        while self.running:
            await self.env.sleep(self.rng.randrange(150, 1500))
            session = self.rng.randrange(4)
            await self.read(session, self.rng.choice((COUNTER_ABORTED, COUNTER_FAST)))

    # Episodes

    async def quiet(self, session):
        """Wait until every byte of the session reached the peer and its ACK had time to land."""
        env = self.env
        conn = connection(env, session)
        edge = env.sent_edge.get(session, env.sessions[session].first_seq)
        await env.wait_until(lambda: conn.rcv_nxt == env.sent_edge.get(session, edge), env.tick.cycles(600),
                             f"session {session} to be acknowledged", step=32)
        await env.sleep(600)

    async def fast_retransmit(self, session, template, count=6):
        """Lose the first of count orders once; the later ones draw duplicate ACKs and a fast retransmit."""
        env = self.env
        info = env.sessions[session]
        hole = env.sent_edge.get(session, info.first_seq)
        self.drops[(info.local_port, hole)] = 1
        orders = [env.order(session, template, decision=COMMIT, decision_cycle=4) for _ in range(count)]
        await wait_orders(env, orders)
        await self.quiet(session)
        env.log(f"session {session}: fast retransmit episode at {hole:08x} over")

    async def go_back(self, session, template, count=20):
        """Lose every ACK and the first segment twice: the RTO go-back draws duplicate ACKs while it runs."""
        env = self.env
        info = env.sessions[session]
        hole = env.sent_edge.get(session, info.first_seq)
        since = env.cycle
        self.drops[(info.local_port, hole)] = 2
        self.deaf[info.local_port] = (session, since)
        orders = [env.order(session, template, decision=COMMIT, decision_cycle=4) for _ in range(count)]
        await wait_orders(env, orders)
        edge = env.sent_edge[session]
        first = await env.wait_segment(session, ("retransmit",), since, env.tick.cycles(120), "the go-back")
        span = sm.GoBackSpan(first.cycle)
        self.spans.setdefault(session, []).append(span)
        last = await env.wait_segment(session, ("retransmit",), first.cycle, 100000, "the go-back's last segment")
        while m.seq_add(last.seq, len(last.payload)) != edge:
            last = await env.wait_segment(session, ("retransmit",), last.cycle + 1, 100000,
                                          "the go-back's last segment")
        span.end = last.cycle
        env.log(f"session {session}: go-back from cycle {span.start} to {span.end}")

        # The next expiry resends the hole, and the ACK of everything ends that go-back early
        second = await env.wait_segment(session, ("retransmit",), span.end + 1, env.tick.cycles(250),
                                        "the second go-back")
        await self.quiet(session)
        resent = env.engine_segments(session, ("retransmit",), second.cycle)
        self.spans[session].append(sm.GoBackSpan(second.cycle, resent[-1].cycle))
        env.log(f"session {session}: go-back episode at {hole:08x} over")

    async def race(self, session, template, stall=400, open_cycles=900):
        """An order aborted at its trigger waits for the line while the next one is force-aborted; read
        ORDERS_ABORTED between the first one's result and the second one's decision."""
        env = self.env
        first = env.order(session, template, decision=ABORT, decision_cycle=0)
        second = env.order(session, template, fields=[Field(50, self.rng.getrandbits(32), cycle=0)],
                           decision=COMMIT, decision_cycle=open_cycles)

        def hold_the_line(cycle):
            if first.t0 is None:
                return False
            env.mac.gap = max(env.mac.gap, stall)
            return True

        self.schedule.watch(hold_the_line)
        await env.wait_for(lambda: first.final is not None, 20000, "the first order of the race")
        # Read once the first result has surely been counted and while the second order is still open
        await env.cycles(30)
        await self.read(session, COUNTER_ABORTED, "race")
        if second.forced is not None and first.final.cycle > second.forced.cycle and second.final is None:
            self.reached["race read"] += 1
        await wait_orders(env, [second])

    async def random_orders(self, sessions, count):
        env = self.env
        rng = self.rng
        for _ in range(count):
            session = rng.choice(sessions)
            kind = rng.choice(("commit", "commit", "commit", "abort", "range", "deadline", "undecided"))
            length = env.descriptors[(session, 0)][0]
            beats = (m.HEADER_BYTES + length + 3) // 4
            if kind == "commit":
                order = env.order(session, 0, decision=COMMIT, decision_cycle=rng.randrange(2, 12))
            elif kind == "abort":
                order = env.order(session, 0, decision=ABORT, decision_cycle=rng.randrange(0, beats))
            elif kind == "range":
                order = env.order(session, 0, fields=[Field(rng.choice((50, 52)), rng.getrandbits(32),
                                                            cycle=rng.randrange(3))],
                                  decision=COMMIT, decision_cycle=8)
            elif kind == "deadline":
                order = env.order(session, 0, fields=[Field(100, rng.getrandbits(32), at_beat=22)],
                                  decision=COMMIT, decision_beat=beats - 3)
            else:
                order = env.order(session, 0, decision=COMMIT, decision_cycle=beats + 30)
            await wait_orders(env, [order])
            await env.sleep(rng.randrange(20, 600))


@cocotb.test(timeout_time=WATCHDOG_MS * 3, timeout_unit="ms")
async def counters_against_model(dut):
    """Random orders with commits, strategy and forced aborts on several sessions, losses that cause go-backs
    and fast retransmits, and reads at random times: every read of FAST_RETRANSMITS and ORDERS_ABORTED
    matches the model."""
    rng = random.Random(SEED + 5)
    timers = {"rto_min": 50, "rto_initial": 50, "rto_max": 200, "retry_limit": 30}
    env = await setup(dut, SEED + 5, sessions=(), timers=timers)
    for session, mss in ((0, 1460), (1, 1460), (2, 64), (3, 1460)):
        await env.open_session(session, mss=mss)
        await env.clear_counters(session, (COUNTER_ABORTED, COUNTER_FAST))
    await env.write_template(0, 0, message(rng, 120))
    await env.write_template(1, 1, message(rng, 200))
    await env.write_template(2, 0, message(rng, 64))
    await env.write_template(3, 0, message(rng, 100))
    env.mac.backpressure = 0.03
    run = CounterRun(env, rng)
    run.schedule = Schedule(env)
    reader = cocotb.start_soon(run.reader())

    async def losses_on_one():
        for _ in range(3):
            await run.fast_retransmit(1, 1)
            await env.sleep(rng.randrange(500, 3000))

    async def losses_on_two():
        for _ in range(2):
            await run.go_back(2, 0)
            await env.sleep(rng.randrange(500, 3000))

    async def races_and_orders():
        for _ in range(3):
            await run.random_orders((0, 3), 8)
            await run.race(0, 0)

    tasks = [cocotb.start_soon(job()) for job in (losses_on_one, losses_on_two, races_and_orders)]
    for task in tasks:
        await task
    run.running = False
    await reader
    await env.drain(timeout=200000)

    # Read every counter once more at the end, then check every order and stream against the model
    for session in range(4):
        for offset in (COUNTER_ABORTED, COUNTER_FAST):
            await run.read(session, offset, "end")
    faults = run.faults + env.check_orders()
    for session in range(4):
        faults += env.check_stream(session, sm.max_payload(env.sessions[session].mss, 1518))
    for session in (1, 2):
        outcomes = run.fast_events(session)[1]
        env.log(f"session {session}: third duplicate ACKs {outcomes}")
        for _, outcome in outcomes:
            run.reached[outcome] = run.reached.get(outcome, 0) + 1
    env.log(f"{len(run.reads)} counter reads, cases reached {run.reached}")
    for case in ("fast", "go-back", "race read"):
        if not run.reached.get(case):
            faults.append(f"the run did not reach the case {case}")
    env.finish("counters_against_model", extra=faults, allowed=LOSS_WARNINGS)
