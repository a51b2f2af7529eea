module tb_chanest
  import pyr_pkg::*;
#(
    parameter int unsigned NumAnt = 4
);

  localparam int unsigned NumStreams = 2 * NumAnt;
  localparam int unsigned MaxJobs = 256;
  localparam int unsigned Buffer = 512;
  localparam int unsigned WordW = 2 * IqW * NumAnt;
  localparam int unsigned Budget = 4000;
  localparam int unsigned Timeout = 2_000_000;

  // CLOCK AND RESETS
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic regs_dp_clear = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  global_config_t                                              regs_est_cfg;
  logic           [          1:0][NumTsc-1:0][MidambleLen-1:0] regs_est_midambles;
  logic                                                        est_regs_pinv_rd_en;
  logic           [PinvAddrW-1:0]                              est_regs_pinv_rd_addr;
  logic           [    PinvW-1:0]                              regs_est_pinv_rd_data;
  logic                                                        sync_est_job_valid = 1'b0;
  logic                                                        sync_est_job_ready;
  job_desc_t                                                   sync_est_job_desc;
  sync_result_t                                                sync_est_job_sync;
  logic           [  StartsW-1:0]                              sync_est_job_starts;
  logic                                                        est_bmem_rd_valid;
  logic                                                        est_bmem_rd_ready = 1'b0;
  bmem_read_t                                                  est_bmem_rd_req;
  logic                                                        bmem_est_rd_valid = 1'b0;
  ant_iq_t                                                     bmem_est_rd_data;
  logic                                                        est_load_job_valid;
  logic                                                        est_load_job_ready = 1'b0;
  job_desc_t                                                   est_load_job_desc;
  sync_result_t                                                est_load_job_sync;
  chan_result_t                                                est_load_job_chan;
  logic                                                        est_nco_freq_valid;
  freq_estimate_t                                              est_nco_freq;
  logic                                                        sync_est_release_valid = 1'b0;
  region_t                                                     sync_est_release_region;
  logic                                                        est_sched_release_valid;
  region_t                                                     est_sched_release_region;

  pyr_chanest #(
      .NumAnt(NumAnt)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_dp_clear           (regs_dp_clear),
      .regs_est_cfg            (regs_est_cfg),
      .regs_est_midambles      (regs_est_midambles),
      .est_regs_pinv_rd_en     (est_regs_pinv_rd_en),
      .est_regs_pinv_rd_addr   (est_regs_pinv_rd_addr),
      .regs_est_pinv_rd_data   (regs_est_pinv_rd_data),
      .sync_est_job_valid      (sync_est_job_valid),
      .sync_est_job_ready      (sync_est_job_ready),
      .sync_est_job_desc       (sync_est_job_desc),
      .sync_est_job_sync       (sync_est_job_sync),
      .sync_est_job_starts     (sync_est_job_starts),
      .est_bmem_rd_valid       (est_bmem_rd_valid),
      .est_bmem_rd_ready       (est_bmem_rd_ready),
      .est_bmem_rd_req         (est_bmem_rd_req),
      .bmem_est_rd_valid       (bmem_est_rd_valid),
      .bmem_est_rd_data        (bmem_est_rd_data),
      .est_load_job_valid      (est_load_job_valid),
      .est_load_job_ready      (est_load_job_ready),
      .est_load_job_desc       (est_load_job_desc),
      .est_load_job_sync       (est_load_job_sync),
      .est_load_job_chan       (est_load_job_chan),
      .est_nco_freq_valid      (est_nco_freq_valid),
      .est_nco_freq            (est_nco_freq),
      .sync_est_release_valid  (sync_est_release_valid),
      .sync_est_release_region (sync_est_release_region),
      .est_sched_release_valid (est_sched_release_valid),
      .est_sched_release_region(est_sched_release_region)
  );

  // CASE DATA
  string casedir;
  int unsigned num_jobs;
  int unsigned loop_quality;
  int unsigned noburst_ratio;
  logic [MidambleLen-1:0] midamble_mem[2*NumTsc];
  logic [PinvW-1:0] pinv_mem[7*4096];
  logic [WordW-1:0] window_mem[MaxJobs*Buffer];

  int job_carrier[MaxJobs];
  int job_buffer[MaxJobs];
  int job_frame[MaxJobs];
  int job_slot[MaxJobs];
  int job_bank[MaxJobs];
  int job_taps[MaxJobs];
  int job_no_burst[MaxJobs];
  int job_ambiguous[MaxJobs];
  int job_modulation[MaxJobs];
  int job_tsc[MaxJobs];
  int job_mid_start[MaxJobs];
  int job_timing[MaxJobs];
  longint job_peak[MaxJobs];
  longint job_region_energy[MaxJobs];
  longint job_fill[MaxJobs];
  int job_starts[MaxJobs];

  int exp_loop[MaxJobs];
  int exp_empty[MaxJobs];
  int exp_snr[MaxJobs];
  int exp_snr_tol[MaxJobs];
  int exp_cir[MaxJobs];
  int exp_cir_tol[MaxJobs];
  longint exp_freq[MaxJobs];
  longint exp_freq_tol[MaxJobs];
  longint exp_truth[MaxJobs];
  longint exp_truth_tol[MaxJobs];
  int exp_cir_truth[MaxJobs];
  int exp_cir_truth_tol[MaxJobs];
  int exp_h[MaxJobs][MaxStreams][MaxTaps][2];
  longint exp_noise[MaxJobs][MaxStreams];
  int exp_cov[MaxJobs][CovEntries][2];
  int exp_cov_exp[MaxJobs];
  int exp_out_mid[MaxJobs];  // mid_start of the chosen start
  int exp_reads[MaxJobs];
  int exp_passes[MaxJobs];  // search passes

  job_desc_t    job_desc[MaxJobs];
  sync_result_t job_sync[MaxJobs];

  task automatic load_case();
    int fd;
    int unused_index;
    int loop_exp;
    if (!$value$plusargs("casedir=%s", casedir)) begin
      $fatal(1, "tb_chanest: +casedir is missing");
    end
    fd = $fopen({casedir, "/meta.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_chanest: no meta.txt in %s", casedir);
    void'($fscanf(fd, "%d %d %d %d", num_jobs, unused_index, loop_quality, noburst_ratio));
    $fclose(fd);
    if (unused_index != NumAnt) $fatal(1, "tb_chanest: case is for %0d antennas", unused_index);
    if (num_jobs > MaxJobs) $fatal(1, "tb_chanest: too many jobs");
    $readmemh({casedir, "/midambles.hex"}, midamble_mem);
    $readmemh({casedir, "/pinv.hex"}, pinv_mem);
    $readmemh({casedir, "/windows.hex"}, window_mem, 0, num_jobs * Buffer - 1);

    fd = $fopen({casedir, "/jobs.txt"}, "r");
    for (int j = 0; j < num_jobs; j++) begin
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          unused_index,
          job_carrier[j],
          job_buffer[j],
          job_frame[j],
          job_slot[j],
          job_bank[j],
          job_taps[j],
          job_no_burst[j],
          job_ambiguous[j],
          job_modulation[j],
          job_tsc[j],
          job_mid_start[j],
          job_timing[j],
          job_peak[j],
          job_region_energy[j],
          job_fill[j],
          job_starts[j]
      ));
    end
    $fclose(fd);

    fd = $fopen({casedir, "/expect.txt"}, "r");
    for (int j = 0; j < num_jobs; j++) begin
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          unused_index,
          exp_empty[j],
          loop_exp,
          exp_snr[j],
          exp_snr_tol[j],
          exp_cir[j],
          exp_cir_tol[j],
          exp_freq[j],
          exp_freq_tol[j],
          exp_truth[j],
          exp_truth_tol[j],
          exp_cir_truth[j],
          exp_cir_truth_tol[j],
          exp_out_mid[j],
          exp_reads[j],
          exp_passes[j]
      ));
      exp_loop[j] = loop_exp;
      for (int s = 0; s < MaxStreams; s++) begin
        for (int k = 0; k < MaxTaps; k++) begin
          void'($fscanf(fd, "%d %d", exp_h[j][s][k][0], exp_h[j][s][k][1]));
        end
        void'($fscanf(fd, "%d", exp_noise[j][s]));
      end
      for (int e = 0; e < CovEntries; e++) begin
        void'($fscanf(fd, "%d %d", exp_cov[j][e][0], exp_cov[j][e][1]));
      end
    end
    $fclose(fd);

    fd = $fopen({casedir, "/cov_exp.txt"}, "r");
    if (fd == 0) fail("cov_exp.txt is missing");
    for (int j = 0; j < num_jobs; j++) begin
      if ($fscanf(fd, "%d", exp_cov_exp[j]) != 1) fail("cov_exp.txt is short");
    end
    $fclose(fd);

    // Descriptor fields the estimator only passes on are filled from the job's own number.
    for (int j = 0; j < num_jobs; j++) begin
      logic [63:0] fill;
      fill = job_fill[j];
      job_desc[j] = '0;
      job_desc[j].region.buffer = job_buffer[j][0];
      job_desc[j].region.carrier = CarrierW'(job_carrier[j]);
      job_desc[j].carrier = CarrierW'(job_carrier[j]);
      job_desc[j].frame = FrameW'(job_frame[j]);
      job_desc[j].slot = SlotW'(job_slot[j]);
      job_desc[j].length = WinAddrW'(fill[8:0]);
      job_desc[j].nominal = WinAddrW'(fill[17:9]);
      job_desc[j].half_sample = fill[18];
      job_desc[j].guard_open = WinAddrW'(fill[27:19]);
      job_desc[j].guard_close = WinAddrW'(fill[36:28]);
      job_desc[j].timestamp = {fill[31:0], fill[63:32]};
      job_desc[j].gain = GainW'(fill[43:37]);
      job_desc[j].clip_count = ClipW'(fill[52:44]);
      job_desc[j].power = fill[63:32];
      job_desc[j].nco_freq = fill[31:0];
      job_desc[j].table_bank = job_bank[j][0];
      job_desc[j].num_taps = TapsW'(job_taps[j]);
      job_desc[j].ring = fill[54:53];
      job_desc[j].settings_changed = fill[55];
      job_sync[j] = '0;
      job_sync[j].no_burst = job_no_burst[j][0];
      job_sync[j].ambiguous = job_ambiguous[j][0];
      job_sync[j].modulation = modulation_e'(job_modulation[j][0]);
      job_sync[j].tsc = TscW'(job_tsc[j]);
      job_sync[j].mid_start = WinAddrW'(job_mid_start[j]);
      job_sync[j].timing = TimeW'(job_timing[j]);
      job_sync[j].peak_energy = EnergyW'(job_peak[j]);
      job_sync[j].region_energy = EnergyW'(job_region_energy[j]);
    end
  endtask

  // SETTINGS
  int unsigned mem_latency;
  int unsigned mem_ready_pct;
  int unsigned out_ready_pct;
  int unsigned job_gap_max;
  int unsigned resets_wanted;
  int unsigned tb_seed;

  // COUNTERS
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned outputs = 0;
  int unsigned aborted = 0;
  int unsigned pulses = 0;
  int unsigned resets_done = 0;
  int unsigned first_cycle_checks = 0;
  int unsigned latency_max = 0;
  int unsigned latency_max_l7 = 0;
  int unsigned latency_max_search = 0;

  task automatic fail(input string message);
    errors++;
    $error("tb_chanest: %s", message);
  endtask

  // JOB SOURCE
  int    next_job = 0;
  int    offered_job = -1;
  int    gap_count = 0;
  int    current_job = -1;
  int    accepted_queue[$];
  bit    nco_seen[MaxJobs];
  longint unsigned fire_cycle;
  bit    latency_open = 1'b0;
  bit    in_reset;
  bit    first_after_reset = 1'b0;

  assign in_reset = !rst_n || regs_dp_clear;

  always @(posedge clk) begin
    // First cycle after a reset: a job offered now must be taken.
    if (first_after_reset) begin
      checks++;
      first_cycle_checks++;
      if (!(sync_est_job_valid && sync_est_job_ready)) begin
        fail("job not accepted in the first cycle after reset");
      end
      first_after_reset = 1'b0;
    end

    if (in_reset) begin
      if (sync_est_job_ready) fail("job ready while in reset");
      sync_est_job_valid <= 1'b0;
      offered_job = -1;
      gap_count   = 0;
    end else begin
      if (sync_est_job_valid && sync_est_job_ready) begin
        accepted_queue.push_back(offered_job);
        current_job = offered_job;
        nco_seen[offered_job] = 1'b0;
        fire_cycle = cycle;
        latency_open = 1'b1;
        next_job++;
        offered_job = -1;
        gap_count   = (job_gap_max == 0) ? 0 : $urandom_range(job_gap_max, 0);
        if ($urandom_range(3, 0) == 0) gap_count = 0;
      end
      if (offered_job < 0 && next_job < num_jobs) begin
        if (gap_count > 0) begin
          gap_count--;
          sync_est_job_valid <= 1'b0;
        end else begin
          offered_job = next_job;
          sync_est_job_valid <= 1'b1;
          sync_est_job_desc  <= job_desc[next_job];
          sync_est_job_sync  <= job_sync[next_job];
          sync_est_job_starts <= StartsW'(job_starts[next_job]);
        end
      end else if (offered_job < 0) begin
        sync_est_job_valid <= 1'b0;
      end
    end
  end

  // TABLES AND PSEUDO-INVERSE PORT
  // The register port is modelled with one cycle of read latency. Each L has its own image,
  // and the image of the job in the estimator is the one read.
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int t = 0; t < NumTsc; t++) begin
        regs_est_midambles[b][t] = midamble_mem[b*NumTsc+t];
      end
    end
    regs_est_cfg = '0;
    regs_est_cfg.loop_quality = 8'(loop_quality);
    regs_est_cfg.noburst_ratio = 8'(noburst_ratio);
  end

  function automatic int taps_used(input int num_taps);
    return (num_taps == 0) ? 7 : num_taps;
  endfunction

  // Every LS pass reads the pseudo-inverse in one run of at most L * N cycles, and two runs
  // are at least N + 8 cycles apart.
  int pinv_runs[MaxJobs];
  int pass_base = -1;
  bit pinv_prev = 1'b0;
  int pinv_run_length;
  longint unsigned pinv_run_end;

  always @(posedge clk) begin
    if (in_reset) begin
      pinv_prev <= 1'b0;
    end else begin
      pinv_prev <= est_regs_pinv_rd_en;
      if (est_regs_pinv_rd_en && current_job >= 0) begin
        int taps;
        taps = taps_used(job_taps[current_job]);
        if (!pinv_prev) begin
          pinv_runs[current_job]++;
          if (pinv_runs[current_job] > 1) begin
            checks++;
            if (cycle - pinv_run_end < longint'(27 - taps + 8)) begin
              fail($sformatf("job %0d: pseudo-inverse runs %0d cycles apart", current_job,
                             cycle - pinv_run_end));
            end
          end
          pinv_run_length = 0;
        end
        pinv_run_length++;
        if (pinv_run_length == taps * (27 - taps) + 1) begin
          fail($sformatf("job %0d: pseudo-inverse run longer than %0d cycles", current_job,
                         taps * (27 - taps)));
        end
      end else if (pinv_prev) begin
        pinv_run_end = cycle;
      end
    end
  end

  always @(posedge clk) begin
    if (est_regs_pinv_rd_en && !in_reset) begin
      if (current_job < 0) begin
        fail("pseudo-inverse read with no job");
      end else begin
        regs_est_pinv_rd_data <= pinv_mem[(taps_used(
            job_taps[current_job]
        )-1)*4096+int'(est_regs_pinv_rd_addr)];
        checks++;
        if (est_regs_pinv_rd_addr[PinvAddrW-1] != job_bank[current_job][0] ||
            est_regs_pinv_rd_addr[PinvAddrW-2-:TscW] != TscW'(job_tsc[current_job])) begin
          fail("pseudo-inverse read from the wrong bank or TSC");
        end
      end
    end else begin
      regs_est_pinv_rd_data <= PinvW'($urandom);
    end
  end

  // BURST MEMORY
  // Each job reads every sample of its fetch once, from the sync result's mid_start on.
  int reads_done[MaxJobs];
  int responses_done[MaxJobs];
  bit read_seen[MaxJobs][Buffer];

  task automatic check_read(input int job, input int addr);
    int offset;
    offset = (addr - job_mid_start[job]) & (Buffer - 1);
    reads_done[job]++;
    checks++;
    if (offset >= exp_reads[job]) begin
      fail($sformatf("job %0d reads sample %0d, %0d after mid_start, beyond its %0d", job, addr,
                     offset, exp_reads[job]));
    end else if (read_seen[job][offset]) begin
      fail($sformatf("job %0d reads sample %0d twice", job, addr));
    end
    read_seen[job][offset] = 1'b1;
  endtask

  // Requests are taken with random ready and answered in order after a fixed latency. A soft
  // reset empties the read pipeline, as the burst memory does.
  ant_iq_t mem_pipe_data[$];
  longint unsigned mem_pipe_due[$];

  function automatic ant_iq_t window_word(input int job, input int addr);
    ant_iq_t word;
    logic [WordW-1:0] raw;
    word = '0;
    raw  = window_mem[job*Buffer+addr];
    for (int a = 0; a < NumAnt; a++) begin
      word[a].i = raw[a*2*IqW+:IqW];
      word[a].q = raw[a*2*IqW+IqW+:IqW];
    end
    return word;
  endfunction

  always @(posedge clk) begin
    if (in_reset) begin
      mem_pipe_data.delete();
      mem_pipe_due.delete();
      est_bmem_rd_ready <= 1'b0;
      bmem_est_rd_valid <= 1'b0;
      if (!rst_n && est_bmem_rd_valid) fail("memory request while in reset");
    end else begin
      if (est_bmem_rd_valid && est_bmem_rd_ready) begin
        checks++;
        if (current_job < 0) begin
          fail("memory request with no job");
        end else begin
          if (est_bmem_rd_req.region.carrier != CarrierW'(job_carrier[current_job]) ||
              est_bmem_rd_req.region.buffer != job_buffer[current_job][0]) begin
            fail("memory request for the wrong region");
          end
          if (job_no_burst[current_job] != 0) fail("memory request for a no-burst job");
          check_read(current_job, int'(est_bmem_rd_req.addr));
          mem_pipe_data.push_back(window_word(current_job, int'(est_bmem_rd_req.addr)));
          mem_pipe_due.push_back(cycle + mem_latency);
        end
      end
      est_bmem_rd_ready <= ($urandom_range(99, 0) < mem_ready_pct);
      if (mem_pipe_due.size() > 0 && mem_pipe_due[0] <= cycle + 1) begin
        bmem_est_rd_valid <= 1'b1;
        bmem_est_rd_data  <= mem_pipe_data.pop_front();
        if (current_job >= 0) responses_done[current_job]++;
        void'(mem_pipe_due.pop_front());
      end else begin
        bmem_est_rd_valid <= 1'b0;
        bmem_est_rd_data  <= ant_iq_t'({$urandom, $urandom, $urandom});
      end
    end
  end

  // OUTPUT
  task automatic check_value(input string what, input int job, input longint got,
                             input longint want, input longint tol);
    longint diff;
    checks++;
    diff = got - want;
    if (diff < 0) diff = -diff;
    if (diff > tol) begin
      fail($sformatf("job %0d %s: got %0d, expected %0d within %0d", job, what, got, want, tol));
    end
  endtask

  task automatic check_output(input int job);
    chan_result_t chan;
    sync_result_t want_sync;
    int taps;
    chan = est_load_job_chan;
    taps = taps_used(job_taps[job]);
    want_sync = job_sync[job];
    want_sync.mid_start = WinAddrW'(exp_out_mid[job]);
    if (exp_empty[job] != 0) begin
      want_sync.no_burst  = 1'b1;
      want_sync.ambiguous = 1'b0;
    end
    checks++;
    if (est_load_job_desc != job_desc[job]) fail($sformatf("job %0d descriptor changed", job));
    checks++;
    if (est_load_job_sync != want_sync) begin
      fail($sformatf(
           "job %0d sync result is not the one expected (found empty %0d)", job, exp_empty[job]));
    end
    for (int s = 0; s < MaxStreams; s++) begin
      for (int k = 0; k < MaxTaps; k++) begin
        check_value($sformatf("h[%0d][%0d].i", s, k), job, longint'(chan.h[s][k].i),
                    exp_h[job][s][k][0], 0);
        check_value($sformatf("h[%0d][%0d].q", s, k), job, longint'(chan.h[s][k].q),
                    exp_h[job][s][k][1], 0);
      end
      check_value($sformatf("noise[%0d]", s), job, longint'(chan.noise[s]), exp_noise[job][s], 0);
    end
    for (int e = 0; e < CovEntries; e++) begin
      check_value($sformatf("covariance[%0d].i", e), job, longint'(chan.covariance[e].i),
                  exp_cov[job][e][0], 0);
      check_value($sformatf("covariance[%0d].q", e), job, longint'(chan.covariance[e].q),
                  exp_cov[job][e][1], 0);
    end
    check_value("cov_exp", job, longint'(chan.cov_exp), exp_cov_exp[job], 0);
    check_value("snr_db", job, longint'(chan.snr_db), exp_snr[job], exp_snr_tol[job]);
    check_value("cir_db", job, longint'(chan.cir_db), exp_cir[job], exp_cir_tol[job]);
    check_value("freq_error", job, longint'(chan.freq_error), exp_freq[job], exp_freq_tol[job]);
    if (exp_truth_tol[job] != 0) begin
      check_value("freq_error against the true offset", job, longint'(chan.freq_error),
                  exp_truth[job], exp_truth_tol[job]);
    end
    if (exp_cir_truth_tol[job] != 0) begin
      check_value("cir_db against the true C/(I+N)", job, longint'(chan.cir_db), exp_cir_truth[job],
                  exp_cir_truth_tol[job]);
    end
    checks++;
    if (exp_loop[job] == 1 && !nco_seen[job]) fail($sformatf("job %0d sent no loop estimate", job));
    check_value("burst-memory reads", job, reads_done[job], exp_reads[job], 0);
    if (exp_reads[job] > 0) begin
      if (pass_base < 0) pass_base = pinv_runs[job] - exp_passes[job];
      check_value("pseudo-inverse runs less the search passes", job,
                  pinv_runs[job] - exp_passes[job], pass_base, 0);
    end else begin
      check_value("pseudo-inverse runs", job, pinv_runs[job], 0, 0);
    end
  endtask

  // LOOP ESTIMATES
  // The estimate comes with the first cycle of the output, so it is checked before the output.
  task automatic check_loop_estimate();
    if (rst_n && !regs_dp_clear && est_nco_freq_valid) begin
      pulses++;
      checks++;
      if (accepted_queue.size() == 0) begin
        fail("loop estimate with no job");
      end else begin
        int job;
        job = accepted_queue[0];
        if (nco_seen[job]) fail($sformatf("job %0d sent a second loop estimate", job));
        nco_seen[job] = 1'b1;
        if (exp_loop[job] == 0) fail($sformatf("job %0d sent a loop estimate", job));
        if (est_nco_freq.carrier != CarrierW'(job_carrier[job]) ||
            est_nco_freq.frame != FrameW'(job_frame[job]) ||
            est_nco_freq.slot != SlotW'(job_slot[job])) begin
          fail($sformatf("job %0d loop estimate for the wrong burst", job));
        end
        check_value("loop estimate", job, longint'(est_nco_freq.error), exp_freq[job],
                    exp_freq_tol[job]);
      end
    end
  endtask

  logic prev_out_valid = 1'b0;

  // REGION RELEASES
  // Sync releases arrive at random, never in two cycles running, and must come out in the
  // next cycle. A job found empty must release its region once, from the first cycle of its
  // output, in that cycle or the next if a sync release took the port.
  int unsigned     release_gap_max;
  int unsigned     release_gap = 0;
  int unsigned     sync_releases = 0;
  int unsigned     own_releases = 0;
  int unsigned     collisions = 0;
  bit              sync_due = 1'b0;
  region_t         sync_due_region;
  int              own_job = -1;
  longint unsigned own_since;

  // Called from the output block before it takes a job off the queue, so that a job found
  // empty is seen entering its output whatever order the simulator runs the blocks in.
  task automatic release_step();
    if (in_reset) begin
      sync_est_release_valid <= 1'b0;
      sync_due = 1'b0;
      own_job  = -1;
      if (est_sched_release_valid && !rst_n) fail("release while in reset");
    end else begin
      // A job found empty enters its output
      if (est_load_job_valid && !prev_out_valid && accepted_queue.size() > 0 &&
          exp_empty[accepted_queue[0]] != 0) begin
        own_job   = accepted_queue[0];
        own_since = cycle;
        if (sync_due) collisions++;
      end
      // Output side
      if (est_sched_release_valid) begin
        checks++;
        if (sync_due && est_sched_release_region == sync_due_region) begin
          sync_due = 1'b0;
        end else if (own_job >= 0 &&
                     est_sched_release_region.carrier == CarrierW'(job_carrier[own_job]) &&
                     est_sched_release_region.buffer == job_buffer[own_job][0]) begin
          own_job = -1;
          own_releases++;
        end else begin
          fail($sformatf(
               "release of region %0d/%0d not due",
               est_sched_release_region.buffer,
               est_sched_release_region.carrier
               ));
        end
      end
      checks++;
      if (sync_due) fail("a sync release did not come out in the next cycle");
      sync_due = 1'b0;
      if (own_job >= 0 && cycle > own_since) begin
        fail($sformatf("job %0d found empty released no region", own_job));
        own_job = -1;
      end
      // Input side
      if (sync_est_release_valid) begin
        sync_due = 1'b1;
        sync_due_region = sync_est_release_region;
      end
      if (release_gap_max > 0 && !sync_est_release_valid && release_gap == 0) begin
        sync_est_release_valid <= 1'b1;
        sync_est_release_region.buffer <= 1'($urandom);
        sync_est_release_region.carrier <= CarrierW'($urandom_range(34, 0));
        sync_releases++;
        release_gap = $urandom_range(release_gap_max, 1);
      end else begin
        sync_est_release_valid <= 1'b0;
        if (release_gap > 0) release_gap--;
      end
    end
  endtask

  always @(posedge clk) begin
    check_loop_estimate();
    release_step();
    if (!rst_n) begin
      if (est_load_job_valid) fail("output valid while in reset");
      est_load_job_ready <= 1'b0;
      prev_out_valid <= 1'b0;
    end else begin
      // Latency from acceptance to the first cycle of valid output
      if (est_load_job_valid && !prev_out_valid && latency_open && !regs_dp_clear) begin
        int unsigned latency;
        latency = int'(cycle - fire_cycle);
        latency_open = 1'b0;
        if (accepted_queue.size() > 0 && job_no_burst[accepted_queue[0]] == 0) begin
          $display("cycles of job %0d (L = %0d, C = %0d): %0d", accepted_queue[0],
                   taps_used(job_taps[accepted_queue[0]]), job_starts[accepted_queue[0]] + 1,
                   latency);
          if (job_starts[accepted_queue[0]] > 0 && latency > latency_max_search) begin
            latency_max_search = latency;
          end
          if (latency > latency_max) latency_max = latency;
          if (taps_used(job_taps[accepted_queue[0]]) == 7 && latency > latency_max_l7) begin
            latency_max_l7 = latency;
          end
          checks++;
          if (latency > Budget) fail($sformatf("job took %0d cycles", latency));
        end
      end
      prev_out_valid <= est_load_job_valid;
      if (est_load_job_valid && est_load_job_ready && !regs_dp_clear) begin
        if (accepted_queue.size() == 0) begin
          fail("output with no job accepted");
        end else begin
          int job;
          job = accepted_queue.pop_front();
          check_output(job);
          outputs++;
          if (job == current_job) current_job = -1;
        end
      end
      est_load_job_ready <= ($urandom_range(99, 0) < out_ready_pct);
    end
  end

  // RESETS IN MID-JOB
  // A reset hits a job in flight at a random point. Jobs accepted and not yet delivered are
  // dropped from the expected queue, and the next job is offered in the first cycle after.
  task automatic drop_in_flight();
    aborted += accepted_queue.size();
    accepted_queue.delete();
    current_job  = -1;
    latency_open = 1'b0;
  endtask

  task automatic offer_first();
    if (offered_job < 0 && next_job < num_jobs) begin
      offered_job = next_job;
      sync_est_job_valid = 1'b1;
      sync_est_job_desc = job_desc[next_job];
      sync_est_job_sync = job_sync[next_job];
      sync_est_job_starts = StartsW'(job_starts[next_job]);
      gap_count = 0;
      first_after_reset = 1'b1;
    end
  endtask

  // Reset k aims at phase k mod P of a job (fetch, passes, output wait and, with
  // +reset_search, the search passes) and is a soft reset for k / P even and rst_n otherwise,
  // so every phase meets both resets. The phase is told from the ports: the fetch lasts until
  // the last sample is back, and the search until the pseudo-inverse run after the last
  // search pass starts.
  localparam int PhaseFetch = 0;
  localparam int PhaseCompute = 1;
  localparam int PhaseOut = 2;
  localparam int PhaseSearch = 3;

  int unsigned hits[4][2];
  int unsigned reset_phases;

  function automatic int job_phase();
    int job;
    if (accepted_queue.size() == 0 || current_job < 0) return -1;
    job = current_job;
    if (est_load_job_valid) return PhaseOut;
    if (exp_reads[job] == 0) return -1;
    if (responses_done[job] < exp_reads[job] && pinv_runs[job] == 0) return PhaseFetch;
    if (exp_passes[job] > 0 && pinv_runs[job] <= exp_passes[job]) return PhaseSearch;
    return PhaseCompute;
  endfunction

  initial begin
    int target;
    int kind;
    int phase;
    @(posedge rst_n);
    while (resets_done < resets_wanted) begin
      target = resets_done % reset_phases;
      kind   = (resets_done / reset_phases) % 2;
      while (job_phase() != target) @(posedge clk);
      repeat ($urandom_range((target == PhaseCompute || target == PhaseSearch) ? 150 :
                             (target == PhaseFetch) ? 12 : 1, 0)) @(posedge clk);
      @(negedge clk);
      phase = job_phase();
      if (phase != target || accepted_queue.size() == 0) continue;
      hits[phase][kind]++;
      if (kind == 0) begin
        regs_dp_clear = 1'b1;
        drop_in_flight();
        repeat (2) @(negedge clk);
        regs_dp_clear = 1'b0;
      end else begin
        rst_n = 1'b0;
        drop_in_flight();
        repeat ($urandom_range(4, 1)) @(negedge clk);
        rst_n = 1'b1;
      end
      offer_first();
      resets_done++;
    end
  end

  // MAIN
  initial begin
    if (!$value$plusargs("mem_latency=%d", mem_latency)) mem_latency = 3;
    if (!$value$plusargs("mem_ready_pct=%d", mem_ready_pct)) mem_ready_pct = 70;
    if (!$value$plusargs("out_ready_pct=%d", out_ready_pct)) out_ready_pct = 60;
    if (!$value$plusargs("job_gap_max=%d", job_gap_max)) job_gap_max = 40;
    if (!$value$plusargs("resets=%d", resets_wanted)) resets_wanted = 0;
    if (!$value$plusargs("tb_seed=%d", tb_seed)) tb_seed = 7;
    if (!$value$plusargs("release_gap_max=%d", release_gap_max)) release_gap_max = 0;
    reset_phases = $test$plusargs("reset_search") ? 4 : 3;
    void'($urandom(tb_seed));
    if (mem_latency < 1) mem_latency = 1;
    rst_n = 1'b0;
    load_case();

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    offer_first();

    fork
      begin
        while (!(next_job == num_jobs && accepted_queue.size() == 0 && offered_job < 0)) begin
          @(posedge clk);
        end
        repeat (20) @(posedge clk);
      end
      begin
        repeat (Timeout) @(posedge clk);
        fail("time-out");
      end
    join_any

    checks++;
    if (outputs + aborted != num_jobs) begin
      fail($sformatf("%0d outputs and %0d aborted jobs for %0d jobs", outputs, aborted, num_jobs));
    end
    checks++;
    if (resets_done != resets_wanted) fail("not every reset was applied");
    if (resets_wanted > 0) begin
      checks++;
      if (first_cycle_checks == 0) fail("no job was offered in the first cycle after a reset");
      for (int p = 0; p < reset_phases; p++) begin
        for (int k = 0; k < 2; k++) begin
          checks++;
          if (hits[p][k] == 0)
            fail($sformatf("no %s hit job phase %0d", k ? "rst_n" : "soft reset", p));
        end
      end
      $display("resets in fetch %0d/%0d, compute %0d/%0d, output wait %0d/%0d, search %0d/%0d (soft/rst_n)",
               hits[0][0], hits[0][1], hits[1][0], hits[1][1], hits[2][0], hits[2][1], hits[3][0],
               hits[3][1]);
    end

    $display("jobs %0d, outputs %0d, aborted %0d, loop estimates %0d, resets %0d", num_jobs,
             outputs, aborted, pulses, resets_done);
    $display("releases: %0d from sync, %0d of jobs found empty, %0d met a sync release",
             sync_releases, own_releases, collisions);
    $display("cycles per burst job: max %0d, max with L = 7: %0d, max with C > 1: %0d (budget %0d)",
             latency_max, latency_max_l7, latency_max_search, Budget);
    if (pass_base >= 0) $display("pseudo-inverse runs per job: %0d and the search passes", pass_base);
    if (checks == 0) fail("no checks were made");
    if (errors == 0) begin
      $display("TEST PASSED %0d checks, %0d jobs, max %0d cycles per job", checks, outputs,
               latency_max);
    end else begin
      $display("TEST FAILED %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
