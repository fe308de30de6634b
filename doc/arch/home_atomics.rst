Atomics, exclusives and way partitions
--------------------------------------

Four units carry the far atomics, the exclusive monitor and the way
partitions of a slice. Each was built and tested on its own and is then wired
into the slice pipeline by two small modules, ``lse_hn_atom`` and
``lse_hn_pipe_excl``. Stash requests need no unit of their own and reuse the
write and snoop paths.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``lse_hn_atomic``
     - pipelined ALU, one operation per cycle over a whole line
   * - ``lse_hn_atomic_buf``
     - operand buffer, eight entries in flops
   * - ``lse_hn_excl``
     - exclusive monitor, one entry per cluster and LPID
   * - ``lse_hn_partition``
     - partition registers and the allowed ways of a source
   * - ``lse_hn_*_chk``
     - bound checkers (``lse_hn_atomic_binds``)
   * - ``lse_hn_atom``
     - operand entries of the slice's entries, ALU pass requests, the ALU
   * - ``lse_hn_pipe_excl``
     - monitor updates from the pipeline, partition lookup
   * - ``lse_hn_atom_chk``
     - bound checker of the atomic passes and partitions (``lse_hn_atom_bind``)

The file list of the four units is ``rtl/hn/atomic.f``, which ``rtl/hn/hn.f``
includes. The units use ``lse_pkg`` and ``lse_hn_pkg`` only.

Atomic ALU
~~~~~~~~~~

The ALU takes the line (512 bits and eight poison bits), the beat that holds
the operand with its four poison bits, and the request fields (opcode,
``atomic_op``, ``size``, ``addr[5:0]``, ``endian`` and a tag). Four cycles
later it returns the new line with its poison, the old value in its own byte
lanes of its beat, and flags for a refused size or alignment, a compare match
and a poisoned operation. It never stalls, and results leave in issue order.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - stage
     - action
   * - S1
     - input register. Decode, alignment check, target byte mask over the
       line and operand lane mask over the beat, poison of both. Bytewise
       equality of the line beat and the operand for AtomicCompare, and the
       swap value moved onto the target lanes. The target granule of the
       line and of the operand are shifted down, put in byte order and
       widened to 65 bits.
   * - S2
     - the lower 32 bits of the 65-bit add, both sums of the upper 33 bits
       (with and without a carry in), and the AND of the equal bytes under
       the target mask
   * - S3
     - upper sum picked by the lower carry, result select, byte order and
       shift back into place, byte merge into the line, new poison, old value
   * - S4
     - output register

The operand lane for line byte *i* of an AtomicCompare is lane *i* XOR the
half size, because the swap value always fills the other half of the
aligned block. ADD uses the sum directly. SMAX, SMIN, UMAX and UMIN add the
inverted old value to the operand, whose top bit is then clear exactly when
the old value is the smaller. Stage 1 inverts the old value, so the adder has
no carry in and nothing in front of it. The add is split at bit 32 as a carry
select, so no stage holds more than a 33-bit add.

Operand buffer
~~~~~~~~~~~~~~

The buffer holds eight operands of one beat each (256 data bits and four
poison bits, 2,080 bits in flops). An entry is reserved with
``alloc_valid`` in the cycle the DBIDResp or CompDBIDResp is decided, and
``alloc_beat`` names the beat that will carry the operand (``addr[5]``).
``alloc_index`` is the lowest free entry. Both write data beats are offered
to it with ``wr_valid``. The operand beat is stored and the other beat is
only counted, and ``entry_full`` rises once both have arrived. A read gives
the beat one cycle later. ``free_valid`` releases the entry.

Exclusive monitor
~~~~~~~~~~~~~~~~~

Each entry is a valid bit and a line address in flops (64 entries of 43 bits
in the large build). There are three ports:

- set, for an exclusive read, with ``set_unique`` when the read also grants
  unique state,
- check, for an exclusive CleanUnique, which reports pass or fail and on a
  pass clears every other entry that holds the line,
- clear, for a write or unique acquisition, which clears every entry that
  holds the line except the requester's own.

Set and clear share one register and one compare against all entries, and
at most one of them is used per cycle. A check has its own register and
compare, so it can come in the same cycle from another pass. It then sees
the update of that cycle first. Every port is registered at its input, the
compare and update take the next cycle, and ``check_pass`` is registered, so
a check is answered two cycles after it is presented. Back-to-back operations
see each other's effects in order.

Every operation can be repeated without changing the outcome. A pass keeps
the requester's own entry, a set writes the same line again and a clear
finds nothing more to clear. A slice pass that replays can therefore repeat
its monitor operation.

``drop_cluster`` clears every entry of the clusters it names, for isolation.

Way partitions
~~~~~~~~~~~~~~

The registers sit in one 32-byte block at 0x300 of the slice page (word
offsets 0x0C0 to 0x0C7). Like the injector blocks, the unit decodes only the
word within the block and answers each access one cycle later. A lookup with
the requester's cluster index, or with ``lookup_is_cluster`` clear for every
other requester, gives the partition, its way mask and ``allowed_none`` one
cycle later. The map is read through a mux over the clusters, so a cluster
index past the end of the build reads the common field instead of an array
past its end.

In the slice
~~~~~~~~~~~~

The entry keeps the request fields that these functions need (``lpid``,
``excl``, ``atomic_op``, ``size``, ``addr[5:0]``, ``endian``), a flag for a
refused atomic size or alignment and the stash target, all decoded at
allocation. ``excl`` is kept only for ReadShared, ReadClean,
ReadNotSharedDirty and CleanUnique from a cluster. The stash target is kept
as a cluster index with a valid flag, which is set when ``stash_nid_valid`` is
set and ``stash_nid`` is a cluster of the build other than the requester.

Far atomics
^^^^^^^^^^^

An atomic with a refused size or alignment takes the NDERR path: DBIDResp
(CompDBIDResp for AtomicStore) and, except for AtomicStore, a zero CompData
with every poison bit set, both with NDERR. Its write data goes into the slot
and is dropped.

Any other atomic runs in four passes.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - pass
     - action
   * - first
     - reserves an operand entry (the pass is replayed while none is free)
       and sends DBIDResp for AtomicLoad, AtomicSwap and AtomicCompare. Every
       holder, the requester included, gets SnpUnique, and a completion pass
       follows. Without holders the pass brings the line into the slot at
       once and AtomicStore gets its CompDBIDResp.
   * - completion
     - clears the filter entry, sends the CompDBIDResp of AtomicStore and
       brings the line into the slot, unless snoop data is there already
   * - ALU
     - reads both slot beats at L+3 with the operand entry, runs the ALU from
       L+4 to L+8 and writes the new line into the slot at L+8. The old value
       goes into the hit queue at L+8 as a CompData with resp I. The operand
       entry is released at L+8.
   * - install
     - puts the new line into the cache as dirty (the hit way, else a victim
       way of the requester's partition), or writes it to memory when no way
       can take it

The line comes into the slot as a cache line copy (L+7) or as a ReadNoSnp
fill that is not installed. An owner isolated without returning data gives
a line of poison instead, which the atomic then works on. The operand of an
entry that holds an operand entry is written into the buffer at DAT ingress
and never reaches the slot, so the entry has no write data pass. The ALU pass
is requested once the line is in the slot (the entry's data flags are clear)
and the operand entry is full.

The ALU result takes the slot's copy port at L+8 and the hit queue's input in
the same cycle. Both belong to the pass at L+7, so the issue stage leaves one
cycle empty behind every ALU pass. The hit queue counts the ALU passes from
L+5 to L+8 in its room, and an ALU pass that would send CompData without room
is replayed. Passes of one line never overlap, so atomics to one line run in
the order the tracker accepted them, and atomics to different lines run in
parallel, up to eight with an operand entry each.

An atomic that misses every good way of a set with a LOST way, or meets the
pending way of its own line, starts the broadcast of the LOST ways (home
slice notes, LOST ways) on its first pass. That pass still reserves the
operand entry and sends DBIDResp, and it is replayed while no operand entry
is free. The requester is snooped too. At the completion pass dirty data
from a cluster is the old value and frees the LOST way, as for the other
requests. Without dirty data the atomic does not decide again as the others
do, because it needs no filter way: the completion pass brings the cache copy
or a memory read into the slot at once.

Cancelled operands
^^^^^^^^^^^^^^^^^^

A WriteDataCancel beat for an entry that holds an operand entry is routed to
the buffer like an operand beat and sets the cancel flag of that operand
entry, which the next allocation of the entry clears. The ALU pass reads
the flag at L+3, when both beats are in, and carries it beside the ALU to
L+8. A cancelled operand runs as AtomicStore SET with a zero operand, which
leaves the line and its poison as they were. At L+8 the CompData of AtomicLoad, AtomicSwap or AtomicCompare goes out with zero
data, every poison bit set and NDERR, and a registered error event (source 2,
uncorrected, the atomic's address, syndrome 5) reaches the record a cycle
later and counts in ``PROTOCOL_ERRORS``. The entry then installs and retires
as after any atomic.

Exclusive monitor
^^^^^^^^^^^^^^^^^

``lse_hn_pipe_excl`` drives the monitor from two points.

- The check of an exclusive CleanUnique is presented at L+2 on its first pass
  and on its completion pass, so the answer reaches the decision at L+4. A
  pass runs the ordinary CleanUnique rows with EXOK on the Comp or CompData.
  A failure on the first pass sends Comp I with OK and ``comp_ack_req`` set,
  changes no filter entry and sends no snoop.
- Sets and clears come from the action register at L+5, where the grant is
  known. An exclusive read that sends CompData sets its entry, with
  ``set_unique`` when the grant is UC or UD_PD. A pass that grants unique
  state, or any pass of ReadUnique, CleanUnique, MakeUnique, a WriteUnique
  form or a WriteNoSnp form, or the first pass of an atomic, clears the line
  in the other entries. A failed exclusive CleanUnique changes nothing.
- Only one pass is in L+5, so at most one update is made per cycle. Passes of
  one line never overlap, so a check and an update in the same cycle are for
  different lines, and a replayed pass repeats its operation harmlessly.
- ``drop_cluster`` is the isolation vector of the cluster ports.

An exclusive read whose line has an owner uses SnpShared, SnpClean or
SnpNotSharedDirty in place of the forwarding snoop, so the home sends the
CompData and can mark it EXOK. The hit queue carries ``resp_err`` for this.

Stash
^^^^^

- WriteUniqueFullStash and WriteUniquePtlStash run as WriteUniqueFull and
  WriteUniquePtl. A valid target is added to the snoop set. The snoop engine
  keeps a stash flag and opcode per entry and sends SnpMakeInvalidStash or
  SnpUniqueStash to the target in place of the plain snoop.
- StashOnceUnique and StashOnceShared with a valid target send only the stash
  snoop (SnpStashUnique or SnpStashShared), and the completion pass sends
  Comp I. A target that answered I leaves the filter and its dirty data goes
  to memory, as at the completion pass of ReadOnce (home slice notes).
  Without a valid target they get Comp I at once.
- A target that is isolated when the first pass is decided loses its stash.

Way partitions
^^^^^^^^^^^^^^

The partition lookup is presented at L+3 with the entry's cluster fields and
its allowed ways limit the system cache victim at L+4 (``vic_allowed`` of the
cache pseudo-LRU). The same mask limits ``sc_can_install``, so a zero mask
leaves no candidate and the install is skipped (a fill goes to the requester
only, dirty write-back data goes to memory). Hits and the filter see every
way. The slice page routes word offsets 0x0C0 to 0x0C7 to the unit, as it
does for the injector blocks.

Verification
~~~~~~~~~~~~

The testbenches in ``dv/hn_atomic`` check each unit against a model written
in the testbench from the specification. ``make test-hn-atomic`` runs each
bench on the simulator with seed 1, the monitor and partition benches at 16
and at 4 clusters, and each unit once more from a random state before reset.
``make test-hn-atomic-all`` runs the same benches on Verilator as well. The
counts below are the same on both.

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - bench
     - contents
     - checks, none failed
   * - ``atomic``
     - every AtomicStore and AtomicLoad operation at every size and both
       byte orders on 0, 1, all ones and the signed extremes, AtomicSwap,
       AtomicCompare at every size in both halves with match and mismatch,
       refused sizes and alignments, poisoned lines and operands, 20,000
       back-to-back random operations, 3,000 operations through the operand
       buffer with beats in either order and the buffer full, and 20 resets
       with operations in flight and an operation and a reservation in the
       first cycle after each
     - 119,807
   * - ``excl``
     - 600 exclusive pairs with and without a write or unique acquisition
       by another cluster, another LPID or a node that is not a cluster,
       200 rounds of racing clusters, isolation, 10 resets with
       reservations held and a set and a check in the first cycle after
       each, and 21,000 random operations on four lines with checks in the
       same cycle as updates. Every entry is compared with the model every
       cycle.
     - 1,957,144 (16 clusters), 460,982 (4 clusters)
   * - ``partition``
     - reset values, 300 random register writes with strobes, 3,000
       lookups, 6,200 fills through the slice's pseudo-LRU with disjoint,
       overlapping, zero and random masks, and 10 resets with a lookup and
       a register read in the first cycle after each
     - 33,078 (16 clusters), 32,960 (4 clusters)

The model of the ALU works byte by byte on 64-bit integers and is written
apart from the RTL's masks and shifts. Under a poisoned granule it checks
only the poison, because the data there is not specified. The bound
checkers are active in every run. Verilator's line coverage of the four
units over these runs reaches every line it counts.

We planted fifteen faults in copies of the units (signed and unsigned MAX
swapped, byte order left out of the result, operand poison ignored, a wrong
swap lane, unsigned values sign-extended, the carry select reversed, the
wrong sign bit, the non-operand beat stored, a buffer and an ALU stage
without reset, a pass that clears the requester's own entry, a clear that
ignores the requester, drops ignored, a zero mask turned into all ways, and
a wrong strobe on the map). Each one made its bench fail on the simulator.
They are not part of the mutant table.

``make lint-hn-atomic`` lints the units in a wrapper top at 16 and at 4
clusters with Verilator (every warning) and slang, with the checkers bound,
and ``make elab-hn-atomic`` reads the wrapper with the synthesis reader's
rules for latches, loops, undriven nets and reads past the end of an array.
Both pass.

In the slice and the fabric
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The slice bench has sixteen tests of these functions (``atomic_*``,
``excl_*``, ``stash_targets`` and ``partition_*`` in ``make test-hn-all``).
On the simulator with seed 1 they pass with 124,279 checks, none failed,
also with ``lse_hn_atom_chk`` and the unit checkers bound. We removed the
empty cycle behind the ALU pass in a copy of the design, and
``atomic_parallel`` and ``atomic_retry`` then hung. An inverted partition
assertion in a copy of the checker fired in ``hn_smoke_replace``.


The top-level tests of these functions were run on the small build with
seed 1, after they were wired into the slice, in the simulator and in
Verilator with the same counts. ``random``, ``coherent``, ``sharing``,
``latency``, ``throughput``, ``err_inject`` and ``iso_recovery`` were run in
both as well and passed: 24 cycles of hit latency, 0.888 lines per cycle,
451 of 451 single-bit errors corrected and counted, and the silent cluster
isolated after 1,202 cycles with the blocked transactions done 296 cycles
later (295 in the simulator).

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - test
     - result
     - checks
   * - ``atom_store``, ``atom_load``
     - pass, 128 atomics each
     - 17,978 and 20,666, none failed
   * - ``atom_swap``, ``atom_compare``
     - pass, 16 and 20 atomics
     - 4,522 and 5,110, none failed
   * - ``atom_counters``
     - pass, 256 AtomicLoad ADD on four shared counters
     - 11,606, none failed
   * - ``atom_illegal``
     - pass, six refused sizes and alignments
     - 3,440, none failed
   * - ``atom_stash``
     - pass, five stash snoops
     - 2,912, none failed
   * - ``atom_partition``
     - pass, working-set hit rate 1.000 next to a stream in another
       partition, no allocation under a zero mask
     - 11,979, none failed
   * - ``atom_cas_lock``
     - fail, 130 atomics correct, then the closing read of a data line
       returns the value before the last store
     - 9,336, 2 failed
   * - ``excl_loop``
     - fail, 3 exclusive CleanUniques passed and 3 failed, then the closing
       read returns the value before the last store
     - 3,955, 2 failed

In both failures the closing read is a ReadOnce from cluster 0, which at that
point holds the line dirty from its own last store. The filter shows cluster
0 as the owner, so the home does not snoop it and answers from memory. The
specification does not say what a ReadOnce from a holder of the line
returns, and the tests expect the cluster's own newest value.

Timing
~~~~~~

``make synth-lse_hn_atomic`` synthesizes the ALU alone at the ASAP7 slow
corner and 3,125 ps. It meets the clock with +916.7 ps of setup slack
(15,178 cells, 3,788 flops), and the worst path is the upper 33-bit add of
stage 2. The four earlier versions, with the whole 65-bit add in stage 2, met
the clock by only 109.1 to 187.9 ps, so the add was split.
