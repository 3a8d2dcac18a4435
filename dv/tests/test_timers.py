# Timer tests

import os
import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb import model as m  # noqa: E402
from tb import sender_model as sm  # noqa: E402
from tb.env import COMMIT, TopEnv  # noqa: E402
from tb.pcap import LOSS_WARNINGS, WINDOW_WARNINGS  # noqa: E402
from tb.peer import PeerOptions  # noqa: E402
from tb.stimulus import Schedule, connection, inject, peer_frame  # noqa: E402

SEED = int(os.environ.get("COA_SEED", "41"))
WATCHDOG_MS = 30
PROBE_RTO = {"rto_min": 50, "rto_initial": 50, "rto_max": 400}


def message(rng, length):
    return bytes(rng.randrange(256) for _ in range(length))


async def setup(dut, seed, sessions=(0,), timers=None, pacing=True, fast=True, peer=None, **open_args):
    """Start with fast-forward on, set the timers before any open and open the sessions."""
    env = TopEnv(dut, seed=seed)
    env.mac.pacing = pacing
    env.fast_forward = fast
    await env.start()
    await env.configure()
    await env.configure_timers(**(timers or {}))
    for session in sessions:
        options = peer(session) if peer else None
        await env.open_session(session, peer_options=options, **open_args)
    env.log(f"setup done at cycle {env.cycle}, timers {timers}")
    return env


def rx_after(env, cycle, predicate=lambda seg: True):
    """Frames the peer has sent into the engine that ended at or after cycle, parsed."""
    return [(f.end_cycle, m.parse_frame(f.data)) for f in env.rx.sent
            if f.end_cycle >= cycle and predicate(m.parse_frame(f.data))]


def check_probe(env, session, item):
    """A probe or keepalive is an ACK at SND.NXT - 1 with no data, RCV.NXT and the window."""
    info = env.sessions[session]
    conn = connection(env, session)
    faults = []
    expected_seq = m.seq_add(info.next_seq, -1)
    if item.seq != expected_seq or item.flags != m.ACK or item.payload:
        faults.append(f"probe at cycle {item.cycle}: seq {item.seq:08x} flags {item.flags:02x}"
                      f" {len(item.payload)} bytes, expected an empty ACK at {expected_seq:08x}")
    if conn is not None and item.ack != conn.snd_nxt:
        faults.append(f"probe at cycle {item.cycle}: ACK {item.ack:08x}, expected {conn.snd_nxt:08x}")
    if item.window != info.advertised:
        faults.append(f"probe at cycle {item.cycle}: window {item.window}, expected {info.advertised}")
    return faults


async def probes(env, session, start, intervals, faults, what="probe"):
    """Wait for one probe per interval and check its timing from the previous one."""
    previous = start
    for index, interval in enumerate(intervals):
        item = await env.wait_segment(session, ("probe",), previous + 1, env.tick.cycles(interval + 30),
                                      f"{what} {index}")
        faults += env.timing(f"{what} {index}", previous, item.cycle, interval, early=0 if index == 0 else 100,
                             late=200)
        faults += check_probe(env, session, item)
        previous = item.cycle
    return previous


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def tick_rate(dut):
    """TIME_NOW advances by TICK_INCREMENT / TICK_MODULUS per cycle, at the reset values and others."""
    env = await setup(dut, SEED, sessions=())
    faults = []
    for increment, modulus, cycles in ((64, 20625, 400000), (7, 10, 20000), (20624, 20625, 20000)):
        if (increment, modulus) != (64, 20625):
            # Settle at the new rate
            await env.configure_timers(tick_increment=increment, tick_modulus=modulus)
            await env.sleep(10000)
        first_cycle, first = await env.time_now()
        await env.sleep(cycles)
        second_cycle, second = await env.time_now()
        elapsed = second_cycle - first_cycle
        expected = elapsed * increment / modulus
        got = (second - first) & 0xFFFFFFFF
        env.log(f"tick {increment}/{modulus}: TIME_NOW moved {got} us in {elapsed} cycles, expected {expected:.2f}")
        if abs(got - expected) > 2:
            faults.append(f"tick {increment}/{modulus}: {got} us in {elapsed} cycles, expected {expected:.2f}")
    await env.configure_timers(tick_increment=64, tick_modulus=20625)
    env.finish("tick_rate", extra=faults, peer=False)


async def poll_time_now(env, running):
    """Read TIME_NOW back to back while running() holds; the AXI4-Lite log keeps every value."""
    while running():
        await env.read(sm.REG_TIME_NOW)


def time_reads(log):
    return [r for r in log.reads if r.address == sm.REG_TIME_NOW]


def time_at(reads, cycle):
    """Bounds of TIME_NOW in a cycle from the reads around it.

    A read returns the value of one cycle from 1 cycle after its AR handshake to its R handshake,
    so a read answered by the cycle gives a lower bound and one started after it an upper bound.
    """
    before = [r.data for r in reads if r.end <= cycle]
    after = [r.data for r in reads if r.start + 1 >= cycle]
    if not before or not after:
        raise RuntimeError(f"no TIME_NOW read on both sides of cycle {cycle}")
    return before[-1], after[0]


def rate_faults(reads, start, end, increment, modulus, what):
    """TIME_NOW between cycles start and end moves by cycles * increment / modulus, within 2."""
    inside = [r for r in reads if r.start >= start and r.end <= end]
    if len(inside) < 2:
        raise RuntimeError(f"{what}: fewer than two TIME_NOW reads between cycles {start} and {end}")
    first, last = inside[0], inside[-1]
    cycles = last.end - first.start
    moved = (last.data - first.data) & 0xFFFFFFFF
    expected = cycles * increment / modulus
    faults = []
    if abs(moved - expected) > 2:
        faults.append(f"{what}: TIME_NOW moved {moved} us in about {cycles} cycles, expected {expected:.1f}")
    return faults, (moved, cycles, expected)


def spacing_faults(reads, start, end, spacing, wrap_until, what):
    """Advances of TIME_NOW between cycles start and end are at least spacing cycles apart, apart
    from one wrap that can fall up to cycle wrap_until.

    Two reads whose sampling cycles are at most span cycles apart can see at most
    1 + (span - 1) // spacing advances, and one more while the wrap can lie between them.
    """
    inside = [r for r in reads if r.start + 1 >= start and r.end <= end]
    faults = []
    for i, first in enumerate(inside):
        for second in inside[i + 1:]:
            span = second.end - (first.start + 1)
            if span > 2 * spacing:
                break
            moved = (second.data - first.data) & 0xFFFFFFFF
            allowed = 1 + (span - 1) // spacing + int(first.start + 1 <= wrap_until)
            if moved > allowed:
                faults.append(f"{what}: TIME_NOW moved {moved} us between the reads of cycles"
                              f" {first.start} and {second.end}, at most {allowed} allowed at one advance"
                              f" every {spacing} cycles")
                break
        if len(faults) >= 5:
            break
    return faults


async def tick_change(dut, seed):
    """Change the tick twice on a running engine while an RTO runs; return what the checks need.

    The tick starts at 64/20625. The increment is written as 1 about 100 cycles after TIME_NOW
    advanced, so the phase lies near 6,400, and the modulus is then written as 200, which the phase
    is above (one wrap, then one advance every 200 cycles). A later modulus of 1000 is larger than
    the phase (no wrap, one advance every 1000 cycles), and the reset values are restored at the end.
    Every data frame is lost until then, so the RTO of 50 us expires across both changes.
    """
    rng = random.Random(seed)
    env = await setup(dut, seed, timers={"rto_min": 50, "rto_initial": 50, "rto_max": 50, "retry_limit": 20})
    await env.write_template(0, 0, message(rng, 100))
    log = env.record_axil()
    polling = [True]
    poller = cocotb.start_soon(poll_time_now(env, lambda: polling[0]))
    env.peer.to_peer.drop_if = lambda frame: bool(m.parse_frame(frame).payload)
    order = await env.send_order(0, 0, decision=COMMIT, decision_cycle=4)
    run = {"env": env, "log": log, "arm": order.frame.end_cycle, "changes": [], "faults": env.check_orders()}
    env.log(f"order ended in cycle {run['arm']}, RTO of 50 us running")

    # Find an advance at the reset rate, then write the increment about 100 cycles later
    await env.sleep(1000)
    seen = len(time_reads(log))
    await env.wait_until(lambda: any(a.data != b.data for a, b in zip(time_reads(log)[seen:],
                                                                        time_reads(log)[seen + 1:])),
                         1000, "an advance of TIME_NOW", step=4)
    reads = time_reads(log)[seen:]
    advance = next(b for a, b in zip(reads, reads[1:]) if a.data != b.data)
    await env.sleep(100)

    async def change(name, value):
        await env.configure_timers(**{name: value})
        await env.cycles(2)
        write = log.last_write(sm.TIMER_REGISTERS[name])
        run["changes"].append((name, value, write, env.tick.increment, env.tick.modulus))
        env.log(f"{name} {value} written: AW cycle {write.start}, B cycle {write.end}")
        return write

    increment = await change("tick_increment", 1)
    if not 60 <= increment.end - advance.end <= 250:
        raise RuntimeError(f"the increment was written {increment.end - advance.end} cycles after the advance,"
                           f" so the phase is not known to lie above 200")
    run["phase_low"] = 64 * (increment.end + 2 - advance.end)
    run["small"] = await change("tick_modulus", 200)

    # Wait for the RTO armed before the change
    first = await env.wait_segment(0, ("retransmit",), run["arm"] + 1, 60000, "the first expiry", step=16)
    run["expiries"] = [first.cycle]
    env.log(f"first resent frame in cycle {first.cycle}")

    # Write the larger modulus about 10 us into the next RTO
    await env.sleep(2000)
    run["large"] = await change("tick_modulus", 1000)
    second = await env.wait_segment(0, ("retransmit",), first.cycle + 1, 80000, "the second expiry", step=16)
    run["expiries"].append(second.cycle)
    env.log(f"second resent frame in cycle {second.cycle}")
    await env.sleep(3000)

    # Restore the reset rate and let the data through
    run["restore_modulus"] = await change("tick_modulus", 20625)
    run["restore"] = await change("tick_increment", 64)
    await env.sleep(4000)
    polling[0] = False
    await poller
    env.peer.to_peer.drop_if = None
    await env.wait_until(lambda: env.peer.connection(env.sessions[0].remote_port).rcv_off
                         >= len(env.sessions[0].committed), env.tick.cycles(200), "the data at the peer", step=64)
    await env.sleep(500)
    run["reads"] = time_reads(log)
    env.log(f"{len(run['reads'])} TIME_NOW reads from cycle {run['reads'][0].start} to {run['reads'][-1].end}")
    return run


def build_us(cycles_per_us, length):
    """Microseconds allowed for building and starting a resent frame of length bytes."""
    return -(-(200 + 2 * ((length + 3) // 4)) // cycles_per_us) + 1


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def tick_change_while_running(dut):
    """TICK_INCREMENT and TICK_MODULUS written on a running engine: TIME_NOW keeps the new rate and
    an RTO armed before each change expires within its bound by TIME_NOW."""
    run = await tick_change(dut, SEED + 11)
    env, reads, faults = run["env"], run["reads"], run["faults"]

    # Check the rate before, between and after the changes
    small, large, restore = run["small"], run["large"], run["restore"]
    for start, end, increment, modulus, what in (
            (reads[0].start, run["changes"][0][2].start, 64, 20625, "reset rate"),
            (small.end + 500, large.start, 1, 200, "modulus 200"),
            (large.end + 500, run["restore_modulus"].start, 1, 1000, "modulus 1000"),
            (restore.end + 500, reads[-1].end, 64, 20625, "reset rate restored")):
        found, (moved, cycles, expected) = rate_faults(reads, start, end, increment, modulus, what)
        env.log(f"{what}: TIME_NOW moved {moved} us in {cycles} cycles, expected {expected:.1f}")
        faults += found

    # Check the first RTO, armed at the reset rate, by TIME_NOW at modulus 200
    arm_low, _ = time_at(reads, run["arm"])
    _, arm_high = time_at(reads, run["arm"] + 3)
    first_low, first_high = time_at(reads, run["expiries"][0])
    latest = arm_high + 50 + sm.WHEEL_LATE_US + build_us(200, 100)
    env.log(f"RTO armed at TIME_NOW {arm_low} to {arm_high}, first resent beat at {first_low} to {first_high},"
            f" allowed {arm_low + 50} to {latest}")
    if first_low < arm_low + 50 or first_high > latest:
        faults.append(f"RTO armed at TIME_NOW {arm_low} to {arm_high} resent at {first_low} to {first_high},"
                      f" expected {arm_low + 50} to {latest}")

    # Check the second RTO, armed at the first expiry, by TIME_NOW at modulus 1000
    second_low, second_high = time_at(reads, run["expiries"][1])
    earliest = first_low - build_us(200, 100) + 50
    latest = first_high + 50 + sm.WHEEL_LATE_US + build_us(1000, 100)
    env.log(f"second resent beat at TIME_NOW {second_low} to {second_high}, allowed {earliest} to {latest}")
    if second_low < earliest or second_high > latest:
        faults.append(f"RTO restarted at the expiry near TIME_NOW {first_low} resent at {second_low} to"
                      f" {second_high}, expected {earliest} to {latest}")
    faults += env.check_stream(0, 1460)
    env.finish("tick_change_while_running", extra=faults)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def tick_change_no_burst(dut):
    """A smaller TICK_MODULUS written on a running engine wraps the phase once and never lets
    TIME_NOW advance in a burst; a larger one keeps the new spacing from its first advance."""
    run = await tick_change(dut, SEED + 11)
    env, reads, faults = run["env"], run["reads"], run["faults"]
    small, large, restore = run["small"], run["large"], run["restore"]

    # Count one wrap, as the phase was above 200 when the modulus was written
    before = [r for r in reads if r.end < small.start][-1]
    after = next(r for r in reads if r.start >= small.end + 6)
    moved = (after.data - before.data) & 0xFFFFFFFF
    env.log(f"modulus 200 written with the phase at {run['phase_low']} or above: TIME_NOW moved {moved} between"
            f" cycles {before.end} and {after.start}")
    if after.start - before.end >= 150:
        raise RuntimeError("the reads around the modulus write are too far apart to count one wrap")
    if moved != 1:
        faults.append(f"modulus 200 written in cycles {small.start} to {small.end} with the phase at"
                      f" {run['phase_low']} or above: TIME_NOW moved {moved} between cycles {before.end} and"
                      f" {after.start}, expected exactly one wrap")

    # Check the advance spacing after each change, with the wrap only after the smaller modulus
    faults += spacing_faults(reads, small.start, large.start, 200, small.end + 4, "modulus 200")
    faults += spacing_faults(reads, large.end + 3, run["restore_modulus"].start, 1000, 0, "modulus 1000")
    faults += spacing_faults(reads, restore.end + 3, reads[-1].end, 20625 // 64, 0, "reset rate restored")
    env.finish("tick_change_no_burst", extra=faults)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def zero_window_probe(dut):
    """A zero window refuses orders and starts probes that back off; orders flow once it opens."""
    rng = random.Random(SEED + 1)
    env = await setup(dut, SEED + 1, timers=PROBE_RTO)
    await env.write_template(0, 0, message(rng, 100))
    conn = connection(env)
    first = await env.send_order(0, 0, decision=COMMIT, decision_cycle=4)
    faults = env.check_orders()
    await env.sleep(2000)

    # Close the window
    env.peer.set_window(conn, 0, cycle=env.cycle)
    closed = env.cycle
    await env.sleep(400)
    refused = await env.send_order(0, 0, decision=COMMIT, decision_cycle=4)
    faults += env.check_orders()
    if refused.final is None or refused.final.code != m.REFUSED_CREDIT:
        faults.append(f"order into a zero window: {refused.final}, expected REFUSED_CREDIT")
    last = await probes(env, 0, closed, sm.probe_intervals(50, 400, 5), faults)
    if conn.probes_answered < 5:
        faults.append(f"the peer answered {conn.probes_answered} probes, expected 5")

    # Open the window
    env.peer.set_window(conn, 65535, cycle=env.cycle)
    opened = env.cycle
    await env.sleep(400)
    accepted = [await env.send_order(0, 0, decision=COMMIT, decision_cycle=4) for _ in range(3)]
    if any(o.final.code != m.COMMITTED for o in accepted):
        faults.append(f"orders after the window opened: {[str(o.final) for o in accepted]}")
    await env.sleep(env.tick.cycles(900))
    extra = env.engine_segments(0, ("probe",), opened + 200)
    if extra:
        faults.append(f"{len(extra)} probes after the window opened, first at cycle {extra[0].cycle}")
    env.log(f"probes stopped after cycle {last}; first order {first.final}")
    faults += env.check_orders()
    env.finish("zero_window_probe", extra=faults + env.check_stream(0, 1460), allowed=WINDOW_WARNINGS)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def zero_window_with_data_outstanding(dut):
    """A peer that closes its window with data outstanding gets probes at the RTO, never a reset."""
    rng = random.Random(SEED + 9)
    limit = 2
    env = await setup(dut, SEED + 9, timers={"rto_min": 50, "rto_initial": 50, "rto_max": 200, "retry_limit": limit})
    await env.write_template(0, 0, message(rng, 100))
    env.peer.to_peer.drop_if = lambda frame: bool(m.parse_frame(frame).payload)
    order = await env.send_order(0, 0, decision=COMMIT, decision_cycle=4)
    env.peer.to_peer.drop_if = None

    # Lose the data, close the window
    env.peer.set_window(connection(env), 0, cycle=env.cycle)
    faults = env.check_orders()
    previous = order.frame.end_cycle
    intervals = sm.rto_intervals(50, 200, limit + 3)
    for index, interval in enumerate(intervals):
        try:
            item = await env.wait_segment(0, ("probe", "retransmit", "rst"), previous + 1,
                                          env.tick.cycles(interval + 30), f"expiry {index}")
        except AssertionError as error:
            faults.append(f"{error} ({index} expiries seen)")
            break
        faults += env.timing(f"expiry {index}", previous, item.cycle, interval, early=0 if index == 0 else 100,
                             late=200)
        if item.kind != "probe":
            faults.append(f"expiry {index} sent a {item.kind} frame into a zero window, expected a probe")
        previous = item.cycle
    state = await env.session_state(0)
    if state != m.ESTABLISHED:
        faults.append(f"state {state} after {len(intervals)} expiries into a zero window, expected ESTABLISHED")

    # Open the window
    env.peer.set_window(connection(env), 65535, cycle=env.cycle)
    try:
        resent = await env.wait_segment(0, ("retransmit",), previous + 1, env.tick.cycles(250), "the data")
        env.log(f"data resent in cycle {resent.cycle} once the window opened")
    except AssertionError as error:
        faults.append(f"{error} after the window opened")
    await env.sleep(env.tick.cycles(100))
    env.log(f"session registers at the end: {await env.session_registers(0)}")
    env.finish("zero_window_with_data_outstanding", extra=faults + env.check_stream(0, 1460),
               allowed=WINDOW_WARNINGS)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def shrinking_window(dut):
    """A window shrunk below the MSS is never passed, and the probe starts once all is acknowledged."""
    rng = random.Random(SEED + 2)
    env = await setup(dut, SEED + 2, timers=PROBE_RTO)
    await env.write_template(0, 0, message(rng, 200))
    conn = connection(env)
    info = env.sessions[0]
    env.peer.to_engine.loss = 1.0
    orders = [env.order(0, 0, decision=COMMIT, decision_cycle=4) for _ in range(4)]
    await env.wait_until(lambda: all(o.final is not None for o in orders), 50000, "orders", step=16)

    # Shrink the window past SND.UNA
    env.peer.to_engine.loss = 0.0
    half = m.seq_add(info.first_seq, 400)
    env.peer_ack(0, ack=half, window=300)
    await env.sleep(300)
    regs = await env.session_registers(0)
    faults = []
    if regs["snd_wnd"] != 400 or regs["credit"] != 0:
        faults.append(f"after the shrink SND.WND {regs['snd_wnd']} credit {regs['credit']}, expected 400 and 0"
                      f" (RE held at SND.NXT)")
    refused = await env.send_order(0, 0, decision=COMMIT, decision_cycle=4)
    if refused.final.code != m.REFUSED_CREDIT:
        faults.append(f"order past the shrunk window: {refused.final}, expected REFUSED_CREDIT")

    # Leave credit below the MSS
    env.peer.set_window(conn, 300, cycle=env.cycle)
    acked = env.cycle
    await env.sleep(300)
    fits = await env.send_order(0, 0, decision=COMMIT, decision_cycle=4)
    faults += env.check_orders()
    if fits.final.code != m.COMMITTED:
        faults.append(f"order inside a 300-byte window: {fits.final}, expected COMMITTED")
    probe = await env.wait_segment(0, ("probe",), acked, env.tick.cycles(120), "a probe below the MSS")
    faults += check_probe(env, 0, probe)
    await env.drain()
    faults += env.check_orders()
    env.finish("shrinking_window", extra=faults + env.check_stream(0, 1460), allowed=WINDOW_WARNINGS)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def lost_window_update(dut):
    """A 1000-byte peer buffer, fifteen 64-byte orders and a lost window update: the probe recovers."""
    rng = random.Random(SEED + 3)
    env = await setup(dut, SEED + 3, timers=PROBE_RTO,
                      peer=lambda s: PeerOptions(isn=rng.getrandbits(32), window=1000, buffer=1000))
    await env.write_template(0, 0, message(rng, 64))
    conn = connection(env)
    orders = [env.order(0, 0, decision=COMMIT, decision_cycle=4) for _ in range(15)]
    await env.wait_until(lambda: all(o.final is not None for o in orders), 50000, "fifteen orders", step=16)
    await env.sleep(500)
    faults = env.check_orders()
    regs = await env.session_registers(0)
    env.log(f"after fifteen orders: peer window {conn.window}, credit {regs['credit']}")
    if conn.window != 40 or regs["credit"] != 40:
        faults.append(f"peer window {conn.window} and credit {regs['credit']}, expected 40 and 40")
    last_ack = max(f.end_cycle for f in env.rx.sent)

    # Lose the window update
    env.peer.to_engine.drop_if = lambda frame: True
    env.peer.read(conn, cycle=env.cycle)
    await env.sleep(50)
    env.peer.to_engine.drop_if = None
    refused = await env.send_order(0, 0, decision=COMMIT, decision_cycle=4)
    faults += env.check_orders()
    if refused.final.code != m.REFUSED_CREDIT:
        faults.append(f"order before the probe: {refused.final}, expected REFUSED_CREDIT")

    # Probe for the window
    probe = await env.wait_segment(0, ("probe",), last_ack, env.tick.cycles(450), "the probe")
    faults += env.timing("probe after the last ACK", last_ack, probe.cycle, 50, late=200)
    faults += check_probe(env, 0, probe)
    await env.sleep(500)
    again = [await env.send_order(0, 0, decision=COMMIT, decision_cycle=4) for _ in range(5)]
    if any(o.final.code != m.COMMITTED for o in again):
        faults.append(f"orders after the probe: {[str(o.final) for o in again]}")
    env.peer.read(conn, cycle=env.cycle)
    await env.drain()
    faults += env.check_orders()
    env.finish("lost_window_update", extra=faults + env.check_stream(0, 1460), allowed=WINDOW_WARNINGS)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def keepalive(dut):
    """Keepalives after the idle time, restarted by any received segment, and the give-up."""
    rng = random.Random(SEED + 4)
    idle, interval, count = 100, 50, 3
    env = await setup(dut, SEED + 4, timers={"keepalive_idle": idle, "keepalive_interval": interval,
                                             "keepalive_count": count})
    await env.write_template(0, 0, message(rng, 80))
    conn = connection(env)
    await env.send_order(0, 0, decision=COMMIT, decision_cycle=4)
    await env.sleep(1000)
    faults = env.check_orders()

    # Answer the keepalives
    start = max(f.end_cycle for f in env.rx.sent)
    for index in range(3):
        item = await env.wait_segment(0, ("probe",), start + 1, env.tick.cycles(idle + 30), f"keepalive {index}")
        faults += env.timing(f"answered keepalive {index}", start, item.cycle, idle, late=200)
        faults += check_probe(env, 0, item)
        await env.wait_until(lambda: any(f.end_cycle > item.cycle for f in env.rx.sent), 2000, "the answer", step=8)
        start = min(f.end_cycle for f in env.rx.sent if f.end_cycle > item.cycle)

    # Restart the idle time
    await env.sleep(env.tick.cycles(idle // 2))
    env.peer.ack_now(conn, cycle=env.cycle)
    await env.wait_until(lambda: env.rx.sent[-1].end_cycle > start, 2000, "the window ACK", step=8)
    restart = env.rx.sent[-1].end_cycle
    env.peer.to_peer.loss = 1.0
    item = await env.wait_segment(0, ("probe",), start + 1, env.tick.cycles(idle + 30), "keepalive after restart")
    faults += env.timing("keepalive after a received segment", restart, item.cycle, idle, late=200)

    # Go silent until the give-up
    previous = item.cycle
    for index in range(count - 1):
        nxt = await env.wait_segment(0, ("probe",), previous + 1, env.tick.cycles(interval + 30),
                                     f"unanswered keepalive {index}")
        faults += env.timing(f"unanswered keepalive {index}", previous, nxt.cycle, interval, early=100, late=200)
        previous = nxt.cycle
    rst = await env.wait_segment(0, ("rst",), previous + 1, env.tick.cycles(interval + 30), "the give-up RST")
    faults += env.timing("keepalive give-up", previous, rst.cycle, interval, early=100, late=200)
    faults += await give_up_checks(env, 0, rst, sm.ERROR_KEEPALIVE_GIVE_UP, sm.LAST_ERROR_KEEPALIVE)
    env.finish("keepalive", extra=faults, peer=False)


async def give_up_checks(env, session, rst, error_bit, last_error):
    """After a give-up: an RST with ACK at SND.NXT, CLOSED, the error bit, the event bits and the code."""
    info = env.sessions[session]
    faults = []
    if rst.flags != m.RST | m.ACK or rst.seq != info.next_seq:
        faults.append(f"give-up RST flags {rst.flags:02x} seq {rst.seq:08x}, expected RST ACK at {info.next_seq:08x}")
    state = await env.session_state(session)
    status = await env.read(sm.REG_ERROR_STATUS)
    events = await env.read(m.SESSION_BASE + 64 * session + sm.SESSION_EVENTS)
    code = await env.read(m.SESSION_BASE + 64 * session + sm.SESSION_LAST_ERROR) & 0xF
    env.log(f"give-up: state {state}, ERROR_STATUS {status:#x}, SESSION_EVENTS {events:#x}, LAST_ERROR {code}")
    if state != m.CLOSED:
        faults.append(f"state {state} after the give-up, expected CLOSED")
    if not status & error_bit:
        faults.append(f"ERROR_STATUS {status:#x} lacks {error_bit:#x}")
    if events & (sm.EVENT_CLOSED | sm.EVENT_GIVE_UP) != sm.EVENT_CLOSED | sm.EVENT_GIVE_UP:
        faults.append(f"SESSION_EVENTS {events:#x} lacks closed and give-up")
    if code != last_error:
        faults.append(f"SESSION_LAST_ERROR {code}, expected {last_error}")
    return faults


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def rto_give_up(dut):
    """RTO at 50 us with backoff to RTO_MAX, then the give-up at RETRY_LIMIT."""
    rng = random.Random(SEED + 5)
    limit = 4
    env = await setup(dut, SEED + 5, timers={"rto_min": 50, "rto_initial": 50, "rto_max": 200,
                                             "retry_limit": limit})
    await env.clear_counters(0, (sm.COUNTER_RTO_TIMEOUTS,))
    await env.write_template(0, 0, message(rng, 100))
    info = env.sessions[0]
    env.peer.to_peer.loss = 1.0
    order = await env.send_order(0, 0, decision=COMMIT, decision_cycle=4)
    faults = env.check_orders()
    intervals = sm.rto_intervals(50, 200, limit)
    env.log(f"expected expiries after {intervals} us")
    previous = order.frame.end_cycle
    for index, interval in enumerate(intervals[:-1]):
        item = await env.wait_segment(0, ("retransmit",), previous + 1, env.tick.cycles(interval + 30),
                                      f"retransmission {index}")
        faults += env.timing(f"retransmission {index}", previous, item.cycle, interval,
                             early=0 if index == 0 else 200, late=300)
        if (item.seq, len(item.payload)) != (info.first_seq, 100):
            faults.append(f"retransmission {index} at {item.seq:08x} of {len(item.payload)} bytes")
        previous = item.cycle
    rst = await env.wait_segment(0, ("rst",), previous + 1, env.tick.cycles(intervals[-1] + 30), "the give-up RST")
    faults += env.timing("give-up", previous, rst.cycle, intervals[-1], early=200, late=300)
    faults += await give_up_checks(env, 0, rst, sm.ERROR_RTX_GIVE_UP, sm.LAST_ERROR_RTX_GIVE_UP)
    timeouts = await env.counter(0, sm.COUNTER_RTO_TIMEOUTS)
    if timeouts != limit + 1:
        faults.append(f"RTO_TIMEOUTS {timeouts}, expected {limit + 1}")
    env.finish("rto_give_up", extra=faults + env.check_stream(0, 1460), peer=False)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def rtos_on_one_tick(dut):
    """Up to fourteen sessions whose RTOs fall due in the same microsecond all expire in time, twice."""
    rng = random.Random(SEED + 10)
    count = min(14, 1 << len(dut.s_trig_session))
    sessions = tuple(range(count))
    env = await setup(dut, SEED + 10, sessions=sessions, timers={"rto_min": 50, "rto_initial": 50, "rto_max": 100})
    for session in sessions:
        await env.write_template(session, 0, message(rng, 1))
    env.peer.to_engine.loss = 1.0
    orders = [env.order(session, 0, decision=COMMIT, decision_cycle=0) for session in sessions]
    await env.wait_until(lambda: all(o.final is not None for o in orders), 20000, "the orders", step=8)
    ends = [o.frame.end_cycle for o in orders]
    env.log(f"{count} orders ended within {max(ends) - min(ends)} cycles")
    faults = env.check_orders()

    # Expect resends at 50 and 150 us
    queue = 30 * count
    for session, order in zip(sessions, orders):
        first = await env.wait_segment(session, ("retransmit",), order.frame.end_cycle + 1, env.tick.cycles(80),
                                       f"session {session} first expiry")
        faults += env.timing(f"session {session} first expiry", order.frame.end_cycle, first.cycle, 50,
                             late=200 + queue)
        second = await env.wait_segment(session, ("retransmit",), first.cycle + 1, env.tick.cycles(130),
                                         f"session {session} second expiry")
        faults += env.timing(f"session {session} second expiry", first.cycle, second.cycle, 100,
                             early=queue, late=200 + queue)
    env.peer.to_engine.loss = 0.0
    await env.sleep(env.tick.cycles(300))
    faults += sum((env.check_stream(session, 1460) for session in sessions), [])
    env.finish("rtos_on_one_tick", extra=faults)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms", skip=os.environ.get("COA_BUILD_SIZE") == "large")
async def rto_one_second(dut):
    """RTO of 1 s, with the tick sped up so that one microsecond takes about two cycles.

    Four million cycles take minutes on the large build, so the test runs on the small one only.
    """
    rng = random.Random(SEED + 6)
    increment, modulus = 10000, 20625
    env = await setup(dut, SEED + 6, timers={"tick_increment": increment, "tick_modulus": modulus,
                                             "rto_min": 1000000, "rto_initial": 1000000, "rto_max": 1000000,
                                             "retry_limit": 1})
    await env.write_template(0, 0, message(rng, 60))
    env.peer.to_peer.loss = 1.0
    order = await env.send_order(0, 0, decision=COMMIT, decision_cycle=4)
    faults = env.check_orders()
    second = env.tick.cycles(1000000)
    env.log(f"1 s is {second} cycles at {increment}/{modulus}")
    item = await env.wait_segment(0, ("retransmit",), order.frame.end_cycle + 1, second + 40000, "the 1 s RTO",
                                  step=1024)
    faults += env.timing("1 s RTO", order.frame.end_cycle, item.cycle, 1000000, late=300)
    rst = await env.wait_segment(0, ("rst",), item.cycle + 1, second + 40000, "the give-up", step=1024)
    faults += env.timing("1 s give-up", item.cycle, rst.cycle, 1000000, early=300, late=300)
    faults += await give_up_checks(env, 0, rst, sm.ERROR_RTX_GIVE_UP, sm.LAST_ERROR_RTX_GIVE_UP)
    await env.configure_timers(tick_increment=64, tick_modulus=20625)
    env.finish("rto_one_second", extra=faults + env.check_stream(0, 1460), peer=False)


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def delayed_ack(dut):
    """Delayed ACK: sent after DELACK_TIME, at once on the second full segment, and cancelled by an order."""
    rng = random.Random(SEED + 7)
    delay = 100
    mss = 200
    env = await setup(dut, SEED + 7, timers={"delack_time": delay}, mss=mss)
    await env.write_template(0, 0, message(rng, 64))
    conn = connection(env)
    model = sm.DelayedAck(delay, mss)
    faults = []

    # Keep the peer's own retransmission timer well clear of the delayed ACK
    env.peer.rto_cycles = env.tick.cycles(10 * delay)
    await env.sleep(2000)

    async def peer_sends(length, what):
        start = env.cycle
        env.peer.send_data(conn, message(rng, length), cycle=env.cycle)
        await env.wait_until(lambda: env.rx.idle() and env.rx.sent and env.rx.sent[-1].end_cycle >= start, 5000,
                             what, step=4)
        return env.rx.sent[-1].end_cycle

    def acks_after(cycle):
        return env.engine_segments(0, ("ack",), cycle)

    # Delay the ACK of one segment
    arrived = await peer_sends(50, "a small segment")
    if model.arrive(50, True) != "delay":
        raise AssertionError("the model does not delay the ACK of a small segment")
    item = await env.wait_segment(0, ("ack",), arrived, env.tick.cycles(delay + 30), "the delayed ACK")
    faults += env.timing("delayed ACK", arrived, item.cycle, delay, late=100)
    if item.ack != conn.snd_nxt:
        faults.append(f"delayed ACK acknowledges {item.ack:08x}, expected {conn.snd_nxt:08x}")
    model.sent()

    # Send two full-size segments
    first = await peer_sends(mss, "the first full segment")
    second = await peer_sends(mss, "the second full segment")
    expected = [model.arrive(mss, True), model.arrive(mss, True)]
    if expected != ["delay", "now"]:
        raise AssertionError(f"the model answers {expected} to two full segments")
    item = await env.wait_segment(0, ("ack",), first, 1500, "the ACK of the second full segment")
    if item.cycle < second or item.cycle > second + 300:
        faults.append(f"ACK of two full segments in cycle {item.cycle}, second segment ended in {second}")
    if item.ack != conn.snd_nxt:
        faults.append(f"ACK of two full segments acknowledges {item.ack:08x}, expected {conn.snd_nxt:08x}")
    model.sent()

    # Let an order carry the ACK
    arrived = await peer_sends(30, "a segment before an order")
    await env.sleep(env.tick.cycles(20))
    order = await env.send_order(0, 0, decision=COMMIT, decision_cycle=4)
    if order.frame is None or isinstance(order.frame, str):
        faults.append("the order was not sent")
    elif m.parse_frame(order.frame.data).ack != conn.snd_nxt:
        faults.append("the order does not carry RCV.NXT")
    await env.sleep(env.tick.cycles(delay + 50))
    late = acks_after(arrived)
    if late:
        faults.append(f"{len(late)} pure ACKs after an order carried RCV.NXT, first in cycle {late[0].cycle}")

    # Send out of order
    saved = conn.snd_nxt
    conn.snd_nxt = m.seq_add(conn.snd_nxt, 100)
    conn.send_buffer += bytes(100)
    ahead = await peer_sends(20, "an out-of-order segment")
    item = await env.wait_segment(0, ("ack",), ahead, 1500, "the duplicate ACK")
    if item.ack != saved or item.cycle > ahead + 300:
        faults.append(f"out-of-order segment answered in cycle {item.cycle - ahead} with {item.ack:08x},"
                      f" expected at once with {saved:08x}")
    received = b"".join(data for _, data in env.host_packets)
    sent = bytes(conn.send_buffer[:len(received)])
    if received != sent:
        faults.append(f"host stream differs from the peer data ({len(received)} bytes)")
    await env.sleep(env.tick.cycles(delay + 50))
    env.log(f"delayed ACK checks done at cycle {env.cycle}")
    env.finish("delayed_ack", extra=faults, peer=False, allowed=WINDOW_WARNINGS + (
        "Previous segment(s) not captured", "ACKed segment that wasn't captured"))


@cocotb.test(timeout_time=WATCHDOG_MS, timeout_unit="ms")
async def time_wait_expiry(dut):
    """Close from our side: FIN_WAIT_1, FIN_WAIT_2, TIME_WAIT and CLOSED after TIME_WAIT_TIME."""
    rng = random.Random(SEED + 8)
    wait = 100
    env = await setup(dut, SEED + 8, timers={"time_wait_time": wait})
    await env.write_template(0, 0, message(rng, 64))
    conn = connection(env)
    await env.send_order(0, 0, decision=COMMIT, decision_cycle=4)
    await env.sleep(1000)
    result = await env.command(m.CMD_CLOSE, 0)
    faults = []
    if result != m.CMD_DONE:
        faults.append(f"close answered {result}")
    fin = await env.wait_segment(0, ("fin",), 0, 5000, "our FIN")
    await env.sleep(1000)
    state = await env.session_state(0)
    if state != m.FIN_WAIT_2:
        faults.append(f"state {state} after our FIN was acknowledged, expected FIN_WAIT_2")

    # Close from the peer
    env.peer.send_fin(conn, cycle=env.cycle)
    ack = await env.wait_segment(0, ("ack",), fin.cycle + 1, 5000, "the ACK of the peer FIN")
    entered = ack.cycle
    state = await env.session_state(0)
    if state != m.TIME_WAIT:
        faults.append(f"state {state} after the peer FIN, expected TIME_WAIT")
    closed = None
    while env.cycle < entered + env.tick.cycles(wait + 20):
        await env.sleep(100)
        if await env.session_state(0) == m.CLOSED:
            closed = env.cycle
            break
    if closed is None:
        faults.append(f"still not CLOSED {wait + 20} us after TIME_WAIT began")
    else:
        faults += env.timing("TIME_WAIT", entered, closed, wait, late=300)
    faults += env.check_orders()
    env.finish("time_wait_expiry", extra=faults)


# Transmit timer under refusals for credit

class Refusals:
    """Triggers refused for credit once a microsecond, and back to back inside dense windows."""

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
            # Lock to one phase of the tick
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
    """Lock one refusal a microsecond to each phase of a sped-up tick while the RTO and then the probe are due."""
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

        # Close the window for the probe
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


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def timer_under_refusals(dut):
    """RTO and probe expiries keep their bound under refusals for credit every microsecond and around each deadline."""
    rng = random.Random(100)
    per_us = 20
    # Set the fast tick before any timer runs, because a modulus below the phase ticks every cycle
    timers = dict(PROBE_RTO, retry_limit=8, tick_increment=64, tick_modulus=64 * per_us)
    env = await setup(dut, 100, timers=timers, fast=False,
                      peer=lambda s: PeerOptions(isn=rng.getrandbits(32), window=64))
    await env.write_template(0, 0, message(rng, 64))
    conn = connection(env)
    info = env.sessions[0]
    schedule = Schedule(env)
    faults = []
    await refusals_at_every_phase(env, conn, schedule, per_us, faults)

    # Release held expiries
    env.peer.to_engine.loss = 0.0
    env.peer.set_window(conn, 64, cycle=env.cycle)
    await env.wait_until(lambda: conn.rcv_nxt == info.next_seq, env.tick.cycles(1000), "the peer's data", step=16)
    await env.sleep(400)
    env.peer.ack_now(conn, cycle=env.cycle)
    await env.sleep(400)

    # Refuse under the 1 us tick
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

    # Close the window for the probe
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

    # Expect a doubled probe interval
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
    """Send in-order data that takes effect offset cycles from the start of a frame carrying RCV.NXT.

    The frame is an order, the ACK of an old segment or a delayed ACK, timed from cycle zero, and lead is its
    measured start after cycle zero. Returns the faults and (data effect - frame start, frame carries the data,
    frames acknowledging it).
    """
    conn = connection(env)
    # Keep cycle zero at one phase of the microsecond, so timer frames keep their lead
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
    # Space receive frames 16 cycles apart
    if variant != "order" and start < zero - 26 + 16:
        start = zero - 26 + 16
    schedule.at(start - 1, lambda c: sent.append(inject(env, frame, "new data")))
    await env.wait_for(lambda: len(sent) == (1 if variant == "order" else 2) and env.rx.idle(), 2000, "the data")
    effect = sent[-1].end_cycle + 11
    await env.sleep(env.tick.cycles(30))
    await env.wait_for(lambda: env.mac.current is None, 2000, "a quiet line")

    # Find the carrying frames
    frames = env.engine_segments(0, None, zero - 60)
    kind = "order" if variant == "order" else "ack"
    carrier = [s for s in frames if s.kind == kind]
    if not carrier:
        return [f"{variant} at {offset}: no {kind} frame to meet the data"], None
    first_frame = carrier[0]
    carrying = [s for s in frames if s.ack == received]

    # Predict from the model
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


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def delayed_ack_meets_report(dut):
    """New data swept across an order, an immediate ACK and a delayed ACK is acknowledged by exactly one frame."""
    rng = random.Random(101)
    per_us = 40
    # Use a microsecond of whole cycles to keep timer frames at one phase, set before any timer runs
    timers = {"delack_time": 5, "tick_increment": 64, "tick_modulus": 64 * per_us}
    env = await setup(dut, 101, timers=timers, pacing=False)
    env.peer.rto_cycles = env.tick.cycles(400)
    await env.write_template(0, 0, message(rng, 64))
    schedule = Schedule(env)
    faults = []
    rounds = 0
    for variant, offsets in (("order", range(-45, 8)), ("ack", range(-20, 40)), ("delack", range(-40, 10))):
        # Measure the frame's lead
        _, outcome = await delayed_ack_round(env, schedule, rng, variant, 400, per_us, 0)
        lead = 400 - outcome[0]
        env.log(f"{variant}: the frame starts {lead} cycles after cycle zero")
        seen = set()
        for offset in offsets:
            round_faults, outcome = await delayed_ack_round(env, schedule, rng, variant, offset, per_us, lead)
            if outcome is None:
                faults += round_faults
                continue
            # Count each cycle once
            if outcome[0] in seen:
                continue
            seen.add(outcome[0])
            rounds += 1
            faults += round_faults
            env.log(f"{variant} at {offset}: (data effect - frame start, frame carries the data, frames"
                    f" acknowledging it) = {outcome}{' FAULT' if round_faults else ''}")
    # Where the data fell decides the orders' acknowledgments, so only their results are checked
    faults += [f"order at t0 {o.t0}: {o.final}" for o in env.orders if o.final is None or o.final.code != m.COMMITTED]
    env.log(f"{rounds} rounds, {len(faults)} faults")
    env.finish("delayed_ack_meets_report", extra=faults, peer=False, allowed=LOSS_WARNINGS)


# TIME_WAIT

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def time_wait_fin_again(dut):
    """A FIN that the peer sends again in TIME_WAIT is acknowledged and starts the TIME_WAIT time again."""
    rng = random.Random(103)
    wait = 100
    env = await setup(dut, 103, timers={"time_wait_time": wait})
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

    # Close from the peer
    env.peer.send_fin(conn, cycle=env.cycle)
    ack = await env.wait_segment(0, ("ack",), fin.cycle + 1, 5000, "the ACK of the peer FIN")
    entered = env.rx.sent[-1].end_cycle + 11
    model.fin(entered)
    state = await env.session_state(0)
    if state != m.TIME_WAIT:
        faults.append(f"state {state} after the peer FIN, expected TIME_WAIT")
    env.log(f"TIME_WAIT entered in cycle {entered}, ACK {ack.ack:08x} in cycle {ack.cycle}")

    # Send the FIN again 60 us in, with the peer's connection gone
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

    # Poll until TIME_WAIT ends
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


# Old-connection segments decided after the CLOSED write, and a reopen

sys.path.insert(0, str(Path(__file__).resolve().parent))

from ctrl_bench import CYCLES_PER_US, STATE_NAMES, CtrlBench  # noqa: E402
from ctrl_bench import message as pattern  # noqa: E402
from rx_bench import BenchError, Peer, frame_text  # noqa: E402

OLD_ISN = 0x20000000
OLD_PEER_ISN = 0x00700000
NEW_ISN = 0x60000000
NEW_PEER_ISN = 0x00A00000
REOPEN_TIME_WAIT_US = 2
# Rows that a sweep reports in its fault list at most
SHOWN_FAULTS = 12


def padded(frame):
    """A received frame as the MAC delivers it, at least 60 bytes."""
    return frame + bytes(max(0, 60 - len(frame)))


def rx_beats(frame):
    return (len(padded(frame)) + 3) // 4


class ReopenProbe:
    """Rounds that each start from reset with the same stimulus, so that every cycle of a round is
    known from a calibration round. Cycles are counted from the first cycle after the round's reset."""

    def __init__(self, dut, seed, busy=0):
        self.dut = dut
        self.busy = busy
        self.bench = CtrlBench(dut, seed=seed, pacing=False)
        self.bench.rx_gap = (24, 24)
        self.bench.rx_pad = True
        self.bench.watchdog = 50_000_000
        self.rounds = 0
        self.signature = None
        self.log = dut._log.info

    @property
    def now(self):
        return self.bench.cycle - self.bench.reset_end

    def at(self, relative):
        return self.bench.reset_end + relative

    async def begin(self):
        """Reset (or start), set the globals and clear the status and counters of the sessions used."""
        bench = self.bench
        if self.rounds == 0:
            await bench.start(raw_axil=True)
        else:
            await bench.reset()
        self.rounds += 1
        bench.new_frames()
        bench.new_host_packets()
        bench.new_results()
        await bench.configure()
        await bench.write_checked(m.REG_TIME_WAIT_TIME, REOPEN_TIME_WAIT_US)
        await bench.write_checked(m.REG_ERROR_STATUS, m.ERROR_MASK)
        for session in (0, 1) if self.busy else (0,):
            await bench.clear_session_status(session)
            bench.make_peer(session)

    def check_repeat(self, marks):
        """Every round must see the same cycles up to its race, or the calibration does not hold."""
        if self.signature is None:
            self.signature = marks
        elif marks != self.signature:
            raise BenchError(f"round {self.rounds} is not a repeat of the calibration round: cycles {marks},"
                             f" calibration {self.signature}")

    async def to_time_wait(self):
        """Open session 0, send an order, close from both ends and return the cycle TIME_WAIT began.
        With busy, session 1 is opened first for the orders that hold the line."""
        bench = self.bench
        if self.busy:
            await bench.open_session(1, isn=0x31000000, peer_isn=0x00310000, peer_window=65535)
            await bench.load_template(1, 0, pattern(256, 5))
        await bench.open_session(0, isn=OLD_ISN, peer_isn=OLD_PEER_ISN, peer_window=8000)
        await bench.load_template(0, 0, pattern(64, 3))
        await bench.run_order(0, 0)
        await bench.peer_send(0, m.ACK, note="ACK of the order")
        await bench.close(0)
        await bench.peer_send(0, m.ACK, note="ACK of the FIN")
        await bench.peer_fin(0)
        entered = bench.rx.sent[-1].end_cycle + 11 - bench.reset_end
        await bench.expect_state(0, m.TIME_WAIT, "peer FIN")
        return entered

    def new_peer(self, same_port):
        old = self.bench.peers[0]
        port = old.remote_port if same_port else old.remote_port + 100
        return Peer(0, old.remote_mac, old.remote_ip, port, old.local_port, window=8000)

    async def command_at(self, relative, code, session):
        """Present a COMMAND write from a cycle; return (write handshake cycle, result)."""
        bench = self.bench
        # The port takes a write in the cycle after it is presented
        op = bench.raw_request("write", m.REG_COMMAND, (code << 28) | session, start=self.at(relative - 1))
        await op["event"].wait()
        handshake = op["aw_cycle"] - bench.reset_end
        return handshake, await bench.command_result(f"COMMAND {code} on session {session}")

    async def state_reads(self, until):
        """Read SESSION_STATE of session 0 back to back up to a cycle; return (AR, R, state) of each."""
        bench = self.bench
        reads = []
        while self.now < until:
            op = bench.raw_request("read", m.SESSION_BASE, start=bench.cycle)
            await op["event"].wait()
            reads.append((op["ar_cycle"] - bench.reset_end, op["r_cycle"] - bench.reset_end, op["data"] & 0xF))
        return reads

    async def wait_until_cycle(self, relative):
        await self.bench.wait_until(lambda: self.now >= relative, 1_000_000, f"cycle {relative} of the round")

    async def calibrate(self):
        """Find the cycle of the TIME_WAIT expiry's CLOSED write by reading the state back to back."""
        entered = await self.to_time_wait()
        reads = await self.state_reads(entered + 4 * int(CYCLES_PER_US) * REOPEN_TIME_WAIT_US + 1400)
        closed = [r for r in reads if r[2] == m.CLOSED]
        if not closed:
            raise BenchError(f"calibration: session 0 still in TIME_WAIT at cycle {self.now}")
        before = [r for r in reads if r[1] < closed[0][0]]
        self.check_repeat((entered,))
        self.log(f"calibration: TIME_WAIT from cycle {entered}, last TIME_WAIT read AR {before[-1][0]} R"
                 f" {before[-1][1]}, first CLOSED read AR {closed[0][0]} R {closed[0][1]}")
        return entered, before[-1][0] + 1, closed[0][1]


    def old_fin(self):
        """The peer's FIN sent again, as in TIME_WAIT, with the peer's last sequence number."""
        peer = self.bench.peers[0]
        return self.bench.peer_frame(0, m.ACK | m.FIN, seq=m.seq_add(peer.seq, -1))

    def send_ending(self, frame, last):
        """Start a received frame so that its last beat is transferred in cycle last."""
        start = last - rx_beats(frame) + 1
        if start <= self.now + 2:
            raise BenchError(f"frame due to start in cycle {start} but the round is at cycle {self.now}")
        self.bench.send_at(self.at(start), padded(frame))

    async def fin_round(self, last, expect_closed):
        """Send the old FIN ending in cycle last and classify what it did: "restarted", "acknowledged"
        or "dropped", with the faults against the model for that outcome."""
        bench = self.bench
        entered = await self.to_time_wait()
        self.check_repeat((entered,))
        fin = self.old_fin()
        self.send_ending(fin, last)
        await self.wait_until_cycle(expect_closed + 40)
        _, state = await bench.read(m.SESSION_BASE)
        state &= 0xF
        await bench.settle()
        frames = bench.new_frames()
        kind = "dropped" if not frames else ("restarted" if state == m.TIME_WAIT else "acknowledged")
        faults = []

        # Replay the round in the model in the order the outcome names
        if kind == "dropped":
            bench.model.time_wait_expired(0)
            outcome = bench.model.receive(fin)
            expected = []
        else:
            outcome = bench.model.receive(fin)
            expected = [bench.model.ack_frame(0)] if outcome.ack else []
        got = [f.data for f in frames]
        if got != expected:
            faults.append(f"frames {[frame_text(f) for f in frames]}, model {[frame_text(f) for f in expected]}")
        if kind == "restarted":
            closed = await self.state_reads(self.now + 4 * int(CYCLES_PER_US) * REOPEN_TIME_WAIT_US + 1400)
            ends = [r for r in closed if r[2] == m.CLOSED]
            if not ends:
                faults.append(f"restarted TIME_WAIT not over by cycle {self.now}")
            bench.model.time_wait_expired(0)
        elif kind == "acknowledged":
            bench.model.time_wait_expired(0)
        if state not in (m.CLOSED, m.TIME_WAIT):
            faults.append(f"state {STATE_NAMES.get(state, state)} after the old FIN")
        dropped = (await bench.read(m.COUNTER_BASE + 4 * m.SEGMENTS_DROPPED))[1]
        no_session = (await bench.read(m.REG_DROP_COUNT + 4 * (m.DROP_NO_SESSION - 1)))[1]
        return kind, faults, dropped, no_session


async def fin_sweep(dut, probe, low, high, faults, full=True):
    """Send the old FIN to end in every cycle from 18 before the calibrated CLOSED write to 4 after it, and
    find the write's cycle from where the outcome changes; returns it. Without full, only the cycles
    around the first drop are swept."""
    outcomes = {}
    first = low - 18 if full else low - 6
    for last in range(first, high + 5 if full else high + 1):
        await probe.begin()
        kind, found, dropped, no_session = await probe.fin_round(last, high)
        outcomes[last] = (kind, dropped, no_session)
        faults += [f"FIN ending in cycle {last}: {text}" for text in found]
        dut._log.info(f"old FIN ending in cycle {last}: {kind}, SEGMENTS_DROPPED {dropped}, DROP_NO_SESSION"
                      f" {no_session}{' FAULT' if found else ''}")

    order = [outcomes[last][0] for last in sorted(outcomes)]
    if not full:
        drops = [last for last in sorted(outcomes) if outcomes[last][0] == "dropped"]
        restarts = order.count("restarted")
        if not drops or drops[0] - first - restarts < 4 or order != ["restarted"] * restarts \
                + ["acknowledged"] * (drops[0] - first - restarts) + ["dropped"] * (len(order) - drops[0] + first):
            faults.append(f"old FIN outcomes by last beat {dict((k, v[0]) for k, v in sorted(outcomes.items()))}:"
                          f" expected at least four acknowledged, then drops")
            return None
        return drops[0] + 4

    # Expect restarts, then exactly ten acknowledged without a restart, then drops
    restarts = order.count("restarted")
    pattern_expected = ["restarted"] * restarts + ["acknowledged"] * 10
    pattern_expected += ["dropped"] * (len(order) - len(pattern_expected))
    if order != pattern_expected or restarts == 0 or "dropped" not in order:
        faults.append(f"old FIN outcomes by last beat {dict((k, v[0]) for k, v in sorted(outcomes.items()))}:"
                      f" expected restarts, ten acknowledged without a restart, then drops")
        return None
    write = first + restarts - 1 + 15
    if not low <= write <= high:
        faults.append(f"the FIN outcomes put the CLOSED write in cycle {write}, the state reads in {low} to {high}")

    # Count a drop for the session only while beat 11 came before the write
    for last, (kind, dropped, no_session) in outcomes.items():
        if kind != "dropped":
            continue
        looked_up = last - 14 + 11 <= write
        want = (1 if looked_up else 0, 1)
        if (dropped, no_session) != want:
            faults.append(f"FIN ending in cycle {last} ({write - last} before the CLOSED write): SEGMENTS_DROPPED"
                          f" {dropped} DROP_NO_SESSION {no_session}, expected {want}")
    dut._log.info(f"the TIME_WAIT expiry writes CLOSED in cycle {write}: FINs ending 5 to 14 cycles before it are"
                  f" acknowledged without a restart")
    return write



async def establish_new(probe, new, isn, peer_isn, what):
    """Answer the new connection's SYN, send an order on it and check registers, counters and status,
    and that it stays ESTABLISHED for twice the TIME_WAIT time."""
    bench = probe.bench
    await bench.establish_new_connection(0, new, isn, peer_isn, f"new connection ({what})")
    settle = probe.now + 2 * int(CYCLES_PER_US) * REOPEN_TIME_WAIT_US + 1400
    await probe.wait_until_cycle(settle)
    await bench.expect_state(0, m.ESTABLISHED, f"{2 * REOPEN_TIME_WAIT_US + 4} us after the order")
    late = bench.new_frames()
    if late:
        raise BenchError(f"frames after the new connection settled: {[frame_text(f) for f in late]}")
    await bench.check_counters(0, "new connection")
    await bench.check_drop_counts("new connection")
    await bench.check_status((0,), "new connection")


async def time_wait_open_round(probe, write, lead, command, same_port):
    """The old FIN ends lead cycles before the CLOSED write of the TIME_WAIT expiry, and an open of
    session 0 has its COMMAND write handshake in cycle command. With busy, that many 256-byte orders of
    session 1 hold the line from 20 cycles before the FIN's last beat.

    Returns (open result, first cycle of the SYN or None, faults)."""
    bench = probe.bench
    busy = probe.busy
    await probe.begin()
    entered = await probe.to_time_wait()
    probe.check_repeat((entered,))
    new = probe.new_peer(same_port)
    await probe.bench.write_open_registers(new, NEW_ISN)
    fin = probe.old_fin()
    last = write - lead
    probe.send_ending(fin, last)
    orders = []
    if busy:
        for _ in range(busy):
            code, order = bench.model.accept_order(1, 0)
            if code is not None:
                raise BenchError(f"the model refuses an order of session 1 with {code}")
            order.decide(True)
            bench.model.order_end(order)
            orders.append(order)
            bench.trigger_at(probe.at(last - 20), 1, 0, decisions={1: "commit"})
    if probe.now >= command - 2:
        raise BenchError(f"round at cycle {probe.now}, after the planned COMMAND cycle {command}")
    handshake, result = await probe.command_at(command, m.CMD_OPEN, 0)
    await bench.settle()
    faults = []
    if handshake != command:
        faults.append(f"COMMAND handshake in cycle {handshake}, planned {command}")

    # Take the FIN in TIME_WAIT, then the expiry and the open, in the model
    outcome = bench.model.receive(fin)
    if not outcome.ack or outcome.drop:
        raise BenchError(f"the model does not acknowledge the old FIN: {outcome}")
    expected = [bench.model.ack_frame(0)]
    value = (m.CMD_OPEN << 28) | 0
    if result == m.CMD_DONE:
        bench.model.time_wait_expired(0)
        model_result = bench.model.command(value)
        expected.append(bench.model.syn_frame(0))
    else:
        model_result = bench.model.command(value)
        bench.model.time_wait_expired(0)
    if model_result != result:
        faults.append(f"open answered {result}, model {model_result}")

    # Compare frames, the orders of session 1 first
    frames = bench.new_frames()
    results = bench.new_results()
    syn = None
    if busy:
        for order in orders:
            bench.model.count_results(order.results())
        mine = [f for f in frames if m.parse_frame(f.data).sport == 40001]
        frames = [f for f in frames if f not in mine]
        if [f.data for f in mine] != [o.frame() for o in orders]:
            faults.append(f"session 1 order frames {[frame_text(f) for f in mine]} differ from the model")
        if [r.key() for r in results] != [k for o in orders for k in o.results()]:
            faults.append(f"session 1 results {[r.key() for r in results]} differ from the model")
        if frames and mine and frames[0].start_cycle < mine[-1].end_cycle:
            faults.append(f"session 0 frame in cycle {frames[0].start_cycle} before the last order ended"
                          f" ({mine[-1].end_cycle - bench.reset_end})")
    if [f.data for f in frames] != expected:
        faults.append(f"frames of session 0 {[frame_text(f) for f in frames]}, expected the old connection's ACK"
                      f" then the new SYN {[frame_text(f) for f in expected]}")
    for f in frames:
        if f.data == expected[-1] and result == m.CMD_DONE:
            syn = f.start_cycle - bench.reset_end
    if faults or result != m.CMD_DONE:
        return result, syn, faults
    try:
        await establish_new(probe, new, NEW_ISN, NEW_PEER_ISN, "same port" if same_port else "new port")
    except BenchError as error:
        faults.append(str(error).splitlines()[0] if str(error) else repr(error))
    return result, syn, faults


async def open_sweep(dut, probe, write, leads, commands, same_port):
    """Run the open round for every lead and COMMAND cycle; check the opens were refused before some
    cycle and done from it, so the earliest open was reached. Returns the faults."""
    faults = []
    for lead in leads:
        opened = []
        for command in commands:
            result, syn, found = await time_wait_open_round(probe, write, lead, command, same_port)
            opened.append((command, result))
            last = write - lead
            where = (f"FIN ending in cycle {last} ({lead} before the CLOSED write in {write}, effects in"
                     f" {last + 11}), open COMMAND in {command}, {'same' if same_port else 'new'} remote port"
                     f"{f', {probe.busy} orders of session 1 on the line' if probe.busy else ''}")
            dut._log.info(f"{where}: open result {result}, SYN from cycle {syn}{' FAULT' if found else ''}")
            faults += [f"{where}: {text}" for text in found]
        results = [r for _, r in opened]
        first = next((i for i, r in enumerate(results) if r == m.CMD_DONE), None)
        if first is None or first == 0 or any(r != m.CMD_NOT_CLOSED for r in results[:first]) \
                or any(r != m.CMD_DONE for r in results[first:]):
            faults.append(f"lead {lead}: open results by COMMAND cycle {opened}: expected refusals, then done"
                          f" from one cycle on, so that the earliest open is reached")
        else:
            dut._log.info(f"lead {lead}: the earliest open has its COMMAND handshake in cycle {commands[first]},"
                          f" {commands[first] - write} after the CLOSED write")
    return faults



async def abort_open_round(probe, kind, lead, delay, reopen=True, same_port=False):
    """Abort session 0 with its CLOSED write lead cycles after the last beat of an old-connection
    segment (kind "synack" in SYN_SENT or "data" in ESTABLISHED), and open it again with the open's
    COMMAND write presented delay cycles after the abort's. Returns (timing marks, faults)."""
    bench = probe.bench
    await probe.begin()
    peer = bench.peers[0]
    if kind == "synack":
        await bench.start_open(0, OLD_ISN)
        await bench.expect_frame(bench.model.syn_frame(0), "SYN")
        await bench.load_template(0, 0, pattern(64, 3))
        segment = bench.peer_frame(0, m.SYN | m.ACK, seq=OLD_PEER_ISN, ack=m.seq_add(OLD_ISN, 1), window=8000,
                                   options=m.options_syn(1460, None))
    else:
        await bench.open_session(0, isn=OLD_ISN, peer_isn=OLD_PEER_ISN, peer_window=8000)
        await bench.load_template(0, 0, pattern(64, 3))
        segment = bench.peer_frame(0, m.ACK | m.PSH, payload=pattern(16, 4))
    new = probe.new_peer(same_port)
    if reopen:
        await probe.bench.write_open_registers(new, NEW_ISN)
    probe.check_repeat((probe.now // 1000,))

    # Abort from a fixed cycle, its CLOSED write 5 cycles after the handshake
    abort = probe.now + 60
    closed = abort + 5
    last = closed - lead
    probe.send_ending(segment, last)
    abort_op = bench.raw_request("write", m.REG_COMMAND, (m.CMD_ABORT << 28), start=probe.at(abort - 1))
    open_op = None
    if reopen:
        open_op = bench.raw_request("write", m.REG_COMMAND, (m.CMD_OPEN << 28), start=probe.at(abort - 1 + delay))
    await abort_op["event"].wait()
    if open_op is not None:
        await open_op["event"].wait()
    result = await bench.command_result("abort and open" if reopen else "abort")
    await bench.settle()
    faults = []
    marks = {"abort": abort_op["aw_cycle"] - bench.reset_end, "closed": closed, "last": last,
             "effects": last + 11, "open": None if open_op is None else open_op["aw_cycle"] - bench.reset_end}
    if marks["abort"] != abort:
        faults.append(f"abort handshake in cycle {marks['abort']}, planned {abort}")

    # Take the segment, then the abort and the open, in the model
    before = bench.model.rst_abort_frame(0)
    outcome = bench.model.receive(segment)
    segment_ack = bench.model.ack_frame(0)
    if outcome.drop:
        raise BenchError(f"the model drops the old segment: {outcome}")
    after = bench.model.rst_abort_frame(0)
    bench.model.command(m.CMD_ABORT << 28)
    expected_tail = []
    if reopen:
        model_result = bench.model.command(m.CMD_OPEN << 28)
        if model_result != result:
            faults.append(f"open answered {result}, model {model_result}")
        expected_tail = [bench.model.syn_frame(0)]
    if kind == "data":
        peer.seq = m.seq_add(peer.seq, 16)

    # Expect the RST with RCV.NXT as read in the cycle before its first beat, and no ACK of the segment
    frames = bench.new_frames()
    rst = before
    if frames and frames[0].first_valid and frames[0].first_valid[0] - 1 - bench.reset_end > last + 11:
        rst = after
    if frames:
        marks["rst"] = frames[0].first_valid[0] - bench.reset_end
    if len(frames) > 1:
        marks["syn"] = frames[1].start_cycle - bench.reset_end
    expected = [rst] + expected_tail
    got = [f.data for f in frames]
    # From lead 11 the segment takes effect before the abort, so its ACK can be picked first
    ack = segment_ack if lead > 10 else None
    if got != expected and not (ack is not None and outcome.ack and got == [ack] + expected):
        faults.append(f"frames {[frame_text(f) for f in frames]}, expected the RST{' then the new SYN' if reopen else ''}"
                      f" {[frame_text(f) for f in expected]}")
    packets = bench.new_host_packets()
    want = [(0, outcome.delivered)] if outcome.delivered else []
    if [(p.dest, p.data) for p in packets] != want:
        faults.append(f"host packets {[(p.dest, len(p.data)) for p in packets]}, expected"
                      f" {[(d, len(x)) for d, x in want]}")
    try:
        if reopen:
            await establish_new(probe, new, NEW_ISN, NEW_PEER_ISN, f"after the abort, {kind}")
        else:
            await probe.wait_until_cycle(probe.now + 300)
            await bench.expect_state(0, m.CLOSED, "abort")
            await bench.check_counters(0, "abort")
            await bench.check_drop_counts("abort")
            await bench.check_status((0,), "abort")
    except BenchError as error:
        faults.append(str(error).splitlines()[0])
    return marks, faults



async def abort_sweep(dut, probe, kind, leads, reopen, same_port=False):
    faults = []
    for lead in leads:
        for delay in (1, 4) if reopen else (1,):
            marks, found = await abort_open_round(probe, kind, lead, delay, reopen, same_port)
            where = (f"{'SYN-ACK in SYN_SENT' if kind == 'synack' else 'data in ESTABLISHED'} ending in cycle"
                     f" {marks['last']}, abort handshake in {marks['abort']} (CLOSED write in {marks['closed']},"
                     f" segment effects in {marks['effects']})"
                     + (f", open handshake in {marks['open']}, {'same' if same_port else 'new'} remote port"
                        if reopen else ", no reopen"))
            dut._log.info(f"{where}: RST from cycle {marks.get('rst')}, SYN from {marks.get('syn')}"
                          f"{' FAULT' if found else ''}")
            faults += [f"{where}: {text}" for text in found]
    return faults


def report(dut, faults, what):
    for text in faults:
        dut._log.info(f"FAULT {text}")
    if faults:
        shown = "; ".join(faults[:SHOWN_FAULTS])
        raise BenchError(f"{what}: {len(faults)} faults: {shown}")


@cocotb.test(timeout_time=8000, timeout_unit="ms")
async def abort_after_old_segment(dut):
    """An abort whose CLOSED write comes 5 to 12 cycles after the last beat of a SYN-ACK or of data takes
    the segment first: its events and delivery stay, its ACK is dropped with the abort, and a reopen on a new
    or the same remote port sees nothing of it."""
    probe = ReopenProbe(dut, 202)
    faults = []
    faults += await abort_sweep(dut, probe, "synack", range(5, 13), False)
    faults += await abort_sweep(dut, probe, "data", range(5, 13), False)
    faults += await abort_sweep(dut, probe, "synack", range(5, 11), True)
    faults += await abort_sweep(dut, probe, "synack", (5, 8), True, same_port=True)
    faults += await abort_sweep(dut, probe, "data", range(5, 11), True)
    report(dut, faults, "old segment taken before an abort")
    probe.bench.finish("abort_after_old_segment")


@cocotb.test(timeout_time=8000, timeout_unit="ms")
async def time_wait_fin_meets_expiry(dut):
    """The peer's FIN sent again near the end of TIME_WAIT, one round from reset for each cycle of its last
    beat: a FIN 15 or more cycles before the CLOSED write restarts TIME_WAIT, one 14 to 5 cycles before is
    acknowledged with the old connection's numbers and the session closes, and a later one is dropped with
    no session (counted for the session while its beat 11 came before the write)."""
    probe = ReopenProbe(dut, 203)
    await probe.begin()
    _, low, high = await probe.calibrate()
    faults = []
    write = await fin_sweep(dut, probe, low, high, faults)
    report(dut, faults, "FIN near the TIME_WAIT expiry")
    dut._log.info(f"{probe.rounds} rounds, CLOSED write in cycle {write}")
    probe.bench.finish("time_wait_fin_meets_expiry")


async def reopen_after_time_wait(dut, busy, leads, ports):
    probe = ReopenProbe(dut, 204, busy=busy)
    await probe.begin()
    _, low, high = await probe.calibrate()
    faults = []
    write = await fin_sweep(dut, probe, low, high, faults, full=False)
    if write is None:
        report(dut, faults, "calibration of the CLOSED write")
    dut._log.info(f"the TIME_WAIT expiry writes CLOSED in cycle {write}")
    for same_port in ports:
        faults += await open_sweep(dut, probe, write, leads, range(write - 7, write + 7), same_port)
    report(dut, faults, "old FIN acknowledged around a reopen")
    probe.bench.finish("reopen_after_time_wait")


@cocotb.test(timeout_time=8000, timeout_unit="ms")
async def time_wait_end_meets_open(dut):
    """An old FIN ending 5 or 14 cycles before the CLOSED write of the TIME_WAIT expiry, and an open of the
    session on a new or the same remote port from the earliest COMMAND cycle on: the FIN is acknowledged
    with the old connection's header and numbers before the new SYN, and the new connection is clean."""
    await reopen_after_time_wait(dut, 0, (5, 14), (False, True))


@cocotb.test(timeout_time=8000, timeout_unit="ms")
async def time_wait_end_meets_open_busy_line(dut):
    """As the test before, with six 256-byte orders of session 1 holding the line from 20 cycles before the
    FIN's last beat, so that the ACK of the FIN waits for the line while the open runs."""
    await reopen_after_time_wait(dut, 6, (5, 14), (False,))
