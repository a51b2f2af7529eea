Stream output
=============

The stream output is the record port of MON1. It takes the demapper's 128-bit record words and sends them as 64-bit AXI4-Stream beats, low half of each word first. A record starts on the port only when all of its words are in the record buffer. A record that has started therefore always finishes, including ``tlast``, whatever the back end does, and this is what lets the soft reset wait for the port without waiting for the back end.

The module is ``pyr_stream_out`` in ``rtl/stream_out``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 16 48

   * - port
     - dir
     - type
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
     - soft reset of all control state
   * - ``out_regs_idle``
     - out
     - 1
     - no record is on the port or committed to it
   * - ``demap_out_rec_valid`` / ``demap_out_rec_ready``
     - in / out
     - 1
     - record word transfer
   * - ``demap_out_rec_word``
     - in
     - ``rec_word_t``
     - 16 record bytes, ``last`` on the final word (ring and carrier are not used in MON1)
   * - ``m_axis_rec_tvalid`` / ``m_axis_rec_tready``
     - out / in
     - 1
     - beat transfer
   * - ``m_axis_rec_tdata``
     - out
     - 64
     - bytes 8k to 8k + 7 of the record in beat k, byte 8k in bits 7:0
   * - ``m_axis_rec_tkeep``
     - out
     - 8
     - always 0xFF
   * - ``m_axis_rec_tlast``
     - out
     - 1
     - on the high half of the record's last word

Operation
---------

The record buffer is a ``pyr_fifo`` of 31 words of 129 bits (the word and its ``last`` flag, 3,999 bits, so flops), cleared by the soft reset. ``demap_out_rec_ready`` is the FIFO's ``in_ready``, high while it holds fewer than 31 words, so a full buffer stalls the demapper and, through it, the rest of the back end. The largest record is 26 words, so a whole record always fits behind a buffer that has just been emptied.

A count of complete records goes up when a word with ``last`` is written and down when such a record is started. The read side starts a record only when that count is not zero and ``regs_dp_drain`` is low, and then takes the record to its last word without checking either again. The word register drives the port, low half first, and takes the next word from the head of the buffer in the cycle its high half leaves, which keeps the port busy on every cycle of a record.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - figure
     - value
   * - first beat after the last word of a record is taken (buffer idle)
     - 2 cycles
   * - beats inside a record
     - one per cycle while ``tready`` is high, never a gap
   * - next record, already complete in the buffer
     - its first beat follows the last beat of the previous one with no gap
   * - input rate with ``tready`` high
     - one word every two cycles on average

Soft reset
----------

While ``regs_dp_drain`` is high no record is started. A record that has been started, which means its first word has been read, continues to ``tlast``. ``out_regs_idle`` is high when no record is started and the word register is empty, that is when the port has finished. It comes directly from registers, so it is low from the cycle after a record has been started. The register block then holds ``regs_dp_clear`` for two cycles, which empties the buffer, so the records that were buffered but not started are discarded without output. ``demap_out_rec_ready`` is low during the clear, and the input accepts a word in the first cycle after it.

Resets
------

``rst_n`` clears the same state at once. ``m_axis_rec_tvalid`` and ``demap_out_rec_ready`` are low while it is asserted, and a record cut by it is lost. As AXI requires, the receiver of the stream is reset together with the block. The buffer and its ``last`` flags are datapath and need no reset, because nothing reads an entry before it is written.

Checkers
--------

``pyr_stream_out_chk`` checks the port rules (valid and ready low in reset, beat held while stalled, ``tkeep`` all ones, ``tlast`` only on the high half of a word, no gap inside a record), the buffer (count within 32, no write when full, no read when empty), record admission (a record starts only when it is complete and no drain is requested, at most 8 complete records counted), room for every returning read, idle only when no record is on the port, and that the soft reset clear arrives only when the port is idle.

Verification
------------

The testbench ``tb_stream_out`` in ``dv/unit/stream_out`` plays the demapper with 90 records from ``gen_stream_out.py`` (4 to 26 words, random bytes) and compares every beat with the words split in two, ``tlast`` and ``tkeep`` included. The first 20 records run with ``tready`` always high and no input gaps, so records follow each other back to back, and the testbench counts every idle cycle between them as an error. After that ``tready`` is random (60 %) with a stall of 90 cycles in every 400, which fills the buffer and pushes back on the input, and the input has random gaps.

.. list-table::
   :header-rows: 1
   :widths: 26 54 20

   * - test
     - content
     - result
   * - ``stream_out_flow``
     - the traffic above, the drain raised after beat 11 of record 40 (the record completes, ``out_regs_idle`` follows, the clear discards the 2 records fed behind it, whole or in part), ``rst_n`` after beat 12 of record 65 (that record and the 3 fed behind it are lost), an input word offered across every reset and taken in the first cycle after it
     - pass, 2,473 checks, 84 records out, 6 discarded
   * - ``stream_out_flow_4state``
     - the same in the four-state simulator, every register without reset starting at x
     - pass

Run them with ``make test-stream_out_flow`` and ``make test-stream_out_flow_4state``. Synthesis of the unit alone at the slow corner meets the 360 MHz clock by the layout estimate with 763 ps to spare (15,700 cells, 4,540 of them registers). The unit has not been placed and routed.

We did not test a ``tready`` that depends on ``tvalid`` in other ways than at random, records longer than the buffer (the demapper never makes one), or a clear that arrives while a record is on the port, which the register block never does and the checker reports.
