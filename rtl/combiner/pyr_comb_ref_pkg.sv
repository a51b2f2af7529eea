// Formats, op codes and helpers of the combiner's reference channel.
package pyr_comb_ref_pkg;
  import pyr_pkg::*;

  // DATAPATH
  localparam int unsigned Lanes = 4;
  localparam int unsigned XW = 18;  // work entries, 16 fraction bits
  localparam int unsigned BW = 16;  // broadcast operand
  localparam int unsigned AccW = 40;
  localparam int unsigned ProdW = XW + BW + 1;
  localparam int unsigned ShiftW = 7;  // signed post shift
  localparam int unsigned EnW = 36;  // energies and rsqrt input
  localparam int unsigned RsqExpW = 5;  // pyr_rsqrt exponent for EnW
  localparam int unsigned MantW = 16;  // rounded rsqrt mantissa, Q0.15
  localparam int unsigned LeadW = 6;
  localparam logic signed [BW-1:0] BOne = 16'sd16384;  // 1.0 at 14 fraction bits
  localparam logic [EnW-1:0] PivotFloor = EnW'(512);  // 1/128 at 16 fraction bits
  localparam int unsigned WriteLatency = 6;  // issue of a term to the first read of its result

  // WORK STORE
  // Lower triangle of the covariance (Cholesky factor in place), the tap rows
  // (whitened channel, conjugated, row k column s), and two vectors.
  localparam int unsigned CovBase = 0;
  localparam int unsigned TapBase = CovEntries;
  localparam int unsigned YBase = TapBase + MaxTaps * MaxStreams;
  localparam int unsigned TBase = YBase + MaxStreams;
  localparam int unsigned NumX = TBase + MaxStreams;
  localparam int unsigned XAddrW = $clog2(NumX);

  typedef logic [XAddrW-1:0] xaddr_t;

  typedef struct packed {
    logic signed [XW-1:0] q;
    logic signed [XW-1:0] i;
  } xval_t;

  typedef struct packed {
    logic signed [BW-1:0] q;
    logic signed [BW-1:0] i;
  } bval_t;

  typedef struct packed {
    logic signed [AccW-1:0] q;
    logic signed [AccW-1:0] i;
  } acc_t;

  // OPS
  typedef enum logic [4:0] {
    OP_CHOL,   // column j of the factor, unscaled, pivot to the rsqrt
    OP_RAWE,   // raw stream energies
    OP_SELRAW, // strongest raw energy, its rsqrt
    OP_SCALE,  // column j times the pivot's rsqrt
    OP_WE,     // whitened stream energies
    OP_EQ,     // square root of the raw energy, as a mantissa
    OP_SELW,   // strongest whitened stream
    OP_P1,     // w = G^T conj(ref)
    OP_VNW,    // block exponent of w
    OP_P2,     // ref = G conj(w)
    OP_VNY,    // block exponent of ref
    OP_COPY,   // ref to the work store
    OP_NORM,   // tap energies of ref
    OP_SELY,   // strongest tap, norm, their rsqrt
    OP_YQ,     // strongest tap times the raw energy's square root
    OP_OUT1,   // rotation by the strongest tap
    OP_MULN,   // times rsqrt of the norm
    OP_MULP,   // times rsqrt of the strongest tap, to the output
    OP_DONE
  } op_e;

  typedef enum logic [2:0] {
    WAIT_NONE,
    WAIT_DRAIN,
    WAIT_CHAIN,  // reads of the previous op's results come late enough
    WAIT_PIVOT,
    WAIT_FINAL
  } wait_e;

  typedef enum logic [2:0] {
    A_X,     // work entry
    A_INIT,  // raw input entry, normalized by its block exponent
    A_RAW4,  // raw input entry times 4
    A_EM,    // mantissa of the raw energy
    A_ZERO
  } amode_e;

  typedef enum logic [3:0] {
    B_X,
    B_ONE,
    B_PIVOT,
    B_VW,
    B_VY,
    B_MN,
    B_MP,
    B_ME
  } bmode_e;

  typedef enum logic [1:0] {
    I_ZERO,
    I_LOAD,
    I_VY
  } init_e;

  typedef enum logic [2:0] {
    D_X,
    D_PIVOT,
    D_E,
    D_VW,
    D_VY,
    D_OUT
  } dst_e;

  typedef struct packed {
    logic                     valid;
    logic                     first;
    logic                     last;
    logic                     neg;
    logic                     self_b;    // b is the rounded a
    amode_e                   amode;
    xaddr_t                   a_addr;
    init_e                    init;
    dst_e                     dst;
    xaddr_t                   dst_addr;  // work address or vector index
    logic signed [ShiftW-1:0] shift;
  } lane_ctl_t;

  typedef struct packed {
    bmode_e mode;
    xaddr_t addr;  // work address or vector index
  } bcast_t;

  // ADDRESSES
  function automatic xaddr_t cov_addr(input int unsigned row, input int unsigned col);
    return xaddr_t'(CovBase + row * (row + 1) / 2 + col);
  endfunction

  function automatic xaddr_t tap_addr(input int unsigned tap, input int unsigned stream);
    return xaddr_t'(TapBase + tap * MaxStreams + stream);
  endfunction

  // ARITHMETIC
  // Round half up and saturate a signed value after a shift right by sh (left for sh < 0).
  function automatic logic signed [AccW-1:0] shift_round(input logic signed [AccW-1:0] value,
                                                         input logic signed [ShiftW-1:0] sh,
                                                         input int unsigned out_w);
    logic signed [AccW+17:0] wide;
    logic signed [AccW+17:0] top;
    logic signed [AccW+17:0] bottom;
    int                      amount;
    amount = int'(sh);
    if (amount > 41) begin
      amount = 41;
    end
    if (amount < -16) begin
      amount = -16;
    end
    wide = (AccW + 18)'(value);
    if (amount > 0) begin
      wide = (wide + ((AccW + 18)'(1) <<< (amount - 1))) >>> amount;
    end else begin
      wide = wide <<< (-amount);
    end
    top = ((AccW + 18)'(1) <<< (out_w - 1)) - 1;
    bottom = -top;
    if (wide > top) begin
      wide = top;
    end else if (wide < bottom) begin
      wide = bottom;
    end
    return AccW'(wide);
  endfunction

  // Position of the leading one, 0 for 0.
  function automatic logic [LeadW-1:0] lead_one(input logic [AccW-1:0] value);
    logic [LeadW-1:0] lead;
    lead = '0;
    for (int unsigned bit_index = 0; bit_index < AccW; bit_index++) begin
      if (value[bit_index]) begin
        lead = LeadW'(bit_index);
      end
    end
    return lead;
  endfunction

  // Ones' complement magnitude, enough for a leading-one search.
  function automatic logic [AccW-1:0] mag_bits(input logic signed [AccW-1:0] value);
    return value[AccW-1] ? ~value : value;
  endfunction

endpackage
