# Review finding tests for the order path, the receive FIFO and close

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))

from ctrl_bench import CYCLES_PER_US, CtrlBench, message  # noqa: E402
from rx_bench import BenchError, m  # noqa: E402

ISN = 0xFFFFF800
PEER_ISN = 0x01000000
ACK_BEATS = 14


async def started(dut, seed, raw_axil=False, **kwargs):
    bench = CtrlBench(dut, seed=seed, **kwargs)
    await bench.start(raw_axil=raw_axil)
    await bench.prepare()
    return bench


@cocotb.test()
async def test_ack_right_after_order_end(dut):
    """An ACK of an order's last byte that ends 1 to 20 cycles after that byte left advances SND.UNA."""
    bench = await started(dut, 71, pacing=False)
    await bench.open_session(0, isn=ISN, peer_isn=PEER_ISN, peer_window=60000)
    await bench.load_template(0, 0, message(64, 1))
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


@cocotb.test()
async def test_template_write_not_starved(dut):
    """A host write waits only for the orders in flight on its template, and later triggers are refused."""
    bench = await started(dut, 72, raw_axil=True)
    await bench.open_session(0, isn=ISN, peer_isn=PEER_ISN, peer_window=60000)
    await bench.load_template(0, 1, message(256, 2))
    triggers = [bench.trigger(0, 1, decisions={1: "commit"}) for _ in range(12)]
    await bench.wait_until(lambda: triggers[2].cycle >= 0, 2000, "three orders")

    # Write one template word while triggers keep coming
    write = bench.raw_request("write", m.TEMPLATE_BASE + 256 + 40, 0x5A5A5A5A, start=bench.cycle + 1)
    await write["event"].wait()
    await bench.wait_until(lambda: all(t.cycle >= 0 for t in triggers), 20000, "every trigger")
    await bench.settle()
    results = bench.new_results()
    frames = bench.new_frames()
    handshake = max(write["aw_cycle"], write["w_cycle"])
    accepted = [t for t in triggers if t.cycle < handshake + 3]
    refused = [t for t in triggers if t.cycle >= handshake + 3]
    dut._log.info("write handshake in cycle %d, response in %d; %d orders before it waits, %d triggers after",
                  handshake, write["b_cycle"], len(accepted), len(refused))

    # Predict the results from the model
    expected = []
    for _ in accepted:
        code, order = bench.model.accept_order(0, 1)
        order.decide(True)
        expected += order.results()
        bench.model.order_end(order)
    bench.model.write(m.TEMPLATE_BASE + 256 + 40, 0x5A5A5A5A)
    for _ in refused:
        code, seq, length = bench.model.launch_check(0, 1)
        expected.append((code, 0, seq, length))
    bench.model.count_results(expected)
    # Refusals are issued in cycle 3 of their trigger, ahead of the final results of older orders
    got = [r.key() for r in results]
    faults = []
    if sorted(got) != sorted(expected):
        faults.append(f"results {[r[0] for r in got]}, expected {[r[0] for r in expected]} in some order")
    last_end = max((f.end_cycle for f in frames), default=handshake)
    if write["b_cycle"] > last_end + 6:
        faults.append(f"write answered in cycle {write['b_cycle']}, last order frame ended in {last_end}")
    if len(frames) != len(accepted) or not refused:
        faults.append(f"{len(frames)} frames for {len(accepted)} accepted orders, {len(refused)} refused")
    dut._log.info("write answered %d cycles after the last order frame", write["b_cycle"] - last_end)
    await bench.expect_read(m.TEMPLATE_BASE + 256 + 40, "the written word")
    await bench.expect_read(m.DESC_BASE + 8 + 4, "valid cleared")
    await bench.check_counters(0, "after the write")
    if faults:
        raise BenchError("; ".join(faults))
    bench.finish("template_write")


async def find_packet_limit(bench, peer, acked):
    """Send more short packets until one is not acknowledged, then fail with the count taken."""
    taken = m.RX_FIFO_PACKETS + 1
    seq = m.seq_add(peer.seq, 6)
    for index in range(8):
        frame = bench.peer_frame(0, m.ACK | m.PSH, seq=seq, payload=message(6, 100 + index))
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
    peer, _ = await bench.open_session(0, isn=ISN, peer_isn=PEER_ISN, peer_window=8000)
    await bench.load_template(0, 0, message(40, 3))
    await bench.run_order(0, 0)
    s = bench.model.sessions[0]
    una_before = s.snd_una
    bench.host_stall = True
    for index in range(m.RX_FIFO_PACKETS):
        await bench.peer_send(0, m.ACK | m.PSH, ack=una_before, payload=message(6, index), note=f"packet {index}")
        peer.seq = m.seq_add(peer.seq, 6)

    # The segment that does not fit also acknowledges the order
    lost = message(6, 99)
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

    # Drain, then take the peer's retransmission
    bench.host_stall = False
    await bench.settle()
    packets = [p.data for p in bench.new_host_packets()]
    if packets != [message(6, i) for i in range(m.RX_FIFO_PACKETS)]:
        raise BenchError(f"host got {len(packets)} packets after the stall")
    bench.delivered_total = bench.host_bytes_out
    await bench.peer_send(0, m.ACK | m.PSH, payload=lost, note="retransmission")
    peer.seq = m.seq_add(peer.seq, 6)
    await bench.check_session(0)
    await bench.check_counters(0, "after the retransmission")
    bench.finish("fifo_packet_limit")


@cocotb.test()
async def test_close_into_zero_window(dut):
    """Close with the peer's window at 0: the FIN waits for a credit of 1 and the peer is never reset."""
    bench = await started(dut, 74)
    for addr, value in ((m.REG_RTO_MIN, 50), (m.REG_RTO_MAX, 50), (m.REG_RETRY_LIMIT, 2)):
        await bench.write_checked(addr, value)
    peer, _ = await bench.open_session(0, isn=ISN, peer_isn=PEER_ISN, peer_window=1000)
    await bench.load_template(0, 0, message(64, 4))
    await bench.run_order(0, 0)
    await bench.peer_send(0, m.ACK, window=0, note="window 0")
    s = bench.model.sessions[0]
    peer.window = 0

    # Close: the command completes at once and triggers are refused
    result = await bench.close(0, expect_fin=False)
    if result != m.CMD_DONE or bench.model.fin_due(0):
        raise BenchError(f"close answered {result}")
    await bench.expect_state(0, m.ESTABLISHED, "FIN waits")
    await bench.command_checked(m.CMD_CLOSE, 0, expect=m.CMD_DONE)
    await bench.run_order(0, 0)

    # Wait past the retry limit, answering zero-window probes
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

    # Open the window by one byte and take the FIN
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
        await bench.open_session(0, isn=m.seq_add(ISN, 0x10000 * index), peer_isn=PEER_ISN, peer_window=8000)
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
        await bench.open_session(0, isn=m.seq_add(ISN, 0x10000 * index), peer_isn=PEER_ISN, peer_window=8000)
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
    await bench.open_session(0, isn=ISN, peer_isn=PEER_ISN, peer_window=8000)
    await bench.load_template(0, 0, message(64, 7))
    await bench.run_order(0, 0)
    old_ack = bench.model.sessions[0].snd_nxt
    await bench.abort(0)

    # The peer answers the new SYN from its old connection
    new_isn = m.seq_add(ISN, 0x40000000)
    await bench.start_open(0, new_isn)
    await bench.expect_frame(bench.model.syn_frame(0), "SYN")
    await bench.peer_send(0, m.ACK, seq=PEER_ISN + 1, ack=old_ack, note="ACK of the old connection")
    await bench.expect_state(0, m.SYN_SENT, "after the old ACK")

    # Then it answers properly
    await bench.peer_send(0, m.SYN | m.ACK, seq=PEER_ISN + 0x1000, ack=m.seq_add(new_isn, 1), window=8000,
                          options=m.options_syn(1460, None), note="SYN-ACK")
    bench.peers[0].seq = PEER_ISN + 0x1001
    await bench.expect_state(0, m.ESTABLISHED, "after the SYN-ACK")
    await bench.run_order(0, 0)
    await bench.check_status((0,), "after the reopen")
    await bench.check_counters(0, "after the reopen")
    bench.finish("reopen_old_connection")
