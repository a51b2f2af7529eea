// One-frame input FIFO shared by the antennas, which move in lockstep.
module pyr_chan_in_fifo
  import pyr_pkg::*;
  import pyr_chan_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                regs_dp_clear,
    input  logic                regs_dp_drain,
    input  logic                in_valid,
    output logic                in_ready,
    input  in_iq_t [NumAnt-1:0] in_data,
    output logic                out_valid,
    input  logic                out_pop,
    output in_iq_t [NumAnt-1:0] out_data
);

  localparam int unsigned CountW = $clog2(InFifoDepth + 1);
  localparam int unsigned WordW = $bits(in_iq_t) * NumAnt;

  typedef in_iq_t [NumAnt-1:0] ant_word_t;

  logic              fifo_ready;
  logic [ WordW-1:0] fifo_in_data;
  logic [ WordW-1:0] fifo_out_data;
  logic [CountW-1:0] count_q;
  logic              space_q;

  // HANDSHAKE
  // Ready looks only at registered state and the reset inputs, never at valid.
  assign in_ready = fifo_ready && !regs_dp_drain;
  assign space_q = (count_q != CountW'(InFifoDepth));
  assign fifo_in_data = WordW'(in_data);
  assign out_data = ant_word_t'(fifo_out_data);

  pyr_fifo #(
      .WIDTH(WordW),
      .DEPTH(InFifoDepth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (regs_dp_clear),
      .in_valid (in_valid && !regs_dp_drain),
      .in_ready (fifo_ready),
      .in_data  (fifo_in_data),
      .out_valid(out_valid),
      .out_ready(out_pop),
      .out_data (fifo_out_data),
      .count    (count_q)
  );

endmodule
