// Branch metrics of one source state against one group of destinations per cycle.
module pyr_eq_bmu
  import pyr_pkg::*;
  import pyr_eq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic gmsk,
    input prod_table_t table_prod,
    input logic iss_valid,
    input issue_t iss,
    input ch_iq_t sample,  // buffer read data, one cycle after issue
    output logic bm_valid,
    output step_ctl_t bm_ctl,
    output logic [MetricW-1:0] bm_pm,
    output logic [NumUnits-1:0][BmW-1:0] bm_value
);

  localparam int unsigned Stages = 6;
  localparam int unsigned FbTaps = MaxTaps - 1;
  localparam int unsigned SqSumW = SqW + 1;
  localparam int unsigned BmFullW = SqSumW - BmShift;

  function automatic logic [StateW-1:0] point_of(input logic is_gmsk, input state_t state);
    return is_gmsk ? {state[0], 2'b00} : state;
  endfunction

  typedef logic signed [SumW-1:0] sum_elem_t;

  function automatic logic signed [SumW-1:0] sx(input logic signed [ProdW-1:0] value);
    return SumW'(value);
  endfunction

  // STAGE VALIDS
  logic [Stages:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], iss_valid};
    end
  end

  // STAGE 1: ISSUE REGISTERS
  step_ctl_t               s1_ctl_q;
  hist_t                   s1_hist_q;
  logic      [MetricW-1:0] s1_pm_q;

  always_ff @(posedge clk) begin
    if (iss_valid) begin
      s1_ctl_q  <= iss.ctl;
      s1_hist_q <= iss.hist;
      s1_pm_q   <= iss.pm;
    end
  end

  // STAGE 2: TABLE LOOKUP
  prod_half_t                half_table;
  prod_t      [    FbTaps:1] fb_prod;
  prod_t      [NumUnits-1:0] hyp_prod;
  step_ctl_t                 s2_ctl_q;
  logic       [ MetricW-1:0] s2_pm_q;
  ch_iq_t                    s2_sample_q;
  prod_t      [    FbTaps:1] s2_fb_q;
  prod_t      [NumUnits-1:0] s2_hyp_q;

  assign half_table = table_prod[s1_ctl_q.half];

  always_comb begin
    fb_prod[1] = half_table[1][point_of(gmsk, s1_ctl_q.src)];
    for (int k = 2; k <= FbTaps; k++) begin
      fb_prod[k] = half_table[k][point_of(gmsk, s1_hist_q[k-2])];
    end
    for (int u = 0; u < NumUnits; u++) begin
      hyp_prod[u] = half_table[0][point_of(gmsk, StateW'(NumUnits*s1_ctl_q.group+u))];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      s2_ctl_q    <= s1_ctl_q;
      s2_pm_q     <= s1_pm_q;
      s2_sample_q <= sample;
      s2_fb_q     <= fb_prod;
      s2_hyp_q    <= hyp_prod;
    end
  end

  // STAGE 3: PARTIAL SUMS
  step_ctl_t                s3_ctl_q;
  logic      [ MetricW-1:0] s3_pm_q;
  sum_t                     s3_part_a_q;
  sum_t                     s3_part_b_q;
  sum_t                     s3_part_c_q;
  prod_t     [NumUnits-1:0] s3_hyp_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      s3_ctl_q      <= s2_ctl_q;
      s3_pm_q       <= s2_pm_q;
      s3_hyp_q      <= s2_hyp_q;
      s3_part_a_q.i <= SumW'(s2_sample_q.i) - sx(s2_fb_q[1].i) - sx(s2_fb_q[2].i);
      s3_part_a_q.q <= SumW'(s2_sample_q.q) - sx(s2_fb_q[1].q) - sx(s2_fb_q[2].q);
      s3_part_b_q.i <= sx(s2_fb_q[3].i) + sx(s2_fb_q[4].i);
      s3_part_b_q.q <= sx(s2_fb_q[3].q) + sx(s2_fb_q[4].q);
      s3_part_c_q.i <= sx(s2_fb_q[5].i) + sx(s2_fb_q[6].i);
      s3_part_c_q.q <= sx(s2_fb_q[5].q) + sx(s2_fb_q[6].q);
    end
  end

  // STAGE 4: RESIDUAL OF THE SOURCE
  step_ctl_t                s4_ctl_q;
  logic      [ MetricW-1:0] s4_pm_q;
  sum_t                     s4_resid_q;
  prod_t     [NumUnits-1:0] s4_hyp_q;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      s4_ctl_q     <= s3_ctl_q;
      s4_pm_q      <= s3_pm_q;
      s4_hyp_q     <= s3_hyp_q;
      s4_resid_q.i <= s3_part_a_q.i - s3_part_b_q.i - s3_part_c_q.i;
      s4_resid_q.q <= s3_part_a_q.q - s3_part_b_q.q - s3_part_c_q.q;
    end
  end

  // STAGE 5: ERROR PER HYPOTHESIS
  // Errors are clamped to the squarer width. A clamped error squares to at least 2^30, which
  // saturates the branch metric anyway, so the clamp never changes a metric.
  localparam logic signed [SumW-1:0] ErrMax = SumW'((1 << (ChW - 1)) - 1);
  localparam logic signed [SumW-1:0] ErrMin = -SumW'(1 << (ChW - 1));

  function automatic logic signed [ChW-1:0] clamp_err(input logic signed [SumW-1:0] value);
    if (value > ErrMax) return ChW'(ErrMax);
    if (value < ErrMin) return ChW'(ErrMin);
    return value[ChW-1:0];
  endfunction

  step_ctl_t                s5_ctl_q;
  logic      [ MetricW-1:0] s5_pm_q;
  ch_iq_t    [NumUnits-1:0] s5_err_q;
  sum_elem_t [NumUnits-1:0] err_i;
  sum_elem_t [NumUnits-1:0] err_q;

  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      err_i[u] = s4_resid_q.i - sx(s4_hyp_q[u].i);
      err_q[u] = s4_resid_q.q - sx(s4_hyp_q[u].q);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      s5_ctl_q <= s4_ctl_q;
      s5_pm_q  <= s4_pm_q;
      for (int u = 0; u < NumUnits; u++) begin
        s5_err_q[u].i <= clamp_err(err_i[u]);
        s5_err_q[u].q <= clamp_err(err_q[u]);
      end
    end
  end

  // STAGE 6: SQUARES
  step_ctl_t                         s6_ctl_q;
  logic      [ MetricW-1:0]          s6_pm_q;
  logic      [NumUnits-1:0][SqW-1:0] s6_sq_i_q;
  logic      [NumUnits-1:0][SqW-1:0] s6_sq_q_q;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      s6_ctl_q <= s5_ctl_q;
      s6_pm_q  <= s5_pm_q;
      for (int u = 0; u < NumUnits; u++) begin
        s6_sq_i_q[u] <= SqW'(s5_err_q[u].i) * SqW'(s5_err_q[u].i);
        s6_sq_q_q[u] <= SqW'(s5_err_q[u].q) * SqW'(s5_err_q[u].q);
      end
    end
  end

  // STAGE 7: SCALE AND SATURATE
  logic      [NumUnits-1:0][ SqSumW-1:0] sq_sum;
  logic      [NumUnits-1:0][BmFullW-1:0] bm_full;
  step_ctl_t                             s7_ctl_q;
  logic      [ MetricW-1:0]              s7_pm_q;
  logic      [NumUnits-1:0][    BmW-1:0] s7_bm_q;

  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      sq_sum[u]  = SqSumW'(s6_sq_i_q[u]) + SqSumW'(s6_sq_q_q[u]);
      bm_full[u] = sq_sum[u][SqSumW-1:BmShift];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      s7_ctl_q <= s6_ctl_q;
      s7_pm_q  <= s6_pm_q;
      for (int u = 0; u < NumUnits; u++) begin
        s7_bm_q[u] <= (|bm_full[u][BmFullW-1:BmW]) ? BmMax : bm_full[u][BmW-1:0];
      end
    end
  end

  // OUTPUT
  logic s7_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s7_valid_q <= 1'b0;
    end else if (clear) begin
      s7_valid_q <= 1'b0;
    end else begin
      s7_valid_q <= valid_q[6];
    end
  end

  assign bm_valid = s7_valid_q;
  assign bm_ctl   = s7_ctl_q;
  assign bm_pm    = s7_pm_q;
  assign bm_value = s7_bm_q;

endmodule
