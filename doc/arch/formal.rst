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
     - the bound checkers in the simulator and in Verilator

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
contents, the second marked entry sits behind the first, and a marked flit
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
place, the head's age and lost count and the round-robin pointer of the head's
output, stay below *N*. We have not searched for the worst case, so *N* may
be higher than needed.

Run times
~~~~~~~~~

Measured with ``make -j4 formal`` on a shared 8-core host that was running
other jobs, so the times are upper bounds. The times of all proofs add up to
about 10 minutes, and the longest proof took 3 minutes.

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
arbiters, and ``lse_xp_sva`` bound into every ``lse_xp_channel``). Each states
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
- The mesh, the configuration ring and any unit above the crosspoint are not
  proved here.
