// Input FIFO per antenna, joined so that one pop takes the same sample from every antenna.
module pyr_chan_in_fifo
  import pyr_pkg::*;
  import pyr_chan_pkg::*;
#(
    parameter  int unsigned NumAnt = 4,
    parameter  int unsigned Depth  = InFifoDepth,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                regs_dp_drain,
    // antenna ports
    input  logic   [NumAnt-1:0] in_valid,
    output logic   [NumAnt-1:0] in_ready,
    input  in_iq_t [NumAnt-1:0] in_data,
    output logic   [NumAnt-1:0] in_full,
    // joined samples
    output logic                out_valid,
    input  logic                out_pop,
    output in_iq_t [NumAnt-1:0] out_data
);

  logic [NumAnt-1:0]             fifo_ready;
  logic [NumAnt-1:0]             fifo_valid;
  logic [NumAnt-1:0][CountW-1:0] fill;
  logic                          join_fire;

  // JOIN
  // The FIFOs have no clear. What they hold at a soft reset is joined first after it, so the
  // antennas keep their alignment. The drain holds the ports and the join, and the register
  // block raises the clear only under the drain.
  assign out_valid = (&fifo_valid) && !regs_dp_drain;
  assign join_fire = out_valid && out_pop;

  // ANTENNA FIFOS
  for (genvar a = 0; a < NumAnt; a++) begin : g_ant

    pyr_fifo #(
        .WIDTH($bits(in_iq_t)),
        .DEPTH(Depth)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (1'b0),
        .in_valid (in_valid[a] && !regs_dp_drain),
        .in_ready (fifo_ready[a]),
        .in_data  (in_data[a]),
        .out_valid(fifo_valid[a]),
        .out_ready(join_fire),
        .out_data (out_data[a]),
        .count    (fill[a])
    );

    // Ready is the FIFO's registered room flag gated by the reset and the drain, so no
    // tvalid reaches any tready.
    assign in_ready[a] = fifo_ready[a] && !regs_dp_drain;
    assign in_full[a]  = (fill[a] == CountW'(Depth));

  end

endmodule
