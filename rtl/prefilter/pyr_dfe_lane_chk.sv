// Checker for pyr_dfe_lane: issue hazards, write-back alignment, number ranges and the pivot rule.
module pyr_dfe_lane_chk
  import pyr_pre_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 clear,
    input logic                 start,
    input logic                 seq_idle,
    input logic                 issue,
    input logic                 stall,
    input logic                 op_valid_q,
    input op_t                  op_q,
    input logic                 result_valid,
    input acc_cplx_t            result,
    input logic                 wb_fire,
    input wb_t                  wb_out,
    input logic                 rsqrt_req_valid,
    input logic                 rsqrt_resp_valid,
    input logic                 pivot_pending_q,
    input logic      [FfIdxW:0] inv_count_q,
    input logic                 norm_ready_q,
    input logic      [ExpW-1:0] e_q,
    input logic                 finish,
    input logic                 done
);

  localparam int unsigned StallMax = 40;
  localparam int unsigned Pivots = FfTaps;

  // Own record of the writes in flight, from the issued operations.
  logic [ResultAge-1:1]               shadow_valid_q;
  logic [ResultAge-1:1]               shadow_ram_q;
  logic [ResultAge-1:1][RamAddrW-1:0] shadow_addr_q;
  logic [ResultAge-1:1][  RegIdW-1:0] shadow_reg_q;
  logic [ResultAge-1:1]               shadow_reg_valid_q;
  logic                               ram_conflict;
  logic                               reg_conflict;
  logic [          7:0]               stall_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= '0;
      stall_run_q    <= '0;
    end else if (clear) begin
      shadow_valid_q <= '0;
      stall_run_q    <= '0;
    end else begin
      shadow_valid_q <= {shadow_valid_q[ResultAge-2:1], issue};
      stall_run_q    <= (op_valid_q && stall && (stall_run_q != '1)) ? stall_run_q + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    shadow_ram_q[1]       <= op_q.ram_wr;
    shadow_addr_q[1]      <= op_q.ram_waddr;
    shadow_reg_q[1]       <= dest_reg_id(op_q.dest, op_q.dest_idx);
    shadow_reg_valid_q[1] <= (op_q.dest != DEST_NONE) && (op_q.dest != DEST_NORM);
    for (int unsigned age = 2; age < ResultAge; age++) begin
      shadow_ram_q[age]       <= shadow_ram_q[age-1];
      shadow_addr_q[age]      <= shadow_addr_q[age-1];
      shadow_reg_q[age]       <= shadow_reg_q[age-1];
      shadow_reg_valid_q[age] <= shadow_reg_valid_q[age-1];
    end
  end

  always_comb begin
    ram_conflict = 1'b0;
    reg_conflict = 1'b0;
    for (int unsigned age = 1; age < ResultAge; age++) begin
      if (shadow_valid_q[age] && shadow_ram_q[age] && op_q.ram_rd && (shadow_addr_q[age] == op_q.ram_raddr)) begin
        ram_conflict = 1'b1;
      end
      if (shadow_valid_q[age] && shadow_reg_valid_q[age] && ((src_is_reg(
              op_q.a_src
          ) && (src_reg_id(
              op_q.a_src, op_q.a_idx
          ) == shadow_reg_q[age])) || (src_is_reg(
              op_q.b_src
          ) && (src_reg_id(
              op_q.b_src, op_q.b_idx
          ) == shadow_reg_q[age])) ||
              (((op_q.init_src == INIT_FRESH) || (op_q.init_src == INIT_GREG)) && (init_reg_id(
              op_q.init_src, op_q.init_idx
          ) == shadow_reg_q[age])))) begin
        reg_conflict = 1'b1;
      end
    end
  end

  // Operation fields that only steer the arithmetic.
  logic unused_fields;

  assign unused_fields = ^{op_q, wb_out};

  // ISSUE
  a_no_ram_hazard :
  assert property (@(posedge clk) disable iff (!rst_n || clear) issue |-> !ram_conflict)
  else $error("pyr_dfe_lane: RAM word read while its write is in flight");

  a_no_reg_hazard :
  assert property (@(posedge clk) disable iff (!rst_n || clear) issue |-> !reg_conflict)
  else $error("pyr_dfe_lane: register read while its write is in flight");

  a_norm_before_use :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   issue && ((op_q.a_fmt == FMT_CN) || (op_q.b_fmt == FMT_CN) || (op_q.init_src == INIT_S2N))
                   |-> norm_ready_q)
  else $error("pyr_dfe_lane: normalized tap used before the normalization");

  a_inv_before_use :
  assert property (@(posedge clk) disable iff (!rst_n || clear) issue && (op_q.b_src == SRC_INV) |-> !pivot_pending_q)
  else $error("pyr_dfe_lane: square root used before it returned");

  a_stall_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || clear) 32'(stall_run_q) < StallMax)
  else $error("pyr_dfe_lane: issue stalled for %0d cycles", stall_run_q);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || clear) start |-> seq_idle)
  else $error("pyr_dfe_lane: start while busy");

  // WRITE-BACK
  a_result_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || clear) result_valid == wb_fire)
  else $error("pyr_dfe_lane: MAC result and write-back out of step");

  // Accumulator values kept in 48 bits must fit them.
  a_store_range :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
                   wb_fire && (wb_out.ram_wr || (wb_out.dest == DEST_FRESH) || (wb_out.dest == DEST_GREG)) |->
                   (result.re >= -(AccW'(1) <<< (StoreW - 1))) && (result.re < (AccW'(1) <<< (StoreW - 1))) &&
                   (result.im >= -(AccW'(1) <<< (StoreW - 1))) && (result.im < (AccW'(1) <<< (StoreW - 1))))
  else $error("pyr_dfe_lane: stored value outside 48 bits");

  // The system is positive definite, so no pivot may come out negative.
  a_pivot_positive :
  assert property (@(posedge clk) disable iff (!rst_n || clear) wb_fire && wb_out.pivot |-> result.re >= 0)
  else $error("pyr_dfe_lane: negative pivot %0d", result.re);

  a_pivot_request :
  assert property (@(posedge clk) disable iff (!rst_n || clear) rsqrt_req_valid == (wb_fire && wb_out.pivot))
  else $error("pyr_dfe_lane: square root request without a pivot");

  a_resp_pending :
  assert property (@(posedge clk) disable iff (!rst_n || clear) rsqrt_resp_valid |-> pivot_pending_q)
  else $error("pyr_dfe_lane: square root result with no pivot pending");

  a_pivot_count :
  assert property (@(posedge clk) disable iff (!rst_n || clear) 32'(inv_count_q) <= Pivots)
  else $error("pyr_dfe_lane: more than %0d pivots", Pivots);

  a_exponent_range :
  assert property (@(posedge clk) disable iff (!rst_n || clear) norm_ready_q |-> (e_q <= ExpW'(18)))
  else $error("pyr_dfe_lane: normalization exponent %0d out of range", e_q);

  a_done_after_finish :
  assert property (@(posedge clk) disable iff (!rst_n || clear) $rose(
      done
  ) |-> $past(
      finish
  ) && (inv_count_q == 5'(Pivots)))
  else $error("pyr_dfe_lane: done without the full sequence");

endmodule

bind pyr_dfe_lane pyr_dfe_lane_chk u_pyr_dfe_lane_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .clear           (clear),
    .start           (start),
    .seq_idle        (seq_idle),
    .issue           (issue),
    .stall           (stall),
    .op_valid_q      (op_valid_q),
    .op_q            (op_q),
    .result_valid    (result_valid),
    .result          (result),
    .wb_fire         (wb_fire),
    .wb_out          (wb_out),
    .rsqrt_req_valid (rsqrt_req_valid),
    .rsqrt_resp_valid(rsqrt_resp_valid),
    .pivot_pending_q (pivot_pending_q),
    .inv_count_q     (inv_count_q),
    .norm_ready_q    (norm_ready_q),
    .e_q             (e_q),
    .finish          (finish),
    .done            (done)
);
