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

  localparam int unsigned BufWords = 32;  // one largest record of 26 words fits
  localparam int unsigned PtrW = $clog2(BufWords);
  localparam int unsigned CountW = PtrW + 1;
  localparam int unsigned RecCountW = 4;  // at most 8 records of 4 words
  localparam int unsigned BeatW = RecWordW / 2;

  // BUFFER
  logic                in_fire;
  logic [    PtrW-1:0] wr_ptr_q;
  logic [    PtrW-1:0] rd_ptr_q;
  logic [  CountW-1:0] count_q;
  logic [BufWords-1:0] last_q;
  logic                rd_en;
  logic [RecWordW-1:0] rd_data;

  assign demap_out_rec_ready = rst_n && !regs_dp_clear && (count_q != CountW'(BufWords));
  assign in_fire = demap_out_rec_valid && demap_out_rec_ready;

  pyr_ram_1r1w #(
      .DEPTH(BufWords),
      .WIDTH(RecWordW)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (in_fire),
      .wr_addr(wr_ptr_q),
      .wr_data(demap_out_rec_word.data),
      .rd_en  (rd_en),
      .rd_addr(rd_ptr_q),
      .rd_data(rd_data)
  );

  always_ff @(posedge clk) begin
    if (in_fire) begin
      last_q[wr_ptr_q] <= demap_out_rec_word.last;
    end
  end

  // RECORD ADMISSION
  // A record is read out only once its last word is in the buffer, so a record that has begun
  // on the port never waits for the back end. Under the drain no new record begins.
  logic [RecCountW-1:0] complete_q;
  logic                 in_record_q;
  logic                 record_start;
  logic                 can_read;
  logic [          1:0] held;
  logic                 word_valid_q;
  logic                 next_valid_q;
  logic                 pending_q;

  assign can_read = (count_q != '0) && (in_record_q || ((complete_q != '0) && !regs_dp_drain));
  assign held = 2'(word_valid_q) + 2'(next_valid_q) + 2'(pending_q);
  assign rd_en = can_read && (held < 2'd2);
  assign record_start = rd_en && !in_record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      count_q     <= '0;
      complete_q  <= '0;
      in_record_q <= 1'b0;
    end else if (regs_dp_clear) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      count_q     <= '0;
      complete_q  <= '0;
      in_record_q <= 1'b0;
    end else begin
      if (in_fire) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (rd_en) begin
        rd_ptr_q    <= rd_ptr_q + 1'b1;
        in_record_q <= !last_q[rd_ptr_q];
      end
      count_q <= count_q + CountW'(in_fire) - CountW'(rd_en);
      complete_q <= complete_q + RecCountW'(in_fire && demap_out_rec_word.last) - RecCountW'(record_start);
    end
  end

  // BEATS
  // The word register feeds the port, low half first. The next register takes a word that
  // returns while the port is still busy with the previous one.
  logic [RecWordW-1:0] word_q;
  logic                word_last_q;
  logic                half_q;
  logic [RecWordW-1:0] next_q;
  logic                next_last_q;
  logic                pending_last_q;
  logic                beat_fire;
  logic                word_free;
  logic                word_from_next;
  logic                word_from_ram;
  logic                next_from_ram;

  assign beat_fire      = word_valid_q && m_axis_rec_tready;
  assign word_free      = !word_valid_q || (beat_fire && half_q);
  assign word_from_next = word_free && next_valid_q;
  assign word_from_ram  = word_free && !next_valid_q && pending_q;
  assign next_from_ram  = pending_q && !word_from_ram;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q    <= 1'b0;
      word_valid_q <= 1'b0;
      next_valid_q <= 1'b0;
      half_q       <= 1'b0;
    end else if (regs_dp_clear) begin
      pending_q    <= 1'b0;
      word_valid_q <= 1'b0;
      next_valid_q <= 1'b0;
      half_q       <= 1'b0;
    end else begin
      pending_q <= rd_en;
      if (beat_fire) begin
        half_q <= !half_q;
      end
      if (word_free) begin
        word_valid_q <= next_valid_q || pending_q;
      end
      if (next_from_ram) begin
        next_valid_q <= 1'b1;
      end else if (word_from_next) begin
        next_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      pending_last_q <= last_q[rd_ptr_q];
    end
    if (word_from_next) begin
      word_q      <= next_q;
      word_last_q <= next_last_q;
    end else if (word_from_ram) begin
      word_q      <= rd_data;
      word_last_q <= pending_last_q;
    end
    if (next_from_ram) begin
      next_q      <= rd_data;
      next_last_q <= pending_last_q;
    end
  end

  assign m_axis_rec_tvalid = word_valid_q;
  assign m_axis_rec_tdata = half_q ? word_q[RecWordW-1:BeatW] : word_q[BeatW-1:0];
  assign m_axis_rec_tkeep = '1;
  assign m_axis_rec_tlast = half_q && word_last_q;

  // IDLE
  assign out_regs_idle = !in_record_q && !pending_q && !next_valid_q && !word_valid_q;

  // MON1 has one output, so ring and carrier go unused.
  logic unused_bits;

  assign unused_bits = ^{demap_out_rec_word.ring, demap_out_rec_word.carrier};

endmodule
