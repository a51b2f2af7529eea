// Drains the input FIFO into the history and runs the filter once per frame and antenna.
module pyr_chan_seq
  import pyr_pkg::*;
  import pyr_chan_pkg::*;
#(
    parameter int unsigned NumAnt = 4,
    localparam int unsigned AntW = (NumAnt > 1) ? $clog2(NumAnt) : 1,
    localparam int unsigned HistAddrW = (NumAnt > 1) ? AntW + OffsetW : OffsetW
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   regs_dp_clear,
    // input FIFO head
    input  logic                   fifo_seq_valid,
    input  in_iq_t [   NumAnt-1:0] fifo_seq_data,
    output logic                   seq_fifo_pop,
    // history write
    output logic                   seq_hist_wr_en,
    output logic   [    BankW-1:0] seq_hist_wr_bank,
    output logic   [HistAddrW-1:0] seq_hist_wr_addr,
    output in_iq_t                 seq_hist_wr_data,
    // history read, stage 0
    output logic                   seq_hist_rd_en,
    output logic   [HistAddrW-1:0] seq_hist_rd_addr,
    output logic   [    BankW-1:0] seq_hist_rd_base,
    // filter beat, stage 0
    output logic                   seq_mac_beat_s0,
    output logic                   seq_mac_valid_s0,
    output logic   [     PosW-1:0] seq_mac_pos_s0,
    output logic   [  OffsetW-1:0] seq_proto_branch_s0
);

  localparam logic [AntW-1:0] AntLast = AntW'(NumAnt - 1);
  localparam logic [BankW-1:0] BankLast = BankW'(NumBanks - 1);
  localparam logic [OffsetW-1:0] NewestEven = OffsetW'(FrameAdvance - 1);

  logic                     drain_fire;
  logic                     drain_last_ant;
  logic                     drain_frame_end;
  logic       [   AntW-1:0] drain_ant_q;
  logic       [OffsetW-1:0] wr_offset_q;
  logic       [  BankW-1:0] wr_bank_q;

  logic                     frame_pending_q;
  logic                     frame_parity_q;
  logic       [  BankW-1:0] frame_bank_q;

  seq_state_e               state_q;
  logic                     run_start;
  logic       [   AntW-1:0] run_ant_q;
  logic       [   PosW-1:0] run_index_q;
  logic                     run_parity_q;
  logic       [  BankW-1:0] run_bank_q;
  logic       [  BankW-1:0] run_bank_prev_q;
  logic                     run_index_last;
  logic       [OffsetW-1:0] rd_offset;

  // DRAIN
  // The FIFO is drained one antenna per cycle, only in cycles in which the filter does not
  // read the history, and not while a finished frame waits for the filter.
  assign drain_fire       = fifo_seq_valid && (state_q != SEQ_RUN) && !frame_pending_q;
  assign drain_last_ant   = (drain_ant_q == AntLast);
  assign drain_frame_end  = drain_fire && drain_last_ant && (wr_offset_q[4:0] == NewestEven[4:0]);
  assign seq_fifo_pop     = drain_fire && drain_last_ant;

  assign seq_hist_wr_en   = drain_fire;
  assign seq_hist_wr_bank = wr_bank_q;
  // The antenna is decoded over NumAnt, so the read is defined in MON1 as well.
  always_comb begin
    seq_hist_wr_data = '0;
    for (int unsigned a = 0; a < NumAnt; a++) begin
      if (drain_ant_q == AntW'(a)) begin
        seq_hist_wr_data = fifo_seq_data[a];
      end
    end
  end

  if (NumAnt > 1) begin : g_wr_addr_ant
    assign seq_hist_wr_addr = {drain_ant_q, wr_offset_q};
  end else begin : g_wr_addr_one
    assign seq_hist_wr_addr = wr_offset_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_ant_q <= '0;
    end else if (regs_dp_clear) begin
      drain_ant_q <= '0;
    end else if (drain_fire) begin
      drain_ant_q <= drain_last_ant ? '0 : drain_ant_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_offset_q <= '0;
      wr_bank_q   <= '0;
    end else if (regs_dp_clear) begin
      wr_offset_q <= '0;
      wr_bank_q   <= '0;
    end else if (drain_fire && drain_last_ant) begin
      wr_offset_q <= wr_offset_q + 1'b1;
      if (wr_offset_q == '1) begin
        wr_bank_q <= (wr_bank_q == BankLast) ? '0 : wr_bank_q + 1'b1;
      end
    end
  end

  // FRAME READY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_pending_q <= 1'b0;
    end else if (regs_dp_clear) begin
      frame_pending_q <= 1'b0;
    end else if (drain_frame_end) begin
      frame_pending_q <= 1'b1;
    end else if (run_start) begin
      frame_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_parity_q <= 1'b0;
      frame_bank_q   <= '0;
    end else if (regs_dp_clear) begin
      frame_parity_q <= 1'b0;
      frame_bank_q   <= '0;
    end else if (drain_frame_end) begin
      frame_parity_q <= wr_offset_q[OffsetW-1];
      frame_bank_q   <= wr_bank_q;
    end
  end

  // FILTER RUN
  // A run is NumAnt frames of 64 beats that read the history, then 64 flush beats that
  // push the last antenna through the FFT delay lines.
  assign run_start      = (state_q == SEQ_IDLE) && frame_pending_q;
  assign run_index_last = (run_index_q == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
    end else if (regs_dp_clear) begin
      state_q <= SEQ_IDLE;
    end else begin
      unique case (state_q)
        SEQ_IDLE: begin
          if (frame_pending_q) begin
            state_q <= SEQ_RUN;
          end
        end
        SEQ_RUN: begin
          if (run_index_last && (run_ant_q == AntLast)) begin
            state_q <= SEQ_FLUSH;
          end
        end
        SEQ_FLUSH: begin
          if (run_index_last) begin
            state_q <= SEQ_IDLE;
          end
        end
        default: state_q <= SEQ_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_index_q <= '0;
      run_ant_q   <= '0;
    end else if (regs_dp_clear || run_start) begin
      run_index_q <= '0;
      run_ant_q   <= '0;
    end else if (state_q != SEQ_IDLE) begin
      run_index_q <= run_index_q + 1'b1;
      if (run_index_last) begin
        run_ant_q <= (run_ant_q == AntLast) ? '0 : run_ant_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_parity_q    <= 1'b0;
      run_bank_q      <= '0;
      run_bank_prev_q <= '0;
    end else if (regs_dp_clear) begin
      run_parity_q    <= 1'b0;
      run_bank_q      <= '0;
      run_bank_prev_q <= '0;
    end else if (run_start) begin
      run_parity_q    <= frame_parity_q;
      run_bank_q      <= frame_bank_q;
      run_bank_prev_q <= (frame_bank_q == '0) ? BankLast : frame_bank_q - 1'b1;
    end
  end

  // HISTORY READ
  // FFT input j reads offset j + 31 of the newest block or, in an even frame, of the block
  // before it for offsets past the newest sample. The branch is 32 * parity - j, which puts
  // the circular shift of odd frames into the branch order.
  assign rd_offset    = run_index_q + OffsetW'(FrameAdvance - 1);
  assign seq_hist_rd_en   = (state_q == SEQ_RUN);
  assign seq_hist_rd_base = (!run_parity_q && rd_offset[OffsetW-1]) ? run_bank_prev_q : run_bank_q;

  if (NumAnt > 1) begin : g_rd_addr_ant
    assign seq_hist_rd_addr = {run_ant_q, rd_offset};
  end else begin : g_rd_addr_one
    assign seq_hist_rd_addr = rd_offset;
  end

  // BEAT
  assign seq_mac_beat_s0   = (state_q != SEQ_IDLE);
  assign seq_mac_valid_s0  = (state_q == SEQ_RUN);
  assign seq_mac_pos_s0    = run_index_q;
  assign seq_proto_branch_s0 = {run_parity_q, {(OffsetW - 1) {1'b0}}} - run_index_q;

endmodule
