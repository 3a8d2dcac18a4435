# Coari-TOE and the Coari risk gate

This repository holds two blocks in Verilog-2005 for a trading firm's
network card, each usable alone: the Coari-TOE order-entry TCP engine and
the Coari risk gate, which checks every order against pre-trade limits
before the engine may commit it.

The Coari-TOE is a 10 Gb/s order-entry TCP engine for up to
64 exchange sessions on one 10GBASE-R port. A trigger starts an order frame
from a message template 3 cycles later, while its price and size are still
being written as late fields, and the frame can be withdrawn up to its last
beat. An aborted frame ends with the AXI4-Stream error flag set, so the MAC
poisons its FCS, and it never consumes sequence space.

The engine is at release 1.0. Every feature below is built, wired into the
top level and tested there, and the known issues at the end list what is
left. The risk gate is built and tested at its own top level and in front
of the engine. Its coverage, proofs, mutants, synthesis and gate-level run
are given under its results, and its layout has not been run, so it has
no release yet.

## Coari-TOE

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

### Features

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
  configurable, with a tick rate that can be changed while the engine
  runs. An armed timer expires at most 2 us after its deadline, whatever
  else the session does.
- Background frames after orders in classes (RST, SYN and FIN, ACK and
  probes, retransmitted data), round robin across sessions within a class.
  The trigger ready stays low until a trigger has been checked, and one
  background frame can start in the cycle after each refusal, so retries
  at the full trigger rate do not hold the line idle.
- Per-session counters in a register file with one operation per cycle.
  Order results, which can come every cycle, build up per session and are
  added in the cycles left over, so no increment is lost at any rate the
  ports allow, and a read or clear is answered within 63 cycles. Global
  drop counters by reason, sticky error and session event bits and a level
  interrupt.
- ASAP7 fakeram macros behind the RAM wrappers for every array over 4,096
  bits.

The specification is `doc/interface.rst`; `doc/units.rst` gives the unit
contracts, `doc/design_review.rst` the review findings and their covers,
`doc/models.rst` the protocol models, `doc/formal.rst` the proofs,
`doc/test_plan.rst` the tests and cover points and `doc/mutants.rst` the
mutant table.
Software uses `sw/coa_toe_regs.h`.

## Coari risk gate

The gate `coa_risk_gate` sits on the decision path of any order engine
that keeps the engine contract of its specification. The strategy's
trigger and late-field buses go to the engine and to the gate alike, and
the gate only observes them, so it adds no cycle to the trigger latency
or to a late-field deadline. The strategy's commit and abort go to the
gate, which forwards exactly one decision per accepted order to the
engine, and a commit only when the order passes every check for the
field values the engine will send.

```
                 trigger, late fields
   strategy -------+--------------------------------> engine
      |            |                                   |  ^
      | commit,    v                                   |  |
      | abort  +---------------+   commit, abort       |  |
      +------->| coa_risk_gate |-----------------------+--+
   verdicts <--|  tracker      |<-- results, ready ----+
               |  fields,check |
               |  exposure     |
               |  rate, tables |<-- AXI4-Lite
               +---------------+--> irq
```

### Features

- One clock with the engine, its own synchronous reset, and the engine's
  reset observed. Large build (64 sessions, 32 templates, 256
  instruments) and small build (4, 8, 16), selected by
  `rtl/coa_risk_gate_large.f` and `rtl/coa_risk_gate_small.f`.
- Eleven checks in a fixed order: gate disabled or killed, session
  killed, no descriptor, instrument blocked, rate, field, quantity, price
  band, order notional (a pipelined 32 x 32 multiply), open position per
  instrument and side, and session credit. Sums are wide enough that no
  overflow turns a failure into a pass.
- Price and quantity from late fields at each descriptor's offsets or from
  its constants, in either byte order. A field that touches a checked
  value without supplying it fails the order, and a field on a checked
  value in the commit's cycle masks the commit until the new value is
  checked.
- A new evaluation every cycle, tagged with its field version. The
  verdict is ready at most 8 cycles after the last checked field, and a
  strategy abort is forwarded in the next cycle. No decision is forwarded
  before cycle 4, so the engine's trigger ready in cycle 3 tells a refused
  order from an accepted one.
- A tracker with a record for every order whose final result is
  outstanding (four, asserted), matching results in trigger order and
  undoing the exposure, used notional and token of a forwarded commit
  whose order did not commit.
- Exposure per instrument and side and used notional per session in 1R1W
  RAMs behind a read-modify-write pipeline with forwarding, with signed
  adjustments from software that are never lost against commits and
  undos. A token bucket per session refilled from a fractional 1 us tick.
- Global and per-session kills that also stop a commit the gate holds,
  counters per verdict and per engine result class, sticky events and a
  level interrupt. After its own reset the gate fails closed, drains an
  order that the engine still holds open, and tells software when results
  from before the reset are over (`SETTLED`).

The specification is `doc/risk_gate.rst`, and `doc/risk_gate_units.rst`
gives the unit contracts. The gate's review findings are in
`doc/design_review.rst`, its tests in `doc/test_plan.rst` and its proofs
in `doc/formal.rst`. Software uses `sw/coa_risk_gate_regs.h`.

## Building and testing

The checks need Verilator 5.052, slang, Verible, Yosys with read_slang,
SymbiYosys, eqy, tshark and the Python packages in `dv/requirements.txt`. The test
command is

```
make lint elab test coverage formal mutants
```

`make lint` runs Verilator `-Wall` and slang on both builds of each block
and checks that every RTL file is formatted with Verible, `make elab` has
Yosys look for latches, combinational loops, undriven and multiply driven
nets on both builds of each block, `make test` runs the unit, top-level
and system cocotb tests of both blocks with pytest, `make coverage` checks the coverage that `make test`
collected, `make formal` runs the SymbiYosys proofs and `make mutants` runs
every row of the mutant table against its test. `bash .ci/run` installs
what these need and runs them. A top-level test listed in `KNOWN_ISSUES`
of `dv/tests/test_top.py` runs as an expected failure. It must fail with
the text of its known issue, and `make test` fails if it passes or fails
in another way.

Every simulation of `make test` is built with Verilator line and cover-point
coverage, so the suite runs once for both targets. `make coverage` merges
the runs of each build, reports the engine and the risk gate separately,
and fails if no data exists, if the lines or branches of either block are
under 90%, or if a cover point of the test plan was missed. The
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
  port constraints of the layout (`syn/pnr/constraint.sdc`), and times the
  reset through the buffer tree that the buffering builds. It then times
  the buffered units joined by the top-level wiring, so that paths from one
  unit through another are timed whole, and writes the table in
  `build/synth/large/summary.txt`. It fails when a unit's report is missing
  or cannot be read. It does the same for the units of the risk gate's
  large build and their top (`build/synth/large/risk_gate_summary.txt`),
  which `make synth-gate` runs alone. Flops and gates of a top itself are
  mapped and timed with the units.
- `make pnr` takes each unit of the small build through the stock OpenROAD
  flow (`syn/pnr/config.mk`, one SDC with separate minimum and maximum
  delays on every port, timing at the WC and BC corners), because the small
  build whole synthesizes to about 110,000 cells, over the 40,000 that one
  layout run is sized for. `syn/pnr_report.py` then prints each unit's
  cells, area, DRC count, unrouted nets and setup and hold WNS and TNS at
  both corners, and fails on a missing report, an unparsed line, a
  violation or negative slack. Units are independent, so `make -C syn -jN
  pnr` lays several out at once (`NUM_CORES` threads each), but the
  detailed router takes 3 to 11 GB per unit (16 GB for the template
  store), so N must fit the memory. `make pnr-signoff` times finished
  layouts again at both corners with the current SDC, for a change of
  the constraints alone.
- `make gate` synthesizes the small build and simulates its netlist in
  Icarus Verilog with the ASAP7 RVT cell models of the OpenROAD flow
  (`FLOW_HOME`) and the macro models in `dv/models`. It runs a reset from
  X, after which every valid, ready, last and user bit and `irq` must be 0
  or 1 in every cycle, and orders on two sessions (one committed, one
  aborted) through the top-level environment and tshark. It then runs
  `make gate-risk`, which synthesizes the risk gate's small build and
  simulates its netlist in front of the engine's RTL
  (`dv/gate/coa_risk_system_gate.v`). After a reset from X the gate's
  decision, verdict valid, AXI4-Lite valid and ready outputs and `irq`
  must be 0 or 1 in every cycle. The gate is then configured through its
  AXI4-Lite port, enabled once `SETTLED`, and takes five orders on two
  sessions, one of them failing the price check, checked against the
  gate's reference model, the engine's environment and tshark. The
  engine's checkers are left out, because Icarus does not run them.

## Measured results

Each figure names the make target that measured it. Targets are those of
the requirements.

The test figures come from the CI run of commit 54b456d and the runs of
`make test-long`, `make synth`, `make pnr` and `make gate` on this
version's RTL, and `make model` on an earlier version, whose models are
the same. After that commit only tests and documents changed, and the
changed tests were run again on both builds.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Trigger to first valid beat, idle line | 3 cycles | 3 cycles, beat k in cycle 3 + k (`trigger_latency`, large and small) | `make test` |
| 64-byte orders across all sessions | every beat the MAC accepts | large: 256 orders, 7,680 beats in 9,585 cycles with no MAC-ready cycle idle while an order waited; small: 96 orders, 2,880 beats, 0 such cycles (`all_sessions_line_rate`) | `make test` |
| Late field at byte offset B | accepted up to cycle B/4 - 2 | pad mode: accepted at B/4 - 2 and forced abort at B/4 - 1, even and odd B; in-order mode, whose fields must come before the checksum beat: accepted in cycle 10 and forced abort in cycle 11; both deadlines move with a held beat or a busy line (`late_field_deadline`, `late_field_deadline_moved`) | `make test` |
| First beat under saturating retransmission | remainder of one capped frame plus 3 cycles | cap 1,518: worst 375 cycles behind a retransmitted frame against a bound of 382 (large), 337 (small); cap 128: worst 31 against 34 (both builds); asserted for every order of the run (`latency_under_retransmission`) | `make test` |
| Tick | 1 us from the core clock | `TIME_NOW` moved 1,241 us in 400,005 cycles against 1,241.23 expected (`tick_rate`); after a smaller and a larger `TICK_MODULUS` written while running, 53 us in 10,607 cycles against 53.0 and 43 us in 42,492 cycles against 42.5 (`tick_change_while_running`, `tick_change_no_burst`) | `make test` |
| Counter read under the heaviest load | answered, no increment lost (interface specification, 63 cycles) | every RTO due in one microsecond, refusals at the trigger rate, a peer segment every 16 cycles and go-backs: worst read 11 cycles over 1,857 reads (large) and 1,617 (small), every read equal to its events (`test_counter_read_under_load`) | `make test` |
| Background frames under refused retries | retransmissions, ACKs and probes fill idle time | triggers retried at the port rate into a full ring: the go-back leaves and the session recovers, and an accepted order waits at most 8 cycles behind a background frame against a bound of 34 (`refused_retries_during_go_back`, both builds) | `make test` |
| Peer receives every committed byte under 1% loss, reordering and duplication | byte-exact, tshark clean | two seeds in both directions across sessions, every frame through tshark with no checksum error or data outside the window (`loss_reorder_duplicate`; small build in `make test`, large build in `make test-long`) | `make test`, `make test-long` |
| Clock, large build, slow corner | 3103 ps | every unit meets it before placement, reset included; worst slack +46.7 ps in the launch alone, at its header read address, which has 0.4 of the period, and +532.5 ps with the units joined (table below) | `make synth` |
| Layout, small build | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | all eight units finished with every net routed, 0 DRC violations and no negative setup or hold slack at WC and BC; worst setup +38.6 ps in the launch at WC, worst hold +12.2 ps in the receive parser at BC (table below) | `make pnr`, `make pnr-signoff` |
| Netlist started from X | every control output known after reset, one top-level test passes | small build, 115,836 cells: no X or Z on the 14 control outputs in 600 cycles after reset, and the two-session order test passes with its frames clean in tshark; 87 s and 132 s of simulation after synthesis on a loaded machine | `make gate` |
| Coverage of the engine's RTL | 90% of lines and branches, every cover point of the test plan | large: lines 821/824 (99.6%), branches 1,388/1,394 (99.6%); small: lines 822/824 (99.8%), branches 1,388/1,394 (99.6%); 76 of 76 cover points in each build; no exclusion (CI run of commit 54b456d) | `make test`, `make coverage` |
| Formal proofs | properties proved at small sizes, bounded ones with their depth | 38 tasks proved by induction on seven units (session table invariant, FIFO order, launch's SND.NXT and abort rules and the word order of its frames, arbiter ownership and latency, no lost counter increment with the pending counts, receive FIFO framing, TIME_WAIT expiry no earlier than its deadline and at most 2 us after it, also with SND.NXT writes in TIME_WAIT); see `doc/formal.rst` | `make formal` |
| Protocol models | no error | order pipeline: 100,524 states, message model: 5,836,240 states with the recovery bit, the window limit of resent data and delayed duplicates, no error | `make model` |
| Mutants | every row killed or proved equivalent, at most two waived | 30 rows M01 to M32 (M07 and M08 removed, see `doc/mutants.rst`): 29 killed by the small-build run of their unit testbench, 1 (M13) proved equivalent by eqy, none waived (`make mutants` in the CI run of commit 54b456d) | `make mutants` |
| Long runs | pass | the large-build loss runs (`loss_reorder_duplicate`, `heavy_loss`, `ack_loss_only`), the gate system test's large-build `loss_reorder_duplicate` and both `rto_one_second` runs passed, 6 items in 4 min 21 s, with a short test run beside them for 2 minutes | `make test-long` |
| CI | lint, elab, test, coverage, formal and mutants within 30 minutes | commit 54b456d on a clean clone with an empty HOME, on 8 cores shared with up to three other test jobs: lint and elab of both builds of both blocks, 657 test items passed and 2 failed as expected (known issue 29) in 18 min 12 s, coverage passed, 46 formal tasks passed and 60 mutants passed (57 killed, 3 proved equivalent), 25 min 15 s in all | `bash .ci/run` |

A go-back over a full ring on an otherwise idle line leaves its segments
back to back behind the MAC model's pause between frames: no MAC-ready
cycle passed with `tvalid` low between them at caps 64, 128 and 1,518 and
MSS 64 and 1,460, both builds (`go_back_back_to_back`, `make test`). On
the large build a segment left every 21.7 cycles at a cap of 64 (15-beat
frames), every 37.1 for 64-byte segments, 38.1 for 70-byte segments at a
cap of 128 and 396.6 for 1,460-byte segments.

### Risk gate results

Each figure names the make target that measured it. The tests named here
run on both builds, the gate's top-level tests (`dv/risk`) against its
reference model and the system tests (`dv/system`) with the gate in front
of the engine.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Trigger to first valid beat through gate and engine, idle line | 3 cycles, no cycle added | 3 cycles, beat k in cycle 3 + k, for every order (`trigger_latency`, system) | `make test` |
| Late-field deadline through gate and engine | B/4 - 2, no cycle added | a price field at B = 60, 97, 150, 203 and 293 accepted in cycle floor(B/4) - 2 and committed, and forced to abort (`FORCED_DEADLINE`) with its commit undone in the next cycle (`field_deadline`, system) | `make test` |
| Verdict after the last checked field | at most 8 cycles | 7 cycles for every order of the run, 30 per build (`latency_target`) | `make test` |
| Strategy abort | forwarded in the next cycle, from cycle 4 | in cycle max(c + 1, 4) for 30 of 30 orders per build (`latency_target`) | `make test` |
| 64-byte orders across all sessions through gate and engine | every beat the MAC accepts | large: 7,680 beats in 7,680 MAC-ready cycles; small: 2,880 in 2,880 (`line_rate`, system) | `make test` |
| Records | a record for every order whose final result is outstanding | three in use at line rate (`three_orders_awaiting_results`, `line_rate`), four reached (`four_records`), and the bound of four asserted in every simulation | `make test` |
| Committed orders under 1% loss, reordering and duplication | byte-exact at the peer, tshark clean | every committed order received byte-exact and every frame clean (`loss_reorder_duplicate`, system; small build in `make test`, large build in `make test-long`) | `make test`, `make test-long` |
| Clock, large build, slow corner | 3103 ps | every unit meets it before placement, reset included; worst slack +487.5 ps in the exposure store alone and with the units joined (table below) | `make synth-gate` |
| Coverage of the gate's RTL | 90% of lines and branches, every cover point of the test plan | large: lines 215/215 (100%), branches 338/340 (99.4%); small: lines 215/215 (100%), branches 338/340 (99.4%); 31 of 31 cover points in each build; no exclusion (CI run of commit 54b456d) | `make test`, `make coverage` |
| Formal proofs | properties proved at small sizes, bounded ones with their depth | 3 jobs proved in full at one session bit and one instrument bit: the tracker (one forwarded decision per accepted order and none for a refused one, none before cycle 4 or in a handshake cycle, a commit only after a current passing verdict and never with a touching field, at most four records, an undo exactly for a forwarded commit that did not commit; k-induction, depth 8), the exposure store (every stored value the saturating sum of the updates taken, the view two cycles behind, each update taken once and within its bound; k-induction, depth 3, and abc pdr) and the rate buckets (k-induction, depth 4); see `doc/formal.rst` | `make formal` |
| Mutants | every row killed or proved equivalent, at most two waived | 30 rows G01 to G30: 28 killed by the small-build run of their unit testbench, G04 and G23 proved equivalent by eqy from the reset state, none waived (`make mutants` in the CI run of commit 54b456d) | `make mutants` |
| Layout, small build | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | not run (known issue 24) | `make pnr` |
| Netlist started from X | every control output known after reset, one top-level test passes | small build, 72,871 cells, in front of the engine's RTL: no X or Z on the 9 control outputs in 600 cycles after reset; 4 passing orders commit with complete frames and 1 failing the price check is aborted, with decisions, verdicts, counters and exposures equal to the gate's reference model and the frames clean in tshark; 47 s and 140 s of simulation after synthesis | `make gate-risk` |


### Clock per unit

`make synth` on the large build, slow corner, 3103 ps, ideal wires and
clock, after pre-placement buffering. Cells are before buffering. The
reset column is the worst slack of a path from `rst`, timed at its port
budget through the buffer tree that repair builds.

| Unit | Cells | Buffered | Flops | Macros | Worst slack (ps) | Reset slack (ps) | Worst endpoint |
|---|---|---|---|---|---|---|---|
| `coa_session_table` | 216,889 | 259,317 | 21,824 | 0 | +278.8 | +2,237.3 | right edge of a session (`re_reg`) |
| `coa_rtx` | 63,679 | 74,738 | 11,112 | 67 | +1,300.3 | +1,681.6 | resend pointer (`u_sched.resend_reg`) |
| `coa_ctrl` | 41,092 | 50,036 | 5,804 | 4 | +675.9 | +1,501.8 | pending-count visit (`u_counters.visit_session_reg`) |
| `coa_launch` | 16,603 | 19,214 | 3,098 | 0 | +46.7 | +741.5 | header read address (`hdr_rd_addr`) |
| `coa_template_store` | 22,286 | 27,441 | 2,369 | 69 | +464.6 | +1,514.2 | descriptor address to template valid bits (`valid_reg`) |
| `coa_timer_wheel` | 144,150 | 163,721 | 23,124 | 0 | +458.3 | +830.3 | slot bitmap (`u_slots.bits_reg`) |
| `coa_rx_parser` | 36,602 | 42,679 | 7,851 | 4 | +665.1 | +1,719.2 | segment RCV.NXT (`seg_rcv_nxt`) |
| `coa_tx_arbiter` | 18,954 | 21,956 | 3,343 | 0 | +180.0 | +2,217.1 | order tready (`s_order_tready`) |
| `coa_toe`, units joined | 659,102 (buffered) | | 78,525 | 144 | +532.5 | +787.7 | the arbiter's control frame kind (`u_ctrl_frame.build_kind_reg`) |

A unit alone is timed with the port budgets of the SDC. The launch and
the template store share the trigger's cycle (0.45 and 0.55 of the
period) and the cycle of the header read address (0.4 and 0.6), and the arbiter, the launch and the readers of the SND.NXT
write share the cycle of an order's last transfer (order tready out of
the arbiter at 0.3, the write out of the launch at 0.4), so these units
show less slack alone than in the joined run, which times those paths
whole. Every unit and the joined top were synthesized from this version's
RTL, two at a time, on 8 cores shared with a layout run and tests.

### Risk gate clock per unit

`make synth-gate` on the risk gate's large build (64 sessions, 32
templates, 256 instruments), with the same flow, SDC and period. The
trigger session and template have the half-period input budget of the
engine, because they address the descriptor SRAM in the handshake cycle.
The run took about 8 minutes with `SYNTH_JOBS=2` on a machine shared with
layout runs.

| Unit | Cells | Buffered | Flops | Macros | Worst slack (ps) | Reset slack (ps) | Worst endpoint |
|---|---|---|---|---|---|---|---|
| `coa_risk_rate` | 30,248 | 35,665 | 3,752 | 0 | +433.2 | +1,599.9 | session tokens (`tokens_reg`) |
| `coa_risk_tables` | 34,980 | 39,739 | 6,574 | 10 | +802.6 | +1,623.5 | trigger to descriptor valid bit (`desc_valid_reg`) |
| `coa_risk_exposure` | 27,825 | 31,838 | 5,353 | 4 | +487.5 | +1,657.1 | host read data (`m_host_rdata`) |
| `coa_risk_regs` | 6,407 | 8,101 | 1,259 | 0 | +1,587.1 | +1,587.1 | reset to the write address ready (`s_axil_awready`) |
| `coa_risk_check` | 8,574 | 10,020 | 1,180 | 0 | +1,213.7 | +2,306.4 | multiplier partial product (`u_multiply.low_high_reg`) |
| `coa_risk_track` | 4,501 | 5,421 | 842 | 0 | +1,173.3 | +1,203.9 | result mismatch event (`event_mismatch`) |
| `coa_risk_fields` | 1,345 | 1,675 | 174 | 0 | +1,414.5 | +2,281.9 | field touch output (`field_touch`) |
| `coa_risk_gate`, units joined | 132,480 (buffered) | | 19,141 | 14 | +487.5 | +879.0 | the exposure store's host read data |

### Layout per unit

`make pnr` on the small build, each unit from `syn/pnr/config.mk` and
`syn/pnr/constraint.sdc`, and `make pnr-signoff` for the timing of a
finished layout with the current SDC. The receive parser and control
were laid out from this version's RTL with the current SDC, two at once
on a machine shared with synthesis and tests, in 44 and 53 minutes. The
launch was laid out from the version before, whose RTL for it is the
same. The other units were laid out from earlier versions whose RTL for
them is the same as this version's: the session table, the arbiter, the
timer wheel and the template store from the version before the launch's,
and the retransmit unit from an earlier one, with an SDC that gives their
ports the same budgets. The session table was laid out before the header
read address got its budget, and the template store before that and the
SND.NXT write's, so their figures are from `make pnr-signoff` with the
current SDC. Cells and area are after routing, and WNS comes from
`syn/pnr/corners.tcl` on the routed layout with its extracted
parasitics. Every unit has 0 unrouted nets and a TNS of 0 at both
corners. The template store repairs hold with a margin of 60 ps
(`syn/Makefile`), because its message RAM's write data pins are driven
straight from flops and the flow repairs hold with the slow corner's
delays.

| Unit | Stage reached | Cells | Area (um2) | Setup WNS (ps) | Hold WNS (ps) | DRC |
|---|---|---|---|---|---|---|
| `coa_session_table` | finished | 16,287 | 1,793 | +639 WC, +1,287 BC | +104 WC, +27 BC | 0 |
| `coa_rx_parser` | finished | 18,734 and 4 macros | 3,897 | +635.2 WC, +1,262.6 BC | +50.0 WC, +12.2 BC | 0 |
| `coa_tx_arbiter` | finished | 6,724 | 873 | +202 WC, +260 BC | +77 WC, +22 BC | 0 |
| `coa_launch` | finished | 19,290 | 2,747 | +38.6 WC, +119.7 BC | +58.4 WC, +17.5 BC | 0 |
| `coa_timer_wheel` | finished | 18,347 | 2,529 | +1,081 WC, +1,475 BC | +49 WC, +19 BC | 0 |
| `coa_rtx` | finished | 24,995 and 5 macros | 10,613 | +1,283 WC, +1,696 BC | +66 WC, +13 BC | 0 |
| `coa_ctrl` | finished | 26,723 | 3,631 | +1,287.4 WC, +1,726.6 BC | +64.1 WC, +16.0 BC | 0 |
| `coa_template_store` | finished | 22,833 and 1 macro | 6,283 | +195 WC, +832 BC | +67 WC, +30 BC | 0 |

## Known issues

Each line is a target not met or not measured, or a weakness found by a
test, a probe or by reading the design. None of them corrupts data or
stops the engine. Item 18 gives what a reset drops from the counters,
as the specification does.

1. `make synth` times each unit before placement with ideal wires and
   clocks, and hold is not checked there. Units are timed alone with the
   SDC's port budgets, and only the joined run times paths across units
   whole. The timer wheel is synthesized without resource sharing
   (`-noshare`) to finish in time, so its cell count is high.
2. The byte counters are proved modulo 16 only, and the timer proofs keep
   the tick configuration constant, so the single early wrap after a
   smaller `TICK_MODULUS` is checked in simulation only. That wrap makes
   `TIME_NOW` up to 1 us early, so a timer armed before the write can
   expire up to 1 us early in real time.
3. The session table still has 64-way read muxes for six readers (large
   build); a register-file wrapper for the pipelined readers was not
   tried. The counters' pending counts are flops too (about 2,900 in the
   large build), which doubles the cells of `coa_ctrl`.
4. The Murphi models do not model the timers as time, the message model was
   cut down to run within five minutes, and it keeps segments only up to 2
   bytes behind SND.UNA, so older delayed duplicates are not checked (see
   `doc/models.rst`).
5. RTT saturation at 2^20 - 1 us is not tested, because it needs a wait of
   over 1 s.
6. A held template write waits for the orders in flight on its template,
   up to two frame times with an order staged behind the active one, not
   one frame time.
7. The loss and latency tests do not saturate the line (about 8,000 to
   19,000 background beats per run).
8. When the go-backs of several sessions take turns, a few MAC-ready cycles
   can pass idle after one session's short last segment (3 to 4 in 188
   segments in the unit test), and on a line with no pause between frames
   4 cycles pass idle between resent frames. Every resent frame's first
   beat is valid 5 cycles after the last beat of the frame before it, at
   caps of 128 and 1,518 bytes and MSS 1,460, both builds
   (`resend_back_to_back_no_pause_128_1460` and
   `resend_back_to_back_no_pause_1518_1460`, `make test`).
9. A resent segment takes RCV.NXT and the window when it is planned, up to
   a frame time before it is built, and it is bounded by the window read
   then, so it can pass a window that the peer shrank since (RFC 9293
   allows this). tshark flags nothing in `go_back_into_shrunk_window`, and
   the pcap check measures data against the highest edge the peer ever
   advertised, so only the peer model counts such segments. While the
   window stays small, a go-back sends one window per RTO, because an ACK
   does not continue it.
10. A FIN that arrives after the TIME_WAIT expiry has acted but before
    control writes CLOSED (10 cycles with control idle) is acknowledged, and
    the session closes without restarting TIME_WAIT.
11. A lone FIN into a zero window is resent by a fast retransmit but waits
    for the window after an RTO, which sends a probe instead.
12. A change of `LOCAL_MAC` or `LOCAL_IP` while sessions are open is
    documented as not allowed but not enforced.
13. The gate-level run covers its two tests only. Retransmission, timers,
    received payload and counters are not simulated at gate level, and
    `tdata` and `tkeep` of both streams are X while their valid is low.
    The risk gate's small build keeps every memory in flops, so its
    gate-level run simulates no macro, and the engine beside it is RTL.
14. Mutant M08 was removed because it did not build. The old text of M23
    stands more than once in its file, so the runner finds it by its line
    number only. Mutant results are in `doc/mutants.rst`.
15. `rtl/coa_toe.v` has about 970 non-blank lines, nearly all port
    declarations and named connections, and is not split.
16. `coa_fifo` needs a power-of-two depth; the design uses 2 and 4.
17. Some ports break the naming rules. Registered outputs of several units
    (for example the launch's `ack_sent_*` and the receive segment's
    `rx_wr_*`) are not named with `_reg`. Strobes that have no ready or
    grant (for example `nxt_wr_*`, `fin_done_*` and `req_*`) have no `s_`
    or `m_` prefix, and neither do a few strobe pairs between the
    submodules of one unit, whose names do not form one bus: control's
    `command_start` with `busy` and `command_port_request` with
    `take_command`, `frame_ready` with `frame_start` in the arbiter's
    control frame builder, `word_valid` with `pop` in the launch reader,
    and `visit_take` with `visit_hold` in the timer slots. Renaming the
    strobes touches the top level, the testbenches and mutant texts, and
    the pairs need new names rather than a prefix, so both were left for a
    later version.
18. `RTO_TIMEOUTS` is exact only while RTO_MIN and the tick leave at least
    1,100 cycles between two RTOs of one session (24 cycles per microsecond
    at an RTO_MIN of 50 us), a limit that the specification states and the
    counter checker asserts. A reset drops the pending counts and queued
    increments, so events taken in the last 1,100 cycles before it can be
    missing from the counters, as the specification also states. The sizing
    of the fast retransmit queue for a burst after an RTO storm is argued in
    `doc/units.rst` and asserted in simulation, not proved.
19. The turn that a refused trigger gives background frames lasts one
    cycle, so it is lost when no background frame is ready in that cycle.
    An order whose handshake falls in that cycle can wait behind one whole
    background frame even on a line that was idle at its trigger (at most
    one capped frame plus 1 cycle, inside the bound under retransmission),
    and a SYN is cut only from cycle 3 of an order that passed its check.
20. The connection states are tested under loss by targeted faults, each
    of the SYN, the SYN-ACK, its ACK, either FIN, the ACK of the peer's FIN
    and either RST lost, duplicated and delayed, and by closes from either
    end and reopens under 1% loss, reordering and duplication
    (`test_connection_loss`). At 1% the random run meets only a few faults
    on SYN, FIN and RST frames per seed. When the RST of a host abort is
    lost, the peer stays half-open, because the engine drops a segment of
    a CLOSED session without the RST reply of RFC 9293, as the
    specification states. This is checked only with a peer that sends
    nothing afterwards.
21. The risk gate's `SETTLED` rule is a timing assumption. It holds when
    every order has its result within `SETTLE_TIME` cycles, so a MAC that
    pauses longer than that after a reset of the gate alone can bring an
    old result after `SETTLED`, where it is matched to a new order's
    record. The specification says how to set `SETTLE_TIME` for a pausing
    MAC or to check the engine's own state instead.
22. An exposure or used-notional update that saturates at -2^63 or
    2^63 - 1 is not restored exactly by its undo. Only adjustments can
    bring a value near those limits.
23. The loop from the engine's trigger ready through the gate's drain abort
    back into the engine's decision input is timed by neither block's
    synthesis alone, and the joined blocks are not timed together.
24. The risk gate's layout (`make pnr` of its small build) has not been
    run, so the gate has no release yet. Its small build synthesizes to
    72,871 cells with every memory in flops, over the 40,000 that one
    layout run is sized for, so it would be laid out unit by unit.
25. The risk gate holds one low word for each kind of 64-bit register (the
    maximum notional and the credit), shared by all entries, so two
    writers that interleave 64-bit writes to different entries corrupt a
    value. The specification asks for the two words of one register back
    to back.
26. The gate's top-level tests do not reach a table write met by a trigger
    1 or 2 cycles after its write handshake, rate and burst writes while
    the tick runs, a `TICK_MODULUS` written below the current phase, or a
    trigger-time failure met by a kill in cycle 3. The unit tests of the
    tables, the rate buckets and the tracker check these at their own
    ports, so the cycles counted from the AXI4-Lite write handshake are not
    tested. An AXI4-Lite transfer cut by a reset of the gate is not
    tested, because the AXI4-Lite model cannot recover from a response that
    never comes.
27. A `TICK_MODULUS` written below the risk gate's current phase makes the
    gate tick in every cycle, the phase falling by the modulus less the
    increment each time, until it is below the modulus, as the specification
    states. With a modulus just above the increment that is thousands of
    ticks in a row, so the token buckets refill faster than their rates for
    that time. The engine's tick counts such a phase as one wrap instead.
28. The layout constraints give three cross-unit paths that finish in the
    cycle they start a split of the period: the trigger through the launch
    to the template store's descriptor address, a session reset through the
    launch to the store's header read address, and the MAC's tready through
    the arbiter and the launch to the SND.NXT write and its readers. Every other
    unit input is timed from 0.2 of the period in each unit's layout. No run
    checks that every other unit output comes from a flop through little
    logic, so a path that does not is timed whole only by the joined run of
    `make synth`, before placement.
29. A SYN-ACK that ends 5 to 10 cycles before a host abort's CLOSED write is
    taken by the old connection, but its effects come after the write. The
    ACK it asks for is requested after the abort has dropped the session's
    pending control frames, so it leaves after the abort's RST. The
    SYN-ACK's event reaches control when the session is CLOSED, so the
    session's ESTABLISHED event bit is not set, which also happens when the
    SYN-ACK ends 11 or 12 cycles before the write. No reopen sees either.
    `abort_after_old_segment` fails on it on both builds and is listed as a
    known issue in `dv/tests/test_top.py`.
