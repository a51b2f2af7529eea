// MON4 space-time combiner stage: inverse QR-RLS over the antennas and T/2 phases of a burst.
module pyr_combiner
  import pyr_pkg::*;
  import pyr_comb_pkg::*;
  import pyr_comb_stage_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic                                                           regs_dp_clear,
    input  global_config_t                                                 regs_comb_cfg,
    input  logic           [       1:0][LayoutFields-1:0][            7:0] regs_comb_layout,
    input  logic           [       1:0][      NumTsc-1:0][MidambleLen-1:0] regs_comb_midambles,
    // STAGE BUFFER, WRITTEN BY THE LOADER
    output logic                                                           buf_load_free,
    input  logic                                                           load_buf_wr_en,
    input  logic           [  ZAddrW:0]                                    load_buf_wr_addr,
    input  ch_iq_t         [NumAnt-1:0]                                    load_buf_wr_data,
    input  logic                                                           load_buf_job_valid,
    output logic                                                           buf_load_job_ready,
    input  job_desc_t                                                      load_buf_job_desc,
    input  sync_result_t                                                   load_buf_job_sync,
    input  chan_result_t                                                   load_buf_job_chan,
    // PREFILTER
    input  logic                                                           comb_pre_free,
    output logic                                                           comb_pre_wr_en,
    output logic           [ZAddrW-1:0]                                    comb_pre_wr_addr,
    output ch_iq_t                                                         comb_pre_wr_data,
    output logic                                                           comb_pre_job_valid,
    input  logic                                                           comb_pre_job_ready,
    output job_desc_t                                                      comb_pre_job_desc,
    output sync_result_t                                                   comb_pre_job_sync,
    output burst_meas_t                                                    comb_pre_job_meas,
    output comb_result_t                                                   comb_pre_job_comb
);

  // SIZES
  localparam int unsigned BankAddrW = ZAddrW + 1;  // {bank, entry}
  localparam int unsigned WordW = NumAnt * ChW * 2;
  localparam int unsigned LayoutTrain = 2;
  localparam int unsigned LayoutLength = 5;

  typedef ch_iq_t [NumAnt-1:0] ant_word_t;

  typedef struct packed {
    job_desc_t    desc;
    sync_result_t sync;
    chan_result_t chan;
  } bank_job_t;

  // BANK BOOKKEEPING
  // Jobs move through the banks in order: the recursion works on the front bank while the
  // recombination finishes the job before it in the back bank.
  logic            fill_bank;
  logic            front_bank;
  logic            back_bank;
  logic      [1:0] bank_full;
  logic      [1:0] bank_release;
  logic            job_in_fire;
  logic            rel_fire;
  logic            work_done;
  bank_job_t       bank_job     [2];
  bank_job_t       front_job;
  bank_job_t       back_job;

  assign buf_load_free      = rst_n && !regs_dp_clear && !bank_full[fill_bank];
  assign buf_load_job_ready = buf_load_free;
  assign job_in_fire        = load_buf_job_valid && buf_load_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_bank  <= 1'b0;
      front_bank <= 1'b0;
      back_bank  <= 1'b0;
      bank_full  <= '0;
    end else if (regs_dp_clear) begin
      fill_bank  <= 1'b0;
      front_bank <= 1'b0;
      back_bank  <= 1'b0;
      bank_full  <= '0;
    end else begin
      if (job_in_fire) fill_bank <= !fill_bank;
      if (rel_fire) front_bank <= !front_bank;
      if (work_done) back_bank <= !back_bank;
      for (int b = 0; b < 2; b++) begin
        if (job_in_fire && (fill_bank == 1'(b))) bank_full[b] <= 1'b1;
        else if (bank_release[b]) bank_full[b] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) bank_release[b] = work_done && (back_bank == 1'(b));
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank_job
    always_ff @(posedge clk) begin
      if (job_in_fire && (fill_bank == 1'(b))) begin
        bank_job[b].desc <= load_buf_job_desc;
        bank_job[b].sync <= load_buf_job_sync;
        bank_job[b].chan <= load_buf_job_chan;
      end
    end
  end

  assign front_job = bank_job[front_bank];
  assign back_job  = bank_job[back_bank];

  // SHARED ENGINE
  // One request a cycle reads the input buffer and enters the dot product engine. The
  // recursion side goes first, then the power of the next job, then the recombination.
  op_req_t                seq_req;
  op_req_t                power_req;
  op_req_t                recomb_req;
  logic                   seq_grant;
  logic                   power_grant;
  logic                   recomb_grant;
  logic                   power_bank;
  op_req_t                issue;
  logic                   issue_bank;
  logic                   op_valid;
  op_kind_e               op_kind;
  logic      [ZAddrW-1:0] op_index;
  op_tag_t                op_tag;
  comb_vec_t              rd_x;
  weights_t               seq_a;
  comb_vec_t              seq_b;
  weights_t               recomb_a;
  comb_vec_t              recomb_b;
  weights_t               dot_a;
  comb_vec_t              dot_b;
  logic                   dot_out_valid;
  op_tag_t                dot_out_tag;
  dot_sum_t               dot_out_sum;

  assign seq_grant    = seq_req.valid;
  assign power_grant  = power_req.valid && !seq_req.valid;
  assign recomb_grant = recomb_req.valid && !seq_req.valid && !power_req.valid;

  always_comb begin
    if (seq_req.valid) begin
      issue      = seq_req;
      issue_bank = front_bank;
    end else if (power_req.valid) begin
      issue      = power_req;
      issue_bank = power_bank;
    end else begin
      issue      = recomb_req;
      issue_bank = back_bank;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
    end else if (regs_dp_clear) begin
      op_valid <= 1'b0;
    end else begin
      op_valid <= issue.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue.valid) begin
      op_kind  <= issue.kind;
      op_index <= issue.index;
    end
  end

  assign op_tag.kind  = op_kind;
  assign op_tag.index = op_index;

  // INPUT BUFFER
  // One RAM per T/2 phase, so a whole input vector is read in one cycle.
  ant_word_t [      1:0]            rd_word;
  logic      [      1:0][WordW-1:0] rd_bits;
  logic      [WordW-1:0]            wr_bits;

  assign wr_bits = WordW'(load_buf_wr_data);

  for (genvar p = 0; p < 2; p++) begin : g_phase
    pyr_ram_1r1w #(
        .DEPTH(1 << BankAddrW),
        .WIDTH(WordW)
    ) u_buffer (
        .clk    (clk),
        .wr_en  (load_buf_wr_en && buf_load_free && (load_buf_wr_addr[ZAddrW] == 1'(p))),
        .wr_addr({fill_bank, load_buf_wr_addr[ZAddrW-1:0]}),
        .wr_data(wr_bits),
        .rd_en  (issue.valid && issue.read),
        .rd_addr({issue_bank, issue.entry}),
        .rd_data(rd_bits[p])
    );

    assign rd_word[p] = ant_word_t'(rd_bits[p]);
  end

  always_comb begin
    rd_x = '0;
    for (int a = 0; a < NumAnt; a++) begin
      rd_x[2*a]   = rd_word[0][a];
      rd_x[2*a+1] = rd_word[1][a];
    end
  end

  // OPERANDS
  always_comb begin
    if (op_kind == OP_POWER) begin
      for (int s = 0; s < CombSize; s++) begin
        dot_a[s] = widen(rd_x[s]);
        dot_b[s] = rd_x[s];
      end
    end else if (is_final_op(op_kind)) begin
      dot_a = recomb_a;
      dot_b = recomb_b;
    end else begin
      dot_a = seq_a;
      dot_b = seq_b;
    end
  end

  pyr_comb_dot u_dot (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (regs_dp_clear),
      .in_valid (op_valid && (op_kind != OP_FETCH)),
      .in_a     (dot_a),
      .in_b     (dot_b),
      .in_tag   (op_tag),
      .out_valid(dot_out_valid),
      .out_tag  (dot_out_tag),
      .out_sum  (dot_out_sum)
  );

  // REFERENCE CHANNEL
  // The reference of the next job is started as soon as its bank is full, in job order.
  logic  [1:0] ref_started;
  logic        ref_bank;
  logic        ref_want;
  logic        ref_in_valid;
  logic        ref_in_ready;
  logic        ref_skip;
  logic        ref_out_valid;
  logic        ref_out_ready;
  taps_t       ref_h_ref;
  logic  [2:0] ref_stream;

  assign ref_bank     = ref_started[front_bank] ? !front_bank : front_bank;
  assign ref_want     = bank_full[ref_bank] && !ref_started[ref_bank] && !bank_release[ref_bank];
  assign ref_skip     = ref_want && bank_job[ref_bank].sync.no_burst;
  assign ref_in_valid = ref_want && !bank_job[ref_bank].sync.no_burst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_started <= '0;
    end else if (regs_dp_clear) begin
      ref_started <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (bank_release[b]) begin
          ref_started[b] <= 1'b0;
        end else if ((ref_bank == 1'(b)) && (ref_skip || (ref_in_valid && ref_in_ready))) begin
          ref_started[b] <= 1'b1;
        end
      end
    end
  end

  pyr_comb_ref u_ref (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (regs_dp_clear),
      .in_valid   (ref_in_valid),
      .in_ready   (ref_in_ready),
      .in_chan    (bank_job[ref_bank].chan),
      .in_num_taps(bank_job[ref_bank].desc.num_taps),
      .out_valid  (ref_out_valid),
      .out_ready  (ref_out_ready),
      .out_h_ref  (ref_h_ref),
      .out_stream (ref_stream)
  );

  // INPUT POWER OF THE NEXT JOB
  logic [        1:0] bank_no_burst;
  logic [        1:0] power_ok;
  logic [Sigma2W-1:0] power_value   [2];

  always_comb begin
    for (int b = 0; b < 2; b++) bank_no_burst[b] = bank_job[b].sync.no_burst;
  end

  pyr_comb_power #(
      .NumAnt(NumAnt)
  ) u_power (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (regs_dp_clear),
      .bank_full        (bank_full),
      .bank_no_burst    (bank_no_burst),
      .bank_release     (bank_release),
      .front_bank       (front_bank),
      .power_bank       (power_bank),
      .power_taps       (bank_job[power_bank].desc.num_taps),
      .power_train_start(regs_comb_layout[bank_job[power_bank].desc.table_bank][LayoutTrain]),
      .power_ok         (power_ok),
      .power_value      (power_value),
      .req              (power_req),
      .grant            (power_grant),
      .result_valid     (dot_out_valid),
      .result_tag       (dot_out_tag),
      .result_sum       (dot_out_sum)
  );

  // RECURSION
  logic                    rls_init_valid;
  logic                    rls_init_ready;
  logic      [LambdaW-1:0] rls_init_lambda;
  logic      [Sigma2W-1:0] rls_init_power;
  logic                    rls_upd_valid;
  logic                    rls_upd_ready;
  comb_vec_t               rls_upd_x;
  ch_iq_t                  rls_upd_d;
  logic                    rls_upd_done;
  weights_t                rls_weights;
  ch_iq_t                  rls_error;
  logic                    rls_gamma_ok;
  logic                    rls_diag_ok;

  pyr_comb_rls u_rls (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (regs_dp_clear),
      .init_valid  (rls_init_valid),
      .init_ready  (rls_init_ready),
      .init_lambda (rls_init_lambda),
      .init_power  (rls_init_power),
      .upd_valid   (rls_upd_valid),
      .upd_ready   (rls_upd_ready),
      .upd_x       (rls_upd_x),
      .upd_d       (rls_upd_d),
      .upd_done    (rls_upd_done),
      .rls_weights (rls_weights),
      .rls_error   (rls_error),
      .rls_gamma_ok(rls_gamma_ok),
      .rls_diag_ok (rls_diag_ok)
  );

  // The a priori error and the health flags are watched by the checker only.
  logic unused_rls;
  assign unused_rls = ^{rls_error, rls_gamma_ok, rls_diag_ok};

  // PREFILTER SOLVER
  logic                      sol_in_valid;
  logic                      sol_in_ready;
  taps_t                     sol_in_taps;
  logic        [  TapsW-1:0] sol_in_num_taps;
  logic        [Sigma2W-1:0] sol_in_sigma2;
  logic                      sol_out_valid;
  logic                      sol_out_ready;
  ch_iq_t      [ FfTaps-1:0] sol_ff_right;
  logic signed [ ShiftW-1:0] sol_shift_right;
  ch_iq_t      [ FfTaps-1:0] sol_ff_left;
  logic signed [ ShiftW-1:0] sol_shift_left;
  taps_t                     sol_b_right;
  taps_t                     sol_b_left;
  logic        [Sigma2W-1:0] sol_sigma2_right;
  logic        [Sigma2W-1:0] sol_sigma2_left;
  logic        [Sigma2W-1:0] sol_sigma2;

  pyr_dfe_solver u_solver (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (regs_dp_clear),
      .in_valid        (sol_in_valid),
      .in_ready        (sol_in_ready),
      .in_taps         (sol_in_taps),
      .in_num_taps     (sol_in_num_taps),
      .in_sigma2       (sol_in_sigma2),
      .out_valid       (sol_out_valid),
      .out_ready       (sol_out_ready),
      .out_ff_right    (sol_ff_right),
      .out_shift_right (sol_shift_right),
      .out_ff_left     (sol_ff_left),
      .out_shift_left  (sol_shift_left),
      .out_b_right     (sol_b_right),
      .out_b_left      (sol_b_left),
      .out_sigma2_right(sol_sigma2_right),
      .out_sigma2_left (sol_sigma2_left),
      .out_sigma2      (sol_sigma2)
  );

  logic unused_solver;
  assign unused_solver = ^{sol_sigma2_right, sol_sigma2_left, sol_sigma2};

  // RECURSION SIDE
  logic           rel_valid;
  logic           rel_ready;
  weights_t       rel_weights;
  logic     [2:0] rel_stream;
  logic           unused_cfg;

  assign unused_cfg = ^{regs_comb_cfg};
  assign rel_fire   = rel_valid && rel_ready;

  pyr_comb_seq #(
      .NumAnt(NumAnt)
  ) u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (regs_dp_clear),
      .cfg_lambda     (regs_comb_cfg.forget_lambda),
      .job_valid      (bank_full[front_bank] && !bank_release[front_bank]),
      .job_desc       (front_job.desc),
      .job_sync       (front_job.sync),
      .job_chan       (front_job.chan),
      .job_train_start(regs_comb_layout[front_job.desc.table_bank][LayoutTrain]),
      .job_burst_len  (regs_comb_layout[front_job.desc.table_bank][LayoutLength]),
      .job_midamble   (regs_comb_midambles[front_job.desc.table_bank][front_job.sync.tsc]),
      .job_power_ok   (power_ok[front_bank]),
      .job_power      (power_value[front_bank]),
      .ref_out_valid  (ref_out_valid),
      .ref_out_ready  (ref_out_ready),
      .ref_h_ref      (ref_h_ref),
      .ref_stream     (ref_stream),
      .rls_init_valid (rls_init_valid),
      .rls_init_ready (rls_init_ready),
      .rls_init_lambda(rls_init_lambda),
      .rls_init_power (rls_init_power),
      .rls_upd_valid  (rls_upd_valid),
      .rls_upd_ready  (rls_upd_ready),
      .rls_upd_x      (rls_upd_x),
      .rls_upd_d      (rls_upd_d),
      .rls_upd_done   (rls_upd_done),
      .rls_weights    (rls_weights),
      .sol_in_valid   (sol_in_valid),
      .sol_in_ready   (sol_in_ready),
      .sol_in_taps    (sol_in_taps),
      .sol_in_num_taps(sol_in_num_taps),
      .sol_in_sigma2  (sol_in_sigma2),
      .sol_out_valid  (sol_out_valid),
      .sol_out_ready  (sol_out_ready),
      .sol_ff_right   (sol_ff_right),
      .sol_shift_right(sol_shift_right),
      .sol_ff_left    (sol_ff_left),
      .sol_shift_left (sol_shift_left),
      .sol_b_right    (sol_b_right),
      .sol_b_left     (sol_b_left),
      .req            (seq_req),
      .grant          (seq_grant),
      .op_kind        (op_kind),
      .op_index       (op_index),
      .op_x           (rd_x),
      .op_a           (seq_a),
      .op_b           (seq_b),
      .result_valid   (dot_out_valid),
      .result_tag     (dot_out_tag),
      .result_sum     (dot_out_sum),
      .rel_valid      (rel_valid),
      .rel_ready      (rel_ready),
      .rel_weights    (rel_weights),
      .rel_stream     (rel_stream)
  );

  // RECOMBINATION SIDE
  pyr_comb_recomb #(
      .NumAnt(NumAnt)
  ) u_recomb (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (regs_dp_clear),
      .cfg_loop_quality  (regs_comb_cfg.loop_quality),
      .rel_valid         (rel_valid),
      .rel_ready         (rel_ready),
      .rel_weights       (rel_weights),
      .rel_stream        (rel_stream),
      .job_desc          (back_job.desc),
      .job_sync          (back_job.sync),
      .job_chan          (back_job.chan),
      .job_train_start   (regs_comb_layout[back_job.desc.table_bank][LayoutTrain]),
      .job_midamble      (regs_comb_midambles[back_job.desc.table_bank][back_job.sync.tsc]),
      .job_done          (work_done),
      .req               (recomb_req),
      .grant             (recomb_grant),
      .op_kind           (op_kind),
      .op_index          (op_index),
      .op_x              (rd_x),
      .op_a              (recomb_a),
      .op_b              (recomb_b),
      .result_valid      (dot_out_valid),
      .result_tag        (dot_out_tag),
      .result_sum        (dot_out_sum),
      .comb_pre_free     (comb_pre_free),
      .comb_pre_wr_en    (comb_pre_wr_en),
      .comb_pre_wr_addr  (comb_pre_wr_addr),
      .comb_pre_wr_data  (comb_pre_wr_data),
      .comb_pre_job_valid(comb_pre_job_valid),
      .comb_pre_job_ready(comb_pre_job_ready),
      .comb_pre_job_desc (comb_pre_job_desc),
      .comb_pre_job_sync (comb_pre_job_sync),
      .comb_pre_job_meas (comb_pre_job_meas),
      .comb_pre_job_comb (comb_pre_job_comb)
  );

endmodule
