// Checker for the channelizer input FIFO.
module pyr_chan_in_fifo_chk
  import pyr_pkg::*;
  import pyr_chan_pkg::*;
#(
    parameter  int unsigned NumAnt = 4,
    localparam int unsigned CountW = $clog2(InFifoDepth + 1)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                regs_dp_clear,
    input logic                regs_dp_drain,
    input logic                in_valid,
    input logic                in_ready,
    input in_iq_t [NumAnt-1:0] in_data,
    input logic                out_valid,
    input logic                out_pop,
    input logic   [CountW-1:0] count_q,
    input logic                space_q
);

  // HANDSHAKE
  a_ready_low_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) (regs_dp_drain || regs_dp_clear) |-> !in_ready)
  else $error("input ready high during drain or clear");

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready |-> !$isunknown(
      in_data
  ))
  else $error("unknown antenna sample accepted");

  // FILL LEVEL
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ready |-> count_q < CountW'(InFifoDepth))
  else $error("input FIFO written while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_pop |-> out_valid)
  else $error("input FIFO popped while empty");

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CountW'(InFifoDepth))
  else $error("input FIFO count %0d past its depth", count_q);

  a_space_flag :
  assert property (@(posedge clk) disable iff (!rst_n) space_q == (count_q != CountW'(InFifoDepth)))
  else $error("input FIFO space flag disagrees with the count");

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) regs_dp_clear |=> count_q == '0)
  else $error("input FIFO not empty after clear");

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count_q == CountW'(InFifoDepth));

endmodule

bind pyr_chan_in_fifo pyr_chan_in_fifo_chk #(
    .NumAnt(NumAnt)
) u_pyr_chan_in_fifo_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .regs_dp_clear(regs_dp_clear),
    .regs_dp_drain(regs_dp_drain),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .in_data      (in_data),
    .out_valid    (out_valid),
    .out_pop      (out_pop),
    .count_q      (count_q),
    .space_q      (space_q)
);
