// Checks that every control output of MON1 is known from the second reset edge on.
module pyr_reset_known_chk (
    input logic clk,
    input logic rst_n,
    input logic irq,
    input logic s_axis_ant0_tready,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic m_axis_rec_tvalid,
    input logic m_axis_rec_tlast
);

  localparam int unsigned ReportEdges = 2000;

  int unsigned edges = 0;
  int unsigned unknown = 0;

  // The first edge is left out, because flops behind the reset synchronizer
  // are cleared by it.
  always @(posedge clk) begin
    if (!rst_n || edges != 0) edges <= edges + 1;
    if (edges >= 2 && $isunknown({irq, s_axis_ant0_tready, s_axil_awready, s_axil_wready, s_axil_bvalid,
                                  s_axil_arready, s_axil_rvalid, m_axis_rec_tvalid, m_axis_rec_tlast})) begin
      unknown++;
      if (unknown <= 10) $error("control output unknown at edge %0d after reset began", edges);
    end
    if (edges == ReportEdges) begin
      $display("RESET KNOWN: %0d edges from the start of reset, %0d with a control output unknown", edges,
               unknown);
    end
  end

  final $display("RESET KNOWN: %0d edges checked, %0d with an unknown control output", edges, unknown);

endmodule

bind pyr_mon1_top pyr_reset_known_chk u_reset_known_chk (.*);
