Home protocol rules for requesters
==================================

A home slice serializes every cacheable request per line and answers each
request with exactly one completion. A requester keeps at most one request per
line in flight. The rules below are the ones a requester or a testbench can
observe.

Completions
-----------

.. list-table::
   :header-rows: 1

   * - request
     - requester state when sent
     - completion
     - CompAck
   * - ReadShared
     - I
     - CompData_UC when no other cluster holds the line, otherwise
       CompData_SC, from the home or forwarded by the owner
     - yes
   * - ReadClean, ReadNotSharedDirty
     - I
     - as ReadShared. The home never passes a dirty line with either, so
       neither completes in UD_PD or SD_PD
     - yes
   * - ReadUnique
     - I or SC
     - CompData_UC, or CompData_UD_PD when dirty data is forwarded
     - yes
   * - CleanUnique
     - SC or SD
     - Comp_UC while the home still shows the requester holding the line,
       CompData_UC after its copy was invalidated by an earlier transaction
     - yes
   * - WriteBackFull
     - UD or SD
     - CompDBIDResp, then the requester sends CopyBackWrData
     - no
   * - WriteCleanFull
     - UD, SD or UC
     - CompDBIDResp, then the requester sends CopyBackWrData and keeps a
       clean copy (UC from UD or UC, SC from SD), and the home keeps it as a
       holder
     - no
   * - WriteEvictFull
     - UC
     - CompDBIDResp, then the requester sends CopyBackWrData
     - no
   * - Evict
     - UC or SC
     - Comp
     - no
   * - WriteUniquePtl, WriteUniqueFull and their stash forms
     - I
     - CompDBIDResp once every other copy is invalidated, then the requester
       sends NonCopyBackWrData
     - no

Comp and CompDBIDResp in this table carry state I, except the Comp_UC of
CleanUnique.

The home takes the requester of a write-unique to hold no copy of the line,
so it never snoops that requester, not even in the broadcast for a LOST or
rebuild-pending filter way.

A request may instead get RetryAck. It is then resent with AllowRetry clear
once the requester holds a PCrdGrant of the same class. A PCrdGrant can arrive
before the RetryAck it belongs to, and the requester must keep it. A grant
belongs to a requester and class, not to a request or line.

A CleanUnique requester that is snooped to I while the request is outstanding
must accept CompData_UC. Comp in that state is a protocol error.

A CopyBack carries the requester's state when the data leaves. A requester that
lost the line to a snoop sends state I, and the home discards the data. This
holds for WriteBackFull, WriteBackPtl, WriteCleanFull and WriteEvictFull alike,
also when the line misses every filter way of a set with a LOST way. The home
also discards a CopyBack from a requester that its filter no longer shows
holding the line.

Unique grants and forwarding
----------------------------

CompData_UC, CompData_UD_PD and Comp for CleanUnique leave the home only after
every invalidating snoop response for the line has arrived. A forwarding
snoop that invalidates (SnpUniqueFwd) goes to the owner only when it is the
sole other holder, or after every other holder has answered. SnpSharedFwd,
SnpCleanFwd and SnpNotSharedDirtyFwd go to the owner at once, whatever other
holders the line has, so the owner forwards CompData_SC to them and never a
unique state.

A cluster may give any snoop answer that CHI allows from its state (UC, UD,
SC, SD or I), and the home takes every one of them. For instance, a cluster in
UD may answer SnpShared with SnpRespData in SD, or in SC passing dirty, and
SnpCleanShared with SnpRespData in UC passing dirty. A cluster in SC or I may
answer a Fwd snoop without forwarding, and the home then serves the requester
itself.

An owner answers SnpSharedFwd by keeping SC (from UC) or SD (from UD or SD) and
forwarding CompData_SC. It answers SnpUniqueFwd by going to I and forwarding
CompData_UC, or CompData_UD_PD when it held the line dirty. It answers
SnpOnceFwd by forwarding CompData_I and keeping its state, so an owner in UD
answers with code 2 (state encoding of ``resp``) and stays the line's dirty
owner, or passes the dirty line with SnpRespDataFwded and keeps UC or SC.

A holder that has a WriteBackFull or WriteEvictFull outstanding answers any
snoop by going to I, returns dirty data to the home (SnpRespData_I_PD) and
never forwards. The home then sends the CompData itself. This includes the
stash snoops SnpStashUnique and SnpStashShared. The home keeps the dirty data
of such an answer (a StashOnce writes it to memory) and no longer counts the
holder as present, so the CopyBack that follows carries I and is discarded.
A holder with a WriteCleanFull outstanding answers from its state like any
other holder, and its CopyBack then carries the state the snoop left (SC
after a SnpCleanShared from SD, for instance).

Requests that meet on one line
------------------------------

The home takes requests to one line one at a time, in the order the
tracker accepted them. A later request waits for the earlier one's CompAck or
write data. The order in which requests of different requesters reach the
tracker is free, because the mesh orders only flits of one source to one
target (Crosspoints, Routing). A retried request takes its place when its
resend is accepted.

* A snoop from an earlier transaction can reach a requester whose own request
  to the line is outstanding. The requester answers from its current state,
  and the home treats its request by the state the filter shows when the
  request's turn comes. An Evict whose line a snoop took first still
  completes with Comp I.
* A back-invalidation (SnpCleanInvalid) of a line that the filter evicts can
  reach a requester whose ReadUnique or CleanUnique to that line is
  outstanding. The request waits until the back-invalidation completes and is
  then served as from I.
* No snoop reaches a requester between its CompData or Comp and its CompAck.
* A request to a line that the filter is about to evict for another request
  is served either before the back-invalidation or after it, as a request to
  a line that no cluster holds. Which of the two depends on internal timing,
  and the order is free.

Isolation and domain exit
-------------------------

A cluster outside the domain is answered by its port. After an orderly exit
every snoop gets SnpResp_I. A request that gives the cluster a line or takes
one from it is still served out of the domain, and its port records an
uncontainable error (cluster port specification, Coherency domain). After
isolation every snoop gets SnpResp_I with the isolated flag, owed CompAcks are
sent, owed write data is sent with every granule poisoned, and every PCrdGrant
not used is returned with PCrdReturn.

* A line that the filter shows the isolated cluster holding unique or as dirty
  owner is delivered poisoned and stays poisoned in the system cache until it
  is fully written. This includes lines the cluster held clean.
* When a cluster is isolated after sending the first beat of a forwarded
  CompData, its port sends the second beat with every granule poisoned and
  answers the home with SnpRespFwded_I and the isolated flag. The requester
  gets exactly two beats and one completion.
* A Fwd snoop that the isolated cluster had not started gets SnpResp_I with the
  isolated flag, and the home sends the CompData itself.
* A line that the isolated cluster owned in a filter way that is LOST cannot
  be poisoned, because the way no longer holds its address. The line is
  read with its older value, and the home records an uncontainable error
  before it serves the line (home slice specification, Array errors).

Free order
----------

No order is guaranteed between any two messages to one requester, except the
two beats of one CompData. In particular, a snoop may arrive before or after
the completion of the requester's own request, PCrdGrant may overtake
RetryAck, and a forwarded CompData may arrive before the home has the owner's
SnpRespFwded.

Lost vector words
-----------------

A way whose vector word is lost keeps its line but not its holders until it is
rebuilt (see Filter rebuild in the home slice specification). Requests that
reach such a way before the rebuild are served as follows.

* An atomic sends SnpCleanInvalid in place of its SnpUnique to every
  cluster, its requester included, and works on the line once every answer
  is in.
* A WriteUniquePtl or WriteUniqueFull sends SnpCleanInvalid to every cluster
  but its requester. A stash target gets its stash snoop in place of that
  SnpCleanInvalid.
* Once every answer of such an atomic or write-unique is in, no cluster holds
  the line, so the pending way is freed. The maintenance entry then finds no
  pending way and retires without a snoop.
* A StashOnceUnique sends only its stash snoop and leaves the way pending.

While an isolated cluster's purge has not ended, it may own a line that no
filter way names. The line is then delivered poisoned and left poisoned in the
system cache until it is fully written, as for an isolated owner, in these
cases:

* a broadcast for a lost vector word, by the maintenance entry or by a
  request that reached the pending way first, gets no dirty data,
* an isolated cluster answers a snoop for a line whose way has become rebuild
  pending since the snoop was sent, because the owner the way showed is no
  longer known.

A purge does not end before a request that reached a pending way first has
completed, as it does not while the maintenance entry's rebuild is waiting or
running.
