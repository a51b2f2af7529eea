// Formal harness for record order through the stream output, against any backpressure.
module pyr_stream_out_formal
  import pyr_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      regs_dp_drain,
    input logic      regs_dp_clear,
    input logic      demap_out_rec_valid,
    input rec_word_t demap_out_rec_word,
    input logic      m_axis_rec_tready,
    input logic      pick
);

  localparam int unsigned MinWords = 4;  // header of 64 bytes
  localparam int unsigned MaxWords = 26;
  localparam int unsigned CountW = 7;

  // DESIGN UNDER PROOF
  logic        out_regs_idle;
  logic        demap_out_rec_ready;
  logic        m_axis_rec_tvalid;
  logic [63:0] m_axis_rec_tdata;
  logic [ 7:0] m_axis_rec_tkeep;
  logic        m_axis_rec_tlast;

  pyr_stream_out u_stream_out (.*);

  // RESET AT THE START
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  a_start_in_reset :
  assume property (@(posedge clk) started_q || !rst_n);

  // SOFT RESET SEQUENCE
  // The register block raises the clear only under the drain, after a cycle in which the
  // output reported idle, and holds it for consecutive cycles.
  logic prev_drain_q;
  logic prev_clear_q;
  logic prev_idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_drain_q <= 1'b0;
      prev_clear_q <= 1'b0;
      prev_idle_q  <= 1'b0;
    end else begin
      prev_drain_q <= regs_dp_drain;
      prev_clear_q <= regs_dp_clear;
      prev_idle_q  <= out_regs_idle;
    end
  end

  a_clear_under_drain :
  assume property (@(posedge clk) !regs_dp_clear || regs_dp_drain);

  a_clear_after_idle :
  assume property (@(posedge clk) !regs_dp_clear || prev_clear_q || (prev_drain_q && prev_idle_q));

  // RECORD LENGTHS
  // The demapper sends records of 4 to 26 words and starts a new record after either reset.
  logic              in_fire;
  logic [CountW-1:0] in_words_q;  // words taken of the record on the input

  assign in_fire = demap_out_rec_valid && demap_out_rec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_words_q <= '0;
    end else if (regs_dp_clear) begin
      in_words_q <= '0;
    end else if (in_fire) begin
      in_words_q <= demap_out_rec_word.last ? '0 : in_words_q + 1'b1;
    end
  end

  a_record_long_enough :
  assume property (@(posedge clk) !demap_out_rec_valid || !demap_out_rec_word.last
                   || (in_words_q >= CountW'(MinWords - 1)));

  a_record_short_enough :
  assume property (@(posedge clk) !demap_out_rec_valid || demap_out_rec_word.last
                   || (in_words_q < CountW'(MaxWords - 1)));

  // WORDS IN FLIGHT
  // Words taken and not yet sent whole. The clear discards what is left, which the order
  // properties below allow only between records.
  logic              beat_fire;
  logic              word_done;
  logic              high_q;  // next beat is the high half of its word
  logic              on_port_q;  // a record has begun on the port and not ended
  logic [CountW-1:0] inflight_q;

  assign beat_fire = m_axis_rec_tvalid && m_axis_rec_tready;
  assign word_done = beat_fire && high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_q     <= 1'b0;
      on_port_q  <= 1'b0;
      inflight_q <= '0;
    end else if (regs_dp_clear) begin
      high_q     <= 1'b0;
      on_port_q  <= 1'b0;
      inflight_q <= '0;
    end else begin
      if (beat_fire) begin
        high_q    <= !high_q;
        on_port_q <= !m_axis_rec_tlast;
      end
      inflight_q <= inflight_q + CountW'(in_fire) - CountW'(word_done);
    end
  end

  // TRACKED WORD
  // The solver picks one word as it is taken. The words ahead of it must all leave before it,
  // and it must then leave as its two halves with tlast on the second half if it ends its
  // record. Bits 0 and 63 of each half stand for the data, since no bit is treated apart.
  logic              picked_q;
  logic              tracked_q;
  logic [CountW-1:0] ahead_q;
  logic [       3:0] tag_q;
  logic              tag_last_q;
  logic              take_pick;

  assign take_pick = pick && in_fire && !picked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked_q  <= 1'b0;
      tracked_q <= 1'b0;
      ahead_q   <= '0;
    end else if (regs_dp_clear) begin
      tracked_q <= 1'b0;
    end else if (take_pick) begin
      picked_q  <= 1'b1;
      tracked_q <= 1'b1;
      ahead_q   <= inflight_q - CountW'(word_done);
    end else if (tracked_q && word_done) begin
      if (ahead_q == '0) begin
        tracked_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_pick) begin
      tag_q <= {
        demap_out_rec_word.data[127],
        demap_out_rec_word.data[64],
        demap_out_rec_word.data[63],
        demap_out_rec_word.data[0]
      };
      tag_last_q <= demap_out_rec_word.last;
    end
  end

  // ORDER PROPERTIES
  p_beat_has_word :
  assert property (@(posedge clk) !rst_n || regs_dp_clear || !beat_fire || (inflight_q != '0));

  p_tracked_low_half :
  assert property (@(posedge clk) !rst_n || regs_dp_clear || !beat_fire || !tracked_q
                   || (ahead_q != '0) || high_q
                   || (({m_axis_rec_tdata[63], m_axis_rec_tdata[0]} == tag_q[1:0])
                       && !m_axis_rec_tlast));

  p_tracked_high_half :
  assert property (@(posedge clk) !rst_n || regs_dp_clear || !beat_fire || !tracked_q
                   || (ahead_q != '0) || !high_q
                   || (({m_axis_rec_tdata[63], m_axis_rec_tdata[0]} == tag_q[3:2])
                       && (m_axis_rec_tlast == tag_last_q)));

  p_clear_between_records :
  assert property (@(posedge clk) !rst_n || !regs_dp_clear || (!on_port_q && !high_q));

  p_keep_all :
  assert property (@(posedge clk) !rst_n || !m_axis_rec_tvalid || (m_axis_rec_tkeep == 8'hFF));

  // INDUCTIVE STRENGTHENING
  // These tie the reference counts to the buffer FIFO and the word register, so the order
  // properties are inductive. The word register holds the oldest word, then the FIFO from its
  // read pointer on.
  localparam int unsigned BufWords = 31;
  localparam int unsigned PtrW = 5;

  logic              word_valid;
  logic              half;
  logic              in_record;
  logic [  PtrW-1:0] rd_ptr;
  logic [  PtrW-1:0] wr_ptr;
  logic [       4:0] count;
  logic [CountW-1:0] behind;  // position of the tracked word in the FIFO
  logic [    PtrW:0] wr_sum;
  logic [    PtrW:0] tracked_sum;
  logic [  PtrW-1:0] wr_expected;
  logic [  PtrW-1:0] tracked_addr;
  logic [     128:0] mem_entry;
  logic [       3:0] word_tag;
  logic [       3:0] mem_tag;

  assign word_valid   = u_stream_out.word_valid_q;
  assign half         = u_stream_out.half_q;
  assign in_record    = u_stream_out.in_record_q;
  assign rd_ptr       = u_stream_out.u_buffer.g_flops.rd_ptr_q;
  assign wr_ptr       = u_stream_out.u_buffer.g_flops.wr_ptr_q;
  assign count        = u_stream_out.u_buffer.count_q;
  assign behind       = ahead_q - CountW'(word_valid);

  // Pointers wrap at 31 entries.
  assign wr_sum       = {1'b0, rd_ptr} + {1'b0, count};
  assign wr_expected  = (wr_sum >= (PtrW + 1)'(BufWords)) ? PtrW'(wr_sum - (PtrW + 1)'(BufWords))
                                                          : wr_sum[PtrW-1:0];
  assign tracked_sum  = {1'b0, rd_ptr} + {1'b0, behind[PtrW-1:0]};
  assign tracked_addr = (tracked_sum >= (PtrW + 1)'(BufWords))
                      ? PtrW'(tracked_sum - (PtrW + 1)'(BufWords)) : tracked_sum[PtrW-1:0];
  assign mem_entry    = u_stream_out.u_buffer.g_flops.mem[tracked_addr];

  function automatic logic [3:0] tag_of(input logic [127:0] word);
    return {word[127], word[64], word[63], word[0]};
  endfunction

  assign word_tag = tag_of(u_stream_out.word_q);
  assign mem_tag  = tag_of(mem_entry[127:0]);

  h_fifo_count :
  assert property (@(posedge clk) !rst_n || ((count <= 5'(BufWords))
                   && (u_stream_out.u_buffer.space_q == (count != 5'(BufWords)))
                   && (u_stream_out.u_buffer.g_flops.filled_q == (count != '0))));

  h_fifo_pointers :
  assert property (@(posedge clk) !rst_n || ((rd_ptr < PtrW'(BufWords)) && (wr_ptr == wr_expected)));

  h_inflight :
  assert property (@(posedge clk) !rst_n
                   || (inflight_q == CountW'(count) + CountW'(word_valid)));

  h_half :
  assert property (@(posedge clk) !rst_n || ((high_q == half) && (!half || word_valid)));

  h_port_busy :
  assert property (@(posedge clk) !rst_n || !on_port_q || in_record || word_valid);

  h_record_tail :
  assert property (@(posedge clk) !rst_n || in_record || !word_valid || u_stream_out.word_last_q);

  h_high_on_port :
  assert property (@(posedge clk) !rst_n || !high_q || on_port_q);

  h_idle_before_clear :
  assert property (@(posedge clk) !rst_n || !(prev_clear_q || (prev_drain_q && prev_idle_q))
                   || (!word_valid && !in_record && !on_port_q));

  h_tracked_in_flight :
  assert property (@(posedge clk) !rst_n || !tracked_q || (ahead_q < inflight_q));

  h_tracked_in_word :
  assert property (@(posedge clk) !rst_n || !tracked_q || (ahead_q != '0) || !word_valid
                   || ((word_tag == tag_q) && (u_stream_out.word_last_q == tag_last_q)));

  h_tracked_in_buffer :
  assert property (@(posedge clk) !rst_n || !tracked_q || (ahead_q < CountW'(word_valid))
                   || ((mem_tag == tag_q) && (mem_entry[128] == tag_last_q)));

  // REACHABILITY
  logic cleared_q;  // a soft reset has passed

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= 1'b0;
    end else if (regs_dp_clear) begin
      cleared_q <= 1'b1;
    end
  end

  c_tracked_behind_record :
  cover property (@(posedge clk) rst_n && tracked_q && (ahead_q >= CountW'(6)) && !m_axis_rec_tready);

  c_tracked_ends_record :
  cover property (@(posedge clk) rst_n && tracked_q && (ahead_q == '0) && word_done && tag_last_q);

  c_clear_discards :
  cover property (@(posedge clk) rst_n && regs_dp_clear && (inflight_q >= CountW'(2)));

  c_tracked_after_clear :
  cover property (@(posedge clk) rst_n && cleared_q && tracked_q && (ahead_q == '0) && word_done);

endmodule
