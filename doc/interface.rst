Coari-TOE interface specification
=================================

The Coari-TOE sends exchange orders over up to 64 TCP sessions on one
10GBASE-R port. You trigger an order with a session and a template. The
engine starts the frame from the template 3 cycles later and takes the
order's late fields (price, size) while the frame streams. When you
commit, the frame is sent complete, and when you abort, it is cut with an
error flag. Everything seen at the ports and registers is specified here,
and the transaction-level model and the tests are written from it.

Clock, reset and builds
-----------------------

Every port is synchronous to ``clk`` (322.265625 MHz, 3103 ps). ``rst``
is synchronous and active high. There is one clock domain, so a reset
always resets the whole block.

Both builds come from one RTL and differ only in top-level parameters.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
     - Meaning
   * - ``SESSION_WIDTH``
     - 6 (64 sessions)
     - 2 (4 sessions)
     - session index width
   * - ``TEMPLATE_WIDTH``
     - 5 (32 templates)
     - 3 (8 templates)
     - templates per session
   * - ``RING_WIDTH``
     - 13 (8 KiB)
     - 12 (4 KiB)
     - log2 of the retransmit ring bytes per session

Conventions
-----------

Lane 0 of every 32-bit data bus (``tdata[7:0]``) is the first byte on
the wire. The same holds for late-field data and for template words. In
registers, MAC addresses, IP addresses and port numbers are numbers in
network order, with the first byte on the wire as the most significant
(10.0.0.1 is ``0x0A000001``). Sequence arithmetic is modulo 2^32, and
"a < b" for sequence numbers means ``(a - b)`` is negative as a 32-bit
signed value.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst``
     - in
     - 1
     - Clock and synchronous active-high reset.
   * - ``m_axis_tx_tdata``, ``tkeep``, ``tvalid``, ``tready``, ``tlast``,
       ``tuser``
     - out (tready in)
     - 32, 4, 1, 1, 1, 1
     - MAC transmit. One Ethernet frame per packet without FCS. Only the
       last beat may have ``tkeep`` other than ``1111``, and its lanes
       are contiguous from lane 0. ``tvalid`` never drops inside a frame
       except at reset. ``tuser`` is only ever set on the last beat and
       asks the MAC to poison the frame.
   * - ``s_axis_rx_tdata``, ``tkeep``, ``tvalid``, ``tready``, ``tlast``,
       ``tuser``
     - in (tready out)
     - 32, 4, 1, 1, 1, 1
     - MAC receive, FCS removed. ``tuser`` on the last beat marks a bad
       frame. As from a 10GBASE-R MAC, a frame has at least 15 beats
       (60 bytes, padding included) and the first beats of two frames are
       at least 16 cycles apart. Outside reset (see Reset), ``tready`` is
       always high.
   * - ``s_trig_valid``, ``s_trig_ready``
     - in, out
     - 1, 1
     - Trigger handshake. A transfer happens in a cycle where both are
       high (cycle 0 of the order).
   * - ``s_trig_session``, ``s_trig_template``
     - in
     - ``SESSION_WIDTH``, ``TEMPLATE_WIDTH``
     - Session and message template of the order. They address the
       descriptor memory in cycle 0, so these ports have an input delay
       budget of half a clock period.
   * - ``s_field_valid``, ``s_field_offset``, ``s_field_data``
     - in
     - 1, 9, 32
     - Late field of 4 bytes at frame byte offset ``s_field_offset``,
       with no ready.
   * - ``s_decision_commit``, ``s_decision_abort``
     - in
     - 1, 1
     - Decision strobes for the open order. Both high together count as
       an abort.
   * - ``m_result_valid``, ``m_result_code``, ``m_result_session``,
       ``m_result_seq``, ``m_result_length``
     - out
     - 1, 4, ``SESSION_WIDTH``, 32, 9
     - Order results, at most one per cycle, with no backpressure.
   * - ``m_axis_host_tdata``, ``tkeep``, ``tvalid``, ``tready``,
       ``tlast``, ``tdest``
     - out (tready in)
     - 32, 4, 1, 1, 1, ``SESSION_WIDTH``
     - Received payload. One packet per segment that delivers at least
       one byte, with ``tdest`` the session. Only the last beat may be
       partial.
   * - ``s_axil_*``
     - in/out
     - 21-bit address, 32-bit data
     - AXI4-Lite configuration port (AW, W, B, AR, R channels, no PROT).
   * - ``irq``
     - out
     - 1
     - Level interrupt (see Error status and interrupt).

Frame format
------------

Every frame is Ethernet II, IPv4 with a 20-byte header (version 4, IHL
5, TOS 0, ID 0, DF set, TTL 64, protocol 6) and TCP. RFC 6864 allows the
ID of 0 for atomic datagrams. Data segments have a 20-byte TCP header, so
the payload starts at frame byte 54, in beat 13 lane 2.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bytes
     - Content
   * - 0 to 2
     - 0 to 11
     - destination MAC, source MAC
   * - 3
     - 12 to 15
     - EtherType ``0800``, ``45``, TOS
   * - 4
     - 16 to 19
     - IPv4 total length, ID
   * - 5
     - 20 to 23
     - flags and fragment offset ``4000``, TTL, protocol
   * - 6
     - 24 to 27
     - IPv4 checksum, source IP bytes 0 and 1
   * - 7, 8
     - 28 to 35
     - rest of source IP, destination IP, source port
   * - 9
     - 36 to 39
     - destination port, sequence number bytes 0 and 1
   * - 10
     - 40 to 43
     - sequence number bytes 2 and 3, acknowledgment bytes 0 and 1
   * - 11
     - 44 to 47
     - acknowledgment bytes 2 and 3, data offset, flags
   * - 12
     - 48 to 51
     - window, TCP checksum
   * - 13
     - 52 to 55
     - urgent pointer (zero), payload bytes 0 and 1

Order frames carry flags ACK and PSH, the session's RCV.NXT as
acknowledgment and its advertised window. An order of L message bytes
is a frame of 54 + L bytes in ceil((54 + L) / 4) beats. A 64-byte order
is 30 beats.

The advertised window field is ``SYN_WND`` in the SYN and in every
segment of a connection whose peer did not send the window-scale option,
and ``RCV_WND`` otherwise (both are set at open, see Opening a session).

Opening a session
-----------------

To open a session, write the open registers (``OPEN_*``), then
``COMMAND`` with command 1. ``busy`` is set from the cycle in which the B
response of the ``COMMAND`` write is valid until the command is done, so
a read issued after that response returns busy or the new result, never
the previous one. While busy, a further ``COMMAND`` write is taken at
its handshake but held, with its B response, until the command before it
is done.

Open is refused if the session is not CLOSED. Otherwise it waits until
the session has no order in flight, no pending control frame and no
offered retransmitted frame (one cut with ``tuser`` by the old
connection's reset still counts until its last beat is transferred). It
tests for these from 7 cycles after the cycle in which it finds the
session CLOSED, because a control frame that the old connection
requested just before its CLOSED write (a give-up's RST, or the ACK of a
segment taken before the write) is pending only by then, and it is sent
with the old connection's fields before the open goes on. It then
initializes the session (SND.UNA = ISN, SND.NXT = ISN + 1, no credit,
RCV.NXT = 0, effective MSS = ``OPEN_MSS``), loads the receive lookup key
and the header template, enters SYN_SENT and requests the SYN.
``SYN_WND`` is ``min(window, 65535)`` and ``RCV_WND`` is
``min(window >> scale, 65535)``. The open registers are read during the
open, so they must not be written while busy.

Message templates and descriptors
---------------------------------

Each session has ``2^TEMPLATE_WIDTH`` message templates of 256 bytes.
Template word j holds message bytes 4j to 4j + 3, which become frame
bytes 54 + 4j onwards. Each template has a descriptor:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - length
     - message bytes, 1 to 256
   * - pad mode
     - 0 for in-order mode, 1 for pad mode
   * - pad offset
     - frame byte offset of the 16-bit pad word (pad mode only)
   * - template sum
     - ones'-complement sum of the message, computed by the engine
   * - valid
     - set by the engine when the sum is complete

When you write a descriptor, the engine reads the template in idle
cycles, adds the first ``length`` bytes as TCP checksum words (an odd last
byte is the high byte of a word with a zero low byte), stores the sum and
sets valid. A descriptor is never made valid when its length is 0 or
above 256, or, in pad mode, when its pad offset is odd or the pad word
is not inside the message. Any write to a word of the template clears
valid, and a write to a word of a template whose sum is being computed
also cancels that computation, so valid is set only after a sum that no
write interrupted. You must then write the descriptor again. A trigger
on a template that is not valid is refused.

Template bytes that a late field will overwrite, and the pad word, must
be zero in the template. The engine does not check this.

Writes while orders run
~~~~~~~~~~~~~~~~~~~~~~~

A host write to a template word or to a descriptor waits, with its write
response, while an order on that template is in flight (from its trigger
handshake until its last beat is transferred, or until its refusal), and
in the handshake cycle of a trigger on it. The write starts to wait 3
cycles after its AXI4-Lite write handshake. A trigger whose handshake
comes earlier can still be accepted, and the write then waits for that
order. Reads never wait.

From the first cycle in which the write waits until it lands, the
template counts as not valid, so every trigger on it with its handshake
in that span is refused with ``REFUSED_TEMPLATE``. The write then waits
only for the orders that were in flight when it began to wait, which are
at most the order on the line and one staged order. Repeated triggers
therefore cannot hold the write, or the configuration port behind it.

The write lands at most 3 cycles after the last beat of those orders is
transferred, or after their refusal. A template word write also needs a
cycle in which launch reads no message word, so while orders on other
templates stream it can wait for up to the message part of one of their
frames, until the header beats of the next. A descriptor write also
waits for a sum that is still running (see Where requests meet). A write
that meets no order lands within 3 cycles. Once it has landed, the
template behaves like any rewritten template. A word write has cleared
valid, and a descriptor write has started a new sum.

The order path
--------------

Acceptance
~~~~~~~~~~

``s_trig_ready`` is high when no order is open, the staging slot is free
and no trigger handshake was taken in the two cycles before. So it is
low in cycles 1 and 2 of every trigger, also of one decided in its
handshake cycle, and high in cycle 3 of a refused one. The engine holds
at most two orders, an active one on the wire and a staged one waiting
for the line, and at most one of them is open (undecided).

An order is open from its trigger handshake (cycle 0) until its decision
is taken. It is in flight from cycle 0 until its last beat is
transferred to the MAC, or until its refusal.

An accepted order frees the staging slot at the end of the cycle after
its last beat is transferred, or at the end of its decision cycle if that
is later. A refused order frees it at the end of cycle 2.

Launch check
~~~~~~~~~~~~

In cycle 2 the engine checks the order against the session state as
written up to the end of cycle 1. The first failing test, in this order,
gives the refusal code:

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Refused when
   * - 2
     - ``REFUSED_STATE``
     - the session is not ESTABLISHED or CLOSE_WAIT
   * - 3
     - ``REFUSED_CLOSING``
     - a close of the session has been requested
   * - 4
     - ``REFUSED_TEMPLATE``
     - the template's descriptor is not valid
   * - 5
     - ``REFUSED_MSS``
     - the length exceeds the effective MSS (the smaller of the
       session's configured MSS and the peer's)
   * - 6
     - ``REFUSED_CREDIT``
     - the length plus the in-flight length exceeds the credit

The right edge is
``RE = max(min(SND.UNA + SND.WND, (SND.UNA & ~3) + ring bytes), SND.NXT)``,
where SND.WND is the peer's last accepted window, scaled. RE follows the
peer in both directions but never falls below SND.NXT. The engine
recomputes RE and the credit ``RE - SND.NXT`` whenever SND.UNA, the peer
window or SND.NXT changes, with same-cycle changes combined, so the
credit is never negative and at most the ring size. The in-flight length
is the length of a committed order of the same session that has not yet
finished on the wire. It is cleared at the clock edge at which SND.NXT
takes it, and it no longer counts once the order has been force-aborted.
The order's sequence number is ``SND.NXT + in-flight length`` as seen by
the check.

A refused order sends no beat. Its result is caused in cycle 2 and is
issued in cycle 3, or later behind an older result caused in the same
cycle.

Timing on an idle line
~~~~~~~~~~~~~~~~~~~~~~

With the line idle and ``m_axis_tx_tready`` high, an accepted trigger in
cycle 0 gives its first valid beat in cycle 3, and beat k in cycle 3 + k.
Behind a frame already on the line, the staged order's first beat follows
that frame's last beat in the next cycle. No background frame starts
while an accepted order waits for the line. Back-to-back 64-byte orders
fill every cycle in which the MAC is ready, provided each decision comes
before the frame's last beat is loaded.

The order path has its own output register in front of the transmit
arbiter, and on an idle line beat k is loaded into it in cycle 2 + k. An
accepted order's first beat is loaded in cycle 2, also while a background
frame has the line. Behind another order frame it is loaded in the cycle
in which that frame's last beat is transferred, if that is later.

Late fields
~~~~~~~~~~~

A late field writes ``s_field_data`` at frame bytes B to B + 3, with
``B = s_field_offset`` and ``s_field_data[7:0]`` at byte B. It applies to
the open order. A field in the trigger handshake cycle applies to the new
order. Up to 8 fields with different offsets are held per order, and a
field at an offset already held replaces the earlier one.

Let k = floor(B / 4), the beat that holds byte B, and let h be the
highest beat index of the order that has been loaded into the order
path's output register so far (h = -1 before its first beat). A field
presented in cycle c is checked in this order:

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Forced abort when
   * - 9
     - ``FORCED_RANGE``
     - B < 54 or B + 4 > 54 + length
   * - 11
     - ``FORCED_PAD``
     - pad mode and B + 4 > pad offset
   * - 8
     - ``FORCED_DEADLINE``
     - in cycle c, h >= k - 4, or in in-order mode h >= 8
   * - 10
     - ``FORCED_OVERLAP``
     - the field overlaps a held field at a different offset
   * - 12
     - ``FORCED_COUNT``
     - the field would be the ninth held offset

On an idle line h = c - 3, so a field is accepted up to cycle
floor(B / 4) - 2, and in in-order mode up to the earlier of that and
cycle 10. MAC backpressure or a busy line only moves a deadline later. A
field of an order that is still staged is never late.

In in-order mode the TCP checksum in beat 12 includes every accepted
field. In pad mode it does not, and the engine writes the ones'-complement
negation of the fields' sum (bitwise NOT of the folded 16-bit sum) into
the pad word. When the fields' sum is a ones'-complement zero, the pad
word can be either ``0x0000`` or ``0xFFFF``, which both leave the checksum
valid. A field at an even offset adds ``data[7:0]:data[15:8]`` and
``data[23:16]:data[31:24]`` as checksum words, and a field at an odd
offset adds the same words byte-swapped.

Decisions and aborts
~~~~~~~~~~~~~~~~~~~~

Every accepted order takes exactly one decision, and a refused one takes
none. A decision in the trigger handshake cycle applies to the new order.
A late field and a decision in one cycle are both applied, the field
first. Fields and decisions given to an order in cycles 0 to 2 are
discarded without a count if the order is refused. A field or decision
with no open order is dropped and counted (``FIELD_DROPS``,
``DECISION_DROPS``).

A commit is in time if it is presented no later than the cycle in which
the order's last beat is loaded into the output register. An abort,
strategy or forced, ends the frame at the next beat loaded into the
output register (on an idle line, the beat valid in the cycle after the
abort strobe), which then carries ``tlast`` and ``tuser``. A beat already
held in the output register, by MAC backpressure or while another frame
has the line, is not changed. An order aborted before its first beat is
loaded is sent as its first beat alone, with ``tlast`` and ``tuser``. An
abort presented in the cycle in which the last beat is loaded sets
``tuser`` on that last beat.

The other forced aborts are these:

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 13
     - ``FORCED_UNDECIDED``
     - the last beat is loaded with no decision taken
   * - 14
     - ``FORCED_RESET``
     - a session reset (RST accepted, host abort or give-up) while the
       order is in flight and its last beat is not yet loaded

A forced abort is reported at once and the order stays open until your
decision, which is then consumed whatever it says. Fields for an order
that has been force-aborted are ignored without a count.

A session reset takes effect in one cycle, the reset's cycle, which is 13
cycles after the last beat of an accepted RST (for a host abort see Where
requests meet). A session reset reaches every in-flight order of that
session whose check is in the reset's cycle or earlier as
``FORCED_RESET``, unless the order's last beat was loaded into the output
register before the reset's cycle. Such a beat can no longer change, so
the order completes as it was decided (``COMMITTED`` and SND.NXT
advanced, or ``ABORTED`` with ``tuser``), and the RST that follows takes
the advanced SND.NXT. A trigger whose check comes after the reset's cycle
is refused with ``REFUSED_STATE``.

SND.NXT and the ring
~~~~~~~~~~~~~~~~~~~~

SND.NXT advances by the length when the last beat of a committed frame
without ``tuser`` is transferred, never at the commit strobe. An aborted
frame never advances SND.NXT. The message bytes are written into the
session's ring at ``sequence mod ring bytes`` as they stream, so an
aborted frame can leave bytes beyond SND.NXT that the next order
overwrites. The ring can be read through the ring window (see Register
map).

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - When
   * - 0
     - ``COMMITTED``
     - two cycles after the transfer of the last beat, or in the cycle
       after the decision if that is later, for a committed order with no
       forced abort
   * - 1
     - ``ABORTED``
     - two cycles after the transfer of the last beat, or in the cycle
       after the decision if that is later, for every other accepted order
   * - 2 to 6
     - refusals
     - in cycle 3
   * - 8 to 14
     - forced aborts
     - in the cycle after the cause, except that a field fault in cycle 0
       or 1 is reported in cycle 3, after the check, because a refusal
       discards it

Every trigger handshake yields exactly one final result (a refusal,
``COMMITTED`` or ``ABORTED``), and a forced abort yields one more. Each
result carries the session, the order's sequence number and its length
(for a refusal, the sequence number the order would have had, and the
descriptor's length field even if the descriptor is not valid). Results
pass through a four-entry queue that issues one per cycle, in the order
of their causes. Results caused in the same cycle are issued older order
first, and for one order the forced abort before its final result. The
queue cannot overflow, because each order makes at most two results and
a new trigger cannot be taken until the previous order is decided.

Control frames and the transmit arbiter
---------------------------------------

A staged order always goes next. Otherwise the arbiter takes control
frames before retransmitted data. Control frames are built one at a
time, and the next one is picked as soon as the builder is free, which is
from the cycle in which the first beat of its previous frame is offered.
The pick takes the highest class with a request pending (RST, then SYN
and FIN, then ACK, probe and keepalive), round-robin across sessions
within the class, and clears the session's request that it serves.
Requests of one class and session made before the pick give one frame,
and a request made in the cycle of the pick or later gives another. A
frame picked while the builder was free is sent before a frame of a
higher class requested later. A background frame is started only when it
is complete, at a frame boundary (a cycle in which a last beat is
transferred or the line is idle), and only in a cycle in which no order
waits. Its first beat is offered in the next cycle.

A trigger waits in these cycles, counted from its handshake in cycle 0:

.. list-table::
   :header-rows: 1

   * - Trigger
     - Waits in
   * - accepted
     - cycle 0 up to and including the cycle in which its first beat is
       transferred
   * - refused
     - cycles 0, 1 and 2
   * - handshake in cycle 3 of a refused trigger
     - as above, but not in its own handshake cycle

The exception in the last row gives background frames one start after
every refusal. When the strategy retries a refused trigger at once, a
ready background frame is chosen at an idle boundary in cycle 3 of the
refused trigger and offers its first beat in cycle 4. The new trigger
then waits behind that one frame, so its first beat comes at most the
frame's length plus 1 cycle after its handshake, within the bound of one
capped frame plus 3 cycles. With no background frame ready it starts in
cycle 3 as on an idle line.

A SYN on the line is cut with ``tuser`` at the next beat when an order
that passed its check waits (from cycle 3 of its trigger), and the SYN is
requested again. A refused trigger never cuts a SYN.

.. list-table::
   :header-rows: 1

   * - Frame
     - Flags
     - Sequence
     - Acknowledgment
   * - SYN
     - SYN
     - ISN (SND.UNA in SYN_SENT)
     - 0
   * - ACK, challenge ACK
     - ACK
     - SND.NXT
     - RCV.NXT
   * - FIN
     - FIN, ACK
     - SND.NXT - 1
     - RCV.NXT
   * - RST (host abort)
     - RST, ACK
     - SND.NXT
     - RCV.NXT
   * - RST (reply in SYN_SENT)
     - RST
     - SEG.ACK of the segment answered
     - 0
   * - probe, keepalive
     - ACK
     - SND.NXT - 1
     - RCV.NXT

Sequence, acknowledgment and window are read when the frame starts, with
an SND.NXT write in the same cycle forwarded. Control frames are 54
bytes. The SYN has a 28-byte TCP header with the options MSS (the
session's configured MSS), NOP and window scale (the session's receive
scale) in that order, and is 62 bytes. The background frame cap
(``BG_CAP``) counts the FCS, so a cap of L bytes allows L - 58 payload
bytes in a retransmitted segment.

The receive path
----------------

A frame is processed at its last beat, and nothing in it takes effect
before then. The session is looked up with the lookup keys as they stand
in the cycle in which the frame's beat 11 is transferred, so a key
written in that cycle or later is not seen. The segment then takes the
session's state as written up to 4 cycles after its last beat. A segment
whose session enters CLOSED between these two points, from the cycle of
beat 11 up to 4 cycles after the last beat, is dropped as
``DROP_NO_SESSION``, also when the session has been opened again by then.

A frame is dropped, and counted by reason, unless all of these hold:

- ``tuser`` is clear.
- The destination MAC is ``LOCAL_MAC``.
- The EtherType is ``0800``.
- The IPv4 header has version 4 and IHL 5, MF clear and fragment offset
  zero, and protocol 6.
- The IPv4 checksum is valid.
- The destination IP is ``LOCAL_IP``.
- The total length is from 40 to 1500 and fits the frame (Ethernet
  padding after it is ignored), and the TCP data offset is from 5 to the
  total length less 20.
- The TCP checksum is valid.
- A session matches the remote IP, remote port and local port, with its
  lookup key enabled (open enables it, and an RST or abort disables it),
  and the session is not CLOSED.

If more than one enabled session has the same key, a segment is taken by
the lowest-numbered of them, and is dropped if that session is CLOSED.
Drops are counted by the first failing check in the order of this list.
A segment that passes them can still be dropped for its sequence number,
for FIFO space or for the session's state. The reasons are numbered as
follows.

.. list-table::
   :header-rows: 1

   * - r
     - Name
     - Dropped for
   * - 1
     - ``DROP_MAC_ERROR``
     - MAC error flag (``tuser``)
   * - 2
     - ``DROP_DEST_MAC``
     - destination MAC
   * - 3
     - ``DROP_ETHERTYPE``
     - EtherType
   * - 4
     - ``DROP_IP_HEADER``
     - IPv4 version, IHL, fragment or protocol
   * - 5
     - ``DROP_DEST_IP``
     - destination IP
   * - 6
     - ``DROP_IP_CHECKSUM``
     - IPv4 checksum
   * - 7
     - ``DROP_LENGTH``
     - IPv4 or TCP length
   * - 8
     - ``DROP_TCP_CHECKSUM``
     - TCP checksum
   * - 9
     - ``DROP_NO_SESSION``
     - no enabled session matches, or it is CLOSED
   * - 10
     - ``DROP_SEQUENCE``
     - outside SYN_SENT, an RST outside the receive window, an ACK above
       SND.NXT, or payload or FIN that is out of order or old (an ACK
       below SND.UNA is ignored and drops nothing)
   * - 11
     - ``DROP_FIFO_FULL``
     - receive FIFO space (payload only, the ACK is still processed)
   * - 12
     - ``DROP_STATE``
     - in SYN_SENT, every segment dropped after the session lookup, and
       in other states a SYN, a segment without ACK, an RST in the
       receive window that draws a challenge ACK, and payload or FIN in
       CLOSE_WAIT, CLOSING, LAST_ACK or TIME_WAIT

In SYN_SENT:

- A segment with ACK set and SEG.ACK other than ISN + 1 is answered, if
  it has no RST, with an RST whose sequence number is SEG.ACK, and is
  dropped. The session stays in SYN_SENT.
- An RST is accepted (the session closes) only if its ACK is ISN + 1.
- A SYN with an acceptable ACK sets RCV.NXT = SEG.SEQ + 1, SND.UNA =
  SEG.ACK, the peer window (never scaled in a SYN), WL1 = SEG.SEQ, WL2 =
  SEG.ACK and the peer's MSS (536 if absent) and window scale (0 and no
  scaling in either direction if absent, at most 14). The session becomes
  ESTABLISHED and an ACK is sent. Payload and FIN on a SYN-ACK are
  ignored.
- Anything else is dropped.

In every other state except CLOSED:

- An RST with SEG.SEQ = RCV.NXT closes the session. One elsewhere in the
  receive window (from RCV.NXT up to the advertised window in bytes, that
  is ``RCV_WND << scale`` when scaling was agreed and ``SYN_WND``
  otherwise) draws a challenge ACK. Others are dropped.
- A SYN draws a challenge ACK and is dropped.
- A segment without ACK is dropped.
- An ACK with SND.UNA < SEG.ACK <= SND.NXT advances SND.UNA and clears the
  duplicate count. One above SND.NXT draws an ACK and the segment is
  dropped. SND.NXT is taken as it stands when the segment takes effect,
  so an ACK of a frame that ended while the segment was being parsed is
  accepted. The window is taken when SND.UNA <= SEG.ACK <= SND.NXT and
  either WL1 < SEG.SEQ, or WL1 = SEG.SEQ and WL2 <= SEG.ACK.
- A segment with no payload, no SYN or FIN, SEG.ACK = SND.UNA, the same
  window and data outstanding counts as a duplicate ACK (saturating at 3).
- In ESTABLISHED, FIN_WAIT_1 and FIN_WAIT_2, a segment whose first new
  byte is at RCV.NXT (SEG.SEQ <= RCV.NXT < SEG.SEQ + payload length, or
  a FIN with SEG.SEQ = RCV.NXT) delivers its bytes from RCV.NXT onwards,
  advances RCV.NXT and draws an ACK. Without a FIN that ACK is delayed
  (see Delayed ACK). A FIN that then sits at RCV.NXT is taken,
  advances RCV.NXT by one and moves the connection on (ESTABLISHED to
  CLOSE_WAIT).
- A segment whose new bytes (after the front trim) would not fit in the
  receive FIFO loses its payload and FIN, which are not acknowledged, but
  its ACK, window and RST are still processed.
- A segment with payload or FIN that is out of order or old is dropped
  and answered with an immediate ACK. Its ACK and window are still
  processed.
- Payload or FIN in CLOSE_WAIT, CLOSING, LAST_ACK or TIME_WAIT is not
  delivered and draws an ACK. A FIN in TIME_WAIT also restarts the
  TIME_WAIT time (see Closing a session).

The receive FIFO holds 4 KiB of payload shared by all sessions, counted
in 4-byte words per packet, and at most 32 packets. A packet is held from
the end of its segment until the host takes its last beat. A segment whose
new bytes would need a 33rd packet is treated like one whose bytes do not
fit. Packets leave on ``m_axis_host`` in arrival order.

Retransmission
--------------

Every committed byte stays in the session's ring until the peer
acknowledges it. The engine resends from the ring when the retransmission
timer expires (go-back) or when the third duplicate ACK arrives (fast
retransmit). Retransmitted bytes are always the bytes first committed at
those sequence numbers.

A retransmitted data segment carries flags ACK and PSH, the session's
RCV.NXT and advertised window as read when the segment is planned (which
can be while the segment before it is still sent), and at most
``min(effective MSS, BG_CAP - 58)`` payload bytes. It is built
complete, checksums included, before it is offered to the line, so it
never delays an order by more than the rest of one frame.

The engine plans and builds the next segment while the current one is
sent, so resent segments keep the line busy. A go-back of one session on
an otherwise idle line offers every segment after the first before the
MAC is ready again after the segment ahead of it, at every ``BG_CAP`` and
effective MSS, provided the MAC pauses at least 6 cycles after each frame
(preamble, FCS and inter-frame gap, as a 10GBASE-R MAC at 32 bits does).
No ``tready`` cycle between two of its frames then passes with
``tvalid`` low. When the go-backs of several sessions take turns, a few
such cycles can pass after the short last segment of one session, because
the full segment that follows takes longer to build than the short one
takes to send.

A retransmitted frame is offered from the cycle its first beat waits for
the line, which can be before the arbiter takes it, for example while an
order or a control frame has the line. Its first beat is valid in the
cycle after the offer on a free line, and otherwise in the cycle after
the last beat of the frame ahead is transferred, unless an order waits or
a control frame is ready then. When the session of an offered frame is
reset (RST accepted, host abort or give-up) or enters CLOSED, the frame
is ended like an aborted order. The next beat loaded into the output
register carries ``tlast`` and ``tuser``, so the MAC poisons the frame.
The beat already held in the output register, by MAC backpressure or by
another frame on the line, is not changed, so the poisoned frame has at
least two beats. A frame whose last beat was loaded before the
reset's cycle is sent whole. A frame of the session that is not yet
offered is never sent. A poisoned frame still counts in
``SEGMENTS_RETRANSMITTED``.

Go-back
~~~~~~~

When the retransmission timer of a session expires and the retry limit is
not reached, the engine records ``E = SND.NXT`` and resends the bytes of
``[SND.UNA, E)`` in segments, starting at SND.UNA. The resend point is
read as ``max(resend point, SND.UNA)``, so an ACK that arrives during the
go-back skips what it covers. Once the FIN has been sent, data ends at
SND.NXT - 1, and the FIN is sent again (``FIN``, ``ACK`` at SND.NXT - 1)
after the data before it. If only the FIN is outstanding, only the FIN is
sent. In SYN_SENT only the SYN is sent again. A second expiry during a
go-back starts it again from SND.UNA, whatever the go-back is doing when
the expiry is taken. A segment that is already being read from the ring,
or built and waiting for the line, is still sent, but the go-back
continues from SND.UNA and not from the end of that segment, and a
go-back that had just found its data all resent runs again. The FIN is
requested when the last data segment before it starts on the line, so it
never overtakes that segment. When the peer's window ends the go-back
before the FIN, the FIN is not sent, and the next expiry tries again.

Go-back and fast-retransmit segments are bounded by the peer's window as
read when each segment is planned. Data ends at
``min(E, SND.UNA + SND.WND)``, with SND.UNA and SND.WND (the peer's last
accepted window) taken from the same read as RCV.NXT. A window that
shrinks after that read does not stop the segment, which can then end past
the new right edge, because RFC 9293 (section 3.8.6, Managing the Window)
lets a sender retransmit old data beyond ``SND.UNA + SND.WND`` after the
window shrinks. A segment can wait behind orders for any time once built,
so the overrun is not bounded in time, but it never passes the right edge
of any window the peer accepted, and the next segment is planned with the
new window. When the window of a synchronized session (any state but
SYN_SENT) leaves nothing to send because it is zero, the expiry sends a
probe instead of data and the retry count does not increase, so a peer
that holds its window at zero is never reset.

An ACK that covers a segment while it is being read from the ring
discards that segment, and the go-back continues at the new SND.UNA,
because the freed ring words can already hold a newer order. A segment
that was completely built is sent even if an ACK covers it in the
meantime.

Fast retransmit
~~~~~~~~~~~~~~~

When a duplicate ACK brings the duplicate count to 3 and the session is
not in recovery, the engine resends one segment starting at SND.UNA (the
FIN, if only the FIN is outstanding), records the recovery point SND.NXT
and enters recovery. An ACK with SND.UNA at or above the recovery point
ends recovery. No further fast retransmit is taken in recovery. A fast
retransmit during a go-back only enters recovery, because the go-back
already resends SND.UNA, and it is not counted in ``FAST_RETRANSMITS``.
When only the FIN is outstanding and the peer's window is zero, a third
duplicate ACK still resends the FIN and counts it, while a retransmission
timer expiry sends a probe and the FIN waits for the window to open.
Open and entering CLOSED end recovery.

Timers
------

Time is kept in microseconds. A phase accumulator adds ``TICK_INCREMENT``
every cycle and, when it reaches ``TICK_MODULUS``, subtracts the modulus
and advances the microsecond counter ``TIME_NOW`` by one. The reset values
64 and 20625 give exactly 1 us on average at 322.265625 MHz. Every timer
expires at the first wheel visit at or after its deadline, which is at
most 2 us late while there are at least 160 cycles in a microsecond. A
visit of a slot always completes, so with fewer cycles per microsecond
(``TICK_MODULUS / TICK_INCREMENT`` below 160, as sped-up tests use)
timers can expire later, but none is lost. Every deadline is at least one
microsecond after the time it is set.

``TICK_INCREMENT`` and ``TICK_MODULUS`` can be written while the engine
runs, and the new rate applies from 2 cycles after the B response. The
phase is carried into the new rate. A phase that is at or above a
smaller modulus just written counts as one wrap. ``TIME_NOW`` advances by
one, and the phase restarts from zero without that cycle's increment.
Otherwise the first advance under the new values comes when the carried
phase reaches the new modulus, which can be sooner than a full period
after the last advance. For
example, an increment changed from 20000 to 64 just after an advance,
with a modulus of 20625, leaves a phase near 20000, and the next advance
comes about 10 cycles later. From the first advance under the new values
on, advances are at least ``TICK_MODULUS / TICK_INCREMENT`` cycles apart,
rounded down.

An armed timer expires at most 2 us after its deadline (with at least
160 cycles in a microsecond) whatever else happens to the session. Only arming the timer again, restarting it or
stopping it moves its deadline, and each of these is listed below as an
event that sets the timer. A state write, a refusal for credit, a
duplicate ACK or a window update that leaves the timer running never
postpones its expiry, however often it arrives. A timer that is armed
again, restarted or stopped between its visit and its expiry does not
expire in that visit and follows its new deadline.

An expiry of the transmit timer reads the session in one cycle and acts
two cycles later, and the request or give-up that it causes leaves in
the cycle after its action. A write in the 3 cycles from the read to the
action is not seen by the decision. A write of CLOSED or TIME_WAIT in
those cycles stops or restarts the timer, so the expiry is cancelled. A
refusal for credit that finds the timer in keepalive use chooses the use
again (see below), so a keepalive expiry that has not acted is cancelled
and the probe follows instead. Any other state write in those cycles,
and a refusal that finds the timer in another use, is applied after the
expiry, so it can neither cancel nor postpone it.

Each session has a transmit timer and an ACK timer. The transmit timer is
used, in this order of precedence, for:

.. list-table::
   :header-rows: 1

   * - Use
     - Runs while
     - At expiry
   * - TIME_WAIT
     - the session is in TIME_WAIT, from the moment it enters it
     - the session becomes CLOSED without sending anything
   * - Retransmission (RTO)
     - SND.UNA differs from SND.NXT (data, SYN or FIN outstanding)
     - go-back as above, the RTO doubles (up to ``RTO_MAX``), and the
       retry count is incremented; at a retry count of ``RETRY_LIMIT``
       the session gives up instead
   * - Zero-window probe
     - ESTABLISHED or CLOSE_WAIT, nothing outstanding, and either the
       credit is below the effective MSS or a trigger of the session was
       refused with ``REFUSED_CREDIT`` since the credit last reached the
       effective MSS
     - a probe is sent and the interval doubles, up to ``RTO_MAX``,
       without limit of count
   * - Keepalive
     - ``KEEPALIVE_IDLE`` is not zero, ESTABLISHED or CLOSE_WAIT, nothing
       outstanding, no probe due
     - a keepalive is sent, first after ``KEEPALIVE_IDLE`` without a
       received segment and then every ``KEEPALIVE_INTERVAL``; after
       ``KEEPALIVE_COUNT`` keepalives with no segment received, the
       session gives up

A probe and a keepalive are the same frame: ``ACK`` with sequence number
SND.NXT - 1, no data, and the session's RCV.NXT and window. The peer
answers it with an ACK carrying its window. A received segment of the
session (one that passes the checks up to the session lookup) restarts
the keepalive idle time and clears the keepalive count. The session gives
up one ``KEEPALIVE_INTERVAL`` after its ``KEEPALIVE_COUNT``-th keepalive
if no segment was received since the first one.

The use of the transmit timer is chosen again after every event that can
change it, from the session state as written by that event: an SND.NXT
write, an ACK, a window update, a state write (ESTABLISHED and CLOSE_WAIT
included) and a refusal for credit. An SND.NXT write and an ACK of the
same session in one cycle are combined, so an ACK that empties the flight
while an order ends leaves the RTO running for the new order. The probe
and keepalive timers are set as follows. A received segment that finds the
probe condition with no probe running arms the probe at now plus the
current RTO, which is the first probe interval. A received segment that
finds keepalive the use arms it at now plus ``KEEPALIVE_IDLE``, also when
a keepalive is already running. A refusal for credit while the timer is
stopped or in keepalive use, or a state write while it is stopped, chooses
the use again at the next visit of the session and arms the new use at
that time plus its interval (the current RTO for a probe,
``KEEPALIVE_IDLE`` for a keepalive). A probe expiry arms the next probe
at now plus the doubled interval, and a keepalive expiry the next
keepalive at now plus ``KEEPALIVE_INTERVAL``. The probe interval doubles
with the RTO backoff and returns to the RTO when the probe condition ends. A
retransmission-timer expiry that finds the peer's window zero in any
state but SYN_SENT sends a probe, doubles the RTO (up to ``RTO_MAX``) and
takes precedence over the retry limit. In SYN_SENT no window has been
received yet, so every expiry resends the SYN and counts toward the retry
limit, and no ACK or probe is sent. A refusal for credit marks the probe
due until a segment of the session finds the credit at or above the
effective MSS. A use chosen again after a state write or a refusal can
start its timer up to 1 us late. Every timer delay is at least 1 us.

FIN_WAIT_2 has no timer. A session whose peer never sends its FIN stays
in FIN_WAIT_2 until you end it with a host abort (command 3), which
sends an RST and closes the session.

Retransmission timeout
~~~~~~~~~~~~~~~~~~~~~~

The RTO follows RFC 6298 with a clock granularity of 1 us. It starts at
``RTO_INITIAL``. The first RTT sample R sets SRTT = R and RTTVAR = R / 2,
and later ones update RTTVAR += (abs(SRTT - R) - RTTVAR) / 4 and SRTT +=
(R - SRTT) / 8. Then RTO = SRTT + max(1, 4 RTTVAR), clamped to
``RTO_MIN`` and ``RTO_MAX``. Every division is an arithmetic shift right
(floor). R saturates at 2^20 - 1 us, SRTT and RTTVAR are kept to 1/8 and
1/4 us in 24 and 23 bits, and the doubled RTO saturates at ``RTO_MAX``.
At most one sample is timed at a time, starting when a data segment, SYN
or FIN advances SND.NXT and ending when an ACK covers its last sequence
number, so a sample also contains the time the frame waited for the line.
Karn's rule applies: a sample is dropped when any retransmission of the
session happens while it is timed, and at every expiry of its
retransmission timer.

The RTO is armed when SND.NXT advances with nothing outstanding, and
restarted (deadline now + RTO, backoff cleared, retry count zero) by
every ACK that advances SND.UNA while data stays outstanding. An ACK that
leaves nothing outstanding stops it and also clears the backoff and the
retry count. At expiry the backoff doubles the
RTO for the next expiry, up to ``RTO_MAX``. Giving up sends an RST (with
ACK, at SND.NXT), closes the session and reports a retransmission give-up
(see Error status).

Delayed ACK
~~~~~~~~~~~

A segment that delivers new in-order payload without a FIN arms the ACK
timer for ``DELACK_TIME`` microseconds instead of sending an ACK at once.
A segment that arrives while an ACK is already pending raises the value
to acknowledge but keeps the deadline, so the delay counts from the first
unacknowledged segment.
The ACK is sent at once instead when ``DELACK_TIME`` is zero, or when this
is the second segment of at least the session's MSS (``OPEN_MSS``) since
the last ACK sent. Every frame that carries an acknowledgment at or above
the RCV.NXT to be acknowledged cancels the pending ACK: an order, a
retransmitted segment, an ACK, a probe, a keepalive, a FIN or an RST with
ACK. A cancel also clears the count of full-size segments. A frame that
carries a lower acknowledgment cancels nothing. An ACK already requested
from the arbiter is sent even when another frame carries the
acknowledgment first. Segments that are out of order, old, or carry a
FIN, and challenge ACKs, are answered at once as described in The
receive path.

A control frame or a retransmitted segment leaves when its first beat is
transferred, and an order when its last beat is transferred without
``tuser``, so an aborted order cancels nothing. A frame that leaves 10
cycles after the last beat of a segment leaves in the same cycle as that
segment for this purpose. A frame that leaves in the same cycle as the
segment that arms or raises the pending ACK is compared with the RCV.NXT
after that segment. If its acknowledgment reaches it, the pending ACK is cancelled, so the segment
is acknowledged exactly once. A frame that leaves in the cycle before
such a segment is compared with the RCV.NXT before it, and the segment
then arms the ACK timer afresh for ``DELACK_TIME``.

Closing a session
-----------------

Close (command 2) is accepted in ESTABLISHED and CLOSE_WAIT, and answered
with result 5 (wrong state) in any other state except CLOSED, which
answers 2. It sets the closing flag, so further triggers are refused with
``REFUSED_CLOSING``. Once the session has no order in flight and a credit
of at least 1, SND.NXT advances by one for the FIN, the FIN is sent, and
the state becomes FIN_WAIT_1 (from ESTABLISHED) or LAST_ACK (from
CLOSE_WAIT). The command itself completes at once, so a FIN that waits for
a window never holds the configuration port. Several sessions can wait for
their FIN at once, and the FINs are sent one at a time. A close in
ESTABLISHED or CLOSE_WAIT while the closing flag is already set answers
0 and changes nothing. If a peer FIN turns ESTABLISHED into CLOSE_WAIT
before the FIN is sent, the FIN leads to LAST_ACK. A host abort, an accepted RST or a give-up cancels a FIN
that has not been sent. The connection then follows RFC 9293:

.. list-table::
   :header-rows: 1

   * - State
     - Event
     - Next state
   * - ESTABLISHED
     - FIN received
     - CLOSE_WAIT
   * - FIN_WAIT_1
     - our FIN acknowledged
     - FIN_WAIT_2
   * - FIN_WAIT_1
     - FIN received (our FIN not yet acknowledged)
     - CLOSING
   * - FIN_WAIT_1
     - FIN received that also acknowledges our FIN
     - TIME_WAIT
   * - FIN_WAIT_2
     - FIN received
     - TIME_WAIT
   * - CLOSING
     - our FIN acknowledged
     - TIME_WAIT
   * - LAST_ACK
     - our FIN acknowledged
     - CLOSED
   * - TIME_WAIT
     - ``TIME_WAIT_TIME`` expired
     - CLOSED
   * - any but CLOSED
     - RST accepted, host abort, retransmission or keepalive give-up
     - CLOSED

A FIN received in TIME_WAIT (the peer's retransmission of its FIN) is
acknowledged again and restarts the TIME_WAIT time, so the session
closes ``TIME_WAIT_TIME`` after the last FIN it received, as RFC 9293
asks. This holds for every segment with FIN that passes the checks of
The receive path and whose ACK is at most SND.NXT. A FIN without ACK, or
with SYN, is dropped there and does not restart the time. The restart takes
effect 11 cycles after the FIN's last beat and cancels a TIME_WAIT
expiry that has not acted by then (see Timers). An expiry that has acted
leads to the CLOSED write at least 4 cycles later. A FIN that arrives in
between still finds TIME_WAIT and is acknowledged, but the session
closes without a restart. With control otherwise idle, this is a FIN
whose last beat arrives 14 to 5 cycles before the CLOSED write.

Abort (command 3) closes the session at once. The state becomes CLOSED,
every in-flight order of the session is force-aborted, the receive lookup
key is disabled, and in the next cycle an RST (with ACK, at SND.NXT) is
requested.

Entering CLOSED for any reason disables the receive lookup key and stops
every timer of the session. Only an RST accepted from the peer, a host
abort and a give-up force-abort in-flight orders and drop pending control
frames, and a give-up then sends an RST.

Counters
--------

Each session has 16 counter words. Words 0 to 12 hold the counters in
the table below, and words 13 to 15 are reserved. Counters are 32 bits,
wrap at 2^32, and are not cleared by open or by reset, so you must clear a
counter before its first use. A write of any value to a counter address
clears that counter.

Counting never stops or loses an event, under any load that the ports
allow, also in the worst burst (up to 64 timer expiries in one
microsecond) and while counters are read or cleared back to back. The
``RTO_TIMEOUTS`` count is exact as long as (``RTO_MIN`` - 3) x
floor(``TICK_MODULUS / TICK_INCREMENT``) is at least 1,100 cycles and the
tick registers are written at most once in an interval of ``RTO_MIN``.
At the smallest ``RTO_MIN`` of 50 us this takes a tick of at least 24
cycles per microsecond. This is a limit of the specification. With a
faster tick a session can time out again before its last timeout was
counted, and one of the two counts is lost. A read
or clear waits until the events before it are counted, and the read
returns the count with them. The wait is bounded whatever the load, so
a read or clear is answered within the number of cycles below, counted
from its address handshake (AR, or AW with W) to its response handshake
with RREADY or BREADY held high:

.. list-table::
   :header-rows: 1

   * - Build
     - Read or clear of a session counter answered within
   * - Large
     - 63 cycles
   * - Small
     - 63 cycles

A clear takes effect in one cycle between the write's address handshake
and its response. Events up to that cycle are cleared with the counter,
so a clear and an increment of the same counter in one cycle leave it at
zero, and events after it are counted.

A reset keeps the session counters but drops every event that has not
been added to its counter yet, and a read or clear that has not been
answered. After a reset a session counter holds at least the value of
its last read answered before the reset (zero after a clear) and every
event taken 1,100 or more cycles before the reset, and at most every
event taken before the reset. Which of the later events are kept is not
specified. A clear that was not answered before the reset may or may not
have taken effect. The global counters are cleared by reset.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - ``0x00``
     - ``ORDERS_LAUNCHED``
     - final results ``COMMITTED`` and ``ABORTED``
   * - ``0x04``
     - ``ORDERS_COMMITTED``
     - final results ``COMMITTED``
   * - ``0x08``
     - ``ORDERS_ABORTED``
     - final results ``ABORTED`` of orders without a forced abort. Each
       result is counted by its own order's history, so the count is exact
       at every read, also while another order of the session is forced
   * - ``0x0C``
     - ``ORDERS_FORCED``
     - forced-abort results (codes 8 to 14)
   * - ``0x10``
     - ``ORDERS_REFUSED``
     - refusals (codes 2 to 6)
   * - ``0x14``
     - ``BYTES_COMMITTED``
     - the lengths of ``COMMITTED`` orders
   * - ``0x18``
     - ``SEGMENTS_RETRANSMITTED``
     - retransmitted data segments sent on the line
   * - ``0x1C``
     - ``RTO_TIMEOUTS``
     - retransmission timer expiries, give-ups included. An expiry that
       sends a zero-window probe instead of data is not counted.
   * - ``0x20``
     - ``FAST_RETRANSMITS``
     - segments resent by fast retransmit. A data segment is counted
       when its first beat is transferred (also if it is then poisoned).
       A lone FIN is counted when the third duplicate ACK is taken, which
       can be before the FIN request reaches the line, and it counts even
       if a reset then drops that request. A third duplicate ACK during a
       go-back, which only enters recovery, is not counted, nor is a fast
       retransmit that sends nothing because the peer's window is closed
       or an ACK covered the outstanding data first.
   * - ``0x24``
     - ``DUP_ACKS``
     - segments counted as duplicate ACKs
   * - ``0x28``
     - ``SEGMENTS_RECEIVED``
     - segments that passed the checks up to the session lookup
   * - ``0x2C``
     - ``BYTES_DELIVERED``
     - payload bytes written to the host stream
   * - ``0x30``
     - ``SEGMENTS_DROPPED``
     - segments of the session dropped for any reason from
       ``DROP_TCP_CHECKSUM`` on. A segment dropped as ``DROP_NO_SESSION``
       because its session entered CLOSED after the lookup counts here,
       and not in ``SEGMENTS_RECEIVED``.

A read returns the counter as it stands in one cycle between 1 cycle
after its AR handshake and its R response, so an event taken up to the
first of these is always included and one taken after the second never
is. Events are taken in these cycles:

.. list-table::
   :header-rows: 1

   * - Counters
     - Event cycle
   * - ``ORDERS_*``, ``BYTES_COMMITTED``
     - the result's ``m_result_valid`` cycle
   * - ``SEGMENTS_RECEIVED``, ``DUP_ACKS``, ``BYTES_DELIVERED``,
       ``SEGMENTS_DROPPED``, ``DROP_COUNT``
     - 11 cycles after the segment's last beat
   * - ``SEGMENTS_RETRANSMITTED``
     - the cycle after the segment's first beat is transferred
   * - ``FAST_RETRANSMITS`` of a data segment
     - 2 cycles after the segment's first beat is transferred
   * - ``FAST_RETRANSMITS`` of a lone FIN
     - 2 cycles after the third duplicate ACK is judged (see Where
       requests meet), or 3 when a data segment is counted in that cycle
   * - ``RTO_TIMEOUTS``
     - at the expiry, before the first resent beat
   * - ``FIELD_DROPS``, ``DECISION_DROPS``
     - the cycle after the field or decision

The global drop counters count every dropped frame by its reason, whether
or not it matched a session, and wrap. ``FIELD_DROPS`` and
``DECISION_DROPS`` are global counters as well. A write of any value to a
global counter clears it.

Error status and interrupt
--------------------------

``ERROR_STATUS`` holds sticky bits that are set by events and cleared by
writing 1 to them. Each session also has a sticky ``SESSION_EVENTS``
register, cleared in the same way, and a ``SESSION_LAST_ERROR`` code that
holds the most recent error of the session until the next one. An event
in the cycle of a write that clears its bit leaves the bit set. Reset
clears all three, and open clears none of them.

.. list-table::
   :header-rows: 1

   * - Bit
     - ``ERROR_STATUS``
     - ``SESSION_EVENTS``
   * - 0
     - a session gave up retransmitting
     - ESTABLISHED reached
   * - 1
     - a session gave up on keepalive
     - a peer FIN moved the state on (to CLOSE_WAIT, CLOSING or TIME_WAIT)
   * - 2
     - an RST was accepted from a peer
     - RST accepted from the peer
   * - 3
     - a segment was dropped for receive FIFO space
     - session became CLOSED, for any reason
   * - 4
     - a forced abort was reported
     - retransmission or keepalive give-up
   * - 5
     - a late field or decision was dropped with no open order
     -

``SESSION_LAST_ERROR`` holds one of these codes:

.. list-table::
   :header-rows: 1

   * - Code
     - Last error
   * - 0
     - none
   * - 1
     - RST received
   * - 2
     - retransmission give-up
   * - 3
     - keepalive give-up
   * - 4
     - host abort

``irq`` is high while any bit of ``ERROR_STATUS & ERROR_ENABLE`` is set
or any session has a bit of ``SESSION_EVENTS & EVENT_ENABLE`` set. ``EVENT_SESSIONS_LO`` and
``EVENT_SESSIONS_HI`` show which sessions have such an enabled event bit
set. ``irq`` follows a change of status or enable within 3 cycles.

Register map
------------

Registers are 32 bits wide and must be written with all four strobes set.
The port serves one transfer at a time and raises ``awready`` and
``wready`` together, so AW and W are always accepted in the same cycle,
which is the write handshake. A transfer ends with its B or R handshake
before the port accepts the next one.

A write with any strobe clear, or a read or write of an address in a
session or template that the build does not have, is answered ``SLVERR``
and has no effect. Addresses of sessions 64 and above, which no build
has, are reserved. Reads and writes of reserved addresses answer
``OKAY``, read zero and have no effect, and so do writes to read-only
registers. Unused bits read zero, and ``COMMAND`` reads zero. The
session registers of a session that has not been opened since reset hold
no defined value, because reset clears only the state. A refusal on such
a session reports an undefined sequence number.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Content
   * - ``0x000000``
     - ``ID``
     - RO
     - ``0x434F4131``
   * - ``0x000004``
     - ``BUILD``
     - RO
     - [7:0] sessions, [15:8] templates per session, [23:16] log2 ring
       bytes
   * - ``0x000010``
     - ``LOCAL_MAC_LO``
     - RW
     - low 32 bits of the local MAC
   * - ``0x000014``
     - ``LOCAL_MAC_HI``
     - RW
     - [15:0] high 16 bits of the local MAC
   * - ``0x000018``
     - ``LOCAL_IP``
     - RW
     - local IPv4 address
   * - ``0x000020``
     - ``BG_CAP``
     - RW
     - [10:0] background frame cap in bytes, 64 to 1518 (reset 1518).
       Other values are clamped.
   * - ``0x000024``
     - ``TICK_INCREMENT``
     - RW
     - [15:0] phase added per cycle (reset 64)
   * - ``0x000028``
     - ``TICK_MODULUS``
     - RW
     - [15:0] phase of one microsecond (reset 20625); must be above ``TICK_INCREMENT``, and at most one microsecond passes per cycle. ``RTO_TIMEOUTS`` is exact only at 24 or more cycles per microsecond with ``RTO_MIN`` at 50 us (see Counters)
   * - ``0x00002C``
     - ``RTO_MIN``
     - RW
     - [19:0] minimum RTO in us, 50 to 1000000 (reset 1000). Other values are clamped.
   * - ``0x000030``
     - ``RTO_MAX``
     - RW
     - [19:0] maximum RTO in us, 50 to 1000000 (reset 1000000). Other values are clamped. Where it is below ``RTO_MIN``, it wins.
   * - ``0x000034``
     - ``RTO_INITIAL``
     - RW
     - [19:0] RTO before the first RTT sample in us, 50 to 1000000 (reset 1000000). Other values are clamped.
   * - ``0x000038``
     - ``RETRY_LIMIT``
     - RW
     - [7:0] retransmission timer expiries before giving up (reset 8)
   * - ``0x00003C``
     - ``DELACK_TIME``
     - RW
     - [15:0] delayed ACK time in us, 0 for no delay (reset 200)
   * - ``0x000040``
     - ``KEEPALIVE_IDLE``
     - RW
     - [30:0] idle time before the first keepalive in us, 0 for no keepalive (reset 0)
   * - ``0x000044``
     - ``KEEPALIVE_INTERVAL``
     - RW
     - [30:0] time between keepalives in us, 0 taken as 1 (reset 1000000)
   * - ``0x000048``
     - ``KEEPALIVE_COUNT``
     - RW
     - [7:0] unanswered keepalives before giving up, 0 taken as 1 (reset 5)
   * - ``0x00004C``
     - ``TIME_WAIT_TIME``
     - RW
     - [30:0] time in TIME_WAIT in us, 0 taken as 1 (reset 1000000)
   * - ``0x000050``
     - ``TIME_NOW``
     - RO
     - microsecond counter, wrapping
   * - ``0x000080``
     - ``ERROR_STATUS``
     - RW1C
     - [5:0] sticky error bits (see Error status and interrupt)
   * - ``0x000084``
     - ``ERROR_ENABLE``
     - RW
     - [5:0] error bits that raise ``irq`` (reset 0)
   * - ``0x000088``
     - ``EVENT_ENABLE``
     - RW
     - [4:0] session event bits that raise ``irq`` (reset 0)
   * - ``0x00008C``
     - ``IRQ_STATUS``
     - RO
     - [0] an enabled error bit is set, [1] an enabled session event bit is set
   * - ``0x000090``
     - ``EVENT_SESSIONS_LO``
     - RO
     - bit s is set while session s has an enabled event bit set
       (sessions 0 to 31)
   * - ``0x000094``
     - ``EVENT_SESSIONS_HI``
     - RO
     - the same for sessions 32 to 63
   * - ``0x0000C0``
     - ``FIELD_DROPS``
     - RO, write clears
     - late fields with no open order, wrapping
   * - ``0x0000C4``
     - ``DECISION_DROPS``
     - RO, write clears
     - decisions with no open order, wrapping
   * - ``0x0000C8 + 4 (r - 1)``
     - ``DROP_COUNT``
     - RO, write clears
     - frames dropped for receive drop reason r (1 to 12, see Receive drop
       reasons), wrapping
   * - ``0x000100``
     - ``OPEN_REMOTE_MAC_LO``
     - RW
     - low 32 bits of the remote MAC
   * - ``0x000104``
     - ``OPEN_REMOTE_MAC_HI``
     - RW
     - [15:0] high 16 bits of the remote MAC
   * - ``0x000108``
     - ``OPEN_REMOTE_IP``
     - RW
     - remote IPv4 address
   * - ``0x00010C``
     - ``OPEN_PORTS``
     - RW
     - [31:16] remote port, [15:0] local port
   * - ``0x000110``
     - ``OPEN_MSS``
     - RW
     - [10:0] local MSS, 64 to 1460
   * - ``0x000114``
     - ``OPEN_RCV_WINDOW``
     - RW
     - [29:0] receive window in bytes
   * - ``0x000118``
     - ``OPEN_RCV_SCALE``
     - RW
     - [3:0] receive window scale, 0 to 14
   * - ``0x00011C``
     - ``OPEN_ISN``
     - RW
     - initial send sequence number
   * - ``0x000140``
     - ``COMMAND``
     - WO
     - [31:28] command (1 open, 2 close, 3 abort), [5:0] session
   * - ``0x000144``
     - ``COMMAND_STATUS``
     - RO
     - [0] busy, [11:8] result of the last command
   * - ``0x010000 + 64 s``
     - ``SESSION_STATE``
     - RO
     - [3:0] state, [4] closing
   * - ``+ 0x04``
     - ``SESSION_SND_UNA``
     - RO
     - SND.UNA
   * - ``+ 0x08``
     - ``SESSION_SND_NXT``
     - RO
     - SND.NXT
   * - ``+ 0x0C``
     - ``SESSION_SND_WND``
     - RO
     - RE - SND.UNA
   * - ``+ 0x10``
     - ``SESSION_RCV_NXT``
     - RO
     - RCV.NXT
   * - ``+ 0x14``
     - ``SESSION_PEER``
     - RO
     - [10:0] effective MSS, [19:16] peer scale, [20] scaling agreed
   * - ``+ 0x18``
     - ``SESSION_CREDIT``
     - RO
     - [13:0] credit
   * - ``+ 0x1C``
     - ``SESSION_EVENTS``
     - RW1C
     - [4:0] sticky session events (see Error status and interrupt)
   * - ``+ 0x20``
     - ``SESSION_LAST_ERROR``
     - RO
     - [3:0] last error code of the session
   * - ``0x020000 + 64 s + 4 c``
     - session counter c
     - RO, write clears
     - see Counters
   * - ``0x040000 + 256 s + 8 t``
     - ``DESC``
     - RW
     - [8:0] length, [9] pad mode, [24:16] pad offset
   * - ``+ 0x04``
     - ``DESC_STATUS``
     - RO
     - [15:0] template sum (meaningful only while valid is set), [31]
       valid
   * - ``0x100000 + 8192 s + 256 t + 4 j``
     - ``TEMPLATE``
     - RW
     - template word j
   * - ``0x180000 + 8192 s + 4 j``
     - ``RING``
     - RO
     - ring word j of session s (j below ring bytes / 4)

The state field of ``SESSION_STATE`` is coded as follows.

.. list-table::
   :header-rows: 1

   * - Value
     - State
   * - 0
     - CLOSED
   * - 1
     - SYN_SENT
   * - 2
     - ESTABLISHED
   * - 3
     - FIN_WAIT_1
   * - 4
     - FIN_WAIT_2
   * - 5
     - CLOSING
   * - 6
     - TIME_WAIT
   * - 7
     - CLOSE_WAIT
   * - 8
     - LAST_ACK

The result field of ``COMMAND_STATUS`` is coded as follows. While busy,
``COMMAND_STATUS`` keeps the previous command's result.

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
   * - 0
     - done
   * - 1
     - session not CLOSED (open refused)
   * - 2
     - session CLOSED (close or abort refused)
   * - 3
     - bad parameter (for an open, MSS or scale out of range, or for any
       command, a session the build does not have), checked after the
       command code and before the session's state
   * - 4
     - unknown command
   * - 5
     - close refused because the session is not ESTABLISHED or CLOSE_WAIT

Where requests meet
-------------------

These are the outcomes where two requests meet on one session, template,
counter or port.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - SND.NXT write (order end) and parser RE write in one cycle
     - The writes are combined. RE is raised to the new SND.NXT if below
       it, and the credit is taken from the combined result.
   * - parser and control writes to one session
     - Control writes the fields only of a CLOSED session with nothing
       in flight, and the state only in its state machine step, so the
       two never meet on a field.
   * - late field and decision in one cycle
     - The field is applied first, then the decision.
   * - trigger and session reset in one cycle
     - The trigger is refused (``REFUSED_STATE``).
   * - session reset and an in-flight order
     - Every in-flight order of the session whose last beat is not yet
       loaded gets ``FORCED_RESET``.
   * - commit and session reset in one cycle
     - The reset wins. The order gets ``FORCED_RESET``, the commit is
       consumed and the final result is ``ABORTED``.
   * - host write and an in-flight order on one template
     - The write waits for the orders in flight when it began to wait,
       and triggers on the template meanwhile are refused
       (``REFUSED_TEMPLATE``).
   * - host write and a trigger handshake on its template in one cycle
     - The write waits in that cycle. A trigger whose handshake falls in a
       cycle in which the write waits, from 3 cycles after the write
       handshake, is refused. An earlier one is an order the write waits
       for.
   * - host template write and the sum of that template
     - The sum is cancelled and the descriptor stays invalid.
   * - two descriptor writes
     - The second waits until the first sum has finished or been
       cancelled.
   * - ACK and probe (or keepalive) pending for one session
     - One probe is sent and serves both. An ACK picked before the probe
       request arrives is sent, and the probe follows it.
   * - order and background frame
     - The order goes first. A background frame starts only in a cycle
       in which no trigger waits, as the transmit arbiter section counts
       them.
   * - refused trigger, the next trigger and a background frame
     - A trigger whose handshake is in cycle 3 of a refused trigger does
       not hold background frames in that cycle, so a ready background
       frame is chosen first and the order follows its last beat.
   * - session reset or CLOSED and a retransmitted frame of the session
     - A frame not yet offered is dropped. An offered one ends with
       ``tlast`` and ``tuser`` on the next beat loaded, unless its last
       beat was loaded before the reset's cycle.
   * - peer window that shrinks and a resent segment of the session
       already planned
     - The segment is sent as planned, bounded by the window read when it
       was planned, even where it passes the new right edge. Segments
       planned later use the new window.
   * - second RTO expiry and a go-back segment of the session being built
       or planned
     - The expiry wins. A built or building segment is still sent, a
       planned one is dropped, and the go-back starts again at SND.UNA.
   * - go-back segment planned in the cycle the segment before it, of the
       same session, is complete
     - The plan continues at the end of that segment, as it would one
       cycle later. If that segment is discarded in that cycle instead,
       the plan is dropped and the go-back continues at SND.UNA.
   * - session reset, CLOSED or open and a resent segment of the session
       that is planned but not yet built
     - The segment is dropped and never sent, and the session's go-back
       and fast-retransmit work is cleared.
   * - a received segment and a CLOSED write or an open of its session
     - A CLOSED write from the cycle of the segment's beat 11 up to 4
       cycles after its last beat drops the segment as
       ``DROP_NO_SESSION``, with no reply and no write to the session,
       whatever the session has become by then. A later CLOSED write comes
       after the segment (see Closing a session for a FIN in TIME_WAIT).
   * - parser events, timer expiries, sent FINs and host commands in one
       cycle
     - Control applies one state change per cycle, in that order, and a
       later change sees the state that an earlier one wrote.
   * - write of CLOSED or TIME_WAIT and an expiry of the session's
       transmit timer
     - The write cancels an expiry that has not acted, so no give-up,
       retransmission, probe or keepalive follows it. An expiry that has
       acted comes before the write.
   * - any other state write, or a refusal for credit, and an expiry of
       the session's transmit timer
     - The expiry acts first and the write is applied after it, except
       that a refusal that finds the timer in keepalive use cancels a
       keepalive expiry that has not acted (see Timers).
   * - FIN received in TIME_WAIT and the TIME_WAIT expiry
     - The FIN restarts the timer 11 cycles after its last beat and
       cancels an expiry that has not acted by then. A later FIN that
       still finds TIME_WAIT is acknowledged, and the session closes (see
       Closing a session).
   * - close and a peer RST, a give-up or an abort of the same session
     - Whichever comes first wins, and a session that has become CLOSED
       drops its pending FIN and sends none.
   * - host abort or close and a trigger of the session
     - The abort takes effect (the reset's cycle) and close sets the
       closing flag 3 cycles after the B response of its ``COMMAND`` write
       is valid, which is 5 cycles after the write handshake when the write
       is not held, and one cycle later for each receive event (an accepted
       SYN-ACK or RST, a FIN taken, or the ACK of the engine's FIN), timer
       expiry or sent FIN that control applies first.
       A trigger whose handshake is at least 2 cycles before that cycle is
       checked first (an abort then ends it with ``FORCED_RESET`` unless
       its last beat was loaded), and a later one is refused
       (``REFUSED_STATE`` or ``REFUSED_CLOSING``). A status read issued
       after the B response sees the change.
   * - RCV.NXT write and a frame that carries the acknowledgment
     - A segment writes RCV.NXT, and for a SYN-ACK the scale agreement
       that picks the advertised window, 11 cycles after its last beat. A
       control frame reads acknowledgment and window in the cycle before
       its first beat is valid, and an order in its cycle 2. A
       retransmitted segment reads them when it is planned, which is
       before its build and after the third retransmitted frame before it
       has left (its last beat transferred, or dropped). A write in the
       reading cycle counts as later.
   * - third duplicate ACK and a go-back of the session
     - The duplicate ACK is judged 15 cycles after its last beat, later by
       up to 4 cycles for each retransmission event of another session
       ahead of it. The go-back lasts until the engine plans the session
       again after the last segment of the round has been built and finds
       nothing left before E and inside the peer's window, also when the
       window cut the round short. With no other session in a go-back,
       this is the cycle in which that segment's build completes, before
       its first beat is valid. A third duplicate ACK judged later is a
       counted fast retransmit.
   * - ACK that advances SND.UNA and a fast-retransmit segment read from
       the ring
     - The segment is discarded and planned again at the new SND.UNA. If
       data is still outstanding, that segment is sent and counted once in
       ``FAST_RETRANSMITS`` when its first beat is transferred. Otherwise
       nothing is sent or counted.
   * - AXI4-Lite write and read waiting together
     - The write goes first when AW and W are both valid as the port
       becomes free, and otherwise the read.
   * - ``RING`` read and an order writing that word
     - The read sees the ring as it stands 2 cycles after its AR
       handshake, or later while order bytes are being written. A word
       completed by a beat transferred at least 3 cycles before the AR
       handshake reads new.
   * - write of a global register and its users
     - Timer registers (``RTO_*``, ``RETRY_LIMIT``, ``DELACK_TIME``,
       ``KEEPALIVE_*``, ``TIME_WAIT_TIME``) are read when a timer is set or
       expires, from 2 cycles after the B response, so an armed deadline
       never moves. A session's RTO meets new ``RTO_MIN`` and ``RTO_MAX``
       at its next sample or backoff, and a keepalive that expires with
       ``KEEPALIVE_IDLE`` at zero sends nothing and stops. ``TICK_*`` apply
       from 2 cycles after the B response and never reset ``TIME_NOW``.
       The phase restarts only as section "Timers" gives. ``BG_CAP`` applies to segments planned from the
       cycle after the B response, and a segment already planned keeps
       its length. ``LOCAL_MAC`` and ``LOCAL_IP`` are checked on receive
       from the B response on, but an open session keeps sending the
       addresses it was opened with, so change them only while every
       session is CLOSED.
   * - counter clear and increments of that counter
     - The clear follows every increment whose event came before it.
   * - sticky bit set and a write of 1 to it in one cycle
     - The bit stays set.
   * - SND.NXT write and a received segment of the same session
     - The segment sees every write made up to the cycle before it takes
       effect (11 cycles after its last beat). A write in that cycle
       counts as later.
   * - host stream transfers and a segment's FIFO room
     - The room is judged 6 cycles after the segment's beat 11 is
       received, and counts the words and packets the host has taken up
       to 2 cycles before that.

Reset
-----

Reset returns every session to CLOSED without sending anything, empties
every queue and buffer, and holds every ready low. A frame in progress on
``m_axis_tx`` is cut without ``tlast`` (``tvalid`` falls), which the MAC
treats as an underrun. A partly delivered host packet is cut the same
way. Templates, descriptors and rings keep their memory contents, but
every descriptor valid bit is cleared, so each descriptor must be written
again. Configuration registers return to the reset values of the register
map (zero where none is given). Session counters keep their values, but
the events still waiting to be added to them are dropped, and the global
counters are cleared (see Counters).

In the first cycle after reset every ready is still low. From the second
cycle the block accepts transfers on every port. The first receive beat
accepted after reset is taken as the start of a frame.
