// Checker for pyr_rst_sync.
module pyr_rst_sync_chk #(
    parameter int unsigned STAGES = 2
) (
    input logic clk,
    input logic rst_async_n,
    input logic rst_n
);

  // ASSERTION
  // Sampling the reset as data is intended here.
  /* verilator lint_off SYNCASYNCNET */
  a_assert_follows :
  assert property (@(posedge clk) !rst_async_n |-> !rst_n)
  else $error("pyr_rst_sync: rst_n high while the asynchronous reset is asserted");
  /* verilator lint_on SYNCASYNCNET */

  // RELEASE
  // A release seen at one edge reaches rst_n after exactly STAGES edges, and never sooner.
  a_release_exact :
  assert property (@(posedge clk) !rst_async_n ##1 rst_async_n [* (STAGES + 1)] |-> $rose(rst_n))
  else $error("pyr_rst_sync: release not seen after %0d edges", STAGES);

  a_release_not_early :
  assert property (@(posedge clk) $rose(rst_n) |-> $past(rst_async_n, STAGES))
  else $error("pyr_rst_sync: release earlier than %0d edges", STAGES);

endmodule

bind pyr_rst_sync pyr_rst_sync_chk #(
    .STAGES(STAGES)
) u_pyr_rst_sync_chk (
    .clk        (clk),
    .rst_async_n(rst_async_n),
    .rst_n      (rst_n)
);
