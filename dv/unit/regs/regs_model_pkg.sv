package regs_model_pkg;
  import pyr_pkg::*;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  // GLOBAL REGISTERS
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
  localparam logic [15:0] RegSync = 16'h004C;
  localparam logic [15:0] RegTimingLoop = 16'h0050;
  localparam logic [15:0] RegCombiner = 16'h0054;
  localparam logic [15:0] RegSoft = 16'h0058;

  localparam logic [31:0] IdValue = 32'h5059_5258;
  localparam logic [31:0] AgcReset = 32'h0000_1C18;
  localparam logic [31:0] WindowReset = 32'h0000_BC14;
  localparam logic [31:0] GuardReset = 32'h0000_0268;
  localparam logic [31:0] SyncReset = 32'h0018_700B;
  localparam logic [31:0] TimingLoopReset = 32'h0000_0402;
  localparam logic [31:0] CombinerReset = 32'h0000_FD71;
  localparam logic [31:0] SoftReset = 32'h0000_0010;

  localparam logic [31:0] AgcMask = 32'h007F_1FFF;
  localparam logic [31:0] WindowMask = 32'h0000_FF1F;
  localparam logic [31:0] GuardMask = 32'h0000_03FF;
  localparam logic [31:0] SyncMask = 32'h00FF_FFFF;
  localparam logic [31:0] TimingLoopMask = 32'h0000_FF0F;
  localparam logic [31:0] CombinerMask = 32'h0000_FFFF;
  localparam logic [31:0] SoftMask = 32'h0000_00FF;
  localparam logic [31:0] IrqMask = 32'h0000_00FF;

  localparam int unsigned NumConfigRegs = 7;
  localparam int unsigned NumCounters = 6;

  // IRQ_STATUS bits and counters
  localparam int unsigned EvDrop = 0;
  localparam int unsigned EvLate = 1;
  localparam int unsigned EvClip = 2;
  localparam int unsigned EvSuppress = 3;
  localparam int unsigned EvRingFull = 4;
  localparam int unsigned EvDmaError = 5;
  localparam int unsigned EvRecord = 6;
  localparam int unsigned EvStall = 7;

  localparam int unsigned CntDrop = 0;
  localparam int unsigned CntLate = 1;
  localparam int unsigned CntClip = 2;
  localparam int unsigned CntSuppress = 3;
  localparam int unsigned CntRecord = 4;
  localparam int unsigned CntStall = 5;

  // RING REGISTERS
  localparam logic [15:0] RingBase = 16'h0080;
  localparam logic [15:0] RingStride = 16'h0020;
  localparam logic [15:0] RingBaseLo = 16'h00;
  localparam logic [15:0] RingBaseHi = 16'h04;
  localparam logic [15:0] RingCfg = 16'h08;
  localparam logic [15:0] RingHead = 16'h0C;
  localparam logic [15:0] RingTail = 16'h10;
  localparam logic [15:0] RingStatus = 16'h14;
  localparam logic [15:0] RingDrops = 16'h18;

  localparam logic [31:0] RingBaseLoMask = 32'hFFFF_FE00;
  localparam logic [31:0] RingCfgMask = 32'h8000_001F;
  localparam logic [31:0] RingTailMask = 32'h0001_FFFF;

  // CARRIER REGISTERS
  localparam logic [15:0] CarrierBase = 16'h1000;
  localparam logic [15:0] CarrierStride = 16'h0040;
  localparam logic [15:0] SetCtrl = 16'h00;
  localparam logic [15:0] SetNco = 16'h04;
  localparam logic [15:0] SetFrame = 16'h08;
  localparam logic [15:0] SetFn = 16'h0C;
  localparam logic [15:0] Commit = 16'h10;
  localparam logic [15:0] ActCtrl = 16'h20;
  localparam logic [15:0] ActNco = 16'h24;
  localparam logic [15:0] ActFrame = 16'h28;
  localparam logic [15:0] FrameNow = 16'h2C;
  localparam logic [15:0] NcoNow = 16'h30;

  localparam logic [31:0] SetCtrlMask = 32'hFFF3_3FFF;
  localparam logic [31:0] SetFrameMask = 32'h00FF_1FFF;
  localparam logic [31:0] SetFnMask = 32'h803F_FFFF;

  // TABLES
  localparam logic [15:0] ProtoBase = 16'h2000;
  localparam logic [15:0] BankBase = 16'h8000;
  localparam logic [15:0] BankStride = 16'h4000;
  localparam logic [15:0] MidambleOffset = 16'h0000;
  localparam logic [15:0] LayoutOffset = 16'h0040;
  localparam logic [15:0] LabelOffset = 16'h0080;
  localparam logic [15:0] NumTapsOffset = 16'h00C0;
  localparam logic [15:0] PinvOffset = 16'h2000;
  localparam int unsigned PinvRowWords = 32;  // index n of one (t, k) row

  typedef enum int {
    KindNone,
    KindGlobal,
    KindRing,
    KindCarrier,
    KindProto,
    KindMidamble,
    KindLayout,
    KindLabel,
    KindNumTaps,
    KindPinv
  } kind_e;

  typedef struct {
    kind_e               kind;
    logic [15:0]         offset;  // register offset in its block
    int unsigned         unit;    // ring, carrier or bank
    int unsigned         index;   // table entry
    int unsigned         tsc;
    int unsigned         tap;
    int unsigned sample;
  } target_t;

  typedef struct packed {
    logic drop;
    logic nco_late;
    logic resamp_late;
    logic clip;
    logic suppress;
    logic record;
    logic ring_full;
    logic dma_error;
    logic stall;
  } events_t;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb, input logic [31:0] mask);
    logic [31:0] bytes;
    for (int b = 0; b < 4; b++) bytes[8*b+:8] = {8{strb[b]}};
    return ((old & ~bytes) | (data & bytes)) & mask;
  endfunction

  function automatic logic [15:0] pinv_address(input int unsigned bank, input int unsigned tsc,
                                               input int unsigned tap, input int unsigned sample);
    return BankBase + 16'(bank) * BankStride + PinvOffset +
        16'(4 * ((8 * tsc + tap) * PinvRowWords + sample));
  endfunction

  function automatic logic [PinvAddrW-1:0] pinv_port_address(
      input int unsigned bank, input int unsigned tsc, input int unsigned tap,
      input int unsigned sample);
    return {1'(bank), 3'(tsc), 3'(tap), 5'(sample)};
  endfunction

  class regs_model;
    int unsigned num_ant;
    bit has_combiner;
    bit has_dma;

    // GLOBAL STATE
    bit enable;
    bit table_bank;
    bit soft_busy;
    int unsigned soft_requests;
    logic [7:0] irq_status;
    logic [7:0] irq_enable;
    bit stalled_in;
    bit [3:0] ant_full_in;  // bits beyond the build's antennas must read 0
    logic [31:0] counter[NumCounters];
    logic [31:0] config_reg[NumConfigRegs];  // AGC to SOFT

    // The interface gives a range for some fields and not what a write outside
    // it stores. Such a field is not compared until it is written in range.
    bit window_len_known;
    bit shadow_offset_known[NumCarriers];
    bit active_offset_known[NumCarriers];

    // RINGS
    logic [31:0] ring_base_lo[NumRings];
    logic [31:0] ring_base_hi[NumRings];
    logic [31:0] ring_cfg[NumRings];
    logic [31:0] ring_tail[NumRings];
    bit ring_log2_known[NumRings];  // no reset value given, range 1 to 16
    logic [16:0] ring_head_in[NumRings];
    logic ring_stopped_in[NumRings];
    logic ring_full_in[NumRings];
    logic [31:0] ring_drops_in[NumRings];
    int unsigned clear_error_writes[NumRings];

    // CARRIERS
    logic [31:0] set_ctrl[NumCarriers];
    logic [31:0] set_nco[NumCarriers];
    logic [31:0] set_frame[NumCarriers];
    logic [31:0] set_fn[NumCarriers];
    bit commit[NumCarriers];
    carrier_settings_t active[NumCarriers];
    logic [FrameW+SlotW-1:0] frame_now_in[NumCarriers];
    logic [NcoW-1:0] nco_now_in[NumCarriers];

    // TABLES
    // Contents that were never written since the last rst_n are unknown,
    // and reads of them are not compared.
    logic [MidambleLen-1:0] midamble[2][NumTsc];
    bit midamble_known[2][NumTsc];
    logic [7:0] layout[2][LayoutFields];
    bit layout_known[2][LayoutFields];
    logic [2:0] label[2][MaxStates];
    bit label_known[2][MaxStates];
    logic [TapsW-1:0] num_taps[2];
    bit num_taps_known[2];
    logic [PinvW-1:0] pinv[2][NumTsc][MaxTaps][MidambleLen];
    bit pinv_known[2][NumTsc][MaxTaps][MidambleLen];
    logic [ProtoW-1:0] proto[ProtoTaps];
    bit proto_known[ProtoTaps];
    int unsigned hold[2];

    // Writes expected on the prototype port, {address, data}.
    logic [ProtoAddrW+ProtoW-1:0] proto_writes[$];

    function new(input int unsigned num_ant_value, input bit has_combiner_value,
                 input bit has_dma_value);
      num_ant = num_ant_value;
      has_combiner = has_combiner_value;
      has_dma = has_dma_value;
      soft_requests = 0;
      for (int k = 0; k < ProtoTaps; k++) proto_known[k] = 1'b0;
      for (int r = 0; r < NumRings; r++) begin
        ring_head_in[r] = '0;
        ring_stopped_in[r] = 1'b0;
        ring_full_in[r] = 1'b0;
        ring_drops_in[r] = '0;
        clear_error_writes[r] = 0;
      end
      for (int c = 0; c < NumCarriers; c++) begin
        frame_now_in[c] = '0;
        nco_now_in[c]   = '0;
      end
      hard_reset();
    endfunction

    // The prototype coefficients are kept through rst_n.
    function void hard_reset();
      enable = 1'b0;
      table_bank = 1'b0;
      soft_busy = 1'b0;
      irq_status = '0;
      irq_enable = '0;
      for (int k = 0; k < NumCounters; k++) counter[k] = '0;
      config_reg[0] = AgcReset;
      config_reg[1] = WindowReset;
      config_reg[2] = GuardReset;
      config_reg[3] = SyncReset;
      config_reg[4] = TimingLoopReset;
      config_reg[5] = CombinerReset;
      config_reg[6] = SoftReset;
      window_len_known = 1'b1;
      for (int r = 0; r < NumRings; r++) begin
        ring_base_lo[r] = '0;
        ring_base_hi[r] = '0;
        ring_cfg[r] = '0;
        ring_log2_known[r] = 1'b0;
        ring_tail[r] = '0;
      end
      for (int c = 0; c < NumCarriers; c++) begin
        set_ctrl[c] = '0;
        set_nco[c] = '0;
        set_frame[c] = '0;
        set_fn[c] = '0;
        commit[c] = 1'b0;
        active[c] = '0;
        shadow_offset_known[c] = 1'b1;
        active_offset_known[c] = 1'b1;
      end
      for (int b = 0; b < 2; b++) begin
        hold[b] = 0;
        num_taps_known[b] = 1'b0;
        for (int t = 0; t < NumTsc; t++) midamble_known[b][t] = 1'b0;
        for (int f = 0; f < LayoutFields; f++) layout_known[b][f] = 1'b0;
        for (int p = 0; p < MaxStates; p++) label_known[b][p] = 1'b0;
        for (int t = 0; t < NumTsc; t++)
        for (int k = 0; k < MaxTaps; k++)
        for (int n = 0; n < MidambleLen; n++) pinv_known[b][t][k][n] = 1'b0;
      end
      proto_writes.delete();
    endfunction

    // DECODE
    function target_t decode(input logic [15:0] addr);
      target_t target;
      logic [15:0] word;
      word = {addr[15:2], 2'b00};
      target.kind = KindNone;
      target.offset = '0;
      target.unit = 0;
      target.index = 0;
      target.tsc = 0;
      target.tap = 0;
      target.sample = 0;
      if (word < 16'h0080) begin
        if (word <= RegStallCount || (word >= RegAgc && word <= RegSoft)) begin
          target.kind   = KindGlobal;
          target.offset = word;
        end
      end else if (word < 16'h0100) begin
        if (has_dma && (word - RingBase) % RingStride <= RingDrops) begin
          target.kind   = KindRing;
          target.unit   = (word - RingBase) / RingStride;
          target.offset = (word - RingBase) % RingStride;
        end
      end else if (word >= CarrierBase && word < CarrierBase + NumCarriers * CarrierStride) begin
        logic [15:0] offset;
        offset = (word - CarrierBase) % CarrierStride;
        if (offset <= Commit || (offset >= ActCtrl && offset <= NcoNow)) begin
          target.kind   = KindCarrier;
          target.unit   = (word - CarrierBase) / CarrierStride;
          target.offset = offset;
        end
      end else if (word >= ProtoBase && word < ProtoBase + 4 * ProtoTaps) begin
        target.kind  = KindProto;
        target.index = (word - ProtoBase) / 4;
      end else if (word >= BankBase) begin
        logic [15:0] offset;
        target.unit = (word - BankBase) / BankStride;
        offset = (word - BankBase) % BankStride;
        target.offset = offset;
        if (offset < MidambleOffset + 4 * NumTsc) begin
          target.kind  = KindMidamble;
          target.index = offset / 4;
        end else if (offset >= LayoutOffset && offset < LayoutOffset + 4 * LayoutFields) begin
          target.kind  = KindLayout;
          target.index = (offset - LayoutOffset) / 4;
        end else if (offset >= LabelOffset && offset < LabelOffset + 4 * MaxStates) begin
          target.kind  = KindLabel;
          target.index = (offset - LabelOffset) / 4;
        end else if (offset == NumTapsOffset) begin
          target.kind = KindNumTaps;
        end else if (offset >= PinvOffset) begin
          int unsigned entry;
          entry = (offset - PinvOffset) / 4;
          target.tsc = entry / (8 * PinvRowWords);
          target.tap = (entry / PinvRowWords) % 8;
          target.sample = entry % PinvRowWords;
          if (target.tap < MaxTaps && target.sample < MidambleLen) target.kind = KindPinv;
        end
      end
      return target;
    endfunction

    function bit mapped(input logic [15:0] addr);
      target_t target;
      target = decode(addr);
      return target.kind != KindNone;
    endfunction

    function bit bank_idle(input int unsigned bank);
      return table_bank != 1'(bank) && hold[bank] == 0;
    endfunction

    // Width of a signed table field. The interface does not say whether the
    // bits above such a field read as 0 or as its sign, so either is accepted.
    function int unsigned signed_width(input logic [15:0] addr);
      target_t target;
      target = decode(addr);
      case (target.kind)
        KindProto: return ProtoW;
        KindPinv:  return PinvW;
        default:   return 0;
      endcase
    endfunction

    // Words that a read compares in full; table entries never written compare
    // nothing, and only the field of a signed entry is compared here.
    function logic [31:0] care_mask(input logic [15:0] addr);
      target_t target;
      target = decode(addr);
      case (target.kind)
        KindProto: return proto_known[target.index] ? 32'(2 ** ProtoW - 1) : '0;
        KindMidamble: return midamble_known[target.unit][target.index] ? '1 : '0;
        KindLayout: return layout_known[target.unit][target.index] ? '1 : '0;
        KindLabel: return label_known[target.unit][target.index] ? '1 : '0;
        KindNumTaps: return num_taps_known[target.unit] ? '1 : '0;
        KindPinv:
        return pinv_known[target.unit][target.tsc][target.tap][target.sample] ? 32'(2 ** PinvW - 1) : '0;
        KindRing: begin
          if (target.offset == RingCfg && !ring_log2_known[target.unit]) return ~32'h1F;
          return '1;
        end
        KindGlobal: begin
          if (target.offset == RegWindow && !window_len_known) return ~32'hFF00;
          return '1;
        end
        KindCarrier: begin
          if (target.offset == SetFrame && !shadow_offset_known[target.unit]) return ~32'h1FFF;
          if (target.offset == ActFrame && !active_offset_known[target.unit]) return ~32'h1FFF;
          return '1;
        end
        default: return '1;
      endcase
    endfunction

    // READ
    function logic [1:0] read(input logic [15:0] addr, output logic [31:0] data);
      target_t target;
      target = decode(addr);
      data   = '0;
      case (target.kind)
        KindNone: return RespDecerr;
        KindGlobal: data = read_global(target.offset);
        KindRing: data = read_ring(target.unit, target.offset);
        KindCarrier: data = read_carrier(target.unit, target.offset);
        KindProto: data = 32'(proto[target.index]);
        KindMidamble: data = 32'(midamble[target.unit][target.index]);
        KindLayout: data = 32'(layout[target.unit][target.index]);
        KindLabel: data = 32'(label[target.unit][target.index]);
        KindNumTaps: data = 32'(num_taps[target.unit]);
        KindPinv: data = 32'(pinv[target.unit][target.tsc][target.tap][target.sample]);
        default: data = '0;
      endcase
      return RespOkay;
    endfunction

    function logic [31:0] read_global(input logic [15:0] offset);
      case (offset)
        RegId: return IdValue;
        RegBuild: return {16'h0, 8'(NumCarriers), 2'b00, has_dma, has_combiner, 4'(num_ant)};
        RegCtrl: return {27'h0, table_bank, 2'b00, soft_busy, enable};
        RegStatus:
        return {
          20'h0,
          ant_full_in & 4'((1 << num_ant) - 1),
          3'h0,
          stalled_in,
          table_bank,
          soft_busy,
          bank_idle(1),
          bank_idle(0)
        };
        RegIrqStatus: return 32'(irq_status);
        RegIrqEnable: return 32'(irq_enable);
        RegDropCount: return counter[CntDrop];
        RegLateCount: return counter[CntLate];
        RegClipCount: return counter[CntClip];
        RegSuppressCount: return counter[CntSuppress];
        RegRecordCount: return counter[CntRecord];
        RegStallCount: return counter[CntStall];
        default: begin
          if (offset >= RegAgc && offset <= RegSoft) return config_reg[(offset-RegAgc)/4];
          return '0;
        end
      endcase
    endfunction

    function logic [31:0] read_ring(input int unsigned ring, input logic [15:0] offset);
      case (offset)
        RingBaseLo: return ring_base_lo[ring];
        RingBaseHi: return ring_base_hi[ring];
        RingCfg: return ring_cfg[ring];
        RingHead: return 32'(ring_head_in[ring]);
        RingTail: return ring_tail[ring];
        RingStatus: return {30'h0, ring_full_in[ring], ring_stopped_in[ring]};
        RingDrops: return ring_drops_in[ring];
        default: return '0;
      endcase
    endfunction

    function logic [31:0] read_carrier(input int unsigned carrier, input logic [15:0] offset);
      carrier_settings_t settings;
      settings = active[carrier];
      case (offset)
        SetCtrl: return set_ctrl[carrier];
        SetNco: return set_nco[carrier];
        SetFrame: return set_frame[carrier];
        SetFn: return set_fn[carrier];
        Commit: return 32'(commit[carrier]);
        ActCtrl: return ctrl_word(settings);
        ActNco: return settings.nco_freq;
        ActFrame: return {8'h0, settings.slot_mask, 3'b000, settings.frame_offset};
        FrameNow: begin
          logic [FrameW-1:0] frame;
          logic [ SlotW-1:0] slot;
          {frame, slot} = frame_now_in[carrier];
          return {5'h0, slot, 2'b00, frame};
        end
        NcoNow: return nco_now_in[carrier];
        default: return '0;
      endcase
    endfunction

    function logic [31:0] ctrl_word(input carrier_settings_t settings);
      return {
        settings.loop_acq_kp_shift,
        settings.loop_ki_shift,
        settings.loop_kp_shift,
        2'b00,
        settings.ring,
        2'b00,
        settings.bin,
        settings.loop_acq_count,
        settings.enable
      };
    endfunction

    // WRITE
    function logic [1:0] write(input logic [15:0] addr, input logic [31:0] data,
                               input logic [3:0] strb);
      target_t target;
      target = decode(addr);
      case (target.kind)
        KindNone: return RespDecerr;
        KindGlobal: write_global(target.offset, data, strb);
        KindRing: write_ring(target.unit, target.offset, data, strb);
        KindCarrier: write_carrier(target.unit, target.offset, data, strb);
        KindProto: begin
          if (strb != 4'hF) return RespSlverr;
          proto[target.index] = data[ProtoW-1:0];
          proto_known[target.index] = 1'b1;
          proto_writes.push_back({ProtoAddrW'(target.index), data[ProtoW-1:0]});
        end
        default: begin
          if (strb != 4'hF || !bank_idle(target.unit)) return RespSlverr;
          write_table(target, data);
        end
      endcase
      return RespOkay;
    endfunction

    function void write_global(input logic [15:0] offset, input logic [31:0] data,
                               input logic [3:0] strb);
      case (offset)
        RegCtrl: begin
          if (strb[0]) begin
            enable = data[0];
            table_bank = data[4];
            if (data[1] && !soft_busy) begin
              soft_busy = 1'b1;
              soft_requests++;
            end
          end
        end
        RegIrqStatus: if (strb[0]) irq_status = irq_status & ~data[7:0];
        RegIrqEnable: irq_enable = 8'(merge(32'(irq_enable), data, strb, IrqMask));
        RegDropCount: counter[CntDrop] = '0;
        RegLateCount: counter[CntLate] = '0;
        RegClipCount: counter[CntClip] = '0;
        RegSuppressCount: counter[CntSuppress] = '0;
        RegRecordCount: counter[CntRecord] = '0;
        RegStallCount: counter[CntStall] = '0;
        RegAgc: config_reg[0] = merge(config_reg[0], data, strb, AgcMask);
        RegWindow: begin
          config_reg[1] = merge(config_reg[1], data, strb, WindowMask);
          if (strb[1]) window_len_known = config_reg[1][15:8] <= WinLenDefault;
        end
        RegGuard: config_reg[2] = merge(config_reg[2], data, strb, GuardMask);
        RegSync: config_reg[3] = merge(config_reg[3], data, strb, SyncMask);
        RegTimingLoop: config_reg[4] = merge(config_reg[4], data, strb, TimingLoopMask);
        RegCombiner: config_reg[5] = merge(config_reg[5], data, strb, CombinerMask);
        RegSoft: config_reg[6] = merge(config_reg[6], data, strb, SoftMask);
        default: ;
      endcase
    endfunction

    function void write_ring(input int unsigned ring, input logic [15:0] offset,
                             input logic [31:0] data, input logic [3:0] strb);
      case (offset)
        RingBaseLo: ring_base_lo[ring] = merge(ring_base_lo[ring], data, strb, RingBaseLoMask);
        RingBaseHi: ring_base_hi[ring] = merge(ring_base_hi[ring], data, strb, '1);
        RingCfg: begin
          ring_cfg[ring] = merge(ring_cfg[ring], data, strb, RingCfgMask);
          if (strb[0]) ring_log2_known[ring] = ring_cfg[ring][4:0] inside {[1 : 16]};
        end
        RingTail: ring_tail[ring] = merge(ring_tail[ring], data, strb, RingTailMask);
        RingStatus: if (strb[0] && data[0]) clear_error_writes[ring]++;
        default: ;
      endcase
    endfunction

    function void write_carrier(input int unsigned carrier, input logic [15:0] offset,
                                input logic [31:0] data, input logic [3:0] strb);
      case (offset)
        SetCtrl: set_ctrl[carrier] = merge(set_ctrl[carrier], data, strb, SetCtrlMask);
        SetNco:  set_nco[carrier] = merge(set_nco[carrier], data, strb, '1);
        SetFrame: begin
          set_frame[carrier] = merge(set_frame[carrier], data, strb, SetFrameMask);
          if (strb[0] && strb[1]) begin
            shadow_offset_known[carrier] = set_frame[carrier][12:0] < QsymPerFrame;
          end else if (strb[0] || strb[1]) begin
            shadow_offset_known[carrier] = shadow_offset_known[carrier] &&
                set_frame[carrier][12:0] < QsymPerFrame;
          end
        end
        SetFn:   set_fn[carrier] = merge(set_fn[carrier], data, strb, SetFnMask);
        Commit:  if (strb[0] && data[0]) commit[carrier] = 1'b1;
        default: ;
      endcase
    endfunction

    function void write_table(input target_t target, input logic [31:0] data);
      case (target.kind)
        KindMidamble: begin
          midamble[target.unit][target.index] = data[MidambleLen-1:0];
          midamble_known[target.unit][target.index] = 1'b1;
        end
        KindLayout: begin
          layout[target.unit][target.index] = data[7:0];
          layout_known[target.unit][target.index] = 1'b1;
        end
        KindLabel: begin
          label[target.unit][target.index] = data[2:0];
          label_known[target.unit][target.index] = 1'b1;
        end
        KindNumTaps: begin
          num_taps[target.unit] = data[TapsW-1:0];
          num_taps_known[target.unit] = data[TapsW-1:0] != 0;
        end
        KindPinv: begin
          pinv[target.unit][target.tsc][target.tap][target.sample] = data[PinvW-1:0];
          pinv_known[target.unit][target.tsc][target.tap][target.sample] = 1'b1;
        end
        default: ;
      endcase
    endfunction

    // HARDWARE EVENTS
    function logic [31:0] saturating_add(input logic [31:0] value, input int unsigned step);
      logic [32:0] sum;
      sum = 33'(value) + 33'(step);
      return sum[32] ? 32'hFFFF_FFFF : sum[31:0];
    endfunction

    // One cycle of event pulses. The two late sources each count one estimate.
    function void pulse(input events_t events);
      int unsigned late;
      late = int'(events.nco_late) + int'(events.resamp_late);
      if (events.drop) counter[CntDrop] = saturating_add(counter[CntDrop], 1);
      if (late != 0) counter[CntLate] = saturating_add(counter[CntLate], late);
      if (events.clip) counter[CntClip] = saturating_add(counter[CntClip], 1);
      if (events.suppress) counter[CntSuppress] = saturating_add(counter[CntSuppress], 1);
      if (events.record) counter[CntRecord] = saturating_add(counter[CntRecord], 1);
      if (events.stall) counter[CntStall] = saturating_add(counter[CntStall], 1);
      irq_status[EvDrop] |= events.drop;
      irq_status[EvLate] |= (late != 0);
      irq_status[EvClip] |= events.clip;
      irq_status[EvSuppress] |= events.suppress;
      irq_status[EvRecord] |= events.record;
      irq_status[EvStall] |= events.stall;
      if (has_dma) begin
        irq_status[EvRingFull] |= events.ring_full;
        irq_status[EvDmaError] |= events.dma_error;
      end
    endfunction

    function bit irq();
      return (irq_status & irq_enable) != 0;
    endfunction

    function void take(input int unsigned carrier);
      active[carrier] = shadow(carrier);
      active_offset_known[carrier] = shadow_offset_known[carrier];
      commit[carrier] = 1'b0;
    endfunction

    function void acquire(input int unsigned bank);
      hold[bank]++;
    endfunction

    function void release_bank(input int unsigned bank);
      if (hold[bank] != 0) hold[bank]--;
    endfunction

    // The datapath clear discards every job in flight, so no job holds a bank after it.
    function void soft_reset_done();
      soft_busy = 1'b0;
      hold[0]   = 0;
      hold[1]   = 0;
    endfunction

    // OUTPUTS
    function carrier_settings_t shadow(input int unsigned carrier);
      carrier_settings_t settings;
      settings.enable = set_ctrl[carrier][0];
      settings.bin = set_ctrl[carrier][13:8];
      settings.ring = set_ctrl[carrier][17:16];
      settings.loop_kp_shift = set_ctrl[carrier][23:20];
      settings.loop_ki_shift = set_ctrl[carrier][27:24];
      settings.loop_acq_kp_shift = set_ctrl[carrier][31:28];
      settings.loop_acq_count = set_ctrl[carrier][7:1];
      settings.nco_freq = set_nco[carrier];
      settings.frame_offset = set_frame[carrier][12:0];
      settings.slot_mask = set_frame[carrier][23:16];
      settings.frame_number = set_fn[carrier][21:0];
      settings.frame_load = set_fn[carrier][31];
      return settings;
    endfunction

    function global_config_t config_out();
      global_config_t cfg;
      cfg.enable = enable;
      cfg.table_bank = table_bank;
      cfg.num_taps_bank0 = num_taps[0];
      cfg.num_taps_bank1 = num_taps[1];
      cfg.agc_target = config_reg[0][7:0];
      cfg.agc_step = config_reg[0][11:8];
      cfg.agc_enable = config_reg[0][12];
      cfg.agc_fixed_gain = config_reg[0][22:16];
      cfg.win_pre = config_reg[1][4:0];
      cfg.win_len = config_reg[1][15:8];
      cfg.guard_point = config_reg[2][9:0];
      cfg.noburst_ratio = config_reg[3][7:0];
      cfg.ambiguity_ratio = config_reg[3][15:8];
      cfg.loop_quality = config_reg[3][23:16];
      cfg.timing_gain_shift = config_reg[4][3:0];
      cfg.timing_ramp_max = config_reg[4][15:8];
      cfg.forget_lambda = config_reg[5][15:0];
      cfg.soft_scale = config_reg[6][7:0];
      return cfg;
    endfunction

    // Bits of config_out() that are defined: the L fields only once written.
    function global_config_t config_care();
      global_config_t care;
      care = '1;
      if (!window_len_known) care.win_len = '0;
      if (!num_taps_known[0]) care.num_taps_bank0 = '0;
      if (!num_taps_known[1]) care.num_taps_bank1 = '0;
      return care;
    endfunction

    // Bits of shadow() and active[] that are defined.
    function carrier_settings_t shadow_care(input int unsigned carrier);
      carrier_settings_t care;
      care = '1;
      if (!shadow_offset_known[carrier]) care.frame_offset = '0;
      return care;
    endfunction

    function carrier_settings_t active_care(input int unsigned carrier);
      carrier_settings_t care;
      care = '1;
      if (!active_offset_known[carrier]) care.frame_offset = '0;
      return care;
    endfunction

    // Read keys: a write changes what reads of its own key return, and a
    // write of CTRL also changes STATUS.
    function int unsigned key(input logic [15:0] addr);
      logic [15:0] word;
      word = {addr[15:2], 2'b00};
      if (word == RegStatus) return RegCtrl / 4;
      return word / 4;
    endfunction

  endclass

endpackage
