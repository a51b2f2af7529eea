`timescale 1ns / 1ps

module tb_nco #(
    parameter int unsigned NumAnt = 4
);
  import pyr_pkg::*;

  localparam real TwoPi = 6.283185307179586;
  localparam real PhaseTolerance = 3.0e-3;  // rad, see the unit document
  localparam int unsigned MaxArgs = 10;
  localparam int unsigned MaxReports = 20;
  localparam int Latency = 8;  // cycles from a word to its output

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                                          rst_n;
  logic                                          regs_dp_clear;
  carrier_settings_t [NumCarriers-1:0]           regs_nco_settings;
  logic                                          chan_nco_valid;
  carrier_word_t                                 chan_nco_word;
  logic                                          sched_nco_strobe_valid;
  guard_strobe_t                                 sched_nco_strobe;
  logic                                          est_nco_freq_valid;
  freq_estimate_t                                est_nco_freq;
  logic                                          nco_resamp_valid;
  carrier_word_t                                 nco_resamp_word;
  logic              [NumCarriers-1:0][NcoW-1:0] nco_freq_now;
  logic                                          nco_regs_late;

  pyr_nco #(
      .NumAnt(NumAnt)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_dp_clear         (regs_dp_clear),
      .regs_nco_settings     (regs_nco_settings),
      .chan_nco_valid        (chan_nco_valid),
      .chan_nco_word         (chan_nco_word),
      .sched_nco_strobe_valid(sched_nco_strobe_valid),
      .sched_nco_strobe      (sched_nco_strobe),
      .est_nco_freq_valid    (est_nco_freq_valid),
      .est_nco_freq          (est_nco_freq),
      .nco_resamp_valid      (nco_resamp_valid),
      .nco_resamp_word       (nco_resamp_word),
      .nco_freq_now          (nco_freq_now),
      .nco_regs_late         (nco_regs_late)
  );

  // STIMULUS AND EXPECTED RESULTS
  typedef struct {
    longint cycle;
    string  kind;
    longint arg[MaxArgs];
  } event_t;

  typedef struct {
    longint               cycle;
    int                   carrier;
    int                   clipped;
    int sample[2*MaxAnt];
  } expect_t;

  event_t events[$];
  expect_t expects[$];
  longint tone_word[int];

  function automatic int arg_count(input string kind);
    case (kind)
      "W": return 10;
      "S": return 5;
      "E": return 4;
      "P": return 8;
      "F": return 2;
      "K": return 4;
      "L": return 1;
      "R": return 1;
      default: return 0;
    endcase
  endfunction

  task automatic load(input string casedir);
    int fd;
    int n;
    event_t ev;
    expect_t ex;
    longint carrier;
    longint word;
    fd = $fopen({casedir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_nco: no stim.txt in %s", casedir);
    while ($fscanf(
        fd, "%d %s", ev.cycle, ev.kind
    ) == 2) begin
      for (int k = 0; k < arg_count(ev.kind); k++) begin
        n = $fscanf(fd, "%d", ev.arg[k]);
      end
      events.push_back(ev);
    end
    $fclose(fd);
    fd = $fopen({casedir, "/expect.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_nco: no expect.txt in %s", casedir);
    while ($fscanf(
        fd, "%d %d %d", ex.cycle, ex.carrier, ex.clipped
    ) == 3) begin
      for (int k = 0; k < 2 * MaxAnt; k++) begin
        n = $fscanf(fd, "%d", ex.sample[k]);
      end
      expects.push_back(ex);
    end
    $fclose(fd);
    fd = $fopen({casedir, "/tones.txt"}, "r");
    if (fd != 0) begin
      while ($fscanf(
          fd, "%d %d", carrier, word
      ) == 2) begin
        tone_word[int'(carrier)] = word;
      end
      $fclose(fd);
    end
  endtask

  // CHECK COUNTING
  int checks = 0;
  int errors = 0;
  int late_count = 0;
  int clear_left = 0;
  int reset_left = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= MaxReports) $error("%s", message);
  endtask

  // TONE TRACKING
  // The phase step between two outputs of a tone carrier must equal the tone less
  // the word in force for the earlier word, whatever the loop did in between.
  longint tone_used      [NumCarriers] [$];
  bit     tone_prev_valid[NumCarriers];
  real    tone_prev_phase[NumCarriers];
  longint tone_prev_word [NumCarriers];

  function automatic real wrap_phase(input real x);
    real y;
    y = x;
    while (y > TwoPi / 2.0) y -= TwoPi;
    while (y <= -TwoPi / 2.0) y += TwoPi;
    return y;
  endfunction

  function automatic longint signed32(input longint x);
    longint y;
    y = x & 64'hFFFF_FFFF;
    return (y >= 64'h8000_0000) ? y - 64'h1_0000_0000 : y;
  endfunction

  task automatic forget_tones();
    for (int c = 0; c < NumCarriers; c++) begin
      tone_used[c].delete();
      tone_prev_valid[c] = 1'b0;
    end
  endtask

  task automatic tone_output(input int carrier);
    real    phase;
    real    step;
    real    expected;
    longint used;
    if (tone_used[carrier].size() == 0) begin
      fail($sformatf("tone carrier %0d output without a recorded input", carrier));
      return;
    end
    used  = tone_used[carrier].pop_front();
    phase = $atan2(real'(nco_resamp_word.sample[0].q), real'(nco_resamp_word.sample[0].i));
    if (tone_prev_valid[carrier]) begin
      step = wrap_phase(phase - tone_prev_phase[carrier]);
      expected = TwoPi * real'(signed32(tone_word[carrier] - tone_prev_word[carrier])) /
          4294967296.0;
      checks++;
      if (wrap_phase(
              step - expected
          ) > PhaseTolerance || wrap_phase(
              step - expected
          ) < -PhaseTolerance) begin
        fail($sformatf("carrier %0d phase step %f rad, expected %f rad", carrier, step, expected));
      end
    end
    tone_prev_valid[carrier] = 1'b1;
    tone_prev_phase[carrier] = phase;
    tone_prev_word[carrier]  = used;
  endtask

  // OUTPUT MONITOR
  task automatic observe(input longint cycle);
    expect_t ex;
    if (nco_regs_late) late_count++;
    if (expects.size() != 0 && expects[0].cycle < cycle) begin
      fail($sformatf(
           "cycle %0d: missing output of carrier %0d due in cycle %0d",
           cycle,
           expects[0].carrier,
           expects[0].cycle
           ));
      void'(expects.pop_front());
    end
    if (!nco_resamp_valid) return;
    if (expects.size() == 0 || expects[0].cycle != cycle) begin
      fail($sformatf("cycle %0d: unexpected output of carrier %0d", cycle, nco_resamp_word.carrier
           ));
      return;
    end
    ex = expects.pop_front();
    checks++;
    // The frame tag passes with the word, here the low bits of its input cycle.
    if (nco_resamp_word.frame_tag != FrameTagW'(cycle - Latency)) begin
      fail($sformatf(
           "cycle %0d: carrier %0d frame tag %0d, expected %0d",
           cycle,
           nco_resamp_word.carrier,
           nco_resamp_word.frame_tag,
           FrameTagW'(cycle - Latency)
           ));
    end
    if (int'(nco_resamp_word.carrier) != ex.carrier || int'(nco_resamp_word.clipped) != ex.clipped)
    begin
      fail($sformatf(
           "cycle %0d: carrier %0d clip %0d, expected carrier %0d clip %0d",
           cycle,
           nco_resamp_word.carrier,
           nco_resamp_word.clipped,
           ex.carrier,
           ex.clipped
           ));
    end
    for (int a = 0; a < MaxAnt; a++) begin
      if (int'(nco_resamp_word.sample[a].i) != ex.sample[2*a]
          || int'(nco_resamp_word.sample[a].q) != ex.sample[2*a+1]) begin
        fail($sformatf(
             "cycle %0d carrier %0d antenna %0d: (%0d, %0d), expected (%0d, %0d)",
             cycle,
             ex.carrier,
             a,
             int'(nco_resamp_word.sample[a].i),
             int'(nco_resamp_word.sample[a].q),
             ex.sample[2*a],
             ex.sample[2*a+1]
             ));
      end
    end
    if (tone_word.exists(ex.carrier)) tone_output(ex.carrier);
  endtask

  // DRIVER
  task automatic apply(input event_t ev, input longint cycle, output bit done);
    int     c;
    longint residual;
    done = 1'b0;
    c = int'(ev.arg[0]);
    case (ev.kind)
      "R": begin
        rst_n = 1'b0;
        reset_left = int'(ev.arg[0]);
        forget_tones();
      end
      "C": begin
        regs_dp_clear = 1'b1;
        clear_left = 2;
        forget_tones();
      end
      "P": begin
        regs_nco_settings[c].nco_freq = NcoW'(ev.arg[1]);
        regs_nco_settings[c].loop_kp_shift = 4'(ev.arg[2]);
        regs_nco_settings[c].loop_ki_shift = 4'(ev.arg[3]);
        regs_nco_settings[c].loop_acq_kp_shift = 4'(ev.arg[4]);
        regs_nco_settings[c].loop_acq_count = 7'(ev.arg[5]);
        regs_nco_settings[c].bin = BinW'(ev.arg[6]);
        regs_nco_settings[c].enable = ev.arg[7][0];
      end
      "W": begin
        chan_nco_valid = 1'b1;
        chan_nco_word.frame_tag = FrameTagW'(cycle);
        chan_nco_word.carrier = CarrierW'(ev.arg[0]);
        chan_nco_word.clipped = ev.arg[1][0];
        for (int a = 0; a < MaxAnt; a++) begin
          chan_nco_word.sample[a].i = IqW'(ev.arg[2+2*a]);
          chan_nco_word.sample[a].q = IqW'(ev.arg[3+2*a]);
        end
        if (tone_word.exists(c) && rst_n && !regs_dp_clear) begin
          tone_used[c].push_back(longint'(nco_freq_now[c]));
        end
      end
      "S": begin
        sched_nco_strobe_valid = 1'b1;
        sched_nco_strobe.carrier = CarrierW'(ev.arg[0]);
        sched_nco_strobe.frame = FrameW'(ev.arg[1]);
        sched_nco_strobe.slot = SlotW'(ev.arg[2]);
        sched_nco_strobe.gain = GainW'(ev.arg[3]);
        sched_nco_strobe.boundary = ev.arg[4][0];
      end
      "E": begin
        est_nco_freq_valid = 1'b1;
        est_nco_freq.carrier = CarrierW'(ev.arg[0]);
        est_nco_freq.frame = FrameW'(ev.arg[1]);
        est_nco_freq.slot = SlotW'(ev.arg[2]);
        est_nco_freq.error = NcoW'(ev.arg[3]);
      end
      "F": begin
        checks++;
        if (longint'(nco_freq_now[c]) != ev.arg[1]) begin
          fail($sformatf(
               "cycle %0d: carrier %0d word in force %0d, expected %0d",
               cycle,
               c,
               nco_freq_now[c],
               ev.arg[1]
               ));
        end
      end
      "K": begin
        checks++;
        residual = signed32(ev.arg[1] - longint'(nco_freq_now[c]));
        if (residual > ev.arg[2] || residual < -ev.arg[2] || residual != ev.arg[3]) begin
          fail($sformatf(
               "cycle %0d: carrier %0d residual %0d, limit %0d, model %0d",
               cycle,
               c,
               residual,
               ev.arg[2],
               ev.arg[3]
               ));
        end
      end
      "L": begin
        checks++;
        if (late_count != int'(ev.arg[0])) begin
          fail($sformatf("cycle %0d: %0d late pulses, expected %0d", cycle, late_count, ev.arg[0]));
        end
      end
      "X": done = 1'b1;
      default: $fatal(1, "tb_nco: unknown event %s", ev.kind);
    endcase
  endtask

  // MAIN
  initial begin
    string  casedir;
    longint cycle;
    bit     done;
    if (!$value$plusargs("casedir=%s", casedir)) casedir = ".";
    load(casedir);
    $display("tb_nco: %0d antennas, %0d events, %0d expected words", NumAnt, events.size(),
             expects.size());

    // The reset edge comes before the first clock edge, so every flop starts reset.
    rst_n = 1'b1;
    regs_dp_clear = 1'b0;
    regs_nco_settings = '0;
    chan_nco_valid = 1'b0;
    chan_nco_word = '0;
    sched_nco_strobe_valid = 1'b0;
    sched_nco_strobe = '0;
    est_nco_freq_valid = 1'b0;
    est_nco_freq = '0;
    forget_tones();
    #0.25 rst_n = 1'b0;

    cycle = 0;
    done  = 1'b0;
    while (!done) begin
      @(negedge clk);
      cycle++;
      observe(cycle);

      chan_nco_valid = 1'b0;
      sched_nco_strobe_valid = 1'b0;
      est_nco_freq_valid = 1'b0;
      if (cycle == 2) rst_n = 1'b1;
      if (clear_left > 0) begin
        clear_left--;
        regs_dp_clear = (clear_left > 0);
      end
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) rst_n = 1'b1;
      end

      while (events.size() != 0 && events[0].cycle == cycle) begin
        apply(events.pop_front(), cycle, done);
      end
      if (events.size() != 0 && events[0].cycle < cycle) begin
        $fatal(1, "tb_nco: event for cycle %0d is out of order", events[0].cycle);
      end
    end

    repeat (12) begin
      @(negedge clk);
      cycle++;
      observe(cycle);
    end
    if (expects.size() != 0) fail($sformatf("%0d expected words never came", expects.size()));
    if (checks == 0) fail("no checks were made");
    if (errors != 0) $fatal(1, "tb_nco: %0d errors in %0d checks", errors, checks);
    $display("TEST PASSED %0d checks, %0d late pulses", checks, late_count);
    $finish;
  end

endmodule
