// Bound assertions for the scheduler: jobs, release tokens and region ownership.
module pyr_scheduler_chk
  import pyr_pkg::*;
  import pyr_sched_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            regs_dp_clear,
    input logic                                            sched_sync_job_valid,
    input logic                                            sched_sync_job_ready,
    input job_desc_t                                       sched_sync_job_desc,
    input logic                                            sync_sched_release_valid,
    input region_t                                         sync_sched_release_region,
    input logic                                            load_sched_release_valid,
    input region_t                                         load_sched_release_region,
    input logic                                            sync_bmem_rd_valid,
    input logic                                            sync_bmem_rd_ready,
    input bmem_read_t                                      sync_bmem_rd_req,
    input logic                                            est_bmem_rd_valid,
    input logic                                            est_bmem_rd_ready,
    input bmem_read_t                                      est_bmem_rd_req,
    input logic                                            load_bmem_rd_valid,
    input logic                                            load_bmem_rd_ready,
    input bmem_read_t                                      load_bmem_rd_req,
    input logic          [NumBuffers-1:0]                  sched_bmem_wr_valid,
    input logic          [  CarrierW-1:0]                  sched_bmem_wr_carrier,
    input logic          [NumBuffers-1:0][   WinAddrW-1:0] sched_bmem_wr_addr,
    input logic          [NumBuffers-1:0]                  win_disp_close_s7,
    input logic          [  CarrierW-1:0]                  win_disp_close_carrier_s7,
    input region_state_e [NumBuffers-1:0][NumCarriers-1:0] win_region_state,
    input logic          [RegionIndexW:0]                  disp_queue_count,
    input logic                                            sched_chan_strobe_valid,
    input guard_strobe_t                                   sched_chan_strobe,
    input logic                                            sched_nco_strobe_valid,
    input guard_strobe_t                                   sched_nco_strobe,
    input logic                                            sched_resamp_strobe_valid,
    input guard_strobe_t                                   sched_resamp_strobe
);

  // Protocol faults are counted. A test that provokes them on purpose sets
  // +sched_chk_expect_faults and reads the counters; otherwise each one is an error.
  int unsigned release_faults;
  int unsigned read_faults;
  int unsigned write_faults;
  bit          expect_faults;

  initial expect_faults = $test$plusargs("sched_chk_expect_faults");

  // JOB HANDSHAKE
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   sched_sync_job_valid && !sched_sync_job_ready |=> sched_sync_job_valid
                   && $stable(
      sched_sync_job_desc
  ))
  else $error("pyr_scheduler: job changed while stalled");

  a_job_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sched_sync_job_valid |-> (sched_sync_job_desc.region.carrier
                   == sched_sync_job_desc.carrier)
                   && (sched_sync_job_desc.region.buffer == sched_sync_job_desc.slot[0])
                   && (sched_sync_job_desc.carrier < CarrierW'(NumCarriers))
                   && (sched_sync_job_desc.length <= WinAddrW'(WinMaxSamples))
                   && (sched_sync_job_desc.guard_open <= sched_sync_job_desc.guard_close)
                   && (sched_sync_job_desc.guard_close <= sched_sync_job_desc.length)
                   && (sched_sync_job_desc.nominal < sched_sync_job_desc.length))
  else $error("pyr_scheduler: inconsistent job descriptor");

  // QUEUE AND STROBES
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   disp_queue_count <= (RegionIndexW + 1)'(NumRegions))
  else $error("pyr_scheduler: job queue over its depth");

  // Strobes of one cycle come from one word, so they name one carrier.
  a_strobe_carrier :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!sched_chan_strobe_valid || !sched_nco_strobe_valid
                    || (sched_chan_strobe.carrier == sched_nco_strobe.carrier))
                   && (!sched_chan_strobe_valid || !sched_resamp_strobe_valid
                       || (sched_chan_strobe.carrier == sched_resamp_strobe.carrier))
                   && (!sched_nco_strobe_valid || !sched_resamp_strobe_valid
                       || (sched_nco_strobe.carrier == sched_resamp_strobe.carrier)))
  else $error("pyr_scheduler: strobes of two carriers in one cycle");

  logic unused_strobe_fields;
  assign unused_strobe_fields = ^{sched_chan_strobe, sched_nco_strobe, sched_resamp_strobe};

  // REGION OWNERSHIP
  // An independent view of every region: free, capturing, closed and queued, or handed to the
  // back end with its job. Only the closed-and-handed state may be released, only a capturing
  // region written, and only a handed region read.
  typedef enum logic [1:0] {
    OWN_FREE,
    OWN_CAPTURE,
    OWN_QUEUED,
    OWN_HANDED
  } own_e;

  own_e own_q[NumBuffers][NumCarriers];
  logic job_fire;
  logic same_release;

  assign job_fire = sched_sync_job_valid && sched_sync_job_ready;
  assign same_release = sync_sched_release_valid && load_sched_release_valid
                     && (sync_sched_release_region == load_sched_release_region);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < NumBuffers; b++) begin
        for (int unsigned c = 0; c < NumCarriers; c++) begin
          own_q[b][c] <= OWN_FREE;
        end
      end
    end else if (regs_dp_clear) begin
      for (int unsigned b = 0; b < NumBuffers; b++) begin
        for (int unsigned c = 0; c < NumCarriers; c++) begin
          own_q[b][c] <= OWN_FREE;
        end
      end
    end else begin
      // Later assignments take priority: a write, then a handed job, then a release.
      if (sync_sched_release_valid) begin
        own_q[sync_sched_release_region.buffer][sync_sched_release_region.carrier] <= OWN_FREE;
      end
      if (load_sched_release_valid) begin
        own_q[load_sched_release_region.buffer][load_sched_release_region.carrier] <= OWN_FREE;
      end
      if (job_fire) begin
        own_q[sched_sync_job_desc.region.buffer][sched_sync_job_desc.region.carrier] <= OWN_HANDED;
      end
      for (int unsigned b = 0; b < NumBuffers; b++) begin
        if (sched_bmem_wr_valid[b]) begin
          own_q[b][sched_bmem_wr_carrier] <= win_disp_close_s7[b] ? OWN_QUEUED : OWN_CAPTURE;
        end
      end
    end
  end

  // FAULT COUNTS
  logic [1:0] write_bad;
  logic [1:0] release_bad;
  logic       read_bad;

  function automatic logic held(input region_t region);
    return own_q[region.buffer][region.carrier] == OWN_HANDED;
  endfunction

  // Writes: sample 0 opens a free region, later samples continue a capturing one, and a close
  // comes with its last write.
  always_comb begin
    for (int unsigned b = 0; b < NumBuffers; b++) begin
      own_e own;
      own = own_q[b][sched_bmem_wr_carrier];
      write_bad[b] = (sched_bmem_wr_valid[b] && !((own == OWN_CAPTURE)
                      || ((own == OWN_FREE) && (sched_bmem_wr_addr[b] == '0))))
                  || (win_disp_close_s7[b] && !(sched_bmem_wr_valid[b]
                      && (sched_bmem_wr_carrier == win_disp_close_carrier_s7)));
    end
  end

  // Releases: exactly once per job handed to the back end.
  assign release_bad[0] = sync_sched_release_valid && !held(sync_sched_release_region);
  assign release_bad[1] = load_sched_release_valid && (!held(
      load_sched_release_region
  ) || same_release);

  // Reads: only of a region whose job is with the back end.
  assign read_bad = (sync_bmem_rd_valid && sync_bmem_rd_ready && !held(
      sync_bmem_rd_req.region
  )) || (est_bmem_rd_valid && est_bmem_rd_ready && !held(
      est_bmem_rd_req.region
  )) || (load_bmem_rd_valid && load_bmem_rd_ready && !held(
      load_bmem_rd_req.region
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_faults   <= 0;
      release_faults <= 0;
      read_faults    <= 0;
    end else if (!regs_dp_clear) begin
      write_faults   <= write_faults + 32'(write_bad[0]) + 32'(write_bad[1]);
      release_faults <= release_faults + 32'(release_bad[0]) + 32'(release_bad[1]);
      read_faults    <= read_faults + 32'(read_bad);
    end
  end

  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) write_bad == '0)
  else if (!expect_faults) $error("pyr_scheduler: write or close of a region not capturing");

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) release_bad == '0)
  else if (!expect_faults) $error("pyr_scheduler: release of a region not held by the back end");

  a_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) !read_bad)
  else if (!expect_faults) $error("pyr_scheduler: read of a region not held by the back end");

  // The same rules against the design's own region state, in the one-expression form the
  // formal tools take.
  a_release_busy_sync :
  assert property (@(posedge clk) !rst_n || !sync_sched_release_valid
                   || (win_region_state[sync_sched_release_region.buffer]
                       [sync_sched_release_region.carrier] == REGION_BUSY))
  else if (!expect_faults) $error("pyr_scheduler: sync released a region that is not busy");

  a_release_busy_load :
  assert property (@(posedge clk) !rst_n || !load_sched_release_valid
                   || (win_region_state[load_sched_release_region.buffer]
                       [load_sched_release_region.carrier] == REGION_BUSY))
  else if (!expect_faults) $error("pyr_scheduler: loader released a region that is not busy");

  a_release_distinct :
  assert property (@(posedge clk) !rst_n || !same_release)
  else if (!expect_faults) $error("pyr_scheduler: one region released twice in a cycle");

  logic unused_addr;
  assign unused_addr = ^{sync_bmem_rd_req.addr, est_bmem_rd_req.addr, load_bmem_rd_req.addr};

  // A region written at s7 was open at s6, so it is still open or was closed by this write.
  for (genvar b = 0; b < NumBuffers; b++) begin : g_write
    a_write_not_busy :
    assert property (@(posedge clk) !rst_n || regs_dp_clear || !sched_bmem_wr_valid[b]
                     || (win_region_state[b][sched_bmem_wr_carrier] != REGION_BUSY)
                     || win_disp_close_s7[b])
    else if (!expect_faults) $error("pyr_scheduler: write to a busy region");
  end

endmodule

bind pyr_scheduler pyr_scheduler_chk u_scheduler_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .regs_dp_clear            (regs_dp_clear),
    .sched_sync_job_valid     (sched_sync_job_valid),
    .sched_sync_job_ready     (sched_sync_job_ready),
    .sched_sync_job_desc      (sched_sync_job_desc),
    .sync_sched_release_valid (sync_sched_release_valid),
    .sync_sched_release_region(sync_sched_release_region),
    .load_sched_release_valid (load_sched_release_valid),
    .load_sched_release_region(load_sched_release_region),
    .sync_bmem_rd_valid       (sync_bmem_rd_valid),
    .sync_bmem_rd_ready       (sync_bmem_rd_ready),
    .sync_bmem_rd_req         (sync_bmem_rd_req),
    .est_bmem_rd_valid        (est_bmem_rd_valid),
    .est_bmem_rd_ready        (est_bmem_rd_ready),
    .est_bmem_rd_req          (est_bmem_rd_req),
    .load_bmem_rd_valid       (load_bmem_rd_valid),
    .load_bmem_rd_ready       (load_bmem_rd_ready),
    .load_bmem_rd_req         (load_bmem_rd_req),
    .sched_bmem_wr_valid      (sched_bmem_wr_valid),
    .sched_bmem_wr_carrier    (sched_bmem_wr_carrier),
    .sched_bmem_wr_addr       (sched_bmem_wr_addr),
    .win_disp_close_s7        (win_disp_close_s7),
    .win_disp_close_carrier_s7(win_disp_close_carrier_s7),
    .win_region_state         (win_region_state),
    .disp_queue_count         (disp_queue_count),
    .sched_chan_strobe_valid  (sched_chan_strobe_valid),
    .sched_chan_strobe        (sched_chan_strobe),
    .sched_nco_strobe_valid   (sched_nco_strobe_valid),
    .sched_nco_strobe         (sched_nco_strobe),
    .sched_resamp_strobe_valid(sched_resamp_strobe_valid),
    .sched_resamp_strobe      (sched_resamp_strobe)
);
