Risk gate unit interfaces
=========================

The top level ``coa_risk_gate`` connects seven units, and every port
between them has the contract given here. The behaviour seen at the
gate's ports is given in the risk gate specification, which takes
precedence. Field positions and codes are those of
``rtl/coa_risk_defs.vh``.

.. code-block:: text

       trigger, fields, decisions, results            AXI4-Lite
              |                                           |
   +----------v-----------+  verdict   +-------------+  +-v-------------+
   |    coa_risk_track    |<-----------| coa_risk_check|<-| coa_risk_regs |-- irq
   | records, forwarding  |            +-------------+  +---------------+
   +--+-------+-------+---+              ^    ^    ^       |   |   |
      |       |       | commit add, undo |    |    |       |   |   |
      |  +----v-------v----+  view       |    |    |       |   |   |
      |  |coa_risk_exposure|-------------+    |    |       |   |   |
      |  +--------+--------+                  |    |       |   |   |
      |           | take, give                |    |       |   |   |
      |  +--------v--------+  rate ok         |    |       |   |   |
      |  |  coa_risk_rate  |------------------+    |       |   |   |
      |  +-----------------+                       |       |   |   |
      |  +-----------------+  context              |       |   |   |
      +->| coa_risk_tables |-----------------------+       |   |   |
      |  +-----------------+                               |   |   |
      |  +-----------------+  values, touch                |   |   |
      +->| coa_risk_fields |------> check, track           |   |   |
         +-----------------+       host access: tables, exposure, rate

All units run on ``clk`` with the gate's synchronous active-high
``rst``. Strobes named ``*_valid`` without a ready are one-cycle pulses.
Every output comes from a register unless its contract says it is
combinational. ``S``, ``T`` and ``I`` stand for ``SESSION_WIDTH``,
``TEMPLATE_WIDTH`` and ``INSTRUMENT_WIDTH``.

Order timing
------------

Cycle 0 is a trigger handshake (``s_trig_valid && s_trig_ready``). Units
see the order in these cycles:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Unit
     - Action
   * - 0
     - tables
     - descriptor RAM and valid bit addressed from the trigger ports
   * - 0
     - track
     - ``order_start`` high (combinational), record taken
   * - 1
     - tables
     - ``desc_*`` out of the RAM (combinational), instrument limit and
       credit RAMs addressed
   * - 1
     - exposure
     - base read of (instrument, side) and session, no update taken
   * - 1
     - rate
     - bucket of the trigger's session compared with one token
   * - 2
     - tables
     - ``ctx_*`` registered: descriptor copy, limits, credit
   * - 2
     - fields
     - values held with every field of cycles 0 and 1 applied
   * - 2
     - check
     - first evaluation E(2) starts
   * - 3
     - check
     - ``early_*`` registered: result of the trigger-time checks
   * - 3
     - track
     - ``s_trig_ready`` tells refused from accepted
   * - 4
     - track
     - first cycle in which a decision can be forwarded
   * - 8
     - check
     - verdict of E(2)

Order tracker
-------------

``coa_risk_track`` follows handshakes, strategy decisions and results,
holds the records, forwards decisions and issues undos. It owns the
drain after reset and the top-level decision and verdict ports.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Contract
   * - ``engine_rst``, ``s_trig_*``, ``s_decision_*``, ``s_result_valid``,
       ``s_result_code``
     - in
     -
     - top-level ports
   * - ``m_decision_commit``, ``m_decision_abort``, ``m_verdict_*``
     - out
     -
     - top-level ports, with the port timing of the specification
   * - ``order_start``
     - out
     - 1
     - combinational: a tracked handshake in this cycle (not in reset,
       not draining, ``engine_rst`` low)
   * - ``order_open``
     - out
     - 1
     - combinational: a late field in this cycle applies to the open
       order (handshake cycle included, cycle 3 of a refused order
       excluded)
   * - ``s_result_session``
     - in
     - S
     - top-level port, compared with the record's session
   * - ``cfg_enabled``, ``cfg_kill``, ``cfg_session_kill``
     - in
     - 1, 1, 2^S
     - from regs, live: a disable or kill stops a held commit
   * - ``field_touch``
     - in
     - 1
     - from fields, combinational: this cycle's field touches a checked
       value of the open order
   * - ``ctx_valid``, ``ctx_instrument``, ``ctx_side``
     - in
     - 1, I, 1
     - from tables, cycle 2
   * - ``early_valid``, ``early_fail``, ``early_code``
     - in
     - 1, 1, 4
     - from check, cycle 3
   * - ``verdict_valid``, ``verdict_code``, ``verdict_version``,
       ``verdict_quantity``, ``verdict_notional``
     - in
     - 1, 4, 4, 32, 64
     - from check, every cycle; code 0 is a pass
   * - ``version``
     - in
     - 4
     - from fields: version held in this cycle
   * - ``m_commit_add_valid`` and ``_instrument``, ``_side``,
       ``_session``, ``_quantity``, ``_notional``
     - out
     - 1, I, 1, S, 32, 64
     - the commit forwarded in the previous cycle
   * - ``m_undo_valid`` and the same fields
     - out
     - 1, I, 1, S, 32, 64
     - in the cycle after a final result that needs an undo
   * - ``draining``
     - out
     - 1
     - the drain is running
   * - ``event_decision_drop``, ``event_result_drop``,
       ``event_mismatch``, ``event_engine_reset``
     - out
     - 1 each
     - combinational: pulses in the cycle of their cause, for counters
       and events

The tracker uses verdicts only from cycle 8 of the order, so a verdict
of the previous order is never current. The record bound is asserted.

Field capture
-------------

``coa_risk_fields`` takes price and quantity from the late fields of the
open order.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Contract
   * - ``s_field_*``
     - in
     -
     - top-level ports
   * - ``order_start``, ``order_open``
     - in
     - 1, 1
     - from track
   * - ``desc_valid`` and ``desc_*`` fields
     - in
     -
     - from tables, cycle 1: price and quantity offsets, constant
       selects, words and the byte order
   * - ``field_touch``
     - out
     - 1
     - combinational, from cycle 2 of the order: this cycle's field
       applies and touches a price or quantity byte; low in cycles 0
       and 1
   * - ``price``, ``quantity``
     - out
     - 32, 32
     - values held in this cycle (constants or the last exact field)
   * - ``price_set``, ``quantity_set``
     - out
     - 1, 1
     - a constant, or a late field has supplied the value
   * - ``field_fault``
     - out
     - 1
     - a field touched a value without supplying it
   * - ``version``
     - out
     - 4
     - incremented for each touching field, wrapping

Check pipeline
--------------

``coa_risk_check`` runs one evaluation per cycle and gives the trigger
time result once per order.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Contract
   * - ``order_start``
     - in
     - 1
     - from track
   * - ``cfg_enabled``, ``cfg_kill``, ``cfg_session_kill``
     - in
     - 1, 1, 2^S
     - from regs, effective in the cycle after the write handshake
   * - ``ctx_*``
     - in
     -
     - from tables, cycle 2
   * - ``rate_ok_valid``, ``rate_ok``
     - in
     - 1, 1
     - from rate, cycle 2
   * - ``price``, ``quantity``, ``price_set``, ``quantity_set``,
       ``field_fault``, ``version``
     - in
     -
     - from fields
   * - ``view_exposure``, ``view_used``
     - in
     - 64, 64
     - from exposure: the open order's exposure and used notional with
       every update taken two or more cycles earlier
   * - ``early_*``
     - out
     -
     - to track, cycle 3
   * - ``verdict_*``
     - out
     -
     - to track, E(t) in cycle t + 6

Exposure store
--------------

``coa_risk_exposure`` holds the exposure (2 x 2^I entries) and the used
notional (2^S entries) in 1R1W RAMs behind ``coa_ram_1r1w``. Each taken
update reads its entries, adds with saturation and writes back, with
forwarding between updates in flight, so back-to-back updates of one
entry are neither lost nor applied twice.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Contract
   * - ``base_valid``, ``base_instrument``, ``base_side``,
       ``base_session``
     - in
     - 1, I, 1, S
     - cycle 1 of an order: load the view
   * - ``s_commit_add_*``, ``s_undo_*``
     - in
     -
     - from track
   * - ``view_exposure``, ``view_used``
     - out
     - 64, 64
     - to check
   * - ``m_take_valid``, ``m_take_session``, ``m_give_valid``,
       ``m_give_session``
     - out
     - 1, S, 1, S
     - combinational: a commit add or an undo taken in this cycle
   * - ``event_undo``
     - out
     - 1
     - combinational: an undo taken in this cycle
   * - ``clearing``
     - out
     - 1
     - the clear after reset is running
   * - ``s_host_*``, ``m_host_*``
     - in/out
     -
     - host access (below)

Rate limiter
------------

``coa_risk_rate`` holds the rate, burst and tokens of every session and
the tick.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Contract
   * - ``order_start``, ``s_trig_session``
     - in
     - 1, S
     - from track and the top
   * - ``s_take_*``, ``s_give_*``
     - in
     -
     - from exposure
   * - ``cfg_tick_increment``, ``cfg_tick_modulus``
     - in
     - 16, 16
     - from regs
   * - ``rate_ok_valid``, ``rate_ok``
     - out
     - 1, 1
     - cycle 2: the bucket held in cycle 1 has at least one token
   * - ``s_host_*``, ``m_host_*``
     - in/out
     -
     - host access (below)

Tables
------

``coa_risk_tables`` holds the descriptors, the instrument limits and the
session credits in RAMs behind ``coa_ram_sp``, and the descriptor valid
and instrument enable bits in flops.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Contract
   * - ``s_trig_valid``, ``s_trig_ready``, ``s_trig_session``,
       ``s_trig_template``
     - in
     -
     - top-level ports; the handshake addresses the descriptor in
       cycle 0
   * - ``desc_valid`` and ``desc_*`` fields
     - out
     -
     - cycle 1, combinational from the RAMs
   * - ``ctx_valid`` and ``ctx_*``
     - out
     -
     - cycle 2: descriptor valid, instrument, side, instrument enable,
       maximum quantity, price band, maximum notional, the side's
       position limit and the credit
   * - ``s_host_*``, ``m_host_*``
     - in/out
     -
     - host access (below)

Host access
-----------

``coa_risk_regs`` decodes the AXI4-Lite map and reaches tables, exposure
and rate through one request port each. A request is taken in a cycle
with ``valid`` and ``ready`` both high, and exactly one response follows,
a pulse of ``m_host_done`` with the read data, after the unit has done
the access. ``coa_risk_regs`` has one request outstanding at a time. The
unit lowers ``ready`` only while a request is outstanding.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Contract
   * - ``s_host_valid``, ``s_host_ready``
     - in, out
     - 1, 1
     - request handshake
   * - ``s_host_write``
     - in
     - 1
     - 1 for a write
   * - ``s_host_select``
     - in
     - 2
     - the table or value, per unit below
   * - ``s_host_index``
     - in
     - 11
     - entry: descriptor ``2^T s + t``, instrument, session, or
       exposure ``2 i + side``
   * - ``s_host_word``
     - in
     - 3
     - word of the entry, per unit below
   * - ``s_host_wdata``
     - in
     - 64
     - write data; 64-bit values whole
   * - ``m_host_done``, ``m_host_rdata``
     - out
     - 1, 64
     - response

.. list-table::
   :header-rows: 1

   * - Unit
     - Select
     - Words
   * - tables
     - 0 descriptor
     - 0 control (bit 31 valid), 1 price word, 2 quantity word
   * - tables
     - 1 instrument
     - 0 enable, 1 maximum quantity, 2 low price, 3 high price, 4
       maximum notional (64 bits), 6 buy limit, 7 sell limit
   * - tables
     - 2 session
     - 0 credit (63 bits)
   * - exposure
     - 0 exposure
     - 0 read, 1 adjust by ``wdata``
   * - exposure
     - 1 used notional
     - 0 read, 1 adjust by ``wdata``
   * - rate
     - 0 session
     - 0 rate, 1 burst, 2 tokens (read only)

Control
-------

``coa_risk_regs`` holds the registers, counters, events and status,
computes ``SETTLED`` and the effective enable, and drives ``irq``. It
counts verdicts from ``m_verdict_*``, results from ``s_result_*`` by
code, and the pulses of track and exposure. Every counted source pulses
in the cycle of its event, and the counter adds it one cycle later, so a
``COUNTER_CLEAR`` in the next cycle still removes it.
