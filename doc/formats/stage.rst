Match-action stage
==================

A stage (``lgs_stage``) takes one slot per cycle from the previous stage and
hands it to the next one exactly 16 cycles later, whatever its kind and whether
its lookups hit or miss. Inside, ``lgs_xbar_hash`` builds a 64-byte key and its
hashes, ``lgs_exact`` and ``lgs_tcam`` look the key up in parallel, the match
resolution picks an action index and 32 bits of action data, and ``lgs_action``
reads the action word and applies it to the PHV. The two stateful arrays
(``lgs_salu``) and the counters and meters (``lgs_cntmtr``) are started by the
action word and write their results into the PHV after the operations. The PHV
waits in a delay line while all of this happens.

Every setting below that a slot reads has a shadow copy and two banks. A slot
reads the bank given by its ``meta.epoch``, and a commit copies the shadow into
the bank named by ``commit.bank``.

Pipeline
--------

Cycle ``t`` is the cycle in which the slot is on ``slot_i``. The slot is on
``slot_o`` in cycle ``t+16``. The stages are chained directly, so stage 0 has a
slot on ``slot_i`` in the cycle in which the parser puts it on its ``slot_o``,
and every later stage in the cycle in which the stage before it puts it on
``slot_o``.

======  =====================================================================
Cycle   Step
======  =====================================================================
t       key bytes selected from the PHV
t+1     byte mask, partial CRCs of the programmable hashes, exact index pair
t+2     programmable hashes combined
t+3     exact lookup presented, exact scrub step requested
t+5     TCAM lookup or TCAM write
t+7     match resolution, action RAM read (packet or scrub)
t+8     SECDED decode of the action word
t+9     error word substitution, operand and stateful index selection, scrub
        write-back
t+10    field extraction, stateful and counter requests, control operations
t+11    operations computed
t+12    fields inserted into their destination containers, header valid bits
t+13    operations of lower slots naming the same container discarded
t+14    containers written back
t+15    stateful results and control results written
t+16    slot on ``slot_o``
======  =====================================================================

Both lookups answer in ``t+7``. The stateful arrays answer in ``t+13`` and
their results are held until the counters and meters answer in ``t+15``. They
are written into the PHV by the stage's output register, not by
``lgs_action``, so that every output of ``lgs_action`` comes from a flop. The
meter colour needs five cycles after its request (RAM read, SECDED, refill
product, clamp and bucket update), which makes the stage two cycles longer
than the 14 cycles of the architecture's budget. The end-to-end latency at
eight stages stays within its 200-cycle limit.

Only packets (``SlotPkt``) look up, read an action word and start stateful
units. Drop tokens (``SlotDrop``) and punts (``SlotPunt``) pass untouched and
change no state. Empty cycles (``SlotNone``) pass as they are. Control and scrub
slots are described in `Control slots`_ and `Scrub slots`_.

Key and hashes
--------------

PHV byte numbers
~~~~~~~~~~~~~~~~

The key selection addresses the PHV in bytes. Containers are numbered with the
most significant byte first.

==========  ==================================================
Number n    PHV byte
==========  ==================================================
0 to 63     B\ ``n``
64 to 191   H\ ``(n-64)/2``, bits [15:8] for even n, [7:0] for odd n
192 to 447  W\ ``(n-192)/4``, byte ``(n-192) % 4`` counted from bits [31:24]
448 to 511  constant zero
==========  ==================================================

Header image byte ``k`` is PHV byte ``192+k``.

Key selection (CfgXbarSelect)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The key has 64 bytes. Entry ``j`` (0 to 7, one chunk) gives the PHV byte numbers
of key bytes ``8j`` to ``8j+7``.

=======  ===============================================================
Bits     Field
=======  ===============================================================
9i+8:9i  PHV byte number of key byte ``8j+i``, ``i`` from 0 to 7
95:72    reserved, ignored
=======  ===============================================================

Key byte ``i`` is called ``k[i]`` below.

Hash configuration (CfgHashCfg)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One entry (index 0) of two chunks.

========  ==========  ==============================================
Bits      Field       Meaning
========  ==========  ==============================================
31:0      ``seed0``   seed of ``hash0``
63:32     ``seed1``   seed of ``hash1``
127:64    ``mask``    bit ``i`` set includes key byte ``i``
191:128   reserved    ignored
========  ==========  ==============================================

Let ``m[i]`` be ``k[i]`` when mask bit ``i`` is set and zero otherwise. Both hashes
are CRC-32 with the zlib polynomial and bit order, the seed being passed as the
previous CRC value:

* ``hash0 = zlib.crc32(bytes([m[0], m[1], ..., m[63]]), seed0)``
* ``hash1 = zlib.crc32(bytes([m[63], m[62], ..., m[0]]), seed1)``

Masked-out bytes are hashed as zero bytes, so the message is always 64 bytes
long.

Exact and TCAM keys
~~~~~~~~~~~~~~~~~~~

The exact key is ``k[0]`` to ``k[15]``, with ``k[i]`` in key bits [8i+7:8i]. The
mask does not apply to it. The exact index pair uses the seeds of the exact
table, which are not banked:

* ``crc_a = zlib.crc32(bytes([k[0], ..., k[15]]), seed_a)``
* ``crc_b = zlib.crc32(bytes([k[15], ..., k[0]]), seed_b)``

The TCAM key is the 64-bit value ``int.from_bytes(bytes(k[16:24]), "big")``, so
``k[16]`` is in bits [63:56] and ``k[23]`` in bits [7:0]. For example, an IPv4
address selected into ``k[16]`` to ``k[19]`` appears in TCAM key bits [63:32] in
its usual numeric form.

TCAM
----

The TCAM holds ``TCAM_ENTRIES`` entries in flops. An entry is written whole by
``CtrlTcamWrite`` with the operand layout below, and a lookup sees every entry
either entirely before or entirely after a write.

========  ==========  ==============================================
Bits      Field       Meaning
========  ==========  ==============================================
63:0      ``value``   compared key bits
127:64    ``mask``    bit set means the key bit is compared
135:128   ``action``  action index
167:136   ``data``    action data
168       ``valid``   entry takes part in lookups
========  ==========  ==============================================

Entry ``e`` matches key ``K`` when it is valid and ``(K & mask) == (value &
mask)``. The matching entry with the lowest index wins. All entries are invalid
after reset.

Match resolution
----------------

Stage policy (CfgStagePolicy)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One entry (index 0) of one chunk.

=======  ====================  ================================================
Bits     Field                 Meaning
=======  ====================  ================================================
31:0     ``default_data``      action data on a miss
39:32    ``default_action``    action index on a miss
71:40    ``error_data``        action data on an uncorrectable exact lookup
79:72    ``error_action``      action index on an uncorrectable exact lookup
80       ``tcam_first``        the TCAM wins when both tables hit
81       ``exact_off``         exact results are ignored
82       ``tcam_off``          TCAM results are ignored
95:83    reserved              ignored
=======  ====================  ================================================

Resolution
~~~~~~~~~~

Let ``eh`` be the clean exact hit, ``ed`` the exact uncorrectable flag and
``th`` the TCAM hit, each forced to zero when its table is switched off. The
first row that applies gives the action index and data.

==========================  ======================================
Condition                   Action index and data
==========================  ======================================
``eh`` and ``th``           TCAM entry if ``tcam_first``, else exact entry
``eh``                      exact entry
``th``                      TCAM entry
``ed``                      ``error_action``, ``error_data``
otherwise                   ``default_action``, ``default_data``
==========================  ======================================

A clean TCAM hit is used even when the exact lookup read an uncorrectable
entry. The event for the uncorrectable exact entry is reported by
``lgs_exact`` itself.

Action word (CfgActionWord)
---------------------------

There are 256 action words of 2,304 bits, written as 24 chunks (index 0 to
255). The word is written into the shadow RAM in the cycle after its last chunk.
The RAM adds 10 SECDED check bits to each of the nine 256-bit segments of the
word, so a RAM word holds 2,394 bits. A word is uncorrectable when any segment
is. An all-zero word does nothing.

=============  ===============  ============================================
Bits           Field            Meaning
=============  ===============  ============================================
60s+59:60s     ``op[s]``        operation slot ``s``, 0 to 31
1983:1920      ``hdr_set``      header valid bits to set
2047:1984      ``hdr_clear``    header valid bits to clear
2095:2048      ``salu[0]``      controls of stateful array 0
2143:2096      ``salu[1]``      controls of stateful array 1
2207:2144      ``cntmtr``       controls of the counters and meters
2303:2208      reserved         ignored
=============  ===============  ============================================

Container ids
~~~~~~~~~~~~~

Operations and controls name a container with an 8-bit id. Bits [7:6] give the
class and bits [5:0] the index.

======  ==========  =======================================================
Class   Container   Read value
======  ==========  =======================================================
0       B\ ``i``    8-bit container, zero-extended to 32 bits
1       H\ ``i``    16-bit container, zero-extended
2       W\ ``i``    32-bit container
3       none        zero, and a write to it is discarded
======  ==========  =======================================================

Operations
~~~~~~~~~~

Each operation slot is 60 bits.

========  ==============  =====================================================
Bits      Field           Meaning
========  ==============  =====================================================
3:0       ``opcode``      operation, below
11:4      ``dst``         destination container id
16:12     ``lsb``         lowest bit of the destination field
21:17     ``width_m1``    field width minus one (``w`` = ``width_m1`` + 1)
24:22     ``src_kind``    source of operand B, below
56:25     ``src``         source operand field
59:57     reserved        ignored
========  ==============  =====================================================

Operand B is built from ``src`` as given by ``src_kind``. ``S`` = ``src`` [12:8]
is the shift of the source.

========  =================  ==============================================
Kind      Name               Operand B (32 bits, before truncation)
========  =================  ==============================================
0         ``SrcContainer``   container ``src`` [7:0] read value ``>> S``
1         ``SrcActionData``  action data ``>> S``
2         ``SrcImmediate``   ``src`` [31:0]
3         ``SrcHash0``       ``hash0 >> S``
4         ``SrcHash1``       ``hash1 >> S``
5 to 7    reserved           zero
========  =================  ==============================================

Let ``M = 2**w - 1``, ``A = (dst read value >> lsb) & M`` (bits above the
container width read as zero), ``Bf`` the 32-bit operand B, ``B = Bf & M`` and
``n = Bf & 63``. The result ``r`` is computed as below and then reduced to
``r & M``, so every arithmetic operation wraps modulo ``2**w``.

======  ===========  ===============================
Code    Name         Result ``r``
======  ===========  ===============================
0       ``AluNop``   no write
1       ``AluSet``   ``B``
2       ``AluAdd``   ``A + B``
3       ``AluSub``   ``A - B``
4       ``AluAnd``   ``A & B``
5       ``AluOr``    ``A | B``
6       ``AluXor``   ``A ^ B``
7       ``AluNot``   ``~B``
8       ``AluShl``   ``A << n`` (zero for ``n`` of 32 or more)
9       ``AluShr``   ``A >> n``
10      ``AluMin``   ``min(A, B)``, unsigned
11      ``AluMax``   ``max(A, B)``, unsigned
12-15   reserved     no write
======  ===========  ===============================

A copy is ``AluSet`` with ``SrcContainer``, and a hash-to-field is ``AluSet``
with ``SrcHash0`` or ``SrcHash1``. A field of ``w`` bits can be filled from any
bit position of its source through ``S``.

The result bits ``r`` [i] go to bits ``lsb + i`` of the destination container
for every ``i`` below ``w`` with ``lsb + i`` below the container width. Higher
bits are discarded, so a field never wraps into the next container.

Every operation reads the PHV as it entered the stage, and none sees the
result of another. An operation names its destination container when its
opcode is 1 to 11 and the class of ``dst`` is not 3, so a no-op or a write to
class 3 names nothing.

The operations are merged per container. The new value of a container is its
input value with the field of the highest slot that names it inserted. The
operations of lower slots that name the same container are discarded, even
where their fields do not overlap. A container that no slot names keeps its
input value. For example, if slot 3 sets bits [7:0] of W9 and slot 8 sets bits
[15:8] of W9, W9 leaves with its input bits [7:0] and the field of slot 8. Any
slot can name any container, so one word can change 32 containers of one
class. A model computes the inserted value of every naming slot from the
input PHV and writes them in slot order 0 to 31, so the last write to a
container stands.

Header valid bits
~~~~~~~~~~~~~~~~~

The outgoing ``meta.hdr_valid`` is ``(hdr_valid & ~hdr_clear) | hdr_set``, so a
bit that is both cleared and set ends up set.

Index sources
~~~~~~~~~~~~~

The stateful arrays, counters and meters take their index from a 15-bit index
select.

========  ===========  ======================================================
Bits      Field        Meaning
========  ===========  ======================================================
1:0       ``kind``     0 ``hash0``, 1 ``hash1``, 2 container, 3 action data
9:2       ``cnt``      container id, for kind 2
14:10     ``shift``    right shift of the source value
========  ===========  ======================================================

The index is ``(source >> shift) & (depth - 1)``, with the depth of the unit
addressed (``SALU_DEPTH``, 1,024 counters, 512 meters).

Stateful array controls
~~~~~~~~~~~~~~~~~~~~~~~

``salu[a]`` starts one operation on stateful array ``a``.

========  ==============  ====================================================
Bits      Field           Meaning
========  ==============  ====================================================
0         ``enable``      the array runs for this packet
2:1       ``program``     program 0 to 3 of the array (CfgSaluProgram)
17:3      ``index``       index select
25:18     ``opnd0``       container id of PHV operand 0
33:26     ``opnd1``       container id of PHV operand 1
34        ``out_en``      write the array output into the PHV
42:35     ``out_dst``     container id that receives the output
47:43     reserved        ignored
========  ==============  ====================================================

An operand is the read value of its container in the PHV as it entered the
stage, like every container that an index select or ``color_src`` names, so no
operation of the same word changes them. Class 3 selects the action data of
the entry instead. The programs themselves are described with the stateful
array.

Counter and meter controls
~~~~~~~~~~~~~~~~~~~~~~~~~~

========  ==============  ====================================================
Bits      Field           Meaning
========  ==============  ====================================================
0         ``cnt_en``      count the packet (one packet, ``meta.frame_len`` bytes)
15:1      ``cnt_index``   index select of the counter pair
16        ``mtr_en``      meter the packet at ``meta.ts_pipe``
31:17     ``mtr_index``   index select of the meter
39:32     ``color_src``   container whose bits [1:0] are the input color
40        ``color_en``    write the meter color into the PHV
48:41     ``color_dst``   container id that receives the color
63:49     reserved        ignored
========  ==============  ====================================================

A class 3 ``color_src`` gives green. The input color is used only by meters
configured as color aware. Colors are 0 green, 1 yellow and 2 red.

Stateful results
~~~~~~~~~~~~~~~~

The stateful results are written after the operations, so they win over any
operation on the same bits. Each result is written into the whole destination
container, zero-extended or truncated to its width, in this order (a later
write wins):

1. output of stateful array 0, when ``salu[0].enable`` and ``salu[0].out_en``
2. output of stateful array 1, when ``salu[1].enable`` and ``salu[1].out_en``
3. meter color, when ``mtr_en`` and ``color_en``

An output aimed at a class 3 container is discarded.

Error word
~~~~~~~~~~

When the action word read for a packet has an uncorrectable error, the stage
applies the error word of the packet's bank instead, that is the word with
index ``error_action`` of the bank's stage policy as it was at the last commit
of that bank. The error word is held in flops, loaded during the commit from
the shadow RAM, and is all zero after reset. The action data stays that of the
resolution.

Control slots
-------------

A control slot is executed only by the stage given in ``meta.ctrl.stage``. It
takes the unit port that a packet would use in the same cycle, so it is ordered
exactly between the slots before and after it. Its operand is in W0 to W7
(operand bits [31:0] in W0). The result goes to W8 to W11 (result bits [31:0] in
W8) and the status to ``meta.ctrl.status`` in cycle ``t+15``. Other stages pass
the slot untouched.

=================  ======  ===========================  =====================================
Operation          Cycle   Unit                         Result
=================  ======  ===========================  =====================================
``CtrlTcamWrite``  t+5     ``lgs_tcam`` entry           zero, ``StOk``
``CtrlRegRead``    t+10    stateful array ``array``     [63:0] value, status of the array
``CtrlRegWrite``   t+10    stateful array ``array``     [63:0] old value, status of the array
``CtrlCntRead``    t+10    ``lgs_cntmtr``               [127:0] counts, status of the unit
``CtrlMeterCfg``   t+10    ``lgs_cntmtr``               zero, status of the unit
``CtrlMeterRead``  t+10    ``lgs_cntmtr``               [63:0] buckets, status of the unit
other              none    none                         zero, ``StBadOpcode``
=================  ======  ===========================  =====================================

Result bits not given by the unit are zero. The index is taken modulo the
depth of the addressed unit.

Scrub slots
-----------

Every stage executes every scrub slot at index ``meta.ctrl.index``.

* ``lgs_exact`` gets a scrub step at ``t+3``.
* The three action RAM copies (shadow, bank 0 and bank 1) are read at word
  ``index % 256`` in ``t+7``. Every copy with a single-bit error is written
  back corrected in ``t+9`` through its own write port, so one scrub slot
  corrects all three copies of a word. A copy with a double-bit error is
  reported and never written back. A packet read of the same copy and word
  in ``t+8`` or ``t+9`` reads the stored word and reports its error again,
  and a read from ``t+10`` reads the corrected word.
* Both stateful arrays and ``lgs_cntmtr`` get ``CtrlScrub`` at ``t+10``.

While a commit load is in progress, neither the shadow nor the bank being
loaded is read. A write-back is dropped when the write port of its copy is
taken in ``t+9`` by a configuration write, a commit load or the sweep, or when
the same word of the copy was written in ``t+7`` or ``t+8``, so a write-back
never undoes a write. A bank word whose write-back meets its commit load or
the sweep is replaced by that load or sweep. The only damaged word left behind
is a shadow word whose write-back met a configuration write of another word.
It is corrected by the next pass, and a commit before that pass writes it
corrected into the bank (see `Commit`_). The scrub slot itself leaves the stage
unchanged.

ECC events
----------

The stage has 15 event sources, and each raises at most one event per cycle.
``ecc_sum_o`` summarizes every event of a cycle in the next cycle, so no event
is lost. It holds the number of corrected events (``sbe``), the number of
uncorrectable events (``dbe``) and, when ``dbe`` is not zero, the unit and
index of the uncorrectable event of the highest source (``dbe_valid``,
``dbe_unit``, ``dbe_index``). The sources are numbered as follows:

=======  ====================================  ==============
Source   RAM                                   ``unit``
=======  ====================================  ==============
0 to 3   exact ways 0 to 3, lookup port        ``EccExact``
4 to 7   exact ways 0 to 3, engine port        ``EccExact``
8 to 10  action copies 0 to 2                  ``EccAction``
11       stateful array 0                      ``EccSalu0``
12       stateful array 1                      ``EccSalu1``
13       counters                              ``EccCounter``
14       meters                                ``EccMeter``
=======  ====================================  ==============

The action RAM reports an event for every packet or scrub read with an error,
with ``unit`` = ``EccAction``. A packet read reports the bank copy of its epoch.

================  ==========================================================
Field             Value
================  ==========================================================
``index`` 7:0     word
``index`` 9:8     copy (0 shadow, 1 bank 0, 2 bank 1)
``index`` 15:10   zero
================  ==========================================================

Commit
------

On ``commit.load`` the key selection, the hash configuration and the stage
policy are copied from the shadow into bank ``commit.bank`` in the same cycle.
The action words are copied one per cycle from the shadow RAM into the bank
RAM, each decoded and encoded again on the way, and ``commit_busy_o`` is high
from the cycle after the load pulse until the last word has been written, 258
cycles in all. The stateful arrays copy their programs in the same period and
add their own busy. A single-bit error in the shadow word is corrected in the
bank word. A segment with an uncorrectable error is written with two of its
check bits inverted, so the error stays detectable in the bank. The load
reports no ECC event, and the shadow word keeps its error until a scrub slot
corrects it.

Reset and initialization
------------------------

The banks and shadows of the flop settings, the TCAM and the error words are
cleared by reset. The three action RAM copies are then written with all-zero
words, one word per cycle in all copies together (256 cycles). ``init_done_o``
is asserted when this sweep has finished and ``lgs_exact``, both stateful arrays
and ``lgs_cntmtr`` report theirs. It stays high until the next reset. No slot
may arrive before it is asserted.

Ports
-----

===================  ===  =================  =====================================
Port                 Dir  Type               Description
===================  ===  =================  =====================================
``stage_i``          in   4                  stage number, tied at the top level
``slot_i``           in   ``lgs_slot_t``     slot from the previous stage
``slot_o``           out  ``lgs_slot_t``     slot to the next stage, 16 cycles later
``cfg_i``            in   ``lgs_cfg_wr_t``   configuration bus
``commit_i``         in   ``lgs_commit_t``   commit load and switch
``commit_busy_o``    out  1                  a commit load is in progress
``tbl_req_valid_i``  in   1                  exact table request
``tbl_req_i``        in   ``lgs_tbl_req_t``  exact table operation
``tbl_req_ready_o``  out  1                  exact table request accepted
``tbl_rsp_o``        out  ``lgs_tbl_rsp_t``  exact table response
``ecc_sum_o``        out  ``lgs_ecc_sum_t``  ECC events of the previous cycle
``init_done_o``      out  1                  sweep of every table finished
===================  ===  =================  =====================================

The parameters are ``EXACT_DEPTH``, ``TCAM_ENTRIES`` and ``SALU_DEPTH``.
