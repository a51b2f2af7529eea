module tb_prefilter;

  import pyr_pkg::*;
  import pyr_pre_pkg::FfTaps;
  import pyr_pre_pkg::ShiftW;

  localparam int unsigned MaxJobs = 32;
  localparam int unsigned CycleBudget = 4000;
  localparam int EventClear = 1;
  localparam int EventReset = 2;
  localparam longint TimeoutCycles = 600000;
  localparam int unsigned SolverPerDir = 2 + 2 * FfTaps + 2 * MaxTaps;  // shift, sigma2, fq, b

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic regs_dp_clear = 1'b0;
  logic [1:0][LayoutFields-1:0][7:0] regs_pre_layout;
  logic sel_pre_free;
  logic sel_pre_wr_en = 1'b0;
  logic [ZAddrW-1:0] sel_pre_wr_addr = '0;
  ch_iq_t sel_pre_wr_data = '0;
  logic sel_pre_job_valid = 1'b0;
  logic sel_pre_job_ready;
  job_desc_t sel_pre_job_desc = '0;
  sync_result_t sel_pre_job_sync = '0;
  burst_meas_t sel_pre_job_meas = '0;
  comb_result_t sel_pre_job_comb = '0;
  logic pre_eq_free;
  logic pre_eq_wr_en;
  logic [ZAddrW-1:0] pre_eq_wr_addr;
  ch_iq_t pre_eq_wr_data;
  logic pre_eq_job_valid;
  logic pre_eq_job_ready;
  job_desc_t pre_eq_job_desc;
  sync_result_t pre_eq_job_sync;
  burst_meas_t pre_eq_job_meas;
  pre_result_t pre_eq_job_pre;

  always #5 clk = ~clk;

  pyr_prefilter u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_dp_clear    (regs_dp_clear),
      .regs_pre_layout  (regs_pre_layout),
      .sel_pre_free     (sel_pre_free),
      .sel_pre_wr_en    (sel_pre_wr_en),
      .sel_pre_wr_addr  (sel_pre_wr_addr),
      .sel_pre_wr_data  (sel_pre_wr_data),
      .sel_pre_job_valid(sel_pre_job_valid),
      .sel_pre_job_ready(sel_pre_job_ready),
      .sel_pre_job_desc (sel_pre_job_desc),
      .sel_pre_job_sync (sel_pre_job_sync),
      .sel_pre_job_meas (sel_pre_job_meas),
      .sel_pre_job_comb (sel_pre_job_comb),
      .pre_eq_free      (pre_eq_free),
      .pre_eq_wr_en     (pre_eq_wr_en),
      .pre_eq_wr_addr   (pre_eq_wr_addr),
      .pre_eq_wr_data   (pre_eq_wr_data),
      .pre_eq_job_valid (pre_eq_job_valid),
      .pre_eq_job_ready (pre_eq_job_ready),
      .pre_eq_job_desc  (pre_eq_job_desc),
      .pre_eq_job_sync  (pre_eq_job_sync),
      .pre_eq_job_meas  (pre_eq_job_meas),
      .pre_eq_job_pre   (pre_eq_job_pre)
  );

  // CASE
  int num_jobs;
  int ready_pct;
  int free_low_pct;
  int gap_max;
  int check_cycles;
  real bound_y;
  int job_no_burst[MaxJobs];
  int job_bank[MaxJobs];
  int job_taps[MaxJobs];
  int job_event[MaxJobs];
  int job_delay[MaxJobs];
  longint job_sigma2[MaxJobs];
  int job_c[MaxJobs][2*MaxTaps];
  int job_z[MaxJobs][2*ZLen];
  int exp_count[MaxJobs];
  longint exp_sigma2[MaxJobs];
  int exp_b[MaxJobs][4*MaxTaps];
  int exp_entry[MaxJobs][BurstSymbols];
  int exp_y[MaxJobs][2*BurstSymbols];
  real dbl_y[MaxJobs][2*BurstSymbols];
  job_desc_t sent_desc[MaxJobs];
  sync_result_t sent_sync[MaxJobs];
  burst_meas_t sent_meas[MaxJobs];
  bit check_solver = 1'b0;
  longint exp_solver[MaxJobs][2][SolverPerDir];

  int checks = 0;
  int errors = 0;
  int jobs_checked = 0;
  int no_burst_checked = 0;
  int jobs_lost = 0;
  int entries_checked = 0;
  int solver_checked = 0;
  int rail_steps = 0;
  int worst_cycles = 0;
  real worst_y_ratio = 0.0;
  int free_low_cycles = 0;
  int ready_low_cycles = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
  endtask

  task automatic read_case();
    string casedir;
    int fd;
    int got;
    int layout_value;
    real value;
    if (!$value$plusargs("casedir=%s", casedir)) $fatal(1, "no +casedir");
    fd = $fopen({casedir, "/config.txt"}, "r");
    if (fd == 0) $fatal(1, "no config.txt");
    got = $fscanf(fd, "%d %d %d %d %d", num_jobs, ready_pct, free_low_pct, gap_max, check_cycles);
    if (num_jobs > MaxJobs) $fatal(1, "too many jobs");
    for (int bank = 0; bank < 2; bank++) begin
      for (int f = 0; f < LayoutFields; f++) begin
        got = $fscanf(fd, "%d", layout_value);
        regs_pre_layout[bank][f] = 8'(layout_value);
      end
    end
    got = $fscanf(fd, "%f", bound_y);
    $fclose(fd);
    fd = $fopen({casedir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "no jobs.txt");
    for (int j = 0; j < num_jobs; j++) begin
      got = $fscanf(
          fd,
          "%d %d %d %d %d %d",
          job_no_burst[j],
          job_bank[j],
          job_taps[j],
          job_event[j],
          job_delay[j],
          job_sigma2[j]
      );
      for (int k = 0; k < 2 * MaxTaps; k++) got = $fscanf(fd, "%d", job_c[j][k]);
      for (int k = 0; k < 2 * ZLen; k++) got = $fscanf(fd, "%d", job_z[j][k]);
    end
    $fclose(fd);
    fd = $fopen({casedir, "/expected.txt"}, "r");
    if (fd == 0) $fatal(1, "no expected.txt");
    for (int j = 0; j < num_jobs; j++) begin
      got = $fscanf(fd, "%d %d", exp_count[j], exp_sigma2[j]);
      if (job_no_burst[j] != 0) continue;
      for (int k = 0; k < 4 * MaxTaps; k++) got = $fscanf(fd, "%d", exp_b[j][k]);
      for (int n = 0; n < exp_count[j]; n++) begin
        got = $fscanf(fd, "%d %d %d %f", exp_entry[j][n], exp_y[j][2*n], exp_y[j][2*n+1], value);
        dbl_y[j][2*n] = value;
        got = $fscanf(fd, "%f", value);
        dbl_y[j][2*n+1] = value;
      end
    end
    $fclose(fd);
    if (got != 1) $fatal(1, "case files end early");

    // solver results of each burst, where the case gives them
    fd = $fopen({casedir, "/solver_exp.txt"}, "r");
    if ((fd == 0) && $test$plusargs("saturate")) $fatal(1, "no solver_exp.txt");
    if (fd != 0) begin
      check_solver = 1'b1;
      for (int j = 0; j < num_jobs; j++) begin
        int present;
        got = $fscanf(fd, "%d", present);
        if (present == 0) continue;
        for (int d = 0; d < 2; d++) begin
          for (int k = 0; k < SolverPerDir; k++) got = $fscanf(fd, "%d", exp_solver[j][d][k]);
        end
      end
      $fclose(fd);
      if (got != 1) $fatal(1, "solver_exp.txt ends early");
    end
    read_rails(casedir);
  endtask

  // The generator counts, from the model, how often each saturating step of the expected values
  // clipped at either rail. Every rail that legal inputs can reach must have been hit.
  task automatic read_rails(input string casedir);
    int fd;
    int got;
    string line;
    string step;
    int positive;
    int negative;
    int need_positive;
    int need_negative;
    fd = $fopen({casedir, "/saturation.txt"}, "r");
    if ((fd == 0) && $test$plusargs("saturate")) $fatal(1, "no saturation.txt");
    if (fd == 0) return;
    while ($fgets(line, fd) != 0) begin
      got = $sscanf(line, "%s %d %d %d %d", step, positive, negative, need_positive, need_negative);
      if (got != 5) continue;
      $write("saturation %s", line);
      rail_steps++;
      checks += 2;
      if ((need_positive != 0) && (positive == 0)) fail({step, ": positive rail never reached"});
      if ((need_negative != 0) && (negative == 0)) fail({step, ": negative rail never reached"});
    end
    $fclose(fd);
    if (rail_steps == 0) fail("saturation.txt holds no step");
  endtask

  // EVENTS
  // A clear or reset drops every job not yet passed on, and the sender goes on with the next one.
  logic abort = 1'b0;
  int next_send = 0;
  longint in_fire_cycle[MaxJobs];
  longint out_fire_cycle = 0;
  int queue[$];

  task automatic apply_event(input int kind);
    abort = 1'b1;
    #2;
    $display("event %0d at cycle %0d, %0d jobs in the stage, output valid %0d ready %0d", kind,
             cycle, queue.size(), pre_eq_job_valid, pre_eq_job_ready);
    sel_pre_wr_en = 1'b0;
    sel_pre_job_valid = 1'b0;
    if (kind == EventReset) begin
      rst_n = 1'b0;
      #3;
      checks++;
      if (sel_pre_free || sel_pre_job_ready || pre_eq_job_valid || pre_eq_wr_en) begin
        fail("valid or ready high while rst_n is low");
      end
      #24;
      rst_n = 1'b1;
    end else begin
      @(negedge clk);
      regs_dp_clear = 1'b1;
      #1;
      checks++;
      if (sel_pre_free || sel_pre_job_ready) fail("input open during the soft reset");
      repeat (2) @(negedge clk);
      regs_dp_clear = 1'b0;
    end
    jobs_lost += queue.size();
    queue.delete();
    eq_reset();
    abort = 1'b0;
  endtask

  // SELECTOR SIDE
  // Returns 0 when a clear or reset cut the job off before its transfer.
  task automatic send_job(input int j, output bit sent);
    logic [$bits(job_desc_t)-1:0] desc_bits;
    logic [$bits(sync_result_t)-1:0] sync_bits;
    logic [$bits(burst_meas_t)-1:0] meas_bits;
    for (int k = 0; k < $bits(job_desc_t); k += 32) desc_bits[k+:32] = $urandom;
    for (int k = 0; k < $bits(sync_result_t); k += 32) sync_bits[k+:32] = $urandom;
    for (int k = 0; k < $bits(burst_meas_t); k += 32) meas_bits[k+:32] = $urandom;
    sent_desc[j] = job_desc_t'(desc_bits);
    sent_sync[j] = sync_result_t'(sync_bits);
    sent_meas[j] = burst_meas_t'(meas_bits);
    sent_desc[j].table_bank = job_bank[j][0];
    sent_desc[j].num_taps = TapsW'(job_taps[j]);
    sent_sync[j].no_burst = (job_no_burst[j] != 0);
    sent = 1'b0;

    // burst buffer
    for (int e = 0; e < ZLen; e++) begin
      while ((gap_max > 0) && ($urandom_range(
          0, 3
      ) == 0)) begin
        sel_pre_wr_en = 1'b0;
        @(posedge clk);
        #1;
        if (abort) return;
      end
      while (!sel_pre_free) begin
        sel_pre_wr_en = 1'b0;
        @(posedge clk);
        #1;
        if (abort) return;
      end
      sel_pre_wr_en   = 1'b1;
      sel_pre_wr_addr = ZAddrW'(e);
      sel_pre_wr_data = '{i: ChW'(job_z[j][2*e]), q: ChW'(job_z[j][2*e+1])};
      @(posedge clk);
      #1;
      if (abort) return;
    end
    sel_pre_wr_en = 1'b0;

    // job transfer
    sel_pre_job_desc = sent_desc[j];
    sel_pre_job_sync = sent_sync[j];
    sel_pre_job_meas = sent_meas[j];
    sel_pre_job_comb = '0;
    for (int k = 0; k < MaxTaps; k++) begin
      sel_pre_job_comb.c[k].i = ChW'(job_c[j][2*k]);
      sel_pre_job_comb.c[k].q = ChW'(job_c[j][2*k+1]);
    end
    sel_pre_job_comb.sigma2 = Sigma2W'(job_sigma2[j]);
    sel_pre_job_comb.stream = 3'($urandom);
    sel_pre_job_valid = 1'b1;
    do begin
      @(posedge clk);
      if (abort) begin
        #1;
        sel_pre_job_valid = 1'b0;
        return;
      end
    end while (!sel_pre_job_ready);
    in_fire_cycle[j] = cycle;
    queue.push_back(j);
    sent = 1'b1;
    #1;
    sel_pre_job_valid = 1'b0;
  endtask

  initial begin : sender
    read_case();
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    #1;
    while (next_send < num_jobs) begin
      bit sent;
      send_job(next_send, sent);
      if (!sent) jobs_lost++;
      next_send++;
      if (abort) begin
        while (abort) @(posedge clk);
        #1;
      end
    end
  end

  // EQUALIZER SIDE
  // Two banks as the equalizer keeps them. A full bank is released after a random time, so
  // pre_eq_free falls while both are full, and ready is dropped at random on top.
  logic [1:0] eq_full = '0;
  logic eq_wr_bank = 1'b0;
  logic eq_rd_bank = 1'b0;
  logic eq_ready_draw = 1'b1;
  int eq_written[ZLen];
  int eq_data[2*ZLen];
  int eq_release_wait = 0;

  assign pre_eq_free = rst_n && !regs_dp_clear && !eq_full[eq_wr_bank];
  assign pre_eq_job_ready = pre_eq_free && eq_ready_draw;

  function automatic void eq_clear_bank();
    for (int e = 0; e < ZLen; e++) eq_written[e] = 0;
  endfunction

  task automatic eq_reset();
    eq_full = '0;
    eq_wr_bank = 1'b0;
    eq_rd_bank = 1'b0;
    eq_release_wait = 0;
    eq_clear_bank();
  endtask

  function automatic string solver_word_name(input int k);
    if (k == 0) return "shift";
    if (k == 1) return "sigma2";
    if (k < 2 + 2 * FfTaps) return $sformatf("fq[%0d].%s", (k - 2) / 2, k[0] ? "q" : "i");
    return $sformatf("b[%0d].%s", (k - 2 - 2 * FfTaps) / 2, k[0] ? "q" : "i");
  endfunction

  task automatic check_solver_half(input string tag, input longint want[SolverPerDir],
                                   input ch_iq_t [FfTaps-1:0] ff,
                                   input logic signed [ShiftW-1:0] shift,
                                   input logic [Sigma2W-1:0] sigma2, input taps_t b);
    longint got[SolverPerDir];
    got[0] = longint'(shift);
    got[1] = longint'(sigma2);
    for (int l = 0; l < FfTaps; l++) begin
      got[2+2*l] = longint'(ff[l].i);
      got[3+2*l] = longint'(ff[l].q);
    end
    for (int k = 0; k < MaxTaps; k++) begin
      got[2+2*FfTaps+2*k] = longint'(b[k].i);
      got[3+2*FfTaps+2*k] = longint'(b[k].q);
    end
    for (int k = 0; k < SolverPerDir; k++) begin
      checks++;
      if (got[k] != want[k]) begin
        fail($sformatf("%s: %s is %0d, expected %0d", tag, solver_word_name(k), got[k], want[k]));
      end
    end
  endtask

  // The solver holds its result until the job is handed over, so it is read there.
  task automatic check_solver_result(input int j, input string tag);
    checks++;
    if (!u_dut.solve_out_valid) fail({tag, ": solver result not held at the hand-over"});
    check_solver_half({tag, " right"}, exp_solver[j][0], u_dut.ff_right, u_dut.shift_right,
                      u_dut.sigma2_right, u_dut.b_right);
    check_solver_half({tag, " left"}, exp_solver[j][1], u_dut.ff_left, u_dut.shift_left,
                      u_dut.sigma2_left, u_dut.b_left);
    solver_checked++;
  endtask

  task automatic check_job(input int j);
    real err_power;
    real dr, di;
    string tag;
    tag = $sformatf("job %0d", j);
    checks += 3;
    if (pre_eq_job_desc != sent_desc[j]) fail({tag, ": descriptor changed"});
    if (pre_eq_job_sync != sent_sync[j]) fail({tag, ": sync result changed"});
    if (pre_eq_job_meas != sent_meas[j]) fail({tag, ": measurements changed"});
    if (job_no_burst[j] != 0) begin
      no_burst_checked++;
      checks += 2;
      if (pre_eq_job_pre != '0) fail({tag, ": no-burst job carries a prefilter result"});
      for (int e = 0; e < ZLen; e++) begin
        if (eq_written[e] != 0) begin
          fail($sformatf("%s: no-burst job wrote entry %0d", tag, e));
          break;
        end
      end
      return;
    end
    checks++;
    if (longint'(pre_eq_job_pre.sigma2) != exp_sigma2[j]) begin
      fail($sformatf("%s: sigma2 %0d, expected %0d", tag, pre_eq_job_pre.sigma2, exp_sigma2[j]));
    end
    for (int k = 0; k < MaxTaps; k++) begin
      checks += 2;
      if ((int'(pre_eq_job_pre.b_right[k].i) != exp_b[j][2*k]) || (int'(pre_eq_job_pre.b_right[k].q) != exp_b[j][2*k+1])) begin
        fail($sformatf(
             "%s: b_right[%0d] %0d %0d, expected %0d %0d",
             tag,
             k,
             int'(pre_eq_job_pre.b_right[k].i),
             int'(pre_eq_job_pre.b_right[k].q),
             exp_b[j][2*k],
             exp_b[j][2*k+1]
             ));
      end
      if ((int'(pre_eq_job_pre.b_left[k].i) != exp_b[j][2*MaxTaps+2*k]) ||
          (int'(pre_eq_job_pre.b_left[k].q) != exp_b[j][2*MaxTaps+2*k+1])) begin
        fail($sformatf(
             "%s: b_left[%0d] %0d %0d, expected %0d %0d",
             tag,
             k,
             int'(pre_eq_job_pre.b_left[k].i),
             int'(pre_eq_job_pre.b_left[k].q),
             exp_b[j][2*MaxTaps+2*k],
             exp_b[j][2*MaxTaps+2*k+1]
             ));
      end
    end
    if (check_solver) check_solver_result(j, tag);
    err_power = 0.0;
    for (int n = 0; n < exp_count[j]; n++) begin
      int e;
      e = exp_entry[j][n];
      checks++;
      entries_checked++;
      if (eq_written[e] != 1) begin
        fail($sformatf("%s: entry %0d written %0d times", tag, e, eq_written[e]));
      end else if ((eq_data[2*e] != exp_y[j][2*n]) || (eq_data[2*e+1] != exp_y[j][2*n+1])) begin
        fail($sformatf(
             "%s: entry %0d is %0d %0d, expected %0d %0d",
             tag,
             e,
             eq_data[2*e],
             eq_data[2*e+1],
             exp_y[j][2*n],
             exp_y[j][2*n+1]
             ));
      end
      eq_written[e] = 0;
      dr = real'(eq_data[2*e]) - dbl_y[j][2*n];
      di = real'(eq_data[2*e+1]) - dbl_y[j][2*n+1];
      err_power += dr * dr + di * di;
    end
    checks++;
    for (int e = 0; e < ZLen; e++) begin
      if (eq_written[e] != 0) fail($sformatf("%s: entry %0d written outside the burst", tag, e));
    end
    // y' against the double-precision filters, whole burst, unless the case saturates y'
    if (bound_y < 0.0) return;
    err_power = err_power / real'(exp_count[j]);
    checks++;
    if (err_power / (real'(exp_sigma2[j]) + 1.0) > worst_y_ratio)
      worst_y_ratio = err_power / (real'(exp_sigma2[j]) + 1.0);
    if (err_power > bound_y * real'(exp_sigma2[j]) + 1.0) begin
      fail($sformatf(
           "%s: y' error power %g against double precision, sigma'^2 %0d",
           tag,
           err_power,
           exp_sigma2[j]
           ));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && !regs_dp_clear && !abort) begin
      // writes
      if (pre_eq_wr_en) begin
        checks++;
        if (!pre_eq_free) fail("equalizer buffer written while not free");
        if (32'(pre_eq_wr_addr) >= ZLen) begin
          fail($sformatf("write address %0d outside the buffer", pre_eq_wr_addr));
        end else begin
          eq_written[pre_eq_wr_addr] += 1;
          eq_data[2*pre_eq_wr_addr]   = int'(pre_eq_wr_data.i);
          eq_data[2*pre_eq_wr_addr+1] = int'(pre_eq_wr_data.q);
        end
      end
      // job transfer
      if (pre_eq_job_valid && pre_eq_job_ready) begin
        int j;
        if (queue.size() == 0) begin
          fail("job passed on that was never sent");
        end else begin
          j = queue.pop_front();
          if ((check_cycles != 0) && (job_no_burst[j] == 0)) begin
            longint started;
            started = (in_fire_cycle[j] > out_fire_cycle) ? in_fire_cycle[j] : out_fire_cycle;
            checks++;
            if (int'(cycle - started) > worst_cycles) worst_cycles = int'(cycle - started);
            if (cycle - started > CycleBudget)
              fail($sformatf("job %0d took %0d cycles", j, cycle - started));
          end
          check_job(j);
          jobs_checked++;
        end
        out_fire_cycle = cycle;
        eq_full[eq_wr_bank] <= 1'b1;
        eq_wr_bank <= !eq_wr_bank;
        eq_clear_bank();
      end
      // consumer
      if (eq_full[eq_rd_bank]) begin
        if (eq_release_wait == 0) begin
          eq_release_wait = ($urandom_range(0, 99) < free_low_pct) ? $urandom_range(1, 6000) : 1;
        end else if (eq_release_wait == 1) begin
          eq_full[eq_rd_bank] <= 1'b0;
          eq_rd_bank <= !eq_rd_bank;
          eq_release_wait = 0;
        end else begin
          eq_release_wait--;
        end
      end
      eq_ready_draw <= ($urandom_range(0, 99) < ready_pct);
      if (!pre_eq_free) free_low_cycles++;
      if (pre_eq_job_valid && !pre_eq_job_ready) ready_low_cycles++;
    end
  end

  // DUT quiet in reset and open in the first cycle after it
  always @(posedge clk) begin
    if (!rst_n) begin
      checks++;
      if (sel_pre_free || sel_pre_job_ready || pre_eq_job_valid || pre_eq_wr_en)
        fail("valid or ready high in reset");
    end
  end

  initial begin : events
    wait (rst_n);
    for (int j = 0; j < num_jobs; j++) begin
      if (job_event[j] == 0) continue;
      wait (next_send > j);
      // count from the later of the job's own transfer and the previous job's hand-over, or, for a
      // negative delay, strike while a finished job waits for pre_eq_job_ready
      if (job_delay[j] < 0) begin
        do @(posedge clk); while (!(pre_eq_job_valid && !pre_eq_job_ready));
      end else begin
        longint started;
        started = (in_fire_cycle[j] > out_fire_cycle) ? in_fire_cycle[j] : out_fire_cycle;
        while (cycle < started + job_delay[j]) @(posedge clk);
      end
      apply_event(job_event[j]);
      // first cycle after the release
      @(posedge clk);
      #1;
      checks++;
      if (!sel_pre_free || !sel_pre_job_ready || pre_eq_job_valid)
        fail("not open in the first cycle after the release");
    end
  end

  initial begin : finish
    wait (next_send == num_jobs);
    while ((queue.size() != 0) || sel_pre_job_valid) @(posedge clk);
    repeat (20) @(posedge clk);
    if (jobs_checked + jobs_lost != num_jobs)
      fail($sformatf("%0d jobs checked and %0d lost of %0d", jobs_checked, jobs_lost, num_jobs));
    // a case that asks for backpressure must have seen it
    checks++;
    if ((free_low_pct > 0) && (free_low_cycles == 0)) fail("pre_eq_free never fell");
    if ((ready_pct < 100) && (ready_low_cycles == 0))
      fail("pre_eq_job_ready never held a job back");
    if (checks == 0) fail("no checks were made");
    if ((check_cycles != 0) && (worst_cycles == 0)) fail("no cycle count was taken");
    if (check_solver && (solver_checked + no_burst_checked != jobs_checked))
      fail($sformatf("%0d solver results checked for %0d bursts", solver_checked,
                     jobs_checked - no_burst_checked));
    if (errors == 0) begin
      $display(
          "TEST PASSED %0d checks, %0d jobs (%0d no-burst), %0d lost to resets, %0d samples, worst %0d cycles, %s, %0d cycles free low, %0d held%s",
          checks, jobs_checked, no_burst_checked, jobs_lost, entries_checked, worst_cycles,
          (bound_y < 0.0) ? "y' not compared with double precision" :
          $sformatf("y' error %.2g of sigma'^2", worst_y_ratio), free_low_cycles, ready_low_cycles,
          check_solver ? $sformatf(", %0d solver results, %0d saturating steps", solver_checked,
                                   rail_steps) : "");
    end else begin
      $display("TEST FAILED %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    #(TimeoutCycles * 10);
    $fatal(1, "time-out");
  end

endmodule
