// Valid/ready FIFO with a fill count, in flops when small and in a 1R1W RAM when large.
module pyr_fifo #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 4,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear = 1'b0,
    input  logic              in_valid,
    output logic              in_ready,
    input  logic [ WIDTH-1:0] in_data,
    output logic              out_valid,
    input  logic              out_ready,
    output logic [ WIDTH-1:0] out_data,
    output logic [CountW-1:0] count
);

  localparam int unsigned FlopBitsMax = 4096;
  localparam bit UseFlops = (DEPTH * WIDTH <= FlopBitsMax);
  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PtrW-1:0] PtrLast = PtrW'(DEPTH - 1);

  if (DEPTH < 1) begin : g_bad_depth
    $fatal(1, "pyr_fifo: DEPTH must be at least 1");
  end

  logic              in_fire;
  logic              out_fire;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_next;
  logic              space_q;

  // FILL COUNT
  // Ready is low in reset and high from the first cycle after release. Valid and count are
  // gated by the reset as well, so they are quiet from the start of a reset that no clock edge
  // has applied yet. A cycle with the synchronous clear transfers nothing on either side and
  // leaves the FIFO empty.
  logic              out_filled;

  assign in_ready  = rst_n && !clear && space_q;
  assign out_valid = rst_n && !clear && out_filled;
  assign in_fire   = in_valid && in_ready;
  assign out_fire  = out_valid && out_ready;

  always_comb begin
    count_next = count_q;
    if (in_fire && !out_fire) begin
      count_next = count_q + 1'b1;
    end else if (out_fire && !in_fire) begin
      count_next = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      space_q <= 1'b1;
    end else if (clear) begin
      count_q <= '0;
      space_q <= 1'b1;
    end else if (in_fire || out_fire) begin
      count_q <= count_next;
      space_q <= (count_next != CountW'(DEPTH));
    end
  end

  assign count = rst_n ? count_q : '0;

  if (UseFlops) begin : g_flops

    // FLOP STORAGE
    logic [WIDTH-1:0] mem      [DEPTH];
    logic [ PtrW-1:0] wr_ptr_q;
    logic [ PtrW-1:0] rd_ptr_q;
    logic             filled_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr_q <= '0;
      end else if (clear) begin
        wr_ptr_q <= '0;
      end else if (in_fire) begin
        wr_ptr_q <= (wr_ptr_q == PtrLast) ? '0 : wr_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_ptr_q <= '0;
      end else if (clear) begin
        rd_ptr_q <= '0;
      end else if (out_fire) begin
        rd_ptr_q <= (rd_ptr_q == PtrLast) ? '0 : rd_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        filled_q <= 1'b0;
      end else if (clear) begin
        filled_q <= 1'b0;
      end else if (in_fire || out_fire) begin
        filled_q <= (count_next != '0);
      end
    end

    always_ff @(posedge clk) begin
      if (in_fire) begin
        mem[wr_ptr_q] <= in_data;
      end
    end

    // The read is decoded over DEPTH entries, so a depth that is not a power of two leaves no
    // undefined pointer value.
    always_comb begin
      out_data = '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (rd_ptr_q == PtrW'(i)) begin
          out_data = mem[i];
        end
      end
    end

    assign out_filled = filled_q;

  end else begin : g_ram

    // RAM STORAGE
    // Reads are issued ahead into a three-word output buffer. Room is judged from registered
    // state only, so out_ready has no path into the RAM read port.
    localparam int unsigned BufDepth = 3;
    localparam int unsigned BufPtrW = 2;
    localparam int unsigned BufCountW = 2;

    logic [     PtrW-1:0] wr_ptr_q;
    logic [     PtrW-1:0] rd_ptr_q;
    logic [   CountW-1:0] ram_count_q;
    logic                 issue;
    logic                 inflight_q;
    logic [    WIDTH-1:0] ram_rd_data;
    logic [    WIDTH-1:0] buf_data_q     [BufDepth];
    logic [  BufPtrW-1:0] buf_head_q;
    logic [  BufPtrW-1:0] buf_tail_q;
    logic [BufCountW-1:0] buf_count_q;
    logic                 buf_filled_q;
    logic [BufCountW-1:0] buf_count_next;
    logic [  BufCountW:0] buf_pending;

    assign buf_pending = {1'b0, buf_count_q} + {{BufCountW{1'b0}}, inflight_q};
    assign issue = !clear && (ram_count_q != '0) && (buf_pending < (BufCountW + 1)'(BufDepth));

    pyr_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (in_fire),
        .wr_addr(wr_ptr_q),
        .wr_data(in_data),
        .rd_en  (issue),
        .rd_addr(rd_ptr_q),
        .rd_data(ram_rd_data)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr_q <= '0;
      end else if (clear) begin
        wr_ptr_q <= '0;
      end else if (in_fire) begin
        wr_ptr_q <= (wr_ptr_q == PtrLast) ? '0 : wr_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_ptr_q <= '0;
      end else if (clear) begin
        rd_ptr_q <= '0;
      end else if (issue) begin
        rd_ptr_q <= (rd_ptr_q == PtrLast) ? '0 : rd_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_count_q <= '0;
      end else if (clear) begin
        ram_count_q <= '0;
      end else if (in_fire != issue) begin
        ram_count_q <= in_fire ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
    end

    // A read issued before a clear returns into the cleared buffer, so it is dropped.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inflight_q <= 1'b0;
      end else if (clear) begin
        inflight_q <= 1'b0;
      end else begin
        inflight_q <= issue;
      end
    end

    // OUTPUT BUFFER
    always_comb begin
      buf_count_next = buf_count_q;
      if (inflight_q && !out_fire) begin
        buf_count_next = buf_count_q + 1'b1;
      end else if (out_fire && !inflight_q) begin
        buf_count_next = buf_count_q - 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buf_head_q   <= '0;
        buf_tail_q   <= '0;
        buf_count_q  <= '0;
        buf_filled_q <= 1'b0;
      end else if (clear) begin
        buf_head_q   <= '0;
        buf_tail_q   <= '0;
        buf_count_q  <= '0;
        buf_filled_q <= 1'b0;
      end else begin
        if (inflight_q) begin
          buf_tail_q <= (buf_tail_q == BufPtrW'(BufDepth - 1)) ? '0 : buf_tail_q + 1'b1;
        end
        if (out_fire) begin
          buf_head_q <= (buf_head_q == BufPtrW'(BufDepth - 1)) ? '0 : buf_head_q + 1'b1;
        end
        if (inflight_q || out_fire) begin
          buf_count_q  <= buf_count_next;
          buf_filled_q <= (buf_count_next != '0);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (inflight_q) begin
        buf_data_q[buf_tail_q] <= ram_rd_data;
      end
    end

    always_comb begin
      out_data = '0;
      for (int unsigned i = 0; i < BufDepth; i++) begin
        if (buf_head_q == BufPtrW'(i)) begin
          out_data = buf_data_q[i];
        end
      end
    end

    assign out_filled = buf_filled_q;

  end

endmodule
