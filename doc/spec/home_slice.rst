Home slice
----------

This section lists what a home slice shows at its ports and registers beyond
the home rules above.

Link credits and readiness
~~~~~~~~~~~~~~~~~~~~~~~~~~

After reset each slice sweeps its tag and filter arrays and raises its ready
output once every array reports the sweep done, at most 514 cycles after
reset in both builds (the filter has 512 rows per bank and the data array is
not swept). The slice grants 4 credits on each of REQ, RSP and DAT, only once
it is ready and ``noc_ready`` is high, and grants no SNP credits. It never
withholds an RSP credit. It withholds a REQ credit while a RetryAck or a
PCrdGrant waits for its RSP queue, and a DAT credit for up to three cycles per
partial write beat ahead of it or a cycle per line copy.

Identifiers
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - DBID of Comp, CompDBIDResp and CompData from the slice
     - tracker entry, 0 to 62
   * - TxnID of a snoop
     - tracker entry, with bit 6 set for a back-invalidation, and the
       maintenance entry (63) for the SnpCleanInvalid of a filter rebuild
   * - TxnID of a memory request
     - 0 to 62 for an entry, 63 for the maintenance entry (poison writes of
       the filter purge and writes of a filter rebuild), 64 to 71 for the
       victim buffer
   * - ``pcrd_type`` of RetryAck and PCrdGrant
     - the request's class, ``qos[3:2]``
   * - class of the grant returned by PCrdReturn
     - the PCrdReturn's ``pcrd_type``

A CompAck, write data and snoop answers must carry the DBID or TxnID given
above. Requests without ``allow_retry`` must use a grant of the class named by
``qos[3:2]``; one that finds no grant is still admitted when an entry is free
and is recorded as a protocol error. A PCrdReturn gives back one grant of the
class named by its ``pcrd_type``, whatever its ``qos``. One that names a class
with no grant outstanding changes nothing.

A class has at most one PCrdGrant outstanding per eight tracker entries (8 in
both builds, and 1 in a tracker of fewer than 16 entries), so
``CLASS_GRANTED`` never exceeds that limit. Grants of a class go to its
retried requesters oldest first, and a requester owed several grants goes
back to the end of the queue after each one.

The entries of a class's reserved minimum (``CLASS_MIN``) are kept from the
other classes. A class is below its minimum while its ``CLASS_USED`` plus
``CLASS_GRANTED`` is less than its ``CLASS_MIN``, and the difference is its
unused minimum. The grants a class is owed are its RetryAcks less its
PCrdGrants, counted only up to its grant limit less its ``CLASS_GRANTED``.

- A request with ``allow_retry`` set of a class below its minimum is admitted
  at once while its unused minimum is greater than the grants its class is
  owed. Requests and grants of the other classes never change this, and an
  entry retired or a grant returned counts from the second cycle after it.
  The rule holds while the free entries less the grants outstanding cover
  the unused minimums of all classes, which every admission and grant keeps.
  Only a ``CLASS_MIN`` raised while the slice is busy, or a request without
  ``allow_retry`` that found no grant, can break that until entries retire.
- Otherwise a request with ``allow_retry`` set is admitted only while the
  free entries less the grants outstanding exceed the unused minimums of the
  other classes plus the grants owed to every class.
- A PCrdGrant is sent only while the free entries less the grants outstanding
  exceed the unused minimums of the other classes. Of the classes that have
  waiters and can be granted, the highest class below its minimum gets the
  next grant, and otherwise the highest class. The minimum is judged on the
  counts of the previous cycle.

A class below its minimum therefore reaches it with no RetryAck while it has
no waiters, and the other classes keep every entry they hold.

Completions
~~~~~~~~~~~

- ReadNoSnp completes with CompData UC, and ReadOnce with CompData I. Both
  expect a CompAck only when the request's ``exp_comp_ack`` is set.
- A ReadOnce of a line that a cluster owns is served by that owner through
  SnpOnceFwd, and otherwise by the slice. The slice never sends SnpOnce.
- ReadShared, ReadClean, ReadNotSharedDirty, ReadUnique and CleanUnique
  always expect a CompAck (``comp_ack_req`` set).
- WriteBackFull, WriteCleanFull, WriteEvictFull, WriteNoSnpFull and
  WriteUniqueFull get one CompDBIDResp. For WriteUniqueFull it is sent only
  after every other copy of the line has been invalidated.
- WriteBackPtl, WriteNoSnpPtl and WriteUniquePtl also get one CompDBIDResp.
  Only the bytes whose ``byte_en`` bit is set replace the line, and a granule
  that is partly written keeps its old poison as well as the new. The
  CompDBIDResp may come a memory read later than for the full opcode.
  WriteUniquePtl snoops the other holders with SnpCleanInvalid, so dirty data
  is merged.
- A partial write whose base line came from a memory read with an error
  still gets CompDBIDResp OK. The merged line keeps every granule of the
  failed beat poisoned except those that the write fills completely, which
  take the writer's poison, and it is stored like any other line.
- A WriteUniquePtl, WriteUniquePtlStash or WriteNoSnpPtl may send
  WriteDataCancel with ``byte_en`` zero in place of either data beat. That
  half of the line then keeps its data and poison. The rest of the write
  goes ahead as sent, since its CompDBIDResp has already gone out and its
  snoops are not undone. Apart from these and an atomic's operand, a
  requester must not send WriteDataCancel. The slice does not check it, and
  a full write or a copy-back with a cancelled beat leaves its own line with
  an unspecified value.
- MakeUnique gets Comp UC with ``comp_ack_req`` set, after every other holder
  has answered its SnpMakeInvalid.
- CleanShared, CleanInvalid and MakeInvalid get Comp I. CleanShared sends
  SnpCleanShared to the owner only, CleanInvalid and MakeInvalid send
  SnpCleanInvalid or SnpMakeInvalid to every holder. Dirty data of a cleaning
  request is written to memory before any later request to the line is
  served. MakeInvalid discards dirty data.
- A CompData forwarded by a snooped cluster carries the slice's node ID in
  ``home_nid`` and the slice's snoop TxnID as DBID, so its CompAck reaches
  the slice like any other.
- A CleanUnique whose requester the filter no longer shows is never
  forwarded. Every holder, the owner included, gets SnpUnique, and the slice
  sends CompData UC itself. Dirty data returned by the owner is written to
  memory before any later request to the line is served.
- Poison is carried by the ``poison`` bits alone. CompData from the slice
  has ``resp_err`` OK whatever its poison, a system cache hit on a line with
  poisoned granules included (a double-bit data error, poison written by a
  requester or taken from memory). The exceptions are EXOK (exclusive
  monitor), NDERR (requests that are not served, and a cancelled atomic
  operand) and DERR: a CompData beat made from a memory read beat that came
  back with ``resp_err`` other than OK carries DERR, with every granule of
  the beat poisoned. The other beat of that line carries its own code.
- An owner may answer SnpSharedFwd, SnpCleanFwd or SnpNotSharedDirtyFwd
  from UD or SD by forwarding CompData SC, keeping SC and passing the dirty
  line to the slice with SnpRespDataFwded SC_PD. It may answer SnpOnceFwd
  the same way but forwards CompData I (home rules, Unique grants and
  forwarding). The slice writes that line to memory.

Set index
~~~~~~~~~

Sets are taken from the low bits of the line address. The slice does not
remove the bits that the requester's address map used to choose the slice.

.. list-table::
   :header-rows: 1

   * - array
     - large build
     - small build
   * - system cache set (tags and data)
     - PA[15:6], 1,024 sets
     - PA[14:6], 512 sets
   * - system cache tag
     - PA[47:16]
     - PA[47:15]
   * - snoop filter set
     - PA[16:6], 2,048 sets
     - PA[16:6], 2,048 sets
   * - snoop filter tag
     - PA[47:17]
     - PA[47:17]

Lines whose addresses agree in PA[16:6] therefore share a filter set and a
cache set in both builds.

Header parity
~~~~~~~~~~~~~

A flit that reaches the slice with bad header parity is used as received, and
an uncontainable error is recorded (source 0 in the error table below). A
request with bad header parity is therefore served by the fields it carries,
and a request whose only fault is the parity bit completes as usual. The slice
neither drops nor answers such a request with an error, because a corrupted
field could name another requester or transaction.

Isolation
~~~~~~~~~

``cp_hn_isolate[c]`` is a level from cluster port *c*. Every entry that waits
on an isolated cluster completes from the answers of its port, so no request
waits for anything below.

- When the filter shows an owner in UC, UD or SD other than the requester,
  that owner's cluster is isolated at the completion pass, and no snoop data
  came back, the line counts as lost. The slice writes the line to memory
  with zero data and every granule poisoned (WriteNoSnpFull with the entry's
  TxnID), drops its cache copy, and sends any CompData it owes the requester
  with zero data, every granule poisoned and ``resp_err`` OK. A forward cut
  by the isolation (SnpRespFwded) gets no CompData from the slice, but the
  line is written poisoned all the same. A WriteUniquePtl takes the
  all-poison line as the base its bytes are merged into, so the bytes it
  leaves alone read poisoned. WriteUniqueFull and MakeUnique are served as
  usual, because they rewrite the whole line.
- Snoop data that did come back (from the cluster or as the port's poisoned
  beats) is used as it is.
- A filter victim whose owner in UC, UD or SD answers its back-invalidation
  by proxy with the isolated flag is written to memory with zero data and
  every granule poisoned (WriteNoSnpFull with a victim buffer TxnID), and its
  cache copy is dropped.

On the rising edge of ``cp_hn_isolate[c]`` the slice raises
``hn_cp_purge_busy[c]`` one cycle later and purges its filter for *c*. It
holds the bit high until the purge is done. A cluster isolated while a purge
runs for another one is purged by the following walk, and its bit is high
from the start.

The purge walks the 2,048 filter sets in order. In every way that names the
cluster, it clears the cluster's presence bit and frees a way that is left
with no holder. Where the cluster was owner in UC, UD or SD, the line is
written to memory with zero data and every granule poisoned (WriteNoSnpFull
with TxnID 63), the cache copy is dropped and the owner is cleared. Lines the
cluster held in SC only are not touched. A LOST way loses the cluster's bits
as well and stays LOST (Array errors).

- A set with an active request (awake, sleeping or blocked), or with a
  rebuild-pending way, is skipped and walked again once the walk is over,
  until a walk skips nothing.
- Unless a hold is given up (below), no set is skipped by more than four
  walks of one purge. The fifth walk stops at every set it finds busy and
  holds the first pass of each request to that set that has not made a pass
  yet, except the maintenance entry's. Once the requests of the set that have made a pass are retired, the
  set is purged, the held requests go on and the walk moves to the next set.
  A purge therefore ends after at most five walks, plus the time the busy
  sets of the fifth walk need to drain.
- A hold that has lasted 8,192 cycles is given up, and its set is walked
  again after the walk, held once more. This covers a request that has made
  a pass and needs a filter way of the set while every other way belongs to
  the line of a held request.
- A request to a line whose poison write is open waits until the memory port
  has accepted the write.
- The purge takes pass slots that no request wants, and at least one in every
  16 cycles while it waits. A purge pass that an older pass of its set
  delays takes every following slot until it is issued. With an idle slice a
  purge takes about 2,048 cycles, plus for each poisoned line the time until
  the memory port has accepted its write.
- A CopyBack that reaches the slice after the purge cleared its requester is
  discarded, as is every CopyBack from a requester the filter does not show.

Every line that the filter showed the isolated cluster owning in UC, UD or SD
reads poisoned from then on, until it is fully written. This includes lines
it held clean.

Array errors
~~~~~~~~~~~~

The slice corrects and reports errors in its cache tags, cache data and
filter as below. Injected errors (see the home slice array error injection)
are handled in the same way.

.. list-table::
   :header-rows: 1

   * - error
     - action
     - class
   * - single-bit, cache tag or filter word
     - corrected in the pass, the row written back, counted
     - corrected
   * - single-bit, cache data granule
     - corrected in the data sent, the line written back, counted
     - corrected
   * - double-bit, cache data granule
     - granule delivered poisoned, the line written back with its poison bit
       set, so it reads poisoned until the granule is fully written again
     - deferred
   * - double-bit, cache tag word that may hold a dirty line
     - way invalidated. A dirty line's data is lost, and later reads of the
       line return the older value in memory
     - uncontainable
   * - double-bit, cache tag word known clean
     - way invalidated, the line is read from memory again
     - uncorrected, contained
   * - double-bit, filter tag word
     - way marked LOST (below)
     - uncorrected, contained
   * - double-bit, filter vector word
     - way held for a rebuild (below)
     - uncorrected, contained

A tag word keeps its dirty bit in three copies under one code. A word with a
double-bit error is known clean when no copy reads set, or when exactly one
does and the syndrome is not the one of flipping the other two copies. Two
flipped bits cannot turn a dirty line into either. Every other double-bit tag
error is reported uncontainable, also when the way was invalid or clean.

A LOST way has lost its line and holders. It never hits and is never chosen
as a victim. A read, CleanUnique, MakeUnique, WriteUnique, CleanShared,
CleanInvalid, MakeInvalid or atomic that misses every other way of a set with
a LOST way first sends SnpCleanInvalid for its line to every other cluster,
and is then served as a request to a line no cluster holds. A ReadUnique,
CleanUnique, MakeUnique, CleanShared, CleanInvalid, MakeInvalid or atomic
from a cluster sends the snoop to its requester as well, because the
requester may hold the line, and in SD its copy is the only dirty one. An
atomic sends this broadcast in place of its SnpUnique to the holders, and
its ALU runs only once every answer is in (Atomics, exclusives, stash and way
partitions, Atomics on a LOST or rebuilding line). Its data is used like
that of any other cluster and its copy is gone when the slice answers, so a
CleanUnique that took the broadcast always gets CompData UC. When a cluster returns dirty data to
that snoop, the line was a lost one: the first LOST way becomes its entry
again, and the dirty data is used as snoop data of the request. A CopyBack
(WriteBackFull, WriteBackPtl, WriteCleanFull, WriteEvictFull) that misses every
other way of such a set is accepted unless it carries I, because its writer
may hold the lost line. A LOST way stays until software writes
``LOST_RELEASE``, which frees every LOST way of the slice. Software must first make sure that no cluster holds a line that a
LOST way may have tracked, for instance by cache maintenance in every cluster.

A LOST way keeps its vector word. When that word names an owner in UC, UD or
SD whose cluster is isolated, the owner's copy may have been the only valid
one, and the purge cannot poison the line because its address is gone. Every
lookup that finds such a way records an uncontainable error (source 4,
``ERR_SYNDROME`` bit 14), so the loss is recorded before a request for the
lost line is served from the system cache or memory with its older value.
The purge pass of the set clears the purged cluster from the vector word of
every LOST way, so the loss is recorded only from the isolation up to that
pass. Note that a LOST way still names an owner that has written the line
back since, so the record can also be made for a line that was not lost. A
LOST way whose vector word has failed as well names no holder, and its loss
is not recorded.

Filter rebuild
~~~~~~~~~~~~~~

A double-bit error in a vector word leaves the line known but not its
holders. The pass that finds it writes the way back as rebuild pending: the
tag stays, the vector word is cleared, and the way never hits, is never chosen
as a victim and is left alone by the purge. The slice then rebuilds the line
with its maintenance entry, which holds one line at a time:

1. The maintenance entry takes the line as a request would. It waits behind
   any request already active on the line or waiting for it, and a request to
   the line that arrives later waits behind the maintenance entry.
2. Its first pass sends SnpCleanInvalid for the line to every cluster, those
   outside the domain included, whose port answers by proxy. The completion
   pass runs once every answer is in.
3. The completion pass frees the pending way. Dirty data returned by a
   cluster is then installed dirty in the system cache (the way that holds
   the line, else an invalid or clean victim way), or written to memory with a
   WriteNoSnpFull of TxnID 63 when no way can take it.
4. If no cluster returned dirty data while a cluster is isolated and its
   purge has not ended, the line is written to memory with zero data and
   every granule poisoned (TxnID 63) and its cache copy is dropped, because
   the isolated cluster may have owned it. A purged cluster holds no line, so
   it no longer counts.
5. The entry retires once any memory write has been accepted, and the next
   request to the line is woken. No cluster holds the line at that point.

The maintenance entry starts a rebuild when it is free and no poison write of
the purge holds its slot. The two take turns. A pending way that is not taken
at once is found again by the next lookup of its set, so a rebuild is never
dropped when several ways fail.

A request that reaches the pending way of its own line before the maintenance
entry treats it as a LOST way of that line, and the requests listed for a LOST
way send the same broadcast to the same clusters. Dirty data returned
makes the pending way the line's entry again, and otherwise the request is
served as a request to a line no cluster holds, taking the pending way when it
needs one. A write-unique or an atomic leaves no holder, so it frees the
pending way in either case (home rules, Lost vector words).

If no dirty data came back while a cluster is isolated and its purge has not
ended, that cluster may have owned the line, so the line is served as for an
isolated owner (Isolation above). The isolation and the purge are taken as
they stand at the pass that serves the request. The purge cannot have ended
by then, because a set with an active request or a rebuild-pending way is
walked again, and a way that becomes pending after the walk has passed its set
no longer names the purged cluster.

A CopyBack is accepted. Any other pass that finds its line pending assumes
that every cluster may hold it, so a ReadShared completed on that pass is
granted SC. When the maintenance entry reaches a line that is no longer
pending, it retires without a snoop.

The error is recorded once, by the pass that finds it (source 4, class
uncorrected contained, ``ERR_SYNDROME`` bit 12 set). The rebuild adds no
record. While a rebuild is waiting or running, a purge does not end, so
isolation cannot be cleared before the rebuild has asked the isolated
cluster's port.

Error record
~~~~~~~~~~~~

The slice reports through the record sources below, one event per source and
cycle. Each lookup reads one tag row and one filter row and reports at most
one error from each, the more severe when a row has several. A data read
reports at most one error. Every corrected event adds one to
``ERR_CE_COUNT``. The source is ``ERR_SYNDROME`` [23:16], and the table gives
[15:0].

.. list-table::
   :header-rows: 1

   * - source
     - event
     - class
     - address (``ADDR_VALID``)
     - ``ERR_SYNDROME`` [15:0]
   * - 0
     - header parity at REQ, RSP or DAT ingress
     - uncontainable
     - the request's address as received for REQ (set), otherwise clear
     - channel: 1 REQ, 2 RSP, 3 DAT (the first of these when several fail in
       one cycle)
   * - 1
     - data parity at DAT ingress
     - deferred
     - clear
     - [3:0] granules of the beat poisoned by the check, [8] the beat's
       ``data_id``
   * - 2
     - protocol error: RSP or DAT opcode that the slice does not take, a SNP
       flit, a request without ``allow_retry`` that found no grant
     - uncontainable
     - clear
     - cause: 1 RSP, 2 DAT, 3 SNP, 4 request without a grant (the first of
       these when several occur in one cycle)
   * - 2
     - cancelled atomic operand (Atomics, exclusives, stash and way
       partitions, Cancelled operand)
     - uncorrected, contained
     - the atomic's ``addr`` (set)
     - cause 5
   * - 3
     - single-bit error in a cache tag word
     - corrected
     - the line of the failing way (set)
     - as below
   * - 3
     - double-bit error in a cache tag word, line known clean
     - uncorrected, contained
     - clear
     - as below
   * - 3
     - double-bit error in a cache tag word, any other
     - uncontainable
     - clear
     - as below
   * - 4
     - single-bit error in a filter tag or vector word
     - corrected
     - clear, the address holds the lookup's line
     - as below
   * - 4
     - double-bit error in a filter tag or vector word
     - uncorrected, contained
     - clear, the address holds the lookup's line
     - as below
   * - 4
     - LOST way whose vector word names an isolated owner (Array errors)
     - uncontainable
     - clear, the address holds the lookup's line
     - as below
   * - 5
     - single-bit error in a cache data granule
     - corrected
     - the line read (set)
     - as below
   * - 5
     - double-bit error in a cache data granule
     - deferred
     - the line read (set)
     - as below

A protocol error and a cancelled operand in the same cycle make one event of
class uncontainable with the protocol error's cause. A cycle with either
adds one to ``PROTOCOL_ERRORS``.

``ERR_SYNDROME`` [15:0] of sources 3 to 5 holds:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 7:0
     - SECDED syndrome of the failing word
   * - 11:8
     - way (sources 3 and 4) or granule (source 5) of the failing word, the
       lowest when several fail
   * - 12
     - the failing word is a filter vector word
   * - 13
     - double-bit error
   * - 14
     - a LOST way names an isolated owner (source 4). Bits 13:0 describe a
       word that failed in the same lookup, and otherwise bits 11:8 hold the
       LOST way and the other bits are zero

System cache victims
~~~~~~~~~~~~~~~~~~~~

The system cache is written back. A dirty line chosen as a victim by a fill
or a writeback goes to the victim buffer and is written to memory with a
WriteNoSnpFull of TxnID 64 to 71. Until the memory port has accepted that
write and taken its data, a request to the line waits, so it never reads the
old value from memory, and a second write of the line is not sent. A single-bit
error in a dirty victim is corrected in the data written and counted.

Patrol scrub
~~~~~~~~~~~~

When ``SCRUB_INTERVAL`` is not zero, the slice counts the cycles since its
last scrub pass. A pass falls due when the count reaches ``SCRUB_INTERVAL``
and is made in the next cycle in which no request wants the pipeline, so an
idle slice makes one pass every ``SCRUB_INTERVAL`` + 1 cycles. A scrub pass reads filter set *s*, cache set
*s* mod the cache set count, and data way *w* of that cache set when its tag
is valid. *s* counts from 0 to 2,047 and then *w* moves on, so every data way
is read once in 32,768 scrub passes. Errors found are handled as in the
table above, so a stored single-bit error is corrected in storage and counted
once.

A new ``SCRUB_INTERVAL`` applies to the interval under way. The next pass
falls due once the count reaches the new value, at once if it already has, so the first pass after the scrubber is turned on is
due within the new interval. A pass that falls due while a purge or a
``LOST_RELEASE`` walk runs is made when the walk ends.

Requests that are not served
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The slice answers the opcodes below with error NDERR and changes no state.
Error data is zero with all poison bits set.

.. list-table::
   :header-rows: 1

   * - requests
     - answer
   * - AtomicStore of a size or alignment that is refused
     - CompDBIDResp NDERR, write data taken and dropped
   * - AtomicLoad, AtomicSwap, AtomicCompare of a size or alignment that is
       refused
     - DBIDResp NDERR and CompData NDERR, write data dropped
   * - ReadShared, ReadClean, ReadNotSharedDirty, ReadUnique from a node that
       is not a cluster port
     - CompData NDERR
   * - MakeUnique from a node that is not a cluster port, DVMOp, reserved
       opcodes
     - Comp NDERR

Registers
~~~~~~~~~

The slice page holds these blocks after the common head. Offsets not listed
read as zero and ignore writes.

.. list-table::
   :header-rows: 1

   * - offset
     - block
   * - 0x100 to 0x11F
     - home address map (memory port section, Home address map)
   * - 0x140 to 0x15F
     - error injection of the system cache tags
   * - 0x160 to 0x17F
     - error injection of the system cache data
   * - 0x180 to 0x19F
     - error injection of the snoop filter
   * - 0x200 and above
     - slice registers below
   * - 0x300 to 0x31F
     - way partitions (Atomics, exclusives, stash and way partitions,
       Way partitions)

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - contents
   * - 0x200
     - ``CLASS_MIN``
     - RW
     - 4 per class (0 with fewer than 32 entries)
     - [8c+6:8c] reserved minimum of class *c*, written per byte
   * - 0x204 + 4p
     - ``PORT_LIMITp``
     - RW
     - 64 / slices, 32 / slices
     - [6:0] reads, [14:8] writes in flight allowed at memory port *p*
       (*p* = 0 to 5)
   * - 0x240
     - ``STATUS``
     - RO
     - 0, [16] set once the slice is ready
     - [7:0] entries in use, [16] slice ready
   * - 0x244
     - ``CLASS_USED``
     - RO
     - 0
     - [8c+7:8c] entries held by class *c*
   * - 0x248
     - ``CLASS_GRANTED``
     - RO
     - 0
     - [8c+7:8c] PCrdGrants of class *c* not yet used or returned
   * - 0x24C
     - ``PROTOCOL_ERRORS``
     - RO, write clears
     - 0
     - unexpected messages, saturating
   * - 0x250 + 4p
     - ``PORT_OUTp``
     - RO
     - 0
     - [6:0] reads, [14:8] writes in flight at memory port *p*
   * - 0x270
     - ``SCRUB_INTERVAL``
     - RW
     - 0
     - [15:0] cycles between patrol scrub passes, 0 turns the scrubber off
   * - 0x274
     - ``LOST_RELEASE``
     - RW
     - 0
     - writing 1 to [0] frees every LOST filter way. [0] reads 1 until that
       is done. The release waits, set by set, like the purge. A write of 1
       while a release or a purge runs queues one release that starts when
       it ends, and [0] reads 1 until that one is done. Further writes
       before it starts add nothing. A way marked LOST after the release
       has passed its set stays LOST.

The sum of the class minimums must not exceed the entry count less one.
Every memory port that the home address map can select must have a read and
a write limit of at least 1, because a memory request waits until it fits
under its port's limit.

``CLASS_MIN`` and ``PORT_LIMITp`` may be written while the slice is busy. A
new value applies to the admission and issue decisions made after the write
has been answered on APB. Entries already held and memory requests already
issued are not affected, so a limit lowered below ``PORT_OUTp`` stops new
requests to that port until the count has fallen under it.
