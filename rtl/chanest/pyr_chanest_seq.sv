// Op sequencer of the channel estimator: LS, energy, frequency and covariance passes.
module pyr_chanest_seq
  import pyr_pkg::*;
  import pyr_chanest_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      regs_dp_clear,
    input  logic                      ctl_seq_start,
    input  logic    [      TapsW-1:0] ctl_seq_taps,
    input  logic                      ctl_seq_bank,
    input  logic    [       TscW-1:0] ctl_seq_tsc,
    input  logic    [MidambleLen-1:0] ctl_seq_midamble,
    output logic                      seq_ctl_busy,
    output logic                      seq_ctl_done,
    output logic                      seq_ctl_op_valid,
    output op_tag_t                   seq_ctl_op_tag,
    output logic                      seq_ram_rd_en,
    output logic    [       ObsW-1:0] seq_ram_rd_addr,
    output logic                      est_regs_pinv_rd_en,
    output logic    [  PinvAddrW-1:0] est_regs_pinv_rd_addr
);

  localparam int unsigned NumStreams = 2 * NumAnt;
  localparam logic [RowW-1:0] RowLast = RowW'(NumStreams - 1);
  localparam int unsigned GapW = 4;
  localparam logic [GapW-1:0] GapLast = GapW'(TapGap - 2);
  localparam int unsigned TrainExtW = MidambleLen + MaxTaps - 1;

  typedef enum logic [2:0] {
    PASS_IDLE   = 3'd0,
    PASS_LS     = 3'd1,
    PASS_GAP    = 3'd2,
    PASS_ENERGY = 3'd3,
    PASS_FREQ   = 3'd4,
    PASS_COV    = 3'd5
  } pass_e;

  pass_e             pass_q;
  logic  [TapsW-1:0] tap_q;
  logic  [ ObsW-1:0] obs_q;
  logic  [ RowW-1:0] row_q;
  logic  [ GapW-1:0] gap_q;
  logic              done_q;

  // JOB CONSTANTS
  // N = 27 - L training samples, the first half is n < H = N/2 and the second n >= N - H.
  logic  [TapsW-1:0] taps_last;
  logic  [ ObsW-1:0] obs_last;
  logic  [ ObsW-1:0] half_len;
  logic  [ ObsW-1:0] half_first_last;
  logic  [ ObsW-1:0] second_first;
  logic  [ ObsW-1:0] first_symbol;

  assign taps_last       = ctl_seq_taps - 1'b1;
  assign obs_last        = ObsW'(MidambleLen) - ObsW'(ctl_seq_taps);
  assign half_len        = (obs_last + 1'b1) >> 1;
  assign half_first_last = half_len - 1'b1;
  assign second_first    = obs_last + 1'b1 - half_len;
  assign first_symbol    = ObsW'(taps_last);

  // PASS CONTROL
  logic op_last_obs;
  logic op_last_tap;
  logic op_last_row;

  assign op_last_obs = (obs_q == obs_last);
  assign op_last_tap = (tap_q == taps_last);
  assign op_last_row = (row_q == RowLast);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q <= PASS_IDLE;
      tap_q  <= '0;
      obs_q  <= '0;
      row_q  <= '0;
      gap_q  <= '0;
      done_q <= 1'b0;
    end else if (regs_dp_clear) begin
      pass_q <= PASS_IDLE;
      tap_q  <= '0;
      obs_q  <= '0;
      row_q  <= '0;
      gap_q  <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (pass_q)
        PASS_IDLE: begin
          if (ctl_seq_start) begin
            pass_q <= PASS_LS;
            tap_q  <= '0;
            obs_q  <= '0;
          end
        end
        PASS_LS: begin
          obs_q <= op_last_obs ? '0 : obs_q + 1'b1;
          if (op_last_obs) begin
            tap_q <= tap_q + 1'b1;
            if (op_last_tap) begin
              pass_q <= PASS_GAP;
              tap_q  <= '0;
              gap_q  <= '0;
            end
          end
        end
        PASS_GAP: begin
          gap_q <= gap_q + 1'b1;
          if (gap_q == GapLast) begin
            pass_q <= PASS_ENERGY;
          end
        end
        PASS_ENERGY: begin
          tap_q <= tap_q + 1'b1;
          if (op_last_tap) begin
            pass_q <= PASS_FREQ;
            obs_q  <= '0;
          end
        end
        PASS_FREQ: begin
          obs_q <= op_last_obs ? '0 : obs_q + 1'b1;
          if (op_last_obs) begin
            pass_q <= PASS_COV;
            row_q  <= '0;
          end
        end
        PASS_COV: begin
          obs_q <= op_last_obs ? '0 : obs_q + 1'b1;
          if (op_last_obs) begin
            row_q <= row_q + 1'b1;
            if (op_last_row) begin
              pass_q <= PASS_IDLE;
              done_q <= 1'b1;
            end
          end
        end
        default: begin
          pass_q <= PASS_IDLE;
        end
      endcase
    end
  end

  assign seq_ctl_busy = (pass_q != PASS_IDLE);
  assign seq_ctl_done = done_q;

  // TRAINING WINDOW
  // Bit k of the window is the training bit of symbol m - k, m = L - 1 + n. Symbols before the
  // midamble only meet taps at or above L, which are zero.
  logic [TrainExtW-1:0] train_ext;
  logic [TrainExtW-1:0] train_shifted;
  logic [  MaxTaps-1:0] train_window;
  logic [     ObsW-1:0] symbol;

  assign symbol        = first_symbol + obs_q;
  assign train_ext     = {ctl_seq_midamble, {(MaxTaps - 1) {1'b0}}};
  assign train_shifted = train_ext >> symbol;

  always_comb begin
    for (int unsigned k = 0; k < MaxTaps; k++) begin
      train_window[k] = train_shifted[MaxTaps-1-k];
    end
  end

  // OP ISSUE
  logic    op_valid;
  op_tag_t op_tag;

  always_comb begin
    op_valid     = 1'b0;
    op_tag       = '0;
    op_tag.op    = OP_LS;
    op_tag.tap   = tap_q;
    op_tag.row   = row_q;
    op_tag.train = train_window;
    unique case (pass_q)
      PASS_LS: begin
        op_valid     = 1'b1;
        op_tag.op    = OP_LS;
        op_tag.first = (obs_q == '0);
        op_tag.last  = op_last_obs;
      end
      PASS_ENERGY: begin
        op_valid     = 1'b1;
        op_tag.op    = OP_ENERGY;
        op_tag.first = (tap_q == '0);
        op_tag.last  = op_last_tap;
      end
      // The middle sample of an odd count is summed after the first half has been dumped and
      // is dropped when the second half restarts, so it belongs to neither half.
      PASS_FREQ: begin
        op_valid     = 1'b1;
        op_tag.op    = OP_FREQ;
        op_tag.first = (obs_q == '0) || (obs_q == second_first);
        op_tag.last  = (obs_q == half_first_last) || op_last_obs;
        op_tag.half  = (obs_q >= second_first);
      end
      PASS_COV: begin
        op_valid     = 1'b1;
        op_tag.op    = OP_COV;
        op_tag.first = (obs_q == '0);
        op_tag.last  = op_last_obs;
      end
      default: begin
        op_valid = 1'b0;
      end
    endcase
  end

  assign seq_ctl_op_valid      = op_valid;
  assign seq_ctl_op_tag        = op_tag;

  // READ PORTS
  assign seq_ram_rd_en         = op_valid && (pass_q != PASS_ENERGY);
  assign seq_ram_rd_addr       = obs_q;
  assign est_regs_pinv_rd_en   = (pass_q == PASS_LS);
  assign est_regs_pinv_rd_addr = {ctl_seq_bank, ctl_seq_tsc, tap_q, obs_q};

endmodule
