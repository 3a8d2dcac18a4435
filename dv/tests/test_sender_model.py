# Retransmission, timer and peer model self-tests

import random
import sys
from fractions import Fraction
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb import model as m  # noqa: E402
from tb import sender_model as sm  # noqa: E402
from tb.peer import Peer, PeerOptions  # noqa: E402

ENGINE_MAC = 0x02C0A1000001
ENGINE_IP = 0x0A000001
PEER_MAC = 0x02E0C4000002
PEER_IP = 0x0A000002
ENGINE_PORT = 40000
PEER_PORT = 9000


@pytest.mark.parametrize("increment, modulus", [(64, 20625), (7, 10), (20624, 20625), (1, 2)])
def test_tick_matches_the_accumulator(increment, modulus):
    tick = sm.Tick(increment, modulus)
    phase, now = 0, 0
    for cycle in range(1, 50001):
        phase, now = tick.step(phase, now)
        assert now == tick.us(cycle)
    for us in (1, 2, 50, 100, 149):
        cycles = tick.cycles(us)
        assert tick.us(cycles) >= us > tick.us(cycles - 1)


def test_tick_reset_values_give_one_microsecond():
    tick = sm.Tick()
    assert tick.us(20625) == 64
    assert Fraction(sm.CLOCK_HZ * tick.increment, tick.modulus) == 1000000
    with pytest.raises(ValueError):
        sm.Tick(10, 10)


def test_timer_window_brackets_the_deadline():
    tick = sm.Tick()
    earliest, latest = tick.window(50)
    assert earliest == tick.cycles(49)
    assert latest == tick.cycles(53)
    assert tick.bounded and not sm.Tick(10000, 20625).bounded
    assert sm.Tick(10000, 20625).window(100)[1] is None


def rto_float(samples, minimum, maximum):
    """RFC 6298 in exact arithmetic."""
    srtt = rttvar = None
    rto = None
    for rtt in samples:
        if srtt is None:
            srtt, rttvar = Fraction(rtt), Fraction(rtt, 2)
        else:
            rttvar = Fraction(3, 4) * rttvar + Fraction(1, 4) * abs(srtt - rtt)
            srtt = Fraction(7, 8) * srtt + Fraction(1, 8) * rtt
        rto = min(max(srtt + max(1, 4 * rttvar), minimum), maximum)
    return rto


def test_rto_first_and_second_sample():
    rto = sm.RtoEstimator(initial=1000, minimum=50, maximum=1000000)
    assert rto.rto == 1000
    assert rto.sample(100) == 300
    assert (rto.srtt, rto.rttvar) == (100, 50)
    assert rto.sample(100) == 100 + 4 * 37.5
    assert rto.sample(200) == 112 + 4 * 53
    assert (rto.srtt, rto.rttvar) == (112.5, 53.0)
    assert sm.RtoEstimator(minimum=1, maximum=1 << 22).sample(1 << 21) == 3 * ((1 << 20) - 1)


def test_rto_registers_are_clamped():
    assert [sm.rto_register(v) for v in (0, 49, 50, 1000000, 1048575)] == [50, 50, 50, 1000000, 1000000]
    assert sm.RtoEstimator(initial=20, minimum=50, maximum=400).rto == 50


def test_rto_tracks_the_exact_estimator():
    rng = random.Random(5)
    for _ in range(200):
        samples = [rng.randrange(1, 5000) for _ in range(rng.randrange(1, 30))]
        rto = sm.RtoEstimator(minimum=1, maximum=1 << 30)
        for sample in samples:
            value = rto.sample(sample)
        exact = rto_float(samples, 1, 1 << 30)
        assert abs(value - exact) <= 2 + exact / 100, (samples, value, float(exact))


def test_rto_clamp_and_backoff():
    rto = sm.RtoEstimator(initial=50, minimum=50, maximum=200)
    assert rto.sample(3) == 50
    assert [rto.expire() for _ in range(4)] == [100, 200, 200, 200]
    rto.restart()
    assert rto.rto == 50
    assert sm.clamp_rto(10, 100, 50) == 50
    assert sm.rto_intervals(50, 200, 4) == [50, 100, 200, 200, 200]
    assert sm.probe_intervals(50, 400, 6) == [50, 100, 200, 400, 400, 400]


def test_keepalive_times_take_zero_as_one():
    assert sm.keepalive_times(100, 50, 3) == [100, 150, 200, 250]
    assert sm.keepalive_times(10, 0, 0) == [10, 11]


def test_go_back_segments_and_fin():
    assert sm.max_payload(1460, 1518) == 1460
    assert sm.max_payload(1460, 64) == 6
    assert sm.max_payload(64, 1518) == 64
    assert sm.go_back(100, 3100, False, 1460) == [("data", 100, 1460), ("data", 1560, 1460), ("data", 3020, 80)]
    assert sm.go_back(100, 701, True, 1460) == [("data", 100, 600), ("fin", 700, 0)]
    assert sm.go_back(100, 101, True, 1460) == [("fin", 100, 0)]
    wrapped = sm.go_back(0xFFFFFF00, 0x100, False, 300)
    assert [length for _, _, length in wrapped] == [300, 212]
    assert wrapped[1][1] == 0x2C


def test_classify():
    seg = m.Segment(0, 0, 0, 0, 0, 0, seq=99, ack=5, flags=m.ACK, window=10, payload=b"")
    assert sm.classify(seg, 100) == "probe"
    seg.seq = 100
    assert sm.classify(seg, 100) == "ack"
    seg.payload = b"x" * 10
    assert sm.classify(seg, 100) == "data"
    seg.seq = 90
    assert sm.classify(seg, 100) == "retransmit"
    seg.flags = m.ACK | m.FIN
    assert sm.classify(seg, 100) == "fin"


def test_stream_check_finds_faults():
    committed = bytes(range(200))
    check = sm.StreamCheck(first_seq=1000, committed=committed, size=64, fin_seq=1200)
    good = sm.SentSegment(0, 0, 1010, 0, m.ACK | m.PSH, 0, committed[10:74])
    check.data(good, retransmitted=True)
    assert check.faults == []
    check.data(sm.SentSegment(1, 1, 1010, 0, m.ACK | m.PSH, 0, committed[10:20] + b"\xff"), retransmitted=True)
    check.data(sm.SentSegment(2, 2, 1000, 0, m.ACK | m.PSH, 0, committed[0:100]), retransmitted=True)
    check.data(sm.SentSegment(3, 3, 1190, 0, m.ACK | m.PSH, 0, committed[190:200] + b"\x00"), retransmitted=True)
    assert len(check.faults) == 3


def test_delayed_ack_rules():
    rule = sm.DelayedAck(200, 1460)
    assert rule.arrive(100, True) == "delay"
    assert rule.arrive(1460, True) == "delay"
    assert rule.arrive(1460, True) == "now"
    rule.sent()
    assert rule.arrive(1460, True) == "delay"
    assert rule.arrive(10, False) == "now"
    assert rule.arrive(0, True, fin=True) == "now"
    assert sm.DelayedAck(0, 1460).arrive(10, True) == "now"


def engine_model(delack_time):
    e = m.EngineModel(m.LARGE)
    for address, value in ((m.REG_LOCAL_MAC_LO, ENGINE_MAC & m.MASK32), (m.REG_LOCAL_MAC_HI, ENGINE_MAC >> 32),
                           (m.REG_LOCAL_IP, ENGINE_IP), (m.REG_OPEN_REMOTE_MAC_LO, PEER_MAC & m.MASK32),
                           (m.REG_OPEN_REMOTE_MAC_HI, PEER_MAC >> 32), (m.REG_OPEN_REMOTE_IP, PEER_IP),
                           (m.REG_OPEN_PORTS, (PEER_PORT << 16) | ENGINE_PORT), (m.REG_OPEN_MSS, 200),
                           (m.REG_OPEN_RCV_WINDOW, 65535), (m.REG_OPEN_RCV_SCALE, 0), (m.REG_OPEN_ISN, 1000)):
        e.write(address, value)
    e.command((m.CMD_OPEN << 28) | 0)
    e.delack_time = delack_time
    syn_ack = m.build_frame(ENGINE_MAC, PEER_MAC, PEER_IP, ENGINE_IP, PEER_PORT, ENGINE_PORT, 5000, 1001,
                            m.SYN | m.ACK, 8192, options=m.options_syn(1460))
    assert e.receive(syn_ack).ack
    return e


def data_frame(seq, payload, flags=m.ACK):
    return m.build_frame(ENGINE_MAC, PEER_MAC, PEER_IP, ENGINE_IP, PEER_PORT, ENGINE_PORT, seq, 1001, flags, 8192,
                         payload=payload)


def test_model_delays_the_ack_of_in_order_payload():
    e = engine_model(200)
    out = e.receive(data_frame(5001, b"x" * 50))
    assert out.ack_delayed and not out.ack
    out = e.receive(data_frame(5051, b"y" * 200))
    assert out.ack_delayed and not out.ack
    out = e.receive(data_frame(5251, b"z" * 200))
    assert out.ack and not out.ack_delayed
    out = e.receive(data_frame(9000, b"w" * 10))
    assert out.ack
    out = e.receive(data_frame(5451, b"", m.ACK | m.FIN))
    assert out.ack
    assert engine_model(0).receive(data_frame(5001, b"x")).ack


def engine_frame(conn_seq, ack, flags, payload=b"", window=65535, options=b""):
    return m.build_frame(PEER_MAC, ENGINE_MAC, ENGINE_IP, PEER_IP, ENGINE_PORT, PEER_PORT, conn_seq, ack, flags,
                         window, payload=payload, options=options)


def connected_peer(options):
    peer = Peer(PEER_MAC, PEER_IP)
    peer.listen(PEER_PORT, options)
    peer.receive(engine_frame(1000, 0, m.SYN, options=m.options_syn(1460)), 0)
    conn = peer.connection(PEER_PORT)
    peer.receive(engine_frame(1001, m.seq_add(options.isn, 1), m.ACK), 1)
    peer.outbox.clear()
    return peer, conn


def test_peer_answers_probe_and_keepalive():
    peer, conn = connected_peer(PeerOptions(isn=7000))
    peer.receive(engine_frame(1001, 7001, m.ACK | m.PSH, b"a" * 10), 10)
    assert len(peer.outbox) == 1
    peer.outbox.clear()
    peer.receive(engine_frame(1010, 7001, m.ACK), 20)
    assert len(peer.outbox) == 1 and conn.probes_answered == 1
    ack = m.parse_frame(peer.outbox[0][1])
    assert ack.ack == 1011
    assert conn.errors == [] and peer.errors == []


def test_peer_buffer_closes_and_reopens_the_window():
    peer, conn = connected_peer(PeerOptions(isn=7000, window=1000, buffer=1000))
    seq = 1001
    for _ in range(15):
        peer.receive(engine_frame(seq, 7001, m.ACK | m.PSH, b"b" * 64), seq)
        seq += 64
    assert conn.window == 40
    assert m.parse_frame(peer.outbox[-1][1]).window == 40
    peer.read(conn, cycle=100)
    assert m.parse_frame(peer.outbox[-1][1]).window == 1000
    assert conn.delivered == b"b" * 960


def test_peer_delays_acks_and_answers_gaps_at_once():
    peer, conn = connected_peer(PeerOptions(isn=7000, ack_every=False, delack_cycles=500))
    peer.receive(engine_frame(1001, 7001, m.ACK | m.PSH, b"c" * 100), 10)
    assert peer.outbox == [] and conn.ack_due == 510
    peer.receive(engine_frame(1101, 7001, m.ACK | m.PSH, b"d" * 100), 20)
    assert len(peer.outbox) == 1 and conn.ack_due is None
    peer.receive(engine_frame(1301, 7001, m.ACK | m.PSH, b"e" * 100), 30)
    assert len(peer.outbox) == 2
    assert m.parse_frame(peer.outbox[-1][1]).ack == 1201
    peer.receive(engine_frame(1201, 7001, m.ACK | m.PSH, b"f" * 100), 40)
    assert m.parse_frame(peer.outbox[-1][1]).ack == 1401
    peer.receive(engine_frame(1401, 7001, m.ACK | m.PSH, b"g" * 10), 50)
    assert conn.ack_due == 550
    assert peer.poll(549) != [] and conn.ack_due == 550
    due = peer.poll(550)
    assert len(due) == 1 and m.parse_frame(due[0]).ack == 1411 and conn.ack_due is None
    assert conn.delivered == b"c" * 100 + b"d" * 100 + b"f" * 100 + b"e" * 100 + b"g" * 10


def test_peer_flags_a_changed_retransmission():
    peer, conn = connected_peer(PeerOptions(isn=7000))
    peer.receive(engine_frame(1001, 7001, m.ACK | m.PSH, b"h" * 20), 10)
    peer.receive(engine_frame(1001, 7001, m.ACK | m.PSH, b"h" * 19 + b"i"), 20)
    assert conn.errors and "differ" in conn.errors[0]


def test_fault_link_drop_hook_and_hold_time():
    from tb.peer import Faults
    link = Faults(random.Random(1), reorder=1.0, hold_cycles=10)
    link.drop_if = lambda frame: frame == b"drop"
    assert link.push(b"drop", 0) == []
    assert link.push(b"a", 0) == []
    assert link.flush(5) == []
    assert link.flush(10) == [b"a"]


def test_fault_link_targets_the_next_match():
    from tb.peer import DELAY, DROP, DUPLICATE, Faults, with_flags
    link = Faults(random.Random(1))
    syn = engine_frame(1000, 0, m.SYN)
    fin = engine_frame(1001, 7001, m.ACK | m.FIN)
    ack = engine_frame(1001, 7001, m.ACK)
    dropped = link.on_next(with_flags(m.SYN), DROP)
    copied = link.on_next(with_flags(m.ACK | m.FIN), DUPLICATE, 50)
    late = link.on_next(with_flags(m.ACK), DELAY, 30)
    assert link.push(ack, 5) == [] and late.cycle == 5
    assert link.push(syn, 10) == [] and dropped.cycle == 10
    assert link.push(syn, 20) == [syn]
    assert link.push(fin, 20) == [fin] and copied.cycle == 20
    assert link.next_release() == 35
    assert link.flush(34) == [] and link.flush(35) == [ack]
    assert link.flush(69) == [] and link.flush(70) == [fin]
    assert link.next_release() is None and link.targets == []
    assert [(cycle, action) for cycle, action, _ in link.events] == [(5, DELAY), (10, DROP), (20, DUPLICATE)]


def test_peer_resends_its_fin_and_passes_closing():
    peer, conn = connected_peer(PeerOptions(isn=7000))
    peer.rto_cycles = 100
    peer.send_fin(conn, cycle=10)
    assert conn.state == "FIN_WAIT_1" and m.parse_frame(peer.outbox[-1][1]).flags == m.ACK | m.FIN
    peer.outbox.clear()
    due = peer.poll(111)
    assert conn.state == "FIN_WAIT_1" and len(due) == 1
    assert m.parse_frame(due[0]).flags == m.ACK | m.FIN and m.parse_frame(due[0]).seq == 7001
    peer.receive(engine_frame(1001, 7001, m.ACK | m.FIN), 120)
    assert conn.state == "CLOSING"
    peer.receive(engine_frame(1002, 7002, m.ACK), 130)
    assert conn.state == "TIME_WAIT"
    assert conn.errors == [] and peer.errors == []


def test_peer_resends_syn_ack_and_answers_an_old_syn():
    peer = Peer(PEER_MAC, PEER_IP)
    peer.listen(PEER_PORT, PeerOptions(isn=7000))
    peer.rto_cycles = 100
    peer.receive(engine_frame(1000, 0, m.SYN, options=m.options_syn(1460)), 0)
    assert len(peer.poll(0)) == 1
    assert peer.poll(300) == []
    peer.resend_syn_ack = True
    due = peer.poll(301)
    assert len(due) == 1 and m.parse_frame(due[0]).flags == m.SYN | m.ACK
    peer.receive(engine_frame(1001, 7001, m.ACK), 310)
    conn = peer.connection(PEER_PORT)
    assert conn.state == "ESTABLISHED"
    peer.receive(engine_frame(1000, 0, m.SYN, options=m.options_syn(1460)), 320)
    reply = m.parse_frame(peer.outbox[-1][1])
    assert reply.flags == m.ACK and reply.seq == 7001 and reply.ack == 1001
    assert conn.errors == [] and peer.errors == []


def test_peer_resets_segments_for_no_connection():
    peer, conn = connected_peer(PeerOptions(isn=7000))
    peer.send_rst(conn, cycle=10)
    peer.outbox.clear()
    peer.receive(engine_frame(1001, 7001, m.ACK | m.PSH, b"late"), 20)
    assert peer.errors and peer.outbox == []
    peer.errors.clear()
    peer.reset_closed = True
    peer.receive(engine_frame(1005, 7001, m.ACK | m.PSH, b"late"), 30)
    reply = m.parse_frame(peer.outbox[-1][1])
    assert reply.flags == m.RST and reply.seq == 7001 and peer.rst_replies == [(30, PEER_PORT)]
    peer.receive(engine_frame(1005, 7001, m.RST | m.ACK), 40)
    assert len(peer.outbox) == 1 and peer.errors == []


def dup_ack(ack, window=65535, seq=5000):
    """A bare segment of the peer for the duplicate-ACK model."""
    return m.Segment(dst_mac=0, src_mac=0, src_ip=0, dst_ip=0, sport=0, dport=0, seq=seq, ack=ack, flags=m.ACK,
                     window=window, payload=b"")


def replay(segments, spans=(), writes=((0, 1500),)):
    return sm.fast_retransmits(1000, 1000, 65535, 5000, 1000, list(writes), segments, list(spans))


def test_third_duplicate_takes_one_fast_retransmit():
    segments = [(100 + 20 * k, dup_ack(1000)) for k in range(5)]
    assert replay(segments) == [(140, "fast")]


def test_no_second_fast_retransmit_before_the_recovery_point():
    partial = [(200, dup_ack(1200))]
    again = [(300 + 20 * k, dup_ack(1200)) for k in range(3)]
    first = [(100 + 20 * k, dup_ack(1000)) for k in range(3)]
    assert replay(first + partial + again) == [(140, "fast")]
    # An ACK at the recovery point ends recovery, so three more duplicates take another one
    full = [(200, dup_ack(1500))]
    writes = ((0, 1500), (250, 1700))
    again = [(300 + 20 * k, dup_ack(1500)) for k in range(3)]
    assert replay(first + full + again, writes=writes) == [(140, "fast"), (340, "fast")]


def test_third_duplicate_during_a_go_back_only_enters_recovery():
    segments = [(100 + 20 * k, dup_ack(1000)) for k in range(3)]
    assert replay(segments, spans=[sm.GoBackSpan(50)]) == [(140, "go-back")]
    assert replay(segments, spans=[sm.GoBackSpan(50, 1000)]) == [(140, "go-back")]
    assert replay(segments, spans=[sm.GoBackSpan(50, 300)]) == [(140, "either")]
    assert replay(segments, spans=[sm.GoBackSpan(50, 100)]) == [(140, "fast")]


def test_duplicates_need_the_same_window_and_data_outstanding():
    changed = [(100, dup_ack(1000)), (120, dup_ack(1000, window=1000)), (140, dup_ack(1000, window=1000))]
    assert replay(changed) == []
    # A write in the cycle a segment takes effect is not seen by it
    idle = [(100 + 20 * k, dup_ack(1000)) for k in range(3)]
    assert replay(idle, writes=((140, 1500),)) == []
    assert replay(idle, writes=((99, 1500),)) == [(140, "fast")]


def test_third_duplicate_into_a_closed_window_sends_nothing():
    closed = [(100 + 20 * k, dup_ack(1000, window=0)) for k in range(3)]
    segments = [(90, dup_ack(1000, window=0, seq=5001))] + closed
    assert replay(segments) == [(140, "closed")]
