Parser
~~~~~~

The parser turns every admitted frame into one slot of the pipeline. A frame
is parsed from a window that holds its first ``min(frame_len, 256)`` bytes,
which is the parse limit ``LIMIT``. Parsing is a walk over a parse graph held
in a 128-entry TCAM. Each step looks up the TCAM with the current state and a
lookahead taken from the window at the cursor, and the winning entry extracts
header bytes into the PHV, moves the cursor and names the next state. A frame
leaves the parser as a packet (``SlotPkt``), a drop token (``SlotDrop``) or a
punt to the CPU port (``SlotPunt``).

The parser keeps its three targets in a shadow copy and two banks.
Configuration beats write the shadow, and a commit copies the shadow into the
bank that no frame reads (see `Commit`_). Every frame reads the bank given by
the epoch bit that it was admitted with, in every step, so it is parsed with
exactly one configuration even when a commit comes while it is parsed, and
its slot carries that epoch bit.

Parse step
^^^^^^^^^^

A frame starts with state ``init_state``, cursor 0, lookahead offsets
``init_off0`` and ``init_off1`` from the global entry, no header marked valid,
all four stack depths at zero and a step count of zero.

A step with state ``S``, cursor ``C`` and lookahead offsets ``O0`` and ``O1``
performs the following, in order.

1. The positions ``P0 = C + O0`` and ``P1 = C + O1`` are formed. Frame byte
   ``x`` reads as its value when ``x < LIMIT`` and as zero otherwise. Lookahead
   piece 0 is the big-endian 16-bit value of bytes ``P0`` and ``P0 + 1``, and
   piece 1 that of bytes ``P1`` and ``P1 + 1``. Piece ``i`` is truncated when
   ``Pi + 2 > LIMIT``.
2. The 40-bit key is ``{S, piece0, piece1}``, so the state is key bits 39:32,
   piece 0 is bits 31:16 and piece 1 is bits 15:0.
3. Entry ``i`` matches when it is valid and ``(key XOR value) AND mask`` is
   zero, where ``value`` and ``mask`` are ``{value_state, value_la}`` and
   ``{mask_state, mask_la}``. The matching entry with the lowest index wins.
4. The checks of `Errors`_ are made in the order of its table, down to
   ``PerrStack``. The first one that fails ends the frame with its code, and
   none of the actions below is applied.
5. The actions of the winning entry are applied, in the order of
   `Actions`_. The cursor becomes ``C + SHIFT`` (see `Shift`_), the state
   becomes ``next_state`` and the offsets become ``next_off0`` and
   ``next_off1``. The step count is incremented.
6. When ``accept`` is set, the frame ends without error. Otherwise, when the
   step count has reached 32, the frame ends with ``PerrBudget``. Otherwise
   the next step follows.

A frame whose 32nd step reaches an accepting entry therefore ends without
error, and no frame takes a 33rd step. Cursor and positions are plain
integers and never wrap. The cursor can never exceed ``LIMIT`` (see
`Errors`_), and ``payload_off`` is the cursor when the frame ends.

Shift
^^^^^

When ``shift_len`` is clear, ``SHIFT`` is ``shift``. When it is set, the shift
comes from a length field of the lookahead. The field is
``(lookahead >> len_pos) AND (2^W - 1)`` with ``W = len_width_m1 + 1`` and
``lookahead = {piece0, piece1}`` (32 bits, bits above bit 31 read as zero),
and ``SHIFT = (field << len_scale) + shift``. Examples:

* IPv4, lookahead piece 0 at offset 0: ``len_pos`` 24, ``len_width_m1`` 3,
  ``len_scale`` 2, ``shift`` 0, ``len_min`` 5.
* TCP, piece 0 at offset 12: ``len_pos`` 28, ``len_width_m1`` 3,
  ``len_scale`` 2, ``shift`` 0, ``len_min`` 5.
* IPv6 extension header, piece 0 at offset 0: ``len_pos`` 16,
  ``len_width_m1`` 7, ``len_scale`` 3, ``shift`` 8, ``len_min`` 0.

Stacks
^^^^^^

The parser keeps four stack depth counters per frame. An entry with
``stack_en`` set uses counter ``stack_id``, whose value at the start of the
step is the depth ``D``. For an entry without ``stack_en``, ``D`` is zero. The
depth offsets the entry's destinations:

* the run extract is written from image byte ``run_dst + D * stack_stride``,
* each field extract goes to container index ``(idx + D) mod 64`` of its
  class,
* each header id marked valid is ``(id + D) mod 64``.

After the step the counter is incremented. A stack reserves ``stack_max``
consecutive slots, container indices and header ids, and a step that finds
``D >= stack_max`` fails with ``PerrStack``.

Actions
^^^^^^^

The actions of one step are applied in this order, so a later write to an
image byte or container wins.

1. Run extract. Bytes ``C + run_off`` to ``C + run_off + N - 1`` with
   ``N = min(run_len, 64)`` are copied to image bytes starting at the
   destination of `Stacks`_. Image bytes beyond 255 are not written. A
   ``run_len`` of zero extracts nothing.
2. Field extracts 0 to 3, each when its ``en`` bit is set. The value is the
   big-endian number made of ``B`` bytes from ``C + off``, with ``B`` = 1, 2
   and 4 for ``size`` codes 0, 1 and 2 (code 3 reads 4 bytes). It is written
   right-aligned into container ``dst`` (an ``lgs_cnt_id_t``, class in bits
   7:6 and index in 5:0, offset as in `Stacks`_). A value wider than the
   container keeps its low-order bits, and a narrower one is zero-extended.
   A W container is image bytes ``4 idx`` to ``4 idx + 3``, most significant
   byte first. A class code of 3 writes nothing.
3. Header marks 0 and 1, each when its ``en`` bit is set, set
   ``hdr_valid[(id + D) mod 64]``.
4. Checksum role (see `Checksum bookkeeping`_).
5. Stack counter increment.

Bytes skipped by a shift and not extracted are never emitted again.

Checksum bookkeeping
^^^^^^^^^^^^^^^^^^^^

The slot carries ``meta.csum`` for the deparser, a record of two levels with
index 0 (``CsumOuter``) for the outer headers and 1 (``CsumInner``) for the
inner ones. Each level holds ``ip_kind``, ``ip_off``, ``l4_kind``, ``l4_off``
and ``l4_sum``. While a frame is parsed, the parser also keeps a current level
``L`` and an address sum per level. At the start of a frame ``L`` is 0 and
both levels are zero (``IpNone``, ``L4None``, offsets and sums 0).

All sums are 16-bit one's-complement sums of big-endian 16-bit words, in which
the running total ``t`` is reduced after each addition by ``t = (t AND 0xffff)
+ (t >> 16)`` until it fits in 16 bits. ``HDR`` is the run extract destination
of the step, after the stack offset, and ``ip_off`` and ``l4_off`` keep its
low 8 bits.

======  ===============  =====================================================
Code    Role             Effect
======  ===============  =====================================================
0       none             no change
1       ``CsumIpv4``     ``L`` moves to 1 when it is 0 and level 0 holds an
                         L4 header (``l4_kind`` not ``L4None``). Then level
                         ``L`` becomes ``ip_kind = IpV4``, ``ip_off = HDR``,
                         ``l4_kind = L4None``, ``l4_off = 0``, and its address
                         sum becomes the sum of frame bytes ``C + 12`` to
                         ``C + 19``.
2       ``CsumIpv6``     as ``CsumIpv4``, with ``ip_kind = IpV6`` and frame
                         bytes ``C + 8`` to ``C + 39``
3       ``CsumTcp``      level ``L`` gets ``l4_kind = L4Tcp`` and ``l4_off =
                         HDR``
4       ``CsumUdp``      level ``L`` gets ``l4_kind = L4Udp`` and ``l4_off =
                         HDR``
5 to 7  reserved         no change
======  ===============  =====================================================

An IP header that follows another one with no L4 header between them
therefore replaces it in the same level, as in IP-in-IP. An IP header after
the inner L4 header replaces the inner level.

When the slot leaves the parser, ``l4_sum`` of a level whose ``l4_kind`` is
``L4None`` is zero. For every other level it is the sum of the level's address
sum and the region sum ``R(l4_off, skip)`` over the header image of the slot,
where ``skip`` is the level's own checksum field, ``l4_off + 16`` for TCP and
``l4_off + 6`` for UDP.

``R(start, skip)`` is the sum of the words made of image bytes ``start`` and
``start + 1``, ``start + 2`` and ``start + 3``, and so on up to image byte
255. A last odd byte is the high byte of a word with a zero low byte. Bytes
``skip`` and ``skip + 1`` count as zero, and bytes past 255 count as zero.
Image byte ``k`` counts only when it would be sent, that is when
``hdr_valid[hdr_id[k]]`` of the slot is set, where ``hdr_id`` comes from the
deparser's header id entries (``CfgDeparseHdrId``) in the bank that the
slot's epoch bit selects. Every other byte counts as zero, and so does every
image byte that no extract of the frame wrote. The rule holds for every frame
kind, although only packets use the sums.

The parser keeps its own copy of the deparser's header id entries for this
rule. Configuration beats of ``CfgDeparseHdrId`` write its shadow as they
write the deparser's, ``commit_i.load`` copies the shadow into bank
``commit_i.bank``, and reset clears the shadow and both banks, so every byte
belongs to header 0. ``commit_i.parse_load`` does not touch the copy.

The sums therefore cover the sent bytes of the L4 header and of the image
after it, by the rule that the deparser applies to the outgoing image, so the
deparser updates the checksum of each level for a change to those bytes and
for none other. Frame bytes beyond the header image and the pseudo-header
length are not covered. The address sums are taken from the frame whether or
not the IP header is marked.

Errors
^^^^^^

The checks of a step are made in this order, and the first that fails ends the
frame with its code.

================  ============================================================
Code              Condition
================  ============================================================
``PerrMiss``      no entry matches
``PerrTrunc``     any of: a truncated piece with a bit that the entry uses
                  (a set bit of ``mask_la``, or with ``shift_len`` a bit of the
                  length field); ``run_len`` nonzero and ``C + run_off + N >
                  LIMIT``; an enabled field extract with ``C + off + B >
                  LIMIT``; ``lc_en`` and ``C + lc_off + 2 > LIMIT``; a
                  checksum role with ``C + S > LIMIT``, where ``S`` is 20 for
                  ``CsumIpv4``, 40 for ``CsumIpv6`` and 4 for ``CsumTcp``
                  and ``CsumUdp``; ``C + SHIFT > LIMIT``
``PerrLenMin``    ``shift_len`` and ``field < len_min``
``PerrLenMatch``  ``lc_en`` and ``C + lc_add + L > frame_len``, where ``L`` is
                  the big-endian 16-bit value of bytes ``C + lc_off`` and
                  ``C + lc_off + 1``
``PerrStack``     ``stack_en`` and ``D >= stack_max``
``PerrBudget``    the 32nd step passes every check above and does not accept
================  ============================================================

The length check covers the IPv4 total length (``lc_off`` 2, ``lc_add`` 0) and
the IPv6 payload length (``lc_off`` 4, ``lc_add`` 40). ``PerrBudget`` is the
only error after which the actions of the failing step stay applied. For it,
``payload_off`` is the cursor after that step, and for every other code the
cursor before the failing step.

Error policy
^^^^^^^^^^^^

The policy applied to an erroring frame is the policy entry of the state ``S``
of the failing step. The error code is written to ``meta.perr`` and to the
parse error container in every case.

============  =====================  =========================================
Policy        Slot kind              Contents
============  =====================  =========================================
drop (0)      ``SlotDrop``           as parsed up to the failing step
continue (1)  ``SlotPkt``            headers and containers extracted so far
CPU (2)       ``SlotPunt``           as parsed up to the failing step
3             ``SlotDrop``           reserved, acts as drop
============  =====================  =========================================

Every frame that leaves with an error code other than ``PerrNone`` pulses
``perr_evt_o`` once, in the cycle its slot appears on ``slot_o``, with the code
and the policy applied.

Parse entry
^^^^^^^^^^^

``CfgParseEntry`` has 128 entries (``INDEX`` 0 to 127) of three chunks. Chunk
``c`` carries entry bits ``96c + 95`` to ``96c``. Offsets are bytes from the
cursor of the step, before its shift. The next lookahead offsets are taken
from the new cursor.

=========  ===================  ==============================================
Bits       Field                Meaning
=========  ===================  ==============================================
0          ``valid``            entry takes part in the lookup
8:1        ``value_state``      state to match
16:9       ``mask_state``       state bits compared
48:17      ``value_la``         lookahead to match
80:49      ``mask_la``          lookahead bits compared
81         ``accept``           frame ends without error after this step
89:82      ``next_state``       state of the next step
97:90      ``next_off0``        offset of lookahead piece 0 of the next step
105:98     ``next_off1``        offset of lookahead piece 1 of the next step
106        ``shift_len``        shift from a length field
114:107    ``shift``            fixed shift, or the addend with ``shift_len``
119:115    ``len_pos``          bit position of the length field's LSB
123:120    ``len_width_m1``     width of the length field minus one
125:124    ``len_scale``        left shift of the length field
133:126    ``len_min``          smallest allowed length field
134        ``lc_en``            length check enabled
142:135    ``lc_off``           offset of the 16-bit total-length field
150:143    ``lc_add``           bytes added to the total-length field
158:151    ``run_off``          offset of the run extract
165:159    ``run_len``          bytes of the run extract, 0 to 64
173:166    ``run_dst``          first image byte of the run extract
174        ``stack_en``         the entry uses a stack counter
176:175    ``stack_id``         stack counter
184:177    ``stack_stride``     image bytes between stack slots
188:185    ``stack_max``        slots of the stack
191:189    ``csum``             checksum role
198:192    ``mark[0]``          header mark 0: ``id`` in 197:192, ``en`` in 198
205:199    ``mark[1]``          header mark 1, same layout
224:206    ``fx[0]``            field extract 0 (see below)
243:225    ``fx[1]``            field extract 1
262:244    ``fx[2]``            field extract 2
281:263    ``fx[3]``            field extract 3
287:282    reserved             written as zero and ignored
=========  ===================  ==============================================

A field extract is 19 bits. From its least significant bit, ``dst`` takes 8
bits (index 5:0, class 7:6), ``size`` 2 bits, ``off`` 8 bits and ``en`` 1
bit.

Policy entry
^^^^^^^^^^^^

``CfgParsePolicy`` has 256 entries (``INDEX`` = state, 0 to 255) of one chunk.
Bits 1:0 hold the policy and bits 95:2 are reserved.

Global entry
^^^^^^^^^^^^

``CfgParseGlobal`` has one entry (``INDEX`` 0) of one chunk.

=======  ================  ===================================================
Bits     Field             Meaning
=======  ================  ===================================================
7:0      ``init_state``    state of the first step
15:8     ``init_off0``     offset of lookahead piece 0 of the first step
23:16    ``init_off1``     offset of lookahead piece 1 of the first step
29:24    ``share[0]``      contexts that frames of port 0 may hold while they
                           are fetched and parsed, 0 to 63
35:30    ``share[1]``      same for port 1
41:36    ``share[2]``      same for port 2
47:42    ``share[3]``      same for port 3
95:48    reserved          written as zero and ignored
=======  ================  ===================================================

Reset sets every share to 32 and every other field of the global entry, every
policy (drop) and every TCAM entry (invalid) to zero, in the shadow and in
both banks. A share of zero stops admission from its port. Beats with an
index or chunk outside the ranges above are ignored.

PHV contents
^^^^^^^^^^^^

Every container and header valid bit of a frame starts at zero. After the last
step the parser writes the intrinsic metadata containers, which therefore win
over any field extract that names them.

==========  ======================  ==========================================
Container   Name                    Value
==========  ======================  ==========================================
B0          ``CntIngressPort``      ingress port
B1          ``CntParseError``       ``meta.perr``
B2          ``CntEgressPort``       ingress port
B3          ``CntEgressQueue``      0
B4          ``CntEgressFlags``      0
B5          ``CntMirrorSession``    0
H0          ``CntFrameLen``         ``frame_len``
H1          ``CntIngressTimeLo``    ``ts_ingress`` bits 15:0
H2          ``CntIngressTimeHi``    ``ts_ingress`` bits 31:16
==========  ======================  ==========================================

The slot metadata of a frame is listed below. ``meta.ctrl`` is zero.

=================  ===========================================================
Field              Value
=================  ===========================================================
``kind``           ``SlotPkt``, or from the policy of `Error policy`_
``epoch``          ``epoch_i`` two cycles before the pop
``port``           ingress port
``hdr_valid``      header marks applied
``perr``           error code, ``PerrNone`` when the frame was accepted
``payload_off``    cursor when the frame ended
``frame_len``      frame length from the descriptor
``buf_ptr``        buffer word of the frame from the descriptor
``ts_ingress``     cycle counter in the cycle of admission
``ts_pipe``        cycle counter in the cycle before the slot is on ``slot_o``
``csum``           `Checksum bookkeeping`_
=================  ===========================================================

Both time stamps come from one free-running 32-bit cycle counter that starts
at zero after reset. Every slot on ``slot_o``, whatever its kind, carries a
``ts_pipe`` above that of the slot before it.

Admission
^^^^^^^^^

The parser has 64 contexts, eight in each of eight engines. A context holds the
window and the PHV being built. It is taken when a frame is admitted and freed
when the frame has finished and its slot has moved to the output register of
its engine, from which the slot is written into the reorder store of its port
(see `Reorder store and output order`_). A finished frame therefore holds no
context while it waits for the older frames of its port.

``desc_i`` and ``desc_valid_i`` come from the head register of the input
port, and the dispatcher decides on them and on ``enable_i`` in the cycle they
are presented. ``epoch_i`` is registered on its way in, and every output of
the parser comes from a register. The admission takes effect in the cycle
after the decision. A descriptor presented in cycle ``n`` can therefore be
popped in cycle ``n + 1`` at the earliest, and the frames of one port are
popped at least two cycles apart. The admission is made in the cycle of the
pop.

The dispatcher decides at most one admission per cycle. A port is eligible
when all of the following hold:

* ``enable_i`` is asserted,
* its descriptor FIFO is not empty (``desc_valid_i``),
* it holds a lane credit,
* its frames hold fewer contexts than its share in the bank of the epoch
  that the admission carries, counting an admission in progress,
* fewer than 64 of its frames are in flight (admitted and not yet released
  by the output arbiter),
* an engine can take a frame (see below),
* it had no frame popped in the cycle before.

The eligible ports are served round-robin. Admission pops the descriptor
(``desc_pop_o``), takes a credit, takes a context, stamps ``ts_ingress`` and
the epoch, assigns the next sequence number of the port and pulses
``admit_valid_o`` with ``admit_bank_o`` set to the epoch bit. Each port starts
with ``lgs_lane_credits(NUM_STAGES)`` credits, which is 64 in builds of up to
eight stages and 128 above, and gets one back for each ``credit_return_i``
pulse.

The context is taken in the engine with the fewest contexts that are started
or waiting to start (taken and not yet finished), the lower engine on a tie.
An engine can take a frame when it has a free context and fewer than six such
contexts, which is one frame in progress and one waiting for each of its
three step slots. A frame that has taken six steps no longer counts, because
within two more steps it ends or falls behind the frames in their first eight
steps (see `Step slots`_). The count lags the steps by one cycle.

The share of a port caps the contexts that its frames hold while they are
fetched and parsed. It keeps a port whose frames parse long, such as a port of
budget-exhausting frames, from holding the contexts that the frames of the
other ports need. Frames in the reorder store count only against the limit of
64 frames in flight, which is the depth of the port's store.

The window is fetched over the port's fetch interface as buffer words
``buf_ptr`` to ``buf_ptr + ceil(LIMIT / 64) - 1`` (modulo 512), in that
order. A request is raised from a register and held until it is granted. A
port loads a new request only when no other port holds or loads one for a
context of the same engine, and the lower port goes first when two load one
in the same cycle, so an engine receives at most one window word per cycle.
The first step of the frame waits until every word of its window has arrived.

Step slots
^^^^^^^^^^

A parse step takes three cycles. In the key cycle the lookahead is read from
the window and compared with every TCAM entry, and every matching entry is
marked in a register. In the read cycle the lowest marked entry is read into a
register. In the use cycle the length field, the next cursor, the lookahead
positions, the stack depth and the step count are computed and written back.
The checks of `Errors`_ other than ``PerrMiss`` and ``PerrBudget`` are made
in the cycle after the use cycle, which is early enough to discard the next
step of the frame before it writes anything.

An engine interleaves the steps of three frames, one in each cycle of the
step, so it completes one step per cycle whenever three of its contexts are
ready. The parser thus has 24 step slots, three in each engine. The context
of a key cycle is chosen in the cycle before, among the ready contexts that
are not in the key or the read cycle and not in the use cycle with their last
step, and a step slot is never left idle while such a context is ready. The
choice goes by class:

#. frames within their first eight steps whose port is within its step share,
#. frames within their first eight steps whose port is over its step share,
#. frames that have taken eight steps or more, or are in the use cycle of
   their eighth step.

Within a class the head frame of a port (its oldest frame not yet released)
goes first, then frames that have started, then new frames, and round-robin
over the contexts decides among equals. A port is over its step share when
its frames within their first eight steps hold eight or more of the 24 step
slots, counted over all engines.

A frame of at most eight steps therefore never waits for a longer frame, and
the first-class frames of one port take at most a third of the step slots
while frames of other ports wait, whatever that port sends. A frame that runs
to the 32-step budget takes its steps after its eighth only in slots of its
engine that no frame in its first eight steps can take. The head frame goes
first so that the reorder store of its port is not held up by a frame that
could step. The eight engines give eight steps per cycle, so frames of eight
steps can be parsed at one per cycle, and a frame that runs to the 32-step
budget costs the parse time of four such frames.

The share is the even split of the slots plus two, not the even split. A port
of eight-step frames at line rate holds six slots on average, and seven or
five for a few cycles as one frame starts before or after another ends. At a
share of six such a port was over its share most of the time, so its frames
ranked below the first-class frames of any port with fewer frames in its
first steps, such as a port of budget-exhausting frames, and eight-step frames
of the other ports took up to 48 cycles from pop to slot in the parser's unit
testbench against 44. At a share of eight the port stays within its share, and
every eight-step frame there takes at most 44 cycles. The third class starts
in the use cycle of the eighth step because the step count is written back
only at the end of that cycle. Counted from the written count, the ninth step
of a budget-exhausting frame would rank as a started first-class step and go
ahead of new frames.

Reorder store and output order
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Engines finish frames out of order. Each engine writes at most one finished
frame per cycle into the reorder store of the frame's port. The store has 64
entries per port, and a frame's entry is given by the low six bits of its
8-bit sequence number. Because a port is not admitted while 64 of its frames
are in flight, the entry of a finished frame is always free. A port's store
takes one write in every cycle in which it is not read for a release. An
engine that offers the port's head frame is served first, because every
release of the port waits for that frame, and the other engines with frames
for the same port are served round-robin. The arbiter decides each release
one cycle before the store is read and never releases one port in two
consecutive cycles. The head frame is therefore written in the cycle after
the later of its offer and the release read of the frame before it, so it
waits one cycle only when it is offered in the cycle in which that release is
decided.

The output arbiter releases the frames of each port in sequence order, which
is their order of admission. A port can release its head frame once that
frame's entry has been written. The arbiter places at most one slot on
``slot_o`` per cycle, never releases frames of one port in two consecutive
cycles and serves the ports with a releasable head frame round-robin. Drop
tokens and punts pass through the store like packets and keep their place in
the order of their port. The sequence of slots on ``slot_o`` is the pipeline
order of the block.

Control and scrub slots are placed between released frames. A control or scrub
request on ``ctrl_req_*`` is accepted in the cycle it is presented
(``ctrl_req_ready_o`` is asserted from the second cycle after reset on), no
frame is released in that cycle, and the slot appears on ``slot_o``
``CsumRegionLatency + 3`` cycles later (5 cycles), ahead of any frame whose
release has not been decided yet. The control unit keeps a command's request
five cycles from the requests before and after it and a scrub interval of 5 or
more keeps scrub requests as far apart, so the release of a frame is then held
back by at most one control or scrub slot. Its slot is built as follows:
``kind`` is ``SlotScrub`` when ``scrub`` is set and ``SlotCtrl`` otherwise,
``meta.ctrl`` holds the request's stage, op, array, clear and index with
``status = StOk``, W0 to W7 hold the operand (W0 = operand bits 31:0), and
every other field except ``ts_pipe`` is zero.

A port releases nothing while its head frame is still being parsed. When the
head frame parses N cycles longer than the frames behind it, the releases of
the port stop for about N cycles, which is 72 cycles for a budget-exhausting
frame among eight-step frames. At full load the other ports have no frames
for those slots and cannot give them back later, so the port loses about N/4
slots (one frame every four cycles), and its later frames keep the extra
latency until the load eases. Round-robin keeps this loss on the port of the
long frame, and the other ports keep their latency. A long frame that is
admitted while older frames of its port still wait in the store costs less,
because part of its parse overlaps their wait.

Commit
^^^^^^

The parser ignores ``commit_i.load``, which loads the banks of the stages and
the deparser. At a ``commit_i.parse_load`` pulse the shadow copy of all three
targets is copied into bank ``commit_i.bank`` at the end of the cycle of the
pulse. The command engine names the bank of the epoch before the current one,
which no frame reads any more, because a commit stays in progress until no
packet of the previous epoch remains (interface manual, Commit and epochs).
The copy leaves the bank of the current epoch alone, so admission goes on in
every cycle of a commit, and ``commit_busy_o`` is never asserted.

Every read of the configuration for a frame takes the bank of the frame's
epoch bit: the TCAM compare and the first-hit read of each step, the policy
of the state in which the frame ends, and ``init_state``, ``init_off0`` and
``init_off1`` at its start. A frame popped in cycle ``n`` carries the epoch
bit of ``epoch_i`` in cycle ``n - 2``, because ``epoch_i`` is registered and
the admission is decided in the cycle before the pop. With
``commit_i.switch_epoch`` and the new ``epoch_i`` in cycle ``s``, the frames
popped up to cycle ``s + 1`` are old-epoch frames and are parsed with the old
bank, and the frames popped from cycle ``s + 2`` on are parsed with the new
one. Old-epoch frames still being parsed then go on beside the new ones, and
their slots keep their place in the order of their port.

The shares of the global entry are admission policy, not frame state. An
admission is decided under the shares of the bank of the epoch that it
carries, so new shares apply from the first new-epoch admission. When a share
falls, the frames admitted under the old one keep their contexts, and the port
is admitted again once it holds fewer contexts than the new share.
Configuration beats may arrive at any time and change the shadow copy only.

Capacity and latency
^^^^^^^^^^^^^^^^^^^^

The run and field extracts, the address sums and the placement into the PHV
follow the use cycle in a pipeline of four more cycles that does not hold up
the next step. The sent bytes of a released frame and its region requests are
formed from the store's read data in the cycle in which the output arbiter
registers the slot, and the region sums of both checksum levels then take
``CsumRegionLatency`` cycles with the address sums added among their words.

The latency limit of the block is 200 cycles from the accepted EOP to the first
egress beat for frames of at most eight steps, at eight stages. The path
starts in cycle ``E``, in which the ``tlast`` beat is accepted. The input port
checks the frame in that cycle and presents its descriptor on ``desc_i`` in
cycle ``E + 1``, from a register that a frame finding its descriptor FIFO
empty enters directly. The lines below give the fixed part of each step and
the bound of each wait for a frame whose window is one buffer word (at most 64
bytes). A lone eight-step frame of 64 bytes on an idle lane takes the fixed
lines only, 181 cycles at eight stages.

=========================================================  ======  =========
Path, frames of at most eight steps, eight stages          Cycles  Kind
=========================================================  ======  =========
Accepted EOP to descriptor on ``desc_i``                   1       fixed
Descriptor to pop (decision on ``desc_i``)                 1       fixed
Admission, four ports presenting in one cycle              3       wait
Window fetch and first key cycle, one word                 4       fixed
Window word refused by the port buffer                     3       wait
Wait for a step slot                                       8       wait
Eight parse steps of three cycles                          24      fixed
Extract pipeline and context write                         3       fixed
Offer and store write                                      2       fixed
Store write behind a release read                          1       wait
Release wait, four ports and one control slot              4       wait
Release decision, store read and output arbiter            3       fixed
Region sums and output register to ``slot_o``              2       fixed
Eight stages of 16 cycles                                  128     fixed
``slot_i`` of the deparser to first beat, idle lane        13      fixed
Total of the bounds                                        200
=========================================================  ======  =========

The parser's own lines, from the pop to ``slot_o``, are 38 cycles fixed and
16 of waits, and the bounds add up to the limit. A frame that waits for the
older frames of its port, in the reorder store or on its lane, stays within
the limit while they do and its lane sends no more beats for each frame than
the port received, because its EOP follows theirs by at least its own beats
and the parser releases the frames of a port at least two cycles apart.

Some waits are not lines of the table, and a frame that meets one of them
with every other wait at its bound takes longer than the limit. They are a
window of more than one word, whose further words each add a fixed cycle and
two cycles of refusal, window fetches of two ports for contexts of one engine,
a port's next descriptor presented only after its frame before has waited for
admission, a finished frame held in its engine's output register behind a
frame of another port that waits for its store, and a frame behind a longer
frame on its own lane. The design review gives each case and its figure
(DR28 to DR32).

The deparser line is set by the payload reads of the idle lane, not by the
checksums or the header row. The reads start when the lane entry arrives, 4
cycles after ``slot_i``, and after the longest refusals of the port buffer
their first three halves are at hand 8 cycles later, in which cycle the first
beat is sent.
