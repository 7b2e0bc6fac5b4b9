Deparser
~~~~~~~~

The deparser rebuilds every packet from the header image, which is the 256
bytes of containers W0 to W63. Image byte ``k`` is bits [31-8(k mod 4) -: 8] of
W(k/4), so each W container holds four image bytes in network order. Every
image byte carries a configured 6-bit header id. The egress frame is made of
the emitted image bytes, in image order, followed by the payload of the
original frame. The deparser reads both of its targets from the bank selected
by the epoch bit of the packet.

Header id entries
^^^^^^^^^^^^^^^^^

``CfgDeparseHdrId`` has 16 entries (``INDEX`` 0 to 15) of one chunk. An entry
holds the header ids of 16 consecutive image bytes.

==============  ==========  ==================================================
Bits            Field       Meaning
==============  ==========  ==================================================
6i+5:6i         ``hdr_id``  header id of image byte 16 ``INDEX`` + ``i``, for
                            ``i`` from 0 to 15
==============  ==========  ==================================================

Global entry
^^^^^^^^^^^^

``CfgDeparseGlobal`` has one entry (``INDEX`` 0) of one chunk.

=====  =============  ========================================================
Bits   Field          Meaning
=====  =============  ========================================================
7:0    ``cpu_port``   egress port of punted frames
11:8   ``cpu_queue``  egress queue of punted frames
95:12  reserved       written as zero and ignored
=====  =============  ========================================================

Reset clears the shadow copy and both banks of both targets, so every image
byte belongs to header 0 and punts go to port 0, queue 0.

Header rebuild
^^^^^^^^^^^^^^

Image byte ``k`` is emitted when ``hdr_valid[hdr_id[k]]`` is set. The emitted
bytes are packed in image order from byte 0 of the egress frame, and their
number is the header length ``L`` (0 to 256). The payload follows them and is
made of bytes ``payload_off`` to ``frame_len`` - 1 of the original frame as it
sits in the port buffer. Both values come from the slot metadata. When
``payload_off`` is not below ``frame_len`` the payload is empty. The egress
frame is therefore ``L`` + max(0, ``frame_len`` - ``payload_off``) bytes long.

A header grows by having an action set the valid bit of a header whose bytes
were not extracted (for example a pushed VLAN tag or an encapsulation). The
image layout must reserve its bytes at the right place, because emission never
reorders bytes.

Checksums are applied to the image before compaction. A result written into an
image byte that is not emitted has no effect on the frame or on any other sum.

Checksums
^^^^^^^^^

The parser records up to two checksum levels in ``meta.csum``, the outer level
(``CsumOuter``) and the inner level (``CsumInner``) of a tunnelled frame. Each
level holds ``ip_kind``, ``ip_off``, ``l4_kind``, ``l4_off`` and ``l4_sum``,
with offsets in image bytes. The deparser updates the checksums in three steps,
each on the image as the previous step left it:

1. the IPv4 header checksum of every level whose ``ip_kind`` is IpV4
2. the L4 checksum of the inner level
3. the L4 checksum of the outer level

The outer L4 checksum therefore covers the new inner IPv4 header checksum and
the new inner L4 checksum. A level with ``ip_kind`` IpNone has no IP step, and
a level with ``l4_kind`` L4None has no L4 step.

Every sum below is a 16-bit one's-complement sum (end-around carry) of
big-endian 16-bit words. Image bytes past byte 255 count as zero. The IPv4
header sums and the region sums count an image byte only when it is emitted,
that is when ``hdr_valid[hdr_id[k]]`` is set for the packet, and every other
byte counts as zero whatever it holds. The address sums, ``HC`` and ``IHL``
are read from the image whether or not their bytes are emitted.

IPv4 header checksum
^^^^^^^^^^^^^^^^^^^^

The IPv4 header of a level starts at image byte ``ip_off`` and is 4 ``IHL``
bytes long, with ``IHL`` taken from the low four bits of image byte
``ip_off``. Its checksum is the one's complement of the sum of the header
words, with the checksum bytes ``ip_off`` + 10 and ``ip_off`` + 11 and every
header byte that is not emitted counted as zero, and it is written into those
two bytes. Both levels are computed from the image as it reaches the deparser,
and where the two headers overlap the inner result is written last. The header
is emitted or not by its own header ids, so a checksum is sent only with an
emitted IPv4 header.

TCP and UDP checksums
^^^^^^^^^^^^^^^^^^^^^

The L4 header of a level starts at image byte ``l4_off``, and its checksum
field ``HC`` is the word at ``F`` = ``l4_off`` + 16 (TCP) or ``l4_off`` + 6
(UDP). The checksum is updated by RFC 1624 equation 3::

  HC' = ~(~HC + ~m + m')

``m`` is ``l4_sum`` of the level, which the parser computed over its output
image, and ``m'`` is the same sum over the image as it now stands:

- the address sum, over 8 bytes at ``ip_off`` + 12 for IPv4 or 32 bytes at
  ``ip_off`` + 8 for IPv6, and zero for IpNone
- the region sum ``R(l4_off, F)``

The region sum ``R(start, skip)`` adds the words made of image bytes
``start`` and ``start`` + 1, ``start`` + 2 and ``start`` + 3, and so on up to
image byte 255. A last odd byte is the high byte of a word whose low byte is
zero, and bytes ``skip`` and ``skip`` + 1 count as zero, as does every byte
that is not emitted. Words are formed by image position, not by position in
the egress frame. ``HC`` is read from the image as it now stands, so a
checksum written by an action is the one updated.

The parser forms ``m`` by the same rule, with the valid bits of the slot as it
leaves the parser and the header ids of the bank that the epoch bit of the
packet selects (see the Parser format, Checksum bookkeeping). A byte that is
not emitted at either end therefore changes no checksum, whatever an action
writes into it, such as metadata that the image layout places after the L4
header or the bytes of a header that the frame does not have. A change to an
emitted byte from ``l4_off`` on is reflected, and a header that an action
marks valid or invalid from ``l4_off`` on is added to the sum or taken out of
it. Changes to the pseudo-header length, to the word alignment of bytes after
an odd number of bytes that are not emitted, and to frame bytes outside the
header image, such as the payload, are not reflected, and neither is a
rewrite of the pseudo-header's protocol byte (the IPv4 protocol or the IPv6
next header), which neither sum covers. An address sum follows every change
to its bytes, also when they are not emitted. The parser takes its address
sum from the frame, so a parse program must place the addresses of each level
in the image at the offsets above, or every checksum of that level is
changed.

UDP has two extra rules for each level. A zero ``HC`` means that no checksum
is in use, so it is sent as zero without an update. A nonzero ``HC`` whose
update gives 0x0000 is sent as 0xFFFF. A 0xFFFF checksum of an unchanged packet
therefore stays 0xFFFF. The zero rule is applied over IPv6 as well, so a UDP
frame over IPv6 that arrives with a zero checksum, which RFC 8200 does not
allow, leaves with it. A TCP result is sent as computed, so an unchanged TCP
checksum of 0xFFFF leaves as 0x0000.

Slot kinds
^^^^^^^^^^

=========  ====================================================================
Kind       Result
=========  ====================================================================
SlotPkt    rebuilt and sent on the lane of ``meta.port``
SlotPkt    with the drop flag set and the mirror flag clear, not sent, counted
           as TxDropAction
SlotPkt    with both drop and mirror set, rebuilt and sent with both flags
SlotPkt    with a rebuilt length of zero, not sent, counted as TxDropAction
SlotDrop   not sent, counted as TxDropParse
SlotPunt   the original frame, bytes 0 to ``frame_len`` - 1 unchanged, sent
           to ``cpu_port`` and ``cpu_queue``
SlotCtrl   one control response, nothing sent
SlotScrub  nothing
SlotNone   nothing
=========  ====================================================================

Every frame slot (Pkt, Drop and Punt) is retired to the epoch tracking once,
after its configuration has been read. A frame that is sent or not sent frees
``ceil(frame_len / 64)`` words of its port buffer and returns one credit of its
lane. This happens in frame order per lane, once the last beat of a sent frame
has been read out, and when a frame that is not sent reaches the head of its
lane. A control slot gives one response with the status in
``meta.ctrl.status`` and the data ``{W11, W10, W9, W8}`` (W8 in bits [31:0]).

Egress metadata
^^^^^^^^^^^^^^^

``tx_tuser_o`` is constant over the beats of a frame except ``sof``, which is
set on the first beat only.

====================  ============================  ===========================
Field                 Packets                       Punts
====================  ============================  ===========================
``egress_port``       B2                            ``cpu_port``
``queue``             B3 bits [3:0]                 ``cpu_queue``
``drop``              B4 bit 0                      0
``mirror``            B4 bit 1                      0
``mirror_session``    B5                            0
``ingress_port``      ``meta.port``                 ``meta.port``
``ts_ingress``        ``meta.ts_ingress``           ``meta.ts_ingress``
``perr``              ``meta.perr``                 ``meta.perr``
====================  ============================  ===========================

Lanes and timing
^^^^^^^^^^^^^^^^

Egress lane ``k`` carries the frames of ingress port ``k`` in arrival order.
Inside a frame a lane sends one beat per cycle while ``tx_tready_i`` is high,
and ``tkeep`` is all ones on every beat except the ``tlast`` beat, where it is
contiguous from byte 0. A lane holds one frame per credit, so its entry and
header row memories have 64 rows in a build of up to eight stages and 128 rows
above. A lane whose ``tx_tready_i`` is low stops only its own frames.

A lane starts a frame once its header row and its stream information are at
hand and the first three 32-byte halves of its payload (or the whole payload,
if shorter) have arrived from the port buffer. The payload reads of a frame
start in the cycle its lane entry arrives when the lane has no earlier entry
waiting and its reader is free. Within the refusal bound of the port buffer
(see `Port buffer reads`_) the reads that follow keep pace with the stream, so a
frame has no idle cycle inside it unless ``tx_tready_i`` is low.

A lane sends a beat by loading it into its output register, which presents it
from the next cycle. It sends the first beat of a frame in the cycle after it
sent the last beat of the frame before, or in the cycle the frame's header row
is written if that is later, provided the frame's stream information and
payload start are at hand and the output register is empty or ``tx_tready_i``
is high. A frame that is not sent needs neither its payload nor
``tx_tready_i``. It is retired in the cycle that the rule gives for its first
beat, and the frame after it counts that cycle as the last beat before it. A
row that arrives while its lane is still sending waits in the row memory, or in
the header register when it arrives as the last beat of the frame before is
sent. The row of an idle lane is taken from the input, and it is written 8
cycles after the lane entry, when the payload reads of that frame have
delivered their start even after the longest refusals. The latency of an idle
lane is therefore fixed, whatever the buffer banks of the frame and the traffic
of the window fetch.

The row memory has one port, which makes one exception to the rule. A frame
that ends in the cycle it starts from the row memory (a frame that is not sent,
or one of a single beat) delays the next frame by one cycle if the next row is
still in the memory and another row is written in that cycle.

=================================================  ========
Path                                               Cycles
=================================================  ========
``slot_i`` to lane entry                           4
``slot_i`` to header row write                     12
header row write to first egress beat, idle lane   1
``slot_i`` to first egress beat, idle lane         13
=================================================  ========
