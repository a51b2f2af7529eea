// Survivor and hypothesis store, traceback and the symbol output queue.
module pyr_eq_store
  import pyr_pkg::*;
  import pyr_eq_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic                    res_valid,
    input  step_result_t            res,
    input  logic                    drain_start,
    input  logic         [SymW-1:0] train_start,
    input  logic         [SymW-1:0] right_len,
    input  logic         [SymW-1:0] left_len,
    output logic                    eq_demap_sym_valid,
    input  logic                    eq_demap_sym_ready,
    output eq_symbol_t              eq_demap_sym,
    output logic                    eq_demap_sym_last,
    output logic                    drain_done
);

  localparam int unsigned SurvW = $bits(surv_word_t);
  localparam int unsigned HypW = $bits(hyp_word_t);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned CreditW = QueueCountW + 1;
  localparam logic [SymW-1:0] MidLen = SymW'(MidambleLen);

  typedef enum logic [1:0] {
    SEG_TRAIN = 2'd0,
    SEG_RIGHT = 2'd1,
    SEG_LEFT  = 2'd2
  } seg_e;

  // STEP RESULTS
  logic                  surv_wr_en;
  surv_word_t            surv_wr_data;
  logic                  hyp_wr_en;
  logic       [SymW-1:0] hyp_wr_addr;
  hyp_word_t             hyp_wr_data;
  logic                  rd_en;
  logic       [SymW-1:0] rd_addr;
  surv_word_t            surv_rd_data;
  hyp_word_t             hyp_rd_data;
  logic       [HypW-1:0] hyp_wr_bits;
  logic       [HypW-1:0] hyp_rd_bits;

  // Training slices keep their own metrics, later steps give the row of the previous symbol,
  // and the first step of a half gives none because its previous symbol is a training symbol.
  assign surv_wr_en        = res_valid;
  assign surv_wr_data.best = res.best;
  assign surv_wr_data.surv = res.surv;
  assign surv_wr_data.bm   = res.bm;
  assign hyp_wr_en         = res_valid && (res.kind != KIND_FIRST);
  assign hyp_wr_addr       = (res.kind == KIND_TRAIN) ? res.sym : res.sym_prev;
  assign hyp_wr_data       = (res.kind == KIND_TRAIN) ? res.pm : res.hyp;

  pyr_ram_1r1w #(
      .DEPTH(SymRamDepth),
      .WIDTH(SurvW)
  ) u_surv_ram (
      .clk    (clk),
      .wr_en  (surv_wr_en),
      .wr_addr(res.sym),
      .wr_data(surv_wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(surv_rd_data)
  );

  pyr_ram_1r1w #(
      .DEPTH(SymRamDepth),
      .WIDTH(HypW)
  ) u_hyp_ram (
      .clk    (clk),
      .wr_en  (hyp_wr_en),
      .wr_addr(hyp_wr_addr),
      .wr_data(hyp_wr_bits),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(hyp_rd_bits)
  );

  assign hyp_wr_bits = HypW'(hyp_wr_data);
  assign hyp_rd_data = hyp_word_t'(hyp_rd_bits);

  // The last symbol of a half has no later step, so its hypotheses are the final state metrics.
  hyp_word_t [1:0] final_pm_q;
  state_t    [1:0] end_state_q;

  always_ff @(posedge clk) begin
    if (res_valid && res.final_step && (res.kind != KIND_TRAIN)) begin
      final_pm_q[res.half]  <= res.pm;
      end_state_q[res.half] <= res.best;
    end
  end

  // READ SEQUENCER
  logic                   active_q;
  seg_e                   seg_q;
  logic [       SymW-1:0] addr_q;
  logic [       SymW-1:0] seg_remain_q;
  logic                   seg_first_q;
  logic                   credit_ok;
  logic [QueueCountW-1:0] queue_count_q;
  logic                   rd1_valid_q;
  logic                   rd2_valid_q;
  logic                   seg_end;
  logic                   more_right;
  logic                   more_left;
  logic                   last_read;

  assign credit_ok = (CreditW'(queue_count_q) + CreditW'(rd1_valid_q) + CreditW'(rd2_valid_q))
      < CreditW'(QueueDepth);
  assign rd_en = active_q && credit_ok;
  assign rd_addr = addr_q;
  assign seg_end = (seg_remain_q == SymW'(1));
  assign more_right = (seg_q == SEG_TRAIN) && (right_len != '0);
  assign more_left = (seg_q != SEG_LEFT) && (left_len != '0);
  assign last_read = seg_end && !more_right && !more_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      seg_q        <= SEG_TRAIN;
      addr_q       <= '0;
      seg_remain_q <= '0;
      seg_first_q  <= 1'b0;
    end else if (clear) begin
      active_q <= 1'b0;
      seg_q    <= SEG_TRAIN;
    end else if (drain_start) begin
      active_q     <= 1'b1;
      seg_q        <= SEG_TRAIN;
      addr_q       <= train_start;
      seg_remain_q <= MidLen;
      seg_first_q  <= 1'b1;
    end else if (rd_en) begin
      seg_first_q <= 1'b0;
      if (!seg_end) begin
        seg_remain_q <= seg_remain_q - 1'b1;
        addr_q       <= (seg_q == SEG_RIGHT) ? addr_q - 1'b1 : addr_q + 1'b1;
      end else if (more_right) begin
        seg_q        <= SEG_RIGHT;
        seg_remain_q <= right_len;
        seg_first_q  <= 1'b1;
        addr_q       <= train_start + MidLen + right_len - 1'b1;
      end else if (more_left) begin
        seg_q        <= SEG_LEFT;
        seg_remain_q <= left_len;
        seg_first_q  <= 1'b1;
        addr_q       <= '0;
      end else begin
        active_q <= 1'b0;
      end
    end
  end

  // READ DATA AND TRACEBACK
  seg_e                  rd1_seg_q;
  logic       [SymW-1:0] rd1_addr_q;
  logic                  rd1_first_q;
  logic                  rd1_last_q;
  state_t     [     1:0] trace_q;
  half_e                 rd1_half;
  state_t                decision;
  eq_symbol_t            out_sym;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd1_valid_q <= 1'b0;
    end else if (clear) begin
      rd1_valid_q <= 1'b0;
    end else begin
      rd1_valid_q <= rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd1_seg_q   <= seg_q;
      rd1_addr_q  <= addr_q;
      rd1_first_q <= seg_first_q;
      rd1_last_q  <= last_read;
    end
  end

  assign rd1_half = (rd1_seg_q == SEG_LEFT) ? HALF_LEFT : HALF_RIGHT;
  assign decision = (rd1_seg_q == SEG_TRAIN) ? surv_rd_data.best : trace_q[rd1_half];

  always_ff @(posedge clk) begin
    if (drain_start) begin
      trace_q <= end_state_q;
    end else if (rd1_valid_q && (rd1_seg_q != SEG_TRAIN)) begin
      trace_q[rd1_half] <= surv_rd_data.surv[decision];
    end
  end

  always_comb begin
    out_sym.index = rd1_addr_q;
    out_sym.decision = decision;
    out_sym.metric = (rd1_first_q && (rd1_seg_q != SEG_TRAIN)) ? final_pm_q[rd1_half] : hyp_rd_data;
    out_sym.error = MetricW'(surv_rd_data.bm[decision]);
  end

  // METRICS AGAINST THE DECISION
  eq_symbol_t                              rd2_sym_q;
  logic                                    rd2_last_q;
  logic       [  MetricW-1:0]              rd2_ref;
  logic       [MaxStates-1:0][MetricW-1:0] rel_metric;
  eq_symbol_t                              rel_sym;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd2_valid_q <= 1'b0;
    end else if (clear) begin
      rd2_valid_q <= 1'b0;
    end else begin
      rd2_valid_q <= rd1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd1_valid_q) begin
      rd2_sym_q  <= out_sym;
      rd2_last_q <= rd1_last_q;
    end
  end

  // Rows never reach the unused value, so unused GMSK entries pass through unchanged.
  assign rd2_ref = rd2_sym_q.metric[rd2_sym_q.decision];

  always_comb begin
    for (int x = 0; x < MaxStates; x++) begin
      if (rd2_sym_q.metric[x] == MetricUnused) begin
        rel_metric[x] = MetricUnused;
      end else if (rd2_sym_q.metric[x] > rd2_ref) begin
        rel_metric[x] = rd2_sym_q.metric[x] - rd2_ref;
      end else begin
        rel_metric[x] = '0;
      end
    end
  end

  always_comb begin
    rel_sym        = rd2_sym_q;
    rel_sym.metric = rel_metric;
  end

  // OUTPUT QUEUE
  // The read credit keeps a free entry for every symbol in flight, so the queue's ready is
  // never needed.
  localparam int unsigned QueueW = $bits(eq_symbol_t) + 1;

  logic              queue_ready;
  logic [QueueW-1:0] queue_out;
  logic              queue_last;
  logic              out_fire;

  pyr_fifo #(
      .WIDTH(QueueW),
      .DEPTH(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (rd2_valid_q),
      .in_ready (queue_ready),
      .in_data  ({rd2_last_q, rel_sym}),
      .out_valid(eq_demap_sym_valid),
      .out_ready(eq_demap_sym_ready),
      .out_data (queue_out),
      .count    (queue_count_q)
  );

  logic unused_queue_ready;

  assign unused_queue_ready = queue_ready;

  assign out_fire           = eq_demap_sym_valid && eq_demap_sym_ready;
  assign eq_demap_sym       = eq_symbol_t'(queue_out[QueueW-2:0]);
  assign queue_last         = queue_out[QueueW-1];
  assign eq_demap_sym_last  = eq_demap_sym_valid && queue_last;
  assign drain_done         = out_fire && queue_last;

endmodule
