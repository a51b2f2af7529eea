// Checker for pyr_stream_out: AXI4-Stream rules, buffer bookkeeping and record admission.
module pyr_stream_out_chk
  import pyr_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             regs_dp_drain,
    input logic             regs_dp_clear,
    input logic             out_regs_idle,
    input logic             demap_out_rec_valid,
    input logic             demap_out_rec_ready,
    input rec_word_t        demap_out_rec_word,
    input logic             m_axis_rec_tvalid,
    input logic             m_axis_rec_tready,
    input logic      [63:0] m_axis_rec_tdata,
    input logic      [ 7:0] m_axis_rec_tkeep,
    input logic             m_axis_rec_tlast,
    input logic      [ 4:0] count_q,
    input logic      [ 3:0] complete_q,
    input logic             buf_pop,
    input logic             record_start
);

  localparam int unsigned BufWords = 31;

  logic in_fire;
  logic beat_fire;
  logic beat_odd_q;
  logic on_port_q;

  assign in_fire   = demap_out_rec_valid && demap_out_rec_ready;
  assign beat_fire = m_axis_rec_tvalid && m_axis_rec_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_odd_q <= 1'b0;
      on_port_q  <= 1'b0;
    end else if (regs_dp_clear) begin
      beat_odd_q <= 1'b0;
      on_port_q  <= 1'b0;
    end else if (beat_fire) begin
      beat_odd_q <= !beat_odd_q;
      on_port_q  <= !m_axis_rec_tlast;
    end
  end

  // RESET AND CLEAR
  // Sampling the reset as data is intended here.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axis_rec_tvalid && !demap_out_rec_ready)
  else $error("pyr_stream_out: valid or ready high in reset");
  /* verilator lint_on SYNCASYNCNET */

  a_clear_closed :
  assert property (@(posedge clk) disable iff (!rst_n) regs_dp_clear |-> !demap_out_rec_ready)
  else $error("pyr_stream_out: input open during the soft reset");

  a_clear_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) regs_dp_clear |-> out_regs_idle && !on_port_q)
  else $error("pyr_stream_out: soft reset while a record is on the port");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) out_regs_idle |-> !m_axis_rec_tvalid && !on_port_q)
  else $error("pyr_stream_out: idle while a record is on the port");

  // AXI4-STREAM
  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   m_axis_rec_tvalid && !m_axis_rec_tready |=> m_axis_rec_tvalid &&
                   $stable(
      {m_axis_rec_tdata, m_axis_rec_tkeep, m_axis_rec_tlast}
  ))
  else $error("pyr_stream_out: beat changed while stalled");

  a_keep_all :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   m_axis_rec_tvalid |-> m_axis_rec_tkeep == 8'hFF)
  else $error("pyr_stream_out: tkeep %0h", m_axis_rec_tkeep);

  a_last_on_odd :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   beat_fire && m_axis_rec_tlast |-> beat_odd_q)
  else $error("pyr_stream_out: tlast on the low half of a word");

  a_record_unbroken :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   on_port_q |-> m_axis_rec_tvalid)
  else $error("pyr_stream_out: gap inside a record on the port");

  // INPUT
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   demap_out_rec_valid && !demap_out_rec_ready |=> demap_out_rec_valid &&
                   $stable(
      demap_out_rec_word
  ))
  else $error("pyr_stream_out: input word changed while waiting");

  // BUFFER
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) 32'(count_q) <= BufWords)
  else $error("pyr_stream_out: %0d words in a %0d-word buffer", count_q, BufWords);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) in_fire |-> 32'(count_q) < BufWords)
  else $error("pyr_stream_out: write into a full buffer");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) buf_pop |-> count_q != '0)
  else $error("pyr_stream_out: read from an empty buffer");

  a_start_complete :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   record_start |-> complete_q != '0 && !regs_dp_drain)
  else $error("pyr_stream_out: record started before it was complete or during the drain");

  a_complete_range :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) 32'(complete_q) <= BufWords / 4)
  else $error("pyr_stream_out: %0d complete records counted", complete_q);

  // COVER
  // Every beat on the port belongs to a record begun before the drain, because no record
  // starts under the drain.
  c_drain_mid_record :
  cover property (@(posedge clk) disable iff (!rst_n) regs_dp_drain && m_axis_rec_tvalid);

endmodule

bind pyr_stream_out pyr_stream_out_chk u_pyr_stream_out_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .regs_dp_drain      (regs_dp_drain),
    .regs_dp_clear      (regs_dp_clear),
    .out_regs_idle      (out_regs_idle),
    .demap_out_rec_valid(demap_out_rec_valid),
    .demap_out_rec_ready(demap_out_rec_ready),
    .demap_out_rec_word (demap_out_rec_word),
    .m_axis_rec_tvalid  (m_axis_rec_tvalid),
    .m_axis_rec_tready  (m_axis_rec_tready),
    .m_axis_rec_tdata   (m_axis_rec_tdata),
    .m_axis_rec_tkeep   (m_axis_rec_tkeep),
    .m_axis_rec_tlast   (m_axis_rec_tlast),
    .count_q            (count_q),
    .complete_q         (complete_q),
    .buf_pop            (buf_pop),
    .record_start       (record_start)
);
