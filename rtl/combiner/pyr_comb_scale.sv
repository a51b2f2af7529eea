// Sequential product of a sum and a reciprocal count, eleven multiplier bits a cycle.
module pyr_comb_scale
  import pyr_pkg::*;
  import pyr_comb_stage_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic                start,
    input  logic [ScaleInW-1:0] in_value,
    input  logic [  RecipW-1:0] in_recip,
    input  logic [         5:0] in_shift,  // right shift of the product, rounded half up
    output logic                done,
    output logic [ Sigma2W-1:0] result
);

  localparam int unsigned DigitW = 11;
  localparam int unsigned Digits = ScaleInW / DigitW;
  localparam int unsigned DigitCountW = $clog2(Digits + 1);
  localparam int unsigned SumW = RecipW + DigitW;
  localparam int unsigned ProductW = ScaleInW + RecipW;

  // DIGIT LOOP
  logic [DigitCountW-1:0] count;
  logic                   running;
  logic                   finish;
  logic [     RecipW-1:0] recip;
  logic [     RecipW-1:0] high;
  logic [   ScaleInW-1:0] low;
  logic [       SumW-1:0] sum;
  logic [            5:0] shift;

  assign sum = SumW'(high) + SumW'(low[DigitW-1:0]) * SumW'(recip);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      finish  <= 1'b0;
      count   <= '0;
    end else if (clear) begin
      running <= 1'b0;
      finish  <= 1'b0;
      count   <= '0;
    end else begin
      finish <= 1'b0;
      if (start && !running) begin
        running <= 1'b1;
        count   <= '0;
      end else if (running) begin
        count <= count + 1'b1;
        if (count == DigitCountW'(Digits - 1)) begin
          running <= 1'b0;
          finish  <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start && !running) begin
      recip <= in_recip;
      high  <= '0;
      low   <= in_value;
      shift <= in_shift;
    end else if (running) begin
      high <= RecipW'(sum >> DigitW);
      low  <= {sum[DigitW-1:0], low[ScaleInW-1:DigitW]};
    end
  end

  // ROUNDING AND CLAMP
  logic [ProductW-1:0] product;
  logic [ProductW-1:0] shifted;
  logic                round_bit;

  assign product   = {high, low};
  assign shifted   = product >> shift;
  assign round_bit = (shift != '0) && product[shift-1'b1];

  always_ff @(posedge clk) begin
    if (finish) begin
      if (shifted >= ProductW'({Sigma2W{1'b1}})) result <= '1;
      else result <= Sigma2W'(shifted) + Sigma2W'(round_bit);
    end
  end

  logic done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else if (clear) begin
      done_q <= 1'b0;
    end else begin
      done_q <= finish;
    end
  end

  assign done = done_q;

endmodule
