// Checker for pyr_cmult.
module pyr_cmult_chk #(
    parameter  int unsigned A_W  = 16,
    parameter  int unsigned B_W  = 16,
    localparam int unsigned OutW = A_W + B_W + 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic signed [ A_W-1:0] in_a_re,
    input logic signed [ A_W-1:0] in_a_im,
    input logic signed [ B_W-1:0] in_b_re,
    input logic signed [ B_W-1:0] in_b_im,
    input logic                   out_valid,
    input logic signed [OutW-1:0] out_re,
    input logic signed [OutW-1:0] out_im
);

  localparam int unsigned Latency = 3;

  logic        [Latency-1:0] valid_q;
  logic signed [   OutW-1:0] re_expect;
  logic signed [   OutW-1:0] im_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], in_valid};
    end
  end

  assign re_expect = OutW'(in_a_re) * OutW'(in_b_re) - OutW'(in_a_im) * OutW'(in_b_im);
  assign im_expect = OutW'(in_a_re) * OutW'(in_b_im) + OutW'(in_a_im) * OutW'(in_b_re);

  // VALID
  // Sampling the reset as data is intended here.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !out_valid)
  else $error("pyr_cmult: valid high in reset");
  /* verilator lint_on SYNCASYNCNET */

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == valid_q[Latency-1])
  else $error("pyr_cmult: valid does not follow the input after %0d cycles", Latency);

  // RESULT
  a_result :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##Latency out_re == $past(
      re_expect, Latency
  ) && out_im == $past(
      im_expect, Latency
  ))
  else $error("pyr_cmult: wrong product");

endmodule

bind pyr_cmult pyr_cmult_chk #(
    .A_W(A_W),
    .B_W(B_W)
) u_pyr_cmult_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_a_re  (in_a_re),
    .in_a_im  (in_a_im),
    .in_b_re  (in_b_re),
    .in_b_im  (in_b_im),
    .out_valid(out_valid),
    .out_re   (out_re),
    .out_im   (out_im)
);
