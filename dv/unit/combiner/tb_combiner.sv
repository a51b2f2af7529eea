module tb_combiner
  import pyr_pkg::*;
  import comb_tb_pkg::*;
#(
    parameter int unsigned NumAnt = 4
);

  localparam int unsigned Budget = 4000;  // a job behind the previous one, from its departure
  localparam int unsigned FirstBudget = 4500;  // a job into an empty stage, from its transfer
  localparam real GapTarget = 0.5;  // dB of SINR below the Wiener solution
  localparam real ModelBudget = 0.1;  // dB of SINR below the model, the fixed-point budget
  localparam real LooseShare = 0.75;  // bursts near a decision boundary that must still agree
  localparam real SigmaRelative = 0.02;
  localparam real SigmaFloor = 1.0;  // ChW LSB on the square root of sigma2
  localparam real TapsFloor = 3.5;  // LSB^2, rounding of seven complex taps at worst
  localparam int unsigned Cells = 4;

  // CLOCK AND RESETS
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic regs_dp_clear = 1'b0;
  logic rst_n_q = 1'b0;
  logic clear_q = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle   <= cycle + 1;
    rst_n_q <= rst_n;
    clear_q <= regs_dp_clear;
  end

  // REGISTERS
  global_config_t                                                 regs_comb_cfg;
  logic           [       1:0][LayoutFields-1:0][            7:0] regs_comb_layout;
  logic           [       1:0][      NumTsc-1:0][MidambleLen-1:0] regs_comb_midambles;
  settings_t                                                      settings_now;

  // DUT SIGNALS
  logic                                                           buf_load_free;
  logic                                                           load_buf_wr_en;
  logic           [  ZAddrW:0]                                    load_buf_wr_addr;
  ch_iq_t         [NumAnt-1:0]                                    load_buf_wr_data;
  logic                                                           load_buf_job_valid;
  logic                                                           buf_load_job_ready;
  job_desc_t                                                      load_buf_job_desc;
  sync_result_t                                                   load_buf_job_sync;
  chan_result_t                                                   load_buf_job_chan;
  logic                                                           comb_pre_free;
  logic                                                           comb_pre_wr_en;
  logic           [ZAddrW-1:0]                                    comb_pre_wr_addr;
  ch_iq_t                                                         comb_pre_wr_data;
  logic                                                           comb_pre_job_valid;
  logic                                                           comb_pre_job_ready;
  job_desc_t                                                      comb_pre_job_desc;
  sync_result_t                                                   comb_pre_job_sync;
  burst_meas_t                                                    comb_pre_job_meas;
  comb_result_t                                                   comb_pre_job_comb;

  // COMBINER
`ifdef COMB_STANDIN
  comb_standin #(.NumAnt(NumAnt)) u_dut (.*);
`else
  pyr_combiner #(
      .NumAnt(NumAnt)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_dp_clear      (regs_dp_clear),
      .regs_comb_cfg      (regs_comb_cfg),
      .regs_comb_layout   (regs_comb_layout),
      .regs_comb_midambles(regs_comb_midambles),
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
`endif

  // BUS-FUNCTIONAL MODELS
  comb_load_bfm #(
      .NumAnt(NumAnt)
  ) u_load (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_dp_clear     (regs_dp_clear),
      .buf_load_free     (buf_load_free),
      .load_buf_wr_en    (load_buf_wr_en),
      .load_buf_wr_addr  (load_buf_wr_addr),
      .load_buf_wr_data  (load_buf_wr_data),
      .load_buf_job_valid(load_buf_job_valid),
      .buf_load_job_ready(buf_load_job_ready),
      .load_buf_job_desc (load_buf_job_desc),
      .load_buf_job_sync (load_buf_job_sync),
      .load_buf_job_chan (load_buf_job_chan)
  );

  comb_pre_sink u_sink (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_dp_clear     (regs_dp_clear),
      .comb_pre_free     (comb_pre_free),
      .comb_pre_wr_en    (comb_pre_wr_en),
      .comb_pre_wr_addr  (comb_pre_wr_addr),
      .comb_pre_wr_data  (comb_pre_wr_data),
      .comb_pre_job_valid(comb_pre_job_valid),
      .comb_pre_job_ready(comb_pre_job_ready),
      .comb_pre_job_desc (comb_pre_job_desc),
      .comb_pre_job_sync (comb_pre_job_sync),
      .comb_pre_job_meas (comb_pre_job_meas),
      .comb_pre_job_comb (comb_pre_job_comb)
  );

  // PLUSARGS
  int unsigned resets_wanted;
  int unsigned rls_checker;
  int unsigned check_budget;
  int unsigned tb_seed;
  int unsigned timeout_cycles;

  // COUNTERS
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned outputs = 0;
  int unsigned burst_outputs = 0;
  int unsigned no_burst_outputs = 0;
  int unsigned aborted_inside = 0;
  int unsigned strict_held = 0;
  int unsigned loose_held = 0;
  int unsigned loose_within = 0;
  int unsigned unchecked = 0;
  int unsigned stream_held = 0;
  int unsigned budget_samples = 0;
  int unsigned budget_worst = 0;
  int unsigned cycles_worst = 0;
  int budget_worst_job = -1;
  int unsigned first_samples = 0;
  int unsigned first_worst = 0;
  int first_worst_job = -1;
  real worst_strict_dev = 0.0;
  real worst_strict_c = 0.0;
  real worst_strict_sigma = 0.0;
  real cell_rtl[Cells];
  real cell_wiener[Cells];
  real cell_model[Cells];
  real cell_train[Cells];
  real cell_all_taps_gap[Cells];
  int unsigned cell_count[Cells];

  function automatic void fail(input string message);
    errors++;
    $error("tb_combiner: %s", message);
  endfunction

  function automatic string iq_text(input ch_iq_t value);
    int i_value;
    int q_value;
    i_value = value.i;
    q_value = value.q;
    return $sformatf("(%0d, %0d)", i_value, q_value);
  endfunction

  function automatic real db(input real x);
    return 10.0 * $log10((x > 1.0e-300) ? x : 1.0e-300);
  endfunction

  // SETTINGS
  task automatic apply_settings(input settings_t s);
    settings_now = s;
    regs_comb_cfg = '0;
    regs_comb_cfg.enable = 1'b1;
    regs_comb_cfg.forget_lambda = s.forget_lambda;
    regs_comb_cfg.num_taps_bank0 = s.taps_bank0;
    regs_comb_cfg.num_taps_bank1 = s.taps_bank1;
    regs_comb_cfg.loop_quality = s.loop_quality;
    regs_comb_cfg.soft_scale = 8'd16;
    regs_comb_cfg.ambiguity_ratio = 8'd192;
    regs_comb_cfg.noburst_ratio = 8'd32;
    regs_comb_cfg.win_len = 8'd188;
    regs_comb_cfg.win_pre = 5'd20;
    regs_comb_cfg.guard_point = QsymSlotW'(GuardPointDefault);
  endtask

  task automatic apply_tables();
    for (int b = 0; b < 2; b++) begin
      for (int t = 0; t < NumTsc; t++) regs_comb_midambles[b][t] = midamble[b][t];
      for (int f = 0; f < LayoutFields; f++) regs_comb_layout[b][f] = layout[b][f];
    end
  endtask

  // SCOREBOARD
  int inside_q[$];  // jobs the combiner holds, oldest first
  longint unsigned accept_cycle[MaxJobs];
  longint unsigned accept_pressure[MaxJobs];
  longint unsigned last_take_cycle = 0;
  longint unsigned last_take_pressure = 0;
  bit last_take_valid = 1'b0;

  task automatic check_field(input int job, input string what, input logic signed [63:0] got,
                             input logic signed [63:0] want);
    checks++;
    if (got !== want) fail($sformatf("job %0d %s %0d, expected %0d", job, what, got, want));
  endtask

  task automatic check_payload(input int job, input capture_t cap);
    burst_meas_t meas;
    meas = cap.meas;
    checks++;
    if (cap.desc !== job_desc[job]) fail($sformatf("job %0d descriptor changed", job));
    checks++;
    if (cap.sync !== job_sync[job]) fail($sformatf("job %0d sync result changed", job));
    check_field(job, "snr_db", $signed(meas.snr_db), $signed(job_chan[job].snr_db));
    check_field(job, "cir_db", $signed(meas.cir_db), $signed(job_chan[job].cir_db));
    check_field(job, "freq_error", $signed(meas.freq_error), $signed(job_chan[job].freq_error));
    check_field(job, "low_quality", meas.low_quality, job_low_quality[job]);
    checks++;
    if ($isunknown(meas) || $isunknown(cap.comb))
      fail($sformatf("job %0d result has unknown bits", job));
  endtask

  task automatic check_entries(input int job, input capture_t cap);
    int entries;
    entries = exp_entries[job];
    for (int e = 0; e < ZLen; e++) begin
      checks++;
      if (e < entries && cap.written[e] != 1) begin
        fail($sformatf("job %0d entry %0d written %0d times", job, e, cap.written[e]));
      end else if (e >= entries && cap.written[e] > 1) begin
        fail($sformatf("job %0d entry %0d past the burst written %0d times", job, e, cap.written[e]
             ));
      end
      checks++;
      if (cap.written[e] > 0 && $isunknown(cap.z[e]))
        fail($sformatf("job %0d entry %0d unknown", job, e));
    end
  endtask

  // The RTL weights are recovered from z by least squares over the input it was given (the
  // generator's G), and their SINR is taken against the reference, with the generator's
  // matrices for the part of the output along d and for the rest.
  function automatic real rtl_sinr(input int job, input capture_t cap);
    real v_re[Streams];
    real v_im[Streams];
    real num;
    real den;
    for (int s = 0; s < Streams; s++) begin
      v_re[s] = 0.0;
      v_im[s] = 0.0;
      for (int e = 0; e < ZLen; e++) begin
        real zr;
        real zi;
        zr = real'(int'(cap.z[e].i));
        zi = real'(int'(cap.z[e].q));
        v_re[s] += g_re[job][s][e] * zr - g_im[job][s][e] * zi;
        v_im[s] += g_re[job][s][e] * zi + g_im[job][s][e] * zr;
      end
    end
    num = 0.0;
    den = 0.0;
    for (int r = 0; r < Streams; r++) begin
      for (int c = 0; c < Streams; c++) begin
        real p_re;
        real p_im;
        // conj(v_r) A_rc v_c, real part
        p_re = a_sig_re[job][r][c] * v_re[c] - a_sig_im[job][r][c] * v_im[c];
        p_im = a_sig_re[job][r][c] * v_im[c] + a_sig_im[job][r][c] * v_re[c];
        num += v_re[r] * p_re + v_im[r] * p_im;
        p_re = a_in_re[job][r][c] * v_re[c] - a_in_im[job][r][c] * v_im[c];
        p_im = a_in_re[job][r][c] * v_im[c] + a_in_im[job][r][c] * v_re[c];
        den += v_re[r] * p_re + v_im[r] * p_im;
      end
    end
    return num / ((den > 1.0e-300) ? den : 1.0e-300);
  endfunction

  task automatic check_values(input int job, input capture_t cap, output string summary);
    int entries;
    int taps;
    int bank;
    int t0;
    int first;
    int dof;
    real dev;
    real limit;
    real c_dev;
    real train_dev;
    real sigma_tol;
    real sigma_rtl;
    real sigma_model;
    real z_re[ZLen];
    real z_im[ZLen];
    real c_re[MaxTaps];
    real c_im[MaxTaps];
    bit ok_z;
    bit ok_c;
    bit ok_sigma;
    bit ok_stream;
    bit strict;
    entries = exp_entries[job];
    taps = taps_of(job_desc[job].num_taps);
    bank = int'(job_desc[job].table_bank);
    t0 = int'(layout[bank][2]);
    first = t0 + taps - 1;
    dof = 27 - 2 * taps;
    strict = job_strict[job];
    for (int e = 0; e < ZLen; e++) begin
      z_re[e] = real'(int'(cap.z[e].i));
      z_im[e] = real'(int'(cap.z[e].q));
    end
    for (int k = 0; k < MaxTaps; k++) begin
      c_re[k] = real'(int'(cap.comb.c[k].i));
      c_im[k] = real'(int'(cap.comb.c[k].q));
    end

    dev = 0.0;
    for (int e = 0; e < entries; e++) begin
      dev += (z_re[e] - exp_z_re[job][e]) ** 2 + (z_im[e] - exp_z_im[job][e]) ** 2;
    end
    dev   = dev / real'(entries);
    limit = dev_of_sigma2 * exp_sigma2[job] + dev_floor;
    ok_z  = dev <= limit;

    c_dev = 0.0;
    for (int k = 0; k < MaxTaps; k++) begin
      c_dev += (c_re[k] - exp_c_re[job][k]) ** 2 + (c_im[k] - exp_c_im[job][k]) ** 2;
    end
    ok_c = c_dev <= limit - dev_floor + TapsFloor;

    // sigma2 is the training residual of z against c, so its square root can move from the
    // model's by no more than the residual of the deviations (triangle inequality).
    train_dev = 0.0;
    for (int n = first; n < t0 + MidambleLen; n++) begin
      real d_re;
      real d_im;
      d_re = z_re[n+ZPad] - exp_z_re[job][n+ZPad];
      d_im = z_im[n+ZPad] - exp_z_im[job][n+ZPad];
      for (int k = 0; k < taps; k++) begin
        real s;
        s = real'(training_symbol(bank, int'(job_sync[job].tsc), n - k - t0));
        d_re -= (c_re[k] - exp_c_re[job][k]) * s;
        d_im -= (c_im[k] - exp_c_im[job][k]) * s;
      end
      train_dev += d_re * d_re + d_im * d_im;
    end
    sigma_rtl = $sqrt(real'(cap.comb.sigma2));
    sigma_model = $sqrt(exp_sigma2[job]);
    sigma_tol = $sqrt(train_dev / real'(dof)) + SigmaRelative * sigma_model + SigmaFloor;
    ok_sigma = (sigma_rtl - sigma_model <= sigma_tol) && (sigma_model - sigma_rtl <= sigma_tol);

    ok_stream = 1'b1;
    if (job_stream_hold[job]) begin
      stream_held++;
      ok_stream = int'(cap.comb.stream) == exp_stream[job];
    end

    summary = $sformatf(
        "z dev %.3g of %.3g, c dev %.3g, sigma2 %0d model %.1f (root within %.2f), stream %0d model %0d",
        dev,
        limit,
        c_dev,
        cap.comb.sigma2,
        exp_sigma2[job],
        sigma_tol,
        cap.comb.stream,
        exp_stream[job]
    );

    if (strict) begin
      strict_held++;
      if (dev / limit > worst_strict_dev) worst_strict_dev = dev / limit;
      if (c_dev / (limit - dev_floor + TapsFloor) > worst_strict_c) begin
        worst_strict_c = c_dev / (limit - dev_floor + TapsFloor);
      end
      if ((sigma_rtl - sigma_model) / sigma_tol > worst_strict_sigma) begin
        worst_strict_sigma = (sigma_rtl - sigma_model) / sigma_tol;
      end
      if ((sigma_model - sigma_rtl) / sigma_tol > worst_strict_sigma) begin
        worst_strict_sigma = (sigma_model - sigma_rtl) / sigma_tol;
      end
      checks += 4;
      if (!ok_z) fail($sformatf("job %0d z off the model: %s", job, summary));
      if (!ok_c) fail($sformatf("job %0d c off the model: %s", job, summary));
      if (!ok_sigma) fail($sformatf("job %0d sigma2 off the model: %s", job, summary));
      if (!ok_stream) fail($sformatf("job %0d reference stream: %s", job, summary));
      if (!ok_z || !ok_c) begin
        for (int k = 0; k < MaxTaps; k++) begin
          $display("  job %0d c[%0d] %s, model (%.1f, %.1f)", job, k, iq_text(cap.comb.c[k]),
                   exp_c_re[job][k], exp_c_im[job][k]);
        end
        for (int e = 0; e < entries; e += 20) begin
          $display("  job %0d z[%0d] %s, model (%.1f, %.1f)", job, e, iq_text(cap.z[e]),
                   exp_z_re[job][e], exp_z_im[job][e]);
        end
      end
    end else begin
      loose_held++;
      if (ok_z && ok_c && ok_sigma && ok_stream) loose_within++;
      else $display("job %0d near a decision boundary and off the model: %s", job, summary);
    end
  endtask

  task automatic check_job(input int job, input capture_t cap);
    longint unsigned start;
    longint unsigned start_pressure;
    int unsigned cycles;
    bit pressed;
    bit streamed;
    string summary;
    check_payload(job, cap);
    outputs++;

    if (job_sync[job].no_burst) begin
      no_burst_outputs++;
      checks++;
      if (cap.comb !== '0) fail($sformatf("no-burst job %0d has a nonzero combiner result", job));
      checks++;
      if (cap.writes != 0) fail($sformatf("no-burst job %0d wrote %0d entries", job, cap.writes));
      $display("job %0d no burst", job);
      return;
    end
    burst_outputs++;
    check_entries(job, cap);

    // Stage time from the later of the job's arrival and the previous job's departure
    // A job that arrives after the previous one has left finds the stage empty. It
    // cannot start its reference before its own transfer, so it has the larger budget.
    start = accept_cycle[job];
    start_pressure = accept_pressure[job];
    streamed = last_take_valid && last_take_cycle > start;
    if (streamed) begin
      start = last_take_cycle;
      start_pressure = last_take_pressure;
    end
    cycles  = int'(cap.valid_cycle - start);
    pressed = cap.pressure != start_pressure;
    if (cycles > cycles_worst) cycles_worst = cycles;
    if (!pressed && streamed) begin
      budget_samples++;
      if (cycles > budget_worst) begin
        budget_worst = cycles;
        budget_worst_job = job;
      end
      if (check_budget != 0) begin
        checks++;
        if (cycles > Budget) begin
          fail($sformatf("job %0d took %0d cycles behind the previous job, budget %0d", job,
                         cycles, Budget));
        end
      end
    end
    if (!pressed && !streamed) begin
      first_samples++;
      if (cycles > first_worst) begin
        first_worst = cycles;
        first_worst_job = job;
      end
      if (check_budget != 0) begin
        checks++;
        if (cycles > FirstBudget) begin
          fail($sformatf("job %0d took %0d cycles into an empty stage, budget %0d", job, cycles,
                         FirstBudget));
        end
      end
    end

    summary = "values not held";
    if (job_check[job]) check_values(job, cap, summary);
    else unchecked++;
    $display("job %0d %s L=%0d lambda %04h: %0d cycles%s%s, %s", job,
             job_sync[job].modulation == MOD_8PSK ? "8PSK" : "GMSK", taps_of(job_desc[job].num_taps
             ), job_settings[job].forget_lambda, cycles, streamed ? "" : " into an empty stage",
             pressed ? " with backpressure" : "", summary);

    if (two_wave && job_cell[job] >= 0) begin
      real sinr_db;
      int  cell_index;
      cell_index = job_cell[job];
      sinr_db = db(rtl_sinr(job, cap));
      cell_rtl[cell_index] += sinr_db;
      cell_wiener[cell_index] += sinr_wiener[job];
      cell_model[cell_index] += sinr_model[job];
      cell_train[cell_index] += sinr_train[job];
      cell_all_taps_gap[cell_index] += sinr_all_taps_gap[job];
      cell_count[cell_index]++;
      $display("job %0d SINR %.2f dB, model %.2f dB, Wiener %.2f dB", job, sinr_db,
               sinr_model[job], sinr_wiener[job]);
    end
  endtask

  // Takes every transfer the models have seen so far, oldest first.
  task automatic score_pending();
    int job;
    longint unsigned taken;
    bit found;
    capture_t cap;
    forever begin
      u_load.pop_accepted(job, taken, found);
      if (!found) break;
      inside_q.push_back(job);
      accept_cycle[job] = taken;
      accept_pressure[job] = u_sink.pressure;
    end
    forever begin
      u_sink.pop(cap, found);
      if (!found) break;
      checks++;
      if (inside_q.size() == 0) begin
        fail("combiner passed a job it was not given");
        continue;
      end
      job = inside_q.pop_front();
      check_job(job, cap);
      last_take_cycle = cap.take_cycle;
      last_take_pressure = u_sink.pressure;
      last_take_valid = 1'b1;
    end
  endtask

  task automatic abort_inside();
    aborted_inside += inside_q.size();
    inside_q.delete();
    last_take_valid = 1'b0;
  endtask

  always @(negedge clk) begin
    score_pending();
    // Backpressure only while the oldest job still to come out allows it
    if (inside_q.size() > 0) u_sink.clean = job_clean[inside_q[0]];
    else if (u_load.current >= 0) u_sink.clean = job_clean[u_load.current];
    else if (u_load.queued > 0) u_sink.clean = job_clean[u_load.queue[0]];
  end

  // PORT RULES
  always @(posedge clk) begin
    if (!rst_n && !rst_n_q) begin
      checks++;
      if (buf_load_free || buf_load_job_ready || comb_pre_wr_en || comb_pre_job_valid) begin
        fail("free, ready, write or job valid while rst_n is low");
      end
    end else if (regs_dp_clear && clear_q) begin
      checks++;
      if (buf_load_free || buf_load_job_ready || comb_pre_wr_en || comb_pre_job_valid) begin
        fail("free, ready, write or job valid during the soft reset");
      end
    end else if (rst_n && !regs_dp_clear) begin
      checks++;
      if ($isunknown({buf_load_free, buf_load_job_ready, comb_pre_wr_en, comb_pre_job_valid})) begin
        fail("a handshake of the combiner is unknown");
      end
    end
  end

  // RESETS IN MID-BURST
  // Reset k aims at step k mod 4 of a burst (loading, recursion, output writes, output offer),
  // a soft reset for k / 4 even and rst_n otherwise. Resets change at 2 time units after a
  // rising edge, so the loader's access lands on the first edge after the release.
  int unsigned resets_done = 0;
  int unsigned hits[4][2];
  bit feeding_done = 1'b0;

  function automatic bit in_step(input int step);
    if (step == 0) return u_load.writing();
    if (step == 1) return inside_q.size() > 0 && u_sink.image.writes == 0 && !comb_pre_job_valid;
    if (step == 2) return u_sink.image.writes > 0 && !comb_pre_job_valid;
    return comb_pre_job_valid && !comb_pre_job_ready;
  endfunction

  task automatic reset_sequence();
    int step;
    int kind;
    int unsigned delay;
    int unsigned tries;
    while (resets_done < resets_wanted) begin
      step  = resets_done % 4;
      kind  = (resets_done / 4) % 2;
      tries = 0;
      do begin
        @(posedge clk);
        tries++;
        if (feeding_done && u_load.queued == 0 || tries > 400_000) return;
      end while (!(in_step(
          step
      ) && u_load.queued > 0 && !u_sink.clean));
      delay = (step < 3) ? $urandom_range(60, 0) : 0;
      repeat (delay) @(posedge clk);
      #2;
      if (!in_step(step) || u_load.queued == 0) continue;
      score_pending();
      hits[step][kind]++;
      if (kind == 0) regs_dp_clear = 1'b1;
      else rst_n = 1'b0;
      abort_inside();
      repeat ((kind == 0) ? 2 : $urandom_range(4, 1)) @(posedge clk);
      #2;
      regs_dp_clear = 1'b0;
      rst_n = 1'b1;
      resets_done++;
      $display("reset %0d (%s) in step %0d at cycle %0d", resets_done, kind ? "rst_n" : "clear",
               step, cycle);
      // Let two jobs through before the next reset, so that most jobs are checked.
      begin
        int unsigned seen;
        seen = outputs;
        while (outputs < seen + 2 && !(feeding_done && u_load.queued == 0)) @(posedge clk);
      end
    end
  endtask

  // JOB FEED
  task automatic feed_jobs();
    for (int j = 0; j < num_jobs; j++) begin
      if (job_settings[j] != settings_now) begin
        while (!(u_load.idle() && inside_q.size() == 0)) @(posedge clk);
        repeat (4) @(posedge clk);
        apply_settings(job_settings[j]);
        repeat (4) @(posedge clk);
      end
      while (u_load.queued >= 2) @(posedge clk);
      u_load.push(j);
    end
    feeding_done = 1'b1;
  endtask

  // SUMMARY
  task automatic summarize();
    int unsigned aborted;
    aborted = aborted_inside + u_load.aborted_count;
    checks++;
    if (outputs + aborted != num_jobs) begin
      fail($sformatf("%0d outputs and %0d aborted jobs for %0d jobs", outputs, aborted, num_jobs));
    end
    checks++;
    if (burst_outputs == 0) fail("no burst came out");
    checks++;
    if (resets_done != resets_wanted)
      fail($sformatf("%0d of %0d resets applied", resets_done, resets_wanted));
    if (resets_wanted > 0) begin
      for (int s = 0; s < 4; s++) begin
        for (int k = 0; k < 2; k++) begin
          checks++;
          if (hits[s][k] == 0)
            fail($sformatf("no %s hit burst step %0d", k ? "rst_n" : "clear", s));
        end
      end
      $display(
          "resets in loading %0d/%0d, recursion %0d/%0d, output writes %0d/%0d, offer %0d/%0d (clear/rst_n)",
          hits[0][0], hits[0][1], hits[1][0], hits[1][1], hits[2][0], hits[2][1], hits[3][0],
          hits[3][1]);
      $display("first cycle after a reset: %0d buffer writes, %0d no-burst offers",
               u_load.first_writes, u_load.first_offers);
    end
    if (check_budget != 0) begin
      checks += 2;
      if (budget_samples == 0)
        fail("no burst ran behind another without backpressure, so the budget was not measured");
      if (first_samples == 0)
        fail("no burst entered an empty stage without backpressure, so its budget was not measured");
    end
    $display(
        "FIGURE cycles per burst behind the previous job without backpressure: worst %0d (job %0d) over %0d bursts, budget %0d",
        budget_worst, budget_worst_job, budget_samples, Budget);
    $display(
        "FIGURE cycles per burst into an empty stage without backpressure: worst %0d (job %0d) over %0d bursts, budget %0d",
        first_worst, first_worst_job, first_samples, FirstBudget);
    $display("FIGURE cycles per burst with backpressure included: worst %0d", cycles_worst);

    if (strict_held + loose_held > 0) begin
      $display(
          "FIGURE values: %0d bursts held strictly, worst z %.3f, c %.3f, sigma2 %.3f of the tolerance",
          strict_held, worst_strict_dev, worst_strict_c, worst_strict_sigma);
      $display(
          "FIGURE values: %0d of %0d bursts near a decision boundary within the tolerance, %0d not held, %0d streams held",
          loose_within, loose_held, unchecked, stream_held);
    end
    if (loose_held > 0) begin
      checks++;
      if (real'(loose_within) < LooseShare * real'(loose_held)) begin
        fail($sformatf(
             "only %0d of %0d bursts near a decision boundary agree with the model",
             loose_within,
             loose_held
             ));
      end
    end

    if (two_wave) begin
      for (int c = 0; c < Cells; c++) begin
        real rtl;
        real wiener;
        checks++;
        if (cell_count[c] == 0) begin
          fail($sformatf("two-wave cell %0d has no burst", c));
          continue;
        end
        rtl = cell_rtl[c] / real'(cell_count[c]);
        wiener = cell_wiener[c] / real'(cell_count[c]);
        $display(
            "FIGURE two-wave %s SNR %0d dB, %0d bursts: RTL %.2f dB, model %.2f dB, Wiener %.2f dB, gap %.2f dB (model gap %.2f dB), training only %.2f dB, model gap counting every tap as signal %.2f dB",
            (c / 2) ? "8PSK" : "GMSK", (c % 2) ? 20 : 10, cell_count[c], rtl,
            cell_model[c] / real'(cell_count[c]), wiener, wiener - rtl,
            wiener - cell_model[c] / real'(cell_count[c]), cell_train[c] / real'(cell_count[c]),
            cell_all_taps_gap[c] / real'(cell_count[c]));
        if (model_target) begin
          if (cell_model[c] / real'(cell_count[c]) - rtl > ModelBudget) begin
            fail($sformatf(
                 "two-wave %s SNR %0d dB: RTL %.2f dB below the model, budget %.1f dB",
                 (c / 2) ? "8PSK" : "GMSK",
                 (c % 2) ? 20 : 10,
                 cell_model[c] / real'(cell_count[c]) - rtl,
                 ModelBudget
                 ));
          end
        end else if (wiener - rtl > GapTarget) begin
          fail($sformatf(
               "two-wave %s SNR %0d dB: RTL %.2f dB below Wiener, target %.1f dB",
               (c / 2) ? "8PSK" : "GMSK",
               (c % 2) ? 20 : 10,
               wiener - rtl,
               GapTarget
               ));
        end
      end
    end

    $display("jobs %0d: %0d bursts and %0d no-burst out, %0d aborted (%0d inside, %0d loading)",
             num_jobs, burst_outputs, no_burst_outputs, aborted, aborted_inside,
             u_load.aborted_count);
    $display("loader: %0d writes, free low %0d cycles, ready low %0d cycles", u_load.writes,
             u_load.free_low_cycles, u_load.ready_low_cycles);
    $display(
        "prefilter side: %0d writes, %0d jobs, ready low with a job offered %0d cycles, free fell in a burst %0d times, %0d partial bursts dropped by resets",
        u_sink.writes_total, u_sink.jobs_taken, u_sink.stalled_cycles, u_sink.free_low_in_burst,
        u_sink.partial_dropped);
  endtask

  // MAIN
  // rst_n falls after time 0, so that the asynchronous resets see an edge.
  initial begin
    #1 rst_n = 1'b0;
    if (!$value$plusargs("resets=%d", resets_wanted)) resets_wanted = 0;
    if (!$value$plusargs("rls_checker=%d", rls_checker)) rls_checker = 1;
    if (!$value$plusargs("check_budget=%d", check_budget)) check_budget = 0;
    if (!$value$plusargs("tb_seed=%d", tb_seed)) tb_seed = 7;
    if (!$value$plusargs("write_gap_pct=%d", u_load.write_gap_pct)) u_load.write_gap_pct = 0;
    if (!$value$plusargs("write_gap_max=%d", u_load.write_gap_max)) u_load.write_gap_max = 0;
    if (!$value$plusargs("offer_gap_max=%d", u_load.offer_gap_max)) u_load.offer_gap_max = 0;
    if (!$value$plusargs("shuffle=%d", u_load.shuffle)) u_load.shuffle = 1'b0;
    if (!$value$plusargs("free_pct=%d", u_sink.free_pct)) u_sink.free_pct = 100;
    if (!$value$plusargs("ready_pct=%d", u_sink.ready_pct)) u_sink.ready_pct = 100;
    if (!$value$plusargs("hold_max=%d", u_sink.hold_max)) u_sink.hold_max = 0;
    if (!$value$plusargs("free_anytime=%d", u_sink.free_anytime)) u_sink.free_anytime = 1'b0;
    void'($urandom(tb_seed));
    for (int c = 0; c < Cells; c++) begin
      cell_rtl[c] = 0.0;
      cell_wiener[c] = 0.0;
      cell_model[c] = 0.0;
      cell_train[c] = 0.0;
      cell_all_taps_gap[c] = 0.0;
      cell_count[c] = 0;
    end
    load_case();
    apply_tables();
    apply_settings(job_settings[0]);
    timeout_cycles = 40_000 * num_jobs + 200_000;

    repeat (5) @(posedge clk);
    #2;
    rst_n = 1'b1;

    fork
      feed_jobs();
      reset_sequence();
    join_none

    fork
      begin
        while (!(feeding_done && u_load.idle() && inside_q.size() == 0)) @(posedge clk);
        repeat (50) @(posedge clk);
      end
      begin
        repeat (timeout_cycles) @(posedge clk);
        fail($sformatf(
             "time-out with %0d jobs inside and %0d queued, %0d out",
             inside_q.size(),
             u_load.queued,
             outputs
             ));
      end
    join_any

    summarize();
    checks++;
    if (rls_checker == 0)
      fail("the recursion's checker is not in the build, so the invariants were not asserted");
    errors += u_load.errors + u_sink.errors;
    checks += u_load.checks + u_sink.checks;
    if (checks == 0) fail("no checks were made");
    if (errors == 0) begin
      $display("TEST PASSED %0d checks, %0d jobs out (%0d bursts), worst %0d cycles per burst",
               checks, outputs, burst_outputs, budget_worst);
    end else begin
      $display("TEST FAILED %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
