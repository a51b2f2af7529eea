// Checker for pyr_demap_meas: step timing of the decibel conversions and counter ranges.
module pyr_demap_meas_chk
  import pyr_pkg::*;
  import pyr_demap_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   clear,
    input logic                   sym_valid,
    input logic                   sym_data,
    input logic                   sym_train,
    input logic                   final_start,
    input logic                   running_q,
    input logic [            3:0] step_q,
    input logic                   evm_out_valid,
    input logic                   power_out_valid,
    input logic [      DsymW-1:0] data_count_q,
    input logic [TrainCountW-1:0] train_count_q
);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear) final_start |-> !running_q)
  else $error("pyr_demap_meas: start while running");

  a_power_step :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   power_out_valid == (running_q && step_q == 4'd6))
  else $error("pyr_demap_meas: power result at step %0d", step_q);

  a_evm_step :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   evm_out_valid == (running_q && (step_q == 4'd8 || step_q == 4'd9)))
  else $error("pyr_demap_meas: EVM result at step %0d", step_q);

  a_data_count :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   sym_valid && sym_data |-> 32'(data_count_q) < MaxDataSymbols)
  else $error("pyr_demap_meas: more than %0d data symbols", MaxDataSymbols);

  a_train_count :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   sym_valid && sym_train |-> 32'(train_count_q) < MidambleLen)
  else $error("pyr_demap_meas: more than %0d training slices", MidambleLen);

endmodule

bind pyr_demap_meas pyr_demap_meas_chk u_pyr_demap_meas_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear          (clear),
    .sym_valid      (sym_valid),
    .sym_data       (sym_meas.data),
    .sym_train      (sym_meas.train),
    .final_start    (final_start),
    .running_q      (running_q),
    .step_q         (step_q),
    .evm_out_valid  (evm_out_valid),
    .power_out_valid(power_out_valid),
    .data_count_q   (data_count_q),
    .train_count_q  (train_count_q)
);
