# Line sharing after early decisions and cut frames

import os
import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb import mac  # noqa: E402
from tb import model as m  # noqa: E402
from tb import sender_model as sm  # noqa: E402
from tb.env import (ABORT, COMMIT, RESULT_NAMES, RX_GAP_MIN, Field, ReadyHold, TopEnv, beats_of,  # noqa: E402
                    valid_gaps)
from tb.pcap import LOSS_WARNINGS, WINDOW_WARNINGS  # noqa: E402
from tb.peer import DROP, PeerOptions  # noqa: E402
from tb.stimulus import Schedule, connection  # noqa: E402

SEED = int(os.environ.get("COA_SEED", "53"))
WATCHDOG_MS = 40
ALLOWED = tuple(dict.fromkeys(LOSS_WARNINGS + WINDOW_WARNINGS))

# Cycles allowed for building a frame and for the wheel, on top of a timer (as the timer tests use)
BUILD_SLACK = 400


def message(rng, length):
    return bytes(rng.randrange(256) for _ in range(length))


def codes(order):
    return [RESULT_NAMES.get(r.code, r.code) for r in order.results]


def first_valid(order):
    """Cycle in which the order's first beat was valid, or None without a frame."""
    frame = order.frame
    return None if frame is None or isinstance(frame, str) else frame.first_valid[0]


async def setup(dut, seed, sessions=(0,), timers=None, peer=None):
    """Start on a MAC that is always ready, set the timers and open the sessions."""
    env = TopEnv(dut, seed=seed)
    env.mac.pacing = False
    await env.start()
    await env.configure()
    if timers:
        await env.configure_timers(**timers)
    for session in sessions:
        await env.open_session(session, peer_options=peer(session) if peer else None)
    env.log(f"setup done at cycle {env.cycle}, sessions {list(sessions)}")
    return env


def beat_faults(name, frame, first):
    """Beat k of an unstalled frame is valid in cycle first + k."""
    if frame is None or isinstance(frame, str):
        return [f"{name}: no frame on the line"]
    faults = []
    if frame.first_valid[0] != first:
        faults.append(f"{name}: first beat valid in cycle {frame.first_valid[0]}, expected {first}")
    late = [k for k, c in enumerate(frame.first_valid) if c != first + k]
    if late and not faults:
        faults.append(f"{name}: beats {late[:4]} not valid in cycle {first} + k")
    return faults


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def first_beat_after_refused_trigger(dut):
    """An order triggered behind a refused trigger starts in its own cycle 3 on an idle line.

    Session 1 has a zero peer window, so its trigger (decided in cycle 0, 1 or 2) is refused for
    credit. A 40-byte order of session 0 follows in cycle 1, 2 or 3 of it, as early as the ready
    allows. The line is idle and tready high, so the order's beat k is valid in its cycle 3 + k, and
    its handshake comes by cycle 3 of the refused trigger, when the ready is high again.
    """
    env = await setup(dut, SEED, sessions=(0, 1))
    rng = random.Random(SEED)
    faults = []
    await env.write_template(0, 0, message(rng, 40))
    await env.write_template(1, 0, message(rng, 40))

    faults += await env.close_window(1)

    for decided in (0, 1, 2):
        for offset in range(decided + 1, 4):
            await env.cycles(20)
            refused = env.order(1, 0, decision=COMMIT, decision_cycle=decided)
            order = env.order(0, 0, decision=COMMIT, decision_cycle=4, delay=offset - decided - 1)
            await env.wait_order(refused)
            await env.wait_order(order)
            await env.drain()
            faults += env.check_orders([refused, order])
            name = f"refused trigger decided in cycle {decided}, next presented in its cycle {offset}"
            handshake = order.t0 - refused.t0
            start = first_valid(order) - order.t0 if first_valid(order) is not None else None
            env.log(f"{name}: {codes(refused)} then {codes(order)}, handshake in cycle {handshake},"
                    f" first beat in its cycle {start}")
            if [r.code for r in refused.results] != [m.REFUSED_CREDIT]:
                faults.append(f"{name}: first trigger gave {codes(refused)}, expected REFUSED_CREDIT")
            if [r.code for r in order.results] != [m.COMMITTED]:
                faults.append(f"{name}: order gave {codes(order)}, expected COMMITTED")
            if not offset <= handshake <= 3:
                faults.append(f"{name}: handshake in cycle {handshake} of the refused trigger, expected"
                              f" {offset} to 3")
            faults += beat_faults(name, order.frame, order.t0 + 3)
    env.finish("first_beat_after_refused_trigger", extra=faults, allowed=ALLOWED)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def staged_order_behind_one_beat_abort(dut):
    """An order aborted in cycle 0, 1 or 2 is one beat in its cycle 3, and the next order follows it at once.

    The second order is presented in cycle 1 to 4 of the first, as early as the ready allows. Its
    first beat is valid in the cycle after the aborted beat, or in its own cycle 3 if that is later,
    and no MAC-ready cycle passes idle while it waits.
    """
    env = await setup(dut, SEED + 1)
    rng = random.Random(SEED + 1)
    faults = []
    await env.write_template(0, 0, message(rng, 100))
    await env.write_template(0, 1, message(rng, 64))
    for aborted in (0, 1, 2):
        for offset in range(aborted + 1, 5):
            await env.cycles(20)
            gaps = env.gap_cycles
            env.measure_gaps = True
            first = env.order(0, 0, decision=ABORT, decision_cycle=aborted)
            second = env.order(0, 1, decision=COMMIT, decision_cycle=4, delay=offset - aborted - 1)
            await env.wait_order(first)
            await env.wait_order(second)
            await env.drain()
            env.measure_gaps = False
            faults += env.check_orders([first, second])
            name = f"abort in cycle {aborted}, next presented in cycle {offset}"
            cut = first.frame
            if cut is None or isinstance(cut, str):
                faults.append(f"{name}: the aborted order sent no frame")
                continue
            handshake = second.t0 - first.t0
            expected = max(second.t0 + 3, cut.end_cycle + 1)
            env.log(f"{name}: aborted frame of {cut.beats} beats from cycle {cut.first_valid[0] - first.t0}"
                    f" ({cut.status}), next handshake in cycle {handshake}, its first beat in cycle"
                    f" {first_valid(second) - first.t0 if first_valid(second) is not None else None}, expected"
                    f" {expected - first.t0}")
            if [r.code for r in first.results] != [m.ABORTED]:
                faults.append(f"{name}: first order gave {codes(first)}, expected ABORTED")
            faults += beat_faults(f"{name}: aborted order", cut, first.t0 + 3)
            faults += beat_faults(f"{name}: next order", second.frame, expected)
            if env.gap_cycles != gaps:
                faults.append(f"{name}: {env.gap_cycles - gaps} MAC-ready cycles idle while the order waited,"
                              f" at {env.gap_log[-(env.gap_cycles - gaps):][:4]}")
    env.finish("staged_order_behind_one_beat_abort", extra=faults, allowed=ALLOWED)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def staged_order_behind_cut_frame(dut):
    """A staged order follows a frame cut during MAC backpressure in the next cycle.

    A 200-byte order starts on an idle line and the MAC holds tready low for 3 to 30 cycles from its
    cycle 9 (beat 6). During the stall the strategy aborts it, or a late field at offset 20 forces
    FORCED_RANGE and a commit is consumed in the same cycle, at the first stall cycle or 3 cycles
    before the end. The next order is triggered in the cycle after that decision and is staged. The
    held beat 6 and the cut beat 7 (tlast and tuser) are transferred when tready rises, and the
    staged order's first beat is valid in the next cycle, with no idle MAC-ready cycle.
    """
    env = await setup(dut, SEED + 2)
    rng = random.Random(SEED + 2)
    stall = ReadyHold(env)
    faults = []
    await env.write_template(0, 0, message(rng, 200))
    await env.write_template(0, 1, message(rng, 64))
    cases = 0
    for kind in ("abort", "forced"):
        for length in range(3, 31):
            for at in sorted({9, 9 + length - 3}):
                await env.cycles(20)
                gaps = env.gap_cycles
                env.measure_gaps = True
                if kind == "abort":
                    cut = env.order(0, 0, decision=ABORT, decision_cycle=at)
                else:
                    cut = env.order(0, 0, fields=[Field(20, rng.getrandbits(32), cycle=at)], decision=COMMIT,
                                    decision_cycle=at)
                stall.hold(9, length, cut)
                staged = env.order(0, 1, decision=COMMIT, decision_cycle=4)
                await env.wait_order(cut)
                await env.wait_order(staged)
                await env.drain()
                env.measure_gaps = False
                stall.release()
                cases += 1
                faults += env.check_orders([cut, staged])
                name = f"{kind} in cycle {at} of a {length}-cycle stall"
                frame = cut.frame
                if frame is None or isinstance(frame, str) or staged.frame is None or isinstance(staged.frame, str):
                    faults.append(f"{name}: a frame is missing")
                    continue
                want = [m.FORCED_RANGE, m.ABORTED] if kind == "forced" else [m.ABORTED]
                if [r.code for r in cut.results] != want:
                    faults.append(f"{name}: cut order gave {codes(cut)}")
                if frame.beats != 8 or frame.beat_cycles[-2:] != [cut.t0 + 9 + length, cut.t0 + 10 + length]:
                    faults.append(f"{name}: cut frame of {frame.beats} beats, last two transferred in cycles"
                                  f" {[c - cut.t0 for c in frame.beat_cycles[-2:]]}, expected 8 beats and"
                                  f" {[9 + length, 10 + length]}")
                if staged.t0 + 3 > frame.end_cycle + 1:
                    faults.append(f"{name}: next trigger in cycle {staged.t0 - cut.t0}, too late to be staged"
                                  f" behind the cut frame")
                first = staged.frame.first_valid[0]
                env.log(f"{name}: cut frame ended in cycle {frame.end_cycle - cut.t0}, staged order"
                        f" (handshake in cycle {staged.t0 - cut.t0}) first beat in cycle {first - cut.t0}")
                faults += beat_faults(f"{name}: staged order", staged.frame, frame.end_cycle + 1)
                if env.gap_cycles != gaps:
                    faults.append(f"{name}: {env.gap_cycles - gaps} MAC-ready cycles idle while the order waited,"
                                  f" at {env.gap_log[-(env.gap_cycles - gaps):][:4]}")
    env.log(f"{cases} cut-frame cases run")
    env.finish("staged_order_behind_cut_frame", extra=faults, allowed=ALLOWED)


def start_faults(env, orders, cap):
    """Each accepted order starts in its cycle 3, right after the frame ahead of it, and behind a
    background frame within the remainder of one capped frame plus 3 cycles."""
    faults = []
    bound = env.first_beat_bound(cap)
    for order in orders:
        frame = order.frame
        if frame is None or isinstance(frame, str):
            faults.append(f"order at t0 {order.t0}: no frame")
            continue
        allowed, _ = bound(frame, order.t0)
        if frame.first_valid[0] > allowed:
            faults.append(f"order at t0 {order.t0}: first beat in cycle {frame.first_valid[0] - order.t0},"
                          f" allowed {allowed - order.t0}")
    return faults


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def go_back_under_decided_retries(dut):
    """Retries committed in their handshake cycle and refused for credit let the go-back and an ACK leave.

    Peer window 200 bytes, RTO_MIN = RTO_MAX = RTO_INITIAL = 50 us, RETRY_LIMIT 255, DELACK_TIME 0.
    Two 100-byte orders fill the window and the peer loses both. The strategy then triggers a
    100-byte order again and again, each committed in its handshake cycle, as soon as the ready
    allows. A refusal never postpones the RTO, so the resent segment must leave within the RTO
    window of the first order's last beat (50 us, 1 us of arming and 2 us of wheel lateness, plus
    the build allowance). A data segment of the peer sent during the retries must be acknowledged
    within the build allowance of its last beat. Once the peer acknowledges the resend, a retry is
    accepted, all while the strategy retries.
    """
    rto = 50
    length = 100
    timers = {"rto_min": rto, "rto_max": rto, "rto_initial": rto, "retry_limit": 255, "delack_time": 0}
    env = await setup(dut, SEED + 3, timers=timers,
                      peer=lambda session: PeerOptions(isn=0x5EED0000, window=2 * length))
    rng = random.Random(SEED + 3)
    faults = []
    await env.write_template(0, 0, message(rng, length))
    conn = connection(env, 0)

    # Lose both orders on the way to the peer
    for _ in range(2):
        env.peer.to_peer.on_next(lambda frame: bool(m.parse_frame(frame).payload), DROP)
    lost = [env.order(0, 0, decision=COMMIT, decision_cycle=4) for _ in range(2)]
    for order in lost:
        await env.wait_order(order)
    faults += env.check_orders(lost)
    assert all(o.final.code == m.COMMITTED for o in lost), f"window not filled: {[codes(o) for o in lost]}"
    armed = lost[0].frame.end_cycle
    latest_resend = armed + env.tick.window(rto, BUILD_SLACK)[1]
    env.log(f"two orders lost, RTO armed in cycle {armed}, resend due by cycle {latest_resend}")

    # Retry at once after every refusal
    retries = []
    retrying = [True]

    def keep_retrying(cycle):
        while retrying[0] and len(env.strategy.pending) < 2:
            retries.append(env.order(0, 0, decision=COMMIT, decision_cycle=0))

    def accepted():
        return [o for o in retries if o.final is not None and not o.refused]

    start = env.cycle
    env.monitors.append(keep_retrying)

    # Send peer data during the retries
    await env.cycles(2000)
    data = message(rng, 20)
    env.peer.send_data(conn, data, cycle=env.cycle)
    data_ack = m.seq_add(conn.iss, 1 + len(conn.send_buffer))
    env.log(f"peer data sent in cycle {env.cycle}, {len(retries)} retries so far")

    deadline = latest_resend + 2 * BUILD_SLACK
    try:
        await env.wait_until(lambda: accepted() or env.cycle > deadline, deadline - env.cycle + 1000,
                             "a retry accepted", step=64)
    finally:
        retrying[0] = False
        env.monitors.remove(keep_retrying)
    stopped = env.cycle
    env.log(f"retries stopped in cycle {stopped} after {len(retries)} triggers,"
            f" {len(accepted())} accepted")

    # Let the resend reach the peer whether or not it left during the retries
    try:
        await env.wait_until(lambda: len(conn.delivered) >= 2 * length, env.tick.cycles(4 * rto),
                             "the lost orders at the peer", step=64)
    except AssertionError as error:
        faults.append(f"after the retries stopped: {error}")
    await env.drain(timeout=env.tick.cycles(4 * rto))
    faults += env.check_orders()

    # Check the retry outcomes and their rate
    before = [o for o in retries if o.t0 is not None and o.t0 < stopped]
    refused = [o for o in before if o.refused]
    wrong = [codes(o) for o in refused if o.final.code != m.REFUSED_CREDIT]
    spacing = sorted({b.t0 - a.t0 for a, b in zip(before, before[1:])})
    env.log(f"{len(refused)} refused retries, handshakes {spacing} cycles apart")
    if wrong:
        faults.append(f"{len(wrong)} retries refused for another reason, first {wrong[0]}")

    # Check the resend left while the strategy retried
    resent = env.engine_segments(0, ("retransmit",), start)
    if not resent:
        faults.append("no resent segment")
    else:
        first = resent[0]
        env.log(f"first resent segment in cycle {first.cycle}, {first.cycle - armed} cycles after the RTO was"
                f" armed, retries stopped in cycle {stopped}")
        faults += env.timing("resend under retries", armed, first.cycle, rto, late=BUILD_SLACK)
        if first.cycle > stopped:
            faults.append(f"resent segment only in cycle {first.cycle}, after the retries stopped in cycle"
                          f" {stopped}")

    # Check the ACK of the peer data left at once
    arrived = [f for f in env.rx.sent if getattr(m.parse_frame(f.data), "payload", b"")[:len(data)] == data]
    acks = [s for s in env.engine_segments(0) if s.flags & m.ACK and m.seq_diff(s.ack, data_ack) >= 0]
    if not arrived or not acks:
        faults.append(f"peer data {'not received' if not arrived else 'never acknowledged'}")
    else:
        delay = acks[0].cycle - arrived[0].end_cycle
        env.log(f"peer data acknowledged {delay} cycles after its last beat, by a frame of kind {acks[0].kind}")
        if delay > BUILD_SLACK:
            faults.append(f"peer data acknowledged {delay} cycles after its last beat, allowed {BUILD_SLACK}")

    # Check a retry was taken once the peer acknowledged the resend
    if not accepted() or min(o.t0 for o in accepted()) > stopped:
        faults.append(f"no retry accepted while the strategy retried (until cycle {stopped})")
    faults += start_faults(env, accepted(), m.BG_CAP_RESET)
    faults += env.check_stream(0, sm.max_payload(1460, m.BG_CAP_RESET))
    env.finish("go_back_under_decided_retries", extra=faults, allowed=ALLOWED)


# Frames ahead of a staged order behind a refusal, by template of session 0
AHEAD_MESSAGES = {1: 6, 0: 40, 2: 120}
BEHIND_TEMPLATE = 0

# Cycles from the last beat of an accepted RST to the session reset, and from the peer sending it
RESET_DELAY = 13
RST_TO_RESET = RX_GAP_MIN + mac.MIN_FRAME_BYTES // 4 + RESET_DELAY


def pause_ready(t0, pause):
    """MAC ready of an order's cycles with tready low for pause = (start, length) cycles from its cycle start."""
    if pause is None:
        return lambda cycle: True
    start, length = pause
    return lambda cycle: not t0 + start <= cycle < t0 + start + length


def line_schedule(first, beats, ready):
    """Valid and transfer cycles of a frame whose first beat is valid in cycle first, each later beat
    valid in the cycle after the beat before it is transferred."""
    valid, taken = [], []
    cycle = first
    for _ in range(beats):
        valid.append(cycle)
        while not ready(cycle):
            cycle += 1
        taken.append(cycle)
        cycle += 1
    return valid, taken


def cut_beats(valid, abort):
    """Beats of a frame aborted in cycle abort: the next beat loaded, valid after that cycle, is its last."""
    return next((j + 1 for j, cycle in enumerate(valid) if cycle > abort), len(valid))


def words(data):
    return [bytes(data[i:i + 4]) for i in range(0, len(data), 4)]


def frame_faults(name, frame, model, beats, cut=False):
    """Compare a frame with the model's bytes beat by beat, the kept lanes of a cut beat included, and
    check that tvalid stays high from its first beat to its last."""
    if frame is None or isinstance(frame, str):
        return [f"{name}: no frame on the line"]
    faults = []
    status = mac.ABORTED if cut else mac.OK
    if frame.status != status or frame.beats != beats:
        faults.append(f"{name}: frame ended {frame.status} after {frame.beats} beats, expected {beats} beats"
                      f" ending {status}")
    head = min(6, len(frame.data))
    if head < 4 or frame.data[:head] != model[:head]:
        faults.append(f"{name}: frame starts with {frame.data[:6].hex()}, not the destination MAC {model[:6].hex()}")
    got, want = words(frame.data), words(model)
    wrong = [k for k in range(min(len(got), len(want))) if got[k] != want[k][:len(got[k])]]
    if wrong:
        k = wrong[0]
        same = [j for j, word in enumerate(want) if word[:len(got[k])] == got[k]]
        faults.append(f"{name}: beat {k} carries {got[k].hex()}, model {want[k].hex()}"
                      f"{f' (model beat {same[0]})' if same else ''}, {len(wrong)} of {len(got)} beats differ")
    gaps = valid_gaps(frame)
    if gaps:
        faults.append(f"{name}: tvalid low before beats {gaps[:4]}")
    return faults


def timing_faults(name, frame, valid, taken, t0):
    """Check the cycles in which each beat was valid and transferred, counted from t0 in the messages."""
    if frame is None or isinstance(frame, str):
        return []
    faults = []
    seen = frame.first_valid[:len(valid)]
    late = [k for k, cycle in enumerate(seen) if cycle != valid[k]]
    if late:
        k = late[0]
        faults.append(f"{name}: beat {k} valid in cycle {seen[k] - t0}, expected {valid[k] - t0}")
    moved = [k for k, cycle in enumerate(frame.beat_cycles[:len(taken)]) if cycle != taken[k]]
    if moved and not late:
        k = moved[0]
        faults.append(f"{name}: beat {k} transferred in cycle {frame.beat_cycles[k] - t0}, expected {taken[k] - t0}")
    return faults


def reset_faults(env, name, order, reset):
    """Check an order committed in cycle 0 and force-aborted by a session reset in cycle reset against
    the model; returns the faults and the model's frame."""
    order.checked = True
    info = env.sessions[order.session]
    order.seq = info.next_seq
    expected = env.expected_order(order)
    expected.decide(True)
    expected.reset()
    faults = []
    got = [(r.code, r.session, r.seq, r.length) for r in order.results]
    if got != expected.results():
        faults.append(f"{name}: A gave {codes(order)} {got}, expected {expected.results()}")
    forced = order.forced
    if forced is not None and forced.cycle != reset + 1:
        faults.append(f"{name}: FORCED_RESET in cycle {forced.cycle - order.t0}, reset in {reset - order.t0}")
    return faults, expected.frame()


async def behind_refusal(env, stall, name, ahead, refused_at, abort=None, pause=None, reset=None):
    """Run an order A of session 0 on template ahead, a trigger R of session 1 in cycle refused_at of A,
    which is refused for credit, and an order B in cycle 3 of R, staged behind A.

    A, R and B are committed in their handshake cycles, except that an A with abort is aborted in that
    cycle. With reset, the peer resets session 0 so that the reset falls in that cycle of A, B is an
    order of session 2, and session 0 is opened again afterwards. pause holds tready low for (start,
    length) cycles from a cycle of A. Returns the faults and False when the engine stopped answering,
    after which no further case can run.
    """
    await env.cycles(20)
    decided = 0 if abort is None else abort
    lead = 0 if reset is None else max(0, RST_TO_RESET - reset)
    orders = []

    def queue(cycle):
        orders.append(env.order(0, ahead, decision=COMMIT if abort is None else ABORT, decision_cycle=decided,
                                delay=lead))
        orders.append(env.order(1, 0, decision=COMMIT, decision_cycle=0, delay=refused_at - decided - 1))
        orders.append(env.order(0 if reset is None else 2, BEHIND_TEMPLATE, decision=COMMIT, decision_cycle=0,
                                delay=2))
        if pause is not None:
            stall.hold(*pause, orders[0])
        if reset is not None:
            env.peer.send_rst(connection(env, 0), cycle=cycle + 1 + lead + reset - RST_TO_RESET)

    # Queue the orders and the RST in one cycle of the loop. An early reset needs the RST to leave
    # before the handshake of A, so its cycle cannot wait for that handshake.
    launch = env.cycle + 2
    Schedule(env).at(launch, queue)
    await env.wait_for(lambda: orders, 100, "the orders to be queued")
    front, refused, behind = orders
    faults = []
    alive = True
    try:
        for order in (front, refused, behind):
            await env.wait_order(order, timeout=4000)
        await env.drain(timeout=10000)
    except AssertionError as error:
        faults.append(f"{name}: {error}")
        alive = False
    finally:
        stall.release()
    if None in (front.t0, refused.t0, behind.t0):
        return faults + [f"{name}: handshakes in cycles {[front.t0, refused.t0, behind.t0]}"], False
    t0 = front.t0

    # Check every order against the model
    if reset is None:
        faults += env.check_orders([front, refused, behind])
        model = front.expected.frame() if front.expected is not None else None
    else:
        found, model = reset_faults(env, name, front, t0 + reset)
        faults += found + env.check_orders([refused, behind])
        rst = [f for f in env.rx.sent if f.start_cycle > launch and m.parse_frame(f.data).flags & m.RST]
        if not rst or rst[0].end_cycle + RESET_DELAY != t0 + reset:
            faults.append(f"{name}: RST ended in cycle {rst[0].end_cycle - t0 if rst else None}, planned"
                          f" {reset - RESET_DELAY}")

    # Check the handshakes came in the planned cycles
    if t0 != launch + 1 + lead:
        faults.append(f"{name}: A taken {t0 - launch - 1} cycles after it was queued, planned {lead}")
    if refused.t0 - t0 != refused_at:
        faults.append(f"{name}: R taken in cycle {refused.t0 - t0} of A, presented in cycle {refused_at}")
    if behind.t0 - refused.t0 != 3:
        faults.append(f"{name}: s_trig_ready low in cycle 3 of R, B retried and taken in its cycle"
                      f" {behind.t0 - refused.t0}")

    # Check the refusal
    if [r.code for r in refused.results] != [m.REFUSED_CREDIT]:
        faults.append(f"{name}: R gave {codes(refused)}, expected REFUSED_CREDIT")

    # Check A against its line schedule
    ready = pause_ready(t0, pause)
    valid, taken = line_schedule(t0 + 3, front.frame_beats, ready)
    cut = abort if reset is None else reset
    count = front.frame_beats if cut is None else cut_beats(valid, t0 + cut)
    if reset is None:
        want = m.COMMITTED if abort is None else m.ABORTED
        if [r.code for r in front.results] != [want]:
            faults.append(f"{name}: A gave {codes(front)}, expected {RESULT_NAMES[want]}")
    if model is not None:
        faults += frame_faults(f"{name}: A", front.frame, model, count, cut=cut is not None)
    faults += timing_faults(f"{name}: A", front.frame, valid[:count], taken[:count], t0)

    # Check B follows A's last beat at once, or starts in its cycle 3
    start = max(behind.t0 + 3, taken[count - 1] + 1)
    ahead_of_behind = [f for f in env.background if taken[count - 1] < f.start_cycle < start + 1]
    if ahead_of_behind and behind.frame in env.mac.frames:
        allowed, _ = env.first_beat_bound(m.BG_CAP_RESET)(behind.frame, behind.t0)
        env.log(f"{name}: background frame of {ahead_of_behind[0].beats} beats from cycle"
                f" {ahead_of_behind[0].start_cycle - t0} ahead of B, B allowed from cycle {allowed - t0}")
        start = ahead_of_behind[-1].end_cycle + 1
        if start > allowed:
            faults.append(f"{name}: B waits behind a background frame until cycle {start - t0}, allowed"
                          f" {allowed - t0}")
    if behind.expected is None:
        faults.append(f"{name}: B gave {codes(behind)}, expected COMMITTED")
    else:
        faults += frame_faults(f"{name}: B", behind.frame, behind.expected.frame(), behind.frame_beats)
        b_valid, b_taken = line_schedule(start, behind.frame_beats, ready)
        faults += timing_faults(f"{name}: B", behind.frame, b_valid, b_taken, t0)
    seen = first_valid(behind)
    env.log(f"{name}: A {count} of {front.frame_beats} beats {codes(front)} to cycle {taken[count - 1] - t0},"
            f" R in cycle {refused.t0 - t0} {codes(refused)}, B in cycle {behind.t0 - t0} {codes(behind)}"
            f" first beat in cycle {None if seen is None else seen - t0} (expected {start - t0}),"
            f" {getattr(behind.frame, 'beats', None)} beats {getattr(behind.frame, 'status', None)}"
            f"{'' if not faults else f', {len(faults)} faults'}")

    # Check the peer got every committed byte, then open session 0 again after its reset
    if reset is not None and alive:
        faults += env.check_peer([0])
        await env.open_session(0)
    return faults, alive


async def refusal_setup(dut, seed, sessions=(0, 1)):
    """Open the sessions, write the templates and close session 1's window."""
    env = await setup(dut, seed, sessions=sessions)
    rng = random.Random(seed)
    for template, length in AHEAD_MESSAGES.items():
        await env.write_template(0, template, message(rng, length))
    for session in sessions[1:]:
        await env.write_template(session, BEHIND_TEMPLATE, message(rng, 40))
    faults = await env.close_window(1)
    env.log("each case checks: R refused for credit, A and B byte for byte against the model with tvalid"
            " high from first to last beat, and B's first beat in the cycle after A's last or in its own"
            " cycle 3, whichever is later")
    return env, ReadyHold(env), faults


async def run_cases(env, stall, cases):
    """Run (name, ahead, refused_at, options) cases in turn until one finds the engine not answering."""
    faults = []
    run = 0
    for name, ahead, refused_at, options in cases:
        found, alive = await behind_refusal(env, stall, name, ahead, refused_at, **options)
        faults += found
        run += 1
        if not alive:
            break
    env.log(f"{run} of {len(cases)} cases run, {len(faults)} faults")
    return faults


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def staged_order_in_refused_cycle_three(dut):
    """An order triggered in cycle 3 of a trigger refused for credit while a frame streams follows it whole.

    Session 1 has a zero peer window. A (session 0, 6 bytes, 15 beats) is triggered in cycle 0 and R
    (session 1, 40 bytes) in cycle 12, both committed at once, and R is refused in its cycle 2. B
    (session 0, 40 bytes, 24 beats) is triggered and committed in cycle 15, cycle 3 of R. A's beats are
    valid in cycles 3 to 17, and B's 24 beats follow in cycles 18 to 41, starting with the destination
    MAC.
    """
    env, stall, faults = await refusal_setup(dut, SEED + 4)
    faults += await run_cases(env, stall, [("A in cycle 0, R in cycle 12, B in cycle 15", 1, 12, {})])
    env.finish("staged_order_in_refused_cycle_three", extra=faults, allowed=ALLOWED)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def staged_order_behind_refusal_sweep(dut):
    """A refusal in any cycle of the frame ahead leaves the staged order whole.

    The frame ahead is 15, 24 or 44 beats. R is triggered in every cycle from cycle 3 of that frame,
    the first in which the ready allows it, to 3 cycles after its last beat, so its cycles 2 and 3 meet
    every read of the frame ahead. B is triggered in cycle 3 of R.
    """
    env, stall, faults = await refusal_setup(dut, SEED + 5)
    cases = []
    for ahead, length in AHEAD_MESSAGES.items():
        beats = beats_of(length)
        for refused_at in range(3, beats + 6):
            cases.append((f"{beats}-beat A, R in cycle {refused_at}", ahead, refused_at, {}))
    faults += await run_cases(env, stall, cases)
    env.finish("staged_order_behind_refusal_sweep", extra=faults, allowed=ALLOWED)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def staged_order_behind_refusal_with_pauses(dut):
    """A refusal in any cycle of a frame paused by the MAC leaves the staged order whole.

    The MAC holds tready low for 1 or 3 cycles from cycle 12 to 19 of a 15-beat A, which covers the
    last reads of its header, its last beats and B's first. R is triggered in every cycle from cycle 3
    to 2 cycles after A's last transfer, and B in cycle 3 of R.
    """
    env, stall, faults = await refusal_setup(dut, SEED + 6)
    beats = beats_of(AHEAD_MESSAGES[1])
    cases = []
    for start in range(12, 20):
        for length in (1, 3):
            pause = (start, length)
            _, taken = line_schedule(3, beats, pause_ready(0, pause))
            for refused_at in range(3, taken[-1] + 3):
                cases.append((f"tready low in cycles {start} to {start + length - 1}, R in cycle {refused_at}", 1,
                              refused_at, {"pause": pause}))
    faults += await run_cases(env, stall, cases)
    env.finish("staged_order_behind_refusal_with_pauses", extra=faults, allowed=ALLOWED)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def staged_order_behind_refusal_after_abort(dut):
    """A refusal next to a frame cut late by an abort leaves the staged order whole.

    First A (24 beats) is aborted by the strategy in cycle 20 to 25, its last-beat load cycle. The MAC
    is ready throughout, or holds tready low for 3 or 6 cycles from 2 cycles before the abort, which
    keeps the cut frame on the line. R can only follow the decision, so it is triggered 1 to 5 cycles
    after the abort. Then A is committed in cycle 0 and cut by a session reset from a peer RST, in cycle
    12 to 16 of a 15-beat A (its last-beat load cycle) or in cycle 44 of a 44-beat A. R can then
    be triggered in every cycle from 3 to 4 cycles after the reset, and B is an order of session 2.
    Either way B is triggered in cycle 3 of R and follows the cut beat.
    """
    env, stall, faults = await refusal_setup(dut, SEED + 7, sessions=(0, 1, 2))
    cases = []
    for abort in range(20, 26):
        for length in (0, 3, 6):
            pause = (abort - 2, length) if length else None
            for delay in range(5):
                cases.append((f"abort in cycle {abort}, tready low for {length} cycles from {abort - 2},"
                              f" R in cycle {abort + 1 + delay}", 0, abort + 1 + delay,
                              {"abort": abort, "pause": pause}))
    for ahead, resets in ((1, range(12, 17)), (2, (44,))):
        for reset in resets:
            for refused_at in range(3, reset + 5):
                cases.append((f"{beats_of(AHEAD_MESSAGES[ahead])}-beat A reset in cycle {reset}, R in cycle"
                              f" {refused_at}", ahead, refused_at, {"reset": reset}))
    faults += await run_cases(env, stall, cases)
    env.finish("staged_order_behind_refusal_after_abort", extra=faults, allowed=ALLOWED)
