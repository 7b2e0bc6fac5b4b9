Stateful units
==============

Each stage holds two stateful ALU arrays (``lgs_salu``, arrays 0 and 1) and one
counter and meter unit (``lgs_cntmtr``). All three perform one read-modify-write
per cycle on a one-read-one-write RAM protected by SECDED. Every in-flight write
is forwarded by index, so each RAM always equals the result of executing its
packets and control operations one at a time, in pipeline order. Control
operations (register read and write, counter read, meter configuration and read,
scrub) enter in the cycle position of a packet and are ordered exactly between
the packets around them.

Stateful ALU
------------

An array holds ``SALU_DEPTH`` registers of 64 bits. A register is read as two
32-bit halves, ``lo`` (bits 31:0) and ``hi`` (bits 63:32). After reset every
register is zero.

A packet request names a program (``req_prog_i``, 0 to 3), an index and two
32-bit operands taken from the PHV (``req_opnd_i[0]`` and ``req_opnd_i[1]``).
The program is read from the configuration bank of the packet's epoch
(``req_epoch_i``). With ``old`` the register value before the packet, the
packet performs:

#. Comparisons 0 and 1 each give one bit ``c0`` and ``c1``.
#. The comparison bits select update ``u = 2*c1 + c0``.
#. Update ``u`` computes the new ``lo`` and ``hi`` halves and the output value.
#. The new value ``{hi, lo}`` is stored and the output value is returned on
   ``out_value_o``.

All arithmetic is modulo 2^32, and the two halves never carry into each
other.

Program entry
~~~~~~~~~~~~~

Programs are written with the configuration target ``CfgSaluProgram``. The
entry index is ``array*4 + program`` (0 to 7) and the entry takes 3 chunks.
Entry bit ``i`` is bit ``i mod 96`` of chunk ``i / 96``. Bits 198 to 287 are
ignored.

=========  ======  ===========  ===============================================
Bits       Width   Field        Meaning
=========  ======  ===========  ===============================================
31:0       32      ``cconst0``  constant of comparison 0
63:32      32      ``cconst1``  constant of comparison 1
95:64      32      ``k0``       update constant K0
127:96     32      ``k1``       update constant K1
130:128    3       ``func0``    function of comparison 0
133:131    3       ``asel0``    operand A of comparison 0
136:134    3       ``bsel0``    operand B of comparison 0
139:137    3       ``func1``    function of comparison 1
142:140    3       ``asel1``    operand A of comparison 1
145:143    3       ``bsel1``    operand B of comparison 1
158:146    13      ``upd0``     update 0 (``c1 = 0``, ``c0 = 0``)
171:159    13      ``upd1``     update 1 (``c1 = 0``, ``c0 = 1``)
184:172    13      ``upd2``     update 2 (``c1 = 1``, ``c0 = 0``)
197:185    13      ``upd3``     update 3 (``c1 = 1``, ``c0 = 1``)
=========  ======  ===========  ===============================================

Within an update field the bits are:

======  =====  ==========  =====================================
Bits    Width  Field       Meaning
======  =====  ==========  =====================================
2:0     3      ``lo_op``   operation producing the new ``lo``
4:3     2      ``lo_src``  source operand of ``lo_op``
7:5     3      ``hi_op``   operation producing the new ``hi``
9:8     2      ``hi_src``  source operand of ``hi_op``
12:10   3      ``out``     output value
======  =====  ==========  =====================================

Comparisons
~~~~~~~~~~~

Each comparison evaluates ``A func B`` on two 32-bit values chosen by its
operand selects. Both selects use one encoding.

=====  ============================================
Value  Operand
=====  ============================================
0      ``old.lo``
1      ``old.hi``
2      ``req_opnd_i[0]``
3      ``req_opnd_i[1]``
4-7    the comparison's own constant (``cconstN``)
=====  ============================================

=====  ===========  ======================================
Value  Function     Result bit
=====  ===========  ======================================
0      ``never``    0
1      ``always``   1
2      ``eq``       A == B
3      ``ne``       A != B
4      ``ltu``      A < B, unsigned
5      ``geu``      A >= B, unsigned
6      ``lts``      A < B, two's complement
7      ``ges``      A >= B, two's complement
=====  ===========  ======================================

Updates
~~~~~~~

``lo_op`` computes the new ``lo`` from ``old.lo`` and the source ``S`` named
by ``lo_src``. ``hi_op`` does the same for ``hi`` from ``old.hi``.

=====  ========  ===========================
Value  Op        New half
=====  ========  ===========================
0      ``keep``  old
1      ``set``   S
2      ``add``   (old + S) mod 2^32
3      ``sub``   (old - S) mod 2^32
4      ``min``   min(old, S), unsigned
5      ``max``   max(old, S), unsigned
6      ``or``    old | S
7      ``and``   old & S
=====  ========  ===========================

=====  ==================
Value  Source ``S``
=====  ==================
0      ``req_opnd_i[0]``
1      ``req_opnd_i[1]``
2      ``k0``
3      ``k1``
=====  ==================

=====  =================================
Value  Output value (``out``)
=====  =================================
0      ``old.lo``
1      ``old.hi``
2      new ``lo``
3      new ``hi``
4      ``k0``
5      ``k1``
6      ``2*c1 + c0`` (zero-extended)
7      zero
=====  =================================

A program that is all zero (the value after reset) leaves the register
unchanged and outputs ``old.lo``.

Configuration banks
~~~~~~~~~~~~~~~~~~~

The array keeps a shadow copy of its four programs and two banks. Configuration
beats with ``index[2]`` equal to the array number write the shadow entry
``index[1:0]``, chunk by chunk. A ``commit.load`` pulse copies the whole shadow
into bank ``commit.bank`` in the following cycle, during which
``commit_busy_o`` is asserted for that one cycle only. A configuration beat
received in the cycle of the copy reaches the shadow only. Shadow and banks
reset to zero.

Control operations
~~~~~~~~~~~~~~~~~~

==================  ============================  =========================================
Operation           Effect                        ``ctl_rdata_o``
==================  ============================  =========================================
``CtrlRegRead``     none                          old value
``CtrlRegWrite``    register = ``ctl_wdata_i``    old value
``CtrlScrub``       corrects a single-bit error   old value
==================  ============================  =========================================

``ctl_rvalid_o`` is asserted for every control operation, scrub included.
``ctl_status_o`` is ``StOk``, or ``StEccError`` when the old value carries a
double-bit error, in which case ``ctl_rdata_o`` is zero. A register write
always takes effect and repairs the word.

Counters
--------

``lgs_cntmtr`` holds 1,024 counter pairs. A pair is a 64-bit packet count and a
64-bit byte count, both zero after reset. A packet request with ``cnt_en_i``
adds 1 to the packet count and ``bytes_i`` to the byte count of pair
``cnt_index_i``, modulo 2^64.

``CtrlCntRead`` reads pair ``ctl_index_i[9:0]`` and returns the packet count in
``ctl_rdata_o[63:0]`` and the byte count in ``ctl_rdata_o[127:64]``. With
``ctl_clear_i`` both counts are set to zero in the same operation, so every
packet is counted once across consecutive reads. A read of a pair
with a double-bit error returns zero with ``StEccError``. A clear still writes
zero with valid check bits, so it repairs the pair.

Each RAM word holds the pair as two 72-bit SECDED code words, the low halves
(packets 31:0 and bytes 31:0) in one and the high halves in the other. An
uncorrectable error in either code word counts as a double-bit error of the
pair.

Meters
------

``lgs_cntmtr`` holds 512 two-rate three-color meters that follow RFC 2698
(A Two Rate Three Color Marker), in the integer arithmetic given here.

Units
~~~~~

Time is the pipeline time ``time_i``, a 32-bit clock cycle count that rises in
pipeline order. It must carry the slot's pipeline time for packet, control and
scrub requests. Rates are in units of 2^-16 bytes per cycle (at 600 MHz, one
unit is about 73 kbit/s, and the largest rate is 65,536 bytes per cycle). Bucket
sizes ``cbs`` and ``pbs`` are in bytes. Bucket levels ``tc`` and ``tp`` are kept
in units of 2^-16 bytes, 48 bits wide.

======  =====  ==========================================
Field   Width  Meaning
======  =====  ==========================================
cir     32     committed rate, 2^-16 bytes per cycle
cbs     32     committed burst size, bytes
pir     32     peak rate, 2^-16 bytes per cycle
pbs     32     peak burst size, bytes
aware   1      color-aware mode
tc      48     committed bucket, 2^-16 bytes
tp      48     peak bucket, 2^-16 bytes
last    32     pipeline time of the last update
======  =====  ==========================================

Packet update
~~~~~~~~~~~~~

A packet request with ``mtr_en_i`` updates meter ``mtr_index_i`` with the
packet length ``B = bytes_i`` and the input color ``color_in_i`` (0 green,
1 yellow, 2 and 3 red). Colors on ``color_o`` are 0 green, 1 yellow and 2 red.
The update is, in Python integers::

    e  = (time - last) % 2**32
    tc = min(tc + e * cir, cbs << 16)
    tp = min(tp + e * pir, pbs << 16)
    last = time
    b  = B << 16
    if (aware and color_in >= 2) or tp < b:
        color = 2
    elif (aware and color_in == 1) or tc < b:
        color = 1
        tp -= b
    else:
        color = 0
        tp -= b
        tc -= b

The elapsed time is taken modulo 2^32, so a meter that was idle for 2^32
cycles or more (about 7.2 s at 600 MHz) is refilled for less than the whole
gap. The scrub refills every meter it visits (see below), and a scrub interval
that visits each meter at least once in 2^32 cycles avoids the wrap.

Configuration and read
~~~~~~~~~~~~~~~~~~~~~~

``CtrlMeterCfg`` writes meter ``ctl_index_i[8:0]`` from ``ctl_wdata_i``:
``cir`` in bits 31:0, ``cbs`` in 63:32, ``pir`` in 95:64, ``pbs`` in 127:96 and
``aware`` in bit 128. Both buckets are set full (``tc = cbs << 16``,
``tp = pbs << 16``) and ``last`` is set to ``time_i`` of the control slot. The
configuration always takes effect and repairs the word. The result is zero.

``CtrlMeterRead`` applies the packet update with ``B = 0`` in color-blind mode,
which refills both buckets to ``time_i`` and changes nothing else, and returns
``tc >> 16`` in ``ctl_rdata_o[31:0]`` and ``tp >> 16`` in ``ctl_rdata_o[63:32]``.
Because refills saturate, an extra refill in between never changes the colors
of later packets.

After reset every meter is zero. Both of its buckets are empty and never
refill, so it colors every packet red until it is configured.

Scrub
-----

A scrub request (``CtrlScrub``) reads register ``ctl_index_i`` of each
``lgs_salu`` array, counter pair ``ctl_index_i[9:0]`` and meter
``ctl_index_i[8:0]``. A single-bit error is corrected and written back in the
scrub's own slot, ordered with the packets around it. A meter scrub also applies
the refill of a meter read. A double-bit error is reported and left in place.
In ``lgs_cntmtr`` a scrub returns zero data, with ``StEccError`` when either
word has a double-bit error.

Errors
------

Every read that finds a word with a single-bit error corrects it, and the
operation writes the word back (corrected, or with its update). A double-bit
error is handled as follows:

* The write-back is suppressed and the word keeps its error, so every later
  operation on it reports the error again until a register write, a counter
  clear or a meter configuration replaces the word.
* A packet gets the output value zero (``lgs_salu``) or the color red (meter).
  A counter update is lost.
* A control operation returns ``StEccError`` with zero data. The status
  always describes the word as it was read, so a register write, counter clear
  or meter configuration that repairs a word still returns ``StEccError``.

Forwarding carries the error state, so an operation that follows a failed one
on the same index sees the error even before it reaches the RAM. An
operation that takes its old value from an in-flight write reports nothing for
the RAM word underneath.

Each report is one event pulse with ``dbe`` (0 for a corrected error), the unit
(``EccSalu0``, ``EccSalu1``, ``EccCounter`` or ``EccMeter``) and the index. A
RAM reads at most one word per cycle, so it raises at most one event per cycle.
``lgs_salu`` reports on ``ecc_evt_o``. ``lgs_cntmtr`` reports the counter RAM
on ``cnt_ecc_evt_o`` and the meter RAM on ``mtr_ecc_evt_o``, so events of the
two RAMs in the same cycle are both reported.

Reset and initialization
------------------------

While ``rst_ni`` is low every output of ``lgs_salu`` is zero. After reset
each unit writes zero with valid check bits to every word of its RAMs, one
word per cycle, and then asserts ``init_done_o``. This takes
``SALU_DEPTH`` cycles for an array and 1,024 cycles for ``lgs_cntmtr``.
Requests and control operations must not arrive before ``init_done_o``.

Timing
------

A unit accepts one packet request or one control operation per cycle, never
both in the same cycle. Results appear a fixed number of cycles after the
request, whatever the operation.

==============  ==================================================  =======
Unit            Outputs                                             Latency
==============  ==================================================  =======
``lgs_salu``    ``out_valid_o``, ``ctl_rvalid_o``, ``ecc_evt_o``    3
``lgs_cntmtr``  ``cnt_ecc_evt_o``, ``mtr_ecc_evt_o``                3
``lgs_cntmtr``  ``color_valid_o``, ``ctl_rvalid_o``                 5
==============  ==================================================  =======

``out_valid_o`` follows every ``req_valid_i``. ``color_valid_o`` follows every
``req_valid_i`` with ``mtr_en_i``. ``ctl_rvalid_o`` follows every
``ctl_valid_i``, scrubs included. An ECC event belongs to the request or
control operation 3 cycles earlier.

Pipelines
---------

Each unit reads its RAM in the cycle of the request (cycle 0) and decodes the
word in cycle 1. The result of an operation is written back at the end of its
pipeline, and every operation that is still in flight keeps its result in a
register until the RAM returns it. A later operation on the same index takes
its old value from the youngest of these registers instead of the RAM word.

==========  ======================================  =================  =========
Unit        Loop-carried step                       Forwarding depth   Write
==========  ======================================  =================  =========
ALU         cycle 2, one 32-bit add and 4:1 select  3                  cycle 3
counters    cycle 2, low halves                     3                  cycle 3
meters      cycle 4, bucket levels                  5                  cycle 5
==========  ======================================  =================  =========

In the ALU the comparisons and the four candidate updates of cycle 2 all start
from the forwarded old value. The two older in-flight results are selected in
cycle 1, so the loop holds only a 2:1 select ahead of the arithmetic.

A counter pair adds its low halves in cycle 2. The high halves are prepared in
the same cycle as the old value and its increment, and the registered carry
picks one of them in cycle 3. Each half is forwarded on its own, and the high
half of the operation just ahead is resolved by its carry at the forwarding
select.

A meter operation selects the configuration and the last update time of the
youngest older operation on its meter in cycles 1 and 2. The refill product
takes cycles 2 and 3. Because ``e * cir`` equals
``time*cir + ~last*cir + cir``, less ``cir << 32`` when ``time >= last``
(modulo 2^64), the elapsed time is never formed, and its subtraction costs
only extra partial products in the carry-save tree of cycle 2. Cycle 3 holds
the carry-propagate adder and the clamp at 2^48 units, above every bucket
size, and it also forms the limits derived from the bucket sizes. Cycle 4
holds the only loop, one three-operand sum per bucket. The meter cannot give
its color in 3 cycles like the ALU, because the product depends on the last
update time and the rates, which are known only after the RAM read.

Ports
-----

``lgs_salu`` has the parameter ``DEPTH``. The array number is a port, so one
module serves both arrays of a stage.

===================  ===  =================  =====================================
Port                 Dir  Width              Description
===================  ===  =================  =====================================
``stage_i``          in   4                  stage number, tied at the top level
``array_i``          in   1                  array number, tied by the stage
``cfg_i``            in   ``lgs_cfg_wr_t``   configuration beats
``commit_i``         in   ``lgs_commit_t``   commit load
``commit_busy_o``    out  1                  shadow copy in progress
``req_valid_i``      in   1                  packet request
``req_epoch_i``      in   1                  configuration bank of the packet
``req_prog_i``       in   2                  program
``req_index_i``      in   log2(DEPTH)        register index
``req_opnd_i``       in   2 x 32             PHV operands 0 and 1
``out_valid_o``      out  1                  output value valid
``out_value_o``      out  32                 output value to the PHV
``ctl_valid_i``      in   1                  control operation
``ctl_op_i``         in   ``lgs_ctrl_op_e``  ``CtrlRegRead``, ``CtrlRegWrite``, ``CtrlScrub``
``ctl_index_i``      in   log2(DEPTH)        register index
``ctl_wdata_i``      in   64                 register write value
``ctl_rvalid_o``     out  1                  control result valid
``ctl_rdata_o``      out  64                 old register value
``ctl_status_o``     out  ``lgs_status_e``   ``StOk`` or ``StEccError``
``ecc_evt_o``        out  ``lgs_ecc_evt_t``  ECC event
``init_done_o``      out  1                  initialization sweep finished
===================  ===  =================  =====================================

``lgs_cntmtr`` has no parameters.

===================  ===  =================  =====================================
Port                 Dir  Width              Description
===================  ===  =================  =====================================
``req_valid_i``      in   1                  packet request
``cnt_en_i``         in   1                  update a counter pair
``cnt_index_i``      in   10                 counter pair
``bytes_i``          in   14                 packet length in bytes
``mtr_en_i``         in   1                  update a meter
``mtr_index_i``      in   9                  meter
``color_in_i``       in   2                  input color (color-aware mode)
``time_i``           in   32                 pipeline time of the slot
``color_valid_o``    out  1                  color valid
``color_o``          out  2                  color
``ctl_valid_i``      in   1                  control operation
``ctl_op_i``         in   ``lgs_ctrl_op_e``  ``CtrlCntRead``, ``CtrlMeterCfg``, ``CtrlMeterRead``, ``CtrlScrub``
``ctl_index_i``      in   16                 counter pair or meter
``ctl_clear_i``      in   1                  clear on counter read
``ctl_wdata_i``      in   129                meter configuration
``ctl_rvalid_o``     out  1                  control result valid
``ctl_rdata_o``      out  128                result
``ctl_status_o``     out  ``lgs_status_e``   ``StOk`` or ``StEccError``
``cnt_ecc_evt_o``    out  ``lgs_ecc_evt_t``  ECC event of the counter RAM
``mtr_ecc_evt_o``    out  ``lgs_ecc_evt_t``  ECC event of the meter RAM
``init_done_o``      out  1                  initialization sweep finished
===================  ===  =================  =====================================
