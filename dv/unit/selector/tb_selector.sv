// Burst loader and selector testbench: estimator jobs, burst memory, prefilter side and model checks.
module tb_selector
  import pyr_pkg::*;
#(
    parameter int unsigned NumAnt = 1
);

  localparam int unsigned NumStreams = 2 * NumAnt;
  localparam int unsigned MaxJobs = 256;
  localparam int unsigned Buffer = 512;
  localparam int unsigned NumRegions = 128;
  localparam int unsigned BurstReads = 2 * ZLen;
  localparam int unsigned MaxOutstanding = 4;
  localparam int unsigned WindowW = $bits(ant_iq_t);
  localparam int unsigned LoadW = 32 * MaxAnt;
  localparam int unsigned JobFields = 29;
  localparam int signed NoiseFloorDb = -8192;
  localparam int unsigned Budget = 4000;
  localparam int unsigned Timeout = 3_000_000;

  // CLOCK AND RESETS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic regs_dp_clear = 1'b0;
  longint unsigned cycle = 0;
  logic in_reset;
  logic rst_n_q = 1'b1;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle   <= cycle + 1;
    rst_n_q <= rst_n;
  end

  assign in_reset = !rst_n || regs_dp_clear;

  // DUT SIGNALS
  logic           [       1:0][LayoutFields-1:0][7:0] regs_load_layout;
  global_config_t                                     regs_sel_cfg;
  logic                                               est_load_job_valid = 1'b0;
  logic                                               est_load_job_ready;
  job_desc_t                                          est_load_job_desc;
  sync_result_t                                       est_load_job_sync;
  chan_result_t                                       est_load_job_chan;
  logic                                               load_bmem_rd_valid;
  logic                                               load_bmem_rd_ready = 1'b0;
  bmem_read_t                                         load_bmem_rd_req;
  logic                                               bmem_load_rd_valid = 1'b0;
  ant_iq_t                                            bmem_load_rd_data;
  logic                                               load_sched_release_valid;
  region_t                                            load_sched_release_region;
  logic                                               buf_load_free;
  logic                                               load_buf_wr_en;
  logic           [  ZAddrW:0]                        load_buf_wr_addr;
  ch_iq_t         [NumAnt-1:0]                        load_buf_wr_data;
  logic                                               load_buf_job_valid;
  logic                                               buf_load_job_ready;
  job_desc_t                                          load_buf_job_desc;
  sync_result_t                                       load_buf_job_sync;
  chan_result_t                                       load_buf_job_chan;
  logic                                               sel_pre_free = 1'b0;
  logic                                               sel_pre_wr_en;
  logic           [ZAddrW-1:0]                        sel_pre_wr_addr;
  ch_iq_t                                             sel_pre_wr_data;
  logic                                               sel_pre_job_valid;
  logic                                               sel_pre_job_ready = 1'b0;
  job_desc_t                                          sel_pre_job_desc;
  sync_result_t                                       sel_pre_job_sync;
  burst_meas_t                                        sel_pre_job_meas;
  comb_result_t                                       sel_pre_job_comb;

  // LOADER AND SELECTOR
  pyr_burst_loader #(
      .NumAnt(NumAnt)
  ) u_loader (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_dp_clear            (regs_dp_clear),
      .regs_load_layout         (regs_load_layout),
      .est_load_job_valid       (est_load_job_valid),
      .est_load_job_ready       (est_load_job_ready),
      .est_load_job_desc        (est_load_job_desc),
      .est_load_job_sync        (est_load_job_sync),
      .est_load_job_chan        (est_load_job_chan),
      .load_bmem_rd_valid       (load_bmem_rd_valid),
      .load_bmem_rd_ready       (load_bmem_rd_ready),
      .load_bmem_rd_req         (load_bmem_rd_req),
      .bmem_load_rd_valid       (bmem_load_rd_valid),
      .bmem_load_rd_data        (bmem_load_rd_data),
      .load_sched_release_valid (load_sched_release_valid),
      .load_sched_release_region(load_sched_release_region),
      .buf_load_free            (buf_load_free),
      .load_buf_wr_en           (load_buf_wr_en),
      .load_buf_wr_addr         (load_buf_wr_addr),
      .load_buf_wr_data         (load_buf_wr_data),
      .load_buf_job_valid       (load_buf_job_valid),
      .buf_load_job_ready       (buf_load_job_ready),
      .load_buf_job_desc        (load_buf_job_desc),
      .load_buf_job_sync        (load_buf_job_sync),
      .load_buf_job_chan        (load_buf_job_chan)
  );

  pyr_selector #(
      .NumAnt(NumAnt)
  ) u_selector (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_dp_clear     (regs_dp_clear),
      .regs_sel_cfg      (regs_sel_cfg),
      .buf_load_free     (buf_load_free),
      .load_buf_wr_en    (load_buf_wr_en),
      .load_buf_wr_addr  (load_buf_wr_addr),
      .load_buf_wr_data  (load_buf_wr_data),
      .load_buf_job_valid(load_buf_job_valid),
      .buf_load_job_ready(buf_load_job_ready),
      .load_buf_job_desc (load_buf_job_desc),
      .load_buf_job_sync (load_buf_job_sync),
      .load_buf_job_chan (load_buf_job_chan),
      .sel_pre_free      (sel_pre_free),
      .sel_pre_wr_en     (sel_pre_wr_en),
      .sel_pre_wr_addr   (sel_pre_wr_addr),
      .sel_pre_wr_data   (sel_pre_wr_data),
      .sel_pre_job_valid (sel_pre_job_valid),
      .sel_pre_job_ready (sel_pre_job_ready),
      .sel_pre_job_desc  (sel_pre_job_desc),
      .sel_pre_job_sync  (sel_pre_job_sync),
      .sel_pre_job_meas  (sel_pre_job_meas),
      .sel_pre_job_comb  (sel_pre_job_comb)
  );

  // CASE DATA
  string casedir;
  int unsigned num_jobs;
  int unsigned loop_quality;
  int unsigned noise_tol_milli;
  int layout_field[2*LayoutFields];
  logic [WindowW-1:0] window_mem[MaxJobs*Buffer];
  logic [LoadW-1:0] expect_load[MaxJobs*Buffer];
  logic [WinAddrW-1:0] expect_req[MaxJobs*BurstReads];

  job_desc_t job_desc[MaxJobs];
  sync_result_t job_sync[MaxJobs];
  chan_result_t job_chan[MaxJobs];
  int exp_stream[MaxJobs];
  logic [Sigma2W-1:0] exp_sigma2[MaxJobs];
  bit exp_noise_zero[MaxJobs];
  int exp_noise_milli[MaxJobs];
  bit exp_low_quality[MaxJobs];
  taps_t exp_c[MaxJobs];

  task automatic read_jobs();
    int fd;
    logic [63:0] f[JobFields];
    fd = $fopen({casedir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_selector: no jobs.txt in %s", casedir);
    for (int j = 0; j < num_jobs; j++) begin
      for (int k = 0; k < JobFields; k++) void'($fscanf(fd, "%h", f[k]));
      job_desc[j] = '0;
      job_desc[j].region.buffer = f[1][0];
      job_desc[j].region.carrier = CarrierW'(f[2]);
      job_desc[j].carrier = CarrierW'(f[2]);
      job_desc[j].frame = FrameW'(f[3]);
      job_desc[j].slot = SlotW'(f[4]);
      job_desc[j].length = WinAddrW'(f[5]);
      job_desc[j].nominal = WinAddrW'(f[6]);
      job_desc[j].half_sample = f[7][0];
      job_desc[j].guard_open = WinAddrW'(f[8]);
      job_desc[j].guard_close = WinAddrW'(f[9]);
      job_desc[j].timestamp = f[10];
      job_desc[j].gain = GainW'(f[11]);
      job_desc[j].clip_count = ClipW'(f[12]);
      job_desc[j].power = PowerW'(f[13]);
      job_desc[j].nco_freq = NcoW'(f[14]);
      job_desc[j].table_bank = f[15][0];
      job_desc[j].num_taps = TapsW'(f[16]);
      job_desc[j].ring = RingW'(f[17]);
      job_desc[j].settings_changed = f[18][0];
      job_sync[j] = '0;
      job_sync[j].no_burst = f[0][0];
      job_sync[j].ambiguous = f[19][0];
      job_sync[j].modulation = modulation_e'(f[20][0]);
      job_sync[j].tsc = TscW'(f[21]);
      job_sync[j].mid_start = WinAddrW'(f[22]);
      job_sync[j].timing = TimeW'(f[23]);
      job_sync[j].peak_energy = EnergyW'(f[24]);
      job_sync[j].region_energy = EnergyW'(f[25]);
      job_chan[j] = '0;
      job_chan[j].snr_db = DbW'(f[26]);
      job_chan[j].cir_db = DbW'(f[27]);
      job_chan[j].freq_error = NcoW'(f[28]);
    end
    $fclose(fd);
  endtask

  task automatic read_channels();
    int fd;
    logic [31:0] value_i;
    logic [31:0] value_q;
    fd = $fopen({casedir, "/chan.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_selector: no chan.txt in %s", casedir);
    for (int j = 0; j < num_jobs; j++) begin
      for (int s = 0; s < MaxStreams; s++) begin
        for (int k = 0; k < MaxTaps; k++) begin
          void'($fscanf(fd, "%h %h", value_i, value_q));
          job_chan[j].h[s][k].i = ChW'(value_i);
          job_chan[j].h[s][k].q = ChW'(value_q);
        end
      end
      for (int s = 0; s < MaxStreams; s++) begin
        void'($fscanf(fd, "%h", value_i));
        job_chan[j].noise[s] = value_i;
      end
      for (int e = 0; e < CovEntries; e++) begin
        void'($fscanf(fd, "%h %h", value_i, value_q));
        job_chan[j].covariance[e].i = ChW'(value_i);
        job_chan[j].covariance[e].q = ChW'(value_q);
      end
    end
    $fclose(fd);
  endtask

  task automatic read_expected();
    int fd;
    int noise_zero;
    int low_quality;
    logic [31:0] value_i;
    logic [31:0] value_q;
    fd = $fopen({casedir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_selector: no expect.txt in %s", casedir);
    for (int j = 0; j < num_jobs; j++) begin
      void'($fscanf(
          fd,
          "%d %h %d %d %d",
          exp_stream[j],
          exp_sigma2[j],
          noise_zero,
          exp_noise_milli[j],
          low_quality
      ));
      exp_noise_zero[j]  = (noise_zero != 0);
      exp_low_quality[j] = (low_quality != 0);
      for (int k = 0; k < MaxTaps; k++) begin
        void'($fscanf(fd, "%h %h", value_i, value_q));
        exp_c[j][k].i = ChW'(value_i);
        exp_c[j][k].q = ChW'(value_q);
      end
    end
    $fclose(fd);
  endtask

  task automatic load_case();
    int fd;
    int case_ant;
    if (!$value$plusargs("casedir=%s", casedir)) $fatal(1, "tb_selector: +casedir is missing");
    fd = $fopen({casedir, "/meta.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_selector: no meta.txt in %s", casedir);
    void'($fscanf(fd, "%d %d %d %d", num_jobs, case_ant, loop_quality, noise_tol_milli));
    $fclose(fd);
    if (case_ant != NumAnt) $fatal(1, "tb_selector: case is for %0d antennas", case_ant);
    if (num_jobs == 0 || num_jobs > MaxJobs) $fatal(1, "tb_selector: %0d jobs", num_jobs);
    fd = $fopen({casedir, "/layout.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_selector: no layout.txt in %s", casedir);
    for (int k = 0; k < 2 * LayoutFields; k++) void'($fscanf(fd, "%d", layout_field[k]));
    $fclose(fd);
    $readmemh({casedir, "/windows.hex"}, window_mem, 0, num_jobs * Buffer - 1);
    $readmemh({casedir, "/expect_load.hex"}, expect_load, 0, num_jobs * Buffer - 1);
    $readmemh({casedir, "/expect_req.hex"}, expect_req, 0, num_jobs * BurstReads - 1);
    read_jobs();
    read_channels();
    read_expected();
  endtask

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int f = 0; f < LayoutFields; f++) begin
        regs_load_layout[b][f] = 8'(layout_field[b*LayoutFields+f]);
      end
    end
    regs_sel_cfg = '0;
    regs_sel_cfg.loop_quality = 8'(loop_quality);
  end

  // SETTINGS
  int unsigned mem_latency;
  int unsigned mem_ready_pct;
  int unsigned mem_stall_permille;
  int unsigned mem_stall_max;
  int unsigned pre_ready_pct;
  int unsigned pre_free_pct;
  int unsigned pre_hold_max;
  int unsigned pre_free_anytime;
  int unsigned job_gap_max;
  int unsigned resets_wanted;
  int unsigned check_budget;
  int unsigned tb_seed;

  // COUNTERS
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned outputs = 0;
  int unsigned burst_outputs = 0;
  int unsigned no_burst_outputs = 0;
  int unsigned aborted = 0;
  int unsigned releases = 0;
  int unsigned mem_reads = 0;
  int unsigned pre_writes_total = 0;
  int unsigned free_drops_in_copy = 0;
  int unsigned pre_stalled_cycles = 0;
  int unsigned free_wait_cycles = 0;
  int unsigned zero_noise_seen = 0;
  int unsigned resets_done = 0;
  int unsigned first_offers = 0;
  int unsigned first_offer_wait_max = 0;
  int unsigned load_cycles_max = 0;
  int unsigned select_cycles_max = 0;
  int unsigned load_cycles_min = '1;
  int unsigned select_cycles_min = '1;

  task automatic fail(input string message);
    errors++;
    $error("tb_selector: %s", message);
  endtask

  // The members go through int variables because the simulator printed $signed() of a member
  // wrongly when the argument was a part-select of a wider word.
  function automatic string iq_text(input ch_iq_t value);
    int i_value;
    int q_value;
    i_value = value.i;
    q_value = value.q;
    return $sformatf("(%0d, %0d)", i_value, q_value);
  endfunction

  function automatic bit is_burst(input int job);
    return !job_sync[job].no_burst;
  endfunction

  function automatic int region_index(input region_t region);
    return int'(region);
  endfunction

  // JOB STATE
  int next_job = 0;
  int offered_job = -1;
  int gap_count = 0;
  int load_q[$];  // accepted by the loader, not yet passed to the selector
  int read_q[$];  // burst jobs with reads still to issue
  int write_q[$];  // burst jobs with buffer writes still to come
  int release_q[$];  // burst jobs not yet released
  int select_q[$];  // jobs in the selector
  bit region_held[NumRegions];
  ant_iq_t region_mem[NumRegions*Buffer];

  int read_count[MaxJobs];
  int response_count[MaxJobs];
  longint unsigned last_response[MaxJobs];
  int write_count[MaxJobs];
  bit write_seen[MaxJobs][Buffer];
  bit released[MaxJobs];
  longint unsigned accept_cycle[MaxJobs];
  longint unsigned release_cycle[MaxJobs];
  longint unsigned select_in_cycle[MaxJobs];
  longint unsigned select_valid_cycle[MaxJobs];
  bit select_valid_seen[MaxJobs];

  longint unsigned first_offer_cycle;
  int first_offer_job = -1;

  // BURST MEMORY
  // Requests are taken with random ready, with long stalls mixed in, and answered in order a
  // fixed latency after acceptance. Responses in flight are dropped by either reset.
  ant_iq_t pipe_data[$];
  longint unsigned pipe_due[$];
  int pipe_job[$];
  int unsigned stall_left = 0;
  logic req_pending = 1'b0;
  bmem_read_t req_held;

  task automatic memory_request();
    int job;
    int n;
    ant_iq_t word;
    if (req_pending) begin
      checks++;
      if (!load_bmem_rd_valid || load_bmem_rd_req !== req_held) begin
        fail("memory request dropped or changed before it was accepted");
      end
    end
    if (load_bmem_rd_valid) begin
      checks++;
      if (!buf_load_free) fail("memory request while the buffer is not free");
    end
    req_pending = load_bmem_rd_valid && !load_bmem_rd_ready;
    req_held = load_bmem_rd_req;
    if (!(load_bmem_rd_valid && load_bmem_rd_ready)) return;

    mem_reads++;
    job = -1;
    checks++;
    if (read_q.size() == 0) begin
      fail("memory request with no burst job to load");
    end else begin
      job = read_q[0];
      n   = read_count[job];
      checks++;
      if (load_bmem_rd_req.region !== job_desc[job].region) begin
        fail($sformatf(
             "job %0d read %0d from region %0h, expected %0h",
             job,
             n,
             load_bmem_rd_req.region,
             job_desc[job].region
             ));
      end
      checks++;
      if (load_bmem_rd_req.addr !== expect_req[job*BurstReads+n]) begin
        fail($sformatf(
             "job %0d read %0d (entry %0d phase %0d) at address %0d, expected %0d",
             job,
             n,
             n / 2,
             n % 2,
             load_bmem_rd_req.addr,
             expect_req[job*BurstReads+n]
             ));
      end
      read_count[job]++;
      if (read_count[job] == BurstReads) void'(read_q.pop_front());
    end
    word = region_mem[region_index(load_bmem_rd_req.region)*Buffer+int'(load_bmem_rd_req.addr)];
    pipe_data.push_back(word);
    pipe_due.push_back(cycle + mem_latency);
    pipe_job.push_back(job);
    checks++;
    if (pipe_data.size() > MaxOutstanding) begin
      fail($sformatf("%0d memory reads outstanding", pipe_data.size()));
    end
  endtask

  task automatic memory_drive();
    if (stall_left > 0) begin
      stall_left--;
      load_bmem_rd_ready <= 1'b0;
    end else if ($urandom_range(999, 0) < mem_stall_permille) begin
      stall_left = $urandom_range(mem_stall_max, mem_stall_max / 8);
      load_bmem_rd_ready <= 1'b0;
    end else begin
      load_bmem_rd_ready <= ($urandom_range(99, 0) < mem_ready_pct);
    end
    if (pipe_due.size() > 0 && pipe_due[0] <= cycle + 1) begin
      int job;
      job = pipe_job.pop_front();
      bmem_load_rd_valid <= 1'b1;
      bmem_load_rd_data  <= pipe_data.pop_front();
      if (job >= 0) begin
        response_count[job]++;
        last_response[job] = pipe_due[0];
      end
      void'(pipe_due.pop_front());
    end else begin
      bmem_load_rd_valid <= 1'b0;
      bmem_load_rd_data  <= ant_iq_t'({$urandom, $urandom, $urandom});
    end
  endtask

  // LOADER OUTPUTS
  task automatic loader_write();
    int job;
    int phase;
    int entry;
    ch_iq_t want;
    string seen;
    string expected;
    if (!load_buf_wr_en) return;
    checks++;
    if (!buf_load_free) fail("loader writes the buffer while it is not free");
    checks++;
    if (write_q.size() == 0) begin
      fail($sformatf("loader write to %0h with no burst job", load_buf_wr_addr));
      return;
    end
    job   = write_q[0];
    phase = int'(load_buf_wr_addr[ZAddrW]);
    entry = int'(load_buf_wr_addr[ZAddrW-1:0]);
    checks++;
    if (entry >= ZLen) begin
      fail($sformatf("job %0d loader write to entry %0d", job, entry));
    end else if (write_seen[job][int'(load_buf_wr_addr)]) begin
      fail($sformatf("job %0d loader wrote entry %0d phase %0d twice", job, entry, phase));
    end else begin
      write_seen[job][int'(load_buf_wr_addr)] = 1'b1;
      for (int a = 0; a < NumAnt; a++) begin
        want = ch_iq_t'(expect_load[job*Buffer+int'(load_buf_wr_addr)][a*32+:32]);
        checks++;
        if (load_buf_wr_data[a] !== want) begin
          seen = iq_text(load_buf_wr_data[a]);
          expected = iq_text(want);
          fail($sformatf(
               "job %0d entry %0d phase %0d antenna %0d: loaded %s, expected %s",
               job,
               entry,
               phase,
               a,
               seen,
               expected
               ));
        end
      end
    end
    write_count[job]++;
    if (write_count[job] == BurstReads) void'(write_q.pop_front());
  endtask

  task automatic loader_release();
    int job;
    if (!load_sched_release_valid) return;
    releases++;
    checks++;
    if (release_q.size() == 0) begin
      fail($sformatf("release of region %0h with no burst job", load_sched_release_region));
      return;
    end
    job = release_q.pop_front();
    released[job] = 1'b1;
    release_cycle[job] = cycle;
    region_held[region_index(job_desc[job].region)] = 1'b0;
    checks++;
    if (load_sched_release_region !== job_desc[job].region) begin
      fail($sformatf(
           "job %0d released region %0h, expected %0h",
           job,
           load_sched_release_region,
           job_desc[job].region
           ));
    end
    checks++;
    if (read_count[job] != BurstReads || response_count[job] != BurstReads ||
        last_response[job] >= cycle) begin
      fail($sformatf(
           "job %0d released after %0d reads and %0d responses",
           job,
           read_count[job],
           response_count[job]
           ));
    end
    checks++;
    if (write_count[job] != BurstReads) begin
      fail($sformatf(
           "job %0d released after %0d of %0d buffer writes", job, write_count[job], BurstReads));
    end
  endtask

  logic load_pending = 1'b0;
  job_desc_t load_held_desc;
  sync_result_t load_held_sync;
  chan_result_t load_held_chan;

  task automatic loader_transfer();
    int job;
    if (load_pending) begin
      checks++;
      if (!load_buf_job_valid || load_buf_job_desc !== load_held_desc ||
          load_buf_job_sync !== load_held_sync || load_buf_job_chan !== load_held_chan) begin
        fail("loader job dropped or changed before the selector took it");
      end
    end
    load_pending   = load_buf_job_valid && !buf_load_job_ready;
    load_held_desc = load_buf_job_desc;
    load_held_sync = load_buf_job_sync;
    load_held_chan = load_buf_job_chan;
    if (!(load_buf_job_valid && buf_load_job_ready)) return;

    checks++;
    if (load_q.size() == 0) begin
      fail("loader passed a job it was not given");
      return;
    end
    job = load_q.pop_front();
    checks++;
    if (load_buf_job_desc !== job_desc[job]) fail($sformatf("job %0d descriptor changed", job));
    checks++;
    if (load_buf_job_sync !== job_sync[job]) fail($sformatf("job %0d sync result changed", job));
    checks++;
    if (load_buf_job_chan !== job_chan[job]) fail($sformatf("job %0d channel result changed", job));
    checks++;
    if (is_burst(job)) begin
      if (write_count[job] != BurstReads || !released[job]) begin
        fail($sformatf(
             "job %0d passed on after %0d buffer writes, released %0d",
             job,
             write_count[job],
             released[job]
             ));
      end
    end else if (read_count[job] != 0 || write_count[job] != 0 || released[job]) begin
      fail($sformatf("no-burst job %0d was read, written or released", job));
    end
    select_in_cycle[job]   = cycle;
    select_valid_seen[job] = 1'b0;
    select_q.push_back(job);
  endtask

  // PREFILTER SIDE
  // Two banks, each busy for a random time after its job is taken. Free also drops at random
  // while the selector holds no job, and with +pre_free_anytime=1 at any moment, a copy
  // included, because the sender must not write while it is low.
  bit pre_bank_full[2];
  int unsigned pre_bank_timer[2];
  int pre_fill = 0;
  bit pre_gate = 1'b1;
  int unsigned pre_gate_left = 0;
  ch_iq_t pre_image[ZLen];
  int pre_written[ZLen];
  int pre_writes = 0;
  logic out_pending = 1'b0;
  job_desc_t out_held_desc;
  sync_result_t out_held_sync;
  burst_meas_t out_held_meas;
  comb_result_t out_held_comb;

  task automatic prefilter_clear();
    pre_bank_full = '{default: 1'b0};
    pre_bank_timer = '{default: 0};
    pre_fill = 0;
    pre_gate = 1'b1;
    pre_gate_left = 0;
    pre_writes = 0;
    pre_written = '{default: 0};
    out_pending = 1'b0;
  endtask

  task automatic prefilter_write();
    int entry;
    if (!sel_pre_wr_en) return;
    pre_writes_total++;
    checks++;
    if (!sel_pre_free)
      fail($sformatf("selector write to entry %0d while free is low", sel_pre_wr_addr));
    entry = int'(sel_pre_wr_addr);
    checks++;
    if (entry >= ZLen) begin
      fail($sformatf("selector write to entry %0d", entry));
      return;
    end
    pre_image[entry] = sel_pre_wr_data;
    pre_written[entry]++;
    pre_writes++;
  endtask

  task automatic check_field(input int job, input string what, input logic signed [63:0] got,
                             input logic signed [63:0] want);
    checks++;
    if (got !== want) fail($sformatf("job %0d %s %0d, expected %0d", job, what, got, want));
  endtask

  task automatic check_output(input int job);
    burst_meas_t meas;
    comb_result_t comb;
    int stream;
    int noise_db;
    string seen;
    string expected;
    meas = sel_pre_job_meas;
    comb = sel_pre_job_comb;
    noise_db = int'($signed(meas.noise_db));
    checks++;
    if (sel_pre_job_desc !== job_desc[job]) fail($sformatf("job %0d descriptor changed", job));
    checks++;
    if (sel_pre_job_sync !== job_sync[job]) fail($sformatf("job %0d sync result changed", job));
    check_field(job, "snr_db", $signed(meas.snr_db), $signed(job_chan[job].snr_db));
    check_field(job, "cir_db", $signed(meas.cir_db), $signed(job_chan[job].cir_db));
    check_field(job, "freq_error", $signed(meas.freq_error), $signed(job_chan[job].freq_error));
    check_field(job, "low_quality", meas.low_quality, exp_low_quality[job]);

    // A no-burst job carries zero noise, so its noise_db is the zero-noise value.
    if (!is_burst(job)) begin
      checks++;
      if (comb !== '0) fail($sformatf("no-burst job %0d has a nonzero combiner result", job));
      checks++;
      if ($isunknown(meas.noise_db) || noise_db != NoiseFloorDb) begin
        fail($sformatf("no-burst job %0d noise_db %0d, expected %0d", job, noise_db, NoiseFloorDb));
      end
      checks++;
      if (pre_writes != 0) fail($sformatf("no-burst job %0d wrote %0d entries", job, pre_writes));
      return;
    end

    stream = exp_stream[job];
    checks++;
    if (int'(comb.stream) !== stream) begin
      fail($sformatf("job %0d chose stream %0d, expected %0d", job, comb.stream, stream));
    end
    checks++;
    if (comb.sigma2 !== exp_sigma2[job]) begin
      fail($sformatf("job %0d sigma2 %0h, expected %0h", job, comb.sigma2, exp_sigma2[job]));
    end
    for (int k = 0; k < MaxTaps; k++) begin
      checks++;
      if (comb.c[k] !== exp_c[job][k]) begin
        seen = iq_text(comb.c[k]);
        expected = iq_text(exp_c[job][k]);
        fail($sformatf("job %0d tap %0d %s, expected %s", job, k, seen, expected));
      end
    end
    checks++;
    if (exp_noise_zero[job]) begin
      zero_noise_seen++;
      if ($isunknown(meas.noise_db) || noise_db != NoiseFloorDb) begin
        fail($sformatf(
             "job %0d noise_db %0d for zero noise, expected %0d", job, noise_db, NoiseFloorDb));
      end
    end else begin
      longint diff;
      diff = longint'(noise_db) * 1000 - longint'(exp_noise_milli[job]);
      if (diff < 0) diff = -diff;
      if ($isunknown(meas.noise_db) || diff > longint'(noise_tol_milli)) begin
        fail($sformatf(
             "job %0d noise_db %0d, expected %0.3f within %0.3f",
             job,
             noise_db,
             real'(exp_noise_milli[job]) / 1000.0,
             real'(noise_tol_milli) / 1000.0
             ));
      end
    end

    // Copied stream
    for (int e = 0; e < ZLen; e++) begin
      ch_iq_t want;
      want = ch_iq_t'(expect_load[job*Buffer+(stream%2)*256+e][(stream/2)*32+:32]);
      checks++;
      if (pre_written[e] == 0) begin
        fail($sformatf("job %0d entry %0d not copied", job, e));
      end else if (pre_image[e] !== want) begin
        seen = iq_text(pre_image[e]);
        expected = iq_text(want);
        fail(
            $sformatf(
            "job %0d entry %0d copied %s, expected %s of stream %0d", job, e, seen, expected, stream
            ));
      end
    end
  endtask

  task automatic prefilter_transfer();
    int job;
    if (out_pending) begin
      checks++;
      if (!sel_pre_job_valid || sel_pre_job_desc !== out_held_desc ||
          sel_pre_job_sync !== out_held_sync || sel_pre_job_meas !== out_held_meas ||
          sel_pre_job_comb !== out_held_comb) begin
        fail("selector job dropped or changed before the prefilter took it");
      end
    end
    out_pending   = sel_pre_job_valid && !sel_pre_job_ready;
    out_held_desc = sel_pre_job_desc;
    out_held_sync = sel_pre_job_sync;
    out_held_meas = sel_pre_job_meas;
    out_held_comb = sel_pre_job_comb;
    if (sel_pre_job_valid && select_q.size() > 0 && !select_valid_seen[select_q[0]]) begin
      select_valid_seen[select_q[0]]  = 1'b1;
      select_valid_cycle[select_q[0]] = cycle;
    end
    if (!(sel_pre_job_valid && sel_pre_job_ready)) return;

    checks++;
    if (select_q.size() == 0) begin
      fail("selector passed a job it was not given");
      return;
    end
    job = select_q.pop_front();
    checks++;
    if (pre_bank_full[pre_fill]) fail($sformatf("job %0d passed while both banks are full", job));
    check_output(job);
    report_cycles(job);
    outputs++;
    if (is_burst(job)) burst_outputs++;
    else no_burst_outputs++;

    pre_bank_full[pre_fill]  = 1'b1;
    pre_bank_timer[pre_fill] = $urandom_range(pre_hold_max, 0);
    pre_fill ^= 1;
    pre_writes  = 0;
    pre_written = '{default: 0};
  endtask

  task automatic prefilter_drive();
    for (int b = 0; b < 2; b++) begin
      if (pre_bank_full[b]) begin
        if (pre_bank_timer[b] == 0) pre_bank_full[b] = 1'b0;
        else pre_bank_timer[b]--;
      end
    end
    if (pre_gate_left > 0) begin
      pre_gate_left--;
    end else if (pre_free_anytime != 0 || select_q.size() == 0 || !pre_gate) begin
      pre_gate = ($urandom_range(99, 0) < pre_free_pct);
      pre_gate_left = $urandom_range(40, 1);
      if (!pre_gate && pre_writes > 0) free_drops_in_copy++;
    end
    if (sel_pre_job_valid && !sel_pre_job_ready) pre_stalled_cycles++;
    if (select_q.size() > 0 && !sel_pre_free && !sel_pre_job_valid) free_wait_cycles++;
    sel_pre_free <= !pre_bank_full[pre_fill] && pre_gate;
    sel_pre_job_ready <= ($urandom_range(99, 0) < pre_ready_pct);
  endtask

  // CYCLE COUNTS
  task automatic report_cycles(input int job);
    int unsigned load_cycles;
    int unsigned select_cycles;
    load_cycles = is_burst(job) ? int'(release_cycle[job] - accept_cycle[job]) :
        int'(select_in_cycle[job] - accept_cycle[job]);
    select_cycles = int'(select_valid_cycle[job] - select_in_cycle[job]);
    $display("job %0d %s L=%0d: loader %0d cycles, selector %0d cycles, %0d in total", job,
             is_burst(job) ? "burst" : "no-burst", job_desc[job].num_taps, load_cycles,
             select_cycles, int'(cycle - accept_cycle[job]));
    if (!is_burst(job)) return;
    if (load_cycles > load_cycles_max) load_cycles_max = load_cycles;
    if (load_cycles < load_cycles_min) load_cycles_min = load_cycles;
    if (select_cycles > select_cycles_max) select_cycles_max = select_cycles;
    if (select_cycles < select_cycles_min) select_cycles_min = select_cycles;
    if (check_budget != 0) begin
      checks++;
      if (load_cycles > Budget || select_cycles > Budget) begin
        fail($sformatf(
             "job %0d took %0d cycles to load and %0d to select", job, load_cycles, select_cycles));
      end
    end
  endtask

  // ESTIMATOR SIDE
  task automatic accept_job(input int job);
    int region;
    region = region_index(job_desc[job].region);
    accept_cycle[job] = cycle;
    read_count[job] = 0;
    response_count[job] = 0;
    write_count[job] = 0;
    released[job] = 1'b0;
    for (int n = 0; n < Buffer; n++) begin
      write_seen[job][n] = 1'b0;
    end
    load_q.push_back(job);
    if (is_burst(job)) begin
      checks++;
      if (region_held[region]) fail($sformatf("job %0d taken on a busy region", job));
      for (int n = 0; n < Buffer; n++) begin
        region_mem[region*Buffer+n] = ant_iq_t'(window_mem[job*Buffer+n]);
      end
      region_held[region] = 1'b1;
      read_q.push_back(job);
      write_q.push_back(job);
      release_q.push_back(job);
    end
    if (job == first_offer_job) begin
      int unsigned wait_cycles;
      wait_cycles = int'(cycle - first_offer_cycle);
      if (wait_cycles > first_offer_wait_max) first_offer_wait_max = wait_cycles;
      first_offer_job = -1;
    end
  endtask

  task automatic estimator_drive();
    if (est_load_job_valid && est_load_job_ready) begin
      accept_job(offered_job);
      next_job++;
      offered_job = -1;
      gap_count   = (job_gap_max == 0) ? 0 : $urandom_range(job_gap_max, 0);
      if ($urandom_range(2, 0) == 0) gap_count = 0;
    end
    if (offered_job >= 0) return;
    if (next_job >= num_jobs) begin
      est_load_job_valid <= 1'b0;
    end else if (gap_count > 0) begin
      gap_count--;
      est_load_job_valid <= 1'b0;
    end else if (is_burst(next_job) && region_held[region_index(job_desc[next_job].region)]) begin
      // The scheduler opens no window on a region until its token is back.
      est_load_job_valid <= 1'b0;
    end else begin
      offered_job = next_job;
      est_load_job_valid <= 1'b1;
      est_load_job_desc  <= job_desc[next_job];
      est_load_job_sync  <= job_sync[next_job];
      est_load_job_chan  <= job_chan[next_job];
    end
  endtask

  // Handshakes and strobes must be known outside rst_n, in the four-state run too.
  task automatic check_known();
    checks++;
    if ($isunknown(
            {
              est_load_job_ready,
              load_bmem_rd_valid,
              load_sched_release_valid,
              buf_load_free,
              load_buf_wr_en,
              load_buf_job_valid,
              buf_load_job_ready,
              sel_pre_wr_en,
              sel_pre_job_valid
            }
        )) begin
      fail("a handshake or strobe is unknown");
    end
  endtask

  // CLOCKED CHECKS AND MODELS
  // One block in a fixed order, so that events of one cycle are seen in pipeline order.
  always @(posedge clk) begin
    if (!rst_n && !rst_n_q) begin
      checks++;
      if (load_bmem_rd_valid || load_sched_release_valid || sel_pre_wr_en || sel_pre_job_valid) begin
        fail("request, release, write or job valid while rst_n is low");
      end
    end
    if (in_reset) begin
      est_load_job_valid <= 1'b0;
      load_bmem_rd_ready <= 1'b0;
      bmem_load_rd_valid <= 1'b0;
      sel_pre_free <= 1'b0;
      sel_pre_job_ready <= 1'b0;
      req_pending  = 1'b0;
      load_pending = 1'b0;
      out_pending  = 1'b0;
    end else begin
      check_known();
      memory_request();
      loader_write();
      loader_release();
      loader_transfer();
      prefilter_write();
      prefilter_transfer();
      memory_drive();
      prefilter_drive();
      estimator_drive();
    end
  end

  // RESETS IN MID-JOB
  // Reset k aims at step k mod 4 of a job (load, selection, copy, output wait) and is a soft
  // reset for k / 4 even and rst_n otherwise. The next job is offered in the first cycle after.
  int unsigned hits[4][2];

  function automatic bit in_step(input int step);
    bit selecting;
    selecting = select_q.size() > 0 && !sel_pre_job_valid;
    if (step == 0) return write_q.size() > 0 && read_count[write_q[0]] > 0;
    if (step == 1) return selecting && is_burst(select_q[0]) && pre_writes == 0;
    if (step == 2) return selecting && pre_writes > 0;
    return sel_pre_job_valid;
  endfunction

  task automatic drop_in_flight();
    aborted += load_q.size() + select_q.size();
    load_q.delete();
    read_q.delete();
    write_q.delete();
    release_q.delete();
    select_q.delete();
    region_held = '{default: 1'b0};
    pipe_data.delete();
    pipe_due.delete();
    pipe_job.delete();
    stall_left = 0;
    prefilter_clear();
    est_load_job_valid = 1'b0;
    offered_job = -1;
  endtask

  task automatic offer_first();
    sel_pre_free = 1'b1;
    if (next_job < num_jobs) begin
      offered_job = next_job;
      est_load_job_valid = 1'b1;
      est_load_job_desc = job_desc[next_job];
      est_load_job_sync = job_sync[next_job];
      est_load_job_chan = job_chan[next_job];
      gap_count = 0;
      first_offer_job = next_job;
      first_offer_cycle = cycle;
      first_offers++;
    end
  endtask

  initial begin
    int step;
    int kind;
    int delay;
    @(posedge rst_n);
    while (resets_done < resets_wanted) begin
      step = resets_done % 4;
      kind = (resets_done / 4) % 2;
      while (!in_step(step)) @(negedge clk);
      delay = (step == 0) ? $urandom_range(300, 0) : (step == 2) ? $urandom_range(120, 0) : 0;
      repeat (delay) @(negedge clk);
      if (!in_step(step)) continue;
      hits[step][kind]++;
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
    if (!$value$plusargs("mem_ready_pct=%d", mem_ready_pct)) mem_ready_pct = 60;
    if (!$value$plusargs("mem_stall_permille=%d", mem_stall_permille)) mem_stall_permille = 3;
    if (!$value$plusargs("mem_stall_max=%d", mem_stall_max)) mem_stall_max = 600;
    if (!$value$plusargs("pre_ready_pct=%d", pre_ready_pct)) pre_ready_pct = 50;
    if (!$value$plusargs("pre_free_pct=%d", pre_free_pct)) pre_free_pct = 75;
    if (!$value$plusargs("pre_hold_max=%d", pre_hold_max)) pre_hold_max = 500;
    if (!$value$plusargs("pre_free_anytime=%d", pre_free_anytime)) pre_free_anytime = 0;
    if (!$value$plusargs("job_gap_max=%d", job_gap_max)) job_gap_max = 30;
    if (!$value$plusargs("resets=%d", resets_wanted)) resets_wanted = 0;
    if (!$value$plusargs("check_budget=%d", check_budget)) check_budget = 0;
    if (!$value$plusargs("tb_seed=%d", tb_seed)) tb_seed = 5;
    void'($urandom(tb_seed));
    if (mem_latency < 1) mem_latency = 1;
    if (mem_stall_max < 8) mem_stall_max = 8;
    load_case();
    prefilter_clear();
    region_held = '{default: 1'b0};

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    offer_first();

    fork
      begin
        while (!(next_job == num_jobs && offered_job < 0 && load_q.size() == 0 &&
                 select_q.size() == 0)) begin
          @(posedge clk);
        end
        repeat (50) @(posedge clk);
      end
      begin
        repeat (Timeout) @(posedge clk);
        fail($sformatf(
             "time-out with job %0d next, %0d in the loader, %0d in the selector",
             next_job,
             load_q.size(),
             select_q.size()
             ));
      end
    join_any

    checks++;
    if (outputs + aborted != num_jobs) begin
      fail($sformatf("%0d outputs and %0d aborted jobs for %0d jobs", outputs, aborted, num_jobs));
    end
    checks++;
    if (outputs == 0 || burst_outputs == 0) fail("no burst job came out");
    checks++;
    if (resets_done != resets_wanted) fail("not every reset was applied");
    if (resets_wanted > 0) begin
      for (int s = 0; s < 4; s++) begin
        for (int k = 0; k < 2; k++) begin
          checks++;
          if (hits[s][k] == 0) fail($sformatf("no %s hit job step %0d", k ? "rst_n" : "clear", s));
        end
      end
      $display(
          "resets in load %0d/%0d, selection %0d/%0d, copy %0d/%0d, output %0d/%0d (clear/rst_n)",
          hits[0][0], hits[0][1], hits[1][0], hits[1][1], hits[2][0], hits[2][1], hits[3][0],
          hits[3][1]);
      $display("first job after each of %0d resets taken within %0d cycles of the offer",
               first_offers - 1, first_offer_wait_max);
    end

    $display("jobs %0d: %0d bursts and %0d no-burst out, %0d aborted, %0d releases, %0d reads",
             num_jobs, burst_outputs, no_burst_outputs, aborted, releases, mem_reads);
    $display(
        "prefilter writes %0d, free low for %0d cycles with a job waiting, %0d times in a copy",
        pre_writes_total, free_wait_cycles, free_drops_in_copy);
    $display("prefilter ready low for %0d cycles with a job offered", pre_stalled_cycles);
    $display("bursts with zero noise %0d", zero_noise_seen);
    $display("burst cycles: loader %0d to %0d, selector %0d to %0d", load_cycles_min,
             load_cycles_max, select_cycles_min, select_cycles_max);
    if (checks == 0) fail("no checks were made");
    if (errors == 0) begin
      $display("TEST PASSED %0d checks, %0d jobs out, %0d aborted", checks, outputs, aborted);
    end else begin
      $display("TEST FAILED %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
