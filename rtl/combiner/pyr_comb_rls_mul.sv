// Two-stage signed sum of products that splits wide operands into 16-bit pieces.
module pyr_comb_rls_mul #(
    parameter int unsigned A_W = 16,
    parameter int unsigned B_W = 16,
    parameter int unsigned TERMS = 1,
    parameter logic [TERMS-1:0] NEGATE = '0,  // term t is subtracted when bit t is set
    localparam int unsigned OutW = A_W + B_W + TERMS - 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             in_valid,
    input  logic        [TERMS-1:0][A_W-1:0] in_a,
    input  logic        [TERMS-1:0][B_W-1:0] in_b,
    output logic signed [ OutW-1:0]          out_p
);

  // PIECES
  // Lower pieces are 16 bits and unsigned. The top piece keeps the sign and may
  // reach 24 bits in a and 18 bits in b, so each product is at most 24 x 18.
  localparam int unsigned PieceW = 16;
  localparam int unsigned TopMaxA = 24;
  localparam int unsigned TopMaxB = 18;
  localparam int unsigned PiecesA = (A_W <= TopMaxA) ? 1 : 1 + (A_W - TopMaxA + PieceW - 1) / PieceW;
  localparam int unsigned PiecesB = (B_W <= TopMaxB) ? 1 : 1 + (B_W - TopMaxB + PieceW - 1) / PieceW;
  localparam int unsigned TopA = A_W - PieceW * (PiecesA - 1);
  localparam int unsigned TopB = B_W - PieceW * (PiecesB - 1);
  localparam int unsigned SumW = OutW + 2;

  // S1 PARTIAL PRODUCTS
  // Every product is built at the exact width of its pieces. Two lower pieces
  // multiply unsigned, any other pair signed with the lower piece given a zero
  // sign bit. Sign bits copied up to a common width would not be pruned and
  // would widen every product array.
  logic                   valid_s1;
  logic signed [SumW-1:0] term_s1  [TERMS][PiecesA][PiecesB];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  for (genvar t = 0; t < TERMS; t++) begin : g_part_t
    for (genvar pa = 0; pa < PiecesA; pa++) begin : g_part_a
      for (genvar pb = 0; pb < PiecesB; pb++) begin : g_part_b
        localparam bit TopPieceA = (pa == PiecesA - 1);
        localparam bit TopPieceB = (pb == PiecesB - 1);
        localparam int unsigned WidthA = TopPieceA ? TopA : PieceW;
        localparam int unsigned WidthB = TopPieceB ? TopB : PieceW;
        localparam int unsigned PartW = WidthA + WidthB;
        localparam int unsigned Shift = PieceW * (pa + pb);

        logic [WidthA-1:0] bits_a;
        logic [WidthB-1:0] bits_b;
        logic [ PartW-1:0] part_s1;
        logic [  SumW-1:0] part_wide;

        assign bits_a = in_a[t][PieceW*pa+:WidthA];
        assign bits_b = in_b[t][PieceW*pb+:WidthB];

        if (!TopPieceA && !TopPieceB) begin : g_unsigned
          always_ff @(posedge clk) begin
            if (in_valid) begin
              part_s1 <= bits_a * bits_b;
            end
          end

          assign part_wide = SumW'(part_s1);
        end else begin : g_signed
          logic signed [WidthA:0] op_a;
          logic signed [WidthB:0] op_b;

          assign op_a = TopPieceA ? $signed({bits_a[WidthA-1], bits_a}) : $signed({1'b0, bits_a});
          assign op_b = TopPieceB ? $signed({bits_b[WidthB-1], bits_b}) : $signed({1'b0, bits_b});

          always_ff @(posedge clk) begin
            if (in_valid) begin
              part_s1 <= PartW'(op_a * op_b);
            end
          end

          assign part_wide = SumW'($signed(part_s1));
        end

        assign term_s1[t][pa][pb] = $signed(part_wide) <<< Shift;
      end
    end
  end

  // S2 SUM
  logic signed [SumW-1:0] sum;

  always_comb begin
    sum = '0;
    for (int unsigned t = 0; t < TERMS; t++) begin
      for (int unsigned pa = 0; pa < PiecesA; pa++) begin
        for (int unsigned pb = 0; pb < PiecesB; pb++) begin
          if (NEGATE[t]) begin
            sum = sum - term_s1[t][pa][pb];
          end else begin
            sum = sum + term_s1[t][pa][pb];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      out_p <= sum[OutW-1:0];
    end
  end

  // The top two bits of the sum only repeat the sign.
  logic unused_sum;

  assign unused_sum = ^sum[SumW-1:OutW];

endmodule
