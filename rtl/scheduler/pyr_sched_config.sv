// Frame-model leads and window geometry derived from the global register fields.
module pyr_sched_config
  import pyr_pkg::*;
  import pyr_sched_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  global_config_t regs_sched_cfg,
    output sched_config_t  config_q
);

  localparam int unsigned WideW = 12;

  logic          [QsymSlotW-1:0] guard;
  logic          [QsymSlotW-1:0] guard_slack;
  logic          [QsymSlotW-1:0] pre_qsym;
  logic          [QsymSlotW-1:0] chan_lead;
  logic          [          7:0] win_symbols;
  logic          [ WinAddrW-1:0] length;
  sched_config_t                 config_next;

  // GUARD POINT AND LEADS
  // The guard point is clamped so that every strobe falls within the slot before the one it names.
  always_comb begin
    guard = regs_sched_cfg.guard_point;
    if (guard < QsymSlotW'(GuardMin)) begin
      guard = QsymSlotW'(GuardMin);
    end else if (guard > QsymSlotW'(GuardMax)) begin
      guard = QsymSlotW'(GuardMax);
    end
  end

  assign guard_slack = QsymSlotW'(QsymPerSlot) - guard;
  assign pre_qsym = QsymSlotW'({regs_sched_cfg.win_pre, 2'b00});
  assign chan_lead = guard_slack + QsymSlotW'(LeadChanQsym);

  // WINDOW GEOMETRY
  assign win_symbols = (regs_sched_cfg.win_len > 8'(WinMaxSymbols)) ? 8'(WinMaxSymbols)
                                                                    : regs_sched_cfg.win_len;
  assign length = {win_symbols, 1'b0};

  function automatic window_geometry_t geometry(input logic half);
    logic signed      [WideW-1:0] open_qsym;
    logic             [WideW-1:0] close_qsym;
    logic             [WideW-1:0] open_index;
    logic             [WideW-1:0] close_index;
    window_geometry_t             result;
    open_qsym = $signed({2'b00, pre_qsym}) - $signed({2'b00, guard_slack}) + $signed(WideW'(half));
    close_qsym = WideW'(pre_qsym) + WideW'(guard) + WideW'(half);
    open_index = open_qsym[WideW-1] ? '0 : $unsigned(open_qsym >>> 1);
    close_index = close_qsym >> 1;
    result.length = length;
    result.nominal = WinAddrW'({regs_sched_cfg.win_pre, 1'b0});
    result.guard_open = (open_index > WideW'(length)) ? length : WinAddrW'(open_index);
    result.guard_close = (close_index > WideW'(length)) ? length : WinAddrW'(close_index);
    return result;
  endfunction

  always_comb begin
    config_next.pre_qsym      = pre_qsym;
    config_next.chan_lead     = chan_lead;
    config_next.nco_lead      = guard_slack + QsymSlotW'(LeadNcoQsym);
    config_next.resamp_lead   = guard_slack + QsymSlotW'(LeadResampQsym);
    config_next.decision_lead = (pre_qsym > chan_lead) ? pre_qsym : chan_lead;
    config_next.geometry_even = geometry(1'b0);
    config_next.geometry_odd  = geometry(1'b1);
  end

  logic unused_cfg;
  assign unused_cfg = ^regs_sched_cfg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_q <= '0;
    end else begin
      config_q <= config_next;
    end
  end

endmodule
