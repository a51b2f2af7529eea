// Testbench of the channelizer, driven from the case folder written by chan_gen.py.
module tb_channelizer #(
    parameter int unsigned NumAnt = 4
);

  import pyr_pkg::*;

  localparam int EdgeDelay = 6;  // a strobe in cycle t reaches words leaving at t + 6
  localparam int ResetCycles = 4;
  localparam int DrainTimeout = 4000;
  localparam int SettleCycles = 1200;  // longest join delay behind a filter run, with margin
  localparam int FifoDepth = 32;
  localparam int EndIdle = 2000;
  localparam int FrameLen = 32;
  localparam int EventLead = 20;  // frame m events follow sample 32m + 20
  localparam int SettleFrames = 24;  // frames until the history holds no zeros
  localparam int SpecPeriodX8 = 225;  // 28.125 cycles per sample, times 8
  localparam int SpecFrameCycles = 900;

  typedef struct {
    int seg;
    int frame;
    int carrier;
    int clipped;
    int sample[2*MaxAnt];
  } word_t;

  typedef struct {
    int seg;
    int frame;
    int kind;
    int carrier;
    int gain;
    int boundary;
    int enable;
    int bin;
    int ref_carrier;
    int delta;
  } event_t;

  typedef struct {
    int kind;
    int num_samples;
    int period;
    int jitter;
    int tail;
    int check_ready;
    int skew;
    int discard;
  } seg_cfg_t;

  typedef enum int {
    KIND_START = 0,
    KIND_RESET = 1,
    KIND_CLEAR = 2
  } seg_kind_e;

  typedef enum int {
    EV_SET = 0,
    EV_STROBE = 1,
    EV_EDGE = 2
  } event_kind_e;

  typedef enum int {
    PH_RESET,
    PH_EARLY,
    PH_EARLY_WAIT,
    PH_PROTO,
    PH_READBACK,
    PH_REARM,
    PH_RUN,
    PH_SETTLE,
    PH_TAIL,
    PH_DRAIN,
    PH_CLEAR,
    PH_FINISH,
    PH_IDLE,
    PH_DONE
  } phase_e;

  // CLOCK AND DUT
  logic clk = 1'b0;

  always #1 clk = !clk;

  logic                                rst_n;
  logic                                regs_dp_clear;
  logic                                regs_dp_drain;
  logic              [     NumAnt-1:0] ant_chan_valid;
  in_iq_t            [     NumAnt-1:0] ant_chan_data;
  logic              [     NumAnt-1:0] chan_ant_ready;
  logic              [     NumAnt-1:0] chan_regs_ant_full;
  logic                                chan_regs_join_idle;
  logic              [ TimestampW-1:0] chan_sched_input_count;
  logic              [ BankFrameW-1:0] chan_sched_frame_count;
  logic                                regs_chan_proto_wr_en;
  logic              [ ProtoAddrW-1:0] regs_chan_proto_wr_addr;
  logic              [     ProtoW-1:0] regs_chan_proto_wr_data;
  logic              [ ProtoAddrW-1:0] regs_chan_proto_rd_addr;
  logic              [     ProtoW-1:0] chan_regs_proto_rd_data;
  carrier_settings_t [NumCarriers-1:0] regs_chan_settings;
  logic                                sched_chan_strobe_valid;
  guard_strobe_t                       sched_chan_strobe;
  logic                                chan_nco_valid;
  carrier_word_t                       chan_nco_word;

  pyr_channelizer #(
      .NumAnt(NumAnt)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_dp_clear          (regs_dp_clear),
      .regs_dp_drain          (regs_dp_drain),
      .ant_chan_valid         (ant_chan_valid),
      .ant_chan_data          (ant_chan_data),
      .chan_ant_ready         (chan_ant_ready),
      .chan_regs_ant_full     (chan_regs_ant_full),
      .chan_regs_join_idle    (chan_regs_join_idle),
      .regs_chan_proto_wr_en  (regs_chan_proto_wr_en),
      .regs_chan_proto_wr_addr(regs_chan_proto_wr_addr),
      .regs_chan_proto_wr_data(regs_chan_proto_wr_data),
      .regs_chan_proto_rd_addr(regs_chan_proto_rd_addr),
      .chan_regs_proto_rd_data(chan_regs_proto_rd_data),
      .regs_chan_settings     (regs_chan_settings),
      .sched_chan_strobe_valid(sched_chan_strobe_valid),
      .sched_chan_strobe      (sched_chan_strobe),
      .chan_nco_valid         (chan_nco_valid),
      .chan_nco_word          (chan_nco_word),
      .chan_sched_frame_count (chan_sched_frame_count)
  );

  // JOINED SAMPLES
  // Counted from the join handshake inside the channelizer, from 0 after either reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chan_sched_input_count <= '0;
    else if (regs_dp_clear) chan_sched_input_count <= '0;
    else if (u_dut.join_fire) chan_sched_input_count <= chan_sched_input_count + 1'b1;
  end

  // CASE DATA
  string                 casedir;
  int                    num_segments;
  int                    latency_bound;
  seg_cfg_t              seg_cfg            [          $];
  int                    seg_base           [          $];
  int                    proto_set          [          $] [        768];
  int                    settings_set       [          $] [NumCarriers] [2];
  in_iq_t   [NumAnt-1:0] input_q            [          $];
  int                    delay_q            [          $] [     NumAnt];
  word_t                 expect_q           [          $];
  event_t                events             [          $];
  int                    tone_kind          [NumCarriers];
  int                    tone_gain          [NumCarriers];
  bit                    tone_mode;
  string                 report_lines       [          $];

  // RESULTS
  int                    checks;
  int                    errors;
  int                    words_seen;
  int                    early_words;
  int                    clipped_seen;
  int                    max_latency;
  longint                first_accept_cycle;
  longint                last_accept_cycle;
  longint                total_accepted;
  real                   tone_power         [NumCarriers];
  int                    tone_count         [NumCarriers];

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  function automatic int open_case(input string name);
    int fd;
    fd = $fopen({casedir, "/", name}, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s/%s", casedir, name);
    end
    return fd;
  endfunction

  task automatic load_case();
    int fd;
    int count;
    int value;
    int pair[2*MaxAnt];
    seg_cfg_t cfg;
    word_t word;
    event_t ev;
    in_iq_t [NumAnt-1:0] sample;
    int base;
    int proto[768];
    int settings[NumCarriers][2];
    string line;

    fd = open_case("cfg.txt");
    count = $fscanf(fd, "%d %d %d\n", value, num_segments, latency_bound);
    if (count != 3 || value != int'(NumAnt)) begin
      $fatal(1, "cfg.txt is for %0d antennas, the testbench has %0d", value, NumAnt);
    end
    base = 0;
    for (int seg = 0; seg < num_segments; seg++) begin
      count = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d\n",
          cfg.kind,
          cfg.num_samples,
          cfg.period,
          cfg.jitter,
          cfg.tail,
          cfg.check_ready,
          cfg.skew,
          cfg.discard
      );
      if (count != 8) begin
        $fatal(1, "cfg.txt: segment %0d line has %0d fields", seg, count);
      end
      seg_cfg.push_back(cfg);
      base += cfg.discard;
      seg_base.push_back(base);
      base += cfg.num_samples;
    end
    $fclose(fd);

    for (int seg = 0; seg < num_segments; seg++) begin
      fd = open_case($sformatf("proto_%0d.txt", seg));
      for (int k = 0; k < 768; k++) begin
        count = $fscanf(fd, "%d\n", proto[k]);
      end
      $fclose(fd);
      proto_set.push_back(proto);
      fd = open_case($sformatf("settings_%0d.txt", seg));
      for (int c = 0; c < int'(NumCarriers); c++) begin
        count = $fscanf(fd, "%d %d\n", settings[c][0], settings[c][1]);
      end
      $fclose(fd);
      settings_set.push_back(settings);
    end

    fd = open_case("input.txt");
    for (int n = 0; n < base; n++) begin
      for (int ant = 0; ant < int'(NumAnt); ant++) begin
        count = $fscanf(fd, "%d %d", pair[0], pair[1]);
        if (count != 2) begin
          $fatal(1, "input.txt ends at sample %0d", n);
        end
        sample[ant].i = InIqW'(pair[0]);
        sample[ant].q = InIqW'(pair[1]);
      end
      input_q.push_back(sample);
    end
    $fclose(fd);

    fd = open_case("delay.txt");
    for (int n = 0; n < base; n++) begin
      int delay[NumAnt];
      for (int ant = 0; ant < int'(NumAnt); ant++) begin
        count = $fscanf(fd, "%d", delay[ant]);
        if (count != 1) begin
          $fatal(1, "delay.txt ends at sample %0d", n);
        end
      end
      delay_q.push_back(delay);
    end
    $fclose(fd);

    fd = open_case("expect.txt");
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%d %d %d %d", word.seg, word.frame, word.carrier, word.clipped);
      if (count != 4) begin
        break;
      end
      for (int k = 0; k < 2 * int'(MaxAnt); k++) begin
        count = $fscanf(fd, "%d", word.sample[k]);
      end
      expect_q.push_back(word);
    end
    $fclose(fd);

    fd = open_case("events.txt");
    while (!$feof(
        fd
    )) begin
      count = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d\n",
          ev.seg,
          ev.frame,
          ev.kind,
          ev.carrier,
          ev.gain,
          ev.boundary,
          ev.enable,
          ev.bin,
          ev.ref_carrier,
          ev.delta
      );
      if (count != 10) begin
        break;
      end
      events.push_back(ev);
    end
    $fclose(fd);

    tone_mode = 1'b0;
    for (int c = 0; c < int'(NumCarriers); c++) begin
      tone_kind[c] = -1;
    end
    fd = open_case("tones.txt");
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%d %d %d\n", value, pair[0], pair[1]);
      if (count != 3) begin
        break;
      end
      tone_mode = 1'b1;
      tone_kind[value] = pair[0];
      tone_gain[value] = pair[1];
    end
    $fclose(fd);

    fd = open_case("report.txt");
    while (!$feof(
        fd
    )) begin
      if ($fgets(line, fd) == 0) begin
        break;
      end
      report_lines.push_back(line);
    end
    $fclose(fd);
  endtask

  // SHARED STATE
  // The driver runs on the falling edge and owns every DUT input; the monitor runs on the
  // rising edge and owns the checks. Each only reads what the other writes. Source indices
  // are absolute sample numbers in input.txt. The sets discarded by a soft reset lie just
  // before the next segment's base, and a sample accepted before a soft reset and kept counts
  // for the segment after it.
  longint cycle;
  int     cur_seg;
  phase_e phase;
  bit     running;
  bit     fire_flag                                                           [NumAnt];
  int     mon_seg;
  int     mon_joined;
  longint accept_cycle                                                        [int]     [int];
  int     trigger_q                                                           [     $];
  int     edge_sched                                                          [longint];
  longint first_interval;
  bit     first_pending;
  bit     write_pending;
  bit     write_seen;
  bit     burst;
  int     src_index                                                           [NumAnt];
  bit     src_valid                                                           [NumAnt];

  // COVERAGE OF THE SPLIT HANDSHAKE
  longint split_cycles;  // some antenna held by its full FIFO while running
  int     max_lead;  // largest accepted count of one antenna ahead of another
  int     kept_samples;  // samples in the FIFOs at soft resets

  // MONITOR
  task automatic schedule_edges(input int seg, input int frame, input int carrier);
    longint when;
    foreach (events[index]) begin
      if (events[index].kind == EV_EDGE && events[index].seg == seg &&
          events[index].frame == frame && events[index].ref_carrier == carrier) begin
        when = cycle + events[index].carrier - carrier - EdgeDelay + events[index].delta;
        check(when > cycle && !edge_sched.exists(when), $sformatf(
              "edge strobe for carrier %0d cannot be placed", events[index].carrier));
        edge_sched[when] = index;
      end
    end
  endtask

  task automatic check_word();
    word_t expected;
    bit ok;
    bit last_of_frame;
    longint latency;
    real power;

    words_seen++;
    if (chan_nco_word.clipped) begin
      clipped_seen++;
    end
    if (expect_q.size() == 0 || expect_q[0].seg != cur_seg) begin
      check(1'b0, $sformatf(
            "unexpected word for carrier %0d in segment %0d", chan_nco_word.carrier, cur_seg));
      return;
    end
    expected = expect_q.pop_front();
    ok = (int'(chan_nco_word.carrier) == expected.carrier) &&
        (int'(chan_nco_word.clipped) == expected.clipped);
    for (int ant = 0; ant < int'(MaxAnt); ant++) begin
      ok &= (int'(chan_nco_word.sample[ant].i) == expected.sample[2*ant]);
      ok &= (int'(chan_nco_word.sample[ant].q) == expected.sample[2*ant+1]);
    end
    // The word names its frame by the low bits, and the count of scanned frames is the
    // frame itself or, for the last carriers of the scan, the next one.
    check(int'(chan_nco_word.frame_tag) == expected.frame % (1 << FrameTagW), $sformatf(
          "segment %0d frame %0d carrier %0d: frame tag %0d",
          expected.seg,
          expected.frame,
          expected.carrier,
          chan_nco_word.frame_tag
          ));
    check(longint'(chan_sched_frame_count) == longint'(expected.frame) ||
              longint'(chan_sched_frame_count) == longint'(expected.frame) + 1, $sformatf(
          "segment %0d frame %0d carrier %0d: %0d frames scanned",
          expected.seg,
          expected.frame,
          expected.carrier,
          chan_sched_frame_count
          ));
    check(ok, $sformatf(
          "segment %0d frame %0d: got carrier %0d clip %0d ant0 (%0d, %0d), expected carrier %0d clip %0d ant0 (%0d, %0d)",
          expected.seg,
          expected.frame,
          chan_nco_word.carrier,
          chan_nco_word.clipped,
          int'(chan_nco_word.sample[0].i),
          int'(chan_nco_word.sample[0].q),
          expected.carrier,
          expected.clipped,
          expected.sample[0],
          expected.sample[1]
          ));

    schedule_edges(expected.seg, expected.frame, expected.carrier);

    if (tone_mode && expected.frame >= SettleFrames) begin
      power = 0.0;
      for (int ant = 0; ant < int'(NumAnt); ant++) begin
        power += real'(chan_nco_word.sample[ant].i) ** 2 + real'(chan_nco_word.sample[ant].q) ** 2;
      end
      tone_power[expected.carrier] += power / real'(NumAnt);
      tone_count[expected.carrier]++;
    end

    last_of_frame = (expect_q.size() == 0) || (expect_q[0].seg != expected.seg) ||
        (expect_q[0].frame != expected.frame);
    if (last_of_frame && accept_cycle.exists(
            expected.seg
        ) && accept_cycle[expected.seg].exists(
            expected.frame
        )) begin
      latency = cycle - accept_cycle[expected.seg][expected.frame];
      if (latency > max_latency) begin
        max_latency = int'(latency);
      end
      if (seg_cfg[expected.seg].period >= 28 && seg_cfg[expected.seg].skew == 0) begin
        check(latency <= latency_bound, $sformatf(
              "frame %0d took %0d cycles", expected.frame, latency));
      end
    end
  endtask

  // Samples accepted on each antenna since the segment began, this cycle's included.
  function automatic int min_accepted(input bit [NumAnt-1:0] fire, input int base);
    int low;
    low = src_index[0] + int'(fire[0]);
    for (int ant = 1; ant < int'(NumAnt); ant++) begin
      if (src_index[ant] + int'(fire[ant]) < low) begin
        low = src_index[ant] + int'(fire[ant]);
      end
    end
    return low - base;
  endfunction

  // The FIFO fill follows from the samples accepted before this cycle and the joined count.
  task automatic check_fifos();
    int fill;
    int count;
    int high;
    int low;
    bit split;
    bit empty;

    count = int'(chan_sched_input_count);
    high  = -1;
    low   = -1;
    split = 1'b0;
    empty = 1'b0;
    for (int ant = 0; ant < int'(NumAnt); ant++) begin
      fill = src_index[ant] - seg_base[cur_seg] - count;
      check(fill >= 0 && fill <= FifoDepth, $sformatf(
            "antenna %0d: %0d accepted and %0d joined", ant, fill + count, count));
      check(chan_regs_ant_full[ant] == (fill == FifoDepth), $sformatf(
            "antenna %0d: full flag %0d with %0d samples held", ant, chan_regs_ant_full[ant], fill
            ));
      check(chan_ant_ready[ant] == (fill < FifoDepth && !regs_dp_drain), $sformatf(
            "antenna %0d: ready %0d with %0d samples held", ant, chan_ant_ready[ant], fill));
      split |= (fill == FifoDepth);
      empty |= (fill == 0);
      if (high < 0 || src_index[ant] > high) begin
        high = src_index[ant];
      end
      if (low < 0 || src_index[ant] < low) begin
        low = src_index[ant];
      end
    end
    check(chan_regs_join_idle == empty, $sformatf(
          "join idle %0d, expected %0d from the FIFO fills", chan_regs_join_idle, empty));
    if (split && !regs_dp_drain) begin
      split_cycles++;
    end
    if (high - low > max_lead) begin
      max_lead = high - low;
    end
  endtask

  always @(posedge clk) begin
    bit [NumAnt-1:0] fire;
    int joined;
    int index;
    int held;

    for (int ant = 0; ant < int'(NumAnt); ant++) begin
      fire[ant] = ant_chan_valid[ant] && chan_ant_ready[ant];
    end
    if (mon_seg != cur_seg) begin
      mon_seg = cur_seg;
      mon_joined = 0;
    end

    // input handshake
    if (!rst_n || regs_dp_drain || regs_dp_clear) begin
      check(chan_ant_ready == '0, "ready high in reset, drain or clear");
    end else if (running && seg_cfg[cur_seg].check_ready != 0) begin
      check(chan_ant_ready == '1, $sformatf("ready %b in cycle %0d", chan_ant_ready, cycle));
    end
    if (first_pending && cycle == first_interval) begin
      for (int ant = 0; ant < int'(NumAnt); ant++) begin
        held = src_index[ant] - seg_base[cur_seg];
        if (ant_chan_valid[ant] && held < FifoDepth) begin
          check(fire[ant], $sformatf(
                "antenna %0d: sample offered in the first cycle after release not taken", ant));
        end
      end
      first_pending = 1'b0;
    end
    if (write_pending) begin
      check(fire[0], "antenna 0: sample offered in the soft reset write's cycle not taken");
      for (int ant = 0; ant < int'(NumAnt); ant++) begin
        kept_samples += src_index[ant] + int'(fire[ant]) - seg_base[cur_seg+1];
      end
      write_pending = 1'b0;
      write_seen = 1'b1;
    end
    if (rst_n && !regs_dp_clear && running) begin
      check_fifos();
    end

    // joined input, counted when the last antenna has accepted a sample
    if (phase == PH_EARLY) begin
      mon_joined = min_accepted(fire, 0);
    end else if (running) begin
      joined = min_accepted(fire, seg_base[cur_seg]);
      while (mon_joined < joined && mon_joined < seg_cfg[cur_seg].num_samples) begin
        index = mon_joined;
        if (index % FrameLen == FrameLen - 1) begin
          accept_cycle[cur_seg][index/FrameLen] = cycle;
        end
        if (index >= FrameLen + EventLead && (index - EventLead) % FrameLen == 0) begin
          trigger_q.push_back((index - EventLead) / FrameLen);
        end
        total_accepted++;
        if (first_accept_cycle < 0) begin
          first_accept_cycle = cycle;
        end
        last_accept_cycle = cycle;
        mon_joined++;
      end
    end
    for (int ant = 0; ant < int'(NumAnt); ant++) begin
      fire_flag[ant] = fire[ant];
    end

    // Before the prototype is written every carrier's word still leaves, disabled or not,
    // with unknown bins. Only its carrier number is checked then.
    if (chan_nco_valid && (phase == PH_EARLY || phase == PH_EARLY_WAIT)) begin
      check(!$isunknown(chan_nco_word.carrier), "unknown carrier number before the prototype");
      early_words++;
    end else if (chan_nco_valid) begin
      check_word();
    end
    cycle++;
  end

  // DRIVER
  int     seg_start_cycle;
  int     phase_count;
  int     proto_index;
  int     proto_target;
  int     current_proto   [768];
  bit     proto_loaded;
  event_t early_q         [  $];
  longint reset_cycle;
  int     early_frames;
  int     early_enable;

  function automatic int jitter_of(input int ant, input int index, input int span);
    int unsigned hash;
    if (span == 0 || index == 0) begin
      return 0;
    end
    hash = (32'(index) * 32'd2654435761) ^ (32'(ant) * 32'd40503) ^ 32'h5bd1_e995;
    hash = hash ^ (hash >> 15);
    return int'(hash % 32'(span + 1));
  endfunction

  task automatic apply_settings(input int seg);
    for (int c = 0; c < int'(NumCarriers); c++) begin
      regs_chan_settings[c].enable = settings_set[seg][c][0][0];
      regs_chan_settings[c].bin = BinW'(settings_set[seg][c][1]);
    end
  endtask

  task automatic queue_frame_events(input int seg, input int frame);
    foreach (events[index]) begin
      if (events[index].seg != seg || events[index].frame != frame) begin
        continue;
      end
      if (events[index].kind == EV_SET) begin
        regs_chan_settings[events[index].carrier].enable = events[index].enable[0];
        regs_chan_settings[events[index].carrier].bin = BinW'(events[index].bin);
      end else if (events[index].kind == EV_STROBE) begin
        early_q.push_back(events[index]);
      end
    end
  endtask

  task automatic drive_strobe();
    event_t ev;
    bit have;
    have = 1'b0;
    if (edge_sched.exists(cycle)) begin
      ev = events[edge_sched[cycle]];
      edge_sched.delete(cycle);
      have = 1'b1;
    end else if (early_q.size() != 0) begin
      ev   = early_q.pop_front();
      have = 1'b1;
    end
    sched_chan_strobe_valid = have;
    sched_chan_strobe = '0;
    if (have) begin
      sched_chan_strobe.carrier = CarrierW'(ev.carrier);
      sched_chan_strobe.gain = GainW'(ev.gain);
      sched_chan_strobe.boundary = ev.boundary[0];
      sched_chan_strobe.frame = FrameW'(ev.frame);
      sched_chan_strobe.slot = SlotW'(ev.frame % 8);
    end
  endtask

  // Each antenna offers its next sample once its own nominal time has come and holds it until
  // it is taken. Antenna 0 stops at the end of its segment, so no set of the next segment can
  // be joined before a reset, until the burst before a soft reset offers it the discarded
  // sets. The others may run into the next segment's samples.
  task automatic drive_sources();
    int nominal;
    int seg;
    int limit;
    int index;

    seg = cur_seg;
    nominal = 0;
    for (int ant = 0; ant < int'(NumAnt); ant++) begin
      if (fire_flag[ant]) begin
        src_index[ant]++;
        src_valid[ant] = 1'b0;
        fire_flag[ant] = 1'b0;
      end
      limit = seg_base[seg] + seg_cfg[seg].num_samples;
      if (seg + 1 < num_segments && (ant != 0 || burst)) begin
        limit = seg_base[seg+1];
      end
      if (seg + 1 < num_segments && ant != 0) begin
        limit += seg_cfg[seg+1].num_samples;
      end
      index = src_index[ant];
      if (index < input_q.size()) begin
        nominal = seg_start_cycle + (index - seg_base[seg]) * seg_cfg[seg].period +
            jitter_of(ant, index - seg_base[seg], seg_cfg[seg].jitter) + delay_q[index][ant];
      end
      if (!src_valid[ant] && index < limit && cycle >= nominal) begin
        src_valid[ant] = 1'b1;
      end
      ant_chan_valid[ant] = src_valid[ant];
      ant_chan_data[ant]  = src_valid[ant] ? input_q[index][ant] : '0;
    end
  endtask

  task automatic stop_sources();
    for (int ant = 0; ant < int'(NumAnt); ant++) begin
      if (fire_flag[ant]) begin
        src_index[ant]++;
      end
      src_valid[ant] = 1'b0;
      ant_chan_valid[ant] = 1'b0;
      fire_flag[ant] = 1'b0;
    end
  endtask

  // Words of a segment still due when rst_n cuts it must belong to frames finished less
  // than the latency bound before the reset.
  task automatic purge_segment(input int seg);
    while (expect_q.size() != 0 && expect_q[0].seg == seg) begin
      check(accept_cycle.exists(seg) && accept_cycle[seg].exists(expect_q[0].frame
            ) && reset_cycle - accept_cycle[seg][expect_q[0].frame] < latency_bound, $sformatf(
            "segment %0d frame %0d carrier %0d lost before the reset",
            seg,
            expect_q[0].frame,
            expect_q[0].carrier
            ));
      void'(expect_q.pop_front());
    end
  endtask

  function automatic bit segment_words_done(input int seg);
    return expect_q.size() == 0 || expect_q[0].seg != seg;
  endfunction

  function automatic bit leads_ready(input int seg);
    for (int ant = 1; ant < int'(NumAnt); ant++) begin
      if (src_index[ant] < seg_base[seg+1]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit proto_differs(input int seg);
    if (!proto_loaded) begin
      return 1'b1;
    end
    for (int k = 0; k < 768; k++) begin
      if (proto_set[seg][k] != current_proto[k]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Start the segment in this cycle. After rst_n every source starts again with the
  // segment's first sample, and after a soft reset each goes on where it stopped.
  task automatic begin_segment(input int seg, input bit restart);
    cur_seg = seg;
    running = 1'b1;
    seg_start_cycle = int'(cycle);
    if (restart) begin
      for (int ant = 0; ant < int'(NumAnt); ant++) begin
        src_index[ant] = seg_base[seg];
        src_valid[ant] = 1'b0;
        fire_flag[ant] = 1'b0;
      end
    end
    first_interval = cycle;
    first_pending = 1'b1;
    mon_seg = -1;
    trigger_q.delete();
    queue_frame_events(seg, 0);
    phase = PH_RUN;
  endtask

  task automatic next_segment();
    int seg;
    seg = cur_seg + 1;
    if (seg >= num_segments) begin
      phase = PH_FINISH;
      phase_count = 0;
      return;
    end
    unique case (seg_cfg[seg].kind)
      KIND_RESET: begin
        if (proto_differs(seg)) begin
          $fatal(1, "segment %0d changes the prototype across rst_n", seg);
        end
        phase = PH_TAIL;
        phase_count = 0;
      end
      KIND_CLEAR: begin
        phase = PH_SETTLE;
        phase_count = 0;
      end
      default: $fatal(1, "segment %0d has kind %0d", seg, seg_cfg[seg].kind);
    endcase
  endtask

  always @(negedge clk) begin
    int seg;

    regs_chan_proto_wr_en = 1'b0;
    seg = cur_seg;

    unique case (phase)
      PH_RESET: begin
        phase_count++;
        if (phase_count >= ResetCycles) begin
          rst_n = 1'b1;
          phase = (early_frames > 0 && !proto_loaded) ? PH_EARLY : PH_PROTO;
          phase_count = 0;
          proto_index = 0;
          proto_target = seg;
          if (early_enable > 0) begin
            regs_chan_settings[0].enable = 1'b1;
          end
        end
      end

      // Frames before the prototype is written. The bins are unknown and no carrier is enabled,
      // so no word may carry a known sample yet. With +early_enable carrier 0 is enabled, and
      // the reorder checker must then refuse its unknown bins.
      PH_EARLY: begin
        for (int ant = 0; ant < int'(NumAnt); ant++) begin
          if (fire_flag[ant]) begin
            src_index[ant]++;
            fire_flag[ant] = 1'b0;
          end
          ant_chan_valid[ant] = 1'b1;
          ant_chan_data[ant]  = input_q[src_index[ant]%input_q.size()][ant];
        end
        if (mon_joined >= early_frames * FrameLen) begin
          stop_sources();
          phase = PH_EARLY_WAIT;
          phase_count = 0;
        end
      end

      PH_EARLY_WAIT: begin
        phase_count++;
        if (phase_count >= 2 * SpecFrameCycles) begin
          $display("early: %0d samples taken and %0d words out before the prototype was written",
                   mon_joined, early_words);
          check(early_words > 0, "no carrier word before the prototype was written");
          regs_chan_settings = '0;
          total_accepted = 0;
          first_accept_cycle = -1;
          trigger_q.delete();
          accept_cycle.delete();
          phase = PH_PROTO;
        end
      end

      PH_PROTO: begin
        regs_chan_proto_wr_en = 1'b1;
        regs_chan_proto_wr_addr = ProtoAddrW'(proto_index);
        regs_chan_proto_wr_data = ProtoW'(proto_set[proto_target][proto_index]);
        current_proto[proto_index] = proto_set[proto_target][proto_index];
        proto_index++;
        if (proto_index == 768) begin
          proto_loaded = 1'b1;
          proto_index = 0;
          phase = PH_READBACK;
        end
      end

      PH_READBACK: begin
        // address k in this cycle, data of address k - 1 visible now
        if (proto_index > 0) begin
          if (proto_index <= 768) begin
            check(chan_regs_proto_rd_data == ProtoW'(current_proto[proto_index-1]), $sformatf(
                  "prototype %0d reads back %0d", proto_index - 1, $signed(chan_regs_proto_rd_data)
                  ));
          end else begin
            check(chan_regs_proto_rd_data == '0, "unmapped prototype address reads non-zero");
          end
        end
        regs_chan_proto_rd_addr = ProtoAddrW'(proto_index < 768 ? proto_index : 768 + proto_index % 8);
        proto_index++;
        if (proto_index > 772) begin
          if (proto_target == seg) begin
            rst_n = 1'b0;
            phase = PH_REARM;
            phase_count = 0;
          end else begin
            phase = PH_CLEAR;
            phase_count = 0;
            apply_settings(seg + 1);
            regs_dp_clear = 1'b1;
          end
        end
      end

      PH_REARM: begin
        phase_count++;
        if (phase_count >= ResetCycles) begin
          apply_settings(seg);
          rst_n = 1'b1;
          begin_segment(seg, 1'b1);
        end
      end

      PH_RUN: begin
        while (trigger_q.size() != 0) begin
          queue_frame_events(seg, trigger_q.pop_front());
        end
        if (mon_joined == seg_cfg[seg].num_samples && mon_seg == seg) begin
          next_segment();
        end
      end

      // Every sample of the segment is joined before the soft reset. Once the other antennas
      // have accepted the discarded sets, antenna 0 offers them back to back, the last in the
      // cycle of the register write, and the drain rises in the cycle after.
      PH_SETTLE: begin
        while (trigger_q.size() != 0) begin
          queue_frame_events(seg, trigger_q.pop_front());
        end
        phase_count++;
        if (phase_count == SettleCycles) begin
          check(chan_sched_input_count == TimestampW'(seg_cfg[seg].num_samples), $sformatf(
                "segment %0d: %0d samples joined before the soft reset, expected %0d",
                seg,
                chan_sched_input_count,
                seg_cfg[seg].num_samples
                ));
        end
        if (write_seen) begin
          write_seen = 1'b0;
          burst = 1'b0;
          regs_dp_drain = 1'b1;
          phase = PH_DRAIN;
          phase_count = 0;
        end else if (phase_count >= SettleCycles && !burst) begin
          if (leads_ready(seg)) begin
            burst = 1'b1;
          end else if (phase_count > SettleCycles + DrainTimeout) begin
            check(1'b0, $sformatf(
                  "segment %0d: antennas never accepted the sets before the soft reset", seg));
            burst = 1'b1;
          end
        end
      end

      PH_TAIL: begin
        if (phase_count >= seg_cfg[seg].tail) begin
          rst_n = 1'b0;
          reset_cycle = cycle;
          stop_sources();
          running = 1'b0;
          purge_segment(seg);
          early_q.delete();
          edge_sched.delete();
          phase = PH_REARM;
          phase_count = 0;
          cur_seg = seg + 1;
        end
        phase_count++;
      end

      // As the register block, the clear waits for the output and for the join to go idle.
      PH_DRAIN: begin
        phase_count++;
        if ((segment_words_done(seg) && chan_regs_join_idle) || phase_count > DrainTimeout) begin
          check(segment_words_done(seg), $sformatf("segment %0d words missing after drain", seg));
          check(chan_regs_join_idle, $sformatf("segment %0d: join not idle after drain", seg));
          check(
              chan_sched_input_count == TimestampW'(
                seg_cfg[seg].num_samples + seg_cfg[seg+1].discard),
              $sformatf(
              "segment %0d: %0d samples joined at the clear, expected %0d and %0d discarded",
              seg,
              chan_sched_input_count,
              seg_cfg[seg].num_samples,
              seg_cfg[seg+1].discard
              ));
          while (!segment_words_done(
              seg
          )) begin
            void'(expect_q.pop_front());
          end
          early_q.delete();
          edge_sched.delete();
          running = 1'b0;
          if (proto_differs(seg + 1)) begin
            phase = PH_PROTO;
            proto_index = 0;
            proto_target = seg + 1;
          end else begin
            phase = PH_CLEAR;
            phase_count = 0;
            apply_settings(seg + 1);
            regs_dp_clear = 1'b1;
          end
        end
      end

      PH_CLEAR: begin
        phase_count++;
        if (phase_count >= 2) begin
          regs_dp_clear = 1'b0;
          regs_dp_drain = 1'b0;
          begin_segment(seg + 1, 1'b0);
        end
      end

      PH_FINISH: begin
        phase_count++;
        if (segment_words_done(seg) || phase_count > DrainTimeout) begin
          check(expect_q.size() == 0, $sformatf("%0d words missing at the end", expect_q.size()));
          phase = PH_IDLE;
          phase_count = 0;
        end
      end

      PH_IDLE: begin
        phase_count++;
        if (phase_count >= EndIdle) begin
          check(chan_sched_input_count == TimestampW'(seg_cfg[seg].num_samples), $sformatf(
                "%0d samples joined at the end, expected %0d",
                chan_sched_input_count,
                seg_cfg[seg].num_samples
                ));
          running = 1'b0;
          phase   = PH_DONE;
        end
      end

      default: ;
    endcase

    if (phase == PH_RUN || phase == PH_SETTLE || phase == PH_TAIL || phase == PH_DRAIN ||
        phase == PH_FINISH || phase == PH_IDLE) begin
      if (phase == PH_RUN || phase == PH_SETTLE || phase == PH_DRAIN || phase == PH_FINISH ||
          phase == PH_IDLE) begin
        drive_sources();
      end else begin
        stop_sources();
      end
      if (phase == PH_SETTLE && burst && src_valid[0] && src_index[0] == seg_base[seg+1] - 1) begin
        write_pending = 1'b1;
      end
      drive_strobe();
    end else begin
      sched_chan_strobe_valid = 1'b0;
    end
  end

  // MAIN
  initial begin
    if (!$value$plusargs("casedir=%s", casedir)) begin
      casedir = ".";
    end
    load_case();
    if (!$value$plusargs("early_frames=%d", early_frames)) begin
      early_frames = 0;
    end
    if (!$value$plusargs("early_enable=%d", early_enable)) begin
      early_enable = 0;
    end

    checks = 0;
    errors = 0;
    cycle = 0;
    cur_seg = 0;
    mon_seg = 0;
    mon_joined = 0;
    running = 1'b0;
    for (int ant = 0; ant < int'(NumAnt); ant++) begin
      fire_flag[ant] = 1'b0;
      src_index[ant] = 0;
      src_valid[ant] = 1'b0;
    end
    first_pending = 1'b0;
    write_pending = 1'b0;
    write_seen = 1'b0;
    burst = 1'b0;
    split_cycles = 0;
    max_lead = 0;
    kept_samples = 0;
    first_accept_cycle = -1;
    total_accepted = 0;
    proto_loaded = 1'b0;
    for (int c = 0; c < int'(NumCarriers); c++) begin
      tone_power[c] = 0.0;
      tone_count[c] = 0;
    end

    rst_n = 1'b0;
    regs_dp_clear = 1'b0;
    regs_dp_drain = 1'b0;
    ant_chan_valid = '0;
    ant_chan_data = '0;
    regs_chan_proto_wr_en = 1'b0;
    regs_chan_proto_wr_addr = '0;
    regs_chan_proto_wr_data = '0;
    regs_chan_proto_rd_addr = '0;
    regs_chan_settings = '0;
    sched_chan_strobe_valid = 1'b0;
    sched_chan_strobe = '0;
    phase = PH_RESET;
    phase_count = 0;

    wait (phase == PH_DONE);
    report();
    $finish;
  end

  task automatic report();
    real tone_db;
    real leak_db;
    real worst_leak;
    real worst_image;
    real rate;

    foreach (report_lines[index]) begin
      $write("prototype %s", report_lines[index]);
    end
    if (tone_mode) begin
      tone_db = -1000.0;
      worst_leak = -1000.0;
      worst_image = -1000.0;
      for (int c = 0; c < int'(NumCarriers); c++) begin
        if (tone_kind[c] < 0 || tone_count[c] == 0) begin
          continue;
        end
        // input-referred level: output power less the carrier's gain of g / 2 dB
        leak_db = 10.0 * $log10(tone_power[c] / real'(tone_count[c]) + 1.0e-3) -
            real'(tone_gain[c]) / 2.0;
        if (tone_kind[c] == 1) begin
          tone_db = (leak_db > tone_db) ? leak_db : tone_db;
        end else if (tone_kind[c] == 2) begin
          worst_image = (leak_db > worst_image) ? leak_db : worst_image;
        end else begin
          worst_leak = (leak_db > worst_leak) ? leak_db : worst_leak;
        end
      end
      $display("tones: empty bins %.1f dB and mirror bins %.1f dB below the tones",
               tone_db - worst_leak, tone_db - worst_image);
      check(tone_db - worst_leak >= 85.0 && tone_db - worst_image >= 85.0,
            "empty or mirror bins less than 85 dB below the tones");
    end
    if (total_accepted > 1) begin
      rate = real'(last_accept_cycle - first_accept_cycle) / real'(total_accepted - 1);
      $display("input: %0d samples, %.2f cycles per sample, frame latency up to %0d cycles",
               total_accepted, rate, max_latency);
      if (seg_cfg[0].period == 0) begin
        check(rate * 8.0 <= real'(SpecPeriodX8) / 2.0,
              "burst input rate below twice the specified rate");
      end
    end
    $display("words: %0d checked, %0d clipped", words_seen, clipped_seen);
    $display(
        "handshake: %0d cycles with a full FIFO, antennas up to %0d samples apart, %0d samples kept over soft resets",
        split_cycles, max_lead, kept_samples);
    foreach (seg_cfg[seg]) begin
      if (seg_cfg[seg].skew != 0) begin
        check(split_cycles > 0 && (NumAnt == 1 || max_lead == FifoDepth),
              "skewed sources never filled a FIFO while another antenna lagged by its depth");
        break;
      end
    end
    if (errors == 0 && checks > 0 && words_seen > 0) begin
      $display("TEST PASSED %0d checks, %0d words", checks, words_seen);
    end else begin
      $display("TEST FAILED %0d errors in %0d checks", errors, checks);
    end
  endtask

endmodule
