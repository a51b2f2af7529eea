// Checker for pyr_nco.
module pyr_nco_chk
  import pyr_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       regs_dp_clear,
    input logic                                       chan_nco_valid,
    input carrier_word_t                              chan_nco_word,
    input logic                                       sched_nco_strobe_valid,
    input guard_strobe_t                              sched_nco_strobe,
    input logic                                       est_nco_freq_valid,
    input freq_estimate_t                             est_nco_freq,
    input logic                                       nco_resamp_valid,
    input carrier_word_t                              nco_resamp_word,
    input logic                                       nco_regs_late,
    input logic           [NumCarriers-1:0][NcoW-1:0] nco_freq_now
);

  localparam int unsigned Latency = 8;
  localparam int unsigned StrobeToWord = 6;  // cycles before a new word in force is read
  localparam int unsigned StrobeSpacing = 4;  // loop read-modify-write depth

  // INPUT RANGES
  a_word_carrier :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chan_nco_valid |-> chan_nco_word.carrier < CarrierW'(NumCarriers))
  else $error("pyr_nco: input word for carrier %0d", chan_nco_word.carrier);

  a_strobe_carrier :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sched_nco_strobe_valid |-> sched_nco_strobe.carrier < CarrierW'(NumCarriers))
  else $error("pyr_nco: strobe for carrier %0d", sched_nco_strobe.carrier);

  a_estimate_carrier :
  assert property (@(posedge clk) disable iff (!rst_n)
                   est_nco_freq_valid |-> est_nco_freq.carrier < CarrierW'(NumCarriers))
  else $error("pyr_nco: estimate for carrier %0d", est_nco_freq.carrier);

  if (NumAnt < MaxAnt) begin : g_absent
    a_absent_input_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
                     chan_nco_valid |-> chan_nco_word.sample[MaxAnt-1:NumAnt] == '0)
    else $error("pyr_nco: input sample on an antenna the build does not have");

    a_absent_output_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
                     nco_resamp_valid |-> nco_resamp_word.sample[MaxAnt-1:NumAnt] == '0)
    else $error("pyr_nco: output sample on an antenna the build does not have");
  end

  // STROBE SPACING
  // A strobe takes effect for words that enter StrobeToWord cycles later, and the
  // loop update of one carrier must finish before its next strobe.
  localparam int unsigned History = StrobeToWord + 1;

  logic [History-1:0]               strobe_recent_q;
  logic [History-1:0][CarrierW-1:0] strobe_recent_carrier_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_recent_q <= '0;
    end else begin
      strobe_recent_q <= {strobe_recent_q[History-2:0], sched_nco_strobe_valid};
    end
  end

  always_ff @(posedge clk) begin
    strobe_recent_carrier_q[0] <= sched_nco_strobe.carrier;
    for (int unsigned k = 1; k < History; k++) begin
      strobe_recent_carrier_q[k] <= strobe_recent_carrier_q[k-1];
    end
  end

  logic word_near_strobe;
  logic strobe_near_strobe;

  always_comb begin
    word_near_strobe = chan_nco_valid && sched_nco_strobe_valid
        && chan_nco_word.carrier == sched_nco_strobe.carrier;
    strobe_near_strobe = 1'b0;
    for (int unsigned k = 0; k < StrobeToWord - 1; k++) begin
      if (strobe_recent_q[k] && strobe_recent_carrier_q[k] == chan_nco_word.carrier
          && chan_nco_valid) begin
        word_near_strobe = 1'b1;
      end
    end
    for (int unsigned k = 0; k < StrobeSpacing - 1; k++) begin
      if (strobe_recent_q[k] && strobe_recent_carrier_q[k] == sched_nco_strobe.carrier
          && sched_nco_strobe_valid) begin
        strobe_near_strobe = 1'b1;
      end
    end
  end

  a_word_after_strobe :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) !word_near_strobe)
  else
    $error(
        "pyr_nco: word of carrier %0d within %0d cycles of its strobe",
        chan_nco_word.carrier,
        StrobeToWord
    );

  a_strobe_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) !strobe_near_strobe)
  else
    $error(
        "pyr_nco: two strobes of carrier %0d within %0d cycles",
        sched_nco_strobe.carrier,
        StrobeSpacing
    );

  // WORD IN FORCE
  // The word of a carrier changes only StrobeToWord + 1 cycles after its strobe, or after a clear.
  logic clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= regs_dp_clear;
    end
  end

  for (genvar c = 0; c < NumCarriers; c++) begin : g_word
    logic strobe_due;

    assign strobe_due = strobe_recent_q[History-1]
        && strobe_recent_carrier_q[History-1] == CarrierW'(c);

    a_word_changes_at_strobe :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        nco_freq_now[c]
    ) |-> strobe_due || clear_q)
    else $error("pyr_nco: word in force of carrier %0d changed without its strobe", c);
  end

  // FIXED LATENCY
  logic [Latency-1:0]               in_valid_q;
  logic [Latency-1:0][CarrierW-1:0] in_carrier_q;
  logic [Latency-1:0]               in_clipped_q;
  logic [Latency-1:0]               in_known_q;
  logic [Latency-1:0]               clear_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q   <= '0;
      in_known_q   <= '0;
      clear_seen_q <= '1;
    end else begin
      in_valid_q   <= {in_valid_q[Latency-2:0], chan_nco_valid};
      in_known_q   <= {in_known_q[Latency-2:0], !$isunknown(chan_nco_word)};
      clear_seen_q <= {clear_seen_q[Latency-2:0], 1'b0} | {Latency{regs_dp_clear}};
    end
  end

  always_ff @(posedge clk) begin
    in_carrier_q[0] <= chan_nco_word.carrier;
    for (int unsigned k = 1; k < Latency; k++) begin
      in_carrier_q[k] <= in_carrier_q[k-1];
    end
    in_clipped_q <= {in_clipped_q[Latency-2:0], chan_nco_word.clipped};
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !clear_seen_q[Latency-1] && !regs_dp_clear
                   |-> nco_resamp_valid == in_valid_q[Latency-1])
  else $error("pyr_nco: output valid does not follow the input by %0d cycles", Latency);

  // The clip flag is compared with === because a carrier out of use may carry an unknown
  // word before the prototype is written. The flag must still come out exactly as it went in.
  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
                   nco_resamp_valid |-> nco_resamp_word.carrier == in_carrier_q[Latency-1]
                   && nco_resamp_word.clipped === in_clipped_q[Latency-1])
  else $error("pyr_nco: output carrier or clip flag does not match its input");

  // UNKNOWN DATA
  // A word that entered known must leave known, so a carrier in use, whose words the reorder
  // checker holds known, cannot pick up an unknown here.
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(nco_resamp_valid))
  else $error("pyr_nco: unknown output valid");

  a_carrier_known :
  assert property (@(posedge clk) disable iff (!rst_n) nco_resamp_valid |-> !$isunknown(
      nco_resamp_word.carrier
  ))
  else $error("pyr_nco: unknown carrier number on an output word");

  a_word_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   nco_resamp_valid && in_known_q[Latency-1] |-> !$isunknown(
      nco_resamp_word
  ))
  else
    $error(
        "pyr_nco: unknown output word of carrier %0d from a known input",
        $sampled(
            nco_resamp_word.carrier
        )
    );

  a_no_output_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) regs_dp_clear |=> !nco_resamp_valid)
  else $error("pyr_nco: output in the cycle after a clear");

  logic unused_fields;

  assign unused_fields = ^{chan_nco_word, sched_nco_strobe, est_nco_freq, nco_resamp_word};

  // RESET
  // Sampling the reset as data is intended here.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !nco_resamp_valid && !nco_regs_late)
  else $error("pyr_nco: output active in reset");
  /* verilator lint_on SYNCASYNCNET */

  // COVER
  c_late :
  cover property (@(posedge clk) disable iff (!rst_n) nco_regs_late);

endmodule

bind pyr_nco pyr_nco_chk #(
    .NumAnt(NumAnt)
) u_pyr_nco_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .regs_dp_clear         (regs_dp_clear),
    .chan_nco_valid        (chan_nco_valid),
    .chan_nco_word         (chan_nco_word),
    .sched_nco_strobe_valid(sched_nco_strobe_valid),
    .sched_nco_strobe      (sched_nco_strobe),
    .est_nco_freq_valid    (est_nco_freq_valid),
    .est_nco_freq          (est_nco_freq),
    .nco_resamp_valid      (nco_resamp_valid),
    .nco_resamp_word       (nco_resamp_word),
    .nco_regs_late         (nco_regs_late),
    .nco_freq_now          (nco_freq_now)
);
