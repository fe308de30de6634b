Implementation
--------------

The fabric is synthesized unit by unit at the ASAP7 slow corner (SS, RVT,
0.63 V, 100 C) against one set of constraints, ``syn/lse.sdc``, at the
3,125 ps clock of 320 MHz. Units that are repeated in the mesh are
synthesized once in each shape they take, with the parameters that the small
and large tops give them. The small build is then synthesized whole. One
crosspoint is taken through placement and routing with the stock
OpenROAD-flow-scripts on its asap7 platform, at a slow and a fast corner.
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
   * - ``make equiv-xp``
     - proves the synthesized corner crosspoint equal to its RTL
     - ``build/syn/equiv_xp/``
   * - ``make pnr``
     - places and routes the middle crosspoint from its synthesized netlist
       and times the routed design at both corners
     - ``build/pnr/``

Settings live outside the tool folder. ``syn/platform.mk`` names the cell
libraries, LEF and wire values of the installed platform, which are read in
place and never copied. ``syn/units.mk`` gives each synthesized unit its top
module, file lists and parameters. ``syn/pnr/config.mk`` holds the flow
variables of the layout and ``syn/pnr/final_timing.tcl`` the per-corner
timing of the routed design.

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

Port delays refer to a virtual clock, ``clk_port``. Before the clock tree it
equals ``clk``. In layout a floorplan hook gives it the latency of the built
tree, because the far register hangs on the same tree in the full design.

RAM macros
~~~~~~~~~~

The RAM wrappers ``lse_ram_sp`` and ``lse_ram_1r1w`` are black boxes in
synthesis. Each shape gets its own box name, so a netlist carries no
parameters, and the summary lists the shapes. The timing of a path into or
out of a box is not known to synthesis, which takes the box outputs as
arriving at 0.4 of the period and its inputs as due at 0.6. None of the
shapes matches a fakeram or fakeregfile macro of the platform, whose
widths stop at 256 bits, so mapping them would mean tiling inside the
wrappers, which is the one place that has to change.

.. list-table::
   :header-rows: 1

   * - unit
     - wrapper shapes (words x bits, count)
   * - ``lse_mem_port``
     - 1R1W 128x261 (1), 1R1W 32x292 (1)
   * - ``lse_hn_slice`` (small)
     - SP 2048x584 (4), SP 512x864 (4), SP 128x672 (4), 1R1W 512x15 (4),
       1R1W 128x15 (4), 1R1W 72x261 (2)
   * - ``lse_hn_slice`` (large)
     - SP 4096x584 (4), SP 512x1104 (4), SP 256x656 (4), 1R1W 512x15 (4),
       1R1W 256x15 (4), 1R1W 72x261 (2)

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

Every figure below was measured by ``make synth`` (one ``make
synth-<unit>`` per row). Setup is the worst slack of the synthesized
netlist at the slow corner with an ideal clock and wires by fan-out. The
estimate is the synthesis tool's own estimate of the layout, with wires,
clock tree and port buffers. Hold is timed on the same netlist with an ideal
clock at both corners. A unit passes only if all four are met.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - flops
     - RAM boxes
     - setup (ps)
     - estimate (ps)
     - hold slow (ps)
     - hold fast (ps)
     - result
   * - ``lse_xp_corner``
     - 116,470
     - 17,009
     - 27,110
     - 0
     - 223.4
     - 168
     - 16.8
     - 8.6
     - pass
   * - ``lse_xp_middle``
     - 93,664
     - 13,728
     - 22,016
     - 0
     - 198.9
     - 35
     - 17.8
     - 8.4
     - pass
   * - ``lse_cluster_port_small``
     - 74,114
     - 11,393
     - 16,949
     - 0
     - 192.6
     - 12
     - 16.7
     - 10.2
     - pass
   * - ``lse_cluster_port_large``
     - 74,114
     - 11,393
     - 16,949
     - 0
     - 192.6
     - 12
     - 16.7
     - 10.2
     - pass
   * - ``lse_mem_port``
     - 69,266
     - 9,988
     - 16,429
     - 2
     - -147.4
     - 62
     - 19.4
     - 8.4
     - fail
   * - ``lse_misc_node_small``
     - 6,452
     - 1,001
     - 1,521
     - 0
     - 378.3
     - 415
     - 10.3
     - 8.4
     - pass
   * - ``lse_misc_node_large``
     - 8,705
     - 1,336
     - 1,991
     - 0
     - 93.0
     - 51
     - 10.3
     - 10.6
     - pass
   * - ``lse_hn_slice_small``
     - 214,767
     - 32,065
     - 44,000
     - 22
     - -99.2
     - 4
     - 10.3
     - 10.4
     - fail
   * - ``lse_hn_slice_large``
     - 248,537
     - 37,133
     - 49,937
     - 22
     - -190.3
     - 62
     - 10.3
     - 8.9
     - fail
   * - ``lse_noc_small``
     - 1,110,651
     - 168,279
     - 253,618
     - 48
     - -128.5
     - 84
     - 15.7
     - 8.4
     - fail

Four runs miss the clock, all in the memory port and the home slice. The
failing paths, their logic depth and the RTL lines they pass through go to
the units' designers. In short:

- ``lse_mem_port``: the 64-way read address arbiter and its pointer update
  in one cycle (``lse_mem_rd``, ``lse_arb_rr``).
- ``lse_hn_slice``: the snoop selection (a 64:1 read, a search and a 64-way
  arbitration), the retry admission arithmetic in front of the grant queues
  and the free-entry search, and at the large size the read count update on
  a fill. In the whole small build the issue pick (bank mask, 128-way
  arbitration and a 128:1 selection of the pass record) is the worst.

The crosspoints, cluster ports and misc nodes meet the clock at both sizes.
The cluster port comes out the same at 2 and 8 slices.

``make equiv-xp`` proved the netlist of ``lse_xp_corner`` equal to its RTL
(116,470 cells against the reference of the same sources, registers free,
about 3 minutes).

Layout
~~~~~~

``make pnr`` took ``lse_xp_middle`` (93,664 cells from synthesis) through
floorplan, placement, clock tree, routing and fill in about ten minutes on
four threads. The core is kept at half use, and the 8,349 port pins take
every track of the die edge, since every second track held only 7,008.
Port buffers are left out.

.. list-table::
   :header-rows: 1

   * - figure
     - slow corner (WC)
     - fast corner (BC)
   * - setup slack, register to register
     - 1,190.0 ps
     - 1,535.4 ps
   * - setup slack, ports
     - 1,667.4 ps
     - 1,997.8 ps
   * - hold slack, register to register
     - 39.8 ps
     - 17.2 ps
   * - hold slack, ports
     - -82.9 ps
     - -203.3 ps

The routed design has 148,476 cells, 151,327 nets all routed, no router DRC
violation after five iterations and no antenna violation. The flow's own
final report, over both corners, gives setup +1,188.9 ps and hold -100.2 ps
with 782 failing ends, so ``make pnr`` fails.

Every hold miss is on a port. The clock tree of the crosspoint reaches its
registers between 157 ps and 300 ps at the slow corner, and the port clock
takes that whole range: inputs are checked against the earliest arrival and
outputs against the latest. Hold repair added over 20,000 buffers on the
inputs and stopped at its buffer limit. The fast-corner port figure is also
pessimistic, because the routed design's constraints carry the slow
corner's port clock latency. Closing it needs a tree with less spread, or
port constraints that are set per corner from the tree built at the top
level. A first run with the port delays on ``clk`` itself put every input
over 200 ps ahead of the propagated clock and missed hold by 227 ps after
the same buffer limit.

Large build
~~~~~~~~~~~

``make synth-large`` ran out of memory after 904 s, at 12.3 GB resident under
its 14 GB limit, while still in the word-level optimization that follows
elaboration. No netlist was written. The small build needed 400 s and
3.8 GB, and the large one holds about three and a half times its logic
(16 crosspoints, 8 slices, 16 cluster ports), so a whole run wants roughly
20 GB, more than a shared machine of 24 GB gives. Every unit of the large
build was synthesized alone at its large size instead (the ``_large`` rows
and ``lse_xp_middle``).

Not run
~~~~~~~

- No RAM macro is placed or timed. Paths into and out of the wrappers carry
  the synthesis tool's guesses, and the home slice and memory port were not
  laid out.
- Only the middle crosspoint was laid out. The corner crosspoint, the other
  units and the small build were synthesized only.
- Recovery and removal on the reset nets are not timed before layout, where
  the reset tree is built.
- The gate-level run of the small build (one top-level test from X in the
  simulator) and the equivalence check of a routed netlist were not run.
- The large build was not synthesized whole (out of memory, above).
- ``lse_noc_small`` was synthesized with the constraints as they stood before
  the virtual port clock was added. Before the clock tree the two clocks are
  the same, so its figures do not change, but that run was not repeated.
