// Checker for pyr_loop_hold.
module pyr_loop_hold_chk
  import pyr_pkg::*;
#(
    localparam int unsigned IndexW = FrameW + SlotW,
    localparam int unsigned OwedW = 3,
    localparam int unsigned DroppedW = 2
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               clear,
    input logic                               strobe_valid,
    input logic                               apply_valid,
    input logic [      OwedW-1:0]             owed_q,
    input logic [   DroppedW-1:0]             dropped_q,
    input logic [NumCarriers-1:0]             seen_q,
    input logic [NumCarriers-1:0][IndexW-1:0] last_q,
    input logic [NumCarriers-1:0]             pend_valid_q,
    input logic [NumCarriers-1:0][IndexW-1:0] pend_target_q
);

  // LATE PULSES
  a_owed_room :
  assert property (@(posedge clk) disable iff (!rst_n) owed_q <= OwedW'(5))
  else $error("pyr_loop_hold: %0d late pulses owed", owed_q);

  a_dropped_range :
  assert property (@(posedge clk) disable iff (!rst_n) dropped_q <= DroppedW'(2))
  else $error("pyr_loop_hold: %0d estimates dropped in one cycle", dropped_q);

  // APPLY
  a_apply_follows_strobe :
  assert property (@(posedge clk) disable iff (!rst_n || clear) strobe_valid |-> ##3 apply_valid)
  else $error("pyr_loop_hold: strobe without an apply");

  a_apply_only_after_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) apply_valid |-> $past(strobe_valid, 3))
  else $error("pyr_loop_hold: apply without a strobe");

  // HELD ESTIMATES
  // A held estimate always waits for a strobe that has not come yet.
  for (genvar c = 0; c < NumCarriers; c++) begin : g_carrier
    logic [IndexW-1:0] behind;

    assign behind = last_q[c] - pend_target_q[c];

    a_pending_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
                     pend_valid_q[c] && seen_q[c] |-> behind != '0 && behind[IndexW-1])
    else $error("pyr_loop_hold: carrier %0d holds an estimate whose strobe has passed", c);
  end

endmodule

bind pyr_loop_hold pyr_loop_hold_chk u_pyr_loop_hold_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .strobe_valid (strobe_valid),
    .apply_valid  (apply_valid),
    .owed_q       (owed_q),
    .dropped_q    (dropped_q),
    .seen_q       (seen_q),
    .last_q       (last_q),
    .pend_valid_q (pend_valid_q),
    .pend_target_q(pend_target_q)
);
