// Checker for pyr_prefilter: port handshakes, bank bookkeeping, the output writes and the cycle budget.
module pyr_prefilter_chk
  import pyr_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      regs_dp_clear,
    input logic                      sel_pre_free,
    input logic                      sel_pre_wr_en,
    input logic         [ZAddrW-1:0] sel_pre_wr_addr,
    input logic                      sel_pre_job_valid,
    input logic                      sel_pre_job_ready,
    input job_desc_t                 sel_pre_job_desc,
    input sync_result_t              sel_pre_job_sync,
    input burst_meas_t               sel_pre_job_meas,
    input comb_result_t              sel_pre_job_comb,
    input logic                      pre_eq_free,
    input logic                      pre_eq_wr_en,
    input logic         [ZAddrW-1:0] pre_eq_wr_addr,
    input logic                      pre_eq_job_valid,
    input logic                      pre_eq_job_ready,
    input job_desc_t                 pre_eq_job_desc,
    input sync_result_t              pre_eq_job_sync,
    input burst_meas_t               pre_eq_job_meas,
    input pre_result_t               pre_eq_job_pre,
    input logic         [       1:0] full_q,
    input logic                      wr_bank_q,
    input logic                      rd_bank_q,
    input logic                      job_in_fire,
    input logic                      job_out_fire,
    input logic                      job_start,
    input logic                      job_no_burst,
    input logic         [  SymW-1:0] job_burst_len,
    input logic                      no_burst_q,
    input logic         [  SymW-1:0] split_q,
    input logic         [  SymW-1:0] right_count_q,
    input logic         [       2:0] state_q
);

  // Solve, both halves and the hand-over, less the time spent waiting for the equalizer.
  localparam int unsigned CycleBudget = 4000;
  localparam logic [2:0] StateFree = 3'd3;
  localparam logic [2:0] StateSend = 3'd7;
  localparam int unsigned CountW = 13;

  logic              job_open_q;
  logic              job_burst_q;
  logic [CountW-1:0] work_cycles_q;
  logic [    SymW:0] writes_q;
  logic [    SymW:0] expected_writes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open_q        <= 1'b0;
      job_burst_q       <= 1'b0;
      work_cycles_q     <= '0;
      writes_q          <= '0;
      expected_writes_q <= '0;
    end else if (regs_dp_clear) begin
      job_open_q        <= 1'b0;
      job_burst_q       <= 1'b0;
      work_cycles_q     <= '0;
      writes_q          <= '0;
      expected_writes_q <= '0;
    end else begin
      if (job_start) begin
        job_open_q        <= 1'b1;
        job_burst_q       <= !job_no_burst;
        work_cycles_q     <= '0;
        writes_q          <= '0;
        expected_writes_q <= job_no_burst ? '0 : (SymW + 1)'(job_burst_len);
      end else begin
        if (job_out_fire) begin
          job_open_q <= 1'b0;
        end
        if (job_open_q && (state_q != StateFree) && (state_q != StateSend) && (work_cycles_q != '1)) begin
          work_cycles_q <= work_cycles_q + 1'b1;
        end
        if (pre_eq_wr_en) begin
          writes_q <= writes_q + 1'b1;
        end
      end
    end
  end

  // RESET AND CLEAR
  // Sampling the reset as data is intended here.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !sel_pre_free && !sel_pre_job_ready && !pre_eq_job_valid && !pre_eq_wr_en)
  else $error("pyr_prefilter: a valid or ready is high in reset");
  /* verilator lint_on SYNCASYNCNET */

  a_clear_closed :
  assert property (@(posedge clk) disable iff (!rst_n) regs_dp_clear |-> !sel_pre_free && !sel_pre_job_ready)
  else $error("pyr_prefilter: input open during the soft reset");

  // INPUT RULES
  a_write_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) sel_pre_wr_en |-> sel_pre_free)
  else $error("pyr_prefilter: burst buffer written while no bank is free");

  a_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) sel_pre_wr_en |-> 32'(sel_pre_wr_addr) < ZLen)
  else $error("pyr_prefilter: burst buffer address %0d outside the buffer", sel_pre_wr_addr);

  a_job_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   sel_pre_job_valid && !sel_pre_job_ready |=> sel_pre_job_valid && $stable(
      {sel_pre_job_desc, sel_pre_job_sync, sel_pre_job_meas, sel_pre_job_comb}
  ))
  else $error("pyr_prefilter: input job changed while waiting");

  // The equalizer's bank stays free until our transfer fills it.
  a_eq_free_kept :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) $fell(
      pre_eq_free
  ) |-> $past(
      job_out_fire
  ))
  else $error("pyr_prefilter: equalizer bank taken away without a transfer");

  // BANKS
  a_fill_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) job_in_fire |-> !full_q[wr_bank_q])
  else $error("pyr_prefilter: job transferred into a full bank");

  a_release_full_bank :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) job_out_fire |-> full_q[rd_bank_q])
  else $error("pyr_prefilter: released a bank that was not full");

  a_free_matches_bank :
  // The reset and the clear are sampled here as well: at the edge that ends them the
  // disable is already off while the sampled free still shows them.
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   sel_pre_free == (rst_n && !regs_dp_clear && !full_q[wr_bank_q]))
  else $error("pyr_prefilter: free does not match the bank state");

  // OUTPUT RULES
  a_eq_write_free :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) pre_eq_wr_en |-> pre_eq_free)
  else $error("pyr_prefilter: equalizer buffer written while not free");

  a_eq_write_range :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   pre_eq_wr_en |-> (32'(pre_eq_wr_addr) >= ZPad) && (32'(pre_eq_wr_addr) < ZPad + BurstSymbols))
  else $error("pyr_prefilter: equalizer buffer address %0d outside the burst", pre_eq_wr_addr);

  a_eq_write_before_job :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) pre_eq_job_valid |-> !pre_eq_wr_en)
  else $error("pyr_prefilter: buffer written while the job is on offer");

  a_job_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   pre_eq_job_valid && !pre_eq_job_ready |=> pre_eq_job_valid && $stable(
      {pre_eq_job_desc, pre_eq_job_sync, pre_eq_job_meas, pre_eq_job_pre}
  ))
  else $error("pyr_prefilter: output job changed while waiting");

  a_job_out_open :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) pre_eq_job_valid |-> job_open_q)
  else $error("pyr_prefilter: job on offer that was never started");

  a_no_burst_empty :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   pre_eq_job_valid && no_burst_q |-> (pre_eq_job_pre == '0) && (writes_q == '0))
  else $error("pyr_prefilter: no-burst job carries a result or samples");

  // Every burst symbol is written once: split_q by the left filter and right_count_q by the right.
  a_all_symbols :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   pre_eq_job_valid && job_burst_q |-> (writes_q == expected_writes_q) &&
                   (expected_writes_q == (SymW + 1)'(split_q) + (SymW + 1)'(right_count_q)))
  else $error("pyr_prefilter: %0d samples written, %0d expected", writes_q, expected_writes_q);

  a_budget :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) 32'(work_cycles_q) < CycleBudget)
  else $error("pyr_prefilter: burst took more than %0d cycles", CycleBudget);

endmodule

bind pyr_prefilter pyr_prefilter_chk u_pyr_prefilter_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs_dp_clear    (regs_dp_clear),
    .sel_pre_free     (sel_pre_free),
    .sel_pre_wr_en    (sel_pre_wr_en),
    .sel_pre_wr_addr  (sel_pre_wr_addr),
    .sel_pre_job_valid(sel_pre_job_valid),
    .sel_pre_job_ready(sel_pre_job_ready),
    .sel_pre_job_desc (sel_pre_job_desc),
    .sel_pre_job_sync (sel_pre_job_sync),
    .sel_pre_job_meas (sel_pre_job_meas),
    .sel_pre_job_comb (sel_pre_job_comb),
    .pre_eq_free      (pre_eq_free),
    .pre_eq_wr_en     (pre_eq_wr_en),
    .pre_eq_wr_addr   (pre_eq_wr_addr),
    .pre_eq_job_valid (pre_eq_job_valid),
    .pre_eq_job_ready (pre_eq_job_ready),
    .pre_eq_job_desc  (pre_eq_job_desc),
    .pre_eq_job_sync  (pre_eq_job_sync),
    .pre_eq_job_meas  (pre_eq_job_meas),
    .pre_eq_job_pre   (pre_eq_job_pre),
    .full_q           (full_q),
    .wr_bank_q        (wr_bank_q),
    .rd_bank_q        (rd_bank_q),
    .job_in_fire      (job_in_fire),
    .job_out_fire     (job_out_fire),
    .job_start        (job_start),
    .job_no_burst     (job_no_burst),
    .job_burst_len    (job_burst_len),
    .no_burst_q       (no_burst_q),
    .split_q          (split_q),
    .right_count_q    (right_count_q),
    .state_q          (state_q)
);
