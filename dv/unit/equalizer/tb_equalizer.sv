module tb_equalizer;

  import pyr_pkg::*;

  localparam int unsigned MaxJobs = 64;
  localparam int unsigned MaxSyms = BurstSymbols;
  localparam int unsigned BufEntries = ZLen;
  localparam int unsigned BmMax = (1 << (MetricW - 1)) - 1;
  localparam int EventClearRun = 1;
  localparam int EventResetRun = 2;
  localparam int EventClearOut = 3;
  localparam int EventResetOut = 4;
  localparam longint TimeoutCycles = 400000;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic regs_dp_clear = 1'b0;
  logic [1:0][LayoutFields-1:0][7:0] regs_eq_layout;
  logic [1:0][NumTsc-1:0][MidambleLen-1:0] regs_eq_midambles;
  logic pre_eq_free;
  logic pre_eq_wr_en = 1'b0;
  logic [ZAddrW-1:0] pre_eq_wr_addr = '0;
  ch_iq_t pre_eq_wr_data = '0;
  logic pre_eq_job_valid = 1'b0;
  logic pre_eq_job_ready;
  job_desc_t pre_eq_job_desc = '0;
  sync_result_t pre_eq_job_sync = '0;
  burst_meas_t pre_eq_job_meas = '0;
  pre_result_t pre_eq_job_pre = '0;
  logic eq_demap_job_valid;
  logic eq_demap_job_ready = 1'b0;
  job_desc_t eq_demap_job_desc;
  sync_result_t eq_demap_job_sync;
  burst_meas_t eq_demap_job_meas;
  logic [Sigma2W-1:0] eq_demap_job_sigma2;
  logic eq_demap_sym_valid;
  logic eq_demap_sym_ready = 1'b0;
  eq_symbol_t eq_demap_sym;
  logic eq_demap_sym_last;

  always #5 clk = ~clk;

  pyr_equalizer u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_dp_clear      (regs_dp_clear),
      .regs_eq_layout     (regs_eq_layout),
      .regs_eq_midambles  (regs_eq_midambles),
      .pre_eq_free        (pre_eq_free),
      .pre_eq_wr_en       (pre_eq_wr_en),
      .pre_eq_wr_addr     (pre_eq_wr_addr),
      .pre_eq_wr_data     (pre_eq_wr_data),
      .pre_eq_job_valid   (pre_eq_job_valid),
      .pre_eq_job_ready   (pre_eq_job_ready),
      .pre_eq_job_desc    (pre_eq_job_desc),
      .pre_eq_job_sync    (pre_eq_job_sync),
      .pre_eq_job_meas    (pre_eq_job_meas),
      .pre_eq_job_pre     (pre_eq_job_pre),
      .eq_demap_job_valid (eq_demap_job_valid),
      .eq_demap_job_ready (eq_demap_job_ready),
      .eq_demap_job_desc  (eq_demap_job_desc),
      .eq_demap_job_sync  (eq_demap_job_sync),
      .eq_demap_job_meas  (eq_demap_job_meas),
      .eq_demap_job_sigma2(eq_demap_job_sigma2),
      .eq_demap_sym_valid (eq_demap_sym_valid),
      .eq_demap_sym_ready (eq_demap_sym_ready),
      .eq_demap_sym       (eq_demap_sym),
      .eq_demap_sym_last  (eq_demap_sym_last)
  );

  // CASE DATA
  int num_jobs;
  int ready_pct;
  int gap_max;
  int cycle_bound[2];  // per table bank, 0 when not timed
  int min_saturated;
  int job_no_burst[MaxJobs];
  int job_gmsk[MaxJobs];
  int job_tsc[MaxJobs];
  int job_bank[MaxJobs];
  int job_event[MaxJobs];
  int job_event_delay[MaxJobs];
  longint job_sigma2[MaxJobs];
  int tap_right[MaxJobs][2*MaxTaps];
  int tap_left[MaxJobs][2*MaxTaps];
  int sample[MaxJobs][2*BufEntries];
  int exp_count[MaxJobs];
  int exp_check_tx[MaxJobs];
  int exp_index[MaxJobs][MaxSyms];
  int exp_decision[MaxJobs][MaxSyms];
  int exp_metric[MaxJobs][MaxSyms][MaxStates];
  int exp_error[MaxJobs][MaxSyms];
  int exp_last[MaxJobs][MaxSyms];
  int exp_tx[MaxJobs][MaxSyms];
  job_desc_t sent_desc[MaxJobs];
  sync_result_t sent_sync[MaxJobs];
  burst_meas_t sent_meas[MaxJobs];

  function automatic longint read_int(input int fd, input string what);
    longint value;
    int got;
    got = $fscanf(fd, "%d", value);
    if (got != 1) $fatal(1, "reading %s: no number", what);
    return value;
  endfunction

  task automatic read_case();
    string casedir;
    int fd;
    if (!$value$plusargs("casedir=%s", casedir)) $fatal(1, "no +casedir");

    fd = $fopen({casedir, "/tables.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open tables.txt");
    for (int bank = 0; bank < 2; bank++) begin
      for (int f = 0; f < LayoutFields; f++) begin
        regs_eq_layout[bank][f] = 8'(read_int(fd, "layout"));
      end
    end
    for (int bank = 0; bank < 2; bank++) begin
      for (int t = 0; t < NumTsc; t++) begin
        regs_eq_midambles[bank][t] = MidambleLen'(read_int(fd, "midamble"));
      end
    end
    $fclose(fd);

    fd = $fopen({casedir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open jobs.txt");
    num_jobs      = int'(read_int(fd, "job count"));
    ready_pct     = int'(read_int(fd, "ready percentage"));
    gap_max       = int'(read_int(fd, "gap"));
    for (int bank = 0; bank < 2; bank++) cycle_bound[bank] = int'(read_int(fd, "cycle bound"));
    min_saturated = int'(read_int(fd, "saturation count"));
    if (num_jobs < 1 || num_jobs > MaxJobs) $fatal(1, "job count %0d out of range", num_jobs);
    for (int j = 0; j < num_jobs; j++) begin
      job_no_burst[j]    = int'(read_int(fd, "no burst"));
      job_gmsk[j]        = int'(read_int(fd, "modulation"));
      job_tsc[j]         = int'(read_int(fd, "tsc"));
      job_bank[j]        = int'(read_int(fd, "bank"));
      job_event[j]       = int'(read_int(fd, "event"));
      job_event_delay[j] = int'(read_int(fd, "event delay"));
      job_sigma2[j]      = read_int(fd, "sigma2");
      for (int k = 0; k < 2 * MaxTaps; k++) tap_right[j][k] = int'(read_int(fd, "right taps"));
      for (int k = 0; k < 2 * MaxTaps; k++) tap_left[j][k] = int'(read_int(fd, "left taps"));
      for (int k = 0; k < 2 * BufEntries; k++) sample[j][k] = int'(read_int(fd, "samples"));
    end
    $fclose(fd);

    fd = $fopen({casedir, "/expected.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open expected.txt");
    for (int j = 0; j < num_jobs; j++) begin
      exp_count[j]    = int'(read_int(fd, "symbol count"));
      exp_check_tx[j] = int'(read_int(fd, "tx check"));
      for (int k = 0; k < exp_count[j]; k++) begin
        exp_index[j][k]    = int'(read_int(fd, "index"));
        exp_decision[j][k] = int'(read_int(fd, "decision"));
        for (int x = 0; x < MaxStates; x++) exp_metric[j][k][x] = int'(read_int(fd, "metric"));
        exp_error[j][k] = int'(read_int(fd, "error"));
        exp_last[j][k]  = int'(read_int(fd, "last"));
        exp_tx[j][k]    = int'(read_int(fd, "tx"));
      end
    end
    $fclose(fd);
  endtask

  // SCOREBOARD
  longint cycle = 0;
  int checks = 0;
  int errors = 0;
  int epoch = 0;
  int inflight[$];
  int cur_job = -1;
  int cur_sym = 0;
  int completed = 0;
  int aborted = 0;
  int symbols_seen = 0;
  int tx_checks = 0;
  int saturated = 0;
  int stalls = 0;
  int events_done = 0;
  int events_pending = 0;
  int events_in_run = 0;
  int events_in_drain = 0;
  int first_cycle_checks = 0;
  longint start_cycle[MaxJobs];
  longint transfer_cycle[MaxJobs];
  longint last_done_cycle = 0;
  longint worst_cycles[2] = '{0, 0};
  longint sum_cycles[2] = '{0, 0};
  int timed_bursts[2] = '{0, 0};

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
  endtask

  task automatic finish_job(input int j);
    longint spent;
    completed++;
    spent = cycle - ((transfer_cycle[j] > last_done_cycle) ? transfer_cycle[j] : last_done_cycle);
    last_done_cycle = cycle;
    $display("%0d: job %0d done, %0d cycles", cycle, j, spent);
    if (!job_no_burst[j] && !job_gmsk[j] && ready_pct == 100 && cycle_bound[job_bank[j]] != 0) begin
      timed_bursts[job_bank[j]]++;
      sum_cycles[job_bank[j]] += spent;
      if (spent > worst_cycles[job_bank[j]]) worst_cycles[job_bank[j]] = spent;
      checks++;
      if (spent > cycle_bound[job_bank[j]]) begin
        fail($sformatf("job %0d: 8PSK burst of bank %0d took %0d cycles, bound %0d", j, job_bank[j],
                       spent, cycle_bound[job_bank[j]]));
      end
    end
  endtask

  task automatic check_job_out();
    int j;
    if (inflight.size() == 0) begin
      fail("output job with no job in flight");
      return;
    end
    if (cur_job >= 0) fail($sformatf("job %0d started before job %0d ended", inflight[0], cur_job));
    j = inflight.pop_front();
    checks++;
    if (eq_demap_job_desc !== sent_desc[j] || eq_demap_job_sync !== sent_sync[j] ||
        eq_demap_job_meas !== sent_meas[j] || eq_demap_job_sigma2 !== Sigma2W'(job_sigma2[j])) begin
      fail($sformatf("job %0d: descriptor, results or sigma2 changed on the way through", j));
    end
    if (job_no_burst[j] != 0) begin
      finish_job(j);
    end else begin
      cur_job = j;
      cur_sym = 0;
      if (job_event[j] == EventClearRun || job_event[j] == EventResetRun) begin
        start_event(job_event[j] == EventClearRun, job_event_delay[j]);
      end
    end
  endtask

  task automatic check_symbol();
    int j;
    int k;
    bit bad;
    symbols_seen++;
    if (cur_job < 0) begin
      fail("symbol outside a job");
      return;
    end
    j = cur_job;
    k = cur_sym;
    if (k >= exp_count[j]) begin
      fail($sformatf("job %0d: more than %0d symbols", j, exp_count[j]));
      return;
    end
    checks++;
    bad = (int'(eq_demap_sym.index) != exp_index[j][k]) ||
        (int'(eq_demap_sym.decision) != exp_decision[j][k]) ||
        (int'(eq_demap_sym.error) != exp_error[j][k]) || (int'(eq_demap_sym_last) != exp_last[j][k]);
    for (int x = 0; x < MaxStates; x++) begin
      if (int'(eq_demap_sym.metric[x]) != exp_metric[j][k][x]) bad = 1'b1;
    end
    if (bad) begin
      string got_metrics;
      string exp_metrics;
      got_metrics = "";
      exp_metrics = "";
      for (int x = 0; x < MaxStates; x++) begin
        got_metrics = {got_metrics, $sformatf(" %0d", eq_demap_sym.metric[x])};
        exp_metrics = {exp_metrics, $sformatf(" %0d", exp_metric[j][k][x])};
      end
      fail($sformatf(
           "job %0d symbol %0d: got index %0d decision %0d error %0d last %0b metrics%s, expected index %0d decision %0d error %0d last %0d metrics%s",
           j,
           k,
           eq_demap_sym.index,
           eq_demap_sym.decision,
           eq_demap_sym.error,
           eq_demap_sym_last,
           got_metrics,
           exp_index[j][k],
           exp_decision[j][k],
           exp_error[j][k],
           exp_last[j][k],
           exp_metrics
           ));
    end
    if (exp_check_tx[j] != 0) begin
      tx_checks++;
      checks++;
      if (int'(eq_demap_sym.decision) != exp_tx[j][k]) begin
        fail($sformatf(
             "job %0d symbol %0d: decision %0d differs from the transmitted %0d",
             j,
             eq_demap_sym.index,
             eq_demap_sym.decision,
             exp_tx[j][k]
             ));
      end
    end
    if (int'(eq_demap_sym.error) == BmMax) saturated++;
    for (int x = 0; x < MaxStates; x++) begin
      if (int'(eq_demap_sym.metric[x]) > BmMax && int'(eq_demap_sym.metric[x]) != (1 << MetricW) - 1) begin
        saturated++;
      end
    end
    cur_sym++;
    if ((job_event[j] == EventClearOut || job_event[j] == EventResetOut) &&
        cur_sym == job_event_delay[j] && !eq_demap_sym_last) begin
      start_event(job_event[j] == EventClearOut, 0);
    end
    if (eq_demap_sym_last) begin
      if (cur_sym != exp_count[j]) begin
        fail($sformatf("job %0d: last after %0d of %0d symbols", j, cur_sym, exp_count[j]));
      end
      cur_job = -1;
      finish_job(j);
    end
  endtask

  // DEMAPPER MODEL
  always @(negedge clk) begin
    eq_demap_job_ready <= ($urandom_range(99) < ready_pct);
    eq_demap_sym_ready <= ($urandom_range(99) < ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && !regs_dp_clear) begin
      if (eq_demap_job_valid && eq_demap_job_ready) check_job_out();
      if (eq_demap_sym_valid && eq_demap_sym_ready) check_symbol();
      if (eq_demap_sym_valid && !eq_demap_sym_ready) stalls++;
    end
  end

  // RESETS
  task automatic drop_in_flight();
    $display("%0d: reset drops job %0d after %0d symbols and %0d queued jobs", cycle, cur_job,
             cur_sym, inflight.size());
    if (cur_job >= 0) aborted++;
    aborted += inflight.size();
    if (cur_job < 0 && inflight.size() == 0) fail("reset event found no job in flight");
    inflight.delete();
    cur_job = -1;
    last_done_cycle = cycle;
  endtask

  // A burst job between its job transfer and its first symbol is in set-up or the trellis.
  task automatic note_event_place();
    if (cur_job >= 0 && cur_sym == 0) events_in_run++;
    if (cur_job >= 0 && cur_sym > 0) events_in_drain++;
  endtask

  task automatic start_event(input bit is_soft, input int delay);
    events_pending++;
    fork
      begin
        automatic bit event_soft = is_soft;
        automatic int event_delay = delay;
        repeat (event_delay) @(posedge clk);
        apply_event(event_soft);
      end
    join_none
  endtask

  task automatic apply_event(input bit is_soft);
    @(posedge clk);
    if (is_soft) begin
      #1;
      note_event_place();
      regs_dp_clear = 1'b1;
      epoch++;
      drop_in_flight();
      repeat (2) @(posedge clk);
      #1 regs_dp_clear = 1'b0;
    end else begin
      #3;
      note_event_place();
      rst_n = 1'b0;
      epoch++;
      drop_in_flight();
      repeat (3) @(posedge clk);
      #1 rst_n = 1'b1;
    end
    events_done++;
    events_pending--;
  endtask

  // PREFILTER MODEL
  task automatic drive_idle();
    pre_eq_wr_en = 1'b0;
    pre_eq_job_valid = 1'b0;
  endtask

  // Returns in the cycle in which a reset has just ended, after the ports have settled.
  task automatic wait_up();
    while (!rst_n || regs_dp_clear) begin
      @(posedge clk);
      #1;
    end
    #1;
  endtask

  task automatic make_payload(input int j);
    logic [511:0] bits;
    for (int w = 0; w < 16; w++) bits[w*32+:32] = $urandom;
    sent_desc[j] = job_desc_t'(bits);
    for (int w = 0; w < 16; w++) bits[w*32+:32] = $urandom;
    sent_sync[j] = sync_result_t'(bits);
    for (int w = 0; w < 16; w++) bits[w*32+:32] = $urandom;
    sent_meas[j] = burst_meas_t'(bits);
    sent_desc[j].table_bank = job_bank[j][0];
    sent_sync[j].no_burst = job_no_burst[j][0];
    sent_sync[j].modulation = (job_gmsk[j] != 0) ? MOD_GMSK : MOD_8PSK;
    sent_sync[j].tsc = TscW'(job_tsc[j]);
  endtask

  task automatic send_job(input int j, input bit first_after_reset, output bit lost);
    int my_epoch;
    int gap;
    my_epoch = epoch;
    lost = 1'b0;
    gap = first_after_reset ? 0 : $urandom_range(gap_max);
    repeat (gap) begin
      @(posedge clk);
      #1;
      if (epoch != my_epoch) begin
        lost = 1'b1;
        return;
      end
    end
    if (first_after_reset) begin
      checks++;
      first_cycle_checks++;
      if (!pre_eq_free) fail("no bank free in the first cycle after a reset");
    end
    while (!pre_eq_free) begin
      @(posedge clk);
      #1;
      if (epoch != my_epoch) begin
        lost = 1'b1;
        return;
      end
    end

    // BURST BUFFER
    for (int entry = 0; entry < BufEntries; entry++) begin
      pre_eq_wr_en = 1'b1;
      pre_eq_wr_addr = ZAddrW'(entry);
      pre_eq_wr_data.i = ChW'(sample[j][2*entry]);
      pre_eq_wr_data.q = ChW'(sample[j][2*entry+1]);
      @(posedge clk);
      #1;
      pre_eq_wr_en = 1'b0;
      if (epoch != my_epoch) begin
        lost = 1'b1;
        return;
      end
      if (gap_max > 0 && $urandom_range(7) == 0) begin
        @(posedge clk);
        #1;
        if (epoch != my_epoch) begin
          lost = 1'b1;
          return;
        end
      end
    end

    // JOB TRANSFER
    pre_eq_job_desc = sent_desc[j];
    pre_eq_job_sync = sent_sync[j];
    pre_eq_job_meas = sent_meas[j];
    for (int k = 0; k < MaxTaps; k++) begin
      pre_eq_job_pre.b_right[k].i = ChW'(tap_right[j][2*k]);
      pre_eq_job_pre.b_right[k].q = ChW'(tap_right[j][2*k+1]);
      pre_eq_job_pre.b_left[k].i  = ChW'(tap_left[j][2*k]);
      pre_eq_job_pre.b_left[k].q  = ChW'(tap_left[j][2*k+1]);
    end
    pre_eq_job_pre.sigma2 = Sigma2W'(job_sigma2[j]);
    pre_eq_job_valid = 1'b1;
    forever begin
      @(posedge clk);
      if (epoch != my_epoch) begin
        #1 drive_idle();
        lost = 1'b1;
        return;
      end
      if (pre_eq_job_ready) break;
      #1;
    end
    transfer_cycle[j] = cycle;
    inflight.push_back(j);
    #1 pre_eq_job_valid = 1'b0;
  endtask

  // MAIN
  initial begin
    int j;
    int seen_epoch;
    bit lost;
    bit first_after_reset;
    // Assert the reset with an edge, as the block sees it after power-up.
    #1 rst_n = 1'b0;
    read_case();
    for (int k = 0; k < num_jobs; k++) make_payload(k);
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    j = 0;
    seen_epoch = epoch;
    first_after_reset = 1'b1;
    while (j < num_jobs) begin
      wait_up();
      if (epoch != seen_epoch) begin
        seen_epoch = epoch;
        first_after_reset = 1'b1;
      end
      send_job(j, first_after_reset, lost);
      drive_idle();
      if (lost) continue;
      first_after_reset = 1'b0;
      j++;
    end

    fork
      begin
        while (inflight.size() != 0 || cur_job >= 0 || events_pending != 0) @(posedge clk);
      end
      begin
        while (cycle < TimeoutCycles) @(posedge clk);
        fail($sformatf("time-out with %0d jobs in flight", inflight.size() + (cur_job >= 0)));
      end
    join_any
    disable fork;
    repeat (10) @(posedge clk);

    checks++;
    if (completed + aborted != num_jobs) begin
      fail($sformatf(
           "%0d jobs completed and %0d lost to resets, %0d sent", completed, aborted, num_jobs));
    end
    if (min_saturated > 0) begin
      checks++;
      if (saturated < min_saturated) begin
        fail($sformatf(
             "only %0d saturated metrics, the stress case needs %0d", saturated, min_saturated));
      end
    end
    if (events_done > 0) begin
      checks++;
      if (events_in_run == 0 || events_in_drain == 0) begin
        fail($sformatf(
             "resets hit the trellis %0d times and the output %0d times, need both",
             events_in_run,
             events_in_drain
             ));
      end
    end
    for (int bank = 0; bank < 2; bank++) begin
      if (timed_bursts[bank] > 0) begin
        $display("8PSK burst cycles, bank %0d: worst %0d, mean %0d over %0d bursts (bound %0d)", bank,
                 worst_cycles[bank], sum_cycles[bank] / timed_bursts[bank], timed_bursts[bank],
                 cycle_bound[bank]);
      end
    end
    if (checks == 0) $fatal(1, "no checks ran");
    if (errors == 0) begin
      $display(
          "TEST PASSED %0d checks, %0d jobs (%0d lost to %0d resets), %0d symbols, %0d against transmitted, %0d saturated metrics, %0d stalls",
          checks, completed, aborted, events_done, symbols_seen, tx_checks, saturated, stalls);
    end else begin
      $display("TEST FAILED %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
