// Prototype filter coefficients in twelve flop banks, one per tap of a branch.
module pyr_chan_proto
  import pyr_pkg::*;
  import pyr_chan_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // register port
    input  logic                         regs_chan_proto_wr_en,
    input  logic        [ProtoAddrW-1:0] regs_chan_proto_wr_addr,
    input  logic        [    ProtoW-1:0] regs_chan_proto_wr_data,
    input  logic        [ProtoAddrW-1:0] regs_chan_proto_rd_addr,
    output logic        [    ProtoW-1:0] chan_regs_proto_rd_data,
    // filter read, stage 0
    input  logic                         seq_mac_beat_s0,
    input  logic        [   OffsetW-1:0] seq_proto_branch_s0,
    output logic signed [    ProtoW-1:0] proto_mac_coef_s1      [NumTaps]
);

  localparam int unsigned TapW = ProtoAddrW - OffsetW;
  localparam int unsigned TapSlots = 1 << TapW;

  logic [   TapW-1:0] wr_tap;
  logic [OffsetW-1:0] wr_branch;
  logic [   TapW-1:0] rd_tap;
  logic [OffsetW-1:0] rd_branch;
  logic [ ProtoW-1:0] bank_readback[TapSlots];

  assign wr_tap    = regs_chan_proto_wr_addr[ProtoAddrW-1:OffsetW];
  assign wr_branch = regs_chan_proto_wr_addr[OffsetW-1:0];
  assign rd_tap    = regs_chan_proto_rd_addr[ProtoAddrW-1:OffsetW];
  assign rd_branch = regs_chan_proto_rd_addr[OffsetW-1:0];

  // BANKS
  // Coefficient k = 64 * tap + branch lives in bank tap at entry branch. The coefficients
  // are a table: they keep their value through both resets and are undefined until written.
  for (genvar tap = 0; tap < TapSlots; tap++) begin : g_bank
    if (tap < NumTaps) begin : g_used
      logic [ProtoW-1:0] coef_q[NumBranches];

      always_ff @(posedge clk) begin
        if (regs_chan_proto_wr_en && (wr_tap == TapW'(tap))) begin
          coef_q[wr_branch] <= regs_chan_proto_wr_data;
        end
      end

      always_ff @(posedge clk) begin
        if (seq_mac_beat_s0) begin
          proto_mac_coef_s1[tap] <= $signed(coef_q[seq_proto_branch_s0]);
        end
      end

      assign bank_readback[tap] = coef_q[rd_branch];
    end else begin : g_spare
      assign bank_readback[tap] = '0;
    end
  end

  // READ BACK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_regs_proto_rd_data <= '0;
    end else begin
      chan_regs_proto_rd_data <= bank_readback[rd_tap];
    end
  end

endmodule
