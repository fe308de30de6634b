Configuration and the misc node
-------------------------------

Software reaches every register through one 32-bit APB4 target. The misc node
owns that target, the root of the discovery tree, the RAS summary with its
three interrupt outputs, the default target for unmapped addresses and DVM.
It sits on device port 2 of crosspoint (0,0) in both builds.

APB target
~~~~~~~~~~

An APB address is ``{page[7:0], offset[11:0]}``. Every page is 4 KiB of 32-bit
registers, accessed as whole words with ``PSTRB`` selecting the bytes of a
write. ``PADDR[1:0]`` and ``PPROT`` are ignored.

The target runs one access at a time. ``PREADY`` stays low from the first
access-phase cycle until the answer is back, so the wait depends on the
distance of the page along the configuration ring and on the unit behind it.
An access that starts before ``noc_ready`` waits, with ``PREADY`` low, and is
carried out once ``noc_ready`` is high.

An access in progress when ``rst_n`` falls gets no answer. ``PREADY`` goes low
with the reset, and the access is dropped along with the rest of the fabric's
state. A manager that holds ``PSEL`` and ``PENABLE`` high through the reset
sees its access started again once ``noc_ready`` is high, and carried out on
registers at their reset values.

.. list-table::
   :header-rows: 1

   * - case
     - ``PSLVERR``
     - ``PRDATA``
   * - page present, register implemented
     - 0
     - register value (reads)
   * - page present, offset not implemented
     - 0
     - zero, and writes are ignored
   * - page absent (no node owns it)
     - 1
     - zero
   * - the unit answers with an error
     - 1
     - as returned by the unit

``PSLVERR`` and ``PRDATA`` are valid only in the cycle in which ``PREADY`` is
high.

Page numbers
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - page
     - node
   * - 0x00
     - root (misc node)
   * - 0x10 + *i*
     - crosspoint *i* (index ``y * D + x``)
   * - 0x40 + ``node_id[6:1]``
     - device with that node ID

In the small build the misc node device page is therefore 0x42 and the
crosspoint pages are 0x10 to 0x13. Every other page number is absent.

Discovery tree
~~~~~~~~~~~~~~

The tree has three levels. The root lists every crosspoint as a child, in
index order, and each crosspoint lists the pages of its present device ports
in port order. Devices have no children. Every page starts with the common
head described under the configuration page (``NODE_INFO``, ``CHILD_COUNT``,
``CHILD_PAGE`` *n* and the error record). The root reports type 1 and node
ID zero, and it has no error sources of its own.

Root page
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - description
   * - 0x100
     - ``IRQ_STATUS``
     - RO
     - 0
     - [0] fault, [1] recovery, [2] critical: OR of every source's level,
       before the enable
   * - 0x104
     - ``IRQ_ENABLE``
     - RW
     - 0x7
     - [2:0] enables of the three interrupt outputs, in the order above
   * - 0x108
     - ``RAS_SOURCES``
     - RO
     - per build
     - number of RAS sources (16 small, 50 large)
   * - 0x140 + 0x10 *k* + 4 *w*
     - ``GROUP_STATUS`` *k*, *w*
     - RO
     - 0
     - bit *b* is the level of source 32 *w* + *b*; *k* = 0 any class,
       1 fault, 2 recovery, 3 critical; *w* = 0 or 1

Each page's three interrupt levels are its RAS source. Sources are numbered
in the order of a walk of the tree: the crosspoints first, by index, then
every device, by crosspoint index and then port. In the small build sources 0
to 3 are the crosspoints and sources 4 to 15 the devices of crosspoints 0 to 3
in port order. A source's status bit follows its level one cycle later, and
clears when the source clears its error record.

Interrupts
~~~~~~~~~~

``noc_irq_fault``, ``noc_irq_recovery`` and ``noc_irq_critical`` are levels.
Each is the OR of that level over every source, ANDed with its bit in
``IRQ_ENABLE``, and follows the sources two cycles later. Software finds the
reporting nodes through ``GROUP_STATUS`` and clears each one in its own page.

Misc node page
~~~~~~~~~~~~~~

The misc node device page carries the common head with type 8 and no
children, and the unit registers below. All are read-only and zero after
reset, ``DEFAULT_ADDR_LO`` and ``DEFAULT_ADDR_HI`` included, and writes are
ignored. Counters wrap.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - description
   * - 0x100
     - ``DEFAULT_COUNT``
     - requests answered by the default target
   * - 0x104
     - ``DEFAULT_ADDR_LO``
     - address bits [31:0] of the last such request
   * - 0x108
     - ``DEFAULT_ADDR_HI``
     - [15:0] address bits [47:32], [22:16] source node ID, [29:24] opcode
       of the last such request
   * - 0x10C
     - ``RETRY_COUNT``
     - DVMOps answered with RetryAck
   * - 0x110
     - ``DVM_COUNT``
     - DVMOps completed
   * - 0x114
     - ``DVM_STATUS``
     - [2:0] non-sync operations in the table, [4] Sync in the table, [10:8]
       non-sync slots held for granted credits, [12] Sync slot held for a
       granted credit

Its error record has two sources:

.. list-table::
   :header-rows: 1

   * - source
     - class
     - event
   * - 0
     - uncontainable
     - bad header parity on an incoming REQ, RSP or DAT flit, or a reserved
       RSP or DAT opcode (the flit is dropped)
   * - 1
     - deferred
     - bad data parity on an incoming DAT flit

Default target
~~~~~~~~~~~~~~

Every request that reaches the misc node and is not a DVMOp from a cluster is
answered as an unmapped access. Every response carries ``NDERR``, state I,
``DBID`` zero, the request's ``TxnID`` and QoS, and goes to the request's
source.

.. list-table::
   :header-rows: 1

   * - request
     - response
   * - ReadShared, ReadClean, ReadOnce, ReadNoSnp, ReadUnique,
       ReadNotSharedDirty
     - two CompData beats (``data_id`` 0 then 1) of zero data;
       ``comp_ack_req`` copies ``exp_comp_ack``
   * - WriteEvictFull, WriteCleanFull, WriteUniquePtl, WriteUniqueFull,
       WriteBackPtl, WriteBackFull, WriteNoSnpPtl, WriteNoSnpFull,
       WriteUniqueFullStash, WriteUniquePtlStash, AtomicStore
     - CompDBIDResp; ``comp_ack_req`` copies ``exp_comp_ack``
   * - AtomicLoad, AtomicSwap, AtomicCompare
     - DBIDResp, then two CompData beats of zero data with every poison bit
       set
   * - PCrdReturn
     - none (returns a DVM protocol credit)
   * - DVMOp from a node that is not a cluster port
     - Comp
   * - every other opcode, reserved values included
     - Comp; ``comp_ack_req`` copies ``exp_comp_ack``

The poisoned CompData of an atomic matches a home slice's answer to a
refused or cancelled atomic (Atomics, exclusives, stash and way partitions,
Cancelled operand). Write data sent after a CompDBIDResp or DBIDResp, the
operand of an atomic included, and every CompAck are taken and dropped. The
REQ input never waits for a tracker: a request waits only for RSP and DAT
egress credits.

DVM
~~~

A DVMOp carries its whole payload in the address field. Bits [13:11] give the
operation type, and type 4 marks a Sync. Every other value is a non-sync
operation, and the misc node does not look at the other bits.

.. list-table::
   :header-rows: 1

   * - ``addr[13:11]``
     - operation
   * - 0
     - TLB invalidate
   * - 1
     - branch predictor invalidate
   * - 2
     - physical instruction cache invalidate
   * - 3
     - virtual instruction cache invalidate
   * - 4
     - Sync
   * - 5 to 7
     - reserved, handled as non-sync

The misc node holds up to four non-sync operations and one Sync. A DVMOp is
accepted when a slot of its kind is free and no retried requester waits for
that kind. Otherwise it is answered with RetryAck, with ``pcrd_type`` 0 for a
non-sync and 1 for a Sync. When a slot frees, a PCrdGrant of that type goes to
a waiting cluster, round robin over clusters, and the slot is held until the
cluster resends with ``allow_retry`` clear or returns the credit with
PCrdReturn. A DVMOp sent with ``allow_retry`` clear that finds no held slot
is accepted if a slot is free, and otherwise answered with Comp and
``NDERR``.

An accepted operation is sent as one SnpDVMOp, with the request's address and
QoS, to every cluster whose port reports it in the coherency domain when the
broadcast starts. The snoop ``TxnID`` is the slot number (0 to 3 for
non-sync, 4 for the Sync). Each cluster answers with SnpResp, and a port that
has left the domain answers by proxy. The operation completes with one Comp
(``OK``) to the requester once every response is in. With no cluster in the
domain it completes at once.

A Sync is broadcast only after every non-sync accepted before it has all its
responses, and completes after all of its own responses. Non-sync operations
accepted after a Sync do not wait for it. Comps of different operations can
return in any order. Two DVMOps from one requester are ordered only through
Sync.
