// Checker for pyr_eq_trellis: step order and survivor state hazards.
module pyr_eq_trellis_chk
  import pyr_pkg::*;
  import pyr_eq_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      clear,
    input logic                      start,
    input logic                      running_q,
    input logic                      res_valid,
    input half_e                     res_half,
    input step_kind_e                res_kind,
    input logic                      iss_valid,
    input half_e                     iss_half,
    input step_kind_e                iss_kind,
    input logic       [    SymW-1:0] iss_sym,
    input logic                      cycle_last,
    input logic       [PendingW-1:0] pending_q,
    input logic       [         1:0] busy_q,
    input logic                      done
);

  localparam logic [PendingW-1:0] PendingMax = '1;

  // SEQUENCE
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear) start |-> !running_q)
  else $error("pyr_eq_trellis: start while running");

  a_issue_running :
  assert property (@(posedge clk) disable iff (!rst_n || clear) iss_valid |-> running_q)
  else $error("pyr_eq_trellis: issue outside a run");

  a_issue_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   iss_valid |-> 32'(iss_sym) < BurstSymbols)
  else $error("pyr_eq_trellis: symbol %0d outside the burst", iss_sym);

  a_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || clear) done |-> !iss_valid && !res_valid)
  else $error("pyr_eq_trellis: done with steps in flight");

  // STEPS IN FLIGHT
  a_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   res_valid |-> (pending_q != '0) || cycle_last)
  else $error("pyr_eq_trellis: step result with no step in flight");

  a_pending_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   cycle_last |-> (pending_q != PendingMax) || res_valid)
  else $error("pyr_eq_trellis: too many steps in flight");

  // A half's state is read at issue and written back by its result; the two never overlap.
  a_one_step_per_half :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   res_valid && (res_kind != KIND_TRAIN) |-> busy_q[res_half])
  else $error("pyr_eq_trellis: result for a half with no step in flight");

  a_no_read_before_write :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   res_valid && (res_kind != KIND_TRAIN) |->
                   !(iss_valid && (iss_kind != KIND_TRAIN) && (iss_half == res_half)))
  else $error("pyr_eq_trellis: half issued before its previous step was written back");

endmodule

bind pyr_eq_trellis pyr_eq_trellis_chk u_pyr_eq_trellis_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .start     (start),
    .running_q (running_q),
    .res_valid (res_valid),
    .res_half  (res.half),
    .res_kind  (res.kind),
    .iss_valid (iss_valid),
    .iss_half  (iss.ctl.half),
    .iss_kind  (iss.ctl.kind),
    .iss_sym   (iss.ctl.sym),
    .cycle_last(cycle_last),
    .pending_q (pending_q),
    .busy_q    (busy_q),
    .done      (done)
);
