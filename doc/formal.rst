Formal proofs
=============

SymbiYosys proves the properties that simulation reaches least easily:
ordering, one owner at a time, nothing lost or duplicated, and progress
within a bound. Each unit has a harness in ``dv/formal/<unit>_formal.sv``
and a job file ``dv/formal/<unit>.sby``. The harness instantiates the unit
at small parameters, drives every input freely, restricts the inputs only
by the unit's contract in the unit interfaces document, and states each
property as a one-expression ``assert property`` that Yosys reads through
``read_slang``. The same properties are written as concurrent SVA in a block
marked "Formal proof properties" in the unit's bound checker in
``dv/checkers``, so every simulation checks them too. Where a checker can
see a contract that a proof assumes (the session table's write rules, the
counter queues' room, the stream rules of the arbiter's sources, the word
count of a receive commit), it asserts it on the real neighbours.

You run the proofs with

.. code-block:: text

   make formal

which starts one SymbiYosys job per unit (``FORMAL_JOBS``, 8 by default),
prints the status line of every task and fails if any task fails, times
out (the limit is in each job file) or ends undecided. The work folders
are ``build/formal/<unit>*``, with the counterexample traces of a failed
task. ``make formal-open`` runs the proofs that do not close yet (see
below); it fails today.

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
formal`` on a shared 8-core machine with a load average of about 30; the
whole run took 3 minutes 9 seconds (5 minutes of processor time). They
vary with load. Every job has a time limit of 600 seconds.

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
     - 67 s
   * - Every word leaves once, in order and unchanged (tracked word), and
       ``m_valid`` is high exactly while a word is held
     - ``coa_fifo``
     - smtbmc yices
     - induction, 8
     - proved (depth 2 and 4)
     - 9 s
   * - SND.NXT is written exactly in the cycle after the transfer of a last
       beat without tuser, never otherwise
     - ``coa_launch``
     - smtbmc bitwuzla
     - induction, 6
     - proved
     - 32 s (cover 147 s)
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
   * - The MAC stream belongs to one source from a frame's first transfer
       to its tlast, a stalled beat is held, and tvalid stays high inside a
       frame
     - ``coa_tx_arbiter``
     - smtbmc yices
     - induction, 20
     - proved
     - 14 s
   * - A waiting order is passed to the MAC in the cycle after the frame on
       the line ends (or the line is idle), so with launch's 3 cycles its
       first beat follows within the remainder of that frame plus 3 cycles
     - ``coa_tx_arbiter``
     - smtbmc yices
     - induction, 20
     - proved
     - (same run)
   * - No increment is lost or repeated: the counter word, plus the
       increments in the pipeline, the queues and the timer bits, equals
       its value after reset plus every increment accepted since
     - ``coa_ctrl_counters``
     - smtbmc bitwuzla
     - induction, 2
     - proved for the 22 counter words of unit amount (one task each)
     - 137 s at most per word
   * - The same for ``BYTES_COMMITTED`` and ``BYTES_DELIVERED``
     - ``coa_ctrl_counters``
     - smtbmc bitwuzla
     - induction, 2
     - undecided: the solvers do not close the step within 10 minutes
     - (``make formal-open``)
   * - A TIME_WAIT timer fires no earlier than its deadline
     - ``coa_timer_wheel``
     - abc bmc3
     - bmc, 40
     - no counterexample within the depth (bounded, see below)
     - 155 s
   * - A TIME_WAIT timer fires by the microsecond after its deadline
     - ``coa_timer_wheel``
     - smtbmc yices
     - bmc, 22
     - fails (counterexample below); the task expects the failure
     - 186 s
   * - Every host beat belongs to a committed packet, and a watched packet
       leaves in commit order with exactly its word count, tlast on its last
       word, its session in tdest and tkeep from its byte count
     - ``coa_rx_fifo``
     - smtbmc bitwuzla
     - induction, 4
     - proved (framing; the payload words are not covered, see below)
     - 122 s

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
  from launch's own writes. Every other table field, the descriptor, the
  template words and the hold are free. The checksum unit, the late-field
  unit and the result queue are cut (their outputs are free), which
  widens the behaviours proved.
- ``coa_tx_arbiter``: the order and retransmit streams hold a stalled beat
  and keep tvalid up inside a frame, an order's first beat comes with
  ``order_wait`` high, and each background source sends only its own
  request types.
- ``coa_ctrl_counters``: no push meets a full queue, a timer event of a
  session comes only after its previous one was counted (both asserted
  in the bound checker), a host request is held until answered, and the
  host does not clear the watched word. Clears of other words are free.
- ``coa_rx_fifo``: a commit holds 1 to 1,460 bytes, its word count is
  the byte count rounded up to words, it fits ``free_words`` and
  ``packet_room``, and commits are at least 3 cycles apart (segments are
  16 cycles apart), so the registered room outputs have caught up.
- ``coa_timer_wheel``: the tick is 6 to 7 cycles (longer than a visit of
  both sessions' timers and a segment), segments are 16 cycles apart,
  state writes carry legal states, TIME_WAIT_TIME is 0 or 1, the
  configuration is constant, the first arm comes 3 cycles after reset at
  the earliest (configuration takes 3 cycles to reach the deadlines), and
  from the cycle the watched session enters TIME_WAIT no other event
  touches it until it fires. The state that the wheel reads from the
  session table is the last state written. The RTT estimator is cut.

Launch lemmas
~~~~~~~~~~~~~

The launch proof closes at depth 6 because the harness also proves about
fifty invariants of launch's slot state (prefixed ``lemma_``): at most one
open order, slots checked and loaded in trigger order, the loader's
position against the output register, the sequence number of each checked
slot against SND.NXT plus an older committed order of the same session,
and the tuser of every last beat against the slot's decision. They are
true of the RTL and are kept as assertions, so a change that breaks one
fails ``make formal``.

Bounded and open proofs
-----------------------

The timer wheel checks are bounded. The lower bound holds to depth 40,
which covers arms in the first microseconds after the settling cycles and
their expiries, but not the wrap of the 32 wheel slots or of the
deadlines. A full proof needs invariants over the deadlines and slot
bitmaps inside the wheel. The harness drives the wheel only through the
ports of ``coa_timer_wheel``, connects them by name (``.*``) and reads
every ``coa_timer_*.v`` file, so it does not depend on how the wheel is
split into modules.

The upper bound fails at depth 21. The task is marked ``expect fail``, so
``make formal`` passes while the failure stays (its status line reads
``DONE (FAIL, rc=0)``), and fails once the wheel no longer shows it; then
remove the mark. With the watched session also kept from being opened,
the shortest counterexample has a 6-cycle tick and TIME_WAIT_TIME 0
(taken as 1 us), session 0 watched, and only these inputs for it:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Input for session 0
     - TIME_NOW
   * - 0
     - reset
     - 0
   * - 1
     - state write to ESTABLISHED
     - 0
   * - 3
     - SND.NXT write (``nxt_wr_valid``)
     - 0
   * - 5
     - state write to TIME_WAIT, deadline 1
     - 0
   * - 6 to 20
     - none (traffic on session 1 only)
     - 1 to 3
   * - 21
     - no ``EXPIRE_TIME_WAIT`` for session 0 yet
     - 3

The expiry is more than 1 us late. A session never goes from ESTABLISHED
to TIME_WAIT within four cycles in the engine, so the case may need a
tighter contract rather than a change to the wheel, but it shows that the
timers armed by the earlier writes can hold back the TIME_WAIT expiry
beyond the bound of the specification.

The byte counters add 11-bit amounts from up to 27 places, and proving
that two such sums agree from one cycle to the next is beyond the
bit-level solvers within the time limit, while the unit-amount counters,
whose sums are small, close in seconds. The bound checker checks the same
conservation in every simulation for every counter.

The receive FIFO proof covers the packet queue, the read side and the
output buffer. The payload memory (fixed at 4 KiB behind the macro wrapper)
is cut, so its read data is free and the proof says nothing about the
payload words themselves, nor about the write side that realigns the
payload and places it behind the committed words. Those are checked in
simulation by the receive tests against the model.

Checker counterparts
--------------------

The concurrent versions differ from the proofs only where a proof watches
one freely chosen item, and the TIME_WAIT upper bound, which fails in the
proof and does not hold at the sped-up ticks of the tests, is left out of
simulation (``coa_timer_wheel_bound_checker`` checks the lower bound for
every session). In simulation the checkers follow every item
instead: ``coa_fifo_checker`` keeps a reference copy of the held words,
``coa_rx_fifo_checker`` keeps every committed packet until its last
beat, ``coa_launch_checker`` follows both order slots and takes the sequence
number from the frame's own beats, and ``coa_ctrl_counters_checker`` keeps
the amount owed to every counter word, asserts that an increment is
issued only when owed, that nothing is owed once the queues and timer bits
are empty, and that every read and increment starts from the newest value
of its word.
