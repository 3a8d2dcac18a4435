Test plan
=========

The tests run under ``make test``: unit testbenches in ``dv/units`` and
top-level tests in ``dv/tests``, all cocotb on Verilator with every bound
checker in ``dv/checkers`` and a random initial state. Expected values come
from the transaction-level model (``dv/tb/model.py``), the peer model
(``dv/tb/peer.py``) or a Python computation written for the test, and every
frame that the MAC model passes goes through scapy and tshark.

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

Planned with the parts not built yet
------------------------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Part
   * - An ACK moves SND.UNA past a segment still being read from the ring,
       and new orders overwrite the freed words: the segment is discarded
       and restarted at SND.UNA.
     - retransmission
   * - FIN sent, then an RTO: the go-back data ends at SND.NXT - 1 and the
       FIN follows it.
     - retransmission
   * - Fourteen RTOs on one tick re-armed in the same visit.
     - timer wheel
   * - A 1000-byte peer buffer, fifteen 64-byte orders, the window update
       lost: the probe runs because the credit is below the effective MSS,
       and orders are accepted again.
     - timer wheel
   * - Every peer transition of RFC 9293 for an active open, loss,
       reordering and duplication at 1% in both directions.
     - retransmission, timers, close
