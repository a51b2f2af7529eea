// Checker for the channelizer ports.
module pyr_channelizer_chk
  import pyr_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  regs_dp_clear,
    input logic                  regs_dp_drain,
    input logic [    NumAnt-1:0] ant_chan_valid,
    input logic [    NumAnt-1:0] chan_ant_ready,
    input logic [    NumAnt-1:0] chan_regs_ant_full,
    input logic                  chan_regs_join_idle,
    input logic                  join_fire,
    input logic                  chan_nco_valid,
    input logic [ FrameTagW-1:0] chan_nco_frame_tag,
    input logic [BankFrameW-1:0] chan_sched_frame_count
);

  // INPUT HANDSHAKE
  // Sampling the reset as data is intended here.
  /* verilator lint_off SYNCASYNCNET */
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> chan_ant_ready == '0)
  else $error("antenna ready high in reset");
  /* verilator lint_on SYNCASYNCNET */

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {chan_ant_ready, chan_regs_ant_full}
  ))
  else $error("antenna ready or full flag unknown");

  a_ready_low_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_dp_drain || regs_dp_clear |-> chan_ant_ready == '0)
  else $error("antenna ready high during drain or clear");

  a_full_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (chan_ant_ready & chan_regs_ant_full) == '0)
  else $error("antenna ready high with its FIFO full");

  // BANK FRAMES
  // The count steps when the last carrier of a scan is read, five cycles before its
  // word leaves, so a word's tag is the count or the count less one.
  a_frame_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n) !regs_dp_clear |=>
      chan_sched_frame_count == $past(
      chan_sched_frame_count
  ) || chan_sched_frame_count == $past(
      chan_sched_frame_count
  ) + 1'b1)
  else $error("bank frame count jumps");

  a_frame_count_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) regs_dp_clear |=> chan_sched_frame_count == '0)
  else $error("bank frame count not cleared by the soft reset");

  a_frame_tag :
  assert property (@(posedge clk) disable iff (!rst_n) chan_nco_valid |->
      chan_nco_frame_tag == chan_sched_frame_count[FrameTagW-1:0]
      || chan_nco_frame_tag == chan_sched_frame_count[FrameTagW-1:0] - 1'b1)
  else $error("word of a frame other than the one scanned");

  // SOFT RESET
  a_idle_held_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_dp_drain && chan_regs_join_idle |=> chan_regs_join_idle || !regs_dp_drain)
  else $error("antenna join busy again during the soft reset");

  a_no_join_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) regs_dp_clear |-> !join_fire)
  else $error("sample joined during the clear");

  a_join_idle_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) regs_dp_clear |-> chan_regs_join_idle)
  else $error("clear with a complete set of samples in the antenna FIFOs");

  // OUTPUT
  a_output_quiet_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) regs_dp_clear |=> !chan_nco_valid)
  else $error("carrier word after the soft reset");

  // COVERAGE
  logic [NumAnt-1:0] ant_fire;

  assign ant_fire = ant_chan_valid & chan_ant_ready;

  c_fire_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) ant_fire == '1 ##1 ant_fire == '1);

  c_wait_for_antenna :
  cover property (@(posedge clk) disable iff (!rst_n) ant_fire != '0 && ant_chan_valid != '1);

  c_join_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) join_fire ##4 join_fire);

  c_ready_split :
  cover property (@(posedge clk) disable iff (!rst_n) chan_ant_ready != '0 && chan_ant_ready != '1);

  c_join_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n) regs_dp_drain && join_fire);

  c_valid_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
      !regs_dp_drain && (ant_chan_valid & ~chan_ant_ready) != '0);

endmodule

bind pyr_channelizer pyr_channelizer_chk #(
    .NumAnt(NumAnt)
) u_pyr_channelizer_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .regs_dp_clear         (regs_dp_clear),
    .regs_dp_drain         (regs_dp_drain),
    .ant_chan_valid        (ant_chan_valid),
    .chan_ant_ready        (chan_ant_ready),
    .chan_regs_ant_full    (chan_regs_ant_full),
    .chan_regs_join_idle   (chan_regs_join_idle),
    .join_fire             (join_fire),
    .chan_nco_valid        (chan_nco_valid),
    .chan_nco_frame_tag    (chan_nco_word.frame_tag),
    .chan_sched_frame_count(chan_sched_frame_count)
);
