// Testbench of the sync unit, alone or ahead of the channel estimator.
module tb_sync
  import pyr_pkg::*;
#(
    parameter int unsigned NumAnt  = 4,
    parameter bit          WithEst = 1'b0  // rates after the estimator's presence decision
);

  localparam int unsigned MaxCats = 16;
  localparam int unsigned MaxEvents = 512;
  localparam int unsigned NumRegions = 70;
  localparam int unsigned BufLen = 512;
  localparam int unsigned CycleBudget = 4000;

  // PLUSARGS
  string casedir;
  int    bmem_ready_pct;
  int    bmem_latency;
  int    out_ready_pct;
  int    job_gap_max;
  int    timeout_cycles;

  // CLOCK AND RESET
  logic  clk;
  logic  rst_n = 1'b1;  // falls at time 0, so a random start state sees a reset edge
  logic  regs_dp_clear;
  longint cycle;

  initial clk = 1'b0;
  always #1 clk = !clk;

  always_ff @(posedge clk) cycle <= cycle + 1;

  // DUT
  global_config_t                                            cfg;
  logic             [1:0][      NumTsc-1:0][MidambleLen-1:0] midambles;
  logic             [1:0][LayoutFields-1:0][            7:0] layout;
  logic             [1:0][       TapsW-1:0]                  num_taps;
  logic                                                      job_valid;
  logic                                                      job_ready;
  job_desc_t                                                 job_desc;
  logic                                                      rd_valid;
  logic                                                      rd_ready;
  bmem_read_t                                                rd_req;
  logic                                                      resp_valid;
  ant_iq_t                                                   resp_data;
  logic                                                      est_valid;
  logic                                                      est_ready;
  job_desc_t                                                 est_desc;
  sync_result_t                                              est_result;
  logic             [     StartsW-1:0]                       est_starts;
  logic                                                      release_valid;
  region_t                                                   release_region;
  logic                                                      timing_valid;
  timing_estimate_t                                          timing;

  pyr_sync #(
      .NumAnt(NumAnt)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_dp_clear           (regs_dp_clear),
      .regs_sync_cfg           (cfg),
      .regs_sync_midambles     (midambles),
      .regs_sync_layout        (layout),
      .regs_sync_num_taps      (num_taps),
      .sched_sync_job_valid    (job_valid),
      .sched_sync_job_ready    (job_ready),
      .sched_sync_job_desc     (job_desc),
      .sync_bmem_rd_valid      (rd_valid),
      .sync_bmem_rd_ready      (rd_ready),
      .sync_bmem_rd_req        (rd_req),
      .bmem_sync_rd_valid      (resp_valid),
      .bmem_sync_rd_data       (resp_data),
      .sync_est_job_valid      (est_valid),
      .sync_est_job_ready      (est_ready),
      .sync_est_job_desc       (est_desc),
      .sync_est_job_result     (est_result),
      .sync_est_job_starts     (est_starts),
      .sync_est_release_valid  (release_valid),
      .sync_est_release_region (release_region),
      .sync_resamp_timing_valid(timing_valid),
      .sync_resamp_timing      (timing)
  );

  // CASE DATA
  int                        num_jobs;
  int                        num_cats;
  int                        num_events;
  int                        cat_kind     [  MaxCats];
  int                        cat_threshold[  MaxCats];
  string                     cat_name     [  MaxCats];
  int                        ev_job       [MaxEvents];
  int                        ev_delay     [MaxEvents];
  int                        ev_kind      [MaxEvents];
  int                        ev_length    [MaxEvents];

  job_desc_t                 job_descs    [       ];
  int                        job_cat      [       ];
  int                        seg_start    [       ];
  int                        seg_len      [       ];
  logic      [MaxAnt*24-1:0] seg_data     [        ]  [];

  // expected: no_burst, ambiguous, modulation, tsc, mid_start, timing, energies, truth,
  // final flags and the lags the LS window must hold
  int                        exp_no_burst [       ];
  int                        exp_ambiguous[       ];
  int                        exp_mod      [       ];
  int                        exp_tsc      [       ];
  int                        exp_mid      [       ];
  int                        exp_timing   [       ];
  logic      [         63:0] exp_peak     [       ];
  logic      [         63:0] exp_region   [       ];
  int                        truth_present[       ];
  int                        truth_mod    [       ];
  int                        truth_tsc    [       ];
  int                        truth_timing [       ];
  int                        exp_final_nb [       ];
  int                        exp_final_amb[       ];
  int                        chan_first   [       ];
  int                        chan_last    [       ];
  int                        exp_starts   [       ];
  int                        exp_final_mid[       ];

  task automatic read_case();
    int fd;
    int n;
    int idx;
    int val[16];
    string name;
    logic [63:0] h0;
    logic [63:0] h1;
    logic [MaxAnt*24-1:0] word;

    fd = $fopen({casedir, "/config.txt"}, "r");
    if (fd == 0) $fatal(1, "no config.txt in %s", casedir);
    n = $fscanf(fd, "%d %d %d %d %d", num_jobs, val[0], val[1], num_cats, num_events);
    cfg = '0;
    cfg.noburst_ratio = 8'(val[0]);
    cfg.ambiguity_ratio = 8'(val[1]);
    layout = '0;
    for (int b = 0; b < 2; b++) begin
      n = $fscanf(fd, "%d %d", val[0], val[1]);
      layout[b][2] = 8'(val[0]);
      num_taps[b] = TapsW'(val[1]);
      for (int t = 0; t < NumTsc; t++) begin
        n = $fscanf(fd, "%h", h0);
        midambles[b][t] = h0[MidambleLen-1:0];
      end
    end
    for (int c = 0; c < num_cats; c++) begin
      n = $fscanf(fd, "%d %d %s", cat_kind[c], cat_threshold[c], name);
      cat_name[c] = name;
    end
    for (int e = 0; e < num_events; e++) begin
      n = $fscanf(fd, "%d %d %d %d", ev_job[e], ev_delay[e], ev_kind[e], ev_length[e]);
    end
    $fclose(fd);

    job_descs = new[num_jobs];
    job_cat = new[num_jobs];
    seg_start = new[num_jobs];
    seg_len = new[num_jobs];
    seg_data = new[num_jobs];
    fd = $fopen({casedir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "no jobs.txt in %s", casedir);
    for (int j = 0; j < num_jobs; j++) begin
      job_desc_t d;
      n = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d",
          idx,
          val[0],
          val[1],
          val[2],
          val[3],
          val[4],
          val[5],
          val[6],
          val[7],
          val[8],
          val[9]
      );
      if (n != 11 || idx != j) $fatal(1, "jobs.txt: bad header of job %0d", j);
      d = '0;
      d.carrier = CarrierW'(val[0]);
      d.frame = FrameW'(val[1]);
      d.slot = SlotW'(val[2]);
      d.region.buffer = val[3][0];
      d.region.carrier = CarrierW'(val[0]);
      d.nominal = WinAddrW'(val[4]);
      d.half_sample = val[5][0];
      d.table_bank = val[6][0];
      d.length = WinAddrW'(376);
      d.num_taps = num_taps[val[6][0]];
      d.timestamp = 64'(j) * 64'd1000003;
      job_descs[j] = d;
      job_cat[j] = val[7];
      seg_start[j] = val[8];
      seg_len[j] = val[9];
      seg_data[j] = new[val[9]];
      for (int s = 0; s < val[9]; s++) begin
        n = $fscanf(fd, "%h", word);
        seg_data[j][s] = word;
      end
    end
    $fclose(fd);

    exp_no_burst = new[num_jobs];
    exp_ambiguous = new[num_jobs];
    exp_mod = new[num_jobs];
    exp_tsc = new[num_jobs];
    exp_mid = new[num_jobs];
    exp_timing = new[num_jobs];
    exp_peak = new[num_jobs];
    exp_region = new[num_jobs];
    truth_present = new[num_jobs];
    truth_mod = new[num_jobs];
    truth_tsc = new[num_jobs];
    truth_timing = new[num_jobs];
    exp_final_nb = new[num_jobs];
    exp_final_amb = new[num_jobs];
    chan_first = new[num_jobs];
    chan_last = new[num_jobs];
    exp_starts = new[num_jobs];
    exp_final_mid = new[num_jobs];
    fd = $fopen({casedir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "no expect.txt in %s", casedir);
    for (int j = 0; j < num_jobs; j++) begin
      n = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %h %h %d %d %d %d %d %d %d %d %d %d",
          idx,
          exp_no_burst[j],
          exp_ambiguous[j],
          exp_mod[j],
          exp_tsc[j],
          exp_mid[j],
          exp_timing[j],
          h0,
          h1,
          truth_present[j],
          truth_mod[j],
          truth_tsc[j],
          truth_timing[j],
          exp_final_nb[j],
          exp_final_amb[j],
          chan_first[j],
          chan_last[j],
          exp_starts[j],
          exp_final_mid[j]
      );
      if (n != 19 || idx != j) $fatal(1, "expect.txt: bad line for job %0d", j);
      exp_peak[j]   = h0;
      exp_region[j] = h1;
    end
    $fclose(fd);
  endtask

  // BURST MEMORY MODEL
  // Each job owns one region. Reads return after a fixed latency in request order, and
  // requests wait for a random ready. Responses in flight die with either reset.
  localparam int unsigned PoisonSeed = 32'h5a5a_1234;

  logic [MaxAnt*24-1:0] bmem[NumRegions][BufLen];

  function automatic logic [MaxAnt*24-1:0] poison(int region, int addr);
    logic [31:0] x;
    x = 32'(region * 7919 + addr * 104729) ^ PoisonSeed;
    return {3{x[31:0]}};
  endfunction

  task automatic fill_region(int j);
    int region;
    region = (j % NumRegions);
    for (int a = 0; a < BufLen; a++) bmem[region][a] = poison(region, a);
    for (int s = 0; s < seg_len[j]; s++) begin
      bmem[region][(seg_start[j]+s)%BufLen] = seg_data[j][s];
    end
  endtask

  typedef struct {
    longint due;
    logic [MaxAnt*24-1:0] data;
  } resp_t;

  resp_t resp_queue[$];
  int    bmem_reads;
  int    bmem_stale;

  always_ff @(posedge clk) begin
    rd_ready <= ($urandom_range(99) < bmem_ready_pct);
  end

  always @(posedge clk) begin
    if (!rst_n || regs_dp_clear) begin
      resp_queue.delete();
    end else if (rd_valid && rd_ready) begin
      resp_t r;
      int region;
      region = int'(rd_req.region.buffer) * 35 + int'(rd_req.region.carrier);
      r.due  = cycle + bmem_latency;
      r.data = bmem[region][rd_req.addr];
      resp_queue.push_back(r);
      bmem_reads++;
    end
  end

  always @(posedge clk) begin
    resp_valid <= 1'b0;
    if (rst_n && !regs_dp_clear && resp_queue.size() > 0 && resp_queue[0].due <= cycle) begin
      resp_t r;
      r = resp_queue.pop_front();
      resp_valid <= 1'b1;
      for (int a = 0; a < MaxAnt; a++) begin
        resp_data[a] <= (a < NumAnt) ? iq_t'(r.data[a*24+:24]) : '0;
      end
    end
  end

  // The channel estimator reads through a second port of the same model.
  logic    est_rd_valid;
  logic    est_rd_ready;
  bmem_read_t est_rd_req;
  logic    est_resp_valid;
  ant_iq_t est_resp_data;
  resp_t   est_resp_queue[$];

  always_ff @(posedge clk) begin
    est_rd_ready <= ($urandom_range(99) < bmem_ready_pct);
  end

  always @(posedge clk) begin
    if (!rst_n || regs_dp_clear) begin
      est_resp_queue.delete();
    end else if (est_rd_valid && est_rd_ready) begin
      resp_t r;
      int region;
      region = int'(est_rd_req.region.buffer) * 35 + int'(est_rd_req.region.carrier);
      r.due  = cycle + bmem_latency;
      r.data = bmem[region][est_rd_req.addr];
      est_resp_queue.push_back(r);
      bmem_reads++;
    end
  end

  always @(posedge clk) begin
    est_resp_valid <= 1'b0;
    if (rst_n && !regs_dp_clear && est_resp_queue.size() > 0 && est_resp_queue[0].due <= cycle) begin
      resp_t r;
      r = est_resp_queue.pop_front();
      est_resp_valid <= 1'b1;
      for (int a = 0; a < MaxAnt; a++) begin
        est_resp_data[a] <= (a < NumAnt) ? iq_t'(r.data[a*24+:24]) : '0;
      end
    end
  end

  // PSEUDO-INVERSE MEMORY
  logic [    PinvW-1:0] pinv_mem     [4096];
  logic                 pinv_rd_en;
  logic [PinvAddrW-1:0] pinv_rd_addr;
  logic [    PinvW-1:0] pinv_rd_data;

  always @(posedge clk) begin
    if (pinv_rd_en) pinv_rd_data <= pinv_mem[pinv_rd_addr];
  end

  // CHANNEL ESTIMATOR
  logic           fin_valid;
  logic           fin_ready;
  job_desc_t      fin_desc;
  sync_result_t   fin_result;
  chan_result_t   fin_chan;
  logic           fin_freq_valid;
  freq_estimate_t fin_freq;
  logic           sched_release_valid;
  region_t        sched_release_region;

  if (WithEst) begin : g_est
    pyr_chanest #(
        .NumAnt(NumAnt)
    ) u_est (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .regs_dp_clear           (regs_dp_clear),
        .regs_est_cfg            (cfg),
        .regs_est_midambles      (midambles),
        .est_regs_pinv_rd_en     (pinv_rd_en),
        .est_regs_pinv_rd_addr   (pinv_rd_addr),
        .regs_est_pinv_rd_data   (pinv_rd_data),
        .sync_est_job_valid      (est_valid),
        .sync_est_job_ready      (est_ready),
        .sync_est_job_desc       (est_desc),
        .sync_est_job_sync       (est_result),
        .sync_est_job_starts     (est_starts),
        .est_bmem_rd_valid       (est_rd_valid),
        .est_bmem_rd_ready       (est_rd_ready),
        .est_bmem_rd_req         (est_rd_req),
        .bmem_est_rd_valid       (est_resp_valid),
        .bmem_est_rd_data        (est_resp_data),
        .est_load_job_valid      (fin_valid),
        .est_load_job_ready      (fin_ready),
        .est_load_job_desc       (fin_desc),
        .est_load_job_sync       (fin_result),
        .est_load_job_chan       (fin_chan),
        .est_nco_freq_valid      (fin_freq_valid),
        .est_nco_freq            (fin_freq),
        .sync_est_release_valid  (release_valid),
        .sync_est_release_region (release_region),
        .est_sched_release_valid (sched_release_valid),
        .est_sched_release_region(sched_release_region)
    );
    assign fin_ready = out_ready;
  end else begin : g_sync_alone
    assign fin_valid            = 1'b0;
    assign fin_desc             = '0;
    assign fin_result           = '0;
    assign fin_chan             = '0;
    assign fin_freq_valid       = 1'b0;
    assign fin_freq             = '0;
    assign est_ready            = out_ready;
    assign pinv_rd_en           = 1'b0;
    assign pinv_rd_addr         = '0;
    assign est_rd_valid         = 1'b0;
    assign est_rd_req           = '0;
    assign sched_release_valid  = 1'b0;
    assign sched_release_region = '0;
  end

  // SCOREBOARD STATE
  int     checks;
  int     errors;
  int     next_present;  // next job the driver offers
  int     next_output;  // next job expected at the output
  longint accept_cycle                                    [];
  longint valid_cycle                                     [];
  longint take_cycle                                      [];
  int     release_seen                                    [];
  int     timing_seen                                     [];
  int     dropped                                         [];
  int     outputs;
  int     max_service;
  int     max_idle_latency;
  longint last_take;
  longint first_take;

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  task automatic check_int(string what, int job, longint got, longint want);
    checks++;
    if (got != want) begin
      fail($sformatf("job %0d: %s is %0d, expected %0d", job, what, got, want));
    end
  endtask

  // JOB DRIVER
  int gap;

  always @(posedge clk) begin
    if (!rst_n || regs_dp_clear) begin
      job_valid <= 1'b0;
    end else if (job_valid && job_ready) begin
      accept_cycle[next_present] = cycle;
      next_present++;
      job_valid <= 1'b0;
      gap = $urandom_range(job_gap_max);
    end else if (!job_valid && next_present < num_jobs) begin
      if (gap > 0) begin
        gap--;
      end else begin
        fill_region(next_present);
        job_desc  <= job_descs[next_present];
        job_valid <= 1'b1;
      end
    end
  end

  // OUTPUT MONITOR
  logic out_ready;

  always_ff @(posedge clk) begin
    out_ready <= ($urandom_range(99) < out_ready_pct);
  end

  int rate_total[MaxCats];
  int rate_good[MaxCats];
  int rate_miss[MaxCats];
  int rate_flag[MaxCats];
  int rate_clean[MaxCats];
  int rate_modtsc[MaxCats];
  int cat_permille[MaxCats];

  task automatic score_rates(int j, sync_result_t result);
    int c;
    int err;
    c = job_cat[j];
    rate_total[c]++;
    if (result.no_burst) rate_miss[c]++;
    if (result.ambiguous) rate_flag[c]++;
    if (!result.ambiguous && !result.no_burst) rate_clean[c]++;
    if (!result.no_burst && (int'(result.modulation) == truth_mod[j]) &&
        (int'(result.tsc) == truth_tsc[j])) begin
      rate_modtsc[c]++;
    end
    err = int'(result.timing) - truth_timing[j];
    if (!result.no_burst && (err <= 128) && (err >= -128) &&
        (int'(result.modulation) == truth_mod[j]) && (int'(result.tsc) == truth_tsc[j])) begin
      rate_good[c]++;
    end
  endtask

  // LS WINDOW AGAINST THE CHANNEL
  // The window start comes back from the estimator's mid_start, and the window must cover the
  // lags the generator gives for the channel. A burst whose modulation or TSC is wrong was
  // fitted with another training sequence, so its window is counted apart and not judged.
  int win_checked;
  int win_missed;
  int win_unjudged;

  task automatic check_window(int j, sync_result_t result);
    int bank;
    int span;
    int start;
    if (int'(result.modulation) != truth_mod[j] || int'(result.tsc) != truth_tsc[j]) begin
      win_unjudged++;
      return;
    end
    bank  = int'(job_descs[j].table_bank);
    span  = (num_taps[bank] == 0) ? 14 : 2 * int'(num_taps[bank]);
    start = (int'(result.mid_start) - int'(job_descs[j].nominal) - 2 * int'(layout[bank][2]) + 18 -
             (span - 2)) & (BufLen - 1);
    win_checked++;
    checks++;
    if (start > chan_first[j] || start + span - 1 < chan_last[j]) begin
      win_missed++;
      if (win_missed <= 20) begin
        $display("LS window miss: job %0d, lags %0d to %0d, channel lags %0d to %0d, modulation %0d",
                 j, start, start + span - 1, chan_first[j], chan_last[j], truth_mod[j]);
      end
    end
  endtask

  task automatic check_output(int j);
    check_int("carrier", j, est_desc.carrier, job_descs[j].carrier);
    check_int("frame", j, est_desc.frame, job_descs[j].frame);
    check_int("timestamp", j, est_desc.timestamp, job_descs[j].timestamp);
    check_int("no_burst", j, est_result.no_burst, exp_no_burst[j]);
    check_int("ambiguous", j, est_result.ambiguous, exp_ambiguous[j]);
    check_int("modulation", j, est_result.modulation, exp_mod[j]);
    check_int("tsc", j, est_result.tsc, exp_tsc[j]);
    check_int("mid_start", j, est_result.mid_start, exp_mid[j]);
    check_int("starts", j, est_starts, exp_starts[j]);
    check_int("timing", j, est_result.timing, exp_timing[j]);
    check_int("peak_energy", j, est_result.peak_energy, exp_peak[j]);
    check_int("region_energy", j, est_result.region_energy, exp_region[j]);
    check_int("release pulses", j, release_seen[j], exp_no_burst[j]);
    check_int("timing pulses", j, timing_seen[j], !exp_no_burst[j] && !exp_ambiguous[j]);
    if (chan_first[j] >= 0 && !WithEst) fail($sformatf("job %0d: the window check needs the estimator", j));
    if (!WithEst) score_rates(j, est_result);
  endtask

  // FINAL OUTPUT MONITOR
  // Behind the estimator the sync result goes on unchanged but for the two flags of a job
  // found empty, and the releases of sync and estimator come out one at a time.
  int next_final;
  int final_outputs;
  int released[];
  int final_rejects;

  task automatic check_final(int j);
    check_int("final carrier", j, fin_desc.carrier, job_descs[j].carrier);
    check_int("final timestamp", j, fin_desc.timestamp, job_descs[j].timestamp);
    check_int("final no_burst", j, fin_result.no_burst, exp_final_nb[j]);
    check_int("final ambiguous", j, fin_result.ambiguous, exp_final_amb[j]);
    check_int("final modulation", j, fin_result.modulation, exp_mod[j]);
    check_int("final tsc", j, fin_result.tsc, exp_tsc[j]);
    check_int("final mid_start", j, fin_result.mid_start, exp_final_mid[j]);
    check_int("final timing", j, fin_result.timing, exp_timing[j]);
    check_int("final peak_energy", j, fin_result.peak_energy, exp_peak[j]);
    if (exp_final_nb[j] && !exp_no_burst[j]) final_rejects++;
    if (chan_first[j] >= 0) check_window(j, fin_result);
    score_rates(j, fin_result);
  endtask

  if (WithEst) begin : g_final_monitor
    always @(posedge clk) begin
      if (rst_n && !regs_dp_clear) begin
        // A job found empty releases its region in its first output cycle, so the release
        // is matched before the output moves on.
        if (sched_release_valid) begin
          int match;
          match = -1;
          // A release held behind a sync release comes after the job has left.
          for (
              int j = (next_final > 0) ? next_final - 1 : 0; j < next_present && match < 0; j++
          ) begin
            if (exp_final_nb[j] && released[j] == 0 &&
                sched_release_region.buffer == job_descs[j].region.buffer &&
                sched_release_region.carrier == job_descs[j].region.carrier) begin
              match = j;
            end
          end
          checks++;
          if (match < 0) begin
            fail($sformatf(
                 "release of region %0d/%0d matches no job due for one",
                 sched_release_region.buffer,
                 sched_release_region.carrier
                 ));
          end else begin
            released[match]++;
          end
        end
        if (fin_valid && fin_ready) begin
          if (next_final >= next_output) begin
            fail("estimator output ahead of the sync output");
          end else begin
            check_final(next_final);
            final_outputs++;
            next_final++;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !regs_dp_clear) begin
      // Pulses belong to the job that enters the output register with them.
      if (release_valid || timing_valid) begin
        if (!est_valid || next_output >= num_jobs) begin
          fail("release or timing pulse without a job at the output");
        end else begin
          if (release_valid) begin
            release_seen[next_output]++;
            check_int("release buffer", next_output, release_region.buffer,
                      job_descs[next_output].region.buffer);
            check_int("release carrier", next_output, release_region.carrier,
                      job_descs[next_output].region.carrier);
          end
          if (timing_valid) begin
            timing_seen[next_output]++;
            check_int("timing carrier", next_output, timing.carrier,
                      job_descs[next_output].carrier);
            check_int("timing slot", next_output, timing.slot, job_descs[next_output].slot);
            check_int("timing frame", next_output, timing.frame, job_descs[next_output].frame);
            check_int("timing error", next_output, timing.error, exp_timing[next_output]);
          end
        end
      end
      if (est_valid && next_output < num_jobs && valid_cycle[next_output] < 0) begin
        longint service;
        longint from;
        valid_cycle[next_output] = cycle;
        from = (accept_cycle[next_output] > last_take) ? accept_cycle[next_output] : last_take;
        service = cycle - from;
        if (service > max_service) max_service = int'(service);
        if (accept_cycle[next_output] >= last_take && service > max_idle_latency) begin
          max_idle_latency = int'(service);
        end
        checks++;
        if (service > CycleBudget) begin
          fail($sformatf("job %0d: %0d cycles, more than %0d", next_output, service, CycleBudget));
        end
      end
      if (est_valid && est_ready) begin
        if (next_output >= num_jobs || accept_cycle[next_output] < 0) begin
          fail("output with no job outstanding");
        end else begin
          check_output(next_output);
          take_cycle[next_output] = cycle;
          if (first_take < 0) first_take = cycle;
          last_take = cycle;
          outputs++;
          next_output++;
        end
      end
    end
  end

  // RESETS IN MID-JOB
  // Every job accepted and not yet output when a reset hits is dropped, and the driver
  // offers the next job from the first cycle after the reset.
  task automatic apply_reset(int kind, int length);
    @(negedge clk);
    if (kind == 0) begin
      regs_dp_clear = 1'b1;
      repeat (2) @(negedge clk);
      regs_dp_clear = 1'b0;
    end else begin
      rst_n = 1'b0;
      repeat (length) @(negedge clk);
      rst_n = 1'b1;
    end
    for (int j = (WithEst ? next_final : next_output); j < next_present; j++) dropped[j] = 1;
    next_output = next_present;
    next_final = next_present;
    last_take = cycle;
    gap = 0;
  endtask

  int resets_done;
  bit case_loaded;

  initial begin
    resets_done = 0;
    wait (case_loaded);
    for (int e = 0; e < num_events; e++) begin
      wait (next_present > ev_job[e]);
      repeat (ev_delay[e]) @(posedge clk);
      apply_reset(ev_kind[e], ev_length[e]);
      resets_done++;
    end
  end

  // While rst_n is low every valid and ready output must be low.
  always @(posedge clk) begin
    if (!rst_n) begin
      checks++;
      if (job_ready || est_valid || rd_valid || release_valid || timing_valid || fin_valid ||
          est_rd_valid || sched_release_valid || fin_freq_valid) begin
        fail($sformatf(
             "a valid or ready output is high in reset: %b%b%b%b%b %b%b%b%b",
             job_ready,
             est_valid,
             rd_valid,
             release_valid,
             timing_valid,
             fin_valid,
             est_rd_valid,
             sched_release_valid,
             fin_freq_valid
             ));
      end
    end
  end

  // MAIN
  initial begin
    if (!$value$plusargs("casedir=%s", casedir)) casedir = ".";
    if (!$value$plusargs("bmem_ready_pct=%d", bmem_ready_pct)) bmem_ready_pct = 70;
    if (!$value$plusargs("bmem_latency=%d", bmem_latency)) bmem_latency = 3;
    if (!$value$plusargs("out_ready_pct=%d", out_ready_pct)) out_ready_pct = 60;
    if (!$value$plusargs("job_gap_max=%d", job_gap_max)) job_gap_max = 40;
    if (!$value$plusargs("timeout_cycles=%d", timeout_cycles)) timeout_cycles = 0;
    read_case();
    if (WithEst) $readmemh({casedir, "/pinv.hex"}, pinv_mem);
    case_loaded = 1'b1;
    released = new[num_jobs];
    next_final = 0;
    final_outputs = 0;
    final_rejects = 0;
    accept_cycle = new[num_jobs];
    valid_cycle = new[num_jobs];
    take_cycle = new[num_jobs];
    release_seen = new[num_jobs];
    timing_seen = new[num_jobs];
    dropped = new[num_jobs];
    foreach (accept_cycle[j]) begin
      accept_cycle[j] = -1;
      valid_cycle[j]  = -1;
      take_cycle[j]   = -1;
    end
    if (timeout_cycles == 0) timeout_cycles = 3000 * num_jobs + 10000;
    checks = 0;
    errors = 0;
    next_present = 0;
    next_output = 0;
    outputs = 0;
    max_service = 0;
    max_idle_latency = 0;
    win_checked = 0;
    win_missed = 0;
    win_unjudged = 0;
    last_take = 0;
    first_take = -1;
    gap = 0;
    cycle = 0;
    job_valid = 1'b0;
    regs_dp_clear = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    fork
      wait (next_output >= num_jobs && (!WithEst || next_final >= num_jobs) &&
            resets_done >= num_events);
      repeat (timeout_cycles) @(posedge clk);
    join_any
    repeat (20) @(posedge clk);
    finish_test();
  end

  task automatic finish_test();
    int dropped_count;
    int rate_fail;
    dropped_count = 0;
    foreach (dropped[j]) dropped_count += dropped[j];
    if (next_output < num_jobs) begin
      fail($sformatf("time-out: %0d of %0d jobs out", next_output, num_jobs));
    end
    if (outputs + dropped_count != num_jobs) begin
      fail($sformatf(
           "%0d outputs and %0d dropped jobs for %0d jobs", outputs, dropped_count, num_jobs));
    end
    if (WithEst) begin
      if (final_outputs + dropped_count != num_jobs) begin
        fail($sformatf(
             "%0d estimator outputs and %0d dropped jobs for %0d jobs",
             final_outputs,
             dropped_count,
             num_jobs
             ));
      end
      foreach (released[j]) begin
        if (!dropped[j]) check_int("releases", j, released[j], exp_final_nb[j]);
      end
      $display("found empty by the estimator: %0d jobs", final_rejects);
    end
    rate_fail = 0;
    for (int c = 0; c < num_cats; c++) begin
      int total;
      total = rate_total[c];
      if (total == 0) continue;
      cat_permille[c] = -1;
      case (cat_kind[c])
        1: cat_permille[c] = (1000 * rate_good[c]) / total;
        2: cat_permille[c] = (1000 * rate_miss[c]) / total;
        3: cat_permille[c] = (1000 * rate_flag[c]) / total;
        4: cat_permille[c] = (1000 * rate_clean[c]) / total;
        5: cat_permille[c] = (1000 * rate_modtsc[c]) / total;
        6: cat_permille[c] = (1000 * (total - rate_flag[c])) / total;
        default: cat_permille[c] = -1;
      endcase
      $display("rate %-50s %5d jobs  good %5d  mod/tsc %5d  no-burst %5d  ambiguous %5d%s",
               cat_name[c], total, rate_good[c], rate_modtsc[c], rate_miss[c], rate_flag[c],
               (cat_permille[c] >= 0) ? $sformatf
               ("  %0d.%0d%% (target %0d.%0d%%)", cat_permille[c] / 10, cat_permille[c] % 10,
                cat_threshold[c] / 10, cat_threshold[c] % 10) : "");
    end
    if (win_checked + win_unjudged > 0) begin
      $display("LS window: %0d of %0d bursts miss the channel, %0d not judged (modulation or TSC wrong)",
               win_missed, win_checked, win_unjudged);
    end
    $display("jobs %0d, out %0d, dropped %0d, resets %0d, burst-memory reads %0d", num_jobs,
             outputs, dropped_count, resets_done, bmem_reads);
    $display("cycles per job: longest %0d, longest from idle %0d, budget %0d", max_service,
             max_idle_latency, CycleBudget);
    if (outputs > 1 && first_take >= 0) begin
      $display("cycles between outputs: %0d on average", (last_take - first_take) / (outputs - 1));
    end
    // Rate targets are judged after every line above is out, since an error stops the run.
    for (int c = 0; c < num_cats; c++) begin
      if (rate_total[c] == 0 || cat_permille[c] < 0 || cat_threshold[c] == 0) continue;
      checks++;
      if (cat_permille[c] < cat_threshold[c]) rate_fail++;
    end
    if (checks == 0) fail("no checks ran");
    if (rate_fail > 0) begin
      $display("TEST FAILED %0d rate targets missed", rate_fail);
      fail($sformatf("%0d rate targets missed", rate_fail));
    end
    if (win_missed > 0) begin
      $display("TEST FAILED LS window misses the channel on %0d bursts", win_missed);
      fail($sformatf("LS window misses the channel on %0d bursts", win_missed));
    end
    if (errors == 0) begin
      $display("TEST PASSED %0d checks, %0d jobs, longest %0d cycles", checks, num_jobs,
               max_service);
    end else begin
      $display("TEST FAILED %0d errors in %0d checks", errors, checks);
    end
    $finish;
  endtask

endmodule
