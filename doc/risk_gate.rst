Risk gate specification
=======================

The risk gate ``coa_risk_gate`` checks every order of an order engine
against pre-trade limits before the engine may commit it. The strategy's
trigger and late-field buses go to the engine and to the gate alike, and
the gate only observes them, so it adds no cycle to the engine's trigger
latency or to any late-field deadline. The strategy's commit and abort
strobes go to the gate alone, and the gate drives the engine's decision
port. An order reaches the wire complete only if the gate forwards its
commit. The engine's order results go to the strategy and to the gate.

The gate works in front of any engine that keeps the contract given
below, the Coari-TOE among them. Everything seen at its ports and
registers is specified here, and the reference model and the tests are
written from it.

.. code-block:: text

                 trigger, late fields (to the engine and the gate)
   strategy ---------+-------------------------------------> engine
      |              |                                       |  ^
      | commit,      v                                       |  |
      | abort   +----------------+   commit, abort           |  |
      +-------->| coa_risk_gate  |---------------------------+--+
                |                |<---- results -------------+
      <---------|  verdicts, irq |<---- trigger ready, reset -+
                +-------^--------+
                        | AXI4-Lite

Clock, reset and builds
-----------------------

Every port is synchronous to ``clk``, the engine's clock (322.265625
MHz, 3103 ps). ``rst`` is the gate's own synchronous active-high reset.
``engine_rst`` is the engine's reset, which the gate observes.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
     - Meaning
   * - ``SESSION_WIDTH``
     - 6 (64 sessions)
     - 2 (4 sessions)
     - session index width, as in the engine build
   * - ``TEMPLATE_WIDTH``
     - 5 (32 templates)
     - 3 (8 templates)
     - templates per session, as in the engine build
   * - ``INSTRUMENT_WIDTH``
     - 8 (256 instruments)
     - 4 (16 instruments)
     - instrument index width

``rtl/coa_risk_gate_large.f`` and ``rtl/coa_risk_gate_small.f`` select
the builds.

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
     - Clock and the gate's synchronous active-high reset.
   * - ``engine_rst``
     - in
     - 1
     - The engine's synchronous reset, observed.
   * - ``s_trig_valid``, ``s_trig_ready``
     - in
     - 1, 1
     - The strategy's trigger valid and the engine's trigger ready,
       both observed. A cycle in which both are high is a trigger
       handshake, cycle 0 of the order.
   * - ``s_trig_session``, ``s_trig_template``
     - in
     - ``SESSION_WIDTH``, ``TEMPLATE_WIDTH``
     - Session and template of the order. They address the descriptor
       memory in cycle 0, so these ports have an input delay budget of
       half a clock period, as in the engine.
   * - ``s_field_valid``, ``s_field_offset``, ``s_field_data``
     - in
     - 1, 9, 32
     - Late field, observed: 4 bytes at frame byte offset B =
       ``s_field_offset``, with ``s_field_data[7:0]`` at byte B.
   * - ``s_decision_commit``, ``s_decision_abort``
     - in
     - 1, 1
     - The strategy's decision strobes. Both high together count as an
       abort.
   * - ``m_decision_commit``, ``m_decision_abort``
     - out
     - 1, 1
     - Decision strobes to the engine (see Port timing).
   * - ``s_result_valid``, ``s_result_code``, ``s_result_session``,
       ``s_result_seq``, ``s_result_length``
     - in
     - 1, 4, ``SESSION_WIDTH``, 32, 9
     - The engine's order results, observed.
   * - ``m_verdict_valid``, ``m_verdict_code``, ``m_verdict_session``,
       ``m_verdict_template``
     - out
     - 1, 4, ``SESSION_WIDTH``, ``TEMPLATE_WIDTH``
     - One verdict per order that the gate decides, with no
       backpressure.
   * - ``s_axil_*``
     - in/out
     - 20-bit address, 32-bit data
     - AXI4-Lite configuration port (AW, W, B, AR, R channels, no PROT).
   * - ``irq``
     - out
     - 1
     - Level interrupt (see Events and interrupt).

Port timing
~~~~~~~~~~~

Every output comes from a flop, with two exceptions, each one gate level
after its flop:

* ``m_decision_commit`` is the commit flop with a same-cycle late field
  on a checked value masked out. It depends combinationally on
  ``s_field_valid`` and ``s_field_offset``, and structurally also on
  ``s_trig_valid`` and ``s_trig_ready``, a path that is never sensitized
  because the engine's trigger ready is low while the gate holds a
  commit.
* ``m_decision_abort`` is the abort flop or, during the drain after the
  gate's reset, the inverse of ``s_trig_ready``. It depends
  combinationally on ``s_trig_ready``.

Both decision outputs are also held low combinationally in every cycle
in which ``rst`` or ``engine_rst`` is high. These paths are timed with
the same input and output delays as every other port, 20% of the period
each. The engine must take its decision
inputs into flops, and its trigger ready must come from flops through at
most a few gates and must not depend combinationally on its decision
inputs. The loop from the engine's ready through the gate's drain abort
back into the engine is timed only when both blocks are timed together.

Engine contract
---------------

The gate relies on these rules of the engine's order port, all of which
the Coari-TOE keeps:

* At most one order is open (undecided). The trigger ready is low while
  an order is open, so a trigger handshake is always a new order. For an
  order not yet decided by the end of cycle 2, the trigger ready in
  cycle 3 is high exactly when the order was refused.
* A late field and a decision in one cycle are both applied, the field
  first. A late field or decision in a trigger handshake cycle applies
  to the new order. A decision with no open order is dropped.
* A refused trigger takes no decision, and decisions given to it in
  cycles 0 to 2 are discarded. Its refusal result is issued in cycle 3,
  or later behind older results.
* Every trigger handshake yields exactly one final result: a refusal
  (codes 2 to 6), ``COMMITTED`` (0) or ``ABORTED`` (1). Final results of
  accepted orders come in trigger order, and refusals in the order of
  the refused triggers. Forced-abort results (codes 8 to 14) are not
  final. A final result of an accepted order comes after its decision.
* A commit is in time up to the cycle in which the order's last beat is
  loaded. Otherwise the engine aborts the order (``FORCED_UNDECIDED``)
  and still consumes the decision when it comes.
* The engine holds at most two accepted orders in flight, one on the
  line and one staged, and takes a trigger only when no order is open
  and the staging slot is free. An order frame has at least 14 beats,
  and a final result comes at most 5 cycles after the later of the
  decision and the last beat's transfer.
* While the engine is in reset its trigger ready is low. A reset ends
  every order in flight without a result.

Descriptors
-----------

Each (session, template) has a descriptor that says where the order's
price and quantity are and how to read them:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - valid
     - the descriptor may be used
   * - instrument
     - the instrument whose limits and exposure apply
   * - side
     - 0 buy, 1 sell
   * - big endian
     - 0: the byte at the lowest frame offset is the least significant
       byte of a value; 1: it is the most significant
   * - price offset, quantity offset
     - frame byte offset of the first of the value's four bytes, 0 to
       511
   * - price constant, quantity constant
     - 0: the value comes from a late field at the offset; 1: the value
       is the descriptor's constant
   * - price word, quantity word
     - the four bytes that the template holds at the offset, lane 0
       first, as in a late field

Both values are 32-bit unsigned integers. The same byte-order rule turns
a late field's data and a constant word into a value, so a descriptor
can hold the template's own word unchanged.

A late field supplies a value only when its offset equals the value's
offset exactly. The last such field applied to the order counts. A field
touches a value when any of its four bytes falls on one of the value's
four bytes. A field that touches a late-sourced value at another offset,
or touches a constant value at all, makes the order fail with ``FIELD``,
because the engine would send bytes that the gate never checked. That
failure stays for the rest of the order.

The descriptor is read once, at the trigger, and the order keeps its
copy. The instrument limits of the descriptor's instrument and the
session limits of the trigger's session are read with it. A table write
while an order runs affects only later orders.

Checks
------

The first failing check, in this order, gives the verdict code:

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Fails when
   * - 1
     - ``DISABLED``
     - the gate is not enabled, or the global kill is set
   * - 2
     - ``SESSION_KILLED``
     - the session's kill bit is set
   * - 3
     - ``NO_DESCRIPTOR``
     - the descriptor is not valid
   * - 4
     - ``INSTRUMENT_BLOCKED``
     - the instrument is not enabled
   * - 5
     - ``RATE``
     - the session's bucket holds less than one token
   * - 6
     - ``FIELD``
     - a late-sourced value was never written, or a field touched a
       value without supplying it
   * - 7
     - ``QUANTITY``
     - quantity is 0 or above the instrument's maximum order quantity
   * - 8
     - ``PRICE``
     - price below the instrument's low price or above its high price
   * - 9
     - ``NOTIONAL``
     - price x quantity above the instrument's maximum order notional
   * - 10
     - ``POSITION``
     - the side's open exposure plus the quantity above the side's
       position limit
   * - 11
     - ``CREDIT``
     - the session's used notional plus price x quantity above the
       session's credit

Code 0 is ``PASS`` and code 12 ``STRATEGY_ABORT``, the verdict of an
order that the strategy aborted and no trigger-time check failed. Codes
13 to 15 are not used.

The trigger-time checks, ``DISABLED`` to ``RATE``, use the state at the
trigger. The enable, global kill and session kill bits and the rate
bucket are those held in cycle 1, and the descriptor valid bit and the
instrument enable bit are those read with the descriptor. When one of
them fails, the gate forwards an abort in cycle 4, whatever the
strategy does.

The other checks are evaluated again in every cycle. The enable, kill
and session kill bits are also part of every evaluation, so a kill or a
disable reaches an order whose commit is still held. Every product and
sum is formed wide enough for its operands (64 bits for price x
quantity, 66 bits signed for the position and credit sums), so no
overflow can turn a failure into a pass.

Evaluation timing
~~~~~~~~~~~~~~~~~

The gate keeps the open order's price, quantity and field state in
registers. The state after every field of cycles 0 to t - 1 is held in
cycle t for t >= 2. Fields of cycles 0 and 1 are all held from cycle 2,
because the descriptor arrives in cycle 1.

Each field that touches a price or quantity byte increments the order's
field version. Evaluation E(t) starts in cycle t (t >= 2) from the
values, version and limits held in cycle t, reads the open exposure and
used notional in cycle t + 3, and gives its verdict in cycle t + 6. A
verdict is current in cycle R when it comes from an evaluation of the
same order and its version equals the version held in cycle R. No
verdict of an order is ready before its cycle 8, so a verdict of the
previous order is never current. The version is 4 bits and wraps. At
most 6 fields can land between the start of an evaluation and its
verdict, so a wrapped version is never taken for the current one.

The verdict for a field presented in cycle F >= 2 is therefore ready in
cycle F + 7, and the verdict for fields in cycles 0 and 1, or for an
order with no late field, in cycle 8. The verdict is ready at most 8
cycles after the last checked field.

Decisions
---------

The gate forwards exactly one decision to the engine for each accepted
order, and none for a refused one. No decision is forwarded before cycle
4 of an order. In cycle 3 the engine may have refused the order and
taken the next trigger, which would take the decision as its own, and a
decision forwarded earlier would hide a refusal. For every undecided
order the trigger ready in cycle 3 then tells the two apart: low means
accepted and still open, high means refused.

An order is open at the gate from its handshake until the gate forwards
its decision, or until cycle 3 shows that it was refused. A strategy
decision applies to the newest order, if that order is open and the
strategy has not yet decided it. A decision in a handshake cycle applies
to the new order. Any other strategy decision is dropped and counted
(``DECISION_DROPS``). A decision given in cycles 0 to 2 of an order that
turns out refused is discarded without a count, as the engine does, and
a decision in cycle 3 of a refused order with no handshake in that
cycle is dropped and counted. A decision in the cycle in which the gate
forwards the order's decision still applies to that order and is not
counted. Late fields apply to the open order in the same
way, and fields with no open order are ignored. A field in cycle 3 of a
refused order, with no handshake in that cycle, is ignored.

For an accepted order, with a strategy decision presented in cycle c,
the decision forwarded to the engine is:

.. list-table::
   :header-rows: 1

   * - Case
     - Forwarded decision
     - Cycle
     - Verdict code
   * - a trigger-time check fails
     - abort
     - 4
     - the failing check
   * - strategy abort
     - abort
     - max(c + 1, 4)
     - ``STRATEGY_ABORT``
   * - strategy commit, current verdict passes
     - commit
     - the first cycle t >= max(c + 1, 4) in which the commit flop is
       set and no late field touches a checked value
     - ``PASS``
   * - strategy commit, current verdict fails
     - abort
     - the first cycle t >= max(c + 1, 4) in which the abort flop for a
       failing check is set
     - the failing check
   * - strategy commit, gate disabled or killed before the commit is
       forwarded
     - abort
     - the first cycle t >= max(c + 1, 4) after a cycle in which the
       gate is disabled or killed for the order's session
     - ``DISABLED`` or ``SESSION_KILLED``

The commit flop is set at the end of cycle t - 1 when the strategy has
committed (in cycle t - 1 or earlier), the order is open and no decision
of it is forwarded in cycle t - 1, the verdict of cycle t - 1 is current
and passes, no field in cycle t - 1 touches a checked value, and the
gate is enabled with neither the global kill nor the order's session
kill set in cycle t - 1. The abort flop for a failing check is set in
the same way with a current failing verdict, so a field in cycle t - 1
that touches a checked value also keeps it from being set. A kill or a
disable also stops a commit that the gate still holds: when the
strategy has committed and the gate is disabled or killed for the
order's session in cycle t - 1, the abort flop is set instead, with the
code ``DISABLED`` or ``SESSION_KILLED``, whatever the verdict and
whatever field comes in cycle t - 1, unless a trigger-time check failed
(see Where requests meet). A field in cycle t that touches a
checked value masks the commit on the port in cycle t (the engine would
apply that field first) and changes the version, so the commit waits for
the new version's verdict. When the strategy commits after a current
verdict is already ready, the commit is forwarded in cycle c + 1.

A commit is therefore forwarded no later than cycle max(c + 1, F + 8, 9)
for a last checked field in cycle F, when the verdict passes and stays
current. It is in time for the engine when the strategy commits by cycle
L - 1, the last checked field comes by cycle L - 8 and L >= 9, where L
is the cycle in which the order's last beat is loaded. Note that the
bare engine also takes a commit in cycle L, which the gate forwards one
cycle late. The next trigger can come only after the forwarded decision,
so orders fill the line back to back when each frame is longer than the
time from its trigger to its forwarded decision (9 cycles with early
commits, 30 beats for a 64-byte order).

``m_verdict_*`` gives the order's verdict in the cycle after its decision
is forwarded: the code, the order's session and its template. Refused
orders and the aborts of the drain get no verdict.

Exposure, used notional and tokens
----------------------------------

The gate keeps the open exposure in quantity of every instrument and
side, and the used notional of every session, as 64-bit signed values.
A forwarded commit adds the order's quantity to the exposure of its
instrument and side and its notional (price x quantity) to its session's
used notional, and takes one token from its session's bucket. A final
result other than ``COMMITTED`` for an order whose commit was forwarded
undoes all three: the quantity and notional are subtracted and the token
is given back. Software adjusts either value by a signed delta through
the adjustment registers, so that it can apply fills, cancels and
end-of-day resets without a lost update. Every update saturates at
-2^63 and 2^63 - 1. An update that saturates is not restored exactly by
its undo, which can only happen when adjustments have driven a value
near those limits.

Update order
~~~~~~~~~~~~

The exposure store takes at most one update per cycle, in this order of
priority:

#. In cycle 1 of an order it takes no update. That cycle reads the
   order's exposure and used notional.
#. The commit add of a commit forwarded in the previous cycle.
#. The oldest waiting undo. An undo waits from the cycle after the
   final result that causes it.
#. A waiting adjustment. An adjustment waits from the cycle after the
   write handshake of ``ADJUST_COMMAND``.

A commit add never meets cycle 1 of an order, because the engine takes
no trigger while the order is open, so no update is lost or delayed
without bound. The token of a commit add or an undo is taken or given in
the same cycle in which the store takes the update.

A verdict ready in cycle R sees exactly the updates that the store took
in cycle R - 5 or earlier.

Rate buckets
~~~~~~~~~~~~

Each session has a token bucket with a rate (``RATE``, 1/256 token per
microsecond) and a burst (``BURST``, whole tokens). Tokens are kept in
units of 1/256 token. The bucket refills from a fractional 1 us tick like
the engine's: a phase accumulator adds ``TICK_INCREMENT`` every cycle and
a cycle in which the sum reaches ``TICK_MODULUS`` is a tick cycle, in
which the modulus is subtracted. After a tick in cycle T, a refill pass
visits session s in cycle T + 1 + s and adds its rate, capped at 256 x
burst. A give is also capped at 256 x burst. A take, a give and a
visit of one session in one cycle are all applied: the visit's rate and
the give are added and capped at 256 x burst, and then the take
subtracts 256, never below zero. A rate or burst write is used by gives
from the cycle after it lands and by refill visits from the second
cycle after it. A lower burst therefore trims a fuller bucket at its
session's next visit or give. When a visit and a give of one session
meet in the cycle after a burst write lands, the visit's rate is capped
at the old burst and the give at the new one. A tick needs at least
2^SESSION_WIDTH cycles per microsecond. With fewer, a tick during a pass
starts a new pass when the current one ends, and further ticks in that
pass are lost, so refill is slower than the rates say, never faster.

Tracker
-------

The gate keeps a record of every order whose final result has not come:
the open order and the decided ones. A final ``COMMITTED`` or
``ABORTED`` result is matched to the oldest record of an accepted order
whose decision the gate has forwarded. When the oldest accepted record
is still undecided, the result cannot be its own, so it is dropped,
counted in ``RESULT_DROPS`` with the ``RESULT_DROP`` event, and sets the
``MISMATCH`` event, and the
open order keeps its record and still gets its decision.
A refusal is matched to the oldest record marked refused, which can be
an order marked in the same cycle. A result with no record to match is
dropped and counted (``RESULT_DROPS``), and forced-abort results and
unknown codes are only counted. A ``COMMITTED`` result for an order
whose commit was not forwarded, or a final result whose session is not
its record's, is matched and sets the ``MISMATCH`` event. The
sequence number and length of a result are not used. A record counts as
accepted or refused from cycle 3 of its order, so a result in cycles 0
to 2 of an order whose record is the only one finds no record.

The tracker holds four records. The bound follows from the engine
contract. The engine holds at most two accepted orders in flight, one on
the line and one staged, and with a staged order it takes no trigger.
An order aborted before its second beat sends one beat, so two finished
accepted orders can await their results together (an order on the line
held by MAC backpressure, and the staged one aborted behind it, whose
single beat follows in the next cycle). Their results come within 5
cycles of those beats, and a new order can be taken only when the
staging slot is free. Refused orders appear only with the slot free, a
refusal comes within cycle 6 of its order, and the next trigger comes in
cycle 3 at the earliest, so at most two refused orders await their
results. Working these together, four records are reached (two finished
accepted orders, two refused ones) and a fifth trigger cannot come
before one of them has its result. A record freed by a result in a
cycle can take a new order in the same cycle. With 64-byte orders at
line rate three records are in use.

Reset and the drain
-------------------

A reset of the gate clears the enable and kill bits, the events, every
descriptor valid bit, every instrument enable bit, the tokens, the
counters and the records at once. The exposure store clears every exposure and used
notional in the 2 x 2^INSTRUMENT_WIDTH cycles that follow the reset, one
entry per cycle, and adjustments and host reads of the store wait for
that. An AXI4-Lite transfer in progress when the reset comes is
dropped without its response, and a write that has not landed by then
(see Register map) is dropped with it. Descriptor words, instrument
limits, credits, rates and bursts keep their memory contents. While ``rst`` is
high the AXI4-Lite readies are low and both decision outputs are low,
and in the first cycle after it every ready is still low.

An order that the engine accepted before the gate's reset would stay
open for ever, because the engine waits for its decision even after a
forced abort. So from the first cycle after its reset until it first
sees ``s_trig_ready`` high, the gate drains: it presents an abort in
every cycle in which ``s_trig_ready`` is low, which never meets a
trigger handshake. The engine consumes one and drops the rest. A
handshake in the cycle that ends the drain is the first order the gate
tracks.

Results of orders from before the reset have no record, or could be
matched to the record of a new order. The gate tells you when they are
over with the ``SETTLED`` status bit. It is set when the drain and the
store's clear have ended and then ``SETTLE_TIME`` cycles have passed
with no trigger handshake. Each handshake restarts the count. The
enable bit takes effect only while ``SETTLED`` is set. Before ``SETTLED``
every order is aborted in cycle 4 with ``DISABLED``, no commit is
forwarded and no undo arises, so a result matched to the wrong record
changes only the counters, and every record is freed by the time the
count ends. Precisely, ``SETTLED`` is set in cycle t + 1 when cycles t -
``SETTLE_TIME`` + 1 to t had no drain, no clear and no trigger
handshake. With ``SETTLE_TIME`` at 0, ``SETTLED`` is set in the cycle
after the first cycle with no drain and no clear. Once set, it stays set
until the next reset of the gate, and an engine reset does not clear
it. The rule holds
when every order has its result within ``SETTLE_TIME`` cycles of its
handshake, and every order from before the reset within ``SETTLE_TIME``
cycles of the drain's end. A Coari-TOE order can wait behind one
background frame of up to 380 beats and then send its own of up to 78,
about 460 cycles while the MAC is ready, so the reset value of 1,024
leaves over 500 cycles for MAC backpressure. A MAC that pauses longer
breaks the rule, and a result of an old order could then be matched to a
new order's record. Set ``SETTLE_TIME`` above the longest pause your MAC
can apply (a full 802.3 pause of 65,535 quanta is about 1.1 million
cycles), or make sure by other means, such as the engine's own counters,
that the engine has no order in flight before you enable the gate. After a reset of
the gate alone, pause the strategy's triggers, wait for ``SETTLED``, and
then enable the gate.

When the engine resets, its orders in flight send nothing and yield no
result. In every cycle in which ``engine_rst`` is high the gate drops
every record and the open order, forwards nothing, drops a strategy
decision (counted) and sets the ``ENGINE_RESET`` event. Updates that are
already caused are still applied: the commit add of a commit forwarded
in the cycle before, and undos that wait in the store. The exposure,
used notional and tokens that dropped orders added are kept, which can
only overstate them, and you correct them with adjustments.

Register map
------------

Registers are 32 bits wide and must be written with all four strobes
set. The port serves one transfer at a time and raises ``awready`` and
``wready`` together, so AW and W are always accepted in the same cycle,
which is the write handshake. A transfer ends with its B or R handshake
before the port accepts the next one.

A write with any strobe clear, or a read or write of a session,
template or instrument that the build does not have, is answered
``SLVERR`` and has no effect. Addresses of sessions 64 and above and of
instruments 256 and above, which no build has, are reserved. Reserved
addresses answer ``OKAY``, and they and unused bits read zero. Writes to
them and to read-only registers have no effect.

A register write takes effect in the cycle after its write handshake.
A table write lands in the first cycle from then on in which its memory
is free, and reads from the next cycle on see it. The trigger's
descriptor read in cycle 0 and the limit reads in cycle 1 come first,
so a table access waits at most 2 cycles, and an access of the
exposure store at most 16 cycles, outside the clear after reset. The
write response follows the write.

``ADJUST_DELTA_LO`` and ``ADJUST_DELTA_HI`` are plain registers, and
``ADJUST_COMMAND`` uses both as they are. Every other 64-bit register is
written low word first. The low word is held and
written together with the high word, so an order never sees half of a
new value. There is one held low word for each kind of register (the
maximum notional and the credit), whatever entry it was written to, so
write the two words of one register back to back. Reading the low word
of a 64-bit value captures its high word, and the next read of that high
word returns the captured half. One high word is held at a time, and
reading another low word replaces it. The adjustment delta words are
read as they stand.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Content
   * - ``0x00000``
     - ``ID``
     - RO
     - ``0x434F5247``
   * - ``0x00004``
     - ``BUILD``
     - RO
     - [7:0] sessions, [15:8] templates per session, [31:16]
       instruments
   * - ``0x00010``
     - ``CONTROL``
     - RW
     - [0] enable, [1] global kill (reset 0)
   * - ``0x00014``
     - ``STATUS``
     - RO
     - [0] draining, [1] settled, [2] enabled (enable and settled),
       [3] clearing
   * - ``0x00018``
     - ``SETTLE_TIME``
     - RW
     - [23:0] quiet cycles before ``SETTLED`` (reset 1024)
   * - ``0x0001C``
     - ``TICK_INCREMENT``
     - RW
     - [15:0] phase added per cycle (reset 64)
   * - ``0x00020``
     - ``TICK_MODULUS``
     - RW
     - [15:0] phase of one microsecond (reset 20625), above
       ``TICK_INCREMENT``
   * - ``0x00024``
     - ``EVENTS``
     - RW1C
     - sticky events (see Events and interrupt)
   * - ``0x00028``
     - ``IRQ_ENABLE``
     - RW
     - events that raise ``irq`` (reset 0)
   * - ``0x0002C``
     - ``COUNTER_CLEAR``
     - WO
     - writing 1 to bit 0 clears every counter
   * - ``0x00030``
     - ``SESSION_KILL_LO``
     - RW
     - kill bits of sessions 0 to 31 (reset 0)
   * - ``0x00034``
     - ``SESSION_KILL_HI``
     - RW
     - kill bits of sessions 32 to 63 (reset 0)
   * - ``0x00040``
     - ``ADJUST_TARGET``
     - RW
     - [31] 0 exposure, 1 used notional; [8:0] index, 2 x instrument +
       side for an exposure, the session for a used notional
   * - ``0x00044``
     - ``ADJUST_DELTA_LO``
     - RW
     - low word of the signed 64-bit delta
   * - ``0x00048``
     - ``ADJUST_DELTA_HI``
     - RW
     - high word of the signed 64-bit delta
   * - ``0x0004C``
     - ``ADJUST_COMMAND``
     - WO
     - any write adds the delta to the target; the write response
       comes after the store has taken it
   * - ``0x00100 + 4 k``
     - ``VERDICT_COUNT`` k
     - RO
     - verdicts with code k, k = 0 to 12
   * - ``0x00140``
     - ``RESULT_COMMITTED``
     - RO
     - ``COMMITTED`` results
   * - ``0x00144``
     - ``RESULT_ABORTED``
     - RO
     - ``ABORTED`` results
   * - ``0x00148``
     - ``RESULT_REFUSED``
     - RO
     - refusals (codes 2 to 6)
   * - ``0x0014C``
     - ``RESULT_FORCED``
     - RO
     - forced aborts (codes 8 to 14)
   * - ``0x00150``
     - ``RESULT_OTHER``
     - RO
     - results with codes 7 and 15
   * - ``0x00160``
     - ``DECISION_DROPS``
     - RO
     - strategy decisions with no open order
   * - ``0x00164``
     - ``RESULT_DROPS``
     - RO
     - final results with no record
   * - ``0x00168``
     - ``UNDOS``
     - RO
     - undos taken by the store
   * - ``0x0016C``
     - ``TRIGGERS``
     - RO
     - trigger handshakes tracked
   * - ``0x10000 + 0x200 s + 0x10 t``
     - ``DESC_CONTROL``
     - RW
     - [8:0] price offset, [17:9] quantity offset, [25:18] instrument,
       [26] side, [27] big endian, [28] price constant, [29] quantity
       constant, [31] valid
   * - ``+ 0x4``
     - ``DESC_PRICE_WORD``
     - RW
     - price word
   * - ``+ 0x8``
     - ``DESC_QUANTITY_WORD``
     - RW
     - quantity word
   * - ``0x20000 + 0x20 i``
     - ``INSTR_ENABLE``
     - RW
     - [0] instrument enabled (reset 0)
   * - ``+ 0x04``
     - ``INSTR_MAX_QUANTITY``
     - RW
     - maximum order quantity
   * - ``+ 0x08``
     - ``INSTR_PRICE_LOW``
     - RW
     - lowest price allowed
   * - ``+ 0x0C``
     - ``INSTR_PRICE_HIGH``
     - RW
     - highest price allowed
   * - ``+ 0x10``, ``+ 0x14``
     - ``INSTR_MAX_NOTIONAL_LO``, ``_HI``
     - RW
     - maximum order notional, 64 bits
   * - ``+ 0x18``
     - ``INSTR_BUY_LIMIT``
     - RW
     - buy position limit
   * - ``+ 0x1C``
     - ``INSTR_SELL_LIMIT``
     - RW
     - sell position limit
   * - ``0x30000 + 0x20 s``
     - ``SESSION_CREDIT_LO``
     - RW
     - low word of the credit
   * - ``+ 0x04``
     - ``SESSION_CREDIT_HI``
     - RW
     - [30:0] high bits of the credit
   * - ``+ 0x08``
     - ``SESSION_RATE``
     - RW
     - [15:0] refill in 1/256 token per microsecond
   * - ``+ 0x0C``
     - ``SESSION_BURST``
     - RW
     - [15:0] bucket size in tokens
   * - ``+ 0x10``
     - ``SESSION_TOKENS``
     - RO
     - [23:0] tokens in 1/256 token
   * - ``+ 0x14``, ``+ 0x18``
     - ``SESSION_USED_LO``, ``_HI``
     - RO
     - used notional, signed 64 bits
   * - ``0x40000 + 0x10 i + 0x8 side``
     - ``EXPOSURE_LO``
     - RO
     - low word of the open exposure
   * - ``+ 0x4``
     - ``EXPOSURE_HI``
     - RO
     - high word of the open exposure

Writing ``DESC_CONTROL`` sets or clears the valid bit with bit 31, so
write both words of a descriptor before its control word. A
``DESC_CONTROL`` write whose instrument field names an instrument that
the build does not have, or an ``ADJUST_TARGET`` write whose index names
an exposure or session that the build does not have, is answered
``SLVERR`` and has no effect.

Counters are 32 bits and wrap. A counter read counts the events up to
two cycles before its read handshake. ``COUNTER_CLEAR`` removes the
events up to the cycle before its write handshake, and events from the
handshake cycle on are counted. Events are taken in these cycles:

.. list-table::
   :header-rows: 1

   * - Counters
     - Event cycle
   * - ``VERDICT_COUNT``
     - the verdict's ``m_verdict_valid`` cycle
   * - ``RESULT_COMMITTED``, ``RESULT_ABORTED``, ``RESULT_REFUSED``,
       ``RESULT_FORCED``, ``RESULT_OTHER``
     - the result's ``s_result_valid`` cycle
   * - ``TRIGGERS``
     - the trigger handshake
   * - ``DECISION_DROPS``
     - the dropped decision's cycle
   * - ``RESULT_DROPS``
     - the dropped result's ``s_result_valid`` cycle
   * - ``UNDOS``
     - the cycle in which the store takes the undo

Credits, rates and bursts keep their contents across a reset, and the
valid and enable bits do not, so the gate fails closed until you write
them again. After power-up, descriptor words, limits, credits, rates and
bursts hold no defined value until you write them, so write every one
that an enabled descriptor or session uses before you enable the gate.

Events and interrupt
~~~~~~~~~~~~~~~~~~~~

``EVENTS`` holds sticky bits, set by events and cleared by writing 1 to
them. A write of 1 to a bit clears the events up to the cycle before its
write handshake, and an event in the handshake cycle leaves the bit set.
``irq`` is high while any bit of ``EVENTS`` that ``IRQ_ENABLE`` enables
is set, one cycle after the bit.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set by
     - Event cycle
   * - 0
     - ``RESULT_DROP``
     - a final result with no record
     - the result's ``s_result_valid`` cycle
   * - 1
     - ``DECISION_DROP``
     - a strategy decision with no open order
     - the decision's cycle
   * - 2
     - ``MISMATCH``
     - a result that contradicts its record
     - the result's ``s_result_valid`` cycle
   * - 3
     - ``REJECT``
     - a verdict with a failing check (codes 1 to 11)
     - the verdict's ``m_verdict_valid`` cycle
   * - 4
     - ``ENGINE_RESET``
     - the engine's reset
     - each cycle in which ``engine_rst`` is high and ``rst`` is low

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - late field and strategy decision in one cycle
     - The field is applied first, then the decision.
   * - late field on a checked value and the forwarded commit in one
       cycle
     - The commit is masked and waits for the new version's verdict.
   * - commit add and undo in one cycle
     - The commit add is taken first and the undo in a later cycle.
   * - undo or commit add and an adjustment
     - The adjustment waits (see Update order).
   * - adjustment and a running check
     - Verdicts ready 5 cycles or more after the store takes it see it.
   * - host table write and a trigger in its write handshake cycle or up
       to 2 cycles later
     - A trigger in the handshake cycle reads the old values. A trigger 1
       cycle later reads the old descriptor, because its descriptor read
       comes first, and the new instrument limits, instrument enable and
       session credit. A trigger 2 or more cycles later reads the new
       values.
   * - rate or burst write while the tick runs
     - The write never waits, so it lands in the cycle after its write
       handshake. Gives and refill visits then use it as Rate buckets
       gives.
   * - ``TICK_MODULUS`` written below the current phase
     - The tick rule of Rate buckets gives a tick in every cycle, the
       phase falling by the modulus less the increment each time, until
       the phase plus the increment is below the modulus. Refill passes
       follow one another without a gap while these ticks last, so the
       buckets can be refilled faster than their rates say.
   * - host write of a limit while an order runs
     - The order keeps the copy it read at the trigger.
   * - kill, disable or enable while an order runs
     - A held commit becomes an abort in the cycle after the first cycle
       in which the new bits are held, and evaluations starting from that
       cycle see them.
   * - trigger-time failure and a kill or disable in cycle 2 or 3
     - The abort of cycle 4 carries the failing trigger-time check's
       code.
   * - result and trigger handshake in one cycle
     - Both are taken. A record freed by the result can hold the new
       order.
   * - refusal in cycle 3 of the order marked refused in that cycle
     - The refusal is matched to it when no older record is marked
       refused.
   * - gate reset and an open engine order
     - The drain aborts it (see Reset and the drain).
   * - engine reset and records
     - The records and the open order are dropped, the exposure kept.
   * - strategy decision after the gate has forwarded the order's
       decision
     - Dropped and counted, unless it is in a handshake cycle.
