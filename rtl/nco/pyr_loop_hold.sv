// Holds up to two loop estimates per carrier, each until the guard strobe that starts slot s + 2.
module pyr_loop_hold
  import pyr_pkg::*;
#(
    parameter  int unsigned ErrW   = 32,
    localparam int unsigned IndexW = FrameW + SlotW
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic                strobe_valid,
    input  logic [CarrierW-1:0] strobe_carrier,
    input  logic [  IndexW-1:0] strobe_index,
    input  logic                strobe_boundary,
    input  logic                est_valid,
    input  logic [CarrierW-1:0] est_carrier,
    input  logic [  IndexW-1:0] est_index,
    input  logic [    ErrW-1:0] est_error,
    output logic                apply_valid,
    output logic [CarrierW-1:0] apply_carrier,
    output logic                apply_boundary,
    output logic                apply_hit,
    output logic [    ErrW-1:0] apply_error,
    output logic                late
);

  localparam logic [IndexW-1:0] ApplyDelay = IndexW'(2);  // slots from the burst to its strobe
  localparam int unsigned Depth = 2;  // estimates held per carrier
  localparam int unsigned AheadSlots = 3;  // slots a held target may lead the last strobe
  localparam int unsigned DroppedW = 2;
  localparam int unsigned OwedW = 7;

  // A target is ahead of an index when it is 1 to AheadSlots slots after it. A held target
  // is never further ahead than that, so a target outside the range is dropped as late,
  // also one left from before a frame number load. The range is compared against
  // registered sums, so that no subtraction sits on the strobe path.
  function automatic logic in_range(input logic [IndexW-1:0] value,
                                    input logic [AheadSlots-1:0][IndexW-1:0] range);
    logic found;
    found = 1'b0;
    for (int unsigned k = 0; k < AheadSlots; k++) begin
      found |= (value == range[k]);
    end
    return found;
  endfunction

  // PER-CARRIER STATE
  logic [NumCarriers-1:0]                         seen_q;  // a strobe has passed since reset
  logic [NumCarriers-1:0][IndexW-1:0]             last_q;  // slot started by the last strobe
  logic [NumCarriers-1:0][ Depth-1:0]             pend_valid_q;
  logic [NumCarriers-1:0][ Depth-1:0][IndexW-1:0] pend_target_q;
  logic [NumCarriers-1:0][ Depth-1:0][  ErrW-1:0] pend_error_q;

  // Q1: INPUT REGISTERS
  logic                                           strobe_valid_q1;
  logic [   CarrierW-1:0]                         strobe_carrier_q1;
  logic [     IndexW-1:0]                         strobe_index_q1;
  logic                                           strobe_boundary_q1;
  logic                                           est_valid_q1;
  logic [   CarrierW-1:0]                         est_carrier_q1;
  logic [     IndexW-1:0]                         est_target_q1;
  logic [ AheadSlots-1:0][IndexW-1:0]             est_behind_q1;  // target less 1 to 3
  logic [       ErrW-1:0]                         est_error_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_valid_q1 <= 1'b0;
      est_valid_q1    <= 1'b0;
    end else if (clear) begin
      strobe_valid_q1 <= 1'b0;
      est_valid_q1    <= 1'b0;
    end else begin
      strobe_valid_q1 <= strobe_valid;
      est_valid_q1    <= est_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (strobe_valid) begin
      strobe_carrier_q1  <= strobe_carrier;
      strobe_index_q1    <= strobe_index;
      strobe_boundary_q1 <= strobe_boundary;
    end
  end

  always_ff @(posedge clk) begin
    if (est_valid) begin
      est_carrier_q1 <= est_carrier;
      est_target_q1  <= est_index + ApplyDelay;
      for (int unsigned k = 0; k < AheadSlots; k++) begin
        est_behind_q1[k] <= est_index + ApplyDelay - IndexW'(k + 1);
      end
      est_error_q1 <= est_error;
    end
  end

  // Q2: LATENESS OF THE ESTIMATE
  // An estimate is late when its strobe has passed, either earlier or as the strobe
  // being decided now, which entered a cycle before it. Both take one Q1 to Q2 step,
  // so an estimate and a strobe that arrive in the same cycle meet in Q2, and the
  // estimate is still on time.
  logic                              strobe_valid_q2;
  logic [  CarrierW-1:0]             strobe_carrier_q2;
  logic [    IndexW-1:0]             strobe_index_q2;
  logic [AheadSlots-1:0][IndexW-1:0] strobe_ahead_q2;  // index plus 1 to 3
  logic                              strobe_boundary_q2;
  logic                              est_valid_q2;
  logic [  CarrierW-1:0]             est_carrier_q2;
  logic [    IndexW-1:0]             est_target_q2;
  logic [      ErrW-1:0]             est_error_q2;
  logic                              est_late_q2;
  logic                              late_by_state;
  logic                              late_by_strobe;

  // Per-carrier reads are decoded over the 35 carriers, so every carrier number has a
  // defined value.
  logic                              est_seen_q1;
  logic [    IndexW-1:0]             est_last_q1;

  always_comb begin
    est_seen_q1 = 1'b0;
    est_last_q1 = '0;
    for (int unsigned c = 0; c < NumCarriers; c++) begin
      if (est_carrier_q1 == CarrierW'(c)) begin
        est_seen_q1 = seen_q[c];
        est_last_q1 = last_q[c];
      end
    end
  end

  assign late_by_state = est_seen_q1 && !in_range(est_last_q1, est_behind_q1);
  assign late_by_strobe = strobe_valid_q2 && (strobe_carrier_q2 == est_carrier_q1) && !in_range(
      est_target_q1, strobe_ahead_q2
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_valid_q2 <= 1'b0;
      est_valid_q2    <= 1'b0;
    end else if (clear) begin
      strobe_valid_q2 <= 1'b0;
      est_valid_q2    <= 1'b0;
    end else begin
      strobe_valid_q2 <= strobe_valid_q1;
      est_valid_q2    <= est_valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (strobe_valid_q1) begin
      strobe_carrier_q2 <= strobe_carrier_q1;
      strobe_index_q2   <= strobe_index_q1;
      for (int unsigned k = 0; k < AheadSlots; k++) begin
        strobe_ahead_q2[k] <= strobe_index_q1 + IndexW'(k + 1);
      end
      strobe_boundary_q2 <= strobe_boundary_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (est_valid_q1) begin
      est_carrier_q2 <= est_carrier_q1;
      est_target_q2  <= est_target_q1;
      est_error_q2   <= est_error_q1;
      est_late_q2    <= late_by_state || late_by_strobe;
    end
  end

  // Q2: ESTIMATE ARRIVAL
  // An on-time estimate replaces a held one with the same target, else takes a free
  // entry. With both entries held for other targets it is dropped.
  logic                         est_late;
  logic                         est_keep;
  logic                         est_replace;
  logic                         est_reject;
  logic                         est_insert;
  logic [Depth-1:0]             est_held_valid;
  logic [Depth-1:0][IndexW-1:0] est_held_target;
  logic [Depth-1:0]             est_same;
  logic                         est_slot;

  assign est_late = est_valid_q2 && est_late_q2;
  assign est_keep = est_valid_q2 && !est_late_q2;

  always_comb begin
    est_held_valid  = '0;
    est_held_target = '0;
    for (int unsigned c = 0; c < NumCarriers; c++) begin
      if (est_carrier_q2 == CarrierW'(c)) begin
        est_held_valid  = pend_valid_q[c];
        est_held_target = pend_target_q[c];
      end
    end
  end

  for (genvar k = 0; k < Depth; k++) begin : g_same
    assign est_same[k] = est_held_valid[k] && (est_held_target[k] == est_target_q2);
  end

  always_comb begin
    if (est_same[0]) est_slot = 1'b0;
    else if (est_same[1]) est_slot = 1'b1;
    else est_slot = est_held_valid[0];
  end

  assign est_replace = est_keep && (est_same != '0);
  assign est_reject  = est_keep && (est_same == '0) && (est_held_valid == '1);
  assign est_insert  = est_keep && !est_reject;

  // Q2: STROBE
  // The strobe is compared with both stored entries and with the arriving estimate in
  // parallel, so that the bypass only selects between finished comparisons.
  logic                         bypass;
  logic [Depth-1:0]             stored_valid;
  logic [Depth-1:0][IndexW-1:0] stored_target;
  logic [Depth-1:0][  ErrW-1:0] stored_error;
  logic [Depth-1:0]             stored_hit;
  logic [Depth-1:0]             stored_stale;
  logic                         bypass_hit;
  logic                         bypass_stale;
  logic [Depth-1:0]             held_valid;
  logic [Depth-1:0][IndexW-1:0] held_target;
  logic [Depth-1:0][  ErrW-1:0] held_error;
  logic [Depth-1:0]             held_hit;
  logic [Depth-1:0]             held_stale;
  logic                         strobe_hit;
  logic [ ErrW-1:0]             strobe_error;
  logic [Depth-1:0]             strobe_keep;

  always_comb begin
    stored_valid  = '0;
    stored_target = '0;
    stored_error  = '0;
    for (int unsigned c = 0; c < NumCarriers; c++) begin
      if (strobe_carrier_q2 == CarrierW'(c)) begin
        stored_valid  = pend_valid_q[c];
        stored_target = pend_target_q[c];
        stored_error  = pend_error_q[c];
      end
    end
  end

  for (genvar k = 0; k < Depth; k++) begin : g_compare
    assign stored_hit[k]   = (stored_target[k] == strobe_index_q2);
    assign stored_stale[k] = !in_range(stored_target[k], strobe_ahead_q2);
  end

  assign bypass_hit = (est_target_q2 == strobe_index_q2);
  assign bypass_stale = !in_range(est_target_q2, strobe_ahead_q2);

  assign bypass = est_insert && strobe_valid_q2 && (est_carrier_q2 == strobe_carrier_q2);

  for (genvar k = 0; k < Depth; k++) begin : g_held
    logic arriving;

    assign arriving = bypass && (est_slot == 1'(k));
    assign held_valid[k] = arriving || stored_valid[k];
    assign held_target[k] = arriving ? est_target_q2 : stored_target[k];
    assign held_error[k] = arriving ? est_error_q2 : stored_error[k];
    assign held_hit[k] = held_valid[k] && (arriving ? bypass_hit : stored_hit[k]);
    assign held_stale[k]  = held_valid[k] && !held_hit[k]
        && (arriving ? bypass_stale : stored_stale[k]);
    assign strobe_keep[k] = held_valid[k] && !held_hit[k] && !held_stale[k];
  end

  // The held targets of a carrier differ, so at most one entry hits.
  assign strobe_hit   = strobe_valid_q2 && (held_hit != '0);
  assign strobe_error = held_hit[1] ? held_error[1] : held_error[0];

  // STATE UPDATE
  for (genvar c = 0; c < NumCarriers; c++) begin : g_carrier
    logic est_here;
    logic strobe_here;

    assign est_here    = est_insert && (est_carrier_q2 == CarrierW'(c));
    assign strobe_here = strobe_valid_q2 && (strobe_carrier_q2 == CarrierW'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seen_q[c]       <= 1'b0;
        pend_valid_q[c] <= '0;
      end else if (clear) begin
        seen_q[c]       <= 1'b0;
        pend_valid_q[c] <= '0;
      end else if (strobe_here) begin
        seen_q[c]       <= 1'b1;
        pend_valid_q[c] <= strobe_keep;
      end else if (est_here) begin
        pend_valid_q[c][est_slot] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (strobe_here) begin
        last_q[c]        <= strobe_index_q2;
        pend_target_q[c] <= held_target;
        pend_error_q[c]  <= held_error;
      end else if (est_here) begin
        pend_target_q[c][est_slot] <= est_target_q2;
        pend_error_q[c][est_slot]  <= est_error_q2;
      end
    end
  end

  // APPLY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_valid <= 1'b0;
    end else if (clear) begin
      apply_valid <= 1'b0;
    end else begin
      apply_valid <= strobe_valid_q2;
    end
  end

  always_ff @(posedge clk) begin
    if (strobe_valid_q2) begin
      apply_carrier  <= strobe_carrier_q2;
      apply_boundary <= strobe_boundary_q2;
      apply_hit      <= strobe_hit;
      apply_error    <= strobe_error;
    end
  end

  // LATE PULSES
  // Up to three estimates can be dropped in one cycle, an arriving one and two held
  // ones that a strobe passes. They are counted a cycle later and paid out one pulse
  // a cycle. Every drop takes an estimate that was held or had just arrived, so the
  // owed count stays below the 70 entries and the few estimates in flight.
  logic [DroppedW-1:0] dropped_q;
  logic [   OwedW-1:0] owed_q;
  logic                owed_pay;

  assign owed_pay = (owed_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= '0;
    end else if (clear) begin
      dropped_q <= '0;
    end else begin
      dropped_q <= DroppedW'(est_late) + DroppedW'(est_replace) + DroppedW'(est_reject)
          + DroppedW'(strobe_valid_q2 && held_stale[0]) + DroppedW'(strobe_valid_q2 && held_stale[1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else if (clear) begin
      owed_q <= '0;
    end else if (dropped_q != '0 || owed_pay) begin
      owed_q <= owed_q + OwedW'(dropped_q) - OwedW'(owed_pay);
    end
  end

  assign late = owed_pay;

endmodule
