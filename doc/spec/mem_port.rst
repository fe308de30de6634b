Memory port
-----------

A memory port is a subordinate on the mesh and an AXI4 manager towards one
memory controller. Homes send it ReadNoSnp and WriteNoSnp requests for whole
lines, and it turns each into one AXI4 burst. It has no cache and keeps no
data after a request completes. Memory port *p* is the *p*-th of the list in
crosspoint order (Node IDs and placement): nodes 0x22, 0x62, 0x0A, 0x72, 0x1A
and 0x5A in the large build, and 0x22 and 0x0A in the small build.

Messages with the home
~~~~~~~~~~~~~~~~~~~~~~

A read is one ReadNoSnp on REQ. The port answers with two CompData beats on
DAT, each addressed to the requesting home (``tgt_id`` = the request's
``src_id``) with the request's ``txn_id``. The beats may arrive in either
order, and beats of different reads may interleave.

A write is WriteNoSnpFull or WriteNoSnpPtl on REQ. The port answers with one
CompDBIDResp on RSP as soon as it has a staging buffer for the data. The home
then sends two NonCopyBackWrData beats with ``txn_id`` set to the ``dbid`` it
received. NCBWrDataCompAck is taken the same way. A WriteDataCancel beat is
taken as a beat with no byte enables, so the memory sees the burst with
``WSTRB`` zero for that beat. CompDBIDResp is the only completion of a write,
and the home may consider the write done when both data beats have left.

Only bits [47:6] of the request address are used. ``size``, ``order``,
``mem_attr``, ``excl`` and ``exp_comp_ack`` are ignored, and the port never
sends a CompAck or expects one.

.. list-table:: Flits sent by the port
   :header-rows: 1

   * - field
     - CompData
     - CompDBIDResp
   * - ``tgt_id``, ``txn_id``
     - ``src_id`` and ``txn_id`` of the request
     - ``src_id`` and ``txn_id`` of the request
   * - ``src_id``
     - the port's node ID
     - the port's node ID
   * - ``qos``
     - the request's ``qos``
     - the request's ``qos``
   * - ``resp_err``
     - OK, or DERR when the beat had an error response
     - OK
   * - ``resp``
     - UC
     - I
   * - ``dbid``
     - 0
     - the port's write request index, 0 to 47
   * - ``home_nid``
     - the port's node ID
     - 
   * - ``data_id``, ``byte_en``
     - beat of the line, all ones
     - 
   * - ``poison``
     - ``RUSER`` of the beat, all ones on an error response
     - 

Any other REQ opcode and any DAT flit that matches no write waiting for data
are dropped and recorded as uncontainable errors (``PROTOCOL_ERRORS``
below). Such a request gets no answer.

Link credits
~~~~~~~~~~~~

The port grants 8 REQ credits and 4 DAT credits, after ``noc_ready``. It sends
no REQ or SNP flits and receives no RSP or SNP flits, so it grants no credits
on those channels. A DAT credit is returned in the cycle after the flit
arrives. A REQ credit is returned when the request moves on from the 8-entry
input queue, which happens once the request ahead of it has a read slot or a
write request entry.

The port sends at most one flit per cycle on each of RSP and DAT, and only
while it holds a credit of that channel. A credit pulse received in cycle *t*
can carry a flit that is on the link in cycle *t* + 2, so the four credits of
an XP input keep one flit per cycle flowing on each channel.

AXI4 transfers
~~~~~~~~~~~~~~

Every burst is one line: ``AxLEN`` 1, ``AxSIZE`` 5, ``AxBURST`` INCR, address
aligned to 64 bytes, ``AxLOCK`` 0, ``AxCACHE`` 0b0011, ``AxPROT`` 0 and
``AxQOS`` from the request. Beat 0 carries bytes 0 to 31.

.. list-table::
   :header-rows: 1

   * - item
     - reads
     - writes
   * - AXI IDs
     - 0 to 63, the read slot
     - 0 to 31, the write slot
   * - in flight on AXI at most
     - 64
     - 32
   * - ``WSTRB``
     - 
     - all ones for WriteNoSnpFull, the home's ``byte_en`` for WriteNoSnpPtl
   * - user bits
     - ``RUSER[g]`` sets ``poison[g]``
     - ``WUSER[g]`` is ``poison[g]`` of the beat

``RREADY`` and ``BREADY`` rise in the cycle after ``noc_ready`` and then stay
high, because every response has a place reserved. ``AWVALID``, ``WVALID``
and ``ARVALID`` are held until accepted with their payload unchanged. W beats
follow AW order and are never interleaved, but a W beat may be presented
before its AW has been accepted. Responses to different IDs may return in any
order, and read beats of different IDs may interleave. The second beat of a
read burst is the one with ``RLAST``.

Ordering on one line
~~~~~~~~~~~~~~~~~~~~

Requests are ordered by their arrival at the port:

- A read of a line waits until every write of that line that arrived before it
  has its B response. The read therefore returns the newest of those writes.
- A write of a line waits until the write of that line that arrived before it
  has its B response, so a line never has two writes on AXI at once.
- Reads of one line are not ordered among themselves.
- A write is not ordered behind an earlier read of the same line. A home must
  not send a write for a line while its read of that line is outstanding.

A request that waits leaves the input queue all the same and waits in its own
slot, so it never delays requests to other lines.

Capacity and flow control
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - resource
     - entries
     - held from
     - held until
   * - read slots
     - 64
     - REQ accepted
     - last CompData beat sent
   * - write request entries
     - 48
     - REQ accepted
     - AW issued
   * - write staging buffers
     - 16
     - CompDBIDResp
     - last W beat accepted
   * - AXI write slots
     - 32
     - AW issued
     - B received

The port withholds REQ credits only when the request at the head of its input
queue finds no free read slot or write request entry. Its progress then
depends only on memory, so this is safe, but it also delays every later
request. Homes avoid it by keeping at most 64 reads (from the REQ flit to the
last CompData beat) and 32 writes (from the REQ flit to CompDBIDResp)
outstanding at one port, counted over all homes together. Within those limits
the port takes a REQ flit every cycle, and a stream of writes never delays a
read.

With a memory of fixed latency *M* that returns an R beat every cycle, a read
is counted at its home for *M* + 13 cycles plus two cycles for every
crosspoint its ReadNoSnp passes and two for every crosspoint its CompData
passes, when neither waits on the way. For *M* = 100 and a home at the next
crosspoint (two crosspoints each way) this is 121 cycles, so
64 reads keep the R channel busy and the port sends a CompData beat every
cycle (0.5 lines per cycle), as long as each beat leaves the port's
crosspoint in the cycle after it reaches it. The XP input holds exactly the
four beats of the credit loop, so every cycle that a beat waits there for an
output taken by another DAT flow is a cycle without a beat, and the rate falls
by that share.

A write behind another write to the same line gets its staging buffer, and so
its CompDBIDResp, only after the earlier write has issued its AW.

Errors
~~~~~~

.. list-table::
   :header-rows: 1

   * - event
     - action
     - record class
   * - ``RRESP`` SLVERR or DECERR on a beat
     - the beat goes out as DERR with all four poison bits set
     - deferred, with the line address
   * - ``BRESP`` SLVERR or DECERR
     - none towards the home, which already has its completion
     - uncorrected (contained), with the line address
   * - bad data parity on a write beat
     - the granule of each bad byte is poisoned on ``WUSER``
     - deferred
   * - bad header parity on REQ or DAT
     - the flit is used as received
     - uncontainable
   * - unknown REQ opcode or DAT flit for no write
     - dropped
     - uncontainable

A memory subordinate must keep the contract given under Memory ports, so a
read of a line whose write failed returns an error response and reaches the
home as DERR with poison. Read errors are counted and recorded once per beat.

Home address map
~~~~~~~~~~~~~~~~

Each home slice picks the memory port of a line with its home address map,
whose registers sit at 0x100 to 0x11F of the slice page. The first match
wins:

1. region 0, then region 1. Region *r* matches when it is enabled and
   ``PA[47:S]`` equals ``BASE[47:S]``, where ``S`` is its size field limited
   to 16 to 48 and ``BASE`` is ``{REGIONr_BASE, 16'h0}``. The target is the
   region's node ID.
2. otherwise stripe *i* of the stripe count *N*, whose target is the memory
   port numbered ``SAM_STRIPE_MAP`` [3i+2:3i], counting in crosspoint order
   as at the top of this section. A value of the build's port count or more
   selects port 0.

With ``T(k) = PA[TOPk]`` for a position below 48 and 0 otherwise, and
``H = PA[10:8] ^ PA[13:11] ^ PA[16:14]``:

.. list-table::
   :header-rows: 1

   * - *N*
     - stripe index
   * - 1
     - 0
   * - 2
     - XOR of ``PA[47:6]``
   * - 3
     - ``(H ^ {0, T(1), T(0)}) mod 3``
   * - 4
     - XOR of the 21 bit pairs ``PA[7:6]``, ``PA[9:8]``, ... ``PA[47:46]``
   * - 5
     - ``(H ^ {T(2), T(1), T(0)}) mod 5``
   * - 6
     - ``(H ^ {T(2), T(1), T(0)}) mod 6``

Counts 2 and 4 stripe per line, and 3, 5 and 6 per 256 bytes. Writes honour
byte strobes.

The map may be written while the slice is busy. A memory request takes its
target when it is issued and keeps it until it completes, and ``PORT_OUT``
counts it against that port. A change therefore applies to every memory
request issued after the write has been answered on APB, a request held back
by ``PORT_LIMIT`` included. The slice moves no data between memories, and a
memory port orders two requests to one line only when both reach it.
Software must therefore give a line another memory port only while the slice
has no memory request of that line in flight.

A region must name a memory port of the build. The slice still sends the
ReadNoSnp and WriteNoSnpFull of a region that names another node to that
node, counting them against memory port 0 in ``PORT_LIMIT0`` and
``PORT_OUT0``, and what then happens is not specified.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - contents
     - reset
   * - 0x100
     - ``SAM_CONTROL``
     - RW
     - [2:0] stripe count *N*, 1 to 6. A write of 0 or 7 leaves it unchanged
     - the build's memory port count
   * - 0x104
     - ``SAM_TOP_BITS``
     - RW
     - [5:0] ``TOP0``, [13:8] ``TOP1``, [21:16] ``TOP2``
     - 30, 31, 32
   * - 0x108
     - ``SAM_STRIPE_MAP``
     - RW
     - [3i+2:3i] port of stripe *i*, *i* = 0 to 5
     - *i*
   * - 0x110, 0x118
     - ``REGIONr_BASE``
     - RW
     - [31:0] base address bits [47:16]
     - 0
   * - 0x114, 0x11C
     - ``REGIONr_CTRL``
     - RW
     - [0] enable, [13:8] size as log2 bytes (read back limited to 16 to
       48), [22:16] target node ID
     - disabled, 16, 0

Registers
~~~~~~~~~

The port's page holds these registers after the common head. The error
counters saturate at 0xFFFFFFFF, and a write of any value clears one.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - contents
   * - 0x100
     - ``READ_SLOTS``
     - RO
     - 0
     - read slots in use, 0 to 64
   * - 0x104
     - ``READS_ON_AXI``
     - RO
     - 0
     - reads issued on AR whose last R beat has not arrived, 0 to 64
   * - 0x108
     - ``WRITE_REQUESTS``
     - RO
     - 0
     - write request entries in use, 0 to 48
   * - 0x10C
     - ``WRITES_ON_AXI``
     - RO
     - 0
     - writes issued on AW whose B has not arrived, 0 to 32
   * - 0x110
     - ``READ_ERRORS``
     - RO, write clears
     - 0
     - R beats with SLVERR or DECERR
   * - 0x114
     - ``WRITE_ERRORS``
     - RO, write clears
     - 0
     - B responses with SLVERR or DECERR
   * - 0x118
     - ``PROTOCOL_ERRORS``
     - RO, write clears
     - 0
     - flits with bad header parity, unknown opcodes and unmatched write data

Reset
~~~~~

A reset drops every request in the port. No AXI request is issued and no
credit is granted before ``noc_ready``. Responses from memory to requests
issued before the reset must not arrive after it, so the memory controller is
reset with the fabric.
