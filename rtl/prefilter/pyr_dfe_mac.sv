// Wide complex multiply-accumulate of the DFE solver, with post-shift, rounding and saturation.
module pyr_dfe_mac
  import pyr_pre_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic                     in_valid,
    input  op_cplx_t                 in_a,
    input  op_cplx_t                 in_b,
    input  logic                     in_conj,
    input  acc_cplx_t                in_init,
    input  logic                     in_chain,
    input  logic                     in_keep,
    input  logic                     in_negate,
    input  post_e                    in_post,
    input  logic signed [ShiftW-1:0] in_shift,
    output logic                     out_valid,
    output acc_cplx_t                out_value
);

  localparam int unsigned TopW = 2 * HalfW + 2;
  localparam int unsigned MidW = 2 * HalfW + 1;
  localparam int unsigned LoW = AccW / 2;
  localparam int unsigned HiW = AccW - LoW;

  typedef struct packed {
    logic                     conj;
    logic                     chain;
    logic                     keep;
    logic                     negate;
    post_e                    post;
    logic signed [ShiftW-1:0] shift;
  } ctl_t;

  // One real product a*b/2^16 less the low-by-low term, from three signed 16 x 16 products. The
  // low halves are unsigned, so each high half times a low half whose top bit is set gains the
  // other high half times 2^16 (the corrections). The middle products take complemented high
  // halves, ~x = -x - 1, so that no register feeds two multipliers, and come out negated.
  typedef struct packed {
    logic signed [2*HalfW-1:0] hh;
    logic signed [2*HalfW-1:0] hl_neg;  // -a_hi b_lo - b_lo
    logic signed [2*HalfW-1:0] lh_neg;  // -a_lo b_hi - a_lo
    logic signed [HalfW-1:0]   corr_h;
    logic signed [HalfW-1:0]   corr_l;
    logic signed [HalfW-1:0]   a_lo;
    logic signed [HalfW-1:0]   b_lo;
  } part_t;

  typedef struct packed {
    logic signed [TopW-1:0] top;
    logic signed [MidW:0]   mid_neg;  // minus the middle sum
  } half_t;

  typedef struct packed {
    logic [AccW-1:0] s;
    logic [AccW-1:0] c;
  } csa_t;

  // VALID PIPE
  logic [MacLatency-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[MacLatency-2:0], in_valid};
    end
  end

  // S0 INPUT REGISTERS
  // The direct products rr and ii start here. The cross products ri and ir take their operands
  // from these registers one cycle later, and the middle products take complemented high
  // halves, so every operand register feeds exactly one multiplier. Synthesis would merge
  // registers loaded from the same net, and a shared operand drives the recoding of two
  // multipliers.
  typedef struct packed {
    logic signed [HalfW-1:0] hh_a;
    logic signed [HalfW-1:0] hh_b;
    logic signed [HalfW-1:0] hl_a;  // complemented
    logic signed [HalfW-1:0] hl_b;
    logic signed [HalfW-1:0] lh_a;
    logic signed [HalfW-1:0] lh_b;  // complemented
  } operand_t;

  function automatic operand_t operands(input op_val_t a, input op_val_t b);
    operands.hh_a = a[OpW-1:HalfW];
    operands.hh_b = b[OpW-1:HalfW];
    operands.hl_a = ~a[OpW-1:HalfW];
    operands.hl_b = b[HalfW-1:0];
    operands.lh_a = a[HalfW-1:0];
    operands.lh_b = ~b[OpW-1:HalfW];
  endfunction

  operand_t  rr_s0;
  operand_t  ii_s0;
  acc_cplx_t init_s0;
  ctl_t      ctl_s0;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      rr_s0 <= operands(in_a.re, in_b.re);
      ii_s0 <= operands(in_a.im, in_b.im);
      init_s0 <= in_init;
      ctl_s0 <= '{
          conj: in_conj,
          chain: in_chain,
          keep: in_keep,
          negate: in_negate,
          post: in_post,
          shift: in_shift
      };
    end
  end

  // PRODUCT STEPS
  function automatic part_t partials(input operand_t op);
    partials.hh     = op.hh_a * op.hh_b;
    partials.hl_neg = op.hl_a * op.hl_b;
    partials.lh_neg = op.lh_a * op.lh_b;
    partials.corr_h = op.hl_b[HalfW-1] ? op.hh_a : '0;
    partials.corr_l = op.lh_a[HalfW-1] ? op.hh_b : '0;
    partials.a_lo   = op.lh_a;
    partials.b_lo   = op.hl_b;
  endfunction

  // The middle sum a_hi b_lo + a_lo b_hi is minus (hl_neg + lh_neg + a_lo + b_lo).
  function automatic half_t halves(input part_t part);
    halves.top = TopW'(part.hh) + TopW'(part.corr_h) + TopW'(part.corr_l);
    halves.mid_neg = (MidW + 1)'(part.hl_neg) + (MidW + 1)'(part.lh_neg) + (MidW + 1)'(part.a_lo) +
        (MidW + 1)'(part.b_lo);
  endfunction

  // (top << 16) - mid_neg: the lower 16 bits are -mid_neg mod 2^16, and the upper part borrows
  // one unless those bits of mid_neg are zero. The product stays below 2^47 in magnitude, so the
  // upper part needs 32 bits.
  function automatic logic signed [ProdW-1:0] product(input half_t half);
    localparam int unsigned UpW = ProdW - HalfW;
    logic signed [  UpW-1:0] upper;
    logic        [HalfW-1:0] lower;
    logic                    low_zero;
    low_zero = (half.mid_neg[HalfW-1:0] == '0);
    upper    = UpW'(half.top) + ~UpW'(half.mid_neg >>> HalfW) + UpW'(low_zero);
    lower    = ~half.mid_neg[HalfW-1:0] + HalfW'(1);
    product  = {upper, lower};
  endfunction

  // The same without the borrow, which the accumulation adds back as low_zero times 2^16. The
  // cross products use it, because their product step has no spare cycle.
  typedef struct packed {
    logic signed [ProdW-1:0] value;
    logic                    low_zero;
  } open_product_t;

  function automatic open_product_t open_product(input half_t half);
    localparam int unsigned UpW = ProdW - HalfW;
    logic signed [  UpW-1:0] upper;
    logic        [HalfW-1:0] lower;
    upper                 = UpW'(half.top) + ~UpW'(half.mid_neg >>> HalfW);
    lower                 = ~half.mid_neg[HalfW-1:0] + HalfW'(1);
    open_product.value    = {upper, lower};
    open_product.low_zero = (half.mid_neg[HalfW-1:0] == '0);
  endfunction

  // S1 DIRECT PARTIALS, CROSS OPERANDS
  part_t     rr_s1;
  part_t     ii_s1;
  operand_t  ri_s1;
  operand_t  ir_s1;
  acc_cplx_t init_s1;
  ctl_t      ctl_s1;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      rr_s1 <= partials(rr_s0);
      ii_s1 <= partials(ii_s0);
      ri_s1 <= '{
          hh_a: rr_s0.hh_a,
          hh_b: ii_s0.hh_b,
          hl_a: rr_s0.hl_a,
          hl_b: ii_s0.hl_b,
          lh_a: rr_s0.lh_a,
          lh_b: ii_s0.lh_b
      };
      ir_s1 <= '{
          hh_a: ii_s0.hh_a,
          hh_b: rr_s0.hh_b,
          hl_a: ii_s0.hl_a,
          hl_b: rr_s0.hl_b,
          lh_a: ii_s0.lh_a,
          lh_b: rr_s0.lh_b
      };
      init_s1 <= init_s0;
      ctl_s1 <= ctl_s0;
    end
  end

  // S2 DIRECT SUMS, CROSS PARTIALS
  half_t     rr_s2;
  half_t     ii_s2;
  part_t     ri_s2;
  part_t     ir_s2;
  acc_cplx_t init_s2;
  ctl_t      ctl_s2;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      rr_s2   <= halves(rr_s1);
      ii_s2   <= halves(ii_s1);
      ri_s2   <= partials(ri_s1);
      ir_s2   <= partials(ir_s1);
      init_s2 <= init_s1;
      ctl_s2  <= ctl_s1;
    end
  end

  // S3 DIRECT PRODUCTS, CROSS SUMS
  logic signed [ProdW-1:0] rr_s3;
  logic signed [ProdW-1:0] ii_s3;
  half_t                   ri_s3;
  half_t                   ir_s3;
  acc_cplx_t               init_s3;
  ctl_t                    ctl_s3;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      rr_s3   <= product(rr_s2);
      ii_s3   <= product(ii_s2);
      ri_s3   <= halves(ri_s2);
      ir_s3   <= halves(ir_s2);
      init_s3 <= init_s2;
      ctl_s3  <= ctl_s2;
    end
  end

  // S4 CROSS PRODUCTS
  logic signed   [ProdW-1:0] rr_s4;
  logic signed   [ProdW-1:0] ii_s4;
  open_product_t             ri_s4;
  open_product_t             ir_s4;
  acc_cplx_t                 init_s4;
  ctl_t                      ctl_s4;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      rr_s4   <= rr_s3;
      ii_s4   <= ii_s3;
      ri_s4   <= open_product(ri_s3);
      ir_s4   <= open_product(ir_s3);
      init_s4 <= init_s3;
      ctl_s4  <= ctl_s3;
    end
  end

  // A5 CARRY-SAVE ACCUMULATE
  // re = rr - ii and im = ri + ir, or with b conjugated re = rr + ii and im = ir - ri, all
  // negated on request. A negated term enters as its complement plus one on the carry-in vector.
  // The rounding constant of the post-shift enters here too, so the shift needs no adder.
  function automatic logic [AccW-1:0] term(input logic signed [ProdW-1:0] value, input logic minus);
    term = minus ? ~AccW'(value) : AccW'(value);
  endfunction

  function automatic csa_t compress(input logic [AccW-1:0] x, input logic [AccW-1:0] y,
                                    input logic [AccW-1:0] z);
    compress.s = x ^ y ^ z;
    compress.c = ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  function automatic csa_t accumulate(
      input logic [AccW-1:0] base_s, input logic [AccW-1:0] base_c, input logic [AccW-1:0] t1,
      input logic [AccW-1:0] t2, input logic [AccW-1:0] carry_in, input logic [AccW-1:0] round);
    csa_t first;
    csa_t second;
    csa_t third;
    first      = compress(base_s, base_c, t1);
    second     = compress(first.s, first.c, t2);
    third      = compress(second.s, second.c, carry_in);
    accumulate = compress(third.s, third.c, round);
  endfunction

  csa_t                     acc_re_q;
  csa_t                     acc_im_q;
  csa_t                     sum_re;
  csa_t                     sum_im;
  csa_t                     sum_re_a5;
  csa_t                     sum_im_a5;
  logic                     minus_rr;
  logic                     minus_ii;
  logic                     minus_ri;
  logic                     minus_ir;
  logic        [  AccW-1:0] base_re_s;
  logic        [  AccW-1:0] base_re_c;
  logic        [  AccW-1:0] base_im_s;
  logic        [  AccW-1:0] base_im_c;
  logic        [  AccW-1:0] round_bits;
  logic        [  AccW-1:0] carry_re;
  logic        [  AccW-1:0] carry_im;
  post_e                    post_a5;
  logic signed [ShiftW-1:0] shift_a5;

  assign minus_rr   = ctl_s4.negate;
  assign minus_ii   = ctl_s4.conj ? ctl_s4.negate : !ctl_s4.negate;
  assign minus_ri   = ctl_s4.conj ? !ctl_s4.negate : ctl_s4.negate;
  assign minus_ir   = ctl_s4.negate;

  assign base_re_s  = ctl_s4.chain ? acc_re_q.s : init_s4.re;
  assign base_re_c  = ctl_s4.chain ? acc_re_q.c : '0;
  assign base_im_s  = ctl_s4.chain ? acc_im_q.s : init_s4.im;
  assign base_im_c  = ctl_s4.chain ? acc_im_q.c : '0;

  assign round_bits = (ctl_s4.post != POST_ACC) ? round_const(ctl_s4.shift) : '0;
  // Two carry-ins as a two-bit number, their sum.
  assign carry_re   = AccW'({minus_rr && minus_ii, minus_rr ^ minus_ii});
  // The borrows of the cross products, +-2^16 each, share the vector of the carry-ins.
  logic signed [2:0] borrow_ri;
  logic signed [2:0] borrow_ir;
  logic signed [2:0] borrow_im;

  assign borrow_ri = !ri_s4.low_zero ? 3'sd0 : (minus_ri ? -3'sd1 : 3'sd1);
  assign borrow_ir = !ir_s4.low_zero ? 3'sd0 : (minus_ir ? -3'sd1 : 3'sd1);
  assign borrow_im = borrow_ri + borrow_ir;
  assign carry_im = {
    (AccW - HalfW)'(borrow_im), (HalfW - 2)'(0), minus_ri && minus_ir, minus_ri ^ minus_ir
  };

  assign sum_re = accumulate(
      base_re_s, base_re_c, term(rr_s4, minus_rr), term(ii_s4, minus_ii), carry_re, round_bits
  );
  assign sum_im = accumulate(
      base_im_s,
      base_im_c,
      term(
          ri_s4.value, minus_ri
      ),
      term(
          ir_s4.value, minus_ir
      ),
      carry_im,
      round_bits
  );

  always_ff @(posedge clk) begin
    if (valid_q[4] && ctl_s4.keep) begin
      acc_re_q <= sum_re;
      acc_im_q <= sum_im;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      sum_re_a5 <= sum_re;
      sum_im_a5 <= sum_im;
      post_a5   <= ctl_s4.post;
      shift_a5  <= ctl_s4.shift;
    end
  end

  // R6 LOWER HALF OF THE FINAL ADD
  logic        [     LoW:0] lo_re_r6;
  logic        [     LoW:0] lo_im_r6;
  logic        [   HiW-1:0] hi_re_s_r6;
  logic        [   HiW-1:0] hi_re_c_r6;
  logic        [   HiW-1:0] hi_im_s_r6;
  logic        [   HiW-1:0] hi_im_c_r6;
  post_e                    post_r6;
  logic signed [ShiftW-1:0] shift_r6;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      lo_re_r6   <= (LoW + 1)'(sum_re_a5.s[LoW-1:0]) + (LoW + 1)'(sum_re_a5.c[LoW-1:0]);
      lo_im_r6   <= (LoW + 1)'(sum_im_a5.s[LoW-1:0]) + (LoW + 1)'(sum_im_a5.c[LoW-1:0]);
      hi_re_s_r6 <= sum_re_a5.s[AccW-1:LoW];
      hi_re_c_r6 <= sum_re_a5.c[AccW-1:LoW];
      hi_im_s_r6 <= sum_im_a5.s[AccW-1:LoW];
      hi_im_c_r6 <= sum_im_a5.c[AccW-1:LoW];
      post_r6    <= post_a5;
      shift_r6   <= shift_a5;
    end
  end

  // R7 UPPER HALF
  acc_cplx_t                value_r7;
  post_e                    post_r7;
  logic signed [ShiftW-1:0] shift_r7;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      value_r7.re <= {hi_re_s_r6 + hi_re_c_r6 + HiW'(lo_re_r6[LoW]), lo_re_r6[LoW-1:0]};
      value_r7.im <= {hi_im_s_r6 + hi_im_c_r6 + HiW'(lo_im_r6[LoW]), lo_im_r6[LoW-1:0]};
      post_r7     <= post_r6;
      shift_r7    <= shift_r6;
    end
  end

  // P8 SHIFT
  logic signed [WideW-1:0] re_p8;
  logic signed [WideW-1:0] im_p8;
  post_e                   post_p8;

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      re_p8   <= post_shift(value_r7.re, shift_r7);
      im_p8   <= post_shift(value_r7.im, shift_r7);
      post_p8 <= post_r7;
    end
  end

  // P9 SATURATE
  acc_cplx_t value_p9;

  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      value_p9.re <= post_saturate(re_p8, post_p8);
      value_p9.im <= post_saturate(im_p8, post_p8);
    end
  end

  // The conjugate flag is used up by the term signs.
  logic unused_conj;

  assign unused_conj = ^{ctl_s4.conj, ctl_s4.negate};

  assign out_valid   = valid_q[MacLatency-1];
  assign out_value   = value_p9;

endmodule
