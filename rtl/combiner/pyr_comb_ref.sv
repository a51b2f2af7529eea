// Reference channel of the MON4 combiner: whitened, power-iterated and scaled channel per burst.
module pyr_comb_ref
  import pyr_pkg::*;
  import pyr_comb_ref_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic                     in_valid,
    output logic                     in_ready,
    input  chan_result_t             in_chan,
    input  logic         [TapsW-1:0] in_num_taps,
    output logic                     out_valid,
    input  logic                     out_ready,
    output taps_t                    out_h_ref,
    output logic         [      2:0] out_stream
);

  // JOB CONTROL
  logic       busy_q;
  logic       out_valid_q;
  logic [1:0] prep_q;
  logic [3:0] num_taps_q;
  logic       accept;
  logic       deliver;
  logic       seq_start;
  logic       run_done;
  logic       running;

  // Both handshakes are held low while either reset is asserted.
  assign in_ready  = rst_n && !busy_q && !clear;
  assign accept    = in_valid && in_ready;
  assign out_valid = out_valid_q && !clear;
  assign deliver   = out_valid && out_ready;
  assign seq_start = (prep_q == 2'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      out_valid_q <= 1'b0;
      prep_q      <= '0;
      num_taps_q  <= 4'd7;
    end else if (clear) begin
      busy_q      <= 1'b0;
      out_valid_q <= 1'b0;
      prep_q      <= '0;
    end else begin
      if (accept) begin
        busy_q     <= 1'b1;
        prep_q     <= 2'd1;
        num_taps_q <= (in_num_taps == '0) ? 4'd7 : {1'b0, in_num_taps};
      end else if (prep_q != '0) begin
        prep_q <= (prep_q == 2'd2) ? 2'd0 : prep_q + 1'b1;
      end
      if (run_done) begin
        out_valid_q <= 1'b1;
      end else if (deliver) begin
        out_valid_q <= 1'b0;
        busy_q      <= 1'b0;
      end
    end
  end

  // WORK STORE
  xval_t x_q[NumX];
  xval_t x_load[NumX];

  // Lower triangle from the upper one, diagonal real and not negative, taps conjugated.
  always_comb begin
    for (int unsigned addr = 0; addr < NumX; addr++) begin
      x_load[addr] = '0;
    end
    for (int unsigned row = 0; row < MaxStreams; row++) begin
      for (int unsigned col = 0; col <= row; col++) begin
        ch_iq_t entry;
        entry = in_chan.covariance[8*col-col*(col-1)/2+(row-col)];
        if (row == col) begin
          x_load[cov_addr(row, col)].i = entry.i[ChW-1] ? '0 : XW'(entry.i);
        end else begin
          x_load[cov_addr(row, col)].i = XW'(entry.i);
          x_load[cov_addr(row, col)].q = -XW'(entry.q);
        end
      end
    end
    for (int unsigned tap = 0; tap < MaxTaps; tap++) begin
      for (int unsigned stream = 0; stream < MaxStreams; stream++) begin
        if (tap < ((in_num_taps == '0) ? MaxTaps : int'(in_num_taps))) begin
          x_load[tap_addr(tap, stream)].i = XW'(in_chan.h[stream][tap].i);
          x_load[tap_addr(tap, stream)].q = -XW'(in_chan.h[stream][tap].q);
        end
      end
    end
  end

  // LANES
  lane_ctl_t [Lanes-1:0]           issue_ctl;
  bcast_t                          issue_bcast;
  logic      [Lanes-1:0][NumX-1:0] issue_a_select;  // decoded issue_ctl.a_addr
  logic      [ NumX-1:0]           issue_bcast_select;  // decoded issue_bcast.addr
  lane_ctl_t [Lanes-1:0]           acc_ctl;
  xval_t     [Lanes-1:0]           lane_a;
  bval_t     [Lanes-1:0]           lane_b;
  acc_t      [Lanes-1:0]           lane_init;
  logic      [Lanes-1:0]           res_valid;
  dst_e      [Lanes-1:0]           res_dst;
  xaddr_t    [Lanes-1:0]           res_addr;
  acc_t      [Lanes-1:0]           res_value;
  logic      [Lanes-1:0]           lane_busy;
  logic                            lanes_busy;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    pyr_comb_ref_lane u_lane (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (clear),
        .in_ctl   (issue_ctl[lane]),
        .in_a     (lane_a[lane]),
        .in_b     (lane_b[lane]),
        .acc_ctl  (acc_ctl[lane]),
        .acc_init (lane_init[lane]),
        .res_valid(res_valid[lane]),
        .res_dst  (res_dst[lane]),
        .res_addr (res_addr[lane]),
        .res_value(res_value[lane]),
        .busy     (lane_busy[lane])
    );
  end

  assign lanes_busy = |lane_busy;

  always_ff @(posedge clk) begin
    if (accept) begin
      for (int unsigned addr = 0; addr < NumX; addr++) begin
        x_q[addr] <= x_load[addr];
      end
    end else begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (res_valid[lane] && (res_dst[lane] == D_X)) begin
          x_q[res_addr[lane]].i <= XW'(res_value[lane].i);
          x_q[res_addr[lane]].q <= XW'(res_value[lane].q);
        end
      end
    end
  end

  // BLOCK EXPONENTS
  // The covariance is scaled so that its trace lies in [2^17, 2^18) of 2^18, the taps so
  // that their largest part lies in [2^11, 2^12) of 2^16. The whitened taps then stay below 2.
  logic        [      18:0] trace_q;
  logic        [    XW-1:0] tap_bits_q;
  logic signed [ShiftW-1:0] cov_shift_q;
  logic signed [ShiftW-1:0] tap_shift_q;
  logic                     cov_zero_q;
  logic        [  AccW-1:0] load_q;
  logic        [      18:0] trace_sum;
  logic        [    XW-1:0] tap_bits;
  logic        [ LeadW-1:0] trace_lead;

  always_comb begin
    trace_sum = '0;
    for (int unsigned row = 0; row < MaxStreams; row++) begin
      trace_sum = trace_sum + 19'(unsigned'(x_q[cov_addr(row, row)].i));
    end
    tap_bits = '0;
    for (int unsigned tap = 0; tap < MaxTaps; tap++) begin
      for (int unsigned stream = 0; stream < MaxStreams; stream++) begin
        tap_bits = tap_bits | XW'(mag_bits(AccW'(x_q[tap_addr(tap, stream)].i))) |
            XW'(mag_bits(AccW'(x_q[tap_addr(tap, stream)].q)));
      end
    end
  end

  assign trace_lead = lead_one(AccW'(trace_q));

  always_ff @(posedge clk) begin
    if (prep_q == 2'd1) begin
      trace_q    <= trace_sum;
      tap_bits_q <= tap_bits;
    end
    if (prep_q == 2'd2) begin
      cov_zero_q  <= (trace_q == '0);
      cov_shift_q <= ShiftW'(int'(trace_lead) - 15);
      tap_shift_q <= ShiftW'(int'(lead_one(AccW'(tap_bits_q))) - 11);
      if (trace_q == '0) begin
        load_q <= AccW'(1) << (15 + 14);
      end else begin
        load_q <= shift_round(AccW'(trace_q), ShiftW'(int'(trace_lead) - 10), 20) << 14;
      end
    end
  end

  // OPERANDS
  logic [    EnW-1:0] energy_q      [MaxStreams];
  acc_t               vec_w_q       [MaxStreams];
  acc_t               vec_y_q       [MaxStreams];
  logic [  LeadW-1:0] lead_w_q;
  logic [  LeadW-1:0] lead_y_q;
  logic [  MantW-1:0] pivot_mant_q;
  logic [RsqExpW-1:0] pivot_exp_q;
  logic               pivot_valid_q;
  logic [  MantW-1:0] mant_e_q;
  logic [RsqExpW-1:0] exp_e_q;
  logic [  MantW-1:0] mant_n_q;
  logic [RsqExpW-1:0] exp_n_q;
  logic [  MantW-1:0] mant_p_q;
  logic [RsqExpW-1:0] exp_p_q;
  logic               have_n_q;
  logic               have_p_q;
  logic [  MantW-1:0] energy_mant_q;
  logic [  LeadW-1:0] energy_lead_q;
  logic [        2:0] wstream_q;
  logic [        2:0] kmax_q;

  function automatic xval_t normalize(input xval_t raw, input logic signed [ShiftW-1:0] sh);
    xval_t result;
    result.i = XW'(shift_round(AccW'(raw.i), sh, XW));
    result.q = XW'(shift_round(AccW'(raw.q), sh, XW));
    return result;
  endfunction

  function automatic bval_t to_b(input acc_t value, input logic signed [ShiftW-1:0] sh);
    bval_t result;
    result.i = BW'(shift_round(value.i, sh, BW));
    result.q = BW'(shift_round(value.q, sh, BW));
    return result;
  endfunction

  function automatic bval_t real_b(input logic [MantW-1:0] mant);
    return '{q: '0, i: $signed(mant)};
  endfunction

  function automatic acc_t widen(input xval_t value);
    return '{q: AccW'(value.q), i: AccW'(value.i)};
  endfunction

  bval_t bcast_value;
  xval_t bcast_x;

  // Work store reads are an AND-OR over the decoded address.
  function automatic logic [$bits(xval_t)-1:0] pick(input xval_t entry, input logic select);
    return select ? entry : '0;
  endfunction

  always_comb begin
    logic [$bits(xval_t)-1:0] bits;
    bits = '0;
    for (int unsigned i = 0; i < NumX; i++) begin
      bits = bits | pick(x_q[i], issue_bcast_select[i]);
    end
    bcast_x = bits;
  end

  always_comb begin
    case (issue_bcast.mode)
      B_X:     bcast_value = to_b(widen(bcast_x), 7'sd2);
      B_PIVOT: bcast_value = real_b(pivot_mant_q);
      B_VW:    bcast_value = to_b(vec_w_q[issue_bcast.addr[2:0]], ShiftW'(int'(lead_w_q) - 14));
      B_VY:    bcast_value = to_b(vec_y_q[issue_bcast.addr[2:0]], ShiftW'(int'(lead_y_q) - 14));
      B_MN:    bcast_value = real_b(mant_n_q);
      B_MP:    bcast_value = real_b(mant_p_q);
      B_ME:    bcast_value = real_b(mant_e_q);
      default: bcast_value = '{q: '0, i: BOne};
    endcase
  end

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      xval_t                     raw;
      logic  [$bits(xval_t)-1:0] bits;
      bits = '0;
      for (int unsigned i = 0; i < NumX; i++) begin
        bits = bits | pick(x_q[i], issue_a_select[lane][i]);
      end
      raw = bits;
      case (issue_ctl[lane].amode)
        A_INIT: begin
          if (issue_ctl[lane].a_addr < xaddr_t'(TapBase)) begin
            lane_a[lane] = cov_zero_q ? '0 : normalize(raw, cov_shift_q);
          end else begin
            lane_a[lane] = normalize(raw, tap_shift_q);
          end
        end
        A_RAW4:  lane_a[lane] = normalize(raw, -7'sd2);
        A_EM:    lane_a[lane] = '{q: '0, i: XW'(energy_mant_q)};
        A_ZERO:  lane_a[lane] = '0;
        default: lane_a[lane] = raw;
      endcase
      // A self product is issued only with the modes A_X and A_RAW4 (checker), so its b is
      // taken from the raw entry and stays off the path through the normalizing shift.
      if (issue_ctl[lane].self_b) begin
        lane_b[lane] = (issue_ctl[lane].amode == A_RAW4) ?
            to_b(widen(normalize(raw, -7'sd2)), 7'sd2) : to_b(widen(raw), 7'sd2);
      end else begin
        lane_b[lane] = bcast_value;
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      case (acc_ctl[lane].init)
        I_LOAD:  lane_init[lane] = '{q: '0, i: $signed(load_q)};
        I_VY:    lane_init[lane] = vec_y_q[3'(acc_ctl[lane].dst_addr - xaddr_t'(YBase))];
        default: lane_init[lane] = '0;
      endcase
    end
  end

  // RECIPROCAL SQUARE ROOT
  typedef enum logic [2:0] {
    TAG_NONE,
    TAG_PIVOT,
    TAG_E,
    TAG_N,
    TAG_P
  } tag_e;

  localparam int unsigned RsqLatency = 12;

  logic               rsq_in_valid;
  logic [    EnW-1:0] rsq_in_x;
  tag_e               rsq_in_tag;
  tag_e               tag_pipe_q    [RsqLatency];
  logic               rsq_out_valid;
  logic               rsq_out_zero;
  logic [       23:0] rsq_out_mant;
  logic [RsqExpW-1:0] rsq_out_exp;
  logic [  MantW-1:0] rsq_mant16;
  logic [       15:0] rsq_round;

  pyr_rsqrt #(
      .IN_W(EnW)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsq_in_valid),
      .in_x     (rsq_in_x),
      .out_valid(rsq_out_valid),
      .out_zero (rsq_out_zero),
      .out_mant (rsq_out_mant),
      .out_exp  (rsq_out_exp)
  );

  assign rsq_round  = 16'((rsq_out_mant + 24'd128) >> 8);
  assign rsq_mant16 = rsq_round[15] ? 16'h7FFF : rsq_round;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < RsqLatency; stage++) begin
        tag_pipe_q[stage] <= TAG_NONE;
      end
    end else if (clear) begin
      for (int unsigned stage = 0; stage < RsqLatency; stage++) begin
        tag_pipe_q[stage] <= TAG_NONE;
      end
    end else begin
      tag_pipe_q[0] <= rsq_in_valid ? rsq_in_tag : TAG_NONE;
      for (int unsigned stage = 1; stage < RsqLatency; stage++) begin
        tag_pipe_q[stage] <= tag_pipe_q[stage-1];
      end
    end
  end

  // SELECTIONS AND STEPS
  // A selection takes the first largest of up to eight energies and their sum in two
  // register stages, pairs first, then the rest of the tree.
  logic            step_start;
  op_e             step_op;
  logic            step_done;
  logic            pivot_used;
  op_e             sel_op_q;
  logic [     1:0] sel_phase_q;
  logic            vn_done_q;
  logic [     3:0] sel_len;
  logic [ EnW-1:0] pair_value_q [4];
  logic [     2:0] pair_index_q [4];
  logic [     3:0] pair_valid_q;
  logic [   EnW:0] pair_sum_q   [4];
  logic [ EnW-1:0] best_q;
  logic [     2:0] best_index_q;
  logic [ EnW-1:0] sum_q;
  logic [AccW-1:0] vec_bits;

  assign sel_len = (step_op == OP_SELY) ? num_taps_q : 4'd8;

  function automatic logic take_second(input logic first_valid, input logic [EnW-1:0] first_value,
                                       input logic second_valid,
                                       input logic [EnW-1:0] second_value);
    return second_valid && (!first_valid || (second_value > first_value));
  endfunction

  always_comb begin
    vec_bits = '0;
    for (int unsigned index = 0; index < MaxStreams; index++) begin
      if (step_op == OP_VNW) begin
        vec_bits = vec_bits | mag_bits(vec_w_q[index].i) | mag_bits(vec_w_q[index].q);
      end else if (index < int'(num_taps_q)) begin
        vec_bits = vec_bits | mag_bits(vec_y_q[index].i) | mag_bits(vec_y_q[index].q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_phase_q <= '0;
      sel_op_q    <= OP_DONE;
      vn_done_q   <= 1'b0;
    end else if (clear) begin
      sel_phase_q <= '0;
      vn_done_q   <= 1'b0;
    end else begin
      vn_done_q <= step_start && ((step_op == OP_VNW) || (step_op == OP_VNY));
      if (step_start && (step_op != OP_VNW) && (step_op != OP_VNY)) begin
        sel_phase_q <= 2'd1;
        sel_op_q    <= step_op;
      end else if (sel_phase_q != '0) begin
        sel_phase_q <= sel_phase_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step_start) begin
      for (int unsigned pair = 0; pair < 4; pair++) begin
        logic valid_low;
        logic valid_high;
        valid_low  = (2 * pair < int'(sel_len));
        valid_high = (2 * pair + 1 < int'(sel_len));
        if (take_second(valid_low, energy_q[2*pair], valid_high, energy_q[2*pair+1])) begin
          pair_value_q[pair] <= energy_q[2*pair+1];
          pair_index_q[pair] <= 3'(2 * pair + 1);
        end else begin
          pair_value_q[pair] <= energy_q[2*pair];
          pair_index_q[pair] <= 3'(2 * pair);
        end
        pair_valid_q[pair] <= valid_low;
        pair_sum_q[pair]   <= (valid_low ? (EnW + 1)'(energy_q[2*pair]) : '0)
            + (valid_high ? (EnW + 1)'(energy_q[2*pair+1]) : '0);
      end
    end
    if (sel_phase_q == 2'd1) begin
      logic [EnW-1:0] value_low;
      logic [EnW-1:0] value_high;
      logic [    2:0] index_low;
      logic [    2:0] index_high;
      logic           valid_high;
      if (take_second(pair_valid_q[0], pair_value_q[0], pair_valid_q[1], pair_value_q[1])) begin
        value_low = pair_value_q[1];
        index_low = pair_index_q[1];
      end else begin
        value_low = pair_value_q[0];
        index_low = pair_index_q[0];
      end
      if (take_second(pair_valid_q[2], pair_value_q[2], pair_valid_q[3], pair_value_q[3])) begin
        value_high = pair_value_q[3];
        index_high = pair_index_q[3];
      end else begin
        value_high = pair_value_q[2];
        index_high = pair_index_q[2];
      end
      valid_high = pair_valid_q[2];
      if (take_second(1'b1, value_low, valid_high, value_high)) begin
        best_q       <= value_high;
        best_index_q <= index_high;
      end else begin
        best_q       <= value_low;
        best_index_q <= index_low;
      end
      // Only the tap energies are summed for use, and seven of them stay below 2^36.
      sum_q <= EnW'(pair_sum_q[0] + pair_sum_q[1]) + EnW'(pair_sum_q[2] + pair_sum_q[3]);
    end
    if (step_start && (step_op == OP_VNW)) begin
      lead_w_q <= lead_one(vec_bits);
    end
    if (step_start && (step_op == OP_VNY)) begin
      lead_y_q <= lead_one(vec_bits);
    end
    if (sel_phase_q == 2'd2) begin
      case (sel_op_q)
        OP_SELRAW: begin
          energy_lead_q <= lead_one(AccW'(best_q));
          energy_mant_q <= MantW'(shift_round(
              AccW'(best_q), ShiftW'(int'(lead_one(AccW'(best_q))) - 14), MantW
          ));
        end
        OP_SELW: wstream_q <= best_index_q;
        OP_SELY: kmax_q <= best_index_q;
        default: ;
      endcase
    end
  end

  assign step_done = vn_done_q || (sel_phase_q == 2'd3);

  always_comb begin
    rsq_in_valid = 1'b0;
    rsq_in_x     = '0;
    rsq_in_tag   = TAG_NONE;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (res_valid[lane] && (res_dst[lane] == D_PIVOT)) begin
        rsq_in_valid = 1'b1;
        rsq_in_tag   = TAG_PIVOT;
        if (res_value[lane].i < $signed(AccW'(PivotFloor))) begin
          rsq_in_x = PivotFloor;
        end else begin
          rsq_in_x = EnW'(res_value[lane].i);
        end
      end
    end
    if (sel_phase_q == 2'd2) begin
      case (sel_op_q)
        OP_SELRAW: begin
          rsq_in_valid = 1'b1;
          rsq_in_x     = best_q;
          rsq_in_tag   = TAG_E;
        end
        OP_SELY: begin
          rsq_in_valid = 1'b1;
          rsq_in_x     = sum_q;
          rsq_in_tag   = TAG_N;
        end
        default: ;
      endcase
    end
    if ((sel_phase_q == 2'd3) && (sel_op_q == OP_SELY)) begin
      rsq_in_valid = 1'b1;
      rsq_in_x     = best_q;
      rsq_in_tag   = TAG_P;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pivot_valid_q <= 1'b0;
      have_n_q      <= 1'b0;
      have_p_q      <= 1'b0;
    end else if (clear || accept) begin
      pivot_valid_q <= 1'b0;
      have_n_q      <= 1'b0;
      have_p_q      <= 1'b0;
    end else begin
      if (rsq_out_valid && (tag_pipe_q[RsqLatency-1] == TAG_PIVOT)) begin
        pivot_valid_q <= 1'b1;
      end else if (pivot_used) begin
        pivot_valid_q <= 1'b0;
      end
      if (rsq_out_valid && (tag_pipe_q[RsqLatency-1] == TAG_N)) begin
        have_n_q <= 1'b1;
      end
      if (rsq_out_valid && (tag_pipe_q[RsqLatency-1] == TAG_P)) begin
        have_p_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rsq_out_valid) begin
      case (tag_pipe_q[RsqLatency-1])
        TAG_PIVOT: begin
          pivot_mant_q <= rsq_out_zero ? '0 : rsq_mant16;
          pivot_exp_q  <= rsq_out_exp;
        end
        TAG_E: begin
          mant_e_q <= rsq_out_zero ? '0 : rsq_mant16;
          exp_e_q  <= rsq_out_exp;
        end
        TAG_N: begin
          mant_n_q <= rsq_out_zero ? '0 : rsq_mant16;
          exp_n_q  <= rsq_out_exp;
        end
        TAG_P: begin
          mant_p_q <= rsq_out_zero ? '0 : rsq_mant16;
          exp_p_q  <= rsq_out_exp;
        end
        default: ;
      endcase
    end
  end

  // RESULTS
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (res_valid[lane]) begin
        case (res_dst[lane])
          D_E: begin
            if (res_value[lane].i < 0) begin
              energy_q[res_addr[lane][2:0]] <= '0;
            end else begin
              energy_q[res_addr[lane][2:0]] <= EnW'(res_value[lane].i);
            end
          end
          D_VW:    vec_w_q[res_addr[lane][2:0]] <= res_value[lane];
          D_VY:    vec_y_q[res_addr[lane][2:0]] <= res_value[lane];
          default: ;
        endcase
      end
    end
  end

  taps_t h_ref_q;

  always_ff @(posedge clk) begin
    if (accept) begin
      h_ref_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (res_valid[lane] && (res_dst[lane] == D_OUT)) begin
          h_ref_q[res_addr[lane][2:0]].i <= ChW'(res_value[lane].i);
          h_ref_q[res_addr[lane][2:0]].q <= -ChW'(res_value[lane].q);
        end
      end
    end
  end

  assign out_h_ref  = h_ref_q;
  assign out_stream = wstream_q;

  // SEQUENCER
  logic signed [ShiftW-1:0] copy_shift;
  logic signed [ShiftW-1:0] final_shift;

  assign copy_shift = ShiftW'(int'(lead_y_q) - 15);
  assign final_shift = ShiftW'(int'(exp_n_q) + int'(exp_p_q) + int'(exp_e_q) - int'(energy_lead_q));

  pyr_comb_ref_seq u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (clear),
      .start             (seq_start),
      .num_taps          (num_taps_q),
      .wstream           (wstream_q),
      .kmax              (kmax_q),
      .pivot_valid       (pivot_valid_q),
      .pivot_exp         (pivot_exp_q),
      .final_ready       (have_n_q && have_p_q),
      .copy_shift        (copy_shift),
      .final_shift       (final_shift),
      .lanes_busy        (lanes_busy),
      .step_done         (step_done),
      .issue_ctl         (issue_ctl),
      .issue_bcast       (issue_bcast),
      .issue_a_select    (issue_a_select),
      .issue_bcast_select(issue_bcast_select),
      .step_start        (step_start),
      .step_op           (step_op),
      .pivot_used        (pivot_used),
      .run_done          (run_done),
      .running           (running)
  );

  logic unused_top;

  assign unused_top = ^{running, issue_bcast.addr[XAddrW-1:3], in_chan.noise, in_chan.cov_exp, in_chan.snr_db, in_chan.cir_db, in_chan.freq_error};

endmodule
