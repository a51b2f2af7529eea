// Removes the GMSK or 8PSK symbol rotation from samples at two samples per symbol.
module pyr_derotator
  import pyr_pkg::*;
  import pyr_sync_pkg::*;
#(
    parameter int unsigned TagW = 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     regs_dp_clear,
    input  logic                     in_valid,
    input  modulation_e              in_modulation,
    input  logic        [PhaseW-1:0] in_index,       // window sample modulo 32
    input  iq_t                      in_sample,
    input  logic        [  TagW-1:0] in_tag,
    output logic                     out_valid,
    output ch_iq_t                   out_sample,     // ChFrac fraction bits
    output logic        [  TagW-1:0] out_tag
);

  localparam int unsigned ProdW = 2 * CoefW;
  localparam int unsigned SumW = ProdW + 1;
  localparam int unsigned RoundShift = CoefW - 2 - ChFrac;  // Q1.14 product down to ChFrac
  localparam logic signed [SumW-1:0] RoundHalf = SumW'(1) <<< (RoundShift - 1);

  localparam logic [PhaseW-1:0] StepGmsk = 5'd4;  // pi/4 per sample
  localparam logic [PhaseW-1:0] Step8psk = 5'd3;  // 3pi/16 per sample

  typedef logic signed [CoefW-1:0] coef_t;

  // cos(k pi/16) in Q1.14, k = 0 .. 8
  function automatic coef_t quarter_cos(input logic [3:0] k);
    case (k)
      4'd0: return 16'sd16384;
      4'd1: return 16'sd16069;
      4'd2: return 16'sd15137;
      4'd3: return 16'sd13623;
      4'd4: return 16'sd11585;
      4'd5: return 16'sd9102;
      4'd6: return 16'sd6270;
      4'd7: return 16'sd3196;
      default: return 16'sd0;
    endcase
  endfunction

  // PHASE
  // The sample is turned by exp(j p pi/16) with p = -index * step modulo 32.
  logic  [PhaseW-1:0] phase;
  logic  [PhaseW-1:0] phase_step;
  logic  [       3:0] phase_k;
  logic  [       3:0] phase_k_mirror;
  coef_t              cos_next;
  coef_t              sin_next;

  assign phase_step = (in_modulation == MOD_8PSK) ? Step8psk : StepGmsk;
  assign phase = -(in_index * phase_step);
  assign phase_k = {1'b0, phase[2:0]};
  assign phase_k_mirror = 4'd8 - phase_k;

  always_comb begin
    unique case (phase[4:3])
      2'd0: begin
        cos_next = quarter_cos(phase_k);
        sin_next = quarter_cos(phase_k_mirror);
      end
      2'd1: begin
        cos_next = -quarter_cos(phase_k_mirror);
        sin_next = quarter_cos(phase_k);
      end
      2'd2: begin
        cos_next = -quarter_cos(phase_k);
        sin_next = -quarter_cos(phase_k_mirror);
      end
      default: begin
        cos_next = quarter_cos(phase_k_mirror);
        sin_next = -quarter_cos(phase_k);
      end
    endcase
  end

  // VALID AND TAG PIPELINE
  logic [DerotLatency-1:0] valid_q;
  logic [        TagW-1:0] tag_s1;
  logic [        TagW-1:0] tag_s2;
  logic [        TagW-1:0] tag_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (regs_dp_clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DerotLatency-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      tag_s1 <= in_tag;
    end
    if (valid_q[0]) begin
      tag_s2 <= tag_s1;
    end
    if (valid_q[1]) begin
      tag_s3 <= tag_s2;
    end
  end

  // S1 MULTIPLIER INPUTS
  coef_t sample_i_s1;
  coef_t sample_q_s1;
  coef_t cos_s1;
  coef_t sin_s1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      sample_i_s1 <= CoefW'(in_sample.i);
      sample_q_s1 <= CoefW'(in_sample.q);
      cos_s1      <= cos_next;
      sin_s1      <= sin_next;
    end
  end

  // S2 PRODUCTS
  logic signed [ProdW-1:0] i_cos_s2;
  logic signed [ProdW-1:0] q_sin_s2;
  logic signed [ProdW-1:0] i_sin_s2;
  logic signed [ProdW-1:0] q_cos_s2;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      i_cos_s2 <= sample_i_s1 * cos_s1;
      q_sin_s2 <= sample_q_s1 * sin_s1;
      i_sin_s2 <= sample_i_s1 * sin_s1;
      q_cos_s2 <= sample_q_s1 * cos_s1;
    end
  end

  // S3 SUMS AND ROUNDING
  logic signed [SumW-1:0] sum_i;
  logic signed [SumW-1:0] sum_q;
  logic signed [SumW-1:0] round_i;
  logic signed [SumW-1:0] round_q;
  ch_iq_t                 sample_s3;

  assign sum_i   = SumW'(i_cos_s2) - SumW'(q_sin_s2);
  assign sum_q   = SumW'(i_sin_s2) + SumW'(q_cos_s2);
  assign round_i = (sum_i + RoundHalf) >>> RoundShift;
  assign round_q = (sum_q + RoundHalf) >>> RoundShift;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      sample_s3.i <= $signed(round_i[ChW-1:0]);
      sample_s3.q <= $signed(round_q[ChW-1:0]);
    end
  end

  assign out_valid  = valid_q[DerotLatency-1];
  assign out_sample = sample_s3;
  assign out_tag    = tag_s3;

  // The upper bits of the rounded sums only repeat the sign.
  logic unused_round;
  assign unused_round = ^{round_i[SumW-1:ChW], round_q[SumW-1:ChW]};

endmodule
