// Formal harness for the DMA rings: free slots, descriptor after body and committed state.
module pyr_dma_formal
  import pyr_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           regs_dp_drain,
    input logic                           regs_dp_clear,
    input logic                           demap_dma_rec_valid,
    input rec_word_t                      demap_dma_rec_word,
    input logic      [NumRings-1:0][63:0] regs_dma_ring_base,
    input logic      [NumRings-1:0][ 4:0] regs_dma_ring_log2,
    input logic      [NumRings-1:0]       regs_dma_ring_enable,
    input logic      [NumRings-1:0][16:0] regs_dma_ring_tail,
    input logic      [NumRings-1:0]       regs_dma_ring_clear_error,
    input logic                           m_axi_awready,
    input logic                           m_axi_wready,
    input logic      [         3:0]       m_axi_bid,
    input logic      [         1:0]       m_axi_bresp,
    input logic                           m_axi_bvalid
);

  localparam int unsigned UsedRings = 2;
  localparam int unsigned Log2Slots = 1;
  localparam int unsigned NumEntries = 4;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned PtrW = 17;
  localparam logic [PtrW-1:0] Slots = PtrW'(1) << Log2Slots;
  localparam logic [PtrW-1:0] Mask = (Slots << 1) - 1'b1;

  // DESIGN UNDER PROOF
  logic                      dma_regs_idle;
  logic                      dma_demap_rec_ready;
  logic [NumRings-1:0][16:0] dma_regs_ring_head;
  logic [NumRings-1:0]       dma_regs_ring_stopped;
  logic [NumRings-1:0]       dma_regs_ring_full_now;
  logic [NumRings-1:0][31:0] dma_regs_ring_drops;
  logic                      dma_regs_ring_full;
  logic                      dma_regs_error;
  logic [         3:0]       m_axi_awid;
  logic [        63:0]       m_axi_awaddr;
  logic [         7:0]       m_axi_awlen;
  logic [         2:0]       m_axi_awsize;
  logic [         1:0]       m_axi_awburst;
  logic [         3:0]       m_axi_awcache;
  logic [         2:0]       m_axi_awprot;
  logic                      m_axi_awvalid;
  logic [       127:0]       m_axi_wdata;
  logic [        15:0]       m_axi_wstrb;
  logic                      m_axi_wlast;
  logic                      m_axi_wvalid;
  logic                      m_axi_bready;

  pyr_dma u_dma (.*);

  // RESET AT THE START
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  a_start_in_reset :
  assume property (@(posedge clk) started_q || !rst_n);

  // RING SETTINGS
  // Two rings of two slots each, the smallest case in which records of both rings are in
  // flight together and a ring wraps. Bases and sizes are static, as software must keep them.
  logic [NumRings-1:0][63:0] base_q;

  always_ff @(posedge clk) begin
    base_q <= regs_dma_ring_base;
  end

  a_base_static :
  assume property (@(posedge clk) !started_q || (regs_dma_ring_base == base_q));

  for (genvar r = 0; r < NumRings; r++) begin : g_size
    a_ring_size :
    assume property (@(posedge clk) regs_dma_ring_log2[r] == 5'(Log2Slots));
  end

  a_two_rings :
  assume property (@(posedge clk) !demap_dma_rec_valid
                   || (demap_dma_rec_word.ring < RingW'(UsedRings)));

  // SOFTWARE TAIL
  // Software may write any tail at any time. The register block clears it with rst_n.
  logic [NumRings-1:0][PtrW-1:0] head;
  logic [NumRings-1:0][PtrW-1:0] prev_tail_q;
  logic [NumRings-1:0][PtrW-1:0] prev_head_q;

  assign head = dma_regs_ring_head;

  always_ff @(posedge clk) begin
    prev_tail_q <= regs_dma_ring_tail;
    prev_head_q <= head;
  end

  for (genvar r = 0; r < UsedRings; r++) begin : g_tail
    a_tail_reset :
    assume property (@(posedge clk) rst_n || ((regs_dma_ring_tail[r] & Mask) == '0));
  end

  // SOFT RESET SEQUENCE
  logic prev_drain_q;
  logic prev_clear_q;
  logic prev_idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_drain_q <= 1'b0;
      prev_clear_q <= 1'b0;
      prev_idle_q  <= 1'b0;
    end else begin
      prev_drain_q <= regs_dp_drain;
      prev_clear_q <= regs_dp_clear;
      prev_idle_q  <= dma_regs_idle;
    end
  end

  a_clear_under_drain :
  assume property (@(posedge clk) !regs_dp_clear || regs_dp_drain);

  a_clear_after_idle :
  assume property (@(posedge clk) !regs_dp_clear || prev_clear_q || (prev_drain_q && prev_idle_q));

  // WRITE SLAVE
  // A response comes only for a burst whose address and last data beat have both been taken.
  logic       aw_fire;
  logic       w_last_fire;
  logic       b_fire;
  logic [4:0] aw_open_q;
  logic [4:0] w_open_q;

  assign aw_fire     = m_axi_awvalid && m_axi_awready;
  assign w_last_fire = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  assign b_fire      = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
    end else begin
      aw_open_q <= aw_open_q + 5'(aw_fire) - 5'(b_fire);
      w_open_q  <= w_open_q + 5'(w_last_fire) - 5'(b_fire);
    end
  end

  a_response_after_burst :
  assume property (@(posedge clk) !m_axi_bvalid || ((aw_open_q != '0) && (w_open_q != '0)));

`ifdef FAST_SLAVE
  // For the reachability runs only: a slave that takes every beat at once and answers as
  // soon as it may, which shortens the traces without hiding any state of the rings.
  a_fast_address :
  assume property (@(posedge clk) m_axi_awready && m_axi_wready);

  a_fast_response :
  assume property (@(posedge clk) m_axi_bvalid == ((aw_open_q != '0) && (w_open_q != '0)));
`endif

  // RECORDS AND BURSTS
  // Every burst is tied to its record entry when it is generated, and every response to the
  // oldest burst not yet answered, since the DMA uses one ID.
  typedef struct packed {
    logic       desc;
    logic [1:0] entry;
  } burst_t;

  logic                    keep_fire;
  logic   [           1:0] alloc_entry;
  logic                    in_fire;
  logic                    gen_fire;
  logic                    desc_go;
  logic   [           1:0] gen_entry;
  logic                    okay;
  burst_t [QueueDepth-1:0] queue_q;
  logic   [           4:0] queue_count_q;
  logic   [           3:0] queue_head_q;
  logic   [           3:0] queue_tail_q;
  burst_t                  answered;

  assign keep_fire   = u_dma.keep_fire;
  assign alloc_entry = u_dma.alloc_ptr_q;
  assign in_fire     = demap_dma_rec_valid && dma_demap_rec_ready;
  assign gen_fire    = u_dma.gen_fire;
  assign desc_go     = u_dma.desc_go;
  assign gen_entry   = u_dma.gen_entry;
  assign okay        = (m_axi_bresp == 2'b00);
  assign answered    = queue_q[queue_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
    end else if (regs_dp_clear) begin
      // The tag queue restarts its pointers at the soft clear. The count is left to the
      // invariant, so a clear that dropped a burst in flight would still be caught.
      queue_count_q <= queue_count_q + 5'(gen_fire) - 5'(b_fire);
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
    end else begin
      queue_count_q <= queue_count_q + 5'(gen_fire) - 5'(b_fire);
      if (gen_fire) begin
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (b_fire) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gen_fire) begin
      queue_q[queue_tail_q] <= '{desc: desc_go, entry: gen_entry};
    end
  end

  // Per entry: the record's ring and word count, its body bursts sent and unanswered, and
  // whether any body burst was answered with an error.
  logic                       in_active_q;
  logic                       in_keep_q;
  logic [           1:0]      in_entry_q;
  logic [NumEntries-1:0][1:0] ring_q;
  logic [NumEntries-1:0][5:0] words_q;
  logic [NumEntries-1:0][1:0] body_sent_q;
  logic [NumEntries-1:0][1:0] body_wait_q;
  logic [NumEntries-1:0]      body_bad_q;
  logic [NumEntries-1:0]      desc_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_active_q <= 1'b0;
      in_keep_q   <= 1'b0;
      in_entry_q  <= '0;
    end else if (regs_dp_clear) begin
      in_active_q <= 1'b0;
      in_keep_q   <= 1'b0;
    end else if (in_fire) begin
      in_active_q <= !demap_dma_rec_word.last;
      if (!in_active_q) begin
        in_keep_q  <= keep_fire;
        in_entry_q <= alloc_entry;
      end
    end
  end

  for (genvar e = 0; e < NumEntries; e++) begin : g_entry
    logic alloc_here;
    logic word_here;
    logic body_here;
    logic answer_here;

    assign alloc_here  = keep_fire && (alloc_entry == 2'(e));
    assign word_here   = in_fire && in_active_q && in_keep_q && (in_entry_q == 2'(e));
    assign body_here   = gen_fire && !desc_go && (gen_entry == 2'(e));
    assign answer_here = b_fire && !answered.desc && (answered.entry == 2'(e));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        body_sent_q[e] <= '0;
        body_wait_q[e] <= '0;
        body_bad_q[e]  <= 1'b0;
        desc_sent_q[e] <= 1'b0;
      end else if (alloc_here) begin
        body_sent_q[e] <= '0;
        body_wait_q[e] <= '0;
        body_bad_q[e]  <= 1'b0;
        desc_sent_q[e] <= 1'b0;
      end else begin
        if (gen_fire && desc_go && (gen_entry == 2'(e))) begin
          desc_sent_q[e] <= 1'b1;
        end
        body_sent_q[e] <= body_sent_q[e] + 2'(body_here);
        body_wait_q[e] <= body_wait_q[e] + 2'(body_here) - 2'(answer_here);
        if (answer_here && !okay) begin
          body_bad_q[e] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_here) begin
        ring_q[e]  <= demap_dma_rec_word.ring;
        words_q[e] <= 6'd1;
      end else if (word_here && (words_q[e] != 6'd31)) begin
        words_q[e] <= words_q[e] + 1'b1;
      end
    end
  end

  // COMMITTED RESPONSES
  // A descriptor's response is acted on two cycles after its handshake, as the DMA registers it
  // first.
  logic [1:0] answer_desc_q;
  logic [1:0] answer_okay_q;
  logic [1:0][1:0] answer_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_desc_q[0] <= 1'b0;
      answer_desc_q[1] <= 1'b0;
    end else begin
      answer_desc_q[0] <= b_fire && answered.desc;
      answer_desc_q[1] <= answer_desc_q[0];
    end
  end

  always_ff @(posedge clk) begin
    answer_okay_q[0]  <= okay;
    answer_entry_q[0] <= answered.entry;
    answer_okay_q[1]  <= answer_okay_q[0];
    answer_entry_q[1] <= answer_entry_q[0];
  end

  // ADDRESS WRITE
  // The slot of each burst is taken from its record when the burst is generated, and the
  // address must be that slot's, and the slot free, when the slave takes it.
  logic [PtrW-1:0] aw_slot_q;
  logic [     1:0] aw_ring_q;
  logic [     1:0] aw_entry_q;
  logic            aw_desc_q;
  logic [    54:0] aw_slot_base;

  always_ff @(posedge clk) begin
    if (gen_fire) begin
      aw_slot_q  <= u_dma.ent_slot_q[gen_entry];
      aw_ring_q  <= ring_q[gen_entry];
      aw_entry_q <= gen_entry;
      aw_desc_q  <= desc_go;
    end
  end

  assign aw_slot_base = regs_dma_ring_base[aw_ring_q][63:9] + 55'(aw_slot_q & (Slots - 1'b1));

  // RING PROPERTIES
  logic [NumRings-1:0][31:0] reported_prev_q;
  logic [NumRings-1:0][31:0] seq_prev_q;

  always_ff @(posedge clk) begin
    reported_prev_q <= u_dma.reported_q;
    seq_prev_q      <= u_dma.seq_q;
  end

  p_write_to_slot :
  assert property (@(posedge clk) !rst_n || !aw_fire || (m_axi_awaddr[63:9] == aw_slot_base));

  // A slot is given only when it is free against the tail of the cycle before, from which the
  // registered full flag was computed.
  p_slot_free :
  assert property (@(posedge clk) !rst_n || !started_q || !keep_fire
                   || (((u_dma.alloc_q[demap_dma_rec_word.ring] - prev_tail_q[demap_dma_rec_word.ring])
                        & Mask) < Slots));

  p_desc_after_body_okay :
  assert property (@(posedge clk) !rst_n || !desc_go
                   || ((body_sent_q[gen_entry] == ((words_q[gen_entry] > 6'd16) ? 2'd2 : 2'd1))
                       && (body_wait_q[gen_entry] == '0) && !body_bad_q[gen_entry]));

  p_entry_reused_answered :
  assert property (@(posedge clk) !rst_n || !keep_fire || (body_wait_q[alloc_entry] == '0));

  for (genvar r = 0; r < UsedRings; r++) begin : g_ring
    logic desc_okay_here;

    assign desc_okay_here = answer_desc_q[1] && answer_okay_q[1]
        && (ring_q[answer_entry_q[1]] == 2'(r));

    p_head_on_desc_okay :
    assert property (@(posedge clk) !rst_n || !started_q || (head[r] == prev_head_q[r])
                     || (desc_okay_here && (head[r] == ((prev_head_q[r] + 1'b1) & Mask))));

    p_reported_on_desc_okay :
    assert property (@(posedge clk) !rst_n || !started_q
                     || (u_dma.reported_q[r] == reported_prev_q[r]) || desc_okay_here);

    p_kept_over_clear :
    assert property (@(posedge clk) !rst_n || !prev_clear_q
                     || ((head[r] == prev_head_q[r]) && (u_dma.reported_q[r] == reported_prev_q[r])
                         && (u_dma.seq_q[r] == seq_prev_q[r])));
  end

  // INDUCTIVE STRENGTHENING
  // The reference burst queue mirrors the DMA's tag queue, and the per-entry records mirror
  // its entry state. Ring pointers keep every allocated slot between head and tail plus the
  // ring size.
  localparam logic [1:0] KindDesc = 2'd2;
  localparam logic [1:0] KindBodyLast = 2'd1;

  logic [4:0] fifo_count;
  logic [3:0] fifo_head;
  logic [3:0] fifo_tail;

  assign fifo_count = u_dma.u_btag_fifo.count_q;
  assign fifo_head  = u_dma.u_btag_fifo.g_flops.rd_ptr_q;
  assign fifo_tail  = u_dma.u_btag_fifo.g_flops.wr_ptr_q;

  logic [3:0] queue_span;

  assign queue_span = queue_tail_q - queue_head_q;

  h_queue_pointers :
  assert property (@(posedge clk) !rst_n
                   || ((queue_count_q == fifo_count) && (queue_head_q == fifo_head)
                       && (queue_tail_q == fifo_tail) && (fifo_count <= 5'd16)
                       && (u_dma.u_btag_fifo.g_flops.filled_q == (fifo_count != '0))
                       && (u_dma.u_btag_fifo.space_q == (fifo_count != 5'd16))
                       && (queue_span == fifo_count[3:0])));

  h_answer_stage :
  assert property (@(posedge clk) !rst_n
                   || ((answer_desc_q[0] == (u_dma.b_valid_q && (u_dma.b_tag_q.kind == KindDesc)))
                       && (!u_dma.b_valid_q || ((answer_entry_q[0] == u_dma.b_tag_q.entry)
                                                && (answer_okay_q[0] == (u_dma.b_resp_q == 2'b00))))
                       && (!answer_desc_q[1] || u_dma.ent_valid_q[answer_entry_q[1]])));

  h_drain_keeps_idle :
  assert property (@(posedge clk) !rst_n || !prev_drain_q || !prev_idle_q || dma_regs_idle);

  h_cleared :
  assert property (@(posedge clk) !rst_n || !prev_clear_q
                   || ((u_dma.ent_valid_q == '0) && !u_dma.b_valid_q && !m_axi_awvalid
                       && !u_dma.addr_pend_q && !u_dma.addr_add_q && !u_dma.in_active_q));

  h_bus_counts :
  assert property (@(posedge clk) !rst_n
                   || ((queue_count_q == aw_open_q + 5'(m_axi_awvalid)) && (aw_open_q <= 5'd16)
                       && (w_open_q <= 5'd16) && (u_dma.u_wcmd_fifo.count_q <= 3'd4)
                       && (queue_count_q == w_open_q + 5'(u_dma.u_wcmd_fifo.count_q)
                           + 5'(u_dma.cmd_active_q) + 5'(u_dma.pend_q && u_dma.pend_last_q)
                           + 5'(u_dma.next_valid_q && u_dma.next_last_q)
                           + 5'(u_dma.w_valid_q && u_dma.w_last_q))));

  h_data_channel :
  assert property (@(posedge clk) !rst_n
                   || ((u_dma.u_wcmd_fifo.g_flops.filled_q == (u_dma.u_wcmd_fifo.count_q != '0))
                       && (u_dma.u_wcmd_fifo.space_q == (u_dma.u_wcmd_fifo.count_q != 3'd4))
                       && (u_dma.u_wcmd_fifo.g_flops.wr_ptr_q - u_dma.u_wcmd_fifo.g_flops.rd_ptr_q
                           == u_dma.u_wcmd_fifo.count_q[1:0])
                       && (!u_dma.next_valid_q || u_dma.w_valid_q)
                       && (2'(u_dma.w_valid_q) + 2'(u_dma.next_valid_q) + 2'(u_dma.pend_q) <= 2'd2)));

  logic [QueueDepth-1:0]      slot_used;
  logic [QueueDepth-1:0][3:0] fifo_item;
  logic [NumEntries-1:0][4:0] items_all;
  logic [NumEntries-1:0][4:0] items_body;

  for (genvar i = 0; i < QueueDepth; i++) begin : g_item
    logic [3:0] offset;

    assign offset       = 4'(i) - queue_head_q;
    assign slot_used[i] = ({1'b0, offset} < queue_count_q);
    assign fifo_item[i] = u_dma.u_btag_fifo.g_flops.mem[i];

    h_item_matches :
    assert property (@(posedge clk) !rst_n || !slot_used[i]
                     || ((fifo_item[i][3:2] == queue_q[i].entry)
                         && ((fifo_item[i][1:0] == KindDesc) == queue_q[i].desc)
                         && (fifo_item[i][1:0] != 2'd3)
                         && (!queue_q[i].desc || u_dma.ent_desc_passed_q[queue_q[i].entry])
                         && ((fifo_item[i][1:0] != KindBodyLast)
                             || u_dma.ent_body_passed_q[queue_q[i].entry])
                         && ((fifo_item[i][1:0] != 2'd0) || (words_q[queue_q[i].entry] > 6'd16))
                         && u_dma.ent_valid_q[queue_q[i].entry] && u_dma.ent_started_q[queue_q[i].entry]));
  end

  // After the last body burst of a record only its descriptor can follow.
  for (genvar i = 0; i < QueueDepth; i++) begin : g_after
    for (genvar j = 0; j < QueueDepth; j++) begin : g_later
      if (i != j) begin : g_pair
        h_last_body_last :
        assert property (@(posedge clk) !rst_n || !slot_used[i] || !slot_used[j]
                         || (g_item[j].offset <= g_item[i].offset)
                         || (fifo_item[i][1:0] != KindBodyLast)
                         || (queue_q[j].entry != queue_q[i].entry) || queue_q[j].desc);

        // Body bursts are generated in record order, so a body burst never follows any burst
        // of a younger record.
        h_body_in_age_order :
        assert property (@(posedge clk) !rst_n || !slot_used[i] || !slot_used[j]
                         || (g_item[j].offset <= g_item[i].offset) || queue_q[j].desc
                         || (2'(queue_q[i].entry - u_dma.retire_ptr_q)
                             <= 2'(queue_q[j].entry - u_dma.retire_ptr_q)));
      end
    end
  end

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      items_all[e]  = '0;
      items_body[e] = '0;
      for (int i = 0; i < QueueDepth; i++) begin
        if (slot_used[i] && (queue_q[i].entry == 2'(e))) begin
          items_all[e] = items_all[e] + 1'b1;
          if (!queue_q[i].desc) begin
            items_body[e] = items_body[e] + 1'b1;
          end
        end
      end
    end
  end

  h_pending_response :
  assert property (@(posedge clk) !rst_n || !u_dma.b_valid_q
                   || (u_dma.ent_valid_q[u_dma.b_tag_q.entry] && u_dma.ent_started_q[u_dma.b_tag_q.entry]
                       && (u_dma.ent_outstanding_q[u_dma.b_tag_q.entry] != '0)
                       && (u_dma.b_tag_q.kind != 2'd3)
                       && ((u_dma.b_tag_q.kind != KindBodyLast)
                           || ((items_body[u_dma.b_tag_q.entry] == '0)
                               && u_dma.ent_body_passed_q[u_dma.b_tag_q.entry]))
                       && ((u_dma.b_tag_q.kind != 2'd0) || (words_q[u_dma.b_tag_q.entry] > 6'd16))
                       && ((u_dma.b_tag_q.kind != KindDesc)
                           || u_dma.ent_desc_passed_q[u_dma.b_tag_q.entry])));

  h_input :
  assert property (@(posedge clk) !rst_n
                   || ((in_active_q == u_dma.in_active_q) && (in_keep_q == u_dma.in_keep_q)
                       && (!in_active_q || !in_keep_q || (in_entry_q == u_dma.in_entry_q))));

  h_input_entry :
  assert property (@(posedge clk) !rst_n || !in_active_q || !in_keep_q
                   || (u_dma.ent_valid_q[in_entry_q] && !u_dma.ent_complete_q[in_entry_q]));

  for (genvar e = 0; e < NumEntries; e++) begin : g_state
    logic valid;
    logic started;
    logic passed;
    logic pending_here;

    assign valid = u_dma.ent_valid_q[e];
    assign started = u_dma.ent_started_q[e];
    assign passed = u_dma.ent_body_passed_q[e];
    assign pending_here = u_dma.b_valid_q && (u_dma.b_tag_q.entry == 2'(e));

    h_outstanding :
    assert property (@(posedge clk) !rst_n
                     || ((body_wait_q[e] == 2'(items_body[e])) && (items_body[e] <= 5'd2)
                         && (32'(u_dma.ent_outstanding_q[e]) == 32'(items_all[e]) + 32'(pending_here))));

    h_entry_record :
    assert property (@(posedge clk) !rst_n || !valid
                     || ((ring_q[e] == u_dma.ent_ring_q[e]) && (ring_q[e] < 2'(UsedRings))
                         && (words_q[e] != '0) && (words_q[e] <= 6'd31)
                         && (6'(u_dma.ent_last_word_q[e]) == words_q[e] - 1'b1)));

    h_body_sent :
    assert property (@(posedge clk) !rst_n || !valid
                     || (!started && (body_sent_q[e] == '0))
                     || (started && !passed && (body_sent_q[e] == 2'd1) && u_dma.gen_second_q
                         && (words_q[e] > 6'd16)
                         && (u_dma.body_ptr_q == 2'(e)))
                     || (started && passed
                         && (body_sent_q[e] == ((words_q[e] > 6'd16) ? 2'd2 : 2'd1))));

    h_body_ok :
    assert property (@(posedge clk) !rst_n || !valid || !u_dma.ent_body_ok_q[e]
                     || (started && passed && (body_wait_q[e] == '0) && !body_bad_q[e]));

    h_body_bad :
    assert property (@(posedge clk) !rst_n || !valid || !body_bad_q[e] || u_dma.ent_dead_q[e]
                     || (pending_here && (u_dma.b_resp_q != 2'b00)));

    h_bursts_sent :
    assert property (@(posedge clk) !rst_n || !valid
                     || ((32'(items_all[e]) + 32'(pending_here)
                          <= 32'(body_sent_q[e]) + 32'(desc_sent_q[e]))
                         && (!desc_sent_q[e] || u_dma.ent_desc_passed_q[e])
                         && (u_dma.ent_dead_q[e] || !u_dma.ent_desc_passed_q[e] || desc_sent_q[e])
                         && (32'(items_all[e]) - 32'(items_body[e])
                             + 32'(pending_here && (u_dma.b_tag_q.kind == KindDesc)) <= 32'(desc_sent_q[e]))
                         && (!desc_sent_q[e] || ((items_body[e] == '0)
                             && (!pending_here || (u_dma.b_tag_q.kind == KindDesc))))
                         && (!desc_sent_q[e] || (body_sent_q[e] == ((words_q[e] > 6'd16) ? 2'd2 : 2'd1)))));

    h_desc_passed_after_body :
    assert property (@(posedge clk) !rst_n || !valid || u_dma.ent_dead_q[e]
                     || !u_dma.ent_desc_passed_q[e] || u_dma.ent_body_ok_q[e]);

    h_incomplete_on_input :
    assert property (@(posedge clk) !rst_n || !valid || u_dma.ent_complete_q[e]
                     || (in_active_q && in_keep_q && (in_entry_q == 2'(e))
                         && (words_q[e] == 6'(u_dma.in_word_q))
                         && (u_dma.in_truncated_q == (u_dma.in_word_q == 5'd31))));

    h_idle_entry :
    assert property (@(posedge clk) !rst_n || valid
                     || ((u_dma.ent_outstanding_q[e] == '0) && !pending_here && (items_all[e] == '0)));
  end

  // Slot addresses through the two-cycle address pipeline.
  function automatic logic [54:0] slot_base(input logic [1:0] ring, input logic [PtrW-1:0] slot);
    return regs_dma_ring_base[ring][63:9] + 55'(slot & (Slots - 1'b1));
  endfunction

  h_aw_address :
  assert property (@(posedge clk) !rst_n || !m_axi_awvalid || (u_dma.aw_addr_q[63:9] == slot_base(
      aw_ring_q, aw_slot_q
  )));

  h_address_pending :
  assert property (@(posedge clk) !rst_n || !u_dma.addr_pend_q
                   || (u_dma.ent_valid_q[u_dma.addr_entry_q] && !u_dma.ent_addr_ok_q[u_dma.addr_entry_q]
                       && (u_dma.addr_ring_q == ring_q[u_dma.addr_entry_q])
                       && (17'(u_dma.addr_index_q) == (u_dma.ent_slot_q[u_dma.addr_entry_q] & (Slots - 1'b1)))
                       && !(u_dma.addr_add_q && (u_dma.add_entry_q == u_dma.addr_entry_q))));

  h_address_adding :
  assert property (@(posedge clk) !rst_n || !u_dma.addr_add_q
                   || (u_dma.ent_valid_q[u_dma.add_entry_q] && !u_dma.ent_addr_ok_q[u_dma.add_entry_q]
                       && (u_dma.addr_base_q == regs_dma_ring_base[ring_q[u_dma.add_entry_q]][63:9])
                       && (17'(u_dma.add_index_q) == (u_dma.ent_slot_q[u_dma.add_entry_q] & (Slots - 1'b1)))));

  for (genvar e = 0; e < NumEntries; e++) begin : g_address
    h_entry_address :
    assert property (@(posedge clk) !rst_n || !u_dma.ent_valid_q[e] || !u_dma.ent_addr_ok_q[e]
                     || (u_dma.ent_base_q[e] == slot_base(
        ring_q[e], u_dma.ent_slot_q[e]
    )));

    h_started_addressed :
    assert property (@(posedge clk) !rst_n || !u_dma.ent_valid_q[e]
                     || !(u_dma.ent_started_q[e] || u_dma.ent_body_passed_q[e])
                     || (u_dma.ent_addr_ok_q[e] && u_dma.ent_complete_q[e]));

    h_address_once :
    assert property (@(posedge clk) !rst_n || !u_dma.ent_valid_q[e] || u_dma.ent_addr_ok_q[e]
                     || (u_dma.addr_pend_q && (u_dma.addr_entry_q == 2'(e)))
                     || (u_dma.addr_add_q && (u_dma.add_entry_q == 2'(e))));
  end

  // Ring pointers. The full flag is computed from the tail of the previous cycle. Software may
  // move its tail anywhere, so slots are otherwise placed from the head.
  function automatic logic [PtrW-1:0] from_tail(input logic [1:0] ring, input logic [PtrW-1:0] ptr);
    return (ptr - prev_tail_q[ring]) & Mask;
  endfunction

  logic [NumEntries-1:0] to_send;
  logic [NumEntries-1:0] live;
  logic [NumEntries-1:0] open;  // live and not yet committed by its descriptor
  logic [NumEntries-1:0][1:0] age;

  for (genvar e = 0; e < NumEntries; e++) begin : g_send
    assign live[e] = u_dma.ent_valid_q[e] && !u_dma.ent_dead_q[e];
    assign to_send[e] = u_dma.ent_valid_q[e]
        && ((!u_dma.ent_body_passed_q[e] && (live[e] || u_dma.ent_started_q[e]))
            || (live[e] && !u_dma.ent_desc_passed_q[e])
            || (m_axi_awvalid && (aw_entry_q == 2'(e))));
    assign age[e] = 2'(e) - u_dma.retire_ptr_q;
    assign open[e] = live[e] && !(u_dma.ent_desc_passed_q[e] && (u_dma.ent_outstanding_q[e] == '0));
  end

  logic [1:0] filled;
  logic       all_valid;

  assign filled    = u_dma.alloc_ptr_q - u_dma.retire_ptr_q;
  assign all_valid = (filled == '0) && u_dma.ent_valid_q[u_dma.retire_ptr_q];

  logic [1:0] body_age;
  logic [1:0] desc_age;
  logic       body_wrapped;
  logic       desc_wrapped;

  assign body_age = u_dma.body_ptr_q - u_dma.retire_ptr_q;
  assign desc_age = u_dma.desc_ptr_q - u_dma.retire_ptr_q;
  assign body_wrapped = (body_age == '0) && all_valid && u_dma.ent_body_passed_q[u_dma.retire_ptr_q];
  assign desc_wrapped = (desc_age == '0) && all_valid && u_dma.ent_desc_passed_q[u_dma.retire_ptr_q];

  h_second_burst :
  assert property (@(posedge clk) !rst_n || !u_dma.gen_second_q
                   || (u_dma.ent_valid_q[u_dma.body_ptr_q] && u_dma.ent_started_q[u_dma.body_ptr_q]
                       && !u_dma.ent_body_passed_q[u_dma.body_ptr_q]));

  h_walk_pointers :
  assert property (@(posedge clk) !rst_n || all_valid
                   || ((body_age <= filled) && (desc_age <= filled)));

  for (genvar e = 0; e < NumEntries; e++) begin : g_window
    h_entry_window :
    assert property (@(posedge clk) !rst_n
                     || (u_dma.ent_valid_q[e] == (all_valid || (age[e] < filled))));

    h_body_walk :
    assert property (@(posedge clk) !rst_n || !u_dma.ent_valid_q[e]
                     || (u_dma.ent_body_passed_q[e] == (body_wrapped || (age[e] < body_age))));

    h_desc_walk :
    assert property (@(posedge clk) !rst_n || !u_dma.ent_valid_q[e]
                     || (u_dma.ent_desc_passed_q[e] == (desc_wrapped || (age[e] < desc_age))));
  end

  for (genvar r = 0; r < UsedRings; r++) begin : g_pointers
    h_ring_pointers :
    assert property (@(posedge clk) !rst_n || !started_q || ((u_dma.full_q[r] == (from_tail(
        r, u_dma.alloc_q[r]
    ) >= Slots)) && (u_dma.alloc_q[r] == (u_dma.alloc_q[r] & Mask)) &&
        (head[r] == (head[r] & Mask))));
  end

  for (genvar e = 0; e < NumEntries; e++) begin : g_slot
    logic [1:0] ring;
    logic [PtrW-1:0] slot;

    assign ring = ring_q[e];
    assign slot = u_dma.ent_slot_q[e];

    h_slot_in_ring :
    assert property (@(posedge clk) !rst_n || !started_q || !to_send[e] || (slot == (slot & Mask)));

    h_desc_at_head :
    assert property (@(posedge clk) !rst_n || !started_q || !open[e] || !u_dma.ent_desc_passed_q[e]
                     || (slot == head[ring]));
  end

  // Records not yet committed sit on consecutive slots from the head in age order, and a ring
  // has a descriptor in flight exactly while one of its records waits for that response.
  logic [NumEntries-1:0] desc_in_flight;
  logic [NumEntries-1:0] pending_answer;

  for (genvar e = 0; e < NumEntries; e++) begin : g_flight
    assign pending_answer[e] = u_dma.b_valid_q && (u_dma.b_tag_q.entry == 2'(e));
    assign desc_in_flight[e] = u_dma.ent_valid_q[e] && desc_sent_q[e]
        && ((items_all[e] != '0) || pending_answer[e]);
  end

  for (genvar r = 0; r < UsedRings; r++) begin : g_desc_busy
    logic [NumEntries-1:0] here;

    for (genvar e = 0; e < NumEntries; e++) begin : g_here
      assign here[e] = desc_in_flight[e] && (ring_q[e] == 2'(r));
    end

    logic [NumEntries-1:0] open_here;

    for (genvar e = 0; e < NumEntries; e++) begin : g_open_here
      assign open_here[e] = open[e] && (ring_q[e] == 2'(r));
    end

    h_open_count :
    assert property (@(posedge clk) !rst_n || !started_q
                     || (((u_dma.alloc_q[r] - head[r]) & Mask) == (PtrW'($countones(
        open_here
    )) & Mask)));

    h_desc_busy :
    assert property (@(posedge clk) !rst_n || (u_dma.desc_busy_q[r] == (here != '0)) && ($countones(
        here
    ) <= 1));
  end

  for (genvar e = 0; e < NumEntries; e++) begin : g_order
    logic [2:0] older_open;

    always_comb begin
      older_open = '0;
      for (int f = 0; f < NumEntries; f++) begin
        if ((f != e) && open[f] && (ring_q[f] == ring_q[e]) && (age[f] < age[e])) begin
          older_open = older_open + 1'b1;
        end
      end
    end

    h_open_slot :
    assert property (@(posedge clk) !rst_n || !started_q || !open[e]
                     || (((u_dma.ent_slot_q[e] - head[ring_q[e]]) & Mask) == PtrW'(older_open)));
  end

  // The burst waiting on AW is the newest, so a response being acted on is for an older burst.
  h_answer_before_aw :
  assert property (@(posedge clk) !rst_n || !u_dma.b_valid_q || !m_axi_awvalid || aw_desc_q
                   || (age[u_dma.b_tag_q.entry] < age[aw_entry_q])
                   || ((age[u_dma.b_tag_q.entry] == age[aw_entry_q])
                       && (u_dma.b_tag_q.kind != KindDesc)));

  h_aw_slot :
  assert property (@(posedge clk) !rst_n || !started_q || !m_axi_awvalid
                   || ((queue_q[4'(queue_tail_q - 1'b1)].entry == aw_entry_q) && (queue_count_q != '0)
                       && (queue_q[4'(queue_tail_q - 1'b1)].desc == aw_desc_q)
                       && (aw_slot_q == u_dma.ent_slot_q[aw_entry_q]) && (aw_ring_q == ring_q[aw_entry_q])
                       && u_dma.ent_valid_q[aw_entry_q] && (aw_ring_q < 2'(UsedRings))
                       && (aw_slot_q == (aw_slot_q & Mask))));

  // REACHABILITY
  c_second_body_burst :
  cover property (@(posedge clk) rst_n && gen_fire && !desc_go && (body_sent_q[gen_entry] == 2'd1));

  c_both_rings_in_flight :
  cover property (@(posedge clk) rst_n && aw_fire && (aw_ring_q == 2'd1)
                  && u_dma.ent_valid_q[0] && u_dma.ent_valid_q[1] && (ring_q[0] != ring_q[1]));

  c_ring_wraps :
  cover property (@(posedge clk) rst_n && aw_fire && (aw_slot_q == 17'd2));

  c_body_error :
  cover property (@(posedge clk) rst_n && b_fire && !answered.desc && !okay);

  c_given_past_head :
  cover property (@(posedge clk) rst_n && keep_fire
                  && (((u_dma.alloc_q[demap_dma_rec_word.ring] - head[demap_dma_rec_word.ring]) & Mask)
                      >= Slots));

  c_head_kept_over_clear :
  cover property (@(posedge clk) rst_n && prev_clear_q && (head[0] != '0));

endmodule
