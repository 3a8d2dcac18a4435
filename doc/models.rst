Protocol models
===============

Two Murphi models check the order path and the retransmission protocol at
the smallest sizes at which requests collide. ``make model`` compiles them
with rumur and runs each for at most five minutes. They run outside CI.

Order pipeline model
--------------------

``dv/murphi/order_pipeline.m`` steps the order path of one session one
clock cycle per rule. Every cycle chooses its inputs freely: a trigger and
its length, a decision, MAC ready, a parser write of SND.UNA and the peer
window (a window shrink included), and an RST. The model holds the
trigger's check cycles, the active and staged orders, the output register
with its last-beat and abort rules, the in-flight length, SND.UNA, SND.NXT,
RE and the credit as the session table keeps them, and the peer's
RCV.NXT. Sequence numbers are 4 bits, the ring is 8 bytes, windows are 0,
2 or 8 bytes and orders are 1 or 2 bytes.

It checks the three invariants of the requirements (SND.UNA <= SND.NXT <=
SND.UNA + SND.WND, an aborted frame never advances SND.NXT, and every
committed frame reaches the peer at its RCV.NXT, so no byte is lost or sent
twice), that every accepted order fits inside RE and inside the ring, that
the credit equals RE - SND.NXT and never exceeds the ring, and that the
in-flight length equals the committed bytes still on their way. Rumur also
reports a deadlock. The last run explored 100,524 states in about one
minute with no error.

With the SND.NXT floor of RE removed (RE stays behind SND.NXT after a
window shrink, and the credit is clamped instead of computed), the model
fails the first invariant within 287 states. That case is the reason the
session table raises RE to SND.NXT.

Two rules had to be decided while the model was written, and both are now
in the interface specification:

- When a commit and a session reset meet in one cycle, the reset wins and
  the order is force-aborted.
- The in-flight length can hold two committed orders of one session for a
  while (the active one and the staged one), although the launch check of a
  new trigger only ever sees one of them, because a trigger waits for the
  staging slot.

It leaves out the byte contents, late fields and their deadlines, the
checksum, background frames and more than one session. Frames are one
header beat plus one beat per message byte.

Message model
-------------

``dv/murphi/message.m`` has the engine's sender and the peer's receiver,
joined by a data channel and an ACK channel that lose, duplicate and
reorder. The sender commits and aborts one-byte orders inside the credit,
takes ACKs with the window rule of the specification (SND.UNA <= SEG.ACK
<= SND.NXT), counts duplicate ACKs (same acknowledgment and window, data
outstanding) and resends from the ring:

- An expiry records E = SND.NXT and starts a go-back at SND.UNA. Each
  segment starts at max(resend point, SND.UNA) and ends at min(E, SND.UNA +
  SND.WND). The go-back ends when it reaches E or the window, and a second
  expiry starts it again. An expiry with a zero window sends a probe, which
  the peer answers with a window.
- The third duplicate ACK outside recovery records the recovery point
  SND.NXT, enters recovery and requests one segment at SND.UNA, which is
  built later and cut by the window like a go-back segment. During a
  go-back it only enters recovery. An ACK that takes SND.UNA to or past the
  recovery point ends recovery.

The receiver delivers the byte at RCV.NXT and answers every segment with
an ACK whose window is either zero or full, so the peer can shrink its
window. Sequence numbers are 3 bits, the ring and the largest window are
2 bytes, the data channel holds 1 segment and the ACK channel 2 ACKs.
Segments and ACKs stay in the network until they fall more than 2 bytes
behind SND.UNA, so delayed duplicates older than SND.UNA arrive and are
checked. This stands for a segment lifetime shorter than the time to wrap
the sequence space.

The model checks these properties:

.. list-table::
   :header-rows: 1

   * - Property
     - Kind
   * - every delivered byte equals the byte first committed at that sequence number
     - assertion
   * - every resent byte lies in ``[SND.UNA, SND.NXT)`` and below SND.UNA + SND.WND
     - assertion
   * - one fast retransmit per recovery
     - assertion
   * - SND.UNA <= SND.NXT <= SND.UNA + largest window
     - invariant
   * - the receiver's RCV.NXT lies between SND.UNA and SND.NXT
     - invariant
   * - in recovery, the recovery point lies between SND.UNA and SND.NXT, so
       recovery ends once SND.UNA passes it
     - invariant
   * - the ring holds every unacknowledged byte as committed
     - invariant

An aborted frame writes its byte into the ring beyond SND.NXT, as the
design does. Acknowledged bytes are released (undefined in the model), so a
retransmission that reads a released ring byte is reported as a read of an
undefined value. Byte values are a symmetric type, because they are only
compared. The last run (``make model``) explored 5,836,240 states in 262
seconds with no error, on 8 cores that were shared with other jobs.

Counterexample
~~~~~~~~~~~~~~

Written literally from the fast retransmit rule ("resends one segment
starting at SND.UNA"), the model fails the window assertion in 12 steps:
two bytes are sent, the peer acknowledges the first with a zero window,
two probes draw the same ACK again, and the third duplicate ACK resends
the byte at SND.UNA past SND.UNA + 0. The window rule in Go-back of the
interface specification also covers fast retransmit segments, so a fast
retransmit with a zero window sends nothing and only enters recovery. The top-level test
``zero_window_duplicate_acks`` drives this case through the design, which
sends no data until the window opens.

What it leaves out
~~~~~~~~~~~~~~~~~~

The full model (a 4-byte ring, 2-segment data channel, any window from 0
to 2 in every ACK and segments kept up to 5 bytes behind SND.UNA) ran past
five minutes, so it was cut down to the sizes above. With one data slot
two different data segments never overtake each other, although a
duplicate still arrives after newer ones. Windows of one byte come only
from probe answers. The model also leaves out timers as time (an RTO may
fire at any moment with data outstanding), the retry limit, the FIN and
the difference between building a segment and sending it.
