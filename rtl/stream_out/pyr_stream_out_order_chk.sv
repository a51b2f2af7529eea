// Record order through pyr_stream_out: every word leaves whole, once and in order.
module pyr_stream_out_order_chk
  import pyr_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         regs_dp_clear,
    input logic         demap_out_rec_valid,
    input logic         demap_out_rec_ready,
    input logic [127:0] demap_out_rec_data,
    input logic         demap_out_rec_last,
    input logic         m_axis_rec_tvalid,
    input logic         m_axis_rec_tready,
    input logic [ 63:0] m_axis_rec_tdata,
    input logic         m_axis_rec_tlast
);

  localparam int unsigned BeatW = RecWordW / 2;

  typedef struct packed {
    logic                last;
    logic [RecWordW-1:0] data;
  } entry_t;

  logic   in_fire;
  logic   beat_fire;
  logic   high_q;  // next beat is the high half of its word
  logic   on_port_q;  // a record has begun on the port and not ended
  entry_t queue_q                                                    [$];
  entry_t head;
  logic   head_valid;

  assign in_fire   = demap_out_rec_valid && demap_out_rec_ready;
  assign beat_fire = m_axis_rec_tvalid && m_axis_rec_tready;
  always_comb begin
    head_valid = queue_q.size() != 0;
    head       = '0;
    if (head_valid) begin
      head = queue_q[0];
    end
  end

  // REFERENCE QUEUE
  // Words taken and not yet sent whole. The clear discards the words of records not started.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_q    <= 1'b0;
      on_port_q <= 1'b0;
      queue_q.delete();
    end else if (regs_dp_clear) begin
      high_q    <= 1'b0;
      on_port_q <= 1'b0;
      queue_q.delete();
    end else begin
      if (beat_fire) begin
        high_q    <= !high_q;
        on_port_q <= !m_axis_rec_tlast;
        if (high_q && head_valid) begin
          void'(queue_q.pop_front());
        end
      end
      if (in_fire) begin
        queue_q.push_back({demap_out_rec_last, demap_out_rec_data});
      end
    end
  end

  // ORDER
  p_beat_has_word :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) beat_fire |-> head_valid)
  else $error("pyr_stream_out: beat with no word waiting");

  p_low_half_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   beat_fire && head_valid && !high_q |->
                   m_axis_rec_tdata == head.data[BeatW-1:0] && !m_axis_rec_tlast)
  else $error("pyr_stream_out: low half %h, expected %h", m_axis_rec_tdata, head.data[BeatW-1:0]);

  p_high_half_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   beat_fire && head_valid && high_q |->
                   m_axis_rec_tdata == head.data[RecWordW-1:BeatW] && m_axis_rec_tlast == head.last)
  else
    $error(
        "pyr_stream_out: high half %h last %0d, expected %h last %0d",
        m_axis_rec_tdata,
        m_axis_rec_tlast,
        head.data[RecWordW-1:BeatW],
        head.last
    );

  p_clear_between_records :
  assert property (@(posedge clk) disable iff (!rst_n) regs_dp_clear |-> !on_port_q && !high_q)
  else $error("pyr_stream_out: soft reset cut a record on the port");

endmodule

bind pyr_stream_out pyr_stream_out_order_chk u_pyr_stream_out_order_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .regs_dp_clear      (regs_dp_clear),
    .demap_out_rec_valid(demap_out_rec_valid),
    .demap_out_rec_ready(demap_out_rec_ready),
    .demap_out_rec_data (demap_out_rec_word.data),
    .demap_out_rec_last (demap_out_rec_word.last),
    .m_axis_rec_tvalid  (m_axis_rec_tvalid),
    .m_axis_rec_tready  (m_axis_rec_tready),
    .m_axis_rec_tdata   (m_axis_rec_tdata),
    .m_axis_rec_tlast   (m_axis_rec_tlast)
);
