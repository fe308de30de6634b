Home protocol models
====================

The home slice's protocol and its pipeline are checked in Murphi before the
slice RTL is written. There are two models in ``model/``. The message model
(``lse_home_msg.m``) holds the requesters, the network and the home as message
exchanges, and any message that a state does not expect is an error. The
pipeline model (``lse_home_pipe.m``) holds one slice cycle by cycle with its
tracker, CAM, banked arrays and victim buffer. ``model/run.sh`` builds and runs
both (``make model``), and each run must finish within five minutes.

Message model
-------------

Three requesters are five-state caches (UC, UD, SC, SD, I) with at most one
request per line in flight. They issue ReadShared, ReadUnique, CleanUnique,
WriteBackFull, WriteEvictFull and Evict, store to a line they hold unique, and
drop clean lines silently. The home has a snoop filter of one way for the one
set that both lines map to, so a request for one line back-invalidates the
other. The filter entry holds a presence set and an owner in unique or
dirty-shared state. The home also holds the system cache copy of each line and
a two-entry tracker with RetryAck, a grant queue served oldest first and
PCrdGrant. Requests to a busy line sleep in arrival order.

Every message kind between a requester and the home has its own slot per
requester and line, and any full slot may be taken next. No order between two
messages is assumed, so a PCrdGrant may overtake its RetryAck and a snoop may
overtake a completion.

Data is a counter per line. A store writes the next value, and a ghost copy of
the last written value is checked on every copy a requester holds and on every
CompData and CopyBack that the home sends or takes. Poison is accepted only on
a line that an isolation made unsafe.

The properties are:

* at most one UC or UD holder per line, with no other valid copy, and at most
  one dirty owner;
* filter presence covers every holder and every CompData in flight, or an
  active entry still holds the line as its back-invalidation victim;
* every copy holds the last written value or poison;
* every request gets exactly one completion (a second response, a CompAck or
  write data with no transaction, and a response to a requester with nothing
  in flight are errors);
* from every reachable state, a state with no request in flight and every
  tracker entry free can be reached (liveness), and no state is stuck.

Scenarios
~~~~~~~~~

The full model, with both lines open to all three requesters, did not finish:
it passed 24 million states in five minutes with the queue still growing, and
two requesters on two lines passed 9 million. One file therefore runs as
scenarios, chosen by the constant ``SCENARIO``. The three below cover the
request flows, and the later flows (see the formal proofs notes) add eight
more.

.. list-table::
   :header-rows: 1

   * - scenario
     - covers
     - leaves out
   * - collide
     - Line 0 with every request from the requesters that use it. Line 1
       with ReadShared and Evict from one requester of its own. Filter
       eviction and back-invalidation, the back-invalidation against a
       ReadUnique or CleanUnique from the evicted holder, writebacks
       against snoops, direct cache transfer, retry with two entries.
     - Isolation, domain exit, silent drops, stores and writebacks on line 1.
   * - isolate
     - One line with all three requesters, ReadShared, ReadUnique,
       WriteBackFull, Evict, stores and silent drops, and isolation of one
       requester at any point (proxy snoop answers with the isolated flag,
       proxy CompAck, poisoned write data, return of unused and later
       PCrdGrants, the filter purge, isolation between the two beats of a
       forward).
     - Filter eviction, so isolation is never combined with a
       back-invalidation. CleanUnique, WriteEvictFull and domain exit, which
       the exit scenario and collide hold, so none of them meets an
       isolation.
   * - exit
     - One line with all three requesters and every request of the isolate
       scenario, CleanUnique and WriteEvictFull included, silent drops and
       orderly domain exit and re-entry.
     - Isolation and filter eviction.

The isolate scenario held CleanUnique, WriteEvictFull and domain exit until
it took 419 s on two threads, past the five-minute limit. Without domain exit
and WriteEvictFull it still took 280 s on two threads of a loaded machine
(803,289 states), so CleanUnique went too, and domain exit moved to its own
scenario.

These scenarios leave out the following:

* eviction of the system cache to memory (the pipeline model covers the
  victim buffer);
* QoS classes and reserved minimums (one class), retry starvation;
* ReadOnce, ReadClean, MakeUnique, stash, atomics, exclusives, DVM and the
  I/O bridge;
* ECC errors, LOST filter ways and rebuilds;
* more than one isolation, and clearing an isolation after reset;
* more than one store per line (values 0 and 1).

The home's passes are atomic in this model, and CompAck, PCrdGrant and
PCrdReturn take effect when they are sent. RetryAck, snoops, snoop responses,
completions, forwarded data and write data travel as messages.

Results
~~~~~~~

Runs on an 8-core machine shared with many other jobs, with the shipped
constants, on two threads (``MODEL_THREADS=2``) and within the limit of 300 s
of ``model/run.sh``. Collide and the pipeline model were not run again after
the isolate scenario was split, since neither holds a flow that changed; the
times below for them are those of earlier runs.

.. list-table::
   :header-rows: 1

   * - run
     - states
     - rules fired
     - time
     - result
   * - message model, collide
     - 458,060
     - 1,414,823
     - 94 s
     - no error
   * - message model, isolate
     - 417,437
     - 1,525,002
     - 94 s
     - no error
   * - message model, exit
     - 341,520
     - 1,084,577
     - 86 s
     - no error
   * - pipeline model
     - 433,094
     - 1,102,488
     - 15 s
     - no error

Much of each run's time goes to the liveness check after the search, which
takes longer per state than the search.

Counterexamples
~~~~~~~~~~~~~~~

While the model was written, these counterexamples came up:

* A filter entry in unique state named a second present requester. This is
  the state between a ReadShared's SnpSharedFwd and its SnpRespFwded, in
  which the new sharer is already present. The filter's owner rule holds only
  outside a transaction, and the invariant now says so.
* A requester got UC through a forward, dropped it silently and was isolated
  before the forward's SnpRespFwded reached the home. The filter then named it
  unique owner, and the purge poisoned a line whose data was intact. We keep
  that behaviour, because the home cannot tell a clean unique copy from a
  dirty one. Poison is therefore legal on any line that the filter showed an
  isolated cluster owning.
* A grant queue read an empty slot when it moved up (an error in the model).

Each fix that the model relies on has a constant. Set to false, each gives the
counterexample below, and set back to true the runs above pass.

.. list-table::
   :header-rows: 1

   * - constant set to false
     - scenario
     - counterexample
   * - ``FIX_UNIQUE_AFTER_INVALIDATE``
     - collide
     - A ReadUnique from a sharer gets CompData_UC while the SnpUnique to
       the other sharer is still in flight. The new owner holds UC next to a
       valid SC copy (one unique holder fails, 3,917 states).
   * - ``FIX_FWD_AFTER_OTHERS``
     - collide
     - A ReadUnique to a line with an SD owner and an SC sharer sends
       SnpUniqueFwd at once. The owner forwards UD before the sharer has
       answered (one unique holder fails, 39,392 states).
   * - ``FIX_ISOLATED_OWNER_POISON``
     - isolate
     - A UD owner stores and is isolated. Its proxy answers SnpResp_I, and
       the home sends its own stale copy unpoisoned (stale data, 2,435 states).
   * - ``FIX_PROXY_FWD_BEATS``
     - isolate
     - An owner sends the first beat of a forward and is isolated. If the
       proxy answers SnpResp_I, the home sends its own CompData to a
       requester that already has a beat (second response, 2,417 states).
   * - ``FIX_COPYBACK_PRESENCE``
     - collide, isolate
     - No counterexample. A requester that lost its copy sends CopyBack with
       state I, so only the proxy's poisoned write data reaches this rule,
       and poison is legal there. The collide run ends with no error, and
       the isolate run did not finish in 280 s on two threads.

Decisions
~~~~~~~~~

* A CopyBack from a requester that the filter no longer shows is discarded,
  whatever state it carries. The write still completes.
* A requester with WriteBackFull or WriteEvictFull outstanding answers any
  snoop by going to I, returns dirty data to the home and never forwards.
  Its CopyBack then carries state I.
* A CleanUnique from a requester that the filter no longer shows is served as
  ReadUnique without a forward, so the requester gets CompData_UC from the
  home instead of Comp.
* A grant of unique state (CompData_UC or UD, Comp for CleanUnique) leaves
  only after every invalidating snoop response is counted. SnpUniqueFwd goes
  to the owner only when it is the sole other holder, or after the others
  have answered. SnpSharedFwd goes to the owner at once, because it
  invalidates nothing.
* An owner that answers a Fwd snoop without forwarding (it had dropped the
  line, or had a writeback outstanding) leaves the data to the home, which
  sends CompData itself once the response is in.
* ReadShared with no other holder gets UC.
* The proxy of an isolated cluster answers a Fwd snoop that it had not started
  with SnpResp_I and the isolated flag, and the home serves the requester with
  poisoned data. If one beat had left, the proxy sends the remaining beat with
  every granule poisoned and answers SnpRespFwded_I with the isolated flag.
* An isolated response from the filter's unique or dirty owner poisons the
  line in the system cache and in the data sent. A response from a sharer
  poisons nothing.
* Proxy write data is sent as a full poisoned line with the isolated flag. The
  home writes it only if the filter still shows the cluster.
* A PCrdGrant may reach a requester before its RetryAck. The requester keeps
  the credit and resends when the RetryAck arrives. A credit belongs to a
  requester and class, not to a line.
* A woken request makes its decision pass only after every older sleeper on
  its line has made its own. A pass whose filter victim is busy replays.
* The filter purge waits while any entry is active on its set. No transaction
  waits for the purge.

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

The message model purges the filter in one atomic step once no entry is
active, and poisons a line at once. The slice purges in two passes, a purge
pass that finds an owned line and a poison pass that clears it, drops the
cache copy and writes memory, and holds every pass of that line until the
write has left. The model's rule that the purge waits while an entry is
active is kept per filter set, and no transaction waits for the purge, but
the two-pass form and the hold are not modelled. The slice also takes an
isolated owner at the completion pass from the isolation level rather than
from the flag on its answer, which only adds poison that the model already
allows. A back-invalidation answered by an isolated owner poisons its victim
as the model does.

Neither model has LOST filter ways, the broadcast invalidation that serves a
miss in a set with one, or software's release of LOST ways. The pipeline
model's busy-victim rule covers filter victims. For system cache victims the
slice replaces it by a victim buffer check at every pass that would read,
write or install the line, which the pipeline model does not hold.

Lost vector words with atomics, stash and isolation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three more scenarios put the rebuild of a lost vector word (the rebuild
scenario, see the formal proofs notes) together with atomics, stash requests
and isolation. In each, the vector word of the line's way is lost once, at
any point, and the maintenance entry rebuilds it as in the rebuild scenario.
All three pass on two threads:

.. list-table::
   :header-rows: 1

   * - run
     - states
     - rules fired
     - time
     - result
   * - ``home_msg_rebuild_atomic``
     - 224,462
     - 903,810
     - 60 s
     - no error
   * - ``home_msg_rebuild_stash``
     - 88,195
     - 349,226
     - 21 s
     - no error
   * - ``home_msg_rebuild_isolate``
     - 226,726
     - 949,673
     - 53 s
     - no error

.. list-table::
   :header-rows: 1

   * - scenario
     - holds
     - leaves out
   * - rebuild_atomic
     - Three clusters on one line. ReadShared, Evict, stores and
       AtomicStore from a cluster in any state, two writes per line.
     - AtomicLoad, AtomicCompare, ReadUnique, CleanUnique and WriteBackFull.
       With AtomicLoad and WriteBackFull the run passed 820,000 states
       before it was stopped.
   * - rebuild_stash
     - Three clusters on one line. WriteUniquePtlStash with any other
       cluster as target, ReadShared (the target's pull), stores and Evict.
     - StashOnceUnique, a stash naming its own requester,
       WriteUniqueFullStash, ReadUnique and CleanUnique. With StashOnceUnique
       and the requester as target the run passed 980,000 states before it
       was stopped.
   * - rebuild_isolate
     - Three clusters on one line. ReadShared, Evict and stores, and any
       one cluster isolated at any point, before or after the word is lost,
       with the purge ending only once no way can name it.
     - CleanUnique, ReadUnique, WriteBackFull and the two-pass purge. With
       WriteBackFull the search ended at 690,000 states with no error, but
       the liveness check was too slow to finish.

The models follow the rules under Lost vector words in the home protocol
rules for requesters:

- An atomic that reaches the pending way of its line snoops every cluster
  with SnpUnique, its requester included, and a write-unique snoops every
  cluster but its requester (its stash target with the stash snoop). The
  pending way is freed at the decision, since every cluster that may hold
  the line is snooped. A StashOnceUnique leaves the way pending, a rule the
  models do not exercise.
- A broadcast for a lost word, by the maintenance entry or by a request that
  reached the pending way first, that gets no dirty data while an isolated
  cluster's purge has not ended poisons the line. An isolated answer to a
  snoop that finds the line's way pending also poisons it, because the owner
  the way showed is gone.
- A purge does not end while a request's own rebuild broadcast is running,
  as it does not while the maintenance entry's is.

Each of these rules has a constant. Set to false, each gives the
counterexample below, and set back to true the runs under Results pass.

.. list-table::
   :header-rows: 1

   * - constant set to false
     - scenario
     - counterexample
   * - ``FIX_REBUILD_WRITES_SNOOP``
     - rebuild_atomic
     - B holds X in UC after its ReadShared. X's vector word is lost, and
       C's AtomicStore X reaches the pending way and snoops no one. The way
       is freed while B still holds X (filter presence covers every holder
       fails, 151 states).
   * - ``FIX_REBUILD_WRITES_SNOOP``
     - rebuild_stash
     - B holds X in UC. X's vector word is lost, and C's
       WriteUniquePtlStash X with target A reaches the pending way, which
       sends only A's stash snoop. The way is freed while B still holds X
       (filter presence covers every holder fails, 137 states).
   * - ``FIX_REBUILD_ISOLATED_POISON``
     - rebuild_isolate
     - B holds X in UD after a store. C's ReadShared X sends SnpSharedFwd to
       B, B is isolated and its port answers SnpResp_I with the isolated
       flag after X's vector word is lost. The home no longer knows B as the
       owner and sends its own stale copy unpoisoned (stale data, 2,085
       states).
   * - ``FIX_PURGE_WAITS_FOR_REBUILD``
     - rebuild_isolate
     - B holds X in UD after a store and is isolated. X's vector word is
       lost, and C's ReadShared reaches the pending way first and snoops
       every other cluster. The purge of B ends while that broadcast runs,
       so no answer is dirty and nothing is unpurged, and C gets the stale
       home copy unpoisoned (stale data, 10,238 states).

The last two were found as counterexamples while the scenario was written,
and the rules above were added to the specification for them.

Test cases from these scenarios, expected for the design that follows the
rules:

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
     - expected outcome
   * - atomic on a pending way
     - A holds X in UD after a store. X's vector word is lost, and B sends
       AtomicStore X before the maintenance entry takes X.
     - A and C get SnpUnique, B is snooped too. A returns its data, which
       is the base of the atomic, and no cluster holds X afterwards.
   * - write-unique stash on a pending way
     - A holds X in UD. X's vector word is lost, and B sends
       WriteUniquePtlStash X with target C.
     - A gets SnpCleanInvalid and returns its data, C gets SnpUniqueStash,
       and B's bytes are merged into A's data.
   * - isolated owner under a lost word
     - B holds X in UD after a store. C sends ReadShared X, B is isolated
       before it answers, and X's vector word is lost before the answer
       arrives.
     - C gets X poisoned, and X stays poisoned in the system cache.
   * - request rebuild with an isolated owner
     - B holds X in UD and is isolated. X's vector word is lost, and C's
       ReadShared X reaches the pending way before the maintenance entry.
     - C gets X poisoned, and B's purge does not end before C's broadcast
       has completed.

Pipeline model
--------------

The pipeline model holds one slice for three stages per pass. The read stage
reads the set's tag and filter way into the pass, the decision stage decides
from that copy, and the write stage writes the arrays. One pass enters per
cycle, chosen freely among the entries that need one. A pass whose set matches
an older pass in the read or decision stage waits, because every pass writes
its set. With two sets and two banks the bank-busy stall coincides with this
set hazard.

There are four lines. Lines 0, 1 and 2 share set 0, and line 3 is alone in set
1. The system cache and the filter have one way per set. At the start, line 0
is dirty in the system cache, line 1 is dirty in one cluster (the filter's set 0
way), and line 3 is clean in the cache and shared by a cluster. Three
ReadShared, ReadUnique or atomic requests arrive at any time and on any line, and two
tracker entries take them. A request for a line that an active entry holds,
as its line or as its back-invalidation victim, sleeps and is woken when that
entry retires. Snoop responses, back-invalidation responses, memory fills and
the memory port's acceptance of a victim write arrive at any time.

The model has the serialization CAM with victim lines, the wait chain, the set
hazard, a two-entry victim buffer in the CAM, the victim buffer entry reserved
at the decision for dirty back-invalidation data (replay when none is free),
the victim compare with the CAM (replay on a hit), the victim buffer lookup on
a miss, and the re-read of hit data on the snoop-completion pass. It has no
other stall, replay or bypass.

The properties are:

* an entry's slot receives one line only;
* a busy line (active entry or victim buffer) is never chosen as a victim;
* every data delivery carries the line's latest value;
* a unique grant leaves only when no other cluster holds a valid copy;
* one active entry per line, and one pass per entry in the pipeline;
* from every reachable state, a state with every entry free can be reached.

The model leaves out the data array's own stages, ECC, PLRU, more than one
way, the four banks of the real slice, writebacks and stores (values change
only through the start state), the requesters' side of the protocol and the
memory port's read-after-write check, which is assumed.

Each design-review fix has a constant. With all four on, the run above passes
(433,094 states). With one set to false, each fails:

.. list-table::
   :header-rows: 1

   * - constant set to false
     - counterexample
   * - ``FIX_ONE_LINE_PER_SLOT``
     - ReadShared 2 back-invalidates line 1, whose dirty data lands in the
       entry's slot, and the fill of line 2 lands there too (one slot
       receives two lines, 401 states).
   * - ``FIX_BUSY_VICTIM``
     - An atomic on line 0 is active in the CAM. ReadShared 1 takes the
       dirty data of line 1, and its completion pass evicts line 0 (busy
       victim, 2,903 states).
   * - ``FIX_VICTIM_BUFFER_LOOKUP``
     - ReadShared 2 back-invalidates line 1, whose dirty data goes to the
       victim buffer. A ReadShared 1 then misses and reads memory before the
       victim's write is accepted (stale data, 27,915 states).
   * - ``FIX_UNIQUE_AFTER_INVALIDATE``
     - ReadUnique 3 hits and is granted while the SnpUnique to the sharing
       cluster is in flight (unique grant with a valid copy, 1,076 states).

Decisions
~~~~~~~~~

* Every pass counts as writing its set, so the set hazard is one compare per
  older stage and does not depend on the decision.
* A miss that finds its line in the victim buffer is served from it at once.
  Sleeping until the victim's write is accepted is also allowed.
* A fill pass whose victim is busy, or which needs a victim buffer entry when
  none is free, replays with nothing written. The fill data stays in the slot.
* A request whose only other holder is dirty waits for the snoop data even for
  ReadShared, and the completion pass takes that data before the cache.

Test cases from the models
--------------------------

Each case below comes from a counterexample or a race that the models cover.
The expected outcome holds for the fixed design.

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
     - expected outcome
   * - unique grant after invalidation
     - A and B hold X in SC. A sends ReadUnique X (or CleanUnique X).
     - A's CompData_UC (or Comp) leaves only after B's SnpResp_I reaches the
       home. A then writes X and Y, and B, reading Y then X, never sees new Y
       with old X.
   * - forward after other holders
     - A holds X in SD, B in SC. C sends ReadUnique X.
     - SnpUnique to B first, and SnpUniqueFwd to A only after B's response.
       C gets CompData_UD_PD from A, and B is in I by then.
   * - back-invalidation against ReadUnique
     - A holds X in SC, and X and Y share a full filter set. B sends
       ReadShared Y, and A sends ReadUnique X at once.
     - A's request sleeps until the back-invalidation of X completes. A
       answers SnpCleanInvalid with SnpResp_I and then gets CompData_UC with
       the last written value. A never sees Comp.
   * - CleanUnique after losing the copy
     - A holds X in SC and sends CleanUnique X, and B's ReadUnique X is
       serialized first.
     - A answers the SnpUnique, then gets CompData_UC, not Comp.
   * - writeback against snoop
     - A holds X in UD and sends WriteBackFull X. B's ReadShared X is
       serialized first.
     - A answers SnpRespData_I_PD without forwarding. B gets the dirty value.
       A's CompDBIDResp follows, its CopyBack carries state I and is
       discarded.
   * - isolated dirty owner
     - A holds X in UD after a store. A goes silent, and B sends ReadUnique X.
     - The proxy answers SnpResp_I with the isolated flag. B gets X poisoned,
       and X stays poisoned in the system cache until fully written.
   * - isolation mid-forward
     - A holds X in UC. B sends ReadShared X, and A is isolated after its
       first forwarded beat.
     - B gets exactly two beats, the second poisoned, and one completion. The
       home gets SnpRespFwded_I with the isolated flag and sends no CompData.
   * - isolation with unused grants
     - A's request is retried and its PCrdGrant delivered, and A is isolated
       before it resends. A second retried request of A's is still queued.
     - The unused grant is returned with PCrdReturn, the later grant is
       returned at once, and the tracker entries are free again.
   * - PCrdGrant before RetryAck
     - Delay A's RetryAck behind the PCrdGrant for the same request.
     - A keeps the credit and resends with AllowRetry clear when the
       RetryAck arrives. Exactly one completion follows.
   * - back-invalidation data and fill
     - X (dirty in a cluster) and Y share a full filter set. Send ReadShared
       Y, which misses the system cache.
     - The dirty data of X goes to a victim buffer entry reserved at the
       decision, Y's fill goes to the entry slot, and a later read of X
       returns the dirty value. With no victim buffer entry free, the pass
       replays.
   * - busy victim
     - V is in the system cache and an entry for V is active. A fill for W in
       the same set needs a way.
     - V is not chosen. The fill pass replays until V is free, then evicts.
   * - read after eviction
     - V is dirty in the system cache. A fill for W in V's set evicts V to the
       victim buffer, and a ReadShared V arrives before the victim's write is
       accepted by the memory port.
     - The read is served from the victim buffer (or waits for the write) and
       returns the dirty value.
   * - unique grant on a hit
     - X is in the system cache and shared by a cluster. Send ReadUnique X.
     - CompData_UC leaves on the snoop-completion pass, after the SnpUnique
       response, with data read on that pass.

What was run
------------

``model/run.sh`` runs twelve checks. After the isolate scenario was split and
the three rebuild scenarios were added, isolate, exit and the three rebuild
scenarios were each built and run on two threads with the shipped constants,
with the results above. Of the scenarios whose flows the change touched,
rebuild and atomic were run again and pass (see the formal proofs notes).
Stash-isolate searched all 960,006 states with no error but its liveness
check had not finished when the 300 s limit stopped it, on a machine running
many other jobs (it took 183 s in an earlier run), so that run fails the
limit. Stash and exclusive were not run again, and neither were collide and
the pipeline model. The whole of ``make model`` was not run in one go. Each fix-off counterexample above was
produced on a copy of the model with one constant changed. The full message
model (both lines open to all requesters, with isolation) was not run to
completion.
