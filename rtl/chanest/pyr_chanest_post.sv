// Channel estimator measurements: angles and magnitudes by CORDIC, then SNR, C/I and frequency.
module pyr_chanest_post
  import pyr_pkg::*;
  import pyr_chanest_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         regs_dp_clear,
    input  logic                         ctl_post_job_start,
    input  logic        [     TapsW-1:0] ctl_post_taps,
    input  logic                         ctl_post_finish,
    input  logic                         ctl_post_upstream_busy,
    input  logic        [TapEnergyW-1:0] ctl_post_energy,
    input  logic                         sum_post_corr_valid,
    input  logic                         sum_post_corr_half,
    input  logic signed [   NormInW-1:0] sum_post_corr_re,
    input  logic signed [   NormInW-1:0] sum_post_corr_im,
    input  logic        [ NoiseTotW-1:0] cov_post_noise_total,
    input  logic                         cov_post_pair_valid,
    input  logic signed [      AvgW-1:0] cov_post_pair_re,
    input  logic signed [      AvgW-1:0] cov_post_pair_im,
    output logic                         post_ctl_busy,
    output logic                         post_ctl_collide,
    output logic                         post_ctl_done,
    output logic signed [       DbW-1:0] post_ctl_snr_db,
    output logic signed [       DbW-1:0] post_ctl_cir_db,
    output logic signed [      NcoW-1:0] post_ctl_freq_error,
    output logic                         post_seq_freq_valid,
    output logic signed [      NcoW-1:0] post_seq_freq_step
);

  localparam int unsigned NumShifts = NormShiftMax + 1;
  localparam logic signed [DbW-1:0] CirOffset = cir_offset(NumAnt);
  localparam bit SingleAnt = (NumAnt == 1);

  // NORMALIZER INPUT
  // The sequencer spaces the half correlations and the covariance pairs, so the two never come
  // in the same cycle. The checker asserts it.
  logic                      norm_valid_s1;
  logic                      norm_valid_s2;
  logic                      norm_valid_s3;
  norm_kind_e                kind_s1;
  norm_kind_e                kind_s2;
  norm_kind_e                kind_s3;
  logic signed [NormInW-1:0] x_s1;
  logic signed [NormInW-1:0] y_s1;
  logic signed [NormInW-1:0] x_s2;
  logic signed [NormInW-1:0] y_s2;
  logic                      zero_s2;
  logic                      zero_s3;
  logic        [ ShiftW-1:0] shift_s2;
  logic        [ ShiftW-1:0] shift_s3;
  logic signed [CordicW-1:0] x_s3;
  logic signed [CordicW-1:0] y_s3;
  logic                      norm_in_valid;

  assign norm_in_valid    = sum_post_corr_valid || cov_post_pair_valid;
  assign post_ctl_collide = sum_post_corr_valid && cov_post_pair_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_s1 <= 1'b0;
      norm_valid_s2 <= 1'b0;
      norm_valid_s3 <= 1'b0;
    end else if (regs_dp_clear) begin
      norm_valid_s1 <= 1'b0;
      norm_valid_s2 <= 1'b0;
      norm_valid_s3 <= 1'b0;
    end else begin
      norm_valid_s1 <= norm_in_valid;
      norm_valid_s2 <= norm_valid_s1;
      norm_valid_s3 <= norm_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (norm_in_valid) begin
      if (sum_post_corr_valid) begin
        x_s1    <= sum_post_corr_re;
        y_s1    <= sum_post_corr_im;
        kind_s1 <= sum_post_corr_half ? NORM_FREQ_SECOND : NORM_FREQ_FIRST;
      end else begin
        x_s1    <= NormInW'(cov_post_pair_re);
        y_s1    <= NormInW'(cov_post_pair_im);
        kind_s1 <= NORM_PAIR;
      end
    end
  end

  // S1 SHIFT
  // The shift is the smallest that brings both parts into CordicW signed bits.
  logic [NumShifts-1:0] fits;
  logic [   ShiftW-1:0] shift;

  for (genvar amount = 0; amount < NumShifts; amount++) begin : g_fit
    logic signed [NormInW-1:0] top_x;
    logic signed [NormInW-1:0] top_y;

    assign top_x = x_s1 >>> (CordicW - 1 + amount);
    assign top_y = y_s1 >>> (CordicW - 1 + amount);
    assign fits[amount] = ((top_x == '0) || (top_x == '1)) && ((top_y == '0) || (top_y == '1));
  end

  always_comb begin
    shift = ShiftW'(NormShiftMax);
    for (int amount = NumShifts - 1; amount >= 0; amount--) begin
      if (fits[amount]) begin
        shift = ShiftW'(amount);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (norm_valid_s1) begin
      x_s2     <= x_s1;
      y_s2     <= y_s1;
      shift_s2 <= shift;
      kind_s2  <= kind_s1;
      zero_s2  <= (x_s1 == '0) && (y_s1 == '0);
    end
  end

  // S2 SCALE
  logic signed [NormInW-1:0] x_scaled;
  logic signed [NormInW-1:0] y_scaled;

  assign x_scaled = x_s2 >>> shift_s2;
  assign y_scaled = y_s2 >>> shift_s2;

  always_ff @(posedge clk) begin
    if (norm_valid_s2) begin
      x_s3     <= x_scaled[CordicW-1:0];
      y_s3     <= y_scaled[CordicW-1:0];
      shift_s3 <= shift_s2;
      kind_s3  <= kind_s2;
      zero_s3  <= zero_s2;
    end
  end

  logic unused_scaled;

  assign unused_scaled = ^{x_scaled[NormInW-1:CordicW], y_scaled[NormInW-1:CordicW]};

  // CORDIC
  logic                      cordic_out_valid;
  logic signed [ AngleW-1:0] cordic_angle;
  logic        [CordicW-1:0] cordic_mag;

  pyr_cordic_vec #(
      .IN_W   (CordicW),
      .ANGLE_W(AngleW),
      .ITER   (CordicIter)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (norm_valid_s3),
      .in_i     (x_s3),
      .in_q     (y_s3),
      .out_valid(cordic_out_valid),
      .out_angle(cordic_angle),
      .out_mag  (cordic_mag)
  );

  // Our own tag pipe runs beside the CORDIC and is cleared by the soft reset, so a result
  // still inside the CORDIC at a clear is never taken for the next job.
  logic       [CordicLatency:1] ctag_valid_q;
  norm_kind_e                   ctag_kind_q  [CordicLatency+1];
  logic       [     ShiftW-1:0] ctag_shift_q [CordicLatency+1];
  logic                         ctag_zero_q  [CordicLatency+1];
  logic                         ctag_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctag_valid_q <= '0;
    end else if (regs_dp_clear) begin
      ctag_valid_q <= '0;
    end else begin
      ctag_valid_q <= {ctag_valid_q[CordicLatency-1:1], norm_valid_s3};
    end
  end

  always_ff @(posedge clk) begin
    if (norm_valid_s3) begin
      ctag_kind_q[1]  <= kind_s3;
      ctag_shift_q[1] <= shift_s3;
      ctag_zero_q[1]  <= zero_s3;
    end
    for (int unsigned stage = 2; stage <= CordicLatency; stage++) begin
      if (ctag_valid_q[stage-1]) begin
        ctag_kind_q[stage]  <= ctag_kind_q[stage-1];
        ctag_shift_q[stage] <= ctag_shift_q[stage-1];
        ctag_zero_q[stage]  <= ctag_zero_q[stage-1];
      end
    end
  end

  assign ctag_out = ctag_valid_q[CordicLatency] && cordic_out_valid;

  // ANGLES AND MAGNITUDE SUM
  // The CORDIC leaves the angle of a zero vector undefined, so a zero correlation is given angle 0.
  logic signed [ AngleW-1:0] angle_out;
  logic signed [ AngleW-1:0] angle_first_q;
  logic signed [ AngleW-1:0] angle_second_q;
  logic                      mag_valid_q;
  logic        [MagSumW-1:0] mag_q;

  assign angle_out = ctag_zero_q[CordicLatency] ? '0 : cordic_angle;

  always_ff @(posedge clk) begin
    if (ctag_out && (ctag_kind_q[CordicLatency] == NORM_FREQ_FIRST)) begin
      angle_first_q <= angle_out;
    end
    if (ctag_out && (ctag_kind_q[CordicLatency] == NORM_FREQ_SECOND)) begin
      angle_second_q <= angle_out;
    end
    if (ctag_out && (ctag_kind_q[CordicLatency] == NORM_PAIR)) begin
      mag_q <= MagSumW'(cordic_mag) << ctag_shift_q[CordicLatency];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_valid_q <= 1'b0;
    end else if (regs_dp_clear) begin
      mag_valid_q <= 1'b0;
    end else begin
      mag_valid_q <= ctag_out && (ctag_kind_q[CordicLatency] == NORM_PAIR);
    end
  end

  // FREQUENCY WORD
  // Each frequency pass gives a step f = (delta * K[L] + 4) >> 3 from the phase step between
  // its halves, in 1/65536 turn. The steps add up to the estimate, and every step goes to the
  // sequencer, which derotates the samples by it for the next refinement.
  logic signed [        AngleW-1:0] delta_q;
  logic        [     FreqGainW-1:0] gain_q;
  logic signed [AngleW+FreqGainW:0] product_q;
  logic signed [          NcoW-1:0] freq_q;
  logic signed [          NcoW-1:0] step_q;
  logic                             pair_done;
  logic                             freq_delta_q;
  logic                             freq_mult_q;
  logic                             freq_round_q;
  logic                             step_valid_q;
  logic signed [AngleW+FreqGainW:0] product_round;
  logic signed [          NcoW-1:0] step_next;

  assign pair_done = ctag_out && (ctag_kind_q[CordicLatency] == NORM_FREQ_SECOND);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_delta_q <= 1'b0;
      freq_mult_q  <= 1'b0;
      freq_round_q <= 1'b0;
      step_valid_q <= 1'b0;
    end else if (regs_dp_clear) begin
      freq_delta_q <= 1'b0;
      freq_mult_q  <= 1'b0;
      freq_round_q <= 1'b0;
      step_valid_q <= 1'b0;
    end else begin
      freq_delta_q <= pair_done;
      freq_mult_q  <= freq_delta_q;
      freq_round_q <= freq_mult_q;
      step_valid_q <= freq_round_q;
    end
  end

  always_ff @(posedge clk) begin
    if (freq_delta_q) begin
      delta_q <= angle_second_q - angle_first_q;
      gain_q  <= freq_gain(ctl_post_taps);
    end
    if (freq_mult_q) begin
      product_q <= delta_q * $signed({1'b0, gain_q});
    end
  end

  assign product_round = (product_q + (AngleW + FreqGainW + 1)'(1 << (FreqShift - 1))) >>> FreqShift;
  assign step_next = NcoW'(product_round);

  // The top bit of the rounded product only repeats the sign.
  logic unused_product;

  assign unused_product = product_round[AngleW+FreqGainW];

  // The sum of the steps stays far inside 32 bits, each being at most 2^15 K[L] / 8.
  always_ff @(posedge clk) begin
    if (ctl_post_job_start) begin
      freq_q <= '0;
    end else if (freq_round_q) begin
      freq_q <= freq_q + step_next;
    end
    if (freq_round_q) begin
      step_q <= step_next;
    end
  end

  assign post_seq_freq_valid = step_valid_q;
  assign post_seq_freq_step  = step_q;

  // The sum is kept in two halves with a registered carry, and the last carry is added while
  // the measurements wait for the pipeline to drain.
  localparam int unsigned MagHalfW = MagSumW / 2;

  logic [MagHalfW-1:0] mag_low_q;
  logic [MagHalfW-1:0] mag_high_q;
  logic                mag_carry_q;
  logic [  MagHalfW:0] mag_low_next;
  logic [ MagSumW-1:0] mag_sum_q;

  assign mag_low_next = {1'b0, mag_low_q} + {1'b0, mag_q[MagHalfW-1:0]};

  always_ff @(posedge clk) begin
    if (ctl_post_job_start) begin
      mag_low_q   <= '0;
      mag_high_q  <= '0;
      mag_carry_q <= 1'b0;
    end else if (mag_valid_q) begin
      mag_low_q   <= mag_low_next[MagHalfW-1:0];
      mag_high_q  <= mag_high_q + mag_q[MagSumW-1:MagHalfW] + MagHalfW'(mag_carry_q);
      mag_carry_q <= mag_low_next[MagHalfW];
    end
  end

  logic norm_busy;

  assign norm_busy = norm_valid_s1 || norm_valid_s2 || norm_valid_s3 || (|ctag_valid_q) ||
      mag_valid_q || freq_delta_q || freq_mult_q || freq_round_q;

  // FINAL STEPS
  typedef enum logic [2:0] {
    FIN_IDLE    = 3'd0,
    FIN_WAIT    = 3'd1,
    FIN_LOG     = 3'd2,
    FIN_COLLECT = 3'd3,
    FIN_RESULT  = 3'd4
  } fin_state_e;

  fin_state_e       fin_q;
  logic       [1:0] log_step_q;
  logic             done_q;
  logic             log_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_q      <= FIN_IDLE;
      log_step_q <= '0;
      done_q     <= 1'b0;
    end else if (regs_dp_clear) begin
      fin_q      <= FIN_IDLE;
      log_step_q <= '0;
      done_q     <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (fin_q)
        FIN_IDLE: begin
          if (ctl_post_finish) begin
            fin_q <= FIN_WAIT;
          end
        end
        FIN_WAIT: begin
          if (!ctl_post_upstream_busy && !norm_busy) begin
            fin_q      <= FIN_LOG;
            log_step_q <= '0;
          end
        end
        FIN_LOG: begin
          log_step_q <= log_step_q + 1'b1;
          if (log_step_q == 2'd2) begin
            fin_q <= FIN_COLLECT;
          end
        end
        FIN_COLLECT: begin
          if (log_done) begin
            fin_q <= FIN_RESULT;
          end
        end
        FIN_RESULT: begin
          fin_q  <= FIN_IDLE;
          done_q <= 1'b1;
        end
        default: begin
          fin_q <= FIN_IDLE;
        end
      endcase
    end
  end

  assign post_ctl_busy = (fin_q != FIN_IDLE) || norm_busy;

  always_ff @(posedge clk) begin
    if (fin_q == FIN_WAIT) begin
      mag_sum_q <= {mag_high_q + MagHalfW'(mag_carry_q), mag_low_q};
    end
  end
  assign post_ctl_done = done_q;

  // LOGARITHMS
  // Energy, noise and interference go through one converter in consecutive cycles.
  logic                       log_in_valid;
  logic        [  LogInW-1:0] log_in;
  logic                       log_out_valid;
  logic                       log_out_zero;
  logic signed [     DbW-1:0] log_out_db;
  logic        [LogLatency:1] ltag_valid_q;
  logic        [         1:0] ltag_step_q   [LogLatency+1];
  logic                       ltag_out;

  assign log_in_valid = (fin_q == FIN_LOG);

  always_comb begin
    unique case (log_step_q)
      2'd0: log_in = LogInW'(ctl_post_energy);
      2'd1: log_in = LogInW'(cov_post_noise_total);
      default: log_in = mag_sum_q;
    endcase
  end

  pyr_log2db #(
      .IN_W    (LogInW),
      .IN_FRAC (0),
      .OUT_W   (DbW),
      .OUT_FRAC(6)
  ) u_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (log_in_valid),
      .in_x     (log_in),
      .out_valid(log_out_valid),
      .out_zero (log_out_zero),
      .out_db   (log_out_db)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ltag_valid_q <= '0;
    end else if (regs_dp_clear) begin
      ltag_valid_q <= '0;
    end else begin
      ltag_valid_q <= {ltag_valid_q[LogLatency-1:1], log_in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (log_in_valid) begin
      ltag_step_q[1] <= log_step_q;
    end
    for (int unsigned stage = 2; stage <= LogLatency; stage++) begin
      if (ltag_valid_q[stage-1]) begin
        ltag_step_q[stage] <= ltag_step_q[stage-1];
      end
    end
  end

  assign ltag_out = ltag_valid_q[LogLatency] && log_out_valid;
  assign log_done = ltag_out && (ltag_step_q[LogLatency] == 2'd2);

  logic signed [DbW-1:0] db_energy_q;
  logic signed [DbW-1:0] db_noise_q;
  logic                  zero_energy_q;
  logic                  zero_noise_q;

  always_ff @(posedge clk) begin
    if (ltag_out && (ltag_step_q[LogLatency] == 2'd0)) begin
      db_energy_q   <= log_out_db;
      zero_energy_q <= log_out_zero;
    end
    if (ltag_out && (ltag_step_q[LogLatency] == 2'd1)) begin
      db_noise_q   <= log_out_db;
      zero_noise_q <= log_out_zero;
    end
  end

  logic signed [DbW-1:0] db_interf_q;
  logic                  zero_interf_q;

  always_ff @(posedge clk) begin
    if (log_done) begin
      db_interf_q   <= log_out_db;
      zero_interf_q <= log_out_zero;
    end
  end

  // SNR AND C/I
  logic signed [DbW+1:0] snr_wide;
  logic signed [DbW+1:0] cir_wide;
  logic signed [DbW-1:0] snr_q;
  logic signed [DbW-1:0] cir_q;

  assign snr_wide = (DbW + 2)'(db_energy_q) - (DbW + 2)'(db_noise_q);
  assign cir_wide = (DbW + 2)'(db_energy_q) - (DbW + 2)'(db_interf_q) + (DbW + 2)'(CirOffset);

  function automatic logic signed [DbW-1:0] sat_db(input logic signed [DbW+1:0] value);
    if (value > (DbW + 2)'(DbMax)) begin
      return DbMax;
    end
    if (value < (DbW + 2)'(DbFloor)) begin
      return DbFloor;
    end
    return value[DbW-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (ctl_post_job_start) begin
      snr_q <= DbFloor;
      cir_q <= DbFloor;
    end else if (fin_q == FIN_RESULT) begin
      if (zero_energy_q) begin
        snr_q <= DbFloor;
        cir_q <= DbFloor;
      end else begin
        snr_q <= zero_noise_q ? DbMax : sat_db(snr_wide);
        if (SingleAnt) begin
          cir_q <= zero_noise_q ? DbMax : sat_db(snr_wide);
        end else begin
          cir_q <= zero_interf_q ? DbMax : sat_db(cir_wide);
        end
      end
    end
  end


  assign post_ctl_snr_db     = snr_q;
  assign post_ctl_cir_db     = cir_q;
  assign post_ctl_freq_error = freq_q;

endmodule
