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
                 ▲               3-cycle step, salu x2, cntmtr                           4 streamers)
                 │               reorder)          ▲                                          │
                 │                  ▲              │                                          │
                 └──────────────────┼──────────────┼───────── payload reads, credits ◄────────┘
                                    │              │
 AXI4-Lite ──► lgs_ctrl ── configuration bus, commit, control and scrub slots, table channel
 irq_o     ◄──          ◄── drop, parse error and ECC events, control slot results
```

## Documents

- `doc/interface.rst`: ports, registers, descriptors, statuses, ordering rules
  and the configuration entry formats of every unit (`doc/formats/`).
- `doc/design_review.rst`: faults found in the architecture, their fixes and the
  tests that cover them.
- `doc/testplan.rst`: the coverage model, its exclusions and the cover points.
- `sw/lgs_regs.h`: the register header for firmware.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, `.f` file lists, the lint runner and its waivers (`rtl/lint`) |
| `dv/model/` | transaction-level reference model (`lgsmodel`) and its self-tests |
| `dv/unit/` | unit testbenches (cocotb) |
| `dv/tb/`, `dv/env/`, `dv/tests/` | top-level testbench, environment and tests |
| `dv/known_failures.txt` | failing test cases of the known issues, reported without failing the run |
| `dv/tests/cases/` | test programs written for the project |
| `dv/coverage/` | cover modules bound into the RTL, the exclusion list and the coverage check |
| `dv/mutants/` | mutant table and scripts |
| `dv/formal/` | SymbiYosys property proofs and the checkers bound into the unit testbenches |
| `dv/gl/` | gate-level checks of laid-out leaves |
| `syn/` | elaboration script, synthesis and layout set-up (one `config.mk`, one SDC) |
| `sw/` | C register header |

## Build and test

The tests need Verilator 5.052 (with `verilator_coverage`), slang, Yosys with
`read_slang`, SymbiYosys, Python 3.11 and the packages `cocotb==2.1.0`,
`cocotbext-axi==0.1.28`, `scapy==2.8.0`, `pytest` and `pytest-xdist`. The test
command is

```
bash .ci/run
```

which installs the Python packages and ccache, sizes its jobs from the cores
and the available memory (about 3 GB a job, after 6 GB for elaboration), runs
`make test` and `make coverage` beside `make elab` and beside `make lint` and
`make formal` (half the jobs) followed by `make mutants` (all the jobs, one
compile process each), and ends with the time taken and a count of the
targets that passed. The targets
can also be run one at a time.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` on every unit of the `rtl/*.f` lists at each parameter set of the shipped builds that reaches it (the parse engine, the parse TCAM and the crossbar and hash, which no parameter reaches, once each, and stubbed in their unit's runs), `lgs_top` over port stubs of its units at 1, 8 and 12 stages, and slang on the whole top of each shipped build |
| `make test` | every unit testbench, the model self-tests and the top-level tests (two-stage build, traffic on all four ports), through pytest, with coverage collected |
| `make coverage` | merges the coverage data of the last `make test` and checks 90% of lines, 90% of branches and every cover point of the test plan |
| `make elab` | Yosys `read_slang` on the smallest build, failing on latches, loops, undriven and multiply driven nets |
| `make formal` | the SymbiYosys proofs of `dv/formal` (ECC event counts, FIFO order, arbiter wait bound, one response per command, SECDED, stateful forwarding, parser output order, the lane credits of the parser's dispatch and of the egress lane), side by side |
| `make mutants` | the drawn mutants of the units in `dv/mutants/enabled.txt` and the hand-written regression mutants of `dv/mutants/regressions.tsv`, each a deliberate test bug applied to a copy and run against its test, then the eqy proofs of the survivors in `dv/mutants/proved.txt` and the miters of the waived ones |
| `make targets` | the one-, eight- and twelve-stage top-level tests, the small- and large-size range ends, the exact-table stash drain and the target measurements (not part of `.ci/run`) |
| `make synth` | OpenROAD-flow-scripts synthesis of every distinct unit at full size and its timing before placement (not part of `.ci/run`) |
| `make pnr` | the stock OpenROAD flow on the leaves of `syn/Makefile`'s `LEAVES`, the layout table and the gate-level checks (not part of `.ci/run`) |

Lint runs every unit on its own, at most 1.56 GB a run (the stage), and 366 s
of processor time in all for its 33 runs (`make lint` on this RTL). Elaboration
is one Yosys process of 421 s and 5.5 GB. `make formal` runs its 22 proofs in
660 s of processor time. The two-stage top-level build with coverage takes
2,228 s of processor time and 2.1 GB, and is the longest single step of
`make test`. The per-landing top-level tests all run on that one build. The
one-stage latency, the range ends at the small and the large sizes and the
exact-table stash drain at a full table moved to `make targets`. `make coverage`
on this RTL: lines 99.2% (1,256 of 1,266 points), branches 99.3% (1,563 of
1,574) and 88 of 88 cover points hit, with the exclusions of
`dv/coverage/exclusions.txt`.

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
- Parser with registered inputs and outputs, round-robin admission under
  lane credits (64 per lane up to eight stages, 128 above) and per-port
  context shares (24 of 48 at reset) with at most 12 frames of a port being
  parsed, placement of each frame in the engine with the fewest started or
  waiting contexts, eight identical engines of six contexts, each running a
  three-cycle step (key and compare, first-hit read, use of the entry) on
  three frames at once so that it completes one step per cycle, frames past
  their eighth step yielding their step slot to shorter ones, window reads, extracts and placement through log-depth byte
  shifters, a shared 128-entry parse TCAM held in blocks of 16 entries, run
  and field extracts, length-field shifts, stacks that offset containers and
  header ids, every error code with a per-state policy (drop, continue, CPU),
  the 32-step budget, reorder to per-port order, a bounded pause at a commit,
  pipeline time stamps and checksum records for an outer and an inner IP
  level.
- Match-action stages, identical modules with the stage number on a port,
  with a 64-byte byte crossbar over the 448 PHV bytes, two programmable
  CRC-32 hashes and a separate exact index pair, a 4-way cuckoo exact table
  with an 8-entry stash that drains back into the ways between commands and
  at the end of an insert, SECDED, hitless insertion of at most 8 moves within
  64 cycles at every scrub rate, a two-cycle priority TCAM, 256 action words
  of 32 untyped operations merged per container in three epoch copies (one
  leaf each), two stateful arrays with same-index forwarding, 1,024 counter
  pairs and 512 RFC 2698 meters, and an output register that merges the
  stateful results and the meter colour.
- Deparser, in leaves of registered outputs, with header compaction by header
  id, IPv4 header checksums of both levels, RFC 1624 updates of the inner and
  the outer TCP or UDP checksum over the whole covered header region (one
  checksum step module, instantiated for each level), header
  growth to 256 bytes, four egress streamers with `sof`, drop, drop with
  mirror and CPU punts.
- Control plane, in a host leaf (AXI4-Lite, registers, response FIFO,
  counters) and an engine leaf (command FIFO, command engine, commit, slots),
  with the argument buffer with poisoning, every error status, shadow
  configuration with two epoch banks and commit, control slots ordered
  between packets, the exact-table channel, the scrubber, drop and parse
  error counters, ECC counters that count every event of every stage in the
  cycle it happens, and the interrupt.

## Measured results

Each figure names the make target that measured it and the RTL it ran on.
"This RTL" is the parser of this landing (the step slot classes and the
limit of frames being parsed per port), measured before the deparser's two
checksum steps became one module, a change that the deparser unit tests and
the two-stage checksum cases show to leave its output unchanged. "Previous
RTL" is the landing before, with the same three-cycle step but without the
step slot classes. The runs of this RTL were made on revision a2d2138, those
of the previous RTL on c3dcca5.

| Target | Required | Measured | Target that runs it, RTL |
|---|---|---|---|
| EOP accepted to first egress beat, 2 stages | reported | 76 to 79 cycles by frame length, equal for hit and miss | `make test` (`tb_targets.latency`), previous RTL |
| EOP accepted to first egress beat, 8 stages, hit and miss | at most 200 cycles, independent of hit or miss | 172 to 175 cycles by frame length, equal for hit and miss | `make targets`, this RTL |
| EOP accepted to first egress beat, 12 stages | reported | 236 to 239 cycles by frame length, equal for hit and miss | `make targets`, previous RTL |
| 10,000 back-to-back 64-byte frames on four ports, 8 stages, all stages active | one packet per clock, zero drops | 10,000 frames in 10,005 cycles (0.9995 per clock), zero drops, per-port order kept, every frame out once or counted | `make targets`, this RTL |
| the same at 12 stages | one packet per clock, zero drops | 10,000 frames in 10,004 cycles (0.9996 per clock), zero drops | `make targets`, previous RTL |
| 10,000 back-to-back frames of exactly eight parse steps, 8 stages | one packet per clock, zero drops | 10,000 frames in 10,047 cycles (0.9953 per clock), zero drops | `make targets` (`line_rate_eight_steps`), this RTL |
| 10% malformed frames, MAC-level kinds, 8 stages | no loss of good throughput, no corruption, every drop counted | 9,078 of 9,078 good frames out at the offered rate, every one of the 1,076 malformed frames counted as a receive drop | `make targets` (`tb_targets.line_rate_malformed`), this RTL |
| 10% malformed frames drawn from 20 MAC-level and parse-level kinds, 8 stages, stateful programs running | good throughput at least 0.99 of the offered good rate, no corruption, every drop counted once, no state changed by a dropped frame | 9,032 of 9,032 good frames out and checked against the model, 0.9968 of the offered good rate, 428 MAC-level and 598 parse drops each counted once by reason, stateful words, counters and meters equal to the model | `make targets` (`tb_perr.malformed_line_rate`), this RTL |
| 10% budget-exhausting frames among back-to-back 64-byte frames, 8 stages | loss at most the parse time of the bad frames (design review DR11, 0.766 of the offered good rate) | 7,072 of 8,980 good frames out, 2,123 dropped for buffer space, 0.580 of the offered good rate (0.612 on the previous RTL); no frame corrupted or out of order | `make targets` (`tb_targets.line_rate_budget`), this RTL, fails |
| 8-step frames of three ports at line rate, 8 stages | at most 200 cycles | 187 to 194 cycles | `make targets` (`latency_eight_step_three_ports`), this RTL |
| the same while the fourth port sends budget frames back to back | at most 200 cycles | 187 to 205 cycles, 16 of 1,800 frames over 200 (187 to 1,679 on the previous RTL) | `make targets` (`latency_budget_neighbour`), this RTL, fails |
| the same with one budget frame every 32 cycles | at most 200 cycles | 187 to 195 cycles | `make targets` (`latency_budget_neighbour_paced`), this RTL |
| frames around a commit under line-rate traffic, 8 stages | admission paused at most the parse time of the longest frame in flight, no frame lost | admission paused 262 cycles against a longest parse in flight of 29, 3,200 of 3,200 frames out, 175 to 446 cycles of latency | `make targets` (`latency_commit`), this RTL, fails |
| 1,000 exact inserts under line-rate traffic at depth 1,024, to 90% load | each within 64 cycles | every insert within 50 cycles (mean 17.3, at most 6 moves, 0 FULL) from 65.6% to 90.0% load | `make targets` (`cuckoo_inserts`), this RTL |

Of the eight-stage runs of the end-to-end tests, 8 of 19 ran and passed on
this RTL (`header_stacks`, `exact_and_tcam`, `register_back_to_back`,
`counter_clear_between_packets`, `commit_in_flight`, `malformed_mixed`,
`tm_backpressure` and `ecmp_program`); the others, the
eight-stage `scrub_every_ram`, `sim_speed`, the one-stage latency, the twelve-stage
runs on this RTL and the large-size range ends were not run.

`make test` holds every unit testbench, the model self-tests and the
top-level set on the two-stage build with traffic on all four ports:
every test program (VXLAN termination with an ACL, the per-flow SYN counter,
metered rate classes, the ECMP hash split and a random program), the corner
cases of the requirements, the error cases (single- and double-bit errors in
every ECC-protected table, the scrubber at every rate, ECC counts compared
with the model in every scrub slot, commit loads included), and one test per
parse error policy (`tb_perr`: a truncated lookahead, an extract past the
256-byte window, a TCP header cut short, IHL below 5 plain, behind a VLAN tag
and inside VXLAN, an IPv4 total length past the frame, a VLAN and an MPLS
stack one deeper than their slots, an exhausted budget and TCAM misses, on
four ports, with egress dissected by scapy and the state of every flow read
back and compared with the model). Each top-level test checks at its end that
every frame came out once or was counted once as a drop, per-port order,
every touched stateful word, counter and meter against the model, the ECC
counters and every TCP and UDP checksum with scapy. The scoreboard matches
frames by a tag in their padding when a test can drop frames for buffer
space. `make test` and `make coverage` on this RTL are reported in the
known issues, with the CI run.

## Synthesis

`make synth` synthesizes the default build (eight stages, exact depth 1,024,
128 TCAM entries, stateful depth 4,096) with OpenROAD-flow-scripts on ASAP7
and times it before placement at 1,667 ps, setup at the slow corner (WC) and
hold at the fast corner (BC). Each distinct unit is synthesized once at the
parameters its parent gives it, with the RAM wrappers mapped onto the fakeram
macros. A unit that contains other units keeps them as black boxes and times
them through the boundary models of their own runs, the slow-corner model
from a two-corner session and the fast-corner model from a session with the
fast libraries alone. `repair_design` buffers high-fanout nets before timing,
and reset pins are not timed. "Through" counts the combinational
input-to-output arcs of the unit's boundary model.

On this RTL `make synth` ran on these units, each with its timing before
placement: the parser units on revision 2bc4e03, the deparser units on
aeafcc8 and the others on f37c067, whose RTL this landing leaves unchanged.

| Unit | Cells | Macros | WC setup slack (ps) | BC hold slack (ps) | Through |
|---|---|---|---|---|---|
| `lgs_port_in` | 10,854 | 8 | 544.0 | 12.5 | 0 |
| `lgs_ctrl_host` | 26,766 | 0 | 624.0 | 34.3 | 0 |
| `lgs_ctrl_engine` | 28,847 | 0 | 755.8 | 35.0 | 0 |
| `lgs_ctrl` | 55,613 | 0 | 693.8 | 39.4 | 0 |
| `lgs_xbar_slice` | 28,104 | 0 | 520.3 | 43.2 | 0 |
| `lgs_xbar_crc` | 7,171 | 0 | 880.3 | 43.2 | 0 |
| `lgs_xbar_hash` | 243,768 | 0 | 444.9 | 33.1 | 0 |
| `lgs_exact` (depth 1,024) | 135,866 | 192 | 294.6 | 30.9 | 0 |
| `lgs_action_slot` | 9,263 | 0 | 686.7 | 33.1 | 0 |
| `lgs_salu` (depth 4,096) | 32,656 | 64 | 414.4 | 33.1 | 0 |
| `lgs_cntmtr` | 41,721 | 44 | 189.4 | 26.7 | 0 |
| `lgs_stage_out` | 22,750 | 0 | 796.4 | 38.5 | 0 |
| `lgs_deparse_cfg` | 21,469 | 0 | 863.2 | 38.5 | 0 |
| `lgs_deparse_emit` | 38,280 | 0 | 718.9 | 43.2 | 0 |
| `lgs_deparse_csum` | 14,900 | 0 | 557.3 | 33.1 | 0 |
| `lgs_deparse_l4` | 12,389 | 0 | 639.1 | 33.1 | 0 |
| `lgs_parse_step` | 4,580 | 0 | 153.3 | 38.5 | 0 |
| `lgs_parse_ctx` | 23,317 | 0 | 956.7 | 36.7 | 0 |
| `lgs_parse_extract` | 67,654 | 0 | -241.5 | not reached | not reached |

`lgs_parse_extract` misses the clock by 241.5 ps, from its input `step_i`
(after the 333 ps input delay) to the flop `x2_q`: a select decoded from the
step record fans out across the byte shifter in the cycle it arrives, and
about 380 ps of the path is fanout buffering. Its timing run did not finish,
so it has no boundary model, and at 67,654 cells it is above the 40,000 of a
layout leaf. The other units were not synthesized on this RTL: the action
copy, memory and unit, `lgs_tcam` at 128 entries, `lgs_stage`, nine of the
deparser leaves and `lgs_deparse`, `lgs_parse_key`, `_hit`, `_place`,
`_store`, `_policy`, the engine, the parse TCAM, `lgs_parse` and `lgs_top`.
Earlier figures: `lgs_tcam` (128 entries) 96,931 cells, +668 ps WC setup,
+35 ps BC hold; `lgs_parse_key` 38,365 cells, timing not finished.

The hold figures of a parent are taken against fast-corner boundary models
of its children: on `lgs_xbar_hash`, the worst hold through the slice outputs
is +38.6 ps with these models against +83.2 ps with the models of a
two-corner session, whose clock-to-output delays were close to the slow
corner's.

The leaves that the layout flow takes, with the parameters each is laid out
at:

| Unit | Leaves |
|---|---|
| `lgs_port_in` | itself |
| `lgs_parse` | per engine `lgs_parse_key`, `lgs_parse_hit`, `lgs_parse_step`, `lgs_parse_extract`, `lgs_parse_place` and six `lgs_parse_ctx`; `lgs_parse_store` (16 entries each, eight of them) and `lgs_parse_policy`; the dispatch, fetch, arbiter and checksum logic of `lgs_parse` itself |
| `lgs_stage` | `lgs_xbar_slice`, `lgs_xbar_crc`, `lgs_exact` (depth 256), `lgs_tcam` (16 entries), `lgs_action_slot`, `lgs_action_copy`, `lgs_salu` (depth 256), `lgs_cntmtr` (full size), `lgs_stage_out` |
| `lgs_deparse` | `lgs_deparse_cfg`, `_emit`, `_build`, `_ipv4`, `_ipsum`, `_l4`, `_region`, `_csum` (twice), `_gap`, `_pack_low`, `_pack_high`, `_beat`, `_lane` |
| `lgs_ctrl` | `lgs_ctrl_host`, `lgs_ctrl_engine` |

## Layout

`make pnr` runs the stock flow on leaves, from `syn/config.mk` with
`LAYOUT=1` and `syn/constraint.sdc`: a clock of 1,667 ps and, on every data
port, input and output delays of 333 ps maximum and 50 ps (inputs) and 0 ps
(outputs) minimum, taken from the clock pin of one of the leaf's own flops.
In the parent the flop at the other end of a port sits at the same clock
insertion delay as the leaf's flops, and taken from the ideal edge the
propagated clock after clock tree synthesis (about 425 ps WC and 290 ps BC in
`lgs_port_in`) turned every input path into a hold violation. There are no
timing exceptions. The arrays whose size is a parameter are laid out at the
bottom of their range (`lgs_salu` at depth 256, `lgs_tcam` at 16 entries,
`lgs_exact` at depth 256), and the others at full size, at 40% utilization
except `lgs_action_slot` at 10%, whose 3,784 pins need the longer die
perimeter. `syn/layout_report.py` reads the flow's reports into a table and
fails on a missing report or an unparsed line. The gate-level checks of
`dv/gl` run an Icarus simulation of each laid-out leaf's netlist from unknown
values through reset (every control output must be known from the first
cycle after reset), and one top-level test with the netlists of laid-out
leaves in place of their RTL.

No leaf finished layout on this RTL, so `make pnr` has not passed, the
gate-level checks have not run on a laid-out netlist of it, and release 1.0
is not declared:

| Leaf | Parameters | Synthesized cells | Reached |
|---|---|---|---|
| `lgs_tcam` | 16 entries | 12,039 | detailed routing, second pass (2,079 violations left), no setup or hold violation after clock tree synthesis and global routing |
| `lgs_salu` | depth 256 | 27,964 | global routing, no hold violation after clock tree synthesis |
| `lgs_action_slot` | full size, 10% utilization | 9,263 | global routing, pins placed (4,408 positions for 3,784 pins), 3 hold buffers |
| `lgs_port_in` | full size | 10,854 | clock tree synthesis re-run on its earlier placement only: 970 hold buffers (3,115 and a stop before the port delay change), input paths at +29 to +53 ps |

On the previous RTL `lgs_xbar_crc` met every target (8,194 cells, +918.5 ps
WC setup, +32.7 ps BC hold, 0 DRC, every net routed), its netlist left reset
with known outputs in Icarus, and `tb_e2e.ecmp_program` passed on the
two-stage build with its synthesized netlist in place of the RTL.

## Known issues

- `lgs_parse_extract` misses the clock by 241.5 ps in `make synth` (see
  Synthesis) and is above the 40,000 cells of a layout leaf; its byte shifter
  selects must be registered or split. Ten units and `lgs_top` were not
  synthesized on this RTL, and no leaf finished layout (`make pnr` has not
  passed on any leaf of this RTL), so release 1.0 is not declared.
- The port delays of a leaf are taken from the clock pin of the first
  non-macro flop of the leaf, so a clock skew inside the leaf (about 80 to
  100 ps) moves every port delay by that much, and a leaf without flops falls
  back to the ideal clock edge.
- `.ci/run` has not run whole on the landing's revision, and its time on two
  cores is not measured. On an earlier revision of this landing with the same
  RTL, on eight cores beside layouts, syntheses and other simulations (load of
  20 to 30), it took 6,097 s and 13,320 s of processor time without its
  mutants, which were stopped because its table was out of date: lint (33 of
  33 runs), elab, formal (22 of 22 proofs) and coverage passed (lines 99.2%,
  branches 99.3%, 88 of 88 cover points), and `make test` passed its 109 unit
  items and 48 of 50 top-level items, the two others being
  `tb_cmds.commit_during_commit` and `tb_errors.action_copies_during_commit`,
  which failed with the back-to-back driver and passed with the driver of this
  landing. With the 10,174 s of processor time of the mutant table, a 2-core
  run needs well over 120 minutes, so the 2-core limit is missed.
- `make mutants` was run on this RTL outside `.ci/run`, two rows at a time:
  the 30 drawn mutants and the 10 regression mutants, each a deliberate test
  bug applied to a copy, were killed or accounted for (M45 proved equivalent
  with eqy, M26 and M28 waived with their miters), in 4,576 s and 10,174 s of
  processor time. Each stage row rebuilds the stage testbench (about 820 s
  each), so the mutants alone exceed what a 2-core run can spend. M22 (the
  reset value of the stateful result) is killed by the stateful array's reset
  check, stated in its format document, and M46 (a kill that drops another
  frame's step) by the parser unit case `tb_parse_kill`; M44 left the table
  because it does not build, and M46 was drawn in its place.
- The commit pause misses the architecture's bound. At a commit the parser
  pauses admission at the load pulse and resumes at the epoch switch, which
  waits for the stages' 258-cycle action word copy, so under line-rate
  traffic admission pauses about 262 cycles against a longest parse in
  flight of about 29 (`tb_targets.latency_commit`, no frame lost). The fix
  lies in the control block: the parser's load would follow the end of the
  stages' and the deparser's copies, so that the parser pauses only for its
  own frames in flight.
- Budget frames beside line-rate traffic. Frames past their eighth step now
  yield their step slot, and a port may have at most 12 frames being parsed.
  With one budget frame every 32 cycles on the fourth port, 8-step frames of
  the other three keep the 200-cycle limit (187 to 195 cycles), but with
  budget frames back to back 16 of 1,800 frames took 201 to 205 cycles
  (`tb_targets.latency_budget_neighbour`), and the parse unit case
  `test_budget_port_beside_line_rate` (listed in `dv/known_failures.txt`)
  sees up to 55 cycles from pop to step slot against the 44 of the budget,
  with 6.92 of 8 steps per cycle in use, because a yielding frame can use a
  spare step only in its own engine.
- With 10% budget-exhausting frames among back-to-back 64-byte frames
  (`tb_targets.line_rate_budget`) the good rate is 0.58 of the offered rate
  against the design review's bound of 0.766 (0.61 before the step slot
  classes), with no frame corrupted or out of order. Frames wait behind the
  budget frame of their own port, and reaching the bound would take about 60
  contexts instead of 48.
- The limit of 12 frames being parsed per port holds one port of frames of
  16 steps or more to about 0.21 frames per cycle, below its line rate, even
  when the other ports are idle.
- Hitless insertion has no formal proof. A bounded check of `lgs_exact` at
  32 entries per way from reset did not reach the first move (it stalled at
  cycle 45 of about 80), so the property is checked in simulation only
  (`ExactInstalledHit_A`, bound into the exact unit tests, which follows one
  key at a time). The lane credit proofs cover each end on its own unit
  (`lgs_parse_dispatch` at 64 and 128 credits, `lgs_deparse_lane` at 4
  header rows, where a run at 64 rows was undecided after 20 minutes); that
  every admitted frame reaches its lane exactly once is assumed, not proved.
  The parser output arbiter is proved to a bound of 10 cycles at 32
  contexts.
- The mutants M26 and M28 are the two waivers, each backed by its SymbiYosys
  miter, because eqy compares from any state and cannot take the input
  bound (M26) or the invariant of the unreset argument buffer (M28) that
  their equivalence rests on.
- At two stages the epoch switch finds no old-epoch packet left in the
  stages, because the action word copy outlasts the drain, so
  `tb_e2e.commit_with_packets_in_stages` fails its check that it reached that
  corner and is listed in `dv/known_failures.txt`. The cover point of the
  commit corner is the commit load with packets in the stages.
- Until this landing the coverage data of the separately verilated stage in a
  top-level build was written after the stage's final block had freed it
  (cocotb's Verilator main runs the final blocks first), which gave wrong
  stage counts or a crash at exit. Coverage builds now compile a copy of that
  main that writes the data first, and the build stops if cocotb's code no
  longer has the expected order.
- With the testbench's descriptor words and response reads issued back to
  back on the AXI4-Lite port, `tb_errors.action_copies_during_commit` counted
  115 single-bit ECC events against the model's 116 in its scrub slots around
  a commit load, and `tb_cmds.commit_during_commit` met a model that did not
  yet see the packets between two commits. The driver was put back to one
  access at a time, with which both pass on this RTL; the count difference is
  not explained, and it may be a fault of the design or of the model's scrub
  slot timing around a commit load.
- Under the continue policy a frame is an ordinary packet for the stages, as
  the architecture states, so the top-level policy tests expect continued
  frames to update the state of their flow, and only dropped and punted
  frames to leave it unchanged.
- The gate-level reset check picks control outputs by name (valid, ready,
  allow, done, busy, hit, write and event valid bits) and does not check
  status or data outputs. Icarus runs it without delays.
- At twelve stages the EOP-to-first-beat latency is above 200 cycles; the
  200-cycle limit is required of the eight-stage default build only.
- The stage takes 16 cycles instead of the 14 of the architecture's budget,
  because the meter colour arrives five cycles after its request and every
  stateful result is merged in that cycle. The deparser writes its header row
  12 cycles after the slot.
- The window fetch of the parser is given a buffer bank only when neither the
  ingress write nor the expected payload read of the egress lane takes it, so
  while a port writes and its egress lane reads a long frame in every cycle,
  the fetch of that port waits. The commit pause bound inherits this wait.
- The exact table's stash is eight entries of flops without ECC, as the
  architecture places it, so an upset in a stash entry is neither detected nor
  corrected.
- The area goals of the architecture were missed after two attempts, with the
  best figures from an earlier RTL: `lgs_action` 630,173 cells against
  500,000, the parse engine 219,963 against 120,000, `lgs_stage` 1,225,993
  against 1,100,000.
- The four deparser lanes differ only in their `LANE` parameter, which the
  parent's black box of `lgs_deparse_lane` does not tell apart. The outer
  instance of the checksum step keeps three register stages of a record that
  nothing reads, and `image_o` of both instances passes one level of logic
  after its flop.
