module tb_stream_out;

  import pyr_pkg::*;

  localparam int unsigned MaxRecords = 100;
  localparam int unsigned MaxWords = RecordMaxBytes / 16;
  localparam int unsigned FullRateRecords = 20;
  localparam int unsigned StallPeriod = 400;
  localparam int unsigned StallLength = 90;
  localparam longint TimeoutCycles = 200000;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic regs_dp_drain = 1'b0;
  logic regs_dp_clear = 1'b0;
  logic out_regs_idle;
  logic demap_out_rec_valid = 1'b0;
  logic demap_out_rec_ready;
  rec_word_t demap_out_rec_word = '0;
  logic m_axis_rec_tvalid;
  logic m_axis_rec_tready = 1'b0;
  logic [63:0] m_axis_rec_tdata;
  logic [7:0] m_axis_rec_tkeep;
  logic m_axis_rec_tlast;

  always #5 clk = ~clk;

  pyr_stream_out u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_dp_drain      (regs_dp_drain),
      .regs_dp_clear      (regs_dp_clear),
      .out_regs_idle      (out_regs_idle),
      .demap_out_rec_valid(demap_out_rec_valid),
      .demap_out_rec_ready(demap_out_rec_ready),
      .demap_out_rec_word (demap_out_rec_word),
      .m_axis_rec_tvalid  (m_axis_rec_tvalid),
      .m_axis_rec_tready  (m_axis_rec_tready),
      .m_axis_rec_tdata   (m_axis_rec_tdata),
      .m_axis_rec_tkeep   (m_axis_rec_tkeep),
      .m_axis_rec_tlast   (m_axis_rec_tlast)
  );

  // CASE DATA
  int num_records;
  int drain_record;
  int drain_beat;
  int reset_record;
  int reset_beat;
  int rec_words[MaxRecords];
  logic [RecWordW-1:0] rec_word[MaxRecords][MaxWords];
  int exp_beats[MaxRecords];
  logic [63:0] exp_beat[MaxRecords][2*MaxWords];
  logic exp_last[MaxRecords][2*MaxWords];

  function automatic logic [RecWordW-1:0] read_hex(input int fd, input string what);
    logic [RecWordW-1:0] value;
    int got;
    got = $fscanf(fd, "%h", value);
    if (got != 1) $fatal(1, "reading %s: no number", what);
    return value;
  endfunction

  task automatic read_case();
    string casedir;
    int fd;
    if (!$value$plusargs("casedir=%s", casedir)) $fatal(1, "no +casedir");
    fd = $fopen({casedir, "/records.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open records.txt");
    num_records  = int'(read_hex(fd, "record count"));
    drain_record = int'(read_hex(fd, "drain record"));
    drain_beat   = int'(read_hex(fd, "drain beat"));
    reset_record = int'(read_hex(fd, "reset record"));
    reset_beat   = int'(read_hex(fd, "reset beat"));
    if (num_records < 1 || num_records > MaxRecords)
      $fatal(1, "record count %0d out of range", num_records);
    for (int r = 0; r < num_records; r++) begin
      rec_words[r] = int'(read_hex(fd, "word count"));
      for (int w = 0; w < rec_words[r]; w++) rec_word[r][w] = read_hex(fd, "word");
    end
    $fclose(fd);
    fd = $fopen({casedir, "/beats.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open beats.txt");
    for (int r = 0; r < num_records; r++) begin
      exp_beats[r] = int'(read_hex(fd, "beat count"));
      for (int b = 0; b < exp_beats[r]; b++) begin
        exp_beat[r][b] = 64'(read_hex(fd, "beat"));
        exp_last[r][b] = 1'(read_hex(fd, "beat last"));
      end
    end
    $fclose(fd);
  endtask

  // SCOREBOARD
  longint cycle = 0;
  int checks = 0;
  int errors = 0;
  int beats_checked = 0;
  int records_done = 0;
  int records_discarded = 0;
  int records_cut = 0;
  int input_stalls = 0;
  int gaps_between = 0;
  int first_cycle_checks = 0;
  int reset_quiet_checks = 0;
  bit discarded[MaxRecords];
  int out_record = -1;  // record on the port, -1 between records
  int last_done = -1;
  int out_beat = 0;
  int feed_record = 0;  // record the input driver is on
  int epoch = 0;
  bit drain_done = 1'b0;
  bit drain_record_finished = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
  endtask

  function automatic int next_expected();
    int r;
    r = last_done + 1;
    while (r < num_records && discarded[r]) r++;
    return r;
  endfunction

  task automatic check_beat();
    int r;
    if (out_record < 0) begin
      out_record = next_expected();
      out_beat   = 0;
      if (regs_dp_drain) fail($sformatf("record %0d began during the drain", out_record));
    end
    r = out_record;
    if (r >= num_records) begin
      fail($sformatf("beat %h after the last record", m_axis_rec_tdata));
      return;
    end
    checks++;
    beats_checked++;
    if (m_axis_rec_tdata !== exp_beat[r][out_beat] || m_axis_rec_tlast !== exp_last[r][out_beat] ||
        m_axis_rec_tkeep !== 8'hFF) begin
      fail($sformatf(
           "record %0d beat %0d: got %h last %0b keep %h, expected %h last %0b",
           r,
           out_beat,
           m_axis_rec_tdata,
           m_axis_rec_tlast,
           m_axis_rec_tkeep,
           exp_beat[r][out_beat],
           exp_last[r][out_beat]
           ));
    end
    out_beat++;
    if (m_axis_rec_tlast || out_beat == exp_beats[r]) begin
      records_done++;
      last_done  = r;
      out_record = -1;
      if (r == drain_record) drain_record_finished = 1'b1;
    end
  endtask

  // OUTPUT MONITOR
  always @(negedge clk) begin
    if (last_done < int'(FullRateRecords) - 1) begin
      m_axis_rec_tready <= 1'b1;
    end else if ((cycle % StallPeriod) < StallLength) begin
      m_axis_rec_tready <= 1'b0;
    end else begin
      m_axis_rec_tready <= $urandom_range(99) < 60;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      checks++;
      reset_quiet_checks++;
      if (m_axis_rec_tvalid || demap_out_rec_ready) fail("tvalid or ready high in reset");
    end else if (!regs_dp_clear) begin
      if (m_axis_rec_tvalid && m_axis_rec_tready) begin
        check_beat();
        if (out_record == drain_record && out_beat == drain_beat && !drain_done) start_drain();
        if (out_record == reset_record && out_beat == reset_beat) start_reset();
      end else if (!m_axis_rec_tvalid && out_record < 0 && last_done < int'(FullRateRecords) - 1 &&
                   last_done >= 0) begin
        gaps_between++;
      end
      if (demap_out_rec_valid && !demap_out_rec_ready) input_stalls++;
    end
  end

  // RESETS
  // Records the input has begun and the port has not are discarded by either reset.
  task automatic discard_fed(input int from);
    for (int r = from; r <= feed_record && r < num_records; r++) begin
      if (!discarded[r]) begin
        discarded[r] = 1'b1;
        records_discarded++;
      end
    end
  endtask

  task automatic start_drain();
    fork
      begin
        #1 regs_dp_drain = 1'b1;
        $display("%0d: drain after beat %0d of record %0d", cycle, drain_beat, drain_record);
        checks++;
        if (out_regs_idle) fail("idle while a record is on the port");
        @(posedge clk);
        while (!out_regs_idle) @(posedge clk);
        checks++;
        if (!drain_record_finished)
          fail($sformatf("idle before record %0d finished", drain_record));
        repeat (5) @(posedge clk);
        checks++;
        if (!out_regs_idle || out_record >= 0) fail("a record began during the drain");
        #1;
        // at least one whole record must be waiting, or the discard is not exercised
        checks++;
        if (feed_record < drain_record + 2)
          fail("no whole record was buffered behind the drained one");
        discard_fed(drain_record + 1);
        $display("%0d: soft reset, %0d records discarded so far", cycle, records_discarded);
        regs_dp_clear = 1'b1;
        epoch++;
        repeat (2) @(posedge clk);
        #1;
        regs_dp_clear = 1'b0;
        regs_dp_drain = 1'b0;
        drain_done = 1'b1;
      end
    join_none
  endtask

  task automatic start_reset();
    fork
      begin
        #2 rst_n = 1'b0;
        $display("%0d: rst_n after beat %0d of record %0d", cycle, reset_beat, reset_record);
        discard_fed(reset_record);
        records_cut++;
        last_done  = reset_record;
        out_record = -1;
        epoch++;
        repeat (3) @(posedge clk);
        #1 rst_n = 1'b1;
      end
    join_none
  endtask

  // BACK-END MODEL
  // Returns when the word is taken or, with lost set, as soon as a reset has dropped its record.
  // A word offered across a reset must be taken in the first cycle after it.
  task automatic send_word(input int r, input int w, input int my_epoch, output bit lost);
    bit was_down;
    demap_out_rec_word.data    = rec_word[r][w];
    demap_out_rec_word.last    = (w == rec_words[r] - 1);
    demap_out_rec_word.ring    = RingW'(r);
    demap_out_rec_word.carrier = CarrierW'(r);
    demap_out_rec_valid        = 1'b1;
    was_down                   = 1'b0;
    lost                       = 1'b0;
    forever begin
      @(posedge clk);
      if (epoch != my_epoch) begin
        lost = 1'b1;
        break;
      end else if (!rst_n || regs_dp_clear) begin
        was_down = 1'b1;
      end else if (demap_out_rec_ready) begin
        if (was_down) begin
          checks++;
          first_cycle_checks++;
        end
        break;
      end else if (was_down) begin
        fail($sformatf("record %0d word %0d not taken in the first cycle after a reset", r, w));
        was_down = 1'b0;
      end
    end
    #1;
    demap_out_rec_valid = 1'b0;
  endtask

  task automatic run_records();
    bit lost;
    int my_epoch;
    int gap_pct;
    lost = 1'b0;
    for (int r = 0; r < num_records; r++) begin
      feed_record = r;
      my_epoch = epoch;
      gap_pct = (r < int'(FullRateRecords)) ? 0 : 20;
      for (int w = 0; w < rec_words[r]; w++) begin
        // after a lost record the next word is offered at once
        while (!(lost && w == 0) && $urandom_range(
            99
        ) < gap_pct) begin
          @(posedge clk);
          #1;
        end
        send_word(r, w, my_epoch, lost);
        if (lost) break;
      end
    end
  endtask

  // MAIN
  initial begin
    longint deadline;
    read_case();
    #1 rst_n = 1'b0;
    fork
      begin
        repeat (4) @(posedge clk);
        #1 rst_n = 1'b1;
      end
    join_none
    run_records();
    deadline = cycle + TimeoutCycles;
    while (next_expected() < num_records && cycle < deadline) @(posedge clk);
    repeat (20) @(posedge clk);
    if (next_expected() < num_records) fail($sformatf("time-out, %0d records done", records_done));
    checks++;
    if (!drain_done) fail("the soft reset did not run");
    checks++;
    if (input_stalls == 0) fail("the buffer never filled, so backpressure was not exercised");
    checks++;
    if (gaps_between != 0)
      fail($sformatf("%0d idle cycles between back-to-back records", gaps_between));
    $display("records %0d, discarded %0d, cut by rst_n %0d, beats %0d, input stall cycles %0d",
             records_done, records_discarded, records_cut, beats_checked, input_stalls);
    $display("first-cycle checks %0d, reset checks %0d", first_cycle_checks, reset_quiet_checks);
    if (checks == 0) fail("no checks ran");
    if (errors == 0) begin
      $display("TEST PASSED %0d checks, %0d records", checks, records_done);
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
