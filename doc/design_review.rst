Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan, and a second set of cases was found later by reading
the plan. Each fault below was shown with a failing case. The table gives the
fix and the test or run that covers it. Tests are named as testbench and test
(``dv/unit/<unit>`` for unit testbenches, ``dv/tests`` for the top level).

Architecture review
-------------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - Two frames of one port share an engine. The younger one finishes first,
       holds the engine's only output register and waits for the older one,
       which has nowhere to finish. Across engines the waits form a loop.
     - high
     - A context (window, PHV, output register) is taken at admission and
       freed only when its slot leaves the arbiter, so every wait points at an
       older frame with its own context. A per-port share of contexts keeps
       one slow port from taking them all. Since the parser reorder change a
       finished frame waits in the reorder store of its port instead, whose
       entry is always free (DR23).
     - parse ``test_contention`` (mixed step counts, refused fetches, slow
       credits, cycle watchdog) and the parser's context and order assertions
   * - DR2
     - A commit changes a key select and an action word. A new-epoch packet of
       one port overtakes an old-epoch packet of another at the arbiter and
       meets the old key select with the new word.
     - high
     - Every setting that a slot reads after admission has two banks selected
       by the slot's epoch bit. Shadow writes after a commit wait for the next
       commit. The parser keeps two banks of its configuration as well.
     - stage ``epoch_banks_interleaved``, salu ``commit_switches_banks``,
       deparse ``epoch_banks``, parse ``test_commit_banks``, ctrl
       ``test_commit_epochs``, top level ``tb_e2e.commit_in_flight``
   * - DR3
     - The ECMP byte mask also covers exact-key byte 16, so packets of an
       installed 5-tuple read other buckets. A commit that changes a seed
       strands every entry.
     - high
     - A separate CRC-32 pair over the 16 exact-key bytes alone, with exact
       seeds outside the epoch banks, indexes the ways. Writing the seeds while
       entries exist returns StLocked.
     - stage ``key_and_hashes_match_zlib`` and ``random_mix`` (random exact seeds
       and hash masks with inserts), exact ``status_codes``
   * - DR4
     - An insert's second argument descriptor is rejected and the buffer keeps
       the previous key's upper bytes, so a mixed key is installed with OK.
     - high
     - Argument descriptors name their slot, operations name their argument
       count, a rejected argument poisons the buffer and every operation
       clears it.
     - ctrl ``test_argument_poisoning``, top level
       ``tb_cmds.argument_poisoning``
   * - DR5
     - A QinQ frame parsed by one VLAN state marks tag 0's header id for both
       tags, so the deparser drops the inner tag.
     - high
     - The stack depth offsets the header ids marked valid as well as the
       containers, and each stack reserves consecutive ids.
     - parse ``test_graphs`` (QinQ, MPLS up to four labels)
   * - DR6
     - With two interleaved packets and two windows per engine, a fetch can
       start only when a packet finishes.
     - high
     - Four contexts per engine, eight since the three-cycle step (DR16).
     - parse ``test_throughput`` (one slot per cycle with 8-step frames on four
       ports)
   * - DR7
     - A 4-step frame stamped 102 passes an 8-step frame stamped 100 at the
       arbiter, and a meter sees time run backwards.
     - medium
     - Meters use a pipeline time stamped at the output arbiter.
     - parse: every test checks that ``ts_pipe`` rises by one per cycle on
       every slot; cntmtr ``meter_back_to_back_and_gaps``
   * - DR8
     - A scrub slot reads action word 7 of a single-port RAM, and the corrected
       word has no port cycle to be written back.
     - medium
     - The three action copies are one-read-one-write. Scrub write-backs use
       the write port and skip a copy under load.
     - stage ``action_ram_errors``
   * - DR9
     - Thirty-two operations fill 1,536 bits before the stateful controls.
     - medium
     - The action word is 2,304 bits.
     - stage ``all_operations_in_one_word``, action ``random_words``
   * - DR10
     - At 17 cycles a stage the end-to-end figure misses 200 cycles at nine
       stages, and 64 credits run out at twelve.
     - medium
     - The stage budget is 14 cycles and the 200-cycle target is stated for
       eight stages. The built stage takes 16 cycles because of the meter
       colour latency, which the README lists as a known issue.
     - top level ``tb_targets.latency`` at one, eight and twelve stages: 171
       cycles at most at eight stages (168 to 171), equal for hits and misses,
       and 239 at twelve, measured before the descriptor bypass, the direct
       lane start, the dispatcher's decision on the port's head register and
       the first beat in the lane's start cycle took 7 cycles off
   * - DR11
     - With 10% budget-exhausting frames the mean is 10.4 steps against eight
       steps per cycle, so only 0.77 frames per cycle are admitted.
     - high
     - Kept at eight engines. A frame costs its steps, and the specification
       states the capacity.
     - parse ``test_throughput``; capacity stated in the parser format
       document; top level ``tb_targets.line_rate_budget`` at eight stages
       asserts the loss of good throughput against three 8-step parse times
       per budget frame (figures in the implementation manual, Measurements)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Both exact index values are CRC-32 over the same bytes with different
       seeds, so they differ by a constant and way 2 repeats way 0. The table
       behaves as two choices of two-entry buckets and cannot reach 90%.
     - high
     - The second value of each pair is the CRC of the key bytes in reverse
       order, and the way fields do not overlap.
     - exact ``fill_to_full`` (first FULL above 90% at depths 256 and 1,024)
   * - R2
     - A cuckoo path reuses a slot, and executing it overwrites an installed
       key in both of its places.
     - high
     - Slots already on the path are never read again or chosen, and
       ``PathDistinct_A`` asserts it.
     - exact ``crowded_slots`` (keys solved to share 12 slots); proof
       ``exact_hitless`` of ``make formal``, which shows that a path of
       distinct slots written from its empty end never hides an installed
       key, but takes the distinct slots from the search as given
   * - R3
     - A scrub reads shadow action word 20, firmware writes a new word 20, and
       the scrub write-back restores the old word.
     - medium
     - A scrub write-back is dropped when its copy and index were written
       since the scrub read or are written in that cycle.
     - stage ``scrub_writeback_yields_to_firmware``
   * - R4
     - A UDP checksum of 0xFFFF with no covered field changed comes out as
       zero, which means no checksum.
     - high
     - For UDP with a nonzero incoming checksum, a zero result is sent as
       0xFFFF.
     - deparse ``udp_checksum_rules``; model self-tests
   * - R5
     - A packet reads a stateful word with a double-bit error and writes it
       back with fresh check bits, hiding the damage. An uncorrectable action
       word has no safe substitute.
     - medium
     - A double-bit error blocks the write-back and travels through
       forwarding. Each bank's error-action word is kept in flops and
       substituted for an uncorrectable word.
     - salu ``double_bit_error_blocks_write``,
       ``double_bit_error_forwarded``; cntmtr
       ``double_bit_errors_block_writes``; stage ``action_ram_errors``
   * - R6
     - The block is reset in the middle of an egress frame, the traffic
       manager keeps the frame open and appends the next frame to it.
     - high
     - Egress ``tuser`` carries ``sof`` on the first beat of every frame, and
       the traffic manager discards an open frame when it sees it.
     - deparse ``reset_mid_traffic``; top level
       ``tb_e2e.reset_under_traffic``, which resets the block alone while the
       traffic-manager sinks keep their open frames
   * - R7
     - A port receives 64-byte frames with a bad FCS back to back while its
       egress lane reads one-word payloads that all lie in one bank. Each bad
       frame is rewound, so the next one writes that bank two cycles later,
       and the lane takes the bank in every cycle between the writes. The
       window fetch of the port finds its bank written or expected by the lane
       in every cycle and waits without bound.
     - medium
     - A frame dropped at its last beat or cut off by a ``sop`` does not write
       its last word, so a bank is written at most once in any three cycles.
       A refused fetch is given the lane's expected bank when that bank is
       written in the current cycle and the lane has slack in its bound. A
       held fetch is refused at most three times in a row, and a window of n
       words is taken within 3n + 1 cycles.
     - port_in ``fetch_wait_bound`` (jumbo and 64-byte frames with runs of
       rewound and cut-off frames, both readers in every cycle) and the
       buffer's assertions ``WriteSpacing_A`` and
       ``PayWaitsOnWriteOrFetch_A``; port_in ``payload_wait_bound``

Area and synthesis change
-------------------------

The first RTL could not be synthesized at full size. The change to a
per-container merge in the action unit, a byte crossbar without padding,
log-depth shifters in the parse engine and leaf modules for layout was
reviewed with the requirements and the changed plan only.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR12
     - With operation slots typed by container class (for example 8 B, 8 H
       and 16 W), an action that rewrites 17 W containers (both IPv6
       addresses, both MACs, the L4 ports and the VXLAN words) holds fewer
       than 32 operations but cannot be encoded.
     - medium
     - Slots stay untyped. Every slot can name any container, and the merge
       works per container: the highest slot that names a container wins.
     - action ``thirty_two_word_containers``, ``higher_slot_takes_container``;
       stage ``all_operations_in_one_word``
   * - DR13
     - The action unit, the crossbar and a parse engine are each several
       times the 60,000 cells that the layout flow can take on these
       machines, and the four size parameters do not shrink them.
     - high
     - The three units are built from leaf modules of under about 40,000
       cells: operation slot and write-back slice, crossbar slice and CRC
       block, engine step datapath, and the context's control, window slice
       and PHV slice.
     - leaf cell counts of ``make synth`` in the implementation manual,
       Synthesis
   * - DR14
     - With a 16-cycle stage the admission-to-streamer round trip at twelve
       stages is about 255 cycles, which needs about 64 credits at line rate,
       so every control slot or reorder wait costs throughput.
     - medium
     - Lane credits and header rows are 64 up to eight stages and 128 above.
     - deparse ``header_rows_deep`` (twelve stages, 128 frames in flight on
       one lane); ``tb_targets.line_rate_64`` on the twelve-stage build
       (10,000 frames in 10,005 cycles, no drop)

Parser step change
------------------

The parser missed the clock on the path from the parse TCAM's first-hit read
to the engine's use of the entry. The change to a three-cycle step with three
frames interleaved per engine, at least six contexts per engine, registered
unit boundaries and layout by leaves was reviewed with the requirements and
the changed plan only.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR15
     - With the key, the compare, the first-hit read, the use of the entry and
       the context each in a leaf with registered outputs, a context's next
       key depends on a result four or five cycles old while it issues again
       after three, so a header is parsed twice or the engine falls to three
       steps in four or five cycles.
     - critical
     - The leaves are cut only at the three registers of the step. The key
       leaf (``lgs_parse_key``) compares against entry values driven from the
       storage flops, the first-hit read (``lgs_parse_hit``) is registered,
       and the use leaf (``lgs_parse_step``) holds the state, cursor,
       lookahead positions, depth counters and step count. The window of the
       stepping context is registered in the use cycle (``lgs_parse_window``),
       and the extracts (``lgs_parse_extract``, ``lgs_parse_run``,
       ``lgs_parse_place``) reach the context later.
     - parse ``test_throughput`` and ``test_engine_capacity`` (8.000 steps per
       cycle, 1.000 per engine), ``test_random_entries``,
       ``test_error_first_and_last_step``; leaf synthesis in the implementation
       manual, Synthesis
   * - DR16
     - A budget frame holds its context for about 108 cycles and the frames of
       its port wait behind it, so the port buffer drops good frames when
       budget frames recur faster than the spare capacity drains the backlog.
     - high
     - Eight contexts per engine (64 in all), a reset share of 32 per port
       and at most 16 frames of a port being parsed. Lane credits and header rows
       stay at 64 and 128, because the round trip grows by 8 cycles. The limit
       of 16 frames was later replaced by the reorder store and the step-slot
       rule (DR20, DR21).
     - top level ``tb_targets.line_rate_64`` and
       ``tb_targets.line_rate_budget`` at eight stages (figures in the
       implementation manual, Measurements); parse
       ``test_contention``
   * - DR17
     - The parser pauses dispatch at a commit until old-epoch frames have
       left it, about 108 cycles behind a budget frame.
     - medium
     - Fixed. The parse configuration has two banks, selected by the epoch
       bit of each frame in the compare, the first-hit read, the policy read
       and the start of the frame, as the settings of the stages are. The
       commit loads the bank of the epoch before the current one, which the
       drain of the previous commit has emptied, so the parser never pauses
       dispatch.
     - top level ``tb_targets.commits_at_line_rate`` (commits in a row under
       one frame per clock on four ports); parse ``test_commit_banks`` (two
       commits in a row at one admission per cycle, each changing an entry,
       a policy and the initial state, every frame parsed with its epoch's
       bank), ``test_commit_beside_budget_frames``, ``test_commit_no_pause``;
       ctrl ``test_commit_epochs``; ``tb_e2e.commit_with_packets_in_stages``
       (old-epoch packets in the stages at the switch)
   * - DR18
     - Frames queue behind an engine that holds a budget frame, so 8-step
       frames of other ports wait 21 to 36 cycles for a step slot.
     - medium
     - Dispatch takes the engine with the fewest started or waiting contexts,
       not counting frames past their sixth step, and gives no engine more
       than one waiting frame per step slot. Started frames of fewer than
       eight steps take the step slots first, then new frames, then frames
       past their eighth step. These classes were later replaced by those of
       DR20.
     - parse ``test_latency_beside_budget_frames`` (36 to 41 cycles pop to
       slot) and ``test_budget_port_beside_line_rate``; top level
       ``tb_targets.latency_budget_neighbour_paced`` and
       ``tb_targets.latency_budget_neighbour`` at eight stages (figures in the
       implementation manual, Measurements)
   * - DR19
     - Counters and meters have fixed sizes, so they cannot be laid out at a
       reduced parameter value.
     - low
     - ``lgs_cntmtr`` is laid out at full size. Its arrays are macros and its
       logic is near 40,000 cells.
     - ``make pnr`` lists ``lgs_cntmtr`` among its leaves at full size; the
       implementation manual's Layout section gives its result

Parser reorder change
---------------------

The top-level targets and synthesis showed three misses with one cause. Every
finished frame held its context until the output arbiter chose it, so the
contexts ran out behind budget-exhausting frames (0.668 of the offered good
rate against the 0.766 of DR11), eight-step frames of three ports took up to
213 cycles beside a port of budget frames, and the arbiter's search over 64
contexts, which also freed them, missed the clock by 181.9 ps. The change to a
reorder store per port indexed by sequence number, a rule for the step slots
between ports and a commit pause that waits only for frames still being
parsed was reviewed with the requirements and the changed plan only.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR20
     - A limit on the count of a port's frames within their first eight steps
       never holds back a port of budget frames, because a budget frame leaves
       the count a third of the way through its parse and keeps its step slot.
       The limit must be at least ten for an eight-step port at line rate, and
       ten budget frames of one port hold about three steps per cycle, so the
       other ports face 8.9 steps of demand against eight and wait far longer
       than the 8 cycles of the latency budget.
     - high
     - Step slots are given by class, not by count. Frames within their first
       eight steps go before later ones, the first-class frames of a port take
       at most eight of the 24 step slots while frames of other ports wait (an
       eight-step port at line rate holds six and briefly seven, so a share of
       six ranked it below a budget port most of the time), a port's head
       frame goes first within its class, and no step slot idles while a frame
       could take it.
     - top level ``tb_targets.latency_budget_neighbour`` and
       ``tb_targets.line_rate_budget`` at eight stages; parse
       ``test_budget_port_beside_line_rate``
   * - DR21
     - With one budget frame in 200 on one port at line rate, the port
       releases nothing for about 72 cycles while its head frame is parsed.
       The other three ports fill 0.744 of the slots, so the 18 frames that
       wait behind the long frame drain only through the 0.8% spare. No store
       depth cures it.
     - high
     - Kept, because it follows from one slot per cycle at 0.992 offered. The
       arbiter serves the ports round-robin, so the loss of about a quarter of
       the long frame's extra parse cycles, in slots, stays on its port and
       the other ports keep their latency. The interface manual states the
       cost, and the store depth of 64 holds two overlapping stalls.
     - top level ``tb_targets.ethernet_rate_sparse_budget`` (0.992 frames
       per cycle) and ``tb_targets.line_rate_sparse_budget`` (a frame every
       four cycles per port) at eight stages
   * - DR22
     - The commit pause still breaks the 200-cycle limit at line rate. About
       36 frames queue at the ports during the pause and drain through the 1%
       spare in about 4,500 cycles, and frames arriving then see up to about
       226 cycles.
     - medium
     - Fixed with DR17. A commit takes no admission slot, so no frame queues
       at the ports for it. The second bank adds a third copy of the TCAM
       entries to the store leaves and a bank select in front of the compare
       of each key leaf and the first-hit read of each hit leaf (figures in
       the implementation manual, Synthesis).
     - top level ``tb_targets.commits_at_line_rate``
   * - DR23
     - A store depth taken from measurement breaks the index. With a depth of
       28 and an 8-bit sequence number, frame 256 maps onto the entry of frame
       252 while both are in flight, and the index would need a modulo by 28.
     - low
     - The depth is a power of two (64) and the store is addressed by the low
       six bits of the sequence number, which is two bits wider.
     - parse ``tb_parse_store`` ``test_sequence_wrap``
   * - DR24
     - The latency budget had no room for release waits. Four frames of four
       ports finishing together, a store write behind a release, the
       round-robin order and one scrub slot add 5 cycles, 201 in all.
     - low
     - The arbiter decides each release one cycle ahead of the store read, so
       a write waits at most one cycle. The budget of the parser format
       carries the store write (2 cycles), its wait behind a release (1), the
       release wait (4) and the hand-off to ``slot_o`` (6). The input port's
       descriptor bypass and the direct start of an idle lane later took
       5 cycles off the fixed path, and the dispatcher's decision on the
       port's head register and the first beat of an idle lane in the cycle
       its row arrives 2 more, and the fixes of DR25 another 2. The bounds
       total 200 cycles, and the deparser line is set by the payload reads of
       the lane.
     - top level ``tb_targets.latency_eight_step_three_ports`` at eight
       stages; proof ``parse_order`` of ``make formal``

Latency review
--------------

With every wait of the parser format's latency budget at its bound the block
took 202 cycles at eight stages, and a frame whose header row arrived as its
lane sent the last beat of the frame before lost 3 more. The change below was
reviewed against the requirements and the changed plan only, by working
concrete cases through the rules of the parser and deparser formats. The
review found the further cases DR28 to DR32, which the change does not remove.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR25
     - Four ports at 0.992 frames per cycle with eight-step frames of 64 bytes,
       one frame in ten bad, firmware reads and scrub slots. A frame whose
       waits all reach their bounds takes 201 cycles, and the next frame of its
       port, whose row arrives as the lane sends the last beat of the first,
       starts 3 cycles after the lane is free (202).
     - high
     - The input port checks a frame on its input pins and presents the
       descriptor in the cycle after the EOP. The parser forms the sent bytes
       and region requests from the reorder store's read data, so the slot
       leaves one cycle earlier. A lane starts a frame in the cycle after the
       last beat of the frame before, from its row input, its row memory or a
       row held in its header register. The bounds total 200 cycles.
     - top level ``tb_targets.latency_line_rate_control_reads`` at eight
       stages and its two-stage form in ``make test``, ``tb_lanes.frame_pairs``
       and ``tb_lanes.burst_with_drop``; port_in ``descriptor_after_eop``,
       deparse ``lane_start_rule``; regression mutants R12 and R14
   * - DR26
     - A command's control slot and a scrub slot accepted in consecutive
       cycles both fall into the release wait of one frame, which then waits 5
       cycles against the 4 of the budget (201).
     - medium
     - The control unit presents a command's request no sooner than five
       cycles after the request before it, and the next request no sooner
       than five cycles after it. A scrub slot follows the scrub slot before
       it no sooner than the scrub interval, or five cycles at a larger
       interval, so the bound holds for intervals of 5 or more.
     - ctrl ``test_slot_spacing``, ``test_scrub_rate`` and
       ``test_command_among_scrubs``; regression mutants R13, R15 and R16
   * - DR27
     - Two engines offer frames of one port in the cycle of a release read,
       the port's head frame among them, and the round-robin picks the
       younger frame. The head frame, for which every release of the port
       waits, is written two cycles late (201, 202 with a third offer).
     - medium
     - The head frame's offer is written ahead of the round-robin, so it
       waits at most the one cycle of a release read.
     - parse ``tb_parse_order``; proof ``parse_order``; regression mutant
       R11
   * - DR28
     - An eight-step frame of more than 64 bytes has a window of two to four
       words. Each further word adds a fixed cycle, and the refusal bound of
       the port buffer gives it two more cycles of wait, so with every wait at
       its bound the frame takes 203, 206 or 209 cycles.
     - high
     - None. The budget holds for frames whose window is one word, and the
       miss is listed as a known issue.
     - top level ``tb_latency_review.window_words_bank_busy`` (two stages, in
       ``make targets``): at most 99, 97 and 97 cycles for two to four words
       against the limit of 104, with parser waits of 12, 8 and 6 cycles
       against bounds of 18, 20 and 22
   * - DR29
     - Two frames of different ports are placed in one engine (the engine
       with the fewest contexts, the lower one on a tie). The second window
       fetch waits until the first is granted, so its refusal wait grows by 4
       cycles (204), and by 12 with four ports.
     - medium
     - None, listed as a known issue.
     - top level ``tb_latency_review.shared_engine_fetch`` (two stages, in
       ``make targets``): two frames shared an engine and the second waited 4
       grants, 98 cycles at most against 104. Three or four frames in one
       engine were not produced.
   * - DR30
     - All four ports present at once and the first port's next frame ends
       its EOP four cycles later, while the others end theirs five cycles
       later. The next descriptor is presented only after the first frame's
       pop, and round-robin then serves the three other ports first, so the
       frame waits 6 cycles from EOP to pop against 5 (201). A model of the
       dispatch rules gave this in 23 of 3,000 random arrival phases.
     - medium
     - None, listed as a known issue.
     - top level ``tb_latency_review.next_descriptor_after_pop`` (two
       stages, in ``make targets``): every one of 160 target frames waited 6
       cycles from EOP to pop, 101 cycles at most against 104
   * - DR31
     - A finished frame of one port waits in its engine's output register
       behind an offer of another port that waits for its store, so its store
       write is 2 to 3 cycles late (202 to 203).
     - medium
     - None, listed as a known issue.
     - top level ``tb_latency_review.offer_behind_store_wait`` (two stages,
       in ``make targets``) approximates it with frames of one port that
       finish together, 95 cycles at most against 104. A finished frame held
       behind a waiting offer of its engine was not shown from the ports.
   * - DR32
     - A 64-byte frame follows a frame of 1,500 bytes on its own lane. It
       cannot be sent before the long frame's 47 beats, so it takes at least
       226 cycles with no other wait.
     - low
     - None, because a lane sends one beat per cycle. The limit is stated
       for frames that do not wait behind a longer frame of their own lane.
     - top level ``tb_targets.jumbo_mix_eight_step_latency``
