Crosspoints
-----------

A crosspoint (XP) joins four mesh ports (north +y, east +x, south -y, west
-x) and its device ports (0 and 1, and 2 and 3 at corners). Every port
carries the four channels in both directions, and every channel of every
input has its own buffer and credits.

Routing
~~~~~~~

Routing is XY dimension order on ``tgt_id``. A flit first travels along x to
the target column, then along y to the target row, and is then delivered to
the device port named by ``tgt_id``:

.. list-table::
   :header-rows: 1

   * - condition, tested in this order
     - output
   * - target x greater than the XP's x
     - east
   * - target x less than the XP's x
     - west
   * - target y greater than the XP's y
     - north
   * - target y less than the XP's y
     - south
   * - target port present at this XP
     - that device port

The reserved bit 0 of ``tgt_id`` is ignored. There is no multicast. Because
the path between two nodes is fixed and every buffer is first in, first out,
flits of one channel from one source to one target arrive in the order they
were sent. Flits of different channels, sources or targets have no order.

Hop latency and throughput
~~~~~~~~~~~~~~~~~~~~~~~~~~

A flit that is valid on an XP input in cycle *t* is valid on the chosen output
in cycle *t* + 2 when the output is free and holds a credit. An unloaded path
through *k* crosspoints therefore takes 2 *k* cycles from the sender's link
register to the receiver's input. A single flow sustains one flit per cycle
per channel when its receiver returns each credit within the round trip
described in the architecture notes.

Link credits
~~~~~~~~~~~~

Every XP input buffer holds four flits per channel. The XP grants its four
initial credits per channel and input right after reset, without waiting for
``noc_ready``. Towards a device the XP can hold at most 16 credits per
channel, so a device must not grant more than 16.

Arbitration
~~~~~~~~~~~

Each output arbitrates separately per channel among the inputs whose head
flit is routed to it. The head with the highest age wins, and ties are broken
round robin. A head that requests an output holding a credit and is not
granted has its age raised by one, saturating at 7, and the flit leaves with
the raised age in its age field. Waiting for a credit does not raise the age.

A head loses at most 7 + *P* - 1 arbitrations before it is granted, where *P*
is the number of XP ports (6, or 8 at corners).

Parity checks
~~~~~~~~~~~~~

Header parity and, on DAT, data parity are checked at every XP input.

.. list-table::
   :header-rows: 1

   * - fault
     - the flit leaves with
     - event recorded by the XP
   * - bad header parity
     - the same header, still with bad parity, routed on its ``tgt_id`` as
       received
     - uncontainable
   * - bad parity on data bytes
     - the poison bit of every 64-bit granule with a bad byte set, data parity
       regenerated, header parity updated for the new poison bits
     - deferred
   * - both
     - both outcomes above
     - uncontainable

Because the data parity leaves good, a data error is recorded only by the
first XP that sees it. A bad header stays bad, so it is recorded at every XP
on its path.

Unroutable targets
~~~~~~~~~~~~~~~~~~

A flit is unroutable when its target x or y lies outside the mesh, or when it
has reached the target XP and the named device port is absent there (beyond
the XP's device ports or not populated). The XP drops such a flit at the head
of its input buffer, returns its credit as usual and records an uncontainable
error. The flit never blocks the flits behind it.

Error events
~~~~~~~~~~~~

Each XP feeds its error record with one event source per channel and input,
numbered channel x *P* + input (channels REQ 0, RSP 1, SNP 2, DAT 3, inputs
0 to 3 the mesh ports and 4 + *p* the device port *p*). A flit with several
faults gives one event, of the worse class. The events carry no address, and
the syndrome is:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 15:14
     - cause: 1 header parity, 2 data parity, 3 unroutable
   * - 13:12
     - channel
   * - 10:8
     - input
   * - 6:0
     - ``tgt_id`` as received

Configuration ring
~~~~~~~~~~~~~~~~~~

An XP passes every ring flit through one register, except a request (valid,
``is_rsp`` low) for its own page or for the page of one of its present
devices. Such a request is held, sent to the page as one ``cfg_req_t`` valid
for one cycle, and the answer is put on the ring as a response carrying the
request's page, offset, write bit and strobes, with ``err`` and ``data``
taken from the answer. A request for the page of an absent device passes on
unchanged, so the misc node answers it with ``PSLVERR``. An answer from a
device that was not asked is ignored.

XP page
~~~~~~~

The XP page is ``0x10`` + XP index. Its common part reports node type XP, the
node ID of device port 0 of the XP, and as children the pages of its present
device ports in port order. The unit registers are:

.. list-table::
   :header-rows: 1

   * - offset
     - register
     - access
     - reset
   * - 0x100
     - flits with bad header parity, all inputs and channels
     - read, write clears
     - 0
   * - 0x104
     - flits with bad data parity
     - read, write clears
     - 0
   * - 0x108
     - unroutable flits dropped
     - read, write clears
     - 0
   * - 0x110, 0x114, 0x118, 0x11C
     - flits sent on REQ, RSP, SNP and DAT, all outputs
     - read, write clears
     - 0

Every counter is 32 bits. The error counts saturate and the flit counts wrap.
A counter trails its events by up to three cycles. Other unit offsets read as
zero and ignore writes.
