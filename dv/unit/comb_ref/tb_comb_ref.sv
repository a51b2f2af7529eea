// Testbench of pyr_comb_ref against the reference model's expected channels.
module tb_comb_ref;
  import pyr_pkg::*;

  localparam int unsigned MaxCases = 256;
  localparam int unsigned MaxCands = 8;
  localparam real TolRel = 0.004;  // of |h_ref|, per tap
  localparam real TolAbs = 1.0;  // LSB, output rounding

  // CLOCK AND DUT
  logic                     clk = 1'b0;
  logic                     rst_n = 1'b1;
  logic                     clear = 1'b0;
  logic                     in_valid = 1'b0;
  logic                     in_ready;
  chan_result_t             in_chan = '0;
  logic         [TapsW-1:0] in_num_taps = '0;
  logic                     out_valid;
  logic                     out_ready = 1'b0;
  taps_t                    out_h_ref;
  logic         [      2:0] out_stream;

  always #1.389 clk = ~clk;

  pyr_comb_ref dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_chan    (in_chan),
      .in_num_taps(in_num_taps),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_h_ref  (out_h_ref),
      .out_stream (out_stream)
  );

  // SETTINGS
  int    out_ready_pct = 100;
  int    gap_max = 20;
  int    clears = 0;
  int    resets = 0;
  int    budget = 0;
  string casedir = ".";

  // CASES
  int    num_cases;
  int    case_taps           [MaxCases];
  int    case_h              [MaxCases] [MaxStreams] [MaxTaps] [2];
  int    case_cov            [MaxCases] [CovEntries] [      2];
  int    case_cov_exp        [MaxCases];
  int    case_ncand          [MaxCases];
  int    cand_stream         [MaxCases] [  MaxCands];
  real   cand_h              [MaxCases] [  MaxCands] [MaxTaps] [2];

  task automatic load_cases();
    int fd;
    int code;
    fd = $fopen({casedir, "/cases.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s/cases.txt", casedir);
    end
    code = $fscanf(fd, "%d", num_cases);
    if (num_cases > MaxCases) begin
      $fatal(1, "too many cases");
    end
    for (int c = 0; c < num_cases; c++) begin
      code = $fscanf(fd, "%d", case_taps[c]);
      for (int s = 0; s < MaxStreams; s++) begin
        for (int k = 0; k < MaxTaps; k++) begin
          code = $fscanf(fd, "%d %d", case_h[c][s][k][0], case_h[c][s][k][1]);
        end
      end
      for (int e = 0; e < CovEntries; e++) begin
        code = $fscanf(fd, "%d %d", case_cov[c][e][0], case_cov[c][e][1]);
      end
      code = $fscanf(fd, "%d", case_cov_exp[c]);
      code = $fscanf(fd, "%d", case_ncand[c]);
      if (case_ncand[c] > MaxCands) begin
        $fatal(1, "too many candidates in case %0d", c);
      end
      for (int n = 0; n < case_ncand[c]; n++) begin
        code = $fscanf(fd, "%d", cand_stream[c][n]);
        for (int k = 0; k < MaxTaps; k++) begin
          code = $fscanf(fd, "%f %f", cand_h[c][n][k][0], cand_h[c][n][k][1]);
        end
      end
      if (code != 2 && case_ncand[c] > 0) begin
        $fatal(1, "case file ends early at case %0d", c);
      end
    end
    $fclose(fd);
  endtask

  function automatic chan_result_t case_chan(int c);
    chan_result_t chan;
    chan = '0;
    for (int s = 0; s < MaxStreams; s++) begin
      for (int k = 0; k < MaxTaps; k++) begin
        chan.h[s][k].i = ChW'(case_h[c][s][k][0]);
        chan.h[s][k].q = ChW'(case_h[c][s][k][1]);
      end
      chan.noise[s] = Sigma2W'($urandom);
    end
    for (int e = 0; e < CovEntries; e++) begin
      chan.covariance[e].i = ChW'(case_cov[c][e][0]);
      chan.covariance[e].q = ChW'(case_cov[c][e][1]);
    end
    chan.cov_exp = CovExpW'(case_cov_exp[c]);
    chan.snr_db = DbW'($urandom);
    chan.cir_db = DbW'($urandom);
    chan.freq_error = NcoW'($urandom);
    return chan;
  endfunction

  // SCOREBOARD
  int checks = 0;
  int errors = 0;
  int jobs_done = 0;
  int jobs_aborted = 0;
  int expect_q[$];
  int cycle = 0;
  int accept_cycle = 0;
  int max_cycles = 0;
  real worst_rel = 0.0;
  int worst_case = -1;
  logic out_seen = 1'b0;
  logic busy_model = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic int tap_part(int k, bit imag);
    ch_iq_t tap;
    logic signed [ChW-1:0] part;
    tap  = out_h_ref[k];
    part = imag ? tap.q : tap.i;
    return int'(part);
  endfunction

  function automatic real tap_error(int c, int n, int k);
    real di;
    real dq;
    di = real'(tap_part(k, 1'b0)) - cand_h[c][n][k][0];
    dq = real'(tap_part(k, 1'b1)) - cand_h[c][n][k][1];
    return $sqrt(di * di + dq * dq);
  endfunction

  function automatic real cand_norm(int c, int n);
    real sum;
    sum = 0.0;
    for (int k = 0; k < MaxTaps; k++) begin
      sum += cand_h[c][n][k][0] ** 2 + cand_h[c][n][k][1] ** 2;
    end
    return $sqrt(sum);
  endfunction

  task automatic check_output(int c);
    int  taps;
    bit  matched;
    real norm;
    real worst;
    taps = (case_taps[c] == 0) ? MaxTaps : case_taps[c];
    for (int k = taps; k < MaxTaps; k++) begin
      checks++;
      if (out_h_ref[k] != '0) begin
        errors++;
        $error("case %0d: tap %0d at or above L = %0d is not zero", c, k, taps);
      end
    end
    if (case_ncand[c] == 0) begin
      return;
    end
    matched = 1'b0;
    for (int n = 0; n < case_ncand[c] && !matched; n++) begin
      norm  = cand_norm(c, n);
      worst = 0.0;
      for (int k = 0; k < taps; k++) begin
        if (tap_error(c, n, k) > worst) begin
          worst = tap_error(c, n, k);
        end
      end
      if ((int'(out_stream) == cand_stream[c][n]) && (worst <= TolRel * norm + TolAbs)) begin
        matched = 1'b1;
        if (norm > 0.0 && (worst - 0.5) / norm > worst_rel && norm > 200.0) begin
          worst_rel  = (worst - 0.5) / norm;
          worst_case = c;
        end
      end
    end
    checks++;
    if (!matched) begin
      errors++;
      $error("case %0d: stream %0d, no candidate matches within %.4f of |h_ref| + %.1f", c,
             out_stream, TolRel, TolAbs);
      for (int k = 0; k < MaxTaps; k++) begin
        $display("  tap %0d: dut (%0d, %0d) model (%.2f, %.2f) stream %0d", k, tap_part(k, 1'b0),
                 tap_part(k, 1'b1), cand_h[c][0][k][0], cand_h[c][0][k][1], cand_stream[c][0]);
      end
    end
  endtask

  // Output held while stalled
  taps_t       held_h;
  logic  [2:0] held_stream;
  logic        held = 1'b0;

  always @(posedge clk) begin
    if (rst_n && !clear) begin
      if (held && out_valid) begin
        checks++;
        if (out_h_ref != held_h || out_stream != held_stream) begin
          errors++;
          $error("output changed while stalled");
        end
      end
      if (held && !out_valid) begin
        errors++;
        $error("out_valid dropped while stalled");
      end
      if (out_valid && !out_seen) begin
        if (cycle - accept_cycle > max_cycles) begin
          max_cycles = cycle - accept_cycle;
        end
        if (budget > 0) begin
          checks++;
          if (cycle - accept_cycle > budget) begin
            errors++;
            $error("job took %0d cycles, budget %0d", cycle - accept_cycle, budget);
          end
        end
      end
      out_seen <= out_valid;
      held <= out_valid && !out_ready;
      held_h <= out_h_ref;
      held_stream <= out_stream;
      if (out_valid && out_ready) begin
        if (expect_q.size() == 0) begin
          errors++;
          $error("output without a job");
        end else begin
          check_output(expect_q.pop_front());
          jobs_done++;
        end
        out_seen <= 1'b0;
      end
      if (in_valid && in_ready) begin
        accept_cycle <= cycle;
        if (busy_model) begin
          errors++;
          $error("job accepted while one is in flight");
        end
      end
    end else begin
      held <= 1'b0;
      out_seen <= 1'b0;
    end
  end

  // One job at a time: in_ready low from the transfer in to the transfer out.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_model <= 1'b0;
    end else if (clear) begin
      busy_model <= 1'b0;
    end else if (in_valid && in_ready) begin
      busy_model <= 1'b1;
    end else if (out_valid && out_ready) begin
      busy_model <= 1'b0;
    end
  end

  always @(negedge clk) begin
    out_ready <= ($urandom_range(99) < out_ready_pct);
  end

  // DRIVER
  int next_case = 0;

  initial begin
    void'($value$plusargs("casedir=%s", casedir));
    void'($value$plusargs("out_ready_pct=%d", out_ready_pct));
    void'($value$plusargs("gap_max=%d", gap_max));
    void'($value$plusargs("clears=%d", clears));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("budget=%d", budget));
    load_cases();
    // The first job is offered in the first cycle after reset.
    in_chan     = case_chan(0);
    in_num_taps = TapsW'(case_taps[0]);
    in_valid    = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (next_case < num_cases) begin
      @(posedge clk);
      if (rst_n && !clear && in_valid && in_ready) begin
        expect_q.push_back(next_case);
        next_case++;
        @(negedge clk);
        in_valid = 1'b0;
        if (next_case < num_cases) begin
          repeat ($urandom_range(gap_max)) @(negedge clk);
          in_chan     = case_chan(next_case);
          in_num_taps = TapsW'(case_taps[next_case]);
          in_valid    = 1'b1;
        end
      end
    end
  end

  // ABORTS
  // A soft reset or a reset lands at a random point of a job. The job is lost and
  // the next offer must be taken in the first cycle after the release.
  initial begin
    int events;
    int hold;
    bit use_reset;
    events = 0;
    @(posedge rst_n);
    while (events < clears + resets) begin
      @(negedge clk);
      if (busy_model && ($urandom_range(999) < 4)) begin
        use_reset = (events >= clears);
        hold = 1 + $urandom_range(2);
        if (use_reset) begin
          rst_n = 1'b0;
        end else begin
          clear = 1'b1;
        end
        repeat (hold) begin
          @(posedge clk);
          checks++;
          if (in_ready || out_valid) begin
            errors++;
            $error("ready or valid high in reset");
          end
        end
        @(negedge clk);
        rst_n = 1'b1;
        clear = 1'b0;
        jobs_aborted += expect_q.size();
        expect_q.delete();
        @(posedge clk);
        checks++;
        if (!in_ready || out_valid) begin
          errors++;
          $error("unit not idle in the first cycle after the release");
        end
        events++;
      end
    end
  end

  // END
  initial begin
    wait (next_case > 0);
    while (!(next_case >= num_cases && expect_q.size() == 0 && !busy_model)) begin
      @(posedge clk);
      if (cycle > 4000 * (num_cases + 10)) begin
        $error("time-out: %0d of %0d jobs sent, %0d waiting", next_case, num_cases,
               expect_q.size());
        errors++;
        break;
      end
    end
    repeat (10) @(posedge clk);
    $display(
        "jobs %0d, aborted %0d, most cycles per job %0d, worst error %.5f of |h_ref| (case %0d)",
        jobs_done, jobs_aborted, max_cycles, worst_rel, worst_case);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED %0d checks, %0d jobs, %0d cycles at most", checks, jobs_done,
               max_cycles);
    end else begin
      $display("TEST FAILED %0d errors, %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
