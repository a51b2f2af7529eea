// Checker for pyr_comb_rls.
module pyr_comb_rls_chk
  import pyr_pkg::*;
  import pyr_comb_pkg::*;
#(
    parameter int unsigned Interval = UpdateCycles,  // accept to accept, request held
    parameter int unsigned DoneLatency = 28  // cycles from the accepting edge to upd_done
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    clear,
    input logic                    init_valid,
    input logic                    init_ready,
    input logic      [LambdaW-1:0] init_lambda,
    input logic      [Sigma2W-1:0] init_power,
    input logic                    upd_valid,
    input logic                    upd_ready,
    input comb_vec_t               upd_x,
    input ch_iq_t                  upd_d,
    input logic                    upd_done,
    input weights_t                rls_weights,
    input ch_iq_t                  rls_error,
    input logic                    rls_gamma_ok,
    input logic                    rls_diag_ok,
    input logic                    share_clash
);

  localparam int unsigned InitCycles = 10;

  logic                   init_fire;
  logic                   upd_fire;
  logic [            7:0] outstanding_q;
  logic [            7:0] wait_q;
  logic                   loaded_q;
  logic [DoneLatency+1:1] fire_q;
  logic [   InitCycles:1] init_q;

  assign init_fire = init_valid && init_ready;
  assign upd_fire  = upd_valid && upd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      wait_q        <= '0;
      loaded_q      <= 1'b0;
      fire_q        <= '0;
      init_q        <= '0;
    end else if (clear) begin
      outstanding_q <= '0;
      wait_q        <= '0;
      loaded_q      <= 1'b0;
      fire_q        <= '0;
      init_q        <= '0;
    end else begin
      outstanding_q <= outstanding_q + 8'(upd_fire) - 8'(upd_done);
      if (upd_fire) begin
        wait_q <= 8'd1;
      end else if (init_fire || upd_ready || wait_q == '0) begin
        wait_q <= '0;
      end else begin
        wait_q <= wait_q + 8'd1;
      end
      if (init_fire) begin
        loaded_q <= 1'b1;
      end
      fire_q <= {fire_q[DoneLatency:1], upd_fire};
      init_q <= {init_q[InitCycles-1:1], init_fire};
    end
  end

  // HANDSHAKES
  a_init_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   init_valid && !init_ready |=> init_valid && $stable(
      init_lambda
  ) && $stable(
      init_power
  ))
  else $error("pyr_comb_rls: init request dropped or changed before it was accepted");

  a_upd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   upd_valid && !upd_ready |=> upd_valid && $stable(
      upd_x
  ) && $stable(
      upd_d
  ))
  else $error("pyr_comb_rls: update dropped or changed before it was accepted");

  a_init_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear) init_ready |-> outstanding_q == 8'(upd_done))
  else $error("pyr_comb_rls: init ready with an update in flight");

  a_upd_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || clear) upd_ready |-> loaded_q)
  else $error("pyr_comb_rls: update ready without a burst loaded");

  a_no_both :
  assert property (@(posedge clk) disable iff (!rst_n) !(init_fire && upd_fire))
  else $error("pyr_comb_rls: init and update accepted together");

  // UPDATE BUDGET
  a_budget :
  assert property (@(posedge clk) disable iff (!rst_n || clear) wait_q <= 8'(Interval))
  else $error("pyr_comb_rls: not ready %0d cycles after the last update", Interval);

  // RESULTS
  a_done_latency :
  assert property (@(posedge clk) disable iff (!rst_n || clear) upd_done == fire_q[DoneLatency+1])
  else $error("pyr_comb_rls: upd_done not %0d cycles after its update", DoneLatency);

  a_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n || clear) upd_done |-> outstanding_q != '0)
  else $error("pyr_comb_rls: upd_done without an update in flight");

  a_gamma :
  assert property (@(posedge clk) disable iff (!rst_n || clear) upd_done |-> rls_gamma_ok)
  else $error("pyr_comb_rls: conversion factor outside (0, 1]");

  a_diag :
  assert property (@(posedge clk) disable iff (!rst_n || clear) upd_done |-> rls_diag_ok)
  else $error("pyr_comb_rls: factor diagonal not real and positive");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n || clear) upd_done |-> !$isunknown(
      {rls_weights, rls_error}
  ))
  else $error("pyr_comb_rls: unknown result");

  a_weights_stable :
  assert property (@(posedge clk) disable iff (!rst_n || clear) $changed(
      rls_weights
  ) |-> upd_done || (init_q != '0))
  else $error("pyr_comb_rls: weights changed between updates");

  a_share :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !share_clash)
  else $error("pyr_comb_rls: two stages on the shared multipliers in one cycle");

endmodule

bind pyr_comb_rls pyr_comb_rls_chk u_pyr_comb_rls_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .init_valid  (init_valid),
    .init_ready  (init_ready),
    .init_lambda (init_lambda),
    .init_power  (init_power),
    .upd_valid   (upd_valid),
    .upd_ready   (upd_ready),
    .upd_x       (upd_x),
    .upd_d       (upd_d),
    .upd_done    (upd_done),
    .rls_weights (rls_weights),
    .rls_error   (rls_error),
    .rls_gamma_ok(rls_gamma_ok),
    .rls_diag_ok (rls_diag_ok),
    .share_clash (share_clash)
);
