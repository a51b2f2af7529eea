// Pipelined CORDIC in vectoring mode, giving the angle and the gain-compensated magnitude of I/Q.
module pyr_cordic_vec #(
    parameter int unsigned IN_W = 16,
    parameter int unsigned ANGLE_W = 16,
    parameter int unsigned ITER = (ANGLE_W > 12) ? ANGLE_W : 12
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic signed [   IN_W-1:0] in_i,
    input  logic signed [   IN_W-1:0] in_q,
    output logic                      out_valid,
    output logic signed [ANGLE_W-1:0] out_angle,
    output logic        [   IN_W-1:0] out_mag
);

  localparam int unsigned Stages = ITER + 4;
  localparam int unsigned Guard = $clog2(ITER) + 2;  // x/y fraction bits
  localparam int unsigned XW = IN_W + 2 + Guard;
  localparam int unsigned ZW = ANGLE_W + Guard;  // angle with guard bits, full turn 2^ZW
  localparam int unsigned TurnBits = 40;  // scale of the arctangent table
  localparam logic [17:0] GainInv = 18'd159188;  // 1/K in Q0.18

  if (IN_W < 2 || IN_W > 24 || ANGLE_W < 8 || ANGLE_W > 30 || ITER < 12 || ITER > 31)
  begin : g_bad_params
    $fatal(1, "pyr_cordic_vec: IN_W 2..24, ANGLE_W 8..30 and ITER 12..31 are supported");
  end

  // ARCTANGENT TABLE
  // atan(2^-i) as a fraction of a full turn, scaled by 2^40.
  function automatic logic [TurnBits-1:0] atan_turns(input int unsigned step);
    case (step)
      0: return 40'd137438953472;
      1: return 40'd81134951838;
      2: return 40'd42869480287;
      3: return 40'd21761217566;
      4: return 40'd10922836750;
      5: return 40'd5466743129;
      6: return 40'd2734038620;
      7: return 40'd1367102738;
      8: return 40'd683561799;
      9: return 40'd341782203;
      10: return 40'd170891265;
      11: return 40'd85445653;
      12: return 40'd42722829;
      13: return 40'd21361415;
      14: return 40'd10680707;
      15: return 40'd5340354;
      16: return 40'd2670177;
      17: return 40'd1335088;
      18: return 40'd667544;
      19: return 40'd333772;
      20: return 40'd166886;
      21: return 40'd83443;
      22: return 40'd41722;
      23: return 40'd20861;
      24: return 40'd10430;
      25: return 40'd5215;
      26: return 40'd2608;
      27: return 40'd1304;
      28: return 40'd652;
      29: return 40'd326;
      30: return 40'd163;
      31: return 40'd81;
      default: return '0;
    endcase
  endfunction

  function automatic logic [ZW-1:0] atan_step(input int unsigned step);
    logic [TurnBits-1:0] rounded;
    rounded = atan_turns(step) + (TurnBits'(1) << (TurnBits - ZW - 1));
    return ZW'(rounded >> (TurnBits - ZW));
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
  logic signed [IN_W-1:0] i_s1;
  logic signed [IN_W-1:0] q_s1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      i_s1 <= in_i;
      q_s1 <= in_q;
    end
  end

  // S2 QUARTER-TURN PRE-ROTATION
  // A vector in the left half plane is turned by a quarter turn towards the right half plane,
  // so the iterations only have to cover +/- 90 degrees.
  localparam logic [ZW-1:0] QuarterTurn = ZW'(1) << (ZW - 2);

  logic signed [XW-1:0] i_wide;
  logic signed [XW-1:0] q_wide;
  logic signed [XW-1:0] x_q    [ITER+1];
  logic signed [XW-1:0] y_q    [ITER+1];
  logic        [ZW-1:0] z_q    [ITER+1];

  assign i_wide = XW'(i_s1) <<< Guard;
  assign q_wide = XW'(q_s1) <<< Guard;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      if (!i_s1[IN_W-1]) begin
        x_q[0] <= i_wide;
        y_q[0] <= q_wide;
        z_q[0] <= '0;
      end else if (!q_s1[IN_W-1]) begin
        x_q[0] <= q_wide;
        y_q[0] <= -i_wide;
        z_q[0] <= QuarterTurn;
      end else begin
        x_q[0] <= -q_wide;
        y_q[0] <= i_wide;
        z_q[0] <= -QuarterTurn;
      end
    end
  end

  // ITERATIONS
  for (genvar step = 0; step < ITER; step++) begin : g_iter
    localparam logic [ZW-1:0] Atan = atan_step(step);

    logic signed [XW-1:0] x_shift;
    logic signed [XW-1:0] y_shift;

    assign x_shift = x_q[step] >>> step;
    assign y_shift = y_q[step] >>> step;

    always_ff @(posedge clk) begin
      if (valid_q[step+2]) begin
        if (!y_q[step][XW-1]) begin
          x_q[step+1] <= x_q[step] + y_shift;
          y_q[step+1] <= y_q[step] - x_shift;
          z_q[step+1] <= z_q[step] + Atan;
        end else begin
          x_q[step+1] <= x_q[step] - y_shift;
          y_q[step+1] <= y_q[step] + x_shift;
          z_q[step+1] <= z_q[step] - Atan;
        end
      end
    end
  end

  // GAIN PRODUCTS
  // The magnitude x is never negative here. It is split in two 16-bit halves so that each
  // product fits one stage.
  logic [  31:0] x_mag;
  logic [  33:0] mag_high_sm;
  logic [  33:0] mag_low_sm;
  logic [ZW-1:0] z_sm;

  always_comb begin
    x_mag = '0;
    x_mag[XW-2:0] = x_q[ITER][XW-2:0];
  end

  always_ff @(posedge clk) begin
    if (valid_q[ITER+2]) begin
      mag_high_sm <= x_mag[31:16] * GainInv;
      mag_low_sm  <= x_mag[15:0] * GainInv;
      z_sm        <= z_q[ITER];
    end
  end

  // OUTPUT ROUNDING
  localparam int unsigned MagShift = 18 + Guard;
  localparam logic [49:0] MagHalf = 50'd1 << (MagShift - 1);
  localparam logic [ZW-1:0] AngleHalf = ZW'(1) << (Guard - 1);

  logic [       49:0] mag_full;
  logic [     ZW-1:0] z_round;
  logic [   IN_W-1:0] mag_out;
  logic [ANGLE_W-1:0] angle_out;

  assign mag_full = {mag_high_sm, 16'b0} + {16'b0, mag_low_sm} + MagHalf;
  assign z_round  = z_sm + AngleHalf;

  always_ff @(posedge clk) begin
    if (valid_q[ITER+3]) begin
      mag_out   <= mag_full[MagShift+:IN_W];
      angle_out <= z_round[ZW-1-:ANGLE_W];
    end
  end

  // Bits below the rounding points and the zero padding of the magnitude.
  logic unused_bits;

  assign unused_bits = ^{x_mag, mag_full, z_round};

  assign out_valid = valid_q[Stages];
  assign out_angle = $signed(angle_out);
  assign out_mag = mag_out;

endmodule
