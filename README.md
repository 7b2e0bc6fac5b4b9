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
and the available memory (about 3 GB a job, after 6 GB for elaboration;
`CI_JOBS` overrides it), starts `make test-top` first and runs beside it, at
nice 10, `make test-units`, `make elab`, and `make lint` and `make formal`
(half the jobs) followed by `make mutants` (all the jobs, one compile process
each), then `make coverage` once both halves of the tests have ended, prints each
target's result with its wall and processor time as it ends, and closes with
the total time, the peak resident memory of its processes and the count of
targets that passed. It runs with HOME unset or empty. The targets can also
be run one at a time.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` on every unit of the `rtl/*.f` lists at each parameter set of the shipped builds that reaches it (the parse engine, the parse TCAM and the crossbar and hash, which no parameter reaches, once each, and stubbed in their unit's runs), `lgs_top` over port stubs of its units at 1, 8 and 12 stages, and slang on the whole top of each shipped build |
| `make test` | `make test-units` and `make test-top` side by side |
| `make test-units` | every unit testbench and the model self-tests, through pytest, with coverage collected |
| `make test-top` | the top-level tests on the two-stage build (exact depth 256, stateful depth 1,024) with traffic on all four ports, with coverage collected |
| `make coverage` | merges the coverage data of the last `make test` and checks 90% of lines, 90% of branches and every cover point of the test plan |
| `make elab` | Yosys `read_slang` on the smallest build, failing on latches, loops, undriven and multiply driven nets |
| `make formal` | the SymbiYosys proofs of `dv/formal` (ECC event counts, FIFO order, arbiter wait bound, one response per command, SECDED, stateful forwarding, parser output order, the parser's finish register and admission rules, the lane credits of the parser's dispatch and of the egress lane, hitless insertion of the exact table), side by side |
| `make mutants` | the drawn mutants of the units in `dv/mutants/enabled.txt` and the hand-written regression mutants of `dv/mutants/regressions.tsv`, each a deliberate test bug in one combined copy of the RTL, selected at run time by `+lgs_mutant` so that one build of each unit testbench serves all of its rows, and run against its test; then the eqy proofs of the survivors in `dv/mutants/proved.txt` and the miters of the waived ones |
| `make targets` | the one-, eight- and twelve-stage top-level tests, the small- and large-size range ends, the exact-table stash drain and the target measurements (not part of `.ci/run`) |
| `make synth` | OpenROAD-flow-scripts synthesis of every distinct unit at full size and its timing before placement (not part of `.ci/run`) |
| `make pnr` | the stock OpenROAD flow on the leaves of `syn/Makefile`'s `LEAVES`, the layout table and the gate-level checks (not part of `.ci/run`) |

`.ci/run` was last measured on eight cores with an empty HOME, on a clean
clone of 745009d, whose tree differs from this landing in the README and in
the miter of the waived mutant M26, which still compared a lane register that
the RTL no longer has and so failed to elaborate. With 22 GB available it
chose 5 jobs, and six of its seven targets passed in 2,173 s (36 minutes)
with 9,097 s of processor time and a peak resident memory of 13.8 GB summed
over its processes. By target (wall, processor): test-top 1,095 s and 2,729
s (58 items), test-units 1,530 s and 2,398 s (124 items), mutants 1,297 s
and 2,145 s (30 drawn rows and 10 regression rows as required, then the M26
miter failed), formal 662 s and 1,315 s (40 proofs), lint 214 s and 228 s,
elab 1,146 s and 280 s, coverage 3 s, with lines at 98.8% (1,370 of 1,387
points), branches at 99.4% (1,728 of 1,738) and 88 of 88 cover points.
`make mutants` alone then passed on a clean clone of c9ddff0, whose tree
differs from this landing in the README only, in 1,085 s on eight cores (30
drawn rows and 10 regression rows as required, the three proofs passed). The run was not repeated on two cores. The last two-core
measurement, on c5d330e, passed in 3,998 s (67 minutes) with 7,150 s of
processor time; this landing's run takes 9,097 s, which at the same
efficiency comes to about 85 minutes on two cores.

A top-level case spends most of its processor time in the Verilator model
(in a profile of `tb_e2e.syn_counter_program`, 76% in the model and 20% in
clearing its wide temporaries against 4% in Python). One combinational
function of the model, most of it the logic of the eight parse engines, takes
a third of that, evaluated every cycle whether the ports are busy or idle.
The two-stage build of the per-landing tests takes its stateful arrays at
depth 1,024, so the table sweep after reset takes 1,027 cycles of every case
against 4,174 at the default depth 4,096. The default depth is built by the
stage unit testbench and by the one-, eight- and twelve-stage builds of
`make targets`, and the range ends of the small and large builds take depths
256 and 16,384.

Every build compiles the Verilator and cocotb runtime through one ccache in
the build folder, so the runtime is compiled once per run, and
`build/times.tsv` lists the wall and processor time of every build and
simulation. The unit testbenches of the action ALU, the common blocks, the
checksum region, the stateful ALU, the counter and meter, the deparser and
the input port are built with only their ports and the signals they watch
public (a Verilator control file beside each testbench), which cut the
action ALU build from 544 s to 106 s of processor time and the deparser
build from 239 s to 93 s. The stage testbench is built the same way and
reaches generate blocks by their scope names (`g_way[0]`): with coverage its
small build took 306 s of processor time against 696 s and its run 14 s
against 382 s, measured side by side on one loaded machine. The exact-match
testbench keeps every signal public because its private build was no faster,
and the parser testbench because its private build made 165 MB of C++
against 55 MB. The per-landing top-level tests all run on one
two-stage build. The one-stage latency, the range ends at the small and the
large sizes and the exact-table stash drain at a full table are in
`make targets`.

`make mutants` builds each unit testbench once for all of its rows: every
row's line is rewritten in one copy of the RTL so that the old or the new
text runs by the row selected at run time, and a selected run must report
its row, so no row survives unselected. With no row selected the copy runs
every test named by the table first and must pass. A row's run stops at its
first failure beyond the known failures of its test's folder. Nine rows of
every rewrite form were also run in their own one-line copies, with the same
outcome and the same first failing case at the same simulated time.

## Features

Each item below is in the RTL and exercised by the unit testbenches named in
`doc/design_review.rst` or by the top-level tests.

- Four ingress ports with frame checks (runt, over 9,216 bytes, MAC error,
  `tkeep` errors, missing SOP, SOP inside a frame, buffer full), each drop
  counted by reason, and a 32 KB store-and-forward buffer per port in two
  word-interleaved single-port banks, read by the parser and the egress lane
  through bank allow vectors that come from registers, with a bound on
  refused payload reads that makes the egress latency independent of the
  bank phase, and a bound on the wait of the parser's window fetch (a held
  fetch is refused at most three times in a row, because a dropped or cut-off
  frame never writes its last word and a waiting fetch may take the bank that
  the payload reader expects while that bank is being written).
- Parser with registered outputs, round-robin admission under
  lane credits (64 per lane up to eight stages, 128 above) and
  per-port context shares (32 of 64 at reset), at most 64 frames of a port
  in flight, placement of each frame in the engine with the fewest started or
  waiting contexts, eight identical engines of eight contexts, each running a
  three-cycle step (key and compare, first-hit read, use of the entry) on
  three frames at once so that it completes one step per cycle, step slots
  given by tier (frames within their first eight steps whose port holds
  fewer than eight of the 24 step slots, then those over it, then frames
  past their eighth step) with a port's head frame first and started frames before
  new ones within a tier, the window of
  the stepping context registered in the use cycle, window reads, extracts
  and placement through log-depth byte shifters, a shared 128-entry parse TCAM held in blocks of 16 entries, run
  and field extracts, length-field shifts, stacks that offset containers and
  header ids, every error code with a per-state policy (drop, continue, CPU),
  the 32-step budget, a reorder store per port (64 entries behind the
  single-port RAM wrapper, addressed by the low bits of the sequence number) into which an engine's
  output register writes each finished frame, so that a context is freed at
  the end of its parse, a release order leaf that reads the head entry of
  each port in sequence order, round-robin, one slot a cycle and never one
  port twice in a row, with the release decided a cycle ahead of the store
  read, two epoch banks of the parse configuration so that a commit never
  pauses admission,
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
  the outer TCP or UDP checksum over the sent bytes of the covered header
  region, an image byte counting only while its header is valid, on both the
  parser's record and the deparser's sum (one checksum step module,
  instantiated for each level), header
  growth to 256 bytes, four egress streamers with `sof`, drop, drop with
  mirror and CPU punts.
- Control plane, in a host leaf (AXI4-Lite, registers, response FIFO,
  counters) and an engine leaf (command FIFO, command engine, commit, slots),
  with the argument buffer with poisoning, every error status, shadow
  configuration with two epoch banks and a commit that loads the stages and
  the deparser while the parser still admits frames of the old epoch, and
  then the parser's idle bank, with no pause of admission, control
  slots ordered
  between packets, the exact-table channel, the scrubber, drop and parse
  error counters, ECC counters that count every event of every stage in the
  cycle it happens, and the interrupt.

## Measured results

Each figure names the make target that measured it and the revision of the
RTL it ran on. Rows on 7cacd04 ran on this landing's RTL. The rows on earlier
revisions were not run again on it: they predate the descriptor bypass of the
input port, the dispatcher's decision on the descriptor as presented, the
direct start of an idle egress lane (together 7 cycles off the path from EOP
to first beat), the two banks of the parse configuration and the checksum rule
over sent bytes. The parser of 312f0e0 differs from ebee0fc in the step share
(six slots instead of eight) and the rank of a frame in the use cycle of its
eighth step.

| Target | Required | Measured | Target that runs it, RTL |
|---|---|---|---|
| EOP accepted to first egress beat, 2 stages | reported | 72 to 75 cycles by frame length, equal for hit and miss | `make test` (`tb_targets.latency`), 7cacd04 |
| EOP accepted to first egress beat, 8 stages, hit and miss | at most 200 cycles, independent of hit or miss | 168 to 171 cycles by frame length, equal for hit and miss | `make targets` (`latency[top_s8]`), 7cacd04 |
| EOP accepted to first egress beat, 1 stage | reported | 63 to 66 cycles by frame length, equal for hit and miss | `make targets` (`latency[top_s1]`), ebee0fc |
| EOP accepted to first egress beat, 12 stages | reported | 239 to 242 cycles by frame length, equal for hit and miss | `make targets` (`latency[top_s12]`), ebee0fc |
| 10,000 back-to-back 64-byte frames on four ports, 8 stages, all stages active | one packet per clock, zero drops, at most 200 cycles | 10,000 frames in 10,004 cycles (0.9996 per clock), zero drops, no ingress stall, per-port order kept, 171 to 182 cycles for every frame | `make targets` (`line_rate_64[top_s8]`), 7cacd04 |
| the same at 12 stages | one packet per clock, zero drops | 10,000 frames in 10,005 cycles (0.9995 per clock), zero drops | `make targets` (`line_rate_64[top_s12]`), ebee0fc |
| 10,000 back-to-back frames of exactly eight parse steps, 8 stages | one packet per clock, zero drops, at most 200 cycles | 10,000 frames in 10,001 cycles (0.9999 per clock), zero drops, 183 to 186 cycles for every frame | `make targets` (`line_rate_eight_steps[top_s8]`), 7cacd04 |
| the same at 12 stages | one packet per clock, zero drops | 10,000 frames in 10,024 cycles (0.9976 per clock), zero drops | `make targets` (`line_rate_eight_steps[top_s12]`), ebee0fc |
| 10% malformed frames, MAC-level kinds, 8 stages | no loss of good throughput, no corruption, every drop counted, at most 200 cycles | 9,078 of 9,078 good frames out at the offered rate, every one of the 1,076 malformed frames counted as a receive drop; 168 to 182 cycles for every good frame on 98fbf9c, whose RTL differs from this landing's in the dispatcher's first cycle after reset and the timing repair of the egress lane | `make targets` (`tb_targets.line_rate_malformed`), 312f0e0 |
| 10% malformed frames drawn from 20 MAC-level and parse-level kinds, 8 stages, stateful programs running | good throughput at least 0.99 of the offered good rate, no corruption, every drop counted once, no state changed by a dropped frame | 9,032 of 9,032 good frames out and checked against the model, 0.9967 of the offered good rate, 428 MAC-level and 598 parse drops each counted once by reason, stateful words, counters and meters equal to the model | `make targets` (`tb_perr.malformed_line_rate`), 312f0e0 |
| 10% budget-exhausting frames among back-to-back 64-byte frames, 8 stages | loss at most the parse time of the bad frames (design review DR11, 0.766 of the offered good rate) | 8,980 of 8,980 good frames out, 0.8776 of the offered good rate, no frame dropped for buffer space, corrupted or out of order | `make targets` (`tb_targets.line_rate_budget`), 312f0e0 |
| 8-step frames of three ports at line rate, 8 stages | at most 200 cycles | 190 to 198 cycles | `make targets` (`latency_eight_step_three_ports`), 312f0e0 |
| the same while the fourth port sends budget frames back to back | at most 200 cycles | 190 to 198 cycles | `make targets` (`latency_budget_neighbour`), 312f0e0 |
| the same with one budget frame every 32 cycles | at most 200 cycles | 190 to 199 cycles | `make targets` (`latency_budget_neighbour_paced`), 312f0e0 |
| one budget frame in 200 among three-step frames on the fourth port, all four ports at the rate of 100GbE at 64 bytes (0.992 frames per cycle) | at most 200 cycles for the 8-step frames, the fourth port's loss within the stated cost (design review DR21) | 6,000 eight-step frames at 183 to 192 cycles, none over 200 | `make targets` (`ethernet_rate_sparse_budget`), 7cacd04 |
| the same at a frame every four cycles on every port (1.0 frames per cycle) | as above | 6,000 eight-step frames at 183 to 197 cycles, none over 200 | `make targets` (`line_rate_sparse_budget`), 7cacd04 |
| jumbo and 64-byte frames mixed at line rate on four ports, the traffic manager draining at full rate, window fetches meeting the ingress writes of a jumbo and the payload reads of another, 8 stages | at most 200 cycles | 694 frames, 175 to 185 cycles (median 178); the 307 frames fetched while their port wrote one jumbo and sent another, 175 to 183 | `make targets` (`latency_bank_wait`), 312f0e0 |
| window fetches beside two-beat bad frames rewound back to back into the bank that the egress lane reads every other cycle, 8 stages | a window of four words within 13 cycles of its first request, at most 200 cycles | every probe frame at the parser output within 35 cycles of admission (at most 59 allowed), frames the lane does not hold 179 to 187 cycles and lanes 1 to 3 175 to 190; 1,115 bad-FCS frames and 357 runts each counted once | `make targets` (`latency_rewind_wait`), bb04924 |
| one port alone with 64-byte frames of 16 parse steps and 76-byte frames of 32 parse steps, each at the 100GbE line rate, 8 stages | no loss (the port's context share and step share allow 0.283 and 0.233 frames per cycle) | 0.248 frames per cycle at 16 steps and 0.217 at 32, each the offered rate, no drop, no growth of the lag behind the EOPs; 15.7 and 24.8 of the port's 32 contexts held on average | `make targets` (`long_frames_alone`), bb04924 |
| frames around a commit under line-rate traffic, 8 stages | no admission slot taken by the commit, no frame lost, every frame parsed with the configuration of its epoch, at most 200 cycles | no gap in admission at the switch beyond the steady one-cycle gap, every old-epoch frame admitted before every new-epoch one, 3,200 of 3,200 frames out, 171 to 182 cycles | `make targets` (`latency_commit`), 7cacd04 |
| 21 commits in a row, each changing an action word and two deparser header ids (one also a parse entry), under 64-byte eight-step frames at one frame every four cycles on each of four ports, 8 stages | no drop, at most 200 cycles, every frame with the configuration of its epoch | 22,336 of 22,336 frames out, no drop, one-cycle admission gap at every switch, 183 to 186 cycles | `make targets` (`commits_at_line_rate`), 7cacd04 |
| 64-byte frames of exactly eight parse steps, one every four cycles on each of four ports, the ports in step, 2,500 a port, every stage active | at most 200 cycles | 10,000 frames at 183 to 186 cycles on 98fbf9c (see the malformed row) | `make targets` (`line_rate_eight_step_latency`), 98fbf9c |
| the same with one frame in ten replaced by a MAC-level bad frame or an eight-step frame with a parse error | at most 200 cycles for the good frames, every bad frame counted | 9,117 good frames at 183 to 198 cycles, 618 receive drops and 178 parse drops each counted once, 176 punted or continued frames at 176 to 196 | `make targets` (`line_rate_eight_step_latency_bad_frames`), 7cacd04 |
| 64-byte eight-step frames with 3% of frames 2,000 to 9,000 bytes long at the 100GbE byte rate on four ports | at most 200 cycles for frames that find their lane idle | 1,226 such frames at 183 to 191 cycles (138 long ones at 186 to 190); frames that wait behind a long frame on their own lane take up to 312 | `make targets` (`jumbo_mix_eight_step_latency`), 7cacd04 |
| 1,000 exact inserts under line-rate traffic at depth 1,024, to 90% load | each within 64 cycles | every insert within 50 cycles (mean 17.4, at most 6 moves, 0 FULL) from 65.6% to 90.0% load | `make targets` (`cuckoo_inserts`), ebee0fc |

The eight-stage runs of all 19 end-to-end tests and the eight-stage
`scrub_every_ram` passed on 312f0e0, and `sim_speed` gave 388 cycles per
second under traffic on ebee0fc. The exact-table stash drain (1,320 inserts
at depth 256, each answered within 60 cycles) and the range ends at the
small sizes (`range_ends[top_small]`: 400 packets, exact hits, a hit on the
last TCAM entry, a register at the last index, `BAD_INDEX` and `BAD_STAGE`
answered) and at the large sizes (`range_ends[top_large]`, twelve stages,
exact depth 4,096, 256 TCAM entries, stateful depth 16,384) passed on
7650433 and were not run on the parser of this landing.

`make test` holds every unit testbench, the model self-tests and the
top-level set on the two-stage build with traffic on all four ports:
every test program (VXLAN termination with an ACL, the per-flow SYN counter,
metered rate classes, the ECMP hash split and a random program), the corner
cases of the requirements, the error cases (single- and double-bit errors in
every ECC-protected table, the scrubber at every rate, ECC counts compared
with the model in every scrub slot, commit loads included, and a packet's
read of an action word in t+8, t+9 and t+10 of a scrub slot that corrects
it, t+9 being the cycle of the write-back, in which the packet reads the
stored word and reports its error again), and one test per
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
space. The testbench driver issues descriptor writes and response reads
back to back on the AXI4-Lite port, and `tb_cmds.firmware_traffic_at_full_rate`
writes descriptors and reads responses at the same time under traffic on
every port (exact inserts and deletes, register and counter reads, a shadow
write and a commit), each response and egress frame checked against the
model. `tb_order` runs mixed traffic of every parse outcome on four
ports, one port held at its 64 frames in flight across sequence wraps, a
commit with old-epoch frames both parsed and waiting in the reorder stores,
and control and scrub slots between released frames, each frame checked
against the model and the release order against the rules of the parser
format.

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
the reset net among them. "Through" counts the combinational
input-to-output arcs of the unit's boundary model.

The raw `rst_ni` of `lgs_top` goes to the two-flop synchronizer `u_rst_sync`
and to one reset stage flop per unit instance (`lgs_rst_stage`, one for each
input port, the parser, each stage, the deparser and the control unit). A
stage flop is cleared by `rst_ni` and released by the synchronizer output, so
the reset net of each unit starts at a flop of its own, and every unit leaves
reset on the third rising edge of `clk_i` after `rst_ni` rises. Below
`lgs_top` every unit takes `rst_ni` as a flop-driven input with the input
delays of data, and `make synth` times its release at both corners with
recovery and removal checks on every clear pin. A boundary model keeps these
checks as setup and hold arcs of `rst_ni` against `clk_i`, so each parent
times the release through its children and `lgs_top` from the stage flops to
the `rst_ni` pin of every unit. The only exception is the raw `rst_ni` of
`lgs_top`, whose paths to the clear pins of the synchronizer and the stage
flops are false paths, because at its release the stage flops and the second
synchronizer flop hold zero and the first synchronizer flop resolves in the
second. `make synth` fails if the raw `rst_ni` reaches any other pin, if a
unit whose `rst_ni` has loads has no timed reset path, or if its boundary
model lacks either arc. The summary line of each unit gives the worst recovery
slack at WC and BC and the worst removal slack at BC and WC, or `reset unused`,
and `reset.rpt` holds the worst path of each check.

These reset checks have run on the control hierarchy, `lgs_port_in`, the
whole deparser hierarchy, the parser's context leaves and `lgs_parse_step`,
`lgs_parse_finish_offer` and `_finish_slice`, on 92b4d4f (RTL of those units
before this landing's latency and checksum changes, and the earlier minimum
output delay of 0 ps), with positive slack everywhere: recovery at least
+1,072.0 ps (WC, `lgs_deparse`) and removal at least +44.5 ps (BC,
`lgs_deparse_pack_low` and `_pack_high`, where removal is now the worst hold
check). The rest of the parser, the stage hierarchy and `lgs_top` have not
been run with them, so the release from the stage flops to every unit is not
yet timed.

`make synth` times each unit after buffering its ports, as global placement
does, and then repairs the design, because an unbuffered input with a wide
fanout on the parent's driver (`raddr_i` of `lgs_action_copy`, 77 pins) would
otherwise leave a slew that placement never sees.

`make synth` has not run on the whole of this landing's hierarchy. The whole
hierarchy ran on 20e3bc9, and the context, finish, reorder, output and stage
output units with their slices and parents up to `lgs_top` again on 2e85880.
The leaves whose RTL this landing changes ran again on their new RTL, each row
naming its revision, with the earlier output minimum delay of 0 ps: the input
port, the dispatcher, the parse TCAM's store and policy, the key leaf (its
repair and timing session only, without boundary models), the checksum leaves
of both ends, the lane entry builder and the egress lane. The dispatcher's row
predates its rule of no admission in the first cycle after reset (e20fee2).
`lgs_parse_hit` and `lgs_parse_step` (which now read the frame's bank of the
parse configuration), the parse TCAM, the parse engine, `lgs_parse`,
`lgs_deparse` and `lgs_top` were not run on this RTL, so their rows, and the
paths through them, are of the earlier RTL. With the synthesis given most of
the machine's processor time, the whole hierarchy took 1 hour 58 minutes with
four units side by side.

| Unit | Cells | Macros | WC setup slack (ps) | BC hold slack (ps) | Through | Revision |
|---|---|---|---|---|---|---|
| `lgs_port_in` | 11,061 | 8 | 484.2 | 12.5 | 0 | a4d1520 |
| `lgs_ctrl_host` | 26,766 | 0 | 624.0 | 34.3 | 0 | 20e3bc9 |
| `lgs_ctrl_engine` | 29,323 | 0 | 778.2 | 34.7 | 0 | 20e3bc9 |
| `lgs_ctrl` | 56,089 | 0 | 667.3 | 65.8 | 0 | 20e3bc9 |
| `lgs_deparse_cfg` | 21,469 | 0 | 810.2 | 45.7 | 0 | 20e3bc9 |
| `lgs_deparse_emit` | 38,280 | 0 | 718.9 | 68.7 | 0 | 20e3bc9 |
| `lgs_deparse_build` | 11,986 | 0 | 277.5 | 33.1 | 0 | 98fbf9c |
| `lgs_deparse_ipv4` | 8,433 | 0 | 330.4 | 37.2 | 0 | 5f045c2 |
| `lgs_deparse_ipsum` | 24,642 | 0 | 740.3 | 33.1 | 0 | 5f045c2 |
| `lgs_deparse_l4` | 12,350 | 0 | 570.5 | 36.7 | 0 | 5f045c2 |
| `lgs_deparse_region` | 10,381 | 0 | 346.0 | 37.9 | 0 | 5f045c2 |
| `lgs_deparse_csum` | 14,900 | 0 | 490.9 | 33.1 | 0 | 20e3bc9 |
| `lgs_deparse_gap` | 17,170 | 0 | 557.4 | 33.1 | 0 | 20e3bc9 |
| `lgs_deparse_pack_low` | 45,655 | 0 | 783.8 | 53.1 | 0 | 20e3bc9 |
| `lgs_deparse_pack_high` | 21,852 | 0 | 801.6 | 53.1 | 0 | 20e3bc9 |
| `lgs_deparse_beat` | 19,007 | 0 | 566.5 | 50.8 | 0 | 20e3bc9 |
| `lgs_deparse_lane` (43,473 of its own) | 62,480 | 40 | 139.8 | 21.2 | 0 | 8d99518 |
| `lgs_deparse` | 485,213 | 160 | 229.6 | 60.6 | 0 | 20e3bc9 |
| `lgs_parse_ctx_ctrl` | 1,001 | 0 | 915.8 | 35.0 | 0 | 2e85880 |
| `lgs_parse_ctx_window` | 3,447 | 0 | 1027.3 | 51.1 | 0 | 2e85880 |
| `lgs_parse_ctx_phv` | 1,149 | 0 | 1116.9 | 53.8 | 0 | 2e85880 |
| `lgs_parse_ctx` (124 of its own) | 24,105 | 0 | 887.6 | 73.3 | 0 | 2e85880 |
| `lgs_parse_key` (both banks, no boundary model) | 56,537 | 0 | 49.7 | 53.1 | | c44ac5a |
| `lgs_parse_hit` | 44,250 | 0 | 643.2 | 53.1 | 0 | 20e3bc9 |
| `lgs_parse_step` | 6,843 | 0 | 107.2 | 47.3 | 0 | 20e3bc9 |
| `lgs_parse_window` | 33,455 | 0 | 885.6 | 67.1 | 0 | 20e3bc9 |
| `lgs_parse_run` | 18,410 | 0 | 631.7 | 33.1 | 0 | 20e3bc9 |
| `lgs_parse_finish_offer` | 315 | 0 | 764.2 | 33.2 | 0 | 2e85880 |
| `lgs_parse_finish_slice` | 632 | 0 | 994.5 | 65.7 | 0 | 2e85880 |
| `lgs_parse_reorder_slice` | 1,584 | 2 | 947.7 | 30.0 | 0 | 2e85880 |
| `lgs_parse_arbiter_meta` | 1,330 | 0 | 977.4 | 65.1 | 0 | 2e85880 |
| `lgs_parse_arbiter_slice` | 882 | 0 | 993.7 | 67.1 | 0 | 2e85880 |
| `lgs_parse_extract` | 35,476 | 0 | 67.3 | 33.1 | 0 | 20e3bc9 |
| `lgs_parse_place` | 42,995 | 0 | 566.5 | 53.1 | 0 | 20e3bc9 |
| `lgs_parse_finish` (0 of its own) | 35,075 | 0 | 736.0 | 91.1 | 0 | 2e85880 |
| `lgs_parse_engine` (eight contexts) | 458,873 | 0 | 192.9 | 80.3 | 0 | 2e85880 |
| `lgs_parse_store` (shadow and two banks) | 53,837 | 0 | 805.6 | 35.8 | 0 | c44ac5a |
| `lgs_parse_policy` (shadow and two banks) | 20,822 | 0 | 753.7 | 35.8 | 0 | c44ac5a |
| `lgs_parse_tcam` (eight stores and the policy) | 289,062 | 0 | 739.4 | 98.4 | 0 | 20e3bc9 |
| `lgs_parse_dispatch` | 4,421 | 0 | 186.1 | 38.2 | 0 | 5501f59 |
| `lgs_parse_fetch` | 27,892 | 0 | 377.1 | 33.1 | 2,052 | 20e3bc9 |
| `lgs_parse_order` | 4,792 | 0 | 477.3 | 35.9 | 0 | 20e3bc9 |
| `lgs_parse_reorder` (1 of its own) | 47,521 | 60 | 836.6 | 60.6 | 0 | 2e85880 |
| `lgs_parse_arbiter` (1 of its own) | 26,027 | 0 | 883.2 | 77.7 | 0 | 2e85880 |
| `lgs_parse_region` | 10,231 | 0 | 383.9 | 50.7 | 0 | 5f045c2 |
| `lgs_parse_csum` (80,100 of its own) | 100,562 | 0 | 609.1 | 33.1 | 0 | 5f045c2 |
| `lgs_parse` | 4,257,336 | 240 | 218.4 | 38.5 | 0 | 2e85880 |
| `lgs_xbar_slice` | 28,104 | 0 | 467.3 | 49.4 | 0 | 20e3bc9 |
| `lgs_xbar_crc` | 7,171 | 0 | 868.3 | 68.7 | 0 | 20e3bc9 |
| `lgs_xbar_hash` (4,594 of its own) | 243,768 | 0 | 400.8 | 33.1 | 0 | 20e3bc9 |
| `lgs_exact` (depth 1,024) | 135,866 | 192 | 294.6 | 30.9 | 0 | 20e3bc9 |
| `lgs_tcam` (128 entries) | 96,931 | 0 | 667.6 | 35.1 | 0 | 20e3bc9 |
| `lgs_action_group` (four slots) | 36,869 | 0 | 678.4 | 33.1 | 0 | 20e3bc9 |
| `lgs_action_copy` | 45,446 | 76 | 149.0 | 33.1 | 0 | 20e3bc9 |
| `lgs_action_mem` (36,365 of its own) | 172,703 | 228 | 304.4 | 33.1 | 0 | 20e3bc9 |
| `lgs_action` (162,338 of its own) | 629,993 | 228 | 217.7 | 33.1 | 0 | 20e3bc9 |
| `lgs_salu` (depth 4,096) | 32,819 | 64 | 451.7 | 33.1 | 0 | 20e3bc9 |
| `lgs_cntmtr` | 41,721 | 44 | 189.4 | 26.7 | 0 | 20e3bc9 |
| `lgs_stage_out_slice` | 5,937 | 0 | 844.8 | 68.7 | 0 | 2e85880 |
| `lgs_stage_out` (768 of its own) | 24,516 | 0 | 811.7 | 53.1 | 0 | 2e85880 |
| `lgs_stage` (12,672 of its own) | 1,251,105 | 670 | 371.0 | 24.2 | 0 | 2e85880 |
| `lgs_top` (eight stages) | 14,851,333 | 5,792 | 335.5 | 33.1 | 0 | 2e85880 |

The timing of a leaf with tens of thousands of input bits is slow:
`lgs_parse_key` took 3,938 s of timing, `lgs_parse_engine` 2,964 s (2,478 s
before its context and finish units were cut),
`lgs_parse_finish` (before it was cut) 2,177 s, `lgs_parse_reorder` (before
it was cut) 1,796 s and `lgs_parse_hit` 1,790 s, because the repair times
the input ports again on every pass and the model writer searches the cone
of every input bit. Each boundary model is written in a session of its own
corner from the repaired netlist, and `MODEL_JOBS=2` runs the two side by
side.

`lgs_top` meets the clock with +335.5 ps at WC and +33.1 ps at BC, and
`lgs_parse` with +218.4 ps and +38.5 ps. `lgs_top` and every parent time
their children through boundary models, which do not hold the paths inside
them, and every leaf meets the clock on its own. On 2e85880 the worst path
of `lgs_parse` ran from an engine's context flags (`active_o`) to the dispatch
leaf's `ctx_active_i`, whose boundary model asks 1,124.4 ps of setup because
`copy_o` of the dispatch leaf was an OR over the 64 flags with no register,
an output that the two banks of the parse configuration have since removed.
The flags leave the engine 324.2 ps after the clock at WC, against 247.2 ps
on 20e3bc9 (+295.4 ps), because they now come from the context's control
leaf through one more boundary. The fetch leaf likewise passes the port buffers' read data (`fetch_rdata_i`,
`fetch_rvalid_i`) to the context window writes (`win_wr_o`) through logic
alone. It is now the only unregistered leaf output in the parser (the
Through column), and it does not reach an output of `lgs_parse`, whose boundary
model has no through arc. The parser holds 4,257,336 cells and 240 macros
(four reorder stores of 60), 150 cells of them its own, against 4,246,061
cells, no macros and 623,271 cells of its own before the reorder store, when
it missed the clock by 181.9 ps in the output arbiter's search over the 64
contexts. Every leaf of the parser's own logic is below 40,000 cells.

The slices cost cells that a single leaf saves: `lgs_parse_finish` holds
35,075 cells against 31,104, `lgs_parse_reorder` 47,521 against 38,433,
`lgs_parse_arbiter` 26,027 against 21,797, `lgs_parse_ctx` 24,105 against
23,327 and `lgs_stage_out` 24,516 against 22,750, and so the parse engine
458,873 against 448,678, `lgs_parse` 4,257,336 against 4,135,194 and
`lgs_top` 14,851,333 against 14,715,063, because logic that
synthesis shared or removed across the single leaf stays inside each slice's
black box (in the context, for example, the flops of 12 PHV bytes that the
result overrides). The own logic of `lgs_parse_ctx` (124 cells) and
`lgs_stage_out` (768 cells, the metadata register) is in no leaf, like that
of the other parents.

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
| `lgs_parse` | per engine `lgs_parse_key`, `lgs_parse_hit`, `lgs_parse_step`, `lgs_parse_window`, `lgs_parse_extract`, `lgs_parse_run`, `lgs_parse_place`, the finish register's `lgs_parse_finish_offer` and 55 `_finish_slice`, and per context `lgs_parse_ctx_ctrl`, two `_ctx_window` and 14 `_ctx_phv`; `lgs_parse_store` (16 entries each, eight of them) and `lgs_parse_policy`; `lgs_parse_dispatch`, `_fetch`, `_order`, per port 30 `_reorder_slice`, the output arbiter's `_arbiter_meta` and 28 `_arbiter_slice`, `_csum` and its two `_region` |
| `lgs_stage` | `lgs_xbar_slice`, `lgs_xbar_crc`, `lgs_exact` (depth 256), `lgs_tcam` (16 entries), `lgs_action_group` (four operation slots that share the PHV input), `lgs_action_copy`, `lgs_salu` (depth 256), `lgs_cntmtr` (full size), four `lgs_stage_out_slice` |
| `lgs_deparse` | `lgs_deparse_cfg`, `_emit`, `_build`, `_ipv4`, `_ipsum`, `_l4`, `_region`, `_csum` (twice), `_gap`, `_pack_low`, `_pack_high`, `_beat`, `_lane` |
| `lgs_ctrl` | `lgs_ctrl_host`, `lgs_ctrl_engine` |

## Layout

`make pnr` runs the stock flow on leaves, from `syn/config.mk` with
`LAYOUT=1` and `syn/constraint.sdc`: a clock of 1,667 ps and, on every data
port, input and output delays of 333 ps maximum and minimum delays of 50 ps
on inputs and -50 ps on outputs, taken from the clock pin of one of the leaf's
own flops. Both minima come from one figure, so that an output holds for the
50 ps after the clock that the receiving leaf assumes of its input, and hold
between leaves closes without a run across their boundary.
In the parent the flop at the other end of a port sits at the same clock
insertion delay as the leaf's flops, and taken from the ideal edge the
propagated clock after clock tree synthesis (about 425 ps WC and 290 ps BC in
`lgs_port_in`) turned every input path into a hold violation. There are no
timing exceptions. The arrays whose size is a parameter are laid out at the
bottom of their range (`lgs_salu` at depth 256, `lgs_tcam` at 16 entries,
`lgs_exact` at depth 256), and the others at full size, at 40% utilization
except where the pins need a longer die perimeter than 40% leaves them. Pins
go on M4 and M5, and on the leaves with the most pins also on M6 and M7
(`lgs_xbar_slice`, `lgs_parse_ctx_window`, `_ctx_phv`, `lgs_parse_fetch`,
`lgs_parse_place`,
`lgs_parse_finish_slice`, `_reorder_slice`, `_arbiter_meta`,
`_arbiter_slice`, `lgs_deparse_build`, `_csum`, `_ipsum`, `_pack_low`,
`_pack_high`, `_beat` and `lgs_stage_out_slice`), which holds 1.75 times as
many pins on the same perimeter. The utilization is lowered to 30% for
`lgs_deparse_pack_low` and `_pack_high`, 25% for `lgs_deparse_ipv4` and
`lgs_xbar_slice` and 16% for `lgs_deparse_build`, each from the perimeter
that pin placement asked for at 40%, and raised to 60% for `lgs_port_in`,
which is mostly RAM macros. Detailed placement of `lgs_cntmtr` searches up
to 200 um for a legal site, because three tie cells of RAM macro inputs were
left under the macros' halo beyond the default distance of about 27 um. The detailed router keeps every worker of one
checkerboard colour in memory until the colour ends, so its memory grows with
the die area: `lgs_port_in`, mostly RAM macros, held 10.2 GB at 40% and
8.85 GB at 60%. The hold repair of `lgs_port_in` takes a 15 ps margin and may
insert buffers up to 40% of the instances (`syn/hold_repair.tcl`), because
the clock pins of its RAMs are reached about 100 ps after its flops at BC
against a RAM hold time of 50 ps, and with no margin the routed result
missed hold by 7.1 ps. `syn/layout_report.py` reads the flow's reports into a table and
fails on a missing report or an unparsed line. The gate-level checks of
`dv/gl` run an Icarus simulation of each laid-out leaf's netlist from unknown
values through reset (every control output must be known from the first
cycle after reset), and one top-level test with the netlists of laid-out
leaves in place of their RTL.

Five leaves were laid out with the current minimum delays (the first five
rows of the table, on a616420, whose RTL of those leaves is this landing's),
and all five met every target and passed the reset check. Their worst hold
path is now an output, at +2.2 to +8.9 ps, against +20 to +57 ps with the
earlier output minimum of 0 ps, and none needed hold buffers.
`lgs_parse_place` was stopped at the start of detailed routing (52,885 cells,
a router beyond the memory left beside the other runs), and `lgs_parse_window`
(18,438 port bits, about 1,020 um of perimeter with pins on M4 to M7, so it
needs a cut into slices) and `lgs_action_copy` were not started. Every other
row ran with the earlier output minimum of 0 ps, so its hold at the outputs is
not checked against the current constraint, and the leaves whose RTL this
landing changes (`lgs_port_in`, `lgs_parse_dispatch`, `_step`, `_store`,
`_policy`, `_key`, `_hit`, `_csum`, `_region`, `lgs_deparse_build`, `_ipsum`,
`_ipv4`, `_l4` and `_region`) have not been laid out on it. `make pnr` has
therefore not passed on this RTL and release 1.0 is not declared. Under the
earlier constraint, thirty-two of the 46 leaves had met every target and the
netlists of thirty of them had left reset with known outputs in Icarus.
In those earlier runs `lgs_xbar_crc`, `lgs_tcam`, `lgs_deparse_region` and
`lgs_deparse_ipv4` were laid out on revision 51674c0, whose RTL of these
leaves this landing leaves unchanged (they do not take the commit record,
whose new bit is the only change to the files they compile), each leaf whose
row names a revision on that revision, and the others on 7650433, whose RTL
of those leaves is this landing's. The parser and stage packages have since
gained the constants and types of the new slices, which the earlier leaves
do not use. The leaves cut into slices (the context's control, window and
PHV leaves, the finish unit's offer and result slices, the reorder store
slice, the output arbiter's metadata and slices, the stage output slice)
ran on the RTL of this landing, `lgs_parse_fetch` on 20e3bc9, whose fetch
leaf is this landing's. Figures from `syn/layout_report.py`, reset check
from `dv/gl/reset_check.py`. Detailed routing of `lgs_deparse_l4` and
`lgs_deparse_gap` converged in five and four passes, from 5,574 and 3,608
violations after the first, and of `lgs_port_in` in five from 4,461. The
first runs of `lgs_deparse_cfg` and `_build` were killed by the kernel's
out-of-memory killer in detailed routing (8.1 and 7.7 GB) while other runs
shared the machine, and their second runs went on from global routing, so
their times count from there, as does the stage output slice's.

| Leaf | Parameters | Cells | Area (um2) | Utilization | WC setup worst / total (ps) | BC hold worst (ps) | DRC | Routed | Reached |
|---|---|---|---|---|---|---|---|---|---|
| `lgs_parse_ctx_phv` | full size, pins on M4 to M7, a616420, minimum delays +50 / -50 ps | 1,812 | 238 | 0.48 | +787.0 / 0 | +8.4 | 0 | 1,926 of 1,926 | met, 364 s and 1.39 GB; reset check passed (256 bits of `phv_o` against the RTL) |
| `lgs_parse_ctx_window` | full size, pins on M4 to M7, a616420, minimum delays +50 / -50 ps | 4,889 | 700 | 0.48 | +584.3 / 0 | +8.9 | 0 | 4,745 of 4,745 | met, 2,619 s and 3.18 GB; reset check passed (1,024 bits of `window_o`) |
| `lgs_parse_run` | full size, a616420, minimum delays +50 / -50 ps | 21,664 | 2,309 | 0.44 | +138.3 / 0 | +4.7 | 0 | 22,872 of 22,872 | met, 8,083 s and 6.72 GB, eight router passes (9,563 violations after the first); reset check passed |
| `lgs_xbar_crc` | full size, a616420, minimum delays +50 / -50 ps | 8,193 | 1,132 | 0.42 | +819.5 / 0 | +7.0 | 0 | 8,209 of 8,209 | met, 3,263 s and 3.12 GB; reset check passed |
| `lgs_tcam` | 16 entries, a616420, minimum delays +50 / -50 ps | 15,459 | 2,210 | 0.44 | +433.2 / 0 | +2.2 | 0 | 14,775 of 14,775 | met, 1,772 s and 5.63 GB from global routing (the first run stopped for memory in detailed routing); reset check passed |
| `lgs_parse_place` | full size, pins on M4 to M7, a616420, minimum delays +50 / -50 ps | | 5,866 | 0.45 | | | | | stopped at the start of detailed routing for memory (52,885 cells after global routing, +177.4 ps setup and +2.1 ps hold estimated there) |
| `lgs_xbar_crc` | full size | 8,193 | 1,132 | 0.42 | +819.5 / 0 | +57.0 | 0 | 8,209 of 8,209 | met, 7,491 s and 3.25 GB |
| `lgs_tcam` | 16 entries | 15,459 | 2,210 | 0.44 | +433.2 / 0 | +32.5 | 0 | 14,775 of 14,775 | met, 8,657 s and 5.5 GB |
| `lgs_deparse_region` | full size | 12,880 | 1,493 | 0.45 | +119.5 / 0 | +31.2 | 0 | 14,296 of 14,296 | met, 1,039 s and 4.1 GB |
| `lgs_deparse_ipv4` | full size, 25% utilization | 11,163 | 1,287 | 0.30 | +112.9 / 0 | +30.8 | 0 | 13,000 of 13,000 | met, 2,364 s and 4.9 GB |
| `lgs_port_in` | full size, 60% utilization | 19,403 | 14,490 | 0.63 | +151.0 / 0 | +16.7 | 0 | 19,139 of 19,139 | met, 10,011 s and 8.85 GB |
| `lgs_deparse_l4` | full size | 14,271 | 1,515 | 0.44 | +344.9 / 0 | +30.8 | 0 | 15,678 of 15,678 | met, 6,867 s and 4.7 GB |
| `lgs_deparse_gap` | full size | 20,633 | 3,914 | 0.44 | +630.9 / 0 | +18.4 | 0 | 19,378 of 19,378 | met, 4,147 s and 7.8 GB |
| `lgs_parse_step` | full size, 0262aa9 | 9,074 | 1,015 | 0.47 | +40.6 / 0 | +36.3 | 0 | 9,187 of 9,187 | met, 921 s and 3.10 GB with two router threads (7,508 cells and +65.2 ps on 7650433, before the step-slot rule) |
| `lgs_parse_policy` | full size | 12,733 | 1,476 | 0.42 | +507.3 / 0 | +38.4 | 0 | 12,158 of 12,158 | met, 3,400 s and 4.2 GB |
| `lgs_parse_run` | full size | 21,664 | 2,309 | 0.44 | +138.3 / 0 | +20.6 | 0 | 22,872 of 22,872 | met, 6,577 s and 6.7 GB |
| `lgs_deparse_csum` | full size, pins on M4 to M7 | 20,070 | 3,706 | 0.46 | +249.6 / 0 | +19.2 | 0 | 20,809 of 20,809 | met, 2,669 s and 8.05 GB |
| `lgs_deparse_cfg` | full size | 30,256 | 3,759 | 0.48 | +348.1 / 0 | +36.6 | 0 | 29,000 of 29,000 | met, 1,797 s and 8.93 GB from global routing |
| `lgs_deparse_build` | full size, 16% utilization, pins on M4 to M7 | 19,245 | 2,644 | 0.20 | +30.6 / 0 | +21.7 | 0 | 19,864 of 19,864 | met, 1,472 s and 9.90 GB from global routing |
| `lgs_deparse_ipsum` | full size, pins on M4 to M7 | 25,046 | 4,220 | 0.43 | +380.3 / 0 | +23.3 | 0 | 25,652 of 25,652 | met, 2,903 s and 11.0 GB |
| `lgs_deparse_beat` | full size, pins on M4 to M7, 3733b03 | 22,853 | 2,218 | 0.46 | +146.9 / 0 | +50.0 | 0 | 26,471 of 26,471 | met, 4,669 s and 6.91 GB with two router threads, the same figures as the earlier run (3,296 s, 8.32 GB); this netlist was not kept, and the reset check passed on the synthesized netlist (see below) |
| `lgs_xbar_slice` | full size, 25% utilization, pins on M4 to M7, 3733b03 | | | | | | | | stopped in global routing in the second attempt: the congestion reports after 5, 10 and 15 extra iterations each listed 20,000 congested cells (the report's limit) with a total overflow of 199,226, 207,706 and 189,917, so the overflow did not fall; the first attempt, at 40%, left overflow after 29 extra iterations |
| `lgs_parse_ctx` | full size, 40% utilization, pins on M4 and M5 | | | | | | | | stopped in pin placement: 10,550 pins against 3,992 positions; the leaf has since been cut into a control leaf, two window slices and 14 PHV slices |
| `lgs_action_slot` | full size, 30% utilization, pins on M4 to M7 | | | | | | | | killed by the kernel's out-of-memory killer in detailed routing at 15.98 GB after 1:53 h, with 21 violations left after seven passes (14,504 after the first); the slots have since been grouped four to a leaf |
| `lgs_salu` | depth 256, 51674c0 | | | | | | | | killed by the kernel's out-of-memory killer in the second pass of detailed routing at 9.4 GB (9,419 violations after the first pass) |
| `lgs_stage_out` | full size, 22% utilization, pins on M4 to M7 | | | | | | | | stopped in the second pass of detailed routing at 12.5 GB, with 20,449 violations after the first, to leave memory to another layout; the register has since been cut into four slices |
| `lgs_ctrl_host` | full size, 8d7bd49 | 29,504 | 3,878 | 0.43 | +527.6 / 0 | +35.0 | 0 | 28,571 of 28,571 | met, 3,204 s and 8.88 GB with two router threads |
| `lgs_deparse_emit` | full size, 8d7bd49 | 39,565 | 4,208 | 0.41 | +248.4 / 0 | +44.2 | 0 | 41,170 of 41,170 | met, 6,827 s and 11.7 GB with two router threads |
| `lgs_ctrl_engine` | full size, 04e2331 | 31,271 | 4,242 | 0.42 | +521.0 / 0 | +35.2 | 0 | 29,898 of 29,898 | met, 3,787 s and 9.63 GB with two router threads |
| `lgs_parse_order` | full size, 4ab15fe | 6,064 | 785 | 0.45 | +423.8 / 0 | +35.9 | 0 | 5,986 of 5,986 | met, 1,005 s and 3.67 GB |
| `lgs_parse_fetch` | full size, pins on M4 to M7, 20e3bc9 | 26,284 | 3,603 | 0.40 | +131.9 / 0 | +24.2 | 0 | 26,921 of 26,921 | met, 6,098 s and 8.58 GB with two router threads (the first attempt, with pins on M4 and M5, stopped in pin placement with 4,246 pins against 4,004 positions) |
| `lgs_action_group` | full size, 40% utilization, pins on M4 to M7, 04e2331 | | 4,442 | 0.40 | | | | | stopped in the first pass of detailed routing at 12.7 GB, with 51,705 violations at 90% of the pass, to keep the machine out of memory |
| `lgs_deparse_pack_high` | full size, 30% utilization, pins on M4 to M7, 3733b03 | 27,114 | 2,990 | 0.35 | +624.5 / 0 | +32.1 | 0 | 29,126 of 29,126 | met, 7,816 s and 8.46 GB with two router threads |
| `lgs_exact` | depth 256, 40% utilization, 3733b03 | | | | | | | | killed by the kernel's out-of-memory killer in the first pass of detailed routing at 17.1 GB, 21 minutes into the pass and 4,895 s into the run, beside another layout and the per-landing checks |
| `lgs_parse_dispatch` | full size, 0262aa9 | 6,021 | 694 | 0.46 | +201.2 / 0 | +28.5 | 0 | 6,185 of 6,185 | met, 522 s and 2.36 GB with two router threads |
| `lgs_parse_region` | full size, 0262aa9 | 12,804 | 1,498 | 0.45 | +196.2 / 0 | +31.5 | 0 | 14,221 of 14,221 | met, 950 s and 4.06 GB with two router threads |
| `lgs_parse_ctx_ctrl` | full size, 6e3e1ea | 1,724 | 199 | 0.52 | +905.6 / 0 | +37.3 | 0 | 1,737 of 1,737 | met, 298 s and 1.17 GB with one router thread |
| `lgs_parse_ctx_window` | full size, pins on M4 to M7, 6e3e1ea | 4,889 | 700 | 0.48 | +584.3 / 0 | +51.5 | 0 | 4,745 of 4,745 | met, 2,018 s and 2.92 GB with one router thread (1,284 pins against 2,824 positions) |
| `lgs_parse_ctx_phv` | full size, pins on M4 to M7, 6e3e1ea | 1,812 | 238 | 0.48 | +787.0 / 0 | +50.6 | 0 | 1,926 of 1,926 | met, 308 s and 1.18 GB with one router thread |
| `lgs_parse_finish_offer` | full size, 2e85880 | 532 | 58 | 0.49 | +624.8 / 0 | +31.1 | 0 | 541 of 541 | met, 183 s and 0.97 GB with one router thread |
| `lgs_parse_finish_slice` | full size, pins on M4 to M7, 2e85880 | 1,319 | 134 | 0.62 | +851.9 / 0 | +59.2 | 0 | 1,765 of 1,765 | met, 274 s and 0.99 GB with one router thread |
| `lgs_parse_reorder_slice` | full size, pins on M4 to M7, 2e85880 | 3,135 | 978 | 0.45 | +620.0 / 0 | +13.0 | 0 | 3,913 of 3,913 | met, 752 s and 4.34 GB with one router thread; the reset check fails (see below) |
| `lgs_parse_arbiter_meta` | full size, pins on M4 to M7, 2e85880 | 2,779 | 288 | 0.60 | +675.4 / 0 | +49.6 | 0 | 3,489 of 3,489 | met, 646 s and 3.47 GB with one router thread |
| `lgs_parse_arbiter_slice` | full size, pins on M4 to M7, 2e85880 | 1,852 | 183 | 0.62 | +628.6 / 0 | +53.2 | 0 | 2,357 of 2,357 | met, 696 s and 3.15 GB with one router thread |
| `lgs_stage_out_slice` | full size, pins on M4 to M7, 7e3c4eb | 7,335 | 916 | 0.46 | +530.7 / 0 | +56.5 | 0 | 7,996 of 7,996 | met, 2,037 s and 2.53 GB with one router thread from global routing, after the first run was stopped for memory at 70% of the first pass of detailed routing (2,021 pins against 3,296 positions) |
| `lgs_parse_extract` | full size, 20e3bc9 | 36,945 | 3,560 | 0.41 | -25.9 / -236.1 | +22.0 | 0 | 38,001 of 38,001 | missed setup at WC: the worst path runs from `step_i` (333 ps input delay) through the byte shifter to the `apply_d` register; the first run was stopped at 80% of the first pass of detailed routing (9,038 violations, 8.6 GB) to leave memory to the unit tests and proofs, and the second went on from its global route with six router threads (1,396 s, 11.8 GB, seven passes); the reset check passed |
| `lgs_cntmtr` | full size, 20e3bc9 | | | | | | | | detailed placement failed on three tie cells of RAM macro inputs under the macros' halo; the second attempt, from the same global placement with a search of up to 200 um, passed detailed placement and failed in clock tree synthesis, whose legalization left four clock buffers and one wire buffer without a site |
The other leaves of `LEAVES` (`lgs_parse_key`, `_hit`, `_window`, `_place`,
`_store`, `_csum`, `lgs_action_copy` and `lgs_deparse_pack_low`) were not
laid out on this RTL. The layouts ran with one or two router threads each
(the end of `lgs_parse_extract` with six, on an idle machine), at most two
large ones side by side, because the router's memory grows with
its thread count and the die. The detailed router of this flow version
needed 7 to 11 GB for the leaves of 20,000 to 30,000 cells here, so no more
than two such layouts can run beside each other on this machine.
`lgs_exact` at depth 256 reached 17.1 GB within 21 minutes of detailed
routing, beside `lgs_deparse_beat` and the per-landing checks, and was killed
by the kernel. The second attempt at `lgs_xbar_slice`, at 25% utilization,
showed no fall of the global-route overflow over 15 extra iterations, so
neither 40% nor 25% utilization routes it. Its die is set by wiring, not by
its pins: every key byte selects from all 448 PHV bytes, so a narrower slice
takes the same input bus and a cut that keeps the crossbar's wide input
inside a larger leaf is the remaining choice. The grouped action leaf did
not route at 40% utilization with pins on M4 to M7 (51,705 violations at
90% of the first pass), the second attempt at the action unit's leaf after
the slot alone ran out of memory. `lgs_cntmtr` failed in placement twice,
each time on cells that legalization could not move out of the RAM macros'
halo.

Leaves whose die was set by their pins (thousands of pins on a few thousand
cells) were cut into identical narrow slices, each a leaf of its own with
the same ports and cycle behaviour for the unit as a whole: the parser
context store into a control leaf, two window byte-lane slices and 14 PHV
byte slices, the finish register into an offer leaf and 55 result slices of
69 bits, each reorder store into 30 slices of 128 bits with their two RAM
macros, the output arbiter into a metadata leaf and 28 PHV slices, and the
stage output register into four slices of 16 containers of each class. A
narrow slice keeps the ratio of pins to cells, while the positions grow only
with the square root of the cells, so each slice fits its pins. Each re-cut
was proved equivalent to the single leaf with Yosys (`equiv_make`,
`equiv_simple` and `equiv_induct` over the flattened units, every
equivalence point proven), and each proof failed on a copy with one bit
changed. The reorder store was proved with its RAM wrapper as a black box on
both sides, so that 30 wrappers of 128 bits behave as one of 3,795 bits
rests on the wrapper's code, which treats every bit alike, and was not
proved. `lgs_deparse_lane` holds its own RAMs around the black box of
`lgs_deparse_beat`, whose boundary model the layout target does not make, so
it is not a leaf of `make pnr`.

The reset check takes, per leaf, the data outputs that a valid qualifies,
each with the valid, the parent outputs that carry it and a reason
(`QUALIFIED` and `STORAGE` in `dv/gl/reset_check.py`), and every row is
checked against the RTL, so a stale row fails. A valid of the leaf itself
is checked as a control output and its data while it is high. Control
outputs must be known from the first cycle after reset, and every other
output bit whose fan-in, traced back through flops, holds only flops with
reset, inputs and constants must be known after a flush. A leaf left with no
checked output fails, because its check could not fail, and so do a netlist
port that the header and its declarations disagree on, a cell connection the
parser does not read and a net without a driver.

Data qualified by a valid of the parent is checked in one of two ways. For
`data_o` of `lgs_deparse_beat` the parent's RTL (`lgs_deparse_lane`) is
elaborated twice by Yosys, once with the leaf as a black box that takes the
netlist and once whole, and both run side by side in Icarus on a stimulus of
lane entries built as `lgs_deparse_build` builds them. The valid must be
known from the first cycle of reset and equal the RTL's, and while it is
high the carried outputs must be known and equal the RTL's, every carried
bit seen at both values. Storage leaves without a reset (`STORAGE`) run
beside their own RTL from unknown state on one stimulus, each output equal
to the RTL's in all four states in every cycle after reset, a data bit
unknown only while the RTL's has never been known, and every data bit seen
at both values, so every word must be written. In both ways the stimulus
first runs on the RTL in Verilator with its assertions, and a stimulus that
breaks one fails the check. Each rule failed on copies of netlists with a
data flop's input tied to x, with the inputs of two data flops swapped and
with a write enable inverted, and on a copy of the lane's RTL without the
reset of its valid.

The check passed on the netlists laid out on this RTL on this machine:
`lgs_parse_fetch` (4 outputs after a flush, 100 bits fed by unreset state or
RAM data), `lgs_parse_ctx_ctrl` (2 control outputs, 64 bits of
`hdr_valid_o` against the RTL), `_ctx_window` (1,024 bits of `window_o`
against the RTL), `_ctx_phv` (256 bits), `lgs_parse_finish_offer` (3
outputs after a flush), `_finish_slice` (69 bits), `_arbiter_meta` (1
control output), `_arbiter_slice` (1 output after a flush) and
`lgs_stage_out_slice` (896 bits), each storage leaf with no sample differing
from its RTL in 1,100 cycles. It fails on `lgs_parse_reorder_slice`, whose
only output is the read data of its RAM macros (1,085 unknown samples),
which `out_valid_o` of `lgs_parse_order`, a sibling leaf, qualifies, and no
row form names a valid outside the parent. On the synthesized netlist of
`lgs_deparse_beat` (20e3bc9), 85 entries went in over 1,100 cycles,
`tx_tvalid_o` was high in 1,074 of them and all 256 bits of `data_o`
reached `tx_tdata_o` with no unknown or differing sample, and the laid-out
netlist of that leaf was not kept. The check also passed on the laid-out
netlists of `lgs_ctrl_host`, `lgs_deparse_emit`, `lgs_ctrl_engine`,
`lgs_parse_order`, `lgs_deparse_pack_high`, `lgs_parse_dispatch`,
`lgs_parse_step` and `lgs_parse_region` with the rules before the storage
and parent runs, which do not concern those leaves, and an earlier version
passed on thirteen other leaves, laid out on other machines and not kept
(`lgs_deparse_ipsum`, `_cfg`, `_build`, `_csum`, `_gap`, `_l4`, `_region`,
`_ipv4`, `lgs_parse_run`, `lgs_parse_policy`, `lgs_tcam`, `lgs_port_in` and
`lgs_xbar_crc`). Two weaknesses of the leaf-alone rules remain: a removed
reset of a pipeline flop that is known again by the first sample passes (the
valids of `lgs_parse_order`), and `fetch_req_o` of the fetch leaf is not
taken as a control output by name.

The top-level check (`dv/gl/top_check.py`) runs `tb_e2e.ecmp_program` (300
packets) on the two-stage build with every given netlist that an instance
takes in place of its RTL. It fails on a netlist that no instance takes,
on ports that differ from the RTL's in name or width, on a header parameter
it does not read and on a second netlist of one leaf, and it lists the
netlists left out with their reason. On the RTL before the cuts into slices,
whose RTL of those leaves is this landing's, it passed with the
laid-out netlists of `lgs_deparse_emit` and `lgs_parse_order`, and again with
those and `lgs_deparse_pack_high`, with `lgs_ctrl_host` and
`lgs_ctrl_engine` left out because they were laid out at the eight-stage
parameters. On this landing's RTL it passed in 615 s with the laid-out
netlists of `lgs_parse_fetch`, `lgs_parse_ctx_ctrl` (64 instances),
`lgs_parse_finish_offer` (8), `lgs_parse_reorder_slice` (120),
`lgs_parse_arbiter_meta`, `lgs_parse_arbiter_slice` (28) and
`lgs_stage_out_slice` (8). Three runs that also took the netlists of
`lgs_parse_ctx_window`, `_ctx_phv` and `_finish_slice` (128, 896 and 440
instances) were killed by the kernel's out-of-memory killer while Verilator
elaborated the top, at 13.8, 12.9 and 15.2 GB, so those three netlists have
not run at the top level. On earlier RTL it passed with the netlists of
`lgs_port_in` (all four ports) and `lgs_xbar_crc`, and in a second run with
those of `lgs_deparse_cfg`, `_build`, `_ipsum` and `_csum`.

## Known issues

- Release 1.0 is not declared. `make pnr` has not passed: five leaves met
  every target with the current minimum port delays (+50 ps on inputs, -50
  ps on outputs), 27 more met it under the earlier output minimum of 0 ps and
  are not checked against the current one (nine of them on RTL that this
  landing has since changed), and the others were not run on
  this RTL or did not finish (see Layout). Misses after two attempts:
  `lgs_xbar_slice` left global-route overflow (40% and 25% utilization),
  the action unit's leaf did not finish (the slot alone killed by the
  out-of-memory killer at 16 GB, then `lgs_action_group` stopped with 51,705
  violations at 90% of the first pass of detailed routing), and
  `lgs_cntmtr` failed in detailed placement and then in clock tree synthesis,
  each time on cells left under the RAM macros' halo. `lgs_exact` (depth
  256, killed at 17.1 GB), `lgs_salu` (depth 256, killed at 9.4 GB) and
  `lgs_parse_extract` (routed with no violation but 25.9 ps short of setup at
  WC, after a first run stopped for memory) have had one attempt, and
  `lgs_parse_key`, `_hit`, `_window`, `_store`, `_csum`, `lgs_action_copy`
  and `lgs_deparse_pack_low` none on this RTL (`lgs_parse_place` was stopped
  for memory at the start of detailed routing). The key,
  hit and window leaves take about 18,000 to 28,000 port bits each and are
  set by their pins, like the leaves that have been cut into slices. A full
  `make pnr` on this machine takes many hours, with at most two large
  layouts side by side. The reset check fails on `lgs_parse_reorder_slice`,
  whose RAM read data is qualified by a sibling leaf's valid, and has not run
  on a laid-out netlist of `lgs_deparse_beat`. The top-level gate-level check
  took the netlists of seven of the ten leaves laid out on this RTL on this machine,
  and ran out of memory with all ten (see Layout).
- The own logic of the parents is in no leaf of `make pnr`: `lgs_action`
  holds 162,338 cells of its own, `lgs_deparse_lane` 36,708 beside its RAMs,
  `lgs_action_mem` 36,365, `lgs_stage` 12,672, `lgs_xbar_hash` 4,594,
  `lgs_parse_engine` 2,082 and `lgs_stage_out` 768 (its metadata register),
  so the layouts do not yet cover the whole block.
- The RAM wrapper maps each reorder store onto 60 `fakeram7_128x64` macros,
  the smallest tiling by macro area (20,640 against 22,755 um2), where the
  architecture's memory table has 15 `fakeram7_64x256`.
- One leaf of the parser has outputs that are not registered: `win_wr_o` of
  `lgs_parse_fetch` (the port buffers' read data steered into the context
  windows). The architecture registers every leaf boundary, and the layout's
  port delays assume it, so this path is held to what the input and output
  delays leave of the period.
- `lgs_parse_csum` (100,562 cells, 80,100 of them its own, most of them the
  copy of the deparser's header id banks and the per-byte select of the sent
  bytes), `lgs_parse_key` (56,537), `lgs_parse_store` (53,837),
  `lgs_deparse_pack_low` (45,655), `lgs_action_copy` (45,446),
  `lgs_parse_hit` (44,250 with one bank of the parse configuration, not
  synthesized with two), `lgs_parse_place` (42,995) and `lgs_cntmtr`
  (41,721) are above the 40,000 cells of a layout leaf. The header id copy
  of the checksum leaf could be a leaf of its own, which has not been done. The parser's engine leaves are cut only at the three registers of
  the step, as the architecture requires, and the counter and meter is laid
  out at full size because its sizes are fixed.
- The port delays of a leaf are taken from the clock pin of the first
  non-macro flop of the leaf, so a clock skew inside the leaf (about 80 to
  100 ps) moves every port delay by that much, and a leaf without flops falls
  back to the ideal clock edge.
- The latency budget of the parser format, with every wait at its bound at
  once (admission beside three other ports, three refusals of a window word,
  eight cycles for a step slot, a store write behind a release and four
  cycles of release wait), totals 202 cycles at eight stages against the
  required 200, of which 183 are fixed. Every measured eight-step frame at
  four-port line rate stays within the limit (at most 198 cycles, with one
  frame in ten bad), and so do the cases beside sparse budget frames (at most
  197). This is the best figure after two attempts: the descriptor bypass of
  the input port and the direct start of an idle lane (204), then the
  dispatcher's decision on the descriptor as presented and the lane entry
  one stage earlier (202). An idle lane's first beat is now set by the
  payload reads of the port buffer, whose refusal bound gives them 8 cycles
  from the lane entry, so a shorter deparser checksum chain would gain
  nothing there without an earlier payload request.
- Frames that follow a long frame on their own egress lane wait for it to be
  sent: in `tb_targets.jumbo_mix_eight_step_latency` such frames take up to
  312 cycles from EOP to first beat, while every frame that finds its lane
  idle takes at most 191. The case asserts the limit on the frames that find
  their lane idle only.
- The sent-byte rule of the checksums pairs bytes into words by image
  position, so an odd number of unsent bytes between sent L4 bytes pairs them
  otherwise than on the wire, and the pseudo-header length is not updated for
  a change of the sent length. An L4 header sent without its IP header still
  follows changes to the unsent address bytes. The deparser format states
  these rules, and no test program places headers that way.
- The admission proof's share rule is proved without commits; with the loads
  and switches of the harness neither k-induction nor `abc pdr` closed it, so
  shares that change at a commit are checked only in the parser testbench.
- The second bank of the parse configuration, which lets a commit run
  without pausing admission (design review DR17 and DR22), costs cells and
  pins. Each of the eight `lgs_parse_store` leaves holds a shadow and two
  banks of its 16 entries and drives both banks (53,837 cells against 34,685
  with one active copy, and 9,088 output bits), above the 40,000 cells of a
  layout leaf, and `lgs_parse_policy` grows from 11,580 to 20,822 cells. Every
  `lgs_parse_key` and `lgs_parse_hit` leaf takes the entries of both banks,
  20,736 and 51,968 bits of them. The key leaf selects the bank before the
  compare, and synthesis merges that select into the compare gates behind the
  lookahead, so it grows from 47,447 to 56,537 cells and its WC setup slack
  falls from +108.3 to +49.7 ps (BC hold +53.1 ps, before its boundary
  models). The hit leaf has not been timed with the second bank.
- A port of frames of 16 steps or more is held by its context share (32 of
  the 64 contexts at reset) and its step share alone. With the other ports
  idle it kept its 100GbE line rate at 16 and 32 steps
  (`tb_targets.long_frames_alone`), with 24.8 of its 32 contexts held on
  average at 32 steps, and with the share lowered to 24 the same case fell
  behind (0.2162 against 0.2170 frames per cycle), so the reset share leaves
  little margin at 32 steps. Such frames take 214 to 289 cycles from EOP to
  the first egress beat, outside the 200-cycle limit, which holds for frames
  of at most eight steps.
- The window fetch bound of the port buffer (a window of four words within 13
  cycles of its first request) is met at the top level by
  `tb_targets.latency_rewind_wait`, which rewinds two-beat bad frames back to
  back into the bank that the egress lane reads every other cycle. On a copy
  of the RTL without the bound's fix that case fails (probes parse for up to
  110 cycles and frames of the other lanes take up to 399), while
  `latency_bank_wait` passes, so only the first shows the fix. No mutant row
  holds this, because the fix spans two files, and the case is in
  `make targets` only. At the bound, the fetch could add up to 9 cycles to the
  194 of the latency budget.
- The hitless insertion proof (`exact_hitless` of `make formal`) takes as
  given that the path search hands the write phase a legal path (distinct and
  linked slots, entries as read, the key's next slot one of its own); only
  the distinct and linked slots are checked, in simulation
  (`PathDistinct_A`, `PathLinked_A`). It excludes scrub steps, errors that
  arise during a move and a second insert or a delete of the tracked key,
  which stay checked in simulation only (`ExactInstalledHit_A`). A bounded
  check through a whole insert of 8 moves (57 cycles) did not finish. The
  lane credit proofs cover each end on its own unit (`lgs_parse_dispatch` at
  64 and 128 credits, `lgs_deparse_lane` at 4 header rows, where a run at 64
  rows was undecided after 20 minutes); that every admitted frame reaches its
  lane exactly once is assumed, not proved. The dispatch's limit of 64
  frames in flight per port is checked to a bound of 142 cycles, within which
  a port reaches it, and not proved unbounded, and its share rule is proved
  with 16 of the 64 contexts live.
- The mutants M26 and M28 are the two waivers, each backed by its SymbiYosys
  miter, because eqy compares from any state and cannot take the input
  bound (M26) or the invariant of the unreset argument buffer (M28) that
  their equivalence rests on.
- The model places a scrub read of an action copy against a commit load
  exactly when the commit finds the command engine idle. The load then
  reaches the stages 5 cycles after the handshake of the commit's fourth
  `CMD_DATA` write, which the testbench takes from a monitor of the AXI4-Lite
  write channels. A commit queued behind other descriptors has no stated load
  cycle, so its reads are still placed by bounds from the commit's execution,
  the first new-epoch admission and the response, and near the load edges the
  model accepts a range of ECC counts for it. No test of `tb_errors` queues a
  commit, and each of them compares the counts exactly.
- Coverage builds compile a copy of cocotb's Verilator main that writes the
  coverage data before the final blocks run, because the final block of the
  separately verilated stage frees its model; the build stops if cocotb's
  code no longer has the expected order.
- Under the continue policy a frame is an ordinary packet for the stages, as
  the architecture states, so the top-level policy tests expect continued
  frames to update the state of their flow, and only dropped and punted
  frames to leave it unchanged.
- The gate-level reset check does not check output bits fed by unreset state
  or RAM data, except the storage leaves' outputs and the beat leaf's data,
  which are compared with the RTL, and Icarus runs it without delays.
- At twelve stages the EOP-to-first-beat latency is 239 to 242 cycles; the
  200-cycle limit is required of the eight-stage default build only.
- The stage takes 16 cycles instead of the 14 of the architecture's budget,
  because the meter colour arrives five cycles after its request and every
  stateful result is merged in that cycle. The deparser writes its header row
  12 cycles after the slot.
- The exact table's stash is eight entries of flops without ECC, as the
  architecture places it, so an upset in a stash entry is neither detected nor
  corrected.
- The area goals of the architecture were missed after two attempts, with the
  best figures from an earlier RTL: `lgs_action` 630,173 cells against
  500,000, the parse engine 219,963 against 120,000, `lgs_stage` 1,225,993
  against 1,100,000. On this RTL the parse engine is 458,873 cells (eight
  contexts per engine, the finish unit and the slices of both), `lgs_action`
  629,993 and `lgs_stage` 1,251,105 (`make synth`).
- The four deparser lanes differ only in their `LANE` parameter, which the
  parent's black box of `lgs_deparse_lane` does not tell apart. The outer
  instance of the checksum step keeps three register stages of a record that
  nothing reads, and `image_o` of both instances passes one level of logic
  after its flop.
