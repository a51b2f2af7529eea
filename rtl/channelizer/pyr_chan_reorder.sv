// Bit-reversal and carrier reorder buffer with the per-carrier bin, gain and AGC.
module pyr_chan_reorder
  import pyr_pkg::*;
  import pyr_chan_pkg::*;
#(
    parameter  int unsigned NumAnt = 4,
    localparam int unsigned AntW   = (NumAnt > 1) ? $clog2(NumAnt) : 1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                regs_dp_clear,
    // FFT output
    input  logic                                fft_reorder_valid,
    input  logic              [       PosW-1:0] fft_reorder_pos,
    input  bin_iq_t                             fft_reorder_data,
    // settings and strobes
    input  carrier_settings_t [NumCarriers-1:0] regs_chan_settings,
    input  logic                                sched_chan_strobe_valid,
    input  guard_strobe_t                       sched_chan_strobe,
    // carrier words and the frames scanned
    output logic                                chan_nco_valid,
    output carrier_word_t                       chan_nco_word,
    output logic              [ BankFrameW-1:0] chan_sched_frame_count
);

  localparam int unsigned BufAddrW = BinW + 1;
  localparam int unsigned Stages = 5;
  localparam logic [AntW-1:0] AntLast = AntW'(NumAnt - 1);
  localparam logic [CarrierW-1:0] CarrierLast = CarrierW'(NumCarriers - 1);
  localparam int unsigned CarrierSlots = 1 << CarrierW;

  // Gain code g is 2^(g/12): shift by g div 12 octaves and take mantissa g mod 12.
  function automatic gain_split_t split_gain(input logic [GainW-1:0] gain);
    gain_split_t split;
    logic [GainW-1:0] octave_codes;
    split.shift = '0;
    for (int unsigned octave = 1; octave <= 10; octave++) begin
      if (gain >= GainW'(GainSteps * octave)) begin
        split.shift = split.shift + 1'b1;
      end
    end
    octave_codes = {split.shift, 3'b000} + {1'b0, split.shift, 2'b00};
    split.rem    = GainRemW'(gain - octave_codes);
    return split;
  endfunction

  function automatic logic [PosW-1:0] bit_reverse(input logic [PosW-1:0] pos);
    return {<<{pos}};
  endfunction

  // WRITER
  logic [AntW-1:0] wr_ant_q;
  logic            wr_buf_q;
  logic            wr_frame_done;

  assign wr_frame_done = fft_reorder_valid && (fft_reorder_pos == '1) && (wr_ant_q == AntLast);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ant_q <= '0;
      wr_buf_q <= 1'b0;
    end else if (regs_dp_clear) begin
      wr_ant_q <= '0;
      wr_buf_q <= 1'b0;
    end else if (fft_reorder_valid && (fft_reorder_pos == '1)) begin
      wr_ant_q <= (wr_ant_q == AntLast) ? '0 : wr_ant_q + 1'b1;
      if (wr_ant_q == AntLast) begin
        wr_buf_q <= !wr_buf_q;
      end
    end
  end

  // FRAMES READY
  logic [         1:0] ready_q;
  logic                scan_active_q;
  logic [CarrierW-1:0] scan_carrier_q;
  logic                rd_buf_q;
  logic                scan_start;
  logic                scan_done;

  assign scan_start = !scan_active_q && (ready_q != '0);
  assign scan_done  = scan_active_q && (scan_carrier_q == CarrierLast);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else if (regs_dp_clear) begin
      ready_q <= '0;
    end else if (wr_frame_done && !scan_done) begin
      ready_q <= ready_q + 1'b1;
    end else if (scan_done && !wr_frame_done) begin
      ready_q <= ready_q - 1'b1;
    end
  end

  // SCAN
  // Every frame visits the 35 carriers in order, one a cycle, and reads every one of them.
  // A disabled carrier's words keep its frame model in the scheduler running.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active_q  <= 1'b0;
      scan_carrier_q <= '0;
      rd_buf_q       <= 1'b0;
    end else if (regs_dp_clear) begin
      scan_active_q  <= 1'b0;
      scan_carrier_q <= '0;
      rd_buf_q       <= 1'b0;
    end else if (scan_start) begin
      scan_active_q  <= 1'b1;
      scan_carrier_q <= '0;
    end else if (scan_done) begin
      scan_active_q  <= 1'b0;
      scan_carrier_q <= '0;
      rd_buf_q       <= !rd_buf_q;
    end else if (scan_active_q) begin
      scan_carrier_q <= scan_carrier_q + 1'b1;
    end
  end

  // FRAME COUNT
  // Frames whose last carrier has been read, so the words of frame m leave while the
  // count is m or, for the last carriers of the scan, m + 1.
  logic [BankFrameW-1:0] frame_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_count_q <= '0;
    end else if (regs_dp_clear) begin
      frame_count_q <= '0;
    end else if (scan_done) begin
      frame_count_q <= frame_count_q + 1'b1;
    end
  end

  assign chan_sched_frame_count = frame_count_q;

  // CARRIER STATE
  logic        [NumCarriers-1:0] enable_q;
  logic        [       BinW-1:0] bin_q       [NumCarriers];
  gain_split_t [NumCarriers-1:0] gain_q;
  gain_split_t                   strobe_gain;

  assign strobe_gain = split_gain(sched_chan_strobe.gain);

  // The enable is taken one cycle late so that a bin written together with it is already
  // latched. After a disable the old bin is held from the boundary strobe to the carrier's
  // strobe for slot 3, because the window of the last slot still takes words up to 127 quarter
  // symbols past the boundary (727 after an early frame move).
  localparam logic [SlotW-1:0] ReleaseSlot = SlotW'(3);

  logic [NumCarriers-1:0] follow_q;
  logic [NumCarriers-1:0] hold_q;
  logic                   strobe_release;
  logic [     FrameW-1:0] unused_strobe_frame;

  assign strobe_release = sched_chan_strobe.boundary || (sched_chan_strobe.slot == ReleaseSlot);
  assign unused_strobe_frame = sched_chan_strobe.frame;

  for (genvar carrier = 0; carrier < NumCarriers; carrier++) begin : g_carrier
    logic strobe_hit;
    logic boundary_hit;
    logic hold_start;
    logic release_hit;

    assign strobe_hit = sched_chan_strobe_valid &&
        (sched_chan_strobe.carrier == CarrierW'(carrier));
    assign boundary_hit = strobe_hit && sched_chan_strobe.boundary;
    assign hold_start = boundary_hit && !follow_q[carrier] && !hold_q[carrier] &&
        !regs_chan_settings[carrier].enable;
    assign release_hit = strobe_hit && hold_q[carrier] && strobe_release;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        enable_q[carrier] <= 1'b0;
      end else begin
        enable_q[carrier] <= regs_chan_settings[carrier].enable;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        follow_q[carrier] <= 1'b1;
        hold_q[carrier]   <= 1'b0;
      end else if (regs_dp_clear) begin
        follow_q[carrier] <= !regs_chan_settings[carrier].enable;
        hold_q[carrier]   <= 1'b0;
      end else if (hold_start) begin
        hold_q[carrier] <= 1'b1;
      end else if (boundary_hit || release_hit) begin
        follow_q[carrier] <= !regs_chan_settings[carrier].enable;
        hold_q[carrier]   <= 1'b0;
      end else if (enable_q[carrier]) begin
        follow_q[carrier] <= 1'b0;
        hold_q[carrier]   <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bin_q[carrier] <= '0;
      end else if (regs_dp_clear || (follow_q[carrier] && !enable_q[carrier]) ||
                   (boundary_hit && !hold_start) || release_hit) begin
        bin_q[carrier] <= regs_chan_settings[carrier].bin;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gain_q[carrier] <= '0;
      end else if (regs_dp_clear) begin
        gain_q[carrier] <= '0;
      end else if (strobe_hit) begin
        gain_q[carrier] <= strobe_gain;
      end
    end
  end

  // BUFFER READ
  logic                           rd_en;
  logic        [    BufAddrW-1:0] rd_addr;
  logic        [    BufAddrW-1:0] wr_addr;

  // The views are padded to 64 carriers, so that no carrier index reads past the end.
  logic        [        BinW-1:0] bin_view  [CarrierSlots];
  gain_split_t [CarrierSlots-1:0] gain_view;

  for (genvar carrier = 0; carrier < CarrierSlots; carrier++) begin : g_view
    if (carrier < NumCarriers) begin : g_used
      assign bin_view[carrier]  = bin_q[carrier];
      assign gain_view[carrier] = gain_q[carrier];
    end else begin : g_spare
      assign bin_view[carrier]  = '0;
      assign gain_view[carrier] = '0;
    end
  end

  assign rd_en   = scan_active_q;
  assign rd_addr = {rd_buf_q, bin_view[scan_carrier_q]};
  assign wr_addr = {wr_buf_q, bit_reverse(fft_reorder_pos)};

  // TAGS
  logic        [     Stages:1] valid_q;
  logic        [ CarrierW-1:0] carrier_q  [1:Stages];
  logic        [FrameTagW-1:0] frame_tag_q[1:Stages];
  gain_split_t                 gain_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (regs_dp_clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], rd_en};
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      carrier_q[1]   <= scan_carrier_q;
      frame_tag_q[1] <= frame_count_q[FrameTagW-1:0];
      gain_s1        <= gain_view[scan_carrier_q];
    end
    for (int stage = 2; stage <= Stages; stage++) begin
      if (valid_q[stage-1]) begin
        carrier_q[stage]   <= carrier_q[stage-1];
        frame_tag_q[stage] <= frame_tag_q[stage-1];
      end
    end
  end

  // ANTENNA LANES
  iq_t     [MaxAnt-1:0] lane_sample;
  logic    [MaxAnt-1:0] lane_clip;
  bin_iq_t [NumAnt-1:0] lane_rd_data;

  for (genvar ant = 0; ant < MaxAnt; ant++) begin : g_lane
    if (ant < NumAnt) begin : g_used
      // Bins computed before the prototype is loaded are unknown in simulation and are
      // written all the same. The checker requires known data where a carrier reads it.
      pyr_ram_1r1w #(
          .DEPTH           (2 * NumBins),
          .WIDTH           ($bits(bin_iq_t)),
          .WRITE_DATA_KNOWN(1'b0)
      ) u_ram (
          .clk    (clk),
          .wr_en  (fft_reorder_valid && (wr_ant_q == AntW'(ant))),
          .wr_addr(wr_addr),
          .wr_data(fft_reorder_data),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(lane_rd_data[ant])
      );

      pyr_chan_agc u_agc (
          .clk          (clk),
          .in_valid     (valid_q[1]),
          .in_data      (lane_rd_data[ant]),
          .in_gain      (gain_s1),
          .valid_s1     (valid_q[2]),
          .valid_s2     (valid_q[3]),
          .valid_s3     (valid_q[4]),
          .out_sample_s4(lane_sample[ant]),
          .out_clip_s4  (lane_clip[ant])
      );
    end else begin : g_absent
      assign lane_sample[ant] = '0;
      assign lane_clip[ant]   = 1'b0;
    end
  end

  // OUTPUT
  assign chan_nco_valid          = valid_q[Stages];
  assign chan_nco_word.frame_tag = frame_tag_q[Stages];
  assign chan_nco_word.carrier   = carrier_q[Stages];
  assign chan_nco_word.clipped   = |lane_clip;
  assign chan_nco_word.sample    = lane_sample;

endmodule
