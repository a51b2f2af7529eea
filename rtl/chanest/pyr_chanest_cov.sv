// Covariance rows of the channel estimator: reciprocal scaling, noise, block-scaled entries and C/I pairs.
module pyr_chanest_cov
  import pyr_pkg::*;
  import pyr_chanest_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      regs_dp_clear,
    input  logic                                      ctl_cov_job_start,
    input  logic        [     TapsW-1:0]              ctl_cov_taps,
    input  logic                                      ctl_cov_row_valid,
    input  logic        [      RowW-1:0]              ctl_cov_row,
    input  logic signed [  2*NumAnt-1:0][   AccW-1:0] lane_cov_acc_re,
    input  logic signed [  2*NumAnt-1:0][   AccW-1:0] lane_cov_acc_im,
    output logic                                      cov_ctl_busy,
    output logic                                      cov_ctl_overrun,
    output logic        [MaxStreams-1:0][Sigma2W-1:0] cov_ctl_noise,
    output ch_iq_t      [CovEntries-1:0]              cov_ctl_covariance,
    output logic        [   CovExpW-1:0]              cov_ctl_cov_exp,
    output logic        [ NoiseTotW-1:0]              cov_post_noise_total,
    output logic                                      cov_post_pair_valid,
    output logic signed [      AvgW-1:0]              cov_post_pair_re,
    output logic signed [      AvgW-1:0]              cov_post_pair_im
);

  localparam int unsigned NumStreams = 2 * NumAnt;
  localparam logic [RowW-1:0] ColLast = RowW'(NumStreams - 1);
  localparam int unsigned ScaleStages = 5;
  localparam int unsigned ScalePartW = 2 * RecipW;
  localparam int unsigned HighW = AccW - 32;
  localparam int unsigned LowSumW = 48;
  localparam int unsigned TotalW = AccW + RecipW;
  localparam logic signed [TotalW-1:0] AvgHalf = TotalW'(1) <<< (RecipShift - 1);
  localparam logic [AvgW-1:0] NoiseMax = AvgW'({Sigma2W{1'b1}});

  // ROW HOLD
  logic signed [AccW-1:0] hold_re_q   [NumStreams];
  logic signed [AccW-1:0] hold_im_q   [NumStreams];
  logic        [RowW-1:0] hold_row_q;
  logic                   drain_q;
  logic        [RowW-1:0] drain_col_q;

  always_ff @(posedge clk) begin
    if (ctl_cov_row_valid) begin
      for (int unsigned lane = 0; lane < NumStreams; lane++) begin
        hold_re_q[lane] <= lane_cov_acc_re[lane];
        hold_im_q[lane] <= lane_cov_acc_im[lane];
      end
      hold_row_q <= ctl_cov_row;
    end
  end

  // Entries left of the diagonal are not needed, so the drain starts at the row's own column.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q     <= 1'b0;
      drain_col_q <= '0;
    end else if (regs_dp_clear) begin
      drain_q     <= 1'b0;
      drain_col_q <= '0;
    end else if (ctl_cov_row_valid) begin
      drain_q     <= 1'b1;
      drain_col_q <= ctl_cov_row;
    end else if (drain_q) begin
      drain_col_q <= drain_col_q + 1'b1;
      if (drain_col_q == ColLast) begin
        drain_q <= 1'b0;
      end
    end
  end

  assign cov_ctl_overrun = ctl_cov_row_valid && drain_q;

  // SCALER PIPE
  logic [ScaleStages:1] valid_q;
  logic [     RowW-1:0] row_q   [ScaleStages+1];
  logic [     RowW-1:0] col_q   [ScaleStages+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (regs_dp_clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ScaleStages-1:1], drain_q};
    end
  end

  always_ff @(posedge clk) begin
    if (drain_q) begin
      row_q[1] <= hold_row_q;
      col_q[1] <= drain_col_q;
    end
    for (int unsigned stage = 2; stage <= ScaleStages; stage++) begin
      if (valid_q[stage-1]) begin
        row_q[stage] <= row_q[stage-1];
        col_q[stage] <= col_q[stage-1];
      end
    end
  end

  logic exp_pending_q;
  logic turn_q;

  assign cov_ctl_busy = drain_q || (|valid_q) || exp_pending_q || turn_q;

  // S1 OPERANDS
  localparam int unsigned ColW = (NumStreams > 1) ? $clog2(NumStreams) : 1;

  logic        [RecipW-1:0] recip;
  logic signed [  AccW-1:0] x_re_s1;
  logic signed [  AccW-1:0] x_im_s1;
  logic        [RecipW-1:0] recip_s1;

  assign recip = recip_dof(ctl_cov_taps);

  always_ff @(posedge clk) begin
    if (drain_q) begin
      x_re_s1  <= hold_re_q[drain_col_q[ColW-1:0]];
      x_im_s1  <= hold_im_q[drain_col_q[ColW-1:0]];
      recip_s1 <= recip;
    end
  end

  // S2 PARTIAL PRODUCTS
  // x is split into two unsigned 16-bit parts and a signed top part, each times the reciprocal.
  logic        [ScalePartW-1:0] low_re_s2;
  logic        [ScalePartW-1:0] mid_re_s2;
  logic signed [HighW+RecipW:0] high_re_s2;
  logic        [ScalePartW-1:0] low_im_s2;
  logic        [ScalePartW-1:0] mid_im_s2;
  logic signed [HighW+RecipW:0] high_im_s2;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      low_re_s2  <= x_re_s1[15:0] * recip_s1;
      mid_re_s2  <= x_re_s1[31:16] * recip_s1;
      high_re_s2 <= $signed(x_re_s1[AccW-1:32]) * $signed({1'b0, recip_s1});
      low_im_s2  <= x_im_s1[15:0] * recip_s1;
      mid_im_s2  <= x_im_s1[31:16] * recip_s1;
      high_im_s2 <= $signed(x_im_s1[AccW-1:32]) * $signed({1'b0, recip_s1});
    end
  end

  // S3 LOW SUM
  logic        [   LowSumW-1:0] low_sum_re_s3;
  logic        [   LowSumW-1:0] low_sum_im_s3;
  logic signed [HighW+RecipW:0] high_re_s3;
  logic signed [HighW+RecipW:0] high_im_s3;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      low_sum_re_s3 <= LowSumW'(low_re_s2) + (LowSumW'(mid_re_s2) << 16);
      low_sum_im_s3 <= LowSumW'(low_im_s2) + (LowSumW'(mid_im_s2) << 16);
      high_re_s3    <= high_re_s2;
      high_im_s3    <= high_im_s2;
    end
  end

  // S4 AVERAGE
  logic signed [TotalW-1:0] total_re;
  logic signed [TotalW-1:0] total_im;
  logic signed [  AvgW-1:0] avg_re_s4;
  logic signed [  AvgW-1:0] avg_im_s4;

  assign total_re = $signed(
      {{(TotalW - LowSumW) {1'b0}}, low_sum_re_s3}
  ) + (TotalW'(high_re_s3) <<< 32) + AvgHalf;
  assign total_im = $signed(
      {{(TotalW - LowSumW) {1'b0}}, low_sum_im_s3}
  ) + (TotalW'(high_im_s3) <<< 32) + AvgHalf;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      avg_re_s4 <= AvgW'(total_re >>> RecipShift);
      avg_im_s4 <= AvgW'(total_im >>> RecipShift);
    end
  end

  // S5 NOISE
  logic        [Sigma2W-1:0] noise_s5;
  logic signed [   AvgW-1:0] avg_re_s5;
  logic signed [   AvgW-1:0] avg_im_s5;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      if (avg_re_s4[AvgW-1]) begin
        noise_s5 <= '0;
      end else if (avg_re_s4 > $signed(NoiseMax)) begin
        noise_s5 <= '1;
      end else begin
        noise_s5 <= avg_re_s4[Sigma2W-1:0];
      end
      avg_re_s5 <= avg_re_s4;
      avg_im_s5 <= avg_im_s4;
    end
  end

  // RESULTS
  logic diag_s5;

  assign diag_s5 = valid_q[5] && (row_q[5] == col_q[5]);

  ch_iq_t [CovEntries-1:0]              covariance_q;
  logic   [MaxStreams-1:0][Sigma2W-1:0] noise_q;
  logic   [ NoiseTotW-1:0]              noise_total_q;

  // SUM STORE
  // The sums enter a chain in drain order, which is the order of c(i, j). Once the last is in,
  // the exponent is registered and the chain turns once through the rounder at its head, so
  // every entry comes back to its own place as a mantissa.
  localparam int unsigned NumEntries = NumStreams * (NumStreams + 1) / 2;
  localparam int unsigned TurnW = $clog2(NumEntries + 1);

  typedef struct packed {
    logic signed [AccW-1:0] re;
    logic signed [AccW-1:0] im;
  } cov_sum_t;

  function automatic logic [AccW-1:0] magnitude_bits(input logic signed [AccW-1:0] value);
    return value[AccW-1] ? ~value : value;
  endfunction

  function automatic logic [CovExpW-1:0] exponent_of(input logic [AccW-1:0] bits);
    logic [CovExpW-1:0] exponent;
    exponent = '0;
    for (int unsigned b = CovLead + 1; b < AccW; b++) begin
      if (bits[b]) exponent = CovExpW'(b - CovLead);
    end
    return exponent;
  endfunction

  function automatic logic signed [AccW-1:0] round_mantissa(input logic signed [AccW-1:0] value,
                                                            input logic [CovExpW-1:0] shift);
    localparam logic signed [AccW:0] One = (AccW + 1)'(1);
    logic signed [AccW:0] scaled;
    logic signed [AccW:0] rounded;
    if (shift == '0) begin
      scaled = {value, 1'b0};
    end else begin
      scaled = $signed({value[AccW-1], value}) >>> (shift - 1'b1);
    end
    rounded = (scaled + One) >>> 1;
    return AccW'(sat_ch(SatInW'(rounded)));
  endfunction

  cov_sum_t               sum_q         [NumEntries];
  cov_sum_t               sum_in;
  logic     [   AccW-1:0] magnitude_q;
  logic     [CovExpW-1:0] cov_exp_q;
  logic     [  TurnW-1:0] turn_count_q;
  logic                   last_entry_s1;

  assign last_entry_s1 = valid_q[1] && (row_q[1] == ColLast) && (col_q[1] == ColLast);

  always_comb begin
    if (turn_q) begin
      sum_in.re = round_mantissa(sum_q[0].re, cov_exp_q);
      sum_in.im = round_mantissa(sum_q[0].im, cov_exp_q);
    end else begin
      sum_in.re = x_re_s1;
      sum_in.im = x_im_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_cov_job_start) begin
      for (int unsigned entry = 0; entry < NumEntries; entry++) begin
        sum_q[entry] <= '0;
      end
    end else if (valid_q[1] || turn_q) begin
      for (int unsigned entry = 0; entry + 1 < NumEntries; entry++) begin
        sum_q[entry] <= sum_q[entry+1];
      end
      sum_q[NumEntries-1] <= sum_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_cov_job_start) begin
      magnitude_q <= '0;
      cov_exp_q   <= '0;
    end else begin
      if (valid_q[1]) begin
        magnitude_q <= magnitude_q | magnitude_bits(x_re_s1) | magnitude_bits(x_im_s1);
      end
      if (exp_pending_q) begin
        cov_exp_q <= exponent_of(magnitude_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_pending_q <= 1'b0;
      turn_q        <= 1'b0;
      turn_count_q  <= '0;
    end else if (regs_dp_clear || ctl_cov_job_start) begin
      exp_pending_q <= 1'b0;
      turn_q        <= 1'b0;
      turn_count_q  <= '0;
    end else if (last_entry_s1) begin
      exp_pending_q <= 1'b1;
    end else if (exp_pending_q) begin
      exp_pending_q <= 1'b0;
      turn_q        <= 1'b1;
      turn_count_q  <= '0;
    end else if (turn_q) begin
      turn_count_q <= turn_count_q + 1'b1;
      if (turn_count_q == TurnW'(NumEntries - 1)) begin
        turn_q <= 1'b0;
      end
    end
  end

  for (genvar row = 0; row < MaxStreams; row++) begin : g_row
    for (genvar col = row; col < MaxStreams; col++) begin : g_col
      localparam int unsigned Index = cov_row_base(row) + col - row;
      if (col < NumStreams) begin : g_used
        localparam int unsigned Place = row * NumStreams - row * (row - 1) / 2 + col - row;

        assign covariance_q[Index].i = sum_q[Place].re[ChW-1:0];
        assign covariance_q[Index].q = sum_q[Place].im[ChW-1:0];
      end else begin : g_unused
        assign covariance_q[Index] = '0;
      end
    end
  end

  for (genvar stream = 0; stream < MaxStreams; stream++) begin : g_noise
    if (stream < NumStreams) begin : g_used
      logic [Sigma2W-1:0] stream_noise_q;

      always_ff @(posedge clk) begin
        if (ctl_cov_job_start) begin
          stream_noise_q <= '0;
        end else if (diag_s5 && (row_q[5] == RowW'(stream))) begin
          stream_noise_q <= noise_s5;
        end
      end

      assign noise_q[stream] = stream_noise_q;
    end else begin : g_unused
      assign noise_q[stream] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_cov_job_start) begin
      noise_total_q <= '0;
    end else if (diag_s5) begin
      noise_total_q <= noise_total_q + NoiseTotW'(noise_s5);
    end
  end

  assign cov_ctl_covariance   = covariance_q;
  assign cov_ctl_cov_exp      = cov_exp_q;
  assign cov_ctl_noise        = noise_q;
  assign cov_post_noise_total = noise_total_q;

  // C/I PAIRS
  assign cov_post_pair_valid  = valid_q[5] && pair_counted(NumAnt, row_q[5], col_q[5]);
  assign cov_post_pair_re     = avg_re_s5;
  assign cov_post_pair_im     = avg_im_s5;

endmodule
