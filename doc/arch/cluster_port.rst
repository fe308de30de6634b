Cluster port
------------

The cluster port (``lse_cluster_port``) sits between one cluster link and port 0
of its crosspoint. We built it around three tables that the port indexes
directly, never by search: the request table, the snoop table and the grant
table. Every identifier that comes back to the port is one the port handed out,
so an answer finds its entry with a plain multiplexer.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``lse_cluster_port``
     - the units below and their connections
   * - ``lse_cp_upstream``
     - the request, snoop and grant tables, the request path and the egress
   * - ``lse_cp_req_path``
     - REQ datapath from the cluster, with the address map, and the
       PCrdReturn of returned grants
   * - ``lse_cp_control``
     - time base, coherency domain, isolation control, error events and the
       configuration page
   * - ``lse_cp_buffers``
     - ingress FIFOs of both sides, their credits and the egress credits
   * - ``lse_cp_egress``
     - RSP and DAT datapaths from the cluster and the isolation proxy to the
       fabric
   * - ``lse_cp_ingress``
     - RSP, DAT and SNP datapaths from the fabric to the cluster
   * - ``lse_cp_link``
     - activation state of both directions and link-layer credits
   * - ``lse_rn_sam``
     - requester address map with its registers, shared with the I/O bridge
   * - ``lse_cp_req_table``
     - 64 request entries
   * - ``lse_cp_snp_table``
     - 32 snoop entries
   * - ``lse_cp_grant_table``
     - unused PCrdGrants, one counter per home and class of the build
   * - ``lse_cp_regs``
     - registers from 0x300 and the address map window
   * - ``lse_cp_ram_fifo``
     - first-word fall-through FIFO on ``lse_ram_1r1w``, used for both DAT
       ingress buffers
   * - ``lse_cp_pkg``
     - request classes, parity patch helpers, states
   * - ``lse_cluster_port_chk``
     - bound assertions

Datapaths
~~~~~~~~~

Every ingress, from the cluster and from the crosspoint, writes a first-word
fall-through FIFO. The head of each FIFO goes through one stage of logic into
the output register of the other side, so each direction takes two cycles. In
that stage the port looks up the table entry, rewrites the fields, patches the
header parity, checks data parity and updates the tables.

- REQ: the address map runs on the FIFO head. The request takes the next free
  entry, whose index is picked a cycle ahead, and the entry index becomes the
  fabric ``txn_id``.
- RSP and DAT from the cluster: CompAck and write data index the request table
  by ``txn_id`` (the ``dbid`` the port gave out), snoop responses index the
  snoop table by ``txn_id``, and forwarded CompData indexes it by ``dbid``.
  The entry supplies the home's target and IDs.
- RSP and DAT from the crosspoint: completions index the request table by
  ``txn_id`` and leave with the cluster's ``txn_id`` and the entry index as
  ``dbid``.
- SNP: the snoop takes the next free snoop entry, whose index becomes its
  ``txn_id``. Out of the domain it becomes a SnpResp_I on the RSP output.

Header parity is never recomputed on a forwarded flit. Each rewrite XORs the
parity of the changed bits into ``hdr_par``, so a header that arrived bad stays
bad, as at every ingress.

The tables are in flops. The request table is read by four datapaths and two
proxy pickers in the same cycle, and every entry's deadline is compared every
cycle, so a RAM behind a wrapper would need many read ports and would still
need the flops for the deadlines.

Credits
~~~~~~~

The up direction keeps, per channel, the number of credits the cluster holds.
A credit is granted while held credits plus FIFO fill stay below the FIFO depth
of 8. For REQ the port also keeps held credits plus fill plus busy entries
below 64. Every credit in the cluster's hands therefore already has a table
entry set aside, and the 65th request never gets a credit. An LCrdReturn flit
decrements the held count without entering the FIFO.

SNP credits to the crosspoint follow the same rule: credits granted and not yet
taken from the FIFO stay below 4, and together with busy snoop entries below
32. RSP and DAT from the crosspoint use ``lse_credit_grant`` with depth 4, and
the port's own outputs to the crosspoint spend credits from
``lse_credit_counter``.

The down direction counts the credits the cluster granted on RSP, DAT and SNP.
The port sends in run only. In deactivate each remaining credit leaves as an
LCrdReturn flit, when no ordinary flit needs the output.

Request table
~~~~~~~~~~~~~

An entry holds the cluster's ``txn_id``, the request class (CompData expected,
Comp expected, write data owed, copy-back, ReadReceipt expected), the QoS, the home node and its
``dbid``, the data beats received, Comp and DBID seen, CompAck owed and done,
write beats sent, the ReadReceipt seen, a retry flag and a deadline. It is
freed when its class is satisfied and nothing is owed, or on RetryAck.

The class comes from the opcode, as the homes answer it:

- reads: two CompData beats,
- CopyBacks: CompDBIDResp and CopyBackWrData,
- write-uniques with their stash forms, WriteNoSnp and AtomicStore: Comp and
  DBID (one CompDBIDResp, or DBIDResp and Comp from the I/O home) and write
  data,
- AtomicLoad, AtomicSwap and AtomicCompare: DBIDResp, write data and CompData,
- every other opcode, DVMOp included: one Comp, which may also come as CompData
  for CleanUnique.

An ordered ReadNoSnp that the address map sends to the I/O home also expects a
ReadReceipt, because the I/O home sends one and it may come after the CompData.
The address map's target is compared with the I/O home node ID at allocation. The free entry and the proxy
candidates are picked by priority encoders one cycle ahead, with the entry used
in the current cycle masked out, so allocation and proxy answers run at one per
cycle.

A CompAck counts as owed, for the deadline and for the proxy, only while no
CompData is half delivered. In a direct cache transfer the owner may stop after
one beat, and the second beat then comes from the owner's port after the
owner's own timeout. Had the CompAck been timed from the first beat, the
requester's deadline would fall together with the owner's, and both clusters
would be isolated.

Snoop table
~~~~~~~~~~~

An entry holds the home, its ``txn_id``, the QoS, ``fwd_nid`` and
``fwd_txn_id``, the state of the home response (done, data beats sent and their
opcode and resp), the forwarded flag, the forwarded CompData beats and their
state, and a deadline set when the snoop is delivered. It is freed once the
home response is complete and, if the cluster said it forwarded, both CompData
beats have passed. The port keeps forwarding-beat counts here, because a
forwarded CompData names the snoop by its ``dbid``.

Grant table
~~~~~~~~~~~

A PCrdGrant is not tied to a request, so the port counts unused grants per home
and class. There is one pair for each home and class that can grant, built from
the port's parameters: four per slice, two for the misc node and one for the
I/O home, so 11 in the small build and 35 in the large one. Each pair has a
7-bit count and one deadline. The pair is found by comparing the node ID and
class with constants, so a grant or a use never searches the table.

A grant adds to its pair. A resend with ``allow_retry`` clear or a PCrdReturn
from the cluster takes one away and restarts the deadline of what is left. A
grant of no pair is never delivered. It is parked in one register and returned
with PCrdReturn, and the RSP FIFO from the crosspoint stalls behind a second one
until the first has left. The stall depends only on REQ credits, which the homes
never hold back. A separate 8-bit count of RetryAcks not yet followed by a grant
gates the isolation clear.

The isolation proxy picks a pair a cycle ahead and registers it one-hot, with
its home and class, so the REQ output reads no count. The unused count for the
occupancy register is summed from the pair counts into a register, a cycle
late, and the test for no grant held is an OR of the counts, so neither adds
logic to the request path.

Timeouts
~~~~~~~~

A free-running 20-bit cycle counter is the time base. When an item becomes
owed, its entry stores ``now + timeout`` as its deadline, so the per-entry test
every cycle is one 20-bit equality compare. Because the compare runs every
cycle, the deadline cannot be missed, and the wrap of the counter does not
matter. The cost is that a timeout written later does not move deadlines
already set. The expiry of each table is registered, and isolation follows two
cycles after the deadline.

Deliveries to the cluster have one stall counter. It counts while a flit from
the crosspoint waits for a down credit or for the down link, and clears when
nothing waits.

Domain and isolation
~~~~~~~~~~~~~~~~~~~~

The domain has four states: out, entering (forwarding on, SYSCOACK low), in and
leaving (forwarding off, SYSCOACK high until the snoop table is empty).

Isolation is one flop. While it is set, the link is held in stop with its credit
counts cleared, the cluster FIFOs are drained without effect, and the proxy
answers take the outputs. Table updates happen only where a flit leaves the
port, so a flit drained from a FIFO leaves its item owed and the proxy answers
it. The proxy has a picker per output: snoop responses and CompAcks on RSP,
missing snoop and forwarded beats ahead of missing write beats on DAT, and grant
returns on REQ.

DAT buffers
~~~~~~~~~~~

The two DAT ingress buffers (8 beats from the cluster, 4 from the
crosspoint, 387 bits each) keep their words in ``lse_ram_1r1w``. A two-entry
flop FIFO in front of the register file holds the head, so the head is still
read from flops in the cycle it appears. A word goes straight into the head
when the register file is empty, no read is in flight and the head is not
full, so an idle buffer keeps the one-cycle latency of ``lse_fifo``. Otherwise
it is written into the register file, which is read whenever the head, after
this cycle's pop and with the read in flight, has a free place. A burst that
arrives behind a stalled head therefore costs no cycle, and the head drains
at one beat per cycle. The count seen by the credit logic covers the head,
the read in flight and the register file, so credits are unchanged.

The head FIFO refuses a write while full, even in a cycle that pops. A word
that arrives in that cycle goes through the register file and comes out a
cycle later than it would have from flops.

Timing and size
~~~~~~~~~~~~~~~

We synthesized ``lse_cluster_port`` alone (small build parameters, ASAP7 RVT,
slow corner, 3.125 ns) before and after moving the DAT buffers. The register
files are left as black boxes, so their area is not in the cell counts.

.. list-table::
   :header-rows: 1

   * - 
     - flop buffers
     - register file buffers
   * - cells
     - 74,748
     - 64,166
   * - flops
     - 17,013
     - 13,952
   * - cell area (um\ :sup:`2`)
     - 11,479
     - 9,929
   * - worst setup slack
     - +169.1 ps
     - +214.7 ps
   * - register files
     - none
     - 8 x 387 and 4 x 387

The worst path in both runs starts at the REQ FIFO read pointer and ends in
the grant table slots. The two DAT output registers are still flops. No layout
was run.

The RAM wrapper now keeps arrays of 4,096 bits or fewer in flops, so both DAT
buffers are flops again. With that wrapper, ``make synth-lse_cluster_port_small``
gave 83,699 cells, 19,352 flops, 12,775 um\ :sup:`2` and a worst setup slack of
+313.4 ps (+34 ps by the layout estimate). Without the half-delivered CompData
test of the CompAck rule (see Request table), the same run gave 83,140 cells
and +368.4 ps (+97 ps).

With the grant table of one counter per pair, the same run gave 82,489 cells,
19,215 flops, 12,602 um\ :sup:`2` and +343.4 ps (+86 ps by the layout
estimate). The worst path runs from the ``cl_cp_rst_n`` input into the request
table, and no path into the grant table is among the worst. The RTL just before
gave 83,805 cells, 19,352 flops and +266.2 ps (+12 ps), with its worst path from
the RSP buffer's read pointer into the request table.

Top-level read throughput
~~~~~~~~~~~~~~~~~~~~~~~~~

In the top-level ``throughput`` test (0.557 lines per cycle against 0.8) the
port is not the limit. Over the 4,000-cycle window the request tables held
12 to 18 entries on average, and the REQ FIFOs were 6.6 to 7.2 of 8 full
because the REQ path behind them was backed up by a home slice that kept
retrying. With 32 requests per cluster in flight the same traffic gives
0.904 lines per cycle, and the ports then hold about 30 entries each.
``latency`` is 24 cycles with either buffer type.

Verification
~~~~~~~~~~~~

The unit testbench (``dv/cp``) drives the port with a model cluster and a model
crosspoint with homes, both written in the testbench. Expected values come from
the testbench's own bookkeeping of what each side sent, and a reference address
map kept from what the test programmed. ``make test-cp`` runs it in the
simulator with seeds 1 and 2 on the small build's parameters, and with seed 1
on the large build's, where it runs startup, traffic, retry, dvm, read_receipt
and grant_pairs. ``make test-cp-all`` adds Verilator on the small build. The
bound checkers of the port and of the common library are active.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
   * - startup
     - no credit or ack before ``noc_ready``, credit counts, first transfer,
       two-cycle latency each way
   * - traffic
     - 600 random requests of 12 opcodes with credits withheld at random on
       both sides; TxnID renaming, targets, CompAck and write data routing
   * - address_map
     - reset values, overlapping regions, 4- and 8-target hashing, hashing off
   * - request_cap
     - exactly 64 requests leave, and one more after one completes
   * - snoop_full
     - exactly 32 snoops reach the cluster and 32 SNP credits are granted
   * - domain_exit
     - proxy answers out of the domain, SYSCOACK held with snoops in flight,
       snoops during the exit answered by the port
   * - domain_rule
     - each line-moving request sent out of the domain, and a CopyBack after
       an orderly exit, served and recorded uncontainable with its address and
       opcode, the snoop of the line answered by the port. Requests allowed
       out of the domain, and the same requests in it, record nothing
   * - link_cycle
     - up deactivation in mid-traffic, reactivation, down deactivation with
       one LCrdReturn per credit, fresh credits
   * - partner_reset
     - cluster reset with items owed: proxy snoop answer, CompAck, poisoned
       write data, absorbed late CompData, late grant returned, error record,
       clear refused during the purge and accepted after
   * - timeout
     - unused grant and a half-forwarded Fwd snoop: isolation time, SnpRespFwded
       with the isolated flag, poisoned missing beat
   * - retry
     - RetryAck frees the entry, grant counted and used by the resend, grant
       returned by the cluster
   * - forward
     - direct cache transfer from this cluster, with SnpRespFwded and with
       SnpRespDataFwded, and writes answered with WriteDataCancel
   * - snoop_data
     - SnpRespData answers, and one beat followed by a timeout
   * - timeout_bounds
     - a snoop and a CompAck each isolate exactly at the timeout
   * - link_faults
     - up link dropped in the domain, down ack dropped in run, a cluster that
       grants no credits; clear refused before a cluster reset
   * - parity
     - bad header forwarded and recorded uncontainable, bad data byte poisons
       its granule and is recorded deferred
   * - completion_forms
     - CompAck asked by the request rather than by a forwarded CompData, and
       CleanUnique completed by CompData
   * - dct_cut
     - a forwarded CompData cut after one beat or none. As requester, the port
       is not isolated while the rest is owed, delivers the poisoned rest and
       times the CompAck from the last beat. As owner, it answers SnpRespFwded
       or SnpResp_I with the isolated flag and sends the missing beat poisoned
   * - dvm
     - 70 DVMOps one after another, each freeing its entry on its Comp, four
       with ExpCompAck freed after the CompAck, then a ReadOnce
   * - read_receipt
     - ordered ReadNoSnp to the I/O home with the ReadReceipt after and before
       the CompData, and no receipt awaited from an unordered read or a slice
   * - grant_pairs
     - grants of every home and class pair held at once and all delivered,
       grants of other pairs returned and not delivered, each grant used by a
       resend or a PCrdReturn, and every held grant returned by the isolation
       proxy to its home and class

Results of the last run of ``make test-cp-all``: 524 passed and 0 failed in
each of the four runs on the small build, and 164 passed and 0 failed on the
large build. The coverage data of the two Verilator runs, read by the coverage
report with its exclusions, gives 757 of 788 lines and 281 of 305 branches of
``rtl/cp``. What is left is mostly ``default`` arms, the slice-count function
and the grant table's pair tables, which run only at elaboration, three
registers the tests never touch (hash base low, default target, link state)
and a DBIDResp without Comp. The design lints clean under Verilator ``-Wall`` and
slang, with each waiver commented in place, and synthesis lint found no latch,
loop or undriven net.

We also planted ten one-line faults by hand (table completion rules, credit
reservation, proxy choices, LCrdReturn sending, grant timing, the hash fold,
the clear condition, snoop forwarding and SNP credits). The testbench or the
bound checker caught each of them. The hash fold fault survived at first,
because the eight-target test hashed only three address bits, and that test
now hashes twelve.

Not done:

- no formal proof of the port's properties,
- branch coverage is below 90 % in the address map (40 of 49) and the
  registers (17 of 21).
