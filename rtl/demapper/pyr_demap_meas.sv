// Burst measurements: training-symbol errors, EVM and input-referred power.
module pyr_demap_meas
  import pyr_pkg::*;
  import pyr_demap_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic                     job_start,
    input  logic                     sym_valid,
    input  sym_meas_t                sym_meas,
    input  logic                     final_start,
    input  modulation_e              modulation,
    input  logic        [PowerW-1:0] power,
    input  logic        [ GainW-1:0] gain,
    output logic                     final_valid,
    output logic        [       7:0] train_errors,
    output logic signed [   DbW-1:0] evm_db,
    output logic signed [   DbW-1:0] power_db
);

  localparam int unsigned StepW = 4;
  localparam logic [StepW-1:0] StepProducts = StepW'(1);
  localparam logic [StepW-1:0] StepFeedA = StepW'(2);
  localparam logic [StepW-1:0] StepFeedB = StepW'(3);
  localparam logic [StepW-1:0] StepPowerOut = StepW'(6);
  localparam logic [StepW-1:0] StepEvmOutA = StepW'(8);
  localparam logic [StepW-1:0] StepEvmOutB = StepW'(9);
  localparam logic [StepW-1:0] StepDone = StepW'(10);
  localparam int unsigned AProdW = ErrSumW + TrainCountW;
  localparam int unsigned BProdW = TrainSumW + DsymW;
  localparam int unsigned PowerFrac = 30;  // 8 fraction bits and the 2048^2 full scale
  localparam logic signed [DbW-1:0] DbFloor = {1'b1, {(DbW - 1) {1'b0}}};
  localparam logic signed [DbW-1:0] DbCeil = {1'b0, {(DbW - 1) {1'b1}}};
  localparam int DbPerGainStep = 32;  // 0.5 dB in 1/64 dB

  // ACCUMULATORS
  logic [    ErrSumW-1:0] err_sum_q;
  logic [      DsymW-1:0] data_count_q;
  logic [  TrainSumW-1:0] train_sum_q;
  logic [TrainCountW-1:0] train_count_q;
  logic [            7:0] train_wrong_q;

  always_ff @(posedge clk) begin
    if (job_start) begin
      err_sum_q     <= '0;
      data_count_q  <= '0;
      train_sum_q   <= '0;
      train_count_q <= '0;
      train_wrong_q <= '0;
    end else if (sym_valid) begin
      if (sym_meas.data) begin
        err_sum_q    <= err_sum_q + ErrSumW'(sym_meas.error);
        data_count_q <= data_count_q + 1'b1;
      end
      if (sym_meas.train) begin
        train_sum_q   <= train_sum_q + TrainSumW'(sym_meas.hyp_sum);
        train_count_q <= train_count_q + 1'b1;
        train_wrong_q <= train_wrong_q + 8'(sym_meas.train_wrong);
      end
    end
  end

  // STEPS
  logic             running_q;
  logic [StepW-1:0] step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      step_q    <= '0;
    end else if (clear) begin
      running_q <= 1'b0;
      step_q    <= '0;
    end else if (final_start) begin
      running_q <= 1'b1;
      step_q    <= StepW'(1);
    end else if (running_q) begin
      running_q <= (step_q != StepDone);
      step_q    <= step_q + 1'b1;
    end
  end

  // PRODUCTS
  // EVM = (err_sum / data_count) / (train_sum / (train_count * C)), with C = 4 for GMSK and 16
  // for 8PSK, so the ratio is A / B with A = err_sum * train_count * C and B = train_sum *
  // data_count. Each product is split in two partial products and summed in the next step.
  logic [AProdW-1:0] a_low_q;
  logic [AProdW-1:0] a_high_q;
  logic [BProdW-1:0] b_low_q;
  logic [BProdW-1:0] b_high_q;
  logic [AProdW-1:0] a_prod_q;
  logic [BProdW-1:0] b_prod_q;
  logic              psk_q;

  always_ff @(posedge clk) begin
    if (final_start) begin
      a_low_q  <= err_sum_q * train_count_q[2:0];
      a_high_q <= err_sum_q * train_count_q[TrainCountW-1:3];
      b_low_q  <= train_sum_q * data_count_q[3:0];
      b_high_q <= train_sum_q * data_count_q[DsymW-1:4];
      psk_q    <= modulation == MOD_8PSK;
    end
    if (running_q && step_q == StepProducts) begin
      a_prod_q <= a_low_q + (a_high_q << 3);
      b_prod_q <= b_low_q + (b_high_q << 4);
    end
  end

  // DECIBELS
  logic                     evm_in_valid;
  logic        [EvmInW-1:0] evm_in_x;
  logic                     evm_out_valid;
  logic                     evm_out_zero;
  logic signed [   DbW-1:0] evm_out_db;
  logic                     power_out_valid;
  logic                     power_out_zero;
  logic signed [   DbW-1:0] power_out_db;

  assign evm_in_valid = running_q && (step_q == StepFeedA || step_q == StepFeedB);
  assign evm_in_x = (step_q == StepFeedA) ? (EvmInW'(a_prod_q) << (psk_q ? 4 : 2)) : EvmInW'(b_prod_q);

  pyr_log2db #(
      .IN_W    (EvmInW),
      .IN_FRAC (0),
      .OUT_W   (DbW),
      .OUT_FRAC(6)
  ) u_evm_db (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (evm_in_valid),
      .in_x     (evm_in_x),
      .out_valid(evm_out_valid),
      .out_zero (evm_out_zero),
      .out_db   (evm_out_db)
  );

  pyr_log2db #(
      .IN_W    (PowerW),
      .IN_FRAC (PowerFrac),
      .OUT_W   (DbW),
      .OUT_FRAC(6)
  ) u_power_db (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (final_start),
      .in_x     (power),
      .out_valid(power_out_valid),
      .out_zero (power_out_zero),
      .out_db   (power_out_db)
  );

  // RESULTS
  logic signed [DbW-1:0] evm_a_q;
  logic                  evm_a_zero_q;
  logic signed [  DbW:0] evm_diff;
  logic signed [  DbW:0] power_ref;
  logic signed [DbW-1:0] evm_q;
  logic signed [DbW-1:0] power_q;
  logic                  done_q;

  assign evm_diff  = (DbW + 1)'(evm_a_q) - (DbW + 1)'(evm_out_db);
  assign power_ref = (DbW + 1)'(power_out_db) - (DbW + 1)'($signed({1'b0, gain}) * DbPerGainStep);

  always_ff @(posedge clk) begin
    if (running_q && step_q == StepEvmOutA) begin
      evm_a_q      <= evm_out_db;
      evm_a_zero_q <= evm_out_zero;
    end
    if (running_q && step_q == StepEvmOutB) begin
      if (evm_a_zero_q) begin
        evm_q <= DbFloor;
      end else if (evm_out_zero) begin
        evm_q <= DbCeil;
      end else begin
        evm_q <= evm_diff[DbW-1:0];
      end
    end
    if (running_q && step_q == StepPowerOut) begin
      if (power_out_zero || power_ref < (DbW + 1)'(DbFloor)) begin
        power_q <= DbFloor;
      end else begin
        power_q <= power_ref[DbW-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else if (clear) begin
      done_q <= 1'b0;
    end else begin
      done_q <= running_q && (step_q == StepEvmOutB);
    end
  end

  // The difference of two logarithms below 2^40 always fits, so its top bit is a copy.
  logic unused_bits;

  assign unused_bits  = ^{evm_diff[DbW], evm_out_valid, power_out_valid};

  assign final_valid  = done_q;
  assign train_errors = train_wrong_q;
  assign evm_db       = evm_q;
  assign power_db     = power_q;

endmodule
