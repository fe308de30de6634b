Home slice array error injection
--------------------------------

The system cache tags, the system cache data and the snoop filter of every
slice each have an error injector. When enabled, it flips bits in words read
from its array before the ECC check, so software can exercise the correction
and the error reporting without a real fault. Nothing is changed in storage.

For every read of the array the injector decides, from a pseudo-random
generator, whether to add a double-bit error (probability 1 in 2^M) or else a
single-bit error (probability 1 in 2^N) to one code word of what was read.
A read carries at most one injected error. The injector counts the errors it
made, and each one is seen by the correction logic exactly once, so it is
reported like a real error of its kind (home slice, Array errors and Error
record).

Each injector has a block of 0x20 bytes in the slice page, with the five
registers below. The offsets are relative to the block base, which the slice
assigns per array. Offsets in the block not listed read as zero and ignore
writes. The array decodes only the offset within its block, so the slice must
pass it only the accesses that fall in the block.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - description
   * - 0x00
     - ``INJ_CTRL``
     - RW
     - 0
     - injection enables and probabilities
   * - 0x04
     - ``INJ_SEED_LO``
     - RW
     - 0
     - generator seed, bits 31 to 0
   * - 0x08
     - ``INJ_SEED_HI``
     - RW
     - 0
     - generator seed, bits 63 to 32
   * - 0x0C
     - ``INJ_SINGLE_COUNT``
     - RO, write clears
     - 0
     - single-bit errors injected
   * - 0x10
     - ``INJ_DOUBLE_COUNT``
     - RO, write clears
     - 0
     - double-bit errors injected
   * - 0x14
     - ``INJ_LAST``
     - RO, write clears
     - 0
     - the last injected error
   * - 0x18
     - ``INJ_WORD_SEL``
     - RW
     - 0
     - filter injector only, [1:0] ``WORD_SEL``: 0 or 3 any code word, 1 tag
       words only, 2 vector words only. In the other two injectors the
       register reads as zero and ignores writes.

.. list-table:: ``INJ_CTRL``
   :header-rows: 1

   * - bits
     - field
     - description
   * - 0
     - ``SINGLE_EN``
     - inject single-bit errors
   * - 1
     - ``DOUBLE_EN``
     - inject double-bit errors
   * - 7:2
     - 
     - reserved, read as zero
   * - 12:8
     - ``SINGLE_EXP``
     - N, a single-bit error is made on a read with probability 1 in 2^N
   * - 15:13
     - 
     - reserved, read as zero
   * - 20:16
     - ``DOUBLE_EXP``
     - M, a double-bit error is made on a read with probability 1 in 2^M
   * - 31:21
     - 
     - reserved, read as zero

.. list-table:: ``INJ_LAST``
   :header-rows: 1

   * - bits
     - field
     - description
   * - 4:0
     - ``WORD``
     - code word of the last injected error: the way for the tag injector,
       the granule for the data injector, and for the filter injector the
       way (0 to 15) of a tag word or 16 plus the way of a vector word
   * - 8
     - ``DOUBLE``
     - the last injected error was a double-bit error
   * - 31
     - ``VALID``
     - an error has been injected since reset or since the last write

An exponent of 0 makes an error on every read. When both enables are set and
both draws hit, the double-bit error is made.

A write to ``INJ_SEED_LO`` or ``INJ_SEED_HI`` reloads the generator from the
64-bit seed, including the new value. A seed of zero is replaced by a fixed
non-zero value. The generator advances every cycle, so the sequence of errors
also depends on the timing of the reads.

The counters saturate at 0xFFFFFFFF. A write of any value clears the counter.

Each register access is answered one cycle after it reaches the array.

The injector flips any bit of the chosen code word, data or check bits. The
code words are the 16 tag words of a tag row, the 16 tag words and 16 vector
words of a filter row, and the eight 64-bit granules (with their poison bit)
of a data line. A read of a way that the access does not use can still carry
the injected error, and it is then reported like any other error in that
row.

With ``WORD_SEL`` 1 or 2 the filter injector picks only among the 16 words of
that kind, so a test can aim at either word of a way.

Every lookup of a pass reads one tag row and one filter row, and every hit,
line copy and scrub reads one data line, so each injected error reaches the
correction logic exactly once. With no stored errors, the sum of the three
``INJ_SINGLE_COUNT`` registers therefore equals the slice's ``ERR_CE_COUNT``
(below its saturation). An injected double-bit error has the effect of a
stored one: a tag way is invalidated, a filter way is marked LOST or rebuild
pending, and a data granule is poisoned in storage.
