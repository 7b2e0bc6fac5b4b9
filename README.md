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
| `dv/tests/cases/` | test programs written for the project |
| `dv/mutants/` | mutant table and scripts |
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
`make elab` and `make mutants`, and ends with a count of the targets that
passed. The targets can also be run one at a time.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and on the ends of the parameter ranges |
| `make test` | every unit testbench, the model self-tests and the top-level tests, through pytest |
| `make elab` | Yosys `read_slang` on the smallest build, failing on latches, loops, undriven and multiply driven nets |
| `make mutants` | the mutants of the units listed in `dv/mutants/enabled.txt`, each against its unit test |
| `make targets` | the eight-stage top-level tests and the target measurements (not part of `.ci/run`) |
| `make synth` | OpenROAD-flow-scripts synthesis and timing of one unit, `UNIT=<unit>` (not part of `.ci/run`) |

## Features

Each item below is in the RTL and exercised by the unit testbenches named in
`doc/design_review.rst` or by the top-level tests.

- Four ingress ports with frame checks (runt, over 9,216 bytes, MAC error,
  `tkeep` errors, missing SOP, SOP inside a frame, buffer full), each drop
  counted by reason, and a 32 KB store-and-forward buffer per port in two
  word-interleaved single-port banks.
- Parser with round-robin admission under lane credits and per-port context
  shares, eight engines of four contexts completing one step per cycle each,
  a shared 128-entry parse TCAM, run and field extracts, length-field shifts,
  stacks that offset containers and header ids, every error code with a
  per-state policy (drop, continue, CPU), the 32-step budget, reorder to
  per-port order and pipeline time stamps.
- Match-action stages with a 64-byte crossbar key, two programmable CRC-32
  hashes and a separate exact index pair, a 4-way cuckoo exact table with an
  8-entry stash, SECDED and hitless insertion of at most 8 moves, a
  two-cycle priority TCAM, 256 action words of 32 operations in three epoch
  copies, two stateful arrays with same-index forwarding, 1,024 counter
  pairs and 512 RFC 2698 meters.
- Deparser with header compaction by header id, IPv4 checksum regeneration,
  RFC 1624 TCP and UDP checksum updates, header growth to 256 bytes, four
  egress streamers with `sof`, drop, drop with mirror and CPU punts.
- Control plane with the command and response FIFOs, argument buffer with
  poisoning, every error status, shadow configuration with two epoch banks
  and commit, control slots ordered between packets, the exact-table channel,
  the scrubber, drop, parse error and ECC counters and the interrupt.

## Measured results

The figures below were measured by the top-level tests with the default
parameters unless stated. Each names the make target that runs it.

| Target | Required | Measured | Target that runs it |
|---|---|---|---|
| EOP accepted to first egress beat, 8 stages, hit and miss | at most 200 cycles | 161 to 166 cycles, equal for hit and miss | `make targets` |
| EOP accepted to first egress beat, 1 stage | reported | 49 to 54 cycles | `make test` |
| 10,000 back-to-back 64-byte frames on four ports, 8 parse steps, all stages active | one packet per clock, zero drops | 0.9998 packets per cycle, zero drops, no ingress stall | `make targets` |
| 10% malformed frames mixed into line-rate traffic | no loss of good throughput, no corruption, every drop counted | all 9,078 good frames out and checked, good egress rate equal to the offered good rate (0.877 per cycle), 1,076 bad frames each counted once | `make targets` |
| 1,000 exact inserts under full traffic, up to 90% load (1-stage build, depth 256) | each within 64 cycles | at most 60 cycles (mean 16.4), up to 8 moves, final load 89.9%, no FULL | `make targets` |

The insert time is counted from the fourth descriptor word of the command to
the response becoming visible in `RSP_STATUS`. All four rows were measured on
the RTL of this landing.

## Known issues

- The stage takes 16 cycles instead of the 14 of the architecture's budget,
  because the meter colour arrives five cycles after its request and every
  stateful result is merged in that cycle. The end-to-end figure at eight
  stages stays within 200 cycles (see above). The figure at twelve stages is
  not measured.
- The eight-stage top-level tests and the target measurements run under
  `make targets`, outside the per-landing checks, because an eight-stage
  simulation runs at about 35 to 70 cycles per second and each run takes 15
  to 20 minutes. `make test` runs the top-level tests on a one-stage build.
  Of `make targets`, the four target tests were run on this landing's RTL.
  The eight-stage end-to-end set (`test_e2e_eight_stages`) was run only in
  part, on an earlier revision: seven cases passed, and `header_stacks` and
  `meter_classes_program` failed on the counter and meter latency mismatch
  that this landing fixes. The other cases were not run at eight stages.
- Four surviving mutants (M22, M23, M26 and M28 of `dv/mutants/mutants.tsv`)
  are accepted as equivalent at the unit ports on the argument given in
  `dv/mutants/waived.txt`. The requirement allows two waivers, each proved
  with eqy or mcy. No proof has been run; a bounded miter check of M23 did
  not finish.
- `make elab` reads the smallest build on every landing. The default build
  was elaborated once with the same checks and passed, in 22 minutes and
  about 10 GB (`make elab ELAB_BUILDS='"NUM_STAGES=8 EXACT_DEPTH=1024
  TCAM_ENTRIES=128 SALU_DEPTH=4096"'`).
- Synthesis has been run per unit at reduced sizes only (`make -C syn synth
  UNIT=<unit>`, before placement). `lgs_salu`, `lgs_cntmtr`,
  `lgs_parse_engine`, `lgs_xbar_hash`, `lgs_exact` and `lgs_deparse_csum`
  meet 1,667 ps at the slow corner and hold at the fast corner. `lgs_action`
  could not be synthesized (about 1.2 million generic gates, ABC stopped at
  8 GB). Full-size synthesis, place and route (`make pnr` does not exist
  yet) and the gate-level check in Icarus have not been run.
- Area is far above what the block should need: one parse engine is about
  305,000 cells, `lgs_xbar_hash` about 447,000 cells per stage and the action
  ALU about 1.2 million generic gates. The byte crossbars and the per-bit
  merges of the action ALU need restructuring.
- The parse engine's key output arrives at 1,288 ps in its unit run, which
  leaves about 290 ps for the parse TCAM compare in the same cycle. The
  parser has not been timed as a whole.
- The coverage and formal targets are not built yet.
- Exact table: keys in the stash are never moved back into the ways; while
  the insertion engine is busy one scrub request waits and a second one is
  dropped; a lookup ECC event in the same cycle as an engine event is
  dropped; the stash has no ECC. At depth 4,096 the first FULL came at 91.4%
  load in the unit test.
- ECC events of a stage pass through two-entry queues per source and one
  arbiter, so an event that finds its queue full is lost (the ECC counters
  then undercount). `lgs_cntmtr` reports the events of both of its RAMs on
  one port.
- A scrub slot writes back at most one action-word copy; other damaged
  copies are corrected on later passes.
- A lane starts a frame once 256 payload bytes are buffered. With 45% of the
  payload reads refused in the unit test, one gap inside a frame was seen in
  160 frames.
- Only the innermost TCP or UDP checksum is updated, so a rewritten outer UDP
  port of a VXLAN frame leaves the outer checksum stale.
- The PHV delay line of a stage is a 16 x 3,584-bit RAM, and the operation
  results are held two cycles in flops while the meter colour is computed.
