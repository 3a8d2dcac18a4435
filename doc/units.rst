Coari-TOE unit interfaces
=========================

The top level ``coa_toe`` connects eight units. This document gives the
contract of every port between them. Port lists are those of
``rtl/coa_toe.v``, and field positions, codes and states are those of
``rtl/coa_defs.vh``. The behaviour seen at the block's ports is specified
in the interface specification, which takes precedence.

.. code-block:: text

                      +-------------------+
   AXI4-Lite -------->|     coa_ctrl      |---- irq
                      +-------------------+
                        |   |    |     |
        +---------------+   |    |     +-------------------+
        |                   |    |                         |
   +----v-------------+ +---v----v---------+  +------------v---+
   |coa_template_store| | coa_session_table|  |  coa_rx_parser |<-- MAC rx
   +----^-------------+ +---^---------^----+  |  coa_rx_fifo   |--> host
        |                   |         |       +----------------+
   +----+--------------+    |         |
   |coa_launch,coa_csum|----+         |
   +----+---------+----+              |
  trigger,fields  |  order stream     |
   decisions,     v                   |
   results   +---------+   +----------+-----+
             | coa_rtx |-->| coa_tx_arbiter |--> MAC tx
             +---------+   +----------------+

All units run on ``clk`` with the synchronous active-high ``rst``.
Strobes named ``*_valid`` without a ready are one-cycle pulses. Every
output of a unit comes from a register unless this document says it is
combinational.

Session table
-------------

``coa_session_table`` keeps one entry of ``ENTRY_WIDTH`` bits per session
in flops. Each client has a read port: the client drives
``*_rd_session`` from one of its own registers, and ``*_rd_entry`` is a
combinational mux of that entry. A read sees every write up to the
previous clock edge, with no bypass.

Writes:

.. list-table::
   :header-rows: 1

   * - Port
     - Writer
     - Effect
   * - ``nxt_wr_*``
     - launch
     - SND.NXT := value; ``nxt_wr_fin`` also sets FIN_SENT
   * - ``rx_wr_*``
     - parser
     - each enable writes its group: ``una`` (SND.UNA), ``wnd``
       (SND.WND, WL1, WL2), ``re`` (RE before the SND.NXT floor),
       ``rcv_nxt``, ``dup`` (duplicate count), ``opt`` (effective MSS,
       peer scale, WS_OK)
   * - ``init_*``
     - control
     - at open: SND.UNA = ISN, SND.NXT = ISN + 1, RE = ISN + 1,
       credit 0, SND.WND, WL1, WL2, RCV.NXT, duplicate count, peer scale,
       WS_OK and FIN_SENT zero, RTX_PTR = RECOVER = ISN, effective MSS =
       LOC_MSS = ``init_loc_mss``, and the window and sum fields as given;
       state and closing are not touched
   * - ``state_wr_*``
     - control
     - state and closing flag
   * - ``rtx_wr_*``
     - retransmission
     - retransmit pointer and recovery point

The retransmit builder and the timer wheel have read ports that carry
only the fields they use, named ``rtx_rd_<field>`` and ``tmr_rd_<field>``
with the same timing as the entry ports.

RE and credit are recomputed in the cycle that ``rx_wr_re_en`` or
``nxt_wr_valid`` writes the session (or ``init_valid``), from the values
being written combined with the stored ones:
``RE' = (RE_new - NXT_new) < 0 ? NXT_new : RE_new`` and
``CREDIT = RE' - NXT_new`` (14 bits). The parser computes
``min(SND.UNA + SND.WND, (SND.UNA & ~3) + ring bytes)`` itself.

Template store
--------------

``coa_template_store`` owns the descriptor memory, the header templates
(16 words per session, words 0 to 13 used) and the message templates, the
descriptor valid bits (reset flops) and the template sum engine.

.. list-table::
   :header-rows: 1

   * - Port
     - Contract
   * - ``desc_rd_en``, ``desc_rd_addr``
     - launch, combinational from the trigger port in the handshake
       cycle; ``desc_rd_data`` (stored fields) and ``desc_rd_valid``
       follow in the next cycle, straight from the memory
   * - ``hdr_rd_*``, ``msg_rd_*``
     - launch reads, always served; data in the next cycle. Address
       ``{session, word}`` and ``{session, template, word}``
   * - ``use_valid``, ``use_addr``
     - launch's two order slots (registered): ``{session, template}`` of
       each in-flight order. Together with ``desc_rd_*`` in the handshake
       cycle they hold host writes
   * - ``arb_rd_*``
     - arbiter header read. ``arb_rd_en`` and the address are held until
       ``arb_rd_grant`` (combinational, low in a cycle where launch reads
       the header memory or an accepted header write waits for it); data
       in the cycle after the grant
   * - ``rtx_hdr_rd_*``
     - retransmit builder header read, same contract as ``arb_rd_*``;
       when both wait, ``arb_rd_*`` is granted first
   * - ``hdr_wr_*``
     - control writes header words at open, valid/ready
   * - ``host_*``
     - host access through control, valid/ready, one response per
       request (writes too). The store takes one read and one write at a
       time; a read is answered while a write waits, and a write is
       answered only when no read is outstanding. A write to
       ``DESC_STATUS`` changes nothing. ``host_addr`` is ``{session, template,
       word}``; with ``host_desc`` set, word bit 0 selects ``DESC`` (0)
       or ``DESC_STATUS`` (1). Read data for ``DESC`` uses the register
       layout of the interface specification

Primitives
----------

``coa_ram_sp`` returns read data one cycle after a read and keeps it
through idle and write cycles. ``coa_ram_1r1w`` returns the old data when
a read and a write meet on one address. ``coa_fifo`` has registered
outputs, holds DEPTH + 1 words and keeps ``s_ready`` low in reset and in
the first cycle after it. Arrays of at most 4,096 bits are flops, larger
ones ASAP7 fakeram macros.

Stored descriptor fields: length, pad mode, pad offset and template sum
(``DESC_*`` in ``coa_defs.vh``).

Header template
~~~~~~~~~~~~~~~

Control writes words 0 to 13 of a session's header template at open, in
frame layout, with every per-frame field zero: total length, ID, IPv4
checksum, sequence, acknowledgment, data offset and flags (bytes 46 and
47), window, TCP checksum, urgent pointer and the payload bytes of word
13. Control also writes the two constant sums into the session table:

- ``IP_SUM``: the folded ones'-complement sum, not inverted, of the IPv4
  header words other than total length, ID and checksum
  (``4500``, ``4000``, ``4006`` and the two addresses).
- ``TCP_SUM``: the same for the pseudo-header addresses, the word
  ``0006``, and the two ports.

Frame builders add the total length and ID to ``IP_SUM``, and the TCP
length, sequence, acknowledgment, data offset and flags word, window and
payload sums to ``TCP_SUM``.

Launch and checksum
-------------------

``coa_launch`` contains ``coa_csum``. Its ports to the strategy are the
block's trigger, field, decision and result ports.

.. list-table::
   :header-rows: 1

   * - Port
     - Contract
   * - ``m_order_*``
     - order frames, AXI4-Stream from launch's output register; the
       arbiter passes them to the MAC through a mux
   * - ``order_wait``
     - high from a trigger handshake (combinational in that cycle) until
       the first beat of that order has been transferred or the order is
       refused, and while a staged order waits
   * - ``st_rd_*``
     - session table read port
   * - ``nxt_wr_*``
     - SND.NXT update in the cycle after the transfer of a committed
       frame's last beat (registered), and at a FIN
   * - ``tap_*``
     - every transferred beat of an order frame from beat 13 onwards:
       ``tap_data`` is the beat, ``tap_keep`` marks its message bytes
       (lanes 2 and 3 in beat 13), ``tap_seq`` is the sequence number of
       the order's first message byte, ``tap_first`` marks beat 13 and
       ``tap_last`` the frame's last beat, with ``tap_commit`` when that
       frame advances SND.NXT. The tap is registered, one cycle after the
       transfer
   * - ``fin_req_*``
     - control asks for a FIN (valid/ready). Launch sends it once the
       session has no order in flight and a credit of at least 1: it
       writes SND.NXT + 1 with ``nxt_wr_fin`` and pulses ``fin_done_*``.
       A session reset cancels a waiting FIN without ``fin_done``
   * - ``reset_valid``, ``reset_session``
     - session reset from control (RST accepted or host abort), applied
       as described in the interface specification
   * - ``inflight_valid``, ``inflight_session``
     - the two order slots, for control's open and close waits
   * - ``field_drop``, ``decision_drop``
     - pulses for a field or decision with no open order
   * - ``ack_sent_valid``, ``ack_sent_session``, ``ack_sent_value``
     - pulse in the cycle of the ``nxt_wr_*`` write of an order end, with
       the acknowledgment number the frame carried

Retransmission
--------------

``coa_rtx`` holds the rings in one logical single-port memory indexed by
``{session, sequence[RING_WIDTH-1:2]}``. From the tap it rotates message
bytes to ring alignment and writes whole words, merging the first word of
an order with its copy of the session's partly filled last word. It
updates that copy only from a frame whose ``tap_commit`` is set. Tap writes
always win the memory port; host reads (``host_*``, valid/ready with one
response each) and the builder's reads take the other cycles.

The builder keeps its own per-session go-back state (resend point, end
point, recovery point and FIN and SYN flags) and owns the retransmit
stream. Its ports besides the tap and host reads:

.. list-table::
   :header-rows: 1

   * - Port
     - Contract
   * - ``st_*``
     - session table read port ``rtx_rd_*`` (state, SND.UNA, SND.NXT,
       FIN_SENT, effective MSS, RCV.NXT, RCV_WND, SYN_WND, WS_OK, IP_SUM,
       TCP_SUM)
   * - ``rto_valid``, ``rto_session``
     - from the timer wheel: go back to SND.UNA (or request the SYN or
       FIN, see the interface specification)
   * - ``seg_valid``, ``seg_session``, ``seg_una_en``, ``seg_una``,
       ``seg_dup_third``
     - from the parser: SND.UNA moved (discard rule), third duplicate ACK
       (fast retransmit)
   * - ``init_valid``, ``init_session``, ``init_isn``
     - control's open: clears the session's go-back state, recovery
       point ISN
   * - ``reset_valid``, ``reset_session``
     - session reset: drops the session's go-back state and any segment
       of it not yet on the line
   * - ``cfg_bg_cap``
     - background frame cap in bytes
   * - ``hdr_rd_*``
     - header template reads through the template store's second arbiter
       port, same contract as the arbiter's
   * - ``m_rtx_*``
     - retransmitted frames; ``tvalid`` rises only when a whole frame is
       built, and stays high to its last beat
   * - ``req_valid``, ``req_session``, ``req_type``
     - ``REQUEST_SYN`` or ``REQUEST_FIN`` to the arbiter, one-cycle pulse
   * - ``sent_valid``, ``sent_session``
     - pulse when the first beat of a retransmitted data segment is
       transferred (counters, Karn's rule)
   * - ``fast_valid``, ``fast_session``
     - pulse when a fast retransmit is taken (counters)
   * - ``ack_sent_valid``, ``ack_sent_session``, ``ack_sent_value``
     - pulse with the first beat's transfer, carrying the segment's
       acknowledgment number (delayed ACK cancel)

Timer wheel
-----------

``coa_timer_wheel`` owns the microsecond tick, the per-session deadlines
and wheel slots, RTT and RTO state, backoff and retry counts, the
keepalive count and the delayed ACK state. The RTT estimator is its
submodule ``coa_timer_rtt``.

.. list-table::
   :header-rows: 1

   * - Port
     - Contract
   * - ``cfg_*``
     - timer configuration registers from control, as in the register map
   * - ``time_now``
     - ``TIME_NOW``, registered
   * - ``st_rd_session``, ``st_*``
     - session table read port ``tmr_rd_*`` (state, SND.UNA, SND.NXT,
       credit, effective MSS, FIN_SENT); ``st_rd_session`` is registered
   * - ``init_valid``, ``init_session``
     - snoop of control's open: clears the session's timers, RTO =
       ``RTO_INITIAL``, arms the RTO for the SYN and times the SYN
   * - ``state_wr_valid``, ``state_wr_session``, ``state_wr_state``
     - snoop of control's state writes: TIME_WAIT arms the TIME_WAIT
       timer, CLOSED stops both timers
   * - ``nxt_wr_valid``, ``nxt_wr_session``, ``nxt_wr_value``
     - snoop of launch's SND.NXT writes: arms the RTO if nothing was
       outstanding, starts an RTT sample if none is running
   * - ``seg_*``
     - from the parser (see Receive parser), at least 16 cycles apart
   * - ``rtx_sent_valid``, ``rtx_sent_session``
     - retransmission sent: drops the session's RTT sample
   * - ``launch_ack_*``, ``arb_ack_*``, ``rtx_ack_*``
     - ``valid``, ``session``, ``value``: a frame carrying that
       acknowledgment left; cancels a pending ACK whose target is at or
       below it
   * - ``result_valid``, ``result_code``, ``result_session``
     - snoop of launch's results: ``REFUSED_CREDIT`` starts the probe
   * - ``rto_valid``, ``rto_session``
     - pulse at an RTO expiry that does not give up
   * - ``req_valid``, ``req_session``, ``req_type``
     - ``REQUEST_ACK``, ``REQUEST_PROBE`` or ``REQUEST_KEEPALIVE`` to the
       arbiter, one-cycle pulse
   * - ``expire_valid``, ``expire_session``, ``expire_code``
     - ``EXPIRE_TIME_WAIT``, ``EXPIRE_RTX_GIVE_UP`` or
       ``EXPIRE_KEEPALIVE_GIVE_UP`` to control, one-cycle pulse

At most one of ``rto_valid``, ``req_valid`` and ``expire_valid`` is high
in a cycle, and none is ever raised for a session whose last state write
was CLOSED.

Tick and wheel
~~~~~~~~~~~~~~

The phase accumulator adds ``TICK_INCREMENT`` and subtracts
``TICK_MODULUS`` in two parallel adders, so ``TIME_NOW`` advances by at
most 1 per cycle and by exactly increment / modulus on average.
Configuration changes take effect within 3 cycles.

Each session has a transmit timer and an ACK timer, each a 32-bit
deadline in flops with an armed flag. The wheel has 32 slots, each a
bitmap of both timers of every session. Arming writes the deadline and
sets the bit of the timer in slot ``deadline mod 32`` in one cycle, and any
number of sources can arm different timers in the same cycle. When
several sources write the transmit timer of one session in one cycle,
the first of these wins: open, CLOSED, TIME_WAIT, an SND.NXT advance, a
re-evaluation, the expiry pipeline. A delay of 0 is taken as 1 us, and
delays above 2^31 - 1 us are cut to that value, because deadlines are
compared modulo 2^32.

In the cycle after ``TIME_NOW`` advances, the wheel copies the slot of
the new microsecond and then visits its set bits one per cycle, the
transmit timers first and each kind in session order. Each visit clears
the bit in the slot, and an arm of the same bit in that cycle wins. A
visited timer goes through a three-stage pipeline (read the timer state
and the session table, decide, act). A timer that is not due is put
back in its slot. A due timer fires and is re-armed by the same
pipeline, so a slot with many due timers is handled at one timer per
cycle.

A visit takes at most 2 x SESSIONS + 1 cycles, plus one cycle for each
segment handled meanwhile. At the reset tick there are 322 cycles per
microsecond, so every visit ends within its microsecond and a timer
fires at most 1 us after its deadline. With a faster tick the visits fall
behind ``TIME_NOW`` and catch up later. Timers then fire late, but none
is lost or fires early.

When another write reaches a timer of the same session while the
pipeline handles it, the pipeline drops its action and visits that timer
again 1 us later.

Transmit timer
~~~~~~~~~~~~~~

The transmit timer records the use it was armed for (RTO, probe,
keepalive, TIME_WAIT or re-evaluation). At expiry the pipeline chooses
the use from the session table by the precedence of the interface
specification. When it matches, the expiry acts:

.. list-table::
   :header-rows: 1

   * - Use
     - At expiry
   * - RTO
     - If the retry count equals ``RETRY_LIMIT`` or more, expire with
       ``EXPIRE_RTX_GIVE_UP``. Otherwise pulse ``rto_valid``, increment
       the retry count, double the RTO up to ``RTO_MAX``, re-arm with the
       new RTO and drop the RTT sample. ``RETRY_LIMIT`` go-backs
       therefore come before the give-up.
   * - Probe
     - Request a probe, double the probe interval up to ``RTO_MAX`` and
       re-arm. The first interval is the RTO of the session.
   * - Keepalive
     - If ``KEEPALIVE_COUNT`` keepalives (0 taken as 1) were sent since the
       last segment, expire with ``EXPIRE_KEEPALIVE_GIVE_UP``. Otherwise
       request a keepalive and re-arm after ``KEEPALIVE_INTERVAL``.
   * - TIME_WAIT
     - Expire with ``EXPIRE_TIME_WAIT``.

When the use has changed since the arm, the timer is started in the new
use without an expiry. An RTO or a probe then runs for the RTO of the
session, a keepalive for ``KEEPALIVE_IDLE``, and with no use the timer
stops. A state write other than CLOSED or
TIME_WAIT to a session with no transmit timer, and a ``REFUSED_CREDIT``
result with no timer or a keepalive running, arm a re-evaluation 1 us
later. The refusal flag is cleared by a segment that finds the credit at
or above the effective MSS.

A segment is acted on in the twelfth cycle after ``seg_valid``, once its
RTT sample is taken. It clears the keepalive count. If SND.UNA advanced,
or nothing is outstanding any more, the RTO returns to the estimate and
the retry count to 0. Then, outside TIME_WAIT:

- with data outstanding, an SND.UNA advance restarts the RTO;
- with nothing outstanding in ESTABLISHED or CLOSE_WAIT and the credit
  below the effective MSS, a running probe is kept and otherwise started;
- otherwise a keepalive is restarted if keepalives are enabled, and the
  timer is stopped if not.

An SND.NXT write of the session between the table read for the segment
and its action makes the action an RTO restart.

RTT and RTO
~~~~~~~~~~~

``coa_timer_rtt`` keeps the running sample of each session in flops
(sequence number, start time, and a SYN flag set at open, which any
SND.UNA advance ends) and SRTT and RTTVAR in a ``coa_ram_sp`` of
SESSIONS x 46 bits. Both estimates are held in eighths of a microsecond
and updated with arithmetic right shifts, which round down. With R the
sample in microseconds, limited to 2^20 - 1:

- first sample: ``SRTT8 = 8R``, ``RTTVAR8 = 4R``;
- later samples, with ``E = 8R - SRTT8``:
  ``RTTVAR8 += (|E| - RTTVAR8) >> 2`` and ``SRTT8 += E >> 3``;
- ``RTO = (SRTT8 >> 3) + max(1, RTTVAR8 >> 1)``, clamped to
  ``RTO_MIN`` and ``RTO_MAX`` (``RTO_MAX`` wins), and never below 1.

``RTO_INITIAL`` is clamped the same way. The update takes eight cycles
of one shift or add each. An ACK ends the sample two cycles after
``seg_valid``, so an SND.NXT write in those two cycles starts no new
sample. A sample is dropped by ``rtx_sent``, by an RTO expiry of the
session (which covers SYN and FIN retransmissions) and by CLOSED, and
open replaces it with the sample of the SYN.

Delayed ACK
~~~~~~~~~~~

``seg_ack_delay`` is handled in its own cycle. The ACK is requested at
once (with the segment's action) when ``DELACK_TIME`` is 0, or when
``seg_ack_full`` is set and a full-size segment has already been held
since the last ACK. Otherwise the ACK timer is armed at ``DELACK_TIME``
if it is not running, and its target becomes ``seg_rcv_nxt``. A running
ACK timer keeps its deadline. An ACK report at or above the target
cancels the timer and clears the full-size flag. A report does not
cancel when a delayed ACK of the session is armed in its own cycle or
the next, so in such a race an ACK can be sent twice but never goes
missing.

Transmit arbiter
----------------

``coa_tx_arbiter`` drives ``m_axis_tx``. It owns a registered source
select that changes only between frames and a combinational mux from the
selected source's output register to the MAC port. It builds control
frames into its own staging buffer from the header template and the
session table, and writes sequence, acknowledgment and window at frame
start with a same-cycle ``nxt_wr_*`` forwarded.

.. list-table::
   :header-rows: 1

   * - Port
     - Contract
   * - ``ctl_req_*``
     - control: ``REQUEST_SYN``, ``REQUEST_FIN``, ``REQUEST_RST`` (RST
       with ACK at SND.NXT)
   * - ``rx_req_*``
     - parser: ``REQUEST_ACK`` (also challenge ACKs), or
       ``REQUEST_RST`` with ``rx_req_seq_valid`` and ``rx_req_seq``
       (RST without ACK at that sequence number)
   * - ``tmr_req_*``
     - timer wheel: ``REQUEST_ACK``, ``REQUEST_PROBE``,
       ``REQUEST_KEEPALIVE``; a probe and a keepalive are one frame kind
       (ACK at SND.NXT - 1) in the ACK class
   * - ``rtx_req_*``
     - retransmit builder: ``REQUEST_SYN``, ``REQUEST_FIN``
   * - ``s_rtx_*``
     - retransmitted frames, started only at a frame boundary with no
       order waiting and no control frame ready
   * - ``ack_sent_*``
     - pulse when a control frame with the ACK flag starts on the line,
       with its acknowledgment number
   * - ``reset_*``
     - clears every pending request of the session
   * - ``pending``
     - per session, a request is pending or its frame is being built
       or sent
   * - ``hdr_rd_*``
     - header template reads through the template store's arbiter port
   * - ``cfg_bg_cap``
     - background frame cap

Receive parser
--------------

``coa_rx_parser`` contains the header checks (``coa_rx_header``), the
session lookup (``coa_rx_cam``: ``cam_wr_*`` loads or disables a
session's key of remote IP, remote port and local port), the segment
rules (``coa_rx_segment``) and the receive FIFO (``coa_rx_fifo``). The
effects of a segment (``rx_wr_*`` table writes, ``ev_*`` events to
control, ``req_*`` frame requests to the arbiter and ``drop_*`` drop
reports) come 11 cycles after its last beat. Each ``rx_wr_*_en`` field
enable is asserted only in a cycle with ``rx_wr_valid``.
``drop_session_valid`` is set
when a session matched and the reason is ``DROP_TCP_CHECKSUM`` or later.
The parser also reports every segment that passed the checks up to the
session lookup on ``seg_*``, in the cycle of its ``rx_wr_*`` write:
``seg_session``, ``seg_una_en`` and ``seg_una`` (SND.UNA advanced, new
value), ``seg_dup`` (counted as a duplicate ACK), ``seg_dup_third`` (the
duplicate count reached 3 with this segment), ``seg_ack_delay`` (new
in-order payload without FIN was accepted and wants a delayed ACK instead
of a ``req_*`` ACK), ``seg_ack_full`` (that payload was at least LOC_MSS
bytes), ``seg_rcv_nxt`` (RCV.NXT after the segment) and
``seg_delivered`` (payload bytes written to the receive FIFO). The parser
forwards launch's ``nxt_wr_*`` writes into its acceptability check for
the session it holds, so an ACK of bytes whose frame ended while the
segment was in the parser is taken.

``EVENT_FIN_ACKED`` is sent when FIN_SENT is set and SEG.ACK = SND.NXT; a
segment that acknowledges our FIN and carries the peer's FIN sends
``EVENT_FIN_ACKED`` and then ``EVENT_FIN`` in the next cycle.

Control
-------

``coa_ctrl`` decodes AXI4-Lite, holds the configuration and the open
registers, runs open, and is the only writer of the session state. It
applies one state change per cycle, parser events first. It issues
``reset_*`` when a session is reset and ``req_*`` to the arbiter, writes
header templates through ``hdr_wr_*``, and forwards host accesses to the
template store (``tpl_*``) and the rings (``ring_*``).
