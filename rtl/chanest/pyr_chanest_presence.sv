// Presence decision of the channel estimator and the merge of region releases.
module pyr_chanest_presence
  import pyr_pkg::*;
  import pyr_chanest_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     regs_dp_clear,
    input  logic                     ctl_pres_start,
    input  logic    [PresRatioW-1:0] ctl_pres_ratio,
    input  logic                     ctl_pres_ambiguous,
    input  logic    [   EnergyW-1:0] ctl_pres_peak,
    input  logic    [   EnergyW-1:0] ctl_pres_region,
    input  logic    [ NoiseTotW-1:0] ctl_pres_noise,
    output logic                     pres_ctl_busy,
    output logic                     pres_ctl_done,
    output logic                     pres_ctl_found,
    input  logic                     ctl_pres_release_valid,
    input  region_t                  ctl_pres_release_region,
    input  logic                     sync_est_release_valid,
    input  region_t                  sync_est_release_region,
    output logic                     est_sched_release_valid,
    output region_t                  est_sched_release_region
);

  // Strict shift of the region test (the shift of an ambiguous job is the sync unit's former
  // no-burst shift) and gain of the fit test, chosen in the reference model for a false-alarm
  // rate under 1% of empty windows at the common reset ratio.
  localparam int unsigned StrictShift = (NumAnt == 1) ? 5 : 7;
  localparam int unsigned AmbiguousShift = (NumAnt == 1) ? 6 : 7;
  localparam int unsigned PresenceGain = (NumAnt == 1) ? 48 : 64;
  localparam int unsigned PresProdW = EnergyW + PresRatioW;  // 48
  localparam int unsigned LowW = PresProdW / 2;
  localparam int unsigned HighW = PresProdW - LowW;
  localparam int unsigned Terms = 3;
  localparam int unsigned TermRegion = 0;
  localparam int unsigned TermNoise = 1;
  localparam int unsigned TermFit = 2;
  localparam int unsigned StepW = 4;
  localparam logic [StepW-1:0] StepLast = StepW'(PresRatioW + 1);

  typedef enum logic [1:0] {
    PR_IDLE    = 2'd0,
    PR_PRODUCT = 2'd1,
    PR_HALVES  = 2'd2,
    PR_DECIDE  = 2'd3
  } pres_state_e;

  pres_state_e             state_q;
  logic        [StepW-1:0] step_q;
  logic                    step_last;

  assign step_last = (step_q == StepLast);

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PR_IDLE;
      step_q  <= '0;
    end else if (regs_dp_clear) begin
      state_q <= PR_IDLE;
      step_q  <= '0;
    end else begin
      unique case (state_q)
        PR_IDLE: begin
          if (ctl_pres_start) begin
            state_q <= PR_PRODUCT;
            step_q  <= '0;
          end
        end
        PR_PRODUCT: begin
          step_q <= step_q + 1'b1;
          if (step_last) state_q <= PR_HALVES;
        end
        PR_HALVES: begin
          state_q <= PR_DECIDE;
        end
        PR_DECIDE: begin
          state_q <= PR_IDLE;
        end
        default: begin
          state_q <= PR_IDLE;
        end
      endcase
    end
  end

  assign pres_ctl_busy = (state_q != PR_IDLE);

  // PRODUCTS
  // The ratio times the region energy, the ratio times the residual noise and the fit gain
  // times the best excess window, all by shift and add over eight multiplier bits. Each sum is
  // split in halves and the carry goes into the upper half a cycle later, so no add is wider
  // than 24 bits. The step after the last multiplier bit adds the last carry.
  logic [    Terms-1:0][PresRatioW-1:0] bits_q;
  logic [    Terms-1:0][ PresProdW-1:0] addend_q;
  logic [    Terms-1:0][ PresProdW-1:0] sum_q;
  logic [    Terms-1:0]                 carry_q;
  logic [PresProdW-1:0]                 strict_q;  // best excess window at the strict shift
  logic [    Terms-1:0][ PresProdW-1:0] term;
  logic [    Terms-1:0][        LowW:0] low_sum;
  logic [    Terms-1:0][     HighW-1:0] high_sum;

  always_comb begin
    for (int unsigned t = 0; t < Terms; t++) begin
      term[t]     = bits_q[t][0] ? addend_q[t] : '0;
      low_sum[t]  = {1'b0, sum_q[t][LowW-1:0]} + {1'b0, term[t][LowW-1:0]};
      high_sum[t] = sum_q[t][PresProdW-1:LowW] + term[t][PresProdW-1:LowW] + HighW'(carry_q[t]);
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == PR_IDLE) && ctl_pres_start) begin
      bits_q[TermRegion] <= ctl_pres_ratio;
      bits_q[TermNoise] <= ctl_pres_ratio;
      bits_q[TermFit] <= PresRatioW'(PresenceGain);
      addend_q[TermRegion] <= PresProdW'(ctl_pres_region);
      addend_q[TermNoise] <= PresProdW'(ctl_pres_noise);
      addend_q[TermFit] <= PresProdW'(ctl_pres_peak);
      sum_q <= '0;
      carry_q <= '0;
      strict_q             <= ctl_pres_ambiguous ? (PresProdW'(ctl_pres_peak) << AmbiguousShift) :
          (PresProdW'(ctl_pres_peak) << StrictShift);
    end else if (state_q == PR_PRODUCT) begin
      for (int unsigned t = 0; t < Terms; t++) begin
        sum_q[t]    <= {high_sum[t], low_sum[t][LowW-1:0]};
        carry_q[t]  <= low_sum[t][LowW];
        bits_q[t]   <= bits_q[t] >> 1;
        addend_q[t] <= addend_q[t] << 1;
      end
    end
  end

  // COMPARISONS
  // Each comparison is taken in halves first, then joined.
  logic strict_high_gt_q;
  logic strict_high_eq_q;
  logic strict_low_gt_q;
  logic fit_high_gt_q;
  logic fit_high_eq_q;
  logic fit_low_gt_q;
  logic found_q;

  always_ff @(posedge clk) begin
    if (state_q == PR_HALVES) begin
      strict_high_gt_q <= strict_q[PresProdW-1:LowW] > sum_q[TermRegion][PresProdW-1:LowW];
      strict_high_eq_q <= strict_q[PresProdW-1:LowW] == sum_q[TermRegion][PresProdW-1:LowW];
      strict_low_gt_q  <= strict_q[LowW-1:0] > sum_q[TermRegion][LowW-1:0];
      fit_high_gt_q    <= sum_q[TermFit][PresProdW-1:LowW] > sum_q[TermNoise][PresProdW-1:LowW];
      fit_high_eq_q    <= sum_q[TermFit][PresProdW-1:LowW] == sum_q[TermNoise][PresProdW-1:LowW];
      fit_low_gt_q     <= sum_q[TermFit][LowW-1:0] > sum_q[TermNoise][LowW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q       <= 1'b0;
      pres_ctl_done <= 1'b0;
    end else if (regs_dp_clear) begin
      found_q       <= 1'b0;
      pres_ctl_done <= 1'b0;
    end else begin
      pres_ctl_done <= (state_q == PR_DECIDE);
      if (state_q == PR_DECIDE) begin
        found_q <= strict_high_gt_q || (strict_high_eq_q && strict_low_gt_q) || fit_high_gt_q ||
            (fit_high_eq_q && fit_low_gt_q);
      end
    end
  end

  assign pres_ctl_found = found_q;

  // RELEASES
  // A sync release goes out in the next cycle. The release of a job found empty goes out in the
  // next cycle too, or one cycle later when a sync release takes the port. Sync sends at most
  // one release per job, so it never sends one in the cycle after a release was held.
  logic    release_valid_q;
  region_t release_region_q;
  logic    held_q;
  region_t own_region_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      held_q          <= 1'b0;
    end else if (regs_dp_clear) begin
      release_valid_q <= 1'b0;
      held_q          <= 1'b0;
    end else begin
      release_valid_q <= sync_est_release_valid || ctl_pres_release_valid || held_q;
      held_q          <= sync_est_release_valid && (ctl_pres_release_valid || held_q);
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_pres_release_valid) begin
      own_region_q <= ctl_pres_release_region;
    end
    if (sync_est_release_valid) begin
      release_region_q <= sync_est_release_region;
    end else if (ctl_pres_release_valid) begin
      release_region_q <= ctl_pres_release_region;
    end else if (held_q) begin
      release_region_q <= own_region_q;
    end
  end

  assign est_sched_release_valid  = release_valid_q;
  assign est_sched_release_region = release_region_q;

endmodule
