module pyr_ant_source_bfm #(
    parameter int unsigned NumAnt = 4
) (
    input  logic                    clk,
    input  logic                    rst_n,
    output logic [NumAnt-1:0]       tvalid,
    output logic [NumAnt-1:0][31:0] tdata,
    input  logic [NumAnt-1:0]       tready
);

  typedef logic [NumAnt-1:0][31:0] sample_word_t;  // one sample time, antenna a in word a

  // SETTINGS
  // A sample falls due every cadence_num / cadence_den cycles (225 / 8 gives
  // 28.125). A cadence_num of 0 offers samples as fast as they are accepted.
  int unsigned cadence_num = 0;
  int unsigned cadence_den = 1;
  bit running = 1'b0;
  bit quiet_checks = 1'b0;

  // STATUS
  sample_word_t queue[$];
  longint unsigned accepted[NumAnt];  // samples taken, per antenna
  longint unsigned accepted_since_reset = 0;
  longint unsigned due = 0;  // samples due since the cadence started
  longint unsigned backlog_max = 0;  // largest number of due samples not yet accepted
  longint unsigned not_ready_cycles = 0;  // cycles out of reset with tready low
  int unsigned errors = 0;
  int unsigned checks = 0;

  longint unsigned credit = 0;
  longint unsigned taken_in_run = 0;

  // A pause holds tvalid low on the antennas of pause_mask after pause_after samples
  // of the run have been taken, until pause_gap cycles have passed since the last of
  // them was taken. The other antennas go on offering their next sample. The cadence
  // then starts again, so the samples after the gap come at the nominal rate.
  bit pause_armed = 1'b0;
  longint unsigned pause_after = 0;
  int unsigned pause_gap = 0;
  logic [NumAnt-1:0] pause_mask = '1;
  longint unsigned pause_since = 0;  // cycles since the last sample before the pause

  initial begin
    tvalid = '0;
    tdata  = '0;
    for (int a = 0; a < NumAnt; a++) accepted[a] = 0;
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

  task automatic start(input int unsigned num, input int unsigned den);
    cadence_num = num;
    cadence_den = (den == 0) ? 1 : den;
    credit = 0;
    due = 0;
    taken_in_run = 0;
    running = 1'b1;
  endtask

  task automatic stop();
    running = 1'b0;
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

  function automatic void fault(input string text);
    errors++;
    if (!quiet_checks) $error("antenna source: %s", text);
  endfunction

  // DRIVER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid <= '0;
      accepted_since_reset <= 0;
      credit <= 0;
      due <= 0;
    end else begin
      longint unsigned next_due;
      longint unsigned next_credit;
      longint unsigned next_taken;
      bit taken;
      taken = (&tvalid) && (&tready);
      next_taken = taken_in_run;
      if (taken) begin
        for (int a = 0; a < NumAnt; a++) accepted[a] = accepted[a] + 1;
        accepted_since_reset <= accepted_since_reset + 1;
        void'(queue.pop_front());
        next_taken = taken_in_run + 1;
      end
      taken_in_run = next_taken;
      if (!(&tready)) not_ready_cycles <= not_ready_cycles + 1;

      // CADENCE
      next_due = due;
      next_credit = credit;
      if (running && cadence_num != 0) begin
        next_credit = credit + cadence_den;
        while (next_credit >= cadence_num) begin
          next_credit = next_credit - cadence_num;
          next_due = next_due + 1;
        end
      end
      due <= next_due;
      credit <= next_credit;
      if (running && cadence_num != 0 && next_due > taken_in_run &&
          next_due - taken_in_run > backlog_max) begin
        backlog_max <= next_due - taken_in_run;
      end

      // PAUSE
      if (pause_armed && taken_in_run >= pause_after) begin
        pause_since = pause_since + 1;
        if (pause_since >= pause_gap) begin
          pause_armed = 1'b0;
          next_due = taken_in_run + 1;
          next_credit = 0;
          due <= next_due;
          credit <= next_credit;
        end
      end

      if (running && queue.size() != 0 && (cadence_num == 0 || next_due > taken_in_run)) begin
        tvalid <= (pause_armed && taken_in_run >= pause_after) ? ~pause_mask : '1;
        tdata  <= queue[0];
      end else begin
        tvalid <= '0;
      end
    end
  end

  // CHECKS
  // The block has one ready for every antenna, so the per-antenna handshakes
  // and the accepted counts can never differ.
  longint unsigned handshakes[NumAnt];

  initial for (int a = 0; a < NumAnt; a++) handshakes[a] = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      checks <= checks + 1;
      if ($isunknown(tready)) fault("tready unknown");
      else if (tready != {NumAnt{tready[0]}})
        fault($sformatf("tready differs between antennas: %b", tready));
      for (int a = 0; a < NumAnt; a++) begin
        if (tvalid[a] && tready[a]) handshakes[a] = handshakes[a] + 1;
      end
      // A difference is reported once, then the counts are aligned again.
      for (int a = 1; a < NumAnt; a++) begin
        if (handshakes[a] != handshakes[0]) begin
          fault($sformatf(
                "accepted count of antenna %0d is %0d, antenna 0 has %0d",
                a,
                handshakes[a],
                handshakes[0]
                ));
          handshakes[a] = handshakes[0];
        end
      end
    end else begin
      for (int a = 0; a < NumAnt; a++) handshakes[a] = 0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) tvalid[0] && !tready[0] |=> tvalid[0] && $stable(
      tdata
  ))
  else fault("sample withdrawn or changed before it was accepted");

endmodule
