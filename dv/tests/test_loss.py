# Loss, reordering and duplication tests

import os
import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb import sender_model as sm  # noqa: E402
from tb.env import COMMIT, TopEnv  # noqa: E402
from tb.pcap import LOSS_WARNINGS  # noqa: E402
from tb.peer import PeerOptions  # noqa: E402

SEEDS = [int(seed) for seed in os.environ.get("COA_LOSS_SEEDS", "51,52").split(",")]
WATCHDOG_MS = 40
TIMERS = {"rto_min": 50, "rto_initial": 50, "rto_max": 800, "retry_limit": 30, "delack_time": 50}


def message(rng, length):
    return bytes(rng.randrange(256) for _ in range(length))


def peer_options(rng):
    """A peer with its own ACK policy: every segment, or delayed, with or without window scaling."""
    delayed = rng.random() < 0.5
    return PeerOptions(isn=rng.getrandbits(32), window=rng.choice((16384, 65535, 262144)),
                       scale=rng.choice((None, 0, 3)), ack_every=not delayed,
                       delack_cycles=rng.choice((300, 3000)) if delayed else 0)


async def run_loss(dut, seed, orders_total, loss, duplicate, reorder):
    rng = random.Random(seed)
    env = TopEnv(dut, seed=seed)
    env.fast_forward = True
    await env.start()
    await env.configure()
    await env.configure_timers(**TIMERS)
    count = min(env.build.sessions, 8)
    sessions = list(range(count))
    for session in sessions:
        options = peer_options(rng)
        await env.open_session(session, peer_options=options, mss=rng.choice((536, 1460)),
                               scale=rng.choice((0, 2)), window=65535 * 4)
        for template in range(2):
            length = rng.choice((16, 64, 120, 200, 256))
            await env.write_template(session, template, message(rng, length))
    env.log(f"seed {seed}: {count} sessions open, faults {loss} loss, {duplicate} duplicate, {reorder} reorder")

    # Turn the link faults on
    for link in (env.peer.to_peer, env.peer.to_engine):
        link.loss = loss
        link.duplicate = duplicate
        link.reorder = reorder
    orders = []
    for index in range(orders_total):
        session = rng.choice(sessions)
        orders.append(env.order(session, rng.randrange(2), decision=COMMIT, decision_cycle=rng.randrange(3, 10),
                                delay=rng.randrange(0, 300)))
        if index % 50 == 49:
            await env.wait_until(lambda: all(o.final is not None for o in orders), 300000, "orders", step=32)
            env.log(f"{index + 1} orders done at cycle {env.cycle}")
    await env.wait_until(lambda: all(o.final is not None for o in orders), 300000, "orders", step=32)

    # Stop faults and drain
    for link in (env.peer.to_peer, env.peer.to_engine):
        link.loss = link.duplicate = link.reorder = 0.0
    faults = env.check_orders()

    def all_acked():
        for session in sessions:
            conn = env.peer.connection(env.sessions[session].remote_port)
            if conn is None or conn.rcv_off < len(env.sessions[session].committed):
                return False
        return True

    await env.wait_until(all_acked, env.tick.cycles(5000), "the peer to receive every committed byte", step=256)
    await env.sleep(env.tick.cycles(1000))
    resent = 0
    for session in sessions:
        info = env.sessions[session]
        faults += env.check_stream(session, sm.max_payload(min(info.mss, info.peer.mss), 1518))
        resent += len(env.engine_segments(session, ("retransmit",)))
        regs = await env.session_registers(session)
        if regs["snd_una"] != info.next_seq:
            faults.append(f"session {session}: SND.UNA {regs['snd_una']:08x}, expected {info.next_seq:08x}")
    lost = env.peer.to_peer.lost + env.peer.to_engine.lost
    env.log(f"seed {seed}: {len(orders)} orders, {sum(len(env.sessions[s].committed) for s in sessions)} bytes"
            f" committed, {lost} frames lost, {resent} segments resent")
    if loss and not resent:
        faults.append("no segment was resent")
    env.finish(f"loss_{seed}", extra=faults, allowed=LOSS_WARNINGS)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
@cocotb.parametrize(seed=SEEDS)
async def loss_reorder_duplicate(dut, seed):
    """Every committed order reaches the peer byte-exact under 1% loss, reordering and duplication."""
    await run_loss(dut, seed, 300, 0.01, 0.01, 0.01)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def heavy_loss(dut):
    """The same at 10% loss in both directions."""
    await run_loss(dut, 59, 150, 0.1, 0.02, 0.02)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def ack_loss_only(dut):
    """Only ACKs are lost, so recovery rests on cumulative ACKs and timeouts, never on duplicates."""
    rng = random.Random(61)
    env = TopEnv(dut, seed=61)
    env.fast_forward = True
    await env.start()
    await env.configure()
    await env.configure_timers(**TIMERS)
    await env.open_session(0, peer_options=PeerOptions(isn=rng.getrandbits(32)))
    await env.write_template(0, 0, message(rng, 100))
    await env.clear_counters(0, (sm.COUNTER_FAST_RETRANSMITS,))
    env.peer.to_engine.loss = 0.5
    orders = [env.order(0, 0, decision=COMMIT, decision_cycle=4, delay=rng.randrange(0, 2000)) for _ in range(60)]
    await env.wait_until(lambda: all(o.final is not None for o in orders), 300000, "orders", step=32)
    env.peer.to_engine.loss = 0.0
    await env.sleep(env.tick.cycles(2000))
    faults = env.check_orders() + env.check_stream(0, 1460)
    regs = await env.session_registers(0)
    info = env.sessions[0]
    if regs["snd_una"] != info.next_seq:
        faults.append(f"SND.UNA {regs['snd_una']:08x}, expected {info.next_seq:08x}")
    fast = await env.counter(0, sm.COUNTER_FAST_RETRANSMITS)
    if fast:
        faults.append(f"FAST_RETRANSMITS {fast} with no data lost")
    env.log(f"{len(env.engine_segments(0, ('retransmit',)))} segments resent with half the ACKs lost")
    env.finish("ack_loss_only", extra=faults, allowed=LOSS_WARNINGS)
