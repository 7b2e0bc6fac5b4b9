# Langouste-MAP

Langouste-MAP is an ingress match-action pipeline for four 100GbE ports, written
in SystemVerilog for a 600 MHz clock on ASAP7. Frames are stored whole in a
buffer per port, parsed into a 3,584-bit packet header vector (PHV), processed
by a chain of identical match-action stages, rebuilt by a deparser and handed to
the traffic manager on four egress lanes. Firmware configures the block through
a command FIFO on a 32-bit AXI4-Lite port.

```
 rx0..3 ──► lgs_port_in x4 ──► lgs_parse ──► lgs_stage 0 ──► ... ──► lgs_stage N-1 ──► lgs_deparse ──► tx0..3
            (check, 32 KB       (dispatch,     xbar/hash, exact,                        (rebuild,
             buffer per port)    8 engines,    tcam, action,                             checksums,
                 ▲               reorder)      salu x2, cntmtr                           4 streamers)
                 │                  ▲              ▲                                          │
                 └──────────────────┼──────────────┼───────── payload reads, credits ◄────────┘
                                    │              │
 AXI4-Lite ──► lgs_ctrl ── configuration bus, commit, control and scrub slots, table channel
 irq_o     ◄──          ◄── drop, parse error and ECC events, control slot results
```

## Documents

- `doc/interface.rst`: ports, registers, descriptors, statuses, ordering rules
  and the configuration entry formats of every unit.
- `doc/design_review.rst`: faults found in the architecture, their fixes and the
  tests that cover them.
- `sw/lgs_regs.h`: the register header for firmware.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, `.f` file lists, Verilator lint waivers |
| `dv/model/` | transaction-level reference model (`lgsmodel`) and its self-tests |
| `dv/unit/` | unit testbenches (cocotb) |
| `dv/tb/`, `dv/env/`, `dv/tests/` | top-level testbench, environment and tests |
| `dv/known_failures.txt` | failing test cases of the known issues, reported without failing the run |
| `dv/tests/cases/` | test programs written for the project |
| `dv/mutants/` | mutant table and scripts |
| `dv/formal/` | SymbiYosys property proofs and the checkers bound into the unit testbenches |
| `doc/` | specification in reStructuredText |
| `syn/` | elaboration script and synthesis set-up |
| `sw/` | C register header |

## Build and test

The tests need Verilator 5.052, slang, Yosys with `read_slang`, Python 3.11 and
the packages `cocotb==2.1.0`, `cocotbext-axi==0.1.28`, `scapy==2.8.0` and
`pytest`. The test command is

```
bash .ci/run
```

which installs the Python packages and runs `make lint`, `make test`,
`make elab`, `make formal` and `make mutants`, and ends with a count of the
targets that passed. Lint runs first and alone, because Verilator's lint of
the largest build takes most of a 24 GB machine; the others then run side by
side. The targets can also be run one at a time.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and on the ends of the parameter ranges |
| `make test` | every unit testbench, the model self-tests and the top-level tests (two stages, traffic on all four ports), through pytest |
| `make elab` | Yosys `read_slang` on the smallest build, failing on latches, loops, undriven and multiply driven nets |
| `make formal` | the SymbiYosys property proofs of `dv/formal` (ECC event counts, FIFO order, arbiter wait bound, one response per command, SECDED), all unbounded |
| `make mutants` | the mutants of the units listed in `dv/mutants/enabled.txt`, each against its unit test, the hand-written regression mutants of `dv/mutants/regressions.tsv`, and the SymbiYosys equivalence proofs of the survivors listed in `dv/mutants/proved.txt` |
| `make targets` | the eight- and twelve-stage top-level tests, the large range-end build and the target measurements (not part of `.ci/run`) |
| `make synth` | OpenROAD-flow-scripts synthesis of every distinct unit at full size and its timing before placement (not part of `.ci/run`) |

## Features

Each item below is in the RTL and exercised by the unit testbenches named in
`doc/design_review.rst` or by the top-level tests.

- Four ingress ports with frame checks (runt, over 9,216 bytes, MAC error,
  `tkeep` errors, missing SOP, SOP inside a frame, buffer full), each drop
  counted by reason, and a 32 KB store-and-forward buffer per port in two
  word-interleaved single-port banks, read by the parser and the egress lane
  through bank allow vectors that come from registers, with a bound on
  refused payload reads that makes the egress latency independent of the
  bank phase.
- Parser with round-robin admission under lane credits (64 per lane up to
  eight stages, 128 above) and per-port context shares, eight identical
  engines of four contexts completing one step per cycle each, window reads,
  extracts and placement through log-depth byte shifters, a shared 128-entry
  parse TCAM, run and field extracts, length-field shifts, stacks that offset
  containers and header ids, every error code with a per-state policy (drop,
  continue, CPU), the 32-step budget, reorder to per-port order, pipeline
  time stamps and checksum records for an outer and an inner IP level.
- Match-action stages, identical modules with the stage number on a port,
  with a 64-byte byte crossbar over the 448 PHV bytes, two programmable
  CRC-32 hashes and a separate exact index pair, a 4-way cuckoo exact table
  with an 8-entry stash that drains back into the ways between commands and
  at the end of an insert, SECDED, hitless insertion of at most 8 moves within
  64 cycles at every scrub rate, a two-cycle priority TCAM, 256 action words
  of 32 untyped operations merged per container in three epoch copies, two
  stateful arrays with same-index forwarding, 1,024 counter pairs and 512
  RFC 2698 meters.
- Deparser with header compaction by header id, IPv4 header checksums of both
  levels, RFC 1624 updates of the inner and the outer TCP or UDP checksum over
  the whole covered header region, header growth to 256 bytes, four egress
  streamers with `sof`, drop, drop with mirror and CPU punts.
- Control plane with the command and response FIFOs, argument buffer with
  poisoning, every error status, shadow configuration with two epoch banks
  and commit, control slots ordered between packets, the exact-table channel,
  the scrubber (every damaged action copy corrected in the pass that finds it
  or by the commit load that copies it, every exact way corrected, no scrub
  request lost), drop and parse error counters, ECC counters that count every
  event of every stage in the cycle it happens, each exact correction once,
  and the interrupt.

## Measured results

The figures below were measured on the RTL of this landing by the make target
named in each row. The eight- and twelve-stage runs used the hierarchical
simulation builds of `make targets` (`top_s8`, `top_s12`), two tests at a time
on the 24 GB build machine.

| Target | Required | Measured | Target that runs it |
|---|---|---|---|
| EOP accepted to first egress beat, 1 stage | reported | 54 to 57 cycles by frame length, equal for hit and miss | `make test` |
| EOP accepted to first egress beat, 8 stages, hit and miss | at most 200 cycles, independent of hit or miss | 166 to 169 cycles by frame length, equal for hit and miss | `make targets` |
| EOP accepted to first egress beat, 12 stages | reported | 230 to 233 cycles by frame length, equal for hit and miss | `make targets` |
| 10,000 back-to-back 64-byte frames on four ports, 8 stages, all stages active | one packet per clock, zero drops | 10,000 frames in 10,002 cycles (0.9998 per clock), zero drops, no ingress stall, per-port order kept | `make targets` |
| the same at 12 stages | one packet per clock, zero drops | 10,000 frames in 10,002 cycles (0.9998 per clock), zero drops, no ingress stall, per-port order kept | `make targets` |
| 10% malformed frames mixed into line-rate traffic, 8 stages | no loss of good throughput, no corruption, every drop counted | 9,078 of 9,078 good frames out at the offered rate (0.877 per clock), every one of the 1,076 malformed frames counted as a receive drop, no buffer drop | `make targets` |
| 1,000 exact inserts under line-rate traffic at depth 1,024, up to 90% load | each within 64 cycles | every insert within 50 cycles (mean 17.3, at most 6 moves, 0 FULL) from 65.6% to 90.0% load, a read seeing the answer at most 49 cycles after the command write, 112,540 frames out meanwhile | `make targets` |
| simulation speed, 8 stages | reported | 544 cycles per second idle and 335 under traffic (544 and 335 per CPU second) with the hierarchical build, against 147 and 122 per CPU second for the flat build | `make targets` |

`make test` ran 152 pytest items on this RTL (109 unit and model
items and 43 top-level items): every unit testbench, the model self-tests
and the top-level set on a two-stage build with traffic on all four ports. All
passed. `make targets` ran 28 items on this RTL: the eight-stage end-to-end set
(18 cases), the eight-stage scrub case, latency and line rate at eight and
twelve stages, the malformed and budget-exhausting traffic, the timed inserts,
the simulation speed and the large range-end build. All passed except
`line_rate_budget`, as the known issues describe. The top-level set includes
every test program (VXLAN termination with an ACL, the per-flow SYN counter,
metered rate classes, the ECMP hash split and a random program), the corner
cases (one register index hit on consecutive cycles from four ports with
register reads between packets, lookups during cuckoo moves, a double-bit error
on the move path, commit with old-epoch packets in flight, the parse budget on
exactly the last step, `tkeep` all zero on `tlast`, a table filled to StFull,
emptied by a quarter and refilled while every stash key is looked up, outer and
inner checksums of VXLAN frames rewritten at either level or both, with the
zero UDP checksum rules) and the error cases (single- and double-bit errors
planted in every ECC-protected table, events of several sources and both
stages in one cycle, meter configuration over a damaged word, the scrubber on
errors that no packet touches, at interval 1 against control slots, during
back-to-back inserts and cuckoo searches and during a commit, with its counts
compared with the model). Each top-level test checks at its end that every
frame came out once or was counted once as a drop, per-port order, every
touched stateful word, counter and meter against the model, the ECC counters
and every TCP and UDP checksum with scapy.

The fixes of the losses of error statistics, scrubbing and checksums are also
shown by the hand-written regression mutants of `dv/mutants/regressions.tsv`
(deliberate test bugs), each of which brings one loss back and is caught by
its unit test in `make mutants`.

## Synthesis

`make synth` synthesizes the default build (eight stages, exact depth 1,024,
128 TCAM entries, stateful depth 4,096) with OpenROAD-flow-scripts on ASAP7
and times it before placement at 1,667 ps, setup at the slow corner (WC) and
hold at the fast corner (BC). Each distinct unit is synthesized once at the
parameters its parent gives it, with the RAM wrappers mapped onto the fakeram
macros. A unit that contains other units keeps them as black boxes and times
them through the boundary models that OpenSTA writes at the end of their own
runs, so a path that crosses a unit boundary is timed in the parent.
`repair_design` buffers high-fanout nets before timing, and reset pins are not
timed. Cells are counted before that buffering and without macros, and a
parent's count includes its children. "Through" counts the combinational
input-to-output arcs of the unit's boundary model.

Every distinct unit was synthesized and timed at full size on the RTL of this
landing. The units that it changed (`lgs_port_in`, `lgs_exact`,
`lgs_action_mem`, `lgs_action`, `lgs_stage`, `lgs_deparse` and `lgs_top`)
were run again, and the others keep the figures of their runs on the same
RTL. `lgs_top`, whose own logic is 11 cells of wiring, times the paths
between all units through their boundary models.

| Unit | Cells | Macros | WC setup slack (ps) | BC hold slack (ps) | Through |
|---|---|---|---|---|---|
| `lgs_port_in` | 10,854 | 8 | 544 | 12 | 0 |
| `lgs_ctrl` | 55,231 | 0 | 534 | 34 | 0 |
| `lgs_parse_ctx` | 23,639 | 0 | 911 | 37 | 1 |
| `lgs_parse_engine` (4 contexts) | 219,963 | 0 | 45 | 33 | 0 |
| `lgs_parse_tcam` (128 entries, 8 lookups) | 691,023 | 0 | 220 | 42 | 249,984 |
| `lgs_parse` (8 engines and the TCAM) | 2,785,255 | 0 | **-529** | 33 | 26 |
| `lgs_xbar_slice` | 27,914 | 0 | 523 | 43 | 0 |
| `lgs_xbar_crc` | 7,171 | 0 | 880 | 43 | 0 |
| `lgs_xbar_hash` (8 slices and 2 CRC blocks) | 242,248 | 0 | 470 | 33 | 0 |
| `lgs_exact` (depth 1,024) | 133,945 | 192 | 318 | 31 | 0 |
| `lgs_tcam` (128 entries) | 96,931 | 0 | 668 | 35 | 0 |
| `lgs_action_slot` | 9,182 | 0 | 690 | 33 | 0 |
| `lgs_action_mem` | 155,484 | 228 | 342 | 30 | 0 |
| `lgs_action` (32 slots and the memory) | 630,173 | 228 | 414 | 33 | 18,304 |
| `lgs_salu` (depth 4,096) | 32,656 | 64 | 414 | 33 | 0 |
| `lgs_cntmtr` | 41,721 | 44 | 189 | 27 | 0 |
| `lgs_stage` | 1,225,993 | 670 | 409 | 24 | 0 |
| `lgs_deparse` | 465,209 | 160 | 137 | 21 | 0 |
| `lgs_top` (the default build) | 13,157,066 | 5,552 | 117 | 33 | 0 |

Every unit meets 1,667 ps on its own except `lgs_parse`: the parse TCAM's
read of the first matching entry (a tree of two-way selects over 128 entries)
and the engine's use of that entry in the same cycle (length field, next
cursor and lookahead positions) come to 2,196 ps, so the parser as a whole
misses by 529 ps (total -24,145 ps). The through arcs of `lgs_parse_tcam` and
`lgs_action` are paths inside `lgs_parse` and `lgs_stage`, which time them.
The worst path of `lgs_top` runs from `lgs_ctrl` into `lgs_parse` (+117 ps).

## Known issues

- `lgs_parse` misses 1,667 ps by 529 ps (`make synth`) on the path from the
  parse TCAM's read of the first matching entry to the engine's step in the
  same cycle. Two attempts were made: the shifter restructure of the engine,
  and the registered lookahead positions, checksum span position and
  entry-priority tree, which brought the engine alone from -243 ps to +45 ps.
  Registering the entry read makes the step three cycles long, which with four
  contexts per engine would cost throughput on short frames, and has not been
  done.
- Area goals missed after two attempts, with the best figures: `lgs_action`
  630,173 cells against 500,000, whose largest parts are the 27 SECDED
  decoders and encoders of the action RAMs and the operand reads of the 32
  slots; the parse engine 219,963 cells against 120,000; `lgs_stage`
  1,225,993 against 1,100,000. Several leaves are far above the 40,000 cells
  that the layout flow takes unit by unit: `lgs_parse_tcam` (691,023, eight
  lookups into 128 entries), `lgs_deparse` (465,209, not split into leaves),
  `lgs_action_mem` (155,484), `lgs_exact` (133,945) and `lgs_parse_engine`'s
  own logic (125,407).
- Not every unit boundary is registered: `lgs_parse` has 26 combinational
  arcs (the port descriptor pop and the admission outputs follow
  `desc_valid_i`, `enable_i` and `epoch_i` in the same cycle), `lgs_action`
  has 18,304 inside the stage (for example `color_i` to `phv_o`) and
  `lgs_parse_ctx` has one inside the engine.
- The fast-corner boundary models that `syn/timing.tcl` writes from its
  two-corner session carry the slow-corner delays, so hold checks across a
  child boundary are optimistic. Re-timed with models written from a
  fast-corner session alone, every parent met hold (+12 ps to +33 ps) on an
  earlier RTL. The flow has not been changed.
- With 10% budget-exhausting frames among back-to-back 64-byte frames on four
  ports (`tb_targets.line_rate_budget`), the ports drop good frames for
  buffer space: at eight stages 1,682 frames are dropped and 7,463 of 8,980
  good frames come out, 0.635 of the offered good rate against the bound of
  0.694 in the design review (DR11). A budget frame holds its parse context
  for at least 64 cycles, and the frames of its port behind it wait in their
  contexts for per-port order, so the 16 contexts of a port, not the steps,
  limit throughput. No lane is out of order, but from the first buffer drops
  on the scoreboard reports mismatched frames on port 3 (50, where it stops
  recording), which have not been analysed.
- At twelve stages the EOP-to-first-beat latency is 230 to 233 cycles. The
  200-cycle limit is required of the eight-stage default build only.
- The stage takes 16 cycles instead of the 14 of the architecture's budget,
  because the meter colour arrives five cycles after its request and every
  stateful result is merged in that cycle.
- The window fetch of the parser is given a buffer bank only when neither the
  ingress write nor the expected payload read of the egress lane takes it. While
  a port writes and its egress lane reads a long frame in every cycle, the
  fetch of that port waits. At line rate with 64-byte frames it took 1% more
  cycles than with the alternating schedule it replaced (port unit test).
- The exact table's stash is eight entries of flops without ECC, as the
  architecture places it, so an upset in a stash entry is neither detected nor
  corrected. `lgs_exact_engine.sv` has 735 lines and has not been split.
- The reference model's scrub slots read all three action copies also while
  a commit loads a bank, which the block skips, so the top-level tests compare
  ECC counts with the model only for scrub slots outside a commit.
- The three surviving mutants (M22, M26 and M28) are proved equivalent with
  SymbiYosys miters (k-induction) rather than with eqy or mcy. The M26 proof
  assumes the header length bound that the frame builder asserts, and the M22
  proof compares the stateful output value only while its valid is asserted
  (`dv/mutants/proved.txt`).
- The one-hot AND-OR select by bit column is still written three times
  (`lgs_action_pick`, `lgs_action_merge`, `lgs_xbar_slice`).
- `.ci/run` passed in 59 minutes on this RTL (commit `5f1fef7`; the later
  commits change the proof harnesses, the checker bind files, their unit test
  lists, a comment in `dv/sim.py`, the documents and, in `lgs_exact_engine`,
  one placement step shared by inserts and drains, after which `make formal`,
  the common, control, exact and stage unit tests and the engine's mutant rows
  were run again and passed): lint 25 minutes alone, then
  test 13, elab 3, formal 3 and mutants 21 minutes side by side, against the
  aim of ten minutes. Verilator's lint of the default and the largest build
  takes about 15 and 22 GB, so it cannot run beside the other targets on a
  24 GB machine, and hierarchical verilation does not reduce a lint run.
- Two package functions are used by no unit (`lgs_image_byte` in `lgs_pkg`
  and `lgs_cnt_read` in `lgs_stage_pkg`).
- The coverage target and `make pnr` are not built yet.
