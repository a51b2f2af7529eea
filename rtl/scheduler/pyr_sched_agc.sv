// Slot power and clip measurement, AGC gain per carrier and slot, and the guard strobe outputs.
module pyr_sched_agc
  import pyr_pkg::*;
  import pyr_sched_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       regs_dp_clear,
    input  global_config_t                             regs_sched_cfg,
    // EVENTS OF ONE WORD (S6)
    input  logic                                       frame_win_valid_s6,
    input  logic           [   CarrierW-1:0]           frame_win_carrier_s6,
    input  open_request_t                              frame_win_open_s6,
    input  strobe_set_t                                frame_win_strobe_s6,
    // MEASUREMENT (S7)
    input  logic                                       win_agc_valid_s7,
    input  logic           [NumCarriers-1:0]           win_agc_select_s7,
    input  logic           [ NumBuffers-1:0]           win_agc_measure_s7,
    input  logic           [ NumBuffers-1:0]           win_agc_start_s7,
    input  logic           [      SlotW-1:0]           win_agc_slot_s7,
    input  logic           [   WinAddrW-1:0]           win_agc_count_s7,
    input  logic                                       win_agc_gain_latch_s7,
    input  logic                                       win_agc_gain_buffer_s7,
    input  logic                                       win_agc_nco_latch_s7,
    input  logic                                       win_agc_nco_buffer_s7,
    input  logic           [ WordPowerW-1:0]           data_power_s7,
    input  logic           [NumCarriers-1:0][NcoW-1:0] nco_sched_freq_now,
    input  logic                                       data_clipped_s7,
    // FINALIZATION OF CLOSED WINDOWS
    input  logic                                       disp_agc_final_valid,
    input  region_t                                    disp_agc_final_region,
    output logic                                       agc_disp_final_done,
    // DISPATCH READOUT
    input  region_t                                    disp_agc_read_region,
    output logic           [     PowerW-1:0]           agc_disp_power,
    output logic           [      ClipW-1:0]           agc_disp_clip_count,
    output logic           [      GainW-1:0]           agc_disp_gain,
    output logic           [       NcoW-1:0]           agc_disp_nco_freq,
    // GUARD STROBES
    output logic                                       sched_chan_strobe_valid,
    output guard_strobe_t                              sched_chan_strobe,
    output logic                                       sched_nco_strobe_valid,
    output guard_strobe_t                              sched_nco_strobe,
    output logic                                       sched_resamp_strobe_valid,
    output guard_strobe_t                              sched_resamp_strobe,
    output logic                                       sched_regs_clip
);

  localparam int unsigned DivW = 40;
  localparam int unsigned PowerShift = (NumAnt == 1) ? 8 : 6;  // 2^8 / NumAnt
  localparam int unsigned ErrW = 18;
  localparam int unsigned ProdW = 30;
  localparam int unsigned DeltaW = 6;
  // One gain code is 10*log10(2)/6 dB. The error in 1/64 dB is scaled by 2^16 / 32.11.
  localparam logic [11:0] CodesPerDbQ16 = 12'd2041;
  localparam logic [GainW-1:0] GainMax = '1;

  // GAIN TABLE
  logic [GainW-1:0] gain_table_q[NumCarriers][SlotsPerFrame];
  logic [SlotW-1:0] lookup_slot;
  logic [GainW-1:0] lookup_gain;

  // Strobes of one word name one slot, except on a take word, where the gain follows the first
  // valid strobe in the order channelizer, NCO, resampler.
  always_comb begin
    if (frame_win_strobe_s6.chan.valid) begin
      lookup_slot = frame_win_strobe_s6.chan.slot;
    end else if (frame_win_strobe_s6.nco.valid) begin
      lookup_slot = frame_win_strobe_s6.nco.slot;
    end else if (frame_win_strobe_s6.resamp.valid) begin
      lookup_slot = frame_win_strobe_s6.resamp.slot;
    end else begin
      lookup_slot = frame_win_open_s6.slot;
    end
  end

  // Per-carrier and per-region reads are decoded over the carriers, so every carrier number
  // has a defined value.
  logic [GainW-1:0] table_gain;
  logic [ NcoW-1:0] nco_now_s6;

  always_comb begin
    table_gain = '0;
    nco_now_s6 = '0;
    for (int unsigned c = 0; c < NumCarriers; c++) begin
      if (frame_win_carrier_s6 == CarrierW'(c)) begin
        table_gain = gain_table_q[c][lookup_slot];
        nco_now_s6 = nco_sched_freq_now[c];
      end
    end
  end

  assign lookup_gain = regs_sched_cfg.agc_enable ? table_gain : regs_sched_cfg.agc_fixed_gain;

  // S7 STROBES
  logic [GainW-1:0] gain_s7;
  logic [ NcoW-1:0] nco_s7;

  function automatic guard_strobe_t strobe_out(input logic [FrameW-1:0] frame,
                                               input logic [SlotW-1:0] slot);
    guard_strobe_t result;
    result.carrier  = frame_win_carrier_s6;
    result.frame    = frame;
    result.slot     = slot;
    result.gain     = lookup_gain;
    result.boundary = (slot == '0);
    return result;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_chan_strobe_valid   <= 1'b0;
      sched_nco_strobe_valid    <= 1'b0;
      sched_resamp_strobe_valid <= 1'b0;
      sched_chan_strobe         <= '0;
      sched_nco_strobe          <= '0;
      sched_resamp_strobe       <= '0;
    end else if (regs_dp_clear) begin
      sched_chan_strobe_valid   <= 1'b0;
      sched_nco_strobe_valid    <= 1'b0;
      sched_resamp_strobe_valid <= 1'b0;
    end else begin
      sched_chan_strobe_valid   <= frame_win_valid_s6 && frame_win_strobe_s6.chan.valid;
      sched_nco_strobe_valid    <= frame_win_valid_s6 && frame_win_strobe_s6.nco.valid;
      sched_resamp_strobe_valid <= frame_win_valid_s6 && frame_win_strobe_s6.resamp.valid;
      if (frame_win_valid_s6 && frame_win_strobe_s6.chan.valid) begin
        sched_chan_strobe <=
            strobe_out(frame_win_strobe_s6.chan.frame, frame_win_strobe_s6.chan.slot);
      end
      if (frame_win_valid_s6 && frame_win_strobe_s6.nco.valid) begin
        sched_nco_strobe <= strobe_out(frame_win_strobe_s6.nco.frame, frame_win_strobe_s6.nco.slot);
      end
      if (frame_win_valid_s6 && frame_win_strobe_s6.resamp.valid) begin
        sched_resamp_strobe <=
            strobe_out(frame_win_strobe_s6.resamp.frame, frame_win_strobe_s6.resamp.slot);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (frame_win_valid_s6) begin
      gain_s7 <= lookup_gain;
      nco_s7  <= nco_now_s6;
    end
  end

  // REGION MEASUREMENT
  logic [      AccW-1:0]            acc_q    [NumBuffers][NumCarriers];
  logic [     ClipW-1:0]            clip_q   [NumBuffers][NumCarriers];
  logic [     GainW-1:0]            gain_q   [NumBuffers][NumCarriers];
  logic [  WinAddrW-1:0]            count_q  [NumBuffers][NumCarriers];
  logic [     SlotW-1:0]            slot_q   [NumBuffers][NumCarriers];

  // The window stage decodes the carrier a stage ahead into a one-hot select, so the sum reads
  // its accumulator through an AND-OR and each accumulator sees only its own enable.
  logic [NumBuffers-1:0][ AccW-1:0] acc_sum;
  logic [NumBuffers-1:0][ClipW-1:0] clip_sum;

  always_comb begin
    for (int unsigned b = 0; b < NumBuffers; b++) begin
      logic [ AccW-1:0] acc_now;
      logic [ClipW-1:0] clip_now;
      acc_now  = '0;
      clip_now = '0;
      for (int unsigned c = 0; c < NumCarriers; c++) begin
        acc_now |= win_agc_select_s7[c] ? acc_q[b][c] : '0;
        clip_now |= win_agc_select_s7[c] ? clip_q[b][c] : '0;
      end
      acc_sum[b]  = acc_now + AccW'(data_power_s7);
      clip_sum[b] = clip_now + ClipW'(data_clipped_s7);
    end
  end

  // Finalizer write-back of the mean power
  logic                 final_write;
  region_t              final_region_q;
  logic    [PowerW-1:0] final_power_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < NumBuffers; b++) begin
        for (int unsigned c = 0; c < NumCarriers; c++) begin
          acc_q[b][c]   <= '0;
          clip_q[b][c]  <= '0;
          gain_q[b][c]  <= '0;
          count_q[b][c] <= '0;
          slot_q[b][c]  <= '0;
        end
      end
    end else if (regs_dp_clear) begin
      for (int unsigned b = 0; b < NumBuffers; b++) begin
        for (int unsigned c = 0; c < NumCarriers; c++) begin
          acc_q[b][c]   <= '0;
          clip_q[b][c]  <= '0;
          gain_q[b][c]  <= '0;
          count_q[b][c] <= '0;
          slot_q[b][c]  <= '0;
        end
      end
    end else begin
      // The finalizer writes only a busy region, the stream only an open one.
      if (final_write) begin
        acc_q[final_region_q.buffer][final_region_q.carrier] <= AccW'(final_power_q);
      end
      if (win_agc_valid_s7) begin
        for (int unsigned b = 0; b < NumBuffers; b++) begin
          for (int unsigned c = 0; c < NumCarriers; c++) begin
            if (win_agc_select_s7[c]) begin
              if (win_agc_start_s7[b]) begin
                acc_q[b][c]   <= win_agc_measure_s7[b] ? AccW'(data_power_s7) : '0;
                clip_q[b][c]  <= ClipW'(win_agc_measure_s7[b] && data_clipped_s7);
                count_q[b][c] <= win_agc_count_s7;
                slot_q[b][c]  <= win_agc_slot_s7;
              end else if (win_agc_measure_s7[b]) begin
                acc_q[b][c]  <= acc_sum[b];
                clip_q[b][c] <= clip_sum[b];
              end
              if (win_agc_start_s7[b]
                  || (win_agc_gain_latch_s7 && (win_agc_gain_buffer_s7 == 1'(b)))) begin
                gain_q[b][c] <= gain_s7;
              end
            end
          end
        end
      end
    end
  end

  // NCO WORD IN FORCE
  logic [NcoW-1:0] nco_q[NumBuffers][NumCarriers];

  always_ff @(posedge clk) begin
    if (win_agc_valid_s7) begin
      for (int unsigned b = 0; b < NumBuffers; b++) begin
        for (int unsigned c = 0; c < NumCarriers; c++) begin
          if (win_agc_select_s7[c] && (win_agc_start_s7[b] || (win_agc_nco_latch_s7
                                                               && (win_agc_nco_buffer_s7 == 1'(b)))))
          begin
            nco_q[b][c] <= nco_s7;
          end
        end
      end
    end
  end

  // DISPATCH READOUT
  always_comb begin
    agc_disp_power      = '0;
    agc_disp_clip_count = '0;
    agc_disp_gain       = '0;
    agc_disp_nco_freq   = '0;
    for (int unsigned b = 0; b < NumBuffers; b++) begin
      for (int unsigned c = 0; c < NumCarriers; c++) begin
        if ((disp_agc_read_region.buffer == 1'(b))
            && (disp_agc_read_region.carrier == CarrierW'(c))) begin
          agc_disp_power      = PowerW'(acc_q[b][c]);
          agc_disp_clip_count = clip_q[b][c];
          agc_disp_gain       = gain_q[b][c];
          agc_disp_nco_freq   = nco_q[b][c];
        end
      end
    end
  end

  // FINALIZER
  // Closed windows are finalized one at a time in close order: mean power by a sequential
  // divider, its level in dB, and the gain for the same slot of the next frame.
  typedef enum logic [2:0] {
    FINAL_IDLE,
    FINAL_DIVIDE,
    FINAL_LOG,
    FINAL_ERROR,
    FINAL_SCALE,
    FINAL_STEP,
    FINAL_GAIN,
    FINAL_WRITE
  } final_state_e;

  final_state_e              final_state_q;
  logic         [ ClipW-1:0] final_clip_q;
  logic         [ GainW-1:0] final_gain_q;
  logic         [ SlotW-1:0] final_slot_q;
  logic                      div_in_valid;
  logic                      div_in_ready;
  logic                      div_out_valid;
  logic         [  DivW-1:0] div_quot;
  logic         [  DivW-1:0] div_rem;
  logic                      div_zero;
  logic                      log_in_valid;
  logic                      log_out_valid;
  logic                      log_zero;
  logic signed  [   DbW-1:0] log_db;
  logic signed  [  ErrW-1:0] error_q;
  logic signed  [ ProdW-1:0] product_q;
  logic signed  [DeltaW-1:0] delta_q;
  logic         [ GainW-1:0] new_gain_q;

  assign div_in_valid = (final_state_q == FINAL_IDLE) && disp_agc_final_valid && !regs_dp_clear;
  assign final_write  = (final_state_q == FINAL_WRITE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_state_q <= FINAL_IDLE;
    end else if (regs_dp_clear) begin
      final_state_q <= FINAL_IDLE;
    end else begin
      unique case (final_state_q)
        FINAL_IDLE:   if (div_in_valid && div_in_ready) final_state_q <= FINAL_DIVIDE;
        FINAL_DIVIDE: if (div_out_valid) final_state_q <= FINAL_LOG;
        FINAL_LOG:    if (log_out_valid) final_state_q <= FINAL_ERROR;
        FINAL_ERROR:  final_state_q <= FINAL_SCALE;
        FINAL_SCALE:  final_state_q <= FINAL_STEP;
        FINAL_STEP:   final_state_q <= FINAL_GAIN;
        FINAL_GAIN:   final_state_q <= FINAL_WRITE;
        FINAL_WRITE:  final_state_q <= FINAL_IDLE;
        default:      final_state_q <= FINAL_IDLE;
      endcase
    end
  end

  logic [    AccW-1:0] pick_acc;
  logic [   ClipW-1:0] pick_clip;
  logic [   GainW-1:0] pick_gain;
  logic [   SlotW-1:0] pick_slot;
  logic [WinAddrW-1:0] pick_count;

  always_comb begin
    pick_acc   = '0;
    pick_clip  = '0;
    pick_gain  = '0;
    pick_slot  = '0;
    pick_count = '0;
    for (int unsigned b = 0; b < NumBuffers; b++) begin
      for (int unsigned c = 0; c < NumCarriers; c++) begin
        if ((disp_agc_final_region.buffer == 1'(b))
            && (disp_agc_final_region.carrier == CarrierW'(c))) begin
          pick_acc   = acc_q[b][c];
          pick_clip  = clip_q[b][c];
          pick_gain  = gain_q[b][c];
          pick_slot  = slot_q[b][c];
          pick_count = count_q[b][c];
        end
      end
    end
  end

  // The region of the job being finalized is busy, so its measurement no longer changes.
  always_ff @(posedge clk) begin
    if (div_in_valid && div_in_ready) begin
      final_region_q <= disp_agc_final_region;
      final_clip_q   <= pick_clip;
      final_gain_q   <= pick_gain;
      final_slot_q   <= pick_slot;
    end
  end

  pyr_div_seq #(
      .WIDTH(DivW)
  ) u_div (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (div_in_valid),
      .in_ready    (div_in_ready),
      .in_num      (DivW'(pick_acc) << PowerShift),
      .in_den      (DivW'(pick_count)),
      .out_valid   (div_out_valid),
      .out_quot    (div_quot),
      .out_rem     (div_rem),
      .out_div_zero(div_zero)
  );

  // An empty measurement span gives zero power.
  always_ff @(posedge clk) begin
    if ((final_state_q == FINAL_DIVIDE) && div_out_valid) begin
      final_power_q <= (div_zero || (div_quot[DivW-1:PowerW] != '0)) ? '0 : div_quot[PowerW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_in_valid <= 1'b0;
    end else begin
      log_in_valid <= (final_state_q == FINAL_DIVIDE) && div_out_valid && !regs_dp_clear;
    end
  end

  // Power carries 8 fraction bits and full scale is 2^22, so 30 fraction bits give dBFS.
  pyr_log2db #(
      .IN_W    (PowerW),
      .IN_FRAC (30),
      .OUT_W   (DbW),
      .OUT_FRAC(6)
  ) u_log2db (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (log_in_valid),
      .in_x     (final_power_q),
      .out_valid(log_out_valid),
      .out_zero (log_zero),
      .out_db   (log_db)
  );

  // AGC STEP
  logic signed [  ErrW-1:0] target_db;
  logic signed [ ProdW-1:0] delta_round;
  logic signed [ ProdW-1:0] delta_raw;
  logic signed [DeltaW-1:0] step_max;
  logic signed [ GainW+1:0] gain_sum;

  assign target_db   = -$signed({5'b0, regs_sched_cfg.agc_target, 5'b0});
  assign step_max    = $signed({2'b00, regs_sched_cfg.agc_step});
  assign delta_round = product_q + $signed(ProdW'(1 << 15));
  assign delta_raw   = delta_round >>> 16;
  assign gain_sum    = $signed({2'b00, final_gain_q}) + $signed((GainW + 2)'(delta_q));

  always_ff @(posedge clk) begin
    if ((final_state_q == FINAL_LOG) && log_out_valid) begin
      error_q <= target_db - (log_zero ? -$signed(ErrW'(1 << (DbW - 1))) : ErrW'(log_db));
    end
    if (final_state_q == FINAL_ERROR) begin
      product_q <= error_q * $signed({1'b0, CodesPerDbQ16});
    end
    if (final_state_q == FINAL_SCALE) begin
      if (final_clip_q != '0) begin
        delta_q <= -step_max;
      end else if (delta_raw > ProdW'(step_max)) begin
        delta_q <= step_max;
      end else if (delta_raw < -ProdW'(step_max)) begin
        delta_q <= -step_max;
      end else begin
        delta_q <= DeltaW'(delta_raw);
      end
    end
    if (final_state_q == FINAL_STEP) begin
      if (gain_sum < 0) begin
        new_gain_q <= '0;
      end else if (gain_sum > $signed((GainW + 2)'(GainMax))) begin
        new_gain_q <= GainMax;
      end else begin
        new_gain_q <= $unsigned(GainW'(gain_sum));
      end
    end
  end

  // GAIN TABLE AND CLIP EVENT
  logic [CarrierW-1:0] final_carrier;
  assign final_carrier = final_region_q.carrier;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < NumCarriers; c++) begin
        for (int unsigned s = 0; s < SlotsPerFrame; s++) begin
          gain_table_q[c][s] <= '0;
        end
      end
    end else if (regs_dp_clear) begin
      for (int unsigned c = 0; c < NumCarriers; c++) begin
        for (int unsigned s = 0; s < SlotsPerFrame; s++) begin
          gain_table_q[c][s] <= '0;
        end
      end
    end else if (final_write) begin
      gain_table_q[final_carrier][final_slot_q] <= new_gain_q;
    end
  end

  // The queue moves on in the write cycle, so the idle state sees the next window.
  assign agc_disp_final_done = final_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_regs_clip <= 1'b0;
    end else if (regs_dp_clear) begin
      sched_regs_clip <= 1'b0;
    end else begin
      sched_regs_clip <= final_write && (final_clip_q != '0);
    end
  end

  // Fields of the register and request structs that the measurement does not use
  logic unused_inputs;
  assign unused_inputs = ^{div_rem, regs_sched_cfg, frame_win_open_s6};

endmodule
