// Receiver core: front end, scheduler, back-end chain, output and registers.
module pyr_rx_core
  import pyr_pkg::*;
#(
    parameter int unsigned NumAnt      = 1,
    parameter bit          HasCombiner = 1'b0,
    parameter bit          HasDma      = 1'b0
) (
    input  logic                clk,
    input  logic                rst_n,
    output logic                irq,
    // ANTENNA STREAMS
    input  logic   [NumAnt-1:0] s_axis_ant_tvalid,
    output logic   [NumAnt-1:0] s_axis_ant_tready,
    input  in_iq_t [NumAnt-1:0] s_axis_ant_tdata,
    // REGISTER BUS
    input  logic                s_axil_awvalid,
    output logic                s_axil_awready,
    input  logic   [      15:0] s_axil_awaddr,
    input  logic   [       2:0] s_axil_awprot,
    input  logic                s_axil_wvalid,
    output logic                s_axil_wready,
    input  logic   [      31:0] s_axil_wdata,
    input  logic   [       3:0] s_axil_wstrb,
    output logic                s_axil_bvalid,
    input  logic                s_axil_bready,
    output logic   [       1:0] s_axil_bresp,
    input  logic                s_axil_arvalid,
    output logic                s_axil_arready,
    input  logic   [      15:0] s_axil_araddr,
    input  logic   [       2:0] s_axil_arprot,
    output logic                s_axil_rvalid,
    input  logic                s_axil_rready,
    output logic   [      31:0] s_axil_rdata,
    output logic   [       1:0] s_axil_rresp,
    // RECORD STREAM (MON1)
    output logic                m_axis_rec_tvalid,
    input  logic                m_axis_rec_tready,
    output logic   [      63:0] m_axis_rec_tdata,
    output logic   [       7:0] m_axis_rec_tkeep,
    output logic                m_axis_rec_tlast,
    // RECORD DMA (MON4)
    output logic   [       3:0] m_axi_awid,
    output logic   [      63:0] m_axi_awaddr,
    output logic   [       7:0] m_axi_awlen,
    output logic   [       2:0] m_axi_awsize,
    output logic   [       1:0] m_axi_awburst,
    output logic   [       3:0] m_axi_awcache,
    output logic   [       2:0] m_axi_awprot,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic   [     127:0] m_axi_wdata,
    output logic   [      15:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    input  logic   [       3:0] m_axi_bid,
    input  logic   [       1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready
);

  if ((NumAnt != 1) && (NumAnt != 4)) begin : g_bad_antennas
    $fatal(1, "pyr_rx_core: NumAnt must be 1 or 4");
  end

  // REGISTERS
  global_config_t                                                         regs_cfg;
  carrier_settings_t [NumCarriers-1:0]                                    regs_shadow;
  carrier_settings_t [NumCarriers-1:0]                                    regs_active;
  logic              [NumCarriers-1:0]                                    regs_sched_commit_pending;
  logic              [            1:0][      NumTsc-1:0][MidambleLen-1:0] regs_midambles;
  logic              [            1:0][LayoutFields-1:0][            7:0] regs_layout;
  logic              [            1:0][   MaxStates-1:0][            2:0] regs_labels;
  logic                                                                   regs_dp_drain;
  logic                                                                   regs_dp_clear;
  logic              [     NumAnt-1:0]                                    chan_regs_ant_full;
  logic                                                                   chan_regs_join_idle;
  logic                                                                   regs_chan_proto_wr_en;
  logic              [ ProtoAddrW-1:0]                                    regs_chan_proto_wr_addr;
  logic              [     ProtoW-1:0]                                    regs_chan_proto_wr_data;
  logic              [ ProtoAddrW-1:0]                                    regs_chan_proto_rd_addr;
  logic              [     ProtoW-1:0]                                    chan_regs_proto_rd_data;
  logic              [      PinvW-1:0]                                    regs_est_pinv_rd_data;
  logic              [            1:0][       TapsW-1:0]                  regs_num_taps;

  assign regs_num_taps[0] = regs_cfg.num_taps_bank0;
  assign regs_num_taps[1] = regs_cfg.num_taps_bank1;

  // FRONT END
  logic                                                 chan_nco_valid;
  carrier_word_t                                        chan_nco_word;
  logic             [ BankFrameW-1:0]                   chan_sched_frame_count;
  logic                                                 nco_resamp_valid;
  carrier_word_t                                        nco_resamp_word;
  logic             [NumCarriers-1:0][        NcoW-1:0] nco_freq_now;
  logic                                                 nco_regs_late;
  logic                                                 resamp_sched_valid;
  carrier_word_t                                        resamp_sched_word;
  logic                                                 resamp_regs_late;

  // SCHEDULER
  logic                                                 sched_regs_commit_take;
  logic             [   CarrierW-1:0]                   sched_regs_commit_carrier;
  logic                                                 sched_regs_bank_acquire;
  logic                                                 sched_regs_bank_acquire_bank;
  logic             [NumCarriers-1:0][FrameW+SlotW-1:0] sched_regs_frame_now;
  logic                                                 sched_regs_drop;
  logic                                                 sched_regs_clip;
  logic                                                 sched_regs_suppress;
  logic                                                 sched_regs_stall;
  logic                                                 sched_regs_stalled;
  logic                                                 sched_chan_strobe_valid;
  guard_strobe_t                                        sched_chan_strobe;
  logic                                                 sched_nco_strobe_valid;
  guard_strobe_t                                        sched_nco_strobe;
  logic                                                 sched_resamp_strobe_valid;
  guard_strobe_t                                        sched_resamp_strobe;
  logic                                                 sched_sync_job_valid;
  logic                                                 sched_sync_job_ready;
  job_desc_t                                            sched_sync_job_desc;

  // BURST MEMORY CLIENTS
  logic                                                 sync_bmem_rd_valid;
  logic                                                 sync_bmem_rd_ready;
  bmem_read_t                                           sync_bmem_rd_req;
  logic                                                 bmem_sync_rd_valid;
  ant_iq_t                                              bmem_sync_rd_data;
  logic                                                 est_bmem_rd_valid;
  logic                                                 est_bmem_rd_ready;
  bmem_read_t                                           est_bmem_rd_req;
  logic                                                 bmem_est_rd_valid;
  ant_iq_t                                              bmem_est_rd_data;
  logic                                                 load_bmem_rd_valid;
  logic                                                 load_bmem_rd_ready;
  bmem_read_t                                           load_bmem_rd_req;
  logic                                                 bmem_load_rd_valid;
  ant_iq_t                                              bmem_load_rd_data;
  logic                                                 sync_est_release_valid;
  region_t                                              sync_est_release_region;
  logic                                                 est_sched_release_valid;
  region_t                                              est_sched_release_region;
  logic                                                 load_sched_release_valid;
  region_t                                              load_sched_release_region;

  // BACK-END CHAIN
  logic                                                 sync_est_job_valid;
  logic                                                 sync_est_job_ready;
  job_desc_t                                            sync_est_job_desc;
  sync_result_t                                         sync_est_job_result;
  logic             [    StartsW-1:0]                   sync_est_job_starts;
  logic                                                 sync_resamp_timing_valid;
  timing_estimate_t                                     sync_resamp_timing;
  logic                                                 est_regs_pinv_rd_en;
  logic             [  PinvAddrW-1:0]                   est_regs_pinv_rd_addr;
  logic                                                 est_load_job_valid;
  logic                                                 est_load_job_ready;
  job_desc_t                                            est_load_job_desc;
  sync_result_t                                         est_load_job_sync;
  chan_result_t                                         est_load_job_chan;
  logic                                                 est_nco_freq_valid;
  freq_estimate_t                                       est_nco_freq;
  logic                                                 est_resamp_timing_valid;
  timing_estimate_t                                     est_resamp_timing;
  logic                                                 buf_load_free;
  logic                                                 load_buf_wr_en;
  logic             [       ZAddrW:0]                   load_buf_wr_addr;
  ch_iq_t           [     NumAnt-1:0]                   load_buf_wr_data;
  logic                                                 load_buf_job_valid;
  logic                                                 buf_load_job_ready;
  job_desc_t                                            load_buf_job_desc;
  sync_result_t                                         load_buf_job_sync;
  chan_result_t                                         load_buf_job_chan;
  logic                                                 sel_pre_free;
  logic                                                 sel_pre_wr_en;
  logic             [     ZAddrW-1:0]                   sel_pre_wr_addr;
  ch_iq_t                                               sel_pre_wr_data;
  logic                                                 sel_pre_job_valid;
  logic                                                 sel_pre_job_ready;
  job_desc_t                                            sel_pre_job_desc;
  sync_result_t                                         sel_pre_job_sync;
  burst_meas_t                                          sel_pre_job_meas;
  comb_result_t                                         sel_pre_job_comb;
  logic                                                 pre_eq_free;
  logic                                                 pre_eq_wr_en;
  logic             [     ZAddrW-1:0]                   pre_eq_wr_addr;
  ch_iq_t                                               pre_eq_wr_data;
  logic                                                 pre_eq_job_valid;
  logic                                                 pre_eq_job_ready;
  job_desc_t                                            pre_eq_job_desc;
  sync_result_t                                         pre_eq_job_sync;
  burst_meas_t                                          pre_eq_job_meas;
  pre_result_t                                          pre_eq_job_pre;
  logic                                                 eq_demap_job_valid;
  logic                                                 eq_demap_job_ready;
  job_desc_t                                            eq_demap_job_desc;
  sync_result_t                                         eq_demap_job_sync;
  burst_meas_t                                          eq_demap_job_meas;
  logic             [    Sigma2W-1:0]                   eq_demap_job_sigma2;
  logic                                                 eq_demap_sym_valid;
  logic                                                 eq_demap_sym_ready;
  eq_symbol_t                                           eq_demap_sym;
  logic                                                 eq_demap_sym_last;
  logic                                                 demap_out_rec_valid;
  logic                                                 demap_out_rec_ready;
  rec_word_t                                            demap_out_rec_word;
  logic                                                 demap_regs_record;
  logic                                                 demap_regs_bank_release;
  logic                                                 demap_regs_bank_release_bank;
  logic                                                 out_regs_idle;

  logic             [   NumRings-1:0][            16:0] dma_regs_ring_head;
  logic             [   NumRings-1:0]                   dma_regs_ring_stopped;
  logic             [   NumRings-1:0]                   dma_regs_ring_full_now;
  logic             [   NumRings-1:0][            31:0] dma_regs_ring_drops;
  logic                                                 dma_regs_ring_full;
  logic                                                 dma_regs_error;

  // REGISTER BLOCK
  logic             [   NumRings-1:0][            63:0] regs_dma_ring_base;
  logic             [   NumRings-1:0][             4:0] regs_dma_ring_log2;
  logic             [   NumRings-1:0]                   regs_dma_ring_enable;
  logic             [   NumRings-1:0][            16:0] regs_dma_ring_tail;
  logic             [   NumRings-1:0]                   regs_dma_ring_clear_error;

  pyr_regs #(
      .NumAnt     (NumAnt),
      .HasCombiner(HasCombiner),
      .HasDma     (HasDma)
  ) u_regs (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .s_axil_awvalid              (s_axil_awvalid),
      .s_axil_awready              (s_axil_awready),
      .s_axil_awaddr               (s_axil_awaddr),
      .s_axil_awprot               (s_axil_awprot),
      .s_axil_wvalid               (s_axil_wvalid),
      .s_axil_wready               (s_axil_wready),
      .s_axil_wdata                (s_axil_wdata),
      .s_axil_wstrb                (s_axil_wstrb),
      .s_axil_bvalid               (s_axil_bvalid),
      .s_axil_bready               (s_axil_bready),
      .s_axil_bresp                (s_axil_bresp),
      .s_axil_arvalid              (s_axil_arvalid),
      .s_axil_arready              (s_axil_arready),
      .s_axil_araddr               (s_axil_araddr),
      .s_axil_arprot               (s_axil_arprot),
      .s_axil_rvalid               (s_axil_rvalid),
      .s_axil_rready               (s_axil_rready),
      .s_axil_rdata                (s_axil_rdata),
      .s_axil_rresp                (s_axil_rresp),
      .irq                         (irq),
      .regs_cfg                    (regs_cfg),
      .regs_shadow                 (regs_shadow),
      .regs_active                 (regs_active),
      .regs_sched_commit_pending   (regs_sched_commit_pending),
      .sched_regs_commit_take      (sched_regs_commit_take),
      .sched_regs_commit_carrier   (sched_regs_commit_carrier),
      .regs_midambles              (regs_midambles),
      .regs_layout                 (regs_layout),
      .regs_labels                 (regs_labels),
      .est_regs_pinv_rd_en         (est_regs_pinv_rd_en),
      .est_regs_pinv_rd_addr       (est_regs_pinv_rd_addr),
      .regs_est_pinv_rd_data       (regs_est_pinv_rd_data),
      .sched_regs_bank_acquire     (sched_regs_bank_acquire),
      .sched_regs_bank_acquire_bank(sched_regs_bank_acquire_bank),
      .demap_regs_bank_release     (demap_regs_bank_release),
      .demap_regs_bank_release_bank(demap_regs_bank_release_bank),
      .regs_chan_proto_wr_en       (regs_chan_proto_wr_en),
      .regs_chan_proto_wr_addr     (regs_chan_proto_wr_addr),
      .regs_chan_proto_wr_data     (regs_chan_proto_wr_data),
      .regs_chan_proto_rd_addr     (regs_chan_proto_rd_addr),
      .chan_regs_proto_rd_data     (chan_regs_proto_rd_data),
      .sched_regs_frame_now        (sched_regs_frame_now),
      .nco_regs_freq_now           (nco_freq_now),
      .sched_regs_drop             (sched_regs_drop),
      .sched_regs_clip             (sched_regs_clip),
      .sched_regs_suppress         (sched_regs_suppress),
      .sched_regs_stall            (sched_regs_stall),
      .sched_regs_stalled          (sched_regs_stalled),
      .nco_regs_late               (nco_regs_late),
      .resamp_regs_late            (resamp_regs_late),
      .demap_regs_record           (demap_regs_record),
      .dma_regs_ring_full          (dma_regs_ring_full),
      .dma_regs_error              (dma_regs_error),
      .regs_dma_ring_base          (regs_dma_ring_base),
      .regs_dma_ring_log2          (regs_dma_ring_log2),
      .regs_dma_ring_enable        (regs_dma_ring_enable),
      .regs_dma_ring_tail          (regs_dma_ring_tail),
      .regs_dma_ring_clear_error   (regs_dma_ring_clear_error),
      .dma_regs_ring_head          (dma_regs_ring_head),
      .dma_regs_ring_stopped       (dma_regs_ring_stopped),
      .dma_regs_ring_full_now      (dma_regs_ring_full_now),
      .dma_regs_ring_drops         (dma_regs_ring_drops),
      .regs_dp_drain               (regs_dp_drain),
      .regs_dp_clear               (regs_dp_clear),
      .out_regs_idle               (out_regs_idle),
      .chan_regs_join_idle         (chan_regs_join_idle),
      .chan_regs_ant_full          (chan_regs_ant_full)
  );

  // CHANNELIZER
  pyr_channelizer #(
      .NumAnt(NumAnt)
  ) u_channelizer (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_dp_clear          (regs_dp_clear),
      .regs_dp_drain          (regs_dp_drain),
      .ant_chan_valid         (s_axis_ant_tvalid),
      .ant_chan_data          (s_axis_ant_tdata),
      .chan_ant_ready         (s_axis_ant_tready),
      .chan_regs_ant_full     (chan_regs_ant_full),
      .chan_regs_join_idle    (chan_regs_join_idle),
      .regs_chan_proto_wr_en  (regs_chan_proto_wr_en),
      .regs_chan_proto_wr_addr(regs_chan_proto_wr_addr),
      .regs_chan_proto_wr_data(regs_chan_proto_wr_data),
      .regs_chan_proto_rd_addr(regs_chan_proto_rd_addr),
      .chan_regs_proto_rd_data(chan_regs_proto_rd_data),
      .regs_chan_settings     (regs_active),
      .sched_chan_strobe_valid(sched_chan_strobe_valid),
      .sched_chan_strobe      (sched_chan_strobe),
      .chan_nco_valid         (chan_nco_valid),
      .chan_nco_word          (chan_nco_word),
      .chan_sched_frame_count (chan_sched_frame_count)
  );

  // CARRIER RECOVERY
  pyr_nco #(
      .NumAnt(NumAnt)
  ) u_nco (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_dp_clear         (regs_dp_clear),
      .regs_nco_settings     (regs_active),
      .chan_nco_valid        (chan_nco_valid),
      .chan_nco_word         (chan_nco_word),
      .sched_nco_strobe_valid(sched_nco_strobe_valid),
      .sched_nco_strobe      (sched_nco_strobe),
      .est_nco_freq_valid    (est_nco_freq_valid),
      .est_nco_freq          (est_nco_freq),
      .nco_resamp_valid      (nco_resamp_valid),
      .nco_resamp_word       (nco_resamp_word),
      .nco_freq_now          (nco_freq_now),
      .nco_regs_late         (nco_regs_late)
  );

  // TIMING RECOVERY
  pyr_resampler #(
      .NumAnt(NumAnt)
  ) u_resampler (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_dp_clear            (regs_dp_clear),
      .regs_resamp_config       (regs_cfg),
      .nco_resamp_valid         (nco_resamp_valid),
      .nco_resamp_word          (nco_resamp_word),
      .sched_resamp_strobe_valid(sched_resamp_strobe_valid),
      .sched_resamp_strobe      (sched_resamp_strobe),
      .sync_resamp_timing_valid (est_resamp_timing_valid),
      .sync_resamp_timing       (est_resamp_timing),
      .resamp_sched_valid       (resamp_sched_valid),
      .resamp_sched_word        (resamp_sched_word),
      .resamp_regs_late         (resamp_regs_late)
  );

  // SCHEDULER AND BURST MEMORY
  pyr_scheduler #(
      .NumAnt(NumAnt)
  ) u_scheduler (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_dp_clear               (regs_dp_clear),
      .regs_dp_drain               (regs_dp_drain),
      .resamp_sched_valid          (resamp_sched_valid),
      .resamp_sched_word           (resamp_sched_word),
      .chan_sched_frame_count      (chan_sched_frame_count),
      .nco_sched_freq_now          (nco_freq_now),
      .regs_sched_cfg              (regs_cfg),
      .regs_sched_active           (regs_active),
      .regs_sched_shadow           (regs_shadow),
      .regs_sched_commit_pending   (regs_sched_commit_pending),
      .sched_regs_commit_take      (sched_regs_commit_take),
      .sched_regs_commit_carrier   (sched_regs_commit_carrier),
      .sched_regs_bank_acquire     (sched_regs_bank_acquire),
      .sched_regs_bank_acquire_bank(sched_regs_bank_acquire_bank),
      .sched_regs_frame_now        (sched_regs_frame_now),
      .sched_regs_drop             (sched_regs_drop),
      .sched_regs_clip             (sched_regs_clip),
      .sched_regs_suppress         (sched_regs_suppress),
      .sched_regs_stall            (sched_regs_stall),
      .sched_regs_stalled          (sched_regs_stalled),
      .sched_chan_strobe_valid     (sched_chan_strobe_valid),
      .sched_chan_strobe           (sched_chan_strobe),
      .sched_nco_strobe_valid      (sched_nco_strobe_valid),
      .sched_nco_strobe            (sched_nco_strobe),
      .sched_resamp_strobe_valid   (sched_resamp_strobe_valid),
      .sched_resamp_strobe         (sched_resamp_strobe),
      .sched_sync_job_valid        (sched_sync_job_valid),
      .sched_sync_job_ready        (sched_sync_job_ready),
      .sched_sync_job_desc         (sched_sync_job_desc),
      .sync_sched_release_valid    (est_sched_release_valid),
      .sync_sched_release_region   (est_sched_release_region),
      .load_sched_release_valid    (load_sched_release_valid),
      .load_sched_release_region   (load_sched_release_region),
      .sync_bmem_rd_valid          (sync_bmem_rd_valid),
      .sync_bmem_rd_ready          (sync_bmem_rd_ready),
      .sync_bmem_rd_req            (sync_bmem_rd_req),
      .bmem_sync_rd_valid          (bmem_sync_rd_valid),
      .bmem_sync_rd_data           (bmem_sync_rd_data),
      .est_bmem_rd_valid           (est_bmem_rd_valid),
      .est_bmem_rd_ready           (est_bmem_rd_ready),
      .est_bmem_rd_req             (est_bmem_rd_req),
      .bmem_est_rd_valid           (bmem_est_rd_valid),
      .bmem_est_rd_data            (bmem_est_rd_data),
      .load_bmem_rd_valid          (load_bmem_rd_valid),
      .load_bmem_rd_ready          (load_bmem_rd_ready),
      .load_bmem_rd_req            (load_bmem_rd_req),
      .bmem_load_rd_valid          (bmem_load_rd_valid),
      .bmem_load_rd_data           (bmem_load_rd_data)
  );

  // SYNC AND DETECTION
  pyr_sync #(
      .NumAnt(NumAnt)
  ) u_sync (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_dp_clear           (regs_dp_clear),
      .regs_sync_cfg           (regs_cfg),
      .regs_sync_midambles     (regs_midambles),
      .regs_sync_layout        (regs_layout),
      .regs_sync_num_taps      (regs_num_taps),
      .sched_sync_job_valid    (sched_sync_job_valid),
      .sched_sync_job_ready    (sched_sync_job_ready),
      .sched_sync_job_desc     (sched_sync_job_desc),
      .sync_bmem_rd_valid      (sync_bmem_rd_valid),
      .sync_bmem_rd_ready      (sync_bmem_rd_ready),
      .sync_bmem_rd_req        (sync_bmem_rd_req),
      .bmem_sync_rd_valid      (bmem_sync_rd_valid),
      .bmem_sync_rd_data       (bmem_sync_rd_data),
      .sync_est_job_valid      (sync_est_job_valid),
      .sync_est_job_ready      (sync_est_job_ready),
      .sync_est_job_desc       (sync_est_job_desc),
      .sync_est_job_result     (sync_est_job_result),
      .sync_est_job_starts     (sync_est_job_starts),
      .sync_est_release_valid  (sync_est_release_valid),
      .sync_est_release_region (sync_est_release_region),
      .sync_resamp_timing_valid(sync_resamp_timing_valid),
      .sync_resamp_timing      (sync_resamp_timing)
  );

  // CHANNEL ESTIMATOR
  pyr_chanest #(
      .NumAnt(NumAnt)
  ) u_chanest (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_dp_clear           (regs_dp_clear),
      .regs_est_cfg            (regs_cfg),
      .regs_est_midambles      (regs_midambles),
      .est_regs_pinv_rd_en     (est_regs_pinv_rd_en),
      .est_regs_pinv_rd_addr   (est_regs_pinv_rd_addr),
      .regs_est_pinv_rd_data   (regs_est_pinv_rd_data),
      .sync_est_job_valid      (sync_est_job_valid),
      .sync_est_job_ready      (sync_est_job_ready),
      .sync_est_job_desc       (sync_est_job_desc),
      .sync_est_job_sync       (sync_est_job_result),
      .sync_est_job_starts     (sync_est_job_starts),
      .est_bmem_rd_valid       (est_bmem_rd_valid),
      .est_bmem_rd_ready       (est_bmem_rd_ready),
      .est_bmem_rd_req         (est_bmem_rd_req),
      .bmem_est_rd_valid       (bmem_est_rd_valid),
      .bmem_est_rd_data        (bmem_est_rd_data),
      .est_load_job_valid      (est_load_job_valid),
      .est_load_job_ready      (est_load_job_ready),
      .est_load_job_desc       (est_load_job_desc),
      .est_load_job_sync       (est_load_job_sync),
      .est_load_job_chan       (est_load_job_chan),
      .est_nco_freq_valid      (est_nco_freq_valid),
      .est_nco_freq            (est_nco_freq),
      .sync_est_release_valid  (sync_est_release_valid),
      .sync_est_release_region (sync_est_release_region),
      .est_sched_release_valid (est_sched_release_valid),
      .est_sched_release_region(est_sched_release_region)
  );

  // TIMING LOOP ESTIMATE
  // The timing of a burst goes to the resampler with its frequency estimate, so that both
  // loops pass the channel estimator's quality and presence gates. The estimator holds the
  // job's sync result until the job leaves it, which is after the frequency pulse.
  assign est_resamp_timing_valid   = est_nco_freq_valid;
  assign est_resamp_timing.carrier = est_nco_freq.carrier;
  assign est_resamp_timing.frame   = est_nco_freq.frame;
  assign est_resamp_timing.slot    = est_nco_freq.slot;
  assign est_resamp_timing.error   = est_load_job_sync.timing;

  logic unused_sync_timing;
  assign unused_sync_timing = ^{sync_resamp_timing_valid, sync_resamp_timing};

  // BURST LOADER
  pyr_burst_loader #(
      .NumAnt(NumAnt)
  ) u_loader (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_dp_clear            (regs_dp_clear),
      .regs_load_layout         (regs_layout),
      .est_load_job_valid       (est_load_job_valid),
      .est_load_job_ready       (est_load_job_ready),
      .est_load_job_desc        (est_load_job_desc),
      .est_load_job_sync        (est_load_job_sync),
      .est_load_job_chan        (est_load_job_chan),
      .load_bmem_rd_valid       (load_bmem_rd_valid),
      .load_bmem_rd_ready       (load_bmem_rd_ready),
      .load_bmem_rd_req         (load_bmem_rd_req),
      .bmem_load_rd_valid       (bmem_load_rd_valid),
      .bmem_load_rd_data        (bmem_load_rd_data),
      .load_sched_release_valid (load_sched_release_valid),
      .load_sched_release_region(load_sched_release_region),
      .buf_load_free            (buf_load_free),
      .load_buf_wr_en           (load_buf_wr_en),
      .load_buf_wr_addr         (load_buf_wr_addr),
      .load_buf_wr_data         (load_buf_wr_data),
      .load_buf_job_valid       (load_buf_job_valid),
      .buf_load_job_ready       (buf_load_job_ready),
      .load_buf_job_desc        (load_buf_job_desc),
      .load_buf_job_sync        (load_buf_job_sync),
      .load_buf_job_chan        (load_buf_job_chan)
  );

  // COMBINER OR SELECTOR
  // The sel_pre_* nets carry the combiner's output in MON4.
  if (HasCombiner) begin : g_combiner
    pyr_combiner #(
        .NumAnt(NumAnt)
    ) u_combiner (
        .clk                (clk),
        .rst_n              (rst_n),
        .regs_dp_clear      (regs_dp_clear),
        .regs_comb_cfg      (regs_cfg),
        .regs_comb_layout   (regs_layout),
        .regs_comb_midambles(regs_midambles),
        .buf_load_free      (buf_load_free),
        .load_buf_wr_en     (load_buf_wr_en),
        .load_buf_wr_addr   (load_buf_wr_addr),
        .load_buf_wr_data   (load_buf_wr_data),
        .load_buf_job_valid (load_buf_job_valid),
        .buf_load_job_ready (buf_load_job_ready),
        .load_buf_job_desc  (load_buf_job_desc),
        .load_buf_job_sync  (load_buf_job_sync),
        .load_buf_job_chan  (load_buf_job_chan),
        .comb_pre_free      (sel_pre_free),
        .comb_pre_wr_en     (sel_pre_wr_en),
        .comb_pre_wr_addr   (sel_pre_wr_addr),
        .comb_pre_wr_data   (sel_pre_wr_data),
        .comb_pre_job_valid (sel_pre_job_valid),
        .comb_pre_job_ready (sel_pre_job_ready),
        .comb_pre_job_desc  (sel_pre_job_desc),
        .comb_pre_job_sync  (sel_pre_job_sync),
        .comb_pre_job_meas  (sel_pre_job_meas),
        .comb_pre_job_comb  (sel_pre_job_comb)
    );
  end else begin : g_selector
    pyr_selector #(
        .NumAnt(NumAnt)
    ) u_selector (
        .clk               (clk),
        .rst_n             (rst_n),
        .regs_dp_clear     (regs_dp_clear),
        .regs_sel_cfg      (regs_cfg),
        .buf_load_free     (buf_load_free),
        .load_buf_wr_en    (load_buf_wr_en),
        .load_buf_wr_addr  (load_buf_wr_addr),
        .load_buf_wr_data  (load_buf_wr_data),
        .load_buf_job_valid(load_buf_job_valid),
        .buf_load_job_ready(buf_load_job_ready),
        .load_buf_job_desc (load_buf_job_desc),
        .load_buf_job_sync (load_buf_job_sync),
        .load_buf_job_chan (load_buf_job_chan),
        .sel_pre_free      (sel_pre_free),
        .sel_pre_wr_en     (sel_pre_wr_en),
        .sel_pre_wr_addr   (sel_pre_wr_addr),
        .sel_pre_wr_data   (sel_pre_wr_data),
        .sel_pre_job_valid (sel_pre_job_valid),
        .sel_pre_job_ready (sel_pre_job_ready),
        .sel_pre_job_desc  (sel_pre_job_desc),
        .sel_pre_job_sync  (sel_pre_job_sync),
        .sel_pre_job_meas  (sel_pre_job_meas),
        .sel_pre_job_comb  (sel_pre_job_comb)
    );
  end

  // PREFILTER
  pyr_prefilter u_prefilter (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_dp_clear    (regs_dp_clear),
      .regs_pre_layout  (regs_layout),
      .sel_pre_free     (sel_pre_free),
      .sel_pre_wr_en    (sel_pre_wr_en),
      .sel_pre_wr_addr  (sel_pre_wr_addr),
      .sel_pre_wr_data  (sel_pre_wr_data),
      .sel_pre_job_valid(sel_pre_job_valid),
      .sel_pre_job_ready(sel_pre_job_ready),
      .sel_pre_job_desc (sel_pre_job_desc),
      .sel_pre_job_sync (sel_pre_job_sync),
      .sel_pre_job_meas (sel_pre_job_meas),
      .sel_pre_job_comb (sel_pre_job_comb),
      .pre_eq_free      (pre_eq_free),
      .pre_eq_wr_en     (pre_eq_wr_en),
      .pre_eq_wr_addr   (pre_eq_wr_addr),
      .pre_eq_wr_data   (pre_eq_wr_data),
      .pre_eq_job_valid (pre_eq_job_valid),
      .pre_eq_job_ready (pre_eq_job_ready),
      .pre_eq_job_desc  (pre_eq_job_desc),
      .pre_eq_job_sync  (pre_eq_job_sync),
      .pre_eq_job_meas  (pre_eq_job_meas),
      .pre_eq_job_pre   (pre_eq_job_pre)
  );

  // EQUALIZER
  pyr_equalizer u_equalizer (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_dp_clear      (regs_dp_clear),
      .regs_eq_layout     (regs_layout),
      .regs_eq_midambles  (regs_midambles),
      .pre_eq_free        (pre_eq_free),
      .pre_eq_wr_en       (pre_eq_wr_en),
      .pre_eq_wr_addr     (pre_eq_wr_addr),
      .pre_eq_wr_data     (pre_eq_wr_data),
      .pre_eq_job_valid   (pre_eq_job_valid),
      .pre_eq_job_ready   (pre_eq_job_ready),
      .pre_eq_job_desc    (pre_eq_job_desc),
      .pre_eq_job_sync    (pre_eq_job_sync),
      .pre_eq_job_meas    (pre_eq_job_meas),
      .pre_eq_job_pre     (pre_eq_job_pre),
      .eq_demap_job_valid (eq_demap_job_valid),
      .eq_demap_job_ready (eq_demap_job_ready),
      .eq_demap_job_desc  (eq_demap_job_desc),
      .eq_demap_job_sync  (eq_demap_job_sync),
      .eq_demap_job_meas  (eq_demap_job_meas),
      .eq_demap_job_sigma2(eq_demap_job_sigma2),
      .eq_demap_sym_valid (eq_demap_sym_valid),
      .eq_demap_sym_ready (eq_demap_sym_ready),
      .eq_demap_sym       (eq_demap_sym),
      .eq_demap_sym_last  (eq_demap_sym_last)
  );

  // DEMAPPER AND RECORD
  pyr_demapper u_demapper (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_dp_clear               (regs_dp_clear),
      .regs_demap_layout           (regs_layout),
      .regs_demap_labels           (regs_labels),
      .regs_demap_midambles        (regs_midambles),
      .regs_demap_soft_scale       (regs_cfg.soft_scale),
      .eq_demap_job_valid          (eq_demap_job_valid),
      .eq_demap_job_ready          (eq_demap_job_ready),
      .eq_demap_job_desc           (eq_demap_job_desc),
      .eq_demap_job_sync           (eq_demap_job_sync),
      .eq_demap_job_meas           (eq_demap_job_meas),
      .eq_demap_job_sigma2         (eq_demap_job_sigma2),
      .eq_demap_sym_valid          (eq_demap_sym_valid),
      .eq_demap_sym_ready          (eq_demap_sym_ready),
      .eq_demap_sym                (eq_demap_sym),
      .eq_demap_sym_last           (eq_demap_sym_last),
      .demap_out_rec_valid         (demap_out_rec_valid),
      .demap_out_rec_ready         (demap_out_rec_ready),
      .demap_out_rec_word          (demap_out_rec_word),
      .demap_regs_record           (demap_regs_record),
      .demap_regs_bank_release     (demap_regs_bank_release),
      .demap_regs_bank_release_bank(demap_regs_bank_release_bank)
  );

  // RECORD OUTPUT
  if (HasDma) begin : g_dma
    pyr_dma u_dma (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .regs_dp_drain            (regs_dp_drain),
        .regs_dp_clear            (regs_dp_clear),
        .dma_regs_idle            (out_regs_idle),
        .demap_dma_rec_valid      (demap_out_rec_valid),
        .dma_demap_rec_ready      (demap_out_rec_ready),
        .demap_dma_rec_word       (demap_out_rec_word),
        .regs_dma_ring_base       (regs_dma_ring_base),
        .regs_dma_ring_log2       (regs_dma_ring_log2),
        .regs_dma_ring_enable     (regs_dma_ring_enable),
        .regs_dma_ring_tail       (regs_dma_ring_tail),
        .regs_dma_ring_clear_error(regs_dma_ring_clear_error),
        .dma_regs_ring_head       (dma_regs_ring_head),
        .dma_regs_ring_stopped    (dma_regs_ring_stopped),
        .dma_regs_ring_full_now   (dma_regs_ring_full_now),
        .dma_regs_ring_drops      (dma_regs_ring_drops),
        .dma_regs_ring_full       (dma_regs_ring_full),
        .dma_regs_error           (dma_regs_error),
        .m_axi_awid               (m_axi_awid),
        .m_axi_awaddr             (m_axi_awaddr),
        .m_axi_awlen              (m_axi_awlen),
        .m_axi_awsize             (m_axi_awsize),
        .m_axi_awburst            (m_axi_awburst),
        .m_axi_awcache            (m_axi_awcache),
        .m_axi_awprot             (m_axi_awprot),
        .m_axi_awvalid            (m_axi_awvalid),
        .m_axi_awready            (m_axi_awready),
        .m_axi_wdata              (m_axi_wdata),
        .m_axi_wstrb              (m_axi_wstrb),
        .m_axi_wlast              (m_axi_wlast),
        .m_axi_wvalid             (m_axi_wvalid),
        .m_axi_wready             (m_axi_wready),
        .m_axi_bid                (m_axi_bid),
        .m_axi_bresp              (m_axi_bresp),
        .m_axi_bvalid             (m_axi_bvalid),
        .m_axi_bready             (m_axi_bready)
    );

    assign m_axis_rec_tvalid = 1'b0;
    assign m_axis_rec_tdata  = '0;
    assign m_axis_rec_tkeep  = '0;
    assign m_axis_rec_tlast  = 1'b0;

    logic unused_stream;
    assign unused_stream = m_axis_rec_tready;
  end else begin : g_stream
    pyr_stream_out u_stream_out (
        .clk                (clk),
        .rst_n              (rst_n),
        .regs_dp_drain      (regs_dp_drain),
        .regs_dp_clear      (regs_dp_clear),
        .out_regs_idle      (out_regs_idle),
        .demap_out_rec_valid(demap_out_rec_valid),
        .demap_out_rec_ready(demap_out_rec_ready),
        .demap_out_rec_word (demap_out_rec_word),
        .m_axis_rec_tvalid  (m_axis_rec_tvalid),
        .m_axis_rec_tready  (m_axis_rec_tready),
        .m_axis_rec_tdata   (m_axis_rec_tdata),
        .m_axis_rec_tkeep   (m_axis_rec_tkeep),
        .m_axis_rec_tlast   (m_axis_rec_tlast)
    );

    assign m_axi_awid             = '0;
    assign m_axi_awaddr           = '0;
    assign m_axi_awlen            = '0;
    assign m_axi_awsize           = '0;
    assign m_axi_awburst          = '0;
    assign m_axi_awcache          = '0;
    assign m_axi_awprot           = '0;
    assign m_axi_awvalid          = 1'b0;
    assign m_axi_wdata            = '0;
    assign m_axi_wstrb            = '0;
    assign m_axi_wlast            = 1'b0;
    assign m_axi_wvalid           = 1'b0;
    assign m_axi_bready           = 1'b0;

    // The ring registers have no DMA master to serve in this build.
    assign dma_regs_ring_head     = '0;
    assign dma_regs_ring_stopped  = '0;
    assign dma_regs_ring_full_now = '0;
    assign dma_regs_ring_drops    = '0;
    assign dma_regs_ring_full     = 1'b0;
    assign dma_regs_error         = 1'b0;

    logic unused_dma;
    assign unused_dma = ^{m_axi_awready, m_axi_wready, m_axi_bid, m_axi_bresp, m_axi_bvalid,
                          regs_dma_ring_base, regs_dma_ring_log2, regs_dma_ring_enable,
                          regs_dma_ring_tail, regs_dma_ring_clear_error};
  end

endmodule
