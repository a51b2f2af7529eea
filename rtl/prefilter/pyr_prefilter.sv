// Prefilter stage: per-burst MMSE-DFE feedforward filters for both halves and the shortened channels.
module pyr_prefilter
  import pyr_pkg::*;
  import pyr_pre_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             regs_dp_clear,
    input  logic         [       1:0][LayoutFields-1:0][7:0] regs_pre_layout,
    output logic                                             sel_pre_free,
    input  logic                                             sel_pre_wr_en,
    input  logic         [ZAddrW-1:0]                        sel_pre_wr_addr,
    input  ch_iq_t                                           sel_pre_wr_data,
    input  logic                                             sel_pre_job_valid,
    output logic                                             sel_pre_job_ready,
    input  job_desc_t                                        sel_pre_job_desc,
    input  sync_result_t                                     sel_pre_job_sync,
    input  burst_meas_t                                      sel_pre_job_meas,
    input  comb_result_t                                     sel_pre_job_comb,
    input  logic                                             pre_eq_free,
    output logic                                             pre_eq_wr_en,
    output logic         [ZAddrW-1:0]                        pre_eq_wr_addr,
    output ch_iq_t                                           pre_eq_wr_data,
    output logic                                             pre_eq_job_valid,
    input  logic                                             pre_eq_job_ready,
    output job_desc_t                                        pre_eq_job_desc,
    output sync_result_t                                     pre_eq_job_sync,
    output burst_meas_t                                      pre_eq_job_meas,
    output pre_result_t                                      pre_eq_job_pre
);

  localparam int unsigned BufDepth = 2 * ZLen;
  localparam int unsigned BufAddrW = $clog2(BufDepth);
  localparam logic [BufAddrW-1:0] BankOffset = BufAddrW'(ZLen);
  localparam int unsigned FieldTrain = 2;
  localparam int unsigned FieldBurstLen = 5;
  localparam int unsigned LenW = SymW + 1;
  localparam logic [SymW-1:0] BurstMax = SymW'(BurstSymbols);
  localparam logic [LenW-1:0] HalfMid = LenW'(MidambleLen / 2);

  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_START = 3'd1,
    ST_SOLVE = 3'd2,
    ST_FREE  = 3'd3,
    ST_RIGHT = 3'd4,
    ST_GO    = 3'd5,
    ST_LEFT  = 3'd6,
    ST_SEND  = 3'd7
  } state_e;

  // BANKS
  logic [1:0] full_q;
  logic       wr_bank_q;
  logic       rd_bank_q;
  logic       job_in_fire;
  logic       job_out_fire;

  assign sel_pre_free      = rst_n && !regs_dp_clear && !full_q[wr_bank_q];
  assign sel_pre_job_ready = sel_pre_free;
  assign job_in_fire       = sel_pre_job_valid && sel_pre_job_ready;
  assign job_out_fire      = pre_eq_job_valid && pre_eq_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q    <= '0;
      wr_bank_q <= 1'b0;
      rd_bank_q <= 1'b0;
    end else if (regs_dp_clear) begin
      full_q    <= '0;
      wr_bank_q <= 1'b0;
      rd_bank_q <= 1'b0;
    end else begin
      if (job_in_fire) begin
        full_q[wr_bank_q] <= 1'b1;
        wr_bank_q         <= !wr_bank_q;
      end
      if (job_out_fire) begin
        full_q[rd_bank_q] <= 1'b0;
        rd_bank_q         <= !rd_bank_q;
      end
    end
  end

  // JOB STORE
  job_desc_t    [1:0] store_desc_q;
  sync_result_t [1:0] store_sync_q;
  burst_meas_t  [1:0] store_meas_q;
  comb_result_t [1:0] store_comb_q;

  always_ff @(posedge clk) begin
    if (job_in_fire) begin
      store_desc_q[wr_bank_q] <= sel_pre_job_desc;
      store_sync_q[wr_bank_q] <= sel_pre_job_sync;
      store_meas_q[wr_bank_q] <= sel_pre_job_meas;
      store_comb_q[wr_bank_q] <= sel_pre_job_comb;
    end
  end

  // BURST BUFFER
  // Writes are registered with their bank, so a job transfer in the cycle after the last write
  // still finds every sample in the right bank.
  logic                  buf_wr_en_q;
  logic   [BufAddrW-1:0] buf_wr_addr_q;
  ch_iq_t                buf_wr_data_q;
  logic                  fir_rd_en;
  logic   [  ZAddrW-1:0] fir_rd_addr;
  ch_iq_t                buf_rd_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_en_q <= 1'b0;
    end else if (regs_dp_clear) begin
      buf_wr_en_q <= 1'b0;
    end else begin
      buf_wr_en_q <= sel_pre_wr_en && sel_pre_free;
    end
  end

  always_ff @(posedge clk) begin
    if (sel_pre_wr_en) begin
      buf_wr_addr_q <= (wr_bank_q ? BankOffset : '0) + BufAddrW'(sel_pre_wr_addr);
      buf_wr_data_q <= sel_pre_wr_data;
    end
  end

  pyr_ram_1r1w #(
      .DEPTH(BufDepth),
      .WIDTH($bits(ch_iq_t))
  ) u_burst_buf (
      .clk    (clk),
      .wr_en  (buf_wr_en_q),
      .wr_addr(buf_wr_addr_q),
      .wr_data(buf_wr_data_q),
      .rd_en  (fir_rd_en),
      .rd_addr((rd_bank_q ? BankOffset : '0) + BufAddrW'(fir_rd_addr)),
      .rd_data(buf_rd_data)
  );

  // JOB PARAMETERS
  // The right half takes the symbols from training start + 13 up to the burst end, and the left
  // half those below, so both cover half of the midamble.
  state_e             state_q;
  logic               job_start;
  logic               job_no_burst;
  logic               job_bank;
  logic   [ SymW-1:0] job_burst_len;
  logic   [ LenW-1:0] job_train_mid;
  logic   [ SymW-1:0] job_split;
  logic   [TapsW-1:0] job_taps;
  logic               no_burst_q;
  logic   [ SymW-1:0] split_q;
  logic   [ SymW-1:0] right_count_q;
  logic   [TapsW-1:0] taps_q;

  assign job_start = (state_q == ST_IDLE) && full_q[rd_bank_q];
  assign job_no_burst = store_sync_q[rd_bank_q].no_burst;
  assign job_bank = store_desc_q[rd_bank_q].table_bank;
  assign job_burst_len = (regs_pre_layout[job_bank][FieldBurstLen] > BurstMax) ? BurstMax :
      regs_pre_layout[job_bank][FieldBurstLen];
  assign job_train_mid = LenW'(regs_pre_layout[job_bank][FieldTrain]) + HalfMid;
  assign job_split     = (job_train_mid > LenW'(job_burst_len)) ? job_burst_len : job_train_mid[SymW-1:0];
  assign job_taps      = (store_desc_q[rd_bank_q].num_taps == '0) ? TapsW'(MaxTaps) :
      store_desc_q[rd_bank_q].num_taps;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      no_burst_q    <= 1'b0;
      split_q       <= '0;
      right_count_q <= '0;
      taps_q        <= '0;
    end else if (job_start) begin
      no_burst_q    <= job_no_burst;
      split_q       <= job_split;
      right_count_q <= job_burst_len - job_split;
      taps_q        <= job_taps;
    end
  end

  // SOLVER
  logic                      solve_in_ready;
  logic                      solve_out_valid;
  logic                      solve_out_ready;
  ch_iq_t      [ FfTaps-1:0] ff_right;
  ch_iq_t      [ FfTaps-1:0] ff_left;
  logic signed [ ShiftW-1:0] shift_right;
  logic signed [ ShiftW-1:0] shift_left;
  taps_t                     b_right;
  taps_t                     b_left;
  logic        [Sigma2W-1:0] sigma2_right;
  logic        [Sigma2W-1:0] sigma2_left;
  logic        [Sigma2W-1:0] sigma2_mean;

  assign solve_out_ready = (state_q == ST_SEND) && !no_burst_q && pre_eq_job_ready;

  pyr_dfe_solver u_solver (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (regs_dp_clear),
      .in_valid        (state_q == ST_START),
      .in_ready        (solve_in_ready),
      .in_taps         (store_comb_q[rd_bank_q].c),
      .in_num_taps     (taps_q),
      .in_sigma2       (store_comb_q[rd_bank_q].sigma2),
      .out_valid       (solve_out_valid),
      .out_ready       (solve_out_ready),
      .out_ff_right    (ff_right),
      .out_shift_right (shift_right),
      .out_ff_left     (ff_left),
      .out_shift_left  (shift_left),
      .out_b_right     (b_right),
      .out_b_left      (b_left),
      .out_sigma2_right(sigma2_right),
      .out_sigma2_left (sigma2_left),
      .out_sigma2      (sigma2_mean)
  );

  // FILTER
  logic              fir_start;
  logic              fir_left;
  logic              fir_busy;
  logic              fir_done;
  logic [ZAddrW-1:0] fir_feed_addr;
  logic [ZAddrW-1:0] fir_out_addr;
  logic [ZAddrW-1:0] fir_count;
  logic              seg_left_q;

  assign fir_left = (state_q == ST_GO) || ((state_q == ST_FREE) && (right_count_q == '0));
  assign fir_start = ((state_q == ST_FREE) && pre_eq_free && ((right_count_q != '0) || (split_q != '0))) ||
      (state_q == ST_GO);

  always_ff @(posedge clk) begin
    if (fir_start) begin
      seg_left_q <= fir_left;
    end
  end

  // Right half: y'[n] from z[n .. n+15]. Left half: y'[n] from z[n+L-1] down to z[n+L-16].
  always_comb begin
    if (fir_left) begin
      fir_feed_addr = split_q + ZAddrW'(taps_q) + ZAddrW'(ZPad - 2);
      fir_out_addr  = split_q + ZAddrW'(ZPad - 1);
      fir_count     = split_q;
    end else begin
      fir_feed_addr = split_q + ZAddrW'(ZPad);
      fir_out_addr  = split_q + ZAddrW'(ZPad);
      fir_count     = right_count_q;
    end
  end

  pyr_pre_fir u_fir (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (regs_dp_clear),
      .start       (fir_start),
      .in_feed_addr(fir_feed_addr),
      .in_out_addr (fir_out_addr),
      .in_down     (fir_left),
      .in_count    (fir_count),
      .in_taps     (seg_left_q ? ff_left : ff_right),
      .in_shift    (seg_left_q ? shift_left : shift_right),
      .busy        (fir_busy),
      .done        (fir_done),
      .buf_rd_en   (fir_rd_en),
      .buf_rd_addr (fir_rd_addr),
      .buf_rd_data (buf_rd_data),
      .out_wr_en   (pre_eq_wr_en),
      .out_wr_addr (pre_eq_wr_addr),
      .out_wr_data (pre_eq_wr_data)
  );

  // JOB SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else if (regs_dp_clear) begin
      state_q <= ST_IDLE;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (job_start) begin
            state_q <= job_no_burst ? ST_SEND : ST_START;
          end
        end
        ST_START: begin
          if (solve_in_ready) begin
            state_q <= ST_SOLVE;
          end
        end
        ST_SOLVE: begin
          if (solve_out_valid) begin
            state_q <= ST_FREE;
          end
        end
        ST_FREE: begin
          if (pre_eq_free) begin
            if (right_count_q != '0) begin
              state_q <= ST_RIGHT;
            end else if (split_q != '0) begin
              state_q <= ST_LEFT;
            end else begin
              state_q <= ST_SEND;
            end
          end
        end
        ST_RIGHT: begin
          if (fir_done) begin
            state_q <= (split_q != '0) ? ST_GO : ST_SEND;
          end
        end
        ST_GO:   state_q <= ST_LEFT;
        ST_LEFT: begin
          if (fir_done) begin
            state_q <= ST_SEND;
          end
        end
        ST_SEND: begin
          if (pre_eq_job_ready) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // OUTPUT JOB
  assign pre_eq_job_valid = (state_q == ST_SEND);
  assign pre_eq_job_desc  = store_desc_q[rd_bank_q];
  assign pre_eq_job_sync  = store_sync_q[rd_bank_q];
  assign pre_eq_job_meas  = store_meas_q[rd_bank_q];

  always_comb begin
    pre_eq_job_pre = '0;
    if (!no_burst_q) begin
      pre_eq_job_pre.b_right = b_right;
      pre_eq_job_pre.b_left  = b_left;
      pre_eq_job_pre.sigma2  = sigma2_mean;
    end
  end

  // The stream number and the noise figures of the single halves are not needed here.
  logic unused_bits;

  assign unused_bits = ^{store_comb_q[rd_bank_q].stream, sigma2_right, sigma2_left, fir_busy};

endmodule
