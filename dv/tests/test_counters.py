# Counter, error status and interrupt tests

import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from ctrl_bench import CtrlBench, message  # noqa: E402
from rx_bench import DAMAGES, BenchError, damage_frame, m  # noqa: E402
from tb import sender_model as sm  # noqa: E402
from tb.env import ABORT, COMMIT, REFUSALS, Field, TopEnv  # noqa: E402
from tb.pcap import LOSS_WARNINGS  # noqa: E402
from tb.stimulus import Schedule, connection  # noqa: E402

ISN = 0x7FFFF000
PEER_ISN = 0x00300000


async def started(dut, seed, raw_axil=False, **kwargs):
    bench = CtrlBench(dut, seed=seed, **kwargs)
    await bench.start(raw_axil=raw_axil)
    await bench.prepare()
    return bench


async def strategy_drops(bench, rng):
    """Present fields and decisions with no open order and count them in the model."""
    start = bench.cycle + 4
    for offset in range(rng.randint(1, 4)):
        strobe = {}
        if rng.random() < 0.7:
            strobe["field"] = (54 + 4 * rng.randrange(10), rng.getrandbits(32))
            bench.model.drop_field()
        if rng.random() < 0.5 or not strobe:
            strobe["decision"] = rng.choice(("commit", "abort"))
            bench.model.drop_decision()
        bench.strobes[start + 2 * offset] = strobe
    await bench.cycles(20)


async def random_receive(bench, rng, session, peer):
    """Send one random segment of the peer: in order, out of order, old, duplicate ACK or unacceptable."""
    s = bench.model.sessions[session]
    kind = rng.choice(("data", "data", "ahead", "old", "dup", "above", "rst_out", "window"))
    if kind == "dup" and (s.snd_una == s.snd_nxt or s.dup_count >= 2):
        kind = "data"
    if kind == "data":
        length = rng.randint(1, 300)
        await bench.peer_send(session, m.ACK | m.PSH, payload=message(length, rng.randrange(256)), note="data")
        peer.seq = m.seq_add(peer.seq, length)
    elif kind == "ahead":
        await bench.peer_send(session, m.ACK, seq=m.seq_add(peer.seq, rng.randint(1, 500)),
                              payload=message(20, 1), note="out of order")
    elif kind == "old":
        await bench.peer_send(session, m.ACK, seq=m.seq_add(peer.seq, -rng.randint(10, 40)),
                              payload=message(8, 2), note="old")
    elif kind == "dup":
        await bench.peer_send(session, m.ACK, ack=s.snd_una, note="duplicate ACK")
    elif kind == "above":
        await bench.peer_send(session, m.ACK, ack=m.seq_add(s.snd_nxt, rng.randint(1, 1000)), note="above SND.NXT")
    elif kind == "rst_out":
        await bench.peer_send(session, m.RST | m.ACK, seq=m.seq_add(peer.seq, 70000), note="RST outside")
    else:
        peer.window = rng.choice((4000, 6000, 8000))
        await bench.peer_send(session, m.ACK, note="window update")


async def random_traffic(dut, seed, steps):
    bench = await started(dut, seed, host_ready=0.7)
    rng = random.Random(seed)
    sessions = (0, 1)
    peers = {}
    for session in sessions:
        peer, _ = await bench.open_session(session, isn=ISN + 0x1000 * session, peer_isn=PEER_ISN,
                                           peer_window=8000, mss=200 if session else 1460)
        peers[session] = peer
        await bench.load_template(session, 0, message(64, session))
        await bench.load_template(session, 1, message(256, session + 7))
        await bench.write_checked(m.DESC_BASE + 256 * session + 8 * 2, m.descriptor_word(0))
    dut._log.info("two sessions open, session 1 with MSS 200")

    # Reach every early drop reason
    for index, kind in enumerate(DAMAGES):
        frame, tuser = damage_frame(bench, kind, message(40 + index, index))
        await bench.peer_send(0, m.ACK, frame=frame, tuser=tuser, note=f"damaged {kind}")
    await bench.check_drop_counts("after one frame of each damage")

    # Run the random steps
    for step in range(steps):
        session = rng.choice(sessions)
        action = rng.choice(("order", "order", "unfinished", "refusal", "strategy", "receive", "receive",
                             "receive", "damage", "ack"))
        dut._log.info("step %d: %s on session %d", step, action, session)
        if action == "order":
            await bench.run_order(session, 0)
        elif action == "unfinished":
            await bench.run_unfinished_order(session, 0, rng.choice(("abort", "range", "undecided")))
        elif action == "refusal":
            await bench.run_order(session, rng.choice((1, 2)))
        elif action == "strategy":
            await strategy_drops(bench, rng)
        elif action == "receive":
            await random_receive(bench, rng, session, peers[session])
        elif action == "damage":
            kind = rng.choice(DAMAGES)
            frame, tuser = damage_frame(bench, kind, message(rng.randint(1, 200), step))
            await bench.peer_send(0, m.ACK, frame=frame, tuser=tuser, note=f"damaged {kind}")
        else:
            await bench.peer_send(session, m.ACK, note="ACK of everything")
        if step % 25 == 24:
            for checked in sessions:
                await bench.check_counters(checked, f"after step {step}")
            await bench.check_drop_counts(f"after step {step}")
            await bench.check_status(sessions, f"after step {step}")

    # Drop for FIFO space and state
    bench.host_stall = True
    for index in range(3):
        outcome = await bench.peer_send(0, m.ACK | m.PSH, payload=message(1460, index), note=f"full {index}")
        if not outcome.payload_lost:
            peers[0].seq = m.seq_add(peers[0].seq, 1460)
    bench.host_stall = False
    await bench.settle()
    bench.new_host_packets()
    await bench.peer_fin(1)
    await bench.peer_send(1, m.ACK | m.PSH, payload=b"after FIN", note="data in CLOSE_WAIT")
    for checked in sessions:
        await bench.check_counters(checked, "at the end")
    await bench.check_drop_counts("at the end")
    await bench.check_status(sessions, "at the end")
    bench.finish(f"counters_{seed}")


@cocotb.test()
async def test_counters_random(dut):
    """Random orders, refusals, strategy drops and received segments with errors on two sessions."""
    await random_traffic(dut, 61, 100)


@cocotb.test()
async def test_counters_random_second_seed(dut):
    """The same with another seed."""
    await random_traffic(dut, 62, 100)


@cocotb.test()
async def test_fast_retransmit_counters(dut):
    """Four duplicate ACKs count four and take one fast retransmit of the segment at SND.UNA."""
    bench = await started(dut, 63)
    await bench.open_session(0, isn=ISN, peer_isn=PEER_ISN, peer_window=8000)
    await bench.load_template(0, 0, message(120, 3))
    for _ in range(3):
        await bench.run_order(0, 0)
    s = bench.model.sessions[0]
    una = s.snd_una
    for index in range(4):
        outcome = await bench.peer_send(0, m.ACK, ack=una, check=False, note=f"duplicate {index + 1}")
        await bench.settle()
        if "fast retransmit" in outcome.notes:
            start = bench.cycle
            await bench.wait_until(lambda: len(bench.tx.passed()) > bench.frame_cursor, 3000, "the fast retransmit")
            dut._log.info("fast retransmit on the line %d cycles after the quiet wait", bench.cycle - start)
        frames = bench.new_frames()
        if "fast retransmit" in outcome.notes:
            data = bytes(bench.model.rings[0][(una + i) % bench.build.ring_bytes] for i in range(120))
            segments = [m.parse_frame(f.data) for f in frames]
            if len(segments) != 1 or segments[0].seq != una or segments[0].payload[:120] != data:
                counts = [(await bench.read(m.COUNTER_BASE + 4 * c))[1] for c in (m.DUP_ACKS, m.FAST_RETRANSMITS)]
                raise BenchError(f"fast retransmit sent {[(g.seq, len(g.payload)) for g in segments]},"
                                 f" expected a segment at 0x{una:08x} (DUP_ACKS {counts[0]},"
                                 f" FAST_RETRANSMITS {counts[1]})")
            dut._log.info("fast retransmit of %d bytes at 0x%08x", len(segments[0].payload), una)
        elif frames:
            raise BenchError(f"duplicate ACK {index + 1} drew {len(frames)} frame(s)")
    await bench.check_counters(0, "after four duplicate ACKs")
    await bench.peer_send(0, m.ACK, note="ACK of everything")
    await bench.check_counters(0, "after the ACK")
    bench.finish("fast_retransmit_counters")


async def duplicates(bench, session, una, count, window, what):
    """Send count duplicate ACKs of una with window; return the model's outcome of the last one."""
    bench.peers[session].window = window
    outcome = None
    for index in range(count):
        outcome = await bench.peer_send(session, m.ACK, ack=una, check=False, note=f"{what} {index + 1}")
        await bench.settle()
    return outcome


@cocotb.test()
async def test_fast_retransmit_counts_what_is_resent(dut):
    """A fast retransmit into a zero window sends and counts nothing, and one of a lone FIN counts one."""
    bench = await started(dut, 66)
    await bench.open_session(0, isn=ISN, peer_isn=PEER_ISN, peer_window=8000)
    await bench.load_template(0, 0, message(120, 5))
    for _ in range(2):
        await bench.run_order(0, 0)
    s = bench.model.sessions[0]
    una = s.snd_una

    # Close the window and repeat the ACK
    bench.peers[0].window = 0
    await bench.peer_send(0, m.ACK, ack=una, check=False, note="window 0")
    await bench.settle()
    outcome = await duplicates(bench, 0, una, 3, 0, "duplicate into a zero window")
    frames = bench.new_frames()
    dut._log.info("third duplicate ACK into a zero window: model %s, %d frames", outcome.fast_retransmit,
                  len(frames))
    if outcome.fast_retransmit != "nothing":
        raise BenchError(f"the model takes {outcome.fast_retransmit} at a third duplicate ACK into a zero window")
    if frames:
        raise BenchError(f"a fast retransmit into a zero window sent {len(frames)} frame(s)")
    await bench.check_counters(0, "after three duplicate ACKs into a zero window")

    # Leave only the FIN outstanding
    bench.peers[0].window = 8000
    await bench.peer_send(0, m.ACK, note="ACK of everything")
    await bench.close(0)
    una = s.snd_una
    outcome = await duplicates(bench, 0, una, 3, 8000, "duplicate of the FIN")
    if outcome.fast_retransmit != "fin":
        raise BenchError(f"the model takes {outcome.fast_retransmit} at a third duplicate ACK of a lone FIN")
    await bench.wait_until(lambda: len(bench.tx.passed()) > bench.frame_cursor, 3000, "the FIN sent again")
    bench.compare_frames(bench.new_frames(), [bench.model.fin_frame(0)])
    dut._log.info("lone FIN sent again at the third duplicate ACK")
    await bench.check_counters(0, "after the fast retransmit of the FIN")
    bench.finish("fast_retransmit_counts_what_is_resent")


@cocotb.test()
async def test_counters_consecutive_and_clear(dut):
    """Refusals and segments of one session land in consecutive cycles; a clear in the middle loses none."""
    bench = await started(dut, 64, raw_axil=True)
    peer, _ = await bench.open_session(0, isn=ISN, peer_isn=PEER_ISN, peer_window=8000)
    bench.fifo_room = True
    s = bench.model.sessions[0]
    await bench.write_checked(m.DESC_BASE + 8 * 3, m.descriptor_word(0))

    async def burst(triggers, segments, clear_at=None):
        """Refused triggers back to back and segments every 16 cycles; returns handshake and end cycles."""
        start = bench.cycle + 20
        sent = []
        for index in range(segments):
            frame = bench.peer_frame(0, m.ACK | m.PSH, payload=message(8, index))
            outcome = bench.model.receive(frame, fifo_free=m.RX_FIFO_BYTES)
            peer.seq = m.seq_add(peer.seq, 8)
            bench.send_at(start + 17 * index, frame)
            sent.append(outcome)
        refusals = [bench.trigger(0, 3) for _ in range(triggers)]
        clear = None
        if clear_at is not None:
            await bench.cycles(clear_at)
            clear = bench.raw_request("write", m.COUNTER_BASE + 4 * m.ORDERS_REFUSED, 0, start=bench.cycle)
            second = bench.raw_request("write", m.COUNTER_BASE + 4 * m.SEGMENTS_RECEIVED, 0, start=bench.cycle)
            await second["event"].wait()
            clear["second"] = second
        await bench.wait_until(lambda: all(t.cycle >= 0 for t in refusals), 2000, "every trigger")
        await bench.settle()
        # ACK requests of one session merge, so only the last acknowledgment is known.
        frames = [m.parse_frame(f.data) for f in bench.new_frames()]
        if segments and (not frames or frames[-1].ack != s.rcv_nxt or any(f.flags != m.ACK for f in frames)):
            raise BenchError(f"{segments} segments drew {[(f.flags, f.ack) for f in frames]},"
                             f" expected ACKs ending at 0x{s.rcv_nxt:08x}")
        packets = [p.data for p in bench.new_host_packets()]
        if packets != [o.delivered for o in sent]:
            raise BenchError(f"host got {[len(p) for p in packets]} bytes per packet, expected {segments} of 8")
        expected = [(m.REFUSED_TEMPLATE, 0, s.snd_nxt, 0)] * triggers
        got = [r.key() for r in bench.new_results()]
        if got != expected:
            raise BenchError(f"burst results {got[:4]}..., expected {triggers} times {expected[:1]}")
        bench.model.count_results(expected)
        ends = [f.end_cycle for f in bench.rx.sent[-segments:]]
        return [t.cycle for t in refusals], ends, clear

    handshakes, ends, _ = await burst(30, 6)
    dut._log.info("burst of 30 refusals (cycles %d to %d) and 6 segments (ends %s)", handshakes[0],
                  handshakes[-1], ends)
    await bench.check_counters(0, "after the first burst")

    # Clear two counters mid-burst
    handshakes, ends, clear = await burst(30, 6, clear_at=50)
    second = clear["second"]
    dut._log.info("clear of ORDERS_REFUSED: AW %d, B %d; of SEGMENTS_RECEIVED: AW %d, B %d",
                  clear["aw_cycle"], clear["b_cycle"], second["aw_cycle"], second["b_cycle"])
    faults = []
    for counter, op, stamps, lag in ((m.ORDERS_REFUSED, clear, handshakes, 20),
                                     (m.SEGMENTS_RECEIVED, second, ends, 40)):
        value = (await bench.read(m.COUNTER_BASE + 4 * counter))[1]
        low = sum(1 for c in stamps if c > op["b_cycle"])
        high = sum(1 for c in stamps if c >= op["aw_cycle"] - lag)
        dut._log.info("%s after the clear: %d, allowed %d to %d", m.COUNTER_NAMES[counter], value, low, high)
        if not low <= value <= high:
            faults.append(f"{m.COUNTER_NAMES[counter]} {value} after a clear, expected {low} to {high}")
        bench.model.counters[(0, counter)] = value

    # Count again after the clear
    await burst(12, 4)
    await bench.check_counters(0, "after a burst that follows the clear")
    if faults:
        raise BenchError("; ".join(faults))
    bench.finish("counters_consecutive")


async def expect_irq_after(bench, op, expected, what):
    """Check irq follows a register write within 3 cycles of its response."""
    await bench.cycles(5)
    level = bench.irq_log[op["b_cycle"] + 3]
    if level != expected:
        raise BenchError(f"irq {level} three cycles after {what} (B in cycle {op['b_cycle']}), expected {expected}")
    bench.log.info("cycle %d: irq %d within 3 cycles of %s", op["b_cycle"] + 3, level, what)


async def write_timed(bench, addr, value):
    bench.model.write(addr, value)
    op = bench.raw_request("write", addr, value, start=bench.cycle)
    await op["event"].wait()
    return op


@cocotb.test()
async def test_interrupt(dut):
    """irq raised by enabled error and event bits, masked by the enables and cleared by writing 1."""
    bench = await started(dut, 65, raw_axil=True)
    await bench.check_status(what="after clearing")
    session = 33 if bench.build.sessions == 64 else 3

    # Raise error bit 5
    bench.strobes[bench.cycle + 3] = {"field": (60, 1)}
    bench.model.drop_field()
    await bench.cycles(10)
    await bench.check_status(what="strategy drop, not enabled")
    for value, what in ((m.ERROR_STRATEGY_DROP, "enable"), (0, "mask"), (m.ERROR_MASK, "enable all")):
        op = await write_timed(bench, m.REG_ERROR_ENABLE, value)
        await expect_irq_after(bench, op, bench.model.irq(), f"ERROR_ENABLE {value:#x} ({what})")
    await bench.check_status(what="error enabled")
    op = await write_timed(bench, m.REG_ERROR_STATUS, 0)
    await expect_irq_after(bench, op, 1, "a write of 0 to ERROR_STATUS")
    op = await write_timed(bench, m.REG_ERROR_STATUS, m.ERROR_STRATEGY_DROP)
    await expect_irq_after(bench, op, 0, "clearing bit 5")
    await bench.check_status(what="error cleared")

    # Raise a handshake event
    peer, _ = await bench.open_session(session, isn=ISN, peer_isn=PEER_ISN, peer_window=8000)
    await bench.check_status((session,), "ESTABLISHED, not enabled")
    op = await write_timed(bench, m.REG_EVENT_ENABLE, m.EVENT_ESTABLISHED)
    await expect_irq_after(bench, op, 1, "EVENT_ENABLE")
    await bench.check_status((session,), "ESTABLISHED enabled")
    op = await write_timed(bench, m.SESSION_BASE + 64 * session + m.SESSION_EVENTS, m.EVENT_CLOSED)
    await expect_irq_after(bench, op, 1, "clearing an event bit that is not set")
    op = await write_timed(bench, m.SESSION_BASE + 64 * session + m.SESSION_EVENTS, m.EVENT_ESTABLISHED)
    await expect_irq_after(bench, op, 0, "clearing the event")

    # Reset from the peer
    await bench.write_checked(m.REG_EVENT_ENABLE, m.EVENT_MASK)
    await bench.peer_send(session, m.RST | m.ACK, note="RST")
    await bench.check_status((session,), "RST enabled everywhere")
    op = await write_timed(bench, m.REG_ERROR_STATUS, m.ERROR_MASK)
    await expect_irq_after(bench, op, 1, "clearing the errors while events stay")
    await bench.check_status((session,), "events only")
    op = await write_timed(bench, m.REG_EVENT_ENABLE, m.EVENT_GIVE_UP)
    await expect_irq_after(bench, op, 0, "masking the events")
    await bench.check_status((session,), "events masked")

    # Force an abort for bit 4
    await bench.write_checked(m.REG_ERROR_ENABLE, m.ERROR_FORCED_ABORT)
    await bench.open_session(0, isn=ISN + 0x100, peer_isn=PEER_ISN, peer_window=8000)
    await bench.load_template(0, 0, message(64, 9))
    await bench.run_unfinished_order(0, 0, "undecided")
    await bench.check_status((0, session), "forced abort")
    bench.finish("interrupt")


# Bound on a counter read or clear from its address handshake to its response, in cycles, as the
# specification gives it for both builds
COUNTER_ACCESS_BOUND = 63
LOAD_TIMERS = {"rto_min": 50, "rto_initial": 50, "rto_max": 50, "retry_limit": 255}
READ_COUNTERS = (m.ORDERS_LAUNCHED, m.ORDERS_REFUSED, m.SEGMENTS_RECEIVED, m.SEGMENTS_RETRANSMITTED,
                 m.RTO_TIMEOUTS)


def counter_address(session, counter):
    return m.COUNTER_BASE + 64 * session + 4 * counter


def rx_session(env, frame):
    """Session of a frame the peer sent into the engine, or None."""
    seg = m.parse_frame(frame.data)
    for index, info in env.sessions.items():
        if seg is not None and seg.dport == info.local_port and seg.sport == info.remote_port:
            return index
    return None


def counter_events(env, cleared):
    """Cycles at which each checked counter takes its events, by (session, counter).

    Results count in their m_result_valid cycle and received segments 11 cycles after their last beat.
    """
    events = {}
    for result in env.results:
        if result.cycle <= cleared:
            continue
        if result.code in REFUSALS:
            events.setdefault((result.session, m.ORDERS_REFUSED), []).append(result.cycle)
        elif result.code in (m.COMMITTED, m.ABORTED):
            events.setdefault((result.session, m.ORDERS_LAUNCHED), []).append(result.cycle)
    for frame in env.rx.sent:
        session = rx_session(env, frame)
        if session is not None and frame.end_cycle + 11 > cleared:
            events.setdefault((session, m.SEGMENTS_RECEIVED), []).append(frame.end_cycle + 11)
    return events


async def read_counters(env, sessions, running, clears):
    """Read counters of every session back to back, with a clear of DUP_ACKS after every seventh read."""
    index = 0
    while running():
        session = sessions[index % len(sessions)]
        counter = READ_COUNTERS[(index // len(sessions)) % len(READ_COUNTERS)]
        await env.read(counter_address(session, counter))
        if index % 7 == 6:
            await env.write(counter_address(session, m.DUP_ACKS), 0)
            clears.append(counter_address(session, m.DUP_ACKS))
        index += 1


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_counter_read_under_load(dut):
    """Counter reads and clears while every session takes an RTO in the same microsecond, orders and
    refusals run at the trigger rate, the peer sends a segment every 16 cycles and go-backs fill the
    line; every read must return the count of its events and be answered within the bound."""
    env = TopEnv(dut, seed=67)
    env.fast_forward = True
    await env.start()
    # The smallest cap splits every go-back into 6-byte segments, the most frames per byte
    await env.configure(bg_cap=64)
    await env.configure_timers(**LOAD_TIMERS)
    sessions = list(range(env.build.sessions))
    for session in sessions:
        await env.open_session(session)
        await env.write_template(session, 0, message(16, session))
    # A descriptor of length 0 never becomes valid, so triggers on it are refused with that length
    await env.write_descriptor(0, 1, 0, wait=False)
    # Nothing the peer sends is lost, so it never needs its own retransmission
    env.peer.rto_cycles = 1 << 30
    env.log(f"{len(sessions)} sessions open at cycle {env.cycle}, template 1 of session 0 invalid")

    # Clear the checked counters once the line is quiet
    await env.sleep(3000)
    for session in sessions:
        for counter in READ_COUNTERS:
            await env.write(counter_address(session, counter), 0)
    await env.sleep(20)
    cleared = env.cycle
    env.log(f"counters cleared by cycle {cleared}")

    # Commit one order per session with the tick slowed to 2,578 cycles per us, so that every RTO
    # falls due within a microsecond or two, then restore the tick
    env.peer.to_peer.loss = 1.0
    await env.configure_timers(tick_increment=8)
    first = [env.order(session, 0, decision_cycle=0) for session in sessions]
    await env.wait_until(lambda: all(o.final is not None for o in first), 20000, "one order per session", step=16)
    await env.configure_timers(tick_increment=64)
    armed = [o.frame.end_cycle for o in first]
    env.log(f"{len(first)} orders ended between cycles {min(armed)} and {max(armed)}, RTOs of 50 us running")

    # Start the load 2 us before the first expiry and keep it through two rounds of expiries
    earliest, _ = env.tick.window(50)
    await env.wait_until(lambda: env.cycle >= min(armed) + earliest - env.tick.cycles(2), 40000, "the load",
                         step=16)
    log = env.record_axil()
    loading = [True]
    env.rx.gap_min = env.rx.gap_max = 1
    turn = [0]

    def feed(cycle):
        """Keep a peer segment waiting, so that one starts every 16 cycles: duplicate ACKs, and every
        eighth an out-of-order segment, which is dropped; RCV.NXT never moves, so orders keep their ACK."""
        if not loading[0] or env.rx.queue or env.peer.outbox:
            return
        session = sessions[turn[0] % len(sessions)]
        conn = env.peer.connection(env.sessions[session].remote_port)
        if turn[0] % 8 == 7:
            frame = env.peer.frame(conn, m.ACK | m.PSH, seq=m.seq_add(conn.snd_nxt, 1000),
                                   payload=message(4, turn[0]))
            env.peer.outbox.append((cycle, frame))
        else:
            env.peer.send_raw(conn, m.ACK, cycle=cycle)
        turn[0] += 1

    env.monitors.append(feed)
    clears = []
    reader = cocotb.start_soon(read_counters(env, sessions, lambda: loading[0], clears))
    load_orders = []
    start = env.cycle
    turns = 0
    while env.cycle < start + env.tick.cycles(60):
        # A trigger holds background frames until its check, so every other burst of one committed
        # order and 39 refusals waits 60 cycles first and lets go-back segments onto the line
        for index in range(40):
            if index:
                load_orders.append(env.order(0, 1))
            else:
                load_orders.append(env.order(sessions[turns % len(sessions)], 0, decision_cycle=0,
                                             delay=60 * (turns % 2)))
        turns += 1
        await env.wait_until(lambda: env.strategy.idle(), 20000, "the load", step=16)
    loading[0] = False
    await reader
    env.monitors.remove(feed)
    env.rx.gap_min = env.rx.gap_max = 5
    ended = env.cycle
    resent = sum(len([f for f in env.engine_segments(session, ("retransmit",), start) if f.cycle < ended])
                 for session in sessions)
    refused = sum(1 for o in load_orders if o.refused)
    env.log(f"load from cycle {start} to {ended}: {len(load_orders)} triggers ({refused} refused),"
            f" {turn[0]} peer segments, {resent} resent segments, {len(log.reads)} counter reads,"
            f" {len(clears)} clears")

    # Let the data through and wait until the peer holds every committed byte
    env.peer.to_peer.loss = 0.0
    faults = env.check_orders()

    def all_delivered():
        for session in sessions:
            conn = env.peer.connection(env.sessions[session].remote_port)
            if conn.rcv_off < len(env.sessions[session].committed):
                return False
        return True

    await env.wait_until(all_delivered, env.tick.cycles(400), "every committed byte at the peer", step=256)
    await env.sleep(env.tick.cycles(300))

    # Check that every read under load returns the events up to 1 cycle after its AR handshake and none
    # after its R handshake
    events = counter_events(env, cleared)
    checked = 0
    for read in log.reads:
        session, counter = divmod((read.address - m.COUNTER_BASE) // 4, 16)
        if (session, counter) not in [(s, c) for s in sessions for c in (m.ORDERS_LAUNCHED, m.ORDERS_REFUSED,
                                                                        m.SEGMENTS_RECEIVED)]:
            continue
        stamps = events.get((session, counter), [])
        low = sum(1 for c in stamps if c <= read.start + 1)
        high = sum(1 for c in stamps if c <= read.end)
        checked += 1
        if not low <= read.data <= high:
            faults.append(f"session {session} {m.COUNTER_NAMES[counter]} read {read.data} (AR cycle {read.start},"
                          f" R cycle {read.end}), expected {low} to {high}")

    # Compare the counts at the end on a quiet engine
    for session in sessions:
        info = env.sessions[session]
        for counter in (m.ORDERS_LAUNCHED, m.ORDERS_REFUSED, m.SEGMENTS_RECEIVED):
            expected = len(events.get((session, counter), []))
            value = await env.read(counter_address(session, counter))
            if value != expected:
                faults.append(f"session {session} {m.COUNTER_NAMES[counter]} {value} at the end, expected {expected}")
        seen = len(env.engine_segments(session, ("retransmit",)))
        value = await env.read(counter_address(session, m.SEGMENTS_RETRANSMITTED))
        if value != seen:
            faults.append(f"session {session} SEGMENTS_RETRANSMITTED {value} at the end, {seen} resent frames seen")
        faults += env.check_stream(session, sm.max_payload(info.mss, 1518))

    # Measure reads and clears from the address handshake to the response
    reads = [r for r in log.reads if m.COUNTER_BASE <= r.address < m.COUNTER_BASE + 0x1000]
    writes = [w for w in log.writes if m.COUNTER_BASE <= w.address < m.COUNTER_BASE + 0x1000]
    worst_read = max(reads, key=lambda r: r.latency)
    worst_clear = max(writes, key=lambda w: w.latency)
    mean = sum(r.latency for r in reads) / len(reads)
    env.log(f"{checked} counter reads checked against their events")
    env.log(f"counter read latency over {len(reads)} reads: worst {worst_read.latency} cycles (AR cycle"
            f" {worst_read.start}), mean {mean:.1f}; clear latency over {len(writes)} clears: worst"
            f" {worst_clear.latency} cycles (AW cycle {worst_clear.start})")
    for access, what in ((worst_read, "read"), (worst_clear, "clear")):
        if access.latency > COUNTER_ACCESS_BOUND:
            faults.append(f"counter {what} at {access.address:#08x} took {access.latency} cycles from cycle"
                          f" {access.start}, the specification allows {COUNTER_ACCESS_BOUND}")
    if not checked or not resent:
        faults.append(f"{checked} reads checked and {resent} resent segments, the load did not run")
    env.finish("counter_read_under_load", extra=faults, allowed=LOSS_WARNINGS)


# Top-level environment

def random_message(rng, length):
    return bytes(rng.randrange(256) for _ in range(length))


async def top_setup(dut, seed, timers):
    """Start the top-level environment with fast-forward on and set the timers."""
    env = TopEnv(dut, seed=seed)
    env.fast_forward = True
    await env.start()
    await env.configure()
    await env.configure_timers(**timers)
    env.log(f"setup done at cycle {env.cycle}, timers {timers}")
    return env


async def wait_orders(env, orders, timeout=200000):
    await env.wait_until(lambda: all(o.final is not None for o in orders), timeout, "orders to finish", step=16)


# Counters against the model

COUNTER_ABORTED = 4 * m.ORDERS_ABORTED
COUNTER_FAST = 4 * m.FAST_RETRANSMITS

# Cycles from a third duplicate ACK to its count, with the resend's build
FAST_COUNT_CYCLES = 2000

# Cycles from a result on the port to its count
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

    # Link faults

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

    # Counter model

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

        # Wait for the second go-back
        second = await env.wait_segment(session, ("retransmit",), span.end + 1, env.tick.cycles(250),
                                        "the second go-back")
        await self.quiet(session)
        resent = env.engine_segments(session, ("retransmit",), second.cycle)
        self.spans[session].append(sm.GoBackSpan(second.cycle, resent[-1].cycle))
        env.log(f"session {session}: go-back episode at {hole:08x} over")

    async def race(self, session, template, stall=400, open_cycles=900):
        """Read ORDERS_ABORTED between an aborted order's result and a force-aborted order's decision."""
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
        # Read while the second order is open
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


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def counters_against_model(dut):
    """Every read of FAST_RETRANSMITS and ORDERS_ABORTED in a random run with losses and races matches the model."""
    rng = random.Random(102)
    timers = {"rto_min": 50, "rto_initial": 50, "rto_max": 200, "retry_limit": 30}
    env = await top_setup(dut, 102, timers)
    for session, mss in ((0, 1460), (1, 1460), (2, 64), (3, 1460)):
        await env.open_session(session, mss=mss)
        await env.clear_counters(session, (COUNTER_ABORTED, COUNTER_FAST))
    await env.write_template(0, 0, random_message(rng, 120))
    await env.write_template(1, 1, random_message(rng, 200))
    await env.write_template(2, 0, random_message(rng, 64))
    await env.write_template(3, 0, random_message(rng, 100))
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

    # Read every counter and check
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
