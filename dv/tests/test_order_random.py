# Random order test

import os
import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb import model as m
from tb import sender_model as sm
from tb.env import ABORT, BOTH, COMMIT, RESULT_NAMES, Field, TopEnv, beats_of
from tb.pcap import WINDOW_WARNINGS
from tb.peer import PeerOptions

SEEDS = [int(s) for s in os.environ.get("COA_RANDOM_SEEDS", "1,2,3").split(",")]
ORDERS = int(os.environ.get("COA_RANDOM_ORDERS", "150"))
RETRY_SEEDS = [int(s) for s in os.environ.get("COA_RETRY_SEEDS", "71,72").split(",")]
RETRY_TRIGGERS = int(os.environ.get("COA_RETRY_TRIGGERS", "3000"))
STALL_CYCLES = 5000


def make_template(rng, max_length):
    """Random message with zeroed late-field slots; returns (bytes, length, pad mode, pad offset, slots)."""
    length = rng.randint(8, max_length)
    body = bytearray(rng.randrange(256) for _ in range(length))
    pad_mode = rng.random() < 0.5
    limit = length - (6 if pad_mode else 4)
    slots = []
    position = m.HEADER_BYTES + rng.randint(0, 6)
    while len(slots) < 6 and position - m.HEADER_BYTES <= limit:
        slots.append(position)
        position += 4 + rng.randint(0, 30)
    if pad_mode and not slots:
        pad_mode = False
    for slot in slots:
        body[slot - 54:slot - 50] = bytes(4)
    pad_offset = 0
    if pad_mode:
        pad_offset = slots[-1] + 4
        pad_offset += pad_offset % 2
        if pad_offset + 2 > m.HEADER_BYTES + length:
            slots.pop()
            pad_offset = slots[-1] + 4 if slots else m.HEADER_BYTES
            pad_offset += pad_offset % 2
        body[pad_offset - 54:pad_offset - 52] = bytes(2)
    return bytes(body), length, int(pad_mode), pad_offset, slots


def make_order(rng, env, session, template, shape):
    """Random fields and decision for one order on a template shape."""
    length, pad_mode, pad_offset, slots = shape
    beats = beats_of(length)
    fields = []
    for slot in slots:
        if rng.random() < 0.6:
            deadline = slot // 4 - 2 if pad_mode else min(slot // 4 - 2, 10)
            fields.append(Field(slot, rng.getrandbits(32), cycle=max(0, deadline + rng.randint(-8, 2))))
    # Keep stray fields off the message, because a field over nonzero template bytes is undefined
    if rng.random() < 0.05:
        offset = rng.choice([rng.randint(40, 53), rng.randint(m.HEADER_BYTES + length - 3, 330)])
        fields.append(Field(offset, rng.getrandbits(32), cycle=rng.randint(0, 12)))
    choice = rng.random()
    kwargs = {}
    if choice < 0.70:
        kwargs["decision"] = COMMIT
    elif choice < 0.88:
        kwargs["decision"] = ABORT
    elif choice < 0.94:
        kwargs["decision"] = BOTH
    else:
        kwargs["decision"] = COMMIT
        kwargs["decision_beat"] = beats - 1
    if "decision_beat" not in kwargs:
        timing = rng.random()
        if timing < 0.15:
            kwargs["decision_at_last_load"] = True
        else:
            latest = max(f.cycle for f in fields) + 1 if fields else 0
            kwargs["decision_cycle"] = rng.randint(latest, latest + beats // 2)
    delay = rng.choice([0, 0, 0, 1, 5, 40])
    return env.order(session, template, fields=fields, delay=delay, **kwargs)


@cocotb.test()
@cocotb.parametrize(seed=SEEDS)
async def random_orders(dut, seed):
    """Random orders across sessions with backpressure, commits, aborts and late fields."""
    rng = random.Random(seed)
    env = TopEnv(dut, seed=seed, mac_backpressure=(0.0, 0.15, 0.3)[seed % 3], host_ready=0.7)
    await env.start()
    await env.configure()
    sessions = list(range(min(env.build.sessions, 6)))
    shapes = {}
    eff_mss = {}
    for session in sessions:
        mss = rng.choice([200, 1460, 1460])
        peer_mss = rng.choice([None, 120, 1460, 1460])
        scale = rng.choice([None, 0, 2, 7])
        options = PeerOptions(isn=rng.getrandbits(32), mss=peer_mss, scale=scale, window=rng.choice([30000, 1 << 16, 1 << 20]))
        if scale is None:
            options.window = min(options.window, 0xFFFF)
        await env.open_session(session, peer_options=options, mss=mss, window=rng.choice([4000, 1 << 20]),
                               scale=rng.randint(0, 8), isn=rng.choice([rng.getrandbits(32), 0xFFFFF000]))
        eff_mss[session] = min(mss, 536 if peer_mss is None else peer_mss)
        for template in range(min(env.build.templates, 3)):
            body, length, pad_mode, pad_offset, slots = make_template(rng, 256)
            await env.write_template(session, template, body, length=length, pad_mode=pad_mode, pad_offset=pad_offset)
            shapes[(session, template)] = (length, pad_mode, pad_offset, slots)
    env.log(f"seed {seed}: {len(sessions)} sessions open, effective MSS {eff_mss}, backpressure {env.mac.backpressure}")

    orders = []
    for i in range(ORDERS):
        session = rng.choice(sessions)
        template = rng.randrange(min(env.build.templates, 3))
        orders.append(make_order(rng, env, session, template, shapes[(session, template)]))
    start = env.cycle
    await env.drain(timeout=400000)
    env.log(f"seed {seed}: {len(orders)} orders done in {env.cycle - start} cycles")

    # Orders against the model
    faults = env.check_orders(orders)
    counts = {}
    for order in orders:
        length = shapes[(order.session, order.template)][0]
        if length > eff_mss[order.session] and not order.refused:
            faults.append(f"order at t0 {order.t0}: length {length} above MSS {eff_mss[order.session]} accepted")
        if length <= eff_mss[order.session] and order.refused:
            faults.append(f"order at t0 {order.t0}: refused {order.final}")
        for result in order.results:
            counts[result.code] = counts.get(result.code, 0) + 1
    env.log(f"seed {seed}: result counts {dict(sorted(counts.items()))}")

    # Session registers and rings
    faults += await env.snd_nxt_faults(sessions)
    for session in sessions:
        info = env.sessions[session]
        ring_bytes = 1 << env.ring_width
        tail = bytes(info.committed[-ring_bytes // 2:])
        seq = m.seq_add(info.next_seq, -len(tail))
        ring = await env.read_ring(session, seq, len(tail))
        if ring != tail:
            faults.append(f"session {session}: ring readback differs from the committed bytes")
    env.finish(f"random_orders_{seed}", extra=faults)


class Pauses:
    """MAC ready that drops for random bursts of 1 to 12 cycles, on top of the line pacing."""

    def __init__(self, env, rng, rate):
        self.env = env
        self.ready = env.mac.ready
        self.rng = rng
        self.rate = rate
        self.left = 0
        self.cycles = 0
        env.mac.ready = self

    def __call__(self, cycle):
        ready = self.ready(cycle)
        if not self.left and self.rng.random() < self.rate:
            self.left = self.rng.randint(1, 12)
        if self.left:
            self.left -= 1
            self.cycles += 1
            ready = False
        self.env.mac.tready = ready
        return ready


def retry_length(rng):
    """Message length for short, middling and long frames, often the 15-beat minimum."""
    return rng.choice([6, rng.randint(6, 20), rng.randint(21, 60), rng.randint(61, 120)])


def queue_retry_traffic(rng, env, sending, zero_window, templates, count):
    """Queue random orders of the sessions with credit, most of them followed by a burst of retries
    on a session without credit.

    Every retry is decided in cycle 0, 1 or 2, before its refusal, and follows at once, so the
    strategy offers a trigger in every cycle in which s_trig_ready is high. The other orders commit
    in their handshake cycle or a few cycles later, and one in five aborts somewhere between its
    handshake and its last beat.
    """
    orders = []
    while len(orders) < count:
        session = rng.choice(sending)
        template = rng.randrange(templates)
        beats = beats_of(env.descriptors[(session, template)][0])
        delay = rng.choice([0] * 8 + [1, 2, 4, 9])
        if rng.random() < 0.2:
            orders.append(env.order(session, template, decision=ABORT, decision_cycle=rng.randint(0, beats),
                                    delay=delay))
        else:
            orders.append(env.order(session, template, decision=COMMIT,
                                    decision_cycle=rng.choice([0, 0, 0, 1, 2, 3, 5]), delay=delay))
        if rng.random() < 0.75:
            session = rng.choice(zero_window)
            for _ in range(rng.randint(1, 6)):
                orders.append(env.order(session, rng.randrange(templates), decision=COMMIT,
                                        decision_cycle=rng.choice([0, 0, 1, 2])))
    return orders


def staged_after_refusal(env):
    """Accepted orders handshaken in cycle 3 of a refused trigger while the order frame ahead was
    still on the line; returns (order, frame ahead, cycles from the handshake to its last beat)."""
    found = []
    ahead = None
    previous = None
    for order in env.strategy.handshakes:
        if order.refused:
            previous = order
            continue
        frame = None if ahead is None else ahead.frame
        on_line = frame is not None and not isinstance(frame, str) and frame.end_cycle >= order.t0
        if previous is not None and previous.refused and order.t0 == previous.t0 + 3 and on_line:
            found.append((order, frame, frame.end_cycle - order.t0))
        ahead = order
        previous = order
    return found


async def refused_retries(dut, seed, paused, name):
    """Run retries on sessions without credit among random orders of the others, and check them."""
    rng = random.Random(seed)
    env = TopEnv(dut, seed=seed)
    pauses = None
    if paused:
        pauses = Pauses(env, random.Random(seed * 11 + 5), 0.06)
    else:
        env.mac.pacing = False
    await env.start()
    await env.configure()
    sessions = list(range(min(env.build.sessions, 6)))
    zero_window = rng.sample(sessions, 1 if len(sessions) < 6 else 2)
    sending = [s for s in sessions if s not in zero_window]
    templates = min(env.build.templates, 4)
    faults = []

    # Open every session and write its templates
    for session in sessions:
        await env.open_session(session, peer_options=PeerOptions(isn=rng.getrandbits(32)), window=1 << 16)
        for template in range(templates):
            length = retry_length(rng)
            await env.write_template(session, template, bytes(rng.randrange(256) for _ in range(length)))
    lengths = sorted({env.descriptors[(s, t)][0] for s in sessions for t in range(templates)})
    env.log(f"{name}: sessions {sessions}, no credit on {zero_window}, message lengths {lengths}")

    # Close the peer window of the sessions without credit
    for session in zero_window:
        closed = await env.close_window(session)
        assert not closed, closed[0]

    # Run the traffic until every trigger has its final result, or until none comes for a while
    env.strategy.retry_at_once = True
    start = env.cycle
    orders = queue_retry_traffic(rng, env, sending, zero_window, templates, RETRY_TRIGGERS)
    progress = [0, start]

    def finished_or_stuck():
        if len(env.results) != progress[0]:
            progress[:] = [len(env.results), env.cycle]
        return all(o.final is not None for o in orders) or env.cycle - progress[1] > STALL_CYCLES

    await env.wait_until(finished_or_stuck, 40 * RETRY_TRIGGERS + STALL_CYCLES, "the retry traffic", step=16)
    stuck = [o for o in orders if o.final is None]
    if stuck:
        faults.append(f"no result for {STALL_CYCLES} cycles after cycle {progress[1]}, {len(stuck)} triggers"
                      f" unfinished, first {env.describe(stuck[0])}")
        env.strategy.pending.clear()
    else:
        await env.drain(timeout=20000)
    taken = sum(o.t0 is not None for o in orders)
    env.log(f"{name}: {taken} of {len(orders)} triggers taken in {env.cycle - start} cycles"
            f"{'' if pauses is None else f', {pauses.cycles} pause cycles'}")

    # Check every handshaken order against the model
    orders = [o for o in orders if o.t0 is not None]
    faults += env.check_orders(orders)
    counts = {}
    for order in orders:
        code = RESULT_NAMES.get(order.final.code, order.final.code) if order.final else "unfinished"
        counts[code] = counts.get(code, 0) + 1
        codes = [r.code for r in order.results]
        if order.session in zero_window and codes != [m.REFUSED_CREDIT]:
            faults.append(f"trigger on session {order.session} at t0 {order.t0}: results"
                          f" {[str(r) for r in order.results]}, expected REFUSED_CREDIT")
        if order.session in sending and order.refused:
            faults.append(f"order of session {order.session} at t0 {order.t0}: refused {order.final}")
    env.log(f"{name}: final results {dict(sorted(counts.items()))}")

    # Check the ready in cycle 3 of every refusal
    handshakes = env.strategy.handshakes
    late = [(a.t0, b.t0 - a.t0) for a, b in zip(handshakes, handshakes[1:])
            if a.refused and b.delay == 0 and b.t0 != a.t0 + 3]
    for t0, distance in late[:8]:
        faults.append(f"trigger refused at t0 {t0}: next handshake {distance} cycles later, expected 3")

    # Check the first beats and the stream on the line
    bound = env.first_beat_bound(m.BG_CAP_RESET)
    for order in orders:
        frame = order.frame
        if order.refused or frame is None or isinstance(frame, str):
            continue
        allowed, _ = bound(frame, order.t0)
        if frame.first_valid[0] > allowed:
            faults.append(f"order at t0 {order.t0}: first beat in cycle {frame.first_valid[0] - order.t0},"
                          f" allowed {allowed - order.t0}")
    underruns = env.mac.underruns()
    env.log(f"{name}: {len(env.mac.frames)} frames on the line, {len(env.mac.aborted())} cut with tuser,"
            f" {len(underruns)} with tvalid low inside the frame")
    for session in sessions:
        faults += env.check_stream(session, sm.max_payload(1460, m.BG_CAP_RESET))

    # Count the staged orders handshaken in cycle 3 of a refused trigger
    staged = staged_after_refusal(env)
    spread = {}
    for _, _, distance in staged:
        spread[distance] = spread.get(distance, 0) + 1
    aborted = sum(1 for order, _, _ in staged if order.final is not None and order.final.code == m.ABORTED)
    shortest = sum(1 for _, frame, distance in staged if frame.beats == 15 and distance == 2)
    env.log(f"{name}: {len(staged)} staged orders started in cycle 3 of a refused trigger ({aborted} aborted),"
            f" by cycles from handshake to the last beat ahead {dict(sorted(spread.items()))}")
    env.log(f"{name}: {shortest} of them behind a 15-beat frame whose last beat came in their cycle 2")
    floor = len(orders) // 30
    if len(staged) < floor:
        faults.append(f"only {len(staged)} staged orders started in cycle 3 of a refused trigger, floor {floor}")

    # Check SND.NXT of every session
    faults += await env.snd_nxt_faults(sessions)
    env.finish(name, extra=faults, allowed=WINDOW_WARNINGS)


@cocotb.test()
@cocotb.parametrize(seed=RETRY_SEEDS)
async def refused_retries_among_orders(dut, seed):
    """Retries refused for credit at the port rate among random orders, with tready always high."""
    await refused_retries(dut, seed, False, f"refused_retries_among_orders_{seed}")


@cocotb.test()
@cocotb.parametrize(seed=RETRY_SEEDS)
async def refused_retries_among_orders_paused(dut, seed):
    """As refused_retries_among_orders, with random MAC pauses and the line pacing."""
    await refused_retries(dut, seed, True, f"refused_retries_among_orders_paused_{seed}")
