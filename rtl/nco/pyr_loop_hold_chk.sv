// Checker for pyr_loop_hold.
module pyr_loop_hold_chk
  import pyr_pkg::*;
#(
    localparam int unsigned IndexW = FrameW + SlotW,
    localparam int unsigned Depth = 2,
    localparam int unsigned OwedW = 7,
    localparam int unsigned OwedMax = Depth * NumCarriers + 4,
    localparam int unsigned HoldAhead = 3
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           clear,
    input logic                                           strobe_valid,
    input logic                                           apply_valid,
    input logic [      OwedW-1:0]                         owed_q,
    input logic                                           est_late,
    input logic                                           est_replace,
    input logic                                           est_reject,
    input logic [NumCarriers-1:0]                         seen_q,
    input logic [NumCarriers-1:0][IndexW-1:0]             last_q,
    input logic [NumCarriers-1:0][ Depth-1:0]             pend_valid_q,
    input logic [NumCarriers-1:0][ Depth-1:0][IndexW-1:0] pend_target_q
);

  // LATE PULSES
  a_owed_room :
  assert property (@(posedge clk) disable iff (!rst_n) owed_q <= OwedW'(OwedMax))
  else $error("pyr_loop_hold: %0d late pulses owed", owed_q);

  // An arriving estimate is dropped for one reason at most, so with the two that a
  // strobe can drop, the drops of a cycle fit the two-bit count.
  a_one_arrival_drop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {est_late, est_replace, est_reject}
  ))
  else $error("pyr_loop_hold: an arriving estimate dropped twice");

  // APPLY
  a_apply_follows_strobe :
  assert property (@(posedge clk) disable iff (!rst_n || clear) strobe_valid |-> ##3 apply_valid)
  else $error("pyr_loop_hold: strobe without an apply");

  a_apply_only_after_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) apply_valid |-> $past(strobe_valid, 3))
  else $error("pyr_loop_hold: apply without a strobe");

  // HELD ESTIMATES
  // After the carrier's first strobe a held estimate waits for one of the next three
  // strobes, and the two estimates of a carrier wait for different strobes.
  for (genvar c = 0; c < NumCarriers; c++) begin : g_carrier
    a_targets_differ :
    assert property (@(posedge clk) disable iff (!rst_n)
                     pend_valid_q[c] == '1 |-> pend_target_q[c][0] != pend_target_q[c][1])
    else $error("pyr_loop_hold: carrier %0d holds two estimates for one strobe", c);

    for (genvar k = 0; k < Depth; k++) begin : g_entry
      logic [IndexW-1:0] ahead;

      assign ahead = pend_target_q[c][k] - last_q[c];

      a_pending_ahead :
      assert property (@(posedge clk) disable iff (!rst_n)
                       pend_valid_q[c][k] && seen_q[c] |-> ahead != '0 && ahead <= IndexW'(HoldAhead))
      else $error("pyr_loop_hold: carrier %0d holds an estimate whose strobe has passed", c);
    end
  end

endmodule

bind pyr_loop_hold pyr_loop_hold_chk u_pyr_loop_hold_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .strobe_valid (strobe_valid),
    .apply_valid  (apply_valid),
    .owed_q       (owed_q),
    .est_late     (est_late),
    .est_replace  (est_replace),
    .est_reject   (est_reject),
    .seen_q       (seen_q),
    .last_q       (last_q),
    .pend_valid_q (pend_valid_q),
    .pend_target_q(pend_target_q)
);
