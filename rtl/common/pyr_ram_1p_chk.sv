// Checker for pyr_ram_1p.
module pyr_ram_1p_chk #(
    parameter  int unsigned DEPTH = 64,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic             clk,
    input logic             en,
    input logic             we,
    input logic [AddrW-1:0] addr,
    input logic [WIDTH-1:0] wdata
);

  // The RAM has no reset, so its users' enables are only meaningful from the first clock
  // edge, when their own resets have taken effect.
  bit armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  // ACCESS RULES
  a_addr_range :
  assert property (@(posedge clk) disable iff (!armed) en |-> (32'(addr) < DEPTH))
  else $error("pyr_ram_1p: address %0d outside depth %0d", addr, DEPTH);

  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!armed) en |-> !$isunknown({we, addr}))
  else $error("pyr_ram_1p: unknown control with en high");

  a_wdata_known :
  assert property (@(posedge clk) disable iff (!armed) en && we |-> !$isunknown(wdata))
  else $error("pyr_ram_1p: unknown write data");

endmodule

bind pyr_ram_1p pyr_ram_1p_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_pyr_ram_1p_chk (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata)
);
