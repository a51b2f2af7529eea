Interface
=========

This document gives everything that is seen at the ports and registers of the two builds. Software and the testbenches are written from it. Types named here are in the shared package ``pyr_pkg``.

Clock and resets
----------------

Every port is synchronous to ``clk`` (360 MHz). ``rst_n`` is the active-low asynchronous reset. It must be asserted together with the resets of the AXI interconnect, the memory and the antenna sources, as AXI requires. Its release is synchronized inside the block.

The soft reset is bit ``SOFT_RESET`` of ``CTRL``. It clears the datapath while the register bus stays up. Both resets are described under `Resets`_.

The port timing assumes that the registers driving the inputs and taking the outputs hang on the same clock tree as the block's own. Every input delay and output delay counts from a clock edge that reaches those registers between 172 and 207 ps after it reaches the ``clk`` port, the insertion delay of the tree at the fast corner. At the slow corner the same tree takes 302 to 332 ps. The integrator's tree must bring the neighbours' registers within these ranges. Of the period, 30 % is left to the neighbour on every input and output. The figures were measured on the tree of one unit laid out alone (the burst loader), because neither build has been laid out whole, and a tree for the whole block will be deeper.

Ports
-----

MON1
~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``irq``
     - out
     - 1
     - level interrupt, OR of the enabled bits of ``IRQ_STATUS``
   * - ``s_axis_ant0_tvalid``
     - in
     - 1
     - antenna sample valid
   * - ``s_axis_ant0_tready``
     - out
     - 1
     - antenna sample ready
   * - ``s_axis_ant0_tdata``
     - in
     - 32
     - ``{Q, I}``, two's complement, 16 bits each, I in bits 15:0
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave, see `Register bus`_
   * - ``m_axis_rec_tvalid``
     - out
     - 1
     - record beat valid
   * - ``m_axis_rec_tready``
     - in
     - 1
     - record beat ready
   * - ``m_axis_rec_tdata``
     - out
     - 64
     - record bytes, byte 0 of the beat in bits 7:0
   * - ``m_axis_rec_tkeep``
     - out
     - 8
     - always all ones, records are whole multiples of 16 bytes
   * - ``m_axis_rec_tlast``
     - out
     - 1
     - last beat of a record

MON4
~~~~

MON4 has the ports of MON1 except the record stream, with four antenna inputs ``s_axis_ant0`` to ``s_axis_ant3`` and a 128-bit AXI4 write master ``m_axi_*`` (AW, W and B channels only).

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - port
     - dir
     - width
     - meaning
   * - ``m_axi_awid``
     - out
     - 4
     - always 0, so responses return in order
   * - ``m_axi_awaddr``
     - out
     - 64
     - byte address, 16-byte aligned
   * - ``m_axi_awlen``
     - out
     - 8
     - beats minus one, at most 15
   * - ``m_axi_awsize``
     - out
     - 3
     - always 4 (16 bytes)
   * - ``m_axi_awburst``
     - out
     - 2
     - always INCR
   * - ``m_axi_awcache``
     - out
     - 4
     - always 4'b0011
   * - ``m_axi_awprot``
     - out
     - 3
     - always 0
   * - ``m_axi_awvalid`` / ``m_axi_awready``
     - out / in
     - 1
     - address handshake
   * - ``m_axi_wdata``
     - out
     - 128
     - write data
   * - ``m_axi_wstrb``
     - out
     - 16
     - always all ones
   * - ``m_axi_wlast``
     - out
     - 1
     - last beat of a burst
   * - ``m_axi_wvalid`` / ``m_axi_wready``
     - out / in
     - 1
     - data handshake
   * - ``m_axi_bid``
     - in
     - 4
     - ignored
   * - ``m_axi_bresp``
     - in
     - 2
     - OKAY, or an error (SLVERR, DECERR)
   * - ``m_axi_bvalid`` / ``m_axi_bready``
     - in / out
     - 1
     - response handshake

No burst crosses a 4 KB boundary.

Antenna inputs
~~~~~~~~~~~~~~

Every antenna input is an AXI4-Stream port of its own. A sample is transferred on a port in every cycle in which its ``tvalid`` and its ``tready`` are both high, whatever the other ports do. Behind each port sits an input FIFO of 32 samples. ``tready`` is high while that FIFO has room and the port is neither in reset nor held by a soft reset (`Resets`_). It comes from registers and never depends on any ``tvalid``.

The antennas are joined behind the FIFOs. A joined sample takes one sample from every FIFO, in a cycle in which every FIFO holds one and the front end can take it. The k-th joined sample therefore holds the k-th sample accepted on every antenna since ``rst_n``, whether it was joined before, during or after a soft reset. The joined samples are the block's input, and timestamps name them by their index, counted from 0 after ``rst_n`` and after a soft reset.

Alignment is by sample index, not by time. The block cannot see a sample that a source loses upstream, so a source must not drop samples. One that does stays out of step with the others until ``rst_n`` is asserted together with the resets of the sources. After ``rst_n`` the antennas are aligned only because the sources are reset with it (`Clock and resets`_). ``rst_n`` asserted alone in mid-traffic empties the FIFOs, and a source that was ahead of the others then stays ahead by the samples it lost.

- **Rate.** The front end takes at most one joined sample every 11.9 cycles on average in MON4 and every 4.0 cycles in MON1, as measured with every ``tvalid`` held high by ``make test-channelizer_burst4`` and ``make test-channelizer_burst1``. Input offered faster fills the FIFOs and drops ``tready``, and nothing is lost. At the nominal 12.8 MS/s per antenna ``tready`` stays high while no FIFO is full.
- **Skew.** The accepted count of an antenna can run ahead of the joined count by up to 32 samples, and so ahead of the slowest antenna by up to 32. An antenna whose FIFO holds 32 samples sees its ``tready`` low until the next join. An antenna that falls k samples behind keeps the FIFOs of the others k samples fuller until it catches up, which it can do only by delivering faster than the nominal rate.
- **One antenna stopped.** The joined input stops at once, after the last sample that the stopped antenna delivered, and the others are held by their ``tready`` once their FIFOs are full. The gap in the joined input is the stopped antenna's own gap, and a long one is an input stall of the whole block (`Input stalls`_). ``STATUS.ANT_FULL`` shows which antennas wait. When the antenna resumes, joining continues where it stopped.
- **Soft reset.** The ``CTRL`` write that sets ``SOFT_RESET`` takes effect in the cycle after both its address and its data have been accepted, or once the previous write response has been taken. Call that cycle W. A sample transferred in W is accepted. From W + 1, in which the write response is first offered, every ``tready`` is low until ``SOFT_RESET`` reads 0. The join keeps running in that time, so every complete set of samples in the FIFOs (one from each antenna) is joined and then discarded with the datapath. Only the samples by which an antenna was ahead of the slowest one are kept. ``SOFT_RESET`` reads 0 only once some FIFO is empty and the datapath is idle. The first sample accepted on the slowest antenna after the soft reset is then joined with the oldest kept sample of every other antenna, so the antennas stay aligned sample for sample across the soft reset.

MON1 has the same path with one port.

Register bus
~~~~~~~~~~~~

The AXI4-Lite slave has a 16-bit byte address (``s_axil_awaddr``, ``s_axil_araddr``), 32-bit data, ``wstrb`` and ``awprot``/``arprot`` (ignored). Accesses are 32-bit words, and address bits 1:0 are ignored. A write with a ``wstrb`` other than all ones writes only the enabled bytes of a plain register and is refused with SLVERR on the table banks and the prototype filter. One read and one write are served at a time each, and a read and a write can be in progress together. The responses are:

.. list-table::
   :header-rows: 1

   * - case
     - response
   * - mapped address
     - OKAY
   * - unmapped address, read or write
     - DECERR, reads return 0, nothing changes
   * - write to a table bank that is active or in use
     - SLVERR, nothing changes (DECERR takes priority for an unmapped word)
   * - write to a read-only register or bit
     - OKAY, ignored

Register map
------------

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 62

   * - offset
     - name
     - access
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5059_5258
   * - 0x004
     - ``BUILD``
     - RO
     - [3:0] antennas, [4] combiner present, [5] DMA output (0: stream), [15:8] carriers (35)
   * - 0x008
     - ``CTRL``
     - RW
     - [0] ``ENABLE``, [1] ``SOFT_RESET``, [4] ``TABLE_BANK`` (active table bank)
   * - 0x00C
     - ``STATUS``
     - RO
     - [0] bank 0 idle, [1] bank 1 idle, [2] soft reset in progress, [3] active bank, [4] ``STALLED``, the input is stalled (see `Input stalls`_), [11:8] ``ANT_FULL``, bit 8 + a is 1 while the input FIFO of antenna a is full (bits of antennas absent from the build read 0)
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - [0] ``DROP``, [1] ``LATE``, [2] ``CLIP``, [3] ``SUPPRESS``, [4] ``RING_FULL``, [5] ``DMA_ERROR``, [6] ``RECORD``, [7] ``STALL``
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - same bits as ``IRQ_STATUS``
   * - 0x018
     - ``DROP_COUNT``
     - RC
     - windows not captured because their region was busy
   * - 0x01C
     - ``LATE_COUNT``
     - RC
     - loop estimates that missed their strobe, one count for each loop's estimate, so a burst whose frequency and timing estimates both miss counts 2
   * - 0x020
     - ``CLIP_COUNT``
     - RC
     - windows with at least one clipped sample
   * - 0x024
     - ``SUPPRESS_COUNT``
     - RC
     - due windows not captured because a commit moved the frame, or because a change of ``WINDOW`` or ``GUARD`` moved their opening point
   * - 0x028
     - ``RECORD_COUNT``
     - RC
     - records handed to the output
   * - 0x02C
     - ``STALL_COUNT``
     - RC
     - input stalls detected
   * - 0x040
     - ``AGC``
     - RW
     - [7:0] target in 0.5 dB below full scale (reset 24), [11:8] largest step in gain codes per frame (reset 12), [12] enable (reset 1), [22:16] fixed gain code used while disabled (reset 0)
   * - 0x044
     - ``WINDOW``
     - RW
     - [4:0] symbols opened before the nominal slot start (reset 20), [15:8] window length in symbols, at most 188 (reset 188)
   * - 0x048
     - ``GUARD``
     - RW
     - [9:0] guard strobe point in quarter symbols of the slot (reset 616)
   * - 0x04C
     - ``SYNC``
     - RW
     - [7:0] no-burst ratio ρ (reset 11). A job has no burst when 256 (MON1) or 512 (MON4) times its best excess window M* is at most ρ times its region energy E_R, or else when both 2^A · M* ≤ ρ · E_R and Q · M* ≤ ρ · N_tot hold, with N_tot the residual noise of the channel estimate on the chosen LS window and A, Q as the channel estimator's section Presence decision gives them per build, [15:8] ambiguity ratio ρ (reset 112). A job that is not no-burst is ambiguous when 512 times its far excess, taken over the noise floor and 3/16 of its peak lag energy, is at least ρ · M*, so ρ spans 0 to 255/512 of M* in steps of 1/512 and 0 flags every such job, [23:16] loop quality, minimum SNR in 0.25 dB (reset 24)
   * - 0x050
     - ``TIMING_LOOP``
     - RW
     - [3:0] gain shift (reset 2), [15:8] ramp limit in 1/256 sample per output sample (reset 4, values above 64 act as 64). The ramp runs for (625 − ``GUARD``)/2 output samples, rounded down.
   * - 0x054
     - ``COMBINER``
     - RW
     - [15:0] forgetting factor Q0.16, 0 means 1.0 (reset 0xFD71, about 0.99). The supported range is 0xE000 (0.875) to 1.0. A write of 0x0001 to 0xDFFF stores 0xE000, and a read returns the value in force.
   * - 0x058
     - ``SOFT``
     - RW
     - [7:0] soft-bit scale K (reset 16)

RC counters saturate at 0xFFFF_FFFF and are cleared by a write of any value. A read does not clear them. A write to ``IRQ_STATUS`` clears the bits written as 1. A status bit that is set by hardware in the same cycle as software clears it stays set. ``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero.

``SOFT_RESET`` starts the soft reset when written with 1 and reads 1 until the datapath has drained and cleared. Writing 0 has no effect. ``ENABLE`` low stops new windows from opening. Windows already open finish and their jobs run to the end.

The fields of ``AGC``, ``SYNC``, ``TIMING_LOOP``, ``COMBINER`` and ``SOFT`` take effect as written. ``WINDOW`` and ``GUARD`` take effect as written too, and an open window finishes on the values it latched when it opened. A window length above 188 is stored as 188. The window must open before the guard strobe that precedes it, so ``WINDOW[4:0]`` must be at least 3 when ``GUARD`` is 616. ``WINDOW`` and ``GUARD`` should be changed with ``ENABLE`` low, as described under `Window geometry changes`_.

Ring registers (MON4)
~~~~~~~~~~~~~~~~~~~~~

Ring r (0 to 3) is at 0x080 + 0x20·r. In MON1 this range is unmapped.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 62

   * - offset
     - name
     - access
     - fields
   * - +0x00
     - ``RING_BASE_LO``
     - RW
     - base address bits 31:0, bits 8:0 ignored and read as 0 (512-byte aligned)
   * - +0x04
     - ``RING_BASE_HI``
     - RW
     - base address bits 63:32
   * - +0x08
     - ``RING_CFG``
     - RW
     - [4:0] log2 of the slot count, 1 to 16 (reset 1, 0 is stored as 1 and values above 16 as 16), [31] enable
   * - +0x0C
     - ``RING_HEAD``
     - RO
     - [16:0] next slot the block will fill, counted modulo 2·slots
   * - +0x10
     - ``RING_TAIL``
     - RW
     - [16:0] next slot software will read, modulo 2·slots
   * - +0x14
     - ``RING_STATUS``
     - RW
     - [0] stopped by an error response (writing 1 clears it with a one-cycle request to the DMA), [1] full (RO)
   * - +0x18
     - ``RING_DROPS``
     - RO
     - records dropped on this ring and not yet reported in a descriptor

Per-carrier registers
~~~~~~~~~~~~~~~~~~~~~

Carrier c (0 to 34) is at 0x1000 + 0x40·c. The ``SET_*`` registers are the shadow set. A commit copies them into the active set at the carrier's next frame boundary as described under `Where requests meet`_.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 62

   * - offset
     - name
     - access
     - fields
   * - +0x00
     - ``SET_CTRL``
     - RW
     - [0] enable, [7:1] frequency loop acquisition length Na in estimates, [13:8] channelizer bin, [17:16] ring, [23:20] frequency loop tracking proportional shift kp, [27:24] tracking integral shift ki, [31:28] acquisition proportional shift ka. A shift of 0 turns its term off, and Na = 0 turns the acquisition gear off. The recommended values are Na = 16, ka = 2, kp = 6 and ki = 13.
   * - +0x04
     - ``SET_NCO``
     - RW
     - NCO frequency word, 2^32 per channelizer sample (400 kHz)
   * - +0x08
     - ``SET_FRAME``
     - RW
     - [12:0] frame offset in quarter symbols (0 to 4999, larger values are not supported), [23:16] slot mask, bit s captures slot s
   * - +0x0C
     - ``SET_FN``
     - RW
     - [21:0] frame number, [31] load it at the commit
   * - +0x10
     - ``COMMIT``
     - RW
     - [0] write 1 to request a commit, reads 1 until it has been taken
   * - +0x20
     - ``ACT_CTRL``
     - RO
     - active copy of ``SET_CTRL``
   * - +0x24
     - ``ACT_NCO``
     - RO
     - active copy of ``SET_NCO``
   * - +0x28
     - ``ACT_FRAME``
     - RO
     - active copy of ``SET_FRAME``
   * - +0x2C
     - ``FRAME_NOW``
     - RO
     - [21:0] current frame number, [26:24] current slot
   * - +0x30
     - ``NCO_NOW``
     - RO
     - NCO frequency word in force, loop correction included

All per-carrier registers reset to 0, so every carrier is disabled after reset.

The frequency loop of a carrier applies its first Na estimates with the gain 2^−ka and the integrator held, and later ones with kp and ki. A commit that changes the bin or the enable bit retunes the carrier: its loop starts again from the new ``SET_NCO`` with the acquisition gain. A commit that changes only ``SET_NCO`` or the loop fields restarts the acquisition from the frequency in force, and other commits leave the loop alone. The count also restarts after ``rst_n`` and a soft reset. The recommended gains assume a burst captured in every slot of the carrier. The loop arithmetic and the gains for fewer slots are given in the carrier recovery document, section Frequency loop.

Burst tables
~~~~~~~~~~~~

Table bank b (0 or 1) is at 0x8000 + 0x4000·b. The midamble, layout, label and tap fields reset to 0 with ``rst_n``. The pseudo-inverse is held in a RAM that is not reset, so its words are undefined until written. Signed fields read back sign-extended to 32 bits. Software writes the bank that is not active, then selects it with ``CTRL.TABLE_BANK``. A window latches the active bank when it opens, and its job reads that bank until its record is done. A bank is in use while it is active or any job in flight holds it. ``STATUS`` shows it idle otherwise. A write to a bank in use returns SLVERR and changes nothing. Reads are always allowed. The channel estimator has priority on the pseudo-inverse RAM. It reads it in one run per LS pass, the passes of its placement search included, and a run lasts L·(27 − L) cycles, 140 at most. A bus read of the pseudo-inverse is answered within 8 cycles after the run it meets ends, so it waits at most 148 cycles.

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - offset
     - name
     - fields
   * - +0x0000 + 4·t
     - ``MIDAMBLE[t]``
     - [25:0] training sequence t (0 to 7). Bit k is symbol k, with bit value v giving symbol 1 − 2v.
   * - +0x0040 + 4·f
     - ``LAYOUT[f]``
     - [7:0] burst symbol index. f = 0: first data symbol of the left half, 1: its length, 2: first training symbol, 3: first data symbol of the right half, 4: its length, 5: burst length.
   * - +0x0080 + 4·p
     - ``LABEL[p]``
     - [2:0] bits of 8PSK point p, the point at angle 2πp/8. Bit 2 is sent first.
   * - +0x00C0
     - ``NUM_TAPS``
     - [2:0] channel taps L, 1 to 7, and 0 is taken as 7
   * - +0x2000 + 4·((8t + k)·32 + n)
     - ``PINV[t][k][n]``
     - [15:0] pseudo-inverse entry, signed Q1.15. Tap k (0 to L − 1) of the LS estimate is the sum over n (0 to 26 − L) of ``PINV[t][k][n]`` times the derotated sample at training symbol L − 1 + n. Words with k = 7 or n above 25 are unmapped.

Prototype filter
~~~~~~~~~~~~~~~~

The 768 prototype coefficients are at 0x2000 + 4·k (k = 0 to 767), signed 18-bit in bits 17:0. They take effect as written, so software writes them while ``ENABLE`` is low or accepts the glitch. Reads return bits 17:0 sign-extended to 32 bits. The coefficients are not reset. They keep their values through both resets and are undefined after power-up until written.

Record format
-------------

A record is a 64-byte header followed by one byte per soft bit, padded with zero bytes to a multiple of 16. A soft byte holds the 6-bit soft value sign-extended to 8 bits. Its sign is the equalizer's decision for the bit, positive for 0, and its magnitude is the scaled max-log metric difference from 1 to 31, so a soft value is never 0. Only a data field that reaches past the burst end leaves bytes of 0. The soft bits follow the burst order of the layout's data fields, left half first, and within a symbol the first-sent bit first. A no-burst record has no soft bits. The largest record is 64 + 352 bytes.

.. list-table::
   :header-rows: 1
   :widths: 8 8 20 64

   * - byte
     - size
     - field
     - meaning
   * - 0
     - 2
     - length
     - whole record in bytes
   * - 2
     - 1
     - version
     - 1
   * - 3
     - 1
     - carrier
     - 0 to 34
   * - 4
     - 4
     - frame
     - frame number, bits 21:0
   * - 8
     - 1
     - slot
     - 0 to 7
   * - 9
     - 1
     - num_taps
     - ``NUM_TAPS`` of the window's table bank (0 stands for 7)
   * - 10
     - 1
     - tsc_modulation
     - [2:0] detected TSC, [4] 1 for 8PSK, [6:5] ring
   * - 11
     - 1
     - flags
     - [0] no burst, [1] ambiguous, [2] clipped, [3] settings changed, [4] loops updated, [5] low quality, [6] stall, the window spans an input stall (see `Input stalls`_)
   * - 12
     - 1
     - gain
     - AGC gain code applied, 0.5 dB per step
   * - 13
     - 1
     - training_errors
     - training symbols sliced wrong
   * - 14
     - 2
     - clip_count
     - clipped samples in the slot
   * - 16
     - 4
     - sequence
     - per-carrier record count since reset, from 0
   * - 20
     - 8
     - timestamp
     - index of the newest joined sample that the first window sample is made from, see below
   * - 28
     - 4
     - nco_freq
     - NCO word in force for the slot
   * - 32
     - 4
     - freq_error
     - burst frequency estimate, NCO word units, signed
   * - 36
     - 2
     - timing
     - burst position against nominal, 1/256 sample at 2 samples per symbol, signed
   * - 38
     - 2
     - snr
     - 1/64 dB, signed
   * - 40
     - 2
     - cir
     - carrier to interference, 1/64 dB, signed
   * - 42
     - 2
     - evm
     - 1/64 dB, signed
   * - 44
     - 2
     - power
     - input-referred slot power, 1/64 dB relative to full scale, signed
   * - 46
     - 2
     - noise
     - noise floor, 1/64 dB relative to full scale, signed, input referred (MON1: the selected stream's noise, MON4: the mean of the eight streams' noise)
   * - 48
     - 2
     - soft_bits
     - number of soft bits that follow
   * - 50
     - 14
     - reserved
     - 0

The timestamp is 32m + 31, the index of the last joined sample of bank frame m, where frame m uses joined samples up to 32m + 31 (channelizer document) and m is the bank frame of the carrier word on which the resampler made the window's first sample. That word is the newest of the sample's four interpolation taps. Every bank frame gives every carrier one word, so for an output at time t, in bank frames on the resampler's grid (timing recovery document, Interpolation), m = floor(t) + 2. For example, with the timing loop idle output n stands at t = 48n/65 − 2, and a window whose first sample is output 10 has m = 7 and timestamp 255. The timestamp does not depend on the input rate, on gaps in the input or on the front end's backlog.

Every captured window yields exactly one record, and the records of one carrier leave in the order of their slots. Records of different carriers leave in order of window close, ties broken by carrier number.

DMA rings (MON4)
----------------

Each carrier sends its records to the ring in its ``ring`` field. A ring is a contiguous region of 2^k slots of 512 bytes at ``RING_BASE``. Bytes 0 to 15 of a slot hold the descriptor, and the record starts at byte 16.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - byte
     - field
     - meaning
   * - 0
     - sequence
     - [31:0] ring sequence number of the descriptor, from 1 after reset
   * - 4
     - length
     - [15:0] record length in bytes
   * - 6
     - flags
     - [0] valid, always 1
   * - 8
     - overruns
     - records dropped on this ring before this one and not reported before
   * - 12
     - reserved
     - 0

The record body is written first. The descriptor is written only after every body write has returned OKAY, so software polls the descriptor's sequence field. The head advances, and the overrun count is cleared, only when the descriptor write returns OKAY.

- A ring is full when head and tail differ by the slot count. A record for a full ring is dropped and counted, and ``RING_FULL`` is raised. The count goes into the next descriptor written on that ring.
- An error response on any write of a record stops its ring and raises ``DMA_ERROR``. The slot is not advanced, and the record is counted as dropped. Until software clears the stop, the ring's records are dropped and counted without stalling other rings. The next record after the clear reuses the same slot and carries the count.
- A ring that is not enabled drops and counts its records in the same way.

The following rules settle the cases where these meet.

- A record's fate (written or dropped) and its overrun count are fixed when its first word is taken. A drop that happens while an older record of the ring is in flight is reported by the next record, never by the older one.
- ``RING_STATUS[1]`` (full) counts the records in flight: it is set when no slot is free for the next record, so it can be set while head and tail differ by less than the slot count.
- ``RING_FULL`` is raised only for a record dropped on a full ring that is enabled and not stopped. Drops on a disabled or stopped ring are counted without it.
- An error response drops its own record and every younger record of the ring that already has a slot. They are counted at once, and the next record after the clear takes the failed slot. Body writes those records already made are left beyond the head. Any response other than OKAY is an error.
- The sequence number advances only on a descriptor's OKAY, so the record that reuses a failed slot carries the same number. A ring has at most one descriptor write outstanding.
- W never leads its burst's AWVALID, but does not wait for AWREADY. BREADY is high from the second cycle after the synchronized release of ``rst_n``.
- Head, sequence number, overrun count and the stop flag of every ring survive the soft reset. A record counts as started once its first body burst has been issued. A record taken but not started is discarded without being counted, and its slot is used by the next record.

Carrier enable and disable
--------------------------

The frame model of every carrier runs from the release of ``rst_n`` or of the soft reset, whether the carrier is enabled or not. A disabled carrier's frame phase advances with the input exactly as an enabled carrier's does, and its frame number and ``FRAME_NOW`` keep counting. Enable and disable are commits like any other and are taken at the decision for the next frame (`Where requests meet`_). Before the input starts, a carrier's enable is taken at once, and its frame model starts with the first sample.

- **Disable.** Every window that opened before the decision finishes and yields its record, the window of the last slot of the old frame included. With the defaults that window closes 47 quarter symbols (about 12 symbols) into the first disabled frame, and at most 127 with other window settings or 727 when the same commit moves the frame earlier. No window of a disabled frame opens, and nothing is counted for the disable. The front end keeps the old ``bin`` for the carrier until its guard strobe for slot 3 of the first disabled frame, so every window that opened before the decision is filled from the old bin to its last sample. The disable retunes the carrier at the guard strobe before the boundary, so the samples of the last window past that strobe are derotated by the restarted frequency loop.
- **Enable.** From slot 0 of the first enabled frame, the windows open at the input samples and with the frame numbers they would have had if the carrier had never been disabled, unless the same commit moves the frame or loads a frame number. The enable retunes the carrier, so its frequency loop starts again from ``SET_NCO`` with the acquisition gain, and not from the frequency it had before the disable. The first record after the enable carries the settings-changed flag, and ``sequence`` continues from the last record before the disable.
- **Length of a disable.** The active set changes only at a decision, so a carrier whose disable is taken at the decision before frame F and whose enable is taken at the decision before frame F + k captures no window of frames F to F + k − 1, with k at least 1. The shadow set must not be written while ``COMMIT`` is pending, because the decision reads it over several cycles. To undo a disable, software waits until ``COMMIT`` reads 0 and commits the enable.
- **Disable or enable with a frame move.** A commit that moves the frame earlier skips the windows of the old frame that have not opened (see `Where requests meet`_). Whether a skipped window was due, and so counted in ``SUPPRESS_COUNT``, is judged by the settings in force before the commit, so an enable combined with such a move counts nothing and a disable combined with it counts the skipped windows that the enabled carrier would have captured.

Input stalls
------------

The block watches the carrier words that its front end makes from the input. A stall is a run of 2,048 consecutive cycles in which no carrier word reaches the slot scheduler, after at least one word since the release of the last reset. Every carrier gets a word from every filter-bank frame (32 input samples), so a stall is a gap in the input samples. At the ports, with the samples before and after the gap arriving at the nominal rate, this means:

- A gap of 2,200 cycles or more between two accepted samples is always a stall.
- A gap of up to 1,000 cycles is never a stall. Gaps in between can go either way, and so can gaps next to input that arrives faster than the nominal rate, because the filter bank then works off a backlog.
- Gaps before the 32nd sample after a reset are never stalls, and from a soft reset request until the first word after that soft reset no stall is detected.
- The gaps above are gaps between joined samples (`Antenna inputs`_). An antenna that stops (its ``tvalid`` low) stops the joined input at once, and the others are held once their FIFOs are full, so the joined gap is the stopped antenna's own gap. A stall on one antenna is therefore a stall of all four, and it is detected, counted and flagged for every carrier in the same way.

When a stall is detected, ``STALL_COUNT`` increments and ``STALL`` is raised in ``IRQ_STATUS``. ``STATUS.STALLED`` reads 1 from then until the first carrier word after the stall, which comes about one filter-bank frame after the input resumes, or until a soft reset. A stall that does not end is counted once. After a soft reset during a stall, ``STALLED`` reads 0 and no new stall is detected until a carrier word has come.

No sample is lost in a stall and no window is closed by it. Windows open at the stall stay open and take their next samples when the input resumes, so they hold words from both sides of the gap. The first word of each carrier after the stall is the first output of its resampler whose newest input is the filter-bank frame that holds the first sample accepted after the gap (for input sample n that is bank frame floor(n / 32)). The record of every window that holds that word as a sample other than its first (window sample 1 to length − 1) carries flag 6, stall. A window that starts with that word, or that closed before it, is not flagged. The flag marks words on both sides of the gap, not filter memory: the first words after a stall are still computed partly from samples before it, for the 24 bank frames (about 33 words) that the prototype and the resampler span, and a window that opens among them is not flagged. Frame positions are counted in words, so the frame phase of every carrier stays in step with the input samples across a stall.

Window geometry changes
-----------------------

A write to ``WINDOW`` or ``GUARD`` moves the decision point, the window opening points and the guard strobe points of every carrier at once. Each carrier still makes exactly one commit decision per frame, and each window opening and each guard strobe happens at most once per slot.

- A point that the change moves from ahead of a carrier's present position to behind it happens late, at that carrier's next word. A late decision and a late strobe have their usual effect.
- A window whose opening comes late is not captured. If it is due at that word (``ENABLE`` high, the carrier enabled and the slot in its mask), it is counted in ``SUPPRESS_COUNT`` and raises ``SUPPRESS``. Otherwise nothing is counted.
- A point that the change moves from behind a carrier's present position to ahead of it does not happen again in that frame.

Every carrier has a word at least every 1,000 cycles at the nominal rate. Software that writes ``WINDOW`` or ``GUARD`` with ``ENABLE`` low, and keeps ``ENABLE`` low for 2,048 cycles after the write, therefore sees nothing counted for the change, however short the whole disable is. The windows whose opening points the change moved from ahead of their carriers to behind them are still lost, one at most per carrier, and are not counted, because they were not due when their late opening came.

Resets
------

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - reset
     - state after release
     - first access after release
   * - ``rst_n``
     - Every register at its reset value (the prototype coefficients excepted), all work discarded, all counters 0, every carrier disabled. While asserted and until the synchronized release, every VALID and READY output is low.
     - A register read in the first cycle after the synchronized release is accepted and returns the reset value. An antenna sample offered then is accepted. Nothing is output.
   * - soft reset
     - Registers, tables, ring heads, tails, sequence numbers, overrun counts, stop flags and counters kept, ``STATUS.STALLED`` cleared. Jobs in flight are discarded, so both table banks are idle unless active. The antenna ports are held from the cycle in which the write response is offered. The join goes on until some antenna FIFO is empty, and the samples left in the other FIFOs are kept (`Antenna inputs`_). The stream output finishes a record it has started, and the DMA finishes every record it has started and collects every response. Once the output and the join are both idle, the datapath clears and ``SOFT_RESET`` reads 0. The input sample count restarts at 0, frame models restart from their active settings, and loops restart from ``ACT_NCO``.
     - Register accesses are served throughout. An antenna sample offered in the first cycle after ``SOFT_RESET`` reads 0 is accepted, unless that antenna's FIFO was left full.

Where requests meet
-------------------

- **Commit at the frame boundary.** The commit is decided once per frame, when the slot 0 window of the next frame opens (or, for a slot 0 that is masked, at the time it would open). A ``COMMIT`` written after that point waits for the next frame. The commits of disabled and enabled carriers are decided alike, with one exception. While no carrier words are made (before the input starts, and in a stall), a commit of a disabled carrier is taken without a decision, within a few cycles of the write once the carrier has had no word for 2,049 to 4,096 cycles, and at once after either reset. The window of the last slot of the old frame keeps the old set, and the front-end settings switch at the guard strobe before the boundary, except that a disabled carrier's ``bin`` switches at its guard strobe for slot 3 of the first disabled frame (`Carrier enable and disable`_).
- **Bank switch with jobs in flight.** Windows opened before the switch keep the old bank until their records are done. The old bank stays in use, and a write to it returns SLVERR, until the last of those records is done.
- **Write and read of one field in the same cycle.** The read returns the value before the write.
- **Hardware set and software clear of one status bit in the same cycle.** The bit stays set.
- **Counter increment and clear in the same cycle.** The counter reads 1 after them.
- **Soft reset during a record.** The record being sent on the stream is finished, including ``tlast``. Records not yet started are discarded without output.
- **Soft reset and the settings-changed flag.** Only a commit sets the flag. The soft reset clears every flag still pending, so the first record after a soft reset carries it only if a commit is taken after the soft reset and before that record's window opens. Software sees the restart from ``sequence`` 0.
- **Two releases of burst memory in the same cycle** (the channel estimator for a no-burst job and the loader for another job) are both taken. The channel estimator sends at most one release per cycle, the sync unit's first when both have one.
