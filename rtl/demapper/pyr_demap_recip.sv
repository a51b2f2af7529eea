// Soft-bit scale K/sigma'^2 as a 16-bit mantissa and a right shift, by a seed table and one Newton step.
module pyr_demap_recip
  import pyr_pkg::*;
  import pyr_demap_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 clear,
    input  logic                 in_valid,
    input  logic [  Sigma2W-1:0] in_sigma2,
    input  logic [          7:0] in_scale,
    output logic                 out_valid,
    output logic [GainMantW-1:0] out_gain,
    output logic [   ShiftW-1:0] out_shift,
    output logic [    ProdW-1:0] out_half
);

  localparam int unsigned Stages = 11;
  localparam int unsigned LeadW = $clog2(Sigma2W);
  localparam int unsigned ScaledW = GainMantW + 8;
  localparam logic [ShiftW-1:0] ShiftBase = ShiftW'(10);  // h = 25 + p - q, and q = 15 + gain_lead

  // SEED TABLE
  // Entry i is round(2^23 / (129 + 2i)), the reciprocal at the middle of interval i in Q0.16.
  function automatic logic [15:0] seed_lookup(input logic [5:0] index);
    case (index)
      6'd0: seed_lookup = 16'd65028;
      6'd1: seed_lookup = 16'd64035;
      6'd2: seed_lookup = 16'd63072;
      6'd3: seed_lookup = 16'd62138;
      6'd4: seed_lookup = 16'd61231;
      6'd5: seed_lookup = 16'd60350;
      6'd6: seed_lookup = 16'd59494;
      6'd7: seed_lookup = 16'd58662;
      6'd8: seed_lookup = 16'd57852;
      6'd9: seed_lookup = 16'd57065;
      6'd10: seed_lookup = 16'd56299;
      6'd11: seed_lookup = 16'd55554;
      6'd12: seed_lookup = 16'd54828;
      6'd13: seed_lookup = 16'd54120;
      6'd14: seed_lookup = 16'd53431;
      6'd15: seed_lookup = 16'd52759;
      6'd16: seed_lookup = 16'd52103;
      6'd17: seed_lookup = 16'd51464;
      6'd18: seed_lookup = 16'd50840;
      6'd19: seed_lookup = 16'd50231;
      6'd20: seed_lookup = 16'd49637;
      6'd21: seed_lookup = 16'd49056;
      6'd22: seed_lookup = 16'd48489;
      6'd23: seed_lookup = 16'd47935;
      6'd24: seed_lookup = 16'd47393;
      6'd25: seed_lookup = 16'd46864;
      6'd26: seed_lookup = 16'd46346;
      6'd27: seed_lookup = 16'd45839;
      6'd28: seed_lookup = 16'd45344;
      6'd29: seed_lookup = 16'd44859;
      6'd30: seed_lookup = 16'd44384;
      6'd31: seed_lookup = 16'd43919;
      6'd32: seed_lookup = 16'd43464;
      6'd33: seed_lookup = 16'd43019;
      6'd34: seed_lookup = 16'd42582;
      6'd35: seed_lookup = 16'd42154;
      6'd36: seed_lookup = 16'd41734;
      6'd37: seed_lookup = 16'd41323;
      6'd38: seed_lookup = 16'd40920;
      6'd39: seed_lookup = 16'd40525;
      6'd40: seed_lookup = 16'd40137;
      6'd41: seed_lookup = 16'd39756;
      6'd42: seed_lookup = 16'd39383;
      6'd43: seed_lookup = 16'd39017;
      6'd44: seed_lookup = 16'd38657;
      6'd45: seed_lookup = 16'd38304;
      6'd46: seed_lookup = 16'd37958;
      6'd47: seed_lookup = 16'd37617;
      6'd48: seed_lookup = 16'd37283;
      6'd49: seed_lookup = 16'd36954;
      6'd50: seed_lookup = 16'd36631;
      6'd51: seed_lookup = 16'd36314;
      6'd52: seed_lookup = 16'd36003;
      6'd53: seed_lookup = 16'd35696;
      6'd54: seed_lookup = 16'd35395;
      6'd55: seed_lookup = 16'd35099;
      6'd56: seed_lookup = 16'd34808;
      6'd57: seed_lookup = 16'd34521;
      6'd58: seed_lookup = 16'd34239;
      6'd59: seed_lookup = 16'd33962;
      6'd60: seed_lookup = 16'd33689;
      6'd61: seed_lookup = 16'd33421;
      6'd62: seed_lookup = 16'd33157;
      6'd63: seed_lookup = 16'd32897;
      default: seed_lookup = '0;
    endcase
  endfunction

  // VALID PIPE
  logic [Stages:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], in_valid};
    end
  end

  // S1 INPUT, ZERO TAKEN AS ONE
  logic [Sigma2W-1:0] sigma2_s1;
  logic [        7:0] scale_s1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      sigma2_s1 <= (in_sigma2 == '0) ? Sigma2W'(1'b1) : in_sigma2;
      scale_s1  <= in_scale;
    end
  end

  // S2 LEADING ONE
  logic [  LeadW-1:0] lead;
  logic [  LeadW-1:0] lead_s2;
  logic [Sigma2W-1:0] sigma2_s2;
  logic [        7:0] scale_s2;

  always_comb begin
    lead = '0;
    for (int unsigned bit_index = 0; bit_index < Sigma2W; bit_index++) begin
      if (sigma2_s1[bit_index]) begin
        lead = LeadW'(bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      lead_s2   <= lead;
      sigma2_s2 <= sigma2_s1;
      scale_s2  <= scale_s1;
    end
  end

  // S3 NORMALIZE, u in Q1.15
  logic [Sigma2W-1:0] norm;
  logic [       15:0] u_s3;
  logic [  LeadW-1:0] lead_s3;
  logic [        7:0] scale_s3;

  assign norm = sigma2_s2 << (LeadW'(Sigma2W - 1) - lead_s2);

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      u_s3     <= norm[Sigma2W-1-:16];
      lead_s3  <= lead_s2;
      scale_s3 <= scale_s2;
    end
  end

  // S4 SEED
  logic [     15:0] u_s4;
  logic [     15:0] r0_s4;
  logic [LeadW-1:0] lead_s4;
  logic [      7:0] scale_s4;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      u_s4     <= u_s3;
      r0_s4    <= seed_lookup(u_s3[14:9]);
      lead_s4  <= lead_s3;
      scale_s4 <= scale_s3;
    end
  end

  // S5 NEWTON STEP, u * r0 in Q1.31
  logic [     31:0] ur_s5;
  logic [     15:0] r0_s5;
  logic [LeadW-1:0] lead_s5;
  logic [      7:0] scale_s5;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      ur_s5    <= u_s4 * r0_s4;
      r0_s5    <= r0_s4;
      lead_s5  <= lead_s4;
      scale_s5 <= scale_s4;
    end
  end

  // S6 NEWTON STEP, e = 1 - u * r0 in Q.22
  // |e| stays below 2^-7 for every seed, so the 16-bit field holds it.
  logic signed [     32:0] e_full;
  logic signed [     15:0] e_s6;
  logic        [     15:0] r0_s6;
  logic        [LeadW-1:0] lead_s6;
  logic        [      7:0] scale_s6;

  assign e_full = $signed(33'h0_8000_0000) - $signed({1'b0, ur_s5});

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      e_s6     <= e_full[24:9];
      r0_s6    <= r0_s5;
      lead_s6  <= lead_s5;
      scale_s6 <= scale_s5;
    end
  end

  // S7 NEWTON STEP, r0 * e
  logic signed [     32:0] corr_s7;
  logic        [     15:0] r0_s7;
  logic        [LeadW-1:0] lead_s7;
  logic        [      7:0] scale_s7;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      corr_s7  <= $signed({1'b0, r0_s6}) * e_s6;
      r0_s7    <= r0_s6;
      lead_s7  <= lead_s6;
      scale_s7 <= scale_s6;
    end
  end

  // S8 NEWTON STEP, r1 = r0 + r0 * e rounded to Q0.16
  localparam logic signed [32:0] CorrHalf = 33'sd2097152;

  logic signed [     32:0] corr_round;
  logic        [     15:0] r1;
  logic        [     15:0] r1_s8;
  logic        [LeadW-1:0] lead_s8;
  logic        [      7:0] scale_s8;

  assign corr_round = (corr_s7 + CorrHalf) >>> 22;
  assign r1 = r0_s7 + corr_round[15:0];

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      r1_s8    <= r1;
      lead_s8  <= lead_s7;
      scale_s8 <= scale_s7;
    end
  end

  // S9 SCALE, G = K * r1
  logic [ScaledW-1:0] gain_s9;
  logic [  LeadW-1:0] lead_s9;

  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      gain_s9 <= scale_s8 * r1_s8;
      lead_s9 <= lead_s8;
    end
  end

  // S10 LEADING ONE OF G
  // G is at least 2^15 unless K is 0, so the search starts at bit 15.
  logic [        3:0] gain_lead;
  logic [        3:0] gain_lead_s10;
  logic [ScaledW-1:0] gain_s10;
  logic [  LeadW-1:0] lead_s10;

  always_comb begin
    gain_lead = '0;
    for (int unsigned bit_index = 1; bit_index <= ScaledW - GainMantW; bit_index++) begin
      if (gain_s9[GainMantW-1+bit_index]) begin
        gain_lead = 4'(bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[9]) begin
      gain_lead_s10 <= gain_lead;
      gain_s10      <= gain_s9;
      lead_s10      <= lead_s9;
    end
  end

  // S11 MANTISSA, SHIFT AND ROUNDING HALF
  logic [ScaledW-1:0] gain_norm;
  logic [ShiftW-1:0] shift;
  logic [GainMantW-1:0] gain_s11;
  logic [ShiftW-1:0] shift_s11;
  logic [ProdW-1:0] half_s11;

  assign gain_norm = gain_s10 >> gain_lead_s10;
  assign shift = ShiftBase + ShiftW'(lead_s10) - ShiftW'(gain_lead_s10);

  always_ff @(posedge clk) begin
    if (valid_q[10]) begin
      gain_s11  <= gain_norm[GainMantW-1:0];
      shift_s11 <= shift;
      half_s11  <= ProdW'(1) << (shift - 1'b1);
    end
  end

  // Bits outside the kept ranges.
  logic unused_bits;

  assign unused_bits = ^{norm[Sigma2W-17:0], e_full[32:25], e_full[8:0], corr_round[32:16],
                         gain_norm[ScaledW-1:GainMantW]};

  assign out_valid = valid_q[Stages];
  assign out_gain = gain_s11;
  assign out_shift = shift_s11;
  assign out_half = half_s11;

endmodule
