// Region rules of the formal proof, as concurrent assertions for simulation.
module pyr_sched_window_proof_chk
  import pyr_pkg::*;
  import pyr_sched_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            regs_dp_clear,
    input logic          [  CarrierW-1:0]                  frame_win_carrier_s6,
    input open_request_t                                   frame_win_open_s6,
    input logic                                            sync_sched_release_valid,
    input region_t                                         sync_sched_release_region,
    input logic                                            load_sched_release_valid,
    input region_t                                         load_sched_release_region,
    input logic          [NumBuffers-1:0]                  sched_bmem_wr_valid,
    input logic                                            win_disp_open_s7,
    input logic          [NumBuffers-1:0]                  win_disp_close_s7,
    input logic          [  CarrierW-1:0]                  win_disp_close_carrier_s7,
    input logic                                            sched_regs_drop,
    input region_state_e [NumBuffers-1:0][NumCarriers-1:0] win_region_state
);

  // BACK END MODEL
  // A region is held from its close until its release token, as in the proof harness.
  logic [NumBuffers-1:0][NumCarriers-1:0] held_q;
  logic [NumBuffers-1:0][NumCarriers-1:0] closing;
  logic [NumBuffers-1:0][NumCarriers-1:0] releasing;
  logic [NumBuffers-1:0][NumCarriers-1:0] holding;

  function automatic logic names(input logic valid, input region_t region, input int unsigned b,
                                 input int unsigned c);
    return valid && (region.buffer == b[0]) && (region.carrier == CarrierW'(c));
  endfunction

  always_comb begin
    for (int unsigned b = 0; b < NumBuffers; b++) begin
      for (int unsigned c = 0; c < NumCarriers; c++) begin
        closing[b][c] = win_disp_close_s7[b] && (win_disp_close_carrier_s7 == CarrierW'(c));
        releasing[b][c] = names(sync_sched_release_valid, sync_sched_release_region, b, c) ||
            names(load_sched_release_valid, load_sched_release_region, b, c);
        holding[b][c] = held_q[b][c] || closing[b][c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (regs_dp_clear) begin
      held_q <= '0;
    end else begin
      held_q <= holding & ~releasing;
    end
  end

  // STATE SEEN AT S6
  region_state_e [NumBuffers-1:0] word_state_s6;
  region_state_e                  open_state_s6;

  always_comb begin
    for (int unsigned b = 0; b < NumBuffers; b++) begin
      word_state_s6[b] = win_region_state[b][frame_win_carrier_s6];
    end
    open_state_s6 = win_region_state[frame_win_open_s6.slot[0]][frame_win_carrier_s6];
  end

  // RELEASE TOKENS
  // The proof assumes these of the back end. In simulation the back end is real, so they are
  // checked.
  a_sync_release_held :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   sync_sched_release_valid |->
                   (sync_sched_release_region.carrier < CarrierW'(NumCarriers))
                   && holding[sync_sched_release_region.buffer][sync_sched_release_region.carrier])
  else $error("pyr_sched_window: sync released a region it does not hold");

  a_load_release_held :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   load_sched_release_valid |->
                   (load_sched_release_region.carrier < CarrierW'(NumCarriers))
                   && holding[load_sched_release_region.buffer][load_sched_release_region.carrier])
  else $error("pyr_sched_window: the loader released a region it does not hold");

  a_release_distinct :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   sync_sched_release_valid && load_sched_release_valid |->
                   (sync_sched_release_region != load_sched_release_region))
  else $error("pyr_sched_window: one region released on both ports");

  // REGION PROPERTIES
  for (genvar b = 0; b < NumBuffers; b++) begin : g_buffer
    for (genvar c = 0; c < NumCarriers; c++) begin : g_region
      p_legal_state :
      assert property (@(posedge clk) disable iff (!rst_n)
                       win_region_state[b][c] != region_state_e'(2'd3))
      else $error("pyr_sched_window: region %0d/%0d in the unused state", b, c);

      p_busy_not_reopened :
      assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                       (win_region_state[b][c] == REGION_BUSY)
                       |=> (win_region_state[b][c] != REGION_OPEN))
      else $error("pyr_sched_window: busy region %0d/%0d opened", b, c);

      p_busy_only_while_held :
      assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                       (win_region_state[b][c] == REGION_BUSY) == holding[b][c])
      else
        $error(
            "pyr_sched_window: region %0d/%0d busy %0d, held %0d",
            b,
            c,
            win_region_state[b][c] == REGION_BUSY,
            holding[b][c]
        );

      p_free_after_release :
      assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                       releasing[b][c] |=> (win_region_state[b][c] == REGION_FREE))
      else $error("pyr_sched_window: region %0d/%0d not free after its release", b, c);

      p_freed_only_by_release :
      assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                       (win_region_state[b][c] == REGION_BUSY) && !releasing[b][c]
                       |=> (win_region_state[b][c] == REGION_BUSY))
      else $error("pyr_sched_window: region %0d/%0d left busy without a release", b, c);

      p_released_region_busy :
      assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                       releasing[b][c] |-> (win_region_state[b][c] == REGION_BUSY))
      else $error("pyr_sched_window: release token for region %0d/%0d, which is not busy", b, c);

      p_close_from_open :
      assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                       closing[b][c] |-> ($past(
          win_region_state[b][c]
      ) == REGION_OPEN))
      else $error("pyr_sched_window: region %0d/%0d closed without being open", b, c);
    end

    p_write_not_busy :
    assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                     sched_bmem_wr_valid[b] |-> ($past(
        word_state_s6[b]
    ) != REGION_BUSY))
    else $error("pyr_sched_window: write to busy buffer %0d", b);
  end

  p_capture_from_free :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) win_disp_open_s7 |-> ($past(
      open_state_s6
  ) == REGION_FREE))
  else $error("pyr_sched_window: window captured on a region that was not free");

  p_drop_not_capture :
  assert property (@(posedge clk) disable iff (!rst_n) sched_regs_drop |-> !win_disp_open_s7)
  else $error("pyr_sched_window: one word both captured and dropped a window");

endmodule

bind pyr_sched_window pyr_sched_window_proof_chk u_sched_window_proof_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .regs_dp_clear            (regs_dp_clear),
    .frame_win_carrier_s6     (frame_win_carrier_s6),
    .frame_win_open_s6        (frame_win_open_s6),
    .sync_sched_release_valid (sync_sched_release_valid),
    .sync_sched_release_region(sync_sched_release_region),
    .load_sched_release_valid (load_sched_release_valid),
    .load_sched_release_region(load_sched_release_region),
    .sched_bmem_wr_valid      (sched_bmem_wr_valid),
    .win_disp_open_s7         (win_disp_open_s7),
    .win_disp_close_s7        (win_disp_close_s7),
    .win_disp_close_carrier_s7(win_disp_close_carrier_s7),
    .sched_regs_drop          (sched_regs_drop),
    .win_region_state         (win_region_state)
);
