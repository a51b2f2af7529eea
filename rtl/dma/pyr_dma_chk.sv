// Checker for pyr_dma: AXI4 write rules, burst and response accounting, ring invariants.
module pyr_dma_chk
  import pyr_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           regs_dp_drain,
    input logic                           regs_dp_clear,
    input logic                           dma_regs_idle,
    input logic                           demap_dma_rec_valid,
    input logic                           dma_demap_rec_ready,
    input rec_word_t                      demap_dma_rec_word,
    input logic      [NumRings-1:0][16:0] dma_regs_ring_head,
    input logic      [NumRings-1:0][16:0] ring_mask,
    input logic      [NumRings-1:0][16:0] alloc_q,
    input logic      [         3:0]       m_axi_awid,
    input logic      [        63:0]       m_axi_awaddr,
    input logic      [         7:0]       m_axi_awlen,
    input logic      [         2:0]       m_axi_awsize,
    input logic      [         1:0]       m_axi_awburst,
    input logic      [         3:0]       m_axi_awcache,
    input logic      [         2:0]       m_axi_awprot,
    input logic                           m_axi_awvalid,
    input logic                           m_axi_awready,
    input logic      [       127:0]       m_axi_wdata,
    input logic      [        15:0]       m_axi_wstrb,
    input logic                           m_axi_wlast,
    input logic                           m_axi_wvalid,
    input logic                           m_axi_wready,
    input logic                           m_axi_bvalid,
    input logic                           m_axi_bready,
    input logic                           desc_go,
    input logic                           desc_ok_event,
    input logic      [         1:0]       desc_ptr_q,
    input logic      [         3:0]       ent_body_ok_q,
    input logic      [         3:0]       ent_dead_q,
    input logic      [         3:0]       ent_valid_q,
    input logic      [         3:0]       ent_started_q,
    input logic                           keep_fire,
    input logic                           alloc_half_q,
    input logic      [         1:0]       half_busy_q,
    input logic                           gen_fire,
    input logic                           btag_in_ready,
    input logic                           wcmd_in_ready,
    input logic                           btag_out_valid,
    input logic      [        31:0]       b_overruns,
    input logic      [        31:0]       b_ring_drops
);

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  int   outstanding;
  int   w_beat;
  int   aw_lens     [$];
  int   w_lens      [$];

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  // BURST ACCOUNTING
  // W can lead its AW, so the beat counts of both channels queue until they can be paired.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 0;
      w_beat      <= 0;
      aw_lens.delete();
      w_lens.delete();
    end else begin
      outstanding <= outstanding + int'(aw_fire) - int'(b_fire);
      if (aw_fire) aw_lens.push_back(int'(m_axi_awlen) + 1);
      if (w_fire) begin
        if (m_axi_wlast) begin
          w_lens.push_back(w_beat + 1);
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end
      if (w_beat >= 16) $error("pyr_dma: W burst longer than 16 beats without wlast");
      while (aw_lens.size() > 0 && w_lens.size() > 0) begin
        int aw_len;
        int w_len;
        aw_len = aw_lens.pop_front();
        w_len  = w_lens.pop_front();
        if (aw_len != w_len) $error("pyr_dma: burst of %0d beats has %0d W beats", aw_len, w_len);
      end
    end
  end

  // RESET AND CLEAR
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
                   !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !dma_demap_rec_ready)
  else $error("pyr_dma: valid or ready high in reset");
  /* verilator lint_on SYNCASYNCNET */

  a_clear_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) regs_dp_clear |-> dma_regs_idle)
  else $error("pyr_dma: soft reset clear while not idle");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_regs_idle |-> !m_axi_awvalid && !m_axi_wvalid && outstanding == 0)
  else $error("pyr_dma: idle with %0d bursts outstanding or a channel valid", outstanding);

  // AXI4 WRITE CHANNELS
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awlen, m_axi_awid, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot}
  ))
  else $error("pyr_dma: AW changed while waiting");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("pyr_dma: W changed while waiting");

  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid |-> m_axi_awid == 4'd0 && m_axi_awsize == 3'd4 &&
                   m_axi_awburst == 2'b01 && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'd0 &&
                   m_axi_awlen <= 8'd15 && m_axi_awaddr[3:0] == 4'd0)
  else $error("pyr_dma: AW fields %h len %0d", m_axi_awaddr, m_axi_awlen);

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid |-> 32'(m_axi_awaddr[11:0]) + 16 * (32'(m_axi_awlen) + 1) <= 4096)
  else $error("pyr_dma: burst at %h crosses 4 KB", m_axi_awaddr);

  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb == 16'hFFFF)
  else $error("pyr_dma: partial write strobe");

  a_b_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> outstanding > 0 && btag_out_valid)
  else $error("pyr_dma: response with no burst outstanding");

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 16)
  else $error("pyr_dma: %0d bursts outstanding", outstanding);

  // INPUT
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   demap_dma_rec_valid && !dma_demap_rec_ready |=> demap_dma_rec_valid && $stable(
      demap_dma_rec_word
  ))
  else $error("pyr_dma: input word changed while waiting");

  // RECORDS
  a_desc_after_body :
  assert property (@(posedge clk) disable iff (!rst_n)
                   desc_go |-> ent_body_ok_q[desc_ptr_q] && !ent_dead_q[desc_ptr_q])
  else $error("pyr_dma: descriptor before every body write returned OKAY");

  a_half_free :
  assert property (@(posedge clk) disable iff (!rst_n) keep_fire |-> !half_busy_q[alloc_half_q])
  else $error("pyr_dma: record placed in a busy buffer half");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) gen_fire |-> btag_in_ready && wcmd_in_ready)
  else $error("pyr_dma: burst generated into a full queue");

  a_drops_cover :
  assert property (@(posedge clk) disable iff (!rst_n) desc_ok_event |-> b_overruns <= b_ring_drops)
  else $error("pyr_dma: reported overruns exceed the count");

  // RING POINTERS
  // Software may move its tail anywhere, so the head is held only to the allocation pointer,
  // which runs ahead of it by the ring's records in flight.
  for (genvar r = 0; r < NumRings; r++) begin : g_ring
    a_head_behind_alloc :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ((alloc_q[r] - dma_regs_ring_head[r]) & ring_mask[r]) <= 17'd4)
    else
      $error(
          "pyr_dma: ring %0d head %0d is more than four records behind allocation %0d",
          r,
          dma_regs_ring_head[r],
          alloc_q[r]
      );
  end

  // COVER
  c_drain_mid_record :
  cover property (@(posedge clk) disable iff (!rst_n) regs_dp_drain && |(ent_valid_q & ent_started_q));

endmodule

bind pyr_dma pyr_dma_chk u_pyr_dma_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .regs_dp_drain      (regs_dp_drain),
    .regs_dp_clear      (regs_dp_clear),
    .dma_regs_idle      (dma_regs_idle),
    .demap_dma_rec_valid(demap_dma_rec_valid),
    .dma_demap_rec_ready(dma_demap_rec_ready),
    .demap_dma_rec_word (demap_dma_rec_word),
    .dma_regs_ring_head (dma_regs_ring_head),
    .ring_mask          (ring_mask),
    .alloc_q            (alloc_q),
    .m_axi_awid         (m_axi_awid),
    .m_axi_awaddr       (m_axi_awaddr),
    .m_axi_awlen        (m_axi_awlen),
    .m_axi_awsize       (m_axi_awsize),
    .m_axi_awburst      (m_axi_awburst),
    .m_axi_awcache      (m_axi_awcache),
    .m_axi_awprot       (m_axi_awprot),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_wdata        (m_axi_wdata),
    .m_axi_wstrb        (m_axi_wstrb),
    .m_axi_wlast        (m_axi_wlast),
    .m_axi_wvalid       (m_axi_wvalid),
    .m_axi_wready       (m_axi_wready),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready),
    .desc_go            (desc_go),
    .desc_ok_event      (desc_ok_event),
    .desc_ptr_q         (desc_ptr_q),
    .ent_body_ok_q      (ent_body_ok_q),
    .ent_dead_q         (ent_dead_q),
    .ent_valid_q        (ent_valid_q),
    .ent_started_q      (ent_started_q),
    .keep_fire          (keep_fire),
    .alloc_half_q       (alloc_half_q),
    .half_busy_q        (half_busy_q),
    .gen_fire           (gen_fire),
    .btag_in_ready      (btag_in_ready),
    .wcmd_in_ready      (wcmd_in_ready),
    .btag_out_valid     (btag_out_valid),
    .b_overruns         (ent_mark_q[b_entry] - reported_q[b_ring]),
    .b_ring_drops       (dma_regs_ring_drops[b_ring])
);
