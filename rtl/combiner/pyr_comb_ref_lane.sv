// One multiply-accumulate lane of the reference channel: acc = init +/- sum a * conj(b).
module pyr_comb_ref_lane
  import pyr_comb_ref_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      clear,
    input  lane_ctl_t in_ctl,     // issue register, operands below belong to it
    input  xval_t     in_a,
    input  bval_t     in_b,
    output lane_ctl_t acc_ctl,    // term entering the accumulator this cycle
    input  acc_t      acc_init,   // start value for acc_ctl, used when it is first
    output logic      res_valid,
    output dst_e      res_dst,
    output xaddr_t    res_addr,
    output acc_t      res_value,
    output logic      busy
);

  // CONTROL PIPE
  lane_ctl_t ctl_s1;
  lane_ctl_t ctl_s2;
  lane_ctl_t ctl_s3;
  lane_ctl_t ctl_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_s1 <= '0;
      ctl_s2 <= '0;
      ctl_s3 <= '0;
      ctl_s4 <= '0;
    end else if (clear) begin
      ctl_s1 <= '0;
      ctl_s2 <= '0;
      ctl_s3 <= '0;
      ctl_s4 <= '0;
    end else begin
      ctl_s1 <= in_ctl;
      ctl_s2 <= ctl_s1;
      ctl_s3 <= ctl_s2;
      ctl_s4 <= ctl_s3;
    end
  end

  // PRODUCT
  logic                    mult_valid;
  logic signed [ProdW-1:0] prod_re;
  logic signed [ProdW-1:0] prod_im;
  logic signed [   BW-1:0] b_conj_im;

  assign b_conj_im = -in_b.q;

  pyr_cmult #(
      .A_W(XW),
      .B_W(BW)
  ) u_mult (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_ctl.valid),
      .in_a_re  (in_a.i),
      .in_a_im  (in_a.q),
      .in_b_re  (in_b.i),
      .in_b_im  (b_conj_im),
      .out_valid(mult_valid),
      .out_re   (prod_re),
      .out_im   (prod_im)
  );

  // ACCUMULATE
  acc_t acc_q;
  acc_t acc_base;

  assign acc_ctl  = ctl_s3;
  assign acc_base = ctl_s3.first ? acc_init : acc_q;

  always_ff @(posedge clk) begin
    if (ctl_s3.valid) begin
      if (ctl_s3.neg) begin
        acc_q.i <= acc_base.i - AccW'(prod_re);
        acc_q.q <= acc_base.q - AccW'(prod_im);
      end else begin
        acc_q.i <= acc_base.i + AccW'(prod_re);
        acc_q.q <= acc_base.q + AccW'(prod_im);
      end
    end
  end

  // ROUND AND SHIFT
  int unsigned out_w;
  acc_t        rounded;

  always_comb begin
    case (ctl_s4.dst)
      D_X:     out_w = XW;
      D_OUT:   out_w = BW;
      D_PIVOT: out_w = EnW + 1;
      default: out_w = AccW;
    endcase
    rounded.i = shift_round(acc_q.i, ctl_s4.shift, out_w);
    rounded.q = shift_round(acc_q.q, ctl_s4.shift, out_w);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
    end else if (clear) begin
      res_valid <= 1'b0;
    end else begin
      res_valid <= ctl_s4.valid && ctl_s4.last;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_s4.valid && ctl_s4.last) begin
      res_dst   <= ctl_s4.dst;
      res_addr  <= ctl_s4.dst_addr;
      res_value <= rounded;
    end
  end

  assign busy = in_ctl.valid || ctl_s1.valid || ctl_s2.valid || ctl_s3.valid || ctl_s4.valid
      || res_valid;

  // The multiplier's own valid pipe is not cleared by the soft reset, so ours is used.
  logic unused_bits;

  assign unused_bits = ^{mult_valid, ctl_s4.first, ctl_s4.neg, ctl_s4.self_b, ctl_s4.amode,
                         ctl_s4.a_addr, ctl_s4.init};

endmodule
