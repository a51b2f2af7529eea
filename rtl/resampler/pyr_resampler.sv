// Timing recovery: per-carrier Farrow resampler to 2 samples per symbol with a timing loop.
module pyr_resampler
  import pyr_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             regs_dp_clear,
    input  global_config_t   regs_resamp_config,
    input  logic             nco_resamp_valid,
    input  carrier_word_t    nco_resamp_word,
    input  logic             sched_resamp_strobe_valid,
    input  guard_strobe_t    sched_resamp_strobe,
    input  logic             sync_resamp_timing_valid,
    input  timing_estimate_t sync_resamp_timing,
    output logic             resamp_sched_valid,
    output carrier_word_t    resamp_sched_word,
    output logic             resamp_regs_late
);

  // POSITION ARITHMETIC
  // Positions count 1/1040 of an input sample, which is 1/768 of an output
  // sample. One timing unit (1/256 output sample) is therefore 3 position units.
  localparam int unsigned PosW = 11;
  localparam int unsigned SampleUnits = 1040;
  localparam int unsigned StepUnits = 768;
  localparam int unsigned RampW = TimeW;
  localparam int unsigned StepW = 8;  // one ramp step, 1/256 sample
  localparam int unsigned RampMaxW = 7;
  localparam logic [RampMaxW-1:0] RampMaxLimit = RampMaxW'(64);
  localparam int unsigned LeftW = 9;  // ramp steps left in the guard period
  localparam int unsigned ShiftW = 4;
  localparam int unsigned WeightW = 19;
  localparam int unsigned FifoDepth = 24;
  localparam int unsigned WordStages = 8;
  localparam int unsigned FirStages = 5;

  if (NumAnt != 1 && NumAnt != 4) begin : g_bad_num_ant
    $fatal(1, "pyr_resampler: NumAnt must be 1 or 4");
  end

  typedef struct packed {
    logic                     clipped;
    iq_t [NumAnt-1:0] sample;
  } tap_t;

  typedef struct packed {
    logic [FrameTagW-1:0] frame_tag;
    logic [CarrierW-1:0]  carrier;
    tap_t                 tap;
  } in_word_t;

  typedef tap_t [2:0] history_t;

  localparam int unsigned HistW = $bits(history_t);
  localparam logic signed [StepW-1:0] NoStep = '0;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);

  // Ramp step r = clamp(ramp, limit), in 1/256 sample.
  function automatic logic signed [StepW-1:0] ramp_step(input logic signed [RampW-1:0] ramp,
                                                        input logic [RampMaxW-1:0] limit);
    logic signed [RampW-1:0] high;
    high = $signed(RampW'(limit));
    if (ramp > high) begin
      return $signed(StepW'(limit));
    end else if (ramp < -high) begin
      return -$signed(StepW'(limit));
    end
    return $signed(ramp[StepW-1:0]);
  endfunction

  // Position units of a ramp step, 3r.
  function automatic logic signed [PosW+1:0] step_units(input logic signed [StepW-1:0] step);
    return (PosW + 2)'(step) + ((PosW + 2)'(step) <<< 1);
  endfunction

  // PER-CARRIER STATE
  logic [NumCarriers-1:0][ PosW-1:0] pos_q;  // next output, from the start of the current interval
  logic [NumCarriers-1:0][RampW-1:0] ramp_q;  // correction still to apply, 1/256 sample
  logic [NumCarriers-1:0][LeftW-1:0] left_q;  // ramp steps left
  logic [NumCarriers-1:0]            primed_q;  // history holds this carrier's own words

  // CONFIGURATION
  logic [   RampMaxW-1:0]            ramp_max_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ramp_max_q <= '0;
    end else begin
      ramp_max_q <= (regs_resamp_config.timing_ramp_max > 8'(RampMaxLimit)) ? RampMaxLimit
          : regs_resamp_config.timing_ramp_max[RampMaxW-1:0];
    end
  end

  // ========================================================================
  // INPUT QUEUE
  // ========================================================================
  // A word makes one or two outputs and takes two cycles of the sequencer, so a
  // frame of back-to-back carrier words waits here.
  in_word_t                  fifo_in;
  in_word_t                  fifo_out;
  logic                      fifo_valid;
  logic                      pop;
  logic                      busy_q;
  logic     [FifoCountW-1:0] fifo_count;

  assign fifo_in.frame_tag   = nco_resamp_word.frame_tag;
  assign fifo_in.carrier     = nco_resamp_word.carrier;
  assign fifo_in.tap.clipped = nco_resamp_word.clipped;
  assign fifo_in.tap.sample  = nco_resamp_word.sample[NumAnt-1:0];

  // The NCO has no ready, so the queue is sized never to fill (its checker asserts it).
  logic fifo_ready;

  pyr_fifo #(
      .WIDTH($bits(in_word_t)),
      .DEPTH(FifoDepth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (regs_dp_clear),
      .in_valid (nco_resamp_valid),
      .in_ready (fifo_ready),
      .in_data  (fifo_in),
      .out_valid(fifo_valid),
      .out_ready(!busy_q),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  assign pop = fifo_valid && !busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (regs_dp_clear) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= pop;
    end
  end

  // ========================================================================
  // WORD PIPELINE
  // ========================================================================
  logic [WordStages:1]                word_valid_q;
  logic [WordStages:1][ CarrierW-1:0] carrier_q;
  logic [WordStages:1][FrameTagW-1:0] frame_tag_q;
  tap_t                               tap_q         [WordStages:1];
  logic [WordStages:2]                primed_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q <= '0;
    end else if (regs_dp_clear) begin
      word_valid_q <= '0;
    end else begin
      word_valid_q <= {word_valid_q[WordStages-1:1], pop};
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      carrier_q[1]   <= fifo_out.carrier;
      frame_tag_q[1] <= fifo_out.frame_tag;
      tap_q[1]       <= fifo_out.tap;
    end
  end

  for (genvar s = 2; s <= WordStages; s++) begin : g_word
    always_ff @(posedge clk) begin
      if (word_valid_q[s-1]) begin
        carrier_q[s]   <= carrier_q[s-1];
        frame_tag_q[s] <= frame_tag_q[s-1];
        tap_q[s]       <= tap_q[s-1];
      end
    end
  end

  for (genvar s = 3; s <= WordStages; s++) begin : g_primed
    always_ff @(posedge clk) begin
      if (word_valid_q[s-1]) begin
        primed_held_q[s] <= primed_held_q[s-1];
      end
    end
  end

  // Q1: STATE READ AND FIRST RAMP STEP
  logic        [ PosW-1:0] pos_now;
  logic signed [RampW-1:0] ramp_now;
  logic        [LeftW-1:0] left_now;
  logic signed [StepW-1:0] step_first;
  logic        [ PosW-1:0] pos_q2;
  logic signed [RampW-1:0] ramp_q2;
  logic        [LeftW-1:0] left_q2;
  logic signed [StepW-1:0] step_first_q2;

  // Per-carrier reads are decoded over the 35 carriers, so every carrier number has a defined
  // value.
  logic                    primed_now;

  always_comb begin
    pos_now    = '0;
    ramp_now   = '0;
    left_now   = '0;
    primed_now = 1'b0;
    for (int unsigned c = 0; c < NumCarriers; c++) begin
      if (carrier_q[1] == CarrierW'(c)) begin
        pos_now    = pos_q[c];
        ramp_now   = $signed(ramp_q[c]);
        left_now   = left_q[c];
        primed_now = primed_q[c];
      end
    end
  end

  assign step_first = (left_now != '0) ? ramp_step(ramp_now, ramp_max_q) : NoStep;

  always_ff @(posedge clk) begin
    if (word_valid_q[1]) begin
      pos_q2           <= pos_now;
      ramp_q2          <= ramp_now;
      left_q2          <= left_now;
      step_first_q2    <= step_first;
      primed_held_q[2] <= primed_now;
    end
  end

  // Q2: SECOND POSITION
  logic signed [ PosW+1:0] pos_second;
  logic        [ PosW-1:0] pos_second_q3;
  logic signed [RampW-1:0] ramp_q3;
  logic        [LeftW-1:0] left_q3;

  assign pos_second = $signed(
      (PosW + 2)'(pos_q2)
  ) + $signed(
      (PosW + 2)'(StepUnits)
  ) + step_units(
      step_first_q2
  );

  always_ff @(posedge clk) begin
    if (word_valid_q[2]) begin
      pos_second_q3 <= $unsigned(PosW'(pos_second));
      ramp_q3       <= ramp_q2 - RampW'(step_first_q2);
      left_q3       <= (left_q2 != '0) ? left_q2 - 1'b1 : '0;
    end
  end

  // Q3: SECOND OUTPUT AND ITS RAMP STEP
  logic                    two_outputs;
  logic signed [StepW-1:0] step_second;
  logic        [ PosW-1:0] pos_second_q4;
  logic                    two_outputs_q4;
  logic signed [RampW-1:0] ramp_q4;
  logic        [LeftW-1:0] left_q4;
  logic signed [StepW-1:0] step_second_q4;

  assign two_outputs = (pos_second_q3 < PosW'(SampleUnits));
  assign step_second = (two_outputs && left_q3 != '0) ? ramp_step(ramp_q3, ramp_max_q) : NoStep;

  always_ff @(posedge clk) begin
    if (word_valid_q[3]) begin
      pos_second_q4  <= pos_second_q3;
      two_outputs_q4 <= two_outputs;
      ramp_q4        <= ramp_q3;
      left_q4        <= left_q3;
      step_second_q4 <= step_second;
    end
  end

  // Q4: STATE WRITE-BACK
  logic signed [ PosW+1:0] pos_end;
  logic        [LeftW-1:0] left_end;
  logic signed [RampW-1:0] ramp_end;

  assign pos_end = two_outputs_q4 ? $signed(
      (PosW + 2)'(pos_second_q4)
  ) + $signed(
      (PosW + 2)'(StepUnits)
  ) - $signed(
      (PosW + 2)'(SampleUnits)
  ) + step_units(
      step_second_q4
  ) : $signed(
      (PosW + 2)'(pos_second_q4)
  ) - $signed(
      (PosW + 2)'(SampleUnits)
  );
  assign ramp_end = ramp_q4 - RampW'(step_second_q4);
  assign left_end = (two_outputs_q4 && left_q4 != '0) ? left_q4 - 1'b1 : left_q4;

  // ========================================================================
  // TIMING LOOP
  // ========================================================================
  logic                apply_valid_a;
  logic [CarrierW-1:0] apply_carrier_a;
  logic                apply_hit_a;
  logic [   RampW-1:0] apply_error_a;
  logic                unused_boundary;

  pyr_loop_hold #(
      .ErrW(TimeW)
  ) u_hold (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (regs_dp_clear),
      .strobe_valid   (sched_resamp_strobe_valid),
      .strobe_carrier (sched_resamp_strobe.carrier),
      .strobe_index   ({sched_resamp_strobe.frame, sched_resamp_strobe.slot}),
      .strobe_boundary(sched_resamp_strobe.boundary),
      .est_valid      (sync_resamp_timing_valid),
      .est_carrier    (sync_resamp_timing.carrier),
      .est_index      ({sync_resamp_timing.frame, sync_resamp_timing.slot}),
      .est_error      ($unsigned(sync_resamp_timing.error)),
      .apply_valid    (apply_valid_a),
      .apply_carrier  (apply_carrier_a),
      .apply_boundary (unused_boundary),
      .apply_hit      (apply_hit_a),
      .apply_error    (apply_error_a),
      .late           (resamp_regs_late)
  );

  // A: GAIN SHIFT AND GUARD WINDOW
  // The ramp may run for the whole output samples between the guard point and the
  // end of the slot, (625 - guard) / 2 of them.
  localparam int unsigned GuardW = QsymSlotW + 1;

  logic [  ShiftW-1:0] gain_shift;
  logic [  GuardW-1:0] guard_room;
  logic                apply_valid_b;
  logic [CarrierW-1:0] apply_carrier_b;
  logic                apply_hit_b;
  logic                apply_unshifted_b;
  logic [   RampW-1:0] apply_partial_b;
  logic [   LeftW-1:0] apply_left_b;

  assign gain_shift = regs_resamp_config.timing_gain_shift;
  assign guard_room = GuardW'(QsymPerSlot) - GuardW'(regs_resamp_config.guard_point);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_valid_b <= 1'b0;
    end else if (regs_dp_clear) begin
      apply_valid_b <= 1'b0;
    end else begin
      apply_valid_b <= apply_valid_a;
    end
  end

  always_ff @(posedge clk) begin
    if (apply_valid_a) begin
      apply_carrier_b <= apply_carrier_a;
      apply_hit_b <= apply_hit_a;
      apply_unshifted_b <= (gain_shift == '0);
      apply_partial_b <= (gain_shift == '0) ? apply_error_a : $unsigned(
          $signed(apply_error_a) >>> (gain_shift - 1'b1)
      );
      apply_left_b <= guard_room[GuardW-1] ? '0 : LeftW'(guard_room >> 1);
    end
  end

  // B: ROUNDED CORRECTION
  logic signed [RampW-1:0] correction;

  assign correction = apply_unshifted_b ? $signed(
      apply_partial_b
  ) : ($signed(
      apply_partial_b
  ) >>> 1) + $signed(
      RampW'(apply_partial_b[0])
  );

  // STATE WRITES
  // A strobe's correction replaces whatever ramp the carrier had, and wins over a
  // write-back of the same carrier in the same cycle.
  for (genvar c = 0; c < NumCarriers; c++) begin : g_state
    logic apply_here;
    logic back_here;

    assign apply_here = apply_valid_b && apply_carrier_b == CarrierW'(c);
    assign back_here  = word_valid_q[4] && carrier_q[4] == CarrierW'(c);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pos_q[c]    <= '0;
        primed_q[c] <= 1'b0;
      end else if (regs_dp_clear) begin
        pos_q[c]    <= '0;
        primed_q[c] <= 1'b0;
      end else if (back_here) begin
        pos_q[c]    <= $unsigned(PosW'(pos_end));
        primed_q[c] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ramp_q[c] <= '0;
        left_q[c] <= '0;
      end else if (regs_dp_clear) begin
        ramp_q[c] <= '0;
        left_q[c] <= '0;
      end else if (apply_here) begin
        ramp_q[c] <= apply_hit_b ? $unsigned(correction) : '0;
        left_q[c] <= apply_left_b;
      end else if (back_here) begin
        ramp_q[c] <= $unsigned(ramp_end);
        left_q[c] <= left_end;
      end
    end
  end

  // ========================================================================
  // INTERPOLATION
  // ========================================================================

  // WEIGHTS
  // The first output of a word enters in Q2 and the second in Q3.
  logic                         job_valid;
  logic [PosW-1:0]              job_position;
  logic                         weight_valid_f1;
  logic [     3:0][WeightW-1:0] weight_f1;

  assign job_valid    = word_valid_q[2] || (word_valid_q[3] && two_outputs);
  assign job_position = word_valid_q[3] ? pos_second_q3 : pos_q2;

  pyr_resamp_weights u_weights (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (regs_dp_clear),
      .in_valid   (job_valid),
      .in_position(job_position),
      .out_valid  (weight_valid_f1),
      .out_weight (weight_f1)
  );

  // HISTORY
  // The read is timed so that the window is ready with the first word's weights.
  logic     [HistW-1:0] history_rd_bits;
  history_t             history_rd;
  history_t             history_wr;
  tap_t     [      3:0] window;

  pyr_ram_1r1w #(
      .DEPTH(NumCarriers),
      .WIDTH(HistW)
  ) u_history (
      .clk    (clk),
      .wr_en  (word_valid_q[WordStages]),
      .wr_addr(carrier_q[WordStages]),
      .wr_data(HistW'(history_wr)),
      .rd_en  (word_valid_q[WordStages-1]),
      .rd_addr(carrier_q[WordStages-1]),
      .rd_data(history_rd_bits)
  );

  assign history_rd = history_t'(history_rd_bits);

  // The history is not reset, so a carrier's first word after reset reads it as
  // zeros and writes zeros back behind itself. Later words then find zeros for the
  // taps the carrier has not received yet.
  assign window[0]  = primed_held_q[WordStages] ? history_rd[0] : '0;
  assign window[1]  = primed_held_q[WordStages] ? history_rd[1] : '0;
  assign window[2]  = primed_held_q[WordStages] ? history_rd[2] : '0;
  assign window[3]  = tap_q[WordStages];
  assign history_wr = {window[3], window[2], window[1]};

  // F1: WINDOW REGISTER
  tap_t [          3:0] window_f1;
  logic [ CarrierW-1:0] window_carrier_f1;
  logic [FrameTagW-1:0] window_frame_tag_f1;  // both outputs of a word carry its frame

  always_ff @(posedge clk) begin
    if (word_valid_q[WordStages]) begin
      window_f1           <= window;
      window_carrier_f1   <= carrier_q[WordStages];
      window_frame_tag_f1 <= frame_tag_q[WordStages];
    end
  end

  // F2 TO F5: FILTER
  logic [FirStages:2]                fir_valid_q;
  logic [FirStages:2][ CarrierW-1:0] fir_carrier_q;
  logic [FirStages:2][FrameTagW-1:0] fir_frame_tag_q;
  logic [FirStages:2]                fir_clipped_q;
  logic                              window_clipped;

  assign window_clipped = window_f1[0].clipped || window_f1[1].clipped
      || window_f1[2].clipped || window_f1[3].clipped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fir_valid_q <= '0;
    end else if (regs_dp_clear) begin
      fir_valid_q <= '0;
    end else begin
      fir_valid_q <= {fir_valid_q[FirStages-1:2], weight_valid_f1};
    end
  end

  always_ff @(posedge clk) begin
    if (weight_valid_f1) begin
      fir_carrier_q[2]   <= window_carrier_f1;
      fir_frame_tag_q[2] <= window_frame_tag_f1;
      fir_clipped_q[2]   <= window_clipped;
    end
  end

  for (genvar s = 3; s <= FirStages; s++) begin : g_fir_tag
    always_ff @(posedge clk) begin
      if (fir_valid_q[s-1]) begin
        fir_carrier_q[s]   <= fir_carrier_q[s-1];
        fir_frame_tag_q[s] <= fir_frame_tag_q[s-1];
        fir_clipped_q[s]   <= fir_clipped_q[s-1];
      end
    end
  end

  ant_iq_t sample_f5;

  for (genvar a = 0; a < MaxAnt; a++) begin : g_ant
    if (a < NumAnt) begin : g_used
      iq_t [3:0] antenna_window;

      for (genvar k = 0; k < 4; k++) begin : g_tap
        assign antenna_window[k] = window_f1[k].sample[a];
      end

      pyr_resamp_fir u_fir (
          .clk      (clk),
          .load_f2  (weight_valid_f1),
          .load_f3  (fir_valid_q[2]),
          .load_f4  (fir_valid_q[3]),
          .load_f5  (fir_valid_q[4]),
          .window_f1(antenna_window),
          .weight_f1(weight_f1),
          .sample_f5(sample_f5[a])
      );
    end else begin : g_absent
      assign sample_f5[a] = '0;
    end
  end

  assign resamp_sched_valid          = fir_valid_q[FirStages];
  assign resamp_sched_word.frame_tag = fir_frame_tag_q[FirStages];
  assign resamp_sched_word.carrier   = fir_carrier_q[FirStages];
  assign resamp_sched_word.clipped   = fir_clipped_q[FirStages];
  assign resamp_sched_word.sample    = sample_f5;

  // UNUSED
  logic unused_fields;

  if (NumAnt < MaxAnt) begin : g_unused_antennas
    logic unused_antennas;

    assign unused_antennas = ^nco_resamp_word.sample[MaxAnt-1:NumAnt];
  end

  assign unused_fields = ^{regs_resamp_config, sched_resamp_strobe.gain, unused_boundary,
                           fifo_count, fifo_ready, pos_second[PosW+1:PosW], pos_end[PosW+1:PosW]};

endmodule
