Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
faults they could show. A second reading of the plan later added cases 15 to
18. Each fault of the first table is fixed in the architecture. The last
column names the tests or runs that cover it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A ReadShared misses in a full filter set, so the filter back-invalidates
       a UD line at another cluster while memory fills the same entry's data
       slot. The dirty data and the fill overwrite each other. An AtomicLoad
       whose line is UD elsewhere clashes the same way with its operand.
     - high
     - Dirty back-invalidation data goes to a victim buffer entry reserved at
       the decision (the pass replays if none is free). Atomic operands go to
       an operand buffer reserved before DBIDResp.
     - ``make model`` (pipeline model, slot property); slice tests
       ``one_line_per_slot`` and ``model_backinv_fill`` (``make test-hn``,
       ``make test-hn-all``)
   * - 2
     - A holds X in UD and has sent WriteBackFull X. A ReadShared for Y in the
       same filter set picks X as victim, the back-invalidation gets SnpResp_I
       without data, and the writeback data is then dropped because the filter
       no longer shows A. The only copy of X is lost.
     - high
     - A line held by an active entry or the victim buffer is never a victim.
       The chosen victim is compared with the CAM and the pass replays on a
       hit. A victim that stays busy is now reserved (row 19).
     - ``make model`` (pipeline model); slice test ``busy_victim`` for filter
       victims and ``model_busy_victim`` (``make test-hn``)
   * - 3
     - C's ReadShared V passes the CAM while V is dirty in the cache. A fill to
       the same set then evicts V to the victim buffer, and C's pass misses and
       reads stale V from memory before the victim's write arrives there.
     - high
     - A miss also looks in the victim buffer and is served from it, or sleeps
       until the victim's write is accepted by the memory port, whose
       read-after-write check then orders the two.
     - ``make model`` (pipeline model, victim buffer lookup); slice test
       ``victim_after_cam`` and ``model_read_after_eviction`` for dirty cache
       victims (``make test-hn``)
   * - 4
     - B's ReadUnique X hits and CompData_UC leaves while the SnpUnique to
       sharer C is still queued. B writes X then Y, and C reads new Y but old
       X, which message passing forbids. A forward to an SD owner with other
       sharers has the same fault.
     - high
     - A grant of unique state waits until every invalidating response is
       counted. A Fwd snoop goes out only to a sole holder or after the other
       holders answered.
     - ``make model`` (both models); slice tests ``unique_after_invalidate``
       and ``model_unique_grant`` (``make test-hn``)
   * - 5
     - A 4-byte MSI write to an I/O region becomes WriteUniquePtl to the I/O
       home, which refuses snoopable requests, so the interrupt is lost.
     - medium
     - The I/O bridge sends ReadNoSnp and WriteNoSnp with device ordering when
       the target is the I/O home or the misc node.
     - opcode checks of the home model (``make test-io-bridge``); top-level
       test ``io_home_cluster`` (``make test-top``)
   * - 6
     - The owed-response table is full of snoops when a CompData that expects
       a CompAck arrives. It cannot be refused, so it gets no entry, and if the
       cluster then goes silent nothing sends the CompAck and the line hangs.
     - high
     - The request part of the table (64 entries) is reserved when a request
       leaves, and REQ credits are withheld when none is free. The snoop part
       (32 entries) is separate.
     - cluster port test ``request_cap`` (``make test-cp``)
   * - 7
     - A retried requester goes silent before it uses its PCrdGrant. The grant
       keeps a tracker entry reserved for good, and four such grants use up a
       class's minimum.
     - high
     - The cluster port counts unused grants per home and class, and isolation
       returns each with PCrdReturn.
     - cluster port test ``timeout`` (``make test-cp``)
   * - 8
     - X holds L in UD, is isolated, reset and cleared. The filter still names
       X as owner, so Y's read snoops X, gets SnpResp_I and receives stale
       memory data unpoisoned. A cluster reset alone in the domain gives the
       same result.
     - high
     - A link lost in the domain isolates the cluster. Isolation starts a
       filter purge in every slice that poisons lines the cluster held unique
       or dirty, and isolation clears only after every purge is done.
     - ``make model`` (isolate scenario, without the purge walk); slice
       tests ``model_isolated_owner`` and ``isolation_purge`` (``make
       test-hn``); top-level test ``iso_stall`` (``make test-top``)
   * - 9
     - A double-bit error in M's filter entry triggers an immediate broadcast
       invalidation with no tracker entry, CAM hold or data slot. A ReadShared
       M meanwhile reads stale memory, and dirty snoop data has nowhere to
       land. One code cannot tell a tag error from a vector error.
     - high
     - Separate SECDED codes on the tag word and the vector word. A tag-word
       error makes the way LOST. A vector-word error holds the way until the
       maintenance entry takes the line into the CAM with a data slot and
       runs the broadcast invalidation.
     - separate codes and the LOST way: slice test ``error_table`` (``make
       test-hn``) and top-level test ``err_filter`` (``make test-top``). The
       rebuild by the
       maintenance entry: slice tests ``vector_rebuild`` and
       ``broadcast_clean_unique`` (``make test-hn``) and the rebuild scenario
       of ``make model``
   * - 10
     - A dirty victim's write gets SLVERR and the home frees it. A later read
       returns the old memory value with OKAY.
     - medium
     - The specification sets the contract that a failed write makes later
       reads of the line fail until it is rewritten. The memory port records
       the error with its address, and the memory model keeps the contract.
     - memory port test, ``random`` phase with write errors and the memory
       model's contract (``make test-mem``); top test ``mem_errors``
       (``make test-top``)
   * - 11
     - Two I/O bridges can put 64 narrow writes to one line into a slice, so up
       to 63 entries sleep on the line and the recovery bound reaches 2,520
       cycles against 2,000.
     - high
     - Every requester keeps at most one request per line in flight. The
       bridge enforces it and merges the beats of one burst within a line.
     - the one-request-per-line rule in the home model and checker (``make
       test-io-bridge``); recovery measured by ``iso_stall`` (``make
       test-top``)
   * - 12
     - Scanning the owed table one entry per cycle can see an expired entry 63
       cycles late, and answering 64 owed write data takes 128 DAT cycles.
     - medium
     - Every entry is compared with the timeout every cycle. The recovery
       budget counts 96 RSP and 128 DAT cycles for proxy answers.
     - cluster port tests ``timeout`` and ``timeout_bounds`` (``make test-cp``)
   * - 13
     - One-port tag and filter RAMs cap the slice at 0.5 passes per cycle,
       below the 0.8 lines per cycle target, and PLRU storage was not
       budgeted.
     - high
     - Tag, filter and data arrays are split into four banks by set with
       fixed read and write stages. PLRU bits sit in 1R1W register files.
     - slice test ``throughput`` (``make test-hn``), which fails below 0.8
       passes per cycle on random sets; top-level test ``throughput``
       (``make test-top``) for the fabric's 0.8 lines per cycle
   * - 14
     - A write held its memory slot from request to B, about 130 cycles, and a
       write blocked at the head of the memory port's REQ input stalled
       everything behind it.
     - medium
     - Write data staging is separate from the 32 AXI writes and freed when W
       is sent. Slices keep per-port read and write limits, so the REQ input
       does not fill in ordinary operation.
     - memory port phase ``mixed bandwidth`` (``make test-mem``)
   * - 15
     - A DMA master writes a FIXED burst of four beats to a peripheral FIFO.
       Merging beats within a line turns them into one write, and a FIXED read
       pops the FIFO once.
     - high
     - To the I/O home or the misc node every beat of a FIXED burst is its own
       request, in order.
     - the directed FIFO bursts of the I/O bridge testbench (``make
       test-io-bridge``); top-level test ``io_fifo`` (``make test-top``)
   * - 16
     - A hung cluster holds tracker entries through PCrdGrants it never uses,
       and no timeout covers them. It gains one entry per turn of the grant
       queue until its class is exhausted for every other cluster.
     - high
     - Each delivered PCrdGrant is an owed item with a timestamp, and the
       cluster is isolated if it neither uses nor returns it in time.
     - cluster port test ``timeout`` (``make test-cp``)
   * - 17
     - A cluster reset out of the domain leaves a read in flight. After the
       link restarts, the old CompData completes a new read with the same
       TxnID. A late grant also leaks a tracker entry.
     - high
     - Every link drop, in or out of the domain, applies the isolation proxy.
       The link reopens only when old requests have completed and their
       grants have been returned.
     - cluster port test ``partner_reset`` (``make test-cp``)
   * - 18
     - A owns L and forwards CompData to B, then stops before its snoop
       response. The proxy answers SnpResp_I, the home sends B the line again,
       and B may complete a different read with it.
     - high
     - Forwarded CompData beats are recorded in the snoop entry. If any were
       sent, the proxy sends the missing beats poisoned and answers
       SnpRespFwded with the isolated flag.
     - ``make model`` (isolate scenario); cluster port tests ``timeout`` and
       ``timeout_bounds`` (``make test-cp``)

Later changes
-------------

The home slice changed after the review in four ways: an entry that finds
its filter victim busy reserves the line, a pass dropped twice by the
same-set hazard keeps the issue register, allocations block on a claim of
their cycle and not on a victim check in flight, and requests that meet their
own rebuild-pending way while an isolated cluster is unpurged are served
poisoned, a write-unique or an atomic freeing the way. The purge walker's
pacing was fixed as well. We worked the cases below through the home slice
architecture notes and the home slice specification in the same way as the
first review. Rows 19 to 25 are handled by the changes or need none. Rows 26
and 27 were predicted from the written rules, their tests showed both faults,
and the slice now handles them. Rows 28 to 30 came from the tests and the
synthesis runs, and rows 28 and 30 are still partly open.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - case
     - severity
     - fix or reason for none
     - covered by
   * - 19
     - Entry E misses in a full filter set, and its victim V is busy because
       a request of V is active. New requests to V keep arriving, so every
       later check of E finds V busy and E never gets a way.
     - high
     - E reserves V in its turn. New requests to V block on the
       reservation, and E's checks do not count them, so V drains and E's
       next check claims it. Sleeping requests behind the active one wake
       and finish first, which is a finite wait because nothing joins them.
     - ``make test-hn-reduced`` (not in CI, see row 28); top-level test
       ``sf_set_pressure`` (``make test-top``)
   * - 20
     - Request R of line V is allocated in the cycle in which entry E's
       victim check of V is at L+6, or in which E claims V at L+7. A block
       on the check in flight either waits for a claim that never comes, or
       hides a claim that another entry already holds (the stall of
       ``sf_set_pressure`` with 120 requests per cluster).
     - high
     - The check at L+6 counts R, so E does not claim V and R needs no block.
       A claim made at L+7 in R's cycle, or one already held, blocks R, and
       R follows that claim's release.
     - no test aims at these cycles. ``sf_set_pressure`` with
       ``+pressure_requests=120`` on seed 1 met the second and passes, and
       ``victim_release_alloc`` (``make test-hn``) covers the release
       cycle
   * - 21
     - Every victim buffer entry is taken, and the victim passes that would
       free them are dropped at L by the same-set hazard, which the replayed
       decisions of entries waiting for a buffer entry keep raised.
     - high
     - A pass dropped twice keeps the issue register and the arbiter waits.
       Nothing new issues, so the passes ahead of it leave L+5 within five
       cycles and it issues.
     - ``make test-hn-reduced`` (two victim buffer entries);
       ``victim_last_entry`` and ``model_backinv_fill`` (``make test-hn``)
   * - 22
     - A pass held in the issue register meets the purge walker: the walker
       is urgent, or its fifth walk holds the pass's set.
     - none
     - One pass sits at L at a time, and the walker offers its own held pass
       again in the cycle it is held. An entry pass that keeps the register
       issues, counts as started, and the fifth walk then waits for its
       entry like any other that has made a pass.
     - ``purge_busy_set``, ``purge_hold_drain`` and ``purge_hold_limit``
       (``make test-hn``)
   * - 23
     - The entry that holds a reservation belongs to a cluster that is
       isolated, the owner of the reserved line is isolated, or the fabric
       is reset.
     - none
     - The entry completes from the port's answers and its retirement ends
       the reservation. A back-invalidation of the reserved line answered
       by proxy is poisoned as for any victim. A reset clears every entry.
       An entry is never retried after allocation.
     - ``isolated_victim``, ``model_isolated_owner`` and ``reset_traffic``
       (``make test-hn``)
   * - 24
     - Cluster 0 holds A in UD and is isolated. A's vector word is lost, and
       a ReadShared of A reaches the pending way before the maintenance
       entry. Its broadcast gets no dirty data and the read was served from
       memory, so the store was lost without poison.
     - high
     - The request is served as for an isolated owner when its broadcast got
       no dirty data while an unpurged isolated cluster exists, so the line
       is written poisoned and delivered poisoned.
     - ``broadcast_isolated_poison`` and the twelve other
       ``broadcast_isolated_`` tests (``make test-hn``)
   * - 25
     - A write-unique or an atomic reaches its own pending way first while
       cluster 0 is unpurged, and the maintenance entry has taken the line
       and sleeps behind it. The rebuild then found no dirty data and
       overwrote the new line with poison.
     - high
     - The write-unique or atomic leaves no holder, so it frees the pending
       way in either case. The maintenance entry then finds no pending way
       and retires without a snoop.
     - ``broadcast_isolated_write_full``, ``broadcast_isolated_write_partial``
       and the four ``broadcast_isolated_atomic_`` tests (``make test-hn``)
   * - 26
     - Entry E (ReadShared of X) misses in a set whose other ways are LOST,
       or in a slice of one filter way, and reserves its busy victim V. V's
       last active request retires, and the next lookup of the set finds a
       double-bit error in V's vector word, so V's way becomes rebuild
       pending. The maintenance entry takes V and blocks on E's
       reservation. A pending way is never a victim, so E finds no way and
       its reservation does not end. Expected: the rebuild frees V's way
       and E takes it. Predicted: E, the rebuild and every later request to
       V wait for good, and a purge started meanwhile never ends.
     - medium
     - The test showed the hang. A check that finds no victim candidate
       keeps the reservation, so the maintenance entry was blocked for good.
       The maintenance entry takes only a pending line, which no entry can
       claim, so its allocation now ends every reservation of that line and
       does not block on it. The requests blocked on the reservation then
       take their turn, and the rebuild frees the way for E.
     - ``reserved_victim_pending`` (``make test-hn``, slice of four sets
       and one way)
   * - 27
     - Cluster 0 holds A, B and C in UD in three filter sets, all three
       vector words are lost, and cluster 0 is isolated. Reads of other
       lines find A and B pending first, so the maintenance entry takes A
       and the slice keeps B as the line waiting for a rebuild. The walk
       then passes C's set, leaves its pending way alone and cannot keep C.
       Once A and B are rebuilt poisoned, no rebuild waits and the purge
       ends. A later read of C reaches its pending way first, gets no dirty
       data, finds no unpurged cluster and is served from memory. Expected:
       C delivered poisoned, as cluster 0 owned it dirty. Predicted: C's
       value from before cluster 0's store, unpoisoned.
     - medium
     - The test showed C unpoisoned. A purge pass now counts a set with a
       pending way as busy, so the set is walked again until the way is
       rebuilt, and the walk's lookup hands the line to the rebuild once the
       register is free. The fifth walk's hold no longer applies to the
       maintenance entry, which it had kept from a rebuild that a started
       request of the held set waited for. We also predicted that a read
       reaching a pending way first, with another line waiting for a
       rebuild, could see the purge end between its broadcast answers and
       the pass that serves it. Its test showed no fault, and the slice
       needs no change. The walk finds the read's set busy while the read
       is active and while the way is pending, so the purge ends only after
       the read retires.
     - ``purge_passed_pending`` and ``purge_passed_broadcast`` (``make
       test-hn``, slice of four sets and one way)
   * - 28
     - In ``random`` on a slice of four sets of one way, two requests wait
       over 20,000 cycles, because a reserved line leaves the filter and
       another request takes the freed way, which needs no victim check and
       no turn. ``filter_evict`` on 2,048 sets of two ways finishes 1,221 of
       2,000 requests in 200,000 cycles.
     - low
     - Fixed in part. Entries waiting in a set where another entry holds a
       reservation stop replaying until it ends, and a holder moves its
       reservation to the new line out of turn. The longest wait in
       ``random`` on one way fell from 24,144 to 9,289 cycles, and
       ``filter_evict`` on two ways completes. Turns still go in entry
       order, not by age.
     - ``make test-hn-reduced`` (not in CI)
   * - 29
     - A walker pass is recorded in the issue register as a grant to entry
       63, the maintenance entry's own number, so the next round leaves the
       maintenance entry out. A rebuild then waits for the whole walk (about
       2,048 cycles) before its first pass.
     - low
     - Fixed. A walker pass leaves the issue grant empty, and the rebuild of
       ``rebuild_isolated_poison`` snoops 27 cycles after the isolation.
     - ``broadcast_isolated_atomic_load`` and ``rebuild_isolated_poison``
       (``make test-hn``) show the wait but do not check it
   * - 30
     - The walker offers a held purge pass again in the cycle it is held,
       which fixed the walk slowed to one set in four cycles. The held pass
       now reaches the walker's request through the issue hazard in one
       cycle, and the small slice misses setup by 55.0 ps after synthesis.
     - medium
     - The small slice met by 150.7 ps on the RTL of commit bf3d4c9, with
       the worst path elsewhere, and the large slice missed by 48.5 ps on a
       path from the REQ queue head. After the CAM change of commit b22fc89
       the large slice meets by 134.7 ps and the small one by 69.3 ps, both
       under the 150 ps margin (Implementation, Results).
     - ``model_isolated_forward`` run alone with ``+seed=2`` or ``+seed=3``
       (not in CI); the
       purge waits of ``broadcast_isolated_write_partial`` and the atomic
       tests (``make test-hn``); ``make synth-lse_hn_slice_small``
