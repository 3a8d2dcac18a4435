# Connection state machine and command tests

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))

from ctrl_bench import CYCLES_PER_US, STATE_NAMES, CtrlBench, message  # noqa: E402
from rx_bench import LOCAL_PORT_BASE, REMOTE_IP_BASE, REMOTE_MAC, BenchError, Peer, frame_text, m  # noqa: E402

ISN = 0x00010000
PEER_ISN = 0x00700000

# ISNs 2 KiB below the wrap
WRAP_ISN = 0xFFFFF800
WRAP_PEER_ISN = 0x01000000


async def started(dut, seed, raw_axil=False, **kwargs):
    bench = CtrlBench(dut, seed=seed, **kwargs)
    await bench.start(raw_axil=raw_axil)
    await bench.prepare()
    return bench


async def drive_to(bench, session, state, isn):
    """Open a session and take it to state with the peer's help; returns the peer."""
    if state == m.SYN_SENT:
        peer = await bench.start_open(session, isn)
        await bench.expect_frame(bench.model.syn_frame(session), "SYN")
        return peer
    peer, _ = await bench.open_session(session, isn=isn, peer_isn=PEER_ISN, peer_window=8000)
    if state in (m.CLOSE_WAIT, m.LAST_ACK):
        await bench.peer_fin(session)
    if state in (m.FIN_WAIT_1, m.FIN_WAIT_2, m.CLOSING, m.TIME_WAIT, m.LAST_ACK):
        await bench.close(session)
    if state == m.FIN_WAIT_2:
        await bench.peer_send(session, m.ACK, note="ACK of the FIN")
    if state == m.CLOSING:
        await bench.peer_fin(session, ack=m.seq_add(bench.model.sessions[session].snd_nxt, -1))
    if state == m.TIME_WAIT:
        await bench.peer_fin(session)
    await bench.expect_state(session, state, "reached")
    return peer


@cocotb.test()
async def test_active_close(dut):
    """ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2, TIME_WAIT and CLOSED after TIME_WAIT_TIME."""
    bench = await started(dut, 51)
    wait_us = 20
    await bench.write_checked(m.REG_TIME_WAIT_TIME, wait_us)
    peer, _ = await bench.open_session(0, isn=ISN, peer_isn=PEER_ISN, peer_window=8000)
    await bench.load_template(0, 0, message(64, 1))
    await bench.run_order(0, 0)
    await bench.peer_send(0, m.ACK, note="ACK of the order")
    await bench.check_session(0)

    # Close and check the FIN
    await bench.close(0)
    await bench.expect_state(0, m.FIN_WAIT_1, "after close")
    await bench.check_session(0)
    await bench.run_order(0, 0)
    await bench.peer_send(0, m.ACK, note="ACK of the FIN")
    await bench.expect_state(0, m.FIN_WAIT_2, "FIN acknowledged")

    # Receive data and FIN
    await bench.peer_send(0, m.ACK | m.PSH, payload=message(300, 2), note="data in FIN_WAIT_2")
    peer.seq = m.seq_add(peer.seq, 300)
    await bench.peer_fin(0)
    fin_end = bench.rx.sent[-1].end_cycle
    await bench.expect_state(0, m.TIME_WAIT, "peer FIN")
    await bench.check_session(0)

    # Time TIME_WAIT from the FIN
    closed = await bench.wait_state(0, m.CLOSED, timeout=int((wait_us + 10) * CYCLES_PER_US))
    elapsed = closed - fin_end
    low, high = (wait_us - 1) * CYCLES_PER_US, (wait_us + 2) * CYCLES_PER_US + 120
    dut._log.info("TIME_WAIT of %d us ended %d cycles after the FIN (allowed %d to %d)", wait_us, elapsed,
                  low, high)
    if not low <= elapsed <= high:
        raise BenchError(f"TIME_WAIT lasted {elapsed} cycles, expected {low:.0f} to {high:.0f}")
    bench.model.time_wait_expired(0)
    await bench.settle()
    if bench.new_frames():
        raise BenchError("the TIME_WAIT expiry sent a frame")
    await bench.check_status((0,), "after TIME_WAIT")
    await bench.check_counters(0, "after the close")

    # Send to the closed session and reopen
    await bench.peer_send(0, m.ACK, note="after CLOSED")
    await bench.check_drop_counts("after CLOSED")
    await bench.open_session(0, isn=ISN + 0x5000, peer_isn=PEER_ISN + 0x5000, peer_window=8000)
    await bench.run_order(0, 0)
    bench.finish("active_close")


@cocotb.test()
async def test_passive_close(dut):
    """Peer FIN to CLOSE_WAIT, orders still accepted, then close to LAST_ACK and CLOSED."""
    bench = await started(dut, 52)
    peer, _ = await bench.open_session(0, isn=ISN, peer_isn=PEER_ISN, peer_window=8000)
    await bench.load_template(0, 1, message(100, 3))
    await bench.peer_fin(0)
    await bench.expect_state(0, m.CLOSE_WAIT, "peer FIN")

    # Trade in CLOSE_WAIT
    code, _ = await bench.run_order(0, 1)
    if code is not None:
        raise BenchError(f"order in CLOSE_WAIT refused with {code}")
    await bench.peer_send(0, m.ACK, note="ACK of the order")
    await bench.peer_send(0, m.ACK | m.PSH, payload=message(40, 4), note="data in CLOSE_WAIT")
    await bench.check_session(0)

    # Close from CLOSE_WAIT
    await bench.close(0)
    await bench.expect_state(0, m.LAST_ACK, "close in CLOSE_WAIT")
    await bench.run_order(0, 1)
    for code in (m.CMD_CLOSE, m.CMD_OPEN):
        await bench.command_checked(code, 0)
    await bench.peer_send(0, m.ACK, note="ACK of the FIN")
    await bench.expect_state(0, m.CLOSED, "FIN acknowledged in LAST_ACK")

    # Check the closed session
    for code in (m.CMD_CLOSE, m.CMD_ABORT):
        await bench.command_checked(code, 0, expect=m.CMD_NOT_OPEN)
    await bench.peer_send(0, m.ACK | m.PSH, payload=b"late", note="after CLOSED")
    await bench.check_status((0,), "after LAST_ACK")
    await bench.check_counters(0, "after the passive close")
    await bench.check_drop_counts("after the passive close")
    bench.finish("passive_close")


@cocotb.test()
async def test_simultaneous_close(dut):
    """FIN_WAIT_1 and a peer FIN to CLOSING, then TIME_WAIT; repeated FINs are acknowledged again."""
    bench = await started(dut, 53)
    await bench.write_checked(m.REG_TIME_WAIT_TIME, 8)
    peer = await drive_to(bench, 0, m.CLOSING, ISN)
    await bench.check_session(0)
    await bench.peer_send(0, m.ACK | m.FIN, seq=m.seq_add(peer.seq, -1),
                          ack=m.seq_add(bench.model.sessions[0].snd_nxt, -1), note="FIN again in CLOSING")
    outcome = await bench.peer_send(0, m.ACK, note="ACK of our FIN")
    await bench.expect_state(0, m.TIME_WAIT, "FIN acknowledged in CLOSING")
    if not outcome.time_wait_started:
        raise BenchError("the model does not start TIME_WAIT at the ACK of our FIN in CLOSING")
    entered = bench.rx.sent[-1].end_cycle + 11
    bench.model.time_wait_started(0, entered)

    # Send the FIN again 5 us in
    await bench.cycles(max(int(5 * CYCLES_PER_US) - (bench.cycle - entered), 1))
    outcome = await bench.peer_send(0, m.ACK | m.FIN, seq=m.seq_add(peer.seq, -1), note="FIN again in TIME_WAIT")
    if not outcome.time_wait_started:
        raise BenchError("the model does not restart TIME_WAIT at a FIN received in it")
    bench.model.time_wait_started(0, bench.rx.sent[-1].end_cycle + 11)
    since, wait_us = bench.model.time_wait_deadline(0)
    closed = await bench.wait_state(0, m.CLOSED, timeout=int(20 * CYCLES_PER_US))
    low, high = since + (wait_us - 1) * CYCLES_PER_US, since + (wait_us + 2) * CYCLES_PER_US + 120
    dut._log.info("TIME_WAIT entered in cycle %d, restarted in cycle %d, CLOSED seen in cycle %d (allowed %d to"
                  " %d)", entered, since, closed, low, high)
    if not low <= closed <= high:
        raise BenchError(f"CLOSED seen in cycle {closed}, expected {low:.0f} to {high:.0f} after the FIN that"
                         f" restarted TIME_WAIT in cycle {since}")
    bench.model.time_wait_expired(0)
    await bench.check_status((0,), "after CLOSING")
    await bench.check_counters(0, "after CLOSING")

    # Abort in TIME_WAIT
    await drive_to(bench, 1, m.TIME_WAIT, ISN + 0x100)
    await bench.check_session(1)
    await bench.write_checked(m.REG_TIME_WAIT_TIME, 1000000)
    await bench.abort(1)
    await bench.expect_state(1, m.CLOSED, "abort in TIME_WAIT")
    await bench.check_status((0, 1), "after the abort")
    bench.finish("simultaneous_close")


@cocotb.test()
async def test_rst_in_every_state(dut):
    """An RST at RCV.NXT closes the session from every state; close answers 5 where it must."""
    bench = await started(dut, 54)
    states = (m.SYN_SENT, m.ESTABLISHED, m.FIN_WAIT_1, m.FIN_WAIT_2, m.CLOSING, m.TIME_WAIT, m.CLOSE_WAIT,
              m.LAST_ACK)
    await bench.load_template(0, 0, message(64, 5))
    for index, state in enumerate(states):
        isn = ISN + 0x10000 * index
        await drive_to(bench, 0, state, isn)
        expect = m.CMD_DONE if state in (m.ESTABLISHED, m.CLOSE_WAIT) else m.CMD_WRONG_STATE
        if expect == m.CMD_WRONG_STATE:
            await bench.command_checked(m.CMD_CLOSE, 0, expect=expect)
            await bench.command_checked(m.CMD_OPEN, 0, expect=m.CMD_NOT_CLOSED)
        if state == m.SYN_SENT:
            frame = bench.peer_frame(0, m.RST | m.ACK, seq=0, ack=m.seq_add(isn, 1))
        else:
            frame = bench.peer_frame(0, m.RST | m.ACK)
        outcome = await bench.peer_send(0, m.RST, frame=frame, note=f"RST in {STATE_NAMES[state]}")
        if not outcome.closed:
            raise BenchError(f"model did not take the RST in {STATE_NAMES[state]}")
        await bench.expect_state(0, m.CLOSED, f"RST in {STATE_NAMES[state]}")
        await bench.check_status((0,), f"RST in {STATE_NAMES[state]}")
        await bench.check_counters(0, f"RST in {STATE_NAMES[state]}")
        await bench.write_checked(m.REG_ERROR_STATUS, m.ERROR_RST_RECEIVED)
        await bench.clear_session_status(0, counters=False)
    bench.finish("rst_every_state")


@cocotb.test()
async def test_abort_in_every_state(dut):
    """A host abort sends RST with ACK at SND.NXT and closes the session from every state."""
    bench = await started(dut, 55)
    states = (m.SYN_SENT, m.ESTABLISHED, m.FIN_WAIT_1, m.FIN_WAIT_2, m.CLOSING, m.TIME_WAIT, m.CLOSE_WAIT,
              m.LAST_ACK)
    for index, state in enumerate(states):
        await drive_to(bench, 0, state, ISN + 0x20000 * index)
        await bench.abort(0)
        await bench.expect_state(0, m.CLOSED, f"abort in {STATE_NAMES[state]}")
        await bench.settle()
        if bench.new_frames():
            raise BenchError(f"abort in {STATE_NAMES[state]} sent more than the RST")
        await bench.check_status((0,), f"abort in {STATE_NAMES[state]}")
        await bench.clear_session_status(0, counters=False)
    await bench.check_counters(0, "after the aborts")
    bench.finish("abort_every_state")


@cocotb.test()
async def test_command_results(dut):
    """Every command result: done, not CLOSED, CLOSED, bad parameter, unknown command, wrong state."""
    bench = await started(dut, 56)
    sessions = bench.build.sessions
    await bench.command_checked(m.CMD_CLOSE, 0, expect=m.CMD_NOT_OPEN)
    await bench.command_checked(m.CMD_ABORT, 0, expect=m.CMD_NOT_OPEN)
    for code in (0, 4, 7, 15):
        await bench.command_checked(code, 0, expect=m.CMD_UNSUPPORTED)
    for mss, scale in ((63, 0), (1461, 0), (1460, 15)):
        await bench.start_open(1, isn=5, mss=mss, scale=scale, expect=m.CMD_BAD_PARAMETER)
    if sessions < 64:
        for code in (m.CMD_OPEN, m.CMD_CLOSE, m.CMD_ABORT):
            await bench.command_checked(code, sessions, expect=m.CMD_BAD_PARAMETER)
            await bench.command_checked(code, 63, expect=m.CMD_BAD_PARAMETER)
    await bench.expect_read(m.REG_COMMAND, "COMMAND reads zero")

    # Wrong states for close
    await drive_to(bench, 1, m.SYN_SENT, ISN)
    await bench.command_checked(m.CMD_CLOSE, 1, expect=m.CMD_WRONG_STATE)
    await bench.command_checked(m.CMD_OPEN, 1, expect=m.CMD_NOT_CLOSED)
    await bench.expect_state(1, m.SYN_SENT, "after refused commands")
    await bench.abort(1)
    await bench.expect_read(m.REG_COMMAND_STATUS, "after the abort")
    bench.finish("command_results")


@cocotb.test()
async def test_keepalive_give_up(dut):
    """Unanswered keepalives at SND.NXT - 1, then a give-up with RST, CLOSED and the stated status."""
    bench = await started(dut, 57)
    idle, interval, count = 20, 10, 2
    for addr, value in ((m.REG_KEEPALIVE_IDLE, idle), (m.REG_KEEPALIVE_INTERVAL, interval),
                        (m.REG_KEEPALIVE_COUNT, count)):
        await bench.write_checked(addr, value)
    await bench.open_session(0, isn=ISN, peer_isn=PEER_ISN, peer_window=8000)
    await bench.load_template(0, 0, message(64, 8))
    await bench.run_order(0, 0)
    await bench.peer_send(0, m.ACK, note="ACK of the order")
    last_segment = bench.rx.sent[-1].end_cycle
    s = bench.model.sessions[0]
    keepalive = bench.model.control_frame(0, m.ACK, m.seq_add(s.snd_nxt, -1), s.rcv_nxt)
    rst = bench.model.give_up(0, keepalive=True)

    # Collect frames until CLOSED
    await bench.wait_state(0, m.CLOSED, timeout=int((idle + count * interval + 20) * CYCLES_PER_US))
    await bench.settle()
    frames = bench.new_frames()
    stamps = [round((f.end_cycle - last_segment) / CYCLES_PER_US, 1) for f in frames]
    dut._log.info("frames after the last segment at %s us", stamps)
    bench.compare_frames(frames, [keepalive] * count + [rst])
    expected = [idle + k * interval for k in range(count + 1)]
    late = [(got, want) for got, want in zip(stamps, expected) if not want - 1 <= got <= want + 3]
    if late:
        raise BenchError(f"keepalive and give-up times {stamps} us, expected {expected} us")
    await bench.check_status((0,), "keepalive give-up")
    await bench.check_counters(0, "keepalive give-up")
    bench.finish("keepalive_give_up")


@cocotb.test()
async def test_retransmission_give_up(dut):
    """An order never acknowledged is resent at each RTO, then the session gives up with RST."""
    bench = await started(dut, 58)
    rto, limit = 50, 2
    for addr, value in ((m.REG_RTO_MIN, rto), (m.REG_RTO_MAX, rto), (m.REG_RTO_INITIAL, rto),
                        (m.REG_RETRY_LIMIT, limit)):
        await bench.write_checked(addr, value)
    await bench.open_session(0, isn=ISN, peer_isn=PEER_ISN, peer_window=8000)
    await bench.load_template(0, 0, message(64, 9))
    _, order = await bench.run_order(0, 0)
    sent = bench.tx.passed()[-1].end_cycle
    s = bench.model.sessions[0]
    resend = m.build_frame(s.remote_mac, bench.model.local_mac, bench.model.local_ip, s.remote_ip, s.local_port,
                           s.remote_port, order.seq, s.rcv_nxt, m.ACK | m.PSH, s.advertised_window(),
                           order.payload())
    rst = bench.model.give_up(0)
    for _ in range(limit):
        bench.model.count(0, m.RTO_TIMEOUTS)
        bench.model.count(0, m.SEGMENTS_RETRANSMITTED)
    bench.model.count(0, m.RTO_TIMEOUTS)

    # Collect resends and the RST
    await bench.wait_state(0, m.CLOSED, timeout=int(((limit + 1) * rto + 20) * CYCLES_PER_US))
    await bench.settle()
    frames = bench.new_frames()
    stamps = [round((f.end_cycle - sent) / CYCLES_PER_US, 1) for f in frames]
    dut._log.info("frames after the order at %s us", stamps)
    bench.compare_frames(frames, [resend] * limit + [rst])
    expected = [rto * (k + 1) for k in range(limit + 1)]
    late = [(got, want) for got, want in zip(stamps, expected) if not want - 1 <= got <= want + 4]
    if late:
        raise BenchError(f"resend and give-up times {stamps} us, expected about {expected} us")
    await bench.check_status((0,), "retransmission give-up")
    await bench.check_counters(0, "retransmission give-up")
    bench.finish("retransmission_give_up")


@cocotb.test()
async def test_peer_fin_while_fin_waits(dut):
    """A peer FIN while our FIN waits for window moves to CLOSE_WAIT, and the FIN then leads to LAST_ACK."""
    bench = await started(dut, 59)
    peer, _ = await bench.open_session(0, isn=ISN, peer_isn=PEER_ISN, peer_window=8000)
    peer.window = 0
    await bench.peer_send(0, m.ACK, note="window 0")
    await bench.close(0, expect_fin=False)
    await bench.peer_fin(0)
    await bench.expect_state(0, m.CLOSE_WAIT, "peer FIN while the FIN waits")
    await bench.check_session(0)

    # Open the window
    peer.window = 100
    await bench.peer_send(0, m.ACK, check=False, note="window 100")
    await bench.settle()
    if not bench.model.fin_due(0):
        raise BenchError("the model holds the FIN")
    bench.compare_frames(bench.new_frames(), [bench.model.send_fin(0)])
    await bench.expect_state(0, m.LAST_ACK, "FIN sent from CLOSE_WAIT")
    await bench.peer_send(0, m.ACK, note="ACK of the FIN")
    await bench.expect_state(0, m.CLOSED, "FIN acknowledged")
    await bench.check_status((0,), "after the close")
    await bench.check_counters(0, "after the close")
    bench.finish("peer_fin_while_fin_waits")


@cocotb.test()
async def test_close_into_zero_window(dut):
    """Close with the peer's window at 0: the FIN waits for a credit of 1 and the peer is never reset."""
    bench = await started(dut, 74)
    for addr, value in ((m.REG_RTO_MIN, 50), (m.REG_RTO_MAX, 50), (m.REG_RETRY_LIMIT, 2)):
        await bench.write_checked(addr, value)
    peer, _ = await bench.open_session(0, isn=WRAP_ISN, peer_isn=WRAP_PEER_ISN, peer_window=1000)
    await bench.load_template(0, 0, message(64, 4))
    await bench.run_order(0, 0)
    await bench.peer_send(0, m.ACK, window=0, note="window 0")
    s = bench.model.sessions[0]
    peer.window = 0

    # Close with the window shut
    result = await bench.close(0, expect_fin=False)
    if result != m.CMD_DONE or bench.model.fin_due(0):
        raise BenchError(f"close answered {result}")
    await bench.expect_state(0, m.ESTABLISHED, "FIN waits")
    await bench.command_checked(m.CMD_CLOSE, 0, expect=m.CMD_DONE)
    await bench.run_order(0, 0)

    # Answer probes past the retry limit
    probe = bench.model.control_frame(0, m.ACK, m.seq_add(s.snd_nxt, -1), s.rcv_nxt)
    probes = 0
    deadline = bench.cycle + int(4 * 50 * CYCLES_PER_US)
    while bench.cycle < deadline:
        await bench.cycles(500)
        for frame in bench.new_frames():
            if frame.data != probe:
                seg = m.parse_frame(frame.data)
                raise BenchError(f"cycle {frame.end_cycle}: frame with flags 0x{seg.flags:02x} seq"
                                 f" 0x{seg.seq:08x} while the window is 0, expected only probes")
            probes += 1
            await bench.peer_send(0, m.ACK, note="probe answer")
    dut._log.info("%d probes while the FIN waited %d cycles", probes, int(4 * 50 * CYCLES_PER_US))
    await bench.check_session(0)
    await bench.check_status((0,), "FIN still waiting")

    # Open the window by one byte
    peer.window = 1
    await bench.peer_send(0, m.ACK, check=False, note="window 1")
    await bench.settle()
    if not bench.model.fin_due(0):
        raise BenchError("the model holds the FIN at window 1")
    fin = bench.model.send_fin(0)
    bench.compare_frames([f for f in bench.new_frames() if f.data != probe], [fin])
    await bench.expect_state(0, m.FIN_WAIT_1, "window 1")
    await bench.peer_send(0, m.ACK, note="ACK of the FIN")
    await bench.expect_state(0, m.FIN_WAIT_2, "FIN acknowledged")
    await bench.check_status((0,), "after the close")
    await bench.check_counters(0, "after the close")
    bench.finish("close_zero_window")


@cocotb.test()
async def test_close_meets_trigger(dut):
    """A close written around a trigger either refuses it or lets it go first; the FIN follows the order."""
    bench = await started(dut, 75, raw_axil=True, pacing=False)
    await bench.load_template(0, 0, message(64, 5))
    faults = []
    for index, offset in enumerate(range(-8, 10)):
        await bench.open_session(0, isn=m.seq_add(WRAP_ISN, 0x10000 * index), peer_isn=WRAP_PEER_ISN,
                                 peer_window=8000)
        s = bench.model.sessions[0]
        start = bench.cycle + 12
        write = bench.raw_request("write", m.REG_COMMAND, (m.CMD_CLOSE << 28), start=start + offset)
        await bench.wait_until(lambda: bench.cycle >= start - 1, 50, "the trigger cycle")
        trigger = bench.trigger(0, 0, decisions={2: "commit"})
        await write["event"].wait()
        results = await bench.wait_results(1, timeout=300)
        await bench.settle()
        frames = bench.new_frames()
        code = results[0].code
        if code == m.REFUSED_CLOSING:
            expected = [(m.REFUSED_CLOSING, 0, s.snd_nxt, 64)]
            want = []
            bench.model.close(0)
        else:
            _, order = bench.model.accept_order(0, 0)
            order.decide(True)
            expected = order.results()
            want = [order.frame()]
            bench.model.order_end(order)
            bench.model.close(0)
        bench.model.count_results(expected)
        want.append(bench.model.send_fin(0))
        status = (await bench.read(m.REG_COMMAND_STATUS))[1]
        if status != m.CMD_DONE << 8:
            faults.append(f"close answered COMMAND_STATUS 0x{status:x}")
        got = [r.key() for r in results]
        relative = max(write["aw_cycle"], write["w_cycle"]) - trigger.cycle
        dut._log.info("close taken %d cycles after the handshake: %s", relative, [r[0] for r in got])
        if got != expected:
            faults.append(f"close at {relative}: results {got}, expected {expected}")
        if [f.data for f in frames] != want:
            faults.append(f"close at {relative}: {len(frames)} frames differ from the order and FIN")
        await bench.peer_send(0, m.RST | m.ACK, note="RST to end the round")
        await bench.expect_state(0, m.CLOSED, "round over")
    if faults:
        raise BenchError(f"{len(faults)} faults: {faults}")
    bench.finish("close_meets_trigger")


@cocotb.test()
async def test_abort_meets_trigger(dut):
    """An abort written around a trigger refuses it, force-aborts it or follows it; RST at SND.NXT."""
    bench = await started(dut, 76, raw_axil=True, pacing=False)
    await bench.load_template(0, 0, message(64, 6))
    faults = []
    outcomes = set()
    for index, offset in enumerate(list(range(-8, 2, 3)) + list(range(20, 32))):
        await bench.open_session(0, isn=m.seq_add(WRAP_ISN, 0x10000 * index), peer_isn=WRAP_PEER_ISN,
                                 peer_window=8000)
        start = bench.cycle + 12
        write = bench.raw_request("write", m.REG_COMMAND, (m.CMD_ABORT << 28), start=start + offset)
        await bench.wait_until(lambda: bench.cycle >= start - 1, 50, "the trigger cycle")
        trigger = bench.trigger(0, 0, decisions={2: "commit"})
        await write["event"].wait()
        results = await bench.wait_results(1, timeout=300)
        await bench.settle()
        results += bench.new_results()
        frames = bench.new_frames()
        codes = [r.code for r in results]
        code, order = bench.model.accept_order(0, 0)
        want = []
        if codes == [m.REFUSED_STATE]:
            expected = [(m.REFUSED_STATE, 0, order.seq, 64)]
        else:
            order.decide(True)
            if codes[0] == m.FORCED_RESET:
                order.reset()
            else:
                want.append(order.frame())
            expected = order.results()
            bench.model.order_end(order)
        bench.model.count_results(expected)
        want.append(bench.model.rst_abort_frame(0))
        bench.model.host_abort(0)
        outcomes.add(tuple(codes))
        relative = max(write["aw_cycle"], write["w_cycle"]) - trigger.cycle
        dut._log.info("abort taken %d cycles after the handshake: %s in cycles %s, frames %s", relative, codes,
                      [r.cycle - trigger.cycle for r in results],
                      [(f.status, f.beats, f.end_cycle - trigger.cycle) for f in bench.tx.frames[-2:]])
        if [r.key() for r in results] != expected:
            faults.append(f"abort at {relative}: results {[r.key() for r in results]}, expected {expected}")
        if [f.data for f in frames] != want:
            seqs = [hex(m.parse_frame(f.data).seq) for f in frames]
            faults.append(f"abort at {relative}: passed frames at {seqs} differ from the model's"
                          f" {[hex(m.parse_frame(w).seq) for w in want]} (an ABORTED order must end with tuser)")
        await bench.expect_state(0, m.CLOSED, "round over")
    dut._log.info("outcomes seen: %s", sorted(outcomes))
    if faults:
        raise BenchError(f"{len(faults)} faults: {faults}")
    bench.finish("abort_meets_trigger")


@cocotb.test()
async def test_reopen_meets_old_connection(dut):
    """After an abort, a reopen on the same ports is answered with an old ACK, sends RST and waits."""
    bench = await started(dut, 77)
    await bench.open_session(0, isn=WRAP_ISN, peer_isn=WRAP_PEER_ISN, peer_window=8000)
    await bench.load_template(0, 0, message(64, 7))
    await bench.run_order(0, 0)
    old_ack = bench.model.sessions[0].snd_nxt
    await bench.abort(0)

    # Answer from the old connection
    new_isn = m.seq_add(WRAP_ISN, 0x40000000)
    await bench.start_open(0, new_isn)
    await bench.expect_frame(bench.model.syn_frame(0), "SYN")
    await bench.peer_send(0, m.ACK, seq=WRAP_PEER_ISN + 1, ack=old_ack, note="ACK of the old connection")
    await bench.expect_state(0, m.SYN_SENT, "after the old ACK")

    # Answer with a SYN-ACK
    await bench.peer_send(0, m.SYN | m.ACK, seq=WRAP_PEER_ISN + 0x1000, ack=m.seq_add(new_isn, 1), window=8000,
                          options=m.options_syn(1460, None), note="SYN-ACK")
    bench.peers[0].seq = WRAP_PEER_ISN + 0x1001
    await bench.expect_state(0, m.ESTABLISHED, "after the SYN-ACK")
    await bench.run_order(0, 0)
    await bench.check_status((0,), "after the reopen")
    await bench.check_counters(0, "after the reopen")
    bench.finish("reopen_old_connection")


# Cycles from the old segment's first beat to the abort write
REOPEN_LEAD = 20
NEW_ISN = 0x40000000
NEW_PEER_ISN = 0x00900000


async def reopen_around_segment(bench, payload_length, race, isn):
    """Abort session 0 and open it to the old remote port + 100, with an in-order segment of the old
    connection started REOPEN_LEAD cycles before the abort (race) or sent once the open is done.

    Returns the new peer and the faults in what the segment caused, checked against the model.
    """
    old = bench.peers[0]
    new = Peer(0, old.remote_mac, old.remote_ip, old.remote_port + 100, old.local_port, window=8000)
    frame = bench.peer_frame(0, m.ACK | m.PSH, payload=message(payload_length, 9))
    await bench.write_open_registers(new, isn)

    # Abort and reopen, with the old segment already on the line in the race
    sent = None
    lookup = None
    if race:
        sent = bench.rx.send(frame, gap=0)
        await bench.cycles(REOPEN_LEAD)
        if not 0 <= sent.start_cycle <= bench.cycle - 11:
            raise BenchError(f"cycle {bench.cycle}: the old segment's beat 11 has not passed before the abort")
        lookup = bench.model.lookup_at_beat_11(frame)
    _, rst = await bench.command_checked(m.CMD_ABORT, 0, expect=m.CMD_DONE)
    aborted = bench.cycle
    bench.peers[0] = new
    await bench.command_checked(m.CMD_OPEN, 0, expect=m.CMD_DONE)
    opened = bench.cycle
    await bench.wait_until(lambda: len(bench.tx.passed()) >= bench.frame_cursor + 2, 2000, "the RST and the SYN")
    frames = bench.new_frames()
    bench.compare_frames(frames, [rst, bench.model.syn_frame(0)])
    if not race:
        sent = bench.rx.send(frame, gap=0)
    await bench.settle()
    bench.log.info("%d-byte segment of port %d: beats in cycles %d to %d, abort done in cycle %d, open done in"
                   " cycle %d, RST and SYN ended in cycles %d and %d", len(frame), old.remote_port,
                   sent.start_cycle, sent.end_cycle, aborted, opened, frames[0].end_cycle, frames[1].end_cycle)

    # Take the segment in the model at its last beat
    counted = [bench.model.counter(0, c) for c in (m.SEGMENTS_DROPPED, m.SEGMENTS_RECEIVED)]
    outcome = bench.model.receive(frame, lookup=lookup)
    if outcome.drop != m.DROP_NO_SESSION:
        raise BenchError(f"the model drops the old connection's segment with reason {outcome.drop}, not"
                         f" DROP_NO_SESSION")
    faults = []
    faults += await check_race_counters(bench, 0, counted, 1 if race else 0)
    for reason in m.DROP_REASONS:
        value = (await bench.read(m.REG_DROP_COUNT + 4 * (reason - 1)))[1]
        if value != bench.model.drop_counts[reason]:
            faults.append(f"DROP_COUNT reason {reason} reads {value}, expected {bench.model.drop_counts[reason]}")
    extra = bench.new_frames()
    if extra:
        faults.append(f"frames after the SYN {[frame_text(f) for f in extra]}, expected none")
    packets = bench.new_host_packets()
    if packets:
        faults.append(f"host packets {[(p.dest, len(p.data)) for p in packets]}, expected none")
    bench.log.info("cycle %d: old segment checked, %d faults", bench.cycle, len(faults))
    return new, sent, opened, faults


async def check_race_counters(bench, session, counted, dropped, received=0):
    """Check that the model added dropped to SEGMENTS_DROPPED and received to SEGMENTS_RECEIVED since
    counted was taken, and that the session's two counters read as the model's; return the faults."""
    faults = []
    for counter, before, step in zip((m.SEGMENTS_DROPPED, m.SEGMENTS_RECEIVED), counted, (dropped, received)):
        name = m.COUNTER_NAMES[counter]
        expected = bench.model.counter(session, counter)
        if expected != before + step:
            raise BenchError(f"the model's {name} went from {before} to {expected}, the test expected +{step}")
        value = (await bench.read(m.COUNTER_BASE + 64 * session + 4 * counter))[1]
        bench.log.info("cycle %d: session %d %s reads %d, model %d", bench.cycle, session, name, value, expected)
        if value != expected:
            faults.append(f"session {session} {name} {value}, expected {expected}")
    return faults


async def establish_reopened(bench, new, isn, peer_isn):
    """Answer the new connection's SYN, run an order on it and check its registers and counters."""
    await bench.establish_new_connection(0, new, isn, peer_isn)
    await bench.check_counters(0, "new connection")
    await bench.check_drop_counts("new connection")


@cocotb.test()
async def test_reopen_during_received_segment(dut):
    """An old connection's segment of 1,400 payload bytes, started before an abort and a reopen on a new
    remote port, ends after the open is done and is dropped for no session with no frame to the new port."""
    bench = await started(dut, 78)
    await bench.open_session(0, isn=ISN, peer_isn=PEER_ISN, peer_window=8000)
    await bench.load_template(0, 0, message(64, 8))
    new, sent, opened, faults = await reopen_around_segment(bench, 1400, True, NEW_ISN)
    if sent.end_cycle <= opened:
        raise BenchError(f"the old segment ended in cycle {sent.end_cycle}, before the open was done in cycle"
                         f" {opened}, so the race was not reached")
    if faults:
        raise BenchError("old segment looked up before the abort and decided after the reopen: "
                         + "; ".join(faults))
    await establish_reopened(bench, new, NEW_ISN, NEW_PEER_ISN)
    await bench.check_status((0,), "after the reopen")
    bench.finish("reopen_during_received_segment")


@cocotb.test()
async def test_reopen_around_received_segment(dut):
    """An old connection's segment sent after the reopen, or one of 200 payload bytes ending between the
    abort and the open, is dropped for no session with no frame to the new port."""
    bench = await started(dut, 79)
    await bench.open_session(0, isn=ISN, peer_isn=PEER_ISN, peer_window=8000)
    await bench.load_template(0, 0, message(64, 8))
    faults = []

    # Send the old segment after the open
    new, _, _, found = await reopen_around_segment(bench, 1400, False, NEW_ISN)
    faults += [f"segment after the open: {text}" for text in found]
    await establish_reopened(bench, new, NEW_ISN, NEW_PEER_ISN)

    # Race a short segment of the connection just opened
    isn = m.seq_add(NEW_ISN, 0x10000000)
    new, sent, opened, found = await reopen_around_segment(bench, 200, True, isn)
    if sent.end_cycle >= opened:
        faults.append(f"the 254-byte frame ended in cycle {sent.end_cycle}, not before the open in cycle {opened}")
    faults += [f"254-byte frame in the race: {text}" for text in found]

    await establish_reopened(bench, new, isn, m.seq_add(NEW_PEER_ISN, 0x10000))
    if faults:
        raise BenchError(f"{len(faults)} faults: {faults}")
    await bench.check_status((0,), "after the reopens")
    bench.finish("reopen_around_received_segment")


# Segments that meet a CLOSED write and a reopen of their session

OLD_PORT = 5000
NEW_PORT = 6000
RACE_PAYLOAD = 1460

# Cycles from the last beat of an accepted RST to its session reset
RST_RESET_DELAY = 13

# Cycles from a COMMAND write handshake of an abort to its session reset
ABORT_RESET_DELAY = 5

# Frame length of a train segment: a bare ACK with Ethernet padding, 379 beats
TRAIN_BYTES = 1514

# Train start shifts of successive rounds, in cycles, which spread the close across a segment's beats
RACE_SHIFTS = (0, 126, 252, 63)


def padded(frame, length):
    return frame + bytes(length - len(frame))


def moved_peer(old, port):
    return Peer(0, old.remote_mac, old.remote_ip, port, old.local_port, window=8000)


async def raw_access(bench, kind, addr, data=0, start=None):
    """Run one AXI4-Lite access from cycle start (now by default) and return its record."""
    op = bench.raw_request(kind, addr, data, start=bench.cycle if start is None else start)
    await op["event"].wait()
    return op


def handshake(op):
    return max(op["aw_cycle"], op["w_cycle"])


async def write_lead(bench):
    """Cycles from presenting a write on an idle AXI4-Lite port to its handshake, from a write of zero to
    ERROR_STATUS, which changes nothing."""
    bench.model.write(m.REG_ERROR_STATUS, 0)
    start = bench.cycle + 2
    op = await raw_access(bench, "write", m.REG_ERROR_STATUS, 0, start=start)
    return handshake(op) - start


async def wait_command_done(bench, timeout=600):
    """Poll COMMAND_STATUS until busy clears; return the result and the cycle of the read that saw it."""
    start = bench.cycle
    while bench.cycle - start < timeout:
        op = await raw_access(bench, "read", m.REG_COMMAND_STATUS)
        if not op["data"] & 1:
            return (op["data"] >> 8) & 0xF, op["r_cycle"]
    raise BenchError(f"cycle {bench.cycle}: COMMAND still busy after {timeout} cycles")


def sent_frame(bench, data):
    """The last receive frame with these bytes that has ended."""
    for frame in reversed(bench.rx.sent):
        if frame.data == data:
            return frame
    raise BenchError("the receive frame was never sent")


async def check_race_end(bench, frames, what):
    """Compare the transmitted frames, host stream, drop counts and session 0's counters with the model."""
    await bench.settle()
    try:
        bench.compare_frames(bench.new_frames(), frames)
    except BenchError as error:
        raise BenchError(f"{what}: {error}") from None
    packets = bench.new_host_packets()
    if packets:
        raise BenchError(f"{what}: host packets {[(p.dest, len(p.data)) for p in packets]}, expected none")
    await bench.check_drop_counts(what)
    await bench.check_counters(0, what)


async def abort_reopen_round(bench, abort_at, open_at, new, isn):
    """Abort session 0 and open it to new with COMMAND write handshakes in cycles abort_at and open_at,
    counted from the first beat of an in-order segment of 1,400 payload bytes of the old connection."""
    old = bench.peers[0]
    await bench.write_open_registers(new, isn)
    frame = bench.peer_frame(0, m.ACK | m.PSH, payload=message(1400, abort_at & 0xFF))
    lead = await write_lead(bench)
    start = bench.cycle + 8
    bench.send_at(start, frame)
    abort = bench.raw_request("write", m.REG_COMMAND, m.CMD_ABORT << 28, start=start + abort_at - lead)
    reopen = bench.raw_request("write", m.REG_COMMAND, m.CMD_OPEN << 28, start=start + open_at - lead)
    what = f"abort in cycle {abort_at}, open in cycle {open_at}, port {old.remote_port} to {new.remote_port}"

    # Apply the lookup in beat 11, the abort and the open to the model
    lookup = bench.model.lookup_at_beat_11(frame)
    counted = [bench.model.counter(0, c) for c in (m.SEGMENTS_DROPPED, m.SEGMENTS_RECEIVED)]
    rst = bench.model.rst_abort_frame(0)
    bench.model.command(m.CMD_ABORT << 28)
    expected = bench.model.command(m.CMD_OPEN << 28)
    syn = bench.model.syn_frame(0)
    bench.peers[0] = new

    # Check the handshakes and the open's result
    await abort["event"].wait()
    await reopen["event"].wait()
    result, done = await wait_command_done(bench)
    placed = (handshake(abort) - start, handshake(reopen) - start)
    if placed != (abort_at, open_at):
        raise BenchError(f"{what}: COMMAND write handshakes in cycles {placed}")
    if result != expected:
        raise BenchError(f"{what}: open answered {result}, model {expected}")
    await bench.wait_until(bench.rx.idle, 1000, "the old segment")
    sent = sent_frame(bench, frame)
    if sent.start_cycle != start or sent.end_cycle != start + (len(frame) + 3) // 4 - 1:
        raise BenchError(f"{what}: segment beats in cycles {sent.start_cycle} to {sent.end_cycle}, not from {start}"
                         f" with no idle cycle")
    closed = handshake(abort) + ABORT_RESET_DELAY
    bench.log.info("%s: segment beats in cycles %d to %d, abort reset in cycle %d, open done by cycle %d",
                   what, sent.start_cycle, sent.end_cycle, closed, done)
    if not sent.start_cycle + 11 <= closed <= sent.end_cycle + 4 or done >= sent.end_cycle:
        raise BenchError(f"{what}: race not reached (beat 11 in cycle {sent.start_cycle + 11}, reset in cycle"
                         f" {closed}, open done by cycle {done}, last beat in cycle {sent.end_cycle})")

    # Take the segment at its last beat
    outcome = bench.model.receive(frame, lookup=lookup)
    if outcome.drop != m.DROP_NO_SESSION:
        raise BenchError(f"{what}: the model drops the segment with reason {outcome.drop}")
    await check_race_end(bench, [rst, syn], what)
    faults = await check_race_counters(bench, 0, counted, 1)
    if faults:
        raise BenchError(f"{what}: " + "; ".join(faults))


@cocotb.test()
async def test_reopen_during_segment_exact_cycles(dut):
    """A 1,400-byte segment from port 5000 meets an abort in cycle 21, 120 or 250 of it and an open to port
    6000 13 cycles later, and is dropped for no session with no frame, counted as dropped by session 0."""
    bench = await started(dut, 81, raw_axil=True, pacing=False)
    bench.peers[0] = Peer(0, REMOTE_MAC, REMOTE_IP_BASE, OLD_PORT, LOCAL_PORT_BASE, window=8000)
    await bench.open_session(0, isn=ISN, peer_isn=PEER_ISN, peer_window=8000)
    await bench.load_template(0, 0, message(64, 10))
    for index, abort_at in enumerate((21, 120, 250)):
        isn = m.seq_add(NEW_ISN, 0x01000000 * index)
        peer_isn = m.seq_add(NEW_PEER_ISN, 0x01000000 * index)
        old = bench.peers[0]
        new = moved_peer(old, NEW_PORT)
        await abort_reopen_round(bench, abort_at, abort_at + 13, new, isn)
        await establish_reopened(bench, new, isn, peer_isn)
        bench.log.info("cycle %d: round with the abort in cycle %d done", bench.cycle, abort_at)

        # Take session 0 back to port 5000
        await bench.abort(0)
        bench.peers[0] = moved_peer(new, OLD_PORT)
        await bench.open_session(0, isn=m.seq_add(ISN, 0x01000000 * (index + 1)), peer_isn=PEER_ISN,
                                 peer_window=8000)
    await bench.check_status((0,), "after the rounds")
    bench.finish("reopen_during_segment_exact_cycles")


@cocotb.test()
async def test_reopen_same_port_during_segment(dut):
    """An abort and an open to the same remote port while a segment of the old connection is received:
    the key is the same, and the segment is still dropped for no session."""
    bench = await started(dut, 82, raw_axil=True, pacing=False)
    bench.peers[0] = Peer(0, REMOTE_MAC, REMOTE_IP_BASE, OLD_PORT, LOCAL_PORT_BASE, window=8000)
    await bench.open_session(0, isn=ISN, peer_isn=PEER_ISN, peer_window=8000)
    await bench.load_template(0, 0, message(64, 11))
    for index, abort_at in enumerate((21, 250)):
        isn = m.seq_add(NEW_ISN, 0x01000000 * index)
        peer_isn = m.seq_add(NEW_PEER_ISN, 0x01000000 * index)
        new = moved_peer(bench.peers[0], OLD_PORT)
        await abort_reopen_round(bench, abort_at, abort_at + 13, new, isn)
        await establish_reopened(bench, new, isn, peer_isn)
        bench.log.info("cycle %d: same-port round with the abort in cycle %d done", bench.cycle, abort_at)
    await bench.check_status((0,), "after the rounds")
    bench.finish("reopen_same_port_during_segment")


@cocotb.test()
async def test_reopen_after_peer_rst_during_segment(dut):
    """A peer RST followed with no gap by a segment of 1,460 payload bytes, whose beat 11 comes before the
    RST's reset, and an open to a new port as soon as the session is CLOSED: the segment is dropped for no
    session with no frame, counted as dropped by session 0."""
    bench = await started(dut, 83, raw_axil=True, pacing=False)
    await bench.open_session(0, isn=ISN, peer_isn=PEER_ISN, peer_window=8000)
    await bench.load_template(0, 0, message(64, 12))
    new = moved_peer(bench.peers[0], bench.peers[0].remote_port + 100)
    await bench.write_open_registers(new, NEW_ISN)

    # Pad the RST to 16 beats, so the segment follows with no idle cycle 16 cycles after its first beat
    rst = padded(bench.peer_frame(0, m.RST | m.ACK), 64)
    segment = bench.peer_frame(0, m.ACK | m.PSH, payload=message(RACE_PAYLOAD, 12))
    lead = await write_lead(bench)
    start = bench.cycle + 8
    bench.send_at(start, rst)
    bench.send_at(start + 16, segment)
    closed = start + 15 + RST_RESET_DELAY
    reopen = bench.raw_request("write", m.REG_COMMAND, m.CMD_OPEN << 28, start=closed + 1 - lead)

    # Apply the segment's lookup, the RST and the open to the model
    lookup = bench.model.lookup_at_beat_11(segment)
    counted = [bench.model.counter(0, c) for c in (m.SEGMENTS_DROPPED, m.SEGMENTS_RECEIVED)]
    if not bench.model.receive(rst).closed:
        raise BenchError("the model does not accept the RST")
    expected = bench.model.command(m.CMD_OPEN << 28)
    syn = bench.model.syn_frame(0)
    bench.peers[0] = new

    # Check that the race is reached
    await reopen["event"].wait()
    result, done = await wait_command_done(bench)
    if result != expected:
        raise BenchError(f"open answered {result}, model {expected}")
    await bench.wait_until(bench.rx.idle, 1000, "the segment")
    rst_sent, segment_sent = sent_frame(bench, rst), sent_frame(bench, segment)
    closed = rst_sent.end_cycle + RST_RESET_DELAY
    bench.log.info("RST beats in cycles %d to %d, reset in cycle %d; segment beats in cycles %d to %d; open"
                   " handshake in cycle %d, done by cycle %d", rst_sent.start_cycle, rst_sent.end_cycle, closed,
                   segment_sent.start_cycle, segment_sent.end_cycle, handshake(reopen), done)
    if segment_sent.start_cycle != rst_sent.end_cycle + 1 or segment_sent.end_cycle - segment_sent.start_cycle \
            != (len(segment) + 3) // 4 - 1:
        raise BenchError("the segment did not follow the RST with no gap and no idle beat")
    if not segment_sent.start_cycle + 11 < closed < handshake(reopen) or done >= segment_sent.end_cycle:
        raise BenchError("race not reached: the segment's beat 11 must come before the reset and its last beat"
                         " after the open")

    # Take the segment at its last beat
    outcome = bench.model.receive(segment, lookup=lookup)
    if outcome.drop != m.DROP_NO_SESSION:
        raise BenchError(f"the model drops the segment with reason {outcome.drop}")
    what = "segment after a peer RST and a reopen"
    await check_race_end(bench, [syn], what)
    faults = await check_race_counters(bench, 0, counted, 1, received=1)
    if faults:
        raise BenchError(f"{what}: " + "; ".join(faults))
    await bench.check_status((0,), what)
    await establish_reopened(bench, new, NEW_ISN, NEW_PEER_ISN)
    bench.finish("reopen_after_peer_rst_during_segment")


class Train:
    """Copies of one frame back to back on s_axis_rx, with one always queued behind the frame on the line."""

    def __init__(self, bench, frame):
        self.bench = bench
        self.frame = frame
        self.sent = []
        self.running = True
        cocotb.start_soon(self._feed())

    async def _feed(self):
        while self.running:
            if not self.bench.rx.queue:
                self.sent.append(self.bench.rx.send(self.frame, gap=0))
            await self.bench.cycles(1)

    async def stop(self):
        self.running = False
        await self.bench.wait_until(self.bench.rx.idle, 2000, "the end of the train")


async def poll_closed(bench, timeout):
    """Read session 0's state back to back until it is CLOSED.

    Returns the AR cycle of the last read that saw another state (None if the first read saw CLOSED) and
    the R cycle of the first read that saw CLOSED, which bound the cycle of the CLOSED write.
    """
    start = bench.cycle
    low = None
    while bench.cycle - start < timeout:
        op = await raw_access(bench, "read", m.SESSION_BASE)
        if op["data"] & 0xF == m.CLOSED:
            return low, op["r_cycle"]
        low = op["ar_cycle"]
    raise BenchError(f"cycle {bench.cycle}: session 0 not CLOSED after {timeout} cycles")


async def close_during_train(bench, frame, close, new, isn, what):
    """Send frame back to back while session 0 is about to close, open the session to new as soon as it
    reads CLOSED, and check the outcome against the model.

    close applies the closing event to the model and returns the frames it sends. Returns True when the race
    was reached: a segment with beat 11 before the CLOSED write and its last beat after the open was done.
    """
    await bench.write_open_registers(new, isn)
    counted = [bench.model.counter(0, c) for c in (m.SEGMENTS_DROPPED, m.SEGMENTS_RECEIVED)]
    train = Train(bench, frame)
    low, high = await poll_closed(bench, int(20 * CYCLES_PER_US))
    reopen = await raw_access(bench, "write", m.REG_COMMAND, m.CMD_OPEN << 28)
    result, done = await wait_command_done(bench)
    await train.stop()
    bench.log.info("%s: CLOSED written in cycles %s to %d, open handshake in cycle %d, done by cycle %d, %d train"
                   " segments", what, low, high, handshake(reopen), done, len(train.sent))

    # Order the lookups, decisions and the close; a close within a cycle of either cannot be placed
    events = []
    for index, sent in enumerate(train.sent):
        events.append((sent.start_cycle + 11, 0, index))
        events.append((sent.end_cycle + 4, 2, index))
    ambiguous = low is None or any(low - 1 <= cycle <= high + 1 for cycle, _, _ in events)
    events.append((high, 1, -1))
    lookups = {}
    raced = []
    expected_frames = []
    for cycle, kind, index in sorted(events):
        if kind == 0:
            lookups[index] = bench.model.lookup_at_beat_11(frame)
        elif kind == 1:
            expected_frames += close()
            expected = bench.model.command(m.CMD_OPEN << 28)
            expected_frames.append(bench.model.syn_frame(0))
            bench.peers[0] = new
        else:
            outcome = bench.model.receive(frame, lookup=lookups[index])
            if outcome.drop == m.DROP_NO_SESSION and outcome.session == 0:
                raced.append(train.sent[index])
    if result != expected:
        raise BenchError(f"{what}: open answered {result}, model {expected}")
    received = sum(1 for sent in train.sent if sent.end_cycle + 4 < high)

    if ambiguous:
        # Clear the receive counts unchecked, because the close cannot be placed against the segments
        bench.log.info("%s: the CLOSED write is too near a segment's beat 11 or decision to order them, so"
                       " the receive counters are cleared unchecked and the round does not count", what)
        await bench.settle()
        bench.compare_frames(bench.new_frames(), expected_frames)
        for counter in (m.SEGMENTS_DROPPED, m.SEGMENTS_RECEIVED):
            await bench.write_checked(m.COUNTER_BASE + 4 * counter, 0)
        for reason in (m.DROP_NO_SESSION,):
            await bench.write_checked(m.REG_DROP_COUNT + 4 * (reason - 1), 0)
        await bench.check_counters(0, what)
        return False
    await check_race_end(bench, expected_frames, what)
    faults = await check_race_counters(bench, 0, counted, len(raced), received)
    if faults:
        raise BenchError(f"{what}: " + "; ".join(faults))
    await bench.check_status((0,), what)
    if len(raced) != 1:
        bench.log.info("%s: no segment had its beat 11 before the CLOSED write and its decision after it", what)
        return False
    segment = raced[0]
    reached = segment.start_cycle + 11 < low and segment.end_cycle > done
    bench.log.info("%s: raced segment beats in cycles %d to %d, %s", what, segment.start_cycle, segment.end_cycle,
                   "race reached" if reached else "open done after its last beat")
    return reached


async def give_up_round(bench, new, isn, rto, shift):
    """Leave an order unacknowledged until the session gives up, with stale ACKs of the old connection back
    to back across the give-up; returns True when the race was reached."""
    _, order = await bench.run_order(0, 0)
    s = bench.model.sessions[0]
    resend = m.build_frame(s.remote_mac, bench.model.local_mac, bench.model.local_ip, s.remote_ip, s.local_port,
                           s.remote_port, order.seq, s.rcv_nxt, m.ACK | m.PSH, s.advertised_window(),
                           order.payload())
    await bench.expect_frame(resend, "resend", timeout=int((rto + 10) * CYCLES_PER_US))
    bench.model.count(0, m.RTO_TIMEOUTS)
    bench.model.count(0, m.SEGMENTS_RETRANSMITTED)
    resent = bench.cycle

    # Start the train and the polling 5 us before the earliest give-up, later by shift cycles
    stale = padded(bench.peer_frame(0, m.ACK, ack=m.seq_add(s.snd_una, -1)), TRAIN_BYTES)
    await bench.wait_until(lambda: bench.cycle >= resent + int((rto - 5) * CYCLES_PER_US) + shift,
                           int(rto * CYCLES_PER_US), "the train start")

    def close():
        bench.model.count(0, m.RTO_TIMEOUTS)
        return [bench.model.give_up(0)]

    return await close_during_train(bench, stale, close, new, isn,
                                    f"give-up of port {s.remote_port}, open to port {new.remote_port}")


async def race_rounds(bench, what, play_round):
    """Play rounds of a close across a train of old segments, each from a moved start and followed by an
    open to a new port, until one reaches the race; fail if none does."""
    for index, shift in enumerate(RACE_SHIFTS):
        isn = m.seq_add(NEW_ISN, 0x01000000 * index)
        new = moved_peer(bench.peers[0], bench.peers[0].remote_port + 100)
        reached = await play_round(new, isn, shift)
        await establish_reopened(bench, new, isn, m.seq_add(NEW_PEER_ISN, 0x01000000 * index))
        if reached:
            return
    raise BenchError(f"the race was not reached in {len(RACE_SHIFTS)} {what}")


@cocotb.test()
async def test_reopen_after_give_up_during_segment(dut):
    """Padded stale ACKs of the old connection back to back across a retransmission give-up, and an open
    to a new port as soon as the session reads CLOSED: the segment on the line is dropped for no session."""
    bench = await started(dut, 84, raw_axil=True, pacing=False)
    rto = 50
    for addr, value in ((m.REG_RTO_MIN, rto), (m.REG_RTO_MAX, rto), (m.REG_RTO_INITIAL, rto),
                        (m.REG_RETRY_LIMIT, 1)):
        await bench.write_checked(addr, value)
    await bench.open_session(0, isn=ISN, peer_isn=PEER_ISN, peer_window=8000)
    await bench.load_template(0, 0, message(64, 13))
    await race_rounds(bench, "give-ups", lambda new, isn, shift: give_up_round(bench, new, isn, rto, shift))
    bench.finish("reopen_after_give_up_during_segment")


async def time_wait_round(bench, new, isn, wait_us, shift):
    """Close session 0 into TIME_WAIT and let it expire with stale ACKs of the old connection back to back
    across the expiry; returns True when the race was reached."""
    await bench.close(0)
    await bench.peer_fin(0)
    fin_end = bench.rx.sent[-1].end_cycle
    await bench.expect_state(0, m.TIME_WAIT, "peer FIN")
    s = bench.model.sessions[0]
    stale = padded(bench.peer_frame(0, m.ACK, ack=m.seq_add(s.snd_una, -1)), TRAIN_BYTES)
    await bench.wait_until(lambda: bench.cycle >= fin_end + int((wait_us - 4) * CYCLES_PER_US) + shift,
                           int(wait_us * CYCLES_PER_US), "the train start")

    def close():
        bench.model.time_wait_expired(0)
        return []

    return await close_during_train(bench, stale, close, new, isn,
                                    f"TIME_WAIT end of port {s.remote_port}, open to port {new.remote_port}")


@cocotb.test()
async def test_reopen_after_time_wait_during_segment(dut):
    """Padded stale ACKs of the old connection back to back across the end of TIME_WAIT, and an open to a
    new port as soon as the session reads CLOSED: the segment on the line is dropped for no session."""
    bench = await started(dut, 85, raw_axil=True, pacing=False)
    wait_us = 20
    await bench.write_checked(m.REG_TIME_WAIT_TIME, wait_us)
    await bench.open_session(0, isn=ISN, peer_isn=PEER_ISN, peer_window=8000)
    await bench.load_template(0, 0, message(64, 14))
    await race_rounds(bench, "TIME_WAIT ends",
                      lambda new, isn, shift: time_wait_round(bench, new, isn, wait_us, shift))
    bench.finish("reopen_after_time_wait_during_segment")
