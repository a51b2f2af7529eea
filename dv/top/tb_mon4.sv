// Top-level testbench of the MON4 build against the reference model's records.
module tb_mon4;
  import top_check_pkg::*;

  // LIMITS
  localparam int NumAnt = 4;
  localparam int NumRings = 4;
  localparam int ProtoTaps = 768;
  localparam int MaxRecordBytes = HeaderBytes + 352;
  localparam int SlotBytes = 512;
  localparam int DescBytes = 16;
  localparam int BeatBytes = 16;
  localparam int FifoDepth = 32;  // antenna input FIFO, samples
  localparam int MaxSyncCycles = 16;  // rst_n release to the first transfer
  localparam int HangCycles = 2_000_000;
  localparam int RecordWaitCycles = 900_000;
  localparam int SettleCycles = 160_000;
  localparam int CommitCycles = 4_096 + 1_024;  // idle time before a commit is taken, and a read round
  localparam int AlignCycles = 20_000;  // staggered antennas catching up with the leader
  localparam int PreloadCycles = 1_000;
  localparam int JoinCycles = 800;  // the front end takes a joined sample every 11.9 cycles on average
  localparam int ResamplerReach = 256;  // samples past a window's close that its last word needs
  localparam int CutWindow = 3_000;  // samples before a cut segment's end where the cut may fall
  localparam int ProgressEvery = 500_000;
  localparam int PollCycles = 300;  // software looks at its rings this often
  localparam int StatusCycles = 2_000;  // error response to RING_STATUS
  localparam int StallArm = 64;  // samples before a gap at which the source is told
  localparam int StallMargin = 200;  // cycles before a gap ends by which its stall must be seen
  localparam int StallCleared = 4_000;  // cycles after the input resumes by which STALLED must fall
  localparam int StopSlack = 4;  // cycles after an error response in which a record may still start
  localparam int GeometryHold = 2_500;  // cycles of ENABLE low after a WINDOW or GUARD write
  localparam longint BaseStep = 64'h0000_0000_0100_0000;  // ring bases move by this at each rst_n
  localparam longint Never = 64'h3FFF_FFFF_FFFF_FFFF;

  // REGISTER MAP
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegBuild = 16'h0004;
  localparam logic [15:0] RegCtrl = 16'h0008;
  localparam logic [15:0] RegStatus = 16'h000C;
  localparam logic [15:0] RegIrqStatus = 16'h0010;
  localparam logic [15:0] RegIrqEnable = 16'h0014;
  localparam logic [15:0] RegDropCount = 16'h0018;
  localparam logic [15:0] RegLateCount = 16'h001C;
  localparam logic [15:0] RegClipCount = 16'h0020;
  localparam logic [15:0] RegSuppressCount = 16'h0024;
  localparam logic [15:0] RegRecordCount = 16'h0028;
  localparam logic [15:0] RegStallCount = 16'h002C;
  localparam logic [15:0] RegAgc = 16'h0040;
  localparam logic [15:0] RegWindow = 16'h0044;
  localparam logic [15:0] RegGuard = 16'h0048;
  localparam logic [15:0] RegTimingLoop = 16'h0050;
  localparam logic [15:0] RegUnmapped = 16'h0060;
  localparam logic [15:0] RegRingBase = 16'h0080;
  localparam logic [15:0] RegCarrierBase = 16'h1000;
  localparam logic [15:0] RegProtoBase = 16'h2000;
  localparam logic [15:0] RegBankBase = 16'h8000;
  localparam int RingStride = 'h20;
  localparam int RingBaseLo = 'h00;
  localparam int RingBaseHi = 'h04;
  localparam int RingCfg = 'h08;
  localparam int RingHead = 'h0C;
  localparam int RingTail = 'h10;
  localparam int RingStatus = 'h14;
  localparam int RingDrops = 'h18;
  localparam int CarrierStride = 'h40;
  localparam int BankStride = 'h4000;
  localparam int SetCtrl = 'h00;
  localparam int SetNco = 'h04;
  localparam int SetFrame = 'h08;
  localparam int SetFn = 'h0C;
  localparam int Commit = 'h10;
  localparam int ActCtrl = 'h20;
  localparam int ActNco = 'h24;
  localparam int ActFrame = 'h28;
  localparam int FrameNow = 'h2C;
  localparam int NcoNow = 'h30;

  localparam logic [31:0] IdValue = 32'h5059_5258;
  localparam logic [31:0] BuildValue = 32'h0000_2334;  // four antennas, combiner, DMA output, 35 carriers
  localparam logic [31:0] AgcReset = 32'h0000_1C18;
  localparam logic [31:0] CtrlEnable = 32'h0000_0001;
  localparam logic [31:0] CtrlSoftReset = 32'h0000_0002;
  localparam logic [31:0] CtrlTableBank = 32'h0000_0010;
  localparam logic [31:0] IrqDrop = 32'h0000_0001;
  localparam logic [31:0] IrqLate = 32'h0000_0002;
  localparam logic [31:0] IrqRingFull = 32'h0000_0010;
  localparam logic [31:0] IrqDmaError = 32'h0000_0020;
  localparam logic [31:0] IrqRecord = 32'h0000_0040;
  localparam logic [31:0] IrqStall = 32'h0000_0080;
  localparam logic [31:0] IrqWatched = IrqDrop | IrqLate | IrqRingFull | IrqDmaError | IrqRecord |
      IrqStall;
  localparam logic [31:0] StatusStalled = 32'h0000_0010;
  localparam logic [31:0] StatusAntFull = 32'h0000_0F00;
  localparam logic [31:0] RingEnable = 32'h8000_0000;
  localparam logic [31:0] RingCfgMask = 32'h8000_001F;
  localparam logic [31:0] RingIndexMask = 32'h0001_FFFF;
  localparam logic [31:0] RingStopped = 32'h0000_0001;
  localparam logic [31:0] RingFull = 32'h0000_0002;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;
  localparam logic [2:0] AxiSize = 3'd4;
  localparam logic [1:0] AxiIncr = 2'b01;
  localparam logic [3:0] AxiCache = 4'b0011;

  // CLOCK AND RESET
  // rst_n falls before the first clock edge, so every flop starts from its reset
  // and not from the random initial state.
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  initial begin
    #1 rst_n = 1'b0;
    #4;
    forever #1 clk = ~clk;
  end

  // A flop with an asynchronous reset sees only a falling reset edge in simulation. The
  // synchronized reset can start low from a random start value and give none, so it is
  // held high until rst_n falls.
  initial begin
    force u_dut.core_rst_n = 1'b1;
    #1 release u_dut.core_rst_n;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic                    irq;
  logic [NumAnt-1:0]       ant_tvalid;
  logic [NumAnt-1:0]       ant_tready;
  logic [NumAnt-1:0][31:0] ant_tdata;
  logic                    axil_awvalid;
  logic                    axil_awready;
  logic [      15:0]       axil_awaddr;
  logic [       2:0]       axil_awprot;
  logic                    axil_wvalid;
  logic                    axil_wready;
  logic [      31:0]       axil_wdata;
  logic [       3:0]       axil_wstrb;
  logic                    axil_bvalid;
  logic                    axil_bready;
  logic [       1:0]       axil_bresp;
  logic                    axil_arvalid;
  logic                    axil_arready;
  logic [      15:0]       axil_araddr;
  logic [       2:0]       axil_arprot;
  logic                    axil_rvalid;
  logic                    axil_rready;
  logic [      31:0]       axil_rdata;
  logic [       1:0]       axil_rresp;
  logic [       3:0]       axi_awid;
  logic [      63:0]       axi_awaddr;
  logic [       7:0]       axi_awlen;
  logic [       2:0]       axi_awsize;
  logic [       1:0]       axi_awburst;
  logic [       3:0]       axi_awcache;
  logic [       2:0]       axi_awprot;
  logic                    axi_awvalid;
  logic                    axi_awready;
  logic [     127:0]       axi_wdata;
  logic [      15:0]       axi_wstrb;
  logic                    axi_wlast;
  logic                    axi_wvalid;
  logic                    axi_wready;
  logic [       3:0]       axi_bid;
  logic [       1:0]       axi_bresp;
  logic                    axi_bvalid;
  logic                    axi_bready;

  pyr_mon4_top u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .irq               (irq),
      .s_axis_ant0_tvalid(ant_tvalid[0]),
      .s_axis_ant0_tready(ant_tready[0]),
      .s_axis_ant0_tdata (ant_tdata[0]),
      .s_axis_ant1_tvalid(ant_tvalid[1]),
      .s_axis_ant1_tready(ant_tready[1]),
      .s_axis_ant1_tdata (ant_tdata[1]),
      .s_axis_ant2_tvalid(ant_tvalid[2]),
      .s_axis_ant2_tready(ant_tready[2]),
      .s_axis_ant2_tdata (ant_tdata[2]),
      .s_axis_ant3_tvalid(ant_tvalid[3]),
      .s_axis_ant3_tready(ant_tready[3]),
      .s_axis_ant3_tdata (ant_tdata[3]),
      .s_axil_awvalid    (axil_awvalid),
      .s_axil_awready    (axil_awready),
      .s_axil_awaddr     (axil_awaddr),
      .s_axil_awprot     (axil_awprot),
      .s_axil_wvalid     (axil_wvalid),
      .s_axil_wready     (axil_wready),
      .s_axil_wdata      (axil_wdata),
      .s_axil_wstrb      (axil_wstrb),
      .s_axil_bvalid     (axil_bvalid),
      .s_axil_bready     (axil_bready),
      .s_axil_bresp      (axil_bresp),
      .s_axil_arvalid    (axil_arvalid),
      .s_axil_arready    (axil_arready),
      .s_axil_araddr     (axil_araddr),
      .s_axil_arprot     (axil_arprot),
      .s_axil_rvalid     (axil_rvalid),
      .s_axil_rready     (axil_rready),
      .s_axil_rdata      (axil_rdata),
      .s_axil_rresp      (axil_rresp),
      .m_axi_awid        (axi_awid),
      .m_axi_awaddr      (axi_awaddr),
      .m_axi_awlen       (axi_awlen),
      .m_axi_awsize      (axi_awsize),
      .m_axi_awburst     (axi_awburst),
      .m_axi_awcache     (axi_awcache),
      .m_axi_awprot      (axi_awprot),
      .m_axi_awvalid     (axi_awvalid),
      .m_axi_awready     (axi_awready),
      .m_axi_wdata       (axi_wdata),
      .m_axi_wstrb       (axi_wstrb),
      .m_axi_wlast       (axi_wlast),
      .m_axi_wvalid      (axi_wvalid),
      .m_axi_wready      (axi_wready),
      .m_axi_bid         (axi_bid),
      .m_axi_bresp       (axi_bresp),
      .m_axi_bvalid      (axi_bvalid),
      .m_axi_bready      (axi_bready)
  );

  // BUS-FUNCTIONAL MODELS
  pyr_ant_source_bfm #(
      .NumAnt(NumAnt)
  ) u_ant (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(ant_tvalid),
      .tdata (ant_tdata),
      .tready(ant_tready)
  );

  pyr_axil_master_bfm u_axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(axil_awvalid),
      .awready(axil_awready),
      .awaddr (axil_awaddr),
      .awprot (axil_awprot),
      .wvalid (axil_wvalid),
      .wready (axil_wready),
      .wdata  (axil_wdata),
      .wstrb  (axil_wstrb),
      .bvalid (axil_bvalid),
      .bready (axil_bready),
      .bresp  (axil_bresp),
      .arvalid(axil_arvalid),
      .arready(axil_arready),
      .araddr (axil_araddr),
      .arprot (axil_arprot),
      .rvalid (axil_rvalid),
      .rready (axil_rready),
      .rdata  (axil_rdata),
      .rresp  (axil_rresp)
  );

  pyr_axi_mem_bfm u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (axi_awid),
      .awaddr (axi_awaddr),
      .awlen  (axi_awlen),
      .awsize (axi_awsize),
      .awburst(axi_awburst),
      .awvalid(axi_awvalid),
      .awready(axi_awready),
      .wdata  (axi_wdata),
      .wstrb  (axi_wstrb),
      .wlast  (axi_wlast),
      .wvalid (axi_wvalid),
      .wready (axi_wready),
      .bid    (axi_bid),
      .bresp  (axi_bresp),
      .bvalid (axi_bvalid),
      .bready (axi_bready)
  );

  // CASE SETTINGS
  string casedir;
  int cadence_num = 225;
  int cadence_den = 8;
  int mem_random = 0;
  longint cycle_limit = 0;  // the run fails past this cycle
  bit preload = 1'b0;  // soft resets start with samples of the next segment in the FIFOs
  int preload_count[NumAnt];
  bit drop_free = 1'b1;
  longint record_lag = 3000;
  int num_segments = 0;
  longint segment_samples[$];
  string segment_end[$];
  int segment_events[$];  // segment of each event
  longint event_sample[$];
  string event_kind[$];
  int event_ring[$];
  int segment_actions[$];  // register writes and input gaps at a sample of a segment
  longint action_sample[$];
  string action_kind[$];
  longint action_first[$];
  longint action_second[$];
  bit stall_checks = 1'b0;  // STALL_COUNT, STATUS.STALLED and the STALL interrupt are checked
  bit both_banks = 1'b0;  // the idle bank 0 gets the case's tables too
  int expect_suppress = 0;  // SUPPRESS_COUNT at the end of a drained segment
  int stalls_seen = 0;
  string source_mode = "lockstep";
  bit mode_open = 1'b0;  // a span of one source mode is being measured

  // Register images
  logic [15:0] table_offset[$];
  logic [31:0] table_value[$];
  logic [17:0] proto[ProtoTaps];
  logic [15:0] global_offset[$];
  logic [31:0] global_value[$];
  int carrier_number[$];
  logic [31:0] carrier_ctrl[NumCarriers];
  logic [31:0] carrier_nco[NumCarriers];
  logic [31:0] carrier_frame[NumCarriers];
  logic [31:0] carrier_fn[NumCarriers];
  bit carrier_on[NumCarriers];
  logic [63:0] ring_base_plan[NumRings];
  logic [31:0] ring_cfg_plan[NumRings];
  int active_bank = 0;
  int hard_resets = 0;

  // EXPECTED RECORDS
  expected_record by_key[longint];
  int current_segment = 0;


  function automatic longint key_of(input int segment, input int carrier, input int frame,
                                    input int slot);
    return (longint'(segment) << 40) | (longint'(carrier) << 32) | (longint'(frame) << 3) |
        longint'(slot);
  endfunction

  function automatic int ring_of_carrier(input int carrier);
    return int'(carrier_ctrl[carrier][17:16]);
  endfunction

  // FILES
  function automatic int open_case_file(input string name);
    int fd;
    fd = $fopen({casedir, "/", name}, "r");
    if (fd == 0) begin
      errors++;
      $error("cannot open %s/%s", casedir, name);
    end
    return fd;
  endfunction

  task automatic read_plan();
    int fd;
    int got;
    string word;
    int segment;
    int records;
    int ring;
    longint value;
    string text;
    fd = open_case_file("plan.txt");
    if (fd == 0) return;
    while (!$feof(
        fd
    )) begin
      got = $fscanf(fd, "%s", word);
      if (got != 1) break;
      case (word)
        "cadence": got = $fscanf(fd, "%d %d", cadence_num, cadence_den);
        "mem_random": got = $fscanf(fd, "%d", mem_random);
        "cycle_limit": got = $fscanf(fd, "%d", cycle_limit);
        "preload": begin
          preload = 1'b1;
          for (int a = 0; a < NumAnt; a++) got = $fscanf(fd, "%d", preload_count[a]);
          check(got == 1, "plan: preload unreadable");
        end
        "zero_errors": got = $fscanf(fd, "%d", zero_errors);
        "both_banks": got = $fscanf(fd, "%d", both_banks);
        "drop_free": got = $fscanf(fd, "%d", drop_free);
        "record_lag": got = $fscanf(fd, "%d", record_lag);
        "segments": got = $fscanf(fd, "%d", num_segments);
        "segment": begin
          got = $fscanf(fd, "%d %d %s %d", segment, value, text, records);
          segment_samples.push_back(value);
          segment_end.push_back(text);
        end
        "event": begin
          got = $fscanf(fd, "%d %d %s %d", segment, value, text, ring);
          segment_events.push_back(segment);
          event_sample.push_back(value);
          event_kind.push_back(text);
          event_ring.push_back(ring);
        end
        "action": begin
          longint first;
          longint second;
          got = $fscanf(fd, "%d %d %s %d %d", segment, value, text, first, second);
          check(got == 5, "plan: action unreadable");
          segment_actions.push_back(segment);
          action_sample.push_back(value);
          action_kind.push_back(text);
          action_first.push_back(first);
          action_second.push_back(second);
        end
        "expect": begin
          got = $fscanf(fd, "%s %d", text, value);
          case (text)
            "stall_checks": stall_checks = value != 0;
            "burst_errors": burst_errors = int'(value);
            "detected_ppm": detected_ppm = int'(value);
            "suppress": expect_suppress = int'(value);
            "ambiguous_ppm": ambiguous_ppm = int'(value);
            "error_ppm": error_ppm = int'(value);
            default: check(1'b0, $sformatf("plan: unknown expectation %s", text));
          endcase
        end
        default: check(1'b0, $sformatf("unknown plan entry %s", word));
      endcase
    end
    $fclose(fd);
    check(num_segments == segment_samples.size() && num_segments > 0, "plan has no segment");
  endtask

  task automatic read_images();
    int fd;
    int got;
    logic [31:0] offset;
    logic [31:0] value;
    logic [31:0] high;
    int number;
    fd = open_case_file("tables0.txt");
    if (fd == 0) return;
    while ($fscanf(
        fd, "%h %h", offset, value
    ) == 2) begin
      table_offset.push_back(offset[15:0]);
      table_value.push_back(value);
    end
    $fclose(fd);
    $readmemh({casedir, "/proto.hex"}, proto);
    fd = open_case_file("globals.txt");
    if (fd == 0) return;
    while ($fscanf(
        fd, "%h %h", offset, value
    ) == 2) begin
      global_offset.push_back(offset[15:0]);
      global_value.push_back(value);
      if (offset[15:0] == RegTimingLoop) begin
        timing_shift = int'(value[3:0]);
        ramp_max = int'(value[15:8]);
      end
      if (offset[15:0] == RegGuard) guard_point = int'(value[9:0]);
      if (offset[15:0] == RegWindow) begin
        window_pre = int'(value[4:0]);
        window_len = int'(value[15:8]);
      end
    end
    $fclose(fd);
    fd = open_case_file("carriers.txt");
    if (fd == 0) return;
    for (int c = 0; c < NumCarriers; c++) carrier_on[c] = 1'b0;
    while ($fscanf(
        fd, "%d", number
    ) == 1) begin
      got = $fscanf(
          fd,
          "%h %h %h %h",
          carrier_ctrl[number],
          carrier_nco[number],
          carrier_frame[number],
          carrier_fn[number]
      );
      carrier_on[number] = 1'b1;
      carrier_number.push_back(number);
    end
    $fclose(fd);
    fd = open_case_file("rings.txt");
    if (fd == 0) return;
    while ($fscanf(
        fd, "%d", number
    ) == 1) begin
      got = $fscanf(fd, "%h %h %h", value, high, offset);
      ring_base_plan[number] = {high, value};
      ring_cfg_plan[number] = offset;
    end
    $fclose(fd);
  endtask

  task automatic read_expected(input int segment);
    int fd;
    fd = open_case_file($sformatf("seg%0d_expected.txt", segment));
    if (fd == 0) return;
    read_records(fd, segment);
    $fclose(fd);
  endtask

  // REGISTER ACCESS
  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [1:0] want = RespOkay);
    logic [1:0] resp;
    u_axil.write(addr, data, 4'hF, resp);
    check(resp == want, $sformatf(
          "write 0x%04h = 0x%08h: response %0d, expected %0d", addr, data, resp, want));
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data,
                          input logic [1:0] want = RespOkay);
    logic [1:0] resp;
    u_axil.read(addr, data, resp);
    check(resp == want, $sformatf("read 0x%04h: response %0d, expected %0d", addr, resp, want));
  endtask

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] want,
                            input logic [31:0] mask, input string what);
    logic [31:0] data;
    reg_read(addr, data);
    check((data & mask) == (want & mask), $sformatf(
          "%s (0x%04h) reads 0x%08h, expected 0x%08h", what, addr, data & mask, want & mask));
  endtask

  function automatic logic [15:0] carrier_reg(input int carrier, input int offset);
    return RegCarrierBase + 16'(CarrierStride * carrier + offset);
  endfunction

  function automatic logic [15:0] bank_reg(input int bank, input logic [15:0] offset);
    return RegBankBase + 16'(BankStride * bank) + offset;
  endfunction

  function automatic logic [15:0] ring_reg(input int ring, input int offset);
    return RegRingBase + 16'(RingStride * ring + offset);
  endfunction

  // ACTIVITY MONITORS
  // The block joins the antennas' samples behind their FIFOs, so the input sample
  // count is the count of the slowest antenna.
  longint antenna_accepted[NumAnt];  // since the last rst_n
  longint fed_base = 0;  // joined count at the start of the current stream
  bit inputs_held = 1'b0;  // between a soft reset write and its end
  longint unsigned held_accept = 0;  // first sample accepted while held, 0 for none
  longint unsigned last_progress = 0;

  function automatic longint joined();
    longint low;
    low = antenna_accepted[0];
    for (int a = 1; a < NumAnt; a++) if (antenna_accepted[a] < low) low = antenna_accepted[a];
    return low;
  endfunction

  function automatic longint fed();
    return joined() - fed_base;
  endfunction

  function automatic longint antenna_fed(input int a);
    return antenna_accepted[a] - fed_base;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < NumAnt; a++) antenna_accepted[a] <= 0;
    end else begin
      for (int a = 0; a < NumAnt; a++) begin
        if (ant_tvalid[a] && ant_tready[a]) antenna_accepted[a] <= antenna_accepted[a] + 1;
      end
      if ((|(ant_tvalid & ant_tready)) && inputs_held && held_accept == 0) held_accept <= cycle;
    end
  end

  always @(posedge clk) begin
    if ((|(ant_tvalid & ant_tready)) || (axi_wvalid && axi_wready) ||
        (axil_bvalid && axil_bready) || (axil_rvalid && axil_rready)) begin
      last_progress <= cycle;
    end
  end

  // Every VALID and READY output is low while rst_n is asserted. The first edge
  // of a reset is left out, because a flop behind the reset synchronizer that
  // starts with the synchronized reset already low is cleared only by that edge.
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    reset_seen <= !rst_n;
    if (!rst_n && reset_seen) begin
      if ((|ant_tready) || axil_awready || axil_wready || axil_arready || axil_bvalid ||
          axil_rvalid || axi_awvalid || axi_wvalid || axi_bready) begin
        check(1'b0, "a VALID or READY output is high in reset");
      end
    end
  end

  // Watchdogs
  always @(posedge clk) begin
    if (cycle - last_progress > HangCycles) begin
      errors++;
      $error("no sample, DMA beat or register response for %0d cycles", HangCycles);
      finish();
    end
    if (cycle_limit != 0 && longint'(cycle) > cycle_limit) begin
      errors++;
      $error("cycle limit of %0d reached", cycle_limit);
      finish();
    end
    if (cycle % ProgressEvery == 0 && cycle != 0) begin
      $display("cycle %0d: segment %0d, %0d samples, %0d records, %0d checks, %0d errors", cycle,
               current_segment, fed(), records_checked, checks, errors);
      $fflush();
    end
  end

  // RINGS
  // The testbench is the software of the rings. It keeps its own view of every
  // ring from the writes it sees: head from the descriptors answered OKAY, the
  // record bodies open in each slot, and the tail it has written.
  class ring_state;
    logic [63:0] base;
    int slots;
    bit enabled;
    int tail;  // modulo 2 slots
    int head;
    int descriptors_pending;
    longint last_sequence;
    bit restart_allowed;  // a soft reset came since the last descriptor
    bit held;  // software does not read the ring
    bit full_seen;
    bit stopped;  // an error response came and was not yet cleared
    longint unsigned stop_cycle;
    bit error_armed;
    bit error_hit;
    int next_index;  // into order
    expected_record order[$];  // records of every segment in the model's order
    longint carry[int];  // RING_DROPS after the soft reset that starts a segment
    longint drop_from[$];
    longint drop_to[$];
    bit body_open[];
    longint unsigned body_start[];  // cycle in which the record's first body address was offered
    int body_bytes[];
    int body_outstanding[];
    bit body_error[];
    int slot_length[];
    int slot_segment[];
    int delivered;
    int dropped;
    longint overruns;
    bit restarted;  // the sequence began again at 1 after a soft reset

    function new();
      slots = 2;
      delivered = 0;
      dropped = 0;
      overruns = 0;
      restarted = 1'b0;
      next_index = 0;
    endfunction

    function void configure(input logic [63:0] ring_base, input int ring_slots, input bit on);
      base = ring_base;
      slots = ring_slots;
      enabled = on;
      tail = 0;
      head = 0;
      descriptors_pending = 0;
      last_sequence = 0;
      restart_allowed = 1'b0;
      held = 1'b0;
      full_seen = 1'b0;
      stopped = 1'b0;
      error_armed = 1'b0;
      error_hit = 1'b0;
      body_open = new[slots];
      body_start = new[slots];
      body_bytes = new[slots];
      body_outstanding = new[slots];
      body_error = new[slots];
      slot_length = new[slots];
      slot_segment = new[slots];
      foreach (body_open[s]) begin
        body_open[s] = 1'b0;
        body_start[s] = 0;
        body_bytes[s] = 0;
        body_outstanding[s] = 0;
        body_error[s] = 1'b0;
        slot_length[s] = 0;
        slot_segment[s] = 0;
      end
    endfunction

    // Slots holding a descriptor that software has not taken yet.
    function bit software_owns(input int slot);
      int count;
      count = (head - tail + 2 * slots) % (2 * slots);
      for (int k = 0; k < count; k++) begin
        if ((tail + k) % slots == slot) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit contains(input logic [63:0] addr);
      return addr >= base && addr < base + 64'(slots) * 64'(SlotBytes);
    endfunction
  endclass

  ring_state rings[NumRings];
  int dma_segment = 0;  // segment that the records written now belong to

  typedef struct {
    int ring;
    int slot;
    bit descriptor;
    int bytes;
  } dma_write_t;

  dma_write_t dma_writes[$];  // addresses taken, responses outstanding, in order

  // The failed record and every younger one of the ring are dropped, and their
  // slots will be filled again, so their open bodies are forgotten. Older records
  // of the ring go on to their descriptors.
  function automatic void dma_stop(input ring_state rs, input int slot);
    int oldest;
    int s;
    if (!rs.stopped) begin
      rs.stopped = 1'b1;
      rs.stop_cycle = cycle;
      oldest = (rs.head + rs.descriptors_pending) % rs.slots;
      for (int k = 0; k < rs.slots; k++) begin
        s = (slot + k) % rs.slots;
        if (k > 0 && s == oldest) break;
        rs.body_open[s] = 1'b0;
      end
    end
    check(rs.error_armed, "error response that was never armed");
    rs.error_hit = 1'b1;
  endfunction

  function automatic void dma_response(input logic [1:0] resp);
    dma_write_t write;
    ring_state  rs;
    if (dma_writes.size() == 0) begin
      check(1'b0, "DMA write response with no write outstanding");
      return;
    end
    write = dma_writes.pop_front();
    if (write.ring < 0) return;
    rs = rings[write.ring];
    if (write.descriptor) begin
      rs.descriptors_pending--;
      if (resp == RespOkay) begin
        rs.head = (rs.head + 1) % (2 * rs.slots);
        rs.slot_length[write.slot] = write.bytes;
        rs.slot_segment[write.slot] = dma_segment;
      end else begin
        dma_stop(rs, write.slot);
      end
    end else begin
      rs.body_outstanding[write.slot]--;
      if (resp != RespOkay) begin
        rs.body_error[write.slot] = 1'b1;
        dma_stop(rs, write.slot);
      end
    end
  endfunction

  function automatic void dma_request(input logic [63:0] addr, input logic [7:0] len,
                                      input logic [3:0] id, input logic [2:0] size,
                                      input logic [1:0] burst, input logic [3:0] cache,
                                      input logic [2:0] prot, input longint unsigned offered);
    dma_write_t write;
    ring_state rs;
    int r;
    int slot;
    int offset;
    int bytes;
    string where;
    bytes = (int'(len) + 1) * BeatBytes;
    check(id == 0 && size == AxiSize && burst == AxiIncr && cache == AxiCache && prot == 0,
          $sformatf(
          "DMA write to 0x%0h: awid %0d awsize %0d awburst %0d awcache %b awprot %0d",
          addr,
          id,
          size,
          burst,
          cache,
          prot
          ));
    r = -1;
    for (int k = 0; k < NumRings; k++) if (rings[k].contains(addr)) r = k;
    write.ring = r;
    write.slot = 0;
    write.descriptor = 1'b0;
    write.bytes = bytes;
    if (r < 0) begin
      check(1'b0, $sformatf("DMA write to 0x%0h, outside every ring", addr));
      dma_writes.push_back(write);
      return;
    end
    rs = rings[r];
    slot = int'((addr - rs.base) / SlotBytes);
    offset = int'((addr - rs.base) % SlotBytes);
    write.slot = slot;
    where = $sformatf("DMA write to ring %0d slot %0d offset %0d", r, slot, offset);
    check(rs.enabled, $sformatf("%s: the ring is not enabled", where));
    check(!rs.software_owns(slot), $sformatf(
          "%s: software has not returned the slot (tail %0d, head %0d)", where, rs.tail, rs.head));
    if (offset == 0) begin
      write.descriptor = 1'b1;
      write.bytes = rs.body_bytes[slot];
      check(len == 0, $sformatf("%s: descriptor of %0d beats", where, int'(len) + 1));
      check(slot == (rs.head + rs.descriptors_pending) % rs.slots, $sformatf(
            "%s: descriptor, but the next slot is %0d",
            where,
            (rs.head + rs.descriptors_pending) % rs.slots
            ));
      check(rs.body_open[slot] && rs.body_outstanding[slot] == 0 && !rs.body_error[slot], $sformatf(
            "%s: descriptor before every body write of its record returned OKAY", where));
      check(rs.body_bytes[slot] >= HeaderBytes && rs.body_bytes[slot] <= MaxRecordBytes, $sformatf(
            "%s: descriptor after %0d body bytes", where, rs.body_bytes[slot]));
      check(!rs.stopped || rs.body_start[slot] <= rs.stop_cycle + StopSlack, $sformatf(
            "%s: descriptor for a record started after an error stopped the ring", where));
      rs.body_open[slot] = 1'b0;
      rs.descriptors_pending++;
    end else begin
      if (offset == DescBytes) begin
        check(!rs.body_open[slot] || rs.body_error[slot], $sformatf(
              "%s: record started in a slot with another record open", where));
        rs.body_open[slot]  = 1'b1;
        rs.body_start[slot] = offered;
        rs.body_bytes[slot] = 0;
        rs.body_error[slot] = 1'b0;
      end
      check(rs.body_open[slot] && offset == DescBytes + rs.body_bytes[slot], $sformatf(
            "%s: body out of sequence, %0d bytes written before it", where, rs.body_bytes[slot]));
      check(offset + bytes <= DescBytes + MaxRecordBytes, $sformatf(
            "%s: %0d bytes run past the largest record", where, bytes));
      rs.body_bytes[slot] += bytes;
      rs.body_outstanding[slot]++;
    end
    dma_writes.push_back(write);
  endfunction

  // Responses come in order (awid is always 0), so one queue pairs them with their
  // writes. A response and an address in the same cycle are taken in that order.
  bit dma_strobe_error = 1'b0;
  bit aw_offered = 1'b0;
  longint unsigned aw_offered_cycle = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_writes.delete();
      aw_offered <= 1'b0;
    end else begin
      aw_offered <= axi_awvalid && !axi_awready;
      if (axi_awvalid && !aw_offered) aw_offered_cycle <= cycle;
      if (axi_wvalid && axi_wready && axi_wstrb != '1 && !dma_strobe_error) begin
        check(1'b0, $sformatf("DMA beat with wstrb %b", axi_wstrb));
        dma_strobe_error = 1'b1;
      end
      if (axi_bvalid && axi_bready) dma_response(axi_bresp);
      if (axi_awvalid && axi_awready) begin
        dma_request(axi_awaddr, axi_awlen, axi_awid, axi_awsize, axi_awburst, axi_awcache,
                    axi_awprot, aw_offered ? aw_offered_cycle : cycle);
      end
    end
  end

  function automatic bit dma_busy();
    return dma_writes.size() != 0 || axi_awvalid || axi_wvalid;
  endfunction

  // SCOREBOARD STATE
  // Loop state of a carrier is kept per segment, because a held ring can hand over
  // records of a segment after the next one has started.
  carrier_state states[longint];

  function automatic carrier_state state_of(input int segment, input int carrier);
    longint key;
    key = longint'(segment) * NumCarriers + longint'(carrier);
    if (!states.exists(key)) states[key] = new();
    return states[key];
  endfunction

  // Figures
  int records_seen[int];
  int records_dropped[int];
  int records_clipped[int];
  int descriptors_read = 0;

  // Every record of every segment is found by its key, and each ring lists the
  // records of its carriers in the model's order, which is the order in which the
  // DMA must take them.
  function automatic void index_records();
    expected_record rec;
    int r;
    for (int k = 0; k < NumRings; k++) rings[k] = new();
    foreach (expected[k]) begin
      rec = expected[k];
      by_key[key_of(rec.segment, rec.carrier, rec.frame, rec.slot)] = rec;
      r = ring_of_carrier(rec.carrier);
      rec.ring_index = rings[r].order.size();
      rings[r].order.push_back(rec);
    end
  endfunction

  // Spans of input samples, by window close, in which a record of a ring may be
  // dropped: from the hold, the armed error or the start of a disabled ring, until
  // the release, the clear or the enable, plus the time a record takes to reach
  // the DMA.
  function automatic void load_segment(input int segment, input bit after_rst);
    longint open_at[NumRings];
    ring_state rs;
    for (int r = 0; r < NumRings; r++) begin
      rs = rings[r];
      rs.drop_from.delete();
      rs.drop_to.delete();
      open_at[r] = rs.enabled ? Never : -Never;
      if (after_rst) begin
        while (rs.next_index < rs.order.size() && rs.order[rs.next_index].segment < segment)
        rs.next_index++;
      end
    end
    foreach (event_kind[k]) begin
      int r;
      if (segment_events[k] != segment) continue;
      r = event_ring[k];
      case (event_kind[k])
        "hold": open_at[r] = event_sample[k];
        "error_body", "error_desc": open_at[r] = event_sample[k] - record_lag;
        "release", "clear", "enable": begin
          rings[r].drop_from.push_back(open_at[r] == Never ? -Never : open_at[r]);
          rings[r].drop_to.push_back(event_sample[k] + record_lag);
          open_at[r] = Never;
        end
        default: check(1'b0, $sformatf("unknown event %s", event_kind[k]));
      endcase
    end
    for (int r = 0; r < NumRings; r++) begin
      if (open_at[r] != Never) begin
        rings[r].drop_from.push_back(open_at[r]);
        rings[r].drop_to.push_back(Never);
      end
    end
    current_segment = segment;
    records_seen[segment] = 0;
    records_dropped[segment] = 0;
    records_clipped[segment] = 0;
  endfunction

  function automatic void mark_dropped(input int r, input expected_record exp);
    ring_state rs;
    carrier_state cs;
    bit allowed;
    rs = rings[r];
    allowed = 1'b0;
    foreach (rs.drop_from[k]) begin
      if (exp.close_sample >= rs.drop_from[k] && exp.close_sample <= rs.drop_to[k]) allowed = 1'b1;
    end
    check(allowed, $sformatf(
          "record carrier %0d frame %0d slot %0d (window closed at sample %0d) dropped on ring %0d, which was neither held full, stopped nor disabled",
          exp.carrier,
          exp.frame,
          exp.slot,
          exp.close_sample,
          r
          ));
    exp.dropped = 1'b1;
    rs.dropped++;
    records_dropped[exp.segment]++;

    // The block's loops took this record's estimates, which software never sees. The
    // model's stand in for them, and the carrier's NCO word is no longer rebuilt
    // exactly: the record's own word is used from here on.
    cs = state_of(exp.segment, exp.carrier);
    cs.blind = 1'b1;
    if (!(exp.flags & ((1 << FlagNoBurst) | (1 << FlagAmbiguous)))) begin
      cs.pending_g.push_back(exp.g);
      cs.pending_timing.push_back(ramp_of(exp.timing));
      cs.pending_freq.push_back(
          ((exp.flags >> FlagLoopsUpdated) & 1) ? exp.sets[0].freq_error : NoEstimate);
    end
  endfunction

  // Overruns of a descriptor: the ring's records that the model has between the last
  // one written and this one, all dropped, plus the count kept over a soft reset
  // when this is the ring's first record of its segment. Records of an earlier
  // segment that never came were cut by the reset and are not counted.
  function automatic void account_ring(input int r, input expected_record exp,
                                       input longint overruns, input string where);
    ring_state rs;
    int missing;
    int lost;
    bit first_of_segment;
    longint carry;
    rs = rings[r];
    if (exp.ring_index < rs.next_index) begin
      check(1'b0, $sformatf(
            "%s: written after a record of ring %0d that the model closes later", where, r));
      return;
    end
    missing = 0;
    lost = 0;
    first_of_segment = rs.next_index == 0 || rs.order[rs.next_index-1].segment != exp.segment ||
        !rs.order[rs.next_index-1].seen && !rs.order[rs.next_index-1].dropped;
    for (int k = rs.next_index; k < exp.ring_index; k++) begin
      if (rs.order[k].segment < exp.segment) begin
        lost++;
        first_of_segment = 1'b1;
      end else begin
        mark_dropped(r, rs.order[k]);
        missing++;
      end
    end
    carry = 0;
    if (first_of_segment && rs.carry.exists(exp.segment)) carry = rs.carry[exp.segment];
    if (first_of_segment && exp.segment > 0 && rs.carry.exists(exp.segment)) begin
      check(carry <= longint'(lost) + longint'(missing), $sformatf(
            "%s: %0d drops kept over the soft reset, but only %0d records of ring %0d were left",
            where,
            carry,
            lost,
            r
            ));
    end
    check(overruns == carry + longint'(missing), $sformatf(
          "%s: overruns %0d, expected %0d (%0d kept over a soft reset, %0d records of ring %0d dropped before it)",
          where,
          overruns,
          carry + longint'(missing),
          carry,
          missing,
          r
          ));
    rs.overruns += overruns;
    rs.delivered++;
    rs.next_index = exp.ring_index + 1;
  endfunction

  // RECORD CHECKS
  task automatic check_record(input logic [7:0] bytes[], input int segment, input int ring,
                              input longint overruns);
    int carrier;
    int g;
    bit found;
    string where;
    expected_record exp;
    carrier_state cs;

    if (!check_format(bytes)) return;
    carrier = field_u(bytes, 3, 1);
    where = where_of(bytes);

    // MATCH
    found = by_key.exists(key_of(segment, carrier, field_u(bytes, 4, 4), field_u(bytes, 8, 1)));
    check(found, $sformatf("%s: no such record expected in segment %0d", where, segment));
    if (!found) return;
    exp = by_key[key_of(segment, carrier, field_u(bytes, 4, 4), field_u(bytes, 8, 1))];
    check(!exp.seen, $sformatf("%s: received twice", where));
    exp.seen = 1'b1;
    records_checked++;
    records_seen[segment]++;
    if ((field_u(bytes, 11, 1) >> FlagClipped) & 1) records_clipped[segment]++;
    cs = state_of(segment, carrier);

    // ORDER
    g = slot_count(bytes, carrier_fn[carrier]);
    check(g > cs.last_g, $sformatf("%s: slot %0d after slot %0d of the carrier", where, g, cs.last_g
          ));

    // RING
    check(ring == ring_of_carrier(carrier), $sformatf(
          "%s: read from ring %0d, the carrier's ring is %0d", where, ring, ring_of_carrier(carrier)
          ));
    if (ring == ring_of_carrier(carrier)) account_ring(ring, exp, overruns, where);

    check_fields(bytes, exp, cs, g, carrier_ctrl[carrier], carrier_nco[carrier]);
  endtask


  // SOFTWARE
  // Software takes a slot when its descriptor's valid flag is set, checks the
  // descriptor and the record, zeroes the descriptor and moves the tail on.
  bit consumer_enabled = 1'b0;
  bit consumer_busy = 1'b0;
  int record_fd = 0;  // +records writes every record read to records.txt

  initial begin
    forever begin
      repeat (PollCycles) @(posedge clk);
      if (!consumer_enabled) continue;
      consumer_busy = 1'b1;
      for (int r = 0; r < NumRings; r++) consume(r);
      consumer_busy = 1'b0;
    end
  end

  task automatic consume(input int r);
    ring_state rs;
    logic [63:0] addr;
    logic [7:0] flag_byte;
    logic [7:0] bytes[];
    longint serial;
    longint length;
    longint flags;
    longint overruns;
    longint reserved;
    int slot;
    string where;
    rs = rings[r];
    while (consumer_enabled && rs.enabled && !rs.held) begin
      slot = rs.tail % rs.slots;
      addr = rs.base + 64'(SlotBytes * slot);
      flag_byte = u_mem.read_byte(addr + 64'd6);

      // Memory holds a descriptor from its last beat, the ring counts it from its
      // OKAY, so software waits for both.
      if (!flag_byte[0] || !rs.software_owns(slot)) return;
      serial = longint'(u_mem.read_field(addr, 4));
      length = longint'(u_mem.read_field(addr + 64'd4, 2));
      flags = longint'(u_mem.read_field(addr + 64'd6, 2));
      overruns = longint'(u_mem.read_field(addr + 64'd8, 4));
      reserved = longint'(u_mem.read_field(addr + 64'd12, 4));
      where = $sformatf("ring %0d slot %0d", r, slot);
      descriptors_read++;
      if (serial == 1 && rs.restart_allowed && rs.last_sequence != 0) begin
        if (!rs.restarted)
          $display("%s: descriptor sequence begins again at 1 after the soft reset", where);
        rs.restarted = 1'b1;
      end else begin
        check(serial == rs.last_sequence + 1, $sformatf(
              "%s: descriptor sequence %0d after %0d", where, serial, rs.last_sequence));
      end
      rs.last_sequence   = serial;
      rs.restart_allowed = 1'b0;
      check(flags == 1 && reserved == 0, $sformatf(
            "%s: descriptor flags 0x%04h, reserved 0x%08h", where, flags, reserved));
      check(length == longint'(rs.slot_length[slot]), $sformatf(
            "%s: descriptor length %0d, %0d body bytes written", where, length, rs.slot_length[slot]
            ));
      if (length < HeaderBytes || length > MaxRecordBytes) length = rs.slot_length[slot];
      bytes = new[length];
      for (int k = 0; k < length; k++) bytes[k] = u_mem.read_byte(addr + 64'(DescBytes + k));
      if (record_fd != 0) begin
        $fwrite(record_fd, "%0d", rs.slot_segment[slot]);
        foreach (bytes[k]) $fwrite(record_fd, " %02h", bytes[k]);
        $fwrite(record_fd, "\n");
      end
      check_record(bytes, rs.slot_segment[slot], r, overruns);
      u_mem.fill(addr, DescBytes, 8'h00);
      rs.tail = (rs.tail + 1) % (2 * rs.slots);
      reg_write(ring_reg(r, RingTail), 32'(rs.tail));
    end
  endtask

  // EVENTS
  task automatic run_event(input string kind, input int r);
    logic [31:0] data;
    ring_state rs;
    rs = rings[r];
    $display("cycle %0d: %s on ring %0d at sample %0d", cycle, kind, r, fed());
    case (kind)
      "hold": begin
        rs.held = 1'b1;
        rs.full_seen = 1'b0;
        reg_write(RegIrqStatus, IrqRingFull);
        fork
          watch_full(r);
        join_none
      end
      "release": begin
        reg_read(ring_reg(r, RingDrops), data);
        check(rs.full_seen && data != 0, $sformatf(
              "ring %0d held by software: full %0d, RING_DROPS %0d at the release",
              r,
              rs.full_seen,
              data
              ));
        rs.held = 1'b0;
      end
      "error_body", "error_desc": begin
        rs.error_armed = 1'b1;
        rs.error_hit   = 1'b0;
        u_mem.arm_error(rs.base, rs.base + 64'(rs.slots) * 64'(SlotBytes), 64'(SlotBytes - 1),
                        64'd0, kind == "error_desc",
                        (kind == "error_desc") ? RespDecerr : RespSlverr);
        fork
          watch_error(r);
        join_none
      end
      "clear": begin
        check(rs.error_hit, $sformatf("the error armed on ring %0d met no write", r));
        reg_expect(ring_reg(r, RingStatus), RingStopped, RingStopped,
                   "RING_STATUS before the clear");
        reg_expect(ring_reg(r, RingHead), 32'(rs.head), RingIndexMask,
                   "RING_HEAD of a stopped ring");
        rs.stopped = 1'b0;
        rs.error_armed = 1'b0;
        reg_write(ring_reg(r, RingStatus), RingStopped);
        reg_expect(ring_reg(r, RingStatus), 32'h0, RingStopped, "RING_STATUS after the clear");
      end
      "enable": begin
        rs.enabled = 1'b1;
        reg_write(ring_reg(r, RingCfg), ring_cfg_plan[r] | RingEnable);
        reg_expect(ring_reg(r, RingCfg), ring_cfg_plan[r] | RingEnable, RingCfgMask,
                   "RING_CFG after the enable");
      end
      default: check(1'b0, $sformatf("unknown event %s", kind));
    endcase
  endtask

  // A held ring must read full, and RING_FULL must be raised by the first drop.
  task automatic watch_full(input int r);
    logic [31:0] data;
    ring_state rs;
    rs = rings[r];
    while (rs.held) begin
      reg_read(ring_reg(r, RingStatus), data);
      if (data[1]) begin
        reg_read(ring_reg(r, RingDrops), data);
        if (data != 0) begin
          rs.full_seen = 1'b1;
          reg_read(RegIrqStatus, data);
          check((data & IrqRingFull) != 0 && irq, $sformatf(
                "ring %0d full and dropping: IRQ_STATUS 0x%08h, irq %0d", r, data, irq));
          reg_write(RegIrqStatus, IrqRingFull);
          $display("cycle %0d: ring %0d full, dropping, at sample %0d", cycle, r, fed());
          return;
        end
      end
      repeat (500) @(posedge clk);
    end
  endtask

  // An error response must stop the ring and raise DMA_ERROR.
  task automatic watch_error(input int r);
    logic [31:0] data;
    longint unsigned start;
    ring_state rs;
    rs = rings[r];
    while (rs.error_armed && !rs.error_hit) @(posedge clk);
    if (!rs.error_hit) return;
    start = cycle;
    data  = 0;
    while (!data[0] && cycle - start < StatusCycles) reg_read(ring_reg(r, RingStatus), data);
    check(data[0], $sformatf(
          "ring %0d not stopped %0d cycles after an error response", r, cycle - start));
    reg_read(RegIrqStatus, data);
    check((data & IrqDmaError) != 0 && irq, $sformatf(
          "error response on ring %0d: IRQ_STATUS 0x%08h, irq %0d", r, data, irq));
    reg_write(RegIrqStatus, IrqDmaError);
    $display("cycle %0d: ring %0d stopped by an error response, head %0d", cycle, r, rs.head);
  endtask

  // ACTIONS
  // Carrier settings committed, window geometry changed with ENABLE low, input gaps
  // on the antennas of a mask, and changes of the way the antennas' tvalid are
  // driven, each at a sample count of the segment
  task automatic run_actions(input int segment);
    foreach (action_kind[k]) begin
      if (segment_actions[k] != segment || start_action(k, segment)) continue;

      // A gap is armed ahead of its sample, so the source never offers that sample.
      if (action_kind[k] == "stall") begin
        while (fed() < action_sample[k] - StallArm) @(posedge clk);
        u_ant.pause(action_sample[k], int'(action_first[k]), NumAnt'(action_second[k]));
      end
      while (fed() < action_sample[k]) @(posedge clk);
      $display("cycle %0d: %s %0d %0d at sample %0d", cycle, action_kind[k], action_first[k],
               action_second[k], fed());
      case (action_kind[k])
        "stall": input_stall(action_sample[k], int'(action_first[k]), NumAnt'(action_second[k]));
        "carrier": carrier_commit(int'(action_first[k]), 32'(action_second[k]));
        "shadow": carrier_shadow(int'(action_first[k]), 32'(action_second[k]));
        "active": active_check(int'(action_first[k]), 32'(action_second[k]));
        "geometry": geometry_change(32'(action_first[k]), 32'(action_second[k]));
        "retune": begin
          state_of(segment, int'(action_first[k])).retune_g.push_back(int'(action_second[k]));
        end
        "lockstep", "bounded", "beyond": begin
          close_mode();
          source_mode = action_kind[k];
          open_mode(int'(action_first[k]), int'(action_second[k]));
        end
        default: check(1'b0, $sformatf("unknown action %s", action_kind[k]));
      endcase
    end
  endtask

  function automatic bit start_action(input int index, input int segment);
    return segment_actions[index] == segment && action_sample[index] == 0 &&
        action_kind[index] == "carrier";
  endfunction

  // The frame number is loaded only by the commit that starts the segment, so later
  // commits leave the numbering to the frame model.
  task automatic carrier_commit(input int c, input logic [31:0] ctrl);
    reg_write(carrier_reg(c, SetFn), carrier_fn[c] & 32'h003F_FFFF);
    carrier_shadow(c, ctrl);
    reg_write(carrier_reg(c, Commit), 32'h1);
  endtask

  task automatic carrier_shadow(input int c, input logic [31:0] ctrl);
    reg_write(carrier_reg(c, SetCtrl), ctrl);
    reg_expect(carrier_reg(c, SetCtrl), ctrl, 32'h0FF3_3F01, "SET_CTRL");
  endtask

  // Active set and commit flag between two decisions
  task automatic active_check(input int c, input logic [31:0] ctrl);
    reg_expect(carrier_reg(c, Commit), 32'h0, 32'h1, $sformatf("COMMIT of carrier %0d", c));
    reg_expect(carrier_reg(c, ActCtrl), ctrl, 32'h0FF3_3F01, $sformatf("ACT_CTRL of carrier %0d", c
               ));
  endtask

  task automatic geometry_change(input logic [31:0] window, input logic [31:0] guard);
    logic [31:0] ctrl;
    ctrl = active_bank ? CtrlTableBank : 32'h0;
    reg_write(RegCtrl, ctrl);
    reg_write(RegWindow, window);
    reg_write(RegGuard, guard);
    reg_expect(RegWindow, window, 32'h0000_FF1F, "WINDOW");
    reg_expect(RegGuard, guard, 32'h0000_03FF, "GUARD");
    repeat (GeometryHold) @(posedge clk);
    reg_write(RegCtrl, ctrl | CtrlEnable);
  endtask

  // STAGGERED ANTENNAS
  // Bounded mode keeps every antenna within the source's skew_max of the slowest.
  // Beyond it, the leaders must be held by tready at the FIFO depth, and the span
  // must have reached that bound for the test to count. The join waits for the
  // front end, so a FIFO can fill below the bound, and tready low is only counted.
  task automatic open_mode(input int lag_cycles, input int gap_cycles);
    u_ant.clear_stats();
    mode_open = 1'b1;
    case (source_mode)
      "bounded": u_ant.stagger(1'b0, lag_cycles, gap_cycles);
      "beyond": u_ant.stagger(1'b1, lag_cycles, gap_cycles);
      default: u_ant.lockstep();
    endcase
  endtask

  task automatic close_mode();
    if (!mode_open) return;
    mode_open = 1'b0;
    $display("FIGURE antennas, %s: largest lead %0d samples, %0d cycles at the FIFO bound, %0d cycles with a tready low",
             source_mode, u_ant.skew_largest, u_ant.bound_cycles, u_ant.not_ready_cycles);
    case (source_mode)
      "bounded": begin
        check(u_ant.skew_largest >= 8, $sformatf(
              "bounded stagger: largest lead only %0d samples", u_ant.skew_largest));
      end
      "beyond": begin
        check(u_ant.bound_cycles > 0, $sformatf(
              "stagger beyond the bound: no antenna reached it (largest lead %0d samples)",
              u_ant.skew_largest));
      end
      default: ;
    endcase
  endtask

  // The source holds back sample n for gap cycles on the antennas of the mask, which
  // holds every antenna. A gap of 2,200 cycles or more is a stall: it must be seen in
  // STATUS, IRQ_STATUS, irq and STALL_COUNT while it lasts, and STALLED must fall soon
  // after the input resumes.
  // The gaps start at a bank frame boundary, so the last carrier word before a gap
  // leaves the front end a pipeline delay into it, and the stall is detected 2,048
  // cycles after that word. STATUS is therefore polled until STALLED is set, up to
  // StallMargin cycles before the gap ends, and the delay is reported.
  task automatic input_stall(input longint n, input int gap, input logic [NumAnt-1:0] mask);
    logic [31:0] data;
    logic [NumAnt-1:0] waiting;
    longint unsigned stopped;
    while (fed() < n) @(posedge clk);
    stopped = cycle;
    if (gap >= 2_200 && stall_checks) begin
      data = 32'h0;
      while (!(data & StatusStalled) && cycle - stopped < gap - StallMargin) begin
        reg_read(RegStatus, data);
      end
      $display("FIGURE stall seen in STATUS %0d cycles into a gap of %0d", cycle - stopped, gap);
      check(fed() == n, $sformatf("sample %0d taken during the gap", fed()));

      // The antennas that go on offering fill their FIFOs and are then held.
      waiting = ~mask;
      reg_expect(RegStatus, 32'(waiting) << 8, StatusAntFull, "STATUS.ANT_FULL with some antennas held");
      for (int a = 0; a < NumAnt; a++) begin
        if (mask[a]) begin
          check(antenna_fed(a) == n, $sformatf(
                "antenna %0d took %0d samples while held at %0d", a, antenna_fed(a), n));
        end else begin
          check(antenna_fed(a) == n + FifoDepth && !ant_tready[a], $sformatf(
                "antenna %0d took %0d samples, tready %0d, while the others are held at %0d",
                a,
                antenna_fed(a),
                ant_tready[a],
                n
                ));
        end
      end
      reg_expect(RegStatus, StatusStalled, StatusStalled, "STATUS.STALLED in a stall");
      reg_read(RegIrqStatus, data);
      check((data & IrqStall) != 0 && irq, $sformatf("in a stall: IRQ_STATUS 0x%08h, irq %0d",
                                                      data, irq));
      reg_expect(RegStallCount, 32'(stalls_seen + 1), 32'hFFFF_FFFF, "STALL_COUNT in a stall");
      stalls_seen++;
      reg_write(RegIrqStatus, IrqStall);
      while (fed() == n) @(posedge clk);
      $display("cycle %0d: input resumed after %0d cycles", cycle, cycle - stopped);
      repeat (StallCleared) @(posedge clk);
      reg_expect(RegStatus, 32'h0, StatusStalled, "STATUS.STALLED after the input resumed");
      reg_expect(RegStallCount, 32'(stalls_seen), 32'hFFFF_FFFF, "STALL_COUNT after a stall");
      reg_read(RegIrqStatus, data);
      check((data & IrqStall) == 0, $sformatf("STALL raised again after the input resumed: 0x%08h",
                                              data));
    end
  endtask

  task automatic run_events(input int segment);
    foreach (event_kind[k]) begin
      if (segment_events[k] != segment) continue;
      while (fed() < event_sample[k]) @(posedge clk);
      run_event(event_kind[k], event_ring[k]);
    end
  endtask

  // STIMULUS
  task automatic load_stream(input int segment);
    u_ant.clear();
    u_ant.load_file($sformatf("%s/seg%0d_ant.hex", casedir, segment));
    check(u_ant.queue.size() == segment_samples[segment], $sformatf(
          "segment %0d stream holds %0d samples, plan says %0d",
          segment,
          u_ant.queue.size(),
          segment_samples[segment]
          ));
  endtask

  // Every antenna stops at the count of the one furthest ahead, and the front end is
  // given time to join what the FIFOs hold, because a soft reset keeps it.
  task automatic stop_inputs();
    bit aligned;
    u_ant.align(AlignCycles, aligned);
    check(aligned, $sformatf("antennas not aligned after %0d cycles", AlignCycles));
    u_ant.stop();
    u_ant.release_limits();
    repeat (JoinCycles) @(posedge clk);
  endtask

  // The first samples of the next segment go into the FIFOs, as many on each antenna
  // as the plan says (none without a preload entry), with none on antenna 0 so that
  // nothing is joined. A soft reset keeps them, and they must come out first and
  // aligned after it.
  task automatic preload_fifos(input int segment);
    bit filled;
    logic [NumAnt-1:0] full;
    load_stream(segment);
    u_ant.start(0, 1);
    for (int a = 0; a < NumAnt; a++) u_ant.limit[a] = preload ? longint'(preload_count[a]) : 0;
    u_ant.offer_all = 1'b1;
    filled = 1'b0;
    for (int n = 0; n < PreloadCycles && !filled; n++) begin
      @(posedge clk);
      filled = ant_tvalid == '0;
      for (int a = 0; a < NumAnt; a++) begin
        if (u_ant.taken[a] != u_ant.limit[a]) filled = 1'b0;
      end
    end
    check(filled, $sformatf(
          "FIFOs not filled with %0d, %0d, %0d and %0d samples: %0d, %0d, %0d and %0d taken",
          u_ant.limit[0],
          u_ant.limit[1],
          u_ant.limit[2],
          u_ant.limit[3],
          u_ant.taken[0],
          u_ant.taken[1],
          u_ant.taken[2],
          u_ant.taken[3]
          ));
    for (int a = 0; a < NumAnt; a++) full[a] = u_ant.limit[a] >= FifoDepth;
    reg_expect(RegStatus, 32'(full) << 8, StatusAntFull, "STATUS.ANT_FULL with the FIFOs filled");
  endtask

  // The input runs on until just past the close of the next window whose ring takes
  // records, so that its record is on its way to the DMA when the soft reset comes.
  task automatic run_past_close(input int segment);
    longint target;
    longint close;
    ring_state rs;
    target = -1;
    foreach (expected[k]) begin
      close = expected[k].close_sample + ResamplerReach;
      rs = rings[ring_of_carrier(expected[k].carrier)];
      if (expected[k].segment == segment && close >= fed() && close < segment_samples[segment] &&
          rs.enabled && !rs.held && !rs.stopped && (target < 0 || close < target))
        target = close;
    end
    if (target >= 0) while (fed() < target) @(posedge clk);
  endtask

  // PROGRAMMING
  // Bits a table word holds; the others read as the block likes.
  function automatic logic [31:0] table_mask(input logic [15:0] offset);
    if (offset < 16'h0040) return 32'h03FF_FFFF;
    if (offset < 16'h0080) return 32'h0000_00FF;
    if (offset < 16'h2000) return 32'h0000_0007;
    return 32'h0000_FFFF;
  endfunction


  task automatic load_prototype();
    for (int k = 0; k < ProtoTaps; k++) reg_write(RegProtoBase + 16'(4 * k), 32'(proto[k]));
    check_prototype();
  endtask

  task automatic check_prototype();
    for (int k = 0; k < ProtoTaps; k += 53) begin
      reg_expect(RegProtoBase + 16'(4 * k), 32'(proto[k]), 32'h0003_FFFF, $sformatf(
                 "prototype %0d", k));
    end
  endtask

  task automatic program_carriers();
    foreach (carrier_number[k]) begin
      int c;
      c = carrier_number[k];
      reg_write(carrier_reg(c, SetCtrl), carrier_ctrl[c]);
      reg_write(carrier_reg(c, SetNco), carrier_nco[c]);
      reg_write(carrier_reg(c, SetFrame), carrier_frame[c]);
      reg_write(carrier_reg(c, SetFn), carrier_fn[c]);
      reg_expect(carrier_reg(c, SetCtrl), carrier_ctrl[c], 32'h0FF3_3F01, "SET_CTRL");
      reg_expect(carrier_reg(c, SetNco), carrier_nco[c], 32'hFFFF_FFFF, "SET_NCO");
      reg_expect(carrier_reg(c, SetFrame), carrier_frame[c], 32'h00FF_1FFF, "SET_FRAME");
      reg_expect(carrier_reg(c, SetFn), carrier_fn[c], 32'h003F_FFFF, "SET_FN");
      reg_write(carrier_reg(c, Commit), 32'h1);
    end
  endtask

  // The input has not started, so the commits of the disabled carriers are taken
  // without a decision: at once after a reset, or once the carrier has had no word
  // for 4,096 cycles at most.
  task automatic wait_commits();
    logic [31:0] data;
    longint unsigned start;
    bit pending;
    start   = cycle;
    pending = 1'b1;
    while (pending) begin
      pending = 1'b0;
      foreach (carrier_number[k]) begin
        reg_read(carrier_reg(carrier_number[k], Commit), data);
        if (data[0]) pending = 1'b1;
      end
      if (pending && cycle - start > CommitCycles) begin
        check(1'b0, $sformatf(
              "commits of disabled carriers not taken %0d cycles after the last, with the input stopped",
              cycle - start));
        return;
      end
    end
    check(fed() == 0, $sformatf("%0d samples taken during the set-up", fed()));
    foreach (carrier_number[k]) begin
      int c;
      c = carrier_number[k];
      reg_expect(carrier_reg(c, ActCtrl), carrier_ctrl[c], 32'h0FF3_3F01,
                 "ACT_CTRL after the commit");
      reg_expect(carrier_reg(c, ActNco), carrier_nco[c], 32'hFFFF_FFFF, "ACT_NCO after the commit");
      reg_expect(carrier_reg(c, ActFrame), carrier_frame[c], 32'h00FF_1FFF,
                 "ACT_FRAME after the commit");
    end
  endtask


  // The documents leave open whether the first window after a soft reset counts as
  // the first after a commit. Every carrier is committed again with the same
  // settings, taken at its first frame boundary before any window opens, so the
  // first record is the first after a commit in every reading.
  // A carrier action at sample 0 goes into this commit, because the shadow set must
  // not be written while the commit is pending.
  task automatic recommit(input int segment);
    foreach (carrier_number[k]) begin
      int c;
      c = carrier_number[k];
      foreach (action_kind[j]) begin
        if (start_action(j, segment) && int'(action_first[j]) == c) begin
          carrier_shadow(c, 32'(action_second[j]));
        end
      end
      reg_write(carrier_reg(c, Commit), 32'h1);
    end
  endtask

  // RC counters clear on a write of any value.
  task automatic clear_counters();
    reg_write(RegDropCount, 32'h0);
    reg_write(RegLateCount, 32'h0);
    reg_write(RegClipCount, 32'h0);
    reg_write(RegSuppressCount, 32'h0);
    reg_write(RegRecordCount, 32'h0);
    if (stall_checks) reg_write(RegStallCount, 32'h0);
    reg_write(RegIrqStatus, 32'hFFFF_FFFF);
    stalls_seen = 0;
  endtask


  // NCO_NOW holds the carrier's word with every estimate applied whose strobe has
  // passed, so it is the rebuilt word with none, some or all of the estimates still
  // pending at the end.
  task automatic check_nco_now(input int segment, input int c);
    logic [31:0] data;
    longint offset;
    longint rate;
    longint estimate;
    int count;
    bit match;
    carrier_state cs;
    cs = state_of(segment, c);
    if (cs.blind) return;
    while (cs.retune_g.size() != 0) retune(cs);
    reg_read(carrier_reg(c, NcoNow), data);
    offset = cs.offset;
    rate   = cs.rate;
    count  = cs.count;
    match  = ((signed32(longint'(carrier_nco[c])) + offset) & 64'hFFFF_FFFF) == longint'(data);
    foreach (cs.pending_freq[k]) begin
      estimate = cs.pending_freq[k];
      if (estimate != NoEstimate) loop_step(carrier_ctrl[c], estimate, rate, offset, count);
      if (((signed32(longint'(carrier_nco[c])) + offset) & 64'hFFFF_FFFF) == longint'(data))
        match = 1'b1;
    end
    check(match, $sformatf("carrier %0d: NCO_NOW 0x%08h is not the word of its loop", c, data));
  endtask


  task automatic load_tables(input int bank);
    for (int k = 0; k < table_offset.size(); k++) begin
      reg_write(bank_reg(bank, table_offset[k]), table_value[k]);
    end
    for (int k = 0; k < table_offset.size(); k += 37) begin
      reg_expect(bank_reg(bank, table_offset[k]), table_value[k], table_mask(table_offset[k]),
                 $sformatf("bank %0d table word", bank));
    end
  endtask

  // Ring registers from their reset values to the case's settings. Bases move at
  // every rst_n, so no descriptor of an earlier run lies in a ring.
  task automatic program_rings(input bit first);
    logic [63:0] base;
    for (int r = 0; r < NumRings; r++) begin
      reg_expect(ring_reg(r, RingBaseLo), 32'h0, 32'hFFFF_FE00, "RING_BASE_LO after reset");
      reg_expect(ring_reg(r, RingBaseHi), 32'h0, 32'hFFFF_FFFF, "RING_BASE_HI after reset");
      reg_expect(ring_reg(r, RingCfg), 32'h1, RingCfgMask, "RING_CFG after reset");
      reg_expect(ring_reg(r, RingHead), 32'h0, RingIndexMask, "RING_HEAD after reset");
      reg_expect(ring_reg(r, RingTail), 32'h0, RingIndexMask, "RING_TAIL after reset");
      reg_expect(ring_reg(r, RingStatus), 32'h0, RingStopped | RingFull, "RING_STATUS after reset");
      reg_expect(ring_reg(r, RingDrops), 32'h0, 32'hFFFF_FFFF, "RING_DROPS after reset");
      base = ring_base_plan[r] + 64'(hard_resets) * BaseStep;
      reg_write(ring_reg(r, RingBaseLo), base[31:0] | 32'h0000_01FF);
      reg_expect(ring_reg(r, RingBaseLo), base[31:0], 32'hFFFF_FE00, "RING_BASE_LO");
      reg_write(ring_reg(r, RingBaseHi), base[63:32]);
      reg_expect(ring_reg(r, RingBaseHi), base[63:32], 32'hFFFF_FFFF, "RING_BASE_HI");
      if (first && r == 0) begin
        reg_write(ring_reg(r, RingCfg), 32'h0);
        reg_expect(ring_reg(r, RingCfg), 32'h1, RingCfgMask, "RING_CFG written with 0 slots");
        reg_write(ring_reg(r, RingCfg), 32'h1F);
        reg_expect(ring_reg(r, RingCfg), 32'h10, RingCfgMask, "RING_CFG written with 2^31 slots");
      end
      reg_write(ring_reg(r, RingCfg), ring_cfg_plan[r]);
      reg_expect(ring_reg(r, RingCfg), ring_cfg_plan[r], RingCfgMask, "RING_CFG");
      rings[r].configure(base, 1 << ring_cfg_plan[r][4:0], ring_cfg_plan[r][31]);
    end
  endtask

  // Register side of a test start: bus responses, tables, prototype, rings, settings, commits.
  task automatic setup(input bit first);
    reg_expect(RegId, IdValue, 32'hFFFF_FFFF, "ID");
    reg_expect(RegBuild, BuildValue, 32'h0000_FF3F, "BUILD");
    reg_expect(RegCtrl, 32'h0, 32'h0000_0013, "CTRL after reset");
    reg_expect(RegAgc, AgcReset, 32'h007F_1FFF, "AGC after reset");

    // Bank 0 is active after reset, so a table write there is refused.
    reg_write(bank_reg(0, 16'h0000), 32'h0155_5555, RespSlverr);
    reg_expect(RegStatus, 32'h0000_0002, 32'h0000_000B, "STATUS: bank 0 active, bank 1 idle");
    load_tables(1);
    reg_write(RegCtrl, CtrlTableBank);
    active_bank = 1;
    reg_expect(RegStatus, 32'h0000_0009, 32'h0000_000B, "STATUS: bank 1 active, bank 0 idle");
    if (both_banks) load_tables(0);

    if (first) begin
      load_prototype();
      bus_responses();
    end else begin
      check_prototype();
    end
    foreach (global_offset[k]) begin
      reg_write(global_offset[k], global_value[k]);
      reg_expect(global_offset[k], global_value[k], 32'hFFFF_FFFF, "global register");
    end
    reg_write(RegIrqEnable, IrqWatched);
    reg_expect(RegIrqEnable, IrqWatched, 32'h0000_007F, "IRQ_ENABLE");
    program_rings(first);
    program_carriers();
  endtask

  // Responses of the register bus that the interface document lists.
  task automatic bus_responses();
    logic [31:0] data;
    logic [ 1:0] resp;
    reg_read(RegUnmapped, data, RespDecerr);
    check(data == 0, $sformatf("unmapped read returned 0x%08h", data));
    reg_write(RegUnmapped, 32'hFFFF_FFFF, RespDecerr);
    reg_write(RegId, 32'h0, RespOkay);
    reg_expect(RegId, IdValue, 32'hFFFF_FFFF, "ID after a write");
    reg_write(ring_reg(1, RingHead), 32'h5, RespOkay);
    reg_expect(ring_reg(1, RingHead), 32'h0, RingIndexMask, "RING_HEAD after a write");
    u_axil.write(RegIrqEnable, 32'h0000_0141, 4'b0001, resp);
    check(resp == RespOkay, "byte write of IRQ_ENABLE refused");
    reg_expect(RegIrqEnable, 32'h0000_0041, 32'h0000_007F, "IRQ_ENABLE after a byte write");
    reg_write(RegIrqEnable, 32'h0);
    u_axil.write(bank_reg(0, 16'h0004), 32'h1, 4'b0011, resp);
    check(resp == RespSlverr, $sformatf("byte write to a table answered %0d", resp));
  endtask

  // Soft reset with ENABLE set and the input stopped: drain, clear, then a sample in
  // the first cycle after.
  // Samples may be taken again once a read has returned SOFT_RESET low, never before.
  // The DMA must have finished every record it started, and the rings keep their
  // heads, tails and overrun counts.
  task automatic soft_reset(input int next_segment);
    logic [31:0] data;
    logic [31:0] ctrl;
    longint drops_before[NumRings];
    longint left[NumAnt];
    longint unsigned last_busy;
    for (int r = 0; r < NumRings; r++) begin
      reg_read(ring_reg(r, RingDrops), data);
      drops_before[r] = longint'(data);
    end
    ctrl = CtrlEnable | CtrlSoftReset | (active_bank ? CtrlTableBank : 32'h0);
    fed_base = joined();
    preload_fifos(next_segment);
    for (int a = 0; a < NumAnt; a++) left[a] = antenna_accepted[a] - joined();
    reg_write(RegCtrl, ctrl);
    held_accept = 0;
    inputs_held = 1'b1;

    // Every antenna offers its next sample through the drain.
    u_ant.release_limits();
    u_ant.offer_all = 1'b1;
    data = 32'h2;
    last_busy = cycle;
    // A read answers with the value at some cycle after its address was taken, so a
    // sample may be taken after the address of the last read that still returned 1.
    while (data[1]) begin
      reg_read(RegCtrl, data);
      if (data[1]) begin
        last_busy = u_axil.ar_edge;
        reg_expect(RegId, IdValue, 32'hFFFF_FFFF, "ID during the soft reset");
      end
    end
    // A FIFO left full by the soft reset may still be full then.
    @(posedge clk);
    for (int a = 0; a < NumAnt; a++) begin
      check(ant_tvalid[a] && (ant_tready[a] || left[a] >= FifoDepth), $sformatf(
            "antenna %0d in the first cycle after SOFT_RESET reads 0: tvalid %0d, tready %0d, FIFO left with %0d samples",
            a,
            ant_tvalid[a],
            ant_tready[a],
            left[a]
            ));
    end
    inputs_held = 1'b0;
    u_ant.offer_all = 1'b0;
    u_ant.set_cadence(cadence_num, cadence_den);
    dma_segment = next_segment;
    check(held_accept == 0 || held_accept > last_busy, $sformatf(
          "antenna sample accepted in cycle %0d, before SOFT_RESET read 0 (address of the last read of 1 taken in cycle %0d)",
          held_accept,
          last_busy
          ));
    check(data[0] == 1'b1, "ENABLE lost in the soft reset");
    check(dma_writes.size() == 0, $sformatf(
          "%0d DMA responses outstanding after the soft reset", dma_writes.size()));
    for (int r = 0; r < NumRings; r++) begin
      for (int s = 0; s < rings[r].slots; s++) begin
        check(!rings[r].body_open[s] || rings[r].body_error[s], $sformatf(
              "ring %0d: record in slot %0d started and left without its descriptor by the soft reset",
              r,
              s
              ));
      end
      reg_expect(ring_reg(r, RingHead), 32'(rings[r].head), RingIndexMask,
                 "RING_HEAD after the soft reset");
      reg_expect(ring_reg(r, RingTail), 32'(rings[r].tail), RingIndexMask,
                 "RING_TAIL after the soft reset");
      reg_expect(ring_reg(r, RingCfg), ring_cfg_plan[r] | (rings[r].enabled ? RingEnable : 32'h0),
                 RingCfgMask, "RING_CFG after the soft reset");
      reg_read(ring_reg(r, RingDrops), data);
      check(longint'(data) >= drops_before[r], $sformatf(
            "ring %0d: RING_DROPS %0d after the soft reset, %0d before it", r, data, drops_before[r]
            ));
      rings[r].carry[next_segment] = longint'(data);
      rings[r].restart_allowed = 1'b1;
      $display("ring %0d after the soft reset: head %0d, tail %0d, %0d drops kept", r,
               rings[r].head, rings[r].tail, data);
    end
    recommit(next_segment);
    load_segment(next_segment, 1'b0);
    clear_counters();
  endtask

  // rst_n, with the sources and the memory reset alongside, and accesses in the first
  // cycle after: a register read and one sample on every antenna. The input then
  // stops until the set-up is done.
  task automatic hard_reset(input bit first);
    logic [31:0] data;
    logic [1:0] resp;
    longint unsigned released;
    longint unsigned read_done;
    longint unsigned first_offer[NumAnt];
    longint unsigned first_take[NumAnt];
    bit all_taken;
    if (!first) begin
      consumer_enabled = 1'b0;
      while (consumer_busy) @(posedge clk);
    end
    @(negedge clk);
    rst_n = 1'b0;
    u_ant.stop();
    repeat (5) @(negedge clk);
    fed_base = 0;
    u_ant.clear();
    u_ant.push('0);
    u_ant.start(0, 1);
    u_ant.offer_all = 1'b1;
    active_bank = 0;
    if (!first) hard_resets++;
    rst_n = 1'b1;
    released = cycle;
    for (int a = 0; a < NumAnt; a++) begin
      first_offer[a] = 0;
      first_take[a]  = 0;
    end
    fork
      begin
        u_axil.read(first ? RegAgc : RegIrqEnable, data, resp);
        read_done = cycle;
      end
      begin
        all_taken = 1'b0;
        for (int n = 0; n < 4 * MaxSyncCycles && !all_taken; n++) begin
          @(posedge clk);
          all_taken = 1'b1;
          for (int a = 0; a < NumAnt; a++) begin
            if (ant_tvalid[a] && first_offer[a] == 0) first_offer[a] = cycle;
            if (ant_tvalid[a] && ant_tready[a] && first_take[a] == 0) first_take[a] = cycle;
            if (first_take[a] == 0) all_taken = 1'b0;
          end
        end
      end
    join
    u_ant.stop();
    u_ant.offer_all = 1'b0;
    check(resp == RespOkay && data == (first ? AgcReset : 32'h0), $sformatf(
          "first read after rst_n: response %0d, data 0x%08h", resp, data));
    check(read_done - released <= MaxSyncCycles, $sformatf(
          "first read after rst_n took %0d cycles", read_done - released));
    for (int a = 0; a < NumAnt; a++) begin
      check(first_offer[a] != 0 && first_offer[a] - released <= 2 && first_take[a] != 0 &&
              first_take[a] - released <= MaxSyncCycles, $sformatf(
            "antenna %0d after rst_n: sample offered %0d cycles after the release, accepted %0d cycles after it",
            a,
            first_offer[a] - released,
            first_take[a] - released
            ));
    end
    check(dma_writes.size() == 0 && !axi_awvalid && !axi_wvalid,
          "DMA write in flight right after rst_n");
    fed_base = joined();
  endtask

  // SEGMENT END
  // The cut falls after a write's address was taken and while its data is moving.
  task automatic wait_mid_dma();
    bit found;
    found = 1'b0;
    for (int n = 0; n < RecordWaitCycles && !found; n++) begin
      @(posedge clk);
      found = dma_writes.size() != 0 && axi_wvalid;
    end
    check(found, "no DMA write in flight for the cut");
    $display("cycle %0d: cut with %0d DMA writes outstanding, awvalid %0d, wvalid %0d", cycle,
             dma_writes.size(), axi_awvalid, axi_wvalid);
  endtask

  function automatic bit required_done(input int segment);
    foreach (expected[k]) begin
      if (expected[k].segment == segment && expected[k].required && !expected[k].seen &&
          !expected[k].dropped)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_required(input int segment);
    for (int n = 0; n < RecordWaitCycles && !required_done(segment); n += 1000) begin
      repeat (1000) @(posedge clk);
    end
    repeat (SettleCycles) @(posedge clk);
  endtask

  task automatic segment_done(input int segment, input bit cut);
    string how;
    int missing;
    int seen;
    int dropped;
    missing = 0;
    seen = 0;
    dropped = 0;
    foreach (expected[k]) begin
      if (expected[k].segment != segment) continue;
      if (expected[k].seen) seen++;
      else if (expected[k].dropped) dropped++;
      else if (expected[k].required) begin
        missing++;
        if (missing <= 10) begin
          check(1'b0, $sformatf(
                "segment %0d: no record for carrier %0d frame %0d slot %0d",
                segment,
                expected[k].carrier,
                expected[k].frame,
                expected[k].slot
                ));
        end
      end
    end
    check(missing == 0, $sformatf("segment %0d: %0d required records missing", segment, missing));
    check(seen > 0, $sformatf("segment %0d: no record checked", segment));
    how = "the end of the stream";
    if (cut) how = "a reset";
    $display(
        "segment %0d: %0d records checked, %0d dropped on full, stopped or disabled rings, %0d missing, ended by %s",
        segment, seen, dropped, missing, how);
  endtask

  // Rings after a drained segment: the records that never came after a ring's last
  // descriptor must be in RING_DROPS, and head, tail and status must be the software's.
  task automatic final_rings(input int segment);
    logic [31:0] data;
    ring_state rs;
    int required_left;
    int left;
    longint carry;
    for (int r = 0; r < NumRings; r++) begin
      rs = rings[r];
      required_left = 0;
      left = 0;
      for (int k = rs.next_index; k < rs.order.size(); k++) begin
        if (rs.order[k].segment != segment || rs.order[k].seen) continue;
        left++;
        if (rs.order[k].required) begin
          required_left++;
          mark_dropped(r, rs.order[k]);
        end
      end
      carry = 0;
      if (rs.carry.exists(
              segment
          ) && (rs.next_index == 0 || rs.order[rs.next_index-1].segment != segment)) begin
        carry = rs.carry[segment];
      end
      reg_read(ring_reg(r, RingDrops), data);
      check(longint'(data) >= carry + required_left && longint'(data) <= carry + left, $sformatf(
            "ring %0d: RING_DROPS %0d at the end, %0d records left after its last descriptor (%0d required), %0d kept over a soft reset",
            r,
            data,
            left,
            required_left,
            carry
            ));
      reg_expect(ring_reg(r, RingHead), 32'(rs.head), RingIndexMask, "RING_HEAD at the end");
      reg_expect(ring_reg(r, RingTail), 32'(rs.tail), RingIndexMask, "RING_TAIL at the end");
      reg_expect(ring_reg(r, RingStatus), 32'h0, RingStopped | RingFull, "RING_STATUS at the end");
      $display(
          "ring %0d: %0d records written, %0d dropped, %0d overruns reported, %0d drops pending, head %0d",
          r, rs.delivered, rs.dropped, rs.overruns, data, rs.head);
    end
  endtask

  // Counters, status and interrupt after a drained segment. RECORD_COUNT counts
  // every record handed to the DMA, dropped ones included.
  task automatic final_registers(input int segment);
    logic [31:0] data;
    reg_read(RegDropCount, data);
    if (drop_free) check(data == 0, $sformatf("DROP_COUNT %0d", data));
    reg_expect(RegLateCount, 32'h0, 32'hFFFF_FFFF, "LATE_COUNT");
    reg_expect(RegSuppressCount, 32'(expect_suppress), 32'hFFFF_FFFF, "SUPPRESS_COUNT");
    reg_expect(RegRecordCount, 32'(records_seen[segment] + records_dropped[segment]), 32'hFFFF_FFFF,
               "RECORD_COUNT");

    // The input stopped at the end of the stream, and a stall that does not end is
    // counted once.
    if (stall_checks) begin
      reg_expect(RegStallCount, 32'(stalls_seen + 1), 32'hFFFF_FFFF,
                 "STALL_COUNT with the input stopped at the end");
      reg_expect(RegStatus, StatusStalled, StatusStalled, "STATUS.STALLED with the input stopped");
      reg_read(RegIrqStatus, data);
      check((data & IrqStall) != 0, $sformatf("IRQ_STATUS 0x%08h with the input stopped", data));
    end
    reg_read(RegClipCount, data);
    check(
        data >= 32'(records_clipped[segment]) &&
          data <= 32'(records_clipped[segment] + records_dropped[segment]),
        $sformatf("CLIP_COUNT %0d, %0d clipped records seen", data, records_clipped[segment]));
    reg_read(RegIrqStatus, data);
    check(
        data[6] == (records_seen[segment] != 0) && (!drop_free || !data[0]) && !data[1] &&
            data[3] == (expect_suppress != 0),
        $sformatf("IRQ_STATUS 0x%08h", data));
    check(irq == ((data & IrqWatched) != 0), $sformatf("irq %0d with IRQ_STATUS 0x%08h", irq, data
          ));
    reg_write(RegIrqStatus, IrqWatched);
    repeat (4) @(posedge clk);
    check(!irq, "irq still high after IRQ_STATUS was cleared");
    reg_expect(RegIrqStatus, 32'h0, IrqWatched, "IRQ_STATUS after the clear");
    reg_expect(RegStatus, active_bank ? 32'h9 : 32'h2, 32'hF, "STATUS at the end");
    foreach (carrier_number[k]) begin
      int c;
      int now_frame;
      carrier_state cs;
      c  = carrier_number[k];
      cs = state_of(segment, c);
      check_nco_now(segment, c);
      reg_read(carrier_reg(c, FrameNow), data);
      now_frame = int'(data[21:0]);
      if (cs.last_g >= 0) begin
        check(
            ((now_frame - int'(carrier_fn[c][21:0])) & FrameMask) * SlotsPerFrame + int'(data[26:24]) >=
              cs.last_g + frame_now_lead(),
            $sformatf("carrier %0d: FRAME_NOW 0x%08h is not where its last record leaves it", c, data));
      end
    end
  endtask

  // REPORT
  task automatic finish();
    report_figures();
    $display("FIGURE cycles %0d", cycle);
    $display("FIGURE descriptors %0d", descriptors_read);
    for (int r = 0; r < NumRings; r++) begin
      $display("FIGURE ring %0d: %0d written, %0d dropped, %0d overruns reported", r,
               rings[r].delivered, rings[r].dropped, rings[r].overruns);
      if (rings[r].restarted)
        $display("FIGURE ring %0d: sequence began again after the soft reset", r);
    end
    $display("FIGURE memory: %0d bursts, %0d beats, %0d error responses", u_mem.bursts_done,
             u_mem.beats_done, u_mem.errors_sent);
    check(u_mem.errors == 0 && u_ant.errors == 0 && u_axil.protocol_errors == 0,
          "a bus-functional model saw an error");
    if (record_fd != 0) $fclose(record_fd);
    if (errors == 0 && checks > 0 && records_checked > 0) begin
      $display("TEST PASSED %0d checks, %0d records", checks, records_checked);
    end else begin
      $display("TEST FAILED %0d errors in %0d checks, %0d records", errors, checks,
               records_checked);
    end
    $finish;
  endtask

  // MAIN SEQUENCE
  initial begin
    if (!$value$plusargs("casedir=%s", casedir)) casedir = ".";
    dump = $test$plusargs("dump");
    if ($test$plusargs("records")) record_fd = $fopen({casedir, "/records.txt"}, "w");
    read_plan();
    read_images();
    for (int s = 0; s < num_segments; s++) read_expected(s);
    index_records();
    u_mem.ready_low_percent  = mem_random;
    u_mem.response_delay_max = mem_random / 3;

    hard_reset(1'b1);
    setup(1'b1);
    wait_commits();
    dma_segment = 0;
    consumer_enabled = 1'b1;
    soft_reset(0);
    for (int s = 0; s < num_segments; s++) begin
      fork
        run_actions(s);
      join_none
      run_events(s);
      if (segment_end[s] == "end") begin
        while (u_ant.queue.size() != 0) @(posedge clk);
      end else begin
        while (fed() < segment_samples[s] - CutWindow) @(posedge clk);
      end
      close_mode();
      case (segment_end[s])
        "rst": begin
          wait_mid_dma();
          hard_reset(1'b0);
          segment_done(s, 1'b1);
          setup(1'b0);
          wait_commits();
          dma_segment = s + 1;
          load_segment(s + 1, 1'b1);
          consumer_enabled = 1'b1;
          soft_reset(s + 1);
        end
        "soft": begin
          run_past_close(s);
          stop_inputs();
          wait_mid_dma();
          soft_reset(s + 1);
        end
        default: begin
          wait_required(s);
          for (int k = 0; k < s; k++) if (segment_end[k] == "soft") segment_done(k, 1'b1);
          segment_done(s, 1'b0);
          final_rings(s);
          final_registers(s);
        end
      endcase
    end
    finish();
  end

endmodule
