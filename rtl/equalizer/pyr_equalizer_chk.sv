// Checker for pyr_equalizer: port handshakes, bank bookkeeping and job order.
module pyr_equalizer_chk
  import pyr_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       regs_dp_clear,
    input logic                       pre_eq_free,
    input logic                       pre_eq_wr_en,
    input logic         [ ZAddrW-1:0] pre_eq_wr_addr,
    input logic                       pre_eq_job_valid,
    input logic                       pre_eq_job_ready,
    input job_desc_t                  pre_eq_job_desc,
    input sync_result_t               pre_eq_job_sync,
    input burst_meas_t                pre_eq_job_meas,
    input pre_result_t                pre_eq_job_pre,
    input logic                       eq_demap_job_valid,
    input logic                       eq_demap_job_ready,
    input job_desc_t                  eq_demap_job_desc,
    input sync_result_t               eq_demap_job_sync,
    input burst_meas_t                eq_demap_job_meas,
    input logic         [Sigma2W-1:0] eq_demap_job_sigma2,
    input logic                       eq_demap_sym_valid,
    input logic                       eq_demap_sym_ready,
    input logic                       eq_demap_sym_last,
    input logic         [        1:0] full_q,
    input logic                       wr_bank_q,
    input logic                       rd_bank_q,
    input logic                       job_in_fire,
    input logic                       release_bank,
    input logic                       job_start,
    input logic                       job_no_burst,
    input logic         [   SymW-1:0] job_train_start,
    input logic         [   SymW-1:0] job_burst_len,
    input logic                       table_start,
    input logic                       trellis_done,
    input logic         [   SymW-1:0] right_len_q,
    input logic         [   SymW-1:0] left_len_q
);

  // Table set-up, training slices and trellis steps take at most RunBase cycles plus RunPerStep
  // per step. A half with no partner runs at 27 cycles per 8PSK step, and a pair of halves at 32
  // cycles per pair.
  localparam int unsigned RunBase = 128;
  localparam int unsigned RunPerStep = 28;
  localparam int unsigned CountW = 13;

  logic              job_open_q;
  logic [  SymW-1:0] sym_count_q;
  logic              run_q;
  logic [CountW-1:0] run_cycles_q;
  logic              job_out_fire;
  logic              sym_fire;
  logic [  SymW+1:0] sym_expected;
  logic [CountW-1:0] run_bound;

  assign job_out_fire = eq_demap_job_valid && eq_demap_job_ready;
  assign sym_fire = eq_demap_sym_valid && eq_demap_sym_ready;
  assign sym_expected = (SymW + 2)'(MidambleLen) + (SymW + 2)'(right_len_q) +
      (SymW + 2)'(left_len_q);
  assign run_bound = CountW'(RunBase) + CountW'(RunPerStep) * (CountW'(right_len_q) + CountW'(left_len_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open_q   <= 1'b0;
      sym_count_q  <= '0;
      run_q        <= 1'b0;
      run_cycles_q <= '0;
    end else if (regs_dp_clear) begin
      job_open_q   <= 1'b0;
      sym_count_q  <= '0;
      run_q        <= 1'b0;
      run_cycles_q <= '0;
    end else begin
      if (job_out_fire && !eq_demap_job_sync.no_burst) begin
        job_open_q  <= 1'b1;
        sym_count_q <= '0;
      end else if (sym_fire) begin
        job_open_q  <= !eq_demap_sym_last;
        sym_count_q <= sym_count_q + 1'b1;
      end
      if (table_start) begin
        run_q        <= 1'b1;
        run_cycles_q <= '0;
      end else if (trellis_done) begin
        run_q <= 1'b0;
      end else if (run_q && (run_cycles_q != '1)) begin
        run_cycles_q <= run_cycles_q + 1'b1;
      end
    end
  end

  // RESET AND CLEAR
  // Sampling the reset as data is intended here.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
                   !pre_eq_free && !pre_eq_job_ready && !eq_demap_job_valid && !eq_demap_sym_valid)
  else $error("pyr_equalizer: a valid or ready is high in reset");
  /* verilator lint_on SYNCASYNCNET */

  a_clear_closed :
  assert property (@(posedge clk) disable iff (!rst_n) regs_dp_clear |-> !pre_eq_free && !pre_eq_job_ready)
  else $error("pyr_equalizer: input open during the soft reset");

  // INPUT RULES
  a_write_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) pre_eq_wr_en |-> pre_eq_free)
  else $error("pyr_equalizer: buffer written while no bank is free");

  a_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   pre_eq_wr_en |-> 32'(pre_eq_wr_addr) < ZLen)
  else $error("pyr_equalizer: buffer address %0d outside the burst buffer", pre_eq_wr_addr);

  a_job_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   pre_eq_job_valid && !pre_eq_job_ready |=> pre_eq_job_valid &&
                   $stable(
      {pre_eq_job_desc, pre_eq_job_sync, pre_eq_job_meas, pre_eq_job_pre}
  ))
  else $error("pyr_equalizer: input job changed while waiting");

  a_layout_valid :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   job_start && !job_no_burst |->
                   (32'(job_train_start) + MidambleLen <= 32'(job_burst_len)))
  else $error("pyr_equalizer: layout puts the training sequence past the burst end");

  // BANKS
  a_fill_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) job_in_fire |-> !full_q[wr_bank_q])
  else $error("pyr_equalizer: job transferred into a full bank");

  a_release_full_bank :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) release_bank |-> full_q[rd_bank_q])
  else $error("pyr_equalizer: released a bank that was not full");

  a_free_matches_bank :
  // The reset and the clear are sampled here as well: at the edge that ends them the
  // disable is already off while the sampled free still shows them.
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   pre_eq_free == (rst_n && !regs_dp_clear && !full_q[wr_bank_q]))
  else $error("pyr_equalizer: free does not match the bank state");

  // OUTPUT HANDSHAKES AND ORDER
  a_job_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   eq_demap_job_valid && !eq_demap_job_ready |=> eq_demap_job_valid &&
                   $stable(
      {eq_demap_job_desc, eq_demap_job_sync, eq_demap_job_meas, eq_demap_job_sigma2}
  ))
  else $error("pyr_equalizer: output job changed while stalled");

  a_job_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) eq_demap_job_valid |-> !job_open_q)
  else $error("pyr_equalizer: next job offered before the last symbol of the previous one");

  a_sym_inside_job :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) eq_demap_sym_valid |-> job_open_q)
  else $error("pyr_equalizer: symbol outside a burst job");

  a_sym_count :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   sym_fire && eq_demap_sym_last |-> ((SymW + 2)'(sym_count_q) + 1'b1) == sym_expected)
  else
    $error("pyr_equalizer: %0d symbols in the job, expected %0d", sym_count_q + 1'b1, sym_expected);

  a_sym_not_late :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   sym_fire && !eq_demap_sym_last |-> ((SymW + 2)'(sym_count_q) + 1'b1) < sym_expected)
  else $error("pyr_equalizer: symbol after the expected count without last");

  // PROGRESS
  a_run_bound :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) run_q |-> run_cycles_q < run_bound)
  else $error("pyr_equalizer: table set-up and trellis took more than %0d cycles", run_bound);

endmodule

bind pyr_equalizer pyr_equalizer_chk u_pyr_equalizer_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .regs_dp_clear      (regs_dp_clear),
    .pre_eq_free        (pre_eq_free),
    .pre_eq_wr_en       (pre_eq_wr_en),
    .pre_eq_wr_addr     (pre_eq_wr_addr),
    .pre_eq_job_valid   (pre_eq_job_valid),
    .pre_eq_job_ready   (pre_eq_job_ready),
    .pre_eq_job_desc    (pre_eq_job_desc),
    .pre_eq_job_sync    (pre_eq_job_sync),
    .pre_eq_job_meas    (pre_eq_job_meas),
    .pre_eq_job_pre     (pre_eq_job_pre),
    .eq_demap_job_valid (eq_demap_job_valid),
    .eq_demap_job_ready (eq_demap_job_ready),
    .eq_demap_job_desc  (eq_demap_job_desc),
    .eq_demap_job_sync  (eq_demap_job_sync),
    .eq_demap_job_meas  (eq_demap_job_meas),
    .eq_demap_job_sigma2(eq_demap_job_sigma2),
    .eq_demap_sym_valid (eq_demap_sym_valid),
    .eq_demap_sym_ready (eq_demap_sym_ready),
    .eq_demap_sym_last  (eq_demap_sym_last),
    .full_q             (full_q),
    .wr_bank_q          (wr_bank_q),
    .rd_bank_q          (rd_bank_q),
    .job_in_fire        (job_in_fire),
    .release_bank       (release_bank),
    .job_start          (job_start),
    .job_no_burst       (job_no_burst),
    .job_train_start    (job_train_start),
    .job_burst_len      (job_burst_len),
    .table_start        (table_start),
    .trellis_done       (trellis_done),
    .right_len_q        (right_len_q),
    .left_len_q         (left_len_q)
);
