// Carrier recovery: per-carrier NCO derotation and a second-order frequency loop.
module pyr_nco
  import pyr_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          regs_dp_clear,
    input  carrier_settings_t [NumCarriers-1:0]           regs_nco_settings,
    input  logic                                          chan_nco_valid,
    input  carrier_word_t                                 chan_nco_word,
    input  logic                                          sched_nco_strobe_valid,
    input  guard_strobe_t                                 sched_nco_strobe,
    input  logic                                          est_nco_freq_valid,
    input  freq_estimate_t                                est_nco_freq,
    output logic                                          nco_resamp_valid,
    output carrier_word_t                                 nco_resamp_word,
    output logic              [NumCarriers-1:0][NcoW-1:0] nco_freq_now,
    output logic                                          nco_regs_late
);

  localparam int unsigned PhaseW = 13;  // table phase, 2 pi / 8192 steps
  localparam int unsigned TrigW = 16;
  localparam int unsigned ShiftW = 4;

  if (NumAnt != 1 && NumAnt != 4) begin : g_bad_num_ant
    $fatal(1, "pyr_nco: NumAnt must be 1 or 4");
  end

  function automatic logic [NcoW-1:0] shift_arith(input logic [NcoW-1:0] value,
                                                  input logic [ShiftW-1:0] amount);
    return $unsigned($signed(value) >>> amount);
  endfunction

  typedef struct packed {
    logic [FrameTagW-1:0] frame_tag;
    logic [CarrierW-1:0]  carrier;
    logic                 clipped;
  } word_tag_t;

  // Loop settings in force, taken at boundaries
  typedef struct packed {
    logic                  enable;
    logic [BinW-1:0]       bin;
    logic [ShiftW-1:0]     acq_kp_shift;
    logic [LoopCountW-1:0] acq_count;
    logic [ShiftW-1:0]     kp_shift;
    logic [ShiftW-1:0]     ki_shift;
  } loop_setting_t;

  // PER-CARRIER STATE
  logic [NumCarriers-1:0][  NcoW-1:0] phase_q;
  logic [NumCarriers-1:0][  NcoW-1:0] word_q;  // frequency word in force
  logic [NumCarriers-1:0][  NcoW-1:0] loop_freq_q;  // loop correction
  logic [NumCarriers-1:0][  NcoW-1:0] loop_rate_q;  // loop integrator
  loop_setting_t [NumCarriers-1:0]            loop_setting_q;
  loop_setting_t [NumCarriers-1:0]            loop_setting_in;  // from the active settings
  logic [NumCarriers-1:0][LoopCountW-1:0]     loop_count_q;  // estimates since the last restart

  assign nco_freq_now = word_q;

  for (genvar c = 0; c < NumCarriers; c++) begin : g_setting
    assign loop_setting_in[c].enable       = regs_nco_settings[c].enable;
    assign loop_setting_in[c].bin          = regs_nco_settings[c].bin;
    assign loop_setting_in[c].acq_kp_shift = regs_nco_settings[c].loop_acq_kp_shift;
    assign loop_setting_in[c].acq_count    = regs_nco_settings[c].loop_acq_count;
    assign loop_setting_in[c].kp_shift     = regs_nco_settings[c].loop_kp_shift;
    assign loop_setting_in[c].ki_shift     = regs_nco_settings[c].loop_ki_shift;
  end

  // ========================================================================
  // DEROTATION PATH
  // ========================================================================

  // S1: INPUT REGISTER
  logic                        valid_s1;
  word_tag_t                   tag_s1;
  logic      [NumCarriers-1:0] select_s1;  // one-hot carrier
  iq_t       [     NumAnt-1:0] sample_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (regs_dp_clear) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= chan_nco_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (chan_nco_valid) begin
      tag_s1.carrier <= chan_nco_word.carrier;
      for (int unsigned c = 0; c < NumCarriers; c++) begin
        select_s1[c] <= (chan_nco_word.carrier == CarrierW'(c));
      end
      tag_s1.clipped <= chan_nco_word.clipped;
      tag_s1.frame_tag <= chan_nco_word.frame_tag;
      sample_s1      <= chan_nco_word.sample[NumAnt-1:0];
    end
  end

  // S2: PHASE READ AND ADVANCE
  // The word is derotated by the phase before the advance, so the first word
  // after reset sees phase 0 and a frequency change never moves the phase.
  logic [  NcoW-1:0] phase_now;
  logic [  NcoW-1:0] phase_next;
  iq_t  [NumAnt-1:0] sample_s2;
  logic [PhaseW-1:0] phase_s2;

  // The carrier is decoded into a one-hot select as it enters, which keeps the
  // decode out of this read-modify-write cycle.
  logic [  NcoW-1:0] word_now;

  always_comb begin
    phase_now = '0;
    word_now  = '0;
    for (int unsigned c = 0; c < NumCarriers; c++) begin
      phase_now |= select_s1[c] ? phase_q[c] : '0;
      word_now |= select_s1[c] ? word_q[c] : '0;
    end
  end

  assign phase_next = phase_now + word_now;

  for (genvar c = 0; c < NumCarriers; c++) begin : g_phase
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        phase_q[c] <= '0;
      end else if (regs_dp_clear) begin
        phase_q[c] <= '0;
      end else if (valid_s1 && select_s1[c]) begin
        phase_q[c] <= phase_next;
      end
    end
  end

  // S2 TO S8: VALID AND TAG PIPELINE
  localparam int unsigned LastStage = 8;

  logic      [LastStage:2] valid_sn;
  word_tag_t               tag_sn   [LastStage:2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_sn <= '0;
    end else if (regs_dp_clear) begin
      valid_sn <= '0;
    end else begin
      valid_sn <= {valid_sn[LastStage-1:2], valid_s1};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      tag_sn[2] <= tag_s1;
    end
  end

  for (genvar s = 3; s <= LastStage; s++) begin : g_tag
    always_ff @(posedge clk) begin
      if (valid_sn[s-1]) begin
        tag_sn[s] <= tag_sn[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      phase_s2  <= phase_now[NcoW-1-:PhaseW];
      sample_s2 <= sample_s1;
    end
  end

  // S3 TO S5: COSINE AND SINE
  logic signed [TrigW-1:0] cos_s5;
  logic signed [TrigW-1:0] sin_s5;

  pyr_nco_sincos u_sincos (
      .clk    (clk),
      .load_s3(valid_sn[2]),
      .load_s4(valid_sn[3]),
      .load_s5(valid_sn[4]),
      .phase  (phase_s2),
      .cos_s5 (cos_s5),
      .sin_s5 (sin_s5)
  );

  // Samples wait for the table.
  iq_t [NumAnt-1:0] sample_s3;
  iq_t [NumAnt-1:0] sample_s4;
  iq_t [NumAnt-1:0] sample_s5;

  always_ff @(posedge clk) begin
    if (valid_sn[2]) begin
      sample_s3 <= sample_s2;
    end
    if (valid_sn[3]) begin
      sample_s4 <= sample_s3;
    end
    if (valid_sn[4]) begin
      sample_s5 <= sample_s4;
    end
  end

  // S6 TO S8: DEROTATION
  ant_iq_t sample_s8;

  for (genvar a = 0; a < MaxAnt; a++) begin : g_ant
    if (a < NumAnt) begin : g_used
      pyr_nco_derot u_derot (
          .clk      (clk),
          .load_s6  (valid_sn[5]),
          .load_s7  (valid_sn[6]),
          .load_s8  (valid_sn[7]),
          .sample_s5(sample_s5[a]),
          .cos_s5   (cos_s5),
          .sin_s5   (sin_s5),
          .sample_s8(sample_s8[a])
      );
    end else begin : g_absent
      assign sample_s8[a] = '0;
    end
  end

  assign nco_resamp_valid        = valid_sn[LastStage];
  assign nco_resamp_word.frame_tag = tag_sn[LastStage].frame_tag;
  assign nco_resamp_word.carrier = tag_sn[LastStage].carrier;
  assign nco_resamp_word.clipped = tag_sn[LastStage].clipped;
  assign nco_resamp_word.sample  = sample_s8;

  // ========================================================================
  // FREQUENCY LOOP
  // ========================================================================

  // ESTIMATE HOLD
  logic                apply_valid_a;
  logic [CarrierW-1:0] apply_carrier_a;
  logic                apply_boundary_a;
  logic                apply_hit_a;
  logic [    NcoW-1:0] apply_error_a;

  pyr_loop_hold #(
      .ErrW(NcoW)
  ) u_hold (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (regs_dp_clear),
      .strobe_valid   (sched_nco_strobe_valid),
      .strobe_carrier (sched_nco_strobe.carrier),
      .strobe_index   ({sched_nco_strobe.frame, sched_nco_strobe.slot}),
      .strobe_boundary(sched_nco_strobe.boundary),
      .est_valid      (est_nco_freq_valid),
      .est_carrier    (est_nco_freq.carrier),
      .est_index      ({est_nco_freq.frame, est_nco_freq.slot}),
      .est_error      ($unsigned(est_nco_freq.error)),
      .apply_valid    (apply_valid_a),
      .apply_carrier  (apply_carrier_a),
      .apply_boundary (apply_boundary_a),
      .apply_hit      (apply_hit_a),
      .apply_error    (apply_error_a),
      .late           (nco_regs_late)
  );

  // A: STATE READ, SETTINGS AT A BOUNDARY, GEAR, GAIN SHIFTS
  // A shift of 0 turns its term off, because a gain of 1 would oscillate with the
  // loop's one-burst delay. The rounding bit is the last bit shifted out.
  logic          [      NcoW-1:0] base_a;
  loop_setting_t                  setting_a;
  logic          [    ShiftW-1:0] kp_shift_a;
  logic          [    ShiftW-1:0] ki_shift_a;
  logic          [    ShiftW-1:0] acq_shift_a;
  logic          [      NcoW-1:0] kp_partial;
  logic          [      NcoW-1:0] ki_partial;
  logic          [      NcoW-1:0] acq_partial;

  // Per-carrier reads are decoded over the 35 carriers, so every carrier number has a
  // defined value.
  carrier_settings_t                  settings_a;
  loop_setting_t                      setting_in_a;
  loop_setting_t                      setting_state_a;
  logic              [LoopCountW-1:0] count_state_a;
  logic              [      NcoW-1:0] rate_a;
  logic              [      NcoW-1:0] freq_a;
  logic              [      NcoW-1:0] word_a;

  always_comb begin
    settings_a      = '0;
    setting_in_a    = '0;
    setting_state_a = '0;
    count_state_a   = '0;
    rate_a          = '0;
    freq_a          = '0;
    word_a          = '0;
    for (int unsigned c = 0; c < NumCarriers; c++) begin
      if (apply_carrier_a == CarrierW'(c)) begin
        settings_a      = regs_nco_settings[c];
        setting_in_a    = loop_setting_in[c];
        setting_state_a = loop_setting_q[c];
        count_state_a   = loop_count_q[c];
        rate_a          = loop_rate_q[c];
        freq_a          = loop_freq_q[c];
        word_a          = word_q[c];
      end
    end
  end

  assign base_a    = settings_a.nco_freq;
  assign setting_a = apply_boundary_a ? setting_in_a : setting_state_a;

  // GEAR
  // W - F is the base word in force, so no copy of it is kept. A retune (bin or enable)
  // starts the loop again from the new base. Any other change of the base or the gains
  // restarts the acquisition count only.
  logic                  retune_a;
  logic                  restart_a;
  logic [LoopCountW-1:0] count_a;
  logic                  acquire_a;
  logic [LoopCountW-1:0] count_next_a;

  assign retune_a = apply_boundary_a &&
      ({setting_a.enable, setting_a.bin} != {setting_state_a.enable, setting_state_a.bin});
  assign restart_a = apply_boundary_a && (retune_a || (setting_a != setting_state_a) ||
                                          (base_a != word_a - freq_a));
  assign count_a = restart_a ? '0 : count_state_a;
  assign acquire_a = count_a < setting_a.acq_count;
  assign count_next_a = (apply_hit_a && (count_a != '1)) ? count_a + 1'b1 : count_a;

  assign kp_shift_a  = setting_a.kp_shift;
  assign ki_shift_a  = setting_a.ki_shift;
  assign acq_shift_a = setting_a.acq_kp_shift;
  assign kp_partial  = shift_arith(apply_error_a, kp_shift_a - 1'b1);
  assign ki_partial  = shift_arith(apply_error_a, ki_shift_a - 1'b1);
  assign acq_partial = shift_arith(apply_error_a, acq_shift_a - 1'b1);

  logic [    NcoW-1:0] kp_term_a;
  logic                kp_round_a;
  logic [    NcoW-1:0] ki_term_a;
  logic                ki_round_a;
  logic [    NcoW-1:0] acq_term_a;
  logic                acq_round_a;

  assign kp_term_a   = (kp_shift_a == '0) ? '0 : shift_arith(kp_partial, ShiftW'(1));
  assign kp_round_a  = (kp_shift_a != '0) && kp_partial[0];
  assign ki_term_a   = (ki_shift_a == '0) ? '0 : shift_arith(ki_partial, ShiftW'(1));
  assign ki_round_a  = (ki_shift_a != '0) && ki_partial[0];
  assign acq_term_a  = (acq_shift_a == '0) ? '0 : shift_arith(acq_partial, ShiftW'(1));
  assign acq_round_a = (acq_shift_a != '0) && acq_partial[0];

  logic                  valid_b;
  logic [  CarrierW-1:0] carrier_b;
  logic                  boundary_b;
  logic                  hit_b;
  logic [      NcoW-1:0] kp_term_b;
  logic                  kp_round_b;
  logic [      NcoW-1:0] ki_term_b;
  logic                  ki_round_b;
  logic [      NcoW-1:0] rate_b;
  logic [      NcoW-1:0] freq_b;
  logic [      NcoW-1:0] word_b;
  logic [      NcoW-1:0] base_b;
  logic [LoopCountW-1:0] count_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b <= 1'b0;
    end else if (regs_dp_clear) begin
      valid_b <= 1'b0;
    end else begin
      valid_b <= apply_valid_a;
    end
  end

  // The integrator is held during acquisition.
  always_ff @(posedge clk) begin
    if (apply_valid_a) begin
      carrier_b  <= apply_carrier_a;
      boundary_b <= apply_boundary_a;
      hit_b      <= apply_hit_a;
      kp_term_b  <= acquire_a ? acq_term_a : kp_term_a;
      kp_round_b <= acquire_a ? acq_round_a : kp_round_a;
      ki_term_b  <= acquire_a ? '0 : ki_term_a;
      ki_round_b <= !acquire_a && ki_round_a;
      rate_b     <= retune_a ? '0 : rate_a;
      freq_b     <= retune_a ? '0 : freq_a;
      word_b     <= word_a;
      base_b     <= base_a;
      count_b    <= count_next_a;
    end
  end

  // B: INTEGRATOR
  logic [    NcoW-1:0] rate_new;
  logic                valid_c;
  logic [CarrierW-1:0] carrier_c;
  logic                boundary_c;
  logic                hit_c;
  logic [    NcoW-1:0] kp_step_c;
  logic [    NcoW-1:0] rate_c;
  logic [    NcoW-1:0] freq_c;
  logic [    NcoW-1:0] word_c;
  logic [    NcoW-1:0] base_c;

  assign rate_new = hit_b ? rate_b + ki_term_b + NcoW'(ki_round_b) : rate_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c <= 1'b0;
    end else if (regs_dp_clear) begin
      valid_c <= 1'b0;
    end else begin
      valid_c <= valid_b;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_b) begin
      carrier_c  <= carrier_b;
      boundary_c <= boundary_b;
      hit_c      <= hit_b;
      kp_step_c  <= kp_term_b + NcoW'(kp_round_b);
      rate_c     <= rate_new;
      freq_c     <= freq_b;
      word_c     <= word_b;
      base_c     <= base_b;
    end
  end

  // C: FREQUENCY
  // The word in force moves by the same step as the loop frequency, so no base
  // word is kept. A boundary rebuilds it from the new setting in D.
  logic [    NcoW-1:0] step_c;
  logic                valid_d;
  logic [CarrierW-1:0] carrier_d;
  logic                boundary_d;
  logic [    NcoW-1:0] freq_d;
  logic [    NcoW-1:0] word_d;
  logic [    NcoW-1:0] base_d;

  assign step_c = hit_c ? kp_step_c + rate_c : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d <= 1'b0;
    end else if (regs_dp_clear) begin
      valid_d <= 1'b0;
    end else begin
      valid_d <= valid_c;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c) begin
      carrier_d  <= carrier_c;
      boundary_d <= boundary_c;
      freq_d     <= freq_c + step_c;
      word_d     <= word_c + step_c;
      base_d     <= base_c;
    end
  end

  // D: WORD IN FORCE
  logic [NcoW-1:0] word_new;

  assign word_new = boundary_d ? base_d + freq_d : word_d;

  // STATE WRITES
  // Every strobe writes the rate and the count back, so a retune without an estimate
  // still clears the integrator.
  for (genvar c = 0; c < NumCarriers; c++) begin : g_loop
    logic at_a;
    logic at_b;
    logic at_d;

    assign at_a = apply_valid_a && apply_boundary_a && apply_carrier_a == CarrierW'(c);
    assign at_b = valid_b && carrier_b == CarrierW'(c);
    assign at_d = valid_d && carrier_d == CarrierW'(c);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        loop_setting_q[c] <= '0;
      end else if (regs_dp_clear || at_a) begin
        loop_setting_q[c] <= loop_setting_in[c];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        loop_rate_q[c]  <= '0;
        loop_count_q[c] <= '0;
      end else if (regs_dp_clear) begin
        loop_rate_q[c]  <= '0;
        loop_count_q[c] <= '0;
      end else if (at_b) begin
        loop_rate_q[c]  <= rate_new;
        loop_count_q[c] <= count_b;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        loop_freq_q[c] <= '0;
        word_q[c]      <= '0;
      end else if (regs_dp_clear) begin
        loop_freq_q[c] <= '0;
        word_q[c]      <= regs_nco_settings[c].nco_freq;
      end else if (at_d) begin
        loop_freq_q[c] <= freq_d;
        word_q[c]      <= word_new;
      end
    end
  end

  // UNUSED FIELDS
  logic unused_fields;

  if (NumAnt < MaxAnt) begin : g_unused_antennas
    logic unused_antennas;

    assign unused_antennas = ^chan_nco_word.sample[MaxAnt-1:NumAnt];
  end

  assign unused_fields = ^{sched_nco_strobe.gain, regs_nco_settings, settings_a};

endmodule
