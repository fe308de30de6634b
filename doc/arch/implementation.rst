Implementation
--------------

The fabric is synthesized unit by unit at the ASAP7 slow corner (SS, RVT,
0.63 V, 100 C) against one set of constraints, ``syn/lse.sdc``, at the
3,125 ps clock of 320 MHz. Units that are repeated in the mesh are
synthesized once in each shape they take, with the parameters that the small
and large tops give them. The small build is then synthesized whole, and the
large build is built from a netlist of each of its units. The
units are taken through placement and routing one by one with the stock
OpenROAD-flow-scripts on its asap7 platform, at a slow and a fast corner,
and each routed netlist is proved equal to its RTL.
The tools behind each step and their versions are listed in
``tools/README.rst``.

Targets
~~~~~~~

.. list-table::
   :header-rows: 1

   * - target
     - what it does
     - output
   * - ``make synth``
     - synthesizes every unit of the table below, the small build and the
       large build, repairs each netlist for hold and times it at both
       corners, writes a summary per unit and prints the table; fails on a
       negative slack or a step that did not finish
     - ``build/syn/<unit>/``, ``build/syn/table.txt``
   * - ``make synth-<unit>``
     - the same for one unit
     - ``build/syn/<unit>/summary.txt``
   * - ``make synth-large``
     - the large build from its units (Large build): the top with its units
       as boxes, each box synthesized and timed alone, the netlists joined,
       and the top timed with every box in place
     - ``build/syn/lse_noc_large/``
   * - ``make synth-large-whole``
     - the large build in one run with its units kept, stopped after an hour
       or at 10 GB of memory
     - ``build/syn/lse_noc_large_whole/``
   * - ``make synth-large-units``
     - synthesizes each unit shape of the large build, writes each as a
       timing model and times the large top from the models
       (``make sta-large`` alone redoes the last part)
     - ``build/syn/lse_noc_large_units/``, ``build/syn/table_large.txt``
   * - ``make equiv-xp``
     - proves the synthesized corner crosspoint equal to its RTL
     - ``build/syn/equiv_xp/``
   * - ``make pnr``
     - places and routes every block of ``syn/pnr/blocks.mk``, or those of
       ``PNR_BLOCKS`` given on the command line, one after another, checks
       each routed netlist against its RTL and prints one table with the
       figures, run times and hold buffers of each; fails on a missing
       figure, a DRC, an unrouted net, a negative slack or a check that is
       not proved
     - ``build/pnr/``, ``build/pnr/table.txt``
   * - ``make pnr-<block>``
     - the layout of one block, timed at both corners after routing
     - ``build/pnr/summary_<block>.txt``
   * - ``make equiv-pnr-<block>``
     - proves the routed netlist of one block equal to its RTL, with the RAM
       macros compared at their pins
     - ``build/pnr/equiv_<block>/``
   * - ``make gls``
     - runs one top-level test (``GLS_TEST``, default ``sharing``) on the
       synthesized small build with the macro models
     - ``build/gls/``
   * - ``make gls-xstart``
     - resets the synthesized small build from unknown flops and checks that
       every control output is known from then on
     - ``build/gls/xstart.log``

Settings live outside the tool folder. ``syn/platform.mk`` names the cell
libraries, LEF and wire values of the installed platform, which are read in
place under ``FLOW_HOME`` and never copied. Only the targets above read them,
and each stops at once with a plain message when ``FLOW_HOME`` is unset or a
platform file is missing, so lint, elaboration and the tests need no
variable of the layout flow. ``syn/units.mk`` gives each synthesized unit its top
module, file lists and parameters. ``syn/pnr/blocks.mk`` lists the blocks
that are laid out and the reduced sizes of those that need them,
``syn/pnr/config.mk`` holds the flow variables of the layout for every block,
and ``syn/pnr/final_timing.tcl`` writes the per-corner timing and the routing
counts of the routed design.

Constraints
~~~~~~~~~~~

Every port of a unit faces a register in the next unit, so the port delays
stand for that register and the wire to it.

.. list-table::
   :header-rows: 1

   * - item
     - value
     - reason
   * - clock ``clk``
     - 3,125 ps
     - 320 MHz target
   * - setup uncertainty
     - 50 ps
     - jitter and skew before the clock tree exists
   * - hold uncertainty
     - 10 ps
     - no jitter on one edge, skew is timed in layout
   * - input and output delay, maximum
     - 937.5 ps (30% of the period)
     - wire to the neighbouring unit and margin
   * - input delay, minimum
     - 35 ps
     - fastest clock-to-output of the sending register at the fast corner
   * - output delay, minimum
     - -20 ps
     - hold time of the receiving register at the slow corner
   * - input drive, output load
     - ``BUFx2_ASAP7_75t_R``, 1 fF to 4 fF
     - a short wire to one register
   * - false path from ``rst_n``
     - every path from the port
     - asynchronous assertion, which leaves recovery and removal on a
       unit's reset nets, all of which start at this port, untimed in
       synthesis and in layout (Not run)

Port delays count from the arrival of ``clk`` at one flop of the unit
(``-reference_pin``). The register across the boundary hangs on a tree that
the full design balances to the same insertion delay, so after the clock
tree is built each corner's ports see that corner's insertion delay. Before
the tree, and in synthesis, the clock is ideal and the delays count from its
edge. The clock tree is built with a skew limit of 40 ps, because the spread
of the other flops around the reference flop is paid at the ports in hold.
An earlier scheme gave a virtual port clock the latency of the built tree,
but one latency had to span both corners, and the difference between the
slow and fast trees was charged to every port in hold.

RAM macros
~~~~~~~~~~

Every array sits behind one of two wrappers, ``lse_ram_sp`` (one port) and
``lse_ram_1r1w`` (one read and one write port). An array of 4,096 bits or
fewer stays in flops. A larger one is tiled inside its wrapper from the
asap7 platform macros, so that synthesis times the macro access (218 ps from
the clock) and setup (50 ps) instead of guessing at a black box. The macros
are one-port RAMs without a write mask and 1R1W register files, whose mask
is tied high:

- one port: ``fakeram7_2048x39`` for arrays deeper than 512 words,
  ``fakeram7_256x256`` for 129 to 512 words, ``fakeram7_128x64`` for up to
  128 words;
- 1R1W: ``fakeregfile_32x46`` for up to 32 words, ``fakeregfile_128x64``
  above.

Words are split over rows of macros by their top address bits, and the bits
of a word over columns. The row of the last read selects the output, which
the macros hold between reads, so the wrappers behave as before. The
project's own simulation models of the five macros (``rtl/common/fake*.sv``)
are listed with the wrappers. Synthesis leaves the models out and takes the
macro cells from the platform library. The macro libraries have one view,
which serves both corners.

.. list-table::
   :header-rows: 1

   * - unit
     - array (words x bits, count)
     - macro
     - rows x columns per array
   * - ``lse_hn_slice`` (small)
     - SP 2048x584 (4)
     - ``fakeram7_2048x39``
     - 1 x 15
   * -
     - SP 512x864 (4)
     - ``fakeram7_256x256``
     - 2 x 4
   * -
     - SP 128x672 (4)
     - ``fakeram7_128x64``
     - 1 x 11
   * -
     - 1R1W 512x15 (4)
     - ``fakeregfile_128x64``
     - 4 x 1
   * -
     - 1R1W 72x261 (2)
     - ``fakeregfile_128x64``
     - 1 x 5
   * -
     - 1R1W 128x15 (4)
     - flops
     -
   * - ``lse_hn_slice`` (large)
     - SP 4096x584 (4)
     - ``fakeram7_2048x39``
     - 2 x 15
   * -
     - SP 512x1104 (4)
     - ``fakeram7_256x256``
     - 2 x 5
   * -
     - SP 256x656 (4)
     - ``fakeram7_256x256``
     - 1 x 3
   * -
     - 1R1W 512x15 (4)
     - ``fakeregfile_128x64``
     - 4 x 1
   * -
     - 1R1W 72x261 (2)
     - ``fakeregfile_128x64``
     - 1 x 5
   * -
     - 1R1W 256x15 (4)
     - flops
     -
   * - ``lse_mem_port``
     - 1R1W 128x261 (1)
     - ``fakeregfile_128x64``
     - 1 x 5
   * -
     - 1R1W 32x292 (1)
     - ``fakeregfile_32x46``
     - 1 x 7
   * - ``lse_cluster_port``
     - 1R1W 8x387 (1), 4x387 (1)
     - flops
     -

Units and sizes
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - name
     - module
     - taken from
   * - ``lse_xp_corner``
     - ``lse_xp``
     - crosspoint 0 of the small build, four device ports
   * - ``lse_xp_middle``
     - ``lse_xp``
     - crosspoint 5 of the large build, two device ports
   * - ``lse_cluster_port_small``, ``_large``
     - ``lse_cluster_port``
     - cluster 0 with 2 and with 8 slices
   * - ``lse_mem_port``
     - ``lse_mem_port``
     - memory port 0, the same in both builds
   * - ``lse_misc_node_small``, ``_large``
     - ``lse_misc_node``
     - 4 clusters and 4 crosspoints, 16 clusters and 16 crosspoints
   * - ``lse_hn_slice_small``, ``_large``
     - ``lse_hn_slice``
     - slice 0 with 512 and with 1,024 cache sets, 4 and 16 clusters
   * - ``lse_hn_atomic``
     - ``lse_hn_atomic``
     - the far-atomic ALU of a slice
   * - ``lse_io_bridge_small``, ``_large``
     - ``lse_io_bridge``
     - I/O bridge 0 with 2 and with 8 slices
   * - ``lse_io_home``
     - ``lse_io_home``
     - the I/O home of the small build
   * - ``lse_noc_small``
     - ``lse_noc_small``
     - the whole small build
   * - ``lse_noc_large``
     - ``lse_noc_large``
     - the whole large build, from its units (``make synth-large``)

Results
~~~~~~~

Setup is the worst slack of the synthesized netlist at the slow corner with
an ideal clock and wires by fan-out, which is the synthesis wire model. The
estimate is the synthesis tool's own estimate of the layout, with wires,
clock tree and port buffers. Synthesis times setup only, so the router's
timer then takes the netlist, times hold at both corners with an ideal
clock, pads every path that misses hold at either corner with delay cells,
and writes the netlist again with them (``tools/hold_repair.tcl``). Ideal
wires is the repaired netlist timed by that timer without wire loads, and
the hold columns are of the repaired netlist, beside the fast-corner hold
before the repair. Cells, area and setup are of the netlist before the
repair. A unit passes only if setup, estimate, ideal wires and both holds
are met. We want 150 ps of setup in every unit and in the whole small
build, because placement and routing take about that much. The area
includes the macros.

Every row comes from one ``make synth`` run of commit ``8b9e1b0``, whose RTL
is unchanged since ``52186d6``, with four threads on a machine of eight
cores shared with other runs.

.. list-table::
   :header-rows: 1

   * - unit (``make synth-<unit>``)
     - cells
     - area (um2)
     - flops
     - macros
     - setup (ps)
     - estimate (ps)
     - ideal wires (ps)
     - hold fast before repair (ps)
     - hold buffers
     - hold slow (ps)
     - hold fast (ps)
     - result
   * - ``lse_xp_corner``
     - 118,591
     - 17,229
     - 27,339
     - 0
     - 646.5
     - 201
     - 1,208.0
     - 8.4
     - 0
     - 17.7
     - 8.4
     - pass
   * - ``lse_xp_middle``
     - 94,510
     - 13,863
     - 22,214
     - 0
     - 833.7
     - 320
     - 1,220.4
     - 8.4
     - 0
     - 17.7
     - 8.4
     - pass
   * - ``lse_cluster_port_small``
     - 82,489
     - 12,602
     - 19,215
     - 0
     - 343.4
     - 86
     - 818.4
     - 9.8
     - 0
     - 18.1
     - 9.8
     - pass
   * - ``lse_cluster_port_large``
     - 85,643
     - 13,132
     - 19,914
     - 0
     - 295.6
     - 112
     - 773.6
     - 9.0
     - 0
     - 17.0
     - 9.0
     - pass
   * - ``lse_mem_port``
     - 72,080
     - 12,320
     - 17,012
     - 12
     - 376.4
     - 270
     - 922.6
     - -10.2
     - 862
     - 12.1
     - 8.4
     - pass
   * - ``lse_misc_node_small``
     - 6,757
     - 1,006
     - 1,523
     - 0
     - 205.0
     - 297
     - 784.9
     - 8.9
     - 0
     - 10.3
     - 8.9
     - pass
   * - ``lse_misc_node_large``
     - 8,815
     - 1,346
     - 1,993
     - 0
     - 63.1
     - 99
     - 528.2
     - 10.6
     - 0
     - 10.3
     - 10.6
     - pass (setup under 150 ps)
   * - ``lse_hn_slice_small``
     - 331,205
     - 360,300
     - 67,221
     - 162
     - 146.9
     - 6
     - 739.8
     - 3.0
     - 0
     - 10.3
     - 3.0
     - pass (setup under 150 ps)
   * - ``lse_hn_slice_large``
     - 409,429
     - 612,973
     - 83,478
     - 198
     - 189.5
     - 0
     - 579.7
     - 4.4
     - 0
     - 10.3
     - 4.4
     - pass
   * - ``lse_hn_atomic``
     - 15,179
     - 2,191
     - 3,788
     - 0
     - 916.7
     - 790
     - 1,117.9
     - 8.4
     - 0
     - 38.9
     - 8.4
     - pass
   * - ``lse_io_bridge_small``
     - 137,741
     - 21,651
     - 26,004
     - 18
     - 590.8
     - 242
     - 1,118.1
     - -7.2
     - 398
     - 10.3
     - 1.1
     - pass
   * - ``lse_io_bridge_large``
     - 137,891
     - 21,760
     - 26,302
     - 18
     - 483.7
     - 160
     - 1,046.9
     - -7.2
     - 419
     - 10.3
     - 1.0
     - pass
   * - ``lse_io_home``
     - 34,749
     - 5,436
     - 6,468
     - 7
     - 213.7
     - 200
     - 873.8
     - -1.6
     - 64
     - 22.9
     - 1.2
     - pass
   * - ``lse_noc_small``
     - 1,737,719
     - 890,431
     - 380,018
     - 391
     - 91.3
     - 18
     - 699.7
     - -10.2
     - 5,194
     - 16.6
     - 8.2
     - pass (setup under 150 ps)

The worst misses of the hold before the repair lie on the write pins of
the register file macros, which a flop drives through one inverter: the
platform gives each macro one timing view, with a hold time of 50 ps at
every corner. The repaired netlists of the memory port and the I/O home were
proved equal to their RTL (``make equiv-unit-lse_mem_port``, ``make
equiv-unit-lse_io_home``). That of the small I/O bridge was not: the check
left the same three compare points undecided when its 1,800 s budget ran
out, on the repaired netlist and on the netlist before the repair alike
(``make equiv-unit-lse_io_bridge_small``, the latter with ``EQ_NETLIST``).
The other units' repaired netlists were not checked. Layout repairs hold again after its clock tree,
from a netlist synthesized without this repair.

Setup misses 150 ps in these places:

- ``lse_noc_small`` (91.3 ps), from the maintenance entry's valid flag in
  the tracker of the slice at port 1 of crosspoint 0
  (``u_req_side.u_tracker.valid_q[63]``) into the CAM's next valid flags
  (``u_cam.next_valid_q``), 29 levels.
- ``lse_hn_slice_small`` (146.9 ps), from the retry unit's consume flag
  (``u_req_side.u_tracker.u_retry.consume_q``) into a grant queue count, 42
  levels.
- ``lse_misc_node_large`` (63.1 ps), from the DVM table's send flags
  (``u_dvm.to_send_q``) through a priority chain over the clusters into the
  egress SNP register (``u_egress.snp_q``).

The large slice alone meets by 189.5 ps, from the maintenance entry's valid
flag into the tracker's next free entry (``u_tracker.free_idx_q``), 53
levels. The slices of the large build are synthesized again as boxes of
``make synth-large`` with their own node IDs and slice index, and there they
give other figures (Large build).

The synthesis tool builds each unit for the clock and trades all spare time
for area, aiming at its own estimate of the layout rather than at the wire
model. The setup figure of a path therefore moves by up to about 200 ps
between runs of like RTL, and a path that meets in its unit alone can miss
in the whole small build or in another box of the same unit. The eight
slice boxes of the large build, which differ only in their node IDs and
slice index, gave setups from -37.4 ps to 189.5 ps (Large build).

Paths reworked in the RTL
~~~~~~~~~~~~~~~~~~~~~~~~~

Paths that came within 100 ps of the clock in earlier runs were reworked as
follows. Latency and throughput are unchanged unless a change says
otherwise.

- Each crosspoint input keeps the route, drop bit and age of its buffer
  head in registers, loaded a cycle ahead (see the crosspoint notes,
  Pipeline), so that the output arbiter no longer follows a buffer read.
- The round-robin arbiter builds its new mask from the prefix that chose
  the grant, not from a second prefix of the grant.
- The cluster port's grant table decodes each home and class to a counter
  of its own with constant compares, with no slot search, and the request
  table picks its candidates from registers and applies the entry used in
  the cycle last.
- The I/O home reads the entry of every region's candidate before the
  grant and picks one with the one-hot grant. Its AR and AW outputs have a
  skid register each, and a request is issued only while the skid register
  is empty. Issue follows ``noc_ready`` a cycle late.
- The I/O bridge keeps the whole entry of each issue queue head in a
  register, decodes the sender of a response on ingress, and finds the
  lowest resend entry with a prefix OR.
- The I/O bridge compares the line of each issue queue head with every
  entry a cycle ahead, into 6 x 64 match registers. The grant then only
  picks one head's busy flag, where it used to select the head's line and
  compare it with all 64 entries before the issue, the head pop and the
  queue counts. A held entry keeps its info, so the answer is the same in
  every cycle, and the bridge's checker compares it with the check after the
  grant. In the whole small build this path missed by 112.1 ps, while the
  bridge alone met it, because the tool traded its slack for area across
  the larger design.
- The I/O bridge's splitter hands on the first and last byte of each run,
  and the allocator finds the request size of a device access from its
  stage registers, beside the address map. The size search had ended the
  splitter's path from its address queue through the run length.
- The slice's snoop engine chooses its entry a cycle ahead together with a
  copy of that entry's pending vector, and takes the lowest cluster from a
  one-hot vector.
- The tracker picks the victim release as a one-hot vector, and blocked
  entries follow a release one cycle later, from registers.
- The slice's memory request pick, the pipe's pass pick and the snoop
  responses use the one-hot grant or the entry's own flags, where a loop
  that kept the last match chained through every requester.
- The slice's address map folds the stripe bits in balanced parity trees,
  and the memory request pick is registered before its two stages. A memory
  request leaves a cycle later, and hits are not affected.
- An urgent walker pass blocks the pass pick after the arbiter, the pass
  held in the issue register is left out of the next round by its
  registered one-hot grant, and the one-hot pick is an OR in groups of 16.
- The maintenance entry's start is registered. A start one cycle late is
  safe, because the walker's poison wait also waits for the allocation.
- The filter write-back registers the decision's write and the double-bit
  flags apart and merges them per way after the registers. The pass
  arbiter's write-back bank mask comes from registers of its own.
- A copy that waited for a fill starts a cycle after the last beat.
- The CAM's reservation hit for an allocation leaves out the allocation's
  valid flag, which settles behind the class admission. The results of the
  compare are used only with an allocation, so the hit tests the tracker's
  maintenance allocation flag, where it used to test the end of the
  reservation, which carries the valid flag.

A bank of the large slice's data array spans two rows of macros, and it is
built as two RAMs with their own address and enable, so that no gate drives
the address pins of all 30 macros.

Layout
~~~~~~

The blocks of ``syn/pnr/blocks.mk``, every unit shape of the small build and
the middle crosspoint of the large one, are laid out with one flow config
(``syn/pnr/config.mk``) and one SDC (``syn/lse.sdc``). ``make pnr-<block>``
synthesizes the block again at its sizes and hands the netlist to the flow,
which runs floorplan, macro placement, placement, clock tree, global and
detailed routing and fill. Setup is repaired at the slow corner and hold at
both, with a 5 ps margin. The routed design is then extracted and timed at
both corners, and its nets are counted, by ``syn/pnr/final_timing.tcl``.
Port buffers are left out, because every port faces a register in the next
unit. Cores are kept at half use, and at 45% for the slice, whose area is
three quarters macros.

Blocks are laid out whole at the sizes of ``syn/units.mk`` where the layout
fits in the time of a release run. This held for both crosspoints, the
cluster port, the memory port and the I/O bridge, although all of them are
past 40,000 cells. The slice is past 300,000 cells at full size and still
past 200,000 with a smaller tracker, because most of its logic is data
buffers, queues and ECC, which no size parameter reaches. It is laid out at
reduced sizes (16 tracker entries, 256 filter sets and 128 cache sets,
otherwise slice 0 of the small build), where every array that sits in
macros at full size still does: 108 ``fakeram7_128x64``, 24
``fakeram7_256x256`` and 12 ``fakeregfile_32x46``.

Macro pins
^^^^^^^^^^

The signal pins of every platform macro are 24 nm squares on M4 along one
edge, and the macro's own M4 power straps start 24 nm behind them. The macro
placer puts the pins on the horizontal M4 tracks but leaves each macro
anywhere in x. Where a vertical M5 track crossed a pin, the router dropped a
via into it, and the via's M4 metal came within the corner and end-of-line
spacing of the straps. The register files also leave a 76 nm gap without
obstruction between their pins and the M4 obstruction, and a congested
router reached the pins through vias in that gap, which collide with the
straps in the same way. The straps and pins are fixed, so no iteration of
the router can mend either.

``syn/pnr/macro_tracks.tcl`` runs after macro placement. It moves each macro
right by less than one M5 pitch (48 nm), so that the outer edge of its pins
lies 21 nm inside the nearest M5 track and no track crosses a pin. Where a
macro has the gap behind its pins, it blocks M5 over the gap, one M5 spacing
clear of the track outside the pins. Vias then land beside the pins, clear
of the straps. The halo stays at 2 um, because a wider one did not help.
The runs below are the flow on ``syn/pnr/config.mk`` with the same netlists
as ``make pnr-lse_mem_port`` and ``make pnr-lse_io_bridge_small``, the 6 um
runs with ``MACRO_PLACE_HALO`` and ``MACRO_ROWS_HALO_X`` set to 6 on the
command line.

.. list-table::
   :header-rows: 1

   * - run
     - router violations left
   * - memory port, 2 um halo, as placed (last round)
     - 402, 377 of them M4 spacing at the ``fakeregfile_128x64`` pins
   * - memory port, 6 um halo, as placed
     - 289, all at the pins of one ``fakeregfile_128x64``
   * - memory port, 6 um halo, pins off the tracks
     - 52, all at the one macro whose pins faced the die edge
   * - memory port, 2 um halo, pins off the tracks
     - 0, in two runs of the same netlist
   * - I/O bridge, 2 um halo, pins off the tracks
     - 151, at the pins of two ``fakeregfile_128x64``, from vias in the gap
   * - I/O bridge and memory port, 2 um halo, pins off the tracks, gap
       blocked
     - 0

The fakeram macros are obstructed on M4 up to their edge, so only the
register files get the blockage.

Results
^^^^^^^

Each row names the commit of the RTL it was laid out from. Every block but
the slice was laid out again from ``93d99c4``. The RTL had changed in these
ways since the earlier layouts:

- The cluster port was split into its request path, its control and its
  upstream side (``lse_cp_req_path``, ``lse_cp_control`` and
  ``lse_cp_upstream``), and the write side of the memory port into
  ``lse_mem_wr_data`` and ``lse_mem_wr_rsp``. Their behaviour was kept.
- The misc node poisons the data it returns for an atomic at an unmapped
  address.
- The splitter of the I/O bridge hands on the first and last byte of each
  run, and its allocator takes the request size from its stage registers
  (``c98465a``).
- The crosspoints lost an internal output that nothing read. The I/O home
  and the common library changed only in comments and formatting, apart from
  two unused package constants. These blocks were laid out again as well, so
  that every row but the slice's comes from one tree, with the macro step
  and with the synthesis stages in the check.

Every block laid out again met setup and hold at both corners, with no
router DRC violation and no unrouted net, and every routed netlist was
proved equal to its RTL. Both crosspoints came out with the same cells,
area and slacks as in their earlier layouts.

.. list-table::
   :header-rows: 1

   * - block (``make pnr-<block>``)
     - sizes
     - RTL
     - cells
     - area (um2)
     - setup slow (ps)
     - setup fast (ps)
     - hold slow (ps)
     - hold fast (ps)
     - router DRC
     - unrouted nets
     - equivalence (``make equiv-pnr-<block>``)
   * - ``lse_xp_middle``
     - full
     - ``93d99c4``
     - 106,546
     - 14,702.4
     - 1,366.5
     - 1,763.5
     - 8.5
     - 8.9
     - 0
     - 0
     - equivalent
   * - ``lse_xp_corner``
     - full
     - ``93d99c4``
     - 132,647
     - 18,148.8
     - 1,247.1
     - 1,711.3
     - 8.9
     - 11.2
     - 0
     - 0
     - equivalent
   * - ``lse_cluster_port_small``
     - full
     - ``2d2d2e4``
     - 93,684
     - 13,360.3
     - 1,140.2
     - 1,659.8
     - 7.7
     - 5.9
     - 0
     - 0
     - equivalent
   * - ``lse_hn_slice_reduced``
     - reduced
     - ``f6d3cf4``
     - 280,942
     - 143,962.0
     - 739.9
     - 1,462.2
     - 45.5
     - 13.8
     - 0
     - 0
     - not proved (see below)
   * - ``lse_mem_port``
     - full
     - ``a59e9eb``
     - 82,528
     - 13,221.7
     - 1,007.7
     - 1,582.9
     - 13.9
     - 14.0
     - 0
     - 0
     - equivalent
   * - ``lse_io_bridge_small``
     - full
     - ``93d99c4``
     - 154,125
     - 23,174.7
     - 1,237.3
     - 1,790.7
     - 15.1
     - 13.9
     - 0
     - 0
     - equivalent
   * - ``lse_io_home``
     - full
     - ``93d99c4``
     - 39,761
     - 5,886.5
     - 969.5
     - 1,113.0
     - 12.7
     - 8.5
     - 0
     - 0
     - equivalent
   * - ``lse_misc_node_small``
     - full
     - ``93d99c4``
     - 7,583
     - 1,044.4
     - 1,533.1
     - 1,854.9
     - 8.0
     - 12.3
     - 0
     - 0
     - equivalent

The cells are the flow's count of standard cells in the routed design, and
the area is that of the cells and macros. Slack is the worst over every path
group, ports included. The RTL of the cluster port at ``2d2d2e4``, of the
memory port at ``a59e9eb`` and of the slice at ``f6d3cf4`` is that of this
tree. The other blocks' RTL has not changed since ``93d99c4``.

The run times below are wall times on two threads of a machine shared with
other runs, except those of the cluster port, memory port and slice, which
ran with ``make pnr PNR_THREADS=4`` on a machine of eight cores shared with
other runs. Layout is the flow from floorplan to the finished design, and its
memory is the peak of the flow. Hold repair runs after the clock tree and
again after global routing, and the table gives the buffers of each.

.. list-table::
   :header-rows: 1

   * - block
     - synthesis (s)
     - layout (s)
     - layout memory (GB)
     - equivalence (s)
     - hold buffers (clock tree, global route)
   * - ``lse_xp_middle``
     - 27
     - 446
     - 1.8
     - 90
     - 942, 1,259
   * - ``lse_xp_corner``
     - 34
     - 536
     - 2.2
     - 113
     - 105, 1,600
   * - ``lse_cluster_port_small``
     - 13
     - 125
     - 1.5
     - 38
     - 72, 1,015
   * - ``lse_mem_port``
     - 8
     - 110
     - 1.3
     - 16
     - 1,298, 814
   * - ``lse_io_bridge_small``
     - 71
     - 844
     - 2.5
     - 284
     - 1,157, 1,954
   * - ``lse_io_home``
     - 15
     - 231
     - 0.8
     - 52
     - 251, 526
   * - ``lse_misc_node_small``
     - 3
     - 111
     - 0.4
     - 17
     - 56, 86

The slice at ``f6d3cf4`` took 34 s of synthesis and 406 s of layout in
4.0 GB, with 727 and 860 hold buffers, and its equivalence check 1,511 s.
An earlier run of the middle crosspoint, with a virtual port clock, missed
port hold by 82.9 ps at the slow corner and 203.3 ps at the fast one after
over 20,000 hold buffers.

Equivalence
^^^^^^^^^^^

Each routed netlist is proved equal to the RTL at the block's sizes with
registers free, the RAM macros as boxes compared at their pins, and the
taps, fillers and decaps ignored. The synthesis run that made the netlist
also writes its inner stages, and the check takes them as hints. A stage
names the macros without defining them, and the checker leaves out a stage
with an undefined module, so each stage gets the box stubs of the reference.
The equivalence times in the table above include writing the reference.
Without the stages, the earlier checks of the cluster port and the slice
stopped unfinished, and that of the memory port took 9 minutes.

The routed slice is not proved. The checker refuses the slice's stages as
too large, and without them it found no answer within its 1,800 s budget,
at 1.6 GB, even for the synthesized netlist at the reduced sizes (213,169
cells, not laid out). The routed slice of ``f6d3cf4`` gave no answer either,
once as ``make pnr`` runs the check and once with the reset named in the job
(``rst_n`` low for one cycle, as the unit checks have it), when it found no
relation for 5,127 registers before its budget ran out. The slice therefore needs a check unit by unit, and a
layout whose routed netlist keeps the slice's units as modules, which the
flow does not yet give.


Gate-level runs
~~~~~~~~~~~~~~~

The synthesized small build (``make synth-lse_noc_small`` at ``8b9e1b0``,
1,737,719 cells before the hold repair, 5,194 delay cells from it, and 391
macros) runs in the simulator with the platform's RVT cell models,
timing off, and the project's models of the macros. Every flop starts
unknown, because the simulator is four-state and the cell models set none.
The netlist keeps no hierarchy, so the testbench's watch of the I/O bridges'
crosspoint channels is left out of the gate-level build (``LSE_GLS``), and
no I/O test runs there.

.. list-table::
   :header-rows: 1

   * - run
     - result
     - make target
   * - reset from unknown flops, every valid, credit, ready, link
       handshake, interrupt and APB output checked on every edge after the
       reset input is released
     - pass: ``noc_ready`` asserted 516 cycles after the release, as in the
       RTL, and 716 edges checked with no unknown control output
     - ``make gls-xstart``
   * - ``coherent`` (576 reads, writes and evictions from every cluster,
       checked by the reference model)
     - not run on this netlist. On an earlier netlist it was stopped by its
       3,600 s time-out after 10.8 minutes of CPU on a loaded machine, with
       no summary line
     - ``make gls GLS_TEST=coherent``
   * - ``sharing`` (ownership passed around all four clusters, checked by
       the reference model)
     - pass: 12,141 checks passed and none failed, in 111 s and 4.1 GB
     - ``make gls``


Large build
~~~~~~~~~~~

The large build does not fit a shared machine of 24 GB as one run. A flat
run ran out of memory after 904 s at 12.3 GB resident, still in the
word-level optimization that follows elaboration, and a run with the units
kept (now ``make synth-large-whole``) was stopped unfinished in that step
after 41 minutes. The small build alone takes 4.7 GB.

``make synth-large`` therefore builds the large build from its units:

- the top is synthesized with every unit as a box, one box for each set of
  parameters, which gives 50 boxes (16 crosspoints, 16 cluster ports, 8
  slices, 6 memory ports, 2 I/O bridges, the I/O home and the misc node);
- each box is synthesized alone with its own parameters against the unit
  constraints, with its RAM macros tiled as in the units, repaired for hold
  and timed again at both corners;
- each box is written as a timing model of one cell at each corner from its
  own netlist;
- the box netlists and the top are joined into one netlist of the whole
  build (``build/syn/lse_noc_large/lse_noc_large.v``), and the top is timed
  with every box in place, which checks the paths between units at both
  corners.

The whole is not timed flat, because the router's timer took 4.7 GB for the
1.7 million cells of the small build and would want some 19 GB for the large
one. Inside a box every path is timed on its own netlist, and between boxes
every path is timed through the models.

``make synth-large`` ran as part of ``make synth`` on commit ``8b9e1b0``,
with two boxes at a time on one thread each, in 2,241 s on a machine of
eight cores shared with other runs; the runs of the boxes and their timing
add up to 4,367 s. The top was timed with its 50 box models in 19 s and
3.1 GB, the largest memory of any step. Each box is repaired for hold like
a unit before its models are written and the netlists are joined. Cells,
area, flops and macros are summed over the boxes and the top (before the
hold repair), and each slack is the worst over the boxes and the top. The
target fails, because slice 3 misses setup.

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - cells
     - 6,977,262, and 6,097 delay cells from the hold repair
   * - area (um2)
     - 5,467,434
   * - flops
     - 1,517,402
   * - macros
     - 1,699
   * - setup
     - -37.4 ps (slice 3)
   * - estimate
     - 0 ps (slice 0)
   * - ideal wires
     - 528.2 ps (misc node)
   * - hold slow
     - 10.3 ps
   * - hold fast
     - 1.0 ps (I/O bridge); before the repair -10.2 ps (memory ports),
       -7.2 ps (I/O bridges), -1.6 ps (I/O home)
   * - setup between units, top with box models
     - 755.2 ps
   * - hold between units, slow and fast
     - 15.5 ps and 7.8 ps

.. list-table::
   :header-rows: 1

   * - boxes
     - count
     - setup (ps)
     - estimate (ps)
     - hold delay cells
   * - slices
     - 8
     - -37.4 to 189.5
     - 0 to 80
     - 0
   * - crosspoints
     - 16
     - 410.2 to 854.8
     - 16 to 529
     - 0
   * - cluster ports
     - 16
     - 112.2 to 422.6
     - 36 to 254
     - 0
   * - memory ports
     - 6
     - 289.7 to 456.0
     - 270 to 472
     - 5,186
   * - I/O bridges
     - 2
     - 352.8 and 483.7
     - 262 and 160
     - 847
   * - I/O home
     - 1
     - 211.7
     - 113
     - 64
   * - misc node
     - 1
     - 63.1
     - 99
     - 0

Slice 3 misses setup by 37.4 ps, from the head of the DAT queue
(``u_channels.u_dat_queue.head_q``) through the pop, which waits on the data
unit's slot, into the snoop engine's wait flags
(``u_req_side.u_snoop.wait_q``), 33 levels. The slices by index gave
189.5 ps (0, the figures of ``lse_hn_slice_large`` alone), 136.1 ps (1),
122.8 ps (2), -37.4 ps (3), 95.3 ps (4), 153.8 ps (5), 9.9 ps (6) and
153.4 ps (7). Slice 6 meets by 9.9 ps, from the filter's clean hit flags
(``u_req_side.u_pipe.u_sf.res_hit_clean``) into the keep flag of the
pipeline's data stage (``u_req_side.u_pipe.u_data.keep_s1``).
Under 150 ps also lie three cluster ports (112.2 ps to 131.6 ps) and the
misc node (63.1 ps, from the DVM table's send flags into the egress SNP
register). Every estimate is met.

Not run
~~~~~~~

- The small and large builds are not laid out whole. The blocks whose RTL
  changed after their layout were not laid out again, and the routed slice
  is not proved (Layout).
- The ``coherent`` top-level test did not finish on the synthesized netlist
  within its time-out on a machine shared with other work. ``sharing`` is
  the top-level test that passed there (Gate-level runs).
- Recovery and removal on the reset nets are not timed, before or after
  layout, because a unit's reset tree starts at its ``rst_n`` port, which
  has a false path.
- The large build was not synthesized in one run, and it is not timed
  flat (Large build).
