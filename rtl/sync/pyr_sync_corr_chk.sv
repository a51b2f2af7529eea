// Assertions on the lag stream of pyr_sync_corr: every pass gives lags 0 to 45 in order.
module pyr_sync_corr_chk
  import pyr_sync_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             regs_dp_clear,
    input logic             sync_corr_start,
    input logic             run_q,
    input logic             corr_decide_valid,
    input logic [PassW-1:0] corr_decide_pass,
    input logic [ LagW-1:0] corr_decide_lag
);

  localparam logic [LagW-1:0] LagLast = LagW'(NumLags - 1);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sync_corr_start |-> !run_q);

  a_lag_next :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
    corr_decide_valid && (corr_decide_lag != LagLast) |=> corr_decide_valid
        && (corr_decide_lag == $past(
      corr_decide_lag
  ) + 1'b1) && (corr_decide_pass == $past(
      corr_decide_pass
  )));

  a_lag_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    corr_decide_valid |-> corr_decide_lag <= LagLast);

  // Lags of one job, counted from its start
  logic [10:0] lags_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lags_q <= '0;
    end else if (regs_dp_clear || sync_corr_start) begin
      lags_q <= '0;
    end else if (corr_decide_valid) begin
      lags_q <= lags_q + 1'b1;
    end
  end

  a_lag_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    sync_corr_start |-> (lags_q == '0) || (lags_q == 11'(NumPasses * NumLags)));

  a_pass_first :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
    corr_decide_valid && (lags_q < 11'(NumLags)) |-> corr_decide_pass == '0);

endmodule

bind pyr_sync_corr pyr_sync_corr_chk u_pyr_sync_corr_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs_dp_clear    (regs_dp_clear),
    .sync_corr_start  (sync_corr_start),
    .run_q            (run_q),
    .corr_decide_valid(corr_decide_valid),
    .corr_decide_pass (corr_decide_pass),
    .corr_decide_lag  (corr_decide_lag)
);
