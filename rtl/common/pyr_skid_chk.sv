// Checker for pyr_skid.
module pyr_skid_chk #(
    parameter int unsigned WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  localparam int unsigned ShadowDepth = 4;

  logic             in_fire;
  logic             out_fire;
  logic [      2:0] fill_q;
  logic [WIDTH-1:0] shadow_q    [ShadowDepth];
  logic [      1:0] shadow_wr_q;
  logic [      1:0] shadow_rd_q;

  assign in_fire  = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;

  // SHADOW QUEUE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q      <= '0;
      shadow_wr_q <= '0;
      shadow_rd_q <= '0;
    end else begin
      fill_q      <= fill_q + 3'(in_fire) - 3'(out_fire);
      shadow_wr_q <= shadow_wr_q + 2'(in_fire);
      shadow_rd_q <= shadow_rd_q + 2'(out_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire) begin
      shadow_q[shadow_wr_q] <= in_data;
    end
  end

  // RESET
  // Sampling the reset as data is intended here.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !in_ready && !out_valid)
  else $error("pyr_skid: ready or valid high in reset");
  /* verilator lint_on SYNCASYNCNET */

  // OCCUPANCY
  a_fill_max :
  assert property (@(posedge clk) disable iff (!rst_n) fill_q <= 3'd2)
  else $error("pyr_skid: more than two words held");

  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (fill_q < 3'd2))
  else $error("pyr_skid: ready does not match occupancy");

  a_valid_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (fill_q != '0))
  else $error("pyr_skid: out_valid does not match occupancy");

  // OUTPUT HANDSHAKE
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("pyr_skid: output changed while stalled");

  // ORDER
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire |-> out_data == shadow_q[shadow_rd_q])
  else $error("pyr_skid: output out of order");

endmodule

bind pyr_skid pyr_skid_chk #(
    .WIDTH(WIDTH)
) u_pyr_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
