// Eight-lane complex dot product sum conj(a) b, pipelined for one operation per cycle.
module pyr_comb_dot
  import pyr_pkg::*;
  import pyr_comb_pkg::*;
  import pyr_comb_stage_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      clear,
    input  logic      in_valid,
    input  weights_t  in_a,
    input  comb_vec_t in_b,
    input  op_tag_t   in_tag,
    output logic      out_valid,
    output op_tag_t   out_tag,
    output dot_sum_t  out_sum
);

  // The 20-bit operand is split into a signed upper 16 bits and an unsigned lower nibble, so
  // every multiplier is 16 x 16 or 16 x 4.
  localparam int unsigned LoW = WeightW - ChW;
  localparam int unsigned HiProdW = 2 * ChW;
  localparam int unsigned LoProdW = ChW + LoW + 1;
  localparam int unsigned ProdW = WeightW + ChW;
  localparam int unsigned LaneW = ProdW + 1;
  localparam int unsigned HalfSumW = LaneW + 2;

  typedef struct packed {
    logic signed [HiProdW-1:0] hi;
    logic signed [LoProdW-1:0] lo;
  } split_prod_t;

  // VALID AND TAG PIPE
  logic    [DotLatency-1:0] valid_pipe;
  op_tag_t                  tag_pipe   [DotLatency];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else if (clear) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[DotLatency-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_pipe[0] <= in_tag;
    for (int s = 1; s < DotLatency; s++) tag_pipe[s] <= tag_pipe[s-1];
  end

  assign out_valid = valid_pipe[DotLatency-1];
  assign out_tag   = tag_pipe[DotLatency-1];

  // S0 OPERANDS
  weights_t  a_s0;
  comb_vec_t b_s0;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      a_s0 <= in_a;
      b_s0 <= in_b;
    end
  end

  // S1 PARTIAL PRODUCTS
  split_prod_t rr_s1[DotLanes];
  split_prod_t ii_s1[DotLanes];
  split_prod_t ri_s1[DotLanes];
  split_prod_t ir_s1[DotLanes];

  function automatic split_prod_t split_mult(input logic signed [WeightW-1:0] a,
                                             input logic signed [ChW-1:0] b);
    split_prod_t prod;
    logic signed [ChW-1:0] a_hi;
    logic signed [LoW:0] a_lo;
    a_hi = a[WeightW-1:LoW];
    a_lo = $signed({1'b0, a[LoW-1:0]});
    prod.hi = HiProdW'(a_hi * b);
    prod.lo = LoProdW'(a_lo * b);
    return prod;
  endfunction

  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      for (int l = 0; l < DotLanes; l++) begin
        rr_s1[l] <= split_mult(a_s0[l].i, b_s0[l].i);
        ii_s1[l] <= split_mult(a_s0[l].q, b_s0[l].q);
        ri_s1[l] <= split_mult(a_s0[l].i, b_s0[l].q);
        ir_s1[l] <= split_mult(a_s0[l].q, b_s0[l].i);
      end
    end
  end

  // S2 LANE PRODUCTS
  function automatic logic signed [ProdW-1:0] join_prod(input split_prod_t prod);
    return (ProdW'(prod.hi) <<< LoW) + ProdW'(prod.lo);
  endfunction

  logic signed [LaneW-1:0] lane_i_s2[DotLanes];
  logic signed [LaneW-1:0] lane_q_s2[DotLanes];

  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      for (int l = 0; l < DotLanes; l++) begin
        lane_i_s2[l] <= LaneW'(join_prod(rr_s1[l])) + LaneW'(join_prod(ii_s1[l]));
        lane_q_s2[l] <= LaneW'(join_prod(ri_s1[l])) - LaneW'(join_prod(ir_s1[l]));
      end
    end
  end

  // S3 HALF SUMS
  logic signed [HalfSumW-1:0] half_i_s3[2];
  logic signed [HalfSumW-1:0] half_q_s3[2];

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      for (int h = 0; h < 2; h++) begin
        half_i_s3[h] <= HalfSumW'(lane_i_s2[4*h]) + HalfSumW'(lane_i_s2[4*h+1])
                      + HalfSumW'(lane_i_s2[4*h+2]) + HalfSumW'(lane_i_s2[4*h+3]);
        half_q_s3[h] <= HalfSumW'(lane_q_s2[4*h]) + HalfSumW'(lane_q_s2[4*h+1])
                      + HalfSumW'(lane_q_s2[4*h+2]) + HalfSumW'(lane_q_s2[4*h+3]);
      end
    end
  end

  // S4 TOTAL
  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      out_sum.i <= DotW'(half_i_s3[0]) + DotW'(half_i_s3[1]);
      out_sum.q <= DotW'(half_q_s3[0]) + DotW'(half_q_s3[1]);
    end
  end

endmodule
