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
     - the three sides below, error record, configuration page and unit
       registers (``lse_hn_regs``)
   * - ``lse_hn_channels``
     - ingress registers and queues, parity checks, RSP and DAT decode, credit
       grants, egress arbitration and credit counters
   * - ``lse_hn_req_side``
     - tracker, pipeline, far atomics, walker, snoop engine and their
       connections
   * - ``lse_hn_mem_side``
     - data unit, memory requests and victim buffer
   * - ``lse_hn_tracker``
     - entry state, allocation, wait chains, retirement, entry responses
   * - ``lse_hn_retry``
     - QoS class counts, admission, grant queues, RetryAck and PCrdGrant
   * - ``lse_hn_cam``
     - line and victim CAM, tail bits and next pointers of the wait chains
   * - ``lse_hn_pipe``
     - pass arbiter (``lse_hn_pipe_issue``), arrays, data side
       (``lse_hn_pipe_data``)
   * - ``lse_hn_pipe_decide``, ``lse_hn_decide``
     - decision at L+4, walker and rebuild passes, array write-back and victim
       check (``lse_hn_pipe_wb``)
   * - ``lse_hn_pipe_victim``
     - cache and filter pseudo-LRU, way partitions and exclusive monitor
       (``lse_hn_pipe_excl``)
   * - ``lse_hn_snoop``
     - SNP issue, response collection, forward ordering
   * - ``lse_hn_data``
     - data slots, fills, write data, CompData and write data senders
   * - ``lse_hn_mem``
     - ReadNoSnp and WriteNoSnpFull towards the memory ports, home address
       map, per-port limits
   * - ``lse_hn_vb``
     - eight-entry victim buffer for dirty back-invalidation data and dirty
       system cache victims
   * - ``lse_hn_errors``
     - array error events and the queue of corrected data lines
   * - ``lse_hn_walk``, ``lse_hn_purge``
     - background walker (filter purge, LOST release, patrol scrub) and the
       purge decision
   * - ``lse_hn_vpoison``
     - back-invalidations whose owner was isolated before it answered
   * - ``lse_hn_rebuild``, ``lse_hn_decide_rebuild``
     - filter line waiting for a rebuild, and the passes of the maintenance
       entry that rebuild it
   * - ``lse_hn_pipe_out``
     - hit data queue and line copies into slots, L+5 to L+7
   * - ``lse_hn_arb``
     - round-robin arbiter on prefix ORs, used for the pass, snoop and memory
       job choices
   * - ``lse_hn_chk``
     - bound checker (``lse_hn_bind``)

Entries and slots
~~~~~~~~~~~~~~~~~

The tracker has ``TrackerEntries`` entries (64, and 4 or 8 in proof and
smoke runs). The last entry is kept for maintenance work and never takes a
request. The walker's passes carry its number, and the purge's poison writes
use its slot. A filter rebuild allocates it like a request, in the CAM and
with its own passes, and counts in no QoS class. The two uses take turns.
The entry index is the DBID of every response and the TxnID of
every snoop and memory request, so an answer finds its entry without a
search. Snoop TxnIDs carry bit 6 set for a back-invalidation, and memory
TxnIDs are slot numbers, where slots 0 to ``TrackerEntries - 1`` are the
entries and the next ``VbEntries`` (eight) are the victim buffer.

Slot data lives in two ``lse_ram_1r1w`` arrays, one per DAT beat, each
``TrackerEntries + VbEntries`` words of 261 bits (data, four poison bits and
an error flag). DAT ingress writes one beat per cycle. The sender reads one beat per
cycle for CompData or write data, and an install pass reads both beats at
once at L+3, taking the read ports from the sender for that cycle.

DAT flits enter a four-deep queue straight from the link, and the credit of
a beat goes back when it leaves the queue. As in the REQ queue, the head is a
register, so a beat reaches it in the cycle after it is on the link and the
units that read it start from a flop. There is no register ahead of the
queue, because it would make the credit loop five cycles and four credits
would then carry only four beats in five, which slowed memory fills when a
memory port sent one slice several beats in a row. The head leaves at once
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
head is a register of its own, loaded straight from the port while the places
behind it are empty, and it is decided in the cycle it appears: PCrdReturn releases a grant,
anything else is admitted or answered with RetryAck. The free entry is chosen
a cycle ahead by a priority encoder on the registered free vector.

Each class *c* (``qos[3:2]``, or ``pcrd_type`` for a PCrdReturn) counts
entries held (``used``) and grants outstanding (``granted``). Its shortfall is
``min - used - granted`` when positive. With ``avail = free - Σ granted``, a
class fits when ``avail`` is greater than the sum of the other classes'
shortfalls.

The sums take most of a cycle, so they are computed from the registered
counters and compared a cycle ahead against the margins needed for 0, 1 and 2
more entries. In the decision cycle the slice picks the flag that covers the
events of the previous cycle that the sums did not see: a fresh admission and
a grant for the fit test, any admission and a RetryAck for the admission
test. PCrdReturn and retirements never lower a margin and are not counted, so
the test is exact in a cycle after no such event and one entry stricter per
event otherwise. The reserve test below takes one spare only when the
previous cycle's request was of the same class and lowered its margin (a
fresh admission, or a RetryAck or credit admission that raised its held back
count). The test is therefore exact for back-to-back requests, whatever their
classes. The "below its minimum" flag that orders the grant classes is a
cycle old, which changes only the order.

- A class has at most ``GrantLimit`` PCrdGrants outstanding (one eighth of
  the tracker, 8 with 64 entries, and 1 below 16 entries). Its held back
  count is the smaller of the grants it still owes and its room under the
  limit (``GrantLimit - granted``).
- A request with ``allow_retry`` set is admitted while ``avail`` is
  greater than the other classes' shortfall plus the held back count of every
  class. Every grant the limit allows can therefore still be sent, and a fresh
  request never takes the entry of the next grant.
- A request with ``allow_retry`` set of a class below its minimum is also
  admitted while its shortfall is greater than its own class's held back
  count and ``avail`` covers the sum of all shortfalls (the reserve test).
  Taking a reserved entry lowers ``avail`` and the class's shortfall
  together, so no other class's margin moves and no other waiter loses its
  entry. Only the class's own waiters must still be covered. With the
  shortfalls covered, a class that is still short has an entry that no
  grant holds, so the reserve test needs no free-entry margin of its own.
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

The held back count alone is not enough for a class below its minimum. When
one class has filled every entry beyond the other classes' minimums and is
owed grants, its grants cannot be sent until the short classes reach their
minimums, yet they would be charged against those classes and every request
of theirs retried. With ``avail`` equal to the sum of the shortfalls, a
short class's margin is its own shortfall, so the reserve test compares it
with the class's own waiters only. The reserve flags are two comparisons per
class in the stage a cycle ahead. Each class's spare is registered at the end
of the decision cycle, so the next decision only selects a flag and ORs it
with the fresh flag.

Reset minimums are 4 per class with 32 entries or more, and 0 below that,
because four classes of four would not fit a small tracker.

Point of serialization
~~~~~~~~~~~~~~~~~~~~~~

``lse_hn_cam`` holds every entry's line, a tail bit per entry and a next
pointer. An admitted request is compared with the tail of every valid entry,
the victim line that every entry has claimed or reserved, the victim buffer
lines and the claim made at L+7 in the same cycle. The outcome is one of:

- match on a tail: the request sleeps behind it and becomes the new tail,
- match on a victim buffer line: blocked until that entry frees,
- match on an entry's victim: blocked until the victim is released, and moved
  to the victim buffer entry if the back-invalidation returned dirty data,
- match on a reservation: blocked until the reservation ends, or until the
  victim is released if the reserving entry claims the line,
- no match: a first pass is requested.

A victim check still at L+6 does not block the request. The request makes
that check find the line busy, so the claim would never come.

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
       files in the same cycle. A held pass is dropped and arbitrates again,
       but one dropped before keeps the issue register and the arbiter waits
       until it issues.
   * - L+3
     - slot read for passes that may install a line. The cache pseudo-LRU
       chooses the way that a dirty eviction would take, from this cycle's
       tag flags.
   * - L+4
     - decision (``lse_hn_decide``) from the filter and tag results. The data
       array is read at once on a tag hit, and on a tag miss of an install
       whose chosen way is dirty, with address and enable from the lookup
       alone. Victim masks go to the pseudo-LRU.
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
     - the two hit beats leave through the DAT egress register. An atomic's
       result is written into its slot and its CompData enters the hit queue
       at L+8.

A pass is held at L while:

- any array is still sweeping,
- the filter or tag bank of its set is busy,
- a pass in L+1 to L+5 has the same set (the arrays have no bypass, and L+6
  is covered by ``bank_busy``),
- the pass two cycles ahead may install a line in the same bank, because its
  data write at L+5 makes the bank busy in this pass's data read cycle,
- the pass one cycle ahead is an atomic's ALU pass, whose result takes the
  slot write port and the hit queue input of the pass behind it.

A pass is replayed (its entry requests the same pass again) when:

- the filter misses, the set is full and the entry has no claimed victim. The
  pass only asks the pseudo-LRU for a victim, excluding the entry's excluded
  ways and lost, rebuild-pending and double-error ways. At L+7 a busy victim
  is added to the exclusions and a free one is claimed into the CAM. When no
  way is left the exclusions are cleared.
- a claimed victim has an owner and no victim buffer entry is free,
- a hit needs the hit queue and it has no room for one more line.

A victim is busy while a request of its line is active, blocked on a claim or
a victim buffer entry, or allocated at L+6, and while another entry has
claimed or reserved it. Requests asleep, and those blocked on the checking
entry's own reservation, do not count.

An entry that finds its victim busy reserves the line if no entry has claimed
or reserved it and it is the entry's turn. Waiting entries of a set take turns
from the one after the last to reserve, with one pointer for each value of the
low four set bits. New requests to a reserved line block, so the line drains
and the reserving entry's next check succeeds. An entry keeps one
reservation. When the reserved way holds another line, the entry moves its
reservation to that line out of turn, because the line that left was its
turn, and a turn never takes a way that another entry holds. The reservation
ends when the entry claims another line, decides without a victim check or
retires, and when the maintenance entry allocates for its line (a pending
way is never a victim, so the holder would wait for good). The requests
blocked on it then request their first pass.

An entry whose check finds no free victim in a set where another entry holds
a reservation stops replaying its decision. It asks for a pass again when
that reservation ends or the holder's victim is released. Left to replay,
the waiting entries took the ways that the holder's lines freed, and single
requests of a reduced slice waited over 20,000 cycles.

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
   * - AtomicStore, AtomicLoad, AtomicSwap, AtomicCompare
     - holders or requester present
     - operand entry, SnpUnique to all of them, completion pass
   * - 
     - none
     - operand entry, the line into the slot, then the ALU pass
   * - StashOnceUnique, StashOnceShared
     - 
     - stash snoop to a valid target and a completion pass, otherwise Comp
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
  when the data is dirty). Dirty data under ReadShared, ReadOnce, CleanUnique
  or a StashOnce is written to memory and the cache copy of the line dropped.
  This includes dirty data passed with a forward (SnpRespDataFwded with
  SC_PD), where the owner has already sent the CompData.
- otherwise: home data,
- CleanUnique and MakeUnique: Comp UC, WriteUniqueFull: CompDBIDResp,
  WriteUniquePtl: CompDBIDResp when snoop data is in the slot, otherwise the
  partial write base.
- CleanShared: the owner keeps its copy, marked clean. CleanInvalid and
  MakeInvalid: the filter entry is cleared.
- StashOnceUnique and StashOnceShared: Comp I. A target that holds the line
  answers I only when it has a write-back outstanding. It is removed like any
  holder that answered I, except an isolated target, which stays for the
  purge. The requester is not added.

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
took the line first, and only when it carries a state other than I. Dirty
WriteBackFull and WriteBackPtl data and WriteEvictFull data in UC are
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

System cache victims are taken by pseudo-LRU among all ways, invalid ways
first. A dirty victim needs a free victim buffer entry, and while none is
free only clean ways can go (a set with no clean way then skips the install,
and dirty data goes to memory). The install pass reads the dirty victim at
L+4, the cycle before its own data write, and the line is copied into a
victim buffer slot at L+7. The read does not wait for the decision. The
pseudo-LRU walks its tree a cycle early, at L+3, with the tag flags of the
pass and dirty ways allowed, and every install that misses the tags while
the victim buffer has room reads that way when it is dirty. When the decision
then evicts a dirty way, it is the same way that the pseudo-LRU registers at
L+5, which the bound checker asserts. Otherwise the read is dropped, reports
no error and takes no injected error. The victim buffer entry is allocated at L+5 with
the victim's line, so the CAM holds it from then on, and its memory write is
handed to the memory requests a cycle later.

The decision reads the victim buffer's room from a register. It is set when
the free count, less the allocation of this cycle and the one that the pass
now at L+4 makes in the next cycle, leaves at least one entry, so all eight
entries can be in use at once. The late L+4 flag only selects between two
compares made ahead. The write request needs at least
four cycles to leave the slice, so its data is always in the slot before the
CompDBIDResp can ask for it.

Unlike filter victims, cache victims are not compared with the CAM. Instead
every pass compares its line with the victim buffer at L+3, and a pass that
would read or write memory for the line, or install it, while the victim
buffer holds it is replayed until the buffer entry is free, that is, until
the memory port has accepted the write and its data has left. An entry that
loses its cache copy between two passes therefore reads memory only after the
dirty data is there. Requests allocated later are blocked on the buffer entry
by the CAM as before. A pass for the victim line cannot reach L+3 before the
buffer entry is valid, because the same-set hold keeps it six cycles behind
the evicting pass.

A data error found in the victim's read is corrected in the copy and counted,
but the corrected line is not queued for the array, whose way now holds the
new line.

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

Array errors follow the table in the home slice specification. The arrays
report per way and per granule at L+4 (tags, filter) and R+3 (data), and
``lse_hn_errors`` turns them into one event per source and pass, registered
a cycle later.

- A single-bit error in a tag or filter row forces a row write-back at L+5
  with no way enabled, which stores every word corrected. A decision that
  writes a way anyway does the same for the other ways.
- A double-bit tag word is written back as zero (invalid) in the same row
  write. The tag array stores the dirty bit three times (the bit itself and
  two copies above the tag). After a double-bit error it reads the bit clear
  when no copy is set, or when one copy is set and the syndrome differs from
  the constant syndrome of the other two copies flipped. Either reading is
  impossible for a dirty line. The copies cost 32 bits per row, and the check
  is one 7-bit compare per way at L+3.
- A double-bit filter tag word is written back as a LOST way (valid and lost
  set, tag zero).
- A double-bit filter vector word keeps its tag and is written back with the
  rebuild-pending bit (tag word bit 2) set and an empty vector. The first
  pending way that any lookup sees is captured in ``lse_hn_rebuild`` (one
  line), and the maintenance entry rebuilds it (below). A pending way is never
  a victim, and the pipeline also leaves a way out of the victim choice when
  its vector fails in the same pass.
- A data read with an error queues the corrected line, with its poison bits,
  in a four-entry queue. The queue writes it back when no install has the
  data write port and the pass in L+3 does not read that bank in the cycle
  the bank is busy. While the queue is not empty every new pass is held at
  L, and a pass of the same set as a data read in L+5 to L+7 is held as well,
  so no newer write of the way can be overwritten. Should the queue be full
  the line is not written back and the next read finds the error again.

LOST ways
~~~~~~~~~

A way whose tag word failed no longer hits and is never a victim. A pass of
a coherent request (reads, CleanUnique, MakeUnique, WriteUnique and the cache
maintenance requests) that misses every good way of a set with a LOST way
sends SnpCleanInvalid for its line to every cluster but the requester and
sets the entry flag. ReadUnique, CleanUnique, MakeUnique, the cache
maintenance requests and atomics snoop their requester as well, because it
may hold the line in SD, and a CompData from the home must not overwrite its
dirty copy. Atomics differ at the completion pass (home atomics notes).
At the completion pass:

- if a cluster returned dirty data, the line was a lost one, and the first
  LOST way takes its entry. The pass completes as the ordinary completion
  pass with every holder invalidated.
- otherwise the entry decides again. The flag makes the second decision a
  plain miss, because no cluster holds the line any more.

A CopyBack that misses every good way of a set with a LOST way is accepted
unless it carries I, because its writer may hold the lost line. Clean holders
of a lost line are not found this way, so the LOST way stays until software writes
``LOST_RELEASE``. That starts a walk that frees every LOST way, skipping and
revisiting busy sets like the purge.

Filter rebuild
~~~~~~~~~~~~~~

``lse_hn_rebuild`` watches every lookup at L+4 and keeps the line of the
first pending way it sees, including a way whose vector fails in that pass.
When the maintenance entry is free, no poison write of the walker is pending
and the entry's slot has no memory write left, the tracker allocates the
entry for that line instead of the REQ head, which waits one cycle. The CAM
treats it as a request, so it sleeps behind an owner of the line and later
requests sleep behind it. Its passes reach ``lse_hn_decide`` with ``maint``
set, and ``lse_hn_decide_rebuild`` replaces the request decision:

.. list-table::
   :header-rows: 1

   * - pass
     - pending way of the line
     - action
   * - first
     - found
     - SnpCleanInvalid to every cluster, completion pass
   * - first
     - gone
     - none, the entry retires
   * - completion
     - found
     - way freed (tag word zero). Dirty snoop data: replay as an install pass.
       No dirty data while an isolated cluster's purge has not ended
       (``unpurged`` from the walker): all-poison copy into the slot, memory
       write, cache copy dropped
   * - install
     - 
     - slot line installed dirty (the hit way, else an invalid or clean
       victim with a dirty victim to the victim buffer), or written to memory
       when no way can take it

The entry retires when no pass, snoop or memory write is left, which wakes
the next request of the line. While it is valid, ``unit_req`` of its slot is
its own request, and otherwise the walker's poison line. The walker waits for
the entry before a poison pass and before it ends a walk.

A request of the line that reaches the pending way first counts it as a LOST
way of its own line (``lse_hn_decide_lookup``). The pending way is then the
preferred way for ``bcast_take``, and the flagged second decision takes it as
its free way, so either path ends the pending state. Other passes that see
their own line pending use a presence vector of every cluster and no owner,
which for instance makes a ReadShared completion grant SC. A claimed filter
victim whose vector failed after the claim is back-invalidated at every
cluster with a victim buffer entry reserved.

Isolation
~~~~~~~~~

When an owner that the filter shows in UC, UD or SD is isolated and its port
answers without data, the completion pass copies an all-poison line into the
entry's slot (the line copy at L+7 with its data forced), writes it to memory
and drops the cache copy. CompData owed by the home is sent with
``send_zero`` and ``resp_err`` OK. The entry stays active until the memory
port has the write, as for cache maintenance, so later requests read the
poison. A WriteUniquePtl gets the all-poison copy as its partial write base
and no memory write, because its write data pass writes the merged line.

A filter victim whose owner is isolated before it answers the
back-invalidation is handled in the same spirit. ``lse_hn_vpoison`` keeps the
owner of each entry's victim from the decision that starts the
back-invalidation, and an answer from that owner with the isolated flag marks
the victim. The tracker then treats it as a victim that returned dirty data:
the victim pass drops the cache copy and copies an all-poison line into the
victim buffer entry reserved for the owner's data (the line copy at L+7 into
the buffer slot), and the entry is written to memory.

``lse_hn_walk`` holds the purge. A rising ``cp_hn_isolate`` bit is noted as
pending, and a walk takes every pending cluster at its start. The walk issues
one PASS_PURGE per filter set through the pipeline, with the maintenance
entry's number, at the lowest priority, and takes every 16th cycle when it
has waited that long. ``lse_hn_purge`` decides at L+4:

- the set is busy when a valid entry's line maps to it. The compare is made
  for the pass in L+3 and registered, so every entry that made a pass before
  this one is seen. A busy set is recorded in a skip range (lowest and
  highest set) and walked again after the walk.
- ways that name a purged cluster only as sharer lose its presence bit in one
  row write, and a way left empty is freed.
- a way that names a purged cluster as owner is reported with its line. The
  walker then issues a PASS_POISON for that line, which clears the way, drops
  the cache copy and writes an all-poison line to memory from the maintenance
  slot (TxnID 63). Until that write has left, every pass of the line is held
  at L, which closes the window in which memory still holds the old value.

Walker results come back at L+5 in issue order. A poison result turns the
walk back to its set under a new epoch, and results of the older epoch are
dropped, because their sets are walked again. A walker pass held at L turns
the walk back to its set, and the walker then takes every following slot
(entry requests are left out of arbitration) until one of its passes issues.
Without that, a hot set whose nine low bits match the walker's set held it
at every turn. With filter set 16 kept busy, the walk stopped at set 528 and
stayed there until the traffic ended, 100,000 cycles later. The walk ends when nothing is in flight, the skip range is empty and
no rebuild waits, and then ``hn_cp_purge_busy`` falls.

Walks after the first cover only the skip range. After four walks that
skipped a set, the next one holds each busy set in turn. The walker raises
``force_valid`` with the set, turns back to it under a new epoch, and
reissues its pass every 16 cycles. Meanwhile ``lse_hn_purge`` keeps every
entry of that set that has not made a pass out of arbitration, the
maintenance entry excepted, and counts
only entries that have made one as busy (a started flag per entry, set at
issue and cleared with the valid bit). An entry is also held in its first
valid cycle, because its set compare is registered. Entries that have made
a pass finish, the set is purged and the walk moves on. A hold that lasts
8,192 cycles is given up and the set goes back to the skip range, which
covers an entry that needs a filter victim in a set whose other ways all
belong to held lines.

Patrol scrub
~~~~~~~~~~~~

The walker also issues PASS_SCRUB when a scrub pass is due and the pipeline
has nothing else to do, so an idle slice scrubs once every ``SCRUB_INTERVAL``
+ 1 cycles. The scrub pass is a lookup with no decision.
It reads the data way of its position only when that way's tag is valid,
because the data array is not swept after reset. Errors are handled by the
ordinary paths above.

Size parameters
~~~~~~~~~~~~~~~

Both builds use the defaults below. A proof or smoke harness can shrink the
slice state that its properties do not need at full size. Way and victim
buffer indices keep the encodings of the largest slice, with the upper bits at
zero, and registers that software reads keep their layout. A partition way
mask stores bits only for the ways that the build has and reads the others as
zero. The filter injector numbers a vector word 16 plus its way in
``INJ_LAST`` whatever the way count. A value outside its range stops
elaboration with an error from the slice.

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - range
     - sizes
   * - ``ScSets``
     - 512 (small), 1024 (large)
     - power of two, 4 or more
     - system cache sets of the tags, data and pseudo-LRU
   * - ``SfSets``
     - 2048
     - power of two, 4 or more
     - filter sets
   * - ``ScWays``
     - 16
     - 1, 2, 4, 8 or 16
     - system cache ways: tag words, data rows, pseudo-LRU, compare, victim
       choice, partition masks and the scrub position
   * - ``SfWays``
     - 16
     - 1, 2, 4, 8 or 16
     - filter ways: tag and vector words, pseudo-LRU, compare, victim choice,
       purge, rebuild and the injector's words
   * - ``TrackerEntries``
     - 64
     - 2 to 64
     - tracker entries, the last one kept for maintenance
   * - ``VbEntries``
     - 8
     - 1 to 8
     - victim buffer entries and their data slots
   * - ``AtomOperands``
     - 8
     - 1 or more
     - operand entries of the far atomics
   * - ``Requesters``
     - 32
     - 1 or more
     - requesters that the grant queues serve, each queue holding one more

A pseudo-LRU of one way has no tree and no state, and names way 0 whenever
that way may be taken. With one filter way, a second line in the same filter
set back-invalidates the first. With one cache way, a fill into a set whose
line is dirty sends that line through the victim buffer to memory.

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

The slice testbench in ``dv/hn`` was run with seed 1. After the error and
recovery work, all 41 tests of ``make test-hn-all``'s small-build list (the 29
of ``make test-hn`` among them) pass in the simulator and in Verilator, with
``throughput`` at 0.892 passes per cycle and ``hit_latency`` at 12 cycles.
The large build's random test passes in the simulator. The
purge of ``isolation_purge`` took 5,739 cycles with traffic in the purged set
for its first 4,000. ``isolated_victim`` and ``isolated_partial`` were also
run against a copy of the slice without their part of the poisoning and
failed there, and the three isolation model cases, ``array_errors`` and
``model_read_after_eviction`` failed on the slice before this work.

Three directed tests cover the tag dirty copies, the purge bound and the
filter rebuild. They pass with seeds 1 to 5 (seed 1 in the table), also with
the bound checker, and each was run against a copy of the slice without its
change and failed there.

.. list-table::
   :header-rows: 1

   * - test
     - contents
     - result (seed 1, simulator)
   * - ``tag_dirty_flip``
     - eight cases of two stored bits flipped in a cache tag word, on lines
       written back dirty and on clean lines, each checked for its record
       class and interrupt
     - passes. The slice with the dirty bit taken as read reports the dirty
       line with its dirty bit flipped as contained
   * - ``purge_busy_set``
     - three clusters keep reading and evicting ten lines of the isolated
       cluster's filter set until the purge has ended
     - the purge ends after 20,883 cycles with the set busy throughout, and
       the owned line reads poisoned. With the fifth walk's hold taken out
       the purge had not ended after 60,000 cycles
   * - ``vector_rebuild``
     - a line SD at one cluster and SC at two others gets a vector double,
       found through another line of its set, with a read of the line queued
       behind the rebuild. Then the same error found by a read of the line
       itself, and one on a line with two clean holders
     - snoops from TxnID 63 to all four clusters, every copy gone, the dirty
       line read from the cache with no memory read, the way free, one
       uncorrected record with the vector flag and no corrected count. In the
       second case the pending way becomes the reader's entry and the
       maintenance entry sends no snoop. In the third the clean holders are
       invalidated and the set no longer broadcasts

Timing
~~~~~~

We synthesized the slice at the sizes of both builds (ASAP7 slow corner,
3.125 ns, fan-out wire load, before repair) with ``make
synth-lse_hn_slice_small`` and ``make synth-lse_hn_slice_large``, with every
function above wired in.

.. list-table::
   :header-rows: 1

   * - build
     - worst setup slack
     - worst path
   * - small (512 cache sets, 2 memory ports)
     - +205.2 ps
     - victim poison flags into the tracker's block index
   * - large (1,024 cache sets, 6 memory ports)
     - +200.6 ps
     - the decision into the action register

These runs were made before the atomic broadcast and operand cancel changes
were merged, and a run of the small slice with them gave +156.5 ps. Results
move by up to about 200 ps from run to run as other logic changes, and in
one run the decision path came to +70.5 ps, so it is the path to watch. Hold
is met at both corners. The timing section of the implementation notes gives
the figures before these changes.

With the held pass and the victim reservation (commit 5d7253c), ``make
synth-lse_hn_slice_small`` gave +76.8 ps, on the path from a filter result
flag into the slot copy register of the data side, then +90.5 ps from the
write-back bank flag through the pass arbiter into the issue register. No
register of the reservation, the victim check or the held pass is among the
200 worst endpoints. Hold slack is +10.3 ps and +5.4 ps at the two corners,
and the slice has 67,262 flops.

The three paths that missed in the run before, and what cut them:

- The memory read request into the stripe fold of the address map. The job
  pick is registered before the address map, so a memory request leaves one
  cycle later and hits are not affected.
- The walker's state through the pass pick into the issue register. An
  urgent walker pass blocks the pick after the arbiter instead of clearing
  its requests, the pass in the issue register is excluded by a registered
  one-hot grant, the poison states share one state bit, and the maintenance
  entry's start is a register.
- The filter's double-bit flags into the vector write-back. The decision's
  write and the flags are registered apart and merged after the registers.

Paths that missed the clock in still earlier runs, and what cut them:

- The dirty victim read of an install. The data array's address and enable
  were built from the filter and tag results through the decision and the
  pseudo-LRU walk at L+4 and drove every macro of a bank. With the atomics,
  partitions, filter rebuild and tag dirty copies wired in, the small slice
  missed by 184.2 ps on these pins, and before those functions the large one
  by 709.4 ps. The victim way now comes from a register (see Victims), the
  partition mask for it is looked up a cycle early, the read is made
  whatever the decision, and a bank of two macro rows (the large data array)
  is two RAMs, each with its own address and enable.
- The filter's clean hits and pending ways are registered at L+3, so the
  decision never waits for the vector decoders.
- The REQ and DAT queue heads, whose read muxes started the paths into the
  free entry choice, the CAM, the admission counts, the snoop engine, the
  data unit and the error record (up to 343.2 ps short). Both heads are
  registers. The data unit builds its fill and write data done flags per
  entry, and the tracker encodes the next free entry for both outcomes of the
  allocation of the cycle.
- The configuration request, which went from the port into the error
  record's update (253.9 ps short in the large slice). The slice registers
  it, which the ring allows because it waits for the answer.
- The patrol scrub interval compare, which fed the pass arbiter in the same
  cycle (170.1 ps short in the large slice), and the join of the array sweep
  flags, which fanned out to the arbiter. Both are registered.

None of these changes adds a cycle to a read hit. ``hn_smoke_all`` measures
11 cycles from the REQ ingress register to the first DAT flit, and the
top-level ``latency`` test 24 cycles.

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
     - all-poison line to memory at the completion pass, no CompData after a
       cut forward, grants returned by the port
     - ``model_isolated_owner``, ``model_isolated_forward``,
       ``model_isolated_grants``
   * - PCrdGrant before RetryAck
     - grants and RetryAcks leave in either order
     - the retry run's cluster models accept both orders, no directed test
   * - back-invalidation data and fill
     - victim buffer entry reserved at the decision, replay when none is free
     - ``sfevict`` and the small filter run; the replay is not aimed at
   * - busy victim
     - filter victims are compared with the CAM and replayed. System cache
       victims are not, and the victim buffer check covers them (see
       Victims).
     - filter only, through ``sfevict``
   * - read after eviction
     - a pass that would read memory for a line in the victim buffer replays
       until the write has left
     - ``model_read_after_eviction``, ``ce_victim``
   * - unique grant on a hit
     - CompData UC from the data read on the completion pass
     - models: two sharers, one answer held, no memory read

The model's busy-victim rule is stricter than the slice for the system
cache. Every pass that uses cache data reads tag and data in the same pass,
so losing the copy under an active entry only turns its next pass into a
miss, and that miss waits for the victim buffer before it reads memory.

Not built yet
~~~~~~~~~~~~~

- DVM (answered as the specification says). Atomics, exclusives, stash
  requests and way partitions are described with their units (Atomics,
  exclusives and way partitions, In the slice).
- A snoop answer with partial data (SnpRespDataPtl) is written as a full line.
