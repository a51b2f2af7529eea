// Checker for pyr_chanest: handshakes, job phases, search, loop estimates and result invariants.
module pyr_chanest_chk
  import pyr_pkg::*;
  import pyr_chanest_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          regs_dp_clear,
    input logic                          sync_est_job_valid,
    input logic                          sync_est_job_ready,
    input logic         [     TapsW-1:0] sync_est_job_num_taps,
    input logic         [  WinAddrW-1:0] sync_est_job_mid_start,
    input logic         [   StartsW-1:0] sync_est_job_starts,
    input logic                          sync_est_job_no_burst,
    input logic                          est_bmem_rd_valid,
    input logic                          est_bmem_rd_ready,
    input bmem_read_t                    est_bmem_rd_req,
    input logic                          bmem_est_rd_valid,
    input logic                          est_regs_pinv_rd_en,
    input logic                          est_load_job_valid,
    input logic                          est_load_job_ready,
    input job_desc_t                     est_load_job_desc,
    input sync_result_t                  est_load_job_sync,
    input chan_result_t                  est_load_job_chan,
    input logic                          est_nco_freq_valid,
    input logic         [           2:0] state,
    input logic                          fetch_start,
    input logic                          fetch_done,
    input logic         [ReadCountW-1:0] fetch_count,
    input logic                          ram_wr_even,
    input logic                          ram_wr_odd,
    input logic                          seq_start,
    input logic                          post_done,
    input logic         [     TapsW-1:0] job_taps,
    input logic                          job_no_burst,
    input logic                          job_ambiguous,
    input logic signed  [       DbW-1:0] quality_db,
    input logic                          ls_write_s10,
    input logic         [           5:2] op_valid,
    input op_e                           op_s2,
    input op_e                           op_s3,
    input op_e                           op_s4,
    input op_e                           op_s5,
    input logic                          fetch_busy,
    input logic                          seq_busy,
    input logic                          post_busy,
    input logic                          cov_overrun,
    input logic                          post_collide,
    input logic                          op_issue,
    input op_e                           op_issue_op,
    input logic                          op_issue_refine,
    input logic                          op_issue_last,
    input logic                          ram_rd_en,
    input ram_row_t     [           1:0] ram_rd_addr,
    input ram_row_t     [           1:0] row_base,
    input logic                          search_busy,
    input logic                          search_done,
    input logic         [   StartsW-1:0] search_choice,
    input logic         [      Stages:1] pipe_valid,
    input op_tag_t                       pipe_tag              [Stages+1]
);

  localparam int unsigned NumStreams = 2 * NumAnt;
  localparam logic [2:0] StIdle = 3'd0;
  localparam logic [2:0] StFetch = 3'd1;
  localparam logic [2:0] StCompute = 3'd2;
  localparam logic [2:0] StFinish = 3'd3;
  localparam logic [2:0] StOut = 3'd4;
  localparam int unsigned ComputeBound = 1200;  // without the search, worst case about 1,050
  localparam int unsigned ChoiceBound = 24;  // last residual op to the first LS op of the job
  localparam int unsigned CountW = 12;

  // JOB OF THE CHECKER
  // The checker keeps its own copy of the job's L, C and mid_start as they were taken.
  logic                       job_fire;
  logic        [   TapsW-1:0] taps_q;
  logic        [ StartsW-1:0] starts_q;
  logic        [WinAddrW-1:0] mid_start_q;
  logic                       job_no_burst_in_q;  // rejected by sync, nothing is read
  int unsigned                taps;
  int unsigned                obs;
  int unsigned                count;
  int unsigned                passes;
  int unsigned                pass_cycles;

  assign job_fire = sync_est_job_valid && sync_est_job_ready;

  always_ff @(posedge clk) begin
    if (job_fire) begin
      taps_q            <= taps_used(sync_est_job_num_taps);
      starts_q          <= sync_est_job_starts;
      mid_start_q       <= sync_est_job_mid_start;
      job_no_burst_in_q <= sync_est_job_no_burst;
    end
  end

  always_comb begin
    taps        = int'(taps_q);
    obs         = MidambleLen + 1 - taps;
    count       = int'(starts_q) + 1;
    passes      = (count > 1) ? count / 2 + 1 : 0;
    pass_cycles = taps * obs + TapGap - 1 + obs;
  end

  // The candidates must fit the sample RAMs, which hold N + L rows.
  a_starts_range :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   job_fire |-> int'(sync_est_job_starts) <=
                   2 * int'(taps_used(
      sync_est_job_num_taps
  )) - 1)
  else $error("pyr_chanest: %0d candidate starts beyond 2L", int'(sync_est_job_starts) + 1);

  // RESET AND CLEAR
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !sync_est_job_ready && !est_load_job_valid &&
                   !est_bmem_rd_valid && !est_nco_freq_valid)
  else $error("pyr_chanest: a port is active while in reset");

  a_ready_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_dp_clear |-> !sync_est_job_ready && !est_load_job_valid && !est_bmem_rd_valid)
  else $error("pyr_chanest: a transfer is possible during the soft reset");

  // HANDSHAKES
  a_job_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sync_est_job_valid && sync_est_job_ready |-> state == StIdle)
  else $error("pyr_chanest: job taken while busy");

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   est_load_job_valid && !est_load_job_ready |=> est_load_job_valid &&
                   $stable(
      est_load_job_desc
  ) && $stable(
      est_load_job_sync
  ) && $stable(
      est_load_job_chan
  ))
  else $error("pyr_chanest: output changed while stalled");

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   est_bmem_rd_valid && !est_bmem_rd_ready |=> est_bmem_rd_valid && $stable(
      est_bmem_rd_req
  ))
  else $error("pyr_chanest: memory request changed while stalled");

  // JOB PHASES
  a_read_in_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) est_bmem_rd_valid |-> state == StFetch)
  else $error("pyr_chanest: memory read outside the fetch");

  a_response_in_fetch :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   bmem_est_rd_valid |-> state == StFetch)
  else $error("pyr_chanest: memory response with no read outstanding");

  a_pinv_in_compute :
  assert property (@(posedge clk) disable iff (!rst_n) est_regs_pinv_rd_en |-> state == StCompute)
  else $error("pyr_chanest: pseudo-inverse read outside the LS pass");

  // Every job writes exactly its 2N + 2 floor(C/2) window samples into the sample RAMs.
  a_fetch_count :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   fetch_start |-> int'(fetch_count) == 2 * obs + 2 * (count / 2))
  else
    $error("pyr_chanest: fetch of %0d samples for L = %0d and C = %0d", fetch_count, taps, count);

  logic [ReadCountW:0] writes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_q <= '0;
    end else if (regs_dp_clear || fetch_start || (sync_est_job_valid && sync_est_job_ready)) begin
      writes_q <= '0;
    end else if (ram_wr_even || ram_wr_odd) begin
      writes_q <= writes_q + 1'b1;
    end
  end

  a_write_count :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   fetch_done |-> writes_q + 1'b1 == {1'b0, fetch_count})
  else $error("pyr_chanest: sample count of the fetch is wrong");

  a_write_limit :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   state == StFetch |-> writes_q <= {1'b0, fetch_count})
  else $error("pyr_chanest: more samples written than read");

  // The compute phases do not depend on the memory, so they have a fixed bound.
  logic [CountW-1:0] compute_q;
  logic              computing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      computing_q <= 1'b0;
      compute_q   <= '0;
    end else if (regs_dp_clear || post_done) begin
      computing_q <= 1'b0;
      compute_q   <= '0;
    end else if (seq_start) begin
      computing_q <= 1'b1;
      compute_q   <= '0;
    end else if (computing_q && compute_q != '1) begin
      compute_q <= compute_q + 1'b1;
    end
  end

  // Each search pass adds its LS pass, the gap and the residual pass.
  int unsigned compute_bound;

  assign compute_bound = ComputeBound + passes * pass_cycles + ((passes > 0) ? ChoiceBound : 0);

  a_compute_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(compute_q) <= compute_bound)
  else $error("pyr_chanest: compute phases took more than %0d cycles", compute_bound);

  // No tap is written while a later op reads the taps.
  a_tap_hazard :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ls_write_s10 |-> !(op_valid[2] && op_s2 != OP_LS) &&
                   !(op_valid[3] && op_s3 != OP_LS) && !(op_valid[4] && op_s4 != OP_LS) &&
                   !(op_valid[5] && op_s5 != OP_LS))
  else $error("pyr_chanest: taps written while being read");

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state == StIdle || state == StOut |-> !fetch_busy && !seq_busy && !post_busy &&
                   !search_busy)
  else $error("pyr_chanest: a part is busy between jobs");

  a_cov_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !cov_overrun)
  else $error("pyr_chanest: covariance row arrived before the last was scaled");

  a_norm_collide :
  assert property (@(posedge clk) disable iff (!rst_n) !post_collide)
  else $error("pyr_chanest: correlation and covariance pair met at the normalizer");

  // LOOP ESTIMATE
  a_nco_once :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   est_nco_freq_valid |-> state == StOut && $past(
      state
  ) == StFinish)
  else $error("pyr_chanest: loop estimate outside the end of a job");

  a_nco_good :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   est_nco_freq_valid |-> !job_no_burst && !job_ambiguous &&
                   est_load_job_chan.snr_db >= quality_db)
  else $error("pyr_chanest: loop estimate from a burst that must not steer the loop");

  // RESULT INVARIANTS
  logic taps_clean;
  logic diag_real;
  logic zero_result;
  logic cov_normal;

  always_comb begin
    taps_clean = 1'b1;
    diag_real  = 1'b1;
    cov_normal = (est_load_job_chan.cov_exp == '0);
    for (int unsigned e = 0; e < CovEntries; e++) begin
      if ((est_load_job_chan.covariance[e].i >= 16'sd16384) ||
          (est_load_job_chan.covariance[e].i <= -16'sd16384) ||
          (est_load_job_chan.covariance[e].q >= 16'sd16384) ||
          (est_load_job_chan.covariance[e].q <= -16'sd16384)) begin
        cov_normal = 1'b1;
      end
    end
    for (int unsigned s = 0; s < MaxStreams; s++) begin
      for (int unsigned k = 0; k < MaxTaps; k++) begin
        if ((s >= NumStreams || k >= job_taps) && est_load_job_chan.h[s][k] != '0) begin
          taps_clean = 1'b0;
        end
      end
      if (est_load_job_chan.covariance[cov_row_base(s)].q != '0) begin
        diag_real = 1'b0;
      end
      if (s >= NumStreams && est_load_job_chan.noise[s] != '0) begin
        taps_clean = 1'b0;
      end
    end
    zero_result = (est_load_job_chan.h == '0) && (est_load_job_chan.noise == '0) &&
        (est_load_job_chan.covariance == '0) && (est_load_job_chan.snr_db == DbFloor) &&
        (est_load_job_chan.cir_db == DbFloor) && (est_load_job_chan.freq_error == '0) &&
        (est_load_job_chan.cov_exp == '0);
  end

  // A nonzero exponent leaves the largest mantissa part at 2^14 or above, and the sums of
  // 16-bit residuals never need more than 21.
  a_cov_normal :
  assert property (@(posedge clk) disable iff (!rst_n) est_load_job_valid |-> cov_normal)
  else
    $error(
        "pyr_chanest: covariance exponent %0d leaves every mantissa below 2^14",
        est_load_job_chan.cov_exp
    );

  a_cov_exp_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   est_load_job_valid |-> est_load_job_chan.cov_exp <= CovExpW'(21))
  else $error("pyr_chanest: covariance exponent %0d beyond 21", est_load_job_chan.cov_exp);

  a_taps_clean :
  assert property (@(posedge clk) disable iff (!rst_n) est_load_job_valid |-> taps_clean)
  else $error("pyr_chanest: tap or noise beyond L or the streams is not zero");

  a_diag_real :
  assert property (@(posedge clk) disable iff (!rst_n) est_load_job_valid |-> diag_real)
  else $error("pyr_chanest: covariance diagonal is not real");

  a_no_burst_result :
  assert property (@(posedge clk) disable iff (!rst_n)
                   est_load_job_valid && est_load_job_sync.no_burst |-> zero_result)
  else $error("pyr_chanest: no-burst job has a result");

  // DEROTATION ORDER
  // A derotate op writes its row back in stage 9, so no other op may read a row that is still
  // on its way back, and no op of the first fit may follow the first derotate op of a job.
  localparam int unsigned DerotWriteStage = 9;

  logic derot_row_pending;
  logic derot_seen_q;

  always_comb begin
    derot_row_pending = 1'b0;
    for (int unsigned stage = 1; stage <= DerotWriteStage; stage++) begin
      for (int unsigned phase = 0; phase < 2; phase++) begin
        if (pipe_valid[stage] && (pipe_tag[stage].op == OP_DEROT) &&
            (pipe_tag[stage].obs + row_base[phase] == ram_rd_addr[phase])) begin
          derot_row_pending = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derot_seen_q <= 1'b0;
    end else if (regs_dp_clear || seq_start) begin
      derot_seen_q <= 1'b0;
    end else if (op_issue && (op_issue_op == OP_DEROT)) begin
      derot_seen_q <= 1'b1;
    end
  end

  a_derot_row_ready :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   ram_rd_en && (op_issue_op != OP_DEROT) |-> !derot_row_pending)
  else
    $error(
        "pyr_chanest: rows %0d, %0d read before their derotated samples are back",
        ram_rd_addr[0],
        ram_rd_addr[1]
    );

  // Every row read was written by the job's own fetch.
  a_row_fetched :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   ram_rd_en |-> int'(ram_rd_addr[0]) < obs + count / 2 &&
                   int'(ram_rd_addr[1]) < obs + count / 2)
  else $error("pyr_chanest: rows %0d, %0d read beyond the fetch", ram_rd_addr[0], ram_rd_addr[1]);

  // PLACEMENT SEARCH
  // A job of C > 1 candidates runs floor(C/2) + 1 residual passes before its first energy op,
  // and one of C = 1 runs none.
  logic [    PassW:0] resid_passes_q;
  logic               chosen_q;
  logic [StartsW-1:0] choice_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resid_passes_q <= '0;
      chosen_q       <= 1'b0;
      choice_q       <= '0;
    end else if (regs_dp_clear || job_fire) begin
      resid_passes_q <= '0;
      chosen_q       <= 1'b0;
      choice_q       <= '0;
    end else begin
      if (op_issue && (op_issue_op == OP_RESID) && op_issue_last) begin
        resid_passes_q <= resid_passes_q + 1'b1;
      end
      if (search_done) begin
        chosen_q <= 1'b1;
        choice_q <= search_choice;
      end
    end
  end

  a_search_passes :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   op_issue && (op_issue_op == OP_ENERGY) |-> int'(resid_passes_q) == passes)
  else $error("pyr_chanest: %0d search passes for C = %0d", resid_passes_q, count);

  a_search_extra :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   op_issue && (op_issue_op == OP_RESID) |-> int'(resid_passes_q) < passes)
  else $error("pyr_chanest: residual op beyond the search passes of C = %0d", count);

  a_search_before_job :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   op_issue && (op_issue_op == OP_RESID) |-> !chosen_q)
  else $error("pyr_chanest: residual op after the choice");

  a_choice_range :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   search_done |-> count > 1 && int'(search_choice) < count && !chosen_q)
  else $error("pyr_chanest: start %0d chosen among %0d candidates", search_choice, count);

  // The output carries the window of the chosen start, and mid_start of a job without a search.
  a_out_mid_start :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   est_load_job_valid |-> est_load_job_sync.mid_start ==
                   mid_start_q + (chosen_q ? WinAddrW'(choice_q) : '0) &&
                   chosen_q == (passes > 0 && !job_no_burst_in_q))
  else
    $error(
        "pyr_chanest: output mid_start %0d for input %0d", est_load_job_sync.mid_start, mid_start_q
    );

  c_count_one :
  cover property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                  est_load_job_valid && count == 1 && !job_no_burst_in_q);

  c_count_full :
  cover property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                  search_done && count == 2 * taps);

  c_count_even :
  cover property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                  search_done && count % 2 == 0);

  c_choice_odd :
  cover property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                  search_done && search_choice[0]);

  c_choice_first :
  cover property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                  search_done && search_choice == '0);

  c_choice_last :
  cover property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                  search_done && int'(search_choice) == count - 1);

  // PSEUDO-INVERSE RUNS
  // Each LS pass reads the pseudo-inverse in one run of L N cycles, and at least N + 8 cycles
  // without a read separate two runs of a job.
  localparam int unsigned IdleW = 8;

  logic              pinv_prev_q;
  logic              pinv_seen_q;
  logic [CountW-1:0] pinv_run_q;
  logic [ IdleW-1:0] pinv_idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pinv_prev_q <= 1'b0;
      pinv_seen_q <= 1'b0;
      pinv_run_q  <= '0;
      pinv_idle_q <= '0;
    end else if (regs_dp_clear || job_fire) begin
      pinv_prev_q <= 1'b0;
      pinv_seen_q <= 1'b0;
      pinv_run_q  <= '0;
      pinv_idle_q <= '0;
    end else begin
      pinv_prev_q <= est_regs_pinv_rd_en;
      if (est_regs_pinv_rd_en) begin
        pinv_seen_q <= 1'b1;
        pinv_run_q  <= pinv_run_q + 1'b1;
        pinv_idle_q <= '0;
      end else begin
        pinv_run_q <= '0;
        if (pinv_idle_q != '1) begin
          pinv_idle_q <= pinv_idle_q + 1'b1;
        end
      end
    end
  end

  a_pinv_run :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   est_regs_pinv_rd_en |-> int'(pinv_run_q) < taps * obs)
  else $error("pyr_chanest: pseudo-inverse run longer than L N = %0d", taps * obs);

  a_pinv_gap :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   est_regs_pinv_rd_en && !pinv_prev_q && pinv_seen_q |->
                   int'(pinv_idle_q) >= obs + TapGap - 1)
  else $error("pyr_chanest: only %0d cycles between pseudo-inverse runs", pinv_idle_q);

  a_first_fit_before_derot :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   op_issue && derot_seen_q |-> op_issue_refine || (op_issue_op == OP_DEROT))
  else $error("pyr_chanest: first-fit op after the samples were derotated");

  if (NumAnt == 1) begin : g_single_cir
    a_single_cir :
    assert property (@(posedge clk) disable iff (!rst_n)
                     est_load_job_valid |-> est_load_job_chan.cir_db == est_load_job_chan.snr_db)
    else $error("pyr_chanest: one-antenna C/I differs from SNR");
  end

endmodule

bind pyr_chanest pyr_chanest_chk #(
    .NumAnt(NumAnt)
) u_pyr_chanest_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .regs_dp_clear         (regs_dp_clear),
    .sync_est_job_valid    (sync_est_job_valid),
    .sync_est_job_ready    (sync_est_job_ready),
    .sync_est_job_num_taps (sync_est_job_desc.num_taps),
    .sync_est_job_mid_start(sync_est_job_sync.mid_start),
    .sync_est_job_starts   (sync_est_job_starts),
    .sync_est_job_no_burst (sync_est_job_sync.no_burst),
    .est_bmem_rd_valid     (est_bmem_rd_valid),
    .est_bmem_rd_ready     (est_bmem_rd_ready),
    .est_bmem_rd_req       (est_bmem_rd_req),
    .bmem_est_rd_valid     (bmem_est_rd_valid),
    .est_regs_pinv_rd_en   (est_regs_pinv_rd_en),
    .est_load_job_valid    (est_load_job_valid),
    .est_load_job_ready    (est_load_job_ready),
    .est_load_job_desc     (est_load_job_desc),
    .est_load_job_sync     (est_load_job_sync),
    .est_load_job_chan     (est_load_job_chan),
    .est_nco_freq_valid    (est_nco_freq_valid),
    .state                 (state_q),
    .fetch_start           (fetch_start_q),
    .fetch_done            (fetch_done),
    .fetch_count           (fetch_count),
    .ram_wr_even           (ram_wr_en[0]),
    .ram_wr_odd            (ram_wr_en[1]),
    .seq_start             (seq_start),
    .post_done             (post_done),
    .job_taps              (job_taps_q),
    .job_no_burst          (est_load_job_sync.no_burst),
    .job_ambiguous         (est_load_job_sync.ambiguous),
    .quality_db            (quality_db),
    .ls_write_s10          (ls_write_s10),
    .op_valid              (valid_q[5:2]),
    .op_s2                 (tag_q[2].op),
    .op_s3                 (tag_q[3].op),
    .op_s4                 (tag_q[4].op),
    .op_s5                 (tag_q[5].op),
    .fetch_busy            (fetch_busy),
    .seq_busy              (seq_busy),
    .post_busy             (post_busy),
    .cov_overrun           (cov_overrun),
    .post_collide          (post_collide),
    .op_issue              (op_valid),
    .op_issue_op           (op_tag.op),
    .op_issue_refine       (op_tag.refine),
    .op_issue_last         (op_tag.last),
    .ram_rd_en             (seq_ram_rd_en),
    .ram_rd_addr           (seq_ram_rd_addr),
    .row_base              (row_base),
    .search_busy           (search_busy),
    .search_done           (search_done),
    .search_choice         (search_choice),
    .pipe_valid            (valid_q),
    .pipe_tag              (tag_q)
);
