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
     - tracker entry, with bit 6 set for a back-invalidation
   * - TxnID of a memory request
     - 0 to 62 for an entry, 64 to 71 for the victim buffer
   * - ``pcrd_type`` of RetryAck and PCrdGrant
     - the request's class, ``qos[3:2]``

A CompAck, write data and snoop answers must carry the DBID or TxnID given
above. Requests without ``allow_retry`` must use a grant of the class named by
``qos[3:2]``; one that finds no grant is still admitted when an entry is free
and is recorded as a protocol error.

A class has at most one PCrdGrant outstanding per eight tracker entries (8 in
both builds, and 1 in a tracker of fewer than 16 entries), so
``CLASS_GRANTED`` never exceeds that limit. Grants of a class go to its
retried requesters oldest first, and a requester owed several grants goes
back to the end of the queue after each one.

Completions
~~~~~~~~~~~

- ReadNoSnp completes with CompData UC, and ReadOnce with CompData I. Both
  expect a CompAck only when the request's ``exp_comp_ack`` is set.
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
- An owner may answer SnpSharedFwd, SnpCleanFwd, SnpNotSharedDirtyFwd or
  SnpOnceFwd from UD or SD by forwarding CompData SC, keeping SC and passing
  the dirty line to the slice with SnpRespDataFwded SC_PD. The slice writes
  that line to memory.

Requests that are not served
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The slice answers the opcodes below with error NDERR and changes no state.
Error data is zero with all poison bits set.

.. list-table::
   :header-rows: 1

   * - requests
     - answer
   * - WriteUniqueFullStash, AtomicStore
     - CompDBIDResp NDERR, write data taken and dropped
   * - AtomicLoad, AtomicSwap, AtomicCompare
     - CompDBIDResp NDERR and CompData NDERR, write data dropped
   * - ReadShared, ReadClean, ReadNotSharedDirty, ReadUnique from a node that
       is not a cluster port
     - CompData NDERR
   * - MakeUnique from a node that is not a cluster port, StashOnceUnique,
       StashOnceShared, DVMOp, reserved opcodes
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
     - home address map (``SAM_CONTROL`` and the following, as in the memory
       port section)
   * - 0x140 to 0x15F
     - error injection of the system cache tags
   * - 0x160 to 0x17F
     - error injection of the system cache data
   * - 0x180 to 0x19F
     - error injection of the snoop filter
   * - 0x200 and above
     - slice registers below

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
     - 
     - [7:0] entries in use, [16] slice ready
   * - 0x244
     - ``CLASS_USED``
     - RO
     - 
     - [8c+7:8c] entries held by class *c*
   * - 0x248
     - ``CLASS_GRANTED``
     - RO
     - 
     - [8c+7:8c] PCrdGrants of class *c* not yet used or returned
   * - 0x24C
     - ``PROTOCOL_ERRORS``
     - RO, write clears
     - 0
     - unexpected messages, saturating
   * - 0x250 + 4p
     - ``PORT_OUTp``
     - RO
     - 
     - [6:0] reads, [14:8] writes in flight at memory port *p*

The sum of the class minimums must not exceed the entry count less one.
Limits and minimums should change only while the slice is idle.
