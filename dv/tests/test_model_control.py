# Reference model self-tests for control, counters and status

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from tb import model as m  # noqa: E402
from test_model import established, peer_frame  # noqa: E402

ISN = 1000
PEER_ISN = 5000


def with_counters(e, session=0):
    """Clear every counter of a session and its events, as software does after power-up."""
    for counter in range(m.COUNTERS):
        e.write(m.COUNTER_BASE + 64 * session + 4 * counter, 0)
    e.write(m.SESSION_BASE + 64 * session + m.SESSION_EVENTS, m.EVENT_MASK)
    return e


def ack(e, seq=PEER_ISN + 1, ack_value=None, flags=m.ACK, window=8192, payload=b""):
    s = e.sessions[0]
    return e.receive(peer_frame(e, seq, s.snd_nxt if ack_value is None else ack_value, flags, window,
                                payload))


def test_close_results_by_state():
    e = established(build=m.SMALL)
    assert e.command((m.CMD_CLOSE << 28) | 1) == m.CMD_NOT_OPEN
    assert e.command((m.CMD_CLOSE << 28) | 4) == m.CMD_BAD_PARAMETER
    e.write(m.REG_OPEN_PORTS, (9002 << 16) | 40001)
    assert e.command((m.CMD_OPEN << 28) | 1) == m.CMD_DONE
    assert e.command((m.CMD_CLOSE << 28) | 1) == m.CMD_WRONG_STATE
    assert e.read(m.REG_COMMAND_STATUS)[1] == m.CMD_WRONG_STATE << 8
    assert e.command((m.CMD_CLOSE << 28) | 0) == m.CMD_DONE
    assert e.read(m.SESSION_BASE)[1] == m.ESTABLISHED | 0x10
    assert e.command((m.CMD_UNSUPPORTED + 3) << 28) == m.CMD_UNSUPPORTED
    print("close answers 0, 2, 3 and 5 by state and session")


def test_fin_waits_for_credit():
    e = established(window=0)
    assert e.command((m.CMD_CLOSE << 28) | 0) == m.CMD_DONE
    assert not e.fin_due(0)
    code, _, _ = e.launch_check(0, 0)
    assert code == m.REFUSED_CLOSING or code == m.REFUSED_TEMPLATE
    ack(e, window=1)
    assert e.fin_due(0)
    fin = m.parse_frame(e.send_fin(0))
    assert fin.flags == m.FIN | m.ACK and fin.seq == ISN + 1 and e.sessions[0].snd_nxt == ISN + 2
    assert e.sessions[0].state == m.FIN_WAIT_1
    assert e.launch_check(0, 0)[0] == m.REFUSED_STATE
    print("FIN waits for a credit of 1, then takes one sequence number")


def test_active_close_to_time_wait():
    e = with_counters(established())
    e.close(0)
    e.send_fin(0)
    out = ack(e)
    assert e.sessions[0].state == m.FIN_WAIT_2 and not out.ack
    out = ack(e, flags=m.ACK | m.FIN)
    assert e.sessions[0].state == m.TIME_WAIT and out.ack
    assert e.events[0] == m.EVENT_PEER_FIN
    out = ack(e, flags=m.ACK | m.FIN)
    assert out.ack and e.sessions[0].state == m.TIME_WAIT
    e.time_wait_expired(0)
    assert e.sessions[0].state == m.CLOSED and e.events[0] == m.EVENT_PEER_FIN | m.EVENT_CLOSED
    print("FIN_WAIT_1, FIN_WAIT_2, TIME_WAIT, CLOSED")


def test_simultaneous_close():
    e = established()
    e.close(0)
    e.send_fin(0)
    out = ack(e, ack_value=ISN + 1, flags=m.ACK | m.FIN)
    assert e.sessions[0].state == m.CLOSING and out.ack
    out = ack(e, seq=PEER_ISN + 2)
    assert e.sessions[0].state == m.TIME_WAIT and not out.ack
    e = established()
    e.close(0)
    e.send_fin(0)
    ack(e, flags=m.ACK | m.FIN)
    assert e.sessions[0].state == m.TIME_WAIT
    print("CLOSING and the FIN that acknowledges ours")


def test_passive_close():
    e = with_counters(established())
    out = ack(e, flags=m.ACK | m.FIN)
    assert e.sessions[0].state == m.CLOSE_WAIT and out.ack
    assert e.close(0) == m.CMD_DONE and e.fin_due(0)
    e.send_fin(0)
    assert e.sessions[0].state == m.LAST_ACK
    out = ack(e, seq=PEER_ISN + 2)
    assert e.sessions[0].state == m.CLOSED and not out.ack
    assert e.events[0] == m.EVENT_PEER_FIN | m.EVENT_CLOSED
    assert e.counter(0, m.SEGMENTS_RECEIVED) == 2 and e.counter(0, m.SEGMENTS_DROPPED) == 0
    print("CLOSE_WAIT, LAST_ACK, CLOSED")


def test_rst_and_abort_status():
    e = established(build=m.SMALL)
    for session in range(4):
        with_counters(e, session)
    e.write(m.REG_ERROR_ENABLE, m.ERROR_RST_RECEIVED)
    assert e.irq() == 0
    out = ack(e, flags=m.RST | m.ACK)
    assert out.closed and e.sessions[0].state == m.CLOSED
    assert e.error_status == m.ERROR_RST_RECEIVED and e.irq() == 1
    assert e.events[0] == m.EVENT_RST | m.EVENT_CLOSED and e.last_error[0] == m.LAST_ERROR_RST
    e.write(m.REG_ERROR_STATUS, m.ERROR_RST_RECEIVED)
    assert e.irq() == 0
    e.write(m.REG_EVENT_ENABLE, m.EVENT_CLOSED)
    assert e.irq() == 1 and e.read(m.REG_EVENT_SESSIONS_LO)[1] == 1
    assert e.read(m.REG_IRQ_STATUS)[1] == 2
    e.write(m.SESSION_BASE + m.SESSION_EVENTS, m.EVENT_CLOSED)
    assert e.irq() == 0 and e.read(m.REG_EVENT_SESSIONS_LO)[1] == 0

    # Abort
    e.command(m.CMD_OPEN << 28)
    assert e.command((m.CMD_ABORT << 28) | 0) == m.CMD_DONE
    assert e.last_error[0] == m.LAST_ERROR_HOST_ABORT and e.events[0] == m.EVENT_RST | m.EVENT_CLOSED
    assert e.error_status == 0
    print("RST and abort set the stated bits")


def test_reset_clears_status_and_open_keeps_it():
    e = established(build=m.SMALL)
    e.write(m.REG_EVENT_ENABLE, m.EVENT_MASK)
    assert e.irq() == 1 and e.events[0] == m.EVENT_ESTABLISHED
    e.command((m.CMD_ABORT << 28) | 0)
    e.command((m.CMD_OPEN << 28) | 0)
    assert e.events[0] == m.EVENT_ESTABLISHED | m.EVENT_CLOSED
    assert e.last_error[0] == m.LAST_ERROR_HOST_ABORT
    e.reset()
    assert e.irq() == 0 and e.events[0] == 0 and e.last_error[0] == 0
    assert e.read(m.REG_RTO_MIN)[1] == 1000


def test_rto_registers_clamped():
    e = m.EngineModel(m.SMALL)
    for value, stored in ((0, 50), (49, 50), (50, 50), (1000000, 1000000), (0xFFFFF, 1000000)):
        e.write(m.REG_RTO_MAX, value)
        assert e.read(m.REG_RTO_MAX)[1] == stored


def test_counters_unknown_until_cleared():
    e = established()
    assert e.read(m.COUNTER_BASE + 4 * m.SEGMENTS_RECEIVED)[2] == 0
    with_counters(e)
    ack(e, payload=b"abc")
    assert e.read(m.COUNTER_BASE + 4 * m.SEGMENTS_RECEIVED)[1:] == (1, m.MASK32)
    assert e.counter(0, m.BYTES_DELIVERED) == 3
    e.reset()
    assert e.counter(0, m.BYTES_DELIVERED) == 3
    assert e.read(m.COUNTER_BASE + 0x34)[0] == m.OKAY and e.decode(m.COUNTER_BASE + 0x34)[0] == "reserved"
    print("counters survive reset and start unknown")


def outstanding(e, length=100, window=8192):
    """Put length bytes in flight on session 0 and take the peer's window."""
    s = e.sessions[0]
    ack(e, ack_value=s.snd_nxt, window=window)
    s.snd_nxt = m.seq_add(s.snd_nxt, length)
    return s.snd_una


def test_fast_retransmit_into_a_closed_window_is_not_counted():
    e = with_counters(established())
    una = outstanding(e, window=0)
    outcomes = [ack(e, ack_value=una, window=0).fast_retransmit for _ in range(3)]
    assert outcomes == [None, None, "nothing"]
    assert e.counter(0, m.DUP_ACKS) == 3 and e.counter(0, m.FAST_RETRANSMITS) == 0
    assert e.counter(0, m.SEGMENTS_RETRANSMITTED) == 0
    # Recovery was entered, so the window opening and three more duplicates take none
    ack(e, ack_value=una, seq=PEER_ISN + 1, window=8192)
    assert [ack(e, ack_value=una).fast_retransmit for _ in range(3)] == [None, None, None]
    print("a fast retransmit into a zero window enters recovery and counts nothing")


def test_fast_retransmit_during_a_go_back_is_not_counted():
    e = with_counters(established())
    una = outstanding(e)
    end = e.go_back_started(0)
    assert [ack(e, ack_value=una).fast_retransmit for _ in range(3)][-1] == "go-back"
    assert e.counter(0, m.DUP_ACKS) == 3 and e.counter(0, m.FAST_RETRANSMITS) == 0
    # An ACK of everything ends recovery and the go-back, and the next one counts
    ack(e, ack_value=end)
    assert not e.go_back
    una = outstanding(e)
    assert [ack(e, ack_value=una).fast_retransmit for _ in range(3)][-1] == "data"
    assert e.counter(0, m.FAST_RETRANSMITS) == 1 and e.counter(0, m.SEGMENTS_RETRANSMITTED) == 1
    print("a third duplicate ACK during a go-back only enters recovery")


def test_fast_retransmit_of_a_lone_fin():
    e = with_counters(established())
    e.close(0)
    e.send_fin(0)
    una = e.sessions[0].snd_una
    assert [ack(e, ack_value=una).fast_retransmit for _ in range(3)][-1] == "fin"
    assert e.counter(0, m.FAST_RETRANSMITS) == 1 and e.counter(0, m.SEGMENTS_RETRANSMITTED) == 0
    # With the window closed the outcome is not stated, so the counter becomes unknown
    e = with_counters(established())
    e.close(0)
    e.send_fin(0)
    ack(e, ack_value=una, window=0)
    assert [ack(e, ack_value=una, window=0).fast_retransmit for _ in range(3)][-1] == "unknown"
    assert e.counter(0, m.FAST_RETRANSMITS) is None
    print("a lone FIN resent by fast retransmit counts as one")


def test_fin_in_time_wait_restarts_it():
    e = with_counters(established())
    e.write(m.REG_TIME_WAIT_TIME, 0)
    e.close(0)
    e.send_fin(0)
    ack(e)
    out = ack(e, flags=m.ACK | m.FIN)
    assert out.time_wait_started and e.sessions[0].state == m.TIME_WAIT
    e.time_wait_started(0, 1000)
    assert e.time_wait_deadline(0) == (1000, 1)
    out = ack(e, flags=m.ACK | m.FIN)
    assert out.ack and out.time_wait_started and "TIME_WAIT restarted" in out.notes
    e.time_wait_started(0, 5000)
    assert e.time_wait_deadline(0)[0] == 5000
    # A FIN whose ACK is above SND.NXT, or without ACK, restarts nothing
    for flags, ack_value in ((m.ACK | m.FIN, m.seq_add(e.sessions[0].snd_nxt, 1)), (m.FIN, None)):
        out = ack(e, seq=PEER_ISN + 1, flags=flags, ack_value=ack_value)
        assert not out.time_wait_started and e.time_wait_deadline(0)[0] == 5000
    out = ack(e, seq=PEER_ISN + 2)
    assert not out.time_wait_started and not out.ack
    e.time_wait_expired(0)
    assert e.sessions[0].state == m.CLOSED and e.time_wait_deadline(0) is None
    print("a FIN again in TIME_WAIT is acknowledged and restarts the time")


def test_closing_to_time_wait_starts_it():
    e = established()
    e.close(0)
    e.send_fin(0)
    ack(e, ack_value=ISN + 1, flags=m.ACK | m.FIN)
    out = ack(e, seq=PEER_ISN + 2)
    assert e.sessions[0].state == m.TIME_WAIT and out.time_wait_started
    print("the ACK of our FIN in CLOSING starts TIME_WAIT")


def test_result_counting():
    e = with_counters(established())
    e.count_results([(m.COMMITTED, 0, 1, 64)])
    e.count_results([(m.FORCED_DEADLINE, 0, 1, 64), (m.ABORTED, 0, 1, 64)])
    e.count_results([(m.ABORTED, 0, 1, 64)])
    e.count_results([(m.REFUSED_CREDIT, 0, 1, 64)])
    got = [e.counter(0, c) for c in range(6)]
    assert got == [3, 1, 1, 1, 1, 64]
    assert e.error_status == m.ERROR_FORCED_ABORT


def test_drop_reasons_and_duplicate_acks():
    e = with_counters(established())
    e.sessions[0].snd_nxt = m.seq_add(e.sessions[0].snd_nxt, 100)
    una = e.sessions[0].snd_una
    for _ in range(4):
        ack(e, ack_value=una)
    assert e.counter(0, m.DUP_ACKS) == 4 and e.counter(0, m.FAST_RETRANSMITS) == 1
    assert e.counter(0, m.SEGMENTS_RETRANSMITTED) == 1
    ack(e, ack_value=m.seq_add(una, 200))
    ack(e, seq=PEER_ISN + 10, payload=b"x")
    ack(e, payload=b"y" * 100, window=8192)
    assert e.drop_counts[m.DROP_SEQUENCE] == 2
    e.receive(peer_frame(e, PEER_ISN + 101, e.sessions[0].snd_nxt, m.ACK, 8192, b"z" * 8), fifo_free=4)
    assert e.drop_counts[m.DROP_FIFO_FULL] == 1 and e.error_status & m.ERROR_FIFO_DROP
    ack(e, seq=PEER_ISN + 101, flags=m.ACK | m.FIN)
    ack(e, seq=PEER_ISN + 102, payload=b"late")
    assert e.drop_counts[m.DROP_STATE] == 1
    assert e.counter(0, m.SEGMENTS_DROPPED) == 4 and e.counter(0, m.SEGMENTS_RECEIVED) == 10
    print("sequence, FIFO and state drops and four duplicate ACKs counted")
