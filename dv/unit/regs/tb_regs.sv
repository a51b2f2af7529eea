module tb_regs #(
    parameter int unsigned NumAnt      = 4,
    parameter bit          HasCombiner = 1'b1,
    parameter bit          HasDma      = 1'b1
);
  import pyr_pkg::*;
  import regs_model_pkg::*;

  localparam int unsigned SeedDefault = 11;
  localparam int unsigned RoundsDefault = 3000;
  localparam int unsigned BusTimeout = 4000;  // cycles without a finished transfer
  localparam int unsigned ReleaseBound = 8;  // rst_n release to the first accepted access
  localparam int unsigned EstRunMax = 600;  // longest run of estimator reads, per the interface
  localparam int unsigned EstBusBound = 8;  // bus read of PINV after the run ends
  localparam int unsigned EstDutyBound = 64;  // bus access with the estimator on 70 % of cycles
  localparam int unsigned DrainFallBound = 3;  // end of clear to the fall of drain
  localparam int unsigned SoftTimeout = 400;
  localparam int unsigned WriteLead = 3;  // AW and W delay of the timed writes

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // DUT SIGNALS
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [15:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [15:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;
  global_config_t regs_cfg;
  carrier_settings_t [NumCarriers-1:0] regs_shadow;
  carrier_settings_t [NumCarriers-1:0] regs_active;
  logic [NumCarriers-1:0] regs_sched_commit_pending;
  logic sched_regs_commit_take;
  logic [CarrierW-1:0] sched_regs_commit_carrier;
  logic [1:0][NumTsc-1:0][MidambleLen-1:0] regs_midambles;
  logic [1:0][LayoutFields-1:0][7:0] regs_layout;
  logic [1:0][MaxStates-1:0][2:0] regs_labels;
  logic est_regs_pinv_rd_en;
  logic [PinvAddrW-1:0] est_regs_pinv_rd_addr;
  logic [PinvW-1:0] regs_est_pinv_rd_data;
  logic sched_regs_bank_acquire;
  logic sched_regs_bank_acquire_bank;
  logic demap_regs_bank_release;
  logic demap_regs_bank_release_bank;
  logic regs_chan_proto_wr_en;
  logic [ProtoAddrW-1:0] regs_chan_proto_wr_addr;
  logic [ProtoW-1:0] regs_chan_proto_wr_data;
  logic [ProtoAddrW-1:0] regs_chan_proto_rd_addr;
  logic [ProtoW-1:0] chan_regs_proto_rd_data;
  logic [NumCarriers-1:0][FrameW+SlotW-1:0] sched_regs_frame_now;
  logic [NumCarriers-1:0][NcoW-1:0] nco_regs_freq_now;
  logic sched_regs_drop;
  logic sched_regs_clip;
  logic sched_regs_suppress;
  logic sched_regs_stall;
  logic sched_regs_stalled;
  logic [NumAnt-1:0] chan_regs_ant_full;
  logic nco_regs_late;
  logic resamp_regs_late;
  logic demap_regs_record;
  logic dma_regs_ring_full;
  logic dma_regs_error;
  logic [NumRings-1:0][63:0] regs_dma_ring_base;
  logic [NumRings-1:0][4:0] regs_dma_ring_log2;
  logic [NumRings-1:0] regs_dma_ring_enable;
  logic [NumRings-1:0][16:0] regs_dma_ring_tail;
  logic [NumRings-1:0] regs_dma_ring_clear_error;
  logic [NumRings-1:0][16:0] dma_regs_ring_head;
  logic [NumRings-1:0] dma_regs_ring_stopped;
  logic [NumRings-1:0] dma_regs_ring_full_now;
  logic [NumRings-1:0][31:0] dma_regs_ring_drops;
  logic regs_dp_drain;
  logic regs_dp_clear;
  logic out_regs_idle;

  // BUS MASTER
  pyr_axil_master_bfm u_axil (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  // DUT
  pyr_regs #(
      .NumAnt     (NumAnt),
      .HasCombiner(HasCombiner),
      .HasDma     (HasDma)
  ) u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .s_axil_awvalid              (s_axil_awvalid),
      .s_axil_awready              (s_axil_awready),
      .s_axil_awaddr               (s_axil_awaddr),
      .s_axil_awprot               (s_axil_awprot),
      .s_axil_wvalid               (s_axil_wvalid),
      .s_axil_wready               (s_axil_wready),
      .s_axil_wdata                (s_axil_wdata),
      .s_axil_wstrb                (s_axil_wstrb),
      .s_axil_bvalid               (s_axil_bvalid),
      .s_axil_bready               (s_axil_bready),
      .s_axil_bresp                (s_axil_bresp),
      .s_axil_arvalid              (s_axil_arvalid),
      .s_axil_arready              (s_axil_arready),
      .s_axil_araddr               (s_axil_araddr),
      .s_axil_arprot               (s_axil_arprot),
      .s_axil_rvalid               (s_axil_rvalid),
      .s_axil_rready               (s_axil_rready),
      .s_axil_rdata                (s_axil_rdata),
      .s_axil_rresp                (s_axil_rresp),
      .irq                         (irq),
      .regs_cfg                    (regs_cfg),
      .regs_shadow                 (regs_shadow),
      .regs_active                 (regs_active),
      .regs_sched_commit_pending   (regs_sched_commit_pending),
      .sched_regs_commit_take      (sched_regs_commit_take),
      .sched_regs_commit_carrier   (sched_regs_commit_carrier),
      .regs_midambles              (regs_midambles),
      .regs_layout                 (regs_layout),
      .regs_labels                 (regs_labels),
      .est_regs_pinv_rd_en         (est_regs_pinv_rd_en),
      .est_regs_pinv_rd_addr       (est_regs_pinv_rd_addr),
      .regs_est_pinv_rd_data       (regs_est_pinv_rd_data),
      .sched_regs_bank_acquire     (sched_regs_bank_acquire),
      .sched_regs_bank_acquire_bank(sched_regs_bank_acquire_bank),
      .demap_regs_bank_release     (demap_regs_bank_release),
      .demap_regs_bank_release_bank(demap_regs_bank_release_bank),
      .regs_chan_proto_wr_en       (regs_chan_proto_wr_en),
      .regs_chan_proto_wr_addr     (regs_chan_proto_wr_addr),
      .regs_chan_proto_wr_data     (regs_chan_proto_wr_data),
      .regs_chan_proto_rd_addr     (regs_chan_proto_rd_addr),
      .chan_regs_proto_rd_data     (chan_regs_proto_rd_data),
      .sched_regs_frame_now        (sched_regs_frame_now),
      .nco_regs_freq_now           (nco_regs_freq_now),
      .sched_regs_drop             (sched_regs_drop),
      .sched_regs_clip             (sched_regs_clip),
      .sched_regs_suppress         (sched_regs_suppress),
      .sched_regs_stall            (sched_regs_stall),
      .sched_regs_stalled          (sched_regs_stalled),
      .chan_regs_ant_full          (chan_regs_ant_full),
      .nco_regs_late               (nco_regs_late),
      .resamp_regs_late            (resamp_regs_late),
      .demap_regs_record           (demap_regs_record),
      .dma_regs_ring_full          (dma_regs_ring_full),
      .dma_regs_error              (dma_regs_error),
      .regs_dma_ring_base          (regs_dma_ring_base),
      .regs_dma_ring_log2          (regs_dma_ring_log2),
      .regs_dma_ring_enable        (regs_dma_ring_enable),
      .regs_dma_ring_tail          (regs_dma_ring_tail),
      .regs_dma_ring_clear_error   (regs_dma_ring_clear_error),
      .dma_regs_ring_head          (dma_regs_ring_head),
      .dma_regs_ring_stopped       (dma_regs_ring_stopped),
      .dma_regs_ring_full_now      (dma_regs_ring_full_now),
      .dma_regs_ring_drops         (dma_regs_ring_drops),
      .regs_dp_drain               (regs_dp_drain),
      .regs_dp_clear               (regs_dp_clear),
      .out_regs_idle               (out_regs_idle)
  );

  // CHECK BOOKKEEPING
  regs_model   model;
  int unsigned checks = 0;
  int unsigned errors = 0;
  string       phase = "start";

  function automatic void check(input bit condition, input string text);
    checks++;
    if (!condition) begin
      errors++;
      $error("[%s] %s", phase, text);
    end
  endfunction

  // CHANNELIZER PROTOTYPE MODEL
  // Read data is the coefficient at the address of the cycle before, and 0 from
  // address 768 up. The coefficients come up undefined, so they start random.
  logic [ProtoW-1:0] chan_proto_mem[ProtoTaps];
  logic [ProtoAddrW+ProtoW-1:0] proto_seen[$];

  initial for (int k = 0; k < ProtoTaps; k++) chan_proto_mem[k] = ProtoW'($urandom);

  always @(posedge clk) begin
    if (rst_n && regs_chan_proto_wr_en === 1'b1) begin
      if (regs_chan_proto_wr_addr < ProtoTaps) begin
        chan_proto_mem[regs_chan_proto_wr_addr] <= regs_chan_proto_wr_data;
      end
      proto_seen.push_back({regs_chan_proto_wr_addr, regs_chan_proto_wr_data});
    end
    chan_regs_proto_rd_data <= (regs_chan_proto_rd_addr < ProtoTaps) ?
        chan_proto_mem[regs_chan_proto_rd_addr] : '0;
  end

  // Pairs every write seen on the port with one the model expects, in order.
  task automatic match_proto_writes(input bit settle);
    if (settle) repeat (4) @(posedge clk);
    while (proto_seen.size() != 0 && model.proto_writes.size() != 0) begin
      logic [ProtoAddrW+ProtoW-1:0] seen;
      logic [ProtoAddrW+ProtoW-1:0] expected;
      seen = proto_seen.pop_front();
      expected = model.proto_writes.pop_front();
      check(seen == expected, $sformatf(
            "prototype port wrote %0d = %h, expected %0d = %h",
            seen[ProtoW+:ProtoAddrW],
            seen[ProtoW-1:0],
            expected[ProtoW+:ProtoAddrW],
            expected[ProtoW-1:0]
            ));
    end
    if (settle) begin
      check(proto_seen.size() == 0, $sformatf(
            "%0d unexpected prototype port writes, first to %0d",
            proto_seen.size(),
            proto_seen.size() ? proto_seen[0][ProtoW+:ProtoAddrW] : 0
            ));
      check(model.proto_writes.size() == 0, $sformatf(
            "%0d prototype writes missing on the port", model.proto_writes.size()));
      proto_seen.delete();
      model.proto_writes.delete();
    end
  endtask

  // ESTIMATOR READ PORT
  // While est_active is set the port reads a random entry of the banks in
  // est_bank_mask on est_duty percent of the cycles, and every word returned
  // one cycle later is compared with the model.
  bit                          est_active = 1'b0;
  logic        [          1:0] est_bank_mask = '0;
  int unsigned                 est_duty = 100;
  int unsigned                 est_checks = 0;
  logic                        est_check_valid = 1'b0;
  logic        [PinvAddrW-1:0] est_check_addr;

  function automatic logic [PinvAddrW-1:0] random_pinv_port(input logic [1:0] banks);
    int unsigned bank;
    bank = (banks == 2'b11) ? $urandom_range(1, 0) : (banks[1] ? 1 : 0);
    return pinv_port_address(
        bank,
        $urandom_range(
            NumTsc - 1, 0
        ),
        $urandom_range(
            MaxTaps - 1, 0
        ),
        $urandom_range(
            MidambleLen - 1, 0)
    );
  endfunction

  always @(negedge clk) begin
    if (est_active) begin
      est_regs_pinv_rd_en   = est_bank_mask != '0 && $urandom_range(99, 0) < est_duty;
      est_regs_pinv_rd_addr = random_pinv_port(est_bank_mask);
    end
  end

  task automatic est_start(input logic [1:0] banks, input int unsigned duty);
    est_bank_mask = banks;
    est_duty = duty;
    est_active = 1'b1;
  endtask

  task automatic est_stop();
    est_active = 1'b0;
    @(negedge clk);
    est_regs_pinv_rd_en = 1'b0;
  endtask

  always @(posedge clk) begin
    if (est_check_valid) begin
      int unsigned bank;
      int unsigned tsc;
      int unsigned tap;
      int unsigned sample;
      {bank, tsc, tap, sample} = {
        31'h0,
        est_check_addr[11],
        29'h0,
        est_check_addr[10:8],
        29'h0,
        est_check_addr[7:5],
        27'h0,
        est_check_addr[4:0]
      };
      if (model.pinv_known[bank][tsc][tap][sample]) begin
        est_checks++;
        check(regs_est_pinv_rd_data == model.pinv[bank][tsc][tap][sample], $sformatf(
              "estimator read bank %0d tsc %0d tap %0d n %0d: %h, expected %h",
              bank,
              tsc,
              tap,
              sample,
              regs_est_pinv_rd_data,
              model.pinv[bank][tsc][tap][sample]
              ));
      end
    end
    est_check_valid <= rst_n && est_regs_pinv_rd_en === 1'b1;
    est_check_addr  <= est_regs_pinv_rd_addr;
  end

  // COMMIT TAKE MONITOR
  // The take copies the shadow set the scheduler sees in the take cycle.
  carrier_settings_t take_captured[NumCarriers];
  int unsigned takes_seen = 0;

  always @(posedge clk) begin
    if (rst_n && sched_regs_commit_take === 1'b1) begin
      take_captured[sched_regs_commit_carrier] = regs_shadow[sched_regs_commit_carrier];
      takes_seen++;
    end
  end

  // SOFT RESET MONITOR
  // Drain rises after a SOFT_RESET write, clear is high for exactly two cycles
  // once out_regs_idle has been seen during the drain, and drain falls after it.
  int unsigned soft_episodes = 0;
  int unsigned soft_cut = 0;  // soft resets ended by rst_n
  bit          drain_q = 1'b0;
  bit          idle_seen = 1'b0;
  int unsigned clear_run = 0;
  bit          clear_done = 1'b0;
  int unsigned after_clear = 0;
  int unsigned clear_cycles_total = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_q <= 1'b0;
      idle_seen   = 1'b0;
      clear_run   = 0;
      clear_done  = 1'b0;
      after_clear = 0;
    end else begin
      if (regs_dp_drain === 1'b1 && !drain_q) begin
        check(model.soft_busy, "regs_dp_drain rose without a SOFT_RESET write");
        idle_seen  = 1'b0;
        clear_done = 1'b0;
        clear_run  = 0;
      end
      if (regs_dp_drain === 1'b1 && out_regs_idle) idle_seen = 1'b1;
      if (regs_dp_clear !== 1'b0) begin
        check(regs_dp_drain === 1'b1, "regs_dp_clear high without regs_dp_drain");
        check(idle_seen, "regs_dp_clear before out_regs_idle");
        check(!clear_done, "second clear in one soft reset");
        clear_run++;
        clear_cycles_total++;
      end else if (clear_run != 0) begin
        check(clear_run == 2, $sformatf("regs_dp_clear held %0d cycles, expected 2", clear_run));
        clear_done  = 1'b1;
        clear_run   = 0;
        after_clear = 0;
      end
      if (drain_q && regs_dp_drain !== 1'b1) begin
        check(clear_done, "regs_dp_drain fell before the clear");
        soft_episodes++;
        model.soft_reset_done();
      end else if (regs_dp_drain === 1'b1 && clear_done) begin
        after_clear++;
        if (after_clear == DrainFallBound + 1) begin
          check(1'b0, $sformatf("regs_dp_drain still high %0d cycles after the clear", after_clear
                ));
        end
      end
      drain_q <= regs_dp_drain === 1'b1;
    end
  end

  // OUTPUT IDLE RESPONDER
  // In auto mode out_regs_idle is low outside a soft reset and rises a random
  // number of cycles after the drain starts, as an output finishing a record.
  bit          idle_auto = 1'b1;
  int unsigned idle_delay_max = 20;
  int          idle_countdown = -1;

  always @(negedge clk) begin
    if (idle_auto) begin
      if (regs_dp_drain !== 1'b1) begin
        out_regs_idle  = 1'b0;
        idle_countdown = -1;
      end else if (idle_countdown < 0) begin
        idle_countdown = $urandom_range(idle_delay_max, 0);
      end else if (idle_countdown == 0) begin
        out_regs_idle = 1'b1;
      end else begin
        idle_countdown--;
      end
    end
  end

  // RING CLEAR MONITOR
  int unsigned clear_error_seen[NumRings];
  logic [NumRings-1:0] clear_error_q = '0;

  initial for (int r = 0; r < NumRings; r++) clear_error_seen[r] = 0;

  always @(posedge clk) begin
    if (rst_n && HasDma) begin
      for (int r = 0; r < NumRings; r++) begin
        if (regs_dma_ring_clear_error[r] === 1'b1 && !clear_error_q[r]) clear_error_seen[r]++;
        if (regs_dma_ring_clear_error[r] === 1'b1 && clear_error_q[r]) begin
          check(1'b0, $sformatf("ring %0d clear held longer than one cycle", r));
        end
      end
      clear_error_q <= regs_dma_ring_clear_error;
    end else begin
      clear_error_q <= '0;
    end
  end

  // RESET AND X MONITOR
  bit reset_applied = 1'b0;
  int unsigned reset_edges_checked = 0;

  always @(negedge rst_n) reset_applied <= 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_applied) begin
        reset_edges_checked++;
        check({s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid} == '0,
              "a VALID or READY output is high in reset");
      end
      reset_applied <= 1'b1;
    end else if (reset_applied) begin
      if ($isunknown(
              {irq, regs_dp_drain, regs_dp_clear, regs_sched_commit_pending, regs_chan_proto_wr_en}
          )) begin
        check(1'b0, "control output unknown out of reset");
      end
      if (HasDma && $isunknown(regs_dma_ring_clear_error)) begin
        check(1'b0, "ring clear output unknown out of reset");
      end
    end
  end

  // ADDRESSES
  function automatic logic [15:0] ring_addr(input int unsigned ring, input logic [15:0] offset);
    return RingBase + 16'(ring) * RingStride + offset;
  endfunction

  function automatic logic [15:0] carrier_addr(input int unsigned carrier,
                                               input logic [15:0] offset);
    return CarrierBase + 16'(carrier) * CarrierStride + offset;
  endfunction

  function automatic logic [15:0] bank_addr(input int unsigned bank, input logic [15:0] offset);
    return BankBase + 16'(bank) * BankStride + offset;
  endfunction

  function automatic logic [15:0] proto_addr(input int unsigned index);
    return ProtoBase + 16'(4 * index);
  endfunction

  localparam logic [15:0] GlobalRegs[19] = '{
      RegId,
      RegBuild,
      RegCtrl,
      RegStatus,
      RegIrqStatus,
      RegIrqEnable,
      RegDropCount,
      RegLateCount,
      RegClipCount,
      RegSuppressCount,
      RegRecordCount,
      RegStallCount,
      RegAgc,
      RegWindow,
      RegGuard,
      RegSync,
      RegTimingLoop,
      RegCombiner,
      RegSoft
  };
  localparam logic [15:0] ConfigRegs[NumConfigRegs] = '{
      RegAgc,
      RegWindow,
      RegGuard,
      RegSync,
      RegTimingLoop,
      RegCombiner,
      RegSoft
  };
  localparam logic [15:0] CounterRegs[NumCounters] = '{
      RegDropCount,
      RegLateCount,
      RegClipCount,
      RegSuppressCount,
      RegRecordCount,
      RegStallCount
  };
  localparam logic [15:0] RingRegs[7] = '{
      RingBaseLo,
      RingBaseHi,
      RingCfg,
      RingHead,
      RingTail,
      RingStatus,
      RingDrops
  };
  localparam logic [15:0] CarrierRegs[10] = '{
      SetCtrl,
      SetNco,
      SetFrame,
      SetFn,
      Commit,
      ActCtrl,
      ActNco,
      ActFrame,
      FrameNow,
      NcoNow
  };

  // Every mapped word, listed once at the start.
  logic [15:0] register_words[$];
  logic [15:0] table_words[$];

  function automatic void list_mapped_words();
    register_words.delete();
    table_words.delete();
    foreach (GlobalRegs[k]) register_words.push_back(GlobalRegs[k]);
    if (HasDma) begin
      for (int r = 0; r < NumRings; r++) begin
        foreach (RingRegs[k]) register_words.push_back(ring_addr(r, RingRegs[k]));
      end
    end
    for (int c = 0; c < NumCarriers; c++) begin
      foreach (CarrierRegs[k]) register_words.push_back(carrier_addr(c, CarrierRegs[k]));
    end
    for (int k = 0; k < ProtoTaps; k++) table_words.push_back(proto_addr(k));
    for (int b = 0; b < 2; b++) begin
      for (int t = 0; t < NumTsc; t++)
      table_words.push_back(bank_addr(b, MidambleOffset + 16'(4 * t)));
      for (int f = 0; f < LayoutFields; f++)
      table_words.push_back(bank_addr(b, LayoutOffset + 16'(4 * f)));
      for (int p = 0; p < MaxStates; p++)
      table_words.push_back(bank_addr(b, LabelOffset + 16'(4 * p)));
      table_words.push_back(bank_addr(b, NumTapsOffset));
      for (int t = 0; t < NumTsc; t++)
      for (int k = 0; k < MaxTaps; k++)
      for (int n = 0; n < MidambleLen; n++) table_words.push_back(pinv_address(b, t, k, n));
    end
  endfunction

  // BUS WORKERS
  // One process issues every write and one every read, and each compares its
  // own results with the model, so the simulator expands the bus-functional
  // model's tasks and the checks once; callers hand over a request and wait.
  bit          write_request = 1'b0;
  bit          write_request_checked;
  logic [15:0] write_request_addr;
  logic [31:0] write_request_data;
  logic [ 3:0] write_request_strb;
  logic [ 1:0] write_request_resp;
  bit          read_request = 1'b0;
  bit          read_request_checked;
  logic [15:0] read_request_addr;
  logic [31:0] read_request_data;
  logic [ 1:0] read_request_resp;

  initial begin
    forever begin
      logic [1:0] expected;
      wait (write_request);
      if (write_request_checked) begin
        expected = model.write(write_request_addr, write_request_data, write_request_strb);
      end
      u_axil.write(write_request_addr, write_request_data, write_request_strb, write_request_resp);
      if (write_request_checked) begin
        check(!u_axil.write_aborted && write_request_resp == expected, $sformatf(
              "write %h = %h strb %b: resp %0d, expected %0d",
              write_request_addr,
              write_request_data,
              write_request_strb,
              write_request_resp,
              expected
              ));
      end
      write_request = 1'b0;
    end
  end

  function automatic bit upper_bits_fit(input logic [31:0] data, input int unsigned width);
    logic [31:0] upper;
    if (width == 0) return 1'b1;
    upper = data >> width;
    return upper == '0 || (upper == ('1 >> width) && data[width-1]);
  endfunction

  initial begin
    forever begin
      logic [31:0] expected;
      logic [31:0] care;
      logic [1:0] expected_resp;
      int unsigned width;
      wait (read_request);
      if (read_request_checked) begin
        expected_resp = model.read(read_request_addr, expected);
        care = model.care_mask(read_request_addr);
        width = (care != '0) ? model.signed_width(read_request_addr) : 0;
      end
      u_axil.read(read_request_addr, read_request_data, read_request_resp);
      if (read_request_checked) begin
        check(
            !u_axil.read_aborted && read_request_resp == expected_resp &&
                  ((read_request_data ^ expected) & care) == '0 &&
                  upper_bits_fit(
            read_request_data, width), $sformatf(
            "read %h: %h resp %0d, expected %h resp %0d (compared bits %h)",
            read_request_addr,
            read_request_data,
            read_request_resp,
            expected,
            expected_resp,
            care
            ));
      end
      read_request = 1'b0;
    end
  end

  task automatic bus_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    write_request_addr = addr;
    write_request_data = data;
    write_request_strb = strb;
    write_request_checked = 1'b0;
    write_request = 1'b1;
    wait (!write_request);
    resp = write_request_resp;
  endtask

  task automatic bus_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    read_request_addr = addr;
    read_request_checked = 1'b0;
    read_request = 1'b1;
    wait (!read_request);
    data = read_request_data;
    resp = read_request_resp;
  endtask

  // BUS WATCHDOG
  int unsigned bus_stall = 0;
  int unsigned bus_progress = 0;

  always @(posedge clk) begin
    if (!rst_n || !(u_axil.write_busy || u_axil.read_busy) ||
        u_axil.writes_done + u_axil.reads_done != bus_progress) begin
      bus_stall = 0;
    end else begin
      bus_stall++;
    end
    bus_progress = u_axil.writes_done + u_axil.reads_done;
    if (bus_stall > BusTimeout) begin
      $error("[%s] bus transfer not finished after %0d cycles: write %b to %h, read %b of %h",
             phase, BusTimeout, u_axil.write_busy, write_request_addr, u_axil.read_busy,
             read_request_addr);
      $fatal(1, "TEST FAILED bus hang, %0d errors in %0d checks", errors + 1, checks);
    end
  end

  // BUS ACCESS AGAINST THE MODEL
  task automatic write_check(input logic [15:0] addr, input logic [31:0] data,
                             input logic [3:0] strb);
    write_request_addr = addr;
    write_request_data = data;
    write_request_strb = strb;
    write_request_checked = 1'b1;
    write_request = 1'b1;
    wait (!write_request);
  endtask

  task automatic read_check(input logic [15:0] addr);
    read_request_addr = addr;
    read_request_checked = 1'b1;
    read_request = 1'b1;
    wait (!read_request);
  endtask

  task automatic read_value(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    bus_read(addr, data, resp);
    check(resp == RespOkay, $sformatf("read %h: resp %0d", addr, resp));
  endtask

  task automatic read_all(input bit with_tables);
    foreach (register_words[k]) read_check(register_words[k]);
    if (with_tables) foreach (table_words[k]) read_check(table_words[k]);
  endtask

  task automatic bus_plain();
    u_axil.random_mode = 1'b0;
    u_axil.aw_delay = 0;
    u_axil.w_delay = 0;
    u_axil.ar_delay = 0;
    u_axil.b_ready_delay = 0;
    u_axil.r_ready_delay = 0;
  endtask

  // OUTPUT CHECKS
  // The comparison runs in one process that callers wake, for the same reason as the bus workers.
  bit    compare_request = 1'b0;
  string compare_where;

  initial begin
    forever begin
      wait (compare_request);
      compare_outputs(compare_where);
      match_proto_writes(1'b1);
      compare_request = 1'b0;
    end
  end

  task automatic check_outputs(input string where);
    repeat (3) @(posedge clk);
    compare_where   = where;
    compare_request = 1'b1;
    wait (!compare_request);
  endtask

  function automatic void compare_outputs(input string where);
    global_config_t expected_cfg;
    global_config_t care;
    expected_cfg = model.config_out();
    care = model.config_care();
    check(((regs_cfg ^ expected_cfg) & care) == '0, $sformatf(
          "%s: regs_cfg %h, expected %h", where, regs_cfg, expected_cfg));
    for (int c = 0; c < NumCarriers; c++) begin
      check(((regs_shadow[c] ^ model.shadow(c)) & model.shadow_care(c)) == '0, $sformatf(
            "%s: regs_shadow[%0d] %h, expected %h", where, c, regs_shadow[c], model.shadow(c)));
      check(((regs_active[c] ^ model.active[c]) & model.active_care(c)) == '0, $sformatf(
            "%s: regs_active[%0d] %h, expected %h", where, c, regs_active[c], model.active[c]));
      check(regs_sched_commit_pending[c] == model.commit[c], $sformatf(
            "%s: commit pending[%0d] %b, expected %b",
            where,
            c,
            regs_sched_commit_pending[c],
            model.commit[c]
            ));
    end
    for (int b = 0; b < 2; b++) begin
      for (int t = 0; t < NumTsc; t++) begin
        if (model.midamble_known[b][t]) begin
          check(regs_midambles[b][t] == model.midamble[b][t], $sformatf(
                "%s: regs_midambles[%0d][%0d] %h, expected %h",
                where,
                b,
                t,
                regs_midambles[b][t],
                model.midamble[b][t]
                ));
        end
      end
      for (int f = 0; f < LayoutFields; f++) begin
        if (model.layout_known[b][f]) begin
          check(regs_layout[b][f] == model.layout[b][f], $sformatf(
                "%s: regs_layout[%0d][%0d] %h, expected %h",
                where,
                b,
                f,
                regs_layout[b][f],
                model.layout[b][f]
                ));
        end
      end
      for (int p = 0; p < MaxStates; p++) begin
        if (model.label_known[b][p]) begin
          check(regs_labels[b][p] == model.label[b][p], $sformatf(
                "%s: regs_labels[%0d][%0d] %0d, expected %0d",
                where,
                b,
                p,
                regs_labels[b][p],
                model.label[b][p]
                ));
        end
      end
    end
    check(irq == model.irq(), $sformatf(
          "%s: irq %b, expected %b (status %b, enable %b)",
          where,
          irq,
          model.irq(),
          model.irq_status,
          model.irq_enable
          ));
    if (!model.soft_busy) begin
      check(regs_dp_drain == 1'b0 && regs_dp_clear == 1'b0, $sformatf(
            "%s: drain %b clear %b outside a soft reset", where, regs_dp_drain, regs_dp_clear));
    end
    if (HasDma) begin
      for (int r = 0; r < NumRings; r++) begin
        check(regs_dma_ring_base[r] == {model.ring_base_hi[r], model.ring_base_lo[r]}, $sformatf(
              "%s: ring %0d base %h", where, r, regs_dma_ring_base[r]));
        check(
            (regs_dma_ring_log2[r] == model.ring_cfg[r][4:0] || !model.ring_log2_known[r]) &&
              regs_dma_ring_enable[r] == model.ring_cfg[r][31],
            $sformatf(
            "%s: ring %0d log2 %0d enable %b, RING_CFG %h",
            where,
            r,
            regs_dma_ring_log2[r],
            regs_dma_ring_enable[r],
            model.ring_cfg[r]
            ));
        check(regs_dma_ring_tail[r] == model.ring_tail[r][16:0], $sformatf(
              "%s: ring %0d tail %h, expected %h",
              where,
              r,
              regs_dma_ring_tail[r],
              model.ring_tail[r][16:0]
              ));
        check(clear_error_seen[r] == model.clear_error_writes[r], $sformatf(
              "%s: ring %0d clear pulses %0d, expected %0d",
              where,
              r,
              clear_error_seen[r],
              model.clear_error_writes[r]
              ));
      end
    end
  endfunction

  // INPUT DRIVERS
  // Inputs change at the falling edge, so the block samples them at the next rising edge.
  task automatic drive_events(input events_t events);
    @(negedge clk);
    sched_regs_drop     = events.drop;
    nco_regs_late       = events.nco_late;
    resamp_regs_late    = events.resamp_late;
    sched_regs_clip     = events.clip;
    sched_regs_suppress = events.suppress;
    demap_regs_record   = events.record;
    sched_regs_stall    = events.stall;
    dma_regs_ring_full  = events.ring_full;
    dma_regs_error      = events.dma_error;
    model.pulse(events);
  endtask

  task automatic events_idle();
    drive_events('0);
  endtask

  task automatic take_cycle(input bit valid, input int unsigned carrier);
    @(negedge clk);
    sched_regs_commit_take = valid;
    sched_regs_commit_carrier = valid ? CarrierW'(carrier) :
        CarrierW'($urandom_range(NumCarriers - 1, 0));
    if (valid) model.take(carrier);
  endtask

  task automatic take(input int unsigned carrier);
    take_cycle(1'b1, carrier);
    take_cycle(1'b0, 0);
  endtask

  task automatic bank_cycle(input bit acquire, input int unsigned acquire_bank,
                            input bit release_valid, input int unsigned release_bank);
    @(negedge clk);
    sched_regs_bank_acquire = acquire;
    sched_regs_bank_acquire_bank = acquire ? 1'(acquire_bank) : 1'($urandom);
    demap_regs_bank_release = release_valid;
    demap_regs_bank_release_bank = release_valid ? 1'(release_bank) : 1'($urandom);
    if (acquire) model.acquire(acquire_bank);
    if (release_valid) model.release_bank(release_bank);
  endtask

  task automatic bank_pulse(input bit acquire, input int unsigned acquire_bank,
                            input bit release_valid, input int unsigned release_bank);
    bank_cycle(acquire, acquire_bank, release_valid, release_bank);
    bank_cycle(1'b0, 0, 1'b0, 0);
  endtask

  task automatic release_all();
    while (model.hold[0] != 0 || model.hold[1] != 0) begin
      bank_cycle(1'b0, 0, model.hold[0] != 0 || model.hold[1] != 0, (model.hold[0] != 0) ? 0 : 1);
    end
    bank_cycle(1'b0, 0, 1'b0, 0);
  endtask

  task automatic randomize_status_inputs();
    logic [3:0] ant_full;
    @(negedge clk);
    for (int c = 0; c < NumCarriers; c++) begin
      sched_regs_frame_now[c] = (FrameW + SlotW)'($urandom);
      nco_regs_freq_now[c] = $urandom;
      model.frame_now_in[c] = sched_regs_frame_now[c];
      model.nco_now_in[c] = nco_regs_freq_now[c];
    end
    for (int r = 0; r < NumRings; r++) begin
      dma_regs_ring_head[r] = 17'($urandom);
      dma_regs_ring_stopped[r] = 1'($urandom);
      dma_regs_ring_full_now[r] = 1'($urandom);
      dma_regs_ring_drops[r] = $urandom;
      model.ring_head_in[r] = dma_regs_ring_head[r];
      model.ring_stopped_in[r] = dma_regs_ring_stopped[r];
      model.ring_full_in[r] = dma_regs_ring_full_now[r];
      model.ring_drops_in[r] = dma_regs_ring_drops[r];
    end
    sched_regs_stalled = 1'($urandom);
    model.stalled_in = sched_regs_stalled;
    ant_full = 4'($urandom);
    chan_regs_ant_full = ant_full[NumAnt-1:0];
    model.ant_full_in = ant_full;
  endtask

  task automatic inputs_reset();
    sched_regs_commit_take = 1'b0;
    sched_regs_commit_carrier = '0;
    est_regs_pinv_rd_en = 1'b0;
    est_regs_pinv_rd_addr = '0;
    sched_regs_bank_acquire = 1'b0;
    sched_regs_bank_acquire_bank = 1'b0;
    demap_regs_bank_release = 1'b0;
    demap_regs_bank_release_bank = 1'b0;
    sched_regs_frame_now = '0;
    nco_regs_freq_now = '0;
    sched_regs_drop = 1'b0;
    sched_regs_clip = 1'b0;
    sched_regs_suppress = 1'b0;
    sched_regs_stall = 1'b0;
    sched_regs_stalled = 1'b0;
    chan_regs_ant_full = '0;
    nco_regs_late = 1'b0;
    resamp_regs_late = 1'b0;
    demap_regs_record = 1'b0;
    dma_regs_ring_full = 1'b0;
    dma_regs_error = 1'b0;
    dma_regs_ring_head = '0;
    dma_regs_ring_stopped = '0;
    dma_regs_ring_full_now = '0;
    dma_regs_ring_drops = '0;
    out_regs_idle = 1'b0;
  endtask

  // Asserts rst_n between clock edges and keeps it for some cycles.
  task automatic assert_reset(input int unsigned cycles);
    #2 rst_n = 1'b0;
    #1;
    check({s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid} == '0,
          "VALID or READY output high right after rst_n fell");
    if (model.soft_busy) soft_cut++;
    model.hard_reset();
    repeat (cycles) @(posedge clk);
  endtask

  task automatic release_reset();
    #2 rst_n = 1'b1;
  endtask

  // TIMED ACCESSES
  // A timed write starts at a clock edge with AW and W both WriteLead cycles
  // later. The edges of its handshake and of the change it causes on an
  // output are measured once and used to place a hardware event on, before
  // or after the edge at which the write takes effect.
  longint unsigned timed_start;

  task automatic timed_setup();
    bus_plain();
    u_axil.aw_delay = WriteLead;
    u_axil.w_delay  = WriteLead;
  endtask

  // Edge at which the block's output first shows the written value (sampled
  // before the edge), less one: the edge that took the write.
  typedef enum int {
    WatchAgc,
    WatchCommit,
    WatchShadowNco
  } watch_e;

  function automatic logic [31:0] watch_value(input watch_e watch, input int unsigned carrier);
    case (watch)
      WatchAgc: return 32'(regs_cfg.agc_target);
      WatchCommit: return 32'(regs_sched_commit_pending[carrier]);
      default: return regs_shadow[carrier].nco_freq;
    endcase
  endfunction

  task automatic measure_landing(input watch_e watch, input int unsigned carrier,
                                 input logic [15:0] addr, input logic [31:0] data, output int lead,
                                 output int landing);
    logic [1:0] resp;
    logic [31:0] old_value;
    longint unsigned seen_edge;
    void'(model.write(addr, data, 4'hF));
    timed_setup();
    @(posedge clk);
    timed_start = u_axil.cycle;
    old_value   = watch_value(watch, carrier);
    seen_edge   = 0;
    fork
      bus_write(addr, data, 4'hF, resp);
      begin
        for (int n = 0; n < 100; n++) begin
          @(posedge clk);
          if (watch_value(watch, carrier) != old_value) begin
            seen_edge = u_axil.cycle;
            break;
          end
        end
      end
    join
    lead = int'(longint'(u_axil.w_edge) - longint'(timed_start));
    landing = int'(longint'(seen_edge) - 1 - longint'(u_axil.w_edge));
    check(seen_edge != 0 && landing >= 0 && u_axil.aw_edge == u_axil.w_edge, $sformatf(
          "calibration of %h: change seen at edge %0d, W at %0d, AW at %0d",
          addr,
          seen_edge,
          u_axil.w_edge,
          u_axil.aw_edge
          ));
    $display(
        "[%s] write to %h: W handshake %0d edges after the start, takes effect %0d edges later",
        phase, addr, lead, landing);
    repeat (3) @(posedge clk);
  endtask

  // Returns at the falling edge before clock edge start + distance, or at once
  // if that edge has passed or lies beyond a failed calibration.
  task automatic falling_before(input longint unsigned start, input int distance);
    longint unsigned target;
    target = start + longint'(distance);
    if (distance < 1 || distance > 100) begin
      check(1'b0, $sformatf("stimulus %0d edges from the start cannot be placed", distance));
      return;
    end
    do @(negedge clk); while (u_axil.cycle < target);
    check(u_axil.cycle == target, $sformatf(
          "stimulus edge %0d missed, now %0d", target, u_axil.cycle));
  endtask

  task automatic timed_write_check(input logic [15:0] addr, input logic [31:0] data,
                                   input int lead);
    logic [1:0] resp;
    bus_write(addr, data, 4'hF, resp);
    check(resp == RespOkay && int'(longint'(u_axil.w_edge) - longint'(timed_start)) == lead,
          $sformatf(
          "timed write %h: resp %0d, W handshake at +%0d, calibrated +%0d",
          addr,
          resp,
          longint'(u_axil.w_edge) - longint'(timed_start),
          lead
          ));
  endtask

  // RANDOM ADDRESSES
  function automatic logic [15:0] random_address();
    int unsigned pick;
    pick = $urandom_range(99, 0);
    if (pick < 15) return GlobalRegs[$urandom_range(17, 0)];
    if (pick < 19) return 16'(4 * $urandom_range(16'h3FF, 0));
    if (pick < 27) return 16'h0080 + 16'(4 * $urandom_range(31, 0));
    if (pick < 48)
      return carrier_addr($urandom_range(NumCarriers - 1, 0), CarrierRegs[$urandom_range(9, 0)]);
    if (pick < 52) return 16'h1000 + 16'(4 * $urandom_range(16'h3FF, 0));
    if (pick < 60) return proto_addr($urandom_range(ProtoTaps - 1, 0));
    if (pick < 63) return 16'h2C00 + 16'(4 * $urandom_range(16'h14FF, 0));
    if (pick < 78) begin
      int unsigned bank;
      bank = $urandom_range(1, 0);
      case ($urandom_range(
          3, 0
      ))
        0: return bank_addr(bank, MidambleOffset + 16'(4 * $urandom_range(NumTsc - 1, 0)));
        1: return bank_addr(bank, LayoutOffset + 16'(4 * $urandom_range(LayoutFields - 1, 0)));
        2: return bank_addr(bank, LabelOffset + 16'(4 * $urandom_range(MaxStates - 1, 0)));
        default: return bank_addr(bank, NumTapsOffset);
      endcase
    end
    if (pick < 94) begin
      return pinv_address(
          $urandom_range(
              1, 0
          ),
          $urandom_range(
              NumTsc - 1, 0
          ),
          $urandom_range(
              MaxTaps - 1, 0
          ),
          $urandom_range(
              MidambleLen - 1, 0)
      );
    end
    return 16'h8000 + 16'(4 * $urandom_range(16'h1FFF, 0));
  endfunction

  // Writes never start a soft reset here, and counters are written whole.
  task automatic random_write_args(input logic [15:0] addr, output logic [31:0] data,
                                   output logic [3:0] strb);
    int unsigned pick;
    pick = $urandom_range(9, 0);
    data = (pick == 0) ? 32'h0 : (pick == 1) ? 32'hFFFF_FFFF : $urandom;
    strb = ($urandom_range(3, 0) == 0) ? 4'($urandom) : 4'hF;
    if (addr == RegCtrl) data[1] = 1'b0;
    foreach (CounterRegs[k]) if (addr == CounterRegs[k]) strb = 4'hF;

    // Fields with a stated range get a value in it most of the time.
    if ($urandom_range(4, 0) != 0) begin
      target_t target;
      target = model.decode(addr);
      if (addr == RegWindow) data[15:8] = 8'($urandom_range(WinLenDefault, 0));
      if (target.kind == KindCarrier && target.offset == SetFrame) begin
        data[12:0] = 13'($urandom_range(QsymPerFrame - 1, 0));
      end
      if (target.kind == KindRing && target.offset == RingCfg)
        data[4:0] = 5'($urandom_range(16, 1));
      if (target.kind == KindNumTaps) data[2:0] = 3'($urandom_range(7, 1));
    end
  endtask

  // DIRECTED TESTS

  task automatic test_reset_values();
    phase = "reset values";
    read_all(1'b0);
    check_outputs("after reset");
    check(
        regs_cfg.agc_target == 8'd24 && regs_cfg.agc_step == 4'd12 && regs_cfg.agc_enable &&
          regs_cfg.win_pre == 5'd20 && regs_cfg.win_len == 8'd188 && regs_cfg.guard_point == 10'd616,
        $sformatf("reset configuration %h", regs_cfg));
  endtask

  task automatic fill_bank(input int unsigned bank);
    for (int t = 0; t < NumTsc; t++)
      write_check(bank_addr(bank, MidambleOffset + 16'(4 * t)), $urandom, 4'hF);
    for (int f = 0; f < LayoutFields; f++)
      write_check(bank_addr(bank, LayoutOffset + 16'(4 * f)), $urandom, 4'hF);
    for (int p = 0; p < MaxStates; p++)
      write_check(bank_addr(bank, LabelOffset + 16'(4 * p)), $urandom, 4'hF);
    write_check(bank_addr(bank, NumTapsOffset), (32'($urandom) & ~32'h7) | 32'($urandom_range(7, 1
                )), 4'hF);
    for (int t = 0; t < NumTsc; t++)
      for (int k = 0; k < MaxTaps; k++)
        for (int n = 0; n < MidambleLen; n++)
          write_check(pinv_address(bank, t, k, n), $urandom, 4'hF);
  endtask

  // Bank 0 is active after reset, so bank 1 is filled first.
  task automatic test_table_fill();
    logic [31:0] ctrl;
    phase = "table fill";
    bus_plain();
    ctrl = 32'(model.enable);
    fill_bank(1);
    write_check(RegCtrl, ctrl | 32'h10, 4'hF);
    fill_bank(0);
    write_check(RegCtrl, ctrl, 4'hF);
    for (int k = 0; k < ProtoTaps; k++) write_check(proto_addr(k), $urandom, 4'hF);
    read_all(1'b1);
    check_outputs("tables filled");
  endtask

  task automatic test_fields();
    logic [15:0] list[$];
    phase = "fields";
    bus_plain();
    foreach (ConfigRegs[k]) list.push_back(ConfigRegs[k]);
    list.push_back(RegIrqEnable);
    if (HasDma) begin
      for (int r = 0; r < NumRings; r++) begin
        list.push_back(ring_addr(r, RingBaseLo));
        list.push_back(ring_addr(r, RingBaseHi));
        list.push_back(ring_addr(r, RingCfg));
        list.push_back(ring_addr(r, RingTail));
      end
    end
    for (int c = 0; c < NumCarriers; c++) begin
      list.push_back(carrier_addr(c, SetCtrl));
      list.push_back(carrier_addr(c, SetNco));
      list.push_back(carrier_addr(c, SetFrame));
      list.push_back(carrier_addr(c, SetFn));
    end

    // Walking one, all ones, all zeros and a random value in every field.
    foreach (list[k]) begin
      for (int bit_index = 0; bit_index < 35; bit_index++) begin
        logic [31:0] value;
        value = (bit_index < 32) ? (32'h1 << bit_index) : (bit_index == 32) ? 32'hFFFF_FFFF :
            (bit_index == 33) ? 32'h0 : $urandom;
        write_check(list[k], value, 4'hF);
        read_check(list[k]);
      end
      if (k % 16 == 15) check_outputs($sformatf("fields to %h", list[k]));
    end
    check_outputs("fields");

    // Byte strobes, every pattern.
    foreach (list[k]) begin
      if (k >= 24 && k % 7 != 0) continue;
      for (int strb = 0; strb < 16; strb++) begin
        write_check(list[k], $urandom, 4'(strb));
        read_check(list[k]);
      end
    end
    check_outputs("byte strobes");

    // CTRL bits and a strobe without byte 0.
    write_check(RegCtrl, 32'h0000_0001, 4'hF);
    read_check(RegCtrl);
    read_check(RegStatus);
    write_check(RegCtrl, 32'hFFFF_FFEC, 4'hF);
    read_check(RegCtrl);
    write_check(RegCtrl, 32'h0000_0000, 4'hE);
    read_check(RegCtrl);
    write_check(RegCtrl, 32'h0000_0000, 4'hF);
    read_check(RegCtrl);
    check_outputs("CTRL");

    // Read-only registers ignore writes.
    list.delete();
    list.push_back(RegId);
    list.push_back(RegBuild);
    list.push_back(RegStatus);
    for (int c = 0; c < NumCarriers; c += 6) begin
      list.push_back(carrier_addr(c, ActCtrl));
      list.push_back(carrier_addr(c, ActNco));
      list.push_back(carrier_addr(c, ActFrame));
      list.push_back(carrier_addr(c, FrameNow));
      list.push_back(carrier_addr(c, NcoNow));
    end
    if (HasDma) begin
      for (int r = 0; r < NumRings; r++) begin
        list.push_back(ring_addr(r, RingHead));
        list.push_back(ring_addr(r, RingDrops));
      end
    end
    randomize_status_inputs();
    foreach (list[k]) begin
      write_check(list[k], 32'hFFFF_FFFF, 4'hF);
      read_check(list[k]);
      write_check(list[k], $urandom, 4'hF);
      read_check(list[k]);
    end
    check_outputs("read-only");
  endtask

  task automatic test_status_inputs();
    phase = "status inputs";
    bus_plain();
    repeat (3) begin
      randomize_status_inputs();
      read_check(RegStatus);
      for (int c = 0; c < NumCarriers; c++) begin
        read_check(carrier_addr(c, FrameNow));
        read_check(carrier_addr(c, NcoNow));
      end
      if (HasDma) begin
        for (int r = 0; r < NumRings; r++) begin
          read_check(ring_addr(r, RingHead));
          read_check(ring_addr(r, RingStatus));
          read_check(ring_addr(r, RingDrops));
        end
      end
    end
  endtask

  task automatic test_rings();
    phase = "rings";
    if (!HasDma) return;
    bus_plain();
    for (int r = 0; r < NumRings; r++) begin
      write_check(ring_addr(r, RingStatus), 32'h0000_0002, 4'hF);
      write_check(ring_addr(r, RingStatus), 32'h0000_0001, 4'hE);
      read_check(ring_addr(r, RingStatus));
      check_outputs($sformatf("ring %0d status without clear", r));
      write_check(ring_addr(r, RingStatus), 32'h0000_0001, 4'h1);
      check_outputs($sformatf("ring %0d clear", r));
      write_check(ring_addr(r, RingStatus), 32'hFFFF_FFFF, 4'hF);
      read_check(ring_addr(r, RingStatus));
      check_outputs($sformatf("ring %0d clear again", r));
      write_check(ring_addr(r, RingBaseLo), 32'hFFFF_FFFF, 4'hF);
      write_check(ring_addr(r, RingBaseHi), 32'h0123_4567 + 32'(r), 4'hF);
      write_check(ring_addr(r, RingCfg), 32'h8000_0000 | 32'(r + 9), 4'hF);
      write_check(ring_addr(r, RingTail), 32'h0001_5A5A + 32'(r), 4'hF);
      foreach (RingRegs[k]) read_check(ring_addr(r, RingRegs[k]));
    end
    check_outputs("rings");
  endtask

  task automatic test_irq();
    events_t events;
    phase = "irq";
    bus_plain();
    write_check(RegIrqStatus, 32'hFF, 4'hF);
    write_check(RegIrqEnable, 32'h0, 4'hF);
    check_outputs("irq cleared");
    for (int b = 0; b < 8; b++) begin
      if (!HasDma && (b == EvRingFull || b == EvDmaError)) continue;
      events = '0;
      case (b)
        EvDrop: events.drop = 1'b1;
        EvLate: events.nco_late = 1'b1;
        EvClip: events.clip = 1'b1;
        EvSuppress: events.suppress = 1'b1;
        EvRingFull: events.ring_full = 1'b1;
        EvDmaError: events.dma_error = 1'b1;
        EvStall: events.stall = 1'b1;
        default: events.record = 1'b1;
      endcase
      drive_events(events);
      events_idle();
      read_check(RegIrqStatus);
      check_outputs($sformatf("bit %0d set, disabled", b));
      write_check(RegIrqEnable, 32'h1 << b, 4'hF);
      check_outputs($sformatf("bit %0d enabled", b));
      write_check(RegIrqStatus, ~(32'h1 << b), 4'hF);
      read_check(RegIrqStatus);
      check_outputs($sformatf("bit %0d kept by W1C of others", b));
      write_check(RegIrqStatus, 32'h1 << b, 4'hE);
      check_outputs($sformatf("bit %0d kept by strobe without byte 0", b));
      write_check(RegIrqEnable, 32'hFF & ~(32'h1 << b), 4'hF);
      check_outputs($sformatf("bit %0d masked", b));
      write_check(RegIrqEnable, 32'hFF, 4'hF);
      write_check(RegIrqStatus, 32'h1 << b, 4'hF);
      read_check(RegIrqStatus);
      check_outputs($sformatf("bit %0d cleared", b));
      write_check(RegIrqEnable, 32'h0, 4'hF);
    end

    // The second late source.
    events = '0;
    events.resamp_late = 1'b1;
    write_check(RegIrqEnable, 32'h1 << EvLate, 4'hF);
    drive_events(events);
    events_idle();
    read_check(RegIrqStatus);
    check_outputs("resampler late");

    // Several bits, several enables.
    events = '0;
    events.drop = 1'b1;
    events.record = 1'b1;
    drive_events(events);
    events_idle();
    write_check(RegIrqEnable, 32'h1 << EvRecord, 4'hF);
    write_check(RegIrqStatus, 32'h1 << EvLate, 4'hF);
    check_outputs("record enabled");
    write_check(RegIrqStatus, 32'h1 << EvRecord, 4'hF);
    check_outputs("record cleared, drop not enabled");
    write_check(RegIrqEnable, 32'hFF, 4'hF);
    check_outputs("drop enabled");
    write_check(RegIrqStatus, 32'hFFFF_FFFF, 4'hF);
    read_check(RegIrqStatus);
    check_outputs("all cleared");
  endtask

  task automatic test_counters();
    events_t events;
    phase = "counters";
    bus_plain();
    foreach (CounterRegs[k]) write_check(CounterRegs[k], $urandom, 4'hF);
    foreach (CounterRegs[k]) read_check(CounterRegs[k]);

    // Each source on its own, then every cycle for a while.
    for (int n = 1; n <= 3; n++) begin
      for (int source = 0; source < 7; source++) begin
        events = '0;
        case (source)
          0: events.drop = 1'b1;
          1: events.nco_late = 1'b1;
          2: events.resamp_late = 1'b1;
          3: events.clip = 1'b1;
          4: events.suppress = 1'b1;
          5: events.record = 1'b1;
          default: events.stall = 1'b1;
        endcase
        repeat (n) begin
          drive_events(events);
          events_idle();
        end
      end
      foreach (CounterRegs[k]) read_check(CounterRegs[k]);
    end
    events = '0;
    events.drop = 1'b1;
    events.clip = 1'b1;
    events.suppress = 1'b1;
    events.record = 1'b1;
    events.nco_late = 1'b1;
    events.stall = 1'b1;
    repeat (50) drive_events(events);
    events_idle();
    foreach (CounterRegs[k]) read_check(CounterRegs[k]);

    // A clear by a write of any value.
    foreach (CounterRegs[k]) begin
      write_check(CounterRegs[k], $urandom, 4'hF);
      read_check(CounterRegs[k]);
    end

    // Both late sources in one cycle are two late estimates.
    events = '0;
    events.nco_late = 1'b1;
    events.resamp_late = 1'b1;
    drive_events(events);
    events_idle();
    phase = "counters, both late sources in one cycle";
    read_check(RegLateCount);
    phase = "counters";
    write_check(RegLateCount, 32'h0, 4'hF);
    read_check(RegLateCount);
    write_check(RegIrqStatus, 32'hFF, 4'hF);
    check_outputs("counters");
  endtask

  // Event, take or commit placed at each edge around the one that takes a write.
  task automatic test_same_cycle();
    int lead;
    int landing;
    int commit_lead;
    int commit_landing;
    int shadow_lead;
    int shadow_landing;
    logic [31:0] data;
    events_t events;
    phase = "same cycle";
    write_check(RegIrqEnable, 32'h0, 4'hF);
    measure_landing(WatchAgc, 0, RegAgc, model.config_reg[0] ^ 32'h0000_0055, lead, landing);

    // Counter increment and clear in one cycle: the counter reads 1 after them.
    for (int offset = -2; offset <= 2; offset++) begin
      phase = $sformatf("same cycle, counter event at %0d", offset);
      events = '0;
      events.drop = 1'b1;
      repeat (3) begin
        drive_events(events);
        events_idle();
      end
      timed_setup();
      @(posedge clk);
      timed_start = u_axil.cycle;
      fork
        timed_write_check(RegDropCount, 32'hFFFF_FFFF, lead);
        begin
          falling_before(timed_start, lead + landing + offset);
          sched_regs_drop = 1'b1;
          @(negedge clk);
          sched_regs_drop = 1'b0;
        end
      join
      bus_plain();
      read_value(RegDropCount, data);
      check(data == ((offset >= 0) ? 32'd1 : 32'd0), $sformatf(
            "DROP_COUNT %0d after a clear with an event %0d edges from it", data, offset));
      model.counter[CntDrop]   = data;
      model.irq_status[EvDrop] = 1'b1;
    end

    // Hardware set and software clear of one status bit in one cycle: the bit stays set.
    for (int offset = -2; offset <= 2; offset++) begin
      phase = $sformatf("same cycle, status set at %0d", offset);
      events = '0;
      events.clip = 1'b1;
      drive_events(events);
      events_idle();
      timed_setup();
      @(posedge clk);
      timed_start = u_axil.cycle;
      fork
        timed_write_check(RegIrqStatus, 32'h1 << EvClip, lead);
        begin
          falling_before(timed_start, lead + landing + offset);
          sched_regs_clip = 1'b1;
          @(negedge clk);
          sched_regs_clip = 1'b0;
        end
      join
      bus_plain();
      read_value(RegIrqStatus, data);
      check(
          data[EvClip] == (offset >= 0), $sformatf(
          "IRQ_STATUS.CLIP %b after its clear with an event %0d edges from it", data[EvClip], offset
          ));
      model.irq_status = data[7:0];
      model.counter[CntClip] = model.counter[CntClip] + 1;
    end

    // Write and read of one field in the same cycle: the read returns the value before.
    phase = "same cycle, read and write";
    for (int delay = 0; delay <= 6; delay++) begin
      logic [31:0] before_write;
      logic [31:0] written;
      logic [ 1:0] resp;
      before_write = model.config_reg[0];
      written = before_write ^ 32'h0000_00F0;
      timed_setup();
      u_axil.ar_delay = WriteLead + delay;
      @(posedge clk);
      fork
        write_check(RegAgc, written, 4'hF);
        bus_read(RegAgc, data, resp);
      join
      if (delay == 0) begin
        check(
            u_axil.ar_edge == u_axil.w_edge, $sformatf(
            "read not in the write's cycle: AR edge %0d, W edge %0d", u_axil.ar_edge, u_axil.w_edge
            ));
        check(data == before_write, $sformatf(
              "read in the cycle of the write returned %h, value before %h", data, before_write));
      end else begin
        check(data == before_write || data == (written & AgcMask), $sformatf(
              "read %0d cycles after the write returned %h", delay, data));
      end
      if (delay == 6)
        check(data == (written & AgcMask), "read six cycles after the write is stale");
    end
    bus_plain();
    read_check(RegAgc);

    // A new commit written in the cycle of a take stays pending.
    phase = "same cycle, commit calibration";
    measure_landing(WatchCommit, 5, carrier_addr(5, Commit), 32'h1, commit_lead, commit_landing);
    for (int offset = -2; offset <= 2; offset++) begin
      phase = $sformatf("same cycle, take at %0d from a commit write", offset);
      if (!model.commit[5]) write_check(carrier_addr(5, Commit), 32'h1, 4'hF);
      timed_setup();
      @(posedge clk);
      timed_start = u_axil.cycle;
      fork
        timed_write_check(carrier_addr(5, Commit), 32'h1, commit_lead);
        begin
          falling_before(timed_start, commit_lead + commit_landing + offset);
          sched_regs_commit_take = 1'b1;
          sched_regs_commit_carrier = 6'd5;
          model.active[5] = model.shadow(5);
          @(negedge clk);
          sched_regs_commit_take = 1'b0;
        end
      join
      bus_plain();
      repeat (2) @(posedge clk);
      check(regs_sched_commit_pending[5] == (offset <= 0), $sformatf(
            "commit pending %b after a take %0d edges from a COMMIT write",
            regs_sched_commit_pending[5],
            offset
            ));
      model.commit[5] = regs_sched_commit_pending[5];
      read_check(carrier_addr(5, Commit));
      check_outputs(phase);
    end

    // A shadow value written in the cycle of a take is not the one copied.
    phase = "same cycle, shadow calibration";
    measure_landing(WatchShadowNco, 9, carrier_addr(9, SetNco), 32'h1357_9BDF, shadow_lead,
                    shadow_landing);
    for (int offset = -2; offset <= 2; offset++) begin
      logic [31:0] old_nco;
      logic [31:0] new_nco;
      phase = $sformatf("same cycle, take at %0d from a shadow write", offset);
      write_check(carrier_addr(9, Commit), 32'h1, 4'hF);
      old_nco = model.set_nco[9];
      new_nco = old_nco + 32'h0101_0101;
      void'(model.write(carrier_addr(9, SetNco), new_nco, 4'hF));
      timed_setup();
      @(posedge clk);
      timed_start = u_axil.cycle;
      fork
        timed_write_check(carrier_addr(9, SetNco), new_nco, shadow_lead);
        begin
          falling_before(timed_start, shadow_lead + shadow_landing + offset);
          sched_regs_commit_take = 1'b1;
          sched_regs_commit_carrier = 6'd9;
          @(negedge clk);
          sched_regs_commit_take = 1'b0;
        end
      join
      bus_plain();
      repeat (2) @(posedge clk);
      check(regs_active[9] == take_captured[9], $sformatf(
            "active set %h is not the shadow set %h seen in the take cycle",
            regs_active[9],
            take_captured[9]
            ));
      check(regs_active[9].nco_freq == ((offset <= 0) ? old_nco : new_nco), $sformatf(
            "take %0d edges from the shadow write copied %h (old %h, new %h)",
            offset,
            regs_active[9].nco_freq,
            old_nco,
            new_nco
            ));
      model.active[9] = regs_active[9];
      model.commit[9] = 1'b0;
      read_check(carrier_addr(9, ActNco));
      check_outputs(phase);
    end
    bus_plain();
    phase = "same cycle";
  endtask

  task automatic test_commits();
    phase = "commits";
    bus_plain();
    for (int c = 0; c < NumCarriers; c++) begin
      write_check(carrier_addr(c, SetCtrl), $urandom, 4'hF);
      write_check(carrier_addr(c, SetNco), $urandom, 4'hF);
      write_check(carrier_addr(c, SetFrame), $urandom, 4'hF);
      write_check(carrier_addr(c, SetFn), $urandom, 4'hF);
    end
    check_outputs("shadow written, nothing committed");

    // Request, no-effect write of 0, take.
    foreach (CarrierRegs[k]) read_check(carrier_addr(3, CarrierRegs[k]));
    write_check(carrier_addr(3, Commit), 32'h1, 4'hF);
    read_check(carrier_addr(3, Commit));
    write_check(carrier_addr(3, Commit), 32'h0, 4'hF);
    read_check(carrier_addr(3, Commit));
    write_check(carrier_addr(3, Commit), 32'h1, 4'hE);
    check_outputs("commit 3 pending");
    take(3);
    check_outputs("commit 3 taken");
    foreach (CarrierRegs[k]) read_check(carrier_addr(3, CarrierRegs[k]));

    // Shadow changes after the take leave the active set alone.
    write_check(carrier_addr(3, SetNco), $urandom, 4'hF);
    write_check(carrier_addr(3, SetCtrl), $urandom, 4'hF);
    read_check(carrier_addr(3, ActNco));
    read_check(carrier_addr(3, ActCtrl));
    check_outputs("shadow after take");

    // Every carrier, takes in consecutive cycles and in reverse order.
    for (int c = 0; c < NumCarriers; c++) write_check(carrier_addr(c, Commit), 32'h1, 4'hF);
    check_outputs("all pending");
    for (int c = NumCarriers - 1; c >= 0; c--) take_cycle(1'b1, c);
    take_cycle(1'b0, 0);
    check_outputs("all taken");
    for (int c = 0; c < NumCarriers; c++) begin
      read_check(carrier_addr(c, Commit));
      read_check(carrier_addr(c, ActCtrl));
      read_check(carrier_addr(c, ActNco));
      read_check(carrier_addr(c, ActFrame));
    end
  endtask

  task automatic test_tables();
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned waited;
    phase = "tables";
    bus_plain();
    if (model.table_bank) write_check(RegCtrl, 32'(model.enable), 4'hF);
    read_check(RegStatus);

    // The active bank refuses writes.
    write_check(bank_addr(0, MidambleOffset + 16'h8), $urandom, 4'hF);
    write_check(bank_addr(0, LayoutOffset), $urandom, 4'hF);
    write_check(bank_addr(0, LabelOffset + 16'h1C), $urandom, 4'hF);
    write_check(bank_addr(0, NumTapsOffset), 32'h5, 4'hF);
    write_check(pinv_address(0, 3, 2, 11), $urandom, 4'hF);
    read_check(bank_addr(0, MidambleOffset + 16'h8));
    read_check(pinv_address(0, 3, 2, 11));
    check_outputs("active bank refused");

    // The idle bank takes full words only.
    for (int strb = 0; strb < 15; strb++) begin
      write_check(bank_addr(1, MidambleOffset + 16'h4), $urandom, 4'(strb));
      write_check(pinv_address(1, 7, 6, 25), $urandom, 4'(strb));
      write_check(proto_addr(767), $urandom, 4'(strb));
    end
    read_check(bank_addr(1, MidambleOffset + 16'h4));
    read_check(pinv_address(1, 7, 6, 25));
    read_check(proto_addr(767));
    write_check(bank_addr(1, MidambleOffset + 16'h4), $urandom, 4'hF);
    write_check(pinv_address(1, 7, 6, 25), $urandom, 4'hF);
    read_check(bank_addr(1, MidambleOffset + 16'h4));
    read_check(pinv_address(1, 7, 6, 25));
    check_outputs("idle bank");

    // Jobs in flight hold a bank.
    bank_pulse(1'b1, 1, 1'b0, 0);
    read_check(RegStatus);
    write_check(bank_addr(1, LayoutOffset + 16'h4), $urandom, 4'hF);
    bank_pulse(1'b1, 1, 1'b0, 0);
    bank_pulse(1'b0, 0, 1'b1, 1);
    read_check(RegStatus);
    write_check(pinv_address(1, 0, 0, 0), $urandom, 4'hF);
    bank_pulse(1'b0, 0, 1'b1, 1);
    read_check(RegStatus);
    write_check(pinv_address(1, 0, 0, 0), $urandom, 4'hF);
    read_check(pinv_address(1, 0, 0, 0));

    // Many jobs, then acquire and release in one cycle.
    repeat (40) bank_pulse(1'b1, 1, 1'b0, 0);
    read_check(RegStatus);
    repeat (39) bank_pulse(1'b0, 0, 1'b1, 1);
    read_check(RegStatus);
    write_check(bank_addr(1, NumTapsOffset), 32'h3, 4'hF);
    bank_pulse(1'b1, 1, 1'b1, 1);
    read_check(RegStatus);
    bank_pulse(1'b1, 0, 1'b1, 1);
    read_check(RegStatus);
    write_check(bank_addr(1, NumTapsOffset), 32'h4, 4'hF);
    read_check(bank_addr(1, NumTapsOffset));
    check_outputs("holds");

    // Switching the active bank with a job still on the old one.
    write_check(RegCtrl, 32'(model.enable) | 32'h10, 4'hF);
    read_check(RegStatus);
    write_check(bank_addr(0, NumTapsOffset), 32'h6, 4'hF);
    write_check(bank_addr(1, NumTapsOffset), 32'h6, 4'hF);
    bank_pulse(1'b0, 0, 1'b1, 0);
    read_check(RegStatus);
    write_check(bank_addr(0, NumTapsOffset), 32'h6, 4'hF);
    read_check(bank_addr(0, NumTapsOffset));
    check_outputs("switched to bank 1");
    write_check(RegCtrl, 32'(model.enable), 4'hF);
    read_check(RegStatus);
    check_outputs("back to bank 0");

    // Every entry of both banks through the estimator port.
    phase = "tables, estimator port";
    for (int b = 0; b < 2; b++) begin
      for (int t = 0; t < NumTsc; t++) begin
        for (int k = 0; k < MaxTaps; k++) begin
          for (int n = 0; n < MidambleLen; n++) begin
            @(negedge clk);
            est_regs_pinv_rd_en   = 1'b1;
            est_regs_pinv_rd_addr = pinv_port_address(b, t, k, n);
          end
        end
      end
    end
    @(negedge clk);
    est_regs_pinv_rd_en = 1'b0;
    repeat (2) @(posedge clk);
    check(est_checks >= 2 * NumTsc * MaxTaps * MidambleLen, $sformatf(
          "estimator port compared %0d words", est_checks));

    // Bus reads of the pseudo-inverse while the estimator reads every cycle for
    // its longest run. The read must be answered soon after the run ends.
    phase = "tables, bus and estimator";
    for (int n = 0; n < 40; n++) begin
      logic [15:0] addr;
      bit finished;
      addr = pinv_address($urandom_range(1, 0), $urandom_range(7, 0), $urandom_range(6, 0),
                          $urandom_range(25, 0));
      est_start(2'b01, 100);
      @(posedge clk);
      finished = 1'b0;
      fork
        begin
          read_check(addr);
          finished = 1'b1;
          if (n % 4 == 0) begin
            write_check(pinv_address(1, n % 8, n % 7, n % 26), $urandom, 4'hF);
            write_check(pinv_address(0, n % 8, n % 7, n % 26), $urandom, 4'hF);
          end
        end
        begin
          for (int wait_cycles = 0; wait_cycles < EstRunMax; wait_cycles++) @(posedge clk);
          est_stop();
          for (int wait_cycles = 0; wait_cycles < EstBusBound; wait_cycles++) @(posedge clk);
          check(finished, $sformatf(
                "bus read of %h not answered %0d cycles after the estimator's run", addr, EstBusBound
                ));
        end
      join
    end

    // Both banks held, estimator on both for most cycles.
    bank_pulse(1'b1, 1, 1'b0, 0);
    for (int n = 0; n < 30; n++) begin
      bit finished;
      est_start(2'b11, 70);
      finished = 1'b0;
      fork
        begin
          read_check(pinv_address(n % 2, n % 8, n % 7, (3 * n) % 26));
          write_check(pinv_address(n % 2, n % 8, n % 7, (5 * n) % 26), $urandom, 4'hF);
          finished = 1'b1;
        end
        begin
          for (int wait_cycles = 0; wait_cycles < EstDutyBound; wait_cycles++) @(posedge clk);
          check(finished, "bus access not answered with the estimator reading 70% of cycles");
          est_stop();
        end
      join
    end
    bank_pulse(1'b0, 0, 1'b1, 1);
    check_outputs("estimator");
    phase = "tables";
  endtask

  task automatic test_decode_errors();
    logic [15:0] list[$];
    phase = "decode errors";
    bus_plain();
    for (logic [15:0] a = 16'h0030; a < 16'h0040; a += 4) list.push_back(a);
    list.push_back(16'h005C);
    list.push_back(16'h007C);
    for (int r = 0; r < NumRings; r++) begin
      list.push_back(ring_addr(r, 16'h1C));
      if (!HasDma) foreach (RingRegs[k]) list.push_back(ring_addr(r, RingRegs[k]));
    end
    list.push_back(16'h0100);
    list.push_back(16'h0400);
    list.push_back(16'h0FFC);
    for (int c = 0; c < NumCarriers; c += 5) begin
      list.push_back(carrier_addr(c, 16'h14));
      list.push_back(carrier_addr(c, 16'h18));
      list.push_back(carrier_addr(c, 16'h1C));
      list.push_back(carrier_addr(c, 16'h34));
      list.push_back(carrier_addr(c, 16'h3C));
    end
    for (int c = NumCarriers; c < 64; c += 7) list.push_back(carrier_addr(c, 16'h00));
    list.push_back(carrier_addr(NumCarriers, SetNco));
    list.push_back(carrier_addr(NumCarriers, Commit));
    list.push_back(16'h1FFC);
    list.push_back(16'h2C00);
    list.push_back(16'h3000);
    list.push_back(16'h7FFC);
    for (int b = 0; b < 2; b++) begin
      list.push_back(bank_addr(b, 16'h0020));
      list.push_back(bank_addr(b, 16'h0058));
      list.push_back(bank_addr(b, 16'h00A0));
      list.push_back(bank_addr(b, 16'h00C4));
      list.push_back(bank_addr(b, 16'h1000));
      list.push_back(bank_addr(b, 16'h1FFC));
      list.push_back(bank_addr(b, PinvOffset + 16'(4 * 26)));
      list.push_back(bank_addr(b, PinvOffset + 16'(4 * 31)));
      list.push_back(bank_addr(b, PinvOffset + 16'(4 * (7 * 32))));
      list.push_back(bank_addr(b, PinvOffset + 16'(4 * ((8 * 5 + 7) * 32 + 3))));
      list.push_back(bank_addr(b, 16'h3FFC));
    end
    foreach (list[k]) check(!model.mapped(list[k]), $sformatf("model maps %h", list[k]));
    foreach (list[k]) begin
      read_check(list[k]);
      write_check(list[k], $urandom, 4'hF);
      write_check(list[k], $urandom, 4'h3);
      read_check(list[k]);
    end
    read_all(1'b1);
    check_outputs("decode errors");
  endtask

  // One soft reset; out_regs_idle is raised by the responder or by the caller.
  task automatic wait_soft_done(input string where);
    int unsigned waited;
    waited = 0;
    while (model.soft_busy && waited < SoftTimeout) begin
      @(posedge clk);
      waited++;
    end
    check(!model.soft_busy, $sformatf("%s: soft reset not finished after %0d cycles", where, waited
          ));
    repeat (2) @(posedge clk);
  endtask

  task automatic test_soft_reset();
    logic [31:0] ctrl;
    events_t events;
    phase = "soft reset";
    bus_plain();
    events = '0;
    events.drop = 1'b1;
    events.record = 1'b1;
    drive_events(events);
    events_idle();
    write_check(carrier_addr(7, Commit), 32'h1, 4'hF);
    write_check(RegIrqEnable, 32'h1 << EvDrop, 4'hF);

    // Output busy: drain waits for out_regs_idle.
    idle_auto = 1'b0;
    @(negedge clk);
    out_regs_idle = 1'b0;
    bank_pulse(1'b1, 1, 1'b0, 0);
    bank_pulse(1'b1, 1, 1'b0, 0);
    ctrl = 32'h1 | (32'(model.table_bank) << 4);
    write_check(RegCtrl, ctrl | 32'h2, 4'hF);
    repeat (2) @(posedge clk);
    check(regs_dp_drain == 1'b1 && regs_dp_clear == 1'b0, $sformatf(
          "after the SOFT_RESET write: drain %b clear %b", regs_dp_drain, regs_dp_clear));
    read_check(RegCtrl);
    read_check(RegStatus);
    write_check(RegCtrl, ctrl, 4'hF);
    read_check(RegCtrl);
    write_check(RegCtrl, ctrl | 32'h2, 4'hF);
    read_check(RegCtrl);
    write_check(RegAgc, 32'h0013_0A20, 4'hF);
    read_check(RegAgc);
    write_check(carrier_addr(8, SetNco), 32'hCAFE_0008, 4'hF);
    read_check(carrier_addr(8, SetNco));
    read_check(pinv_address(0, 1, 1, 1));
    bank_pulse(1'b0, 0, 1'b1, 1);
    repeat (40) @(posedge clk);
    check(regs_dp_drain == 1'b1 && clear_cycles_total == 0 && model.soft_busy, $sformatf(
          "soft reset went on without out_regs_idle: drain %b", regs_dp_drain));
    read_check(RegStatus);
    @(negedge clk);
    out_regs_idle = 1'b1;
    wait_soft_done("idle raised late");
    @(negedge clk);
    out_regs_idle = 1'b0;
    read_check(RegCtrl);
    phase = "soft reset, holds after the clear";
    read_check(RegStatus);
    phase = "soft reset";
    read_all(1'b1);
    check_outputs("after soft reset");

    // Output already idle.
    @(negedge clk);
    out_regs_idle = 1'b1;
    write_check(RegCtrl, ctrl | 32'h2, 4'hF);
    wait_soft_done("already idle");
    @(negedge clk);
    out_regs_idle = 1'b0;
    read_check(RegCtrl);
    read_check(RegStatus);
    check_outputs("soft reset already idle");

    // Random idle delays.
    idle_auto = 1'b1;
    for (int n = 0; n < 6; n++) begin
      idle_delay_max = 5 + 10 * n;
      write_check(RegCtrl, 32'(n % 2) | 32'h2 | (32'(model.table_bank) << 4), 4'hF);
      read_check(RegCtrl);
      wait_soft_done($sformatf("auto idle %0d", n));
      read_check(RegCtrl);
    end
    idle_delay_max = 20;
    check(soft_episodes == model.soft_requests - soft_cut, $sformatf(
          "%0d soft resets seen, %0d requested", soft_episodes, model.soft_requests - soft_cut));
    read_all(1'b0);
    check_outputs("soft resets");
  endtask

  task automatic test_hard_reset();
    logic [31:0] data;
    logic [1:0] resp;
    logic [1:0] resp2;
    logic [31:0] data2;
    longint unsigned release_edge;
    phase = "rst_n during a write";
    bus_plain();
    write_check(RegAgc, 32'h0055_0A31, 4'hF);
    write_check(RegIrqEnable, 32'hFF, 4'hF);
    write_check(carrier_addr(2, Commit), 32'h1, 4'hF);
    bank_pulse(1'b1, 1, 1'b0, 0);

    // AW taken, W held back.
    u_axil.w_delay = 20;
    fork
      bus_write(RegSoft, 32'h0000_00AB, 4'hF, resp);
      begin
        @(posedge clk);
        wait (u_axil.aw_done);
        @(posedge clk);
        assert_reset(4);
      end
    join
    check(u_axil.write_aborted, "write not cut by rst_n");
    bus_plain();

    // A read offered from the first cycle after the release.
    fork
      bus_read(RegAgc, data, resp);
      begin
        release_reset();
        @(posedge clk);
        release_edge = u_axil.cycle;
      end
    join
    check(resp == RespOkay && data == AgcReset, $sformatf(
          "first read after rst_n: %h resp %0d, expected %h", data, resp, AgcReset));
    check(u_axil.ar_edge - release_edge <= ReleaseBound, $sformatf(
          "first read accepted %0d cycles after the release", u_axil.ar_edge - release_edge));
    $display("[%s] first read accepted %0d edges after the first edge with rst_n high", phase,
             u_axil.ar_edge - release_edge);
    read_all(1'b0);
    check_outputs("after rst_n during a write");

    // AR taken, R held back, then a write and a read in the first cycle after release_valid.
    phase = "rst_n during a read";
    write_check(RegWindow, 32'h0000_A010, 4'hF);
    u_axil.r_ready_delay = 30;
    fork
      bus_read(RegWindow, data, resp);
      begin
        @(posedge clk);
        wait (u_axil.ar_done);
        repeat (4) @(posedge clk);
        assert_reset(3);
      end
    join
    check(u_axil.read_aborted, "read not cut by rst_n");
    bus_plain();
    fork
      bus_write(RegGuard, 32'h0000_0155, 4'hF, resp);
      bus_read(RegId, data2, resp2);
      begin
        release_reset();
        @(posedge clk);
        release_edge = u_axil.cycle;
      end
    join
    void'(model.write(RegGuard, 32'h0000_0155, 4'hF));
    check(resp == RespOkay && u_axil.w_edge - release_edge <= ReleaseBound, $sformatf(
          "first write after rst_n: resp %0d, accepted %0d cycles after the release",
          resp,
          u_axil.w_edge - release_edge
          ));
    check(resp2 == RespOkay && data2 == IdValue, $sformatf(
          "first read after rst_n: %h resp %0d", data2, resp2));
    read_all(1'b0);
    check_outputs("after rst_n during a read");

    // rst_n during a soft reset.
    phase = "rst_n during a soft reset";
    idle_auto = 1'b0;
    @(negedge clk);
    out_regs_idle = 1'b0;
    write_check(RegCtrl, 32'h3, 4'hF);
    repeat (5) @(posedge clk);
    assert_reset(3);
    release_reset();
    repeat (4) @(posedge clk);
    idle_auto = 1'b1;
    check(regs_dp_drain == 1'b0 && regs_dp_clear == 1'b0, $sformatf(
          "drain %b clear %b after rst_n", regs_dp_drain, regs_dp_clear));
    read_all(1'b0);
    check_outputs("after rst_n during a soft reset");
  endtask

  // RANDOM TRAFFIC

  task automatic round_sequential();
    int unsigned count;
    u_axil.random_mode = $urandom_range(1, 0);
    count = $urandom_range(12, 1);
    for (int n = 0; n < count; n++) begin
      logic [15:0] addr;
      logic [31:0] data;
      logic [ 3:0] strb;
      addr = random_address();
      if ($urandom_range(1, 0)) begin
        random_write_args(addr, data, strb);
        write_check(addr, data, strb);
      end else begin
        read_check(addr);
      end
    end
  endtask

  // A write stream and a read stream at once, on addresses whose reads the writes cannot change.
  task automatic round_concurrent();
    logic        [15:0] write_addr   [$];
    logic        [31:0] write_data   [$];
    logic        [ 3:0] write_strb   [$];
    logic        [ 1:0] write_resp   [$];
    logic        [15:0] read_addr    [$];
    logic        [31:0] read_data    [$];
    logic        [31:0] read_care    [$];
    logic        [ 1:0] read_resp    [$];
    bit                 keys         [int unsigned];
    bit                 ctrl_written;
    int unsigned        count;
    u_axil.random_mode = $urandom_range(9, 0) < 7;
    ctrl_written = 1'b0;
    count = $urandom_range(10, 1);
    for (int n = 0; n < count; n++) begin
      logic [15:0] addr;
      logic [31:0] data;
      logic [ 3:0] strb;
      addr = random_address();
      random_write_args(addr, data, strb);
      write_addr.push_back(addr);
      write_data.push_back(data);
      write_strb.push_back(strb);
      write_resp.push_back(model.write(addr, data, strb));
      keys[model.key(addr)] = 1'b1;
      if ({addr[15:2], 2'b00} == RegCtrl) ctrl_written = 1'b1;
    end
    count = $urandom_range(10, 1);
    for (int n = 0; n < count; n++) begin
      logic [15:0] addr;
      logic [31:0] data;
      for (int tries = 0; tries < 20; tries++) begin
        addr = random_address();
        if (!keys.exists(model.key(addr))) break;
      end
      if (keys.exists(model.key(addr))) continue;
      read_addr.push_back(addr);
      read_resp.push_back(model.read(addr, data));
      read_data.push_back(data);
      read_care.push_back(model.care_mask(addr));
    end

    // The estimator reads banks that no write of this round can change.
    if ($urandom_range(1, 0)) begin
      logic [1:0] banks;
      banks = {model.hold[1] != 0, model.hold[0] != 0};
      if (!ctrl_written) banks[model.table_bank] = 1'b1;
      est_start(banks, $urandom_range(90, 30));
    end

    fork
      begin : writer
        foreach (write_addr[n]) begin
          logic [1:0] resp;
          bus_write(write_addr[n], write_data[n], write_strb[n], resp);
          check(resp == write_resp[n], $sformatf(
                "concurrent write %h = %h strb %b: resp %0d, expected %0d",
                write_addr[n],
                write_data[n],
                write_strb[n],
                resp,
                write_resp[n]
                ));
        end
      end
      begin : reader
        foreach (read_addr[n]) begin
          logic [ 1:0] resp;
          logic [31:0] data;
          bus_read(read_addr[n], data, resp);
          check(resp == read_resp[n] && ((data ^ read_data[n]) & read_care[n]) == '0, $sformatf(
                "concurrent read %h: %h resp %0d, expected %h resp %0d",
                read_addr[n],
                data,
                resp,
                read_data[n],
                read_resp[n]
                ));
        end
      end
    join
    if (est_active) est_stop();
  endtask

  task automatic round_events();
    int unsigned count;
    count = $urandom_range(30, 1);
    for (int n = 0; n < count; n++) begin
      events_t events;
      events.drop = $urandom_range(3, 0) == 0;
      events.nco_late = $urandom_range(5, 0) == 0;
      events.resamp_late = !events.nco_late && $urandom_range(5, 0) == 0;
      events.clip = $urandom_range(3, 0) == 0;
      events.suppress = $urandom_range(5, 0) == 0;
      events.stall = $urandom_range(7, 0) == 0;
      events.record = $urandom_range(2, 0) == 0;
      events.ring_full = HasDma && $urandom_range(7, 0) == 0;
      events.dma_error = HasDma && $urandom_range(7, 0) == 0;
      drive_events(events);
    end
    events_idle();
    u_axil.random_mode = 1'b0;
    foreach (CounterRegs[k]) if ($urandom_range(1, 0)) read_check(CounterRegs[k]);
    read_check(RegIrqStatus);
  endtask

  task automatic round_takes();
    int unsigned pending[$];
    for (int c = 0; c < NumCarriers; c++) if (model.commit[c]) pending.push_back(c);
    pending.shuffle();
    foreach (pending[n]) begin
      if (n >= 6) break;
      take_cycle(1'b1, pending[n]);
      if ($urandom_range(1, 0)) repeat ($urandom_range(2, 1)) take_cycle(1'b0, 0);
    end
    take_cycle(1'b0, 0);
  endtask

  task automatic round_banks();
    int unsigned count;
    count = $urandom_range(10, 1);
    for (int n = 0; n < count; n++) begin
      bit acquire;
      bit release_valid;
      int unsigned acquire_bank;
      int unsigned release_bank;
      acquire = $urandom_range(1, 0) && (model.hold[0] + model.hold[1] < 20);
      acquire_bank = $urandom_range(1, 0);
      release_bank = $urandom_range(1, 0);
      if (model.hold[release_bank] == 0) release_bank = 1 - release_bank;
      release_valid = $urandom_range(1, 0) && model.hold[release_bank] != 0;
      bank_cycle(acquire, acquire_bank, release_valid, release_bank);
    end
    bank_cycle(1'b0, 0, 1'b0, 0);
    u_axil.random_mode = 1'b0;
    read_check(RegStatus);
  endtask

  task automatic round_soft_reset();
    release_all();
    idle_auto = 1'b1;
    idle_delay_max = $urandom_range(30, 0);
    u_axil.random_mode = $urandom_range(1, 0);
    write_check(RegCtrl, (32'($urandom) & 32'h11) | 32'h2, 4'hF);
    wait_soft_done("random");
    read_check(RegCtrl);
    read_check(RegStatus);
  endtask

  task automatic test_random(input int unsigned rounds, input string name);
    int unsigned kinds[8];
    foreach (kinds[k]) kinds[k] = 0;
    phase = name;
    bus_plain();
    u_axil.max_channel_delay = 4;
    u_axil.ready_low_percent = 35;
    for (int round = 0; round < rounds; round++) begin
      int unsigned pick;
      pick = $urandom_range(99, 0);
      if (pick < 30) begin
        round_sequential();
        kinds[0]++;
      end else if (pick < 60) begin
        round_concurrent();
        kinds[1]++;
      end else if (pick < 72) begin
        round_events();
        kinds[2]++;
      end else if (pick < 80) begin
        round_takes();
        kinds[3]++;
      end else if (pick < 88) begin
        round_banks();
        kinds[4]++;
      end else if (pick < 93) begin
        randomize_status_inputs();
        kinds[5]++;
      end else if (pick < 96) begin
        round_soft_reset();
        kinds[6]++;
      end else begin
        u_axil.random_mode = 1'b0;
        read_check(RegStatus);
        read_check(RegCtrl);
        kinds[7]++;
      end
      check_outputs($sformatf("round %0d", round));
    end
    bus_plain();
    release_all();
    read_all(1'b1);
    check_outputs($sformatf("%s end", name));
    $display(
        "[%s] rounds: %0d sequential, %0d concurrent, %0d events, %0d takes, %0d banks, %0d inputs, %0d soft resets, %0d status",
        name, kinds[0], kinds[1], kinds[2], kinds[3], kinds[4], kinds[5], kinds[6], kinds[7]);
  endtask

  // MAIN

  initial begin
    int unsigned seed;
    int unsigned rounds;
    if (!$value$plusargs("seed=%d", seed)) seed = SeedDefault;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = RoundsDefault;
    void'($urandom(seed));
    model = new(NumAnt, HasCombiner, HasDma);
    list_mapped_words();
    inputs_reset();
    for (int r = 0; r < NumRings; r++) clear_error_seen[r] = 0;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    test_reset_values();
    test_table_fill();
    test_fields();
    test_status_inputs();
    test_rings();
    test_irq();
    test_counters();
    test_same_cycle();
    test_commits();
    test_tables();
    test_decode_errors();
    test_soft_reset();
    test_random(rounds, "random");
    test_hard_reset();
    phase = "refill";
    test_table_fill();
    test_random(rounds / 4, "random after rst_n");

    phase = "end";
    repeat (5) @(posedge clk);
    check(reset_edges_checked > 0, "no edge checked in reset");
    check(est_checks > 0 && takes_seen > 0 && soft_episodes > 0, $sformatf(
          "coverage: %0d estimator words, %0d takes, %0d soft resets",
          est_checks,
          takes_seen,
          soft_episodes
          ));
    $display("%0d estimator words, %0d takes, %0d soft resets, %0d writes, %0d reads", est_checks,
             takes_seen, soft_episodes, u_axil.writes_done, u_axil.reads_done);
    if (errors == 0 && checks > 0 && u_axil.protocol_checks > 0) begin
      $display("TEST PASSED %0d checks", checks);
    end else begin
      $display("TEST FAILED %0d errors in %0d checks (bus protocol faults %0d)", errors, checks,
               u_axil.protocol_errors);
      $fatal(1, "register block test failed");
    end
    $finish;
  end

endmodule
