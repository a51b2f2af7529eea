// 64-point radix-2^2 single-delay-feedback FFT, natural order in and bit-reversed order out.
module pyr_chan_fft
  import pyr_chan_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  regs_dp_clear,
    input  logic                  mac_fft_beat_s6,
    input  logic                  mac_fft_valid_s6,
    input  logic       [PosW-1:0] mac_fft_pos_s6,
    input  branch_iq_t            mac_fft_data_s6,
    output logic                  fft_reorder_valid,
    output logic       [PosW-1:0] fft_reorder_pos,
    output bin_iq_t               fft_reorder_data
);

  localparam int unsigned W0 = BranchW;
  localparam int unsigned W1 = W0 + 1;
  localparam int unsigned W2 = W0 + 2;
  localparam int unsigned W3 = W0 + 3;
  localparam int unsigned W4 = W0 + 4;
  localparam int unsigned W5 = W0 + 5;
  localparam int unsigned W6 = W0 + 6;

  // STAGE SIGNALS
  logic                   beat_1;
  logic                   valid_1;
  logic        [PosW-1:0] pos_1;
  logic signed [  W1-1:0] re_1;
  logic signed [  W1-1:0] im_1;
  logic                   beat_2;
  logic                   valid_2;
  logic        [PosW-1:0] pos_2;
  logic signed [  W2-1:0] re_2;
  logic signed [  W2-1:0] im_2;
  logic                   beat_t0;
  logic                   valid_t0;
  logic        [PosW-1:0] pos_t0;
  logic signed [  W2-1:0] re_t0;
  logic signed [  W2-1:0] im_t0;
  logic                   beat_3;
  logic                   valid_3;
  logic        [PosW-1:0] pos_3;
  logic signed [  W3-1:0] re_3;
  logic signed [  W3-1:0] im_3;
  logic                   beat_4;
  logic                   valid_4;
  logic        [PosW-1:0] pos_4;
  logic signed [  W4-1:0] re_4;
  logic signed [  W4-1:0] im_4;
  logic                   beat_t1;
  logic                   valid_t1;
  logic        [PosW-1:0] pos_t1;
  logic signed [  W4-1:0] re_t1;
  logic signed [  W4-1:0] im_t1;
  logic                   beat_5;
  logic                   valid_5;
  logic        [PosW-1:0] pos_5;
  logic signed [  W5-1:0] re_5;
  logic signed [  W5-1:0] im_5;
  logic                   beat_6;
  logic                   valid_6;
  logic        [PosW-1:0] pos_6;
  logic signed [  W6-1:0] re_6;
  logic signed [  W6-1:0] im_6;

  // FIRST LEVEL, 64 POINTS
  pyr_chan_fft_stage #(
      .InW    (W0),
      .Delay  (32),
      .RotateJ(1'b0)
  ) u_stage_1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_dp_clear(regs_dp_clear),
      .in_beat      (mac_fft_beat_s6),
      .in_valid     (mac_fft_valid_s6),
      .in_pos       (mac_fft_pos_s6),
      .in_re        (mac_fft_data_s6.i),
      .in_im        (mac_fft_data_s6.q),
      .out_beat     (beat_1),
      .out_valid    (valid_1),
      .out_pos      (pos_1),
      .out_re       (re_1),
      .out_im       (im_1)
  );

  pyr_chan_fft_stage #(
      .InW    (W1),
      .Delay  (16),
      .RotateJ(1'b1)
  ) u_stage_2 (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_dp_clear(regs_dp_clear),
      .in_beat      (beat_1),
      .in_valid     (valid_1),
      .in_pos       (pos_1),
      .in_re        (re_1),
      .in_im        (im_1),
      .out_beat     (beat_2),
      .out_valid    (valid_2),
      .out_pos      (pos_2),
      .out_re       (re_2),
      .out_im       (im_2)
  );

  pyr_chan_fft_twiddle #(
      .W    (W2),
      .Level(0)
  ) u_twiddle_0 (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_dp_clear(regs_dp_clear),
      .in_beat      (beat_2),
      .in_valid     (valid_2),
      .in_pos       (pos_2),
      .in_re        (re_2),
      .in_im        (im_2),
      .out_beat     (beat_t0),
      .out_valid    (valid_t0),
      .out_pos      (pos_t0),
      .out_re       (re_t0),
      .out_im       (im_t0)
  );

  // SECOND LEVEL, 16 POINTS
  pyr_chan_fft_stage #(
      .InW    (W2),
      .Delay  (8),
      .RotateJ(1'b0)
  ) u_stage_3 (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_dp_clear(regs_dp_clear),
      .in_beat      (beat_t0),
      .in_valid     (valid_t0),
      .in_pos       (pos_t0),
      .in_re        (re_t0),
      .in_im        (im_t0),
      .out_beat     (beat_3),
      .out_valid    (valid_3),
      .out_pos      (pos_3),
      .out_re       (re_3),
      .out_im       (im_3)
  );

  pyr_chan_fft_stage #(
      .InW    (W3),
      .Delay  (4),
      .RotateJ(1'b1)
  ) u_stage_4 (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_dp_clear(regs_dp_clear),
      .in_beat      (beat_3),
      .in_valid     (valid_3),
      .in_pos       (pos_3),
      .in_re        (re_3),
      .in_im        (im_3),
      .out_beat     (beat_4),
      .out_valid    (valid_4),
      .out_pos      (pos_4),
      .out_re       (re_4),
      .out_im       (im_4)
  );

  pyr_chan_fft_twiddle #(
      .W    (W4),
      .Level(1)
  ) u_twiddle_1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_dp_clear(regs_dp_clear),
      .in_beat      (beat_4),
      .in_valid     (valid_4),
      .in_pos       (pos_4),
      .in_re        (re_4),
      .in_im        (im_4),
      .out_beat     (beat_t1),
      .out_valid    (valid_t1),
      .out_pos      (pos_t1),
      .out_re       (re_t1),
      .out_im       (im_t1)
  );

  // THIRD LEVEL, 4 POINTS
  pyr_chan_fft_stage #(
      .InW    (W4),
      .Delay  (2),
      .RotateJ(1'b0)
  ) u_stage_5 (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_dp_clear(regs_dp_clear),
      .in_beat      (beat_t1),
      .in_valid     (valid_t1),
      .in_pos       (pos_t1),
      .in_re        (re_t1),
      .in_im        (im_t1),
      .out_beat     (beat_5),
      .out_valid    (valid_5),
      .out_pos      (pos_5),
      .out_re       (re_5),
      .out_im       (im_5)
  );

  pyr_chan_fft_stage #(
      .InW    (W5),
      .Delay  (1),
      .RotateJ(1'b1)
  ) u_stage_6 (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_dp_clear(regs_dp_clear),
      .in_beat      (beat_5),
      .in_valid     (valid_5),
      .in_pos       (pos_5),
      .in_re        (re_5),
      .in_im        (im_5),
      .out_beat     (beat_6),
      .out_valid    (valid_6),
      .out_pos      (pos_6),
      .out_re       (re_6),
      .out_im       (im_6)
  );

  // OUTPUT
  // Flush beats end here.
  logic unused_beat;

  assign unused_beat        = beat_6;
  assign fft_reorder_valid  = valid_6;
  assign fft_reorder_pos    = pos_6;
  assign fft_reorder_data.i = re_6;
  assign fft_reorder_data.q = im_6;

endmodule
