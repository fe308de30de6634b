Lessee-NoC interface specification
===================================

Lessee-NoC is a single-clock coherent mesh. Requesters (cluster ports and I/O
bridges) send requests across a mesh of crosspoints to homes (home slices for
cacheable memory, the I/O home for the peripheral fabric and the misc node for
DVM, configuration and unmapped addresses). Home slices fetch and write lines
through memory ports. Message semantics follow AMBA CHI, but the flit encoding
below is our own and the block claims no CHI compliance.

This document is what a user sees at the ports and registers. The
microarchitecture is in the architecture notes.

Builds
------

Two builds of one RTL are shipped, each with its own top module and file list.

.. list-table::
   :header-rows: 1

   * - 
     - ``lse_noc_large``
     - ``lse_noc_small``
   * - mesh
     - 4x4 crosspoints
     - 2x2 crosspoints
   * - cluster ports
     - 16
     - 4
   * - home slices
     - 8
     - 2
   * - system cache per slice
     - 1,024 sets x 16 ways x 64 B
     - 512 sets x 16 ways x 64 B
   * - snoop filter per slice
     - 2,048 sets x 16 ways
     - 2,048 sets x 16 ways
   * - memory ports
     - 6
     - 2
   * - I/O bridges (three AXI4 ports each)
     - 2
     - 2
   * - I/O home, misc node
     - 1 each
     - 1 each

Clock and reset
---------------

The whole block runs on ``clk`` (320 MHz), so it has one clock domain.
``rst_n`` is active low and asynchronous, and its release is synchronized
inside the block. Every unit of the fabric takes the synchronized reset, and
no unit has a reset of its own, so a reset of part of the fabric does not
exist. The only partial reset is that of one cluster (below).

A reset drops every transaction in flight, so the agents outside (clusters,
memory, peripherals, I/O masters) must be reset with the fabric. After reset
each slice sweeps its tag and filter arrays to invalid, which takes at most
514 cycles (Home slice, Link credits and readiness). From the cycle
``rst_n`` falls until the whole fabric is ready, no port accepts a transfer:

- cluster links grant no credits and acknowledge no link activation,
- every AXI4 ``READY`` output stays low, ``RREADY`` and ``BREADY`` of the
  manager ports included, and no AXI4 manager request is issued,
- the APB4 port holds ``PREADY`` low on an access that starts during this time
  and completes it once the fabric is ready.

``noc_ready`` rises when the sweep is done and stays high until the next reset.
Counted at the port, it rises at most 517 rising edges of ``clk`` after the
release of ``rst_n``: two for the reset synchronizer, at most 514 for the
sweep and one for the ``noc_ready`` register.
The first transfer may be presented in the first cycle after ``noc_ready``
rises.

A reset of a memory controller, the peripheral fabric or an I/O master without
the fabric is outside this specification while any AXI4 transfer is open on
its port, a write burst with W beats still to come included. The fabric has
no timeout on these ports, so the requests that wait for such a transfer
never complete. Such an agent may be reset alone only while its port is idle,
and while in reset it must hold its ``VALID`` and ``READY`` outputs low.

A cluster that is reset alone signals it on ``cl_noc_rst_n`` and is handled by
its cluster port, as described under the cluster link.

Node IDs and placement
----------------------

Node IDs are 7 bits, ``{x[1:0], y[1:0], port[1:0], 1'b0}``, where ``(x, y)`` is
the crosspoint and ``port`` its device port. Bit 0 is reserved and always zero.
Crosspoint ``(x, y)`` has index ``y * D + x`` for a mesh of ``D`` by ``D``.
Every crosspoint has device ports 0 and 1, and corner crosspoints add 2 and 3.

.. list-table::
   :header-rows: 1

   * - node
     - large build
     - small build
   * - cluster port *i*
     - port 0 of crosspoint *i*
     - port 0 of crosspoint *i*
   * - home slices
     - port 1 of every crosspoint with x+y even, numbered in crosspoint order
     - port 1 of (0,0) and (1,1)
   * - memory ports
     - port 1 of the edge crosspoints with x+y odd, in crosspoint order
     - port 1 of (1,0) and (0,1)
   * - I/O bridges
     - port 1 of (2,1) and (1,2)
     - port 2 of (1,0) and (0,1)
   * - misc node
     - port 2 of (0,0)
     - port 2 of (0,0)
   * - I/O home
     - port 2 of (3,3)
     - port 2 of (1,1)

In crosspoint order, the large build's slices are therefore 0x02, 0x42,
0x2A, 0x6A, 0x12, 0x52, 0x3A and 0x7A, and its memory ports 0x22, 0x62, 0x0A,
0x72, 0x1A and 0x5A. The small build's slices are 0x02 and 0x2A, and its
memory ports 0x22 and 0x0A. Slice *s* and memory port *p* are the *s*-th and
*p*-th of these lists, counting from 0. Cluster *i* owns bit *i* of every
presence vector.

Flits
-----

Every flit starts with an even header parity bit, then a 3-bit age field, then
the header proper. Header parity is the XOR of every bit below the age field,
byte enables and poison included, data and data parity excluded. The age field
is used by crosspoint arbitration and is rewritten on the way, so it is not
protected. A sender sets age to zero.

Fields are listed from the most significant bit down, as packed in
``lse_pkg``.

REQ flit (116 bits)
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - hdr_par
     - 1
     - header parity
   * - age
     - 3
     - arbitration age
   * - qos
     - 4
     - QoS; bits [3:2] are the class used by retry and grants
   * - tgt_id, src_id
     - 7, 7
     - target and source node
   * - txn_id
     - 10
     - requester's transaction ID
   * - stash_nid_valid, stash_nid
     - 1, 7
     - stash target
   * - opcode
     - 6
     - request opcode
   * - atomic_op
     - 3
     - ADD, CLR, EOR, SET, SMAX, SMIN, UMAX, UMIN for AtomicStore and AtomicLoad
   * - addr
     - 48
     - physical address; the DVM payload for DVMOp
   * - size
     - 3
     - 2^size bytes
   * - endian
     - 1
     - byte order of atomic arithmetic, 0 little-endian, 1 big-endian
   * - allow_retry
     - 1
     - clear on a request sent with a protocol credit
   * - pcrd_type
     - 2
     - class of the credit used
   * - order
     - 2
     - none, request order or endpoint order
   * - mem_attr
     - 4
     - allocate, cacheable, device, early write acknowledge
   * - snp_attr
     - 1
     - snoopable
   * - lpid
     - 2
     - logical processor within the cluster
   * - excl
     - 1
     - exclusive access
   * - exp_comp_ack
     - 1
     - the requester will send CompAck
   * - likely_shared
     - 1
     - allocation hint

RSP flit (58 bits)
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - hdr_par, age, qos
     - 1, 3, 4
     - as on REQ
   * - tgt_id, src_id, txn_id
     - 7, 7, 10
     - as on REQ
   * - opcode
     - 4
     - response opcode
   * - resp_err
     - 2
     - OK, EXOK, DERR, NDERR
   * - resp
     - 3
     - state (table below)
   * - fwd_state
     - 3
     - state forwarded to the requester by SnpRespFwded
   * - dbid
     - 10
     - home's buffer ID for write data and CompAck
   * - pcrd_type
     - 2
     - class of the credit for RetryAck and PCrdGrant
   * - comp_ack_req
     - 1
     - the receiver owes a CompAck for this completion
   * - isolated
     - 1
     - the response was made by proxy for an isolated cluster

SNP flit (104 bits)
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - hdr_par, age, qos
     - 1, 3, 4
     - as on REQ
   * - tgt_id, src_id, txn_id
     - 7, 7, 10
     - target cluster, home and the home's snoop ID
   * - fwd_nid, fwd_txn_id
     - 7, 10
     - requester and its TxnID for forwarding snoops
   * - opcode
     - 5
     - snoop opcode
   * - addr
     - 48
     - line address (bits [5:0] zero); the DVM payload for SnpDVMOp
   * - do_not_go_to_sd
     - 1
     - the snooped cache must not keep the line in SD
   * - ret_to_src
     - 1
     - the snooped cache must return data to the home

DAT flit (387 bits)
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - hdr_par, age, qos
     - 1, 3, 4
     - as on REQ
   * - tgt_id, src_id, txn_id
     - 7, 7, 10
     - as on REQ
   * - home_nid
     - 7
     - home to which CompAck goes after a forwarded CompData
   * - opcode
     - 4
     - data opcode
   * - resp_err, resp, fwd_state
     - 2, 3, 3
     - as on RSP
   * - dbid
     - 10
     - as on RSP
   * - data_id
     - 1
     - beat of the line: 0 holds bytes 0 to 31, 1 holds bytes 32 to 63
   * - comp_ack_req
     - 1
     - the receiver owes a CompAck
   * - byte_en
     - 32
     - byte enables
   * - poison
     - 4
     - one bit per 64-bit granule
   * - data_par
     - 32
     - even parity of each data byte
   * - data
     - 256
     - data

A line is always two DAT beats. Beats of one line may arrive in either order.

State encoding of ``resp`` and ``fwd_state``:

.. list-table::
   :header-rows: 1

   * - code
     - completion state
     - snoop response state
   * - 0
     - I
     - I
   * - 1
     - SC
     - SC
   * - 2
     - UC
     - UC or UD
   * - 3
     - (unused)
     - SD
   * - 4
     - (unused)
     - I, passes dirty
   * - 5
     - (unused)
     - SC, passes dirty
   * - 6
     - UD, passes dirty
     - UC, passes dirty
   * - 7
     - SD, passes dirty
     - SD, passes dirty

In a snoop response, code 2 means that the snooped cache keeps the line
unique, clean or dirty, and passes no data. A cache in UD may answer SnpOnce
or SnpOnceFwd with code 2 (SnpResp, or SnpRespFwded with ``fwd_state`` I) and
stay in UD. The home then keeps that cluster as the line's unique owner and
writes nothing to memory, and the dirty data comes back later by a CopyBack
or by the answer to a later snoop.

Opcodes
~~~~~~~

.. list-table::
   :header-rows: 1

   * - channel
     - opcode values (hex)
   * - REQ
     - LCrdReturn 00, ReadShared 01, ReadClean 02, ReadOnce 03, ReadNoSnp 04,
       PCrdReturn 05, ReadUnique 07, ReadNotSharedDirty 08, CleanShared 09,
       CleanInvalid 0A, MakeInvalid 0B, CleanUnique 0C, MakeUnique 0D,
       Evict 0E, DVMOp 14, WriteEvictFull 15, WriteCleanFull 17,
       WriteUniquePtl 18, WriteUniqueFull 19, WriteBackPtl 1A,
       WriteBackFull 1B, WriteNoSnpPtl 1C, WriteNoSnpFull 1D,
       WriteUniqueFullStash 20, WriteUniquePtlStash 21, StashOnceUnique 23,
       StashOnceShared 24, AtomicStore 28, AtomicLoad 30, AtomicSwap 38,
       AtomicCompare 39
   * - RSP
     - LCrdReturn 0, SnpResp 1, CompAck 2, RetryAck 3, Comp 4,
       CompDBIDResp 5, DBIDResp 6, PCrdGrant 7, ReadReceipt 8,
       SnpRespFwded 9
   * - SNP
     - LCrdReturn 00, SnpShared 01, SnpClean 02, SnpOnce 03,
       SnpNotSharedDirty 04, SnpUniqueStash 05, SnpMakeInvalidStash 06,
       SnpUnique 07, SnpCleanShared 08, SnpCleanInvalid 09,
       SnpMakeInvalid 0A, SnpStashUnique 0B, SnpStashShared 0C,
       SnpDVMOp 0D, SnpSharedFwd 11, SnpCleanFwd 12, SnpOnceFwd 13,
       SnpNotSharedDirtyFwd 14, SnpUniqueFwd 17
   * - DAT
     - LCrdReturn 0, SnpRespData 1, CopyBackWrData 2, NonCopyBackWrData 3,
       CompData 4, SnpRespDataPtl 5, SnpRespDataFwded 6, WriteDataCancel 7,
       NCBWrDataCompAck C

The REQ row is the whole request set, and MakeReadUnique is not in it. A
cluster that holds a shared copy and wants to write upgrades it with
CleanUnique, or with MakeUnique when it writes the full line.

LCrdReturn flits exist only on cluster links. Any other opcode value is
reserved. A reserved opcode reaching a home is answered with NDERR when the
channel is REQ and otherwise dropped and recorded as an uncontainable error.

Parity checking
~~~~~~~~~~~~~~~

Every crosspoint input and every device ingress checks header parity and data
parity.

- A flit with bad header parity is forwarded unchanged and an uncontainable
  error is recorded by the node that saw it.
- A data byte with bad parity sets the poison bit of its 64-bit granule and a
  deferred error is recorded. The flit leaves with good data parity, so the
  error is recorded once.

Link layer
----------

Every channel of every link, inside the mesh and at the cluster ports, is a
``valid`` bit with its flit, plus a one-cycle credit pulse that runs the other
way. A sender may send only while it holds a credit and spends one per flit. A
receiver grants a credit for each buffer place it frees, and after reset it
grants its initial credits as pulses, one per cycle, so a sender starts with
none. Credits held are never more than the receiver's buffer depth, and a
single flow sustains one flit per cycle per channel.

Cluster link
~~~~~~~~~~~~

Each cluster port has six channels: REQ, RSP and DAT from the cluster, and
RSP, DAT and SNP to the cluster. Each direction has its own activation
handshake, a request from the sender and an acknowledge from the receiver.

.. list-table::
   :header-rows: 1

   * - req, ack
     - state
     - behaviour
   * - 0, 0
     - stop
     - no flits, no credits
   * - 1, 0
     - activate
     - the receiver may start granting credits and then raises ack
   * - 1, 1
     - run
     - flits and credits flow
   * - 0, 1
     - deactivate
     - the sender returns every credit it holds as LCrdReturn flits, and the
       receiver lowers ack once it has them all back

A sender raises its request only from stop and lowers it only from run. A
receiver raises ack only from activate and lowers it only from deactivate.
The port holds at most 31 credits on each of RSP, DAT and SNP towards the
cluster, so a cluster must not grant a credit on a channel while the port
holds 31 unspent credits of it. Credits are granted afresh on every
activation. While ``cl_noc_rst_n`` is low both directions are in stop at once,
and every credit that either side held is discarded. ``cl_noc_rst_n`` is
sampled on ``clk`` like data, with no synchronizer, so it must be driven from
a flop clocked by ``clk``.

The detailed rules of the cluster port (domain entry and exit, the owed
response table, timeouts and isolation) are in the cluster port section.

Requester rules
~~~~~~~~~~~~~~~

A requester keeps at most one request per line in flight. A request is in
flight from the cycle its REQ flit leaves until its last completion message
(and the CompAck it owes, if any) has been sent. Clusters must obey this rule,
and the I/O bridges enforce it. The outcome of two requests to one line from
one requester is not specified.

Top-level ports
---------------

Both tops have the ports below, with ``C`` clusters and ``M`` memory ports
(16 and 6 in the large build, 4 and 2 in the small). Channel ports use the
``*_chan_t`` structs of ``lse_pkg`` (a valid bit and a flit). AXI ports use its
``axi_ax_t``, ``axi_w_t``, ``axi_b_t`` and ``axi_r_t`` structs with a separate
valid and ready. Index *p* of the ``noc_mem_*`` and ``mem_noc_*`` ports is
memory port *p* (Node IDs and placement), the number that ``SAM_STRIPE_MAP``,
``PORT_LIMITp`` and ``PORT_OUTp`` use.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - fabric reset, active low
   * - ``noc_ready``
     - out
     - 1
     - reset sweep finished
   * - ``cl_noc_rst_n``
     - in
     - C
     - cluster in reset, active low, driven from a flop clocked by ``clk``
   * - ``cl_noc_req``, ``cl_noc_rsp``, ``cl_noc_dat``
     - in
     - C x chan
     - channels from the cluster
   * - ``noc_cl_req_crd``, ``noc_cl_rsp_crd``, ``noc_cl_dat_crd``
     - out
     - C
     - credits to the cluster for its channels
   * - ``noc_cl_rsp``, ``noc_cl_dat``, ``noc_cl_snp``
     - out
     - C x chan
     - channels to the cluster
   * - ``cl_noc_rsp_crd``, ``cl_noc_dat_crd``, ``cl_noc_snp_crd``
     - in
     - C
     - credits from the cluster
   * - ``cl_noc_up_active_req``, ``noc_cl_up_active_ack``
     - in, out
     - C
     - activation of the cluster-to-fabric direction
   * - ``noc_cl_down_active_req``, ``cl_noc_down_active_ack``
     - out, in
     - C
     - activation of the fabric-to-cluster direction
   * - ``cl_noc_syscoreq``, ``noc_cl_syscoack``
     - in, out
     - C
     - coherency domain handshake
   * - ``noc_mem_aw``, ``noc_mem_awvalid``, ``mem_noc_awready``
     - out, out, in
     - M
     - memory write address
   * - ``noc_mem_w``, ``noc_mem_wvalid``, ``mem_noc_wready``
     - out, out, in
     - M
     - memory write data
   * - ``mem_noc_b``, ``mem_noc_bvalid``, ``noc_mem_bready``
     - in, in, out
     - M
     - memory write response
   * - ``noc_mem_ar``, ``noc_mem_arvalid``, ``mem_noc_arready``
     - out, out, in
     - M
     - memory read address
   * - ``mem_noc_r``, ``mem_noc_rvalid``, ``noc_mem_rready``
     - in, in, out
     - M
     - memory read data
   * - ``io_noc_aw`` ... ``noc_io_rready``
     - 
     - 6
     - I/O subordinate ports, two bridges of three, same five channels with
       ``io_noc`` for master-driven and ``noc_io`` for fabric-driven signals
   * - ``noc_per_aw`` ... ``noc_per_rready``
     - 
     - 1
     - peripheral AXI4 manager, named like the memory ports
   * - ``apb_noc_psel``, ``apb_noc_penable``, ``apb_noc_pwrite``,
       ``apb_noc_paddr[19:0]``, ``apb_noc_pwdata[31:0]``,
       ``apb_noc_pstrb[3:0]``, ``apb_noc_pprot[2:0]``
     - in
     - 
     - APB4 configuration target
   * - ``noc_apb_prdata[31:0]``, ``noc_apb_pready``, ``noc_apb_pslverr``
     - out
     - 
     - APB4 response
   * - ``noc_irq_fault``, ``noc_irq_recovery``, ``noc_irq_critical``
     - out
     - 1
     - RAS interrupts, level

Memory ports
------------

Each memory port is an AXI4 manager with 256-bit data. Every transfer is one
64-byte line: ``ARLEN``/``AWLEN`` 1 (two beats), size 5, INCR, address aligned
to 64 bytes. The AXI ID is the port's slot index (reads 0 to 63, writes 0 to
31), so responses to different IDs may return in any order.

``WUSER`` and ``RUSER`` carry one poison bit per 64-bit granule of the beat.

The memory subordinate must keep this contract: a write that ends with
``SLVERR`` or ``DECERR`` makes every later read of that line return an error
response until the line is written again successfully. The testbench memory
model keeps it.

The memory port behaviour (hazards, error handling) is in the memory port
section.

Performance
-----------

The fabric meets the figures below. Each is measured at the ports, and a
top-level test checks it.

.. list-table::
   :header-rows: 1

   * - figure
     - conditions
     - bound
   * - ReadShared latency
     - unloaded ReadShared that hits in the system cache, with the cluster
       port and the home slice on adjacent crosspoints, from the cycle the
       fabric takes the REQ flit to the cycle the cluster takes the first
       CompData beat
     - at most 24 cycles
   * - read throughput
     - small build, four clusters reading lines that sit in the system cache
       and that no other cluster holds, so no snoop is sent
     - at least 0.8 lines per cycle over all clusters
   * - recovery from a silent cluster
     - every transaction of another cluster on a line that the silent
       cluster held or asked for, counted from the isolation
     - complete within 2,000 cycles

.. include:: spec/io_bridge.rst

.. include:: spec/io_home.rst

.. include:: spec/page.rst

.. include:: spec/home_rules.rst

.. include:: spec/xp.rst

.. include:: spec/cluster_port.rst

.. include:: spec/mem_port.rst

.. include:: spec/home_slice.rst

.. include:: spec/home_atomics.rst

.. include:: spec/home_arrays.rst

.. include:: spec/config.rst
