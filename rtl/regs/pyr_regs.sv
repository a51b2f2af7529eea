// AXI4-Lite register block: control, status, interrupts, counters, carriers and tables.
module pyr_regs
  import pyr_pkg::*;
#(
    parameter int unsigned NumAnt      = 4,
    parameter bit          HasCombiner = 1'b1,
    parameter bit          HasDma      = 1'b1
) (
    input logic clk,
    input logic rst_n,
    // AXI4-LITE SLAVE
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [15:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    output logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    input logic [15:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic irq,
    // CONFIGURATION
    output global_config_t regs_cfg,
    output carrier_settings_t [NumCarriers-1:0] regs_shadow,
    output carrier_settings_t [NumCarriers-1:0] regs_active,
    output logic [NumCarriers-1:0] regs_sched_commit_pending,
    input logic sched_regs_commit_take,
    input logic [CarrierW-1:0] sched_regs_commit_carrier,
    // TABLES
    output logic [1:0][NumTsc-1:0][MidambleLen-1:0] regs_midambles,
    output logic [1:0][LayoutFields-1:0][7:0] regs_layout,
    output logic [1:0][MaxStates-1:0][2:0] regs_labels,
    input logic est_regs_pinv_rd_en,
    input logic [PinvAddrW-1:0] est_regs_pinv_rd_addr,
    output logic [PinvW-1:0] regs_est_pinv_rd_data,
    input logic sched_regs_bank_acquire,
    input logic sched_regs_bank_acquire_bank,
    input logic demap_regs_bank_release,
    input logic demap_regs_bank_release_bank,
    input logic sched_regs_bank_release = 1'b0,
    input logic sched_regs_bank_release_bank = 1'b0,
    // PROTOTYPE FILTER
    output logic regs_chan_proto_wr_en,
    output logic [ProtoAddrW-1:0] regs_chan_proto_wr_addr,
    output logic [ProtoW-1:0] regs_chan_proto_wr_data,
    output logic [ProtoAddrW-1:0] regs_chan_proto_rd_addr,
    input logic [ProtoW-1:0] chan_regs_proto_rd_data,
    // STATUS AND EVENTS
    input logic [NumCarriers-1:0][FrameW+SlotW-1:0] sched_regs_frame_now,
    input logic [NumCarriers-1:0][NcoW-1:0] nco_regs_freq_now,
    input logic sched_regs_drop,
    input logic sched_regs_clip,
    input logic sched_regs_suppress,
    input logic sched_regs_stall,
    input logic sched_regs_stalled,
    input logic [NumAnt-1:0] chan_regs_ant_full,
    input logic nco_regs_late,
    input logic resamp_regs_late,
    input logic demap_regs_record,
    input logic dma_regs_ring_full,
    input logic dma_regs_error,
    // DMA RINGS
    output logic [NumRings-1:0][63:0] regs_dma_ring_base,
    output logic [NumRings-1:0][4:0] regs_dma_ring_log2,
    output logic [NumRings-1:0] regs_dma_ring_enable,
    output logic [NumRings-1:0][16:0] regs_dma_ring_tail,
    output logic [NumRings-1:0] regs_dma_ring_clear_error,
    input logic [NumRings-1:0][16:0] dma_regs_ring_head,
    input logic [NumRings-1:0] dma_regs_ring_stopped,
    input logic [NumRings-1:0] dma_regs_ring_full_now,
    input logic [NumRings-1:0][31:0] dma_regs_ring_drops,
    // SOFT RESET
    output logic regs_dp_drain,
    output logic regs_dp_clear,
    input logic out_regs_idle
);

  // RESPONSES AND ADDRESSES
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;
  localparam logic [31:0] IdValue = 32'h5059_5258;
  localparam int unsigned IrqBits = 8;
  localparam int unsigned ClearCycles = 2;

  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrBuild = 16'h0004;
  localparam logic [15:0] AddrCtrl = 16'h0008;
  localparam logic [15:0] AddrStatus = 16'h000C;
  localparam logic [15:0] AddrIrqStatus = 16'h0010;
  localparam logic [15:0] AddrIrqEnable = 16'h0014;
  localparam logic [15:0] AddrDropCount = 16'h0018;
  localparam logic [15:0] AddrLateCount = 16'h001C;
  localparam logic [15:0] AddrClipCount = 16'h0020;
  localparam logic [15:0] AddrSuppressCount = 16'h0024;
  localparam logic [15:0] AddrRecordCount = 16'h0028;
  localparam logic [15:0] AddrStallCount = 16'h002C;
  localparam logic [15:0] AddrAgc = 16'h0040;
  localparam logic [15:0] AddrWindow = 16'h0044;
  localparam logic [15:0] AddrGuard = 16'h0048;
  localparam logic [15:0] AddrSync = 16'h004C;
  localparam logic [15:0] AddrTimingLoop = 16'h0050;
  localparam logic [15:0] AddrCombiner = 16'h0054;
  localparam logic [15:0] AddrSoft = 16'h0058;

  typedef enum logic [2:0] {
    REGION_GLOBAL,
    REGION_RING,
    REGION_CARRIER,
    REGION_PROTO,
    REGION_TABLE,
    REGION_NONE
  } region_e;

  function automatic region_e region_of(input logic [15:0] addr);
    if (addr[15]) return REGION_TABLE;
    else if (addr[15:12] == 4'h1) begin
      return (addr[11:6] < 6'(NumCarriers)) ? REGION_CARRIER : REGION_NONE;
    end else if ((addr[15:12] == 4'h2) && (addr[11:2] < 10'(ProtoTaps))) return REGION_PROTO;
    else if (HasDma && (addr[15:7] == 9'h001)) return REGION_RING;
    else if (addr[15:7] == 9'h000) return REGION_GLOBAL;
    else return REGION_NONE;
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // AXI4-Lite protection bits carry no meaning here.
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  // WRITE CHANNEL
  logic        aw_held;
  logic [15:0] aw_addr_held;
  logic        w_held;
  logic [31:0] w_data_held;
  logic [ 3:0] w_strb_held;
  logic        wr_fire;

  assign s_axil_awready = rst_n && !aw_held;
  assign s_axil_wready  = rst_n && !w_held;
  assign wr_fire        = aw_held && w_held && !s_axil_bvalid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_held <= 1'b1;
      else if (wr_fire) aw_held <= 1'b0;
      if (s_axil_wvalid && s_axil_wready) w_held <= 1'b1;
      else if (wr_fire) w_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) aw_addr_held <= s_axil_awaddr;
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_held <= s_axil_wdata;
      w_strb_held <= s_axil_wstrb;
    end
  end

  // WRITE DECODE
  region_e        wr_region;
  logic    [15:0] wr_word_addr;
  logic           table_probe_mapped;
  logic           table_probe_in_use;
  logic           carrier_wr_mapped;
  logic           global_wr_mapped;
  logic           ring_wr_mapped;
  logic    [ 1:0] wr_resp;
  logic           wr_apply;

  assign wr_region    = region_of(aw_addr_held);
  assign wr_word_addr = {aw_addr_held[15:2], 2'b00};

  always_comb begin
    unique case (wr_word_addr)
      AddrId, AddrBuild, AddrCtrl, AddrStatus, AddrIrqStatus, AddrIrqEnable, AddrDropCount,
      AddrLateCount, AddrClipCount, AddrSuppressCount, AddrRecordCount, AddrStallCount, AddrAgc,
      AddrWindow, AddrGuard, AddrSync, AddrTimingLoop, AddrCombiner, AddrSoft:
      global_wr_mapped = 1'b1;
      default: global_wr_mapped = 1'b0;
    endcase
  end

  assign carrier_wr_mapped = (aw_addr_held[5:2] <= 4'h4)
                          || ((aw_addr_held[5:2] >= 4'h8) && (aw_addr_held[5:2] <= 4'hC));
  assign ring_wr_mapped = aw_addr_held[4:2] != 3'd7;

  always_comb begin
    unique case (wr_region)
      REGION_GLOBAL:  wr_resp = global_wr_mapped ? RespOkay : RespDecerr;
      REGION_RING:    wr_resp = ring_wr_mapped ? RespOkay : RespDecerr;
      REGION_CARRIER: wr_resp = carrier_wr_mapped ? RespOkay : RespDecerr;
      REGION_PROTO:   wr_resp = (w_strb_held == 4'hF) ? RespOkay : RespSlverr;
      REGION_TABLE: begin
        if (!table_probe_mapped) wr_resp = RespDecerr;
        else if (table_probe_in_use || (w_strb_held != 4'hF)) wr_resp = RespSlverr;
        else wr_resp = RespOkay;
      end
      default:        wr_resp = RespDecerr;
    endcase
  end

  assign wr_apply = wr_fire && (wr_resp == RespOkay);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RespOkay;
    end else if (wr_fire) begin
      s_axil_bvalid <= 1'b1;
      s_axil_bresp  <= wr_resp;
    end else if (s_axil_bready) begin
      s_axil_bvalid <= 1'b0;
    end
  end

  logic wr_global;
  logic wr_ring;

  assign wr_global = wr_apply && (wr_region == REGION_GLOBAL);
  assign wr_ring   = wr_apply && (wr_region == REGION_RING);

  // CONTROL
  typedef enum logic [1:0] {
    SOFT_IDLE,
    SOFT_DRAIN,
    SOFT_CLEAR
  } soft_state_e;

  soft_state_e        soft_state;
  logic        [ 1:0] soft_clear_count;
  logic               ctrl_enable;
  logic               ctrl_bank;
  logic               soft_start;
  logic        [31:0] ctrl_next;

  assign ctrl_next = merge(
      {27'd0, ctrl_bank, 2'b00, soft_state != SOFT_IDLE, ctrl_enable}, w_data_held, w_strb_held
  );
  assign soft_start = wr_global && (wr_word_addr == AddrCtrl) && ctrl_next[1]
                   && (soft_state == SOFT_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable <= 1'b0;
      ctrl_bank   <= 1'b0;
    end else if (wr_global && (wr_word_addr == AddrCtrl)) begin
      ctrl_enable <= ctrl_next[0];
      ctrl_bank   <= ctrl_next[4];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_state       <= SOFT_IDLE;
      soft_clear_count <= '0;
    end else begin
      unique case (soft_state)
        SOFT_IDLE: if (soft_start) soft_state <= SOFT_DRAIN;
        SOFT_DRAIN: begin
          if (out_regs_idle) begin
            soft_state       <= SOFT_CLEAR;
            soft_clear_count <= 2'(ClearCycles - 1);
          end
        end
        SOFT_CLEAR: begin
          if (soft_clear_count == '0) soft_state <= SOFT_IDLE;
          else soft_clear_count <= soft_clear_count - 1'b1;
        end
        default:   soft_state <= SOFT_IDLE;
      endcase
    end
  end

  assign regs_dp_drain = soft_state != SOFT_IDLE;
  assign regs_dp_clear = soft_state == SOFT_CLEAR;

  // GLOBAL CONFIGURATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cfg.forget_lambda     <= 16'hFD71;
      regs_cfg.soft_scale        <= 8'd16;
      regs_cfg.loop_quality      <= 8'd24;
      regs_cfg.ambiguity_ratio   <= 8'd112;
      regs_cfg.noburst_ratio     <= 8'd11;
      regs_cfg.timing_gain_shift <= 4'd2;
      regs_cfg.timing_ramp_max   <= 8'd4;
      regs_cfg.guard_point       <= QsymSlotW'(GuardPointDefault);
      regs_cfg.win_len           <= 8'(WinLenDefault);
      regs_cfg.win_pre           <= 5'(WinPreDefault);
      regs_cfg.agc_enable        <= 1'b1;
      regs_cfg.agc_step          <= 4'd12;
      regs_cfg.agc_target        <= 8'd24;
      regs_cfg.agc_fixed_gain    <= '0;
    end else if (wr_global) begin
      unique case (wr_word_addr)
        AddrAgc: begin
          logic [31:0] agc_word;
          agc_word = merge(
            {
              9'd0,
              regs_cfg.agc_fixed_gain,
              3'd0,
              regs_cfg.agc_enable,
              regs_cfg.agc_step,
              regs_cfg.agc_target
            },
            w_data_held,
            w_strb_held
          );
          regs_cfg.agc_target     <= agc_word[7:0];
          regs_cfg.agc_step       <= agc_word[11:8];
          regs_cfg.agc_enable     <= agc_word[12];
          regs_cfg.agc_fixed_gain <= agc_word[22:16];
        end
        AddrWindow: begin
          logic [31:0] window_word;
          window_word =
              merge({16'd0, regs_cfg.win_len, 3'd0, regs_cfg.win_pre}, w_data_held, w_strb_held);
          regs_cfg.win_pre <= window_word[4:0];
          regs_cfg.win_len <= (window_word[15:8] > 8'(WinLenDefault)) ? 8'(WinLenDefault)
                                                                      : window_word[15:8];
        end
        AddrGuard: begin
          logic [31:0] guard_word;
          guard_word = merge({22'd0, regs_cfg.guard_point}, w_data_held, w_strb_held);
          regs_cfg.guard_point <= guard_word[QsymSlotW-1:0];
        end
        AddrSync: begin
          logic [31:0] sync_word;
          sync_word = merge(
            {
              8'd0, regs_cfg.loop_quality, regs_cfg.ambiguity_ratio, regs_cfg.noburst_ratio
            },
            w_data_held,
            w_strb_held
          );
          regs_cfg.noburst_ratio   <= sync_word[7:0];
          regs_cfg.ambiguity_ratio <= sync_word[15:8];
          regs_cfg.loop_quality    <= sync_word[23:16];
        end
        AddrTimingLoop: begin
          logic [31:0] timing_word;
          timing_word = merge(
            {
              16'd0, regs_cfg.timing_ramp_max, 4'd0, regs_cfg.timing_gain_shift
            },
            w_data_held,
            w_strb_held
          );
          regs_cfg.timing_gain_shift <= timing_word[3:0];
          regs_cfg.timing_ramp_max   <= timing_word[15:8];
        end
        AddrCombiner: begin
          logic [31:0] lambda_word;
          lambda_word = merge({16'd0, regs_cfg.forget_lambda}, w_data_held, w_strb_held);
          regs_cfg.forget_lambda <= lambda_word[15:0];
        end
        AddrSoft: begin
          logic [31:0] soft_word;
          soft_word = merge({24'd0, regs_cfg.soft_scale}, w_data_held, w_strb_held);
          regs_cfg.soft_scale <= soft_word[7:0];
        end
        default: ;
      endcase
    end
  end

  logic [1:0][TapsW-1:0] num_taps;

  always_comb begin
    regs_cfg.enable         = ctrl_enable && !regs_dp_drain;
    regs_cfg.table_bank     = ctrl_bank;
    regs_cfg.num_taps_bank0 = num_taps[0];
    regs_cfg.num_taps_bank1 = num_taps[1];
  end

  // INTERRUPTS
  logic [IrqBits-1:0] irq_status;
  logic [IrqBits-1:0] irq_enable;
  logic [IrqBits-1:0] irq_set;
  logic [IrqBits-1:0] irq_clear;

  assign irq_set = {
    sched_regs_stall,
    demap_regs_record,
    dma_regs_error,
    dma_regs_ring_full,
    sched_regs_suppress,
    sched_regs_clip,
    nco_regs_late || resamp_regs_late,
    sched_regs_drop
  };
  assign irq_clear = (wr_global && (wr_word_addr == AddrIrqStatus))
                   ? (w_data_held[IrqBits-1:0] & {IrqBits{w_strb_held[0]}}) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq        <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      if (wr_global && (wr_word_addr == AddrIrqEnable) && w_strb_held[0]) begin
        irq_enable <= w_data_held[IrqBits-1:0];
      end
      irq <= |(((irq_status & ~irq_clear) | irq_set) & irq_enable);
    end
  end

  // COUNTERS
  localparam int unsigned NumCounters = 6;

  logic [NumCounters-1:0]       count_event;
  logic [NumCounters-1:0][15:0] count_addr;
  logic [NumCounters-1:0][31:0] count_value;

  assign count_event = {
    sched_regs_stall,
    demap_regs_record,
    sched_regs_suppress,
    sched_regs_clip,
    nco_regs_late || resamp_regs_late,
    sched_regs_drop
  };
  assign count_addr = {
    AddrStallCount, AddrRecordCount, AddrSuppressCount, AddrClipCount, AddrLateCount, AddrDropCount
  };

  // The late counter can see the NCO and resampler in one cycle; it then counts two.
  logic late_both;
  assign late_both = nco_regs_late && resamp_regs_late;

  for (genvar n = 0; n < NumCounters; n++) begin : g_counter
    logic        clear_hit;
    logic [31:0] step;

    assign clear_hit = wr_global && (wr_word_addr == count_addr[n]);
    assign step      = ((n == 1) && late_both) ? 32'd2 : 32'd1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_value[n] <= '0;
      end else if (clear_hit) begin
        count_value[n] <= count_event[n] ? step : '0;
      end else if (count_event[n]) begin
        count_value[n] <= (count_value[n] > (32'hFFFF_FFFF - step)) ? 32'hFFFF_FFFF
                                                                    : count_value[n] + step;
      end
    end
  end

  // DMA RINGS
  for (genvar r = 0; r < NumRings; r++) begin : g_ring
    logic        ring_hit;
    logic [31:0] cfg_word;

    assign ring_hit = wr_ring && (aw_addr_held[6:5] == 2'(r));
    assign cfg_word = merge(
        {regs_dma_ring_enable[r], 26'd0, regs_dma_ring_log2[r]}, w_data_held, w_strb_held
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_dma_ring_base[r]        <= '0;
        regs_dma_ring_log2[r]        <= 5'd1;
        regs_dma_ring_enable[r]      <= 1'b0;
        regs_dma_ring_tail[r]        <= '0;
        regs_dma_ring_clear_error[r] <= 1'b0;
      end else begin
        regs_dma_ring_clear_error[r] <= ring_hit && (aw_addr_held[4:2] == 3'd5)
                                     && w_strb_held[0] && w_data_held[0];
        if (ring_hit) begin
          unique case (aw_addr_held[4:2])
            3'd0: begin
              regs_dma_ring_base[r][31:0] <=
                  merge(regs_dma_ring_base[r][31:0], w_data_held, w_strb_held) & 32'hFFFF_FE00;
            end
            3'd1: begin
              regs_dma_ring_base[r][63:32] <=
                  merge(regs_dma_ring_base[r][63:32], w_data_held, w_strb_held);
            end
            3'd2: begin
              regs_dma_ring_log2[r] <= (cfg_word[4:0] == 5'd0) ? 5'd1
                                     : (cfg_word[4:0] > 5'd16) ? 5'd16 : cfg_word[4:0];
              regs_dma_ring_enable[r] <= cfg_word[31];
            end
            3'd4: begin
              logic [31:0] tail_word;
              tail_word = merge({15'd0, regs_dma_ring_tail[r]}, w_data_held, w_strb_held);
              regs_dma_ring_tail[r] <= tail_word[16:0];
            end
            default: ;
          endcase
        end
      end
    end
  end

  // CARRIERS
  logic [31:0] carrier_rd_data;
  logic        carrier_rd_mapped;
  logic [15:0] rd_addr_held;

  pyr_regs_carriers u_carriers (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .bus_wr_en                (wr_apply && (wr_region == REGION_CARRIER)),
      .bus_wr_carrier           (aw_addr_held[11:6]),
      .bus_wr_word              (aw_addr_held[5:2]),
      .bus_wr_data              (w_data_held),
      .bus_wr_strb              (w_strb_held),
      .bus_rd_carrier           (rd_addr_held[11:6]),
      .bus_rd_word              (rd_addr_held[5:2]),
      .bus_rd_data              (carrier_rd_data),
      .bus_rd_mapped            (carrier_rd_mapped),
      .sched_regs_commit_take   (sched_regs_commit_take),
      .sched_regs_commit_carrier(sched_regs_commit_carrier),
      .regs_sched_commit_pending(regs_sched_commit_pending),
      .regs_shadow              (regs_shadow),
      .regs_active              (regs_active),
      .sched_regs_frame_now     (sched_regs_frame_now),
      .nco_regs_freq_now        (nco_regs_freq_now)
  );

  // PROTOTYPE
  assign regs_chan_proto_wr_en   = wr_apply && (wr_region == REGION_PROTO) && (w_strb_held != '0);
  assign regs_chan_proto_wr_addr = aw_addr_held[ProtoAddrW+1:2];
  assign regs_chan_proto_wr_data = w_data_held[ProtoW-1:0];
  assign regs_chan_proto_rd_addr = rd_addr_held[ProtoAddrW+1:2];

  // READ CHANNEL
  // A read is taken in one cycle, issued the next (held while the estimator owns the
  // pseudo-inverse RAM) and answered the cycle after.
  typedef enum logic [1:0] {
    RD_IDLE,
    RD_ISSUE,
    RD_DATA
  } rd_state_e;

  rd_state_e        rd_state;
  region_e          rd_region;
  logic             rd_table_stall;
  logic             rd_issue;
  logic             table_rd_mapped;
  logic      [31:0] table_rd_data;
  logic      [31:0] plain_rd_data_s1;
  logic      [ 1:0] rd_resp_s1;
  logic             rd_from_table_s1;
  logic             rd_from_proto_s1;
  logic      [31:0] global_rd_data;
  logic             global_rd_mapped;
  logic      [31:0] ring_rd_data;
  logic      [ 1:0] bank_idle;

  assign rd_region      = region_of(rd_addr_held);
  assign rd_table_stall = (rd_region == REGION_TABLE) && rd_addr_held[13] && est_regs_pinv_rd_en;
  assign rd_issue       = (rd_state == RD_ISSUE) && !rd_table_stall;
  assign s_axil_arready = rst_n && (rd_state == RD_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_state      <= RD_IDLE;
      s_axil_rvalid <= 1'b0;
    end else begin
      unique case (rd_state)
        RD_IDLE:  if (s_axil_arvalid) rd_state <= RD_ISSUE;
        RD_ISSUE: if (rd_issue) rd_state <= RD_DATA;
        RD_DATA: begin
          if (!s_axil_rvalid) s_axil_rvalid <= 1'b1;
          else if (s_axil_rready) begin
            s_axil_rvalid <= 1'b0;
            rd_state      <= RD_IDLE;
          end
        end
        default:  rd_state <= RD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) rd_addr_held <= {s_axil_araddr[15:2], 2'b00};
  end

  // Antennas absent from the build read as 0.
  logic [MaxAnt-1:0] status_ant_full;

  always_comb begin
    status_ant_full = '0;
    status_ant_full[NumAnt-1:0] = chan_regs_ant_full;
  end

  always_comb begin
    global_rd_mapped = 1'b1;
    unique case (rd_addr_held)
      AddrId: global_rd_data = IdValue;
      AddrBuild: global_rd_data = {16'd0, 8'(NumCarriers), 2'd0, HasDma, HasCombiner, 4'(NumAnt)};
      AddrCtrl: global_rd_data = {27'd0, ctrl_bank, 2'b00, soft_state != SOFT_IDLE, ctrl_enable};
      AddrStatus:
      global_rd_data = {
        20'd0,
        status_ant_full,
        3'd0,
        sched_regs_stalled,
        ctrl_bank,
        soft_state != SOFT_IDLE,
        bank_idle
      };
      AddrIrqStatus: global_rd_data = {{(32 - IrqBits) {1'b0}}, irq_status};
      AddrIrqEnable: global_rd_data = {{(32 - IrqBits) {1'b0}}, irq_enable};
      AddrDropCount: global_rd_data = count_value[0];
      AddrLateCount: global_rd_data = count_value[1];
      AddrClipCount: global_rd_data = count_value[2];
      AddrSuppressCount: global_rd_data = count_value[3];
      AddrRecordCount: global_rd_data = count_value[4];
      AddrStallCount: global_rd_data = count_value[5];
      AddrAgc:
      global_rd_data = {
        9'd0,
        regs_cfg.agc_fixed_gain,
        3'd0,
        regs_cfg.agc_enable,
        regs_cfg.agc_step,
        regs_cfg.agc_target
      };
      AddrWindow: global_rd_data = {16'd0, regs_cfg.win_len, 3'd0, regs_cfg.win_pre};
      AddrGuard: global_rd_data = {22'd0, regs_cfg.guard_point};
      AddrSync:
      global_rd_data = {
        8'd0, regs_cfg.loop_quality, regs_cfg.ambiguity_ratio, regs_cfg.noburst_ratio
      };
      AddrTimingLoop:
      global_rd_data = {16'd0, regs_cfg.timing_ramp_max, 4'd0, regs_cfg.timing_gain_shift};
      AddrCombiner: global_rd_data = {16'd0, regs_cfg.forget_lambda};
      AddrSoft: global_rd_data = {24'd0, regs_cfg.soft_scale};
      default: begin
        global_rd_data   = '0;
        global_rd_mapped = 1'b0;
      end
    endcase
  end

  always_comb begin
    logic [1:0] ring;
    ring = rd_addr_held[6:5];
    unique case (rd_addr_held[4:2])
      3'd0: ring_rd_data = regs_dma_ring_base[ring][31:0];
      3'd1: ring_rd_data = regs_dma_ring_base[ring][63:32];
      3'd2: ring_rd_data = {regs_dma_ring_enable[ring], 26'd0, regs_dma_ring_log2[ring]};
      3'd3: ring_rd_data = {15'd0, dma_regs_ring_head[ring]};
      3'd4: ring_rd_data = {15'd0, regs_dma_ring_tail[ring]};
      3'd5: ring_rd_data = {30'd0, dma_regs_ring_full_now[ring], dma_regs_ring_stopped[ring]};
      3'd6: ring_rd_data = dma_regs_ring_drops[ring];
      default: ring_rd_data = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (rd_issue) begin
      rd_from_table_s1 <= rd_region == REGION_TABLE;
      rd_from_proto_s1 <= rd_region == REGION_PROTO;
      unique case (rd_region)
        REGION_GLOBAL: begin
          plain_rd_data_s1 <= global_rd_data;
          rd_resp_s1       <= global_rd_mapped ? RespOkay : RespDecerr;
        end
        REGION_RING: begin
          plain_rd_data_s1 <= (rd_addr_held[4:2] == 3'd7) ? '0 : ring_rd_data;
          rd_resp_s1       <= (rd_addr_held[4:2] == 3'd7) ? RespDecerr : RespOkay;
        end
        REGION_CARRIER: begin
          plain_rd_data_s1 <= carrier_rd_mapped ? carrier_rd_data : '0;
          rd_resp_s1       <= carrier_rd_mapped ? RespOkay : RespDecerr;
        end
        REGION_PROTO: begin
          plain_rd_data_s1 <= '0;
          rd_resp_s1       <= RespOkay;
        end
        REGION_TABLE: begin
          plain_rd_data_s1 <= '0;
          rd_resp_s1       <= table_rd_mapped ? RespOkay : RespDecerr;
        end
        default: begin
          plain_rd_data_s1 <= '0;
          rd_resp_s1       <= RespDecerr;
        end
      endcase
    end
  end

  // Table and prototype data arrive one cycle after the issue and are held in the data flop.
  logic [31:0] rd_data_s2;
  logic        rd_capture;

  assign rd_capture = (rd_state == RD_DATA) && !s_axil_rvalid;

  always_ff @(posedge clk) begin
    if (rd_capture) begin
      if (rd_from_table_s1) begin
        rd_data_s2 <= (rd_resp_s1 == RespOkay) ? table_rd_data : '0;
      end else if (rd_from_proto_s1) begin
        rd_data_s2 <= {
          {(32 - ProtoW) {chan_regs_proto_rd_data[ProtoW-1]}}, chan_regs_proto_rd_data
        };
      end else begin
        rd_data_s2 <= plain_rd_data_s1;
      end
    end
  end

  assign s_axil_rdata = rd_data_s2;
  assign s_axil_rresp = rd_resp_s1;

  // TABLES
  pyr_regs_tables u_tables (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .bus_wr_en                   (wr_apply && (wr_region == REGION_TABLE)),
      .bus_wr_bank                 (aw_addr_held[14]),
      .bus_wr_offset               (aw_addr_held[13:0]),
      .bus_wr_data                 (w_data_held),
      .bus_rd_en                   (rd_issue && (rd_region == REGION_TABLE)),
      .bus_rd_bank                 (rd_addr_held[14]),
      .bus_rd_offset               (rd_addr_held[13:0]),
      .bus_rd_mapped               (table_rd_mapped),
      .bus_rd_data                 (table_rd_data),
      .bus_wr_probe_bank           (aw_addr_held[14]),
      .bus_wr_probe_offset         (aw_addr_held[13:0]),
      .bus_wr_probe_mapped         (table_probe_mapped),
      .bus_wr_probe_in_use         (table_probe_in_use),
      .active_bank                 (ctrl_bank),
      .sched_regs_bank_acquire     (sched_regs_bank_acquire),
      .sched_regs_bank_acquire_bank(sched_regs_bank_acquire_bank),
      .demap_regs_bank_release     (demap_regs_bank_release),
      .demap_regs_bank_release_bank(demap_regs_bank_release_bank),
      .sched_regs_bank_release     (sched_regs_bank_release),
      .sched_regs_bank_release_bank(sched_regs_bank_release_bank),
      .regs_dp_clear               (regs_dp_clear),
      .bank_idle                   (bank_idle),
      .regs_midambles              (regs_midambles),
      .regs_layout                 (regs_layout),
      .regs_labels                 (regs_labels),
      .regs_num_taps               (num_taps),
      .est_regs_pinv_rd_en         (est_regs_pinv_rd_en),
      .est_regs_pinv_rd_addr       (est_regs_pinv_rd_addr),
      .regs_est_pinv_rd_data       (regs_est_pinv_rd_data)
  );

endmodule
