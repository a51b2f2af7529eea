// Checker for the antenna input FIFOs and their join.
module pyr_chan_in_fifo_chk
  import pyr_pkg::*;
  import pyr_chan_pkg::*;
#(
    parameter  int unsigned NumAnt = 4,
    parameter  int unsigned Depth  = InFifoDepth,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            regs_dp_drain,
    input logic   [NumAnt-1:0]             in_valid,
    input logic   [NumAnt-1:0]             in_ready,
    input in_iq_t [NumAnt-1:0]             in_data,
    input logic   [NumAnt-1:0]             in_full,
    input logic                            out_valid,
    input logic                            out_pop,
    input in_iq_t [NumAnt-1:0]             out_data,
    input logic                            join_idle,
    input logic   [NumAnt-1:0][CountW-1:0] fill
);

  localparam int unsigned IndexW = $clog2(Depth) + 2;  // indices wrap well past the depth
  localparam int unsigned ShadowDepth = 2 ** (IndexW - 1);

  logic   [NumAnt-1:0]             in_fire;
  logic                            join_fire;
  logic   [NumAnt-1:0][IndexW-1:0] accepted_q;
  logic   [IndexW-1:0]             joined_q;
  logic   [NumAnt-1:0]             room;
  in_iq_t                          shadow_q   [NumAnt][ShadowDepth];

  assign in_fire   = in_valid & in_ready;
  assign join_fire = out_valid && out_pop;

  for (genvar a = 0; a < NumAnt; a++) begin : g_room
    assign room[a] = (32'(fill[a]) < Depth);
  end

  // REFERENCE COUNTS
  // Counted from rst_n only, because the FIFOs keep their samples through the soft reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= '0;
      joined_q   <= '0;
    end else begin
      for (int a = 0; a < int'(NumAnt); a++) begin
        if (in_fire[a]) begin
          accepted_q[a] <= accepted_q[a] + 1'b1;
        end
      end
      if (join_fire) begin
        joined_q <= joined_q + 1'b1;
      end
    end
  end

  // SCOREBOARD
  // Sample k of an antenna is kept at k modulo twice the depth, which no later sample can
  // reach before k is joined.
  always_ff @(posedge clk) begin
    for (int a = 0; a < int'(NumAnt); a++) begin
      if (rst_n && in_fire[a]) begin
        shadow_q[a][accepted_q[a][IndexW-2:0]] <= in_data[a];
      end
    end
  end

  // RESET AND READY
  // Sampling the reset as data is intended here.
  /* verilator lint_off SYNCASYNCNET */
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> in_ready == '0)
  else $error("antenna ready high in reset");

  // The reset term keeps the check exact in the cycle of the release, where a simulator may
  // take the disable from the new reset value and the operands from the old.
  a_ready_is_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_ready == (room & {NumAnt{!regs_dp_drain && rst_n}}))
  else $error("antenna ready %b differs from the registered room %b", in_ready, room);
  /* verilator lint_on SYNCASYNCNET */

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) in_full == ~room)
  else $error("FIFO full flags %b, expected %b", in_full, ~room);

  // JOIN
  a_join_needs_all :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !has_empty(fill))
  else $error("join offered with an empty antenna FIFO");

  a_pop_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_pop |-> out_valid)
  else $error("input FIFOs popped without a joined sample");

  a_join_all_filled :
  assert property (@(posedge clk) disable iff (!rst_n) !has_empty(fill) |-> out_valid)
  else $error("join held with a sample in every FIFO");

  a_join_idle_flag :
  assert property (@(posedge clk) disable iff (!rst_n) join_idle == has_empty(fill))
  else $error("join idle flag %b with FIFO fills %p", join_idle, fill);

  // Nothing enters during the drain, so once some FIFO is empty no set can form before the
  // clear.
  a_idle_held_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_dp_drain && join_idle |=> join_idle || !regs_dp_drain)
  else $error("join busy again during the soft reset");

  for (genvar a = 0; a < NumAnt; a++) begin : g_ant_chk

    a_data_known :
    assert property (@(posedge clk) disable iff (!rst_n) in_fire[a] |-> !$isunknown(in_data[a]))
    else $error("antenna %0d: unknown sample accepted", a);

    a_fill_balance :
    assert property (@(posedge clk) disable iff (!rst_n)
        accepted_q[a] - joined_q == IndexW'(fill[a]))
    else
      $error(
          "antenna %0d: %0d accepted, %0d joined, FIFO holds %0d",
          a,
          accepted_q[a],
          joined_q,
          fill[a]
      );

    a_joined_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        join_fire |-> out_data[a] == shadow_q[a][joined_q[IndexW-2:0]])
    else
      $error("antenna %0d: joined sample %0d is not the one accepted with that index", a, joined_q);

    for (genvar b = a + 1; b < NumAnt; b++) begin : g_pair
      logic [IndexW-1:0] lead;  // accepted on a less accepted on b, two's complement
      logic [IndexW-1:0] skew;

      assign lead = accepted_q[a] - accepted_q[b];
      assign skew = lead[IndexW-1] ? -lead : lead;

      a_skew_bound :
      assert property (@(posedge clk) disable iff (!rst_n) skew <= IndexW'(Depth))
      else $error("antennas %0d and %0d accepted counts %0d apart", a, b, skew);
    end

    c_full_alone :
    cover property (@(posedge clk) disable iff (!rst_n) in_full[a] && has_empty(fill));

    c_kept_over_soft_reset :
    cover property (@(posedge clk) disable iff (!rst_n) $fell(regs_dp_drain) && (fill[a] != '0));

  end

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) in_full != '0);

  c_join_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n) regs_dp_drain && join_fire);

  c_join_after_wait :
  cover property (@(posedge clk) disable iff (!rst_n) has_empty(fill) ##1 join_fire);

  // HELPERS
  function automatic logic has_empty(input logic [NumAnt-1:0][CountW-1:0] counts);
    has_empty = 1'b0;
    for (int a = 0; a < int'(NumAnt); a++) begin
      has_empty |= (counts[a] == '0);
    end
  endfunction

endmodule

bind pyr_chan_in_fifo pyr_chan_in_fifo_chk #(
    .NumAnt(NumAnt),
    .Depth (Depth)
) u_pyr_chan_in_fifo_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .regs_dp_drain(regs_dp_drain),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .in_data      (in_data),
    .in_full      (in_full),
    .out_valid    (out_valid),
    .out_pop      (out_pop),
    .out_data     (out_data),
    .join_idle    (join_idle),
    .fill         (fill)
);
