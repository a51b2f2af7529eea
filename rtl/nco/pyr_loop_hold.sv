// Holds each carrier's loop estimate until the guard strobe that starts slot s + 2.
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
  localparam int unsigned OwedW = 3;

  // Index a is strictly after index b when a - b is nonzero and less than half the range.
  function automatic logic index_after(input logic [IndexW-1:0] a, input logic [IndexW-1:0] b);
    logic [IndexW-1:0] diff;
    diff = a - b;
    return (diff != '0) && !diff[IndexW-1];
  endfunction

  // PER-CARRIER STATE
  logic [NumCarriers-1:0]             seen_q;  // a strobe has passed since reset
  logic [NumCarriers-1:0][IndexW-1:0] last_q;  // slot started by the last strobe
  logic [NumCarriers-1:0]             pend_valid_q;
  logic [NumCarriers-1:0][IndexW-1:0] pend_target_q;
  logic [NumCarriers-1:0][  ErrW-1:0] pend_error_q;

  // Q1: INPUT REGISTERS
  logic                               strobe_valid_q1;
  logic [   CarrierW-1:0]             strobe_carrier_q1;
  logic [     IndexW-1:0]             strobe_index_q1;
  logic                               strobe_boundary_q1;
  logic                               est_valid_q1;
  logic [   CarrierW-1:0]             est_carrier_q1;
  logic [     IndexW-1:0]             est_target_q1;
  logic [       ErrW-1:0]             est_error_q1;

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
      est_error_q1   <= est_error;
    end
  end

  // Q2: LATENESS OF THE ESTIMATE
  // An estimate is late when its strobe has passed, either earlier or as the strobe
  // being decided now, which entered a cycle before it. Both take one Q1 to Q2 step,
  // so an estimate and a strobe that arrive in the same cycle meet in Q2, and the
  // estimate is still on time.
  logic                strobe_valid_q2;
  logic [CarrierW-1:0] strobe_carrier_q2;
  logic [  IndexW-1:0] strobe_index_q2;
  logic                strobe_boundary_q2;
  logic                est_valid_q2;
  logic [CarrierW-1:0] est_carrier_q2;
  logic [  IndexW-1:0] est_target_q2;
  logic [    ErrW-1:0] est_error_q2;
  logic                est_late_q2;
  logic                late_by_state;
  logic                late_by_strobe;

  // Per-carrier reads are decoded over the 35 carriers, so every carrier number has a
  // defined value.
  logic                est_seen_q1;
  logic [  IndexW-1:0] est_last_q1;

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

  assign late_by_state = est_seen_q1 && !index_after(est_target_q1, est_last_q1);
  assign late_by_strobe = strobe_valid_q2 && (strobe_carrier_q2 == est_carrier_q1) && !index_after(
      est_target_q1, strobe_index_q2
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
      strobe_carrier_q2  <= strobe_carrier_q1;
      strobe_index_q2    <= strobe_index_q1;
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
  logic est_late;
  logic est_keep;
  logic est_replace;

  assign est_late = est_valid_q2 && est_late_q2;
  assign est_keep = est_valid_q2 && !est_late_q2;
  logic est_pending_q2;

  always_comb begin
    est_pending_q2 = 1'b0;
    for (int unsigned c = 0; c < NumCarriers; c++) begin
      if (est_carrier_q2 == CarrierW'(c)) begin
        est_pending_q2 = pend_valid_q[c];
      end
    end
  end

  assign est_replace = est_keep && est_pending_q2;

  // Q2: STROBE
  // The strobe is compared with the stored estimate and with the arriving one in
  // parallel, so that the bypass only selects between finished comparisons.
  logic              bypass;
  logic              stored_valid;
  logic [IndexW-1:0] stored_target;
  logic              stored_hit;
  logic              stored_stale;
  logic              bypass_hit;
  logic              bypass_stale;
  logic              held_valid;
  logic [IndexW-1:0] held_target;
  logic [  ErrW-1:0] held_error;
  logic              strobe_hit;
  logic              strobe_stale;
  logic [  ErrW-1:0] stored_error;

  always_comb begin
    stored_valid  = 1'b0;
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


  assign stored_hit    = (stored_target == strobe_index_q2);
  assign stored_stale  = index_after(strobe_index_q2, stored_target);
  assign bypass_hit    = (est_target_q2 == strobe_index_q2);
  assign bypass_stale  = index_after(strobe_index_q2, est_target_q2);

  assign bypass = est_keep && strobe_valid_q2 && (est_carrier_q2 == strobe_carrier_q2);
  assign held_valid = bypass || stored_valid;
  assign held_target = bypass ? est_target_q2 : stored_target;
  assign held_error = bypass ? est_error_q2 : stored_error;
  assign strobe_hit = strobe_valid_q2 && (bypass ? bypass_hit : stored_valid && stored_hit);
  assign strobe_stale = strobe_valid_q2
      && (bypass ? bypass_stale : stored_valid && stored_stale);

  // STATE UPDATE
  for (genvar c = 0; c < NumCarriers; c++) begin : g_carrier
    logic est_here;
    logic strobe_here;

    assign est_here    = est_keep && (est_carrier_q2 == CarrierW'(c));
    assign strobe_here = strobe_valid_q2 && (strobe_carrier_q2 == CarrierW'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seen_q[c]       <= 1'b0;
        pend_valid_q[c] <= 1'b0;
      end else if (clear) begin
        seen_q[c]       <= 1'b0;
        pend_valid_q[c] <= 1'b0;
      end else if (strobe_here) begin
        seen_q[c]       <= 1'b1;
        pend_valid_q[c] <= held_valid && !strobe_hit && !strobe_stale;
      end else if (est_here) begin
        pend_valid_q[c] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (strobe_here) begin
        last_q[c]        <= strobe_index_q2;
        pend_target_q[c] <= held_target;
        pend_error_q[c]  <= held_error;
      end else if (est_here) begin
        pend_target_q[c] <= est_target_q2;
        pend_error_q[c]  <= est_error_q2;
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
      apply_error    <= held_error;
    end
  end

  // LATE PULSES
  // Up to two estimates can be dropped in one cycle. They are counted a cycle
  // later and paid out one pulse a cycle.
  logic [      1:0] dropped_q;
  logic [OwedW-1:0] owed_q;
  logic             owed_pay;

  assign owed_pay = (owed_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= '0;
    end else if (clear) begin
      dropped_q <= '0;
    end else begin
      dropped_q <= 2'(est_late) + 2'(est_replace) + 2'(strobe_stale);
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
