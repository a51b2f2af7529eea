// Record body: soft values stored per data symbol and packed into 16-byte words in record order.
module pyr_demap_body
  import pyr_pkg::*;
  import pyr_demap_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear,
    input  logic                       job_start,
    input  logic                       wr_en,
    input  logic        [   DsymW-1:0] wr_addr,
    input  soft_lanes_t                wr_data,
    input  logic                       rd_start,
    input  logic        [   DsymW-1:0] rd_slots,
    input  modulation_e                modulation,
    input  logic                       out_busy,
    output logic                       word_valid,
    output logic        [RecWordW-1:0] word_data,
    output logic                       word_last,
    output logic                       done
);

  localparam int unsigned WordBytes = RecWordW / 8;
  localparam int unsigned ExtBytes = WordBytes + Lanes - 1;
  localparam int unsigned FillW = $clog2(WordBytes);
  localparam int unsigned CountW = FillW + 2;
  localparam int unsigned SlotBits = $bits(soft_lanes_t);

  // SLOT STORE
  // A slot written in this job has its flag set. Slots left unwritten read as zero bytes.
  logic        [MaxDataSymbols-1:0] written_q;

  logic                             rd_en;
  logic        [         DsymW-1:0] rd_slot_q;
  logic        [      SlotBits-1:0] wr_bits;
  logic        [      SlotBits-1:0] rd_bits;
  soft_lanes_t                      rd_data;

  assign wr_bits = SlotBits'(wr_data);
  assign rd_data = soft_lanes_t'(rd_bits);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (clear || job_start) begin
      written_q <= '0;
    end else if (wr_en) begin
      written_q[wr_addr] <= 1'b1;
    end
  end

  pyr_ram_1r1w #(
      .DEPTH(MaxDataSymbols),
      .WIDTH(SlotBits)
  ) u_slots (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_bits),
      .rd_en  (rd_en),
      .rd_addr(rd_slot_q),
      .rd_data(rd_bits)
  );

  // Padding the flags to a power of two gives a plain multiplexer on the read address. A
  // compare for each slot was built as a priority chain as long as the clock period.
  logic [2**DsymW-1:0] written_padded;
  logic                slot_written;

  assign written_padded = (2 ** DsymW)'(written_q);
  assign slot_written   = written_padded[rd_slot_q];

  // READ SEQUENCE
  // A read is issued only if the word it may complete finds the output register free: the
  // register is empty now and the read returning now does not fill it.
  logic              active_q;
  logic [ DsymW-1:0] slots_q;
  logic              pending_q;
  logic              pending_written_q;
  logic              pending_final_q;
  logic [ FillW-1:0] fill_q;
  logic [CountW-1:0] fill_next;
  logic [CountW-1:0] lane_count;
  logic              completes;
  logic              all_read;
  logic              flush;

  assign lane_count = (modulation == MOD_8PSK) ? CountW'(Lanes) : CountW'(1);
  assign fill_next  = CountW'(fill_q) + lane_count;
  assign completes  = pending_q && (fill_next >= CountW'(WordBytes));
  assign all_read   = (rd_slot_q == slots_q);
  assign rd_en      = active_q && !all_read && !out_busy && !completes;
  assign flush      = active_q && all_read && !pending_q && !out_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q          <= 1'b0;
      slots_q           <= '0;
      rd_slot_q         <= '0;
      pending_q         <= 1'b0;
      pending_written_q <= 1'b0;
      pending_final_q   <= 1'b0;
      fill_q            <= '0;
    end else if (clear) begin
      active_q          <= 1'b0;
      slots_q           <= '0;
      rd_slot_q         <= '0;
      pending_q         <= 1'b0;
      pending_written_q <= 1'b0;
      pending_final_q   <= 1'b0;
      fill_q            <= '0;
    end else begin
      pending_q <= rd_en;
      if (rd_start) begin
        active_q  <= 1'b1;
        slots_q   <= rd_slots;
        rd_slot_q <= '0;
        fill_q    <= '0;
      end else begin
        if (rd_en) begin
          rd_slot_q         <= rd_slot_q + 1'b1;
          pending_written_q <= slot_written;
          pending_final_q   <= (rd_slot_q + 1'b1) == slots_q;
        end
        if (pending_q) begin
          fill_q <= FillW'(fill_next);
        end
        if (flush) begin
          active_q <= 1'b0;
          fill_q   <= '0;
        end
      end
    end
  end

  // PACKER
  // New bytes go in at the fill position. A word is complete at 16 bytes, and up to two
  // bytes carry over into the next one.
  logic [7:0] new_byte[    Lanes];
  logic [7:0] ext_byte[ ExtBytes];
  logic [7:0] acc_q   [WordBytes];

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      new_byte[lane] = pending_written_q ? 8'($signed(rd_data[lane])) : 8'h00;
    end
    for (int unsigned index = 0; index < ExtBytes; index++) begin
      ext_byte[index] = 8'h00;
      if (index < WordBytes && CountW'(index) < CountW'(fill_q)) begin
        ext_byte[index] = acc_q[index];
      end else begin
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          if (CountW'(index) == CountW'(fill_q) + CountW'(lane) && CountW'(lane) < lane_count) begin
            ext_byte[index] = new_byte[lane];
          end
        end
      end
    end
  end

  logic [7:0] acc_next[WordBytes];

  always_comb begin
    for (int unsigned index = 0; index < WordBytes; index++) begin
      acc_next[index] = completes ? 8'h00 : ext_byte[index];
    end
    if (completes) begin
      for (int unsigned index = WordBytes; index < ExtBytes; index++) begin
        acc_next[index-WordBytes] = ext_byte[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pending_q) begin
      acc_q <= acc_next;
    end
  end

  // WORD OUT
  always_comb begin
    word_data = '0;
    for (int unsigned index = 0; index < WordBytes; index++) begin
      word_data[8*index+:8] = completes ? ext_byte[index] : acc_q[index];
    end
  end

  assign word_valid = completes || (flush && (fill_q != '0));
  assign word_last  = completes ? (pending_final_q && (fill_next == CountW'(WordBytes))) : 1'b1;
  assign done       = flush;

endmodule
