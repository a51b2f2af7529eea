// Pipelined conversion of an unsigned value to 10*log10 in signed fixed-point dB.
module pyr_log2db #(
    parameter int unsigned IN_W = 48,
    parameter int unsigned IN_FRAC = 0,
    parameter int unsigned OUT_W = 16,
    parameter int unsigned OUT_FRAC = 6
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic        [ IN_W-1:0] in_x,
    output logic                    out_valid,
    output logic                    out_zero,
    output logic signed [OUT_W-1:0] out_db
);

  localparam int unsigned LeadW = (IN_W > 1) ? $clog2(IN_W) : 1;
  localparam int unsigned Stages = 6;
  localparam int unsigned DbFrac = 16;  // internal dB fraction bits
  localparam int unsigned Shift = DbFrac - OUT_FRAC;
  localparam int DbPerOctave = 197283;  // 10*log10(2) in 2^-16 dB
  localparam longint DbMax = ((longint'(IN_W) - longint'(IN_FRAC)) * longint'(DbPerOctave)) >>> Shift;
  localparam longint DbMin = -((longint'(IN_FRAC) * longint'(DbPerOctave)) >>> Shift);
  localparam longint OutMax = (longint'(1) <<< (OUT_W - 1)) - 1;

  if (OUT_FRAC > 10 || DbMax > OutMax || DbMin <= -OutMax) begin : g_bad_range
    $fatal(1, "pyr_log2db: OUT_W and OUT_FRAC do not hold the output range");
  end

  // MANTISSA TABLE
  // Entry k holds 10*log10(1 + k/64) and the step to entry k+1, both in 2^-16 dB.
  function automatic logic [30:0] db_lookup(input logic [5:0] index);
    case (index)
      6'd0: db_lookup = {18'd0, 13'd4413};
      6'd1: db_lookup = {18'd4413, 13'd4345};
      6'd2: db_lookup = {18'd8758, 13'd4280};
      6'd3: db_lookup = {18'd13038, 13'd4217};
      6'd4: db_lookup = {18'd17255, 13'd4155};
      6'd5: db_lookup = {18'd21410, 13'd4095};
      6'd6: db_lookup = {18'd25505, 13'd4038};
      6'd7: db_lookup = {18'd29543, 13'd3980};
      6'd8: db_lookup = {18'd33523, 13'd3926};
      6'd9: db_lookup = {18'd37449, 13'd3873};
      6'd10: db_lookup = {18'd41322, 13'd3820};
      6'd11: db_lookup = {18'd45142, 13'd3770};
      6'd12: db_lookup = {18'd48912, 13'd3720};
      6'd13: db_lookup = {18'd52632, 13'd3673};
      6'd14: db_lookup = {18'd56305, 13'd3626};
      6'd15: db_lookup = {18'd59931, 13'd3580};
      6'd16: db_lookup = {18'd63511, 13'd3536};
      6'd17: db_lookup = {18'd67047, 13'd3492};
      6'd18: db_lookup = {18'd70539, 13'd3450};
      6'd19: db_lookup = {18'd73989, 13'd3409};
      6'd20: db_lookup = {18'd77398, 13'd3368};
      6'd21: db_lookup = {18'd80766, 13'd3329};
      6'd22: db_lookup = {18'd84095, 13'd3290};
      6'd23: db_lookup = {18'd87385, 13'd3253};
      6'd24: db_lookup = {18'd90638, 13'd3216};
      6'd25: db_lookup = {18'd93854, 13'd3180};
      6'd26: db_lookup = {18'd97034, 13'd3145};
      6'd27: db_lookup = {18'd100179, 13'd3111};
      6'd28: db_lookup = {18'd103290, 13'd3077};
      6'd29: db_lookup = {18'd106367, 13'd3044};
      6'd30: db_lookup = {18'd109411, 13'd3012};
      6'd31: db_lookup = {18'd112423, 13'd2980};
      6'd32: db_lookup = {18'd115403, 13'd2950};
      6'd33: db_lookup = {18'd118353, 13'd2919};
      6'd34: db_lookup = {18'd121272, 13'd2889};
      6'd35: db_lookup = {18'd124161, 13'd2861};
      6'd36: db_lookup = {18'd127022, 13'd2832};
      6'd37: db_lookup = {18'd129854, 13'd2804};
      6'd38: db_lookup = {18'd132658, 13'd2777};
      6'd39: db_lookup = {18'd135435, 13'd2750};
      6'd40: db_lookup = {18'd138185, 13'd2724};
      6'd41: db_lookup = {18'd140909, 13'd2697};
      6'd42: db_lookup = {18'd143606, 13'd2673};
      6'd43: db_lookup = {18'd146279, 13'd2647};
      6'd44: db_lookup = {18'd148926, 13'd2624};
      6'd45: db_lookup = {18'd151550, 13'd2599};
      6'd46: db_lookup = {18'd154149, 13'd2576};
      6'd47: db_lookup = {18'd156725, 13'd2552};
      6'd48: db_lookup = {18'd159277, 13'd2530};
      6'd49: db_lookup = {18'd161807, 13'd2508};
      6'd50: db_lookup = {18'd164315, 13'd2486};
      6'd51: db_lookup = {18'd166801, 13'd2464};
      6'd52: db_lookup = {18'd169265, 13'd2443};
      6'd53: db_lookup = {18'd171708, 13'd2422};
      6'd54: db_lookup = {18'd174130, 13'd2402};
      6'd55: db_lookup = {18'd176532, 13'd2382};
      6'd56: db_lookup = {18'd178914, 13'd2362};
      6'd57: db_lookup = {18'd181276, 13'd2343};
      6'd58: db_lookup = {18'd183619, 13'd2323};
      6'd59: db_lookup = {18'd185942, 13'd2305};
      6'd60: db_lookup = {18'd188247, 13'd2286};
      6'd61: db_lookup = {18'd190533, 13'd2268};
      6'd62: db_lookup = {18'd192801, 13'd2250};
      6'd63: db_lookup = {18'd195051, 13'd2232};
      default: db_lookup = '0;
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

  // S3 NORMALIZE AND OCTAVE TERM
  logic        [IN_W+21:0] x_norm;
  logic        [     21:0] mant;
  logic signed [     31:0] octave;
  logic        [      5:0] index_s3;
  logic        [     15:0] frac_s3;
  logic signed [     31:0] octave_db_s3;
  logic                    zero_s3;

  assign x_norm = {x_s2, 22'b0} << (LeadW'(IN_W - 1) - lead_s2);
  assign mant   = x_norm[IN_W+20-:22];
  assign octave = $signed(32'(lead_s2)) - $signed(IN_FRAC);

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      index_s3     <= mant[21:16];
      frac_s3      <= mant[15:0];
      octave_db_s3 <= octave * DbPerOctave;
      zero_s3      <= zero_s2;
    end
  end

  // S4 TABLE
  logic        [30:0] table_word;
  logic        [17:0] base_s4;
  logic        [12:0] step_s4;
  logic        [15:0] frac_s4;
  logic signed [31:0] octave_db_s4;
  logic               zero_s4;

  assign table_word = db_lookup(index_s3);

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      base_s4      <= table_word[30:13];
      step_s4      <= table_word[12:0];
      frac_s4      <= frac_s3;
      octave_db_s4 <= octave_db_s3;
      zero_s4      <= zero_s3;
    end
  end

  // S5 INTERPOLATE
  logic        [28:0] interp_s5;
  logic signed [31:0] coarse_s5;
  logic               zero_s5;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      interp_s5 <= step_s4 * frac_s4;
      coarse_s5 <= octave_db_s4 + $signed({14'b0, base_s4});
      zero_s5   <= zero_s4;
    end
  end

  // S6 ROUND
  localparam logic signed [31:0] RoundHalf = (Shift > 0) ? 32'sd1 <<< (Shift - 1) : 32'sd0;
  localparam logic signed [OUT_W-1:0] DbZero = {1'b1, {(OUT_W - 1) {1'b0}}};

  logic signed [     31:0] fine;
  logic signed [OUT_W-1:0] db_s6;
  logic                    zero_s6;

  assign fine = coarse_s5 + $signed({19'b0, interp_s5[28:16]}) + RoundHalf;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      db_s6   <= zero_s5 ? DbZero : OUT_W'(fine >>> Shift);
      zero_s6 <= zero_s5;
    end
  end

  // Bits below the kept precision and the leading one of the normalized input.
  logic unused_bits;

  assign unused_bits = ^{x_norm, interp_s5, fine};

  assign out_valid = valid_q[Stages];
  assign out_zero  = zero_s6;
  assign out_db    = db_s6;

endmodule
