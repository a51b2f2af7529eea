// Cosine and sine of a 13-bit phase from the first-octant table, three register stages.
module pyr_nco_sincos #(
    localparam int unsigned PhaseW = 13,
    localparam int unsigned TrigW  = 16
) (
    input  logic                     clk,
    input  logic                     load_s3,
    input  logic                     load_s4,
    input  logic                     load_s5,
    input  logic        [PhaseW-1:0] phase,
    output logic signed [ TrigW-1:0] cos_s5,
    output logic signed [ TrigW-1:0] sin_s5
);

  localparam int unsigned IndexW = PhaseW - 3;
  localparam int unsigned MagW = TrigW - 1;

  // S3: OCTANT AND FOLDED INDEX
  // Odd octants run backwards, and the table is sampled at half-step centres, so the
  // fold is an exact bitwise complement of the index.
  logic [       2:0] octant_s3;
  logic [IndexW-1:0] index_s3;

  always_ff @(posedge clk) begin
    if (load_s3) begin
      octant_s3 <= phase[PhaseW-1-:3];
      index_s3  <= phase[PhaseW-3] ? ~phase[IndexW-1:0] : phase[IndexW-1:0];
    end
  end

  // S4: TABLE
  logic [MagW-1:0] cos_mag;
  logic [MagW-1:0] sin_mag;
  logic [MagW-1:0] cos_mag_s4;
  logic [MagW-1:0] sin_mag_s4;
  logic [     2:0] octant_s4;

  pyr_nco_sincos_rom u_rom (
      .index  (index_s3),
      .cos_mag(cos_mag),
      .sin_mag(sin_mag)
  );

  always_ff @(posedge clk) begin
    if (load_s4) begin
      cos_mag_s4 <= cos_mag;
      sin_mag_s4 <= sin_mag;
      octant_s4  <= octant_s3;
    end
  end

  // S5: SWAP AND SIGN
  logic                    swap;
  logic                    cos_negative;
  logic                    sin_negative;
  logic        [ MagW-1:0] cos_fold;
  logic        [ MagW-1:0] sin_fold;
  logic signed [TrigW-1:0] cos_pos;
  logic signed [TrigW-1:0] sin_pos;

  assign swap = octant_s4[0] ^ octant_s4[1];
  assign cos_negative = octant_s4[2] ^ octant_s4[1];
  assign sin_negative = octant_s4[2];
  assign cos_fold = swap ? sin_mag_s4 : cos_mag_s4;
  assign sin_fold = swap ? cos_mag_s4 : sin_mag_s4;
  assign cos_pos = signed'({1'b0, cos_fold});
  assign sin_pos = signed'({1'b0, sin_fold});

  always_ff @(posedge clk) begin
    if (load_s5) begin
      cos_s5 <= cos_negative ? -cos_pos : cos_pos;
      sin_s5 <= sin_negative ? -sin_pos : sin_pos;
    end
  end

endmodule
