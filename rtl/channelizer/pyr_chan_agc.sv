// AGC of one antenna's bin: gain of 2^(g/12) by shift and mantissa, rounded to 12-bit I/Q.
module pyr_chan_agc
  import pyr_pkg::*;
  import pyr_chan_pkg::*;
(
    input  logic        clk,
    input  logic        in_valid,
    input  bin_iq_t     in_data,
    input  gain_split_t in_gain,
    input  logic        valid_s1,
    input  logic        valid_s2,
    input  logic        valid_s3,
    output iq_t         out_sample_s4,
    output logic        out_clip_s4
);

  localparam int unsigned ShiftedW = FftOutW + (1 << GainShiftW) - 1;
  localparam int unsigned MidFullW = ShiftedW - AgcPreShift;
  localparam int unsigned ProdW = AgcMidW + MantissaW + 1;
  localparam int unsigned OutFullW = ProdW - AgcPostShift;
  localparam logic signed [ShiftedW-1:0] PreHalf = ShiftedW'(1) <<< (AgcPreShift - 1);
  localparam logic signed [ProdW-1:0] PostHalf = ProdW'(1) <<< (AgcPostShift - 1);
  localparam logic signed [MidFullW-1:0] MidMax = $signed(
      {{(MidFullW - AgcMidW + 1) {1'b0}}, {(AgcMidW - 1) {1'b1}}}
  );
  localparam logic signed [MidFullW-1:0] MidMin = $signed(
      {{(MidFullW - AgcMidW + 1) {1'b1}}, {(AgcMidW - 1) {1'b0}}}
  );
  localparam logic signed [OutFullW-1:0] OutMax = $signed(
      {{(OutFullW - IqW + 1) {1'b0}}, {(IqW - 1) {1'b1}}}
  );
  localparam logic signed [OutFullW-1:0] OutMin = $signed(
      {{(OutFullW - IqW + 1) {1'b1}}, {(IqW - 1) {1'b0}}}
  );

  typedef struct packed {
    logic signed [AgcMidW-1:0] value;
    logic                      clip;
  } mid_t;

  typedef struct packed {
    logic signed [IqW-1:0] value;
    logic                  clip;
  } out_t;

  bin_iq_t                     x_s1;
  gain_split_t                 gain_s1;
  logic        [MantissaW-1:0] mantissa;
  mid_t                        mid_i;
  mid_t                        mid_q;
  logic signed [  AgcMidW-1:0] y_i_s2;
  logic signed [  AgcMidW-1:0] y_q_s2;
  logic                        clip_s2;
  logic        [MantissaW-1:0] mantissa_s2;
  logic signed [    ProdW-1:0] prod_i_s3;
  logic signed [    ProdW-1:0] prod_q_s3;
  logic                        clip_s3;
  out_t                        out_i;
  out_t                        out_q;

  // Coarse gain: shift by whole octaves, round away 7 bits, saturate to 16 bits.
  function automatic mid_t coarse(input logic signed [FftOutW-1:0] value,
                                  input logic [GainShiftW-1:0] shift);
    logic signed [ShiftedW-1:0] shifted;
    logic signed [MidFullW-1:0] rounded;
    mid_t result;
    shifted = ShiftedW'(value) <<< shift;
    rounded = MidFullW'((shifted + PreHalf) >>> AgcPreShift);
    result.clip = (rounded > MidMax) || (rounded < MidMin);
    if (rounded > MidMax) begin
      result.value = $signed(MidMax[AgcMidW-1:0]);
    end else if (rounded < MidMin) begin
      result.value = $signed(MidMin[AgcMidW-1:0]);
    end else begin
      result.value = $signed(rounded[AgcMidW-1:0]);
    end
    return result;
  endfunction

  // Fine gain after the mantissa product: round away 19 bits, saturate to 12 bits.
  function automatic out_t fine(input logic signed [ProdW-1:0] product);
    logic signed [OutFullW-1:0] rounded;
    out_t result;
    rounded = OutFullW'((product + PostHalf) >>> AgcPostShift);
    result.clip = (rounded > OutMax) || (rounded < OutMin);
    if (rounded > OutMax) begin
      result.value = $signed(OutMax[IqW-1:0]);
    end else if (rounded < OutMin) begin
      result.value = $signed(OutMin[IqW-1:0]);
    end else begin
      result.value = $signed(rounded[IqW-1:0]);
    end
    return result;
  endfunction

  // INPUT REGISTER, STAGE 1
  always_ff @(posedge clk) begin
    if (in_valid) begin
      x_s1    <= in_data;
      gain_s1 <= in_gain;
    end
  end

  // COARSE GAIN, STAGE 2
  pyr_chan_gain_rom u_rom (
      .index   (gain_s1.rem),
      .mantissa(mantissa)
  );

  assign mid_i = coarse(x_s1.i, gain_s1.shift);
  assign mid_q = coarse(x_s1.q, gain_s1.shift);

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      y_i_s2      <= mid_i.value;
      y_q_s2      <= mid_q.value;
      clip_s2     <= mid_i.clip || mid_q.clip;
      mantissa_s2 <= mantissa;
    end
  end

  // MANTISSA PRODUCT, STAGE 3
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      prod_i_s3 <= ProdW'(y_i_s2) * ProdW'($signed({1'b0, mantissa_s2}));
      prod_q_s3 <= ProdW'(y_q_s2) * ProdW'($signed({1'b0, mantissa_s2}));
      clip_s3   <= clip_s2;
    end
  end

  // ROUND AND SATURATE, STAGE 4
  assign out_i = fine(prod_i_s3);
  assign out_q = fine(prod_q_s3);

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      out_sample_s4.i <= out_i.value;
      out_sample_s4.q <= out_q.value;
      out_clip_s4     <= clip_s3 || out_i.clip || out_q.clip;
    end
  end

endmodule
