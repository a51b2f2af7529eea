// One stream of the channel estimator: reconstruction, residual, complex MAC, LS taps and derotation.
module pyr_chanest_lane
  import pyr_pkg::*;
  import pyr_chanest_pkg::*;
(
    input  logic                      clk,
    input  logic                      ctl_lane_tap_clear,
    input  logic        [        8:1] ctl_lane_valid,
    input  logic        [MaxTaps-1:0] ctl_lane_train_s2,
    input  logic                      ctl_lane_refine_s2,
    input  op_e                       ctl_lane_op_s5,
    input  logic        [  TapsW-1:0] ctl_lane_tap_s5,
    input  logic signed [  PinvW-1:0] ctl_lane_pinv_s5,
    input  ch_iq_t                    ctl_lane_bcast_s5,
    input  ch_iq_t                    ctl_lane_rot_s5,
    input  logic                      ctl_lane_derot_s8,
    input  logic                      ctl_lane_first_s8,
    input  logic                      ctl_lane_round_s8,
    input  logic                      ctl_lane_dump_s9,
    input  logic                      ctl_lane_ls_write_s10,
    input  logic        [  TapsW-1:0] ctl_lane_tap_s10,
    input  logic                      ctl_lane_refine_s10,
    input  ch_iq_t                    ram_lane_sample_s1,
    output ch_iq_t                    lane_ctl_resid_s5,
    output logic signed [   AccW-1:0] lane_ctl_acc_re,
    output logic signed [   AccW-1:0] lane_ctl_acc_im,
    output ch_iq_t                    lane_ctl_derot_s9,
    output taps_t                     lane_ctl_taps
);

  // TAPS
  // The first fit is kept for the output, and the refinements fit their own taps.
  taps_t taps_q;
  taps_t refit_q;
  taps_t recon_taps;

  assign recon_taps = ctl_lane_refine_s2 ? refit_q : taps_q;

  // S1 SAMPLE
  ch_iq_t sample_s2;
  ch_iq_t sample_s3;
  ch_iq_t sample_s4;
  ch_iq_t sample_s5;

  always_ff @(posedge clk) begin
    if (ctl_lane_valid[1]) begin
      sample_s2 <= ram_lane_sample_s1;
    end
    if (ctl_lane_valid[2]) begin
      sample_s3 <= sample_s2;
    end
    if (ctl_lane_valid[3]) begin
      sample_s4 <= sample_s3;
    end
    if (ctl_lane_valid[4]) begin
      sample_s5 <= sample_s4;
    end
  end

  // S2 SIGNED TAPS AND PAIR SUMS
  logic signed [TermW-1:0] term_i   [MaxTaps];
  logic signed [TermW-1:0] term_q   [MaxTaps];
  logic signed [PartW-1:0] part_i_s3[      4];
  logic signed [PartW-1:0] part_q_s3[      4];

  always_comb begin
    for (int unsigned k = 0; k < MaxTaps; k++) begin
      term_i[k] = ctl_lane_train_s2[k] ? -TermW'(recon_taps[k].i) : TermW'(recon_taps[k].i);
      term_q[k] = ctl_lane_train_s2[k] ? -TermW'(recon_taps[k].q) : TermW'(recon_taps[k].q);
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_lane_valid[2]) begin
      part_i_s3[0] <= PartW'(term_i[0]) + PartW'(term_i[1]);
      part_i_s3[1] <= PartW'(term_i[2]) + PartW'(term_i[3]);
      part_i_s3[2] <= PartW'(term_i[4]) + PartW'(term_i[5]);
      part_i_s3[3] <= PartW'(term_i[6]);
      part_q_s3[0] <= PartW'(term_q[0]) + PartW'(term_q[1]);
      part_q_s3[1] <= PartW'(term_q[2]) + PartW'(term_q[3]);
      part_q_s3[2] <= PartW'(term_q[4]) + PartW'(term_q[5]);
      part_q_s3[3] <= PartW'(term_q[6]);
    end
  end

  // S3 RECONSTRUCTION
  logic signed [ReconW-1:0] recon_i_s4;
  logic signed [ReconW-1:0] recon_q_s4;

  always_ff @(posedge clk) begin
    if (ctl_lane_valid[3]) begin
      recon_i_s4 <= ReconW'(part_i_s3[0]) + ReconW'(part_i_s3[1]) + ReconW'(part_i_s3[2]) +
          ReconW'(part_i_s3[3]);
      recon_q_s4 <= ReconW'(part_q_s3[0]) + ReconW'(part_q_s3[1]) + ReconW'(part_q_s3[2]) +
          ReconW'(part_q_s3[3]);
    end
  end

  // S4 RESIDUAL
  ch_iq_t                  resid_s5;
  ch_iq_t                  recon_s5;
  logic signed [DiffW-1:0] diff_i;
  logic signed [DiffW-1:0] diff_q;

  assign diff_i = DiffW'(sample_s4.i) - DiffW'(recon_i_s4);
  assign diff_q = DiffW'(sample_s4.q) - DiffW'(recon_q_s4);

  always_ff @(posedge clk) begin
    if (ctl_lane_valid[4]) begin
      resid_s5.i <= sat_ch(SatInW'(diff_i));
      resid_s5.q <= sat_ch(SatInW'(diff_q));
      recon_s5.i <= sat_ch(SatInW'(recon_i_s4));
      recon_s5.q <= sat_ch(SatInW'(recon_q_s4));
    end
  end

  assign lane_ctl_resid_s5 = resid_s5;

  // S5 OPERANDS
  // Every op multiplies a by the conjugate of b.
  ch_iq_t operand_a;
  ch_iq_t operand_b;
  ch_iq_t operand_a_s6;
  ch_iq_t operand_b_s6;
  ch_iq_t tap_s5;

  always_comb begin
    tap_s5 = '0;
    for (int unsigned k = 0; k < MaxTaps; k++) begin
      if (ctl_lane_tap_s5 == TapsW'(k)) begin
        tap_s5 = taps_q[k];
      end
    end
  end

  always_comb begin
    unique case (ctl_lane_op_s5)
      OP_LS: begin
        operand_a   = sample_s5;
        operand_b.i = ctl_lane_pinv_s5;
        operand_b.q = '0;
      end
      OP_ENERGY: begin
        operand_a = tap_s5;
        operand_b = tap_s5;
      end
      OP_FREQ: begin
        operand_a = sample_s5;
        operand_b = recon_s5;
      end
      OP_DEROT: begin
        operand_a = sample_s5;
        operand_b = ctl_lane_rot_s5;
      end
      OP_RESID: begin
        operand_a = resid_s5;
        operand_b = resid_s5;
      end
      default: begin
        operand_a = ctl_lane_bcast_s5;
        operand_b = resid_s5;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (ctl_lane_valid[5]) begin
      operand_a_s6 <= operand_a;
      operand_b_s6 <= operand_b;
    end
  end

  // S6 PRODUCTS
  logic signed [ProdW-1:0] prod_ii_s7;
  logic signed [ProdW-1:0] prod_qq_s7;
  logic signed [ProdW-1:0] prod_qi_s7;
  logic signed [ProdW-1:0] prod_iq_s7;

  always_ff @(posedge clk) begin
    if (ctl_lane_valid[6]) begin
      prod_ii_s7 <= operand_a_s6.i * operand_b_s6.i;
      prod_qq_s7 <= operand_a_s6.q * operand_b_s6.q;
      prod_qi_s7 <= operand_a_s6.q * operand_b_s6.i;
      prod_iq_s7 <= operand_a_s6.i * operand_b_s6.q;
    end
  end

  // S7 COMPLEX SUM
  logic signed [CsumW-1:0] sum_re_s8;
  logic signed [CsumW-1:0] sum_im_s8;

  always_ff @(posedge clk) begin
    if (ctl_lane_valid[7]) begin
      sum_re_s8 <= CsumW'(prod_ii_s7) + CsumW'(prod_qq_s7);
      sum_im_s8 <= CsumW'(prod_qi_s7) - CsumW'(prod_iq_s7);
    end
  end

  // S8 DEROTATED SAMPLE
  // The rotation is cos and sin at 32767 full scale, so the product is rounded back by 2^15.
  localparam int unsigned RotShift = 15;
  localparam logic signed [CsumW-1:0] RotHalf = CsumW'(1) <<< (RotShift - 1);

  logic signed [CsumW-1:0] derot_re_wide;
  logic signed [CsumW-1:0] derot_im_wide;
  ch_iq_t                  derot_s9;

  assign derot_re_wide = (sum_re_s8 + RotHalf) >>> RotShift;
  assign derot_im_wide = (sum_im_s8 + RotHalf) >>> RotShift;

  always_ff @(posedge clk) begin
    if (ctl_lane_derot_s8) begin
      derot_s9.i <= sat_ch(SatInW'(derot_re_wide));
      derot_s9.q <= sat_ch(SatInW'(derot_im_wide));
    end
  end

  assign lane_ctl_derot_s9 = derot_s9;

  // S8 ACCUMULATE
  // The accumulator is split into two halves with the carry between them registered, so no
  // add is wider than HalfW + 1 bits. The carry of the last term is added in stage 9. An LS
  // sum starts from 2^14, so the sum of its last term is already rounded for the taps.
  localparam int unsigned HalfW = AccW / 2;
  localparam logic [HalfW-1:0] LsHalf = HalfW'(1) << (LsShift - 1);

  logic        [HalfW-1:0] sum_re_low;
  logic        [HalfW-1:0] sum_im_low;
  logic signed [HalfW-1:0] sum_re_high;
  logic signed [HalfW-1:0] sum_im_high;
  logic        [HalfW-1:0] start_low;
  logic        [  HalfW:0] acc_re_low_next;
  logic        [  HalfW:0] acc_im_low_next;
  logic        [HalfW-1:0] acc_re_low_q;
  logic        [HalfW-1:0] acc_im_low_q;
  logic signed [HalfW-1:0] acc_re_high_q;
  logic signed [HalfW-1:0] acc_im_high_q;
  logic                    carry_re_q;
  logic                    carry_im_q;

  assign sum_re_low = sum_re_s8[HalfW-1:0];
  assign sum_im_low = sum_im_s8[HalfW-1:0];
  assign sum_re_high = HalfW'(sum_re_s8 >>> HalfW);
  assign sum_im_high = HalfW'(sum_im_s8 >>> HalfW);
  assign start_low = ctl_lane_round_s8 ? LsHalf : '0;

  assign acc_re_low_next = {1'b0, sum_re_low} + {1'b0, ctl_lane_first_s8 ? start_low : acc_re_low_q};
  assign acc_im_low_next = {1'b0, sum_im_low} + {1'b0, ctl_lane_first_s8 ? start_low : acc_im_low_q};

  always_ff @(posedge clk) begin
    if (ctl_lane_valid[8]) begin
      acc_re_low_q <= acc_re_low_next[HalfW-1:0];
      acc_im_low_q <= acc_im_low_next[HalfW-1:0];
      carry_re_q   <= acc_re_low_next[HalfW];
      carry_im_q   <= acc_im_low_next[HalfW];
      if (ctl_lane_first_s8) begin
        acc_re_high_q <= sum_re_high;
        acc_im_high_q <= sum_im_high;
      end else begin
        acc_re_high_q <= acc_re_high_q + sum_re_high + HalfW'(carry_re_q);
        acc_im_high_q <= acc_im_high_q + sum_im_high + HalfW'(carry_im_q);
      end
    end
  end

  // S9 SUM
  logic signed [AccW-1:0] acc_re_s10;
  logic signed [AccW-1:0] acc_im_s10;

  always_ff @(posedge clk) begin
    if (ctl_lane_dump_s9) begin
      acc_re_s10 <= {acc_re_high_q + HalfW'(carry_re_q), acc_re_low_q};
      acc_im_s10 <= {acc_im_high_q + HalfW'(carry_im_q), acc_im_low_q};
    end
  end

  assign lane_ctl_acc_re = acc_re_s10;
  assign lane_ctl_acc_im = acc_im_s10;

  // S10 TAP WRITE
  logic signed [AccW-1:0] tap_i_wide;
  logic signed [AccW-1:0] tap_q_wide;

  assign tap_i_wide = acc_re_s10 >>> LsShift;
  assign tap_q_wide = acc_im_s10 >>> LsShift;

  always_ff @(posedge clk) begin
    if (ctl_lane_tap_clear) begin
      taps_q <= '0;
    end else if (ctl_lane_ls_write_s10 && !ctl_lane_refine_s10) begin
      taps_q[ctl_lane_tap_s10].i <= sat_ch(SatInW'(tap_i_wide));
      taps_q[ctl_lane_tap_s10].q <= sat_ch(SatInW'(tap_q_wide));
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_lane_tap_clear) begin
      refit_q <= '0;
    end else if (ctl_lane_ls_write_s10 && ctl_lane_refine_s10) begin
      refit_q[ctl_lane_tap_s10].i <= sat_ch(SatInW'(tap_i_wide));
      refit_q[ctl_lane_tap_s10].q <= sat_ch(SatInW'(tap_q_wide));
    end
  end

  assign lane_ctl_taps = taps_q;

endmodule
