// Ring rules of pyr_dma: free slots only, descriptor after its body, commits on OKAY only.
module pyr_dma_ring_chk
  import pyr_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      regs_dp_clear,
    input logic [NumRings-1:0][63:0] regs_dma_ring_base,
    input logic [NumRings-1:0][16:0] regs_dma_ring_tail,
    input logic [NumRings-1:0][16:0] ring_slots,
    input logic [NumRings-1:0][16:0] ring_mask,
    input logic [NumRings-1:0][16:0] head_q,
    input logic [NumRings-1:0][16:0] alloc_q,
    input logic [NumRings-1:0][31:0] reported_q,
    input logic [NumRings-1:0][31:0] seq_q,
    input logic [         3:0][16:0] ent_slot_q,
    input logic [         3:0][ 1:0] ent_ring_q,
    input logic [         3:0][ 4:0] ent_last_word_q,
    input logic                      keep_fire,
    input logic [         1:0]       in_ring,
    input logic [         1:0]       alloc_ptr_q,
    input logic                      gen_fire,
    input logic                      desc_go,
    input logic [         1:0]       gen_entry,
    input logic [        63:0]       m_axi_awaddr,
    input logic                      m_axi_awvalid,
    input logic                      m_axi_awready,
    input logic [         1:0]       m_axi_bresp,
    input logic                      m_axi_bvalid,
    input logic                      m_axi_bready
);

  typedef struct packed {
    logic       desc;
    logic [1:0] entry;
  } burst_t;

  logic   aw_fire;
  logic   b_fire;
  logic   okay;
  burst_t bursts_q [$];
  burst_t answered;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;
  assign okay    = m_axi_bresp == 2'b00;
  always_comb begin
    answered = '0;
    if (bursts_q.size() > 0) begin
      answered = bursts_q[0];
    end
  end

  // BURSTS AND RESPONSES
  // Each burst is tied to its record entry when generated, and each response to the oldest
  // burst not answered. Per entry we count body bursts sent and unanswered and note errors.
  logic [3:0][1:0] body_sent_q;
  logic [3:0][1:0] body_wait_q;
  logic [3:0]      body_bad_q;
  logic [1:0]      desc_answer_q;
  logic [1:0]      okay_q;
  logic [1:0][1:0] ring_answer_q;
  logic            clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_q.delete();
      body_sent_q   <= '0;
      body_wait_q   <= '0;
      body_bad_q    <= '0;
      desc_answer_q <= '0;
      clear_q       <= 1'b0;
    end else begin
      desc_answer_q <= {desc_answer_q[0], b_fire && (bursts_q.size() > 0) && answered.desc};
      okay_q        <= {okay_q[0], okay};
      ring_answer_q <= {ring_answer_q[0], ent_ring_q[answered.entry]};
      clear_q       <= regs_dp_clear;
      for (int e = 0; e < 4; e++) begin
        logic body_here;
        logic answer_here;
        body_here = gen_fire && !desc_go && (gen_entry == 2'(e));
        answer_here = b_fire && (bursts_q.size() > 0) && !answered.desc
            && (answered.entry == 2'(e));
        if (keep_fire && (alloc_ptr_q == 2'(e))) begin
          body_sent_q[e] <= '0;
          body_wait_q[e] <= '0;
          body_bad_q[e]  <= 1'b0;
        end else begin
          body_sent_q[e] <= body_sent_q[e] + 2'(body_here);
          body_wait_q[e] <= body_wait_q[e] + 2'(body_here) - 2'(answer_here);
          if (answer_here && !okay) begin
            body_bad_q[e] <= 1'b1;
          end
        end
      end
      // The queue changes last, since answered is read from its head above.
      if (b_fire && (bursts_q.size() > 0)) begin
        void'(bursts_q.pop_front());
      end
      if (gen_fire) begin
        bursts_q.push_back('{desc: desc_go, entry: gen_entry});
      end
    end
  end

  p_desc_after_body_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
                   desc_go |-> body_sent_q[gen_entry] == ((ent_last_word_q[gen_entry] >= 5'd16) ? 2'd2 : 2'd1)
                   && body_wait_q[gen_entry] == '0 && !body_bad_q[gen_entry])
  else $error("pyr_dma: descriptor of entry %0d before every body burst returned OKAY", gen_entry);

  // FREE SLOTS
  // A slot is given only when the ring holds it free against the tail as software wrote it.
  // The full flag is registered, so the tail of the cycle before is the one that counts. Each
  // burst must then go to the slot its record was given, kept here from the allocation.
  logic [NumRings-1:0][16:0] tail_seen_q;
  logic [         3:0][16:0] given_slot_q;
  logic [         3:0][ 1:0] given_ring_q;
  logic [        16:0]       alloc_from_tail;
  logic [        16:0]       aw_slot_q;
  logic [         1:0]       aw_ring_q;
  logic [        16:0]       aw_slot_index;
  logic [        54:0]       aw_slot_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_seen_q <= '0;
    end else begin
      tail_seen_q <= regs_dma_ring_tail;
    end
  end

  always_ff @(posedge clk) begin
    if (keep_fire) begin
      given_slot_q[alloc_ptr_q] <= alloc_q[in_ring];
      given_ring_q[alloc_ptr_q] <= in_ring;
    end
    if (gen_fire) begin
      aw_slot_q <= given_slot_q[gen_entry];
      aw_ring_q <= given_ring_q[gen_entry];
    end
  end

  assign alloc_from_tail = (alloc_q[in_ring] - tail_seen_q[in_ring]) & ring_mask[in_ring];
  assign aw_slot_index = aw_slot_q & (ring_slots[aw_ring_q] - 1'b1);
  assign aw_slot_base = regs_dma_ring_base[aw_ring_q][63:9] + 55'(aw_slot_index);

  p_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   keep_fire |-> alloc_from_tail < ring_slots[in_ring])
  else
    $error(
        "pyr_dma: slot %0d of ring %0d given with tail %0d",
        alloc_q[in_ring],
        in_ring,
        tail_seen_q[in_ring]
    );

  p_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gen_fire |-> ent_slot_q[gen_entry] == given_slot_q[gen_entry]
                   && ent_ring_q[gen_entry] == given_ring_q[gen_entry])
  else $error("pyr_dma: entry %0d lost the slot it was given", gen_entry);

  p_write_to_slot :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> m_axi_awaddr[63:9] == aw_slot_base)
  else
    $error(
        "pyr_dma: burst at %h is not in slot %0d of ring %0d", m_axi_awaddr, aw_slot_q, aw_ring_q
    );

  // COMMITS
  // A descriptor's response is acted on two cycles after its handshake.
  for (genvar r = 0; r < NumRings; r++) begin : g_ring
    logic commit_here;

    assign commit_here = desc_answer_q[1] && okay_q[1] && (ring_answer_q[1] == 2'(r));

    p_head_on_desc_okay :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && head_q[r] != $past(
        head_q[r]
    ) |-> commit_here && head_q[r] == (($past(
        head_q[r]
    ) + 1'b1) & ring_mask[r]))
    else $error("pyr_dma: head of ring %0d moved without a descriptor OKAY", r);

    p_reported_on_desc_okay :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && reported_q[r] != $past(
        reported_q[r]
    ) |-> commit_here)
    else $error("pyr_dma: overrun count of ring %0d moved without a descriptor OKAY", r);

    p_kept_over_clear :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && clear_q |-> $stable(
        head_q[r]
    ) && $stable(
        reported_q[r]
    ) && $stable(
        seq_q[r]
    ))
    else $error("pyr_dma: ring %0d state changed by the soft reset", r);
  end

endmodule

bind pyr_dma pyr_dma_ring_chk u_pyr_dma_ring_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .regs_dp_clear     (regs_dp_clear),
    .regs_dma_ring_base(regs_dma_ring_base),
    .regs_dma_ring_tail(regs_dma_ring_tail),
    .ring_slots        (ring_slots),
    .ring_mask         (ring_mask),
    .head_q            (head_q),
    .alloc_q           (alloc_q),
    .reported_q        (reported_q),
    .seq_q             (seq_q),
    .ent_slot_q        (ent_slot_q),
    .ent_ring_q        (ent_ring_q),
    .ent_last_word_q   (ent_last_word_q),
    .keep_fire         (keep_fire),
    .in_ring           (in_ring),
    .alloc_ptr_q       (alloc_ptr_q),
    .gen_fire          (gen_fire),
    .desc_go           (desc_go),
    .gen_entry         (gen_entry),
    .m_axi_awaddr      (m_axi_awaddr),
    .m_axi_awvalid     (m_axi_awvalid),
    .m_axi_awready     (m_axi_awready),
    .m_axi_bresp       (m_axi_bresp),
    .m_axi_bvalid      (m_axi_bvalid),
    .m_axi_bready      (m_axi_bready)
);
