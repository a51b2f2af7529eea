// Per-carrier shadow and active settings with frame-boundary commit.
module pyr_regs_carriers
  import pyr_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // REGISTER ACCESS
    input  logic                                                  bus_wr_en,
    input  logic              [   CarrierW-1:0]                   bus_wr_carrier,
    input  logic              [            3:0]                   bus_wr_word,
    input  logic              [           31:0]                   bus_wr_data,
    input  logic              [            3:0]                   bus_wr_strb,
    input  logic              [   CarrierW-1:0]                   bus_rd_carrier,
    input  logic              [            3:0]                   bus_rd_word,
    output logic              [           31:0]                   bus_rd_data,
    output logic                                                  bus_rd_mapped,
    // COMMIT
    input  logic                                                  sched_regs_commit_take,
    input  logic              [   CarrierW-1:0]                   sched_regs_commit_carrier,
    output logic              [NumCarriers-1:0]                   regs_sched_commit_pending,
    output carrier_settings_t [NumCarriers-1:0]                   regs_shadow,
    output carrier_settings_t [NumCarriers-1:0]                   regs_active,
    // STATUS FROM THE DATAPATH
    input  logic              [NumCarriers-1:0][FrameW+SlotW-1:0] sched_regs_frame_now,
    input  logic              [NumCarriers-1:0][        NcoW-1:0] nco_regs_freq_now
);

  // WORD OFFSETS WITHIN A CARRIER BLOCK
  localparam logic [3:0] WordSetCtrl = 4'h0;
  localparam logic [3:0] WordSetNco = 4'h1;
  localparam logic [3:0] WordSetFrame = 4'h2;
  localparam logic [3:0] WordSetFn = 4'h3;
  localparam logic [3:0] WordCommit = 4'h4;
  localparam logic [3:0] WordActCtrl = 4'h8;
  localparam logic [3:0] WordActNco = 4'h9;
  localparam logic [3:0] WordActFrame = 4'hA;
  localparam logic [3:0] WordFrameNow = 4'hB;
  localparam logic [3:0] WordNcoNow = 4'hC;

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  function automatic logic [31:0] ctrl_word(input carrier_settings_t s);
    logic [31:0] w;
    w        = '0;
    w[0]     = s.enable;
    w[7:1]   = s.loop_acq_count;
    w[13:8]  = s.bin;
    w[17:16] = s.ring;
    w[23:20] = s.loop_kp_shift;
    w[27:24] = s.loop_ki_shift;
    w[31:28] = s.loop_acq_kp_shift;
    return w;
  endfunction

  function automatic logic [31:0] frame_word(input carrier_settings_t s);
    logic [31:0] w;
    w        = '0;
    w[12:0]  = s.frame_offset;
    w[23:16] = s.slot_mask;
    return w;
  endfunction

  function automatic logic [31:0] fn_word(input carrier_settings_t s);
    logic [31:0] w;
    w       = '0;
    w[21:0] = s.frame_number;
    w[31]   = s.frame_load;
    return w;
  endfunction

  // SHADOW, ACTIVE AND COMMIT STATE
  for (genvar c = 0; c < NumCarriers; c++) begin : g_carrier
    logic        wr_hit;
    logic        take_hit;
    logic [31:0] ctrl_next;
    logic [31:0] frame_next;
    logic [31:0] fn_next;

    assign wr_hit     = bus_wr_en && (bus_wr_carrier == CarrierW'(c));
    assign take_hit   = sched_regs_commit_take && (sched_regs_commit_carrier == CarrierW'(c));
    assign ctrl_next  = merge(ctrl_word(regs_shadow[c]), bus_wr_data, bus_wr_strb);
    assign frame_next = merge(frame_word(regs_shadow[c]), bus_wr_data, bus_wr_strb);
    assign fn_next    = merge(fn_word(regs_shadow[c]), bus_wr_data, bus_wr_strb);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_shadow[c] <= '0;
      end else if (wr_hit) begin
        unique case (bus_wr_word)
          WordSetCtrl: begin
            regs_shadow[c].enable            <= ctrl_next[0];
            regs_shadow[c].loop_acq_count    <= ctrl_next[7:1];
            regs_shadow[c].bin               <= ctrl_next[13:8];
            regs_shadow[c].ring              <= ctrl_next[17:16];
            regs_shadow[c].loop_kp_shift     <= ctrl_next[23:20];
            regs_shadow[c].loop_ki_shift     <= ctrl_next[27:24];
            regs_shadow[c].loop_acq_kp_shift <= ctrl_next[31:28];
          end
          WordSetNco:
          regs_shadow[c].nco_freq <= merge(regs_shadow[c].nco_freq, bus_wr_data, bus_wr_strb);
          WordSetFrame: begin
            regs_shadow[c].frame_offset <= frame_next[12:0];
            regs_shadow[c].slot_mask    <= frame_next[23:16];
          end
          WordSetFn: begin
            regs_shadow[c].frame_number <= fn_next[21:0];
            regs_shadow[c].frame_load   <= fn_next[31];
          end
          default: ;
        endcase
      end
    end

    // A take copies the shadow as it stood before a write in the same cycle.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_active[c] <= '0;
      end else if (take_hit) begin
        regs_active[c] <= regs_shadow[c];
      end
    end

    // A new request written in the cycle of a take stays pending for the next frame.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_sched_commit_pending[c] <= 1'b0;
      end else if (wr_hit && (bus_wr_word == WordCommit) && bus_wr_strb[0] && bus_wr_data[0]) begin
        regs_sched_commit_pending[c] <= 1'b1;
      end else if (take_hit) begin
        regs_sched_commit_pending[c] <= 1'b0;
      end
    end
  end

  // READ MUX
  // The carrier is decoded over the 35 blocks, so a carrier number past them reads zero.
  carrier_settings_t                    rd_shadow;
  carrier_settings_t                    rd_active;
  logic                                 rd_carrier_valid;
  logic                                 rd_pending;
  logic              [FrameW+SlotW-1:0] rd_frame_now;
  logic              [        NcoW-1:0] rd_nco_now;

  always_comb begin
    rd_carrier_valid = 1'b0;
    rd_shadow        = '0;
    rd_active        = '0;
    rd_pending       = 1'b0;
    rd_frame_now     = '0;
    rd_nco_now       = '0;
    for (int unsigned c = 0; c < NumCarriers; c++) begin
      if (bus_rd_carrier == CarrierW'(c)) begin
        rd_carrier_valid = 1'b1;
        rd_shadow        = regs_shadow[c];
        rd_active        = regs_active[c];
        rd_pending       = regs_sched_commit_pending[c];
        rd_frame_now     = sched_regs_frame_now[c];
        rd_nco_now       = nco_regs_freq_now[c];
      end
    end
  end

  always_comb begin
    bus_rd_data   = '0;
    bus_rd_mapped = rd_carrier_valid;
    unique case (bus_rd_word)
      WordSetCtrl: bus_rd_data = ctrl_word(rd_shadow);
      WordSetNco: bus_rd_data = rd_shadow.nco_freq;
      WordSetFrame: bus_rd_data = frame_word(rd_shadow);
      WordSetFn: bus_rd_data = fn_word(rd_shadow);
      WordCommit: bus_rd_data = {31'd0, rd_pending};
      WordActCtrl: bus_rd_data = ctrl_word(rd_active);
      WordActNco: bus_rd_data = rd_active.nco_freq;
      WordActFrame: bus_rd_data = frame_word(rd_active);
      WordFrameNow: begin
        bus_rd_data[21:0]  = rd_frame_now[SlotW+:FrameW];
        bus_rd_data[26:24] = rd_frame_now[SlotW-1:0];
      end
      WordNcoNow: bus_rd_data = rd_nco_now;
      default: bus_rd_mapped = 1'b0;
    endcase
  end

endmodule
