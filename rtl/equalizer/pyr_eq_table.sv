// Per-burst table of every shortened-channel tap times every constellation point.
module pyr_eq_table
  import pyr_pkg::*;
  import pyr_eq_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        clear,
    input  logic        start,
    input  taps_t       taps_right,
    input  taps_t       taps_left,
    output logic        done,
    output prod_table_t table_prod
);

  localparam int unsigned TapW = $clog2(MaxTaps);
  localparam int unsigned MulW = ProdW + RotW + 1;
  localparam logic [TapW-1:0] TapLast = TapW'(MaxTaps - 1);
  localparam logic signed [MulW-1:0] RoundHalf = MulW'(1) <<< (RotShift - 1);

  // SEQUENCER
  logic            run_q;
  logic            run_half_q;
  logic [TapW-1:0] run_tap_q;
  logic            run_last;

  assign run_last = run_q && run_half_q && (run_tap_q == TapLast);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q      <= 1'b0;
      run_half_q <= 1'b0;
      run_tap_q  <= '0;
    end else if (clear) begin
      run_q      <= 1'b0;
      run_half_q <= 1'b0;
      run_tap_q  <= '0;
    end else if (start) begin
      run_q      <= 1'b1;
      run_half_q <= 1'b0;
      run_tap_q  <= '0;
    end else if (run_q) begin
      if (run_last) begin
        run_q <= 1'b0;
      end
      if (run_tap_q == TapLast) begin
        run_tap_q  <= '0;
        run_half_q <= 1'b1;
      end else begin
        run_tap_q <= run_tap_q + 1'b1;
      end
    end
  end

  // STAGE A: ROTATION OPERANDS
  ch_iq_t                  tap_sel;
  logic                    a_valid_q;
  logic                    a_last_q;
  logic                    a_half_q;
  logic        [ TapW-1:0] a_tap_q;
  ch_iq_t                  a_tap_val_q;
  logic signed [ProdW-1:0] a_diff_q;
  logic signed [ProdW-1:0] a_sum_q;

  // Taps are padded to a power of two so that no index can fall outside the array.
  typedef ch_iq_t [(1<<TapW)-1:0] tap_slots_t;

  tap_slots_t right_slots;
  tap_slots_t left_slots;

  assign right_slots = tap_slots_t'($bits(tap_slots_t)'(taps_right));
  assign left_slots  = tap_slots_t'($bits(tap_slots_t)'(taps_left));
  assign tap_sel     = run_half_q ? left_slots[run_tap_q] : right_slots[run_tap_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
      a_last_q  <= 1'b0;
    end else if (clear) begin
      a_valid_q <= 1'b0;
      a_last_q  <= 1'b0;
    end else begin
      a_valid_q <= run_q;
      a_last_q  <= run_last;
    end
  end

  always_ff @(posedge clk) begin
    if (run_q) begin
      a_half_q    <= run_half_q;
      a_tap_q     <= run_tap_q;
      a_tap_val_q <= tap_sel;
      a_diff_q    <= ProdW'(tap_sel.i) - ProdW'(tap_sel.q);
      a_sum_q     <= ProdW'(tap_sel.i) + ProdW'(tap_sel.q);
    end
  end

  // STAGE B: TIMES 1/SQRT(2)
  logic                   b_valid_q;
  logic                   b_last_q;
  logic                   b_half_q;
  logic        [TapW-1:0] b_tap_q;
  ch_iq_t                 b_tap_val_q;
  logic signed [MulW-1:0] b_rot_i_q;
  logic signed [MulW-1:0] b_rot_q_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_last_q  <= 1'b0;
    end else if (clear) begin
      b_valid_q <= 1'b0;
      b_last_q  <= 1'b0;
    end else begin
      b_valid_q <= a_valid_q;
      b_last_q  <= a_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid_q) begin
      b_half_q    <= a_half_q;
      b_tap_q     <= a_tap_q;
      b_tap_val_q <= a_tap_val_q;
      b_rot_i_q   <= MulW'(a_diff_q) * MulW'(InvSqrt2);
      b_rot_q_q   <= MulW'(a_sum_q) * MulW'(InvSqrt2);
    end
  end

  // STAGE C: ROUND AND FILL THE ROW
  logic signed [ MulW-1:0] rot_i_round;
  logic signed [ MulW-1:0] rot_q_round;
  logic signed [ProdW-1:0] even_i;
  logic signed [ProdW-1:0] even_q;
  logic signed [ProdW-1:0] odd_i;
  logic signed [ProdW-1:0] odd_q;
  logic                    unused_round;
  prod_row_t               row;

  // Rounded products fit ProdW bits, so the bits above and below are dropped.
  assign rot_i_round = b_rot_i_q + RoundHalf;
  assign rot_q_round = b_rot_q_q + RoundHalf;
  assign even_i = ProdW'(b_tap_val_q.i);
  assign even_q = ProdW'(b_tap_val_q.q);
  assign odd_i = rot_i_round[RotShift+:ProdW];
  assign odd_q = rot_q_round[RotShift+:ProdW];
  assign unused_round = ^{rot_i_round[MulW-1:RotShift+ProdW], rot_i_round[RotShift-1:0],
                          rot_q_round[MulW-1:RotShift+ProdW], rot_q_round[RotShift-1:0]};

  // Point p is b times exp(j*2*pi*p/8). Odd points rotate the 45-degree product.
  always_comb begin
    row[0] = '{i: even_i, q: even_q};
    row[1] = '{i: odd_i, q: odd_q};
    row[2] = '{i: -even_q, q: even_i};
    row[3] = '{i: -odd_q, q: odd_i};
    row[4] = '{i: -even_i, q: -even_q};
    row[5] = '{i: -odd_i, q: -odd_q};
    row[6] = '{i: even_q, q: -even_i};
    row[7] = '{i: odd_q, q: -odd_i};
  end

  always_ff @(posedge clk) begin
    if (b_valid_q) begin
      table_prod[b_half_q][b_tap_q] <= row;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else if (clear) begin
      done <= 1'b0;
    end else begin
      done <= b_valid_q && b_last_q;
    end
  end

endmodule
