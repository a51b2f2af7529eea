module tb_bfm_loopback;

  localparam int unsigned NumAnt = 4;
  localparam int unsigned SlaveWords = 64;
  localparam int unsigned SeedDefault = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  int checks = 0;
  int errors = 0;

  task automatic check(input bit condition, input string text);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", text);
    end
  endtask

  // AXI4-LITE MASTER AND SLAVE MODEL
  logic        awvalid;
  logic        awready;
  logic [15:0] awaddr;
  logic [ 2:0] awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [15:0] araddr;
  logic [ 2:0] arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;

  pyr_axil_master_bfm u_axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awaddr (awaddr),
      .awprot (awprot),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .bvalid (bvalid),
      .bready (bready),
      .bresp  (bresp),
      .arvalid(arvalid),
      .arready(arready),
      .araddr (araddr),
      .arprot (arprot),
      .rvalid (rvalid),
      .rready (rready),
      .rdata  (rdata),
      .rresp  (rresp)
  );

  // The slave model answers OKAY below 0x100, SLVERR up to 0x1FF and DECERR above.
  // Its fault flags each break one handshake rule once.
  logic        [31:0] slave_mem                   [SlaveWords];
  int unsigned        slave_ready_low_percent = 0;
  int unsigned        slave_max_latency = 0;
  bit                 fault_drop_b = 1'b0;
  bit                 fault_change_r = 1'b0;
  bit                 fault_spurious_b = 1'b0;

  logic               aw_held;
  logic               w_held;
  logic        [15:0] aw_addr_held;
  logic        [31:0] w_data_held;
  logic        [ 3:0] w_strb_held;
  int unsigned        b_wait;
  logic               ar_held;
  logic        [15:0] ar_addr_held;
  int unsigned        r_wait;

  function automatic logic [1:0] slave_resp(input logic [15:0] addr);
    if (addr < 16'h0100) return 2'b00;
    if (addr < 16'h0200) return 2'b10;
    return 2'b11;
  endfunction

  function automatic bit slave_ready();
    return $urandom_range(99, 0) >= slave_ready_low_percent;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bresp   <= 2'b00;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rdata   <= '0;
      rresp   <= 2'b00;
      aw_held <= 1'b0;
      w_held  <= 1'b0;
      ar_held <= 1'b0;
      b_wait  <= 0;
      r_wait  <= 0;
    end else begin
      logic aw_now;
      logic w_now;
      aw_now = aw_held;
      w_now  = w_held;

      // WRITE
      if (awvalid && awready) begin
        aw_now = 1'b1;
        aw_addr_held <= awaddr;
      end
      if (wvalid && wready) begin
        w_now = 1'b1;
        w_data_held <= wdata;
        w_strb_held <= wstrb;
      end
      aw_held <= aw_now;
      w_held  <= w_now;
      awready <= !aw_now && !bvalid && slave_ready();
      wready  <= !w_now && !bvalid && slave_ready();
      if (bvalid && bready) begin
        bvalid <= 1'b0;
      end else if (bvalid && fault_drop_b) begin
        bvalid <= 1'b0;
        fault_drop_b <= 1'b0;
      end else if (fault_spurious_b && !bvalid && !aw_now) begin
        bvalid <= 1'b1;
        bresp <= 2'b00;
        fault_spurious_b <= 1'b0;
      end else if (aw_held && w_held && !bvalid) begin
        if (b_wait == 0) begin
          logic [15:0] address;
          address = aw_addr_held;
          bresp  <= slave_resp(address);
          bvalid <= 1'b1;
          if (slave_resp(address) == 2'b00) begin
            for (int b = 0; b < 4; b++) begin
              if (w_strb_held[b]) slave_mem[address[7:2]][8*b+:8] <= w_data_held[8*b+:8];
            end
          end
          aw_held <= 1'b0;
          w_held  <= 1'b0;
          awready <= 1'b0;
          wready  <= 1'b0;
          b_wait  <= $urandom_range(slave_max_latency, 0);
        end else begin
          b_wait <= b_wait - 1;
        end
      end

      // READ
      if (arvalid && arready) begin
        ar_held <= 1'b1;
        ar_addr_held <= araddr;
        arready <= 1'b0;
      end else begin
        arready <= !ar_held && !rvalid && slave_ready();
      end
      if (rvalid && rready) begin
        rvalid <= 1'b0;
      end else if (rvalid && fault_change_r) begin
        rdata <= ~rdata;
        fault_change_r <= 1'b0;
      end else if (ar_held && !rvalid) begin
        if (r_wait == 0) begin
          rresp   <= slave_resp(ar_addr_held);
          rdata   <= (slave_resp(ar_addr_held) == 2'b00) ? slave_mem[ar_addr_held[7:2]] : 32'h0;
          rvalid  <= 1'b1;
          ar_held <= 1'b0;
          r_wait  <= $urandom_range(slave_max_latency, 0);
        end else begin
          r_wait <= r_wait - 1;
        end
      end
    end
  end

  // Orders and stalls seen, to show that random mode reaches them.
  int unsigned aw_first = 0;
  int unsigned w_first = 0;
  int unsigned together = 0;
  int unsigned b_stalls = 0;
  int unsigned r_stalls = 0;

  always @(posedge clk) begin
    if (rst_n && bvalid && !bready) b_stalls++;
    if (rst_n && rvalid && !rready) r_stalls++;
  end

  // ANTENNA SOURCE AND JOINING CONSUMER
  // The consumer has an input FIFO per antenna and takes one sample from every
  // FIFO in a cycle in which all hold one, as the block does.
  logic        [NumAnt-1:0]       ant_tvalid;
  logic        [NumAnt-1:0][31:0] ant_tdata;
  logic        [NumAnt-1:0]       ant_tready;
  int unsigned                    consumer_ready_low_percent = 0;
  int unsigned                    consumer_depth = 32;  // 33 makes a faulty FIFO
  logic        [      31:0]       held                       [NumAnt][$];
  logic        [      31:0]       consumed                   [NumAnt][$];

  pyr_ant_source_bfm #(
      .NumAnt(NumAnt)
  ) u_ant (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(ant_tvalid),
      .tdata (ant_tdata),
      .tready(ant_tready)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ant_tready <= '0;
      for (int a = 0; a < NumAnt; a++) held[a].delete();
    end else begin
      bit all_hold;
      all_hold = 1'b1;
      for (int a = 0; a < NumAnt; a++) if (held[a].size() == 0) all_hold = 1'b0;
      for (int a = 0; a < NumAnt; a++) begin
        if (ant_tvalid[a] && ant_tready[a]) held[a].push_back(ant_tdata[a]);
        if (all_hold) consumed[a].push_back(held[a].pop_front());
        ant_tready[a] <= held[a].size() < consumer_depth &&
            $urandom_range(99, 0) >= consumer_ready_low_percent;
      end
    end
  end

  // RECORD DRIVER AND SINK
  logic        rec_tvalid;
  logic        rec_tready;
  logic [63:0] rec_tdata;
  logic [ 7:0] rec_tkeep;
  logic        rec_tlast;

  pyr_rec_sink_bfm u_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(rec_tvalid),
      .tready(rec_tready),
      .tdata (rec_tdata),
      .tkeep (rec_tkeep),
      .tlast (rec_tlast)
  );

  typedef logic [7:0] record_t[];

  // The record driver is a clocked process fed by queues, so that every output
  // is written once per edge. A fault beat other than -1 gets a short tkeep,
  // and a record marked in tx_change has one stalled beat altered.
  record_t     tx_records           [$];
  int          tx_fault_beat        [$];
  bit          tx_change            [$];
  int unsigned tx_gap_percent = 0;
  int unsigned tx_beat = 0;
  bit          tx_changed = 1'b0;
  bit          tx_change_now = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_tvalid <= 1'b0;
      rec_tdata  <= '0;
      rec_tkeep  <= '0;
      rec_tlast  <= 1'b0;
    end else if (!rec_tvalid || rec_tready) begin
      if (tx_records.size() != 0 && $urandom_range(99, 0) >= tx_gap_percent) begin
        int unsigned beats;
        logic [63:0] beat;
        beats = tx_records[0].size() / 8;
        for (int b = 0; b < 8; b++) beat[8*b+:8] = tx_records[0][8*tx_beat+b];
        rec_tdata  <= beat;
        rec_tkeep  <= (tx_fault_beat[0] == int'(tx_beat)) ? 8'h0F : 8'hFF;
        rec_tlast  <= (tx_beat == beats - 1);
        rec_tvalid <= 1'b1;
        tx_change_now = tx_change[0];
        tx_changed = 1'b0;
        if (tx_beat == beats - 1) begin
          void'(tx_records.pop_front());
          void'(tx_fault_beat.pop_front());
          void'(tx_change.pop_front());
          tx_beat = 0;
        end else begin
          tx_beat++;
        end
      end else begin
        rec_tvalid <= 1'b0;
      end
    end else if (tx_change_now && !tx_changed) begin
      rec_tdata <= ~rec_tdata;
      tx_changed = 1'b1;
    end
  end

  task automatic send_record(input record_t record, input int unsigned gap_percent,
                             input int fault_beat, input bit change_stalled);
    tx_gap_percent = gap_percent;
    tx_records.push_back(record);
    tx_fault_beat.push_back(fault_beat);
    tx_change.push_back(change_stalled);

    // The driver lets go of a record when its last beat is offered, not taken.
    while (tx_records.size() != 0 || (rec_tvalid && !rec_tready)) @(posedge clk);
  endtask

  function automatic record_t make_record(input int unsigned bytes,
                                          input int unsigned length_field);
    record_t record;
    record = new[bytes];
    foreach (record[k]) record[k] = 8'($urandom);
    record[0] = length_field[7:0];
    record[1] = length_field[15:8];
    return record;
  endfunction

  // AXI4-LITE TESTS
  logic [31:0] expect_mem[SlaveWords];

  task automatic axil_plain();
    logic [ 1:0] resp;
    logic [31:0] data;
    u_axil.random_mode = 1'b0;
    for (int k = 0; k < 16; k++) begin
      logic [31:0] value;
      value = $urandom;
      u_axil.write(16'(4 * k), value, 4'hF, resp);
      expect_mem[k] = value;
      check(resp == 2'b00, $sformatf("plain write %0d: resp %0d", k, resp));
    end
    for (int k = 0; k < 16; k++) begin
      u_axil.read(16'(4 * k), data, resp);
      check(resp == 2'b00 && data == expect_mem[k], $sformatf(
            "plain read %0d: %h resp %0d, expected %h", k, data, resp, expect_mem[k]));
    end
    u_axil.write(16'h0004, 32'hA5A5_5A5A, 4'b0101, resp);
    expect_mem[1] = (expect_mem[1] & 32'hFF00_FF00) | 32'h00A5_005A;
    u_axil.read(16'h0004, data, resp);
    check(data == expect_mem[1], $sformatf("strobes: %h, expected %h", data, expect_mem[1]));
    u_axil.write(16'h0140, 32'h1, 4'hF, resp);
    check(resp == 2'b10, $sformatf("SLVERR write returned %0d", resp));
    u_axil.read(16'h0300, data, resp);
    check(resp == 2'b11, $sformatf("DECERR read returned %0d", resp));
  endtask

  task automatic axil_random(input int unsigned count);
    u_axil.random_mode = 1'b1;
    u_axil.ready_low_percent = 40;
    u_axil.max_channel_delay = 3;
    slave_ready_low_percent = 30;
    slave_max_latency = 3;
    fork
      begin : writer
        for (int unsigned n = 0; n < count; n++) begin
          logic [1:0] resp;
          logic [31:0] value;
          logic [3:0] strb;
          int word;
          word  = $urandom_range(SlaveWords / 2 - 1, 0);
          value = $urandom;
          strb  = ($urandom_range(3, 0) == 0) ? 4'($urandom) : 4'hF;
          u_axil.write(16'(4 * word), value, strb, resp);
          for (int b = 0; b < 4; b++) if (strb[b]) expect_mem[word][8*b+:8] = value[8*b+:8];
          check(resp == 2'b00, $sformatf("random write resp %0d", resp));
          if (u_axil.aw_edge < u_axil.w_edge) aw_first++;
          else if (u_axil.aw_edge > u_axil.w_edge) w_first++;
          else together++;
        end
      end
      begin : reader
        for (int unsigned n = 0; n < count; n++) begin
          logic [1:0] resp;
          logic [31:0] data;
          int word;
          word = $urandom_range(SlaveWords - 1, SlaveWords / 2);
          u_axil.read(16'(4 * word), data, resp);
          check(resp == 2'b00 && data == expect_mem[word], $sformatf(
                "random read word %0d: %h, expected %h", word, data, expect_mem[word]));
        end
      end
    join
    for (int word = 0; word < SlaveWords / 2; word++) begin
      logic [ 1:0] resp;
      logic [31:0] data;
      u_axil.read(16'(4 * word), data, resp);
      check(data == expect_mem[word], $sformatf(
            "read back word %0d: %h, expected %h", word, data, expect_mem[word]));
    end
    check(aw_first > 0 && w_first > 0 && together > 0, $sformatf(
          "random mode orders: AW first %0d, W first %0d, together %0d", aw_first, w_first, together
          ));
    check(b_stalls > 0 && r_stalls > 0, $sformatf(
          "random mode stalls: B %0d, R %0d", b_stalls, r_stalls));
    u_axil.random_mode = 1'b0;
    slave_ready_low_percent = 0;
    slave_max_latency = 0;
  endtask

  // Each fault of the slave model must be counted by the master's checker.
  task automatic axil_faults();
    logic [1:0] resp;
    logic [31:0] data;
    int unsigned baseline;
    u_axil.quiet_checks = 1'b1;
    u_axil.b_ready_delay = 3;
    u_axil.r_ready_delay = 3;

    baseline = u_axil.protocol_errors;
    fault_drop_b = 1'b1;
    // The write never gets its response, so a reset ends it.
    fork
      u_axil.write(16'h0008, 32'h1234, 4'hF, resp);
      begin
        repeat (20) @(posedge clk);
        check(u_axil.protocol_errors > baseline, "dropped bvalid not caught");
        reset_pulse();
      end
    join
    check(u_axil.write_aborted, "write left without response not ended by the reset");

    baseline = u_axil.protocol_errors;
    fault_change_r = 1'b1;
    u_axil.read(16'h0008, data, resp);
    repeat (2) @(posedge clk);
    check(u_axil.protocol_errors > baseline, "changed rdata not caught");

    baseline = u_axil.protocol_errors;
    fault_spurious_b = 1'b1;
    repeat (4) @(posedge clk);
    check(u_axil.protocol_errors > baseline, "response without request not caught");
    reset_pulse();

    u_axil.b_ready_delay = 0;
    u_axil.r_ready_delay = 0;
    u_axil.quiet_checks  = 1'b0;
  endtask

  task automatic axil_reset_cut();
    logic [1:0] resp;
    u_axil.w_delay = 12;
    fork
      u_axil.write(16'h0010, 32'hDEAD_BEEF, 4'hF, resp);
      begin
        wait (u_axil.aw_done);
        @(posedge clk);
        #2 rst_n = 1'b0;
        #1;
        check(!awvalid && !wvalid && !bready, "master valids not low in reset");
      end
    join
    check(u_axil.write_aborted, "write cut by rst_n not flagged");
    u_axil.w_delay = 0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    u_axil.write(16'h0010, 32'h0BAD_F00D, 4'hF, resp);
    check(!u_axil.write_aborted && resp == 2'b00, "write after the reset failed");
    expect_mem[4] = 32'h0BAD_F00D;
  endtask

  task automatic reset_pulse();
    @(posedge clk);
    #2 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #2 rst_n = 1'b1;
    @(posedge clk);
  endtask

  // ANTENNA TESTS
  task automatic ant_clear();
    for (int a = 0; a < NumAnt; a++) consumed[a].delete();
  endtask

  // Every antenna's consumed samples must be the ones sent on it, in order, so the
  // joined samples stay aligned.
  task automatic ant_compare(input logic [31:0] sent[NumAnt][$], input string what);
    for (int a = 0; a < NumAnt; a++) begin
      check(consumed[a].size() == sent[a].size(), $sformatf(
            "%s: antenna %0d: %0d samples consumed of %0d", what, a, consumed[a].size(),
            sent[a].size()));
      for (int n = 0; n < sent[a].size() && n < consumed[a].size(); n++) begin
        if (consumed[a][n] != sent[a][n]) begin
          check(1'b0, $sformatf(
                "%s: antenna %0d sample %0d: %h, sent %h", what, a, n, consumed[a][n], sent[a][n]));
          break;
        end
      end
    end
  endtask

  task automatic ant_random(output logic [31:0] sent[NumAnt][$], input int count);
    for (int a = 0; a < NumAnt; a++) sent[a].delete();
    for (int n = 0; n < count; n++) begin
      for (int a = 0; a < NumAnt; a++) sent[a].push_back($urandom);
    end
    u_ant.push_antenna_arrays(sent);
  endtask

  task automatic ant_run(input int unsigned timeout_cycles, input string what);
    bit emptied;
    u_ant.wait_empty(timeout_cycles, emptied);
    u_ant.stop();
    check(emptied, $sformatf("%s: antenna source did not empty", what));
    repeat (4) @(posedge clk);
  endtask

  task automatic ant_fast();
    logic [31:0] sent[NumAnt][$];
    longint unsigned baseline[NumAnt];
    for (int a = 0; a < NumAnt; a++) baseline[a] = u_ant.accepted[a];
    ant_clear();
    ant_random(sent, 300);
    consumer_ready_low_percent = 30;
    u_ant.start(0, 1);
    ant_run(5000, "lockstep");
    ant_compare(sent, "lockstep");
    for (int a = 0; a < NumAnt; a++) begin
      check(u_ant.accepted[a] - baseline[a] == 300, $sformatf(
            "antenna %0d accepted count %0d", a, u_ant.accepted[a] - baseline[a]));
    end
    check(u_ant.skew_largest <= 1, $sformatf("lockstep lead of %0d samples", u_ant.skew_largest));
    consumer_ready_low_percent = 0;
  endtask

  task automatic ant_cadence();
    int unsigned cycles;
    longint unsigned baseline;
    longint unsigned got;
    cycles   = 9000;
    baseline = u_ant.accepted[0];
    for (int n = 0; n < 400; n++) u_ant.push('0);
    u_ant.backlog_max = 0;
    u_ant.start(225, 8);
    repeat (cycles) @(posedge clk);
    u_ant.stop();
    got = u_ant.accepted[0] - baseline;
    // 9000 cycles at 28.125 cycles a sample is 320 samples; the last may be in flight.
    check(got >= 319 && got <= 320, $sformatf(
          "cadence 225/8: %0d samples in %0d cycles", got, cycles));
    check(u_ant.backlog_max <= 1, $sformatf(
          "cadence backlog %0d with tready high", u_ant.backlog_max));
    repeat (2) @(posedge clk);
    u_ant.clear();
  endtask

  task automatic ant_file();
    int fd;
    string path;
    if (!$value$plusargs("casedir=%s", path)) path = ".";
    path = {path, "/ant_samples.txt"};
    fd   = $fopen(path, "w");
    for (int n = 0; n < 20; n++)
      $fdisplay(fd, "%h %h %h %h", 32'(n), 32'(n + 100), 32'(n + 200), 32'(n + 300));
    $fclose(fd);
    ant_clear();
    u_ant.load_file(path);
    check(u_ant.queue.size() == 20, $sformatf("file gave %0d samples", u_ant.queue.size()));
    u_ant.start(0, 1);
    ant_run(200, "file");
    for (int a = 0; a < NumAnt; a++) begin
      check(consumed[a].size() == 20 && consumed[a][19] == 32'(19 + 100 * a), $sformatf(
            "file antenna %0d: %0d samples", a, consumed[a].size()));
    end
  endtask

  // Independent tvalid with the lead held below the bound: tready must stay high.
  task automatic ant_bounded();
    logic [31:0] sent[NumAnt][$];
    ant_clear();
    ant_random(sent, 800);
    u_ant.clear_stats();
    u_ant.start(225, 8);
    u_ant.stagger(1'b0, 500, 40);
    u_ant.ready_expected = 1'b1;
    ant_run(40_000, "bounded");
    u_ant.ready_expected = 1'b0;
    ant_compare(sent, "bounded");
    check(u_ant.skew_largest >= 8 && u_ant.skew_largest <= u_ant.skew_max, $sformatf(
          "bounded: largest lead %0d samples, limit %0d", u_ant.skew_largest, u_ant.skew_max));
    check(u_ant.bound_cycles == 0, "bounded: an antenna reached the FIFO bound");
  endtask

  // Independent tvalid beyond the bound: the leading antennas must be held by tready.
  task automatic ant_beyond();
    logic [31:0] sent[NumAnt][$];
    ant_clear();
    ant_random(sent, 2000);
    u_ant.clear_stats();
    u_ant.start(225, 8);
    u_ant.stagger(1'b1, 1500, 100);
    ant_run(100_000, "beyond");
    ant_compare(sent, "beyond");
    check(u_ant.skew_largest == 32 && u_ant.bound_cycles > 0, $sformatf(
          "beyond: largest lead %0d samples, %0d cycles at the bound", u_ant.skew_largest,
          u_ant.bound_cycles));
    u_ant.lockstep();
  endtask

  // One antenna paused in lockstep: the others run on until their FIFOs are full.
  task automatic ant_pause();
    logic [31:0] sent[NumAnt][$];
    ant_clear();
    ant_random(sent, 200);
    u_ant.clear_stats();
    u_ant.start(225, 8);
    u_ant.pause(50, 2000, 4'b0100);
    ant_run(20_000, "pause");
    ant_compare(sent, "pause");
    check(u_ant.skew_largest == 32, $sformatf("pause: largest lead %0d samples", u_ant.skew_largest));
  endtask

  // A consumer that takes a sample beyond the bound, and one whose tready falls
  // with room, must both be counted.
  task automatic ant_fault();
    logic [31:0] sent[NumAnt][$];
    int unsigned baseline;
    u_ant.quiet_checks = 1'b1;

    baseline = u_ant.errors;
    consumer_depth = 33;
    ant_random(sent, 200);
    u_ant.start(225, 8);
    u_ant.pause(50, 2000, 4'b0100);
    ant_run(20_000, "deep FIFO");
    check(u_ant.errors > baseline, "sample taken beyond the bound not caught");
    consumer_depth = 32;

    baseline = u_ant.errors;
    consumer_ready_low_percent = 20;
    u_ant.ready_expected = 1'b1;
    ant_random(sent, 20);
    u_ant.start(0, 1);
    ant_run(2000, "ready low");
    check(u_ant.errors > baseline, "tready low with room not caught");
    u_ant.ready_expected = 1'b0;
    consumer_ready_low_percent = 0;

    u_ant.quiet_checks = 1'b0;
  endtask

  // RECORD TESTS
  task automatic rec_traffic();
    record_t sent[$];
    bit arrived;
    u_sink.ready_low_percent = 40;
    for (int n = 0; n < 40; n++) begin
      record_t record;
      int unsigned bytes;
      bytes  = 64 + 16 * $urandom_range(22, 0);
      record = make_record(bytes, bytes);
      sent.push_back(record);
      send_record(record, 30, -1, 1'b0);
    end
    u_sink.wait_records(40, 2000, arrived);
    check(arrived, $sformatf("%0d records received of 40", u_sink.records.size()));
    for (int n = 0; n < 40 && u_sink.records.size() != 0; n++) begin
      record_t got;
      bit found;
      u_sink.pop(got, found);
      check(got.size() == sent[n].size(), $sformatf(
            "record %0d: %0d bytes, sent %0d", n, got.size(), sent[n].size()));
      if (got.size() == sent[n].size()) begin
        bit same;
        same = 1'b1;
        foreach (got[k]) if (got[k] != sent[n][k]) same = 1'b0;
        check(same, $sformatf("record %0d bytes differ", n));
      end
    end
    u_sink.ready_low_percent = 0;
  endtask

  task automatic rec_faults();
    int unsigned baseline;
    record_t record;
    bit arrived;
    u_sink.quiet_checks = 1'b1;
    u_sink.ready_low_percent = 50;

    baseline = u_sink.errors;
    record = make_record(80, 80);
    send_record(record, 0, 2, 1'b0);
    repeat (2) @(posedge clk);
    check(u_sink.errors > baseline, "short tkeep not caught");

    baseline = u_sink.errors;
    record   = make_record(96, 112);
    send_record(record, 0, -1, 1'b0);
    repeat (2) @(posedge clk);
    check(u_sink.errors > baseline, "wrong length field not caught");

    baseline = u_sink.errors;
    record   = make_record(64, 64);
    send_record(record, 0, -1, 1'b1);
    repeat (2) @(posedge clk);
    check(u_sink.errors > baseline, "beat changed while stalled not caught");

    u_sink.records.delete();
    u_sink.quiet_checks = 1'b0;
    u_sink.ready_low_percent = 0;
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = SeedDefault;
    void'($urandom(seed));
    for (int k = 0; k < SlaveWords; k++) begin
      slave_mem[k]  = '0;
      expect_mem[k] = '0;
    end
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    @(posedge clk);

    axil_plain();
    axil_random(300);
    axil_reset_cut();
    axil_faults();
    ant_fast();
    ant_cadence();
    ant_file();
    ant_bounded();
    ant_beyond();
    ant_pause();
    ant_fault();
    rec_traffic();
    rec_faults();

    repeat (4) @(posedge clk);
    if (errors == 0 && checks > 0 && u_axil.protocol_checks > 0 && u_ant.checks > 0 && u_sink.checks > 0) begin
      $display("TEST PASSED %0d checks, AXI %0d cycles checked, %0d records, %0d antenna samples",
               checks, u_axil.protocol_checks, u_sink.records_received, u_ant.accepted[0]);
    end else begin
      $display("TEST FAILED %0d errors in %0d checks", errors, checks);
      $fatal(1, "loopback failed");
    end
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "watchdog: loopback did not finish");
  end

endmodule
