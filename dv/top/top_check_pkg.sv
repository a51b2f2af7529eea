// Record checks shared by the MON1 and MON4 top-level testbenches.
package top_check_pkg;

  // LIMITS
  localparam int NumCarriers = 35;
  localparam int SlotsPerFrame = 8;
  localparam int FrameMask = 32'h003F_FFFF;
  localparam int HeaderBytes = 64;

  // TOLERANCES
  // From the specification, records against the reference model. A record in step
  // with the model is exact in sync and SNR, and held to the CORDIC's bound in
  // freq_error and MON4 C/I, which the model sends per record. The rest cover a
  // record whose samples differ from the model's after a loop estimate differed.
  localparam int TimingTol = 16;  // 1/256 sample, correlator roundings of a differing sample
  localparam int TimingTolWide = 64;  // other gain, clipping or a flat peak below the loop quality
  localparam int RatesTimingTol = 128;
  localparam longint FreqTol = 64'd429_497;  // 40 Hz in NCO words, angle noise of a differing sample
  localparam int FreqTolSnr = 15 * 64;
  localparam int GainTol = 1;  // the AGC's own decibel table
  localparam int TrainingTol = 2;  // marginal decisions of the double-precision equalizer
  localparam int ClipTol = 3;  // strobes a sample apart at either end of the slot
  localparam int TimestampTol = 96;  // input samples, another timing estimate moves the first sample
  localparam int TimestampStepTol = 40;  // across bank frames
  localparam int SnrTol = 64;  // 1/64 dB
  localparam int SnrClean = 20 * 64;  // above this the samples' roundings set the figure
  localparam int EvmTol = 128;  // double-precision prefilter and equalizer, symbol power from the slices
  localparam int NoiseTol = 32;  // one T/2 phase's residual from about 21 observations
  localparam int SnrSteers = 6 * 64;  // SYNC.loop_quality at its reset value
  localparam int EvmBroken = -10 * 64;  // EVM of a burst the equalizer has lost
  localparam int CirTol = 64;  // on top of the SNR rule, for the small cross terms
  localparam int CirHigh = 30 * 64;
  localparam int OrderTol = 64;  // input samples between window closes
  localparam real BerSigmas = 3.0;  // on F m errors, F from the model at 0.3 dB less SINR
  localparam real RatesTarget = 0.995;

  // RECORD FLAGS AND LOOSE CHECKS
  localparam int FlagNoBurst = 0;
  localparam int FlagAmbiguous = 1;
  localparam int FlagClipped = 2;
  localparam int FlagSettingsChanged = 3;
  localparam int FlagLoopsUpdated = 4;
  localparam int FlagLowQuality = 5;
  localparam int FlagStall = 6;
  localparam int LooseDetect = 1;
  localparam int LooseNoBurst = 2;
  localparam int LooseAmbiguous = 4;
  localparam int LooseQuality = 8;
  localparam int LooseClip = 16;
  localparam int LoosePower = 32;

  localparam longint NoEstimate = 64'h7FFF_FFFF_FFFF_FFFF;  // timing without a frequency estimate

  // CHECK ACCOUNTING
  longint unsigned cycle = 0;  // counted by the testbench
  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic longint abs_of(input longint value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic longint signed32(input longint value);
    logic [31:0] word;
    word = value[31:0];
    return longint'($signed(word));
  endfunction

  // CASE SETTINGS
  bit dump = 1'b0;  // print every record
  bit zero_errors = 1'b1;  // a burst the model decodes perfectly must be perfect
  bit rates = 1'b0;  // count timing and modulation against the truth
  int ambiguous_ppm = -1;  // most ambiguous flags per million bursts sent, -1 unchecked
  int error_ppm = -1;  // most bit errors per million bits of bursts detected as sent, -1 unchecked
  int burst_errors = -1;  // most wrong hard bits in one burst detected as sent, -1 unchecked
  int detected_ppm = -1;  // least bursts detected as sent per million sent, -1 unchecked
  int timing_shift = 2;
  int ramp_max = 4;
  int guard_point = 616;
  int window_pre = 20;  // symbols
  int window_len = 188;  // symbols

  // EXPECTED RECORDS
  // Fields that depend on the window start, for the model's start and for every
  // other start that comes close to it.
  class measured_set;
    int timing_low;  // timings of the lags near the window's strongest
    int timing_high;
    int snr;
    int cir;
    int noise;
    int evm;
    int training_errors;
    longint freq_error;
    int model_errors;  // against the transmitted bits, -1 without them
  endclass

  class expected_record;
    int segment;
    bit required;
    int carrier;
    int frame;
    int slot;
    int g;
    int length;
    int num_taps;
    int tsc;
    int modulation;
    int ring;
    int flags;
    int gain;
    int clip_count;
    longint seq_number;
    longint timestamp;
    longint nco_freq;
    int timing;
    int phase;
    int power;
    int power_tol;
    int soft_bits;
    longint close_sample;
    int loose;
    bit truth;
    int truth_modulation;
    int truth_tsc;
    int truth_timing;
    measured_set sets[$];
    int soft_values[$];
    string hard_bits;
    string truth_bits;
    bit exact;  // sync and channel estimate from the units' integer arithmetic
    longint freq_tol;  // CORDIC bound on freq_error, NCO words
    int cir_tol;  // 1/64 dB
    int noise_tol;
    bit seen;
    bit dropped;  // on a full, stopped or disabled ring
    int ring_index;  // place in its ring's order
  endclass

  expected_record expected[$];

  // One segment's "R" lines from an open file
  task automatic read_records(input int fd, input int segment);
    int got;
    string tag;
    longint field[28];
    int value;
    expected_record rec;
    while (!$feof(
        fd
    )) begin
      got = $fscanf(fd, "%s", tag);
      if (got != 1) break;
      if (tag == "E" && expected.size() != 0) begin
        rec = expected[$];
        got = $fscanf(fd, "%d %d %d %d", value, rec.freq_tol, rec.cir_tol, rec.noise_tol);
        if (got != 4) check(1'b0, "expected records: exact line unreadable");
        rec.exact = value != 0;
        continue;
      end
      if (tag != "R") begin
        check(1'b0, $sformatf("expected records: tag %s", tag));
        break;
      end
      for (int k = 0; k < 28; k++) begin
        got = $fscanf(fd, "%d", field[k]);
        if (got != 1) check(1'b0, $sformatf("expected records: field %0d unreadable", k));
      end
      rec = new();
      rec.segment = segment;
      rec.required = field[0] != 0;
      rec.carrier = int'(field[1]);
      rec.frame = int'(field[2]);
      rec.slot = int'(field[3]);
      rec.g = int'(field[4]);
      rec.length = int'(field[5]);
      rec.num_taps = int'(field[6]);
      rec.tsc = int'(field[7]);
      rec.modulation = int'(field[8]);
      rec.ring = int'(field[9]);
      rec.flags = int'(field[10]);
      rec.gain = int'(field[11]);
      rec.clip_count = int'(field[12]);
      rec.seq_number = field[13];
      rec.timestamp = field[14];
      rec.nco_freq = field[15];
      rec.phase = int'(field[16]);
      rec.timing = int'(field[17]);
      rec.power = int'(field[18]);
      rec.power_tol = int'(field[19]);
      rec.soft_bits = int'(field[20]);
      rec.close_sample = field[21];
      rec.loose = int'(field[22]);
      rec.truth = field[23] != 0;
      rec.truth_modulation = int'(field[24]);
      rec.truth_tsc = int'(field[25]);
      rec.truth_timing = int'(field[26]);
      for (int k = 0; k < int'(field[27]); k++) begin
        measured_set set;
        set = new();
        got = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d",
            set.timing_low,
            set.timing_high,
            set.snr,
            set.cir,
            set.noise,
            set.evm,
            set.training_errors,
            set.freq_error,
            set.model_errors
        );
        if (got != 9) check(1'b0, "expected records: measurement set unreadable");
        rec.sets.push_back(set);
      end
      if (rec.soft_bits == 0) begin
        got = $fscanf(fd, "%s", tag);
      end else begin
        for (int k = 0; k < rec.soft_bits; k++) begin
          got = $fscanf(fd, "%d", value);
          rec.soft_values.push_back(value);
        end
      end
      got = $fscanf(fd, "%s", rec.hard_bits);
      got = $fscanf(fd, "%s", rec.truth_bits);
      expected.push_back(rec);
    end
  endtask

  // LOOP STATE
  class carrier_state;
    int last_g;
    longint last_timestamp;
    longint last_model_timestamp;
    longint phase;
    longint offset;
    longint rate;
    int count;  // estimates taken since the loop last restarted
    int pending_g[$];
    longint pending_timing[$];
    longint pending_freq[$];
    int retune_g[$];  // first slot after each commit that retunes the carrier
    bit blind;  // a record was dropped, so the loops hold estimates the testbench never saw
    bit diverged;  // a loop estimate differed from the model's, so its samples differ too
    bit last_exact;
    function new();
      last_g   = -1;
      phase    = 0;
      offset   = 0;
      rate     = 0;
      count    = 0;
      blind    = 1'b0;
      diverged = 1'b0;
      last_exact = 1'b0;
    endfunction
  endclass

  // round(x / 2^k) as carrier recovery and the resampler take it, floor(x / 2^k + 1/2)
  function automatic longint round_shift(input longint value, input int shift);
    return (value >>> shift) + ((value >>> (shift - 1)) & 1);
  endfunction

  // A commit that changes the enable bit or the bin restarts the frequency loop from
  // SET_NCO at the first slot of its frame. Estimates due before that slot are lost
  // with the old loop, and later ones go to the new loop.
  function automatic void retune(input carrier_state cs);
    int first;
    first = cs.retune_g.pop_front();
    while (cs.pending_g.size() != 0 && cs.pending_g[0] + 2 < first) begin
      void'(cs.pending_g.pop_front());
      cs.phase += cs.pending_timing.pop_front();
      void'(cs.pending_freq.pop_front());
    end
    cs.offset = 0;
    cs.rate   = 0;
    cs.count  = 0;
  endfunction

  // Frequency loop step with the fields of a SET_CTRL word. The first Na estimates
  // after a restart take the acquisition shift with the integrator held, and a shift
  // of 0 turns its term off.
  function automatic void loop_step(input logic [31:0] ctrl, input longint estimate,
                                    inout longint rate, inout longint offset, inout int count);
    int kp;
    int ki;
    if (count < int'(ctrl[7:1])) begin
      kp = int'(ctrl[31:28]);
      ki = 0;
    end else begin
      kp = int'(ctrl[23:20]);
      ki = int'(ctrl[27:24]);
    end
    if (ki != 0) rate += round_shift(estimate, ki);
    offset += ((kp != 0) ? round_shift(estimate, kp) : 0) + rate;
    offset = signed32(offset);
    rate   = signed32(rate);
    if (count < 127) count++;
  endfunction

  // Grid phase moved by one timing estimate: the rounded correction, limited to
  // the steps between the guard point and the end of the slot.
  function automatic longint ramp_of(input int timing);
    longint correction;
    longint reach;
    correction = (timing_shift == 0) ? longint'(timing) :
        round_shift(longint'(timing), timing_shift);
    reach = longint'((guard_point < 625) ? (625 - guard_point) / 2 : 0) * ((ramp_max < 64) ? ramp_max : 64);
    if (correction > reach) return reach;
    if (correction < -reach) return -reach;
    return correction;
  endfunction

  // Slots that FRAME_NOW must be past a carrier's last record once the input has
  // stopped a little after that record's window closed. A window that closes before
  // the guard strobe ending its slot leaves the carrier in that slot.
  function automatic int frame_now_lead();
    return (4 * (window_len - window_pre) > guard_point) ? 1 : 0;
  endfunction

  // FIGURES
  int records_checked = 0;
  int records_marginal_taken = 0;
  int records_placement = 0;
  int records_detection = 0;
  int records_blind = 0;  // nco_freq not checked, an earlier record of the carrier was dropped
  int records_exact = 0;  // compared field by field with the integer model
  int records_diverged = 0;  // compared by tolerance after the carrier's loops left the model's
  longint bits_compared = 0;
  longint dut_bit_errors = 0;
  longint model_bit_errors = 0;  // the model's hard decisions
  longint model_sign_errors = 0;  // the model's soft values read like the block's
  longint model_disagreements = 0;
  longint soft_sum_dut = 0;
  longint soft_sum_model = 0;
  longint soft_count = 0;
  longint worst_timing = 0;
  longint worst_freq = 0;
  longint worst_snr = 0;
  longint worst_evm = 0;
  longint worst_power = 0;
  longint worst_timestamp = 0;
  longint worst_freq_exact = 0;  // NCO words
  longint untracked = 0;  // differences that are not reported as figures
  int rates_bursts = 0;
  int rates_dut_ok = 0;
  int rates_model_ok = 0;
  int rates_model_bursts = 0;
  int rates_dut_mod = 0;
  int rates_dut_tsc = 0;
  int rates_dut_timing = 0;
  int bursts_sent = 0;  // records of a slot that held a burst
  int bursts_ambiguous = 0;
  int bursts_detected = 0;  // with the sent TSC and modulation, not flagged no burst
  longint detected_bits = 0;
  longint detected_errors = 0;
  int sent_detected = 0;  // the block's record alone, no-burst and ambiguous left out
  longint sent_bits = 0;
  longint sent_errors = 0;
  int sent_worst = -1;
  string sent_worst_at = "none";

  // FIELDS
  function automatic int field_u(input logic [7:0] bytes[], input int at, input int size);
    longint value;
    value = 0;
    for (int k = size - 1; k >= 0; k--) value = (value << 8) | longint'(bytes[at+k]);
    return int'(value);
  endfunction

  function automatic longint field_l(input logic [7:0] bytes[], input int at, input int size);
    longint value;
    value = 0;
    for (int k = size - 1; k >= 0; k--) value = (value << 8) | longint'(bytes[at+k]);
    return value;
  endfunction

  function automatic int field_s16(input logic [7:0] bytes[], input int at);
    logic [15:0] word;
    word = {bytes[at+1], bytes[at]};
    return int'($signed(word));
  endfunction

  function automatic string where_of(input logic [7:0] bytes[]);
    return $sformatf("record carrier %0d frame %0d slot %0d", field_u(bytes, 3, 1), field_u(
                     bytes, 4, 4), field_u(bytes, 8, 1));
  endfunction

  // TOLERANCE RULES
  // The frequency estimate is the angle between two half-midamble correlations,
  // and a rounding moves it in proportion to their noise amplitude: 40 Hz at
  // 15 dB and above, doubled for every 6 dB less.
  function automatic longint freq_tol(input int snr);
    if (snr >= FreqTolSnr) return FreqTol;
    return longint'(real'(FreqTol) * $pow(2.0, real'(FreqTolSnr - snr) / (6.0 * 64.0)));
  endfunction

  // 1 dB, and a quarter of every dB above 20 dB.
  function automatic longint level_tol(input int model);
    return SnrTol + ((model > SnrClean) ? (model - SnrClean) / 4 : 0);
  endfunction

  function automatic void compare_near(input string name, input longint dut, input longint model,
                                       input longint tolerance, inout longint worst,
                                       input string where);
    longint diff;
    diff = abs_of(dut - model);
    if (diff > worst) worst = diff;
    check(diff <= tolerance, $sformatf(
          "%s: %s %0d, model %0d, tolerance %0d", where, name, dut, model, tolerance));
  endfunction

  // With the model's gain and no clipping the block sees the model's own samples.
  // Below the loop quality the peak is flat enough for the correlator's roundings
  // to move the refinement by more.
  function automatic int timing_tol(input logic [7:0] bytes[], input expected_record exp,
                                    input measured_set set);
    return (field_u(bytes, 12, 1) == exp.gain && exp.clip_count == 0 && set.snr >= SnrSteers) ?
        TimingTol : TimingTolWide;
  endfunction

  function automatic bit set_matches(input logic [7:0] bytes[], input expected_record exp,
                                     input measured_set set, input longint position,
                                     input longint frequency);
    bit ok;
    int tol;
    tol = timing_tol(bytes, exp, set);
    ok = position >= set.timing_low + exp.phase - tol && position <= set.timing_high + exp.phase + tol;
    // A clipped slot's residual depends on how each rounding meets the clipping.
    if (exp.clip_count > 0) return ok;
    ok &= abs_of(field_s16(bytes, 38) - set.snr) <= level_tol(set.snr);
    // Above 30 dB the cross term is too small to hold the block to a value.
    if (set.cir > CirHigh) ok &= field_s16(bytes, 40) > CirHigh - 5 * 64;
    else ok &= abs_of(field_s16(bytes, 40) - set.cir) <= CirTol + level_tol(set.cir);
    ok &= abs_of(field_s16(bytes, 46) - set.noise) <= NoiseTol + level_tol(set.snr);
    if (set.evm < EvmBroken)
      ok &= abs_of(field_s16(bytes, 42) - set.evm) <= EvmTol + level_tol(-set.evm);
    // Below the loop quality the estimate steers nothing and is mostly noise.
    if (set.snr < SnrSteers) return ok;
    ok &= abs_of(
        signed32(frequency - signed32(exp.nco_freq) - set.freq_error)
    ) <= freq_tol(
        set.snr
    );
    ok &= abs_of(
        field_u(bytes, 13, 1) - set.training_errors
    ) <= TrainingTol + set.training_errors / 2;
    return ok;
  endfunction

  // Each field of a record that matches no start, against the model's own start.
  function automatic void report_set(input logic [7:0] bytes[], input expected_record exp,
                                     input measured_set set, input longint position,
                                     input longint frequency, input string where);
    $display("%s: burst at %0d/256 sample (loop phase %0d), model %0d (phase %0d), tolerance %0d",
             where, position, position - field_s16(bytes, 36), exp.timing + exp.phase, exp.phase,
             timing_tol(bytes, exp, set));
    $display("%s: carrier frequency %0d, model %0d (freq_error %0d, model %0d), tolerance %0d",
             where, frequency, signed32(exp.nco_freq) + set.freq_error, signed32(
             field_l(bytes, 32, 4)), set.freq_error, freq_tol(set.snr));
    $display("%s: snr %0d cir %0d noise %0d evm %0d training_errors %0d", where, field_s16(
             bytes, 38), field_s16(bytes, 40), field_s16(bytes, 46), field_s16(bytes, 42), field_u(
             bytes, 13, 1));
    $display("%s: model snr %0d cir %0d noise %0d evm %0d training_errors %0d", where, set.snr,
             set.cir, set.noise, set.evm, set.training_errors);
  endfunction

  // Sync and channel estimate fields of a record whose samples are the model's.
  // Timing, SNR and MON1 noise are exact, the frequency and the MON4 C/I are held to
  // the CORDIC's bound, and EVM and training errors keep their tolerances because
  // the prefilter and equalizer of the model are double precision.
  function automatic void check_exact(input logic [7:0] bytes[], input expected_record exp,
                                      input string where);
    measured_set set;
    longint diff;
    set = exp.sets[0];
    check(field_s16(bytes, 36) == exp.timing, $sformatf(
          "%s: timing %0d, integer model %0d", where, field_s16(bytes, 36), exp.timing));
    check(field_s16(bytes, 38) == set.snr, $sformatf(
          "%s: snr %0d, integer model %0d", where, field_s16(bytes, 38), set.snr));
    compare_near("cir", field_s16(bytes, 40), set.cir, exp.cir_tol, untracked, where);
    compare_near("noise", field_s16(bytes, 46), set.noise, exp.noise_tol, untracked, where);
    diff = signed32(field_l(bytes, 32, 4)) - set.freq_error;
    if (abs_of(diff) > worst_freq_exact) worst_freq_exact = abs_of(diff);
    check(abs_of(diff) <= exp.freq_tol, $sformatf(
          "%s: freq_error %0d, integer model %0d, CORDIC bound %0d",
          where,
          signed32(
              field_l(bytes, 32, 4)
          ),
          set.freq_error,
          exp.freq_tol
          ));
    if (set.evm < EvmBroken) begin
      compare_near("evm", field_s16(bytes, 42), set.evm, EvmTol + level_tol(-set.evm), worst_evm,
                   where);
    end
    if (set.snr >= SnrSteers) begin
      compare_near("training_errors", field_u(bytes, 13, 1), set.training_errors,
                   TrainingTol + set.training_errors / 2, untracked, where);
    end
  endfunction

  // FORMAT
  // Layout of a record as the interface defines it, whatever the model expects.
  // Returns 0 when the header is too short or names no carrier, so nothing else
  // can be checked.
  function automatic bit check_format(input logic [7:0] bytes[]);
    int length;
    int carrier;
    int frame;
    int slot;
    int tsc_mod;
    int flags;
    int soft_bits;
    string where;
    if (bytes.size() < HeaderBytes) begin
      check(1'b0, $sformatf("record of %0d bytes, shorter than its header", bytes.size()));
      return 1'b0;
    end
    length = field_u(bytes, 0, 2);
    carrier = field_u(bytes, 3, 1);
    frame = field_u(bytes, 4, 4);
    slot = field_u(bytes, 8, 1);
    tsc_mod = field_u(bytes, 10, 1);
    flags = field_u(bytes, 11, 1);
    soft_bits = field_u(bytes, 48, 2);
    where = where_of(bytes);

    check(length == bytes.size(), $sformatf("%s: length %0d, %0d bytes", where, length,
                                            bytes.size()));
    check(field_u(bytes, 2, 1) == 1, $sformatf("%s: version %0d", where, field_u(bytes, 2, 1)));
    check(carrier < NumCarriers && slot < SlotsPerFrame && (frame & ~FrameMask) == 0, $sformatf(
          "%s: carrier, frame or slot out of range", where));
    check((tsc_mod & 8'h88) == 0 && (flags & 8'h80) == 0, $sformatf(
          "%s: reserved bits of tsc_modulation 0x%02h or flags 0x%02h set", where, tsc_mod, flags));
    for (int k = 50; k < HeaderBytes; k++) begin
      if (bytes[k] != 0) begin
        check(1'b0, $sformatf("%s: reserved byte %0d is 0x%02h", where, k, bytes[k]));
        break;
      end
    end
    check(length == HeaderBytes + 16 * ((soft_bits + 15) / 16), $sformatf(
          "%s: length %0d for %0d soft bits", where, length, soft_bits));
    for (int k = HeaderBytes + soft_bits; k < bytes.size(); k++) begin
      if (bytes[k] != 0) begin
        check(1'b0, $sformatf("%s: padding byte %0d is 0x%02h", where, k, bytes[k]));
        break;
      end
    end
    for (int k = 0; k < soft_bits && HeaderBytes + k < bytes.size(); k++) begin
      if (bytes[HeaderBytes+k][7:5] != 3'b000 && bytes[HeaderBytes+k][7:5] != 3'b111) begin
        check(1'b0, $sformatf(
              "%s: soft byte %0d is 0x%02h, not a sign-extended 6-bit value",
              where,
              k,
              bytes[HeaderBytes+k]
              ));
        break;
      end
    end

    if (dump) begin
      $display(
          "DUT %s: tsc %0d mod %0d flags 0x%02h gain %0d timing %0d freq %0d nco 0x%08h snr %0d cir %0d evm %0d power %0d noise %0d ts %0d",
          where, tsc_mod & 7, (tsc_mod >> 4) & 1, flags, field_u(bytes, 12, 1), field_s16(bytes, 36),
          signed32(field_l(bytes, 32, 4)), field_l(bytes, 28, 4), field_s16(bytes, 38), field_s16(
          bytes, 40), field_s16(bytes, 42), field_s16(bytes, 44), field_s16(bytes, 46), field_l(
          bytes, 20, 8));
    end
    return carrier < NumCarriers;
  endfunction

  // SLOT NUMBER
  // Slot count of a record since the carrier's first frame, from its frame number
  function automatic int slot_count(input logic [7:0] bytes[], input logic [31:0] set_fn);
    return int'(((field_u(bytes, 4, 4) - int'(set_fn[21:0])) & FrameMask) * SlotsPerFrame +
                field_u(bytes, 8, 1));
  endfunction

  // HARD DECISIONS AGAINST THE SENT BURST
  // Scored on the block's record alone, whatever the model decided. A burst counts as
  // detected as sent when the record has its modulation and TSC and is flagged neither
  // no-burst nor ambiguous. A soft byte of 0 is a wrong bit, and a record with the
  // wrong number of soft bits has every bit wrong.
  function automatic void score_sent(input logic [7:0] bytes[], input expected_record exp);
    int flags;
    int soft_bits;
    int wrong;
    int soft_value;
    if (!exp.truth) return;
    flags = field_u(bytes, 11, 1);
    soft_bits = field_u(bytes, 48, 2);
    if (flags & ((1 << FlagNoBurst) | (1 << FlagAmbiguous))) return;
    if ((field_u(bytes, 10, 1) & 7) != exp.truth_tsc ||
        ((field_u(bytes, 10, 1) >> 4) & 1) != exp.truth_modulation)
      return;
    if (soft_bits != exp.truth_bits.len() || HeaderBytes + soft_bits > bytes.size()) begin
      wrong = exp.truth_bits.len();
    end else begin
      wrong = 0;
      for (int k = 0; k < soft_bits; k++) begin
        soft_value = int'($signed(bytes[HeaderBytes+k]));
        if (soft_value == 0 || (soft_value < 0) != (exp.truth_bits[k] == "1")) wrong++;
      end
    end
    sent_detected++;
    sent_bits += exp.truth_bits.len();
    sent_errors += wrong;
    if (wrong > sent_worst) begin
      sent_worst = wrong;
      sent_worst_at = $sformatf("%s, timing %0d/256 sample, snr %0.2f dB", where_of(bytes),
                                field_s16(bytes, 36), real'(field_s16(bytes, 38)) / 64.0);
    end
    if (burst_errors >= 0) begin
      check(wrong <= burst_errors, $sformatf(
            "%s: %0d of %0d hard bits wrong in a burst detected as sent, timing %0d, snr %0.2f dB, at most %0d allowed",
            where_of(bytes), wrong, exp.truth_bits.len(), field_s16(bytes, 36),
            real'(field_s16(bytes, 38)) / 64.0, burst_errors));
    end
  endfunction

  // FIELDS AGAINST THE MODEL
  // Every field of a matched record, in order: the exact fields, timestamp, the
  // loops rebuilt from the block's own estimates, detection, position, frequency
  // and measurements against the model's sets, flags and soft bits. ctrl and nco
  // are the carrier's SET_CTRL and SET_NCO, g its slot count.
  function automatic void check_fields(input logic [7:0] bytes[], input expected_record exp,
                                       input carrier_state cs, input int g,
                                       input logic [31:0] ctrl, input logic [31:0] nco);
    int flags;
    int soft_bits;
    int tsc;
    int modulation;
    int timing;
    longint freq_error;
    longint nco_freq;
    longint nco_expect;
    longint timestamp;
    longint diff;
    bit detection_same;
    bit burst_same;
    int matched;
    longint dut_position;
    longint dut_frequency;
    measured_set set;
    int dut_errors;
    int model_errors;
    int model_signs;
    int disagreements;
    int soft_value;
    int bit_value;
    bit exact;
    string where;

    flags = field_u(bytes, 11, 1);
    soft_bits = field_u(bytes, 48, 2);
    tsc = field_u(bytes, 10, 1) & 7;
    modulation = (field_u(bytes, 10, 1) >> 4) & 1;
    where = where_of(bytes);
    score_sent(bytes, exp);

    // EXACT FIELDS
    check(field_l(bytes, 16, 4) == exp.seq_number, $sformatf(
          "%s: sequence %0d, expected %0d", where, field_l(bytes, 16, 4), exp.seq_number));
    check(field_u(bytes, 9, 1) == exp.num_taps, $sformatf(
          "%s: num_taps %0d", where, field_u(bytes, 9, 1)));
    check(((field_u(bytes, 10, 1) >> 5) & 3) == exp.ring, $sformatf(
          "%s: ring %0d, expected %0d", where, (field_u(bytes, 10, 1) >> 5) & 3, exp.ring));
    check(((flags >> FlagSettingsChanged) & 1) == ((exp.flags >> FlagSettingsChanged) & 1),
          $sformatf(
          "%s: settings-changed flag %0d, model %0d",
          where,
          (flags >> FlagSettingsChanged) & 1,
          (exp.flags >> FlagSettingsChanged) & 1
          ));
    compare_near("gain", field_u(bytes, 12, 1), exp.gain, GainTol, untracked, where);
    if ((exp.loose & LoosePower) == 0 || field_s16(bytes, 44) != -32768) begin
      compare_near("power", field_s16(bytes, 44), exp.power, exp.power_tol, worst_power, where);
    end
    compare_near("clip_count", field_u(bytes, 14, 2), exp.clip_count, ClipTol + exp.clip_count / 16,
                 untracked, where);
    check(((flags >> FlagClipped) & 1) == (field_u(bytes, 14, 2) != 0), $sformatf(
          "%s: clipped flag %0d with clip_count %0d",
          where,
          (flags >> FlagClipped) & 1,
          field_u(
              bytes, 14, 2
          )
          ));
    check(((flags >> FlagStall) & 1) == ((exp.flags >> FlagStall) & 1), $sformatf(
          "%s: stall flag %0d, model %0d",
          where,
          (flags >> FlagStall) & 1,
          (exp.flags >> FlagStall) & 1
          ));
    if ((exp.loose & LooseClip) == 0) begin
      check(((flags >> FlagClipped) & 1) == ((exp.flags >> FlagClipped) & 1), $sformatf(
            "%s: clipped flag %0d, model %0d",
            where,
            (flags >> FlagClipped) & 1,
            (exp.flags >> FlagClipped) & 1
            ));
    end

    // The integer model sees the block's own samples while both loops have taken the
    // same estimates, the gain is the same and nothing clipped. Its sync and channel
    // estimate must then match field by field.
    exact = exp.exact && !cs.diverged && !cs.blind && field_u(bytes, 12, 1) == exp.gain &&
        exp.clip_count == 0 && field_u(bytes, 14, 2) == 0;
    if (exact) records_exact++;
    else if (exp.exact) records_diverged++;

    // TIMESTAMP
    // In step, the window's first sample comes from the model's bank frame, and both
    // name the last joined sample of that frame.
    timestamp = field_l(bytes, 20, 8);
    if (exact) begin
      diff = timestamp - exp.timestamp;
      if (abs_of(diff) > worst_timestamp) worst_timestamp = abs_of(diff);
      check(diff == 0, $sformatf(
            "%s: timestamp %0d, %0d from the last sample of the model's bank frame", where, timestamp, diff
            ));
    end else begin
      compare_near("timestamp", timestamp, exp.timestamp, TimestampTol, worst_timestamp, where);
    end
    if (cs.last_g >= 0) begin
      diff = (timestamp - cs.last_timestamp) - (exp.timestamp - cs.last_model_timestamp);
      check(abs_of(diff) <= ((exact && cs.last_exact) ? 0 : TimestampStepTol),
            $sformatf(
            "%s: timestamp step from the carrier's last record differs from the model's by %0d",
            where,
            diff
            ));
    end
    cs.last_timestamp = timestamp;
    cs.last_model_timestamp = exp.timestamp;
    cs.last_exact = exact;

    // LOOPS
    // Estimates of slot g take effect from slot g + 2. The NCO word is rebuilt from
    // the block's own estimates by the carrier recovery rule and must be exact. The
    // grid phase is rebuilt from its own timings by the resampler's rule and gives
    // the burst position that is compared with the model's.
    while (cs.retune_g.size() != 0 && cs.retune_g[0] <= g) retune(cs);
    while (cs.pending_g.size() != 0 && cs.pending_g[0] <= g - 2) begin
      void'(cs.pending_g.pop_front());
      cs.phase += cs.pending_timing.pop_front();
      diff = cs.pending_freq.pop_front();
      if (diff != NoEstimate) loop_step(ctrl, diff, cs.rate, cs.offset, cs.count);
    end
    nco_freq   = field_l(bytes, 28, 4);
    nco_expect = (signed32(longint'(nco)) + cs.offset) & 64'hFFFF_FFFF;
    if (cs.blind) begin
      nco_expect = nco_freq;
      records_blind++;
    end else begin
      check(nco_freq == nco_expect, $sformatf(
            "%s: nco_freq 0x%08h, 0x%08h from ACT_NCO and the block's own estimates",
            where,
            nco_freq,
            nco_expect
            ));
    end
    timing = field_s16(bytes, 36);
    freq_error = signed32(field_l(bytes, 32, 4));
    if ((flags >> FlagLoopsUpdated) & 1) begin
      cs.pending_g.push_back(g);
      cs.pending_timing.push_back(ramp_of(timing));
      cs.pending_freq.push_back(freq_error);
    end
    cs.last_g = g;
    if (((flags >> FlagLoopsUpdated) & 1) != ((exp.flags >> FlagLoopsUpdated) & 1)) begin
      cs.diverged = 1'b1;
    end else if (((flags >> FlagLoopsUpdated) & 1) && (ramp_of(timing) != ramp_of(exp.timing) ||
                                                      exp.sets.size() == 0 ||
                                                      freq_error != exp.sets[0].freq_error)) begin
      cs.diverged = 1'b1;
    end

    // RATES
    if (rates && exp.truth) begin
      rates_bursts++;
      if (modulation == exp.truth_modulation) rates_dut_mod++;
      if (tsc == exp.truth_tsc) rates_dut_tsc++;
      if (abs_of(longint'(timing) + cs.phase - exp.truth_timing) <= RatesTimingTol)
        rates_dut_timing++;
      if (!(flags & 1) && modulation == exp.truth_modulation && abs_of(
              longint'(timing) + cs.phase - exp.truth_timing
          ) <= RatesTimingTol) begin
        rates_dut_ok++;
      end
    end

    // SHARES AGAINST THE SENT BURSTS
    if (exp.truth) begin
      bursts_sent++;
      if ((flags >> FlagAmbiguous) & 1) bursts_ambiguous++;
    end

    // DETECTION
    detection_same = tsc == exp.tsc && modulation == exp.modulation;
    burst_same = ((flags >> FlagNoBurst) & 1) == ((exp.flags >> FlagNoBurst) & 1);
    if (exact || (exp.loose & LooseNoBurst) == 0 || burst_same) begin
      check(burst_same, $sformatf(
            "%s: no-burst flag %0d, model %0d", where, flags & 1, exp.flags & 1));
    end else begin
      records_marginal_taken++;
    end
    if (flags & (1 << FlagNoBurst)) begin
      check(soft_bits == 0, $sformatf("%s: %0d soft bits in a no-burst record", where, soft_bits));
    end
    if (!burst_same || ((exp.flags >> FlagNoBurst) & 1)) return;
    if (exact || (exp.loose & LooseDetect) == 0 || detection_same) begin
      check(detection_same, $sformatf(
            "%s: TSC %0d modulation %0d, model TSC %0d modulation %0d",
            where,
            tsc,
            modulation,
            exp.tsc,
            exp.modulation
            ));
    end else begin
      records_detection++;
    end
    check(soft_bits == (modulation ? 3 : 1) * (exp.soft_bits / (exp.modulation ? 3 : 1)), $sformatf(
          "%s: %0d soft bits for modulation %0d", where, soft_bits, modulation));
    if (!detection_same) return;
    check(soft_bits == exp.soft_bits, $sformatf(
          "%s: %0d soft bits, model %0d", where, soft_bits, exp.soft_bits));

    // POSITION, FREQUENCY AND MEASUREMENTS
    // The block may take any window start the model finds close to the best, so the
    // record must match the model's fields for one of those starts. The block's word
    // in force comes from its own loop, so a wrong nco_freq field fails only its own
    // check above.
    dut_position = longint'(timing) + cs.phase;
    dut_frequency = signed32(nco_expect) + freq_error;
    matched = -1;
    if (exact) begin
      check_exact(bytes, exp, where);
      matched = 0;
    end else foreach (exp.sets[k]) begin
      if (matched < 0 && set_matches(bytes, exp, exp.sets[k], dut_position, dut_frequency))
        matched = k;
    end
    if (matched < 0) begin
      report_set(bytes, exp, exp.sets[0], dut_position, dut_frequency, where);
      check(1'b0, $sformatf(
            "%s: no window start of the model (%0d tried) gives this record", where, exp.sets.size()
            ));
    end else begin
      if (matched > 0) records_placement++;
      set = exp.sets[matched];
      if (matched == 0 && abs_of(dut_position - exp.timing - exp.phase) > worst_timing) begin
        worst_timing = abs_of(dut_position - exp.timing - exp.phase);
      end
      diff = signed32(dut_frequency - signed32(exp.nco_freq) - set.freq_error);
      if (abs_of(diff) > worst_freq) worst_freq = abs_of(diff);
      if (abs_of(field_s16(bytes, 38) - set.snr) > worst_snr)
        worst_snr = abs_of(field_s16(bytes, 38) - set.snr);
      if (set.evm < EvmBroken && abs_of(field_s16(bytes, 42) - set.evm) > worst_evm) begin
        worst_evm = abs_of(field_s16(bytes, 42) - set.evm);
      end
    end

    // FLAGS
    if (exact || (exp.loose & LooseAmbiguous) == 0) begin
      check(((flags >> FlagAmbiguous) & 1) == ((exp.flags >> FlagAmbiguous) & 1), $sformatf(
            "%s: ambiguous flag %0d, model %0d",
            where,
            (flags >> FlagAmbiguous) & 1,
            (exp.flags >> FlagAmbiguous) & 1
            ));
    end
    if (exact || ((exp.loose & (LooseQuality | LooseAmbiguous)) == 0 && matched >= 0)) begin
      check(
          ((flags >> FlagLowQuality) & 1) == ((exp.flags >> FlagLowQuality) & 1) &&
            ((flags >> FlagLoopsUpdated) & 1) == ((exp.flags >> FlagLoopsUpdated) & 1),
          $sformatf(
          "%s: low-quality and loops-updated flags %0d %0d, model %0d %0d",
          where,
          (flags >> FlagLowQuality) & 1,
          (flags >> FlagLoopsUpdated) & 1,
          (exp.flags >> FlagLowQuality) & 1,
          (exp.flags >> FlagLoopsUpdated) & 1
          ));
    end
    check(
        ((flags >> FlagLoopsUpdated) & 1) == !(flags & ((1 << FlagAmbiguous) | (1 << FlagLowQuality))),
        $sformatf("%s: loops-updated flag with flags 0x%02h", where, flags));

    // SOFT BITS
    dut_errors = 0;
    model_errors = 0;
    model_signs = 0;
    disagreements = 0;
    for (int k = 0; k < soft_bits; k++) begin
      soft_value = int'($signed(bytes[HeaderBytes+k]));
      bit_value  = (soft_value < 0) ? 1 : 0;
      soft_sum_dut += abs_of(soft_value);
      soft_sum_model += abs_of(exp.soft_values[k]);
      soft_count++;
      if (soft_value == 0 || bit_value != (exp.hard_bits[k] == "1")) disagreements++;
      if (exp.truth && exp.truth_bits.len() == soft_bits) begin
        if (soft_value == 0 || bit_value != (exp.truth_bits[k] == "1")) dut_errors++;
        if (exp.hard_bits[k] != exp.truth_bits[k]) model_errors++;
        if (exp.soft_values[k] == 0 || (exp.soft_values[k] < 0) != (exp.truth_bits[k] == "1"))
          model_signs++;
      end
    end
    if (exp.truth && exp.truth_bits.len() == soft_bits && tsc == exp.truth_tsc &&
        modulation == exp.truth_modulation) begin
      bursts_detected++;
      detected_bits += soft_bits;
      detected_errors += dut_errors;
    end
    if (exp.truth && exp.truth_bits.len() == soft_bits) begin
      bits_compared += soft_bits;
      dut_bit_errors += dut_errors;
      model_bit_errors += model_errors;
      model_sign_errors += model_signs;
      if (dut_errors != 0 || model_errors != 0) begin
        $display("%s: %0d bit errors in %0d, model %0d (%0d by its soft signs)", where, dut_errors,
                 soft_bits, model_errors, model_signs);
      end
      if (zero_errors && matched >= 0 && exp.sets[matched].model_errors == 0) begin
        check(dut_errors == 0, $sformatf(
              "%s: %0d bit errors where the model has none", where, dut_errors));
      end
    end
    model_disagreements += disagreements;
  endfunction

  // BIT-ERROR LIMIT
  // Error ratio F of the model at 0.3 dB less SINR, from the model runs of the
  // top-level test note. Cases without a run of their own take the steepest F.
  function automatic real ber_factor();
    string casedir;
    if (!$value$plusargs("casedir=%s", casedir)) casedir = "";
    for (int k = casedir.len() - 1; k >= 0; k--) begin
      if (casedir[k] == "/") begin
        casedir = casedir.substr(k + 1, casedir.len() - 1);
        break;
      end
    end
    case (casedir)
      "top_random": return 1.089;
      "top_aligned": return 1.048;
      "top_corner": return 1.0;
      "mon4_interferer": return 1.5;
      default: return 1.5;
    endcase
  endfunction

  // REPORT
  // Model figure of the rates run, over the same bursts
  function automatic void model_rates();
    foreach (expected[k]) begin
      if (expected[k].truth) rates_model_bursts++;
      if (expected[k].truth && (expected[k].flags & 1) == 0 &&
          expected[k].modulation == expected[k].truth_modulation &&
          abs_of(
              longint'(expected[k].timing + expected[k].phase) - expected[k].truth_timing
          ) <= RatesTimingTol) begin
        rates_model_ok++;
      end
    end
  endfunction

  // FIGURE lines and the checks on the totals: the detection target of a rates run
  // and the bit errors against the model's.
  function automatic void report_figures();
    real dut_ber;
    real model_ber;
    real rate;
    real factor;
    real limit;
    int sent;
    if (rates) model_rates();
    dut_ber   = bits_compared ? real'(dut_bit_errors) / real'(bits_compared) : 0.0;
    model_ber = bits_compared ? real'(model_bit_errors) / real'(bits_compared) : 0.0;
    $display(
        "FIGURE records %0d, marginal no-burst taken the other way %0d, detection %0d, placement %0d",
        records_checked, records_marginal_taken, records_detection, records_placement);
    $display(
        "FIGURE bits %0d, block errors %0d (%0.2e), model errors %0d (%0.2e), block against model %0d",
        bits_compared, dut_bit_errors, dut_ber, model_bit_errors, model_ber, model_disagreements);
    $display("FIGURE model errors by its soft values read like the block's %0d (%0.2e)",
             model_sign_errors, bits_compared ? real'(model_sign_errors) / real'(bits_compared) : 0.0);
    $display("FIGURE mean |soft| block %0.2f, model %0.2f",
             soft_count ? real'(soft_sum_dut) / soft_count : 0.0,
             soft_count ? real'(soft_sum_model) / soft_count : 0.0);
    $display(
        "FIGURE worst differences: timing %0d/256, frequency %0.1f Hz, snr %0.2f dB, evm %0.2f dB, power %0.2f dB, timestamp %0d",
        worst_timing, real'(worst_freq) * 400_000.0 / 4294967296.0, real'(worst_snr) / 64.0,
        real'(worst_evm) / 64.0, real'(worst_power) / 64.0, worst_timestamp);
    $display("FIGURE %0d records field by field, %0d by tolerance after a loop left the model's, worst freq_error %0d words",
             records_exact, records_diverged, worst_freq_exact);
    if (records_blind > 0) begin
      $display("FIGURE %0d records with nco_freq unchecked after a dropped record", records_blind);
    end
    if (rates) begin
      rate = rates_bursts ? real'(rates_dut_ok) / real'(rates_bursts) : 0.0;
      $display(
          "FIGURE Eb/N0 3 dB, %0d bursts: modulation and timing right %0.4f (model %0.4f), modulation %0d, TSC %0d, timing %0d",
          rates_bursts, rate,
          rates_model_bursts ? real'(rates_model_ok) / real'(rates_model_bursts) : 0.0,
          rates_dut_mod, rates_dut_tsc, rates_dut_timing);
      $display("TARGET timing and modulation on %0.1f%% of bursts: %s", RatesTarget * 100.0,
               rate >= RatesTarget ? "met" : "missed");
      check(rates_bursts > 0 && rate >= RatesTarget, "detection target missed");
    end
    // Ambiguity flags against the sync unit's limit. The count may not pass the
    // share of the bursts that the limit allows, rounded down.
    if (ambiguous_ppm >= 0) begin
      $display("FIGURE ambiguous flags %0d on %0d bursts, %0d allowed", bursts_ambiguous,
               bursts_sent, longint'(bursts_sent) * ambiguous_ppm / 1_000_000);
      check(bursts_sent > 0 && longint'(bursts_ambiguous) * 1_000_000 <= longint'(bursts_sent) *
            ambiguous_ppm, $sformatf(
            "%0d of %0d bursts flagged ambiguous, the limit is %0d per million", bursts_ambiguous,
            bursts_sent, ambiguous_ppm));
    end
    // Bit errors against the combiner target, on the bursts that sync found as sent
    if (error_ppm >= 0) begin
      $display("FIGURE bursts detected as sent %0d of %0d, block errors %0d in their %0d bits, %0d allowed",
               bursts_detected, bursts_sent, detected_errors, detected_bits,
               detected_bits * error_ppm / 1_000_000);
      check(detected_bits > 0 && detected_errors * 1_000_000 <= detected_bits * error_ppm,
            $sformatf("block has %0d bit errors in %0d bits of bursts detected as sent, limit %0d per million",
                      detected_errors, detected_bits, error_ppm));
    end
    // Hard decisions against the sent bursts. Every burst of a required record counts
    // as sent, and so does one of an optional record that arrived.
    if (burst_errors >= 0 || detected_ppm >= 0) begin
      sent = 0;
      foreach (expected[k]) begin
        if (expected[k].truth && !expected[k].dropped && (expected[k].seen || expected[k].required)) sent++;
      end
      $display("FIGURE bursts sent %0d, detected as sent %0d (%0.1f %%), wrong hard bits %0d in %0d, worst burst %0d wrong (%s)",
               sent, sent_detected, sent ? 100.0 * real'(sent_detected) / real'(sent) : 0.0,
               sent_errors, sent_bits, sent_worst, sent_worst_at);
      if (detected_ppm >= 0) begin
        check(sent > 0 && longint'(sent_detected) * 1_000_000 >= longint'(sent) * detected_ppm,
              $sformatf("%0d of %0d bursts detected as sent, at least %0d per million needed",
                        sent_detected, sent, detected_ppm));
      end
    end
    // The block's decisions are the signs of its soft bytes, and a 0 is an error, so
    // the model is scored by the same rule on its own soft values.
    if (bits_compared > 0) begin
      factor = ber_factor();
      limit = factor * real'(model_sign_errors) + BerSigmas * $sqrt(factor * real'(model_sign_errors));
      $display("FIGURE bit-error limit %0.1f (F %0.2f on %0d model errors)", limit, factor,
               model_sign_errors);
      check(real'(dut_bit_errors) <= limit, $sformatf(
            "block has %0d bit errors, model %0d by its soft values, limit %0.1f", dut_bit_errors,
            model_sign_errors, limit));
    end
  endfunction

endpackage
