// Channel estimator sizes, constant tables and pipeline tags.
package pyr_chanest_pkg;

  import pyr_pkg::*;

  // SIZES
  localparam int unsigned ObsW = 5;  // sample RAM row, 0 to 26
  localparam int unsigned ObsDepth = MidambleLen + 1;  // N + L rows for the search
  localparam int unsigned RowW = 3;  // stream index of a covariance row or column
  localparam int unsigned ReadCountW = 6;  // window samples read per job, up to 54
  localparam int unsigned ProdW = 2 * ChW;
  localparam int unsigned CsumW = ProdW + 1;  // real or imaginary part of a complex product
  localparam int unsigned AccW = 38;  // lane accumulator
  localparam int unsigned TermW = ChW + 1;
  localparam int unsigned PartW = ChW + 2;
  localparam int unsigned ReconW = ChW + 4;
  localparam int unsigned DiffW = ReconW + 1;
  localparam int unsigned TreeW = AccW + 3;  // sum over up to eight lanes
  localparam int unsigned TapEnergyW = 40;  // total tap energy
  localparam int unsigned NoiseTotW = Sigma2W + 3;
  localparam int unsigned AvgW = 35;  // averaged covariance entry
  localparam int unsigned NormInW = 40;
  localparam int unsigned CordicW = 24;
  localparam int unsigned AngleW = 16;
  localparam int unsigned CordicIter = 16;
  localparam int unsigned CordicLatency = CordicIter + 4;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned NormShiftMax = NormInW - CordicW;
  localparam int unsigned MagSumW = 48;
  localparam int unsigned LogInW = 48;
  localparam int unsigned LogLatency = 6;
  localparam int unsigned PresRatioW = 8;  // no-burst ratio of the global settings
  localparam int unsigned ResidW = 39;  // residual energy R(c) of a candidate start, MON4
  localparam int unsigned PassW = 3;  // search pass, 0 to 7

  // SCALING
  localparam int unsigned LsShift = 15;  // Q1.15 pseudo-inverse
  localparam int unsigned RecipW = 16;
  localparam int unsigned RecipShift = 19;
  localparam int unsigned CovLead = 14;  // leading one of the largest covariance mantissa
  localparam int unsigned FreqGainW = 16;
  localparam int unsigned FreqShift = 3;

  // FREQUENCY REFINEMENT
  // A word f turns a half symbol by f * 48/65 / 2^32 turns, and 48396 = round(2^16 * 48/65).
  localparam int unsigned Refinements = 3;
  localparam int unsigned RefineW = 2;
  localparam logic [15:0] HalfSymbolGain = 16'd48396;
  localparam int unsigned RotStepW = 32;  // phase per half symbol, 2^32 per turn
  localparam int unsigned RotPhaseW = 13;  // table phase, 8192 per turn
  localparam int unsigned RotRound = RotStepW - RotPhaseW;

  // PIPELINE
  // Ops issue in stage 0, and a finished sum is taken from the lanes in stage 10. The last tap
  // of the LS pass is written at the end of stage 10, and the reconstruction reads the taps in
  // stage 2.
  localparam int unsigned Stages = 10;
  localparam int unsigned TapGap = 9;  // cycles from the last LS op to the next op

  localparam logic signed [ChW-1:0] ChMax = {1'b0, {(ChW - 1) {1'b1}}};
  localparam logic signed [ChW-1:0] ChMin = {1'b1, {(ChW - 1) {1'b0}}};
  localparam logic signed [DbW-1:0] DbMax = {1'b0, {(DbW - 1) {1'b1}}};
  localparam logic signed [DbW-1:0] DbFloor = {1'b1, {(DbW - 1) {1'b0}}};

  typedef enum logic [2:0] {
    OP_LS     = 3'd0,
    OP_ENERGY = 3'd1,
    OP_FREQ   = 3'd2,
    OP_COV    = 3'd3,
    OP_DEROT  = 3'd4,
    OP_RESID  = 3'd5
  } op_e;

  typedef logic [RotPhaseW-1:0] rot_phase_t;
  typedef logic [ObsW-1:0] ram_row_t;

  typedef struct packed {
    op_e                op;
    logic               first;   // restart the accumulator
    logic               last;    // the sum is complete after this op
    logic               half;    // second half of the frequency correlation
    logic               refine;  // refinement pass, on the refitted taps
    logic [TapsW-1:0]   tap;
    logic [RowW-1:0]    row;
    logic [ObsW-1:0]    obs;
    logic [MaxTaps-1:0] train;   // training bit of symbol m - k in bit k
    rot_phase_t [1:0]   rot;     // derotation phase of each T/2 phase
  } op_tag_t;

  typedef enum logic [1:0] {
    NORM_FREQ_FIRST  = 2'd0,
    NORM_FREQ_SECOND = 2'd1,
    NORM_PAIR        = 2'd2
  } norm_kind_e;

  // TAP COUNT
  // A num_taps field of 0 is taken as 7, the largest channel.
  function automatic logic [TapsW-1:0] taps_used(input logic [TapsW-1:0] num_taps);
    return (num_taps == '0) ? TapsW'(MaxTaps) : num_taps;
  endfunction

  // RECIPROCAL OF THE RESIDUAL DEGREES OF FREEDOM
  // round(2^19 / (27 - 2L))
  function automatic logic [RecipW-1:0] recip_dof(input logic [TapsW-1:0] taps);
    case (taps)
      3'd1: return 16'd20972;
      3'd2: return 16'd22795;
      3'd3: return 16'd24966;
      3'd4: return 16'd27594;
      3'd5: return 16'd30840;
      3'd6: return 16'd34953;
      default: return 16'd40330;
    endcase
  endfunction

  // FREQUENCY GAIN
  // round(2^19 * 65 / (96 * Dc)), Dc = ceil((27 - L) / 2) symbols between the half centres.
  function automatic logic [FreqGainW-1:0] freq_gain(input logic [TapsW-1:0] taps);
    case (taps)
      3'd1, 3'd2: return 16'd27307;
      3'd3, 3'd4: return 16'd29582;
      3'd5, 3'd6: return 16'd32272;
      default: return 16'd35499;
    endcase
  endfunction

  // C/I OFFSET
  // round(64 * 10 log10(pairs / streams)) in 1/64 dB.
  function automatic logic signed [DbW-1:0] cir_offset(input int unsigned num_ant);
    case (num_ant)
      1: return 16'sd0;
      2: return -16'sd193;
      3: return 16'sd0;
      default: return 16'sd113;
    endcase
  endfunction

  // Pairs of streams whose covariance counts as coherent interference: the same T/2 phase on
  // two antennas. The two phases of one antenna see noise and interference through the same
  // filter, so a single antenna counts no pair and reports C/I as C/(I+N).
  function automatic logic pair_counted(input int unsigned num_ant, input logic [RowW-1:0] row,
                                        input logic [RowW-1:0] col);
    if (num_ant == 1) begin
      return 1'b0;
    end
    return (row < col) && (row[0] == col[0]) && (row[2:1] != col[2:1]);
  endfunction

  // Upper-triangle index of row 0 entries, row major over MaxStreams.
  function automatic int unsigned cov_row_base(input int unsigned row);
    case (row)
      0: return 0;
      1: return 8;
      2: return 15;
      3: return 21;
      4: return 26;
      5: return 30;
      6: return 33;
      default: return 35;
    endcase
  endfunction

  // Saturation to the ChW range, from a sign-extended value.
  localparam int unsigned SatInW = 48;

  function automatic logic signed [ChW-1:0] sat_ch(input logic signed [SatInW-1:0] value);
    if (value > SatInW'(ChMax)) begin
      return ChMax;
    end
    if (value < SatInW'(ChMin)) begin
      return ChMin;
    end
    return value[ChW-1:0];
  endfunction

endpackage
