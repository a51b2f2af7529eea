// Sizes and formats inside the channelizer.
package pyr_chan_pkg;

  import pyr_pkg::*;

  // FILTER BANK
  localparam int unsigned NumBranches = NumBins;  // 64
  localparam int unsigned FrameAdvance = 32;  // new samples per frame
  localparam int unsigned NumTaps = ProtoTaps / NumBranches;  // 12 taps per branch
  localparam int unsigned NumBanks = NumTaps + 1;  // history blocks
  localparam int unsigned BankW = 4;
  localparam int unsigned OffsetW = 6;  // sample offset in a 64-sample block
  localparam int unsigned PosW = 6;  // FFT stream position
  localparam int unsigned InFifoDepth = FrameAdvance;

  // ARITHMETIC
  localparam int unsigned MacProdW = InIqW + ProtoW;  // 34
  localparam int unsigned AccW = MacProdW + 3;  // 12 products
  localparam int unsigned BranchShift = 15;
  localparam int unsigned BranchW = 18;
  localparam int unsigned FftOutW = BranchW + 6;  // 24
  localparam int unsigned TwiddleW = 16;
  localparam int unsigned TwiddleFrac = 14;
  localparam int unsigned GainShiftW = 4;
  localparam int unsigned GainRemW = 4;
  localparam int unsigned GainSteps = 12;  // codes per octave
  localparam int unsigned AgcPreShift = 7;
  localparam int unsigned AgcMidW = 16;
  localparam int unsigned MantissaW = 16;
  localparam int unsigned AgcPostShift = 19;

  // TYPES
  typedef struct packed {
    logic signed [BranchW-1:0] q;
    logic signed [BranchW-1:0] i;
  } branch_iq_t;

  typedef struct packed {
    logic signed [FftOutW-1:0] q;
    logic signed [FftOutW-1:0] i;
  } bin_iq_t;

  // Gain code split into octaves and twelfths of an octave.
  typedef struct packed {
    logic [GainShiftW-1:0] shift;
    logic [GainRemW-1:0]   rem;
  } gain_split_t;

  typedef enum logic [1:0] {
    SEQ_IDLE  = 2'd0,
    SEQ_RUN   = 2'd1,
    SEQ_FLUSH = 2'd2
  } seq_state_e;

endpackage
