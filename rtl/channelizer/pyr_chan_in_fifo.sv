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

  localparam int unsigned PtrW = $clog2(InFifoDepth);
  localparam int unsigned CountW = $clog2(InFifoDepth + 1);

  logic                in_fire;
  logic                pop_fire;
  logic   [CountW-1:0] count_q;
  logic   [CountW-1:0] count_next;
  logic                space_q;
  logic   [  PtrW-1:0] wr_ptr_q;
  logic   [  PtrW-1:0] rd_ptr_q;
  in_iq_t [NumAnt-1:0] mem        [InFifoDepth];

  // HANDSHAKE
  // Ready looks only at registered state and the reset inputs, never at valid.
  assign in_ready = rst_n && !regs_dp_drain && !regs_dp_clear && space_q;
  assign in_fire  = in_valid && in_ready;
  assign pop_fire = out_pop && out_valid;

  // FILL COUNT
  always_comb begin
    count_next = count_q;
    if (in_fire && !pop_fire) begin
      count_next = count_q + 1'b1;
    end else if (pop_fire && !in_fire) begin
      count_next = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      space_q <= 1'b1;
    end else if (regs_dp_clear) begin
      count_q <= '0;
      space_q <= 1'b1;
    end else if (in_fire || pop_fire) begin
      count_q <= count_next;
      space_q <= (count_next != CountW'(InFifoDepth));
    end
  end

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (regs_dp_clear) begin
      wr_ptr_q <= '0;
    end else if (in_fire) begin
      wr_ptr_q <= wr_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
    end else if (regs_dp_clear) begin
      rd_ptr_q <= '0;
    end else if (pop_fire) begin
      rd_ptr_q <= rd_ptr_q + 1'b1;
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (in_fire) begin
      mem[wr_ptr_q] <= in_data;
    end
  end

  assign out_valid = (count_q != '0);
  assign out_data  = mem[rd_ptr_q];

endmodule
