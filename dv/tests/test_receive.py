# Receive path tests

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))

import ctrl_bench  # noqa: E402
from ctrl_bench import CtrlBench  # noqa: E402
from rx_bench import DAMAGES, Bench, BenchError, Peer, damage_frame, frame_text, m  # noqa: E402
from tb import sender_model as sm  # noqa: E402

ISN = 1000
PEER_ISN = 5000

# ISNs 2 KiB below the wrap
WRAP_ISN = 0xFFFFF800
WRAP_PEER_ISN = 0x01000000

ACK_BEATS = 14


async def established(dut, seed=1, host_ready=1.0, **options):
    bench = Bench(dut, seed=seed, host_ready=host_ready)
    await bench.start()
    await bench.configure()
    options = {"isn": ISN, "peer_isn": PEER_ISN, **options}
    peer, _ = await bench.open_session(0, **options)
    return bench, peer


async def started(dut, seed, **kwargs):
    bench = CtrlBench(dut, seed=seed, **kwargs)
    await bench.start()
    await bench.prepare()
    return bench


def message(length, salt=0):
    return bytes((i * 7 + salt) & 0xFF for i in range(length))


@cocotb.test()
async def test_receive_in_order(dut):
    """In-order segments of several sizes reach the host with tdest and draw one delayed ACK."""
    bench, peer = await established(dut, seed=11, host_ready=0.6)
    await bench.configure(delack_time=m.DELACK_TIME_RESET)
    arrivals = []
    for length in (1, 2, 3, 4, 5, 63, 100, 1460):
        data = message(length, length)
        outcome = await bench.peer_send(0, m.ACK | m.PSH, payload=data, note=f"in order {length}")
        if outcome.ack or not outcome.ack_delayed:
            raise BenchError(f"model answers {length} in-order bytes with ack {outcome.ack}")
        arrivals.append(bench.rx.sent[-1].end_cycle)
        peer.seq = m.seq_add(peer.seq, length)
        dut._log.info("delivered %d bytes in order, ACK delayed", length)
    await bench.check_session(0)

    # Wait for the delayed ACK
    tick = sm.Tick()
    await bench.wait_until(lambda: len(bench.tx.passed()) > bench.frame_cursor,
                           tick.cycles(m.DELACK_TIME_RESET + 10), "the delayed ACK")
    frame = bench.new_frames()[0]
    bench.compare_frames([frame], [bench.model.ack_frame(0)])
    earliest = arrivals[0] + tick.cycles(m.DELACK_TIME_RESET - 1)
    latest = arrivals[-1] + tick.cycles(m.DELACK_TIME_RESET + 3) + 300
    dut._log.info("delayed ACK in cycle %d, %d cycles after the first segment", frame.start_cycle,
                  frame.start_cycle - arrivals[0])
    if not earliest <= frame.start_cycle <= latest:
        raise BenchError(f"delayed ACK in cycle {frame.start_cycle}, expected {earliest} to {latest}")
    await bench.settle()
    bench.check_outcome(0, m.RxOutcome())
    bench.finish()


@cocotb.test()
async def test_receive_overlap_duplicate_out_of_order(dut):
    """Overlapping segments are trimmed; old, duplicate and out-of-order ones draw only an ACK."""
    bench, peer = await established(dut, seed=12)
    stream = message(400, 3)
    base = peer.seq

    await bench.peer_send(0, m.ACK, seq=base, payload=stream[0:100], note="first")
    await bench.peer_send(0, m.ACK, seq=m.seq_add(base, 60), payload=stream[60:150], note="overlap")
    await bench.peer_send(0, m.ACK, seq=m.seq_add(base, 60), payload=stream[60:150], note="duplicate")
    await bench.peer_send(0, m.ACK, seq=m.seq_add(base, 10), payload=stream[10:20], note="old")
    await bench.peer_send(0, m.ACK, seq=m.seq_add(base, 200), payload=stream[200:300], note="ahead")
    await bench.peer_send(0, m.ACK, seq=m.seq_add(base, 150), payload=stream[150:200], note="gap fill")
    await bench.peer_send(0, m.ACK, seq=m.seq_add(base, 150), payload=stream[150:300], note="resend")
    await bench.peer_send(0, m.ACK, seq=m.seq_add(base, 299), payload=stream[299:301], note="one new byte")
    if bench.model.sessions[0].rcv_nxt != m.seq_add(base, 301):
        raise BenchError("model lost track of RCV.NXT")
    await bench.check_session(0, (m.SESSION_RCV_NXT, m.SESSION_STATE))
    bench.finish()


@cocotb.test()
async def test_receive_corrupted(dut):
    """A broken segment at RCV.NXT is dropped without effect, for every validation reason."""
    bench, peer = await established(dut, seed=13)
    for index, kind in enumerate(DAMAGES):
        payload = message(20 + index, index)
        frame, tuser = damage_frame(bench, kind, payload)
        outcome = await bench.peer_send(0, 0, frame=frame, tuser=tuser, note=kind)
        if not outcome.drop:
            raise BenchError(f"model accepted the {kind} frame")
        await bench.check_session(0, (m.SESSION_RCV_NXT,))
        dut._log.info("%s: dropped with no delivery and no ACK", kind)

    # Send a good segment
    await bench.peer_send(0, m.ACK | m.PSH, payload=b"good", note="good")
    peer.seq = m.seq_add(peer.seq, 4)
    await bench.check_session(0)
    bench.finish()


@cocotb.test()
async def test_receive_padding_and_tdest(dut):
    """Ethernet padding is ignored and segments of two sessions arrive in order with their tdest."""
    bench, peer = await established(dut, seed=14, host_ready=0.3)
    last = bench.build.sessions - 1
    other, _ = await bench.open_session(last, isn=0x7FFFFFF0, peer_isn=0xFFFFFFF0)

    # Send a padded segment
    frame = bench.peer_frame(0, m.ACK, payload=b"xy") + bytes(6)
    await bench.peer_send(0, 0, frame=frame, note="padded")
    peer.seq = m.seq_add(peer.seq, 2)

    # Interleave both sessions
    expected = []
    for i in range(6):
        for session, p in ((0, peer), (last, other)):
            data = message(30 + 17 * i, session + i)
            frame = bench.peer_frame(session, m.ACK, payload=data)
            outcome = await bench.peer_send(session, 0, frame=frame, check=False, note="burst")
            p.seq = m.seq_add(p.seq, len(data))
            expected.append((session, outcome.delivered))
    await bench.settle()
    packets = bench.new_host_packets()
    got = [(p.dest, p.data) for p in packets]
    if got != expected:
        raise BenchError(f"host packets {[(d, len(x)) for d, x in got]}, expected "
                         f"{[(d, len(x)) for d, x in expected]}")
    acks = [m.parse_frame(f.data) for f in bench.new_frames()]
    if not acks or any(a is None or a.flags != m.ACK for a in acks):
        raise BenchError("burst drew no ACK or a frame that is not an ACK")
    final = {0: bench.model.sessions[0].rcv_nxt, last: bench.model.sessions[last].rcv_nxt}
    for a in acks[-2:]:
        dut._log.info("ACK to port %d acknowledges 0x%08x", a.dport, a.ack)
    await bench.check_session(0)
    await bench.check_session(last)
    if not any(a.ack == final[0] for a in acks) or not any(a.ack == final[last] for a in acks):
        raise BenchError("no ACK carries the final RCV.NXT of each session")
    bench.finish()


@cocotb.test()
async def test_receive_fifo_full(dut):
    """With the host stalled, a segment that does not fit loses its payload but its window is taken."""
    bench, peer = await established(dut, seed=15, peer_window=6000)
    await bench.load_template(0, 0, message(100, 7))
    await bench.run_order(0, 0)
    bench.host_stall = True
    for i in range(3):
        await bench.peer_send(0, m.ACK, ack=bench.model.sessions[0].snd_una, payload=message(1200, i),
                              note=f"fill {i}")
        peer.seq = m.seq_add(peer.seq, 1200)
    await bench.check_session(0)

    # Overflow with an ACK
    lost = message(1200, 9)
    outcome = await bench.peer_send(0, m.ACK, payload=lost, window=3000, check=False, note="overflow")
    if bench.model.sessions[0].snd_una != bench.model.sessions[0].snd_nxt:
        raise BenchError("model did not take the ACK of the overflow segment")
    if not outcome.payload_lost:
        raise BenchError("model expected the overflow segment to fit")
    await bench.settle()
    frames = bench.new_frames()
    if frames:
        dut._log.info("overflow segment drew %d frame(s); ACK numbers %s", len(frames),
                      [hex(m.parse_frame(f.data).ack) for f in frames])
        for f in frames:
            seg = m.parse_frame(f.data)
            if seg.ack != bench.model.sessions[0].rcv_nxt:
                raise BenchError(f"frame acknowledges lost payload: ack 0x{seg.ack:08x}")
    await bench.check_session(0, (m.SESSION_RCV_NXT, m.SESSION_SND_UNA, m.SESSION_SND_WND,
                                  m.SESSION_CREDIT))
    dut._log.info("overflow: RCV.NXT held, the order acknowledged and window 3000 taken")

    # Release the host
    bench.host_stall = False
    await bench.settle()
    packets = bench.new_host_packets()
    if [p.data for p in packets] != [message(1200, i) for i in range(3)]:
        raise BenchError(f"host got {[len(p.data) for p in packets]} after the stall")

    # Resend the lost segment
    await bench.peer_send(0, m.ACK, payload=lost, window=3000, note="resend")
    peer.seq = m.seq_add(peer.seq, 1200)
    await bench.check_session(0)
    bench.finish()


@cocotb.test()
async def test_window_shrink_refuses_trigger(dut):
    """A zero window leaves no credit, and a trigger is refused for credit until it opens."""
    bench, peer = await established(dut, seed=16, isn=999, peer_window=1000)
    s = bench.model.sessions[0]
    await bench.load_template(0, 0, message(64, 1))

    # Shrink the window to zero
    await bench.peer_send(0, m.ACK, window=0, note="window 0")
    await bench.check_session(0)
    bench.trigger(0, 0)
    results = await bench.wait_results(1)
    code, seq, length = bench.model.launch_check(0, 0)
    if code != m.REFUSED_CREDIT or [r.key() for r in results] != [(code, 0, seq, length)]:
        raise BenchError(f"results {[r.key() for r in results]}, expected {(code, 0, seq, length)}")
    dut._log.info("trigger refused for credit at SND.NXT 0x%08x", seq)

    # Race an order with window 0
    await bench.peer_send(0, m.ACK, window=1000, note="window 1000")
    code, order = bench.model.accept_order(0, 0)
    if code is not None:
        raise BenchError(f"model refused the order with {code}")
    bench.trigger(0, 0, decisions={12: "commit"})
    zero = bench.peer_frame(0, m.ACK, window=0)
    await bench.wait_until(lambda: bench.trigger_active is None and not bench.triggers, 100, "trigger")
    zero_frame = bench.rx.send(zero, gap=0)
    order.decide(True)
    results = await bench.wait_results(1, timeout=400)
    outcome = bench.model.receive(zero)
    bench.model.order_end(order)
    await bench.settle()
    if [r.key() for r in results] != order.results():
        raise BenchError(f"results {[r.key() for r in results]}, expected {order.results()}")
    frames = bench.new_frames()
    if not frames or frames[0].data != order.frame():
        raise BenchError("order frame differs from the model")
    dut._log.info("zero window ACK ended in cycle %d, order frame from %d to %d", zero_frame.end_cycle,
                  frames[0].start_cycle, frames[0].end_cycle)
    if not frames[0].start_cycle < zero_frame.end_cycle < frames[0].end_cycle:
        raise BenchError("the zero window ACK did not arrive while the order streamed")
    if outcome.ack:
        raise BenchError("model drew an ACK for a pure window update")
    await bench.check_session(0)
    credit = await bench.session_register(0, m.SESSION_CREDIT)
    dut._log.info("after the order: SND.NXT 0x%08x credit %d", s.snd_nxt, credit)
    bench.trigger(0, 0)
    results = await bench.wait_results(1)
    if results[0].code != m.REFUSED_CREDIT:
        raise BenchError(f"trigger into a zero window gave result {results[0].code}")
    bench.finish()


@cocotb.test()
async def test_rst_rules(dut):
    """RST out of window is dropped, in window draws a challenge ACK, at RCV.NXT closes."""
    bench, peer = await established(dut, seed=17)
    rcv = bench.model.sessions[0].rcv_nxt
    await bench.peer_send(0, m.RST, seq=m.seq_add(rcv, 0x40000000), ack=0, note="rst far")
    await bench.peer_send(0, m.RST, seq=m.seq_add(rcv, -1), ack=0, note="rst below")
    await bench.peer_send(0, m.RST, seq=m.seq_add(rcv, 100), ack=0, note="rst in window")
    await bench.check_session(0, (m.SESSION_STATE,))
    await bench.peer_send(0, m.SYN | m.ACK, note="syn in established")
    await bench.peer_send(0, m.ACK, ack=m.seq_add(bench.model.sessions[0].snd_nxt, 500),
                          payload=b"ahead", note="ack above snd.nxt")
    await bench.peer_send(0, 0, payload=b"noack", note="no ack flag")
    await bench.check_session(0)
    await bench.peer_send(0, m.RST, seq=rcv, ack=0, note="rst at rcv.nxt")
    await bench.check_session(0, (m.SESSION_STATE,))
    await bench.peer_send(0, m.ACK, payload=b"late", note="after close")
    bench.finish()


@cocotb.test()
async def test_syn_sent_old_connection(dut):
    """A SYN-ACK for an old connection draws an RST at its SEG.ACK and the session stays in SYN_SENT."""
    bench = Bench(dut, seed=18)
    await bench.start()
    await bench.configure()
    peer = await bench.start_open(0, isn=0x10000000)
    await bench.expect_frame(bench.model.syn_frame(0), "SYN")
    stale_ack = 0x8BADF00D
    await bench.peer_send(0, m.SYN | m.ACK, seq=0x22222222, ack=stale_ack,
                          options=m.options_syn(1460, 2), note="stale syn-ack")
    await bench.check_session(0, (m.SESSION_STATE, m.SESSION_SND_UNA, m.SESSION_SND_NXT))
    await bench.peer_send(0, m.ACK, seq=0x22222223, ack=stale_ack + 1, note="stale ack")
    await bench.peer_send(0, m.RST | m.ACK, seq=0x22222223, ack=stale_ack, note="rst wrong ack")
    await bench.peer_send(0, m.RST, seq=0x22222223, ack=0, note="rst without ack")
    await bench.peer_send(0, m.ACK | m.PSH, seq=0x22222223, ack=0x10000001, payload=b"no syn",
                          note="ack without syn")
    await bench.check_session(0, (m.SESSION_STATE,))

    # Finish the handshake
    await bench.peer_send(0, m.SYN | m.ACK, seq=0x33333333, ack=0x10000001, window=4000,
                          options=m.options_syn(900, 3), note="good syn-ack")
    peer.seq = 0x33333334
    await bench.check_session(0)
    bench.finish()


@cocotb.test()
async def test_syn_sent_rst_closes(dut):
    """In SYN_SENT an RST whose ACK acknowledges the SYN closes the session."""
    bench = Bench(dut, seed=19)
    await bench.start()
    await bench.configure()
    await bench.start_open(0, isn=0xFFFFFFFF)
    await bench.expect_frame(bench.model.syn_frame(0), "SYN")
    await bench.peer_send(0, m.RST | m.ACK, seq=7, ack=0, note="rst acking the syn")
    await bench.check_session(0, (m.SESSION_STATE,))
    bench.finish()


@cocotb.test()
async def test_fin_receipt(dut):
    """A FIN at RCV.NXT moves the session to CLOSE_WAIT and is acknowledged."""
    bench, peer = await established(dut, seed=20, peer_scale=2, scale=1, window=100000)
    await bench.load_template(0, 4, message(40, 3))
    await bench.peer_send(0, m.ACK | m.FIN, payload=b"last words", note="data and fin")
    await bench.check_session(0)

    # Send orders in CLOSE_WAIT
    code, _ = await bench.run_order(0, 4)
    if code is not None:
        raise BenchError(f"order in CLOSE_WAIT refused with code {code}")
    await bench.check_session(0)
    await bench.peer_send(0, m.ACK | m.FIN, seq=peer.seq, payload=b"last words", note="fin again")
    await bench.check_session(0)
    bench.finish()


@cocotb.test()
async def test_fin_out_of_order(dut):
    """A FIN beyond RCV.NXT is not taken until the data before it arrives."""
    bench, peer = await established(dut, seed=21)
    base = peer.seq
    await bench.peer_send(0, m.ACK | m.FIN, seq=m.seq_add(base, 5), payload=b"tail", note="fin early")
    await bench.check_session(0, (m.SESSION_STATE, m.SESSION_RCV_NXT))
    await bench.peer_send(0, m.ACK, seq=base, payload=b"head!", note="head")
    await bench.peer_send(0, m.ACK | m.FIN, seq=m.seq_add(base, 5), payload=b"tail", note="fin")
    await bench.check_session(0)
    bench.finish()


@cocotb.test()
async def test_receive_tcp_options_and_wrap(dut):
    """Data segments with TCP options deliver the bytes after them, across a RCV.NXT wrap."""
    bench, peer = await established(dut, seed=22, peer_isn=0xFFFFFF80 - 1)
    timestamps = bytes([1, 1, 8, 10]) + bytes(range(8))
    stream = message(600, 11)
    sent = 0
    for length, options in ((60, timestamps), (3, b""), (70, timestamps), (5, bytes([1, 1, 1, 0])),
                            (200, timestamps + bytes(8)), (262, b"")):
        await bench.peer_send(0, m.ACK | m.PSH, payload=stream[sent:sent + length], options=options,
                              note=f"{length} bytes after {len(options)} option bytes")
        sent += length
        peer.seq = m.seq_add(peer.seq, length)
    dut._log.info("RCV.NXT wrapped to 0x%08x", bench.model.sessions[0].rcv_nxt)
    await bench.peer_send(0, m.ACK, seq=m.seq_add(peer.seq, -100), payload=stream[sent - 100:sent + 20],
                          note="overlap after the wrap")
    await bench.check_session(0)
    bench.finish()


@cocotb.test()
async def test_receive_padded_short_frames(dut):
    """Frames padded to 60 bytes by the peer's MAC carry no extra payload."""
    bench, peer = await established(dut, seed=23, peer_window=3000)
    await bench.load_template(0, 0, message(32, 1))
    await bench.run_order(0, 0)

    # Send a padded pure ACK
    frame = bench.peer_frame(0, m.ACK, window=1234)
    await bench.peer_send(0, 0, frame=frame + bytes(60 - len(frame)), note="padded pure ACK")
    await bench.check_session(0)

    # Send padded FIN and byte
    frame = bench.peer_frame(0, m.ACK, payload=b"z")
    await bench.peer_send(0, 0, frame=frame + bytes(60 - len(frame)), note="padded 1 byte")
    peer.seq = m.seq_add(peer.seq, 1)
    frame = bench.peer_frame(0, m.ACK | m.FIN)
    await bench.peer_send(0, 0, frame=frame + bytes(60 - len(frame)), note="padded FIN")
    await bench.check_session(0)
    bench.finish()


@cocotb.test()
async def test_receive_fifo_exact_fill(dut):
    """The receive FIFO holds exactly 4 KiB of payload; one more byte does not fit."""
    bench, peer = await established(dut, seed=24)
    bench.host_stall = True
    for i in range(4):
        await bench.peer_send(0, m.ACK, payload=message(1024, i), note=f"fill {i}")
        peer.seq = m.seq_add(peer.seq, 1024)
    await bench.check_session(0, (m.SESSION_RCV_NXT,))
    dut._log.info("four 1024-byte segments accepted with the host stalled")

    # Overflow the 4 KiB FIFO
    outcome = await bench.peer_send(0, m.ACK, payload=b"!" * 64, check=False, note="64 bytes over")
    if not outcome.payload_lost:
        raise BenchError("model expected the extra segment to fit")
    await bench.settle()
    await bench.check_session(0, (m.SESSION_RCV_NXT,))
    bench.new_frames()
    bench.host_stall = False
    await bench.settle()
    packets = bench.new_host_packets()
    if [p.data for p in packets] != [message(1024, i) for i in range(4)]:
        raise BenchError(f"host got {[len(p.data) for p in packets]}")
    await bench.peer_send(0, m.ACK, payload=b"!" * 64, note="64 bytes after the drain")
    bench.finish()


@cocotb.test()
async def test_receive_fifo_capacity(dut):
    """With the host stalled from the start, 4 KiB fit and the first word beyond them is lost."""
    bench, peer = await established(dut, seed=27)
    bench.host_stall = True
    for i in range(4):
        await bench.peer_send(0, m.ACK, payload=message(1024, i), note=f"fill {i}")
        peer.seq = m.seq_add(peer.seq, 1024)
    outcome = await bench.peer_send(0, m.ACK, payload=b"!" * 4, check=False, note="one word over")
    await bench.settle()
    rcv = await bench.session_register(0, m.SESSION_RCV_NXT)
    extra = (rcv - bench.model.sessions[0].rcv_nxt) & m.MASK32
    dut._log.info("cycle %d: RCV.NXT 0x%08x after the extra word ended in cycle %d, model 0x%08x",
                  bench.cycle, rcv, bench.rx.sent[-1].end_cycle, bench.model.sessions[0].rcv_nxt)

    # Release the host
    bench.host_stall = False
    await bench.settle()
    delivered = b"".join(p.data for p in bench.new_host_packets())
    expected = b"".join(message(1024, i) for i in range(4)) + b"!" * extra
    dut._log.info("host received %d bytes, %d acknowledged", len(delivered), len(expected))
    if delivered != expected:
        raise BenchError(f"host received {len(delivered)} bytes, {len(expected)} were acknowledged")
    if not outcome.payload_lost or extra:
        raise BenchError(f"a word beyond 4096 stored bytes was accepted (RCV.NXT {extra} bytes ahead)")
    bench.finish()


@cocotb.test()
async def test_rst_window_edges(dut):
    """An RST at the last byte of the receive window draws a challenge ACK; one past it is dropped."""
    bench, peer = await established(dut, seed=25, window=3000)
    s = bench.model.sessions[0]
    edge = s.receive_window()
    dut._log.info("receive window %d bytes from 0x%08x", edge, s.rcv_nxt)
    await bench.peer_send(0, m.RST, seq=m.seq_add(s.rcv_nxt, 1), ack=0, note="rst at rcv.nxt + 1")
    await bench.peer_send(0, m.RST, seq=m.seq_add(s.rcv_nxt, edge - 1), ack=0, note="rst at the edge")
    await bench.peer_send(0, m.RST, seq=m.seq_add(s.rcv_nxt, edge), ack=0, note="rst past the edge")
    await bench.check_session(0, (m.SESSION_STATE,))
    await bench.peer_send(0, m.RST | m.ACK, seq=s.rcv_nxt, note="rst with ack at rcv.nxt")
    await bench.check_session(0, (m.SESSION_STATE,))
    bench.finish()


@cocotb.test()
async def test_syn_ack_options(dut):
    """Peer MSS and window scale from the SYN-ACK set the effective MSS, scaling and the window field."""
    bench = Bench(dut, seed=26)
    await bench.start()
    await bench.configure()
    cases = ((0, None, None, 1000), (1, 100, 15, 2000), (2, 1200, 0, 30000))
    for session, mss, scale, window in cases:
        if session >= bench.build.sessions:
            continue
        peer, _ = await bench.open_session(session, isn=0x40000000 * session + 5, peer_mss=mss,
                                           peer_scale=scale, peer_window=window, window=500000,
                                           scale=3)
        s = bench.model.sessions[session]
        dut._log.info("session %d: effective MSS %d, peer scale %d, scaling %s, window field %d",
                      session, s.eff_mss, s.peer_scale, s.ws_ok, s.advertised_window())
        await bench.load_template(session, 1, message(150, session))
        await bench.run_order(session, 1)
        await bench.peer_send(session, m.ACK, window=window // 4 + 1, note="scaled window")
        await bench.check_session(session)
    bench.finish()


@cocotb.test()
async def test_ring_limits_credit(dut):
    """With a huge scaled window the ring bounds the credit from the word holding SND.UNA."""
    bench, peer = await established(dut, seed=28, isn=0x1001, peer_scale=14, peer_window=65535)
    s = bench.model.sessions[0]
    await bench.check_session(0)
    dut._log.info("credit %d with SND.UNA 0x%08x and a ring of %d bytes", s.credit(bench.build.ring_bytes),
                  s.snd_una, bench.build.ring_bytes)
    await bench.load_template(0, 2, message(250, 5))
    for round_index in range(2):
        refused = 0
        while not refused:
            code, _ = await bench.run_order(0, 2, commit_cycle=3)
            refused = code is not None
            await bench.check_session(0, (m.SESSION_SND_NXT, m.SESSION_SND_WND, m.SESSION_CREDIT))
        if code != m.REFUSED_CREDIT:
            raise BenchError(f"ring fill ended with code {code}")
        dut._log.info("round %d: refused for credit at SND.NXT 0x%08x, credit %d", round_index, s.snd_nxt,
                      s.credit(bench.build.ring_bytes))

        # Leave SND.UNA unaligned
        await bench.peer_send(0, m.ACK, ack=m.seq_add(s.snd_una, 1001), note="partial ack")
        await bench.check_session(0)
    bench.finish()


@cocotb.test()
async def test_rst_meets_trigger(dut):
    """Triggers swept across an accepted RST: forced reset up to a boundary, refused for state after it."""
    bench, peer = await established(dut, seed=29, peer_window=4000)
    await bench.load_template(0, 3, message(64, 8))
    outcomes = []
    for offset in range(-6, 14):
        if offset != -6:
            await bench.open_session(0, isn=0x100000 * (offset + 10), peer_isn=0x7000 * (offset + 10),
                                     peer_window=4000)
        s = bench.model.sessions[0]
        rst = bench.peer_frame(0, m.RST, seq=s.rcv_nxt, ack=0)
        beats = (len(rst) + 3) // 4
        frame = bench.rx.send(rst, gap=0)
        last_beat = bench.cycle + beats
        await bench.wait_until(lambda: bench.cycle >= last_beat + offset - 1, 50, "the trigger cycle")
        code, order = bench.model.accept_order(0, 3)
        trigger = bench.trigger(0, 3, decisions={12: "commit"})
        await bench.wait_until(lambda: trigger.cycle >= 0, 50, "the handshake")
        results = []
        while not results or results[-1].code in (m.FORCED_RESET, m.FORCED_UNDECIDED):
            results += await bench.wait_results(1, timeout=300)
        await bench.settle()
        bench.model.receive(rst)
        frames = bench.new_frames()
        aborted = [f for f in bench.tx.aborted() if f.start_cycle > trigger.cycle]
        codes = [r.code for r in results]
        dut._log.info("RST last beat %d, handshake %d (%+d): results %s, %d frame(s) passed, %d aborted",
                      frame.end_cycle, trigger.cycle, trigger.cycle - frame.end_cycle, codes, len(frames),
                      len(aborted))
        if frame.end_cycle != last_beat:
            raise BenchError(f"RST frame ended in cycle {frame.end_cycle}, planned {last_beat}")
        if codes == [m.REFUSED_STATE]:
            if results[0].cycle != trigger.cycle + 3 or frames or aborted:
                raise BenchError("refused trigger sent a frame or missed cycle 3")
            outcomes.append((trigger.cycle - frame.end_cycle, "refused"))
        elif codes == [m.FORCED_RESET, m.ABORTED]:
            if frames or len(aborted) != 1:
                raise BenchError("forced reset order was not cut with tuser")
            prefix = order.frame()[:len(aborted[0].data) - 4]
            if aborted[0].data[:len(prefix)] != prefix:
                raise BenchError("cut order frame differs from the model")
            outcomes.append((trigger.cycle - frame.end_cycle, "forced"))
        else:
            raise BenchError(f"trigger {trigger.cycle - frame.end_cycle:+d} cycles from the RST gave {codes}")
        await bench.expect_read(m.SESSION_BASE, "CLOSED after the RST")

    # Find the one boundary
    kinds = [kind for _, kind in outcomes]
    boundary = kinds.index("refused") if "refused" in kinds else len(kinds)
    dut._log.info("outcomes by offset: %s", outcomes)
    if "forced" in kinds[boundary:] or boundary == 0:
        raise BenchError(f"outcomes are not split at one boundary: {outcomes}")
    if outcomes[boundary][0] > 16:
        raise BenchError(f"the RST took effect {outcomes[boundary][0]} cycles after its last beat")
    bench.finish()


@cocotb.test()
async def test_ack_right_after_order_end(dut):
    """An ACK of an order's last byte that ends 1 to 20 cycles after that byte left advances SND.UNA."""
    bench = await started(dut, 71, pacing=False)
    await bench.open_session(0, isn=WRAP_ISN, peer_isn=WRAP_PEER_ISN, peer_window=60000)
    await bench.load_template(0, 0, ctrl_bench.message(64, 1))
    s = bench.model.sessions[0]
    beats = (m.HEADER_BYTES + 64 + 3) // 4
    faults = []
    for delay in range(1, 21):
        code, order = bench.model.accept_order(0, 0)
        order.decide(True)
        trigger = bench.trigger(0, 0, decisions={1: "commit"})
        await bench.wait_until(lambda: trigger.cycle >= 0, 200, "the trigger")
        last_beat = trigger.cycle + 3 + beats - 1
        bench.model.order_end(order)
        frame = bench.peer_ack(0)
        outcome = bench.model.receive(frame)
        bench.send_at(last_beat + delay - (ACK_BEATS - 1), frame)
        results = await bench.wait_results(1, timeout=200)
        await bench.settle()
        bench.model.count_results(order.results())
        frames = bench.new_frames()
        if [r.key() for r in results] != order.results():
            faults.append(f"delay {delay}: results {[r.key() for r in results]}")
        if not frames or frames[0].data != order.frame():
            faults.append(f"delay {delay}: order frame differs from the model")
            continue
        ack_end = bench.rx.sent[-1].end_cycle
        measured = ack_end - frames[0].end_cycle
        if measured != delay:
            raise BenchError(f"the ACK ended {measured} cycles after the last beat, planned {delay}")
        if len(frames) > 1 or outcome.ack:
            faults.append(f"delay {delay}: {len(frames) - 1} frame(s) sent in reply to the ACK")
        una = (await bench.read(m.SESSION_BASE + m.SESSION_SND_UNA))[1]
        if una != s.snd_una:
            faults.append(f"delay {delay}: SND.UNA 0x{una:08x}, expected 0x{s.snd_una:08x}")
        dut._log.info("ACK %d cycle(s) after the last beat: SND.UNA 0x%08x, %d reply frame(s)", delay, una,
                      len(frames) - 1)
    await bench.check_session(0)
    await bench.check_counters(0, "after the ACK sweep")
    if faults:
        raise BenchError(f"{len(faults)} faults, first: {faults[0]}; all: {faults}")
    bench.finish("ack_after_order_end")


async def session_counts(bench, session):
    """Read the duplicate-ACK and drop counts that a pure ACK can change."""
    counts = {}
    for counter in (m.DUP_ACKS, m.SEGMENTS_RECEIVED, m.SEGMENTS_DROPPED):
        counts[m.COUNTER_NAMES[counter]] = (await bench.read(m.COUNTER_BASE + 64 * session + 4 * counter))[1]
    counts["DROP_SEQUENCE"] = (await bench.read(m.REG_DROP_COUNT + 4 * (m.DROP_SEQUENCE - 1)))[1]
    return counts


def model_counts(bench, session):
    """The same counts as the model has them."""
    counts = {m.COUNTER_NAMES[c]: bench.model.counter(session, c)
              for c in (m.DUP_ACKS, m.SEGMENTS_RECEIVED, m.SEGMENTS_DROPPED)}
    counts["DROP_SEQUENCE"] = bench.model.drop_counts[m.DROP_SEQUENCE]
    return counts


@cocotb.test()
async def test_pure_ack_around_order_end(dut):
    """A pure ACK ending 12 to 8 cycles before an order's last beat sees the new SND.NXT from 10 cycles before."""
    bench = await started(dut, 72, pacing=False)
    await bench.open_session(0, isn=WRAP_ISN, peer_isn=WRAP_PEER_ISN, peer_window=60000)
    length = 40
    await bench.load_template(0, 0, ctrl_bench.message(length, 2))
    s = bench.model.sessions[0]
    beats = (m.HEADER_BYTES + length + 3) // 4
    faults = []
    for kind in ("SND.UNA", "last byte"):
        for offset in range(-12, -7):
            code, order = bench.model.accept_order(0, 0)
            if code is not None or s.snd_una != s.snd_nxt:
                raise BenchError(f"the model refuses the order with {code} or has data outstanding")
            order.decide(True)
            before = await session_counts(bench, 0)
            expected_before = model_counts(bench, 0)

            # Time the order and the ACK from the handshake, as on an idle line with tready high
            t0 = bench.cycle + 20
            last_beat = t0 + 3 + beats - 1
            trigger = bench.trigger_at(t0, 0, 0, decisions={1: "commit"})
            ack = s.snd_una if kind == "SND.UNA" else m.seq_add(s.snd_nxt, length)
            frame = bench.peer_ack(0, ack=ack)
            frame += bytes(60 - len(frame))
            bench.send_at(last_beat + offset - (len(frame) // 4 - 1), frame)

            # Apply the SND.NXT write first when the ACK takes effect after its cycle
            effect = last_beat + offset + 11
            if effect > last_beat:
                bench.model.order_end(order)
                outcome = bench.model.receive(frame)
            else:
                outcome = bench.model.receive(frame)
                bench.model.order_end(order)
            results = await bench.wait_results(1, timeout=200)
            await bench.settle()
            bench.model.count_results(order.results())
            expected_frames = [order.frame()] + ([bench.model.ack_frame(0)] if outcome.ack else [])
            frames = bench.new_frames()
            ack_end = bench.rx.sent[-1].end_cycle

            # Confirm the planned cycles on the ports
            if trigger.cycle != t0 or not frames or frames[0].end_cycle != last_beat or \
                    ack_end != last_beat + offset:
                raise BenchError(f"{kind} at {offset}: handshake in cycle {trigger.cycle} (planned {t0}), order"
                                 f" last beat in {frames[0].end_cycle if frames else None} (planned {last_beat}),"
                                 f" ACK last beat in {ack_end} (planned {last_beat + offset})")
            una = await bench.session_register(0, m.SESSION_SND_UNA)
            after = await session_counts(bench, 0)
            expected_after = model_counts(bench, 0)
            name = f"{kind} ACK ending at X{offset:+d} (effect X{effect - last_beat:+d})"
            if [r.key() for r in results] != order.results():
                faults.append(f"{name}: results {[r.key() for r in results]}, expected {order.results()}")
            if [f.data for f in frames] != expected_frames:
                shown = [(hex(m.parse_frame(f.data).seq), m.parse_frame(f.data).flags) for f in frames]
                faults.append(f"{name}: frames (seq, flags) {shown}, the model expects the order"
                              f"{' and an ACK' if outcome.ack else ' alone'}")
            if una != s.snd_una:
                faults.append(f"{name}: SND.UNA 0x{una:08x}, expected 0x{s.snd_una:08x}")
            for counter, value in after.items():
                got = (value - before[counter]) & m.MASK32
                want = (expected_after[counter] - expected_before[counter]) & m.MASK32
                if got != want:
                    faults.append(f"{name}: {counter} rose by {got}, expected {want}")
            dut._log.info("%s: SND.UNA 0x%08x, %d reply frame(s), DUP_ACKS +%d, DROP_SEQUENCE +%d (model: %s)",
                          name, una, len(frames) - 1, (after["DUP_ACKS"] - before["DUP_ACKS"]) & m.MASK32,
                          (after["DROP_SEQUENCE"] - before["DROP_SEQUENCE"]) & m.MASK32,
                          " ".join(outcome.notes))

            # Acknowledge the order before the next round
            if s.snd_una != s.snd_nxt:
                await bench.peer_send(0, m.ACK, ack=s.snd_nxt, note="ACK of the order")
    await bench.check_session(0)
    if faults:
        raise BenchError(f"{len(faults)} faults, first: {faults[0]}; all: {faults}")
    bench.finish("pure_ack_around_order_end")


async def find_packet_limit(bench, peer, acked):
    """Send more short packets until one is not acknowledged, then fail with the count taken."""
    taken = m.RX_FIFO_PACKETS + 1
    seq = m.seq_add(peer.seq, 6)
    for index in range(8):
        frame = bench.peer_frame(0, m.ACK | m.PSH, seq=seq, payload=ctrl_bench.message(6, 100 + index))
        bench.rx.send(frame, gap=20)
        await bench.settle()
        frames = [m.parse_frame(f.data) for f in bench.new_frames()]
        if not frames or frames[-1].ack == acked:
            break
        acked = frames[-1].ack
        taken += 1
        seq = m.seq_add(seq, 6)
    raise BenchError(f"the receive FIFO took {taken} packets with the host stalled, the limit is"
                     f" {m.RX_FIFO_PACKETS}")


@cocotb.test()
async def test_receive_fifo_packet_limit(dut):
    """With the host stalled, the 33rd short segment is dropped for FIFO space and delivered once resent."""
    bench = await started(dut, 73)
    peer, _ = await bench.open_session(0, isn=WRAP_ISN, peer_isn=WRAP_PEER_ISN, peer_window=8000)
    await bench.load_template(0, 0, ctrl_bench.message(40, 3))
    await bench.run_order(0, 0)
    s = bench.model.sessions[0]
    una_before = s.snd_una
    bench.host_stall = True
    for index in range(m.RX_FIFO_PACKETS):
        await bench.peer_send(0, m.ACK | m.PSH, ack=una_before, payload=ctrl_bench.message(6, index),
                              note=f"packet {index}")
        peer.seq = m.seq_add(peer.seq, 6)

    # Overflow with an ACK
    lost = ctrl_bench.message(6, 99)
    frame = bench.peer_frame(0, m.ACK | m.PSH, payload=lost)
    outcome = bench.model.receive(frame, fifo_free=0)
    if not outcome.payload_lost:
        raise BenchError("the model delivered the 33rd packet")
    bench.rx.send(frame, gap=20)
    await bench.settle()
    frames = [m.parse_frame(f.data) for f in bench.new_frames()]
    if any(f.ack != s.rcv_nxt for f in frames):
        await find_packet_limit(bench, peer, frames[-1].ack)
    dut._log.info("33rd packet dropped, %d frame(s) at RCV.NXT 0x%08x", len(frames), s.rcv_nxt)
    await bench.check_session(0)
    await bench.check_drop_counts("after the FIFO drop")
    await bench.check_status((0,), "after the FIFO drop")

    # Drain and take the resend
    bench.host_stall = False
    await bench.settle()
    packets = [p.data for p in bench.new_host_packets()]
    if packets != [ctrl_bench.message(6, i) for i in range(m.RX_FIFO_PACKETS)]:
        raise BenchError(f"host got {len(packets)} packets after the stall")
    bench.delivered_total = bench.host_bytes_out
    await bench.peer_send(0, m.ACK | m.PSH, payload=lost, note="retransmission")
    peer.seq = m.seq_add(peer.seq, 6)
    await bench.check_session(0)
    await bench.check_counters(0, "after the retransmission")
    bench.finish("fifo_packet_limit")


# Segment meeting a host abort, swept across its lookup and decision cycles

LOOKUP_BEAT = 11
DECISION_LAG = 4
ABORT_LATENCY = 5
SWEEP_ISN = 0x20000000
SWEEP_PEER_ISN = 0x03000000
# Payloads with beat 11 three beats before the last, of about 200 bytes, and long enough for the open
# that follows an abort to land before the decision
SWEEP_PAYLOADS = (6, 200, 1400)


class BeatBench(CtrlBench):
    """Control bench that stamps every receive beat transferred, as (cycle, tlast)."""

    def __init__(self, dut, seed=1, **kwargs):
        super().__init__(dut, seed=seed, **kwargs)
        self.rx_beats = []
        self.rounds = 0
        self.reopened_early = []

    def _sample(self):
        super()._sample()
        dut = self.dut
        if not self.in_reset and int(dut.s_axis_rx_tvalid.value) and int(dut.s_axis_rx_tready.value):
            self.rx_beats.append((self.cycle, int(dut.s_axis_rx_tlast.value)))


def sweep_offsets(payload_length):
    """CLOSED write cycles counted from beat 11, from 2 before it to 2 after the decision bound."""
    beats = (max(m.HEADER_BYTES + payload_length, 60) + 3) // 4
    last = beats - 1 - LOOKUP_BEAT
    end = last + DECISION_LAG + 2
    if end < 20:
        return list(range(-2, end + 1))
    inside = {2, 10, 20, last // 4, last // 2, 3 * last // 4, last - 10}
    return sorted(set(range(-2, 2)) | inside | set(range(last - 1, end + 1)))


async def handshake_lag(bench):
    """Cycles from presenting an idle write to its AW and W handshake."""
    start = bench.cycle + 4
    op = bench.raw_request("write", m.REG_DELACK_TIME, 0, start=start)
    await op["event"].wait()
    bench.model.write(m.REG_DELACK_TIME, 0)
    if op["aw_cycle"] != op["w_cycle"]:
        raise BenchError(f"AW in cycle {op['aw_cycle']} and W in cycle {op['w_cycle']}, not together")
    bench.log.info("cycle %d: an idle write is taken %d cycle(s) after it is presented", bench.cycle,
                   op["aw_cycle"] - start)
    return op["aw_cycle"] - start


async def clear_round_counts(bench):
    """Clear the drop counts and session 0's counters so that every round is checked alone."""
    for reason in m.DROP_REASONS:
        await bench.write_checked(m.REG_DROP_COUNT + 4 * (reason - 1), 0)
    for counter in range(m.COUNTERS):
        await bench.write_checked(m.COUNTER_BASE + 4 * counter, 0)


async def exchange_data(bench, salt):
    """Send an order and have the peer acknowledge it and send a few bytes, so both sides moved."""
    await bench.run_order(0, 0)
    await bench.peer_send(0, m.ACK, note="ACK of the order")
    peer = bench.peers[0]
    await bench.peer_send(0, m.ACK | m.PSH, payload=message(12, salt), note="peer data")
    peer.seq = m.seq_add(peer.seq, 12)


async def abort_around_segment(bench, payload_length, offset, lag, reopen):
    """Send an in-order segment of session 0 and abort the session with its CLOSED write at beat 11 plus
    offset, then with reopen open it to another remote port at once. Returns the new peer (or None) and
    the faults of the round."""
    old = bench.peers[0]
    new = None
    if reopen:
        port = old.remote_port + 100 if old.remote_port < 9100 else old.remote_port - 100
        new = Peer(0, old.remote_mac, old.remote_ip, port, old.local_port, window=8000)
        isn = m.seq_add(SWEEP_ISN, 0x01000000 * (bench.rounds + 1))
        await bench.write_open_registers(new, isn)
    await bench.settle()
    bench.new_frames()
    bench.new_host_packets()
    frame_count = len(bench.tx.frames)
    beat_count = len(bench.rx_beats)

    # Plan the segment, the abort and the open
    payload = message(payload_length, 40 + offset)
    frame = bench.peer_frame(0, m.ACK | m.PSH, payload=payload)
    frame += bytes(max(0, 60 - len(frame)))
    beats = (len(frame) + 3) // 4
    start = bench.cycle + 30
    closed = start + LOOKUP_BEAT + offset
    bench.send_at(start, frame)
    abort = bench.raw_request("write", m.REG_COMMAND, m.CMD_ABORT << 28, start=closed - ABORT_LATENCY - lag)
    opened = None
    if reopen:
        opened = bench.raw_request("write", m.REG_COMMAND, m.CMD_OPEN << 28, start=closed - ABORT_LATENCY - lag)

    # Wait for the commands and the segment
    await abort["event"].wait()
    if opened is not None:
        await opened["event"].wait()
    what = "open" if reopen else "abort"
    result = await bench.command_result(f"the {what}")
    faults = []
    if result != m.CMD_DONE:
        faults.append(f"COMMAND_STATUS result {result} after the {what}, expected done")
    await bench.wait_until(lambda: len(bench.rx_beats) >= beat_count + beats, 400, "the segment's last beat")
    await bench.settle()

    # Measure the cycles reached: beats from the receive port, the CLOSED write from the COMMAND handshake
    stamps = bench.rx_beats[beat_count:beat_count + beats]
    if [last for _, last in stamps] != [0] * (beats - 1) + [1]:
        raise BenchError(f"receive beats {stamps} do not make one frame of {beats} beats")
    lookup = stamps[LOOKUP_BEAT][0]
    last_beat = stamps[-1][0]
    if abort["aw_cycle"] != abort["w_cycle"]:
        faults.append(f"abort AW in cycle {abort['aw_cycle']}, W in cycle {abort['w_cycle']}")
    # The reset's cycle is not visible at the ports, so it is taken as the fixed latency after the handshake
    reset_cycle = abort["aw_cycle"] + ABORT_LATENCY
    reached = reset_cycle - lookup
    if reached != offset:
        faults.append(f"CLOSED write at beat 11 {reached:+d}, planned {offset:+d} (offset not reached)")
    if reset_cycle < lookup:
        case = "before lookup"
    elif reset_cycle <= last_beat + DECISION_LAG:
        case = "after lookup"
    else:
        case = "after decision"

    # Expect from the model, with the abort and open applied before or after the segment
    model = bench.model
    rst_before = model.rst_abort_frame(0)
    rst_after = None
    outcome = None
    if case == "after decision":
        outcome = model.receive(frame)
        if outcome.drop or outcome.delivered != payload:
            raise BenchError(f"the model takes the in-order segment with drop {outcome.drop} and"
                             f" {len(outcome.delivered)} bytes")
        rst_after = model.rst_abort_frame(0)
    model.command(m.CMD_ABORT << 28)
    syn = None
    if reopen:
        if model.command(m.CMD_OPEN << 28) != m.CMD_DONE:
            raise BenchError("the model refuses the open")
        syn = model.syn_frame(0)
    if outcome is None:
        outcome = model.receive(frame)
        if outcome.drop != m.DROP_NO_SESSION:
            raise BenchError(f"the model drops the segment with reason {outcome.drop}, not DROP_NO_SESSION")
        # Count the session's drop by the receive path rule, which the model does not hold
        if case == "after lookup":
            model.count(0, m.SEGMENTS_DROPPED)

    # Compare the frames. The abort drops the ACK that the segment draws, so only its RST and the new
    # SYN are sent.
    frames = bench.tx.frames[frame_count:]
    bench.new_frames()
    rst = rst_before
    if case == "after decision" and frames:
        # The RST takes RCV.NXT in the cycle before its first beat, and the segment writes it 11 cycles
        # after its last beat
        if frames[0].first_valid[0] - 1 > last_beat + 11:
            rst = rst_after
    expected = [rst] + ([syn] if reopen else [])
    if [(f.status, f.data) for f in frames] != [("ok", data) for data in expected]:
        shown = [f"{f.status} {frame_text(f)}" for f in frames]
        want = [frame_text(data) for data in expected]
        faults.append(f"frames {shown}, expected {want}")

    # Compare the payload and counts
    packets = [(p.dest, p.data) for p in bench.new_host_packets()]
    want_packets = [(0, payload)] if case == "after decision" else []
    if packets != want_packets:
        faults.append(f"host packets {[(d, len(p)) for d, p in packets]},"
                      f" expected {[(d, len(p)) for d, p in want_packets]}")
    for check in (bench.check_drop_counts(case), bench.check_counters(0, case)):
        try:
            await check
        except BenchError as error:
            faults.append(str(error))
    starts = " and ".join(f"{kind} from last beat {f.first_valid[0] - last_beat:+d}"
                          for kind, f in zip(("RST", "SYN"), frames))
    if opened is not None:
        starts += f", open written at last beat {opened['aw_cycle'] - last_beat:+d}"
    bench.log.info("%d payload bytes, CLOSED write at beat 11 %+d (last beat %+d): %s, %s%s, %s", payload_length,
                   reached, reset_cycle - last_beat, case, starts,
                   ", RST acknowledges the segment" if rst is rst_after else "",
                   f"{len(faults)} faults" if faults else "as specified")

    # Note a round in which the new connection was open before the segment's decision
    syns = [f for f in frames if f.status == "ok" and m.parse_frame(f.data) is not None
            and m.parse_frame(f.data).flags & m.SYN]
    syn_early = bool(syns) and syns[0].first_valid[0] <= last_beat + DECISION_LAG
    if reopen and case == "after lookup" and syn_early:
        bench.reopened_early.append(offset)
    return new, [f"{payload_length} bytes, offset {offset:+d} ({case}): {fault}" for fault in faults]




async def sweep_abort(dut, seed, reopen):
    bench = BeatBench(dut, seed=seed)
    await bench.start(raw_axil=True)
    await bench.prepare()
    lag = await handshake_lag(bench)
    await bench.open_session(0, isn=SWEEP_ISN, peer_isn=SWEEP_PEER_ISN, peer_window=8000)
    await bench.load_template(0, 0, ctrl_bench.message(40, 5))
    await exchange_data(bench, 0)
    faults = []
    for payload_length in SWEEP_PAYLOADS:
        for offset in sweep_offsets(payload_length):
            await clear_round_counts(bench)
            new, found = await abort_around_segment(bench, payload_length, offset, lag, reopen)
            faults += found
            bench.rounds += 1

            # Start the next round on an established connection
            isn = m.seq_add(SWEEP_ISN, 0x01000000 * bench.rounds)
            peer_isn = m.seq_add(SWEEP_PEER_ISN, 0x00100000 * bench.rounds)
            if reopen:
                bench.peers[0] = new
                await bench.peer_send(0, m.SYN | m.ACK, seq=peer_isn, ack=m.seq_add(isn, 1), window=8000,
                                      options=m.options_syn(1460, None), note="SYN-ACK of the new connection")
                new.seq = m.seq_add(peer_isn, 1)
                await bench.expect_state(0, m.ESTABLISHED, "new connection")
            else:
                await bench.open_session(0, isn=isn, peer_isn=peer_isn, peer_window=8000)
            await exchange_data(bench, bench.rounds)
    await bench.check_session(0)

    # Require the reopen race, a SYN already on the line before the segment's decision
    if reopen:
        bench.log.info("SYN before the decision at offsets %s", bench.reopened_early)
        if not bench.reopened_early:
            faults.append("no round opened the new connection before the old segment's decision")
    for fault in faults:
        bench.log.error("FAULT %s", fault)
    if faults:
        raise BenchError(f"{len(faults)} faults in {bench.rounds} rounds, first: {faults[0]}")
    await bench.check_status((0,), "after the sweep")
    bench.log.info("cycle %d: %d rounds as specified", bench.cycle, bench.rounds)
    bench.finish(f"segment_meets_abort{'_and_reopen' if reopen else ''}")


@cocotb.test()
async def test_segment_meets_abort(dut):
    """An in-order segment of 6, 200 or 1,400 bytes and a host abort with its CLOSED write from 2 cycles
    before beat 11 to 6 after the last beat, so the segment finds no session, is dropped for the session or
    is taken before the abort."""
    await sweep_abort(dut, 81, reopen=False)


@cocotb.test()
async def test_segment_meets_abort_and_reopen(dut):
    """The same sweep with the session opened to another remote port as soon as the abort allows: the old
    segment ends the same way and the new SYN is the only other frame."""
    await sweep_abort(dut, 82, reopen=True)
