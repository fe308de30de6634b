Cluster port
------------

Each cluster attaches to the fabric through one cluster port. The port runs the
cluster link, maps each request to its home through the requester address map,
renames transaction IDs so that every answer finds its table entry by index, and
tracks everything the cluster owes the fabric. When a cluster stops answering
or drops its link, the port isolates it and answers on its behalf.

A request takes two cycles from the cluster link to the crosspoint, and a
response or data flit takes two cycles from the crosspoint to the cluster link.

Link activation
~~~~~~~~~~~~~~~

Both directions follow the handshake of the cluster link. The port is the
receiver of the up direction (``cl_noc_up_active_req``, ``noc_cl_up_active_ack``)
and the sender of the down direction (``noc_cl_down_active_req``,
``cl_noc_down_active_ack``).

Up direction:

- The port leaves stop when the cluster raises its request, but only once
  ``noc_ready`` is high, ``cl_noc_rst_n`` is high and the cluster is not
  isolated.
- In activate the port grants its credits, one per cycle per channel, and
  raises ack in the next cycle. Credits keep coming in run.
- The port holds 8 credits for each of REQ, RSP and DAT. REQ credits are also
  limited by the request table (below), so fewer may be granted.
- When the cluster lowers its request in run, the port grants nothing more and
  lowers ack once every credit it granted has come back, as a flit or as an
  LCrdReturn flit. Flits may still arrive with the credits the cluster holds.

Down direction:

- The port raises its request when the cluster raises its up request, or when
  it has something to deliver. It sends flits only in run, and only against
  credits the cluster granted, which the cluster may start granting in
  activate.
- The port lowers its request once the up direction is in stop, the cluster is
  out of the coherency domain, and nothing can still arrive for it (no request
  open, no snoop outstanding, no grant awaited). It then sends one LCrdReturn
  flit for every credit it holds, on the channel of that credit, and the
  cluster lowers ack when it has them all.

While ``cl_noc_rst_n`` is low both directions are in stop, and every credit
held on either side is discarded. Credits are granted afresh on every
activation. Before ``noc_ready`` the port grants no credit and raises no ack or
request.

After an orderly stop, ``cl_noc_rst_n`` may fall from the cycle after the one
in which the last handshake signal of the two directions falls. A fall in that
cycle itself is taken as a link fault.

A link fault isolates the cluster (see Isolation). These are link faults:

- ``cl_noc_rst_n`` low while either direction is out of stop, while the cluster
  is in the domain, or while anything is open in the tables,
- the cluster lowering its up request in activate, or in run while it is in the
  coherency domain,
- the cluster lowering the down ack in run.

Identifiers on the cluster link
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The port renames identifiers so that answers index its tables directly. The
cluster must follow the usual rules for the fields it sends back, and the table
states what it sees.

.. list-table::
   :header-rows: 1

   * - flit
     - what the cluster sees or must send
   * - responses and data to the cluster (Comp, CompData, DBIDResp, RetryAck,
       ReadReceipt)
     - ``txn_id`` is the cluster's own request ``txn_id``
   * - ``dbid`` of those responses
     - a value from 0 to 63 chosen by the port; the cluster sends it back as the
       ``txn_id`` of the CompAck and of the write data
   * - snoops to the cluster
     - ``txn_id`` is a value from 0 to 31 chosen by the port; the snoop
       response carries it back
   * - forwarded CompData (direct cache transfer)
     - ``tgt_id`` and ``txn_id`` from the snoop's ``fwd_nid`` and
       ``fwd_txn_id``, ``dbid`` is the snoop's ``txn_id`` and ``home_nid`` its
       ``src_id``
   * - ``src_id`` of every flit from the cluster
     - replaced by the port's node ID
   * - ``tgt_id`` of requests
     - replaced by the address map, except on PCrdReturn, which keeps the
       cluster's ``tgt_id``
   * - ``tgt_id`` of CompAck, write data and snoop responses
     - replaced by the home the port recorded
   * - ``comp_ack_req`` of Comp, CompDBIDResp and CompData
     - set when the request had ``exp_comp_ack`` set or the home itself asked
       for a CompAck; the bit of a forwarded CompData is ignored

Write data is always two beats, and so is every snoop response with data. The
misc node completes a DVMOp with one Comp, and no data is sent for it. The
I/O home answers a ReadNoSnp with ``order`` not zero with a ReadReceipt as
well as the CompData, in either order, and the port delivers both.

The port waits for a CompAck exactly when it delivered ``comp_ack_req`` set.
A forwarded CompData is built by the snooped cluster, which cannot know
whether the requester asked for a CompAck (a ReadOnce need not), so the port
takes the answer from the request it recorded. A CleanUnique is complete
after Comp or after both beats of CompData, whichever the home sends.

Address map
~~~~~~~~~~~

Every request except PCrdReturn gets its target from the requester address map
(``lse_rn_sam``), which the I/O bridges use too. A DVMOp always goes to the misc
node. Otherwise the first match wins:

1. the lowest-numbered valid range region that contains the address,
2. the hashed group, if it is valid and its range contains the address,
3. the misc node, which answers unmapped addresses with an error.

A region covers ``2^size`` bytes from its base, with ``size`` from 12 to 48.
Smaller values act as 12 and larger ones as 48, and the field reads back the
value written. Base bits below ``size`` are ignored. The hashed
group picks one of 1, 2, 4 or 8 targets by an XOR fold of the masked line
address: with ``m = PA[47:6] & mask`` and ``n`` index bits, index bit ``k`` is
the XOR of every bit ``m[i]`` with ``i mod n = k``.

At reset no region is valid and the hashed group covers the whole address space
over the build's slices with every mask bit set, so a memory test runs with no
programming.

A change to the map applies to every request that leaves the port's REQ input
after the register write has been answered on APB, so a request still queued
in the port may take the new map, while one already sent keeps its home for
its CompAck and write data. Every cluster port and I/O bridge must map a line
to the same home, and software may give a line another home only while no
request to it is in flight or waiting to be resent after a RetryAck, and no
cluster or system cache holds it (for instance after a CleanInvalid of the
line), because no line, filter entry or grant moves with the map.

Coherency domain
~~~~~~~~~~~~~~~~

A cluster is out of the coherency domain after reset, and every snoop to it is
answered by the port with SnpResp_I (``resp`` I, to the snoop's ``src_id``,
with the snoop's ``txn_id``, ``isolated`` clear).

- Entry: the cluster raises ``cl_noc_syscoreq`` with both link directions in
  run. The port starts forwarding snoops and raises ``noc_cl_syscoack`` one
  cycle later. The misc node counts the cluster in the DVM domain from the
  cycle forwarding starts.
- Exit: the cluster lowers ``cl_noc_syscoreq``. From the next cycle every new
  snoop is answered by the port, and the misc node no longer counts the
  cluster in the DVM domain. The port lowers ``noc_cl_syscoack`` once every
  snoop it forwarded has its response and all forwarded data.

A ``cl_noc_syscoreq`` raised while either direction is not in run is not a
fault. The cluster stays out of the domain, with its snoops answered by the
port and ``noc_cl_syscoack`` low. The entry then runs as above from the first
cycle in which both directions are in run with ``cl_noc_syscoreq`` still
high.

The port answers for a cluster out of the domain as for a cluster that holds
no line. A cluster must therefore leave the domain holding no line in any
state and with no request in flight that gives it or takes from it a line.
Out of the domain it must not send ReadShared, ReadClean,
ReadNotSharedDirty, ReadUnique, CleanUnique, MakeUnique, Evict or a CopyBack.
Its other requests (ReadOnce, ReadNoSnp, the write-unique and WriteNoSnp
requests, cache maintenance, stash requests, atomics and DVMOp) are served
as in the domain.

A request that breaks this rule is still served, and a read, CleanUnique or
MakeUnique makes the home record the cluster as a holder. The first snoop of
the line is then answered SnpResp_I by the port, so the home drops the cluster as a holder while the cluster
keeps a copy that is no longer coherent. Dirty data in that copy is lost,
because the home serves the line from the system cache or memory and
discards a later CopyBack from a cluster that its filter no longer shows.

The port therefore checks the opcode of every request it sends while it does
not forward snoops to the cluster, which is out of the domain and during the
exit. One of the opcodes above records an uncontainable error with the
request's address and opcode (source 3 of the error record). The request is
sent and served as usual, because an answer from the port would need its own
completion for every opcode and would not save the data. A request still
buffered in the port when ``cl_noc_syscoreq`` falls is checked when it
leaves, and is recorded as well. The port cannot see a line the cluster
still holds when it leaves the domain, and a request that left the port
before the exit is not checked.

Limits
~~~~~~

.. list-table::
   :header-rows: 1

   * - resource
     - size
     - what happens when it is full
   * - requests in flight
     - 64
     - no REQ credit is granted, so the 65th request waits in the cluster
   * - snoops outstanding at the cluster
     - 32
     - no SNP credit is granted to the crosspoint, so the 33rd snoop waits in
       the fabric

A request is in flight from the cycle its flit leaves the port until it has all
its completions, its ReadReceipt where the I/O home sends one, and the CompAck
and write data it owes have left the port. A RetryAck ends the request. Its
resend with ``allow_retry`` clear is a new request.

The port counts the unused grants of every home and class pair from which a
cluster can hold grants: each slice of the build in all four classes, the misc
node in ``pcrd_type`` 0 and 1, and the I/O home in ``pcrd_type`` 0. Such a
grant always reaches the cluster and is never handed back while the cluster is
not isolated. A PCrdGrant from any other node or of any other class is returned
at once with PCrdReturn and never reaches the cluster.

Requests meeting on one resource
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Flits of one channel keep their order through the port in both directions.
  There is no order between channels, so a snoop may overtake a completion for
  the same line.
- Requests take table entries in the order they arrive. Which entry (and so
  which ``dbid``) a request gets is not specified.
- Two requests to one line from one cluster break the requester rule, and the
  outcome is not specified.
- On each channel to the crosspoint, the cluster's flits and the port's own
  answers share the output. The RSP output is served round robin among the
  cluster's responses, the answers to snoops out of the domain, and the
  isolation answers. On REQ, a PCrdReturn made by the port goes ahead of the
  cluster's requests.

Snoop-response timeout
~~~~~~~~~~~~~~~~~~~~~~

Each item the cluster owes is timed from the cycle it becomes owed:

- a snoop, from its delivery until its response and any forwarded data are in,
- a CompAck, from the delivery of the Comp, or of the second CompData beat,
  that asked for it,
- write data, from the delivery of the DBIDResp or CompDBIDResp,
- an unused PCrdGrant, from its delivery until the cluster resends with
  ``allow_retry`` clear or returns it. Grants are timed per home and class,
  and each use restarts the time of the ones still held.

A flit to the cluster that waits for a credit or for the down link also times
out, because a cluster that takes nothing would block the fabric.

Note that a CompAck is never timed while one CompData beat is missing. When the
owner of a direct cache transfer stops after one beat, the second beat comes
from the owner's port only after the owner's own timeout, and the requester
must not be isolated for that wait.

When any item reaches the timeout, the cluster is isolated within two cycles.
The timeout register holds 20 bits of cycles and resets to 4,096. Zero turns the
timeout off. A new value applies to items that become owed after the write.

Isolation
~~~~~~~~~

A timeout or a link fault isolates the cluster. The port then:

- tells every slice, which starts its filter purge for the cluster,
- records an uncorrected, contained error (syndrome below),
- forces both link directions to stop and the domain state to out, discards
  all credits and drops every flit from the cluster, including those buffered
  in the port,
- answers everything owed, as listed below, and keeps doing so for anything
  that becomes owed later.

.. list-table::
   :header-rows: 1

   * - owed item
     - answer sent by the port
   * - snoop with nothing answered
     - SnpResp_I with ``isolated`` set
   * - Fwd snoop with one or both CompData beats forwarded
     - SnpRespFwded with ``isolated`` set and ``fwd_state`` of the forwarded
       data, then each missing beat to the requester as CompData with every
       granule poisoned
   * - snoop answered with one SnpRespData beat
     - the other beat, with every granule poisoned
   * - CompAck
     - CompAck with ``isolated`` set, once both CompData beats are in
   * - write data
     - each missing beat with every granule poisoned (CopyBackWrData with
       ``resp`` UD_PD after a copy-back, otherwise NonCopyBackWrData)
   * - unused PCrdGrant
     - PCrdReturn to its home and class
   * - snoop arriving later
     - SnpResp_I with ``isolated`` set
   * - PCrdGrant arriving later
     - PCrdReturn at once
   * - completion of an old request arriving later
     - absorbed, and answered as above if it asks for a CompAck or write data

Software clears isolation by writing 1 to bit 31 of the isolation register. The
write is ignored unless all of these hold, and bit 7 of that register shows
when they do:

- ``cl_noc_rst_n`` has been low at some time since the isolation,
- every slice has finished its filter purge for the cluster,
- no request is in flight and no snoop is outstanding,
- no grant is unused and none is awaited after a RetryAck.

The link reopens only after the clear.

Parity
~~~~~~

The port checks header parity and data parity on every flit it takes from the
cluster and from its crosspoint, with the outcomes of every ingress. A bad
header is forwarded with its parity still bad, and an uncontainable error is
recorded. A bad data byte poisons its 64-bit granule, the flit leaves with good
data parity, and a deferred error is recorded. Field rewrites never repair a bad
header.

Error record
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - source
     - event
     - class
   * - 0
     - header parity (address recorded when the flit is a request)
     - uncontainable
   * - 1
     - data parity
     - deferred
   * - 2
     - isolation; syndrome bit 0 link fault, 1 request timeout, 2 snoop
       timeout, 3 grant timeout, 4 delivery stall
     - uncorrected, contained
   * - 3
     - request that moves a line, sent while snoops are not forwarded
       (Coherency domain). The address is recorded, and syndrome [5:0] holds
       the opcode
     - uncontainable

Registers
~~~~~~~~~

Offsets are bytes within the cluster port's page. Unlisted offsets read as zero
and ignore writes.

.. list-table::
   :header-rows: 1

   * - offset
     - register
     - access
     - fields
     - reset
   * - 0x100 + 16 r
     - region r base low (r = 0 to 15)
     - RW
     - [31:12] PA[31:12]
     - 0
   * - 0x104 + 16 r
     - region r base high
     - RW
     - [15:0] PA[47:32]
     - 0
   * - 0x108 + 16 r
     - region r control
     - RW
     - [31] valid, [22:16] target node, [5:0] size (log2 bytes)
     - 0
   * - 0x200
     - hash control
     - RW
     - [31] valid, [17:16] targets (0: 1, 1: 2, 2: 4, 3: 8), [5:0] size of
       the group's range
     - valid, the build's slice count, size 48
   * - 0x204, 0x208
     - hash base low, high
     - RW
     - as region base
     - 0
   * - 0x20C
     - hash mask low
     - RW
     - [31:0] mask of PA[37:6]
     - all ones
   * - 0x210
     - hash mask high
     - RW
     - [9:0] mask of PA[47:38]
     - all ones
   * - 0x220 + 4 t
     - hash target t (t = 0 to 7)
     - RW
     - [6:0] node
     - the build's slices in order, then slice 0
   * - 0x240
     - default target
     - RO
     - [6:0] misc node
     - misc node
   * - 0x300
     - snoop-response timeout
     - RW
     - [19:0] cycles, 0 off
     - 4,096
   * - 0x304
     - isolation
     - RO, [31] write 1
     - [0] isolated, [1] cause timeout, [2] cause link fault, [3] cluster reset
       seen, [4] filter purge running, [5] requests in flight, [6] grants unused or
       awaited, [7] clear allowed. Writing 1 to [31] clears the isolation
     - 0
   * - 0x308
     - occupancy
     - RO
     - [6:0] requests in flight, [13:8] snoops outstanding, [22:16] unused
       grants (127 when more), [31:24] grants awaited after RetryAck
     - 0
   * - 0x30C
     - link state
     - RO
     - [1:0] up, [3:2] down (0 stop, 1 activate, 2 run, 3 deactivate), [5:4]
       domain (0 out, 1 entering, 2 in, 3 leaving)
     - 0
