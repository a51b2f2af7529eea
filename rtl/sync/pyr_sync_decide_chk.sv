// Assertions on the decisions of pyr_sync_decide.
module pyr_sync_decide_chk
  import pyr_pkg::*;
  import pyr_sync_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          regs_dp_clear,
    input logic                          decide_sync_valid,
    input logic                          decide_sync_ready,
    input sync_result_t                  decide_sync_result,
    input starts_t                       decide_sync_starts,
    input logic                          fit_issue,
    input logic                          div_out_valid,
    input logic         [      LagW-1:0] peak_lag_q,
    input logic         [      LagW-1:0] start_first_q,
    input logic         [     SpanW-1:0] span_q,
    input logic         [  WinAddrW-1:0] mid_nominal_q,
    input logic         [LagEnergyW-1:0] peak_q,
    input logic         [WinEnergyW-1:0] best_excess_q,
    input logic         [LagEnergyW-1:0] floor_q,
    input logic         [  LagEnergyW:0] far_floor_q,
    input logic                          far_floor_valid,
    input logic         [      LagW-1:0] far_floor_distance,
    input logic         [    RefLen-1:0] best_word_q,
    input logic                          far_busy,
    input logic         [LagEnergyW-1:0] best_q            [NumLags],
    input logic signed  [     FracW-1:0] frac,
    input logic                          ratio_done
);

  a_result_hold :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
    decide_sync_valid && !decide_sync_ready |=> decide_sync_valid
        && $stable(
      decide_sync_result
  ) && $stable(
      decide_sync_starts
  ));

  // Some window of the chosen pass holds the peak, so its excess is at most the best window's.
  a_window_holds_peak :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_sync_valid |-> 39'(peak_q) <= 39'(best_excess_q) + 39'(floor_q));

  // PEAK
  // First lag of the largest kept energy. The scan leaves the kept energies in place.
  function automatic int first_top(input logic [LagEnergyW-1:0] energy[NumLags]);
    int top;
    top = 0;
    for (int l = 1; l < int'(NumLags); l++) begin
      if (energy[l] > energy[top]) top = l;
    end
    return top;
  endfunction

  int peak_expected;

  always_comb begin
    peak_expected = first_top(best_q);
  end

  a_peak_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_sync_valid |-> (32'(peak_lag_q) == peak_expected) && (peak_q == best_q[peak_lag_q]));

  // CANDIDATE STARTS
  int span;
  int first;
  int count;
  int peak;

  always_comb begin
    span  = int'(span_q);
    first = int'(start_first_q);
    count = int'(decide_sync_starts);
    peak  = int'(peak_lag_q);
  end

  a_starts_span :
  assert property (@(posedge clk) disable iff (!rst_n) decide_sync_valid |-> count <= span - 1);

  a_starts_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_sync_valid |-> first + count <= int'(NumLags) - span);

  // The first and the last candidate window both hold l*, so every one between them does.
  a_peak_in_windows :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_sync_valid |-> (first + count <= peak) && (peak <= first + span - 1));

  a_starts_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_sync_valid |-> (first == ((peak - span + 1 > 0) ? peak - span + 1 : 0))
        && (first + count == ((peak < int'(NumLags) - span) ? peak : int'(NumLags) - span)));

  a_mid_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_sync_valid |-> 32'(decide_sync_result.mid_start) ==
        (32'(mid_nominal_q) + first + span + 512 - int'(LagNominal) - 2) % 512);

  // FAR FLOOR
  // Far floor of a lag at distance d, from the equal and unequal symbol pairs of the kept word
  function automatic int unsigned far_factor(input logic [RefLen-1:0] word, input int unsigned d);
    int side  [2];
    int level;
    int root;
    for (int unsigned h = 0; h < 2; h++) begin
      int unsigned shift;
      shift   = (d + h) / 2;
      side[h] = 0;
      for (int unsigned j = 0; j + shift < RefLen; j++) begin
        side[h] += (word[j] == word[j+shift]) ? 1 : -1;
      end
      if (side[h] < 0) side[h] = -side[h];
    end
    level = (side[0] > side[1]) ? side[0] : side[1];
    root  = 2 * level + ((d >= 41) ? 5 : (d >= 25) ? 4 : 3);
    return 3 * (root * root + 128);
  endfunction

  a_far_floor :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
    far_floor_valid && (far_floor_distance >= 6'd14) |-> 64'(far_floor_q) == 64'(floor_q)
        + ((64'(peak_q) * 64'(far_factor(
      best_word_q, 32'(far_floor_distance)
  ))) >> 13));

  // The far sum is complete before a result is offered.
  a_far_drained :
  assert property (@(posedge clk) disable iff (!rst_n) decide_sync_valid |-> !far_busy);

  // RESULT
  // The no-burst and ambiguity limits are complete before a result is offered.
  a_result_after_ratio :
  assert property (@(posedge clk) disable iff (!rst_n) decide_sync_valid |-> ratio_done);

  a_fit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_sync_valid |-> (frac >= -9'sd128) && (frac <= 9'sd128));

  a_span_even :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_sync_valid |-> !span_q[0] && (span_q >= 4'd2) && (span_q <= 4'(MaxSpan)));

  // One division per job, answered before the next is issued
  logic div_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_busy_q <= 1'b0;
    end else if (regs_dp_clear) begin
      div_busy_q <= 1'b0;
    end else if (fit_issue) begin
      div_busy_q <= 1'b1;
    end else if (div_out_valid) begin
      div_busy_q <= 1'b0;
    end
  end

  a_div_one :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) fit_issue |-> !div_busy_q);

endmodule

bind pyr_sync_decide pyr_sync_decide_chk u_pyr_sync_decide_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .regs_dp_clear     (regs_dp_clear),
    .decide_sync_valid (decide_sync_valid),
    .decide_sync_ready (decide_sync_ready),
    .decide_sync_result(decide_sync_result),
    .decide_sync_starts(decide_sync_starts),
    .fit_issue         (fit_issue),
    .div_out_valid     (div_out_valid),
    .peak_lag_q        (peak_lag_q),
    .start_first_q     (start_first_q),
    .span_q            (span_q),
    .mid_nominal_q     (mid_nominal_q),
    .peak_q            (peak_q),
    .best_excess_q     (best_excess_q),
    .floor_q           (floor_q),
    .far_floor_q       (far_floor_q),
    .far_floor_valid   (far_floor_valid),
    .far_floor_distance(far_floor_distance),
    .best_word_q       (best_word_q),
    .far_busy          (far_busy),
    .best_q            (best_q),
    .frac              (frac),
    .ratio_done        (ratio_done)
);
