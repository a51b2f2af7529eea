// Checker for pyr_ram_1r1w.
module pyr_ram_1r1w_chk #(
    parameter  int unsigned DEPTH            = 64,
    parameter  int unsigned WIDTH            = 32,
    parameter  bit          WRITE_DATA_KNOWN = 1'b1,
    localparam int unsigned AddrW            = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic             clk,
    input logic             wr_en,
    input logic [AddrW-1:0] wr_addr,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_en,
    input logic [AddrW-1:0] rd_addr
);

  // The RAM has no reset, so its users' enables are only meaningful from the first clock
  // edge, when their own resets have taken effect.
  bit armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  // ACCESS RULES
  a_wr_addr_range :
  assert property (@(posedge clk) disable iff (!armed) wr_en |-> (32'(wr_addr) < DEPTH))
  else $error("pyr_ram_1r1w: write address %0d outside depth %0d", wr_addr, DEPTH);

  a_rd_addr_range :
  assert property (@(posedge clk) disable iff (!armed) rd_en |-> (32'(rd_addr) < DEPTH))
  else $error("pyr_ram_1r1w: read address %0d outside depth %0d", rd_addr, DEPTH);

  a_wr_addr_known :
  assert property (@(posedge clk) disable iff (!armed) wr_en |-> !$isunknown(wr_addr))
  else $error("pyr_ram_1r1w: unknown write address");

  // WRITE DATA
  // A user that clears WRITE_DATA_KNOWN may store words that are never read, and checks the
  // read side itself. Otherwise an unknown word may only be written over a word still unknown
  // from power-up, so that a user whose first words are unknown in simulation (the resampler
  // history) can flush them. An address that once held a known word must never take an unknown
  // one.
  if (WRITE_DATA_KNOWN) begin : g_wr_data_known
    bit stored_known[DEPTH];

    initial stored_known = '{default: 1'b0};

    always @(posedge clk) begin
      if (armed && wr_en === 1'b1 && !$isunknown(wr_addr) && 32'(wr_addr) < DEPTH) begin
        stored_known[wr_addr] <= !$isunknown(wr_data);
      end
    end

    a_wr_data_known :
    assert property (@(posedge clk) disable iff (!armed)
                     wr_en && stored_known[wr_addr] |-> !$isunknown(
        wr_data
    ))
    else $error("pyr_ram_1r1w: unknown write data over the known word at %0d", wr_addr);
  end else begin : g_wr_data_free
    logic unused_wr_data;

    assign unused_wr_data = ^wr_data;
  end

  a_rd_known :
  assert property (@(posedge clk) disable iff (!armed) rd_en |-> !$isunknown(rd_addr))
  else $error("pyr_ram_1r1w: unknown read address");

endmodule

bind pyr_ram_1r1w pyr_ram_1r1w_chk #(
    .DEPTH           (DEPTH),
    .WIDTH           (WIDTH),
    .WRITE_DATA_KNOWN(WRITE_DATA_KNOWN)
) u_pyr_ram_1r1w_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
