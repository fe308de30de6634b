Implementation
--------------

The fabric is synthesized unit by unit at the ASAP7 slow corner (SS, RVT,
0.63 V, 100 C) against one set of constraints, ``syn/lse.sdc``, at the
3,125 ps clock of 320 MHz. Units that are repeated in the mesh are
synthesized once in each shape they take, with the parameters that the small
and large tops give them. The small build is then synthesized whole. The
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
     - synthesizes every unit of the table below and the small build, times
       each netlist again for hold at both corners, writes a summary per
       unit and prints the table; fails on a negative slack or a step that
       did not finish
     - ``build/syn/<unit>/``, ``build/syn/table.txt``
   * - ``make synth-<unit>``
     - the same for one unit
     - ``build/syn/<unit>/summary.txt``
   * - ``make synth-large``
     - the large build whole, stopped after an hour or at 14 GB of memory
     - ``build/syn/lse_noc_large/``
   * - ``make synth-large-units``
     - synthesizes each unit shape of the large build, writes each as a
       timing model and times the large top from the models
       (``make sta-large`` alone redoes the last part)
     - ``build/syn/lse_noc_large_units/``, ``build/syn/table_large.txt``
   * - ``make equiv-xp``
     - proves the synthesized corner crosspoint equal to its RTL
     - ``build/syn/equiv_xp/``
   * - ``make pnr``
     - places and routes every block of ``syn/pnr/blocks.mk``, checks each
       routed netlist against its RTL and prints the table; fails on a
       missing figure, a DRC, an unrouted net, a negative slack or a check
       that is not proved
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
place and never copied. ``syn/units.mk`` gives each synthesized unit its top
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
     - 
     - asynchronous assertion; recovery and removal are timed in layout
       once the reset tree is built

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
   * - ``lse_noc_small``
     - ``lse_noc_small``
     - the whole small build
   * - ``lse_noc_large``
     - ``lse_noc_large``
     - the whole large build (``make synth-large``)

Results
~~~~~~~

Setup is the worst slack of the synthesized netlist at the slow corner with
an ideal clock and wires by fan-out, before any repair. The estimate is the
synthesis tool's own estimate of the layout, with wires, clock tree and port
buffers. Ideal wires is the same netlist timed again without wire loads.
Hold is timed on that netlist with an ideal clock at both corners. A unit
passes only if setup, estimate and both holds are met.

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
     - hold slow (ps)
     - hold fast (ps)
     - result
   * - ``lse_noc_small``
     - 1,221,111
     - 811,616
     - 279,776
     - 348
     - 42.3
     - 14
     - 802.1
     - 16.3
     - -10.2
     - fail (hold)

The area includes the macros. The units of the large build and the two
crosspoints are listed under Large build, and both slice shapes under Home
slice. ``lse_cluster_port_small`` and ``lse_misc_node_small`` were not
synthesized alone again after the changes below, so their earlier figures no
longer stand.

The whole small build meets setup by 42.3 ps, on the path from the cluster
port's REQ buffer through the grant table match to a slot count, and the
layout estimate by 14 ps, on the pass pick of the slice pipe. No other setup
path comes within 100 ps, and the estimate names only its latest path. The
synthesis tool trades spare time for area across the whole build, so a path
that met by over 100 ps in one run can come within a few picoseconds of the
edge in the next. The paths that came within 100 ps in earlier runs were
reworked in the RTL:

- the snoop engine chooses its entry a cycle ahead together with a copy of
  that entry's pending vector, and takes the lowest cluster from a one-hot
  vector;
- the tracker picks the victim release as a one-hot vector, and blocked
  entries follow a release one cycle later, from registers;
- the round-robin arbiter builds its new mask from the prefix that chose the
  grant, not from a second prefix of the grant;
- the slice's memory request pick, the pipe's pass pick and the snoop
  responses use the one-hot grant or the entry's own flags, where a loop
  that kept the last match chained through every requester;
- the slice's address map folds the stripe bits in balanced parity trees;
- a copy that waited for a fill starts a cycle after the last beat;
- the cluster port's grant table matches its one slot per home and class
  without an encoder, and the request table picks its candidates from
  registers and applies the entry used in the cycle last.

Hold at the fast corner misses by 10.2 ps on the write pins of the memory
port's register file macros, which a flop drives through one inverter. The
platform gives each macro one timing view, with a hold time of 50 ps at
every corner. Layout's hold repair pads such pins, and no RTL change is made
for it.

Units alone
~~~~~~~~~~~

Every unit other than the home slice was synthesized alone with ``make
synth-<unit>`` on two threads, first on the RTL as it stood and then after
the changes listed below. The columns are those of the results table.

.. list-table::
   :header-rows: 1

   * - unit
     - setup before (ps)
     - estimate before (ps)
     - setup after (ps)
     - estimate after (ps)
     - hold slow (ps)
     - hold fast (ps)
     - result
   * - ``lse_xp_middle``
     - -7.1
     - 15
     - 707.6
     - 302
     - 16.8
     - 8.4
     - pass
   * - ``lse_xp_corner``
     - -22.1
     - 153
     - 705.0
     - 358
     - 16.8
     - 8.4
     - pass
   * - ``lse_io_home``
     - 39.6
     - 53
     - 207.2
     - 142
     - 22.9
     - -1.6
     - fail (hold)
   * - ``lse_io_bridge_small``
     - 402.0
     - 53
     - 455.2
     - 48
     - 10.3
     - -7.2
     - fail (hold)
   * - ``lse_io_bridge_large``
     - 469.8
     - 161
     - 390.5
     - 177
     - 10.3
     - -7.3
     - fail (hold)
   * - ``lse_mem_port``
     - 473.5
     - 459
     -
     -
     - 19.4
     - -10.2
     - fail (hold)
   * - ``lse_misc_node_small``
     - 294.7
     - 300
     -
     -
     - 10.3
     - 10.6
     - pass
   * - ``lse_misc_node_large``
     - 342.1
     - 445
     -
     -
     - 10.3
     - 8.4
     - pass
   * - ``lse_cluster_port_small``
     - 313.4
     - 34
     -
     -
     - 15.0
     - 9.8
     - pass
   * - ``lse_cluster_port_large``
     - 330.2
     - 71
     -
     -
     - 16.6
     - 9.8
     - pass

A dash means the unit was not changed, and its holds are those of the first
run. The paths that came within 100 ps of the clock were reworked as
follows:

- Each crosspoint input keeps the route, drop bit and age of its buffer head
  in registers, loaded a cycle ahead (see the crosspoint notes, Pipeline).
  Both crosspoints had missed on the path from a buffer read pointer, whose
  fan-out covers every flit bit, through the head age add and the output
  arbiter to the buffer count and the credit counter. Latency and
  throughput are unchanged.
- The I/O home reads the entry of every region's candidate before the
  grant and picks one with the one-hot grant, so no table read follows the
  arbiter. Its AR and AW outputs have a skid register each, and a request
  is issued only while the skid register is empty, so the issue choice no
  longer waits for ``per_ioh_arready`` or ``per_ioh_awready``. Issue also
  follows ``noc_ready`` a cycle late.
- The I/O bridge keeps the whole entry of each issue queue head in a
  register, decodes the sender of a response on ingress, and finds the
  lowest resend entry with a prefix OR.

Hold misses at the fast corner are on the write pins of register file
macros, as in the whole build, and are left to layout.

Two estimates stay within 100 ps of the clock, while their setup figures
have over 300 ps to spare:

- ``lse_cluster_port_small`` (34 ps) and ``_large`` (71 ps), from the head
  of the upstream DAT buffer to the DAT output register of the egress.
- ``lse_io_bridge_small`` (48 ps), from the resend flags through the table
  read and the header parity to the REQ output register. The same path had
  an estimate of 146 ps and 252 ps in two runs of the same RTL with other
  changes elsewhere, so the figure moves by about 200 ps from run to run.

Home slice
~~~~~~~~~~

We want 150 ps of setup slack in every unit after synthesis with the wire
model, because placement and routing take about that much. Both slice shapes
were synthesized alone with ``make synth-<unit>`` on one or two threads,
before and after the changes listed below. The "before" rows are the RTL
before the changes, the "after" rows the RTL with all of them.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - flops
     - setup (ps)
     - estimate (ps)
     - ideal wires (ps)
     - hold slow (ps)
     - hold fast (ps)
     - result
   * - ``lse_hn_slice_small``, before
     - 315,694
     - 358,432
     - 66,752
     - -41.9
     - 85
     - 720.3
     - 10.3
     - 5.7
     - fail
   * - ``lse_hn_slice_small``, after
     - 312,787
     - 358,100
     - 66,495
     - 205.2
     - 103
     - 681.8
     - 10.3
     - 4.3
     - pass
   * - ``lse_hn_slice_large``, before
     - 393,985
     - 610,995
     - 83,043
     - -153.0
     - 3
     - 620.5
     - 10.3
     - 0.9
     - fail
   * - ``lse_hn_slice_large``, after
     - 391,139
     - 610,697
     - 82,751
     - 200.6
     - 90
     - 855.0
     - 10.3
     - 5.7
     - pass

Before the changes the small slice missed on the path from a memory read
request into the stripe fold of the home address map, and the large slice
on the path from the walker's state through the pass pick into the issue
register. Runs of one RTL in between moved the worst path between these, the
maintenance entry's allocation in the tracker and the filter's vector
write-back, by up to 200 ps from run to run. We changed the following:

- The memory request pick is registered before the address map's two
  stages, so the stripe fold starts from a flop. A memory request leaves a
  cycle later, and hits are not affected.
- An urgent walker pass blocks the pass pick after the arbiter instead of
  clearing the request vector ahead of it. The pass held in the issue
  register is left out of the next round by its registered one-hot grant
  instead of a decode of its entry number, and the one-hot pick is an OR in
  groups of 16.
- The walker's four poison states share the top bit of its state, which is
  ``poison_busy`` itself.
- The maintenance entry's start is registered. It used to run from the unit
  busy flags and the walker state into the tracker's allocation and CAM. A
  start one cycle late is safe, because the walker's poison wait also waits
  for the allocation.
- The filter write-back registers the decision's write and the double-bit
  flags apart and merges them per way after the registers, in front of the
  filter array's encoders. Its write valid no longer waits for the way
  decode.
- The pass arbiter's write-back bank mask comes from registers of its own.

The worst path of the small slice is now from the victim poison flags into
the tracker's blocked index (205.2 ps), and that of the large slice from the
filter's clean hit flags through the decision into the action register at
L+5 (200.6 ps). The decision also had the worst path of a run in between,
from the pass registers of L+4 into the action register (70.5 ps in the small
slice), so it is the first path to watch as the slice grows. The layout
estimates stay under 150 ps (103 ps and 90 ps).

A bank of the large slice's data array spans two rows of macros, and it is
built as two RAMs with their own address and enable, so that no gate drives
the address pins of all 30 macros. Before that, the address of that array
ended in one gate with over 160 fF of macro pins, which alone took more than
a nanosecond in the synthesized netlist.

Hold at the fast corner is met in both shapes, by 4.3 ps and 5.7 ps.

``make synth-lse_noc_small`` with these changes (1,669,743 cells) missed
setup by 112.1 ps, from the request arbiter mask of an I/O bridge into the
count of a write queue, and by 88.9 ps on the read queue of the same path.
Its layout estimate met by 11 ps. The slice's paths of the whole build are
the filter's clean hit flags into the data side's read line (49.6 ps) and
into the action register (62.8 ps). The walker's path through the pass pick
into the issue register, which missed by 31.8 ps in the run before, is no
longer among the worst ends.

Layout
~~~~~~

The blocks of ``syn/pnr/blocks.mk``, every unit shape of the small build and
the middle crosspoint of the large one, are laid out from their synthesized
netlists with one flow config
(``syn/pnr/config.mk``) and one SDC (``syn/lse.sdc``). The flow runs
floorplan, macro placement, placement, clock tree, global and detailed
routing and fill. Setup is repaired at the slow corner and hold at both,
with a 5 ps margin. The routed design is then extracted and timed at both
corners, and its nets are counted, by ``syn/pnr/final_timing.tcl``. Port
buffers are left out, because every port faces a register in the next unit.
Cores are kept at half use, and at 45% for the slice, whose area is three
quarters macros.

Blocks are laid out whole at the sizes of ``syn/units.mk`` where the layout
fits in the time of a release run, which held for the crosspoint and the
cluster port although both are past 40,000 cells. The slice is past
300,000 cells at full size and still past 200,000 with a smaller tracker,
because most of its logic is data buffers, queues and ECC, which no size
parameter reaches. It is laid out at reduced sizes (16 tracker entries, 256
filter sets and 128 cache sets, otherwise slice 0 of the small build), where
every array that sits in macros at full size still does: 108
``fakeram7_128x64``, 24 ``fakeram7_256x256`` and 12 ``fakeregfile_32x46``.
Every block was laid out from the RTL of commit ``5d2ba7d``.

.. list-table::
   :header-rows: 1

   * - block (``make pnr-<block>``)
     - sizes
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
     - not laid out
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - not run
   * - ``lse_cluster_port_small``
     - full
     - 94,791
     - 13,593.4
     - 1,206.1
     - 1,680.2
     - 11.5
     - 9.6
     - 0
     - 0
     - started, stopped unfinished
   * - ``lse_hn_slice_reduced``
     - reduced
     - 285,898
     - 143,926.0
     - 699.0
     - 1,450.4
     - 28.9
     - 11.8
     - 0
     - 0
     - started, stopped unfinished
   * - ``lse_mem_port``
     - full, stopped in routing
     - -
     - -
     - -
     - -
     - -
     - -
     - 402
     - -
     - not run (no routed netlist)
   * - ``lse_io_bridge_small``
     - not laid out
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - not run
   * - ``lse_io_home``
     - full
     - 40,219
     - 5,922.4
     - 1,010.0
     - 1,132.1
     - 15.4
     - 12.2
     - 0
     - 0
     - equivalent
   * - ``lse_misc_node_small``
     - full
     - 7,627
     - 1,044.5
     - 1,537.5
     - 1,846.0
     - 8.8
     - 11.9
     - 0
     - 0
     - equivalent

The cells are the flow's count of standard cells in the routed design, and
the area is that of the cells and macros. Slack is the worst over every path group,
ports included.

The clock tree reaches the flops of a block within 2 ps to 29 ps of one
another at the slow corner (``lse_misc_node_small`` 108 ps to 110 ps,
``lse_xp_middle`` 266 ps to 272 ps, the slice 475 ps to 504 ps), so the
ports need few hold buffers: 53 in the misc node, 110 in the cluster port,
832 in the I/O home, 942 in the middle crosspoint and 1,007 in the slice.
The slice took 7,032 s and 4.1 GB on two threads of a loaded machine, and
its setup slack of -88.0 ps after synthesis was repaired in layout. An
earlier run of the middle crosspoint, with the virtual port clock, missed
port hold by 82.9 ps at the slow corner and 203.3 ps at the fast one after
over 20,000 hold buffers.

Each routed netlist is proved equal to the RTL at the block's sizes with
registers free, the RAM macros as boxes compared at their pins, and the
taps, fillers and decaps ignored. The checks took from under a minute (misc
node) to about 18 minutes (I/O home, seven macros) on a loaded machine.

Not laid out, or not closed:

- ``lse_mem_port`` (68,799 cells, five ``fakeregfile_128x64`` and seven
  ``fakeregfile_32x46``) was stopped in detailed routing after seven
  iterations with 402 violations left, 377 of them M4 spacing where wires
  reach the pins of the ``fakeregfile_128x64`` macros, which sit on every
  second M4 track of one edge. Placement and the clock tree had passed
  (505 hold ends repaired with 1,277 buffers). A second run with a wider
  macro halo was not made for lack of time, so there is no fix yet.
- ``lse_xp_corner`` (118,553 cells) and ``lse_io_bridge_small`` (119,367
  cells) were synthesized but not laid out, for lack of time on a machine
  shared with other runs. Both are past 40,000 cells, and the I/O bridge
  has no size parameter to reduce.

Gate-level runs
~~~~~~~~~~~~~~~

The synthesized small build (``make synth-lse_noc_small``, 1,677,242 cells
and 391 macros) runs in the simulator with the platform's RVT cell models,
timing off, and the project's models of the macros. Every flop starts
unknown, because the simulator is four-state and the cell models set none.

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
     - fail: stopped by its 3,600 s time-out after 10.8 minutes of CPU on a
       loaded machine, with no summary line; its last message was
       ``noc_ready`` 517 cycles after the release
     - ``make gls GLS_TEST=coherent``
   * - ``sharing`` (ownership passed around all four clusters, checked by
       the reference model)
     - pass: 312 requests to 24 lines passed around the four clusters, 168
       reads and 192 snoops, 11,853 checks passed and none failed, in
       1,062 s and 3.8 GB
     - ``make gls``


Large build
~~~~~~~~~~~

``make synth-large`` ran out of memory after 904 s, at 12.3 GB resident under
its 14 GB limit, while still in the word-level optimization that follows
elaboration. No netlist was written. The small build needed 400 s and
3.8 GB, and the large one holds about three and a half times its logic
(16 crosspoints, 8 slices, 16 cluster ports), so a whole run wants roughly
20 GB, more than a shared machine of 24 GB gives.

The large build is therefore timed from its units. ``make
synth-large-units`` synthesizes each unit shape once (the rows of
``SYN_LARGE_UNITS``), writes each netlist as a timing model of one cell, and
synthesizes the large top with every unit as a box. Each box takes the model
of its unit, by the rules of ``SYN_LARGE_MODELS``, and the top is timed with
these models at the slow corner, so the paths between units are checked with
the hierarchy kept. The corner crosspoint of the small build stands for the
four corners of the 4x4 mesh, which have the same ports, and the middle
crosspoint for the other twelve. Their routing constants differ, which the
models do not see.

``make synth-large-units`` gave the figures below, with the same RTL as the
small build run above. The last row is the large top timed from the unit
models at the slow corner. Its cells are the logic outside the units.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - macros
     - setup (ps)
     - estimate (ps)
     - hold slow (ps)
     - hold fast (ps)
     - result
   * - ``lse_hn_slice_large``
     - 311,470
     - 599,140
     - 198
     - -68.5
     - 49
     - 10.3
     - 7.6
     - fail
   * - ``lse_mem_port``
     - 68,637
     - 11,993
     - 12
     - 420.8
     - 283
     - 19.4
     - -10.2
     - fail (hold)
   * - ``lse_cluster_port_large``
     - 83,381
     - 12,726
     - 0
     - 336.9
     - 113
     - 16.7
     - 8.4
     - pass
   * - ``lse_xp_middle``
     - 93,855
     - 13,792
     - 0
     - -147.2
     - 23
     - 17.8
     - 8.4
     - fail
   * - ``lse_xp_corner``
     - 118,916
     - 17,138
     - 0
     - 102.5
     - 42
     - 16.8
     - 8.4
     - pass
   * - ``lse_misc_node_large``
     - 8,819
     - 1,341
     - 0
     - 156.6
     - 271
     - 10.3
     - 8.4
     - pass
   * - ``lse_noc_large`` from the models
     - 2,271
     -
     -
     - 884.0
     -
     - 16.7
     -
     - pass

Two units miss setup:

- ``lse_hn_slice_large`` by 68.5 ps, from the head of the slice's DAT buffer
  through the last-beat decode of the data unit to the tracker's pass
  requests (``fill_done`` and ``wrdata_done``), whose fan-out reaches every
  entry. The DAT queue head is now a register and the two vectors are built
  per entry, without a cycle of latency (see Home slice).
- ``lse_xp_middle`` by 147.2 ps, from an input buffer of the DAT channel
  through the output arbiter to its credit counter. The head registers of
  the crosspoint inputs have since taken the buffer read off that path (see
  Units alone), and the unit now meets by 707.6 ps alone.

The I/O bridge and the I/O home were later added to ``SYN_LARGE_UNITS`` as
boxes with their own models, so that the large top keeps only 92 cells of
its own. ``make sta-large`` then timed the top from the models of the Units
alone runs and of a new run of ``lse_hn_slice_large`` (which missed by
654.3 ps alone). The top met setup by 413.4 ps, on the path from a cluster
port's ``cp_hn_isolate`` output into the slice, and hold by 16.6 ps. The
rest of ``make synth-large-units`` was not repeated.

Not run
~~~~~~~

- The memory port, the corner crosspoint and the I/O bridge were not laid
  out to the end (Layout), and the small and large builds are not laid out
  whole. Every block was laid out from the RTL at the start of this round,
  before the slice timing changes.
- The ``coherent`` top-level test did not finish on the synthesized netlist
  within its time-out on a machine shared with other work. ``sharing`` is
  the top-level test that passed there (Gate-level runs).
- Recovery and removal on the reset nets are not timed, before or after
  layout, because a unit's reset tree starts at its ``rst_n`` port, which
  has a false path.
- The large build was not synthesized whole. The flat run ran out of
  memory (above), and a run with the units kept (``lse_noc_large_KEEP``)
  was stopped unfinished in word-level optimization after 41
  minutes, at 2.9 GB resident, on a machine shared with other runs.
- The large top was timed at the slow corner only, because the unit models
  are written for that corner, and its hold figure covers only the paths
  between units.
