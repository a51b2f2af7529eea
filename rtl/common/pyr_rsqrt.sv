// Pipelined reciprocal square root: table seed, then two Newton steps.
module pyr_rsqrt #(
    parameter  int unsigned IN_W  = 48,
    localparam int unsigned ExpW  = (IN_W > 2) ? $clog2((IN_W + 1) / 2) : 1,
    localparam int unsigned MantW = 24
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [ IN_W-1:0] in_x,
    output logic             out_valid,
    output logic             out_zero,
    output logic [MantW-1:0] out_mant,
    output logic [ ExpW-1:0] out_exp
);

  localparam int unsigned LeadW = (IN_W > 1) ? $clog2(IN_W) : 1;
  localparam int unsigned Stages = 12;

  // SEED TABLE
  // Index is the exponent parity and the five bits after the leading one. Each entry holds
  // y0 (Q0.9, balancing the relative error at both ends of its interval) and y0^2 (Q0.16).
  function automatic logic [24:0] seed_lookup(input logic [5:0] index);
    case (index)
      6'd0: seed_lookup = {9'd508, 16'd64516};
      6'd1: seed_lookup = {9'd500, 16'd62500};
      6'd2: seed_lookup = {9'd493, 16'd60762};
      6'd3: seed_lookup = {9'd486, 16'd59049};
      6'd4: seed_lookup = {9'd479, 16'd57360};
      6'd5: seed_lookup = {9'd473, 16'd55932};
      6'd6: seed_lookup = {9'd467, 16'd54522};
      6'd7: seed_lookup = {9'd461, 16'd53130};
      6'd8: seed_lookup = {9'd455, 16'd51756};
      6'd9: seed_lookup = {9'd450, 16'd50625};
      6'd10: seed_lookup = {9'd444, 16'd49284};
      6'd11: seed_lookup = {9'd439, 16'd48180};
      6'd12: seed_lookup = {9'd434, 16'd47089};
      6'd13: seed_lookup = {9'd429, 16'd46010};
      6'd14: seed_lookup = {9'd425, 16'd45156};
      6'd15: seed_lookup = {9'd420, 16'd44100};
      6'd16: seed_lookup = {9'd416, 16'd43264};
      6'd17: seed_lookup = {9'd412, 16'd42436};
      6'd18: seed_lookup = {9'd408, 16'd41616};
      6'd19: seed_lookup = {9'd404, 16'd40804};
      6'd20: seed_lookup = {9'd400, 16'd40000};
      6'd21: seed_lookup = {9'd396, 16'd39204};
      6'd22: seed_lookup = {9'd392, 16'd38416};
      6'd23: seed_lookup = {9'd389, 16'd37830};
      6'd24: seed_lookup = {9'd385, 16'd37056};
      6'd25: seed_lookup = {9'd382, 16'd36481};
      6'd26: seed_lookup = {9'd379, 16'd35910};
      6'd27: seed_lookup = {9'd375, 16'd35156};
      6'd28: seed_lookup = {9'd372, 16'd34596};
      6'd29: seed_lookup = {9'd369, 16'd34040};
      6'd30: seed_lookup = {9'd366, 16'd33489};
      6'd31: seed_lookup = {9'd363, 16'd32942};
      6'd32: seed_lookup = {9'd359, 16'd32220};
      6'd33: seed_lookup = {9'd354, 16'd31329};
      6'd34: seed_lookup = {9'd349, 16'd30450};
      6'd35: seed_lookup = {9'd344, 16'd29584};
      6'd36: seed_lookup = {9'd339, 16'd28730};
      6'd37: seed_lookup = {9'd334, 16'd27889};
      6'd38: seed_lookup = {9'd330, 16'd27225};
      6'd39: seed_lookup = {9'd326, 16'd26569};
      6'd40: seed_lookup = {9'd322, 16'd25921};
      6'd41: seed_lookup = {9'd318, 16'd25281};
      6'd42: seed_lookup = {9'd314, 16'd24649};
      6'd43: seed_lookup = {9'd311, 16'd24180};
      6'd44: seed_lookup = {9'd307, 16'd23562};
      6'd45: seed_lookup = {9'd304, 16'd23104};
      6'd46: seed_lookup = {9'd300, 16'd22500};
      6'd47: seed_lookup = {9'd297, 16'd22052};
      6'd48: seed_lookup = {9'd294, 16'd21609};
      6'd49: seed_lookup = {9'd291, 16'd21170};
      6'd50: seed_lookup = {9'd288, 16'd20736};
      6'd51: seed_lookup = {9'd285, 16'd20306};
      6'd52: seed_lookup = {9'd283, 16'd20022};
      6'd53: seed_lookup = {9'd280, 16'd19600};
      6'd54: seed_lookup = {9'd277, 16'd19182};
      6'd55: seed_lookup = {9'd275, 16'd18906};
      6'd56: seed_lookup = {9'd272, 16'd18496};
      6'd57: seed_lookup = {9'd270, 16'd18225};
      6'd58: seed_lookup = {9'd268, 16'd17956};
      6'd59: seed_lookup = {9'd266, 16'd17689};
      6'd60: seed_lookup = {9'd263, 16'd17292};
      6'd61: seed_lookup = {9'd261, 16'd17030};
      6'd62: seed_lookup = {9'd259, 16'd16770};
      6'd63: seed_lookup = {9'd257, 16'd16512};
      default: seed_lookup = '0;
    endcase
  endfunction

  // VALID PIPE
  logic [Stages:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], in_valid};
    end
  end

  // S1 INPUT
  logic [IN_W-1:0] x_s1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      x_s1 <= in_x;
    end
  end

  // S2 LEADING ONE
  logic [LeadW-1:0] lead;
  logic [LeadW-1:0] lead_s2;
  logic [ IN_W-1:0] x_s2;
  logic             zero_s2;

  always_comb begin
    lead = '0;
    for (int unsigned bit_index = 0; bit_index < IN_W; bit_index++) begin
      if (x_s1[bit_index]) begin
        lead = LeadW'(bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      lead_s2 <= lead;
      x_s2    <= x_s1;
      zero_s2 <= (x_s1 == '0);
    end
  end

  // S3 NORMALIZE AND SEED
  // u = x / 4^e lies in [1, 4) and is kept as Q2.22.
  logic [IN_W+23:0] x_norm;
  logic [     23:0] x_top;
  logic             odd;
  logic [     24:0] seed;
  logic [     23:0] u_s3;
  logic [      8:0] y0_s3;
  logic [     15:0] y0_sq_s3;
  logic [ ExpW-1:0] exp_s3;
  logic             zero_s3;

  assign x_norm = {x_s2, 24'b0} << (LeadW'(IN_W - 1) - lead_s2);
  assign x_top  = x_norm[IN_W+23-:24];
  assign odd    = lead_s2[0];
  assign seed   = seed_lookup({odd, x_top[22:18]});

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      u_s3     <= odd ? x_top : {1'b0, x_top[23:1]};
      y0_s3    <= seed[24:16];
      y0_sq_s3 <= seed[15:0];
      exp_s3   <= ExpW'(lead_s2 >> 1);
      zero_s3  <= zero_s2;
    end
  end

  // S4 FIRST STEP, t0 = u * y0^2
  logic [31:0] t0_s4;
  logic [8:0] y0_s4;
  logic [23:0] u_s4;
  logic [ExpW-1:0] exp_s4;
  logic zero_s4;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      t0_s4   <= u_s3[23:8] * y0_sq_s3;
      y0_s4   <= y0_s3;
      u_s4    <= u_s3;
      exp_s4  <= exp_s3;
      zero_s4 <= zero_s3;
    end
  end

  // S5 FIRST STEP, d0 = 3 - t0
  logic [31:0] d0_full;
  logic [16:0] d0_s5;
  logic [8:0] y0_s5;
  logic [23:0] u_s5;
  logic [ExpW-1:0] exp_s5;
  logic zero_s5;

  assign d0_full = 32'hC000_0000 - t0_s4;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      d0_s5   <= d0_full[31:15];
      y0_s5   <= y0_s4;
      u_s5    <= u_s4;
      exp_s5  <= exp_s4;
      zero_s5 <= zero_s4;
    end
  end

  // S6 FIRST STEP, y1 = y0 * d0 / 2
  logic [25:0] y1_full;
  logic [15:0] y1_s6;
  logic [23:0] u_s6;
  logic [ExpW-1:0] exp_s6;
  logic zero_s6;

  assign y1_full = y0_s5 * d0_s5;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      y1_s6   <= y1_full[25] ? '1 : y1_full[24:9];
      u_s6    <= u_s5;
      exp_s6  <= exp_s5;
      zero_s6 <= zero_s5;
    end
  end

  // S7 SECOND STEP, partial products of u * y1
  logic [31:0] uy_high_s7;
  logic [23:0] uy_low_s7;
  logic [15:0] y1_s7;
  logic [ExpW-1:0] exp_s7;
  logic zero_s7;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      uy_high_s7 <= u_s6[23:8] * y1_s6;
      uy_low_s7  <= u_s6[7:0] * y1_s6;
      y1_s7      <= y1_s6;
      exp_s7     <= exp_s6;
      zero_s7    <= zero_s6;
    end
  end

  // S8 SECOND STEP, p = u * y1 as Q1.23
  logic [39:0] uy_full;
  logic [23:0] p_s8;
  logic [15:0] y1_s8;
  logic [ExpW-1:0] exp_s8;
  logic zero_s8;

  assign uy_full = {uy_high_s7, 8'b0} + {16'b0, uy_low_s7};

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      p_s8    <= uy_full[38:15];
      y1_s8   <= y1_s7;
      exp_s8  <= exp_s7;
      zero_s8 <= zero_s7;
    end
  end

  // S9 SECOND STEP, partial products of p * y1
  logic [31:0] py_high_s9;
  logic [23:0] py_low_s9;
  logic [15:0] y1_s9;
  logic [ExpW-1:0] exp_s9;
  logic zero_s9;

  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      py_high_s9 <= p_s8[23:8] * y1_s8;
      py_low_s9  <= p_s8[7:0] * y1_s8;
      y1_s9      <= y1_s8;
      exp_s9     <= exp_s8;
      zero_s9    <= zero_s8;
    end
  end

  // S10 SECOND STEP, e1 = 1 - u * y1^2
  // e1 is kept as a signed count of 2^-26. It stays below 2^-11 in magnitude for every input,
  // and the clamp only guards the format.
  localparam logic signed [40:0] OneQ39 = 41'sh080_0000_0000;
  localparam logic signed [27:0] ErrMax = 28'sh000_7FFF;
  localparam logic signed [27:0] ErrMin = -28'sh000_8000;

  logic signed [    40:0] e1_full;
  logic signed [    27:0] e1_coarse;
  logic signed [    15:0] e1_s10;
  logic        [    15:0] y1_s10;
  logic        [ExpW-1:0] exp_s10;
  logic                   zero_s10;

  assign e1_full   = OneQ39 - $signed({1'b0, py_high_s9, 8'b0}) - $signed({17'b0, py_low_s9});
  assign e1_coarse = e1_full[40:13];

  always_ff @(posedge clk) begin
    if (valid_q[9]) begin
      if (e1_coarse > ErrMax) begin
        e1_s10 <= 16'sh7FFF;
      end else if (e1_coarse < ErrMin) begin
        e1_s10 <= -16'sh8000;
      end else begin
        e1_s10 <= e1_coarse[15:0];
      end
      y1_s10   <= y1_s9;
      exp_s10  <= exp_s9;
      zero_s10 <= zero_s9;
    end
  end

  // S11 SECOND STEP, correction c = y1 * e1
  logic signed [    32:0] corr_s11;
  logic        [    15:0] y1_s11;
  logic        [ExpW-1:0] exp_s11;
  logic                   zero_s11;

  always_ff @(posedge clk) begin
    if (valid_q[10]) begin
      corr_s11 <= $signed({1'b0, y1_s10}) * e1_s10;
      y1_s11   <= y1_s10;
      exp_s11  <= exp_s10;
      zero_s11 <= zero_s10;
    end
  end

  // S12 RESULT, y2 = y1 + c / 2 rounded to Q1.23
  localparam logic signed [43:0] RoundHalf = 44'sh0_0000_8_0000;

  logic signed [     43:0] y2_full;
  logic        [MantW-1:0] mant_s12;
  logic        [ ExpW-1:0] exp_s12;
  logic                    zero_s12;

  assign y2_full = $signed({1'b0, y1_s11, 27'b0}) + 44'(corr_s11) + RoundHalf;

  always_ff @(posedge clk) begin
    if (valid_q[11]) begin
      mant_s12 <= zero_s11 ? '0 : y2_full[43:20];
      exp_s12  <= zero_s11 ? '0 : exp_s11;
      zero_s12 <= zero_s11;
    end
  end

  // Bits below the kept precision and the leading one of the normalized input.
  logic unused_bits;

  assign unused_bits = ^{x_norm, d0_full, y1_full, uy_full, e1_full, y2_full};

  assign out_valid = valid_q[Stages];
  assign out_zero = zero_s12;
  assign out_mant = mant_s12;
  assign out_exp = exp_s12;

endmodule
