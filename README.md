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
  while they are read.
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

The checks need Verilator 5.052, slang, Yosys with read_slang, eqy, tshark
and the Python packages in `dv/requirements.txt`. The test command is

```
make lint elab test mutants
```

`make lint` runs Verilator `-Wall` and slang on both builds, `make elab` has
Yosys look for latches, combinational loops, undriven and multiply driven
nets on both builds, `make test` runs the unit and top-level cocotb tests
with pytest, and `make mutants` runs every row of the mutant table against
its test. `bash .ci/run` installs what these need and runs them. Outside CI,
`make model` runs the Murphi protocol models (Debian package rumur), and
`make synth` synthesizes the large build for ASAP7 with Yosys and times it
in OpenROAD's OpenSTA after pre-placement buffering.

## Measured results

Each figure names the make target that measured it. Targets are those of
the requirements.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Trigger to first valid beat, idle line | 3 cycles | 3 cycles, beat k in cycle 3 + k (`trigger_latency`, large and small) | `make test` |
| 64-byte orders across all sessions | every beat the MAC accepts | large: 256 orders, 7,680 beats in 9,579 cycles with no MAC-ready cycle idle while an order waited; small: 96 orders, 0 such cycles (`all_sessions_line_rate`) | `make test` |
| Late field at byte offset B | accepted up to cycle B/4 - 2 | accepted at B/4 - 2 and forced abort at B/4 - 1, both modes, even and odd B (`late_field_deadline`) | `make test` |
| First beat under saturating retransmission | remainder of one capped frame plus 3 cycles | not measured: the retransmit builder is not built | none |
| Clock, large build, slow corner | 3103 ps | worst setup slack +476 ps (transmit arbiter), 286,380 cells and 137 macros after synthesis; before placement, with ideal wires and clock | `make synth` |
| Protocol models | no error | order pipeline: 100,524 states, message model: 1,117,536 states, no error | `make model` |
| Mutants | every row killed or proved equivalent, at most two waived | 26 rows: 25 killed, 1 proved equivalent by eqy (M13), none waived | `make mutants` |

`make synth` per unit (large build, slow corner, before placement):

| Unit | Cells after synthesis | Macros | Worst setup slack (ps) |
|---|---:|---:|---:|
| u_launch | 31,031 | 0 | +787 |
| u_template_store | 18,424 | 69 | +788 |
| u_session_table | 100,637 | 0 | +739 |
| u_rx_parser | 63,940 | 4 | +1003 |
| u_rtx | 10,959 | 64 | +2332 |
| u_tx_arbiter | 34,494 | 0 | +476 |
| u_ctrl | 24,451 | 0 | +1338 |

Boundary registers can carry the name of the unit they feed, so a slack can
be counted under its neighbour; `build/synth/coa_toe/unit_paths.txt` lists
the worst paths of each unit by name. The figures leave out placement, wire
parasitics, the clock tree, hold and the fast corner. `make pnr` does not
exist yet.

## Known issues

Each line is a feature not yet built, a target not met or not measured,
or a weakness found by a test, a probe or by reading the design.

1. Retransmission is not built: the ring's read side, go-back, fast
   retransmit and the retransmit stream. A lost frame is never sent again.
2. The timer wheel is not built: RTO, delayed ACK (every accepted segment is
   acknowledged at once instead), keepalive, zero-window probe and
   TIME_WAIT. A session in TIME_WAIT stays there until an abort.
3. Close (command 2) is not built and answers result 4. The top test
   `refusal_closing` is kept and expected to fail until it is.
4. Per-session and global drop counters, error status and the interrupt are
   not built; `irq` is always low.
5. The target "first beat under saturating retransmission within the
   remainder of a capped frame plus 3 cycles" is not measured, because there
   is no retransmission.
6. `make pnr` and the gate-level test of the synthesized netlist are not
   built; `make synth` times the design before placement only.
7. The session table's five read ports each carry the whole 405-bit entry.
   Synthesis is flattened so that unused fields are removed; with the
   hierarchy kept the table alone is about 331,000 cells.
8. The receive parser reads SND.NXT about six cycles before it applies an
   ACK. An ACK of bytes whose frame ended in those cycles is taken as above
   SND.NXT and answered with an ACK instead of advancing SND.UNA.
9. The receive FIFO holds at most 32 packets; a stalled host with many small
   segments reaches that limit before 4 KiB, and no test reaches it.
10. Control frames leave at most one per 18 cycles (about 78% of the line),
    because the arbiter has one staging buffer.
11. A memory that launch reads every cycle delays host accesses and the
    template sum for as long as it does so, and a held host write can wait
    behind repeated triggers on its template.
12. The open registers are read during the open, so writing them while an
    open is busy changes the open.
13. A FIN request waits for an order of its session that was force-aborted
    as undecided until the strategy decides it.
14. `coa_ctrl.v` has about 650 lines of logic, above the split guide of
    about 600.
15. Mutant M08 was removed because it did not build. Mutant results are in
    `doc/mutants.rst`.
16. The Murphi message model lets segments older than SND.UNA leave the
    network, so it does not check delayed duplicates older than SND.UNA
    (see `doc/models.rst`).
17. The mutant table holds 26 rows plus three kept for the timer wheel, one
    short of the 30 the requirements ask for; the next draw adds it.
