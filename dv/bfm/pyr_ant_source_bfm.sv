// Antenna sample source with one AXI4-Stream handshake per antenna.
module pyr_ant_source_bfm #(
    parameter int unsigned NumAnt = 4,
    parameter int unsigned FifoDepth = 32  // samples an antenna may run ahead of the slowest
) (
    input  logic                    clk,
    input  logic                    rst_n,
    output logic [NumAnt-1:0]       tvalid,
    output logic [NumAnt-1:0][31:0] tdata,
    input  logic [NumAnt-1:0]       tready
);

  typedef logic [NumAnt-1:0][31:0] sample_word_t;  // one sample time, antenna a in word a

  localparam int unsigned ModeLockstep = 0;
  localparam int unsigned ModeBounded = 1;
  localparam int unsigned ModeBeyond = 2;
  localparam longint unsigned NoLimit = 64'hFFFF_FFFF_FFFF_FFFF;

  // SETTINGS
  // A sample falls due every cadence_num / cadence_den cycles (225 / 8 gives
  // 28.125). A cadence_num of 0 offers samples as fast as they are accepted.
  int unsigned cadence_num = 0;
  int unsigned cadence_den = 1;
  bit running = 1'b0;
  bit quiet_checks = 1'b0;
  int unsigned mode = ModeLockstep;
  int unsigned lag_max = 0;  // cycles an antenna may fall behind the cadence
  int unsigned gap_max = 0;  // longest random tvalid gap after a transfer, cycles
  int unsigned gap_percent = 10;  // transfers followed by a random gap
  int unsigned skew_max = FifoDepth - 8;  // bounded mode: largest lead over the slowest antenna
  bit offer_all = 1'b0;  // every antenna offers its next sample at once
  bit ready_expected = 1'b0;  // tready must be high on every antenna with room to spare
  longint unsigned limit[NumAnt];  // run index at which an antenna stops offering

  // STATUS
  sample_word_t queue[$];  // sample times not yet taken on every antenna
  longint unsigned accepted[NumAnt];  // samples taken since time 0
  longint unsigned accepted_after_reset[NumAnt];
  longint unsigned accepted_since_reset = 0;  // sample times taken on every antenna
  longint unsigned taken[NumAnt];  // samples of the present run taken
  longint unsigned backlog_max = 0;  // largest number of due samples not yet accepted
  longint unsigned not_ready_cycles = 0;  // cycles out of reset with a tready low
  longint unsigned skew_largest = 0;  // largest lead over the slowest antenna since reset
  longint unsigned bound_cycles = 0;  // cycles with an antenna FifoDepth ahead of the slowest
  int unsigned errors = 0;
  int unsigned checks = 0;

  // CADENCE AND LAG STATE
  // Each antenna keeps its own cadence clock. In the staggered modes the clock runs
  // at 0.8 or 1.2 times real time while the antenna's lag walks toward a random
  // target, and stands still through a random gap, so an antenna never catches up
  // in a burst. The joined input then stays within 1.2 times the nominal rate,
  // because the block's timestamps are latched some hundred cycles after the
  // window's first sample and so count the samples that arrive meanwhile. It also
  // gives every 32 samples within about 1,500 cycles, well inside the 2,048 cycles
  // without a carrier word that make a stall.
  longint unsigned base = 0;  // run index of queue[0]
  longint unsigned due_base = 0;
  longint unsigned clock_count[NumAnt];
  int unsigned lag[NumAnt];
  int unsigned lag_target[NumAnt];
  int unsigned gap_left[NumAnt];
  int unsigned walk_phase = 0;

  // A pause holds tvalid low on the antennas of pause_mask once they have taken
  // pause_after samples of the run, until pause_gap cycles after the last of them
  // was taken. The other antennas go on offering. The cadence then starts again, so
  // the samples after the gap come at the nominal rate.
  bit pause_armed = 1'b0;
  longint unsigned pause_after = 0;
  int unsigned pause_gap = 0;
  logic [NumAnt-1:0] pause_mask = '1;
  longint unsigned pause_since = 0;

  initial begin
    tvalid = '0;
    tdata  = '0;
    for (int a = 0; a < NumAnt; a++) begin
      accepted[a] = 0;
      accepted_after_reset[a] = 0;
      taken[a] = 0;
      limit[a] = NoLimit;
      clock_count[a] = 0;
      lag[a] = 0;
      lag_target[a] = 0;
      gap_left[a] = 0;
    end
  end

  // LOADING
  task automatic push(input sample_word_t word);
    queue.push_back(word);
  endtask

  task automatic push_antenna_arrays(input logic [31:0] samples[NumAnt][$]);
    int length;
    sample_word_t word;
    length = samples[0].size();
    for (int n = 0; n < length; n++) begin
      for (int a = 0; a < NumAnt; a++) word[a] = (n < samples[a].size()) ? samples[a][n] : 32'h0;
      queue.push_back(word);
    end
  endtask

  // One sample time per line, antenna 0 first, in hexadecimal.
  task automatic load_file(input string path);
    int fd;
    int got;
    logic [31:0] value;
    sample_word_t word;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fault($sformatf("cannot open %s", path));
      return;
    end
    while (!$feof(
        fd
    )) begin
      for (int a = 0; a < NumAnt; a++) begin
        got = $fscanf(fd, "%h", value);
        if (got != 1) break;
        word[a] = value;
      end
      if (got != 1) break;
      queue.push_back(word);
    end
    $fclose(fd);
  endtask

  // The queue may only be cleared while no antenna holds an offer.
  task automatic clear();
    if (tvalid != '0) fault("queue cleared under a pending offer");
    queue.delete();
  endtask

  // RUN CONTROL
  // A run starts at index 0 of the queue on every antenna.
  task automatic start(input int unsigned num, input int unsigned den);
    base = 0;
    for (int a = 0; a < NumAnt; a++) begin
      taken[a] = 0;
      limit[a] = NoLimit;
    end
    set_cadence(num, den, 1'b0);
    running = 1'b1;
  endtask

  // New cadence from the present position. With at_once the next sample of the
  // slowest antenna is due at once, otherwise one cadence step later.
  task automatic set_cadence(input int unsigned num, input int unsigned den,
                             input bit at_once = 1'b1);
    cadence_num = num;
    cadence_den = (den == 0) ? 1 : den;
    due_base = slowest() + longint'(at_once);
    for (int a = 0; a < NumAnt; a++) begin
      clock_count[a] = 0;
      lag[a] = 0;
      lag_target[a] = 0;
    end
  endtask

  // No new sample is offered. An antenna that is offering keeps its sample until
  // it is taken, so nothing is withdrawn.
  task automatic stop();
    running = 1'b0;
  endtask

  task automatic lockstep();
    mode = ModeLockstep;
    set_cadence(cadence_num, cadence_den);
  endtask

  // Independent tvalid per antenna, with the lead over the slowest antenna held
  // below skew_max (bounded) or left to the block's tready (beyond).
  task automatic stagger(input bit beyond, input int unsigned lag_cycles,
                         input int unsigned gap_cycles);
    mode = beyond ? ModeBeyond : ModeBounded;
    lag_max = lag_cycles;
    gap_max = gap_cycles;
  endtask

  // Every antenna stops after the sample that the most advanced one holds or has
  // taken, so that all have taken the same count once it returns.
  task automatic align(input int unsigned timeout_cycles, output bit aligned);
    longint unsigned target;
    target = 0;
    for (int a = 0; a < NumAnt; a++) begin
      if (taken[a] + longint'(tvalid[a]) > target) target = taken[a] + longint'(tvalid[a]);
    end
    for (int a = 0; a < NumAnt; a++) limit[a] = target;
    aligned = 1'b0;
    for (int unsigned n = 0; n < timeout_cycles && !aligned; n++) begin
      @(posedge clk);
      aligned = tvalid == '0 && slowest() == target;
    end
  endtask

  task automatic release_limits();
    for (int a = 0; a < NumAnt; a++) limit[a] = NoLimit;
  endtask

  // Gap in cycles between sample count - 1 and sample count of the present run
  task automatic pause(input longint unsigned count, input int unsigned gap,
                       input logic [NumAnt-1:0] mask = '1);
    pause_after = count;
    pause_gap = gap;
    pause_mask = mask;
    pause_since = 0;
    pause_armed = 1'b1;
  endtask

  task automatic wait_empty(input int unsigned timeout_cycles, output bit emptied);
    emptied = 1'b0;
    for (int unsigned n = 0; n < timeout_cycles; n++) begin
      if (queue.size() == 0 && tvalid == '0) begin
        emptied = 1'b1;
        return;
      end
      @(posedge clk);
    end
  endtask

  task automatic clear_stats();
    skew_largest = 0;
    bound_cycles = 0;
    not_ready_cycles = 0;
    backlog_max = 0;
  endtask

  function automatic longint unsigned slowest();
    longint unsigned low;
    low = taken[0];
    for (int a = 1; a < NumAnt; a++) if (taken[a] < low) low = taken[a];
    return low;
  endfunction

  function automatic longint unsigned slowest_after_reset();
    longint unsigned low;
    low = accepted_after_reset[0];
    for (int a = 1; a < NumAnt; a++) begin
      if (accepted_after_reset[a] < low) low = accepted_after_reset[a];
    end
    return low;
  endfunction

  function automatic longint unsigned due_of(input int a);
    if (cadence_num == 0) return NoLimit;
    return due_base + clock_count[a] * cadence_den / cadence_num;
  endfunction

  function automatic bit paused(input int a);
    return pause_armed && pause_mask[a] && taken[a] >= pause_after;
  endfunction

  function automatic bit pause_started();
    if (!pause_armed) return 1'b0;
    for (int a = 0; a < NumAnt; a++) if (pause_mask[a] && taken[a] < pause_after) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void fault(input string text);
    errors++;
    if (!quiet_checks) $error("antenna source: %s", text);
  endfunction

  // DRIVER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid <= '0;
      accepted_since_reset = 0;
      for (int a = 0; a < NumAnt; a++) begin
        accepted_after_reset[a] = 0;
        gap_left[a] = 0;
      end
    end else begin
      longint unsigned low;
      longint unsigned lead;
      longint unsigned index;
      sample_word_t word;
      int position;
      bit allowed;
      bit at_bound;

      // CHECKS
      // The block's input FIFO of FifoDepth samples lies behind every port, and the
      // samples of all antennas are joined behind the FIFOs. An antenna that is
      // FifoDepth samples ahead of the slowest therefore has a full FIFO and must
      // show tready low. The counts here are those before this edge's transfers.
      checks++;
      low = slowest_after_reset();
      at_bound = 1'b0;
      if ($isunknown(tready)) begin
        fault("tready unknown");
      end else begin
        if (!(&tready)) not_ready_cycles++;
        for (int a = 0; a < NumAnt; a++) begin
          lead = accepted_after_reset[a] - low;
          if (lead > skew_largest) skew_largest = lead;
          if (lead >= FifoDepth) at_bound = 1'b1;
          if (lead >= FifoDepth && tready[a]) begin
            fault($sformatf(
                  "antenna %0d is %0d samples ahead of the slowest, and its tready is high", a, lead
                  ));
          end

          // The slowest antenna's last sample may still wait in its FIFO, so the
          // FIFO of an antenna holds at most lead + 1 samples.
          if (ready_expected && lead + 3 <= FifoDepth && !tready[a]) begin
            fault($sformatf(
                  "antenna %0d is %0d samples ahead of the slowest, and its tready is low", a, lead));
          end
        end
      end
      if (at_bound) bound_cycles++;

      // TRANSFERS
      for (int a = 0; a < NumAnt; a++) begin
        if (gap_left[a] != 0) gap_left[a]--;
        if (tvalid[a] && tready[a]) begin
          taken[a]++;
          accepted[a]++;
          accepted_after_reset[a]++;
          if (mode != ModeLockstep && gap_max != 0 && lag[a] < lag_max &&
              $urandom_range(99, 0) < gap_percent) begin
            gap_left[a] = $urandom_range(gap_max, 1);
          end
        end
      end
      accepted_since_reset = slowest_after_reset();
      low = slowest();
      while (base < low && queue.size() != 0) begin
        void'(queue.pop_front());
        base++;
      end

      // CADENCE
      walk_phase = (walk_phase + 1) % 10;
      for (int a = 0; a < NumAnt; a++) begin
        if (mode == ModeLockstep) begin
          clock_count[a]++;
        end else if (gap_left[a] != 0) begin
          lag[a]++;
        end else begin
          if (lag[a] == lag_target[a]) lag_target[a] = $urandom_range(lag_max, 0);
          if (lag[a] < lag_target[a] && walk_phase % 5 == 0) begin
            lag[a]++;
          end else if (lag[a] > lag_target[a] && walk_phase % 5 == 0) begin
            lag[a]--;
            clock_count[a] += 2;
          end else begin
            clock_count[a]++;
          end
        end
      end
      if (running && cadence_num != 0 && due_of(0) > low && due_of(0) - low > backlog_max) begin
        backlog_max = due_of(0) - low;
      end

      // PAUSE
      if (pause_started()) begin
        pause_since++;
        if (pause_since >= pause_gap) begin
          pause_armed = 1'b0;
          set_cadence(cadence_num, cadence_den);
        end
      end

      // OFFERS
      for (int a = 0; a < NumAnt; a++) begin
        if (tvalid[a] && !tready[a]) continue;
        index = taken[a];
        allowed = running && index >= base && index - base < longint'(queue.size()) &&
            index < limit[a] && !paused(a);
        if (allowed && !offer_all) begin
          allowed = index < due_of(a) && gap_left[a] == 0;
          case (mode)
            ModeLockstep: allowed = allowed && (index == low || (pause_started() && !pause_mask[a]));
            ModeBounded: allowed = allowed && index + 1 <= low + skew_max;
            default: ;
          endcase
        end
        tvalid[a] <= allowed;
        if (allowed) begin
          position = int'(index - base);
          word = queue[position];
          tdata[a] <= word[a];
        end
      end
    end
  end

  // A sample is held, unchanged, until it is taken.
  for (genvar a = 0; a < NumAnt; a++) begin : g_hold
    assert property (@(posedge clk) disable iff (!rst_n) tvalid[a] && !tready[a] |=> tvalid[a] &&
        $stable(
        tdata[a]
    ))
    else fault($sformatf("antenna %0d: sample withdrawn or changed before it was accepted", a));
  end

endmodule
