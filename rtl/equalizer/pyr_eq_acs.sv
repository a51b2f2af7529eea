// Add-compare-select, hypothesis rows and normalization of one trellis step.
module pyr_eq_acs
  import pyr_pkg::*;
  import pyr_eq_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 clear,
    input  logic                                 gmsk,
    input  logic                                 bm_valid,
    input  step_ctl_t                            bm_ctl,
    input  logic         [ MetricW-1:0]          bm_pm,
    input  logic         [NumUnits-1:0][BmW-1:0] bm_value,
    output logic                                 res_valid,
    output step_result_t                         res
);

  function automatic logic [MetricW-1:0] min2(input logic [MetricW-1:0] a,
                                              input logic [MetricW-1:0] b);
    return (b < a) ? b : a;
  endfunction

  logic [ NumUnits-1:0] unit_active;
  logic [MaxStates-1:0] state_active;

  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      unit_active[u] = !gmsk || (u < 2);
    end
    for (int x = 0; x < MaxStates; x++) begin
      state_active[x] = !gmsk || (x < 2);
    end
  end

  // STAGE A: CANDIDATES
  // Normalized metrics and branch metrics are both at most BmMax, so the sum fits MetricW bits.
  logic                                  a_valid_q;
  step_ctl_t                             a_ctl_q;
  logic      [NumUnits-1:0][MetricW-1:0] a_cand_q;
  logic      [NumUnits-1:0][    BmW-1:0] a_bm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
    end else if (clear) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= bm_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (bm_valid) begin
      a_ctl_q <= bm_ctl;
      a_bm_q  <= bm_value;
      for (int u = 0; u < NumUnits; u++) begin
        a_cand_q[u] <= bm_pm + MetricW'(bm_value[u]);
      end
    end
  end

  // STAGE B: COLUMN MINIMA AND ROW MINIMUM OF THE GROUP
  // Sources arrive in increasing order and only a strictly smaller candidate wins, so a tie
  // goes to the lowest source.
  logic      [MaxStates-1:0][MetricW-1:0] col_metric_q;
  state_t    [MaxStates-1:0]              col_src_q;
  logic      [MaxStates-1:0][    BmW-1:0] col_bm_q;
  logic      [  MetricW-1:0]              group_min;
  logic                                   b_valid_q;
  step_ctl_t                              b_ctl_q;
  logic      [  MetricW-1:0]              b_min_q;

  always_ff @(posedge clk) begin
    for (int g = 0; g < NumGroups; g++) begin
      for (int u = 0; u < NumUnits; u++) begin
        if (a_valid_q && unit_active[u] && (a_ctl_q.group == 1'(g)) &&
            (a_ctl_q.first_src || (a_cand_q[u] < col_metric_q[g*NumUnits+u]))) begin
          col_metric_q[g*NumUnits+u] <= a_cand_q[u];
          col_src_q[g*NumUnits+u]    <= a_ctl_q.src;
          col_bm_q[g*NumUnits+u]     <= a_bm_q[u];
        end
      end
    end
  end

  assign group_min = gmsk ? min2(
      a_cand_q[0], a_cand_q[1]
  ) : min2(
      min2(a_cand_q[0], a_cand_q[1]), min2(a_cand_q[2], a_cand_q[3])
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else if (clear) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid_q) begin
      b_ctl_q <= a_ctl_q;
      b_min_q <= group_min;
    end
  end

  // STAGE C: SOURCE ROWS, STEP MINIMUM AND CAPTURE
  logic       [  MetricW-1:0]              row_min;
  logic       [  MetricW-1:0]              step_min;
  logic       [  MetricW-1:0]              row_q;
  logic       [  MetricW-1:0]              step_min_q;
  logic       [MaxStates-1:0][MetricW-1:0] row_metric_q;
  logic                                    c_valid_q;
  half_e                                   c_half_q;
  step_kind_e                              c_kind_q;
  logic       [     SymW-1:0]              c_sym_q;
  logic       [     SymW-1:0]              c_sym_prev_q;
  logic                                    c_final_q;
  logic       [MaxStates-1:0][MetricW-1:0] c_col_q;
  logic       [MaxStates-1:0][MetricW-1:0] c_row_q;
  state_t     [MaxStates-1:0]              c_src_q;
  logic       [MaxStates-1:0][    BmW-1:0] c_bm_q;
  logic       [  MetricW-1:0]              c_best_q;

  logic                                    unused_group;

  assign unused_group = b_ctl_q.group;
  assign row_min = b_ctl_q.group_first ? b_min_q : min2(row_q, b_min_q);
  assign step_min = (b_ctl_q.first_src && b_ctl_q.group_first) ? b_min_q : min2(
      step_min_q, b_min_q
  );

  always_ff @(posedge clk) begin
    if (b_valid_q) begin
      row_q      <= row_min;
      step_min_q <= step_min;
      if (b_ctl_q.group_last) begin
        row_metric_q[b_ctl_q.src] <= row_min;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
    end else if (clear) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q && b_ctl_q.step_last;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid_q && b_ctl_q.step_last) begin
      c_half_q     <= b_ctl_q.half;
      c_kind_q     <= b_ctl_q.kind;
      c_sym_q      <= b_ctl_q.sym;
      c_sym_prev_q <= b_ctl_q.sym_prev;
      c_final_q    <= b_ctl_q.final_step;
      c_col_q      <= col_metric_q;
      c_src_q      <= col_src_q;
      c_bm_q       <= col_bm_q;
      c_best_q     <= step_min;
      for (int s = 0; s < MaxStates; s++) begin
        c_row_q[s] <= (b_ctl_q.src == StateW'(s)) ? row_min : row_metric_q[s];
      end
    end
  end

  // STAGE D: NORMALIZATION
  logic         [MaxStates-1:0] is_best;
  state_t                       best_state;
  step_result_t                 d_res_q;
  logic                         d_valid_q;

  always_comb begin
    best_state = '0;
    for (int x = MaxStates - 1; x >= 0; x--) begin
      is_best[x] = state_active[x] && (c_col_q[x] == c_best_q);
      if (is_best[x]) begin
        best_state = StateW'(x);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
    end else if (clear) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= c_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (c_valid_q) begin
      d_res_q.half       <= c_half_q;
      d_res_q.kind       <= c_kind_q;
      d_res_q.sym        <= c_sym_q;
      d_res_q.sym_prev   <= c_sym_prev_q;
      d_res_q.final_step <= c_final_q;
      d_res_q.best       <= best_state;
      // States GMSK does not use are never written in the column stage, so they leave as zero.
      for (int x = 0; x < MaxStates; x++) begin
        d_res_q.surv[x] <= state_active[x] ? c_src_q[x] : '0;
        d_res_q.bm[x]   <= state_active[x] ? c_bm_q[x] : '0;
        d_res_q.pm[x]   <= state_active[x] ? c_col_q[x] - c_best_q : MetricUnused;
        d_res_q.hyp[x]  <= state_active[x] ? c_row_q[x] - c_best_q : MetricUnused;
      end
    end
  end

  assign res_valid = d_valid_q;
  assign res       = d_res_q;

endmodule
