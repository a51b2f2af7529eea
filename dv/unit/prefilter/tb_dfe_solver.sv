module tb_dfe_solver;

  import pyr_pkg::*;
  import pyr_pre_pkg::*;

  localparam int unsigned MaxProblems = 256;
  localparam int unsigned SolveBudget = 1200;  // cycles from the input transfer to the result
  localparam int unsigned Dirs = 2;
  localparam int unsigned ExactPerDir = 2 + 2 * FfTaps + 2 * MaxTaps;
  localparam int unsigned DoublePerDir = 4 + 3 + 2 * FfTaps + 2 * MaxTaps;
  localparam int unsigned ClearProblem = 17;
  localparam int unsigned ResetProblem = 61;
  localparam longint TimeoutCycles = 2_000_000;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic clear = 1'b0;
  logic in_valid = 1'b0;
  logic in_ready;
  taps_t in_taps = '0;
  logic [TapsW-1:0] in_num_taps = '0;
  logic [Sigma2W-1:0] in_sigma2 = '0;
  logic out_valid;
  logic out_ready = 1'b0;
  ch_iq_t [FfTaps-1:0] out_ff_right;
  logic signed [ShiftW-1:0] out_shift_right;
  ch_iq_t [FfTaps-1:0] out_ff_left;
  logic signed [ShiftW-1:0] out_shift_left;
  taps_t out_b_right;
  taps_t out_b_left;
  logic [Sigma2W-1:0] out_sigma2_right;
  logic [Sigma2W-1:0] out_sigma2_left;
  logic [Sigma2W-1:0] out_sigma2;

  always #5 clk = ~clk;

  pyr_dfe_solver u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .in_valid        (in_valid),
      .in_ready        (in_ready),
      .in_taps         (in_taps),
      .in_num_taps     (in_num_taps),
      .in_sigma2       (in_sigma2),
      .out_valid       (out_valid),
      .out_ready       (out_ready),
      .out_ff_right    (out_ff_right),
      .out_shift_right (out_shift_right),
      .out_ff_left     (out_ff_left),
      .out_shift_left  (out_shift_left),
      .out_b_right     (out_b_right),
      .out_b_left      (out_b_left),
      .out_sigma2_right(out_sigma2_right),
      .out_sigma2_left (out_sigma2_left),
      .out_sigma2      (out_sigma2)
  );

  // CASES
  int num_problems;
  int prob_taps[MaxProblems];
  longint prob_sigma2[MaxProblems];
  int prob_c[MaxProblems][2*MaxTaps];
  longint exp_mean[MaxProblems];
  longint exp_dir[MaxProblems][Dirs][ExactPerDir];
  real dbl_dir[MaxProblems][Dirs][DoublePerDir];

  int checks = 0;
  int errors = 0;
  int worst_cycles = 0;
  int best_cycles = 1 << 30;
  int min_phase_checked = 0;
  int min_phase_skipped = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
  endtask

  task automatic read_cases();
    string casedir;
    int fd;
    int got;
    if (!$value$plusargs("casedir=%s", casedir)) $fatal(1, "no +casedir");
    fd = $fopen({casedir, "/solver_in.txt"}, "r");
    if (fd == 0) $fatal(1, "no solver_in.txt");
    got = $fscanf(fd, "%d", num_problems);
    if (num_problems > MaxProblems) $fatal(1, "too many problems");
    for (int p = 0; p < num_problems; p++) begin
      got = $fscanf(fd, "%d %d", prob_taps[p], prob_sigma2[p]);
      for (int k = 0; k < 2 * MaxTaps; k++) got = $fscanf(fd, "%d", prob_c[p][k]);
    end
    $fclose(fd);
    fd = $fopen({casedir, "/solver_exp.txt"}, "r");
    if (fd == 0) $fatal(1, "no solver_exp.txt");
    for (int p = 0; p < num_problems; p++) begin
      got = $fscanf(fd, "%d", exp_mean[p]);
      for (int d = 0; d < Dirs; d++) begin
        for (int k = 0; k < ExactPerDir; k++) got = $fscanf(fd, "%d", exp_dir[p][d][k]);
      end
    end
    $fclose(fd);
    fd = $fopen({casedir, "/solver_dbl.txt"}, "r");
    if (fd == 0) $fatal(1, "no solver_dbl.txt");
    for (int p = 0; p < num_problems; p++) begin
      for (int d = 0; d < Dirs; d++) begin
        for (int k = 0; k < DoublePerDir; k++) got = $fscanf(fd, "%f", dbl_dir[p][d][k]);
      end
    end
    $fclose(fd);
    if (got != 1) $fatal(1, "case files end early");
  endtask

  // CHECKS
  task automatic check_exact(input string what, input longint got, input longint want);
    checks++;
    if (got != want) fail($sformatf("%s: got %0d, expected %0d", what, got, want));
  endtask

  // Step-down recursion: every root of b[0] z^6 + ... + b[6] inside the unit circle exactly when
  // every reflection coefficient is below 1 in magnitude.
  function automatic bit min_phase(input real br[MaxTaps], input real bi[MaxTaps]);
    real ar  [MaxTaps];
    real ai  [MaxTaps];
    real nr  [MaxTaps];
    real ni  [MaxTaps];
    real den;
    real kr;
    real ki;
    real mag;
    den = br[0] * br[0] + bi[0] * bi[0];
    if (den == 0.0) return 1'b0;
    for (int k = 0; k < MaxTaps; k++) begin
      ar[k] = (br[k] * br[0] + bi[k] * bi[0]) / den;
      ai[k] = (bi[k] * br[0] - br[k] * bi[0]) / den;
    end
    for (int m = MaxTaps - 1; m >= 1; m--) begin
      kr  = ar[m];
      ki  = ai[m];
      mag = kr * kr + ki * ki;
      if (mag >= 1.0) return 1'b0;
      for (int k = 0; k < m; k++) begin
        // a[k] - k_m conj(a[m - k])
        nr[k] = (ar[k] - (kr * ar[m-k] + ki * ai[m-k])) / (1.0 - mag);
        ni[k] = (ai[k] - (ki * ar[m-k] - kr * ai[m-k])) / (1.0 - mag);
      end
      for (int k = 0; k < m; k++) begin
        ar[k] = nr[k];
        ai[k] = ni[k];
      end
    end
    return 1'b1;
  endfunction

  function automatic real lead_energy(input real br[MaxTaps], input real bi[MaxTaps]);
    real total;
    real lead;
    total = 0.0;
    lead  = 0.0;
    for (int k = 0; k < MaxTaps; k++) begin
      total += br[k] * br[k] + bi[k] * bi[k];
      if (k < 2) lead += br[k] * br[k] + bi[k] * bi[k];
    end
    return (total > 0.0) ? lead / total : 1.0;
  endfunction

  function automatic real abs_c(input real re, input real im);
    return $sqrt(re * re + im * im);
  endfunction

  task automatic check_direction(input int p, input int d, input ch_iq_t [FfTaps-1:0] ff,
                                 input logic signed [ShiftW-1:0] shift, input taps_t b,
                                 input logic [Sigma2W-1:0] s2);
    string tag;
    real bound_f, bound_b, bound_s2, bound_lead;
    real s2_dbl, lead_dbl, scale, peak, err, fr, fi;
    real br[MaxTaps];
    real bi[MaxTaps];
    int stable_dbl;
    bit saturated;
    tag = $sformatf("problem %0d %s", p, d ? "left" : "right");

    // bit-exact against the fixed-point model
    check_exact({tag, " shift"}, longint'(shift), exp_dir[p][d][0]);
    check_exact({tag, " sigma2"}, longint'(s2), exp_dir[p][d][1]);
    for (int l = 0; l < FfTaps; l++) begin
      check_exact($sformatf("%s f[%0d].i", tag, l), longint'(ff[l].i), exp_dir[p][d][2+2*l]);
      check_exact($sformatf("%s f[%0d].q", tag, l), longint'(ff[l].q), exp_dir[p][d][3+2*l]);
    end
    for (int k = 0; k < MaxTaps; k++) begin
      check_exact($sformatf("%s b[%0d].i", tag, k), longint'(b[k].i),
                  exp_dir[p][d][2+2*FfTaps+2*k]);
      check_exact($sformatf("%s b[%0d].q", tag, k), longint'(b[k].q),
                  exp_dir[p][d][3+2*FfTaps+2*k]);
    end

    // double precision within the stated bounds
    bound_f    = dbl_dir[p][d][0];
    bound_b    = dbl_dir[p][d][1];
    bound_s2   = dbl_dir[p][d][2];
    bound_lead = dbl_dir[p][d][3];
    s2_dbl     = dbl_dir[p][d][4];
    lead_dbl   = dbl_dir[p][d][5];
    stable_dbl = int'(dbl_dir[p][d][6]);
    saturated  = 1'b0;
    for (int k = 0; k < MaxTaps; k++) begin
      br[k] = real'(b[k].i);
      bi[k] = real'(b[k].q);
      if ((b[k].i == TapMax) || (b[k].i == -TapMax) || (b[k].q == TapMax) || (b[k].q == -TapMax)) begin
        saturated = 1'b1;
      end
    end
    if (saturated) return;
    scale = 2.0 ** (-real'(shift));
    peak  = 0.0;
    for (int l = 0; l < FfTaps; l++) begin
      if (abs_c(dbl_dir[p][d][7+2*l], dbl_dir[p][d][8+2*l]) > peak) begin
        peak = abs_c(dbl_dir[p][d][7+2*l], dbl_dir[p][d][8+2*l]);
      end
    end
    for (int l = 0; l < FfTaps; l++) begin
      fr  = real'(ff[l].i) * scale - dbl_dir[p][d][7+2*l];
      fi  = real'(ff[l].q) * scale - dbl_dir[p][d][8+2*l];
      err = abs_c(fr, fi);
      checks++;
      if (err > bound_f * peak)
        fail($sformatf("%s f[%0d] off double precision by %g of %g", tag, l, err, peak));
    end
    for (int k = 0; k < MaxTaps; k++) begin
      err = abs_c(br[k] - dbl_dir[p][d][7+2*FfTaps+2*k], bi[k] - dbl_dir[p][d][8+2*FfTaps+2*k]);
      checks++;
      if (err > bound_b) fail($sformatf("%s b[%0d] off double precision by %g", tag, k, err));
    end
    checks++;
    if ((real'(s2) - s2_dbl > bound_s2 * s2_dbl + 2.0) || (s2_dbl - real'(s2) > bound_s2 * s2_dbl + 2.0)) begin
      fail($sformatf("%s sigma2 %0d against %g", tag, s2, s2_dbl));
    end
    if (stable_dbl == 2) begin
      min_phase_skipped++;
    end else begin
      min_phase_checked++;
      checks += 2;
      err = lead_energy(br, bi) - lead_dbl;
      if ((err > bound_lead) || (-err > bound_lead)) begin
        fail($sformatf("%s leading-tap energy %g against %g", tag, lead_energy(br, bi), lead_dbl));
      end
      if (int'(min_phase(br, bi)) != stable_dbl) begin
        fail($sformatf("%s minimum phase %0d against %0d", tag, min_phase(br, bi), stable_dbl));
      end
    end
  endtask

  task automatic check_result(input int p);
    check_exact($sformatf("problem %0d mean sigma2", p), longint'(out_sigma2), exp_mean[p]);
    check_direction(p, 0, out_ff_right, out_shift_right, out_b_right, out_sigma2_right);
    check_direction(p, 1, out_ff_left, out_shift_left, out_b_left, out_sigma2_left);
  endtask

  // DRIVER
  task automatic offer(input int p);
    for (int k = 0; k < MaxTaps; k++) begin
      in_taps[k].i = ChW'(prob_c[p][2*k]);
      in_taps[k].q = ChW'(prob_c[p][2*k+1]);
    end
    in_num_taps = TapsW'(prob_taps[p]);
    in_sigma2   = Sigma2W'(prob_sigma2[p]);
    in_valid    = 1'b1;
    do @(posedge clk); while (!in_ready);
    #1;
    in_valid = 1'b0;
  endtask

  // Runs problem p and checks it, or aborts it with a clear or a reset after `abort_after` cycles.
  task automatic run_problem(input int p, input int abort_after, input bit use_reset,
                             input bit at_once);
    longint started;
    int waited;
    if (!at_once) begin
      repeat ($urandom_range(0, 3)) @(posedge clk);
      #1;
    end
    offer(p);
    started = cycle;
    if (abort_after > 0) begin
      repeat (abort_after) @(posedge clk);
      #3;
      if (use_reset) begin
        rst_n = 1'b0;
        #20;
        rst_n = 1'b1;
      end else begin
        clear = 1'b1;
        repeat (2) @(posedge clk);
        #1;
        clear = 1'b0;
      end
      checks++;
      #1;
      if (out_valid || !in_ready)
        fail($sformatf("problem %0d: solver not idle after the abort", p));
      return;
    end
    waited = 0;
    while (!out_valid) begin
      @(posedge clk);
      #1;
      waited++;
      if (waited > 4 * SolveBudget) begin
        fail($sformatf("problem %0d: no result", p));
        return;
      end
    end
    checks++;
    if (int'(cycle - started) > worst_cycles) worst_cycles = int'(cycle - started);
    if (int'(cycle - started) < best_cycles) best_cycles = int'(cycle - started);
    if (cycle - started > SolveBudget)
      fail($sformatf("problem %0d took %0d cycles", p, cycle - started));
    // hold the result for a while, then check it is unchanged and take it
    repeat ($urandom_range(0, 5)) @(posedge clk);
    #1;
    checks++;
    if (!out_valid || in_ready) fail($sformatf("problem %0d: result not held", p));
    check_result(p);
    out_ready = 1'b1;
    @(posedge clk);
    #1;
    out_ready = 1'b0;
  endtask

  initial begin
    read_cases();
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    // first problem offered in the first cycle after reset
    #1;
    checks++;
    if (!in_ready) fail("input not ready in the first cycle after reset");
    for (int p = 0; p < num_problems; p++) begin
      if (p == ClearProblem) run_problem(p, 250, 1'b0, 1'b0);
      if (p == ResetProblem) run_problem(p, 600, 1'b1, 1'b0);
      run_problem(p, 0, 1'b0, (p == 0) || (p == ResetProblem) || (p == ClearProblem));
    end
    if (checks == 0) fail("no checks were made");
    if (errors == 0) begin
      $display(
          "TEST PASSED %0d checks, %0d problems, %0d to %0d cycles, %0d minimum-phase classified, %0d not",
          checks, num_problems, best_cycles, worst_cycles, min_phase_checked, min_phase_skipped);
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
