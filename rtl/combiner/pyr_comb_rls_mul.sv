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
  // reach 18 bits, so an operand of up to 18 bits is one piece.
  localparam int unsigned PieceW = 16;
  localparam int unsigned TopMax = 18;
  localparam int unsigned PiecesA = (A_W <= TopMax) ? 1 : 1 + (A_W - TopMax + PieceW - 1) / PieceW;
  localparam int unsigned PiecesB = (B_W <= TopMax) ? 1 : 1 + (B_W - TopMax + PieceW - 1) / PieceW;
  localparam int unsigned PartW = 2 * (TopMax + 1);
  localparam int unsigned SumW = OutW + 2;

  logic signed [TopMax:0] piece_a[TERMS][PiecesA];
  logic signed [TopMax:0] piece_b[TERMS][PiecesB];

  for (genvar t = 0; t < TERMS; t++) begin : g_term
    for (genvar pa = 0; pa < PiecesA; pa++) begin : g_piece_a
      if (pa == PiecesA - 1) begin : g_top
        assign piece_a[t][pa] = (TopMax + 1)'($signed(in_a[t][A_W-1:PieceW*pa]));
      end else begin : g_low
        assign piece_a[t][pa] = $signed(
            {{(TopMax + 1 - PieceW) {1'b0}}, in_a[t][PieceW*pa+:PieceW]}
        );
      end
    end

    for (genvar pb = 0; pb < PiecesB; pb++) begin : g_piece_b
      if (pb == PiecesB - 1) begin : g_top
        assign piece_b[t][pb] = (TopMax + 1)'($signed(in_b[t][B_W-1:PieceW*pb]));
      end else begin : g_low
        assign piece_b[t][pb] = $signed(
            {{(TopMax + 1 - PieceW) {1'b0}}, in_b[t][PieceW*pb+:PieceW]}
        );
      end
    end
  end

  // S1 PARTIAL PRODUCTS
  logic                    valid_s1;
  logic signed [PartW-1:0] part_s1  [TERMS][PiecesA][PiecesB];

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
        always_ff @(posedge clk) begin
          if (in_valid) begin
            part_s1[t][pa][pb] <= piece_a[t][pa] * piece_b[t][pb];
          end
        end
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
            sum = sum - (SumW'(part_s1[t][pa][pb]) <<< (PieceW * (pa + pb)));
          end else begin
            sum = sum + (SumW'(part_s1[t][pa][pb]) <<< (PieceW * (pa + pb)));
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
