// 16-tap complex FIR over one burst half, four taps per cycle, from the burst buffer to the equalizer.
module pyr_pre_fir
  import pyr_pkg::*;
  import pyr_pre_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic                     start,
    input  logic        [ZAddrW-1:0] in_feed_addr,  // entry of the first sample fed
    input  logic        [ZAddrW-1:0] in_out_addr,   // entry of the first output
    input  logic                     in_down,       // addresses step down (left half)
    input  logic        [ZAddrW-1:0] in_count,      // outputs, at least 1
    input  ch_iq_t      [FfTaps-1:0] in_taps,
    input  logic signed [ShiftW-1:0] in_shift,
    output logic                     busy,
    output logic                     done,
    output logic                     buf_rd_en,
    output logic        [ZAddrW-1:0] buf_rd_addr,
    input  ch_iq_t                   buf_rd_data,
    output logic                     out_wr_en,
    output logic        [ZAddrW-1:0] out_wr_addr,
    output ch_iq_t                   out_wr_data
);

  localparam int unsigned Lanes = 4;
  localparam int unsigned Phases = FfTaps / Lanes;
  localparam int unsigned PhaseW = $clog2(Phases);
  localparam int unsigned FillW = $clog2(FfTaps + 1);
  localparam int unsigned MulW = 2 * ChW;
  localparam int unsigned PairW = MulW + 2;

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_FILL = 2'd1,
    ST_RUN  = 2'd2,
    ST_WAIT = 2'd3
  } state_e;

  // CONTROL
  state_e              state_q;
  logic   [ FillW-1:0] fill_q;
  logic   [PhaseW-1:0] phase_q;
  logic   [ZAddrW-1:0] left_q;  // outputs still to start
  logic   [ZAddrW-1:0] pending_q;  // outputs not yet written
  logic   [ZAddrW-1:0] feed_q;
  logic                down_q;
  logic                fill_read;
  logic                run_read;
  logic                shift_fill_q;
  logic                next_load_q;
  logic                out_start;
  logic                out_last;
  logic                write_fire;

  assign fill_read = (state_q == ST_FILL) && (fill_q < FillW'(FfTaps));
  assign run_read = (state_q == ST_RUN) && (phase_q == '0) && (left_q != ZAddrW'(1));
  assign buf_rd_en = fill_read || run_read;
  assign buf_rd_addr = feed_q;
  assign out_start = (state_q == ST_RUN);
  assign out_last = out_start && (phase_q == PhaseW'(Phases - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      fill_q       <= '0;
      phase_q      <= '0;
      left_q       <= '0;
      pending_q    <= '0;
      shift_fill_q <= 1'b0;
      next_load_q  <= 1'b0;
    end else if (clear) begin
      state_q      <= ST_IDLE;
      fill_q       <= '0;
      phase_q      <= '0;
      left_q       <= '0;
      pending_q    <= '0;
      shift_fill_q <= 1'b0;
      next_load_q  <= 1'b0;
    end else begin
      shift_fill_q <= fill_read;
      next_load_q  <= run_read;
      unique case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q   <= ST_FILL;
            fill_q    <= '0;
            left_q    <= in_count;
            pending_q <= in_count;
          end
        end
        ST_FILL: begin
          fill_q <= fill_q + 1'b1;
          if (fill_q == FillW'(FfTaps)) begin
            state_q <= ST_RUN;
            phase_q <= '0;
          end
        end
        ST_RUN: begin
          phase_q <= phase_q + 1'b1;
          if (out_last) begin
            left_q <= left_q - 1'b1;
            if (left_q == ZAddrW'(1)) begin
              state_q <= ST_WAIT;
            end
          end
        end
        ST_WAIT: begin
          if (pending_q == '0) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
      if (write_fire) begin
        pending_q <= pending_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start && (state_q == ST_IDLE)) begin
      feed_q <= in_feed_addr;
      down_q <= in_down;
    end else if (buf_rd_en) begin
      feed_q <= down_q ? feed_q - 1'b1 : feed_q + 1'b1;
    end
  end

  // WINDOW
  // Tap l sees window[l]. Samples enter at tap 15 and move one tap down per output, which
  // serves both halves because the address order already runs the left half backward.
  typedef ch_iq_t [FfTaps-1:0] window_t;

  window_t window_q;
  ch_iq_t  next_q;

  always_ff @(posedge clk) begin
    if (next_load_q) begin
      next_q <= buf_rd_data;
    end
    if (shift_fill_q) begin
      window_q <= window_t'({buf_rd_data, window_q[FfTaps-1:1]});
    end else if (out_last && (left_q != ZAddrW'(1))) begin
      window_q <= window_t'({next_q, window_q[FfTaps-1:1]});
    end
  end

  // S0 OPERANDS
  // Each register feeds one multiplier. The cross products take the negated taps, which is
  // safe because the taps are saturated symmetrically, and the complemented samples, ~z = -z - 1:
  // (-f)(~z) = f z + f, so the sum of the taps involved is taken back out in S3.
  localparam int unsigned CorrW = ChW + 4;

  logic                                           valid_s0_q;
  logic                                           first_s0_q;
  logic                                           last_s0_q;
  logic        [PhaseW-1:0]                       group_s0_q;
  ch_iq_t      [ Lanes-1:0]                       tap_s0_q;
  ch_iq_t      [ Lanes-1:0]                       neg_tap_s0_q;
  ch_iq_t      [ Lanes-1:0]                       smp_s0_q;
  ch_iq_t      [ Lanes-1:0]                       inv_smp_s0_q;
  logic signed [Phases-1:0][CorrW-1:0]            corr_q;  // sum over a group of fi - fq

  // Two steps in the first fill cycles, since the taps come through the half's multiplexer.
  logic signed [Phases-1:0][      1:0][CorrW-1:0] corr_half_q;

  always_ff @(posedge clk) begin
    if ((state_q == ST_FILL) && (fill_q == '0)) begin
      for (int unsigned group = 0; group < Phases; group++) begin
        for (int unsigned half = 0; half < 2; half++) begin
          corr_half_q[group][half] <= CorrW'(in_taps[group*Lanes+2*half].i) -
              CorrW'(in_taps[group*Lanes+2*half].q) + CorrW'(in_taps[group*Lanes+2*half+1].i) -
              CorrW'(in_taps[group*Lanes+2*half+1].q);
        end
      end
    end
    if ((state_q == ST_FILL) && (fill_q == FillW'(1))) begin
      for (int unsigned group = 0; group < Phases; group++) begin
        corr_q[group] <= corr_half_q[group][0] + corr_half_q[group][1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0_q <= 1'b0;
    end else if (clear) begin
      valid_s0_q <= 1'b0;
    end else begin
      valid_s0_q <= out_start;
    end
  end

  always_ff @(posedge clk) begin
    if (out_start) begin
      first_s0_q <= (phase_q == '0);
      last_s0_q  <= out_last;
      group_s0_q <= phase_q;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        tap_s0_q[lane] <= in_taps[(32'(phase_q)*Lanes)+lane];
        neg_tap_s0_q[lane] <= '{
            i: -in_taps[(32'(phase_q)*Lanes)+lane].i,
            q: -in_taps[(32'(phase_q)*Lanes)+lane].q
        };
        smp_s0_q[lane] <= window_q[(32'(phase_q)*Lanes)+lane];
        inv_smp_s0_q[lane] <= ~window_q[(32'(phase_q)*Lanes)+lane];
      end
    end
  end

  // S1 PRODUCTS
  typedef struct packed {
    logic signed [MulW-1:0] ii;
    logic signed [MulW-1:0] qq;
    logic signed [MulW-1:0] cross_iq;  // fi zq + fi
    logic signed [MulW-1:0] cross_qi;  // fq zi + fq
  } prod_t;

  logic               valid_s1_q;
  logic               first_s1_q;
  logic               last_s1_q;
  logic  [PhaseW-1:0] group_s1_q;
  prod_t [ Lanes-1:0] prod_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else if (clear) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= valid_s0_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0_q) begin
      first_s1_q <= first_s0_q;
      last_s1_q  <= last_s0_q;
      group_s1_q <= group_s0_q;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        prod_s1_q[lane].ii       <= tap_s0_q[lane].i * smp_s0_q[lane].i;
        prod_s1_q[lane].qq       <= tap_s0_q[lane].q * smp_s0_q[lane].q;
        prod_s1_q[lane].cross_iq <= neg_tap_s0_q[lane].i * inv_smp_s0_q[lane].q;
        prod_s1_q[lane].cross_qi <= neg_tap_s0_q[lane].q * inv_smp_s0_q[lane].i;
      end
    end
  end

  // S2 PAIR SUMS, conj(f) z before the tap correction
  logic                               valid_s2_q;
  logic                               first_s2_q;
  logic                               last_s2_q;
  logic signed [      1:0][PairW-1:0] re_s2_q;
  logic signed [      1:0][PairW-1:0] im_s2_q;
  logic signed [CorrW-1:0]            corr_s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
    end else if (clear) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      first_s2_q <= first_s1_q;
      last_s2_q  <= last_s1_q;
      corr_s2_q  <= corr_q[group_s1_q];
      for (int unsigned pair = 0; pair < 2; pair++) begin
        re_s2_q[pair] <= PairW'(prod_s1_q[2*pair].ii) + PairW'(prod_s1_q[2*pair].qq) +
            PairW'(prod_s1_q[2*pair+1].ii) + PairW'(prod_s1_q[2*pair+1].qq);
        im_s2_q[pair] <= PairW'(prod_s1_q[2*pair].cross_iq) - PairW'(prod_s1_q[2*pair].cross_qi) +
            PairW'(prod_s1_q[2*pair+1].cross_iq) - PairW'(prod_s1_q[2*pair+1].cross_qi);
      end
    end
  end

  // S3 SUM OF THE FOUR PRODUCTS
  logic                  valid_s3_q;
  logic                  first_s3_q;
  logic                  last_s3_q;
  logic signed [PairW:0] quad_re_s3_q;
  logic signed [PairW:0] quad_im_s3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3_q <= 1'b0;
    end else if (clear) begin
      valid_s3_q <= 1'b0;
    end else begin
      valid_s3_q <= valid_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      first_s3_q <= first_s2_q;
      last_s3_q <= last_s2_q;
      quad_re_s3_q <= (PairW + 1)'($signed(re_s2_q[0])) + (PairW + 1)'($signed(re_s2_q[1]));
      quad_im_s3_q <= (PairW + 1)'($signed(
          im_s2_q[0]
      )) + (PairW + 1)'($signed(
          im_s2_q[1]
      )) - (PairW + 1)'(corr_s2_q);
    end
  end

  // S4, S5 ACCUMULATE OVER THE FOUR PHASES
  // The sum is kept in two halves, and the carry out of the lower half enters the upper half one
  // cycle later. The rounding constant starts the sum. Shifts from FirAccW on always give 0,
  // since the sum stays below 2^35 in magnitude. The shift is taken once the segment runs, when
  // the taps and the shift of its half are on the inputs.
  localparam int unsigned LoW = FirAccW / 2;
  localparam int unsigned HiW = FirAccW - LoW;

  typedef struct packed {
    logic [LoW-1:0]        lo;
    logic                  carry;
    logic signed [HiW-1:0] hi;     // upper half of this phase's term
  } split_t;

  logic                      shift_in_range_q;
  logic signed [FirAccW-1:0] round_start_q;
  logic signed [ ShiftW-1:0] shift_q;

  always_ff @(posedge clk) begin
    if ((state_q == ST_FILL) && (fill_q == '0)) begin
      shift_q          <= in_shift;
      shift_in_range_q <= (in_shift < $signed(ShiftW'(FirAccW)));
      round_start_q    <= FirAccW'(round_const(in_shift));
    end
  end

  function automatic split_t lower_step(input logic first, input logic [LoW-1:0] acc_lo,
                                        input logic [LoW-1:0] round_lo,
                                        input logic signed [PairW:0] quad);
    logic signed [FirAccW-1:0] term;
    logic        [      LoW:0] sum;
    term             = FirAccW'(quad);
    sum              = (LoW + 1)'(first ? round_lo : acc_lo) + (LoW + 1)'(term[LoW-1:0]);
    lower_step.lo    = sum[LoW-1:0];
    lower_step.carry = sum[LoW];
    lower_step.hi    = term[FirAccW-1:LoW];
  endfunction

  logic                      valid_s4_q;
  logic                      first_s4_q;
  logic                      last_s4_q;
  split_t                    re_s4_q;
  split_t                    im_s4_q;
  logic signed [    HiW-1:0] acc_re_hi_q;
  logic signed [    HiW-1:0] acc_im_hi_q;
  logic signed [    HiW-1:0] sum_re_hi;
  logic signed [    HiW-1:0] sum_im_hi;
  logic                      total_valid_q;
  logic signed [FirAccW-1:0] total_re_q;
  logic signed [FirAccW-1:0] total_im_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4_q    <= 1'b0;
      total_valid_q <= 1'b0;
    end else if (clear) begin
      valid_s4_q    <= 1'b0;
      total_valid_q <= 1'b0;
    end else begin
      valid_s4_q    <= valid_s3_q;
      total_valid_q <= valid_s4_q && last_s4_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3_q) begin
      first_s4_q <= first_s3_q;
      last_s4_q  <= last_s3_q;
      re_s4_q    <= lower_step(first_s3_q, re_s4_q.lo, round_start_q[LoW-1:0], quad_re_s3_q);
      im_s4_q    <= lower_step(first_s3_q, im_s4_q.lo, round_start_q[LoW-1:0], quad_im_s3_q);
    end
  end

  assign sum_re_hi = (first_s4_q ? round_start_q[FirAccW-1:LoW] : acc_re_hi_q) + re_s4_q.hi +
      HiW'(re_s4_q.carry);
  assign sum_im_hi = (first_s4_q ? round_start_q[FirAccW-1:LoW] : acc_im_hi_q) + im_s4_q.hi +
      HiW'(im_s4_q.carry);

  always_ff @(posedge clk) begin
    if (valid_s4_q) begin
      acc_re_hi_q <= sum_re_hi;
      acc_im_hi_q <= sum_im_hi;
      total_re_q  <= {sum_re_hi, re_s4_q.lo};
      total_im_q  <= {sum_im_hi, im_s4_q.lo};
    end
  end

  // S6 SHIFT, S7 SATURATE
  logic                     valid_s6_q;
  logic                     valid_s7_q;
  logic signed [ WideW-1:0] re_s6_q;
  logic signed [ WideW-1:0] im_s6_q;
  ch_iq_t                   out_s7_q;
  logic        [ZAddrW-1:0] out_addr_q;
  logic                     out_down_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6_q <= 1'b0;
      valid_s7_q <= 1'b0;
    end else if (clear) begin
      valid_s6_q <= 1'b0;
      valid_s7_q <= 1'b0;
    end else begin
      valid_s6_q <= total_valid_q;
      valid_s7_q <= valid_s6_q;
    end
  end

  always_ff @(posedge clk) begin
    if (total_valid_q) begin
      if (shift_in_range_q) begin
        re_s6_q <= post_shift(AccW'(total_re_q), shift_q);
        im_s6_q <= post_shift(AccW'(total_im_q), shift_q);
      end else begin
        re_s6_q <= '0;
        im_s6_q <= '0;
      end
    end
    if (valid_s6_q) begin
      out_s7_q.i <= ChW'(post_saturate(re_s6_q, POST_16));
      out_s7_q.q <= ChW'(post_saturate(im_s6_q, POST_16));
    end
  end

  assign write_fire = valid_s7_q;

  always_ff @(posedge clk) begin
    if (start && (state_q == ST_IDLE)) begin
      out_addr_q <= in_out_addr;
      out_down_q <= in_down;
    end else if (write_fire) begin
      out_addr_q <= out_down_q ? out_addr_q - 1'b1 : out_addr_q + 1'b1;
    end
  end

  assign out_wr_en = valid_s7_q;
  assign out_wr_addr = out_addr_q;
  assign out_wr_data = out_s7_q;

  assign busy = (state_q != ST_IDLE);
  assign done = (state_q == ST_WAIT) && (pending_q == '0);

endmodule
