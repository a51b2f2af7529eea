// Complex derotation of one antenna sample by a cosine and sine pair, rounded and saturated.
module pyr_nco_derot
  import pyr_pkg::*;
#(
    localparam int unsigned TrigW = 16,
    localparam int unsigned TrigFrac = 15
) (
    input  logic                    clk,
    input  logic                    load_s6,
    input  logic                    load_s7,
    input  logic                    load_s8,
    input  iq_t                     sample_s5,
    input  logic signed [TrigW-1:0] cos_s5,
    input  logic signed [TrigW-1:0] sin_s5,
    output iq_t                     sample_s8
);

  localparam int unsigned ProdW = IqW + TrigW;
  localparam int unsigned SumW = ProdW + 1;
  localparam int unsigned RoundW = SumW - TrigFrac;
  localparam logic signed [SumW-1:0] Half = SumW'(1) <<< (TrigFrac - 1);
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

  // S6: PRODUCTS
  logic signed [ProdW-1:0] ic_s6;
  logic signed [ProdW-1:0] qs_s6;
  logic signed [ProdW-1:0] qc_s6;
  logic signed [ProdW-1:0] is_s6;

  always_ff @(posedge clk) begin
    if (load_s6) begin
      ic_s6 <= ProdW'(sample_s5.i) * ProdW'(cos_s5);
      qs_s6 <= ProdW'(sample_s5.q) * ProdW'(sin_s5);
      qc_s6 <= ProdW'(sample_s5.q) * ProdW'(cos_s5);
      is_s6 <= ProdW'(sample_s5.i) * ProdW'(sin_s5);
    end
  end

  // S7: SUMS
  // (i + jq)(cos - j sin) = (i cos + q sin) + j(q cos - i sin)
  logic signed [SumW-1:0] i_sum_s7;
  logic signed [SumW-1:0] q_sum_s7;

  always_ff @(posedge clk) begin
    if (load_s7) begin
      i_sum_s7 <= SumW'(ic_s6) + SumW'(qs_s6);
      q_sum_s7 <= SumW'(qc_s6) - SumW'(is_s6);
    end
  end

  // S8: ROUND HALF UP AND SATURATE
  logic signed [SumW-1:0] i_half;
  logic signed [SumW-1:0] q_half;

  logic unused_fraction;

  assign i_half = i_sum_s7 + Half;
  assign q_half = q_sum_s7 + Half;
  assign unused_fraction = ^{i_half[TrigFrac-1:0], q_half[TrigFrac-1:0]};

  always_ff @(posedge clk) begin
    if (load_s8) begin
      sample_s8.i <= saturate($signed(i_half[SumW-1:TrigFrac]));
      sample_s8.q <= saturate($signed(q_half[SumW-1:TrigFrac]));
    end
  end

endmodule
