// Checker for the channelizer reorder buffer and carrier word output.
module pyr_chan_reorder_chk
  import pyr_pkg::*;
  import pyr_chan_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            regs_dp_clear,
    input logic                            fft_reorder_valid,
    input logic                            sched_chan_strobe_valid,
    input logic          [   CarrierW-1:0] strobe_carrier,
    input logic                            strobe_boundary,
    input logic          [            1:0] ready_q,
    input logic                            wr_buf_q,
    input logic                            rd_buf_q,
    input logic                            scan_active_q,
    input logic          [   CarrierW-1:0] scan_carrier_q,
    input logic          [NumCarriers-1:0] enable_q,
    input logic          [NumCarriers-1:0] follow_q,
    input logic          [NumCarriers-1:0] hold_q,
    input logic          [       BinW-1:0] bin_q                  [NumCarriers],
    input logic                            rd_en,
    input logic          [         BinW:0] rd_addr,
    input logic          [         BinW:0] wr_addr,
    input bin_iq_t       [     NumAnt-1:0] lane_rd_data,
    input logic                            chan_nco_valid,
    input carrier_word_t                   chan_nco_word
);

  localparam int unsigned WordDelay = 5;

  // BUFFERS
  a_ready_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ready_q <= 2'd2)
  else $error("more than two frames waiting in the reorder buffer");

  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) fft_reorder_valid |-> ready_q != 2'd2)
  else $error("FFT output written over a frame not yet read");

  a_buffers_apart :
  assert property (@(posedge clk) disable iff (!rst_n) ready_q == 2'd1 |-> wr_buf_q != rd_buf_q)
  else $error("writer and reader on the same buffer");

  // BUFFER CONTROLS AND READ DATA
  // Every carrier is read in every frame, but only a carrier in use can bring its words into
  // a window: one enabled, or disabled and still feeding the window of its last slot. Bins of
  // the others are unknown while the prototype is undefined, so their data is not checked.
  // Enables and addresses must be known in every cycle.
  logic [    NumCarriers-1:0] in_use;
  logic [(1 << CarrierW)-1:0] in_use_view;
  logic                       scan_in_use;

  assign in_use      = enable_q | ~follow_q;
  assign in_use_view = (1 << CarrierW)'(in_use);
  assign scan_in_use = in_use_view[scan_carrier_q];

  a_buffer_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {fft_reorder_valid, rd_en, wr_buf_q, rd_buf_q}
  ))
  else $error("unknown reorder buffer enable or buffer select");

  a_buffer_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({wr_addr, rd_addr}))
  else $error("unknown reorder buffer address");

  a_in_use_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({enable_q, follow_q, hold_q}))
  else $error("unknown carrier enable in the reorder buffer");

  // HELD BIN AFTER A DISABLE
  logic [NumCarriers-1:0][BinW-1:0] bin_held;

  for (genvar carrier = 0; carrier < NumCarriers; carrier++) begin : g_hold
    assign bin_held[carrier] = bin_q[carrier];

    a_hold_not_following :
    assert property (@(posedge clk) disable iff (!rst_n) hold_q[carrier] |-> !follow_q[carrier])
    else $error("carrier %0d follows its bin setting while holding the old bin", carrier);

    a_bin_held :
    assert property (@(posedge clk) disable iff (!rst_n) hold_q[carrier] && $past(
        hold_q[carrier]
    ) |-> bin_held[carrier] == $past(
        bin_held[carrier]
    ))
    else $error("carrier %0d changed its bin while its last window was open", carrier);
  end

  c_hold_release :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(|hold_q));

  a_buffer_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rd_en && scan_in_use
  ) |-> !$isunknown(
      lane_rd_data
  ))
  else $error("unknown bin read for carrier %0d", $past(scan_carrier_q));

  // SCAN ORDER
  a_scan_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) scan_active_q && $past(
      scan_active_q
  ) |-> scan_carrier_q == $past(
      scan_carrier_q
  ) + 1'b1)
  else $error("carrier scan skipped or repeated a carrier");

  a_scan_range :
  assert property (@(posedge clk) disable iff (!rst_n) scan_carrier_q < CarrierW'(NumCarriers))
  else $error("carrier scan past the last carrier");

  a_read_in_scan :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> scan_active_q)
  else $error("buffer read outside a scan");

  // OUTPUT
  a_word_from_read :
  assert property (@(posedge clk) disable iff (!rst_n) chan_nco_valid |-> $past(
      rd_en, WordDelay
  ) && chan_nco_word.carrier == $past(
      scan_carrier_q, WordDelay
  ))
  else $error("carrier word without its read five cycles before");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(chan_nco_valid))
  else $error("unknown carrier word valid");

  a_word_carrier_known :
  assert property (@(posedge clk) disable iff (!rst_n) chan_nco_valid |-> !$isunknown(
      chan_nco_word.carrier
  ))
  else $error("unknown carrier number in a carrier word");

  a_word_known :
  assert property (@(posedge clk) disable iff (!rst_n) chan_nco_valid && $past(
      rd_en && scan_in_use, WordDelay
  ) |-> !$isunknown(
      chan_nco_word
  ))
  else $error("unknown carrier word");

  for (genvar ant = NumAnt; ant < MaxAnt; ant++) begin : g_absent
    a_absent_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        chan_nco_valid |-> chan_nco_word.sample[ant] == '0)
    else $error("antenna %0d of a one-antenna build is not zero", ant);
  end

  // STROBES
  a_strobe_carrier :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_chan_strobe_valid |-> strobe_carrier < CarrierW'(NumCarriers))
  else $error("guard strobe for carrier %0d", strobe_carrier);

  c_clipped :
  cover property (@(posedge clk) disable iff (!rst_n) chan_nco_valid && chan_nco_word.clipped);

  c_two_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) ready_q == 2'd2);

  c_boundary :
  cover property (@(posedge clk) disable iff (!rst_n) sched_chan_strobe_valid && strobe_boundary);

endmodule

bind pyr_chan_reorder pyr_chan_reorder_chk #(
    .NumAnt(NumAnt)
) u_pyr_chan_reorder_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .regs_dp_clear          (regs_dp_clear),
    .fft_reorder_valid      (fft_reorder_valid),
    .sched_chan_strobe_valid(sched_chan_strobe_valid),
    .strobe_carrier         (sched_chan_strobe.carrier),
    .strobe_boundary        (sched_chan_strobe.boundary),
    .ready_q                (ready_q),
    .wr_buf_q               (wr_buf_q),
    .rd_buf_q               (rd_buf_q),
    .scan_active_q          (scan_active_q),
    .scan_carrier_q         (scan_carrier_q),
    .enable_q               (enable_q),
    .follow_q               (follow_q),
    .hold_q                 (hold_q),
    .bin_q                  (bin_q),
    .rd_en                  (rd_en),
    .rd_addr                (rd_addr),
    .wr_addr                (wr_addr),
    .lane_rd_data           (lane_rd_data),
    .chan_nco_valid         (chan_nco_valid),
    .chan_nco_word          (chan_nco_word)
);
