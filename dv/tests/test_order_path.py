# Directed order-path tests

import os
import random
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb import model as m
from tb.env import (ABORT, COMMIT, FORCED, LOCAL_PORT_BASE, PEER_PORT_BASE, REFUSALS, RESULT_NAMES, Field,
                    OrderRequest, ReadyHold, TopEnv, beats_of, valid_gaps)
from tb.pcap import WINDOW_WARNINGS
from tb.peer import PeerOptions
from tb.stimulus import Schedule, connection, inject, peer_frame

SEED = int(os.environ.get("COA_SEED", "11"))


def message(rng, length):
    return bytes(rng.randrange(256) for _ in range(length))


async def setup(dut, seed=SEED, sessions=(0,), pacing=True, peer=None, **kwargs):
    """Start the environment, configure the globals and open the given sessions."""
    env = TopEnv(dut, seed=seed, **kwargs)
    env.mac.pacing = pacing
    await env.start()
    await env.configure()
    for session in sessions:
        options = peer(session) if peer else None
        await env.open_session(session, peer_options=options)
    env.log(f"setup done at cycle {env.cycle}, sessions {list(sessions)}")
    return env


def settle(env, faults, name):
    """Report the order faults and run the MAC, peer and tshark checks."""
    env.finish(name, extra=faults)


@cocotb.test()
async def trigger_latency(dut):
    """Trigger to first valid beat on an idle line is 3 cycles, and beat k is valid in cycle 3 + k."""
    env = await setup(dut, pacing=False)
    rng = random.Random(SEED)
    await env.write_template(0, 1, message(rng, 64))
    faults = []
    for attempt in range(3):
        await env.cycles(50)
        order = await env.send_order(0, 1, decision=COMMIT, decision_cycle=4)
        faults += env.check_order(order)
        frame = order.frame
        latency = frame.first_valid[0] - order.t0
        env.log(f"trigger to first valid beat: {latency} cycles (order {attempt})")
        if latency != 3:
            faults.append(f"latency {latency} cycles, expected 3")
        late = [k for k, c in enumerate(frame.first_valid) if c != order.t0 + 3 + k]
        if late:
            faults.append(f"beats {late[:4]} not valid in cycle 3 + k")
    await env.drain()
    settle(env, faults, "trigger_latency")


async def deadline_case(env, template, offset, pad_mode, late, faults):
    """One order with one field at its last accepted cycle, or one cycle later."""
    if pad_mode:
        deadline = offset // 4 - 2
    else:
        deadline = min(offset // 4 - 2, 10)
    cycle = deadline + (1 if late else 0)
    order = await env.send_order(0, template, fields=[Field(offset, 0xA1B2C3D4 ^ offset, cycle=cycle)],
                                 decision=COMMIT, decision_cycle=cycle + 20)
    faults += env.check_order(order)
    codes = [m.FORCED_DEADLINE, m.ABORTED] if late else [m.COMMITTED]
    got = [r.code for r in order.results]
    env.log(f"{'pad' if pad_mode else 'in-order'} field at offset {offset} in cycle {cycle}: "
            f"{[str(r) for r in order.results]}")
    if got != codes:
        faults.append(f"field at {offset} cycle {cycle} pad {pad_mode}: codes {got}, expected {codes}")
    if late and order.forced is not None and order.forced.cycle != order.t0 + cycle + 1:
        faults.append(f"FORCED_DEADLINE in cycle {order.forced.cycle - order.t0}, expected {cycle + 1}")


@cocotb.test()
async def late_field_deadline(dut):
    """A field at B is accepted in cycle B/4 - 2 and forced at B/4 - 1 (cycle 10 and 11 in order)."""
    env = await setup(dut, pacing=False)
    rng = random.Random(SEED + 1)
    faults = []
    body = bytearray(message(rng, 256))
    for offset in (70, 71, 100, 101, 150, 151):
        start = offset - m.HEADER_BYTES
        body[start:start + 4] = bytes(4)
    pad_offset = 54 + 200
    body[pad_offset - 54:pad_offset - 52] = bytes(2)
    await env.write_template(0, 2, bytes(body), pad_mode=0)
    await env.write_template(0, 3, bytes(body), pad_mode=1, pad_offset=pad_offset)
    for offset in (70, 71, 100, 101):
        for late in (False, True):
            await deadline_case(env, 2, offset, 0, late, faults)
    for offset in (70, 71, 100, 101, 150, 151):
        for late in (False, True):
            await deadline_case(env, 3, offset, 1, late, faults)
    await env.drain()
    settle(env, faults, "late_field_deadline")


async def moved_deadline_case(env, held, template, offset, pad_mode, late, busy, faults):
    """One field at the last beat before its deadline beat, or at the deadline beat itself.

    The deadline beat is k - 4 for k = floor(B / 4), and 8 in in-order mode. With busy, the order is
    staged behind a 256-byte order and the field is presented in the first cycle its beat is on the bus.
    Otherwise the line is idle, the MAC holds the beat before the deadline beat for 5 more cycles, and
    the field comes in the last cycle of that hold or in the first cycle of the deadline beat.
    """
    deadline = offset // 4 - 4 if pad_mode else min(offset // 4 - 4, 8)
    beat = deadline if late else deadline - 1
    data = 0xC0FFEE00 ^ offset
    if busy:
        env.order(0, 2, decision=COMMIT, decision_cycle=4)
        field = Field(offset, data, at_beat=beat)
        order = env.order(0, template, fields=[field], decision=COMMIT, decision_beat=deadline + 4)
    else:
        cycle = 3 + deadline - 1 + 5 + (1 if late else 0)
        field = Field(offset, data, cycle=cycle)
        order = env.order(0, template, fields=[field], decision=COMMIT, decision_cycle=cycle + 20)
        # Hold beat k, valid from cycle 3 + k on an idle line
        held.hold(3 + deadline - 1, 5, order)
    await env.wait_order(order)
    await env.drain()
    held.release()
    faults += env.check_orders()
    h = env.h_at(order, field.presented)
    codes = [m.FORCED_DEADLINE, m.ABORTED] if late else [m.COMMITTED]
    got = [r.code for r in order.results]
    env.log(f"{'pad' if pad_mode else 'in-order'} field at offset {offset}, {'busy line' if busy else 'beat held'}:"
            f" cycle {field.presented - order.t0} with beat {h} on the bus, {[str(r) for r in order.results]}")
    if h != beat:
        faults.append(f"field at {offset} presented with beat {h} on the bus, expected {beat}")
    if got != codes:
        faults.append(f"field at {offset} pad {pad_mode} busy {busy} in cycle {field.presented - order.t0}:"
                      f" codes {got}, expected {codes}")


@cocotb.test()
async def late_field_deadline_moved(dut):
    """A busy line or a held beat moves the deadline: the beat rule decides, not the cycle, in both modes."""
    env = await setup(dut, pacing=False)
    held = ReadyHold(env)
    rng = random.Random(SEED + 7)
    faults = []
    body = bytearray(message(rng, 256))
    for offset in (70, 101):
        start = offset - m.HEADER_BYTES
        body[start:start + 4] = bytes(4)
    pad_offset = 54 + 200
    body[pad_offset - 54:pad_offset - 52] = bytes(2)
    await env.write_template(0, 2, bytes(body), pad_mode=0)
    await env.write_template(0, 3, bytes(body), pad_mode=1, pad_offset=pad_offset)
    for busy in (False, True):
        for template, pad_mode in ((2, 0), (3, 1)):
            for offset in (70, 101):
                for late in (False, True):
                    await moved_deadline_case(env, held, template, offset, pad_mode, late, busy, faults)
    settle(env, faults, "late_field_deadline_moved")


@cocotb.test()
async def pad_mode_checksum(dut):
    """Pad mode with eight fields at even and odd offsets, a replaced field and a late pad word."""
    env = await setup(dut)
    rng = random.Random(SEED + 2)
    offsets = [60, 67, 80, 93, 110, 121, 140, 155]
    length = 180
    pad_offset = 54 + 170
    body = bytearray(message(rng, length))
    for offset in offsets:
        body[offset - 54:offset - 50] = bytes(4)
    body[pad_offset - 54:pad_offset - 52] = bytes(2)
    await env.write_template(0, 4, bytes(body), pad_mode=1, pad_offset=pad_offset)
    faults = []
    for trial in range(6):
        fields = [Field(o, rng.getrandbits(32), cycle=3 + i) for i, o in enumerate(offsets)]
        if trial % 2:
            fields.append(Field(offsets[0], rng.getrandbits(32), cycle=12))
        if trial == 4:
            fields = [Field(o, 0, cycle=3 + i) for i, o in enumerate(offsets)]
        if trial == 5:
            fields = [Field(o, 0xFFFFFFFF if i == 0 else 0, cycle=3 + i) for i, o in enumerate(offsets[:2])]
        order = await env.send_order(0, 4, fields=fields, decision=COMMIT, decision_cycle=20)
        faults += env.check_order(order)
        env.log(f"pad trial {trial}: {[str(r) for r in order.results]}")
    await env.drain()
    settle(env, faults, "pad_mode_checksum")


@cocotb.test()
async def abort_on_last_beat(dut):
    """Abort and commit in the cycle the last beat is loaded, and a commit one cycle late."""
    env = await setup(dut)
    rng = random.Random(SEED + 3)
    await env.write_template(0, 5, message(rng, 97))
    faults = []
    before = await env.session_registers(0)
    order = await env.send_order(0, 5, decision=ABORT, decision_at_last_load=True)
    faults += env.check_order(order)
    env.log(f"abort at last load: {[str(r) for r in order.results]}, {order.frame.beats} beats,"
            f" status {order.frame.status}")
    if order.frame.beats != beats_of(97) or order.frame.status != "aborted":
        faults.append(f"abort on last beat: {order.frame.beats} beats, status {order.frame.status}")
    await env.cycles(20)
    after = await env.session_registers(0)
    if after["snd_nxt"] != before["snd_nxt"]:
        faults.append(f"SND.NXT moved from {before['snd_nxt']:08x} to {after['snd_nxt']:08x} after an abort")
    order = await env.send_order(0, 5, decision=COMMIT, decision_at_last_load=True)
    faults += env.check_order(order)
    env.log(f"commit at last load: {[str(r) for r in order.results]}")
    late = await env.send_order(0, 5, decision=COMMIT, decision_beat=beats_of(97) - 1)
    faults += env.check_order(late)
    env.log(f"commit one beat late: {[str(r) for r in late.results]}")
    if [r.code for r in late.results] != [m.FORCED_UNDECIDED, m.ABORTED]:
        faults.append(f"late commit gave {[r.code for r in late.results]}")
    await env.drain()
    settle(env, faults, "abort_on_last_beat")


@cocotb.test()
async def sequence_wrap(dut):
    """Orders whose bytes cross 2^32, checked on the wire, at the peer and in the ring."""
    env = TopEnv(dut, seed=SEED)
    await env.start()
    await env.configure()
    info = await env.open_session(0, isn=0xFFFFFF40)
    rng = random.Random(SEED + 4)
    await env.write_template(0, 0, message(rng, 200))
    faults = []
    for _ in range(3):
        order = await env.send_order(0, 0, decision=COMMIT, decision_cycle=5)
        faults += env.check_order(order)
        env.log(f"wrap order: {[str(r) for r in order.results]}")
    await env.drain()
    ring = await env.read_ring(0, info.first_seq, len(info.committed))
    if ring != bytes(info.committed):
        faults.append("ring readback differs from the committed bytes across the wrap")
    registers = await env.session_registers(0)
    if registers["snd_nxt"] != info.next_seq:
        faults.append(f"SND.NXT {registers['snd_nxt']:08x}, expected {info.next_seq:08x}")
    settle(env, faults, "sequence_wrap")


@cocotb.test()
async def rst_during_frame(dut):
    """An RST from the peer while a speculative frame streams: FORCED_RESET, tuser, SND.NXT kept."""
    env = await setup(dut, sessions=(0,))
    rng = random.Random(SEED + 5)
    await env.write_template(0, 6, message(rng, 256))
    faults = []
    committed = await env.send_order(0, 6, decision=COMMIT, decision_cycle=3)
    faults += env.check_order(committed)
    await env.drain()
    before = await env.session_registers(0)
    info = env.sessions[0]
    order = env.order(0, 6, decision=COMMIT, decision_beat=70)
    await env.wait_for(lambda: order.t0 is not None, 1000, "handshake")
    conn = env.peer.connection(info.remote_port)
    env.peer.send_rst(conn, cycle=env.cycle)
    await env.wait_order(order)
    env.log(f"order under RST: {[str(r) for r in order.results]}, frame {order.frame.beats} beats"
            f" status {order.frame.status}")
    if [r.code for r in order.results] != [m.FORCED_RESET, m.ABORTED]:
        faults.append(f"results {[str(r) for r in order.results]}, expected FORCED_RESET then ABORTED")
    if order.frame is None or isinstance(order.frame, str) or order.frame.status != "aborted":
        faults.append("frame under RST did not end with tuser")
    elif order.frame.beats >= beats_of(256):
        faults.append("frame under RST ran to its full length")
    await env.cycles(50)
    after = await env.session_registers(0)
    if after["snd_nxt"] != before["snd_nxt"]:
        faults.append(f"SND.NXT moved from {before['snd_nxt']:08x} to {after['snd_nxt']:08x}")
    if after["state"] != m.CLOSED:
        faults.append(f"state {after['state']} after RST, expected CLOSED")
    refused = await env.send_order(0, 6, decision=COMMIT)
    if [r.code for r in refused.results] != [m.REFUSED_STATE]:
        faults.append(f"trigger after RST gave {[str(r) for r in refused.results]}")
    await env.drain()
    settle(env, faults, "rst_during_frame")


@cocotb.test()
async def refusal_reasons(dut):
    """Every refusal code, its cycle 3 timing and the sequence number and length it carries."""
    sessions = (0, 1, 2)
    small_window = PeerOptions(isn=0x01000000, window=150, ack_every=False)

    def peer(session):
        if session == 1:
            return PeerOptions(isn=0x02000000, mss=100)
        if session == 2:
            return small_window
        return PeerOptions(isn=0x03000000)

    env = await setup(dut, sessions=sessions, peer=peer)
    rng = random.Random(SEED + 6)
    faults = []
    for session in sessions:
        await env.write_template(session, 0, message(rng, 64))
        await env.write_template(session, 1, message(rng, 120))

    # Closed session
    env.templates[(3, 0)] = bytes(256)
    env.descriptors[(3, 0)] = (0, 0, 0)
    closed = await env.send_order(3, 0)
    env.log(f"closed session: {[str(r) for r in closed.results]}")
    if [r.code for r in closed.results] != [m.REFUSED_STATE]:
        faults.append(f"closed session gave {[str(r) for r in closed.results]}")

    # Template never made valid
    env.templates[(0, 5)] = bytes(256)
    await env.write_descriptor(0, 5, 0, wait=False)
    order = await env.send_order(0, 5)
    faults += env.check_order(order)
    env.log(f"invalid template: {[str(r) for r in order.results]}")
    if [r.code for r in order.results] != [m.REFUSED_TEMPLATE]:
        faults.append(f"invalid template gave {[str(r) for r in order.results]}")

    # Write a template word late
    await env.write(m.TEMPLATE_BASE + 8192 * 0 + 256 * 1, 0x11223344)
    order = await env.send_order(0, 1)
    faults += env.check_order(order)
    env.log(f"template rewritten: {[str(r) for r in order.results]}")
    if [r.code for r in order.results] != [m.REFUSED_TEMPLATE]:
        faults.append(f"rewritten template gave {[str(r) for r in order.results]}")

    # Length above the peer's MSS
    order = await env.send_order(1, 1)
    faults += env.check_order(order)
    env.log(f"above MSS: {[str(r) for r in order.results]}")
    if [r.code for r in order.results] != [m.REFUSED_MSS]:
        faults.append(f"length above MSS gave {[str(r) for r in order.results]}")

    # Refuse for credit
    first = env.order(2, 1, decision=COMMIT, decision_cycle=0)
    second = env.order(2, 0, decision=COMMIT)
    await env.wait_order(first)
    await env.wait_order(second)
    faults += env.check_order(first)
    faults += env.check_order(second)
    env.log(f"credit with in-flight: {[str(r) for r in first.results]} then {[str(r) for r in second.results]}")
    if [r.code for r in second.results] != [m.REFUSED_CREDIT]:
        faults.append(f"in-flight credit gave {[str(r) for r in second.results]}")
    await env.cycles(100)
    third = await env.send_order(2, 0)
    faults += env.check_order(third)
    env.log(f"credit: {[str(r) for r in third.results]}")
    if [r.code for r in third.results] != [m.REFUSED_CREDIT]:
        faults.append(f"credit gave {[str(r) for r in third.results]}")

    await env.drain()
    settle(env, faults, "refusal_reasons")


@cocotb.test()
async def open_during_refused_triggers(dut):
    """A session opens while the strategy triggers a CLOSED session every 16 cycles and is refused each time."""
    env = await setup(dut, sessions=(0,))
    closed = (1 << len(dut.s_trig_session)) - 1
    triggers = []
    triggering = [True]

    def keep_triggering(cycle):
        while triggering[0] and len(env.strategy.pending) < 2:
            triggers.append(env.order(closed, 0, decision=COMMIT, decision_cycle=4, delay=12))

    env.monitors.append(keep_triggering)
    await env.cycles(100)
    start = env.cycle
    faults = []
    try:
        await env.open_session(1, timeout=20000)
    except AssertionError as error:
        faults.append(f"open under refused triggers: {error}")
    finally:
        triggering[0] = False
        env.monitors.remove(keep_triggering)
    opened = env.cycle
    await env.drain()

    # Check the trigger period and that every trigger was refused
    during = [o for o in triggers if o.t0 is not None and start <= o.t0 <= opened]
    spacing = sorted({b.t0 - a.t0 for a, b in zip(during, during[1:])})
    env.log(f"session 1 open took {opened - start} cycles under {len(during)} refused triggers"
            f" {spacing} cycles apart")
    if spacing != [16]:
        faults.append(f"triggers {spacing} cycles apart, not every 16")
    # Check the refusals here, because the model knows only opened sessions
    for order in (o for o in triggers if o.t0 is not None):
        final = order.final
        if final is None or final.code != m.REFUSED_STATE or final.cycle != order.t0 + 3:
            faults.append(f"trigger at t0 {order.t0} on the CLOSED session: {final}, expected REFUSED_STATE in cycle 3")
    settle(env, faults, "open_during_refused_triggers")


@cocotb.test()
async def refusal_closing(dut):
    """A trigger while a close waits for an order in flight is refused with REFUSED_CLOSING."""
    env = await setup(dut)
    rng = random.Random(SEED + 11)
    faults = []
    await env.write_template(0, 0, message(rng, 64))
    await env.write_template(0, 2, message(rng, 256))
    long_order = env.order(0, 2, decision=COMMIT, decision_beat=40)
    await env.wait_for(lambda: long_order.t0 is not None, 1000, "handshake")
    await env.write(m.REG_COMMAND, (m.CMD_CLOSE << 28) | 0)
    written = env.cycle
    closing = env.order(0, 0, decision=COMMIT)
    state = await env.read(m.SESSION_BASE)
    status = await env.read(m.REG_COMMAND_STATUS)
    env.log(f"close written in cycle {written} (order t0 {long_order.t0}), SESSION_STATE then {state:#x},"
            f" COMMAND_STATUS {status:#x}")
    if (status >> 8) & 0xF not in (m.CMD_DONE,):
        faults.append(f"close answered COMMAND_STATUS result {(status >> 8) & 0xF}")
    if not state >> 4 & 1:
        faults.append(f"closing bit clear after the close command (SESSION_STATE {state:#x})")
    await env.wait_order(long_order)
    await env.wait_order(closing)
    faults += env.check_order(long_order)
    faults += env.check_order(closing)
    env.log(f"closing: {[str(r) for r in closing.results]} t0 {closing.t0}, long order decided"
            f" {long_order.decided}, last beat {long_order.frame.end_cycle}")
    if [r.code for r in closing.results] != [m.REFUSED_CLOSING]:
        faults.append(f"close in progress gave {[str(r) for r in closing.results]}")
    await env.drain()
    settle(env, faults, "refusal_closing")


@cocotb.test()
async def forced_field_codes(dut):
    """Fields outside the message, past the pad word, overlapping and a ninth offset."""
    env = await setup(dut, pacing=False)
    rng = random.Random(SEED + 7)
    body = bytearray(message(rng, 200))
    body[:200] = bytes(200)
    await env.write_template(0, 0, bytes(body))
    await env.write_template(0, 1, bytes(body), pad_mode=1, pad_offset=54 + 100)
    faults = []
    cases = [
        (0, [Field(50, 1, cycle=3)], m.FORCED_RANGE),
        (0, [Field(54 + 197, 1, cycle=3)], m.FORCED_RANGE),
        (1, [Field(54 + 98, 1, cycle=3)], m.FORCED_PAD),
        (0, [Field(60, 1, cycle=3), Field(62, 2, cycle=4)], m.FORCED_OVERLAP),
        (1, [Field(54 + 8 * i, i + 1, cycle=2 + i) for i in range(9)], m.FORCED_COUNT),
        (1, [Field(54 + 8 * i, i + 1, cycle=2 + i) for i in range(8)] + [Field(54, 99, cycle=10)], None),
    ]
    for template, fields, code in cases:
        order = await env.send_order(0, template, fields=fields, decision=COMMIT, decision_cycle=30)
        faults += env.check_order(order)
        got = [r.code for r in order.results]
        env.log(f"fields {[(f.offset, f.cycle) for f in fields]}: {[str(r) for r in order.results]}")
        want = [code, m.ABORTED] if code is not None else [m.COMMITTED]
        if got != want:
            faults.append(f"fields {[(f.offset, f.cycle) for f in fields]} gave {got}, expected {want}")
    await env.drain()
    settle(env, faults, "forced_field_codes")


@cocotb.test()
async def all_sessions_line_rate(dut):
    """64-byte orders round-robin over every session: no idle beat while an order waits."""
    env = TopEnv(dut, seed=SEED)
    await env.start()
    await env.configure()
    sessions = range(env.build.sessions)
    rng = random.Random(SEED + 8)
    for session in sessions:
        await env.open_session(session, peer_options=PeerOptions(isn=rng.getrandbits(32), scale=3,
                                                                 window=1 << 18), scale=2, window=1 << 16)
        await env.write_template(session, 0, message(rng, 64))
    env.log(f"{len(sessions)} sessions open at cycle {env.cycle}")
    rounds = 4 if env.build.sessions == 64 else 24
    orders = []
    env.measure_gaps = True
    for _ in range(rounds):
        for session in sessions:
            orders.append(env.order(session, 0, decision=COMMIT, decision_cycle=rng.randint(0, 6)))
    start = env.cycle
    await env.drain(timeout=200000)
    env.measure_gaps = False
    faults = env.check_orders(orders)
    beats = sum(o.frame.beats for o in orders if o.frame is not None and not isinstance(o.frame, str))
    env.log(f"{len(orders)} orders, {beats} beats in {env.cycle - start} cycles;"
            f" idle MAC-ready cycles with an order waiting: {env.gap_cycles}")
    if env.gap_cycles:
        faults.append(f"{env.gap_cycles} cycles with the MAC ready, an order waiting and no valid beat,"
                      f" first at {env.gap_log[:5]}")
    for session in list(sessions)[:4]:
        info = env.sessions[session]
        ring = await env.read_ring(session, info.first_seq, len(info.committed))
        if ring != bytes(info.committed):
            faults.append(f"session {session}: ring readback differs from committed bytes")
    settle(env, faults, "all_sessions_line_rate")


@cocotb.test()
async def mac_backpressure(dut):
    """Orders with fields under heavy random MAC backpressure; deadlines follow the loaded beats."""
    env = await setup(dut, sessions=(0, 1), mac_backpressure=0.4)
    rng = random.Random(SEED + 9)
    body = bytearray(message(rng, 160))
    for offset in (80, 120):
        body[offset - 54:offset - 50] = bytes(4)
    body[150 - 54:152 - 54] = bytes(2)
    for session in (0, 1):
        await env.write_template(session, 0, bytes(body), pad_mode=1, pad_offset=150)
    faults = []
    orders = []
    for i in range(30):
        fields = [Field(80, rng.getrandbits(32), cycle=rng.randint(0, 40)),
                  Field(120, rng.getrandbits(32), cycle=rng.randint(0, 60))]
        decision = COMMIT if rng.random() < 0.8 else ABORT
        latest = max(f.cycle for f in fields)
        orders.append(env.order(i % 2, 0, fields=fields, decision=decision,
                                decision_cycle=latest + rng.randint(0, 20)))
    await env.drain(timeout=100000)
    faults += env.check_orders(orders)
    counts = {}
    for order in orders:
        for r in order.results:
            counts[r.code] = counts.get(r.code, 0) + 1
    env.log(f"backpressure results: {counts}")
    for session in (0, 1):
        info = env.sessions[session]
        ring = await env.read_ring(session, info.first_seq, len(info.committed))
        if ring != bytes(info.committed):
            faults.append(f"session {session}: ring readback differs from committed bytes")
    settle(env, faults, "mac_backpressure")


@cocotb.test()
async def drops_without_open_order(dut):
    """Fields and decisions with no open order are counted; those of a refused order are not."""
    env = await setup(dut)
    await env.write_template(0, 0, bytes(64))
    faults = []
    fields_before = await env.read(m.REG_FIELD_DROPS)
    decisions_before = await env.read(m.REG_DECISION_DROPS)

    # Strobes with nothing open
    at = env.cycle + 10
    env.strategy.raw(at, field=(60, 0x12345678))
    env.strategy.raw(at + 3, decision=COMMIT)
    env.strategy.raw(at + 5, field=(64, 1), decision=ABORT)
    await env.cycles(30)

    # Strobe a refused order
    env.templates[(3, 0)] = bytes(256)
    env.descriptors[(3, 0)] = (0, 0, 0)
    refused = await env.send_order(3, 0, fields=[Field(60, 7, cycle=1)], decision=COMMIT, decision_cycle=2)
    env.log(f"refused order with early strobes: {[str(r) for r in refused.results]}")

    # Field after a forced abort
    order = await env.send_order(0, 0, fields=[Field(40, 1, cycle=3), Field(60, 2, cycle=5)],
                                 decision=COMMIT, decision_cycle=8)
    faults += env.check_order(order)
    await env.cycles(20)
    fields_after = await env.read(m.REG_FIELD_DROPS)
    decisions_after = await env.read(m.REG_DECISION_DROPS)
    env.log(f"FIELD_DROPS {fields_before} -> {fields_after}, DECISION_DROPS {decisions_before} -> {decisions_after}")
    if (fields_after - fields_before) & 0xFFFFFFFF != 2:
        faults.append(f"FIELD_DROPS rose by {fields_after - fields_before}, expected 2")
    if (decisions_after - decisions_before) & 0xFFFFFFFF != 2:
        faults.append(f"DECISION_DROPS rose by {decisions_after - decisions_before}, expected 2")
    if [r.code for r in refused.results] != [m.REFUSED_STATE]:
        faults.append(f"closed session gave {[str(r) for r in refused.results]}")
    await env.drain()
    settle(env, faults, "drops_without_open_order")


# Control frames at the end of an order

def quiet_peer(session):
    """A peer that never acknowledges data on its own, so only the test's segments reach the engine."""
    return PeerOptions(isn=0x05000000 + 0x100000 * session, ack_every=False)


def expected_seq(old, new, start, last_transfer, advanced):
    """SND.NXT as a control frame starting in cycle start reads it, with a same-cycle write forwarded."""
    return new if advanced and start >= last_transfer else old


@cocotb.test()
async def ack_at_order_end(dut):
    """An ACK that starts in or after the cycle an order's last beat is transferred carries the new SND.NXT."""
    env = await setup(dut, pacing=False, peer=quiet_peer)
    await env.configure_timers(delack_time=0)
    rng = random.Random(SEED + 12)
    await env.write_template(0, 0, message(rng, 64))
    schedule = Schedule(env)
    conn = connection(env)
    info = env.sessions[0]
    beats = beats_of(64)
    faults = []
    at_boundary = []
    for offset in range(-50, -22, 2):
        # Trigger in t0, so beat k is valid in t0 + 3 + k and the last one is transferred in X
        t0 = env.cycle + 80
        planned = t0 + 3 + beats - 1
        orders = []
        schedule.at(t0 - 1, lambda c: orders.append(env.order(0, 0, decision=COMMIT, decision_cycle=1)))

        # Let 6 bytes of peer data take effect (11 cycles after their last beat) in X + offset
        data = message(rng, 6)
        frame = peer_frame(env, conn, m.ACK | m.PSH, payload=data)
        conn.send_buffer += data
        conn.snd_nxt = m.seq_add(conn.snd_nxt, len(data))
        conn.last_send_cycle = env.cycle
        rcv_nxt = conn.snd_nxt
        frame_beats = (len(frame) + 3) // 4
        sent = []
        start = planned + offset - 11 - (frame_beats - 1)
        schedule.at(start - 1, lambda c: sent.append(inject(env, frame, "peer data")))
        answered = conn.probes_answered
        await env.wait_for(lambda: orders and orders[0].final is not None, 2000, "the order")
        await env.drain()
        order = orders[0]

        if order.frame is None or isinstance(order.frame, str) or order.frame.end_cycle != planned \
                or order.t0 != t0 or sent[0].end_cycle != start + frame_beats - 1:
            raise AssertionError(f"offset {offset}: handshake in {order.t0} (planned {t0}), last beat transferred"
                                 f" in {getattr(order.frame, 'end_cycle', None)} (planned {planned}), data ended in"
                                 f" {sent[0].end_cycle} (planned {start + frame_beats - 1})")
        last = order.frame.end_cycle
        effect = sent[0].end_cycle + 11

        # Check the order without the data when it took effect after the order read RCV.NXT in its cycle 2
        late = effect >= t0 + 2
        if late:
            del conn.send_buffer[-len(data):]
        faults += env.check_order(order)
        if late:
            conn.send_buffer += data
        old = order.seq
        new = m.seq_add(old, 64)

        # Check the one ACK against SND.NXT in its start cycle, the cycle before its first beat
        acks = [s for s in env.engine_segments(0, None, start) if s.flags == m.ACK and not s.payload]
        name = f"data effect X{effect - last:+d}"
        if len(acks) != 1:
            faults.append(f"{name}: {len(acks)} ACKs, expected 1")
            continue
        ack = acks[0]
        started = ack.cycle - 1
        want = expected_seq(old, new, started, last, order.final.code == m.COMMITTED)
        env.log(f"{name}: ACK starts in X{started - last:+d}, first beat in X{ack.cycle - last:+d}, seq {ack.seq:08x}"
                f" (SND.NXT {old:08x} before X, {new:08x} from X), ack {ack.ack:08x}")
        if started == last:
            at_boundary.append(offset)
        if ack.seq != want or ack.ack != rcv_nxt or ack.window != info.advertised:
            faults.append(f"{name}: ACK starting in X{started - last:+d} has seq {ack.seq:08x} ack {ack.ack:08x}"
                          f" window {ack.window}, expected seq {want:08x} ack {rcv_nxt:08x} window {info.advertised}")
        if conn.probes_answered != answered:
            faults.append(f"{name}: the peer found the ACK at {ack.seq:08x} unacceptable and answered it")
    if not at_boundary:
        faults.append("no ACK started in the cycle of an order's last-beat transfer, so the case was not reached")
    env.log(f"ACKs started at the frame boundary for data offsets {at_boundary}")
    settle(env, faults, "ack_at_order_end")


@cocotb.test()
async def abort_rst_at_order_end(dut):
    """The RST of a host abort that spares an order carries the new SND.NXT, also from the last-beat cycle."""
    env = await setup(dut, pacing=False, sessions=())
    held = ReadyHold(env)
    axil = env.record_axil()
    rng = random.Random(SEED + 13)
    await env.write_template(0, 0, message(rng, 64))
    schedule = Schedule(env)
    beats = beats_of(64)
    faults = []
    at_boundary = []
    for index, hold in enumerate((1, 8, 16, 20, 22, 24, 25, 26, 28, 32, 40)):
        # Open on new ports each time, so a connection that the peer kept is never taken for this one
        info = await env.open_session(0, peer_options=quiet_peer(index), local_port=LOCAL_PORT_BASE + 100 + index,
                                      remote_port=PEER_PORT_BASE + 100 + index)
        conn = connection(env)
        await env.cycles(20)

        # Hold the last beat for hold cycles and write the abort in the cycle it is first valid
        t0 = env.cycle + 40
        loaded = t0 + 3 + beats - 1
        order = OrderRequest(session=0, template=0, decision=COMMIT, decision_cycle=1)
        schedule.at(t0 - 1, lambda c: env.strategy.queue(order))
        held.hold(3 + beats - 1, hold, order)
        writes = []

        def abort(cycle):
            writes.append(cocotb.start_soon(env.write(m.REG_COMMAND, m.CMD_ABORT << 28)))

        schedule.at(loaded - 1, abort)
        await env.wait_order(order, 2000)
        await env.drain()
        await writes[0]
        held.release()
        status = await env.read(m.REG_COMMAND_STATUS)
        handshake = axil.last_write(m.REG_COMMAND).start
        faults += env.check_order(order)
        if order.t0 != t0 or order.frame is None or isinstance(order.frame, str) \
                or order.frame.first_valid[-1] != loaded:
            raise AssertionError(f"hold {hold}: handshake in {order.t0} (planned {t0}), last beat first valid in"
                                 f" {order.frame.first_valid[-1] if order.frame else None} (planned {loaded})")
        last = order.frame.end_cycle
        old = order.seq
        new = m.seq_add(old, 64)
        committed = order.final.code == m.COMMITTED

        # Check the one RST against SND.NXT in its start cycle
        rsts = [s for s in env.engine_segments(0, None, t0) if s.flags & m.RST]
        name = f"hold {hold}"
        if status != m.CMD_DONE << 8:
            faults.append(f"{name}: COMMAND_STATUS 0x{status:x} after the abort")
        if len(rsts) != 1:
            faults.append(f"{name}: {len(rsts)} RSTs, expected 1")
            continue
        rst = rsts[0]
        started = rst.cycle - 1
        want = expected_seq(old, new, started, last, committed)
        codes = [RESULT_NAMES[r.code] for r in order.results]
        env.log(f"{name}: abort written in L{handshake - loaded:+d}, results {codes}, last beat transferred"
                f" in X = L{last - loaded:+d}, RST starts in X{started - last:+d}, seq {rst.seq:08x}"
                f" (SND.NXT {old:08x} before X, {new:08x} from X)")
        if committed and started == last:
            at_boundary.append(hold)
        if rst.seq != want or rst.flags != m.RST | m.ACK or rst.ack != conn.snd_nxt:
            faults.append(f"{name}: RST starting in X{started - last:+d} has flags {rst.flags:02x} seq {rst.seq:08x}"
                          f" ack {rst.ack:08x}, expected RST ACK at {want:08x} acknowledging {conn.snd_nxt:08x}")
        if not conn.reset_by_engine:
            faults.append(f"{name}: the peer did not accept the RST at {rst.seq:08x}")
        if committed and conn.delivered != bytes(info.committed):
            faults.append(f"{name}: the peer holds {len(conn.delivered)} bytes, {len(info.committed)} committed")
    if not at_boundary:
        faults.append("no RST of a spared order started in the cycle of its last-beat transfer, so the case was"
                      " not reached")
    env.log(f"RSTs of spared orders started at the frame boundary for holds {at_boundary}")
    env.finish("abort_rst_at_order_end", extra=faults, peer=False)


# Staged orders that leave before their first beat

# Frame ahead by beats: its template on session 0 and message bytes
AHEAD_MESSAGES = {15: (1, 6), 44: (2, 122)}
PAUSE_CYCLES = 3
STAGED_LEAD = 60


class ReadyLog:
    """s_trig_ready by cycle, as the strategy driver sampled it."""

    def __init__(self, env):
        self.seen = {}
        drive = env.strategy.drive

        def logged(cycle, trig_ready, tx_valid, tx_ready):
            self.seen[cycle] = trig_ready
            return drive(cycle, trig_ready, tx_valid, tx_ready)

        env.strategy.drive = logged


@dataclass
class StagedPlan:
    """One point of a sweep: the frame ahead, the MAC pause and the event of the staged order.

    kind is "abort" (strategy abort in the staged order's cycle lag), "reset" (peer RST whose reset
    cycle is the event, staged order triggered lag cycles before it, or at the earliest with lag None)
    or "credit" (refusal for credit in the staged order's cycle 2). offset places the event relative to
    the cycle in which the frame ahead's last beat is transferred.
    """

    kind: str
    ahead: int
    pause: bool
    offset: int
    lag: int = None

    @property
    def name(self):
        lag = "staged order at the earliest" if self.lag is None else f"staged order's cycle {self.lag}"
        return (f"{self.kind}, {self.ahead}-beat frame ahead{' paused' if self.pause else ''},"
                f" event at X{self.offset:+d} in the {lag}")


def release_cycle(order):
    """Last cycle in which an order holds a launch slot."""
    if order.refused:
        return order.t0 + 2
    return max(order.frame.end_cycle + 1, order.decided)


def first_ready(orders, handshake):
    """First cycle after a handshake in which the acceptance rules raise s_trig_ready."""
    cycle = handshake + 3
    while True:
        opened = any(o.t0 <= cycle <= (o.t0 + 2 if o.refused else o.decided) for o in orders)
        held = sum(o.t0 <= cycle <= release_cycle(o) for o in orders)
        if not opened and held < 2:
            return cycle
        cycle += 1


def frame_faults(name, frame, first):
    """A frame starts in cycle first and keeps tvalid high up to its last beat."""
    if frame is None or isinstance(frame, str):
        return [f"{name}: no frame on the line"]
    faults = []
    if frame.first_valid[0] != first:
        faults.append(f"{name}: first beat valid in cycle {frame.first_valid[0]}, expected {first}")
    gaps = valid_gaps(frame)
    if gaps:
        faults.append(f"{name}: tvalid low before beats {gaps[:4]}")
    if frame.status == "underrun":
        faults.append(f"{name}: tvalid fell after {frame.beats} beats without tlast")
    return faults


def cut_faults(env, name, order, expected, cause):
    """An order ended by an abort or reset in cycle cause: beats, tuser and every byte against the model."""
    frame = order.frame
    if frame is None or isinstance(frame, str):
        return [f"{name}: no frame on the line"]
    cut = min(env.h_at(order, cause) + 2, beats_of(expected.length))
    want = expected.frame()[:4 * cut]
    faults = []
    if frame.status != "aborted" or frame.beats != cut:
        faults.append(f"{name}: {frame.beats} beats ending {frame.status}, expected {cut} with tuser")
    bad = [i for i in range(min(len(frame.data), len(want))) if frame.data[i] != want[i]]
    if bad or len(frame.data) != len(want):
        shown = ", ".join(f"{i}: {frame.data[i]:02x} vs {want[i]:02x}" for i in bad[:8])
        faults.append(f"{name}: cut frame of {len(frame.data)} bytes differs from the model's {len(want)} at"
                      f" bytes {shown or 'beyond the common part'}")
    return faults


def order_counts(totals, session, results):
    """Add one order's results to the expected ORDERS_* and BYTES_COMMITTED counts."""
    counts = totals.setdefault(session, [0] * 6)
    codes = [code for code, _, _, _ in results]
    for code, _, _, length in results:
        if code in (m.COMMITTED, m.ABORTED):
            counts[m.ORDERS_LAUNCHED] += 1
        if code == m.COMMITTED:
            counts[m.ORDERS_COMMITTED] += 1
            counts[m.BYTES_COMMITTED] += length
        if code == m.ABORTED and not any(c in FORCED for c in codes):
            counts[m.ORDERS_ABORTED] += 1
        if code in FORCED:
            counts[m.ORDERS_FORCED] += 1
        if code in REFUSALS:
            counts[m.ORDERS_REFUSED] += 1


async def counter_faults(env, totals, label):
    """Read the order counters of every session in totals and compare them."""
    faults = []
    for session, counts in sorted(totals.items()):
        read = [await env.counter(session, 4 * index) for index in range(6)]
        env.log(f"{label}: session {session} order counters {read}, expected {counts}")
        if read != counts:
            names = [m.COUNTER_NAMES[i] for i in range(6) if read[i] != counts[i]]
            faults.append(f"{label}: session {session} counters {names} read {read}, expected {counts}")
    return faults


def hung_faults(env, name, error, following, ahead):
    """Describe a next order that never finished: its frame beat by beat against the model."""
    faults = [f"{name}: {error}"]
    frame = following.frame
    if ahead.frame is not None and not isinstance(ahead.frame, str):
        ahead.checked = True
        faults += env.check_order(ahead)
    if following.t0 is None or frame is None or isinstance(frame, str):
        return faults + [f"{name}: next order handshake in {following.t0}, no frame on the line"]
    following.seq = env.sessions[following.session].next_seq
    expected = env.expected_order(following)
    expected.decide(True)
    full = expected.frame()
    words = [full[i:i + 4] for i in range(0, len(full), 4)]
    seen = [frame.data[i:i + 4] for i in range(0, len(frame.data), 4)]
    shifted = [k for k, word in enumerate(seen) if k < len(words) and word != words[k]]
    first = shifted[0] if shifted else None
    faults.append(f"{name}: next order handshake in {following.t0}, frame of {frame.beats} beats ending"
                  f" {frame.status or 'open'}, expected {len(words)} beats; first wrong beat {first}"
                  + (f" carries {seen[first].hex()} (model beat"
                     f" {words.index(seen[first]) if seen[first] in words else None}), expected {words[first].hex()}"
                     if first is not None else ""))
    return faults + frame_faults(f"{name}: next order", frame, frame.first_valid[0])


async def staged_point(env, plan, pause, readies, totals):
    """Run one point: frame ahead, staged order and its event, next order.

    Returns the faults and whether the next order hung, which ends the sweep.
    """
    name = plan.name
    template, _ = AHEAD_MESSAGES[plan.ahead]
    schedule = Schedule(env)
    t0 = env.cycle + STAGED_LEAD
    last_valid = t0 + 3 + plan.ahead - 1
    end = last_valid + (PAUSE_CYCLES if plan.pause else 0)
    event = end + plan.offset
    pause.hold(last_valid - 1 if plan.pause else None, PAUSE_CYCLES)

    # Queue the frame ahead, the staged order and the next order
    if plan.kind == "abort":
        staged_t0 = event - plan.lag
        staged = OrderRequest(session=1, template=0, decision=ABORT, decision_cycle=plan.lag)
    else:
        staged_t0 = t0 + 3 if plan.lag is None else event - plan.lag
        staged = OrderRequest(session=1, template=0, decision=COMMIT, decision_cycle=0)
    if plan.kind == "credit":
        staged_t0 = event - 2
    ahead = OrderRequest(session=0, template=template, decision=COMMIT, decision_cycle=0)
    following = OrderRequest(session=0, template=0, decision=COMMIT, decision_cycle=0)
    schedule.at(t0 - 1, lambda c: env.strategy.queue(ahead))
    schedule.at(staged_t0 - 1, lambda c: (env.strategy.queue(staged), env.strategy.queue(following)))

    # Send the peer RST so that the reset's cycle is the event
    sent = []
    if plan.kind == "reset":
        conn = connection(env, 1)
        rst = peer_frame(env, conn, m.RST | m.ACK)
        rst_beats = (max(len(rst), 60) + 3) // 4
        schedule.at(event - 13 - rst_beats, lambda c: sent.append(inject(env, rst, "peer RST")))
    try:
        await env.wait_for(lambda: following.final is not None, 2000, f"{name}: the next order")
        await env.drain(timeout=2000)
    except AssertionError as error:
        pause.release()
        return hung_faults(env, name, error, following, ahead), True
    pause.release()

    # Check the plan
    faults = []
    missed = []
    if ahead.t0 != t0 or staged.t0 != staged_t0:
        missed.append(f"handshakes in {ahead.t0} and {staged.t0}, planned {t0} and {staged_t0}")
    if getattr(ahead.frame, "end_cycle", None) != end:
        missed.append(f"frame ahead ended in {getattr(ahead.frame, 'end_cycle', None)}, planned {end}")
    if sent and sent[0].end_cycle + 13 != event:
        missed.append(f"RST ended in {sent[0].end_cycle}, planned {event - 13}")
    if missed:
        return [f"{name}: plan missed: {'; '.join(missed)}"], False

    # Check the frame ahead and the next order against the model
    faults += env.check_order(ahead)
    faults += frame_faults(f"{name}: frame ahead", ahead.frame, t0 + 3)
    info = env.sessions[1]
    staged.checked = True
    ahead.checked = True
    if plan.kind == "reset" and not staged.refused:
        staged.seq = info.next_seq
        staged.expected = env.expected_order(staged)
        staged.expected.decide(True)
        staged.expected.reset()
    else:
        faults += env.check_order(staged)
    if staged.refused:
        code = m.REFUSED_CREDIT if plan.kind == "credit" else m.REFUSED_STATE
        staged_results = [(code, 1, info.next_seq, staged.length)]
        staged_causes = [staged.t0 + 2]
        behind = ahead.frame
    else:
        cause = staged.decided if plan.kind == "abort" else event
        faults += cut_faults(env, f"{name}: staged order", staged, staged.expected, cause)
        faults += frame_faults(f"{name}: staged order", staged.frame, max(staged.t0 + 3, end + 1))
        staged_results = staged.expected.results()
        final = max(staged.frame.end_cycle + 1, staged.decided)
        staged_causes = [event, final] if plan.kind == "reset" else [final]
        behind = staged.frame
    following.checked = True
    faults += env.check_order(following)
    faults += frame_faults(f"{name}: next order", following.frame,
                           max(following.t0 + 3, behind.end_cycle + 1))

    # Check s_trig_ready from the staged handshake to the next one
    due = first_ready([ahead, staged], staged.t0)
    high = [c for c in range(staged.t0 + 1, due) if readies.seen.get(c) and c != staged.decided]
    if high or following.t0 != due:
        faults.append(f"{name}: s_trig_ready high in {high[:4]}, next handshake in {following.t0}, expected"
                      f" ready first in {due}")

    # Check every result and its cycle against the result queue
    queue = m.ResultQueue()
    items = [(ahead, ahead.expected.results(), [max(end + 1, ahead.decided)]),
             (staged, staged_results, staged_causes),
             (following, following.expected.results(),
              [max(following.frame.end_cycle + 1, following.decided)])]
    for age, (order, results, causes) in enumerate(items):
        for position, (result, cause) in enumerate(zip(results, causes)):
            queue.push(cause, age, result, forced=position < len(results) - 1)
        order_counts(totals, order.session, results)
    want = [(cycle, *result) for cycle, result in queue.issue()]
    got = [(r.cycle, r.code, r.session, r.seq, r.length) for r in env.results if r.cycle >= t0]
    if got != want:
        faults.append(f"{name}: results (cycle, code, session, seq, length) {got}, expected {want}")

    # Log the point
    staged_frame = staged.frame.beats if staged.frame is not None else 0
    env.log(f"{name}: X = {end}, staged handshake X{staged.t0 - end:+d}"
            f" {[RESULT_NAMES[r[0]] for r in staged_results]} with {staged_frame} beats,"
            f" next handshake X{following.t0 - end:+d}, first beat X{following.frame.first_valid[0] - end:+d}")
    return faults, False


async def staged_setup(dut, seed):
    """Open sessions 0 and 1, write the templates and clear the order counters."""
    env = await setup(dut, seed=seed, sessions=(0, 1), pacing=False)
    rng = random.Random(seed)
    await env.write_template(0, 0, message(rng, 40))
    for template, length in AHEAD_MESSAGES.values():
        await env.write_template(0, template, message(rng, length))
    await env.write_template(1, 0, message(rng, 40))
    for session in (0, 1):
        await env.clear_counters(session, [4 * index for index in range(6)])
    return env, ReadyHold(env), ReadyLog(env)


async def staged_sweep(env, pause, readies, kind, offsets, lags, rng=None):
    """Sweep the event over offsets and lags, for both frames ahead, with and without a MAC pause."""
    faults = []
    totals = {0: [0] * 6, 1: [0] * 6}
    drops = [await env.read(m.REG_FIELD_DROPS), await env.read(m.REG_DECISION_DROPS)]
    index = 0
    for ahead in AHEAD_MESSAGES:
        for paused in (False, True):
            for offset in offsets:
                for lag in lags:
                    plan = StagedPlan(kind, ahead, paused, offset, lag)
                    found, hung = await staged_point(env, plan, pause, readies, totals)
                    faults += found
                    index += 1
                    if hung:
                        env.log(f"{plan.name}: the next order did not finish, so the sweep ends here")
                        return faults
                    if kind != "reset":
                        continue

                    # Reopen session 1 on new ports after its reset
                    state = await env.session_state(1)
                    if state != m.CLOSED:
                        faults.append(f"{plan.name}: session 1 in state {state} after the RST, expected CLOSED")
                    await env.open_session(1, peer_options=PeerOptions(isn=rng.getrandbits(32)),
                                           local_port=LOCAL_PORT_BASE + 100 + index,
                                           remote_port=PEER_PORT_BASE + 100 + index)
            label = f"{kind}, {ahead}-beat frame ahead{' paused' if paused else ''}"
            faults += await counter_faults(env, totals, label)

    # Check the strobe drop counts and SND.NXT
    after = [await env.read(m.REG_FIELD_DROPS), await env.read(m.REG_DECISION_DROPS)]
    if after != drops:
        faults.append(f"FIELD_DROPS and DECISION_DROPS went from {drops} to {after}")
    faults += await env.snd_nxt_faults((0, 1))
    env.log(f"{kind}: {index} points, {len(faults)} faults")
    return faults


@cocotb.test()
async def staged_abort_then_order(dut):
    """A staged order aborted in its cycle 1, 2 or 3 across the frame ahead's end, and an order at once behind it."""
    env, pause, readies = await staged_setup(dut, SEED + 14)
    faults = await staged_sweep(env, pause, readies, "abort", range(-8, 2), (1, 2, 3))
    settle(env, faults, "staged_abort_then_order")


@cocotb.test()
async def staged_reset_then_order(dut):
    """A peer RST resets a staged order's session across the frame ahead's end, and another session's order follows."""
    env, pause, readies = await staged_setup(dut, SEED + 15)
    rng = random.Random(SEED + 15)
    faults = await staged_sweep(env, pause, readies, "reset", range(-8, 2), (1, 2, 3, None), rng)
    settle(env, faults, "staged_reset_then_order")


@cocotb.test()
async def staged_credit_refusal_then_order(dut):
    """A staged order refused for credit in each of the frame ahead's last cycles, and an order at once behind it."""
    env, pause, readies = await staged_setup(dut, SEED + 16)
    faults = await env.close_window(1)
    faults += await staged_sweep(env, pause, readies, "credit", range(-7, 2), (2,))
    env.finish("staged_credit_refusal_then_order", extra=faults, allowed=WINDOW_WARNINGS)
