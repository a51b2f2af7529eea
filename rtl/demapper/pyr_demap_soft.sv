// Symbol pipeline: max-log soft values, their scaling, the data slot and the measurement terms.
module pyr_demap_soft
  import pyr_pkg::*;
  import pyr_demap_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  logic                        in_valid,
    input  eq_symbol_t                  in_sym,
    input  sym_cfg_t                    cfg,
    input  logic        [GainMantW-1:0] gain,
    input  logic        [   ShiftW-1:0] shift,
    input  logic        [    ProdW-1:0] half,
    output logic                        meas_valid,
    output sym_meas_t                   meas,
    output logic                        slot_wr_en,
    output logic        [    DsymW-1:0] slot_wr_addr,
    output soft_lanes_t                 slot_wr_data,
    output logic                        busy
);

  localparam int unsigned Stages = 7;
  localparam int unsigned MeasStage = 4;
  localparam logic [PosW-1:0] DsymLimit = PosW'(MaxDataSymbols);
  localparam logic [ProdW-1:0] SoftLimit = ProdW'(SoftMax);

  function automatic logic [MetricW-1:0] min2(input logic [MetricW-1:0] a,
                                              input logic [MetricW-1:0] b);
    return (b < a) ? b : a;
  endfunction

  // VALID PIPE
  logic [Stages:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], in_valid};
    end
  end

  assign busy = |valid_q;

  // S1 INPUT
  eq_symbol_t sym_s1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      sym_s1 <= in_sym;
    end
  end

  // S2 HALF MINIMA, PAIR SUMS, SLOT AND TRAINING POSITION
  // Each lane keeps the minimum of points 0-3 and of points 4-7 for either bit value.
  logic [MaxStates-1:0][MetricW-1:0] masked_one[Lanes];
  logic [MaxStates-1:0][MetricW-1:0] masked_zero[Lanes];
  logic [MaxStates-1:0][MetricW-1:0] hyp_metric;
  logic [1:0][MetricW-1:0] half_one_s2[Lanes];
  logic [1:0][MetricW-1:0] half_zero_s2[Lanes];
  logic [3:0][MetricW:0] pair_sum_s2;
  logic [PosW-1:0] index_pos;
  logic in_left;
  logic in_right;
  logic in_train;
  logic [PosW-1:0] slot_left;
  logic [PosW-1:0] slot_right;
  logic [PosW-1:0] slot_pos;
  logic [PosW-1:0] train_pos;
  logic [DsymW-1:0] slot_s2;
  logic data_s2;
  logic train_s2;
  logic [4:0] train_index_s2;
  logic [2:0] decision_s2;
  logic [Lanes-1:0] decided_one;
  logic [Lanes-1:0] decided_one_s2;
  logic [MetricW-1:0] error_s2;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      for (int unsigned point = 0; point < MaxStates; point++) begin
        masked_one[lane][point]  = cfg.mask_one[lane][point] ? sym_s1.metric[point] : MetricMax;
        masked_zero[lane][point] = cfg.mask_zero[lane][point] ? sym_s1.metric[point] : MetricMax;
      end
    end
    for (int unsigned point = 0; point < MaxStates; point++) begin
      hyp_metric[point] = cfg.mask_hyp[point] ? sym_s1.metric[point] : '0;
    end
  end

  // Decided bit per lane
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (cfg.modulation == MOD_8PSK) begin
        decided_one[lane] = cfg.mask_one[lane][sym_s1.decision];
      end else begin
        decided_one[lane] = (lane == 0) && sym_s1.decision[0];
      end
    end
  end

  assign index_pos  = PosW'(sym_s1.index);
  assign in_left    = (index_pos >= PosW'(cfg.left_start)) && (index_pos < cfg.left_end);
  assign in_right   = (index_pos >= PosW'(cfg.right_start)) && (index_pos < cfg.right_end);
  assign in_train   = (index_pos >= PosW'(cfg.train_start)) && (index_pos < cfg.train_end);
  assign slot_left  = index_pos - PosW'(cfg.left_start);
  assign slot_right = index_pos + cfg.right_base;
  assign slot_pos   = in_left ? slot_left : slot_right;
  assign train_pos  = index_pos - PosW'(cfg.train_start);

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        for (int unsigned part = 0; part < 2; part++) begin
          half_one_s2[lane][part] <= min2(
              min2(
                  masked_one[lane][4*part], masked_one[lane][4*part+1]
              ),
              min2(
                  masked_one[lane][4*part+2], masked_one[lane][4*part+3])
          );
          half_zero_s2[lane][part] <= min2(
              min2(
                  masked_zero[lane][4*part], masked_zero[lane][4*part+1]
              ),
              min2(
                  masked_zero[lane][4*part+2], masked_zero[lane][4*part+3])
          );
        end
      end
      for (int unsigned pair = 0; pair < 4; pair++) begin
        pair_sum_s2[pair] <= {1'b0, hyp_metric[2*pair]} + {1'b0, hyp_metric[2*pair+1]};
      end
      slot_s2        <= slot_pos[DsymW-1:0];
      data_s2        <= (in_left || in_right) && (slot_pos < DsymLimit);
      train_s2       <= in_train;
      train_index_s2 <= train_pos[4:0];
      decision_s2    <= sym_s1.decision;
      decided_one_s2 <= decided_one;
      error_s2       <= sym_s1.error;
    end
  end

  // S3 LANE MINIMA, TRAINING CHECK
  logic [MetricW-1:0] min_one_s3[Lanes];
  logic [MetricW-1:0] min_zero_s3[Lanes];
  logic [1:0][MetricW+1:0] quad_sum_s3;
  logic [31:0] training_ext;
  logic train_bit;
  logic [2:0] train_decision;
  logic [DsymW-1:0] slot_s3;
  logic data_s3;
  logic train_s3;
  logic wrong_s3;
  logic [Lanes-1:0] decided_one_s3;
  logic [MetricW-1:0] error_s3;

  assign training_ext = 32'(cfg.training);
  assign train_bit = training_ext[train_index_s2];
  assign train_decision = (cfg.modulation == MOD_8PSK) ? {train_bit, 2'b00} : {2'b00, train_bit};

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        min_one_s3[lane]  <= min2(half_one_s2[lane][0], half_one_s2[lane][1]);
        min_zero_s3[lane] <= min2(half_zero_s2[lane][0], half_zero_s2[lane][1]);
      end
      for (int unsigned quad = 0; quad < 2; quad++) begin
        quad_sum_s3[quad] <= {1'b0, pair_sum_s2[2*quad]} + {1'b0, pair_sum_s2[2*quad+1]};
      end
      slot_s3 <= slot_s2;
      data_s3 <= data_s2;
      train_s3 <= train_s2;
      wrong_s3 <= train_s2 && (decision_s2 != train_decision);
      decided_one_s3 <= decided_one_s2;
      error_s3 <= error_s2;
    end
  end

  // S4 DECIDED SIGN, METRIC DIFFERENCE MAGNITUDE, SIGNAL SUM
  // The sign follows the decision, not the metric difference. The equalizer's metrics are relative
  // to its decision, so the two agree wherever the difference is not 0.
  logic [Lanes-1:0] negative_s4;
  logic [MagW-1:0] magnitude_s4[Lanes];
  logic [DsymW-1:0] slot_s4;
  logic data_s4;
  sym_meas_t meas_s4;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        negative_s4[lane] <= decided_one_s3[lane];
        magnitude_s4[lane] <= (min_one_s3[lane] < min_zero_s3[lane]) ?
            (min_zero_s3[lane] - min_one_s3[lane]) : (min_one_s3[lane] - min_zero_s3[lane]);
      end
      slot_s4             <= slot_s3;
      data_s4             <= data_s3;
      meas_s4.data        <= data_s3;
      meas_s4.train       <= train_s3;
      meas_s4.train_wrong <= wrong_s3;
      meas_s4.error       <= error_s3;
      meas_s4.hyp_sum     <= {1'b0, quad_sum_s3[0]} + {1'b0, quad_sum_s3[1]};
    end
  end

  assign meas_valid = valid_q[MeasStage];
  assign meas       = meas_s4;

  // S5 PARTIAL PRODUCTS
  logic [Lanes-1:0] negative_s5;
  logic [GainMantW+7:0] product_low_s5[Lanes];
  logic [GainMantW+7:0] product_mid_s5[Lanes];
  logic [GainMantW+MagW-17:0] product_high_s5[Lanes];
  logic [DsymW-1:0] slot_s5;
  logic data_s5;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        product_low_s5[lane]  <= magnitude_s4[lane][7:0] * gain;
        product_mid_s5[lane]  <= magnitude_s4[lane][15:8] * gain;
        product_high_s5[lane] <= magnitude_s4[lane][MagW-1:16] * gain;
      end
      negative_s5 <= negative_s4;
      slot_s5     <= slot_s4;
      data_s5     <= data_s4;
    end
  end

  // S6 PRODUCT PLUS ROUNDING HALF
  logic [Lanes-1:0] negative_s6;
  logic [ProdW-1:0] product_s6[Lanes];
  logic [DsymW-1:0] slot_s6;
  logic data_s6;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        product_s6[lane] <= (ProdW'(product_high_s5[lane]) << 16) + (ProdW'(product_mid_s5[lane]) << 8) +
            ProdW'(product_low_s5[lane]) + half;
      end
      negative_s6 <= negative_s5;
      slot_s6     <= slot_s5;
      data_s6     <= data_s5;
    end
  end

  // S7 SHIFT, SATURATE AND SIGN
  // A magnitude that rounds to 0 is sent as 1, because a soft value of 0 would lose the decided bit.
  logic [ProdW-1:0] shifted[Lanes];
  logic [SoftW-1:0] magnitude_sat[Lanes];
  soft_lanes_t soft_s7;
  logic [DsymW-1:0] slot_s7;
  logic data_s7;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      shifted[lane] = product_s6[lane] >> shift;
      if (shifted[lane] > SoftLimit) begin
        magnitude_sat[lane] = SoftW'(SoftMax);
      end else if (shifted[lane][SoftW-1:0] == '0) begin
        magnitude_sat[lane] = SoftW'(1);
      end else begin
        magnitude_sat[lane] = shifted[lane][SoftW-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        soft_s7[lane] <= negative_s6[lane] ? -$signed(magnitude_sat[lane]) :
            $signed(magnitude_sat[lane]);
      end
      slot_s7 <= slot_s6;
      data_s7 <= data_s6;
    end
  end

  // Training positions past 31 are never in the training range.
  logic unused_bits;

  assign unused_bits  = ^train_pos[PosW-1:5];

  assign slot_wr_en   = valid_q[Stages] && data_s7;
  assign slot_wr_addr = slot_s7;
  assign slot_wr_data = soft_s7;

endmodule
