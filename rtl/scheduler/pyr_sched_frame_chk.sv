// Bound assertions for the frame model: commits, window order and strobes.
module pyr_sched_frame_chk
  import pyr_pkg::*;
  import pyr_sched_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                regs_dp_clear,
    input logic                                valid_s5,
    input logic              [   CarrierW-1:0] carrier_s5,
    input logic                                take,
    input logic                                pending,
    input logic                                decided_x,
    input word_points_t                        points,
    input strobe_set_t                         strobe,
    input logic                                open,
    input logic              [      SlotW-1:0] slot_after,
    input logic              [     FrameW-1:0] open_frame,
    input logic                                idle_take,
    input logic              [   CarrierW-1:0] idle_carrier,
    input carrier_settings_t [NumCarriers-1:0] regs_sched_active,
    input logic              [NumCarriers-1:0] regs_sched_commit_pending
);

  // COMMITS
  a_take_pending :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) take |-> pending)
  else $error("pyr_sched_frame: commit taken without a request");

  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) take |-> !decided_x)
  else $error("pyr_sched_frame: second commit decision in one frame");

  a_idle_take :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   idle_take |-> !take && !regs_sched_active[idle_carrier].enable
                   && regs_sched_commit_pending[idle_carrier])
  else $error("pyr_sched_frame: commit taken at once for an enabled carrier");

  c_commit_take :
  cover property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) take);

  // STROBES
  a_one_point :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) valid_s5 |-> $onehot0(
      {points.chan.hit, points.nco.hit, points.resamp.hit}
  ))
  else $error("pyr_sched_frame: two strobe points in one word");

  // Once a carrier has decided, no strobe of a kind is sent twice in a row for one (frame, slot).
  logic          [NumStrobes-1:0]                   strobe_seen_q [NumCarriers];
  logic          [NumStrobes-1:0][FrameW+SlotW-1:0] strobe_last_q [NumCarriers];
  strobe_event_t                                    strobe_of     [ NumStrobes];
  logic          [NumStrobes-1:0]                   strobe_repeat;

  always_comb begin
    strobe_of[0] = strobe.chan;
    strobe_of[1] = strobe.nco;
    strobe_of[2] = strobe.resamp;
    for (int unsigned k = 0; k < NumStrobes; k++) begin
      strobe_repeat[k] = valid_s5 && strobe_of[k].valid && strobe_seen_q[carrier_s5][k]
                       && (strobe_last_q[carrier_s5][k] == {strobe_of[k].frame, strobe_of[k].slot});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < NumCarriers; c++) begin
        strobe_seen_q[c] <= '0;
      end
    end else if (regs_dp_clear) begin
      for (int unsigned c = 0; c < NumCarriers; c++) begin
        strobe_seen_q[c] <= '0;
      end
    end else if (valid_s5) begin
      for (int unsigned k = 0; k < NumStrobes; k++) begin
        if (strobe_of[k].valid) begin
          strobe_seen_q[carrier_s5][k] <= 1'b1;
          strobe_last_q[carrier_s5][k] <= {strobe_of[k].frame, strobe_of[k].slot};
        end
      end
    end
  end

  a_strobe_once :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) strobe_repeat == '0)
  else $error("pyr_sched_frame: strobe repeated for one (frame, slot)");

  // WINDOW ORDER
  // Windows of a carrier open in slot order and never twice for one (frame, slot).
  logic [  FrameW-1:0] last_frame_q[NumCarriers];
  logic [   SlotW-1:0] last_slot_q [NumCarriers];
  logic [NumCarriers-1:0] seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else if (regs_dp_clear) begin
      seen_q <= '0;
    end else if (open) begin
      seen_q[carrier_s5]       <= 1'b1;
      last_frame_q[carrier_s5] <= open_frame;
      last_slot_q[carrier_s5]  <= slot_after;
    end
  end

  a_next_slot :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   open && seen_q[carrier_s5] && (slot_after != '0)
                   |-> (slot_after == last_slot_q[carrier_s5] + 1'b1)
                   && (open_frame == last_frame_q[carrier_s5]))
  else $error("pyr_sched_frame: window opened out of slot order");

  a_never_twice :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   open && seen_q[carrier_s5]
                   |-> !((open_frame == last_frame_q[carrier_s5])
                         && (slot_after == last_slot_q[carrier_s5])))
  else $error("pyr_sched_frame: (frame, slot) opened twice");

  logic unused_points;
  assign unused_points = ^{points.decision, points.decision_zone, points.wrap, points.word_slot,
                           points.window, points.window_zone, points.chan_zone, points.nco_zone,
                           points.resamp_zone};

endmodule

bind pyr_sched_frame pyr_sched_frame_chk u_sched_frame_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .regs_dp_clear            (regs_dp_clear),
    .valid_s5                 (valid_s5),
    .carrier_s5               (carrier_s5),
    .take                     (take),
    .pending                  (pending),
    .decided_x                (decided_x),
    .points                   (points),
    .strobe                   (strobe),
    .open                     (open),
    .slot_after               (slot_after),
    .open_frame               (open_frame),
    .idle_take                (idle_take),
    .idle_carrier             (idle_carrier),
    .regs_sched_active        (regs_sched_active),
    .regs_sched_commit_pending(regs_sched_commit_pending)
);
