Langouste-MAP interface
=======================

Langouste-MAP is seen from outside through four ingress AXI4-Stream ports, four
egress AXI4-Stream ports, one AXI4-Lite slave and an interrupt. Everything runs
on the single clock ``clk_i``. Firmware controls the block by writing 16-byte
command descriptors into a command FIFO and reading one response per descriptor
from a response FIFO. This manual describes what is visible at these ports
and registers.

Top-level ports
---------------

The block is ``lgs_top``. Its parameters are listed below. All of them are
powers of two except ``NUM_STAGES``.

================  =======  ============  =============================
Parameter         Default  Range         Meaning
================  =======  ============  =============================
``NUM_STAGES``    8        1 to 12       match-action stages
``EXACT_DEPTH``   1024     256 to 4096   entries per exact-table way
``TCAM_ENTRIES``  128      16 to 256     ternary entries per stage
``SALU_DEPTH``    4096     256 to 16384  words per stateful array
================  =======  ============  =============================

Ports indexed ``[p]`` exist once per port, ``p`` from 0 to 3.

=======================  ===  =====  =========================================
Port                     Dir  Width  Description
=======================  ===  =====  =========================================
``clk_i``                in   1      clock, 600 MHz nominal
``rst_ni``               in   1      asynchronous reset, active low
``rx_tdata_i[p]``        in   256    ingress data, byte 0 in bits [7:0]
``rx_tkeep_i[p]``        in   32     ingress byte enables
``rx_tlast_i[p]``        in   1      last beat of a frame
``rx_tuser_i[p]``        in   2      ingress status (``lgs_rx_user_t``)
``rx_tvalid_i[p]``       in   1      ingress beat valid
``rx_tready_o[p]``       out  1      ingress ready
``tx_tdata_o[p]``        out  256    egress data, byte 0 in bits [7:0]
``tx_tkeep_o[p]``        out  32     egress byte enables
``tx_tlast_o[p]``        out  1      last beat of a frame
``tx_tuser_o[p]``        out  63     egress metadata (``lgs_tx_user_t``)
``tx_tvalid_o[p]``       out  1      egress beat valid
``tx_tready_i[p]``       in   1      egress ready from the traffic manager
``s_axil_awaddr_i``      in   16     write address (bytes)
``s_axil_awprot_i``      in   3      ignored
``s_axil_awvalid_i``     in   1      write address valid
``s_axil_awready_o``     out  1      write address ready
``s_axil_wdata_i``       in   32     write data
``s_axil_wstrb_i``       in   4      ignored, writes are full words
``s_axil_wvalid_i``      in   1      write data valid
``s_axil_wready_o``      out  1      write data ready
``s_axil_bresp_o``       out  2      write response
``s_axil_bvalid_o``      out  1      write response valid
``s_axil_bready_i``      in   1      write response ready
``s_axil_araddr_i``      in   16     read address (bytes)
``s_axil_arprot_i``      in   3      ignored
``s_axil_arvalid_i``     in   1      read address valid
``s_axil_arready_o``     out  1      read address ready
``s_axil_rdata_o``       out  32     read data
``s_axil_rresp_o``       out  2      read response
``s_axil_rvalid_o``      out  1      read data valid
``s_axil_rready_i``      in   1      read data ready
``irq_o``                out  1      interrupt, active high, level
=======================  ===  =====  =========================================

Ingress streams
~~~~~~~~~~~~~~~

Each ingress port receives one frame at a time from a MAC, without the FCS.
``rx_tready_o`` is asserted whenever the block is out of reset and the table
sweep has finished, and it is not withdrawn for backpressure, because a MAC
receiver cannot be stalled. A frame that does not fit into the port buffer is
dropped and counted. Beats before ``tlast`` must have ``tkeep`` all ones,
and the ``tlast`` beat must have ``tkeep`` contiguous from byte 0 and not zero.

===  ========  ============================================================
Bit  Field     Meaning
===  ========  ============================================================
0    ``sop``   first beat of a frame
1    ``err``   the MAC found a bad FCS, valid on the ``tlast`` beat only
===  ========  ============================================================

A frame is dropped and counted by reason (see `Drop and error counters`_) when
it is shorter than 60 bytes, longer than 9,216 bytes, flagged ``err``, has a
``tkeep`` error, starts without ``sop`` or receives ``sop`` before its
``tlast``. After a beat without ``sop`` outside a frame the port discards beats
until the next ``sop``. Such a lost fragment ends at its ``tlast`` beat or at
the next ``sop``, and each lost fragment is counted once, so two fragments
without ``sop`` that follow each other count two. Only complete, good frames
enter the pipeline, so a dropped frame changes no state other than its drop
counter.

When one frame has several faults, it is counted once, under the first reason
of this list that applies: ``tkeep`` not all ones before ``tlast``, ``tkeep``
on ``tlast`` zero or not contiguous, ``err``, longer than 9,216 bytes, shorter
than 60 bytes, no room in the port buffer. A ``sop`` inside an open frame
drops the open frame as ``RxDropNoEop`` whatever else was wrong with it, and
the ``sop`` beat starts a new frame.

Port buffer reads
~~~~~~~~~~~~~~~~~

Inside the block every ``lgs_port_in`` has two readers, the window fetch of the
parser and the payload reader of the egress lane of the same port. The buffer
is two banks of single-port SRAM interleaved by word, so bit 0 of a word
address selects the bank. The ingress writes have priority, and the readers
are told one cycle ahead which banks they may use.

======================  ===  =====  =============================================
Signal                  Dir  Width  Description
======================  ===  =====  =============================================
``fetch_req_i``         in   1      the reader wants the word at ``fetch_addr_i``
``fetch_addr_i``        in   9      word address
``fetch_allow_o``       out  2      banks the reader may use in this cycle
``fetch_rvalid_o``      out  1      read data valid
``fetch_rdata_o``       out  512    read data
======================  ===  =====  =============================================

The payload reader has the same signals with the prefix ``pay_``. A read is
taken in a cycle in which the request is asserted and the bank of its address
is set in the allow vector. Its data arrives with ``rvalid`` exactly two cycles
later. A taken read is never refused or repeated, and a request that is not
taken can be withdrawn or changed. The allow vectors come from registers.
They never share a bank, and they never contain the bank that the ingress
writes in that cycle.

The payload reader is expected to want the bank of the next word after a taken
read and the bank of the same word after a refused one. Its allow vector holds
that bank unless the ingress writes it or the window fetch is given it (see
below). The window fetch is allowed every bank that is neither written nor
expected by the payload reader, which is both banks while the payload reader is
idle.

The ingress writes a bank at most once in any three cycles. A frame is written
as it arrives, and a frame that is dropped at its last beat, or cut off by a
``sop``, does not write its last word, so the next frame, which starts at the
same address, cannot write that bank two cycles later.

A window fetch that was refused is given the bank that the payload reader
expects, in place of the payload reader, when the ingress writes that bank in
the current cycle and the payload reader has either had a read taken in the
current cycle or had the first refusal of a request that it was not expected to
make. The bank then has no write in the next two cycles, and the payload
reader gets it in the cycle after the fetch.

The payload reader has the following bound, and the egress lane sizes the
start of a frame on it:

* A request into the expected bank is refused at most once in a row.
* Any other request, such as the first one after an idle cycle, is refused at
  most twice in a row.
* While a frame is read word by word, a read is taken at least every other
  cycle.

The window fetch has the following bound, whatever the traffic of the ingress,
provided that the payload reader keeps a refused request unchanged until it is
taken, as the egress lane does:

* A request that is held is refused at most three times in a row.
* The words of a window, each requested in the cycle after the previous one is
  taken, are all taken within 3n + 1 cycles of the first request, where n is
  the number of words. A window of 256 bytes (four words) therefore takes at
  most 13 cycles, against 4 with free banks.

The window fetch waits only for a written bank and for the bank that the
payload reader is expected to want. Its first read of a frame is therefore
taken at once when the payload reader was idle in the previous cycle and the
ingress does not write that bank, whatever the bank of the frame.

Egress streams
~~~~~~~~~~~~~~

Egress lane ``p`` carries the frames that arrived on ingress port ``p``, in
arrival order, to the traffic manager. ``tx_tuser_o`` holds the egress metadata
and is constant over all beats of a frame.

=======  ==================  ==================================================
Bits     Field               Meaning
=======  ==================  ==================================================
0        ``sof``             set on the first beat of every frame
8:1      ``egress_port``     egress port chosen by the program
12:9     ``queue``           egress queue
13       ``drop``            drop flag, only sent together with ``mirror``
14       ``mirror``          deliver a mirror copy
22:15    ``mirror_session``  mirror session
24:23    ``ingress_port``    ingress port of the frame
56:25    ``ts_ingress``      ingress time stamp (cycle counter at dispatch)
59:57    ``perr``            parse error code (``lgs_perr_e``)
62:60    ``reserved``        zero
=======  ==================  ==================================================

The traffic manager must discard any frame that it still has open when a beat
with ``sof`` arrives. This only happens after a reset of the block in the
middle of a frame. A frame whose ``drop`` flag is set without ``mirror`` is not
sent and is counted as a drop. A frame with both flags is sent so that the
traffic manager delivers the mirror copy only. Backpressure on one lane stops
admission of frames from its own ingress port only.

Reset and table sweep
---------------------

``rst_ni`` resets the whole block. It is synchronized inside the block, so it
can be asserted asynchronously, and its release takes effect on the third
rising edge of ``clk_i`` after ``rst_ni`` rises. After reset the stages clear
their table RAMs to valid-zero entries. Until this sweep has finished,
``rx_tready_o``, ``s_axil_awready_o``, ``s_axil_wready_o`` and
``s_axil_arready_o`` are held low, no frame is dispatched and no command is
executed. ``rx_tready_o`` and the AXI4-Lite ready outputs rise together, one
cycle after the last stage has finished its sweep, and an access in that cycle
is accepted. Firmware can therefore start with any access and wait for its
handshake, or poll the ``READY`` bit once the first read completes.

A reset in the middle of traffic abandons all frames in flight. Frames partly
received, frames in the port buffers, descriptors in the command FIFO, responses
not yet read, the argument buffer, all counters, the epoch number and the
interrupt status are lost. The sweep clears the tables, and firmware must write
the configuration again and commit it. An egress frame cut off by the reset is
not completed and the next frame on the lane starts with ``sof``.

Register map
------------

Registers are 32 bits wide at word-aligned byte offsets. Address bits [1:0] are
ignored and byte strobes are ignored. Read data of unused bits is zero, and
writes to them have no effect. An access to an offset that is not in the table
below completes with DECERR and read data zero. A write to a read-only
register and a read of a write-only register complete with OKAY and have no
effect (the read returns zero). The only SLVERR is the one described in
`Command FIFO`_.

======  =====================  ======  ============  ==========================
Offset  Name                   Access  Reset         Description
======  =====================  ======  ============  ==========================
0x0000  ``ID``                 RO      0x4C475301    block identifier
0x0004  ``BUILD``              RO      see below     build parameters
0x0008  ``STATUS``             mixed   0x00000001    block and command state
0x000C  ``EPOCH``              RO      0x00000000    current epoch number
0x0010  ``CMD_DATA``           WO      n/a           next descriptor word
0x0014  ``CMD_LEVEL``          RO      0x00000000    FIFO levels
0x0018  ``CMD_CTRL``           WO      n/a           descriptor assembly control
0x0020  ``RSP_STATUS``         RO      0x00000000    head response status word
0x0024  ``RSP_DATA0``          RO      0x00000000    head response data [31:0]
0x0028  ``RSP_DATA1``          RO      0x00000000    head response data [63:32]
0x002C  ``RSP_DATA2``          RO      0x00000000    head response data [95:64]
0x0030  ``RSP_DATA3``          RO      0x00000000    head response data [127:96]
0x0034  ``RSP_POP``            WO      n/a           pop the head response
0x0040  ``IRQ_STATUS``         W1C     0x00000000    interrupt status
0x0044  ``IRQ_ENABLE``         RW      0x00000000    interrupt enable
0x0048  ``SCRUB_INTERVAL``     RW      0x00000000    scrub slot interval (cycles)
0x004C  ``SCRUB_INDEX``        RO      0x00000000    next scrub index
0x0050  ``INFLIGHT``           RO      0x00000000    frames in flight per bank
0x0100  ``RX_DROP[p][r]``      WC      0x00000000    at 0x0100 + 0x20 p + 4 r
0x0180  ``PERR[c]``            WC      0x00000000    at 0x0180 + 4 c, c 1 to 6
0x01A0  ``TX_DROP[p][r]``      WC      0x00000000    at 0x01A0 + 8 p + 4 r
0x01C0  ``ECC_SBE``            WC      0x00000000    corrected ECC events
0x01C4  ``ECC_DBE``            WC      0x00000000    uncorrectable ECC events
0x01C8  ``ECC_DBE_LOC``        RO      0x00000000    last uncorrectable location
======  =====================  ======  ============  ==========================

The access types are RO (read only), WO (write only), RW (read and write), W1C
(a bit written as one is cleared) and WC (read only, and a write of any value
clears the register). ``PERR[0]`` at 0x0180 is mapped and always reads zero.

``BUILD`` fields are read only. Its reset value in the default build is
0x0C070A08.

=====  =====================  ================================================
Bits   Field                  Meaning
=====  =====================  ================================================
3:0    ``NUM_STAGES``         number of stages
11:8   ``EXACT_DEPTH_LOG2``   log2 of ``EXACT_DEPTH``
19:16  ``TCAM_ENTRIES_LOG2``  log2 of ``TCAM_ENTRIES``
27:24  ``SALU_DEPTH_LOG2``    log2 of ``SALU_DEPTH``
=====  =====================  ================================================

``STATUS`` fields:

===  =================  ======  ==============================================
Bit  Field              Access  Meaning
===  =================  ======  ==============================================
0    ``READY``          RO      table sweep finished (always one when readable)
1    ``CMD_OVF``        W1C     sticky, a descriptor was discarded (FIFO full)
2    ``COMMIT_ACTIVE``  RO      a commit is in progress
3    ``ENGINE_BUSY``    RO      the command engine is executing a descriptor
===  =================  ======  ==============================================

``STATUS.CMD_OVF`` and ``IRQ_STATUS.CMD_OVF`` are separate bits, and a write
of one clears only the bit written. ``ENGINE_BUSY`` is clear while the next
descriptor waits for room in the response FIFO.

``EPOCH`` bits [15:0] hold the epoch number of newly admitted packets. It is
zero after reset and is incremented by each commit, wrapping from 65,535 to 0.
Bit 0 of the epoch number is the configuration bank that new packets use.

``CMD_LEVEL`` fields:

=====  =============  ========================================================
Bits   Field          Meaning
=====  =============  ========================================================
4:0    ``CMD_COUNT``  descriptors waiting in the command FIFO (0 to 16)
9:8    ``CMD_WORDS``  words of the next descriptor already written (0 to 3)
20:16  ``RSP_COUNT``  responses waiting in the response FIFO (0 to 16)
=====  =============  ========================================================

``CMD_CTRL`` bit 0 (``DISCARD``), written as one, drops the descriptor words
written so far, so that the next ``CMD_DATA`` write is word 0 again. Firmware
uses it to resynchronize after it has lost count of its own writes.

``IRQ_STATUS`` and ``IRQ_ENABLE`` share one layout:

===  ============  =========================================================
Bit  Field         Set by
===  ============  =========================================================
0    ``ECC_DBE``   an uncorrectable ECC error in any stage
1    ``CMD_OVF``   a descriptor discarded because the command FIFO was full
===  ============  =========================================================

``irq_o`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``, registered, so it rises one
cycle after the status bit is set and falls one cycle after the bit is cleared
or disabled. A status bit is set by its event even while it is disabled. When an
event and a write of one to clear the same bit fall in the same cycle, the bit
stays set.

``SCRUB_INTERVAL`` is described in `Scrubber`_. All of its 32 bits are
implemented. ``SCRUB_INDEX`` bits [13:0] hold the index of the next scrub
slot.

``INFLIGHT`` bits [9:0] count the frames of bank 0 between admission and the
deparser, and bits [25:16] those of bank 1.

``ECC_DBE_LOC`` fields:

=====  ==========  ===========================================================
Bits   Field       Meaning
=====  ==========  ===========================================================
15:0   ``INDEX``   RAM index of the entry (for the exact table, the way in
                   bits 13:12 and the slot in bits 11:0)
18:16  ``UNIT``    unit (``lgs_ecc_unit_e``: exact 0, action 1, stateful
                   array 0 2, stateful array 1 3, counter 4, meter 5)
27:24  ``STAGE``   stage number
31     ``VALID``   an uncorrectable error has been recorded since reset
=====  ==========  ===========================================================

It is updated by each uncorrectable event. When several stages report one in
the same cycle, the highest stage number is recorded. Within a stage, the
event of the highest source is recorded, in this order from lowest to highest:
the exact table, the action RAM copies 0 to 2, stateful arrays 0 and 1, the
counters and the meters. Writing ``ECC_DBE`` clears the count but not this
register.

Drop and error counters
~~~~~~~~~~~~~~~~~~~~~~~

The counters are 32 bits wide, count one per event and saturate at 0xFFFFFFFF. A
write of any value to the counter clears it. An event in the same cycle as the
clear is counted, so the counter then reads one. Counters are updated two
cycles after the event.

``RX_DROP[p][r]`` counts the frames (or lost fragments) dropped by ingress port
``p`` for reason ``r`` (``lgs_rx_drop_e``):

===  ==================  ====================================================
r    Name                Reason
===  ==================  ====================================================
0    ``RxDropRunt``      shorter than 60 bytes
1    ``RxDropOversize``  longer than 9,216 bytes
2    ``RxDropFcs``       ``err`` set on the ``tlast`` beat
3    ``RxDropKeep``      ``tkeep`` not all ones before ``tlast``
4    ``RxDropKeepLast``  ``tkeep`` on ``tlast`` zero or not contiguous
5    ``RxDropNoSop``     beat without ``sop`` outside a frame
6    ``RxDropNoEop``     ``sop`` inside an open frame
7    ``RxDropBufFull``   no room in the port buffer
===  ==================  ====================================================

``PERR[c]`` counts the packets that left the parser with parse error ``c``
(``lgs_perr_e``), whatever policy was applied: truncated header 1, length below
minimum 2, length mismatch 3, stack too deep 4, budget exhausted 5 and parse
TCAM miss 6.

``TX_DROP[p][r]`` counts the frames of lane ``p`` that were not sent: ``r`` = 0
(``TxDropParse``) for a drop token from the parser, ``r`` = 1
(``TxDropAction``) for the drop flag set by an action without mirror.

``ECC_SBE`` and ``ECC_DBE`` count the corrected and the uncorrectable ECC
events reported by all stages, from packet, control and scrub reads. Several
events in one cycle are all counted.

Command FIFO
------------

A descriptor is four 32-bit words, written in order (word 0 first) to
``CMD_DATA``. The fourth write pushes the descriptor into the command FIFO of 16
entries. The first three writes always complete with OKAY. When the fourth write
finds the FIFO full, it completes with SLVERR, the descriptor is discarded,
``STATUS.CMD_OVF`` and ``IRQ_STATUS.CMD_OVF`` are set, and the next
``CMD_DATA`` write starts a new descriptor. Descriptors written later are
accepted as soon as there is room.

The command engine executes one descriptor at a time, in FIFO order, and
pushes exactly one response per descriptor into the response FIFO, in the same
order. The engine starts a descriptor only when the response FIFO has room, so
it waits while the response FIFO is full. A descriptor that waits for room
stays in the command FIFO and is counted in ``CMD_COUNT``. With 16 unread
responses, the command FIFO therefore takes 16 more descriptors, and the next
one is refused with SLVERR.

Descriptor encoding
~~~~~~~~~~~~~~~~~~~

Word ``k`` holds descriptor bits [32k+31:32k]. Word 0 is common to all
descriptors.

=====  ==========  ===========================================================
Bits   Field       Meaning
=====  ==========  ===========================================================
7:0    ``OPCODE``  operation (``lgs_opcode_e``)
15:8   ``TAG``     free for firmware, echoed in the response
19:16  ``STAGE``   target stage
24:20  ``COUNT``   argument slot (``OpArg``) or argument count (operations)
31:25  reserved
=====  ==========  ===========================================================

Word 1 holds the addressing fields of operations.

=====  ==========  ===========================================================
Bits   Field       Meaning
=====  ==========  ===========================================================
15:0   ``INDEX``   entry index
19:16  ``ARRAY``   stateful array
20     ``CLEAR``   clear after read (``OpCounterRead``)
23:21  reserved
28:24  ``TARGET``  configuration target (``OpCfgWrite``, ``lgs_cfg_target_e``)
31:29  reserved
=====  ==========  ===========================================================

Words 2 and 3 hold immediate values (``IMM_LO`` and ``IMM_HI``).

A field that the command table below does not list for an opcode is
reserved and must be zero. ``OPCODE``, ``TAG`` and ``COUNT`` are used by all
descriptors and are not reserved. ``OpArg`` uses words 1 to 3 as data. The
``STAGE`` field is reserved for ``OpArg``, ``OpCommit`` and configuration
writes to a target that is not per stage (``TARGET`` below 5). An unknown
``TARGET`` (above 9) is treated as per stage, so it gives StBadStage when
``STAGE`` is out of range and StBadArray otherwise. For ``OpExactInsert``,
``IMM_LO`` bits [31:8] are reserved.

=============  =====  ============================================
Opcode         Value  Operation
=============  =====  ============================================
OpArg          0x01   load one argument slot
OpCfgWrite     0x02   write a configuration entry into the shadow
OpCommit       0x03   make the shadow configuration active
OpExactInsert  0x04   insert a key into an exact table
OpExactDelete  0x05   delete a key from an exact table
OpTcamWrite    0x06   write a TCAM entry
OpRegRead      0x07   read a stateful register
OpRegWrite     0x08   write a stateful register
OpCounterRead  0x09   read a counter pair, optionally clearing it
OpMeterCfg     0x0A   configure a meter
OpExactSeed    0x0B   write the exact-table hash seeds
OpMeterRead    0x0C   read the buckets of a meter
=============  =====  ============================================

Argument buffer
~~~~~~~~~~~~~~~

Operands longer than a descriptor are passed in an argument buffer of 24 slots
of 96 bits. An ``OpArg`` descriptor with ``COUNT`` = ``s`` writes words 1, 2
and 3 into slot ``s`` as bits [31:0], [63:32] and [95:64] and marks the slot
valid. It is answered with StOk. A slot may be written again before it is
used.

Every other descriptor, including one with an unknown opcode, is an operation.
Its ``COUNT`` field names how many slots it uses, and it must be zero for an
operation without arguments. It uses slots 0 to ``COUNT`` - 1, and the argument
data of the operation is the concatenation of those slots, slot 0 in bits
[95:0], slot 1 in bits [191:96] and so on. Argument bits that an operation does
not use must be written as zero and are ignored. After an operation has been
answered, the whole buffer is cleared (no slot valid, not poisoned), whatever
its status.

An ``OpArg`` descriptor is rejected with StReserved when a reserved field is
non-zero, or with StBadIndex when ``COUNT`` is 24 or more. A rejected ``OpArg``
writes no slot and poisons the buffer. The next operation then fails with
StArgError, clears the buffer and changes nothing. An operation also fails
with StArgError when ``COUNT`` differs from the count that its opcode or target
requires, or when the set of valid slots differs from 0 to ``COUNT`` - 1.

Checks and error status
~~~~~~~~~~~~~~~~~~~~~~~

A descriptor is checked completely before anything is executed, and a
descriptor that fails a check changes nothing: no configuration beat, no
control slot, no table request and no commit are issued. The checks are made
in the order below and the first one that fails gives the status.

=====  ===============  ======  ==============================================
Order  Status           Value   Condition
=====  ===============  ======  ==============================================
1      StBadOpcode      6       the opcode is not in the table
2      StReserved       7       a reserved field is not zero
3      StBadStage       5       ``STAGE`` >= ``NUM_STAGES`` (stage operations)
4      StBadArray       12      ``ARRAY`` > 1 (register operations) or
                                ``TARGET`` > 9 (configuration write)
5      StBadIndex       4       ``INDEX`` or the ``OpArg`` slot out of range
6      StArgError       9       argument buffer poisoned or not as required
7      StBusy           8       ``OpCommit`` while a commit is in progress
=====  ===============  ======  ==============================================

The remaining status values come from the operation itself: StOk 0, StDup 1,
StFull 2, StMissing 3, StEccError 10 and StLocked 11.

Response FIFO
-------------

The response FIFO holds 16 responses. ``RSP_STATUS`` and ``RSP_DATA0`` to
``RSP_DATA3`` show the response at its head, and reading them has no side
effect. A write of any value to ``RSP_POP`` removes the head response. A pop
of an empty FIFO has no effect. When the FIFO is empty, all five registers
read zero.

``RSP_STATUS`` layout:

=====  ==========  ============================================================
Bits   Field       Meaning
=====  ==========  ============================================================
3:0    ``STATUS``  status code (``lgs_status_e``)
7:4    ``MOVES``   cuckoo moves of an ``OpExactInsert`` (0 to 8), else zero
15:8   ``OPCODE``  opcode byte of the descriptor (echoed as written)
23:16  ``TAG``     ``TAG`` of the descriptor
30:24  reserved    zero
31     ``VALID``   a response is present
=====  ==========  ============================================================

The data of the response is 128 bits, ``RSP_DATA0`` holding bits [31:0]. Data
is zero unless the command table gives it. A failed operation returns zero
data.

Commands
--------

The table lists, for each opcode, the fields that it uses, its argument count
``n`` and its response. Index limits are exclusive.

==============  ==================================  ====  ==========================
Opcode          Fields                              n     Status and data
==============  ==================================  ====  ==========================
OpArg           ``COUNT`` (slot), words 1 to 3      n/a   StOk
OpCfgWrite      ``STAGE``, ``TARGET``, ``INDEX``    note  StOk
OpCommit        none                                0     StOk, data [15:0] new
                                                          epoch
OpExactInsert   ``STAGE``, ``IMM_LO`` [7:0] action  2     StOk, StDup, StFull,
                index, ``IMM_HI`` action data             StEccError, ``MOVES``
OpExactDelete   ``STAGE``                           2     StOk, StMissing,
                                                          StEccError
OpExactSeed     ``STAGE``, ``IMM_LO`` seed A,       0     StOk, StLocked
                ``IMM_HI`` seed B
OpTcamWrite     ``STAGE``, ``INDEX``                2     StOk, StEccError
OpRegRead       ``STAGE``, ``ARRAY``, ``INDEX``     0     StOk, StEccError, data
                                                          [63:0] value
OpRegWrite      ``STAGE``, ``ARRAY``, ``INDEX``,    0     StOk, StEccError, data
                ``IMM_LO``, ``IMM_HI``                    [63:0] old value
OpCounterRead   ``STAGE``, ``INDEX``, ``CLEAR``     0     StOk, StEccError, data
                                                          [63:0] packets,
                                                          [127:64] bytes
OpMeterCfg      ``STAGE``, ``INDEX``                2     StOk, StEccError
OpMeterRead     ``STAGE``, ``INDEX``                0     StOk, StEccError, data
                                                          [31:0] committed
                                                          bucket, [63:32] peak
                                                          bucket
==============  ==================================  ====  ==========================

The argument count of ``OpCfgWrite`` is the chunk count of its target.

Any operation can also end with the check failures of the previous section.
StEccError means that the addressed word holds an uncorrectable error.

Configuration write
~~~~~~~~~~~~~~~~~~~

``OpCfgWrite`` writes one entry of a configuration target into the shadow copy
of its unit. The argument count must equal the number of 96-bit chunks of the
target, and ``INDEX`` must be in range. Chunk ``c`` is argument slot ``c``, and
chunk ``c`` holds bits [96c+95:96c] of the entry. The entry formats belong to
the units and are given in `Configuration entry formats`_. The control plane
passes the data through unchanged.

================  =====  ================  ======  ======  ======================
Target            Value  Unit              Stage   Index   Chunks
================  =====  ================  ======  ======  ======================
CfgParseEntry     0      parser            no      0-127   3
CfgParsePolicy    1      parser            no      0-255   1
CfgParseGlobal    2      parser            no      0       1
CfgDeparseHdrId   3      deparser          no      0-15    1
CfgDeparseGlobal  4      deparser          no      0       1
CfgXbarSelect     5      stage             yes     0-7     1
CfgHashCfg        6      stage             yes     0       2
CfgStagePolicy    7      stage             yes     0       1
CfgActionWord     8      stage             yes     0-255   24
CfgSaluProgram    9      stateful ALU      yes     0-7     3
================  =====  ================  ======  ======  ======================

For a ``CfgDeparseHdrId`` entry the header id of image byte 16 ``INDEX`` + ``i``
is in bits [6i+5:6i]. For a ``CfgXbarSelect`` entry the PHV byte number of key
byte 8 ``INDEX`` + ``i`` is in bits [9i+8:9i]. A ``CfgSaluProgram`` index is 4
``array`` + ``program``.

The chunks are sent on the internal configuration bus one per cycle in order,
and the response StOk is pushed after the last chunk has been sent. The write
reaches packets only at the next commit.

Commit and epochs
~~~~~~~~~~~~~~~~~

Each setting written by ``OpCfgWrite`` has a shadow copy and two banks. A
packet reads the bank given by bit 0 of the epoch number that it was admitted
with, from the parser to the deparser, and keeps that epoch even when a commit
happens while it is in flight.

``OpCommit`` makes the shadow active in three steps:

1. The stages and the deparser copy the shadow into the bank that no packet
   uses. The action words are copied one per cycle, so this step takes 258
   cycles (see the stage format document). The parser keeps admitting frames
   of the current epoch meanwhile, and those frames read the other bank.
2. The parser copies its own shadow into the bank that no frame uses, in one
   cycle, and keeps admitting frames of the current epoch.
3. Admission moves on to the new epoch, and the command answers StOk with
   the new epoch number in data bits [15:0].

When the engine is idle and the response FIFO has room, the load of step 1
reaches the stages and the deparser 5 cycles after the handshake of the fourth
``CMD_DATA`` write of the ``OpCommit``, step 2 starts 2 cycles after the last
cycle of their copy, and step 3 comes 2 cycles after step 2. Consecutive
commits return consecutive numbers, the first commit after reset returning 1.
Every frame admitted up to the cycle after step 3, including the frames
admitted during steps 1 and 2, is an old-epoch frame and uses the old
configuration in every unit, and every frame admitted later uses the new one.
The parser format document gives the exact cycle.

No step pauses admission, so a commit takes no admission slot. Old-epoch
frames that are still being parsed at step 3 go on with the old bank beside
the new-epoch frames. Old-epoch packets, drop tokens and punts keep their
epoch and their place in the order of their port, and can leave the parser
after new-epoch frames have been admitted.

After the switch the commit stays in progress (``STATUS.COMMIT_ACTIVE``) until
no packet of the previous epoch remains in the pipeline. Packets are counted
per bank from admission to the deparser (``INFLIGHT``). The engine executes
other commands in the meantime. An ``OpCommit`` that the engine starts while a
commit is in progress, from the start of that commit until its drain has
finished, is answered with StBusy and changes nothing. The next commit loads
the bank of the previous epoch, which the drain has freed. Because the engine
starts a descriptor only after it has answered the one before, a second
``OpCommit`` written right behind the first starts after the switch of the
first and is answered with StBusy unless the drain has finished by then.

Shadow writes issued while a commit is draining go to the shadow only and are
made active by the next commit.

Exact table operations
~~~~~~~~~~~~~~~~~~~~~~

The exact key is 128 bits. Slot 0 holds key bits [95:0] and slot 1 bits
[31:0] hold key bits [127:96]. Key byte ``i`` is key bits [8i+7:8i].

``OpExactInsert`` installs the key with the 8-bit action index and 32-bit action
data in the addressed stage. It answers StOk with the number of cuckoo moves
(0 to 8) in ``MOVES``, StDup when the key is already installed (nothing is
changed), StFull when neither a path of 8 moves nor the 8-entry stash can take
it (nothing is changed), or StEccError when a victim entry on the path holds an
uncorrectable error (nothing is changed). An insert completes within 64 cycles
of reaching the stage, at every scrub interval. While the stash holds keys, an
insert can also move one of them back into a way before it answers.

When the engine is idle and the response FIFO has room, the request of an exact
table operation reaches its stage 4 cycles after the handshake of the fourth
``CMD_DATA`` write. The response can be read by an ``RSP_STATUS`` read whose
address handshake comes 1 or more cycles after the stage answers. An insert
into a stage that accepts the request at once is therefore visible to a read
whose address handshake comes at most 69 cycles after that write handshake.

``OpExactDelete`` removes the key and answers StOk, or StMissing when the key is
not installed. When no clean copy of the key is found but one of its candidate
slots holds an uncorrectable error, the delete answers StEccError and writes
nothing, because the key may be in the damaged entry.

``OpExactSeed`` writes the two 32-bit seeds of the exact index hashes (seed A
from ``IMM_LO``, seed B from ``IMM_HI``). Way ``w`` of the table is indexed by
``crc_a`` [11:0], ``crc_a`` [23:12], ``crc_b`` [11:0] and ``crc_b`` [23:12] for
``w`` = 0 to 3, each reduced to the low log2(``EXACT_DEPTH``) bits, where
``crc_a`` is the zlib CRC-32 of key bytes 0 to 15 with seed A as the previous
CRC value and ``crc_b`` is the CRC-32 of key bytes 15 down to 0 with seed B.
The seeds are not part of the epoch banks and take effect at once. When the
table holds any entry the command answers StLocked and the seeds are not
changed, because the entries would become unreachable. Both seeds are zero
after reset.

Control slot operations
~~~~~~~~~~~~~~~~~~~~~~~

``OpTcamWrite``, ``OpRegRead``, ``OpRegWrite``, ``OpCounterRead``,
``OpMeterCfg`` and ``OpMeterRead`` travel down the pipeline as a control slot
and are executed by the addressed stage at the position a packet would take.

=============  ================  ============================================
Opcode         Index limit       Argument layout (argument data bits)
=============  ================  ============================================
OpTcamWrite    ``TCAM_ENTRIES``  [63:0] value, [127:64] mask, [135:128]
                                 action index, [167:136] action data, [168]
                                 valid
OpRegRead      ``SALU_DEPTH``    none
OpRegWrite     ``SALU_DEPTH``    none, the value is {``IMM_HI``, ``IMM_LO``}
OpCounterRead  1024              none
OpMeterCfg     512               [31:0] CIR, [63:32] CBS, [95:64] PIR,
                                 [127:96] PBS, [128] color aware
OpMeterRead    512               none
=============  ================  ============================================

A TCAM entry matches a key when ``(key & mask) == (value & mask)`` and its
valid bit is set. Writing an entry with the valid bit clear removes it.
``OpCounterRead`` with ``CLEAR`` returns the counts and clears both counters
atomically. ``OpMeterCfg`` fills both buckets. The meter and counter
semantics are those of the stage units.

Scrubber
--------

When ``SCRUB_INTERVAL`` is not zero, a scrub slot is issued every
``SCRUB_INTERVAL`` cycles. In a scrub slot each stage reads the entry at the
slot index of each of its ECC-protected RAMs (the index taken modulo the depth
of the RAM), writes back a corrected single-bit error and reports a double-bit
error. The index starts at zero after reset, increases by one with each scrub
slot and wraps from 16,383 to 0. Control slots of commands have priority over
scrub slots, so a scrub slot can be delayed, and at most one scrub slot waits
at a time. Writing ``SCRUB_INTERVAL`` restarts the interval count. The
scrubber is off after reset.

Each scrub slot takes the place of one frame at the parser output, so the
scrubber uses 1/``SCRUB_INTERVAL`` of the pipeline's slots, and an interval of
1 stops every frame. A command's control slot keeps five cycles from the slots
before and after it (see `Ordering`_), so a scrub that falls due within them
is delayed. A scrub that falls due while another one waits is not issued, and
the index counts issued slots only.

Interrupt
---------

``irq_o`` is a level interrupt, high while any enabled bit of ``IRQ_STATUS`` is
set. An uncorrectable ECC error in a packet, control or scrub read sets
``ECC_DBE``, and a descriptor discarded on a full command FIFO sets
``CMD_OVF``. For an uncorrectable error in a lookup, the packet sees a miss
with the error action of the stage.

Firmware calls
--------------

The calls of the firmware driver map onto descriptors as follows.

==========================================  ==================================
Call                                        Descriptors
==========================================  ==================================
``parser_entry(i, ...) -> OK | BAD_INDEX``  3 x ``OpArg``, ``OpCfgWrite``
                                            (CfgParseEntry, ``INDEX`` i, 3)
``exact_insert(stage, key, action, data)``  2 x ``OpArg`` (key), then
                                            ``OpExactInsert``, status and
                                            ``MOVES``
``exact_delete(stage, key)``                2 x ``OpArg``, ``OpExactDelete``
``tcam_write(stage, index, value, mask,``   2 x ``OpArg``, ``OpTcamWrite``
``action)``
``reg_read(stage, array, index)``           ``OpRegRead``, data [63:0]
``meter_cfg(stage, index, cir, ...)``       2 x ``OpArg``, ``OpMeterCfg``
``counter_read(stage, index, clear)``       ``OpCounterRead``, packets and
                                            bytes
``commit() -> epoch``                       ``OpCommit``, data [15:0]
==========================================  ==================================

Ordering
--------

The rules below give the outcome wherever two requests can meet on one
resource.

Descriptors execute one at a time in FIFO order, and each is answered before
the next one starts. A command therefore sees all effects of the commands
before it.

A control slot is placed between two packets at the parser output and keeps
that position through all stages. Its read, write, counter clear, meter
configuration or TCAM write takes effect exactly between the packets before it
and the packets after it. A register read returns the value after all packets
ahead of it and before any packet behind it, and a counter read with clear
returns the counts of the packets ahead and leaves those of the packets behind
in the cleared counter. The number of packets that pass before a control slot
is placed is not specified.

An exact insert or delete and the lookups of packets meet in the stage. A key
that is installed is never missed, also while it is being moved, and while the
table moves it from the stash back into a way, between commands or at the end
of an insert. A lookup during an insert or delete sees the table either before
or after that command, and which one is not specified. Lookups after the response has been pushed
sees the new table.

A shadow write that is answered before an ``OpCommit`` starts is part of that
commit. A shadow write that follows a commit reaches packets only at the next
commit. Packets admitted before the switch of a commit use the old
configuration to the end, and packets admitted after it use the new one.

An ``OpCommit`` that the engine starts while another commit is in progress is
answered with StBusy and changes neither the banks nor the epoch number.

An ``OpExactSeed`` while the table holds entries is answered with StLocked and
changes nothing.

A descriptor whose fourth word is written while the command FIFO is full is
discarded with SLVERR and sets the sticky flag. The descriptors before it are
executed normally, and later descriptors are accepted once there is room.

While the response FIFO is full the engine waits. No response is lost, and the
command FIFO fills up behind it.

A command's control slot is requested at the parser five cycles after the
request before it at the earliest, one more than the number of ports, and the
request after it comes five cycles later at the earliest. A scrub slot is
requested ``SCRUB_INTERVAL`` cycles after the scrub slot before it at the
earliest, and five cycles after it at a larger interval. At an interval of 1 a
scrub slot can therefore follow the one before it in the next cycle, and at an
interval of 5 or more the release of a frame at the parser output is delayed
by at most one control or scrub slot.
When a command control slot and a scrub slot are both waiting, the control slot
is sent first. A scrub slot reads the same entries as packets and control slots
in pipeline order, so a scrub write-back does not undo a write.

The AXI4-Lite read and write channels are independent. When a read and a write
are outstanding at the same time their order is free. The handshake of a write is the later of
its address and data handshakes, and every cycle count in this manual that
starts at a write handshake starts there. Firmware must wait for
the write response of ``RSP_POP`` before it reads the next response.

A counter clear by a register write and an event in the same cycle leave the
counter at one. A write of one to an ``IRQ_STATUS`` or ``STATUS.CMD_OVF`` bit
and its event in the same cycle leave the bit set.

Simulation backdoor
-------------------

The simulation models of the RAM wrappers keep their words in an array
``mem_q`` that a testbench can read and write, which is used to plant ECC
errors. The table gives the arrays of the ECC-protected tables of stage ``s``,
relative to ``lgs_top``. In the macro build the arrays do not exist.

====================  ==================================================================  ==============
Table                 Array                                                               Word address
====================  ==================================================================  ==============
Exact way ``w``       ``g_stage[s].u_stage.u_exact.g_way[w].u_ram.mem_q``                  slot
Action copy ``c``     ``g_stage[s].u_stage.u_action.u_mem.g_copy[c].u_copy.u_ram.mem_q``   action index
Stateful array ``a``  ``g_stage[s].u_stage.g_salu[a].u_salu.u_ram.mem_q``                  register index
Counters              ``g_stage[s].u_stage.u_cntmtr.u_cnt.u_ram.mem_q``                    counter index
Meters                ``g_stage[s].u_stage.u_cntmtr.u_mtr.u_ram.mem_q``                    meter index
====================  ==================================================================  ==============

Action copy 0 is the shadow, copies 1 and 2 are banks 0 and 1. Flipping one
bit of a stored word plants a correctable error. Flipping bits 0 and 1 of a
stored word plants an uncorrectable one, because bits 0 and 1 always belong to
the same SECDED codeword.

The top-level simulation builds verilate ``lgs_stage`` once, as a model that
every stage instance shares. The arrays below ``u_stage`` are then reached
from the root ``g_stage[s].u_stage.<model>`` instead of ``lgs_top``, where the
model name is chosen by Verilator and written into the build's hierarchy
arguments.

Configuration entry formats
---------------------------

.. include:: formats/parser.rst

.. include:: formats/deparser.rst

.. include:: formats/stage.rst

.. include:: formats/exact.rst

.. include:: formats/stateful.rst
