module tb_scheduler #(
    parameter int unsigned NumAnt = 4
);
  import pyr_pkg::*;

  // LATENCIES FROM A WORD ON THE STREAM PORT
  localparam int TakeLatency = 6;
  localparam int FrameNowLatency = 6;
  localparam int StrobeLatency = 7;
  localparam int StrobeLsb[3] = '{190, 127, 101};  // channelizer, NCO, resampler fields
  localparam int EventLatency = 7;
  localparam int ReadLatency = 3;
  localparam int HistoryDepth = 16;
  localparam longint FrameBase = 64'h0009_1A2B_3800_0000;  // bank frames scanned at cycle 0
  localparam int MaxWords = 600000;
  localparam int MaxJobs = 4000;
  localparam int MaxEvents = 1000;
  localparam int DrainCycles = 400000;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cyc = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  // DUT
  logic regs_dp_clear = 1'b0;
  logic regs_dp_drain = 1'b0;
  logic resamp_sched_valid = 1'b0;
  carrier_word_t resamp_sched_word = '0;
  logic [BankFrameW-1:0] chan_sched_frame_count;
  global_config_t cfg;
  carrier_settings_t [NumCarriers-1:0] active;
  carrier_settings_t [NumCarriers-1:0] shadow;
  logic [NumCarriers-1:0] pending;
  logic sched_regs_commit_take;
  logic [CarrierW-1:0] sched_regs_commit_carrier;
  logic sched_regs_bank_acquire;
  logic sched_regs_bank_acquire_bank;
  logic [NumCarriers-1:0][FrameW+SlotW-1:0] sched_regs_frame_now;
  logic sched_regs_drop;
  logic sched_regs_clip;
  logic sched_regs_suppress;
  logic sched_regs_stall;
  logic sched_regs_stalled;
  logic chan_strobe_valid;
  guard_strobe_t chan_strobe;
  logic nco_strobe_valid;
  guard_strobe_t nco_strobe;
  logic resamp_strobe_valid;
  guard_strobe_t resamp_strobe;
  logic job_valid;
  logic job_ready = 1'b0;
  job_desc_t job_desc;
  logic sync_release_valid = 1'b0;
  region_t sync_release_region = '0;
  logic load_release_valid = 1'b0;
  region_t load_release_region = '0;
  logic rd_valid[3] = '{1'b0, 1'b0, 1'b0};
  logic rd_ready[3];
  bmem_read_t rd_req[3] = '{'0, '0, '0};
  logic [2:0] rsp_valid;
  ant_iq_t [2:0] rsp_data;

  // The count of scanned frames steps every 32 cycles, and every second word carries
  // the tag of the frame before, so the frame behind each timestamp is checked.
  assign chan_sched_frame_count = BankFrameW'(FrameBase + (cyc >>> 5));

  // NCO word in force, a new value every cycle so that the sampling cycle is checked
  logic [NumCarriers-1:0][NcoW-1:0] nco_freq_now;

  always_comb begin
    for (int c = 0; c < NumCarriers; c++) begin
      nco_freq_now[c] = 32'(c) * 32'h9E37_79B1 + 32'(cyc) * 32'h0100_0193;
    end
  end

  pyr_scheduler #(
      .NumAnt(NumAnt)
  ) u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_dp_clear               (regs_dp_clear),
      .regs_dp_drain               (regs_dp_drain),
      .resamp_sched_valid          (resamp_sched_valid),
      .resamp_sched_word           (resamp_sched_word),
      .chan_sched_frame_count      (chan_sched_frame_count),
      .nco_sched_freq_now          (nco_freq_now),
      .regs_sched_cfg              (cfg),
      .regs_sched_active           (active),
      .regs_sched_shadow           (shadow),
      .regs_sched_commit_pending   (pending),
      .sched_regs_commit_take      (sched_regs_commit_take),
      .sched_regs_commit_carrier   (sched_regs_commit_carrier),
      .sched_regs_bank_acquire     (sched_regs_bank_acquire),
      .sched_regs_bank_acquire_bank(sched_regs_bank_acquire_bank),
      .sched_regs_frame_now        (sched_regs_frame_now),
      .sched_regs_drop             (sched_regs_drop),
      .sched_regs_clip             (sched_regs_clip),
      .sched_regs_suppress         (sched_regs_suppress),
      .sched_regs_stall            (sched_regs_stall),
      .sched_regs_stalled          (sched_regs_stalled),
      .sched_chan_strobe_valid     (chan_strobe_valid),
      .sched_chan_strobe           (chan_strobe),
      .sched_nco_strobe_valid      (nco_strobe_valid),
      .sched_nco_strobe            (nco_strobe),
      .sched_resamp_strobe_valid   (resamp_strobe_valid),
      .sched_resamp_strobe         (resamp_strobe),
      .sched_sync_job_valid        (job_valid),
      .sched_sync_job_ready        (job_ready),
      .sched_sync_job_desc         (job_desc),
      .sync_sched_release_valid    (sync_release_valid),
      .sync_sched_release_region   (sync_release_region),
      .load_sched_release_valid    (load_release_valid),
      .load_sched_release_region   (load_release_region),
      .sync_bmem_rd_valid          (rd_valid[0]),
      .sync_bmem_rd_ready          (rd_ready[0]),
      .sync_bmem_rd_req            (rd_req[0]),
      .bmem_sync_rd_valid          (rsp_valid[0]),
      .bmem_sync_rd_data           (rsp_data[0]),
      .est_bmem_rd_valid           (rd_valid[1]),
      .est_bmem_rd_ready           (rd_ready[1]),
      .est_bmem_rd_req             (rd_req[1]),
      .bmem_est_rd_valid           (rsp_valid[1]),
      .bmem_est_rd_data            (rsp_data[1]),
      .load_bmem_rd_valid          (rd_valid[2]),
      .load_bmem_rd_ready          (rd_ready[2]),
      .load_bmem_rd_req            (rd_req[2]),
      .bmem_load_rd_valid          (rsp_valid[2]),
      .bmem_load_rd_data           (rsp_data[2])
  );

  bit debug = 1'b0;
  initial debug = $test$plusargs("debug");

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

  // STIMULUS FILES
  string casedir;
  logic [255:0] stim[MaxWords];
  int num_words;
  int num_jobs;
  int num_events;
  int expect_drops;
  int expect_suppress;
  int expect_stalls;
  int num_spans;
  int expect_clips;
  int expect_acquires;
  int expect_takes;
  longint end_cycle;

  typedef struct {
    longint cycle;
    string  kind;
    int     arg[12];
  } event_t;

  event_t events[MaxEvents];

  typedef struct {
    int     carrier;
    int     buffer;
    int     frame;
    int     slot;
    int     length;
    int     nominal;
    int     half;
    int     guard_open;
    int     guard_close;
    longint timestamp;
    int     gain;
    int     clip_count;
    longint power;
    longint nco;
    int     bank;
    int     taps;
    int     ring;
    int     changed;
    int     first;
    int     noburst;
    int     fault;
    int     stall;
  } job_t;

  job_t jobs[MaxJobs];

  // Takes expected without a word, for disabled idle carriers
  typedef struct {
    int     carrier;
    longint first;
    longint last;
  } idle_take_t;

  idle_take_t idle_takes[$];

  // Stall pulses and the cycles in which the stalled level is high
  longint stall_pulse[$];
  longint stalled_first[$];
  longint stalled_last[$];

  // Words of each carrier in order, for the expected window samples
  int carrier_words[NumCarriers][$];
  int word_position[MaxWords];

  function automatic longint word_cycle(input int n);
    return longint'(stim[n][255:224]);
  endfunction

  function automatic int word_carrier(input int n);
    return int'(stim[n][223:218]);
  endfunction

  function automatic ant_iq_t word_sample(input int n);
    ant_iq_t sample;
    sample = '0;
    for (int a = 0; a < int'(NumAnt); a++) begin
      sample[a] = stim[n][24*a+:24];
    end
    return sample;
  endfunction

  task automatic load_files();
    int fd;
    int code;
    string kind;
    if (!$value$plusargs("casedir=%s", casedir)) $fatal(1, "no +casedir");
    fd = $fopen({casedir, "/counts.txt"}, "r");
    if (fd == 0) $fatal(1, "no counts.txt in %s", casedir);
    code = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d",
        num_words,
        num_events,
        num_jobs,
        expect_drops,
        expect_suppress,
        expect_clips,
        expect_acquires,
        expect_takes,
        expect_stalls,
        num_spans
    );
    if (code != 10) $fatal(1, "counts.txt: %0d fields", code);
    $fclose(fd);
    if (num_words > MaxWords || num_jobs > MaxJobs || num_events + 1 > MaxEvents)
      $fatal(1, "case too large");
    $readmemh({casedir, "/stim.hex"}, stim, 0, num_words - 1);
    for (int n = 0; n < num_words; n++) begin
      word_position[n] = carrier_words[word_carrier(n)].size();
      carrier_words[word_carrier(n)].push_back(n);
    end

    fd = $fopen({casedir, "/events.txt"}, "r");
    if (fd == 0) $fatal(1, "no events.txt");
    num_events = 0;
    while (!$feof(
        fd
    )) begin
      longint cycle;
      code = $fscanf(fd, "%d %s", cycle, kind);
      if (code != 2) break;
      events[num_events].cycle = cycle;
      events[num_events].kind  = kind;
      if (kind == "GLOBAL") begin
        for (int i = 0; i < 11; i++) code = $fscanf(fd, "%d", events[num_events].arg[i]);
      end else if (kind == "SHADOW") begin
        for (int i = 0; i < 11; i++) code = $fscanf(fd, "%d", events[num_events].arg[i]);
      end else if (kind == "COMMIT" || kind == "ITAKE" || kind == "HOLD" || kind == "DRAIN") begin
        code = $fscanf(fd, "%d", events[num_events].arg[0]);
      end
      if (kind == "END") end_cycle = cycle;
      num_events++;
    end
    $fclose(fd);

    fd = $fopen({casedir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "no jobs.txt");
    for (int j = 0; j < num_jobs; j++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          jobs[j].carrier,
          jobs[j].buffer,
          jobs[j].frame,
          jobs[j].slot,
          jobs[j].length,
          jobs[j].nominal,
          jobs[j].half,
          jobs[j].guard_open,
          jobs[j].guard_close,
          jobs[j].timestamp,
          jobs[j].gain,
          jobs[j].clip_count,
          jobs[j].power,
          jobs[j].nco,
          jobs[j].bank,
          jobs[j].taps,
          jobs[j].ring,
          jobs[j].changed,
          jobs[j].first,
          jobs[j].noburst,
          jobs[j].fault,
          jobs[j].stall
      );
      if (code != 22) $fatal(1, "bad jobs.txt line %0d", j);
    end
    $fclose(fd);

    fd = $fopen({casedir, "/stalls.txt"}, "r");
    if (fd == 0) $fatal(1, "no stalls.txt");
    for (int i = 0; i < num_spans; i++) begin
      longint pulse;
      longint first;
      longint last;
      code = $fscanf(fd, "%d %d %d", pulse, first, last);
      if (code != 3) $fatal(1, "bad stalls.txt line %0d", i);
      stall_pulse.push_back(pulse);
      stalled_first.push_back(first);
      stalled_last.push_back(last);
    end
    $fclose(fd);
  endtask

  // REGISTER BLOCK MODEL
  // A take copies the shadow set into the active set and clears the request at its clock edge.
  function automatic global_config_t config_reset();
    global_config_t c;
    c                = '0;
    c.agc_enable     = 1'b1;
    c.agc_step       = 4'd12;
    c.agc_target     = 8'd24;
    c.win_pre        = 5'd20;
    c.win_len        = 8'd188;
    c.guard_point    = 10'd616;
    c.num_taps_bank0 = 3'd7;
    c.num_taps_bank1 = 3'd7;
    c.forget_lambda  = 16'hFD71;
    c.soft_scale     = 8'd16;
    return c;
  endfunction

  // BACK-END CONTROL
  int epoch = 0;
  bit hold = 1'b0;
  bit stimulus_done = 1'b0;
  int load_prob = 90;
  int est_prob = 80;
  int sync_prob = 80;
  int ready_prob = 70;
  int release_prob = 100;
  bit pair_releases = 1'b0;

  task automatic apply_event(input int e);
    event_t ev;
    ev = events[e];
    case (ev.kind)
      "GLOBAL": begin
        cfg.enable         <= 1'(ev.arg[0]);
        cfg.table_bank     <= 1'(ev.arg[1]);
        cfg.num_taps_bank0 <= 3'(ev.arg[2]);
        cfg.num_taps_bank1 <= 3'(ev.arg[3]);
        cfg.agc_enable     <= 1'(ev.arg[4]);
        cfg.agc_step       <= 4'(ev.arg[5]);
        cfg.agc_target     <= 8'(ev.arg[6]);
        cfg.agc_fixed_gain <= 7'(ev.arg[7]);
        cfg.win_pre        <= 5'(ev.arg[8]);
        cfg.win_len        <= 8'(ev.arg[9]);
        cfg.guard_point    <= 10'(ev.arg[10]);
      end
      "SHADOW": begin
        carrier_settings_t s;
        s               = '0;
        s.enable        = 1'(ev.arg[1]);
        s.bin           = 6'(ev.arg[2]);
        s.ring          = 2'(ev.arg[3]);
        s.loop_kp_shift = 4'(ev.arg[4]);
        s.loop_ki_shift = 4'(ev.arg[5]);
        s.nco_freq      = 32'(ev.arg[6]);
        s.frame_offset  = 13'(ev.arg[7]);
        s.slot_mask     = 8'(ev.arg[8]);
        s.frame_number  = 22'(ev.arg[9]);
        s.frame_load    = 1'(ev.arg[10]);
        shadow[ev.arg[0]] <= s;
      end
      "COMMIT":  pending[ev.arg[0]] <= 1'b1;
      "ITAKE": begin
        idle_take_t t;
        t.carrier = ev.arg[0];
        t.first   = ev.cycle + 1;
        t.last    = ev.cycle + 4;
        idle_takes.push_back(t);
      end
      "HOLD":    hold = (ev.arg[0] != 0);
      "DRAIN":   regs_dp_drain <= 1'(ev.arg[0]);
      "CLEARHI": begin
        regs_dp_clear <= 1'b1;
        epoch++;
      end
      "CLEARLO": regs_dp_clear <= 1'b0;
      "RSTLO": begin
        rst_n         <= 1'b0;
        cfg           <= config_reset();
        active        <= '0;
        shadow        <= '0;
        pending       <= '0;
        regs_dp_drain <= 1'b0;
        epoch++;
      end
      "RSTHI":   rst_n <= 1'b1;
      "END":     ;
      default:   $fatal(1, "unknown event %s", ev.kind);
    endcase
  endtask


  // STIMULUS
  // The driver acts at each edge for the cycle that follows it.
  int offered[HistoryDepth];
  int next_word = 0;
  int next_event = 0;

  initial begin
    cfg     = config_reset();
    active  = '0;
    shadow  = '0;
    pending = '0;
    for (int i = 0; i < HistoryDepth; i++) offered[i] = -1;
    rst_n <= 1'b0;
    load_files();
    void'($value$plusargs("load_prob=%d", load_prob));
    void'($value$plusargs("est_prob=%d", est_prob));
    void'($value$plusargs("sync_prob=%d", sync_prob));
    void'($value$plusargs("ready_prob=%d", ready_prob));
    void'($value$plusargs("release_prob=%d", release_prob));
    pair_releases = $test$plusargs("pair_releases");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    forever begin
      longint next;
      @(posedge clk);
      next = cyc + 1;
      if (sched_regs_commit_take) begin
        active[sched_regs_commit_carrier]  <= shadow[sched_regs_commit_carrier];
        pending[sched_regs_commit_carrier] <= 1'b0;
      end
      while (next_event < num_events && events[next_event].cycle == next) begin
        apply_event(next_event);
        next_event++;
      end
      if (next_event < num_events && events[next_event].cycle < next)
        $fatal(1, "event %0d missed its cycle", next_event);
      offered[int'(next%HistoryDepth)] = -1;
      if (next_word < num_words && word_cycle(next_word) == next) begin
        carrier_word_t w;
        w.frame_tag = FrameTagW'(FrameBase + (next >>> 5) - longint'(next_word % 2));
        w.carrier = 6'(word_carrier(next_word));
        w.clipped = stim[next_word][217];
        w.sample  = word_sample(next_word);
        resamp_sched_valid <= 1'b1;
        resamp_sched_word  <= w;
        offered[int'(next%HistoryDepth)] = next_word;
        next_word++;
      end else begin
        resamp_sched_valid <= 1'b0;
        if (next_word < num_words && word_cycle(next_word) < next)
          $fatal(1, "word %0d missed its cycle", next_word);
      end
      if (next >= end_cycle && next_word >= num_words) stimulus_done = 1'b1;
    end
  end

  // PER-WORD CHECKS
  // The word offered L cycles ago decides the outputs seen now.
  function automatic int word_at(input int latency);
    longint c;
    c = cyc - latency;
    if (c < 0) return -1;
    return offered[int'(c%HistoryDepth)];
  endfunction

  int strobes_seen = 0;
  int drops_seen = 0;
  int suppress_seen = 0;
  int clips_seen = 0;
  int acquires_seen = 0;
  int takes_seen = 0;
  int stalls_seen = 0;

  // Nothing leaves or is accepted while rst_n is asserted.
  always @(posedge clk) begin
    if (!rst_n) begin
      check(
          !job_valid && !rd_ready[0] && !rd_ready[1] && !rd_ready[2] && !chan_strobe_valid
            && !nco_strobe_valid && !resamp_strobe_valid && !sched_regs_commit_take
            && !sched_regs_drop && !sched_regs_bank_acquire && !sched_regs_stall
            && !sched_regs_stalled,
          "output active in reset");
    end
    if (regs_dp_clear) begin
      check(!rd_ready[0] && !rd_ready[1] && !rd_ready[2], "read accepted in the soft reset");
    end
  end

  always @(posedge clk) begin
    if (rst_n && !regs_dp_clear) begin
      int n;
      // Take
      n = word_at(TakeLatency);
      if (n >= 0 && stim[n][216]) begin
        check(sched_regs_commit_take && (sched_regs_commit_carrier == 6'(word_carrier(n))),
              $sformatf("take for carrier %0d missing after word %0d", word_carrier(n), n));
      end else if (sched_regs_commit_take) begin
        bit found;
        found = 1'b0;
        for (int i = 0; i < idle_takes.size(); i++) begin
          if (!found && (idle_takes[i].carrier == int'(sched_regs_commit_carrier))
              && (cyc >= idle_takes[i].first) && (cyc <= idle_takes[i].last)) begin
            idle_takes.delete(i);
            found = 1'b1;
          end
        end
        check(found, $sformatf("unexpected take for carrier %0d", sched_regs_commit_carrier));
      end else begin
        check(1'b1, "no take");
      end
      for (int i = idle_takes.size() - 1; i >= 0; i--) begin
        if (cyc > idle_takes[i].last) begin
          check(1'b0, $sformatf("take for idle carrier %0d missing", idle_takes[i].carrier));
          idle_takes.delete(i);
        end
      end
      if (sched_regs_commit_take) takes_seen++;

      // Stall pulse and level, up to the end of the stimulus
      if (cyc < end_cycle) begin
        bit pulse_expected;
        bit stalled_expected;
        pulse_expected   = 1'b0;
        stalled_expected = 1'b0;
        foreach (stall_pulse[i]) begin
          if (stall_pulse[i] == cyc) pulse_expected = 1'b1;
          if ((stalled_first[i] <= cyc) && (cyc <= stalled_last[i])) stalled_expected = 1'b1;
        end
        check(sched_regs_stall == pulse_expected, $sformatf(
              "stall pulse %0d, expected %0d", sched_regs_stall, pulse_expected));
        check(sched_regs_stalled == stalled_expected, $sformatf(
              "stalled level %0d, expected %0d", sched_regs_stalled, stalled_expected));
        stalls_seen += int'(sched_regs_stall);
      end

      // Frame and slot now
      n = word_at(FrameNowLatency);
      if (n >= 0) begin
        check(sched_regs_frame_now[word_carrier(n)] == stim[n][177:153], $sformatf(
              "FRAME_NOW of carrier %0d after word %0d: %h, expected %h",
              word_carrier(
                  n
              ),
              n,
              sched_regs_frame_now[word_carrier(
                  n
              )],
              stim[n][177:153]
              ));
      end

      // Strobes
      n = word_at(StrobeLatency);
      begin
        logic          [2:0] valid_expected;
        guard_strobe_t       expected       [3];
        valid_expected = '0;
        for (int k = 0; k < 3; k++) begin
          logic [25:0] field;
          field                = (n >= 0) ? stim[n][StrobeLsb[k]+:26] : '0;
          valid_expected[k]    = field[25];
          expected[k].carrier  = (n >= 0) ? 6'(word_carrier(n)) : '0;
          expected[k].slot     = field[24:22];
          expected[k].frame    = field[21:0];
          expected[k].gain     = (n >= 0) ? stim[n][189:183] : '0;
          expected[k].boundary = (field[24:22] == 3'd0);
        end
        check({resamp_strobe_valid, nco_strobe_valid, chan_strobe_valid} == valid_expected,
              $sformatf("strobes after word %0d", n));
        if (chan_strobe_valid)
          check(chan_strobe == expected[0], $sformatf(
                "channelizer strobe after word %0d: %p, expected %p", n, chan_strobe, expected[0]));
        if (nco_strobe_valid)
          check(nco_strobe == expected[1], $sformatf(
                "NCO strobe after word %0d: %p, expected %p", n, nco_strobe, expected[1]));
        if (resamp_strobe_valid)
          check(resamp_strobe == expected[2], $sformatf(
                "resampler strobe after word %0d: %p, expected %p", n, resamp_strobe, expected[2]));
        strobes_seen += int'(chan_strobe_valid) + int'(nco_strobe_valid) + int'(resamp_strobe_valid);
      end

      // Drop and bank acquire
      n = word_at(EventLatency);
      check(sched_regs_drop == (n >= 0 && stim[n][180]), $sformatf("drop after word %0d", n));
      check(sched_regs_bank_acquire == (n >= 0 && stim[n][179]), $sformatf(
            "bank acquire after word %0d", n));
      if (sched_regs_bank_acquire) begin
        check(sched_regs_bank_acquire_bank == stim[n][178], "acquired bank");
      end
      drops_seen += int'(sched_regs_drop);
      acquires_seen += int'(sched_regs_bank_acquire);
      suppress_seen += int'(sched_regs_suppress);
      clips_seen += int'(sched_regs_clip);
    end
  end

  // BURST MEMORY READ CLIENTS
  typedef struct {
    longint  due;
    ant_iq_t data;
    int      job;
    int      addr;
  } response_t;

  response_t responses         [3]                 [$];
  int        reads_checked = 0;
  int        rd_job            [3] = '{-1, -1, -1};

  function automatic ant_iq_t window_sample(input int j, input int addr);
    int first;
    first = jobs[j].first;
    return word_sample(carrier_words[jobs[j].carrier][word_position[first]+addr]);
  endfunction

  always @(posedge clk) begin
    if (!rst_n || regs_dp_clear) begin
      for (int k = 0; k < 3; k++) responses[k].delete();
    end else begin
      for (int k = 0; k < 3; k++) begin
        if (rd_valid[k] && rd_ready[k]) begin
          response_t r;
          r.due  = cyc + ReadLatency;
          r.job  = rd_job[k];
          r.addr = int'(rd_req[k].addr);
          r.data = (rd_job[k] >= 0) ? window_sample(rd_job[k], r.addr) : '0;
          responses[k].push_back(r);
        end
        if (rsp_valid[k]) begin
          if (responses[k].size() == 0) begin
            check(1'b0, $sformatf("client %0d response without a request", k));
          end else begin
            response_t r;
            r = responses[k].pop_front();
            check(r.due == cyc, $sformatf("client %0d response latency", k));
            if (r.job >= 0) begin
              check(rsp_data[k] == r.data, $sformatf(
                    "client %0d job %0d sample %0d: %h, expected %h",
                    k,
                    r.job,
                    r.addr,
                    rsp_data[k],
                    r.data
                    ));
              reads_checked++;
            end
          end
        end
      end
    end
  end

  function automatic region_t job_region(input int j);
    region_t region;
    region.buffer  = 1'(jobs[j].buffer);
    region.carrier = 6'(jobs[j].carrier);
    return region;
  endfunction

  // Reads addresses lo to hi - 1 of a region through client k for job j (-1: no data check);
  // ok is 0 if a reset intervened.
  task automatic read_window(input int k, input int j, input region_t region, input int lo,
                             input int hi, input int prob, input int my_epoch, output bit ok);
    ok = 1'b1;
    if (debug) $display("%0d: client %0d job %0d reads %0d to %0d", cyc, k, j, lo, hi);
    for (int addr = lo; addr < hi; addr++) begin
      while ($urandom_range(
          99
      ) >= prob) begin
        rd_valid[k] <= 1'b0;
        @(posedge clk);
        if (epoch != my_epoch) begin
          ok = 1'b0;
          return;
        end
      end
      rd_valid[k]      <= 1'b1;
      rd_req[k].region <= region;
      rd_req[k].addr   <= 9'(addr);
      rd_job[k] = j;
      do begin
        @(posedge clk);
        if (epoch != my_epoch) begin
          rd_valid[k] <= 1'b0;
          ok = 1'b0;
          return;
        end
      end while (!rd_ready[k]);
    end
    rd_valid[k] <= 1'b0;
    if (debug) $display("%0d: client %0d job %0d requests done", cyc, k, j);
    // Wait for the last response
    while (responses[k].size() != 0) begin
      @(posedge clk);
      if (epoch != my_epoch) begin
        ok = 1'b0;
        return;
      end
    end
  endtask

  // RELEASES
  typedef struct {
    bit      load;
    region_t region;
    longint  at;
  } release_t;

  release_t held_releases     [$];
  int       dual_releases = 0;
  release_t sync_releases     [$];
  release_t load_releases     [$];

  task automatic give_back(input bit load, input int j);
    release_t r;
    r.load           = load;
    r.at             = cyc;
    r.region.buffer  = 1'(jobs[j].buffer);
    r.region.carrier = 6'(jobs[j].carrier);
    if (hold) held_releases.push_back(r);
    else if (load) load_releases.push_back(r);
    else sync_releases.push_back(r);
  endtask

  always @(posedge clk) begin
    if (!rst_n || regs_dp_clear) begin
      sync_release_valid <= 1'b0;
      load_release_valid <= 1'b0;
      sync_releases.delete();
      load_releases.delete();
      held_releases.delete();
    end else begin
      if (!hold) begin
        while (held_releases.size() != 0) begin
          release_t r;
          r = held_releases.pop_front();
          if (r.load) load_releases.push_back(r);
          else sync_releases.push_back(r);
        end
      end
      if (debug && sync_releases.size() != 0)
        $display("%0d: sync release %p", cyc, sync_releases[0]);
      if (debug && load_releases.size() != 0)
        $display("%0d: load release %p", cyc, load_releases[0]);
      // Releases wait a random number of cycles, so the two ports often meet.
      sync_release_valid <= 1'b0;
      load_release_valid <= 1'b0;
      if ($urandom_range(99) < release_prob) begin
        bit sync_go;
        // With +pair_releases a sync release waits up to 2,000 cycles for a loader release.
        sync_go = (sync_releases.size() != 0)
               && (!pair_releases || (load_releases.size() != 0)
                   || (cyc - sync_releases[0].at > 2000));
        if (sync_go && load_releases.size() != 0) dual_releases++;
        sync_release_valid <= sync_go;
        if (sync_go) sync_release_region <= sync_releases.pop_front().region;
        load_release_valid <= (load_releases.size() != 0);
        if (load_releases.size() != 0) load_release_region <= load_releases.pop_front().region;
      end
    end
  end

  // BACK END
  // Sync reads part of every window (all of a no-burst one) and frees no-burst regions, the
  // estimator reads another part, and the loader reads the whole window and frees the rest.
  int sync_queue[$];
  int est_queue[$];
  int load_queue[$];
  int jobs_seen = 0;

  always @(posedge clk) begin
    if (!rst_n || regs_dp_clear) begin
      job_ready <= 1'b0;
    end else begin
      if (job_valid && job_ready) begin
        if (jobs_seen >= num_jobs) begin
          check(1'b0, $sformatf("unexpected job %p", job_desc));
        end else begin
          check_job(jobs_seen);
          sync_queue.push_back(jobs_seen);
          if (debug)
            $display(
                "%0d: job %0d carrier %0d buffer %0d",
                cyc,
                jobs_seen,
                jobs[jobs_seen].carrier,
                jobs[jobs_seen].buffer
            );
        end
        jobs_seen++;
      end
      job_ready <= ($urandom_range(99) < ready_prob) && (sync_queue.size() < 4);
    end
  end

  task automatic check_job(input int j);
    job_desc_t e;
    e                  = '0;
    e.region.buffer    = 1'(jobs[j].buffer);
    e.region.carrier   = 6'(jobs[j].carrier);
    e.carrier          = 6'(jobs[j].carrier);
    e.frame            = 22'(jobs[j].frame);
    e.slot             = 3'(jobs[j].slot);
    e.length           = 9'(jobs[j].length);
    e.nominal          = 9'(jobs[j].nominal);
    e.half_sample      = 1'(jobs[j].half);
    e.guard_open       = 9'(jobs[j].guard_open);
    e.guard_close      = 9'(jobs[j].guard_close);
    e.timestamp        = 64'(jobs[j].timestamp);
    e.gain             = 7'(jobs[j].gain);
    e.clip_count       = 9'(jobs[j].clip_count);
    e.power            = 32'(jobs[j].power);
    e.nco_freq         = 32'(jobs[j].nco);
    e.table_bank       = 1'(jobs[j].bank);
    e.num_taps         = 3'(jobs[j].taps);
    e.ring             = 2'(jobs[j].ring);
    e.settings_changed = 1'(jobs[j].changed);
    e.stall            = 1'(jobs[j].stall);
    check(job_desc == e, $sformatf("job %0d:\n got      %p\n expected %p", j, job_desc, e));
  endtask

  function automatic void flush_back_end();
    sync_queue.delete();
    est_queue.delete();
    load_queue.delete();
  endfunction

  always @(posedge clk) begin
    if (!rst_n || regs_dp_clear) flush_back_end();
  end

  // A job's fault mode: 1 release twice, 2 release from both ports in one cycle, 3 also
  // release a region that is free and read it.
  task automatic fault_release(input int j);
    region_t region;
    region = job_region(j);
    case (jobs[j].fault)
      1: begin
        give_back(1'b1, j);
        repeat (5) @(posedge clk);
        give_back(1'b1, j);
      end
      2: begin
        @(posedge clk);
        sync_releases.push_back('{load: 1'b0, region: region, at: cyc});
        load_releases.push_back('{load: 1'b1, region: region, at: cyc});
      end
      3: begin
        region_t spare;
        bit ok;
        give_back(1'b1, j);
        spare.buffer  = 1'b1;
        spare.carrier = 6'd34;
        repeat (5) @(posedge clk);
        load_releases.push_back('{load: 1'b1, region: spare, at: cyc});
        repeat (5) @(posedge clk);
        read_window(2, -1, spare, 0, 1, 100, epoch, ok);
      end
      default: give_back(1'b1, j);
    endcase
  endtask

  initial begin : sync_stage
    forever begin
      int j;
      int lo;
      int hi;
      int my_epoch;
      bit ok;
      @(posedge clk);
      if (sync_queue.size() == 0 || !rst_n || regs_dp_clear) continue;
      j = sync_queue.pop_front();
      my_epoch = epoch;
      if (jobs[j].noburst) begin
        lo = 0;
        hi = jobs[j].length;
      end else begin
        lo = $urandom_range(jobs[j].length - 1);
        hi = lo + 1 + $urandom_range(jobs[j].length - lo - 1);
      end
      read_window(0, j, job_region(j), lo, hi, sync_prob, my_epoch, ok);
      if (!ok) continue;
      if (jobs[j].noburst) begin
        give_back(1'b0, j);
      end else begin
        est_queue.push_back(j);
      end
    end
  end

  initial begin : est_stage
    forever begin
      int j;
      int lo;
      int hi;
      int my_epoch;
      bit ok;
      @(posedge clk);
      if (est_queue.size() == 0 || !rst_n || regs_dp_clear) continue;
      j = est_queue.pop_front();
      my_epoch = epoch;
      lo = $urandom_range(jobs[j].length - 1);
      hi = lo + 1 + $urandom_range(jobs[j].length - lo - 1);
      read_window(1, j, job_region(j), lo, hi, est_prob, my_epoch, ok);
      if (!ok) continue;
      load_queue.push_back(j);
    end
  end

  initial begin : load_stage
    forever begin
      int j;
      int my_epoch;
      bit ok;
      @(posedge clk);
      if (load_queue.size() == 0 || !rst_n || regs_dp_clear) continue;
      j = load_queue.pop_front();
      my_epoch = epoch;
      read_window(2, j, job_region(j), 0, jobs[j].length, load_prob, my_epoch, ok);
      if (!ok) continue;
      fault_release(j);
    end
  end

  // END OF TEST
  initial begin : finish
    int expect_release_faults;
    int expect_read_faults;
    expect_release_faults = 0;
    expect_read_faults = 0;
    void'($value$plusargs("expect_release_faults=%d", expect_release_faults));
    void'($value$plusargs("expect_read_faults=%d", expect_read_faults));
    wait (stimulus_done);
    for (int i = 0; i < DrainCycles && jobs_seen < num_jobs; i++) @(posedge clk);
    repeat (2000) @(posedge clk);
    check(jobs_seen == num_jobs, $sformatf("%0d jobs received, %0d expected", jobs_seen, num_jobs));
    check(drops_seen == expect_drops, $sformatf("%0d drops, %0d expected", drops_seen, expect_drops
          ));
    check(suppress_seen == expect_suppress, $sformatf(
          "%0d suppressed, %0d expected", suppress_seen, expect_suppress));
    check(stalls_seen == expect_stalls, $sformatf(
          "%0d stalls, %0d expected", stalls_seen, expect_stalls));
    check(clips_seen == expect_clips, $sformatf(
          "%0d clip events, %0d expected", clips_seen, expect_clips));
    check(acquires_seen == expect_acquires, $sformatf(
          "%0d bank acquires, %0d expected", acquires_seen, expect_acquires));
    check(takes_seen == expect_takes, $sformatf("%0d takes, %0d expected", takes_seen, expect_takes
          ));
    check(u_dut.u_scheduler_chk.release_faults == expect_release_faults, $sformatf(
          "checker counted %0d release faults, %0d expected",
          u_dut.u_scheduler_chk.release_faults,
          expect_release_faults
          ));
    check(u_dut.u_scheduler_chk.read_faults == expect_read_faults, $sformatf(
          "checker counted %0d read faults, %0d expected",
          u_dut.u_scheduler_chk.read_faults,
          expect_read_faults
          ));
    check(u_dut.u_scheduler_chk.write_faults == 0, "checker counted write faults");
    check(reads_checked > 0, "no burst memory sample was read back");
    if ($test$plusargs("expect_dual_release"))
      check(dual_releases > 0, "no cycle with releases from both sync and the loader");
    if (checks == 0) $fatal(1, "no checks ran");
    if (errors == 0) begin
      $display(
          "TEST PASSED %0d checks, %0d words, %0d jobs, %0d samples read back, %0d strobes, %0d drops, %0d dual releases",
          checks, num_words, num_jobs, reads_checked, strobes_seen, drops_seen, dual_releases);
    end else begin
      $display("TEST FAILED %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
