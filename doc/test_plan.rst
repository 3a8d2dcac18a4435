Test plan
=========

The tests run under ``make test``: unit testbenches in ``dv/units`` and
top-level tests in ``dv/tests``, all cocotb on Verilator with every bound
checker in ``dv/checkers`` and a random initial state. Expected values come
from the transaction-level model (``dv/tb/model.py``), the retransmission and
timer model (``dv/tb/sender_model.py``), the peer model (``dv/tb/peer.py``)
or a Python computation written for the test, and every frame that the MAC
model passes goes through scapy and tshark.

Every data segment the engine sends, first copy or retransmission, is
compared byte for byte with the bytes committed at its sequence numbers, and
the peer compares every byte it receives again with its first copy. A timer
is checked against a window of cycles from the cycle that armed it. The
window runs from one microsecond before the deadline, because the arming
cycle can fall anywhere in a microsecond, to the deadline plus the wheel's
2 us and the time to build the frame that shows the expiry. With a sped-up
tick (fewer than 160 cycles per microsecond) the wheel has no bound, and the
tests allow 1% of the timer on top. The timer tests
let the clock run without the cycle loop while every port is idle. Even so,
``rto_one_second`` takes about six minutes on the small build, so it is not
run on the large one.

Top level
---------

.. list-table::
   :header-rows: 1

   * - Area
     - Tests
   * - Order path timing
     - ``trigger_latency`` (3 cycles on an idle line, beat k in cycle
       3 + k), ``all_sessions_line_rate`` (64-byte orders over every session
       with no idle cycle while the MAC is ready and an order waits),
       ``mac_backpressure``
   * - Late fields and checksums
     - ``late_field_deadline`` (accepted in cycle B/4 - 2, forced abort in
       B/4 - 1, both modes, even and odd offsets), ``pad_mode_checksum``,
       ``forced_field_codes``
   * - Decisions
     - ``abort_on_last_beat``, ``drops_without_open_order``,
       ``test_order_random`` (three seeds with backpressure)
   * - Sequence space
     - ``sequence_wrap``, ``test_ring_limits_credit``,
       ``test_window_shrink_refuses_trigger``
   * - Resets of a session
     - ``rst_during_frame``, ``test_rst_meets_trigger``,
       ``test_abort_command``, ``test_abort_meets_trigger`` (aborts swept
       across an order, the last-beat transfer included)
   * - Refusals
     - ``refusal_reasons``, ``refusal_closing``,
       ``test_close_meets_trigger`` (closes swept across a trigger)
   * - Connection states and commands
     - ``test_active_close`` (TIME_WAIT timed against
       ``TIME_WAIT_TIME``), ``test_passive_close``,
       ``test_simultaneous_close``, ``test_peer_fin_while_fin_waits``,
       ``test_rst_in_every_state``,
       ``test_abort_in_every_state``, ``test_command_results`` (results 0
       to 5), ``test_keepalive_give_up``, ``test_retransmission_give_up``,
       ``test_reopen_meets_old_connection``
   * - Close into a closed window
     - ``test_close_into_zero_window`` (the FIN waits for a credit of 1
       past the retry limit and only probes leave)
   * - Counters and error status
     - ``test_counters_random`` (two seeds, every counter, every drop
       reason and every error bit the traffic reaches),
       ``test_fast_retransmit_counters``,
       ``test_counters_consecutive_and_clear`` (refusals and segments of
       one session in consecutive cycles, and a clear in the middle)
   * - Interrupt
     - ``test_interrupt`` (``irq`` within 3 cycles of every enable, mask
       and clear, ``IRQ_STATUS`` and ``EVENT_SESSIONS_LO`` or ``_HI``)
   * - Order path races
     - ``test_ack_right_after_order_end`` (an ACK of the last byte 1 to
       20 cycles after it left), ``test_template_write_not_starved``
   * - Receive FIFO
     - ``test_receive_fifo_packet_limit`` (32 packets with the host
       stalled, the next one dropped and taken again once resent)
   * - Receive path
     - ``test_receive`` (19 directed cases), ``test_receive_random`` (nine
       seeds with errors, backpressure and orders on the line)
   * - Registers and templates
     - ``test_registers`` (15 cases, ``TIME_NOW`` rates and counter and
       status register semantics included)
   * - Block reset
     - ``test_reset_alone``, ``test_reset_in_traffic``,
       ``test_access_first_cycle_after_reset``,
       ``test_reset_keeps_counters_and_clears_status``,
       ``test_control_access_first_cycle_after_reset``
   * - Reference model
     - ``test_model`` and ``test_model_control`` (plain pytest)
   * - Retransmission
     - ``go_back_after_lost_acks`` (exact go-back segments, backoff, counters),
       ``ack_during_go_back`` (ring full, ACKs arriving while a segment is
       read, new orders in the freed words), ``fast_retransmit_once``,
       ``fin_then_rto``, ``caps_mss_scale`` (five cap, MSS and scale cases),
       ``latency_under_retransmission`` (caps 1518 and 128),
       ``go_back_back_to_back`` (a full ring resent at caps 64, 128 and
       1,518 and MSS 64 and 1,460 with no MAC-ready cycle idle between
       frames)
   * - Loss
     - ``loss_reorder_duplicate`` (two seeds at 1%), ``heavy_loss`` (10%),
       ``ack_loss_only``
   * - Release fixes (small build)
     - ``resend_reset_sweep`` (an RST and a host abort swept across every
       beat of a fast retransmit), ``resend_back_to_back_<cap>_<mss>``
       (idle MAC-ready cycles between go-back frames over a full ring, caps
       64, 128 and 1518, MSS 64 and 1460), ``timer_under_refusals``
       (refusals for credit every microsecond at each phase of the tick
       while the RTO and the probe are due), ``delayed_ack_meets_report``
       (new data swept across orders, immediate ACKs and delayed ACKs
       carrying RCV.NXT), ``counters_against_model`` (every read of
       ``FAST_RETRANSMITS`` and ``ORDERS_ABORTED`` in a random run with
       go-backs, fast retransmits and order races), ``time_wait_fin_again``
   * - Timers
     - ``tick_rate``, ``rto_give_up``, ``rto_one_second`` (small build),
       ``zero_window_probe``, ``zero_window_with_data_outstanding``,
       ``shrinking_window``, ``lost_window_update``,
       ``keepalive``, ``delayed_ack``, ``time_wait_expiry``, ``rtos_on_one_tick``
       (fourteen sessions on the large build)

Not yet covered
---------------

.. list-table::
   :header-rows: 1

   * - Case
     - Part
   * - Every peer transition of RFC 9293 for an active open and close under
       loss, reordering and duplication (the data transfer is covered by
       ``test_loss``, the transitions without loss by ``test_control``).
     - close
   * - A reopen after a host abort that cut a resend still waiting behind
       orders of other sessions. The open wait is tested on control alone
       (``test_open``) and the report rule by the retransmit checker.
     - retransmission, control
