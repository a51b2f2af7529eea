// MMSE-DFE solver for both burst halves: 16-tap feedforward filters, shortened channels and noise.
module pyr_dfe_solver
  import pyr_pkg::*;
  import pyr_pre_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      in_valid,
    output logic                      in_ready,
    input  taps_t                     in_taps,
    input  logic        [  TapsW-1:0] in_num_taps,
    input  logic        [Sigma2W-1:0] in_sigma2,
    output logic                      out_valid,
    input  logic                      out_ready,
    output ch_iq_t      [ FfTaps-1:0] out_ff_right,
    output logic signed [ ShiftW-1:0] out_shift_right,
    output ch_iq_t      [ FfTaps-1:0] out_ff_left,
    output logic signed [ ShiftW-1:0] out_shift_left,
    output taps_t                     out_b_right,
    output taps_t                     out_b_left,
    output logic        [Sigma2W-1:0] out_sigma2_right,
    output logic        [Sigma2W-1:0] out_sigma2_left,
    output logic        [Sigma2W-1:0] out_sigma2
);

  localparam int unsigned NumLanes = 2;
  localparam int unsigned LaneRight = 0;
  localparam int unsigned LaneLeft = 1;

  // JOB CONTROL
  logic running_q;
  logic accept;
  logic start_left_q;
  logic out_fire;
  logic [NumLanes-1:0] lane_busy;
  logic [NumLanes-1:0] lane_done;
  logic results_q;  // both lanes done and the mean noise registered

  assign in_ready  = rst_n && !clear && !running_q;
  assign accept    = in_valid && in_ready;
  assign out_valid = running_q && results_q;
  assign out_fire  = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q    <= 1'b0;
      start_left_q <= 1'b0;
      results_q    <= 1'b0;
    end else if (clear) begin
      running_q    <= 1'b0;
      start_left_q <= 1'b0;
      results_q    <= 1'b0;
    end else begin
      start_left_q <= accept;
      results_q    <= running_q && (&lane_done) && !start_left_q && !accept && !out_fire;
      if (accept) begin
        running_q <= 1'b1;
      end else if (out_fire) begin
        running_q <= 1'b0;
      end
    end
  end

  // TAPS OF EACH DIRECTION
  // L = 0 is taken as 1. Taps from L on are zero, and the left half sees c_rev[j] = c[L - 1 - j].
  logic  [TapsW-1:0] num_taps;
  taps_t             taps_right;
  taps_t             taps_left;
  taps_t             taps_left_q;

  assign num_taps = (in_num_taps == '0) ? TapsW'(MaxTaps) : in_num_taps;

  always_comb begin
    for (int unsigned tap = 0; tap < MaxTaps; tap++) begin
      taps_right[tap] = '0;
      taps_left[tap]  = '0;
      if (TapsW'(tap) < num_taps) begin
        taps_right[tap] = in_taps[tap];
        for (int unsigned source = 0; source < MaxTaps; source++) begin
          if (num_taps - TapsW'(1) - TapsW'(tap) == TapsW'(source)) begin
            taps_left[tap] = in_taps[source];
          end
        end
      end
    end
  end

  logic [Sigma2W-1:0] sigma2_q;

  always_ff @(posedge clk) begin
    if (accept) begin
      taps_left_q <= taps_left;
      sigma2_q    <= in_sigma2;
    end
  end

  // SHARED SQUARE ROOT
  // The left lane runs the same operation sequence one cycle behind the right lane, so their
  // pivots never reach the square root in the same cycle. A tag pipe routes each result back
  // and drops results that were in flight across a clear.
  logic [    NumLanes-1:0]               req_valid;
  logic [    NumLanes-1:0][RsqrtInW-1:0] req_x;
  logic [    NumLanes-1:0]               resp_valid;
  logic                                  rsqrt_out_valid;
  logic                                  rsqrt_out_zero;
  logic [       MantW-1:0]               rsqrt_out_mant;
  logic [   RsqrtExpW-1:0]               rsqrt_out_exp;
  logic [RsqrtLatency-1:0]               tag_valid_q;
  logic [RsqrtLatency-1:0]               tag_left_q;

  pyr_rsqrt #(
      .IN_W(RsqrtInW)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (|req_valid),
      .in_x     (req_valid[LaneRight] ? req_x[LaneRight] : req_x[LaneLeft]),
      .out_valid(rsqrt_out_valid),
      .out_zero (rsqrt_out_zero),
      .out_mant (rsqrt_out_mant),
      .out_exp  (rsqrt_out_exp)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
    end else if (clear) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[RsqrtLatency-2:0], |req_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_left_q <= {tag_left_q[RsqrtLatency-2:0], !req_valid[LaneRight]};
  end

  assign resp_valid[LaneRight] = tag_valid_q[RsqrtLatency-1] && !tag_left_q[RsqrtLatency-1];
  assign resp_valid[LaneLeft]  = tag_valid_q[RsqrtLatency-1] && tag_left_q[RsqrtLatency-1];

  // LANES
  taps_t  [NumLanes-1:0]              lane_taps;
  logic   [NumLanes-1:0]              lane_start;
  ch_iq_t [NumLanes-1:0][ FfTaps-1:0] lane_ff;
  logic   [NumLanes-1:0][ ShiftW-1:0] lane_shift;
  taps_t  [NumLanes-1:0]              lane_b;
  logic   [NumLanes-1:0][Sigma2W-1:0] lane_sigma2;
  logic   [NumLanes-1:0][Sigma2W-1:0] lane_in_sigma2;

  assign lane_taps[LaneRight]      = taps_right;
  assign lane_taps[LaneLeft]       = taps_left_q;
  assign lane_start[LaneRight]     = accept;
  assign lane_start[LaneLeft]      = start_left_q;
  assign lane_in_sigma2[LaneRight] = in_sigma2;
  assign lane_in_sigma2[LaneLeft]  = sigma2_q;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    pyr_dfe_lane u_lane (
        .clk             (clk),
        .rst_n           (rst_n),
        .clear           (clear),
        .start           (lane_start[lane]),
        .in_taps         (lane_taps[lane]),
        .in_sigma2       (lane_in_sigma2[lane]),
        .busy            (lane_busy[lane]),
        .done            (lane_done[lane]),
        .rsqrt_req_valid (req_valid[lane]),
        .rsqrt_req_x     (req_x[lane]),
        .rsqrt_resp_valid(resp_valid[lane]),
        .rsqrt_resp_mant (rsqrt_out_mant),
        .rsqrt_resp_exp  (rsqrt_out_exp),
        .out_ff          (lane_ff[lane]),
        .out_shift       (lane_shift[lane]),
        .out_b           (lane_b[lane]),
        .out_sigma2      (lane_sigma2[lane])
    );
  end

  // RESULTS
  logic [  Sigma2W:0] sigma2_sum;
  logic [Sigma2W-1:0] sigma2_mean_q;

  always_ff @(posedge clk) begin
    if (&lane_done) begin
      sigma2_mean_q <= sigma2_sum[Sigma2W:1];
    end
  end

  assign sigma2_sum = (Sigma2W + 1)'(lane_sigma2[LaneRight]) + (Sigma2W + 1)'(lane_sigma2[LaneLeft]) +
      (Sigma2W + 1)'(1);

  assign out_ff_right = lane_ff[LaneRight];
  assign out_shift_right = lane_shift[LaneRight];
  assign out_ff_left = lane_ff[LaneLeft];
  assign out_shift_left = lane_shift[LaneLeft];
  assign out_b_right = lane_b[LaneRight];
  assign out_b_left = lane_b[LaneLeft];
  assign out_sigma2_right = lane_sigma2[LaneRight];
  assign out_sigma2_left = lane_sigma2[LaneLeft];
  assign out_sigma2 = sigma2_mean_q;

  // The pivot is raised to 2^24 before the square root, so the zero flag never rises.
  logic unused_bits;

  assign unused_bits = ^{rsqrt_out_valid, rsqrt_out_zero, lane_busy, sigma2_sum[0]};

endmodule
