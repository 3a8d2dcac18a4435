Coari-TOE unit interfaces
=========================

The top level ``coa_toe`` connects eight units, and every port between
them has the contract given here. Port lists are those of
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
output of a unit comes from a register unless its contract says it is
combinational.

Session table
-------------

``coa_session_table`` keeps the fields of every session in flops. Each
reader has its own read port that carries only the fields it uses. The
reader drives ``<reader>_rd_session`` from one of its own registers, and
every ``<reader>_rd_<field>`` output is a combinational mux of that
session's field. A read sees every write up to the previous clock edge,
with no bypass. On the reader the same fields arrive as ``st_<field>``.
The table is written through these ports:

.. list-table::
   :header-rows: 1

   * - Port
     - Writer
     - Effect
   * - ``nxt_wr_*``
     - launch
     - SND.NXT := value. ``nxt_wr_fin`` also sets FIN_SENT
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
       WS_OK and FIN_SENT zero, effective MSS = LOC_MSS =
       ``init_loc_mss``, and the window and sum fields as given. State and
       closing are not touched
   * - ``state_wr_*``
     - control
     - state and closing flag

The retransmit builder keeps its go-back pointer and recovery point
itself, so the table holds neither.

Read ports, with the fields each one carries:

.. list-table::
   :header-rows: 1

   * - Reader
     - Prefix
     - Fields
   * - launch
     - ``launch_rd_``
     - ``state``, ``closing``, ``credit``, ``eff_mss``, ``snd_nxt``,
       ``rcv_nxt``, ``ws_ok``, ``rcv_wnd``, ``syn_wnd``, ``ip_sum``,
       ``tcp_sum``
   * - transmit arbiter
     - ``arb_rd_``
     - ``snd_una``, ``snd_nxt``, ``rcv_nxt``, ``loc_mss``, ``rcv_scale``,
       ``ws_ok``, ``rcv_wnd``, ``syn_wnd``, ``ip_sum``, ``tcp_sum``
   * - receive parser
     - ``rx_rd_``
     - ``state``, ``snd_una``, ``snd_nxt``, ``snd_wnd``, ``wl1``, ``wl2``,
       ``rcv_nxt``, ``dup_count``, ``loc_mss``, ``ws_ok``, ``peer_scale``,
       ``rcv_scale``, ``rcv_wnd``, ``syn_wnd``, ``fin_sent``
   * - control
     - ``ctrl_rd_``
     - ``state``, ``closing``, ``snd_una``, ``snd_nxt``, ``re``,
       ``rcv_nxt``, ``ws_ok``, ``peer_scale``, ``eff_mss``, ``credit``
   * - retransmit builder
     - ``rtx_rd_``
     - ``state``, ``snd_una``, ``snd_nxt``, ``snd_wnd``, ``fin_sent``,
       ``eff_mss``, ``rcv_nxt``, ``rcv_wnd``, ``syn_wnd``, ``ws_ok``,
       ``ip_sum``, ``tcp_sum``
   * - timer wheel
     - ``tmr_rd_``
     - ``state``, ``snd_una``, ``snd_nxt``, ``credit``, ``eff_mss``,
       ``fin_sent``, ``wnd_zero``

The field widths are:

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Contents
   * - ``state``
     - 4
     - connection state
   * - ``closing``
     - 1
     - closing flag
   * - ``snd_una``, ``snd_nxt``, ``snd_wnd``, ``rcv_nxt``
     - 32
     - SND.UNA, SND.NXT, SND.WND, RCV.NXT
   * - ``re``
     - 32
     - right edge RE
   * - ``wl1``, ``wl2``
     - 32
     - SND.WL1, SND.WL2
   * - ``credit``
     - 14
     - RE - SND.NXT
   * - ``dup_count``
     - 2
     - duplicate ACK count
   * - ``eff_mss``, ``loc_mss``
     - 11
     - effective MSS and local MSS
   * - ``peer_scale``, ``rcv_scale``
     - 4
     - peer's and own window scale
   * - ``ws_ok``, ``fin_sent``
     - 1
     - WS_OK, FIN_SENT
   * - ``rcv_wnd``, ``syn_wnd``
     - 16
     - advertised windows
   * - ``ip_sum``, ``tcp_sum``
     - 16
     - header template sums
   * - ``wnd_zero``
     - 1
     - set while SND.WND is zero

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
descriptor valid bits (reset flops) and the template sum engine. The
stored descriptor fields are length, pad mode, pad offset and template
sum (``DESC_*`` in ``coa_defs.vh``).

.. list-table::
   :header-rows: 1

   * - Port
     - Contract
   * - ``desc_rd_en``, ``desc_rd_addr``
     - launch, combinational from the trigger port in the handshake
       cycle. ``desc_rd_data`` (stored fields) and ``desc_rd_valid``
       follow in the next cycle, straight from the memory
   * - ``hdr_rd_*``, ``msg_rd_*``
     - launch reads, always served. Data in the next cycle. Address
       ``{session, word}`` and ``{session, template, word}``
   * - ``use_valid``, ``use_addr``
     - launch's two order slots (registered): ``{session, template}`` of
       each in-flight order. A bit falls for at least one cycle between
       two orders of a slot. Together with ``desc_rd_*`` in the handshake
       cycle they hold host writes
   * - ``hold_valid``, ``hold_addr``
     - registered. ``hold_valid`` rises in the cycle after a pending
       template word or ``DESC`` write first meets a ``use_*`` slot or a
       ``desc_rd_*`` handshake on its template, with ``hold_addr`` that
       ``{session, template}``, and falls in the cycle after the write
       lands. While it is up, the write waits only for the slots in use
       when it rose (until their ``use_valid`` bit falls or their address
       changes) and for handshakes on the template
   * - ``s_arb_rd_*``
     - arbiter header read. ``s_arb_rd_en`` and the address are held until
       ``s_arb_rd_grant`` (combinational, low in a cycle where launch reads
       the header memory or an accepted header write waits for it). Data
       in the cycle after the grant
   * - ``s_rtx_hdr_rd_*``
     - retransmit builder header read, same contract as ``s_arb_rd_*``.
       When both wait, ``s_arb_rd_*`` is granted first
   * - ``s_hdr_wr_*``
     - control writes header words at open, valid/ready
   * - ``s_host_*``
     - host access through control, valid/ready, one response per
       request (writes too). The store takes one read and one write at a
       time. A read is answered while a write waits, and a write is
       answered only when no read is outstanding. A write to
       ``DESC_STATUS`` changes nothing and never waits. ``s_host_addr`` is
       ``{session, template, word}``. With ``s_host_desc`` set, word bit 0
       selects ``DESC`` (0) or ``DESC_STATUS`` (1). Read data for
       ``DESC`` uses the register layout of the interface specification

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

``coa_launch`` holds the order slots, the launch check, the forced aborts
and the loader. Its ports to the strategy are the block's trigger, field,
decision and result ports. ``coa_launch_beat`` contains, for each of the
two slots, the late-field unit (``coa_launch_fields``) and ``coa_csum``,
and it builds the beat that the loader puts into the output register. Its
ports follow those of launch.

.. list-table::
   :header-rows: 1

   * - Port
     - Contract
   * - ``m_order_*``
     - order frames, AXI4-Stream from launch's output register. The
       arbiter passes them to the MAC through a mux
   * - ``order_wait``
     - high from a trigger handshake (combinational in that cycle) until
       the first beat of that order has been transferred, or through
       cycle 2 when the order is refused. A handshake in the cycle after
       a refusal does not raise it, because ``order_wait`` masks the
       trigger with the refusal registered in cycle 2
   * - ``order_checked``
     - high from cycle 3 of an order that passed its check until its
       first beat has been transferred
   * - ``st_rd_session``, ``st_*``
     - session table read port ``launch_rd_*`` (state, closing, credit,
       effective MSS, SND.NXT, RCV.NXT, WS_OK, advertised windows and
       header sums). ``st_rd_session`` is registered
   * - ``hold_valid``, ``hold_addr``
     - from the template store. A trigger whose cycle 1 sees
       ``hold_valid`` with ``hold_addr`` equal to its ``{session,
       template}`` is checked as if its descriptor were not valid
   * - ``nxt_wr_*``
     - SND.NXT update in the cycle in which a committed frame's last beat
       is transferred (combinational from ``m_order_tready`` and
       registers), and in the cycle after a FIN is decided (registered).
       A FIN is not decided in a cycle that could put its write on an
       order's last transfer
   * - ``tap_*``
     - every transferred beat of an order frame from beat 13 onwards:
       ``tap_data`` is the beat, ``tap_keep`` marks its message bytes
       (lanes 2 and 3 in beat 13), ``tap_seq`` is the sequence number of
       the order's first message byte, ``tap_first`` marks beat 13 and
       ``tap_last`` the frame's last beat, with ``tap_commit`` when that
       frame advances SND.NXT. The tap is registered, one cycle after the
       transfer
   * - ``s_fin_req_*``
     - control asks for a FIN (valid/ready). Launch sends it once the
       session has no order in flight and a credit of at least 1. It
       writes SND.NXT + 1 with ``nxt_wr_fin`` and pulses ``fin_done_*``.
       A session reset cancels a waiting FIN without ``fin_done``
   * - ``reset_valid``, ``reset_session``
     - session reset from control (RST accepted, host abort or give-up),
       applied as described in the interface specification. An order
       whose last beat was loaded before the reset finishes as it was
       decided, with its SND.NXT write and ``ack_sent`` pulse. They also
       reach ``hdr_rd_addr`` in the same cycle, where a frame cut by the
       reset gives its header read to the next order's first word
   * - ``inflight_valid``, ``inflight_session``
     - the two order slots, for control's open and close waits
   * - ``field_drop``, ``decision_drop``
     - pulses for a field or decision with no open order
   * - ``m_result_order_forced``
     - with every result, set when the result's own order had a forced
       abort, on the forced result itself and on that order's final
       ``ABORTED``, never on a refusal or ``COMMITTED``. It goes to control
       only and is not a port of the block
   * - ``ack_sent_valid``, ``ack_sent_session``, ``ack_sent_value``
     - pulse in the cycle after the ``nxt_wr_*`` write of an order end,
       with the acknowledgment number the frame carried (RCV.NXT as read
       at its check). A FIN write has none

``coa_launch_beat`` is combinational from its inputs to ``beat_data``
except for the field registers and sums held per slot.

.. list-table::
   :header-rows: 1

   * - Port
     - Contract
   * - ``slot_*_in``
     - the fields of both slots (length, sequence, acknowledgment, window,
       header sums, template sum, pad mode and offset, last-beat keep),
       slot 1 in the upper half
   * - ``free``
     - clears a slot's late fields in the cycle the slot is freed
   * - ``field_offset``, ``field_data``, ``field_offer``, ``field_write``
     - a late field offered to at most one slot, and written there when
       launch found no fault. ``field_write`` is a subset of
       ``field_offer``
   * - ``overlap``, ``full``
     - per slot, the offered field overlaps a held one, or the slot
       already holds 8 fields and the offset is new
   * - ``load_slot``, ``load_beat``, ``load_carry``, ``src_data``,
       ``natural_last``
     - the beat being loaded, its template word and the two bytes carried
       from the previous word
   * - ``beat_data``
     - the beat with the per-frame header fields, the merged late fields
       and the pad word, and with the bytes past the message cleared on
       the last beat

Retransmission
--------------

``coa_rtx`` holds the rings in one logical single-port memory indexed by
``{session, sequence[RING_WIDTH-1:2]}``. From the tap it rotates message
bytes to ring alignment and writes whole words, merging the first word of
an order with its copy of the session's partly filled last word. It
updates that copy only from a frame whose ``tap_commit`` is set. Tap writes
always win the memory port. Host reads (``s_host_*``, valid/ready with one
response each) take the free cycles first, and the builder reads in the
cycles that are left.

Behind the rings sit two submodules. ``coa_rtx_sched`` keeps the go-back
state of every session in flops: the resend point P, the data end E, the
recovery point R, and flags for go-back work, a pending fast retransmit,
recovery, a FIN that follows the data, and pending SYN and FIN requests.
Inside it, ``coa_rtx_resolve`` decides what an RTO or a third duplicate
ACK does. ``coa_rtx_sched`` also plans the next segment while
``coa_rtx_builder`` turns the current one into a complete frame in one of
two staging slots, and the builder sends the slots in turn on ``m_rtx``.
The round-robin picks over sessions use ``coa_rtx_pick``, a tree of
two-way picks six levels deep in the large build.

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
   * - ``st_state``, ``st_snd_una``, ``st_snd_nxt``, ``st_snd_wnd``,
       ``st_fin_sent``, ``st_eff_mss``, ``st_rcv_nxt``, ``st_rcv_wnd``,
       ``st_syn_wnd``, ``st_ws_ok``, ``st_ip_sum``, ``st_tcp_sum``
     - in
     - 4, 32, 32, 32, 1, 11, 32, 16, 16, 1, 16, 16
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
   * - ``state_wr_valid``, ``state_wr_session``, ``state_wr_state``
     - in
     - 1, SW, 4
     - snoop of control's state writes, where CLOSED acts as a session reset
   * - ``cfg_bg_cap``
     - in
     - 11
     - ``BG_CAP`` in bytes. Values below 64 count as 64
   * - ``m_hdr_rd_en``, ``m_hdr_rd_addr``, ``m_hdr_rd_grant``,
       ``m_hdr_rd_data``
     - out, out, in, in
     - 1, SW + 4, 1, 32
     - header template read ``{session, word}``, held until granted, with
       data in the cycle after the grant
   * - ``m_rtx_tdata``, ``tkeep``, ``tvalid``, ``tready``, ``tlast``,
       ``tuser``
     - out (tready in)
     - 32, 4, 1, 1, 1, 1
     - retransmitted frames, ``tuser`` only on the last beat of a frame
       cut by a session reset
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
     - one segment resent by fast retransmit
   * - ``offer_valid``, ``offer_session``
     - out
     - 1, SW
     - the sender holds a frame of the session, from the start of its slot
       read to the transfer of its last beat or its drop, so control's
       open waits for it

``sent_*`` and ``ack_sent_*`` pulse in the cycle after the transfer of the
frame's first beat. ``fast_valid`` pulses in the cycle after ``sent_valid``
of a data segment planned as a fast retransmit, and two cycles after the
resolver applies a fast retransmit of a lone FIN (three when that meets
a data segment's report). A third duplicate ACK during a go-back never
pulses it. Every output comes from a register except ``m_hdr_rd_en`` and
``m_hdr_rd_addr``, which follow the builder state, and ``offer_session``,
which is the session register of the slot being sent. Because a frame's
first-beat report comes before its last beat is transferred, no
``sent_*`` or ``ack_sent_*`` report of a frame follows the cycle in which
``offer_valid`` for it falls.

Events
~~~~~~

An RTO or a third duplicate ACK sets a pending bit of its session, so
events never get lost and repeated ones merge. The resolver
(``coa_rtx_resolve``) takes one pending session at a time, in a cycle in
which the planner does not take the table port, reads its table entry and
applies the outcome two cycles after the read, four cycles per event. The
outcome depends on the values read, not on those at the time of the
event. The scheduler applies each outcome strobe of the resolver
(``rto_syn``, ``rto_fin``, ``rto_go_back``, ``dup_set``, ``dup_fin``,
``dup_fast``) to the flags of ``session`` in the cycle it is high, and
an open, a session reset or a write to CLOSED of that session in the
same cycle or after the table read cancels it.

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
     - open, data outstanding, not in recovery, go-back work set
     - R := SND.NXT and recovery set, nothing resent
   * - third duplicate
     - open, data outstanding, not in recovery, no go-back work
     - R := SND.NXT and recovery set. One segment at SND.UNA, or
       ``REQUEST_FIN`` and ``fast_valid`` when only the FIN is
       outstanding
   * - ``init_valid``
     -
     - every flag cleared, P = E = R = ``init_isn``
   * - ``reset_valid``, or ``state_wr_valid`` with CLOSED
     -
     - every flag cleared, and a frame of the session not yet on the line
       dropped

Open means any state but CLOSED and SYN_SENT. An RTO with nothing
outstanding, or in CLOSED, does nothing. ``init``, ``reset`` and a write
to CLOSED win over every event of the same session in the same cycle. A
state write to any other state is ignored.

The recovery flag is read when the outcome is applied. Every ``seg_valid``
with ``seg_una_en`` is staged with the R of its session, and in the next
cycle clears the flag when ``seg_una`` is at or above that R. An R written
in the staging cycle is the one compared, and a fast retransmit applied in
the clearing cycle wins, so the flag stays set. No compare with R is made
outside recovery, so R never goes stale however far SND.UNA moves.

Segments
~~~~~~~~

A planner picks a session with go-back work or a pending fast
retransmit, round-robin, reads its table entry and hands the planned
segment to the builder once the builder is idle and its next slot is
free. The planner starts on the next segment as soon as it has handed one
over, so planning overlaps the build and the send. The segment is
``[S, S + L)`` with ``S = max(P, SND.UNA)``, or ``S = SND.UNA`` for a
fast retransmit, and
``L = min(end - S, effective MSS, BG_CAP - 58)``. The end is E for a
go-back and SND.NXT (SND.NXT - 1 with FIN_SENT) for a fast retransmit.
The end is then cut to ``SND.UNA + SND.WND`` when that comes first, so no
byte past the peer's window as read is sent. A window that shrinks later
does not reach a planned or built segment. An effective MSS of 0 counts as 1.
RCV.NXT, the window (``RCV_WND`` when WS_OK is set, else ``SYN_WND``) and
both header sums come from the same read. P moves to ``S + L`` once the
frame is complete.

A plan of the session whose go-back segment is still in the builder takes
that segment's ``S + L`` for P. If that segment is then lost (discarded or
dropped), the plan is given up and made again, so the go-back continues
at SND.UNA. A plan that finds the go-back over behind such a segment
waits until the segment is complete before it clears the go-back work
and asks for the FIN. A plan whose table read falls in the cycle in which
the builder ends a segment of its session still counts as behind that
segment. It takes the segment's ``S + L``, which equals the P written in
that cycle, and it is given up if the segment is lost in that cycle.

Every restart (``rto_go_back`` or ``rto_fin`` applied), open, session
reset and write to CLOSED of a session begins a new go-back round of that
session. A plan belongs to the round of its table read, and the segment
handed to the builder keeps its plan's round. A plan is handed over,
chains behind the builder's segment or clears the go-back work only while
its round is current, and a segment moves P at its end only while its
round is current. A round counts as ended in the cycle of the event that
ends it, so the event meets a plan meanwhile when it is applied in any
cycle from the plan's table read to its hand-over or finish, both
included, and meets a segment meanwhile in any cycle from the cycle the
builder takes it to the cycle the builder ends it, both included. A plan
that meets such an event is given up in that cycle, and the next plan of
the session starts at ``max(P, SND.UNA)`` of the new round and never
chains behind a segment of an older round. A segment that meets a
restart is still built and sent, because it is a copy of committed bytes,
but leaves P alone. One that meets an
open, a reset or a write to CLOSED is dropped as described below. An
event applied in the cycle a plan picks its session is not a meeting,
because the table read that follows sees its P, E and flags. The RTL
keeps a restart and a drop flag with the plan and with the builder's
segment instead of a round bit, which is equivalent because the planner
and the builder each hold one segment.

When ``end - S`` is zero or negative, or the session is CLOSED or in
SYN_SENT, the go-back is over. If a FIN was to follow, SND.UNA differs
from SND.NXT and the window did not cut the end, the FIN is requested. A
go-back that the window cuts short ends without its FIN, and the next
expiry starts it again. A fast retransmit that finds the window closed
sends nothing. A FIN request waits while a data frame of the session is
in the builder or in a slot, so the FIN follows the resent data on the
line.

The builder reads ring words from the word holding ``S - 2``, so that
payload byte 0 lands in beat 13 lane 2. It writes the payload beats into
the slot and adds them into the TCP checksum as it goes. At the same time
it reads
header words 0 to 11 and writes them with the per-frame fields filled in
(total length 40 + L, ID 0, IPv4 checksum, sequence S, acknowledgment,
data offset 5, flags ACK and PSH). Header beats go to a header RAM of 13
words per slot and payload beats to the staging RAM, so the two never
wait for each other. Beat 12 (window and TCP checksum) is written last
from registers. Each slot holds 379 words (1514 bytes). The staging RAM
and the header RAM are each one ``coa_ram_1r1w`` with the slot as the low
address bit, and the sender reads both and takes beats 0 to 12 from the
header RAM.

The sender needs 4 cycles from the transfer of one frame's last beat to
the next frame's first beat on ``m_rtx``. Behind a MAC that pauses 6
cycles after each frame, a go-back of one session over a full ring
therefore leaves no ready cycle idle between its frames, with every
header read granted at once (test ``back_to_back_go_back``, ``make
test``):

.. list-table::
   :header-rows: 1

   * - ``BG_CAP``
     - MSS
     - Segment
     - Cycles per segment, MAC pause 6
     - Cycles per segment, line always ready
   * - 64
     - 64 or 1,460
     - 6 bytes, 15 beats
     - 21.0
     - 18.0
   * - 128
     - 64
     - 64 bytes, 30 beats
     - 36.0
     - 33.0
   * - 128
     - 1,460
     - 70 bytes, 31 beats
     - 37.0
     - 34.0
   * - 1,518
     - 64
     - 64 bytes, 30 beats
     - 36.0
     - 33.0
   * - 1,518
     - 1,460
     - 1,460 bytes, 379 beats
     - 385.0
     - 382.0

A line that is always ready sees the 3 idle cycles of the sender's
restart between frames. Go-backs of three sessions at once, taking turns,
leave no ready cycle idle at a cap of 64, and 3 to 4 in 188 segments at
MSS 64 (cap 1,518), after the short last segment of a session. A 64-byte
segment takes about 30 cycles to build, which is longer than a 17-beat
frame and the MAC pause take to send.

Discard rule
~~~~~~~~~~~~

From the cycle of the table read until the segment's ring words and
header words are all in its slot, a ``seg_una_en`` of the session with
``seg_una`` above S discards the segment, whether it is still planned or
already in the builder. The planner then starts again at the new
SND.UNA, and a discarded fast retransmit is planned again. A segment
complete in its slot is always sent. A discard or session reset that
meets a header read not yet granted waits for the grant, because the
request must be held. The check takes two cycles after
``seg_valid``. That is safe because the launch path cannot write a freed
ring word earlier than 15 cycles after the ACK that freed it.

Stream
~~~~~~

``m_rtx_tvalid`` rises only for a complete frame in a slot and stays high
to the frame's last beat. Only the last beat has ``tkeep`` other than
``1111``, with its lanes contiguous from lane 0. A frame is at most
``BG_CAP - 4`` bytes. A frame counts as on the line from the cycle its
first beat is offered (``tvalid`` high). A session reset or a write to
CLOSED drops a frame of the session that has not reached that point, even
while the sender is already reading its slot. A frame already offered is
cut instead, because ``tvalid`` cannot fall before the transfer: the beat
held in the output register is not changed, and the next beat loaded
carries ``tlast`` and ``tuser``. With ``m_rtx_tready`` high in the
reset's cycle, that beat is loaded at the end of it and shown in the next
cycle. The sender then stops reading the slot, drops the beats it has
queued and frees the slot with the transfer of the cut beat. A frame whose last beat is already in the output register goes out
whole. Reset (``rst``) drops both slots and cuts a frame in progress
without ``tlast``.

Timer wheel
-----------

``coa_timer_wheel`` owns the microsecond tick, the per-session deadlines
and wheel slots, RTT and RTO state, backoff and retry counts, the
keepalive count and the delayed ACK state. It contains no logic of its
own and connects five units: ``coa_timer_tick`` (tick and delays),
``coa_timer_state`` (per-session timer state), ``coa_timer_slots`` (the
wheel), ``coa_timer_expiry`` (the expiry pipeline) and ``coa_timer_rtt``
(the RTT estimator). Each unit has its own bound checker, and
``coa_timer_wheel_checker`` checks the properties that span them.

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
       credit, effective MSS, FIN_SENT, and ``wnd_zero``, set while the
       peer's window SND.WND is zero); ``st_rd_session`` is registered
   * - ``init_valid``, ``init_session``
     - snoop of control's open: clears the session's timers, RTO =
       ``RTO_INITIAL``, arms the RTO for the SYN and times the SYN
   * - ``state_wr_valid``, ``state_wr_session``, ``state_wr_state``
     - snoop of control's state writes: TIME_WAIT arms the TIME_WAIT
       timer, CLOSED stops both timers
   * - ``nxt_wr_valid``, ``nxt_wr_session``, ``nxt_wr_value``
     - snoop of launch's SND.NXT writes: arms the RTO if nothing was
       outstanding and the session is not in TIME_WAIT, starts an RTT
       sample if none is running
   * - ``seg_*``
     - from the parser (see Receive parser), at least 15 cycles apart;
       ``seg_fin`` restarts a running TIME_WAIT timer in its own cycle
   * - ``rtx_sent_valid``, ``rtx_sent_session``
     - retransmission sent: drops the session's RTT sample
   * - ``launch_ack_*``, ``arb_ack_*``, ``rtx_ack_*``
     - ``valid``, ``session``, ``value``: a frame carrying that
       acknowledgment left; cancels a pending ACK whose target is at or
       below it
   * - ``result_valid``, ``result_code``, ``result_session``
     - snoop of launch's results: ``REFUSED_CREDIT`` starts the probe
   * - ``rto_valid``, ``rto_session``
     - pulse at an RTO expiry that neither gives up nor finds the peer's
       window zero outside SYN_SENT (then the wheel requests a probe
       itself)
   * - ``req_valid``, ``req_session``, ``req_type``
     - ``REQUEST_ACK``, ``REQUEST_PROBE`` or ``REQUEST_KEEPALIVE`` to the
       arbiter, one-cycle pulse
   * - ``expire_valid``, ``expire_session``, ``expire_code``
     - ``EXPIRE_TIME_WAIT``, ``EXPIRE_RTX_GIVE_UP`` or
       ``EXPIRE_KEEPALIVE_GIVE_UP`` to control, one-cycle pulse

At most one of ``rto_valid``, ``req_valid`` and ``expire_valid`` is high
in a cycle, and none is ever raised for a session whose last state write
was CLOSED. Once visits keep up with the tick (see Wheel slots), an
armed timer is never more than 2 us past its deadline, whatever other
writes reach its session. An SND.NXT write never arms the RTO of a
session while its TIME_WAIT timer runs, whether the transmit timer holds
TIME_WAIT or a segment in flight read TIME_WAIT from the session table,
so the TIME_WAIT deadline is kept. Once the TIME_WAIT expiry has acted
the timer is stopped, and an SND.NXT write before control's CLOSED write
arms the RTO. Nothing is sent for it. The CLOSED write stops the timer
again, and an expiry before it would read TIME_WAIT from the table and
start the timer in TIME_WAIT use instead, so no RTO expiry follows.

Tick and delays
~~~~~~~~~~~~~~~

``coa_timer_tick`` adds ``TICK_INCREMENT`` to a phase accumulator and
subtracts ``TICK_MODULUS`` in two parallel adders, so ``TIME_NOW``
advances by at most 1 per cycle and by exactly increment / modulus on
average. The increment, the modulus and their difference are registered
together, so the accumulator never mixes an old value with a new one.

A 17-bit comparator in the same stage checks the phase against the
modulus. Only a smaller ``TICK_MODULUS`` written while the engine runs
can leave the phase at or above it. Such a phase counts as one wrap,
which advances ``TIME_NOW`` by one and restarts the phase from zero, so
the next advance comes modulus / increment cycles later, rounded up, as
after a reset. A phase below the new modulus is carried, and the first
advance comes when it reaches the modulus, so it can follow the last
advance under the old values sooner than one period.

The unit also registers the configuration as the other units use it: a
delay of 0 is taken as 1 us, delays above 2^31 - 1 us are cut to that
value because deadlines are compared modulo 2^32, ``RTO_MIN`` and
``RTO_MAX`` of 0 are taken as 1, ``RTO_MIN`` is limited to ``RTO_MAX``,
``RTO_INITIAL`` is clamped between them and a ``KEEPALIVE_COUNT`` of 0
is taken as 1. Configuration changes take effect within 3 cycles.

It also prepares the deadlines of the arms that take a configured delay
(open, TIME_WAIT, delayed ACK and re-evaluation) one cycle ahead, with a
tick due at the same edge added as a carry, so a deadline counts from
the time that the arm sees. Its checker asserts that ``TIME_NOW`` moves
by at most 1 per cycle, that a phase at or above the modulus restarts
from zero with a tick, that two ticks under one setting are at least
modulus / increment cycles apart (rounded down), and that the delays as
used stay in range.

Wheel slots
~~~~~~~~~~~

``coa_timer_slots`` holds 32 slots, each a bitmap of both timers of every
session (ACK timers in the upper half). Any number of sources can set
bits in one cycle: the transmit timer arms of every session, the delayed
ACK arm of the segment and the timer that the expiry pipeline puts back.
In the cycle after ``TIME_NOW`` passes the last visited microsecond, the
unit copies the slot of the next microsecond and then hands out its set
bits one per cycle on ``visit_take`` and ``visit_index``, the transmit
timers first and each kind in session order. ``visit_hold`` (a finished
segment taking the pipeline) holds the visit for a cycle. Each visit
clears the bit in the slot, and an arm of the same bit in that cycle
wins.

A visit takes at most 2 x SESSIONS + 1 cycles, plus one cycle for each
segment handled meanwhile. At the reset tick there are 322 cycles per
microsecond, so every visit ends within its microsecond and a timer
fires at most 1 us after its deadline. With a faster tick the visits fall
behind ``TIME_NOW`` and catch up later. Timers then fire late, but none
is lost or fires early. The checker asserts that visits never run ahead
of ``TIME_NOW`` and take only set bits, lowest first.

Timer state
~~~~~~~~~~~

``coa_timer_state`` keeps, for each session, the open flag, the transmit
timer (use, 32-bit deadline), RTO, retry count, probe interval,
keepalive count, the refusal flag, and the ACK timer (armed flag,
deadline, target and full-size flag). It decodes the snooped writes,
applies the writes of the expiry pipeline and gives the pipeline a read
port (``read_session`` and ``read_*``, a 64-way mux in the large build).
Arming writes the deadline and sets the slot bit ``deadline mod 32`` in
the same cycle. When several sources write the transmit timer of one
session in one cycle, the first of these wins: open, CLOSED, TIME_WAIT,
an SND.NXT advance, a re-evaluation, the expiry pipeline. A segment with
``seg_fin`` restarts a TIME_WAIT timer for ``TIME_WAIT_TIME`` in the
cycle of ``seg_valid``, as a TIME_WAIT write does. Once the TIME_WAIT
expiry has acted the timer is stopped, and a FIN restarts nothing.

A state write other than CLOSED or TIME_WAIT to a session with its
transmit timer stopped, and a ``REFUSED_CREDIT`` result with the timer
stopped or in keepalive, arm a re-evaluation 1 us later. A write that
finds the timer running leaves it alone, so it never moves a deadline.
The refusal that finds a keepalive is the exception. It sets the timer,
so it drops a keepalive item in flight, and no keepalive is sent.

It also reports, as SESSIONS-bit vectors, the writes that set a timer in
this cycle and so drop a pipeline item of the session: ``closed_hit``
(open or CLOSED), ``tx_hit`` (also TIME_WAIT, a FIN restart, an SND.NXT
arm and the re-evaluations above) and ``ack_hit`` (also an immediate
ACK and a cancel). Its checker asserts that a closed session holds no timer and no
refusal flag, and that a report at or above the RCV.NXT of a delayed-ACK
segment in the same cycle leaves no ACK pending.

Expiry pipeline
~~~~~~~~~~~~~~~

``coa_timer_expiry`` takes each visited timer and each finished segment
through three stages: read the timer state and the session table, decide,
act. A finished segment takes the cycle and the visit waits. A timer
that is not due is put back in its slot. A due timer fires and is
re-armed by the same pipeline, so a slot with many due timers is handled
at one timer per cycle. The outputs are registered, so an expiry leaves
4 cycles after its visit.

An item is dropped only when its timer is set by another source while
the item is in flight (a ``*_hit`` above, or the action of a segment of
the session that writes the transmit timer). The dropped timer is put in
the slot of the next microsecond, where it is decided again. A write of
CLOSED or TIME_WAIT in the three cycles from the item's read (the cycle
after the visit) to its action therefore drops the item, and so does a
refusal that finds the timer in keepalive. Any other state write, and a
refusal that finds the timer in another use, in those three cycles does
not drop it. The item acts from the table as it read it, and the write
is then applied as if it came after the action: if the action leaves the
timer stopped (for a state write) or stopped or in keepalive (for a
refusal), the action arms a re-evaluation 1 us later instead. A state
write or refusal can therefore never postpone an expiry.

The transmit timer records the use it was armed for (RTO, probe,
keepalive, TIME_WAIT or re-evaluation). At expiry the pipeline chooses
the use from the session table by the precedence of the interface
specification. When it matches, the expiry acts:

.. list-table::
   :header-rows: 1

   * - Use
     - At expiry
   * - RTO
     - If ``st_wnd_zero`` is set and the state is not SYN_SENT, request a
       probe, double the RTO up to ``RTO_MAX`` and re-arm with it. The
       retry count stays, so a zero window is never given up, even at the
       retry limit. SYN_SENT ignores ``st_wnd_zero``, because SND.WND is 0
       from the open until the SYN-ACK. Otherwise, if the retry count
       equals ``RETRY_LIMIT`` or more, expire with
       ``EXPIRE_RTX_GIVE_UP``. Otherwise pulse ``rto_valid``, increment
       the retry count, double the RTO up to ``RTO_MAX`` and re-arm with
       the new RTO. ``RETRY_LIMIT`` go-backs therefore come before the
       give-up. Every RTO expiry drops the RTT sample.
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
session, a keepalive for ``KEEPALIVE_IDLE``, TIME_WAIT for
``TIME_WAIT_TIME``, and with no use the timer stops.

The refusal flag is cleared by a segment that finds the credit at or
above the effective MSS, unless a refusal of the session comes after the
segment's ``seg_valid``. The segment then starts or keeps a probe as if
the credit were low.

A segment is acted on in the twelfth cycle after ``seg_valid``, once its
RTT sample is taken. It clears the keepalive count. If SND.UNA advanced,
or nothing is outstanding any more, the RTO returns to the estimate and
the retry count to 0. Then:

- in TIME_WAIT, the segment leaves the timer, because a FIN has
  restarted it already at ``seg_valid``;
- with data outstanding, an SND.UNA advance restarts the RTO;
- with nothing outstanding in ESTABLISHED or CLOSE_WAIT and the credit
  below the effective MSS, a running probe is kept and otherwise started;
- otherwise a keepalive is restarted if keepalives are enabled, and the
  timer is stopped if not.

An SND.NXT write of the session between the table read for the segment
and its action is taken as data outstanding: the RTO is restarted with
the estimate if SND.UNA advanced, armed with the current RTO if it was
not running, and kept otherwise. A segment that found TIME_WAIT ignores
the write and leaves its timer alone. An SND.NXT write in the cycle of
the action arms with the RTO that the action writes, so an ACK that
empties the flight while an order ends leaves the RTO running for the
order.

The checker asserts one expiry per cycle with a known code, that an
expiry was due when it was decided, that an expiry into a zero window
outside SYN_SENT counts no retry, that a transmit timer in SYN_SENT
requests no ACK or probe, that only transmit items re-evaluate and only
ACK items clear the ACK timer, and that a segment that found TIME_WAIT
never writes the transmit timer. The wheel checker asserts that every armed
timer has a bit in the wheel or is being visited, that visits keep up at
the reset tick, that no armed timer is more than 2 us past its deadline
once they do, and that no TIME_WAIT expiry comes sooner than
``TIME_WAIT_TIME`` after a FIN received in TIME_WAIT.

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
cancels the timer and clears the full-size flag.

A report is compared one cycle after it arrives. A report in the same
cycle as a delayed-ACK segment of its session is compared with that
segment's ``seg_rcv_nxt``, so a frame that already carries the new
acknowledgment cancels the arm and the ACK is sent once. A report in the
cycle before a segment is compared with the target before it and
cancels first, and the segment then arms the timer afresh, with its own
deadline and full-size flag. An ACK expiry in flight takes a delayed-ACK
segment of the same cycle with it, because the ACK it requests is built
after the segment's RCV.NXT write.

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
       ``REQUEST_KEEPALIVE``
   * - ``rtx_req_*``
     - retransmit builder: ``REQUEST_SYN``, ``REQUEST_FIN``
   * - ``s_rtx_*``
     - retransmitted frames, started only at a frame boundary with no
       order waiting and no control frame ready, with ``s_rtx_tuser``
       passed to ``m_axis_tx_tuser``
   * - ``ack_sent_*``
     - one-cycle pulse in the cycle after the first beat of a control
       frame with the ACK flag is transferred, with its session and
       acknowledgment number
   * - ``reset_*``
     - clears every pending request of the session
   * - ``pending``
     - per session, a request is pending or its frame is being built
       or sent
   * - ``m_hdr_rd_*``
     - header template reads through the template store's arbiter port
   * - ``cfg_bg_cap``
     - background frame cap

The four request ports can all be valid in one cycle, for the same or
different sessions. Each request sets a pending bit of its session and
kind, so a request that is already pending merges with it. Requests are
served in three classes, highest first:

.. list-table::
   :header-rows: 1

   * - Class
     - Kinds, in the order one session's bits are served
   * - Reset
     - RST without ACK (parser, with sequence number), RST with ACK
   * - Open and close
     - SYN, FIN
   * - Acknowledgment
     - probe (``REQUEST_PROBE`` and ``REQUEST_KEEPALIVE`` from any
       source), ACK

A probe is an ACK segment at SND.NXT - 1 with RCV.NXT and the
advertised window, 54 bytes long like the other control frames. When a
session has both a probe and an ACK pending, one probe is sent and
clears both bits, because it carries the same acknowledgment. An ACK
that is picked alone never clears a probe, so a probe that arrives while
an ACK of its session is built or sent still goes out afterwards.

Within each class the sessions are served round-robin. The pointer of
a class moves to the session after the one last picked in that class.
A retransmitted frame waits while any control frame is ready, and every
background frame waits while ``order_wait`` is high. A SYN being sent is
cut at its next beat while ``order_checked`` is high, so a trigger that
is later refused never cuts it.

Receive parser
--------------

``coa_rx_parser`` contains the header checks (``coa_rx_header``), the
session lookup (``coa_rx_cam``, whose ``cam_wr_*`` port loads or
disables a session's key of remote IP, remote port and local port), the
segment rules (``coa_rx_segment``) and the receive FIFO (``coa_rx_fifo``). The
lookup compares the keys in the cycle of the segment's beat 11, and its
result is ready two cycles later. The segment rules read the session entry
5 cycles after the segment's last beat, and every effect of the segment
comes 11 cycles after that beat, in one cycle.

A key write for the matched session from the compare's cycle until the
cycle before the entry is read means that the connection which matched
has been closed, and perhaps opened again under new or equal ports. The
parser keeps the two key writes before the lookup result to compare with
it and watches the writes after it, and the segment rules drop a marked
segment as ``DROP_NO_SESSION``, with the session named in the drop report.

The parser needs the last beats of two frames at least 15 cycles apart.
The rule of the MAC receive port gives exactly that, because a frame of
at least 15 beats starts after the previous one has ended, so the closest
case is a frame of 16 beats or more followed at once by a 60-byte frame.
The segment rules hold SND.NXT, SEG.ACK, SND.UNA and RCV.NXT of one segment
in single registers from its start to its write-back 6 cycles later, and
they would be overwritten by starts less than 6 cycles apart. A frame
shorter than 15 beats is dropped for its length or its headers while the
15-cycle spacing of last beats holds, and the bound checker asserts that
spacing.

``coa_rx_segment`` contains ``coa_rx_segment_decide``, which takes the
entry and the segment fields at ``start``, forms the differences and
sequence tests in two more stages and decides the segment from those
registers. Its outputs are:

.. list-table::
   :header-rows: 1

   * - Port
     - Contract
   * - ``test_*``, ``flag_rst``, ``flag_fin``
     - the registered tests and segment fields, valid with ``test_valid``
       3 cycles after ``start``
   * - ``decide_*``
     - the decision, combinational from the ``test_*`` registers. It
       assumes the SND.NXT checks pass and asks for them with
       ``decide_check_syn`` (SEG.ACK = SND.NXT) or ``decide_check_ack``
       (SEG.ACK <= SND.NXT)
   * - ``snap_*``
     - the entry fields held from ``start`` until the next ``start``.
       ``snap_nxt`` and ``snap_fin_sent`` follow the ``nxt_wr_*`` writes of
       the held session
   * - ``live_nxt_hit``
     - a ``nxt_wr_*`` write to the held session in this cycle

``coa_rx_segment`` registers the decision, forms the right
edge, makes the SND.NXT checks with the write of that cycle forwarded and
writes every effect.

.. list-table::
   :header-rows: 1

   * - Port
     - Contract
   * - ``nxt_wr_*``
     - launch's SND.NXT writes (``valid``, ``session``, ``value``,
       ``fin``), the same port the session table takes
   * - ``rx_wr_*``
     - session table write. Each field enable is asserted only with
       ``rx_wr_valid``
   * - ``ev_*``
     - events to control
   * - ``req_*``
     - frame requests to the arbiter
   * - ``drop_*``
     - drop reports. ``drop_session_valid`` is set when a session matched
       and the reason is ``DROP_TCP_CHECKSUM`` or later
   * - ``seg_*``
     - the segment report below, in the cycle of the ``rx_wr_*`` write

You get ``seg_valid`` for every segment that passed the checks up to and
including the session lookup, also for one that is then dropped for its
sequence number, FIFO space or state, but not for one dropped as
``DROP_NO_SESSION``. The other fields are valid with it.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``seg_session``
     - the session
   * - ``seg_una_en``, ``seg_una``
     - SND.UNA advanced, and its new value
   * - ``seg_dup``
     - the segment counted as a duplicate ACK, also when the count stays
       at 3
   * - ``seg_dup_third``
     - the duplicate count went from 2 to 3 with this segment
   * - ``seg_ack_delay``
     - new in-order payload without FIN was accepted, and it wants a
       delayed ACK instead of a ``req_*`` ACK
   * - ``seg_ack_full``
     - with ``seg_ack_delay``, the new bytes were at least LOC_MSS
   * - ``seg_rcv_nxt``
     - RCV.NXT after the segment
   * - ``seg_delivered``
     - payload bytes written to the receive FIFO, zero when none
   * - ``seg_fin``
     - the segment carries FIN, has ACK and no SYN or RST, and its ACK is
       at most SND.NXT, whether or not the FIN is taken (the timer wheel
       restarts TIME_WAIT with it)

A FIN, an out-of-order or old segment, an ACK above SND.NXT, a challenge
ACK and a SYN-ACK still send a ``req_*`` ACK at once.

The parser takes the ``nxt_wr_*`` writes of the session it holds into its
SND.NXT and FIN_SENT, so every test against SND.NXT (acceptable ACK,
window update, data outstanding for a duplicate ACK, FIN acknowledged and
the SYN_SENT ACK check) sees every write up to the cycle before
``rx_wr_valid``. A write in the same cycle as ``rx_wr_valid`` counts as
later than the segment. This lets an ACK be taken for bytes whose frame
ended while the segment was in the parser.

``EVENT_FIN_ACKED`` is sent when FIN_SENT is set and SEG.ACK = SND.NXT. A
segment that acknowledges the engine's FIN and carries the peer's FIN sends
``EVENT_FIN_ACKED`` and then ``EVENT_FIN`` in the next cycle.

The receive FIFO counts a packet from its commit until the host takes its
last beat.

Control
-------

``coa_ctrl`` is the unit that the top instantiates, and it only wires
three modules together.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``coa_ctrl_regs``
     - AXI4-Lite, the address decode, and the forwarding of host accesses
       to the template store (``m_tpl_*``), the rings (``m_ring_*``), the
       session table, the counters and the command sequencer. It contains
       ``coa_ctrl_config`` (the configuration and open registers and the
       global read mux)
   * - ``coa_ctrl_cmd``
     - the open, close and abort sequence and the ``m_hdr_wr_*`` and
       ``init_*`` writes. It contains ``coa_ctrl_open`` (header words,
       constant sums and window clamps of an open) and ``coa_ctrl_state``
       (the table port owner, the connection state machine, the pending
       FINs, and the ``state_wr_*``, ``reset_*``, ``cam_wr_*`` and
       ``req_*`` writes)
   * - ``coa_ctrl_counters``
     - per-session counters, global drop counters, ``ERROR_STATUS``,
       ``SESSION_EVENTS``, ``SESSION_LAST_ERROR`` and ``irq``

Ports besides those of the other units' contracts:

.. list-table::
   :header-rows: 1

   * - Port
     - Contract
   * - ``cfg_tick_increment``, ``cfg_tick_modulus``, ``cfg_rto_min``,
       ``cfg_rto_max``, ``cfg_rto_initial``, ``cfg_retry_limit``,
       ``cfg_delack_time``, ``cfg_keepalive_idle``,
       ``cfg_keepalive_interval``, ``cfg_keepalive_count``,
       ``cfg_time_wait``
     - the timer registers straight from their flops, as written (the RTO
       registers already clamped). The timer wheel applies the rules "0
       taken as 1" and "``RTO_MAX`` below ``RTO_MIN`` wins"
   * - ``time_now``
     - read back as ``TIME_NOW``
   * - ``expire_valid``, ``expire_session``, ``expire_code``
     - timer expiries, at most one per session until control has applied
       it (one cycle later at the earliest)
   * - ``rto_valid``, ``rto_session``
     - counted in ``RTO_TIMEOUTS``, at most one per session until counted
   * - ``rtx_sent_*``, ``rtx_fast_*``
     - counted in ``SEGMENTS_RETRANSMITTED`` and ``FAST_RETRANSMITS``
   * - ``seg_valid``, ``seg_session``, ``seg_dup``, ``seg_delivered``
     - counted in ``SEGMENTS_RECEIVED``, ``DUP_ACKS`` and
       ``BYTES_DELIVERED``
   * - ``result_length``, ``result_order_forced``
     - with ``result_*``, counted in ``BYTES_COMMITTED``, and launch's
       ``m_result_order_forced``, which keeps a final ``ABORTED`` out of
       ``ORDERS_ABORTED``
   * - ``m_fin_req_*``
     - one FIN request at a time, held until ``m_fin_req_ready`` unless the
       session is reset. It then falls in the cycle of the ``reset_valid``
       pulse

The open's quiet test looks at the session's order slots, the
retransmit offer and the arbiter's ``bg_pending`` bit. It starts 7 cycles
after the check that finds the session CLOSED, because the ACK request of
a segment decided in the cycle of the CLOSED write reaches ``bg_pending``
7 cycles after that write, and a give-up's RST or a timer's request
sooner. The wait has no spare cycle, so a receive, timer or retransmit
request path made longer must lengthen it too. The top-level checker
asserts that no control frame of the session is pending at the open's
``init_valid`` and that no request of the session comes between it and
the next state write.

Inner modules
~~~~~~~~~~~~~

``coa_ctrl_config`` takes a write in the cycle that ``coa_ctrl_regs``
executes it. Its outputs come straight from the flops.

.. list-table::
   :header-rows: 1

   * - Port
     - Contract
   * - ``config_write``, ``global_offset``, ``write_data``
     - a full-word write of the global page register at ``global_offset``.
       A register changes only with such a write or with reset
   * - ``global_rdata``
     - the read value of the global page register at ``global_offset``,
       combinational. ``TIME_NOW`` is ``time_now`` and
       ``COMMAND_STATUS`` carries ``command_result`` and ``busy``
   * - ``cfg_*``, ``error_enable``, ``event_enable``, ``open_*``
     - the registers as written, with ``BG_CAP`` clamped to 64 to 1518,
       the RTO registers to 50 to 1,000,000 and bit 31 of
       ``KEEPALIVE_IDLE``, ``KEEPALIVE_INTERVAL`` and ``TIME_WAIT_TIME``
       cleared

``coa_ctrl_state`` owns the table read port and makes every state change
(see State changes). Its other ports are those of ``coa_ctrl_cmd`` with the
same names and timing. The command sequencer reaches it through these:

.. list-table::
   :header-rows: 1

   * - Port
     - Contract
   * - ``command_port_request``, ``take_command``
     - the sequencer asks for the table port for its check or its state
       write. ``take_command`` grants it in the same cycle when no parser
       event, timer expiry or finished FIN is waiting
   * - ``sequence_check``, ``sequence_state_write``
     - the sequencer is in its check or its state write step, one cycle
       after the grant. The check applies an abort or a close, the state
       write sets SYN_SENT and requests the SYN
   * - ``command``, ``command_session``
     - the command code and session that the sequencer holds
   * - ``open_cam_load``
     - enables the lookup key of ``command_session``. A change to CLOSED
       in the same cycle takes the key write instead, so the sequencer
       waits while ``session_closes`` is high
   * - ``state_now``, ``closing_now``, ``state_is_open``
     - state and closing flag of the session read in this cycle, with the
       state write of the previous cycle forwarded. ``state_is_open`` is
       ESTABLISHED or CLOSE_WAIT
   * - ``session_closes``
     - the session read in this cycle changes to CLOSED
   * - ``request_idle``
     - no SYN, FIN or RST request is on its way to ``req_*``

State changes
~~~~~~~~~~~~~

The table read port is given to one owner per cycle, in this order: a
parser event, a timer expiry, a finished FIN, the command sequencer, a
host status read. Timer expiries wait as one pending bit per session
(lowest session first), because the wheel can fire every session in
consecutive cycles. Finished FINs wait in a two-entry queue. If the owner
is picked in cycle n, the state is read in cycle n + 1 with the state
write of cycle n forwarded, ``state_wr_*``, ``reset_*`` and ``cam_wr_*``
come in cycle n + 2, and a SYN, FIN or RST request in cycle n + 3, so a
session reset always precedes its RST request by one cycle.

Close sets the closing flag with a state write and the session's pending
FIN bit. The lowest pending session is offered on ``m_fin_req_*``. Its
``fin_done`` moves ESTABLISHED to FIN_WAIT_1 and CLOSE_WAIT to LAST_ACK,
and ``REQUEST_FIN`` follows. A session that has become CLOSED in the
meantime ignores its ``fin_done``. Every change to CLOSED clears the
pending bit and the closing flag and disables the lookup key.

Counters
~~~~~~~~

The session counters sit in one ``coa_ram_1r1w`` of ``16 x 2^SESSION_WIDTH``
words of 32 bits, addressed ``{session, counter}`` with the counter
numbers of ``COUNT_*`` in ``coa_defs.vh`` (words 13 to 15 are not stored
and read zero). The large build maps it to ``fakeregfile_128x64`` macros,
the small one to flops. One operation enters per cycle:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - issue
     - pick the operation and read the RAM
   * - 1
     - RAM data out
   * - 2
     - take the newest of the three writes that the read could not see
       (write stage and the two writes before it), else the RAM data, and
       add the amount (none for a clear)
   * - write
     - write the RAM, also for a read, which writes back the pending
       count it took. A host read is answered here

Events reach the pipeline in two ways. Events that use the line or the
receive port wait in a small queue per source, because they come at
most once per frame. Events that can come in every cycle are added to
pending counts per session in flops, and a pending count is added to
its counter word later in one operation:

.. list-table::
   :header-rows: 1

   * - Counters
     - Held as
   * - ``ORDERS_COMMITTED``, ``BYTES_COMMITTED``
     - result queue, one entry per ``COMMITTED`` result
   * - ``SEGMENTS_RECEIVED``, ``DUP_ACKS``, ``BYTES_DELIVERED``
     - segment queue
   * - ``SEGMENTS_DROPPED``, ``SEGMENTS_RETRANSMITTED``,
       ``FAST_RETRANSMITS``
     - session drop, retransmitted segment and fast retransmit queues
   * - ``ORDERS_LAUNCHED``, ``ORDERS_ABORTED``, ``ORDERS_FORCED``,
       ``ORDERS_REFUSED``
     - an 11-bit pending count per session and counter, added to by one
       adder per counter at the result's session
   * - ``RTO_TIMEOUTS``
     - a pending RTO bit and a pending give-up bit per session

Each queue is a ``coa_fifo`` of 4 entries plus its output register, so
it holds 5 entries, and the queues are served in this order: results,
segments, session drops, retransmitted segments, fast retransmits. A
cycle that no queue and no host operation takes adds one pending count.
The pending counts are added session by session. The next session
visited is the lowest one above the current session that has a pending
count, wrapping to the lowest. A visit adds the session's pending counts
in counter order, one per cycle, and a count that rises again after its
turn waits for the next visit.

The loads below are the fastest that the ports and the line allow, in
operations per cycle. A frame on the line has at least 14 beats, and
received frames start at least 16 cycles apart.

.. list-table::
   :header-rows: 1

   * - Source
     - Operations per event
     - Fastest events
     - Load
   * - ``COMMITTED`` results, and retransmitted segments with their fast
       retransmit
     - 2
     - one line frame every 14 cycles, order or retransmission
     - 0.143
   * - ``seg_*`` with ``drop_*`` or a lone FIN's fast retransmit
     - 3, and 1 more
     - one received frame every 16 cycles
     - 0.250
   * - host read or clear
     - 1
     - one every 5 cycles, because the next request is accepted only
       after the answer (one every 8 cycles through ``coa_ctrl_regs``)
     - 0.200
   * - pending counts
     - 1 per session and counter with a count
     - what is left
     - at least 0.407

The queues are served ahead of the pending counts, so the queued load
of 0.393 never waits for them. Only a host operation holds back queue
entries, those that arrive after its list is frozen (see below), until
it issues.

Lone-FIN fast retransmits can come faster than one per received frame
for a while. A third duplicate ACK waits in the retransmit resolver
while it works through an RTO storm at 4 cycles per event, and the
waiting ones are then applied one every 4 cycles. A storm of every
session takes 256 cycles, in which at most 16 received frames arrive,
so a burst brings at most 16 fast retransmits in 64 cycles on top of the
one per received frame in the table. During the burst the queued load is
0.393 + 0.25 = 0.643, and 0.843 with host operations, so the queues still
drain.

A host operation holds back entries for one cycle per queued operation
that it waits for at its freeze, because each cycle of the frozen wait
serves one of them. From its issue to the next freeze the queues are
served in at least 18 of 19 cycles (3 to the answer, 1 before the next
request and its 15 renewals). In any window of L cycles the sources add
at most 0.643 L + 8 operations, where 8 allows one event more of each
source than its rate (2 for a line frame, 5 for a received frame with
its drop and a fast retransmit, 1 for a burst entry).
A hold of H cycles is therefore followed by one of at most 0.643 (H + 20)
+ 8 - 18 = 0.643 H + 2.86 cycles, and from an empty start no hold exceeds
2.86 / 0.357 = 8 cycles. The fast retransmit queue gains at most 3
entries in a hold, one every 4 cycles, and every other queue at most 1,
so no queue needs more than 4 of its 5 entries. The static bound of 55
cycles below still limits the wait of every host operation.

The other results carry no queue load, whatever their rate. One result
comes per cycle at most, and launch refuses up to 2 triggers in 3
cycles, so a pending count grows by at most one per cycle. A visit
takes at most 6 cycles that the pending counts can use (5 counts and one
cycle to find that a session has none left), so every pending count is
added within 64 visits, or 384 such cycles. With at least 0.407 of the
cycles left over, 47 operations more for the queues' backlog and the
first frame of each source, and 16 for a burst of lone-FIN fast
retransmits, that is at most (384 + 47 + 16) / 0.407 = 1,099 cycles. A
count therefore stays below 1,100, within its 11 bits (2,047).

An RTO bit is added within the same 1,099 cycles, so it must be clear
again before the session's next RTO expiry or give-up. The next deadline
is set at least ``RTO_MIN`` after the expiry acts. The expiry can leave
in the last cycle of its microsecond and a microsecond later than its
action, and the first advance after a tick change can come early (see
Timer wheel, Tick and delays), so two expiries are at least ``RTO_MIN`` -
3 full advances of ``TIME_NOW`` apart, each floor(``TICK_MODULUS /
TICK_INCREMENT``) cycles or more. At ``RTO_MIN`` 50 us that is 47 x 24 =
1,128 cycles at 24 cycles per microsecond, the limit of the interface
specification, and 47 x 322 = 15,134 cycles at the reset tick. At 23
cycles per microsecond it would be 1,081 cycles, below the bound. The
bound checker fails the run if a pending count would wrap, a push meets
a full queue, or an RTO or give-up meets its own session's pending bit.

A reset clears the pending counts, the RTO and give-up bits, the queues
and the counter pipeline, and leaves the counter RAM as it is. An
operation in the write stage in the first cycle of reset is still
written, and every event and host operation behind it is dropped. A
host operation is answered in the cycle of its write, so an answered
read or clear is always in the RAM. The global counters and the status
bits are flops with reset.

The unit testbench drives every source for 6,000 cycles at or above
these rates, with one result in every cycle (half of them refusals of
one session), two storms of every session's RTO and host reads back to
back with a clear after every seventh (``test_sustained_load_with_reads``).
No queue holds more than its output register and the slowest host
operation is answered 11 cycles after its request, on both builds. The
largest pending count is 274 in the large build and 24 in the small one.
``test_worst_bursts`` adds the launch's result queue emptied in 4
consecutive cycles. ``test_fast_retransmit_burst`` sends bursts of 16
fast retransmits 4 cycles apart under the same load with host reads back
to back, ``test_rto_at_tick_limit`` times out one session every 1,128
cycles, each time just after the visit has left it, and
``test_reset_during_refusal_storm`` resets the unit in a refusal storm
and checks every counter against the reset rule of the interface
specification.

The event inputs must be low in the first cycle after reset, when the
queues are not ready yet. Every source is reset in the same cycles and
drives its valid from a register, so it cannot report an event before the
second cycle. The bound checker asserts this, and the unit takes every
event after that.

A host read or clear of a session counter is placed in the pipeline after
the queued increments that were held when it was accepted, and ahead of
later ones. The list of queue entries to wait for is taken again in each
of the first 15 cycles of the wait, so a burst still arriving is cleared
with the counter. After that it is frozen. The operation itself takes the
counter's pending count, which a read adds and a clear drops, so it
never waits for the pending counts. It therefore waits at most
15 + 5 x (2 + 3 + 1 + 1 + 1) = 55 cycles, the renewals and every
operation of five full queues, however busy the sources are, and it is
answered at most 59 cycles after ``s_host_valid`` is raised, in both
builds. A result in the cycle that the count is taken stays pending for
later.

``ORDERS_ABORTED`` leaves out final ``ABORTED`` results of orders that had
a forced abort. Launch marks every result of such an order with
``result_order_forced``, so each final result is counted from its own
order alone and the counter is exact at every read, also when an older
order of the session ends aborted after the younger order's forced
abort.

The global drop counters, ``FIELD_DROPS`` and ``DECISION_DROPS`` are
flops that count in the cycle of their pulse. The error and event bits
are flops too. ``irq`` is registered two cycles after a status or enable
change, through the per-session enabled-event bits that
``EVENT_SESSIONS_LO`` and ``EVENT_SESSIONS_HI`` show.

Primitives
----------

``coa_ram_sp`` returns read data one cycle after a read and keeps it
through idle and write cycles. ``coa_ram_1r1w`` returns the old data when
a read and a write meet on one address. ``coa_fifo`` has registered
outputs, holds DEPTH + 1 words and keeps ``s_ready`` low in reset and in
the first cycle after it. Arrays of at most 4,096 bits are built from
flops, and larger ones from the ASAP7 fakeram and fakeregfile macros.
