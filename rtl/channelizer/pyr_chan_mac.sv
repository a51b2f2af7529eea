// Twelve real-by-complex MACs that turn one branch of the history into one FFT input.
module pyr_chan_mac
  import pyr_pkg::*;
  import pyr_chan_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      regs_dp_clear,
    // beat, stage 0
    input  logic                      seq_mac_beat_s0,
    input  logic                      seq_mac_valid_s0,
    input  logic        [   PosW-1:0] seq_mac_pos_s0,
    // operands
    input  logic signed [ ProtoW-1:0] proto_mac_coef_s1[NumTaps],
    input  in_iq_t      [NumTaps-1:0] hist_mac_tap_s2,
    // branch output, stage 6
    output logic                      mac_fft_beat_s6,
    output logic                      mac_fft_valid_s6,
    output logic        [   PosW-1:0] mac_fft_pos_s6,
    output branch_iq_t                mac_fft_data_s6
);

  localparam int unsigned Stages = 6;
  localparam int unsigned NumPartials = NumTaps / 4;
  localparam int unsigned RoundW = AccW - BranchShift;
  localparam logic signed [AccW-1:0] RoundHalf = AccW'(1) <<< (BranchShift - 1);
  localparam logic signed [RoundW-1:0] BranchMax = $signed(
      {{(RoundW - BranchW + 1) {1'b0}}, {(BranchW - 1) {1'b1}}}
  );
  localparam logic signed [RoundW-1:0] BranchMin = $signed(
      {{(RoundW - BranchW + 1) {1'b1}}, {(BranchW - 1) {1'b0}}}
  );

  logic        [    Stages:1] beat_q;
  logic        [    Stages:1] valid_q;
  logic        [    PosW-1:0] pos_q    [   1:Stages];
  logic signed [  ProtoW-1:0] coef_s2  [    NumTaps];
  logic signed [MacProdW-1:0] prod_i_s3[    NumTaps];
  logic signed [MacProdW-1:0] prod_q_s3[    NumTaps];
  logic signed [    AccW-1:0] part_i_s4[NumPartials];
  logic signed [    AccW-1:0] part_q_s4[NumPartials];
  logic signed [    AccW-1:0] acc_i_s5;
  logic signed [    AccW-1:0] acc_q_s5;

  function automatic logic signed [BranchW-1:0] round_branch(input logic signed [AccW-1:0] acc);
    logic signed [  AccW-1:0] biased;
    logic signed [RoundW-1:0] shifted;
    biased  = acc + RoundHalf;
    shifted = RoundW'(biased >>> BranchShift);
    if (shifted > BranchMax) begin
      return $signed(BranchMax[BranchW-1:0]);
    end else if (shifted < BranchMin) begin
      return $signed(BranchMin[BranchW-1:0]);
    end
    return $signed(shifted[BranchW-1:0]);
  endfunction

  // BEAT TAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q  <= '0;
      valid_q <= '0;
    end else if (regs_dp_clear) begin
      beat_q  <= '0;
      valid_q <= '0;
    end else begin
      beat_q  <= {beat_q[Stages-1:1], seq_mac_beat_s0};
      valid_q <= {valid_q[Stages-1:1], seq_mac_valid_s0};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= Stages; stage++) begin
        pos_q[stage] <= '0;
      end
    end else begin
      pos_q[1] <= seq_mac_pos_s0;
      for (int stage = 2; stage <= Stages; stage++) begin
        pos_q[stage] <= pos_q[stage-1];
      end
    end
  end

  // MULTIPLIER INPUTS, STAGE 2
  always_ff @(posedge clk) begin
    if (beat_q[1]) begin
      coef_s2 <= proto_mac_coef_s1;
    end
  end

  // PRODUCTS, STAGE 3
  for (genvar tap = 0; tap < NumTaps; tap++) begin : g_mult
    always_ff @(posedge clk) begin
      if (beat_q[2]) begin
        prod_i_s3[tap] <= MacProdW'(coef_s2[tap]) * MacProdW'(hist_mac_tap_s2[tap].i);
        prod_q_s3[tap] <= MacProdW'(coef_s2[tap]) * MacProdW'(hist_mac_tap_s2[tap].q);
      end
    end
  end

  // PARTIAL SUMS, STAGE 4
  // Two adder levels per stage: twelve products to three partial sums, then to one.
  for (genvar part = 0; part < NumPartials; part++) begin : g_part
    logic signed [AccW-1:0] pair_i[2];
    logic signed [AccW-1:0] pair_q[2];

    for (genvar half = 0; half < 2; half++) begin : g_pair
      assign pair_i[half] = AccW'(prod_i_s3[4*part+2*half]) + AccW'(prod_i_s3[4*part+2*half+1]);
      assign pair_q[half] = AccW'(prod_q_s3[4*part+2*half]) + AccW'(prod_q_s3[4*part+2*half+1]);
    end

    always_ff @(posedge clk) begin
      if (beat_q[3]) begin
        part_i_s4[part] <= pair_i[0] + pair_i[1];
        part_q_s4[part] <= pair_q[0] + pair_q[1];
      end
    end
  end

  // SUM, STAGE 5
  always_ff @(posedge clk) begin
    if (beat_q[4]) begin
      acc_i_s5 <= part_i_s4[0] + part_i_s4[1] + part_i_s4[2];
      acc_q_s5 <= part_q_s4[0] + part_q_s4[1] + part_q_s4[2];
    end
  end

  // ROUND AND SATURATE, STAGE 6
  always_ff @(posedge clk) begin
    if (beat_q[5]) begin
      mac_fft_data_s6.i <= round_branch(acc_i_s5);
      mac_fft_data_s6.q <= round_branch(acc_q_s5);
    end
  end

  assign mac_fft_beat_s6  = beat_q[Stages];
  assign mac_fft_valid_s6 = valid_q[Stages];
  assign mac_fft_pos_s6   = pos_q[Stages];

endmodule
