// Checker for pyr_cordic_vec.
module pyr_cordic_vec_chk #(
    parameter int unsigned IN_W = 16,
    parameter int unsigned ANGLE_W = 16,
    parameter int unsigned ITER = 16
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      in_valid,
    input logic signed [   IN_W-1:0] in_i,
    input logic signed [   IN_W-1:0] in_q,
    input logic                      out_valid,
    input logic signed [ANGLE_W-1:0] out_angle,
    input logic        [   IN_W-1:0] out_mag
);

  localparam int unsigned Latency = ITER + 4;

  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], in_valid};
    end
  end

  // VALID
  // Sampling the reset as data is intended here.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !out_valid)
  else $error("pyr_cordic_vec: valid high in reset");
  /* verilator lint_on SYNCASYNCNET */

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == valid_q[Latency-1])
  else $error("pyr_cordic_vec: valid does not follow the input after %0d cycles", Latency);

  a_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown({in_i, in_q}))
  else $error("pyr_cordic_vec: unknown input");

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_angle, out_mag}
  ))
  else $error("pyr_cordic_vec: unknown result");

endmodule

bind pyr_cordic_vec pyr_cordic_vec_chk #(
    .IN_W   (IN_W),
    .ANGLE_W(ANGLE_W),
    .ITER   (ITER)
) u_pyr_cordic_vec_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_i     (in_i),
    .in_q     (in_q),
    .out_valid(out_valid),
    .out_angle(out_angle),
    .out_mag  (out_mag)
);
