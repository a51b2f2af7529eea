// Pass choice on excess energy, LS candidate starts, peak fit, no-burst and ambiguity decisions.
module pyr_sync_decide
  import pyr_pkg::*;
  import pyr_sync_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input logic clk,
    input logic rst_n,
    input logic regs_dp_clear,
    // JOB
    input logic sync_decide_start,
    input logic [SpanW-1:0] sync_decide_span,  // 2L lags
    input logic [WinAddrW-1:0] sync_decide_mid_nominal,  // nominal + 2 * training start
    input logic sync_decide_half_sample,
    input logic [RegionEnergyW-1:0] sync_decide_region_energy,
    input logic [RatioW-1:0] sync_decide_noburst_ratio,
    input logic [RatioW-1:0] sync_decide_ambiguity_ratio,
    input logic [NumTsc-1:0][RefLen-1:0] sync_decide_midambles,  // job's table bank
    // LAG ENERGIES
    input logic corr_decide_valid,
    input logic [PassW-1:0] corr_decide_pass,
    input logic [LagW-1:0] corr_decide_lag,
    input logic [LagEnergyW-1:0] corr_decide_energy,
    // RESULT
    output logic decide_sync_valid,
    input logic decide_sync_ready,
    output sync_result_t decide_sync_result,
    output starts_t decide_sync_starts
);

  localparam logic [LagW-1:0] LagLast = LagW'(NumLags - 1);
  localparam logic [PassW-1:0] PassLast = PassW'(NumPasses - 1);
  // Floor gain of a build and the shift of its no-burst pre-screen, which passes every burst of
  // the detection target to the channel estimator for the final decision.
  localparam int unsigned FloorGain = (NumAnt == 1) ? 69 : 35;
  localparam int unsigned FloorGainW = 7;
  localparam int unsigned FloorProdW = RegionEnergyW + FloorGainW;
  localparam int unsigned NoBurstShift = (NumAnt == 1) ? 8 : 9;
  localparam int unsigned NoBurstW = WinEnergyW + 9;  // 47, holds either shift
  localparam int unsigned AmbigW = FarEnergyW + RatioW;  // 48
  localparam int unsigned FarFloorW = LagEnergyW + 1;

  localparam logic signed [FracW-1:0] FracZero = '0;
  localparam logic signed [TimeW-1:0] TimeZero = '0;
  localparam logic signed [TimeW-1:0] HalfTime = 16'sd128;
  localparam logic signed [TimeW-1:0] NominalTime = 16'sd4608;  // lag 18 in 1/256 sample

  typedef logic [LagEnergyW-1:0] lag_energy_t;
  typedef logic [WinEnergyW-1:0] win_energy_t;
  typedef logic signed [LogW-1:0] log_t;

  typedef enum logic [3:0] {
    DC_IDLE,
    DC_PASSES,
    DC_SCAN,
    DC_LOG,
    DC_FIT,
    DC_FIT_SUM,
    DC_DIV,
    DC_WAIT_DIV,
    DC_RESULT
  } decide_state_e;

  decide_state_e state_q;

  function automatic lag_energy_t excess(input lag_energy_t energy, input lag_energy_t floor);
    logic [LagEnergyW:0] diff;
    diff = {1'b0, energy} - {1'b0, floor};
    return diff[LagEnergyW] ? '0 : diff[LagEnergyW-1:0];
  endfunction

  function automatic lag_energy_t far_excess(input lag_energy_t energy,
                                             input logic [FarFloorW-1:0] floor);
    logic [FarFloorW:0] diff;
    diff = {2'b0, energy} - {1'b0, floor};
    return diff[FarFloorW] ? '0 : diff[LagEnergyW-1:0];
  endfunction

  // JOB PARAMETERS
  logic        [        SpanW-1:0] span_q;
  logic        [     WinAddrW-1:0] mid_nominal_q;
  logic                            half_sample_q;
  logic        [RegionEnergyW-1:0] region_energy_q;
  logic        [       RatioW-1:0] noburst_ratio_q;
  logic        [       RatioW-1:0] ambiguity_ratio_q;
  logic                            floor_load_q;
  lag_energy_t                     floor_q;
  logic        [   FloorProdW-1:0] floor_product;

  always_ff @(posedge clk) begin
    if (sync_decide_start) begin
      span_q            <= sync_decide_span;
      mid_nominal_q     <= sync_decide_mid_nominal;
      half_sample_q     <= sync_decide_half_sample;
      region_energy_q   <= sync_decide_region_energy;
      noburst_ratio_q   <= sync_decide_noburst_ratio;
      ambiguity_ratio_q <= sync_decide_ambiguity_ratio;
    end
  end

  // The floor is formed the cycle after the start. The first lag energy of a job comes more
  // than 50 cycles later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_load_q <= 1'b0;
    end else if (regs_dp_clear) begin
      floor_load_q <= 1'b0;
    end else begin
      floor_load_q <= sync_decide_start;
    end
  end

  assign floor_product = FloorProdW'(region_energy_q) * FloorProdW'(FloorGain);

  always_ff @(posedge clk) begin
    if (floor_load_q) begin
      floor_q <= LagEnergyW'(floor_product >> FloorShift);
    end
  end

  // INPUT STAGE
  logic                    in_valid_q;
  logic        [PassW-1:0] in_pass_q;
  logic        [ LagW-1:0] in_lag_q;
  lag_energy_t             in_energy_q;
  lag_energy_t             in_excess_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else if (regs_dp_clear) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= corr_decide_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (corr_decide_valid) begin
      in_pass_q   <= corr_decide_pass;
      in_lag_q    <= corr_decide_lag;
      in_energy_q <= corr_decide_energy;
      in_excess_q <= excess(corr_decide_energy, floor_q);
    end
  end

  // The energy that leaves a window is registered one lag ahead, as entry 47 - span before the
  // shift and zero while the next lag is below the span, to keep the span select and compare
  // out of the window sum's cycle. Lags come in order, and the first lag of a pass loads
  // the sum without it. A job's span is in force for as many shifts as the lag has reached.
  function automatic lag_energy_t span_ahead(input lag_energy_t history[NumLags],
                                             input logic [SpanW-1:0] span);
    lag_energy_t value;
    value = '0;
    for (int unsigned m = 2; m <= MaxSpan; m += 2) begin
      if (span == SpanW'(m)) begin
        value = history[NumLags+1-m];
      end
    end
    return value;
  endfunction

  // STREAMING WINDOW SUMS
  // Excess energy chooses the pass. The largest lag energy of each pass, first of equals, is
  // kept beside its window sums.
  lag_energy_t             current_q           [NumLags];
  lag_energy_t             leaving;
  win_energy_t             excess_sum_q;
  logic                    stream_full;
  lag_energy_t             stream_old_excess_q;
  logic                    stream_win_valid_q;
  logic                    stream_first_q;
  logic                    stream_last_q;
  logic        [PassW-1:0] stream_pass_q;
  lag_energy_t             stream_top_q;
  logic        [ LagW-1:0] stream_top_lag_q;

  assign stream_full = (in_lag_q + 1'b1 >= LagW'(span_q));
  assign leaving     = span_ahead(current_q, span_q);

  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      for (int unsigned k = 0; k + 1 < NumLags; k++) begin
        current_q[k] <= current_q[k+1];
      end
      current_q[NumLags-1] <= in_energy_q;
      stream_old_excess_q  <= stream_full ? excess(leaving, floor_q) : '0;
      if (in_lag_q == '0) begin
        excess_sum_q <= WinEnergyW'(in_excess_q);
      end else begin
        excess_sum_q <= excess_sum_q + WinEnergyW'(in_excess_q) - WinEnergyW'(stream_old_excess_q);
      end
      if ((in_lag_q == '0) || (in_energy_q > stream_top_q)) begin
        stream_top_q     <= in_energy_q;
        stream_top_lag_q <= in_lag_q;
      end
      stream_first_q <= (in_lag_q == LagW'(span_q) - 1'b1);
      stream_last_q  <= (in_lag_q == LagLast);
      stream_pass_q  <= in_pass_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_win_valid_q <= 1'b0;
    end else if (regs_dp_clear) begin
      stream_win_valid_q <= 1'b0;
    end else begin
      stream_win_valid_q <= in_valid_q && stream_full;
    end
  end

  // PASS BEST
  win_energy_t             pass_excess_q;
  logic                    pass_end_q;
  logic        [PassW-1:0] pass_end_pass_q;

  always_ff @(posedge clk) begin
    if (stream_win_valid_q && (stream_first_q || (excess_sum_q > pass_excess_q))) begin
      pass_excess_q <= excess_sum_q;
    end
    if (stream_win_valid_q) begin
      pass_end_pass_q <= stream_pass_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_end_q <= 1'b0;
    end else if (regs_dp_clear) begin
      pass_end_q <= 1'b0;
    end else begin
      pass_end_q <= stream_win_valid_q && stream_last_q;
    end
  end

  // JOB BEST
  // Strictly greater wins, so ties keep the earlier rotation and TSC. The first pass of a job
  // is always taken. The largest lag energy of the kept pass is E*, and its first lag is l*.
  lag_energy_t              best_q        [NumLags];
  logic        [RefLen-1:0] best_word_q;
  win_energy_t              best_excess_q;
  logic        [ PassW-1:0] best_pass_q;
  logic                     have_best_q;
  logic                     take_pass;
  logic                     scan_step;
  lag_energy_t              peak_q;
  logic        [  LagW-1:0] peak_lag_q;

  assign take_pass = pass_end_q && (!have_best_q || (pass_excess_q > best_excess_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_best_q <= 1'b0;
    end else if (regs_dp_clear || sync_decide_start) begin
      have_best_q <= 1'b0;
    end else if (pass_end_q) begin
      have_best_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take_pass) begin
      best_q        <= current_q;
      best_word_q   <= sync_decide_midambles[pass_end_pass_q[TscW-1:0]];
      best_excess_q <= pass_excess_q;
      best_pass_q   <= pass_end_pass_q;
      peak_q        <= stream_top_q;
      peak_lag_q    <= stream_top_lag_q;
    end else if (scan_step) begin
      // The scan turns the array once round, one lag per cycle, and leaves it in place.
      for (int unsigned k = 0; k + 1 < NumLags; k++) begin
        best_q[k] <= best_q[k+1];
      end
      best_q[NumLags-1] <= best_q[0];
    end
  end

  // SCAN OF THE BEST PASS
  // One scan finds the peak's neighbours and feeds the far floor pipeline.
  logic                   scanning;
  logic                   scan_done;
  logic        [LagW-1:0] scan_lag_q;
  lag_energy_t            scan_energy;
  logic        [LagW-1:0] scan_distance;
  lag_energy_t            peak_left_q;
  lag_energy_t            peak_right_q;

  assign scanning = (state_q == DC_SCAN);
  assign scan_step = scanning && (scan_lag_q <= LagLast);
  assign scan_done = scanning && (scan_lag_q > LagLast);
  assign scan_energy = best_q[0];
  assign scan_distance = (scan_lag_q >= peak_lag_q) ? scan_lag_q - peak_lag_q
      : peak_lag_q - scan_lag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_lag_q <= '0;
    end else if (regs_dp_clear || !scanning) begin
      scan_lag_q <= '0;
    end else if (scan_step) begin
      scan_lag_q <= scan_lag_q + 1'b1;
    end
  end

  // Neighbours of the peak. They start at zero so that a peak at either end of the lags never
  // reads an old value.
  always_ff @(posedge clk) begin
    if (state_q == DC_PASSES) begin
      peak_left_q  <= '0;
      peak_right_q <= '0;
    end else if (scan_step) begin
      if (scan_lag_q + 1'b1 == peak_lag_q) begin
        peak_left_q <= scan_energy;
      end
      if (scan_lag_q == peak_lag_q + 1'b1) begin
        peak_right_q <= scan_energy;
      end
    end
  end

  // CANDIDATE STARTS
  // Every start whose window holds l*, from s_lo to s_hi. l* and D are final once the scan
  // begins, so the bounds are registered during it and the count is formed at the result.
  logic [  LagW:0] peak_end;
  logic [LagW-1:0] start_limit;
  logic [LagW-1:0] start_first;
  logic [LagW-1:0] start_last;
  logic [LagW-1:0] start_first_q;
  logic [LagW-1:0] start_last_q;

  assign peak_end = {1'b0, peak_lag_q} + 1'b1;
  assign start_limit = LagW'(NumLags) - LagW'(span_q);
  assign start_first = (peak_end >= (LagW + 1)'(span_q)) ? LagW'(peak_end - (LagW + 1)'(span_q))
      : '0;
  assign start_last = (peak_lag_q < start_limit) ? peak_lag_q : start_limit;

  always_ff @(posedge clk) begin
    if (scan_step) begin
      start_first_q <= start_first;
      start_last_q  <= start_last;
    end
  end

  // FAR EXCESS
  // Far lags start 7 symbols from the peak whatever L, so that a channel of the
  // longest delay spread never counts against its own burst. The floor of a far lag follows
  // the sidelobe of the chosen midamble at its distance from the peak, because a single path
  // puts its own sidelobes on every antenna alike. The floor is formed in a pipeline beside
  // the scan, which carries each lag energy along to meet it. The pipeline drains while the
  // fit runs, long before the result needs the sum.
  localparam logic [LagW-1:0] FarLags = LagW'(MaxSpan);
  localparam int unsigned FarDepth = 6;  // stages up to the far floor
  localparam int unsigned ShiftW = LagW - 1;  // symbol shift of a lag distance
  localparam int unsigned SideW = LagW + 1;  // signed sidelobe
  localparam int unsigned RootW = LagW;  // u = 2 rho + Z, at most 43
  localparam int unsigned FactorW = 13;  // V = 3 (u^2 + 128), at most 5,931
  localparam int unsigned FactorLowW = 7;
  localparam int unsigned FactorHighW = FactorW - FactorLowW;
  localparam int unsigned FarShift = 13;
  localparam int unsigned FarSumW = LagEnergyW + FactorW + 2;
  localparam logic [FactorW-1:0] FactorBase = FactorW'(128);

  typedef struct packed {
    logic [LagW-1:0] distance;
    lag_energy_t     energy;
  } far_tag_t;

  // Unequal symbol pairs of w at a shift, within the overlap
  function automatic logic [RefLen-1:0] sidelobe_differ(input logic [RefLen-1:0] word,
                                                        input logic [ShiftW-1:0] shift);
    logic [RefLen-1:0] overlap_mask;
    overlap_mask = {RefLen{1'b1}} >> shift;
    return (word ^ (word >> shift)) & overlap_mask;
  endfunction

  function automatic logic [PopW-1:0] popcount(input logic [RefLen-1:0] bits);
    logic [PopW-1:0] count;
    count = '0;
    for (int unsigned j = 0; j < RefLen; j++) begin
      count = count + PopW'(bits[j]);
    end
    return count;
  endfunction

  // |R(k)| = |(26 - k) - 2 popcount|
  function automatic logic [SideW-1:0] sidelobe_level(input logic [ShiftW-1:0] shift,
                                                      input logic [PopW-1:0] count);
    logic signed [SideW:0] side;
    side = $signed((SideW + 1)'(RefLen) - (SideW + 1)'(shift)) -
        $signed((SideW + 1)'({count, 1'b0}));
    return side[SideW] ? SideW'(-side) : SideW'(side);
  endfunction

  logic        [                ShiftW-1:0] scan_shift_low;
  logic        [                ShiftW-1:0] scan_shift_high;
  logic        [              FarDepth-1:0] far_valid_q;
  far_tag_t                                 far_tag_q          [FarDepth];
  logic        [                RefLen-1:0] far_differ_low_q;
  logic        [                RefLen-1:0] far_differ_high_q;
  logic        [                  PopW-1:0] far_count_low_q;
  logic        [                  PopW-1:0] far_count_high_q;
  logic        [                ShiftW-1:0] count_shift_low;
  logic        [                ShiftW-1:0] count_shift_high;
  logic        [                 SideW-1:0] count_level_low;
  logic        [                 SideW-1:0] count_level_high;
  logic        [                 SideW-1:0] count_level;
  logic        [                       2:0] count_margin;
  logic        [                 RootW-1:0] far_root_q;
  logic        [               2*RootW-1:0] root_square;
  logic        [               FactorW-1:0] root_base;
  logic        [               FactorW-1:0] far_factor_q;
  logic        [ LagEnergyW+FactorLowW-1:0] far_product_low_q;
  logic        [LagEnergyW+FactorHighW-1:0] far_product_high_q;
  logic        [               FarSumW-1:0] product_sum;
  logic        [             FarFloorW-1:0] far_floor_q;
  logic                                     far_floor_valid;
  logic        [                  LagW-1:0] far_floor_distance;
  logic                                     far_term_valid_q;
  lag_energy_t                              far_term_q;
  logic        [            FarEnergyW-1:0] far_sum_q;
  logic                                     far_busy;

  assign scan_shift_low = scan_distance[LagW-1:1];
  assign scan_shift_high = scan_distance[LagW-1:1] + ShiftW'(scan_distance[0]);
  assign far_busy = (|far_valid_q) || far_term_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_valid_q      <= '0;
      far_term_valid_q <= 1'b0;
    end else if (regs_dp_clear) begin
      far_valid_q      <= '0;
      far_term_valid_q <= 1'b0;
    end else begin
      far_valid_q      <= {far_valid_q[FarDepth-2:0], scan_step};
      far_term_valid_q <= far_floor_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_step) begin
      far_tag_q[0].distance <= scan_distance;
      far_tag_q[0].energy   <= scan_energy;
    end
    for (int unsigned k = 1; k < FarDepth; k++) begin
      if (far_valid_q[k-1]) begin
        far_tag_q[k] <= far_tag_q[k-1];
      end
    end
  end

  // Stage 1: unequal symbol pairs at both shifts
  always_ff @(posedge clk) begin
    if (scan_step) begin
      far_differ_low_q  <= sidelobe_differ(best_word_q, scan_shift_low);
      far_differ_high_q <= sidelobe_differ(best_word_q, scan_shift_high);
    end
  end

  // Stage 2: popcounts
  always_ff @(posedge clk) begin
    if (far_valid_q[0]) begin
      far_count_low_q  <= popcount(far_differ_low_q);
      far_count_high_q <= popcount(far_differ_high_q);
    end
  end

  // Stage 3: u = 2 rho + Z, zero on the near lags
  assign count_shift_low = far_tag_q[1].distance[LagW-1:1];
  assign count_shift_high = far_tag_q[1].distance[LagW-1:1] + ShiftW'(far_tag_q[1].distance[0]);
  assign count_level_low = sidelobe_level(count_shift_low, far_count_low_q);
  assign count_level_high = sidelobe_level(count_shift_high, far_count_high_q);
  assign count_level = (count_level_low > count_level_high) ? count_level_low : count_level_high;
  assign count_margin = (far_tag_q[1].distance >= LagW'(41)) ? 3'd5
      : (far_tag_q[1].distance >= LagW'(25)) ? 3'd4 : 3'd3;

  always_ff @(posedge clk) begin
    if (far_valid_q[1]) begin
      far_root_q <= (far_tag_q[1].distance >= FarLags) ? RootW'({count_level, 1'b0}) +
          RootW'(count_margin) : '0;
    end
  end

  // Stage 4: V = 3 (u^2 + 128)
  assign root_square = (2 * RootW)'(far_root_q) * (2 * RootW)'(far_root_q);
  assign root_base   = FactorW'(root_square) + FactorBase;

  always_ff @(posedge clk) begin
    if (far_valid_q[2]) begin
      far_factor_q <= root_base + (root_base << 1);
    end
  end

  // Stages 5 and 6: E* V in two halves of V, then T + (E* V >> 13) in one three-input sum
  assign product_sum = FarSumW'(far_product_low_q) + (FarSumW'(far_product_high_q) << FactorLowW)
      + (FarSumW'(floor_q) << FarShift);

  always_ff @(posedge clk) begin
    if (far_valid_q[3]) begin
      far_product_low_q  <= (LagEnergyW + FactorLowW)'(peak_q)
          * (LagEnergyW + FactorLowW)'(far_factor_q[FactorLowW-1:0]);
      far_product_high_q <= (LagEnergyW + FactorHighW)'(peak_q)
          * (LagEnergyW + FactorHighW)'(far_factor_q[FactorW-1:FactorLowW]);
    end
    if (far_valid_q[4]) begin
      far_floor_q <= FarFloorW'(product_sum >> FarShift);
    end
  end

  // Stages 7 and 8: excess over the floor and its sum
  assign far_floor_valid = far_valid_q[FarDepth-1];
  assign far_floor_distance = far_tag_q[FarDepth-1].distance;

  always_ff @(posedge clk) begin
    if (far_floor_valid) begin
      far_term_q <= (far_floor_distance >= FarLags) ?
          far_excess(far_tag_q[FarDepth-1].energy, far_floor_q) : '0;
    end
    if (state_q == DC_PASSES) begin
      far_sum_q <= '0;
    end else if (far_term_valid_q) begin
      far_sum_q <= far_sum_q + FarEnergyW'(far_term_q);
    end
  end

  // LOG ENERGIES
  // Left neighbour, peak and right neighbour go through the log unit on three cycles. Zero is
  // taken as one, so every level is at least 0 dB.
  logic        [1:0] log_issue_q;
  logic        [1:0] log_taken_q;
  logic              log_in_valid;
  lag_energy_t       log_in;
  lag_energy_t       log_x;
  logic              log_out_valid;
  logic              log_out_zero;
  log_t              log_out;
  log_t              level_q       [3];
  logic              log_done;

  assign log_in_valid = (state_q == DC_LOG) && (log_issue_q != 2'd3);
  assign log_in = (log_issue_q == 2'd0) ? peak_left_q : (log_issue_q == 2'd1) ? peak_q : peak_right_q;
  assign log_x = (log_in == '0) ? LagEnergyW'(1) : log_in;
  assign log_done = (state_q == DC_LOG) && (log_taken_q == 2'd3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_issue_q <= '0;
      log_taken_q <= '0;
    end else if (regs_dp_clear || (state_q != DC_LOG)) begin
      log_issue_q <= '0;
      log_taken_q <= '0;
    end else begin
      if (log_in_valid) begin
        log_issue_q <= log_issue_q + 1'b1;
      end
      if (log_out_valid && (log_taken_q != 2'd3)) begin
        log_taken_q <= log_taken_q + 1'b1;
      end
    end
  end

  pyr_log2db #(
      .IN_W    (LagEnergyW),
      .IN_FRAC (0),
      .OUT_W   (LogW),
      .OUT_FRAC(LogFrac)
  ) u_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (log_in_valid),
      .in_x     (log_x),
      .out_valid(log_out_valid),
      .out_zero (log_out_zero),
      .out_db   (log_out)
  );

  always_ff @(posedge clk) begin
    if ((state_q == DC_LOG) && log_out_valid && (log_taken_q != 2'd3)) begin
      level_q[log_taken_q] <= log_out;
    end
  end

  // GAUSSIAN FIT
  // The fit is 128 (a - b) / (a + b), with a and b the peak's rise in log energy over its left
  // and right neighbours, rounded half away from zero as floor((256 |a - b| + den) / (2 den)).
  logic        [   FitW-1:0] fit_a_q;
  logic        [   FitW-1:0] fit_b_q;
  logic signed [     LogW:0] rise_a;
  logic signed [     LogW:0] rise_b;
  logic                      fit_edge_q;
  logic        [     FitW:0] fit_den_q;
  logic signed [   FitW+1:0] fit_diff_q;
  logic        [     FitW:0] fit_abs;
  logic        [FitDivW-1:0] div_num_q;
  logic        [FitDivW-1:0] div_den_q;
  logic                      fit_positive_q;
  logic                      div_armed_q;
  logic                      div_in_ready;
  logic                      div_out_valid;
  logic                      fit_issue;
  logic        [FitDivW-1:0] div_quot;
  logic        [FitDivW-1:0] div_rem;
  logic                      div_zero;

  assign rise_a = $signed(
      {level_q[1][LogW-1], level_q[1]}
  ) - $signed(
      {level_q[0][LogW-1], level_q[0]}
  );
  assign rise_b = $signed(
      {level_q[1][LogW-1], level_q[1]}
  ) - $signed(
      {level_q[2][LogW-1], level_q[2]}
  );

  always_ff @(posedge clk) begin
    if (state_q == DC_FIT) begin
      fit_a_q    <= rise_a[LogW] ? '0 : FitW'(rise_a);
      fit_b_q    <= rise_b[LogW] ? '0 : FitW'(rise_b);
      fit_edge_q <= (peak_lag_q == '0) || (peak_lag_q == LagLast);
    end
    if (state_q == DC_FIT_SUM) begin
      fit_den_q  <= {1'b0, fit_a_q} + {1'b0, fit_b_q};
      fit_diff_q <= $signed({2'b0, fit_a_q}) - $signed({2'b0, fit_b_q});
    end
  end

  // The divider takes its operands one cycle after they are formed.
  assign fit_abs   = (FitW + 1)'($unsigned(fit_diff_q[FitW+1] ? -fit_diff_q : fit_diff_q));
  assign fit_issue = (state_q == DC_DIV) && div_armed_q && div_in_ready;

  always_ff @(posedge clk) begin
    if ((state_q == DC_DIV) && !div_armed_q) begin
      div_num_q      <= (FitDivW'(fit_abs) << 8) + FitDivW'(fit_den_q);
      div_den_q      <= FitDivW'(fit_den_q) << 1;
      fit_positive_q <= !fit_diff_q[FitW+1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_armed_q <= 1'b0;
    end else if (regs_dp_clear || (state_q != DC_DIV)) begin
      div_armed_q <= 1'b0;
    end else begin
      div_armed_q <= 1'b1;
    end
  end

  pyr_div_seq #(
      .WIDTH(FitDivW)
  ) u_fit_div (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    ((state_q == DC_DIV) && div_armed_q),
      .in_ready    (div_in_ready),
      .in_num      (div_num_q),
      .in_den      (div_den_q),
      .out_valid   (div_out_valid),
      .out_quot    (div_quot),
      .out_rem     (div_rem),
      .out_div_zero(div_zero)
  );

  logic unused_div;
  assign unused_div = ^{div_rem, div_quot[FitDivW-1:FracW], log_out_zero};

  // RATIO PRODUCTS
  // Shift and add, one ratio bit per cycle, while the fit runs. Each sum is split in two
  // halves with the carry taken into the upper half a cycle later, since a full-width add
  // was built as one carry chain as long as the period. One step past the ratio bits adds
  // the last carry.
  localparam int unsigned NoBurstLowW = NoBurstW / 2;
  localparam int unsigned NoBurstHighW = NoBurstW - NoBurstLowW;
  localparam int unsigned AmbigLowW = AmbigW / 2;
  localparam int unsigned AmbigHighW = AmbigW - AmbigLowW;
  localparam logic [3:0] RatioLast = 4'(RatioW + 1);

  logic [RatioW-1:0] noburst_bits_q;
  logic [RatioW-1:0] ambig_bits_q;
  logic [NoBurstW-1:0] noburst_addend_q;
  logic [NoBurstW-1:0] noburst_limit_q;
  logic noburst_carry_q;
  logic [NoBurstW-1:0] noburst_term;
  logic [NoBurstLowW:0] noburst_low_sum;
  logic [NoBurstHighW-1:0] noburst_high_sum;
  logic [AmbigW-1:0] ambig_addend_q;
  logic [AmbigW-1:0] ambig_limit_q;
  logic ambig_carry_q;
  logic [AmbigW-1:0] ambig_term;
  logic [AmbigLowW:0] ambig_low_sum;
  logic [AmbigHighW-1:0] ambig_high_sum;
  logic [3:0] ratio_step_q;
  logic ratio_done;

  assign ratio_done = (ratio_step_q == RatioLast);

  assign noburst_term = noburst_bits_q[0] ? noburst_addend_q : '0;
  assign noburst_low_sum = {1'b0, noburst_limit_q[NoBurstLowW-1:0]}
      + {1'b0, noburst_term[NoBurstLowW-1:0]};
  assign noburst_high_sum = noburst_limit_q[NoBurstW-1:NoBurstLowW]
      + noburst_term[NoBurstW-1:NoBurstLowW] + NoBurstHighW'(noburst_carry_q);

  assign ambig_term = ambig_bits_q[0] ? ambig_addend_q : '0;
  assign ambig_low_sum = {1'b0, ambig_limit_q[AmbigLowW-1:0]} + {1'b0, ambig_term[AmbigLowW-1:0]};
  assign ambig_high_sum = ambig_limit_q[AmbigW-1:AmbigLowW] + ambig_term[AmbigW-1:AmbigLowW]
      + AmbigHighW'(ambig_carry_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ratio_step_q <= RatioLast;
    end else if (regs_dp_clear) begin
      ratio_step_q <= RatioLast;
    end else if (state_q == DC_FIT) begin
      ratio_step_q <= '0;
    end else if (!ratio_done) begin
      ratio_step_q <= ratio_step_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == DC_FIT) begin
      noburst_bits_q   <= noburst_ratio_q;
      ambig_bits_q     <= ambiguity_ratio_q;
      noburst_addend_q <= NoBurstW'(region_energy_q);
      ambig_addend_q   <= AmbigW'(best_excess_q);
      noburst_limit_q  <= '0;
      noburst_carry_q  <= 1'b0;
      ambig_limit_q    <= '0;
      ambig_carry_q    <= 1'b0;
    end else if (!ratio_done) begin
      noburst_bits_q   <= noburst_bits_q >> 1;
      ambig_bits_q     <= ambig_bits_q >> 1;
      noburst_addend_q <= noburst_addend_q << 1;
      ambig_addend_q   <= ambig_addend_q << 1;
      noburst_limit_q  <= {noburst_high_sum, noburst_low_sum[NoBurstLowW-1:0]};
      noburst_carry_q  <= noburst_low_sum[NoBurstLowW];
      ambig_limit_q    <= {ambig_high_sum, ambig_low_sum[AmbigLowW-1:0]};
      ambig_carry_q    <= ambig_low_sum[AmbigLowW];
    end
  end

  // RESULT
  logic signed  [   FracW-1:0] frac;
  logic signed  [   TimeW-1:0] timing;
  logic         [WinAddrW-1:0] mid_start;
  logic                        no_burst;
  logic                        ambiguous;
  sync_result_t                result_q;
  logic         [    LagW-1:0] start_count;
  starts_t                     starts_q;

  assign frac = (fit_edge_q || div_zero) ? FracZero : fit_positive_q ? $signed(
      FracW'(div_quot)
  ) : -$signed(
      FracW'(div_quot)
  );
  assign timing = $signed(
      TimeW'({peak_lag_q, 8'h00})
  ) - NominalTime + TimeW'(frac) - (half_sample_q ? HalfTime : TimeZero);
  assign mid_start = mid_nominal_q + WinAddrW'(start_first_q) + WinAddrW'(span_q)
      - WinAddrW'(LagNominal + 2);
  assign start_count = start_last_q - start_first_q;
  assign no_burst = ((NoBurstW'(best_excess_q) << NoBurstShift) <= noburst_limit_q);
  assign ambiguous = !no_burst && ({far_sum_q, (RatioW + 1)'(0)} >= {1'b0, ambig_limit_q});

  always_ff @(posedge clk) begin
    if ((state_q == DC_WAIT_DIV) && div_out_valid) begin
      result_q.no_burst      <= no_burst;
      result_q.ambiguous     <= ambiguous;
      result_q.modulation    <= modulation_e'(best_pass_q[PassW-1]);
      result_q.tsc           <= best_pass_q[TscW-1:0];
      result_q.mid_start     <= mid_start;
      result_q.timing        <= timing;
      result_q.peak_energy   <= EnergyW'(best_excess_q);
      result_q.region_energy <= EnergyW'(region_energy_q);
      starts_q               <= start_count[StartsW-1:0];
    end
  end

  // The count is at most D - 1, so its top bits are always zero.
  logic unused_start_count;
  assign unused_start_count = ^start_count[LagW-1:StartsW];

  assign decide_sync_valid  = (state_q == DC_RESULT);
  assign decide_sync_result = result_q;
  assign decide_sync_starts = starts_q;

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DC_IDLE;
    end else if (regs_dp_clear) begin
      state_q <= DC_IDLE;
    end else begin
      unique case (state_q)
        DC_IDLE: begin
          if (sync_decide_start) begin
            state_q <= DC_PASSES;
          end
        end
        DC_PASSES: begin
          if (pass_end_q && (pass_end_pass_q == PassLast)) begin
            state_q <= DC_SCAN;
          end
        end
        DC_SCAN: begin
          if (scan_done) begin
            state_q <= DC_LOG;
          end
        end
        DC_LOG: begin
          if (log_done) begin
            state_q <= DC_FIT;
          end
        end
        DC_FIT: state_q <= DC_FIT_SUM;
        DC_FIT_SUM: state_q <= DC_DIV;
        DC_DIV: begin
          if (fit_issue) begin
            state_q <= DC_WAIT_DIV;
          end
        end
        DC_WAIT_DIV: begin
          if (div_out_valid) begin
            state_q <= DC_RESULT;
          end
        end
        DC_RESULT: begin
          if (decide_sync_ready) begin
            state_q <= DC_IDLE;
          end
        end
        default: state_q <= DC_IDLE;
      endcase
    end
  end

endmodule
