// Bound assertions for the job order queue and dispatch.
module pyr_sched_dispatch_chk
  import pyr_pkg::*;
  import pyr_sched_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     regs_dp_clear,
    input logic    [           1:0] push_count,
    input logic                     agc_disp_final_done,
    input logic                     fetch,
    input logic                     fetch_q,
    input logic    [RegionIndexW:0] waiting_q,
    input logic    [RegionIndexW:0] ready_q,
    input logic                     sched_sync_job_valid,
    input logic                     sched_sync_job_ready,
    input logic                     disp_agc_final_valid,
    input logic    [NumBuffers-1:0] win_disp_close_s7,
    input logic    [  CarrierW-1:0] win_disp_close_carrier_s7,
    input region_t                  disp_agc_final_region,
    input region_t                  job_region,
    input logic    [  CarrierW-1:0] job_carrier,
    input logic    [RegionIndexW:0] disp_queue_count,
    input logic                     open_s8,
    input logic    [ FrameTagW-1:0] open_frame_lag_s8,
    input logic    [BankFrameW-1:0] open_frame_count_s8
);

  localparam int unsigned CountW = RegionIndexW + 1;

  // TIMESTAMP
  // Sample 0 of a window comes from a word of the frame being scanned or of one of the
  // two before, far inside the eight frames that the tag tells apart.
  a_frame_lag :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   open_s8 |-> open_frame_lag_s8 <= FrameTagW'(2))
  else
    $error(
        "pyr_sched_dispatch: window sample 0 from a word %0d frames behind the scan",
        open_frame_lag_s8
    );

  // A soft reset clears the whole front end with the count, so no word is older than it.
  a_frame_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   open_s8 |-> BankFrameW'(open_frame_lag_s8) <= open_frame_count_s8)
  else $error("pyr_sched_dispatch: window sample 0 from a frame before the reset");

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

  // CLOSE ORDER
  // Closed windows in close order, buffer A first when both close on one word. Jobs must leave
  // in this order, the finalizer must take them in it, and none may be lost or repeated.
  region_t closed_q    [$];
  logic    job_fire;
  region_t job_head;
  region_t final_head;
  int      in_register;

  assign job_fire = sched_sync_job_valid && sched_sync_job_ready;
  int final_index;

  assign in_register = int'(fetch_q) + int'(sched_sync_job_valid);
  assign final_index = in_register + int'(ready_q);

  always_comb begin
    job_head   = '0;
    final_head = '0;
    if (closed_q.size() > 0) begin
      job_head = closed_q[0];
    end
    if (closed_q.size() > final_index) begin
      final_head = closed_q[final_index];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q.delete();
    end else if (regs_dp_clear) begin
      closed_q.delete();
    end else begin
      if (job_fire && (closed_q.size() > 0)) begin
        void'(closed_q.pop_front());
      end
      if (win_disp_close_s7[0]) begin
        closed_q.push_back('{buffer: 1'b0, carrier: win_disp_close_carrier_s7});
      end
      if (win_disp_close_s7[1]) begin
        closed_q.push_back('{buffer: 1'b1, carrier: win_disp_close_carrier_s7});
      end
    end
  end

  p_job_in_close_order :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   sched_sync_job_valid |-> closed_q.size() > 0 && job_region == job_head
                   && job_carrier == job_head.carrier)
  else
    $error(
        "pyr_sched_dispatch: job for region %0d/%0d, next closed is %0d/%0d",
        job_region.buffer,
        job_region.carrier,
        job_head.buffer,
        job_head.carrier
    );

  p_final_in_close_order :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   disp_agc_final_valid |-> disp_agc_final_region == final_head)
  else $error("pyr_sched_dispatch: finalizer shown a window out of close order");

  p_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   closed_q.size() == int'(disp_queue_count) + in_register)
  else
    $error(
        "pyr_sched_dispatch: %0d windows closed and not dispatched, %0d held",
        closed_q.size(),
        int'(disp_queue_count) + in_register
    );

endmodule

bind pyr_sched_dispatch pyr_sched_dispatch_chk u_sched_dispatch_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .regs_dp_clear            (regs_dp_clear),
    .push_count               (push_count),
    .agc_disp_final_done      (agc_disp_final_done),
    .fetch                    (fetch),
    .fetch_q                  (fetch_q),
    .waiting_q                (waiting_q),
    .ready_q                  (ready_q),
    .sched_sync_job_valid     (sched_sync_job_valid),
    .sched_sync_job_ready     (sched_sync_job_ready),
    .disp_agc_final_valid     (disp_agc_final_valid),
    .win_disp_close_s7        (win_disp_close_s7),
    .win_disp_close_carrier_s7(win_disp_close_carrier_s7),
    .disp_agc_final_region    (disp_agc_final_region),
    .job_region               (sched_sync_job_desc.region),
    .job_carrier              (sched_sync_job_desc.carrier),
    .disp_queue_count         (disp_queue_count),
    .open_s8                  (open_s8),
    .open_frame_lag_s8        (open_frame_lag_s8),
    .open_frame_count_s8      (open_frame_count_s8)
);
