Formal proofs
=============

SymbiYosys proves the properties that simulation reaches least easily:
ordering, one owner at a time, nothing lost or duplicated, and progress
within a bound. Each unit has a harness in ``dv/formal/<unit>_formal.sv``
and a job file ``dv/formal/<unit>.sby``. The harness instantiates the unit
at small parameters, drives every input freely, restricts the inputs only
by the unit's contract in the unit interfaces document, and states each
property as a one-expression ``assert property`` that Yosys reads through
``read_slang``. The same properties are written as concurrent SVA in a
block marked "Formal proof properties" in the unit's bound checker in
``dv/checkers``, so every simulation checks them too. Where a checker can
see a contract that a proof assumes (the session table's write rules, the
counter queues' room, the stream rules of the arbiter's sources, the word
count of a receive commit), it asserts it on the real neighbours.

You run the proofs with ``make formal``. It starts one SymbiYosys job
per unit (``FORMAL_JOBS``, 8 by default), each running up to
``SBY_JOBS`` tasks at once (3 by default), prints the status line of every
task and fails if any task fails, times out (the limit is in each job
file) or ends undecided. The work folders
are ``build/formal/<unit>*``, with the counterexample traces of a failed
task. You run one job alone with ``make formal-<job>``, for example
``make formal-coa_timer_wheel_send``.

Sizes
-----

Every harness uses one session bit (two sessions) and one template bit
where the unit has them, and the ring of the small build (4 KiB). Two
sessions show every interaction between sessions, because every table,
bitmap and queue is indexed alike. Data widths are those of
the design. ``coa_fifo`` is proved at depths 2 and 4, the depths the
design uses, with 8-bit words.

Results
-------

Induction means k-induction with the depth given, which is a full proof.
The times are the wall-clock times of each task in one run of ``make
formal`` on a shared 8-core machine with a load average of about 37. The
whole run took 1 minute 58 seconds (7 minutes of processor time). The
timer wheel rows come from ``make formal-coa_timer_wheel`` and ``make
formal-coa_timer_wheel_send``, run one after the other with a load
average of about 15. The times vary with load. Every job has a time
limit of 600 seconds.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit
     - Engine
     - Depth
     - Result
     - Time
   * - SND.UNA <= SND.NXT <= SND.UNA + SND.WND modulo 2^32, with SND.WND =
       RE - SND.UNA, RE - SND.UNA within the ring and the credit equal to
       RE - SND.NXT, for every opened session
     - ``coa_session_table``
     - smtbmc yices
     - induction, 2
     - proved
     - 15 s
   * - Every word leaves once, in order and unchanged (tracked word), and
       ``m_valid`` is high exactly while a word is held
     - ``coa_fifo``
     - smtbmc yices
     - induction, 8
     - proved (depth 2 and 4)
     - 2 s
   * - SND.NXT is written exactly in the cycle of the transfer of a last
       beat without tuser, never otherwise
     - ``coa_launch``
     - smtbmc bitwuzla
     - induction, 6
     - proved
     - 94 s (cover 74 s) on a loaded machine
   * - A watched order whose decision is an abort ends with tuser, and a
       frame without tuser belongs to an order decided commit
     - ``coa_launch``
     - smtbmc bitwuzla
     - induction, 6
     - proved
     - (same run)
   * - The SND.NXT write of a committed frame is to its session and equals
       the previous SND.NXT plus the frame's message bytes
     - ``coa_launch``
     - smtbmc bitwuzla
     - induction, 6
     - proved
     - (same run)
   * - The trigger ready is low in cycles 1 and 2 of every trigger, and in
       cycle 3 of an order undecided through cycle 2 it is high exactly
       when the order was refused
     - ``coa_launch``
     - smtbmc bitwuzla
     - induction, 6
     - proved
     - (same run)
   * - Every beat of an order frame is loaded with the template word of its
       own index, from the first header word on, and tvalid stays high
       from a frame's first beat to its last
     - ``coa_launch``
     - smtbmc bitwuzla
     - induction, 6
     - proved
     - (same run)
   * - The MAC stream belongs to one source from a frame's first transfer
       to its tlast, a stalled beat (tuser included) is held, and tvalid
       stays high inside a frame
     - ``coa_tx_arbiter``
     - smtbmc yices
     - induction, 20
     - proved
     - 3 s
   * - A waiting order is passed to the MAC in the cycle after the frame on
       the line ends (or the line is idle), so with launch's 3 cycles its
       first beat follows within the remainder of that frame plus 3 cycles
     - ``coa_tx_arbiter``
     - smtbmc yices
     - induction, 20
     - proved
     - (same run)
   * - No increment is lost or repeated. The counter word, plus the
       increments in the pipeline, the queues, the pending result counts
       and the timer bits, equals its value after reset plus every
       increment accepted since.
     - ``coa_ctrl_counters``
     - smtbmc bitwuzla
     - induction, 2
     - proved for the 22 counter words of unit amount (one task each)
     - 96 s at most per word
   * - The same for ``BYTES_COMMITTED`` and ``BYTES_DELIVERED``, compared
       modulo 16
     - ``coa_ctrl_counters``
     - smtbmc bitwuzla
     - induction, 2
     - proved for the 4 byte words (see Byte counters)
     - 114 s at most per word
   * - A TIME_WAIT timer fires no earlier than its deadline
     - ``coa_timer_wheel``
     - smtbmc yices
     - induction, 2
     - proved
     - 66 s (cover 43 s)
   * - A TIME_WAIT timer fires at most 2 us after its deadline, with at
       least 160 cycles in a microsecond
     - ``coa_timer_wheel``
     - smtbmc yices
     - induction, 2
     - proved (it fires in the microsecond of its deadline, or the next
       after a restart by the entering FIN), also at 16 cycles in a
       microsecond
     - (same run, 58 s at 16 cycles)
   * - The same two bounds when SND.NXT writes reach the session in
       TIME_WAIT
     - ``coa_timer_wheel``
     - smtbmc yices
     - induction, 2
     - proved (job ``coa_timer_wheel_send``)
     - 85 s
   * - Every host beat belongs to a committed packet, and a watched packet
       leaves in commit order with exactly its word count, tlast on its last
       word, its session in tdest and tkeep from its byte count
     - ``coa_rx_fifo``
     - smtbmc bitwuzla
     - induction, 4
     - proved for the framing (the payload words are not covered, see
       Receive FIFO coverage)
     - 37 s

Assumptions
-----------

Each harness assumes only what the contract of its unit promises, and
resets the unit in the first cycle.

- ``coa_session_table``: only opened sessions are written, and control
  opens a session alone. A new SND.UNA lies between the stored SND.UNA
  and SND.NXT (an acceptable ACK). A new RE lies within the ring bytes
  above the SND.UNA written with it. A new SND.NXT is not behind the
  stored one and lies within the ring bytes above SND.UNA, which holds
  because launch's check compared it with an RE that SND.UNA has not
  passed since.
- ``coa_fifo``: none beyond reset.
- ``coa_launch``: the session table's SND.NXT is modelled in the harness
  from launch's own writes. Every other table field, the descriptor and
  the hold are free. Every template word carries its own read address in
  its low bits and is free above them, which loses no behaviour because
  neither the reader nor the loader branches on a word's value. The
  checksum unit, the late-field
  unit and the result queue are cut (their outputs are free), which
  widens the behaviours proved.
- ``coa_tx_arbiter``: the order and retransmit streams hold a stalled beat
  with its tuser and keep tvalid up inside a frame, an order's first beat
  comes with ``order_wait`` high, ``order_checked`` is high only with
  ``order_wait``, and each background source sends only
  its own request types. The retransmit stream's tuser is otherwise free
  on every beat.
- ``coa_ctrl_counters``: no push meets a full queue, no pending result
  count wraps, a timer event of a session comes only after its previous
  one was counted (all three asserted in the bound checker), a host
  request is held until answered, and the host does not clear the
  watched word. Clears of other words are free.
- ``coa_rx_fifo``: a commit holds 1 to 1,460 bytes, its word count is
  the byte count rounded up to words, it fits ``free_words`` and
  ``packet_room``, and commits are at least 3 cycles apart (segments are
  16 cycles apart), so the registered room outputs have caught up.
- ``coa_timer_wheel``: see Timer wheel below.

Launch lemmas
~~~~~~~~~~~~~

The launch proof closes at depth 6 because the harness also proves about
eighty invariants of launch's slot state and its word reader (prefixed
``lemma_``): at most one open order, slots checked and loaded in trigger
order, the loader's position against the output register, the sequence
number of each checked slot against SND.NXT plus an older committed order
of the same session, the tuser of every last beat against the slot's
decision, and, for each live slot, the count of its words from the
loader's beat through the look-ahead word, the two held words and the read
in flight to the reader's beat, with the address each of them carries. They are
true of the RTL and are kept as assertions, so a change that breaks one
fails ``make formal``. The harness reads launch's own registers, which
stayed in ``coa_launch`` when the per-slot late fields, the checksum
units and the beat merge moved to ``coa_launch_beat``. The job reads
every ``coa_launch*.v`` file and cuts the late-field units and the
checksum units wherever they are instantiated. The word order property
and the reader lemmas are in the harness only, because they need the
tagged template words. In simulation the frames are compared with the
reference model's instead, and the launch checker asserts that tvalid
stays high inside a frame. Two covers reach an order in a slot whose
look-ahead word was dropped because the slot was refused or cut in the
cycle the reader moved to it.

Timer wheel
-----------

The timer proof watches the TIME_WAIT timer of one freely chosen session
from the state write that arms it until it fires, and proves both bounds
by induction at any TIME_NOW and any ``TIME_WAIT_TIME``. The job cuts
the tick register of ``coa_timer_tick`` free, and the harness lets a
tick come only ``TICK_GAP`` cycles or more after the previous one. That
covers every pair of ``TICK_INCREMENT`` and ``TICK_MODULUS`` whose ratio
gives at least ``TICK_GAP`` cycles per microsecond, because with a
constant setting the accumulator then never ticks sooner
(``coa_timer_tick_checker`` asserts this spacing in simulation). A
smaller ``TICK_MODULUS`` written at run time can leave the phase above
it. That phase counts as one early wrap and restarts from zero, and the
spacing holds again from there. The proof keeps the configuration
constant and does not cover that wrap.

The task ``bounds`` uses 160, the figure of the specification. The task
``bounds_small`` uses 16. A visit of both sessions' four timers, a held
cycle for a segment and the three pipeline stages take 9 cycles, and a
FIN that restarts the timer acts 12 cycles after it arrives, so with two
sessions the bound holds at a much faster tick. The visit part grows
with the session count (2 x SESSIONS + 1 cycles), and with 64 sessions a
visit and its segments take about 140 of the 160 cycles that the
specification gives. The RTT estimator is not cut, because its finished
segments take pipeline cycles and hold the visit.

The contract of the watched session follows the specification's list of
events that set the timer. From the arm until the expiry, no state write
reaches the session (in TIME_WAIT control writes only TIME_WAIT, which
arms the timer again, or CLOSED, which stops it), the session is not
opened, and no FIN arrives for it, because a FIN restarts TIME_WAIT. A
FIN up to the arm is free, such as the FIN that moves the session to
TIME_WAIT. It restarts the timer in the cycle its segment is reported,
up to 1 us later than the arm, and the proof follows the deadline that
the restart writes. Segments without FIN, ACK reports, results, resends
and all traffic of the other session are free. Segments are 16 cycles
apart, state writes carry legal states, the configuration is constant,
and the first arm comes 3 cycles after reset at the earliest
(configuration takes 3 cycles to reach the deadlines). The state that
the wheel reads from the session table is the last state written. The
deadline of the bounds is the arm's TIME_NOW plus ``TIME_WAIT_TIME``.

The job ``coa_timer_wheel`` also keeps SND.NXT writes away from the
session in TIME_WAIT, because launch sends nothing once the peer has
acknowledged the FIN. The job ``coa_timer_wheel_send`` sets
``SEND_IN_TIME_WAIT`` and lets them reach the session in any cycle, as
the unit interfaces document allows, and proves both bounds at 160
cycles per microsecond with the same lemmas. It holds because a segment
that read TIME_WAIT ignores an SND.NXT write behind its table read. The
unit test ``send_meets_time_wait`` drives that write 1 to 3 cycles after
the state write, with the state write 1 to 13 cycles after the segment
(its action is in the twelfth).

The induction carries 35 lemmas (prefixed ``lemma_``). The watched timer
keeps TIME_WAIT and a deadline equal to the arm's or 1 us later. Its bit
stays set in the slot of that deadline until the visit of the slot takes
it, and a live pipeline item of it has read TIME_WAIT and that deadline.
A visit starts in the cycle TIME_NOW moves and ends within 2 x SESSIONS
+ 1 cycles plus one held cycle for a segment, so the visited microsecond
never trails TIME_NOW by more than the first cycle of a microsecond. Once
TIME_NOW reaches the deadline in force, the timer is in the visit or in
the pipeline and fires within 9 cycles. The proof therefore shows that
the timer fires in the microsecond of its deadline, or 1 us later after
a restart by the FIN that entered TIME_WAIT, which is within the 2 us of
the specification. The lemmas name registers of the tick, slot, state
and expiry units and of the RTT estimator, so a change to those units
can require new lemmas. The task ``cover`` reaches an expiry at 10 cycles
per microsecond.

Byte counters
-------------

The byte counters add 11-bit amounts from up to 28 places. Comparing the
whole sums is beyond the bit-level solvers. With the sums and the
compared counter bits cut to 8 bits the step still does not close within
10 minutes, nor does it when each queue's share is kept in a register
that is proved against the queue's entries. The job
``coa_ctrl_counters_bytes`` therefore compares the conservation modulo
16 (``SUM_WIDTH=4``), with the same RTL and every amount free. A lost,
repeated or misrouted increment changes the sum by its amount, and the
amounts that are not multiples of 16 show it, so the proof covers every
loss, repeat and misroute that does not depend on the amount's upper
bits. It does not cover a fault in bits 4 to 10 of the amount path, such
as a cut or swapped upper bit. The counter adder itself is covered by
the unit-amount proofs, which add 1 to any 32-bit base. The bound
checker checks the whole conservation in every simulation for every
counter.

Receive FIFO coverage
---------------------

The receive FIFO proof covers the packet queue, the read side and the
output buffer. The payload memory (fixed at 4 KiB behind the macro wrapper)
is cut, so its read data is free and the proof says nothing about the
payload words themselves, nor about the write side that realigns the
payload and places it behind the committed words. Those are checked in
simulation by the receive tests against the model.

Checker counterparts
--------------------

The concurrent versions differ from the proofs only where a proof watches
one freely chosen item. In simulation the checkers follow every item
instead:

- ``coa_fifo_checker`` keeps a reference copy of the held words.
- ``coa_rx_fifo_checker`` keeps every committed packet until its last
  beat.
- ``coa_launch_checker`` follows both order slots and takes the sequence
  number from the frame's own beats.
- ``coa_ctrl_counters_checker`` keeps the amount owed to every counter
  word. It asserts that an increment is issued only when owed, that
  nothing is owed once the queues and timer bits are empty, and that
  every read and increment starts from the newest value of its word.
- ``coa_timer_wheel_bound_checker`` follows the TIME_WAIT timer of every
  session.

The timer checker checks the lower bound always and the upper bound
while ``TICK_MODULUS`` is at least 160 times ``TICK_INCREMENT``, because
the sped-up ticks of the tests leave less than a visit in a microsecond.
Like the job ``coa_timer_wheel_send``, it does not exclude SND.NXT
writes in TIME_WAIT.

Risk gate
---------

The gate has three jobs, ``coa_risk_track``, ``coa_risk_exposure`` and
``coa_risk_rate``, which ``make formal`` runs with the engine's. Their
harnesses use one session bit, one instrument bit and one template bit
(two sessions, four exposure entries) and the design's four records.
Data widths are those of the design, so the 64-bit sums and their
saturation are proved whole. Each job has a time limit of 600 seconds, as the engine's have.

.. list-table::
   :header-rows: 1

   * - Task
     - Property
     - Engine
     - Depth
     - Result
     - Time
   * - ``coa_risk_track`` ``prove``
     - Exactly one decision is forwarded per accepted order and none per
       refused one, none before cycle 4 and none in a handshake cycle. A
       drain abort comes only with the ready low and no tracked order. The
       gate keeps an order open exactly while the engine does, and forwards
       the decision of the decision table: an abort on a strategy abort, a
       failed trigger-time check, a disable or kill and a current failing
       verdict, a commit on a current passing verdict unless a field masks
       it. A commit is forwarded only after a current passing verdict of
       cycle 8 or later and never with ``field_touch``, and its commit add
       carries that verdict's quantity and notional and the order's
       instrument, side and session. At most four orders await results and
       no insert finds the records full. An undo follows exactly the final
       results other than ``COMMITTED`` of orders with a forwarded commit
       and carries what that commit added.
     - smtbmc bitwuzla
     - induction, 8
     - proved
     - 16 s
   * - ``coa_risk_track`` ``cover``
     - Four records, a record freed and taken in one cycle, a refusal that
       meets the next trigger, a masked commit, an undo and a drain abort
       that ends an order from before the reset
     - smtbmc bitwuzla
     - 30
     - reached
     - 44 s
   * - ``coa_risk_exposure`` ``values``
     - For a freely chosen exposure entry and session, the stored value
       (the RAM word, or the sum in the write stage) is the saturating sum
       of every update taken, the view is that sum over the updates taken
       two or more cycles earlier, and a host read returns the sum over the
       updates taken before it. Commit adds are taken in their cycle, undos
       in arrival order and adjustments once, each exactly when the update
       order says. The clear lasts 2 x 2^I cycles.
     - smtbmc bitwuzla
     - induction, 3
     - proved
     - 26 s
   * - ``coa_risk_exposure`` ``bounds``
     - At the update rates of the engine contract, an undo is taken within
       4 cycles of its arrival and an adjustment within 16 cycles of its
       handshake, the clear aside
     - abc pdr
     - unbounded
     - proved
     - 44 s
   * - ``coa_risk_exposure`` ``cover``, ``cover_bounds``
     - Back-to-back updates of the watched entry, a saturated sum, a full
       undo queue, a read of the watched entry, an undo that waits 4 cycles
       and an adjustment that waits 9
     - smtbmc bitwuzla, yices
     - 12, 56
     - reached
     - 34 s, 92 s
   * - ``coa_risk_rate`` ``prove``
     - The bucket of a freely chosen session follows every take, give and
       refill visit once, with the cap and the floor of the specification.
       Ticks and visits come in the cycles it gives, ``rate_ok`` reports the
       bucket held in cycle 1, and a token read returns the bucket held.
     - smtbmc bitwuzla
     - induction, 4
     - proved
     - 6 s
   * - ``coa_risk_rate`` ``cover``
     - A take that meets a pending give and a visit, a take of less than a
       token, a give at the cap, and a visit and a give that meet just
       after a burst write
     - smtbmc bitwuzla
     - 16
     - reached
     - 1 s

The times come from ``make formal-<job> FORMAL_JOBS=1 SBY_JOBS=2`` run
one job after the other with a load average of about 20.

Tracker harness
~~~~~~~~~~~~~~~

The tracker's harness holds a model of the engine, written from the
engine contract of the risk gate specification: a queue of the orders
that await their final result, in trigger order, each pending, refused
or accepted, with its decision and whether its frame has ended. It
restricts the inputs as follows.

- The trigger ready is low while the engine is in reset, in cycles 1 and
  2 of every order, while an accepted order is undecided and while two
  accepted orders are in flight. In cycle 3 it is high exactly when the order is refused.
- The frame of the oldest accepted order in flight ends when the free
  input ``frame_end`` says so.
- Final results of accepted orders come in trigger order, after the
  decision and at most 5 cycles after the later of the decision and the
  frame's end. ``COMMITTED`` comes only for a commit. Refusals come in
  the order of the refused triggers, in cycles 3 to 6. No result comes
  while the engine is in reset, and an engine reset ends every order.
  Other result codes are free.
- The tables' context comes in cycle 2 of every trigger.
- After a gate reset, no trigger comes until every order from before the
  reset has its result, as when you wait for ``SETTLED`` after a reset of
  the gate alone. The orders from before the reset stay in the model, so
  the drain and the dropped results are proved.

Strategy decisions, late fields, verdicts, trigger-time results, and the
enable and kill bits are free. The induction closes at depth 8 with
lemmas (prefixed ``lemma_``) that tie the records, the decision flops and
the newest order's state to the model. Triggers that come before
``SETTLED`` while older orders are still in flight are outside the proof.
The specification keeps them harmless because no commit is forwarded
before ``SETTLED``, and the tracker checker follows them in simulation.

Exposure and rate harnesses
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The exposure harness computes the update order of the specification
itself and keeps the saturating sums of the watched entries with a
clamp of its own. It assumes that a commit add never meets cycle 1 of an
order or the clear, that the undo queue has room (the exposure checker
asserts this), and that the host addresses only entries that the build
has. Values, deltas and keys are otherwise free. The task ``bounds``
adds the rates of the engine contract: base reads at least 3 cycles
apart, commit adds at least 10 cycles apart, and every undo after a
commit add of an order that still awaits its result, at most four such
orders, and none during the clear. The longest waits reached are 4
cycles for an undo and 9 for an adjustment.

The rate harness keeps the bucket of the watched session from the takes,
gives and visits and the rate and burst written by the host, and follows
the tick and the refill passes as the specification gives them. It
assumes that a take and a give never come in one cycle, because the
store takes one update a cycle, that ``TICK_MODULUS`` is above
``TICK_INCREMENT``, that the host addresses only sessions that the build
has, and that the copies of a session's rate and burst agree after
reset, as they do once software has written them. A visit uses the
burst written up to two cycles back and a give the burst written up to
the previous cycle. When a visit and a give of one session meet in the
cycle after a burst write lands, the rate is capped at the old burst and
the give at the new one, and the proof holds the unit to that order.

The tracker checker keeps the records as the specification matches
them, from the ports alone, and expects every undo and its data from
them. The exposure checker keeps the sum of every entry and checks the
view and every host read. The rate checker follows the bucket of every
session from the cycle in which both its rate and burst have been
written, and checks the tick, the visits, ``rate_ok`` and token reads.
