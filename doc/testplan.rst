Test plan
=========

Langouste-MAP is verified by cocotb testbenches on Verilator: one per unit
under ``dv/unit`` and the top-level testbench ``lgs_tb`` under ``dv/tests``.
Expected values come from the transaction-level model ``lgsmodel``, from scapy
and from zlib. Coverage is measured on the runs of ``make test`` (the unit
testbenches and the two-stage top-level build), so the checks and
the coverage come from one simulation.

Coverage model
--------------

With ``COVERAGE=1`` (the default of ``make test``) every build is verilated
with ``--coverage-line --coverage-user``, and every run writes its own data
file. ``make coverage`` merges the files with ``verilator_coverage`` and
checks the merged data against the targets below. It reads the data of the
last ``make test`` and fails if there is none.

=====================  ======  ==============================================
Measure                Target  Counted over
=====================  ======  ==============================================
line coverage          90%     Verilator line points of the files in ``rtl/``
branch coverage        90%     Verilator branch points of the files in ``rtl/``
cover points           all     the cover statements listed below, each hit
=====================  ======  ==============================================

A point is counted once per source location, summed over instances and
builds, so a line is covered when any build and any instance executed it.
The points of testbench code, property checkers and cover modules are not
counted. Verilator's line points are statement blocks, so a line with several
blocks (an ``if`` with its ``else``) holds several points.

Exclusions
----------

Every excluded point is matched by one line of ``dv/coverage/exclusions.txt``,
which gives the file (or every file), what is excluded and the reason. An
exclusion that no longer matches any point fails the check, so the list cannot
go stale, and ``make coverage`` prints the number of points each one removes.
The excluded points are of two kinds:

* case items of a function whose statement is a return. Verilator 5.052 never
  counts them, although they run, while case items that assign a variable are
  counted. The decoded operations are measured by the cover points below.
* the bodies of constant functions, which run at elaboration only
  (``lgs_crc32``, ``lgs_secded_enc``, ``lgs_secded_dec`` and ``lgs_pkg``), and
  ``lgs_image_byte`` in ``lgs_pkg``, which no unit calls.

Cover points
------------

The cover points are cover statements. The ones of this plan are placed in
cover modules under ``dv/coverage``, which ``dv/sim.py`` binds into every unit
that a coverage build compiles, and a few are the unit's own covers in the RTL.
Each is read from the merged data file by its module and label, and a point
that is never hit or missing from the data fails the check. The list that the
check reads is ``dv/coverage/cover_points.txt``.

Corner cases of the requirements:

=========================================  ==========================================
Cover statement                            Case
=========================================  ==========================================
``lgs_salu_cover.SameIndexRun_C``          eight packets to one register index on
                                           consecutive cycles
``lgs_exact_cover.LookupDuringMove_C``     a lookup of a key issued within four
                                           cycles of its cuckoo move
``lgs_top_cover.CommitInFlight_C``         a commit loads the configuration while
                                           packets of the old epoch are in the
                                           stages
``lgs_parse_step_cover.AcceptLastStep_C``  a packet accepted on the 32nd parse step
``lgs_parse_step_cover.BudgetLastStep_C``  a packet that exhausts the budget on the
                                           32nd step
``lgs_port_in_cover.LastKeepZero_C``       a tlast beat with tkeep all zero
``lgs_exact_engine.VictimEcc_C``           a double-bit error in the entry chosen to
                                           move
=========================================  ==========================================

The epoch switch with old-epoch packets still in the stages is the aim of
``tb_e2e.commit_with_packets_in_stages``, which runs at two stages in
``make test`` and at eight stages in ``make targets``. Its frames take one or
two parse steps, so old-epoch frames leave the parser soon after the switch, and the
case fails unless the first new-epoch packet enters the stages before the
last old-epoch packet has left them.

Parse errors are covered for every error code under every policy, as seen on
the parser's error event (``lgs_parse_cover``). The codes are ``Trunc``,
``LenMin``, ``LenMatch``, ``Stack``, ``Budget`` and ``Miss``, and the policies
``Drop``, ``Continue`` and ``Cpu``, which gives 18 points:
``TruncDrop_C``, ``TruncContinue_C``, ``TruncCpu_C``, ``LenMinDrop_C``,
``LenMinContinue_C``, ``LenMinCpu_C``, ``LenMatchDrop_C``,
``LenMatchContinue_C``, ``LenMatchCpu_C``, ``StackDrop_C``,
``StackContinue_C``, ``StackCpu_C``, ``BudgetDrop_C``, ``BudgetContinue_C``,
``BudgetCpu_C``, ``MissDrop_C``, ``MissContinue_C``, ``MissCpu_C``.

The action unit (``lgs_action_alu_cover``) covers each operation of a
packet's action in any slot: ``AluSet_C``, ``AluAdd_C``, ``AluSub_C``,
``AluAnd_C``, ``AluOr_C``, ``AluXor_C``, ``AluNot_C``, ``AluShl_C``,
``AluShr_C``, ``AluMin_C`` and ``AluMax_C``, a copy from a container
(``AluCopy_C``) and hash-to-field from either hash (``AluHash0_C``,
``AluHash1_C``).

The stateful unit (``lgs_salu_cover``) covers each of the four updates chosen
by the two comparisons for a packet (``Update0_C``, ``Update1_C``,
``Update2_C`` and ``Update3_C``).

The meters (``lgs_cntmtr_mtr_cover``) cover each result colour of a packet in
colour-blind and colour-aware mode (``BlindGreen_C``, ``BlindYellow_C``,
``BlindRed_C``, ``AwareGreen_C``, ``AwareYellow_C``, ``AwareRed_C``), and a
yellow or red packet kept at its colour in colour-aware mode
(``AwareYellowIn_C``, ``AwareRedIn_C``).

The command unit (``lgs_ctrl_cmd_cover``) covers a response to each opcode
(``CmdArg_C``, ``CmdCfgWrite_C``, ``CmdCommit_C``, ``CmdExactInsert_C``,
``CmdExactDelete_C``, ``CmdTcamWrite_C``, ``CmdRegRead_C``, ``CmdRegWrite_C``,
``CmdCounterRead_C``, ``CmdMeterCfg_C``, ``CmdExactSeed_C``,
``CmdMeterRead_C``) and a response with each status (``StatusOk_C``,
``StatusDup_C``, ``StatusFull_C``, ``StatusMissing_C``, ``StatusBadIndex_C``,
``StatusBadStage_C``, ``StatusBadOpcode_C``, ``StatusReserved_C``,
``StatusBusy_C``, ``StatusArgError_C``, ``StatusEccError_C``,
``StatusLocked_C``, ``StatusBadArray_C``).

The ECC events of a stage (``lgs_stage_ecc_cover``) are covered for each kind,
corrected (``Sbe``) or double-bit (``Dbe``), and each source table:
``SbeExact_C``, ``DbeExact_C``, ``SbeAction_C``, ``DbeAction_C``,
``SbeSalu0_C``, ``DbeSalu0_C``, ``SbeSalu1_C``, ``DbeSalu1_C``,
``SbeCounter_C``, ``DbeCounter_C``, ``SbeMeter_C``, ``DbeMeter_C``.

Running
-------

``make test`` runs the tests and writes the data, and ``make coverage`` then
prints the line and branch figures, the files below 90%, the points removed by
each exclusion and the count of every cover point. ``COVERAGE=0 make test``
runs the tests without coverage. The merged data is left in
``build/coverage/merged.dat`` and, in lcov form, ``build/coverage/merged.info``.
