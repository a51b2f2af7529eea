// Twiddle multiplier between two radix-2^2 levels of the FFT, rounded and saturated to its input width.
module pyr_chan_fft_twiddle
  import pyr_chan_pkg::*;
#(
    parameter int unsigned W = 20,
    parameter int unsigned Level = 0  // 0: W64 after the first level, 1: W16 after the second
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   regs_dp_clear,
    input  logic                   in_beat,
    input  logic                   in_valid,
    input  logic        [PosW-1:0] in_pos,
    input  logic signed [   W-1:0] in_re,
    input  logic signed [   W-1:0] in_im,
    output logic                   out_beat,
    output logic                   out_valid,
    output logic        [PosW-1:0] out_pos,
    output logic signed [   W-1:0] out_re,
    output logic signed [   W-1:0] out_im
);

  localparam int unsigned Stages = 3;
  localparam int unsigned ProdW = W + TwiddleW;
  localparam int unsigned SumW = ProdW + 1;
  localparam int unsigned RoundW = SumW - TwiddleFrac;
  localparam logic signed [SumW-1:0] RoundHalf = SumW'(1) <<< (TwiddleFrac - 1);
  localparam logic signed [RoundW-1:0] OutMax = $signed(
      {{(RoundW - W + 1) {1'b0}}, {(W - 1) {1'b1}}}
  );
  localparam logic signed [RoundW-1:0] OutMin = $signed(
      {{(RoundW - W + 1) {1'b1}}, {(W - 1) {1'b0}}}
  );

  logic        [    Stages:1] beat_q;
  logic        [    Stages:1] valid_q;
  logic        [    PosW-1:0] pos_q      [1:Stages];
  logic        [         5:0] exponent;
  logic signed [TwiddleW-1:0] tw_re;
  logic signed [TwiddleW-1:0] tw_im;
  logic signed [TwiddleW-1:0] tw_re_s1;
  logic signed [TwiddleW-1:0] tw_im_s1;
  logic signed [       W-1:0] x_re_s1;
  logic signed [       W-1:0] x_im_s1;
  logic signed [   ProdW-1:0] prod_rr_s2;
  logic signed [   ProdW-1:0] prod_ii_s2;
  logic signed [   ProdW-1:0] prod_ri_s2;
  logic signed [   ProdW-1:0] prod_ir_s2;
  logic signed [    SumW-1:0] sum_re;
  logic signed [    SumW-1:0] sum_im;

  function automatic logic signed [W-1:0] round_out(input logic signed [SumW-1:0] value);
    logic signed [RoundW-1:0] shifted;
    shifted = RoundW'((value + RoundHalf) >>> TwiddleFrac);
    if (shifted > OutMax) begin
      return $signed(OutMax[W-1:0]);
    end else if (shifted < OutMin) begin
      return $signed(OutMin[W-1:0]);
    end
    return $signed(shifted[W-1:0]);
  endfunction

  // EXPONENT
  // Position {k1, k2, n} of a level's block takes W^(n * (k1 + 2 * k2)), built from the
  // two partial products of n with the bits k1 and k2.
  logic [5:0] step;
  logic       k1;
  logic       k2;

  if (Level == 0) begin : g_w64
    assign step = {2'b00, in_pos[3:0]};
    assign k1   = in_pos[5];
    assign k2   = in_pos[4];
  end else begin : g_w16
    assign step = {2'b00, in_pos[1:0], 2'b00};
    assign k1   = in_pos[3];
    assign k2   = in_pos[2];
  end

  assign exponent = (k1 ? step : 6'd0) + (k2 ? {step[4:0], 1'b0} : 6'd0);

  pyr_chan_twiddle_rom u_rom (
      .index(exponent),
      .tw_re(tw_re),
      .tw_im(tw_im)
  );

  // BEAT TAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q  <= '0;
      valid_q <= '0;
      for (int stage = 1; stage <= Stages; stage++) begin
        pos_q[stage] <= '0;
      end
    end else if (regs_dp_clear) begin
      beat_q  <= '0;
      valid_q <= '0;
      for (int stage = 1; stage <= Stages; stage++) begin
        pos_q[stage] <= '0;
      end
    end else begin
      beat_q   <= {beat_q[Stages-1:1], in_beat};
      valid_q  <= {valid_q[Stages-1:1], in_valid && in_beat};
      pos_q[1] <= in_pos;
      for (int stage = 2; stage <= Stages; stage++) begin
        pos_q[stage] <= pos_q[stage-1];
      end
    end
  end

  // MULTIPLIER INPUTS, STAGE 1
  always_ff @(posedge clk) begin
    if (in_beat) begin
      x_re_s1  <= in_re;
      x_im_s1  <= in_im;
      tw_re_s1 <= tw_re;
      tw_im_s1 <= tw_im;
    end
  end

  // PRODUCTS, STAGE 2
  always_ff @(posedge clk) begin
    if (beat_q[1]) begin
      prod_rr_s2 <= ProdW'(x_re_s1) * ProdW'(tw_re_s1);
      prod_ii_s2 <= ProdW'(x_im_s1) * ProdW'(tw_im_s1);
      prod_ri_s2 <= ProdW'(x_re_s1) * ProdW'(tw_im_s1);
      prod_ir_s2 <= ProdW'(x_im_s1) * ProdW'(tw_re_s1);
    end
  end

  // SUM, ROUND AND SATURATE, STAGE 3
  assign sum_re = SumW'(prod_rr_s2) - SumW'(prod_ii_s2);
  assign sum_im = SumW'(prod_ri_s2) + SumW'(prod_ir_s2);

  always_ff @(posedge clk) begin
    if (beat_q[2]) begin
      out_re <= round_out(sum_re);
      out_im <= round_out(sum_im);
    end
  end

  assign out_beat  = beat_q[Stages];
  assign out_valid = valid_q[Stages];
  assign out_pos   = pos_q[Stages];

endmodule
