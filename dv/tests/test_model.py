# Reference model self-tests

import random
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb import model as m  # noqa: E402

LOCAL_MAC = 0x02000000AA01
LOCAL_IP = 0x0A000001
REMOTE_MAC = 0x02000000BB02
REMOTE_IP = 0x0A000002
LOCAL_PORT = 40000
REMOTE_PORT = 9001


def engine(build=m.LARGE, isn=1000):
    """Return a model with globals and open registers set for session 0."""
    e = m.EngineModel(build)
    e.write(m.REG_LOCAL_MAC_LO, LOCAL_MAC & m.MASK32)
    e.write(m.REG_LOCAL_MAC_HI, LOCAL_MAC >> 32)
    e.write(m.REG_LOCAL_IP, LOCAL_IP)
    e.write(m.REG_OPEN_REMOTE_MAC_LO, REMOTE_MAC & m.MASK32)
    e.write(m.REG_OPEN_REMOTE_MAC_HI, REMOTE_MAC >> 32)
    e.write(m.REG_OPEN_REMOTE_IP, REMOTE_IP)
    e.write(m.REG_OPEN_PORTS, (REMOTE_PORT << 16) | LOCAL_PORT)
    e.write(m.REG_OPEN_MSS, 1460)
    e.write(m.REG_OPEN_RCV_WINDOW, 65535)
    e.write(m.REG_OPEN_RCV_SCALE, 0)
    e.write(m.REG_OPEN_ISN, isn)
    return e


def peer_frame(e, seq, ack, flags, window=8192, payload=b"", options=b""):
    return m.build_frame(LOCAL_MAC, REMOTE_MAC, REMOTE_IP, LOCAL_IP, REMOTE_PORT, LOCAL_PORT,
                         seq, ack, flags, window, payload, options)


def established(build=m.LARGE, isn=1000, peer_isn=5000, window=8192, scale=None):
    e = engine(build, isn)
    assert e.command((m.CMD_OPEN << 28) | 0) == m.CMD_DONE
    options = m.options_syn(1460, scale)
    out = e.receive(peer_frame(e, peer_isn, isn + 1, m.SYN | m.ACK, window, options=options))
    assert out.ack and e.sessions[0].state == m.ESTABLISHED
    return e


# Checksum arithmetic

def test_rfc1071_example():
    data = bytes([0x00, 0x01, 0xF2, 0x03, 0xF4, 0xF5, 0xF6, 0xF7])
    assert m.ones_sum(data) == 0xDDF2
    assert m.checksum(data) == 0x220D
    print("RFC 1071 sum and checksum match")


def test_ipv4_header_checksum():
    header = bytes.fromhex("450000730000400040110000c0a80001c0a800c7")
    assert m.ip_checksum(header) == 0xB861
    print("IPv4 header checksum 0xb861")


def test_odd_length_pads_low_byte():
    assert m.ones_sum(b"\x12\x34\x56") == 0x1234 + 0x5600
    assert m.ones_sum(b"\xff\xff\x00\x01") == 0x0001
    assert m.ones_sum(b"") == 0


def test_fold_end_around_carry():
    assert m.fold(0x1FFFE) == 0xFFFF
    assert m.fold(0x10000) == 0x0001
    assert m.ones_add(0xFFFF, 0x0001) == 0x0001


def test_frame_checksums_match_scapy():
    from scapy.layers.inet import IP, TCP
    from scapy.layers.l2 import Ether

    rng = random.Random(7)
    for _ in range(50):
        payload = bytes(rng.randrange(256) for _ in range(rng.randrange(0, 300)))
        options = m.options_syn(rng.randrange(64, 1461), rng.randrange(15)) if rng.random() < 0.3 else b""
        frame = m.build_frame(LOCAL_MAC, REMOTE_MAC, REMOTE_IP, LOCAL_IP, REMOTE_PORT, LOCAL_PORT,
                              rng.getrandbits(32), rng.getrandbits(32), m.ACK | m.PSH,
                              rng.randrange(65536), payload, options)
        packet = Ether(frame)
        ip_sum, tcp_sum = packet[IP].chksum, packet[TCP].chksum
        del packet[IP].chksum
        del packet[TCP].chksum
        rebuilt = Ether(bytes(packet))
        assert rebuilt[IP].chksum == ip_sum
        assert rebuilt[TCP].chksum == tcp_sum
        segment = m.parse_frame(frame)
        assert segment.ip_checksum_ok and segment.tcp_checksum_ok and segment.payload == payload
    print("50 random frames agree with scapy checksums")


@pytest.mark.parametrize("offset", [54, 55, 57, 60, 63])
def test_field_words_sum_matches_byte_positions(offset):
    rng = random.Random(offset)
    for _ in range(20):
        data = rng.getrandbits(32)
        frame = bytearray(offset + 4)
        frame[offset:offset + 4] = data.to_bytes(4, "little")
        assert m.field_words_sum(offset, data) == m.ones_sum(bytes(frame)) or \
            (m.field_words_sum(offset, data) == 0 and m.ones_sum(bytes(frame)) == 0xFFFF)


def test_field_words_sum_formula():
    assert m.field_words_sum(54, 0x44332211) == m.fold(0x1122 + 0x3344)
    assert m.field_words_sum(55, 0x44332211) == m.fold(0x2211 + 0x4433)


# Descriptors

def test_descriptor_valid_rules():
    assert m.descriptor_can_be_valid(1, 0, 0)
    assert m.descriptor_can_be_valid(256, 0, 0)
    assert not m.descriptor_can_be_valid(0, 0, 0)
    assert not m.descriptor_can_be_valid(257, 0, 0)
    assert m.descriptor_can_be_valid(64, 1, 116)
    assert not m.descriptor_can_be_valid(64, 1, 117)
    assert not m.descriptor_can_be_valid(64, 1, 52)
    assert not m.descriptor_can_be_valid(64, 1, 118)
    assert m.descriptor_can_be_valid(64, 1, 54)


def test_template_write_clears_valid():
    e = engine()
    for j in range(16):
        e.write(m.TEMPLATE_BASE + 4 * j, 0x01020304 * (j + 1) & m.MASK32)
    e.write(m.DESC_BASE, m.descriptor_word(64))
    resp, data, mask = e.read(m.DESC_BASE + 4)
    assert data >> 31 == 1 and mask & 0xFFFF == 0xFFFF
    e.write(m.TEMPLATE_BASE + 8, 0)
    resp, data, mask = e.read(m.DESC_BASE + 4)
    assert data >> 31 == 0 and mask == 1 << 31


def test_template_sum_odd_length():
    words = [0x44332211, 0x00000055] + [0] * 62
    total = m.template_sum(m.template_bytes(words), 5)
    assert total == m.fold(0x1122 + 0x3344 + 0x5500)


# Right edge and credit

def test_credit_after_zero_window_during_order():
    e = established(isn=999, window=2000 - 1000)
    s = e.sessions[0]
    assert s.snd_una == 1000 and s.snd_nxt == 1000
    assert s.right_edge(e.build.ring_bytes) == 2000 and s.credit(e.build.ring_bytes) == 1000
    for j in range(16):
        e.write(m.TEMPLATE_BASE + 4 * j, j)
    e.write(m.DESC_BASE, m.descriptor_word(64))
    code, order = e.accept_order(0, 0)
    assert code is None and order.seq == 1000

    # Peer closes its window while the order streams
    out = e.receive(peer_frame(e, 5001, 1000, m.ACK, window=0))
    assert out.drop == 0 and s.snd_wnd == 0
    assert s.credit(e.build.ring_bytes) == 0
    order.decide(True)
    e.order_end(order)
    assert s.snd_nxt == 1064
    assert s.right_edge(e.build.ring_bytes) == 1064
    assert s.credit(e.build.ring_bytes) == 0, "credit wrapped instead of flooring at SND.NXT"
    assert e.session_register(0, m.SESSION_SND_WND) == 64
    code, _ = e.accept_order(0, 0)
    assert code == m.REFUSED_CREDIT
    print("credit is 0 after the order ends into a zero window")


def test_right_edge_ring_term_aligned_down():
    e = established(isn=0x101, window=60000)
    s = e.sessions[0]
    s.snd_una = 0x1002
    s.snd_nxt = 0x1002
    s.snd_wnd = 60000
    assert s.right_edge(e.build.ring_bytes) == 0x1000 + 8192
    assert s.credit(e.build.ring_bytes) == 8190


def test_right_edge_across_wrap():
    s = m.Session(0, snd_una=0xFFFFFF00, snd_nxt=0xFFFFFF80, snd_wnd=0x200)
    assert s.right_edge(8192) == 0x100
    assert s.credit(8192) == 0x180
    s.snd_wnd = 0x40
    assert s.right_edge(8192) == 0xFFFFFF80 and s.credit(8192) == 0


def test_window_shrink_follows_peer():
    e = established(window=4000)
    s = e.sessions[0]
    e.receive(peer_frame(e, 5001, 1001, m.ACK, window=100))
    assert s.credit(e.build.ring_bytes) == 100
    e.receive(peer_frame(e, 5001, 1001, m.ACK, window=3000))
    assert s.credit(e.build.ring_bytes) == 3000


def test_scaled_window():
    e = established(window=100, scale=3)
    s = e.sessions[0]
    assert s.ws_ok and s.peer_scale == 3 and s.snd_wnd == 100
    e.receive(peer_frame(e, 5001, 1001, m.ACK, window=200))
    assert s.snd_wnd == 1600


def test_scale_clamped_to_14():
    e = established(window=100, scale=15)
    assert e.sessions[0].peer_scale == 14


# Launch check

def test_refusal_order():
    e = engine()
    e.write(m.DESC_BASE, m.descriptor_word(100))
    assert e.launch_check(0, 0)[0] == m.REFUSED_STATE
    e = established(window=50)
    s = e.sessions[0]
    s.closing = True
    assert e.launch_check(0, 0)[0] == m.REFUSED_CLOSING
    s.closing = False
    e.write(m.DESC_BASE, m.descriptor_word(0))
    code, seq, length = e.launch_check(0, 0)
    assert code == m.REFUSED_TEMPLATE and length == 0
    e.write(m.DESC_BASE, m.descriptor_word(100))
    s.eff_mss = 64
    assert e.launch_check(0, 0)[0] == m.REFUSED_MSS
    s.eff_mss = 1460
    assert e.launch_check(0, 0)[0] == m.REFUSED_CREDIT
    e.write(m.DESC_BASE, m.descriptor_word(50))
    assert e.launch_check(0, 0)[0] is None
    code, seq, _ = e.launch_check(0, 0, inflight_length=10)
    assert code == m.REFUSED_CREDIT and seq == 1011


def test_sequence_with_inflight_order():
    e = established(window=4000)
    e.write(m.DESC_BASE, m.descriptor_word(64))
    code, seq, _ = e.launch_check(0, 0, inflight_length=64)
    assert code is None and seq == 1001 + 64


# Late fields

def order_for(length=64, pad_mode=0, pad_offset=0):
    e = established(window=4000)
    e.write(m.DESC_BASE, m.descriptor_word(length, pad_mode, pad_offset))
    code, order = e.accept_order(0, 0)
    assert code is None
    return e, order


@pytest.mark.parametrize("offset", [54, 64, 77, 100, 114])
def test_field_deadline_on_idle_line(offset):
    _, order = order_for(length=80, pad_mode=1, pad_offset=132)
    last_cycle = offset // 4 - 2
    assert order.field_check(offset, h=last_cycle - 3) is None
    assert order.field_check(offset, h=last_cycle + 1 - 3) == m.FORCED_DEADLINE


def test_field_deadline_in_order_mode_capped_at_cycle_10():
    _, order = order_for()
    assert order.field_check(100, h=10 - 3) is None
    assert order.field_check(100, h=11 - 3) == m.FORCED_DEADLINE
    assert order.field_check(54, h=11 - 3) == m.FORCED_DEADLINE
    assert order.field_check(54, h=-1) is None


def test_field_refusal_order():
    _, order = order_for(pad_mode=1, pad_offset=100)
    assert order.field_check(53, h=100) == m.FORCED_RANGE
    assert order.field_check(115, h=-1) == m.FORCED_RANGE
    assert order.field_check(97, h=100) == m.FORCED_PAD
    assert order.field_check(96, h=100) == m.FORCED_DEADLINE
    order.fields[60] = 1
    assert order.field_check(62, h=-1) == m.FORCED_OVERLAP
    assert order.field_check(60, h=-1) is None
    for offset in range(64, 92, 4):
        order.fields[offset] = 1
    assert len(order.fields) == 8
    assert order.field_check(92, h=-1) == m.FORCED_COUNT
    assert order.field_check(88, h=-1) is None


def test_forced_abort_results_and_fields_ignored():
    _, order = order_for()
    assert order.apply_field(53, 1, h=-1) == m.FORCED_RANGE
    assert order.apply_field(60, 1, h=-1) is None and not order.fields
    order.decide(True)
    assert order.results() == [(m.FORCED_RANGE, 0, 1001, 64), (m.ABORTED, 0, 1001, 64)]


def test_undecided_last_beat():
    _, order = order_for()
    assert order.last_beat_loaded() == m.FORCED_UNDECIDED
    order.decide(True)
    assert not order.committed and order.final_code() == m.ABORTED


# Result queue

def test_result_queue_order():
    queue = m.ResultQueue()
    queue.refusal(10, 2, "refused")
    queue.push(12, 1, "final of older order")
    queue.push(12, 1, "forced of older order", forced=True)
    queue.push(20, 3, "final")
    assert queue.issue() == [(13, "forced of older order"), (14, "final of older order"),
                             (15, "refused"), (21, "final")]


def test_result_queue_refusal_in_cycle_3():
    queue = m.ResultQueue()
    queue.refusal(100, 0, "refused")
    assert queue.issue() == [(103, "refused")]


# Order frames

def test_order_frame_in_order_mode():
    e, order = order_for()
    order.apply_field(58, 0xDDCCBBAA, h=-1)
    order.apply_field(63, 0x11223344, h=-1)
    order.decide(True)
    frame = order.frame()
    assert len(frame) == 54 + 64 and order.beats() == 30
    seg = m.parse_frame(frame)
    assert seg.ip_checksum_ok and seg.tcp_checksum_ok
    assert seg.flags == m.ACK | m.PSH and seg.seq == 1001 and seg.ack == 5001
    assert seg.ip_flags == 0x4000 and seg.ttl == 64 and seg.ip_id == 0
    assert seg.payload[4:8] == bytes([0xAA, 0xBB, 0xCC, 0xDD])
    assert seg.payload[9:13] == bytes([0x44, 0x33, 0x22, 0x11])


def test_order_frame_pad_mode_fixes_checksum():
    e, order = order_for(length=64, pad_mode=1, pad_offset=116)
    for j in range(16):
        e.write(m.TEMPLATE_BASE + 4 * j, 0 if j in (2, 3, 4, 15) else (0x0F0E0D0C * j) & m.MASK32)
    order.message = e.template(0, 0)
    order.apply_field(62, 0x12345678, h=-1)
    order.apply_field(67, 0x9ABCDEF0, h=-1)
    frame = order.frame()
    seg = m.parse_frame(frame)
    assert seg.ip_checksum_ok and seg.tcp_checksum_ok
    field_total = m.fold(m.field_words_sum(62, 0x12345678) + m.field_words_sum(67, 0x9ABCDEF0))
    assert frame[116:118] == (~field_total & 0xFFFF).to_bytes(2, "big")
    bare = bytearray(frame)
    bare[62:66] = bytes(4)
    bare[67:71] = bytes(4)
    bare[116:118] = bytes(2)
    assert int.from_bytes(frame[50:52], "big") == m.tcp_checksum(LOCAL_IP, REMOTE_IP, bytes(bare[34:]))


def test_order_end_advances_only_when_committed():
    e, order = order_for()
    order.decide(False)
    e.order_end(order)
    assert e.sessions[0].snd_nxt == 1001
    code, order = e.accept_order(0, 0)
    order.decide(True)
    e.order_end(order)
    assert e.sessions[0].snd_nxt == 1065


def test_ring_contents():
    e, order = order_for()
    order.apply_field(54, 0x04030201, h=-1)
    order.decide(True)
    e.order_end(order)
    word = (1001 % 8192) // 4
    assert e.ring_word(0, word) is None
    assert e.ring_word(0, word + 1) == int.from_bytes(order.payload()[3:7], "little")


def test_sequence_wrap_inside_order():
    e = established(isn=0xFFFFFFE0, window=4000)
    e.write(m.DESC_BASE, m.descriptor_word(64))
    code, order = e.accept_order(0, 0)
    order.decide(True)
    e.order_end(order)
    assert e.sessions[0].snd_nxt == (0xFFFFFFE1 + 64) & m.MASK32


# Control frames

def test_syn_frame():
    e = engine(isn=0x12345678)
    e.write(m.REG_OPEN_RCV_SCALE, 7)
    e.write(m.REG_OPEN_RCV_WINDOW, 1 << 20)
    e.command(m.CMD_OPEN << 28)
    frame = e.syn_frame(0)
    assert len(frame) == 62
    seg = m.parse_frame(frame)
    assert seg.flags == m.SYN and seg.seq == 0x12345678 and seg.ack == 0
    assert seg.options == bytes([2, 4, 0x05, 0xB4, 1, 3, 3, 7])
    assert seg.window == 65535 and seg.tcp_checksum_ok
    assert e.sessions[0].rcv_wnd == (1 << 20) >> 7


def test_control_frames_are_54_bytes():
    e = established()
    for frame in (e.ack_frame(0), e.fin_frame(0), e.rst_abort_frame(0), e.rst_reply_frame(0, 7)):
        assert len(frame) == 54 and m.parse_frame(frame).tcp_checksum_ok
    assert m.parse_frame(e.fin_frame(0)).seq == 1000
    assert m.parse_frame(e.rst_reply_frame(0, 7)).flags == m.RST


def test_advertised_window_without_scaling():
    e = engine()
    e.write(m.REG_OPEN_RCV_WINDOW, 200000)
    e.write(m.REG_OPEN_RCV_SCALE, 3)
    e.command(m.CMD_OPEN << 28)
    e.receive(peer_frame(e, 5000, 1001, m.SYN | m.ACK, options=m.options_syn(1460)))
    assert m.parse_frame(e.ack_frame(0)).window == 65535
    e = engine()
    e.write(m.REG_OPEN_RCV_WINDOW, 200000)
    e.write(m.REG_OPEN_RCV_SCALE, 3)
    e.command(m.CMD_OPEN << 28)
    e.receive(peer_frame(e, 5000, 1001, m.SYN | m.ACK, options=m.options_syn(1460, 2)))
    assert m.parse_frame(e.ack_frame(0)).window == 25000


# Receive rules

def test_syn_sent_old_connection_answered_with_rst():
    e = engine()
    e.command(m.CMD_OPEN << 28)
    out = e.receive(peer_frame(e, 777, 0xCAFEBABE, m.SYN | m.ACK))
    assert out.rst_seq == 0xCAFEBABE and not out.ack
    assert e.sessions[0].state == m.SYN_SENT
    frame = m.parse_frame(e.rst_reply_frame(0, out.rst_seq))
    assert frame.seq == 0xCAFEBABE and frame.ack == 0 and frame.flags == m.RST
    out = e.receive(peer_frame(e, 777, 0xCAFEBABE, m.RST | m.ACK))
    assert out.rst_seq is None and e.sessions[0].state == m.SYN_SENT
    out = e.receive(peer_frame(e, 777, 1001, m.RST | m.ACK))
    assert out.closed and e.sessions[0].state == m.CLOSED


def test_syn_sent_syn_ack_options():
    e = engine()
    e.write(m.REG_OPEN_MSS, 1000)
    e.command(m.CMD_OPEN << 28)
    e.receive(peer_frame(e, 5000, 1001, m.SYN | m.ACK, window=3000, payload=b"xyz"))
    s = e.sessions[0]
    assert s.rcv_nxt == 5001 and s.snd_una == 1001 and s.eff_mss == 536 and not s.ws_ok
    assert e.session_register(0, m.SESSION_PEER) == 536


def test_in_order_overlap_and_out_of_order():
    e = established()
    out = e.receive(peer_frame(e, 5001, 1001, m.ACK, payload=b"abcd"))
    # New in-order data without FIN waits for the delayed ACK
    assert out.delivered == b"abcd" and out.ack_delayed and not out.ack and e.sessions[0].rcv_nxt == 5005
    out = e.receive(peer_frame(e, 5003, 1001, m.ACK, payload=b"cdefg"))
    assert out.delivered == b"efg" and e.sessions[0].rcv_nxt == 5008
    out = e.receive(peer_frame(e, 5010, 1001, m.ACK, payload=b"zz"))
    assert out.delivered == b"" and out.ack
    out = e.receive(peer_frame(e, 5000, 1001, m.ACK, payload=b"abc"))
    assert out.delivered == b"" and out.ack and e.sessions[0].rcv_nxt == 5008
    out = e.receive(peer_frame(e, 5008, 1001, m.ACK))
    assert not out.ack


def test_fin_moves_to_close_wait():
    e = established()
    out = e.receive(peer_frame(e, 5001, 1001, m.ACK | m.FIN, payload=b"ab"))
    assert out.delivered == b"ab" and out.ack
    assert e.sessions[0].rcv_nxt == 5004 and e.sessions[0].state == m.CLOSE_WAIT


def test_rst_rules():
    e = established()
    out = e.receive(peer_frame(e, 5002, 0, m.RST))
    assert out.ack and not out.closed
    out = e.receive(peer_frame(e, 5001 + 70000, 0, m.RST))
    assert not out.ack and not out.closed
    out = e.receive(peer_frame(e, 5001, 0, m.RST))
    assert out.closed and e.sessions[0].state == m.CLOSED
    out = e.receive(peer_frame(e, 5001, 1001, m.ACK, payload=b"x"))
    assert out.drop == m.DROP_NO_SESSION


def test_syn_and_no_ack_in_established():
    e = established()
    assert e.receive(peer_frame(e, 5001, 1001, m.SYN | m.ACK)).ack
    out = e.receive(peer_frame(e, 5001, 0, 0, payload=b"x"))
    assert not out.ack and not out.delivered


def test_ack_above_snd_nxt_drops_segment():
    e = established()
    out = e.receive(peer_frame(e, 5001, 2000, m.ACK, payload=b"abc"))
    assert out.ack and not out.delivered and e.sessions[0].rcv_nxt == 5001


def test_fifo_full_keeps_ack_and_window():
    e = established(window=1000)
    out = e.receive(peer_frame(e, 5001, 1001, m.ACK, window=500, payload=b"q" * 100), fifo_free=50)
    assert out.payload_lost and not out.delivered and not out.ack
    assert e.sessions[0].rcv_nxt == 5001 and e.sessions[0].snd_wnd == 500


def test_duplicate_ack_count():
    e = established(window=4000)
    s = e.sessions[0]
    s.snd_nxt = 1101
    for expected in (1, 2, 3, 3):
        e.receive(peer_frame(e, 5001, 1001, m.ACK, window=4000))
        assert s.dup_count == expected
    e.receive(peer_frame(e, 5001, 1050, m.ACK, window=4000))
    assert s.dup_count == 0


def test_window_update_wl_rule():
    e = established(window=4000)
    s = e.sessions[0]
    e.receive(peer_frame(e, 5001, 1001, m.ACK, window=3000))
    assert s.snd_wnd == 3000
    e.receive(peer_frame(e, 5000, 1001, m.ACK, window=10))
    assert s.snd_wnd == 3000


@pytest.mark.parametrize("damage, reason", [
    ("tuser", m.DROP_MAC_ERROR),
    ("dest_mac", m.DROP_DEST_MAC),
    ("ethertype", m.DROP_ETHERTYPE),
    ("version", m.DROP_IP_HEADER),
    ("ihl", m.DROP_IP_HEADER),
    ("more_fragments", m.DROP_IP_HEADER),
    ("fragment_offset", m.DROP_IP_HEADER),
    ("protocol", m.DROP_IP_HEADER),
    ("ip_checksum", m.DROP_IP_CHECKSUM),
    ("dest_ip", m.DROP_DEST_IP),
    ("total_length_long", m.DROP_LENGTH),
    ("total_length_short", m.DROP_LENGTH),
    ("data_offset_small", m.DROP_LENGTH),
    ("data_offset_large", m.DROP_LENGTH),
    ("tcp_checksum", m.DROP_TCP_CHECKSUM),
    ("remote_port", m.DROP_NO_SESSION),
])
def test_validation_reasons(damage, reason):
    e = established()
    frame = bytearray(peer_frame(e, 5001, 1001, m.ACK, payload=b"hello"))
    tuser = damage == "tuser"

    def fix_ip():
        frame[24:26] = b"\x00\x00"
        frame[24:26] = m.ip_checksum(bytes(frame[14:34])).to_bytes(2, "big")

    if damage == "dest_mac":
        frame[5] ^= 1
    elif damage == "ethertype":
        frame[12:14] = b"\x86\xdd"
    elif damage == "version":
        frame[14] = 0x65
        fix_ip()
    elif damage == "ihl":
        frame[14] = 0x46
        fix_ip()
    elif damage == "more_fragments":
        frame[20] |= 0x20
        fix_ip()
    elif damage == "fragment_offset":
        frame[21] = 1
        fix_ip()
    elif damage == "protocol":
        frame[23] = 17
        fix_ip()
    elif damage == "ip_checksum":
        frame[24] ^= 0x10
    elif damage == "dest_ip":
        frame[33] ^= 1
        fix_ip()
    elif damage == "total_length_long":
        frame[16:18] = (len(frame) - 14 + 1).to_bytes(2, "big")
        fix_ip()
    elif damage == "total_length_short":
        frame[16:18] = (39).to_bytes(2, "big")
        fix_ip()
    elif damage == "data_offset_small":
        frame[46] = 0x40
    elif damage == "data_offset_large":
        frame[46] = 0x70
    elif damage == "tcp_checksum":
        frame[-1] ^= 0x01
    elif damage == "remote_port":
        frame = bytearray(m.build_frame(LOCAL_MAC, REMOTE_MAC, REMOTE_IP, LOCAL_IP, REMOTE_PORT + 1,
                                        LOCAL_PORT, 5001, 1001, m.ACK, 8192, b"hello"))
    out = e.receive(bytes(frame), tuser)
    assert out.drop == reason and not out.delivered and not out.ack


def test_ethernet_padding_is_ignored():
    e = established()
    frame = peer_frame(e, 5001, 1001, m.ACK, payload=b"ab") + bytes(4)
    out = e.receive(frame)
    assert out.drop == 0 and out.delivered == b"ab"


# Registers

def test_register_reset_values():
    e = m.EngineModel(m.SMALL)
    assert e.read(m.REG_ID)[1] == 0x434F4131
    assert e.read(m.REG_BUILD)[1] == 0x000C0804
    assert m.EngineModel(m.LARGE).read(m.REG_BUILD)[1] == 0x000D2040
    assert e.read(m.REG_BG_CAP)[1] == 1518
    assert e.read(m.REG_LOCAL_IP)[1] == 0


def test_register_decode_and_slverr():
    e = m.EngineModel(m.SMALL)
    assert e.write(m.DESC_BASE + 256 * 4, 1) == m.SLVERR
    assert e.write(m.DESC_BASE + 8 * 8, 1) == m.SLVERR
    assert e.write(m.TEMPLATE_BASE + 8192 * 4, 1) == m.SLVERR
    assert e.write(m.TEMPLATE_BASE + 256 * 8, 1) == m.SLVERR
    assert e.write(m.REG_LOCAL_IP, 5, strobe=0x3) == m.SLVERR and e.read(m.REG_LOCAL_IP)[1] == 0
    assert e.write(0x58, 5) == m.OKAY and e.read(0x58)[1:] == (0, m.MASK32)
    assert e.write(m.REG_BG_CAP, 10) == m.OKAY and e.read(m.REG_BG_CAP)[1] == 64
    e.write(m.REG_BG_CAP, 2000)
    assert e.read(m.REG_BG_CAP)[1] == 1518
    assert e.decode(m.SESSION_BASE + 64 * 3 + 0x18)[0] == "session"
    assert e.decode(m.SESSION_BASE + 64 * 3 + 0x24)[0] == "reserved"
    assert e.decode(m.RING_BASE + 4096)[0] == "reserved"
    assert m.EngineModel(m.LARGE).decode(m.RING_BASE + 8188)[0] == "ring"


def test_open_commands():
    e = engine()
    assert e.command(m.CMD_OPEN << 28) == m.CMD_DONE
    assert e.command(m.CMD_OPEN << 28) == m.CMD_NOT_CLOSED
    assert e.read(m.REG_COMMAND_STATUS)[1] == m.CMD_NOT_CLOSED << 8
    assert e.command((m.CMD_CLOSE << 28) | 1) == m.CMD_NOT_OPEN
    e.write(m.REG_OPEN_MSS, 63)
    assert e.command((m.CMD_OPEN << 28) | 1) == m.CMD_BAD_PARAMETER
    s = e.sessions[0]
    assert s.state == m.SYN_SENT and s.snd_una == 1000 and s.snd_nxt == 1001
    assert s.credit(8192) == 0


def test_reset_clears_valid_but_keeps_memories():
    e = engine()
    e.write(m.TEMPLATE_BASE, 0x11223344)
    e.write(m.DESC_BASE, m.descriptor_word(4))
    e.command(m.CMD_OPEN << 28)
    e.reset()
    assert e.read(m.DESC_BASE + 4)[1] >> 31 == 0
    assert e.read(m.DESC_BASE)[1] == 4
    assert e.read(m.TEMPLATE_BASE)[1] == 0x11223344
    assert e.sessions[0].state == m.CLOSED and e.read(m.REG_LOCAL_IP)[1] == 0
