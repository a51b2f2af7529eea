module tb_dma_smoke;

  import pyr_pkg::*;

  localparam int unsigned MaxRecords = 32;
  localparam int unsigned MaxWords = 26;
  localparam int unsigned MaxCommits = 32;
  localparam int unsigned QuietCycles = 60;
  localparam longint TimeoutCycles = 200000;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic regs_dp_drain = 1'b0;
  logic regs_dp_clear = 1'b0;
  logic dma_regs_idle;
  logic demap_dma_rec_valid = 1'b0;
  logic dma_demap_rec_ready;
  rec_word_t demap_dma_rec_word = '0;
  logic [NumRings-1:0][63:0] regs_dma_ring_base = '0;
  logic [NumRings-1:0][4:0] regs_dma_ring_log2 = '0;
  logic [NumRings-1:0] regs_dma_ring_enable = '0;
  logic [NumRings-1:0][16:0] regs_dma_ring_tail = '0;
  logic [NumRings-1:0] regs_dma_ring_clear_error = '0;
  logic [NumRings-1:0][16:0] dma_regs_ring_head;
  logic [NumRings-1:0] dma_regs_ring_stopped;
  logic [NumRings-1:0] dma_regs_ring_full_now;
  logic [NumRings-1:0][31:0] dma_regs_ring_drops;
  logic dma_regs_ring_full;
  logic dma_regs_error;
  logic [3:0] m_axi_awid;
  logic [63:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready = 1'b0;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready = 1'b0;
  logic [3:0] m_axi_bid = '0;
  logic [1:0] m_axi_bresp = '0;
  logic m_axi_bvalid = 1'b0;
  logic m_axi_bready;

  always #5 clk = ~clk;

  pyr_dma u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_dp_drain            (regs_dp_drain),
      .regs_dp_clear            (regs_dp_clear),
      .dma_regs_idle            (dma_regs_idle),
      .demap_dma_rec_valid      (demap_dma_rec_valid),
      .dma_demap_rec_ready      (dma_demap_rec_ready),
      .demap_dma_rec_word       (demap_dma_rec_word),
      .regs_dma_ring_base       (regs_dma_ring_base),
      .regs_dma_ring_log2       (regs_dma_ring_log2),
      .regs_dma_ring_enable     (regs_dma_ring_enable),
      .regs_dma_ring_tail       (regs_dma_ring_tail),
      .regs_dma_ring_clear_error(regs_dma_ring_clear_error),
      .dma_regs_ring_head       (dma_regs_ring_head),
      .dma_regs_ring_stopped    (dma_regs_ring_stopped),
      .dma_regs_ring_full_now   (dma_regs_ring_full_now),
      .dma_regs_ring_drops      (dma_regs_ring_drops),
      .dma_regs_ring_full       (dma_regs_ring_full),
      .dma_regs_error           (dma_regs_error),
      .m_axi_awid               (m_axi_awid),
      .m_axi_awaddr             (m_axi_awaddr),
      .m_axi_awlen              (m_axi_awlen),
      .m_axi_awsize             (m_axi_awsize),
      .m_axi_awburst            (m_axi_awburst),
      .m_axi_awcache            (m_axi_awcache),
      .m_axi_awprot             (m_axi_awprot),
      .m_axi_awvalid            (m_axi_awvalid),
      .m_axi_awready            (m_axi_awready),
      .m_axi_wdata              (m_axi_wdata),
      .m_axi_wstrb              (m_axi_wstrb),
      .m_axi_wlast              (m_axi_wlast),
      .m_axi_wvalid             (m_axi_wvalid),
      .m_axi_wready             (m_axi_wready),
      .m_axi_bid                (m_axi_bid),
      .m_axi_bresp              (m_axi_bresp),
      .m_axi_bvalid             (m_axi_bvalid),
      .m_axi_bready             (m_axi_bready)
  );

  // SCOREBOARD
  longint cycle = 0;
  int checks = 0;
  int errors = 0;
  int busy_pct = 0;  // percent of cycles the slave holds a ready low
  int full_pulses = 0;
  int error_pulses = 0;
  int input_waits = 0;
  int close_allocations = 0;  // records kept in consecutive cycles
  bit kept_last_cycle = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
  endtask

  task automatic check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      full_pulses  <= full_pulses + int'(dma_regs_ring_full);
      error_pulses <= error_pulses + int'(dma_regs_error);
      if (demap_dma_rec_valid && !dma_demap_rec_ready) input_waits <= input_waits + 1;
    end
  end

  // Sampled between edges, where the combinational handshake has settled.
  always @(negedge clk) begin
    if (rst_n) begin
      kept_last_cycle <= u_dut.keep_fire;
      if (u_dut.keep_fire && kept_last_cycle) close_allocations <= close_allocations + 1;
    end
  end

  // MEMORY SLAVE
  // AW and W are queued apart, since W may lead its AW. A burst is written once both are in,
  // and its response follows after a random delay, in order.
  logic [127:0] mem[longint];
  longint aw_addr_q[$];
  int aw_len_q[$];
  logic [127:0] w_data_q[$];
  bit w_last_q[$];
  longint b_time_q[$];
  logic [1:0] b_resp_q[$];
  longint err_addr[$];
  int bursts_written = 0;

  always @(negedge clk) begin
    m_axi_awready <= rst_n && ($urandom_range(99) >= busy_pct);
    m_axi_wready  <= rst_n && ($urandom_range(99) >= busy_pct);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_addr_q.push_back(longint'(m_axi_awaddr));
        aw_len_q.push_back(int'(m_axi_awlen));
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_data_q.push_back(m_axi_wdata);
        w_last_q.push_back(m_axi_wlast);
      end
      while (aw_addr_q.size() > 0 && w_data_q.size() > aw_len_q[0]) begin
        longint addr;
        int len;
        logic [1:0] resp;
        addr = aw_addr_q.pop_front();
        len  = aw_len_q.pop_front();
        resp = 2'b00;
        foreach (err_addr[i]) begin
          if (err_addr[i] == addr) begin
            resp = 2'b10;
            err_addr.delete(i);
            break;
          end
        end
        for (int k = 0; k <= len; k++) begin
          logic [127:0] data;
          bit last;
          data = w_data_q.pop_front();
          last = w_last_q.pop_front();
          checks++;
          if (last != (k == len))
            fail($sformatf("burst at %h: wlast %0b on beat %0d of %0d", addr, last, k, len + 1));
          if (resp == 2'b00) mem[(addr>>4)+k] = data;
        end
        bursts_written++;
        b_time_q.push_back(cycle + $urandom_range(1 + busy_pct / 3));
        b_resp_q.push_back(resp);
      end
    end
  end

  // Response driver: one B per written burst, held until taken.
  initial begin
    forever begin
      @(posedge clk);
      if (m_axi_bvalid && m_axi_bready) begin
        void'(b_time_q.pop_front());
        void'(b_resp_q.pop_front());
      end
      #1;
      if (b_time_q.size() > 0 && b_time_q[0] <= cycle) begin
        m_axi_bvalid = 1'b1;
        m_axi_bresp  = b_resp_q[0];
      end else begin
        m_axi_bvalid = 1'b0;
      end
    end
  end

  // CASE DATA
  int num_rings;
  int num_phases;
  int fd_case;
  int fd_expect;

  function automatic logic [127:0] read_hex(input int fd, input string what);
    logic [127:0] value;
    if ($fscanf(fd, "%h", value) != 1) $fatal(1, "reading %s: no number", what);
    return value;
  endfunction

  // RECORD SOURCE
  int rec_ring[MaxRecords];
  int rec_words[MaxRecords];
  logic [RecWordW-1:0] rec_word[MaxRecords][MaxWords];

  task automatic send_record(input int r, input int gap_pct);
    for (int w = 0; w < rec_words[r]; w++) begin
      while ($urandom_range(99) < gap_pct) @(posedge clk);
      #1;
      demap_dma_rec_word.data    = rec_word[r][w];
      demap_dma_rec_word.last    = (w == rec_words[r] - 1);
      demap_dma_rec_word.ring    = RingW'(rec_ring[r]);
      demap_dma_rec_word.carrier = CarrierW'(r);
      demap_dma_rec_valid        = 1'b1;
      do @(posedge clk); while (!dma_demap_rec_ready);
      #1 demap_dma_rec_valid = 1'b0;
    end
  endtask

  task automatic wait_quiet();
    int quiet;
    longint deadline;
    quiet = 0;
    deadline = cycle + TimeoutCycles;
    while (quiet < QuietCycles && cycle < deadline) begin
      @(posedge clk);
      if (dma_regs_idle && !m_axi_awvalid && !m_axi_wvalid && b_time_q.size() == 0 &&
          aw_addr_q.size() == 0)
        quiet++;
      else quiet = 0;
    end
    check(quiet >= QuietCycles, "time-out waiting for the DMA to go idle");
  endtask

  // Record 0 is started with the bus stalled, record 1 waits in the buffer and record 2 is
  // offered during the drain. The soft reset must finish record 0 and discard the other two.
  // Record 3 is offered in the first cycle after the clear.
  task automatic soft_reset(input int busy);
    longint offered;
    busy_pct = 100;
    send_record(0, 0);
    send_record(1, 0);
    repeat (20) @(posedge clk);
    check(!dma_regs_idle, "idle with a record started");
    #1 regs_dp_drain = 1'b1;
    send_record(2, 0);
    busy_pct = busy;
    while (!dma_regs_idle) @(posedge clk);
    #1 regs_dp_clear = 1'b1;
    repeat (2) begin
      @(posedge clk);
      check(!dma_demap_rec_ready, "input ready during the soft reset clear");
    end
    #1;
    regs_dp_clear = 1'b0;
    regs_dp_drain = 1'b0;
    offered = cycle;
    send_record(3, 0);
    check(cycle == offered + longint'(rec_words[3]), $sformatf(
          "first record after the soft reset took %0d cycles for %0d words",
          cycle - offered,
          rec_words[3]
          ));
  endtask

  task automatic run_phase(input int number);
    int enable_mask;
    int drain;
    int clear_mask;
    int num_err;
    int num_records;
    int num_commits;
    int exp_head[NumRings];
    int exp_drops[NumRings];
    int exp_stopped;
    int exp_full;
    int exp_full_pulses;
    int exp_error_pulses;
    int pulses_full_start;
    int pulses_error_start;

    // settings while idle
    enable_mask = int'(read_hex(fd_case, "enable"));
    clear_mask  = int'(read_hex(fd_case, "clear"));
    busy_pct    = int'(read_hex(fd_case, "busy"));
    drain       = int'(read_hex(fd_case, "drain"));
    for (int r = 0; r < NumRings; r++) begin
      regs_dma_ring_tail[r]   = 17'(read_hex(fd_case, "tail"));
      regs_dma_ring_enable[r] = enable_mask[r];
    end
    num_err = int'(read_hex(fd_case, "error count"));
    for (int i = 0; i < num_err; i++)
      err_addr.push_back(longint'(read_hex(fd_case, "error address")));
    num_records = int'(read_hex(fd_case, "record count"));
    if (num_records > MaxRecords) $fatal(1, "too many records");
    for (int i = 0; i < num_records; i++) begin
      rec_ring[i]  = int'(read_hex(fd_case, "ring"));
      rec_words[i] = int'(read_hex(fd_case, "words"));
      for (int w = 0; w < rec_words[i]; w++) rec_word[i][w] = read_hex(fd_case, "word");
    end
    if (clear_mask != 0) begin
      @(posedge clk);
      #1 regs_dma_ring_clear_error = NumRings'(clear_mask);
      @(posedge clk);
      #1 regs_dma_ring_clear_error = '0;
    end
    if (number != 0) begin
      @(posedge clk);
      #1;
    end
    pulses_full_start  = full_pulses;
    pulses_error_start = error_pulses;

    // the first record of the test goes in the first cycle after reset
    if (drain != 0) soft_reset(busy_pct);
    for (int i = (drain != 0) ? 4 : 0; i < num_records; i++) begin
      longint offered;
      offered = cycle;
      send_record(i, (number == 0 && i == 0) ? 0 : busy_pct / 2);
      if (number == 0 && i == 0)
        check(
            cycle == offered + longint'(rec_words[i]), $sformatf(
            "first record after reset took %0d cycles for %0d words", cycle - offered, rec_words[i]
            ));
    end
    wait_quiet();

    // ring state
    for (int r = 0; r < NumRings; r++) exp_head[r] = int'(read_hex(fd_expect, "head"));
    for (int r = 0; r < NumRings; r++) exp_drops[r] = int'(read_hex(fd_expect, "drops"));
    exp_stopped      = int'(read_hex(fd_expect, "stopped"));
    exp_full         = int'(read_hex(fd_expect, "full"));
    exp_full_pulses  = int'(read_hex(fd_expect, "full pulses"));
    exp_error_pulses = int'(read_hex(fd_expect, "error pulses"));
    num_commits      = int'(read_hex(fd_expect, "commits"));
    for (int r = 0; r < NumRings; r++) begin
      check(int'(dma_regs_ring_head[r]) == exp_head[r], $sformatf(
            "phase %0d ring %0d: head %0d, expected %0d",
            number,
            r,
            dma_regs_ring_head[r],
            exp_head[r]
            ));
      check(int'(dma_regs_ring_drops[r]) == exp_drops[r], $sformatf(
            "phase %0d ring %0d: drops %0d, expected %0d",
            number,
            r,
            dma_regs_ring_drops[r],
            exp_drops[r]
            ));
      check(dma_regs_ring_stopped[r] == exp_stopped[r], $sformatf(
            "phase %0d ring %0d: stopped %0b, expected %0b",
            number,
            r,
            dma_regs_ring_stopped[r],
            exp_stopped[r]
            ));
      check(dma_regs_ring_full_now[r] == exp_full[r], $sformatf(
            "phase %0d ring %0d: full %0b, expected %0b",
            number,
            r,
            dma_regs_ring_full_now[r],
            exp_full[r]
            ));
    end
    check(full_pulses - pulses_full_start == exp_full_pulses, $sformatf(
          "phase %0d: %0d full pulses, expected %0d",
          number,
          full_pulses - pulses_full_start,
          exp_full_pulses
          ));
    check(error_pulses - pulses_error_start == exp_error_pulses, $sformatf(
          "phase %0d: %0d error pulses, expected %0d",
          number,
          error_pulses - pulses_error_start,
          exp_error_pulses
          ));
    check(err_addr.size() == 0, $sformatf(
          "phase %0d: %0d planned errors not hit", number, err_addr.size()));
    err_addr.delete();

    // slot contents
    for (int c = 0; c < num_commits; c++) begin
      int index;
      longint slot;
      logic [127:0] desc;
      index = int'(read_hex(fd_expect, "commit record"));
      slot  = longint'(read_hex(fd_expect, "commit slot"));
      desc  = read_hex(fd_expect, "commit descriptor");
      check(mem.exists(slot >> 4) && mem[slot>>4] == desc, $sformatf(
            "phase %0d record %0d: descriptor at %h is %h, expected %h",
            number,
            index,
            slot,
            mem.exists(
                slot >> 4
            ) ? mem[slot>>4] : 'x,
            desc
            ));
      for (int w = 0; w < rec_words[index]; w++) begin
        longint key;
        key = (slot >> 4) + 1 + w;
        check(mem.exists(key) && mem[key] == rec_word[index][w], $sformatf(
              "phase %0d record %0d word %0d at %h differs", number, index, w, key << 4));
      end
    end
    $display("%0d: phase %0d done, %0d records, %0d committed", cycle, number, num_records,
             num_commits);
  endtask

  // MAIN
  initial begin
    string casedir;
    if (!$value$plusargs("casedir=%s", casedir)) $fatal(1, "no +casedir");
    fd_case   = $fopen({casedir, "/dma_case.txt"}, "r");
    fd_expect = $fopen({casedir, "/dma_expect.txt"}, "r");
    if (fd_case == 0 || fd_expect == 0) $fatal(1, "cannot open the case files");
    num_rings = int'(read_hex(fd_case, "ring count"));
    for (int r = 0; r < num_rings; r++) begin
      regs_dma_ring_base[r] = 64'(read_hex(fd_case, "base"));
      regs_dma_ring_log2[r] = 5'(read_hex(fd_case, "log2"));
    end
    num_phases = int'(read_hex(fd_case, "phase count"));

    // a falling edge so that the asynchronous reset acts on the random start state
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    checks++;
    if (m_axi_awvalid || m_axi_wvalid || m_axi_bready || dma_demap_rec_ready)
      fail("valid or ready high in reset");
    #1 rst_n = 1'b1;

    for (int p = 0; p < num_phases; p++) run_phase(p);

    $display("bursts %0d, input wait cycles %0d, full pulses %0d, error pulses %0d",
             bursts_written, input_waits, full_pulses, error_pulses);
    $display("records kept in consecutive cycles %0d", close_allocations);
    check(close_allocations > 0, "no two records were kept in consecutive cycles");
    if (checks == 0) fail("no checks ran");
    if (errors == 0) $display("TEST PASSED %0d checks, %0d bursts", checks, bursts_written);
    else $display("TEST FAILED %0d errors", errors);
    $fclose(fd_case);
    $fclose(fd_expect);
    $finish;
  end

endmodule
