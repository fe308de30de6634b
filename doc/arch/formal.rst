Formal proofs
-------------

We prove the flow-control blocks of the common library and one crosspoint with
SymbiYosys, reading the RTL unchanged through the Yosys SystemVerilog
frontend. Each proof instances the unit in a harness module under
``formal/``, which drives every input freely, constrains the environment with
assumptions and states the properties as immediate assertions. The frontend
accepts only immediate assertions (or a clocked ``assert property`` of one
expression), so the harnesses keep their reference state in ordinary
registers. Every property is written a second time as a concurrent assertion
in a checker bound into the unit, and a short random simulation runs those
checkers (see Simulation of the properties).

The common blocks are proved unbounded with ``abc pdr`` and the crosspoint
with k-induction (``smtbmc``, 4 steps). The crosspoint invariants that make
induction succeed are asserted too, so they are proved along with the
properties and never assumed. One check is only bounded: the contents of DAT
flits, which we check for the first 6 cycles after reset, because the
induction step on the 387-bit DAT buffers did not finish in 20 minutes, and
a bounded check one cycle deeper had not finished after 7 minutes. Cycle 5 is the first in
which a DAT flit can leave (``xp_mid_dat_reach`` shows that one does), so
the bounded check sees only flits that cross without waiting.

.. list-table::
   :header-rows: 1

   * - target
     - runs
   * - ``make formal``
     - every ``.sby`` under ``formal/``, one line per proof (name, engine,
       depth or ``proved unbounded``, run time, verdict) and a closing
       ``N passed, M failed``
   * - ``make test-formal-sva``
     - the bound checkers in the simulator and in Verilator, and the slice
       checker in the top-level testbench

A counterexample, an induction step that fails, an error or a time-out (900 s
per proof, ``FORMAL_TIMEOUT``) counts as a failed proof. Results go to
``build/formal``. Failed proofs and what they showed are listed in
``formal/FINDINGS.rst``.

Common library
~~~~~~~~~~~~~~

Every common harness may assert reset in any cycle, and its reference state
resets with the unit.

.. list-table::
   :header-rows: 1

   * - proof
     - unit and size
     - engine
   * - ``fifo_depth1``, ``fifo_depth3``, ``fifo_depth4``
     - ``lse_fifo``, 8 bits wide, depth 1, 3 and 4
     - abc pdr
   * - ``credit_link_depth4``, ``credit_link_depth16``
     - ``lse_credit_counter`` and ``lse_credit_grant`` on one link, 4 and 16
       credits
     - abc pdr
   * - ``arb_rr4``, ``arb_rr5``
     - ``lse_arb_rr``, 4 and 5 requesters
     - abc pdr
   * - ``arb_age4``, ``arb_age6``
     - ``lse_arb_age``, 4 and 6 requesters, 3-bit age
     - abc pdr

FIFO. Writes, reads and data are free. The harness may mark any written word
as the first tracked word, and a later word as the second while the first is
still inside. It records each one's data and its distance from the head (the
count it found on entry, less a read in the same cycle), and lowers the
distance on every read. We prove:

- ``count`` equals a reference count of accepted writes less reads, and never
  exceeds the depth,
- ``wr_ready`` is low exactly when full and ``rd_valid`` high exactly when not
  empty,
- a tracked word is always inside (distance below ``count``) and, once every
  word ahead of it has left, is at the head with its data unchanged,
- the second tracked word stays behind the first and leaves only after it.

Since any word can be the tracked one, no word is lost, duplicated, altered
or reordered.

Credit link. The sender (``lse_credit_counter``) spends a credit only while
``crd_available`` is high, the flit crosses a link register, and the
receiver's buffer, modelled by its occupancy, frees a place at will while it
holds a flit. Freed places drive ``slot_freed`` of ``lse_credit_grant``, whose
``grant_enable`` is free. We prove:

- the sender's count equals a reference count of pulses less spends, and
  ``crd_available`` is the count being non-zero,
- the sender never holds more than the depth, the receiver never owes more
  than the depth, and the buffer never overflows,
- every credit is in exactly one place (owed, on its way as a pulse, held, on
  the link as a flit, or a buffer place), so their sum is the depth,
- a pulse follows only a cycle with ``grant_enable`` high, and a receiver
  that is enabled and owes a credit sends one in the next cycle.

Arbiters. Requests, ages and ``advance`` are free. One requester, chosen
freely and fixed for the run, is watched. We prove:

- the grant is one-hot or zero, goes only to a requester, and is non-zero
  whenever a request is,
- ``lse_arb_age`` grants a requester that no other requester is older than,
- while the watched requester stays eligible (requesting, and for
  ``lse_arb_age`` with no older requester), at most ``Requesters - 1``
  advances serve another requester before it is served.

When the caller advances on every grant, as the crosspoint does, the last
property means a steady eligible requester is granted within ``Requesters``
cycles.

Crosspoint
~~~~~~~~~~

The harness ``lse_xp_formal`` instances the whole ``lse_xp`` and drives one
channel. The other three channels, the ring and the configuration ports are
tied idle, and the logic nothing observes is removed before the proof. We use
two configurations:

.. list-table::
   :header-rows: 1

   * - name
     - XP
     - inputs *P*
     - devices present
   * - ``mid``
     - (1, 1) of the 4x4 mesh
     - 6
     - ports 0 and 1
   * - ``corner``
     - (0, 0) of the 2x2 mesh
     - 8
     - ports 0, 1 and 2 (port 3 absent)

Both ``corner`` and ``mid`` are proved on RSP, the narrowest channel. DAT is
proved on ``mid`` because it alone carries the data parity logic, and REQ and
SNP are proved there for tracking, with their own flit widths and mark bits.

The environment follows the link rules:

- every neighbour sends only while it holds a credit, and starts with none
  after reset,
- every downstream receiver (4 places on a mesh output, 16 on a device
  output) owes its depth after reset and grants one credit per place it has
  freed, whenever it likes,
- reset may be asserted in any cycle, and every model resets with the XP.

Flits are free in every bit, bad parity and unroutable targets included. The
two low bits of ``txn_id`` serve as marks, since the crosspoint never looks
at them. Every flit is sent unmarked except two: one first-marked flit at any
input, and one second-marked flit later at the same input. The harness
records each marked flit as it must leave (for DAT, with every granule that
holds a bad data byte poisoned, data parity regenerated and header parity as
good or as bad as it came) and its XY route from its own routing model.

.. list-table::
   :header-rows: 1

   * - group
     - property
   * - credits
     - a neighbour's credits plus the flits in its input buffer never exceed
       the depth of 4, so the buffer never overflows
   * - credits
     - every output sends only with a credit, counted from the pulses and
       flits on its wires, so no receiver overflows
   * - credits
     - on each input, owed credits, a pulse in flight, the neighbour's credits
       and buffered flits add up to 4, and on each output the receiver's owed
       credits, the XP's count, a flit in flight and the receiver's occupancy
       add up to its depth
   * - tracking
     - a marked flit leaves at most once, only after it entered, and only at
       the output named by XY routing; an unroutable one never leaves
   * - tracking
     - the second marked flit leaves only after the first (when the first is
       routable)
   * - contents
     - a marked flit leaves unchanged except for its age field (DAT: changed
       exactly as described above), and its age never falls (unbounded on
       RSP, bounded on DAT)
   * - progress
     - a routable marked flit leaves within *N* cycles of entering, when every
       receiver frees and grants at once
   * - reach
     - (cover) a marked flit leaves, the second leaves after the first, and a
       marked flit leaves with a raised age, within 12 cycles (RSP), and a
       marked DAT flit leaves within 6 cycles

The tracking, contents and progress proofs also assert the invariants that
make induction work: buffer pointers agree with the count, a marked buffer
entry sits at the recorded input with the recorded route, drop bit and
contents, the head registers of each input hold the drop bit and route of
the buffer head and an age no lower than its own, the second marked entry
sits behind the first, and a marked flit
exists in exactly one place (buffer entry or valid output register) while it
is inside. These read the buffers inside ``lse_xp`` by hierarchical name.

Progress bound. Receivers that free and grant at once keep at least one
credit at every output from the second cycle after reset on, so every
requesting head either wins or loses in each cycle. A head loses at most
once for each step its age still lacks to the top age 7, and then at most
once for each other input ahead of it in the round-robin order, so it leaves
its buffer within 7 + *P* cycles. A marked flit has at most three flits ahead
of it in its buffer, because the buffer holds four. With two cycles of credit
ramp after reset and one to reach the output register:

*N* = 4 (7 + *P*) + 3, which is 55 for ``mid`` and 63 for ``corner``.

The proof carries this argument as an invariant: the cycles waited so far
plus an upper bound on the cycles left, computed from the marked flit's
place, the head's raised age and the round-robin pointer of the head's
output, stay below *N*. We have not searched for the worst case, so *N* may
be higher than needed.

Run times
~~~~~~~~~

Measured with ``make -j4 formal`` on a shared 8-core host that was running
other jobs, so the times are upper bounds. The times of all proofs add up to
about 10 minutes, and the longest proof took 3 minutes.

The times below are those of the full forms. CI now runs the two RSP contents
proofs bounded to depth 6 and the DAT contents check to depth 4 (``make
formal``), and ``make formal-xp-full`` runs the forms in the table from
``formal/xp/full``. The three bounded runs took 95 s of CPU time together on
the shared host.

.. list-table::
   :header-rows: 1

   * - proof
     - engine
     - result
     - time (s)
   * - ``fifo_depth1``
     - abc pdr
     - proved unbounded
     - 0
   * - ``fifo_depth3``
     - abc pdr
     - proved unbounded
     - 2
   * - ``fifo_depth4``
     - abc pdr
     - proved unbounded
     - 4
   * - ``credit_link_depth4``
     - abc pdr
     - proved unbounded
     - 0
   * - ``credit_link_depth16``
     - abc pdr
     - proved unbounded
     - 5
   * - ``arb_rr4``
     - abc pdr
     - proved unbounded
     - 0
   * - ``arb_rr5``
     - abc pdr
     - proved unbounded
     - 0
   * - ``arb_age4``
     - abc pdr
     - proved unbounded
     - 1
   * - ``arb_age6``
     - abc pdr
     - proved unbounded
     - 1
   * - ``xp_mid_rsp_credits``
     - smtbmc yices
     - proved unbounded
     - 9
   * - ``xp_mid_rsp_tracking``
     - smtbmc yices
     - proved unbounded
     - 13
   * - ``xp_mid_rsp_contents``
     - smtbmc yices
     - proved unbounded
     - 79
   * - ``xp_mid_rsp_progress``
     - smtbmc yices
     - proved unbounded
     - 26
   * - ``xp_mid_rsp_reach``
     - smtbmc yices
     - all covers reached within 12 cycles
     - 10
   * - ``xp_mid_req_tracking``
     - smtbmc yices
     - proved unbounded
     - 19
   * - ``xp_mid_snp_tracking``
     - smtbmc yices
     - proved unbounded
     - 14
   * - ``xp_mid_dat_tracking``
     - smtbmc yices
     - proved unbounded
     - 33
   * - ``xp_mid_dat_contents``
     - smtbmc yices
     - bounded to depth 6
     - 91
   * - ``xp_mid_dat_reach``
     - smtbmc yices
     - cover reached within 6 cycles
     - 16
   * - ``xp_corner_rsp_credits``
     - smtbmc yices
     - proved unbounded
     - 8
   * - ``xp_corner_rsp_tracking``
     - smtbmc yices
     - proved unbounded
     - 21
   * - ``xp_corner_rsp_contents``
     - smtbmc yices
     - proved unbounded
     - 180
   * - ``xp_corner_rsp_progress``
     - smtbmc yices
     - proved unbounded
     - 45

Simulation of the properties
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``formal/sva`` holds one bound checker per proved unit (``lse_fifo_sva``,
``lse_credit_counter_sva``, ``lse_credit_grant_sva``, ``lse_arb_sva`` for both
arbiters, and ``lse_xp_sva`` bound into every ``lse_xp_channel``), and one
for the home slice (see Home slice below). Each states
the properties above as concurrent assertions, and the environment rules as
``assume property``, which the simulator checks like assertions. The
differences from the proofs:

- the FIFO checker marks words at random and marks again once both tracked
  words have left, so one run tracks many words,
- the crosspoint checker takes its marks from the traffic, which marks
  routable flits only and marks again after both marked flits have left,
- the progress property counts only cycles in which every output holds a
  credit, because the testbench's receivers are live only in some phases,
- the credit conservation of a whole link is asserted in the testbench, since
  no single unit sees both ends.

``tb_formal_sva`` runs the ``mid`` and ``corner`` crosspoints with random legal
traffic on all four channels (random targets, ages and parity faults, senders
that obey credits, receivers of 4 and 16 places), a credit link whose
receiver holds credits back, and a 5-requester round-robin arbiter whose
caller holds grants. Every common checker is bound into every FIFO, credit
block and arbiter inside the crosspoints too. Rates and live receivers change
every 2,000 cycles, and reset is asserted once under traffic. It passes when
no assertion fails and at least 400 tracked flits and words have left.

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - simulator, seed 1
     - 98,139 passed, 0 failed
   * - Verilator, seed 1
     - 89,144 passed, 0 failed

The counts are tracked flits and words seen leaving. The Verilator build of
this testbench takes several minutes.

Home slice
~~~~~~~~~~

The slice properties are checked in simulation only (see System proofs for
the proof attempts). ``lse_hn_slice_sva`` is bound into every ``lse_hn_slice``
through ``formal/sva/hn_sva.f`` and watches the slice's own ports. From what
crosses them it keeps a reference state:

- per line and cluster, the state the home has granted (invalid, shared or
  unique), set by each CompData and Comp the slice sends and by each snoop
  answer, where a forwarding answer also sets the state its requester
  received. Evict, WriteBackFull, WriteBackPtl and WriteEvictFull clear the
  requester's state as they arrive, and a cluster holds nothing while its
  ``cp_hn_isolate`` is high,
- per requester and TxnID, whether the request is in flight, retried or
  completed, and which CompData beats it has received,
- per requester and class, the RetryAcks not yet followed by a PCrdGrant.

.. list-table::
   :header-rows: 1

   * - assertion
     - property
   * - ``a_unique_alone``
     - a cluster that holds a line unique is its only holder
   * - ``a_filter_covers``
     - the presence vector that a pass reads for its line includes every
       cluster that holds the line
   * - ``a_completion_once``
     - a request gets exactly one completion (CompData, Comp, CompDBIDResp,
       or a forwarded CompData reported by SnpRespFwded or
       SnpRespDataFwded), and a RetryAck only while it has none
   * - ``a_completion_bound``
     - a request completes within 20,000 cycles of reaching the slice
   * - ``a_grant_bound``
     - a requester owed a PCrdGrant gets one within 20,000 cycles of its
       first RetryAck or its previous grant, and no grant goes to a requester
       that is not owed one

The filter check takes the decoded ways of each lookup four cycles after its
issue, by hierarchical name, and skips a row with a LOST way or an ECC
failure, whose presence is rebuilt by broadcast. Atomic, stash and DVM
requests are not tracked. The two bounds are parameters of the checker
(``CompletionBound`` and ``GrantBound``) and catch a hang, but they are not
a latency figure.

``make test-formal-sva`` runs the small build's top-level testbench with the
checker bound, in the simulator, on the tests ``random``, ``retry``,
``sharing``, ``evict_wb``, ``snoop_wb_race`` and ``backinv_race``. A run
passes when the test passes, no assertion fails and a checker has seen at
least one completion. The counts below are summed over both slices, seed 1.

.. list-table::
   :header-rows: 1

   * - test
     - completions
     - filter lookups
     - grants
   * - ``random``
     - 2,400
     - 4,323
     - 0
   * - ``retry``
     - 3,200
     - 1,559
     - 2,099
   * - ``sharing``
     - 312
     - 432
     - 0
   * - ``evict_wb``
     - 204
     - 216
     - 0
   * - ``snoop_wb_race``
     - 128
     - 169
     - 0
   * - ``backinv_race``
     - 80
     - 48
     - 0

Three faults planted one at a time in a copy of the RTL were each caught in
the ``random`` test: a ReadShared that leaves its requester out of the new
presence vector fails ``a_filter_covers``, and a ReadUnique served from the
home with no snoop while other clusters share the line, or a ReadShared
answered UC while they do, fails ``a_unique_alone``. The ``sharing`` test
alone does not catch the last one.

Home protocol flows in Murphi
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Far atomics, exclusives, stash requests and the filter vector rebuild are
checked in the message model of the home protocol (see Home protocol models),
as five more scenarios of the same file. ``make model`` runs them after the
collide and isolate scenarios, each within the same five-minute limit. They
keep the message model's rules: every message has its own slot, messages
arrive in any order, and a message that a state does not expect is an
error. Line values are a write counter, so every store, atomic or
write-unique writes the next value, and a bounded number of writes per line
keeps the state space finite.

Besides the message model's properties (one unique holder, one dirty owner,
filter presence covering every holder, every copy holding the last value,
every request completing), every scenario checks:

- no dirty data is lost: a line that no cluster holds dirty and no message
  carries dirty is up to date in the system cache or memory, unless an
  isolation lost it,
- an atomic or a partial write works on the latest value of the line,
- no copy of a line survives an atomic or a write-unique.

The collide and isolate scenarios check the first as well, and pass.

.. list-table::
   :header-rows: 1
   :widths: 12 48 40

   * - scenario
     - holds
     - checks
   * - atomic
     - Three clusters on one line. ReadShared, ReadUnique, WriteBackFull,
       Evict and stores, with AtomicStore, AtomicLoad and AtomicCompare
       (compare value 0) from a cluster in any state. Two writes per line.
     - SnpUnique to every holder, the requester included. The operation
       runs once the operand and every answer are in, and its result is
       stored dirty at the home. AtomicLoad and AtomicCompare return the
       old value in CompData I without CompAck, and the CompDBIDResp of
       AtomicStore leaves after the last answer.
   * - excl
     - Two clusters with two LPIDs each on one line. Exclusive ReadShared,
       the exclusive store (local while the cluster kept UC or UD,
       CleanUnique with ``excl`` from SC or SD, a local failure from I),
       ReadShared, stores, Evict, AtomicStore and AtomicLoad.
     - The monitor as specified. No exclusive store succeeds after a write
       by another cluster or LPID since its exclusive read, so at most one
       of racing pairs passes in a round. A failed CleanUnique gets Comp I
       with no EXOK and no snoop.
   * - stash
     - Three clusters on one line. StashOnceUnique, WriteUniqueFullStash and
       WriteUniquePtlStash with any target, the requester included.
       ReadShared and ReadUnique (the target's pull), stores, Evict,
       WriteBackFull and WriteEvictFull.
     - Every request completes. The stash snoop replaces the target's plain
       snoop, goes to a target that holds nothing, and is dropped when the
       target is the requester. SnpMakeInvalidStash drops dirty data, which
       the full write replaces, and SnpUniqueStash returns it for the merge.
       A target with a write-back outstanding answers SnpStashUnique with I
       and its dirty data, which the home keeps.
   * - stash_isolate
     - As stash without WriteUniqueFullStash, and any one cluster may be
       isolated at any point.
     - A target isolated before the decision is dropped, and one isolated
       later is answered by its port. An isolated owner poisons the line as
       in the isolate scenario.
   * - rebuild
     - Three clusters on one line. ReadShared, CleanUnique, WriteBackFull,
       Evict and stores. Once, at any point, the vector word of the line's
       way is lost and the way becomes rebuild pending.
     - The maintenance entry queues behind every request on the line and
       sends SnpCleanInvalid to every cluster. A request that reaches the
       pending way first snoops every other cluster and is served as for a
       line no cluster holds. A CopyBack is accepted. No pass updates a
       pending vector. After the rebuild no cluster holds a copy the filter
       does not show.

Results of ``make model`` with ``MODEL_THREADS=2`` and
``MODEL_TIME_LIMIT=600`` on the shared 8-core machine (the default takes
every hardware thread and 300 s):

.. list-table::
   :header-rows: 1

   * - run
     - states
     - rules fired
     - time
     - result
   * - ``home_msg_atomic``
     - 473,563
     - 1,576,103
     - 87 s
     - no error
   * - ``home_msg_excl``
     - 311,242
     - 726,956
     - 33 s
     - no error
   * - ``home_msg_stash``
     - 895,529
     - 2,836,198
     - 109 s
     - no error
   * - ``home_msg_stash_isolate``
     - 960,006
     - 3,574,788
     - 183 s
     - no error
   * - ``home_msg_rebuild``
     - 324,342
     - 1,277,790
     - 84 s
     - no error
   * - ``home_pipe`` (with atomics)
     - 433,094
     - 1,102,488
     - 15 s
     - no error

The same run passed collide and isolate (458,060 and 1,337,659 states).
Isolate took 419 s on two threads, which is over the default limit of
300 s, so it was split (see Home protocol models). After that change the
rebuild run above was repeated with the default limit, where a flag for dirty
answers to a request's own rebuild broadcast added states, and the atomic
run again gave 473,563 states in 103 s. The stash run above is the one with
WriteBackFull and WriteEvictFull in the scenario, with the default limit. The times under Home protocol models
were taken with every hardware thread, which is the default.

We had to decide the following where the specification was silent:

- An atomic may come from a cluster in any state. Its requester is snooped
  like any holder, and dirty data it returns is the old value.
- A write by the same cluster and LPID, such as its own atomic, does not
  fail its exclusive pair, because the monitor keeps entry (C, L). A store
  by another LPID of the same cluster ends the pair inside the cluster.
- A cluster that still holds the line in UC or UD since its exclusive read
  stores without a request. One that lost the line in between, or holds it
  in I, fails the store itself.
- The stash target answers SnpStashUnique with its state unchanged, unless
  it has a write-back outstanding. Its pull is an ordinary ReadShared or
  ReadUnique, sent whenever it likes.
- While a way is rebuild pending, every cluster counts as present for a
  CopyBack, and the answers and completions of entries that were already
  past their decision write nothing to the vector.

Each fix below has a constant. Set to false, it gives the counterexample,
and set back to true the run above passes.

.. list-table::
   :header-rows: 1

   * - constant set to false
     - scenario
     - counterexample
   * - ``FIX_REBUILD_SNOOPS_REQUESTER``
     - rebuild
     - A holds X in SD after a store and a forward to B, and sends
       CleanUnique X. The vector word is lost and A's pass reaches the
       pending way first. Only B and C are snooped, and A gets CompData UC
       with the stale home copy (stale data, 21,089 states, or CompData
       for a CleanUnique whose copy is held when A is in SC, 11,286 states).
       A CleanUnique on a pending way must snoop its requester too.
   * - ``FIX_STASH_WRITEBACK_ANSWER``
     - stash
     - A reads X in UC, stores and sends WriteBackFull X. C's
       StashOnceUnique X naming A is decided first, and A answers its
       SnpStashUnique with SnpRespData_I_PD. A StashOnce completion that
       leaves the filter alone and only drops the cache copy loses the data
       (no dirty data lost fails, 22,269 states). The home must keep the
       data and remove the holder, and A's CopyBack then carries I.

The models also caught each of these faults, planted one at a time in a copy
of the model:

.. list-table::
   :header-rows: 1

   * - planted fault
     - scenario
     - caught by (states)
   * - the atomic does not snoop its requester
     - atomic
     - a copy survives the atomic (139)
   * - the atomic runs before every answer is in
     - atomic
     - every copy holds the last value (772)
   * - an exclusive pass clears no other entry
     - excl
     - store after an intervening write (60,827)
   * - an atomic clears no monitor entry
     - excl
     - store after an intervening write (17,182)
   * - the target gets its stash snoop and its plain snoop
     - stash
     - second snoop to one holder (1,234)
   * - SnpUniqueStash leaves the target's copy
     - stash
     - a copy survives the write-unique (5,752)
   * - the rebuild drops dirty data
     - rebuild
     - no dirty data lost (569)
   * - a pending way counts no cluster as present
     - rebuild
     - filter presence covers every holder (15)
   * - a CopyBack to a pending way is discarded
     - rebuild
     - no dirty data lost (2,044)

A first version of the rebuild let a request that found its own line pending
wait in the CAM for the maintenance entry, which waited for the line to be
free. The model found that deadlock in 1,829 states. The Filter rebuild rules
of the Home slice specification avoid it by letting that request rebuild the
way itself, and the model follows them.

Two specification gaps came up that the model does not decide:

- An exclusive ReadShared to a line with an owner is forwarded, and the
  owner's CompData cannot carry EXOK, because the SNP flit has no field for
  it. Either exclusive reads are not forwarded or a forwarded CompData of an
  exclusive read carries OK. The model sets the monitor either way.
- A CleanUnique whose requester lost its copy must not be forwarded, as the
  Home slice specification says. The message model forwarded it before and
  now follows the specification.

Test cases from these scenarios, expected for the fixed design:

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
     - expected outcome
   * - atomic on a dirty line
     - A holds X in UD after a store. B sends AtomicLoad ADD X.
     - A gets SnpUnique and returns its data. B's CompData I carries A's
       value, X holds the sum dirty at the home, and no cluster holds X.
   * - atomic from a holder
     - A holds X in UD and sends AtomicStore X.
     - A is snooped with SnpUnique, its data is the old value, and the
       CompDBIDResp leaves after A's answer.
   * - racing exclusive pairs
     - A and B read X exclusively (SC), then both send exclusive
       CleanUnique X.
     - The first served passes with EXOK. The other gets Comp I with OK
       and keeps its state.
   * - exclusive after an atomic
     - A reads X exclusively, C sends AtomicStore X, A sends exclusive
       CleanUnique X.
     - A fails.
   * - stash to a holder
     - B holds X in UD. A sends WriteUniquePtlStash X with target B.
     - B gets SnpUniqueStash only and returns its data, which is merged.
       A's CompDBIDResp follows B's answer.
   * - stash to an isolated target
     - B is isolated. A sends StashOnceUnique X with target B.
     - No snoop, and A gets Comp I at once.
   * - stash against a write-back
     - B holds X in UD and sends WriteBackFull X just after A's
       StashOnceUnique or StashOnceShared X naming B.
     - B answers the stash snoop SnpRespData_I_PD and its CopyBack carries
       I. A later read of X gets B's data.
   * - CleanUnique on a pending way
     - A holds X in SD, B in SC. X's vector word is lost and A's CleanUnique
       X reaches it before the maintenance entry.
     - A gets SnpCleanInvalid and returns its data, then gets CompData UC
       with A's value.
   * - CopyBack on a pending way
     - A holds X in UD and sends WriteBackFull X. X's vector word is lost
       before the CopyBackWrData arrives.
     - The data is written to the system cache, and a later read returns it.

The scenarios leave out StashOnceShared and WriteUniqueFull without a stash
target (their flows differ only in the snoop sent), AtomicSwap, compare
values other than 0, refused atomics, the operand buffer running full, QoS
classes. Atomics, stash requests and isolation on a rebuild-pending way are
checked in three further scenarios (see Lost vector words with atomics,
stash and isolation under Home protocol models).

The pipeline model (see Pipeline model) also takes atomic requests. The
request pass snoops the line's holder and frees the line's filter way without
taking one, and the base line reaches the entry's slot as snoop data, a fill,
a copy of a cache hit or a copy from the victim buffer. The operand arrives
at any time, and once both are in, the ALU pass reads the slot. The model
counts cycles from that read as the slice does. The ALU writes its result
into the slot at the end of the fifth cycle (L+8), and the install pass that
the ALU pass's decision asks for reads the slot in the seventh (L+10, after
the pass request at L+6 and the issue at L+7). The model checks that no pass
of the line enters while the ALU holds its result, that the ALU works on the
latest value, and that the installed line and every later read carry the
result. It passes with 433,094 states. A replay one cycle earlier still
passes, and one two cycles earlier (``REPLAY_DELAY`` 2 instead of 4) reads
the slot in the cycle the ALU writes it, which the model reports in 5,439
states. The model takes these latencies from the slice and does not hold the
tracker's one pass request per entry or the hit queue room that replays the
ALU pass.

System proofs
~~~~~~~~~~~~~

The system proofs put the home protocol under SymbiYosys on the real RTL. The
harness ``lse_sys_formal`` joins two abstract clusters, one home slice and an
abstract memory port through the 2x2 mesh of real crosspoints
(``lse_sys_mesh_net``), or through a direct network of one register per sender
and channel (``lse_sys_direct_net``, parameter ``Mesh`` 0), which checks the
slice at its own ports. A second harness, ``lse_mesh_formal``, proves the mesh
alone. Everything lives in ``formal/system``.

.. list-table::
   :header-rows: 1

   * - node
     - place on the mesh
     - node ID
   * - cluster 0
     - XP (0, 0), port 0
     - 0x00
   * - home slice
     - XP (0, 0), port 1
     - 0x02
   * - cluster 1
     - XP (1, 0), port 0
     - 0x20
   * - memory port
     - XP (1, 0), port 1
     - 0x22

The slice is ``lse_hn_slice`` at the smallest sizes that keep every flow of
the two lines reachable. The two lines, 0x1000 and 0x1100, fall in set 0 of
both arrays, and with one way in each array they take the way from each
other, so back-invalidations and dirty cache victims happen. The sizes are
the harness defaults, which the proofs and ``make sim-system`` use alike:

.. list-table::
   :header-rows: 1

   * - parameter
     - value
     - reason
   * - ``Clusters``, ``Slices``, ``MemPorts``
     - 2, 1, 1
     - two cluster ports and one slice, as required
   * - ``TrackerEntries``
     - 4
     - the required tracker size
   * - ``ScSets``, ``SfSets``
     - 4, 4
     - the smallest the slice takes
   * - ``ScWays``, ``SfWays``
     - 1, 1
     - fewer ways than lines, so the lines evict each other
   * - ``VbEntries``
     - 2
     - a back-invalidated dirty line and a cache victim held at once
   * - ``AtomOperands``
     - 1
     - the clusters send no atomics
   * - ``Requesters``
     - 3
     - grant queues of 4, see Grant queue full at a re-push in the formal
       findings
   * - ``MemoryBound``
     - 4
     - the abstract memory answers within 4 cycles
   * - ``CompletionBound``, ``GrantBound``
     - 128, 128
     - bounds of properties (c) and (d)

Abstractions and assumptions:

- The RAM wrappers are replaced in the file list by proof models
  (``lse_ram_sp_formal.sv``, ``lse_ram_1r1w_formal.sv``): flop arrays that start
  at zero, which is invalid for every tag and filter word. The system cache
  data array (words of 584 bits) is not kept and reads as zero, a valid code
  word of zero data. The slot data RAMs keep poison and the flag bit and read
  zero data.
- Clusters and the memory port send zero data, so every line holds zero. No
  property reads data.
- Configuration is held at its reset values (the configuration request input
  is tied to zero), so no error is injected, no limit is changed and the
  scrubber is off. No cluster is isolated and ``noc_ready`` is high.
- Reset is asserted in the first cycle only.

Abstract cluster (``lse_sys_cluster``). Each cluster holds two lines in I, UC,
UD, SC or SD and keeps the rules of the Home protocol rules for requesters.
Free inputs choose when to send, which line and which request, and when a
store makes UC dirty. A request is sent only when it is legal for the line's
state and nothing is outstanding on the line:

.. list-table::
   :header-rows: 1

   * - request
     - from
   * - ReadShared
     - I
   * - ReadUnique
     - I, SC
   * - CleanUnique
     - SC, SD
   * - WriteBackFull
     - UD, SD
   * - WriteEvictFull
     - UC
   * - Evict
     - UC, SC

The cluster takes one snoop at a time (one SNP credit) and answers from its
state on arrival. A line with a writeback outstanding goes to I, returns dirty
data with SnpRespData I_PD and never forwards. SnpSharedFwd and SnpUniqueFwd
forward CompData to the requester (SC, or UC and UD_PD) and then send
SnpRespFwded. Other invalidating snoops return dirty data or SnpResp I, and
sharing snoops leave SC or SD. A RetryAck parks the request until a
PCrdGrant is held, and the request then goes again with ``allow_retry``
clear. CompAck goes to ``home_nid`` with the DBID of the completion. The
cluster flags a protocol error for any message the rules do not allow in its
state: a completion with nothing outstanding, a second completion, a Comp for
a CleanUnique whose line was invalidated, a third CompData beat, a RetryAck
after the answer, or a second snoop.

Abstract memory port (``lse_sys_memory``). Two request slots, granted as REQ
credits. A ReadNoSnp is answered with two CompData beats, a WriteNoSnp with
CompDBIDResp, then the port takes the two data beats with that DBID. An
answer may go from the cycle after the request arrived and must go once the
slot has waited 4 cycles (``MemoryBound``), as soon as a send credit is held
and no lower slot is sending.

Properties. They are immediate assertions in the harness:

.. list-table::
   :header-rows: 1

   * - assertion
     - property
   * - ``a_unique_alone``
     - (a) a cluster that holds a line in UC or UD is its only holder
   * - ``a_filter_covers``
     - (b) the presence vector read by a pass for one of the two lines
       includes every cluster that holds it, taken four cycles after the
       pass issues as in the slice's simulation checker
   * - ``a_answer_once``
     - (c) no cluster, memory or direct network protocol error, so every
       request gets exactly one answer (completion or RetryAck)
   * - ``a_answer_bound``
     - (c) a request is answered within 128 cycles of being sent
   * - ``a_grant_bound``
     - (d) a retried request gets its PCrdGrant within 128 cycles of the
       RetryAck
   * - ``a_grant_owed``
     - (d) no PCrdGrant reaches a cluster that has no RetryAck left
       unanswered by a grant

The two bounds are ours, not the specification's. In the runs of ``make
sim-system`` the longest waits were 101 and 71 cycles. A resent request is
timed from its resend.

Covers. ``c_request_completes``, ``c_line_moves`` (a cluster that held the
line is in I and the other holds it unique), ``c_writeback_meets_snoop`` (a
snoop reaches a cluster whose writeback of the line is outstanding),
``c_retry_granted``, ``c_resent_completes`` (a resent request completes),
``c_back_invalidation`` (a SnpCleanInvalid reaches a cluster that holds the
line, which only a back-invalidation sends here) and ``c_victim_written`` (a
WriteNoSnp reaches memory, which only a dirty victim sends here). ABC has no
cover mode, so with ``CoverRun`` set the harness states each cover as an
assertion of its negation (``n_request_completes`` and so on), and a
counterexample at step N shows the cover reached at depth N.

Mesh (``lse_mesh_formal``). The 2x2 mesh of the small build with the
small build's device ports present. One channel is driven (RSP), the others
are idle. Every present device sends only with a credit, starts with none and
receives into 4 places, freeing and granting at will (at once for the delivery
check). As in the crosspoint proofs, bits 0 and 1 of ``txn_id`` mark one
flit and then a second one from the same device to the same target. Marked
flits are free in every bit. Unmarked flits carry only a target and an age
and zero in every other field, which keeps every route and every conflict.
The harness checks that a marked flit leaves only after it entered, at most once, only at the device port its ``tgt_id`` names (never
for an absent or outside target), unchanged but for its age, and that the
second leaves only after the first. ``a_first_delivered`` checks that a
deliverable first flit leaves within 16 cycles when every receiver is live.
Covers show a marked flit leaving, crossing from XP (0, 0) to XP (1, 1), the
second following the first, and a flit leaving with a raised age.

Random runs. ``make sim-system`` runs the harness in the simulator for
20,000 cycles with free choices from seed 1, with the direct network and with
the mesh, with the proofs' own assertions. It fails unless every cover is
seen. It fails at present, on the hang with one filter way in the formal
findings.

Reduction. ``model.sh`` reads the harness once per network, flattens it,
gives every register without a reset the value zero and writes the model
that every proof of ``proofs.tsv`` reads. The clusters and the memory send
zero data, so with the zero start the data registers, the data and payload
bits of the flit buffers and the address bits the two lines share never
change. Each engine line starts by removing them by sequential reduction in
ABC: ``scleanup`` removes registers that are constant or equal to another
by structure, ``scorr`` removes those that induction shows constant or equal,
and ``dc2`` with ``scorr -F 2`` repeats it on the smaller logic. ``run.sh``
keeps the latch count after each step. ``opt_dff -sat`` in the reader was
tried first and had not finished after 20 minutes on the 16-way slice, so
the reduction is left to ABC.

.. list-table::
   :header-rows: 1

   * - model
     - register bits after flattening
     - latches of the AIG
     - after ``scleanup``
     - after ``scorr``
     - after ``dc2`` and ``scorr -F 2``
   * - slice ports, properties
     - 27,358
     - 12,640
     - 5,121
     - 1,813
     - 1,796
   * - slice ports, covers
     - 27,358
     - 12,482
     - 4,968
     - 1,743
     - 1,725
   * - mesh, properties
     - 67,935
     - 32,671
     - 9,048
     - 3,890
     - 3,890
   * - slice ports, (a) to (d) without the bounds, and covers
     - 27,358
     - 11,767
     - 4,549
     - 1,752
     - 1,737
   * - slice ports, ``a_unique_alone``
     - 27,358
     - 11,661
     - 4,448
     - 1,734
     - 1,719
   * - slice ports, ``a_filter_covers``
     - 27,358
     - 11,750
     - 4,532
     - 1,735
     - 1,720

The register bits are counted by ``model.sh`` (``regs_read.txt``) and the
latches by the engine's own ``print_stats``. The first AIG is already smaller
than the flattened model, because the reader drops registers that drive
nothing the kept assertions read.

The first three rows come from the runs of ``proofs.tsv``, which write and
reduce the model again inside every run. The runs of ``deep.tsv`` do it once
per row: ``reduce.sh`` writes the AIG of the row's checks and reduces it with
the same ABC steps (2 to 4 minutes in all), and ``deep.sh`` then runs one
engine on the reduced AIG. The last three rows are theirs. The copies of the
deliberate test bugs are reduced the same way, to between 1,712 and 1,722
latches.

Method. Every proof is an ABC engine on the reduced model, under SymbiYosys
for the rows of ``proofs.tsv`` and directly on the reduced AIG for the rows
of ``deep.tsv``:

- ``bmc3`` for the bounded runs of the properties and of the covers (with
  ``-a``, so that every output is searched for in one run). The deep runs use
  CaDiCaL (``bmc3 -c``). We chose it by hand on the reduced AIG of
  ``sys_slice_deep``, outside any make target: 150 s of search finished
  steps 0 to 32 with the default solver, 0 to 35 with Glucose (``-g``) and
  0 to 45 with CaDiCaL.
- ``pdr`` for the unbounded attempts, on every property at once with
  ``--keep-going`` in the first round and on (a) and (b) one at a time in
  the second, and for the covers, where PDR finds a counterexample at any
  depth.

We did not write helper invariants, so (a) and (b) have no k-induction
proof. An invariant strong enough for induction has to tie each cluster's
line state to the filter word of the line, to every tracker entry working on
the line (its decision, the snoops it has sent and the answers it has had),
to the back-invalidation of a filter victim and to the flits in the direct
network, and each such invariant needs its own proof. That did not fit in
either round, so the unbounded attempts stayed with PDR, which finds its own
invariants. Plain k-induction on the reduced model, with the registers that
``scorr`` proved equal already merged, does not hold for (a): the induction
step of depth 8 fails (``sys_slice_unique_ind``, commit 3d313a6, 0.1 s), and
one of depth 30, tried by hand, was undecided after 300 s.

Results, second round. Slice ports (``Mesh`` 0), tree at commit 858254d.
Each row of ``deep.tsv`` was run with the commands that ``make
formal-system-deep`` gives it (``reduce.sh``, then ``deep.sh`` with the
row's engine and limit), one row at a time, on the shared 8-core host with a
load average between 19 and 63, so the times are upper bounds. The times are
those of the engine alone.

.. list-table::
   :header-rows: 1
   :widths: 16 14 22 18 12 18

   * - property
     - engine
     - depth
     - covers
     - run time
     - make target
   * - (a) to (d) without the bounds, and the seven covers
     - bmc3 ``-a -c``
     - no failure through step 58, step 59 unfinished
     - 4 of 7, at steps 39, 48, 56 and 58 (see below)
     - 1,526 s, stopped
     - ``sys_slice_deep``
   * - (a) ``a_unique_alone``
     - bmc3 ``-c``
     - no failure through step 62
     - none kept
     - 900 s, time-out
     - ``sys_slice_unique_deep``
   * - (b) ``a_filter_covers``
     - bmc3 ``-c``
     - no failure through step 60
     - none kept
     - 900 s, time-out
     - ``sys_slice_filter_deep``
   * - (a) ``a_unique_alone``
     - PDR
     - undecided at frame 9
     - none kept
     - 600 s, time-out
     - ``sys_slice_unique_pdr_reduced``
   * - (b) ``a_filter_covers``
     - PDR
     - undecided at frame 8
     - none kept
     - 600 s, time-out
     - ``sys_slice_filter_pdr_reduced``
   * - (a) ``a_unique_alone``
     - ``ind -u``
     - induction step of depth 8 fails
     - none kept
     - 0.1 s
     - ``sys_slice_unique_ind``

Every row fails in ``make formal-system-deep``: the bounded rows ask for
depth 60 with every cover, or 120, and PDR and induction proved nothing. We
stopped ``sys_slice_deep`` by hand at step 58 to free its place for the runs
of the deliberate test bugs, so its limit of 2,700 s was not reached. Per step the
search slowed from about 25 s at step 40 to about 100 s at step 55.

Results, first round. Slice ports, slice at commit fb0af83, measured on the
shared 8-core host with a load average between 20 and 70. Each run also
spends 3 to 4 minutes writing its AIG and 2 to 3 minutes in the reduction.

.. list-table::
   :header-rows: 1
   :widths: 16 14 22 18 12 18

   * - property
     - engine
     - depth
     - covers
     - run time
     - make target
   * - (a) to (d), every assertion at once
     - bmc3
     - no failure through step 32, step 33 unfinished
     - none before step 33
     - 939 s, stopped
     - ``sys_slice_props``
   * - (a) to (d), every assertion at once
     - PDR
     - undecided, no output proved, frame 24
     - none
     - 1,360 s, stopped
     - ``sys_slice_pdr`` (see below)
   * - covers
     - bmc3 ``-a``
     - ``n_request_completes`` at step 39, no other cover through step 39
     - 1 of 7
     - 909 s, stopped
     - ``sys_slice_covers``
   * - covers
     - PDR
     - no cover found, frame 20
     - 0 of 7
     - 1,340 s, stopped
     - ``sys_slice_covers_pdr``

Every run was stopped by hand, to free its place for the next, before the
hour that ``make formal-system`` allows each one. Each result line in the
build folder gives the latch counts and the verdict. The PDR run of the
properties used the engine line of ``sys_slice_pdr`` without its second
``scorr``, so it worked on 1,813 latches instead of 1,796.

In the random run of ``make sim-system`` on direct links (seed 1) the covers
were seen at these cycles, which bound their depths from above. The bounded
search of ``sys_slice_deep`` gives the shortest depth of each cover it
reached:

.. list-table::
   :header-rows: 1

   * - cover
     - first seen at cycle
     - bounded search
   * - ``c_request_completes``
     - 39
     - step 39
   * - ``c_retry_granted``
     - 50
     - step 48
   * - ``c_writeback_meets_snoop``
     - 58
     - step 56
   * - ``c_back_invalidation``
     - 58
     - step 58
   * - ``c_victim_written``
     - 81
     - not by step 58
   * - ``c_line_moves``
     - 116
     - not by step 58
   * - ``c_resent_completes``
     - 159
     - not by step 58

What the depths mean. The first request completes at step 39. The first
round stopped before it, so its runs showed nothing about the protocol. The
second round checks (a) to (d) with no failure through step 58, past the
first completion, a retried request's grant, a writeback that meets a snoop
and a back-invalidation of a holder. Kept alone, (a) has no failure through
step 62 and (b) through step 60. So the properties hold on every run of that
length from reset, for every choice of the clusters and the memory. This is a bounded result, not a proof. Runs that reach a dirty
victim, a line moving between the clusters or a resent request's completion
are longer than these depths, and the bounds of (c) and (d) need 128 cycles
past a request.

Mesh. No system proof on the 2x2 mesh was run in the two rounds above. An
earlier run (bmc3, zero start) found no failure through step 25 and no
cover, which ends before the first completion and so proves nothing about
the protocol.

The mesh harness ``lse_mesh_formal`` proves the channels alone. Its tracking
properties say that a marked flit leaves exactly once, unchanged but for its
age, at the port its target names, and after the marked flit sent before it
by the same device to the same target. Delivery within 16 cycles is
``a_first_delivered``. The first round added a PDR run of the tracking
properties for each channel, with the same reduction:

.. list-table::
   :header-rows: 1

   * - proof
     - channel
     - result
     - make target
   * - ``mesh_rsp_tracking``
     - RSP
     - bounded to depth 7
     - ``formal``
   * - ``mesh_rsp_tracking_deep``
     - RSP
     - a bounded run to depth 12, which has not finished in any round and
       was not rerun in the first or second
     - ``formal-system``
   * - ``mesh_rsp_delivery``
     - RSP
     - needs more than 16 steps, not proved
     - ``formal-system``
   * - ``mesh_rsp_tracking_pdr``
     - RSP
     - 60 of 144 assertions proved unbounded (36 of them trivially at frame
       0), 84 undecided at frame 6, stopped after 727 s
     - ``formal-system``
   * - ``mesh_req_tracking_pdr``, ``mesh_snp_tracking_pdr``,
       ``mesh_dat_tracking_pdr``
     - REQ, SNP, DAT
     - not run
     - ``formal-system``

How the two sets of proofs compose. The slice-port runs replace the mesh by
the direct network, which holds one flit per sender and channel and delivers
it once, unchanged and in order, one or a few cycles later. Their results
would carry over to the mesh if two things held: the mesh delivers every flit
of every channel exactly once, unchanged, to its target, in order between a
pair of nodes and within a bound, and the slice-port properties hold for every
network with those guarantees, not only for the direct network's timing.
Neither holds today. The first is proved for RSP only and only to depth 7,
and delivery within a bound is not proved on any channel. The second is not
shown at all, because the direct network fixes one
latency, while on the mesh flits of different channels and different senders
arrive in other orders (a CompData on DAT against a snoop on SNP, for
example). So we claim no result for the mesh from the slice-port runs, which
are bounded anyway.

Deliberate test bugs. ``mutants.tsv`` lists one bug per property, each a
one-line change that ``mutate.sh`` applies to a copy of the tree in the build
folder, never to the tree itself. ``make formal-system-mutants`` builds and
reduces the slice-port model of each copy with only the row's property kept
and runs bounded search with CaDiCaL on it (``bmc3 -c``) to the row's depth,
and ``make sim-system-mutants`` runs the harness in the simulator on each
copy. The bounds of (c) and (d) fail in every run because of the open hang,
so the bugs for (c) and (d) aim at ``a_answer_once`` and ``a_grant_owed``,
which pass on the design.

.. list-table::
   :header-rows: 1
   :widths: 18 30 14 20 18

   * - bug
     - change
     - property
     - proof (engine time)
     - simulator (seed 1)
   * - ``unique_beside_sharer``
     - the owner test ignores a unique owner (``lse_hn_decide``), so a
       ReadShared from the other cluster is served SC from the home while
       the owner keeps UC
     - (a) ``a_unique_alone``
     - caught at step 60 (405 s)
     - fails at cycle 334
   * - ``requester_not_present``
     - a ReadShared leaves its requester out of the new presence vector
       (``lse_hn_decide_first``)
     - (b) ``a_filter_covers``
     - caught at step 40 (12 s)
     - fails at cycle 78
   * - ``beat_repeated``
     - both CompData beats from the home carry DataID 0 (``lse_hn_data``)
     - (c) ``a_answer_once``
     - caught at step 40 (45 s)
     - fails at cycle 39
   * - ``grant_to_other``
     - a PCrdGrant goes to the other cluster (``lse_hn_retry``)
     - (d) ``a_grant_owed``
     - caught at step 48 (72 s)
     - fails at cycle 121

The proof column comes from the second round, tree at commit 858254d, with
the copies made, built and run as ``make formal-system-mutants`` does, one
at a time, but with a limit of 900 s (1,500 s for ``unique_beside_sharer``)
instead of the target's hour (``MUTANT_TIMEOUT``). Every bug is caught by a
proof, at steps 40 to 60, within 7 minutes of engine time each. Run again
through ``mutate.sh`` itself, as the target calls it, at commit 65dc756,
``requester_not_present`` and ``beat_repeated`` were caught at the same
steps (14 s and 66 s of engine time). On the design the same search passes these
properties through step 58 (``sys_slice_deep``) and (a) through step 62
(``sys_slice_unique_deep``), so each catch comes from its bug.

Missed:

- Properties (a) to (d) are not proved, on the mesh or at the slice's
  ports. They are bounded at the slice's ports (through step 58 together,
  62 for (a) and 60 for (b) alone), and PDR proved none of them. Every row
  of ``proofs.tsv`` and ``deep.tsv`` that claims more fails in ``make
  formal-system``.
- Three of the seven covers are not reached by a proof (a dirty victim, a
  line moving between the clusters and a resent request's completion). The
  simulator reaches them all (table above), so they are reachable, but
  deeper than the bounded search went.
- No helper invariant was written, so (a) and (b) have no k-induction proof,
  and plain k-induction of (a) fails.
- Properties (c) and (d) are false at the proof sizes: with one filter way
  the harness hangs (see the formal findings). Their bounds need 128 steps
  past a request, far beyond the bounded runs, so the proofs cannot show it.
- The mesh tracking of REQ, SNP and DAT was not run, RSP is bounded to
  depth 7, and no channel has a proved delivery bound, so the slice-port
  results do not carry over to the mesh.
- The data the clusters and memory send is zero, no property reads data, and
  the configuration stays at its reset values, so error injection, isolation,
  atomics, stash requests, DVM and exclusives are not part of these proofs.
- The zero start is an assumption about the power-up state: a fault that
  reads a register before writing it would be missed.

CI. ``make formal`` runs ``mesh_rsp_reach`` and ``mesh_rsp_tracking`` from
this folder, about 3 minutes of CPU in all. No system proof runs in CI,
because building the slice model alone takes about 4 minutes of CPU and each
engine run another 5 before its search starts. ``make formal-system`` runs
the proofs of ``formal/system/full`` and every row of ``proofs.tsv`` with a
limit of an hour each (``SYSTEM_TIMEOUT``), and every row of ``deep.tsv``
with the row's own limit (``make formal-system-deep`` runs these alone).
``make formal-system-mutants`` and ``make sim-system-mutants`` run the
deliberate test bugs, and ``make sim-system`` the harness in the simulator. No system proof finishes within
a few minutes of CPU, so none joins ``make formal``.

I/O bridge and memory port
~~~~~~~~~~~~~~~~~~~~~~~~~~

We check the ordering rules of the I/O bridge and the memory port with
bounded proofs. Each harness instances the unit unchanged, drives its ports
from nondeterministic legal masters, homes and memories, and replaces the
register file wrapper by a model that returns a free word on every read
(``formal/io/lse_ram_1r1w_free.sv``), so no stored data enters the proof.
Data, poison and byte enables are held at zero, which the ordering logic
never reads.

.. list-table::
   :header-rows: 1

   * - proof
     - unit and size
     - engine
     - result
     - time (s)
   * - ``mem_order``
     - ``lse_mem_port``, 2 read slots, 2 write request entries, 2 staging
       buffers, 2 AXI write slots, 2-entry REQ queue
     - smtbmc bitwuzla
     - bounded to depth 16
     - 32
   * - ``mem_order_reach``
     - as ``mem_order``, memory and links always ready
     - smtbmc bitwuzla
     - covers reached within 16 cycles
     - 11
   * - ``io_order``
     - ``lse_io_bridge`` at its full size, port 0 active
     - smtbmc bitwuzla
     - bounded to depth 12
     - 349
   * - ``io_order_reach`` (in ``formal/io/full``)
     - as ``io_order``, links and masters always ready
     - smtbmc bitwuzla
     - covers reached within 12 cycles
     - 506

``make formal`` runs the first three with the other proofs, which took about
170 s of CPU time together. The bridge's covers took 238 s of CPU time on
their own, which would take the share of these proofs in CI past five minutes,
so they run with the deeper proofs in ``formal/mem/full`` and
``formal/io/full`` (``make formal-mem-full`` and ``make formal-io-full``),
which CI does not call. Times are wall-clock times on a shared host running
many other jobs.

Memory port. The home sends ReadNoSnp, WriteNoSnpFull and WriteNoSnpPtl only
on REQ credits it holds, writes data only for a DBID it was given and only
once per beat, and sends no write for a line while its read of that line is
out. Every request goes to line 0, which is watched, or to line 1, and the
deep runs keep that too. The harness tells watched requests apart by the top
TxnID bit, which the port only echoes, and gives each one the number of
watched writes that arrived before it as its QoS, which the port only copies
to AXI. The memory takes AW, W and AR at will, answers a write only after its
AW and its last W beat, and returns the two beats of a read in order on any
free ID. We prove:

- no AW of the watched line leaves while an earlier AW of it has no B, so the
  line never has two writes on AXI,
- the AW of the watched line carries the QoS of the next write in arrival
  order, so writes reach memory in the order they arrived,
- the AR of a watched read leaves only after the B of every watched write
  that arrived before the read,
- CompDBIDResp never repeats a DBID whose data is still owed, AXI IDs stay
  within the slots, and no flit leaves without a credit.

Two writes of the watched line are in the port together from cycle 6, and a
read arrives behind a write from cycle 7 (``mem_order_reach``). The second
write and the read behind it leave only after the first write's B, near
cycle 20, so within the CI depth of 16 the proof shows that neither leaves
early. ``formal/mem/full`` runs the same proof to depth 26 and covers both
leaving after the B (``c_second_write_issued``, ``c_read_behind_write``).

I/O bridge. The masters keep every valid and its payload until it is taken
and send W beats only for AW bursts already taken. Bursts of port 0 with the
watched AWID are numbered in AW order in their QoS, which the bridge copies
into every request of the burst, and are INCR bursts of one or two whole
lines, so the harness knows how many requests each makes. In the CI run
every burst stays in lines 0 to 3 and line 0 is watched. The homes keep one
record per TxnID from the first REQ flit on. They may retry a request once,
grant a retried one later, and answer with CompData beats, ReadReceipt,
DBIDResp, Comp or CompDBIDResp (DBID equal to the TxnID), each only where
the protocol allows it, and only on credits the bridge granted. A request is
complete by the bridge's rules: a read when both CompData beats are in, a
write when it has Comp or CompDBIDResp and both data beats have left. We
prove:

- a first REQ flit to the watched line leaves only while no request of that
  line is in flight, a retried one included,
- a write request of a watched burst leaves only once every request of every
  earlier watched burst is complete,
- a first REQ flit uses a free TxnID, a resend follows a RetryAck and a
  PCrdGrant, write data goes only to a request that has its DBID and once per
  beat, and REQ and DAT flits leave only on credits.

A request leaves for the watched line while two bursts that start in it are
in the bridge by cycle 8, and the first request of a watched burst leaves
while a second watched burst waits by cycle 11 (``io_order_reach``). A second
request to a line and the second burst's requests leave only after the first
is complete, later than the CI depth, so the CI run shows only that none
leaves early. ``formal/io/full`` holds a run of all three ports with free addresses to
depth 16 and covers of the waiting requests leaving to depth 24. Neither was
run to completion (see below).

The proofs are bounded. The deep runs in ``formal/mem/full`` (depth 26) and
``formal/io/full`` were written but not run to completion: a bounded check of
the memory port passed depth 19 in 2 minutes of solver time with each step
taking longer than the one before, and a cover run of the bridge needed about
a minute per step by step 8. ``abc pdr`` on the memory port had proved only 3 of its
assertions after 5 minutes and was stopped, and k-induction needs invariants
that tie the harness counts to the port's slots, which we have not written.
The bridge's entry counts (32 reads, 32 writes, 4 reserved per port), queue
depths and burst slots are package constants, not parameters, so its proof
runs at full size. That is why its depth is small.

The same properties run in the simulator as bound checkers
(``lse_io_bridge_sva`` and ``lse_mem_port_sva``, bound by
``formal/sva/unit_sva.f``) in the small build's top-level testbench, on the
tests ``io_order`` and ``io_random``. They keep their reference state from
the unit's own ports, and the bridge checker reads the port, AWID and burst
number of each entry from the request table, since no flit carries them. In
simulation the write order at the memory port is checked by QoS, which finds
a reordering only when the two writes differ in QoS, and a read is checked
against every write of its line that has arrived, which the home's rule makes
the same as the writes before it (the checker asserts that rule as an
assumption). Two bursts of one port and AWID are checked never to have write
requests in flight together. A run fails unless a bridge checker saw a
request to a line used before or a write of a later burst of one AWID, and a
memory port checker saw a write or a read behind a write of its line. Both
runs pass with no assertion failure, seed 1, and the counts below are for
the two bridges and the two memory ports of the small build. A read that
does not wait for the writes of its line, planted in a copy of the port, fails
``mem_order`` at step 8 and the memory checker in ``io_random``, whose own
checks still pass, and a bridge that ignores its held lines fails the bridge
checker (``formal/FINDINGS.rst``).

.. list-table::
   :header-rows: 1

   * - test
     - bridge requests checked
     - to a line used before
     - later bursts of one AWID
     - memory writes, reads
     - behind a write (writes, reads)
   * - ``io_order``
     - 24 and 24
     - 0 and 0
     - 21 and 21
     - 24 and 48 at each port
     - 0 and 12 at each port
   * - ``io_random``
     - 754 and 734
     - 624 and 623
     - 130 and 119
     - 216 and 217, 224 and 212
     - 2 and 131, 2 and 136


Not covered
~~~~~~~~~~~

- Header parity and data parity events, the error record, the XP page and
  the ring hop are not proved. The DAT transformation is checked only for the
  flit contents, and only for flits that leave within 6 cycles of reset.
- REQ and SNP have tracking proofs only, and the corner crosspoint only RSP.
  Their switch is the same ``lse_xp_channel`` as RSP's, at another width.
- Ordering is proved for two flits from one input. Flits from different
  inputs have no order to prove.
- Progress assumes receivers that free and grant at once. With slower
  receivers a flit can wait as long as its receiver holds its credits, which
  is the expected behaviour.
- The configuration ring and the units above the crosspoint are not proved
  here, apart from the bounded order proofs of the I/O bridge and the memory
  port. The mesh has the bounded RSP proofs of System proofs.
- The slice properties are not proved unbounded. System proofs gives the
  harness and the depths that bounded search reached.
