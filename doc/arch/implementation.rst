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
       ``PNR_BLOCKS`` given on the command line, one after another
       (``PNR_JOBS`` at once if given), checks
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

Every row comes from one plain ``make synth`` run of commit ``9b31475``,
whose RTL is that of this tree, on a clean clone, with four threads on a
machine of eight cores shared with a layout run and a CI run. It passed in
71.6 minutes, the large build included (Large build).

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
     - 72,012
     - 12,315
     - 17,012
     - 12
     - 412.2
     - 342
     - 880.1
     - -10.2
     - 864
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
     - 337,811
     - 361,235
     - 70,040
     - 162
     - 165.0
     - 91
     - 928.9
     - 6.2
     - 0
     - 10.3
     - 6.2
     - pass
   * - ``lse_hn_slice_large``
     - 422,676
     - 614,331
     - 86,392
     - 198
     - 190.6
     - 22
     - 864.2
     - 7.4
     - 0
     - 10.3
     - 7.4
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
     - 35,359
     - 5,481
     - 6,468
     - 7
     - 344.7
     - 58
     - 834.9
     - -1.6
     - 64
     - 22.9
     - 1.2
     - pass
   * - ``lse_noc_small``
     - 1,709,609
     - 887,112
     - 376,833
     - 391
     - 154.9
     - 81
     - 874.5
     - -11.1
     - 5,279
     - 16.3
     - 8.2
     - pass

The worst misses of the hold before the repair lie on the write pins of
the register file macros, which a flop drives through one inverter: the
platform gives each macro one timing view, with a hold time of 50 ps at
every corner. The repaired netlists of this table were checked against
their RTL unit by unit (``make equiv-unit-<unit>``, two threads, 1,800 s
budget each). Ten are proved equal: both crosspoints (67 s and 19 s), both
misc nodes (seconds each), the small cluster port (182 s), the memory port
(85 s), the far-atomic unit (7 s), the I/O home (52 s), the large I/O
bridge (175 s) and the large slice (391 s). Three gave no answer within the
budget: the small I/O bridge with three compare points left, the large
cluster port with seven, and the small slice, where no relation between the
registers was found. A second run of the I/O bridge and the cluster port on
three threads each left the same points open. The small build's netlist was not checked. The misc
nodes and the large cluster port were checked on the netlists of commit
``9b31475``, the others on those of commit ``ecbdd73``, which for these
units are the same as those of ``9b31475`` byte for byte, against the same
RTL (the crosspoints and the small cluster port were proved on both).
Layout repairs hold again after its clock tree, from a netlist synthesized
without this repair.

Setup misses 150 ps in one unit: ``lse_misc_node_large`` (63.1 ps), from the
DVM table's send flags (``u_dvm.to_send_q``) through a priority chain over
the clusters into the egress SNP register (``u_egress.snp_q``). The whole
small build meets by 154.9 ps, from the read pointer of a cluster port's
request FIFO into its request table, 23 levels.

Registering each DVM entry's next cluster and its node ID (commit
``ecbdd73``) took ``lse_misc_node_large`` to 234.9 ps and
``lse_misc_node_small`` to 222.9 ps, and the netlists above were proved
equal to that RTL (``make equiv-unit-<unit>`` with ``EQ_NETLIST``). In the
same ``make synth`` run the whole small build missed setup by 162.7 ps, in
slice 1 from the write-back unit's victim result register
(``u_req_side.u_pipe.u_decide.u_wb.vres_q``) into the tracker's pass
requests, 24 levels, though no slice line had changed; the flop and the
first six cells, each driving 30 to 155 loads, took 1,850 ps of it. The change was
taken back (commit ``3b407e8``), and the path remains the small build's
weak point.

The synthesis tool builds each unit for the clock and trades all spare time
for area, aiming at its own estimate of the layout rather than at the wire
model. The setup figure of a path therefore moves by up to about 200 ps
between runs of like RTL, and a path that meets in its unit alone can miss
in the whole small build or in another box of the same unit. In the whole
small build a path also loses some 250 to 400 ps against its unit alone,
because wires are estimated from the area of the whole design. The slices
are synthesized again as boxes of ``make synth-large`` with their own node
IDs and slice index, and there they give other figures (Large build).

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
- An urgent walker pass blocks the pass pick after the arbiter, and the pass
  held in the issue register is left out of the next round by its
  registered one-hot grant.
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

- The snoop engine counts a snoop data beat a cycle after it leaves the
  DAT queue, whose pop waits on the data unit's slot. The entry's wait flag
  stays up meanwhile, so a snoop completes a cycle later.
- The slice records ingress parity and protocol errors a cycle after their
  flit leaves its queue, and the pipeline sees ``cp_hn_isolate`` a cycle
  after the port raises it. Answers made by proxy for an isolated cluster
  come over the mesh later than that. The walker, which starts the purge,
  takes the port directly.
- The filter array finds the clean hit way and its vector word, and the
  first free, LOST and pending ways, at L+3 beside its compare, and the
  decision reads them from registers.
- The pass pick is a balanced OR tree. An OR in groups of 16, written as a
  loop, had been built as a chain through every requester.
- The data side takes the line and keep flag of an array read from the early
  victim read, not from the decision.
- The retry unit forms its queue pushes, owed counts and class counts per
  class and picks them by the early grant flags, because a RetryAck and a
  grant never share a cycle.
- The tracker registers a one-hot copy of the victim check's entry a cycle
  ahead, and the CAM compares the checked line and way with the entry's
  reservation at L+6. Retirement and the victim release are one-hot, the
  free entry search is a prefix OR, and a light copy of the maintenance
  entry's free flag drives admission and allocation.
- The memory port picks the line of the granted read slot by an OR of the
  one-hot grant and loads its AR register whenever the channel has room.
  The I/O home forms each region's write job before the grant.

A bank of the large slice's data array spans two rows of macros, and it is
built as two RAMs with their own address and enable, so that no gate drives
the address pins of all 30 macros.

Layout
~~~~~~

The blocks of ``syn/pnr/blocks.mk`` are laid out with one flow config
(``syn/pnr/config.mk``) and one SDC (``syn/lse.sdc``). ``make pnr-<block>``
synthesizes the block again at its sizes and hands the netlist to the flow,
which runs floorplan, macro placement, placement, clock tree, global and
detailed routing and fill. Setup is repaired at the slow corner and hold at
both, with a 5 ps margin. The routed design is then extracted and timed at
both corners, and its nets are counted, by ``syn/pnr/final_timing.tcl``.
Port buffers are left out, because every port faces a register in the next
unit. Cores are kept at half use, and at 45% for the slice, whose area is
three quarters macros.

The blocks are the units at the parameters each build gives them: the
cluster port, the misc node, the I/O bridge and the slice of each build,
the corner crosspoint of the small build, the middle crosspoint of the large
one, the memory port and the I/O home. The far-atomic ALU is laid out inside
each slice. Blocks are laid out whole at the sizes of ``syn/units.mk`` where
the layout fits in the time of a release run. This held for every block but
the slices, although the crosspoints, cluster ports, memory port and I/O
bridges are past 40,000 cells.

The slices are laid out at reduced sizes, as slice 0 of each build with 256
filter sets (an eighth) and 128 cache sets (a quarter of the small build's,
an eighth of the large build's), where every array that sits in macros at
full size still does. Most of a slice's logic is data buffers, queues,
ECC and its 64-entry tracker, which the set counts do not reach, so the
reduced slices are still past 400,000 cells. The tracker keeps its 64
entries. Entry numbers are six bits wide, and a smaller tracker is read
past its end wherever a number is not checked. The reference then holds an
unknown value that no netlist matches at every power-up state, and the
equivalence check of a 16-entry slice found no answer.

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

Every row comes from one plain ``make pnr`` on a clean clone of commit
``9b31475``, whose RTL is that of this tree: one block at a time on eight
threads, on a machine of eight cores shared with a synthesis run and a CI
run. It passed in 65.4 minutes. Every block met setup and hold at both
corners, with no router DRC violation and no unrouted net, and every routed
netlist was proved equal to its RTL.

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
   * - ``lse_misc_node_small``
     - full
     - ``9b31475``
     - 7,583
     - 1,044.4
     - 1,533.1
     - 1,854.9
     - 8.0
     - 12.3
     - 0
     - 0
     - equivalent
   * - ``lse_misc_node_large``
     - full
     - ``9b31475``
     - 10,092
     - 1,408.4
     - 1,145.4
     - 1,812.3
     - 9.3
     - 11.8
     - 0
     - 0
     - equivalent
   * - ``lse_io_home``
     - full
     - ``9b31475``
     - 40,391
     - 5,931.3
     - 1,019.2
     - 1,138.1
     - 15.1
     - 8.3
     - 0
     - 0
     - equivalent
   * - ``lse_mem_port``
     - full
     - ``9b31475``
     - 82,552
     - 13,180.9
     - 1,024.8
     - 1,596.6
     - 12.6
     - 11.2
     - 0
     - 0
     - equivalent
   * - ``lse_cluster_port_small``
     - full
     - ``9b31475``
     - 93,684
     - 13,360.3
     - 1,140.2
     - 1,659.8
     - 7.7
     - 5.9
     - 0
     - 0
     - equivalent
   * - ``lse_cluster_port_large``
     - full
     - ``9b31475``
     - 96,064
     - 13,866.1
     - 1,054.8
     - 1,638.8
     - 11.5
     - 10.1
     - 0
     - 0
     - equivalent
   * - ``lse_io_bridge_small``
     - full
     - ``9b31475``
     - 154,125
     - 23,174.7
     - 1,237.3
     - 1,790.7
     - 15.1
     - 13.9
     - 0
     - 0
     - equivalent
   * - ``lse_io_bridge_large``
     - full
     - ``9b31475``
     - 155,573
     - 23,261.5
     - 1,333.3
     - 1,792.9
     - 11.3
     - 11.5
     - 0
     - 0
     - equivalent
   * - ``lse_xp_corner``
     - full
     - ``9b31475``
     - 132,647
     - 18,148.8
     - 1,247.1
     - 1,711.3
     - 8.9
     - 11.2
     - 0
     - 0
     - equivalent
   * - ``lse_xp_middle``
     - full
     - ``9b31475``
     - 106,546
     - 14,702.4
     - 1,366.5
     - 1,763.5
     - 8.5
     - 8.9
     - 0
     - 0
     - equivalent
   * - ``lse_hn_slice_reduced``
     - 256 filter sets, 128 cache sets
     - ``9b31475``
     - 411,671
     - 162,488.0
     - 959.1
     - 1,631.5
     - 40.0
     - 14.7
     - 0
     - 0
     - equivalent
   * - ``lse_hn_slice_large_reduced``
     - 256 filter sets, 128 cache sets
     - ``9b31475``
     - 460,287
     - 174,692.0
     - 971.7
     - 1,618.1
     - 7.7
     - 13.5
     - 0
     - 0
     - equivalent


The cells are the flow's count of standard cells in the routed design, and
the area is that of the cells and macros. Slack is the worst over every path
group, ports included.

Layout is the flow from floorplan to the finished design, and its memory is
the peak of the flow. Hold repair runs after the clock tree and again after
global routing, and the table gives the buffers of each. The times are wall
times of those runs.

.. list-table::
   :header-rows: 1

   * - block
     - synthesis (s)
     - layout (s)
     - layout memory (GB)
     - equivalence (s)
     - hold buffers (clock tree, global route)
   * - ``lse_misc_node_small``
     - 2
     - 87
     - 0.4
     - 9
     - 56, 86
   * - ``lse_misc_node_large``
     - 5
     - 144
     - 0.4
     - 10
     - 169, 116
   * - ``lse_io_home``
     - 20
     - 221
     - 0.8
     - 19
     - 272, 512
   * - ``lse_mem_port``
     - 15
     - 135
     - 1.4
     - 22
     - 882, 894
   * - ``lse_cluster_port_small``
     - 15
     - 132
     - 1.6
     - 45
     - 72, 1,015
   * - ``lse_cluster_port_large``
     - 15
     - 183
     - 1.6
     - 62
     - 19, 676
   * - ``lse_io_bridge_small``
     - 19
     - 227
     - 2.5
     - 59
     - 1,157, 1,954
   * - ``lse_io_bridge_large``
     - 16
     - 190
     - 2.5
     - 61
     - 463, 1,938
   * - ``lse_xp_corner``
     - 15
     - 164
     - 2.1
     - 37
     - 105, 1,600
   * - ``lse_xp_middle``
     - 9
     - 137
     - 1.8
     - 27
     - 942, 1,259
   * - ``lse_hn_slice_reduced``
     - 50
     - 482
     - 5.8
     - 152
     - 274, 2,044
   * - ``lse_hn_slice_large_reduced``
     - 55
     - 549
     - 6.5
     - 166
     - 874, 1,337


Equivalence
^^^^^^^^^^^

Each routed netlist is proved equal to the RTL at the block's sizes with
registers free, the RAM macros as boxes compared at their pins, and the
taps, fillers and decaps ignored. The synthesis run that made the netlist
also writes its inner stages, and the check takes them as hints. A stage
names the macros without defining them, and the checker leaves out a stage
with an undefined module, so each stage gets the box stubs of the reference.
The equivalence times in the table above include writing the reference.

Synthesis packs its stages when they are large (a slice's are), in a form
that the checker of this machine does not read, and it then left the whole
ladder out. ``tools/unpack_stages.py`` writes every stage back as plain
Verilog before the check. The checker believes nothing in the hints, so a
wrong decode could only cost an answer. With the ladder and the full
tracker the routed slices are proved like the other blocks.

Gate-level runs
~~~~~~~~~~~~~~~

The synthesized small build (``make synth`` at ``9b31475``, whose RTL is
that of this tree, 1,709,609 cells before the hold repair, 5,279 delay
cells from it, and 391 macros) runs in the simulator with the platform's RVT cell models,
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
     - pass: 12,141 checks passed and none failed, in 152 s and 4.3 GB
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

``make synth-large`` ran as part of ``make synth`` on commit ``9b31475``,
from a clean clone, with two boxes at a time on one thread each, in 3,074 s
on a machine of eight cores shared with a layout run and a CI run; the runs
of the boxes and their timing add up to 5,988 s. The top was timed with its
50 box models in 16 s and 3.1 GB, the largest memory of any step. Each box
is repaired for hold like a unit before its models are written and the
netlists are joined. Cells, area, flops and macros are summed over the
boxes and the top (before the hold repair), and each slack is the worst over
the boxes and the top. The target passes.

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - cells
     - 7,075,891, and 6,105 delay cells from the hold repair
   * - area (um2)
     - 5,478,348
   * - flops
     - 1,540,714
   * - macros
     - 1,699
   * - setup
     - 60.4 ps (slice 2)
   * - estimate
     - 4 ps (slice 3)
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
     - 60.4 to 316.5
     - 4 to 125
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
     - 244.1 to 532.2
     - 286 to 358
     - 5,194
   * - I/O bridges
     - 2
     - 352.8 and 483.7
     - 262 and 160
     - 847
   * - I/O home
     - 1
     - 350.5
     - 184
     - 64
   * - misc node
     - 1
     - 63.1
     - 99
     - 0

The slices by index gave 190.6 ps (0, the figures of ``lse_hn_slice_large``
alone), 240.0 ps (1), 60.4 ps (2), 127.1 ps (3), 193.0 ps (4), 316.5 ps
(5), 69.9 ps (6) and 263.7 ps (7), the same figures as the boxes
synthesized alone from this RTL. Slice 2 meets by 60.4 ps, from the
tracker's maintenance start flag (``u_req_side.maint_start``), which fans
out to every entry's pass request, into a pass request flag
(``u_req_side.u_tracker.pass_req_q``). Slice 6 meets by 69.9 ps, from the
filter sweep's done flag (``u_req_side.u_pipe.u_sf.u_banks.u_sweep.done_q``)
into the pipeline's issue register (``u_req_side.u_pipe.u_issue.issue_q``).
Slice 3 meets by 127.1 ps, and its estimate by 4 ps, both into the issue
register from the data stage's hit flags
(``u_req_side.u_pipe.u_data_side.u_out.hit_q``). Under 150 ps also lie three
cluster ports (112.2 ps to 131.6 ps) and the misc node (63.1 ps, from the
DVM table's send flags into the egress SNP register). Every estimate is met.

Not run
~~~~~~~

- The small and large builds are not laid out whole, and of a unit with
  many boxes in the large build only one set of parameters is laid out
  (Layout).
- The ``coherent`` top-level test did not finish on the synthesized netlist
  within its time-out on a machine shared with other work. ``sharing`` is
  the top-level test that passed there (Gate-level runs).
- Recovery and removal on the reset nets are not timed, before or after
  layout, because a unit's reset tree starts at its ``rst_n`` port, which
  has a false path.
- The large build was not synthesized in one run, and it is not timed
  flat (Large build).
