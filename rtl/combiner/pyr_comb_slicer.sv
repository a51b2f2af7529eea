// MMSE-DFE decision on the filtered combiner output and the reference of the decided symbols.
module pyr_comb_slicer
  import pyr_pkg::*;
  import pyr_comb_stage_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic                     in_valid,
    input  dot_sum_t                 in_y_lo,          // feedforward taps 0 to 7
    input  dot_sum_t                 in_y_hi,          // feedforward taps 8 to 15
    input  dot_sum_t                 in_fb,            // feedback, Q.16 on the b scale
    input  dot_sum_t                 in_dpart,         // reference of older decisions, Q.16
    input  dot_sum_t                 in_c0_p1,         // c[0] times point 1, Q.16
    input  ch_iq_t                   in_c0,
    input  ch_iq_t                   in_b0,
    input  logic signed [ShiftW-1:0] in_shift,
    input  modulation_e              in_modulation,
    output logic                     out_point_valid,
    output logic        [       2:0] out_point,
    output logic                     out_d_valid,
    output ch_iq_t                   out_d
);

  localparam int unsigned YW = DotW + 1;
  localparam int unsigned FbW = DotW - PointFrac + 1;
  localparam int unsigned ProdW = 2 * ChW;
  localparam int unsigned UW = ProdW + 1;
  localparam int unsigned ScaledW = UW + 16;
  localparam int unsigned MaxShift = 40;
  localparam int unsigned Stages = 9;

  // VALID PIPE
  logic [Stages-1:0] valid_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else if (clear) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[Stages-2:0], in_valid};
    end
  end

  // T0 INPUTS
  dot_sum_t          y_lo_t0;
  dot_sum_t          y_hi_t0;
  dot_sum_t          fb_t0;
  dot_sum_t          dpart_t0;
  dot_sum_t          c0_p1_t0;
  ch_iq_t            c0_t0;
  ch_iq_t            b0_t0;
  logic        [5:0] shift_t0;
  modulation_e       modulation_t0;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      y_lo_t0       <= in_y_lo;
      y_hi_t0       <= in_y_hi;
      fb_t0         <= in_fb;
      dpart_t0      <= in_dpart;
      c0_p1_t0      <= in_c0_p1;
      c0_t0         <= in_c0;
      b0_t0         <= in_b0;
      modulation_t0 <= in_modulation;
      if (in_shift < 0) shift_t0 <= '0;
      else if (in_shift > ShiftW'(MaxShift)) shift_t0 <= 6'(MaxShift);
      else shift_t0 <= 6'(in_shift);
    end
  end

  // T1 FILTER SUM AND ROUNDED FEEDBACK
  logic signed [YW-1:0] y_t1_i;
  logic signed [YW-1:0] y_t1_q;
  logic signed [FbW-1:0] fb_t1_i;
  logic signed [FbW-1:0] fb_t1_q;
  logic [5:0] shift_less_t1;
  logic shift_none_t1;

  function automatic logic signed [FbW-1:0] round_q16(input logic signed [DotW-1:0] value);
    logic signed [DotW:0] sum;
    sum = (DotW + 1)'(value) + (DotW + 1)'(1 << (PointFrac - 1));
    return FbW'(sum >>> PointFrac);
  endfunction

  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      y_t1_i <= YW'(y_lo_t0.i) + YW'(y_hi_t0.i);
      y_t1_q <= YW'(y_lo_t0.q) + YW'(y_hi_t0.q);
      fb_t1_i <= round_q16(fb_t0.i);
      fb_t1_q <= round_q16(fb_t0.q);
      shift_less_t1 <= shift_t0 - 6'd1;
      shift_none_t1 <= (shift_t0 == '0);
    end
  end

  // T2 OUTPUT SHIFT OF THE FILTER
  logic signed [ YW-1:0] y_t2_i;
  logic signed [ YW-1:0] y_t2_q;
  logic signed [FbW-1:0] fb_t2_i;
  logic signed [FbW-1:0] fb_t2_q;

  // Rounding by s shifts by s - 1 first and then adds one and halves, which gives
  // the same result and keeps the add of a shifted constant off the shifter's input.
  function automatic logic signed [YW-1:0] round_shift(
      input logic signed [YW-1:0] value, input logic [5:0] shift_less, input logic shift_none);
    logic signed [YW:0] part;
    if (shift_none) return value;
    part = ((YW + 1)'(value) >>> shift_less) + (YW + 1)'(1);
    return YW'(part >>> 1);
  endfunction

  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      y_t2_i  <= round_shift(y_t1_i, shift_less_t1, shift_none_t1);
      y_t2_q  <= round_shift(y_t1_q, shift_less_t1, shift_none_t1);
      fb_t2_i <= fb_t1_i;
      fb_t2_q <= fb_t1_q;
    end
  end

  // T3 ERROR BEFORE THE MAIN TAP
  function automatic logic signed [ChW-1:0] sat16(input logic signed [YW:0] value);
    if (value > (YW + 1)'(32767)) return 16'sd32767;
    if (value < -(YW + 1)'(32767)) return -16'sd32767;
    return value[ChW-1:0];
  endfunction

  ch_iq_t e_t3;

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      e_t3.i <= sat16((YW + 1)'(y_t2_i) - (YW + 1)'(fb_t2_i));
      e_t3.q <= sat16((YW + 1)'(y_t2_q) - (YW + 1)'(fb_t2_q));
    end
  end

  // T4 ROTATION BY conj(b0)
  logic signed [ProdW-1:0] er_br_t4;
  logic signed [ProdW-1:0] ei_bi_t4;
  logic signed [ProdW-1:0] ei_br_t4;
  logic signed [ProdW-1:0] er_bi_t4;

  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      er_br_t4 <= e_t3.i * b0_t0.i;
      ei_bi_t4 <= e_t3.q * b0_t0.q;
      ei_br_t4 <= e_t3.q * b0_t0.i;
      er_bi_t4 <= e_t3.i * b0_t0.q;
    end
  end

  // T5 ROTATED ERROR
  logic signed [UW-1:0] u_t5_i;
  logic signed [UW-1:0] u_t5_q;

  always_ff @(posedge clk) begin
    if (valid_pipe[4]) begin
      u_t5_i <= UW'(er_br_t4) + UW'(ei_bi_t4);
      u_t5_q <= UW'(ei_br_t4) - UW'(er_bi_t4);
    end
  end

  // T6 MAGNITUDES AGAINST THE SECTOR BOUNDARY
  logic [UW-1:0] abs_i_t6;
  logic [UW-1:0] abs_q_t6;
  logic [ScaledW-1:0] tan_i_t6;
  logic [ScaledW-1:0] tan_q_t6;
  logic neg_i_t6;
  logic neg_q_t6;

  logic [UW-1:0] abs_i;
  logic [UW-1:0] abs_q;

  assign abs_i = u_t5_i[UW-1] ? -u_t5_i : u_t5_i;
  assign abs_q = u_t5_q[UW-1] ? -u_t5_q : u_t5_q;

  always_ff @(posedge clk) begin
    if (valid_pipe[5]) begin
      abs_i_t6 <= abs_i;
      abs_q_t6 <= abs_q;
      tan_i_t6 <= ScaledW'(abs_i) * ScaledW'(TanEighth);
      tan_q_t6 <= ScaledW'(abs_q) * ScaledW'(TanEighth);
      neg_i_t6 <= u_t5_i[UW-1];
      neg_q_t6 <= u_t5_q[UW-1];
    end
  end

  // T7 DECISION
  logic [2:0] point_t7;
  logic [1:0] sector;
  logic [2:0] point_next;

  always_comb begin
    if ((ScaledW'(abs_q_t6) << 16) < tan_i_t6) sector = 2'd0;
    else if ((ScaledW'(abs_i_t6) << 16) < tan_q_t6) sector = 2'd2;
    else sector = 2'd1;
    unique case ({
      neg_i_t6, neg_q_t6
    })
      2'b00:   point_next = 3'(sector);
      2'b10:   point_next = 3'd4 - 3'(sector);
      2'b11:   point_next = 3'd4 + 3'(sector);
      default: point_next = 3'd0 - 3'(sector);
    endcase
    if (modulation_t0 == MOD_GMSK) point_next = neg_i_t6 ? 3'd4 : 3'd0;
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[6]) point_t7 <= point_next;
  end

  assign out_point_valid = valid_pipe[7];
  assign out_point       = point_t7;

  // T8 REFERENCE OF THE NEW DECISION
  // c[0] times a point is c[0] or c[0] times point 1, turned by a multiple of 90 degrees.
  logic signed [DotW-1:0] c0_p_i;
  logic signed [DotW-1:0] c0_p_q;
  logic signed [  DotW:0] d_t8_i;
  logic signed [  DotW:0] d_t8_q;

  always_comb begin
    logic signed [DotW-1:0] base_i;
    logic signed [DotW-1:0] base_q;
    if (point_t7[0]) begin
      base_i = c0_p1_t0.i;
      base_q = c0_p1_t0.q;
    end else begin
      base_i = DotW'(c0_t0.i) <<< PointFrac;
      base_q = DotW'(c0_t0.q) <<< PointFrac;
    end
    unique case (point_t7[2:1])
      2'd0: begin
        c0_p_i = base_i;
        c0_p_q = base_q;
      end
      2'd1: begin
        c0_p_i = -base_q;
        c0_p_q = base_i;
      end
      2'd2: begin
        c0_p_i = -base_i;
        c0_p_q = -base_q;
      end
      default: begin
        c0_p_i = base_q;
        c0_p_q = -base_i;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[7]) begin
      d_t8_i <= (DotW + 1)'(dpart_t0.i) + (DotW + 1)'(c0_p_i);
      d_t8_q <= (DotW + 1)'(dpart_t0.q) + (DotW + 1)'(c0_p_q);
    end
  end

  // T9 ROUNDED REFERENCE
  always_ff @(posedge clk) begin
    if (valid_pipe[8]) begin
      out_d.i <= round_sat16(d_t8_i);
      out_d.q <= round_sat16(d_t8_q);
    end
  end

  logic d_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
    end else if (clear) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= valid_pipe[8];
    end
  end

  assign out_d_valid = d_valid_q;

endmodule
