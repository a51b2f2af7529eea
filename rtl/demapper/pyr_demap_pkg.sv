// Types and sizes used inside the demapper.
package pyr_demap_pkg;

  import pyr_pkg::*;

  // SIZES
  localparam int unsigned Lanes = 3;  // soft values per symbol, first-sent bit in lane 0
  localparam int unsigned DsymW = 7;  // data symbol number in the record
  localparam int unsigned PosW = SymW + 1;  // layout sums up to 510
  localparam int unsigned MagW = MetricW;  // |metric difference|
  localparam int unsigned GainMantW = 16;  // scale mantissa g
  localparam int unsigned ShiftW = 6;  // scale shift, 2 to 41
  localparam int unsigned ProdW = 42;  // |difference| x g plus the rounding half
  localparam int unsigned HypSumW = MetricW + 3;  // sum of eight metrics
  localparam int unsigned ErrSumW = MetricW + DsymW;  // sum of 116 errors
  localparam int unsigned TrainSumW = HypSumW + 5;  // sum over 26 training slices
  localparam int unsigned TrainCountW = 5;
  localparam int unsigned EvmInW = 40;  // log2db input for the EVM terms
  localparam int unsigned SoftBitsW = 9;  // up to 348
  localparam int unsigned BodyWordsW = 5;  // up to 22
  localparam int unsigned HeaderWords = RecordHeaderBytes / 16;
  localparam int unsigned SoftMax = (1 << (SoftW - 1)) - 1;  // symmetric saturation at 31
  localparam logic [MetricW-1:0] MetricMax = '1;

  typedef logic signed [SoftW-1:0] soft_t;
  typedef soft_t [Lanes-1:0] soft_lanes_t;

  // Layout fields of one table bank, field 0 in the low byte.
  typedef struct packed {
    logic [7:0] burst_len;
    logic [7:0] right_len;
    logic [7:0] right_start;
    logic [7:0] train_start;
    logic [7:0] left_len;
    logic [7:0] left_start;
  } layout_t;

  // Per-job settings of the symbol pipeline.
  typedef struct packed {
    modulation_e                     modulation;
    logic [Lanes-1:0][MaxStates-1:0] mask_one;     // hypotheses with the lane's bit at 1
    logic [Lanes-1:0][MaxStates-1:0] mask_zero;    // hypotheses with the lane's bit at 0
    logic [MaxStates-1:0]            mask_hyp;     // hypotheses in the signal estimate
    logic [7:0]                      left_start;
    logic [PosW-1:0]                 left_end;
    logic [7:0]                      right_start;
    logic [PosW-1:0]                 right_end;
    logic [PosW-1:0]                 right_base;   // left length less right start, mod 512
    logic [7:0]                      train_start;
    logic [PosW-1:0]                 train_end;
    logic [MidambleLen-1:0]          training;
  } sym_cfg_t;

  // Measurement terms of one symbol.
  typedef struct packed {
    logic               data;         // counts for the soft bits and the EVM
    logic               train;        // training slice
    logic               train_wrong;
    logic [MetricW-1:0] error;
    logic [HypSumW-1:0] hyp_sum;
  } sym_meas_t;

endpackage
