I/O home
--------

The I/O home is the home for peripheral space and an AXI4 manager towards the
peripheral fabric (``noc_per_*``). It serves ReadNoSnp and WriteNoSnp from the
I/O bridges and from clusters whose address map sends them here, and turns
each request into one AXI4 transfer. It keeps no data once a request has
completed. In the large build it is node 0x7C (port 2 of crosspoint (3,3)) and
in the small build node 0x2C (port 2 of crosspoint (1,1)). Its page is
0x40 + ``node_id[6:1]``, so 0x7E in the large build and 0x56 in the small.

Requests and completions
~~~~~~~~~~~~~~~~~~~~~~~~

A request is accepted into one of 16 tracker entries or answered with
RetryAck (see Retry and protocol credits). Every answer goes to the request's
``src_id`` with its ``txn_id`` and ``qos``, comes from the I/O home's node ID,
and carries state I.

.. list-table::
   :header-rows: 1

   * - request
     - messages from the I/O home
   * - ReadNoSnp
     - ReadReceipt when ``order`` is not zero, and two CompData beats
   * - WriteNoSnpFull, WriteNoSnpPtl
     - DBIDResp, then Comp once the AXI write response has arrived
   * - PCrdReturn
     - none

ReadReceipt and DBIDResp are sent when the request is accepted, so a
requester may send its next ordered request on either. A ReadReceipt travels
on RSP and can arrive after the CompData beats of its read. After DBIDResp
the requester sends two NonCopyBackWrData beats (``data_id`` 0 and 1) with
``txn_id`` set to the DBID it received. The CompData ``comp_ack_req`` bit
copies the request's ``exp_comp_ack``. A CompAck is taken and dropped, and an
entry never waits for it.

.. list-table:: Fields of the answers
   :header-rows: 1

   * - field
     - value
   * - ``dbid`` of DBIDResp, Comp and CompData
     - tracker entry, 0 to 15
   * - ``home_nid`` of CompData
     - the I/O home's node ID
   * - ``pcrd_type`` of RetryAck and PCrdGrant
     - 0
   * - ``resp_err`` of CompData and Comp
     - from the AXI response (see Errors), otherwise OK
   * - ``resp_err`` of RetryAck, ReadReceipt and DBIDResp
     - OK

``excl``, ``mem_attr``, ``snp_attr``, ``lpid`` and ``likely_shared`` of a
ReadNoSnp or WriteNoSnp are ignored. An exclusive request is carried out as an
ordinary one and its completion is never EXOK, which reports a failed
exclusive.

Other opcodes
~~~~~~~~~~~~~

Snoopable requests, atomics and every other opcode except PCrdReturn are
accepted or retried like a ReadNoSnp, reach no AXI channel and are answered
with NDERR.
Requests whose address lies in no enabled region get the same answers. Write
data sent after their DBIDResp is taken and dropped.

.. list-table::
   :header-rows: 1

   * - request
     - answer
   * - ReadShared, ReadClean, ReadOnce, ReadUnique, ReadNotSharedDirty, and a
       ReadNoSnp outside every region
     - two CompData beats of zero data with NDERR
   * - WriteUniquePtl, WriteUniqueFull, WriteUniquePtlStash,
       WriteUniqueFullStash, WriteBackPtl, WriteBackFull, WriteCleanFull,
       WriteEvictFull, AtomicStore, and a
       WriteNoSnp outside every region
     - DBIDResp, then Comp with NDERR once both data beats have arrived
   * - AtomicLoad, AtomicSwap, AtomicCompare
     - DBIDResp, then two CompData beats of zero data with NDERR once both
       data beats have arrived
   * - every other opcode, reserved values included
     - Comp with NDERR

These requests are counted in ``NDERR_COUNT`` and make no error record.

Regions and AXI transfers
~~~~~~~~~~~~~~~~~~~~~~~~~

Eight regions (0 to 7) are programmed in the page. Region *n* covers the
addresses whose bits [47:``SIZE``] equal those of its base. A request belongs
to the lowest-numbered enabled region that covers its address, so one address
always belongs to one region. After reset region 0 is enabled with ``SIZE``
48 and covers every address, and the other regions are disabled.

Every request of region *n* uses AXI ID *n* on AR and AW. A ReadNoSnp becomes
one AR burst and a WriteNoSnp one AW burst with its W beats.

.. list-table::
   :header-rows: 1

   * - request ``size``
     - ``AxADDR``
     - ``AxLEN``
     - ``AxSIZE``
     - DAT beat used
   * - 0 to 5 (1 to 32 bytes)
     - the request address
     - 0
     - ``size``
     - ``data_id`` = ``addr[5]``
   * - 6 (64 bytes)
     - the request address with bits [5:0] cleared
     - 1
     - 5
     - beat 0, then beat 1
   * - 7
     - treated as 6
     - 1
     - 5
     - beat 0, then beat 1

``AxBURST`` is INCR, ``AxLOCK`` 0, ``AxCACHE`` 0 (device, non-bufferable),
``AxPROT`` 0b010 and ``AxQOS`` the request's ``qos``. A request of 1 to 32
bytes must not cross a 32-byte boundary, and a 64-byte request must be
aligned to 64 bytes.

On a one-beat write ``WDATA`` is the data of the DAT beat ``addr[5]`` and
``WSTRB`` its ``byte_en``, cleared outside the bytes from ``addr[4:0]`` to the
end of the ``2^size`` container. On a two-beat write ``WSTRB`` is the beat's
``byte_en`` for WriteNoSnpPtl and all ones for WriteNoSnpFull. ``WUSER[g]`` is
the ``poison[g]`` bit of the beat, set also for a granule with a data parity
error. A WriteDataCancel beat is taken as a beat with no byte enables.

A one-beat read is answered with two CompData beats. The beat ``addr[5]``
carries ``RDATA`` as received (the requester takes the bytes it asked for),
and the other beat carries zero data with no poison. A two-beat read returns
the R beats as CompData beats 0 and 1. ``RUSER[g]`` sets ``poison[g]`` of the
beat.

Order
~~~~~

Requests of one region are issued on AXI in the order the I/O home accepted
them:

- Reads of one region may be in flight together, and so may writes. Their
  responses return in issue order, since they share one AXI ID.
- A read waits until every earlier write of its region has its B response,
  and a write waits until every earlier read of its region has its last R
  beat.
- A write is issued only once both of its data beats have arrived, and a
  later request of the region waits behind it meanwhile.
- Requests of different regions are not ordered against each other, and
  their AXI transfers and completions may come in any order.

A retried request takes its place in the order only when it is accepted
again. A requester that needs two requests kept in order sends the second
after the ReadReceipt or DBIDResp of the first. Two requests to one address
always fall in one region and are therefore carried out in acceptance order.
Changing a region while requests of it or of the region its addresses move to
are in the I/O home leaves the order between old and new requests free.

AW and its W beats are issued in the same order, W beats are never
interleaved, and a W beat may be presented before its AW is accepted.
``AWVALID``, ``WVALID`` and ``ARVALID`` are held until accepted with their
payload unchanged. ``RREADY`` can be low while the DAT egress towards the
mesh is busy or has no credit, and ``BREADY`` is high whenever the I/O home
is out of reset and ``noc_ready`` is high.

Retry and protocol credits
~~~~~~~~~~~~~~~~~~~~~~~~~~

The I/O home decides one request per cycle and never blocks REQ ingress on
its tracker. It has one credit class, ``pcrd_type`` 0, and counts the free
entries that no grant has reserved.

- A request with ``allow_retry`` set is accepted when such an entry exists and
  no retried requester waits. Otherwise it gets RetryAck and its requester is
  owed one more grant.
- Retried requesters wait in one queue, oldest first. Each requester is in the
  queue once with a count of grants owed, and goes back to the end of the
  queue after each grant.
- When an unreserved entry is free and a requester waits, one PCrdGrant is
  sent to the requester at the head of the queue and an entry is reserved for
  it.
- A request with ``allow_retry`` clear uses one reservation. A PCrdReturn
  releases one reservation.
- A request with ``allow_retry`` clear that finds no reservation is accepted
  if an unreserved entry is free, and is otherwise dropped without an answer
  and recorded as a protocol error. A PCrdReturn with no reservation held is
  dropped and recorded likewise.

A PCrdGrant can leave before the RetryAck it belongs to. Reservations are
counted for the I/O home as a whole and not per requester, so a requester must
send a request with ``allow_retry`` clear only while it holds a grant.

Link credits
~~~~~~~~~~~~

The I/O home grants 4 REQ credits, 4 DAT credits and 2 RSP credits, only
after ``noc_ready``, and no SNP credits. It sends no REQ or SNP flits. A DAT or
RSP credit is returned in the cycle after the flit arrives, because every
data beat lands in the slot of its entry (or is dropped) and every CompAck is
dropped. A REQ credit is returned when the request leaves the 4-entry input
queue, which waits only for room in the RSP answer register.

Errors
~~~~~~

.. list-table::
   :header-rows: 1

   * - event
     - answer
     - record
   * - ``RRESP`` SLVERR
     - the CompData beat carries DERR, and a one-beat read's zero beat too
     - source 2, deferred, with the request address
   * - ``RRESP`` DECERR
     - NDERR on the same beats
     - none, counted in ``READ_ERRORS``
   * - ``BRESP`` SLVERR
     - Comp with DERR
     - source 3, uncorrected (contained), with the request address
   * - ``BRESP`` DECERR
     - Comp with NDERR
     - none, counted in ``WRITE_ERRORS``
   * - ``RRESP`` or ``BRESP`` EXOKAY
     - treated as OKAY
     - none
   * - bad data parity on a write beat
     - the granule is poisoned on ``WUSER``
     - source 1, deferred
   * - bad header parity on REQ, RSP or DAT
     - the flit is used as received
     - source 0, uncontainable
   * - DAT beat for no entry waiting for it, RSP flit other than CompAck, R
       or B with an ID that has no transfer in flight, and the dropped
       requests above
     - dropped
     - source 0, uncontainable
   * - ``RLAST`` on the wrong beat
     - the beat count of the request decides
     - source 0, uncontainable

``READ_ERRORS`` counts R beats with SLVERR or DECERR, and ``WRITE_ERRORS``
counts B responses with SLVERR or DECERR.

The syndrome of a source 0 record has one bit per cause seen in that cycle:
bit 0 REQ header parity, 1 RSP header parity, 2 DAT header parity, 3 a
dropped request, 4 a DAT beat for no entry, 5 a stray AXI response or a
misplaced ``RLAST``, and 6 an RSP flit other than CompAck. A REQ header
parity error or a dropped request also records the request address. The
syndrome of a source 1 record has a bit per poisoned granule of the beat.
Sources 2 and 3 record the request address and a zero syndrome.

Registers
~~~~~~~~~

The page holds the common head with type 7 and no children, then the
registers below. Counters saturate at 0xFFFFFFFF, and a write of any value
clears one.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - description
   * - 0x100 + 0x10 *n*
     - ``REGION_CTRL`` *n*
     - RW
     - 0x3001 for *n* = 0, otherwise 0
     - [0] ``ENABLE``, [13:8] ``SIZE``, the log2 of the region size in bytes
       (values below 12 act as 12, above 48 as 48, and the field reads back
       the value written)
   * - 0x104 + 0x10 *n*
     - ``REGION_BASE_LO`` *n*
     - RW
     - 0
     - [31:12] base address bits [31:12] (bits [11:0] read as zero)
   * - 0x108 + 0x10 *n*
     - ``REGION_BASE_HI`` *n*
     - RW
     - 0
     - [15:0] base address bits [47:32]
   * - 0x10C + 0x10 *n*
     - ``REGION_STATUS`` *n*
     - RO
     - 0
     - [4:0] requests of the region in the I/O home that have not finished
       their AXI transfer, [12:8] of those issued on AXI, [16] the issued ones
       are writes
   * - 0x180
     - ``ENTRIES_USED``
     - RO
     - 0
     - [4:0] tracker entries in use
   * - 0x184
     - ``GRANT_STATUS``
     - RO
     - 0
     - [4:0] entries reserved by grants, [22:16] requesters waiting for a
       grant
   * - 0x188
     - ``RETRY_COUNT``
     - RW
     - 0
     - RetryAck flits sent
   * - 0x18C
     - ``NDERR_COUNT``
     - RW
     - 0
     - requests answered with NDERR without an AXI transfer
   * - 0x190
     - ``READ_ERRORS``
     - RW
     - 0
     - R beats with SLVERR or DECERR
   * - 0x194
     - ``WRITE_ERRORS``
     - RW
     - 0
     - B responses with SLVERR or DECERR
   * - 0x198
     - ``PROTOCOL_ERRORS``
     - RW
     - 0
     - flits with bad header parity, dropped flits and stray AXI responses

A write of any value to one of the five counters clears that counter alone.

A region change takes effect for requests that reach the I/O home's decision
stage after the write has been answered on APB. Bits of a base address below
``SIZE`` are ignored in the compare.

Reset
~~~~~

A reset of the fabric drops every request in the I/O home, clears every grant
and reservation and returns the registers to their reset values. While
``rst_n`` is low and until ``noc_ready`` rises, ``AWVALID``, ``WVALID`` and
``ARVALID`` are low and ``RREADY`` and ``BREADY`` are low, so no AXI channel
accepts a transfer, and no link credit is granted. The peripheral fabric must
be reset with the fabric, because a response to a transfer issued before the
reset has no request to return to. The I/O home has no reset of its own.
