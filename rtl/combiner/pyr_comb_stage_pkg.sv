// Sizes, number formats and operation tags of the combiner stage.
package pyr_comb_stage_pkg;
  import pyr_pkg::*;
  import pyr_comb_pkg::*;

  // DOT PRODUCT ENGINE
  localparam int unsigned DotLanes = CombSize;
  localparam int unsigned DotW = 40;  // sum of eight 20 x 16 complex products
  localparam int unsigned DotLatency = 5;
  localparam int unsigned PointFrac = 16;  // constellation points and weights share Q.16

  typedef struct packed {
    logic signed [DotW-1:0] q;
    logic signed [DotW-1:0] i;
  } dot_sum_t;

  // DECISION-DIRECTED PASS
  // The update of decision j is applied UpdateLag symbols after its newest filter input was
  // formed, so z[m] uses the weights after the first m - ZLag updates of the pass.
  localparam int unsigned FfTaps = 16;
  localparam int unsigned UpdateLag = 2;
  localparam int unsigned ZLag = FfTaps - 1 + UpdateLag;
  localparam int unsigned ZRingDepth = 32;
  localparam int unsigned ZRingW = 5;
  localparam int unsigned ShiftW = 7;
  localparam int unsigned CountW = 8;

  // MEAN AND RESIDUAL SCALING
  localparam int unsigned ScaleInW = 44;
  localparam int unsigned RecipW = 20;
  localparam int unsigned RecipShift = 23;  // reciprocals are round(2^23 / count)
  localparam int unsigned ResW = 17;
  localparam int unsigned ZAhead = 6;  // residual z issued ahead of its tap sum

  // 8PSK sector boundary: tan(pi/8) in Q.16
  localparam int unsigned TanEighth = 27146;
  localparam int signed PointDiag = 46341;  // cos(pi/4) in Q.16
  localparam int signed PointOne = 65536;

  // OUTPUT BUFFER
  localparam int unsigned OutDepth = 8;

  // OPERATIONS
  typedef enum logic [3:0] {
    OP_POWER,  // sum of |x|^2 over the streams
    OP_DTRAIN,  // training reference d = sum h_ref[k] a[n-k]
    OP_CTAP,  // trained channel tap, w^H h[.][k]
    OP_RZ,  // training residual, z = w^H x
    OP_RC,  // training residual, sum c[k] a[n-k]
    OP_Z,  // decision-directed z = w^H x
    OP_YLO,  // feedforward taps 0 to 7
    OP_YHI,  // feedforward taps 8 to 15
    OP_FB,  // feedback of past decisions
    OP_DPART,  // reference of past decisions, taps 1 to L-1
    OP_C0P1,  // c[0] times point 1
    OP_FETCH,  // input vector of an update, no product
    OP_FTAP,  // final channel tap
    OP_FRZ,  // final residual, z = w^H x
    OP_FRC,  // final residual, sum c[k] a[n-k]
    OP_REC  // recombination z = w^H x
  } op_kind_e;

  typedef struct packed {
    op_kind_e          kind;
    logic [ZAddrW-1:0] index;
  } op_tag_t;

  // One request for the shared read port and dot product engine.
  typedef struct packed {
    logic              valid;
    op_kind_e          kind;
    logic [ZAddrW-1:0] index;
    logic              read;
    logic [ZAddrW-1:0] entry;
  } op_req_t;

  function automatic logic is_final_op(input op_kind_e kind);
    return (kind == OP_FTAP) || (kind == OP_FRZ) || (kind == OP_FRC) || (kind == OP_REC);
  endfunction

  // JOB GEOMETRY
  function automatic logic [TapsW-1:0] taps_of(input logic [TapsW-1:0] field);
    return (field == '0) ? TapsW'(MaxTaps) : field;
  endfunction

  // 27 - L training updates on the midamble
  function automatic logic [4:0] train_count_of(input logic [TapsW-1:0] taps);
    return 5'(MidambleLen + 1) - 5'(taps);
  endfunction

  // entry of training symbol L - 1
  function automatic logic [7:0] first_train_entry_of(input logic [7:0] train_start,
                                                      input logic [TapsW-1:0] taps);
    return train_start + 8'(taps) - 8'd1 + 8'(ZPad);
  endfunction

  function automatic logic [2:0] train_point(input logic [MidambleLen-1:0] bits,
                                             input logic [4:0] index);
    logic bit_value;
    bit_value = 1'b0;
    for (int unsigned i = 0; i < MidambleLen; i++) begin
      if (index == 5'(i)) begin
        bit_value = bits[i];
      end
    end
    return {bit_value, 2'b00};
  endfunction

  // Tap read decoded over the MaxTaps entries
  function automatic ch_iq_t tap_at(input taps_t taps, input logic [TapsW-1:0] index);
    tap_at = '0;
    for (int unsigned i = 0; i < MaxTaps; i++) begin
      if (index == TapsW'(i)) begin
        tap_at = taps[i];
      end
    end
  endfunction

  // Tap L - 1 - k of the L taps, for the left-going pass
  function automatic ch_iq_t tap_reversed(input taps_t taps, input logic [TapsW-1:0] num_taps,
                                          input logic [TapsW-1:0] k);
    return tap_at(taps, num_taps - TapsW'(1) - k);
  endfunction

  // round(2^23 / count) for the observation and residual counts of every L
  function automatic logic [RecipW-1:0] recip_of(input logic [4:0] count);
    unique case (count)
      5'd13:   return RecipW'(((1 << 24) / 13 + 1) / 2);
      5'd15:   return RecipW'(((1 << 24) / 15 + 1) / 2);
      5'd17:   return RecipW'(((1 << 24) / 17 + 1) / 2);
      5'd19:   return RecipW'(((1 << 24) / 19 + 1) / 2);
      5'd20:   return RecipW'(((1 << 24) / 20 + 1) / 2);
      5'd21:   return RecipW'(((1 << 24) / 21 + 1) / 2);
      5'd22:   return RecipW'(((1 << 24) / 22 + 1) / 2);
      5'd23:   return RecipW'(((1 << 24) / 23 + 1) / 2);
      5'd24:   return RecipW'(((1 << 24) / 24 + 1) / 2);
      5'd25:   return RecipW'(((1 << 24) / 25 + 1) / 2);
      default: return RecipW'(((1 << 24) / 26 + 1) / 2);
    endcase
  endfunction

  // Q.16 constellation point p, conjugated when conj is set.
  function automatic weight_t point_q16(input logic [2:0] p, input logic conj);
    weight_t pt;
    unique case (p)
      3'd0: begin
        pt.i = WeightW'(PointOne);
        pt.q = '0;
      end
      3'd1: begin
        pt.i = WeightW'(PointDiag);
        pt.q = WeightW'(PointDiag);
      end
      3'd2: begin
        pt.i = '0;
        pt.q = WeightW'(PointOne);
      end
      3'd3: begin
        pt.i = -WeightW'(PointDiag);
        pt.q = WeightW'(PointDiag);
      end
      3'd4: begin
        pt.i = -WeightW'(PointOne);
        pt.q = '0;
      end
      3'd5: begin
        pt.i = -WeightW'(PointDiag);
        pt.q = -WeightW'(PointDiag);
      end
      3'd6: begin
        pt.i = '0;
        pt.q = -WeightW'(PointOne);
      end
      default: begin
        pt.i = WeightW'(PointDiag);
        pt.q = -WeightW'(PointDiag);
      end
    endcase
    if (conj) pt.q = -pt.q;
    return pt;
  endfunction

  function automatic weight_t widen(input ch_iq_t value);
    weight_t w;
    w.i = WeightW'(value.i);
    w.q = WeightW'(value.q);
    return w;
  endfunction

  // Round half up by 16 bits and saturate symmetrically to a ch_iq_t part.
  function automatic logic signed [ChW-1:0] round_sat16(input logic signed [DotW:0] value);
    logic signed [DotW:0] rounded;
    rounded = (value + (DotW + 1)'(1 << (PointFrac - 1))) >>> PointFrac;
    if (rounded > (DotW + 1)'(32767)) return 16'sd32767;
    if (rounded < -(DotW + 1)'(32767)) return -16'sd32767;
    return rounded[ChW-1:0];
  endfunction

  function automatic ch_iq_t round_dot(input dot_sum_t sum);
    ch_iq_t value;
    value.i = round_sat16((DotW + 1)'(sum.i));
    value.q = round_sat16((DotW + 1)'(sum.q));
    return value;
  endfunction

endpackage
