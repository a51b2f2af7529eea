// Checker for pyr_dfe_solver: handshakes, the shared square root and the solve time.
module pyr_dfe_solver_chk
  import pyr_pkg::*;
  import pyr_pre_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           clear,
    input logic                           in_valid,
    input logic                           in_ready,
    input logic                           out_valid,
    input logic                           out_ready,
    input ch_iq_t      [      FfTaps-1:0] out_ff_right,
    input logic signed [      ShiftW-1:0] out_shift_right,
    input ch_iq_t      [      FfTaps-1:0] out_ff_left,
    input logic signed [      ShiftW-1:0] out_shift_left,
    input taps_t                          out_b_right,
    input taps_t                          out_b_left,
    input logic        [     Sigma2W-1:0] out_sigma2,
    input logic        [             1:0] req_valid,
    input logic        [             1:0] lane_start,
    input logic                           rsqrt_out_valid,
    input logic        [RsqrtLatency-1:0] tag_valid_q
);

  // The operation sequence does not depend on the data, so every solve takes the same time.
  localparam int unsigned SolveMax = 1200;

  logic        solving_q;
  logic [10:0] solve_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solving_q      <= 1'b0;
      solve_cycles_q <= '0;
    end else if (clear) begin
      solving_q      <= 1'b0;
      solve_cycles_q <= '0;
    end else if (in_valid && in_ready) begin
      solving_q      <= 1'b1;
      solve_cycles_q <= '0;
    end else if (out_valid) begin
      solving_q <= 1'b0;
    end else if (solving_q && (solve_cycles_q != '1)) begin
      solve_cycles_q <= solve_cycles_q + 1'b1;
    end
  end

  // RESET AND CLEAR
  // Sampling the reset as data is intended here.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !in_ready && !out_valid)
  else $error("pyr_dfe_solver: ready or valid high in reset");
  /* verilator lint_on SYNCASYNCNET */

  a_clear_closed :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !in_ready)
  else $error("pyr_dfe_solver: input open during the soft reset");

  // HANDSHAKES
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear) in_valid && !in_ready |=> in_valid)
  else $error("pyr_dfe_solver: request withdrawn before it was taken");

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   out_valid && !out_ready |=> out_valid && $stable(
      {out_ff_right, out_shift_right, out_ff_left, out_shift_left, out_b_right, out_b_left, out_sigma2}
  ))
  else $error("pyr_dfe_solver: result changed while waiting");

  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n || clear) out_valid |-> !in_ready)
  else $error("pyr_dfe_solver: new problem taken while a result waits");

  a_solve_time :
  assert property (@(posedge clk) disable iff (!rst_n || clear) solving_q |-> 32'(solve_cycles_q) < SolveMax)
  else $error("pyr_dfe_solver: solve longer than %0d cycles", SolveMax);

  // SHARED SQUARE ROOT
  a_lane_skew :
  assert property (@(posedge clk) disable iff (!rst_n || clear) lane_start[0] |=> lane_start[1])
  else $error("pyr_dfe_solver: left lane not one cycle behind the right lane");

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !(req_valid[0] && req_valid[1]))
  else $error("pyr_dfe_solver: both lanes use the square root in one cycle");

  a_tag_result :
  assert property (@(posedge clk) disable iff (!rst_n) tag_valid_q[RsqrtLatency-1] |-> rsqrt_out_valid)
  else $error("pyr_dfe_solver: square root result missing");

endmodule

bind pyr_dfe_solver pyr_dfe_solver_chk u_pyr_dfe_solver_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear          (clear),
    .in_valid       (in_valid),
    .in_ready       (in_ready),
    .out_valid      (out_valid),
    .out_ready      (out_ready),
    .out_ff_right   (out_ff_right),
    .out_shift_right(out_shift_right),
    .out_ff_left    (out_ff_left),
    .out_shift_left (out_shift_left),
    .out_b_right    (out_b_right),
    .out_b_left     (out_b_left),
    .out_sigma2     (out_sigma2),
    .req_valid      (req_valid),
    .lane_start     (lane_start),
    .rsqrt_out_valid(rsqrt_out_valid),
    .tag_valid_q    (tag_valid_q)
);
