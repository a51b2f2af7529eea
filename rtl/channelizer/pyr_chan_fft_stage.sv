// One radix-2 single-delay-feedback butterfly of the FFT, with the -j of a radix-2^2 BF2II.
module pyr_chan_fft_stage
  import pyr_chan_pkg::*;
#(
    parameter  int unsigned InW     = 18,
    parameter  int unsigned Delay   = 32,
    parameter  bit          RotateJ = 1'b0,    // BF2II: second input times -j in odd halves
    localparam int unsigned OutW    = InW + 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   regs_dp_clear,
    input  logic                   in_beat,
    input  logic                   in_valid,
    input  logic        [PosW-1:0] in_pos,
    input  logic signed [ InW-1:0] in_re,
    input  logic signed [ InW-1:0] in_im,
    output logic                   out_beat,
    output logic                   out_valid,
    output logic        [PosW-1:0] out_pos,
    output logic signed [OutW-1:0] out_re,
    output logic signed [OutW-1:0] out_im
);

  localparam int unsigned HalfBit = $clog2(Delay);

  logic signed [ OutW-1:0] line_re    [Delay];
  logic signed [ OutW-1:0] line_im    [Delay];
  logic        [Delay-1:0] line_valid;
  logic signed [ OutW-1:0] head_re;
  logic signed [ OutW-1:0] head_im;
  logic                    head_valid;
  logic signed [ OutW-1:0] x_re;
  logic signed [ OutW-1:0] x_im;
  logic                    second;
  logic                    rotate;
  logic signed [ OutW-1:0] sum_re;
  logic signed [ OutW-1:0] sum_im;
  logic signed [ OutW-1:0] diff_re;
  logic signed [ OutW-1:0] diff_im;
  logic signed [ OutW-1:0] push_re;
  logic signed [ OutW-1:0] push_im;
  logic signed [ OutW-1:0] next_re;
  logic signed [ OutW-1:0] next_im;
  logic                    next_valid;

  assign head_re    = line_re[Delay-1];
  assign head_im    = line_im[Delay-1];
  assign head_valid = line_valid[Delay-1];
  assign x_re       = OutW'(in_re);
  assign x_im       = OutW'(in_im);

  // BUTTERFLY
  // The first half of each 2 * Delay block fills the line and sends out the differences of
  // the block before. The second half adds to the line head and pushes the differences.
  assign second     = in_pos[HalfBit];
  if (RotateJ) begin : g_rotate
    assign rotate = in_pos[HalfBit+1];
  end else begin : g_plain
    assign rotate = 1'b0;
  end

  always_comb begin
    if (rotate) begin
      sum_re  = head_re + x_im;
      sum_im  = head_im - x_re;
      diff_re = head_re - x_im;
      diff_im = head_im + x_re;
    end else begin
      sum_re  = head_re + x_re;
      sum_im  = head_im + x_im;
      diff_re = head_re - x_re;
      diff_im = head_im - x_im;
    end
  end

  always_comb begin
    if (second) begin
      push_re    = diff_re;
      push_im    = diff_im;
      next_re    = sum_re;
      next_im    = sum_im;
      next_valid = in_valid;
    end else begin
      push_re    = x_re;
      push_im    = x_im;
      next_re    = head_re;
      next_im    = head_im;
      next_valid = head_valid;
    end
  end

  // DELAY LINE
  always_ff @(posedge clk) begin
    if (in_beat) begin
      line_re[0] <= push_re;
      line_im[0] <= push_im;
      for (int slot = 1; slot < Delay; slot++) begin
        line_re[slot] <= line_re[slot-1];
        line_im[slot] <= line_im[slot-1];
      end
    end
  end

  if (Delay > 1) begin : g_valid_line
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_valid <= '0;
      end else if (regs_dp_clear) begin
        line_valid <= '0;
      end else if (in_beat) begin
        line_valid <= {line_valid[Delay-2:0], in_valid};
      end
    end
  end else begin : g_valid_one
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_valid <= '0;
      end else if (regs_dp_clear) begin
        line_valid <= '0;
      end else if (in_beat) begin
        line_valid <= in_valid;
      end
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat  <= 1'b0;
      out_valid <= 1'b0;
      out_pos   <= '0;
    end else if (regs_dp_clear) begin
      out_beat  <= 1'b0;
      out_valid <= 1'b0;
      out_pos   <= '0;
    end else begin
      out_beat  <= in_beat;
      out_valid <= in_beat && next_valid;
      out_pos   <= in_pos - PosW'(Delay);
    end
  end

  always_ff @(posedge clk) begin
    if (in_beat) begin
      out_re <= next_re;
      out_im <= next_im;
    end
  end

endmodule
