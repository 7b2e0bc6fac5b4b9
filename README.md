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
- `doc/implementation.rst`: synthesis, the reset tree and its timing, layout,
  gate-level checks, proof bounds and every measured result beyond the
  headline figures below.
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
| `make formal` | the SymbiYosys proofs of `dv/formal` (ECC event counts, FIFO order, arbiter wait bound, one response per command, control and scrub slot spacing, SECDED, stateful forwarding, parser output order, the parser's finish register and admission rules, the lane credits of the parser's dispatch and of the egress lane, hitless insertion of the exact table), side by side |
| `make mutants` | the drawn mutants of the units in `dv/mutants/enabled.txt` and the hand-written regression mutants of `dv/mutants/regressions.tsv`, each a deliberate test bug in one combined copy of the RTL, selected at run time by `+lgs_mutant` so that one build of each unit testbench serves all of its rows, and run against its test; beside the runs, the eqy proofs of the survivors in `dv/mutants/proved.txt` and the miters of the waived ones |
| `make targets` | the one-, eight- and twelve-stage top-level tests, the small- and large-size range ends, the exact-table stash drain and the target measurements (not part of `.ci/run`) |
| `make synth` | OpenROAD-flow-scripts synthesis of every distinct unit at full size and its timing before placement (not part of `.ci/run`) |
| `make pnr` | the stock OpenROAD flow on the leaves of `syn/Makefile`'s `LEAVES`, the layout table and the gate-level checks (not part of `.ci/run`) |

`make pnr` lays the block out leaf by leaf, from one `syn/config.mk` and one SDC,
with the arrays whose size is a parameter at the bottom of their range and the
other leaves at full size (the implementation manual, Layout). Run times,
build settings and the last measured CI run are given in the implementation
manual, Measurements.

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

The headline figures are below. Each names the make target that measured it
and the revision of the RTL it ran on. The current RTL takes two cycles less
from EOP to first beat than 7cacd04 for a lone frame, and fewer in the waits
of the latency case below. Every other result, and what the earlier revisions
lack, is in the implementation manual, Measurements, Synthesis and Layout.

| Figure | Required | Measured | Target that runs it, RTL |
|---|---|---|---|
| EOP accepted to first egress beat, 8 stages, hit and miss | at most 200 cycles, independent of hit or miss | 168 to 171 cycles by frame length, equal for hit and miss | `make targets` (`latency[top_s8]`), 7cacd04 |
| Line rate: 10,000 back-to-back 64-byte frames on four ports, 8 stages, all stages active | one packet per clock, zero drops, at most 200 cycles | 10,000 frames in 10,004 cycles (0.9996 per clock), zero drops, no ingress stall, per-port order kept, 171 to 182 cycles for every frame | `make targets` (`line_rate_64[top_s8]`), 7cacd04 |
| Drops: 10% malformed frames drawn from 20 MAC-level and parse-level kinds, 8 stages, stateful programs running | good throughput at least 0.99 of the offered good rate, no corruption, every drop counted once, no state changed by a dropped frame | 9,032 of 9,032 good frames out and checked against the model, 0.9967 of the offered good rate, 428 MAC-level and 598 parse drops each counted once by reason, stateful words, counters and meters equal to the model | `make targets` (`tb_perr.malformed_line_rate`), 312f0e0 |
| Latency at 0.992 frames per cycle on four ports, eight-step 64-byte frames, one in ten bad, firmware reads every 250 cycles and a scrub slot every 1,000, 8 stages | at most 200 cycles | 181 to 196 cycles for 5,483 eight-step frames | `make targets` (`latency_line_rate_control_reads[top_s8]`), 86d8de9 |
| The same on 2 stages | at most 104 cycles (the 200 of eight stages less six stages of 16) | 85 to 99 cycles | `make test` (`latency_line_rate_control_reads[top_s2]`), 86d8de9 |
| 1,000 exact inserts under line-rate traffic at depth 1,024, to 90% load | each within 64 cycles | every insert within 50 cycles (mean 17.4, at most 6 moves, 0 FULL) from 65.6% to 90.0% load | `make targets` (`cuckoo_inserts`), ebee0fc |
| Clock, `lgs_top` at eight stages, before placement | 1,667 ps (600 MHz) | +335.5 ps WC setup, +33.1 ps BC hold | `make synth`, 2e85880 |
| Area, `lgs_top` at eight stages | | 14,851,333 cells, 5,792 macros | `make synth`, 2e85880 |
| Coverage | 90% of lines and branches, every cover point | lines 98.8% (1,418 of 1,435 points), branches 99.6% (1,788 of 1,796), 88 of 88 cover points | `make coverage`, 679d007 |
| CI time, two cores | at most 90 minutes | 3,371 s (56 minutes), 6,618 s of processor time, 8,898 MB peak, seven of seven targets passed; test-units 2,655 s, elab 1,564 s, lint 1,559 s, test-top 1,397 s, formal 1,116 s, mutants 696 s, side by side | `.ci/run` (`CI_JOBS=2`, restricted to two cores, synthesis and layout on the other six), 679d007 |
| CI time, eight cores | half an hour | 2,173 s (36 minutes), 9,097 s of processor time, 13.8 GB peak, six of seven targets passed (the M26 miter of `make mutants` failed, and `make mutants` alone passed after its fix) | `.ci/run`, 745009d |

## Known issues

- Release 1.0 is not declared, because `make pnr` has not passed.
  Thirty-one leaves met every target with the current minimum port delays
  (+50 ps on inputs, -50 ps on outputs), among them every leaf whose RTL
  changed since its earlier layout except `lgs_parse_key`, `_hit` and
  `_store`, which have not been laid out (the key and hit leaves are set by
  their pins and need a cut into slices). Four more met only under the
  earlier output minimum of 0 ps, so their hold at the outputs is unchecked.
  See the implementation manual, Layout.
- `lgs_xbar_slice`, the action unit's leaf and `lgs_cntmtr` missed layout
  after two attempts. `lgs_exact`, `lgs_salu` and `lgs_parse_extract` have
  had one attempt, `lgs_parse_place` was stopped for memory, and
  `lgs_parse_window`, `lgs_action_copy` and `lgs_deparse_pack_low` have had
  none on this RTL. See the implementation manual, Layout.
- `make synth` has run every unit on the current RTL except the parse
  engine, `lgs_parse` and `lgs_top`, every slack positive. The key and hit
  leaves took about five hours each, and the engine, which waits for both,
  was still in its repair after two hours, so the release from the stage
  flops of `lgs_top` to the units is still not timed. The reset release is
  timed inside every unit run. See the implementation manual, Revisions and
  Reset tree and its timing.
- The gate-level reset check has not run on a laid-out netlist of
  `lgs_deparse_beat` under the current constraint. The top-level gate-level
  check has run with the netlists of 15 leaves laid out on the current RTL in
  three runs, and ran out of memory with the context window, PHV and finish
  slices. See the implementation manual, Gate-level checks.
- The own logic of the parents (`lgs_action` alone 162,338 cells) is in no
  leaf of `make pnr`, so the layouts do not yet cover the whole block. See the
  implementation manual, Synthesis (Size).
- The RAM wrapper maps each reorder store onto 60 `fakeram7_128x64` macros,
  the smallest tiling by macro area (20,640 against 22,755 um2), where the
  architecture's memory table has 15 `fakeram7_64x256`.
- `win_wr_o` of `lgs_parse_fetch` (the port buffers' read data steered into
  the context windows) is not registered. The architecture registers every
  leaf boundary and the layout's port delays assume it, so this path is held
  to what the input and output delays leave of the period.
- Seven leaves are above the 40,000 cells of a layout leaf, the largest
  `lgs_parse_hit` at 101,715 cells and `lgs_parse_key` at 56,537. See the implementation manual,
  Synthesis (Size).
- The port delays of a leaf are taken from the clock pin of the first
  non-macro flop of the leaf, so a clock skew inside the leaf (about 80 to
  100 ps) moves every port delay by that much, and a leaf without flops falls
  back to the ideal clock edge.
- The latency budget of the parser format totals the 200-cycle limit with
  every wait of its table at its bound, for frames whose window is one
  buffer word (at most 64 bytes), after three attempts. The design review
  found waits outside the table that take an eight-step frame past the limit
  when the others are at their bounds: a window of two to four words (203 to
  209 cycles), window fetches of two or more ports for one engine (204 to
  212), a port's next descriptor behind its own frame's admission wait (201)
  and a finished frame held in its engine's output register behind another
  port's offer (202 to 203). The directed cases of `tb_latency_review`
  (`make targets`, two stages) stayed within the limit, at most 101 cycles
  against 104, because their other waits stayed below their bounds. See the
  design review, DR28 to DR31.
- A lane whose row memory is read for a frame that ends in the cycle it starts
  (a frame that is not sent, or one beat long) delays the next frame by one
  cycle when another row is written in that cycle, because the row memory has
  one port (deparser format, Lanes and timing).
- Frames that follow a long frame on their own egress lane wait for it to be
  sent: in `tb_targets.jumbo_mix_eight_step_latency` such frames take up to
  312 cycles from EOP to first beat, while every frame that finds its lane
  idle takes at most 191. The case asserts the limit on the latter only.
- The sent-byte rule of the checksums, as the deparser format states it,
  pairs bytes by image position (not as on the wire, across an odd number of
  unsent bytes), does not update the pseudo-header length for a change of the
  sent length and lets an L4 header sent without its IP header follow its
  unsent address bytes. No test program places headers that way. A rewrite
  of the IPv4 protocol or IPv6 next header byte is not reflected in the L4
  checksum, and a zero UDP checksum over IPv6 is passed as it arrived.
- The admission proof's share rule is proved without commits. With the loads
  and switches of the harness neither k-induction nor `abc pdr` closed it, so
  shares that change at a commit are checked only in the parser testbench.
- The second bank of the parse configuration (design review DR17 and DR22)
  takes `lgs_parse_store` to 53,837 cells and the key leaf's WC setup slack to
  +49.7 ps (+17.1 ps BC hold, current constraint) and the hit leaf to
  101,715 cells. See the implementation manual, Synthesis (Size).
- A port of frames of 16 steps or more is held by its context and step shares
  alone, and the reset share leaves little margin at 32 steps. Such frames
  take 214 to 289 cycles from EOP to first beat, outside the 200-cycle limit.
  See the implementation manual, Measurements (Long parse programs).
- The window fetch bound of the port buffer is shown only by
  `tb_targets.latency_rewind_wait`, in `make targets`, and by no mutant row.
  At the bound the fetch could add up to 9 cycles to the latency budget. See
  the implementation manual, Measurements (Latency budget).
- The hitless insertion proof assumes a legal path from the path search and
  excludes scrub steps, errors during a move and a second operation on the
  tracked key. The lane credit and in-flight proofs are per unit or bounded.
  See the implementation manual, Formal proof bounds.
- The mutants M26 and M28 are the two waivers, each backed by its SymbiYosys
  miter, because eqy compares from any state and cannot take the input
  bound (M26) or the invariant of the unreset argument buffer (M28) that
  their equivalence rests on.
- The model states the cycle of a commit load only for a commit that finds
  the command engine idle. For a queued commit it accepts a range of ECC
  counts near the load edges, and no test of `tb_errors` queues a commit. See
  the implementation manual, Measurements (Top-level tests).
- Coverage builds compile a copy of cocotb's Verilator main that writes the
  coverage data before the final blocks run, because the final block of the
  separately verilated stage frees its model. The build stops if cocotb's
  code no longer has the expected order.
- Some target cases check less than their stimulus allows. `tb_targets.latency`
  compares hit and miss latencies of the exact table only, and no TCAM entry
  hits in it. The sparse budget cases do not assert that the short frames of
  the fourth port take three steps. `latency_rewind_wait` judges a lane as
  held from the design's own egress timing, and
  `jumbo_mix_eight_step_latency` requires only 10% of its frames to find
  their lane idle (1,226 of 4,800 did).
- Under the continue policy a frame is an ordinary packet for the stages, as
  the architecture states, so the top-level policy tests expect continued
  frames to update the state of their flow, and only dropped and punted
  frames to leave it unchanged.
- The gate-level reset check does not check output bits fed by unreset state
  or RAM data, except the storage leaves' outputs and the data of the beat
  leaf and the reorder slice, which are compared with the RTL, and Icarus runs
  it without delays.
- At twelve stages the EOP-to-first-beat latency is 239 to 242 cycles. The
  200-cycle limit is required of the eight-stage default build only.
- The stage takes 16 cycles instead of the 14 of the architecture's budget,
  because the meter colour arrives five cycles after its request and every
  stateful result is merged in that cycle. The deparser writes its header row
  12 cycles after the slot.
- The exact table's stash is eight entries of flops without ECC, as the
  architecture places it, so an upset in a stash entry is neither detected nor
  corrected.
- The area goals of the architecture were missed after two attempts. On this
  RTL `lgs_action` is 629,993 cells against 500,000, the parse engine 458,873
  against 120,000 and `lgs_stage` 1,251,105 against 1,100,000 (`make synth`).
  See the implementation manual, Synthesis (Size).
- The four deparser lanes differ only in their `LANE` parameter, which the
  parent's black box of `lgs_deparse_lane` does not tell apart. The outer
  instance of the checksum step keeps three register stages of a record that
  nothing reads, and `image_o` of both instances passes one level of logic
  after its flop.
