DMA master
==========

The DMA master is the record output of MON4. It takes the demapper's 128-bit record words and writes each record into a slot of the ring named by the word's ``ring`` field, body first and descriptor last, over a write-only AXI4 master (AW, W and B). A record's fate is decided from its first word, so a record for a ring that cannot take it is counted and dropped on the fly, without a buffer and without waiting for the bus. Records that are kept go through a two-record buffer and leave in input order. The next record's body goes out while an earlier descriptor waits for its response.

The module is ``pyr_dma`` in ``rtl/dma``, with the checker ``pyr_dma_chk``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 32 8 14 46

   * - port
     - dir
     - width
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - clock, asynchronous reset (active low)
   * - ``regs_dp_drain``
     - in
     - 1
     - soft reset requested, start no new record
   * - ``regs_dp_clear``
     - in
     - 1
     - soft reset of the control state
   * - ``dma_regs_idle``
     - out
     - 1
     - every started record finished and every response collected
   * - ``demap_dma_rec_valid`` / ``dma_demap_rec_ready``
     - in / out
     - 1
     - record word transfer
   * - ``demap_dma_rec_word``
     - in
     - ``rec_word_t``
     - 16 record bytes, ``last`` on the final word, ``ring`` read from the first word
   * - ``regs_dma_ring_base``
     - in
     - 4 x 64
     - ring base address, bits 8:0 ignored
   * - ``regs_dma_ring_log2``
     - in
     - 4 x 5
     - log2 of the slot count, taken as 1 below 1 and as 16 above 16
   * - ``regs_dma_ring_enable``
     - in
     - 4
     - ring enable
   * - ``regs_dma_ring_tail``
     - in
     - 4 x 17
     - software's read pointer, modulo 2 x slots
   * - ``regs_dma_ring_clear_error``
     - in
     - 4
     - one-cycle request to clear the stop
   * - ``dma_regs_ring_head``
     - out
     - 4 x 17
     - next slot to fill, modulo 2 x slots
   * - ``dma_regs_ring_stopped``
     - out
     - 4
     - stopped by an error response
   * - ``dma_regs_ring_full_now``
     - out
     - 4
     - no slot is free for a new record
   * - ``dma_regs_ring_drops``
     - out
     - 4 x 32
     - records dropped and not yet reported in a descriptor
   * - ``dma_regs_ring_full``
     - out
     - 1
     - pulse, a record was dropped because its ring was full
   * - ``dma_regs_error``
     - out
     - 1
     - pulse, an error response stopped a ring
   * - ``m_axi_*``
     - 
     - 
     - AXI4 write master as in the interface document

Operation
---------

Each ring keeps a head, an allocation pointer, a sequence number from 1, a stop flag and two drop counts (every drop since ``rst_n``, and the drops already carried by descriptors). The allocation pointer runs ahead of the head by the records of the ring that are in flight.

When the first word of a record is taken, the record is dropped if its ring is disabled, stopped, or has no free slot, which means allocation pointer minus tail, modulo 2 x slots, is at least the slot count. A dropped record's remaining words are taken and thrown away. Otherwise the record gets the slot at the allocation pointer and one of four record entries, and it latches the ring's running drop count. Its words go into one half of the record buffer (``pyr_ram_1r1w``, 64 x 128 bits, two halves of 32 words), written one cycle after they are taken. The slot's address is formed as base plus slot index times 512 over the two cycles after allocation, away from the input and register ports.

A record goes to the bus when its last word is in the buffer. The body is written at slot + 16 as one INCR burst of up to 16 beats, and a record of more than 16 words sends the rest as a second burst at slot + 272. The largest record (26 words) therefore needs bursts of 16 and 10 beats, and no burst leaves its 512-byte slot, so none crosses 4 KB. The buffer half is free again as soon as the last body word has been read.

Responses return in burst order, because ``m_axi_awid`` is always 0. A tag queue of 16 entries holds the record entry and burst kind of every burst sent. When the response to a record's last body burst returns OKAY, its descriptor becomes ready. Descriptors are sent in record order, ahead of any waiting body burst, but a ring has at most one descriptor outstanding. This keeps a failed descriptor from leaving a newer descriptor behind it in memory.

The descriptor word is:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - bits
     - value
   * - 31:0
     - ring sequence number
   * - 47:32
     - header bytes 0 to 1 (record length in bytes)
   * - 55:48
     - 0x01 (valid)
   * - 63:56
     - 0
   * - 95:64
     - overruns, the drop count latched at allocation less the drops already reported on the ring
   * - 127:96
     - 0

When the descriptor's response returns OKAY, the head and the sequence number advance and the reported count moves up to the record's latched count. ``dma_regs_ring_drops`` is the difference between the two counts, so a drop that happens while a record is in flight is reported by the next record and never by an older one. Both counts wrap at 2^32.

Bus rules
~~~~~~~~~

- ``m_axi_awsize`` is 4, ``awburst`` INCR, ``awcache`` 4'b0011, ``awprot`` 0, ``wstrb`` all ones, and ``awlen`` is at most 15.
- AW and W come from registers and hold while they are not accepted.
- W is not held back for AW. The data of a burst is never valid before that burst's ``AWVALID``, but it does not wait for ``AWREADY``. A slave that takes W before AW is served as well as one that waits.
- ``m_axi_bready`` is high from the second cycle after the synchronized release of ``rst_n``. ``m_axi_bid`` is ignored.
- Any ``bresp`` other than OKAY counts as an error, EXOKAY included.

Figures
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 64 36

   * - figure
     - value
   * - records kept in flight (allocation to last response)
     - 4
   * - records buffered
     - 2
   * - ``m_axi_awvalid`` after the last word of a record is taken (bus idle, record of 3 words or more)
     - 2 cycles
   * - ``m_axi_awvalid`` after the first word of a shorter record (bus idle)
     - 4 cycles
   * - bursts per record
     - 2 body (1 for 16 words or fewer) and 1 descriptor
   * - longest body stored
     - 31 words; further words of a record are taken and not written

The largest record takes 27 W beats at full rate, so the output stays far ahead of the required average of one record per 5,934 cycles, and 35 records close together are absorbed at the bus rate. The input is held only when both buffer halves or all four entries are busy, which a slow bus can cause. A record for a ring that drops it is taken even then.

Errors and drops
----------------

An error response on any write of a record that is still live stops its ring, pulses ``dma_regs_error`` and drops the record. Every younger record of the same ring that is already allocated is dropped too, and the allocation pointer goes back to the failed slot. These records are counted as dropped in the cycle of the error, so the record that next gets the slot carries them in its overruns. Their body bursts that have already been sent are completed, and their data stays beyond the head, where the next records overwrite it. Older records of the ring are not affected. While the ring is stopped its records are dropped and counted, and ``regs_dma_ring_clear_error`` restarts it at the failed slot. An error response to a record already dropped is ignored, so it neither stops the ring again nor counts twice.

``dma_regs_ring_full`` pulses when a record is dropped because its ring is full. A record dropped on a disabled or stopped ring is counted the same way and gives no pulse. Both pulses come one cycle after the event, and each happens at most once per cycle. The sequence number advances only on a descriptor's OKAY, so the record that reuses a failed slot carries the sequence number that the failed record would have had.

Soft reset
----------

While ``regs_dp_drain`` is high no record is started. A record is started when its first body burst is generated. A started record is finished, including its descriptor if its body returned OKAY, and every response is collected. ``dma_regs_idle`` is high whenever no started record is waiting for a burst or a response, and it comes directly from registers, so it falls in the cycle after a record starts. Records that arrive during the drain are taken and discarded without being counted. Records that are buffered but not started are discarded by ``regs_dp_clear``, without being counted, and the allocation pointers go back to the heads. The heads, sequence numbers, drop counts and stop flags survive the soft reset. ``dma_demap_rec_ready`` is low during the clear.

Resets
------

``rst_n`` clears every ring and entry, and starts the sequence numbers at 1. ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready`` and ``dma_demap_rec_ready`` are low while it is asserted, and a first record word is taken in the first cycle after release. The buffer, the entry payload fields and the slot addresses are datapath registers without reset, because nothing reads them before they are written.

Software must change a ring's base and size only while the ring is disabled and the DMA is idle. The tail may move at any time. A tail that is ahead of the head makes the ring look full until it is corrected.

Checkers
--------

``pyr_dma_chk`` checks valid and ready low in reset, AW and W held while stalled, the fixed AW fields and 16-byte alignment, no 4 KB crossing, full write strobes, beats per burst equal to ``awlen`` + 1 with ``wlast`` on the last beat (paired in order, so W may lead), one response per burst and none without a tag, at most 16 bursts outstanding, idle only with nothing outstanding, the clear only while idle, the input word held while stalled, descriptors only after the body's OKAY, a record placed only in a free buffer half, no burst into a full queue, reported overruns within the drop count, and on every ring a head at most four records behind the allocation pointer. Software may move its tail anywhere, so no property of ``pyr_dma_chk`` relates the head to the tail.

``pyr_dma_ring_chk`` checks that a slot is given only when it is free against the tail of the cycle before (the tail from which the registered full flag was computed), that each burst goes to the slot its record was given, that a descriptor follows every body burst's OKAY, and that head, overrun count and sequence number move only on a descriptor's OKAY and are kept over the soft reset.

Verification
------------

The smoke test ``dma_smoke`` in ``dv/unit/dma`` runs 82 records in six phases from ``gen_dma_smoke.py``. The script also models the rings record by record, which gives every committed slot, every descriptor and the ring state at the end of each phase. Tails, enables and stop clears change only between phases, while the DMA is idle, so the expected values do not depend on bus timing. The memory slave accepts W before AW, gives random ``awready`` and ``wready`` and random response delays, and returns SLVERR on chosen addresses.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - test
     - content
     - result
   * - ``dma_smoke``
     - full rings with tails left at 0, a disabled ring, a first word in the first cycle after ``rst_n``, a body error on ring 2 with younger ring 2 records in flight, a descriptor error on ring 0, stop clears whose next records carry the counts, a 75 % busy slave, a soft reset with one record started on a stalled bus, one buffered and one offered during the drain (the first is finished, the others discarded uncounted, and a word is taken in the first cycle after the clear), and 1- and 2-word records kept in consecutive cycles. Descriptors, bodies, heads, drop counts, stop and full bits and both pulse counts are compared.
     - pass, 1,533 checks, 130 bursts

Run it with ``make test-dma_smoke``. Flipping the descriptor flags, the reported count, the younger-record drop, the one-descriptor-per-ring rule, the drain's hold on new records, the idle output or the slot index pipeline each makes it fail.

The test ``dma_tail`` (``tb_dma``, ``make test-dma_tail``) moves the tail of a ring of four slots ahead of the head. Its own ring model decides every record's fate and the full flag from the allocation pointer and the tail as written, and compares ``RING_STATUS`` (full and stopped) after every tail write, the records in memory, the drops and the ``RING_FULL`` pulses. It writes every tail against an idle head (tail 1 reads 2, tail 0 again reads 0), drops records while the tail is ahead and checks that the next record after the correction reports them, moves the tail past two records in flight, moves it between the head and the records in flight (the ring is then not full and takes a record), and repeats tail moves during traffic. It passes with 6,040 checks and 60 records written. With a head-behind-tail property in the checkers it fails at the first tail write.

The smoke test does not cover ``rst_n`` in mid-traffic, a ring of 2^16 slots, or records longer than 26 words.

Synthesis of the unit alone at the slow corner meets the 360 MHz clock by the layout estimate with 16 ps to spare (about 9,700 cells, 2,030 of them registers, and two 64 x 64 register-file macros for the buffer). The closest paths run from the input word through the fate decision to the entry fields. The unit has not been placed and routed.
