# Coari-TOE

The Coari-TOE is a 10 Gb/s order-entry TCP engine in Verilog-2005 for up to
64 exchange sessions on one 10GBASE-R port. A trigger starts an order frame
from a message template 3 cycles later, while its price and size are still
being written as late fields, and the frame can be withdrawn up to its last
beat. An aborted frame ends with the AXI4-Stream error flag set, so the MAC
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
  keepalive and TIME_WAIT (restarted by a FIN the peer sends again), all
  configurable. An armed timer expires at most 2 us after its deadline,
  whatever else the session does.
- Background frames after orders in classes (RST, SYN and FIN, ACK and
  probes, retransmitted data), round robin across sessions within a class.
- Per-session counters in a register file with one increment per cycle,
  global drop counters by reason, sticky error and session event bits and a
  level interrupt.
- ASAP7 fakeram macros behind the RAM wrappers for every array over 4,096
  bits.

The specification is `doc/interface.rst`; `doc/units.rst` gives the unit
contracts, `doc/design_review.rst` the review findings and their covers,
`doc/models.rst` the protocol models, `doc/formal.rst` the proofs,
`doc/test_plan.rst` the tests and cover points and `doc/mutants.rst` the
mutant table.
Software uses `sw/coa_toe_regs.h`.

## Building and testing

The checks need Verilator 5.052, slang, Verible, Yosys with read_slang,
SymbiYosys, eqy, tshark and the Python packages in `dv/requirements.txt`. The test
command is

```
make lint elab test coverage formal mutants
```

`make lint` runs Verilator `-Wall` and slang on both builds and checks that
every RTL file is formatted with Verible, `make elab` has
Yosys look for latches, combinational loops, undriven and multiply driven
nets on both builds, `make test` runs the unit and top-level cocotb tests
with pytest, `make coverage` checks the coverage that `make test`
collected, `make formal` runs the SymbiYosys proofs and `make mutants` runs
every row of the mutant table against its test. `bash .ci/run` installs
what these need and runs them.

Every simulation of `make test` is built with Verilator line and cover-point
coverage, so the suite runs once for both targets. `make coverage` merges
the runs of each build and fails if no data exists, if lines or branches of
`rtl/` are under 90%, or if a cover point of the test plan was missed. The
method, the exclusions and the cover points are given in the test plan.

These runs are left out of `make test` and run under `make test-long`,
because each takes several minutes:

| Test | Build | Reason |
|---|---|---|
| `rto_one_second` (top level) | small | an RTO of 1 s with its give-up, about 4 million cycles |
| `rto_one_second` (timer wheel unit) | large | an RTO of 1 s; the small build's run stays in `make test` |
| `loss_reorder_duplicate`, `heavy_loss`, `ack_loss_only` | large | the longest runs of the suite, 5 to 12 minutes each; their small-build runs stay in `make test` |

Outside CI:

- `make model` runs the Murphi protocol models (Debian package rumur).
- `make synth` synthesizes each unit of the large build alone for ASAP7
  with Yosys, three runs at a time (`SYNTH_JOBS`), and times it in
  OpenROAD's OpenSTA after pre-placement buffering, with the clock and
  port constraints of the layout (`syn/pnr/constraint.sdc`). It then times
  the buffered units joined by the top-level wiring, so that paths from one
  unit through another are timed whole, and writes the table in
  `build/synth/large/summary.txt`. It fails when a unit's report is missing
  or cannot be read.
- `make pnr` takes each unit of the small build through the stock OpenROAD
  flow (`syn/pnr/config.mk`, one SDC with separate minimum and maximum
  delays on every port, timing at the WC and BC corners), because the small
  build whole synthesizes to about 110,000 cells, over the 40,000 that one
  layout run is sized for. `syn/pnr_report.py` then prints each unit's
  cells, area, DRC count, unrouted nets and setup and hold WNS and TNS at
  both corners, and fails on a missing report, an unparsed line, a
  violation or negative slack.
- `make gate` synthesizes the small build and simulates its netlist in
  Icarus Verilog with the ASAP7 RVT cell models of the OpenROAD flow
  (`FLOW_HOME`) and the macro models in `dv/models`. It runs a reset from
  X, after which every valid, ready, last and user bit and `irq` must be 0
  or 1 in every cycle, and orders on two sessions (one committed, one
  aborted) through the top-level environment and tshark.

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
| Peer receives every committed byte under 1% loss, reordering and duplication | byte-exact, tshark clean | two seeds in both directions across sessions, every frame through tshark with no checksum error or data outside the window (`loss_reorder_duplicate`; small build in `make test`, large build in `make test-long`) | `make test`, `make test-long` |
| Clock, large build, slow corner | 3103 ps | every unit meets it before placement; worst slack +418.6 ps in the timer wheel alone and +516.8 ps with the units joined (table below) | `make synth` |
| Layout, small build | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | one unit of eight finished: `coa_tx_arbiter` routed with 0 DRC violations and 0 unrouted nets, setup WNS +1,668 ps (WC) and +1,773 ps (BC), hold WNS +33 ps and +34 ps, TNS 0; the others are in the layout table below and known issue 1 | `make pnr` |
| Netlist started from X | every control output known after reset, one top-level test passes | small build, 114,358 cells: no X or Z on the 14 control outputs in 600 cycles after reset, and the two-session order test passes with its frames clean in tshark; 289 s after synthesis | `make gate` |
| Coverage of `rtl/` | 90% of lines and branches, every cover point of the test plan | large: lines 792/797 (99.4%), branches 1,336/1,348 (99.1%); small: lines 794/797 (99.6%), branches 1,337/1,348 (99.2%); 75 of 75 cover points in each build; no exclusion | `make test`, `make coverage` |
| Formal proofs | properties proved at small sizes, bounded ones with their depth | 37 tasks proved by induction on seven units (session table invariant, FIFO order, launch's SND.NXT and abort rules, arbiter ownership and latency, no lost counter increment, receive FIFO framing, TIME_WAIT expiry no earlier than its deadline and at most 2 us after it); one failing case kept outside CI (known issue 3); see `doc/formal.rst` | `make formal` |
| Protocol models | no error | order pipeline: 100,524 states, message model: 5,836,240 states with the recovery bit, the window limit of resent data and delayed duplicates, no error | `make model` |
| Mutants | every row killed or proved equivalent, at most two waived | 30 rows: 29 killed by the small-build run of their unit testbench, 1 (M13) proved equivalent by eqy, none waived | `make mutants` |
| CI | lint, elab, test, coverage, formal and mutants within 30 minutes | passed in 1,086 s (18 min 6 s) on a clean clone of this commit's code with an empty HOME, 8 cores: lint and elab of both builds, 361 test items in 12 min 48 s, coverage, 37 formal tasks and 30 mutants | `bash .ci/run` |

A go-back over a full ring on an otherwise idle line leaves its segments
back to back behind the MAC model's pause between frames: no MAC-ready
cycle passed with `tvalid` low between them at caps 64, 128 and 1,518 and
MSS 64 and 1,460, both builds (`go_back_back_to_back`, `make test`). On
the large build a segment left every 21.7 cycles at a cap of 64 (15-beat
frames), every 37.1 for 64-byte segments, 38.1 for 70-byte segments at a
cap of 128 and 396.6 for 1,460-byte segments.

### Clock per unit

`make synth` on the large build, slow corner, 3103 ps, ideal wires and
clock, after pre-placement buffering. Cells are before buffering.

| Unit | Cells | Buffered | Flops | Macros | Worst slack (ps) | Worst endpoint |
|---|---|---|---|---|---|---|
| `coa_session_table` | 216,889 | 259,317 | 21,824 | 0 | +899.4 | right edge of a session (`re_reg`) |
| `coa_rtx` | 63,679 | 74,738 | 11,112 | 67 | +1,300.3 | resend pointer (`u_sched.resend_reg`) |
| `coa_ctrl` | 18,636 | 22,741 | 3,161 | 4 | +622.6 | counter owed bits (`u_counters.rto_owed_reg`) |
| `coa_launch` | 16,439 | 19,074 | 3,069 | 0 | +855.8 | trigger to descriptor address (`desc_rd_addr`) |
| `coa_template_store` | 22,286 | 27,441 | 2,369 | 69 | +1,550.6 | template valid bits (`valid_reg`) |
| `coa_timer_wheel` | 144,447 | 164,408 | 23,092 | 0 | +418.6 | slot bitmap (`u_slots.bits_reg`) |
| `coa_rx_parser` | 36,550 | 42,578 | 7,836 | 4 | +979.3 | window scale option (`opt_ws`) |
| `coa_tx_arbiter` | 18,989 | 21,980 | 3,339 | 0 | +552.1 | control frame kind (`u_ctrl_frame.build_kind_reg`) |
| `coa_toe`, units joined | 632,277 (buffered) | | 75,802 | 144 | +516.8 | the timer wheel's slot bitmap |

The run took 27 minutes on 8 cores shared with other builds.

### Layout per unit

`make pnr` on the small build. The units were laid out from the RTL as it
stood before the fixes, splits and resets of this version, and the runs
that had not finished were stopped. Slack before detailed routing is OpenROAD's
estimate after global routing, the worse of the two corners.

| Unit | Stage reached | Cells | Area (um2) | Setup WNS (ps) | Hold WNS (ps) | DRC |
|---|---|---|---|---|---|---|
| `coa_tx_arbiter` | finished | 6,811 | 884 | +1,668 WC, +1,773 BC | +33 WC, +34 BC | 0 |
| `coa_template_store` | global route | 20,756 and 1 macro | 6,127 | +1,188 | +24 | not routed |
| `coa_launch` | global route | 20,160 | 2,820 | +763 | +37 | not routed |
| `coa_session_table` | detailed route, stopped in its second pass | 17,968 | 1,920 | +1,084 | +33 | 2,377 after the first pass |
| `coa_ctrl` | detailed route, stopped in its second pass | 25,707 | 3,491 | +1,263 | +23 | 4,908 after the first pass |
| `coa_rtx`, `coa_rx_parser`, `coa_timer_wheel` | not started | | | | | |

## Known issues

Each line is a target not met or not measured, or a weakness found by a
test, a probe or by reading the design.

1. The layout is not finished. One attempt per unit was made from the same
   config and SDC. `coa_tx_arbiter` passed every check. Detailed routing
   of the session table and control ran for about two hours each on a
   shared 8-core machine without converging, the template store and launch
   reached global routing, and the retransmit unit, the receive parser and
   the timer wheel were not started. The layout was also run on the RTL
   before this version's fixes, not on this commit.
2. `make synth` times each unit before placement with ideal wires and
   clocks, and hold is not checked there. Units are timed alone with the
   SDC's port budgets, and only the joined run times paths across units
   whole. The timer wheel is synthesized without resource sharing
   (`-noshare`) to finish in time, so its cell count is high.
3. The byte counters are proved modulo 16 only, and the timer proofs keep
   the tick configuration constant.
4. Writing a smaller `TICK_MODULUS` while the engine runs lets `TIME_NOW`
   advance every cycle for a burst of about old modulus / new modulus
   microseconds.
5. The session table still has 64-way read muxes for six readers (216,889
   cells alone in the large build); a register-file wrapper for the
   pipelined readers was not tried.
6. The Murphi models do not model the timers as time, the message model was
   cut down to run within five minutes, and it keeps segments only up to 2
   bytes behind SND.UNA, so older delayed duplicates are not checked (see
   `doc/models.rst`).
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
    `ack_during_read` drives it exactly and counts its cover point in every
    run.
11. The loss and latency tests do not saturate the line (about 8,000 to
    19,000 background beats per run).
12. When the go-backs of several sessions take turns, a few MAC-ready cycles
    can pass idle after one session's short last segment (3 to 4 in 188
    segments in the unit test), and on a line with no pause between frames
    3 cycles pass idle between resent frames.
13. A resent segment takes RCV.NXT and the window when it is planned, up to
    a frame time before it is built, and it is bounded by the window read
    then, so it can pass a window that the peer shrank since (RFC 9293
    allows this). tshark was not run against a peer that shrinks its window
    under resends.
14. A reopen after an abort that cut a resend waiting behind other
    sessions' orders is tested at the unit level only.
15. A FIN that arrives after the TIME_WAIT expiry has acted but before
    control writes CLOSED (10 cycles with control idle) is acknowledged, and
    the session closes without restarting TIME_WAIT.
16. A lone FIN into a zero window is resent by a fast retransmit but waits
    for the window after an RTO, which sends a probe instead.
17. A change of `LOCAL_MAC` or `LOCAL_IP` while sessions are open is
    documented as not allowed but not enforced.
18. The gate-level run covers its two tests only. Retransmission, timers,
    received payload and counters are not simulated at gate level, and
    `tdata` and `tkeep` of both streams are X while their valid is low.
19. The go-back cut by the peer's window is reached only by the retransmit
    unit testbench, and the in-order late field one cycle past its deadline
    only by the random order test.
20. Mutant M08 was removed because it did not build. The old text of M23
    stands more than once in its file, so the runner finds it by its line
    number only. Mutant results are in `doc/mutants.rst`.
21. `rtl/coa_toe.v` has about 970 non-blank lines, nearly all port
    declarations and named connections, and is not split.
22. `coa_fifo` needs a power-of-two depth; the design uses 2 and 4.
23. `make test-long` was not run on this commit, so its runs are not shown
    to pass with every change of this version.
