// Bound assertions for the capture windows: region state changes and sample indices.
module pyr_sched_window_chk
  import pyr_pkg::*;
  import pyr_sched_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              regs_dp_clear,
    input region_state_e   [NumBuffers-1:0][NumCarriers-1:0] win_region_state,
    input logic            [NumBuffers-1:0][NumCarriers-1:0] win_disp_stall,
    input logic            [NumBuffers-1:0]                  sched_bmem_wr_valid,
    input logic            [NumBuffers-1:0][   WinAddrW-1:0] sched_bmem_wr_addr,
    input logic            [NumBuffers-1:0]                  win_disp_close_s7,
    input logic                                              win_disp_open_s7,
    input window_context_t                                   win_disp_open_context_s7,
    input logic                                              sched_regs_drop,
    input logic                                              sched_regs_suppress
);

  // REGION STATE CHANGES
  // Free opens, open closes and busy is freed; a region never skips a state.
  for (genvar b = 0; b < NumBuffers; b++) begin : g_buffer
    for (genvar c = 0; c < NumCarriers; c++) begin : g_region
      a_legal_state :
      assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                       win_region_state[b][c] inside {REGION_FREE, REGION_OPEN, REGION_BUSY})
      else $error("pyr_sched_window: region %0d/%0d in an illegal state", b, c);

      a_free_to_open :
      assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                       (win_region_state[b][c] == REGION_FREE)
                       |=> (win_region_state[b][c] inside {REGION_FREE, REGION_OPEN}))
      else $error("pyr_sched_window: region %0d/%0d left free other than by opening", b, c);

      a_open_to_busy :
      assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                       (win_region_state[b][c] == REGION_OPEN)
                       |=> (win_region_state[b][c] inside {REGION_OPEN, REGION_BUSY}))
      else $error("pyr_sched_window: open region %0d/%0d freed before its close", b, c);

      a_stall_while_open :
      assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) !$past(
          win_disp_stall[b][c]
      ) && win_disp_stall[b][c] |-> $past(
          win_region_state[b][c] == REGION_OPEN
      ))
      else $error("pyr_sched_window: stall flag of region %0d/%0d set while not open", b, c);

      a_busy_to_free :
      assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                       (win_region_state[b][c] == REGION_BUSY)
                       |=> (win_region_state[b][c] inside {REGION_BUSY, REGION_FREE}))
      else $error("pyr_sched_window: busy region %0d/%0d reopened before release", b, c);
    end

    // Every written index lies inside the window the region holds.
    a_index_range :
    assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                     sched_bmem_wr_valid[b] |-> (sched_bmem_wr_addr[b] < WinAddrW'(WinMaxSamples)))
    else $error("pyr_sched_window: write index past the region");

    a_close_with_write :
    assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                     win_disp_close_s7[b] |-> sched_bmem_wr_valid[b])
    else $error("pyr_sched_window: close without a write");
  end

  a_open_geometry :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   win_disp_open_s7 |-> (win_disp_open_context_s7.geometry.length >= WinAddrW'(2))
                   && (win_disp_open_context_s7.geometry.length <= WinAddrW'(WinMaxSamples)))
  else $error("pyr_sched_window: window opened with a bad length");

  a_drop_not_open :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   sched_regs_drop |-> !win_disp_open_s7)
  else $error("pyr_sched_window: one word both captured and dropped a window");

  // COVER
  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) sched_regs_drop);

  c_suppress :
  cover property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) sched_regs_suppress);

  c_stall_flag :
  cover property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) win_disp_stall != '0);

  logic unused_context;
  assign unused_context = ^win_disp_open_context_s7;

endmodule

bind pyr_sched_window pyr_sched_window_chk u_sched_window_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .regs_dp_clear           (regs_dp_clear),
    .win_region_state        (win_region_state),
    .win_disp_stall          (win_disp_stall),
    .sched_bmem_wr_valid     (sched_bmem_wr_valid),
    .sched_bmem_wr_addr      (sched_bmem_wr_addr),
    .win_disp_close_s7       (win_disp_close_s7),
    .win_disp_open_s7        (win_disp_open_s7),
    .win_disp_open_context_s7(win_disp_open_context_s7),
    .sched_regs_drop         (sched_regs_drop),
    .sched_regs_suppress     (sched_regs_suppress)
);
