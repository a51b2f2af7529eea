// Checker for pyr_chanest_presence: decision sequence and the release merge.
module pyr_chanest_presence_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       regs_dp_clear,
    input logic [1:0] state,
    input logic       ctl_pres_start,
    input logic       pres_ctl_done,
    input logic       ctl_pres_release_valid,
    input logic       sync_est_release_valid,
    input logic       held,
    input logic       est_sched_release_valid
);

  localparam logic [1:0] PrIdle = 2'd0;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !est_sched_release_valid && !pres_ctl_done)
  else $error("pyr_chanest_presence: release or decision while in reset");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   ctl_pres_start |-> state == PrIdle)
  else $error("pyr_chanest_presence: decision started while one runs");

  // Sync releases come at most once per job, so a held release never meets a second one.
  a_hold_free :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   held |-> !sync_est_release_valid && !ctl_pres_release_valid)
  else $error("pyr_chanest_presence: a release arrived while one was held");

  a_own_once :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   ctl_pres_release_valid |=> !ctl_pres_release_valid)
  else $error("pyr_chanest_presence: a job released its region twice");

  c_release_meets_sync :
  cover property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                  ctl_pres_release_valid && sync_est_release_valid);

endmodule

bind pyr_chanest_presence pyr_chanest_presence_chk u_pyr_chanest_presence_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .regs_dp_clear          (regs_dp_clear),
    .state                  (state_q),
    .ctl_pres_start         (ctl_pres_start),
    .pres_ctl_done          (pres_ctl_done),
    .ctl_pres_release_valid (ctl_pres_release_valid),
    .sync_est_release_valid (sync_est_release_valid),
    .held                   (held_q),
    .est_sched_release_valid(est_sched_release_valid)
);
