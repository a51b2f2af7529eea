// Four-tap interpolation of one antenna's I and Q with shared weights, rounded and saturated.
module pyr_resamp_fir
  import pyr_pkg::*;
#(
    localparam int unsigned WeightW = 19,
    localparam int unsigned WeightFrac = 17
) (
    input  logic                    clk,
    input  logic                    load_f2,
    input  logic                    load_f3,
    input  logic                    load_f4,
    input  logic                    load_f5,
    input  iq_t  [3:0]              window_f1,
    input  logic [3:0][WeightW-1:0] weight_f1,
    output iq_t                     sample_f5
);

  localparam int unsigned ProdW = IqW + WeightW;
  localparam int unsigned SumW = ProdW + 2;
  localparam int unsigned RoundW = SumW - WeightFrac;
  localparam logic signed [RoundW-1:0] OutMax = RoundW'((1 << (IqW - 1)) - 1);
  localparam logic signed [RoundW-1:0] OutMin = -RoundW'(1 << (IqW - 1));

  function automatic logic signed [IqW-1:0] saturate(input logic signed [RoundW-1:0] value);
    if (value > OutMax) begin
      return $signed(OutMax[IqW-1:0]);
    end else if (value < OutMin) begin
      return $signed(OutMin[IqW-1:0]);
    end
    return $signed(value[IqW-1:0]);
  endfunction

  // F2: PRODUCTS
  logic signed [ProdW-1:0] i_prod_f2[4];
  logic signed [ProdW-1:0] q_prod_f2[4];

  always_ff @(posedge clk) begin
    if (load_f2) begin
      for (int unsigned k = 0; k < 4; k++) begin
        i_prod_f2[k] <= ProdW'(window_f1[k].i) * ProdW'($signed(weight_f1[k]));
        q_prod_f2[k] <= ProdW'(window_f1[k].q) * ProdW'($signed(weight_f1[k]));
      end
    end
  end

  // F3: PAIR SUMS
  logic signed [SumW-1:0] i_low_f3;
  logic signed [SumW-1:0] i_high_f3;
  logic signed [SumW-1:0] q_low_f3;
  logic signed [SumW-1:0] q_high_f3;

  always_ff @(posedge clk) begin
    if (load_f3) begin
      i_low_f3  <= SumW'(i_prod_f2[0]) + SumW'(i_prod_f2[1]);
      i_high_f3 <= SumW'(i_prod_f2[2]) + SumW'(i_prod_f2[3]);
      q_low_f3  <= SumW'(q_prod_f2[0]) + SumW'(q_prod_f2[1]);
      q_high_f3 <= SumW'(q_prod_f2[2]) + SumW'(q_prod_f2[3]);
    end
  end

  // F4: TOTAL
  logic signed [SumW-1:0] i_sum_f4;
  logic signed [SumW-1:0] q_sum_f4;

  always_ff @(posedge clk) begin
    if (load_f4) begin
      i_sum_f4 <= i_low_f3 + i_high_f3;
      q_sum_f4 <= q_low_f3 + q_high_f3;
    end
  end

  // F5: ROUND HALF UP AND SATURATE
  logic signed [SumW-1:0] i_half;
  logic signed [SumW-1:0] q_half;
  logic                   unused_fraction;

  assign i_half = i_sum_f4 + SumW'(1 << (WeightFrac - 1));
  assign q_half = q_sum_f4 + SumW'(1 << (WeightFrac - 1));
  assign unused_fraction = ^{i_half[WeightFrac-1:0], q_half[WeightFrac-1:0]};

  always_ff @(posedge clk) begin
    if (load_f5) begin
      sample_f5.i <= saturate($signed(i_half[SumW-1:WeightFrac]));
      sample_f5.q <= saturate($signed(q_half[SumW-1:WeightFrac]));
    end
  end

endmodule
