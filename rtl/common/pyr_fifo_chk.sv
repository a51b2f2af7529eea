// Checker for pyr_fifo.
module pyr_fifo_chk #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 4,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              in_valid,
    input logic              in_ready,
    input logic [ WIDTH-1:0] in_data,
    input logic              out_valid,
    input logic              out_ready,
    input logic [ WIDTH-1:0] out_data,
    input logic [CountW-1:0] count
);

  localparam bit UseFlops = (DEPTH * WIDTH <= 4096);
  localparam int unsigned ShadowDepth = DEPTH + 1;
  localparam int unsigned ShadowPtrW = $clog2(ShadowDepth);

  logic                  in_fire;
  logic                  out_fire;
  logic [    CountW-1:0] fill_q;
  logic [     WIDTH-1:0] shadow_q    [ShadowDepth];
  logic [ShadowPtrW-1:0] shadow_wr_q;
  logic [ShadowPtrW-1:0] shadow_rd_q;

  assign in_fire  = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;

  // SHADOW QUEUE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q      <= '0;
      shadow_wr_q <= '0;
      shadow_rd_q <= '0;
    end else if (clear) begin
      fill_q      <= '0;
      shadow_wr_q <= '0;
      shadow_rd_q <= '0;
    end else begin
      if (in_fire && !out_fire) begin
        fill_q <= fill_q + 1'b1;
      end else if (out_fire && !in_fire) begin
        fill_q <= fill_q - 1'b1;
      end
      if (in_fire) begin
        shadow_wr_q <= (shadow_wr_q == ShadowPtrW'(ShadowDepth - 1)) ? '0 : shadow_wr_q + 1'b1;
      end
      if (out_fire) begin
        shadow_rd_q <= (shadow_rd_q == ShadowPtrW'(ShadowDepth - 1)) ? '0 : shadow_rd_q + 1'b1;
      end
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
  assert property (@(posedge clk) !rst_n |-> !in_ready && !out_valid && count == '0)
  else $error("pyr_fifo: ready, valid or count nonzero in reset");
  /* verilator lint_on SYNCASYNCNET */

  // CLEAR
  // A cycle with the clear transfers nothing, and the FIFO is empty in the next one.
  a_clear_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !in_ready && !out_valid)
  else $error("pyr_fifo: transfer offered during a clear");

  a_clear_empty :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> count == '0 && !out_valid)
  else $error("pyr_fifo: not empty after a clear");

  c_clear_held :
  cover property (@(posedge clk) disable iff (!rst_n) clear && count != '0);

  // FILL COUNT
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == fill_q)
  else $error("pyr_fifo: count %0d, expected %0d", count, fill_q);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_fire |-> (32'(count) < DEPTH))
  else $error("pyr_fifo: write while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> count != '0)
  else $error("pyr_fifo: valid while empty");

  a_ready_not_full :
  // The reset is sampled here as well, because the edge that ends it sees the disable
  // off while the sampled ready is still low.
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_ready == (rst_n && !clear && (32'(count) < DEPTH)))
  else $error("pyr_fifo: ready does not match the fill count");

  if (UseFlops) begin : g_flop_valid
    a_valid_not_empty :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid == (!clear && (count != '0)))
    else $error("pyr_fifo: valid does not match the fill count");
  end

  // OUTPUT HANDSHAKE
  // Only a clear may take back a word on offer.
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready |=> clear || (out_valid && $stable(
      out_data
  )))
  else $error("pyr_fifo: output changed while stalled");

  // ORDER
  // Words are compared with ===, so an unknown word that went in must come out as the same
  // unknown word, and a known one must come out known. Whether a word may be unknown at all
  // is for the checkers of the FIFO's producer and consumer to judge.
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_fire |-> out_data === shadow_q[shadow_rd_q])
  else $error("pyr_fifo: output out of order");

endmodule

bind pyr_fifo pyr_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_pyr_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
