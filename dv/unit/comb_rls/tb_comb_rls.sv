module tb_comb_rls;
  import pyr_pkg::*;
  import pyr_comb_pkg::*;

  localparam int unsigned M = CombSize;
  localparam real WeightLsb = 1.0 / real'(1 << WeightFrac);
  localparam real WTolAbs = 4.0 * WeightLsb;
  localparam real WTolRel = 2.0e-3;
  localparam real ETolAbs = 1.0;
  // The fixed-point model's own distance from double precision, which the RTL may reach twice
  localparam real WTolDrift = 2.0;
  localparam int unsigned MaxCycles = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic init_valid = 1'b0;
  logic init_ready;
  logic [LambdaW-1:0] init_lambda = '0;
  logic [Sigma2W-1:0] init_power = '0;
  logic upd_valid = 1'b0;
  logic upd_ready;
  comb_vec_t upd_x = '0;
  ch_iq_t upd_d = '0;
  logic upd_done;
  weights_t rls_weights;
  ch_iq_t rls_error;
  logic rls_gamma_ok;
  logic rls_diag_ok;

  always #5 clk = ~clk;

  pyr_comb_rls u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .init_valid  (init_valid),
      .init_ready  (init_ready),
      .init_lambda (init_lambda),
      .init_power  (init_power),
      .upd_valid   (upd_valid),
      .upd_ready   (upd_ready),
      .upd_x       (upd_x),
      .upd_d       (upd_d),
      .upd_done    (upd_done),
      .rls_weights (rls_weights),
      .rls_error   (rls_error),
      .rls_gamma_ok(rls_gamma_ok),
      .rls_diag_ok (rls_diag_ok)
  );

  // SCOREBOARD
  typedef struct {
    real w_re[M];
    real w_im[M];
    real e_re;
    real e_im;
    real e_tol;
    real drift;
    longint accepted;
    int burst;
    int step;
  } expect_t;

  // A PRIORI ERROR POWER BY UPDATE WINDOW
  // Windows of updates 1-4, 5-10, 11-20, 21-40, 41-80 and 81 on, RTL against the model.
  localparam int unsigned Windows = 6;
  localparam int unsigned CurveBursts = 64;
  real curve_rtl[CurveBursts][Windows];
  real curve_model[CurveBursts][Windows];
  real curve_diff[CurveBursts][Windows];
  int curve_count[CurveBursts][Windows];

  function automatic int window_of(input int step);
    if (step < 4) return 0;
    if (step < 10) return 1;
    if (step < 20) return 2;
    if (step < 40) return 3;
    if (step < 80) return 4;
    return 5;
  endfunction

  function automatic real db10(input real value);
    return (value > 0.0) ? 10.0 * $log10(value) : -999.0;
  endfunction

  expect_t expect_q[$];
  longint cycle = 0;
  int checks = 0;
  int errors = 0;
  int updates_done = 0;
  int bursts = 0;
  int dropped = 0;
  real worst_w = 0.0;
  real worst_e = 0.0;
  int min_gap = 1 << 30;
  int max_gap = 0;
  int gaps = 0;
  int min_latency = 1 << 30;
  int max_latency = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic real to_real(input logic signed [31:0] value, input real lsb);
    return real'(value) * lsb;
  endfunction

  function automatic real clip16(input real value);
    if (value > 32767.0) return 32767.0;
    if (value < -32768.0) return -32768.0;
    return value;
  endfunction

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && upd_done) begin
      if (expect_q.size() == 0) begin
        errors++;
        $error("upd_done at cycle %0d without an update in flight", cycle);
      end else begin
        expect_t exp;
        real w_max;
        real w_tol;
        int latency;
        exp = expect_q.pop_front();
        updates_done++;
        latency = int'(cycle - exp.accepted);
        if (latency < min_latency) min_latency = latency;
        if (latency > max_latency) max_latency = latency;
        w_max = 0.0;
        for (int k = 0; k < M; k++) begin
          w_max = (exp.w_re[k] ** 2 + exp.w_im[k] ** 2 > w_max ** 2) ?
              $sqrt(exp.w_re[k] ** 2 + exp.w_im[k] ** 2) : w_max;
        end
        w_tol = WTolAbs + WTolRel * w_max + WTolDrift * exp.drift;
        for (int k = 0; k < M; k++) begin
          real dre;
          real dim;
          dre = to_real(32'(rls_weights[k].i), WeightLsb) - exp.w_re[k];
          dim = to_real(32'(rls_weights[k].q), WeightLsb) - exp.w_im[k];
          if ($sqrt(dre ** 2 + dim ** 2) / w_tol > worst_w)
            worst_w = $sqrt(dre ** 2 + dim ** 2) / w_tol;
          check($sqrt(dre ** 2 + dim ** 2) <= w_tol, $sformatf(
                "update %0d weight %0d: got (%f, %f), model (%f, %f), tolerance %g",
                updates_done,
                k,
                to_real(
                    32'(rls_weights[k].i), WeightLsb
                ),
                to_real(
                    32'(rls_weights[k].q), WeightLsb
                ),
                exp.w_re[k],
                exp.w_im[k],
                w_tol
                ));
        end
        begin
          real dre;
          real dim;
          dre = real'(rls_error.i) - clip16(exp.e_re);
          dim = real'(rls_error.q) - clip16(exp.e_im);
          if (exp.burst < CurveBursts) begin
            int win;
            win = window_of(exp.step);
            curve_rtl[exp.burst][win] += real'(rls_error.i) ** 2 + real'(rls_error.q) ** 2;
            curve_model[exp.burst][win] += clip16(exp.e_re) ** 2 + clip16(exp.e_im) ** 2;
            curve_diff[exp.burst][win] += dre ** 2 + dim ** 2;
            curve_count[exp.burst][win]++;
          end
          if ($sqrt(dre ** 2 + dim ** 2) / exp.e_tol > worst_e)
            worst_e = $sqrt(dre ** 2 + dim ** 2) / exp.e_tol;
          check($sqrt(dre ** 2 + dim ** 2) <= exp.e_tol, $sformatf(
                "update %0d error: got (%0d, %0d), model (%f, %f), tolerance %g",
                updates_done,
                rls_error.i,
                rls_error.q,
                exp.e_re,
                exp.e_im,
                exp.e_tol
                ));
        end
        check(rls_gamma_ok, $sformatf("update %0d: conversion factor outside (0, 1]", updates_done
              ));
        check(rls_diag_ok, $sformatf(
              "update %0d: factor diagonal not real and positive", updates_done));
      end
    end
  end

  // BUS-FUNCTIONAL MODEL
  // Inputs change at the falling edge with blocking assignments. Ready does not
  // depend on the request it answers, so ready seen at a falling edge means a
  // transfer at the next rising edge.
  task automatic do_init(input int lambda_code, input longint power);
    @(negedge clk);
    init_valid  = 1'b1;
    init_lambda = LambdaW'(lambda_code);
    init_power  = Sigma2W'(power);
    while (!init_ready) @(negedge clk);
    @(posedge clk);
    @(negedge clk);
    init_valid = 1'b0;
  endtask

  task automatic do_update(input int index, input bit held, inout longint last_accept);
    @(negedge clk);
    upd_valid = 1'b1;
    for (int k = 0; k < M; k++) begin
      upd_x[k].i = ChW'(x_i[index][k]);
      upd_x[k].q = ChW'(x_q[index][k]);
    end
    upd_d.i = ChW'(d_i[index]);
    upd_d.q = ChW'(d_q[index]);
    while (!upd_ready) @(negedge clk);
    @(posedge clk);
    if (held && last_accept >= 0) begin
      int gap;
      gap = int'(cycle - last_accept);
      gaps++;
      if (gap < min_gap) min_gap = gap;
      if (gap > max_gap) max_gap = gap;
      check(gap <= int'(UpdateCycles), $sformatf(
            "update accepted %0d cycles after the one before", gap));
    end
    last_accept = cycle;
    @(negedge clk);
    upd_valid = 1'b0;
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (expect_q.size() != 0 && guard < 1000) begin
      @(posedge clk);
      guard++;
    end
    check(expect_q.size() == 0, "updates still in flight after 1000 cycles");
  endtask

  task automatic quiet_after_event();
    int done_seen;
    done_seen = 0;
    repeat (60) begin
      @(negedge clk);
      if (upd_done) done_seen++;
    end
    check(done_seen == 0, "upd_done after a clear or reset");
  endtask

  // STIMULUS FILE
  localparam int unsigned MaxUpdates = 4096;
  localparam int unsigned MaxBursts = 64;

  int x_i[MaxUpdates][M];
  int x_q[MaxUpdates][M];
  int d_i[MaxUpdates];
  int d_q[MaxUpdates];
  real model_w_re[MaxUpdates][M];
  real model_w_im[MaxUpdates][M];
  real model_e_re[MaxUpdates];
  real model_e_im[MaxUpdates];
  real model_drift[MaxUpdates];
  int burst_lambda[MaxBursts];
  longint burst_power[MaxBursts];
  int burst_first[MaxBursts];
  int burst_count[MaxBursts];
  int burst_event[MaxBursts];
  int burst_event_at[MaxBursts];
  int num_bursts = 0;
  int num_updates = 0;

  task automatic read_cases(input string path);
    int fd;
    string tag;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    forever begin
      if ($fscanf(fd, " %s", tag) != 1 || tag == "E") break;
      if (tag == "B") begin
        void'($fscanf(
            fd,
            " %d %d %d %d %d",
            burst_lambda[num_bursts],
            burst_power[num_bursts],
            burst_count[num_bursts],
            burst_event[num_bursts],
            burst_event_at[num_bursts]
        ));
        burst_first[num_bursts] = num_updates;
        num_bursts++;
      end else if (tag == "U") begin
        for (int k = 0; k < M; k++)
        void'($fscanf(fd, " %d %d", x_i[num_updates][k], x_q[num_updates][k]));
        void'($fscanf(fd, " %d %d", d_i[num_updates], d_q[num_updates]));
      end else if (tag == "W") begin
        for (int k = 0; k < M; k++) begin
          void'($fscanf(fd, " %f %f", model_w_re[num_updates][k], model_w_im[num_updates][k]));
        end
        void'($fscanf(fd, " %f %f %f", model_e_re[num_updates], model_e_im[num_updates],
                      model_drift[num_updates]));
        num_updates++;
      end else begin
        $fatal(1, "bad record %s", tag);
      end
    end
    $fclose(fd);
  endtask

  // STIMULUS
  initial begin
    string casedir;
    int seed;

    if (!$value$plusargs("casedir=%s", casedir)) casedir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    read_cases({casedir, "/cases.txt"});

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int b = 0; b < num_bursts; b++) begin
      longint last_accept;
      real w_prev_max;
      real w_prev_drift;
      bursts++;
      // The first burst starts in the first cycle out of reset.
      do_init(burst_lambda[b], burst_power[b]);
      last_accept = -1;
      w_prev_max  = 0.0;
      w_prev_drift = 0.0;
      for (int n = 0; n < burst_count[b]; n++) begin
        expect_t exp;
        int index;
        int mode;
        real x_abs;
        index = burst_first[b] + n;
        if (burst_event[b] != 0 && n > burst_event_at[b]) break;
        for (int k = 0; k < M; k++) begin
          exp.w_re[k] = model_w_re[index][k];
          exp.w_im[k] = model_w_im[index][k];
        end
        exp.e_re = model_e_re[index];
        exp.e_im = model_e_im[index];
        exp.burst = b;
        exp.step = n;

        // The error tolerance follows from the weight tolerance of the update before.
        x_abs = 0.0;
        for (int k = 0; k < M; k++)
        x_abs += $sqrt(real'(x_i[index][k]) ** 2 + real'(x_q[index][k]) ** 2);
        exp.drift  = model_drift[index];
        exp.e_tol  = ETolAbs + x_abs * (WTolAbs + WTolRel * w_prev_max + WTolDrift * w_prev_drift);
        w_prev_drift = exp.drift;
        w_prev_max = 0.0;
        for (int k = 0; k < M; k++) begin
          if ($sqrt(exp.w_re[k] ** 2 + exp.w_im[k] ** 2) > w_prev_max) begin
            w_prev_max = $sqrt(exp.w_re[k] ** 2 + exp.w_im[k] ** 2);
          end
        end

        // Gaps: back to back, random, or after the previous result as the stage does.
        mode = $urandom_range(0, 3);
        if (mode == 2) begin
          repeat ($urandom_range(1, 25)) @(posedge clk);
        end else if (mode == 3) begin
          while (expect_q.size() != 0) @(posedge clk);
          repeat ($urandom_range(0, 3)) @(posedge clk);
        end
        do_update(index, mode <= 1, last_accept);
        exp.accepted = cycle;
        expect_q.push_back(exp);

        if (burst_event[b] != 0 && n == burst_event_at[b]) begin
          repeat ($urandom_range(0, 14)) @(negedge clk);
          if (burst_event[b] == 1) begin
            clear = 1'b1;
            repeat (2) @(negedge clk);
            clear = 1'b0;
          end else begin
            rst_n = 1'b0;
            repeat (3) @(negedge clk);
            rst_n = 1'b1;
          end
          dropped += expect_q.size();
          expect_q.delete();
          quiet_after_event();
        end
      end
      if (burst_event[b] == 0) wait_idle();
    end

    check(updates_done > 0, "no update was checked");
    $display("bursts %0d, updates checked %0d, dropped by clear or reset %0d", bursts,
             updates_done, dropped);
    $display("cycles per update (valid held): min %0d, max %0d over %0d updates", min_gap, max_gap,
             gaps);
    $display("latency from accept to upd_done: min %0d, max %0d", min_latency, max_latency);
    $display("worst error against tolerance: weights %.3f, a priori error %.3f", worst_w, worst_e);
    for (int b = 0; b < bursts && b < CurveBursts; b++) begin
      string line;
      line = $sformatf("FIGURE a priori error power, burst %0d, lambda %04h, dB re 1 LSB^2:", b,
                       burst_lambda[b]);
      for (int win = 0; win < Windows; win++) begin
        if (curve_count[b][win] == 0) continue;
        line = {line, $sformatf(" [%0d] RTL %.2f model %.2f diff %.1f", win,
                                db10(curve_rtl[b][win] / curve_count[b][win]),
                                db10(curve_model[b][win] / curve_count[b][win]),
                                db10(curve_diff[b][win] / curve_count[b][win]))};
      end
      $display("%s", line);
    end
    if (errors == 0 && checks > 0 && gaps > 0) begin
      $display("TEST PASSED %0d checks, %0d updates, %0d cycles per update", checks, updates_done,
               max_gap);
    end else begin
      $display("TEST FAILED %0d errors in %0d checks", errors, checks);
      $fatal(1, "test failed");
    end
    $finish;
  end

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $fatal(1, "time-out after %0d cycles", MaxCycles);
  end

endmodule
