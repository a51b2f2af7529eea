// Capture windows of the burst-memory regions: opening, sample index, close and release.
module pyr_sched_window
  import pyr_pkg::*;
  import pyr_sched_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               regs_dp_clear,
    // EVENTS OF ONE WORD
    input  logic                                               frame_win_valid_s6,
    input  logic            [   CarrierW-1:0]                  frame_win_carrier_s6,
    input  open_request_t                                      frame_win_open_s6,
    input  strobe_set_t                                        frame_win_strobe_s6,
    input  logic                                               frame_win_take_s6,
    input  logic            [   CarrierW-1:0]                  frame_win_take_carrier_s6,
    input  logic            [      SkipW-1:0]                  frame_win_skip_s6,
    input  logic                                               frame_win_stall_s6,
    // RELEASE TOKENS
    input  logic                                               sync_sched_release_valid,
    input  region_t                                            sync_sched_release_region,
    input  logic                                               load_sched_release_valid,
    input  region_t                                            load_sched_release_region,
    // BURST MEMORY WRITES
    output logic            [ NumBuffers-1:0]                  sched_bmem_wr_valid,
    output logic            [   CarrierW-1:0]                  sched_bmem_wr_carrier,
    output logic            [ NumBuffers-1:0][   WinAddrW-1:0] sched_bmem_wr_addr,
    // MEASUREMENT
    output logic                                               win_agc_valid_s7,
    output logic            [NumCarriers-1:0]                  win_agc_select_s7,
    output logic            [ NumBuffers-1:0]                  win_agc_measure_s7,
    output logic            [ NumBuffers-1:0]                  win_agc_start_s7,
    output logic            [      SlotW-1:0]                  win_agc_slot_s7,
    output logic            [   WinAddrW-1:0]                  win_agc_count_s7,
    output logic                                               win_agc_gain_latch_s7,
    output logic                                               win_agc_gain_buffer_s7,
    output logic                                               win_agc_nco_latch_s7,
    output logic                                               win_agc_nco_buffer_s7,
    // WINDOW OPENING AND CLOSE
    output logic                                               win_disp_open_s7,
    output region_t                                            win_disp_open_region_s7,
    output window_context_t                                    win_disp_open_context_s7,
    output logic            [ NumBuffers-1:0]                  win_disp_close_s7,
    output logic            [   CarrierW-1:0]                  win_disp_close_carrier_s7,
    // EVENTS
    output logic                                               sched_regs_drop,
    output logic                                               sched_regs_suppress,
    output logic                                               sched_regs_bank_acquire,
    output logic                                               sched_regs_bank_acquire_bank,
    // STALL FLAGS AND REGION STATE
    output logic            [ NumBuffers-1:0][NumCarriers-1:0] win_disp_stall,
    output region_state_e   [ NumBuffers-1:0][NumCarriers-1:0] win_region_state
);

  localparam int unsigned DebtW = 8;

  // REGION STATE
  region_state_e state_q[NumBuffers][NumCarriers];
  logic [WinAddrW-1:0] index_q[NumBuffers][NumCarriers];
  window_geometry_t geometry_q[NumBuffers][NumCarriers];
  logic [SlotW-1:0] slot_q[NumBuffers][NumCarriers];
  logic [NumCarriers-1:0] changed_q;
  logic [NumBuffers-1:0][NumCarriers-1:0] stall_q;  // the window holds a first word after a stall

  always_comb begin
    for (int unsigned b = 0; b < NumBuffers; b++) begin
      for (int unsigned c = 0; c < NumCarriers; c++) begin
        win_region_state[b][c] = state_q[b][c];
      end
    end
  end

  // THIS WORD
  logic [CarrierW-1:0] carrier;
  logic                changed;
  logic                capture_any;

  assign carrier = frame_win_carrier_s6;

  // Region reads are decoded over the 35 carriers, so every carrier number has a defined value.
  logic                                            changed_now;
  region_state_e    [NumBuffers-1:0]               state_now;
  logic             [NumBuffers-1:0][WinAddrW-1:0] index_now;
  window_geometry_t [NumBuffers-1:0]               geometry_now;
  logic             [NumBuffers-1:0][   SlotW-1:0] slot_now;

  always_comb begin
    changed_now  = 1'b0;
    index_now    = '0;
    geometry_now = '0;
    slot_now     = '0;
    for (int unsigned b = 0; b < NumBuffers; b++) begin
      state_now[b] = REGION_FREE;
    end
    for (int unsigned c = 0; c < NumCarriers; c++) begin
      if (carrier == CarrierW'(c)) begin
        changed_now = changed_q[c];
        for (int unsigned b = 0; b < NumBuffers; b++) begin
          state_now[b]    = state_q[b][c];
          index_now[b]    = index_q[b][c];
          geometry_now[b] = geometry_q[b][c];
          slot_now[b]     = slot_q[b][c];
        end
      end
    end
  end

  assign changed = changed_now || (frame_win_take_s6 && (frame_win_take_carrier_s6 == carrier));

  typedef struct packed {
    logic                open_here;
    logic                capture;
    logic                continuing;
    logic                drop;
    logic                suppress;
    logic                write;
    logic [WinAddrW-1:0] addr;
    logic                measure;
    logic                last;
    window_geometry_t    geometry;
    region_state_e       next_state;
  } buffer_step_t;

  buffer_step_t step[NumBuffers];

  always_comb begin
    for (int unsigned b = 0; b < NumBuffers; b++) begin
      region_state_e state;
      logic          valid;
      state = state_now[b];
      valid = frame_win_valid_s6;
      step[b].open_here = valid && frame_win_open_s6.valid && frame_win_open_s6.due
                        && (frame_win_open_s6.slot[0] == b[0]);
      step[b].continuing = valid && (state == REGION_OPEN);
      step[b].capture = step[b].open_here && (state == REGION_FREE);
      step[b].drop = step[b].open_here && (state == REGION_BUSY);
      step[b].suppress = step[b].open_here && (state == REGION_OPEN);
      step[b].write = step[b].continuing || step[b].capture;
      step[b].addr = step[b].capture ? '0 : index_now[b];
      step[b].geometry = step[b].capture ? frame_win_open_s6.geometry : geometry_now[b];
      step[b].measure = step[b].write && (step[b].addr >= step[b].geometry.guard_open)
                      && (step[b].addr < step[b].geometry.guard_close);
      step[b].last = step[b].write && (step[b].addr == step[b].geometry.length - 1'b1);
      step[b].next_state = step[b].last ? REGION_BUSY : REGION_OPEN;
    end
  end

  assign capture_any = step[0].capture || step[1].capture;

  // RELEASE TOKENS
  logic [NumBuffers-1:0][NumCarriers-1:0] releasing;

  always_comb begin
    for (int unsigned b = 0; b < NumBuffers; b++) begin
      for (int unsigned c = 0; c < NumCarriers; c++) begin
        releasing[b][c] = (sync_sched_release_valid && (sync_sched_release_region.buffer == 1'(b))
                           && (sync_sched_release_region.carrier == CarrierW'(c)))
                       || (load_sched_release_valid && (load_sched_release_region.buffer == 1'(b))
                           && (load_sched_release_region.carrier == CarrierW'(c)));
      end
    end
  end

  // REGION UPDATE
  // The window stage only changes free or open regions and a release only a busy one, so the
  // two never write the same region in one cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < NumBuffers; b++) begin
        for (int unsigned c = 0; c < NumCarriers; c++) begin
          state_q[b][c] <= REGION_FREE;
          index_q[b][c] <= '0;
        end
      end
    end else if (regs_dp_clear) begin
      for (int unsigned b = 0; b < NumBuffers; b++) begin
        for (int unsigned c = 0; c < NumCarriers; c++) begin
          state_q[b][c] <= REGION_FREE;
          index_q[b][c] <= '0;
        end
      end
    end else begin
      for (int unsigned b = 0; b < NumBuffers; b++) begin
        for (int unsigned c = 0; c < NumCarriers; c++) begin
          if (releasing[b][c] && (state_q[b][c] == REGION_BUSY)) begin
            state_q[b][c] <= REGION_FREE;
          end
        end
      end
      for (int unsigned b = 0; b < NumBuffers; b++) begin
        if (step[b].write) begin
          state_q[b][carrier] <= step[b].next_state;
          index_q[b][carrier] <= step[b].addr + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < NumBuffers; b++) begin
      if (step[b].capture) begin
        geometry_q[b][carrier] <= frame_win_open_s6.geometry;
        slot_q[b][carrier]     <= frame_win_open_s6.slot;
      end
    end
  end

  // STALL FLAGS
  // A region's flag is read at dispatch while the region is busy, so it cannot change there.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q <= '0;
    end else if (regs_dp_clear) begin
      stall_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBuffers; b++) begin
        if (step[b].capture) begin
          stall_q[b][carrier] <= 1'b0;
        end else if (step[b].continuing && frame_win_stall_s6) begin
          stall_q[b][carrier] <= 1'b1;
        end
      end
    end
  end

  assign win_disp_stall = stall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      changed_q <= '0;
    end else if (regs_dp_clear) begin
      changed_q <= '0;
    end else begin
      if (frame_win_take_s6) begin
        changed_q[frame_win_take_carrier_s6] <= 1'b1;
      end
      if (frame_win_valid_s6) begin
        changed_q[carrier] <= changed && !capture_any;
      end
    end
  end

  // LATCHES AT THE STROBES
  // The channelizer strobe of a window's slot carries the gain in force for it, and the NCO
  // word in force is read at the resampler strobe, after the NCO has switched.
  logic gain_latch;
  logic nco_latch;

  always_comb begin
    strobe_event_t latch_strobe[2];
    logic          latch       [2];
    latch_strobe[0] = frame_win_strobe_s6.chan;
    latch_strobe[1] = frame_win_strobe_s6.resamp;
    for (int unsigned k = 0; k < 2; k++) begin
      logic buffer;
      buffer = latch_strobe[k].slot[0];
      latch[k] = frame_win_valid_s6 && latch_strobe[k].valid
               && (((state_now[buffer] == REGION_OPEN) && (slot_now[buffer] == latch_strobe[k].slot))
                   || (step[buffer].capture && (frame_win_open_s6.slot == latch_strobe[k].slot)));
    end
    gain_latch = latch[0];
    nco_latch  = latch[1];
  end

  // SUPPRESSED WINDOWS
  // Windows skipped by an early commit can come several at once. They leave one pulse a cycle.
  logic [DebtW-1:0] debt_q;
  logic [  DebtW:0] debt_total;
  logic             suppress_pulse;

  assign debt_total = {1'b0, debt_q} + (DebtW + 1)'(frame_win_skip_s6)
                    + (DebtW + 1)'(step[0].suppress || step[1].suppress);
  assign suppress_pulse = (debt_total != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt_q <= '0;
    end else if (regs_dp_clear) begin
      debt_q <= '0;
    end else if (suppress_pulse) begin
      debt_q <= debt_total[DebtW] ? '1 : debt_total[DebtW-1:0] - 1'b1;
    end
  end

  logic unused_strobe;
  assign unused_strobe = ^{frame_win_strobe_s6.chan.frame, frame_win_strobe_s6.nco,
                           frame_win_strobe_s6.resamp.frame};

  // S7 OUTPUTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_bmem_wr_valid          <= '0;
      win_agc_valid_s7             <= 1'b0;
      win_agc_measure_s7           <= '0;
      win_agc_start_s7             <= '0;
      win_agc_gain_latch_s7        <= 1'b0;
      win_agc_nco_latch_s7         <= 1'b0;
      win_disp_open_s7             <= 1'b0;
      win_disp_close_s7            <= '0;
      sched_regs_drop              <= 1'b0;
      sched_regs_suppress          <= 1'b0;
      sched_regs_bank_acquire      <= 1'b0;
      sched_regs_bank_acquire_bank <= 1'b0;
    end else if (regs_dp_clear) begin
      sched_bmem_wr_valid          <= '0;
      win_agc_valid_s7             <= 1'b0;
      win_agc_measure_s7           <= '0;
      win_agc_start_s7             <= '0;
      win_agc_gain_latch_s7        <= 1'b0;
      win_agc_nco_latch_s7         <= 1'b0;
      win_disp_open_s7             <= 1'b0;
      win_disp_close_s7            <= '0;
      sched_regs_drop              <= 1'b0;
      sched_regs_suppress          <= 1'b0;
      sched_regs_bank_acquire      <= 1'b0;
      sched_regs_bank_acquire_bank <= 1'b0;
    end else begin
      sched_bmem_wr_valid          <= {step[1].write, step[0].write};
      win_agc_valid_s7             <= frame_win_valid_s6;
      win_agc_measure_s7           <= {step[1].measure, step[0].measure};
      win_agc_start_s7             <= {step[1].capture, step[0].capture};
      win_agc_gain_latch_s7        <= gain_latch;
      win_agc_nco_latch_s7         <= nco_latch;
      win_disp_open_s7             <= capture_any;
      win_disp_close_s7            <= {step[1].last, step[0].last};
      sched_regs_drop              <= step[0].drop || step[1].drop;
      sched_regs_suppress          <= suppress_pulse;
      sched_regs_bank_acquire      <= capture_any;
      sched_regs_bank_acquire_bank <= capture_any && frame_win_open_s6.table_bank;
    end
  end

  window_context_t context_next;

  always_comb begin
    context_next                  = '0;
    context_next.frame            = frame_win_open_s6.frame;
    context_next.slot             = frame_win_open_s6.slot;
    context_next.half_sample      = frame_win_open_s6.half_sample;
    context_next.geometry         = frame_win_open_s6.geometry;
    context_next.table_bank       = frame_win_open_s6.table_bank;
    context_next.num_taps         = frame_win_open_s6.num_taps;
    context_next.ring             = frame_win_open_s6.ring;
    context_next.settings_changed = changed;
  end

  always_ff @(posedge clk) begin
    if (frame_win_valid_s6) begin
      sched_bmem_wr_carrier <= carrier;
      sched_bmem_wr_addr <= {step[1].addr, step[0].addr};
      for (int unsigned c = 0; c < NumCarriers; c++) begin
        win_agc_select_s7[c] <= (carrier == CarrierW'(c));
      end
      win_agc_slot_s7 <= frame_win_open_s6.slot;
      win_agc_count_s7          <= frame_win_open_s6.geometry.guard_close
                                 - frame_win_open_s6.geometry.guard_open;
      win_agc_gain_buffer_s7 <= frame_win_strobe_s6.chan.slot[0];
      win_agc_nco_buffer_s7 <= frame_win_strobe_s6.resamp.slot[0];
      win_disp_close_carrier_s7 <= carrier;
    end
    if (capture_any) begin
      win_disp_open_region_s7.buffer  <= frame_win_open_s6.slot[0];
      win_disp_open_region_s7.carrier <= carrier;
      win_disp_open_context_s7        <= context_next;
    end
  end

endmodule
