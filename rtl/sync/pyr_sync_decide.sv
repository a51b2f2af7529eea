// Window search over the lag energies, peak fit, no-burst and ambiguity decisions.
module pyr_sync_decide
  import pyr_pkg::*;
  import pyr_sync_pkg::*;
(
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
    // LAG ENERGIES
    input logic corr_decide_valid,
    input logic [PassW-1:0] corr_decide_pass,
    input logic [LagW-1:0] corr_decide_lag,
    input logic [LagEnergyW-1:0] corr_decide_energy,
    // RESULT
    output logic decide_sync_valid,
    input logic decide_sync_ready,
    output sync_result_t decide_sync_result
);

  localparam logic [LagW-1:0] LagLast = LagW'(NumLags - 1);
  localparam logic [PassW-1:0] PassLast = PassW'(NumPasses - 1);
  localparam int unsigned NoBurstW = WinEnergyW + NoBurstShift;  // 44
  localparam int unsigned AmbigW = WinEnergyW + RatioW;  // 46
  localparam int unsigned FitW = LagEnergyW + 1;

  localparam logic signed [FracW-1:0] FracZero = '0;
  localparam logic signed [TimeW-1:0] TimeZero = '0;
  localparam logic signed [TimeW-1:0] HalfTime = 16'sd128;
  localparam logic signed [TimeW-1:0] NominalTime = 16'sd4608;  // lag 18 in 1/256 sample

  typedef logic [LagEnergyW-1:0] lag_energy_t;
  typedef logic [WinEnergyW-1:0] win_energy_t;

  typedef enum logic [2:0] {
    DC_IDLE,
    DC_PASSES,
    DC_SCAN,
    DC_FIT,
    DC_FIT_SUM,
    DC_DIV,
    DC_WAIT_DIV,
    DC_RESULT
  } decide_state_e;

  decide_state_e                     state_q;

  // JOB PARAMETERS
  logic          [        SpanW-1:0] span_q;
  logic          [     WinAddrW-1:0] mid_nominal_q;
  logic                              half_sample_q;
  logic          [RegionEnergyW-1:0] region_energy_q;
  logic          [       RatioW-1:0] noburst_ratio_q;
  logic          [       RatioW-1:0] ambiguity_ratio_q;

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

  // The energy that leaves a window is registered one lag ahead, as entry 47 - span before the
  // shift and zero while the next lag is below the span, to keep the span select and compare
  // out of the window sum's cycle. Lags come in order, and the first lag of a pass loads the
  // sum without it. A job's span is in force for as many shifts as the lag has reached.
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
  lag_energy_t             current_q          [NumLags];
  win_energy_t             stream_sum_q;
  logic                    stream_full;
  lag_energy_t             stream_old_q;
  logic                    stream_win_valid_q;
  logic                    stream_first_q;
  logic                    stream_last_q;
  logic        [ LagW-1:0] stream_start_q;
  logic        [PassW-1:0] stream_pass_q;

  assign stream_full = (corr_decide_lag + 1'b1 >= LagW'(span_q));

  always_ff @(posedge clk) begin
    if (corr_decide_valid) begin
      for (int unsigned k = 0; k + 1 < NumLags; k++) begin
        current_q[k] <= current_q[k+1];
      end
      current_q[NumLags-1] <= corr_decide_energy;
      stream_old_q <= stream_full ? span_ahead(current_q, span_q) : '0;
      if (corr_decide_lag == '0) begin
        stream_sum_q <= WinEnergyW'(corr_decide_energy);
      end else begin
        stream_sum_q <= stream_sum_q + WinEnergyW'(corr_decide_energy) - WinEnergyW'(stream_old_q);
      end
      stream_start_q <= corr_decide_lag + 1'b1 - LagW'(span_q);
      stream_first_q <= (corr_decide_lag == LagW'(span_q) - 1'b1);
      stream_last_q  <= (corr_decide_lag == LagLast);
      stream_pass_q  <= corr_decide_pass;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_win_valid_q <= 1'b0;
    end else if (regs_dp_clear) begin
      stream_win_valid_q <= 1'b0;
    end else begin
      stream_win_valid_q <= corr_decide_valid && stream_full;
    end
  end

  // PASS BEST
  win_energy_t             pass_best_q;
  logic        [ LagW-1:0] pass_best_start_q;
  logic                    pass_end_q;
  logic        [PassW-1:0] pass_end_pass_q;

  always_ff @(posedge clk) begin
    if (stream_win_valid_q && (stream_first_q || (stream_sum_q > pass_best_q))) begin
      pass_best_q       <= stream_sum_q;
      pass_best_start_q <= stream_start_q;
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
  // Strictly greater wins, so ties keep the earlier rotation, TSC and start.
  lag_energy_t             best_q       [NumLags];
  win_energy_t             best_sum_q;
  logic        [ LagW-1:0] best_start_q;
  logic        [PassW-1:0] best_pass_q;
  logic                    have_best_q;
  logic                    take_pass;
  logic                    scan_step;

  assign take_pass = pass_end_q && (!have_best_q || (pass_best_q > best_sum_q));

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
      best_q       <= current_q;
      best_sum_q   <= pass_best_q;
      best_start_q <= pass_best_start_q;
      best_pass_q  <= pass_end_pass_q;
    end else if (scan_step) begin
      // The scan turns the array once round, one lag per cycle.
      for (int unsigned k = 0; k + 1 < NumLags; k++) begin
        best_q[k] <= best_q[k+1];
      end
      best_q[NumLags-1] <= best_q[0];
    end
  end

  // SCAN OF THE BEST PASS
  logic        [LagW-1:0] scan_lag_q;
  lag_energy_t            scan_energy;
  logic                   scan_full;
  lag_energy_t            scan_old_q;
  logic                   scan_inside;
  logic        [  LagW:0] scan_end;
  logic                   scan_far;
  logic                   scan_done;
  win_energy_t            scan_sum_q;
  logic                   scan_win_valid_q;
  logic        [LagW-1:0] scan_start_q;
  win_energy_t            other_q;
  lag_energy_t            prev_q;
  lag_energy_t            peak_q;
  lag_energy_t            peak_left_q;
  lag_energy_t            peak_right_q;
  logic        [LagW-1:0] peak_lag_q;
  logic                   need_right_q;

  assign scan_step = (state_q == DC_SCAN) && (scan_lag_q <= LagLast);
  assign scan_energy = best_q[0];
  assign scan_full = (scan_lag_q + 1'b1 >= LagW'(span_q));
  assign scan_end = {1'b0, best_start_q} + (LagW + 1)'(span_q);
  assign scan_inside = (scan_lag_q >= best_start_q) && ({1'b0, scan_lag_q} < scan_end);
  assign scan_far    = ({1'b0, scan_start_q} >= scan_end)
      || (({1'b0, scan_start_q} + (LagW + 1)'(span_q)) <= {1'b0, best_start_q});
  assign scan_done = (state_q == DC_SCAN) && (scan_lag_q > LagLast) && !scan_win_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_lag_q <= '0;
    end else if (regs_dp_clear || (state_q != DC_SCAN)) begin
      scan_lag_q <= '0;
    end else if (scan_step) begin
      scan_lag_q <= scan_lag_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_step) begin
      if (scan_lag_q == '0) begin
        scan_sum_q <= WinEnergyW'(scan_energy);
      end else begin
        scan_sum_q <= scan_sum_q + WinEnergyW'(scan_energy) - WinEnergyW'(scan_old_q);
      end
      scan_start_q <= scan_lag_q + 1'b1 - LagW'(span_q);
      prev_q       <= scan_energy;
      scan_old_q   <= scan_full ? span_ahead(best_q, span_q) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_win_valid_q <= 1'b0;
    end else if (regs_dp_clear) begin
      scan_win_valid_q <= 1'b0;
    end else begin
      scan_win_valid_q <= scan_step && scan_full;
    end
  end

  // Strongest lag in the chosen window, first of equals, with both neighbours.
  always_ff @(posedge clk) begin
    if (state_q == DC_PASSES) begin
      need_right_q <= 1'b0;
      other_q      <= '0;
    end else if (state_q == DC_SCAN) begin
      if (scan_step) begin
        if (scan_inside && ((scan_lag_q == best_start_q) || (scan_energy > peak_q))) begin
          peak_q       <= scan_energy;
          peak_lag_q   <= scan_lag_q;
          peak_left_q  <= prev_q;
          need_right_q <= 1'b1;
        end else if (need_right_q) begin
          peak_right_q <= scan_energy;
          need_right_q <= 1'b0;
        end
      end
      if (scan_win_valid_q && scan_far && (scan_sum_q > other_q)) begin
        other_q <= scan_sum_q;
      end
    end
  end

  // PARABOLIC FIT
  // The fit is 128 (a - b) / (a + b), with a and b the peak's rise over its left and
  // right neighbours, rounded half away from zero as floor((256 |a - b| + den) / (2 den)).
  logic        [   FitW-1:0] fit_a_q;
  logic        [   FitW-1:0] fit_b_q;
  logic                      fit_edge_q;
  logic        [   FitW-1:0] fit_den_q;
  logic signed [     FitW:0] fit_diff_q;
  logic        [   FitW-1:0] fit_abs;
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

  always_ff @(posedge clk) begin
    if (state_q == DC_FIT) begin
      fit_a_q    <= (peak_left_q > peak_q) ? '0 : FitW'(peak_q - peak_left_q);
      fit_b_q    <= (peak_right_q > peak_q) ? '0 : FitW'(peak_q - peak_right_q);
      fit_edge_q <= (peak_lag_q == '0) || (peak_lag_q == LagLast);
    end
    if (state_q == DC_FIT_SUM) begin
      fit_den_q  <= fit_a_q + fit_b_q;
      fit_diff_q <= $signed({1'b0, fit_a_q}) - $signed({1'b0, fit_b_q});
    end
  end

  // The divider takes its operands one cycle after they are formed.
  assign fit_abs   = FitW'($unsigned(fit_diff_q[FitW] ? -fit_diff_q : fit_diff_q));
  assign fit_issue = (state_q == DC_DIV) && div_armed_q && div_in_ready;

  always_ff @(posedge clk) begin
    if ((state_q == DC_DIV) && !div_armed_q) begin
      div_num_q      <= (FitDivW'(fit_abs) << 8) + FitDivW'(fit_den_q);
      div_den_q      <= FitDivW'(fit_den_q) << 1;
      fit_positive_q <= !fit_diff_q[FitW];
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
  assign unused_div = ^{div_rem, div_quot[FitDivW-1:FracW]};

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
      ambig_addend_q   <= AmbigW'(best_sum_q);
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

  assign frac = (fit_edge_q || div_zero) ? FracZero : fit_positive_q ? $signed(
      FracW'(div_quot)
  ) : -$signed(
      FracW'(div_quot)
  );
  assign timing = $signed(
      TimeW'({peak_lag_q, 8'h00})
  ) - NominalTime + TimeW'(frac) - (half_sample_q ? HalfTime : TimeZero);
  assign mid_start = mid_nominal_q + WinAddrW'(best_start_q) + WinAddrW'(span_q)
      - WinAddrW'(LagNominal + 2);
  assign no_burst = ({best_sum_q, NoBurstShift'(0)} <= noburst_limit_q);
  assign ambiguous = !no_burst && ({other_q, RatioW'(0)} >= ambig_limit_q);

  always_ff @(posedge clk) begin
    if ((state_q == DC_WAIT_DIV) && div_out_valid) begin
      result_q.no_burst      <= no_burst;
      result_q.ambiguous     <= ambiguous;
      result_q.modulation    <= modulation_e'(best_pass_q[PassW-1]);
      result_q.tsc           <= best_pass_q[TscW-1:0];
      result_q.mid_start     <= mid_start;
      result_q.timing        <= timing;
      result_q.peak_energy   <= EnergyW'(best_sum_q);
      result_q.region_energy <= EnergyW'(region_energy_q);
    end
  end

  assign decide_sync_valid  = (state_q == DC_RESULT);
  assign decide_sync_result = result_q;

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
