// Formal harness for the region states of the capture windows against a legal back end.
module pyr_sched_window_formal
  import pyr_pkg::*;
  import pyr_sched_pkg::*;
#(
    parameter int unsigned ReleaseBound = 8  // cycles the back end may hold a closed region
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         regs_dp_clear,
    input logic                         frame_win_valid_s6,
    input logic          [CarrierW-1:0] frame_win_carrier_s6,
    input open_request_t                frame_win_open_s6,
    input strobe_set_t                  frame_win_strobe_s6,
    input logic                         frame_win_take_s6,
    input logic          [CarrierW-1:0] frame_win_take_carrier_s6,
    input logic          [   SkipW-1:0] frame_win_skip_s6,
    input logic                         frame_win_stall_s6,
    input logic                         sync_sched_release_valid,
    input region_t                      sync_sched_release_region,
    input logic                         load_sched_release_valid,
    input region_t                      load_sched_release_region
);

  localparam int unsigned AgeW = $clog2(ReleaseBound + 2);

  // DESIGN UNDER PROOF
  logic            [NumBuffers-1:0]                  sched_bmem_wr_valid;
  logic            [  CarrierW-1:0]                  sched_bmem_wr_carrier;
  logic            [NumBuffers-1:0][   WinAddrW-1:0] sched_bmem_wr_addr;
  logic                                              win_agc_valid_s7;
  logic            [NumCarriers-1:0]                  win_agc_select_s7;
  logic            [NumBuffers-1:0]                  win_agc_measure_s7;
  logic            [NumBuffers-1:0]                  win_agc_start_s7;
  logic            [     SlotW-1:0]                  win_agc_slot_s7;
  logic            [  WinAddrW-1:0]                  win_agc_count_s7;
  logic                                              win_agc_gain_latch_s7;
  logic                                              win_agc_gain_buffer_s7;
  logic                                              win_agc_nco_latch_s7;
  logic                                              win_agc_nco_buffer_s7;
  logic                                              win_disp_open_s7;
  region_t                                           win_disp_open_region_s7;
  window_context_t                                   win_disp_open_context_s7;
  logic            [NumBuffers-1:0]                  win_disp_close_s7;
  logic            [  CarrierW-1:0]                  win_disp_close_carrier_s7;
  logic                                              sched_regs_drop;
  logic                                              sched_regs_suppress;
  logic                                              sched_regs_bank_acquire;
  logic                                              sched_regs_bank_acquire_bank;
  logic            [NumBuffers-1:0][NumCarriers-1:0] win_disp_stall;
  region_state_e   [NumBuffers-1:0][NumCarriers-1:0] win_region_state;

  pyr_sched_window u_window (.*);

  // RESET AT THE START
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  a_start_in_reset :
  assume property (@(posedge clk) started_q || !rst_n);

  // INPUT ASSUMPTIONS
  // The stream input drops carrier numbers above 34 and the window geometry is clamped by the
  // configuration, so only these values reach the window stage.
  a_word_carrier :
  assume property (@(posedge clk) !frame_win_valid_s6
                   || (frame_win_carrier_s6 < CarrierW'(NumCarriers)));

  a_take_carrier :
  assume property (@(posedge clk) !frame_win_take_s6
                   || (frame_win_take_carrier_s6 < CarrierW'(NumCarriers)));

  a_open_length :
  assume property (@(posedge clk) !frame_win_open_s6.valid
                   || ((frame_win_open_s6.geometry.length >= WinAddrW'(2))
                       && (frame_win_open_s6.geometry.length <= WinAddrW'(WinMaxSamples))));

  // BACK END MODEL
  // A region is held by the back end from its close until its release token. Closing and
  // releasing are both seen on this cycle's outputs and inputs.
  logic [NumBuffers-1:0][NumCarriers-1:0]           held_q;
  logic [NumBuffers-1:0][NumCarriers-1:0][AgeW-1:0] age_q;
  logic [NumBuffers-1:0][NumCarriers-1:0]           closing;
  logic [NumBuffers-1:0][NumCarriers-1:0]           releasing;
  logic [NumBuffers-1:0][NumCarriers-1:0]           holding;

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
      for (int unsigned b = 0; b < NumBuffers; b++) begin
        for (int unsigned c = 0; c < NumCarriers; c++) begin
          held_q[b][c] <= 1'b0;
          age_q[b][c]  <= '0;
        end
      end
    end else begin
      for (int unsigned b = 0; b < NumBuffers; b++) begin
        for (int unsigned c = 0; c < NumCarriers; c++) begin
          held_q[b][c] <= holding[b][c] && !releasing[b][c] && !regs_dp_clear;
          if (!holding[b][c] || releasing[b][c] || regs_dp_clear) begin
            age_q[b][c] <= '0;
          end else if (age_q[b][c] != AgeW'(ReleaseBound + 1)) begin
            age_q[b][c] <= age_q[b][c] + 1'b1;
          end
        end
      end
    end
  end

  // Tokens name only held regions and never one region on both ports in a cycle. A soft reset
  // drops the jobs, so the back end forgets its regions with it.
  a_sync_release_held :
  assume property (@(posedge clk) !sync_sched_release_valid || (rst_n && !regs_dp_clear
                   && holding[sync_sched_release_region.buffer][sync_sched_release_region.carrier]
                   && (sync_sched_release_region.carrier < CarrierW'(NumCarriers))));

  a_load_release_held :
  assume property (@(posedge clk) !load_sched_release_valid || (rst_n && !regs_dp_clear
                   && holding[load_sched_release_region.buffer][load_sched_release_region.carrier]
                   && (load_sched_release_region.carrier < CarrierW'(NumCarriers))));

  a_release_distinct :
  assume property (@(posedge clk) !sync_sched_release_valid || !load_sched_release_valid
                   || (sync_sched_release_region != load_sched_release_region));

  // PREVIOUS CYCLE
  logic                                            prev_valid_q;
  region_state_e [NumBuffers-1:0][NumCarriers-1:0] prev_state_q;
  logic          [NumBuffers-1:0][NumCarriers-1:0] prev_released_q;
  region_state_e [NumBuffers-1:0]                  prev_word_state_q;
  region_state_e                                   prev_open_state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
    end else begin
      prev_valid_q <= !regs_dp_clear;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < NumBuffers; b++) begin
      for (int unsigned c = 0; c < NumCarriers; c++) begin
        prev_state_q[b][c]    <= win_region_state[b][c];
        prev_released_q[b][c] <= releasing[b][c];
      end
      prev_word_state_q[b] <= win_region_state[b][frame_win_carrier_s6];
    end
    prev_open_state_q <= win_region_state[frame_win_open_s6.slot[0]][frame_win_carrier_s6];
  end

  // REGION PROPERTIES
  for (genvar b = 0; b < NumBuffers; b++) begin : g_buffer
    for (genvar c = 0; c < NumCarriers; c++) begin : g_region
      p_legal_state :
      assert property (@(posedge clk) !rst_n || (win_region_state[b][c] != region_state_e'(2'd3)));

      p_busy_not_reopened :
      assert property (@(posedge clk) !rst_n || !prev_valid_q || regs_dp_clear
                       || (prev_state_q[b][c] != REGION_BUSY)
                       || (win_region_state[b][c] != REGION_OPEN));

      p_busy_only_while_held :
      assert property (@(posedge clk) !rst_n || regs_dp_clear
                       || ((win_region_state[b][c] == REGION_BUSY) == holding[b][c]));

      p_free_after_release :
      assert property (@(posedge clk) !rst_n || !prev_valid_q || regs_dp_clear
                       || !prev_released_q[b][c] || (win_region_state[b][c] == REGION_FREE));

      p_freed_only_by_release :
      assert property (@(posedge clk) !rst_n || !prev_valid_q || regs_dp_clear
                       || (prev_state_q[b][c] != REGION_BUSY)
                       || (win_region_state[b][c] == REGION_BUSY) || prev_released_q[b][c]);

      p_released_region_busy :
      assert property (@(posedge clk) !rst_n || regs_dp_clear || !releasing[b][c]
                       || (win_region_state[b][c] == REGION_BUSY));

      p_close_from_open :
      assert property (@(posedge clk) !rst_n || !prev_valid_q || regs_dp_clear || !closing[b][c]
                       || (prev_state_q[b][c] == REGION_OPEN));
    end

    // A write at s7 comes from a region that was open, or free and captured, at s6.
    p_write_not_busy :
    assert property (@(posedge clk) !rst_n || !prev_valid_q || regs_dp_clear
                     || !sched_bmem_wr_valid[b] || (prev_word_state_q[b] != REGION_BUSY));

`ifdef INDEX_RANGE
    // The window stage's own index bound. An open region's next index stays below its length,
    // which the configuration clamps to 2 to 376, and that makes the bound inductive.
    p_write_in_region :
    assert property (@(posedge clk) !rst_n || !sched_bmem_wr_valid[b]
                     || (sched_bmem_wr_addr[b] < WinAddrW'(WinMaxSamples)));

    for (genvar c = 0; c < NumCarriers; c++) begin : g_index
      logic [WinAddrW-1:0] index;
      logic [WinAddrW-1:0] length;

      assign index  = u_window.index_q[b][c];
      assign length = u_window.geometry_q[b][c].length;

      h_open_index_below_length :
      assert property (@(posedge clk) !rst_n || (win_region_state[b][c] != REGION_OPEN)
                       || ((index < length) && (index != '0) && (length >= WinAddrW'(2))
                           && (length <= WinAddrW'(WinMaxSamples))));
    end
`endif
  end

  p_capture_from_free :
  assert property (@(posedge clk) !rst_n || !prev_valid_q || regs_dp_clear || !win_disp_open_s7
                   || (prev_open_state_q == REGION_FREE));

  p_drop_not_capture :
  assert property (@(posedge clk) !rst_n || !sched_regs_drop || !win_disp_open_s7);

  // REACHABILITY
  c_drop :
  cover property (@(posedge clk) rst_n && sched_regs_drop);

  c_stall_flag :
  cover property (@(posedge clk) rst_n && (win_disp_stall != '0));

  c_release_both_ports :
  cover property (@(posedge clk) rst_n && sync_sched_release_valid && load_sched_release_valid);

  logic released_once_q;  // region B of carrier 0 has been released

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_once_q <= 1'b0;
    end else if (releasing[1][0]) begin
      released_once_q <= 1'b1;
    end
  end

  c_captured_after_release :
  cover property (@(posedge clk) rst_n && released_once_q && win_disp_open_s7
                  && win_disp_open_region_s7.buffer && (win_disp_open_region_s7.carrier == '0));

  c_release_at_bound :
  cover property (@(posedge clk) rst_n && releasing[0][3] && (age_q[0][3] == AgeW'(ReleaseBound)));

  // BOUNDED RELEASE
  // With the back end returning every region within ReleaseBound cycles of its close, no region
  // stays busy longer than that.
  for (genvar b = 0; b < NumBuffers; b++) begin : g_bound
    for (genvar c = 0; c < NumCarriers; c++) begin : g_region
      a_release_in_time :
      assume property (@(posedge clk) !rst_n || regs_dp_clear || !held_q[b][c]
                       || (age_q[b][c] < AgeW'(ReleaseBound)) || releasing[b][c]);

      p_busy_bounded :
      assert property (@(posedge clk) !rst_n || regs_dp_clear
                       || (win_region_state[b][c] != REGION_BUSY)
                       || (age_q[b][c] <= AgeW'(ReleaseBound)));
    end
  end

endmodule
