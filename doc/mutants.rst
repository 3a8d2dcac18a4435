Mutants
=======

Each mutant is a deliberate test bug. It changes one RTL line on a copy
of ``rtl/``, never in the product, to show that the line's test can fail. ``dv/mutants/draw.py``
drew the lines once with ``shuf`` from a fixed random source, for each unit
in proportion to its lines, with the table kept half in control logic
(conditions, enables, handshakes and state) and half in datapath logic.
The fault of each line is the first operator of a fixed list that fits
it, starting at a position taken from a hash of the line's place. The
timer wheel, the last unit, was drawn when its RTL was added and took the
four rows that bring the table to 30. Later draws only add rows, and a row
leaves the table only if it does not build or its line is gone.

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
mutated one. It fails on anything but a proof. ``make mutants`` reruns the
proof of every survivor that has a config, and a proved row passes as
equivalent. The proofs are run with the module's default parameters, which
are those of the large build.

Row M08 was removed because it did not build. Its operator turned ``>>``
into ``>=>``, which is not a Verilog operator.

.. list-table:: Survivors of the first run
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

.. csv-table:: Mutant table, deliberate test bugs applied to copies only
   :file: ../dv/mutants/table.csv
   :header-rows: 1
