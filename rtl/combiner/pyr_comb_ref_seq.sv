// Op sequencer of the reference channel: steps through a fixed program and issues lane terms.
module pyr_comb_ref_seq
  import pyr_pkg::*;
  import pyr_comb_ref_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                clear,
    input  logic                                start,
    input  logic        [        3:0]           num_taps,            // 1 to 7
    input  logic        [        2:0]           wstream,
    input  logic        [        2:0]           kmax,
    input  logic                                pivot_valid,
    input  logic        [RsqExpW-1:0]           pivot_exp,
    input  logic                                final_ready,
    input  logic signed [ ShiftW-1:0]           copy_shift,
    input  logic signed [ ShiftW-1:0]           final_shift,
    input  logic                                lanes_busy,
    input  logic                                step_done,
    output lane_ctl_t   [  Lanes-1:0]           issue_ctl,
    output bcast_t                              issue_bcast,
    output logic        [  Lanes-1:0][NumX-1:0] issue_a_select,
    output logic        [   NumX-1:0]           issue_bcast_select,
    output logic                                step_start,
    output op_e                                 step_op,
    output logic                                pivot_used,
    output logic                                run_done,
    output logic                                running
);

  localparam int unsigned PcW = 6;

  typedef struct packed {
    op_e        op;
    logic [2:0] par;
    wait_e      wait_on;
  } prog_t;

  // PROGRAM
  function automatic prog_t program_entry(input logic [PcW-1:0] pc);
    prog_t item;
    item = '{op: OP_DONE, par: 3'd0, wait_on: WAIT_DRAIN};
    // Raw energies go first because the first column overwrites the raw taps of stream 0.
    if (pc == 0) begin
      item = '{op: OP_RAWE, par: 3'd0, wait_on: WAIT_NONE};
    end else if (pc == 1) begin
      item = '{op: OP_CHOL, par: 3'd0, wait_on: WAIT_NONE};
    end else if (pc == 2) begin
      item = '{op: OP_SELRAW, par: 3'd0, wait_on: WAIT_DRAIN};
    end else if (pc <= 17) begin
      if (pc[0]) begin
        item = '{op: OP_SCALE, par: 3'((pc - 6'd3) >> 1), wait_on: WAIT_PIVOT};
      end else begin
        item = '{op: OP_CHOL, par: 3'((pc - 6'd2) >> 1), wait_on: WAIT_CHAIN};
      end
    end else begin
      case (pc)
        6'd18:   item = '{op: OP_WE, par: 3'd0, wait_on: WAIT_CHAIN};
        6'd19:   item = '{op: OP_EQ, par: 3'd0, wait_on: WAIT_NONE};
        6'd20:   item = '{op: OP_SELW, par: 3'd0, wait_on: WAIT_DRAIN};
        6'd21:   item = '{op: OP_P1, par: 3'd0, wait_on: WAIT_NONE};
        6'd22:   item = '{op: OP_VNW, par: 3'd0, wait_on: WAIT_DRAIN};
        6'd23:   item = '{op: OP_P2, par: 3'd0, wait_on: WAIT_NONE};
        6'd24:   item = '{op: OP_VNY, par: 3'd0, wait_on: WAIT_DRAIN};
        6'd25:   item = '{op: OP_P1, par: 3'd1, wait_on: WAIT_NONE};
        6'd26:   item = '{op: OP_VNW, par: 3'd0, wait_on: WAIT_DRAIN};
        6'd27:   item = '{op: OP_P2, par: 3'd0, wait_on: WAIT_NONE};
        6'd28:   item = '{op: OP_VNY, par: 3'd0, wait_on: WAIT_DRAIN};
        6'd29:   item = '{op: OP_COPY, par: 3'd0, wait_on: WAIT_NONE};
        6'd30:   item = '{op: OP_NORM, par: 3'd0, wait_on: WAIT_DRAIN};
        6'd31:   item = '{op: OP_SELY, par: 3'd0, wait_on: WAIT_DRAIN};
        6'd32:   item = '{op: OP_YQ, par: 3'd0, wait_on: WAIT_NONE};
        6'd33:   item = '{op: OP_OUT1, par: 3'd0, wait_on: WAIT_DRAIN};
        6'd34:   item = '{op: OP_MULN, par: 3'd0, wait_on: WAIT_FINAL};
        6'd35:   item = '{op: OP_MULP, par: 3'd0, wait_on: WAIT_DRAIN};
        default: item = '{op: OP_DONE, par: 3'd0, wait_on: WAIT_DRAIN};
      endcase
    end
    return item;
  endfunction

  function automatic logic is_lane_op(input op_e op);
    case (op)
      OP_SELRAW, OP_SELW, OP_VNW, OP_VNY, OP_SELY, OP_DONE: return 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  // Rows and terms of a lane op
  function automatic logic [3:0] op_rows(input op_e op, input logic [2:0] par,
                                         input logic [3:0] taps);
    case (op)
      OP_CHOL:               return 4'(8 - int'(par) + int'(taps));
      OP_SCALE:              return 4'(7 - int'(par) + int'(taps));
      OP_RAWE, OP_WE, OP_P1: return 4'd8;
      OP_EQ, OP_YQ:          return 4'd1;
      default:               return taps;
    endcase
  endfunction

  function automatic logic [3:0] op_terms(input op_e op, input logic [2:0] par,
                                          input logic [3:0] taps);
    case (op)
      OP_CHOL:               return 4'(int'(par) + 1);
      OP_RAWE, OP_WE, OP_P1: return taps;
      OP_P2:                 return 4'd8;
      default:               return 4'd1;
    endcase
  endfunction

  // LANE TERM
  function automatic lane_ctl_t make_ctl(
      input op_e op, input logic [2:0] par, input int unsigned row, input int unsigned term,
      input int unsigned taps, input logic [2:0] top_tap,
      input logic signed [ShiftW-1:0] pivot_shift, input logic signed [ShiftW-1:0] copy_sh,
      input logic signed [ShiftW-1:0] out_sh);
    lane_ctl_t   ctl;
    int unsigned col;
    int unsigned cov_rows;
    col = int'(par);
    ctl = '0;
    ctl.valid = 1'b1;
    ctl.first = (term == 0);
    ctl.last = 1'b1;
    ctl.amode = A_X;
    ctl.init = I_ZERO;
    ctl.dst = D_X;
    ctl.shift = 7'sd14;
    case (op)
      OP_CHOL: begin
        cov_rows = MaxStreams - col;
        if (row < cov_rows) begin
          ctl.dst_addr = cov_addr(col + row, col);
          ctl.a_addr   = (term == 0) ? ctl.dst_addr : cov_addr(col + row, term - 1);
        end else begin
          ctl.dst_addr = tap_addr(row - cov_rows, col);
          ctl.a_addr   = (term == 0) ? ctl.dst_addr : tap_addr(row - cov_rows, term - 1);
        end
        ctl.amode = (term == 0) ? A_INIT : A_X;
        ctl.last  = (term == col);
        ctl.neg   = (term != 0);
        ctl.init  = (row == 0) ? I_LOAD : I_ZERO;
        ctl.dst   = (row == 0) ? D_PIVOT : D_X;
      end
      OP_SCALE: begin
        cov_rows = MaxStreams - 1 - col;
        if (row < cov_rows) begin
          ctl.a_addr = cov_addr(col + 1 + row, col);
        end else begin
          ctl.a_addr = tap_addr(row - cov_rows, col);
        end
        ctl.dst_addr = ctl.a_addr;
        ctl.shift    = pivot_shift;
      end
      OP_RAWE, OP_WE: begin
        ctl.a_addr   = tap_addr(term, row);
        ctl.amode    = (op == OP_RAWE) ? A_RAW4 : A_X;
        ctl.self_b   = 1'b1;
        ctl.last     = (term == taps - 1);
        ctl.dst      = D_E;
        ctl.dst_addr = xaddr_t'(row);
        ctl.shift    = '0;
      end
      OP_P1: begin
        ctl.a_addr   = tap_addr(term, row);
        ctl.last     = (term == taps - 1);
        ctl.dst      = D_VW;
        ctl.dst_addr = xaddr_t'(row);
        ctl.shift    = '0;
      end
      OP_P2: begin
        ctl.a_addr   = tap_addr(row, term);
        ctl.last     = (term == MaxStreams - 1);
        ctl.dst      = D_VY;
        ctl.dst_addr = xaddr_t'(row);
        ctl.shift    = '0;
      end
      OP_COPY: begin
        ctl.amode    = A_ZERO;
        ctl.init     = I_VY;
        ctl.dst_addr = xaddr_t'(YBase + row);
        ctl.shift    = copy_sh;
      end
      OP_NORM: begin
        ctl.a_addr   = xaddr_t'(YBase + row);
        ctl.self_b   = 1'b1;
        ctl.dst      = D_E;
        ctl.dst_addr = xaddr_t'(row);
        ctl.shift    = '0;
      end
      OP_EQ: begin
        ctl.amode    = A_EM;
        ctl.dst_addr = xaddr_t'(YBase + MaxTaps);
        ctl.shift    = 7'sd13;
      end
      OP_YQ: begin
        ctl.a_addr   = xaddr_t'(YBase + int'(top_tap));
        ctl.dst_addr = xaddr_t'(TBase + MaxTaps);
        ctl.shift    = 7'sd15;
      end
      OP_OUT1: begin
        ctl.a_addr   = xaddr_t'(YBase + row);
        ctl.dst_addr = xaddr_t'(TBase + row);
        ctl.shift    = 7'sd15;
      end
      OP_MULP: begin
        ctl.a_addr   = xaddr_t'(TBase + row);
        ctl.dst      = D_OUT;
        ctl.dst_addr = xaddr_t'(row);
        ctl.shift    = out_sh;
      end
      default: begin
        ctl.a_addr   = xaddr_t'(TBase + row);
        ctl.dst_addr = xaddr_t'(TBase + row);
        ctl.shift    = 7'sd15;
      end
    endcase
    return ctl;
  endfunction

  function automatic bcast_t make_bcast(input op_e op, input logic [2:0] par,
                                        input int unsigned term, input logic [2:0] ws);
    bcast_t bc;
    bc = '{mode: B_ONE, addr: '0};
    case (op)
      OP_CHOL: begin
        if (term != 0) begin
          bc = '{mode: B_X, addr: cov_addr(int'(par), term - 1)};
        end
      end
      OP_SCALE: bc.mode = B_PIVOT;
      OP_P1: begin
        if (par == 0) begin
          bc = '{mode: B_X, addr: tap_addr(term, int'(ws))};
        end else begin
          bc = '{mode: B_VY, addr: xaddr_t'(term)};
        end
      end
      OP_P2:    bc = '{mode: B_VW, addr: xaddr_t'(term)};
      OP_EQ:    bc.mode = B_ME;
      OP_YQ:    bc = '{mode: B_X, addr: xaddr_t'(YBase + MaxTaps)};
      OP_OUT1:  bc = '{mode: B_X, addr: xaddr_t'(TBase + MaxTaps)};
      OP_MULN:  bc.mode = B_MN;
      OP_MULP:  bc.mode = B_MP;
      default:  bc.mode = B_ONE;
    endcase
    return bc;
  endfunction

  // STATE
  typedef enum logic [1:0] {
    S_IDLE,
    S_WAIT,
    S_ISSUE,
    S_STEP
  } state_e;

  state_e           state_q;
  logic   [PcW-1:0] pc_q;
  logic   [    1:0] batch_q;
  logic   [    3:0] term_q;
  prog_t            entry;
  logic   [    3:0] rows;
  logic   [    3:0] terms;
  logic             cond;
  logic             go;
  logic             issue;
  logic             last_term;
  logic             last_batch;

  assign entry = program_entry(pc_q);
  assign rows  = op_rows(entry.op, entry.par, num_taps);
  assign terms = op_terms(entry.op, entry.par, num_taps);

  // A chained op starts without a drain when its first read of the previous op's
  // results comes at least WriteLatency cycles after that op began.
  logic [3:0] op_age_q;
  logic [3:0] chain_lead;

  assign chain_lead = (entry.op == OP_CHOL) ? {1'b0, entry.par} : num_taps;

  always_comb begin
    case (entry.wait_on)
      WAIT_NONE:  cond = 1'b1;
      WAIT_DRAIN: cond = !lanes_busy;
      WAIT_CHAIN: cond = ({1'b0, op_age_q} + {1'b0, chain_lead}) >= 5'(WriteLatency);
      WAIT_PIVOT: cond = !lanes_busy && pivot_valid;
      default:    cond = !lanes_busy && final_ready;
    endcase
  end

  assign go         = (state_q == S_WAIT) && cond;
  assign issue      = is_lane_op(entry.op) && (go || (state_q == S_ISSUE));
  assign last_term  = (term_q == terms - 1);
  assign last_batch = ({1'b0, batch_q, 2'b00} + 5'(Lanes)) >= {1'b0, rows};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      pc_q    <= '0;
      batch_q <= '0;
      term_q  <= '0;
    end else if (clear) begin
      state_q <= S_IDLE;
      pc_q    <= '0;
      batch_q <= '0;
      term_q  <= '0;
    end else begin
      case (state_q)
        S_IDLE: begin
          if (start) begin
            state_q <= S_WAIT;
            pc_q    <= '0;
            batch_q <= '0;
            term_q  <= '0;
          end
        end
        S_WAIT, S_ISSUE: begin
          if (issue) begin
            if (last_term && last_batch) begin
              state_q <= S_WAIT;
              pc_q    <= pc_q + 1'b1;
              batch_q <= '0;
              term_q  <= '0;
            end else begin
              state_q <= S_ISSUE;
              if (last_term) begin
                batch_q <= batch_q + 1'b1;
                term_q  <= '0;
              end else begin
                term_q <= term_q + 1'b1;
              end
            end
          end else if (go) begin
            state_q <= (entry.op == OP_DONE) ? S_IDLE : S_STEP;
          end
        end
        S_STEP: begin
          if (step_done) begin
            state_q <= S_WAIT;
            pc_q    <= pc_q + 1'b1;
          end
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_age_q <= '1;
    end else if (clear) begin
      op_age_q <= '1;
    end else if (issue && (batch_q == '0) && (term_q == '0)) begin
      op_age_q <= 4'd1;
    end else if (op_age_q != '1) begin
      op_age_q <= op_age_q + 1'b1;
    end
  end

  // ISSUE REGISTERS
  logic signed [ShiftW-1:0] scale_shift;

  assign scale_shift = ShiftW'(7 + int'(pivot_exp));

  // The work store addresses are decoded here, a cycle ahead of the read, because the
  // decode in front of the 108-to-1 read and the normalizing shift did not fit one cycle.
  lane_ctl_t [Lanes-1:0] next_ctl;
  bcast_t                next_bcast;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (issue && (int'(batch_q) * Lanes + lane < int'(rows))) begin
        next_ctl[lane] = make_ctl(
          entry.op,
          entry.par,
          int'(batch_q) * Lanes + lane,
          int'(term_q),
          int'(num_taps),
          kmax,
          scale_shift,
          copy_shift,
          final_shift
        );
      end else begin
        next_ctl[lane] = '0;
      end
    end
    next_bcast = make_bcast(entry.op, entry.par, int'(term_q), wstream);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_ctl      <= '0;
      issue_a_select <= '0;
    end else if (clear) begin
      issue_ctl      <= '0;
      issue_a_select <= '0;
    end else begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        issue_ctl[lane] <= next_ctl[lane];
        if (next_ctl[lane].valid) begin
          issue_a_select[lane] <= NumX'(1) << next_ctl[lane].a_addr;
        end else begin
          issue_a_select[lane] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      issue_bcast        <= next_bcast;
      issue_bcast_select <= NumX'(1) << next_bcast.addr;
    end
  end

  // STEPS
  assign step_start = go && !is_lane_op(entry.op) && (entry.op != OP_DONE);
  assign step_op    = entry.op;
  assign pivot_used = issue && (entry.op == OP_SCALE) && last_term && last_batch;
  assign run_done   = go && (entry.op == OP_DONE);
  assign running    = (state_q != S_IDLE);

endmodule
