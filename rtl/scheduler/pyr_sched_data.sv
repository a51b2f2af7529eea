// Sample delay and per-word power of the resampled stream, aligned to the window stage.
module pyr_sched_data
  import pyr_pkg::*;
  import pyr_sched_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           regs_dp_clear,
    input  logic                           resamp_sched_valid,
    input  carrier_word_t                  resamp_sched_word,
    output ant_iq_t                        data_sample_s7,
    output logic                           data_clipped_s7,
    output logic          [ FrameTagW-1:0] data_frame_tag_s7,
    output logic          [WordPowerW-1:0] data_power_s7
);

  localparam int unsigned Stages = 7;
  localparam int unsigned SquareW = 2 * IqW - 1;
  localparam int unsigned AntPowerW = SquareW + 1;

  // VALID CHAIN
  logic [Stages:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (regs_dp_clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], resamp_sched_valid};
    end
  end

  // SAMPLE DELAY
  ant_iq_t sample_q [1:Stages];
  logic    clipped_q[1:Stages];
  logic    [FrameTagW-1:0] frame_tag_q[1:Stages];

  always_ff @(posedge clk) begin
    if (resamp_sched_valid) begin
      sample_q[1] <= resamp_sched_word.sample;
      clipped_q[1] <= resamp_sched_word.clipped;
      frame_tag_q[1] <= resamp_sched_word.frame_tag;
    end
    for (int unsigned s = 2; s <= Stages; s++) begin
      if (valid_q[s-1]) begin
        sample_q[s] <= sample_q[s-1];
        clipped_q[s] <= clipped_q[s-1];
        frame_tag_q[s] <= frame_tag_q[s-1];
      end
    end
  end

  // S2 SQUARES
  logic [NumAnt-1:0][SquareW-1:0] square_i_s2;
  logic [NumAnt-1:0][SquareW-1:0] square_q_s2;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int unsigned a = 0; a < NumAnt; a++) begin
        square_i_s2[a] <= $unsigned(SquareW'(sample_q[1][a].i * sample_q[1][a].i));
        square_q_s2[a] <= $unsigned(SquareW'(sample_q[1][a].q * sample_q[1][a].q));
      end
    end
  end

  // S3 ANTENNA POWER
  logic [NumAnt-1:0][AntPowerW-1:0] ant_power_s3;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int unsigned a = 0; a < NumAnt; a++) begin
        ant_power_s3[a] <= AntPowerW'(square_i_s2[a]) + AntPowerW'(square_q_s2[a]);
      end
    end
  end

  // S4 AND S5 ANTENNA SUM
  logic [WordPowerW-1:0] pair_power_s4[       2];
  logic [WordPowerW-1:0] power_q      [5:Stages];

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      if (NumAnt == 1) begin
        pair_power_s4[0] <= WordPowerW'(ant_power_s3[0]);
        pair_power_s4[1] <= '0;
      end else begin
        pair_power_s4[0] <= WordPowerW'(ant_power_s3[0]) + WordPowerW'(ant_power_s3[1%NumAnt]);
        pair_power_s4[1] <= WordPowerW'(ant_power_s3[2 % NumAnt]) + WordPowerW'(ant_power_s3[3 % NumAnt]);
      end
    end
    if (valid_q[4]) begin
      power_q[5] <= pair_power_s4[0] + pair_power_s4[1];
    end
    for (int unsigned s = 6; s <= Stages; s++) begin
      if (valid_q[s-1]) begin
        power_q[s] <= power_q[s-1];
      end
    end
  end

  // Antennas a build does not have are passed as zero.
  always_comb begin
    data_sample_s7 = '0;
    for (int unsigned a = 0; a < NumAnt; a++) begin
      data_sample_s7[a] = sample_q[Stages][a];
    end
  end

  assign data_clipped_s7 = clipped_q[Stages];
  assign data_frame_tag_s7 = frame_tag_q[Stages];
  assign data_power_s7 = power_q[Stages];

  logic unused_carrier;
  assign unused_carrier = ^resamp_sched_word.carrier;

  if (NumAnt != 1 && NumAnt != 4) begin : g_bad_ant
    $fatal(1, "pyr_sched_data: NumAnt must be 1 or 4");
  end

endmodule
