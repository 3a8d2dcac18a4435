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
always win the memory port. Host reads (``host_*``, valid/ready with one
response each) take the free cycles first, and the builder reads in the
cycles that are left.

Behind the rings sit two submodules. ``coa_rtx_sched`` keeps the go-back
state of every session in flops: the resend point P, the data end E, the
recovery point R, and flags for go-back work, a pending fast retransmit, a
FIN that follows the data, and pending SYN and FIN requests.
``coa_rtx_builder`` turns one segment at a time into a complete frame in one
of two staging slots and sends the slots in turn on ``m_rtx``. The
round-robin picks over sessions use ``coa_rtx_pick``, a tree of two-way
picks six levels deep in the large build.

Ports
~~~~~

Besides the tap and the host reads, ``coa_rtx`` has these ports. Widths
are for ``SESSION_WIDTH`` = SW.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Contract
   * - ``st_rd_session``
     - out
     - SW
     - registered index of the session table read port ``rtx_rd_*``
   * - ``st_state``, ``st_snd_una``, ``st_snd_nxt``, ``st_fin_sent``,
       ``st_eff_mss``, ``st_rcv_nxt``, ``st_rcv_wnd``, ``st_syn_wnd``,
       ``st_ws_ok``, ``st_ip_sum``, ``st_tcp_sum``
     - in
     - 4, 32, 32, 1, 11, 32, 16, 16, 1, 16, 16
     - the entry addressed by ``st_rd_session``, as written up to the
       previous edge
   * - ``rto_valid``, ``rto_session``
     - in
     - 1, SW
     - RTO expiry from the timer wheel
   * - ``seg_valid``, ``seg_session``, ``seg_una_en``, ``seg_una``,
       ``seg_dup_third``
     - in
     - 1, SW, 1, 32, 1
     - segment report from the parser
   * - ``init_valid``, ``init_session``, ``init_isn``
     - in
     - 1, SW, 32
     - open from control
   * - ``reset_valid``, ``reset_session``
     - in
     - 1, SW
     - session reset from control
   * - ``cfg_bg_cap``
     - in
     - 11
     - ``BG_CAP`` in bytes; values below 64 count as 64
   * - ``hdr_rd_en``, ``hdr_rd_addr``, ``hdr_rd_grant``, ``hdr_rd_data``
     - out, out, in, in
     - 1, SW + 4, 1, 32
     - header template read ``{session, word}``, held until granted, with
       data in the cycle after the grant
   * - ``m_rtx_tdata``, ``tkeep``, ``tvalid``, ``tready``, ``tlast``
     - out (tready in)
     - 32, 4, 1, 1, 1
     - retransmitted frames
   * - ``req_valid``, ``req_session``, ``req_type``
     - out
     - 1, SW, 3
     - ``REQUEST_SYN`` or ``REQUEST_FIN`` to the arbiter, one-cycle pulse
   * - ``sent_valid``, ``sent_session``
     - out
     - 1, SW
     - a retransmitted data segment started on the line
   * - ``ack_sent_valid``, ``ack_sent_session``, ``ack_sent_value``
     - out
     - 1, SW, 32
     - the same start, with the segment's acknowledgment number
   * - ``fast_valid``, ``fast_session``
     - out
     - 1, SW
     - a fast retransmit was taken

``sent_*`` and ``ack_sent_*`` pulse in the cycle after the transfer of the
frame's first beat. ``fast_valid`` pulses in the cycle after the event is
applied. Every output comes from a register except ``hdr_rd_en`` and
``hdr_rd_addr``, which follow the builder state.

Events
~~~~~~

An RTO or a third duplicate ACK sets a pending bit of its session, so
events never get lost and repeated ones merge. A resolver takes one pending
session at a time, reads its table entry and applies the outcome two
cycles after the read, four cycles per event. The outcome depends on the
values read, not on those at the time of the event.

.. list-table::
   :header-rows: 1

   * - Event
     - Condition, as read
     - Effect
   * - RTO
     - SYN_SENT
     - ``REQUEST_SYN``
   * - RTO
     - open, FIN_SENT and SND.NXT - SND.UNA = 1
     - ``REQUEST_FIN``, go-back work dropped
   * - RTO
     - open, other data outstanding
     - P := SND.UNA, E := SND.NXT (SND.NXT - 1 with FIN_SENT), go-back
       work set, FIN to follow when FIN_SENT
   * - third duplicate
     - open, data outstanding, SND.UNA > R
     - R := SND.NXT and ``fast_valid``. One segment at SND.UNA, or
       ``REQUEST_FIN`` when only the FIN is outstanding
   * - ``init_valid``
     -
     - every flag cleared, P = E = R = ``init_isn``
   * - ``reset_valid``
     -
     - every flag cleared, and a frame of the session not yet on the line
       dropped

Open means any state but CLOSED and SYN_SENT. An RTO with nothing
outstanding, or in CLOSED, does nothing. ``init`` and ``reset`` win over
every event of the same session in the same cycle.

Segments
~~~~~~~~

When the builder is idle and the next slot is free, a planner picks a
session with go-back work or a pending fast retransmit, round-robin, and
reads its table entry. The segment is ``[S, S + L)`` with
``S = max(P, SND.UNA)``, or ``S = SND.UNA`` for a fast retransmit, and
``L = min(end - S, effective MSS, BG_CAP - 58)``. The end is E for a
go-back and SND.NXT (SND.NXT - 1 with FIN_SENT) for a fast retransmit.
RCV.NXT, the window (``RCV_WND`` when WS_OK is set, else ``SYN_WND``) and
both header sums come from the same read. P moves to ``S + L`` once the
frame is complete, unless a new RTO restarted the go-back meanwhile.

When ``end - S`` is zero or negative, or the session is CLOSED or in
SYN_SENT, the go-back is over. If a FIN was to follow and SND.UNA differs
from SND.NXT, the FIN is requested. A FIN request waits while a data frame
of the session is still in a slot, so the FIN follows the resent data on
the line.

The builder reads ring words from the word holding ``S - 2``, so payload
byte 0 lands in beat 13 lane 2, writes the payload beats into the slot
and adds them into the TCP checksum as it goes. At the same time it reads
header words 0 to 11 and writes them with the per-frame fields filled in
(total length 40 + L, ID 0, IPv4 checksum, sequence S, acknowledgment,
data offset 5, flags ACK and PSH). A header word that meets a payload
write waits in a one-word buffer, and the next header read is asked for
only when that buffer is free. Beat 12 (window and TCP checksum) is
written last from registers. Each slot holds 379 words (1514 bytes), and
the two slots share one ``coa_ram_1r1w`` with the slot as the low address
bit.

With the line always ready and every header read granted at once, a
segment of the 64-byte cap (6 payload bytes, 15 beats) leaves every 25
cycles, and a 64-byte segment (30 beats) every 40 cycles. Planning and
building a segment do not overlap, so short segments come out a little
below line rate.

Discard rule
~~~~~~~~~~~~

From the cycle of the table read until the segment's ring words and
header words are all in its slot, a ``seg_una_en`` of the session with
``seg_una`` above S discards the segment. The planner then starts again
at the new SND.UNA, and a discarded fast retransmit is planned again. A
segment complete in its slot is always sent. A discard
or session reset that meets a header read not yet granted waits for the
grant, because the request must be held. The check takes two cycles after
``seg_valid``. That is safe because the launch path cannot write a freed
ring word earlier than 15 cycles after the ACK that freed it.

Stream
~~~~~~

``m_rtx_tvalid`` rises only for a complete frame in a slot and stays high
to the frame's last beat. Only the last beat has ``tkeep`` other than
``1111``, with its lanes contiguous from lane 0. A frame is at most
``BG_CAP - 4`` bytes. A frame counts as on the line from the cycle the
sender starts reading its slot, two cycles before ``tvalid`` rises, and a
session reset drops a frame of the session that has not reached that
point. Reset (``rst``) drops both slots and cuts a frame in progress
without ``tlast``.

Timer wheel
-----------

``coa_timer_wheel`` owns the microsecond tick, the per-session deadlines
and wheel slots, RTT and RTO state, backoff and retry counts, the
keepalive count and the delayed ACK state.

.. list-table::
   :header-rows: 1

   * - Port
     - Contract
   * - ``cfg_*``
     - timer configuration registers from control, as in the register map
   * - ``time_now``
     - ``TIME_NOW``, registered
   * - ``st_*``
     - session table read port ``tmr_rd_*`` (state, SND.UNA, SND.NXT,
       credit, effective MSS, FIN_SENT)
   * - ``init_valid``, ``init_session``
     - snoop of control's open: clears the session's timers, RTO =
       ``RTO_INITIAL``, arms the RTO for the SYN
   * - ``state_wr_valid``, ``state_wr_session``, ``state_wr_state``
     - snoop of control's state writes: TIME_WAIT arms the TIME_WAIT
       timer, CLOSED stops both timers
   * - ``nxt_wr_valid``, ``nxt_wr_session``, ``nxt_wr_value``
     - snoop of launch's SND.NXT writes: arms the RTO if nothing was
       outstanding, starts an RTT sample if none is running
   * - ``seg_*``
     - from the parser (see Receive parser)
   * - ``rtx_sent_valid``, ``rtx_sent_session``
     - retransmission sent: drops the session's RTT sample
   * - ``launch_ack_*``, ``arb_ack_*``, ``rtx_ack_*``
     - ``valid``, ``session``, ``value``: a frame carrying that
       acknowledgment left; cancels a pending ACK at or below it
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
