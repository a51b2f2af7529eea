// Prefilter and DFE solver sizes, number formats and the solver's operation record.
package pyr_pre_pkg;

  import pyr_pkg::*;

  // FILTER AND SYSTEM
  localparam int unsigned FfTaps = 16;
  localparam int unsigned FfIdxW = 4;
  localparam int unsigned Band = MaxTaps - 1;  // lower bandwidth of the system and its factor
  localparam int unsigned RamDepth = FfTaps * 8;  // column m, entry d: d < 7 band, d = 7 vector
  localparam int unsigned RamAddrW = 7;
  localparam int unsigned VecEntry = 7;

  // NUMBER FORMATS
  localparam int unsigned OpW = 32;  // operands: Q1.30 factor, Q10.21 filter
  localparam int unsigned HalfW = 16;
  localparam int unsigned ProdW = 48;  // one real product, a*b/2^16 less the low partial
  localparam int unsigned CombW = ProdW + 1;
  localparam int unsigned AccW = 52;  // accumulator, Q2.44 in the factorization
  localparam int unsigned StoreW = 48;  // accumulator values kept in the RAM and registers
  localparam int unsigned WideW = AccW + 16;  // post-shift with room for a left shift
  localparam int unsigned ShiftW = 7;  // signed post-shift, right when positive
  localparam int unsigned NormPowerW = 36;
  localparam int unsigned ExpW = 5;  // normalization exponent e
  localparam int unsigned MantW = 24;  // square root mantissa, Q1.23
  localparam int unsigned RsqrtInW = 48;
  localparam int unsigned RsqrtExpW = 5;
  localparam int unsigned FirAccW = 37;
  localparam int unsigned S2FloorShift = 16;
  localparam logic [RsqrtInW-1:0] PivotMin = RsqrtInW'(1) << 24;
  localparam logic [RsqrtInW-1:0] PivotMax = '1;
  localparam int unsigned OutScaleShift = 9;  // 2^12 output scale less 21 filter fraction bits
  localparam int unsigned RndShift = 14;  // Q2.44 to Q1.30, Q.35 to Q10.21
  localparam int unsigned Sigma2Shift = 20;  // 2^24 (g0 - g0^2) from Q2.44
  localparam int unsigned InvShiftBase = 8;
  localparam int unsigned RsqrtLatency = 12;

  // PIPELINE
  // An operation issued in cycle t writes its result at the end of cycle t + ResultAge, and a
  // reader issued from t + ResultAge on sees it.
  localparam int unsigned ResultAge = 12;
  localparam int unsigned MacLatency = 10;

  localparam logic signed [OpW-1:0] OpMax = 32'sh7FFF_FFFF;
  localparam logic signed [HalfW-1:0] TapMax = 16'sh7FFF;

  typedef logic signed [OpW-1:0] op_val_t;
  typedef logic signed [AccW-1:0] acc_val_t;
  typedef logic signed [StoreW-1:0] store_val_t;

  typedef struct packed {
    op_val_t im;
    op_val_t re;
  } op_cplx_t;

  typedef struct packed {
    acc_val_t im;
    acc_val_t re;
  } acc_cplx_t;

  typedef struct packed {
    store_val_t im;
    store_val_t re;
  } store_cplx_t;

  // OPERATION RECORD
  typedef enum logic [3:0] {
    SRC_ZERO  = 4'd0,
    SRC_RAM   = 4'd1,
    SRC_FRESH = 4'd2,
    SRC_LREG  = 4'd3,
    SRC_FREG  = 4'd4,
    SRC_TREG  = 4'd5,
    SRC_GREG  = 4'd6,
    SRC_CTAP  = 4'd7,
    SRC_FQ    = 4'd8,
    SRC_INV   = 4'd9,
    SRC_ONE30 = 4'd10,
    SRC_ONE21 = 4'd11,
    SRC_ONE16 = 4'd12
  } src_e;

  typedef enum logic [2:0] {
    FMT_OP   = 3'd0,  // low 32 bits of each part
    FMT_ACC  = 3'd1,  // Q2.44 rounded to Q1.30
    FMT_HI16 = 3'd2,  // 16-bit value in the upper half
    FMT_SX16 = 3'd3,  // 16-bit value sign-extended
    FMT_CN   = 3'd4   // tap shifted up by 30 - e
  } fmt_e;

  typedef enum logic [2:0] {
    INIT_ZERO  = 3'd0,
    INIT_CHAIN = 3'd1,
    INIT_RAM   = 3'd2,
    INIT_FRESH = 3'd3,
    INIT_GREG  = 3'd4,
    INIT_S2N   = 3'd5
  } init_e;

  typedef enum logic [1:0] {
    POST_ACC = 2'd0,  // accumulator value, no shift
    POST_OP  = 2'd1,  // shift, round, saturate to 32 bits
    POST_16  = 2'd2,  // shift, round, saturate to 16 bits
    POST_U32 = 2'd3   // shift, round, clamp to 0 .. 2^32 - 1
  } post_e;

  typedef enum logic [2:0] {
    SH_ZERO = 3'd0,
    SH_RND  = 3'd1,
    SH_S2   = 3'd2,
    SH_INV  = 3'd3,
    SH_Q    = 3'd4,
    SH_OUT  = 3'd5
  } shift_e;

  typedef enum logic [3:0] {
    DEST_NONE  = 4'd0,
    DEST_LREG  = 4'd1,
    DEST_FRESH = 4'd2,
    DEST_FREG  = 4'd3,
    DEST_TREG  = 4'd4,
    DEST_GREG  = 4'd5,
    DEST_NORM  = 4'd6,
    DEST_S2OUT = 4'd7,
    DEST_FQ    = 4'd8,
    DEST_BREG  = 4'd9
  } dest_e;

  typedef struct packed {
    logic                valid;
    src_e                a_src;
    logic [FfIdxW-1:0]   a_idx;
    fmt_e                a_fmt;
    src_e                b_src;
    logic [FfIdxW-1:0]   b_idx;
    fmt_e                b_fmt;
    logic                b_conj;
    init_e               init_src;
    logic [2:0]          init_idx;
    logic                ram_rd;
    logic [RamAddrW-1:0] ram_raddr;
    logic                negate;
    logic                keep;       // leave the sum in the accumulator for the next operation
    post_e               post;
    shift_e              shift_src;
    logic [FfIdxW-1:0]   shift_idx;
    logic                ram_wr;
    logic [RamAddrW-1:0] ram_waddr;
    dest_e               dest;
    logic [FfIdxW-1:0]   dest_idx;
    logic                pivot;      // result is the next pivot, sent to the square root
  } op_t;

  // Write-back part of an operation, carried beside the arithmetic.
  typedef struct packed {
    logic                ram_wr;
    logic [RamAddrW-1:0] ram_waddr;
    dest_e               dest;
    logic [FfIdxW-1:0]   dest_idx;
    logic                pivot;
  } wb_t;

  // REGISTER NAMES FOR THE HAZARD CHECK
  localparam int unsigned RegIdW = 6;

  function automatic logic [RegIdW-1:0] src_reg_id(input src_e src, input logic [FfIdxW-1:0] idx);
    case (src)
      SRC_LREG: src_reg_id = {3'd0, idx[2:0]};
      SRC_FRESH: src_reg_id = {3'd1, idx[2:0]};
      SRC_FREG: src_reg_id = {2'd1, idx};
      SRC_FQ: src_reg_id = {2'd2, idx};
      SRC_TREG: src_reg_id = 6'd48;
      SRC_GREG: src_reg_id = 6'd49;
      default: src_reg_id = '1;
    endcase
  endfunction

  function automatic logic src_is_reg(input src_e src);
    src_is_reg = (src == SRC_LREG) || (src == SRC_FRESH) || (src == SRC_FREG) || (src == SRC_FQ) ||
        (src == SRC_TREG) || (src == SRC_GREG);
  endfunction

  function automatic logic [RegIdW-1:0] dest_reg_id(input dest_e dest,
                                                    input logic [FfIdxW-1:0] idx);
    case (dest)
      DEST_LREG: dest_reg_id = {3'd0, idx[2:0]};
      DEST_FRESH: dest_reg_id = {3'd1, idx[2:0]};
      DEST_FREG: dest_reg_id = {2'd1, idx};
      DEST_FQ: dest_reg_id = {2'd2, idx};
      DEST_TREG: dest_reg_id = 6'd48;
      DEST_GREG: dest_reg_id = 6'd49;
      default: dest_reg_id = '1;
    endcase
  endfunction

  function automatic logic [RegIdW-1:0] init_reg_id(input init_e src, input logic [2:0] idx);
    case (src)
      INIT_FRESH: init_reg_id = {3'd1, idx};
      INIT_GREG: init_reg_id = 6'd49;
      default: init_reg_id = '1;
    endcase
  endfunction

  // POST-SHIFT
  // A positive shift s divides by 2^s, and the caller has already added 2^(s-1) to round half
  // up. A shift of zero or below multiplies by 2^-s.
  function automatic logic signed [WideW-1:0] post_shift(input logic signed [AccW-1:0] value,
                                                         input logic signed [ShiftW-1:0] shift);
    logic signed [WideW-1:0] wide;
    wide = WideW'(value);
    if (shift > 0) begin
      post_shift = wide >>> shift;
    end else begin
      post_shift = wide <<< (-shift);
    end
  endfunction

  function automatic logic [AccW-1:0] round_const(input logic signed [ShiftW-1:0] shift);
    round_const = (shift > 0) ? (AccW'(1) << (shift - 1)) : '0;
  endfunction

  // Saturation by the sign bits alone: a value fits W bits when its bits from W - 1 up are
  // equal. The signed modes are symmetric, so -2^(W-1) becomes -(2^(W-1) - 1).
  function automatic logic signed [AccW-1:0] saturate_signed(input logic signed [WideW-1:0] value,
                                                             input int unsigned width);
    logic upper_ones;
    logic upper_zeros;
    logic lower_zeros;
    upper_ones  = 1'b1;
    upper_zeros = 1'b1;
    lower_zeros = 1'b1;
    for (int unsigned bit_index = 0; bit_index < WideW; bit_index++) begin
      if (bit_index >= width - 1) begin
        upper_ones  = upper_ones && value[bit_index];
        upper_zeros = upper_zeros && !value[bit_index];
      end else begin
        lower_zeros = lower_zeros && !value[bit_index];
      end
    end
    if (upper_zeros || (upper_ones && !lower_zeros)) begin
      saturate_signed = AccW'(value);
    end else if (value[WideW-1]) begin
      saturate_signed = -((AccW'(1) <<< (width - 1)) - AccW'(1));
    end else begin
      saturate_signed = (AccW'(1) <<< (width - 1)) - AccW'(1);
    end
  endfunction

  function automatic logic signed [AccW-1:0] post_saturate(input logic signed [WideW-1:0] value,
                                                           input post_e mode);
    case (mode)
      POST_OP: post_saturate = saturate_signed(value, OpW);
      POST_16: post_saturate = saturate_signed(value, HalfW);
      POST_U32: begin
        if (value[WideW-1]) begin
          post_saturate = '0;
        end else if (value[WideW-1:32] != '0) begin
          post_saturate = AccW'(64'h0000_0000_FFFF_FFFF);
        end else begin
          post_saturate = AccW'(value);
        end
      end
      default: post_saturate = AccW'(value);
    endcase
  endfunction

endpackage
