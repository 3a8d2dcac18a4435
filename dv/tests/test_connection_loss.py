# Connection state tests under loss

import os
import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from ctrl_bench import STATE_NAMES  # noqa: E402
from tb import model as m  # noqa: E402
from tb import sender_model as sm  # noqa: E402
from tb.env import COMMIT, PEER_PORT_BASE, TopEnv  # noqa: E402
from tb.pcap import LOSS_WARNINGS  # noqa: E402
from tb.peer import DELAY, DROP, DUPLICATE, PeerOptions, with_flags  # noqa: E402

SEED = int(os.environ.get("COA_SEED", "91"))
SEEDS = [int(seed) for seed in os.environ.get("COA_CLOSE_SEEDS", "93,96").split(",")]
WATCHDOG_MS = 40
FAULTS = [DROP, DUPLICATE, DELAY]

# Run the tick at 160 cycles per microsecond, the fewest at which the wheel keeps its 2 us bound
CYCLES_PER_US = 160
RTO_US = 50
TIME_WAIT_US = 100
TIMERS = {"tick_increment": 64, "tick_modulus": 64 * CYCLES_PER_US, "rto_min": RTO_US, "rto_initial": RTO_US,
          "rto_max": 800, "retry_limit": 30, "time_wait_time": TIME_WAIT_US}

# The peer resends after our RTO, so that our own retransmission of the SYN is seen first
PEER_RTO_US = 60

# A delayed frame arrives after the retransmission of either end has been answered
DELAY_US = 75

# While a frame is lost or delayed, the states are checked half an RTO after it
GAP_US = 25

# The peer listens, so a port without a connection is in LISTEN
LISTEN = "LISTEN"


def own_rng(seed):
    """Random choices of the test, apart from those of the environment seeded with seed."""
    return random.Random(seed + 1000)


def message(rng, length):
    return bytes(rng.randrange(256) for _ in range(length))


async def setup(dut, seed):
    """Start with fast-forward on and the peer acting on SYN-ACK loss and on segments for no connection."""
    env = TopEnv(dut, seed=seed)
    env.fast_forward = True
    await env.start()
    await env.configure()
    await env.configure_timers(**TIMERS)
    env.peer.resend_syn_ack = True
    env.peer.reset_closed = True
    env.peer.rto_cycles = env.tick.cycles(PEER_RTO_US)
    env.log(f"setup done at cycle {env.cycle}, timers {TIMERS}")
    return env


def peer_connection(env, session):
    """The peer's newest connection on the session's port, live or closed."""
    conns = env.peer.all_connections(env.sessions[session].remote_port)
    return conns[-1] if conns else None


async def states(env, session):
    """The engine's state from SESSION_STATE and the peer model's, by name."""
    state = await env.session_state(session)
    conn = peer_connection(env, session)
    return STATE_NAMES.get(state, str(state)), LISTEN if conn is None else conn.state


async def expect_states(env, session, engine, peer, what):
    got = await states(env, session)
    env.log(f"{what}: engine {got[0]}, peer {got[1]} in cycle {env.cycle}")
    if got != (engine, peer):
        return [f"{what}: engine {got[0]}, peer {got[1]} in cycle {env.cycle}, expected {engine} and {peer}"]
    return []


async def wait_states(env, session, engine, peer, timeout_us, what, faults=None):
    """Poll until the engine and the peer reach their states; returns the cycle.

    On a timeout the fault is raised, or added to faults when given and None returned.
    """
    start = env.cycle
    timeout = env.tick.cycles(timeout_us)
    while True:
        got = await states(env, session)
        if got == (engine, peer):
            env.log(f"{what}: engine {engine}, peer {peer} in cycle {env.cycle}")
            return env.cycle
        if env.cycle - start > timeout:
            fault = (f"{what}: engine {got[0]}, peer {got[1]} {timeout_us} us after cycle {start}, expected {engine}"
                     f" and {peer}")
            if faults is None:
                raise AssertionError(fault)
            faults.append(fault)
            return None
        await env.sleep(100)


async def settle_link(env, timeout_us=DELAY_US + 50):
    """Wait until no frame is held or delayed on either link and the receive port is idle."""
    links = (env.peer.to_peer, env.peer.to_engine)
    await env.wait_until(lambda: all(link.next_release() is None for link in links) and not env.peer.outbox
                         and env.rx.idle(), env.tick.cycles(timeout_us), "the delayed frames", step=64)
    await env.sleep(500)


async def check_sequences(env, session, what):
    """With nothing outstanding, each end has acknowledged exactly what the other sent."""
    regs = await env.session_registers(session)
    conn = peer_connection(env, session)
    faults = []
    if regs["snd_una"] != regs["snd_nxt"] or regs["snd_nxt"] != conn.rcv_nxt:
        faults.append(f"{what}: SND.UNA {regs['snd_una']:08x} SND.NXT {regs['snd_nxt']:08x}, expected both at the"
                      f" peer's RCV.NXT {conn.rcv_nxt:08x}")
    if regs["rcv_nxt"] != conn.snd_nxt:
        faults.append(f"{what}: RCV.NXT {regs['rcv_nxt']:08x}, expected the peer's SND.NXT {conn.snd_nxt:08x}")
    return faults


def check_hit(target, what):
    if target.cycle is None:
        return [f"{what} never reached the link fault"]
    return []


def fault_cycles(env, fault):
    """Cycles by which a duplicate's copy or a delayed frame follows: back to back, or past the RTO."""
    return env.tick.cycles(DELAY_US) if fault == DELAY else 0


def peer_frames(env, session, flags):
    """Frames of the peer into the engine on a session with exactly these flags, as (end cycle, segment)."""
    info = env.sessions[session]
    out = []
    for frame in env.rx.sent:
        seg = m.parse_frame(frame.data)
        if seg is not None and seg.dport == info.local_port and seg.sport == info.remote_port \
                and seg.flags == flags:
            out.append((frame.end_cycle, seg))
    return out


async def order_delivered(env, session, template, faults):
    """Send a committed order and wait until the peer holds every committed byte."""
    await env.send_order(session, template, decision=COMMIT, decision_cycle=4)
    faults += env.check_orders()
    info = env.sessions[session]
    conn = peer_connection(env, session)
    await env.wait_until(lambda: conn.rcv_off >= len(info.committed), env.tick.cycles(4 * RTO_US),
                         "the peer to receive the order", step=64)


async def established(env, rng, faults):
    """Open session 0 without faults, send an order and wait until the peer has it."""
    await env.open_session(0, peer_options=PeerOptions(isn=rng.getrandbits(32)))
    await env.write_template(0, 0, message(rng, 64))
    await order_delivered(env, 0, 0, faults)
    await settle_link(env)
    faults += await check_sequences(env, 0, "established")


async def wait_closed(env, session, timeout_us):
    """Poll SESSION_STATE every 100 cycles until CLOSED; returns the cycle."""
    start = env.cycle
    while env.cycle - start <= env.tick.cycles(timeout_us):
        if await env.session_state(session) == m.CLOSED:
            return env.cycle
        await env.sleep(100)
    raise AssertionError(f"session {session} not CLOSED {timeout_us} us after cycle {start}")


def fin_arrival(env, session):
    """Cycle at which the last FIN of the peer took effect (11 cycles after its last beat)."""
    return peer_frames(env, session, m.FIN | m.ACK)[-1][0] + 11


# Opening handshake

# States while the frame is missing
MISSING = {
    "SYN": ("SYN_SENT", LISTEN),
    "SYN-ACK": ("SYN_SENT", "SYN_RCVD"),
    "ACK of the SYN-ACK": ("ESTABLISHED", "SYN_RCVD"),
}


async def handshake(env, rng, target, what):
    """Open session 0 with a fault set on the link and wait until both ends are ESTABLISHED."""
    await env.open_session(0, peer_options=PeerOptions(isn=rng.getrandbits(32)), established=False)
    faults = []
    await env.wait_until(lambda: target.cycle is not None, 5000, f"the {what}", step=16)
    env.log(f"{what} {target.action} in cycle {target.cycle}")
    if target.action != DUPLICATE:
        await env.sleep(target.cycle + env.tick.cycles(GAP_US) - env.cycle)
        engine, peer = MISSING[what]
        faults += await expect_states(env, 0, engine, peer, f"{GAP_US} us after the {what}")
    if await wait_states(env, 0, "ESTABLISHED", "ESTABLISHED", 3 * RTO_US + DELAY_US, "handshake", faults) is None:
        return faults, False
    await settle_link(env)
    faults += await expect_states(env, 0, "ESTABLISHED", "ESTABLISHED", "after the late frames")
    faults += await check_sequences(env, 0, "after the handshake")
    return faults, True


async def first_order(env, rng, opened, faults):
    """Send an order over the new connection, when it opened, and check both ends stay ESTABLISHED."""
    if not opened:
        return
    await env.write_template(0, 0, message(rng, 64))
    await order_delivered(env, 0, 0, faults)
    faults += await expect_states(env, 0, "ESTABLISHED", "ESTABLISHED", "after an order")


def resent_syns(env, faults, count):
    """The SYN is sent count times, always at the ISN, and a resend follows the RTO."""
    info = env.sessions[0]
    syns = env.engine_segments(0, ("syn",))
    first = [(s.cycle, s.kind, f"{s.seq:08x}", f"{s.ack:08x}") for s in env.engine_segments(0)][:4]
    env.log(f"SYNs in cycles {[s.cycle for s in syns]}, first frames (cycle, kind, seq, ack) {first}")
    if len(syns) != count:
        faults.append(f"{len(syns)} SYNs, expected {count}")
    for syn in syns:
        if syn.seq != info.isn or syn.flags != m.SYN:
            faults.append(f"SYN in cycle {syn.cycle}: flags {syn.flags:02x} seq {syn.seq:08x}, expected {info.isn:08x}")
    if len(syns) >= 2:
        faults.extend(env.timing("resent SYN", syns[0].cycle, syns[1].cycle, RTO_US, early=200, late=400))


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@cocotb.parametrize(fault=FAULTS)
async def syn_fault(dut, fault):
    """A lost SYN is resent after the RTO, a duplicate draws a second SYN-ACK, a late one an ACK; both ESTABLISHED."""
    rng = own_rng(SEED)
    env = await setup(dut, SEED)
    target = env.peer.to_peer.on_next(with_flags(m.SYN), fault, fault_cycles(env, fault))
    faults, opened = await handshake(env, rng, target, "SYN")
    resent_syns(env, faults, 1 if fault == DUPLICATE else 2)
    conn = peer_connection(env, 0)
    syns = 0 if conn is None else conn.syn_count
    if syns != (1 if fault == DROP else 2):
        faults.append(f"the peer took {syns} SYNs")
    await first_order(env, rng, opened, faults)
    env.finish(f"syn_{fault}", extra=faults, allowed=LOSS_WARNINGS)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@cocotb.parametrize(fault=FAULTS)
async def syn_ack_fault(dut, fault):
    """A lost SYN-ACK is drawn again by the resent SYN; a duplicate or late one in ESTABLISHED draws an ACK."""
    rng = own_rng(SEED + 1)
    env = await setup(dut, SEED + 1)
    target = env.peer.to_engine.on_next(with_flags(m.SYN | m.ACK), fault, fault_cycles(env, fault))
    faults, opened = await handshake(env, rng, target, "SYN-ACK")
    resent_syns(env, faults, 1 if fault == DUPLICATE else 2)

    # Answer to the extra SYN-ACK
    info = env.sessions[0]
    conn = peer_connection(env, 0)
    syn_acks = peer_frames(env, 0, m.SYN | m.ACK)
    acks = env.engine_segments(0, ("ack",)) if opened else []
    env.log(f"SYN-ACKs in cycles {[c for c, _ in syn_acks]}, ACKs in cycles {[s.cycle for s in acks]}")
    # A lost SYN-ACK never reaches the engine, so only the one drawn by the resent SYN does
    expected = 1 if fault == DROP else 2
    if len(syn_acks) != expected:
        faults.append(f"{len(syn_acks)} SYN-ACKs reached the engine, expected {expected}")
    elif fault != DROP and not [s for s in acks if s.cycle > syn_acks[1][0]]:
        faults.append(f"no ACK after the second SYN-ACK in cycle {syn_acks[1][0]} (RFC 9293, a SYN in"
                      f" ESTABLISHED draws an ACK)")
    for ack in acks:
        if ack.seq != info.first_seq or ack.ack != m.seq_add(conn.iss, 1):
            faults.append(f"ACK in cycle {ack.cycle} at {ack.seq:08x} of {ack.ack:08x}, expected"
                          f" {info.first_seq:08x} of {m.seq_add(conn.iss, 1):08x}")
    await first_order(env, rng, opened, faults)
    env.finish(f"syn_ack_{fault}", extra=faults, allowed=LOSS_WARNINGS)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@cocotb.parametrize(fault=FAULTS)
async def handshake_ack_fault(dut, fault):
    """A lost ACK of the SYN-ACK leaves the peer in SYN_RCVD until its resent SYN-ACK draws an ACK."""
    rng = own_rng(SEED + 2)
    env = await setup(dut, SEED + 2)
    target = env.peer.to_peer.on_next(with_flags(m.ACK), fault, fault_cycles(env, fault))
    faults, opened = await handshake(env, rng, target, "ACK of the SYN-ACK")
    resent_syns(env, faults, 1)
    syn_acks = peer_frames(env, 0, m.SYN | m.ACK)
    env.log(f"SYN-ACKs in cycles {[c for c, _ in syn_acks]}")
    if len(syn_acks) != (1 if fault == DUPLICATE else 2):
        faults.append(f"{len(syn_acks)} SYN-ACKs, expected the peer to resend it only when the ACK is missing")
    await first_order(env, rng, opened, faults)
    env.finish(f"handshake_ack_{fault}", extra=faults, allowed=LOSS_WARNINGS)


# Closing

async def close_engine_first(env, faults):
    """Close and wait until our FIN is acknowledged: FIN_WAIT_2 and CLOSE_WAIT."""
    result = await env.command(m.CMD_CLOSE, 0)
    if result != m.CMD_DONE:
        faults.append(f"close answered {result}")
    await wait_states(env, 0, "FIN_WAIT_2", "CLOSE_WAIT", 3 * RTO_US + DELAY_US, "our FIN acknowledged")
    await settle_link(env)
    faults += await expect_states(env, 0, "FIN_WAIT_2", "CLOSE_WAIT", "after the late frames")
    faults += await check_sequences(env, 0, "FIN_WAIT_2")


def check_fins(env, faults, count):
    """Our FIN is sent count times, at the sequence number after the committed bytes."""
    info = env.sessions[0]
    fins = env.engine_segments(0, ("fin",))
    env.log(f"FINs in cycles {[s.cycle for s in fins]}")
    if len(fins) != count:
        faults.append(f"{len(fins)} FINs, expected {count}")
    for fin in fins:
        if fin.seq != info.next_seq or fin.flags != m.FIN | m.ACK:
            faults.append(f"FIN in cycle {fin.cycle}: flags {fin.flags:02x} seq {fin.seq:08x}, expected FIN ACK at"
                          f" {info.next_seq:08x}")
    if len(fins) >= 2:
        faults.extend(env.timing("resent FIN", fins[0].cycle, fins[1].cycle, RTO_US, late=400))


async def time_wait(env, faults, start, what):
    """TIME_WAIT ends TIME_WAIT_TIME after start, the last FIN that the engine took."""
    closed = await wait_closed(env, 0, TIME_WAIT_US + 50)
    faults.extend(env.timing(what, start, closed, TIME_WAIT_US, late=300))
    return closed


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@cocotb.parametrize(fault=FAULTS)
async def our_fin_fault(dut, fault):
    """Our FIN lost, duplicated or late: FIN_WAIT_1 holds until it is acknowledged, then TIME_WAIT and CLOSED."""
    rng = own_rng(SEED + 3)
    env = await setup(dut, SEED + 3)
    faults = []
    await established(env, rng, faults)

    # Close with the fault on our FIN
    target = env.peer.to_peer.on_next(with_flags(m.FIN | m.ACK), fault, fault_cycles(env, fault))
    result = await env.command(m.CMD_CLOSE, 0)
    if result != m.CMD_DONE:
        faults.append(f"close answered {result}")
    await env.wait_until(lambda: target.cycle is not None, 5000, "our FIN", step=16)
    if fault != DUPLICATE:
        await env.sleep(target.cycle + env.tick.cycles(GAP_US) - env.cycle)
        faults += await expect_states(env, 0, "FIN_WAIT_1", "ESTABLISHED", f"{GAP_US} us after our FIN")
    await wait_states(env, 0, "FIN_WAIT_2", "CLOSE_WAIT", 3 * RTO_US, "our FIN acknowledged")
    await settle_link(env)
    faults += await expect_states(env, 0, "FIN_WAIT_2", "CLOSE_WAIT", "after the late frames")
    faults += await check_sequences(env, 0, "FIN_WAIT_2")
    check_fins(env, faults, 1 if fault == DUPLICATE else 2)
    conn = peer_connection(env, 0)
    fin_copies = len([e for e in conn.log if e[0] == "rx" and e[3] & m.FIN])
    if fin_copies != (1 if fault == DROP else 2):
        faults.append(f"the peer took {fin_copies} FINs")

    # Close from the peer
    env.peer.send_fin(conn, cycle=env.cycle)
    await wait_states(env, 0, "TIME_WAIT", "CLOSED", RTO_US, "peer FIN")
    faults += await check_sequences(env, 0, "TIME_WAIT")
    await time_wait(env, faults, fin_arrival(env, 0), "TIME_WAIT")
    faults += await expect_states(env, 0, "CLOSED", "CLOSED", "end")
    env.finish(f"our_fin_{fault}", extra=faults, allowed=LOSS_WARNINGS)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@cocotb.parametrize(fault=FAULTS)
async def peer_fin_fault(dut, fault):
    """The peer closes first and its FIN is lost, duplicated or late: CLOSE_WAIT, LAST_ACK and CLOSED."""
    rng = own_rng(SEED + 4)
    env = await setup(dut, SEED + 4)
    faults = []
    await established(env, rng, faults)

    # Close from the peer with the fault on its FIN
    target = env.peer.to_engine.on_next(with_flags(m.FIN | m.ACK), fault, fault_cycles(env, fault))
    conn = peer_connection(env, 0)
    env.peer.send_fin(conn, cycle=env.cycle)
    faults += check_hit(target, "the peer FIN")
    if fault != DUPLICATE:
        await env.sleep(env.tick.cycles(GAP_US))
        faults += await expect_states(env, 0, "ESTABLISHED", "FIN_WAIT_1", f"{GAP_US} us after the peer FIN")
    await wait_states(env, 0, "CLOSE_WAIT", "FIN_WAIT_2", 3 * RTO_US, "peer FIN acknowledged")
    await settle_link(env)
    faults += await expect_states(env, 0, "CLOSE_WAIT", "FIN_WAIT_2", "after the late frames")
    faults += await check_sequences(env, 0, "CLOSE_WAIT")

    # The last copy of the FIN draws an ACK of it
    fins = peer_frames(env, 0, m.FIN | m.ACK)
    acks = [s for s in env.engine_segments(0, ("ack",)) if s.ack == conn.snd_nxt]
    env.log(f"peer FINs in cycles {[c for c, _ in fins]}, their ACKs in cycles {[s.cycle for s in acks]}")
    if len(fins) != (1 if fault == DROP else 2):
        faults.append(f"{len(fins)} peer FINs reached the engine")
    if not acks or acks[-1].cycle <= fins[-1][0]:
        faults.append(f"no ACK of the peer FIN after its last copy in cycle {fins[-1][0]}")

    # Close from CLOSE_WAIT
    result = await env.command(m.CMD_CLOSE, 0)
    if result != m.CMD_DONE:
        faults.append(f"close in CLOSE_WAIT answered {result}")
    await wait_states(env, 0, "CLOSED", "TIME_WAIT", RTO_US, "our FIN acknowledged in LAST_ACK")
    check_fins(env, faults, 1)
    env.finish(f"peer_fin_{fault}", extra=faults, allowed=LOSS_WARNINGS)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@cocotb.parametrize(fault=FAULTS)
async def peer_fin_ack_fault(dut, fault):
    """The ACK of the peer FIN in TIME_WAIT lost, duplicated or late: the resent FIN is acknowledged again.

    A lost ACK draws the FIN again, which restarts TIME_WAIT. A second copy reaches a peer that has
    closed, whose RST at the engine's RCV.NXT closes TIME_WAIT at once.
    """
    rng = own_rng(SEED + 5)
    env = await setup(dut, SEED + 5)
    faults = []
    await established(env, rng, faults)
    await close_engine_first(env, faults)
    check_fins(env, faults, 1)

    # Close from the peer with the fault on our ACK
    target = env.peer.to_peer.on_next(with_flags(m.ACK), fault, fault_cycles(env, fault))
    conn = peer_connection(env, 0)
    env.peer.send_fin(conn, cycle=env.cycle)
    await env.wait_until(lambda: target.cycle is not None, 5000, "the ACK of the peer FIN", step=16)
    entered = fin_arrival(env, 0)
    if fault != DUPLICATE:
        await env.sleep(target.cycle + env.tick.cycles(GAP_US) - env.cycle)
        faults += await expect_states(env, 0, "TIME_WAIT", "LAST_ACK", f"{GAP_US} us after the ACK")
    if fault == DROP:
        await wait_states(env, 0, "TIME_WAIT", "CLOSED", 2 * RTO_US, "resent peer FIN acknowledged")
        restarted = fin_arrival(env, 0)
        env.log(f"TIME_WAIT entered in cycle {entered}, restarted in cycle {restarted}")
        await time_wait(env, faults, restarted, "TIME_WAIT after the resent FIN")
    else:
        # The peer answers the second copy with an RST, which RFC 9293 takes in TIME_WAIT
        await wait_states(env, 0, "CLOSED", "CLOSED", DELAY_US + RTO_US, "RST in TIME_WAIT")
        rsts = env.peer.rst_replies
        env.log(f"TIME_WAIT entered in cycle {entered}, RSTs of the peer in cycles {[c for c, _ in rsts]}")
        if len(rsts) != 1:
            faults.append(f"the peer sent {len(rsts)} RSTs, expected 1 for the second ACK")
        elif env.cycle - rsts[0][0] > env.tick.cycles(5):
            faults.append(f"CLOSED seen in cycle {env.cycle}, more than 5 us after the RST in cycle {rsts[0][0]}")
    await settle_link(env)
    fins = peer_frames(env, 0, m.FIN | m.ACK)
    acks = [s for s in env.engine_segments(0, ("ack",)) if s.ack == conn.snd_nxt]
    env.log(f"peer FINs in cycles {[c for c, _ in fins]}, their ACKs in cycles {[s.cycle for s in acks]}")
    if len(fins) != (1 if fault == DUPLICATE else 2) or len(acks) != len(fins):
        faults.append(f"{len(fins)} peer FINs and {len(acks)} ACKs of them")
    faults += await expect_states(env, 0, "CLOSED", "CLOSED", "end")
    env.finish(f"peer_fin_ack_{fault}", extra=faults, allowed=LOSS_WARNINGS)


# Resets

async def last_error(env, session):
    return await env.read(m.SESSION_BASE + 64 * session + m.SESSION_LAST_ERROR) & 0xF


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@cocotb.parametrize(fault=FAULTS)
async def peer_rst_fault(dut, fault):
    """The peer's RST lost, duplicated or late. A lost one leaves a half-open connection, and our next
    order draws an RST from the closed peer that closes the session."""
    rng = own_rng(SEED + 6)
    env = await setup(dut, SEED + 6)
    faults = []
    await established(env, rng, faults)
    info = env.sessions[0]
    delivered = len(info.committed)

    # Reset from the peer
    target = env.peer.to_engine.on_next(with_flags(m.RST | m.ACK), fault, fault_cycles(env, fault))
    env.peer.send_rst(peer_connection(env, 0), cycle=env.cycle)
    faults += check_hit(target, "the peer RST")
    if fault == DROP:
        await env.sleep(env.tick.cycles(GAP_US))
        faults += await expect_states(env, 0, "ESTABLISHED", "CLOSED", "half-open")
        order = await env.send_order(0, 0, decision=COMMIT, decision_cycle=4)
        faults += env.check_orders()
        if order.final.code != m.COMMITTED:
            faults.append(f"order on the half-open connection ended {order.final}")
    elif fault == DELAY:
        await env.sleep(env.tick.cycles(GAP_US))
        faults += await expect_states(env, 0, "ESTABLISHED", "CLOSED", f"{GAP_US} us into the delay")
    await wait_states(env, 0, "CLOSED", "CLOSED", DELAY_US + RTO_US, "RST taken")
    await settle_link(env)
    faults += await expect_states(env, 0, "CLOSED", "CLOSED", "end")
    code = await last_error(env, 0)
    if code != m.LAST_ERROR_RST:
        faults.append(f"SESSION_LAST_ERROR {code}, expected {m.LAST_ERROR_RST} (RST received)")

    # Only the order may follow the RST
    rsts = peer_frames(env, 0, m.RST | m.ACK) + peer_frames(env, 0, m.RST)
    later = [s for s in env.engine_segments(0) if s.cycle > min(c for c, _ in rsts) and s.kind != "order"]
    env.log(f"RSTs reached the engine in cycles {sorted(c for c, _ in rsts)}, RST replies of the peer"
            f" {env.peer.rst_replies}")
    if later:
        faults.append(f"frames after the RST: {[(s.cycle, s.kind) for s in later]}")
    if len(rsts) != (2 if fault == DUPLICATE else 1):
        faults.append(f"{len(rsts)} RSTs reached the engine")
    conn = peer_connection(env, 0)
    if len(conn.delivered) != delivered or conn.delivered != bytes(info.committed[:delivered]):
        faults.append(f"the peer holds {len(conn.delivered)} bytes, expected the {delivered} before the RST")
    env.finish(f"peer_rst_{fault}", extra=faults, peer=False, allowed=LOSS_WARNINGS)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@cocotb.parametrize(fault=FAULTS)
async def abort_rst_fault(dut, fault):
    """Our RST of a host abort lost, duplicated or late: a lost RST leaves the peer ESTABLISHED (half-open)."""
    rng = own_rng(SEED + 7)
    env = await setup(dut, SEED + 7)
    faults = []
    await established(env, rng, faults)
    info = env.sessions[0]

    # Abort with the fault on the RST
    target = env.peer.to_peer.on_next(with_flags(m.RST | m.ACK), fault, fault_cycles(env, fault))
    result = await env.command(m.CMD_ABORT, 0)
    if result != m.CMD_DONE:
        faults.append(f"abort answered {result}")
    await env.wait_until(lambda: target.cycle is not None, 5000, "the RST", step=16)
    if fault != DUPLICATE:
        await env.sleep(target.cycle + env.tick.cycles(GAP_US) - env.cycle)
        faults += await expect_states(env, 0, "CLOSED", "ESTABLISHED", f"{GAP_US} us after the RST")
    await settle_link(env)
    faults += await expect_states(env, 0, "CLOSED", "ESTABLISHED" if fault == DROP else "CLOSED", "end")
    code = await last_error(env, 0)
    if code != m.LAST_ERROR_HOST_ABORT:
        faults.append(f"SESSION_LAST_ERROR {code}, expected {m.LAST_ERROR_HOST_ABORT} (host abort)")
    rsts = env.engine_segments(0, ("rst",))
    if len(rsts) != 1 or rsts[0].seq != info.next_seq or rsts[0].flags != m.RST | m.ACK:
        faults.append(f"RSTs {[(s.cycle, hex(s.seq), s.flags) for s in rsts]}, expected one RST ACK at"
                      f" {info.next_seq:08x}")
    conn = peer_connection(env, 0)
    if fault != DROP and not conn.reset_by_engine:
        faults.append("the peer did not take the RST")
    env.finish(f"abort_rst_{fault}", extra=faults, allowed=LOSS_WARNINGS)


# Close and reopen under random faults

class CloseReopen:
    """Sessions that close and reopen in rounds; even ones close from our side first, odd ones from the peer."""

    def __init__(self, env, rng, count):
        self.env = env
        self.rng = rng
        self.sessions = list(range(count))
        self.opens = 0
        self.resent = 0

    async def open(self, session, remote_port=None):
        env = self.env
        await env.open_session(session, peer_options=PeerOptions(isn=self.rng.getrandbits(32)),
                               isn=self.rng.getrandbits(32), remote_port=remote_port,
                               timeout=env.tick.cycles(8 * RTO_US))
        self.opens += 1
        for template in range(2):
            await env.write_template(session, template, message(self.rng, self.rng.choice((16, 64, 200))))

    async def trade(self, orders_each, faults):
        env = self.env
        orders = [env.order(session, self.rng.randrange(2), decision=COMMIT, decision_cycle=4,
                            delay=self.rng.randrange(0, 300))
                  for _ in range(orders_each) for session in self.sessions]
        await env.wait_until(lambda: all(o.final is not None for o in orders), env.tick.cycles(2000), "orders",
                             step=32)
        faults += env.check_orders()

    async def close(self, round_index, faults):
        """Close every session and wait for the states of RFC 9293 at both ends."""
        env = self.env
        final = {}
        for session in self.sessions:
            if (session + round_index) % 2 == 0:
                faults += await self.command(m.CMD_CLOSE, session)
                final[session] = ("CLOSED", "CLOSED")
            else:
                env.peer.send_fin(peer_connection(env, session), cycle=env.cycle)
                final[session] = ("CLOSED", "TIME_WAIT")

        # Close the other end once it has taken the first FIN
        closing = set()
        start = env.cycle
        while True:
            done = 0
            for session in self.sessions:
                conn = peer_connection(env, session)
                if final[session][1] == "CLOSED" and conn.state == "CLOSE_WAIT" and not conn.fin_queued:
                    env.peer.send_fin(conn, cycle=env.cycle)
                if final[session][1] == "TIME_WAIT" and conn.state == "FIN_WAIT_2" and session not in closing:
                    closing.add(session)
                    faults += await self.command(m.CMD_CLOSE, session)
                if await states(env, session) == final[session]:
                    done += 1
            if done == len(self.sessions):
                break
            if env.cycle - start > env.tick.cycles(TIME_WAIT_US + 10 * RTO_US):
                got = [await states(env, s) for s in self.sessions]
                raise AssertionError(f"round {round_index}: states {got}, expected {[final[s] for s in self.sessions]}")
            await env.sleep(256)
        env.log(f"round {round_index}: every session closed by cycle {env.cycle}, peer states"
                f" {[final[s][1] for s in self.sessions]}")

        # Check what each connection delivered
        for session in self.sessions:
            info = env.sessions[session]
            conn = peer_connection(env, session)
            if conn.delivered != bytes(info.committed):
                faults.append(f"round {round_index} session {session}: the peer holds {len(conn.delivered)} bytes,"
                              f" {len(info.committed)} were committed")
            faults += env.check_stream(session, sm.max_payload(min(info.mss, info.peer.mss), 1518), fin=True)
            self.resent += len(env.engine_segments(session, ("retransmit",)))
            self.resent += max(0, len(env.engine_segments(session, ("fin",))) - 1)
            self.resent += max(0, len(env.engine_segments(session, ("syn",))) - 1)
        return final

    async def reopen(self, final):
        """Open every session again; a peer still in TIME_WAIT holds its pair of ports, so another of its
        ports is taken."""
        env = self.env
        for session in self.sessions:
            env.segment_log.pop(session, None)
            env.sent_edge.pop(session, None)
            port = env.sessions[session].remote_port
            if final[session][1] == "TIME_WAIT":
                port = PEER_PORT_BASE + 100 * (1 + self.opens // len(self.sessions)) + session
            await self.open(session, remote_port=port)
        env.log(f"every session open again by cycle {env.cycle}")

    async def command(self, code, session):
        result = await self.env.command(code, session)
        return [] if result == m.CMD_DONE else [f"command {code} on session {session} answered {result}"]


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@cocotb.parametrize(seed=SEEDS)
async def close_reopen_under_loss(dut, seed):
    """Rounds of trading, closing from either end and reopening under 1% loss, reordering and duplication."""
    rng = own_rng(seed)
    env = await setup(dut, seed)
    for link in (env.peer.to_peer, env.peer.to_engine):
        link.loss = link.duplicate = link.reorder = 0.01
    run = CloseReopen(env, rng, min(env.build.sessions, 4))
    for session in run.sessions:
        await run.open(session)
    env.log(f"seed {seed}: {len(run.sessions)} sessions open under faults by cycle {env.cycle}")
    faults = []
    rounds = 3
    for round_index in range(rounds):
        await run.trade(6, faults)
        final = await run.close(round_index, faults)
        await run.reopen(final)
    await run.trade(6, faults)

    # Stop the faults and check the last connections
    for link in (env.peer.to_peer, env.peer.to_engine):
        link.loss = link.duplicate = link.reorder = 0.0
    for session in run.sessions:
        info = env.sessions[session]
        conn = peer_connection(env, session)
        await env.wait_until(lambda: conn.rcv_off >= len(info.committed), env.tick.cycles(20 * RTO_US),
                             "the peer to receive every committed byte", step=256)
        await settle_link(env)
        faults += await expect_states(env, session, "ESTABLISHED", "ESTABLISHED", f"session {session} at the end")
        faults += await check_sequences(env, session, f"session {session} at the end")
        faults += env.check_stream(session, sm.max_payload(min(info.mss, info.peer.mss), 1518))
    # Count the faults that met the handshakes and closes
    events = env.peer.to_peer.events + env.peer.to_engine.events
    kinds = {action: len([e for e in events if e[1] == action]) for action in FAULTS}
    control = [(cycle, action, m.parse_frame(frame).flags) for cycle, action, frame in events
               if m.parse_frame(frame).flags & (m.SYN | m.FIN | m.RST)]
    env.log(f"seed {seed}: {run.opens} opens, {rounds} closes of each session, faults {kinds},"
            f" {run.resent} segments, SYNs and FINs resent, {len(env.peer.rst_replies)} RSTs from the peer")
    env.log(f"faults on SYN, FIN and RST frames (cycle, fault, flags): {control}")
    if not all(kinds.values()):
        faults.append(f"a kind of link fault never happened: {kinds}")
    if not control:
        faults.append("no SYN, FIN or RST frame met a link fault")
    env.finish(f"close_reopen_{seed}", extra=faults, allowed=LOSS_WARNINGS)
