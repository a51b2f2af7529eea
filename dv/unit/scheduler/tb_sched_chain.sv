module tb_sched_chain
  import pyr_pkg::*;
#(
    parameter int unsigned NumAnt = 1
);

  // The full input rate is one joined sample every 4 cycles in MON1 and every 11.9 in
  // MON4, so the run and its gaps scale with the build.
  localparam longint Scale = (NumAnt == 1) ? 1 : 3;
  localparam int NumUsed = 8;
  localparam longint RunCycles = 440_000 * Scale;
  localparam longint GapCycles = 6_000;
  localparam int NumGaps = 4;
  localparam longint GapStart[NumGaps] = '{
      40_000 * Scale,
      97_000 * Scale,
      171_000 * Scale,
      250_000 * Scale
  };
  localparam int MinJobsPerCarrier = 5;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cyc = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  // CHECK ACCOUNTING
  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%0d: %s", cyc, what);
    end
  endfunction

  // REGISTER BLOCK MODEL
  global_config_t                                        cfg;
  carrier_settings_t [NumCarriers-1:0]                   active = '0;
  carrier_settings_t [NumCarriers-1:0]                   shadow = '0;
  logic              [NumCarriers-1:0]                   pending = '0;
  logic                                                  commit_take;
  logic              [   CarrierW-1:0]                   commit_carrier;
  logic              [NumCarriers-1:0][FrameW+SlotW-1:0] frame_now;

  always @(posedge clk) begin
    if (commit_take) begin
      active[commit_carrier]  <= shadow[commit_carrier];
      pending[commit_carrier] <= 1'b0;
    end
  end

  // ANTENNA SOURCE
  // Valid is held high, so the channelizer takes a sample whenever it can, except in
  // the gaps, where the joined input stops.
  logic   [NumAnt-1:0] ant_valid;
  in_iq_t [NumAnt-1:0] ant_data;
  logic   [NumAnt-1:0] ant_ready;
  longint              accepted = 0;
  bit                  in_gap;

  always_comb begin
    in_gap = 1'b0;
    for (int n = 0; n < NumGaps; n++) begin
      if (cyc >= GapStart[n] && cyc < GapStart[n] + GapCycles) in_gap = 1'b1;
    end
  end

  assign ant_valid = {NumAnt{rst_n && !in_gap}};

  always @(posedge clk) begin
    if (!rst_n) begin
      ant_data <= '0;
    end else begin
      if (ant_valid[0] && ant_ready[0]) accepted++;
      for (int a = 0; a < int'(NumAnt); a++) begin
        if (ant_valid[a] && ant_ready[a]) begin
          ant_data[a].i <= InIqW'($urandom_range(0, 65535));
          ant_data[a].q <= InIqW'($urandom_range(0, 65535));
        end
      end
    end
  end

  // FRONT END
  logic          [     NumAnt-1:0]           unused_full;
  logic                                      unused_join_idle;
  logic          [ BankFrameW-1:0]           chan_sched_frame_count;
  logic          [     ProtoW-1:0]           unused_proto;
  logic                                      chan_strobe_valid;
  guard_strobe_t                             chan_strobe;
  logic                                      nco_strobe_valid;
  guard_strobe_t                             nco_strobe;
  logic                                      resamp_strobe_valid;
  guard_strobe_t                             resamp_strobe;
  logic                                      chan_nco_valid;
  carrier_word_t                             chan_nco_word;
  logic                                      nco_resamp_valid;
  carrier_word_t                             nco_resamp_word;
  logic          [NumCarriers-1:0][NcoW-1:0] nco_freq_now;
  logic                                      nco_late;
  logic                                      resamp_sched_valid;
  carrier_word_t                             resamp_sched_word;
  logic                                      resamp_late;

  pyr_channelizer #(
      .NumAnt(NumAnt)
  ) u_chan (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_dp_clear          (1'b0),
      .regs_dp_drain          (1'b0),
      .ant_chan_valid         (ant_valid),
      .ant_chan_data          (ant_data),
      .chan_ant_ready         (ant_ready),
      .chan_regs_ant_full     (unused_full),
      .chan_regs_join_idle    (unused_join_idle),
      .regs_chan_proto_wr_en  (1'b0),
      .regs_chan_proto_wr_addr('0),
      .regs_chan_proto_wr_data('0),
      .regs_chan_proto_rd_addr('0),
      .chan_regs_proto_rd_data(unused_proto),
      .regs_chan_settings     (active),
      .sched_chan_strobe_valid(chan_strobe_valid),
      .sched_chan_strobe      (chan_strobe),
      .chan_nco_valid         (chan_nco_valid),
      .chan_nco_word          (chan_nco_word),
      .chan_sched_frame_count (chan_sched_frame_count)
  );

  pyr_nco #(
      .NumAnt(NumAnt)
  ) u_nco (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_dp_clear         (1'b0),
      .regs_nco_settings     (active),
      .chan_nco_valid        (chan_nco_valid),
      .chan_nco_word         (chan_nco_word),
      .sched_nco_strobe_valid(nco_strobe_valid),
      .sched_nco_strobe      (nco_strobe),
      .est_nco_freq_valid    (1'b0),
      .est_nco_freq          ('0),
      .nco_resamp_valid      (nco_resamp_valid),
      .nco_resamp_word       (nco_resamp_word),
      .nco_freq_now          (nco_freq_now),
      .nco_regs_late         (nco_late)
  );

  pyr_resampler #(
      .NumAnt(NumAnt)
  ) u_resamp (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_dp_clear            (1'b0),
      .regs_resamp_config       (cfg),
      .nco_resamp_valid         (nco_resamp_valid),
      .nco_resamp_word          (nco_resamp_word),
      .sched_resamp_strobe_valid(resamp_strobe_valid),
      .sched_resamp_strobe      (resamp_strobe),
      .sync_resamp_timing_valid (1'b0),
      .sync_resamp_timing       ('0),
      .resamp_sched_valid       (resamp_sched_valid),
      .resamp_sched_word        (resamp_sched_word),
      .resamp_regs_late         (resamp_late)
  );

  // SCHEDULER
  // Every job is taken at once and its region given back in the next cycle.
  logic      job_valid;
  job_desc_t job_desc;
  logic      release_valid = 1'b0;
  region_t   release_region = '0;
  logic      unused_sync_ready;
  logic      unused_est_ready;
  logic      unused_load_ready;
  logic      unused_sync_valid;
  logic      unused_est_valid;
  logic      unused_load_valid;
  ant_iq_t   unused_sync_data;
  ant_iq_t   unused_est_data;
  ant_iq_t   unused_load_data;
  logic      unused_acquire;
  logic      unused_acquire_bank;
  logic      drop;
  logic      unused_clip;
  logic      unused_suppress;
  logic      unused_stall;
  logic      unused_stalled;

  pyr_scheduler #(
      .NumAnt(NumAnt)
  ) u_sched (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_dp_clear               (1'b0),
      .regs_dp_drain               (1'b0),
      .resamp_sched_valid          (resamp_sched_valid),
      .resamp_sched_word           (resamp_sched_word),
      .chan_sched_frame_count      (chan_sched_frame_count),
      .nco_sched_freq_now          (nco_freq_now),
      .regs_sched_cfg              (cfg),
      .regs_sched_active           (active),
      .regs_sched_shadow           (shadow),
      .regs_sched_commit_pending   (pending),
      .sched_regs_commit_take      (commit_take),
      .sched_regs_commit_carrier   (commit_carrier),
      .sched_regs_bank_acquire     (unused_acquire),
      .sched_regs_bank_acquire_bank(unused_acquire_bank),
      .sched_regs_frame_now        (frame_now),
      .sched_regs_drop             (drop),
      .sched_regs_clip             (unused_clip),
      .sched_regs_suppress         (unused_suppress),
      .sched_regs_stall            (unused_stall),
      .sched_regs_stalled          (unused_stalled),
      .sched_chan_strobe_valid     (chan_strobe_valid),
      .sched_chan_strobe           (chan_strobe),
      .sched_nco_strobe_valid      (nco_strobe_valid),
      .sched_nco_strobe            (nco_strobe),
      .sched_resamp_strobe_valid   (resamp_strobe_valid),
      .sched_resamp_strobe         (resamp_strobe),
      .sched_sync_job_valid        (job_valid),
      .sched_sync_job_ready        (1'b1),
      .sched_sync_job_desc         (job_desc),
      .sync_sched_release_valid    (1'b0),
      .sync_sched_release_region   ('0),
      .load_sched_release_valid    (release_valid),
      .load_sched_release_region   (release_region),
      .sync_bmem_rd_valid          (1'b0),
      .sync_bmem_rd_ready          (unused_sync_ready),
      .sync_bmem_rd_req            ('0),
      .bmem_sync_rd_valid          (unused_sync_valid),
      .bmem_sync_rd_data           (unused_sync_data),
      .est_bmem_rd_valid           (1'b0),
      .est_bmem_rd_ready           (unused_est_ready),
      .est_bmem_rd_req             ('0),
      .bmem_est_rd_valid           (unused_est_valid),
      .bmem_est_rd_data            (unused_est_data),
      .load_bmem_rd_valid          (1'b0),
      .load_bmem_rd_ready          (unused_load_ready),
      .load_bmem_rd_req            ('0),
      .bmem_load_rd_valid          (unused_load_valid),
      .bmem_load_rd_data           (unused_load_data)
  );

  // CARRIERS
  // Frame offsets in quarter symbols. Window sample 0 of slot g is output sample
  // floor((625 g + offset - 4 pre) / 2), and with the timing loop idle output n is
  // made from the word of bank frame floor(48 n / 65).
  int used_carrier[NumUsed] = '{0, 3, 9, 14, 20, 27, 31, 34};
  int used_offset [NumUsed] = '{100, 417, 1250, 2090, 2981, 3333, 4070, 4999};

  function automatic longint expected_timestamp(input job_desc_t desc);
    longint g;
    longint q_open;
    longint first;
    int offset;
    offset = -1;
    for (int n = 0; n < NumUsed; n++) begin
      if (used_carrier[n] == int'(desc.carrier)) offset = used_offset[n];
    end
    g = longint'(desc.frame) * 8 + longint'(desc.slot);
    q_open = 625 * g + offset - 4 * longint'(cfg.win_pre);
    first = q_open >>> 1;
    return 32 * ((48 * first) / 65) + 31;
  endfunction

  // JOBS
  int unsigned jobs_seen = 0;
  int unsigned carrier_jobs[NumCarriers];
  longint last_slot[NumCarriers];
  int unsigned drops_seen = 0;
  longint worst = 0;

  always @(posedge clk) begin
    release_valid <= 1'b0;
    if (rst_n && drop) drops_seen++;
    if (rst_n && job_valid) begin
      longint expected;
      longint diff;
      expected = expected_timestamp(job_desc);
      diff = longint'(job_desc.timestamp) - expected;
      if (diff > worst || -diff > worst) worst = (diff < 0) ? -diff : diff;
      jobs_seen++;
      carrier_jobs[job_desc.carrier]++;
      check(
          last_slot[job_desc.carrier] < 0 ||
            longint'(job_desc.frame) * 8 + longint'(job_desc.slot) == last_slot[job_desc.carrier] + 1,
          $sformatf(
          "carrier %0d: a slot is missing before frame %0d slot %0d",
          job_desc.carrier,
          job_desc.frame,
          job_desc.slot
          ));
      last_slot[job_desc.carrier] = longint'(job_desc.frame) * 8 + longint'(job_desc.slot);
      check(diff == 0, $sformatf(
            "carrier %0d frame %0d slot %0d: timestamp %0d, first window sample from the bank frame ending at %0d (%0d)",
            job_desc.carrier,
            job_desc.frame,
            job_desc.slot,
            job_desc.timestamp,
            expected,
            diff
            ));
      release_valid  <= 1'b1;
      release_region <= job_desc.region;
    end
  end

  // MAIN
  initial begin
    cfg                   = '0;
    cfg.enable            = 1'b1;
    cfg.num_taps_bank0    = 3'd7;
    cfg.num_taps_bank1    = 3'd7;
    cfg.agc_enable        = 1'b0;
    cfg.agc_step          = 4'd12;
    cfg.agc_target        = 8'd24;
    cfg.agc_fixed_gain    = GainW'(12);
    cfg.win_pre           = 5'd20;
    cfg.win_len           = 8'd188;
    cfg.guard_point       = QsymSlotW'(616);
    cfg.timing_gain_shift = 4'd2;
    cfg.timing_ramp_max   = 8'd4;
    rst_n <= 1'b0;
    for (int c = 0; c < NumCarriers; c++) begin
      carrier_jobs[c] = 0;
      last_slot[c] = -1;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Set-up commits before the first sample, frame numbers from 0
    for (int n = 0; n < NumUsed; n++) begin
      carrier_settings_t s;
      s              = '0;
      s.enable       = 1'b1;
      s.bin          = BinW'(3 + 7 * n);
      s.frame_offset = QsymW'(used_offset[n]);
      s.frame_number = '0;
      s.frame_load   = 1'b1;
      s.slot_mask    = '1;
      shadow[used_carrier[n]]  <= s;
      pending[used_carrier[n]] <= 1'b1;
    end
    wait (pending == '0);
    check(!$isunknown(active), "set-up commits not taken");

    wait (cyc >= RunCycles);
    for (int n = 0; n < NumUsed; n++) begin
      check(carrier_jobs[used_carrier[n]] >= MinJobsPerCarrier, $sformatf(
            "carrier %0d: %0d jobs, at least %0d expected",
            used_carrier[n],
            carrier_jobs[used_carrier[n]],
            MinJobsPerCarrier
            ));
    end
    check(drops_seen == 0, $sformatf("%0d windows dropped", drops_seen));
    $display("FIGURE %0d samples taken in %0d cycles, %0d jobs, largest timestamp error %0d",
             accepted, cyc, jobs_seen, worst);
    if (errors == 0) $display("TEST PASSED %0d checks, %0d jobs", checks, jobs_seen);
    else $display("TEST FAILED %0d of %0d checks", errors, checks);
    $finish;
  end

endmodule
