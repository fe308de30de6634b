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
       ReadShared and ReadUnique (the target's pull), stores and Evict.
     - Every request completes. The stash snoop replaces the target's plain
       snoop, goes to a target that holds nothing, and is dropped when the
       target is the requester. SnpMakeInvalidStash drops dirty data, which
       the full write replaces, and SnpUniqueStash returns it for the merge.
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
     - 377,158
     - 1,177,320
     - 73 s
     - no error
   * - ``home_msg_stash_isolate``
     - 960,006
     - 3,574,788
     - 183 s
     - no error
   * - ``home_msg_rebuild``
     - 298,479
     - 1,184,254
     - 52 s
     - no error
   * - ``home_pipe`` (with atomics)
     - 433,094
     - 1,102,488
     - 15 s
     - no error

The same run passed collide and isolate (458,060 and 1,337,659 states).
Isolate took 419 s on two threads, which is over the default limit of
300 s. The times under Home protocol models were taken with every hardware
thread, which is the default.

We had to decide the following where the specification was silent:

- An atomic may come from a cluster in any state. Its requester is snooped
  like any holder, and dirty data it returns is the old value.
- A write by the same cluster and LPID, such as its own atomic, does not
  fail its exclusive pair, because the monitor keeps entry (C, L). A store
  by another LPID of the same cluster ends the pair inside the cluster.
- A cluster that still holds the line in UC or UD since its exclusive read
  stores without a request. One that lost the line in between, or holds it
  in I, fails the store itself.
- The stash target answers SnpStashUnique with its state unchanged. Its
  pull is an ordinary ReadShared or ReadUnique, sent whenever it likes.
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
classes, atomics and stash requests on a rebuild-pending way, and isolation
during a rebuild, whose poison rule is therefore not checked.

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

The slice is ``lse_hn_slice`` with 2 clusters, 4 tracker entries, 4 cache
sets, 4 filter sets, one memory port and one slice. The ways of the system
cache and the filter (16 each) are package constants and not parameters, so
they stay at 16. ``Requesters`` is 3 (formal/FINDINGS.rst tells why 2 was
avoided). The two lines are 0x1000 and 0x1040.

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

The two bounds are ours, not the specification's. In the runs of ``make
sim-system`` the longest waits were 101 and 71 cycles. A resent request is
timed from its resend.

Covers. ``c_request_completes``, ``c_line_moves`` (a cluster that held the
line is in I and the other holds it unique), ``c_writeback_meets_snoop`` (a
snoop reaches a cluster whose writeback of the line is outstanding),
``c_retry_granted`` and ``c_resent_completes`` (a resent request completes).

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
seen.

Results. Measured on the shared 8-core host with a load average of about
32, so the times are upper bounds. Mesh times are whole runs, and slice
times are the prover's own. Reading and preparing the slice took a further
10 to 30 minutes per run.

.. list-table::
   :header-rows: 1

   * - run
     - engine
     - result
     - time
   * - ``mesh_rsp_reach`` (cover)
     - smtbmc yices
     - every cover reached, the last (a flit from XP (0, 0) at XP (1, 1)) at
       step 9
     - 181 s (105 s of CPU)
   * - ``mesh_rsp_tracking`` (bmc)
     - smtbmc yices
     - bounded to depth 7
     - 155 s (72 s of CPU)
   * - mesh tracking, free background
     - abc pdr
     - undecided, frame 7 after 5 minutes
     - stopped
   * - mesh tracking, free background
     - abc bmc3
     - step 8 in 138 s, step 9 unfinished
     - stopped
   * - mesh tracking
     - smtbmc bitwuzla
     - step 4 in 104 s
     - stopped
   * - mesh tracking, depth 8
     - smtbmc yices
     - step 7 unfinished after 3 minutes
     - stopped
   * - ``sys_direct_props``, (a) to (d)
     - abc bmc3
     - no failure through step 22, step 23 unfinished
     - 318 s, stopped
   * - ``sys_direct_covers``
     - smtbmc yices
     - no cover reached in 21 steps, step 22 unfinished
     - 414 s, stopped
   * - ``sys_mesh_props``, (a) to (d), zero start
     - abc bmc3
     - no failure through step 25
     - 222 s, stopped
   * - ``sys_mesh_covers``, zero start
     - smtbmc yices
     - no cover reached through step 29, step 30 unfinished
     - 2,350 s, stopped
   * - direct links, (a) to (d), on the AIG of ``sys_direct_props``
     - abc pdr
     - undecided, frame 10
     - 840 s, its own limit

"Zero start" adds ``setundef -init -zero`` after reading, so every register
without a reset starts at zero instead of at any value. The data registers
then hold constants. At step 22 abc bmc3 needed 28,220 variables on the mesh
with a zero start, against 625,440 on direct links without it. This is an
assumption about the power-up state, and a fault that reads such a
register before writing it would be missed. The mesh proofs use it too, where
it made no difference to the run time. smtbmc bitwuzla was not run on the
slice, because it was slower than yices on the mesh alone.

What the depths mean. In the two runs of ``make sim-system`` the first
request completed at cycle 39 and 47, the first grant came at 50 and 59, and
every cover of the system proofs had been seen by cycle 95 and 108. The cover search on direct
links shows that no request can complete within 21 cycles of reset. Each step
of the slice proofs took about twice as long as the one before, so the 40 to
110 steps needed for the covers are out of reach, on the mesh and on direct
links alike.

Missed:

- Properties (a) to (d) of the home protocol are not proved, on the 2x2 mesh
  or at the slice's ports. The bounded runs above end before any request
  completes, so they do not count. The runs are kept in ``formal/system/full``
  and fail by time-out in ``make formal-system``.
- Mesh delivery within 16 cycles (``mesh_rsp_delivery``) is not proved. The
  bound needs more than 16 steps and tracking stops at 7.
- Mesh tracking is bounded to depth 7. A flit through one crosspoint leaves at
  step 5, so the bound covers flits that cross one crosspoint, and not those
  that cross three (step 9 on). ``mesh_rsp_tracking_deep`` runs it to depth
  12 in ``make formal-system``.
- Only RSP is run on the mesh. Data, the configuration ring and isolation are
  not part of these proofs.

CI. ``make formal`` runs ``mesh_rsp_reach`` and ``mesh_rsp_tracking`` from
this folder, about 3 minutes of CPU in all. No system proof runs in CI,
since reading the slice alone takes longer than the folder's share. ``make
formal-system`` runs ``formal/system/full`` with a limit of an hour per
proof, and ``make sim-system`` runs the harness in the simulator.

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
  here. The mesh has the bounded RSP proofs of System proofs.
- The slice properties are not proved. System proofs gives the harness, the
  depths reached and why they do not count.
