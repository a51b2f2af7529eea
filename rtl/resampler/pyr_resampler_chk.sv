// Checker for pyr_resampler.
module pyr_resampler_chk
  import pyr_pkg::*;
#(
    parameter int unsigned NumAnt = 4,
    localparam int unsigned FifoCountW = 5,
    localparam int unsigned WordStages = 8,
    localparam int unsigned PosW = 11,
    localparam int unsigned LeftW = 9,
    localparam int unsigned RampMaxW = 7,
    localparam int unsigned StepW = 8,
    localparam int unsigned WeightW = 19,
    localparam int unsigned TapW = 1 + NumAnt * $bits(iq_t),  // clip flag and samples
    localparam int unsigned HistW = 3 * TapW
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             regs_dp_clear,
    input logic                                             nco_resamp_valid,
    input carrier_word_t                                    nco_resamp_word,
    input logic                                             sched_resamp_strobe_valid,
    input guard_strobe_t                                    sched_resamp_strobe,
    input logic                                             sync_resamp_timing_valid,
    input timing_estimate_t                                 sync_resamp_timing,
    input logic                                             resamp_sched_valid,
    input carrier_word_t                                    resamp_sched_word,
    input logic                                             resamp_regs_late,
    input logic                                             pop,
    input logic                                             fifo_valid,
    input logic             [ FifoCountW-1:0]               fifo_count,
    input logic             [   WordStages:1]               word_valid_q,
    input logic             [   WordStages:1][CarrierW-1:0] carrier_q,
    input logic             [NumCarriers-1:0][    PosW-1:0] pos_q,
    input logic             [NumCarriers-1:0][   LeftW-1:0] left_q,
    input logic             [   RampMaxW-1:0]               ramp_max_q,
    input logic signed      [      StepW-1:0]               step_first,
    input logic signed      [      StepW-1:0]               step_second,
    input logic             [      LeftW-1:0]               left_now,
    input logic             [      LeftW-1:0]               left_q3,
    input logic                                             two_outputs,
    input logic                                             apply_valid_b,
    input logic             [   CarrierW-1:0]               apply_carrier_b,
    input logic                                             weight_valid_f1,
    input logic             [            3:0][ WeightW-1:0] weight_f1,
    input logic             [       TapW-1:0]               fifo_tap,
    input logic                                             primed_window,
    input logic             [      HistW-1:0]               history_rd_bits,
    input logic             [     4*TapW-1:0]               window,
    input logic             [     4*TapW-1:0]               window_f1
);

  localparam int unsigned FifoDepth = 24;
  localparam int unsigned SampleUnits = 1040;
  localparam int unsigned StateStages = 4;
  localparam int unsigned LeftMax = QsymPerSlot / 2;
  localparam int signed WeightOne = 1 << 17;
  localparam int signed WeightSlack = 2;

  // INPUT RANGES
  a_word_carrier :
  assert property (@(posedge clk) disable iff (!rst_n)
                   nco_resamp_valid |-> nco_resamp_word.carrier < CarrierW'(NumCarriers))
  else $error("pyr_resampler: input word for carrier %0d", nco_resamp_word.carrier);

  a_strobe_carrier :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sched_resamp_strobe_valid
                   |-> sched_resamp_strobe.carrier < CarrierW'(NumCarriers))
  else $error("pyr_resampler: strobe for carrier %0d", sched_resamp_strobe.carrier);

  a_estimate_carrier :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sync_resamp_timing_valid
                   |-> sync_resamp_timing.carrier < CarrierW'(NumCarriers))
  else $error("pyr_resampler: estimate for carrier %0d", sync_resamp_timing.carrier);

  // INPUT QUEUE
  // The front end cannot wait, so the queue must never be full when a word arrives.
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   nco_resamp_valid |-> 32'(fifo_count) < FifoDepth)
  else $error("pyr_resampler: input word with the queue full");

  a_queue_valid :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   fifo_valid == (fifo_count != '0))
  else $error("pyr_resampler: queue valid does not match its count");

  a_pop_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) pop |=> !pop)
  else $error("pyr_resampler: two words popped in consecutive cycles");

  // SEQUENCER
  // A carrier's state is read in Q1 and written in Q4, so one carrier never has
  // two words in those stages, and a strobe's write never meets a word in flight.
  logic word_hazard;
  logic apply_hazard;

  always_comb begin
    word_hazard  = 1'b0;
    apply_hazard = 1'b0;
    for (int unsigned s = 2; s <= StateStages; s++) begin
      if (word_valid_q[1] && word_valid_q[s] && carrier_q[s] == carrier_q[1]) begin
        word_hazard = 1'b1;
      end
    end
    for (int unsigned s = 1; s <= StateStages; s++) begin
      if (apply_valid_b && word_valid_q[s] && carrier_q[s] == apply_carrier_b) begin
        apply_hazard = 1'b1;
      end
    end
  end

  a_word_hazard :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) !word_hazard)
  else $error("pyr_resampler: two words of carrier %0d in the sequencer", carrier_q[1]);

  a_apply_hazard :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) !apply_hazard)
  else
    $error(
        "pyr_resampler: strobe of carrier %0d while its word is in the sequencer", apply_carrier_b
    );

  for (genvar c = 0; c < NumCarriers; c++) begin : g_carrier
    a_position_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(pos_q[c]) < SampleUnits)
    else $error("pyr_resampler: carrier %0d position %0d out of range", c, pos_q[c]);

    a_left_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(left_q[c]) <= LeftMax)
    else $error("pyr_resampler: carrier %0d ramp window %0d too long", c, left_q[c]);
  end

  // RAMP BOUND
  a_ramp_limit :
  assert property (@(posedge clk) disable iff (!rst_n) ramp_max_q <= RampMaxW'(64))
  else $error("pyr_resampler: ramp limit %0d above 64", ramp_max_q);

  a_first_step :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid_q[1] |-> (step_first <= $signed(
      {1'b0, ramp_max_q}
  )) && (step_first >= -$signed(
      {1'b0, ramp_max_q}
  )) && (left_now != '0 || step_first == '0))
  else $error("pyr_resampler: first ramp step %0d outside the limit or the window", step_first);

  a_second_step :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid_q[3] |-> (step_second <= $signed(
      {1'b0, ramp_max_q}
  )) && (step_second >= -$signed(
      {1'b0, ramp_max_q}
  )) && ((left_q3 != '0 && two_outputs) || step_second == '0))
  else $error("pyr_resampler: second ramp step %0d outside the limit or the window", step_second);

  // WEIGHTS
  // The four weights sum to one within the rounding of the two outer weights.
  int signed weight_sum;

  always_comb begin
    weight_sum = 0;
    for (int unsigned k = 0; k < 4; k++) begin
      weight_sum += int'($signed(weight_f1[k]));
    end
  end

  a_weight_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
                   weight_valid_f1 |-> weight_sum >= WeightOne - WeightSlack
                   && weight_sum <= WeightOne + WeightSlack)
  else $error("pyr_resampler: weights sum to %0d", weight_sum);

  // CONTROL KNOWN
  // Enables, counts and carrier numbers must be known in every cycle, whatever the data.
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        pop,
        fifo_valid,
        fifo_count,
        word_valid_q,
        apply_valid_b,
        weight_valid_f1,
        resamp_sched_valid
      }
  ))
  else $error("pyr_resampler: unknown enable or queue count");

  for (genvar s = 1; s <= WordStages; s++) begin : g_carrier_known
    a_carrier_known :
    assert property (@(posedge clk) disable iff (!rst_n) word_valid_q[s] |-> !$isunknown(
        carrier_q[s]
    ))
    else $error("pyr_resampler: unknown carrier number in word stage %0d", s);
  end

  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({pos_q, left_q, ramp_max_q}))
  else $error("pyr_resampler: unknown carrier state");

  a_primed_known :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid_q[WordStages] |-> !$isunknown(
      primed_window
  ))
  else $error("pyr_resampler: unknown history flag");

  a_weight_known :
  assert property (@(posedge clk) disable iff (!rst_n) weight_valid_f1 |-> !$isunknown(weight_f1))
  else $error("pyr_resampler: unknown interpolation weights");

  // UNKNOWN DATA
  // Words of a carrier out of use are unknown until the prototype is written, and they pass
  // through the queue and the history like any other. The resampler must add no unknown of its
  // own, so the checker predicts which taps of each window are known from the words popped
  // and the history it has predicted, and requires those taps, the history read and the output
  // to be known. A carrier in use has known words, so its windows are checked in full.
  localparam int unsigned WindowTaps = 4;

  logic [       WordStages:1]                 tap_known_q;  // newest word known when popped
  logic [(1 << CarrierW)-1:0][WindowTaps-2:0] history_known_q;
  logic [     WindowTaps-2:0]                 stored_known;
  logic [     WindowTaps-1:0]                 window_expect;

  assign stored_known  = history_known_q[carrier_q[WordStages]];
  assign window_expect = {tap_known_q[WordStages], primed_window ? stored_known : '1};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_known_q <= '0;
    end else begin
      if (pop) begin
        tap_known_q[1] <= !$isunknown(fifo_tap);
      end
      for (int unsigned s = 2; s <= WordStages; s++) begin
        if (word_valid_q[s-1]) begin
          tap_known_q[s] <= tap_known_q[s-1];
        end
      end
    end
  end

  // The history keeps the three newest taps of the window, oldest first.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_known_q <= '0;
    end else if (word_valid_q[WordStages]) begin
      history_known_q[carrier_q[WordStages]] <= window_expect[WindowTaps-1:1];
    end
  end

  for (genvar k = 0; k < WindowTaps; k++) begin : g_window_tap
    if (k < WindowTaps - 1) begin : g_stored
      a_history_read_known :
      assert property (@(posedge clk) disable iff (!rst_n)
                       word_valid_q[WordStages] && primed_window && stored_known[k]
                       |-> !$isunknown(
          history_rd_bits[k*TapW+:TapW]
      ))
      else
        $error(
            "pyr_resampler: unknown history tap %0d read for carrier %0d",
            k,
            $sampled(
                carrier_q[WordStages]
            )
        );
    end

    a_window_known :
    assert property (@(posedge clk) disable iff (!rst_n)
                     word_valid_q[WordStages] && window_expect[k]
                     |-> !$isunknown(
        window[k*TapW+:TapW]
    ))
    else
      $error(
          "pyr_resampler: unknown window tap %0d of carrier %0d from known words",
          k,
          $sampled(
              carrier_q[WordStages]
          )
      );
  end

  // The window register is loaded with the window and serves the one or two outputs of its
  // word. The filter takes it with the weights in F1 and gives the sample four cycles later.
  localparam int unsigned FilterDelay = 4;

  logic                 loaded_known_q;
  logic [FilterDelay:1] window_known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_known_q <= 1'b0;
      window_known_q <= '0;
    end else begin
      if (word_valid_q[WordStages]) begin
        loaded_known_q <= &window_expect;
      end
      window_known_q <= {window_known_q[FilterDelay-1:1], weight_valid_f1 && loaded_known_q};
    end
  end

  a_window_register_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   weight_valid_f1 && loaded_known_q |-> !$isunknown(
      window_f1
  ))
  else $error("pyr_resampler: unknown window register from known words");

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   resamp_sched_valid && window_known_q[FilterDelay]
                   |-> !$isunknown(
      resamp_sched_word
  ))
  else
    $error(
        "pyr_resampler: unknown output of carrier %0d from known words",
        $sampled(
            resamp_sched_word.carrier
        )
    );

  a_output_carrier_known :
  assert property (@(posedge clk) disable iff (!rst_n) resamp_sched_valid |-> !$isunknown(
      resamp_sched_word.carrier
  ))
  else $error("pyr_resampler: unknown carrier number on an output word");

  // OUTPUT
  if (NumAnt < MaxAnt) begin : g_absent
    a_absent_output_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
                     resamp_sched_valid |-> resamp_sched_word.sample[MaxAnt-1:NumAnt] == '0)
    else $error("pyr_resampler: output sample on an antenna the build does not have");
  end

  a_no_output_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) regs_dp_clear |=> !resamp_sched_valid)
  else $error("pyr_resampler: output in the cycle after a clear");

  logic unused_fields;

  assign unused_fields = ^{nco_resamp_word, sched_resamp_strobe, sync_resamp_timing,
                           resamp_sched_word};

  // RESET
  // Sampling the reset as data is intended here.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !resamp_sched_valid && !resamp_regs_late)
  else $error("pyr_resampler: output active in reset");
  /* verilator lint_on SYNCASYNCNET */

  // COVER
  c_late :
  cover property (@(posedge clk) disable iff (!rst_n) resamp_regs_late);

endmodule

bind pyr_resampler pyr_resampler_chk #(
    .NumAnt(NumAnt)
) u_pyr_resampler_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .regs_dp_clear            (regs_dp_clear),
    .nco_resamp_valid         (nco_resamp_valid),
    .nco_resamp_word          (nco_resamp_word),
    .sched_resamp_strobe_valid(sched_resamp_strobe_valid),
    .sched_resamp_strobe      (sched_resamp_strobe),
    .sync_resamp_timing_valid (sync_resamp_timing_valid),
    .sync_resamp_timing       (sync_resamp_timing),
    .resamp_sched_valid       (resamp_sched_valid),
    .resamp_sched_word        (resamp_sched_word),
    .resamp_regs_late         (resamp_regs_late),
    .pop                      (pop),
    .fifo_valid               (fifo_valid),
    .fifo_count               (fifo_count),
    .word_valid_q             (word_valid_q),
    .carrier_q                (carrier_q),
    .pos_q                    (pos_q),
    .left_q                   (left_q),
    .ramp_max_q               (ramp_max_q),
    .step_first               (step_first),
    .step_second              (step_second),
    .left_now                 (left_now),
    .left_q3                  (left_q3),
    .two_outputs              (two_outputs),
    .apply_valid_b            (apply_valid_b),
    .apply_carrier_b          (apply_carrier_b),
    .weight_valid_f1          (weight_valid_f1),
    .weight_f1                (weight_f1),
    .fifo_tap                 ($bits(fifo_out.tap)'(fifo_out.tap)),
    .primed_window            (primed_held_q[WordStages]),
    .history_rd_bits          (history_rd_bits),
    .window                   ($bits(window)'(window)),
    .window_f1                ($bits(window_f1)'(window_f1))
);
