// Input word queue of the resampler in flops, with a synchronous clear.
module pyr_resamp_fifo #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 24,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              in_valid,
    input  logic [ WIDTH-1:0] in_data,
    output logic              out_valid,
    input  logic              out_pop,
    output logic [ WIDTH-1:0] out_data,
    output logic [CountW-1:0] count
);

  localparam int unsigned PtrW = $clog2(DEPTH);
  localparam logic [PtrW-1:0] PtrLast = PtrW'(DEPTH - 1);

  logic [ WIDTH-1:0] mem      [DEPTH];
  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic              pop;

  assign pop = out_pop && out_valid;

  // POINTERS AND COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (clear) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (in_valid || pop) begin
      if (in_valid) begin
        wr_ptr_q <= (wr_ptr_q == PtrLast) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PtrLast) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CountW'(in_valid) - CountW'(pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (in_valid) begin
      mem[wr_ptr_q] <= in_data;
    end
  end

  assign out_valid = (count_q != '0);
  assign out_data  = mem[rd_ptr_q];
  assign count     = count_q;

endmodule
