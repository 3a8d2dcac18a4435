Test plan
=========

``make test`` runs the unit testbenches in ``dv/units`` and the top-level
tests in ``dv/tests``, all in cocotb on Verilator with every bound checker
in ``dv/checkers`` and a random initial state. Expected values come
from the transaction-level model (``dv/tb/model.py``), the retransmission and
timer model (``dv/tb/sender_model.py``), the peer model (``dv/tb/peer.py``)
or a Python computation written for the test, and every frame that the MAC
model passes goes through scapy and tshark.

The initial state comes from seed 1, from ``COA_INIT_SEED``, or from the
``init_seed`` argument of ``run`` in ``dv/sim.py`` for one run. The
checkers hold from the first cycle after a reset of any length, including
one cycle from power-up: a property that looks back several cycles counts
only the cycles since the reset. A test that starts from its own initial
state calls ``power_up`` from ``dv/clock_reset.py`` before the clock
starts, because Verilator can otherwise show a rising clock edge at time
zero while ``rst`` is still random. With ``one_edge_reset`` it also ends
the reset after the first rising edge.

Every data segment the engine sends, first copy or retransmission, is
compared byte for byte with the bytes committed at its sequence numbers, and
the peer compares every byte it receives again with its first copy. A timer
is checked against a window of cycles from the cycle that armed it. The
window runs from one microsecond before the deadline, because the arming
cycle can fall anywhere in a microsecond, to the deadline plus the wheel's
2 us and the time to build the frame that shows the expiry. With a sped-up
tick (fewer than 160 cycles per microsecond) the wheel has no bound, and the
tests allow 1% of the timer on top.

The connection tests under loss set a fault on the next frame of one kind
(the SYN, the SYN-ACK, a FIN, an ACK or an RST) in one direction of the peer
model's link, which loses it, duplicates it back to back or delays it past
the RTO of either end. The engine's state is read from ``SESSION_STATE``
and checked with the peer model's against RFC 9293 while the frame is
missing and again at the end. In these tests the peer resends an
unanswered SYN-ACK and answers a segment for no connection with an RST, as
RFC 9293 asks of it. They run the tick at 160 cycles per microsecond, the
fewest at which the wheel keeps its 2 us bound, to halve the simulated
cycles.

The timer tests let the clock run without the cycle loop while every port
is idle. Even so, ``rto_one_second`` takes about six minutes on the small
build, so it is not run on the large one. It runs under ``make test-long``
with the large-build runs of the loss tests and of the timer wheel's 1 s
RTO.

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
     - ``late_field_deadline`` (accepted in cycle B/4 - 2 and forced
       abort in B/4 - 1 in pad mode, cycles 10 and 11 in in-order mode, even
       and odd offsets), ``late_field_deadline_moved`` (both modes, a field
       in the last cycle of the beat before its deadline beat is accepted
       and one in the first cycle of the deadline beat is forced, with that
       beat held by the MAC and with the order staged behind a 256-byte
       order), ``pad_mode_checksum``, ``forced_field_codes``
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
       ``test_close_meets_trigger`` (closes swept across a trigger),
       ``open_during_refused_triggers`` (a session opened to ESTABLISHED
       while a CLOSED session is triggered every 16 cycles),
       ``refused_retries_during_go_back`` (retries at the port rate into a
       full ring, the resend leaves, the credit returns and every accepted
       order starts within one capped frame plus 3 cycles),
       ``committed_retries_during_go_back`` (the same with every retry
       committed in its handshake cycle)
   * - Line sharing
     - ``first_beat_after_refused_trigger`` (an order triggered in cycle 1,
       2 or 3 of a refused trigger decided in cycle 0, 1 or 2 starts in its
       own cycle 3), ``staged_order_behind_one_beat_abort`` (an order
       aborted in cycle 0, 1 or 2 is one beat, and the next order follows
       that beat at once), ``staged_order_behind_cut_frame`` (a strategy or
       forced abort during 3 to 30 cycles of MAC backpressure, with the
       staged order's first beat in the cycle after the cut beat),
       ``go_back_under_decided_retries`` (retries committed in their
       handshake cycle and refused for credit, while the resend leaves in
       its RTO window, a peer segment is acknowledged within 400 cycles and
       the credit returns), ``staged_abort_then_order``,
       ``staged_reset_then_order`` and ``staged_credit_refusal_then_order``
       (an order staged behind a 15- or 44-beat frame of another session is
       aborted in its cycle 1, 2 or 3, reset by a peer RST whose reset's
       cycle falls in its cycle 1, 2, 3 or later, or refused for credit,
       and the next order is triggered in the first cycle in which
       ``s_trig_ready`` is high. The event is swept from 8 cycles, or 7 for
       the refusal, before the frame ahead's last-beat transfer to 1 cycle
       after it, with ``tready`` always high and with a 3-cycle MAC pause
       around that last beat. Every frame is compared beat by beat with the
       model, and so are its first-beat cycle, the cycle of every result
       and the order counters),
       ``staged_order_in_refused_cycle_three`` (a 15-beat order, a trigger
       refused for credit in its cycle 12 and a 24-beat order in cycle 3 of
       the refusal, whose beats follow the first frame at once and match
       the model from the destination MAC on),
       ``staged_order_behind_refusal_sweep`` (the same with the refused
       trigger in every cycle of a 15, 24 or 44-beat frame ahead),
       ``staged_order_behind_refusal_with_pauses`` (the same with the MAC
       not ready for 1 or 3 cycles around the end of a 15-beat frame),
       ``staged_order_behind_refusal_after_abort`` (the frame ahead cut
       late by a strategy abort, with and without backpressure, or by a
       session reset from a peer RST),
       ``refused_retries_among_orders`` (two seeds of
       3,000 triggers with tready always high, in which bursts of retries at
       the port rate on sessions with a zero peer window are each refused
       for credit among random orders of 6 to 120 bytes, and at least one
       trigger in 30 is an order staged in cycle 3 of a refused trigger),
       ``refused_retries_among_orders_paused`` (the same with random MAC
       pauses)
   * - Connection states and commands
     - ``test_active_close`` (TIME_WAIT timed against
       ``TIME_WAIT_TIME``), ``test_passive_close``,
       ``test_simultaneous_close`` (a FIN again 5 us into TIME_WAIT restarts
       it), ``test_peer_fin_while_fin_waits``,
       ``test_rst_in_every_state``,
       ``test_abort_in_every_state``, ``test_command_results`` (results 0
       to 5), ``test_keepalive_give_up``, ``test_retransmission_give_up``,
       ``test_reopen_meets_old_connection``, and the reopen tests of the
       next row
   * - Sessions closed and opened around a received segment
     - ``test_reopen_during_received_segment`` (an in-order segment of
       the old connection with 1,400 payload bytes starts 20 cycles before
       a host abort, and session 0 is opened to another remote port before
       its last beat. It is dropped as ``DROP_NO_SESSION`` with no frame but
       the RST and the SYN, and counted in the session's
       ``SEGMENTS_DROPPED`` and not in ``SEGMENTS_RECEIVED``),
       ``test_reopen_around_received_segment`` (the same segment sent after
       the open, and one with 200 payload bytes that ends between the abort
       and the open, with the counters checked),
       ``test_reopen_during_segment_exact_cycles`` (the abort's
       ``COMMAND`` handshake in cycle 21, 120 or 250 of a 364-beat segment
       and the open's 13 cycles later, to another remote port),
       ``test_reopen_same_port_during_segment`` (the open to the same
       remote port), ``test_reopen_after_peer_rst_during_segment`` (a peer
       RST followed with no gap by a 1,460-byte segment whose beat 11 comes
       before the reset, and the open right after the reset),
       ``test_reopen_after_give_up_during_segment`` and
       ``test_reopen_after_time_wait_during_segment`` (1,514-byte frames
       back to back across the close, the open written as soon as a status
       read shows CLOSED, and a round that does not reach the race retried
       from a moved start), ``test_segment_meets_abort`` (the abort's CLOSED
       write in every cycle from 2 before beat 11 to 5 after the last beat
       of a 15-beat segment, and at the boundaries and inside of 200- and
       1,400-byte segments, with every drop count, counter, host packet and
       frame checked), ``test_segment_meets_abort_and_reopen`` (the same
       with an open to another remote port behind the abort),
       ``time_wait_fin_meets_expiry`` (a FIN again with its last beat in
       every cycle from 18 before to 4 after the TIME_WAIT expiry's CLOSED
       write), ``time_wait_end_meets_open`` and
       ``time_wait_end_meets_open_busy_line`` (that FIN ending 5 or 14
       cycles before the CLOSED write and an open swept from 7 cycles before
       it to 6 after, to a new and to the same remote port, with the line
       free or held by orders of another session. The FIN's ACK leaves with
       the old connection's numbers before the SYN),
       ``give_up_meets_open_established`` and
       ``give_up_meets_open_syn_sent`` (opens written every 16 cycles across
       a retransmission give-up, the first one done swept from the cycle of
       the CLOSED write to 15 after it, with the RST to the old port at the
       old SND.NXT and RCV.NXT, the SYN resent after ``RTO_INITIAL`` and the
       new connection's registers checked),
       ``give_up_meets_open_after_ack`` (the old peer's ACK of the
       outstanding order ending 24 to 5 cycles before the give-up's CLOSED
       write, with the open done in its cycle or 3 later),
       ``abort_after_old_segment`` (a SYN-ACK or data ending 5 to 12 cycles
       before an abort's CLOSED write, with and without a reopen; a known
       issue on both builds); ``test_key_write_race`` and
       ``test_key_write_race_back_to_back`` (receive parser unit: a close,
       an open, or both, of the looked-up session or of another in every
       cycle from 3 before beat 11 to 3 after the segment's start, for a
       54-byte and a 120-byte frame, and across two segments with a runt
       between them); ``test_open_quiet_window`` (control unit: a pending
       request of the session being opened from 2 cycles before the open's
       check to 10 after it, a give-up's RST, and a reply pending 6 or 7
       cycles after a TIME_WAIT close)
   * - Close into a closed window
     - ``test_close_into_zero_window`` (the FIN waits for a credit of 1
       past the retry limit and only probes leave)
   * - Counters and error status
     - ``test_counters_random`` (two seeds, every counter, every drop
       reason and every error bit the traffic reaches),
       ``test_fast_retransmit_counters``,
       ``test_fast_retransmit_counts_what_is_resent`` (nothing sent or counted
       into a zero window, one count for a lone FIN),
       ``test_counters_consecutive_and_clear`` (refusals and segments of
       one session in consecutive cycles, and a clear in the middle),
       ``test_counter_read_under_load`` (reads and clears of every
       session's counters while every RTO expires in one microsecond,
       refusals and orders run at the trigger rate and a peer segment
       arrives every 16 cycles, each read checked against its events and
       its latency measured),
       ``counters_against_model`` (every read of ``FAST_RETRANSMITS`` and
       ``ORDERS_ABORTED`` in a random run with go-backs, fast retransmits
       and order races)
   * - Interrupt
     - ``test_interrupt`` (``irq`` within 3 cycles of every enable, mask
       and clear, ``IRQ_STATUS`` and ``EVENT_SESSIONS_LO`` or ``_HI``)
   * - Order path races
     - ``test_ack_right_after_order_end`` (an ACK of the last byte 1 to
       20 cycles after it left), ``test_pure_ack_around_order_end`` (a pure ACK
       of SND.UNA and one of the last byte of a 40-byte order, each ending
       12 to 8 cycles before the order's last beat, so that it takes effect
       from the cycle before that transfer to 3 cycles after it),
       ``ack_at_order_end`` (peer data swept across a 64-byte order with
       ``DELACK_TIME`` at 0, and the ACK that starts in the cycle of the
       order's last-beat transfer carrying the new SND.NXT),
       ``abort_rst_at_order_end`` (a host abort while the MAC holds an
       order's last beat, and the RST that starts in the cycle of that
       beat's transfer carrying the new SND.NXT),
       ``test_template_write_not_starved``
   * - Receive FIFO
     - ``test_receive_fifo_packet_limit`` (32 packets with the host
       stalled, the next one dropped and taken again once resent)
   * - Receive path
     - ``test_receive`` (22 directed cases), ``test_receive_random`` (nine
       seeds with errors, backpressure and orders on the line)
   * - Registers and templates
     - ``test_registers`` (16 cases, ``TIME_NOW`` rates and counter and
       status register semantics included)
   * - Block reset
     - ``test_reset_alone``, ``test_reset_in_traffic``,
       ``test_access_first_cycle_after_reset``,
       ``test_reset_keeps_counters_and_clears_status``,
       ``test_control_access_first_cycle_after_reset``,
       ``power_up_one_cycle_reset`` (eight power-up states, each with
       ``rst`` high for one cycle and the checkers on from the next; a
       register access and a trigger in the first cycle after it, a
       session, orders and a read-back, then a one-cycle reset while an
       order streams with an access and a trigger in the first cycle after
       it)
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
       frames), ``go_back_into_shrunk_window`` (the peer shrinks its window
       as the first resent segment arrives, segments planned later keep to
       the new window, and tshark's expert messages are logged),
       ``resend_back_to_back_<cap>_<mss>`` (the same check with
       the ring filled to its last byte, and the cycles from each resent
       frame's last beat to the next one's first valid beat measured and
       kept within the MAC's pause),
       ``resend_back_to_back_no_pause_<cap>_1460`` (caps 128 and 1,518 on
       a MAC with no pause between frames, with that spacing and the idle
       MAC-ready cycles measured and printed),
       ``resend_reset_sweep`` (an RST and a host abort swept across every
       beat of a fast retransmit),
       ``go_back_cut_by_window`` (caps 1,518 and 128, a 300-byte window
       over 2,000 outstanding bytes: two go-backs of exactly the capped
       segments of the first 300 bytes, then a go-back that slides with
       the ACKs inside the window, every byte at the peer exactly once),
       ``ack_during_resend_read`` (an ACK past the start of the second
       1,460-byte go-back segment, taken 43, 123, 203 and 283 cycles after
       the first resent beat, while that segment is read from the ring,
       and the next frame starting at the new SND.UNA),
       ``reopen_after_abort_cuts_resend`` (caps 1,518 and 128, a host
       abort while a built resend waits behind orders of two other
       sessions, a reopen at once, only the RST and the resend cut on its
       second beat after the reset's cycle, the SYN after the cut frame,
       and the new connection's orders)
   * - Loss
     - ``loss_reorder_duplicate`` (two seeds at 1%), ``heavy_loss`` (10%),
       ``ack_loss_only`` (small build in ``make test``, large build in
       ``make test-long``)
   * - Connection states under loss
     - ``syn_fault``, ``syn_ack_fault``, ``handshake_ack_fault`` (the ACK
       of the SYN-ACK), ``our_fin_fault``, ``peer_fin_fault`` (the peer
       closes first), ``peer_fin_ack_fault`` (our ACK of the peer FIN in
       TIME_WAIT), ``peer_rst_fault`` (a lost RST leaves a half-open
       connection that our next order ends), ``abort_rst_fault`` (the RST
       of a host abort), each with the frame lost, duplicated and delayed,
       and with the resent SYN, FIN and TIME_WAIT timed;
       ``close_reopen_under_loss`` (two seeds at 1% loss, reordering and
       duplication, three rounds of orders, closes from either end and
       reopens on four sessions, with at least one SYN, FIN or RST frame
       faulted)
   * - Timers
     - ``tick_rate``, ``tick_change_while_running`` (the rate of
       ``TIME_NOW`` and an RTO armed across a smaller and a larger
       ``TICK_MODULUS``, measured by ``TIME_NOW``), ``tick_change_no_burst``
       (one wrap and the advance spacing after each change), ``rto_give_up``, ``rto_one_second`` (small build),
       ``zero_window_probe``, ``zero_window_with_data_outstanding``,
       ``shrinking_window``, ``lost_window_update``,
       ``keepalive``, ``delayed_ack``, ``time_wait_expiry``, ``rtos_on_one_tick``
       (fourteen sessions on the large build), ``timer_under_refusals``
       (refusals for credit every microsecond at each phase of the tick
       while the RTO and the probe are due), ``delayed_ack_meets_report``
       (new data swept across orders, immediate ACKs and delayed ACKs
       carrying RCV.NXT), ``time_wait_fin_again`` (a FIN again in
       TIME_WAIT restarts its time)

Risk gate
---------

The risk gate ``coa_risk_gate`` has a testbench of its own in ``dv/risk``,
which ``make test`` runs with the others. A strategy model
(``strategy_model.py``) presents triggers, late fields and decisions, and
an engine model (``engine_model.py``) answers them as the engine contract
of the risk gate specification allows: it refuses triggers, forces aborts,
holds a refusal behind older results, stalls on MAC backpressure and keeps
at most two accepted orders in flight. Register traffic goes through
cocotbext-axi. Every test runs on both builds, and the random ones use
fixed seeds.

Expected values come from the reference model ``dv/risk/model.py``, a
cycle-stepped model of the gate written from its specification. In every
cycle the testbench steps the model with the inputs that the gate sees and
with the register handshakes of that cycle, and compares the results as
follows:

.. list-table::
   :header-rows: 1

   * - Output
     - Comparison
   * - ``m_decision_commit``, ``m_decision_abort``
     - in every cycle
   * - ``m_verdict_*``
     - code, session and template in every cycle in which the model fixes
       them
   * - ``irq``
     - one cycle late, against the model's value in that cycle or up to two
       cycles later, because the specification does not fix how many cycles
       an event takes to reach its bit
   * - AXI4-Lite readies
     - low in every cycle of ``rst`` and in the cycle after it
   * - Write responses
     - ``OKAY`` or ``SLVERR`` as the model decodes the address and strobes
   * - Read data
     - one of the values that the register held from 3 cycles before the
       read's address handshake to its data handshake; a counter exactly as
       counted up to two cycles before the read handshake, and a high word
       as the half captured by the read of its low word

The model stops the test with an error when the traffic breaks a rule that
it relies on, for example a trigger handshake while an order is open, a
trigger during ``engine_rst`` or a descriptor that names an instrument the
build does not have. ``dv/risk/test_risk_model.py`` checks the model
itself in plain pytest, against cases worked by hand from the
specification (forwarding cycles, masked commits, refusals, updates and
what a verdict sees, refill passes, gives at the burst, ``SETTLED``,
counters and an engine reset), and runs the testbench's strategy, engine
and register traffic with the model standing in for the design, so that
every rule it relies on is kept.

Top level of the gate
~~~~~~~~~~~~~~~~~~~~~

``dv/risk/test_risk_gate.py`` holds these tests. R1 to R5 name the
findings in the Risk gate section of the design review.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``random_traffic``
     - 16,000 cycles of random limits, fields, rewrites, decisions,
       refusals and forced aborts, with host reads, limit and descriptor
       writes, kills, disables, adjustments and counter clears; more than 50
       commits and 50 aborts and at least seven failing verdict codes
   * - ``random_traffic_busy_line``
     - 12,000 cycles with the MAC ready half the time, frames of 14 to 20
       beats, 25% refusals, 10% forced aborts, held results, late decisions
       and touching fields
   * - ``every_verdict_code``
     - one directed order for each verdict code 0 to 12, and a
       ``VERDICT_COUNT`` of at least one for each
   * - ``rewrite_while_commit_held``
     - an order committed in cycle 0 with a price out of band: a rewrite
       in cycle 6 holds the commit to cycle 14, rewrites in cycles 9 and 14
       come after the failing verdict and the order is aborted with
       ``PRICE``, and a commit with a rewrite in cycle 12 goes in cycle 20
   * - ``masked_commit``
     - a field in cycle 9, the first commit cycle: a price rewrite masks
       the commit, which goes in cycle 17; an overlapping field and a
       quantity above the maximum give an abort in cycle 17; a field next to
       the quantity masks nothing
   * - ``constant_price_overwrite``
     - a late field over a constant price in cycles 0, 3 and 7, and a field
       one byte into a constant quantity, fail with ``FIELD`` (R1)
   * - ``late_field_in_commit_cycle``
     - a price rewrite in the commit cycle masks the commit, and the new
       price decides it in cycle 17: an abort for 5,000,000, a commit for
       120 (R2)
   * - ``refusal_after_next_trigger``
     - a refusal held behind an older result is issued in cycle 4, after
       the next order's handshake in cycle 3, and finds the refused record;
       the next order commits with no mismatch (R3)
   * - ``three_orders_awaiting_results``
     - 30-beat orders at line rate keep exactly three records and commit
       more than 80 orders, with no cycle in which an order could have sent
       a beat and did not (R5)
   * - ``four_records``
     - a delayed result, an order on the line, a refused order and a new
       order hold four records, and every result finds its own
   * - ``counters_at_event_cycle``
     - every counter's event placed at a known cycle E (the undo of a
       commit forwarded after its frame has ended, its ``ABORTED`` and
       forced results, its verdict and trigger, a commit, a refusal, a
       decision with no open order, a result with no record and one with
       code 7), and a read or a ``COUNTER_CLEAR`` handshake in each cycle
       from E - 1 to E + 3: a read counts E from E + 2, and a clear removes
       E from E + 1
   * - ``undo_meets_commit``
     - an undo and a commit add in one cycle: the add is taken first, which
       a bucket above its lowered burst shows (3 tokens left, not 2)
   * - ``token_given_back_at_burst``
     - an undo gives its token to a bucket at its burst, which stays at the
       burst; three orders then pass and the fourth fails ``RATE``
   * - ``adjustment_meets_check``
     - exposure adjustments taken in successive cycles of an order: the
       order's first verdict sees one taken by cycle 3 and none taken later
   * - ``latency_target``
     - 30 orders: the verdict is ready at most 8 cycles after the last
       checked field, and a strategy abort is forwarded in cycle max(c + 1,
       4); prints the measured range
   * - ``table_write_meets_trigger``
     - a trigger in the cycle of a table write handshake (descriptor valid
       bit, instrument enable, maximum quantity, buy limit, credit) reads the
       old entry, and the next order the new one
   * - ``kill_reaches_held_commit``
     - a global kill, a disable and a session kill written in about cycle 6
       while a commit waits for price rewrites end the order with
       ``DISABLED`` or ``SESSION_KILLED``
   * - ``rate_refill``
     - refill at tick increments of 64, 640 and 2,400 (the last faster than
       one pass per microsecond), and a bucket of 65,535 tokens that holds
       more than 16 bits
   * - ``events_and_irq``
     - every event bit and ``irq`` under two enable masks, cleared by
       writing 1; a result while the only accepted record is undecided is
       dropped with ``RESULT_DROP`` and ``MISMATCH`` and the order still
       commits; a ``COMMITTED`` result for an aborted order sets
       ``MISMATCH``; codes 7 and 15 count in ``RESULT_OTHER``
   * - ``settle_and_enable``
     - orders before ``SETTLED`` are aborted with ``DISABLED`` although the
       enable bit is set, and triggers restart the count
   * - ``gate_reset_with_open_order``
     - a gate reset while the engine holds an open order: the drain ends
       it, and an order after ``SETTLED`` and the enable passes (R4)
   * - ``gate_reset_mid_traffic``
     - three gate resets in random traffic, a trigger, field, decision,
       result and register request in the first cycle after each, and the
       gate set up again
   * - ``engine_reset_mid_traffic``
     - four engine resets in random traffic with records held, the
       ``ENGINE_RESET`` event, and an access on every port in the first
       cycle after each
   * - ``power_up_one_cycle_reset``
     - eight power-up states, each with ``rst`` high for one cycle and the
       checkers on from the next: the decision outputs low in the reset
       cycle, a trigger, field, decision, result and register requests in
       the first cycle after it, orders of every outcome and a read-back of
       the counters and the store, then a one-cycle gate reset while the
       engine holds an open order, with every port accessed in the first
       cycle after it
   * - ``registers``
     - reset values, ``ID`` and ``BUILD``, unused bits, reserved addresses,
       ``SLVERR``, the plain adjustment delta words and the halves of 64-bit
       values

Units of the gate
~~~~~~~~~~~~~~~~~

The units with the most state have testbenches of their own in
``dv/units/risk_*``, run on both builds. Each checks the unit against a
model in its own folder.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Unit and model
     - Tests
   * - ``risk_track``
     - ``coa_risk_track`` against ``track_model.py``; a stand-in gives the
       table, field and check results from a plan per order
     - ``test_decision_cycles`` (each forwarding rule against cycles worked
       out by hand), ``test_commit_masked``,
       ``test_refusal_after_next_trigger``, ``test_reset_drain``,
       ``test_reset_stale_results``, ``test_stale_result_undecided``,
       ``test_kill_stops_held_commit``, ``test_no_second_forward``,
       ``test_three_records_line_rate``, ``test_four_records``,
       ``test_record_reuse`` (a handshake takes the record freed in its
       cycle), ``test_engine_reset``, and ``test_random_1`` to ``_3`` with
       gate and engine resets in mid-traffic
   * - ``risk_check``
     - ``coa_risk_fields`` and ``coa_risk_check`` together
       (``coa_risk_check_tb.v``) against ``risk_check_model.py``
     - ``byte_orders``, ``overlap_offsets`` (a field at every offset from 4
       bytes before to 4 bytes after each value), ``each_code`` (every
       limit at plus and minus one and the order of the checks),
       ``multiply_extremes``, ``version_and_timing``,
       ``reset_in_mid_order``, ``random_orders``
   * - ``risk_store``
     - ``coa_risk_exposure``, ``coa_risk_rate`` and ``coa_risk_tables``,
       each against a model in its test file
     - ``clear_after_reset``, ``random_updates``,
       ``one_entry_back_to_back`` (saturation at both ends);
       ``refill_take_give`` (with a tick that outruns the pass),
       ``give_at_the_burst``; ``triggers_and_host``,
       ``write_meets_trigger``
   * - ``risk_regs``
     - ``coa_risk_regs`` against a register, event, counter and
       ``SETTLED`` model, with word stores behind its host ports
     - ``test_reset_values``, ``test_register_access``,
       ``test_table_access``, ``test_slverr``, ``test_wide_values``,
       ``test_events_irq``, ``test_counters``, ``test_settled``,
       ``test_settle_time_wide``, ``test_reset_mid_traffic``

The gate in front of the engine is tested at the system level, below.

System level
------------

``dv/system`` puts the risk gate in front of the engine. The wrapper
``coa_risk_system`` (testbench only) runs both on one clock with separate
resets, passes the strategy's decisions through the gate, and shows the
decision strobes that the engine took in the previous cycle. The tests reuse
the top-level environment, peer model and tshark check, check every order on
the engine side with the decision the engine took, and check the gate's
forwarded decisions, verdicts, counters, the ``RESULT_DROP`` and
``MISMATCH`` events, exposures and used notional against an expectation
written from the risk gate specification
(``dv/system/gate_model.py``, with its own plain pytest cases in
``test_gate_model.py``). Each test runs on both builds, and
``loss_reorder_duplicate`` runs on the large build under ``make test-long``.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``line_rate``
     - 64-byte orders over every session, committed in time through the
       gate, leave no MAC-ready cycle idle while an order waits; prints the
       fraction of MAC-ready cycles that carry a beat
   * - ``trigger_latency``
     - first beat 3 cycles after the trigger on an idle line, beat k in
       cycle 3 + k, commits forwarded in cycle max(c + 1, 9)
   * - ``verdict_mix``
     - passing and failing orders on every session with every verdict
       code (disabled, kills, descriptors, instruments, tokens, fields,
       limits, 64-bit notional, position and credit), refusals met by a
       trigger in their cycle 3, a strategy decision in the cycle of a
       cycle-4 abort, and engine forced aborts; only passing
       orders reach the peer, every failed one ends with ``tuser``
   * - ``loss_reorder_duplicate``
     - orders committed through the gate reach the peer byte-exact under
       1% loss, reordering and duplication
   * - ``late_commit``
     - price rewrites that hold the commit, in time up to the last beat
       and ``FORCED_UNDECIDED`` after it, with the undo in the exposure
   * - ``undo_meets_verdict``
     - the undo of a commit forwarded after the last beat, delayed by a
       held last beat, is seen by the next order's position check exactly
       when it is taken 5 cycles before that check's verdict
   * - ``random_mix``
     - random cases, strategy aborts and price rewrite chains under MAC
       backpressure, on every session of the small build and eight of the
       large, with retriggers in the cycle of a refusal
   * - ``kill_while_held``
     - a global kill, a session kill or a disable written while a commit
       waits for a rewritten price stops it in the cycle after the first
       killed cycle, up to the cycle in which the commit would go out, and
       a kill cleared before the strategy commits fails the commits that
       meet the verdicts of the evaluations that saw it
   * - ``field_deadline``
     - a checked price at five byte offsets B, up to beat 73 of a 256-byte
       pad-mode template, presented in cycle floor(B / 4) - 2 on an idle
       line is accepted and committed in time, and one cycle later is
       force-aborted with ``FORCED_DEADLINE`` and ``tuser``, its forwarded
       commit undone; prints the measured deadline cycles
   * - ``gate_reset_in_traffic``
     - the drain ends an open order, ``SETTLED`` gates the enable, what the
       reset keeps and clears, and an access on every port in the first
       cycle after the reset
   * - ``engine_reset_in_traffic``
     - the gate drops its records and keeps the exposure, a decision in
       the reset is counted, and an access on every port in the first cycle
       after the reset

Coverage
--------

Every simulation of ``make test`` is built with Verilator's
``--coverage-line`` and ``--coverage-user`` and writes its own data file
under ``build/coverage``, filed by build: the top-level tests and the unit
testbenches run at a build's parameters count for that build, and the FIFO
and RAM testbenches, which have parameters of their own, count for both.
``make coverage`` merges each build's files with ``verilator_coverage`` and
requires 90% of the line points and 90% of the branch points of ``rtl/``,
and every cover point below, in each build. It fails when a build has no
data.

The engine and the risk gate are reported and enforced separately. The
gate's points are those of the ``rtl/coa_risk_*`` files and the cover
points of its checkers (``dv/checkers/coa_risk_*``), and the engine's are
all the others. Each block must reach 90% of its own line points and of
its own branch points and hit every one of its own cover points, in each
build, so that a block well above the threshold never hides a shortfall of
the other. The report prints the figures of each block and build, and
writes each block's merged points to ``build/coverage/<build>_engine.dat``
and ``<build>_risk_gate.dat``, which you can pass to ``verilator_coverage``.

The two figures are Verilator 5.052's own point types:

.. list-table::
   :header-rows: 1

   * - Figure
     - Points
   * - Line
     - One point per block: the body of every always block, if, else-if
       and else arm and case item.
   * - Branch
     - Two points per decision: the taken and the not-taken arm of every
       ``if`` (an ``if`` without ``else`` included) and both results of
       every ``?:``.

Expression coverage (``--coverage-expr``) and toggle coverage are not
collected. Verilator names each point after the module with its parameters
mangled in, so the merge keys every point by its source location alone.
A line of ``coa_rtx_sched.v`` is one point whether the rtx testbench or
the top level ran it, and whatever the number of its instances.
Exclusions are listed, each with its reason, in
``dv/coverage/exclusions.txt`` and nowhere else. ``make coverage`` also
writes annotated sources to ``build/coverage/annotate_large`` and
``annotate_small``.

Cover points
------------

The cover points are ``cover property`` statements in bound cover modules
(``dv/checkers/coa_cover.sv``) and in the arbiter checker. The receive
parser's cover module reads the parser checker's record of key writes
between a lookup and the segment's start. The rtx and receive parser
testbenches load the cover modules as well, so the unit test
``ack_during_read`` counts its ACK during a ring read in every run, in
both builds. ``python3 dv/coverage/report.py --hits`` lists every run that
hit each point, and the table names the tests that hit it on purpose.

.. list-table::
   :header-rows: 1

   * - Case
     - Cover points
     - Tests
   * - Abort on the last beat
     - ``cover_abort_on_last_beat``: abort strobe in the cycle the last beat is loaded
     - ``abort_on_last_beat``, ``test_order_random``
   * - Sequence wrap inside an order
     - ``cover_sequence_wrap``: a committed order whose bytes cross 2^32
     - ``sequence_wrap``
   * - Late field one cycle past its deadline
     - ``cover_field_one_cycle_late_pad``, ``cover_field_one_cycle_late_in_order``: a field refused in the first late cycle, by the beat rule and by the cycle-10 rule
     - ``late_field_deadline``, ``late_field_deadline_moved``, ``test_order_random``
   * - ACK covering a segment while it is read
     - ``cover_ack_during_read``: the builder discards a segment in its ring read
     - ``ack_during_read`` (rtx unit, both builds), ``ack_during_resend_read`` (once in each of its four go-backs, both builds), ``ack_during_go_back``
   * - RST during a speculative frame
     - ``cover_reset_during_speculative_frame``: a session reset hits an undecided order after its first beat
     - ``rst_during_frame``, ``test_rst_meets_trigger``
   * - Order results
     - ``cover_result_*``: every result code, the five refusals, committed, aborted and the seven forced codes
     - ``refusal_reasons``, ``refusal_closing``, ``forced_field_codes``, ``late_field_deadline``, ``abort_on_last_beat``, ``rst_during_frame``
   * - Command results
     - ``cover_command_*``: a command ends with each of the results 0 to 5
     - ``test_command_results``
   * - Frame classes at the arbiter
     - ``cover_frame_*``: an order, RST, RST at a sequence number, SYN, FIN, ACK and probe, a control frame and a retransmitted frame started; ``cover_order``, ``cover_rtx``, ``cover_order_after_frame``, ``cover_ack_report`` and ``cover_probe_with_ack`` of the arbiter checker
     - ``test_control``, ``test_syn_sent_old_connection``, ``zero_window_probe``, ``go_back_after_lost_acks``
   * - Timer expiries
     - ``cover_timer_*``: RTO, delayed ACK, probe, keepalive, TIME_WAIT and both give-ups
     - ``go_back_after_lost_acks``, ``delayed_ack``, ``zero_window_probe``, ``keepalive``, ``time_wait_expiry``, ``rto_give_up``
   * - RTO at its maximum after backoff
     - ``cover_rto_max_after_backoff``: a doubled RTO clamped to ``RTO_MAX``
     - ``rto_give_up``, ``test_retransmission_give_up``
   * - Give-up at the retry limit
     - ``cover_timer_retransmission_give_up``
     - ``rto_give_up``, ``test_retransmission_give_up``
   * - Fast retransmit
     - ``cover_fast_retransmit``
     - ``fast_retransmit_once``, ``test_fast_retransmit_counters``
   * - Go-back cut by the peer's window
     - ``cover_go_back_cut_by_window``: a segment length taken from the window room
     - ``test_rtx_builder`` (rtx unit, both builds), ``go_back_cut_by_window``
   * - Full ring
     - ``cover_full_ring``: a go-back or fast retransmit resolved with SND.NXT at the ring edge
     - ``ack_during_go_back``, ``test_rtx_builder``
   * - Receive FIFO full
     - ``cover_receive_fifo_full``: all 32 packet slots held; ``cover_drop_fifo_full``
     - ``test_receive_fifo_packet_limit``, ``test_receive_fifo_full``, ``test_rx_parser``
   * - Receive drop reasons
     - ``cover_drop_*``: every reason 1 to 12
     - ``test_receive_corrupted``, ``test_counters_random``
   * - Window scale 14
     - ``cover_peer_scale_14``, ``cover_receive_scale_14``
     - ``caps_mss_scale``, ``test_syn_ack_options``
   * - MSS 64 and 1,460
     - ``cover_mss_64``, ``cover_mss_1460``: the effective MSS taken from the SYN-ACK
     - ``caps_mss_scale``
   * - Caps 64 and 1,518
     - ``cover_cap_64``, ``cover_cap_1518``: a retransmitted frame ends at that cap
     - ``caps_mss_scale``, ``latency_under_retransmission``
   * - Session closed or opened again after a segment's lookup
     - ``cover_drop_session_lost``: a segment dropped as ``DROP_NO_SESSION`` because its session's lookup key was written from the lookup to the cycle before the segment's start
     - ``test_key_write_race``, ``test_key_write_race_back_to_back`` (receive parser unit), ``test_reopen_during_received_segment``, ``test_reopen_around_received_segment``

The risk gate's cover points are in the cover module
``dv/checkers/coa_risk_cover.sv``, bound to ``coa_risk_gate``, and in the
tracker checker. The cover module follows the newest order, the strategy's
decision and the count of orders awaiting a final result from the gate's
ports, and reads a few unit ports inside the gate (those of the tracker,
the store's adjustment take and the rate limiter's give port). Two points
read registers that no port carries: the commit flop for the masked commit,
and the bucket and burst that a give lands on in the rate limiter, which
applies a give in the cycle after the store takes it. The counts of
records follow the final results seen at the port, so a result that the
gate drops can only make them lower than the tracker's.

.. list-table::
   :header-rows: 1

   * - Case
     - Cover points
     - Tests
   * - Verdict codes
     - ``cover_verdict_pass`` to ``cover_verdict_strategy_abort``: a verdict with each code 0 to 12
     - ``every_verdict_code``, ``random_traffic``
   * - Field rewrite while a commit is held
     - ``cover_rewrite_while_commit_held``: a touching field while the strategy's commit of an earlier cycle waits to be forwarded
     - ``rewrite_while_commit_held``, ``kill_reaches_held_commit``, ``late_commit``
   * - Masked commit (R2)
     - ``cover_masked_commit``: the commit flop set and a touching field in one cycle
     - ``masked_commit``, ``late_field_in_commit_cycle``, ``late_commit``
   * - Refusal after the next handshake (R3)
     - ``cover_refusal_after_next_trigger``: a refusal for an order older than the newest handshake; ``cover_refusal_after_next`` of the tracker checker: a handshake in cycle 3 of a refused order
     - ``refusal_after_next_trigger``, ``four_records``, ``test_refusal_after_next_trigger``
   * - Three orders awaiting results (R5)
     - ``cover_three_orders_awaiting_results``; ``cover_three_records`` of the tracker checker
     - ``three_orders_awaiting_results``, ``test_three_records_line_rate``
   * - Four records
     - ``cover_four_records`` of the cover module and of the tracker checker
     - ``four_records``, ``test_four_records``
   * - Result dropped at an undecided record
     - ``cover_result_drop_at_undecided``: ``RESULT_DROP`` and ``MISMATCH`` from one result
     - ``events_and_irq``
   * - Undo meets a commit add
     - ``cover_undo_meets_commit_add``: an undo and a commit add presented to the store in one cycle
     - ``undo_meets_commit``
   * - Adjustment meets a check
     - ``cover_adjustment_meets_check``: the store takes an adjustment while an order is open, from its cycle 2 until its decision is forwarded
     - ``adjustment_meets_check``
   * - Token given back at the burst
     - ``cover_give_at_burst``: a give lands on a bucket at 256 x burst
     - ``token_given_back_at_burst``
   * - Kill stops a held commit
     - ``cover_kill_stops_held_commit``: the gate disabled or killed for the order's session while a commit is held after the trigger-time checks passed, and the abort in the next cycle; ``cover_stop_abort`` and ``cover_kill_meets_commit`` of the tracker checker
     - ``kill_reaches_held_commit``, ``test_kill_stops_held_commit``
   * - Drain after a gate reset (R4)
     - ``cover_drain_after_reset``: an abort presented during the drain; ``cover_drain_abort`` of the tracker checker
     - ``gate_reset_with_open_order``, ``gate_reset_mid_traffic``, ``test_reset_drain``
   * - Engine reset with records held
     - ``cover_engine_reset_with_records``: ``engine_rst`` while an order awaits its final result
     - ``engine_reset_mid_traffic``, ``engine_reset_in_traffic``
