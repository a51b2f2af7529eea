// Formal harness for the antenna join: every joined sample holds the same index on each antenna.
module pyr_chan_join_formal
  import pyr_pkg::*;
#(
    localparam int unsigned NumAnt = 2,
    localparam int unsigned Depth  = 3,
    localparam int unsigned IndexW = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                regs_dp_drain,
    input logic   [NumAnt-1:0] in_valid,
    input in_iq_t [NumAnt-1:0] in_data,
    input logic                out_pop,
    input logic   [IndexW-1:0] watch
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned PtrW = $clog2(Depth);

  // DESIGN UNDER PROOF
  logic   [NumAnt-1:0] in_ready;
  logic   [NumAnt-1:0] in_full;
  logic                out_valid;
  in_iq_t [NumAnt-1:0] out_data;

  pyr_chan_in_fifo #(
      .NumAnt(NumAnt),
      .Depth (Depth)
  ) u_join (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_dp_drain(regs_dp_drain),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_data      (in_data),
      .in_full      (in_full),
      .out_valid    (out_valid),
      .out_pop      (out_pop),
      .out_data     (out_data)
  );

  // RESET AT THE START
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  a_start_in_reset :
  assume property (@(posedge clk) started_q || !rst_n);

  // WATCHED INDEX
  // The solver picks one sample index, the same on every antenna, and keeps it. Indices wrap
  // at 16, far more than an antenna can lead the join by.
  logic [IndexW-1:0] watch_q;

  always_ff @(posedge clk) begin
    watch_q <= watch;
  end

  a_watch_fixed :
  assume property (@(posedge clk) !started_q || (watch == watch_q));

  // REFERENCE COUNTS
  // Only rst_n clears them, because the FIFOs keep their samples through the soft reset.
  logic   [NumAnt-1:0]             in_fire;
  logic                            join_fire;
  logic   [NumAnt-1:0][IndexW-1:0] accepted_q;
  logic   [IndexW-1:0]             joined_q;
  in_iq_t [NumAnt-1:0]             tag_q;

  assign in_fire   = in_valid & in_ready;
  assign join_fire = out_valid && out_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= '0;
      joined_q   <= '0;
    end else begin
      for (int a = 0; a < int'(NumAnt); a++) begin
        if (in_fire[a]) begin
          accepted_q[a] <= accepted_q[a] + 1'b1;
        end
      end
      if (join_fire) begin
        joined_q <= joined_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < int'(NumAnt); a++) begin
      if (in_fire[a] && (accepted_q[a] == watch)) begin
        tag_q[a] <= in_data[a];
      end
    end
  end

  // FIFO STATE
  logic   [NumAnt-1:0][CountW-1:0] fill;
  logic   [NumAnt-1:0][  PtrW-1:0] rd_ptr;
  logic   [NumAnt-1:0][  PtrW-1:0] wr_ptr;
  logic   [NumAnt-1:0]             space;
  logic   [NumAnt-1:0]             filled;
  in_iq_t [NumAnt-1:0][ Depth-1:0] mem;

  assign fill[0]   = u_join.g_ant[0].u_fifo.count_q;
  assign fill[1]   = u_join.g_ant[1].u_fifo.count_q;
  assign rd_ptr[0] = u_join.g_ant[0].u_fifo.g_flops.rd_ptr_q;
  assign rd_ptr[1] = u_join.g_ant[1].u_fifo.g_flops.rd_ptr_q;
  assign wr_ptr[0] = u_join.g_ant[0].u_fifo.g_flops.wr_ptr_q;
  assign wr_ptr[1] = u_join.g_ant[1].u_fifo.g_flops.wr_ptr_q;
  assign space[0]  = u_join.g_ant[0].u_fifo.space_q;
  assign space[1]  = u_join.g_ant[1].u_fifo.space_q;
  assign filled[0] = u_join.g_ant[0].u_fifo.g_flops.filled_q;
  assign filled[1] = u_join.g_ant[1].u_fifo.g_flops.filled_q;

  for (genvar e = 0; e < Depth; e++) begin : g_mem
    assign mem[0][e] = u_join.g_ant[0].u_fifo.g_flops.mem[e];
    assign mem[1][e] = u_join.g_ant[1].u_fifo.g_flops.mem[e];
  end

  // PROPERTIES
  logic [NumAnt-1:0] room;
  logic [IndexW-1:0] lead;  // accepted on antenna 0 less accepted on antenna 1
  logic [IndexW-1:0] skew;

  assign room[0] = (fill[0] != CountW'(Depth));
  assign room[1] = (fill[1] != CountW'(Depth));
  assign lead    = accepted_q[0] - accepted_q[1];
  assign skew    = lead[IndexW-1] ? -lead : lead;

  p_ready_low_in_reset :
  assert property (@(posedge clk) rst_n || (in_ready == '0));

  p_ready_is_room :
  assert property (@(posedge clk) !rst_n || (in_ready == (room & {NumAnt{!regs_dp_drain}})));

  p_full_flag :
  assert property (@(posedge clk) !rst_n || (in_full == ~room));

  p_join_held_in_drain :
  assert property (@(posedge clk) !rst_n || !regs_dp_drain || !out_valid);

  p_join_needs_all :
  assert property (@(posedge clk) !rst_n || !out_valid || ((fill[0] != '0) && (fill[1] != '0)));

  p_fill_balance_0 :
  assert property (@(posedge clk) !rst_n || (accepted_q[0] - joined_q == IndexW'(fill[0])));

  p_fill_balance_1 :
  assert property (@(posedge clk) !rst_n || (accepted_q[1] - joined_q == IndexW'(fill[1])));

  p_skew_bound :
  assert property (@(posedge clk) !rst_n || (skew <= IndexW'(Depth)));

  p_joined_by_index_0 :
  assert property (@(posedge clk) !rst_n || !join_fire || (joined_q != watch)
                   || (out_data[0] == tag_q[0]));

  p_joined_by_index_1 :
  assert property (@(posedge clk) !rst_n || !join_fire || (joined_q != watch)
                   || (out_data[1] == tag_q[1]));

  // INDUCTIVE STRENGTHENING
  // The FIFO's count, flags and pointers agree, and a watched sample that has been accepted
  // and not joined sits at its place behind the read pointer.
  logic [NumAnt-1:0][IndexW-1:0] offset;  // watched index less the joined count
  logic [NumAnt-1:0][    PtrW:0] slot_sum;
  logic [NumAnt-1:0][  PtrW-1:0] slot;
  logic [NumAnt-1:0][    PtrW:0] wr_sum;
  logic [NumAnt-1:0][  PtrW-1:0] wr_expected;

  for (genvar a = 0; a < NumAnt; a++) begin : g_place
    assign offset[a] = watch - joined_q;
    assign slot_sum[a] = (PtrW + 1)'(rd_ptr[a]) + (PtrW + 1)'(offset[a]);
    assign slot[a]        = (slot_sum[a] >= (PtrW + 1)'(Depth)) ? PtrW'(slot_sum[a] - Depth)
                                                                : PtrW'(slot_sum[a]);
    assign wr_sum[a] = (PtrW + 1)'(rd_ptr[a]) + (PtrW + 1)'(fill[a]);
    assign wr_expected[a] = (wr_sum[a] >= (PtrW + 1)'(Depth)) ? PtrW'(wr_sum[a] - Depth)
                                                              : PtrW'(wr_sum[a]);
  end

  h_fifo_0 :
  assert property (@(posedge clk) !rst_n || ((fill[0] <= CountW'(Depth)) && (space[0] == room[0])
                   && (filled[0] == (fill[0] != '0)) && (rd_ptr[0] < PtrW'(Depth))
                   && (wr_ptr[0] == wr_expected[0])));

  h_fifo_1 :
  assert property (@(posedge clk) !rst_n || ((fill[1] <= CountW'(Depth)) && (space[1] == room[1])
                   && (filled[1] == (fill[1] != '0)) && (rd_ptr[1] < PtrW'(Depth))
                   && (wr_ptr[1] == wr_expected[1])));

  h_watched_in_fifo_0 :
  assert property (@(posedge clk) !rst_n || (offset[0] >= IndexW'(fill[0]))
                   || (mem[0][slot[0]] == tag_q[0]));

  h_watched_in_fifo_1 :
  assert property (@(posedge clk) !rst_n || (offset[1] >= IndexW'(fill[1]))
                   || (mem[1][slot[1]] == tag_q[1]));

  // REACHABILITY
  logic drained_q;  // a soft reset has passed with samples held
  logic wrapped_q;  // the joined count has wrapped

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_q <= 1'b0;
      wrapped_q <= 1'b0;
    end else begin
      if (regs_dp_drain && (fill[0] != '0) && (fill[1] != '0)) begin
        drained_q <= 1'b1;
      end
      if (join_fire && (joined_q == '1)) begin
        wrapped_q <= 1'b1;
      end
    end
  end

  c_lead_full :
  cover property (@(posedge clk) rst_n && in_full[0] && (fill[1] == '0) && in_valid[0]);

  // At a join the lagging FIFO still holds the joined sample, so the lead is below the depth.
  c_watched_joined_late :
  cover property (@(posedge clk) rst_n && join_fire && (joined_q == watch) && (skew == IndexW'(Depth - 1)));

  c_joined_after_drain :
  cover property (@(posedge clk) rst_n && drained_q && !regs_dp_drain && join_fire && (joined_q == watch));

  c_wrapped :
  cover property (@(posedge clk) rst_n && wrapped_q && join_fire && (joined_q == watch));

endmodule
