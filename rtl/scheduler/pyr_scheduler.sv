// Slot scheduler and burst memory: frame models, guard strobes, AGC, capture windows and jobs.
module pyr_scheduler
  import pyr_pkg::*;
  import pyr_sched_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  regs_dp_clear,
    input  logic                                                  regs_dp_drain,
    // RESAMPLED STREAM AND BANK FRAMES
    input  logic                                                  resamp_sched_valid,
    input  carrier_word_t                                         resamp_sched_word,
    input  logic              [ BankFrameW-1:0]                   chan_sched_frame_count,
    input  logic              [NumCarriers-1:0][        NcoW-1:0] nco_sched_freq_now,
    // SETTINGS AND REGISTER EVENTS
    input  global_config_t                                        regs_sched_cfg,
    input  carrier_settings_t [NumCarriers-1:0]                   regs_sched_active,
    input  carrier_settings_t [NumCarriers-1:0]                   regs_sched_shadow,
    input  logic              [NumCarriers-1:0]                   regs_sched_commit_pending,
    output logic                                                  sched_regs_commit_take,
    output logic              [   CarrierW-1:0]                   sched_regs_commit_carrier,
    output logic                                                  sched_regs_bank_acquire,
    output logic                                                  sched_regs_bank_acquire_bank,
    output logic              [NumCarriers-1:0][FrameW+SlotW-1:0] sched_regs_frame_now,
    output logic                                                  sched_regs_drop,
    output logic                                                  sched_regs_clip,
    output logic                                                  sched_regs_suppress,
    output logic                                                  sched_regs_stall,
    output logic                                                  sched_regs_stalled,
    // GUARD STROBES
    output logic                                                  sched_chan_strobe_valid,
    output guard_strobe_t                                         sched_chan_strobe,
    output logic                                                  sched_nco_strobe_valid,
    output guard_strobe_t                                         sched_nco_strobe,
    output logic                                                  sched_resamp_strobe_valid,
    output guard_strobe_t                                         sched_resamp_strobe,
    // JOBS AND RELEASE TOKENS
    output logic                                                  sched_sync_job_valid,
    input  logic                                                  sched_sync_job_ready,
    output job_desc_t                                             sched_sync_job_desc,
    input  logic                                                  sync_sched_release_valid,
    input  region_t                                               sync_sched_release_region,
    input  logic                                                  load_sched_release_valid,
    input  region_t                                               load_sched_release_region,
    // BURST MEMORY READS
    input  logic                                                  sync_bmem_rd_valid,
    output logic                                                  sync_bmem_rd_ready,
    input  bmem_read_t                                            sync_bmem_rd_req,
    output logic                                                  bmem_sync_rd_valid,
    output ant_iq_t                                               bmem_sync_rd_data,
    input  logic                                                  est_bmem_rd_valid,
    output logic                                                  est_bmem_rd_ready,
    input  bmem_read_t                                            est_bmem_rd_req,
    output logic                                                  bmem_est_rd_valid,
    output ant_iq_t                                               bmem_est_rd_data,
    input  logic                                                  load_bmem_rd_valid,
    output logic                                                  load_bmem_rd_ready,
    input  bmem_read_t                                            load_bmem_rd_req,
    output logic                                                  bmem_load_rd_valid,
    output ant_iq_t                                               bmem_load_rd_data
);

  // CONFIG
  sched_config_t config_q;

  pyr_sched_config u_config (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs_sched_cfg(regs_sched_cfg),
      .config_q      (config_q)
  );

  // FRAME MODEL
  logic                         frame_win_valid_s6;
  logic          [CarrierW-1:0] frame_win_carrier_s6;
  open_request_t                frame_win_open_s6;
  strobe_set_t                  frame_win_strobe_s6;
  logic                         frame_win_take_s6;
  logic          [CarrierW-1:0] frame_win_take_carrier_s6;
  logic          [   SkipW-1:0] frame_win_skip_s6;
  logic                         frame_win_stall_s6;

  pyr_sched_frame u_frame (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_dp_clear            (regs_dp_clear),
      .regs_dp_drain            (regs_dp_drain),
      .resamp_sched_valid       (resamp_sched_valid),
      .resamp_sched_carrier     (resamp_sched_word.carrier),
      .regs_sched_cfg           (regs_sched_cfg),
      .config_q                 (config_q),
      .regs_sched_active        (regs_sched_active),
      .regs_sched_shadow        (regs_sched_shadow),
      .regs_sched_commit_pending(regs_sched_commit_pending),
      .sched_regs_commit_take   (sched_regs_commit_take),
      .sched_regs_commit_carrier(sched_regs_commit_carrier),
      .sched_regs_frame_now     (sched_regs_frame_now),
      .frame_win_valid_s6       (frame_win_valid_s6),
      .frame_win_carrier_s6     (frame_win_carrier_s6),
      .frame_win_open_s6        (frame_win_open_s6),
      .frame_win_strobe_s6      (frame_win_strobe_s6),
      .frame_win_take_s6        (frame_win_take_s6),
      .frame_win_take_carrier_s6(frame_win_take_carrier_s6),
      .frame_win_skip_s6        (frame_win_skip_s6),
      .frame_win_stall_s6       (frame_win_stall_s6),
      .sched_regs_stall         (sched_regs_stall),
      .sched_regs_stalled       (sched_regs_stalled)
  );

  // SAMPLES AND WORD POWER
  ant_iq_t                  data_sample_s7;
  logic                     data_clipped_s7;
  logic    [ FrameTagW-1:0] data_frame_tag_s7;
  logic    [WordPowerW-1:0] data_power_s7;

  pyr_sched_data #(
      .NumAnt(NumAnt)
  ) u_data (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_dp_clear     (regs_dp_clear),
      .resamp_sched_valid(resamp_sched_valid),
      .resamp_sched_word (resamp_sched_word),
      .data_sample_s7    (data_sample_s7),
      .data_clipped_s7   (data_clipped_s7),
      .data_frame_tag_s7 (data_frame_tag_s7),
      .data_power_s7     (data_power_s7)
  );

  // WINDOWS
  logic            [ NumBuffers-1:0]                  sched_bmem_wr_valid;
  logic            [   CarrierW-1:0]                  sched_bmem_wr_carrier;
  logic            [ NumBuffers-1:0][   WinAddrW-1:0] sched_bmem_wr_addr;
  logic                                               win_agc_valid_s7;
  logic            [NumCarriers-1:0]                  win_agc_select_s7;
  logic            [ NumBuffers-1:0]                  win_agc_measure_s7;
  logic            [ NumBuffers-1:0]                  win_agc_start_s7;
  logic            [      SlotW-1:0]                  win_agc_slot_s7;
  logic            [   WinAddrW-1:0]                  win_agc_count_s7;
  logic                                               win_agc_gain_latch_s7;
  logic                                               win_agc_nco_latch_s7;
  logic                                               win_agc_gain_buffer_s7;
  logic                                               win_agc_nco_buffer_s7;
  logic                                               win_disp_open_s7;
  region_t                                            win_disp_open_region_s7;
  window_context_t                                    win_disp_open_context_s7;
  logic            [ NumBuffers-1:0]                  win_disp_close_s7;
  logic            [   CarrierW-1:0]                  win_disp_close_carrier_s7;
  region_state_e   [ NumBuffers-1:0][NumCarriers-1:0] win_region_state;
  logic            [ NumBuffers-1:0][NumCarriers-1:0] win_disp_stall;

  pyr_sched_window u_window (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_dp_clear               (regs_dp_clear),
      .frame_win_valid_s6          (frame_win_valid_s6),
      .frame_win_carrier_s6        (frame_win_carrier_s6),
      .frame_win_open_s6           (frame_win_open_s6),
      .frame_win_strobe_s6         (frame_win_strobe_s6),
      .frame_win_take_s6           (frame_win_take_s6),
      .frame_win_take_carrier_s6   (frame_win_take_carrier_s6),
      .frame_win_skip_s6           (frame_win_skip_s6),
      .frame_win_stall_s6          (frame_win_stall_s6),
      .sync_sched_release_valid    (sync_sched_release_valid),
      .sync_sched_release_region   (sync_sched_release_region),
      .load_sched_release_valid    (load_sched_release_valid),
      .load_sched_release_region   (load_sched_release_region),
      .sched_bmem_wr_valid         (sched_bmem_wr_valid),
      .sched_bmem_wr_carrier       (sched_bmem_wr_carrier),
      .sched_bmem_wr_addr          (sched_bmem_wr_addr),
      .win_agc_valid_s7            (win_agc_valid_s7),
      .win_agc_select_s7           (win_agc_select_s7),
      .win_agc_measure_s7          (win_agc_measure_s7),
      .win_agc_start_s7            (win_agc_start_s7),
      .win_agc_slot_s7             (win_agc_slot_s7),
      .win_agc_count_s7            (win_agc_count_s7),
      .win_agc_gain_latch_s7       (win_agc_gain_latch_s7),
      .win_agc_nco_latch_s7        (win_agc_nco_latch_s7),
      .win_agc_gain_buffer_s7      (win_agc_gain_buffer_s7),
      .win_agc_nco_buffer_s7       (win_agc_nco_buffer_s7),
      .win_disp_open_s7            (win_disp_open_s7),
      .win_disp_open_region_s7     (win_disp_open_region_s7),
      .win_disp_open_context_s7    (win_disp_open_context_s7),
      .win_disp_close_s7           (win_disp_close_s7),
      .win_disp_close_carrier_s7   (win_disp_close_carrier_s7),
      .sched_regs_drop             (sched_regs_drop),
      .sched_regs_suppress         (sched_regs_suppress),
      .sched_regs_bank_acquire     (sched_regs_bank_acquire),
      .sched_regs_bank_acquire_bank(sched_regs_bank_acquire_bank),
      .win_disp_stall              (win_disp_stall),
      .win_region_state            (win_region_state)
  );

  // MEASUREMENT, AGC AND STROBES
  logic                 disp_agc_final_valid;
  region_t              disp_agc_final_region;
  logic                 agc_disp_final_done;
  region_t              disp_agc_read_region;
  logic    [PowerW-1:0] agc_disp_power;
  logic    [ ClipW-1:0] agc_disp_clip_count;
  logic    [ GainW-1:0] agc_disp_gain;
  logic    [  NcoW-1:0] agc_disp_nco_freq;

  pyr_sched_agc #(
      .NumAnt(NumAnt)
  ) u_agc (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_dp_clear            (regs_dp_clear),
      .regs_sched_cfg           (regs_sched_cfg),
      .frame_win_valid_s6       (frame_win_valid_s6),
      .frame_win_carrier_s6     (frame_win_carrier_s6),
      .frame_win_open_s6        (frame_win_open_s6),
      .frame_win_strobe_s6      (frame_win_strobe_s6),
      .win_agc_valid_s7         (win_agc_valid_s7),
      .win_agc_select_s7        (win_agc_select_s7),
      .win_agc_measure_s7       (win_agc_measure_s7),
      .win_agc_start_s7         (win_agc_start_s7),
      .win_agc_slot_s7          (win_agc_slot_s7),
      .win_agc_count_s7         (win_agc_count_s7),
      .win_agc_gain_latch_s7    (win_agc_gain_latch_s7),
      .win_agc_nco_latch_s7     (win_agc_nco_latch_s7),
      .win_agc_gain_buffer_s7   (win_agc_gain_buffer_s7),
      .win_agc_nco_buffer_s7    (win_agc_nco_buffer_s7),
      .data_power_s7            (data_power_s7),
      .nco_sched_freq_now       (nco_sched_freq_now),
      .data_clipped_s7          (data_clipped_s7),
      .disp_agc_final_valid     (disp_agc_final_valid),
      .disp_agc_final_region    (disp_agc_final_region),
      .agc_disp_final_done      (agc_disp_final_done),
      .disp_agc_read_region     (disp_agc_read_region),
      .agc_disp_power           (agc_disp_power),
      .agc_disp_clip_count      (agc_disp_clip_count),
      .agc_disp_gain            (agc_disp_gain),
      .agc_disp_nco_freq        (agc_disp_nco_freq),
      .sched_chan_strobe_valid  (sched_chan_strobe_valid),
      .sched_chan_strobe        (sched_chan_strobe),
      .sched_nco_strobe_valid   (sched_nco_strobe_valid),
      .sched_nco_strobe         (sched_nco_strobe),
      .sched_resamp_strobe_valid(sched_resamp_strobe_valid),
      .sched_resamp_strobe      (sched_resamp_strobe),
      .sched_regs_clip          (sched_regs_clip)
  );

  // DISPATCH
  logic [RegionIndexW:0] disp_queue_count;

  pyr_sched_dispatch u_dispatch (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_dp_clear            (regs_dp_clear),
      .win_disp_open_s7         (win_disp_open_s7),
      .win_disp_open_region_s7  (win_disp_open_region_s7),
      .win_disp_open_context_s7 (win_disp_open_context_s7),
      .win_disp_close_s7        (win_disp_close_s7),
      .win_disp_close_carrier_s7(win_disp_close_carrier_s7),
      .win_disp_stall           (win_disp_stall),
      .data_frame_tag_s7        (data_frame_tag_s7),
      .chan_sched_frame_count   (chan_sched_frame_count),
      .disp_agc_final_valid     (disp_agc_final_valid),
      .disp_agc_final_region    (disp_agc_final_region),
      .agc_disp_final_done      (agc_disp_final_done),
      .disp_agc_read_region     (disp_agc_read_region),
      .agc_disp_power           (agc_disp_power),
      .agc_disp_clip_count      (agc_disp_clip_count),
      .agc_disp_gain            (agc_disp_gain),
      .agc_disp_nco_freq        (agc_disp_nco_freq),
      .sched_sync_job_valid     (sched_sync_job_valid),
      .sched_sync_job_ready     (sched_sync_job_ready),
      .sched_sync_job_desc      (sched_sync_job_desc),
      .disp_queue_count         (disp_queue_count)
  );

  // BURST MEMORY
  pyr_burst_memory #(
      .NumAnt(NumAnt)
  ) u_bmem (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_dp_clear        (regs_dp_clear),
      .sched_bmem_wr_valid  (sched_bmem_wr_valid),
      .sched_bmem_wr_carrier(sched_bmem_wr_carrier),
      .sched_bmem_wr_addr   (sched_bmem_wr_addr),
      .sched_bmem_wr_data   (data_sample_s7),
      .sync_bmem_rd_valid   (sync_bmem_rd_valid),
      .sync_bmem_rd_ready   (sync_bmem_rd_ready),
      .sync_bmem_rd_req     (sync_bmem_rd_req),
      .bmem_sync_rd_valid   (bmem_sync_rd_valid),
      .bmem_sync_rd_data    (bmem_sync_rd_data),
      .est_bmem_rd_valid    (est_bmem_rd_valid),
      .est_bmem_rd_ready    (est_bmem_rd_ready),
      .est_bmem_rd_req      (est_bmem_rd_req),
      .bmem_est_rd_valid    (bmem_est_rd_valid),
      .bmem_est_rd_data     (bmem_est_rd_data),
      .load_bmem_rd_valid   (load_bmem_rd_valid),
      .load_bmem_rd_ready   (load_bmem_rd_ready),
      .load_bmem_rd_req     (load_bmem_rd_req),
      .bmem_load_rd_valid   (bmem_load_rd_valid),
      .bmem_load_rd_data    (bmem_load_rd_data)
  );

  // Region state and queue fill are watched by the bound checker.
  logic unused_state;
  assign unused_state = ^{win_region_state, disp_queue_count};

endmodule
