// Checker for pyr_eq_table: one fill at a time, finished within its length.
module pyr_eq_table_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,
    input logic run_q,
    input logic a_valid_q,
    input logic b_valid_q,
    input logic done
);

  localparam int unsigned FillCycles = 2 * pyr_pkg::MaxTaps + 3;

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   start |-> !run_q && !a_valid_q && !b_valid_q)
  else $error("pyr_eq_table: start during a fill");

  a_fill_length :
  assert property (@(posedge clk) disable iff (!rst_n || clear) start |-> ##FillCycles done)
  else $error("pyr_eq_table: fill did not finish in %0d cycles", FillCycles);

  a_done_single :
  assert property (@(posedge clk) disable iff (!rst_n || clear) done |=> !done)
  else $error("pyr_eq_table: done held for more than a cycle");

endmodule

bind pyr_eq_table pyr_eq_table_chk u_pyr_eq_table_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .start    (start),
    .run_q    (run_q),
    .a_valid_q(a_valid_q),
    .b_valid_q(b_valid_q),
    .done     (done)
);
