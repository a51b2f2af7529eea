// Checker for pyr_dfe_mac: fixed latency and known results.
module pyr_dfe_mac_chk
  import pyr_pre_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      clear,
    input logic      in_valid,
    input logic      in_chain,
    input logic      in_keep,
    input logic      out_valid,
    input acc_cplx_t out_value
);

  logic [MacLatency-1:0] delay_q;
  logic                  chain_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_q      <= '0;
      chain_open_q <= 1'b0;
    end else if (clear) begin
      delay_q      <= '0;
      chain_open_q <= 1'b0;
    end else begin
      delay_q <= {delay_q[MacLatency-2:0], in_valid};
      if (in_valid) begin
        chain_open_q <= in_keep;
      end
    end
  end

  // Sampling the reset as data is intended here.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !out_valid)
  else $error("pyr_dfe_mac: result valid in reset");
  /* verilator lint_on SYNCASYNCNET */

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n || clear) out_valid == delay_q[MacLatency-1])
  else $error("pyr_dfe_mac: result not %0d cycles after its operands", MacLatency);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n || clear) out_valid |-> !$isunknown(
      out_value
  ))
  else $error("pyr_dfe_mac: unknown result");

  // An operation that adds to the accumulator must follow one that left its sum there.
  a_chain_open :
  assert property (@(posedge clk) disable iff (!rst_n || clear) in_valid && in_chain |-> chain_open_q)
  else $error("pyr_dfe_mac: chained operation with no open sum");

endmodule

bind pyr_dfe_mac pyr_dfe_mac_chk u_pyr_dfe_mac_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid),
    .in_chain (in_chain),
    .in_keep  (in_keep),
    .out_valid(out_valid),
    .out_value(out_value)
);
