module pyr_axil_master_bfm #(
    parameter int unsigned AddrW = 16,
    parameter int unsigned DataW = 32
) (
    input  logic                 clk,
    input  logic                 rst_n,
    output logic                 awvalid,
    input  logic                 awready,
    output logic [    AddrW-1:0] awaddr,
    output logic [          2:0] awprot,
    output logic                 wvalid,
    input  logic                 wready,
    output logic [    DataW-1:0] wdata,
    output logic [(DataW/8)-1:0] wstrb,
    input  logic                 bvalid,
    output logic                 bready,
    input  logic [          1:0] bresp,
    output logic                 arvalid,
    input  logic                 arready,
    output logic [    AddrW-1:0] araddr,
    output logic [          2:0] arprot,
    input  logic                 rvalid,
    output logic                 rready,
    input  logic [    DataW-1:0] rdata,
    input  logic [          1:0] rresp
);

  localparam int unsigned StrbW = DataW / 8;

  // SETTINGS
  // In random mode AW and W start after independent random delays, so either
  // can lead, and bready and rready are dropped at random while a response waits.
  bit              random_mode = 1'b0;
  int unsigned     max_channel_delay = 4;
  int unsigned     ready_low_percent = 30;
  int unsigned     aw_delay = 0;  // fixed delays, used outside random mode
  int unsigned     w_delay = 0;
  int unsigned     ar_delay = 0;
  int unsigned     b_ready_delay = 0;
  int unsigned     r_ready_delay = 0;
  bit              quiet_checks = 1'b0;  // count protocol faults without reporting them

  // STATUS
  longint unsigned cycle = 0;  // index of the current clock edge
  longint unsigned aw_edge = 0;
  longint unsigned w_edge = 0;
  longint unsigned b_edge = 0;
  longint unsigned ar_edge = 0;
  longint unsigned r_edge = 0;
  bit              aw_done = 1'b0;  // AW of the current write accepted
  bit              w_done = 1'b0;
  bit              ar_done = 1'b0;
  bit              write_aborted = 1'b0;  // the last write was cut by rst_n
  bit              read_aborted = 1'b0;
  int unsigned     writes_done = 0;
  int unsigned     reads_done = 0;
  int unsigned     protocol_errors = 0;
  int unsigned     protocol_checks = 0;

  bit              write_busy = 1'b0;
  bit              read_busy = 1'b0;

  initial begin
    awvalid = 1'b0;
    awaddr  = '0;
    awprot  = '0;
    wvalid  = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    bready  = 1'b0;
    arvalid = 1'b0;
    araddr  = '0;
    arprot  = '0;
    rready  = 1'b0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Every VALID and READY of the master falls at once when rst_n is asserted.
  always @(negedge rst_n) begin
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
  end

  // The tasks sample at the rising edge and drive at the falling edge with
  // blocking assignments. Non-blocking assignments are avoided in them because,
  // in a process with timing controls, Verilator 5.052 keeps the first of two
  // made to one variable in one time step.

  // HELPERS
  function automatic int unsigned pick_delay(input int unsigned fixed);
    if (random_mode) return $urandom_range(max_channel_delay, 0);
    return fixed;
  endfunction

  function automatic bit pick_ready(input int unsigned waited, input int unsigned fixed);
    if (random_mode) return $urandom_range(99, 0) >= ready_low_percent;
    return waited >= fixed;
  endfunction

  function automatic logic [2:0] pick_prot();
    return random_mode ? 3'($urandom) : 3'b000;
  endfunction

  // A transfer may start only at a clock edge with rst_n high.
  task automatic wait_out_of_reset();
    if (!rst_n) begin
      wait (rst_n);
      @(posedge clk);
    end
  endtask

  // One rising edge, or the assertion of rst_n, whichever comes first.
  task automatic step(inout bit aborted);
    @(posedge clk or negedge rst_n);
    if (!rst_n) aborted = 1'b1;
  endtask

  // The falling edge before the next rising edge, unless rst_n is asserted first.
  task automatic drive_point(inout bit aborted);
    @(negedge clk or negedge rst_n);
    if (!rst_n) aborted = 1'b1;
  endtask

  // WRITE
  task automatic write(input logic [AddrW-1:0] addr, input logic [DataW-1:0] data,
                       input logic [StrbW-1:0] strb, output logic [1:0] resp);
    int unsigned delay_aw;
    int unsigned delay_w;
    int unsigned waited;
    bit aborted;
    while (write_busy) @(posedge clk);
    write_busy = 1'b1;
    wait_out_of_reset();
    delay_aw = pick_delay(aw_delay);
    delay_w = pick_delay(w_delay);
    aborted = 1'b0;
    aw_done = 1'b0;
    w_done = 1'b0;
    resp = 2'b00;

    // ADDRESS AND DATA
    fork
      begin : address_phase
        bit cut;
        cut = 1'b0;
        for (int unsigned n = 0; n < delay_aw && !cut; n++) step(cut);
        if (!cut) drive_point(cut);
        if (!cut) begin
          awaddr  = addr;
          awprot  = pick_prot();
          awvalid = 1'b1;
          while (!cut) begin
            step(cut);
            if (!cut && awready) break;
          end
        end
        if (!cut) begin
          aw_edge = cycle;
          aw_done = 1'b1;
          drive_point(cut);
          if (!cut) awvalid = 1'b0;
        end
        if (cut) aborted = 1'b1;
      end
      begin : data_phase
        bit cut;
        cut = 1'b0;
        for (int unsigned n = 0; n < delay_w && !cut; n++) step(cut);
        if (!cut) drive_point(cut);
        if (!cut) begin
          wdata  = data;
          wstrb  = strb;
          wvalid = 1'b1;
          while (!cut) begin
            step(cut);
            if (!cut && wready) break;
          end
        end
        if (!cut) begin
          w_edge = cycle;
          w_done = 1'b1;
          drive_point(cut);
          if (!cut) wvalid = 1'b0;
        end
        if (cut) aborted = 1'b1;
      end
    join

    // RESPONSE
    waited = 0;
    while (!aborted) begin
      bready = pick_ready(waited, b_ready_delay);
      step(aborted);
      if (aborted) break;
      if (bready && bvalid) begin
        resp   = bresp;
        b_edge = cycle;
        break;
      end
      waited++;
      drive_point(aborted);
    end
    if (!aborted) drive_point(aborted);
    if (!aborted) bready = 1'b0;
    write_aborted = aborted;
    if (!aborted) writes_done++;
    write_busy = 1'b0;
  endtask

  // READ
  task automatic read(input logic [AddrW-1:0] addr, output logic [DataW-1:0] data,
                      output logic [1:0] resp);
    int unsigned delay_ar;
    int unsigned waited;
    bit aborted;
    while (read_busy) @(posedge clk);
    read_busy = 1'b1;
    wait_out_of_reset();
    delay_ar = pick_delay(ar_delay);
    aborted = 1'b0;
    ar_done = 1'b0;
    data = '0;
    resp = 2'b00;

    // ADDRESS
    for (int unsigned n = 0; n < delay_ar && !aborted; n++) step(aborted);
    if (!aborted) drive_point(aborted);
    if (!aborted) begin
      araddr  = addr;
      arprot  = pick_prot();
      arvalid = 1'b1;
      while (!aborted) begin
        step(aborted);
        if (!aborted && arready) break;
      end
    end
    if (!aborted) begin
      ar_edge = cycle;
      ar_done = 1'b1;
      drive_point(aborted);
      if (!aborted) arvalid = 1'b0;
    end

    // RESPONSE
    waited = 0;
    while (!aborted) begin
      rready = pick_ready(waited, r_ready_delay);
      step(aborted);
      if (aborted) break;
      if (rready && rvalid) begin
        data   = rdata;
        resp   = rresp;
        r_edge = cycle;
        break;
      end
      waited++;
      drive_point(aborted);
    end
    if (!aborted) drive_point(aborted);
    if (!aborted) rready = 1'b0;
    read_aborted = aborted;
    if (!aborted) reads_done++;
    read_busy = 1'b0;
  endtask

  // HANDSHAKE CHECKER
  // Requests and responses are counted so that a response with nothing
  // outstanding is caught as well as a dropped or changed one.
  int unsigned aw_count = 0;
  int unsigned w_count = 0;
  int unsigned b_count = 0;
  int unsigned ar_count = 0;
  int unsigned r_count = 0;

  function automatic void protocol_fault(input string text);
    protocol_errors++;
    if (!quiet_checks) $error("AXI4-Lite: %s", text);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      protocol_checks <= protocol_checks + 1;
      if (awvalid && awready) aw_count <= aw_count + 1;
      if (wvalid && wready) w_count <= w_count + 1;
      if (arvalid && arready) ar_count <= ar_count + 1;
      if (bvalid && bready) b_count <= b_count + 1;
      if (rvalid && rready) r_count <= r_count + 1;
      if ($isunknown({awready, wready, bvalid, arready, rvalid})) begin
        protocol_fault("handshake output of the slave unknown");
      end
      if (bvalid && $isunknown(bresp)) protocol_fault("bresp unknown while bvalid");
      if (rvalid && $isunknown({rdata, rresp}))
        protocol_fault("rdata or rresp unknown while rvalid");
      if (bvalid && b_count >= aw_count) protocol_fault("bvalid before the write address");
      if (bvalid && b_count >= w_count) protocol_fault("bvalid before the write data");
      if (rvalid && r_count >= ar_count) protocol_fault("rvalid with no read outstanding");
    end
  end

  // The slave must hold bvalid and rvalid low in reset. A reset that is low
  // from time 0 has no falling edge, so it counts from the first clock edge.
  bit reset_applied = 1'b0;

  always @(negedge rst_n) reset_applied <= 1'b1;

  always @(posedge clk) begin
    if (!rst_n && reset_applied && (bvalid || rvalid)) protocol_fault("response valid in reset");
    if (!rst_n) reset_applied <= 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ) && $stable(
      awprot
  ))
  else protocol_fault("awvalid dropped or AW payload changed before awready");

  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ))
  else protocol_fault("wvalid dropped or W payload changed before wready");

  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arprot
  ))
  else protocol_fault("arvalid dropped or AR payload changed before arready");

  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else protocol_fault("bvalid dropped or bresp changed before bready");

  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else protocol_fault("rvalid dropped or R payload changed before rready");

endmodule
