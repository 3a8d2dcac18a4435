Mutants
=======

Each mutant is a deliberate test bug. It changes one RTL line on a copy of
``rtl/``, never in the product, to show that the line's test can fail. The
table holds two blocks of 30 rows. The M rows belong to the order engine
and the G rows to the risk gate, and each block was drawn across its own
units. ``dv/mutants/draw.py`` drew the lines once with ``shuf`` from a
fixed random source, for each unit in proportion to its lines, with each
block kept half in control logic (conditions, enables, handshakes and
state) and half in datapath logic. The fault of each line is the first
operator of a fixed list that fits it, starting at a position taken from a
hash of the line's place. The timer wheel, the engine's last unit, was
drawn when its RTL was added and took the four rows that bring the M block
to 30. The G block was drawn in one pass over the gate's units, with the
field capture and the check pipeline counted as one because one testbench
covers both. Later draws only add rows, and a row leaves the table only if
it does not build or its line is gone.

``make mutants`` applies each row to a copy of the RTL and runs the row's
test on it. The test is one pytest item, the small-build run of the unit
testbench that kills the row, and the simulation stops at its first failing
cocotb test, so a kill costs one build and one failure. The coverage
instrumentation of ``make test`` is left out of these builds. A failing
test or the testbench's cycle watchdog is a kill. A build error or a
wall-clock time-out is not, and neither is a row whose line no longer
matches. Each of these fails the target until the row is dealt with.

A row that survives its test can be proved equivalent instead.
``dv/mutants/prove_equivalent.py`` takes mutant ids, applies each row to a
copy of the RTL under the build folder, writes its config to
``dv/mutants/eqy/`` and runs eqy on the original module against the
mutated one, with the modules it instantiates read from the same copy. It
fails on anything but a proof. ``make mutants`` reruns the proof of every
survivor that has a config, and a proved row passes as equivalent. The
proofs are run with the module's default parameters, which are those of
the large build.

Some faults change a register only in states that reset never reaches.
Induction from an arbitrary state cannot prove those, so
``--from-reset`` starts both copies in the state after one reset cycle,
with every register that has no reset at zero, and leaves the registers
you name unmatched so that they follow the design from there. Every other
name is matched as usual, and a partition that induction leaves open goes
to PDR (``abc pdr`` through SymbiYosys). With no names, only the ports
are matched and the whole module is one PDR problem, which suits a small
module. The config records the mode, so ``make mutants`` reruns the same
proof. Such a proof rests on the reset state that ``sim`` writes, so
check each config against a killed row of the same module, which must
fail.

Row M08 was removed because it did not build. Its operator turned ``>>``
into ``>=>``, which is not a Verilog operator.

Row M07 was removed because the line it stood on, the registered SND.NXT
write of the launch, was rewritten when that write moved into the
transfer cycle. When every unit of a block has its rows and the block has
fewer than 30, ``draw.py`` refills it, one row at a time, from the unit
furthest below its share of the block's lines and in the class behind,
skipping lines already in the table. It drew M32 in the retransmit
builder for M07.

The G rows were first run together, three at a time, in 7 min 50 s. Of
the 30 rows, 28 were killed by their unit testbench, two of them (G12 and
G30) by a bound checker's assertion, and G04 and G23 survived. Both are
proved equivalent, and no G row is waived. Run again with the two proofs,
the 30 rows pass in 11 min 15 s, of which the proof of G23 takes about 6
minutes.

.. list-table:: Survivors and how each was dealt with
   :header-rows: 1

   * - Row
     - Result
     - Reason
   * - M13
     - Proved equivalent by eqy
     - The wider zero padding only adds bits above bit 31, and the 32-bit
       ``beat_data`` drops them.
   * - M21
     - Killed by ``test_shared_key`` (receive parser)
     - eqy showed that the mutant is not equivalent: when session 0 and a
       higher session hold the same enabled key, the original takes session
       0 and the mutant the higher one. The specification now states that
       the lowest-numbered session takes the segment, and the test checks
       it.
   * - G04
     - Proved equivalent by eqy from reset, with only the ports matched
     - The mutant sets the refused bit of the last record entry when a
       result frees a record. That entry is empty then and stays empty as
       the entries move down, and the insert that next fills it clears the
       bit. Every use of the bit is gated by the entry's valid bit or its
       newest bit, which only a valid entry holds, so no port of the
       tracker sees it. Plain induction fails on this row. The same config
       fails on G03 and G05.
   * - G23
     - Proved equivalent by eqy from reset, with ``axi_state_*``,
       ``unit_*`` and ``request_valid_*`` unmatched
     - The mutant raises the unit ready in the default case of the answer
       multiplexer, which only ``UNIT_NONE`` selects. The register port
       uses that ready only in state ``AXI_UNIT``, which it enters only
       with another unit, so the changed value is never used. The same
       config fails on G26 and G30.

.. csv-table:: Mutant table, deliberate test bugs applied to copies only
   :file: ../dv/mutants/table.csv
   :header-rows: 1
