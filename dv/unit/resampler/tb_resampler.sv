`timescale 1ns / 1ps

module tb_resampler #(
    parameter int unsigned NumAnt = 4
);
  import pyr_pkg::*;

  localparam real TwoPi = 6.283185307179586;
  localparam real OutputStep = 48.0 / 65.0;  // output spacing in input samples
  localparam real TimingTolerance = 3.0;  // 1/256 sample, see the unit document
  localparam int unsigned MaxArgs = 10;
  localparam int unsigned MaxReports = 20;
  localparam int unsigned Drain = 200;

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic             rst_n;
  logic             regs_dp_clear;
  global_config_t   regs_resamp_config;
  logic             nco_resamp_valid;
  carrier_word_t    nco_resamp_word;
  logic             sched_resamp_strobe_valid;
  guard_strobe_t    sched_resamp_strobe;
  logic             sync_resamp_timing_valid;
  timing_estimate_t sync_resamp_timing;
  logic             resamp_sched_valid;
  carrier_word_t    resamp_sched_word;
  logic             resamp_regs_late;

  pyr_resampler #(
      .NumAnt(NumAnt)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_dp_clear            (regs_dp_clear),
      .regs_resamp_config       (regs_resamp_config),
      .nco_resamp_valid         (nco_resamp_valid),
      .nco_resamp_word          (nco_resamp_word),
      .sched_resamp_strobe_valid(sched_resamp_strobe_valid),
      .sched_resamp_strobe      (sched_resamp_strobe),
      .sync_resamp_timing_valid (sync_resamp_timing_valid),
      .sync_resamp_timing       (sync_resamp_timing),
      .resamp_sched_valid       (resamp_sched_valid),
      .resamp_sched_word        (resamp_sched_word),
      .resamp_regs_late         (resamp_regs_late)
  );

  // STIMULUS AND EXPECTED RESULTS
  typedef struct {
    longint cycle;
    string  kind;
    longint arg[MaxArgs];
  } event_t;

  typedef struct {
    int segment;
    int carrier;
    int clipped;
    int sample[2*MaxAnt];
    int band;
    real ideal[2*MaxAnt];
    int frame_tag;
  } expect_t;

  event_t  events    [$];
  expect_t expects   [$];
  real     tone_freq [int];
  real     band_bound[int];

  function automatic int arg_count(input string kind);
    case (kind)
      "W": return 10;
      "S": return 5;
      "E": return 4;
      "G": return 3;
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
    int key;
    real value;
    fd = $fopen({casedir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_resampler: no stim.txt in %s", casedir);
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
    if (fd == 0) $fatal(1, "tb_resampler: no expect.txt in %s", casedir);
    while ($fscanf(
        fd, "%d %d %d", ex.segment, ex.carrier, ex.clipped
    ) == 3) begin
      for (int k = 0; k < 2 * MaxAnt; k++) n = $fscanf(fd, "%d", ex.sample[k]);
      n = $fscanf(fd, "%d", ex.band);
      for (int k = 0; k < 2 * MaxAnt; k++) n = $fscanf(fd, "%f", ex.ideal[k]);
      n = $fscanf(fd, "%d", ex.frame_tag);
      expects.push_back(ex);
    end
    $fclose(fd);
    fd = $fopen({casedir, "/tones.txt"}, "r");
    if (fd != 0) begin
      while ($fscanf(fd, "%d %f", key, value) == 2) tone_freq[key] = value;
      $fclose(fd);
    end
    fd = $fopen({casedir, "/bounds.txt"}, "r");
    if (fd != 0) begin
      while ($fscanf(fd, "%d %f", key, value) == 2) band_bound[key] = value;
      $fclose(fd);
    end
  endtask

  // CHECK COUNTING
  int checks = 0;
  int errors = 0;
  int late_count = 0;
  int segment = 0;
  int clear_left = 0;
  int reset_left = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= MaxReports) $error("%s", message);
  endtask

  // CONFIGURATION SEEN BY THE TIMING CHECKS
  function automatic real ramp_limit();
    return (regs_resamp_config.timing_ramp_max > 8'd64) ? 64.0
        : real'(regs_resamp_config.timing_ramp_max);
  endfunction

  function automatic int ramp_window();
    int room;
    room = 625 - int'(regs_resamp_config.guard_point);
    return (room < 0) ? 0 : room / 2;
  endfunction

  // PER-CARRIER COUNTS AND TIMING
  // A tone's phase gives each output's sampling instant. Steps between outputs may
  // differ from 48/65 input sample only inside the ramp window that follows a
  // strobe, and then by at most the ramp limit.
  int     inputs         [NumCarriers];
  int     outputs        [NumCarriers];
  bit     estimated      [NumCarriers];
  longint full_after     [NumCarriers];
  bit     armed          [NumCarriers];
  longint window_input   [NumCarriers];
  bit     window_pending [NumCarriers];
  int     steps_left     [NumCarriers];
  bit     started        [NumCarriers];
  real    phase_prev     [NumCarriers];
  real    phase_unwrap   [NumCarriers];
  real    time_first     [NumCarriers];
  int     step_count     [NumCarriers];
  real    shift          [NumCarriers];
  real    worst_step_in;
  real    worst_step_out;

  function automatic real wrap_phase(input real x);
    real y;
    y = x;
    while (y > TwoPi / 2.0) y -= TwoPi;
    while (y <= -TwoPi / 2.0) y += TwoPi;
    return y;
  endfunction

  task automatic restart_carriers();
    for (int c = 0; c < NumCarriers; c++) begin
      inputs[c] = 0;
      outputs[c] = 0;
      estimated[c] = 1'b0;
      full_after[c] = -1;
      armed[c] = 1'b0;
      window_pending[c] = 1'b0;
      steps_left[c] = 0;
      started[c] = 1'b0;
      shift[c] = 0.0;
    end
  endtask

  task automatic tone_output(input int c, input longint cycle);
    real phase;
    real instant;
    real step;
    real limit;
    bit  in_window;
    if (full_after[c] < 0 || cycle <= full_after[c]) return;
    phase = $atan2(real'(resamp_sched_word.sample[0].q), real'(resamp_sched_word.sample[0].i));
    if (!started[c]) begin
      started[c] = 1'b1;
      phase_unwrap[c] = phase;
      time_first[c] = phase / (TwoPi * tone_freq[c]);
      step_count[c] = 0;
      shift[c] = 0.0;
    end else begin
      phase_unwrap[c] += wrap_phase(phase - phase_prev[c]);
      step_count[c]++;
      instant = phase_unwrap[c] / (TwoPi * tone_freq[c]);
      step = ((instant - time_first[c]) - real'(step_count[c]) * OutputStep) / OutputStep * 256.0
          - shift[c];
      shift[c] += step;
      in_window = (steps_left[c] > 0);
      if (in_window) steps_left[c]--;
      limit = in_window ? ramp_limit() + TimingTolerance : TimingTolerance;
      checks++;
      if (step > limit || step < -limit) begin
        fail($sformatf(
             "cycle %0d carrier %0d: sampling step off by %f/256 sample, limit %f%s",
             cycle,
             c,
             step,
             limit,
             in_window ? " in the ramp window" : ""
             ));
      end
      if (in_window && (step > worst_step_in || -step > worst_step_in))
        worst_step_in = step < 0 ? -step : step;
      if (!in_window && (step > worst_step_out || -step > worst_step_out))
        worst_step_out = step < 0 ? -step : step;
    end
    phase_prev[c] = phase;
    if (window_pending[c] && cycle > window_input[c]) begin
      window_pending[c] = 1'b0;
      steps_left[c] = ramp_window();
    end
  endtask

  // OUTPUT MONITOR
  real band_error [int];
  real band_signal[int];

  task automatic observe(input longint cycle);
    expect_t ex;
    int c;
    real di;
    real dq;
    if (resamp_regs_late) late_count++;
    if (!resamp_sched_valid) return;
    c = int'(resamp_sched_word.carrier);
    if (expects.size() == 0 || expects[0].segment != segment) begin
      fail($sformatf("cycle %0d: unexpected output of carrier %0d", cycle, c));
      return;
    end
    ex = expects.pop_front();
    checks++;
    if (int'(resamp_sched_word.frame_tag) != ex.frame_tag) begin
      fail($sformatf("carrier %0d: frame tag %0d, expected %0d", c, resamp_sched_word.frame_tag,
                     ex.frame_tag));
    end
    if (c != ex.carrier || int'(resamp_sched_word.clipped) != ex.clipped) begin
      fail($sformatf(
           "cycle %0d: carrier %0d clip %0d, expected carrier %0d clip %0d",
           cycle,
           c,
           resamp_sched_word.clipped,
           ex.carrier,
           ex.clipped
           ));
    end
    for (int a = 0; a < MaxAnt; a++) begin
      if (int'(resamp_sched_word.sample[a].i) != ex.sample[2*a]
          || int'(resamp_sched_word.sample[a].q) != ex.sample[2*a+1]) begin
        fail($sformatf(
             "cycle %0d carrier %0d antenna %0d: (%0d, %0d), expected (%0d, %0d)",
             cycle,
             ex.carrier,
             a,
             int'(resamp_sched_word.sample[a].i),
             int'(resamp_sched_word.sample[a].q),
             ex.sample[2*a],
             ex.sample[2*a+1]
             ));
      end
    end
    if (ex.band != 0) begin
      if (!band_error.exists(ex.band)) begin
        band_error[ex.band]  = 0.0;
        band_signal[ex.band] = 0.0;
      end
      for (int a = 0; a < NumAnt; a++) begin
        di = real'(resamp_sched_word.sample[a].i) - ex.ideal[2*a];
        dq = real'(resamp_sched_word.sample[a].q) - ex.ideal[2*a+1];
        band_error[ex.band] += di * di + dq * dq;
        band_signal[ex.band] += ex.ideal[2*a] * ex.ideal[2*a] + ex.ideal[2*a+1] * ex.ideal[2*a+1];
      end
    end
    if (c < NumCarriers) begin
      outputs[c]++;
      if (tone_freq.exists(c)) tone_output(c, cycle);
    end
  endtask

  // DRIVER
  task automatic new_segment();
    segment++;
    while (expects.size() != 0 && expects[0].segment < segment) void'(expects.pop_front());
    restart_carriers();
  endtask

  task automatic apply(input event_t ev, input longint cycle, output bit done);
    int  c;
    real error;
    done = 1'b0;
    c = int'(ev.arg[0]);
    case (ev.kind)
      "R": begin
        rst_n = 1'b0;
        reset_left = int'(ev.arg[0]);
        new_segment();
      end
      "C": begin
        regs_dp_clear = 1'b1;
        clear_left = 2;
        new_segment();
      end
      "G": begin
        regs_resamp_config.timing_gain_shift = 4'(ev.arg[0]);
        regs_resamp_config.timing_ramp_max = 8'(ev.arg[1]);
        regs_resamp_config.guard_point = QsymSlotW'(ev.arg[2]);
      end
      "W": begin
        nco_resamp_valid = 1'b1;
        nco_resamp_word.frame_tag = FrameTagW'(cycle);
        nco_resamp_word.carrier = CarrierW'(ev.arg[0]);
        nco_resamp_word.clipped = ev.arg[1][0];
        for (int a = 0; a < MaxAnt; a++) begin
          nco_resamp_word.sample[a].i = IqW'(ev.arg[2+2*a]);
          nco_resamp_word.sample[a].q = IqW'(ev.arg[3+2*a]);
        end
        if (rst_n && !regs_dp_clear) begin
          inputs[c]++;
          if (inputs[c] == 4) full_after[c] = cycle;
          if (armed[c]) begin
            armed[c] = 1'b0;
            window_pending[c] = 1'b1;
            window_input[c] = cycle;
          end
        end
      end
      "S": begin
        sched_resamp_strobe_valid = 1'b1;
        sched_resamp_strobe.carrier = CarrierW'(ev.arg[0]);
        sched_resamp_strobe.frame = FrameW'(ev.arg[1]);
        sched_resamp_strobe.slot = SlotW'(ev.arg[2]);
        sched_resamp_strobe.gain = GainW'(ev.arg[3]);
        sched_resamp_strobe.boundary = ev.arg[4][0];
        armed[c] = 1'b1;
      end
      "E": begin
        sync_resamp_timing_valid = 1'b1;
        sync_resamp_timing.carrier = CarrierW'(ev.arg[0]);
        sync_resamp_timing.frame = FrameW'(ev.arg[1]);
        sync_resamp_timing.slot = SlotW'(ev.arg[2]);
        sync_resamp_timing.error = TimeW'(ev.arg[3]);
        estimated[c] = 1'b1;
      end
      "K": begin
        checks++;
        error = real'(ev.arg[1]) - shift[c];
        if (!started[c] || error > real'(ev.arg[2]) || error < -real'(ev.arg[2])) begin
          fail($sformatf(
               "cycle %0d: carrier %0d timing shift %f/256, target %0d, limit %0d",
               cycle,
               c,
               shift[c],
               ev.arg[1],
               ev.arg[2]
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
      default: $fatal(1, "tb_resampler: unknown event %s", ev.kind);
    endcase
  endtask

  // END CHECKS
  // Without corrections a carrier makes exactly ceil(65 n / 48) outputs from n inputs.
  // With them, the output count follows the measured shift within one sample.
  task automatic final_checks();
    int  nominal;
    real corrected;
    foreach (band_bound[b]) begin
      if (band_signal.exists(b) && band_signal[b] > 0.0) begin
        checks++;
        $display("tb_resampler: band %0d error %.1f dB, bound %.1f dB", b, 10.0 * $log10
                 (band_error[b] / band_signal[b]), band_bound[b]);
        if (10.0 * $log10(band_error[b] / band_signal[b]) > band_bound[b]) begin
          fail($sformatf("band %0d interpolation error above %.1f dB", b, band_bound[b]));
        end
      end
    end
    for (int c = 0; c < NumCarriers; c++) begin
      if (inputs[c] == 0) continue;
      nominal = (65 * inputs[c] + 47) / 48;
      if (!estimated[c]) begin
        checks++;
        if (outputs[c] != nominal) begin
          fail($sformatf(
               "carrier %0d: %0d outputs from %0d inputs, expected %0d",
               c,
               outputs[c],
               inputs[c],
               nominal
               ));
        end
      end else if (started[c]) begin
        checks++;
        corrected = real'(65 * inputs[c]) / 48.0 - shift[c] / 256.0;
        if (real'(outputs[c]) > corrected + 1.5 || real'(outputs[c]) < corrected - 1.5) begin
          fail($sformatf(
               "carrier %0d: %0d outputs from %0d inputs after a shift of %f/256",
               c,
               outputs[c],
               inputs[c],
               shift[c]
               ));
        end
      end
    end
  endtask

  // MAIN
  initial begin
    string  casedir;
    longint cycle;
    bit     done;
    if (!$value$plusargs("casedir=%s", casedir)) casedir = ".";
    load(casedir);
    $display("tb_resampler: %0d antennas, %0d events, %0d expected words", NumAnt, events.size(),
             expects.size());

    // The reset edge comes before the first clock edge, so every flop starts reset.
    rst_n = 1'b1;
    regs_dp_clear = 1'b0;
    regs_resamp_config = '0;
    nco_resamp_valid = 1'b0;
    nco_resamp_word = '0;
    sched_resamp_strobe_valid = 1'b0;
    sched_resamp_strobe = '0;
    sync_resamp_timing_valid = 1'b0;
    sync_resamp_timing = '0;
    worst_step_in = 0.0;
    worst_step_out = 0.0;
    restart_carriers();
    #0.25 rst_n = 1'b0;

    cycle = 0;
    done  = 1'b0;
    while (!done) begin
      @(negedge clk);
      cycle++;
      observe(cycle);

      nco_resamp_valid = 1'b0;
      sched_resamp_strobe_valid = 1'b0;
      sync_resamp_timing_valid = 1'b0;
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
        $fatal(1, "tb_resampler: event for cycle %0d is out of order", events[0].cycle);
      end
    end

    repeat (Drain) begin
      @(negedge clk);
      cycle++;
      observe(cycle);
    end
    final_checks();
    if (expects.size() != 0) fail($sformatf("%0d expected words never came", expects.size()));
    if (checks == 0) fail("no checks were made");
    $display(
        "tb_resampler: largest sampling step change %.2f/256 in ramp windows, %.2f/256 outside",
        worst_step_in, worst_step_out);
    if (errors != 0) $fatal(1, "tb_resampler: %0d errors in %0d checks", errors, checks);
    $display("TEST PASSED %0d checks, %0d late pulses", checks, late_count);
    $finish;
  end

endmodule
