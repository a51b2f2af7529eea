// Residual power over the training symbols, divided by the degrees of freedom.
module pyr_comb_resid
  import pyr_pkg::*;
  import pyr_comb_stage_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 clear,
    input  logic                 start,    // clears the sum, pairs follow
    input  logic   [        4:0] pairs,    // training symbols, 27 - L
    input  logic   [        4:0] dof,      // 27 - 2L
    input  logic                 z_valid,
    input  ch_iq_t               z,
    input  logic                 c_valid,  // in symbol order, at most ZAhead z values ahead
    input  ch_iq_t               c_sum,
    output logic                 done,     // one-cycle pulse, sigma2 valid from then on
    output logic   [Sigma2W-1:0] sigma2
);

  localparam int unsigned SqW = 2 * ResW;
  localparam int unsigned ZDepth = 8;
  localparam int unsigned ZPtrW = $clog2(ZDepth);

  function automatic logic signed [ResW-1:0] sat_res(input logic signed [ChW+1:0] value);
    localparam logic signed [ChW+1:0] Max = (ChW + 2)'((1 << (ResW - 1)) - 1);
    if (value > Max) return ResW'(Max);
    if (value < -Max) return -ResW'(Max);
    return ResW'(value);
  endfunction

  // CONTROL
  logic              active;
  logic [       4:0] seen;
  logic [       4:0] pairs_q;
  logic [RecipW-1:0] recip_q;
  logic              valid_s1;
  logic              valid_s2;
  logic              valid_s3;
  logic              scale_start;

  assign scale_start = active && (seen == pairs_q) && !valid_s1 && !valid_s2 && !valid_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active   <= 1'b0;
      seen     <= '0;
      pairs_q  <= '0;
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else if (clear) begin
      active   <= 1'b0;
      seen     <= '0;
      pairs_q  <= '0;
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= c_valid && active;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      if (start) begin
        active  <= 1'b1;
        seen    <= '0;
        pairs_q <= pairs;
      end else begin
        if (c_valid && active) seen <= seen + 1'b1;
        if (scale_start) active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) recip_q <= recip_of(dof);
  end

  // SQUARED RESIDUAL
  ch_iq_t                     z_store   [ZDepth];
  logic        [   ZPtrW-1:0] z_wr_ptr;
  logic        [   ZPtrW-1:0] z_rd_ptr;
  ch_iq_t                     z_hold;
  logic signed [    ResW-1:0] res_i_s1;
  logic signed [    ResW-1:0] res_q_s1;
  logic        [     SqW-1:0] sq_i_s2;
  logic        [     SqW-1:0] sq_q_s2;
  logic        [       SqW:0] energy_s3;
  logic        [ScaleInW-1:0] sum;

  // z values wait here for the tap sum of their symbol.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z_wr_ptr <= '0;
      z_rd_ptr <= '0;
    end else if (clear || start) begin
      z_wr_ptr <= '0;
      z_rd_ptr <= '0;
    end else begin
      if (z_valid) z_wr_ptr <= z_wr_ptr + 1'b1;
      if (c_valid) z_rd_ptr <= z_rd_ptr + 1'b1;
    end
  end

  assign z_hold = z_store[z_rd_ptr];

  always_ff @(posedge clk) begin
    if (z_valid) z_store[z_wr_ptr] <= z;
    if (c_valid) begin
      res_i_s1 <= sat_res((ChW + 2)'(z_hold.i) - (ChW + 2)'(c_sum.i));
      res_q_s1 <= sat_res((ChW + 2)'(z_hold.q) - (ChW + 2)'(c_sum.q));
    end
    if (valid_s1) begin
      sq_i_s2 <= SqW'(res_i_s1 * res_i_s1);
      sq_q_s2 <= SqW'(res_q_s1 * res_q_s1);
    end
    if (valid_s2) energy_s3 <= (SqW + 1)'(sq_i_s2) + (SqW + 1)'(sq_q_s2);
    if (start) sum <= '0;
    else if (valid_s3) sum <= sum + ScaleInW'(energy_s3);
  end

  // SCALING
  logic               scale_done;
  logic [Sigma2W-1:0] scale_result;

  pyr_comb_scale u_scale (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .start   (scale_start),
      .in_value(sum),
      .in_recip(recip_q),
      .in_shift(6'(RecipShift)),
      .done    (scale_done),
      .result  (scale_result)
  );

  assign done   = scale_done;
  assign sigma2 = scale_result;

endmodule
