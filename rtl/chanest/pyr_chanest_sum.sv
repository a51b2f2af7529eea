// Sum over the lanes of the channel estimator, for the tap energy and the half correlations.
module pyr_chanest_sum
  import pyr_chanest_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   regs_dp_clear,
    input  logic                                   ctl_sum_valid,
    input  op_e                                    ctl_sum_op,
    input  logic                                   ctl_sum_half,
    input  logic signed [  2*NumAnt-1:0][AccW-1:0] lane_sum_acc_re,
    input  logic signed [  2*NumAnt-1:0][AccW-1:0] lane_sum_acc_im,
    output logic                                   sum_ctl_busy,
    output logic                                   sum_ctl_energy_valid,
    output logic        [TapEnergyW-1:0]           sum_ctl_energy,
    output logic                                   sum_post_corr_valid,
    output logic                                   sum_post_corr_half,
    output logic signed [   NormInW-1:0]           sum_post_corr_re,
    output logic signed [   NormInW-1:0]           sum_post_corr_im
);

  localparam int unsigned NumStreams = 2 * NumAnt;
  localparam int unsigned Levels = 3;
  localparam int unsigned Leaves = 1 << Levels;

  // TAG PIPE
  logic [Levels:1] valid_q;
  logic [Levels:1] energy_q;
  logic [Levels:1] half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (regs_dp_clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Levels-1:1], ctl_sum_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_sum_valid) begin
      energy_q[1] <= (ctl_sum_op == OP_ENERGY);
      half_q[1]   <= ctl_sum_half;
    end
    for (int unsigned level = 2; level <= Levels; level++) begin
      if (valid_q[level-1]) begin
        energy_q[level] <= energy_q[level-1];
        half_q[level]   <= half_q[level-1];
      end
    end
  end

  assign sum_ctl_busy = |valid_q;

  // ADDER TREE
  // Level 0 is the lane accumulators, padded with zero lanes to eight.
  logic signed [TreeW-1:0] leaf_re[Leaves];
  logic signed [TreeW-1:0] leaf_im[Leaves];

  always_comb begin
    for (int unsigned lane = 0; lane < Leaves; lane++) begin
      leaf_re[lane] = '0;
      leaf_im[lane] = '0;
      if (lane < NumStreams) begin
        leaf_re[lane] = TreeW'($signed(lane_sum_acc_re[lane]));
        leaf_im[lane] = TreeW'($signed(lane_sum_acc_im[lane]));
      end
    end
  end

  logic signed [TreeW-1:0] level1_re [4];
  logic signed [TreeW-1:0] level1_im [4];
  logic signed [TreeW-1:0] level2_re [2];
  logic signed [TreeW-1:0] level2_im [2];
  logic signed [TreeW-1:0] level3_re;
  logic signed [TreeW-1:0] level3_im;

  always_ff @(posedge clk) begin
    if (ctl_sum_valid) begin
      for (int unsigned node = 0; node < 4; node++) begin
        level1_re[node] <= leaf_re[2*node] + leaf_re[2*node+1];
        level1_im[node] <= leaf_im[2*node] + leaf_im[2*node+1];
      end
    end
    if (valid_q[1]) begin
      for (int unsigned node = 0; node < 2; node++) begin
        level2_re[node] <= level1_re[2*node] + level1_re[2*node+1];
        level2_im[node] <= level1_im[2*node] + level1_im[2*node+1];
      end
    end
    if (valid_q[2]) begin
      level3_re <= level2_re[0] + level2_re[1];
      level3_im <= level2_im[0] + level2_im[1];
    end
  end

  // OUTPUTS
  // The tap energy is never negative, and the half correlations stay inside NormInW bits.
  assign sum_ctl_energy_valid = valid_q[Levels] && energy_q[Levels];
  assign sum_ctl_energy       = level3_re[TapEnergyW-1:0];
  assign sum_post_corr_valid  = valid_q[Levels] && !energy_q[Levels];
  assign sum_post_corr_half   = half_q[Levels];
  assign sum_post_corr_re     = level3_re[NormInW-1:0];
  assign sum_post_corr_im     = level3_im[NormInW-1:0];

  logic unused_tree;

  assign unused_tree = ^{level3_re[TreeW-1:NormInW], level3_im[TreeW-1:NormInW]};

endmodule
