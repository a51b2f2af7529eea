// Checker for the channelizer drain and filter sequencer.
module pyr_chan_seq_chk
  import pyr_chan_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   regs_dp_clear,
    input logic                   fifo_seq_valid,
    input logic                   seq_fifo_pop,
    input logic                   seq_hist_wr_en,
    input logic       [BankW-1:0] seq_hist_wr_bank,
    input logic                   seq_hist_rd_en,
    input logic       [BankW-1:0] seq_hist_rd_base,
    input logic                   drain_frame_end,
    input logic                   frame_pending_q,
    input logic                   run_start,
    input seq_state_e             state_q,
    input logic       [ PosW-1:0] run_index_q
);

  localparam int unsigned RunBeats = NumAnt * NumBranches;

  // HISTORY PORT
  a_no_read_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_hist_wr_en && seq_hist_rd_en))
  else $error("history written and read in one cycle");

  a_no_drain_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) seq_hist_wr_en |-> state_q != SEQ_RUN)
  else $error("drain while the filter reads");

  a_drain_has_data :
  assert property (@(posedge clk) disable iff (!rst_n) seq_hist_wr_en || seq_fifo_pop |-> fifo_seq_valid)
  else $error("drain without a FIFO entry");

  a_bank_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_hist_wr_bank < BankW'(NumBanks) && seq_hist_rd_base < BankW'(NumBanks))
  else $error("history bank out of range");

  // FRAMES
  a_frame_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) drain_frame_end |-> !frame_pending_q)
  else $error("frame finished while the previous one still waits");

  a_no_drain_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) frame_pending_q |-> !seq_hist_wr_en)
  else $error("drain while a frame waits for the filter");

  a_run_starts_clean :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
      run_start |=> state_q == SEQ_RUN && run_index_q == '0)
  else $error("filter run does not start at beat 0");

  a_run_length :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
      run_start |=> (state_q == SEQ_RUN) [* RunBeats] ##1 (state_q == SEQ_FLUSH) [* NumBranches]
      ##1 (state_q == SEQ_IDLE))
  else $error("filter run is not NumAnt x 64 beats and 64 flush beats");

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q inside {SEQ_IDLE, SEQ_RUN, SEQ_FLUSH})
  else $error("illegal sequencer state");

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == SEQ_FLUSH && frame_pending_q);

endmodule

bind pyr_chan_seq pyr_chan_seq_chk #(
    .NumAnt(NumAnt)
) u_pyr_chan_seq_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .regs_dp_clear   (regs_dp_clear),
    .fifo_seq_valid  (fifo_seq_valid),
    .seq_fifo_pop    (seq_fifo_pop),
    .seq_hist_wr_en  (seq_hist_wr_en),
    .seq_hist_wr_bank(seq_hist_wr_bank),
    .seq_hist_rd_en  (seq_hist_rd_en),
    .seq_hist_rd_base(seq_hist_rd_base),
    .drain_frame_end (drain_frame_end),
    .frame_pending_q (frame_pending_q),
    .run_start       (run_start),
    .state_q         (state_q),
    .run_index_q     (run_index_q)
);
