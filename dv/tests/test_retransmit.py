# Retransmission tests

import bisect
import os
import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb import model as m  # noqa: E402
from tb import sender_model as sm  # noqa: E402
from tb.env import COMMIT, LOCAL_MAC, LOCAL_PORT_BASE, PEER_IP, PEER_MAC, PEER_PORT_BASE, TopEnv  # noqa: E402
from tb.mac import ABORTED as MAC_ABORTED  # noqa: E402
from tb.mac import OK as MAC_OK  # noqa: E402
from tb.pcap import ALLOWED_WARNINGS, LOSS_WARNINGS, WINDOW_WARNINGS, tshark_rows  # noqa: E402
from tb.peer import PeerOptions  # noqa: E402
from tb.stimulus import Schedule, connection, inject, peer_frame  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parent))

from ctrl_bench import CtrlBench  # noqa: E402
from rx_bench import BenchError, Peer, frame_text  # noqa: E402

SEED = int(os.environ.get("COA_SEED", "31"))
WATCHDOG_MS = 20
FAST_RTO = {"rto_min": 50, "rto_initial": 50, "rto_max": 1000, "retry_limit": 8}


def message(rng, length):
    return bytes(rng.randrange(256) for _ in range(length))


async def setup(dut, seed, sessions=(0,), timers=FAST_RTO, bg_cap=None, pacing=True, fast=True, peer=None,
                **open_args):
    """Start with fast-forward on, set the timers before any open and open the sessions."""
    env = TopEnv(dut, seed=seed)
    env.mac.pacing = pacing
    env.fast_forward = fast and os.environ.get("COA_FAST", "1") == "1"
    await env.start()
    await env.configure(bg_cap=bg_cap)
    await env.configure_timers(**timers)
    for session in sessions:
        options = peer(session) if peer else None
        await env.open_session(session, peer_options=options, **open_args)
    env.log(f"setup done at cycle {env.cycle}, sessions {list(sessions)}, timers {timers}")
    return env


def queue_orders(env, session, template, count):
    return [env.order(session, template, decision=COMMIT, decision_cycle=4) for _ in range(count)]


async def wait_orders(env, orders, timeout=200000):
    await env.wait_until(lambda: all(o.final is not None for o in orders), timeout, "orders to finish", step=16)


def compare_go_back(what, got, expected):
    """Compare retransmitted frames with the expected go-back as (kind, seq, length)."""
    shown = [(s.kind, s.seq, len(s.payload)) for s in got]
    if shown != expected:
        return [f"{what}: frames {[(k, f'{q:08x}', n) for k, q, n in shown]}, expected"
                f" {[(k, f'{q:08x}', n) for k, q, n in expected]}"]
    return []


def build_cycles(length):
    """Allowance for reading a segment from the ring at one word every two cycles and building it."""
    return 200 + 2 * ((length + 3) // 4)


async def rounds_of_go_back(env, session, arm, intervals, expected, faults, kinds=("retransmit",), exact=True,
                            search_from=0):
    """Wait for a go-back per interval and check its timing and frames.

    Without exact, only the first frame is compared, because ACKs may discard segments being read.
    """
    start = arm
    expected = expected if exact else expected[:1]
    build = build_cycles(expected[0][2])
    for index, interval in enumerate(intervals):
        first = await env.wait_segment(session, kinds, max(start, search_from) + 1,
                                       env.tick.cycles(interval + 20), f"go-back {index}")
        faults += env.timing(f"go-back {index}", start, first.cycle, interval, early=0 if index == 0 else build,
                             late=build)
        await env.wait_until(lambda: len(env.engine_segments(session, kinds, first.cycle)) >= len(expected),
                             20000, f"all frames of go-back {index}")
        got = env.engine_segments(session, kinds, first.cycle)[:len(expected)]
        faults += compare_go_back(f"go-back {index}", got, expected)
        env.log(f"go-back {index}: {len(got)} frames from cycle {first.cycle}")
        start = first.cycle
        search_from = got[-1].cycle
    return start, search_from


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def go_back_after_lost_acks(dut):
    """Every ACK is lost: the RTO resends [SND.UNA, SND.NXT) in capped segments and backs off."""
    env = await setup(dut, SEED)
    rng = random.Random(SEED)
    await env.clear_counters(0, (sm.COUNTER_RTO_TIMEOUTS, sm.COUNTER_SEGMENTS_RETRANSMITTED))
    await env.write_template(0, 0, message(rng, 200))
    info = env.sessions[0]
    env.peer.to_engine.loss = 1.0
    orders = queue_orders(env, 0, 0, 10)
    await wait_orders(env, orders)
    faults = env.check_orders()
    size = sm.max_payload(1460, 1518)
    expected = [("retransmit", seq, length) for _, seq, length in
                sm.go_back(info.first_seq, info.next_seq, False, size)]
    env.log(f"{len(info.committed)} bytes outstanding, go-back of {len(expected)} segments expected")

    # Lose two go-backs' ACKs
    last, done = await rounds_of_go_back(env, 0, orders[0].frame.end_cycle, (50, 100), expected, faults)
    env.peer.to_engine.loss = 0.0
    third, _ = await rounds_of_go_back(env, 0, last, (200,), expected, faults, exact=False, search_from=done)
    await env.sleep(env.tick.cycles(600))
    late = env.engine_segments(0, ("retransmit",), third + env.tick.cycles(20))
    if late:
        faults.append(f"{len(late)} retransmissions after everything was acknowledged")
    regs = await env.session_registers(0)
    if regs["snd_una"] != info.next_seq:
        faults.append(f"SND.UNA {regs['snd_una']:08x}, expected {info.next_seq:08x}")
    timeouts = await env.counter(0, sm.COUNTER_RTO_TIMEOUTS)
    resent = await env.counter(0, sm.COUNTER_SEGMENTS_RETRANSMITTED)
    seen = len(env.engine_segments(0, ("retransmit",)))
    env.log(f"RTO_TIMEOUTS {timeouts}, SEGMENTS_RETRANSMITTED {resent}, {seen} resent segments seen")
    if timeouts != 3 or resent != seen:
        faults.append(f"counters RTO_TIMEOUTS {timeouts} SEGMENTS_RETRANSMITTED {resent}, expected 3 and {seen}")
    env.finish("go_back_after_lost_acks", extra=faults + env.check_stream(0, size))


async def ack_into_go_back(env, session, template_length, rng, stepped, cap):
    """Fill the ring with ACKs lost, then ACK part of it as the go-back starts (with stepped, across the expiry)."""
    info = env.sessions[session]
    ring = env.build.ring_bytes
    count = ring // template_length
    env.peer.to_engine.loss = 1.0
    orders = queue_orders(env, session, 0, count)
    await wait_orders(env, orders)
    env.log(f"session {session}: {sum(o.length for o in orders if o.final.code == m.COMMITTED)} bytes"
            f" committed into a ring of {ring}")
    arm = orders[0].frame.end_cycle
    una = info.first_seq

    if stepped:
        # Start partial ACKs 2 us before the earliest expiry and keep them coming past the latest.
        # Orders refill what each ACK frees, so they reach the words that the go-back reads.
        earliest, latest = env.tick.window(50)
        await env.wait_until(lambda: env.cycle >= arm + earliest - env.tick.cycles(2), 200000, "ACK train", step=8)
        offset = 0
        acks = 0
        while env.cycle < arm + latest + env.tick.cycles(10) and offset < ring - 600:
            step = rng.randrange(40, 400)
            offset += step
            acks += 1
            env.peer_ack(session, ack=m.seq_add(una, offset))
            for _ in range(-(-step // 64)):
                env.order(session, 1, decision=COMMIT, decision_cycle=4)
            await env.cycles(rng.randrange(150, 500))
        env.log(f"session {session}: {acks} ACKs to offset {offset}, train ended at cycle {env.cycle}")
    else:
        first = await env.wait_segment(session, ("retransmit",), arm + 1, env.tick.cycles(70), "first resent segment")
        offset = sm.max_payload(info.mss, cap) + 300
        env.peer_ack(session, ack=m.seq_add(una, offset))
        for _ in range(6):
            env.order(session, 1, decision=COMMIT, decision_cycle=4)
        env.log(f"session {session}: ACK to offset {offset} sent at cycle {env.cycle}, first resent segment at"
                f" cycle {first.cycle}")
    env.peer.to_engine.loss = 0.0


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@cocotb.parametrize(cap=[1518, 128])
async def ack_during_go_back(dut, cap):
    """An ACK covers a segment while it is read from the ring and new orders reuse the freed words.

    At a cap of 128 the 70-byte segments sit right behind the words that new orders overwrite.
    """
    rng = random.Random(SEED + cap)
    sessions = (0, 1)
    env = await setup(dut, SEED + 1, sessions=sessions, bg_cap=cap, isn=0x7FFFFFFF)
    for session in sessions:
        await env.write_template(session, 0, message(rng, 256))
        await env.write_template(session, 1, message(rng, 64))
    await ack_into_go_back(env, 0, 256, rng, stepped=False, cap=cap)
    await ack_into_go_back(env, 1, 256, rng, stepped=True, cap=cap)
    await env.drain(timeout=400000)
    await env.sleep(env.tick.cycles(300))
    faults = env.check_orders()
    size = sm.max_payload(1460, cap)
    for session in sessions:
        faults += env.check_stream(session, size)
        resent = env.engine_segments(session, ("retransmit",))
        env.log(f"session {session}: {len(resent)} resent segments, {len(env.sessions[session].committed)} bytes"
                f" committed")
    # Partial ACKs far below the peer's edge look like reordering to tshark
    env.finish(f"ack_during_go_back_{cap}", extra=faults, allowed=LOSS_WARNINGS)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def fast_retransmit_once(dut):
    """Three duplicate ACKs resend one segment at SND.UNA; no second one before the recovery point."""
    rng = random.Random(SEED + 2)
    env = await setup(dut, SEED + 2, mss=256, timers={"rto_min": 200, "rto_initial": 200, "rto_max": 2000})
    await env.write_template(0, 0, message(rng, 256))
    await env.clear_counters(0, (sm.COUNTER_FAST_RETRANSMITS,))
    info = env.sessions[0]
    start = info.first_seq
    lost = {m.seq_add(start, 0), m.seq_add(start, 512)}
    dropped = set()

    def drop_first_copy(frame):
        seg = m.parse_frame(frame)
        if seg is not None and seg.payload and seg.seq in lost and seg.seq not in dropped:
            dropped.add(seg.seq)
            return True
        return False

    env.peer.to_peer.drop_if = drop_first_copy
    orders = queue_orders(env, 0, 0, 8)
    await wait_orders(env, orders)

    # Wait for the partial ACK
    partial = m.seq_add(start, 512)
    await env.wait_until(lambda: any(m.parse_frame(f.data).ack == partial for f in env.rx.sent), 100000,
                         "the partial ACK", step=16)
    partial_cycle = next(f.end_cycle for f in env.rx.sent if m.parse_frame(f.data).ack == partial)
    env.log(f"partial ACK at cycle {partial_cycle}")
    more = queue_orders(env, 0, 0, 3)
    await wait_orders(env, more)
    go_back = await env.wait_segment(0, ("retransmit",), partial_cycle + 1, env.tick.cycles(260), "the RTO go-back")
    faults = env.timing("RTO after the partial ACK", partial_cycle, go_back.cycle, 200)
    await env.drain(timeout=400000)
    await env.sleep(env.tick.cycles(100))
    faults += env.check_orders()

    # Expect one fast retransmit
    early = env.engine_segments(0, ("retransmit",))
    early = [s for s in early if s.cycle < go_back.cycle]
    shown = [(f"{s.seq:08x}", len(s.payload)) for s in early]
    env.log(f"resent before the RTO: {shown}")
    if [(s.seq, len(s.payload)) for s in early] != [(start, 256)]:
        faults.append(f"resent before the RTO {shown}, expected one segment at {start:08x} of 256 bytes")
    if go_back.seq != partial:
        faults.append(f"go-back starts at {go_back.seq:08x}, expected SND.UNA {partial:08x}")
    fast = await env.counter(0, sm.COUNTER_FAST_RETRANSMITS)
    if fast != 1:
        faults.append(f"FAST_RETRANSMITS {fast}, expected 1")
    env.finish("fast_retransmit_once", extra=faults + env.check_stream(0, 256))


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def fin_then_rto(dut):
    """FIN sent, then an RTO: the resent data ends at SND.NXT - 1 and the FIN follows it."""
    rng = random.Random(SEED + 3)
    env = await setup(dut, SEED + 3)
    await env.configure_timers(time_wait_time=100)
    await env.write_template(0, 0, message(rng, 150))
    info = env.sessions[0]
    env.peer.to_engine.loss = 1.0
    orders = queue_orders(env, 0, 0, 4)
    await wait_orders(env, orders)
    result = await env.command(m.CMD_CLOSE, 0)
    if result != m.CMD_DONE:
        raise AssertionError(f"close answered {result}")
    fin = await env.wait_segment(0, ("fin",), orders[0].t0, 20000, "the first FIN")
    faults = env.check_orders()
    if fin.seq != info.next_seq or fin.flags != m.FIN | m.ACK:
        faults.append(f"FIN at {fin.seq:08x} flags {fin.flags:02x}, expected {info.next_seq:08x} FIN ACK")
    size = sm.max_payload(1460, 1518)
    expected = [("retransmit" if kind == "data" else "fin", seq, length) for kind, seq, length in
                sm.go_back(info.first_seq, m.seq_add(info.next_seq, 1), True, size)]
    last, done = await rounds_of_go_back(env, 0, orders[0].frame.end_cycle, (50,), expected, faults,
                                         kinds=("retransmit", "fin"), search_from=fin.cycle)

    # Let the ACKs through
    env.peer.to_engine.loss = 0.0
    await rounds_of_go_back(env, 0, last, (100,), expected, faults, kinds=("retransmit", "fin"), exact=False,
                            search_from=done)
    fin_ack = m.seq_add(info.next_seq, 1)
    await env.wait_until(lambda: any(m.parse_frame(f.data).ack == fin_ack for f in env.rx.sent), 100000,
                         "the ACK of the FIN")
    await env.sleep(200)
    state = await env.session_state(0)
    if state != m.FIN_WAIT_2:
        faults.append(f"state {state} after the FIN was acknowledged, expected FIN_WAIT_2")
    env.peer.send_fin(env.peer.connection(info.remote_port), cycle=env.cycle)
    await env.wait_until(lambda: env.peer.connection(info.remote_port) is None, 20000, "the peer to close")
    await env.sleep(env.tick.cycles(150))
    state = await env.session_state(0)
    if state != m.CLOSED:
        faults.append(f"state {state} 150 us after TIME_WAIT began, expected CLOSED")
    env.finish("fin_then_rto", extra=faults + env.check_stream(0, size, fin=True))


CAP_CASES = [(64, 64, 0), (1518, 1460, 14), (64, 1460, 14), (1518, 64, 0), (300, 1460, 7)]


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@cocotb.parametrize(case=CAP_CASES)
async def caps_mss_scale(dut, case):
    """Go-back segments follow min(MSS, BG_CAP - 58) at every cap, MSS and window scale."""
    cap, mss, scale = case
    rng = random.Random(SEED + cap + mss + scale)
    env = await setup(dut, SEED + 4, bg_cap=cap, mss=mss, scale=scale, window=1 << 20,
                      peer=lambda s: PeerOptions(isn=rng.getrandbits(32), scale=scale, window=65535 << scale))
    length = min(mss, 200)
    await env.write_template(0, 0, message(rng, length))
    info = env.sessions[0]
    env.peer.to_engine.loss = 1.0
    orders = queue_orders(env, 0, 0, 6)
    await wait_orders(env, orders)
    faults = env.check_orders()
    size = sm.max_payload(mss, cap)
    expected = [("retransmit", seq, n) for _, seq, n in sm.go_back(info.first_seq, info.next_seq, False, size)]
    env.log(f"cap {cap}, MSS {mss}, scale {scale}: segments of at most {size} bytes, {len(expected)} expected")
    last, done = await rounds_of_go_back(env, 0, orders[0].frame.end_cycle, (50,), expected, faults)
    env.peer.to_engine.loss = 0.0
    await rounds_of_go_back(env, 0, last, (100,), expected, faults, exact=False, search_from=done)
    await env.sleep(env.tick.cycles(300))
    env.finish(f"caps_mss_scale_{cap}_{mss}_{scale}", extra=faults + env.check_stream(0, size))


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@cocotb.parametrize(cap=[1518, 128])
async def latency_under_retransmission(dut, cap):
    """An order starts in cycle 3 or one cycle after the frame ahead of it, which is at most a capped frame."""
    rng = random.Random(SEED + cap)
    sessions = tuple(range(min(4, 1 << len(dut.s_trig_session))))
    env = await setup(dut, SEED + 5, sessions=sessions, bg_cap=cap, pacing=False,
                      timers={"rto_min": 50, "rto_initial": 50, "rto_max": 50, "retry_limit": 255})
    for session in sessions:
        await env.write_template(session, 0, message(rng, 64))
        await env.write_template(session, 1, message(rng, 256))
    env.peer.to_peer.loss = 0.3
    orders = []
    for _ in range(240):
        session = rng.choice(sessions)
        orders.append(env.order(session, rng.randrange(2), decision=COMMIT, decision_cycle=rng.randrange(3, 12),
                                delay=rng.randrange(0, 400)))
    await wait_orders(env, orders, timeout=3000000)
    env.peer.to_peer.loss = 0.0
    await env.drain(timeout=3000000)
    await env.sleep(env.tick.cycles(400))
    faults = env.check_orders()

    # Bound each order by the frame before it
    bound = env.first_beat_bound(cap)
    worst = 0
    worst_behind_background = 0
    measured = 0
    for order in orders:
        frame = order.frame
        if order.refused or frame is None or isinstance(frame, str):
            continue
        allowed, behind_background = bound(frame, order.t0)
        latency = frame.first_valid[0] - order.t0
        measured += 1
        worst = max(worst, latency)
        if behind_background:
            worst_behind_background = max(worst_behind_background, latency)
        if frame.first_valid[0] > allowed:
            faults.append(f"order at t0 {order.t0}: first beat in cycle {latency}, allowed {allowed - order.t0}")
    background = sum(f.beats for f in env.background)
    resent = sum(len(env.engine_segments(s, ("retransmit",))) for s in sessions)
    remainder = (cap - 4 + 3) // 4
    env.log(f"cap {cap}: {measured} orders, worst trigger to first beat {worst} cycles, behind a background"
            f" frame {worst_behind_background} (bound 3 + {remainder}), {resent} resent segments,"
            f" {background} background beats")
    if worst_behind_background > 3 + remainder:
        faults.append(f"worst latency behind a background frame {worst_behind_background} cycles,"
                      f" above 3 + {remainder}")
    if resent == 0:
        faults.append("no retransmission happened")
    env.finish(f"latency_under_retransmission_{cap}", extra=faults + sum(
        (env.check_stream(s, sm.max_payload(1460, cap)) for s in sessions), []), allowed=LOSS_WARNINGS)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def refused_retries_during_go_back(dut):
    """Triggers retried at the port rate into a full ring let the go-back that frees it leave.

    The peer's ACKs are lost while session 0 fills its ring, and the strategy then retries a trigger
    on it in every cycle it can. The RTO's resend must leave between the refusals, its ACK must
    return the credit so that a later trigger is accepted, and every accepted order must start
    within the remainder of one capped frame plus 3 cycles.
    """
    await retries_during_go_back(dut, 4, "refused_retries_during_go_back")


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def committed_retries_during_go_back(dut):
    """As refused_retries_during_go_back, with every retry committed in its handshake cycle."""
    await retries_during_go_back(dut, 0, "committed_retries_during_go_back")


async def retries_during_go_back(dut, decision_cycle, name):
    """Fill session 0's ring with its ACKs lost, then retry on it with the given commit cycle."""
    cap = 128
    length = 256
    rng = random.Random(SEED + 40)
    env = await setup(dut, SEED + 40, bg_cap=cap, pacing=False)
    await env.write_template(0, 0, message(rng, length))
    ring = env.build.ring_bytes
    env.peer.to_engine.loss = 1.0
    filled = queue_orders(env, 0, 0, ring // length)
    await wait_orders(env, filled)
    env.log(f"ring of {ring} bytes filled by {sum(not o.refused for o in filled)} orders, ACKs lost")

    # Retry at the port rate until four orders are accepted
    env.peer.to_engine.loss = 0.0
    retries = []
    retrying = [True]
    too_close = []

    def keep_retrying(cycle):
        # Stop at two handshakes less than 3 cycles apart, which the ready never allows
        taken = [o.t0 for o in retries[-6:] if o.t0 is not None]
        if len(taken) >= 2 and taken[-1] - taken[-2] < 3:
            too_close.append(taken[-1] - taken[-2])
            retrying[0] = False
        while retrying[0] and len(env.strategy.pending) < 4:
            retries.append(env.order(0, 0, decision=COMMIT, decision_cycle=decision_cycle))

    def accepted():
        return [o for o in retries if o.final is not None and not o.refused]

    start = env.cycle
    env.strategy.retry_at_once = True
    env.monitors.append(keep_retrying)
    try:
        await env.wait_until(lambda: len(accepted()) >= 4 or too_close, env.tick.cycles(400),
                             "accepted orders after the go-back", step=64)
    finally:
        retrying[0] = False
        env.monitors.remove(keep_retrying)
    await env.drain(timeout=400000)
    faults = env.check_orders()

    # Check the retry rate, the resend and the recovery
    refused = [o for o in retries if o.refused]
    spacing = sorted({b.t0 - a.t0 for a, b in zip(retries, retries[1:]) if a.refused and b.refused})
    resent = env.engine_segments(0, ("retransmit",), start)
    first_accepted = min((o.t0 for o in accepted()), default=None)
    env.log(f"{len(refused)} refused retries {spacing} cycles apart, first resend in cycle"
            f" {resent[0].cycle - start if resent else None} and first accepted trigger in cycle"
            f" {first_accepted - start if first_accepted is not None else None} after the retries began")
    if too_close:
        faults.append(f"retries stopped at two handshakes {too_close[0]} cycles apart")
    if spacing != [3]:
        faults.append(f"refused retries {spacing} cycles apart, not at the port rate of 3")
    if first_accepted is None:
        faults.append("no retry was accepted")
    elif not resent or resent[0].cycle > first_accepted:
        faults.append("no resend left before the credit returned")

    # Bound each accepted order by the frame before it, and by one capped frame behind a background frame
    bound = env.first_beat_bound(cap)
    remainder = (cap - 4 + 3) // 4
    worst_behind_background = 0
    for order in accepted():
        frame = order.frame
        allowed, behind_background = bound(frame, order.t0)
        if behind_background:
            worst_behind_background = max(worst_behind_background, frame.first_valid[0] - order.t0)
        if frame.first_valid[0] > allowed:
            faults.append(f"order at t0 {order.t0}: first beat in cycle {frame.first_valid[0] - order.t0},"
                          f" allowed {allowed - order.t0}")
    env.log(f"{len(accepted())} accepted retries, worst trigger to first beat behind a background frame"
            f" {worst_behind_background} cycles (bound 3 + {remainder})")
    env.finish(name, extra=faults + env.check_stream(0, sm.max_payload(1460, cap)), allowed=LOSS_WARNINGS)


def expert_messages(env, name):
    """Write the capture and return every tshark expert message of it as {message: [frame numbers]}."""
    path = env.capture.write(Path(os.environ.get("COA_PCAP_DIR", Path.cwd())) / f"{name}_expert.pcap")
    messages = {}
    for row in tshark_rows(path):
        for text in filter(None, row["_ws.expert.message"].split("|")):
            messages.setdefault(text, []).append(int(row["frame.number"]))
    return messages


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def go_back_into_shrunk_window(dut):
    """The peer shrinks its window to 300 bytes as the first go-back segment reaches it.

    Segments planned before the shrink may pass the new right edge, never one the peer advertised
    before; segments planned after it keep to the new window; once the peer opens its window again,
    it holds every committed byte exactly once.
    """
    rng = random.Random(SEED + 20)
    env = await setup(dut, SEED + 20, bg_cap=558)
    await env.write_template(0, 0, message(rng, 250))
    info = env.sessions[0]
    conn = env.peer.connection(info.remote_port)
    size = sm.max_payload(1460, 558)

    # Lose the data of fourteen orders, so that the RTO resends them in 500-byte segments
    env.peer.to_peer.drop_if = lambda frame: bool(m.parse_frame(frame).payload)
    orders = queue_orders(env, 0, 0, 14)
    await wait_orders(env, orders)
    env.peer.to_peer.drop_if = None
    faults = env.check_orders()
    expected = sm.go_back(info.first_seq, info.next_seq, False, size)
    env.log(f"{len(info.committed)} bytes lost, a go-back of {len(expected)} segments of {size} bytes expected")

    # Shrink the window in the cycle the first resent segment reaches the peer
    shrink = {}

    def shrink_at_first_segment(cycle):
        if not shrink and conn.rcv_off > 0:
            env.peer.set_window(conn, 300, cycle=cycle)
            shrink.update(cycle=cycle, offset=conn.rcv_off)

    def shrinking_ack():
        return [f for f in env.rx.sent if f.start_cycle >= shrink["cycle"] and m.parse_frame(f.data).window == 300]

    env.monitors.append(shrink_at_first_segment)
    await env.wait_until(lambda: shrink, env.tick.cycles(80), "the first resent segment at the peer", step=8)
    env.monitors.remove(shrink_at_first_segment)
    await env.wait_until(shrinking_ack, 2000, "the shrinking ACK", step=8)
    shrunk = shrinking_ack()[0]
    taken = shrunk.end_cycle + 11
    env.log(f"window shrunk to 300 at offset {shrink['offset']} by the ACK that ended in cycle {shrunk.end_cycle},"
            f" taken in cycle {taken}")

    # Keep the small window for two RTOs, then open it again
    await env.sleep(env.tick.cycles(120))
    reopen = env.cycle
    env.peer.set_window(conn, 65535, cycle=reopen)
    await env.wait_until(lambda: conn.rcv_off >= len(info.committed), env.tick.cycles(600),
                         "every committed byte at the peer", step=64)
    await env.sleep(env.tick.cycles(100))

    # A segment is planned after the third resent frame before it has left; from the shrink on, it
    # ends inside the window of the highest ACK taken before it starts
    resent = env.engine_segments(0, ("retransmit",))
    acks = [(f.end_cycle + 11, m.parse_frame(f.data).ack) for f in env.rx.sent if f.end_cycle >= shrunk.end_cycle]
    past_edge = 0
    bounded = 0
    for index, segment in enumerate(resent):
        end = m.seq_add(segment.seq, len(segment.payload))
        taken_acks = [ack for cycle, ack in acks if cycle < segment.cycle]
        if taken < segment.cycle < reopen and taken_acks:
            edge = m.seq_add(max(taken_acks, key=lambda a: m.seq_diff(a, info.first_seq)), 300)
            if m.seq_diff(end, edge) > 0:
                past_edge += 1
        if index < 3 or resent[index - 3].end_cycle <= taken or segment.cycle >= reopen:
            continue
        bounded += 1
        edge = m.seq_add(max(taken_acks, key=lambda a: m.seq_diff(a, info.first_seq)), 300)
        if m.seq_diff(end, edge) > 0:
            faults.append(f"resent segment at offset {m.seq_diff(segment.seq, info.first_seq)} of"
                          f" {len(segment.payload)} bytes in cycle {segment.cycle}, planned after the shrink,"
                          f" ends {m.seq_diff(end, edge)} bytes past the window")
    env.log(f"{len(resent)} resent segments, {past_edge} sent past the shrunk window before it opened again,"
            f" {bounded} planned after the shrink and checked against it; the peer saw"
            f" {conn.beyond_current_window} segments reach past its window")
    if not bounded or not past_edge:
        faults.append(f"{past_edge} resent segments past the shrunk window and {bounded} planned after it,"
                      f" the case was not reached")

    # Report every tshark expert message from the shrink on
    messages = expert_messages(env, "go_back_into_shrunk_window")
    first_frame = 1 + sum(1 for cycle, _, _ in env.capture.records if cycle < shrunk.start_cycle)
    for text, frames in sorted(messages.items()):
        after = [n for n in frames if n >= first_frame]
        env.log(f"tshark: {text!r} in {len(frames)} frames, {len(after)} from the shrink on (frame"
                f" {first_frame}), first {after[:6]}")
    faults += env.check_stream(0, size)
    # A resend that fills the shrunk window exactly draws the window-full warning, which the window allows
    env.finish("go_back_into_shrunk_window", extra=faults,
               allowed=ALLOWED_WARNINGS + ("TCP window specified by the receiver is now completely full",))


THROUGHPUT_CASES = [(64, 64), (64, 1460), (128, 64), (128, 1460), (1518, 64), (1518, 1460)]


def record_line(env):
    """Record (cycle, tready, tvalid) of m_axis_tx for every cycle the MAC samples."""
    samples = []
    sample = env.mac.sample

    def recording(cycle, valid, *beat, in_reset=False):
        samples.append((cycle, env.mac.tready, valid))
        return sample(cycle, valid, *beat, in_reset=in_reset)

    env.mac.sample = recording
    return samples


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@cocotb.parametrize(case=THROUGHPUT_CASES)
async def go_back_back_to_back(dut, case):
    """A go-back over a full ring on an idle line leaves no MAC-ready cycle idle between its frames."""
    cap, mss = case
    rng = random.Random(SEED + 7 * cap + mss)
    env = await setup(dut, SEED + 6, bg_cap=cap, mss=mss,
                      timers={"rto_min": 100, "rto_initial": 100, "rto_max": 1000, "retry_limit": 8})
    length = 64 if mss == 64 else 256
    await env.write_template(0, 0, message(rng, length))
    info = env.sessions[0]
    ring = env.build.ring_bytes
    env.peer.to_engine.loss = 1.0
    orders = queue_orders(env, 0, 0, ring // length - 1)
    await wait_orders(env, orders, timeout=400000)
    faults = env.check_orders()
    outstanding = m.seq_diff(info.next_seq, info.first_seq)
    size = sm.max_payload(mss, cap)
    count = -(-outstanding // size)
    env.log(f"cap {cap}, MSS {mss}: {outstanding} bytes outstanding in a ring of {ring}, go-back of {count}"
            f" segments of at most {size} bytes expected")

    # Watch the go-back without fast-forward
    env.fast_forward = False
    samples = record_line(env)
    arm = max(o.frame.end_cycle for o in orders if o.frame is not None and not isinstance(o.frame, str))
    await env.wait_until(lambda: len(env.engine_segments(0, ("retransmit",), arm)) >= count,
                         env.tick.cycles(300) + 60 * count * (size // 4 + 10), "the whole go-back", step=256)
    frames = env.engine_segments(0, ("retransmit",), arm)[:count]
    resent = sorted((f for f in env.mac.frames if f.start_cycle >= frames[0].cycle - 2), key=lambda f: f.start_cycle)
    resent = resent[:count]
    first = resent[0].start_cycle
    last = resent[-1].start_cycle
    idle = [cycle for cycle, ready, valid in samples if first < cycle < last and ready and not valid]
    period = (last - first) / max(1, count - 1)
    env.log(f"cap {cap}, MSS {mss}: {count} segments, one every {period:.1f} cycles, {len(idle)} idle MAC-ready"
            f" cycles between frames (first at {idle[:5]})")
    seqs = [(f.seq, len(f.payload)) for f in frames]
    expected = [(seq, n) for _, seq, n in sm.go_back(info.first_seq, info.next_seq, False, size)]
    if seqs != expected[:len(seqs)]:
        faults.append(f"go-back segments differ from the model from index"
                      f" {next(i for i, (a, b) in enumerate(zip(seqs, expected)) if a != b)}")
    if idle:
        faults.append(f"{len(idle)} MAC-ready cycles idle between the go-back's frames")
    env.mac.sample = type(env.mac).sample.__get__(env.mac)
    env.fast_forward = True
    env.peer.to_engine.loss = 0.0
    await env.drain(timeout=400000)
    await env.sleep(env.tick.cycles(400))
    env.finish(f"go_back_back_to_back_{cap}_{mss}", extra=faults + env.check_stream(0, size))


def retransmitted_frame(env, session, seq, length, rcv_nxt):
    """The model's frame of a resent data segment: committed bytes, ACK and PSH, RCV.NXT and the window."""
    info = env.sessions[session]
    offset = m.seq_diff(seq, info.first_seq)
    payload = bytes(info.committed[offset:offset + length])
    return m.build_frame(PEER_MAC, env.local_mac, env.local_ip, PEER_IP, info.local_port, info.remote_port, seq,
                         rcv_nxt, m.ACK | m.PSH, info.advertised, payload)


# Stale resend after a session reset

async def resend_round(env, schedule, rng, index, offset, kind, latency):
    """Draw a fast retransmit and reset the session offset cycles from its predicted first beat.

    Returns the resend frame or None, the reset cycle, the predicted first beat and the third duplicate ACK's end.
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

    # Send three duplicate ACKs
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
        # Start the RST's 15 beats so that it takes effect at the offset
        rst = peer_frame(env, conn, m.RST | m.ACK)
        schedule.at(predicted + offset - RST_EFFECT - 14 - 1, lambda c: rst_sent.append(inject(env, rst, "RST")))
    elif predicted is not None:
        async def abort_at(cycle):
            await env.wait_for(lambda: env.cycle >= cycle, 5000, "the abort cycle")
            await env.write(m.REG_COMMAND, (m.CMD_ABORT << 28) | session)
        schedule.watch(watch_axil)
        cocotb.start_soon(abort_at(predicted + offset - 2))

    # Wait for the resend
    await env.wait_for(lambda: env.cycle > third_end + (latency or 0) + 200 and env.mac.current is None, 20000,
                       "the end of the resend")
    await env.cycles(100)
    if kind == "abort" and handshakes:
        reset_cycle = handshakes[0] + ABORT_EFFECT
    if rst_sent:
        reset_cycle = rst_sent[0].end_cycle + RST_EFFECT
    # Skip the RST of an abort
    resend = [f for f in env.mac.frames if f.start_cycle > third_end and (len(f.data) < 48 or not f.data[47] & m.RST)]
    frame = resend[0] if resend else None
    expected = retransmitted_frame(env, session, info.first_seq, 64, conn.snd_nxt)
    if kind == "rst" and predicted is not None:
        env.peer._close(conn)
    return frame, reset_cycle, predicted, third_end, expected


# Cycles from an RST's last beat, and from a host abort's write handshake, to the reset
RST_EFFECT = 13
ABORT_EFFECT = 5


@cocotb.test(timeout_time=WATCHDOG_MS * 6, timeout_unit="ms")
async def resend_reset_sweep(dut):
    """An RST or host abort swept across a fast retransmit cuts it with tuser unless its last beat went first."""
    rng = random.Random(98)
    env = await setup(dut, 98, sessions=(), timers={}, pacing=False, fast=False)
    schedule = Schedule(env)
    length = 64
    beats = (m.HEADER_BYTES + length + 3) // 4

    await env.write_template(0, 0, message(rng, length))
    # Measure the resend latency
    frame, _, _, third_end, expected = await resend_round(env, schedule, rng, 0, 0, "none", None)
    if frame is None or frame.status != MAC_OK:
        raise AssertionError("no fast retransmit on the line after three duplicate ACKs")
    latency = frame.first_valid[0] - third_end
    faults = [] if frame.data == expected else ["calibration: the fast retransmit differs from the model"]
    env.log(f"fast retransmit of {frame.beats} beats offered {latency} cycles after the third duplicate ACK")
    await env.write(m.REG_COMMAND, (m.CMD_ABORT << 28) | 0)
    await env.cycles(200)

    # Sweep the reset offset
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
            # The cut beat is valid the cycle after the reset. An abort waits a cycle for each event
            # that control applies first, so its margin is wider.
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

async def resend_back_to_back(dut, cap, mss, pacing=True):
    """A go-back over a full ring on an idle line, with the spacing of its frames measured.

    Behind the MAC model's pause between frames no MAC-ready cycle may pass idle between resent frames.
    Without the pause the specification binds no spacing, so the idle cycles are counted only.
    """
    name = f"resend_back_to_back_{cap}_{mss}" if pacing else f"resend_back_to_back_no_pause_{cap}_{mss}"
    title = f"resend_back_to_back{'' if pacing else ' no pause'} cap {cap} MSS {mss}"
    rng = random.Random(97 + cap + mss)
    # Commit the whole ring from ISN + 1 on a word boundary
    env = await setup(dut, 99, timers=dict(FAST_RTO, rto_max=400), bg_cap=cap, mss=mss, isn=0x3FFFFFFF,
                      pacing=pacing)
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
    env.log(f"{title}: ring of {ring} bytes full, go-back of {len(expected)} segments of at most {size} bytes"
            f" expected, MAC pause between frames {'on' if pacing else 'off'}")

    # Record MAC-ready cycles and the idle ones among them
    ready = []
    idle = []

    def watch(cycle):
        if env.mac.tready:
            ready.append(cycle)
            if not int(dut.m_axis_tx_tvalid.value):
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

    # Take the MAC's frames of the go-back, which must follow each other on the line with nothing between
    line = sorted((f for f in env.mac.frames if resent[0].cycle <= f.start_cycle <= resent[-1].cycle),
                  key=lambda f: f.start_cycle)
    if [f.start_cycle for f in line] != [s.cycle for s in resent]:
        faults.append(f"{len(line)} frames on the line from the first to the last resent frame, expected the"
                      f" {len(resent)} resent frames alone")
    frames = {f.start_cycle: f for f in line}
    pairs = [(frames[a.cycle], frames[b.cycle]) for a, b in zip(resent, resent[1:])
             if a.cycle in frames and b.cycle in frames]

    # Measure from the transfer of each last beat to the first cycle the next first beat is valid
    spacings = []
    for before, after in pairs:
        spacing = after.first_valid[0] - before.end_cycle
        spacings.append(spacing)
        if not pacing:
            continue
        # Behind the pause the first MAC-ready cycle must carry the next first beat
        index = bisect.bisect_right(ready, before.end_cycle)
        limit = ready[index] - before.end_cycle if index < len(ready) else None
        if limit is None or spacing > limit:
            faults.append(f"frame at cycle {after.start_cycle}: first beat valid {spacing} cycles after the"
                          f" previous last beat, behind a pause that ends {limit} cycles after it")
    if not spacings:
        faults.append(f"{title}: no pair of consecutive resent frames measured")

    # Count idle cycles between frames
    gaps = []
    for before, after in pairs:
        gaps.append(sum(1 for c in idle if before.end_cycle < c < after.first_valid[0]))
    total = sum(gaps)
    span = resent[-1].end_cycle - resent[0].cycle + 1
    env.log(f"{title}: {len(resent)} resent frames in {span} cycles, {total} idle MAC-ready cycles between them,"
            f" {sum(1 for g in gaps if g)} gaps with idle cycles")
    print(f"{title}: first beat valid {min(spacings, default=0)} to {max(spacings, default=0)} cycles after the"
          f" previous last beat, {len(spacings)} pairs")
    print(f"{title}: {total} idle MAC-ready cycles between {len(resent)} frames, {min(gaps, default=0)} to"
          f" {max(gaps, default=0)} per gap")
    if pacing and total:
        faults.append(f"{title}: {total} idle MAC-ready cycles between resent frames (worst {max(gaps)})")
    await env.sleep(env.tick.cycles(150))
    env.finish(name, extra=faults + env.check_stream(0, size), allowed=LOSS_WARNINGS)


@cocotb.test(timeout_time=WATCHDOG_MS * 4, timeout_unit="ms")
async def resend_back_to_back_64_64(dut):
    """A go-back over a full ring at cap 64 and MSS 64 leaves no MAC-ready cycle idle."""
    await resend_back_to_back(dut, 64, 64)


@cocotb.test(timeout_time=WATCHDOG_MS * 4, timeout_unit="ms")
async def resend_back_to_back_64_1460(dut):
    """A go-back over a full ring at cap 64 and MSS 1460 leaves no MAC-ready cycle idle."""
    await resend_back_to_back(dut, 64, 1460)


@cocotb.test(timeout_time=WATCHDOG_MS * 4, timeout_unit="ms")
async def resend_back_to_back_128_64(dut):
    """A go-back over a full ring at cap 128 and MSS 64 leaves no MAC-ready cycle idle."""
    await resend_back_to_back(dut, 128, 64)


@cocotb.test(timeout_time=WATCHDOG_MS * 4, timeout_unit="ms")
async def resend_back_to_back_128_1460(dut):
    """A go-back over a full ring at cap 128 and MSS 1460 leaves no MAC-ready cycle idle."""
    await resend_back_to_back(dut, 128, 1460)


@cocotb.test(timeout_time=WATCHDOG_MS * 4, timeout_unit="ms")
async def resend_back_to_back_1518_64(dut):
    """A go-back over a full ring at cap 1518 and MSS 64 leaves no MAC-ready cycle idle."""
    await resend_back_to_back(dut, 1518, 64)


@cocotb.test(timeout_time=WATCHDOG_MS * 4, timeout_unit="ms")
async def resend_back_to_back_1518_1460(dut):
    """A go-back over a full ring at cap 1518 and MSS 1460 leaves no MAC-ready cycle idle."""
    await resend_back_to_back(dut, 1518, 1460)


@cocotb.test(timeout_time=WATCHDOG_MS * 4, timeout_unit="ms")
async def resend_back_to_back_no_pause_128_1460(dut):
    """A go-back over a full ring at cap 128 and MSS 1460 on a MAC with no pause between frames."""
    await resend_back_to_back(dut, 128, 1460, pacing=False)


@cocotb.test(timeout_time=WATCHDOG_MS * 4, timeout_unit="ms")
async def resend_back_to_back_no_pause_1518_1460(dut):
    """A go-back over a full ring at cap 1518 and MSS 1460 on a MAC with no pause between frames."""
    await resend_back_to_back(dut, 1518, 1460, pacing=False)


def window_faults(env, session, segments, acks, window, what):
    """Every resent segment ends inside the window of the highest ACK taken before its first beat."""
    info = env.sessions[session]
    faults = []
    for segment in segments:
        taken = [ack for cycle, ack in acks if cycle < segment.cycle]
        una = max(taken, key=lambda a: m.seq_diff(a, info.first_seq)) if taken else info.first_seq
        end = m.seq_add(segment.seq, len(segment.payload))
        if m.seq_diff(end, m.seq_add(una, window)) > 0:
            faults.append(f"{what}: resent segment at offset {m.seq_diff(segment.seq, info.first_seq)} of"
                          f" {len(segment.payload)} bytes in cycle {segment.cycle} ends"
                          f" {m.seq_diff(end, m.seq_add(una, window))} bytes past a window of {window}")
    return faults


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@cocotb.parametrize(cap=[1518, 128])
async def go_back_cut_by_window(dut, cap):
    """The peer's window ends every go-back at SND.UNA + 300 of 2,000 outstanding bytes.

    With the ACKs lost, two go-backs resend exactly [SND.UNA, SND.UNA + 300) in capped segments.
    With the ACKs let through, the go-back slides with the window, and once the window opens the peer
    holds every committed byte exactly once.
    """
    rng = random.Random(SEED + 40 + cap)
    env = await setup(dut, SEED + 40, bg_cap=cap)
    await env.write_template(0, 0, message(rng, 250))
    info = env.sessions[0]
    conn = env.peer.connection(info.remote_port)
    size = sm.max_payload(1460, cap)
    window = 300

    # Lose the data of eight orders at the peer
    env.peer.to_peer.drop_if = lambda frame: bool(m.parse_frame(frame).payload)
    orders = queue_orders(env, 0, 0, 8)
    await wait_orders(env, orders)
    env.peer.to_peer.drop_if = None
    faults = env.check_orders()
    arm = orders[0].frame.end_cycle
    outstanding = m.seq_diff(info.next_seq, info.first_seq)

    # Shrink the window to 300 bytes with the data outstanding, then lose every ACK
    sent = len(env.rx.sent)
    env.peer.set_window(conn, window, cycle=env.cycle)
    await env.wait_until(lambda: len(env.rx.sent) > sent, 2000, "the window update", step=4)
    update = env.rx.sent[sent]
    if m.parse_frame(update.data).window != window:
        faults.append(f"window update carries {m.parse_frame(update.data).window}, expected {window}")
    env.peer.to_engine.loss = 1.0
    await env.cycles(20)
    regs = await env.session_registers(0)
    env.log(f"{outstanding} bytes outstanding, peer window {window} from cycle {update.end_cycle + 11},"
            f" SND.WND register {regs['snd_wnd']}, credit {regs['credit']}")

    # Two exact go-backs, cut at SND.UNA + 300
    expected = [("retransmit", seq, n) for seq, n in sm.split(info.first_seq, m.seq_add(info.first_seq, window),
                                                               size)]
    env.log(f"cap {cap}: go-back of {[n for _, _, n in expected]} bytes expected in each round")
    await rounds_of_go_back(env, 0, arm, (50, 100), expected, faults)
    await env.sleep(env.tick.cycles(40))
    cut = env.engine_segments(0, ("retransmit",))
    env.log(f"{len(cut)} resent segments in the two cut rounds: {[len(s.payload) for s in cut]}")
    if len(cut) != 2 * len(expected):
        faults.append(f"{len(cut)} resent segments in the two cut rounds, expected {2 * len(expected)}")
    faults += window_faults(env, 0, cut, [], window, "cut rounds")

    # Let the ACKs through: each later resend stays inside the window of the ACKs taken before it
    env.peer.to_engine.loss = 0.0
    slide_start = env.cycle
    await env.wait_until(lambda: conn.rcv_off >= outstanding or env.cycle > slide_start + env.tick.cycles(1500),
                         env.tick.cycles(1600), "the sliding go-back", step=64)
    slid = env.engine_segments(0, ("retransmit",), slide_start)
    acks = [(f.end_cycle + 11, m.parse_frame(f.data).ack) for f in env.rx.sent if f.start_cycle >= slide_start]
    faults += window_faults(env, 0, slid, acks, window, "sliding rounds")
    env.log(f"sliding: {len(slid)} resent segments, the peer holds {conn.rcv_off} of {outstanding} bytes")

    # Open the window and take in the rest
    env.peer.set_window(conn, 65535, cycle=env.cycle)
    await env.wait_until(lambda: conn.rcv_off >= outstanding, env.tick.cycles(600), "every committed byte",
                         step=64)
    await env.sleep(env.tick.cycles(100))
    faults += env.check_stream(0, size)
    env.finish(f"go_back_cut_by_window_{cap}", extra=faults, allowed=WINDOW_WARNINGS)


class FrameWatch:
    """Calls back once, in the cycle the first frame that starts after a given cycle is first valid."""

    def __init__(self, env, after, callback):
        self.env = env
        self.after = after
        self.callback = callback
        self.first = None
        env.monitors.append(self)

    def __call__(self, cycle):
        frame = self.env.mac.current
        if self.first is None and frame is not None and frame.start_cycle > self.after:
            self.first = frame.start_cycle
            self.env.monitors.remove(self)
            self.callback(cycle)


ACK_DELAYS = (40, 120, 200, 280)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def ack_during_resend_read(dut):
    """An ACK passes the start of the second go-back segment while its 1,460 bytes are read.

    The first resent segment is built complete before its first beat, and the second one is built while
    the first is sent, so it is in the ring read from about that first beat until at least 365 words
    later. The ACK takes effect 11 cycles after its last beat, timed from the first beat at each delay
    of ACK_DELAYS. The next resent frame must start at the new SND.UNA.
    """
    rng = random.Random(SEED + 50)
    env = await setup(dut, SEED + 50, bg_cap=1518)
    await env.write_template(0, 0, message(rng, 250))
    await env.write_template(0, 1, message(rng, 64))
    info = env.sessions[0]
    faults = []
    size = sm.max_payload(1460, 1518)
    landed = []
    for trial, delay in enumerate(ACK_DELAYS):
        # Fill 3,000 bytes with every ACK lost
        env.peer.to_engine.loss = 1.0
        orders = queue_orders(env, 0, 0, 12)
        await wait_orders(env, orders)
        faults += env.check_orders()
        una = m.seq_add(info.next_seq, -3000)
        second = m.seq_add(una, size)
        ack = m.seq_add(second, 200)
        arm = orders[0].frame.end_cycle
        await env.sleep(env.tick.cycles(45))

        # Send the ACK so that its last beat ends delay - 11 cycles after the first resent beat
        sent = {}

        def send_ack(cycle, delay=delay, sent=sent):
            sent["first"] = cycle
            sent["rx"] = len(env.rx.sent)
            sent["at"] = cycle + delay - 11 - 17

        watch = FrameWatch(env, arm + env.tick.cycles(40), send_ack)
        await env.wait_for(lambda: "at" in sent, env.tick.cycles(2000), "the first resent beat")
        first = watch.first
        await env.wait_for(lambda: env.cycle >= sent["at"], 2000, "the ACK time")
        env.peer_ack(0, ack=ack)
        await env.wait_for(lambda: len(env.rx.sent) > sent["rx"], 2000, "the ACK on the receive stream")
        effect = env.rx.sent[sent["rx"]].end_cycle + 11
        for _ in range(4):
            env.order(0, 1, decision=COMMIT, decision_cycle=4)

        # The frame after the first one starts at the new SND.UNA
        nxt = await env.wait_segment(0, ("retransmit",), first + 1, env.tick.cycles(100), "the next resent frame")
        env.peer.to_engine.loss = 0.0
        head = [s for s in env.engine_segments(0, ("retransmit",), first) if s.cycle == first]
        landed.append(effect - first)
        env.log(f"trial {trial}: first resent beat in cycle {first}, ACK to offset {m.seq_diff(ack, una)} taken in"
                f" cycle {effect} ({effect - first} after it), next resent frame at offset"
                f" {m.seq_diff(nxt.seq, una)} of {len(nxt.payload)} bytes")
        if not head or head[0].seq != una or len(head[0].payload) != size:
            faults.append(f"trial {trial}: first resent frame {[(s.seq, len(s.payload)) for s in head]},"
                          f" expected {una:08x} of {size} bytes")
        if nxt.seq != ack or len(nxt.payload) != min(size, m.seq_diff(m.seq_add(una, 3000), ack)):
            faults.append(f"trial {trial}: frame after the ACK at offset {m.seq_diff(nxt.seq, una)} of"
                          f" {len(nxt.payload)} bytes, expected offset {m.seq_diff(ack, una)}")
        # Check the ACK lands inside the read of the second segment's 365 words, which starts near the
        # first resent beat
        if not 25 <= effect - first <= 320:
            faults.append(f"trial {trial}: ACK taken {effect - first} cycles after the first resent beat,"
                          f" outside the read of the second segment (25 to 320)")
        await env.drain(timeout=400000)
        faults += env.check_orders()
        conn = env.peer.connection(info.remote_port)
        await env.wait_until(lambda: conn.rcv_off >= len(info.committed), env.tick.cycles(600),
                             "every committed byte at the peer", step=256)
        await env.sleep(env.tick.cycles(100))
        regs = await env.session_registers(0)
        if regs["snd_una"] != info.next_seq or regs["snd_nxt"] != info.next_seq:
            faults.append(f"trial {trial}: SND.UNA {regs['snd_una']:08x} SND.NXT {regs['snd_nxt']:08x},"
                          f" expected both {info.next_seq:08x}")
    env.log(f"ACKs taken {landed} cycles after the first resent beat")
    faults += env.check_stream(0, size)
    # The ACKs lie below what the peer holds, which tshark takes for reordering
    env.finish("ack_during_resend_read", extra=faults, allowed=LOSS_WARNINGS)


class OrderTrain:
    """Keeps committed orders of some sessions queued back to back while active, so they hold the line."""

    def __init__(self, env, sessions, template):
        self.env = env
        self.sessions = sessions
        self.template = template
        self.orders = []
        self.active = True
        env.monitors.append(self)

        # Wake the cycle loop, which skips idle cycles without calling the monitors
        env.wake.set()

    def __call__(self, cycle):
        if not self.active:
            self.env.monitors.remove(self)
            return
        if len(self.env.strategy.pending) < 2:
            session = self.sessions[len(self.orders) % len(self.sessions)]
            self.orders.append(self.env.order(session, self.template, decision=COMMIT, decision_cycle=4))


class CommandWatch:
    """Records the cycles of the AW and W handshakes of every write to one register."""

    def __init__(self, env, address):
        self.dut = env.dut
        self.address = address
        self.aw = []
        self.w = []
        env.monitors.append(self)

    def __call__(self, cycle):
        dut = self.dut
        if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value) \
                and int(dut.s_axil_awaddr.value) == self.address:
            self.aw.append(cycle)
        if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
            self.w.append(cycle)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@cocotb.parametrize(cap=[1518, 128])
async def reopen_after_abort_cuts_resend(dut, cap):
    """A host abort meets a built resend of session 0 that waits behind orders of sessions 1 and 2.

    The abort is followed at once by a reopen of session 0 while the orders still hold the line. After
    the reset's cycle (5 cycles after the COMMAND write handshake, with no receive event or expiry near
    it) session 0 may send only its RST at the old SND.NXT and the offered resend, cut with tlast and
    tuser on its second beat. The open waits for that frame, and the new connection's SYN and orders
    must be exact.
    """
    rng = random.Random(SEED + 60 + cap)
    env = await setup(dut, SEED + 60, sessions=(0, 1, 2), bg_cap=cap)
    await env.write_template(0, 0, message(rng, 200))
    for session in (1, 2):
        await env.write_template(session, 0, message(rng, 64))
    old = env.sessions[0]
    size = sm.max_payload(1460, cap)

    # Commit 400 bytes on session 0 and lose their ACKs
    env.peer.to_engine.drop_if = lambda frame: m.parse_frame(frame).dport == old.local_port
    orders = queue_orders(env, 0, 0, 2)
    await wait_orders(env, orders)
    faults = env.check_orders()
    arm = orders[0].frame.end_cycle
    expected = sm.go_back(old.first_seq, old.next_seq, False, size)
    env.log(f"cap {cap}: session 0 has {len(old.committed)} bytes outstanding, a go-back of"
            f" {[n for _, _, n in expected]} bytes due 50 us after cycle {arm}")

    # Hold the line with orders of sessions 1 and 2 from 10 us before the expiry
    await env.sleep(arm + env.tick.cycles(40) - env.cycle)
    train = OrderTrain(env, (1, 2), 0)
    held_from = env.cycle
    await env.sleep(arm + env.tick.cycles(67) - env.cycle)

    # Keep receive events away from the abort, so that its cycle is exact
    env.peer.to_engine.drop_if = lambda frame: True
    await env.cycles(400)
    watch = CommandWatch(env, m.REG_COMMAND)
    result = await env.command(m.CMD_ABORT, 0)
    if result != m.CMD_DONE:
        faults.append(f"abort answered {result}")
    handshake = max(watch.aw[0], watch.w[0])
    reset_cycle = handshake + 5
    env.monitors.remove(watch)
    env.peer.to_engine.drop_if = None
    resent_before = env.engine_segments(0, ("retransmit",), held_from)
    env.log(f"abort written in cycle {handshake}, reset's cycle {reset_cycle}; line held by orders since cycle"
            f" {held_from}; {len(resent_before)} resent frames of session 0 got through before it")
    if resent_before:
        faults.append(f"{len(resent_before)} resent frames of session 0 passed the orders that held the line")

    # Reopen at once, and let the orders stop 5 us after the abort
    old_segments = env.segment_log.pop(0, [])
    env.sent_edge.pop(0, None)

    async def stop_train():
        await env.sleep(reset_cycle + env.tick.cycles(5) - env.cycle)
        train.active = False
        env.log(f"orders of sessions 1 and 2 stop at cycle {env.cycle}, {len(train.orders)} queued")

    cocotb.start_soon(stop_train())
    isn = m.seq_add(old.isn, 0x40000000)
    opened = env.cycle
    new = await env.open_session(0, peer_options=PeerOptions(isn=rng.getrandbits(32)), isn=isn,
                                 established=False)
    open_done = env.cycle
    await env.wait_established(0)
    env.log(f"open issued in cycle {opened}, done by cycle {open_done}")
    more = queue_orders(env, 0, 0, 3)
    await wait_orders(env, more)
    await env.drain(timeout=400000)
    await env.sleep(env.tick.cycles(100))
    faults += env.check_orders()

    # Sort what session 0 sent after the reset's cycle
    after = [f for f in sorted(env.mac.frames, key=lambda f: f.start_cycle) if f.start_cycle > reset_cycle]
    cut = [f for f in after if f.status != "ok"]
    rst, syn, stray = None, None, []
    for frame in after:
        if frame.status != "ok":
            continue
        seg = m.parse_frame(frame.data)
        if seg is None or seg.sport != old.local_port:
            continue
        if syn is None and seg.flags & m.SYN:
            syn = (frame, seg)
        elif syn is None and seg.flags & m.RST and rst is None:
            rst = (frame, seg)
        elif syn is None:
            stray.append(f"{seg.flags:02x} seq {seg.seq:08x} length {len(seg.payload)} in cycle {frame.start_cycle}")
        elif not 0 <= m.seq_diff(seg.seq, isn) <= len(new.committed) + 1:
            stray.append(f"{seg.flags:02x} seq {seg.seq:08x} after the new SYN in cycle {frame.start_cycle}")
    env.log(f"after the reset's cycle: RST {rst and rst[0].start_cycle}, cut frames"
            f" {[(f.start_cycle, f.beats, f.status) for f in cut]}, SYN {syn and syn[0].start_cycle}")
    if stray:
        faults.append(f"frames of the old connection after the abort: {stray}")
    if rst is None or rst[1].flags != m.RST | m.ACK or rst[1].seq != old.next_seq:
        faults.append(f"RST of the abort {rst and (rst[1].flags, hex(rst[1].seq))}, expected RST ACK at"
                      f" {old.next_seq:08x}")
    if len(cut) != 1:
        faults.append(f"{len(cut)} cut frames after the abort, expected the offered resend alone")
    else:
        frame = cut[0]
        prefix = PEER_MAC.to_bytes(6, "big") + LOCAL_MAC.to_bytes(6, "big")
        if frame.beats != 2 or frame.data != prefix[:len(frame.data)]:
            faults.append(f"cut frame of {frame.beats} beats starting {frame.data.hex()}, expected 2 beats of"
                          f" the resent header")
        if rst is not None and rst[0].start_cycle > frame.start_cycle:
            faults.append("the cut resend went ahead of the RST, a control frame that was ready")
        if open_done <= frame.end_cycle:
            faults.append(f"open done by cycle {open_done}, before the cut frame's last beat in cycle"
                          f" {frame.end_cycle}")
        if syn is None or syn[0].first_valid[0] <= frame.end_cycle:
            faults.append(f"SYN in cycle {syn and syn[0].first_valid[0]}, not after the cut frame's last beat"
                          f" in cycle {frame.end_cycle}")
    if syn is None or syn[1].seq != isn or syn[1].flags != m.SYN:
        faults.append(f"SYN {syn and (syn[1].flags, hex(syn[1].seq))}, expected SYN at {isn:08x}")

    # Old stream, new stream and the other sessions
    check = sm.StreamCheck(first_seq=old.first_seq, committed=bytes(old.committed), size=size)
    for item in old_segments:
        if item.payload:
            check.data(item, item.kind != "order")
    faults += [f"old session 0: {fault}" for fault in check.faults]
    for session in (0, 1, 2):
        faults += env.check_stream(session, size)
    env.finish(f"reopen_after_abort_cuts_resend_{cap}", extra=faults)


# Retransmission give-up and a retried open

GIVE_UP_CYCLES_PER_US = 80
GIVE_UP_TIMERS = ((m.REG_TICK_MODULUS, 64 * GIVE_UP_CYCLES_PER_US), (m.REG_TICK_INCREMENT, 64),
                  (m.REG_RTO_MIN, 50), (m.REG_RTO_MAX, 200), (m.REG_RTO_INITIAL, 60), (m.REG_RETRY_LIMIT, 1))
GIVE_UP_OLD_ISN = 0x7FFFFF00
GIVE_UP_PEER_ISN = 0x00300000
GIVE_UP_NEW_ISN = 0xC0000010
GIVE_UP_NEW_PEER_ISN = 0x00500000

# Cycles between retried open writes
OPEN_PERIOD = 16

# Cycles from a COMMAND write handshake to the command's step in control, as a close sets the closing flag
COMMAND_STEP = 5


def give_up_pattern(length):
    return bytes((i * 7 + 3) & 0xFF for i in range(length))


async def retry_opens(bench, first, last=None, limit=40):
    """Write COMMAND open of session 0 every OPEN_PERIOD cycles from cycle first until one is done, or
    until the next would be written after cycle last.

    Returns (scheduled cycle, write handshake, result) of every open, read from COMMAND_STATUS.
    """
    opens = []
    for index in range(limit):
        start = first + OPEN_PERIOD * index
        if last is not None and start > last:
            return opens
        if bench.cycle >= start:
            raise BenchError(f"cycle {bench.cycle}: the open of cycle {start} could not be written in time")
        write = bench.raw_request("write", m.REG_COMMAND, m.CMD_OPEN << 28, start=start)
        await write["event"].wait()
        handshake = max(write["aw_cycle"], write["w_cycle"])
        result = await bench.command_result(f"open written in cycle {handshake}", 100)
        opens.append((start, handshake, result))
        if opens[-1][2] != m.CMD_NOT_CLOSED:
            return opens
    raise BenchError(f"no open done in {limit} tries from cycle {first}")


async def give_up_round(bench, train, syn_sent=False, ack_start=None, train_end=None):
    """Reset the block, open session 0 and drive it to a retransmission give-up, then open it to the old
    remote port + 100, by retried opens from train cycles after the reset or, without train, once the RST
    has passed. Check the frames and the new connection against the model.

    With ack_start, the old peer's ACK of the order starts in that cycle, and the opens stop after
    train_end, for an ACK that comes in time to stop the timer before the expiry.

    Returns (round record, faults): the record holds the handshakes and results of the opens and the first
    beat of the RST, counted from the first cycle after the reset.
    """
    await bench.reset()
    origin = bench.reset_end
    await bench.configure()
    for address, value in GIVE_UP_TIMERS:
        await bench.write_checked(address, value)
    await bench.load_template(0, 0, give_up_pattern(64))
    old = bench.make_peer(0, window=8000)

    # Open the old connection and leave an order or the SYN unacknowledged
    if syn_sent:
        await bench.start_open(0, GIVE_UP_OLD_ISN)
        syn_old = bench.model.syn_frame(0)
        await bench.expect_frame(syn_old, "SYN of the old connection")
        outstanding = [syn_old] * GIVE_UP_TIMERS[-1][1]
    else:
        await bench.open_session(0, isn=GIVE_UP_OLD_ISN, peer_isn=GIVE_UP_PEER_ISN, peer_window=8000)
        _, order = await bench.run_order(0, 0)
        s = bench.model.sessions[0]
        resend = m.build_frame(s.remote_mac, bench.model.local_mac, bench.model.local_ip, s.remote_ip,
                               s.local_port, s.remote_port, order.seq, s.rcv_nxt, m.ACK | m.PSH,
                               s.advertised_window(), order.payload())
        outstanding = [resend] * GIVE_UP_TIMERS[-1][1]

    # Send the old peer's ACK of the order at a fixed cycle, padded to 60 bytes
    ack = None
    if ack_start is not None:
        ack = bench.peer_frame(0, m.ACK)
        bench.send_at(origin + ack_start, ack + bytes(60 - len(ack)))

    # Write the new connection's open registers ahead
    new = Peer(0, old.remote_mac, old.remote_ip, old.remote_port + 100, old.local_port, window=8000)
    bench.peers[0] = new
    await bench.write_open_registers(new, GIVE_UP_NEW_ISN)
    record = {"opens": [], "rst": None}

    # Retry the open across the give-up, or wait for the RST and open once
    limit_cycles = 400 * GIVE_UP_CYCLES_PER_US
    if train is None:
        await bench.wait_until(lambda: len(bench.tx.passed()) >= bench.frame_cursor + len(outstanding) + 1,
                               limit_cycles, "the resends and the RST of the give-up")
        await bench.cycles(50)
        write = bench.raw_request("write", m.REG_COMMAND, m.CMD_OPEN << 28, start=bench.cycle)
        await write["event"].wait()
        status = 1
        while status & 1:
            status = (await bench.read(m.REG_COMMAND_STATUS))[1]
        record["opens"] = [(None, max(write["aw_cycle"], write["w_cycle"]) - origin, (status >> 8) & 0xF)]
    else:
        await bench.wait_until(lambda: bench.cycle >= origin + train - 4, limit_cycles, "the first open")
        opens = await retry_opens(bench, origin + train, None if train_end is None else origin + train_end)
        record["opens"] = [(start - origin, handshake - origin, result) for start, handshake, result in opens]
    faults = []
    results = [result for _, _, result in record["opens"]]
    if ack is not None:
        outcome = bench.model.receive(ack)
        if outcome.drop or outcome.ack or outcome.rst_seq is not None:
            raise BenchError(f"the model takes the old peer's ACK with drop {outcome.drop}, reply"
                             f" {outcome.ack or outcome.rst_seq}")

    # Check a session that the ACK kept from giving up
    if ack is not None and m.CMD_DONE not in results:
        await bench.settle()
        frames = bench.new_frames()
        record["frames"] = [frame_text(f) for f in frames]
        record["rst"] = None
        if results != [m.CMD_NOT_CLOSED] * len(results):
            faults.append(f"open results {results}, expected NOT_CLOSED while the session stays ESTABLISHED")
        if [f.data for f in frames] != outstanding:
            faults.append(f"frames after the order {record['frames']}, expected its resends alone before the ACK"
                          f" stopped the timer")
        await bench.expect_state(0, m.ESTABLISHED, "ACK before the expiry")
        await bench.check_session(0)
        await bench.check_drop_counts("ACK before the expiry")
        return record, faults

    # Check the results with the model, which gives up before the open that is done
    if results[:-1] != [m.CMD_NOT_CLOSED] * (len(results) - 1) or results[-1] != m.CMD_DONE:
        faults.append(f"open results {results}, expected NOT_CLOSED until one open is done")
    for _ in results[:-1]:
        if bench.model.command(m.CMD_OPEN << 28) != m.CMD_NOT_CLOSED:
            faults.append("the model has closed the session before the give-up")
    rst = bench.model.give_up(0)
    if bench.model.command(m.CMD_OPEN << 28) != m.CMD_DONE:
        raise BenchError("the model refuses the open after the give-up")
    syn = bench.model.syn_frame(0)

    # Check the resends, the RST to the old port and the SYN to the new one
    await bench.wait_until(lambda: len(bench.tx.passed()) >= bench.frame_cursor + len(outstanding) + 2, 4000,
                           "the new connection's SYN")
    cut = [f for f in bench.tx.frames if f.status != "ok" and f.start_cycle > origin]
    frames = bench.new_frames()
    record["rst"] = frames[len(outstanding)].first_valid[0] - origin
    record["frames"] = [frame_text(f) for f in frames[len(outstanding):]]
    if cut:
        faults.append(f"frames cut with tuser: {[(f.start_cycle - origin, f.beats) for f in cut]}")
    try:
        bench.compare_frames(frames, outstanding + [rst, syn])
    except BenchError as error:
        faults.append(f"frames after the resends {'; '.join(record['frames'])}, expected"
                      f" {'; '.join(frame_text(data) for data in (rst, syn))}")
        bench.log.info("%s", error)
        return record, faults

    # Time the SYN's retransmission with the SYN-ACK withheld
    first = frames[-1].first_valid[0]
    again = await bench.expect_frame(syn, "SYN again", timeout=int(120 * GIVE_UP_CYCLES_PER_US))
    rto_us = (again.first_valid[0] - first) / GIVE_UP_CYCLES_PER_US
    record["rto"] = rto_us
    initial = GIVE_UP_TIMERS[4][1]
    if not initial - 1 <= rto_us <= initial + 4:
        faults.append(f"first RTO of the new connection {rto_us:.1f} us, expected RTO_INITIAL {initial} us")

    # Complete the handshake and run an order on the new connection
    await bench.establish_new_connection(0, new, GIVE_UP_NEW_ISN, GIVE_UP_NEW_PEER_ISN)
    await bench.check_status((0,), "after the give-up and the new connection")
    if ack is not None:
        await bench.check_drop_counts("old peer's ACK before the give-up")
    return record, faults


async def find_closed_write(bench, faults, syn_sent=False):
    """Return (train, phase, C) for the retried opens of give_up_round: C is the cycle after the reset of
    the give-up's CLOSED write, and the opens from train + phase find the session CLOSED first with their
    check in C.

    The rounds repeat the same inputs from a reset, so the CLOSED write falls in one cycle C of every round.
    An open is done when its check, COMMAND_STEP cycles after its write handshake, is in C or later,
    because control applies the give-up's step first in that cycle and the open's step follows it. So the
    first open done in a round is checked from C to C + OPEN_PERIOD - 1, and the phase that gives C is
    found by bisection on the phase at which the first open done wraps back by a period.
    """
    reference, found = await give_up_round(bench, None, syn_sent)
    faults += [f"reference round: {text}" for text in found]
    train = reference["rst"] - 6 * OPEN_PERIOD
    done = {}

    async def done_at(phase):
        if phase not in done:
            record, found = await give_up_round(bench, train + phase, syn_sent)
            done[phase] = record["opens"][-1][1] + COMMAND_STEP
            faults.extend(f"calibration phase {phase}: {text}" for text in found)
            bench.log.info("cycle %d: calibration phase %d: open done checked %d cycles after the reset",
                           bench.cycle, phase, done[phase])
        return done[phase]

    low, high = 0, OPEN_PERIOD
    start = await done_at(0)
    while high - low > 1:
        middle = (low + high) // 2
        if await done_at(middle) < start:
            high = middle
        else:
            low = middle
    phase = high % OPEN_PERIOD
    closed = await done_at(phase)
    if phase and await done_at(phase - 1) != closed + OPEN_PERIOD - 1:
        faults.append(f"phases {phase - 1} and {phase} give opens done in {done[phase - 1]} and {closed}, not a"
                      f" period apart less one cycle")
    bench.log.info("cycle %d: CLOSED write %d cycles after the reset, reached by the opens of phase %d",
                   bench.cycle, closed, phase)
    return train, phase, closed


async def give_up_meets_open(dut, syn_sent):
    """Retry the open across a give-up with the first open done checked from C to C + 15, where C is the
    CLOSED write's cycle, so the refused open before it is checked from C - 16 to C - 1."""
    bench = CtrlBench(dut, seed=91, pacing=False)
    await bench.start(raw_axil=True)
    bench.rx_gap = (24, 24)
    bench.watchdog = 3_000_000
    faults = []
    train, phase, closed = await find_closed_write(bench, faults, syn_sent)

    # Sweep the first open done from C
    for offset in range(OPEN_PERIOD):
        record, found = await give_up_round(bench, train + phase + offset, syn_sent)
        checks = [handshake + COMMAND_STEP - closed for _, handshake, _ in record["opens"]]
        if len(checks) < 2 or checks[-1] != offset:
            found.append(f"opens checked at C{checks[0]:+d} to C{checks[-1]:+d}, expected one refused before one"
                         f" done at C{offset:+d}")
        bench.log.info("cycle %d: open done at C%+d after one refused at C%+d, RST first beat at C%+d, new"
                       " connection's RTO %s us: %s", bench.cycle, checks[-1], checks[-2] if checks[1:] else 0,
                       record["rst"] - closed, record.get("rto"), "; ".join(found) or "passed")
        faults += [f"open checked at C{offset:+d}: {text}" for text in found]
    if faults:
        raise BenchError(f"{len(faults)} faults: " + " | ".join(faults))
    bench.finish(f"give_up_meets_open_{'syn_sent' if syn_sent else 'established'}")


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def give_up_meets_open_established(dut):
    """An ESTABLISHED session gives up on an unacknowledged order while the host retries its open."""
    await give_up_meets_open(dut, False)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def give_up_meets_open_syn_sent(dut):
    """A session gives up on an unanswered SYN while the host retries its open."""
    await give_up_meets_open(dut, True)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def give_up_meets_open_after_ack(dut):
    """The old peer's ACK of the outstanding order arrives just before a give-up, and the first open that
    finds the session CLOSED is checked in the CLOSED write's cycle C, or 3 cycles later.

    The ACK's last beat is swept from C - 24 to C - 5, so the old connection takes it, but it can come too
    late to stop the give-up. Either the session stays ESTABLISHED with nothing outstanding, or it gives up
    with its RST at the old SND.NXT, and the new connection starts with RTO_INITIAL even when the ACK's
    effects on the old connection overlap the open.
    """
    bench = CtrlBench(dut, seed=92, pacing=False)
    await bench.start(raw_axil=True)
    bench.rx_gap = (24, 24)
    bench.watchdog = 3_000_000
    faults = []
    train, phase, closed = await find_closed_write(bench, faults)

    # Sweep the ACK's last beat before the CLOSED write, with the open done at C and at C + 3
    for opened in (0, 3):
        gave_up = []
        for lead in range(24, 4, -1):
            record, found = await give_up_round(bench, train + phase + opened, ack_start=closed - lead - 14,
                                                train_end=closed + 3 * OPEN_PERIOD)
            done = [handshake + COMMAND_STEP - closed for _, handshake, result in record["opens"]
                    if result == m.CMD_DONE]
            gave_up.append(bool(done))
            if done and done != [opened]:
                found.append(f"open done at C{done[0]:+d}, expected at C{opened:+d}")
            bench.log.info("cycle %d: ACK ending at C-%d, open at C%+d: %s, RTO %s us, %s", bench.cycle, lead,
                           opened, "gave up" if done else "stayed ESTABLISHED", record.get("rto"),
                           "; ".join(found) or "no fault")
            faults += [f"ACK ending at C-{lead}, open at C{opened:+d}: {text}" for text in found]
        if gave_up != sorted(gave_up) or not gave_up[-1]:
            faults.append(f"give-up by ACK lead from C-24 to C-5 with the open at C{opened:+d}: {gave_up},"
                          f" expected none up to a lead and every one after it, the last included")
    if faults:
        raise BenchError(f"{len(faults)} faults: " + " | ".join(faults))
    bench.finish("give_up_meets_open_after_ack")
