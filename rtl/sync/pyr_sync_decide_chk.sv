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
    input logic                          fit_issue,
    input logic                          div_out_valid,
    input logic         [      LagW-1:0] peak_lag_q,
    input logic         [      LagW-1:0] best_start_q,
    input logic         [     SpanW-1:0] span_q,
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
  ));

  a_peak_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_sync_valid |-> (peak_lag_q >= best_start_q)
        && (32'(peak_lag_q) < 32'(best_start_q) + 32'(span_q)));

  // Some window of the chosen pass holds the peak, so its excess is at most the best window's.
  a_window_holds_peak :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_sync_valid |-> 39'(peak_q) <= 39'(best_excess_q) + 39'(floor_q));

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

  // LS placement from the kept energies, which the two scans leave in place. Returns s*, and
  // the first lag of the largest energy in top.
  function automatic int place_start(input logic [LagEnergyW-1:0] energy[NumLags], input int span,
                                     input logic [LagEnergyW-1:0] floor, output int top);
    longint level;
    longint sum;
    longint best_sum;
    int lead;
    int trail;
    int first;
    int last;
    int best;
    int lags;
    lags = NumLags;
    top  = 0;
    for (int l = 1; l < lags; l++) begin
      if (energy[l] > energy[top]) top = l;
    end
    level = longint'(floor) + longint'(energy[top][LagEnergyW-1:4]);
    lead  = -1;
    trail = -1;
    for (int l = top - span + 1; l < top + span; l++) begin
      if (l >= 0 && l < lags && longint'(energy[l]) >= level) begin
        if (lead < 0) lead = l;
        trail = l;
      end
    end
    if (lead < 0) begin
      lead  = top;
      trail = top;
    end
    first = (top - span + 1 > 0) ? top - span + 1 : 0;
    last  = (top < lags - span) ? top : lags - span;
    for (int margin = 1; margin >= 0; margin--) begin
      int low;
      int high;
      low  = (trail + margin - span + 1 > 0) ? trail + margin - span + 1 : 0;
      high = (lead - margin < lags - span) ? lead - margin : lags - span;
      if (low <= high) begin
        first = low;
        last  = high;
        break;
      end
    end
    best     = first;
    best_sum = -1;
    for (int start = first; start <= last; start++) begin
      sum = 0;
      for (int l = start; l < start + span; l++) sum += longint'(energy[l]);
      if (sum > best_sum) begin
        best     = start;
        best_sum = sum;
      end
    end
    return best;
  endfunction

  int place_top;
  int place_expected;

  always_comb begin
    place_expected = place_start(best_q, int'(span_q), floor_q, place_top);
  end

  a_place_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_sync_valid |-> (32'(best_start_q) == place_expected)
        && (32'(peak_lag_q) == place_top) && (peak_q == best_q[peak_lag_q]));

  // The far sum is complete before a result is offered.
  a_far_drained :
  assert property (@(posedge clk) disable iff (!rst_n) decide_sync_valid |-> !far_busy);

  // The no-burst and ambiguity limits are complete before a result is offered.
  a_result_after_ratio :
  assert property (@(posedge clk) disable iff (!rst_n) decide_sync_valid |-> ratio_done);

  a_start_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide_sync_valid |-> 32'(best_start_q) + 32'(span_q) <= NumLags);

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
    .fit_issue         (fit_issue),
    .div_out_valid     (div_out_valid),
    .peak_lag_q        (peak_lag_q),
    .best_start_q      (best_start_q),
    .span_q            (span_q),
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
