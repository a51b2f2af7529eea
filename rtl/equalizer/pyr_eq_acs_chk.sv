// Checker for pyr_eq_acs: path metric bounds.
module pyr_eq_acs_chk
  import pyr_pkg::*;
  import pyr_eq_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    clear,
    input logic                                    gmsk,
    input logic                                    bm_valid,
    input step_kind_e                              bm_kind,
    input logic       [  MetricW-1:0]              bm_pm,
    input logic       [ NumUnits-1:0][    BmW-1:0] bm_value,
    input logic                                    res_valid,
    input step_kind_e                              res_kind,
    input state_t                                  res_best,
    input logic       [MaxStates-1:0][MetricW-1:0] res_pm,
    input logic       [MaxStates-1:0][MetricW-1:0] res_hyp
);

  localparam logic [MetricW:0] MetricLimit = {1'b1, {MetricW{1'b0}}};

  logic [ NumUnits-1:0] cand_carry;
  logic [MaxStates-1:0] state_active;
  logic [MaxStates-1:0] pm_over;
  logic [MaxStates-1:0] pm_zero;
  logic [MaxStates-1:0] hyp_over;
  logic [MaxStates-1:0] hyp_zero;

  always_comb begin
    for (int u = 0; u < NumUnits; u++) begin
      cand_carry[u] = (({1'b0, bm_pm} + (MetricW + 1)'(bm_value[u])) >= MetricLimit);
    end
    for (int x = 0; x < MaxStates; x++) begin
      state_active[x] = !gmsk || (x < 2);
      pm_over[x]      = state_active[x] && (res_pm[x] > MetricW'(BmMax));
      pm_zero[x]      = state_active[x] && (res_pm[x] == '0);
      hyp_over[x]     = state_active[x] && (res_hyp[x] > (MetricW'(BmMax) << 1));
      hyp_zero[x]     = state_active[x] && (res_hyp[x] == '0);
    end
  end

  // METRIC BOUNDS
  a_source_metric_bound :
  assert property (@(posedge clk) disable iff (!rst_n || clear) bm_valid |-> bm_pm <= MetricW'(BmMax))
  else $error("pyr_eq_acs: source metric %0d above the normalized bound", bm_pm);

  a_single_source_zero :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   bm_valid && (bm_kind != KIND_STEP) |-> bm_pm == '0)
  else $error("pyr_eq_acs: known start state with a nonzero metric");

  a_candidate_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || clear) bm_valid |-> cand_carry == '0)
  else $error("pyr_eq_acs: path metric candidate overflowed");

  a_normalized_bound :
  assert property (@(posedge clk) disable iff (!rst_n || clear) res_valid |-> pm_over == '0)
  else $error("pyr_eq_acs: normalized metric above the bound");

  a_normalized_has_zero :
  assert property (@(posedge clk) disable iff (!rst_n || clear) res_valid |-> pm_zero != '0)
  else $error("pyr_eq_acs: no state metric is zero after normalization");

  a_best_is_zero :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   res_valid |-> state_active[res_best] && (res_pm[res_best] == '0))
  else $error("pyr_eq_acs: best state %0d does not have metric 0", res_best);

  a_best_is_lowest :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   res_valid |-> (pm_zero & ((MaxStates'(1) << res_best) - 1'b1)) == '0)
  else $error("pyr_eq_acs: a lower state than %0d has metric 0", res_best);

  a_hypothesis_bound :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   res_valid && (res_kind == KIND_STEP) |-> (hyp_over == '0) && (hyp_zero != '0))
  else $error("pyr_eq_acs: hypothesis row out of range or without a zero");

endmodule

bind pyr_eq_acs pyr_eq_acs_chk u_pyr_eq_acs_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .gmsk     (gmsk),
    .bm_valid (bm_valid),
    .bm_kind  (bm_ctl.kind),
    .bm_pm    (bm_pm),
    .bm_value (bm_value),
    .res_valid(res_valid),
    .res_kind (res.kind),
    .res_best (res.best),
    .res_pm   (res.pm),
    .res_hyp  (res.hyp)
);
