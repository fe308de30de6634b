Memory port
-----------

The memory port (``lse_mem_port``) is split in five files. The top holds the
REQ and DAT ingress, the decode register, the configuration registers and the
error events. ``lse_mem_rd`` holds the read slots, the AR issue, the read data
RAM and the CompData egress. ``lse_mem_wr`` holds the write request table, the
staging buffer allocation, the AXI write slots and the AW issue, and it owns
the hazard lookup because every entry that can be waited on lives there.
Within it, ``lse_mem_wr_data`` holds the staging RAM, the W queue and the W
pipeline, and ``lse_mem_wr_rsp`` the CompDBIDResp egress.

Request intake
~~~~~~~~~~~~~~

REQ flits enter an 8-entry FIFO whose places are the REQ credits. The head moves
into the decode register, and from there one request per cycle is placed in a
read slot or a write request entry. A flit that finds the FIFO empty and the
decode register free is loaded into the register from the link, and its
credit goes back at once. The free entry is found a cycle ahead: a
priority encoder works on the registered busy vector with the entry taken in
the current cycle masked out, so the allocation itself only reads a register.

In the same cycle the decode register's line is compared with every write
request and every AXI write slot whose tail bit is set. The tail bit marks the
youngest write to a line, so at most one entry matches, and the new request
records that entry as the one it waits for. A new write takes the tail bit
over. This lookup is the longest path of the port: a 42-bit compare across 80
entries, an encode and the write of the new entry.

Waiting on a write
~~~~~~~~~~~~~~~~~~

A waiter holds a tag, either a write request index or an AXI write slot. Two
events are broadcast to every waiter (64 read slots and 48 write requests):

- rename: when a write request issues its AW, waiters on that request move to
  its new AXI slot, and its tail bit moves with it,
- release: when a B is received, waiters on that slot stop waiting.

Both events are also applied to the lookup in the cycle they happen, because
the new entry is written at the same edge. B and R are registered on entry,
so the release reaches the tables one cycle after the handshake.

Writes
~~~~~~

A write request gets a staging buffer from a round-robin arbiter, and
CompDBIDResp goes into a 16-entry FIFO towards the RSP credits. Only a
request that is not waiting, or that waits on an AXI slot, may take a buffer.
A request waiting on another request could otherwise hold the last buffer while
the request ahead of it on the same line waits for one, and the port would
stop. We found this in simulation with a chain of writes to a few lines.

Write data lands in a 1R1W staging RAM (32 words of 292 bits: data, strobes
and poison) at ``{buffer, beat}``. Once both beats are in and the request no
longer waits, a second round-robin arbiter issues its AW into the AW register
with a free AXI slot as ID, frees the request entry and queues the buffer for
W. The W pipeline reads the RAM, registers the RAM output, and passes through
a 4-entry skid FIFO into the W register, so beats stream at one per cycle
under backpressure. The buffer is freed when its last beat is accepted, and the
AXI slot when its B is registered.

Reads
~~~~~

A read slot with no wait issues through a 64-way round-robin arbiter into the
AR register. R beats are registered and written to a 1R1W RAM (128 words of
261 bits: error flag, poison and data) at ``{slot, RLAST}``, and the slot and
beat go into a 128-entry queue. The slot is freed when its second beat is
popped.

The CompData egress has three stages:

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - 0
     - beat queue popped while the output queue has room, RAM read, slot
       header fields registered
   * - 1
     - RAM output and header written into the 3-entry output queue, or, when
       the queue is empty and a DAT credit is held, built into the DAT
       register at once
   * - 2
     - output queue head popped when a DAT credit is held, flit built with
       its header and data parity into the DAT register, credit spent
   * - 3
     - flit on the link (cycle 2 when the beat passed the queue)

The DAT credit is spent at the DAT register, so the credit loop is the four
cycles an XP input covers (Crosspoint, Buffers and the credit round trip) and
four credits carry one beat per cycle. A local count of the beats between the
beat queue and the DAT register (the RAM read plus the output queue) gates the
pop, and three places cover the two cycles from the pop to the DAT register
at one beat per cycle.

CompDBIDResp spends its RSP credit when it loads the RSP register, so that
loop is four cycles as well.

Budget
~~~~~~

With a 100-cycle memory the R channel limits reads to one beat per cycle, 0.5
lines per cycle, which needs about 50 reads in flight. A read slot lives about
110 cycles from REQ to its last CompData beat, so 64 slots give 0.58 lines per
cycle and the R channel stays the limit. A write holds its AXI slot from AW to
B, about 105 cycles, so 32 slots carry about 0.3 lines per cycle of writes.
Staging buffers are held only for the data round trip to the home and the W
beats, about 20 cycles in the testbench, so 16 are well above the 6 that 0.3
lines per cycle need.

Home address map
~~~~~~~~~~~~~~~~

``lse_hn_sam`` is instanced in each home slice and picks the memory port for a
physical address ``PA``. The choice, in priority order:

1. Region 0, then region 1: region *r* matches when it is enabled and
   ``PA[47:S] == BASE[47:S]``, where ``S`` is its size field limited to 16 to 48
   and ``BASE`` is ``{REGIONr_BASE, 16'h0}``. The target is the region's node
   ID.
2. Otherwise the stripe index *i* is computed from the stripe count *N* and
   the target is ``MemIds[STRIPE_MAP[i]]``. A map entry of ``MemPorts`` or
   more selects port 0.

With ``T(k) = PA[TOPk]`` for a position below 48 and 0 otherwise, and
``H = PA[10:8] ^ PA[13:11] ^ PA[16:14]``:

.. list-table::
   :header-rows: 1

   * - *N*
     - stripe index
   * - 1
     - 0
   * - 2
     - XOR of ``PA[47:6]``
   * - 4
     - XOR of the 21 bit pairs ``PA[7:6]``, ``PA[9:8]``, ... ``PA[47:46]``
   * - 3
     - ``(H ^ {0, T(1), T(0)}) mod 3``
   * - 5
     - ``(H ^ {T(2), T(1), T(0)}) mod 5``
   * - 6
     - ``(H ^ {T(2), T(1), T(0)}) mod 6``

The counts 3, 5 and 6 follow the 3-SN hash of the *CMN Architecture In-Depth
Analysis and Chip Architecture Planning Guide*, section 20.3 (HN-F SAM
configuration for memory controllers), extended to a third top address bit.
The modulo is a constant table of eight entries per count. These counts
stripe at 256-byte granularity, while 2 and 4 stripe per line. For evenly
spread addresses the 3-bit hash value is uniform, so the shares are not
equal: 3/8, 3/8 and 2/8 of lines over three ports, 2/8 to each of ports 0 to
2 and 1/8 to ports 3 and 4 over five, and 2/8 to ports 0 and 1 and 1/8 to
each other port over six. The top address bits only move the pattern between
memory-sized blocks.

The lookup takes two cycles. The first registers the region compares, the two
folds and the hash value, and the second the stripe index, the table and the
target. ``hn_sam_advance`` low holds both stages. Outputs are the target node
ID, its port index and ``sam_hn_port_valid``, which is low only for a region
whose node ID is not in ``MemIds``. The port index of a region is found when
the region is written, not per lookup. Settings should change only while no
lookup is in flight.

The map answers configuration accesses to its own eight words from
``CfgBase`` (word offset 0x040, byte offset 0x100, by default) one cycle after
the request and ignores every other offset, so the slice can OR its answer
with those of its other units. Writes honour byte strobes.

.. list-table::
   :header-rows: 1

   * - offset
     - register
     - fields
     - reset
   * - 0x100
     - ``SAM_CONTROL``
     - [2:0] stripe count, 1 to 6; a write of 0 or 7 leaves it unchanged
     - ``MemPorts``
   * - 0x104
     - ``SAM_TOP_BITS``
     - [5:0] ``TOP0``, [13:8] ``TOP1``, [21:16] ``TOP2``
     - 30, 31, 32
   * - 0x108
     - ``SAM_STRIPE_MAP``
     - [3i+2:3i] port index of stripe *i*, *i* = 0 to 5
     - *i*
   * - 0x110, 0x118
     - ``REGIONr_BASE``
     - base address bits [47:16]
     - 0
   * - 0x114, 0x11C
     - ``REGIONr_CTRL``
     - [0] enable, [13:8] size as log2 bytes (read back limited to 16 to 48),
       [22:16] target node ID
     - disabled, 16, 0

Verification
~~~~~~~~~~~~

``make test-mem`` runs the memory port testbench (``dv/mem/tb_mem_port.sv``)
on three seeds and from a random start state in the simulator, and on three
seeds in Verilator. A home model sends REQ and DAT flits from two home node
IDs. It grants the port four RSP and four DAT credits and returns each credit
two cycles after its flit, as an XP input does, with a random extra delay
outside the bandwidth phases, and it checks that no flit is sent without a
credit. An AXI4 memory model of our own gives a programmable latency,
reordering, interleaved read beats and random READY, and
errors by address: lines whose top six line bits are 0x3F fail reads, and
lines with 0x3E fail their first write and keep the failed-write contract.
The reference model applies each write to a line image in REQ order, and
every CompData beat is compared with the image when its read was sent (data,
poison and error), including poison from ``WUSER``, from bad data parity and
from ``RRESP``. The run checks the error counters and interrupts, a reset in
mid-traffic and the first accesses after it, and ``RREADY`` and ``BREADY``
low until ``noc_ready`` and high from the cycle after. The bound checker
``lse_mem_port_chk`` and ``lse_mem_rd_chk`` (the output queue never refuses
a beat, the local count matches it, no DAT register load without a credit) are
active throughout.

.. list-table::
   :header-rows: 1

   * - phase
     - result (seed 1)
   * - random traffic on 12 lines, errors, READY at 70 %
     - about 2,900 reads and 1,100 writes, about 200 reads and 400 writes
       waited on an earlier write, all checks pass
   * - reads only, 100-cycle memory, R beats back to back
     - 0.500 lines per cycle (4,000 beats in 4,000 cycles, checked to be at
       least one beat per cycle), 64 reads on AXI at the peak
   * - reads with writes streaming, 100-cycle memory
     - reads still 0.500 lines per cycle, 32 writes on AXI at the peak,
       no REQ credit withheld
   * - whole run, all seeds and both simulators
     - 1,576,016 checks passed, 0 failed

The home address map testbench (``dv/mem/tb_hn_sam.sv``) programs instances
with six and two ports through their registers, checks every register read
back, and compares 26,500 random lookups per instance, a third of them inside
a region, with a reference function written from the table above. It covers
every stripe count, top bit positions above 47, map entries above the port
count, illegal counts and a reset.

Synthesis at the slow corner (``make synth-lse_mem_port``) gives the port
376 ps of setup slack at 3,125 ps (about 72,100 cells, 17,000 of them
registers, beside the register-file macros). The worst path runs from a write
request's wait flag through the AW arbiter into the line of the AXI write
slot, and the AR path from a read slot's valid bit through the AR arbiter and
the 64-way address multiplexer follows at 413 ps. Neither path changed with the
two queue bypasses of the read loop, which alone gave 496 ps and 504 ps, so
the spread is the tool's. The CompData egress is not among the 200 worst ends.
The home address map meets the clock with 600 ps to
spare. The port's layout is described under Implementation.

Not done: WriteDataCancel is not exercised by the testbench, and the port has
no formal proof.
