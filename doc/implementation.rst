Langouste-MAP implementation
============================

Langouste-MAP is implemented with OpenROAD-flow-scripts on ASAP7 and its
fakeram macros, at one clock of 1,667 ps (600 MHz). ``make synth`` synthesizes
and times the full-size design, ``make pnr`` lays out the leaves of the
hierarchy and checks their netlists at gate level, and ``make test`` and
``make targets`` measure the targets of the requirements. Every figure names
the target that measured it and the revision of the RTL it ran on. The
headline figures are given once, in the README (Measured results), and every
other figure is given here.

Synthesis
---------

``make synth`` synthesizes the default build (eight stages, exact depth 1,024,
128 TCAM entries, stateful depth 4,096) and times it before placement at
1,667 ps, setup at the slow corner (WC) and hold at the fast corner (BC). Each
distinct unit is synthesized once at the parameters its parent gives it, with
the RAM wrappers mapped onto the fakeram macros. A unit that contains other
units keeps them as black boxes and times them through the boundary models of
their own runs. The slow-corner model comes from a two-corner session and the
fast-corner model from a session with the fast libraries alone.
``repair_design`` buffers high-fanout nets before timing, the reset net among
them.

Each unit is timed after its ports are buffered, as global placement does, and
the design is then repaired. An unbuffered input with a wide fanout on the
parent's driver (``raddr_i`` of ``lgs_action_copy``, 77 pins) would otherwise
leave a slew that placement never sees.

Revisions
~~~~~~~~~

``make synth`` ran on the current RTL, with the current constraint and the
reset checks, for every unit except the parse engine, ``lgs_parse`` and
``lgs_top``. Each row names the revision it ran on, whose RTL of the unit is
the current one. The hit leaf with both banks of the parse configuration
(55,237 buffers from the repair) took 16,063 s, nearly all of it in its
repair, and the key leaf 18,283 s, about 8,400 s of it in its repair and the
rest in its two model sessions. The parse engine, which waits for both, was
still in its repair (74,974 input buffers) after 2 hours 10 minutes, so
``lgs_parse`` and ``lgs_top`` could not follow. The rows of the engine,
``lgs_parse`` and ``lgs_top`` are of 2e85880, and the release from the stage
flops of ``lgs_top`` to the units is therefore not timed.

Units
~~~~~

"Through" counts the combinational input-to-output arcs of the unit's boundary
model.

.. list-table::
   :header-rows: 1
   :widths: 28 10 6 9 9 9 9 7 9

   * - Unit
     - Cells
     - Macros
     - WC setup slack (ps)
     - BC hold slack (ps)
     - WC recovery slack (ps)
     - BC removal slack (ps)
     - Through
     - Revision
   * - ``lgs_port_in``
     - 11,243
     - 8
     - 266.8
     - 12.5
     - 1253.0
     - 63.4
     - 0
     - d4038a4
   * - ``lgs_ctrl_host``
     - 26,766
     - 0
     - 624.0
     - 17.1
     - 1179.2
     - 97.5
     - 0
     - d4038a4
   * - ``lgs_ctrl_engine``
     - 29,207
     - 0
     - 659.5
     - 17.0
     - 1214.5
     - 79.7
     - 0
     - fbbdd4e
   * - ``lgs_ctrl``
     - 55,973
     - 0
     - 667.3
     - 48.4
     - 1152.5
     - 92.7
     - 0
     - fbbdd4e
   * - ``lgs_deparse_cfg``
     - 21,469
     - 0
     - 810.2
     - 17.1
     - 1132.7
     - 117.3
     - 0
     - d4038a4
   * - ``lgs_deparse_emit``
     - 38,280
     - 0
     - 718.9
     - 18.7
     - unused
     - unused
     - 0
     - d4038a4
   * - ``lgs_deparse_build``
     - 11,986
     - 0
     - 277.5
     - 17.1
     - 1215.2
     - 80.1
     - 0
     - d4038a4
   * - ``lgs_deparse_ipv4``
     - 8,433
     - 0
     - 330.4
     - 9.4
     - 1255.9
     - 60.5
     - 0
     - d4038a4
   * - ``lgs_deparse_ipsum``
     - 24,642
     - 0
     - 740.3
     - 17.1
     - 1323.6
     - 45.3
     - 0
     - d4038a4
   * - ``lgs_deparse_l4``
     - 12,350
     - 0
     - 570.5
     - 17.1
     - 1256.6
     - 60.2
     - 0
     - d4038a4
   * - ``lgs_deparse_region``
     - 10,381
     - 0
     - 346.0
     - 17.1
     - 1251.0
     - 62.5
     - 0
     - d4038a4
   * - ``lgs_deparse_csum``
     - 14,900
     - 0
     - 490.9
     - 17.1
     - 1296.9
     - 59.2
     - 0
     - d4038a4
   * - ``lgs_deparse_gap``
     - 17,170
     - 0
     - 557.4
     - 17.1
     - 1291.6
     - 61.8
     - 0
     - d4038a4
   * - ``lgs_deparse_pack_low``
     - 45,655
     - 0
     - 783.8
     - 17.1
     - 1325.7
     - 44.5
     - 0
     - d4038a4
   * - ``lgs_deparse_pack_high``
     - 21,852
     - 0
     - 801.6
     - 17.1
     - 1325.7
     - 44.5
     - 0
     - d4038a4
   * - ``lgs_deparse_beat``
     - 19,007
     - 0
     - 566.5
     - 19.0
     - unused
     - unused
     - 0
     - d4038a4
   * - ``lgs_deparse_lane`` (38,050 of its own)
     - 57,057
     - 40
     - 204.1
     - 17.1
     - 1209.9
     - 80.5
     - 0
     - d4038a4
   * - ``lgs_deparse``
     - 492,989
     - 160
     - 202.0
     - 47.1
     - 1072.0
     - 74.4
     - 0
     - d4038a4
   * - ``lgs_parse_ctx_ctrl``
     - 1,001
     - 0
     - 915.8
     - 17.6
     - 1217.4
     - 78.9
     - 0
     - 8a04a37
   * - ``lgs_parse_ctx_window``
     - 3,447
     - 0
     - 1027.3
     - 19.4
     - unused
     - unused
     - 0
     - 8a04a37
   * - ``lgs_parse_ctx_phv``
     - 1,149
     - 0
     - 1116.9
     - 19.2
     - unused
     - unused
     - 0
     - 8a04a37
   * - ``lgs_parse_ctx`` (124 of its own)
     - 24,105
     - 0
     - 887.6
     - 47.7
     - 1192.5
     - 91.0
     - 0
     - 8a04a37
   * - ``lgs_parse_key`` (both banks)
     - 56,537
     - 0
     - 49.7
     - 17.1
     - 1209.3
     - 80.8
     - 0
     - 8a04a37
   * - ``lgs_parse_hit``
     - 101,715
     - 0
     - 650.6
     - 17.1
     - 1209.3
     - 80.2
     - 0
     - 8a04a37
   * - ``lgs_parse_step``
     - 6,924
     - 0
     - 182.8
     - 17.1
     - 1180.0
     - 97.2
     - 0
     - 8a04a37
   * - ``lgs_parse_window``
     - 33,455
     - 0
     - 885.6
     - 17.1
     - 1179.0
     - 97.5
     - 0
     - 8a04a37
   * - ``lgs_parse_run``
     - 18,410
     - 0
     - 631.7
     - 17.1
     - 1177.6
     - 95.8
     - 0
     - 8a04a37
   * - ``lgs_parse_finish_offer``
     - 315
     - 0
     - 764.2
     - 17.0
     - 1242.6
     - 63.5
     - 0
     - 8a04a37
   * - ``lgs_parse_finish_slice``
     - 632
     - 0
     - 994.5
     - 19.3
     - unused
     - unused
     - 0
     - 8a04a37
   * - ``lgs_parse_reorder_slice``
     - 1,584
     - 2
     - 947.7
     - 30.0
     - unused
     - unused
     - 0
     - 8a04a37
   * - ``lgs_parse_arbiter_meta``
     - 1,330
     - 0
     - 977.4
     - 17.1
     - 1209.3
     - 80.2
     - 0
     - d4038a4
   * - ``lgs_parse_arbiter_slice``
     - 882
     - 0
     - 993.7
     - 17.1
     - 1217.1
     - 77.5
     - 0
     - d4038a4
   * - ``lgs_parse_extract``
     - 35,476
     - 0
     - 67.3
     - 17.1
     - 1217.6
     - 78.9
     - 0
     - 8a04a37
   * - ``lgs_parse_place``
     - 42,995
     - 0
     - 566.5
     - 17.1
     - 1176.2
     - 98.4
     - 0
     - 8a04a37
   * - ``lgs_parse_finish`` (0 of its own)
     - 35,075
     - 0
     - 736.0
     - 48.0
     - 1217.7
     - 75.6
     - 0
     - 8a04a37
   * - ``lgs_parse_engine`` (eight contexts)
     - 458,873
     - 0
     - 192.9
     - 80.3
     - not run
     - not run
     - 0
     - 2e85880
   * - ``lgs_parse_store`` (shadow and two banks)
     - 53,837
     - 0
     - 805.6
     - 17.6
     - 1140.9
     - 115.4
     - 0
     - 8a04a37
   * - ``lgs_parse_policy`` (shadow and two banks)
     - 20,822
     - 0
     - 753.7
     - 17.1
     - 1177.1
     - 98.3
     - 0
     - 8a04a37
   * - ``lgs_parse_tcam`` (eight stores and the policy)
     - 451,520
     - 0
     - 728.8
     - 48.4
     - 1078.6
     - 128.6
     - 0
     - 8a04a37
   * - ``lgs_parse_dispatch``
     - 4,421
     - 0
     - 186.1
     - 17.1
     - 1217.6
     - 78.8
     - 0
     - 8a04a37
   * - ``lgs_parse_fetch``
     - 27,892
     - 0
     - 377.1
     - 28.1
     - 1216.0
     - 79.8
     - 2,052
     - 8a04a37
   * - ``lgs_parse_order``
     - 5,211
     - 0
     - 557.9
     - 17.1
     - 1206.4
     - 80.6
     - 0
     - 8a04a37
   * - ``lgs_parse_reorder`` (1 of its own)
     - 47,521
     - 60
     - 836.6
     - 60.6
     - unused
     - unused
     - 0
     - 8a04a37
   * - ``lgs_parse_arbiter`` (1 of its own)
     - 26,027
     - 0
     - 883.2
     - 48.4
     - 1119.1
     - 107.8
     - 0
     - d4038a4
   * - ``lgs_parse_region``
     - 10,231
     - 0
     - 383.9
     - 17.1
     - 1251.0
     - 62.5
     - 0
     - d4038a4
   * - ``lgs_parse_csum_sent``
     - 13,079
     - 0
     - 632.4
     - 17.1
     - 1177.1
     - 98.5
     - 0
     - d4038a4
   * - ``lgs_parse_csum_meta``
     - 1,623
     - 0
     - 921.7
     - 17.1
     - 1216.0
     - 79.2
     - 0
     - d4038a4
   * - ``lgs_parse_csum_slice``
     - 2,561
     - 0
     - 1151.8
     - 28.1
     - 1177.6
     - 95.8
     - 0
     - d4038a4
   * - ``lgs_parse_csum`` (2 of its own)
     - 92,330
     - 0
     - 539.5
     - 48.4
     - 1115.3
     - 93.5
     - 0
     - d4038a4
   * - ``lgs_parse``
     - 4,257,336
     - 240
     - 218.4
     - 38.5
     - not run
     - not run
     - 0
     - 2e85880
   * - ``lgs_xbar_slice``
     - 28,104
     - 0
     - 467.3
     - 18.7
     - 1215.9
     - 78.1
     - 0
     - d4038a4
   * - ``lgs_xbar_crc``
     - 7,171
     - 0
     - 868.3
     - 18.7
     - unused
     - unused
     - 0
     - d4038a4
   * - ``lgs_xbar_hash`` (4,594 of its own)
     - 243,768
     - 0
     - 400.8
     - 17.1
     - 1154.9
     - 98.6
     - 0
     - d4038a4
   * - ``lgs_exact`` (depth 1,024)
     - 135,866
     - 192
     - 294.6
     - 17.1
     - 1176.2
     - 98.3
     - 0
     - d4038a4
   * - ``lgs_tcam`` (128 entries)
     - 96,931
     - 0
     - 667.6
     - 17.1
     - 1140.7
     - 115.5
     - 0
     - d4038a4
   * - ``lgs_action_group`` (four slots)
     - 36,869
     - 0
     - 678.4
     - 18.7
     - 1291.6
     - 61.6
     - 0
     - d4038a4
   * - ``lgs_action_copy``
     - 45,446
     - 76
     - 149.0
     - 17.1
     - 1254.3
     - 78.4
     - 0
     - d4038a4
   * - ``lgs_action_mem`` (36,365 of its own)
     - 172,703
     - 228
     - 304.4
     - 17.1
     - 1133.6
     - 116.2
     - 0
     - d4038a4
   * - ``lgs_action`` (162,338 of its own)
     - 629,993
     - 228
     - 217.7
     - 17.1
     - 1074.3
     - 97.2
     - 0
     - d4038a4
   * - ``lgs_salu`` (depth 4,096)
     - 32,819
     - 64
     - 451.7
     - 17.1
     - 1179.0
     - 97.8
     - 0
     - d4038a4
   * - ``lgs_cntmtr``
     - 41,721
     - 44
     - 189.4
     - 15.6
     - 1179.0
     - 97.8
     - 0
     - d4038a4
   * - ``lgs_stage_out_slice``
     - 5,937
     - 0
     - 844.8
     - 18.7
     - unused
     - unused
     - 0
     - d4038a4
   * - ``lgs_stage_out`` (768 of its own)
     - 24,516
     - 0
     - 811.7
     - 17.1
     - 1217.6
     - 78.3
     - 0
     - d4038a4
   * - ``lgs_stage`` (12,672 of its own)
     - 1,251,105
     - 670
     - 371.0
     - 17.1
     - 1043.4
     - 101.1
     - 0
     - d4038a4
   * - ``lgs_top`` (eight stages)
     - 14,851,333
     - 5,792
     - 335.5
     - 33.1
     - not run
     - not run
     - 0
     - 2e85880

``lgs_top`` and every parent time their children through boundary models,
which do not hold the paths inside them, and every leaf meets the clock on its
own. On 2e85880 the worst path of ``lgs_parse`` ran from an engine's context
flags (``active_o``) to the dispatch leaf's ``ctx_active_i``, whose boundary
model asks 1,124.4 ps of setup because ``copy_o`` of the dispatch leaf was an OR
over the 64 flags with no register. The two banks of the parse configuration
have since removed that output. The flags leave the engine 324.2 ps after the
clock at WC, against 247.2 ps on 20e3bc9 (+295.4 ps), because they now come
from the context's control leaf through one more boundary.

The fetch leaf passes the port buffers' read data (``fetch_rdata_i``,
``fetch_rvalid_i``) to the context window writes (``win_wr_o``) through logic
alone. It is the only unregistered leaf output in the parser (the Through
column), and it does not reach an output of ``lgs_parse``, whose boundary model
has no through arc.

The parser holds 4,257,336 cells and 240 macros (four reorder stores of 60),
150 cells of them its own. Before the reorder store it held 4,246,061 cells, no
macros and 623,271 cells of its own, and it missed the clock by 181.9 ps in the
output arbiter's search over the 64 contexts. Every leaf of the parser's own
logic is below 40,000 cells.

The slices cost cells that a single leaf saves, because logic that synthesis
shared or removed across the single leaf stays inside each slice's black box
(in the context, for example, the flops of 12 PHV bytes that the result
overrides). The figures with a single leaf are given below.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Cells with slices
     - Cells with a single leaf
   * - ``lgs_parse_finish``
     - 35,075
     - 31,104
   * - ``lgs_parse_reorder``
     - 47,521
     - 38,433
   * - ``lgs_parse_arbiter``
     - 26,027
     - 21,797
   * - ``lgs_parse_ctx``
     - 24,105
     - 23,327
   * - ``lgs_stage_out``
     - 24,516
     - 22,750
   * - parse engine
     - 458,873
     - 448,678
   * - ``lgs_parse``
     - 4,257,336
     - 4,135,194
   * - ``lgs_top``
     - 14,851,333
     - 14,715,063

The hold figures of a parent are taken against fast-corner boundary models of
its children. On ``lgs_xbar_hash`` the worst hold through the slice outputs is
+38.6 ps with these models, against +83.2 ps with the models of a two-corner
session, whose clock-to-output delays were close to the slow corner's.

The timing of a leaf with tens of thousands of input bits is slow, because the
repair times the input ports again on every pass and the model writer searches
the cone of every input bit. ``lgs_parse_key`` took 3,938 s of timing,
``lgs_parse_engine`` 2,964 s (2,478 s before its context and finish units were
cut), ``lgs_parse_finish`` (before it was cut) 2,177 s, ``lgs_parse_reorder``
(before it was cut) 1,796 s and ``lgs_parse_hit`` 1,790 s. Each boundary model
is written in a session of its own corner from the repaired netlist, and
``MODEL_JOBS=2`` runs the two side by side.

Size
~~~~

The own logic of the parents is in no leaf of ``make pnr``, so the layouts do
not yet cover the whole block. ``lgs_action`` holds 162,338 cells of its own,
``lgs_deparse_lane`` 38,050 beside its RAMs, ``lgs_action_mem`` 36,365,
``lgs_stage`` 12,672, ``lgs_xbar_hash`` 4,594, ``lgs_parse_engine`` 2,082,
``lgs_stage_out`` 768 (its metadata register) and ``lgs_parse_ctx`` 124.

Seven leaves are above the 40,000 cells of a layout leaf:
``lgs_parse_key`` (56,537), ``lgs_parse_store`` (53,837),
``lgs_deparse_pack_low`` (45,655), ``lgs_action_copy`` (45,446),
``lgs_parse_hit`` (101,715 with both banks of the parse configuration),
``lgs_parse_place`` (42,995) and ``lgs_cntmtr`` (41,721). The parser's engine
leaves are cut only at the three registers of the step, as the architecture
requires, and the counter and meter is laid out at full size because its sizes
are fixed.

The parser's checksum unit ``lgs_parse_csum`` is cut into leaves beside its
two regions, because the copy of the deparser's header id banks and the
per-byte select of the sent bytes alone take about 74,000 cells. Each of four
``lgs_parse_csum_sent`` leaves holds the header id copy (a shadow and two
banks) of 64 image bytes and registers the sent bytes among them (13,079
cells, 464 pins). ``lgs_parse_csum_meta`` holds the slot's metadata and parse
error event for the two cycles of the region sums and registers the region
requests (1,623 cells, 958 pins). Each of seven ``lgs_parse_csum_slice``
leaves holds 512 bits of the PHV for the same two cycles (2,561 cells, 1,026
pins). The unit totals 92,330 cells, two of them its own (the tie cells of the
slice numbers). The sent-byte register is reset, so that the only output of
its leaf is known after reset as the reset check requires, and the regions
ignore it while idle.

The second bank of the parse configuration, which lets a commit run without
pausing admission (design review DR17 and DR22), costs cells and pins. Each of
the eight ``lgs_parse_store`` leaves holds a shadow and two banks of its 16
entries and drives both banks (53,837 cells against 34,685 with one active
copy, and 9,088 output bits), and ``lgs_parse_policy`` grows from 11,580 to
20,822 cells. Every ``lgs_parse_key`` and ``lgs_parse_hit`` leaf takes the entries
of both banks, 20,736 and 51,968 bits of them. The key leaf selects the bank
before the compare, and synthesis merges that select into the compare gates
behind the lookahead. It grows from 47,447 to 56,537 cells, and its WC setup
slack falls from +108.3 to +49.7 ps (BC hold +17.1 ps with the current
constraint). The hit leaf takes 101,715 cells with the second bank, 55,237 of
them buffers, at +650.6 ps WC setup.

The area goals of the architecture were missed after two attempts. The best
figures came from an earlier RTL: ``lgs_action`` 630,173 cells against 500,000,
the parse engine 219,963 against 120,000 and ``lgs_stage`` 1,225,993 against
1,100,000. On the current RTL the parse engine is 458,873 cells (eight
contexts per engine, the finish unit and the slices of both), ``lgs_action``
629,993 and ``lgs_stage`` 1,251,105.

Reset tree and its timing
-------------------------

The raw ``rst_ni`` of ``lgs_top`` goes to the two-flop synchronizer
``u_rst_sync`` and to one reset stage flop per unit instance
(``lgs_rst_stage``, one for each input port, the parser, each stage, the
deparser and the control unit). A stage flop is cleared by ``rst_ni`` and
released by the synchronizer output, so the reset net of each unit starts at a
flop of its own. Every unit leaves reset on the third rising edge of ``clk_i``
after ``rst_ni`` rises.

Below ``lgs_top`` every unit takes ``rst_ni`` as a flop-driven input with the
input delays of data, and ``make synth`` times its release at both corners with
recovery and removal checks on every clear pin. A boundary model keeps these
checks as setup and hold arcs of ``rst_ni`` against ``clk_i``, so each parent
times the release through its children, and ``lgs_top`` times it from the stage
flops to the ``rst_ni`` pin of every unit. The only exception is the raw
``rst_ni`` of ``lgs_top``. Its paths to the clear pins of the synchronizer and
the stage flops are false paths, because at its release the stage flops and
the second synchronizer flop hold zero and the first synchronizer flop
resolves in the second. ``make synth`` fails if the raw ``rst_ni`` reaches any
other pin, if a unit whose ``rst_ni`` has loads has no timed reset path, or if
its boundary model lacks either arc. The summary line of each unit gives the
worst recovery slack at WC and BC and the worst removal slack at BC and WC, or
``reset unused``, and ``reset.rpt`` holds the worst path of each check.

A child whose boundary model has no reset arc clears no flop, so its
``rst_ni`` pin is not counted as a load of the parent (``lgs_parse_reorder``,
whose slices hold only RAM macros and unreset flops, reports its reset as
unused).

These reset checks ran on every unit except the parse engine, ``lgs_parse`` and
``lgs_top`` (see Revisions), with positive slack everywhere: recovery at least
+1,043.4 ps (WC, ``lgs_stage``) and removal at least +44.5 ps (BC,
``lgs_deparse_pack_low`` and ``_pack_high``). The release through the engine
and the parser, and from the stage flops of ``lgs_top`` to the ``rst_ni`` pin
of every unit is therefore not yet timed.

Layout
------

``make pnr`` runs the stock flow on the leaves of ``LEAVES`` in
``syn/Makefile``, from ``syn/config.mk`` with ``LAYOUT=1`` and
``syn/constraint.sdc``. The arrays whose size is a parameter are laid out at
the bottom of their range (``lgs_salu`` at depth 256, ``lgs_tcam`` at 16
entries, ``lgs_exact`` at depth 256), and the others at full size.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Unit
     - Leaves
   * - ``lgs_port_in``
     - itself
   * - ``lgs_parse``
     - per engine ``lgs_parse_key``, ``lgs_parse_hit``, ``lgs_parse_step``,
       ``lgs_parse_window``, ``lgs_parse_extract``, ``lgs_parse_run``,
       ``lgs_parse_place``, the finish register's ``lgs_parse_finish_offer``
       and 55 ``_finish_slice``, and per context ``lgs_parse_ctx_ctrl``, two
       ``_ctx_window`` and 14 ``_ctx_phv``; ``lgs_parse_store`` (16 entries
       each, eight of them) and ``lgs_parse_policy``; ``lgs_parse_dispatch``,
       ``_fetch``, ``_order``, per port 30 ``_reorder_slice``, the output
       arbiter's ``_arbiter_meta`` and 28 ``_arbiter_slice``, the checksum
       unit's four ``_csum_sent``, ``_csum_meta``, seven ``_csum_slice`` and
       two ``_region``
   * - ``lgs_stage``
     - ``lgs_xbar_slice``, ``lgs_xbar_crc``, ``lgs_exact`` (depth 256),
       ``lgs_tcam`` (16 entries), ``lgs_action_group`` (four operation slots
       that share the PHV input), ``lgs_action_copy``, ``lgs_salu`` (depth
       256), ``lgs_cntmtr`` (full size), four ``lgs_stage_out_slice``
   * - ``lgs_deparse``
     - ``lgs_deparse_cfg``, ``_emit``, ``_build``, ``_ipv4``, ``_ipsum``,
       ``_l4``, ``_region``, ``_csum`` (twice), ``_gap``, ``_pack_low``,
       ``_pack_high``, ``_beat``, ``_lane``
   * - ``lgs_ctrl``
     - ``lgs_ctrl_host``, ``lgs_ctrl_engine``

Constraints and set-up
~~~~~~~~~~~~~~~~~~~~~~

The clock is 1,667 ps. Every data port has input and output delays of 333 ps
maximum, and minimum delays of 50 ps on inputs and -50 ps on outputs, taken
from the clock pin of one of the leaf's own flops. Both minima come from one
figure, so that an output holds for the 50 ps after the clock that the
receiving leaf assumes of its input, and hold between leaves closes without a
run across their boundary. In the parent the flop at the other end of a port
sits at the same clock insertion delay as the leaf's flops. Taken from the
ideal edge, the propagated clock after clock tree synthesis (about 425 ps WC
and 290 ps BC in ``lgs_port_in``) turned every input path into a hold
violation. There are no timing exceptions.

Leaves are placed at 40% utilization except where the pins need a longer die
perimeter than 40% leaves them. Pins go on M4 and M5, and on the leaves with
the most pins also on M6 and M7 (``lgs_xbar_slice``, ``lgs_parse_ctx_window``,
``_ctx_phv``, ``lgs_parse_fetch``, ``lgs_parse_place``,
``lgs_parse_finish_slice``, ``_reorder_slice``, ``_arbiter_meta``,
``_arbiter_slice``, ``_csum_meta``, ``_csum_slice``, ``lgs_deparse_build``,
``_csum``, ``_ipsum``, ``_ipv4``, ``_pack_low``, ``_pack_high``, ``_beat`` and
``lgs_stage_out_slice``), which holds 1.75 times as many pins on the same
perimeter. The utilization is lowered to 30% for ``lgs_deparse_pack_low`` and
``_pack_high``, 25% for ``lgs_xbar_slice`` and 16% for ``lgs_deparse_build``,
each from the perimeter that pin placement asked for at 40%. It is raised to
60% for ``lgs_port_in``, which is mostly RAM macros.

Detailed placement of ``lgs_cntmtr`` searches up to 200 um for a legal site,
because three tie cells of RAM macro inputs were left under the macros' halo
beyond the default distance of about 27 um. The hold repair of ``lgs_port_in``
takes a 15 ps margin and may insert buffers up to 40% of the instances
(``syn/hold_repair.tcl``), because the clock pins of its RAMs are reached about
100 ps after its flops at BC against a RAM hold time of 50 ps. With no margin
the routed result missed hold by 7.1 ps. The hold repair of
``lgs_deparse_ipv4`` takes a 5 ps margin, because its routed result missed
hold by 0.1 ps at an output whose flop is clocked 1.2 ps before the flop that
the port delays are taken from.

The detailed router keeps every worker of one checkerboard colour in memory
until the colour ends, so its memory grows with the die area. ``lgs_port_in``,
mostly RAM macros, held 10.2 GB at 40% and 8.85 GB at 60%.
``syn/layout_report.py`` reads the flow's reports into a table and fails on a
missing report or an unparsed line.

Results
~~~~~~~

Thirty-two leaves were run with the current minimum delays, each on the
revision named in its row, whose RTL of the leaf is the current one.
Thirty-one of them met every target, among them every leaf whose RTL
changed since its earlier layout, except the key, hit and store leaves, which
have not been laid out. Their worst hold path is an output, at +0.0 to +19.0
ps (``lgs_parse_fetch`` at +0.0 ps, met with no margin), and every one of
their netlists passed the reset check. ``lgs_parse_place`` was stopped at the
start of detailed routing for memory.

Four leaves met every target only under the earlier output minimum of 0 ps
(``lgs_deparse_cfg``, ``_emit``, ``_pack_high`` and ``_beat``), so their hold at the outputs is not checked
against the current constraint. ``lgs_parse_key`` and ``_hit`` (about 18,000
to 28,000 port bits each) and ``lgs_parse_window`` (18,438 port bits, about
1,020 um of perimeter with pins on M4 to M7) are set by their pins and need a
cut into slices, and ``lgs_parse_store`` (53,837 cells),
``lgs_deparse_pack_low`` and ``lgs_action_copy`` have not been laid out.
``lgs_parse_extract`` missed setup in its one attempt, ``lgs_exact`` and
``lgs_salu`` were killed for memory in theirs, and ``lgs_xbar_slice``,
``lgs_action_group`` and ``lgs_cntmtr`` missed after two attempts. ``make
pnr`` has therefore not passed on the current RTL, and release 1.0 is not
declared.

In those earlier runs ``lgs_xbar_crc``, ``lgs_tcam``, ``lgs_deparse_region`` and
``lgs_deparse_ipv4`` were laid out on revision 51674c0, whose RTL of these
leaves is unchanged (they do not take the commit record, whose new bit is the
only change to the files they compile). Each leaf whose row names a revision
ran on that revision, and the others on 7650433, whose RTL of those leaves is
the current one. The parser and stage packages have since gained the
constants and types of the new slices, which the earlier leaves do not use.
The leaves cut into slices (the context's control, window and PHV leaves, the
finish unit's offer and result slices, the reorder store slice, the output
arbiter's metadata and slices, the stage output slice) ran on the current RTL,
and ``lgs_parse_fetch`` on 20e3bc9, whose fetch leaf is the current one.

Figures are from ``syn/layout_report.py`` and the reset check from
``dv/gl/reset_check.py``. Detailed routing of ``lgs_deparse_l4`` converged in
five passes, from 5,574 violations after the first. The first run of ``lgs_deparse_cfg`` was killed by
the kernel's out-of-memory killer in detailed routing (8.1 GB) while other
runs shared the machine. Its second run went on from global routing, so its
time counts from there, as does the stage output slice's.

.. list-table::
   :header-rows: 1
   :widths: 15 17 7 7 7 10 7 5 10 15

   * - Leaf
     - Parameters
     - Cells
     - Area (um2)
     - Utilization
     - WC setup worst / total (ps)
     - BC hold worst (ps)
     - DRC
     - Routed
     - Reached
   * - ``lgs_deparse_csum``
     - full size, pins on M4 to M7, d4038a4, minimum delays +50 / -50 ps
     - 20,087
     - 3,707
     - 0.46
     - +243.1 / 0
     - +1.4
     - 0
     - 20,826 of 20,826
     - met, 3,953 s and 7.95 GB; reset check passed
   * - ``lgs_ctrl_host``
     - full size, d4038a4, minimum delays +50 / -50 ps
     - 29,504
     - 3,878
     - 0.43
     - +527.6 / 0
     - +1.1
     - 0
     - 28,571 of 28,571
     - met, 3,336 s and 8.89 GB; reset check passed
   * - ``lgs_deparse_gap``
     - full size, d4038a4, minimum delays +50 / -50 ps
     - 20,633
     - 3,914
     - 0.44
     - +630.9 / 0
     - +3.3
     - 0
     - 19,378 of 19,378
     - met, 2,404 s and 7.74 GB; reset check passed
   * - ``lgs_deparse_ipsum``
     - full size, pins on M4 to M7, d4038a4, minimum delays +50 / -50 ps
     - 28,095
     - 4,915
     - 0.44
     - +354.1 / 0
     - +0.8
     - 0
     - 28,581 of 28,581
     - met, 5,818 s and 10.91 GB; reset check passed
   * - ``lgs_deparse_build``
     - full size, 16% utilization, pins on M4 to M7, d4038a4, minimum delays +50 / -50 ps
     - 19,018
     - 2,590
     - 0.20
     - +23.1 / 0
     - +5.5
     - 0
     - 19,668 of 19,668
     - met, 2,162 s and 9.39 GB from detailed routing (the run until then, stopped at the start of detailed routing to leave memory to a CI run, took 1,560 s); reset check passed
   * - ``lgs_port_in``
     - full size, 60% utilization, 8a04a37, minimum delays +50 / -50 ps
     - 24,976
     - 14,882
     - 0.64
     - +211.8 / 0
     - +19.0
     - 0
     - 24,725 of 24,725
     - met, 8,603 s and 9.89 GB; reset check passed
   * - ``lgs_parse_policy``
     - full size, 8a04a37, minimum delays +50 / -50 ps
     - 22,195
     - 2,530
     - 0.41
     - +381.0 / 0
     - +4.9
     - 0
     - 21,248 of 21,248
     - met, 7,686 s and 6.90 GB; reset check passed
   * - ``lgs_parse_reorder_slice``
     - full size, pins on M4 to M7, d4038a4, minimum delays +50 / -50 ps
     - 3,135
     - 978
     - 0.45
     - +620.0 / 0
     - +13.0
     - 0
     - 3,913 of 3,913
     - met, 901 s and 4.51 GB; reset check passed (``rdata_o`` run in ``lgs_parse`` against the RTL)
   * - ``lgs_parse_csum_sent``
     - full size, d4038a4, minimum delays +50 / -50 ps
     - 14,361
     - 1,735
     - 0.42
     - +332.0 / 0
     - +6.1
     - 0
     - 13,978 of 13,978
     - met, 3,252 s and 4.92 GB; reset check passed
   * - ``lgs_parse_csum_meta``
     - full size, pins on M4 to M7, d4038a4, minimum delays +50 / -50 ps
     - 2,949
     - 350
     - 0.52
     - +740.0 / 0
     - +3.4
     - 0
     - 3,155 of 3,155
     - met, 785 s and 1.67 GB; reset check passed
   * - ``lgs_parse_csum_slice``
     - full size, pins on M4 to M7, d4038a4, minimum delays +50 / -50 ps
     - 4,571
     - 588
     - 0.50
     - +888.9 / 0
     - +3.4
     - 0
     - 4,731 of 4,731
     - met, 959 s and 1.93 GB; reset check passed
   * - ``lgs_ctrl_engine``
     - full size, fbbdd4e, minimum delays +50 / -50 ps
     - 31,292
     - 4,247
     - 0.42
     - +442.5 / 0
     - +1.5
     - 0
     - 29,924 of 29,924
     - met, 4,782 s and 9.59 GB; reset check passed
   * - ``lgs_parse_ctx_phv``
     - full size, pins on M4 to M7, a616420, minimum delays +50 / -50 ps
     - 1,812
     - 238
     - 0.48
     - +787.0 / 0
     - +8.4
     - 0
     - 1,926 of 1,926
     - met, 364 s and 1.39 GB; reset check passed (256 bits of ``phv_o``
       against the RTL)
   * - ``lgs_parse_ctx_window``
     - full size, pins on M4 to M7, a616420, minimum delays +50 / -50 ps
     - 4,889
     - 700
     - 0.48
     - +584.3 / 0
     - +8.9
     - 0
     - 4,745 of 4,745
     - met, 2,619 s and 3.18 GB; reset check passed (1,024 bits of
       ``window_o``)
   * - ``lgs_parse_run``
     - full size, a616420, minimum delays +50 / -50 ps
     - 21,664
     - 2,309
     - 0.44
     - +138.3 / 0
     - +4.7
     - 0
     - 22,872 of 22,872
     - met, 8,083 s and 6.72 GB, eight router passes (9,563 violations after
       the first); reset check passed
   * - ``lgs_xbar_crc``
     - full size, a616420, minimum delays +50 / -50 ps
     - 8,193
     - 1,132
     - 0.42
     - +819.5 / 0
     - +7.0
     - 0
     - 8,209 of 8,209
     - met, 3,263 s and 3.12 GB; reset check passed
   * - ``lgs_tcam``
     - 16 entries, a616420, minimum delays +50 / -50 ps
     - 15,459
     - 2,210
     - 0.44
     - +433.2 / 0
     - +2.2
     - 0
     - 14,775 of 14,775
     - met, 1,772 s and 5.63 GB from global routing (the first run stopped for
       memory in detailed routing); reset check passed
   * - ``lgs_parse_place``
     - full size, pins on M4 to M7, a616420, minimum delays +50 / -50 ps
     - 
     - 5,866
     - 0.45
     - 
     - 
     - 
     - 
     - stopped at the start of detailed routing for memory (52,885 cells after
       global routing, +177.4 ps setup and +2.1 ps hold estimated there)
   * - ``lgs_parse_dispatch``
     - full size, 3071de8, minimum delays +50 / -50 ps
     - 5,686
     - 640
     - 0.46
     - +126.4 / 0
     - +7.1
     - 0
     - 5,891 of 5,891
     - met, 805 s and 2.26 GB; reset check passed
   * - ``lgs_parse_step``
     - full size, 3071de8, minimum delays +50 / -50 ps
     - 9,207
     - 1,029
     - 0.47
     - +50.2 / 0
     - +1.0
     - 0
     - 9,342 of 9,342
     - met, 1,376 s and 3.14 GB; reset check passed
   * - ``lgs_parse_region``
     - full size, 3071de8, minimum delays +50 / -50 ps
     - 13,049
     - 1,529
     - 0.46
     - +102.0 / 0
     - +5.0
     - 0
     - 14,730 of 14,730
     - met, 1,599 s and 4.21 GB; reset check passed
   * - ``lgs_deparse_region``
     - full size, 3071de8, minimum delays +50 / -50 ps
     - 13,152
     - 1,515
     - 0.46
     - +125.8 / 0
     - +2.6
     - 0
     - 14,822 of 14,822
     - met, 1,599 s and 4.17 GB; reset check passed
   * - ``lgs_deparse_l4``
     - full size, 3071de8, minimum delays +50 / -50 ps
     - 14,244
     - 1,521
     - 0.44
     - +364.0 / 0
     - +10.0
     - 0
     - 15,647 of 15,647
     - met, 3,406 s and 4.62 GB; reset check passed
   * - ``lgs_deparse_ipv4``
     - full size, pins on M4 to M7, hold margin 5 ps, 3071de8, minimum delays +50 / -50 ps
     - 11,814
     - 1,346
     - 0.48
     - +88.9 / 0
     - +6.7
     - 0
     - 14,048 of 14,048
     - met, 2,216 s and 3.90 GB; reset check passed. The first run, with no hold margin, missed hold by 0.1 ps at ``patch_o[6]``, whose flop is clocked 1.2 ps before the flop that the port delays are taken from (+82.5 ps WC, 2,974 s and 7.11 GB); at 25% utilization with pins on M4 and M5 pin placement had failed (2,943 pins against 2,804 positions)
   * - ``lgs_parse_finish_offer``
     - full size, 3071de8, minimum delays +50 / -50 ps
     - 532
     - 58
     - 0.49
     - +624.8 / 0
     - +7.8
     - 0
     - 541 of 541
     - met, 256 s and 1.17 GB; reset check passed
   * - ``lgs_parse_ctx_ctrl``
     - full size, 3071de8, minimum delays +50 / -50 ps
     - 1,724
     - 199
     - 0.52
     - +905.6 / 0
     - +6.2
     - 0
     - 1,737 of 1,737
     - met, 373 s and 1.34 GB; reset check passed
   * - ``lgs_parse_finish_slice``
     - full size, pins on M4 to M7, 3071de8, minimum delays +50 / -50 ps
     - 1,319
     - 134
     - 0.62
     - +851.9 / 0
     - +9.2
     - 0
     - 1,765 of 1,765
     - met, 401 s and 1.28 GB; reset check passed (69 bits against the RTL)
   * - ``lgs_parse_arbiter_meta``
     - full size, pins on M4 to M7, 3071de8, minimum delays +50 / -50 ps
     - 2,779
     - 288
     - 0.60
     - +675.4 / 0
     - +3.9
     - 0
     - 3,489 of 3,489
     - met, 667 s and 3.66 GB; reset check passed
   * - ``lgs_parse_arbiter_slice``
     - full size, pins on M4 to M7, 3071de8, minimum delays +50 / -50 ps
     - 1,852
     - 183
     - 0.62
     - +628.6 / 0
     - +3.6
     - 0
     - 2,357 of 2,357
     - met, 639 s and 3.29 GB; reset check passed
   * - ``lgs_parse_order``
     - full size, 2e4d14e, minimum delays +50 / -50 ps
     - 6,499
     - 841
     - 0.45
     - +433.0 / 0
     - +6.5
     - 0
     - 6,422 of 6,422
     - met, 1,751 s and 2.75 GB; reset check passed
   * - ``lgs_parse_fetch``
     - full size, pins on M4 to M7, 7671161, minimum delays +50 / -50 ps
     - 26,284
     - 3,603
     - 0.40
     - +131.9 / 0
     - +0.0
     - 0
     - 26,921 of 26,921
     - met, 8,420 s and 8.73 GB beside other runs; reset check passed
   * - ``lgs_stage_out_slice``
     - full size, pins on M4 to M7, 3071de8, minimum delays +50 / -50 ps
     - 7,335
     - 916
     - 0.46
     - +530.7 / 0
     - +7.2
     - 0
     - 7,996 of 7,996
     - met, 1,593 s and 2.85 GB; reset check passed (896 bits against the RTL)
   * - ``lgs_xbar_crc``
     - full size
     - 8,193
     - 1,132
     - 0.42
     - +819.5 / 0
     - +57.0
     - 0
     - 8,209 of 8,209
     - met, 7,491 s and 3.25 GB
   * - ``lgs_tcam``
     - 16 entries
     - 15,459
     - 2,210
     - 0.44
     - +433.2 / 0
     - +32.5
     - 0
     - 14,775 of 14,775
     - met, 8,657 s and 5.5 GB
   * - ``lgs_deparse_region``
     - full size
     - 12,880
     - 1,493
     - 0.45
     - +119.5 / 0
     - +31.2
     - 0
     - 14,296 of 14,296
     - met, 1,039 s and 4.1 GB
   * - ``lgs_deparse_ipv4``
     - full size, 25% utilization
     - 11,163
     - 1,287
     - 0.30
     - +112.9 / 0
     - +30.8
     - 0
     - 13,000 of 13,000
     - met, 2,364 s and 4.9 GB
   * - ``lgs_deparse_l4``
     - full size
     - 14,271
     - 1,515
     - 0.44
     - +344.9 / 0
     - +30.8
     - 0
     - 15,678 of 15,678
     - met, 6,867 s and 4.7 GB
   * - ``lgs_parse_step``
     - full size, 0262aa9
     - 9,074
     - 1,015
     - 0.47
     - +40.6 / 0
     - +36.3
     - 0
     - 9,187 of 9,187
     - met, 921 s and 3.10 GB with two router threads (7,508 cells and +65.2 ps
       on 7650433, before the step-slot rule)
   * - ``lgs_parse_run``
     - full size
     - 21,664
     - 2,309
     - 0.44
     - +138.3 / 0
     - +20.6
     - 0
     - 22,872 of 22,872
     - met, 6,577 s and 6.7 GB
   * - ``lgs_deparse_cfg``
     - full size
     - 30,256
     - 3,759
     - 0.48
     - +348.1 / 0
     - +36.6
     - 0
     - 29,000 of 29,000
     - met, 1,797 s and 8.93 GB from global routing
   * - ``lgs_deparse_beat``
     - full size, pins on M4 to M7, 3733b03
     - 22,853
     - 2,218
     - 0.46
     - +146.9 / 0
     - +50.0
     - 0
     - 26,471 of 26,471
     - met, 4,669 s and 6.91 GB with two router threads, the same figures as
       the earlier run (3,296 s, 8.32 GB); this netlist was not kept, and the
       reset check passed on the synthesized netlist (see below)
   * - ``lgs_xbar_slice``
     - full size, 25% utilization, pins on M4 to M7, 3733b03
     - 
     - 
     - 
     - 
     - 
     - 
     - 
     - stopped in global routing in the second attempt: the congestion reports
       after 5, 10 and 15 extra iterations each listed 20,000 congested cells
       (the report's limit) with a total overflow of 199,226, 207,706 and
       189,917, so the overflow did not fall; the first attempt, at 40%, left
       overflow after 29 extra iterations
   * - ``lgs_parse_ctx``
     - full size, 40% utilization, pins on M4 and M5
     - 
     - 
     - 
     - 
     - 
     - 
     - 
     - stopped in pin placement: 10,550 pins against 3,992 positions; the leaf
       has since been cut into a control leaf, two window slices and 14 PHV
       slices
   * - ``lgs_action_slot``
     - full size, 30% utilization, pins on M4 to M7
     - 
     - 
     - 
     - 
     - 
     - 
     - 
     - killed by the kernel's out-of-memory killer in detailed routing at 15.98
       GB after 1:53 h, with 21 violations left after seven passes (14,504
       after the first); the slots have since been grouped four to a leaf
   * - ``lgs_salu``
     - depth 256, 51674c0
     - 
     - 
     - 
     - 
     - 
     - 
     - 
     - killed by the kernel's out-of-memory killer in the second pass of
       detailed routing at 9.4 GB (9,419 violations after the first pass)
   * - ``lgs_stage_out``
     - full size, 22% utilization, pins on M4 to M7
     - 
     - 
     - 
     - 
     - 
     - 
     - 
     - stopped in the second pass of detailed routing at 12.5 GB, with 20,449
       violations after the first, to leave memory to another layout; the
       register has since been cut into four slices
   * - ``lgs_deparse_emit``
     - full size, 8d7bd49
     - 39,565
     - 4,208
     - 0.41
     - +248.4 / 0
     - +44.2
     - 0
     - 41,170 of 41,170
     - met, 6,827 s and 11.7 GB with two router threads
   * - ``lgs_parse_order``
     - full size, 4ab15fe
     - 6,064
     - 785
     - 0.45
     - +423.8 / 0
     - +35.9
     - 0
     - 5,986 of 5,986
     - met, 1,005 s and 3.67 GB
   * - ``lgs_parse_fetch``
     - full size, pins on M4 to M7, 20e3bc9
     - 26,284
     - 3,603
     - 0.40
     - +131.9 / 0
     - +24.2
     - 0
     - 26,921 of 26,921
     - met, 6,098 s and 8.58 GB with two router threads (the first attempt,
       with pins on M4 and M5, stopped in pin placement with 4,246 pins against
       4,004 positions)
   * - ``lgs_action_group``
     - full size, 40% utilization, pins on M4 to M7, 04e2331
     - 
     - 4,442
     - 0.40
     - 
     - 
     - 
     - 
     - stopped in the first pass of detailed routing at 12.7 GB, with 51,705
       violations at 90% of the pass, to keep the machine out of memory
   * - ``lgs_deparse_pack_high``
     - full size, 30% utilization, pins on M4 to M7, 3733b03
     - 27,114
     - 2,990
     - 0.35
     - +624.5 / 0
     - +32.1
     - 0
     - 29,126 of 29,126
     - met, 7,816 s and 8.46 GB with two router threads
   * - ``lgs_exact``
     - depth 256, 40% utilization, 3733b03
     - 
     - 
     - 
     - 
     - 
     - 
     - 
     - killed by the kernel's out-of-memory killer in the first pass of
       detailed routing at 17.1 GB, 21 minutes into the pass and 4,895 s into
       the run, beside another layout and the CI checks
   * - ``lgs_parse_dispatch``
     - full size, 0262aa9
     - 6,021
     - 694
     - 0.46
     - +201.2 / 0
     - +28.5
     - 0
     - 6,185 of 6,185
     - met, 522 s and 2.36 GB with two router threads
   * - ``lgs_parse_region``
     - full size, 0262aa9
     - 12,804
     - 1,498
     - 0.45
     - +196.2 / 0
     - +31.5
     - 0
     - 14,221 of 14,221
     - met, 950 s and 4.06 GB with two router threads
   * - ``lgs_parse_ctx_ctrl``
     - full size, 6e3e1ea
     - 1,724
     - 199
     - 0.52
     - +905.6 / 0
     - +37.3
     - 0
     - 1,737 of 1,737
     - met, 298 s and 1.17 GB with one router thread
   * - ``lgs_parse_ctx_window``
     - full size, pins on M4 to M7, 6e3e1ea
     - 4,889
     - 700
     - 0.48
     - +584.3 / 0
     - +51.5
     - 0
     - 4,745 of 4,745
     - met, 2,018 s and 2.92 GB with one router thread (1,284 pins against
       2,824 positions)
   * - ``lgs_parse_ctx_phv``
     - full size, pins on M4 to M7, 6e3e1ea
     - 1,812
     - 238
     - 0.48
     - +787.0 / 0
     - +50.6
     - 0
     - 1,926 of 1,926
     - met, 308 s and 1.18 GB with one router thread
   * - ``lgs_parse_finish_offer``
     - full size, 2e85880
     - 532
     - 58
     - 0.49
     - +624.8 / 0
     - +31.1
     - 0
     - 541 of 541
     - met, 183 s and 0.97 GB with one router thread
   * - ``lgs_parse_finish_slice``
     - full size, pins on M4 to M7, 2e85880
     - 1,319
     - 134
     - 0.62
     - +851.9 / 0
     - +59.2
     - 0
     - 1,765 of 1,765
     - met, 274 s and 0.99 GB with one router thread
   * - ``lgs_parse_arbiter_meta``
     - full size, pins on M4 to M7, 2e85880
     - 2,779
     - 288
     - 0.60
     - +675.4 / 0
     - +49.6
     - 0
     - 3,489 of 3,489
     - met, 646 s and 3.47 GB with one router thread
   * - ``lgs_parse_arbiter_slice``
     - full size, pins on M4 to M7, 2e85880
     - 1,852
     - 183
     - 0.62
     - +628.6 / 0
     - +53.2
     - 0
     - 2,357 of 2,357
     - met, 696 s and 3.15 GB with one router thread
   * - ``lgs_stage_out_slice``
     - full size, pins on M4 to M7, 7e3c4eb
     - 7,335
     - 916
     - 0.46
     - +530.7 / 0
     - +56.5
     - 0
     - 7,996 of 7,996
     - met, 2,037 s and 2.53 GB with one router thread from global routing,
       after the first run was stopped for memory at 70% of the first pass of
       detailed routing (2,021 pins against 3,296 positions)
   * - ``lgs_parse_extract``
     - full size, 20e3bc9
     - 36,945
     - 3,560
     - 0.41
     - -25.9 / -236.1
     - +22.0
     - 0
     - 38,001 of 38,001
     - missed setup at WC: the worst path runs from ``step_i`` (333 ps input
       delay) through the byte shifter to the ``apply_d`` register; the first
       run was stopped at 80% of the first pass of detailed routing (9,038
       violations, 8.6 GB) to leave memory to the unit tests and proofs, and
       the second went on from its global route with six router threads (1,396
       s, 11.8 GB, seven passes); the reset check passed
   * - ``lgs_cntmtr``
     - full size, 20e3bc9
     - 
     - 
     - 
     - 
     - 
     - 
     - 
     - detailed placement failed on three tie cells of RAM macro inputs under
       the macros' halo; the second attempt, from the same global placement
       with a search of up to 200 um, passed detailed placement and failed in
       clock tree synthesis, whose legalization left four clock buffers and one
       wire buffer without a site

Leaves not laid out or not routed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The other leaves of ``LEAVES`` (``lgs_parse_key``, ``_hit``, ``_window``, ``_place``,
``_store``, ``_csum``, ``lgs_action_copy`` and ``lgs_deparse_pack_low``) were not
laid out on the current RTL. The key, hit and window leaves take about 18,000
to 28,000 port bits each and are set by their pins, like the leaves that have
been cut into slices.

A full ``make pnr`` on this machine takes many hours. The layouts ran with one
or two router threads each (the end of ``lgs_parse_extract`` with six, on an
idle machine), at most two large ones side by side, because the router's
memory grows with its thread count and the die. The detailed router of this
flow version needed 7 to 11 GB for the leaves of 20,000 to 30,000 cells here,
so no more than two such layouts can run beside each other on this machine.

Three leaves missed after two attempts:

- ``lgs_xbar_slice``. The second attempt, at 25% utilization, showed no fall of
  the global-route overflow over 15 extra iterations, so neither 40% nor 25%
  utilization routes it. Its die is set by wiring, not by its pins. Every key
  byte selects from all 448 PHV bytes, so a narrower slice takes the same input
  bus, and a cut that keeps the crossbar's wide input inside a larger leaf is
  the remaining choice.
- The action unit's leaf. The slot alone was killed by the out-of-memory
  killer at 16 GB, and the grouped leaf, ``lgs_action_group``, did not route at
  40% utilization with pins on M4 to M7 (51,705 violations at 90% of the first
  pass of detailed routing).
- ``lgs_cntmtr`` failed in placement twice, each time on cells that
  legalization could not move out of the RAM macros' halo.

``lgs_exact`` at depth 256 reached 17.1 GB within 21 minutes of detailed
routing, beside ``lgs_deparse_beat`` and the CI checks, and was killed
by the kernel. ``lgs_salu`` (depth 256, killed at 9.4 GB) and
``lgs_parse_extract`` (25.9 ps short of setup at WC) have also had one attempt.

Leaves cut into slices
~~~~~~~~~~~~~~~~~~~~~~

Leaves whose die was set by their pins (thousands of pins on a few thousand
cells) were cut into identical narrow slices, each a leaf of its own with the
same ports and cycle behaviour for the unit as a whole:

- the parser context store into a control leaf, two window byte-lane slices
  and 14 PHV byte slices
- the finish register into an offer leaf and 55 result slices of 69 bits
- each reorder store into 30 slices of 128 bits with their two RAM macros
- the output arbiter into a metadata leaf and 28 PHV slices
- the stage output register into four slices of 16 containers of each class

A narrow slice keeps the ratio of pins to cells, while the positions grow only
with the square root of the cells, so each slice fits its pins. Each re-cut was
proved equivalent to the single leaf with Yosys (``equiv_make``,
``equiv_simple`` and ``equiv_induct`` over the flattened units, every equivalence
point proven), and each proof failed on a copy with one bit changed. The
reorder store was proved with its RAM wrapper as a black box on both sides.
That 30 wrappers of 128 bits behave as one of 3,795 bits rests on the
wrapper's code, which treats every bit alike, and was not proved.

``lgs_deparse_lane`` holds its own RAMs around the black box of
``lgs_deparse_beat``, whose boundary model the layout target does not make, so
it is not a leaf of ``make pnr``.

Gate-level checks
-----------------

The gate-level checks of ``dv/gl`` run an Icarus simulation of each laid-out
leaf's netlist from unknown values through reset, and one top-level test with
the netlists of laid-out leaves in place of their RTL.

Reset check
~~~~~~~~~~~

Control outputs must be known from the first cycle after reset. Every other
output bit whose fan-in, traced back through flops, holds only flops with
reset, inputs and constants must be known after a flush. The check takes, per
leaf, the data outputs that a valid qualifies, each with the valid, the parent
outputs that carry it and a reason (``QUALIFIED``, ``STORAGE`` and ``ENCLOSED``
in ``dv/gl/reset_check.py``). Every row is checked against the RTL, so a stale
row fails. A valid of the leaf itself is checked as a control output and its
data while it is high. A leaf left with no checked output fails, because its
check could not fail, and so do a netlist port that the header and its
declarations disagree on, a cell connection the parser does not read and a net
without a driver.

Data qualified by a valid outside the leaf is checked in one of three ways.

- For ``data_o`` of ``lgs_deparse_beat`` the parent's RTL (``lgs_deparse_lane``)
  is elaborated twice by Yosys, once with the leaf as a black box that takes
  the netlist and once whole. Both run side by side in Icarus on a stimulus of
  lane entries built as ``lgs_deparse_build`` builds them. The valid must be
  known from the first cycle of reset and equal the RTL's, and while it is high
  the carried outputs must be known and equal the RTL's, every carried bit seen
  at both values.
- Storage leaves without a reset (``STORAGE``) run beside their own RTL from
  unknown state on one stimulus. Each output must equal the RTL's in all four
  states in every cycle after reset, a data bit may be unknown only while the
  RTL's has never been known, and every data bit must be seen at both values,
  so every word must be written.
- ``rdata_o`` of ``lgs_parse_reorder_slice`` is qualified by ``out_valid_o``
  of ``lgs_parse_order``, a sibling, so the check runs ``lgs_parse``, the
  smallest unit that holds both (``ENCLOSED``). Its RTL is elaborated twice
  with the order leaf and the four reorder stores, once with the slice as a
  black box that takes the netlist (120 instances) and once whole, and the
  other children are replaced in both by testbench models. The engine models
  offer frames of random results, each after a random delay of up to 15
  cycles, so that the stores are written out of order, and a port takes a new
  frame only while fewer than 64 of its frames are unreleased. While
  ``out_valid`` is high, the read data of the store that ``out_port`` selects
  must be known and equal the RTL's, and each of its bits must be seen at both
  values, except the top bit of the result kind, which no frame that the store
  accepts sets. A second run of 100 cycles with the netlist's data driven
  unknown must reach every bit of that read data. The row also fails if the
  unit gains a child that is neither kept nor modelled.

In all three ways the stimulus first runs on the RTL in Verilator with its
assertions, and a stimulus that breaks one fails the check. Each rule failed
on copies of netlists with a data flop's input tied to x, with the inputs of
two data flops swapped and with a write enable inverted, and on a copy of the
lane's RTL without the reset of its valid. The rule for the reorder slice
failed on copies of its synthesized netlist with one RAM read bit or one RAM
write data bit tied to x, with two write data bits swapped and with an address
bit of one macro tied low. Its row failed as stale when it named a port, a net
or a set of models that the RTL does not have, and engine models that offered
a result kind the store does not accept broke the store's assertion.

The check passed on the netlists laid out on the current RTL on this machine,
each storage leaf with no sample differing from its RTL in 1,100 cycles:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Leaf
     - Outputs checked
   * - ``lgs_parse_fetch``
     - 4 outputs after a flush, 100 bits fed by unreset state or RAM data
   * - ``lgs_parse_ctx_ctrl``
     - 2 control outputs, 64 bits of ``hdr_valid_o`` against the RTL
   * - ``lgs_parse_ctx_window``
     - 1,024 bits of ``window_o`` against the RTL
   * - ``lgs_parse_ctx_phv``
     - 256 bits
   * - ``lgs_parse_finish_offer``
     - 3 outputs after a flush
   * - ``lgs_parse_finish_slice``
     - 69 bits
   * - ``lgs_parse_arbiter_meta``
     - 1 control output
   * - ``lgs_parse_arbiter_slice``
     - 1 output after a flush
   * - ``lgs_stage_out_slice``
     - 896 bits
   * - ``lgs_port_in``
     - 7 control outputs, 1 output set by reset alone
   * - ``lgs_parse_policy``
     - 2 outputs set by reset alone, 2 after a flush
   * - ``lgs_parse_reorder_slice``
     - 128 bits of ``rdata_o`` run in ``lgs_parse`` against the RTL
   * - ``lgs_parse_csum_sent``
     - 1 output set by reset alone, 1 after a flush
   * - ``lgs_parse_csum_meta``
     - 1 control output, 3 outputs set by reset alone
   * - ``lgs_parse_csum_slice``
     - 1 output set by reset alone, 1 after a flush
   * - ``lgs_ctrl_engine``
     - 3 control outputs, 2 outputs set by reset alone
   * - ``lgs_deparse_ipsum``
     - 1 control output
   * - ``lgs_deparse_build``
     - 4 control outputs, 2 outputs set by reset alone
   * - ``lgs_deparse_gap``
     - 1 control output, 1 output set by reset alone
   * - ``lgs_ctrl_host``
     - 6 control outputs, 8 outputs set by reset alone
   * - ``lgs_deparse_csum``
     - 1 control output

On the synthesized netlist of ``lgs_deparse_beat`` (d4038a4),
``tx_tvalid_o`` was high in 1,080 of 1,100 cycles, and all 256 bits of
``data_o`` reached ``tx_tdata_o`` with no unknown or differing sample. The
leaf has not been laid out on the current constraint, so the check has not
run on a laid-out netlist of it.

On the synthesized netlist of ``lgs_parse_reorder_slice`` (8a04a37, 2,937
cells), ``out_valid`` was high in 803 of 1,100 cycles with no unknown sample
and none differing from the RTL. The netlist's data driven unknown reached all
3,795 bits of the read data within 100 cycles, and 3,794 of them were seen at
both values. The check took 474 s with a peak of 2.8 GB. It passed with the
same figures on the netlist laid out on d4038a4, whose RTL of the slice is the
same (2,749 cells), in 501 s, and failed on a copy of it with one RAM read bit tied to x.

The check also passed on the laid-out netlists of ``lgs_deparse_emit``,
``lgs_parse_order``,
``lgs_deparse_pack_high``, ``lgs_parse_dispatch``, ``lgs_parse_step`` and
``lgs_parse_region`` with the rules before the storage and parent runs, which
do not concern those leaves. An earlier version passed on seven other
leaves, laid out on other machines and not kept (``lgs_deparse_cfg``,
``_l4``, ``_region``, ``_ipv4``, ``lgs_parse_run``, ``lgs_tcam`` and
``lgs_xbar_crc``). Two weaknesses of the leaf-alone rules remain. A removed
reset of a pipeline flop that is known again by the first sample passes (the
valids of ``lgs_parse_order``), and ``fetch_req_o`` of the fetch leaf is not
taken as a control output by name.

Top-level check
~~~~~~~~~~~~~~~

The top-level check (``dv/gl/top_check.py``) runs ``tb_e2e.ecmp_program`` (300
packets) on the two-stage build with every given netlist that an instance
takes in place of its RTL. It fails on a netlist that no instance takes, on
ports that differ from the RTL's in name or width, on a header parameter it
does not read and on a second netlist of one leaf, and it lists the netlists
left out with their reason.

On the current RTL it passed in 1,112 s, with a peak of 9.7 GB, with the
netlists laid out on d4038a4 and 8a04a37 of ``lgs_port_in`` (4 instances),
``lgs_parse_policy``, ``lgs_parse_reorder_slice`` (120),
``lgs_parse_csum_sent`` (4), ``_csum_meta``, ``_csum_slice`` (7) and
``lgs_deparse_ipsum``. It left out ``lgs_ctrl_engine``, laid out at the
parameters of the eight-stage build. A second run passed in 462 s, with a
peak of 2.2 GB, with the netlists of ``lgs_deparse_build`` and
``lgs_deparse_gap`` laid out on d4038a4.

It also passed in 615 s with the laid-out netlists of
``lgs_parse_fetch``, ``lgs_parse_ctx_ctrl`` (64 instances),
``lgs_parse_finish_offer`` (8), ``lgs_parse_reorder_slice`` (120),
``lgs_parse_arbiter_meta``, ``lgs_parse_arbiter_slice`` (28) and
``lgs_stage_out_slice`` (8), seven of the ten leaves laid out on the current
RTL on this machine. Three runs that also took the netlists of
``lgs_parse_ctx_window``, ``_ctx_phv`` and ``_finish_slice`` (128, 896 and 440
instances) were killed by the kernel's out-of-memory killer while Verilator
elaborated the top, at 13.8, 12.9 and 15.2 GB, so those three netlists have
not run at the top level.

On the RTL before the cuts into slices, whose RTL of those leaves is the
current one, it passed with the laid-out netlists of ``lgs_deparse_emit`` and
``lgs_parse_order``, and again with those and ``lgs_deparse_pack_high``.
``lgs_ctrl_host`` and ``lgs_ctrl_engine`` were left out because they were laid
out at the eight-stage parameters. On earlier RTL it passed with the netlists
of ``lgs_port_in`` (all four ports) and ``lgs_xbar_crc``, and in a second run
with those of ``lgs_deparse_cfg``, ``_build``, ``_ipsum`` and ``_csum``.

Formal proof bounds
-------------------

The hitless insertion proof (``exact_hitless`` of ``make formal``) takes as given
that the path search hands the write phase a legal path (distinct and linked
slots, entries as read, the key's next slot one of its own). Only the distinct
and linked slots are checked, in simulation (``PathDistinct_A``,
``PathLinked_A``). The proof excludes scrub steps, errors that arise during a
move and a second insert or a delete of the tracked key, which stay checked in
simulation only (``ExactInstalledHit_A``). A bounded check through a whole
insert of 8 moves (57 cycles) did not finish.

The lane credit proofs cover each end on its own unit: ``lgs_parse_dispatch``
at 64 and 128 credits, and ``lgs_deparse_lane`` at 4 header rows, where a run at
64 rows was undecided after 20 minutes. That every admitted frame reaches its
lane exactly once is assumed, not proved. The dispatch's limit of 64 frames in
flight per port is checked to a bound of 142 cycles, within which a port
reaches it, and not proved unbounded. Its share rule is proved with 16 of the
64 contexts live.

Measurements
------------

Rows on 7cacd04 ran on the current RTL. The rows on earlier revisions were
not run again on it. They predate the descriptor bypass of the input port, the
dispatcher's decision on the descriptor as presented, the direct start of an
idle egress lane (together 7 cycles off the path from EOP to first beat), the
two banks of the parse configuration and the checksum rule over sent bytes.
The parser of 312f0e0 differs from ebee0fc in the step share (six slots
instead of eight) and the rank of a frame in the use cycle of its eighth step.

Targets
~~~~~~~

The rows of the README's Measured results are not repeated here.

.. list-table::
   :header-rows: 1
   :widths: 28 22 32 18

   * - Target
     - Required
     - Measured
     - Target that runs it, RTL
   * - EOP accepted to first egress beat, 2 stages
     - reported
     - 72 to 75 cycles by frame length, equal for hit and miss
     - ``make test`` (``tb_targets.latency``), 7cacd04
   * - EOP accepted to first egress beat, 1 stage
     - reported
     - 63 to 66 cycles by frame length, equal for hit and miss
     - ``make targets`` (``latency[top_s1]``), ebee0fc
   * - EOP accepted to first egress beat, 12 stages
     - reported
     - 239 to 242 cycles by frame length, equal for hit and miss
     - ``make targets`` (``latency[top_s12]``), ebee0fc
   * - 10,000 back-to-back 64-byte frames on four ports, 12 stages, all stages
       active
     - one packet per clock, zero drops
     - 10,000 frames in 10,005 cycles (0.9995 per clock), zero drops
     - ``make targets`` (``line_rate_64[top_s12]``), ebee0fc
   * - 10,000 back-to-back frames of exactly eight parse steps, 8 stages
     - one packet per clock, zero drops, at most 200 cycles
     - 10,000 frames in 10,001 cycles (0.9999 per clock), zero drops, 183 to
       186 cycles for every frame
     - ``make targets`` (``line_rate_eight_steps[top_s8]``), 7cacd04
   * - the same at 12 stages
     - one packet per clock, zero drops
     - 10,000 frames in 10,024 cycles (0.9976 per clock), zero drops
     - ``make targets`` (``line_rate_eight_steps[top_s12]``), ebee0fc
   * - 10% malformed frames, MAC-level kinds, 8 stages
     - no loss of good throughput, no corruption, every drop counted, at most
       200 cycles
     - 9,078 of 9,078 good frames out at the offered rate, every one of the
       1,076 malformed frames counted as a receive drop; 168 to 182 cycles for
       every good frame on 98fbf9c, whose RTL differs from the current RTL in
       the dispatcher's first cycle after reset and the timing repair of the
       egress lane
     - ``make targets`` (``tb_targets.line_rate_malformed``), 312f0e0
   * - 10% budget-exhausting frames among back-to-back 64-byte frames, 8 stages
     - loss at most the parse time of the bad frames (design review DR11, 0.766
       of the offered good rate)
     - 8,980 of 8,980 good frames out, 0.8776 of the offered good rate, no
       frame dropped for buffer space, corrupted or out of order
     - ``make targets`` (``tb_targets.line_rate_budget``), 312f0e0
   * - 8-step frames of three ports at line rate, 8 stages
     - at most 200 cycles
     - 190 to 198 cycles
     - ``make targets`` (``latency_eight_step_three_ports``), 312f0e0
   * - the same while the fourth port sends budget frames back to back
     - at most 200 cycles
     - 190 to 198 cycles
     - ``make targets`` (``latency_budget_neighbour``), 312f0e0
   * - the same with one budget frame every 32 cycles
     - at most 200 cycles
     - 190 to 199 cycles
     - ``make targets`` (``latency_budget_neighbour_paced``), 312f0e0
   * - one budget frame in 200 among three-step frames on the fourth port, all
       four ports at the rate of 100GbE at 64 bytes (0.992 frames per cycle)
     - at most 200 cycles for the 8-step frames, the fourth port's loss within
       the stated cost (design review DR21)
     - 6,000 eight-step frames at 183 to 192 cycles, none over 200
     - ``make targets`` (``ethernet_rate_sparse_budget``), 7cacd04
   * - the same at a frame every four cycles on every port (1.0 frames per
       cycle)
     - as above
     - 6,000 eight-step frames at 183 to 197 cycles, none over 200
     - ``make targets`` (``line_rate_sparse_budget``), 7cacd04
   * - jumbo and 64-byte frames mixed at line rate on four ports, the traffic
       manager draining at full rate, window fetches meeting the ingress writes
       of a jumbo and the payload reads of another, 8 stages
     - at most 200 cycles
     - 694 frames, 175 to 185 cycles (median 178); the 307 frames fetched while
       their port wrote one jumbo and sent another, 175 to 183
     - ``make targets`` (``latency_bank_wait``), 312f0e0
   * - window fetches beside two-beat bad frames rewound back to back into the
       bank that the egress lane reads every other cycle, 8 stages
     - a window of four words within 13 cycles of its first request, at most
       200 cycles
     - every probe frame at the parser output within 35 cycles of admission (at
       most 59 allowed), frames the lane does not hold 179 to 187 cycles and
       lanes 1 to 3 175 to 190; 1,115 bad-FCS frames and 357 runts each counted
       once
     - ``make targets`` (``latency_rewind_wait``), bb04924
   * - one port alone with 64-byte frames of 16 parse steps and 76-byte frames
       of 32 parse steps, each at the 100GbE line rate, 8 stages
     - no loss (the port's context share and step share allow 0.283 and 0.233
       frames per cycle)
     - 0.248 frames per cycle at 16 steps and 0.217 at 32, each the offered
       rate, no drop, no growth of the lag behind the EOPs; 15.7 and 24.8 of
       the port's 32 contexts held on average
     - ``make targets`` (``long_frames_alone``), bb04924
   * - frames around a commit under line-rate traffic, 8 stages
     - no admission slot taken by the commit, no frame lost, every frame parsed
       with the configuration of its epoch, at most 200 cycles
     - no gap in admission at the switch beyond the steady one-cycle gap, every
       old-epoch frame admitted before every new-epoch one, 3,200 of 3,200
       frames out, 171 to 182 cycles
     - ``make targets`` (``latency_commit``), 7cacd04
   * - 21 commits in a row, each changing an action word and two deparser
       header ids (one also a parse entry), under 64-byte eight-step frames at
       one frame every four cycles on each of four ports, 8 stages
     - no drop, at most 200 cycles, every frame with the configuration of its
       epoch
     - 22,336 of 22,336 frames out, no drop, one-cycle admission gap at every
       switch, 183 to 186 cycles
     - ``make targets`` (``commits_at_line_rate``), 7cacd04
   * - 64-byte frames of exactly eight parse steps, one every four cycles on
       each of four ports, the ports in step, 2,500 a port, every stage active
     - at most 200 cycles
     - 10,000 frames at 183 to 186 cycles on 98fbf9c (see the malformed row)
     - ``make targets`` (``line_rate_eight_step_latency``), 98fbf9c
   * - the same with one frame in ten replaced by a MAC-level bad frame or an
       eight-step frame with a parse error
     - at most 200 cycles for the good frames, every bad frame counted
     - 9,117 good frames at 183 to 198 cycles, 618 receive drops and 178 parse
       drops each counted once, 176 punted or continued frames at 176 to 196
     - ``make targets`` (``line_rate_eight_step_latency_bad_frames``), 7cacd04
   * - 64-byte eight-step frames with 3% of frames 2,000 to 9,000 bytes long at
       the 100GbE byte rate on four ports
     - at most 200 cycles for frames that find their lane idle
     - 1,226 such frames at 183 to 191 cycles (138 long ones at 186 to 190);
       frames that wait behind a long frame on their own lane take up to 312
     - ``make targets`` (``jumbo_mix_eight_step_latency``), 7cacd04

The eight-stage runs of all 19 end-to-end tests and the eight-stage
``scrub_every_ram`` passed on 312f0e0, and ``sim_speed`` gave 388 cycles per
second under traffic on ebee0fc. The exact-table stash drain (1,320 inserts at
depth 256, each answered within 60 cycles) and the range ends at the small
sizes (``range_ends[top_small]``: 400 packets, exact hits, a hit on the last
TCAM entry, a register at the last index, ``BAD_INDEX`` and ``BAD_STAGE``
answered) and at the large sizes (``range_ends[top_large]``, twelve stages,
exact depth 4,096, 256 TCAM entries, stateful depth 16,384) passed on 7650433
and were not run on the current parser.

Latency budget
~~~~~~~~~~~~~~

The latency budget of the parser format, with every wait at its bound at once,
totals the required 200 cycles at eight stages, of which 181 are fixed, for a
frame whose window is one buffer word. The waits are admission beside three
other ports, three refusals of a window word, eight cycles for a step slot, a
store write behind a release and four cycles of release wait. The design
review's latency cases DR28 to DR32 lie outside these lines and exceed the
limit.

The table came to 204 cycles with the input port's descriptor bypass and the
direct start of an idle lane, to 202 with the dispatcher's decision on the
descriptor as presented and the lane entry one stage earlier, and to 200 with
the frame checks on the input pins and the checksum inputs taken from the
reorder store's read data. The lane start rule, the head-first store write and
the spacing of control slots remove waits that the table did not hold.
``tb_targets.latency_line_rate_control_reads`` (four ports at 0.992 frames per
cycle, one frame in ten bad, firmware reads every 250 cycles, a scrub slot
every 1,000) took 105 cycles at most on the two-stage build and 204 at eight
stages before these changes, with the seed that the case fixes. On 86d8de9 it
takes 85 to 99 cycles on the two-stage build (limit 104) and 181 to 196 at
eight stages. The later change of the control unit lets scrub slots follow
each other only at intervals below 5, so it does not act in this case.

The window fetch bound of the port buffer (a window of four words within 13
cycles of its first request) is met at the top level by
``tb_targets.latency_rewind_wait``, which rewinds two-beat bad frames back to
back into the bank that the egress lane reads every other cycle. On a copy of
the RTL without the bound's fix that case fails (probes parse for up to 110
cycles and frames of the other lanes take up to 399), while
``latency_bank_wait`` passes, so only the first shows the fix. No mutant row
holds this, because the fix spans two files, and the case is in
``make targets`` only. At the bound, a window of four words takes 9 cycles
more than the one word of the latency budget (DR28).

Long parse programs
~~~~~~~~~~~~~~~~~~~

A port of frames of 16 steps or more is held by its context share (32 of the 64
contexts at reset) and its step share alone. With the other ports idle it kept
its 100GbE line rate at 16 and 32 steps (``tb_targets.long_frames_alone``), with
24.8 of its 32 contexts held on average at 32 steps. With the share lowered to
24 the same case fell behind (0.2162 against 0.2170 frames per cycle), so the
reset share leaves little margin at 32 steps. Such frames take 214 to 289
cycles from EOP to the first egress beat, outside the 200-cycle limit, which
holds for frames of at most eight steps.

Top-level tests
~~~~~~~~~~~~~~~

``make test`` holds every unit testbench, the model self-tests and the
top-level set on the two-stage build with traffic on all four ports:
every test program (VXLAN termination with an ACL, the per-flow SYN counter,
metered rate classes, the ECMP hash split and a random program), the corner
cases of the requirements, the error cases (single- and double-bit errors in
every ECC-protected table, the scrubber at every rate, ECC counts compared
with the model in every scrub slot, commit loads included, and a packet's
read of an action word in t+8, t+9 and t+10 of a scrub slot that corrects
it, t+9 being the cycle of the write-back, in which the packet reads the
stored word and reports its error again), and one test per
parse error policy (``tb_perr``: a truncated lookahead, an extract past the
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
back to back on the AXI4-Lite port, and ``tb_cmds.firmware_traffic_at_full_rate``
writes descriptors and reads responses at the same time under traffic on
every port (exact inserts and deletes, register and counter reads, a shadow
write and a commit), each response and egress frame checked against the
model. ``tb_order`` runs mixed traffic of every parse outcome on four
ports, one port held at its 64 frames in flight across sequence wraps, a
commit with old-epoch frames both parsed and waiting in the reorder stores,
and control and scrub slots between released frames, each frame checked
against the model and the release order against the rules of the parser
format.

The model places a scrub read of an action copy against a commit load exactly
when the commit finds the command engine idle. The load then reaches the
stages 5 cycles after the handshake of the commit's fourth ``CMD_DATA`` write,
which the testbench takes from a monitor of the AXI4-Lite write channels. A
commit queued behind other descriptors has no stated load cycle, so its reads
are still placed by bounds from the commit's execution, the first new-epoch
admission and the response, and near the load edges the model accepts a range
of ECC counts for it. No test of ``tb_errors`` queues a commit, and each of them
compares the counts exactly.

CI run time
~~~~~~~~~~~

On a clean clone of 679d007, ``.ci/run`` passed all seven targets on two cores
in 3,371 s (56 minutes), with a peak of 8,898 MB of resident memory summed
over its processes and 6,618 s of processor time. It ran with an empty HOME
and ``CI_JOBS=2``, restricted to two of the machine's eight cores, while
synthesis and layout runs were held to the other six. The targets run side by
side, so their wall times overlap.

.. list-table::
   :header-rows: 1
   :widths: 16 12 14 58

   * - Target
     - Wall (s)
     - Processor (s)
     - Result
   * - ``test-top``
     - 1,397
     - 2,016
     - passed, 63 items
   * - ``test-units``
     - 2,655
     - 1,794
     - passed, 126 items
   * - ``lint``
     - 1,559
     - 213
     - passed
   * - ``elab``
     - 1,564
     - 247
     - passed
   * - ``formal``
     - 1,116
     - 1,001
     - passed, 43 of 43 proofs
   * - ``mutants``
     - 696
     - 1,328
     - passed, 30 drawn rows and 16 regression rows as required, three
       proofs passed
   * - ``coverage``
     - 3
     - 2
     - passed, lines 1,418 of 1,435, branches 1,788 of 1,796, 88 of 88 cover
       points

Each target run alone on two cores of the loaded machine took 9,209 s of
processor time in all on 8a04a37 (without ``elab``) and 7,606 s on 79020da,
whose CI set-up is the current one. The following keep the two-core time
down.

- The five drawn rows of the parser that named the whole parser folder as
  their test (M09, M41, M42, M43 and M45) run the cases ``test_graphs`` and
  ``test_lookahead_at_limit`` of the parser testbench, which kill M09, M41
  and M43 (``test_graphs``) and M42 (``test_lookahead_at_limit``), as before.
  M45 survives as before and is proved equivalent. The unselected run of the
  folder had taken 365 s of processor time besides the parser build, the run
  of M45 340 s and that of M42 136 s, and the unselected run of the two cases
  took 11 s, M45 17 s and M42 17 s.
- ``prove.py`` runs beside ``run_mutants.py`` within ``make mutants``, so that
  the proofs do not end the target on one core.
- The ``share`` task of the admission proof uses ``smtbmc bitwuzla`` instead
  of ``smtbmc yices``, 18 s of processor time against 250 s for the same
  k-induction of depth 4. ``yices`` and ``boolector`` were both slower than
  ``bitwuzla`` on the ``result`` task of ``parse_finish`` and on the depth-64
  task of ``parse_order`` (no result after 5 minutes).
- The simulator builds cap GCC's alias queries (Simulation and build time).

Simulation and build time
~~~~~~~~~~~~~~~~~~~~~~~~~

A top-level case spends most of its processor time in the Verilator model (in
a profile of ``tb_e2e.syn_counter_program``, 76% in the model and 20% in
clearing its wide temporaries, against 4% in Python). One combinational
function of the model, most of it the logic of the eight parse engines, takes
a third of that, evaluated every cycle whether the ports are busy or idle. The
two-stage build of the CI tests takes its stateful arrays at depth
1,024, so the table sweep after reset takes 1,027 cycles of every case against
4,174 at the default depth 4,096. The default depth is built by the stage unit
testbench and by the one-, eight- and twelve-stage builds of ``make targets``,
and the range ends of the small and large builds take depths 256 and 16,384.

Every build compiles the Verilator and cocotb runtime through one ccache in
the build folder, so the runtime is compiled once per run, and
``build/times.tsv`` lists the wall and processor time of every build and
simulation. The unit testbenches of the action ALU, the common blocks, the
checksum region, the stateful ALU, the counter and meter, the deparser and the
input port are built with only their ports and the signals they watch public
(a Verilator control file beside each testbench). That cut the action ALU
build from 544 s to 106 s of processor time and the deparser build from 239 s
to 93 s. The stage testbench is built the same way and reaches generate blocks
by their scope names (``g_way[0]``). With coverage its small build took 306 s
of processor time against 696 s and its run 14 s against 382 s, measured side
by side on one loaded machine. The exact-match testbench keeps every signal
public because its private build was no faster, and the parser testbench
because its private build made 165 MB of C++ against 55 MB. The CI
top-level tests all run on one two-stage build. The one-stage latency, the
range ends at the small and the large sizes and the exact-table stash drain
at a full table are in ``make targets``.

The fast C++ of every build is compiled at ``-O1`` with two limits of GCC
lowered (``dse-max-alias-queries-per-store=16`` and
``sccvn-max-alias-queries-per-access=100``), because GCC spent about half of
its ``-O1`` time walking aliases in the long evaluation functions of the
coverage builds. On the same generated sources, the model of the parser's
coverage build then compiled in 378 s of processor time against 574 s, and the
small stage build without coverage in 146 s against 140 s. In the two series
of measurements above, the top-level build took 906 s against 1,062 s, the
parser's coverage build 376 s against 642 s and the run of its main testbench
302 s against 372 s, and the coverage figures stayed the same.

``make mutants`` builds each unit testbench once for all of its rows. Every
row's line is rewritten in one copy of the RTL so that the old or the new text
runs by the row selected at run time, and a selected run must report its row,
so no row survives unselected. With no row selected the copy runs every test
named by the table first and must pass. A row's run stops at its first failure
beyond the known failures of its test's folder. Nine rows of every rewrite
form were also run in their own one-line copies, with the same outcome and the
same first failing case at the same simulated time.
