// Step sequencer and survivor state of both burst halves, interleaved on one datapath.
module pyr_eq_trellis
  import pyr_pkg::*;
  import pyr_eq_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  logic                           start,
    input  logic                           gmsk,
    input  logic         [MidambleLen-1:0] train_bits,
    input  logic         [       SymW-1:0] train_start,
    input  logic         [       SymW-1:0] right_len,
    input  logic         [       SymW-1:0] left_len,
    input  logic                           res_valid,
    input  step_result_t                   res,
    output logic                           iss_valid,
    output issue_t                         iss,
    output logic                           done
);

  localparam int unsigned PadW = 1 << TrainIdxW;
  localparam logic [TrainIdxW-1:0] TrainCount = TrainIdxW'(MidambleLen);
  localparam logic [TrainIdxW-1:0] TrainSplitIdx = TrainIdxW'(TrainSplit);
  localparam logic [SymW-1:0] MidLen = SymW'(MidambleLen);

  // TRAINING SYMBOLS AS STATES
  logic [PadW-1:0] train_pad;

  assign train_pad = PadW'(train_bits);

  function automatic state_t train_state(input logic is_gmsk, input logic bit_value);
    return is_gmsk ? {2'b00, bit_value} : {bit_value, 2'b00};
  endfunction

  function automatic state_t train_at(input logic is_gmsk, input logic [PadW-1:0] bits,
                                      input logic [TrainIdxW-1:0] index);
    return train_state(is_gmsk, bits[index]);
  endfunction

  // Each half starts from the training symbol at its edge, with the next five fed back.
  state_t [1:0] edge_src;
  hist_t  [1:0] edge_hist;

  always_comb begin
    edge_src[HALF_RIGHT] = train_at(gmsk, train_pad, TrainIdxW'(MidambleLen - 1));
    edge_src[HALF_LEFT]  = train_at(gmsk, train_pad, '0);
    for (int j = 0; j < HistLen; j++) begin
      edge_hist[HALF_RIGHT][j] = train_at(gmsk, train_pad, TrainIdxW'(MidambleLen - 2 - j));
      edge_hist[HALF_LEFT][j]  = train_at(gmsk, train_pad, TrainIdxW'(1 + j));
    end
  end

  // SURVIVOR STATE
  logic  [1:0][MaxStates-1:0][MetricW-1:0] ctx_pm_q;
  hist_t [1:0][MaxStates-1:0]              ctx_hist_q;
  logic                                    wb_step;
  logic                                    unused_res;

  assign wb_step    = res_valid && (res.kind != KIND_TRAIN);
  assign unused_res = ^{res.sym, res.sym_prev, res.final_step, res.hyp, res.bm, res.best};

  always_ff @(posedge clk) begin
    if (start) begin
      for (int x = 0; x < MaxStates; x++) begin
        ctx_hist_q[HALF_RIGHT][x] <= edge_hist[HALF_RIGHT];
        ctx_hist_q[HALF_LEFT][x]  <= edge_hist[HALF_LEFT];
      end
    end else if (wb_step) begin
      ctx_pm_q[res.half] <= res.pm;
      for (int x = 0; x < MaxStates; x++) begin
        ctx_hist_q[res.half][x] <= hist_t'({
          ctx_hist_q[res.half][res.surv[x]][HistLen-2:0], res.surv[x]
        });
      end
    end
  end

  // ISSUE STATE
  logic                                 running_q;
  logic                                 iss_active_q;
  half_e                                iss_half_q;
  step_kind_e                           iss_kind_q;
  logic       [     SymW-1:0]           iss_sym_q;
  logic       [     SymW-1:0]           iss_sym_prev_q;
  state_t                               iss_count_q;
  logic                                 iss_group_q;
  logic                                 iss_final_q;
  logic       [TrainIdxW-1:0]           iss_train_q;
  logic       [TrainIdxW-1:0]           train_next_q;
  logic       [          1:0][SymW-1:0] next_sym_q;
  logic       [          1:0][SymW-1:0] remain_q;
  logic       [          1:0]           first_q;
  logic       [          1:0]           busy_q;
  half_e                                last_half_q;
  logic       [ PendingW-1:0]           pending_q;

  logic                                 single_src;
  logic                                 src_last;
  logic                                 group_last;
  logic                                 cycle_last;
  logic                                 advance;
  logic                                 train_pending;
  logic       [          1:0]           half_ready;
  logic                                 sel_train;
  logic                                 sel_step;
  half_e                                sel_half;
  logic                                 all_issued;

  assign single_src = (iss_kind_q != KIND_STEP);
  assign src_last = single_src || (gmsk ? (iss_count_q == StateW'(1)) : (iss_count_q == '1));
  assign group_last = gmsk || iss_group_q;
  assign cycle_last = iss_active_q && src_last && group_last;
  assign advance = !iss_active_q || cycle_last;
  assign train_pending = running_q && (train_next_q != TrainCount);

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      half_ready[h] = running_q && (remain_q[h] != '0) &&
          (!busy_q[h] || (wb_step && (res.half == half_e'(h))));
    end
  end

  assign sel_train = advance && train_pending;
  assign sel_step  = advance && !train_pending && (|half_ready);

  always_comb begin
    if (&half_ready) begin
      sel_half = (last_half_q == HALF_RIGHT) ? HALF_LEFT : HALF_RIGHT;
    end else if (half_ready[HALF_LEFT]) begin
      sel_half = HALF_LEFT;
    end else begin
      sel_half = HALF_RIGHT;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_active_q   <= 1'b0;
      iss_half_q     <= HALF_RIGHT;
      iss_kind_q     <= KIND_TRAIN;
      iss_sym_q      <= '0;
      iss_sym_prev_q <= '0;
      iss_count_q    <= '0;
      iss_group_q    <= 1'b0;
      iss_final_q    <= 1'b0;
      iss_train_q    <= '0;
    end else if (clear || start) begin
      iss_active_q <= 1'b0;
      iss_count_q  <= '0;
      iss_group_q  <= 1'b0;
    end else if (sel_train) begin
      iss_active_q   <= 1'b1;
      iss_half_q     <= (train_next_q < TrainSplitIdx) ? HALF_LEFT : HALF_RIGHT;
      iss_kind_q     <= KIND_TRAIN;
      iss_sym_q      <= train_start + SymW'(train_next_q);
      iss_sym_prev_q <= train_start + SymW'(train_next_q);
      iss_count_q    <= '0;
      iss_group_q    <= 1'b0;
      iss_final_q    <= 1'b0;
      iss_train_q    <= train_next_q;
    end else if (sel_step) begin
      iss_active_q <= 1'b1;
      iss_half_q <= sel_half;
      iss_kind_q <= first_q[sel_half] ? KIND_FIRST : KIND_STEP;
      iss_sym_q <= next_sym_q[sel_half];
      iss_sym_prev_q <= (sel_half == HALF_RIGHT) ? next_sym_q[sel_half] - 1'b1 :
          next_sym_q[sel_half] + 1'b1;
      iss_count_q <= '0;
      iss_group_q <= 1'b0;
      iss_final_q <= (remain_q[sel_half] == SymW'(1));
    end else if (advance) begin
      iss_active_q <= 1'b0;
    end else if (group_last) begin
      iss_count_q <= iss_count_q + 1'b1;
      iss_group_q <= 1'b0;
    end else begin
      iss_group_q <= 1'b1;
    end
  end

  // HALF PROGRESS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q    <= 1'b0;
      train_next_q <= '0;
      next_sym_q   <= '0;
      remain_q     <= '0;
      first_q      <= '0;
      busy_q       <= '0;
      last_half_q  <= HALF_LEFT;
    end else if (clear) begin
      running_q    <= 1'b0;
      train_next_q <= '0;
      remain_q     <= '0;
      first_q      <= '0;
      busy_q       <= '0;
      last_half_q  <= HALF_LEFT;
    end else if (start) begin
      running_q              <= 1'b1;
      train_next_q           <= '0;
      next_sym_q[HALF_RIGHT] <= train_start + MidLen;
      next_sym_q[HALF_LEFT]  <= train_start - 1'b1;
      remain_q[HALF_RIGHT]   <= right_len;
      remain_q[HALF_LEFT]    <= left_len;
      first_q                <= '1;
      busy_q                 <= '0;
      last_half_q            <= HALF_LEFT;
    end else begin
      if (done) begin
        running_q <= 1'b0;
      end
      if (sel_train) begin
        train_next_q <= train_next_q + 1'b1;
      end
      if (wb_step) begin
        busy_q[res.half] <= 1'b0;
      end
      if (sel_step) begin
        busy_q[sel_half] <= 1'b1;
        first_q[sel_half] <= 1'b0;
        remain_q[sel_half] <= remain_q[sel_half] - 1'b1;
        next_sym_q[sel_half] <= (sel_half == HALF_RIGHT) ? next_sym_q[sel_half] + 1'b1 :
            next_sym_q[sel_half] - 1'b1;
        last_half_q <= sel_half;
      end
    end
  end

  // STEPS IN FLIGHT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (clear || start) begin
      pending_q <= '0;
    end else if (cycle_last && !res_valid) begin
      pending_q <= pending_q + 1'b1;
    end else if (res_valid && !cycle_last) begin
      pending_q <= pending_q - 1'b1;
    end
  end

  assign all_issued = !train_pending && (remain_q == '0) && !iss_active_q;
  assign done = running_q && all_issued && (pending_q == '0);

  // ISSUE PAYLOAD
  logic   [TrainIdxW-1:0] train_src_idx;
  state_t                 src_state;
  hist_t                  train_hist;
  logic                   train_left;

  assign train_left = (iss_train_q < TrainSplitIdx);
  assign train_src_idx = train_left ? iss_train_q + 1'b1 : iss_train_q - 1'b1;

  always_comb begin
    for (int j = 0; j < HistLen; j++) begin
      train_hist[j] = train_at(
        gmsk,
        train_pad,
        train_left ? iss_train_q + TrainIdxW'(2 + j) : iss_train_q - TrainIdxW'(2 + j)
      );
    end
    unique case (iss_kind_q)
      KIND_TRAIN: src_state = train_at(gmsk, train_pad, train_src_idx);
      KIND_FIRST: src_state = edge_src[iss_half_q];
      KIND_STEP:  src_state = iss_count_q;
      default:    src_state = iss_count_q;
    endcase
  end

  assign iss_valid = iss_active_q;
  assign iss.ctl.half = iss_half_q;
  assign iss.ctl.kind = iss_kind_q;
  assign iss.ctl.sym = iss_sym_q;
  assign iss.ctl.sym_prev = iss_sym_prev_q;
  assign iss.ctl.src = src_state;
  assign iss.ctl.group = iss_group_q;
  assign iss.ctl.first_src = (iss_count_q == '0);
  assign iss.ctl.group_first = !iss_group_q;
  assign iss.ctl.group_last = group_last;
  assign iss.ctl.step_last = src_last && group_last;
  assign iss.ctl.final_step = iss_final_q;
  // Every state of a half holds the edge history before its first step, so the history is read
  // by the source counter for first steps as well.
  assign iss.hist = (iss_kind_q == KIND_TRAIN) ? train_hist : ctx_hist_q[iss_half_q][iss_count_q];
  assign iss.pm = (iss_kind_q == KIND_STEP) ? ctx_pm_q[iss_half_q][iss_count_q] : '0;

endmodule
