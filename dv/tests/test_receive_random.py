# Random receive tests

import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))

from rx_bench import DAMAGES, Bench, BenchError, damage_frame, m  # noqa: E402

STEPS = 60
KINDS = (("in_order", 30), ("overlap", 8), ("old", 6), ("ahead", 8), ("corrupt", 14), ("window", 8),
         ("rst_outside", 3), ("rst_inside", 3), ("syn", 2), ("ack_above", 3), ("no_ack", 2),
         ("burst", 6), ("order", 8), ("ack_data", 10))


def stream_byte(session, offset):
    return (offset * 31 + session * 101 + (offset >> 8)) & 0xFF


def stream(session, start, length):
    return bytes(stream_byte(session, start + i) for i in range(length))


class RandomReceive:
    """Random segments for a few sessions, each checked against the model once the block is quiet."""

    def __init__(self, bench, seed):
        self.bench = bench
        self.rng = random.Random(seed)
        self.base = {}
        self.counts = {}

    async def open(self):
        bench = self.bench
        sessions = sorted({0, bench.build.sessions - 1, 1})
        for session in sessions:
            peer_isn = self.rng.getrandbits(32)
            scale = self.rng.choice((None, 0, 3, 7))
            await bench.open_session(session, isn=self.rng.getrandbits(32), peer_isn=peer_isn,
                                     peer_window=self.rng.randrange(1, 65536), peer_scale=scale,
                                     window=self.rng.choice((4096, 65535, 300000)),
                                     scale=self.rng.choice((0, 2)))
            self.base[session] = m.seq_add(peer_isn, 1)
            length = self.rng.randrange(1, 201)
            await bench.load_template(session, 0, stream(session + 7, 0, length))
        return sessions

    def offset(self, session):
        return (self.bench.model.sessions[session].rcv_nxt - self.base[session]) & m.MASK32

    def segment(self, session, kind):
        """Return (seq, payload, flags, extra) for one random segment of the given kind."""
        rng = self.rng
        s = self.bench.model.sessions[session]
        rcv = self.offset(session)
        length = rng.choice((1, 2, 3, 4, rng.randrange(5, 64), rng.randrange(64, 600)))
        if kind == "overlap" and rcv > 0:
            back = rng.randrange(1, min(rcv, 200) + 1)
            start = rcv - back
            length = back + rng.randrange(1, 100)
        elif kind == "old" and rcv > 0:
            start = rcv - rng.randrange(1, min(rcv, 300) + 1)
            length = min(length, rcv - start)
        elif kind == "ahead":
            start = rcv + rng.randrange(1, 500)
        else:
            start = rcv
        payload = stream(session, start, length)
        return m.seq_add(self.base[session], start), payload, s

    async def step(self, index):
        bench = self.bench
        rng = self.rng
        session = rng.choice(sorted(self.base))
        kind = rng.choices([k for k, _ in KINDS], [w for _, w in KINDS])[0]
        self.counts[kind] = self.counts.get(kind, 0) + 1
        peer = bench.peers[session]
        peer.seq = bench.model.sessions[session].rcv_nxt
        seq, payload, s = self.segment(session, kind)
        note = f"step {index} {kind}"
        window = peer.window
        if kind in ("in_order", "overlap", "old", "ahead"):
            if rng.random() < 0.3:
                window = rng.randrange(0, 65536)
                peer.window = window
            await bench.peer_send(session, m.ACK | m.PSH, seq=seq, payload=payload, window=window,
                                  note=note)
        elif kind == "corrupt":
            damage = rng.choice(DAMAGES)
            frame, tuser = damage_frame(bench, damage, payload[:rng.randrange(1, 40)])
            outcome = await bench.peer_send(0, 0, frame=frame, tuser=tuser, note=f"{note} {damage}")
            if not outcome.drop:
                raise BenchError(f"model accepted a {damage} frame")
        elif kind == "window":
            peer.window = rng.choice((0, 1, 100, rng.randrange(65536)))
            await bench.peer_send(session, m.ACK, ack=s.snd_una, note=note)
            await bench.check_session(session, (m.SESSION_SND_WND, m.SESSION_CREDIT))
        elif kind == "rst_outside":
            where = m.seq_add(s.rcv_nxt, rng.choice((-1, -100, 0x20000000)))
            await bench.peer_send(session, m.RST, seq=where, ack=0, note=note)
        elif kind == "rst_inside":
            where = m.seq_add(s.rcv_nxt, rng.randrange(1, min(s.receive_window(), 4000)))
            await bench.peer_send(session, m.RST, seq=where, ack=0, note=note)
        elif kind == "syn":
            await bench.peer_send(session, m.SYN | m.ACK, note=note)
        elif kind == "ack_above":
            await bench.peer_send(session, m.ACK, ack=m.seq_add(s.snd_nxt, rng.randrange(1, 1 << 20)),
                                  payload=payload, note=note)
        elif kind == "no_ack":
            await bench.peer_send(session, 0, payload=payload, note=note)
        elif kind == "burst":
            await self.burst(session, index)
        elif kind == "order":
            await bench.run_order(session, 0, commit_cycle=rng.randrange(1, 11))
            await bench.check_session(session, (m.SESSION_SND_NXT, m.SESSION_CREDIT))
        elif kind == "ack_data":
            outstanding = (s.snd_nxt - s.snd_una) & m.MASK32
            ack = m.seq_add(s.snd_una, rng.choice((0, rng.randrange(0, outstanding + 1))))
            if rng.random() < 0.4:
                peer.window = rng.choice((0, 64, rng.randrange(65536)))
            await bench.peer_send(session, m.ACK, ack=ack, note=f"{note} ack +{(ack - s.snd_una) & m.MASK32}")
            await bench.check_session(session, (m.SESSION_SND_UNA, m.SESSION_SND_WND, m.SESSION_CREDIT))

    async def burst(self, session, index):
        """Send several in-order segments back to back and check the merged result."""
        bench = self.bench
        expected = []
        acked = False
        for part in range(self.rng.randrange(2, 6)):
            rcv = self.offset(session)
            payload = stream(session, rcv, self.rng.randrange(1, 200))
            bench.peers[session].seq = bench.model.sessions[session].rcv_nxt
            outcome = await bench.peer_send(session, m.ACK, payload=payload, check=False,
                                            note=f"step {index} burst {part}")
            expected.append((session, outcome.delivered))
            acked |= outcome.ack
        await bench.settle()
        got = [(p.dest, p.data) for p in bench.new_host_packets()]
        if got != expected:
            raise BenchError(f"burst delivered {[(d, len(x)) for d, x in got]}, expected "
                             f"{[(d, len(x)) for d, x in expected]}")
        frames = bench.new_frames()
        if acked and (not frames or frames[-1].data != bench.model.ack_frame(session)):
            bench.compare_frames(frames[-1:], [bench.model.ack_frame(session)])
        for frame in frames:
            seg = m.parse_frame(frame.data)
            if seg is None or seg.flags != m.ACK or not seg.tcp_checksum_ok:
                raise BenchError("burst drew a frame that is not a clean ACK")


async def run_random(dut, seed, line_rate=False, tx_backpressure=0.0):
    rng = random.Random(seed)
    bench = Bench(dut, seed=seed, host_ready=rng.choice((1.0, 0.7, 0.3)), tx_backpressure=tx_backpressure)
    if line_rate:
        bench.rx_gap = (5, 5)
        bench.rx_pad = True
        bench.rx_stall = 1 / 33
    await bench.start()
    await bench.configure()
    test = RandomReceive(bench, seed)
    sessions = await test.open()
    dut._log.info("seed %d: sessions %s open, host ready %.1f", seed, sessions, bench.host_ready)
    for index in range(STEPS):
        await test.step(index)
        if index % 10 == 9:
            for session in sessions:
                await bench.check_session(session)
            dut._log.info("seed %d: %d steps done, %s", seed, index + 1, test.counts)
    for session in sessions:
        await bench.check_session(session)
    bench.finish()


@cocotb.test()
@cocotb.parametrize(seed=[101, 202, 303])
async def test_receive_random(dut, seed):
    """Random receive traffic with errors on fixed seeds, checked against the model."""
    await run_random(dut, seed)


@cocotb.test()
@cocotb.parametrize(seed=[909])
async def test_receive_random_mac_backpressure(dut, seed):
    """Random receive traffic while the MAC refuses half the transmit beats."""
    await run_random(dut, seed, tx_backpressure=0.5)


@cocotb.test()
@cocotb.parametrize(seed=[606, 707])
async def test_receive_random_line_rate(dut, seed):
    """Random receive traffic padded to 60 bytes, 5 idle cycles apart, with MAC idle cycles inside frames."""
    await run_random(dut, seed, line_rate=True)


async def run_with_orders(dut, seed, steps=80):
    rng = random.Random(seed)
    bench = Bench(dut, seed=seed, host_ready=rng.choice((1.0, 0.5)), tx_backpressure=0.1)
    bench.fifo_room = True
    await bench.start()
    await bench.configure()
    model = bench.model
    sessions = (0, bench.build.sessions - 1)
    base = {}
    for session in sessions:
        peer_isn = rng.getrandbits(32)
        await bench.open_session(session, isn=rng.getrandbits(32), peer_isn=peer_isn, peer_window=65535,
                                 peer_scale=rng.choice((None, 2)))
        base[session] = m.seq_add(peer_isn, 1)
        await bench.load_template(session, 0, stream(session + 3, 0, rng.randrange(16, 129)))
    acks_seen = {s: {model.sessions[s].rcv_nxt} for s in sessions}
    nxt_seen = {s: {model.sessions[s].snd_nxt} for s in sessions}
    deliveries = []
    orders = []
    pending = None

    for step in range(steps):
        # Start the next order
        if pending is None and rng.random() < 0.7:
            session = rng.choice(sessions)
            code, order = model.accept_order(session, 0)
            if code is None:
                order.decide(True)
                bench.trigger(session, 0, decisions={rng.randrange(1, 11): "commit"})
                pending = order
            else:
                dut._log.info("step %d: model refuses an order on session %d with %d", step, session, code)

        # Send a few segments
        for _ in range(rng.randrange(0, 3)):
            session = rng.choice(sessions)
            s = model.sessions[session]
            peer = bench.peers[session]
            peer.seq = s.rcv_nxt
            offset = (s.rcv_nxt - base[session]) & m.MASK32
            kind = rng.choice(("in_order", "in_order", "ahead", "ack"))
            if kind == "ack":
                outcome = await bench.peer_send(session, m.ACK, check=False, note=f"step {step} ack")
            else:
                start = offset + (rng.randrange(1, 300) if kind == "ahead" else 0)
                payload = stream(session, start, rng.randrange(1, 300))
                outcome = await bench.peer_send(session, m.ACK | m.PSH, seq=m.seq_add(base[session], start),
                                                payload=payload, check=False, note=f"step {step} {kind}")
            if outcome.delivered:
                deliveries.append((session, outcome.delivered))
            acks_seen[session].add(s.rcv_nxt)
        await bench.cycles(rng.randrange(5, 60))

        # Collect order results
        for result in bench.new_results():
            if pending is None or [result.key()] != pending.results():
                raise BenchError(f"step {step}: result {result.key()}, expected "
                                 f"{pending.results() if pending else 'none'}")
            model.order_end(pending)
            nxt_seen[pending.session].add(model.sessions[pending.session].snd_nxt)
            orders.append(pending)
            pending = None

    # Finish and compare
    await bench.wait_until(lambda: pending is None or len(bench.results) > bench.result_cursor, 2000,
                           "the last result")
    for result in bench.new_results():
        if [result.key()] != pending.results():
            raise BenchError(f"last result {result.key()}, expected {pending.results()}")
        model.order_end(pending)
        nxt_seen[pending.session].add(model.sessions[pending.session].snd_nxt)
        orders.append(pending)
    await bench.settle()
    got = [(p.dest, p.data) for p in bench.new_host_packets()]
    if got != deliveries:
        raise BenchError(f"host packets {[(d, len(x)) for d, x in got]}, expected {[(d, len(x)) for d, x in deliveries]}")
    order_frames = []
    last_ack = {}
    for frame in bench.new_frames():
        seg = m.parse_frame(frame.data)
        session = next((s for s in sessions if bench.peers[s].remote_port == seg.dport), None)
        if session is None or not seg.tcp_checksum_ok or not seg.ip_checksum_ok:
            raise BenchError(f"frame to port {seg.dport} with bad checksum or unknown session")
        if seg.ack not in acks_seen[session] or seg.window != model.sessions[session].advertised_window():
            raise BenchError(f"frame acknowledges 0x{seg.ack:08x} with window {seg.window}")
        if seg.payload:
            order_frames.append((session, seg.seq, seg.payload))
        else:
            if seg.flags != m.ACK or seg.seq not in nxt_seen[session]:
                raise BenchError(f"ACK frame flags 0x{seg.flags:02x} seq 0x{seg.seq:08x}")
            last_ack[session] = seg.ack
    expected_orders = [(o.session, o.seq, o.payload()) for o in orders]

    # Duplicate ACKs here can draw a fast retransmit, which must resend committed bytes
    committed = {}
    for session, seq, payload in expected_orders:
        for i, byte in enumerate(payload):
            committed[(session, m.seq_add(seq, i))] = byte
    first_copies = []
    resent = 0
    for session, seq, payload in order_frames:
        if len(first_copies) < len(expected_orders) and (session, seq, payload) == expected_orders[len(first_copies)]:
            first_copies.append((session, seq, payload))
        elif all(committed.get((session, m.seq_add(seq, i))) == byte for i, byte in enumerate(payload)):
            resent += 1
        else:
            raise BenchError(f"session {session}: data frame at 0x{seq:08x} of {len(payload)} bytes is neither the"
                             f" next order nor committed bytes")
    if first_copies != expected_orders:
        raise BenchError(f"{len(first_copies)} order frames differ from {len(expected_orders)} expected")
    dut._log.info("seed %d: %d retransmitted data frames carried committed bytes", seed, resent)
    for session in sessions:
        if session in last_ack and last_ack[session] != model.sessions[session].rcv_nxt:
            raise BenchError(f"session {session}: last ACK 0x{last_ack[session]:08x}, RCV.NXT "
                             f"0x{model.sessions[session].rcv_nxt:08x}")
        await bench.check_session(session)
    dut._log.info("seed %d: %d orders, %d deliveries, ACKs checked", seed, len(orders), len(deliveries))
    bench.finish()


@cocotb.test()
@cocotb.parametrize(seed=[404, 505])
async def test_receive_with_orders(dut, seed):
    """Receive traffic overlapping orders on the line, with MAC and host backpressure."""
    await run_with_orders(dut, seed)


@cocotb.test()
@cocotb.parametrize(seed=[808])
async def test_receive_back_to_back(dut, seed):
    """Forty frames at line rate across sessions, good and broken, checked once the block is quiet."""
    rng = random.Random(seed)
    bench = Bench(dut, seed=seed, host_ready=0.8)
    bench.fifo_room = True
    bench.rx_gap = (5, 5)
    bench.rx_pad = True
    bench.rx_stall = 1 / 33
    await bench.start()
    await bench.configure()
    sessions = sorted({0, bench.build.sessions - 1})
    base = {}
    for session in sessions:
        peer_isn = rng.getrandbits(32)
        await bench.open_session(session, isn=rng.getrandbits(32), peer_isn=peer_isn, peer_window=30000)
        base[session] = m.seq_add(peer_isn, 1)
    model = bench.model
    deliveries = []
    acked = set()
    for index in range(40):
        session = rng.choice(sessions)
        s = model.sessions[session]
        bench.peers[session].seq = s.rcv_nxt
        offset = (s.rcv_nxt - base[session]) & m.MASK32
        kind = rng.choice(("data", "data", "data", "ack", "broken", "ahead"))
        if kind == "broken" and session == 0:
            frame, tuser = damage_frame(bench, rng.choice(DAMAGES), stream(0, offset, rng.randrange(1, 80)))
            outcome = await bench.peer_send(0, 0, frame=frame, tuser=tuser, check=False, note=f"{index} broken")
        elif kind == "ack":
            bench.peers[session].window = rng.randrange(65536)
            outcome = await bench.peer_send(session, m.ACK, check=False, note=f"{index} window")
        else:
            start = offset + (rng.randrange(1, 100) if kind == "ahead" else 0)
            payload = stream(session, start, rng.randrange(1, 400))
            outcome = await bench.peer_send(session, m.ACK | m.PSH, seq=m.seq_add(base[session], start),
                                            payload=payload, check=False, note=f"{index} {kind}")
        if outcome.delivered:
            deliveries.append((outcome.session, outcome.delivered))
        if outcome.ack:
            acked.add(outcome.session)
    await bench.settle()
    got = [(p.dest, p.data) for p in bench.new_host_packets()]
    if got != deliveries:
        raise BenchError(f"host packets {[(d, len(x)) for d, x in got]}, expected "
                         f"{[(d, len(x)) for d, x in deliveries]}")
    last = {}
    for frame in bench.new_frames():
        seg = m.parse_frame(frame.data)
        if seg.flags != m.ACK or not seg.tcp_checksum_ok:
            raise BenchError(f"unexpected frame flags 0x{seg.flags:02x}")
        last[seg.dport] = frame.data
    for session in acked:
        if last.get(bench.peers[session].remote_port) != model.ack_frame(session):
            raise BenchError(f"session {session}: last ACK differs from the model")
    for session in sessions:
        await bench.check_session(session)
    dut._log.info("%d deliveries in order, last ACKs match", len(deliveries))
    bench.finish()
