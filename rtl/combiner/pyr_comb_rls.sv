// Inverse QR-RLS recursion of the combiner, one factor column per cycle.
module pyr_comb_rls
  import pyr_pkg::*;
  import pyr_comb_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic                    init_valid,
    output logic                    init_ready,
    input  logic      [LambdaW-1:0] init_lambda,
    input  logic      [Sigma2W-1:0] init_power,
    input  logic                    upd_valid,
    output logic                    upd_ready,
    input  comb_vec_t               upd_x,
    input  ch_iq_t                  upd_d,
    output logic                    upd_done,
    output weights_t                rls_weights,
    output ch_iq_t                  rls_error,
    output logic                    rls_gamma_ok,
    output logic                    rls_diag_ok
);

  // FORMATS
  localparam int unsigned M = CombSize;
  localparam int unsigned ColW = $clog2(CombSize);
  localparam logic [ColW-1:0] FirstCol = ColW'(CombSize - 1);
  localparam int unsigned XW = ChW;
  localparam int unsigned LW = 20;  // factor, lead vector and gain, Q6.14
  localparam int unsigned LF = 14;
  localparam int unsigned BW = 18;  // b = x^H L, Q8.10
  localparam int unsigned BF = 10;
  localparam int unsigned HW = 34;  // prefix sums of |b|^2, unsigned Q18.16
  localparam int unsigned HF = 16;
  localparam int unsigned TW = 34;  // prefix sums of conj(b) L, Q16.18
  localparam int unsigned TF = 18;
  localparam int unsigned UW = 18;  // rsqrt mantissa input and scalars, 18 bits
  localparam int unsigned YW = 17;  // rsqrt result, Q0.17
  localparam int unsigned KW = 5;
  localparam int unsigned CW = 18;  // rotation factors, Q2.16
  localparam int unsigned CF = 16;
  localparam int unsigned IlamW = 17;  // lambda^-1/2, Q1.16
  localparam int unsigned WIW = 22;  // weights inside, Q4.18
  localparam int unsigned WIF = 18;
  localparam int unsigned EW = 18;  // normalized error, Q6.12
  localparam int unsigned EF = 12;
  localparam int unsigned EFullW = XW + WIW + 6;  // raw error, WIF fraction bits
  localparam int unsigned LastStage = 21;

  // A column is written back in stage WriteStage, and the launch of the next update
  // takes it from there in the same cycle. The weights for the error are loaded into
  // the column read register in the cycle after the previous update writes them in
  // stage LastStage of its last column, and multiplied one cycle later.
  localparam int unsigned WriteStage = 17;
  localparam int unsigned MinGap = WriteStage;
  localparam int unsigned ErrorStart = LastStage + M - MinGap + 1;  // w^H x, cycles after accept
  localparam int unsigned ErrorStages = ErrorStart + 6;

  // The factor starts at 16 y on the diagonal, y in Q0.17.
  localparam int unsigned InitShift = LF + 4 - YW;
  // beta = b 2^(8-k) in Q2.16 is b shifted up by BetaUp and down by k - 7.
  localparam int unsigned BetaUp = CF + 1 - BF;

  localparam logic [UW-1:0] SigmaOne = UW'(1) << 15;  // 1.0 in Q3.15
  localparam logic [KW-1:0] KOne = KW'(8);  // exponent of H = 1.0

  typedef struct packed {
    logic            valid;
    logic [ColW-1:0] col;
  } col_tag_t;

  // HELPERS
  function automatic logic signed [63:0] sat(input logic signed [63:0] value,
                                             input int unsigned width);
    logic signed [63:0] high;
    logic signed [63:0] low;
    high = (64'sd1 <<< (width - 1)) - 64'sd1;
    low  = -(64'sd1 <<< (width - 1));
    if (value > high) begin
      sat = high;
    end else if (value < low) begin
      sat = low;
    end else begin
      sat = value;
    end
  endfunction

  function automatic logic signed [63:0] round_shift(input logic signed [63:0] value,
                                                     input int unsigned shift);
    logic signed [63:0] half;
    half = (shift == 0) ? 64'sd0 : (64'sd1 <<< (shift - 1));
    round_shift = (value + half) >>> shift;
  endfunction

  // CONTROL
  logic                     active_q;
  logic                     init_busy_q;
  logic     [          2:0] init_step_q;
  logic                     init_h_valid_q;
  logic     [          1:0] pending_q;
  logic     [          4:0] gap_q;
  logic                     launch_q;
  logic     [     ColW-1:0] launch_col_q;
  col_tag_t                 tag_q               [1:LastStage];
  logic     [ErrorStages:1] accept_q;
  logic                     init_fire;
  logic                     upd_fire;
  logic                     init_capture_power;
  logic                     init_capture_lambda;
  logic     [  LastStage:1] first_col;
  logic     [  LastStage:1] last_col;

  // A waiting init takes priority and ends the burst.
  assign init_ready = !init_busy_q && (pending_q == '0);
  assign upd_ready = active_q && !init_busy_q && !init_valid && (gap_q >= 5'(MinGap));
  assign init_fire = init_valid && init_ready;
  assign upd_fire = upd_valid && upd_ready;
  assign init_capture_power = init_busy_q && (init_step_q == 3'd5);
  assign init_capture_lambda = init_busy_q && (init_step_q == 3'd6);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      init_busy_q    <= 1'b0;
      init_step_q    <= '0;
      init_h_valid_q <= 1'b0;
      pending_q      <= '0;
      gap_q          <= 5'(MinGap);
      launch_q       <= 1'b0;
      launch_col_q   <= '0;
      accept_q       <= '0;
    end else if (clear) begin
      active_q       <= 1'b0;
      init_busy_q    <= 1'b0;
      init_step_q    <= '0;
      init_h_valid_q <= 1'b0;
      pending_q      <= '0;
      gap_q          <= 5'(MinGap);
      launch_q       <= 1'b0;
      launch_col_q   <= '0;
      accept_q       <= '0;
    end else begin
      // Init: two reciprocal square roots, then the factor, lambda and weights load.
      if (init_fire) begin
        init_busy_q <= 1'b1;
        init_step_q <= 3'd1;
        active_q    <= 1'b0;
      end else if (init_busy_q) begin
        init_step_q <= init_step_q + 3'd1;
        if (init_capture_lambda) begin
          init_busy_q <= 1'b0;
          active_q    <= 1'b1;
        end
      end
      init_h_valid_q <= init_busy_q && (init_step_q == 3'd1 || init_step_q == 3'd2);

      // Update launch and spacing
      // Two updates overlap when they are accepted back to back.
      pending_q <= pending_q + 2'(upd_fire) - 2'(last_col[LastStage]);

      if (upd_fire) begin
        gap_q <= 5'd1;
      end else if (gap_q < 5'(MinGap)) begin
        gap_q <= gap_q + 5'd1;
      end

      if (upd_fire) begin
        launch_q     <= 1'b1;
        launch_col_q <= FirstCol - ColW'(1);
      end else if (launch_q) begin
        launch_q     <= (launch_col_q != '0);
        launch_col_q <= launch_col_q - ColW'(1);
      end

      accept_q <= {accept_q[ErrorStages-1:1], upd_fire};
    end
  end

  // COLUMN TAGS
  col_tag_t launch_tag;

  always_comb begin
    launch_tag.valid = upd_fire || launch_q;
    launch_tag.col   = upd_fire ? FirstCol : launch_col_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 1; stage <= LastStage; stage++) begin
        tag_q[stage] <= '0;
      end
    end else if (clear) begin
      for (int unsigned stage = 1; stage <= LastStage; stage++) begin
        tag_q[stage] <= '0;
      end
    end else begin
      tag_q[1] <= launch_tag;
      for (int unsigned stage = 2; stage <= LastStage; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  for (genvar stage = 1; stage <= LastStage; stage++) begin : g_flags
    assign first_col[stage] = tag_q[stage].valid && tag_q[stage].col == FirstCol;
    assign last_col[stage]  = tag_q[stage].valid && tag_q[stage].col == '0;
  end

  // BURST AND UPDATE REGISTERS
  logic        [Sigma2W-1:0] power_q;
  logic        [       16:0] lambda_q;  // Q1.16, at most 1.0
  logic        [  IlamW-1:0] ilam_q;
  logic        [       KW:0] b_shift_q;  // E + LF - BF, E the block exponent of the burst
  logic        [       KW:0] e_shift_q;  // E + WIF - EF
  comb_vec_t                 x_q;
  logic signed [     XW-1:0] d_re_q;
  logic signed [     XW-1:0] d_im_q;

  always_ff @(posedge clk) begin
    if (init_fire) begin
      power_q  <= init_power;
      lambda_q <= (init_lambda == '0) ? 17'h10000 : {1'b0, init_lambda};
    end
  end

  always_ff @(posedge clk) begin
    if (upd_fire) begin
      x_q    <= upd_x;
      d_re_q <= upd_d.i;
      d_im_q <= upd_d.q;
    end
  end

  // WEIGHTS, Q4.18
  logic signed [WIW-1:0] w_re_q  [M];
  logic signed [WIW-1:0] w_im_q  [M];

  // FACTOR
  // Entries above the diagonal are constant zero.
  logic signed [ LW-1:0] fac_re  [M] [M];
  logic signed [ LW-1:0] fac_im  [M] [M];
  logic signed [ LW-1:0] new_re  [M];
  logic signed [ LW-1:0] new_im  [M];
  logic        [ YW-1:0] rsqrt_y;
  logic        [ KW-1:0] rsqrt_k;

  for (genvar row = 0; row < M; row++) begin : g_fac_row
    for (genvar col = 0; col < M; col++) begin : g_fac_col
      if (row >= col) begin : g_lower
        logic signed [LW-1:0] entry_re_q;
        logic signed [LW-1:0] entry_im_q;

        always_ff @(posedge clk) begin
          if (init_capture_power) begin
            entry_re_q <= (row == col) ? LW'({rsqrt_y, InitShift'(0)}) : '0;
            entry_im_q <= '0;
          end else if (tag_q[WriteStage].valid && tag_q[WriteStage].col == ColW'(col)) begin
            entry_re_q <= new_re[row];
            entry_im_q <= new_im[row];
          end
        end

        assign fac_re[row][col] = entry_re_q;
        assign fac_im[row][col] = entry_im_q;
      end else begin : g_upper
        assign fac_re[row][col] = '0;
        assign fac_im[row][col] = '0;
      end
    end
  end

  // S1 COLUMN READ
  // Back to back, column j of the next update is launched in the cycle that column j
  // of the current one is written, so the read takes the rotation's result directly.
  // Between the launches the register takes the weights, so the a priori error uses
  // the same multipliers. The two never meet because updates are 17 cycles apart.
  logic signed [WIW-1:0] col_re_s1  [M];
  logic signed [WIW-1:0] col_im_s1  [M];
  logic                  write_hit;
  logic                  error_load;

  assign write_hit  = tag_q[WriteStage].valid && tag_q[WriteStage].col == launch_tag.col;
  assign error_load = accept_q[ErrorStart-1];

  always_ff @(posedge clk) begin
    if (launch_tag.valid) begin
      for (int unsigned row = 0; row < M; row++) begin
        if (write_hit) begin
          col_re_s1[row] <= (ColW'(row) >= launch_tag.col) ? WIW'(new_re[row]) : '0;
          col_im_s1[row] <= (ColW'(row) >= launch_tag.col) ? WIW'(new_im[row]) : '0;
        end else begin
          col_re_s1[row] <= WIW'(fac_re[row][launch_tag.col]);
          col_im_s1[row] <= WIW'(fac_im[row][launch_tag.col]);
        end
      end
    end else if (error_load) begin
      for (int unsigned row = 0; row < M; row++) begin
        col_re_s1[row] <= w_re_q[row];
        col_im_s1[row] <= w_im_q[row];
      end
    end
  end

  // S2-S3 ROW PRODUCTS conj(x_i) L_ij, OR conj(w_i) x_i FOR THE ERROR
  localparam int unsigned XLW = XW + LW + 1;
  localparam int unsigned XWW = XW + WIW + 1;

  logic signed [XWW-1:0] xl_re_q [M];  // Re: x_re B_re + x_im B_im
  logic signed [XWW-1:0] xl_im_q [M];  // x_re B_im - x_im B_re
  logic signed [XLW-1:0] xl_re_s3[M];
  logic signed [XLW-1:0] xl_im_s3[M];

  for (genvar row = 0; row < M; row++) begin : g_xl
    pyr_comb_rls_mul #(
        .A_W  (WIW),
        .B_W  (XW),
        .TERMS(2)
    ) u_re (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(tag_q[1].valid || accept_q[ErrorStart]),
        .in_a    ({col_im_s1[row], col_re_s1[row]}),
        .in_b    ({x_q[row].q, x_q[row].i}),
        .out_p   (xl_re_q[row])
    );

    pyr_comb_rls_mul #(
        .A_W   (WIW),
        .B_W   (XW),
        .TERMS (2),
        .NEGATE(2'b10)
    ) u_im (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(tag_q[1].valid || accept_q[ErrorStart]),
        .in_a    ({col_re_s1[row], col_im_s1[row]}),
        .in_b    ({x_q[row].q, x_q[row].i}),
        .out_p   (xl_im_q[row])
    );

    // A factor entry is narrower than a weight, so its products fit the narrower sum.
    assign xl_re_s3[row] = XLW'(xl_re_q[row]);
    assign xl_im_s3[row] = XLW'(xl_im_q[row]);
  end

  // S4-S5 COLUMN SUM
  localparam int unsigned SumW = XLW + 3;

  logic signed [SumW-1:0] pair_re_s4[M/2];
  logic signed [SumW-1:0] pair_im_s4[M/2];
  logic signed [SumW-1:0] sum_re_s5;
  logic signed [SumW-1:0] sum_im_s5;

  always_ff @(posedge clk) begin
    if (tag_q[3].valid) begin
      for (int unsigned pair = 0; pair < M / 2; pair++) begin
        pair_re_s4[pair] <= SumW'(xl_re_s3[2*pair]) + SumW'(xl_re_s3[2*pair+1]);
        pair_im_s4[pair] <= SumW'(xl_im_s3[2*pair]) + SumW'(xl_im_s3[2*pair+1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag_q[4].valid) begin
      sum_re_s5 <= pair_re_s4[0] + pair_re_s4[1] + pair_re_s4[2] + pair_re_s4[3];
      sum_im_s5 <= pair_im_s4[0] + pair_im_s4[1] + pair_im_s4[2] + pair_im_s4[3];
    end
  end

  // S6 b_j = 2^-E sum, rounded to Q8.10, AND SHARED OPERANDS
  // The conj(b_j) L_j products of stage 6 and the rotation's s_j l_j+1 products of
  // stage 15 run on one set of multipliers. A column spends one cycle in each, so an
  // update uses them in cycles 6 to 13 and 15 to 22 after its accept, and the next
  // update, at least 17 cycles later, from cycle 23 on.
  logic signed [BW-1:0] share_a_re_q;  // b_j in stage 6, s_j in stage 15, both 18 bits
  logic signed [BW-1:0] share_a_im_q;
  logic signed [LW-1:0] share_b_re_q[M];  // L_j in stage 6, l_j+1 in stage 15
  logic signed [LW-1:0] share_b_im_q[M];

  // S7-S8 PRODUCTS |b|^2 AND conj(b) L, S16-S17 s l
  localparam int unsigned BBW = 2 * BW;
  localparam int unsigned BLW = BW + LW;

  logic signed [BBW-1:0] bb_re_s8;
  logic signed [BBW-1:0] bb_im_s8;
  logic signed [BLW-1:0] share_rr [M];
  logic signed [BLW-1:0] share_ii [M];
  logic signed [BLW-1:0] share_ri [M];
  logic signed [BLW-1:0] share_ir [M];

  pyr_comb_rls_mul #(
      .A_W(BW),
      .B_W(BW)
  ) u_bb_re (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(tag_q[6].valid),
      .in_a    (share_a_re_q),
      .in_b    (share_a_re_q),
      .out_p   (bb_re_s8)
  );

  pyr_comb_rls_mul #(
      .A_W(BW),
      .B_W(BW)
  ) u_bb_im (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(tag_q[6].valid),
      .in_a    (share_a_im_q),
      .in_b    (share_a_im_q),
      .out_p   (bb_im_s8)
  );

  for (genvar row = 0; row < M; row++) begin : g_bl
    pyr_comb_rls_mul #(
        .A_W(LW),
        .B_W(BW)
    ) u_rr (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(tag_q[6].valid || tag_q[15].valid),
        .in_a    (share_b_re_q[row]),
        .in_b    (share_a_re_q),
        .out_p   (share_rr[row])
    );

    pyr_comb_rls_mul #(
        .A_W(LW),
        .B_W(BW)
    ) u_ii (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(tag_q[6].valid || tag_q[15].valid),
        .in_a    (share_b_im_q[row]),
        .in_b    (share_a_im_q),
        .out_p   (share_ii[row])
    );

    pyr_comb_rls_mul #(
        .A_W(LW),
        .B_W(BW)
    ) u_ri (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(tag_q[6].valid || tag_q[15].valid),
        .in_a    (share_b_im_q[row]),
        .in_b    (share_a_re_q),
        .out_p   (share_ri[row])
    );

    pyr_comb_rls_mul #(
        .A_W(LW),
        .B_W(BW)
    ) u_ir (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(tag_q[6].valid || tag_q[15].valid),
        .in_a    (share_b_re_q[row]),
        .in_b    (share_a_im_q),
        .out_p   (share_ir[row])
    );
  end

  // S9 ROUND TO THE SUM FORMATS
  logic        [HW-1:0] sq_s9;
  logic signed [TW-1:0] tq_re_s9[M];
  logic signed [TW-1:0] tq_im_s9[M];

  always_ff @(posedge clk) begin
    if (tag_q[8].valid) begin
      sq_s9 <= HW'(sat(round_shift(64'(bb_re_s8) + 64'(bb_im_s8), 2 * BF - HF), HW + 1));
      for (int unsigned row = 0; row < M; row++) begin
        tq_re_s9[row] <= TW'(sat(
            round_shift(64'(share_rr[row]) + 64'(share_ii[row]), BF + LF - TF), TW
        ));
        tq_im_s9[row] <= TW'(sat(
            round_shift(64'(share_ri[row]) - 64'(share_ir[row]), BF + LF - TF), TW
        ));
      end
    end
  end

  // S10 PREFIX SUMS, H_j = H_j+1 + |b_j|^2 and T_j = T_j+1 + conj(b_j) L_j
  // The init sequence borrows the H register to feed the reciprocal square root.
  localparam logic [HW:0] HMax = {1'b0, {HW{1'b1}}};

  logic        [HW-1:0] h_s10;
  logic        [HW-1:0] h_prev;
  logic        [  HW:0] h_sum;
  logic signed [TW-1:0] t_re_s10 [M];
  logic signed [TW-1:0] t_im_s10 [M];
  logic        [HW-1:0] h_lambda;
  logic        [HW-1:0] h_power;

  assign h_lambda = HW'(lambda_q);
  assign h_power  = (power_q == '0) ? HW'(2) : {1'b0, power_q, 1'b0};
  assign h_prev   = first_col[9] ? h_lambda : h_s10;
  assign h_sum    = {1'b0, h_prev} + {1'b0, sq_s9};

  always_ff @(posedge clk) begin
    if (tag_q[9].valid) begin
      h_s10 <= (h_sum > HMax) ? HMax[HW-1:0] : h_sum[HW-1:0];
      for (int unsigned row = 0; row < M; row++) begin
        t_re_s10[row] <= TW'(sat(
            (first_col[9] ? 64'sd0 : 64'(t_re_s10[row])) + 64'(tq_re_s9[row]), TW
        ));
        t_im_s10[row] <= TW'(sat(
            (first_col[9] ? 64'sd0 : 64'(t_im_s10[row])) + 64'(tq_im_s9[row]), TW
        ));
      end
    end else if (init_busy_q && init_step_q == 3'd1) begin
      h_s10 <= h_power;
    end else if (init_busy_q && init_step_q == 3'd2) begin
      h_s10 <= h_lambda;
    end
  end

  // S11-S13 RECIPROCAL SQUARE ROOT OF H_j
  logic [UW-1:0] u_s11;
  logic [KW-1:0] k_s11;
  logic          rsqrt_valid;

  pyr_comb_rls_rsqrt #(
      .IN_W(HW)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tag_q[10].valid || init_h_valid_q),
      .in_x     (h_s10),
      .norm_u_s1(u_s11),
      .norm_k_s1(k_s11),
      .out_valid(rsqrt_valid),
      .out_y    (rsqrt_y),
      .out_k    (rsqrt_k)
  );

  // b_j, T_j and the gamma check travel beside the root.
  logic signed [BW-1:0] b_re_d     [ 7:11];
  logic signed [BW-1:0] b_im_d     [ 7:11];
  logic signed [TW-1:0] t_re_d     [11:12] [M];
  logic signed [TW-1:0] t_im_d     [11:12] [M];
  logic                 gamma_ok_q;

  always_ff @(posedge clk) begin
    if (tag_q[6].valid) begin
      b_re_d[7] <= share_a_re_q;
      b_im_d[7] <= share_a_im_q;
    end
    for (int unsigned stage = 8; stage <= 11; stage++) begin
      if (tag_q[stage-1].valid) begin
        b_re_d[stage] <= b_re_d[stage-1];
        b_im_d[stage] <= b_im_d[stage-1];
      end
    end
    if (tag_q[10].valid) begin
      t_re_d[11] <= t_re_s10;
      t_im_d[11] <= t_im_s10;
    end
    if (tag_q[11].valid) begin
      t_re_d[12] <= t_re_d[11];
      t_im_d[12] <= t_im_d[11];
    end
    // gamma = lambda / H_0 lies in (0, 1] when H_0 >= lambda.
    if (last_col[10]) begin
      gamma_ok_q <= (h_s10 >= h_lambda) && (h_s10 != '0);
    end
  end

  // S12 SCALED MANTISSA AND NORMALIZED b
  // beta = b 2^(8-k) has magnitude below 2, because |b_j|^2 <= H_j.
  logic        [UW-1:0] ut_s12;  // u lambda^-1/2, Q3.15
  logic signed [UW-1:0] beta_re_s12;  // Q2.16
  logic signed [UW-1:0] beta_im_s12;

  always_ff @(posedge clk) begin
    if (tag_q[11].valid) begin
      ut_s12      <= UW'(({17'b0, u_s11} * {18'b0, ilam_q} + 35'(1 << 16)) >> 17);
      beta_re_s12 <= UW'(sat(round_shift(64'(b_re_d[11]) <<< BetaUp, 32'(k_s11) - 7), UW));
      beta_im_s12 <= UW'(sat(round_shift(64'(b_im_d[11]) <<< BetaUp, 32'(k_s11) - 7), UW));
    end
  end

  // S13 beta lambda^-1/2
  logic        [    UW-1:0] ut_s13;
  logic signed [    UW-1:0] bt_re_s13;  // Q3.15
  logic signed [    UW-1:0] bt_im_s13;
  logic signed [UW+IlamW:0] bt_re_prod;
  logic signed [UW+IlamW:0] bt_im_prod;

  assign bt_re_prod = beta_re_s12 * $signed({1'b0, ilam_q});
  assign bt_im_prod = beta_im_s12 * $signed({1'b0, ilam_q});

  always_ff @(posedge clk) begin
    if (tag_q[12].valid) begin
      ut_s13    <= ut_s12;
      bt_re_s13 <= UW'(sat(round_shift(64'(bt_re_prod), 17), UW));
      bt_im_s13 <= UW'(sat(round_shift(64'(bt_im_prod), 17), UW));
    end
  end

  // S14 ROTATION FACTORS
  // sigma holds sqrt(u_j+1 / lambda) of the column before, c = y_j sigma 2^(k_j+1 - k_j),
  // s = y_j beta~_j. The last column leaves sigma = 1 and k = 8 for the next update.
  logic        [   UW-1:0] sigma_q;  // Q3.15
  logic        [   KW-1:0] k_next_q;
  logic        [YW+UW-1:0] cm_s14;
  logic        [      5:0] c_shift_s14;
  logic signed [   CW-1:0] s_re_s14;
  logic signed [   CW-1:0] s_im_s14;
  logic        [   YW-1:0] y_s14;
  logic        [   KW-1:0] k_s14;
  logic        [YW+UW-1:0] sigma_prod;
  logic signed [YW+UW+1:0] s_re_prod;
  logic signed [YW+UW+1:0] s_im_prod;

  assign sigma_prod = {{UW{1'b0}}, rsqrt_y} * {{YW{1'b0}}, ut_s13};
  assign s_re_prod  = $signed({1'b0, rsqrt_y}) * bt_re_s13;
  assign s_im_prod  = $signed({1'b0, rsqrt_y}) * bt_im_s13;

  always_ff @(posedge clk) begin
    if (tag_q[13].valid) begin
      cm_s14      <= {{UW{1'b0}}, rsqrt_y} * {{YW{1'b0}}, sigma_q};
      c_shift_s14 <= 6'(CF) + 6'(rsqrt_k) - 6'(k_next_q);
      s_re_s14    <= CW'(sat(round_shift(64'(s_re_prod), YW + 15 - CF), CW));
      s_im_s14    <= CW'(sat(round_shift(64'(s_im_prod), YW + 15 - CF), CW));
      y_s14       <= rsqrt_y;
      k_s14       <= rsqrt_k;
    end
  end

  always_ff @(posedge clk) begin
    if (init_capture_lambda) begin
      sigma_q  <= SigmaOne;
      k_next_q <= KOne;
    end else if (tag_q[13].valid) begin
      sigma_q  <= last_col[13] ? SigmaOne : UW'((sigma_prod + (YW + UW)'(1 << 16)) >> 17);
      k_next_q <= last_col[13] ? KOne : rsqrt_k;
    end
  end

  // S14-S15 LEAD PRODUCTS y_j T_j, S17-S18 GAIN PRODUCTS y_0 l_0
  // The gain products of the last column run on the lead multipliers three cycles
  // after its lead products, in a cycle that no column of this or the next update
  // occupies.
  logic                 gain_turn;
  logic        [YW-1:0] y_s16;
  logic signed [  YW:0] yt_a;
  logic signed [TW-1:0] yt_b_re_q [M];  // T_j, or l_0 for the gain
  logic signed [TW-1:0] yt_b_im_q [M];
  localparam int unsigned YTW = YW + 1 + TW;

  logic signed [YTW-1:0] yt_re_s15[M];
  logic signed [YTW-1:0] yt_im_s15[M];

  assign gain_turn = last_col[16];
  assign yt_a      = gain_turn ? $signed({1'b0, y_s16}) : $signed({1'b0, rsqrt_y});

  for (genvar row = 0; row < M; row++) begin : g_yt
    pyr_comb_rls_mul #(
        .A_W(YW + 1),
        .B_W(TW)
    ) u_re (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(tag_q[13].valid || gain_turn),
        .in_a    (yt_a),
        .in_b    (yt_b_re_q[row]),
        .out_p   (yt_re_s15[row])
    );

    pyr_comb_rls_mul #(
        .A_W(YW + 1),
        .B_W(TW)
    ) u_im (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(tag_q[13].valid || gain_turn),
        .in_a    (yt_a),
        .in_b    (yt_b_im_q[row]),
        .out_p   (yt_im_s15[row])
    );
  end

  // S15 c_j IN FIXED POINT, COLUMN READ FOR THE ROTATION
  logic signed [CW-1:0] c_s15;
  logic signed [LW-1:0] col_c_re_s15[M];
  logic signed [LW-1:0] col_c_im_s15[M];
  logic        [YW-1:0] y_s15;
  logic        [KW-1:0] k_s15;

  always_ff @(posedge clk) begin
    if (tag_q[14].valid) begin
      c_s15 <= CW'(sat(round_shift(64'(cm_s14), 32'(c_shift_s14)), CW));
      y_s15 <= y_s14;
      k_s15 <= k_s14;
      for (int unsigned row = 0; row < M; row++) begin
        col_c_re_s15[row] <= fac_re[row][tag_q[14].col];
        col_c_im_s15[row] <= fac_im[row][tag_q[14].col];
      end
    end
  end

  // S16 LEAD VECTOR l_j = r_j T_j
  // l is handed to the next column. The last column's l is the gain numerator and
  // leaves zero for the first column of the next update.
  logic signed [LW-1:0] lead_re[M];
  logic signed [LW-1:0] lead_im[M];
  logic        [KW-1:0] k_s16;

  always_comb begin
    for (int unsigned row = 0; row < M; row++) begin
      lead_re[row] = LW'(sat(round_shift(64'(yt_re_s15[row]), 32'(k_s15) + YW + TF - LF - 8), LW));
      lead_im[row] = LW'(sat(round_shift(64'(yt_im_s15[row]), 32'(k_s15) + YW + TF - LF - 8), LW));
    end
  end

  // T_j for the lead products, or the gain numerator l_0 of the last column
  always_ff @(posedge clk) begin
    if (tag_q[12].valid) begin
      yt_b_re_q <= t_re_d[12];
      yt_b_im_q <= t_im_d[12];
    end else if (last_col[15]) begin
      for (int unsigned row = 0; row < M; row++) begin
        yt_b_re_q[row] <= TW'(lead_re[row]);
        yt_b_im_q[row] <= TW'(lead_im[row]);
      end
    end
  end

  // SHARED OPERAND LOAD
  always_ff @(posedge clk) begin
    if (tag_q[5].valid) begin
      share_a_re_q <= BW'(sat(round_shift(64'(sum_re_s5), 32'(b_shift_q)), BW));
      share_a_im_q <= BW'(sat(round_shift(64'(sum_im_s5), 32'(b_shift_q)), BW));
      for (int unsigned row = 0; row < M; row++) begin
        share_b_re_q[row] <= fac_re[row][tag_q[5].col];
        share_b_im_q[row] <= fac_im[row][tag_q[5].col];
      end
    end else if (tag_q[14].valid) begin
      share_a_re_q <= s_re_s14;
      share_a_im_q <= s_im_s14;
      for (int unsigned row = 0; row < M; row++) begin
        share_b_re_q[row] <= first_col[14] ? '0 : lead_re[row];
        share_b_im_q[row] <= first_col[14] ? '0 : lead_im[row];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag_q[15].valid) begin
      y_s16 <= y_s15;
      k_s16 <= k_s15;
    end
  end

  // S16-S17 ROTATION, L'_j = c_j L_j - s_j l_j+1
  localparam int unsigned CLW = CW + LW;

  logic signed [CLW-1:0] cl_re_s17[M];
  logic signed [CLW-1:0] cl_im_s17[M];

  for (genvar row = 0; row < M; row++) begin : g_rot
    pyr_comb_rls_mul #(
        .A_W(LW),
        .B_W(CW)
    ) u_cl_re (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(tag_q[15].valid),
        .in_a    (col_c_re_s15[row]),
        .in_b    (c_s15),
        .out_p   (cl_re_s17[row])
    );

    pyr_comb_rls_mul #(
        .A_W(LW),
        .B_W(CW)
    ) u_cl_im (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(tag_q[15].valid),
        .in_a    (col_c_im_s15[row]),
        .in_b    (c_s15),
        .out_p   (cl_im_s17[row])
    );
  end

  // S17 WRITE BACK
  always_comb begin
    for (int unsigned row = 0; row < M; row++) begin
      new_re[row] = LW'(
          sat(round_shift(64'(cl_re_s17[row]) - 64'(share_rr[row]) + 64'(share_ii[row]), CF), LW));
      new_im[row] = LW'(
          sat(round_shift(64'(cl_im_s17[row]) - 64'(share_ri[row]) - 64'(share_ir[row]), CF), LW));
    end
  end

  // S17-S19 GAIN, k = y_0 l_0 2^(8-k_0)
  localparam int unsigned GainProdW = YW + 1 + LW;

  logic signed [GainProdW-1:0] gain_prod_re[M];
  logic signed [GainProdW-1:0] gain_prod_im[M];
  localparam int unsigned GainShiftW = $clog2((1 << KW) + YW);

  logic        [        KW-1:0] k_s17;
  logic        [GainShiftW-1:0] gain_shift_s18;
  logic signed [        LW-1:0] gain_re_s19    [M];
  logic signed [        LW-1:0] gain_im_s19    [M];

  for (genvar row = 0; row < M; row++) begin : g_gain
    assign gain_prod_re[row] = GainProdW'(yt_re_s15[row]);
    assign gain_prod_im[row] = GainProdW'(yt_im_s15[row]);
  end

  always_ff @(posedge clk) begin
    if (last_col[16]) begin
      k_s17 <= k_s16;
    end
    // The shift is summed a stage early to keep the add off the shifter's path
    if (last_col[17]) begin
      gain_shift_s18 <= GainShiftW'(k_s17) + GainShiftW'(YW - 8);
    end
    if (last_col[18]) begin
      for (int unsigned row = 0; row < M; row++) begin
        gain_re_s19[row] <= LW'(sat(round_shift(64'(gain_prod_re[row]), 32'(gain_shift_s18)), LW));
        gain_im_s19[row] <= LW'(sat(round_shift(64'(gain_prod_im[row]), 32'(gain_shift_s18)), LW));
      end
    end
  end

  // A PRIORI ERROR, e = d - w^H x, read after the previous weights are written
  localparam int unsigned WXW = XW + WIW;

  logic signed [   WXW+3:0] epair_re_q [M/2];
  logic signed [   WXW+3:0] epair_im_q [M/2];
  logic signed [   WXW+3:0] equad_re_q [M/4];
  logic signed [   WXW+3:0] equad_im_q [M/4];
  logic signed [    XW-1:0] ed_re_q;
  logic signed [    XW-1:0] ed_im_q;
  logic signed [   WXW+3:0] esum_re_q;
  logic signed [   WXW+3:0] esum_im_q;
  logic signed [EFullW-1:0] efull_re_q;
  logic signed [EFullW-1:0] efull_im_q;
  logic signed [    EW-1:0] en_re_q;
  logic signed [    EW-1:0] en_im_q;
  logic signed [    XW-1:0] eout_re_q;
  logic signed [    XW-1:0] eout_im_q;

  // conj(w) x = wr xr + wi xi + j (wr xi - wi xr), the imaginary part negated from the
  // column products
  always_ff @(posedge clk) begin
    if (accept_q[ErrorStart+2]) begin
      for (int unsigned pair = 0; pair < M / 2; pair++) begin
        epair_re_q[pair] <= (WXW + 4)'(xl_re_q[2*pair]) + (WXW + 4)'(xl_re_q[2*pair+1]);
        epair_im_q[pair] <= -((WXW + 4)'(xl_im_q[2*pair]) + (WXW + 4)'(xl_im_q[2*pair+1]));
      end
    end
    // The error is needed only by the weight step, so its sum takes a stage more than the
    // column sum of the loop.
    if (accept_q[ErrorStart+3]) begin
      for (int unsigned quad = 0; quad < M / 4; quad++) begin
        equad_re_q[quad] <= epair_re_q[2*quad] + epair_re_q[2*quad+1];
        equad_im_q[quad] <= epair_im_q[2*quad] + epair_im_q[2*quad+1];
      end
      ed_re_q <= d_re_q;
      ed_im_q <= d_im_q;
    end
    if (accept_q[ErrorStart+4]) begin
      esum_re_q <= equad_re_q[0] + equad_re_q[1];
      esum_im_q <= equad_im_q[0] + equad_im_q[1];
    end
    if (accept_q[ErrorStart+5]) begin
      efull_re_q <= (EFullW'(ed_re_q) <<< WIF) - EFullW'(esum_re_q);
      efull_im_q <= (EFullW'(ed_im_q) <<< WIF) - EFullW'(esum_im_q);
    end
    if (accept_q[ErrorStart+6]) begin
      en_re_q   <= EW'(sat(round_shift(64'(efull_re_q), 32'(e_shift_q)), EW));
      en_im_q   <= EW'(sat(round_shift(64'(efull_im_q), 32'(e_shift_q)), EW));
      eout_re_q <= XW'(sat(round_shift(64'(efull_re_q), WIF), XW));
      eout_im_q <= XW'(sat(round_shift(64'(efull_im_q), WIF), XW));
    end
  end

  // S19-S20 WEIGHT STEP, gain conj(e)
  localparam int unsigned GEW = LW + EW;

  logic signed [GEW-1:0] ge_rr[M];
  logic signed [GEW-1:0] ge_ii[M];
  logic signed [GEW-1:0] ge_ir[M];
  logic signed [GEW-1:0] ge_ri[M];

  for (genvar row = 0; row < M; row++) begin : g_ge
    pyr_comb_rls_mul #(
        .A_W(LW),
        .B_W(EW)
    ) u_rr (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(last_col[19]),
        .in_a    (gain_re_s19[row]),
        .in_b    (en_re_q),
        .out_p   (ge_rr[row])
    );

    pyr_comb_rls_mul #(
        .A_W(LW),
        .B_W(EW)
    ) u_ii (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(last_col[19]),
        .in_a    (gain_im_s19[row]),
        .in_b    (en_im_q),
        .out_p   (ge_ii[row])
    );

    pyr_comb_rls_mul #(
        .A_W(LW),
        .B_W(EW)
    ) u_ir (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(last_col[19]),
        .in_a    (gain_im_s19[row]),
        .in_b    (en_re_q),
        .out_p   (ge_ir[row])
    );

    pyr_comb_rls_mul #(
        .A_W(LW),
        .B_W(EW)
    ) u_ri (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(last_col[19]),
        .in_a    (gain_re_s19[row]),
        .in_b    (en_im_q),
        .out_p   (ge_ri[row])
    );
  end

  // S21 WEIGHTS, w += gain conj(e)
  always_ff @(posedge clk) begin
    if (init_capture_lambda) begin
      for (int unsigned row = 0; row < M; row++) begin
        w_re_q[row] <= '0;
        w_im_q[row] <= '0;
      end
    end else if (last_col[LastStage]) begin
      for (int unsigned row = 0; row < M; row++) begin
        w_re_q[row] <= WIW'(sat(
            64'(w_re_q[row]) + round_shift(64'(ge_rr[row]) + 64'(ge_ii[row]), LF + EF - WIF), WIW
        ));
        w_im_q[row] <= WIW'(sat(
            64'(w_im_q[row]) + round_shift(64'(ge_ir[row]) - 64'(ge_ri[row]), LF + EF - WIF), WIW
        ));
      end
    end
  end

  // S22 OUTPUTS
  // The weights leave rounded straight from the accumulator, without a register of
  // their own, to keep the done latency short. They change only with upd_done.
  logic diag_ok;

  always_comb begin
    diag_ok = 1'b1;
    for (int unsigned index = 0; index < M; index++) begin
      if (fac_re[index][index] <= '0 || fac_im[index][index] != '0) begin
        diag_ok = 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned row = 0; row < M; row++) begin
      rls_weights[row].i = WeightW'(sat(round_shift(64'(w_re_q[row]), WIF - WeightFrac), WeightW));
      rls_weights[row].q = WeightW'(sat(round_shift(64'(w_im_q[row]), WIF - WeightFrac), WeightW));
    end
  end

  always_ff @(posedge clk) begin
    if (last_col[LastStage]) begin
      rls_error.i  <= eout_re_q;
      rls_error.q  <= eout_im_q;
      rls_gamma_ok <= gamma_ok_q;
      rls_diag_ok  <= diag_ok;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_done <= 1'b0;
    end else begin
      upd_done <= last_col[LastStage] && !clear;
    end
  end

  // INIT RESULTS
  // E follows from rsqrt(2 power) = y 2^-k, so the factor starts at 16 y on the
  // diagonal. lambda = X 2^-16 gives lambda^-1/2 = y 2^(8-k) with k = 7 or 8.
  always_ff @(posedge clk) begin
    if (init_capture_power) begin
      b_shift_q <= (KW + 1)'(rsqrt_k) + (KW + 1)'(LF - BF);
      e_shift_q <= (KW + 1)'(rsqrt_k) + (KW + 1)'(WIF - EF);
    end
    if (init_capture_lambda) begin
      if (rsqrt_k == KW'(8)) begin
        ilam_q <= IlamW'(({1'b0, rsqrt_y} + (YW + 1)'(1)) >> 1);
      end else if (rsqrt_k == KW'(7)) begin
        ilam_q <= rsqrt_y;
      end else begin
        ilam_q <= '1;
      end
    end
  end

  // Shared multipliers, watched by the checker
  logic share_clash;

  assign share_clash = (tag_q[6].valid && tag_q[15].valid)
                    || (tag_q[1].valid && accept_q[ErrorStart])
                    || (tag_q[13].valid && gain_turn);

  // Values the pipeline does not use.
  logic unused_bits;

  assign unused_bits = ^{share_clash, rsqrt_valid, first_col[LastStage:10], first_col[8:1], bt_re_prod,
                         bt_im_prod, sigma_prod, s_re_prod, s_im_prod};

endmodule
