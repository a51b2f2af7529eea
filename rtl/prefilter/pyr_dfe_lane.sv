// One direction of the DFE solver: band Cholesky with forward and back substitution on one wide MAC.
module pyr_dfe_lane
  import pyr_pkg::*;
  import pyr_pre_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  logic                        start,
    input  taps_t                       in_taps,
    input  logic        [  Sigma2W-1:0] in_sigma2,
    output logic                        busy,
    output logic                        done,
    output logic                        rsqrt_req_valid,
    output logic        [ RsqrtInW-1:0] rsqrt_req_x,
    input  logic                        rsqrt_resp_valid,
    input  logic        [    MantW-1:0] rsqrt_resp_mant,
    input  logic        [RsqrtExpW-1:0] rsqrt_resp_exp,
    output ch_iq_t      [   FfTaps-1:0] out_ff,
    output logic signed [   ShiftW-1:0] out_shift,
    output taps_t                       out_b,
    output logic        [  Sigma2W-1:0] out_sigma2
);

  localparam int unsigned PeakW = OpW - 1;
  localparam int unsigned PeakLenW = 5;
  localparam int unsigned NormW = NormPowerW + 1;
  localparam int unsigned NormLenW = 6;
  localparam int unsigned InvCountW = FfIdxW + 1;

  typedef struct packed {
    logic [MantW-1:0]     mant;
    logic [RsqrtExpW-1:0] exp;
  } inv_t;

  // SEQUENCER AND ISSUE
  op_t                seq_op;
  logic               seq_idle;
  logic               seq_draining;
  logic               op_valid_q;
  op_t                op_q;
  logic               issue;
  logic               fetch;
  logic               stall;
  logic               finish;
  logic [ResultAge:1] wb_valid_q;
  wb_t                wb_q         [1:ResultAge];

  assign fetch = !op_valid_q || issue;

  pyr_dfe_seq u_seq (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .start   (start && seq_idle),
      .advance (fetch && seq_op.valid),
      .finish  (finish),
      .op      (seq_op),
      .idle    (seq_idle),
      .draining(seq_draining)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
    end else if (clear) begin
      op_valid_q <= 1'b0;
    end else if (fetch) begin
      op_valid_q <= seq_op.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch && seq_op.valid) begin
      op_q <= seq_op;
    end
  end

  // HAZARDS
  // A reader must issue ResultAge cycles after the writer of its RAM word or register, and waits
  // for the normalization and for the square root of the latest pivot.
  logic norm_ready_q;
  logic pivot_pending_q;
  logic needs_norm;
  logic needs_inv;
  logic hazard;

  assign needs_norm = (op_q.a_fmt == FMT_CN) || (op_q.b_fmt == FMT_CN) || (op_q.init_src == INIT_S2N);
  assign needs_inv = (op_q.b_src == SRC_INV);

  always_comb begin
    hazard = 1'b0;
    for (int unsigned age = 1; age < ResultAge; age++) begin
      if (wb_valid_q[age]) begin
        if (op_q.ram_rd && wb_q[age].ram_wr && (wb_q[age].ram_waddr == op_q.ram_raddr)) begin
          hazard = 1'b1;
        end
        if (wb_q[age].dest != DEST_NONE) begin
          if (src_is_reg(
                  op_q.a_src
              ) && (src_reg_id(
                  op_q.a_src, op_q.a_idx
              ) == dest_reg_id(
                  wb_q[age].dest, wb_q[age].dest_idx
              ))) begin
            hazard = 1'b1;
          end
          if (src_is_reg(
                  op_q.b_src
              ) && (src_reg_id(
                  op_q.b_src, op_q.b_idx
              ) == dest_reg_id(
                  wb_q[age].dest, wb_q[age].dest_idx
              ))) begin
            hazard = 1'b1;
          end
          if (((op_q.init_src == INIT_FRESH) || (op_q.init_src == INIT_GREG)) && (init_reg_id(
                  op_q.init_src, op_q.init_idx
              ) == dest_reg_id(
                  wb_q[age].dest, wb_q[age].dest_idx
              ))) begin
            hazard = 1'b1;
          end
        end
      end
    end
  end

  assign stall = hazard || (needs_norm && !norm_ready_q) || (needs_inv && pivot_pending_q);
  assign issue = op_valid_q && !stall;

  // WRITE-BACK PIPE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q <= '0;
    end else if (clear) begin
      wb_valid_q <= '0;
    end else begin
      wb_valid_q <= {wb_valid_q[ResultAge-1:1], issue};
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      wb_q[1] <= '{
          ram_wr: op_q.ram_wr,
          ram_waddr: op_q.ram_waddr,
          dest: op_q.dest,
          dest_idx: op_q.dest_idx,
          pivot: op_q.pivot
      };
    end
    for (int unsigned age = 2; age <= ResultAge; age++) begin
      if (wb_valid_q[age-1]) begin
        wb_q[age] <= wb_q[age-1];
      end
    end
  end

  logic pipe_busy;

  always_comb begin
    pipe_busy = op_valid_q;
    pipe_busy = pipe_busy || (|wb_valid_q);
  end

  assign finish = seq_draining && !pipe_busy;

  // LANE STATE
  ch_iq_t      [  MaxTaps-1:0] ctap_q;
  logic        [  Sigma2W-1:0] sigma2_q;
  store_cplx_t [  MaxTaps-1:0] fresh_q;
  op_cplx_t    [   VecEntry:1] lreg_q;
  inv_t        [   FfTaps-1:0] inv_q;
  logic        [InvCountW-1:0] inv_count_q;
  op_cplx_t    [   FfTaps-1:0] freg_q;
  op_cplx_t                    treg_q;
  store_val_t                  greg_q;
  ch_iq_t      [   FfTaps-1:0] fq_q;
  ch_iq_t      [  MaxTaps-1:0] breg_q;
  logic        [  Sigma2W-1:0] s2out_q;
  logic        [    PeakW-1:0] peak_q;
  logic        [     ExpW-1:0] e_q;
  store_val_t                  s2n_q;
  logic                        done_q;

  always_ff @(posedge clk) begin
    if (start && seq_idle) begin
      ctap_q   <= in_taps;
      sigma2_q <= in_sigma2;
    end
  end

  // RAM: band entries in Q2.44, then factor entries and w in Q1.30
  logic                       ram_wr_en;
  logic        [RamAddrW-1:0] ram_wr_addr;
  store_cplx_t                ram_wr_data;
  store_cplx_t                ram_rd_data;
  acc_cplx_t                  result;
  logic                       result_valid;
  wb_t                        wb_out;
  logic                       wb_fire;

  assign wb_out = wb_q[ResultAge];
  assign wb_fire = wb_valid_q[ResultAge];

  assign ram_wr_en = wb_fire && wb_out.ram_wr;
  assign ram_wr_addr = wb_out.ram_waddr;
  assign ram_wr_data.re = StoreW'(result.re);
  assign ram_wr_data.im = StoreW'(result.im);

  pyr_ram_1r1w #(
      .DEPTH(RamDepth),
      .WIDTH($bits(store_cplx_t))
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (op_valid_q && op_q.ram_rd),
      .rd_addr(op_q.ram_raddr),
      .rd_data(ram_rd_data)
  );

  // I1 OPERAND FETCH
  logic                     iss_valid_q;
  op_t                      iss_q;
  logic signed [ShiftW-1:0] block_shift;
  logic signed [ShiftW-1:0] peak_shift;
  logic        [PeakLenW:0] peak_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_valid_q <= 1'b0;
    end else if (clear) begin
      iss_valid_q <= 1'b0;
    end else begin
      iss_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      iss_q <= op_q;
    end
  end

  // Block shift of the filter from the largest part of any tap: qs = len(peak) - 15.
  always_comb begin
    peak_len = '0;
    for (int unsigned bit_index = 0; bit_index < PeakW; bit_index++) begin
      if (peak_q[bit_index]) begin
        peak_len = (PeakLenW + 1)'(bit_index + 1);
      end
    end
  end

  assign peak_shift  = ShiftW'(peak_len) - ShiftW'(HalfW - 1);
  assign block_shift = ShiftW'(e_q) + ShiftW'(OutScaleShift) - peak_shift;

  function automatic store_cplx_t from_op(input op_cplx_t value);
    from_op.re = StoreW'(value.re);
    from_op.im = StoreW'(value.im);
  endfunction

  function automatic store_cplx_t from_tap(input ch_iq_t value);
    from_tap.re = StoreW'(value.i);
    from_tap.im = StoreW'(value.q);
  endfunction

  function automatic store_cplx_t from_real(input logic signed [StoreW-1:0] value);
    from_real.re = value;
    from_real.im = '0;
  endfunction

  // TABLE READS
  function automatic store_cplx_t fresh_entry(input store_cplx_t [MaxTaps-1:0] fresh,
                                              input logic [2:0] idx);
    fresh_entry = '0;
    for (int unsigned i = 0; i < MaxTaps; i++) begin
      if (idx == 3'(i)) begin
        fresh_entry = fresh[i];
      end
    end
  endfunction

  // Index 0 reads entry 1.
  function automatic op_cplx_t lreg_entry(input op_cplx_t [VecEntry:1] lreg, input logic [2:0] idx);
    lreg_entry = lreg[1];
    for (int unsigned i = 2; i <= VecEntry; i++) begin
      if (idx == 3'(i)) begin
        lreg_entry = lreg[i];
      end
    end
  endfunction

  function automatic store_cplx_t fetch_operand(
      input src_e src, input logic [FfIdxW-1:0] idx, input store_cplx_t ram,
      input store_cplx_t [MaxTaps-1:0] fresh, input op_cplx_t [VecEntry:1] lreg,
      input op_cplx_t [FfTaps-1:0] freg, input op_cplx_t treg, input store_val_t greg,
      input ch_iq_t [MaxTaps-1:0] ctap, input ch_iq_t [FfTaps-1:0] fq,
      input inv_t [FfTaps-1:0] inv);
    case (src)
      SRC_RAM: fetch_operand = ram;
      SRC_FRESH: fetch_operand = fresh_entry(fresh, idx[2:0]);
      SRC_LREG: fetch_operand = from_op(lreg_entry(lreg, idx[2:0]));
      SRC_FREG: fetch_operand = from_op(freg[idx]);
      SRC_TREG: fetch_operand = from_op(treg);
      SRC_GREG: fetch_operand = from_real(greg);
      SRC_CTAP: fetch_operand = (idx < 4'(MaxTaps)) ? from_tap(ctap[idx[2:0]]) : '0;
      SRC_FQ: fetch_operand = from_tap(fq[idx]);
      SRC_INV: fetch_operand = from_real(StoreW'({inv[idx].mant, 7'b0}));
      SRC_ONE30: fetch_operand = from_real(StoreW'(64'sd1 <<< 30));
      SRC_ONE21: fetch_operand = from_real(StoreW'(64'sd1 <<< 21));
      SRC_ONE16: fetch_operand = from_real(StoreW'(64'sd1 <<< 16));
      default: fetch_operand = '0;
    endcase
  endfunction

  logic                     fmt_valid_q;
  store_cplx_t              a_raw_q;
  store_cplx_t              b_raw_q;
  store_cplx_t              init_raw_q;
  fmt_e                     a_fmt_q;
  fmt_e                     b_fmt_q;
  logic                     conj_q;
  logic                     chain_q;
  logic                     keep_q;
  logic                     negate_q;
  post_e                    post_q;
  logic signed [ShiftW-1:0] shift_q;
  logic signed [ShiftW-1:0] shift_sel;
  store_cplx_t              init_sel;

  always_comb begin
    case (iss_q.shift_src)
      SH_RND: shift_sel = ShiftW'(RndShift);
      SH_S2: shift_sel = ShiftW'(Sigma2Shift);
      SH_INV: shift_sel = ShiftW'(inv_q[iss_q.shift_idx].exp) - ShiftW'(InvShiftBase);
      SH_Q: shift_sel = peak_shift;
      SH_OUT: shift_sel = block_shift;
      default: shift_sel = '0;
    endcase
  end

  always_comb begin
    case (iss_q.init_src)
      INIT_RAM: init_sel = ram_rd_data;
      INIT_FRESH: init_sel = fresh_entry(fresh_q, iss_q.init_idx);
      INIT_GREG: init_sel = from_real(greg_q);
      INIT_S2N: init_sel = from_real(s2n_q);
      default: init_sel = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fmt_valid_q <= 1'b0;
    end else if (clear) begin
      fmt_valid_q <= 1'b0;
    end else begin
      fmt_valid_q <= iss_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (iss_valid_q) begin
      a_raw_q <= fetch_operand(
          iss_q.a_src,
          iss_q.a_idx,
          ram_rd_data,
          fresh_q,
          lreg_q,
          freg_q,
          treg_q,
          greg_q,
          ctap_q,
          fq_q,
          inv_q
      );
      b_raw_q <= fetch_operand(
          iss_q.b_src,
          iss_q.b_idx,
          ram_rd_data,
          fresh_q,
          lreg_q,
          freg_q,
          treg_q,
          greg_q,
          ctap_q,
          fq_q,
          inv_q
      );
      init_raw_q <= init_sel;
      a_fmt_q <= iss_q.a_fmt;
      b_fmt_q <= iss_q.b_fmt;
      conj_q <= iss_q.b_conj;
      chain_q <= (iss_q.init_src == INIT_CHAIN);
      keep_q <= iss_q.keep;
      negate_q <= iss_q.negate;
      post_q <= iss_q.post;
      shift_q <= shift_sel;
    end
  end

  // I2 OPERAND FORMAT
  function automatic op_val_t format_part(input store_val_t value, input fmt_e fmt,
                                          input logic [ExpW-1:0] e);
    logic signed [StoreW-1:0] rounded;
    logic signed [OpW-1:0] tap;
    case (fmt)
      FMT_ACC: begin
        rounded = (value + StoreW'(1 << (RndShift - 1))) >>> RndShift;
        if (rounded > StoreW'(OpMax)) begin
          format_part = OpMax;
        end else if (rounded < -StoreW'(OpMax)) begin
          format_part = -OpMax;
        end else begin
          format_part = OpW'(rounded);
        end
      end
      FMT_HI16: format_part = {value[HalfW-1:0], HalfW'(0)};
      FMT_SX16: format_part = OpW'($signed(value[HalfW-1:0]));
      FMT_CN: begin
        tap = OpW'($signed(value[HalfW-1:0]));
        format_part = tap <<< (5'd30 - e);
      end
      default:  format_part = value[OpW-1:0];
    endcase
  endfunction

  op_cplx_t  mac_a;
  op_cplx_t  mac_b;
  acc_cplx_t mac_init;

  assign mac_a.re = format_part(a_raw_q.re, a_fmt_q, e_q);
  assign mac_a.im = format_part(a_raw_q.im, a_fmt_q, e_q);
  assign mac_b.re = format_part(b_raw_q.re, b_fmt_q, e_q);
  assign mac_b.im = format_part(b_raw_q.im, b_fmt_q, e_q);
  assign mac_init.re = AccW'(init_raw_q.re);
  assign mac_init.im = AccW'(init_raw_q.im);

  // MAC
  pyr_dfe_mac u_mac (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (fmt_valid_q),
      .in_a     (mac_a),
      .in_b     (mac_b),
      .in_conj  (conj_q),
      .in_init  (mac_init),
      .in_chain (chain_q),
      .in_keep  (keep_q),
      .in_negate(negate_q),
      .in_post  (post_q),
      .in_shift (shift_q),
      .out_valid(result_valid),
      .out_value(result)
  );

  // WRITE-BACK

  always_ff @(posedge clk) begin
    if (wb_fire) begin
      case (wb_out.dest)
        DEST_LREG:
        lreg_q[(wb_out.dest_idx[2:0]==3'd0)?3'd1 : wb_out.dest_idx[2:0]] <= '{
            re: OpW'(result.re),
            im: OpW'(result.im)
        };
        DEST_FRESH:
        fresh_q[wb_out.dest_idx[2:0]] <= '{re: StoreW'(result.re), im: StoreW'(result.im)};
        DEST_FREG: freg_q[wb_out.dest_idx] <= '{re: OpW'(result.re), im: OpW'(result.im)};
        DEST_TREG: treg_q <= '{re: OpW'(result.re), im: OpW'(result.im)};
        DEST_GREG: greg_q <= StoreW'(result.re);
        DEST_S2OUT: s2out_q <= Sigma2W'(result.re);
        DEST_FQ: fq_q[wb_out.dest_idx] <= '{i: ChW'(result.re), q: ChW'(result.im)};
        DEST_BREG: breg_q[wb_out.dest_idx[2:0]] <= '{i: ChW'(result.re), q: ChW'(result.im)};
        default: ;
      endcase
    end
  end

  // Peak magnitude of the filter parts, for its block shift.
  function automatic logic [PeakW-1:0] magnitude(input acc_val_t value);
    magnitude = value[AccW-1] ? PeakW'(-value) : PeakW'(value);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_q <= '0;
    end else if (clear || (start && seq_idle)) begin
      peak_q <= '0;
    end else if (wb_fire && (wb_out.dest == DEST_FREG)) begin
      if ((magnitude(result.re) > peak_q) && (magnitude(result.re) >= magnitude(result.im))) begin
        peak_q <= magnitude(result.re);
      end else if (magnitude(result.im) > peak_q) begin
        peak_q <= magnitude(result.im);
      end
    end
  end

  // NORMALIZATION
  // s2 = max(sigma2, power / 2^16, 1), E = power + s2, e = ceil(len(E) / 2), s2n = s2 2^(44 - 2e).
  logic [           2:0] norm_valid_q;
  logic [NormPowerW-1:0] power_n1;
  logic [   Sigma2W-1:0] s2_n1;
  logic [   Sigma2W-1:0] s2_n2;
  logic [     NormW-1:0] energy;
  logic [  NormLenW-1:0] energy_len;
  logic [      ExpW-1:0] e_n2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_q <= '0;
      norm_ready_q <= 1'b0;
    end else if (clear || (start && seq_idle)) begin
      norm_valid_q <= '0;
      norm_ready_q <= 1'b0;
    end else begin
      norm_valid_q <= {norm_valid_q[1:0], wb_fire && (wb_out.dest == DEST_NORM)};
      if (norm_valid_q[2]) begin
        norm_ready_q <= 1'b1;
      end
    end
  end

  assign energy = NormW'(power_n1) + NormW'(s2_n1);

  always_comb begin
    energy_len = '0;
    for (int unsigned bit_index = 0; bit_index < NormW; bit_index++) begin
      if (energy[bit_index]) begin
        energy_len = NormLenW'(bit_index + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wb_fire && (wb_out.dest == DEST_NORM)) begin
      power_n1 <= NormPowerW'(result.re);
      if (Sigma2W'(result.re >>> S2FloorShift) > sigma2_q) begin
        s2_n1 <= Sigma2W'(result.re >>> S2FloorShift);
      end else if (sigma2_q == '0) begin
        s2_n1 <= 32'd1;
      end else begin
        s2_n1 <= sigma2_q;
      end
    end
    if (norm_valid_q[0]) begin
      e_n2  <= ExpW'((energy_len + NormLenW'(1)) >> 1);
      s2_n2 <= s2_n1;
    end
    if (norm_valid_q[1]) begin
      e_q   <= e_n2;
      s2n_q <= StoreW'(s2_n2) << (6'd44 - {e_n2, 1'b0});
    end
  end

  // SQUARE ROOT OF THE PIVOT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pivot_pending_q <= 1'b0;
      inv_count_q     <= '0;
    end else if (clear || (start && seq_idle)) begin
      pivot_pending_q <= 1'b0;
      inv_count_q     <= '0;
    end else begin
      if (issue && op_q.pivot) begin
        pivot_pending_q <= 1'b1;
      end else if (rsqrt_resp_valid) begin
        pivot_pending_q <= 1'b0;
      end
      if (rsqrt_resp_valid) begin
        inv_count_q <= inv_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rsqrt_resp_valid) begin
      inv_q[inv_count_q[FfIdxW-1:0]] <= '{mant: rsqrt_resp_mant, exp: rsqrt_resp_exp};
    end
  end

  // The noise floor keeps every pivot far above 2^24 (2^-20). The clamp only keeps the square
  // root's input in range.
  assign rsqrt_req_valid = wb_fire && wb_out.pivot;
  always_comb begin
    if (result.re < $signed(AccW'(PivotMin))) begin
      rsqrt_req_x = PivotMin;
    end else if (result.re > $signed(AccW'(PivotMax))) begin
      rsqrt_req_x = PivotMax;
    end else begin
      rsqrt_req_x = RsqrtInW'(result.re);
    end
  end

  // STATUS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else if (clear || (start && seq_idle)) begin
      done_q <= 1'b0;
    end else if (finish) begin
      done_q <= 1'b1;
    end
  end

  // The MAC's own valid and the write-back fields, which travel in the write-back pipe instead.
  logic unused_bits;

  assign unused_bits = ^{result_valid, iss_q.valid, iss_q.ram_rd, iss_q.ram_raddr, iss_q.ram_wr,
                         iss_q.ram_waddr, iss_q.dest, iss_q.dest_idx, iss_q.pivot};

  assign busy = !seq_idle;
  assign done = done_q;
  assign out_ff = fq_q;
  assign out_shift = block_shift;
  assign out_b = breg_q;
  assign out_sigma2 = s2out_q;

endmodule
