module tb_sched_front;
  import pyr_pkg::*;
  import pyr_chan_pkg::*;

  localparam int unsigned NumAnt = 1;
  localparam int MaxFrames = 4096;
  localparam int MaxWindows = 256;
  localparam int MaxSamples = MaxWindows * 376;
  localparam int MaxChanges = 8;
  localparam int DrainCycles = 20000;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cyc = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  // REGISTER BLOCK MODEL
  global_config_t                                        cfg;
  carrier_settings_t [NumCarriers-1:0]                   active;
  carrier_settings_t [NumCarriers-1:0]                   shadow;
  logic              [NumCarriers-1:0]                   pending;
  logic                                                  commit_take;
  logic              [   CarrierW-1:0]                   commit_carrier;
  logic              [NumCarriers-1:0][FrameW+SlotW-1:0] frame_now;

  // A take copies the shadow set into the active set and clears the request at its clock edge.
  always @(posedge clk) begin
    if (commit_take) begin
      active[commit_carrier]  <= shadow[commit_carrier];
      pending[commit_carrier] <= 1'b0;
    end
  end

  // FFT SOURCE AND REORDER BUFFER
  logic                           fft_valid = 1'b0;
  logic          [      PosW-1:0] fft_pos = '0;
  bin_iq_t                        fft_data = '0;
  logic                           strobe_valid;
  guard_strobe_t                  strobe;
  logic                           word_valid;
  carrier_word_t                  word;
  logic          [BankFrameW-1:0] frame_count;

  pyr_chan_reorder #(
      .NumAnt(NumAnt)
  ) u_reorder (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_dp_clear          (1'b0),
      .fft_reorder_valid      (fft_valid),
      .fft_reorder_pos        (fft_pos),
      .fft_reorder_data       (fft_data),
      .regs_chan_settings     (active),
      .sched_chan_strobe_valid(strobe_valid),
      .sched_chan_strobe      (strobe),
      .chan_nco_valid         (word_valid),
      .chan_nco_word          (word),
      .chan_sched_frame_count (frame_count)
  );

  // SCHEDULER
  logic                                      job_valid;
  job_desc_t                                 job_desc;
  logic                                      release_valid = 1'b0;
  region_t                                   release_region = '0;
  logic                                      rd_valid = 1'b0;
  logic                                      rd_ready;
  bmem_read_t                                rd_req = '0;
  logic                                      rsp_valid;
  ant_iq_t                                   rsp_data;
  logic                                      unused_sync_ready;
  logic                                      unused_est_ready;
  logic                                      unused_sync_valid;
  logic                                      unused_est_valid;
  ant_iq_t                                   unused_sync_data;
  ant_iq_t                                   unused_est_data;
  logic                                      unused_acquire;
  logic                                      unused_acquire_bank;
  logic                                      drop;
  logic                                      suppress;
  logic                                      unused_clip;
  logic                                      unused_stall;
  logic                                      unused_stalled;
  logic                                      unused_nco_valid;
  guard_strobe_t                             unused_nco_strobe;
  logic                                      unused_resamp_valid;
  guard_strobe_t                             unused_resamp_strobe;
  logic          [NumCarriers-1:0][NcoW-1:0] nco_freq_now = '0;

  pyr_scheduler #(
      .NumAnt(NumAnt)
  ) u_sched (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_dp_clear               (1'b0),
      .regs_dp_drain               (1'b0),
      .resamp_sched_valid          (word_valid),
      .resamp_sched_word           (word),
      .chan_sched_frame_count      (frame_count),
      .nco_sched_freq_now          (nco_freq_now),
      .regs_sched_cfg              (cfg),
      .regs_sched_active           (active),
      .regs_sched_shadow           (shadow),
      .regs_sched_commit_pending   (pending),
      .sched_regs_commit_take      (commit_take),
      .sched_regs_commit_carrier   (commit_carrier),
      .sched_regs_bank_acquire     (unused_acquire),
      .sched_regs_bank_acquire_bank(unused_acquire_bank),
      .sched_regs_frame_now        (frame_now),
      .sched_regs_drop             (drop),
      .sched_regs_clip             (unused_clip),
      .sched_regs_suppress         (suppress),
      .sched_regs_stall            (unused_stall),
      .sched_regs_stalled          (unused_stalled),
      .sched_chan_strobe_valid     (strobe_valid),
      .sched_chan_strobe           (strobe),
      .sched_nco_strobe_valid      (unused_nco_valid),
      .sched_nco_strobe            (unused_nco_strobe),
      .sched_resamp_strobe_valid   (unused_resamp_valid),
      .sched_resamp_strobe         (unused_resamp_strobe),
      .sched_sync_job_valid        (job_valid),
      .sched_sync_job_ready        (1'b1),
      .sched_sync_job_desc         (job_desc),
      .sync_sched_release_valid    (1'b0),
      .sync_sched_release_region   ('0),
      .load_sched_release_valid    (release_valid),
      .load_sched_release_region   (release_region),
      .sync_bmem_rd_valid          (1'b0),
      .sync_bmem_rd_ready          (unused_sync_ready),
      .sync_bmem_rd_req            ('0),
      .bmem_sync_rd_valid          (unused_sync_valid),
      .bmem_sync_rd_data           (unused_sync_data),
      .est_bmem_rd_valid           (1'b0),
      .est_bmem_rd_ready           (unused_est_ready),
      .est_bmem_rd_req             ('0),
      .bmem_est_rd_valid           (unused_est_valid),
      .bmem_est_rd_data            (unused_est_data),
      .load_bmem_rd_valid          (rd_valid),
      .load_bmem_rd_ready          (rd_ready),
      .load_bmem_rd_req            (rd_req),
      .bmem_load_rd_valid          (rsp_valid),
      .bmem_load_rd_data           (rsp_data)
  );

  // CHECK ACCOUNTING
  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%0d: %s", cyc, what);
    end
  endfunction

  // CASE FILES
  string casedir;
  int num_frames;
  int frame_cycles;
  int num_windows;
  logic [47:0] bank_bins[MaxFrames*NumBins];

  typedef struct {
    int carrier;
    int frame;
    int slot;
    int enable;
    int bin;
    int offset;
    bit written;
  } change_t;

  change_t changes[MaxChanges];
  int num_changes = 0;
  int setup_carrier[$];
  carrier_settings_t setup_settings[$];

  typedef struct {
    int carrier;
    int frame;
    int slot;
    int length;
    int first;
    int seen;
  } window_t;

  window_t windows[MaxWindows];
  int sample_i[MaxSamples];
  int sample_q[MaxSamples];

  function automatic carrier_settings_t settings(input int bin, input int offset, input int fn);
    carrier_settings_t s;
    s              = '0;
    s.enable       = 1'b1;
    s.bin          = BinW'(bin);
    s.frame_offset = QsymW'(offset);
    s.frame_number = FrameW'(fn);
    s.frame_load   = 1'b1;
    s.slot_mask    = '1;
    return s;
  endfunction

  task automatic read_case();
    int fd;
    int code;
    int next_sample;
    string kind;
    if (!$value$plusargs("casedir=%s", casedir)) $fatal(1, "no +casedir");

    fd = $fopen({casedir, "/plan.txt"}, "r");
    if (fd == 0) $fatal(1, "no plan.txt in %s", casedir);
    cfg                = '0;
    cfg.enable         = 1'b1;
    cfg.num_taps_bank0 = 3'd7;
    cfg.num_taps_bank1 = 3'd7;
    cfg.agc_step       = 4'd12;
    cfg.agc_target     = 8'd24;
    while (!$feof(
        fd
    )) begin
      int a[6];
      code = $fscanf(fd, "%s", kind);
      if (code != 1) break;
      case (kind)
        "frames": begin
          code = $fscanf(fd, "%d %d", num_frames, frame_cycles);
          if (code != 2 || num_frames > MaxFrames) $fatal(1, "bad frames line");
        end
        "global": begin
          code = $fscanf(fd, "%d %d %d %d", a[0], a[1], a[2], a[3]);
          if (code != 4) $fatal(1, "bad global line");
          cfg.win_pre        = 5'(a[0]);
          cfg.win_len        = 8'(a[1]);
          cfg.guard_point    = 10'(a[2]);
          cfg.agc_fixed_gain = GainW'(a[3]);
        end
        "carrier": begin
          code = $fscanf(fd, "%d %d %d %d", a[0], a[1], a[2], a[3]);
          if (code != 4) $fatal(1, "bad carrier line");
          setup_carrier.push_back(a[0]);
          setup_settings.push_back(settings(a[1], a[2], a[3]));
        end
        "change": begin
          code = $fscanf(fd, "%d %d %d %d %d %d", a[0], a[1], a[2], a[3], a[4], a[5]);
          if (code != 6 || num_changes == MaxChanges) $fatal(1, "bad change line");
          changes[num_changes] = '{a[0], a[1], a[2], a[3], a[4], a[5], 1'b0};
          num_changes++;
        end
        default: $fatal(1, "plan.txt: unknown line %s", kind);
      endcase
    end
    $fclose(fd);
    $readmemh({casedir, "/bins.hex"}, bank_bins, 0, num_frames * NumBins - 1);

    fd = $fopen({casedir, "/windows.txt"}, "r");
    if (fd == 0) $fatal(1, "no windows.txt");
    num_windows = 0;
    next_sample = 0;
    while (!$feof(
        fd
    )) begin
      window_t w;
      code = $fscanf(fd, "%d %d %d %d", w.carrier, w.frame, w.slot, w.length);
      if (code != 4) break;
      if (num_windows == MaxWindows || next_sample + w.length > MaxSamples)
        $fatal(1, "case too large");
      w.first = next_sample;
      w.seen  = 0;
      for (int k = 0; k < w.length; k++) begin
        code = $fscanf(fd, "%d %d", sample_i[next_sample+k], sample_q[next_sample+k]);
        if (code != 2) $fatal(1, "windows.txt: window %0d short", num_windows);
      end
      next_sample += w.length;
      windows[num_windows] = w;
      num_windows++;
    end
    $fclose(fd);
  endtask

  function automatic int find_window(input job_desc_t desc);
    for (int n = 0; n < num_windows; n++) begin
      if (windows[n].carrier == int'(desc.carrier) && windows[n].frame == int'(desc.frame) &&
          windows[n].slot == int'(desc.slot))
        return n;
    end
    return -1;
  endfunction

  // COMMITS WRITTEN AT A FRAME POSITION
  always @(posedge clk) begin
    for (int n = 0; n < num_changes; n++) begin
      if (!changes[n].written && rst_n &&
          frame_now[changes[n].carrier] == {FrameW'(changes[n].frame), SlotW'(changes[n].slot)}) begin
        carrier_settings_t s;
        s              = shadow[changes[n].carrier];
        s.enable       = 1'(changes[n].enable);
        s.bin          = BinW'(changes[n].bin);
        s.frame_offset = QsymW'(changes[n].offset);
        s.frame_load   = 1'b0;
        shadow[changes[n].carrier]  <= s;
        pending[changes[n].carrier] <= 1'b1;
        changes[n].written = 1'b1;
      end
    end
  end

  // JOBS AND READ-BACK
  // One window at a time is read through the loader's client and released after its
  // last response. Handshakes are sampled at the clock edge.
  job_desc_t jobs[$];
  job_desc_t reading;
  bit reading_busy = 1'b0;
  int reading_window;
  int issued;
  int returned;
  int wrong;
  int first_wrong;
  int unsigned jobs_seen = 0;
  int unsigned samples_read = 0;
  int unsigned samples_wrong = 0;

  function automatic void start_window(input job_desc_t desc);
    reading = desc;
    reading_busy = 1'b1;
    reading_window = find_window(desc);
    issued = 0;
    returned = 0;
    wrong = 0;
    first_wrong = -1;
    check(reading_window >= 0, $sformatf(
          "job for carrier %0d frame %0d slot %0d that the model does not capture",
          desc.carrier,
          desc.frame,
          desc.slot
          ));
    if (reading_window >= 0) begin
      check(windows[reading_window].seen == 0, $sformatf(
            "carrier %0d frame %0d slot %0d captured twice", desc.carrier, desc.frame, desc.slot));
      check(int'(desc.length) == windows[reading_window].length, $sformatf(
            "carrier %0d frame %0d slot %0d: length %0d, model %0d",
            desc.carrier,
            desc.frame,
            desc.slot,
            desc.length,
            windows[reading_window].length
            ));
      windows[reading_window].seen++;
    end
  endfunction

  function automatic void compare_sample(input ant_iq_t data);
    int index;
    if (reading_window < 0 || returned >= windows[reading_window].length) return;
    index = windows[reading_window].first + returned;
    samples_read++;
    if (int'(data[0].i) != sample_i[index] || int'(data[0].q) != sample_q[index]) begin
      wrong++;
      if (first_wrong < 0) first_wrong = returned;
    end
  endfunction

  always @(posedge clk) begin
    release_valid <= 1'b0;
    if (rst_n && job_valid) begin
      jobs.push_back(job_desc);
      jobs_seen++;
    end
    if (reading_busy) begin
      if (rd_valid && rd_ready) issued++;
      if (rsp_valid) begin
        compare_sample(rsp_data);
        returned++;
      end
      if (returned == int'(reading.length)) begin
        samples_wrong += wrong;
        check(wrong == 0, $sformatf(
              "carrier %0d frame %0d slot %0d: %0d of %0d samples differ from the model, first at sample %0d",
              reading.carrier,
              reading.frame,
              reading.slot,
              wrong,
              reading.length,
              first_wrong
              ));
        release_valid  <= 1'b1;
        release_region <= reading.region;
        reading_busy = 1'b0;
      end
    end else if (jobs.size() > 0) begin
      start_window(jobs.pop_front());
    end
    rd_valid      <= reading_busy && (issued < int'(reading.length));
    rd_req.region <= reading.region;
    rd_req.addr   <= WinAddrW'(issued);
  end

  // EVENT COUNTS
  int unsigned drops_seen = 0;
  int unsigned suppress_seen = 0;

  always @(posedge clk) begin
    if (rst_n && drop) drops_seen++;
    if (rst_n && suppress) suppress_seen++;
  end

  // MAIN
  initial begin
    longint stop;
    active  = '0;
    shadow  = '0;
    pending = '0;
    rst_n <= 1'b0;
    read_case();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // Set-up commits are taken at once, before the first word.
    foreach (setup_carrier[k]) begin
      shadow[setup_carrier[k]]  <= setup_settings[k];
      pending[setup_carrier[k]] <= 1'b1;
      @(posedge clk);
      stop = cyc + 100;
      while (pending[setup_carrier[k]] && cyc < stop) @(posedge clk);
      check(!pending[setup_carrier[k]], $sformatf(
            "set-up commit of carrier %0d not taken", setup_carrier[k]));
    end
    check(active == shadow, "active set differs from the set-up after the commits");

    // One bank frame every frame_cycles cycles, in FFT output order
    for (int m = 0; m < num_frames; m++) begin
      for (int p = 0; p < NumBins; p++) begin
        logic [PosW-1:0] pos;
        pos = PosW'(p);
        fft_valid <= 1'b1;
        fft_pos   <= pos;
        fft_data  <= bank_bins[m*NumBins+int'({<<{pos}})];
        @(posedge clk);
      end
      fft_valid <= 1'b0;
      repeat (frame_cycles - NumBins) @(posedge clk);
    end
    repeat (DrainCycles) @(posedge clk);

    for (int n = 0; n < num_changes; n++) begin
      check(changes[n].written, $sformatf("commit of carrier %0d never written", changes[n].carrier
            ));
    end
    for (int n = 0; n < num_windows; n++) begin
      check(windows[n].seen == 1, $sformatf(
            "carrier %0d frame %0d slot %0d: no job",
            windows[n].carrier,
            windows[n].frame,
            windows[n].slot
            ));
    end
    check(jobs_seen == num_windows, $sformatf("%0d jobs, model %0d", jobs_seen, num_windows));
    check(drops_seen == 0 && suppress_seen == 0, $sformatf(
          "%0d drops and %0d suppressions", drops_seen, suppress_seen));
    check(samples_read > 0, "no sample read back");
    if (errors == 0) begin
      $display("TEST PASSED %0d checks, %0d windows, %0d samples read back", checks, jobs_seen,
               samples_read);
    end else begin
      $display("TEST FAILED %0d of %0d checks, %0d samples differ", errors, checks, samples_wrong);
    end
    $finish;
  end

endmodule
