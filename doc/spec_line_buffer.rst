Line buffer
===========

The line buffer in rim_lbuf has one row per tracker, and the tracker index is
the row address. A row holds the piece's bytes and byte mask from the time the
piece is written, and the bytes of the owned line outside the mask from its
fill on. The piece's bytes stay pending in the row until the commit. No data
leaves a write's row for the mesh before its commit, apart from the data of an
escalated WritePtl.

Row format
----------

Every field of a row is protected by the (72,64) Hsiao SECDED code of
``rim_secded_enc``, in which a code word is ``{check[7:0], data[63:0]}``.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Stored bits
     - Contents
   * - data word 0 to 7
     - 8 x 72
     - line bytes 8\ *n* to 8\ *n* + 7 of word *n* with its check bits
   * - byte mask
     - 72
     - the piece's 64-bit byte mask with its check bits
   * - poison
     - 24
     - the piece's 8 W-poison bits (bits 15:8) and the line's 8 poison bits
       (bits 7:0) with the check bits of the 64-bit word that has zeros in
       bits 63:16

The 48 zero bits of the poison word are not stored. Because the code is
linear, they contribute nothing to the check bits and are put back as zeros
before decoding. A row is 672 bits.

The rows are held in the ASAP7 1R1W register-file macros behind the RAM
wrapper. The Large build has two banks, and bit 0 of the tracker index selects
the bank. The Small and reduced builds have one bank. Each bank performs one
read and one write per cycle. Read data is available in the cycle after the
read.

The RAM wrapper ``rim_ram_1r1w`` picks the macro by the depth of the array
and places as many macros side by side as the width needs. The bits above
the width in the last macro are never written and their read data is
dropped. The same rule serves the arrays of rim_trk, rim_rd and rim_atom,
whose depth also follows the build. An array of any other depth stops
elaboration when macros are selected.

.. list-table::
   :header-rows: 1
   :widths: 16 16 28 20 20

   * - Build
     - Rows per bank
     - Macro
     - Macros per bank
     - Unused bits per row
   * - Large
     - 128
     - ``fakeregfile_128x64``
     - 11
     - 32
   * - Small
     - 64
     - ``fakeregfile_64x64``
     - 11
     - 32
   * - Reduced
     - 32
     - ``fakeregfile_32x46``
     - 15
     - 18

Access priority
---------------

Each bank takes its read and its write by fixed priority.

.. list-table::
   :header-rows: 1
   :widths: 15 40 45

   * - Priority
     - Read
     - Write
   * - 1 (highest)
     - snoop data
     - fabric data (fills and read data)
   * - 2
     - WriteBack and WritePtl data
     - atomic results and fill read-modify-writes
   * - 3
     - atomic reads and fill reads
     - W pieces
   * - 4
     - R data
     -

A fill of a partial write or a re-fill after a loss is a read-modify-write
inside rim_lbuf, because the check bits cover whole words. The fill reads the
row, merges the fabric bytes into the bytes outside the byte mask, recomputes
the poison and writes the row back.

An atomic result waits for a W piece of its row that is still queued. It
never waits for a fill of its row. The ALU reads a row only once every earlier
write of it has landed, so a fill of the row that is queued or in flight while
the result waits belongs to a re-acquisition after a snoop cancelled the
atomic. rim_lbuf then takes the result without writing the row, because
written after the fill it would overwrite the fresh line.

Fabric data cannot be refused, so each bank queues its fills. A received line
keeps its DAT credits until its fill leaves that queue, which bounds the lines
waiting in all queues together by ``DatRxDepth`` flits. Each bank's fill queue
holds 8 lines, enough for every line the credits allow even when all of them
go to one bank. A line that writes no row frees its credits in the cycle of its
fill command.

A link reset empties the snoop data and write-back data queues, because their
lines belong to the link session that the reset ends. Queued fills still write
their rows, since a read that was answered before the reset may still return
its data on R. They free no DAT credits, because the reset gives the mesh its
credits anew.

Fill reports
------------

Every fill writes its row two cycles after it leaves its bank's queue, and
the bank reports that write to rim_trk on ``lbuf_trk_fill_done`` in the same
cycle. Each bank reports at most one fill per cycle, so the Large build can
report two. A read of the row that the tracker starts after the report sees
the fill. rim_trk counts a fill as done only at its report (see
:doc:`spec_trackers`).

A fill whose row was overwritten by a newer W piece while it was queued leaves
the queue without writing the row and is not reported. This cannot happen in
the bridge, because rim_trk frees no tracker whose fill is still queued, so no
new piece reaches that row first.

Errors in the row
-----------------

Every read decodes every word it uses.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Result of the decode
     - Action
   * - Correctable error in any word
     - The word is corrected on the read path and an error of code
       ``ERR_ECC_CORRECTED`` is counted, also when the same read finds an
       uncorrectable error in another word. The row itself is not rewritten.
   * - Uncorrectable error in a data word, read for SnpRespData, WriteBack
       or R data
     - The word is sent with its poison bit set and an error of code
       ``ERR_ECC_UNCORRECTED`` is logged.
   * - Uncorrectable error in a data word, read for WritePtl data
     - Logged as above. The word is sent with its poison bit set only if the
       byte mask sends at least one of its bytes.
   * - Uncorrectable error in a data word, read by a fill
     - The word's W-poison bit is set in the row, so the poison survives any
       later re-fill. Logged as above.
   * - Uncorrectable error in a data word, read by the atomic ALU
     - Every result word that depends on the bad word is poisoned, and the
       original value returned on R carries the poison. Logged as above.
   * - Uncorrectable error in the poison word
     - Every W-poison bit and every line poison bit of the row is set. Logged
       as above.
   * - Uncorrectable error in the byte mask word
     - As for the poison word, and the read takes the byte mask as all ones.
       WritePtl data goes out with a full byte mask, so every word of the line
       is poisoned at the home. A fill keeps every byte of the row and writes
       the full mask back.

A byte mask with an uncorrectable error is replaced by a full mask because
two flipped mask bits can hide every byte that the piece wrote in a word.
WritePtl data with that mask would leave the word unpoisoned at the home,
with the piece's bytes missing.

Error events
~~~~~~~~~~~~

rim_lbuf counts the ECC results of its row reads for rim_ras and logs the
uncorrectable ones. A row read counts once for each kind of error that it
finds, whatever the number of words or fields in error, so a read that finds
both kinds counts once as corrected and once as uncorrectable. Corrected
errors are only counted and send no log event.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Signal to rim_ras
     - Meaning
   * - ``lbuf_ras_ecc_counts.corrected``
     - number of this cycle's row reads that found a correctable error, 0 to
       ``NumBanks``
   * - ``lbuf_ras_ecc_counts.uncorrected``
     - number of this cycle's row reads that found an uncorrectable error, 0
       to ``NumBanks``
   * - ``lbuf_ras_ecc_counts.dropped``
     - number of those uncorrectable reads whose log event was not queued, 0
       to ``NumBanks``
   * - ``lbuf_ras_error``
     - at most one log event of code ``ERR_ECC_UNCORRECTED`` per cycle

The counts of the reads of one cycle, from both banks of the Large build,
reach rim_ras together two cycles after the banks read the rows. rim_ras
adds them to ``RegEccCorrected`` and ``RegEccUncorrected``, so those registers
count row reads, and sets the status bits as given under error logging in
:doc:`interface`.

Each row read with an uncorrectable error also queues a log event with its
tracker index in its bank's queue, which holds four events. rim_lbuf sends
one log event per cycle to rim_ras while a queue holds one, and an event
reaches rim_ras no earlier than one cycle after the counts of its read. When both banks find uncorrectable errors in one cycle,
which of the two is logged first is free. Every queued event reaches rim_ras.

An event finds its queue full when the queue holds four events at the start
of the cycle, also when one of them leaves in that cycle. Such an event is not
logged. It is counted in ``dropped``, which sets ``RegErrorOverflow``, and its
read is still counted in ``RegEccUncorrected``. A bound checker asserts that
every uncorrectable read is either queued or counted as dropped. The Small
build has one bank, whose queue never fills, because an event leaves in the
cycle after each one is queued. In the Large build a burst of
uncorrectable errors from both banks, as a failed macro can cause, fills the
queues and drops events. The hardware reset empties the queues, and the link
reset leaves them as they are.

The first logged event fills the first-error log if it is empty, and every
later one while the log is valid sets ``RegErrorOverflow``. A single read with
uncorrectable errors in several words therefore logs once and sets no
overflow, while uncorrectable errors found by both banks in one cycle always
set it.

An ``ERR_ECC_UNCORRECTED`` entry in the first-error log gives the row's
tracker, and its stream and address read as zero. rim_lbuf knows a row only
by its tracker index. The line address and stream of a tracker are kept in
rim_snp and rim_trk, and the event reaches rim_ras some cycles after the
read, when the tracker may already have been freed and given to another
line, so a lookup by index at that point could log the wrong line. Carrying
the line address and stream with every read would widen each read request
port of rim_lbuf by about 48 bits. The poisoned data takes the error to its
consumer, the home or the AXI manager, which knows the address.

Poison
------

Poison is kept per 64-bit word. The W-poison bits record what came with the
piece on W. They are set when the piece is written and change afterwards only
through an uncorrectable error found by a fill, so a fill can be repeated after
a loss with the same result.

When several beats of a burst write bytes of one word, the word's W poison is
the poison of the last beat that writes all eight bytes of the word, ORed with
the poison of every later beat that writes part of it. When no beat writes all
eight bytes, it is the OR of the poison of every beat that writes part of the
word. A WUSER poison bit counts only for a beat that writes at least one byte
of that word.

At every fill, each word's line poison is recomputed from its W poison and the
fill's poison.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Byte mask over the word
     - Line poison of the word
   * - covers all eight bytes
     - the W poison
   * - covers none of the bytes
     - the fill's poison
   * - covers some of the bytes
     - the OR of the W poison and the fill's poison

The fill's poison of a word is its ``poison`` bit in the CompData, ORed with a
``RESP_DERR`` on the CompData. A full-line write has no fill, so
its line poison is its W poison.

The outgoing poison bits of SnpRespData, WriteBack data and R data are the
line poison, ORed with any uncorrectable error found on the read. WritePtl
data carries only the piece's bytes, so its poison bits are the W poison,
ORed with an uncorrectable error found in a word of which the byte mask sends
at least one byte. The fill's poison never reaches WritePtl data.
