Configuration page
------------------

Every node with a page (the root, each crosspoint and each device) starts its
4 KiB page with the same 256 bytes: three discovery words, the child list and
the error record. The unit behind the page owns offsets 0x100 and above, and an
offset there that the unit does not implement reads as zero and ignores writes.
Registers are 32 bits wide and are accessed as whole words, with byte strobes.
Reserved bits read as zero and ignore writes.

Unit counters that a write clears take the write in place of the events of
that cycle. An event that reaches such a counter in the cycle of the write is
dropped with the old count. This holds for the crosspoint counters, the error
counters of a memory port, ``PROTOCOL_ERRORS`` of a home slice, the injector
counters and ``INJ_LAST``, ``RETRY_COUNT`` of an I/O bridge and the five
counters of the I/O home. Note that the error record takes a write and an
error of one cycle the other way round (Error record below).

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - description
   * - 0x000
     - ``NODE_INFO``
     - RO
     - per node
     - node type and node ID
   * - 0x004
     - ``CHILD_COUNT``
     - RO
     - per node
     - number of children in the discovery tree
   * - 0x008 + 4 *n*
     - ``CHILD_PAGE`` *n*
     - RO
     - per node
     - page number of child *n*, for *n* from 0 to 29
   * - 0x080
     - ``ERR_STATUS``
     - W1C, RO
     - 0
     - error record status
   * - 0x084
     - ``ERR_ADDR_LO``
     - RO
     - 0
     - address of the recorded error, bits [31:0]
   * - 0x088
     - ``ERR_ADDR_HI``
     - RO
     - 0
     - address of the recorded error, bits [47:32]
   * - 0x08C
     - ``ERR_SYNDROME``
     - RO
     - 0
     - syndrome and source of the recorded error
   * - 0x090
     - ``ERR_CE_COUNT``
     - RW
     - 0
     - corrected-error counter
   * - 0x094
     - ``ERR_CE_THRESHOLD``
     - RW
     - 0
     - corrected-error threshold
   * - 0x098
     - ``ERR_CTRL``
     - RW
     - 0x7
     - interrupt enables
   * - 0x09C to 0x0FC
     - 
     - 
     - 0
     - reserved
   * - 0x100 and above
     - 
     - 
     - 
     - unit registers

Discovery words
~~~~~~~~~~~~~~~

Software walks the tree from the root page (0x00), reads ``CHILD_COUNT`` and
then each ``CHILD_PAGE`` of every page it reaches. A ``CHILD_PAGE`` word at or
beyond the child count reads as zero.

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - field
     - description
   * - ``NODE_INFO``
     - [3:0]
     - ``TYPE``
     - node type: 1 root, 2 crosspoint, 3 cluster port, 4 home slice, 5 memory
       port, 6 I/O bridge, 7 I/O home, 8 misc node
   * - ``NODE_INFO``
     - [14:8]
     - ``NODE_ID``
     - node ID of the device (for a crosspoint, the ID of its device port 0, and zero for the root)
   * - ``CHILD_COUNT``
     - [7:0]
     - ``COUNT``
     - number of valid ``CHILD_PAGE`` words, at most 30
   * - ``CHILD_PAGE`` *n*
     - [7:0]
     - ``PAGE``
     - page number of the child (APB address bits [19:12])

Error record
~~~~~~~~~~~~

The record holds one error, the first one reported after it was last cleared.
Units report errors as one-cycle events, each with a class, an address, an
address-valid flag and a 16-bit syndrome. A page with several sources (one per
array, for example) numbers them from zero, and the record keeps the number of
the source it took its error from.

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - field
     - access
     - description
   * - ``ERR_STATUS``
     - [0]
     - ``VALID``
     - W1C
     - the record holds an error. Writing 1 clears the whole record:
       ``VALID``, ``OVERFLOW``, ``CLASS``, address, syndrome, ``CE_OVER`` and
       the three held levels
   * - ``ERR_STATUS``
     - [1]
     - ``OVERFLOW``
     - W1C
     - another error was reported while the record was valid, or several in
       one cycle
   * - ``ERR_STATUS``
     - [2]
     - ``ADDR_VALID``
     - RO
     - the recorded address is meaningful
   * - ``ERR_STATUS``
     - [5:4]
     - ``CLASS``
     - RO
     - 0 corrected, 1 deferred, 2 uncorrected (contained), 3 uncontainable
   * - ``ERR_STATUS``
     - [8]
     - ``CE_OVER``
     - W1C
     - the corrected-error counter reached the threshold
   * - ``ERR_STATUS``
     - [12]
     - ``DEFERRED``
     - RO
     - a deferred error was reported since the record was cleared
   * - ``ERR_STATUS``
     - [13]
     - ``UNCORRECTED``
     - RO
     - an uncorrected contained error was reported since the record was
       cleared
   * - ``ERR_STATUS``
     - [14]
     - ``UNCONTAINABLE``
     - RO
     - an uncontainable error was reported since the record was cleared
   * - ``ERR_ADDR_LO``
     - [31:0]
     - ``ADDR``
     - RO
     - address bits [31:0]
   * - ``ERR_ADDR_HI``
     - [15:0]
     - ``ADDR``
     - RO
     - address bits [47:32]
   * - ``ERR_SYNDROME``
     - [15:0]
     - ``SYNDROME``
     - RO
     - syndrome reported with the error (unit specific)
   * - ``ERR_SYNDROME``
     - [23:16]
     - ``SOURCE``
     - RO
     - number of the reporting source within the node
   * - ``ERR_CE_COUNT``
     - [15:0]
     - ``COUNT``
     - RW
     - corrected errors since it was last written, saturating at 0xFFFF
   * - ``ERR_CE_THRESHOLD``
     - [15:0]
     - ``THRESHOLD``
     - RW
     - count at which ``CE_OVER`` is set; 0 disables it
   * - ``ERR_CTRL``
     - [0]
     - ``FAULT_EN``
     - RW
     - enables the fault interrupt
   * - ``ERR_CTRL``
     - [1]
     - ``RECOVERY_EN``
     - RW
     - enables the error recovery interrupt
   * - ``ERR_CTRL``
     - [2]
     - ``CRITICAL_EN``
     - RW
     - enables the critical interrupt

We record errors by these rules:

- An error reported while ``VALID`` is clear is recorded and sets ``VALID``.
- An error reported while ``VALID`` is set sets ``OVERFLOW``. If its class is
  more severe than the recorded one, it replaces the recorded class, address,
  syndrome and source. Otherwise the record is unchanged.
- When several sources report in one cycle, the most severe error is taken,
  the lowest source number winning a tie, and ``OVERFLOW`` is set.
- Every corrected error adds one to ``ERR_CE_COUNT``, whatever the state of
  the record, and the count stops at 0xFFFF.
- ``CE_OVER`` is set when a corrected error leaves the count at or above a
  non-zero threshold. If software clears ``CE_OVER`` but not the count, the
  next corrected error sets it again.
- A register write and an error in the same cycle are applied in that order,
  so an error is never lost to a clear, and a counter or threshold write is
  seen by the compare of that cycle.

Interrupts
~~~~~~~~~~

The page drives three levels to the misc node, each held until the record is
cleared through ``VALID`` and gated by its enable in ``ERR_CTRL``:

.. list-table::
   :header-rows: 1

   * - level
     - asserted while
   * - fault
     - ``DEFERRED`` or ``CE_OVER`` is set
   * - recovery
     - ``UNCORRECTED`` is set
   * - critical
     - ``UNCONTAINABLE`` is set

The held levels follow every error reported, including those that only set
``OVERFLOW``, so a deferred error behind an uncontainable one still raises
the fault level. Writing 1 to ``CE_OVER`` alone drops the fault level unless
``DEFERRED`` is set.
