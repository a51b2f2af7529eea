// Checker for pyr_log2db.
module pyr_log2db_chk #(
    parameter int unsigned IN_W  = 48,
    parameter int unsigned OUT_W = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    in_valid,
    input logic        [ IN_W-1:0] in_x,
    input logic                    out_valid,
    input logic                    out_zero,
    input logic signed [OUT_W-1:0] out_db
);

  localparam int unsigned Latency = 6;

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
  else $error("pyr_log2db: valid high in reset");
  /* verilator lint_on SYNCASYNCNET */

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == valid_q[Latency-1])
  else $error("pyr_log2db: valid does not follow the input after %0d cycles", Latency);

  a_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(in_x))
  else $error("pyr_log2db: unknown input");

  // RESULT
  a_zero_flag :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_zero == zero_q[Latency-1])
  else $error("pyr_log2db: zero flag does not match the input");

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_zero, out_db}
  ))
  else $error("pyr_log2db: unknown result");

endmodule

bind pyr_log2db pyr_log2db_chk #(
    .IN_W (IN_W),
    .OUT_W(OUT_W)
) u_pyr_log2db_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_x     (in_x),
    .out_valid(out_valid),
    .out_zero (out_zero),
    .out_db   (out_db)
);
