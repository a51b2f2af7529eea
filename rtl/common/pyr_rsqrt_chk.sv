// Checker for pyr_rsqrt.
module pyr_rsqrt_chk #(
    parameter  int unsigned IN_W  = 48,
    localparam int unsigned ExpW  = (IN_W > 2) ? $clog2((IN_W + 1) / 2) : 1,
    localparam int unsigned MantW = 24
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [ IN_W-1:0] in_x,
    input logic             out_valid,
    input logic             out_zero,
    input logic [MantW-1:0] out_mant,
    input logic [ ExpW-1:0] out_exp
);

  localparam int unsigned Latency = 12;
  localparam logic [MantW-1:0] MantOne = MantW'(1) << (MantW - 1);
  localparam logic [MantW-1:0] MantHalf = MantW'(1) << (MantW - 2);

  logic [Latency-1:0] valid_q;
  logic [Latency-1:0] zero_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      zero_q  <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], in_valid};
      zero_q  <= {zero_q[Latency-2:0], in_x == '0};
    end
  end

  // VALID
  // Sampling the reset as data is intended here.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !out_valid)
  else $error("pyr_rsqrt: valid high in reset");
  /* verilator lint_on SYNCASYNCNET */

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == valid_q[Latency-1])
  else $error("pyr_rsqrt: valid does not follow the input after %0d cycles", Latency);

  a_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(in_x))
  else $error("pyr_rsqrt: unknown input");

  // RESULT FORMAT
  a_zero_flag :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_zero == zero_q[Latency-1])
  else $error("pyr_rsqrt: zero flag does not match the input");

  a_mant_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_zero |-> out_mant >= MantHalf && out_mant <= MantOne)
  else $error("pyr_rsqrt: mantissa 0x%0h outside [0.5, 1]", out_mant);

  a_exp_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> 32'(out_exp) <= (IN_W - 1) / 2)
  else $error("pyr_rsqrt: exponent %0d out of range", out_exp);

endmodule

bind pyr_rsqrt pyr_rsqrt_chk #(
    .IN_W(IN_W)
) u_pyr_rsqrt_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_x     (in_x),
    .out_valid(out_valid),
    .out_zero (out_zero),
    .out_mant (out_mant),
    .out_exp  (out_exp)
);
