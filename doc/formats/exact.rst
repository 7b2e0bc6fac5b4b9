Exact match table
=================

Every stage holds one exact match table (``lgs_exact``). It is a four-way cuckoo
hash table of ``DEPTH`` entries per way (256 to 4,096, default 1,024) with an
eight-entry stash. Each way is a dual-port RAM. Port A serves one lookup or
one scrub read per cycle and never stalls. Port B belongs to the insertion
engine, which also runs the post-reset sweep and writes back the entries that
scrub reads have corrected, so every write to the table is ordered by one
sequencer. A valid bit per slot is mirrored in flops, and the engine checks
occupancy there without reading the RAM. The stash is kept in flops and carries
no ECC.

A key can be placed in four slots, one per way. Inserts and deletes come from
the control plane over the table channel. An insert that finds its four slots
occupied moves installed keys to one of their other slots, at most 8 moves,
before it falls back to the stash. Keys in the stash are moved back into the
ways between commands once deletes have made room. Moves are written so that a
lookup never misses an installed key.

Entry
-----

A way entry is 169 data bits protected by a SECDED code (``lgs_secded_enc``)
with 9 check bits, 178 bits in all. The RAM word holds the data bits in bits
[168:0] and the check bits in bits [177:169].

=========  ==========  =====================================================
Bits       Field       Meaning
=========  ==========  =====================================================
31:0       ``data``    action data
39:32      ``action``  action index
167:40     ``key``     128-bit key, key byte ``i`` in key bits [8i+7:8i]
168        ``valid``   the slot holds a key
177:169    check       SECDED check bits over bits [168:0]
=========  ==========  =====================================================

An empty slot holds the code word of all-zero data bits. A stash entry has the
same fields without check bits.

Index computation
-----------------

The slot of a key in each way is taken from two CRC-32 values with the zlib
polynomial and bit order. The seed is passed as the previous CRC value, as in
``zlib.crc32(data, seed)``.

* ``crc_a`` = ``zlib.crc32(bytes([k0, k1, ..., k15]), seed_a)``
* ``crc_b`` = ``zlib.crc32(bytes([k15, k14, ..., k0]), seed_b)``

Here ``ki`` is key byte ``i``. The slot index of way ``w`` is a 12-bit field of
these values reduced to its low log2(``DEPTH``) bits.

===  ==================
Way  Slot index
===  ==================
0    ``crc_a`` [11:0]
1    ``crc_a`` [23:12]
2    ``crc_b`` [11:0]
3    ``crc_b`` [23:12]
===  ==================

The lookup port receives ``crc_a`` and ``crc_b`` from ``lgs_xbar_hash``, which
uses ``seed_a_o`` and ``seed_b_o``. The insertion engine computes the same
values for the keys it handles.

Lookup
------

A lookup presented in cycle ``t`` (``lkp_valid_i`` high) gives its result in
cycle ``t+4``. All four ways are read at the slot indices of the key, and the
stash is compared, in cycle ``t``. The lookup therefore sees the table exactly
as it stands at the start of cycle ``t``, before any write of that cycle.
A single-bit error in an entry read is corrected before the compare. Port A
never writes, so the stored entry keeps its error until a scrub step or an
insert rewrites it.

A candidate is a clean hit when it has no uncorrectable error, its ``valid``
bit is set and its key equals the lookup key. A stash entry is a hit when it
is valid and its key matches.

==========================================  =======  =======  ======================
Candidates                                  hit      dbe      action and data
==========================================  =======  =======  ======================
at least one clean hit                      1        0        of the hit
no clean hit, an uncorrectable entry read   0        1        zero
no clean hit, no uncorrectable entry        0        0        zero
==========================================  =======  =======  ======================

An uncorrectable error counts in any of the four entries read, whether the
slot is occupied or not. A key is installed in at most one place, so two
clean hits with different contents cannot occur. During a move the two copies
of a key are identical. When several candidates hit, way 0 to way 3 and then
the stash take priority in that order.

Table operations
----------------

The table channel carries one request at a time. ``tbl_req_ready_o`` is high
only while the engine is idle and the sweep has finished. Every accepted
request is answered by exactly one pulse of ``tbl_rsp_o.valid``. The set of
installed keys changes for lookups at the response. A lookup presented before
the response cycle sees the old set, and a lookup presented in the response
cycle or later sees the new one. An insert with a chained drain (see `Stash
drain`_) is the exception, because its key is installed from the cycle after
its last write and the response follows the drain. The moves of an insert and
of a drain do not change the set.

==============  ======================  =======================================
Operation       Status                  Condition
==============  ======================  =======================================
``TblInsert``   ``StOk``                key installed, ``moves`` 0 to 8
``TblInsert``   ``StDup``               key already in a way or the stash
``TblInsert``   ``StFull``              no path of 8 moves and the stash full
``TblInsert``   ``StEccError``          uncorrectable error in an entry read
``TblDelete``   ``StOk``                key removed
``TblDelete``   ``StMissing``           key not installed
``TblDelete``   ``StEccError``          key not found, uncorrectable candidate
``TblSeed``     ``StOk``                seeds written
``TblSeed``     ``StLocked``            table holds at least one key
other           ``StBadOpcode``         unknown operation
==============  ======================  =======================================

``moves`` is zero in every response except an ``StOk`` insert. No operation
that answers with a status other than ``StOk`` changes the table, the stash or
the seeds.

Insert
~~~~~~

An insert hashes the key and reads its four candidate slots through port B,
compares the key with the stash, and checks the candidate slots in the valid
mirror. It then decides in this order:

1. The key matches a valid candidate without uncorrectable error, or a valid
   stash entry. The answer is ``StDup``.
2. An occupied candidate has an uncorrectable error. The answer is
   ``StEccError``.
3. A candidate slot is empty. The key is written into the empty candidate of
   the lowest way, with 0 moves.
4. Otherwise a path is searched.

A path is a chain of slots ``p0``, ``p1``, ..., ``pn``. The new key goes to
``p0``, one of its candidates. The key in ``p(i-1)`` moves to ``pi``, one of its
own other three slots, and ``pn`` is empty. The number of moves is ``n``, from 1
to 8, and the path takes ``n`` + 1 writes.

The search proceeds level by level. At level 1 the four keys in the candidate
slots are read. At every level the keys read are hashed with the current
seeds, and their other slots are checked in the valid mirror. When one of them
has an empty slot, the path ends there. Otherwise one of the keys read becomes
the next link of the path, and the keys in its other slots are read for the
next level. A slot that is already on the path is never read again and never
becomes a link, so the slots of a path are all distinct. The search stops
after level 8, or earlier when no key read has a slot off the path.
The choice of link among the candidates of a level is implementation-defined.

Every entry that the search reads is a possible victim. An uncorrectable error
in any of them ends the insert with ``StEccError`` before anything is written,
even when a path that avoids the damaged entry exists, and the key is not
placed in the stash. The table, the stash and the valid mirror are unchanged,
and the read that found the error gives an ECC event. A single-bit error in a
moved entry is corrected when the entry is written to its new slot. A moved
key is written from the copy that the search decoded, so an error that strikes
its old slot after the search has read it is overwritten by the next write of
the path and the key is not lost.

When the search finds no path, the key is written into a free stash entry and
the answer is ``StOk`` with 0 moves. When the stash is full as well, the
answer is ``StFull``.

A found path is written from its empty end: ``pn`` first, then ``p(n-1)``, and
``p0`` with the new key last, one write per cycle. After each write the moved
key is held in both its old and its new slot, and the following write replaces
the old copy with the next key of the path. Every installed key is therefore
present in at least one slot in every cycle, and a lookup never misses an
installed key while it is being moved.

Stash drain
~~~~~~~~~~~

A delete that clears a way slot marks every key then held in the stash for one
more search. While no request is presented, the engine takes the marked keys
one at a time, lowest stash entry first, and searches a place for each exactly
as for an insert, with at most 8 moves. When a place is found, the path is
written as for an insert, the stash key last, and the stash entry is cleared in
the following cycle. The key is then held in its way and in the stash for one
cycle, so a lookup finds it throughout. When no place is found, or a read finds
an uncorrectable error, the key stays in the stash, nothing is written and the
mark is removed.

A drain has no response and does not change the set of installed keys. A
request presented during a drain search ends the search at once, and the key
keeps its mark for a later attempt. A drain whose writes have begun finishes
them first, which takes at most 9 cycles.

Because a request ends these drains, keys that enter the stash while commands
arrive back to back would otherwise stay there. An insert that is placed in a
way with ``n`` < 7 moves while the stash holds keys is therefore followed by a
chained drain of one stash key before the insert is answered. The stash keys
take turns, from the entry after the one searched last. The search of a
chained drain stops after level 7 - ``n``, and otherwise the drain runs like
the drains above. An insert with its chained drain takes no longer than an
insert with 8 moves.

Delete
~~~~~~

A delete reads the candidate slots and compares the stash like an insert. A
clean hit in a way is cleared with one write of an empty entry, and a hit in
the stash clears that stash entry. When the key is found nowhere the answer is
``StMissing``, unless an occupied candidate has an uncorrectable error, in
which case it is ``StEccError`` and nothing is written.

Seeds
~~~~~

``TblSeed`` writes ``seed_a`` from key bits [31:0] and ``seed_b`` from key bits
[63:32]. While any way slot or stash entry is valid the answer is ``StLocked``
and the seeds keep their values. Both seeds are zero after reset.

Latency
~~~~~~~

Response times are counted from the cycle in which the request is accepted.
A request that is decided from its candidates without a write (``StDup``,
``StMissing``, ``StEccError`` of a candidate, or a delete from the stash) is
answered after 6 cycles.

==============================================  ==========
Outcome                                         Cycles
==============================================  ==========
``TblSeed`` or unknown operation                1
decided from the candidates, no write           6
insert into an empty candidate                  7
delete from a way                               7
insert with a path of ``n`` moves               4 + 6n
insert with a chained drain                     at most 52
insert into the stash, or ``StFull``            at most 43
``StEccError`` in a victim                      at most 41
==============================================  ==========

A drain can hold off acceptance for at most 9 cycles, so every insert is
answered within 61 cycles of the first cycle in which it is presented. Scrub
write-backs never hold the engine, so the bound holds at every scrub rate and
number of damaged entries.

Reset and sweep
---------------

After reset the engine writes an empty entry to every slot of the four ways,
one slot index per cycle in all ways together, which takes ``DEPTH`` cycles.
The valid mirror and the stash are cleared by the reset itself.
``init_done_o`` is then asserted and stays high until the next reset. Before it
is asserted, requests are not accepted, scrub requests are ignored and lookup
results are undefined.

Scrub and ECC events
--------------------

A scrub request (``scrub_valid_i`` for one cycle) names slot index
``scrub_index_i`` modulo ``DEPTH``. It takes the cycle of a lookup, so
``lkp_valid_i`` and ``scrub_valid_i`` are never high together. The slot is read
in all four ways through port A in the cycle of the request and decoded like a
lookup. A scrub step therefore needs no engine time and is never delayed or
dropped, at any rate up to one request per cycle.

Every way with a single-bit error is written back with its corrected entry
through port B, in the cycle the decoded entry is ready. The engine has
priority on port B. A write-back that meets an engine access of the same way
instead sets the repair mark of its group of 16 slots, one mark per group and
way. A way with a marked group reads the 16 slots of the lowest marked group
through port B in cycles that the engine and the write-backs leave free,
clearing the mark as the scan starts, and writes every corrected entry back
three cycles after its read. A repair write that meets an engine access or a
write-back marks its group again. A mark stands for any number of corrections
in its group, so none is lost at any scrub rate.

A write-back or repair write is dropped only when the engine or another
correction writes the same slot between the read and the write-back, because
that write has already replaced the damaged word with a new code word. A write-back therefore never
undoes a move, an insert or a delete. An uncorrectable entry is reported and
left unchanged.

``ecc_evt_o`` holds one event per RAM port and way. Every lookup, scrub and
engine read of a word with an error gives one event, in the port of that read,
with ``unit`` = ``EccExact``. A lookup that reads three damaged entries gives
three events, and a damaged entry that is read by a lookup and by the engine in
the same cycle gives an event on each port. Events are never merged or
dropped.

A single-bit error found by a scrub step is reported once, by the step or by
the repair that corrects it. When the write-back of the step sets a repair
mark, or a repair write corrects the entry between the step's read and its
write-back, the step gives no event and its write-back is not made, and the
repair write gives the event. Every repair write gives one corrected event,
also for an entry that no scrub step has read yet, which the scrub step then
finds clean. A repair write is dropped with no event when a write-back or the
engine writes its entry between the repair read and the repair write. A repair
read gives no event, and an uncorrectable entry met by a repair scan is left
to the scrub steps and lookups that read it. A marked entry that the engine
rewrites before its repair is therefore not reported.

======  ======================================================  ===============
Port    Events                                                  Event cycle
======  ======================================================  ===============
0 to 3  port A of way 0 to 3, by lookups and scrub steps        read cycle + 4
4 to 7  port B of way 0 to 3, by the engine (candidates, the    read cycle + 3
        keys read by a search, drains)
4 to 7  repair writes of way 0 to 3                             write cycle + 3
======  ======================================================  ===============

A repair write takes port B in a cycle without an engine access, so its event
never meets an engine read event of the same way.

==================  =======================================================
Field               Value
==================  =======================================================
``dbe``             1 for an uncorrectable error, 0 for a corrected one
``index`` [11:0]    slot index
``index`` [13:12]   way
``index`` [15:14]   zero
==================  =======================================================

Model rules
-----------

The following results depend only on the sequence of operations and on which
keys are installed, and a model that keeps the set of installed keys predicts
them exactly: ``StDup``, ``StMissing``, ``StLocked``, ``StOk`` of a delete,
and every lookup result on a table without injected errors. After ``StOk`` of
an insert the key is installed with its action and data. After any other
status nothing has changed.

The slot that a key occupies, the number of moves of an insert and the choice
between ``StOk`` and ``StFull`` depend on the placement of earlier keys and are
implementation-defined, within these bounds:

* ``moves`` is at most 8
* ``moves`` is 0 when a candidate of the key is empty
* ``StFull`` is returned only when the stash holds 8 keys

Ports
-----

====================  ===  =================  ==================================
Port                  Dir  Type               Description
====================  ===  =================  ==================================
``lkp_valid_i``       in   1                  lookup in this cycle
``lkp_key_i``         in   128                lookup key
``lkp_crc_a_i``       in   32                 ``crc_a`` of the key
``lkp_crc_b_i``       in   32                 ``crc_b`` of the key
``res_valid_o``       out  1                  result of the lookup of cycle t-4
``res_hit_o``         out  1                  clean hit
``res_dbe_o``         out  1                  no clean hit, uncorrectable entry
``res_action_o``      out  8                  action index of the hit
``res_data_o``        out  32                 action data of the hit
``seed_a_o``          out  32                 seed of ``crc_a``
``seed_b_o``          out  32                 seed of ``crc_b``
``tbl_req_valid_i``   in   1                  table request
``tbl_req_i``         in   ``lgs_tbl_req_t``  operation, key, action, data
``tbl_req_ready_o``   out  1                  request accepted
``tbl_rsp_o``         out  ``lgs_tbl_rsp_t``  response pulse, status, moves
``scrub_valid_i``     in   1                  scrub step request
``scrub_index_i``     in   16                 scrub slot index
``ecc_evt_o``         out  ``lgs_ecc_evt_t``  ECC event pulses, one per RAM port
                           [8]                and way
``init_done_o``       out  1                  sweep finished
``stage_i``           in   4                  stage number, tied at the top
====================  ===  =================  ==================================

The only parameter is ``DEPTH`` (entries per way, a power of two from 256 to
4,096).
