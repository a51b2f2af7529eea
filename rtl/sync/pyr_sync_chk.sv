// Assertions on the ports and job control of pyr_sync.
module pyr_sync_chk
  import pyr_pkg::*;
  import pyr_sync_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     regs_dp_clear,
    input logic                     sched_sync_job_valid,
    input logic                     sched_sync_job_ready,
    input job_desc_t                sched_sync_job_desc,
    input logic                     sync_bmem_rd_valid,
    input logic                     sync_bmem_rd_ready,
    input bmem_read_t               sync_bmem_rd_req,
    input logic                     sync_est_job_valid,
    input logic                     sync_est_job_ready,
    input job_desc_t                sync_est_job_desc,
    input sync_result_t             sync_est_job_result,
    input starts_t                  sync_est_job_starts,
    input logic                     sync_est_release_valid,
    input logic                     sync_resamp_timing_valid,
    input logic signed  [TimeW-1:0] sync_resamp_timing_error,
    input logic                     sync_start,
    input logic                     comp_busy_q,
    input logic                     comp_bank_q,
    input logic         [      1:0] load_bank_full,
    input logic                     decide_sync_valid
);

  // A job is searched in 16 passes of 96 reads, then scanned and fitted in about 100 cycles.
  localparam int unsigned ComputeBound = NumPasses * RegionLen + 200;

  // HANDSHAKES
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
    sched_sync_job_valid && !sched_sync_job_ready |=> sched_sync_job_valid
        && $stable(
      sched_sync_job_desc
  ));

  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
    sync_bmem_rd_valid && !sync_bmem_rd_ready |=> sync_bmem_rd_valid
        && $stable(
      sync_bmem_rd_req
  ));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
    sync_est_job_valid && !sync_est_job_ready |=> sync_est_job_valid
        && $stable(
      sync_est_job_desc
  ) && $stable(
      sync_est_job_result
  ) && $stable(
      sync_est_job_starts
  ));

  // The candidate starts of a job fit in its own window, with L from the descriptor (0 as 7).
  logic [TapsW:0] out_span;

  assign out_span = (sync_est_job_desc.num_taps == '0) ? (TapsW + 1)'(MaxSpan)
      : {sync_est_job_desc.num_taps, 1'b0};

  a_out_starts :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
    sync_est_job_valid |-> {1'b0, sync_est_job_starts} < (StartsW + 1)'(out_span));

  // RELEASE AND TIMING
  a_release_no_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    sync_est_release_valid |-> sync_est_job_valid && sync_est_job_result.no_burst);

  a_timing_good :
  assert property (@(posedge clk) disable iff (!rst_n)
    sync_resamp_timing_valid |-> sync_est_job_valid && !sync_est_job_result.no_burst
        && !sync_est_job_result.ambiguous
        && (sync_resamp_timing_error == sync_est_job_result.timing));

  a_pulse_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    sync_est_release_valid || sync_resamp_timing_valid |=> !sync_est_release_valid
        && !sync_resamp_timing_valid);

  // JOB CONTROL
  a_start_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    sync_start |-> !comp_busy_q && load_bank_full[comp_bank_q]);

  a_busy_full :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
    comp_busy_q |-> load_bank_full[comp_bank_q]);

  logic [15:0] compute_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compute_cycles_q <= '0;
    end else if (regs_dp_clear || !comp_busy_q || decide_sync_valid) begin
      compute_cycles_q <= '0;
    end else begin
      compute_cycles_q <= compute_cycles_q + 1'b1;
    end
  end

  a_compute_bound :
  assert property (@(posedge clk) disable iff (!rst_n) compute_cycles_q <= 16'(ComputeBound));

  // IN RESET
  // Checked from the second edge of a reset, when every flop has taken it.
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !sched_sync_job_ready && !sync_bmem_rd_valid && !sync_est_job_valid &&
      !sync_est_release_valid && !sync_resamp_timing_valid);

endmodule

bind pyr_sync pyr_sync_chk u_pyr_sync_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .regs_dp_clear           (regs_dp_clear),
    .sched_sync_job_valid    (sched_sync_job_valid),
    .sched_sync_job_ready    (sched_sync_job_ready),
    .sched_sync_job_desc     (sched_sync_job_desc),
    .sync_bmem_rd_valid      (sync_bmem_rd_valid),
    .sync_bmem_rd_ready      (sync_bmem_rd_ready),
    .sync_bmem_rd_req        (sync_bmem_rd_req),
    .sync_est_job_valid      (sync_est_job_valid),
    .sync_est_job_ready      (sync_est_job_ready),
    .sync_est_job_desc       (sync_est_job_desc),
    .sync_est_job_result     (sync_est_job_result),
    .sync_est_job_starts     (sync_est_job_starts),
    .sync_est_release_valid  (sync_est_release_valid),
    .sync_resamp_timing_valid(sync_resamp_timing_valid),
    .sync_resamp_timing_error(sync_resamp_timing.error),
    .sync_start              (sync_start),
    .comp_busy_q             (comp_busy_q),
    .comp_bank_q             (comp_bank_q),
    .load_bank_full          (load_bank_full),
    .decide_sync_valid       (decide_sync_valid)
);
