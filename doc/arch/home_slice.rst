Home slice
----------

A slice is a tracker of request entries feeding one pipeline that reads the
snoop filter and the system cache tags in parallel, decides, and writes both
back at fixed stages. Everything that waits for the network (snoop answers,
memory fills, write data, CompAck) waits in the entry, and the entry comes
back to the pipeline as a new pass when the event arrives. No unit blocks on
another: REQ ingress allocates or retries, the snoop engine and the memory
request unit work from per-entry flags, and all data lands in slots reserved
before it is asked for.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``lse_hn_slice``
     - ingress registers, parity checks, credit grants, egress arbitration and
       credit counters, configuration page, unit registers (``lse_hn_regs``)
   * - ``lse_hn_tracker``
     - entry state, allocation, wait chains, retirement, entry responses
   * - ``lse_hn_retry``
     - QoS class counts, admission, grant queues, RetryAck and PCrdGrant
   * - ``lse_hn_cam``
     - line and victim CAM, tail bits and next pointers of the wait chains
   * - ``lse_hn_pipe``, ``lse_hn_decide``
     - pass arbiter, arrays, decision, victim check, hit data queue
   * - ``lse_hn_snoop``
     - SNP issue, response collection, forward ordering
   * - ``lse_hn_data``
     - data slots, fills, write data, CompData and write data senders
   * - ``lse_hn_mem``
     - ReadNoSnp and WriteNoSnpFull towards the memory ports, home address
       map, per-port limits
   * - ``lse_hn_vb``
     - eight-entry victim buffer for dirty back-invalidation data
   * - ``lse_hn_arb``
     - round-robin arbiter on prefix ORs, used for the pass, snoop and memory
       job choices
   * - ``lse_hn_chk``
     - bound checker (``lse_hn_bind``)

Entries and slots
~~~~~~~~~~~~~~~~~

The tracker has ``TrackerEntries`` entries (64, and 4 or 8 in proof and
smoke runs). The last entry is kept for maintenance work and never takes a
request. The entry index is the DBID of every response and the TxnID of
every snoop and memory request, so an answer finds its entry without a
search. Snoop TxnIDs carry bit 6 set for a back-invalidation, and memory
TxnIDs are slot numbers, where slots 0 to ``TrackerEntries - 1`` are the
entries and the next eight are the victim buffer.

Slot data lives in two ``lse_ram_1r1w`` arrays, one per DAT beat, each
``TrackerEntries + 8`` words of 261 bits (data, four poison bits and an error
flag). DAT ingress writes one beat per cycle. The sender reads one beat per
cycle for CompData or write data, and an install pass reads both beats at
once at L+3, taking the read ports from the sender for that cycle.

DAT flits wait in a four-deep queue behind the ingress register, and the
credit of a beat goes back when it leaves the queue. The head leaves at once
unless:

- it is write data with some byte enables clear. The beat is merged over the
  slot: the slot beat is read (ahead of the sender, behind an install read),
  registered, merged byte by byte and written, three cycles in all. Poison of a
  granule that is partly written is the OR of the old and new poison.
- a cache line copy into a slot is written in that cycle (it takes both write
  ports), or a copy into the head's own slot is still on its way.

Every consumer of DAT (snoop engine, fill and write data counters, error
record) sees a beat only when it leaves the queue, so a completion pass never
reads a slot before its data is written.

Admission and retry
~~~~~~~~~~~~~~~~~~~

The REQ queue is four flits deep and its storage is the ingress register. Its
head is decided in the cycle it appears: PCrdReturn releases a grant,
anything else is admitted or answered with RetryAck. The free entry is chosen
a cycle ahead by a priority encoder on the registered free vector.

Each class *c* (``qos[3:2]``) counts entries held (``used``) and grants
outstanding (``granted``). Its shortfall is ``min - used - granted`` when
positive. With ``avail = free - Σ granted``, a class fits when ``avail`` is
greater than the sum of the other classes' shortfalls.

The sums take most of a cycle, so they are computed from the registered
counters and compared a cycle ahead against the margins needed for 0, 1 and 2
more entries. In the decision cycle the slice picks the flag that covers the
events of the previous cycle that the sums did not see: a fresh admission and
a grant for the fit test, any admission and a RetryAck for the admission
test. PCrdReturn and retirements never lower a margin and are not counted, so
the test is exact in a cycle after no such event and one entry stricter per
event otherwise. The "below its minimum" flag that orders
the grant classes is a cycle old, which changes only the order.

- A class has at most ``GrantLimit`` PCrdGrants outstanding (one eighth of
  the tracker, 8 with 64 entries, and 1 below 16 entries). Its held back
  count is the smaller of the grants it still owes and its room under the
  limit (``GrantLimit - granted``).
- A request with ``allow_retry`` set is admitted only while ``avail`` is
  greater than the other classes' shortfall plus the held back count of every
  class. Every grant the limit allows can therefore still be sent, and a fresh
  request never takes the entry of the next grant.
- A request with ``allow_retry`` clear uses one grant of its class.
- A retried requester is pushed into its class queue once, with a count of
  grants owed. Each cycle with room in the RSP queue, one grant goes to the
  highest class below its minimum that has waiters, fits and is under its
  limit, otherwise to the highest such class regardless of the minimum. The
  head is popped and pushed back to the tail while it is still owed grants.
- A grant goes before a RetryAck. A request that would be retried while a
  grant is ready waits one cycle at the head of the REQ queue.

The first version admitted a fresh request only while no class had waiters,
and let a RetryAck block the grant of that cycle. Under load every new request
was then retried while grants could not leave, and the tracker held about 5
entries with the RSP queue full of RetryAcks (0.40 requests per cycle).

The second version held back an entry for every owed grant, with no limit.
When four clusters kept 64 reads each in flight against two slices, the
opening burst left one slice with about 56 entries reserved by grants whose
resends sat in the cluster queues behind a full REQ path. Every fresh request
was retried because the owed grants exceeded the free entries, so the slice
stayed in that state at 0.38 passes per cycle with 8 valid entries, and the
small build fell to 0.557 lines per cycle. With the limit, at most 8 entries
per class wait for resends and the rest are open to fresh requests, so
RetryAcks are only sent while the free entries are down to those held back. A waiter still gets its
grant in queue order, because the held back entries cover every grant the
limit allows and each resend or PCrdReturn makes room for the next one. A
request retried under load now waits longer for its grant (the queue drains
at up to ``GrantLimit`` grants per resend round trip), which we accept in
return for a full tracker.

Reset minimums are 4 per class with 32 entries or more, and 0 below that,
because four classes of four would not fit a small tracker.

Point of serialization
~~~~~~~~~~~~~~~~~~~~~~

``lse_hn_cam`` holds every entry's line, a tail bit per entry and a next
pointer. An admitted request is compared with the tail of every valid entry,
the victim line of every entry that holds one, the victim buffer lines and the
two victim checks in flight in the pipeline (L+6 and L+7). The outcome is one
of:

- match on a tail: the request sleeps behind it and becomes the new tail,
- match on a victim buffer line: blocked until that entry frees,
- match on an entry's victim: blocked until the victim is released, and moved
  to the victim buffer entry if the back-invalidation returned dirty data,
- no match: a first pass is requested.

A retiring entry wakes its successor. One entry retires per cycle, and a
request that matches the tail retiring in the same cycle does not sleep.
Only the owner of a line (not sleeping, not blocked) ever has a pass, so one
transaction per line is active.

Wide arbiters
~~~~~~~~~~~~~

The pass arbiter (128 requests in both builds), the snoop entry choice (64)
and the memory job choices (64 reads, 72 writes) use ``lse_hn_arb``. It gives
the same grants as the common round-robin arbiter, but finds the lowest
request with a log-depth prefix OR instead of an increment, whose carry chain
was the slowest part of these paths. A random comparison of the two at 72
and 128 requests (20,000 cycles each) found no difference.

Pipeline
~~~~~~~~

Cycle numbers are those of the arrays, with L the lookup cycle.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - cycle
     - action
   * - A
     - round-robin arbiter over ``2 x TrackerEntries`` requests (entry passes,
       then victim passes), the winner's fields are muxed into the issue
       register. Requests of the bank that the pass now in L+5 writes back
       are left out, because that bank is busy in the next lookup cycle.
   * - L
     - hazard check, then lookup of the filter, the tags and both pseudo-LRU
       files in the same cycle. A held pass is dropped and arbitrates again.
   * - L+3
     - slot read for passes that may install a line
   * - L+4
     - decision (``lse_hn_decide``) from the filter and tag results. On a tag
       hit the data array is read at once. Victim masks go to the pseudo-LRU.
   * - L+5
     - action register, applied by the tracker, snoop engine, data unit,
       memory unit and victim buffer. Filter and tag write-back, data array
       write of an install, pseudo-LRU touches.
   * - L+6
     - filter victim line registered and compared with the CAM
   * - L+7
     - victim claimed or excluded. Data array result enters the hit queue, or
       is written into the entry's slot for a line copy.
   * - L+8, L+9
     - the two hit beats leave through the DAT egress register

A pass is held at L while:

- any array is still sweeping,
- the filter or tag bank of its set is busy,
- a pass in L+1 to L+5 has the same set (the arrays have no bypass, and L+6
  is covered by ``bank_busy``),
- the pass two cycles ahead may install a line in the same bank, because its
  data write at L+5 makes the bank busy in this pass's data read cycle.

A pass is replayed (its entry requests the same pass again) when:

- the filter misses, the set is full and the entry has no claimed victim. The
  pass only asks the pseudo-LRU for a victim, excluding the entry's excluded
  ways and lost, rebuild-pending and double-error ways. At L+7 a busy victim
  is added to the exclusions and a free one is claimed into the CAM. When no
  way is left the exclusions are cleared.
- a claimed victim has an owner and no victim buffer entry is free,
- a hit needs the hit queue and it has no room for one more line.

Throughput
~~~~~~~~~~

We measured the pass rate on the verification bench's throughput run (four
clusters, 32 random lines each, ReadShared and Evict, no backpressure) with a
probe of the tracker and pipeline. The first version reached 0.40 completed
requests per cycle with the tracker almost empty, because of the retry rule
above. With the admission fix the tracker held about 47 entries, 38 of them
waiting for a pass, and the pipeline issued 0.80 passes per cycle, limited by
passes held on ``bank_busy`` (a write-back at L+6 of the pass one ahead in
the same bank, about one in four with random sets). Leaving those requests out
at arbitration raised the issue rate to 0.98 and the completed rate to 0.90
requests per cycle (0.45 ReadShared lines per cycle).

Hit latency
~~~~~~~~~~~

Counted from the REQ ingress register (T0): allocation at T0, arbitration at
T1, lookup at T2, decision and data read at T6, corrected line at T9, hit queue
at T10 and the first beat in the DAT egress register at T11. The smoke test
measures 11 cycles for a ReadShared hit in an idle slice.

Decisions
~~~~~~~~~

The first pass decides from the filter entry of the line with the requester's
own presence bit dropped (it may have dropped the line silently). "Owner"
below is an owner other than the requester, "holders" are the other presence
bits and the owner. "Home data" means CompData straight from the data array
on a tag hit, and otherwise a ReadNoSnp into the entry's slot, CompData from
the slot and an install pass once the fill is in.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - request
     - filter
     - first pass
   * - ReadShared, ReadClean, ReadNotSharedDirty
     - owner
     - SnpSharedFwd, SnpCleanFwd or SnpNotSharedDirtyFwd to the owner,
       completion pass
   * - 
     - other holders
     - home data SC
   * - 
     - none
     - home data UC, requester becomes unique owner
   * - ReadUnique
     - none
     - home data UC
   * - 
     - owner is the only holder
     - SnpUniqueFwd, completion pass
   * - 
     - otherwise
     - SnpUnique to the holders except the owner, SnpUniqueFwd to the owner
       once they have answered, completion pass
   * - CleanUnique
     - no holders
     - Comp UC
   * - 
     - holders
     - SnpCleanInvalid to the holders, completion pass
   * - CleanUnique, requester not present
     - 
     - runs as ReadUnique, but without a forward: SnpUnique to every holder
       including the owner, then CompData UC from the slot and dirty data to
       memory, because the requester may only get CompData UC
   * - ReadOnce
     - owner
     - SnpOnceFwd, completion pass
   * - 
     - no owner
     - home data I
   * - ReadNoSnp
     - 
     - home data UC
   * - WriteUniqueFull
     - holders
     - SnpMakeInvalid to the holders, completion pass
   * - 
     - none
     - CompDBIDResp
   * - WriteUniquePtl
     - holders
     - SnpCleanInvalid to the holders, completion pass
   * - 
     - none
     - partial write base (below)
   * - WriteBackPtl, WriteNoSnpPtl
     - 
     - partial write base
   * - WriteBackFull, WriteCleanFull, WriteEvictFull, WriteNoSnpFull
     - 
     - CompDBIDResp
   * - MakeUnique
     - no holders
     - Comp UC
   * - 
     - holders
     - SnpMakeInvalid to the holders, completion pass
   * - CleanShared
     - owner
     - SnpCleanShared to the owner, completion pass
   * - 
     - no owner
     - clean and Comp (below)
   * - CleanInvalid, MakeInvalid
     - holders or requester present
     - SnpCleanInvalid or SnpMakeInvalid to all of them, completion pass
   * - 
     - none
     - clean or drop, and Comp
   * - Evict
     - 
     - Comp, requester's presence bit dropped
   * - anything else
     - 
     - NDERR (see the interface specification)

Requests that add the requester to the filter and miss in it take a free way,
or a claimed victim way whose holders are sent SnpCleanInvalid. If the victim
has an owner, a victim buffer entry is reserved at the same time for the data
that may return.

The completion pass runs once every snoop answer is in. It rewrites the
filter entry with every holder that answered I removed and the requester
added, and then:

- the owner forwarded the data: nothing more,
- snoop data is in the slot: CompData from the slot (UD_PD for ReadUnique
  when the data is dirty). Dirty data under ReadShared, ReadOnce or
  CleanUnique is written to memory and the cache copy of the line dropped.
  This includes dirty data passed with a forward (SnpRespDataFwded with
  SC_PD), where the owner has already sent the CompData.
- otherwise: home data,
- CleanUnique and MakeUnique: Comp UC, WriteUniqueFull: CompDBIDResp,
  WriteUniquePtl: CompDBIDResp when snoop data is in the slot, otherwise the
  partial write base.
- CleanShared: the owner keeps its copy, marked clean. CleanInvalid and
  MakeInvalid: the filter entry is cleared.

Partial writes need the current line in the slot before the write data
arrives. The base is, in order: snoop data already in the slot, the system
cache copy (a line copy, read at L+4 and written into the slot at L+7, with
CompDBIDResp from the same pass), or a ReadNoSnp fill whose install pass sends
the CompDBIDResp instead of installing. The write data is merged into the slot
by byte enable, and the write data pass then runs as for the full opcode.

For the cache maintenance requests, dirty snoop data goes to memory from the
slot and drops the cache copy. Without snoop data, a dirty cache copy is
copied into the slot and written to memory, and the cache keeps it clean
(CleanShared) or drops it (CleanInvalid). MakeInvalid drops the cache copy
without writing it. The Comp leaves in the pass that issues the memory write,
and the entry stays active until the memory port has taken the data, so every
later request to the line sees memory updated.

The write data pass runs when both beats are in. A CopyBack counts only while
the filter still shows the writer, which resolves the race with a snoop that
took the line first. Dirty WriteBackFull data and WriteEvictFull data are
installed in the cache (the hit way, else an invalid or clean victim way) and
written to memory when no way can take them. WriteCleanFull, WriteNoSnpFull
and WriteUniqueFull data go to memory and the cache copy is dropped.

The cache is non-inclusive. A cache copy may be stale only while the filter
shows an owner, and the home never uses its copy then. Dirty data that the
home sends to memory drops the cache copy in the same pass, and a
back-invalidation that returned dirty data runs a victim pass on its line
before the victim is released.

Victims
~~~~~~~

Filter victims are never a busy line. The victim is compared with every
entry's line, every claimed victim and the victim buffer, and with the
request allocated in the same cycle. The entry then holds the victim in the
CAM until every back-invalidation answer is in.

System cache victims are chosen among invalid and clean ways only, and
without the CAM check. A clean way holds nothing that memory lacks, and every
pass that uses cache data reads the tags and the data in the same pass, so
dropping a clean copy from under an active entry only turns its next pass
into a miss. Dirty ways are never victims. When a set has no clean way the
install is skipped and dirty data goes to memory.

Snoop engine
~~~~~~~~~~~~

Per entry, the engine keeps a to-send and an awaited vector for the line and
another pair for the victim. An arbiter picks an entry a cycle ahead, the
next stage takes its lowest pending cluster and registers one SNP flit, so
one snoop leaves per cycle. The arbiter sees registered "has a snoop to send"
flags. An entry whose last snoop has just left can therefore be picked once
more, and the cycle is lost when its vector is found empty. Answers clear the awaited bit (data answers on
their second beat). The outcome per entry (clusters that answered I, a holder
that answered SD, forwarded, data in the slot, data dirty) is read by the
completion pass. A SnpUniqueFwd that waits for the other holders is queued
when the awaited vector empties.

Memory requests
~~~~~~~~~~~~~~~

Reads are issued only for an entry's own slot. Writes come from an entry's
slot or a victim buffer entry. Reads and writes have their own round-robin
arbiter and take turns. Both request vectors are registered with the job
picked in the same cycle already removed. The home address map takes two
cycles, and the job is sent if its port is below its limit, otherwise it
returns to its flag. The last beat of a fill lowers its port's read count a
cycle after it leaves the DAT queue, which can delay the next read by a
cycle. Reads count from REQ to the second
CompData beat, writes from REQ to CompDBIDResp, after which the write data is
sent from the slot. Reset limits are 64 and 32 divided by the slice count.

Errors
~~~~~~

REQ, RSP and DAT headers are checked at ingress and recorded as uncontainable,
and bad data bytes poison their granule and are recorded as deferred. A fill
with DERR keeps its poison and is returned with DERR. Unknown RSP and DAT
opcodes, SNP flits and a request without allow_retry that finds no grant are
recorded as protocol errors (uncontainable).

Array errors are not handled yet. The decision treats a double-bit tag as an
invalid way and ignores single-bit flags, so corrected rows are not written
back, nothing is counted in the error record and double-bit data errors
travel only as the poison the data array adds. A line copy carries that
poison into the slot.

Verification
~~~~~~~~~~~~

``dv/hn/smoke`` holds directed and random tests with four cluster models and
a memory model written from the home protocol model's requester rules. Each
received line is compared with the last value stored, copies are checked for
one unique or dirty holder every cycle, and the home's copy of every line
without a dirty holder is read back with ReadNoSnp at the end. The bound
checker and the array checkers are active. ``make test-hn-smoke`` runs the
list below on the simulator and the first run again on Verilator.

Partial writes use byte enables that cover one half of every granule, so the
expected merged value is computed in the testbench from the old value and the
write data. The partial write test covers the three bases (memory, a dirty
cache line, dirty snoop data of a UD owner) and WriteBackPtl after MakeUnique.
The maintenance test covers MakeUnique with two sharers, CleanShared of a
dirty owner and of a dirty cache line, CleanInvalid of a dirty owner and
MakeInvalid of two sharers, each checked against the memory model.

.. list-table::
   :header-rows: 1

   * - run
     - contents
     - result
   * - ``hn_smoke_all``
     - read paths with forwarding, writes, Evict, writeback race, 400 random
       operations on four lines, 20 lines in one filter set, hit latency,
       partial writes, MakeUnique, cache maintenance, the model cases and
       the top-level cases
     - 15,257 passed, 0 failed (Verilator 15,203, 0 failed)
   * - ``hn_smoke_random_2``
     - 3,000 random operations, seed 2
     - 10,830 passed, 0 failed
   * - ``hn_smoke_retry``
     - 8 entries, 2,000 random operations with RetryAck and PCrdGrant
     - 8,459 passed, 0 failed
   * - ``hn_smoke_small_filter``
     - 4 filter sets, every test, so most fills evict a filter way
     - 15,790 passed, 0 failed
   * - ``hn_smoke_replace``
     - 16 fills and 80 reads in a fixed random order of 20 lines of one
       cache set, each hit or miss checked against a reference pseudo-LRU
     - 7,852 passed, 0 failed
   * - ``hn_smoke_victim_race``
     - a request to a filter victim line at 49 offsets around the victim's
       release, one of them in the release cycle
     - 9,868 passed, 0 failed

The top-level group covers two failures seen at the top level: dirty data
passed to the home with a forward (SnpRespDataFwded SC_PD) must reach memory,
and a CleanUnique that lost its copy to a dirty owner must get CompData UC
with the dirty line written to memory. Both tests fail on the previous
decision logic and pass now.

The replacement run checks that only installs and hits that send data touch
the cache pseudo-LRU, so an extra touch on a miss or an Evict changes which
line a later miss replaces. The victim race run checks that a request whose
line is a victim being released (without the victim buffer) in its
allocation cycle does not wait for that victim, because a wait begun in the
release cycle would never be woken. The testbench counts the allocations that
meet a release and fails when none did. Both runs were added to catch
mutants 28 and 29 of the mutation list, and ``mutate.py run --unit hn``
reports both killed. Mutant 32 (the free entry search in the tracker started
two entries past the end) survives. Its extra indices read past the free
vector, which simulation returns as unknown or zero, so no simulation test
can catch it.

The slice testbench in ``dv/hn`` was run with seed 1. ``make test-hn`` (17
tests, each on the simulator and on Verilator) passes all 34 runs.
``make test-hn-all`` with its list of that time (16 tests of the small build
and the random test of the large build, each on both) passes all 34 runs,
among them ``throughput`` at 0.903 passes per cycle and ``hit_latency`` at 12
cycles.

Timing
~~~~~~

We synthesized the slice at the sizes of both builds (ASAP7 slow corner,
3.125 ns, fan-out wire load, before repair) after the changes above.

.. list-table::
   :header-rows: 1

   * - build
     - worst setup slack
     - worst path
   * - small (512 cache sets, 2 memory ports)
     - +90.6 ps
     - snoop entry choice, from the arbiter pointer
   * - large
     - +118.8 ps
     - pass arbiter, from the write-back bank to the issue register

After the PCrdGrant limit the small slice was synthesized again and meets
the clock with +54.5 ps (worst path from the snoop engine into the pass
request flags). No retry path is among its 200 worst ends. The large slice
was not run again.

Before the changes the slice missed by 99.2 ps (small) and 190.3 ps (large).
The failing paths were the class sums of the admission feeding the grant
queues and the free entry choice, the snoop entry choice behind the
reduction of its vectors, the memory read counters behind the DAT queue head,
and the wide arbiters. Each was cut as described in its section, without
changing the clock.

Model cases
~~~~~~~~~~~

We checked the slice against every decision of the two Murphi models and
each row of their test list. The table gives what the slice does and where it
is tested. "models" and "toplevel" are groups of ``hn_smoke_all`` (also run
alone with ``+test=models`` or ``+test=toplevel``). In the directed tests a
cluster's snoop answers can be held back by the testbench, and each test
checks for 80 cycles that nothing the rule forbids leaves the slice before
they are released.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - case
     - slice
     - test
   * - unique grant after invalidation
     - unique completion only after every invalidating answer
     - models: ReadUnique and CleanUnique with the sharer's answer held
   * - forward after other holders
     - SnpUnique to the sharers, SnpUniqueFwd when they have answered
     - models: SD owner, SC sharer held, no snoop to the owner meanwhile
   * - back-invalidation against ReadUnique
     - the request is blocked on the entry's victim line until released
     - no directed test, because the filter victim cannot be aimed from the
       testbench (the filter eviction test and the random runs cover it)
   * - CleanUnique after losing the copy
     - runs as ReadUnique without a forward (see Decisions)
     - models (clean copies) and toplevel (dirty owner)
   * - writeback against snoop
     - CopyBack counted only while the filter shows the writer
     - ``race``
   * - isolated dirty owner, isolation mid-forward, isolation with unused
       grants
     - not built (isolation)
     - none
   * - PCrdGrant before RetryAck
     - grants and RetryAcks leave in either order
     - the retry run's cluster models accept both orders, no directed test
   * - back-invalidation data and fill
     - victim buffer entry reserved at the decision, replay when none is free
     - ``sfevict`` and the small filter run; the replay is not aimed at
   * - busy victim
     - filter victims are compared with the CAM and replayed. System cache
       victims are clean ways chosen without the compare (see Victims).
     - filter only, through ``sfevict``
   * - read after eviction
     - the victim buffer holds back-invalidation data only, and a miss looks
       in it. Dirty cache victims are not built, so the cache case cannot
       arise.
     - none for the cache case
   * - unique grant on a hit
     - CompData UC from the data read on the completion pass
     - models: two sharers, one answer held, no memory read

The model's busy-victim rule is stricter than the slice for the system
cache. A clean way holds nothing that memory lacks, and every pass that uses
cache data reads tag and data in the same pass, so dropping a clean copy
under an active entry only turns its next pass into a miss. The rule becomes
necessary with dirty cache victims, which are not built.

Not built yet
~~~~~~~~~~~~~

- Atomics, exclusives, stash requests and DVM (answered as the specification
  says), LOST ways and rebuild by broadcast, the maintenance entry's
  transactions, the scrubber, way partitions, the isolation purge
  (``hn_cp_purge_busy`` is always low) and isolated-owner poisoning.
- Array error handling: correction write-back, error records and counts for
  array errors, the classes of double-bit tag errors, and LOST filter ways
  with their broadcast snoop and rebuild (see Errors). Array errors are not
  yet recorded under any class either.
- Dirty system cache victims: dirty ways are still never chosen, the CAM
  compare of system cache victims and its replay are missing, the victim
  buffer takes only back-invalidation data, and dirty snoop data that the
  home keeps goes to memory, not to the cache.
- A snoop answer with partial data (SnpRespDataPtl) is written as a full line.
