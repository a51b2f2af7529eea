// Channel estimator stage: LS taps, residual covariance, SNR, C/I and burst frequency error.
module pyr_chanest
  import pyr_pkg::*;
  import pyr_chanest_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        regs_dp_clear,
    input  global_config_t                                              regs_est_cfg,
    input  logic           [          1:0][NumTsc-1:0][MidambleLen-1:0] regs_est_midambles,
    output logic                                                        est_regs_pinv_rd_en,
    output logic           [PinvAddrW-1:0]                              est_regs_pinv_rd_addr,
    input  logic           [    PinvW-1:0]                              regs_est_pinv_rd_data,
    input  logic                                                        sync_est_job_valid,
    output logic                                                        sync_est_job_ready,
    input  job_desc_t                                                   sync_est_job_desc,
    input  sync_result_t                                                sync_est_job_sync,
    input  logic           [  StartsW-1:0]                              sync_est_job_starts,
    output logic                                                        est_bmem_rd_valid,
    input  logic                                                        est_bmem_rd_ready,
    output bmem_read_t                                                  est_bmem_rd_req,
    input  logic                                                        bmem_est_rd_valid,
    input  ant_iq_t                                                     bmem_est_rd_data,
    output logic                                                        est_load_job_valid,
    input  logic                                                        est_load_job_ready,
    output job_desc_t                                                   est_load_job_desc,
    output sync_result_t                                                est_load_job_sync,
    output chan_result_t                                                est_load_job_chan,
    output logic                                                        est_nco_freq_valid,
    output freq_estimate_t                                              est_nco_freq,
    input  logic                                                        sync_est_release_valid,
    input  region_t                                                     sync_est_release_region,
    output logic                                                        est_sched_release_valid,
    output region_t                                                     est_sched_release_region
);

  localparam int unsigned NumStreams = 2 * NumAnt;

  if (NumAnt < 1 || NumAnt > MaxAnt) begin : g_bad_params
    $fatal(1, "pyr_chanest: NumAnt must be 1 to 4");
  end

  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_FETCH   = 3'd1,
    ST_COMPUTE = 3'd2,
    ST_FINISH  = 3'd3,
    ST_OUT     = 3'd4
  } state_e;

  state_e                         state_q;

  // JOB INPUT
  logic                           job_fire;
  logic                           job_no_burst;
  job_desc_t                      job_desc_q;
  sync_result_t                   job_sync_q;
  logic         [      TapsW-1:0] job_taps_q;
  logic         [MidambleLen-1:0] job_midamble_q;
  logic         [    StartsW-1:0] job_starts_q;  // candidate starts after the first

  assign sync_est_job_ready = rst_n && !regs_dp_clear && (state_q == ST_IDLE);
  assign job_fire           = sync_est_job_valid && sync_est_job_ready;
  assign job_no_burst       = sync_est_job_sync.no_burst;

  always_ff @(posedge clk) begin
    if (job_fire) begin
      job_desc_q     <= sync_est_job_desc;
      job_sync_q     <= sync_est_job_sync;
      job_taps_q     <= taps_used(sync_est_job_desc.num_taps);
      job_midamble_q <= regs_est_midambles[sync_est_job_desc.table_bank][sync_est_job_sync.tsc];
      job_starts_q   <= sync_est_job_starts;
    end
  end

  // JOB CONTROL
  logic fetch_start_q;
  logic fetch_done;
  logic seq_start;
  logic seq_done;
  logic post_done;
  logic post_seen_q;
  logic pres_done;
  logic pres_seen_q;
  logic pres_found;
  logic finish_done;
  logic loop_good;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_IDLE;
      fetch_start_q <= 1'b0;
    end else if (regs_dp_clear) begin
      state_q       <= ST_IDLE;
      fetch_start_q <= 1'b0;
    end else begin
      fetch_start_q <= job_fire && !job_no_burst;
      unique case (state_q)
        ST_IDLE: begin
          if (job_fire) begin
            state_q <= job_no_burst ? ST_OUT : ST_FETCH;
          end
        end
        ST_FETCH: begin
          if (fetch_done) begin
            state_q <= ST_COMPUTE;
          end
        end
        ST_COMPUTE: begin
          if (seq_done) begin
            state_q <= ST_FINISH;
          end
        end
        ST_FINISH: begin
          if (finish_done) begin
            state_q <= ST_OUT;
          end
        end
        ST_OUT: begin
          if (est_load_job_ready) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  assign seq_start = (state_q == ST_FETCH) && fetch_done;

  // The measurements and the presence decision finish in either order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_seen_q <= 1'b0;
      pres_seen_q <= 1'b0;
    end else if (regs_dp_clear || job_fire) begin
      post_seen_q <= 1'b0;
      pres_seen_q <= 1'b0;
    end else begin
      if (post_done) post_seen_q <= 1'b1;
      if (pres_done) pres_seen_q <= 1'b1;
    end
  end

  assign finish_done = (post_done || post_seen_q) && (pres_done || pres_seen_q);

  // OP PIPELINE STATE
  logic    [      Stages:1] valid_q;
  op_tag_t                  tag_q       [Stages+1];

  // SAMPLE FETCH
  logic                     ram_wr_en   [       2];
  logic    [      ObsW-1:0] ram_wr_addr;
  ch_iq_t  [    NumAnt-1:0] ram_wr_data;
  logic    [  WinAddrW-1:0] fetch_base;
  logic    [ReadCountW-1:0] fetch_count;
  logic                     fetch_busy;

  // The search needs floor(C/2) rows beyond the N of every RAM.
  logic    [      ObsW-1:0] fetch_rows;

  assign fetch_rows  = ObsW'(MidambleLen + 1) - ObsW'(job_taps_q) +
      ObsW'((job_starts_q + 1'b1) >> 1);
  assign fetch_base = job_sync_q.mid_start;
  assign fetch_count = {fetch_rows, 1'b0};

  pyr_chanest_fetch #(
      .NumAnt(NumAnt)
  ) u_fetch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_dp_clear       (regs_dp_clear),
      .ctl_fetch_start     (fetch_start_q),
      .ctl_fetch_region    (job_desc_q.region),
      .ctl_fetch_base      (fetch_base),
      .ctl_fetch_count     (fetch_count),
      .ctl_fetch_modulation(job_sync_q.modulation),
      .est_bmem_rd_valid   (est_bmem_rd_valid),
      .est_bmem_rd_ready   (est_bmem_rd_ready),
      .est_bmem_rd_req     (est_bmem_rd_req),
      .bmem_est_rd_valid   (bmem_est_rd_valid),
      .bmem_est_rd_data    (bmem_est_rd_data),
      .fetch_ram_wr_en_even(ram_wr_en[0]),
      .fetch_ram_wr_en_odd (ram_wr_en[1]),
      .fetch_ram_wr_addr   (ram_wr_addr),
      .fetch_ram_wr_data   (ram_wr_data),
      .fetch_ctl_busy      (fetch_busy),
      .fetch_ctl_done      (fetch_done)
  );

  // SAMPLE RAMS
  // One RAM per T/2 phase, so that a read of row n gives every stream's sample n. The fetch
  // fills them, and a derotate op writes its row back in stage 9. A job at an odd start swaps
  // the RAMs of the two lane phases.
  logic                        seq_ram_rd_en;
  ram_row_t [             1:0] seq_ram_rd_addr;
  ram_row_t [             1:0] row_base;
  logic                        swap;
  logic     [NumAnt*2*ChW-1:0] ram_rd_data     [         2];
  logic                        derot_wr_s9;
  ch_iq_t                      lane_derot_s9   [NumStreams];
  ch_iq_t   [      NumAnt-1:0] derot_row_s9    [         2];

  assign derot_wr_s9 = valid_q[9] && (tag_q[9].op == OP_DEROT);

  always_comb begin
    for (int unsigned ant = 0; ant < NumAnt; ant++) begin
      derot_row_s9[0][ant] = swap ? lane_derot_s9[2*ant+1] : lane_derot_s9[2*ant];
      derot_row_s9[1][ant] = swap ? lane_derot_s9[2*ant] : lane_derot_s9[2*ant+1];
    end
  end

  for (genvar phase = 0; phase < 2; phase++) begin : g_ram
    logic                    port_wr_en;
    logic [        ObsW-1:0] port_wr_addr;
    logic [NumAnt*2*ChW-1:0] port_wr_data;

    assign port_wr_en = ram_wr_en[phase] || derot_wr_s9;
    assign port_wr_addr = derot_wr_s9 ? tag_q[9].obs + row_base[phase] : ram_wr_addr;
    assign port_wr_data = derot_wr_s9 ? (NumAnt * 2 * ChW)'(derot_row_s9[phase]) :
        (NumAnt * 2 * ChW)'(ram_wr_data);

    pyr_ram_1r1w #(
        .DEPTH(ObsDepth),
        .WIDTH(NumAnt * 2 * ChW)
    ) u_samples (
        .clk    (clk),
        .wr_en  (port_wr_en),
        .wr_addr(port_wr_addr),
        .wr_data(port_wr_data),
        .rd_en  (seq_ram_rd_en),
        .rd_addr(seq_ram_rd_addr[phase]),
        .rd_data(ram_rd_data[phase])
    );
  end

  // OP SEQUENCER
  logic                      search_chosen;
  logic        [StartsW-1:0] search_choice;
  logic                      op_valid;
  op_tag_t                   op_tag;
  logic                      seq_busy;
  logic                      freq_step_valid;
  logic signed [   NcoW-1:0] freq_step;

  pyr_chanest_seq #(
      .NumAnt(NumAnt)
  ) u_seq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_dp_clear        (regs_dp_clear),
      .ctl_seq_start        (seq_start),
      .ctl_seq_taps         (job_taps_q),
      .ctl_seq_bank         (job_desc_q.table_bank),
      .ctl_seq_tsc          (job_sync_q.tsc),
      .ctl_seq_midamble     (job_midamble_q),
      .ctl_seq_starts       (job_starts_q),
      .search_seq_chosen    (search_chosen),
      .search_seq_choice    (search_choice),
      .post_seq_freq_valid  (freq_step_valid),
      .post_seq_freq_step   (freq_step),
      .seq_ctl_busy         (seq_busy),
      .seq_ctl_done         (seq_done),
      .seq_ctl_op_valid     (op_valid),
      .seq_ctl_op_tag       (op_tag),
      .seq_ram_rd_en        (seq_ram_rd_en),
      .seq_ram_rd_addr      (seq_ram_rd_addr),
      .seq_ctl_row_base     (row_base),
      .seq_ctl_swap         (swap),
      .est_regs_pinv_rd_en  (est_regs_pinv_rd_en),
      .est_regs_pinv_rd_addr(est_regs_pinv_rd_addr)
  );

  // OP PIPELINE

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (regs_dp_clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], op_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid) begin
      tag_q[1] <= op_tag;
    end
    for (int unsigned stage = 2; stage <= Stages; stage++) begin
      if (valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // The pseudo-inverse entry arrives in stage 1 and is used in stage 5.
  logic signed [PinvW-1:0] pinv_q[2:5];

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      pinv_q[2] <= regs_est_pinv_rd_data;
    end
    for (int unsigned stage = 3; stage <= 5; stage++) begin
      if (valid_q[stage-1]) begin
        pinv_q[stage] <= pinv_q[stage-1];
      end
    end
  end

  // DEROTATION FACTORS
  // The phase of each T/2 phase enters the table in stage 2, and cos and sin reach the lanes
  // in stage 5 with the sample.
  ch_iq_t rot_s5[2];

  for (genvar phase = 0; phase < 2; phase++) begin : g_rot
    logic signed [ChW-1:0] cos_s5;
    logic signed [ChW-1:0] sin_s5;

    pyr_nco_sincos u_sincos (
        .clk    (clk),
        .load_s3(valid_q[2]),
        .load_s4(valid_q[3]),
        .load_s5(valid_q[4]),
        .phase  (tag_q[2].rot[phase]),
        .cos_s5 (cos_s5),
        .sin_s5 (sin_s5)
    );

    assign rot_s5[phase].i = cos_s5;
    assign rot_s5[phase].q = sin_s5;
  end

  // LANES
  // Lanes finish a sum in stage 9 and show it from stage 10, where every consumer takes it.
  logic                                   dump_s9;
  logic                                   dump_s10;
  logic                                   ls_write_s10;
  ch_iq_t                                 lane_resid_s5[NumStreams];
  ch_iq_t                                 bcast_s5;
  logic signed [NumStreams-1:0][AccW-1:0] lane_acc_re;
  logic signed [NumStreams-1:0][AccW-1:0] lane_acc_im;
  taps_t       [NumStreams-1:0]           lane_taps;

  assign dump_s9      = valid_q[9] && tag_q[9].last;
  assign dump_s10     = valid_q[10] && tag_q[10].last;
  assign ls_write_s10 = dump_s10 && (tag_q[10].op == OP_LS);

  always_comb begin
    bcast_s5 = '0;
    for (int unsigned lane = 0; lane < NumStreams; lane++) begin
      if (tag_q[5].row == RowW'(lane)) begin
        bcast_s5 = lane_resid_s5[lane];
      end
    end
  end

  for (genvar lane = 0; lane < NumStreams; lane++) begin : g_lane
    localparam int unsigned Phase = lane % 2;
    localparam int unsigned Ant = lane / 2;

    ch_iq_t lane_sample_s1;

    assign lane_sample_s1 = swap ? ram_rd_data[1-Phase][Ant*2*ChW+:2*ChW] :
        ram_rd_data[Phase][Ant*2*ChW+:2*ChW];

    pyr_chanest_lane u_lane (
        .clk                  (clk),
        .ctl_lane_tap_clear   (job_fire),
        .ctl_lane_valid       (valid_q[8:1]),
        .ctl_lane_train_s2    (tag_q[2].train),
        .ctl_lane_refine_s2   (tag_q[2].refine),
        .ctl_lane_op_s5       (tag_q[5].op),
        .ctl_lane_tap_s5      (tag_q[5].tap),
        .ctl_lane_pinv_s5     (pinv_q[5]),
        .ctl_lane_bcast_s5    (bcast_s5),
        .ctl_lane_rot_s5      (rot_s5[Phase]),
        .ctl_lane_derot_s8    (valid_q[8] && (tag_q[8].op == OP_DEROT)),
        .ctl_lane_first_s8    (tag_q[8].first),
        .ctl_lane_round_s8    (tag_q[8].op == OP_LS),
        .ctl_lane_dump_s9     (dump_s9),
        .ctl_lane_ls_write_s10(ls_write_s10),
        .ctl_lane_tap_s10     (tag_q[10].tap),
        .ctl_lane_refine_s10  (tag_q[10].refine),
        .ram_lane_sample_s1   (lane_sample_s1),
        .lane_ctl_resid_s5    (lane_resid_s5[lane]),
        .lane_ctl_acc_re      (lane_acc_re[lane]),
        .lane_ctl_acc_im      (lane_acc_im[lane]),
        .lane_ctl_derot_s9    (lane_derot_s9[lane]),
        .lane_ctl_taps        (lane_taps[lane])
    );
  end

  // LANE SUMS
  logic                         sum_busy;
  logic                         energy_valid;
  logic        [TapEnergyW-1:0] energy_sum;
  logic        [TapEnergyW-1:0] energy_q;
  logic                         corr_valid;
  logic                         corr_half;
  logic signed [   NormInW-1:0] corr_re;
  logic signed [   NormInW-1:0] corr_im;

  pyr_chanest_sum #(
      .NumAnt(NumAnt)
  ) u_sum (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_dp_clear       (regs_dp_clear),
      .ctl_sum_valid       (dump_s10 && ((tag_q[10].op == OP_ENERGY) || (tag_q[10].op == OP_FREQ))),
      .ctl_sum_op          (tag_q[10].op),
      .ctl_sum_half        (tag_q[10].half),
      .lane_sum_acc_re     (lane_acc_re),
      .lane_sum_acc_im     (lane_acc_im),
      .sum_ctl_busy        (sum_busy),
      .sum_ctl_energy_valid(energy_valid),
      .sum_ctl_energy      (energy_sum),
      .sum_post_corr_valid (corr_valid),
      .sum_post_corr_half  (corr_half),
      .sum_post_corr_re    (corr_re),
      .sum_post_corr_im    (corr_im)
  );

  always_ff @(posedge clk) begin
    if (job_fire) begin
      energy_q <= '0;
    end else if (energy_valid) begin
      energy_q <= energy_sum;
    end
  end

  // PLACEMENT SEARCH
  logic                search_busy;
  logic                search_done;
  logic [WinAddrW-1:0] out_mid_start_q;  // window sample of symbol L - 1 at the chosen start

  pyr_chanest_search #(
      .NumAnt(NumAnt)
  ) u_search (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_dp_clear       (regs_dp_clear),
      .ctl_search_job_start(job_fire),
      .ctl_search_starts   (job_starts_q),
      .ctl_search_valid    (dump_s10 && (tag_q[10].op == OP_RESID)),
      .lane_search_acc_re  (lane_acc_re),
      .search_ctl_busy     (search_busy),
      .search_ctl_done     (search_done),
      .search_seq_chosen   (search_chosen),
      .search_seq_choice   (search_choice)
  );

  always_ff @(posedge clk) begin
    if (job_fire) begin
      out_mid_start_q <= sync_est_job_sync.mid_start;
    end else if (search_done) begin
      out_mid_start_q <= job_sync_q.mid_start + WinAddrW'(search_choice);
    end
  end

  // COVARIANCE
  logic                                      cov_busy;
  logic                                      cov_overrun;
  logic        [MaxStreams-1:0][Sigma2W-1:0] cov_noise;
  ch_iq_t      [CovEntries-1:0]              cov_entries;
  logic        [   CovExpW-1:0]              cov_exp;
  logic        [ NoiseTotW-1:0]              noise_total;
  logic                                      pair_valid;
  logic signed [      AvgW-1:0]              pair_re;
  logic signed [      AvgW-1:0]              pair_im;

  pyr_chanest_cov #(
      .NumAnt(NumAnt)
  ) u_cov (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_dp_clear       (regs_dp_clear),
      .ctl_cov_job_start   (job_fire),
      .ctl_cov_taps        (job_taps_q),
      .ctl_cov_row_valid   (dump_s10 && (tag_q[10].op == OP_COV)),
      .ctl_cov_row         (tag_q[10].row),
      .lane_cov_acc_re     (lane_acc_re),
      .lane_cov_acc_im     (lane_acc_im),
      .cov_ctl_busy        (cov_busy),
      .cov_ctl_overrun     (cov_overrun),
      .cov_ctl_noise       (cov_noise),
      .cov_ctl_covariance  (cov_entries),
      .cov_ctl_cov_exp     (cov_exp),
      .cov_post_noise_total(noise_total),
      .cov_post_pair_valid (pair_valid),
      .cov_post_pair_re    (pair_re),
      .cov_post_pair_im    (pair_im)
  );

  // MEASUREMENTS
  logic post_busy;
  logic post_collide;
  logic pres_busy;

  // Status of the parts, read only by the bound checker
  logic unused_status;
  assign unused_status = ^{fetch_busy, seq_busy, cov_overrun, post_busy, post_collide, pres_busy,
                           search_busy};
  logic signed [ DbW-1:0] snr_db;
  logic signed [ DbW-1:0] cir_db;
  logic signed [NcoW-1:0] freq_error;

  pyr_chanest_post #(
      .NumAnt(NumAnt)
  ) u_post (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_dp_clear         (regs_dp_clear),
      .ctl_post_job_start    (job_fire),
      .ctl_post_taps         (job_taps_q),
      .ctl_post_finish       (seq_done),
      .ctl_post_upstream_busy((|valid_q) || sum_busy || cov_busy),
      .ctl_post_energy       (energy_q),
      .sum_post_corr_valid   (corr_valid),
      .sum_post_corr_half    (corr_half),
      .sum_post_corr_re      (corr_re),
      .sum_post_corr_im      (corr_im),
      .cov_post_noise_total  (noise_total),
      .cov_post_pair_valid   (pair_valid),
      .cov_post_pair_re      (pair_re),
      .cov_post_pair_im      (pair_im),
      .post_ctl_busy         (post_busy),
      .post_ctl_collide      (post_collide),
      .post_ctl_done         (post_done),
      .post_ctl_snr_db       (snr_db),
      .post_ctl_cir_db       (cir_db),
      .post_ctl_freq_error   (freq_error),
      .post_seq_freq_valid   (freq_step_valid),
      .post_seq_freq_step    (freq_step)
  );

  // PRESENCE DECISION
  // It starts once the passes have left the pipeline and the covariance scaler, when the
  // residual noise is final.
  logic pres_start;
  logic pres_started_q;
  logic pres_release;
  logic empty_q;  // found empty, the job leaves as a no-burst job

  assign pres_start   = (state_q == ST_FINISH) && !pres_started_q && !(|valid_q) && !cov_busy;
  assign pres_release = (state_q == ST_FINISH) && finish_done && !pres_found;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pres_started_q <= 1'b0;
      empty_q        <= 1'b0;
    end else if (regs_dp_clear || job_fire) begin
      pres_started_q <= 1'b0;
      empty_q        <= 1'b0;
    end else begin
      if (pres_start) pres_started_q <= 1'b1;
      if ((state_q == ST_FINISH) && finish_done) empty_q <= !pres_found;
    end
  end

  pyr_chanest_presence #(
      .NumAnt(NumAnt)
  ) u_presence (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_dp_clear           (regs_dp_clear),
      .ctl_pres_start          (pres_start),
      .ctl_pres_ratio          (regs_est_cfg.noburst_ratio),
      .ctl_pres_ambiguous      (job_sync_q.ambiguous),
      .ctl_pres_peak           (job_sync_q.peak_energy),
      .ctl_pres_region         (job_sync_q.region_energy),
      .ctl_pres_noise          (noise_total),
      .pres_ctl_busy           (pres_busy),
      .pres_ctl_done           (pres_done),
      .pres_ctl_found          (pres_found),
      .ctl_pres_release_valid  (pres_release),
      .ctl_pres_release_region (job_desc_q.region),
      .sync_est_release_valid  (sync_est_release_valid),
      .sync_est_release_region (sync_est_release_region),
      .est_sched_release_valid (est_sched_release_valid),
      .est_sched_release_region(est_sched_release_region)
  );

  // OUTPUT
  // A job found empty leaves with the floor result of a no-burst job.
  always_comb begin
    est_load_job_chan = '0;
    if (empty_q) begin
      est_load_job_chan.snr_db = DbFloor;
      est_load_job_chan.cir_db = DbFloor;
    end else begin
      for (int unsigned lane = 0; lane < NumStreams; lane++) begin
        est_load_job_chan.h[lane] = lane_taps[lane];
      end
      est_load_job_chan.noise      = cov_noise;
      est_load_job_chan.covariance = cov_entries;
      est_load_job_chan.cov_exp    = cov_exp;
      est_load_job_chan.snr_db     = snr_db;
      est_load_job_chan.cir_db     = cir_db;
      est_load_job_chan.freq_error = freq_error;
    end
  end

  always_comb begin
    est_load_job_sync           = job_sync_q;
    est_load_job_sync.mid_start = out_mid_start_q;
    if (empty_q) begin
      est_load_job_sync.no_burst  = 1'b1;
      est_load_job_sync.ambiguous = 1'b0;
    end
  end

  assign est_load_job_valid = (state_q == ST_OUT) && !regs_dp_clear;
  assign est_load_job_desc  = job_desc_q;

  // LOOP ESTIMATE
  // loop_quality is in 1/4 dB and the SNR in 1/64 dB.
  logic signed    [DbW-1:0] quality_db;
  logic                     nco_valid_q;
  freq_estimate_t           nco_freq_q;

  assign quality_db = $signed({4'b0, regs_est_cfg.loop_quality, 4'b0});

  // Only the loop quality and the no-burst ratio of the global settings are used here.
  logic unused_cfg;

  assign unused_cfg = ^regs_est_cfg;
  assign loop_good  = !job_sync_q.no_burst && !job_sync_q.ambiguous && pres_found &&
      (snr_db >= quality_db);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_valid_q <= 1'b0;
    end else if (regs_dp_clear) begin
      nco_valid_q <= 1'b0;
    end else begin
      nco_valid_q <= (state_q == ST_FINISH) && finish_done && loop_good;
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == ST_FINISH) && finish_done) begin
      nco_freq_q.carrier <= job_desc_q.carrier;
      nco_freq_q.frame   <= job_desc_q.frame;
      nco_freq_q.slot    <= job_desc_q.slot;
      nco_freq_q.error   <= freq_error;
    end
  end

  assign est_nco_freq_valid = nco_valid_q;
  assign est_nco_freq       = nco_freq_q;

endmodule
