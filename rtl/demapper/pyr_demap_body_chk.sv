// Checker for pyr_demap_body: read sequence, packer word count and output room.
module pyr_demap_body_chk
  import pyr_pkg::*;
  import pyr_demap_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             wr_en,
    input logic             rd_start,
    input logic [DsymW-1:0] rd_slots,
    input logic             out_busy,
    input logic             word_valid,
    input logic             word_last,
    input logic             done,
    input logic             active_q,
    input logic             rd_en,
    input logic [DsymW-1:0] rd_slot_q,
    input logic [DsymW-1:0] slots_q,
    input logic [      3:0] lane_count
);

  localparam int unsigned WordCountW = 5;

  logic [WordCountW-1:0] words_q;
  logic [WordCountW-1:0] words_expected;

  assign words_expected = WordCountW'((32'(lane_count) * 32'(slots_q) + 15) / 16);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_q <= '0;
    end else if (clear || rd_start) begin
      words_q <= '0;
    end else if (word_valid) begin
      words_q <= words_q + 1'b1;
    end
  end

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   rd_start |-> !active_q && rd_slots != '0 && 32'(rd_slots) <= MaxDataSymbols)
  else $error("pyr_demap_body: read start while active or with %0d slots", rd_slots);

  a_no_write_in_read :
  assert property (@(posedge clk) disable iff (!rst_n || clear) wr_en |-> !active_q)
  else $error("pyr_demap_body: slot written during the read-out");

  a_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   active_q |-> rd_slot_q <= slots_q && !(rd_en && rd_slot_q == slots_q))
  else $error("pyr_demap_body: read of slot %0d of %0d", rd_slot_q, slots_q);

  a_word_room :
  assert property (@(posedge clk) disable iff (!rst_n || clear) word_valid |-> !out_busy)
  else $error("pyr_demap_body: word while the output register is full");

  a_word_count :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   word_valid |-> words_q < words_expected &&
                   word_last == (words_q + 1'b1 == words_expected))
  else $error("pyr_demap_body: word %0d of %0d, last %0b", words_q, words_expected, word_last);

  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   done |-> (words_q + WordCountW'(word_valid)) == words_expected)
  else $error("pyr_demap_body: done after %0d of %0d words", words_q, words_expected);

endmodule

bind pyr_demap_body pyr_demap_body_chk u_pyr_demap_body_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .wr_en     (wr_en),
    .rd_start  (rd_start),
    .rd_slots  (rd_slots),
    .out_busy  (out_busy),
    .word_valid(word_valid),
    .word_last (word_last),
    .done      (done),
    .active_q  (active_q),
    .rd_en     (rd_en),
    .rd_slot_q (rd_slot_q),
    .slots_q   (slots_q),
    .lane_count(4'(lane_count))
);
