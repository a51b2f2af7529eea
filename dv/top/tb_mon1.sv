// Top-level testbench of the MON1 build against the reference model's records.
module tb_mon1;
  import top_check_pkg::*;

  // LIMITS
  localparam int ProtoTaps = 768;
  localparam int MaxSyncCycles = 16;  // rst_n release to the first transfer
  localparam int HangCycles = 2_000_000;
  localparam int RecordWaitCycles = 900_000;
  localparam int SettleCycles = 160_000;
  localparam int CommitCycles = 5_000;  // idle commits wait at most 4,096 cycles for the idle rule
  localparam int CutWindow = 3_000;  // samples before a cut segment's end where the cut may fall
  localparam int ProgressEvery = 500_000;
  localparam int GeometryHold = 2_500;  // cycles of ENABLE low after a WINDOW or GUARD write
  localparam int StallArm = 64;  // samples before a gap at which the source is told
  localparam int StallSeen = 2_400;  // cycles into a gap by which a stall must be detected
  localparam int StallCleared = 4_000;  // cycles after the input resumes by which STALLED must fall
  localparam longint SegmentSlack = 2 * RecordWaitCycles + SettleCycles + 400_000;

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
  localparam logic [15:0] RegRingBase = 16'h0080;
  localparam logic [15:0] RegCarrierBase = 16'h1000;
  localparam logic [15:0] RegProtoBase = 16'h2000;
  localparam logic [15:0] RegBankBase = 16'h8000;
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
  localparam logic [31:0] BuildValue = 32'h0000_2301;  // one antenna, stream output, 35 carriers
  localparam logic [31:0] AgcReset = 32'h0000_1C18;
  localparam logic [31:0] CtrlEnable = 32'h0000_0001;
  localparam logic [31:0] CtrlSoftReset = 32'h0000_0002;
  localparam logic [31:0] CtrlTableBank = 32'h0000_0010;
  localparam logic [31:0] IrqDrop = 32'h0000_0001;
  localparam logic [31:0] IrqLate = 32'h0000_0002;
  localparam logic [31:0] IrqSuppress = 32'h0000_0008;
  localparam logic [31:0] IrqRecord = 32'h0000_0040;
  localparam logic [31:0] IrqStall = 32'h0000_0080;
  localparam logic [31:0] IrqWatched = IrqDrop | IrqLate | IrqRecord | IrqStall;
  localparam logic [31:0] StatusStalled = 32'h0000_0010;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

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
  logic        irq;
  logic        ant_tvalid;
  logic        ant_tready;
  logic [31:0] ant_tdata;
  logic        axil_awvalid;
  logic        axil_awready;
  logic [15:0] axil_awaddr;
  logic [ 2:0] axil_awprot;
  logic        axil_wvalid;
  logic        axil_wready;
  logic [31:0] axil_wdata;
  logic [ 3:0] axil_wstrb;
  logic        axil_bvalid;
  logic        axil_bready;
  logic [ 1:0] axil_bresp;
  logic        axil_arvalid;
  logic        axil_arready;
  logic [15:0] axil_araddr;
  logic [ 2:0] axil_arprot;
  logic        axil_rvalid;
  logic        axil_rready;
  logic [31:0] axil_rdata;
  logic [ 1:0] axil_rresp;
  logic        rec_tvalid;
  logic        rec_tready;
  logic [63:0] rec_tdata;
  logic [ 7:0] rec_tkeep;
  logic        rec_tlast;

  pyr_mon1_top u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .irq               (irq),
      .s_axis_ant0_tvalid(ant_tvalid),
      .s_axis_ant0_tready(ant_tready),
      .s_axis_ant0_tdata (ant_tdata),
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
      .m_axis_rec_tvalid (rec_tvalid),
      .m_axis_rec_tready (rec_tready),
      .m_axis_rec_tdata  (rec_tdata),
      .m_axis_rec_tkeep  (rec_tkeep),
      .m_axis_rec_tlast  (rec_tlast)
  );

  // BUS-FUNCTIONAL MODELS
  logic [0:0]       source_tvalid;
  logic [0:0][31:0] source_tdata;

  assign ant_tvalid = source_tvalid[0];
  assign ant_tdata  = source_tdata[0];

  pyr_ant_source_bfm #(
      .NumAnt(1)
  ) u_ant (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(source_tvalid),
      .tdata (source_tdata),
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

  pyr_rec_sink_bfm u_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(rec_tvalid),
      .tready(rec_tready),
      .tdata (rec_tdata),
      .tkeep (rec_tkeep),
      .tlast (rec_tlast)
  );

  // CASE SETTINGS
  string casedir;
  int cadence_num = 225;
  int cadence_den = 8;
  int sink_ready_low = 0;
  bit drop_free = 1'b1;
  int num_tables = 1;
  int num_segments = 0;
  longint segment_samples[$];
  string segment_end[$];
  int segment_events[$];  // segment of each event
  longint event_sample[$];
  string event_kind[$];
  int segment_actions[$];  // register writes and input gaps at a sample of a segment
  longint action_sample[$];
  string action_kind[$];
  longint action_first[$];
  longint action_second[$];
  int expect_suppress = 0;  // SUPPRESS_COUNT at the end of a drained segment
  bit stall_checks = 1'b0;  // STALL_COUNT, STATUS.STALLED and the STALL interrupt are checked
  bit both_banks = 1'b0;  // the idle bank 0 gets the case's tables too
  int stalls_seen = 0;

  // Register images
  logic [15:0] table_offset[2][$];
  logic [31:0] table_value[2][$];
  logic [17:0] proto[ProtoTaps];
  logic [15:0] global_offset[$];
  logic [31:0] global_value[$];
  int carrier_number[$];
  logic [31:0] carrier_ctrl[NumCarriers];
  logic [31:0] carrier_nco[NumCarriers];
  logic [31:0] carrier_frame[NumCarriers];
  logic [31:0] carrier_fn[NumCarriers];
  bit carrier_on[NumCarriers];
  int active_bank = 0;

  // EXPECTED RECORDS
  expected_record by_key[longint];
  int current_segment = 0;

  function automatic longint key_of(input int carrier, input int frame, input int slot);
    return (longint'(carrier) << 32) | (longint'(frame) << 3) | longint'(slot);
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
        "sink_ready_low": got = $fscanf(fd, "%d", sink_ready_low);
        "zero_errors": got = $fscanf(fd, "%d", zero_errors);
        "both_banks": got = $fscanf(fd, "%d", both_banks);
        "drop_free": got = $fscanf(fd, "%d", drop_free);
        "rates": got = $fscanf(fd, "%d", rates);
        "tables": got = $fscanf(fd, "%d", num_tables);
        "segments": got = $fscanf(fd, "%d", num_segments);
        "segment": begin
          got = $fscanf(fd, "%d %d %s %d", segment, value, text, records);
          segment_samples.push_back(value);
          segment_end.push_back(text);
        end
        "event": begin
          got = $fscanf(fd, "%d %d %s", segment, value, text);
          segment_events.push_back(segment);
          event_sample.push_back(value);
          event_kind.push_back(text);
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
            "suppress": expect_suppress = int'(value);
            "stall_checks": stall_checks = value != 0;
            "burst_errors": burst_errors = int'(value);
            "detected_ppm": detected_ppm = int'(value);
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
    int number;
    for (int t = 0; t < num_tables; t++) begin
      fd = open_case_file($sformatf("tables%0d.txt", t));
      if (fd == 0) return;
      while ($fscanf(
          fd, "%h %h", offset, value
      ) == 2) begin
        table_offset[t].push_back(offset[15:0]);
        table_value[t].push_back(value);
      end
      $fclose(fd);
    end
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

  // ACTIVITY MONITORS
  longint accepted = 0;  // samples accepted since time 0
  longint fed_base = 0;  // accepted count at the start of the current stream
  bit in_record = 1'b0;
  int unsigned record_starts = 0;
  bit inputs_held = 1'b0;  // between a soft reset write and its end
  longint unsigned held_accept = 0;  // first sample accepted while held, 0 for none
  longint unsigned last_progress = 0;

  function automatic longint fed();
    return accepted - fed_base;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_record <= 1'b0;
    end else begin
      if (ant_tvalid && ant_tready) begin
        accepted <= accepted + 1;
        if (inputs_held && held_accept == 0) held_accept <= cycle;
      end
      if (rec_tvalid && rec_tready) begin
        if (!in_record) record_starts <= record_starts + 1;
        in_record <= !rec_tlast;
      end
    end
  end

  always @(posedge clk) begin
    if ((ant_tvalid && ant_tready) || (rec_tvalid && rec_tready) || (axil_bvalid && axil_bready) ||
        (axil_rvalid && axil_rready)) begin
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
      check(
          !(ant_tready || rec_tvalid || axil_awready || axil_wready || axil_arready ||
              axil_bvalid || axil_rvalid),
          "a VALID or READY output is high in reset");
    end
  end

  // Cycle budget of the case: every stream at its cadence, every input gap, and the
  // longest waits of a segment's set-up and end. It stands in for a wall-clock limit.
  longint unsigned cycle_limit = 0;

  function automatic void set_cycle_limit();
    cycle_limit = 0;
    foreach (segment_samples[s]) begin
      cycle_limit += longint'(segment_samples[s]) * cadence_num / cadence_den + SegmentSlack;
    end
    foreach (action_kind[k]) begin
      if (action_kind[k] == "stall") cycle_limit += longint'(action_first[k]);
    end
    $display("cycle limit %0d", cycle_limit);
  endfunction

  // Watchdog
  always @(posedge clk) begin
    if (cycle_limit != 0 && cycle > cycle_limit) begin
      errors++;
      $error("case not done within its limit of %0d cycles", cycle_limit);
      finish();
    end
    if (cycle - last_progress > HangCycles) begin
      errors++;
      $error("no sample, record beat or register response for %0d cycles", HangCycles);
      finish();
    end
    if (cycle % ProgressEvery == 0 && cycle != 0) begin
      $display("cycle %0d: segment %0d, %0d samples, %0d records, %0d checks, %0d errors", cycle,
               current_segment, fed(), u_sink.records_received, checks, errors);
      $fflush();
    end
  end

  // SCOREBOARD STATE
  carrier_state state[NumCarriers];
  longint max_close_seen = 0;
  int records_in_segment = 0;
  int clipped_in_segment = 0;

  function automatic void reset_states();
    for (int c = 0; c < NumCarriers; c++) state[c] = new();
    max_close_seen = 0;
    records_in_segment = 0;
    clipped_in_segment = 0;
  endfunction

  function automatic void load_segment(input int segment);
    by_key.delete();
    foreach (expected[k]) begin
      if (expected[k].segment == segment) begin
        by_key[key_of(expected[k].carrier, expected[k].frame, expected[k].slot)] = expected[k];
      end
    end
    current_segment = segment;
    reset_states();
  endfunction

  // RECORD CHECKS
  task automatic check_record(input logic [7:0] bytes[]);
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
    found = by_key.exists(key_of(carrier, field_u(bytes, 4, 4), field_u(bytes, 8, 1)));
    check(found, $sformatf("%s: no such record expected in segment %0d", where, current_segment));
    if (!found) return;
    exp = by_key[key_of(carrier, field_u(bytes, 4, 4), field_u(bytes, 8, 1))];
    check(!exp.seen, $sformatf("%s: received twice", where));
    exp.seen = 1'b1;
    records_checked++;
    records_in_segment++;
    if ((field_u(bytes, 11, 1) >> FlagClipped) & 1) clipped_in_segment++;
    cs = state[carrier];

    // ORDER
    g = slot_count(bytes, carrier_fn[carrier]);
    check(g > cs.last_g, $sformatf("%s: slot %0d after slot %0d of the carrier", where, g, cs.last_g
          ));
    check(exp.close_sample + OrderTol >= max_close_seen, $sformatf(
          "%s: window closed at sample %0d, after a record whose window closed at %0d",
          where,
          exp.close_sample,
          max_close_seen
          ));
    if (exp.close_sample > max_close_seen) max_close_seen = exp.close_sample;

    check_fields(bytes, exp, cs, g, carrier_ctrl[carrier], carrier_nco[carrier]);
  endtask

  // Records leave the sink in arrival order and go to the current segment.
  initial begin
    logic [7:0] record[];
    bit found;
    forever begin
      @(posedge clk);
      u_sink.pop(record, found);
      while (found) begin
        check_record(record);
        u_sink.pop(record, found);
      end
    end
  end

  // STIMULUS
  task automatic load_stream(input int segment);
    u_ant.queue.delete();
    u_ant.load_file($sformatf("%s/seg%0d_ant0.hex", casedir, segment));
    check(u_ant.queue.size() == segment_samples[segment], $sformatf(
          "segment %0d stream holds %0d samples, plan says %0d",
          segment,
          u_ant.queue.size(),
          segment_samples[segment]
          ));
  endtask

  task automatic load_zeros(input longint count);
    u_ant.queue.delete();
    for (longint n = 0; n < count; n++) u_ant.push('0);
  endtask

  // The source stops at an edge that takes its sample or has none, so nothing is withdrawn.
  task automatic stop_source();
    do @(posedge clk); while (ant_tvalid && !ant_tready);
    u_ant.stop();
    @(posedge clk);
  endtask

  // PROGRAMMING
  // Bits a table word holds; the others read as the block likes.
  function automatic logic [31:0] table_mask(input logic [15:0] offset);
    if (offset < 16'h0040) return 32'h03FF_FFFF;
    if (offset < 16'h0080) return 32'h0000_00FF;
    if (offset < 16'h2000) return 32'h0000_0007;
    return 32'h0000_FFFF;
  endfunction

  task automatic load_tables(input int bank, input int image);
    for (int k = 0; k < table_offset[image].size(); k++) begin
      reg_write(bank_reg(bank, table_offset[image][k]), table_value[image][k]);
    end
    for (int k = 0; k < table_offset[image].size(); k += 37) begin
      reg_expect(bank_reg(bank, table_offset[image][k]), table_value[image][k], table_mask(
                 table_offset[image][k]), $sformatf("bank %0d table word", bank));
    end
  endtask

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

  // No carrier word has been made since the reset, so the interface takes the commits
  // of the still disabled carriers without a frame decision. The input stays idle
  // until every commit reads 0.
  task automatic wait_commits();
    logic [31:0] data;
    longint unsigned start;
    longint taken;
    bit pending;
    start = cycle;
    taken = accepted;
    pending = 1'b1;
    while (pending && cycle - start <= CommitCycles) begin
      pending = 1'b0;
      foreach (carrier_number[k]) begin
        reg_read(carrier_reg(carrier_number[k], Commit), data);
        if (data[0]) pending = 1'b1;
      end
    end
    check(!pending, $sformatf(
          "commits of disabled carriers not taken %0d cycles after the set-up", cycle - start));
    check(accepted == taken, "antenna sample accepted while the commits were pending");
    $display("cycle %0d: set-up commits taken, polled for %0d cycles", cycle, cycle - start);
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

  // Register side of a test start: bus responses, tables, prototype, settings, commits.
  task automatic setup(input bit first);
    logic [31:0] data;
    reg_expect(RegId, IdValue, 32'hFFFF_FFFF, "ID");
    reg_expect(RegBuild, BuildValue, 32'h0000_FF3F, "BUILD");
    reg_expect(RegCtrl, 32'h0, 32'h0000_0013, "CTRL after reset");
    reg_expect(RegAgc, AgcReset, 32'h007F_1FFF, "AGC after reset");

    // Bank 0 is active after reset, so a table write there is refused.
    reg_write(bank_reg(0, 16'h0000), 32'h0155_5555, RespSlverr);
    reg_expect(RegStatus, 32'h0000_0002, 32'h0000_000B, "STATUS: bank 0 active, bank 1 idle");
    load_tables(1, 0);
    reg_write(RegCtrl, CtrlTableBank);
    active_bank = 1;
    reg_expect(RegStatus, 32'h0000_0009, 32'h0000_000B, "STATUS: bank 1 active, bank 0 idle");
    if (both_banks) load_tables(0, 0);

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
    program_carriers();
  endtask

  // Responses of the register bus that the interface document lists.
  task automatic bus_responses();
    logic [31:0] data;
    logic [ 1:0] resp;
    reg_read(RegRingBase, data, RespDecerr);
    check(data == 0, $sformatf("unmapped read returned 0x%08h", data));
    reg_write(RegRingBase, 32'hFFFF_FFFF, RespDecerr);
    reg_write(RegId, 32'h0, RespOkay);
    reg_expect(RegId, IdValue, 32'hFFFF_FFFF, "ID after a write");
    u_axil.write(RegIrqEnable, 32'h0000_0141, 4'b0001, resp);
    check(resp == RespOkay, "byte write of IRQ_ENABLE refused");
    reg_expect(RegIrqEnable, 32'h0000_0041, 32'h0000_007F, "IRQ_ENABLE after a byte write");
    reg_write(RegIrqEnable, 32'h0);
    u_axil.write(bank_reg(0, 16'h0004), 32'h1, 4'b0011, resp);
    check(resp == RespSlverr, $sformatf("byte write to a table answered %0d", resp));
  endtask

  // A read returns the register as it was at some cycle from its address handshake on,
  // so that handshake bounds the last cycle known to be in the soft reset.
  longint unsigned read_address_cycle = 0;

  always @(posedge clk) if (axil_arvalid && axil_arready) read_address_cycle <= cycle;

  // Soft reset with ENABLE set: drain, clear, then a sample in the first cycle after.
  // Samples may be taken again once a read has returned SOFT_RESET low, never before.
  task automatic soft_reset(input int next_segment, input bit cut);
    logic [31:0] data;
    logic [31:0] ctrl;
    int unsigned starts;
    longint unsigned last_busy;
    bit first_ready;
    ctrl = CtrlEnable | CtrlSoftReset | (active_bank ? CtrlTableBank : 32'h0);
    stop_source();
    reg_write(RegCtrl, ctrl);
    held_accept = 0;
    inputs_held = 1'b1;
    starts = record_starts;
    fed_base = accepted;
    load_stream(next_segment);
    u_ant.start(cadence_num, cadence_den);
    data = 32'h2;
    last_busy = cycle;
    while (data[1]) begin
      reg_read(RegCtrl, data);
      if (data[1]) begin
        last_busy = read_address_cycle;
        reg_expect(RegId, IdValue, 32'hFFFF_FFFF, "ID during the soft reset");
      end
    end
    @(posedge clk);
    first_ready = ant_tready;
    inputs_held = 1'b0;
    check(held_accept == 0 || held_accept > last_busy, $sformatf(
          "antenna sample accepted in cycle %0d, in the soft reset (SOFT_RESET read 1 from cycle %0d)",
          held_accept,
          last_busy
          ));
    check(first_ready, "antenna input not ready in the first cycle after SOFT_RESET reads 0");
    check(record_starts == starts && !in_record, $sformatf(
          "%0d records started during the soft reset, or one was left unfinished",
          record_starts - starts
          ));
    check(data[0] == 1'b1, "ENABLE lost in the soft reset");
    if (!cut) recommit(next_segment);
    if (cut) segment_done(current_segment, 1'b1);
    load_segment(next_segment);
    clear_counters();
  endtask

  // Only a commit sets the settings-changed flag, and a soft reset clears it. The
  // soft reset that starts a case follows the setup's commits of disabled carriers,
  // so they are committed again. A soft reset that cuts a segment is not followed by
  // a commit, and the next segment's first records must come without the flag.
  // A carrier action at sample 0 goes into this commit, taken at the decision before
  // frame 0, because the shadow set must not be written while it is pending.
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

  function automatic bit start_action(input int index, input int segment);
    return segment_actions[index] == segment && action_sample[index] == 0 &&
        action_kind[index] == "carrier";
  endfunction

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

  // rst_n, with the sources and the sink reset alongside, and accesses in the first cycle after.
  task automatic hard_reset(input bit first);
    logic [31:0] data;
    logic [1:0] resp;
    longint unsigned released;
    longint unsigned read_done;
    longint unsigned first_sample;
    longint unsigned first_offer;
    @(negedge clk);
    rst_n = 1'b0;
    u_ant.stop();
    repeat (5) @(negedge clk);
    fed_base = accepted;
    load_zeros(1);
    u_ant.start(0, 1);
    active_bank = 0;
    rst_n = 1'b1;
    released = cycle;
    first_sample = 0;
    fork
      begin
        u_axil.read(first ? RegAgc : RegIrqEnable, data, resp);
        read_done = cycle;
      end
      begin
        do @(posedge clk); while (!ant_tvalid);
        first_offer = cycle;
        while (!ant_tready) @(posedge clk);
        first_sample = cycle;
      end
    join
    u_ant.stop();
    repeat (2) @(posedge clk);
    check(fed() == 1, $sformatf("%0d antenna samples accepted after rst_n, one was offered", fed()
          ));
    check(resp == RespOkay && data == (first ? AgcReset : 32'h0), $sformatf(
          "first read after rst_n: response %0d, data 0x%08h", resp, data));
    check(read_done - released <= MaxSyncCycles, $sformatf(
          "first read after rst_n took %0d cycles", read_done - released));
    check(first_sample - ((first_offer > released) ? first_offer : released) <= MaxSyncCycles,
          $sformatf(
          "first antenna sample after rst_n, offered %0d cycles after the release, accepted %0d cycles after it",
          first_offer - released,
          first_sample - released
          ));
    check(u_sink.records.size() == 0, "records left in the sink at reset");
  endtask

  // Table bank rewritten under traffic: load the idle bank, switch, and see the old
  // bank refuse writes until its last job is done.
  task automatic bank_switch(input longint at);
    logic [31:0] data;
    int old_bank;
    int new_bank;
    int polls;
    old_bank = active_bank;
    new_bank = 1 - active_bank;
    reg_expect(RegStatus, new_bank ? 32'h2 : 32'h1, new_bank ? 32'h2 : 32'h1,
               "STATUS: idle bank before loading");
    load_tables(new_bank, 1);
    wait (accepted - fed_base >= at);
    reg_write(RegCtrl, CtrlEnable | (new_bank ? CtrlTableBank : 32'h0));
    active_bank = new_bank;
    reg_write(bank_reg(old_bank, table_offset[0][0]), ~table_value[0][0], RespSlverr);
    reg_expect(bank_reg(old_bank, table_offset[0][0]), table_value[0][0], table_mask(
               table_offset[0][0]), "old bank word after a refused write");
    reg_write(bank_reg(new_bank, table_offset[1][0]), ~table_value[1][0], RespSlverr);
    reg_expect(RegStatus, new_bank ? 32'h8 : 32'h0, 32'h8, "STATUS: active bank after the switch");
    polls = 0;
    data  = 0;
    while (!data[old_bank]) begin
      reg_read(RegStatus, data);
      polls++;
      repeat (200) @(posedge clk);
    end
    $display("old bank %0d idle after %0d polls, %0d samples after the switch", old_bank, polls,
             fed() - at);
    reg_write(bank_reg(old_bank, table_offset[0][0]), table_value[0][0], RespOkay);
  endtask

  // ACTIONS
  // Carrier settings committed, window geometry changed with ENABLE low, and input
  // gaps, each at a sample count of the segment.
  task automatic run_actions(input int segment);
    foreach (action_kind[k]) begin
      if (segment_actions[k] != segment || start_action(k, segment)) continue;

      // A gap is armed ahead of its sample, so the source never offers that sample.
      if (action_kind[k] == "stall") begin
        while (fed() < action_sample[k] - StallArm) @(posedge clk);
        u_ant.pause(action_sample[k], int'(action_first[k]), 1'b1);
      end
      while (fed() < action_sample[k]) @(posedge clk);
      $display("cycle %0d: %s %0d %0d at sample %0d", cycle, action_kind[k], action_first[k],
               action_second[k], fed());
      case (action_kind[k])
        "carrier": carrier_commit(int'(action_first[k]), 32'(action_second[k]));
        "shadow": carrier_shadow(int'(action_first[k]), 32'(action_second[k]));
        "active": active_check(int'(action_first[k]), 32'(action_second[k]));
        "geometry": geometry_change(32'(action_first[k]), 32'(action_second[k]));
        "stall": input_stall(action_sample[k], int'(action_first[k]));
        "retune": state[int'(action_first[k])].retune_g.push_back(int'(action_second[k]));
        default: check(1'b0, $sformatf("unknown action %s", action_kind[k]));
      endcase
    end
  endtask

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

  // The active set and the commit flag at a point between two decisions
  task automatic active_check(input int c, input logic [31:0] ctrl);
    reg_expect(carrier_reg(c, Commit), 32'h0, 32'h1, $sformatf("COMMIT of carrier %0d", c));
    reg_expect(carrier_reg(c, ActCtrl), ctrl, 32'h0FF3_3F01, $sformatf("ACT_CTRL of carrier %0d",
                                                                       c));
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

  // The source holds back sample n for gap cycles. A gap of 2,200 cycles or more is a
  // stall: it must be seen in STATUS, IRQ_STATUS, irq and STALL_COUNT while it lasts,
  // and STALLED must fall soon after the input resumes.
  task automatic input_stall(input longint n, input int gap);
    logic [31:0] data;
    longint unsigned stopped;
    while (fed() < n) @(posedge clk);
    stopped = cycle;
    if (gap >= 2_200 && stall_checks) begin
      while (cycle - stopped < StallSeen) @(posedge clk);
      check(fed() == n, $sformatf("sample %0d taken during the gap", fed()));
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
    end else if (gap <= 1_000 && stall_checks) begin
      while (fed() == n) @(posedge clk);
      repeat (StallCleared) @(posedge clk);
      reg_expect(RegStallCount, 32'(stalls_seen), 32'hFFFF_FFFF, "STALL_COUNT after a short gap");
    end
  endtask

  // SEGMENT END
  task automatic wait_mid_record();
    for (int n = 0; n < RecordWaitCycles && !in_record; n++) @(posedge clk);
    check(in_record, "no record in flight for the cut");
  endtask

  task automatic segment_done(input int segment, input bit cut);
    int missing;
    int seen;
    missing = 0;
    seen = 0;
    foreach (expected[k]) begin
      if (expected[k].segment != segment) continue;
      if (expected[k].seen) seen++;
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
    $display("segment %0d: %0d records checked, %0d missing, ended by %s", segment, seen, missing,
             cut ? "a reset" : "the end of the stream");
  endtask

  task automatic wait_required(input int segment);
    bit done;
    for (int n = 0; n < RecordWaitCycles; n += 1000) begin
      done = 1'b1;
      foreach (expected[k]) begin
        if (expected[k].segment == segment && expected[k].required && !expected[k].seen) begin
          done = 1'b0;
          break;
        end
      end
      if (done) break;
      repeat (1000) @(posedge clk);
    end
    repeat (SettleCycles) @(posedge clk);
  endtask

  // Counters, status and interrupt after a drained segment.
  task automatic final_registers();
    logic [31:0] data;
    reg_read(RegDropCount, data);
    if (drop_free) check(data == 0, $sformatf("DROP_COUNT %0d", data));
    reg_expect(RegLateCount, 32'h0, 32'hFFFF_FFFF, "LATE_COUNT");
    reg_expect(RegSuppressCount, 32'(expect_suppress), 32'hFFFF_FFFF, "SUPPRESS_COUNT");
    reg_expect(RegRecordCount, 32'(records_in_segment), 32'hFFFF_FFFF, "RECORD_COUNT");
    reg_expect(RegClipCount, 32'(clipped_in_segment), 32'hFFFF_FFFF, "CLIP_COUNT");

    // The input stopped at the end of the stream, and a stall that does not end is
    // counted once.
    if (stall_checks) begin
      reg_expect(RegStallCount, 32'(stalls_seen + 1), 32'hFFFF_FFFF,
                 "STALL_COUNT with the input stopped at the end");
      reg_expect(RegStatus, StatusStalled, StatusStalled, "STATUS.STALLED with the input stopped");
    end
    reg_read(RegIrqStatus, data);
    check(data[6] == (records_in_segment != 0) && (!drop_free || !data[0]) && !data[1] &&
            data[3] == (expect_suppress != 0) && (!stall_checks || data[7]), $sformatf(
          "IRQ_STATUS 0x%08h", data));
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
      c = carrier_number[k];
      check_nco_now(c);
      reg_read(carrier_reg(c, FrameNow), data);
      now_frame = int'(data[21:0]);
      if (state[c].last_g >= 0) begin
        check(
            ((now_frame - int'(carrier_fn[c][21:0])) & FrameMask) * SlotsPerFrame + int'(data[26:24]) >=
              state[c].last_g + frame_now_lead(),
            $sformatf("carrier %0d: FRAME_NOW 0x%08h is not where its last record leaves it", c, data));
      end
    end
  endtask

  // NCO_NOW holds the carrier's word with every estimate applied whose strobe has
  // passed, so it is the rebuilt word with none, some or all of the estimates still
  // pending at the end.
  task automatic check_nco_now(input int c);
    logic [31:0] data;
    longint offset;
    longint rate;
    longint estimate;
    int count;
    bit match;
    carrier_state cs;
    cs = state[c];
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

  // REPORT
  task automatic finish();
    report_figures();
    check(u_sink.errors == 0 && u_ant.errors == 0 && u_axil.protocol_errors == 0,
          "a bus-functional model saw an error");
    if (errors == 0 && checks > 0 && records_checked > 0) begin
      $display("TEST PASSED %0d checks, %0d records, %0d cycles", checks, records_checked, cycle);
    end else begin
      $display("TEST FAILED %0d errors in %0d checks, %0d records, %0d cycles", errors, checks,
               records_checked, cycle);
    end
    $finish;
  endtask

  // MAIN SEQUENCE
  initial begin
    if (!$value$plusargs("casedir=%s", casedir)) casedir = ".";
    dump = $test$plusargs("dump");
    read_plan();
    read_images();
    for (int s = 0; s < num_segments; s++) read_expected(s);
    set_cycle_limit();
    u_sink.ready_low_percent = sink_ready_low;
    reset_states();

    hard_reset(1'b1);
    setup(1'b1);
    wait_commits();
    soft_reset(0, 1'b0);
    for (int s = 0; s < num_segments; s++) begin
      fork
        run_actions(s);
      join_none
      foreach (event_kind[k]) begin
        if (segment_events[k] == s && event_kind[k] == "bank") bank_switch(event_sample[k]);
      end
      if (segment_end[s] == "end") wait (u_ant.queue.size() == 0);
      else wait (accepted - fed_base >= segment_samples[s] - CutWindow);
      case (segment_end[s])
        "rst": begin
          wait_mid_record();
          hard_reset(1'b0);
          segment_done(s, 1'b1);
          setup(1'b0);
          wait_commits();
          soft_reset(s + 1, 1'b0);
        end
        "soft": begin
          wait_mid_record();
          soft_reset(s + 1, 1'b1);
        end
        default: begin
          wait_required(s);
          segment_done(s, 1'b0);
          final_registers();
        end
      endcase
    end
    finish();
  end

endmodule
