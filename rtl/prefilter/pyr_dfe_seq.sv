// Operation sequence of one DFE solver lane: normalization, band set-up, factorization, substitution.
module pyr_dfe_seq
  import pyr_pre_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic clear,
    input  logic start,
    input  logic advance,  // the operation on offer is taken
    input  logic finish,   // the last operation has been written back
    output op_t  op,
    output logic idle,
    output logic draining
);

  typedef enum logic [3:0] {
    PH_IDLE  = 4'd0,
    PH_POWER = 4'd1,
    PH_WIN   = 4'd2,
    PH_VINIT = 4'd3,
    PH_SCALE = 4'd4,
    PH_UPD   = 4'd5,
    PH_VUPD  = 4'd6,
    PH_GACC  = 4'd7,
    PH_SIGMA = 4'd8,
    PH_BACK  = 4'd9,
    PH_QUANT = 4'd10,
    PH_BTAP  = 4'd11,
    PH_DRAIN = 4'd12
  } phase_e;

  localparam logic [2:0] BandIdx = 3'(Band);
  localparam logic [2:0] VecIdx = 3'(VecEntry);
  localparam logic [3:0] LastCol = 4'(FfTaps - 1);
  localparam logic [3:0] TailStart = 4'(FfTaps - 1 - Band);

  phase_e       phase_q;
  logic   [3:0] k_q;
  logic   [2:0] a_q;
  logic   [2:0] b_q;

  // Band rows below the diagonal of column k that exist in the 16 x 16 system.
  function automatic logic [2:0] rows_below(input logic [3:0] col);
    rows_below = (col > TailStart) ? 3'(LastCol - col) : BandIdx;
  endfunction

  function automatic logic [RamAddrW-1:0] ram_addr(input logic [3:0] col, input logic [2:0] entry);
    ram_addr = {col, entry};
  endfunction

  logic [2:0] t_k;
  logic [2:0] t_next;
  logic [3:0] k_next;

  assign t_k    = rows_below(k_q);
  assign k_next = k_q + 4'd1;
  assign t_next = rows_below(k_next);

  // DECODE
  always_comb begin
    op           = '0;
    op.a_src     = SRC_ZERO;
    op.a_fmt     = FMT_OP;
    op.b_src     = SRC_ZERO;
    op.b_fmt     = FMT_OP;
    op.init_src  = INIT_ZERO;
    op.post      = POST_ACC;
    op.shift_src = SH_ZERO;
    op.dest      = DEST_NONE;
    unique case (phase_q)
      // channel power, exact: c in the upper half times c sign-extended
      PH_POWER: begin
        op.valid    = 1'b1;
        op.a_src    = SRC_CTAP;
        op.a_idx    = {1'b0, a_q};
        op.a_fmt    = FMT_HI16;
        op.b_src    = SRC_CTAP;
        op.b_idx    = {1'b0, a_q};
        op.b_fmt    = FMT_SX16;
        op.b_conj   = 1'b1;
        op.init_src = (a_q == 3'd0) ? INIT_ZERO : INIT_CHAIN;
        op.keep     = 1'b1;
        op.dest     = (a_q == BandIdx) ? DEST_NORM : DEST_NONE;
      end
      // band of the system, one running sum per diagonal d = a_q
      PH_WIN: begin
        op.valid  = 1'b1;
        op.a_src  = SRC_CTAP;
        op.a_idx  = {1'b0, a_q + b_q};
        op.a_fmt  = FMT_CN;
        op.b_src  = SRC_CTAP;
        op.b_idx  = {1'b0, b_q};
        op.b_fmt  = FMT_CN;
        op.b_conj = 1'b1;
        op.keep   = 1'b1;
        if (b_q != 3'd0) begin
          op.init_src = INIT_CHAIN;
        end else if (a_q == 3'd0) begin
          op.init_src = INIT_S2N;
        end else begin
          op.init_src = INIT_ZERO;
        end
        if (b_q == BandIdx - a_q) begin
          op.dest     = DEST_FRESH;
          op.dest_idx = {1'b0, a_q};
        end else begin
          op.ram_wr    = 1'b1;
          op.ram_waddr = ram_addr({1'b0, b_q}, a_q);
        end
        op.pivot = (a_q == 3'd0) && (b_q == 3'd0);
      end
      // right-hand side, the channel's first column
      PH_VINIT: begin
        op.valid     = 1'b1;
        op.a_src     = (k_q <= 4'(Band)) ? SRC_CTAP : SRC_ZERO;
        op.a_idx     = k_q;
        op.a_fmt     = FMT_CN;
        op.b_src     = SRC_ONE30;
        op.ram_wr    = 1'b1;
        op.ram_waddr = ram_addr(k_q, VecIdx);
      end
      // column k of the factor and w_k, scaled by 1/sqrt(pivot)
      PH_SCALE: begin
        op.valid     = 1'b1;
        op.a_src     = (a_q == BandIdx) ? SRC_FRESH : SRC_RAM;
        op.a_idx     = {1'b0, BandIdx};
        op.a_fmt     = FMT_ACC;
        op.ram_rd    = (a_q != BandIdx);
        op.ram_raddr = ram_addr(k_q, a_q);
        op.b_src     = SRC_INV;
        op.b_idx     = k_q;
        op.post      = POST_OP;
        op.shift_src = SH_INV;
        op.shift_idx = k_q;
        op.ram_wr    = 1'b1;
        op.ram_waddr = ram_addr(k_q, a_q);
        op.dest      = DEST_LREG;
        op.dest_idx  = {1'b0, a_q};
      end
      // trailing band less l_a conj(l_b)
      PH_UPD: begin
        op.valid     = 1'b1;
        op.a_src     = SRC_LREG;
        op.a_idx     = {1'b0, a_q};
        op.b_src     = SRC_LREG;
        op.b_idx     = {1'b0, b_q};
        op.b_conj    = 1'b1;
        op.negate    = 1'b1;
        op.ram_wr    = 1'b1;
        op.ram_waddr = ram_addr(k_q + 4'(b_q), a_q - b_q);
        if (a_q == BandIdx) begin
          op.init_src = INIT_FRESH;
          op.init_idx = BandIdx - b_q;
        end else begin
          op.init_src  = INIT_RAM;
          op.ram_rd    = 1'b1;
          op.ram_raddr = ram_addr(k_q + 4'(b_q), a_q - b_q);
        end
        op.pivot = (a_q == 3'd1) && (b_q == 3'd1);
      end
      // forward substitution, v less l_a w_k
      PH_VUPD: begin
        op.valid     = 1'b1;
        op.a_src     = SRC_LREG;
        op.a_idx     = {1'b0, a_q};
        op.b_src     = SRC_LREG;
        op.b_idx     = {1'b0, VecIdx};
        op.negate    = 1'b1;
        op.init_src  = INIT_RAM;
        op.ram_rd    = 1'b1;
        op.ram_raddr = ram_addr(k_q + 4'(a_q), VecIdx);
        op.ram_wr    = 1'b1;
        op.ram_waddr = ram_addr(k_q + 4'(a_q), VecIdx);
      end
      // g0 = sum of |w_k|^2
      PH_GACC: begin
        op.valid    = 1'b1;
        op.a_src    = SRC_LREG;
        op.a_idx    = {1'b0, VecIdx};
        op.b_src    = SRC_LREG;
        op.b_idx    = {1'b0, VecIdx};
        op.b_conj   = 1'b1;
        op.init_src = (k_q == 4'd0) ? INIT_ZERO : INIT_GREG;
        op.dest     = DEST_GREG;
      end
      // noise after the prefilter, g0 - g0^2
      PH_SIGMA: begin
        op.valid     = 1'b1;
        op.a_src     = SRC_GREG;
        op.a_fmt     = FMT_ACC;
        op.b_src     = SRC_GREG;
        op.b_fmt     = FMT_ACC;
        op.b_conj    = 1'b1;
        op.negate    = 1'b1;
        op.init_src  = INIT_GREG;
        op.post      = POST_U32;
        op.shift_src = SH_S2;
        op.dest      = DEST_S2OUT;
      end
      // back substitution: a_q = 7 starts row k from w_k, 6..1 the factor terms, 0 the scaling
      PH_BACK: begin
        op.valid = 1'b1;
        if (a_q == VecIdx) begin
          op.a_src     = SRC_RAM;
          op.ram_rd    = 1'b1;
          op.ram_raddr = ram_addr(k_q, VecIdx);
          op.b_src     = SRC_ONE21;
          op.keep      = 1'b1;
        end else if (a_q != 3'd0) begin
          op.a_src     = SRC_FREG;
          op.a_idx     = k_q + 4'(a_q);
          op.b_src     = SRC_RAM;
          op.ram_rd    = 1'b1;
          op.ram_raddr = ram_addr(k_q, a_q);
          op.b_conj    = 1'b1;
          op.negate    = 1'b1;
          op.init_src  = INIT_CHAIN;
          op.keep      = 1'b1;
        end else begin
          op.a_src     = SRC_TREG;
          op.b_src     = SRC_INV;
          op.b_idx     = k_q;
          op.post      = POST_OP;
          op.shift_src = SH_INV;
          op.shift_idx = k_q;
          op.dest      = DEST_FREG;
          op.dest_idx  = k_q;
        end
        if ((a_q == 3'd1) || ((a_q == VecIdx) && (t_k == 3'd0))) begin
          op.post      = POST_OP;
          op.shift_src = SH_RND;
          op.dest      = DEST_TREG;
        end
      end
      // filter to 16 bits with the block shift
      PH_QUANT: begin
        op.valid     = 1'b1;
        op.a_src     = SRC_FREG;
        op.a_idx     = k_q;
        op.b_src     = SRC_ONE16;
        op.post      = POST_16;
        op.shift_src = SH_Q;
        op.dest      = DEST_FQ;
        op.dest_idx  = k_q;
      end
      // shortened channel, b[a_q] = sum over l = b_q of conj(fq[l]) c[l + a_q]
      PH_BTAP: begin
        op.valid    = 1'b1;
        op.a_src    = SRC_CTAP;
        op.a_idx    = {1'b0, a_q + b_q};
        op.a_fmt    = FMT_SX16;
        op.b_src    = SRC_FQ;
        op.b_idx    = {1'b0, b_q};
        op.b_fmt    = FMT_HI16;
        op.b_conj   = 1'b1;
        op.init_src = (b_q == 3'd0) ? INIT_ZERO : INIT_CHAIN;
        op.keep     = 1'b1;
        if (b_q == BandIdx - a_q) begin
          op.post      = POST_16;
          op.shift_src = SH_OUT;
          op.dest      = DEST_BREG;
          op.dest_idx  = {1'b0, a_q};
        end
      end
      default: op.valid = 1'b0;
    endcase
  end

  // ADVANCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
      k_q     <= '0;
      a_q     <= '0;
      b_q     <= '0;
    end else if (clear) begin
      phase_q <= PH_IDLE;
      k_q     <= '0;
      a_q     <= '0;
      b_q     <= '0;
    end else begin
      unique case (phase_q)
        PH_IDLE: begin
          if (start) begin
            phase_q <= PH_POWER;
            k_q     <= '0;
            a_q     <= '0;
            b_q     <= '0;
          end
        end
        PH_POWER: begin
          if (advance) begin
            if (a_q == BandIdx) begin
              phase_q <= PH_WIN;
              a_q     <= '0;
              b_q     <= '0;
            end else begin
              a_q <= a_q + 3'd1;
            end
          end
        end
        PH_WIN: begin
          if (advance) begin
            if (b_q != BandIdx - a_q) begin
              b_q <= b_q + 3'd1;
            end else if (a_q != BandIdx) begin
              a_q <= a_q + 3'd1;
              b_q <= '0;
            end else begin
              phase_q <= PH_VINIT;
              k_q     <= '0;
            end
          end
        end
        PH_VINIT: begin
          if (advance) begin
            if (k_q == LastCol) begin
              phase_q <= PH_SCALE;
              k_q     <= '0;
              a_q     <= 3'd1;
            end else begin
              k_q <= k_next;
            end
          end
        end
        PH_SCALE: begin
          if (advance) begin
            if (a_q == VecIdx) begin
              phase_q <= (t_k == 3'd0) ? PH_GACC : PH_UPD;
              a_q     <= 3'd1;
              b_q     <= 3'd1;
            end else if (a_q == t_k) begin
              a_q <= VecIdx;
            end else begin
              a_q <= a_q + 3'd1;
            end
          end
        end
        PH_UPD: begin
          if (advance) begin
            if (a_q != t_k) begin
              a_q <= a_q + 3'd1;
            end else if (b_q != t_k) begin
              b_q <= b_q + 3'd1;
              a_q <= b_q + 3'd1;
            end else begin
              phase_q <= PH_VUPD;
              a_q     <= 3'd1;
            end
          end
        end
        PH_VUPD: begin
          if (advance) begin
            if (a_q == t_k) begin
              phase_q <= PH_GACC;
            end else begin
              a_q <= a_q + 3'd1;
            end
          end
        end
        PH_GACC: begin
          if (advance) begin
            if (k_q == LastCol) begin
              phase_q <= PH_SIGMA;
            end else begin
              phase_q <= PH_SCALE;
              k_q     <= k_next;
              a_q     <= (t_next == 3'd0) ? VecIdx : 3'd1;
            end
          end
        end
        PH_SIGMA: begin
          if (advance) begin
            phase_q <= PH_BACK;
            k_q     <= LastCol;
            a_q     <= VecIdx;
          end
        end
        PH_BACK: begin
          if (advance) begin
            if (a_q == VecIdx) begin
              a_q <= t_k;
            end else if (a_q != 3'd0) begin
              a_q <= a_q - 3'd1;
            end else if (k_q != 4'd0) begin
              k_q <= k_q - 4'd1;
              a_q <= VecIdx;
            end else begin
              phase_q <= PH_QUANT;
              k_q     <= '0;
            end
          end
        end
        PH_QUANT: begin
          if (advance) begin
            if (k_q == LastCol) begin
              phase_q <= PH_BTAP;
              a_q     <= '0;
              b_q     <= '0;
            end else begin
              k_q <= k_next;
            end
          end
        end
        PH_BTAP: begin
          if (advance) begin
            if (b_q != BandIdx - a_q) begin
              b_q <= b_q + 3'd1;
            end else if (a_q != BandIdx) begin
              a_q <= a_q + 3'd1;
              b_q <= '0;
            end else begin
              phase_q <= PH_DRAIN;
            end
          end
        end
        PH_DRAIN: begin
          if (finish) begin
            phase_q <= PH_IDLE;
          end
        end
        default: phase_q <= PH_IDLE;
      endcase
    end
  end

  assign idle     = (phase_q == PH_IDLE);
  assign draining = (phase_q == PH_DRAIN);

endmodule
