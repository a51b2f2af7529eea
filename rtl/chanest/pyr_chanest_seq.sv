// Op sequencer of the channel estimator: search, LS, energy, frequency, covariance and refinements.
module pyr_chanest_seq
  import pyr_pkg::*;
  import pyr_chanest_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       regs_dp_clear,
    input  logic                       ctl_seq_start,
    input  logic     [      TapsW-1:0] ctl_seq_taps,
    input  logic                       ctl_seq_bank,
    input  logic     [       TscW-1:0] ctl_seq_tsc,
    input  logic     [MidambleLen-1:0] ctl_seq_midamble,
    input  logic     [    StartsW-1:0] ctl_seq_starts,
    input  logic                       search_seq_chosen,
    input  logic     [    StartsW-1:0] search_seq_choice,
    input  logic                       post_seq_freq_valid,
    input  logic     [       NcoW-1:0] post_seq_freq_step,
    output logic                       seq_ctl_busy,
    output logic                       seq_ctl_done,
    output logic                       seq_ctl_op_valid,
    output op_tag_t                    seq_ctl_op_tag,
    output logic                       seq_ram_rd_en,
    output ram_row_t [            1:0] seq_ram_rd_addr,
    output ram_row_t [            1:0] seq_ctl_row_base,
    output logic                       seq_ctl_swap,
    output logic                       est_regs_pinv_rd_en,
    output logic     [  PinvAddrW-1:0] est_regs_pinv_rd_addr
);

  localparam int unsigned NumStreams = 2 * NumAnt;
  localparam logic [RowW-1:0] RowLast = RowW'(NumStreams - 1);
  localparam int unsigned GapW = 4;
  localparam logic [GapW-1:0] GapLast = GapW'(TapGap - 2);
  localparam int unsigned TrainExtW = MidambleLen + MaxTaps - 1;

  localparam int unsigned SetupW = 3;
  localparam logic [SetupW-1:0] SetupLast = 3'd4;

  typedef enum logic [3:0] {
    PASS_IDLE   = 4'd0,
    PASS_LS     = 4'd1,
    PASS_GAP    = 4'd2,
    PASS_ENERGY = 4'd3,
    PASS_FREQ   = 4'd4,
    PASS_COV    = 4'd5,
    PASS_WAIT   = 4'd6,
    PASS_SETUP  = 4'd7,
    PASS_DEROT  = 4'd8,
    PASS_RESID  = 4'd9,
    PASS_CHOOSE = 4'd10
  } pass_e;

  pass_e                  pass_q;
  logic     [  TapsW-1:0] tap_q;
  logic     [   ObsW-1:0] obs_q;
  logic     [   RowW-1:0] row_q;
  logic     [   GapW-1:0] gap_q;
  logic     [ SetupW-1:0] setup_q;
  logic     [RefineW-1:0] refine_q;  // refinements started, 0 in the first fit
  logic                   step_ready_q;
  logic                   done_q;
  logic                   search_q;  // the passes run over the candidate starts
  logic     [  PassW-1:0] search_pass_q;
  ram_row_t [        1:0] row_base_q;  // first row of each RAM
  logic                   swap_q;  // phase-0 lanes read the odd RAM

  // JOB CONSTANTS
  // N = 27 - L training samples, the first half is n < H = N/2 and the second n >= N - H.
  logic     [  TapsW-1:0] taps_last;
  logic     [   ObsW-1:0] obs_last;
  logic     [   ObsW-1:0] half_len;
  logic     [   ObsW-1:0] half_first_last;
  logic     [   ObsW-1:0] second_first;
  logic     [   ObsW-1:0] first_symbol;

  assign taps_last       = ctl_seq_taps - 1'b1;
  assign obs_last        = ObsW'(MidambleLen) - ObsW'(ctl_seq_taps);
  assign half_len        = (obs_last + 1'b1) >> 1;
  assign half_first_last = half_len - 1'b1;
  assign second_first    = obs_last + 1'b1 - half_len;
  assign first_symbol    = ObsW'(taps_last);

  // SEARCH
  // C = starts + 1 candidates take floor(C/2) + 1 passes, the last one numbered floor(C/2).
  logic [StartsW-1:0] starts_plus;
  logic [  PassW-1:0] search_pass_last;

  assign starts_plus      = ctl_seq_starts + 1'b1;
  assign search_pass_last = PassW'(starts_plus >> 1);

  // PASS CONTROL
  logic op_last_obs;
  logic op_last_tap;
  logic op_last_row;

  assign op_last_obs = (obs_q == obs_last);
  assign op_last_tap = (tap_q == taps_last);
  assign op_last_row = (row_q == RowLast);

  // A refinement step can arrive while the covariance passes still run, so it is held until
  // the wait pass takes it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_ready_q <= 1'b0;
    end else if (regs_dp_clear || ctl_seq_start) begin
      step_ready_q <= 1'b0;
    end else if (post_seq_freq_valid) begin
      step_ready_q <= 1'b1;
    end else if ((pass_q == PASS_WAIT) && step_ready_q) begin
      step_ready_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q        <= PASS_IDLE;
      tap_q         <= '0;
      obs_q         <= '0;
      row_q         <= '0;
      gap_q         <= '0;
      setup_q       <= '0;
      refine_q      <= '0;
      done_q        <= 1'b0;
      search_q      <= 1'b0;
      search_pass_q <= '0;
      row_base_q    <= '0;
      swap_q        <= 1'b0;
    end else if (regs_dp_clear) begin
      pass_q        <= PASS_IDLE;
      tap_q         <= '0;
      obs_q         <= '0;
      row_q         <= '0;
      gap_q         <= '0;
      setup_q       <= '0;
      refine_q      <= '0;
      done_q        <= 1'b0;
      search_q      <= 1'b0;
      search_pass_q <= '0;
      row_base_q    <= '0;
      swap_q        <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (pass_q)
        PASS_IDLE: begin
          if (ctl_seq_start) begin
            pass_q        <= PASS_LS;
            tap_q         <= '0;
            obs_q         <= '0;
            refine_q      <= '0;
            search_q      <= (ctl_seq_starts != '0);
            search_pass_q <= '0;
            row_base_q    <= '0;
            swap_q        <= 1'b0;
          end
        end
        PASS_LS: begin
          obs_q <= op_last_obs ? '0 : obs_q + 1'b1;
          if (op_last_obs) begin
            tap_q <= tap_q + 1'b1;
            if (op_last_tap) begin
              pass_q <= PASS_GAP;
              tap_q  <= '0;
              gap_q  <= '0;
            end
          end
        end
        PASS_GAP: begin
          gap_q <= gap_q + 1'b1;
          if (gap_q == GapLast) begin
            if (search_q) begin
              pass_q <= PASS_RESID;
            end else begin
              pass_q <= (refine_q == '0) ? PASS_ENERGY : PASS_FREQ;
            end
            obs_q <= '0;
          end
        end
        PASS_ENERGY: begin
          tap_q <= tap_q + 1'b1;
          if (op_last_tap) begin
            pass_q <= PASS_FREQ;
            obs_q  <= '0;
          end
        end
        PASS_FREQ: begin
          obs_q <= op_last_obs ? '0 : obs_q + 1'b1;
          if (op_last_obs) begin
            if (refine_q == '0) begin
              pass_q <= PASS_COV;
              row_q  <= '0;
            end else if (refine_q == RefineW'(Refinements)) begin
              pass_q <= PASS_IDLE;
              done_q <= 1'b1;
            end else begin
              pass_q <= PASS_WAIT;
            end
          end
        end
        PASS_COV: begin
          obs_q <= op_last_obs ? '0 : obs_q + 1'b1;
          if (op_last_obs) begin
            row_q <= row_q + 1'b1;
            if (op_last_row) begin
              pass_q <= PASS_WAIT;
            end
          end
        end
        PASS_WAIT: begin
          if (step_ready_q) begin
            pass_q  <= PASS_SETUP;
            setup_q <= '0;
          end
        end
        PASS_SETUP: begin
          setup_q <= setup_q + 1'b1;
          if (setup_q == SetupLast) begin
            pass_q   <= PASS_DEROT;
            obs_q    <= '0;
            refine_q <= refine_q + 1'b1;
          end
        end
        PASS_DEROT: begin
          obs_q <= op_last_obs ? '0 : obs_q + 1'b1;
          if (op_last_obs) begin
            pass_q <= PASS_LS;
            tap_q  <= '0;
          end
        end
        // The next search pass follows at once, because its first tap is written N + 10
        // cycles after the last residual op has read the taps.
        PASS_RESID: begin
          obs_q <= op_last_obs ? '0 : obs_q + 1'b1;
          if (op_last_obs) begin
            if (search_pass_q == search_pass_last) begin
              pass_q <= PASS_CHOOSE;
            end else begin
              pass_q        <= PASS_LS;
              tap_q         <= '0;
              search_pass_q <= search_pass_q + 1'b1;
              row_base_q[0] <= row_base_q[0] + 1'b1;
              row_base_q[1] <= row_base_q[1] + 1'b1;
            end
          end
        end
        // Stream (a, p) of the job at start c reads the RAM of phase (c + p) mod 2 from row
        // (c + p) / 2, so an odd c swaps the RAMs of the two lane phases.
        PASS_CHOOSE: begin
          if (search_seq_chosen) begin
            pass_q        <= PASS_LS;
            tap_q         <= '0;
            obs_q         <= '0;
            search_q      <= 1'b0;
            row_base_q[0] <= ObsW'((search_seq_choice + 1'b1) >> 1);
            row_base_q[1] <= ObsW'(search_seq_choice >> 1);
            swap_q        <= search_seq_choice[0];
          end
        end
        default: begin
          pass_q <= PASS_IDLE;
        end
      endcase
    end
  end

  assign seq_ctl_busy = (pass_q != PASS_IDLE);
  assign seq_ctl_done = done_q;

  // DEROTATION PHASES
  // Sample n of phase p lies u = 2n + p - (N - 1) half symbols from the centre of the
  // observation, and its phase is u times the step, modulo one turn. The setup cycles form
  // the step from two 16-bit partial products and then the starting phases, and each derotate
  // op adds two steps.
  localparam int unsigned StepPartW = 16 + 17;
  localparam logic [RotStepW-1:0] RotHalf = 1 << (RotRound - 1);

  logic        [StepPartW-1:0]               part_low_q;
  logic signed [StepPartW-1:0]               part_high_q;
  logic signed [    NcoW+15:0]               step_sum_q;
  logic        [ RotStepW-1:0]               step_q;
  logic        [ RotStepW-1:0]               base_q;
  logic        [          1:0][RotStepW-1:0] phase_acc_q;
  rot_phase_t  [          1:0]               rot_phase;

  // |f| < 2^31 and the gain < 2^16, so the rounded product fits 48 bits.
  always_ff @(posedge clk) begin
    if ((pass_q == PASS_SETUP) && (setup_q == 3'd0)) begin
      part_low_q <= StepPartW'(post_seq_freq_step[15:0]) * StepPartW'(HalfSymbolGain);
      part_high_q <= StepPartW'($signed(
          post_seq_freq_step[NcoW-1:16]
      ) * $signed(
          {1'b0, HalfSymbolGain}
      ));
    end
    if ((pass_q == PASS_SETUP) && (setup_q == 3'd1)) begin
      step_sum_q <= ((NcoW + 16)'(part_high_q) <<< 16) + (NcoW + 16)'(part_low_q) +
          (NcoW + 16)'(1 << 15);
    end
    if ((pass_q == PASS_SETUP) && (setup_q == 3'd2)) begin
      step_q <= step_sum_q[RotStepW+15:16];
    end
    if ((pass_q == PASS_SETUP) && (setup_q == 3'd3)) begin
      base_q <= RotStepW'(obs_last) * step_q;
    end
    if ((pass_q == PASS_SETUP) && (setup_q == SetupLast)) begin
      phase_acc_q[0] <= '0 - base_q;
      phase_acc_q[1] <= step_q - base_q;
    end else if (pass_q == PASS_DEROT) begin
      phase_acc_q[0] <= phase_acc_q[0] + {step_q[RotStepW-2:0], 1'b0};
      phase_acc_q[1] <= phase_acc_q[1] + {step_q[RotStepW-2:0], 1'b0};
    end
  end

  // The rounded-off bits of the step
  logic unused_step;

  assign unused_step = ^step_sum_q[15:0];

  // The table phase is rounded from the top bits.
  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      rot_phase[p] = RotPhaseW'((phase_acc_q[p] + RotHalf) >> RotRound);
    end
  end

  // TRAINING WINDOW
  // Bit k of the window is the training bit of symbol m - k, m = L - 1 + n. Symbols before the
  // midamble only meet taps at or above L, which are zero.
  logic [TrainExtW-1:0] train_ext;
  logic [TrainExtW-1:0] train_shifted;
  logic [  MaxTaps-1:0] train_window;
  logic [     ObsW-1:0] symbol;

  assign symbol        = first_symbol + obs_q;
  assign train_ext     = {ctl_seq_midamble, {(MaxTaps - 1) {1'b0}}};
  assign train_shifted = train_ext >> symbol;

  always_comb begin
    for (int unsigned k = 0; k < MaxTaps; k++) begin
      train_window[k] = train_shifted[MaxTaps-1-k];
    end
  end

  // OP ISSUE
  logic    op_valid;
  op_tag_t op_tag;

  always_comb begin
    op_valid      = 1'b0;
    op_tag        = '0;
    op_tag.op     = OP_LS;
    op_tag.tap    = tap_q;
    op_tag.row    = row_q;
    op_tag.obs    = obs_q;
    op_tag.train  = train_window;
    op_tag.refine = (refine_q != '0);
    op_tag.rot    = rot_phase;
    unique case (pass_q)
      PASS_LS: begin
        op_valid     = 1'b1;
        op_tag.op    = OP_LS;
        op_tag.first = (obs_q == '0);
        op_tag.last  = op_last_obs;
      end
      PASS_ENERGY: begin
        op_valid     = 1'b1;
        op_tag.op    = OP_ENERGY;
        op_tag.first = (tap_q == '0);
        op_tag.last  = op_last_tap;
      end
      // The middle sample of an odd count is summed after the first half has been dumped and
      // is dropped when the second half restarts, so it belongs to neither half.
      PASS_FREQ: begin
        op_valid     = 1'b1;
        op_tag.op    = OP_FREQ;
        op_tag.first = (obs_q == '0) || (obs_q == second_first);
        op_tag.last  = (obs_q == half_first_last) || op_last_obs;
        op_tag.half  = (obs_q >= second_first);
      end
      PASS_COV: begin
        op_valid     = 1'b1;
        op_tag.op    = OP_COV;
        op_tag.first = (obs_q == '0);
        op_tag.last  = op_last_obs;
      end
      PASS_RESID: begin
        op_valid     = 1'b1;
        op_tag.op    = OP_RESID;
        op_tag.first = (obs_q == '0);
        op_tag.last  = op_last_obs;
      end
      PASS_DEROT: begin
        op_valid     = 1'b1;
        op_tag.op    = OP_DEROT;
        op_tag.first = 1'b1;
        op_tag.last  = 1'b0;
      end
      default: begin
        op_valid = 1'b0;
      end
    endcase
  end

  assign seq_ctl_op_valid      = op_valid;
  assign seq_ctl_op_tag        = op_tag;

  // READ PORTS
  assign seq_ram_rd_en         = op_valid && (pass_q != PASS_ENERGY);
  assign seq_ram_rd_addr[0]    = obs_q + row_base_q[0];
  assign seq_ram_rd_addr[1]    = obs_q + row_base_q[1];
  assign seq_ctl_row_base      = row_base_q;
  assign seq_ctl_swap          = swap_q;
  assign est_regs_pinv_rd_en   = (pass_q == PASS_LS);
  assign est_regs_pinv_rd_addr = {ctl_seq_bank, ctl_seq_tsc, tap_q, obs_q};

endmodule
