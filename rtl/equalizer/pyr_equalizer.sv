// Equalizer stage: DDFSE over both burst halves with max-log hypothesis metrics.
module pyr_equalizer
  import pyr_pkg::*;
  import pyr_eq_pkg::*;
(
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  logic                                                          regs_dp_clear,
    input  logic         [        1:0][LayoutFields-1:0][            7:0] regs_eq_layout,
    input  logic         [        1:0][      NumTsc-1:0][MidambleLen-1:0] regs_eq_midambles,
    output logic                                                          pre_eq_free,
    input  logic                                                          pre_eq_wr_en,
    input  logic         [ ZAddrW-1:0]                                    pre_eq_wr_addr,
    input  ch_iq_t                                                        pre_eq_wr_data,
    input  logic                                                          pre_eq_job_valid,
    output logic                                                          pre_eq_job_ready,
    input  job_desc_t                                                     pre_eq_job_desc,
    input  sync_result_t                                                  pre_eq_job_sync,
    input  burst_meas_t                                                   pre_eq_job_meas,
    input  pre_result_t                                                   pre_eq_job_pre,
    output logic                                                          eq_demap_job_valid,
    input  logic                                                          eq_demap_job_ready,
    output job_desc_t                                                     eq_demap_job_desc,
    output sync_result_t                                                  eq_demap_job_sync,
    output burst_meas_t                                                   eq_demap_job_meas,
    output logic         [Sigma2W-1:0]                                    eq_demap_job_sigma2,
    output logic                                                          eq_demap_sym_valid,
    input  logic                                                          eq_demap_sym_ready,
    output eq_symbol_t                                                    eq_demap_sym,
    output logic                                                          eq_demap_sym_last
);

  localparam int unsigned BufDepth = 2 * ZLen;
  localparam int unsigned BufAddrW = $clog2(BufDepth);
  localparam logic [BufAddrW-1:0] BankOffset = BufAddrW'(ZLen);
  localparam logic [BufAddrW-1:0] PadOffset = BufAddrW'(ZPad);
  localparam int unsigned LenW = SymW + 1;
  localparam logic [LenW-1:0] MidLenW = LenW'(MidambleLen);
  localparam logic [SymW-1:0] BurstMax = SymW'(BurstSymbols);
  localparam int unsigned FieldTrain = 2;
  localparam int unsigned FieldBurstLen = 5;

  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_SETUP = 3'd1,
    ST_RUN   = 3'd2,
    ST_HOLD  = 3'd3,
    ST_DRAIN = 3'd4,
    ST_PASS  = 3'd5
  } job_state_e;

  // BANKS
  logic [1:0] full_q;
  logic       wr_bank_q;
  logic       rd_bank_q;
  logic       job_in_fire;
  logic       release_bank;

  assign pre_eq_free      = rst_n && !regs_dp_clear && !full_q[wr_bank_q];
  assign pre_eq_job_ready = pre_eq_free;
  assign job_in_fire      = pre_eq_job_valid && pre_eq_job_ready;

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
      if (release_bank) begin
        full_q[rd_bank_q] <= 1'b0;
        rd_bank_q         <= !rd_bank_q;
      end
    end
  end

  // JOB STORE
  job_desc_t    [1:0] store_desc_q;
  sync_result_t [1:0] store_sync_q;
  burst_meas_t  [1:0] store_meas_q;
  pre_result_t  [1:0] store_pre_q;

  always_ff @(posedge clk) begin
    if (job_in_fire) begin
      store_desc_q[wr_bank_q] <= pre_eq_job_desc;
      store_sync_q[wr_bank_q] <= pre_eq_job_sync;
      store_meas_q[wr_bank_q] <= pre_eq_job_meas;
      store_pre_q[wr_bank_q]  <= pre_eq_job_pre;
    end
  end

  // BURST BUFFER
  // Writes are registered with their bank, so a job transfer in the cycle after the last write
  // still finds every sample in the right bank.
  logic                  buf_wr_en_q;
  logic   [BufAddrW-1:0] buf_wr_addr_q;
  ch_iq_t                buf_wr_data_q;
  logic                  buf_rd_en;
  logic   [BufAddrW-1:0] buf_rd_addr;
  ch_iq_t                buf_rd_data;
  logic                  iss_valid;
  issue_t                iss;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_en_q <= 1'b0;
    end else if (regs_dp_clear) begin
      buf_wr_en_q <= 1'b0;
    end else begin
      buf_wr_en_q <= pre_eq_wr_en && pre_eq_free;
    end
  end

  always_ff @(posedge clk) begin
    if (pre_eq_wr_en) begin
      buf_wr_addr_q <= (wr_bank_q ? BankOffset : '0) + BufAddrW'(pre_eq_wr_addr);
      buf_wr_data_q <= pre_eq_wr_data;
    end
  end

  assign buf_rd_en   = iss_valid;
  assign buf_rd_addr = (rd_bank_q ? BankOffset : '0) + PadOffset + BufAddrW'(iss.ctl.sym);

  pyr_ram_1r1w #(
      .DEPTH(BufDepth),
      .WIDTH($bits(ch_iq_t))
  ) u_burst_buf (
      .clk    (clk),
      .wr_en  (buf_wr_en_q),
      .wr_addr(buf_wr_addr_q),
      .wr_data(buf_wr_data_q),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data)
  );

  // JOB PARAMETERS
  job_state_e                   state_q;
  logic                         job_start;
  logic                         job_no_burst;
  logic                         job_bank;
  logic       [       TscW-1:0] job_tsc;
  logic       [       SymW-1:0] job_train_start;
  logic       [       SymW-1:0] job_burst_len;
  logic       [       LenW-1:0] job_right_span;
  logic                         gmsk_q;
  logic       [MidambleLen-1:0] train_bits_q;
  logic       [       SymW-1:0] train_start_q;
  logic       [       SymW-1:0] right_len_q;
  logic       [       SymW-1:0] left_len_q;

  assign job_start = (state_q == ST_IDLE) && full_q[rd_bank_q];
  assign job_no_burst = store_sync_q[rd_bank_q].no_burst;
  assign job_bank = store_desc_q[rd_bank_q].table_bank;
  assign job_tsc = store_sync_q[rd_bank_q].tsc;
  assign job_train_start = regs_eq_layout[job_bank][FieldTrain];
  assign job_burst_len   = (regs_eq_layout[job_bank][FieldBurstLen] > BurstMax) ? BurstMax :
      regs_eq_layout[job_bank][FieldBurstLen];
  assign job_right_span = LenW'(job_burst_len) - LenW'(job_train_start) - MidLenW;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gmsk_q        <= 1'b0;
      train_bits_q  <= '0;
      train_start_q <= '0;
      right_len_q   <= '0;
      left_len_q    <= '0;
    end else if (job_start) begin
      gmsk_q        <= (store_sync_q[rd_bank_q].modulation == MOD_GMSK);
      train_bits_q  <= regs_eq_midambles[job_bank][job_tsc];
      train_start_q <= job_train_start;
      right_len_q   <= job_right_span[LenW-1] ? '0 : job_right_span[SymW-1:0];
      left_len_q    <= job_train_start;
    end
  end

  // JOB SEQUENCE
  logic job_out_valid_q;
  logic job_out_fire;
  logic table_start;
  logic table_done;
  logic trellis_start;
  logic trellis_done;
  logic drain_start;
  logic drain_done;

  assign job_out_fire  = eq_demap_job_valid && eq_demap_job_ready;
  assign table_start   = job_start && !job_no_burst;
  assign trellis_start = (state_q == ST_SETUP) && table_done;
  assign drain_start   = (state_q == ST_HOLD) && (!job_out_valid_q || job_out_fire);
  assign release_bank  = drain_start || ((state_q == ST_PASS) && job_out_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else if (regs_dp_clear) begin
      state_q <= ST_IDLE;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (job_start) begin
            state_q <= job_no_burst ? ST_PASS : ST_SETUP;
          end
        end
        ST_SETUP: begin
          if (table_done) begin
            state_q <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (trellis_done) begin
            state_q <= ST_HOLD;
          end
        end
        ST_HOLD: begin
          if (drain_start) begin
            state_q <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (drain_done) begin
            state_q <= ST_IDLE;
          end
        end
        ST_PASS: begin
          if (job_out_fire) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_out_valid_q <= 1'b0;
    end else if (regs_dp_clear) begin
      job_out_valid_q <= 1'b0;
    end else if (job_start) begin
      job_out_valid_q <= 1'b1;
    end else if (job_out_fire) begin
      job_out_valid_q <= 1'b0;
    end
  end

  assign eq_demap_job_valid  = job_out_valid_q;
  assign eq_demap_job_desc   = store_desc_q[rd_bank_q];
  assign eq_demap_job_sync   = store_sync_q[rd_bank_q];
  assign eq_demap_job_meas   = store_meas_q[rd_bank_q];
  assign eq_demap_job_sigma2 = store_pre_q[rd_bank_q].sigma2;

  // DATAPATH
  prod_table_t                          table_prod;
  logic                                 bm_valid;
  step_ctl_t                            bm_ctl;
  logic         [ MetricW-1:0]          bm_pm;
  logic         [NumUnits-1:0][BmW-1:0] bm_value;
  logic                                 res_valid;
  step_result_t                         res;

  pyr_eq_table u_table (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (regs_dp_clear),
      .start     (table_start),
      .taps_right(store_pre_q[rd_bank_q].b_right),
      .taps_left (store_pre_q[rd_bank_q].b_left),
      .done      (table_done),
      .table_prod(table_prod)
  );

  pyr_eq_trellis u_trellis (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (regs_dp_clear),
      .start      (trellis_start),
      .gmsk       (gmsk_q),
      .train_bits (train_bits_q),
      .train_start(train_start_q),
      .right_len  (right_len_q),
      .left_len   (left_len_q),
      .res_valid  (res_valid),
      .res        (res),
      .iss_valid  (iss_valid),
      .iss        (iss),
      .done       (trellis_done)
  );

  pyr_eq_bmu u_bmu (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (regs_dp_clear),
      .gmsk      (gmsk_q),
      .table_prod(table_prod),
      .iss_valid (iss_valid),
      .iss       (iss),
      .sample    (buf_rd_data),
      .bm_valid  (bm_valid),
      .bm_ctl    (bm_ctl),
      .bm_pm     (bm_pm),
      .bm_value  (bm_value)
  );

  pyr_eq_acs u_acs (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (regs_dp_clear),
      .gmsk     (gmsk_q),
      .bm_valid (bm_valid),
      .bm_ctl   (bm_ctl),
      .bm_pm    (bm_pm),
      .bm_value (bm_value),
      .res_valid(res_valid),
      .res      (res)
  );

  pyr_eq_store u_store (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (regs_dp_clear),
      .res_valid         (res_valid),
      .res               (res),
      .drain_start       (drain_start),
      .train_start       (train_start_q),
      .right_len         (right_len_q),
      .left_len          (left_len_q),
      .eq_demap_sym_valid(eq_demap_sym_valid),
      .eq_demap_sym_ready(eq_demap_sym_ready),
      .eq_demap_sym      (eq_demap_sym),
      .eq_demap_sym_last (eq_demap_sym_last),
      .drain_done        (drain_done)
  );

endmodule
