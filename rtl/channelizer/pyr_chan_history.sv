// Thirteen 64-sample history banks, read twelve at a time and routed to the filter taps.
module pyr_chan_history
  import pyr_pkg::*;
  import pyr_chan_pkg::*;
#(
    parameter int unsigned NumAnt = 4,
    localparam int unsigned AntW = (NumAnt > 1) ? $clog2(NumAnt) : 1,
    localparam int unsigned HistAddrW = (NumAnt > 1) ? AntW + OffsetW : OffsetW
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   regs_dp_clear,
    // write from the drain
    input  logic                   seq_hist_wr_en,
    input  logic   [    BankW-1:0] seq_hist_wr_bank,
    input  logic   [HistAddrW-1:0] seq_hist_wr_addr,
    input  in_iq_t                 seq_hist_wr_data,
    // read, stage 0
    input  logic                   seq_hist_rd_en,
    input  logic   [HistAddrW-1:0] seq_hist_rd_addr,
    input  logic   [    BankW-1:0] seq_hist_rd_base,
    // taps, stage 2
    output in_iq_t [  NumTaps-1:0] hist_mac_tap_s2
);

  localparam int unsigned BankDepth = NumAnt * NumBranches;
  localparam logic [BankW-1:0] BankLast = BankW'(NumBanks - 1);
  localparam int unsigned BankSlots = 1 << BankW;

  logic   [NumBanks-1:0] written_q;
  logic   [   BankW-1:0] spare_bank;
  logic   [NumBanks-1:0] bank_en;
  in_iq_t [NumBanks-1:0] bank_rdata;
  logic   [   BankW-1:0] tap_bank_s0 [NumTaps];
  logic   [   BankW-1:0] tap_bank_s1 [NumTaps];
  logic   [ NumTaps-1:0] tap_zero_s1;

  // BANK VIEWS
  // Both views are padded to 16 banks, so that no bank index reads past the end.
  logic   [BankSlots-1:0] written_view;
  in_iq_t [BankSlots-1:0] rdata_view;

  assign written_view = BankSlots'(written_q);

  for (genvar bank = 0; bank < BankSlots; bank++) begin : g_rdata_view
    if (bank < NumBanks) begin : g_used
      assign rdata_view[bank] = bank_rdata[bank];
    end else begin : g_spare
      assign rdata_view[bank] = '0;
    end
  end

  // Tap q of the branch sits in bank (base - q) mod 13.
  function automatic logic [BankW-1:0] tap_bank(input logic [BankW-1:0] base,
                                                input int unsigned tap);
    if (base >= BankW'(tap)) begin
      return base - BankW'(tap);
    end
    return base + BankW'(NumBanks - tap);
  endfunction

  // WRITTEN BANKS
  // Banks not written since the last reset still hold old data, which stands for samples
  // before the first one, so their reads are replaced by zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (regs_dp_clear) begin
      written_q <= '0;
    end else if (seq_hist_wr_en) begin
      written_q[seq_hist_wr_bank] <= 1'b1;
    end
  end

  // BANKS
  // The bank after the base holds the thirteenth block, which no tap of this branch needs.
  assign spare_bank = (seq_hist_rd_base == BankLast) ? '0 : seq_hist_rd_base + 1'b1;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic bank_write;
    logic bank_read;

    assign bank_write    = seq_hist_wr_en && (seq_hist_wr_bank == BankW'(bank));
    assign bank_read     = seq_hist_rd_en && (spare_bank != BankW'(bank));
    assign bank_en[bank] = bank_write || bank_read;

    pyr_ram_1p #(
        .DEPTH(BankDepth),
        .WIDTH($bits(in_iq_t))
    ) u_ram (
        .clk  (clk),
        .en   (bank_en[bank]),
        .we   (seq_hist_wr_en),
        .addr (seq_hist_wr_en ? seq_hist_wr_addr : seq_hist_rd_addr),
        .wdata(seq_hist_wr_data),
        .rdata(bank_rdata[bank])
    );
  end

  // TAP SELECT, STAGE 1
  for (genvar tap = 0; tap < NumTaps; tap++) begin : g_tap_sel
    assign tap_bank_s0[tap] = tap_bank(seq_hist_rd_base, tap);

    always_ff @(posedge clk) begin
      if (seq_hist_rd_en) begin
        tap_bank_s1[tap] <= tap_bank_s0[tap];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tap_zero_s1[tap] <= 1'b1;
      end else begin
        tap_zero_s1[tap] <= !seq_hist_rd_en || !written_view[tap_bank_s0[tap]];
      end
    end
  end

  // TAP DATA, STAGE 2
  // Flush beats and unwritten banks give zero taps.
  for (genvar tap = 0; tap < NumTaps; tap++) begin : g_tap_data
    always_ff @(posedge clk) begin
      if (tap_zero_s1[tap]) begin
        hist_mac_tap_s2[tap] <= '0;
      end else begin
        hist_mac_tap_s2[tap] <= rdata_view[tap_bank_s1[tap]];
      end
    end
  end

endmodule
