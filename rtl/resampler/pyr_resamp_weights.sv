// Cubic Lagrange weights of the four taps from the interpolation position, seven stages.
module pyr_resamp_weights #(
    localparam int unsigned PosW = 11,
    localparam int unsigned WeightW = 19
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic                         in_valid,
    input  logic [PosW-1:0]              in_position,
    output logic                         out_valid,
    output logic [     3:0][WeightW-1:0] out_weight
);

  // The position counts 1/1040 of an input sample as {coarse 1/65, fine 1/16 of that}.
  localparam int unsigned CoarseW = 7;
  localparam int unsigned FineW = 4;
  localparam int unsigned MuW = 16;  // fractional interval, Q0.16
  localparam int unsigned Steps = 65;
  localparam int unsigned Stages = 7;
  localparam int unsigned SquareW = 2 * MuW;
  localparam int unsigned PW = MuW + 2;  // mu^2 - mu, signed Q.16
  localparam int unsigned PmW = PW + MuW + 1;
  localparam int unsigned ThirdW = 16;
  localparam int unsigned ThirdFrac = 17;
  localparam logic [ThirdW-1:0] Third = ThirdW'(43691);  // 2^17 / 3, rounded
  localparam int unsigned ScaledW = WeightW + ThirdW + 1;
  localparam logic signed [WeightW-1:0] One = WeightW'(1 << 17);

  typedef logic [(1<<CoarseW)-1:0][MuW-1:0] coarse_table_t;
  typedef logic [(1<<FineW)-1:0][MuW-1:0] fine_table_t;

  // Entry k is round(k * 65536 / 65). Entries past 64 are never addressed.
  function automatic coarse_table_t coarse_table();
    coarse_table_t table_out;
    for (int unsigned k = 0; k < (1 << CoarseW); k++) begin
      table_out[k] = (k < Steps) ? MuW'((k * 131072 + Steps) / (2 * Steps)) : '0;
    end
    return table_out;
  endfunction

  // Entry f is round(f * 4096 / 65).
  function automatic fine_table_t fine_table();
    fine_table_t table_out;
    for (int unsigned f = 0; f < (1 << FineW); f++) begin
      table_out[f] = MuW'((f * 8192 + Steps) / (2 * Steps));
    end
    return table_out;
  endfunction

  localparam coarse_table_t MuCoarse = coarse_table();
  localparam fine_table_t MuFine = fine_table();

  // VALID PIPELINE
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

  assign out_valid = valid_q[Stages];

  // W1: FRACTIONAL INTERVAL FROM THE TABLES
  logic [MuW-1:0] mu_w1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      mu_w1 <= MuCoarse[in_position[PosW-1:FineW]] + MuFine[in_position[FineW-1:0]];
    end
  end

  // W2: SQUARE
  logic [    MuW-1:0] mu_w2;
  logic [SquareW-1:0] square_w2;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      mu_w2     <= mu_w1;
      square_w2 <= SquareW'(mu_w1) * SquareW'(mu_w1);
    end
  end

  // W3: P = MU^2 - MU
  // Rounding half up adds the first dropped bit, so the square and its rounding
  // fold into one three-input sum.
  logic        [MuW-1:0] mu_w3;
  logic signed [ PW-1:0] p_w3;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      mu_w3 <= mu_w2;
      p_w3 <= $signed(
          PW'(square_w2[SquareW-1:MuW])
      ) + $signed(
          PW'(square_w2[MuW-1])
      ) - $signed(
          PW'(mu_w2)
      );
    end
  end

  // W4: P * MU
  logic        [MuW-1:0] mu_w4;
  logic signed [ PW-1:0] p_w4;
  logic signed [PmW-1:0] pm_full_w4;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      mu_w4      <= mu_w3;
      p_w4       <= p_w3;
      pm_full_w4 <= PmW'(p_w3) * $signed(PmW'(mu_w3));
    end
  end

  // W5: OUTER WEIGHTS BEFORE THE THIRD, INNER WEIGHTS EXACT
  // With p = mu^2 - mu, the weights in Q.17 are (2p - p mu) / 3, (p mu - p) + 2 - 2 mu,
  // 2 mu - p mu and (p mu + p) / 3, so one product serves all four.
  logic signed [WeightW-1:0] pm_high;
  logic signed [WeightW-1:0] pm_bit;
  logic signed [WeightW-1:0] p_ext;
  logic signed [WeightW-1:0] mu2_ext;
  logic signed [WeightW-1:0] outer_left_w5;
  logic signed [WeightW-1:0] outer_right_w5;
  logic signed [WeightW-1:0] inner_left_w5;
  logic signed [WeightW-1:0] inner_right_w5;

  assign pm_high = WeightW'(pm_full_w4 >>> MuW);
  assign pm_bit  = $signed(WeightW'(pm_full_w4[MuW-1]));
  assign p_ext   = WeightW'(p_w4);
  assign mu2_ext = $signed(WeightW'({mu_w4, 1'b0}));

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      outer_left_w5  <= (p_ext <<< 1) - pm_high - pm_bit;
      outer_right_w5 <= pm_high + pm_bit + p_ext;
      inner_left_w5  <= pm_high + pm_bit - p_ext + One - mu2_ext;
      inner_right_w5 <= mu2_ext - pm_high - pm_bit;
    end
  end

  // W6: THIRDS
  logic signed [ScaledW-1:0] outer_left_w6;
  logic signed [ScaledW-1:0] outer_right_w6;
  logic signed [WeightW-1:0] inner_left_w6;
  logic signed [WeightW-1:0] inner_right_w6;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      outer_left_w6  <= ScaledW'(outer_left_w5) * $signed(ScaledW'(Third));
      outer_right_w6 <= ScaledW'(outer_right_w5) * $signed(ScaledW'(Third));
      inner_left_w6  <= inner_left_w5;
      inner_right_w6 <= inner_right_w5;
    end
  end

  // W7: ROUND THE OUTER WEIGHTS
  logic signed [ScaledW-1:0] outer_left_round;
  logic signed [ScaledW-1:0] outer_right_round;

  assign outer_left_round  = outer_left_w6 + ScaledW'(1 << (ThirdFrac - 1));
  assign outer_right_round = outer_right_w6 + ScaledW'(1 << (ThirdFrac - 1));

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      out_weight[0] <= $unsigned(WeightW'(outer_left_round >>> ThirdFrac));
      out_weight[1] <= $unsigned(inner_left_w6);
      out_weight[2] <= $unsigned(inner_right_w6);
      out_weight[3] <= $unsigned(WeightW'(outer_right_round >>> ThirdFrac));
    end
  end

endmodule
