// Checker for pyr_div_seq.
module pyr_div_seq_chk #(
    parameter int unsigned WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_num,
    input logic [WIDTH-1:0] in_den,
    input logic             out_valid,
    input logic [WIDTH-1:0] out_quot,
    input logic [WIDTH-1:0] out_rem,
    input logic             out_div_zero
);

  localparam int unsigned Latency = WIDTH + 1;

  logic               in_fire;
  logic [  WIDTH-1:0] num_q;
  logic [  WIDTH-1:0] den_q;
  logic [2*WIDTH-1:0] rebuilt;

  assign in_fire = in_valid && in_ready;
  assign rebuilt = (2 * WIDTH)'(out_quot) * (2 * WIDTH)'(den_q) + (2 * WIDTH)'(out_rem);

  always_ff @(posedge clk) begin
    if (in_fire) begin
      num_q <= in_num;
      den_q <= in_den;
    end
  end

  // RESET
  // Sampling the reset as data is intended here.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !in_ready && !out_valid)
  else $error("pyr_div_seq: ready or valid high in reset");
  /* verilator lint_on SYNCASYNCNET */

  // HANDSHAKE AND LATENCY
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_fire |-> ##Latency out_valid)
  else $error("pyr_div_seq: result not valid %0d cycles after the request", Latency);

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) in_fire |=> !in_ready [* (Latency - 1)])
  else $error("pyr_div_seq: request accepted while busy");

  a_single_result :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |=> !out_valid)
  else $error("pyr_div_seq: result valid for more than one cycle");

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_quot, out_rem, out_div_zero}
  ))
  else $error("pyr_div_seq: unknown result");

  // RESULT
  a_quotient :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_div_zero |-> rebuilt == (2 * WIDTH)'(num_q) && out_rem < den_q)
  else $error("pyr_div_seq: %0d / %0d gave %0d rem %0d", num_q, den_q, out_quot, out_rem);

  a_div_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid |-> out_div_zero == (den_q == '0) &&
                   (!out_div_zero || (out_quot == '1 && out_rem == num_q)))
  else $error("pyr_div_seq: wrong result for a zero denominator");

endmodule

bind pyr_div_seq pyr_div_seq_chk #(
    .WIDTH(WIDTH)
) u_pyr_div_seq_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_ready    (in_ready),
    .in_num      (in_num),
    .in_den      (in_den),
    .out_valid   (out_valid),
    .out_quot    (out_quot),
    .out_rem     (out_rem),
    .out_div_zero(out_div_zero)
);
