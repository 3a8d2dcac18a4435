# Random order test

import os
import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb import model as m
from tb.env import ABORT, BOTH, COMMIT, Field, TopEnv, beats_of
from tb.peer import PeerOptions

SEEDS = [int(s) for s in os.environ.get("COA_RANDOM_SEEDS", "1,2,3").split(",")]
ORDERS = int(os.environ.get("COA_RANDOM_ORDERS", "150"))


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
    for session in sessions:
        info = env.sessions[session]
        registers = await env.session_registers(session)
        if registers["snd_nxt"] != info.next_seq:
            faults.append(f"session {session}: SND.NXT {registers['snd_nxt']:08x}, expected {info.next_seq:08x}")
        ring_bytes = 1 << env.ring_width
        tail = bytes(info.committed[-ring_bytes // 2:])
        seq = m.seq_add(info.next_seq, -len(tail))
        ring = await env.read_ring(session, seq, len(tail))
        if ring != tail:
            faults.append(f"session {session}: ring readback differs from the committed bytes")
    env.finish(f"random_orders_{seed}", extra=faults)
