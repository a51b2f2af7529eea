// Checker for pyr_pre_fir: start rules, address ranges and the number of reads and writes.
module pyr_pre_fir_chk
  import pyr_pkg::*;
  import pyr_pre_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              start,
    input logic [ZAddrW-1:0] in_count,
    input logic              busy,
    input logic              done,
    input logic              buf_rd_en,
    input logic [ZAddrW-1:0] buf_rd_addr,
    input logic              out_wr_en,
    input logic [ZAddrW-1:0] out_wr_addr
);

  logic [ZAddrW:0] reads_q;
  logic [ZAddrW:0] writes_q;
  logic [ZAddrW:0] count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q  <= '0;
      writes_q <= '0;
      count_q  <= '0;
    end else if (clear) begin
      reads_q  <= '0;
      writes_q <= '0;
      count_q  <= '0;
    end else if (start && !busy) begin
      reads_q  <= '0;
      writes_q <= '0;
      count_q  <= (ZAddrW + 1)'(in_count);
    end else begin
      reads_q  <= reads_q + (ZAddrW + 1)'(buf_rd_en);
      writes_q <= writes_q + (ZAddrW + 1)'(out_wr_en);
    end
  end

  // Sampling the reset as data is intended here.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !out_wr_en && !buf_rd_en && !busy)
  else $error("pyr_pre_fir: active in reset");
  /* verilator lint_on SYNCASYNCNET */

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear) start |-> !busy && (in_count != '0))
  else $error("pyr_pre_fir: start while busy or with no outputs");

  a_read_range :
  assert property (@(posedge clk) disable iff (!rst_n || clear) buf_rd_en |-> 32'(buf_rd_addr) < ZLen)
  else $error("pyr_pre_fir: read of entry %0d", buf_rd_addr);

  a_write_range :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   out_wr_en |-> (32'(out_wr_addr) >= ZPad) && (32'(out_wr_addr) < ZPad + BurstSymbols))
  else $error("pyr_pre_fir: write of entry %0d outside the burst", out_wr_addr);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !busy |-> !out_wr_en && !buf_rd_en)
  else $error("pyr_pre_fir: access while idle");

  // Every output reads one sample, and the first also the 15 before it.
  a_counts :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   done |-> (writes_q == count_q) && (reads_q == count_q + (ZAddrW + 1)'(FfTaps - 1)))
  else $error("pyr_pre_fir: %0d reads and %0d writes for %0d outputs", reads_q, writes_q, count_q);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || clear) done |=> !done && !busy)
  else $error("pyr_pre_fir: done held");

endmodule

bind pyr_pre_fir pyr_pre_fir_chk u_pyr_pre_fir_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .start      (start),
    .in_count   (in_count),
    .busy       (busy),
    .done       (done),
    .buf_rd_en  (buf_rd_en),
    .buf_rd_addr(buf_rd_addr),
    .out_wr_en  (out_wr_en),
    .out_wr_addr(out_wr_addr)
);
