// Placement search of the channel estimator: residual energies per phase and the first least R(c).
module pyr_chanest_search
  import pyr_pkg::*;
  import pyr_chanest_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 regs_dp_clear,
    input  logic                                 ctl_search_job_start,
    input  logic        [ StartsW-1:0]           ctl_search_starts,
    input  logic                                 ctl_search_valid,
    input  logic signed [2*NumAnt-1:0][AccW-1:0] lane_search_acc_re,
    output logic                                 search_ctl_busy,
    output logic                                 search_ctl_done,
    output logic                                 search_seq_chosen,
    output logic        [ StartsW-1:0]           search_seq_choice
);

  localparam int unsigned Pairs = (NumAnt + 1) / 2;

  // STAGE PIPE
  // Stage 1 adds antenna pairs, stage 2 gives Q of both phases, stage 3 forms the two R(c) of
  // the pass, and the odd candidate is compared in stage 4 and the even one in stage 5.
  logic [4:1] valid_q;
  logic       chosen_q;
  logic       done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (regs_dp_clear || ctl_search_job_start) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[3:1], ctl_search_valid};
    end
  end

  assign search_ctl_busy = |valid_q;

  // ANTENNA PAIRS
  // A residual energy is a sum of squares below 26 * 2^31, so only the low 36 bits of the real
  // part are read. Lanes are padded with zero lanes to the largest build.
  localparam int unsigned LaneW = ResidW - 3;

  logic [MaxStreams-1:0][LaneW-1:0] lane_energy;
  logic [1:0][Pairs-1:0][ResidW-1:0] pair_q;

  always_comb begin
    lane_energy = '0;
    for (int unsigned lane = 0; lane < 2 * NumAnt; lane++) begin
      lane_energy[lane] = lane_search_acc_re[lane][LaneW-1:0];
    end
  end

  // The pair sums load in every cycle, because an enable from the dump reaches every bit of
  // them and made this the slowest path of the unit. The lane sums hold between dumps, so the
  // sums one cycle after a dump are those of the dump.
  always_ff @(posedge clk) begin
    for (int unsigned phase = 0; phase < 2; phase++) begin
      for (int unsigned pair = 0; pair < Pairs; pair++) begin
        pair_q[phase][pair] <= ResidW'(lane_energy[4*pair+phase]) +
            ResidW'(lane_energy[4*pair+2+phase]);
      end
    end
  end

  // PHASE SUMS
  logic [1:0][ResidW-1:0] phase_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int unsigned phase = 0; phase < 2; phase++) begin
        phase_q[phase] <= (Pairs > 1) ? pair_q[phase][0] + pair_q[phase][Pairs-1] :
            pair_q[phase][0];
      end
    end
  end

  // CANDIDATE SUMS
  // Pass i gives Q(2i) and Q(2i + 1), so it completes R(2i - 1) with the odd Q of the pass
  // before and R(2i) on its own.
  logic [  PassW-1:0] pass_q;
  logic [ ResidW-1:0] odd_prev_q;
  logic [ ResidW-1:0] odd_sum_q;
  logic [ ResidW-1:0] even_sum_q;
  logic [StartsW-1:0] odd_index_q;
  logic [StartsW-1:0] even_index_q;
  logic               odd_use_q;
  logic               even_use_q;
  logic               last_q;
  logic [StartsW-1:0] even_index;
  logic [  PassW-1:0] pass_last;

  assign even_index = {pass_q, 1'b0};
  assign pass_last  = PassW'((ctl_search_starts + 1'b1) >> 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q <= '0;
    end else if (regs_dp_clear || ctl_search_job_start) begin
      pass_q <= '0;
    end else if (valid_q[2]) begin
      pass_q <= pass_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      odd_prev_q   <= phase_q[1];
      odd_sum_q    <= odd_prev_q + phase_q[0];
      even_sum_q   <= phase_q[0] + phase_q[1];
      odd_index_q  <= even_index - 1'b1;
      even_index_q <= even_index;
      odd_use_q    <= (pass_q != '0);
      even_use_q   <= (even_index <= ctl_search_starts);
      last_q       <= (pass_q == pass_last);
    end
  end

  // CHOICE
  // The first candidate loads the minimum and a later one replaces it only when strictly less,
  // so a tie keeps the earlier start.
  logic [ ResidW-1:0] best_q;
  logic [StartsW-1:0] choice_q;
  logic               odd_wins;
  logic               even_first;
  logic               even_wins;

  assign odd_wins   = odd_use_q && (odd_sum_q < best_q);
  assign even_first = (even_index_q == '0);
  assign even_wins  = even_use_q && (even_first || (even_sum_q < best_q));

  always_ff @(posedge clk) begin
    if (valid_q[3] && odd_wins) begin
      best_q <= odd_sum_q;
    end else if (valid_q[4] && even_wins) begin
      best_q <= even_sum_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      choice_q <= '0;
      chosen_q <= 1'b0;
      done_q   <= 1'b0;
    end else if (regs_dp_clear || ctl_search_job_start) begin
      choice_q <= '0;
      chosen_q <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      if (valid_q[3] && odd_wins) begin
        choice_q <= odd_index_q;
      end else if (valid_q[4] && even_wins) begin
        choice_q <= even_index_q;
      end
      chosen_q <= chosen_q || (valid_q[4] && last_q);
      done_q   <= valid_q[4] && last_q;
    end
  end

  assign search_ctl_done   = done_q;
  assign search_seq_chosen = chosen_q;
  assign search_seq_choice = choice_q;

  // The bits above a residual energy are not read.
  logic unused_lanes;

  always_comb begin
    unused_lanes = 1'b0;
    for (int unsigned lane = 0; lane < 2 * NumAnt; lane++) begin
      unused_lanes ^= ^lane_search_acc_re[lane][AccW-1:LaneW];
    end
  end

endmodule
