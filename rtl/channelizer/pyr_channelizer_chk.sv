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
    input logic                  chan_ant_ready,
    input logic [TimestampW-1:0] chan_sched_input_count,
    input logic                  chan_nco_valid
);

  logic ant_fire;

  assign ant_fire = (&ant_chan_valid) && chan_ant_ready;

  // INPUT HANDSHAKE
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !chan_ant_ready)
  else $error("antenna ready high in reset");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(chan_ant_ready))
  else $error("antenna ready unknown");

  a_ready_low_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_dp_drain || regs_dp_clear |-> !chan_ant_ready)
  else $error("antenna ready high during drain or clear");

  // INPUT COUNT
  a_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      !regs_dp_clear |=> chan_sched_input_count == $past(
      chan_sched_input_count
  ) + TimestampW'($past(
      ant_fire
  )))
  else $error("input count does not follow accepted samples");

  a_count_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) regs_dp_clear |=> chan_sched_input_count == '0)
  else $error("input count not cleared by the soft reset");

  // OUTPUT
  a_output_quiet_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) regs_dp_clear |=> !chan_nco_valid)
  else $error("carrier word after the soft reset");

  c_fire_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) ant_fire ##1 ant_fire);

  c_wait_for_antenna :
  cover property (@(posedge clk) disable iff (!rst_n) chan_ant_ready && |ant_chan_valid && !(&ant_chan_valid));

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
    .chan_sched_input_count(chan_sched_input_count),
    .chan_nco_valid        (chan_nco_valid)
);
