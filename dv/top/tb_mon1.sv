// Top-level testbench of the MON1 build against the reference model's records.
module tb_mon1;

  // LIMITS
  localparam int NumCarriers = 35;
  localparam int SlotsPerFrame = 8;
  localparam int FrameMask = 32'h003F_FFFF;
  localparam int ProtoTaps = 768;
  localparam int HeaderBytes = 64;
  localparam int MaxSyncCycles = 16;  // rst_n release to the first transfer
  localparam int HangCycles = 2_000_000;
  localparam int RecordWaitCycles = 900_000;
  localparam int SettleCycles = 160_000;
  localparam int CommitCycles = 12_000;
  localparam int CutWindow = 3_000;  // samples before a cut segment's end where the cut may fall
  localparam int PrerollSamples = 8_000;
  localparam int ProgressEvery = 500_000;

  // TOLERANCES (see the top-level test notes)
  localparam int TimingTol = 64;  // 1/256 sample
  localparam int RatesTimingTol = 128;
  localparam longint FreqTol = 64'd429_497;  // 40 Hz in NCO words
  localparam int FreqTolSnr = 15 * 64;
  localparam int GainTol = 1;
  localparam int TrainingTol = 2;
  localparam int ClipTol = 3;
  localparam int TimestampTol = 96;  // input samples
  localparam int TimestampStepTol = 40;
  localparam int SnrTol = 64;  // 1/64 dB
  localparam int SnrClean = 20 * 64;  // above this the block's own arithmetic sets the figure
  localparam int EvmTol = 128;
  localparam int NoiseTol = 32;
  localparam int SnrSteers = 6 * 64;  // SYNC.loop_quality at its reset value
  localparam int EvmBroken = -10 * 64;  // EVM of a burst the equalizer has lost
  localparam int CirTol = 64;  // on top of the SNR rule, for the small cross-phase term
  localparam int CirHigh = 30 * 64;
  localparam int OrderTol = 64;  // input samples between window closes
  localparam real BerFactor = 1.4;  // about 0.3 dB on the BER slope at these error rates
  localparam int BerSlack = 16;
  localparam real RatesTarget = 0.995;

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
  localparam logic [15:0] RegAgc = 16'h0040;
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
  localparam logic [31:0] IrqRecord = 32'h0000_0040;
  localparam logic [31:0] IrqWatched = IrqDrop | IrqLate | IrqRecord;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  // RECORD FLAGS AND LOOSE CHECKS
  localparam int FlagNoBurst = 0;
  localparam int FlagAmbiguous = 1;
  localparam int FlagClipped = 2;
  localparam int FlagSettingsChanged = 3;
  localparam int FlagLoopsUpdated = 4;
  localparam int FlagLowQuality = 5;
  localparam int LooseDetect = 1;
  localparam int LooseNoBurst = 2;
  localparam int LooseAmbiguous = 4;
  localparam int LooseQuality = 8;
  localparam int LooseClip = 16;
  localparam int LoosePower = 32;

  // CLOCK AND RESET
  // rst_n falls before the first clock edge, so every flop starts from its reset
  // and not from the random initial state.
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;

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

  // CHECK ACCOUNTING
  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic longint abs_of(input longint value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic longint signed32(input longint value);
    logic [31:0] word;
    word = value[31:0];
    return longint'($signed(word));
  endfunction

  // CASE SETTINGS
  string casedir;
  bit dump = 1'b0;  // print every record
  int cadence_num = 225;
  int cadence_den = 8;
  int preroll_num = 0;
  int preroll_den = 1;
  int sink_ready_low = 0;
  bit zero_errors = 1'b1;
  bit drop_free = 1'b1;
  bit rates = 1'b0;
  int num_tables = 1;
  int num_segments = 0;
  longint segment_samples[$];
  string segment_end[$];
  int segment_events[$];  // segment of each event
  longint event_sample[$];
  string event_kind[$];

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
  int timing_shift = 2;
  int ramp_max = 4;
  int guard_point = 616;
  int active_bank = 0;

  // EXPECTED RECORDS
  // Fields that depend on the window start, for the model's start and for every
  // other start that comes close to it.
  class measured_set;
    int timing_low;  // timings of the lags near the window's strongest
    int timing_high;
    int snr;
    int cir;
    int noise;
    int evm;
    int training_errors;
    longint freq_error;
    int model_errors;  // against the transmitted bits, -1 without them
  endclass

  class expected_record;
    int segment;
    bit required;
    int carrier;
    int frame;
    int slot;
    int g;
    int length;
    int num_taps;
    int tsc;
    int modulation;
    int ring;
    int flags;
    int gain;
    int clip_count;
    longint seq_number;
    longint timestamp;
    longint nco_freq;
    int timing;
    int phase;
    int power;
    int power_tol;
    int soft_bits;
    longint close_sample;
    int loose;
    bit truth;
    int truth_modulation;
    int truth_tsc;
    int truth_timing;
    measured_set sets[$];
    int soft_values[$];
    string hard_bits;
    string truth_bits;
    bit seen;
  endclass

  expected_record expected[$];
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
        "preroll_cadence": got = $fscanf(fd, "%d %d", preroll_num, preroll_den);
        "sink_ready_low": got = $fscanf(fd, "%d", sink_ready_low);
        "zero_errors": got = $fscanf(fd, "%d", zero_errors);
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
    int got;
    string tag;
    longint field[28];
    int value;
    expected_record rec;
    fd = open_case_file($sformatf("seg%0d_expected.txt", segment));
    if (fd == 0) return;
    while (!$feof(
        fd
    )) begin
      got = $fscanf(fd, "%s", tag);
      if (got != 1) break;
      if (tag != "R") begin
        check(1'b0, $sformatf("expected records: tag %s", tag));
        break;
      end
      for (int k = 0; k < 28; k++) got = $fscanf(fd, "%d", field[k]);
      rec = new();
      rec.segment = segment;
      rec.required = field[0] != 0;
      rec.carrier = int'(field[1]);
      rec.frame = int'(field[2]);
      rec.slot = int'(field[3]);
      rec.g = int'(field[4]);
      rec.length = int'(field[5]);
      rec.num_taps = int'(field[6]);
      rec.tsc = int'(field[7]);
      rec.modulation = int'(field[8]);
      rec.ring = int'(field[9]);
      rec.flags = int'(field[10]);
      rec.gain = int'(field[11]);
      rec.clip_count = int'(field[12]);
      rec.seq_number = field[13];
      rec.timestamp = field[14];
      rec.nco_freq = field[15];
      rec.phase = int'(field[16]);
      rec.timing = int'(field[17]);
      rec.power = int'(field[18]);
      rec.power_tol = int'(field[19]);
      rec.soft_bits = int'(field[20]);
      rec.close_sample = field[21];
      rec.loose = int'(field[22]);
      rec.truth = field[23] != 0;
      rec.truth_modulation = int'(field[24]);
      rec.truth_tsc = int'(field[25]);
      rec.truth_timing = int'(field[26]);
      for (int k = 0; k < int'(field[27]); k++) begin
        measured_set set;
        set = new();
        got = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d",
            set.timing_low,
            set.timing_high,
            set.snr,
            set.cir,
            set.noise,
            set.evm,
            set.training_errors,
            set.freq_error,
            set.model_errors
        );
        rec.sets.push_back(set);
      end
      if (rec.soft_bits == 0) begin
        got = $fscanf(fd, "%s", tag);
      end else begin
        for (int k = 0; k < rec.soft_bits; k++) begin
          got = $fscanf(fd, "%d", value);
          rec.soft_values.push_back(value);
        end
      end
      got = $fscanf(fd, "%s", rec.hard_bits);
      got = $fscanf(fd, "%s", rec.truth_bits);
      expected.push_back(rec);
    end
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

  // Watchdog
  always @(posedge clk) begin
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
  class carrier_state;
    int last_g;
    longint last_timestamp;
    longint last_model_timestamp;
    longint phase;
    longint offset;
    longint rate;
    int pending_g[$];
    longint pending_timing[$];
    longint pending_freq[$];
    longint max_close;
    function new();
      last_g = -1;
      phase  = 0;
      offset = 0;
      rate   = 0;
    endfunction
  endclass

  carrier_state state[NumCarriers];
  localparam longint NoEstimate = 64'h7FFF_FFFF_FFFF_FFFF;  // timing without a frequency estimate

  // round(x / 2^k) as carrier recovery and the resampler take it, floor(x / 2^k + 1/2)
  function automatic longint round_shift(input longint value, input int shift);
    return (value >>> shift) + ((value >>> (shift - 1)) & 1);
  endfunction

  // Frequency loop step: a shift of 0 turns its term off.
  function automatic void loop_step(input int carrier, input longint estimate, inout longint rate,
                                    inout longint offset);
    int kp;
    int ki;
    kp = int'(carrier_ctrl[carrier][23:20]);
    ki = int'(carrier_ctrl[carrier][27:24]);
    if (ki != 0) rate += round_shift(estimate, ki);
    offset += ((kp != 0) ? round_shift(estimate, kp) : 0) + rate;
    offset = signed32(offset);
    rate   = signed32(rate);
  endfunction

  // Grid phase moved by one timing estimate: the rounded correction, limited to
  // the steps between the guard point and the end of the slot.
  function automatic longint ramp_of(input int timing);
    longint correction;
    longint reach;
    correction = (timing_shift == 0) ? longint'(timing) :
        round_shift(longint'(timing), timing_shift);
    reach = longint'((guard_point < 625) ? (625 - guard_point) / 2 : 0) * ((ramp_max < 64) ? ramp_max : 64);
    if (correction > reach) return reach;
    if (correction < -reach) return -reach;
    return correction;
  endfunction
  longint max_close_seen = 0;
  int records_in_segment = 0;
  int clipped_in_segment = 0;

  // Figures
  int records_checked = 0;
  int records_marginal_taken = 0;
  int records_placement = 0;
  int records_detection = 0;
  longint bits_compared = 0;
  longint dut_bit_errors = 0;
  longint model_bit_errors = 0;
  longint model_disagreements = 0;
  longint soft_sum_dut = 0;
  longint soft_sum_model = 0;
  longint soft_count = 0;
  longint worst_timing = 0;
  longint worst_freq = 0;
  longint worst_snr = 0;
  longint worst_evm = 0;
  longint worst_power = 0;
  longint worst_timestamp = 0;
  int rates_bursts = 0;
  int rates_dut_ok = 0;
  int rates_model_ok = 0;
  int rates_model_bursts = 0;
  int rates_dut_mod = 0;
  int rates_dut_tsc = 0;
  int rates_dut_timing = 0;
  longint untracked = 0;  // differences that are not reported as figures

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
  function automatic int field_u(input logic [7:0] bytes[], input int at, input int size);
    longint value;
    value = 0;
    for (int k = size - 1; k >= 0; k--) value = (value << 8) | longint'(bytes[at+k]);
    return int'(value);
  endfunction

  function automatic longint field_l(input logic [7:0] bytes[], input int at, input int size);
    longint value;
    value = 0;
    for (int k = size - 1; k >= 0; k--) value = (value << 8) | longint'(bytes[at+k]);
    return value;
  endfunction

  function automatic int field_s16(input logic [7:0] bytes[], input int at);
    logic [15:0] word;
    word = {bytes[at+1], bytes[at]};
    return int'($signed(word));
  endfunction

  // The frequency estimate is the angle between two half-midamble correlations,
  // and a rounding moves it in proportion to their noise amplitude: 40 Hz at
  // 15 dB and above, doubled for every 6 dB less.
  function automatic longint freq_tol(input int snr);
    if (snr >= FreqTolSnr) return FreqTol;
    return longint'(real'(FreqTol) * $pow(2.0, real'(FreqTolSnr - snr) / (6.0 * 64.0)));
  endfunction

  // 1 dB, and a quarter of every dB above 20 dB.
  function automatic longint level_tol(input int model);
    return SnrTol + ((model > SnrClean) ? (model - SnrClean) / 4 : 0);
  endfunction

  function automatic void compare_near(input string name, input longint dut, input longint model,
                                       input longint tolerance, inout longint worst,
                                       input string where);
    longint diff;
    diff = abs_of(dut - model);
    if (diff > worst) worst = diff;
    check(diff <= tolerance, $sformatf(
          "%s: %s %0d, model %0d, tolerance %0d", where, name, dut, model, tolerance));
  endfunction

  function automatic bit set_matches(input logic [7:0] bytes[], input expected_record exp,
                                     input measured_set set, input longint position,
                                     input longint frequency);
    bit ok;
    ok = position >= set.timing_low + exp.phase - TimingTol && position <= set.timing_high + exp.phase + TimingTol;
    // A clipped slot's residual depends on how each rounding meets the clipping.
    if (exp.clip_count > 0) return ok;
    ok &= abs_of(field_s16(bytes, 38) - set.snr) <= level_tol(set.snr);
    // Above 30 dB the cross term is too small to hold the block to a value.
    if (set.cir > CirHigh) ok &= field_s16(bytes, 40) > CirHigh - 5 * 64;
    else ok &= abs_of(field_s16(bytes, 40) - set.cir) <= CirTol + level_tol(set.cir);
    ok &= abs_of(field_s16(bytes, 46) - set.noise) <= NoiseTol + level_tol(set.snr);
    if (set.evm < EvmBroken)
      ok &= abs_of(field_s16(bytes, 42) - set.evm) <= EvmTol + level_tol(-set.evm);
    // Below the loop quality the estimate steers nothing and is mostly noise.
    if (set.snr < SnrSteers) return ok;
    ok &= abs_of(
        signed32(frequency - signed32(exp.nco_freq) - set.freq_error)
    ) <= freq_tol(
        set.snr
    );
    ok &= abs_of(
        field_u(bytes, 13, 1) - set.training_errors
    ) <= TrainingTol + set.training_errors / 2;
    return ok;
  endfunction

  // Each field of a record that matches no start, against the model's own start.
  function automatic void report_set(input logic [7:0] bytes[], input expected_record exp,
                                     input measured_set set, input longint position,
                                     input longint frequency, input string where);
    $display("%s: burst at %0d/256 sample (loop phase %0d), model %0d (phase %0d), tolerance %0d",
             where, position, position - field_s16(bytes, 36), exp.timing + exp.phase, exp.phase,
             TimingTol);
    $display("%s: carrier frequency %0d, model %0d (freq_error %0d, model %0d), tolerance %0d",
             where, frequency, signed32(exp.nco_freq) + set.freq_error, signed32(
             field_l(bytes, 32, 4)), set.freq_error, FreqTol);
    $display("%s: snr %0d cir %0d noise %0d evm %0d training_errors %0d", where, field_s16(
             bytes, 38), field_s16(bytes, 40), field_s16(bytes, 46), field_s16(bytes, 42), field_u(
             bytes, 13, 1));
    $display("%s: model snr %0d cir %0d noise %0d evm %0d training_errors %0d", where, set.snr,
             set.cir, set.noise, set.evm, set.training_errors);
  endfunction

  task automatic check_record(input logic [7:0] bytes[]);
    int length;
    int carrier;
    int frame;
    int slot;
    int tsc_mod;
    int flags;
    int soft_bits;
    int tsc;
    int modulation;
    int g;
    int timing;
    longint freq_error;
    longint nco_freq;
    longint nco_expect;
    longint timestamp;
    longint diff;
    bit detection_same;
    bit burst_same;
    bit placement_same;
    int matched;
    longint dut_position;
    longint dut_frequency;
    measured_set set;
    bit found;
    int dut_errors;
    int model_errors;
    int disagreements;
    int soft_value;
    int bit_value;
    string where;
    expected_record exp;
    carrier_state cs;

    length = field_u(bytes, 0, 2);
    carrier = field_u(bytes, 3, 1);
    frame = field_u(bytes, 4, 4);
    slot = field_u(bytes, 8, 1);
    tsc_mod = field_u(bytes, 10, 1);
    flags = field_u(bytes, 11, 1);
    soft_bits = field_u(bytes, 48, 2);
    tsc = tsc_mod & 7;
    modulation = (tsc_mod >> 4) & 1;
    where = $sformatf("record carrier %0d frame %0d slot %0d", carrier, frame, slot);

    // FORMAT
    check(bytes.size() >= HeaderBytes && length == bytes.size(), $sformatf(
          "%s: length %0d, %0d bytes", where, length, bytes.size()));
    if (bytes.size() < HeaderBytes) return;
    check(field_u(bytes, 2, 1) == 1, $sformatf("%s: version %0d", where, field_u(bytes, 2, 1)));
    check(carrier < NumCarriers && slot < SlotsPerFrame && (frame & ~FrameMask) == 0, $sformatf(
          "%s: carrier, frame or slot out of range", where));
    check((tsc_mod & 8'h88) == 0 && (flags & 8'hC0) == 0, $sformatf(
          "%s: reserved bits of tsc_modulation 0x%02h or flags 0x%02h set", where, tsc_mod, flags));
    for (int k = 50; k < HeaderBytes; k++) begin
      if (bytes[k] != 0) begin
        check(1'b0, $sformatf("%s: reserved byte %0d is 0x%02h", where, k, bytes[k]));
        break;
      end
    end
    check(length == HeaderBytes + 16 * ((soft_bits + 15) / 16), $sformatf(
          "%s: length %0d for %0d soft bits", where, length, soft_bits));
    for (int k = HeaderBytes + soft_bits; k < bytes.size(); k++) begin
      if (bytes[k] != 0) begin
        check(1'b0, $sformatf("%s: padding byte %0d is 0x%02h", where, k, bytes[k]));
        break;
      end
    end
    for (int k = 0; k < soft_bits && HeaderBytes + k < bytes.size(); k++) begin
      if (bytes[HeaderBytes+k][7:5] != 3'b000 && bytes[HeaderBytes+k][7:5] != 3'b111) begin
        check(1'b0, $sformatf(
              "%s: soft byte %0d is 0x%02h, not a sign-extended 6-bit value",
              where,
              k,
              bytes[HeaderBytes+k]
              ));
        break;
      end
    end
    if (carrier >= NumCarriers) return;

    if (dump) begin
      $display(
          "DUT %s: tsc %0d mod %0d flags 0x%02h gain %0d timing %0d freq %0d nco 0x%08h snr %0d cir %0d evm %0d power %0d noise %0d ts %0d",
          where, tsc, modulation, flags, field_u(bytes, 12, 1), field_s16(bytes, 36), signed32(
          field_l(bytes, 32, 4)), field_l(bytes, 28, 4), field_s16(bytes, 38), field_s16(bytes, 40),
          field_s16(bytes, 42), field_s16(bytes, 44), field_s16(bytes, 46), field_l(bytes, 20, 8));
    end

    // MATCH
    found = by_key.exists(key_of(carrier, frame, slot));
    check(found, $sformatf("%s: no such record expected in segment %0d", where, current_segment));
    if (!found) return;
    exp = by_key[key_of(carrier, frame, slot)];
    check(!exp.seen, $sformatf("%s: received twice", where));
    exp.seen = 1'b1;
    records_checked++;
    records_in_segment++;
    if ((flags >> FlagClipped) & 1) clipped_in_segment++;
    cs = state[carrier];

    // ORDER
    g  = int'(((frame - int'(carrier_fn[carrier][21:0])) & FrameMask) * SlotsPerFrame + slot);
    check(g > cs.last_g, $sformatf("%s: slot %0d after slot %0d of the carrier", where, g, cs.last_g
          ));
    check(exp.close_sample + OrderTol >= max_close_seen, $sformatf(
          "%s: window closed at sample %0d, after a record whose window closed at %0d",
          where,
          exp.close_sample,
          max_close_seen
          ));
    if (exp.close_sample > max_close_seen) max_close_seen = exp.close_sample;

    // EXACT FIELDS
    check(field_l(bytes, 16, 4) == exp.seq_number, $sformatf(
          "%s: sequence %0d, expected %0d", where, field_l(bytes, 16, 4), exp.seq_number));
    check(field_u(bytes, 9, 1) == exp.num_taps, $sformatf(
          "%s: num_taps %0d", where, field_u(bytes, 9, 1)));
    check(((tsc_mod >> 5) & 3) == exp.ring, $sformatf(
          "%s: ring %0d, expected %0d", where, (tsc_mod >> 5) & 3, exp.ring));
    check(((flags >> FlagSettingsChanged) & 1) == ((exp.flags >> FlagSettingsChanged) & 1),
          $sformatf(
          "%s: settings-changed flag %0d, model %0d",
          where,
          (flags >> FlagSettingsChanged) & 1,
          (exp.flags >> FlagSettingsChanged) & 1
          ));
    compare_near("gain", field_u(bytes, 12, 1), exp.gain, GainTol, untracked, where);
    if ((exp.loose & LoosePower) == 0 || field_s16(bytes, 44) != -32768) begin
      compare_near("power", field_s16(bytes, 44), exp.power, exp.power_tol, worst_power, where);
    end
    compare_near("clip_count", field_u(bytes, 14, 2), exp.clip_count, ClipTol + exp.clip_count / 16,
                 untracked, where);
    check(((flags >> FlagClipped) & 1) == (field_u(bytes, 14, 2) != 0), $sformatf(
          "%s: clipped flag %0d with clip_count %0d",
          where,
          (flags >> FlagClipped) & 1,
          field_u(
              bytes, 14, 2
          )
          ));
    if ((exp.loose & LooseClip) == 0) begin
      check(((flags >> FlagClipped) & 1) == ((exp.flags >> FlagClipped) & 1), $sformatf(
            "%s: clipped flag %0d, model %0d",
            where,
            (flags >> FlagClipped) & 1,
            (exp.flags >> FlagClipped) & 1
            ));
    end

    // TIMESTAMP
    timestamp = field_l(bytes, 20, 8);
    compare_near("timestamp", timestamp, exp.timestamp, TimestampTol, worst_timestamp, where);
    if (cs.last_g >= 0) begin
      diff = (timestamp - cs.last_timestamp) - (exp.timestamp - cs.last_model_timestamp);
      check(abs_of(diff) <= TimestampStepTol, $sformatf(
            "%s: timestamp step from the carrier's last record differs from the model's by %0d",
            where,
            diff
            ));
    end
    cs.last_timestamp = timestamp;
    cs.last_model_timestamp = exp.timestamp;

    // LOOPS
    // Estimates of slot g take effect from slot g + 2. The NCO word is rebuilt from
    // the block's own estimates by the carrier recovery rule and must be exact. The
    // grid phase is rebuilt from its own timings by the resampler's rule, a rounded
    // correction limited to the steps between the guard point and the slot end, and
    // gives the burst position that is compared with the model's.
    while (cs.pending_g.size() != 0 && cs.pending_g[0] <= g - 2) begin
      void'(cs.pending_g.pop_front());
      cs.phase += cs.pending_timing.pop_front();
      diff = cs.pending_freq.pop_front();
      if (diff != NoEstimate) loop_step(carrier, diff, cs.rate, cs.offset);
    end
    nco_freq   = field_l(bytes, 28, 4);
    nco_expect = (signed32(longint'(carrier_nco[carrier])) + cs.offset) & 64'hFFFF_FFFF;
    check(nco_freq == nco_expect, $sformatf(
          "%s: nco_freq 0x%08h, 0x%08h from ACT_NCO and the block's own estimates",
          where,
          nco_freq,
          nco_expect
          ));
    timing = field_s16(bytes, 36);
    freq_error = signed32(field_l(bytes, 32, 4));
    if (!(flags & ((1 << FlagNoBurst) | (1 << FlagAmbiguous)))) begin
      cs.pending_g.push_back(g);
      cs.pending_timing.push_back(ramp_of(timing));
      cs.pending_freq.push_back(((flags >> FlagLoopsUpdated) & 1) ? freq_error : NoEstimate);
    end
    cs.last_g = g;

    // RATES
    if (rates && exp.truth) begin
      rates_bursts++;
      if (modulation == exp.truth_modulation) rates_dut_mod++;
      if (tsc == exp.truth_tsc) rates_dut_tsc++;
      if (abs_of(longint'(timing) + cs.phase - exp.truth_timing) <= RatesTimingTol)
        rates_dut_timing++;
      if (!(flags & 1) && modulation == exp.truth_modulation && abs_of(
              longint'(timing) + cs.phase - exp.truth_timing
          ) <= RatesTimingTol) begin
        rates_dut_ok++;
      end
    end

    // DETECTION
    detection_same = tsc == exp.tsc && modulation == exp.modulation;
    burst_same = ((flags >> FlagNoBurst) & 1) == ((exp.flags >> FlagNoBurst) & 1);
    if ((exp.loose & LooseNoBurst) == 0 || burst_same) begin
      check(burst_same, $sformatf(
            "%s: no-burst flag %0d, model %0d", where, flags & 1, exp.flags & 1));
    end else begin
      records_marginal_taken++;
    end
    if (flags & (1 << FlagNoBurst)) begin
      check(soft_bits == 0, $sformatf("%s: %0d soft bits in a no-burst record", where, soft_bits));
    end
    if (!burst_same || ((exp.flags >> FlagNoBurst) & 1)) return;
    if ((exp.loose & LooseDetect) == 0 || detection_same) begin
      check(detection_same, $sformatf(
            "%s: TSC %0d modulation %0d, model TSC %0d modulation %0d",
            where,
            tsc,
            modulation,
            exp.tsc,
            exp.modulation
            ));
    end else begin
      records_detection++;
    end
    check(soft_bits == (modulation ? 3 : 1) * (exp.soft_bits / (exp.modulation ? 3 : 1)), $sformatf(
          "%s: %0d soft bits for modulation %0d", where, soft_bits, modulation));
    if (!detection_same) return;
    check(soft_bits == exp.soft_bits, $sformatf(
          "%s: %0d soft bits, model %0d", where, soft_bits, exp.soft_bits));

    // POSITION, FREQUENCY AND MEASUREMENTS
    // The block may take any window start the model finds close to the best, so the
    // record must match the model's fields for one of those starts. The block's word
    // in force comes from its own loop, so a wrong nco_freq field fails only its own
    // check above.
    dut_position = longint'(timing) + cs.phase;
    dut_frequency = signed32(nco_expect) + freq_error;
    matched = -1;
    foreach (exp.sets[k]) begin
      if (matched < 0 && set_matches(bytes, exp, exp.sets[k], dut_position, dut_frequency))
        matched = k;
    end
    if (matched < 0) begin
      report_set(bytes, exp, exp.sets[0], dut_position, dut_frequency, where);
      check(1'b0, $sformatf(
            "%s: no window start of the model (%0d tried) gives this record", where, exp.sets.size()
            ));
      placement_same = 1'b0;
    end else begin
      if (matched > 0) records_placement++;
      placement_same = matched == 0;
      set = exp.sets[matched];
      if (matched == 0 && abs_of(dut_position - exp.timing - exp.phase) > worst_timing) begin
        worst_timing = abs_of(dut_position - exp.timing - exp.phase);
      end
      diff = signed32(dut_frequency - signed32(exp.nco_freq) - set.freq_error);
      if (abs_of(diff) > worst_freq) worst_freq = abs_of(diff);
      if (abs_of(field_s16(bytes, 38) - set.snr) > worst_snr)
        worst_snr = abs_of(field_s16(bytes, 38) - set.snr);
      if (set.evm < EvmBroken && abs_of(field_s16(bytes, 42) - set.evm) > worst_evm) begin
        worst_evm = abs_of(field_s16(bytes, 42) - set.evm);
      end
    end

    // FLAGS
    if ((exp.loose & LooseAmbiguous) == 0) begin
      check(((flags >> FlagAmbiguous) & 1) == ((exp.flags >> FlagAmbiguous) & 1), $sformatf(
            "%s: ambiguous flag %0d, model %0d",
            where,
            (flags >> FlagAmbiguous) & 1,
            (exp.flags >> FlagAmbiguous) & 1
            ));
    end
    if ((exp.loose & (LooseQuality | LooseAmbiguous)) == 0 && matched >= 0) begin
      check(
          ((flags >> FlagLowQuality) & 1) == ((exp.flags >> FlagLowQuality) & 1) &&
            ((flags >> FlagLoopsUpdated) & 1) == ((exp.flags >> FlagLoopsUpdated) & 1),
          $sformatf(
          "%s: low-quality and loops-updated flags %0d %0d, model %0d %0d",
          where,
          (flags >> FlagLowQuality) & 1,
          (flags >> FlagLoopsUpdated) & 1,
          (exp.flags >> FlagLowQuality) & 1,
          (exp.flags >> FlagLoopsUpdated) & 1
          ));
    end
    check(
        ((flags >> FlagLoopsUpdated) & 1) == !(flags & ((1 << FlagAmbiguous) | (1 << FlagLowQuality))),
        $sformatf("%s: loops-updated flag with flags 0x%02h", where, flags));

    // SOFT BITS
    dut_errors = 0;
    model_errors = 0;
    disagreements = 0;
    for (int k = 0; k < soft_bits; k++) begin
      soft_value = int'($signed(bytes[HeaderBytes+k]));
      bit_value  = (soft_value < 0) ? 1 : 0;
      soft_sum_dut += abs_of(soft_value);
      soft_sum_model += abs_of(exp.soft_values[k]);
      soft_count++;
      if (soft_value == 0 || bit_value != (exp.hard_bits[k] == "1")) disagreements++;
      if (exp.truth && exp.truth_bits.len() == soft_bits) begin
        if (soft_value == 0 || bit_value != (exp.truth_bits[k] == "1")) dut_errors++;
        if (exp.hard_bits[k] != exp.truth_bits[k]) model_errors++;
      end
    end
    if (exp.truth && exp.truth_bits.len() == soft_bits) begin
      bits_compared += soft_bits;
      dut_bit_errors += dut_errors;
      model_bit_errors += model_errors;
      if (zero_errors && matched >= 0 && exp.sets[matched].model_errors == 0) begin
        check(dut_errors == 0, $sformatf(
              "%s: %0d bit errors where the model has none", where, dut_errors));
      end
    end
    model_disagreements += disagreements;

  endtask

  // Model figure of the rates run, over the same bursts
  function automatic void model_rates();
    foreach (expected[k]) begin
      if (expected[k].truth) rates_model_bursts++;
      if (expected[k].truth && (expected[k].flags & 1) == 0 &&
          expected[k].modulation == expected[k].truth_modulation &&
          abs_of(
              longint'(expected[k].timing + expected[k].phase) - expected[k].truth_timing
          ) <= RatesTimingTol) begin
        rates_model_ok++;
      end
    end
  endfunction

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

  // A disabled carrier sends no words, so its commit is taken within two idle ticks
  // of the scheduler (4,096 cycles) instead of at a frame boundary.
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
              "commits of disabled carriers not taken after %0d cycles", cycle - start));
        return;
      end
    end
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
        last_busy = cycle;
        reg_expect(RegId, IdValue, 32'hFFFF_FFFF, "ID during the soft reset");
      end
    end
    @(posedge clk);
    first_ready = ant_tready;
    inputs_held = 1'b0;
    check(held_accept == 0 || held_accept > last_busy, $sformatf(
          "antenna sample accepted in cycle %0d, before SOFT_RESET read 0 (last read 1 in cycle %0d)",
          held_accept,
          last_busy
          ));
    check(first_ready, "antenna input not ready in the first cycle after SOFT_RESET reads 0");
    check(record_starts == starts && !in_record, $sformatf(
          "%0d records started during the soft reset, or one was left unfinished",
          record_starts - starts
          ));
    check(data[0] == 1'b1, "ENABLE lost in the soft reset");
    if (!cut) recommit();
    if (cut) segment_done(current_segment, 1'b1);
    load_segment(next_segment);
    clear_counters();
  endtask

  // Only a commit sets the settings-changed flag, and a soft reset clears it. The
  // soft reset that starts a case follows the setup's commits of disabled carriers,
  // so they are committed again with the same settings. A soft reset that cuts a
  // segment is not followed by a commit, and the next segment's first records must
  // come without the flag.
  task automatic recommit();
    foreach (carrier_number[k]) reg_write(carrier_reg(carrier_number[k], Commit), 32'h1);
  endtask

  // RC counters clear on a write of any value.
  task automatic clear_counters();
    reg_write(RegDropCount, 32'h0);
    reg_write(RegLateCount, 32'h0);
    reg_write(RegClipCount, 32'h0);
    reg_write(RegSuppressCount, 32'h0);
    reg_write(RegRecordCount, 32'h0);
    reg_write(RegIrqStatus, 32'hFFFF_FFFF);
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
    load_zeros(PrerollSamples);
    u_ant.start(preroll_num, preroll_den);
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
    reg_expect(RegSuppressCount, 32'h0, 32'hFFFF_FFFF, "SUPPRESS_COUNT");
    reg_expect(RegRecordCount, 32'(records_in_segment), 32'hFFFF_FFFF, "RECORD_COUNT");
    reg_expect(RegClipCount, 32'(clipped_in_segment), 32'hFFFF_FFFF, "CLIP_COUNT");
    reg_read(RegIrqStatus, data);
    check(data[6] == (records_in_segment != 0) && (!drop_free || !data[0]) && !data[1], $sformatf(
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
            ((now_frame - int'(carrier_fn[c][21:0])) & FrameMask) * SlotsPerFrame + int'(data[26:24]) >
              state[c].last_g,
            $sformatf("carrier %0d: FRAME_NOW 0x%08h is not after its last record", c, data));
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
    bit match;
    carrier_state cs;
    cs = state[c];
    reg_read(carrier_reg(c, NcoNow), data);
    offset = cs.offset;
    rate   = cs.rate;
    match  = ((signed32(longint'(carrier_nco[c])) + offset) & 64'hFFFF_FFFF) == longint'(data);
    foreach (cs.pending_freq[k]) begin
      estimate = cs.pending_freq[k];
      if (estimate != NoEstimate) loop_step(c, estimate, rate, offset);
      if (((signed32(longint'(carrier_nco[c])) + offset) & 64'hFFFF_FFFF) == longint'(data))
        match = 1'b1;
    end
    check(match, $sformatf("carrier %0d: NCO_NOW 0x%08h is not the word of its loop", c, data));
  endtask

  // REPORT
  task automatic finish();
    real dut_ber;
    real model_ber;
    real rate;
    if (rates) model_rates();
    dut_ber   = bits_compared ? real'(dut_bit_errors) / real'(bits_compared) : 0.0;
    model_ber = bits_compared ? real'(model_bit_errors) / real'(bits_compared) : 0.0;
    $display(
        "FIGURE records %0d, marginal no-burst taken the other way %0d, detection %0d, placement %0d",
        records_checked, records_marginal_taken, records_detection, records_placement);
    $display(
        "FIGURE bits %0d, block errors %0d (%0.2e), model errors %0d (%0.2e), block against model %0d",
        bits_compared, dut_bit_errors, dut_ber, model_bit_errors, model_ber, model_disagreements);
    $display("FIGURE mean |soft| block %0.2f, model %0.2f",
             soft_count ? real'(soft_sum_dut) / soft_count : 0.0,
             soft_count ? real'(soft_sum_model) / soft_count : 0.0);
    $display(
        "FIGURE worst differences: timing %0d/256, frequency %0.1f Hz, snr %0.2f dB, evm %0.2f dB, power %0.2f dB, timestamp %0d",
        worst_timing, real'(worst_freq) * 400_000.0 / 4294967296.0, real'(worst_snr) / 64.0,
        real'(worst_evm) / 64.0, real'(worst_power) / 64.0, worst_timestamp);
    if (rates) begin
      rate = rates_bursts ? real'(rates_dut_ok) / real'(rates_bursts) : 0.0;
      $display(
          "FIGURE Eb/N0 3 dB, %0d bursts: modulation and timing right %0.4f (model %0.4f), modulation %0d, TSC %0d, timing %0d",
          rates_bursts, rate,
          rates_model_bursts ? real'(rates_model_ok) / real'(rates_model_bursts) : 0.0,
          rates_dut_mod, rates_dut_tsc, rates_dut_timing);
      $display("TARGET timing and modulation on %0.1f%% of bursts: %s", RatesTarget * 100.0,
               rate >= RatesTarget ? "met" : "missed");
      check(rates_bursts > 0 && rate >= RatesTarget, "detection target missed");
    end
    if (bits_compared > 0) begin
      check(real'(dut_bit_errors) <= BerFactor * real'(model_bit_errors) + BerSlack, $sformatf(
            "block has %0d bit errors, model %0d", dut_bit_errors, model_bit_errors));
    end
    check(u_sink.errors == 0 && u_ant.errors == 0 && u_axil.protocol_errors == 0,
          "a bus-functional model saw an error");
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
    read_plan();
    read_images();
    for (int s = 0; s < num_segments; s++) read_expected(s);
    u_sink.ready_low_percent = sink_ready_low;
    reset_states();

    hard_reset(1'b1);
    setup(1'b1);
    wait_commits();
    soft_reset(0, 1'b0);
    for (int s = 0; s < num_segments; s++) begin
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
