// Smoke and cycle test of the combiner stage against the reference model's combine.
module tb_comb_stage;
  import pyr_pkg::*;

  localparam int unsigned NumAnt = 4;
  localparam int unsigned MaxJobs = 16;
  localparam int unsigned Words = 2 * ZLen;
  localparam real ZTol = 0.05;  // z error power, of the model's sigma^2
  localparam real CTol = 0.01;  // c error energy, of the model's channel energy
  localparam real S2Tol = 0.10;  // relative sigma^2 error
  localparam int NoiseDbTol = 3;
  localparam int unsigned LoopQuality = 24;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  global_config_t                                                 cfg;
  logic           [       1:0][LayoutFields-1:0][            7:0] layout;
  logic           [       1:0][      NumTsc-1:0][MidambleLen-1:0] midambles;
  logic                                                           buf_load_free;
  logic                                                           load_buf_wr_en = 1'b0;
  logic           [  ZAddrW:0]                                    load_buf_wr_addr;
  ch_iq_t         [NumAnt-1:0]                                    load_buf_wr_data;
  logic                                                           load_buf_job_valid = 1'b0;
  logic                                                           buf_load_job_ready;
  job_desc_t                                                      load_buf_job_desc;
  sync_result_t                                                   load_buf_job_sync;
  chan_result_t                                                   load_buf_job_chan;
  logic                                                           comb_pre_free = 1'b1;
  logic                                                           comb_pre_wr_en;
  logic           [ZAddrW-1:0]                                    comb_pre_wr_addr;
  ch_iq_t                                                         comb_pre_wr_data;
  logic                                                           comb_pre_job_valid;
  logic                                                           comb_pre_job_ready = 1'b0;
  job_desc_t                                                      comb_pre_job_desc;
  sync_result_t                                                   comb_pre_job_sync;
  burst_meas_t                                                    comb_pre_job_meas;
  comb_result_t                                                   comb_pre_job_comb;

  pyr_combiner #(
      .NumAnt(NumAnt)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_dp_clear      (1'b0),
      .regs_comb_cfg      (cfg),
      .regs_comb_layout   (layout),
      .regs_comb_midambles(midambles),
      .buf_load_free      (buf_load_free),
      .load_buf_wr_en     (load_buf_wr_en),
      .load_buf_wr_addr   (load_buf_wr_addr),
      .load_buf_wr_data   (load_buf_wr_data),
      .load_buf_job_valid (load_buf_job_valid),
      .buf_load_job_ready (buf_load_job_ready),
      .load_buf_job_desc  (load_buf_job_desc),
      .load_buf_job_sync  (load_buf_job_sync),
      .load_buf_job_chan  (load_buf_job_chan),
      .comb_pre_free      (comb_pre_free),
      .comb_pre_wr_en     (comb_pre_wr_en),
      .comb_pre_wr_addr   (comb_pre_wr_addr),
      .comb_pre_wr_data   (comb_pre_wr_data),
      .comb_pre_job_valid (comb_pre_job_valid),
      .comb_pre_job_ready (comb_pre_job_ready),
      .comb_pre_job_desc  (comb_pre_job_desc),
      .comb_pre_job_sync  (comb_pre_job_sync),
      .comb_pre_job_meas  (comb_pre_job_meas),
      .comb_pre_job_comb  (comb_pre_job_comb)
  );

  // CASE FILES
  typedef struct {
    bit                  no_burst;
    bit                  psk8;
    int                  tsc;
    int                  taps_field;
    int                  bank;
    int                  gain;
    int                  snr_db;
    int                  cir_db;
    int                  freq;
    chan_result_t        chan;
    int                  word_phase[Words];
    int                  word_entry[Words];
    ch_iq_t [NumAnt-1:0] word_data[Words];
    int                  exp_stream;
    real                 exp_sigma2;
    int                  exp_noise_db;
    real                 exp_c_i[MaxTaps];
    real                 exp_c_q[MaxTaps];
    real                 exp_z_i[ZLen];
    real                 exp_z_q[ZLen];
    job_desc_t           desc;
    sync_result_t        sync;
  } job_t;

  job_t jobs[MaxJobs];
  int num_jobs;
  string casedir;
  int checks = 0;
  int failures = 0;
  int budget = 4000;
  int seed = 1;

  task automatic fail(input string msg);
    failures++;
    $error("%s", msg);
  endtask

  function automatic int taps_of(input int field);
    return (field == 0) ? MaxTaps : field;
  endfunction

  task automatic read_cases();
    int fd;
    int n;
    int v  [8];
    fd = $fopen({casedir, "/tables.txt"}, "r");
    if (fd == 0) $fatal(1, "no tables.txt in %s", casedir);
    for (int b = 0; b < 2; b++) begin
      for (int f = 0; f < LayoutFields; f++) begin
        n = $fscanf(fd, "%d", v[0]);
        layout[b][f] = 8'(v[0]);
      end
      for (int t = 0; t < NumTsc; t++) begin
        n = $fscanf(fd, "%d", v[0]);
        midambles[b][t] = MidambleLen'(v[0]);
      end
    end
    $fclose(fd);

    fd = $fopen({casedir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "no jobs.txt in %s", casedir);
    n = $fscanf(fd, "%d", num_jobs);
    for (int j = 0; j < num_jobs; j++) begin
      job_t job;
      int nb, psk, tsc, tf, bank, gain, snr, cir, freq;
      n = $fscanf(fd, "%d %d %d %d %d %d %d %d %d", nb, psk, tsc, tf, bank, gain, snr, cir, freq);
      job.no_burst = nb != 0;
      job.psk8 = psk != 0;
      job.tsc = tsc;
      job.taps_field = tf;
      job.bank = bank;
      job.gain = gain;
      job.snr_db = snr;
      job.cir_db = cir;
      job.freq = freq;
      job.chan = '0;
      if (!job.no_burst) begin
        for (int s = 0; s < 2 * NumAnt; s++) begin
          for (int k = 0; k < taps_of(tf); k++) begin
            n = $fscanf(fd, "%d %d", v[0], v[1]);
            job.chan.h[s][k].i = 16'(v[0]);
            job.chan.h[s][k].q = 16'(v[1]);
          end
        end
        for (int s = 0; s < 2 * NumAnt; s++) begin
          longint big;
          n = $fscanf(fd, "%d", big);
          job.chan.noise[s] = 32'(big);
        end
        for (int c = 0; c < CovEntries; c++) begin
          n = $fscanf(fd, "%d %d", v[0], v[1]);
          job.chan.covariance[c].i = 16'(v[0]);
          job.chan.covariance[c].q = 16'(v[1]);
        end
        n = $fscanf(fd, "%d", v[0]);
        job.chan.cov_exp = CovExpW'(v[0]);
        for (int w = 0; w < Words; w++) begin
          n = $fscanf(fd, "%d %d", job.word_phase[w], job.word_entry[w]);
          for (int a = 0; a < NumAnt; a++) begin
            n = $fscanf(fd, "%d %d", v[0], v[1]);
            job.word_data[w][a].i = 16'(v[0]);
            job.word_data[w][a].q = 16'(v[1]);
          end
        end
        n = $fscanf(fd, "%d %f %d", job.exp_stream, job.exp_sigma2, job.exp_noise_db);
        for (int k = 0; k < MaxTaps; k++) begin
          job.exp_c_i[k] = 0.0;
          job.exp_c_q[k] = 0.0;
        end
        for (int k = 0; k < taps_of(tf); k++)
        n = $fscanf(fd, "%f %f", job.exp_c_i[k], job.exp_c_q[k]);
        for (int e = 0; e < ZLen; e++) n = $fscanf(fd, "%f %f", job.exp_z_i[e], job.exp_z_q[e]);
      end
      job.chan.snr_db = 16'(snr);
      job.chan.cir_db = 16'(cir);
      job.chan.freq_error = 32'(freq);
      job.desc = job_desc_t'({
        $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
      });
      job.desc.table_bank = 1'(bank);
      job.desc.num_taps = TapsW'(tf);
      job.desc.gain = GainW'(gain);
      job.sync = sync_result_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      job.sync.no_burst = job.no_burst;
      job.sync.modulation = job.psk8 ? MOD_8PSK : MOD_GMSK;
      job.sync.tsc = TscW'(tsc);
      if (job.no_burst) job.chan = '0;
      jobs[j] = job;
    end
    $fclose(fd);
  endtask

  // LOADER
  longint t_in[MaxJobs];

  // Stimulus changes 1 time unit after the clock edge, so every wait sees the state the
  // edge left behind.
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  logic load_fire = 1'b0;

  always @(posedge clk) load_fire <= load_buf_job_valid && buf_load_job_ready;

  task automatic load_jobs();
    for (int j = 0; j < num_jobs; j++) begin
      while (!buf_load_free) tick();
      if (!jobs[j].no_burst) begin
        for (int w = 0; w < Words; w++) begin
          while ($urandom_range(0, 9) == 0) tick();
          load_buf_wr_en   = 1'b1;
          load_buf_wr_addr = {1'(jobs[j].word_phase[w]), ZAddrW'(jobs[j].word_entry[w])};
          load_buf_wr_data = jobs[j].word_data[w];
          tick();
          load_buf_wr_en = 1'b0;
        end
      end
      load_buf_job_valid = 1'b1;
      load_buf_job_desc  = jobs[j].desc;
      load_buf_job_sync  = jobs[j].sync;
      load_buf_job_chan  = jobs[j].chan;
      tick();
      while (!load_fire) tick();
      t_in[j] = cycle - 1;
      load_buf_job_valid = 1'b0;
    end
  endtask

  // PREFILTER SIDE
  ch_iq_t z_out            [ZLen];
  int     z_writes         [ZLen];
  int     writes_total = 0;

  always @(posedge clk) begin
    comb_pre_job_ready <= ($urandom_range(0, 99) < 70);
    if (rst_n && comb_pre_wr_en) begin
      if (!comb_pre_free) fail("prefilter write while its bank is not free");
      if (comb_pre_wr_addr >= ZAddrW'(ZLen))
        fail($sformatf("write to entry %0d", comb_pre_wr_addr));
      else begin
        z_out[comb_pre_wr_addr] <= comb_pre_wr_data;
        z_writes[comb_pre_wr_addr] <= z_writes[comb_pre_wr_addr] + 1;
      end
      writes_total <= writes_total + 1;
    end
  end

  // SCOREBOARD
  int     jobs_out = 0;
  longint t_valid           [MaxJobs];
  longint t_done            [MaxJobs];
  int     worst_cycles = 0;
  int     worst_latency = 0;
  int     stage_samples = 0;
  real    worst_z = 0.0;
  real    worst_c = 0.0;
  real    worst_s2 = 0.0;
  logic   valid_seen = 1'b0;

  task automatic check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endtask

  task automatic check_job(input int j);
    job_t job;
    int   L;
    real err, z_err, ref_energy, dz_i, dz_q, s2, rel;
    job = jobs[j];
    L   = taps_of(job.taps_field);
    check(comb_pre_job_desc == job.desc, $sformatf("job %0d: descriptor changed", j));
    check(comb_pre_job_sync == job.sync, $sformatf("job %0d: sync result changed", j));
    check(
        comb_pre_job_meas.snr_db == job.chan.snr_db && comb_pre_job_meas.cir_db == job.chan.cir_db
          && comb_pre_job_meas.freq_error == job.chan.freq_error,
        $sformatf("job %0d: SNR, C/I or frequency changed", j));
    check(comb_pre_job_meas.low_quality == (job.no_burst || (job.snr_db < 16 * LoopQuality)),
          $sformatf("job %0d: low_quality %0b", j, comb_pre_job_meas.low_quality));
    if (job.no_burst) begin
      check(comb_pre_job_comb == '0, $sformatf("job %0d: no-burst result not zero", j));
      check(comb_pre_job_meas.noise_db == -16'sd8192, $sformatf("job %0d: no-burst noise", j));
      check(writes_total == 0, $sformatf("job %0d: %0d writes for a no-burst job", j, writes_total
            ));
      return;
    end

    // every entry written once
    for (int e = 0; e < ZLen; e++) begin
      check(z_writes[e] == 1, $sformatf("job %0d: entry %0d written %0d times", j, e, z_writes[e]));
    end

    // recombined burst
    err = 0.0;
    for (int e = 0; e < ZLen; e++) begin
      dz_i = real'(z_out[e].i) - job.exp_z_i[e];
      dz_q = real'(z_out[e].q) - job.exp_z_q[e];
      err += dz_i * dz_i + dz_q * dz_q;
    end
    z_err = err / ZLen / job.exp_sigma2;
    if (z_err > worst_z) worst_z = z_err;
    check(z_err <= ZTol, $sformatf("job %0d: z error power %f of sigma^2", j, z_err));

    // combined channel
    err = 0.0;
    ref_energy = 0.0;
    for (int k = 0; k < MaxTaps; k++) begin
      dz_i = real'(comb_pre_job_comb.c[k].i) - job.exp_c_i[k];
      dz_q = real'(comb_pre_job_comb.c[k].q) - job.exp_c_q[k];
      err += dz_i * dz_i + dz_q * dz_q;
      ref_energy += job.exp_c_i[k] * job.exp_c_i[k] + job.exp_c_q[k] * job.exp_c_q[k];
      if (k >= L) check(comb_pre_job_comb.c[k] == '0, $sformatf("job %0d: tap %0d beyond L", j, k));
    end
    err = err / ref_energy;
    if (err > worst_c) worst_c = err;
    check(err <= CTol, $sformatf("job %0d: c error energy %f of the channel", j, err));

    // noise after the combiner
    s2  = real'(comb_pre_job_comb.sigma2);
    rel = (s2 - job.exp_sigma2) / job.exp_sigma2;
    if (rel < 0.0) rel = -rel;
    if (rel > worst_s2) worst_s2 = rel;
    check(rel <= S2Tol, $sformatf(
          "job %0d: sigma^2 %0d against %f", j, comb_pre_job_comb.sigma2, job.exp_sigma2));

    check(int'(comb_pre_job_comb.stream) == job.exp_stream, $sformatf(
          "job %0d: stream %0d against %0d", j, comb_pre_job_comb.stream, job.exp_stream));
    check(
        (int'(comb_pre_job_meas.noise_db) - job.exp_noise_db <= NoiseDbTol)
          && (job.exp_noise_db - int'(comb_pre_job_meas.noise_db) <= NoiseDbTol),
        $sformatf(
        "job %0d: noise %0d dB/64 against %0d", j, comb_pre_job_meas.noise_db, job.exp_noise_db));
    $display("job %0d: %s L=%0d z err %.4f, c err %.5f, sigma2 %0d (model %.1f), stream %0d", j,
             job.psk8 ? "8PSK" : "GMSK", L, z_err, err, comb_pre_job_comb.sigma2, job.exp_sigma2,
             comb_pre_job_comb.stream);
  endtask

  always @(posedge clk) begin
    if (rst_n && comb_pre_job_valid && !valid_seen) begin
      valid_seen <= 1'b1;
      t_valid[jobs_out] = cycle;
    end
    if (rst_n && comb_pre_job_valid && comb_pre_job_ready) begin
      if (jobs_out >= num_jobs) begin
        fail("job transfer beyond the job list");
      end else begin
        check_job(jobs_out);
        t_done[jobs_out] = cycle;
        for (int e = 0; e < ZLen; e++) z_writes[e] <= 0;
        writes_total <= 0;
        jobs_out <= jobs_out + 1;
      end
      valid_seen <= 1'b0;
    end
  end

  // RUN
  initial begin
    longint start;
    int busy;
    if (!$value$plusargs("casedir=%s", casedir)) casedir = ".";
    void'($value$plusargs("budget=%d", budget));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    cfg = '0;
    cfg.forget_lambda = 16'hFD71;
    cfg.loop_quality = 8'(LoopQuality);
    layout = '0;
    midambles = '0;
    for (int e = 0; e < ZLen; e++) z_writes[e] = 0;
    read_cases();

    // Flops start from random values, so reset must fall after time zero to clear them at once.
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    fork
      load_jobs();
    join_none
    fork
      begin
        wait (jobs_out == num_jobs);
      end
      begin
        repeat (6000 * num_jobs + 10000) @(posedge clk);
        fail($sformatf("time-out with %0d of %0d jobs out", jobs_out, num_jobs));
      end
    join_any
    disable fork;
    repeat (20) @(posedge clk);

    // Stage time is counted for bursts that waited behind the previous job, from its transfer
    // to their offer. A burst that finds the stage empty shows its latency instead.
    for (int j = 0; j < jobs_out; j++) begin
      bit waited;
      start  = t_in[j];
      waited = (j > 0) && (t_done[j-1] + 1 > start);
      if (waited) start = t_done[j-1] + 1;
      busy = int'(t_valid[j] - start);
      if (jobs[j].no_burst) begin
        $display("job %0d: no burst, %0d cycles", j, busy);
      end else if (waited) begin
        stage_samples++;
        if (busy > worst_cycles) worst_cycles = busy;
        $display("job %0d: L=%0d %0d cycles per burst", j, taps_of(jobs[j].taps_field), busy);
      end else begin
        if (busy > worst_latency) worst_latency = busy;
        $display("job %0d: L=%0d %0d cycles of latency from an empty stage", j, taps_of(
                 jobs[j].taps_field), busy);
      end
    end
    check(stage_samples > 0, "no burst waited behind another, so the stage time was not measured");
    $display("worst case %0d cycles per burst, budget %0d, latency %0d", worst_cycles, budget,
             worst_latency);
    check(worst_cycles <= budget, $sformatf(
          "%0d cycles exceed the budget of %0d", worst_cycles, budget));
    $display("worst z error %.4f, c error %.5f, sigma^2 %.4f", worst_z, worst_c, worst_s2);

    if (checks == 0) fail("no checks ran");
    if (failures == 0 && jobs_out == num_jobs) begin
      $display("TEST PASSED %0d checks, %0d jobs, worst %0d cycles", checks, jobs_out,
               worst_cycles);
    end else begin
      $display("TEST FAILED %0d of %0d checks", failures, checks);
    end
    $finish;
  end

endmodule
