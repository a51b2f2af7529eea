// Bound assertions for the job order queue and dispatch.
module pyr_sched_dispatch_chk
  import pyr_sched_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  regs_dp_clear,
    input logic [           1:0] push_count,
    input logic                  agc_disp_final_done,
    input logic                  fetch,
    input logic                  fetch_q,
    input logic [RegionIndexW:0] waiting_q,
    input logic [RegionIndexW:0] ready_q,
    input logic                  sched_sync_job_valid,
    input logic                  sched_sync_job_ready,
    input logic                  disp_agc_final_valid
);

  localparam int unsigned CountW = RegionIndexW + 1;

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   (32'(waiting_q) + 32'(ready_q) + 32'(push_count)) <= NumRegions)
  else $error("pyr_sched_dispatch: order queue overflow");

  a_final_needs_entry :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   agc_disp_final_done |-> disp_agc_final_valid)
  else $error("pyr_sched_dispatch: finalized an empty queue slot");

  a_fetch_needs_entry :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   fetch |-> (ready_q != CountW'(0)))
  else $error("pyr_sched_dispatch: fetched an unfinalized job");

  a_single_job :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   !(fetch_q && sched_sync_job_valid))
  else $error("pyr_sched_dispatch: job register overwritten");

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   (ready_q != CountW'(0)) && !sched_sync_job_valid && !fetch_q |-> fetch)
  else $error("pyr_sched_dispatch: finalized job not fetched");

  logic unused_ready;
  assign unused_ready = sched_sync_job_ready;

endmodule

bind pyr_sched_dispatch pyr_sched_dispatch_chk u_sched_dispatch_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .regs_dp_clear       (regs_dp_clear),
    .push_count          (push_count),
    .agc_disp_final_done (agc_disp_final_done),
    .fetch               (fetch),
    .fetch_q             (fetch_q),
    .waiting_q           (waiting_q),
    .ready_q             (ready_q),
    .sched_sync_job_valid(sched_sync_job_valid),
    .sched_sync_job_ready(sched_sync_job_ready),
    .disp_agc_final_valid(disp_agc_final_valid)
);
