// Polyphase filter bank channelizer with per-carrier AGC for NumAnt antennas.
module pyr_channelizer
  import pyr_pkg::*;
  import pyr_chan_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                regs_dp_clear,
    input  logic                                regs_dp_drain,
    // antenna samples
    input  logic              [     NumAnt-1:0] ant_chan_valid,
    input  in_iq_t            [     NumAnt-1:0] ant_chan_data,
    output logic              [     NumAnt-1:0] chan_ant_ready,
    output logic              [     NumAnt-1:0] chan_regs_ant_full,
    output logic                                chan_regs_join_idle,
    // prototype
    input  logic                                regs_chan_proto_wr_en,
    input  logic              [ ProtoAddrW-1:0] regs_chan_proto_wr_addr,
    input  logic              [     ProtoW-1:0] regs_chan_proto_wr_data,
    input  logic              [ ProtoAddrW-1:0] regs_chan_proto_rd_addr,
    output logic              [     ProtoW-1:0] chan_regs_proto_rd_data,
    // settings and strobes
    input  carrier_settings_t [NumCarriers-1:0] regs_chan_settings,
    input  logic                                sched_chan_strobe_valid,
    input  guard_strobe_t                       sched_chan_strobe,
    // carrier words and the frames scanned
    output logic                                chan_nco_valid,
    output carrier_word_t                       chan_nco_word,
    output logic              [ BankFrameW-1:0] chan_sched_frame_count
);

  localparam int unsigned AntW = (NumAnt > 1) ? $clog2(NumAnt) : 1;
  localparam int unsigned HistAddrW = (NumAnt > 1) ? AntW + OffsetW : OffsetW;

  if (NumAnt != 1 && NumAnt != MaxAnt) begin : g_bad_ant
    $fatal(1, "pyr_channelizer: NumAnt must be 1 or 4");
  end

  // INPUT
  logic                fifo_seq_valid;
  logic                seq_fifo_pop;
  logic                join_fire;
  in_iq_t [NumAnt-1:0] fifo_seq_data;

  pyr_chan_in_fifo #(
      .NumAnt(NumAnt)
  ) u_in_fifo (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_dp_drain(regs_dp_drain),
      .in_valid     (ant_chan_valid),
      .in_ready     (chan_ant_ready),
      .in_data      (ant_chan_data),
      .in_full      (chan_regs_ant_full),
      .out_valid    (fifo_seq_valid),
      .out_pop      (seq_fifo_pop),
      .out_data     (fifo_seq_data),
      .join_idle    (chan_regs_join_idle)
  );

  // The join is watched by the bound checker.
  assign join_fire = fifo_seq_valid && seq_fifo_pop;

  // SEQUENCER
  logic                   seq_hist_wr_en;
  logic   [    BankW-1:0] seq_hist_wr_bank;
  logic   [HistAddrW-1:0] seq_hist_wr_addr;
  in_iq_t                 seq_hist_wr_data;
  logic                   seq_hist_rd_en;
  logic   [HistAddrW-1:0] seq_hist_rd_addr;
  logic   [    BankW-1:0] seq_hist_rd_base;
  logic                   seq_mac_beat_s0;
  logic                   seq_mac_valid_s0;
  logic   [     PosW-1:0] seq_mac_pos_s0;
  logic   [  OffsetW-1:0] seq_proto_branch_s0;

  pyr_chan_seq #(
      .NumAnt(NumAnt)
  ) u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_dp_clear      (regs_dp_clear),
      .fifo_seq_valid     (fifo_seq_valid),
      .fifo_seq_data      (fifo_seq_data),
      .seq_fifo_pop       (seq_fifo_pop),
      .seq_hist_wr_en     (seq_hist_wr_en),
      .seq_hist_wr_bank   (seq_hist_wr_bank),
      .seq_hist_wr_addr   (seq_hist_wr_addr),
      .seq_hist_wr_data   (seq_hist_wr_data),
      .seq_hist_rd_en     (seq_hist_rd_en),
      .seq_hist_rd_addr   (seq_hist_rd_addr),
      .seq_hist_rd_base   (seq_hist_rd_base),
      .seq_mac_beat_s0    (seq_mac_beat_s0),
      .seq_mac_valid_s0   (seq_mac_valid_s0),
      .seq_mac_pos_s0     (seq_mac_pos_s0),
      .seq_proto_branch_s0(seq_proto_branch_s0)
  );

  // HISTORY AND PROTOTYPE
  in_iq_t      [NumTaps-1:0] hist_mac_tap_s2;
  logic signed [ ProtoW-1:0] proto_mac_coef_s1[NumTaps];

  pyr_chan_history #(
      .NumAnt(NumAnt)
  ) u_history (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_dp_clear   (regs_dp_clear),
      .seq_hist_wr_en  (seq_hist_wr_en),
      .seq_hist_wr_bank(seq_hist_wr_bank),
      .seq_hist_wr_addr(seq_hist_wr_addr),
      .seq_hist_wr_data(seq_hist_wr_data),
      .seq_hist_rd_en  (seq_hist_rd_en),
      .seq_hist_rd_addr(seq_hist_rd_addr),
      .seq_hist_rd_base(seq_hist_rd_base),
      .hist_mac_tap_s2 (hist_mac_tap_s2)
  );

  pyr_chan_proto u_proto (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_chan_proto_wr_en  (regs_chan_proto_wr_en),
      .regs_chan_proto_wr_addr(regs_chan_proto_wr_addr),
      .regs_chan_proto_wr_data(regs_chan_proto_wr_data),
      .regs_chan_proto_rd_addr(regs_chan_proto_rd_addr),
      .chan_regs_proto_rd_data(chan_regs_proto_rd_data),
      .seq_mac_beat_s0        (seq_mac_beat_s0),
      .seq_proto_branch_s0    (seq_proto_branch_s0),
      .proto_mac_coef_s1      (proto_mac_coef_s1)
  );

  // FILTER
  logic                  mac_fft_beat_s6;
  logic                  mac_fft_valid_s6;
  logic       [PosW-1:0] mac_fft_pos_s6;
  branch_iq_t            mac_fft_data_s6;

  pyr_chan_mac u_mac (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_dp_clear    (regs_dp_clear),
      .seq_mac_beat_s0  (seq_mac_beat_s0),
      .seq_mac_valid_s0 (seq_mac_valid_s0),
      .seq_mac_pos_s0   (seq_mac_pos_s0),
      .proto_mac_coef_s1(proto_mac_coef_s1),
      .hist_mac_tap_s2  (hist_mac_tap_s2),
      .mac_fft_beat_s6  (mac_fft_beat_s6),
      .mac_fft_valid_s6 (mac_fft_valid_s6),
      .mac_fft_pos_s6   (mac_fft_pos_s6),
      .mac_fft_data_s6  (mac_fft_data_s6)
  );

  // FFT
  logic               fft_reorder_valid;
  logic    [PosW-1:0] fft_reorder_pos;
  bin_iq_t            fft_reorder_data;

  pyr_chan_fft u_fft (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_dp_clear    (regs_dp_clear),
      .mac_fft_beat_s6  (mac_fft_beat_s6),
      .mac_fft_valid_s6 (mac_fft_valid_s6),
      .mac_fft_pos_s6   (mac_fft_pos_s6),
      .mac_fft_data_s6  (mac_fft_data_s6),
      .fft_reorder_valid(fft_reorder_valid),
      .fft_reorder_pos  (fft_reorder_pos),
      .fft_reorder_data (fft_reorder_data)
  );

  // REORDER AND AGC
  pyr_chan_reorder #(
      .NumAnt(NumAnt)
  ) u_reorder (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_dp_clear          (regs_dp_clear),
      .fft_reorder_valid      (fft_reorder_valid),
      .fft_reorder_pos        (fft_reorder_pos),
      .fft_reorder_data       (fft_reorder_data),
      .regs_chan_settings     (regs_chan_settings),
      .sched_chan_strobe_valid(sched_chan_strobe_valid),
      .sched_chan_strobe      (sched_chan_strobe),
      .chan_nco_valid         (chan_nco_valid),
      .chan_nco_word          (chan_nco_word),
      .chan_sched_frame_count (chan_sched_frame_count)
  );

endmodule
