// Sizes and formats of the sync and detection unit.
package pyr_sync_pkg;

  import pyr_pkg::*;

  // SEARCH
  localparam int unsigned NumRot = 2;  // 0: GMSK pi/2, 1: 8PSK 3pi/8 per symbol
  localparam int unsigned NumLags = 46;
  localparam int unsigned LagW = 6;
  localparam int unsigned LagNominal = 18;  // lag of a zero-delay path
  localparam int unsigned RefLen = MidambleLen;
  localparam int unsigned RegionLen = NumLags + 2 * (RefLen - 1);  // 96 samples
  localparam int unsigned RegionW = 7;
  localparam int unsigned RegionLead = LagNominal;  // samples read before the nominal midamble
  localparam int unsigned NumPasses = NumRot * NumTsc;
  localparam int unsigned PassW = 4;
  localparam int unsigned MaxSpan = 2 * MaxTaps;  // lags in a window of L = 7
  localparam int unsigned SpanW = 4;
  localparam int unsigned ShiftLen = 2 * (RefLen - 1) + 1;  // correlator window, 51 samples
  typedef logic [StartsW-1:0] starts_t;  // LS window starts after s_lo, at most 2L - 1

  // FIXED POINT
  localparam int unsigned XW = 13;  // derotated sample, integer part
  localparam int unsigned CorrW = 18;  // sum of 26 signed samples
  localparam int unsigned CorrDrop = 2;  // LSBs dropped before squaring
  localparam int unsigned SqInW = CorrW - CorrDrop;  // 16
  localparam int unsigned SqW = 2 * SqInW;
  localparam int unsigned LagEnergyW = 34;  // summed over four antennas
  localparam int unsigned WinEnergyW = 38;  // summed over 14 lags
  localparam int unsigned RegionEnergyW = 32;  // 96 samples, four antennas
  localparam int unsigned PopW = 5;  // minus-one symbols in a reference

  // DECISIONS
  localparam int unsigned FloorShift = 10;  // noise floor is region energy * gain / 2^10
  localparam int unsigned FarEnergyW = 40;  // excess summed over up to 44 far lags
  localparam int unsigned RatioW = 8;
  localparam int unsigned LogW = 16;  // lag energy in 1/64 dB
  localparam int unsigned LogFrac = 6;
  localparam int unsigned FitW = 14;  // log rise over a neighbour, at most 34 octaves
  localparam int unsigned FitDivW = 24;  // numerator 256 * |a - b| + (a + b)
  localparam int unsigned FracW = 9;  // fit in 1/256 sample, -128 .. 128

  // RESPONSE FIFO
  localparam int unsigned RespDepth = 8;
  localparam int unsigned RespCountW = $clog2(RespDepth + 1);

  // DEROTATOR
  localparam int unsigned CoefW = 16;  // signed Q1.14
  localparam int unsigned PhaseW = 5;  // multiples of pi/16
  localparam int unsigned DerotLatency = 3;

endpackage
