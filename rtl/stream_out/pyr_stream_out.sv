// MON1 record output: whole records buffered, then sent as 64-bit AXI4-Stream beats.
module pyr_stream_out
  import pyr_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             regs_dp_drain,
    input  logic             regs_dp_clear,
    output logic             out_regs_idle,
    input  logic             demap_out_rec_valid,
    output logic             demap_out_rec_ready,
    input  rec_word_t        demap_out_rec_word,
    output logic             m_axis_rec_tvalid,
    input  logic             m_axis_rec_tready,
    output logic      [63:0] m_axis_rec_tdata,
    output logic      [ 7:0] m_axis_rec_tkeep,
    output logic             m_axis_rec_tlast
);

  localparam int unsigned BufWords = 31;  // one largest record of 26 words fits, in flops
  localparam int unsigned CountW = $clog2(BufWords + 1);
  localparam int unsigned RecCountW = 4;  // at most 7 records of 4 words
  localparam int unsigned BeatW = RecWordW / 2;

  typedef struct packed {
    logic                last;
    logic [RecWordW-1:0] data;
  } buf_word_t;

  // BUFFER
  logic                   in_fire;
  logic      [CountW-1:0] count_q;
  logic                   buf_valid;
  logic                   buf_pop;
  buf_word_t              buf_in;
  buf_word_t              buf_head;

  assign in_fire = demap_out_rec_valid && demap_out_rec_ready;
  assign buf_in  = '{last: demap_out_rec_word.last, data: demap_out_rec_word.data};

  pyr_fifo #(
      .WIDTH($bits(buf_word_t)),
      .DEPTH(BufWords)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (regs_dp_clear),
      .in_valid (demap_out_rec_valid),
      .in_ready (demap_out_rec_ready),
      .in_data  (buf_in),
      .out_valid(buf_valid),
      .out_ready(buf_pop),
      .out_data (buf_head),
      .count    (count_q)
  );

  // RECORD ADMISSION
  // A record is taken from the buffer only once its last word is in, so a record that has
  // begun on the port never waits for the back end. Under the drain no new record begins.
  logic [RecCountW-1:0] complete_q;
  logic                 in_record_q;
  logic                 record_start;
  logic                 admit;

  assign admit        = in_record_q || ((complete_q != '0) && !regs_dp_drain);
  assign record_start = buf_pop && !in_record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_q  <= '0;
      in_record_q <= 1'b0;
    end else if (regs_dp_clear) begin
      complete_q  <= '0;
      in_record_q <= 1'b0;
    end else begin
      if (buf_pop) begin
        in_record_q <= !buf_head.last;
      end
      complete_q <= complete_q + RecCountW'(in_fire && demap_out_rec_word.last)
                  - RecCountW'(record_start);
    end
  end

  // BEATS
  // The word register feeds the port, low half first, and takes the next word from the
  // buffer in the cycle its high half leaves.
  logic [RecWordW-1:0] word_q;
  logic                word_last_q;
  logic                word_valid_q;
  logic                half_q;
  logic                beat_fire;
  logic                word_free;

  assign beat_fire = word_valid_q && m_axis_rec_tready;
  assign word_free = !word_valid_q || (beat_fire && half_q);
  assign buf_pop   = word_free && buf_valid && admit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
      half_q       <= 1'b0;
    end else if (regs_dp_clear) begin
      word_valid_q <= 1'b0;
      half_q       <= 1'b0;
    end else begin
      if (beat_fire) begin
        half_q <= !half_q;
      end
      if (word_free) begin
        word_valid_q <= buf_pop;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (buf_pop) begin
      word_q      <= buf_head.data;
      word_last_q <= buf_head.last;
    end
  end

  assign m_axis_rec_tvalid = word_valid_q;
  assign m_axis_rec_tdata = half_q ? word_q[RecWordW-1:BeatW] : word_q[BeatW-1:0];
  assign m_axis_rec_tkeep = '1;
  assign m_axis_rec_tlast = half_q && word_last_q;

  // IDLE
  assign out_regs_idle = !in_record_q && !word_valid_q;

  // MON1 has one output, so ring and carrier go unused.
  logic unused_bits;

  assign unused_bits = ^{demap_out_rec_word.ring, demap_out_rec_word.carrier};

endmodule
