Design review
=============

The engine's architecture was reviewed eight times against the
requirements, first before design work started. The risk gate's plan was
reviewed before its design started, and its specification once more
before integration (see Risk gate). Each row is a concrete case that breaks the
design as it stood before the review, with its severity, the fix that the
design carries or the reason for none, and the test, assertion or run
that covers it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - #
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - 1
     - With SND.UNA not word aligned and the ring full, the order ending
       at SND.UNA + ring size writes its last ring word whole and
       overwrites up to 3 unacknowledged bytes.
     - serious
     - The ring term of RE starts at ``SND.UNA & ~3``.
     - Top test ``test_ring_limits_credit`` (receive) with SND.UNA at 0x1002. The ring invariant of the order pipeline model.
   * - 2
     - The peer shrinks its window or sends window 0 with an ACK. A
       monotonic RE keeps the old edge and an order leaves outside the
       window.
     - serious
     - RE follows the peer both ways, floored at SND.NXT.
     - Top test ``test_window_shrink_refuses_trigger``. Unit test ``right_edge_floor`` (session table). The order pipeline model.
   * - 3
     - An ACK moves SND.UNA while a go-back segment is read from the
       ring. New orders overwrite the freed words ahead of the read front.
     - serious
     - The builder discards a segment still being read when SND.UNA passes
       its start, and restarts at SND.UNA.
     - Unit test ``ack_during_read`` (retransmit builder, new orders
       written into the freed words). Top test ``ack_during_go_back``.
   * - 4
     - A template word is rewritten without its descriptor, and later
       orders carry the old sum.
     - serious
     - A template write clears the descriptor's valid bit.
     - Top test ``test_template_write_during_sum`` (registers). Unit tests ``test_cancel_sum`` and ``test_held_writes`` (template store).
   * - 5
     - An RST, close or abort between a trigger handshake and its check
       lets the order escape, commit on a CLOSED session or take the FIN's
       number.
     - serious
     - Orders are in flight from the handshake, the check reads state in
       cycle 2, and a reset force-aborts every in-flight order.
     - Top tests ``test_rst_meets_trigger`` (triggers swept across an accepted RST) and ``rst_during_frame``. Unit test ``test_session_reset`` (launch). The order pipeline model, which applies an RST in any cycle.
   * - 6
     - A control frame built in the background carries an old SND.NXT and
       the peer drops it.
     - serious
     - The arbiter writes sequence, acknowledgment and window at frame
       start, with a same-cycle SND.NXT write forwarded.
     - Unit test ``test_seq_forwarding`` (transmit arbiter). Top tests
       ``ack_at_order_end`` and ``abort_rst_at_order_end`` (an ACK and an
       RST that start in the cycle of an order's last-beat transfer).
   * - 7
     - Trigger B reads SND.NXT in the cycle that order A's last beat
       writes it, and B takes A's sequence number.
     - serious
     - The check reads SND.NXT, credit and in-flight length together in
       cycle 2, and the in-flight length clears at the edge at which
       SND.NXT takes it.
     - Unit tests ``test_back_to_back``, ``test_advance_meets_check`` and ``test_random`` (launch, SND.NXT writes and sequence numbers checked per order). Top test ``test_order_random``. The order pipeline model's check that each committed frame starts at SND.NXT.
   * - 8
     - After a FIN and an RTO, the go-back segment sends the FIN's
       sequence number as data.
     - serious
     - A FIN-sent bit ends data at SND.NXT - 1.
     - Unit test ``syn_and_fin`` (retransmit builder). Top test
       ``fin_then_rto``.
   * - 9
     - Cycle 2 chains an add, a subtract and a compare with SRAM data,
       about 3.3 ns against 3103 ps.
     - serious
     - A 14-bit credit kept by the session table, the descriptor read from
       the trigger port in cycle 0, and a 14-bit compare in cycle 2.
     - ``make synth``. Before placement, the launch unit alone has a
       worst setup slack of +855 ps, and the large build joined at the
       top, which times the check through the session table's read mux,
       has +531 ps.
   * - 10
     - Counters in a single-port RAM collide on consecutive increments.
     - serious
     - A 1R1W RAM with a queue per source.
     - Unit tests ``test_three_sources_consecutive``,
       ``test_same_counter_two_sources`` and ``test_forwarding_distances``
       (control counters). Top test ``test_counters_consecutive_and_clear``.
   * - 11
     - The timer wheel in a single-port RAM cannot re-arm fourteen RTOs in
       one tick and loses arms made during a visit.
     - serious
     - Slot bitmaps and deadlines in flops.
     - Unit tests ``many_rtos_in_one_tick`` and ``all_sessions_at_once``
       (timer wheel) with the ``timer_kept`` assertion. Top test
       ``rtos_on_one_tick``.
   * - 12
     - One checksum accumulator needs seventeen adds before beat 12 for an
       in-order template with eight fields.
     - serious
     - A separate IPv4 adder, a two-stage tree for the header terms and a
       field-sum accumulator.
     - Top tests ``late_field_deadline`` and ``pad_mode_checksum``. Unit test ``test_late_fields`` (launch). ``make synth`` as for finding 9.
   * - 13
     - A refusal and the previous order's completion meet on the result
       port in one cycle.
     - minor
     - A result queue with a stated order.
     - Unit test ``test_random`` (launch), whose scoreboard checks the result stream cycle by cycle. Model self-test ``test_result_queue_order``.
   * - 14
     - A 62-byte SYN exceeds a 64-byte cap by a beat, so a waiting order
       misses its bound.
     - minor
     - A SYN on the line is cut with ``tuser`` when an order waits, and is
       requested again.
     - Unit test ``test_syn_cut`` (transmit arbiter).
   * - 15
     - An RST answering our SYN is never acceptable, because RCV.NXT is
       undefined in SYN_SENT.
     - minor
     - In SYN_SENT an RST is accepted when its ACK acknowledges the SYN.
     - Top test ``test_syn_sent_rst_closes``. Unit test ``test_syn_sent`` (receive parser).
   * - 16
     - After an RTO the FIN outranks the go-back data and arrives out of
       order.
     - minor
     - The FIN is requested after the data before it is resent.
     - Unit test ``syn_and_fin`` (retransmit builder, the FIN is held while
       a data frame of its session waits). Top test ``fin_then_rto``.
   * - 17
     - With the host stream stalled, a segment dropped for FIFO space also
       loses its ACK and window.
     - minor
     - Only the payload is dropped.
     - Top test ``test_receive_fifo_full``. Unit test ``test_fifo_full`` (receive parser).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - #
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - S1
     - A window shrink lets RE fall behind SND.NXT when an order ends, and
       the 14-bit credit wraps to a large value.
     - serious
     - The session table raises RE to the new SND.NXT, combined with a
       same-cycle parser write, so the credit is never negative.
     - Unit test ``right_edge_floor`` (session table, the case as stated). Model self-test ``test_credit_after_zero_window_during_order``. The order pipeline model, which fails without the floor.
   * - S2
     - A small window and one lost window update block a session for good,
       because no probe runs while the window is not zero.
     - serious
     - The probe timer runs whenever nothing is outstanding and the credit
       is below the effective MSS, or after a refusal for credit.
     - Unit test ``zero_window_probe`` (timer wheel). Top test
       ``lost_window_update`` (a 1000-byte peer buffer, fifteen 64-byte
       orders and the window update lost).
   * - S3
     - A template write during the sum leaves the old word's sum marked
       valid.
     - serious
     - A write to the template being summed cancels the sum, and the
       descriptor stays invalid until it is written again.
     - Top test ``test_template_write_during_sum``. Unit test ``test_cancel_sum`` (template store, 30 delays).
   * - S4
     - The design had two opposite rules for RE on a window shrink.
     - serious
     - One rule, the RE formula of the order path, in the interface
       specification.
     - The interface specification (The receive path). Top test ``test_window_shrink_refuses_trigger``. Model self-test ``test_window_shrink_follows_peer``.
   * - S5
     - A close sends the FIN into a closed window, and the retry limit then
       resets a healthy peer.
     - serious
     - The FIN takes one byte of credit. Launch advances SND.NXT for it only
       when the credit is at least 1.
     - Unit test ``test_fin_waits_for_credit`` (launch). Top test
       ``test_close_into_zero_window``.
   * - S6
     - A reopen on the same ports meets a peer that still holds the old
       connection and answers the SYN with an ACK of an old number.
     - serious
     - In SYN_SENT such an ACK is answered with an RST at SEG.ACK, and the
       session stays in SYN_SENT.
     - Top test ``test_syn_sent_old_connection``. Unit test ``test_syn_sent`` (receive parser).

Third review
------------

The third review covered loss recovery, the timers and control before
their RTL was integrated, and read the integrated order path again. Rows
T1 to T18 were found in the design before integration, and rows T19 to
T25 in the integrated design.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - #
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - T1
     - An ACK that empties the flight lands in the cycle in which an order
       ends. The timer reads the table without a bypass, sees nothing
       outstanding and stops the RTO, so the new order is never resent.
     - serious
     - The wheel combines a same-cycle SND.NXT write and ACK of one
       session before it chooses the timer's use.
     - Unit test ``ack_meets_order_end`` (timer wheel, the order end swept from 3 cycles before to 15 after the ACK).
   * - T2
     - An SND.NXT write, an ACK and a firing of three sessions in one
       cycle need three table reads and three RTO state reads through one
       port each.
     - serious
     - RTO, backoff, retry count, sample and the use flags are per-session
       flops, so every event updates its own session in one cycle.
     - Unit tests ``random_traffic`` and ``all_sessions_at_once`` (timer wheel) with the ``timer_kept`` assertion.
   * - T3
     - A visited timer is restarted by an ACK between its deadline read
       and its firing, and fires anyway, which starts a spurious go-back.
     - serious
     - A write that sets the timer of the session while the firing
       pipeline holds it cancels the firing, and the timer is visited
       again. A write that leaves the timer running is applied after the
       firing (see T23).
     - Unit tests ``use_chosen_again`` and ``random_traffic`` (timer wheel) with the ``expiry_due`` assertion.
   * - T4
     - The peer acknowledges part of the flight with window 0. The go-back
       resends bytes outside the window, and the retry count resets a live
       peer.
     - serious
     - Resent data ends at SND.UNA + SND.WND. With a zero window the
       expiry sends a probe and does not count a retry. SYN_SENT, where
       SND.WND is still 0, resends the SYN instead.
     - Unit tests ``peer_window`` (retransmit builder), ``rto_into_zero_window`` and ``rto_in_syn_sent`` (timer wheel) with the ``segment_in_window``, ``zero_window_no_retry`` and ``syn_sent_no_request`` assertions. Top tests ``zero_window_with_data_outstanding`` and ``syn_fault``.
   * - T5
     - After 2^31 acknowledged bytes without a fast retransmit, the
       recovery point compares as ahead of SND.UNA and every later fast
       retransmit is refused.
     - serious
     - A per-session recovery bit, cleared by an ACK at or above the
       recovery point.
     - Unit test ``recovery`` (retransmit builder), which moves SND.UNA
       on by 2^31.
   * - T6
     - A session reset reaches a committed order after its last beat was
       loaded. The frame leaves without ``tuser`` but is reported
       ``ABORTED``.
     - serious
     - A reset spares an order whose last beat was loaded before the
       reset's cycle.
     - Unit test ``test_reset_sweep`` (launch, reset swept over every
       cycle with the last beat held). Top test ``test_abort_meets_trigger``.
   * - T7
     - Messages every 150 us with a 200 us delayed ACK re-arm the ACK timer
       each time, so no ACK is sent.
     - serious
     - A segment that arrives while an ACK is pending keeps the deadline.
     - Unit test ``delayed_ack_holds_deadline`` (timer wheel). Top test ``delayed_ack``.
   * - T8
     - The peer's window update is read in the cycle it is written, so the
       probe is not started, and a close into a zero window never sends
       its FIN.
     - serious
     - The timer's use is chosen again from the state as written by each
       event.
     - Unit test ``use_chosen_again`` (timer wheel). Top tests ``lost_window_update`` and ``test_close_into_zero_window``.
   * - T9
     - A retransmitted SYN is timed, so SRTT starts near 1 s and every
       loss then waits 1 s.
     - serious
     - Every expiry of the retransmission timer drops the running sample.
     - Unit tests ``rtt_estimate_and_karn`` and ``rto_backoff_and_give_up`` (timer wheel).
   * - T10
     - The SYN-ACK arrives while the state is still SYN_SENT, so neither
       keepalive nor probe starts on a quiet session.
     - minor
     - A state write to ESTABLISHED or CLOSE_WAIT chooses the timer's use
       again.
     - Unit test ``use_chosen_again`` (timer wheel) with the ``idle_state_timer`` assertion.
   * - T11
     - RTO_MAX written as 0, or keepalive and TIME_WAIT times of 2^31 or
       more, give timers that are due at once.
     - minor
     - RTO registers are clamped to 50 to 1,000,000 us, the long times are
       31 bits, and every deadline is at least 1 us ahead.
     - Unit test of the timer registers (control). Unit test ``shortest_delays`` (timer wheel). Top test ``test_register_read_write``.
   * - T12
     - A go-back segment built before a normal close leaves inside the
       next connection of the session.
     - minor
     - Entering CLOSED drops the session's retransmissions that have not
       started on the line.
     - Unit test ``closed_drops_work`` (retransmit builder).
   * - T13
     - Truncating and flooring the RTT divisions give RTOs 22 us apart.
     - minor
     - The specification fixes arithmetic shifts and the widths.
     - Unit test ``rtt_estimate_and_karn`` (timer wheel) against an independent fixed-point model. Model self-tests ``test_sender_model``.
   * - T14
     - 64 expiries in one microsecond, refusals and segments exceed one
       counter increment per cycle and overflow a small queue.
     - minor
     - Expiry counts are one pending bit per session, and every other
       source has a queue for its worst burst.
     - Unit tests ``test_worst_bursts`` and ``test_three_sources_consecutive`` (control counters) with the queue overflow assertion.
   * - T15
     - ``SESSION_EVENTS`` holds a random value after reset and raises
       ``irq`` when events are enabled.
     - minor
     - Reset clears the session events and the last error.
     - Top test ``test_reset_keeps_counters_and_clears_status``. Unit test ``test_reset_values`` (control).
   * - T16
     - With a sped-up tick a slot's visit cannot finish in one
       microsecond.
     - minor
     - A visit always completes, so timers fire late but none is lost.
     - Unit tests ``tick_rate`` and ``random_traffic`` (timer wheel, run at 24 cycles per microsecond) with the ``timer_kept`` assertion.
   * - T17
     - A counter clear or a write of 1 to a sticky bit meets an event of
       the same counter or bit.
     - minor
     - The outcomes are stated in the specification.
     - Unit tests ``test_counter_clear_meets_increment`` and ``test_error_status_and_irq`` (control).
   * - T18
     - A FIN retransmitted by the peer in TIME_WAIT does not restart the
       TIME_WAIT time, as RFC 9293 asks.
     - minor
     - Fixed later as T25.
     - See T25.
   * - T19
     - The parser reads SND.NXT about six cycles before it applies an ACK,
       so an ACK of bytes whose frame ended in those cycles is answered as
       above SND.NXT and SND.UNA does not move.
     - serious
     - Launch's SND.NXT writes are forwarded into the parser's checks.
     - Unit tests ``test_nxt_forwarding`` and
       ``test_nxt_forwarding_random`` (receive parser). Top test ``test_ack_right_after_order_end``.
   * - T20
     - Triggers on one template every few cycles hold a host write to
       that template, and the configuration port with it, for ever.
     - serious
     - Once a write waits, new triggers on its template are refused with
       ``REFUSED_TEMPLATE`` until it lands.
     - Unit tests of the held write (launch and template store). Top test ``test_template_write_not_starved``.
   * - T21
     - The receive FIFO stopped counting a packet once the host started
       to read it, so 34 packets were taken against a limit of 32.
     - serious
     - A packet counts until the host takes its last beat.
     - Unit test ``test_packet_limit`` (receive parser). Top test
       ``test_receive_fifo_packet_limit``.
   * - T22
     - Every reader of the session table got the whole entry, about
       331,000 cells with the hierarchy kept.
     - minor
     - Each reader has a port with only the fields it reads.
     - ``make -C syn netlist TOP=coa_session_table`` (the table alone,
       hierarchy kept) gives 331,107 cells with the wide ports and 216,872
       with the narrow ones.
   * - T23
     - A state write or a refusal for credit in the three cycles of a
       transmit-timer expiry cancelled the firing and put the timer 1 us
       later. Refusals every microsecond at that phase held an RTO or a
       probe off for ever.
     - serious
     - Only a write that sets the timer cancels a firing. A state write
       or refusal is applied after the firing and arms a re-evaluation
       only where the firing leaves the timer stopped (or in keepalive,
       for a refusal).
     - Unit test ``expiry_against_writes`` (timer wheel, every phase of
       the tick) with the ``timer_live`` assertion.
   * - T24
     - A delayed-ACK arm and an ACK report of the session in the same
       cycle. The report was not compared, so a frame that already
       carried the acknowledgment was followed by a second ACK.
     - minor
     - A report is compared with the RCV.NXT of a segment in its cycle,
       and one in the cycle before a segment cancels first, after which
       the segment arms afresh.
     - Unit test ``ack_report_meets_arm`` (timer wheel) with the
       ``covered_arm_cancelled`` assertion.
   * - T25
     - A FIN retransmitted by the peer in TIME_WAIT was acknowledged but
       did not restart the TIME_WAIT time (RFC 9293).
     - minor
     - The parser reports a FIN with ``seg_fin``, and the timer wheel
       restarts a TIME_WAIT timer with it.
     - Unit test ``time_wait_restart`` (timer wheel) with the
       ``time_wait_after_fin`` assertion.

Fourth review
-------------

The fourth review covered the overlapped planning of resent segments,
the cut of an offered resend, the expiry bound of the timer wheel, the
TIME_WAIT restart and the result flag behind ``ORDERS_ABORTED``, working
from the interface specification and the unit contracts alone. The
forced-abort flag on results and the delayed-ACK report rule held in
every case tried, as did the frame lengths of the resend spacing table,
the 15-cycle margin of the discard rule and the visit budget of the
wheel (at most 138 cycles against 160).

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - #
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - F1
     - The last go-back segment of a session is in the builder, and the
       next plan of the session has found the go-back over and waits for
       that segment. A second RTO expiry is resolved meanwhile and sets
       P to SND.UNA and the go-back work. When the segment completes, the
       waiting plan clears the go-back work and asks for the FIN, so the
       expiry resends no data but counts a retry. Earlier in a round the
       same restart is lost another way. A plan chained behind the
       builder's segment after the restart takes that segment's end, and
       when its own frame completes P moves past every byte from
       SND.UNA. Either way a second expiry does not start again from
       SND.UNA, and the lost bytes wait for a third expiry at twice the
       RTO.
     - serious
     - Record with every planned segment the go-back round of its session
       (a bit that each restart, open and reset toggles). A chained plan,
       a waiting plan's clear and a move of P take effect only when the
       segment's round is the current one. Otherwise the plan is given up
       and made again from SND.UNA. The RTL already kept a restart flag
       with the plan and with the builder's segment, which acts as that
       bit, so the fix is the round rule in the unit contracts and the
       interface specification.
     - Unit test ``restart_behind_built_segment`` (both cases, and it
       fails on the RTL with either flag removed). Assertions
       ``round_job``, ``round_chain``, ``round_finish`` and
       ``round_advance`` in the scheduler checker.
   * - F2
     - A go-back segment [3000, 3500) is planned with SND.UNA 1000 and a
       peer window of 4000. Before it is offered, the peer sends ACK 1000
       with window 1500, which the WL rule accepts. The discard rule
       reacts only to SND.UNA, so the segment leaves past the new right
       edge 2500, although the interface specification says resent
       segments never pass the peer's last accepted window. A built
       segment can wait behind orders for any time.
     - minor
     - State in the interface specification that a resent segment is
       bounded by the window read when it is planned, as its RCV.NXT is
       (RFC 9293 lets a sender resend old data past a shrunk window).
       Optionally discard a segment that is not yet complete when a
       window write of its session moves SND.UNA + SND.WND below its end.
       The specification now states the bound at plan time and has a row
       for it in Where requests meet. The discard is not built, because
       the parser reports no window writes to the retransmit unit.
     - Assertion ``segment_in_window`` in the scheduler checker (the
       window read at plan time). Unit test ``peer_window``.
   * - F3
     - A resend of session 5 is offered while orders of other sessions
       hold the line, and a host abort of session 5 cuts it before its
       first beat is transferred. The RST goes first, and open proceeds
       because it waits only for orders and control frames. The SYN of
       the new connection also goes ahead of the cut frame. When that
       frame's first beat is transferred, ``sent_valid`` drops the SYN's
       RTT sample, so the RTO stays at ``RTO_INITIAL``, and its
       ``ack_sent_value`` from the old connection can cancel a delayed
       ACK of the new one.
     - minor
     - Open also waits until the session has no offered resend.
       ``coa_rtx`` reports the session of the frame its sender holds
       (``offer_valid``, ``offer_session``), from the start of the slot
       read to the transfer of the last beat, and the open waits while it
       names the session being opened.
     - Unit test ``test_open`` (``make test``, control). Assertions
       ``report_while_offered`` and ``offer_held_to_end`` in the builder
       checker, run by every retransmit unit test.
   * - F4
     - The TIME_WAIT timer of a session is visited in cycle v and acts in
       v + 3. A peer FIN whose last beat arrives between v - 19 and v + 2
       is parsed in TIME_WAIT and acknowledged, but its restart reaches
       the wheel with the segment's action, twelve cycles after
       ``seg_valid`` and after the expiry has acted. Control writes CLOSED
       from v + 7, so the session closes within about 26 cycles of that
       FIN instead of ``TIME_WAIT_TIME`` after it.
     - minor
     - Apply the restart as a transmit-timer hit in the cycle of
       ``seg_valid``, so it drops an expiry that has not acted. State in
       the interface specification the few cycles that remain between the
       expiry's action and the CLOSED write, in which a FIN is
       acknowledged without a restart.
     - Unit test ``time_wait_fin_meets_expiry`` (timer wheel, the FIN swept
       from 16 cycles before to 5 after the expiry's action) with the
       ``time_wait_after_fin`` assertion.
   * - F5
     - A host abort writes CLOSED in the cycle after the session's RTO
       timer is visited, with the retry count at ``RETRY_LIMIT``. The
       interface specification says both that a state write meeting an
       expiry is applied after the expiry, so the give-up is reported
       (``ERROR_STATUS`` bit 0, ``SESSION_LAST_ERROR`` 2,
       ``RTO_TIMEOUTS``), and that a timer stopped between its visit and
       its expiry does not expire. The timer state contract drops the
       item (``closed_hit``). A model written from the specification can
       take either outcome.
     - minor
     - Limit the rule that an expiry is taken first to state writes other
       than CLOSED and TIME_WAIT, and to refusals, and add a row to Where
       requests meet, in which a write to CLOSED or TIME_WAIT cancels an
       expiry of the session that has not acted.
     - Unit test ``close_meets_expiry`` (timer wheel, CLOSED and TIME_WAIT
       swept from 6 cycles before to 3 after the action of a give-up).

Fifth review
------------

The fifth review covered the pending counts and the host wait of the
counters, a tick rate written while the engine runs, SND.NXT writes in
TIME_WAIT and the hold of background frames by triggers before their
check, working from the interface specification and the unit contracts
alone.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - #
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - V1
     - ``TICK_INCREMENT`` is 20000 and ``TICK_MODULUS`` 20001, about one
       microsecond per cycle, which the register map allows. ``RTO_MIN``,
       ``RTO_MAX`` and ``RTO_INITIAL`` are 50, and session 0 has data
       outstanding and a silent peer, so its RTO expires about every 50
       to 100 cycles. Refused triggers at the port rate, spread over
       sessions 1 to 63, keep an ``ORDERS_REFUSED`` count pending in each
       of them. With a host read every 8 cycles and a received frame
       every 16 cycles, a round of the pending-count visit takes about 200
       cycles (the counter contract allows 1,059). The next ``rto_valid``
       of session 0 then finds its RTO bit still set, and the expiry is
       lost or fails the bound checker. The contract relies on 50 us
       being 16,113 cycles, which holds only at the reset tick, while the
       interface specification says that no event is lost under any load.
     - minor
     - The interface specification states as its limit that
       ``RTO_TIMEOUTS`` is exact while (``RTO_MIN`` - 3) x
       floor(``TICK_MODULUS / TICK_INCREMENT``) is at least 1,100 cycles,
       24 cycles per microsecond at 50 us, and the counter contract gives
       the arithmetic. The RTL is unchanged. The counter checker fails a
       run in which an RTO or give-up meets its own pending bit.
     - ``test_rto_at_tick_limit`` (counter unit, both builds)
   * - V2
     - Refusals of session 3 are taken while the visit is busy with other
       sessions, so several hundred of them wait in its pending
       ``ORDERS_REFUSED`` count, and the block is then reset. The
       interface specification says that counters are not cleared by
       reset and that no event is lost, and also that reset empties every
       queue and buffer. The counter contract does not say what reset
       does to the pending counts and the queues. A verifier cannot tell
       whether a read after the reset returns the count with those
       refusals, without them, or a value left from power-up.
       ``test_reset_keeps_counters_and_clears_status`` resets only after
       the counts have settled.
     - minor
     - The interface specification (Counters and Reset) states what the
       RTL does. Reset drops the pending counts, queued increments and
       unanswered operations and keeps the RAM, so a counter after reset
       lies between its last answered read and the events before the
       reset, with every event 1,100 cycles older kept. Global counters
       are cleared.
     - ``test_reset_during_refusal_storm`` (counter unit, both builds)
   * - V3
     - Sessions 1 to 16 have only their FIN outstanding and two duplicate
       ACKs each. An RTO storm of sessions 17 to 63 gives the retransmit
       resolver 47 events at four cycles each, and the third duplicate
       ACKs of sessions 1 to 16 arrive meanwhile, one every 16 cycles.
       Once the storm is resolved, up to 11 lone-FIN fast retransmits
       reach the counters in 44 cycles, one every 4 cycles. The counter
       contract sizes the fast retransmit queue for one entry every 14
       cycles (4 in a host hold of 55 cycles) and counts the lone FIN at
       one per received frame, so its queued load of 0.393 and the
       5-entry bound do not follow for this queue. During the burst the
       queued load is 0.643, and the pending-count bound with that backlog
       is about 1,214 cycles, still within 11 bits. No overflow was found,
       because the lists at a freeze stayed short in every case built,
       but the sizing no longer proves the queue safe.
     - minor
     - The counter contract bounds a burst at 16 lone-FIN fast
       retransmits in 64 cycles, shows that host holds stay at 8 cycles
       or less so the fast retransmit queue needs at most 4 entries, and
       raises the pending-count bound to 1,099 cycles.
     - ``test_fast_retransmit_burst`` (counter unit, both builds, queue
       checker on)
   * - V4
     - ``TICK_MODULUS`` is 20625 and ``TICK_INCREMENT`` 20000. A tick
       leaves the phase at 19,999, and ``TICK_INCREMENT`` 64 applies in
       the next cycle. The phase is below the modulus, so the new wrap
       rule does not act, and the next advance of ``TIME_NOW`` comes 10
       cycles after the last one (1 cycle with an old increment of 20624
       and the phase at 20623). The interface specification says that,
       apart from the one wrap, the advances after a change are at least
       322 cycles apart. The tick checker compares only ticks under one
       setting, so a model written from the specification rejects the
       design.
     - minor
     - The interface specification now says that the phase is carried,
       that the first advance under the new values comes when it reaches
       the modulus, and that the spacing holds from that advance on. The
       tick checker already compares only ticks under one setting.
     - ``tick_rate_change`` (timer wheel unit) with the reviewer's case
       and a check of the first advance against the carried phase
   * - V5
     - The TIME_WAIT expiry of session 2 acts in cycle v + 3 and stops the
       transmit timer, and control writes CLOSED from v + 7, later when
       other expiries or parser events come first. An SND.NXT write in
       between finds the timer stopped and no segment in flight that read
       TIME_WAIT, so by the ``nxt_wr_*`` contract it arms the RTO and
       starts an RTT sample while the session is still in TIME_WAIT. The
       timer wheel contract says that an SND.NXT write never arms the RTO
       of a session in TIME_WAIT. The CLOSED write stops the timer again
       and nothing leaves, but a checker written from that sentence fails.
     - minor
     - The timer wheel contract is narrowed to a running TIME_WAIT
       timer, and says that a write after the TIME_WAIT expiry arms the
       RTO, which the CLOSED write stops. An expiry before CLOSED would
       restart TIME_WAIT, not send. The RTL is unchanged.
     - ``send_meets_time_wait`` (timer wheel unit), SND.NXT writes 1 to 5
       cycles after the expiry acts
   * - V6
     - Session 1 has a full ring and the peer's ACKs were lost, so its
       credit is zero. The strategy holds ``s_trig_valid`` high for
       session 1. Each trigger is refused in cycle 2 and the next
       handshake comes in cycle 3, so a trigger before its check holds
       background frames back in every cycle. The go-back of session 1
       never leaves, SND.UNA never moves, and every trigger is refused
       for as long as the strategy retries. Every ACK, probe, FIN, RST,
       SYN and resend of the other sessions waits as well, on a line that
       carries no beat. The requirements have retransmissions, ACKs and
       probes fill idle time, and the interface specification asks the
       strategy to pace its retries without saying by how much.
     - serious
     - Fixed. Launch masks a trigger handshake in the cycle after a
       refusal (cycle 3 of the refused trigger) out of ``order_wait``,
       using the refusal registered in cycle 2, so a ready background
       frame can start there and offers its first beat in cycle 4. Retries
       at the port rate let one background frame through per refusal. An
       order whose handshake took that cycle waits behind at most that one
       frame, at most one capped frame plus 1 cycle. Holding background
       frames only for checked triggers was rejected, because the check
       ends in cycle 2 and a frame started in cycle 0 or 1 would delay an
       order on an idle line by a whole frame.
     - ``refused_retries_during_go_back`` (small and large),
       ``test_refused_retries`` of the launch and arbiter unit tests,
       ``make formal-coa_tx_arbiter``
   * - V7
     - A trigger that is refused has its handshake in cycle 0. The
       interface specification holds background frames back until its
       check (cycle 2), and the launch contract holds ``order_wait`` high
       until the order is refused, which is caused in cycle 2 and issued
       in cycle 3. Neither gives the first cycle in which a background
       frame can start after the refusal, or whether a strategy that
       triggers again in cycle 3, or in cycle 4 after seeing the result,
       lets one through. The pacing that the specification asks for can
       be neither followed nor tested.
     - minor
     - The transmit arbiter section of the interface specification now
       gives the cycles in which a trigger holds background frames
       (accepted: cycle 0 to its first transfer, refused: cycles 0 to 2,
       not in a handshake cycle that follows a refusal) and that a
       background frame chosen at a boundary in cycle c offers its first
       beat in c + 1.
     - ``test_refused_retries`` of the launch unit test (``order_wait``
       per cycle against that rule) and of the arbiter unit test
       (background starts only in cycle 4 of a refused trigger)
   * - V8
     - Session 2 is being opened and its SYN, 16 beats long, is
       requested. The strategy triggers the CLOSED session 5 every 16
       cycles, and every trigger is refused. The gap between the holds of
       two triggers is 13 cycles, so each SYN that starts is cut with
       ``tuser`` by the next handshake and requested again. Session 2
       stays in SYN_SENT until its retry limit gives up, although no order
       uses the line. Any shorter period has the same effect.
     - minor
     - Fixed by the same change. A SYN is cut only while an order that
       passed its check waits (launch's ``order_checked``, from cycle 3).
       A cut from cycle 3 still ends the SYN within one capped frame of the
       trigger, and refused triggers never cut it.
     - ``open_during_refused_triggers`` (small and large),
       ``test_refused_retries`` and ``test_syn_cut`` of the arbiter unit
       test
   * - V9
     - The known issues in the README still describe the design before
       these changes. Item 4 gives a burst of ``TIME_NOW`` advances after
       a smaller ``TICK_MODULUS`` is written, and item 7 counter reads of
       about 220 cycles, while the interface specification now gives one
       wrap and an answer within 63 cycles.
     - minor
     - Both items were removed from the known issues.
     - The README known issues, read against the specification.

Sixth review
------------

The sixth review ran both blocks at their ports against their
specifications with the bound checkers on, and read the layout
constraints against the paths they time. S1 to S7 were found that way,
and S8 while S2 was fixed.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - #
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - S1
     - A go-back waits while the strategy retries a trigger into a full
       window, committing each one in its handshake cycle. The ready
       rises in cycle 1 or 2 of every retry, every cycle counts as an
       order waiting, and no resent segment or ACK leaves until the
       retries stop. A trigger taken in cycle 1 of one decided in its
       handshake cycle also starts in its cycle 4.
     - serious
     - ``s_trig_ready`` stays low in cycles 1 and 2 of every trigger, so
       cycle 3 of a refusal is left to background frames and a trigger
       is never taken before the one ahead of it is checked.
     - ``go_back_under_decided_retries``,
       ``first_beat_after_refused_trigger``,
       ``committed_retries_during_go_back``; ``test_decided_trigger_holds_ready``
       and ``test_decided_retries`` (launch)
   * - S2
     - The SND.NXT write of an order's last transfer was registered. An
       ACK or RST starting in the cycle after the transfer carried the
       old SND.NXT, and a peer segment taking effect in that cycle
       missed the advance (a duplicate ACK not counted, an ACK of the
       last byte dropped).
     - serious
     - The launch writes SND.NXT in the transfer cycle, from registers
       and the order tready, and the in-flight length of the check
       drops the order at the same edge.
     - ``ack_at_order_end``, ``abort_rst_at_order_end``,
       ``test_pure_ack_around_order_end``; ``test_advance_meets_check``
       (launch)
   * - S3
     - An order cut while the MAC stalls, with the next order staged:
       the staged order's first word was read only after the cut beat
       was loaded, so one MAC-ready cycle passed idle.
     - minor
     - The launch reads the next slot's first header word ahead into a
       register of its own. A session reset that cuts the current frame
       turns the header read to that word in the same cycle, so the
       layout constraints split the header read address's cycle between
       the launch (out at 0.4 of the period) and the template store.
     - ``staged_order_behind_cut_frame``,
       ``staged_order_behind_one_beat_abort``; ``test_staged_behind_cut``
       (launch); ``make pnr-signoff`` of the template store
   * - S4
     - The gate's ``UNDOS``, ``DECISION_DROPS`` and ``RESULT_DROPS``
       counted their event one cycle late against the register map's
       read and clear rule.
     - minor
     - Each event reaches the counters and the event bits in its own
       cycle.
     - ``counters_at_event_cycle``; the exposure unit bench checks
       ``event_undo`` in every cycle
   * - S5
     - A one-cycle reset from power-up: ``host_one_response`` of the
       retransmit checker looked back two cycles, into the cycle before
       the reset, and fired for some initial states. Six other checkers
       looked back across a reset in the same way.
     - minor
     - Every property that looks back more than one cycle also requires
       the cycles it reads to be out of reset.
     - ``power_up_one_cycle_reset`` (engine and gate, 8 initial states
       per build); ``one_cycle_reset_after_read`` (retransmit)
   * - S6
     - The template store's layout timed its descriptor address from 0.2
       of the period, although the trigger drives it through the launch
       from 0.5 of the period.
     - serious
     - The layout constraints give the launch's descriptor outputs and
       the store's descriptor inputs 0.45 and 0.55 of the period.
     - ``make pnr`` and ``make synth`` of both units
   * - S7
     - ``make synth`` cut every path from ``rst``, and only the small
       build is laid out, so the large build's reset was timed nowhere.
     - minor
     - The reset is timed through the buffer tree that repair builds
       before placement, and each unit reports its worst reset slack.
     - ``make synth``
   * - S8
     - With S2 the SND.NXT write depends on the MAC's tready in the same
       cycle, through the arbiter and the launch, while each unit's
       layout timed ``nxt_wr_*`` and the order tready from 0.2 of the
       period.
     - serious
     - The constraints split that cycle between the arbiter's order
       tready (out at 0.3), the launch's write (out at 0.4) and its
       readers.
     - ``make synth`` joined, ``make pnr`` of the launch, session table,
       receive parser, arbiter and timer wheel

Seventh review
--------------

The seventh review ran the engine at its ports with triggers retried
into a closed window while other sessions' orders streamed, and then read
the launch and the other units for values read ahead and counted as used
for a slot, session or entry that is freed in the same cycle. E1 was found
by the run, E2 and E3 by the reading.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - #
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - E1
     - An order of session 0 with a 15-beat frame is triggered in cycle
       0, a trigger of a session without credit in cycle 12 is refused in
       its cycle 2, and an order triggered in its cycle 3 is staged in the
       refused order's slot. The launch reader read that slot's first
       header word ahead in cycle 14 and moved to the slot in cycle 15
       with the word counted as read, although the refusal dropped it. The
       staged order's frame left shifted by one word and one word short,
       with tvalid falling inside it.
     - serious
     - A word read ahead counts as read only while its slot is valid, not
       loaded, and not refused or cut in the same cycle, which is the test
       that decides whether the word is kept.
     - ``staged_order_in_refused_cycle_three``,
       ``staged_order_behind_refusal_sweep``,
       ``staged_order_behind_refusal_with_pauses``,
       ``staged_order_behind_refusal_after_abort``,
       ``staged_credit_refusal_then_order``,
       ``staged_reset_then_order``, ``refused_retries_among_orders``,
       ``refused_retries_among_orders_paused``;
       ``test_lookahead_meets_refusal``,
       ``test_lookahead_refusal_sweep``, ``test_lookahead_refusal_cut``
       (launch unit); ``word_in_order`` and ``no_gap`` in the launch proof
   * - E2
     - The launch proof checked the slot state and SND.NXT but neither the
       order of the words in a frame nor tvalid inside it, so E1 passed
       it.
     - minor
     - The proof's template memories return words tagged with their
       address, and it proves that every beat carries the word of its own
       index and that tvalid stays high inside a frame.
     - ``make formal`` (``coa_launch``), which fails by induction without
       the fix of E1
   * - E3
     - A received segment of 1,400 payload bytes is looked up on session 0
       at its beat 11, the host aborts session 0 and opens it to another
       remote port before its last beat, and the segment is then decided
       as the old connection's. It is counted as ``DROP_STATE`` instead
       of ``DROP_NO_SESSION`` and draws an RST to the new remote port.
     - serious
     - Fixed with N1 of the eighth review.
     - See N1.

Eighth review
-------------

The eighth review ran E3 at the engine's ports and then read the receive
path, control, the arbiter, the retransmit unit and the timers for a
session number taken in one cycle and used later, with a close and an
open of that session in between. N1 is E3. N2 to N4 were found by the
reading and N5 and N6 by probes of the window after a segment's decision.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - #
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - N1
     - Session 0 is ESTABLISHED. A 1,400-byte segment of its peer starts in
       cycle 0, the host aborts session 0 in cycle 21 and opens it to
       another remote port in cycle 34, and the segment ends in cycle 363.
       The parser held the lookup of beat 11 and judged the segment by the
       state at its decision alone, so it was taken as a segment of the
       new connection in SYN_SENT, counted as ``DROP_STATE`` and answered
       with an RST to the new remote port. The same held for a peer RST, a
       give-up or the end of TIME_WAIT followed by an open, and for an open
       to the same remote port.
     - serious
     - The parser marks the looked-up session when its lookup key is
       written from the lookup's cycle until the cycle before the decision,
       and the decision drops a marked segment as ``DROP_NO_SESSION``. The
       interface specification states when the keys and the state are read
       and how the session's counters take such a segment.
     - ``test_reopen_during_received_segment``,
       ``test_reopen_during_segment_exact_cycles``,
       ``test_reopen_same_port_during_segment``,
       ``test_reopen_after_peer_rst_during_segment``,
       ``test_reopen_after_give_up_during_segment``,
       ``test_reopen_after_time_wait_during_segment``,
       ``test_segment_meets_abort_and_reopen``; ``test_key_write_race``,
       ``test_key_write_race_back_to_back`` (receive parser unit); the
       parser checker's assertion that such a segment has no other result
   * - N2
     - A session gives up and the host's open of it is checked in the cycle
       of the CLOSED write or the next. The open tested for quiet before
       the give-up's RST was pending, initialized the session, and the RST
       left to the old remote port with the new ISN + 1 and an ACK of 0, so
       the old peer dropped it and was never reset.
     - serious
     - The open tests for quiet from 7 cycles after its check on, with
       control's request stage idle.
     - ``give_up_meets_open_established``,
       ``give_up_meets_open_syn_sent``, ``give_up_meets_open_after_ack``;
       ``test_open_quiet_window`` (control unit); the control checker's
       assertion on the open's init, and the top-level checker's assertion
       that nothing of the session is pending at the init
   * - N3
     - A FIN sent again in TIME_WAIT ends 5 cycles before the TIME_WAIT
       expiry's CLOSED write and is acknowledged. An open checked in the
       cycle of that write passed its quiet test before the ACK request was
       pending, and the ACK left on the old connection's header with the
       new ISN + 1 and an ACK of 0.
     - serious
     - The fix of N2. The ACK request is pending 7 cycles after the CLOSED
       write at the latest.
     - ``time_wait_end_meets_open``,
       ``time_wait_end_meets_open_busy_line``, ``test_open_quiet_window``
   * - N4
     - In the race of N2, an open whose init falls exactly 20 cycles after
       the last beat of an old segment that advanced SND.UNA lets the
       timers' segment item write the old connection's RTO into the new
       session, whose SYN is then resent after twice that RTO instead of
       after ``RTO_INITIAL``.
     - minor
     - The fix of N2 puts the init at least 18 cycles after the open's
       check, so the item finds the session closed and is dropped.
     - Not reached by a test. It needs a one-cycle coincidence, which the
       give-up sweeps above did not meet on the design before the fix.
   * - N5
     - A SYN-ACK ends 5 to 10 cycles before a host abort's CLOSED write. It
       is taken by the old connection, and the ACK it asks for comes after
       the abort has dropped the session's pending control frames, so the
       ACK leaves after the abort's RST.
     - minor
     - Not fixed (README, known issues).
     - ``abort_after_old_segment`` (known issue)
   * - N6
     - In the same race, the SYN-ACK's event reaches control after the
       CLOSED write and is not applied, so the session's ESTABLISHED event
       bit is never set although the segment came first.
     - minor
     - Not fixed (README, known issues).
     - ``abort_after_old_segment`` (known issue)

Risk gate
---------

The gate's plan was reviewed before design work on the gate, with R1 to
R5 as the result. Its specification, which changed the plan in places
(the settle rule after a reset of the gate, the update order of the
exposure store, kills reaching a held commit), was reviewed again before
the units were joined, with G1 to G12 as the result. Test names without
a file are cocotb tests of ``dv/risk/test_risk_gate.py`` (gate top) or
``dv/system/test_system.py`` (gate in front of the engine), run on both
builds.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - #
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - R1
     - The descriptor takes the price as a constant, so the gate has no
       offset for it. The strategy writes a late field of 5,000,000 over
       the price bytes, the engine accepts it, and the gate passes a
       notional of 1,000.
     - serious
     - Every descriptor holds the offset of both values. A field that
       touches a constant value, or a late-sourced value at another
       offset, fails the order with ``FIELD``.
     - ``constant_price_overwrite``, ``verdict_mix`` (system); unit tests
       ``overlap_offsets`` and ``each_code`` (check)
   * - R2
     - The verdict is ready in cycle 8 and the commit flop presents the
       commit in cycle 9. In cycle 9 the strategy rewrites the price. The
       engine applies the field first, then the commit, and sends an
       unchecked price.
     - serious
     - The commit output is masked in any cycle in which a field touches
       a checked value, and waits for the new version's verdict.
     - ``late_field_in_commit_cycle``, ``masked_commit``,
       ``rewrite_while_commit_held``; ``test_commit_masked`` (tracker);
       tracker checker: no commit with ``field_touch``
   * - R3
     - N1 is aborted by a decision forwarded in cycle 2, then refused.
       N2 triggers in cycle 3 and N1's refusal, issued in cycle 4, is
       matched to N2. N2's commit is dropped and the engine stops taking
       triggers.
     - serious
     - No decision is forwarded before cycle 4. The ready in cycle 3
       tells refused from accepted, and a refusal goes to the oldest
       order marked refused.
     - ``refusal_after_next_trigger``; ``test_refusal_after_next_trigger``
       (tracker); gate checker: no decision before cycle 4
   * - R4
     - The gate is reset while the engine holds an accepted open order.
       The gate has no record and drops the strategy's commit, and the
       engine's ready stays low for ever.
     - serious
     - From the end of its reset until it first sees the ready high, the
       gate presents an abort in every cycle in which the ready is low.
       Results with no record are dropped and counted.
     - ``gate_reset_with_open_order``, ``gate_reset_mid_traffic``,
       ``gate_reset_in_traffic`` (system); ``test_reset_drain`` (tracker)
   * - R5
     - At line rate, A's last beat is sent in cycle X, B leaves staging, C
       triggers in X + 1 and A's result comes in X + 2. A two-entry
       tracker loses C's record or matches every later result one order
       off.
     - serious
     - The tracker holds four records, with the bound derived in the
       specification and asserted.
     - ``three_orders_awaiting_results``, ``four_records``,
       ``line_rate`` (system); ``test_three_records_line_rate`` and
       ``test_four_records`` (tracker); tracker checker: record bound
   * - G1
     - A has constant values, version 0, and its commit is forwarded in
       its cycle 9. B triggers in the next cycle and the strategy commits.
       In B's cycle 3 the pipeline still gives A's evaluation of version 0,
       which passes, and B's out-of-band price is committed in cycle 4.
     - serious
     - A verdict is current only for the same order and version, and no
       verdict of an order is used before its cycle 8. The check marks an
       evaluation valid only when no handshake came during it.
     - ``random_traffic``, ``random_traffic_busy_line`` (every decision
       compared with the model); ``test_decision_cycles`` (tracker);
       ``version_and_timing`` (check)
   * - G2
     - The commit flop is set again in the cycle of its own forward, so
       the commit appears in the next cycle as well, where the engine
       applies it to the next trigger. The commit add is taken twice.
     - serious
     - Neither decision flop is set in a cycle in which the order's
       decision is forwarded.
     - ``test_no_second_forward`` (tracker); tracker checker:
       ``flops_clear_after_forward``, ``quiet_after_forward``
   * - G3
     - With a 2-bit version, four price fields after an evaluation's start
       wrap the version, and a verdict of the old price counts as current.
     - serious
     - The version is 4 bits. At most 6 fields land between the start of
       an evaluation and its verdict.
     - ``version_and_timing`` (check), including a version wrap
   * - G4
     - After a gate reset an old order's ``COMMITTED`` result arrives in
       cycle 3 of the first new order, is matched to its undecided record
       and frees it. The new order gets no decision and the engine stops.
     - serious
     - A final result is never matched to an undecided record. It is
       dropped, counted and sets ``MISMATCH``, and the open order keeps
       its record.
     - ``test_stale_result_undecided`` and ``test_reset_stale_results``
       (tracker)
   * - G5
     - An old order is held by a MAC pause of 3,000 cycles after a gate
       reset. ``SETTLED`` comes after 1,536 cycles, software enables the
       gate, and the old result is matched to a new order, which leaves
       the exposure understated.
     - serious
     - ``SETTLE_TIME`` is 24 bits, and the specification states the rule
       as a timing assumption with how to set it for a MAC that pauses.
       The limit stays (known issues).
     - ``settle_and_enable``; ``test_settle_time_wide`` (registers)
   * - G6
     - A session kill is written while a commit is held for a verdict that
       was started before the kill. The verdict passes and the commit goes
       out three cycles after the kill took effect.
     - serious
     - The tracker takes the live enable and kill bits. A held commit
       becomes an abort with ``DISABLED`` or ``SESSION_KILLED`` in the
       cycle after the first killed cycle.
     - ``kill_reaches_held_commit``, ``kill_while_held`` (system);
       ``test_kill_stops_held_commit`` (tracker)
   * - G7
     - The burst of a session with one token is written to 0, the next
       refill caps the bucket at 0, and the order's take wraps the token
       count to 65,535 tokens.
     - serious
     - A take stops at zero.
     - ``refill_take_give`` (rate), with bursts of 0 written during
       traffic
   * - G8
     - An adjustment drives the used notional near 2^63 - 1 and a commit
       add saturates it. The undo then leaves it 991 below its right
       value.
     - minor
     - The specification states that an update which saturates is not
       restored exactly by its undo. It needs adjustments near the
       limits.
     - ``one_entry_back_to_back`` (exposure), with saturation
   * - G9
     - The record bound was argued with frames of at least 14 beats, but
       an order aborted before its second beat sends one beat, so two
       finished orders can await their results together.
     - minor
     - The derivation counts one-beat frames, and the bound stays four.
     - ``four_records``; ``test_four_records`` (tracker)
   * - G10
     - The in-time claim left out the strategy's own commit cycle. With no
       checked field, a commit in the cycle of the last beat is in time
       for the engine alone but forwarded a cycle late by the gate.
     - minor
     - The specification gives the condition: commit by L - 1 and the
       last checked field by L - 8.
     - ``late_commit`` (system), which sweeps commits up to and past the
       last beat
   * - G11
     - The settle rule was worded from an order's decision, but the count
       restarts at each handshake, so an order decided late could have
       its result after ``SETTLED``.
     - minor
     - The rule is stated from the handshake, and for old orders from the
       drain's end.
     - ``settle_and_enable``
   * - G12
     - The loop from the engine's ready through the drain abort back into
       the engine is timed by neither block alone.
     - minor
     - The engine contract asks for a ready from flops through a few
       gates. The joined loop is not timed (known issues).
     - Not covered by a run.
