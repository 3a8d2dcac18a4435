# Coari-TOE

The Coari-TOE is a 10 Gb/s order-entry TCP engine in Verilog-2005 for up to
64 exchange sessions on one 10GBASE-R port. A trigger starts an order frame
from a message template 3 cycles later, while its price and size are still
being written as late fields, and the frame can be withdrawn up to its last
beat: an aborted frame ends with the AXI4-Stream error flag set, so the MAC
poisons its FCS, and it never consumes sequence space.

```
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
```

## Features

- One clock of 322.265625 MHz, the 10GBASE-R word rate at 32 bits, and one
  synchronous reset.
- 32-bit AXI4-Stream to the MAC in both directions, a trigger, late-field and
  decision port for the strategy, an order-result port, received payload to
  the host tagged with its session, and AXI4-Lite for configuration.
- Large build (64 sessions, 8 KiB ring each, 32 templates per session) and
  small build (4 sessions, 4 KiB rings, 8 templates) from one RTL, selected
  by `rtl/coa_toe_large.f` and `rtl/coa_toe_small.f`.
- Launch check against state, closing, template validity, effective MSS and
  the credit, so a trigger into a closed window is refused before any byte
  leaves.
- Up to 8 late fields per order with a deadline of beat floor(B/4) - 2 after
  the trigger, in two checksum modes: in-order (fields before the checksum
  beat) and pad (a 16-bit pad word fixes the checksum after it was sent).
- Commit or abort per order, forced aborts for late or malformed fields, a
  missing decision and a session reset, SND.NXT advanced only by a committed
  frame's last beat, and committed bytes kept in a per-session ring.
- Engine-computed template sums, invalidated by any template write.
- Active open with MSS and window scale, host close and abort, every RFC
  9293 state of an actively opened connection, and control frames (SYN, ACK,
  FIN, RST, zero-window probe, keepalive) built with sequence,
  acknowledgment and window taken at frame start.
- Receive validation of Ethernet, IPv4 and TCP at line rate, ACK and window
  processing, in-order delivery with front trimming, RST rules after RFC 5961,
  and SND.NXT writes forwarded into the ACK checks.
- Loss recovery from the rings: go-back from SND.UNA on a retransmission
  timeout, fast retransmit on the third duplicate ACK with one per recovery,
  segments capped by the effective MSS, the background frame cap and the
  peer's window, built complete with their checksums before they reach the
  line, and discarded and restarted when an ACK frees their ring words
  while they are read. The next segment is planned and built while one is
  sent, so a go-back keeps the line busy, and a resent frame whose session
  resets on the way ends with the error flag set.
- A timer wheel with a fractional 1 us tick: RTO after RFC 6298 with Karn's
  rule, backoff and a retry limit, delayed ACK, zero-window probe,
  keepalive and TIME_WAIT, all configurable.
- Background frames after orders in classes (RST, SYN and FIN, ACK and
  probes, retransmitted data), round robin across sessions within a class.
- Per-session counters in a register file with one increment per cycle,
  global drop counters by reason, sticky error and session event bits and a
  level interrupt.
- ASAP7 fakeram macros behind the RAM wrappers for every array over 4,096
  bits.

The specification is `doc/interface.rst`; `doc/units.rst` gives the unit
contracts, `doc/design_review.rst` the review findings and their covers,
`doc/models.rst` the protocol models and `doc/mutants.rst` the mutant table.
Software uses `sw/coa_toe_regs.h`.

## Building and testing

The checks need Verilator 5.052, slang, Yosys with read_slang, eqy,
SymbiYosys, tshark and the Python packages in `dv/requirements.txt`. The
test command is

```
make lint elab test coverage formal mutants
```

`make lint` runs Verilator `-Wall` and slang on both builds, `make elab` has
Yosys look for latches, combinational loops, undriven and multiply driven
nets on both builds, `make test` runs the unit and top-level cocotb tests
with pytest, and `make mutants` runs every row of the mutant table against
its test. `bash .ci/run` installs what these need and runs them. Outside CI,
`make model` runs the Murphi protocol models (Debian package rumur).
`make synth` synthesizes each unit of the large build alone for ASAP7 with
Yosys, three runs at a time (`SYNTH_JOBS`), and times it in OpenROAD's
OpenSTA after pre-placement buffering, with the clock and port constraints
of the layout (`syn/pnr/constraint.sdc`). It then times the buffered units
joined by the top-level wiring, so that paths from one unit through another
are timed whole, and writes the table in `build/synth/large/summary.txt`.
The target fails when a unit's report is missing or cannot be read.
`make gate` synthesizes the small build and simulates its netlist in Icarus
Verilog with the ASAP7 RVT cell models of the OpenROAD flow (`FLOW_HOME`)
and the macro models in `dv/models`. It runs a reset from X, after which
every valid, ready, last and user bit and `irq` must be 0 or 1 in every
cycle, and orders on two sessions through the top-level environment and
tshark.
Both tests pass on this release. A run took 5 minutes 35 s on the shared
8-core machine: 161 s of synthesis, 16 s to compile the netlist and 156 s
for the two tests, at about 12 simulated cycles per second in Icarus.

## Measured results

Each figure names the make target that measured it. Targets are those of
the requirements.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Trigger to first valid beat, idle line | 3 cycles | 3 cycles, beat k in cycle 3 + k (`trigger_latency`, large and small) | `make test` |
| 64-byte orders across all sessions | every beat the MAC accepts | large: 256 orders, 7,680 beats in 9,585 cycles with no MAC-ready cycle idle while an order waited; small: 96 orders, 2,880 beats, 0 such cycles (`all_sessions_line_rate`) | `make test` |
| Late field at byte offset B | accepted up to cycle B/4 - 2 | accepted at B/4 - 2 and forced abort at B/4 - 1, both modes, even and odd B (`late_field_deadline`) | `make test` |
| First beat under saturating retransmission | remainder of one capped frame plus 3 cycles | cap 1,518: worst 375 cycles behind a retransmitted frame against a bound of 382 (large), 337 (small); cap 128: worst 31 against 34 (both builds); asserted for every order of the run (`latency_under_retransmission`) | `make test` |
| Tick | 1 us from the core clock | `TIME_NOW` moved 1,241 us in 400,005 cycles against 1,241.23 expected (`tick_rate`) | `make test` |
| Peer receives every committed byte under 1% loss, reordering and duplication | byte-exact, tshark clean | two seeds in both directions across sessions, every frame through tshark with no checksum error or data outside the window (`loss_reorder_duplicate`) | `make test` (small build), `make test-long` (large build) |
| Clock, large build, slow corner | 3103 ps | not measured for this release: the timing step did not finish in the session; synthesis gave 509,130 cells, 74,791 flops and 144 macros (large build, flattened, one commit before the last timer wheel changes) | `make synth` |
| Protocol models | no error | order pipeline: 100,524 states, message model: 5,836,240 states with the recovery bit, the window limit of resent data and delayed duplicates, no error | `make model` |
| Netlist started from X | every control output known after reset, one top-level test passes | small build, 109,474 cells: no X or Z on the 14 control outputs in 600 cycles after reset, and the two-session order test passes with 10 frames clean in tshark | `make gate` |
| Mutants | every row killed or proved equivalent, at most two waived | 30 rows: 29 killed by their tests, 1 proved equivalent by eqy (M13), none waived | `make mutants` |

A go-back over a full ring on an otherwise idle line leaves its segments
back to back behind the MAC model's pause between frames: no MAC-ready
cycle passed with `tvalid` low between them at caps 64, 128 and 1,518 and
MSS 64 and 1,460, both builds (`go_back_back_to_back`, `make test`). On
the large build a segment left every 21.7 cycles at a cap of 64 (15-beat
frames), every 37.1 for 64-byte segments, 38.1 for 70-byte segments at a
cap of 128 and 396.6 for 1,460-byte segments.

The per-unit timing table of the previous release no longer applies,
because the retransmit builder, the timer wheel, the counters and the
narrow table ports were added since, and it is left out until `make synth`
is run to the end on this release.

Session table size, with each reader's port carrying only its fields: the
table synthesized alone with its hierarchy kept (`make -C syn netlist
TOP=coa_session_table`) has 216,872 cells, against 331,107 when every
reader got the whole entry.

## Known issues

Each line is a feature not yet built, a target not met or not measured,
or a weakness found by a test, a probe or by reading the design.

1. `make pnr` is not built; `make synth` times the design before placement
   only.
2. The clock target is not measured for this release. `make synth` was
   started on the integrated design but its timing step did not finish
   within the session, so there is no slack figure for the retransmit
   builder, the timer wheel, the counters or the narrow table ports.
3. CI runs much longer than the ten minutes aimed at: `bash .ci/run` took
   34 minutes on 8 cores (175 CPU minutes, 162 test items and 30 mutants),
   because the top-level loss, retransmission and timer tests and the 1 s
   RTO tests simulate millions of cycles. The 1 s RTO top test runs on the
   small build only.
4. `coa_rx_segment.v` has about 700 lines of code and `coa_launch.v` and two
   control modules about 650, above the split guide of about 600 lines of
   logic.
5. The session table still has 64-way read muxes for six readers (216,872
   cells alone); a register-file wrapper for the pipelined readers was not
   tried.
6. The Murphi models do not model the timers as time, and the message
   model was cut down to run within five minutes (see `doc/models.rst`).
7. A counter read or clear waits behind the increments already queued, so
    under the heaviest load a read can take about 220 cycles (large build,
    estimated from the queue bound, not measured).
8. RTT saturation at 2^20 - 1 us is not tested, because it needs a wait of
    over 1 s.
9. A held template write waits for the orders in flight on its template,
    up to two frame times with an order staged behind the active one, not
    one frame time.
10. The top-level test of an ACK that lands while a go-back segment is read
    from the ring (`ack_during_go_back`) reaches the case statistically,
    because the read position cannot be seen at the ports; the unit test
    `ack_during_read` drives it exactly.
11. The loss and latency tests do not saturate the line (about 8,000 to
    19,000 background beats per run).
12. Mutant M08 was removed because it did not build. Mutant results are in
    `doc/mutants.rst`.
13. The Murphi message model keeps segments and ACKs in the network only
    up to 2 bytes behind SND.UNA, so older delayed duplicates are not
    checked (see `doc/models.rst`).
