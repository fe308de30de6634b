Common library
--------------

The common library holds the blocks every unit uses: FIFOs, the two halves of
the credit link, arbiters, the SECDED code, RAM wrappers, the reset
synchronizer and the head of every configuration page. Each is a small
parameterized module in ``rtl/common``, listed in ``rtl/common/common.f``
after ``lse_pkg``. The file list holds only synthesizable code.

.. list-table::
   :header-rows: 1

   * - module
     - parameters
     - purpose
   * - ``lse_fifo``
     - ``Width``, ``Depth``
     - flop FIFO, first word fall-through
   * - ``lse_credit_counter``
     - ``MaxCredits``
     - credits held by a sender
   * - ``lse_credit_grant``
     - ``Depth``
     - credits issued by a receiver
   * - ``lse_arb_rr``
     - ``Requesters``
     - round-robin arbiter
   * - ``lse_arb_age``
     - ``Requesters``, ``AgeWidth``
     - oldest first, round robin among equal ages
   * - ``lse_secded_enc``, ``lse_secded_dec``
     - ``DataWidth``
     - SECDED encoder and decoder, with ``lse_secded_pkg``
   * - ``lse_ram_sp``, ``lse_ram_1r1w``
     - ``Words``, ``Width``
     - one-port RAM and 1R1W register file wrappers
   * - ``lse_reset_sync``
     - 
     - reset synchronizer
   * - ``lse_cfg_page``
     - ``NodeType``, ``NodeId``, ``Children``, ``ChildPages``, ``ErrSources``
     - discovery words and error record of a page
   * - ``lse_ras_record``
     - ``ErrSources``
     - error record, inside ``lse_cfg_page``

Every module with state takes ``clk`` and ``rst_n`` (asynchronous, active
low) and resets all of its control state. Data storage (FIFO entries, RAM
contents, held configuration payloads) is not reset.

FIFO
~~~~

``lse_fifo`` keeps its entries in flops with a read and a write pointer and an
occupancy count. ``rd_data`` is driven straight from the head entry, so it is
valid in the cycle ``rd_valid`` is high. ``wr_ready`` is low exactly when the
FIFO is full, so a write to a full FIFO is refused even if a read happens in
the same cycle. Any depth from 1 up is allowed, and pointers wrap without
needing a power of two. ``count`` is a register.

Credits
~~~~~~~

A sender counts its credits in ``lse_credit_counter``. The count starts at
zero, rises on ``crd_grant`` and falls on ``crd_spend``, and both in one
cycle leave it unchanged. ``crd_available`` is the count being non-zero. The
counter does not refuse a spend at zero or a grant past ``MaxCredits``, since
either means a broken partner, and its checker reports both.

A receiver issues credits with ``lse_credit_grant``. It owes ``Depth`` credits
after reset and sends one per cycle while ``grant_enable`` is high and any
are owed. Each ``slot_freed`` adds one to the amount owed. A slot freed while
nothing is owed is sent in the same cycle, so a steady flow does not wait a
cycle on the owed count. ``crd_pulse`` comes from a register.

With a sender that registers its flit and a receiver that pops in the cycle
after the flit lands, a credit comes back four cycles after it was spent, so
a buffer of four places carries one flit per cycle on a direct link. Every
register added on the way (mesh wires, link registers) adds to this loop and
must be covered by the depth.

Arbiters
~~~~~~~~

``lse_arb_rr`` keeps a mask of the requesters at or after its pointer. The
grant is the lowest masked requester, or the lowest requester when none is
masked, so the grant is combinational from ``req`` and the mask. On
``advance`` the mask moves past the granted requester. Without ``advance``
the same requester keeps priority, which lets a caller hold a grant across a
stall. After reset requester 0 has priority.

``lse_arb_age`` first finds the requesters that no other requester is older
than, comparing every pair in parallel to keep one compare level on the path,
and passes them to an ``lse_arb_rr``. Ties between equal ages are therefore
broken round robin with the same ``advance`` rule. Saturating the age field
is the caller's job.

SECDED
~~~~~~

The code is a Hsiao code. Each data bit has a column of odd weight, three or
more, in the parity check matrix, and each check bit has a weight-one
column. ``lse_secded_pkg::column`` takes the columns in order of weight and
then of value, and both the encoder and the decoder build their matrix from
it at elaboration, so the two can never disagree. The check width is
``check_width(DataWidth)`` and the code works for any ``DataWidth`` of 3 or
more.

.. list-table::
   :header-rows: 1

   * - data bits
     - check bits
   * - 20 to 26
     - 6
   * - 27 to 57
     - 7
   * - 58 to 64
     - 8

The decoder recomputes the check bits, and the syndrome is their XOR with the
stored ones. A syndrome equal to a data column flips that bit, and a
syndrome of one set bit names a check bit, which needs no correction. Both
report ``single_error``. Every other non-zero syndrome reports
``double_error`` and leaves the data unchanged. This includes odd syndromes
that match no column, which only three or more flipped bits can give, so
such a word is reported rather than miscorrected. The decoder is purely
combinational (one XOR tree, one compare per bit and a final XOR) and the
caller registers its outputs, which keeps one decode per stage.

RAM wrappers
~~~~~~~~~~~~

``lse_ram_sp`` is a one-port RAM with registered read data. A read
(``en`` high, ``we`` low) returns the word in the next cycle, and ``rdata``
holds until the next read. A write returns nothing. ``lse_ram_1r1w`` has a
read port and a write port, and a read of the word being written in the same
cycle returns the old word. Both contain a behavioral model for now, which is
also what synthesis sees. The PDK macros (one-port SRAM without write mask,
and 1R1W register files) will be instanced inside these wrappers, so units do
not change when they arrive. Neither wrapper resets its contents.

Reset synchronizer
~~~~~~~~~~~~~~~~~~

``lse_reset_sync`` is two flops reset by ``rst_n``. Its output falls with
``rst_n`` and rises on the second clock edge after ``rst_n`` rises.

Configuration page
~~~~~~~~~~~~~~~~~~

``lse_cfg_page`` sits between a crosspoint's ``xp_dev_cfg`` and the unit. It
serves word offsets below 0x40 (bytes 0x000 to 0x0FF) itself and answers them
from a register one cycle later, with ``err`` low and zero read data for a
write. Every other access is registered and passed on as ``page_unit_cfg`` one
cycle later with the offset unchanged, and the unit's ``unit_page_cfg`` answer
is registered once more on its way back. Because only one access is in flight
on the configuration ring, the local answer and the unit's answer never meet.

``lse_ras_record`` takes the ``unit_page_err`` events and the record register
writes. In one cycle it picks the most severe event (the lowest source on a
tie), compares its class with the recorded one, and updates the record, the
held interrupt levels and the corrected-error counter. The counter adds the
number of corrected events of the cycle, saturating, and the threshold
compare uses the sum. This is a 16-bit add and a 16-bit compare, inside the
stage budget. The register layout and the recording rules are in the
interface specification.

Checkers
~~~~~~~~

The assertions of the common library sit in bound checker modules:

.. list-table::
   :header-rows: 1

   * - checker
     - bound to
     - checks
   * - ``lse_fifo_chk``
     - ``lse_fifo``
     - no push when full, no pop when empty, count at most ``Depth`` and
       stepping with push and pop, ready and valid consistent with the count
   * - ``lse_credit_counter_chk``
     - ``lse_credit_counter``
     - count at most ``MaxCredits``, no spend at zero, ``MaxCredits`` fits the
       count
   * - ``lse_credit_grant_chk``
     - ``lse_credit_grant``
     - owed count at most ``Depth``, no freed slot while every credit is
       owed, no credit while not enabled
   * - ``lse_arb_chk``
     - ``lse_arb_rr``, ``lse_arb_age``
     - grant one-hot or empty, only to a requester, and never empty while
       someone requests

The checker modules and ``rtl/common/lse_common_binds.sv``, which holds the
``bind`` statements, are listed in ``dv/common/checkers.f`` and not in
``common.f``. A testbench or proof that wants the assertions adds
``-f dv/common/checkers.f`` after ``common.f``. The binds name modules, so
every instance in the design is checked.

Verification
~~~~~~~~~~~~

Each group of modules has a self-checking testbench in ``dv/common``, driven
by a seeded random generator of its own, so both simulators see the same
stimulus. ``make test-common`` runs each testbench in the simulator and in
Verilator, with the checkers bound. A run passes only if it exits with zero
and prints a count line with no failure.

.. list-table::
   :header-rows: 1

   * - testbench
     - modules
     - reference and cases
   * - ``tb_lse_fifo``
     - ``lse_fifo`` (depths 5, 1 and 4)
     - queue model, five load phases, reset in mid-traffic
   * - ``tb_lse_credit``
     - ``lse_credit_counter``, ``lse_credit_grant``, ``lse_fifo``
     - credit loop with sequence-numbered flits: no credit before enable,
       exactly ``Depth`` initial credits, one flit per cycle at full rate,
       no flit lost or duplicated, all credits back after draining, reset in
       mid-traffic
   * - ``tb_lse_arb``
     - ``lse_arb_rr`` (5), ``lse_arb_age`` (6, 3-bit age)
     - pointer model, equal shares with all requesting, oldest always wins,
       20,000 random cycles, reset
   * - ``tb_lse_secded``
     - encoder and decoder at 64, 26, 20 and 40 bits
     - every single and every double error of 24 words per width, all-zero
       and all-one words included
   * - ``tb_lse_ram``
     - ``lse_ram_sp``, ``lse_ram_1r1w``, ``lse_reset_sync``
     - array model with read-during-write, reset assertion and release timing
   * - ``tb_lse_cfg_page``
     - ``lse_cfg_page``, ``lse_ras_record``
     - directed rule checks with written-out values, then a register and
       record model under random accesses and random error events, unit
       accesses with random latency, reset in mid-traffic

Results with the default seeds, the same in both simulators:

.. list-table::
   :header-rows: 1

   * - testbench
     - checks passed
     - checks failed
   * - ``tb_lse_fifo``
     - 156,095
     - 0
   * - ``tb_lse_credit``
     - 24,326
     - 0
   * - ``tb_lse_arb``
     - 43,041
     - 0
   * - ``tb_lse_secded``
     - 111,988
     - 0
   * - ``tb_lse_ram``
     - 39,951
     - 0
   * - ``tb_lse_cfg_page``
     - 90,544
     - 0

We also changed one line at a time in each module (twelve changes, such as a
wrong empty flag, a missing overflow, no counter saturation or a reversed age
compare) and saw each testbench fail on its module, through a checker or a
compare.

We synthesized the larger modules alone at the ASAP7 slow corner against the
3.125 ns clock, with registers on their inputs and outputs where they have
none. The estimates below include wires and port buffers but come from
synthesis only, not from a layout.

.. list-table::
   :header-rows: 1

   * - module
     - parameters
     - cells
     - slack (ps)
   * - ``lse_secded_dec`` with registers
     - 64 data bits
     - 595
     - 1,743
   * - ``lse_cfg_page``
     - 4 sources, 30 children
     - 1,020
     - 1,409
   * - ``lse_arb_age``
     - 8 requesters
     - 296
     - 1,486
   * - ``lse_fifo``
     - 115 bits, 6 deep
     - 1,909
     - 1,778

No formal proof covers these modules yet, and the RAM wrappers have no macro
behind them.
