// Per-carrier TDMA frame model: quarter-symbol position, commits, window openings and strobes.
module pyr_sched_frame
  import pyr_pkg::*;
  import pyr_sched_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  regs_dp_clear,
    input  logic                                                  regs_dp_drain,
    // RESAMPLED STREAM
    input  logic                                                  resamp_sched_valid,
    input  logic              [   CarrierW-1:0]                   resamp_sched_carrier,
    // SETTINGS AND COMMITS
    input  global_config_t                                        regs_sched_cfg,
    input  sched_config_t                                         config_q,
    input  carrier_settings_t [NumCarriers-1:0]                   regs_sched_active,
    input  carrier_settings_t [NumCarriers-1:0]                   regs_sched_shadow,
    input  logic              [NumCarriers-1:0]                   regs_sched_commit_pending,
    output logic                                                  sched_regs_commit_take,
    output logic              [   CarrierW-1:0]                   sched_regs_commit_carrier,
    output logic              [NumCarriers-1:0][FrameW+SlotW-1:0] sched_regs_frame_now,
    // EVENTS OF ONE WORD
    output logic                                                  frame_win_valid_s6,
    output logic              [   CarrierW-1:0]                   frame_win_carrier_s6,
    output open_request_t                                         frame_win_open_s6,
    output strobe_set_t                                           frame_win_strobe_s6,
    output logic                                                  frame_win_take_s6,
    output logic              [   CarrierW-1:0]                   frame_win_take_carrier_s6,
    output logic              [      SkipW-1:0]                   frame_win_skip_s6,
    output logic                                                  frame_win_stall_s6,
    // INPUT STALLS
    output logic                                                  sched_regs_stall,
    output logic                                                  sched_regs_stalled
);

  // HELPERS
  function automatic logic [QsymW-1:0] fold_offset(input logic [QsymW-1:0] offset);
    return (offset >= QsymW'(QsymPerFrame)) ? offset - QsymW'(QsymPerFrame) : offset;
  endfunction

  function automatic logic [QsymW-1:0] sub_frame(input logic [QsymW-1:0] a,
                                                 input logic [QsymW-1:0] b);
    logic [QsymW:0] diff;
    diff = {1'b0, a} - {1'b0, b};
    return diff[QsymW] ? QsymW'(diff + (QsymW + 1)'(QsymPerFrame)) : diff[QsymW-1:0];
  endfunction

  function automatic logic [QsymW-1:0] add_frame(input logic [QsymW-1:0] a,
                                                 input logic [QsymSlotW-1:0] b);
    logic [QsymW:0] sum;
    sum = {1'b0, a} + (QsymW + 1)'(b);
    return (sum >= (QsymW + 1)'(QsymPerFrame)) ? QsymW'(sum - (QsymW + 1)'(QsymPerFrame))
                                                 : sum[QsymW-1:0];
  endfunction

  // A word covers quarter symbols q and q + 1. Point 625 s is covered exactly (q = 625 s)
  // or from half a sample before it (q = 625 s - 1).
  function automatic point_t match_point(input logic [QsymW-1:0] q);
    point_t point;
    point = '0;
    for (int unsigned s = 0; s < SlotsPerFrame; s++) begin
      if (q == QsymW'(s * QsymPerSlot)) begin
        point.hit  = 1'b1;
        point.slot = SlotW'(s);
        point.half = 1'b0;
      end
      if (q == ((s == 0) ? QsymLast : QsymW'(s * QsymPerSlot - 1))) begin
        point.hit  = 1'b1;
        point.slot = SlotW'(s);
        point.half = 1'b1;
      end
    end
    return point;
  endfunction

  function automatic logic [SlotW-1:0] slot_of(input logic [QsymW-1:0] position);
    logic [SlotW-1:0] slot;
    slot = '0;
    for (int unsigned s = 1; s < SlotsPerFrame; s++) begin
      if (position >= QsymW'(s * QsymPerSlot - 1)) begin
        slot = SlotW'(s);
      end
    end
    return (position == QsymLast) ? '0 : slot;
  endfunction

  // S1 INPUT AND STREAM PHASE
  logic                valid_s1;
  logic [CarrierW-1:0] carrier_s1;
  logic [   QsymW-1:0] phase_q          [NumCarriers];
  logic [   QsymW-1:0] phase_s1;
  logic [   QsymW-1:0] offset_active_s1;
  logic [   QsymW-1:0] offset_shadow_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (regs_dp_clear) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= resamp_sched_valid && (resamp_sched_carrier < CarrierW'(NumCarriers));
    end
  end

  always_ff @(posedge clk) begin
    if (resamp_sched_valid) begin
      carrier_s1 <= resamp_sched_carrier;
    end
  end

  // Per-carrier reads are decoded over the 35 carriers, so that every carrier number has a
  // defined value. The same holds for every stage below.
  logic [QsymW-1:0] offset_active_raw_s1;
  logic [QsymW-1:0] offset_shadow_raw_s1;

  always_comb begin
    phase_s1             = '0;
    offset_active_raw_s1 = '0;
    offset_shadow_raw_s1 = '0;
    for (int unsigned c = 0; c < NumCarriers; c++) begin
      if (carrier_s1 == CarrierW'(c)) begin
        phase_s1             = phase_q[c];
        offset_active_raw_s1 = regs_sched_active[c].frame_offset;
        offset_shadow_raw_s1 = regs_sched_shadow[c].frame_offset;
      end
    end
  end

  assign offset_active_s1 = fold_offset(offset_active_raw_s1);
  assign offset_shadow_s1 = fold_offset(offset_shadow_raw_s1);

  // The stream phase counts quarter symbols of each carrier's resampled stream, two per word.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < NumCarriers; c++) begin
        phase_q[c] <= '0;
      end
    end else if (regs_dp_clear) begin
      for (int unsigned c = 0; c < NumCarriers; c++) begin
        phase_q[c] <= '0;
      end
    end else if (valid_s1) begin
      phase_q[carrier_s1] <= (phase_s1 == QsymLastWord) ? '0 : phase_s1 + QsymWordStep;
    end
  end

  // IDLE CARRIERS
  // The channelizer sends no words for a carrier it has switched off, so a commit for such a
  // carrier cannot wait for a frame position. A carrier without a word for a whole tick period
  // counts as idle.
  localparam int unsigned TickW = 11;

  logic [      TickW-1:0] tick_q;
  logic                   tick;
  logic [NumCarriers-1:0] recent_q;
  logic [NumCarriers-1:0] idle_q;

  assign tick = (tick_q == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q   <= '0;
      recent_q <= '0;
      idle_q   <= '1;
    end else if (regs_dp_clear) begin
      tick_q   <= '0;
      recent_q <= '0;
      idle_q   <= '1;
    end else begin
      tick_q <= tick_q + 1'b1;
      if (tick) begin
        recent_q <= '0;
        idle_q   <= ~recent_q;
      end
      if (valid_s1) begin
        recent_q[carrier_s1] <= 1'b1;
        idle_q[carrier_s1]   <= 1'b0;
      end
    end
  end

  // INPUT STALLS
  // A stall is a run of StallCycles cycles without a word of any carrier, once a word has come
  // since the last reset and outside the drain of a soft reset. The word that ends it and the
  // next word of every other carrier are their carriers' first words after the stall.
  localparam int unsigned StallCycles = 2048;
  localparam int unsigned GapW = $clog2(StallCycles) + 1;

  logic [       GapW-1:0] gap_q;
  logic                   armed_q;
  logic                   stalled_q;
  logic [NumCarriers-1:0] after_stall_q;
  logic                   stall_detect;
  logic                   after_stall_s1;
  logic                   after_stall_pending;

  assign stall_detect = armed_q && !regs_dp_drain && !valid_s1 && (gap_q == GapW'(StallCycles - 1));

  always_comb begin
    after_stall_pending = 1'b0;
    for (int unsigned c = 0; c < NumCarriers; c++) begin
      if (carrier_s1 == CarrierW'(c)) begin
        after_stall_pending = after_stall_q[c];
      end
    end
  end

  assign after_stall_s1 = stalled_q || after_stall_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q            <= '0;
      armed_q          <= 1'b0;
      stalled_q        <= 1'b0;
      after_stall_q    <= '0;
      sched_regs_stall <= 1'b0;
    end else if (regs_dp_clear) begin
      gap_q            <= '0;
      armed_q          <= 1'b0;
      stalled_q        <= 1'b0;
      after_stall_q    <= '0;
      sched_regs_stall <= 1'b0;
    end else begin
      sched_regs_stall <= stall_detect;
      if (valid_s1) begin
        gap_q <= '0;
      end else if (gap_q != GapW'(StallCycles)) begin
        gap_q <= gap_q + 1'b1;
      end
      if (regs_dp_drain) begin
        armed_q <= 1'b0;
      end else if (valid_s1) begin
        armed_q <= 1'b1;
      end
      if (stall_detect) begin
        stalled_q <= 1'b1;
      end else if (valid_s1) begin
        stalled_q <= 1'b0;
      end
      if (valid_s1 && stalled_q) begin
        for (int unsigned c = 0; c < NumCarriers; c++) begin
          after_stall_q[c] <= (carrier_s1 != CarrierW'(c));
        end
      end else if (valid_s1) begin
        after_stall_q[carrier_s1] <= 1'b0;
      end
    end
  end

  assign sched_regs_stalled = stalled_q;

  // S2 FRAME POSITIONS
  logic                valid_s2;
  logic [CarrierW-1:0] carrier_s2;
  logic [   QsymW-1:0] phase_s2;
  logic [   QsymW-1:0] offset_active_s2;
  logic [   QsymW-1:0] offset_shadow_s2;
  logic [   QsymW-1:0] offset_delta;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (regs_dp_clear) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  logic after_stall_s2;

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      after_stall_s2   <= after_stall_s1;
      carrier_s2       <= carrier_s1;
      phase_s2         <= phase_s1;
      offset_active_s2 <= offset_active_s1;
      offset_shadow_s2 <= offset_shadow_s1;
    end
  end

  assign offset_delta = sub_frame(offset_active_s2, offset_shadow_s2);

  // S3 POSITIONS UNDER BOTH OFFSETS
  logic                valid_s3;
  logic [CarrierW-1:0] carrier_s3;
  logic [   QsymW-1:0] position_active_s3;
  logic [   QsymW-1:0] position_shadow_s3;
  logic                ahead_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else if (regs_dp_clear) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  // The shadow timing is ahead when its frame starts up to half a frame earlier in the stream.
  logic after_stall_s3;

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      after_stall_s3     <= after_stall_s2;
      carrier_s3         <= carrier_s2;
      position_active_s3 <= sub_frame(phase_s2, offset_active_s2);
      position_shadow_s3 <= sub_frame(phase_s2, offset_shadow_s2);
      ahead_s3           <= (offset_delta != '0) && (offset_delta < QsymHalfFrame);
    end
  end

  // S4 POINT POSITIONS
  typedef struct packed {
    logic [QsymW-1:0] decision;
    logic [QsymW-1:0] window;
    logic [QsymW-1:0] chan;
    logic [QsymW-1:0] nco;
    logic [QsymW-1:0] resamp;
    logic             wrap;
    logic             decision_zone;  // from D - 1 to the quarter symbol before the last
    logic [SlotW-1:0] word_slot;
  } point_position_t;

  function automatic point_position_t point_positions(input logic [QsymW-1:0] position);
    point_position_t result;
    result.decision = add_frame(position, config_q.decision_lead);
    result.window = add_frame(position, config_q.pre_qsym);
    result.chan = add_frame(position, config_q.chan_lead);
    result.nco = add_frame(position, config_q.nco_lead);
    result.resamp = add_frame(position, config_q.resamp_lead);
    result.wrap = (position == '0) || (position == QsymLast);
    result.decision_zone = ({1'b0, position} + (QsymW + 1)'(config_q.decision_lead)
                            >= (QsymW + 1)'(QsymPerFrame - 1)) && (position != QsymLast);
    result.word_slot = slot_of(position);
    return result;
  endfunction

  logic                           valid_s4;
  logic            [CarrierW-1:0] carrier_s4;
  point_position_t                positions_active_s4;
  point_position_t                positions_shadow_s4;
  logic                           ahead_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else if (regs_dp_clear) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  logic after_stall_s4;

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      after_stall_s4      <= after_stall_s3;
      carrier_s4          <= carrier_s3;
      positions_active_s4 <= point_positions(position_active_s3);
      positions_shadow_s4 <= point_positions(position_shadow_s3);
      ahead_s4            <= ahead_s3;
    end
  end

  // S5 POINT MATCHES AND SETTINGS
  function automatic word_points_t word_points(input point_position_t positions);
    word_points_t result;
    result.decision      = (positions.decision == '0) || (positions.decision == QsymLast);
    result.decision_zone = positions.decision_zone;
    result.window_zone   = slot_of(positions.window);
    result.chan_zone     = slot_of(positions.chan);
    result.nco_zone      = slot_of(positions.nco);
    result.resamp_zone   = slot_of(positions.resamp);
    result.wrap          = positions.wrap;
    result.word_slot     = positions.word_slot;
    result.window        = match_point(positions.window);
    result.chan          = match_point(positions.chan);
    result.nco           = match_point(positions.nco);
    result.resamp        = match_point(positions.resamp);
    return result;
  endfunction

  logic                             valid_s5;
  logic              [CarrierW-1:0] carrier_s5;
  word_points_t                     points_active_s5;
  word_points_t                     points_shadow_s5;
  logic                             ahead_s5;
  logic                             pending_s5;
  carrier_settings_t                active_s5;
  carrier_settings_t                shadow_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else if (regs_dp_clear) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  logic              pending_s4;
  carrier_settings_t active_s4;
  carrier_settings_t shadow_s4;

  always_comb begin
    pending_s4 = 1'b0;
    active_s4  = '0;
    shadow_s4  = '0;
    for (int unsigned c = 0; c < NumCarriers; c++) begin
      if (carrier_s4 == CarrierW'(c)) begin
        pending_s4 = regs_sched_commit_pending[c];
        active_s4  = regs_sched_active[c];
        shadow_s4  = regs_sched_shadow[c];
      end
    end
  end

  logic after_stall_s5;

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      after_stall_s5   <= after_stall_s4;
      carrier_s5       <= carrier_s4;
      points_active_s5 <= word_points(positions_active_s4);
      points_shadow_s5 <= word_points(positions_shadow_s4);
      ahead_s5         <= ahead_s4;
      pending_s5       <= pending_s4;
      active_s5        <= active_s4;
      shadow_s5        <= shadow_s4;
    end
  end

  // S5 CARRIER STATE
  logic                             decided_q     [NumCarriers];
  logic [     SlotW-1:0]            next_slot_q   [NumCarriers];
  logic [    FrameW-1:0]            frame_next_q  [NumCarriers];
  logic                             strobe_sync_q [NumCarriers];  // strobes follow strobe_next
  logic [NumStrobes-1:0][SlotW-1:0] strobe_next_q [NumCarriers];  // chan, nco, resamp
  logic                             decided_x;
  logic [     SlotW-1:0]            next_slot_x;
  logic [    FrameW-1:0]            frame_next_x;
  logic                             strobe_sync_x;
  logic [NumStrobes-1:0][SlotW-1:0] strobe_next_x;

  always_comb begin
    decided_x     = 1'b0;
    next_slot_x   = '0;
    frame_next_x  = '0;
    strobe_sync_x = 1'b0;
    strobe_next_x = '0;
    for (int unsigned c = 0; c < NumCarriers; c++) begin
      if (carrier_s5 == CarrierW'(c)) begin
        decided_x     = decided_q[c];
        next_slot_x   = next_slot_q[c];
        frame_next_x  = frame_next_q[c];
        strobe_sync_x = strobe_sync_q[c];
        strobe_next_x = strobe_next_q[c];
      end
    end
  end

  // A take changes the active offset only from the cycle after the register block copies the
  // shadow set. Younger words of the same carrier were placed with the old offset, so they are
  // placed again from their shadow positions.
  logic [TakeHistory-1:0]               take_history_valid_q;
  logic [TakeHistory-1:0][CarrierW-1:0] take_history_carrier_q;
  logic                                 stale;

  always_comb begin
    stale = 1'b0;
    for (int unsigned i = 0; i < TakeHistory; i++) begin
      if (take_history_valid_q[i] && (take_history_carrier_q[i] == carrier_s5)) begin
        stale = 1'b1;
      end
    end
  end

  // S5 DECISION
  logic                                             pending;
  word_points_t                                     points_base;
  carrier_settings_t                                settings_base;
  logic                                             normal_decision;
  logic                                             early_decision;
  logic                                             decide;
  logic                                             take;
  word_points_t                                     points;
  carrier_settings_t                                settings;
  logic              [       FrameW-1:0]            frame_base;
  logic              [       FrameW-1:0]            frame_now;
  logic              [        SlotW-1:0]            slot_after;
  logic                                             decided_after;
  logic                                             event_here;
  logic                                             open;
  logic                                             open_due;
  logic                                             late_due;
  logic              [       FrameW-1:0]            open_frame;
  logic              [SlotsPerFrame-1:0]            skip_mask;
  logic              [        SkipW-1:0]            skip_due;
  logic                                             windows_allowed;
  window_geometry_t                                 open_geometry;
  strobe_set_t                                      strobe;
  logic              [   NumStrobes-1:0]            strobe_sent;
  logic              [   NumStrobes-1:0][SlotW-1:0] strobe_next_after;
  logic              [   NumStrobes-1:0][SlotW-1:0] strobe_point_slot;

  assign pending = pending_s5 && !stale;
  assign points_base = stale ? points_shadow_s5 : points_active_s5;
  assign settings_base = stale ? shadow_s5 : active_s5;

  // A commit is decided at the slot 0 decision point of the active timing. A pending commit that
  // moves the frame earlier is decided at its own decision point, which comes first.
  assign normal_decision = !decided_x
                         && (points_base.decision || (strobe_sync_x && points_base.decision_zone));
  assign early_decision = pending && ahead_s5 && !decided_x && points_shadow_s5.decision;
  assign decide = valid_s5 && (normal_decision || early_decision);
  assign take = valid_s5 && (early_decision || (normal_decision && pending && !ahead_s5));

  assign points = take ? points_shadow_s5 : points_base;
  assign settings = take ? shadow_s5 : settings_base;
  assign frame_base = (take && shadow_s5.frame_load) ? shadow_s5.frame_number : frame_next_x;
  assign frame_now = points.wrap ? frame_base : frame_base - 1'b1;
  assign slot_after = decide ? '0 : next_slot_x;
  assign decided_after = decided_x || decide;

  // WINDOW OPENING
  assign windows_allowed = regs_sched_cfg.enable && !regs_dp_drain;
  assign event_here = valid_s5 && (points.window_zone == slot_after)
                    && ((slot_after != '0) || decided_after);
  assign open = event_here && points.window.hit && (points.window.slot == slot_after);
  assign open_due = windows_allowed && settings.enable && settings.slot_mask[slot_after]
                  && (open_geometry.length != '0);
  assign late_due = event_here && !open && open_due;
  assign open_frame = ((slot_after == '0) && !points.wrap) ? frame_base : frame_now;
  assign open_geometry = points.window.half ? config_q.geometry_odd : config_q.geometry_even;

  // Windows still due in the frame that an early decision leaves behind
  always_comb begin
    skip_mask = '0;
    for (int unsigned s = 1; s < SlotsPerFrame; s++) begin
      skip_mask[s] = decide && (next_slot_x != '0) && (SlotW'(s) >= next_slot_x);
    end
    skip_due = SkipW'(late_due);
    if (windows_allowed && settings_base.enable) begin
      for (int unsigned s = 1; s < SlotsPerFrame; s++) begin
        skip_due = skip_due + SkipW'(skip_mask[s] && settings_base.slot_mask[s]);
      end
    end
  end

  // STROBES
  // Strobes of each kind follow one another in slot order once the carrier has made a decision,
  // so a frame move never repeats one. An early decision sends the strobes still owed for the
  // slot whose window opened last, and skips those of later slots, whose windows are skipped.
  logic [SlotW-1:0] last_slot;
  logic             strobe_sync_after;

  assign last_slot = next_slot_x - 1'b1;
  assign strobe_sync_after = strobe_sync_x || decide;

  always_comb begin
    point_t             point_of[NumStrobes];
    logic   [SlotW-1:0] zone_of [NumStrobes];
    point_of[0] = points.chan;
    point_of[1] = points.nco;
    point_of[2] = points.resamp;
    zone_of[0] = points.chan_zone;
    zone_of[1] = points.nco_zone;
    zone_of[2] = points.resamp_zone;
    strobe = '0;
    for (int unsigned k = 0; k < NumStrobes; k++) begin
      strobe_event_t event_k;
      logic          owed;
      strobe_next_after[k] = decide ? '0 : strobe_next_x[k];
      strobe_point_slot[k] = strobe_sync_after ? zone_of[k] : point_of[k].slot;
      owed = decide && strobe_sync_x && (strobe_next_x[k] == last_slot);
      strobe_sent[k] = valid_s5 && (strobe_sync_after ? (zone_of[k] == strobe_next_after[k])
                                                      : point_of[k].hit);
      event_k = '0;
      if (strobe_sent[k]) begin
        event_k.valid = 1'b1;
        event_k.slot  = strobe_point_slot[k];
        event_k.frame = ((strobe_point_slot[k] == '0) && !points.wrap) ? frame_base : frame_now;
      end else if (valid_s5 && owed) begin
        event_k.valid = 1'b1;
        event_k.slot  = last_slot;
        event_k.frame = frame_next_x - 1'b1;
      end
      case (k)
        0: strobe.chan = event_k;
        1: strobe.nco = event_k;
        default: strobe.resamp = event_k;
      endcase
    end
  end

  // IDLE TAKE
  // A commit for a disabled, idle carrier is taken at once, one carrier a cycle, in a cycle
  // without a take by a word. The carrier then waits for its next decision point.
  logic [NumCarriers-1:0] idle_candidate;
  logic                   idle_take;
  logic [   CarrierW-1:0] idle_carrier;

  always_comb begin
    for (int unsigned c = 0; c < NumCarriers; c++) begin
      logic taken_recently;
      taken_recently = 1'b0;
      for (int unsigned i = 0; i < TakeHistory; i++) begin
        if (take_history_valid_q[i] && (take_history_carrier_q[i] == CarrierW'(c))) begin
          taken_recently = 1'b1;
        end
      end
      idle_candidate[c] = regs_sched_commit_pending[c] && !regs_sched_active[c].enable
                        && idle_q[c] && !taken_recently
                        && !(valid_s5 && (carrier_s5 == CarrierW'(c)));
    end
    idle_carrier = '0;
    for (int c = NumCarriers - 1; c >= 0; c--) begin
      if (idle_candidate[c]) begin
        idle_carrier = CarrierW'(c);
      end
    end
    idle_take = (idle_candidate != '0) && !take;
  end

  carrier_settings_t idle_shadow;

  always_comb begin
    idle_shadow = '0;
    for (int unsigned c = 0; c < NumCarriers; c++) begin
      if (idle_carrier == CarrierW'(c)) begin
        idle_shadow = regs_sched_shadow[c];
      end
    end
  end

  // CARRIER STATE UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < NumCarriers; c++) begin
        decided_q[c]            <= 1'b0;
        next_slot_q[c]          <= '0;
        frame_next_q[c]         <= '0;
        strobe_sync_q[c]        <= 1'b0;
        strobe_next_q[c]        <= '0;
        sched_regs_frame_now[c] <= '0;
      end
    end else if (regs_dp_clear) begin
      for (int unsigned c = 0; c < NumCarriers; c++) begin
        decided_q[c]            <= 1'b0;
        next_slot_q[c]          <= '0;
        frame_next_q[c]         <= regs_sched_active[c].frame_number;
        strobe_sync_q[c]        <= 1'b0;
        strobe_next_q[c]        <= '0;
        sched_regs_frame_now[c] <= '0;
      end
    end else begin
      if (valid_s5) begin
        decided_q[carrier_s5]            <= points.wrap ? 1'b0 : decided_after;
        next_slot_q[carrier_s5]          <= event_here ? slot_after + 1'b1 : slot_after;
        frame_next_q[carrier_s5]         <= points.wrap ? frame_base + 1'b1 : frame_base;
        sched_regs_frame_now[carrier_s5] <= {frame_now, points.word_slot};
        strobe_sync_q[carrier_s5]        <= strobe_sync_after;
        for (int unsigned k = 0; k < NumStrobes; k++) begin
          strobe_next_q[carrier_s5][k] <= strobe_sent[k] ? strobe_point_slot[k] + 1'b1
                                                         : strobe_next_after[k];
        end
      end
      if (idle_take) begin
        decided_q[idle_carrier]     <= 1'b0;
        next_slot_q[idle_carrier]   <= '0;
        strobe_sync_q[idle_carrier] <= 1'b0;
        if (idle_shadow.frame_load) begin
          frame_next_q[idle_carrier] <= idle_shadow.frame_number;
        end
      end
    end
  end

  // TAKE HISTORY AND COMMIT OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_history_valid_q      <= '0;
      take_history_carrier_q    <= '0;
      sched_regs_commit_take    <= 1'b0;
      sched_regs_commit_carrier <= '0;
    end else if (regs_dp_clear) begin
      take_history_valid_q      <= '0;
      take_history_carrier_q    <= '0;
      sched_regs_commit_take    <= 1'b0;
      sched_regs_commit_carrier <= '0;
    end else begin
      take_history_valid_q      <= {take_history_valid_q[TakeHistory-2:0], take || idle_take};
      take_history_carrier_q[0] <= take ? carrier_s5 : idle_carrier;
      for (int unsigned i = 1; i < TakeHistory; i++) begin
        take_history_carrier_q[i] <= take_history_carrier_q[i-1];
      end
      sched_regs_commit_take    <= take || idle_take;
      sched_regs_commit_carrier <= take ? carrier_s5 : (idle_take ? idle_carrier : '0);
    end
  end

  // S6 OUTPUT
  open_request_t open_request;

  always_comb begin
    open_request = '0;
    open_request.valid = open;
    open_request.due = open_due;
    open_request.slot = slot_after;
    open_request.frame = open_frame;
    open_request.half_sample = points.window.half;
    open_request.geometry = open_geometry;
    open_request.ring = settings.ring;
    open_request.table_bank = regs_sched_cfg.table_bank;
    open_request.num_taps    = regs_sched_cfg.table_bank ? regs_sched_cfg.num_taps_bank1
                                                         : regs_sched_cfg.num_taps_bank0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_win_valid_s6  <= 1'b0;
      frame_win_open_s6   <= '0;
      frame_win_strobe_s6 <= '0;
      frame_win_take_s6   <= 1'b0;
      frame_win_skip_s6   <= '0;
      frame_win_stall_s6  <= 1'b0;
    end else if (regs_dp_clear) begin
      frame_win_valid_s6  <= 1'b0;
      frame_win_open_s6   <= '0;
      frame_win_strobe_s6 <= '0;
      frame_win_take_s6   <= 1'b0;
      frame_win_skip_s6   <= '0;
      frame_win_stall_s6  <= 1'b0;
    end else begin
      frame_win_valid_s6  <= valid_s5;
      frame_win_open_s6   <= open_request;
      frame_win_strobe_s6 <= strobe;
      frame_win_take_s6   <= take || idle_take;
      frame_win_skip_s6   <= skip_due;
      frame_win_stall_s6  <= valid_s5 && after_stall_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      frame_win_carrier_s6 <= carrier_s5;
    end
    if (take || idle_take) begin
      frame_win_take_carrier_s6 <= take ? carrier_s5 : idle_carrier;
    end
  end

  // Settings fields and points read by other units
  logic unused_fields;
  assign unused_fields = ^{regs_sched_cfg, settings, points, idle_shadow};

endmodule
