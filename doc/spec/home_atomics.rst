Atomics, exclusives, stash and way partitions
---------------------------------------------

A home slice executes far atomics on the line itself, keeps the exclusive
monitor of every cluster, passes stash requests on to their target cluster and
limits where each requester may allocate in the system cache. This section
gives what requesters and software see of these functions.

Atomic operations
~~~~~~~~~~~~~~~~~

Every atomic is performed at the home on the line held there. The home first
invalidates every cluster copy of the line, the requester's included, so the
value it works on is the only one. The operation reads ``n`` bytes at
``addr`` (the old value), writes the new value in their place and, except for
AtomicStore, returns the old value.

.. list-table::
   :header-rows: 1

   * - opcode
     - ``atomic_op``
     - new value
   * - AtomicStore, AtomicLoad
     - ADD
     - old + operand, modulo 2^(8n)
   * - 
     - CLR
     - old AND NOT operand
   * - 
     - EOR
     - old XOR operand
   * - 
     - SET
     - old OR operand
   * - 
     - SMAX, SMIN
     - the larger or smaller of old and operand as signed n-byte integers
   * - 
     - UMAX, UMIN
     - the larger or smaller as unsigned n-byte integers
   * - AtomicSwap
     - ignored
     - operand
   * - AtomicCompare
     - ignored
     - the swap value if old equals the compare value, otherwise old

Sizes and alignment
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - opcode
     - ``size``
     - operand
     - ``addr`` aligned to
     - bytes read and written (``n``)
   * - AtomicStore, AtomicLoad, AtomicSwap
     - 0 to 3
     - 1 to 8 bytes at ``addr``
     - ``2^size``
     - ``2^size``
   * - AtomicCompare
     - 1 to 5
     - 2 to 32 bytes, compare value and swap value of ``2^(size-1)`` bytes each
     - ``2^(size-1)``
     - ``2^(size-1)``

The AtomicCompare operand fills the naturally aligned block of ``2^size``
bytes that contains ``addr``. The compare value lies in the half at ``addr``
and the swap value in the other half. For example, a 16-byte AtomicCompare
at offset 0x28 of its line compares the 8 bytes at 0x28 with the operand
bytes at 0x28 and swaps in the operand bytes at 0x20.

A size outside the table or an address that is not aligned makes the request
fail. It gets the usual messages with ``resp_err`` NDERR, and the CompData of
a failed AtomicLoad, AtomicSwap or AtomicCompare is zero with every poison bit
set. The operand is dropped, no snoop is sent and the line does not change.

Byte order
~~~~~~~~~~

The ``endian`` field of the request gives the byte order of ADD, SMAX, SMIN,
UMAX and UMIN. With ``endian`` 0 the byte at the lowest address is the least
significant (little-endian), and with 1 it is the most significant
(big-endian). The old value, the operand and the new value are all read and
written in that order. CLR, EOR, SET, AtomicSwap and AtomicCompare work byte
by byte and give the same result with either value.

Messages
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - request
     - home answers first with
     - requester then sends
     - completion
   * - AtomicStore
     - CompDBIDResp
     - NonCopyBackWrData, two beats
     - the CompDBIDResp
   * - AtomicLoad, AtomicSwap, AtomicCompare
     - DBIDResp
     - NonCopyBackWrData, two beats
     - CompData ``resp`` I, two beats

- The DBIDResp leaves once the home has reserved a place for the operand. The
  operand may therefore arrive before the other copies of the line are
  invalidated.
- The CompDBIDResp of AtomicStore leaves only after every cluster copy of the
  line has been invalidated, as for WriteUniqueFull.
- Every holder of the line, the requester included, gets SnpUnique. Dirty
  data returned by a holder is the old value. After the atomic no cluster
  holds the line.
- The operand travels in the byte lanes of its address, in the beat whose
  ``data_id`` equals ``addr[5]``. The home finds it from ``size`` and
  ``addr`` and ignores ``byte_en``. The other beat carries no operand and
  should have ``byte_en`` zero.
- The old value returns in its own byte lanes of the beat whose ``data_id``
  equals ``addr[5]``. Every other byte of the two CompData beats is zero, and
  ``byte_en`` is set as on every CompData.
- The home never expects a CompAck for an atomic. It ignores
  ``exp_comp_ack`` and ``excl`` of an atomic, and ``comp_ack_req`` of the
  slice's completion is clear. The cluster still sees the cluster port's
  rule (Cluster port, Identifiers on the cluster link): an atomic sent with
  ``exp_comp_ack`` set gets its completion with ``comp_ack_req`` set, and the
  port waits for the CompAck.
- Atomics to one line are performed in the order the tracker accepted them,
  like every other request to the line. Atomics to different lines proceed
  in parallel.

Poison
~~~~~~

The target granules of an atomic are the 64-bit granules of the line that
hold its ``n`` bytes. The operand granules are those of the operand beat that
hold the operand, the whole compare and swap block for AtomicCompare.

- When any target granule of the line or any operand granule is poisoned,
  the atomic is poisoned. The stored line then has every target granule
  poisoned, and the CompData has every granule that holds returned bytes
  poisoned. The data of those granules is not specified.
- A poisoned granule of the line outside the target granules keeps its data
  and poison and does not poison the atomic.
- An atomic never clears poison, even when it writes a whole granule.
- ``resp_err`` stays OK. The poison bits carry the error.

Cancelled operand
~~~~~~~~~~~~~~~~~

A requester may send WriteDataCancel in place of the NonCopyBackWrData of an
atomic's operand. It sends two beats, as for the operand, and a WriteDataCancel
on either beat cancels the operand. The home then handles the atomic as
follows.

- The atomic is not performed. The line keeps its data and poison, and the
  data and poison of the cancelled beats are ignored.
- The snoops of the atomic are not undone. Every cluster copy has been
  invalidated, dirty data returned by a holder is kept by the home, and after
  the atomic no cluster holds the line.
- AtomicLoad, AtomicSwap and AtomicCompare complete with CompData ``resp`` I
  and ``resp_err`` NDERR, two beats of zero data with every poison bit set.
- AtomicStore has already received its CompDBIDResp, with ``resp_err`` OK,
  before it sent the operand, so nothing more is sent to it. The error record
  is the only report.
- One error is recorded per cancelled atomic: source 2, class uncorrected
  contained, ``ADDR_VALID`` set with the atomic's ``addr``, and
  ``ERR_SYNDROME`` [15:0] equal to 5 (home slice, Error record).
  ``PROTOCOL_ERRORS`` counts it.
- The operand entry and the tracker entry are freed as after a performed
  atomic, and the next request to the line is served as usual.

Atomics on a LOST or rebuilding line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An atomic that misses every other way of a filter set holding a LOST way, or
that meets the rebuild-pending way of its own line, cannot tell which
clusters hold its line. It then sends SnpCleanInvalid for the line to every
cluster, its requester included, in place of SnpUnique to the holders.

- DBIDResp (AtomicLoad, AtomicSwap, AtomicCompare) leaves on the first pass,
  as for any atomic, and the operand may arrive while the snoops run.
- The ALU runs only once every cluster has answered. Dirty data returned by a
  cluster is the old value, and the LOST or pending way that stood for the
  line is freed. Without dirty data the old value is the system cache copy,
  or else memory's.
- The CompDBIDResp of AtomicStore leaves only once every cluster has
  answered.
- After the atomic no cluster holds the line, and the filter has no way for
  it. A LOST way that found no dirty copy stays LOST, and a pending way that
  found none is rebuilt by the maintenance entry as usual.

Exclusive monitor
~~~~~~~~~~~~~~~~~

Each slice keeps one monitor entry per cluster and LPID, four LPIDs per
cluster (64 entries in the large build, 16 in the small one). An entry holds
one line address or is clear, and every entry is clear after reset.

.. list-table::
   :header-rows: 1

   * - request from cluster C with LPID L
     - monitor
     - response
   * - ReadShared, ReadClean or ReadNotSharedDirty with ``excl`` set
     - entry (C, L) holds the line, replacing any earlier line
     - CompData with ``resp_err`` EXOK
   * - CleanUnique with ``excl`` set, entry (C, L) holds the line (pass)
     - every other entry that holds the line is cleared, (C, L) stays set
     - served as a CleanUnique, and its Comp UC or CompData UC carries EXOK
   * - CleanUnique with ``excl`` set, entry (C, L) does not hold the line
       (fail)
     - no change
     - Comp ``resp`` I, ``resp_err`` OK, ``comp_ack_req`` set, and no snoop
   * - any request that gives its requester unique state (CompData UC,
       CompData UD_PD or Comp UC), an exclusive read among them
     - every entry that holds the line is cleared, except (C, L)
     - unchanged
   * - WriteUniqueFull, WriteUniquePtl, their stash forms, WriteNoSnpFull,
       WriteNoSnpPtl and every atomic
     - every entry that holds the line is cleared, except (C, L)
     - unchanged

- Requests from a node that is not a cluster port clear entries like any
  other, and there is no entry of their own to keep.
- ``excl`` on any other opcode, or from a node that is not a cluster port, is
  ignored. The request runs as if the bit were clear and its response
  carries OK.
- An exclusive read is never served by direct cache transfer. When another
  cluster owns the line, the home snoops it with SnpShared, SnpClean or
  SnpNotSharedDirty and sends the CompData itself, so EXOK always comes from
  the home.
- Write-backs (WriteBackFull, WriteBackPtl, WriteCleanFull, WriteEvictFull)
  and Evict change no entry, because the writer held the line unique and its
  acquisition already cleared the other entries.
- Snoops change no entry. A requester that lost its copy to a
  back-invalidation or to a cache maintenance request still passes, and then
  gets CompData UC with EXOK.
- When a cluster is isolated, all of its entries are cleared.

The monitor changes when a request is served, in the order the tracker
accepted requests to the line. When several clusters hold the line in their
entries and send an exclusive CleanUnique, the first one served passes and
clears the others, so exactly one of them succeeds. The others fail, and
their copies are invalidated by the winner's snoops. A failed requester keeps
the state it holds, which may be I, and Comp in state I is allowed for an
exclusive CleanUnique. A pass leaves entry (C, L) set, so a second exclusive
CleanUnique from the same LPID with no request in between passes again.

Stash
~~~~~

A stash request names a target cluster in ``stash_nid`` with
``stash_nid_valid`` set. The home sends the target a stash snoop, which is a
hint to fetch the line. The target answers it like any snoop and may then
send its own request for the line. The home never waits for that request.

.. list-table::
   :header-rows: 1

   * - request
     - snoop to the target
     - other effects
     - completion
   * - WriteUniqueFullStash
     - SnpMakeInvalidStash
     - as WriteUniqueFull, with the target snooped once by the stash snoop
     - CompDBIDResp as for WriteUniqueFull
   * - WriteUniquePtlStash
     - SnpUniqueStash
     - as WriteUniquePtl, dirty data from the target merged like any other
     - CompDBIDResp as for WriteUniquePtl
   * - StashOnceUnique
     - SnpStashUnique
     - none
     - Comp ``resp`` I once the target has answered
   * - StashOnceShared
     - SnpStashShared
     - none
     - Comp ``resp`` I once the target has answered

The target answers SnpMakeInvalidStash and SnpUniqueStash by going to I. It
answers SnpStashUnique and SnpStashShared with its state unchanged, except
while it has a WriteBackFull or WriteEvictFull outstanding, when it answers as
the home protocol rules for requesters give (Unique grants and forwarding).
The write stash snoops are sent even when the target does not hold the line.

The stash is dropped, and no stash snoop is sent, when ``stash_nid_valid`` is
clear, when ``stash_nid`` is not a cluster port of the build, when it is the
requester itself, or when the target cluster is isolated. The request still
completes, a write stash as its plain form and a StashOnce with Comp I at
once. A target outside the coherency domain is answered by its cluster port
with SnpResp I, and the request completes as usual.

Way partitions
~~~~~~~~~~~~~~

The system cache ways of a slice are shared by four partitions, each with a
16-bit way mask. Every requester belongs to one partition, clusters by their
index and every other requester (the I/O bridges) through one common field.

- A memory fill or a write-back is installed only in a way that the mask of
  its requester's partition allows. An invalid way of those is taken first,
  otherwise the victim is chosen by pseudo-LRU among them. Data the home
  installs on its own account uses the partition of the cluster that
  returned it.
- Hits, snoop filter lookups and snoops see every way. A line found in a way
  outside the requester's partition is used and updated in place.
- A partition whose mask is zero never allocates. Its fills go to the
  requester only, and its write-back data goes to memory.
- Changing the map or a mask moves no line. Lines already in the cache stay
  until they are replaced, and the change applies to every install decided
  after the register write has been answered.
- The snoop filter is not partitioned.

The registers are in the slice page.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - contents
   * - 0x300
     - ``PART_MAP_CLUSTER``
     - RW
     - 0
     - [2i+1:2i] partition of cluster *i*. Fields of clusters that the
       build lacks read as zero and ignore writes.
   * - 0x304
     - ``PART_MAP_OTHER``
     - RW
     - 0
     - [1:0] partition of every requester that is not a cluster port
   * - 0x310 + 4p
     - ``PART_MASKp``
     - RW
     - 0xFFFF
     - [15:0] ways that partition *p* may allocate in (*p* = 0 to 3)

At reset every requester is in partition 0 and every mask allows all 16
ways, so allocation is the same as without partitions.
