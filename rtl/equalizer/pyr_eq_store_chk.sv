// Checker for pyr_eq_store: output queue, handshake and store access.
module pyr_eq_store_chk
  import pyr_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             res_valid,
    input logic             rd_en,
    input logic             rd1_valid_q,
    input logic             rd2_valid_q,
    input logic       [2:0] queue_count_q,
    input logic             active_q,
    input logic             drain_start,
    input logic             eq_demap_sym_valid,
    input logic             eq_demap_sym_ready,
    input eq_symbol_t       eq_demap_sym,
    input logic             eq_demap_sym_last
);

  localparam int unsigned QueueDepth = 4;

  logic out_fire;

  assign out_fire = eq_demap_sym_valid && eq_demap_sym_ready;

  // RESET
  // Sampling the reset as data is intended here.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !eq_demap_sym_valid)
  else $error("pyr_eq_store: symbol valid in reset");
  /* verilator lint_on SYNCASYNCNET */

  // OUTPUT QUEUE
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count_q) <= QueueDepth)
  else $error("pyr_eq_store: queue holds %0d symbols", queue_count_q);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   rd2_valid_q |-> (32'(queue_count_q) < QueueDepth) || out_fire)
  else $error("pyr_eq_store: read data with a full queue");

  a_sym_hold :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   eq_demap_sym_valid && !eq_demap_sym_ready |=>
                   eq_demap_sym_valid && $stable(
      eq_demap_sym
  ) && $stable(
      eq_demap_sym_last
  ))
  else $error("pyr_eq_store: symbol changed while stalled");

  a_last_valid :
  assert property (@(posedge clk) disable iff (!rst_n) eq_demap_sym_last |-> eq_demap_sym_valid)
  else $error("pyr_eq_store: last without valid");

  a_index_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
                   eq_demap_sym_valid |-> 32'(eq_demap_sym.index) < BurstSymbols)
  else $error("pyr_eq_store: symbol index %0d outside the burst", eq_demap_sym.index);

  // SOFT OUTPUT
  a_decision_metric_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   eq_demap_sym_valid |-> eq_demap_sym.metric[eq_demap_sym.decision] == '0)
  else $error("pyr_eq_store: symbol %0d not zero at its decision", eq_demap_sym.index);

  // STORE ACCESS
  a_no_read_during_run :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !(res_valid && rd_en))
  else $error("pyr_eq_store: store read while steps are written");

  a_drain_from_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   drain_start |-> !active_q && !rd1_valid_q && !rd2_valid_q && (queue_count_q == '0))
  else $error("pyr_eq_store: drain started before the last one ended");

endmodule

bind pyr_eq_store pyr_eq_store_chk u_pyr_eq_store_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .clear             (clear),
    .res_valid         (res_valid),
    .rd_en             (rd_en),
    .rd1_valid_q       (rd1_valid_q),
    .rd2_valid_q       (rd2_valid_q),
    .queue_count_q     (queue_count_q),
    .active_q          (active_q),
    .drain_start       (drain_start),
    .eq_demap_sym_valid(eq_demap_sym_valid),
    .eq_demap_sym_ready(eq_demap_sym_ready),
    .eq_demap_sym      (eq_demap_sym),
    .eq_demap_sym_last (eq_demap_sym_last)
);
