// Equalizer sizes, number formats and the records passed between its stages.
package pyr_eq_pkg;

  import pyr_pkg::*;

  // TRELLIS
  localparam int unsigned StateW = 3;
  localparam int unsigned NumUnits = 4;  // branch metric units
  localparam int unsigned NumGroups = MaxStates / NumUnits;
  localparam int unsigned HistLen = MaxTaps - 2;  // survivor symbols fed back per state
  localparam int unsigned TrainSplit = MidambleLen / 2;  // first training symbol sliced forward
  localparam int unsigned TrainIdxW = 5;
  localparam int unsigned SymRamDepth = BurstSymbols;
  localparam int unsigned PendingW = 5;

  // NUMBER FORMATS
  localparam int unsigned ProdW = ChW + 1;  // tap times point
  localparam int unsigned SumW = 20;  // residual before the squarer
  localparam int unsigned SqW = 2 * ChW;
  localparam int unsigned BmW = MetricW - 1;
  localparam int unsigned BmShift = 10;
  localparam logic [BmW-1:0] BmMax = '1;
  localparam logic [MetricW-1:0] MetricUnused = '1;
  localparam int unsigned RotW = ChW;
  localparam logic signed [RotW-1:0] InvSqrt2 = 16'sd23170;  // Q0.15
  localparam int unsigned RotShift = 15;

  typedef enum logic {
    HALF_RIGHT = 1'b0,
    HALF_LEFT  = 1'b1
  } half_e;

  typedef enum logic [1:0] {
    KIND_TRAIN = 2'd0,  // training symbol sliced, no trellis update
    KIND_FIRST = 2'd1,  // first step of a half, from the known training state
    KIND_STEP  = 2'd2
  } step_kind_e;

  typedef logic [StateW-1:0] state_t;
  typedef state_t [HistLen-1:0] hist_t;  // [0] is the most recent symbol

  typedef struct packed {
    logic signed [ProdW-1:0] q;
    logic signed [ProdW-1:0] i;
  } prod_t;

  typedef struct packed {
    logic signed [SumW-1:0] q;
    logic signed [SumW-1:0] i;
  } sum_t;

  typedef prod_t [MaxStates-1:0] prod_row_t;  // one tap times every point
  typedef prod_row_t [MaxTaps-1:0] prod_half_t;
  typedef prod_half_t [1:0] prod_table_t;  // indexed by half_e

  // One issue cycle: one source state against one group of destinations.
  typedef struct packed {
    half_e           half;
    step_kind_e      kind;
    logic [SymW-1:0] sym;
    logic [SymW-1:0] sym_prev;
    state_t          src;
    logic            group;
    logic            first_src;    // first source of the step, destinations start over
    logic            group_first;
    logic            group_last;
    logic            step_last;
    logic            final_step;   // last step of its half
  } step_ctl_t;

  typedef struct packed {
    step_ctl_t          ctl;
    hist_t              hist;
    logic [MetricW-1:0] pm;
  } issue_t;

  // Normalized outcome of one step.
  typedef struct packed {
    half_e                             half;
    step_kind_e                        kind;
    logic [SymW-1:0]                   sym;
    logic [SymW-1:0]                   sym_prev;
    logic                              final_step;
    logic [MaxStates-1:0][MetricW-1:0] pm;          // state metrics less the best
    logic [MaxStates-1:0][MetricW-1:0] hyp;         // source rows less the best
    state_t [MaxStates-1:0]            surv;
    logic [MaxStates-1:0][BmW-1:0]     bm;          // branch metric of each survivor
    state_t                            best;
  } step_result_t;

  // Survivor word kept per burst symbol.
  typedef struct packed {
    state_t                        best;
    state_t [MaxStates-1:0]        surv;
    logic [MaxStates-1:0][BmW-1:0] bm;
  } surv_word_t;

  typedef logic [MaxStates-1:0][MetricW-1:0] hyp_word_t;

endpackage
