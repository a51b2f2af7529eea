// Pipelined full-precision complex multiplier with four real products.
module pyr_cmult #(
    parameter  int unsigned A_W  = 16,
    parameter  int unsigned B_W  = 16,
    localparam int unsigned OutW = A_W + B_W + 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic signed [ A_W-1:0] in_a_re,
    input  logic signed [ A_W-1:0] in_a_im,
    input  logic signed [ B_W-1:0] in_b_re,
    input  logic signed [ B_W-1:0] in_b_im,
    output logic                   out_valid,
    output logic signed [OutW-1:0] out_re,
    output logic signed [OutW-1:0] out_im
);

  localparam int unsigned ProdW = A_W + B_W;

  logic                    valid_s1;
  logic                    valid_s2;
  logic                    valid_s3;
  logic signed [  A_W-1:0] a_re_s1;
  logic signed [  A_W-1:0] a_im_s1;
  logic signed [  B_W-1:0] b_re_s1;
  logic signed [  B_W-1:0] b_im_s1;
  logic signed [ProdW-1:0] rr_s2;
  logic signed [ProdW-1:0] ii_s2;
  logic signed [ProdW-1:0] ri_s2;
  logic signed [ProdW-1:0] ir_s2;
  logic signed [ OutW-1:0] re_s3;
  logic signed [ OutW-1:0] im_s3;

  // VALID PIPE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  // INPUT REGISTERS
  always_ff @(posedge clk) begin
    if (in_valid) begin
      a_re_s1 <= in_a_re;
      a_im_s1 <= in_a_im;
      b_re_s1 <= in_b_re;
      b_im_s1 <= in_b_im;
    end
  end

  // PRODUCTS
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      rr_s2 <= a_re_s1 * b_re_s1;
      ii_s2 <= a_im_s1 * b_im_s1;
      ri_s2 <= a_re_s1 * b_im_s1;
      ir_s2 <= a_im_s1 * b_re_s1;
    end
  end

  // SUMS
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      re_s3 <= OutW'(rr_s2) - OutW'(ii_s2);
      im_s3 <= OutW'(ri_s2) + OutW'(ir_s2);
    end
  end

  assign out_valid = valid_s3;
  assign out_re    = re_s3;
  assign out_im    = im_s3;

endmodule
