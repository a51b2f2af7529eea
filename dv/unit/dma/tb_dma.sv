module tb_dma;

  import pyr_pkg::*;

  localparam int unsigned SlotBytes = 512;
  localparam int unsigned DescBytes = 16;
  localparam int unsigned MaxWords = RecordMaxBytes / 16;
  localparam int unsigned MinWords = RecordHeaderBytes / 16;
  localparam int unsigned MaxBeats = 16;
  localparam int MaxRecords = 32768;
  localparam longint RecordPeriod = 5934;  // cycles per burst at 280 bursts per frame
  localparam int QuietHold = 16;
  localparam int QuietTimeout = 400000;
  localparam int PulseMargin = 64;  // a pulse this close to rst_n may be lost
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  typedef enum int {
    FATE_NONE,
    FATE_INFLIGHT,
    FATE_DONE,
    FATE_DROPPED,
    FATE_FAILED,
    FATE_DISCARDED
  } fate_e;

  typedef enum int {
    KIND_NONE,
    KIND_BODY,
    KIND_DESC
  } kind_e;

  typedef struct packed {
    logic [63:0] addr;
    logic [7:0]  len;
    longint      cycle;
  } aw_t;

  typedef struct packed {
    int     beats;
    longint first;
  } wburst_t;

  typedef struct packed {
    int         rec;
    int         ring;
    int         kind;
    int         word0;
    int         beats;
    logic [1:0] resp;
    longint     ready;
  } bresp_t;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic regs_dp_drain = 1'b0;
  logic regs_dp_clear = 1'b0;
  logic dma_regs_idle;
  logic demap_dma_rec_valid = 1'b0;
  logic dma_demap_rec_ready;
  rec_word_t demap_dma_rec_word = '0;
  logic [NumRings-1:0][63:0] regs_dma_ring_base = '0;
  logic [NumRings-1:0][4:0] regs_dma_ring_log2 = {NumRings{5'd1}};
  logic [NumRings-1:0] regs_dma_ring_enable = '0;
  logic [NumRings-1:0][16:0] regs_dma_ring_tail = '0;
  logic [NumRings-1:0] regs_dma_ring_clear_error = '0;
  logic [NumRings-1:0][16:0] dma_regs_ring_head;
  logic [NumRings-1:0] dma_regs_ring_stopped;
  logic [NumRings-1:0] dma_regs_ring_full_now;
  logic [NumRings-1:0][31:0] dma_regs_ring_drops;
  logic dma_regs_ring_full;
  logic dma_regs_error;
  logic [3:0] m_axi_awid;
  logic [63:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready = 1'b0;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready = 1'b0;
  logic [3:0] m_axi_bid = '0;
  logic [1:0] m_axi_bresp = '0;
  logic m_axi_bvalid = 1'b0;
  logic m_axi_bready;

  always #5 clk = ~clk;

  pyr_dma u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_dp_drain            (regs_dp_drain),
      .regs_dp_clear            (regs_dp_clear),
      .dma_regs_idle            (dma_regs_idle),
      .demap_dma_rec_valid      (demap_dma_rec_valid),
      .dma_demap_rec_ready      (dma_demap_rec_ready),
      .demap_dma_rec_word       (demap_dma_rec_word),
      .regs_dma_ring_base       (regs_dma_ring_base),
      .regs_dma_ring_log2       (regs_dma_ring_log2),
      .regs_dma_ring_enable     (regs_dma_ring_enable),
      .regs_dma_ring_tail       (regs_dma_ring_tail),
      .regs_dma_ring_clear_error(regs_dma_ring_clear_error),
      .dma_regs_ring_head       (dma_regs_ring_head),
      .dma_regs_ring_stopped    (dma_regs_ring_stopped),
      .dma_regs_ring_full_now   (dma_regs_ring_full_now),
      .dma_regs_ring_drops      (dma_regs_ring_drops),
      .dma_regs_ring_full       (dma_regs_ring_full),
      .dma_regs_error           (dma_regs_error),
      .m_axi_awid               (m_axi_awid),
      .m_axi_awaddr             (m_axi_awaddr),
      .m_axi_awlen              (m_axi_awlen),
      .m_axi_awsize             (m_axi_awsize),
      .m_axi_awburst            (m_axi_awburst),
      .m_axi_awcache            (m_axi_awcache),
      .m_axi_awprot             (m_axi_awprot),
      .m_axi_awvalid            (m_axi_awvalid),
      .m_axi_awready            (m_axi_awready),
      .m_axi_wdata              (m_axi_wdata),
      .m_axi_wstrb              (m_axi_wstrb),
      .m_axi_wlast              (m_axi_wlast),
      .m_axi_wvalid             (m_axi_wvalid),
      .m_axi_wready             (m_axi_wready),
      .m_axi_bid                (m_axi_bid),
      .m_axi_bresp              (m_axi_bresp),
      .m_axi_bvalid             (m_axi_bvalid),
      .m_axi_bready             (m_axi_bready)
  );

  // BOOKKEEPING
  longint cycle = 0;
  int checks = 0;
  int errors = 0;
  string test_name;
  string test_summary = "";
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void expect_eq(input string what, input longint got, input longint want);
    checks++;
    if (got != want) fail($sformatf("%s: got %0d, expected %0d", what, got, want));
  endfunction

  // xorshift64, so that every test is reproducible whatever the simulator's own generator does
  function automatic int unsigned rnd(input int unsigned n);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    if (n == 0) return 0;
    return 32'(rng_state % 64'(n));
  endfunction

  function automatic int rnd_range(input int low, input int high);
    return low + int'(rnd(32'(high - low + 1)));
  endfunction

  function automatic logic [127:0] rnd128();
    logic [127:0] value;
    for (int i = 0; i < 4; i++) value[32*i+:32] = 32'(rnd(32'hFFFF_FFFF) ^ (rnd(2) << 31));
    return value;
  endfunction

  // RECORDS
  int num_records = 0;
  int rec_ring[MaxRecords];
  int rec_carrier[MaxRecords];
  int rec_words[MaxRecords];
  logic [127:0] rec_data[MaxRecords][MaxWords];
  fate_e rec_fate[MaxRecords];
  int rec_pos[MaxRecords];
  int rec_latch[MaxRecords];
  int rec_seq[MaxRecords];
  logic [MaxWords-1:0] rec_written[MaxRecords];
  logic [MaxWords-1:0] rec_acked[MaxRecords];
  longint rec_last_ack[MaxRecords];
  longint rec_offer[MaxRecords];
  longint rec_accept[MaxRecords];
  longint rec_accept_end[MaxRecords];
  longint rec_done[MaxRecords];
  kind_e rec_err_kind[MaxRecords];
  int rec_err_word[MaxRecords];
  logic [1:0] rec_err_resp[MaxRecords];
  bit rec_desc_seen[MaxRecords];
  bit rec_full_uncertain[MaxRecords];

  function automatic logic [MaxWords-1:0] word_mask(input int words);
    return (MaxWords'(1) << words) - MaxWords'(1);
  endfunction

  // Record contents are drawn when the source starts a record, so that the random
  // generator is compiled into one place and not into every test line that adds a record.
  function automatic int add_record(input int ring, input int carrier, input int words);
    int id;
    id = num_records;
    if (id >= MaxRecords) $fatal(1, "record table full");
    num_records++;
    rec_ring[id] = ring;
    rec_carrier[id] = carrier;
    rec_words[id] = words;
    rec_fate[id] = FATE_NONE;
    rec_pos[id] = -1;
    rec_accept[id] = -1;
    rec_err_kind[id] = KIND_NONE;
    src_queue.push_back(id);
    return id;
  endfunction

  function automatic void fill_record(input int id);
    record_header_t header;
    logic [127:0] body;
    int soft_bits;
    int byte_index;
    int words;
    words = rec_words[id];

    // header as the demapper builds it
    header = record_header_t'({rnd128(), rnd128(), rnd128(), rnd128()});
    soft_bits = (words == int'(MinWords)) ? 0 : (words - int'(MinWords)) * 16 - int'(rnd(16));
    header.length = 16'(words * 16);
    header.version = RecordVersion;
    header.carrier = 8'(rec_carrier[id]);
    header.frame[31:FrameW] = '0;
    header.slot = 8'(rnd(SlotsPerFrame));
    header.num_taps = 8'(rnd_range(1, MaxTaps));
    header.tsc_modulation = {1'b0, 2'(rec_ring[id]), 5'(rnd(32))};
    header.flags[7:6] = '0;
    header.soft_bits = 16'(soft_bits);
    header.reserved_50 = '0;
    header.reserved_52 = '0;
    header.reserved_56 = '0;
    header.reserved_60 = '0;
    for (int w = 0; w < int'(MinWords); w++) rec_data[id][w] = header[128*w+:128];

    // soft bytes, then zero padding
    for (int w = int'(MinWords); w < words; w++) begin
      body = '0;
      for (int b = 0; b < 16; b++) begin
        byte_index = (w - int'(MinWords)) * 16 + b;
        if (byte_index < soft_bits) body[8*b+:8] = {{2{1'(rnd(2))}}, 6'(rnd(64))};
      end
      rec_data[id][w] = body;
    end

    rec_latch[id] = 0;
    rec_seq[id] = 0;
    rec_written[id] = '0;
    rec_acked[id] = '0;
    rec_last_ack[id] = -1;
    rec_offer[id] = -1;
    rec_accept_end[id] = -1;
    rec_done[id] = -1;
    rec_desc_seen[id] = 1'b0;
    rec_full_uncertain[id] = 1'b0;
  endfunction

  function automatic void plan_error(input int id, input kind_e kind, input int word,
                                     input logic [1:0] resp);
    rec_err_kind[id] = kind;
    rec_err_word[id] = word;
    rec_err_resp[id] = resp;
  endfunction

  // RING CONFIGURATION AS SOFTWARE HOLDS IT
  longint unsigned cfg_base[NumRings];
  int cfg_log2[NumRings];
  bit cfg_enable[NumRings];
  int cfg_tail[NumRings];  // next slot software will read
  int m_tail[NumRings];  // tail as written to the DMA, which may differ while software errs
  bit ring_lock[NumRings];

  function automatic int slots(input int r);
    return 1 << cfg_log2[r];
  endfunction

  function automatic int pos_mask(input int r);
    return (2 << cfg_log2[r]) - 1;
  endfunction

  function automatic void drive_ring_regs();
    for (int r = 0; r < int'(NumRings); r++) begin
      regs_dma_ring_base[r]   = cfg_base[r];
      regs_dma_ring_log2[r]   = 5'(cfg_log2[r]);
      regs_dma_ring_enable[r] = cfg_enable[r];
      regs_dma_ring_tail[r]   = 17'(cfg_tail[r]);
      m_tail[r]               = cfg_tail[r];
    end
  endfunction

  function automatic void drive_reset_values();
    for (int r = 0; r < int'(NumRings); r++) begin
      regs_dma_ring_base[r]   = '0;
      regs_dma_ring_log2[r]   = 5'd1;
      regs_dma_ring_enable[r] = 1'b0;
      regs_dma_ring_tail[r]   = '0;
      m_tail[r]               = 0;
    end
    regs_dma_ring_clear_error = '0;
  endfunction

  function automatic void setup_ring(input int r, input longint unsigned base, input int log2,
                                     input bit enable);
    cfg_base[r]   = base;
    cfg_log2[r]   = log2;
    cfg_enable[r] = enable;
    cfg_tail[r]   = 0;
  endfunction

  function automatic longint ring_key(input int r, input int slot);
    return (longint'(r) << 32) | longint'(slot);
  endfunction

  function automatic int find_ring(input logic [63:0] addr, output int slot, output int offset);
    longint unsigned span;
    longint unsigned delta;
    slot   = 0;
    offset = 0;
    for (int r = 0; r < int'(NumRings); r++) begin
      span = 64'(SlotBytes) << cfg_log2[r];
      if (addr >= cfg_base[r]) begin
        delta = addr - cfg_base[r];
        if (delta < span) begin
          slot   = int'(delta / SlotBytes);
          offset = int'(delta % SlotBytes);
          return r;
        end
      end
    end
    return -1;
  endfunction

  // RING MODEL
  int m_head[NumRings];
  int m_alloc[NumRings];
  int m_seq_ok[NumRings];
  int m_unrep[NumRings];
  bit m_stopped[NumRings];
  int m_inflight[NumRings][$];
  int m_done[NumRings][$];
  int slot_owner[longint];
  bit err_pending[NumRings];

  int drops_full = 0;
  int drops_disabled = 0;
  int drops_stopped = 0;
  int drops_error = 0;
  int records_written = 0;
  int records_read = 0;
  int records_unread = 0;  // finished, then lost to software by rst_n
  int records_discarded = 0;
  int errors_injected = 0;
  int soft_resets = 0;
  int hard_resets = 0;
  int max_inflight = 0;
  int data_first = 0;  // bursts whose data came before their address
  longint first_take_max = 0;
  int full_pulses = 0;
  int error_pulses = 0;
  int full_lower = 0;
  int full_upper = 0;
  int err_lower = 0;
  int err_upper = 0;
  int full_pending[$];
  longint err_events[$];
  int first_offers[$];

  function automatic int model_drops(input int r);
    int total;
    total = m_unrep[r];
    foreach (m_inflight[r][i]) total += rec_latch[m_inflight[r][i]];
    return total;
  endfunction

  // A ring is full when the next slot to give, less the tail as written, is a whole ring or
  // more. A tail ahead of the head therefore makes a quiet ring full.
  function automatic bit model_full(input int r);
    return ((m_alloc[r] - m_tail[r]) & pos_mask(r)) >= slots(r);
  endfunction

  function automatic int model_status(input int r);
    return (int'(model_full(r)) << 1) | int'(m_stopped[r]);
  endfunction

  // The fate of a record is taken when its first word is accepted. Software changes a
  // ring's tail, enable or stop only while no record of that ring is undecided, so the
  // decision cannot depend on when the DMA takes it.
  function automatic void accept_record(input int id);
    int r;
    r = rec_ring[id];
    rec_accept[id] = cycle;
    foreach (first_offers[i])
    if (first_offers[i] == id && cycle - rec_offer[id] > first_take_max)
      first_take_max = cycle - rec_offer[id];
    if (!cfg_enable[r]) begin
      rec_fate[id] = FATE_DROPPED;
      m_unrep[r]++;
      drops_disabled++;
      full_upper++;
    end else if (m_stopped[r]) begin
      rec_fate[id] = FATE_DROPPED;
      m_unrep[r]++;
      drops_stopped++;
      full_upper++;
    end else if (model_full(r)) begin
      rec_fate[id] = FATE_DROPPED;
      m_unrep[r]++;
      drops_full++;
      full_upper++;
      full_pending.push_back(id);
    end else begin
      rec_fate[id] = FATE_INFLIGHT;
      rec_pos[id] = m_alloc[r];
      rec_latch[id] = m_unrep[r];
      m_unrep[r] = 0;
      m_alloc[r] = (m_alloc[r] + 1) & pos_mask(r);
      m_inflight[r].push_back(id);
      if (m_inflight[r].size() > max_inflight) max_inflight = m_inflight[r].size();
      slot_owner[ring_key(r, rec_pos[id]&(slots(r)-1))] = id;
    end
  endfunction

  // An error stops the ring. The record and every later record of the ring are dropped
  // and their latched counts go back to the ring, so the next descriptor after the clear
  // carries them. Earlier records still in flight finish normally. Records decided as
  // full in the same window may have been seen as stopped by the DMA, so their RING_FULL
  // pulse is not required.
  function automatic void fail_ring(input int r, input int id);
    longint oldest;
    int index;
    m_stopped[r] = 1'b1;
    oldest = rec_accept[id];
    index = 0;
    foreach (m_inflight[r][i]) if (m_inflight[r][i] == id) index = i;
    m_alloc[r] = rec_pos[id];
    while (m_inflight[r].size() > index) begin
      rec_fate[m_inflight[r][index]] = FATE_FAILED;
      m_unrep[r] += rec_latch[m_inflight[r][index]] + 1;
      drops_error++;
      m_inflight[r].delete(index);
    end
    foreach (full_pending[i])
    if (rec_ring[full_pending[i]] == r && rec_accept[full_pending[i]] >= oldest)
      rec_full_uncertain[full_pending[i]] = 1'b1;
  endfunction

  // A soft reset discards a record that is still in flight: the record and every later
  // one of its ring give back their slots and latched counts.
  function automatic void abandon_record(input int id);
    int r;
    int index;
    r = rec_ring[id];
    index = -1;
    foreach (m_inflight[r][i]) if (m_inflight[r][i] == id) index = i;
    if (index < 0) return;
    m_alloc[r] = rec_pos[id];
    while (m_inflight[r].size() > index) begin
      m_unrep[r] += rec_latch[m_inflight[r][index]];
      rec_fate[m_inflight[r][index]] = FATE_DISCARDED;
      records_discarded++;
      m_inflight[r].delete(index);
    end
  endfunction

  function automatic bit write_begun(input int id);
    return rec_written[id] != '0 || rec_desc_seen[id];
  endfunction

  function automatic void complete_record(input int r, input int id);
    int index;
    checks++;
    index = -1;
    foreach (m_inflight[r][i]) if (m_inflight[r][i] == id) index = i;
    if (index != 0 || rec_pos[id] != m_head[r]) begin
      fail($sformatf(
           "ring %0d: descriptor of record %0d (position %0d) returned OKAY with the head at %0d",
           r,
           id,
           rec_pos[id],
           m_head[r]
           ));
    end
    if (index >= 0) m_inflight[r].delete(index);
    if (index == 0) m_head[r] = (m_head[r] + 1) & pos_mask(r);
    m_seq_ok[r]++;
    rec_fate[id] = FATE_DONE;
    rec_done[id] = cycle;
    m_done[r].push_back(id);
    records_written++;
  endfunction

  function automatic logic [127:0] make_desc(input int seq, input int length, input int overruns);
    logic [127:0] desc;
    desc = '0;
    desc[31:0] = 32'(seq);
    desc[47:32] = 16'(length);
    desc[48] = 1'b1;
    desc[95:64] = 32'(overruns);
    return desc;
  endfunction

  // Pulses counted before rst_n are required only if they were due well before it.
  function automatic void close_pulse_epoch(input bit at_end);
    foreach (full_pending[i]) begin
      if (!rec_full_uncertain[full_pending[i]] && rec_accept_end[full_pending[i]] >= 0 &&
          (at_end || rec_accept_end[full_pending[i]] + PulseMargin <= cycle))
        full_lower++;
    end
    full_pending.delete();
    foreach (err_events[i]) if (at_end || err_events[i] + PulseMargin <= cycle) err_lower++;
    err_events.delete();
  endfunction

  // MEMORY SLAVE STATE
  logic [127:0] mem[longint unsigned];
  aw_t aw_q[$];
  wburst_t w_burst_q[$];
  logic [127:0] w_data_q[$];
  bresp_t b_active[$];
  int w_cur_beats = 0;
  longint w_cur_first = 0;
  bit b_presenting = 1'b0;
  int outstanding[NumRings];
  int aw_ring_pending[NumRings];
  logic [127:0] pair_data[MaxBeats];

  int aw_pct = 100;
  int w_pct = 100;
  int b_pct = 100;
  int b_delay_min = 0;
  int b_delay_max = 0;
  int freeze_rate = 0;  // freezes per 100,000 cycles and channel
  int freeze_min = 0;
  int freeze_max = 0;
  int freeze_left[3];
  bit mem_hold = 1'b0;
  int err_rate = 0;  // random error responses per 1,000 bursts

  function automatic void set_memory(input int aw, input int w, input int b, input int dmin,
                                     input int dmax, input int frate, input int fmin,
                                     input int fmax);
    aw_pct = aw;
    w_pct = w;
    b_pct = b;
    b_delay_min = dmin;
    b_delay_max = dmax;
    freeze_rate = frate;
    freeze_min = fmin;
    freeze_max = fmax;
  endfunction

  function automatic logic [127:0] mem_read(input longint unsigned addr);
    if (mem.exists(addr >> 4)) return mem[addr>>4];
    return 'x;
  endfunction

  // SOURCE STATE
  int src_queue[$];
  bit src_active = 1'b0;
  bit src_presenting = 1'b0;
  bit src_pause = 1'b0;
  int src_id = 0;
  int src_word = 0;
  longint src_next_start = 0;
  int src_gap_pct = 0;
  int src_rec_gap_min = 0;
  int src_rec_gap_max = 0;
  longint input_wait = 0;
  longint input_wait_max = 0;

  function automatic void src_present();
    demap_dma_rec_valid = 1'b1;
    demap_dma_rec_word.data = rec_data[src_id][src_word];
    demap_dma_rec_word.last = (src_word == rec_words[src_id] - 1);
    demap_dma_rec_word.ring = RingW'(rec_ring[src_id]);
    demap_dma_rec_word.carrier = CarrierW'(rec_data[src_id][0][31:24]);
    src_presenting = 1'b1;
  endfunction

  // force: start the next record now, ignoring the pause and the record gap
  function automatic void src_step(input bit force_start);
    if (!src_active && src_queue.size() > 0 && !regs_dp_drain && !regs_dp_clear &&
        (force_start || (!src_pause && cycle >= src_next_start && !ring_lock[rec_ring[src_queue[0]]]))) begin
      src_id = src_queue.pop_front();
      fill_record(src_id);
      src_active = 1'b1;
      src_presenting = 1'b0;
      src_word = 0;
      rec_offer[src_id] = cycle;
      if (force_start) first_offers.push_back(src_id);
    end
    if (src_active && !src_presenting) begin
      if (src_word > 0 && !force_start && int'(rnd(100)) < src_gap_pct) begin
        demap_dma_rec_valid = 1'b0;
        demap_dma_rec_word  = rec_word_t'(rnd128());
      end else begin
        src_present();
      end
    end else if (!src_active) begin
      demap_dma_rec_valid = 1'b0;
    end
  endfunction

  always @(negedge clk) begin
    if (!rst_n) demap_dma_rec_valid = 1'b0;
    else src_step(1'b0);
  end

  // MEMORY SLAVE DRIVE
  always @(negedge clk) begin
    if (!rst_n) begin
      m_axi_awready = 1'b0;
      m_axi_wready  = 1'b0;
      m_axi_bvalid  = 1'b0;
    end else begin
      for (int ch = 0; ch < 3; ch++) begin
        if (freeze_left[ch] > 0) freeze_left[ch]--;
        else if (freeze_rate > 0 && int'(rnd(100000)) < freeze_rate)
          freeze_left[ch] = rnd_range(freeze_min, freeze_max);
      end
      m_axi_awready = !mem_hold && freeze_left[0] == 0 && int'(rnd(100)) < aw_pct;
      m_axi_wready  = !mem_hold && freeze_left[1] == 0 && int'(rnd(100)) < w_pct;
      if (!b_presenting) begin
        if (b_active.size() > 0 && b_active[0].ready <= cycle && !mem_hold && freeze_left[2] == 0 &&
            int'(rnd(
                100
            )) < b_pct) begin
          m_axi_bvalid = 1'b1;
          m_axi_bresp  = b_active[0].resp;
          m_axi_bid    = 4'(rnd(16));  // the DMA must ignore bid
          b_presenting = 1'b1;
        end else begin
          m_axi_bvalid = 1'b0;
          m_axi_bresp  = 2'(rnd(4));
          m_axi_bid    = 4'(rnd(16));
        end
      end
    end
  end

  // WRITE DECODE
  function automatic void process_burst(input aw_t aw, input int beats, input longint issue);
    int r;
    int slot;
    int offset;
    int id;
    int nbeats;
    int w0;
    int word;
    int index;
    longint key;
    bresp_t entry;
    logic [127:0] expected;
    nbeats = (beats < int'(aw.len) + 1) ? beats : int'(aw.len) + 1;
    entry.rec = -1;
    entry.kind = KIND_NONE;
    entry.word0 = 0;
    entry.beats = nbeats;
    entry.resp = RespOkay;
    r = find_ring(aw.addr, slot, offset);
    entry.ring = r;
    checks++;
    if (r < 0) begin
      fail($sformatf("write of %0d beats at %h lies outside every ring", nbeats, aw.addr));
    end else begin
      if (aw_ring_pending[r] > 0) aw_ring_pending[r]--;
      if (offset + nbeats * 16 > int'(SlotBytes))
        fail($sformatf("burst at %h of %0d beats runs past the end of its slot", aw.addr, nbeats));
      key = ring_key(r, slot);
      if (!slot_owner.exists(key)) begin
        fail($sformatf(
             "write at %h to slot %0d of ring %0d, which holds no record being written",
             aw.addr,
             slot,
             r
             ));
      end else begin
        id = slot_owner[key];
        entry.rec = id;
        if (rec_fate[id] != FATE_INFLIGHT && rec_fate[id] != FATE_FAILED) begin
          fail($sformatf(
               "write at %h into slot %0d of ring %0d, which holds record %0d not yet read",
               aw.addr,
               slot,
               r,
               id
               ));
          entry.rec = -1;
        end else if (offset == 0) begin
          entry.kind = KIND_DESC;
          checks++;
          if (aw.len != 0)
            fail($sformatf("descriptor burst at %h has %0d beats", aw.addr, aw.len + 1));
          if (rec_fate[id] == FATE_FAILED) begin
            fail($sformatf(
                 "ring %0d: descriptor written for record %0d after the ring stopped on an error",
                 r,
                 id
                 ));
          end else begin
            if (rec_desc_seen[id]) fail($sformatf("second descriptor for record %0d", id));
            rec_desc_seen[id] = 1'b1;
            checks++;
            if (rec_acked[id] != word_mask(rec_words[id]))
              fail($sformatf(
                   "ring %0d: descriptor of record %0d issued before every body write returned OKAY (acknowledged %h)",
                   r,
                   id,
                   rec_acked[id]
                   ));
            else if (rec_last_ack[id] >= issue)
              fail($sformatf(
                   "ring %0d: descriptor of record %0d issued in cycle %0d, last body response in cycle %0d",
                   r,
                   id,
                   issue,
                   rec_last_ack[id]
                   ));
            index = 0;
            foreach (m_inflight[r][i]) if (m_inflight[r][i] == id) index = i;
            rec_seq[id] = m_seq_ok[r] + 1 + index;
            expected = make_desc(rec_seq[id], rec_words[id] * 16, rec_latch[id]);
            checks++;
            if (pair_data[0] !== expected)
              fail($sformatf(
                   "ring %0d record %0d descriptor: got seq %0d len %0d flags %h overruns %0d rsvd %h, expected seq %0d len %0d flags 0001 overruns %0d rsvd 0 (soft resets so far %0d)",
                   r,
                   id,
                   pair_data[0][31:0],
                   pair_data[0][47:32],
                   pair_data[0][63:48],
                   pair_data[0][95:64],
                   pair_data[0][127:96],
                   rec_seq[id],
                   rec_words[id] * 16,
                   rec_latch[id],
                   soft_resets
                   ));
            if (rec_err_kind[id] == KIND_DESC) entry.resp = rec_err_resp[id];
          end
        end else begin
          entry.kind = KIND_BODY;
          w0 = (offset - int'(DescBytes)) / 16;
          entry.word0 = w0;
          for (int b = 0; b < nbeats; b++) begin
            word = w0 + b;
            checks++;
            if (offset < int'(DescBytes) || word >= rec_words[id]) begin
              fail($sformatf(
                   "ring %0d record %0d: write at slot offset %0d lies outside the record of %0d bytes",
                   r,
                   id,
                   offset + 16 * b,
                   rec_words[id] * 16
                   ));
            end else begin
              if (rec_written[id][word])
                fail($sformatf("ring %0d record %0d: word %0d written twice", r, id, word));
              rec_written[id][word] = 1'b1;
              if (pair_data[b] !== rec_data[id][word])
                fail($sformatf(
                     "ring %0d record %0d word %0d: got %h, expected %h",
                     r,
                     id,
                     word,
                     pair_data[b],
                     rec_data[id][word]
                     ));
            end
          end
          if (rec_fate[id] == FATE_INFLIGHT && rec_err_kind[id] == KIND_BODY &&
              rec_err_word[id] >= w0 && rec_err_word[id] < w0 + nbeats)
            entry.resp = rec_err_resp[id];
        end
        if (entry.rec >= 0 && entry.resp == RespOkay && rec_fate[id] == FATE_INFLIGHT &&
            err_rate > 0 && !m_stopped[r] && !err_pending[r] && int'(rnd(
                1000
            )) < err_rate)
          entry.resp = rnd(2) ? RespSlverr : RespDecerr;
        if (entry.resp != RespOkay) begin
          if (err_pending[r] || m_stopped[r] || rec_fate[id] != FATE_INFLIGHT)
            entry.resp = RespOkay;
          else begin
            err_pending[r]   = 1'b1;
            rec_err_kind[id] = KIND_NONE;
          end
        end
      end
      outstanding[r]++;
    end

    // DECERR and SLVERR writes leave memory as it was
    if (entry.resp == RespOkay) for (int b = 0; b < nbeats; b++) mem[(aw.addr>>4)+b] = pair_data[b];
    entry.ready = cycle + rnd_range(b_delay_min, b_delay_max);
    b_active.push_back(entry);
  endfunction

  function automatic void process_response(input bresp_t entry);
    int id;
    int r;
    r  = entry.ring;
    id = entry.rec;
    if (r >= 0) outstanding[r]--;
    if (id < 0) return;
    if (entry.resp != RespOkay) begin
      err_pending[r] = 1'b0;
      errors_injected++;
      err_upper++;
      err_events.push_back(cycle);
      $display("%0d: %s on ring %0d, record %0d (%s)", cycle,
               entry.resp == RespSlverr ? "SLVERR" : "DECERR", r, id,
               entry.kind == KIND_DESC ? "descriptor" : "body");
      if (rec_fate[id] == FATE_INFLIGHT) fail_ring(r, id);
    end else if (entry.kind == KIND_BODY) begin
      for (int b = 0; b < entry.beats; b++)
      if (entry.word0 + b < rec_words[id]) rec_acked[id][entry.word0+b] = 1'b1;
      rec_last_ack[id] = cycle;
    end else if (entry.kind == KIND_DESC) begin
      if (rec_fate[id] == FATE_INFLIGHT) complete_record(r, id);
    end
  endfunction

  // MONITOR
  logic prev_awvalid = 1'b0;
  logic prev_awready = 1'b0;
  logic [63:0] prev_awaddr;
  logic [7:0] prev_awlen;
  logic [12:0] prev_awfields;
  logic prev_wvalid = 1'b0;
  logic prev_wready = 1'b0;
  logic [127:0] prev_wdata;
  logic [15:0] prev_wstrb;
  logic prev_wlast;

  function automatic void check_axi_aw();
    int slot;
    int offset;
    int r;
    checks++;
    if (m_axi_awid != 0 || m_axi_awsize != 3'd4 || m_axi_awburst != 2'b01 ||
        m_axi_awcache != 4'b0011 || m_axi_awprot != 3'd0)
      fail($sformatf(
           "AW fields: id %0d size %0d burst %0d cache %b prot %0d",
           m_axi_awid,
           m_axi_awsize,
           m_axi_awburst,
           m_axi_awcache,
           m_axi_awprot
           ));
    checks++;
    if (m_axi_awlen > 8'd15) fail($sformatf("awlen %0d above 15", m_axi_awlen));
    checks++;
    if (m_axi_awaddr[3:0] != 4'd0) fail($sformatf("awaddr %h not 16-byte aligned", m_axi_awaddr));
    checks++;
    if (int'(m_axi_awaddr[11:0]) + (int'(m_axi_awlen) + 1) * 16 > 4096)
      fail($sformatf(
           "burst at %h of %0d beats crosses a 4 KB boundary", m_axi_awaddr, m_axi_awlen + 1));
    if (regs_dp_drain && dma_regs_idle) fail("address issued while the DMA reports idle");
    r = find_ring(m_axi_awaddr, slot, offset);
    if (r >= 0) aw_ring_pending[r]++;
  endfunction

  function automatic void pair_bursts();
    aw_t aw;
    wburst_t wb;
    while (aw_q.size() > 0 && w_burst_q.size() > 0) begin
      aw = aw_q.pop_front();
      wb = w_burst_q.pop_front();
      checks++;
      if (wb.beats != int'(aw.len) + 1)
        fail($sformatf("burst at %h: wlast after %0d beats, awlen %0d", aw.addr, wb.beats, aw.len));
      for (int b = 0; b < wb.beats; b++) begin
        if (b < int'(MaxBeats)) pair_data[b] = w_data_q.pop_front();
        else void'(w_data_q.pop_front());
      end
      if (wb.first < aw.cycle) data_first++;
      process_burst(aw, wb.beats, (aw.cycle < wb.first) ? aw.cycle : wb.first);
    end
  endfunction

  always @(posedge clk) begin
    aw_t aw;
    wburst_t wb;
    if (!rst_n) begin
      checks++;
      if (m_axi_awvalid || m_axi_wvalid || m_axi_bready || dma_demap_rec_ready)
        fail($sformatf(
             "VALID or READY high in reset: awvalid %b wvalid %b bready %b rec_ready %b",
             m_axi_awvalid,
             m_axi_wvalid,
             m_axi_bready,
             dma_demap_rec_ready
             ));
      if (dma_regs_ring_full || dma_regs_error) fail("event pulse in reset");
    end else begin
      // input words
      if (demap_dma_rec_valid && dma_demap_rec_ready) begin
        checks++;
        if (regs_dp_clear) fail("record word taken during the clear");
        if (src_word == 0) accept_record(src_id);
        if (src_word == rec_words[src_id] - 1) begin
          rec_accept_end[src_id] = cycle;
          src_active = 1'b0;
          src_next_start = cycle + rnd_range(src_rec_gap_min, src_rec_gap_max);
        end else begin
          src_word++;
        end
        src_presenting = 1'b0;
        input_wait = 0;
      end else if (demap_dma_rec_valid) begin
        input_wait++;
        if (input_wait > input_wait_max) input_wait_max = input_wait;
      end

      // AW and W
      if (regs_dp_clear && (m_axi_awvalid || m_axi_wvalid)) fail("write issued during the clear");
      if (m_axi_awvalid && m_axi_awready) begin
        check_axi_aw();
        aw.addr  = m_axi_awaddr;
        aw.len   = m_axi_awlen;
        aw.cycle = cycle;
        aw_q.push_back(aw);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        checks++;
        if (m_axi_wstrb != 16'hFFFF) fail($sformatf("wstrb %h", m_axi_wstrb));
        if (regs_dp_drain && dma_regs_idle) fail("data issued while the DMA reports idle");
        if (w_cur_beats == 0) w_cur_first = cycle;
        w_data_q.push_back(m_axi_wdata);
        w_cur_beats++;
        if (m_axi_wlast || w_cur_beats == int'(MaxBeats)) begin
          if (!m_axi_wlast) fail("16 data beats without wlast");
          wb.beats = w_cur_beats;
          wb.first = w_cur_first;
          w_burst_q.push_back(wb);
          w_cur_beats = 0;
        end
      end
      pair_bursts();

      // B
      if (m_axi_bvalid && m_axi_bready) begin
        process_response(b_active.pop_front());
        b_presenting = 1'b0;
      end

      // events
      if (dma_regs_ring_full) full_pulses++;
      if (dma_regs_error) error_pulses++;

      // stability while stalled
      if (prev_awvalid && !prev_awready) begin
        checks++;
        if (!m_axi_awvalid) fail("awvalid fell before awready");
        else if (m_axi_awaddr != prev_awaddr || m_axi_awlen != prev_awlen ||
                 {m_axi_awid, m_axi_awsize, m_axi_awburst, m_axi_awcache} != prev_awfields)
          fail("AW changed while stalled");
      end
      if (prev_wvalid && !prev_wready) begin
        checks++;
        if (!m_axi_wvalid) fail("wvalid fell before wready");
        else if (m_axi_wdata != prev_wdata || m_axi_wstrb != prev_wstrb || m_axi_wlast != prev_wlast)
          fail("W changed while stalled");
      end
    end
    prev_awvalid = rst_n && m_axi_awvalid;
    prev_awready = m_axi_awready;
    prev_awaddr = m_axi_awaddr;
    prev_awlen = m_axi_awlen;
    prev_awfields = {m_axi_awid, m_axi_awsize, m_axi_awburst, m_axi_awcache};
    prev_wvalid = rst_n && m_axi_wvalid;
    prev_wready = m_axi_wready;
    prev_wdata = m_axi_wdata;
    prev_wstrb = m_axi_wstrb;
    prev_wlast = m_axi_wlast;
    cycle++;
  end

  // HARD RESET OF THE TESTBENCH SIDE
  // rst_n resets the interconnect and memory with the block, so outstanding writes vanish.
  function automatic void reset_tb_state();
    close_pulse_epoch(1'b0);
    if (src_active) begin
      rec_fate[src_id] = FATE_DISCARDED;
      records_discarded++;
    end
    src_active = 1'b0;
    src_presenting = 1'b0;
    for (int r = 0; r < int'(NumRings); r++) begin
      foreach (m_inflight[r][i]) rec_fate[m_inflight[r][i]] = FATE_DISCARDED;
      records_discarded += m_inflight[r].size();
      m_inflight[r].delete();
      records_unread += m_done[r].size();
      m_done[r].delete();
      m_head[r] = 0;
      m_alloc[r] = 0;
      m_seq_ok[r] = 0;
      m_unrep[r] = 0;
      m_stopped[r] = 1'b0;
      err_pending[r] = 1'b0;
      outstanding[r] = 0;
      aw_ring_pending[r] = 0;
      cfg_tail[r] = 0;
      m_tail[r] = 0;
    end
    slot_owner.delete();
    aw_q.delete();
    w_burst_q.delete();
    w_data_q.delete();
    b_active.delete();
    w_cur_beats  = 0;
    b_presenting = 1'b0;
    prev_awvalid = 1'b0;
    prev_wvalid  = 1'b0;
    input_wait   = 0;
  endfunction

  always @(negedge rst_n) begin
    if (cycle > 0) reset_tb_state();
  end

  // SOFTWARE
  function automatic bit ring_quiet(input int r);
    if (m_inflight[r].size() != 0) return 1'b0;
    if (src_active && rec_ring[src_id] == r) return 1'b0;
    if (outstanding[r] != 0 || aw_ring_pending[r] != 0) return 1'b0;
    if (w_cur_beats != 0 || w_burst_q.size() != 0) return 1'b0;
    if (err_pending[r]) return 1'b0;
    if (dma_regs_ring_drops[r] != 32'(model_drops(r))) return 1'b0;
    if (dma_regs_ring_head[r] != 17'(m_head[r])) return 1'b0;
    if (dma_regs_ring_stopped[r] != m_stopped[r]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic wait_quiet(input int r);
    int held;
    int waited;
    held   = 0;
    waited = 0;
    while (held < QuietHold) begin
      @(posedge clk);
      #1;
      if (!rst_n) begin
        held = 0;
        continue;
      end
      if (ring_quiet(r)) held++;
      else held = 0;
      waited++;
      if (waited > QuietTimeout) begin
        fail($sformatf(
             "ring %0d never settled: in flight %0d, outstanding %0d, DUT head %0d drops %0d stopped %0d, model head %0d drops %0d stopped %0d",
             r,
             m_inflight[r].size(),
             outstanding[r],
             dma_regs_ring_head[r],
             dma_regs_ring_drops[r],
             dma_regs_ring_stopped[r],
             m_head[r],
             model_drops(
                 r
             ),
             m_stopped[r]
             ));
        return;
      end
    end
  endtask

  task automatic lock_ring(input int r);
    while (ring_lock[r]) @(posedge clk);
    ring_lock[r] = 1'b1;
  endtask

  task automatic unlock_ring(input int r);
    ring_lock[r] = 1'b0;
  endtask

  task automatic lock_all();
    for (int r = 0; r < int'(NumRings); r++) lock_ring(r);
  endtask

  task automatic unlock_all();
    for (int r = 0; r < int'(NumRings); r++) unlock_ring(r);
  endtask

  function automatic void check_ring_outputs(input int r);
    expect_eq($sformatf("ring %0d head", r), longint'(dma_regs_ring_head[r]), longint'(m_head[r]));
    expect_eq($sformatf("ring %0d drops", r), longint'(dma_regs_ring_drops[r]),
              longint'(model_drops(r)));
    expect_eq($sformatf("ring %0d stopped", r), longint'(dma_regs_ring_stopped[r]),
              longint'(m_stopped[r]));
    expect_eq($sformatf("ring %0d full", r), longint'(dma_regs_ring_full_now[r]),
              longint'(model_full(r)));
  endfunction

  // Software reads a slot the way a driver would, from the memory, then returns it.
  function automatic void read_slot(input int r);
    int id;
    int slot;
    longint unsigned addr;
    logic [127:0] got;
    id = m_done[r].pop_front();
    checks++;
    if (rec_pos[id] != cfg_tail[r])
      fail($sformatf(
           "ring %0d: record %0d finished at position %0d, software expected %0d",
           r,
           id,
           rec_pos[id],
           cfg_tail[r]
           ));
    slot = rec_pos[id] & (slots(r) - 1);
    addr = cfg_base[r] + 64'(slot) * SlotBytes;
    got  = mem_read(addr);
    checks++;
    if (got !== make_desc(rec_seq[id], rec_words[id] * 16, rec_latch[id]))
      fail($sformatf(
           "ring %0d slot %0d: descriptor in memory %h, expected seq %0d len %0d overruns %0d",
           r,
           slot,
           got,
           rec_seq[id],
           rec_words[id] * 16,
           rec_latch[id]
           ));
    for (int w = 0; w < rec_words[id]; w++) begin
      got = mem_read(addr + DescBytes + 16 * w);
      checks++;
      if (got !== rec_data[id][w])
        fail($sformatf(
             "ring %0d slot %0d word %0d: memory %h, expected %h", r, slot, w, got, rec_data[id][w]
             ));
    end
    slot_owner.delete(ring_key(r, slot));
    cfg_tail[r] = (cfg_tail[r] + 1) & pos_mask(r);
    records_read++;
  endfunction

  task automatic settle(input int cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  // caller holds the lock and the ring is quiet
  task automatic consume_locked(input int r, input int count);
    int n;
    n = 0;
    check_ring_outputs(r);
    while (n < count && m_done[r].size() > 0) begin
      read_slot(r);
      n++;
    end
    @(negedge clk);
    regs_dma_ring_tail[r] = 17'(cfg_tail[r]);
    m_tail[r] = cfg_tail[r];
    settle(4);
  endtask

  // Software writes a tail of its choosing, with records of the ring still in flight. Only a
  // record whose fate is undecided is waited for.
  task automatic write_tail_locked(input int r, input int tail);
    while (src_active && rec_ring[src_id] == r) @(posedge clk);
    @(negedge clk);
    regs_dma_ring_tail[r] = 17'(tail);
    m_tail[r] = tail & pos_mask(r);
    settle(4);
    expect_eq($sformatf("ring %0d RING_STATUS with tail %0d", r, tail), longint'({
              dma_regs_ring_full_now[r], dma_regs_ring_stopped[r]}), longint'(model_status(r)));
  endtask

  task automatic clear_error_locked(input int r);
    int waited;
    @(negedge clk);
    regs_dma_ring_clear_error[r] = 1'b1;
    m_stopped[r] = 1'b0;
    @(negedge clk);
    regs_dma_ring_clear_error[r] = 1'b0;
    waited = 0;
    while (dma_regs_ring_stopped[r] && waited < 64) begin
      @(posedge clk);
      #1;
      waited++;
    end
    checks++;
    if (dma_regs_ring_stopped[r])
      fail($sformatf("ring %0d still stopped 64 cycles after the clear", r));
    settle(2);
  endtask

  task automatic set_enable_locked(input int r, input bit enable);
    @(negedge clk);
    cfg_enable[r] = enable;
    regs_dma_ring_enable[r] = enable;
    settle(4);
  endtask

  // RING AGENTS
  // One process per ring runs software's requests on that ring. Tests post a request and
  // wait for it, so that the long sequences are compiled once per ring, not at every call.
  typedef enum int {
    OP_SETTLE,
    OP_CONSUME,
    OP_CLEAR,
    OP_ENABLE,
    OP_DISABLE,
    OP_FINISH,
    OP_RANDOM,
    OP_TAIL
  } ring_op_e;

  ring_op_e op_kind[NumRings];
  int op_arg[NumRings];
  bit op_req[NumRings];

  task automatic ring_op(input int r, input ring_op_e kind, input int arg);
    while (op_req[r]) @(posedge clk);
    op_kind[r] = kind;
    op_arg[r]  = arg;
    op_req[r]  = 1'b1;
    while (op_req[r]) @(posedge clk);
    #1;
  endtask

  task automatic run_ring_op(input int r);
    int action;
    lock_ring(r);
    if (op_kind[r] != OP_TAIL) wait_quiet(r);
    case (op_kind[r])
      OP_SETTLE: check_ring_outputs(r);
      OP_CONSUME: consume_locked(r, op_arg[r]);
      OP_CLEAR: begin
        check_ring_outputs(r);
        clear_error_locked(r);
      end
      OP_TAIL: write_tail_locked(r, op_arg[r]);
      OP_ENABLE: set_enable_locked(r, 1'b1);
      OP_DISABLE: set_enable_locked(r, 1'b0);
      OP_FINISH: begin
        if (m_stopped[r]) begin
          clear_error_locked(r);
          wait_quiet(r);
        end
        consume_locked(r, 1 << 20);
        wait_quiet(r);
        check_ring_outputs(r);
      end
      OP_RANDOM: begin
        action = int'(rnd(100));
        if (m_stopped[r] && action < 60) begin
          check_ring_outputs(r);
          clear_error_locked(r);
        end else if (action < 3) begin
          set_enable_locked(r, !cfg_enable[r]);
        end else if (!cfg_enable[r] && action < 40) begin
          set_enable_locked(r, 1'b1);
        end else begin
          consume_locked(r, int'(rnd(slots(r) + 2)));
        end
      end
      default: ;
    endcase
    unlock_ring(r);
  endtask

  for (genvar g = 0; g < NumRings; g++) begin : g_ring_agent
    initial begin
      op_req[g] = 1'b0;
      forever begin
        @(posedge clk);
        #1;
        if (op_req[g]) begin
          run_ring_op(g);
          op_req[g] = 1'b0;
        end
      end
    end
  end

  task automatic consume(input int r, input int count);
    ring_op(r, OP_CONSUME, count);
  endtask

  task automatic clear_error(input int r);
    ring_op(r, OP_CLEAR, 0);
  endtask

  task automatic write_tail(input int r, input int tail);
    ring_op(r, OP_TAIL, tail);
  endtask

  task automatic set_enable(input int r, input bit enable);
    ring_op(r, enable ? OP_ENABLE : OP_DISABLE, 0);
  endtask

  task automatic wait_source_idle();
    while (src_queue.size() > 0 || src_active) @(posedge clk);
    #1;
  endtask

  task automatic settle_all();
    wait_source_idle();
    for (int r = 0; r < int'(NumRings); r++) ring_op(r, OP_SETTLE, 0);
  endtask

  task automatic consume_all();
    wait_source_idle();
    for (int r = 0; r < int'(NumRings); r++) ring_op(r, OP_CONSUME, 1 << 20);
  endtask

  // RESETS
  // Release the reset after a clock edge and offer a record in the first cycle after it.
  // The ring registers take their programmed values at the release, as a register block
  // would hold them, so that the first record has somewhere to go.
  task automatic release_reset(input bit offer);
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    drive_ring_regs();
    @(negedge clk);
    if (offer) src_step(1'b1);
    @(posedge clk);
    #1;
    for (int r = 0; r < int'(NumRings); r++) begin
      expect_eq($sformatf("ring %0d head after rst_n", r), longint'(dma_regs_ring_head[r]), 0);
      expect_eq($sformatf("ring %0d drops after rst_n", r), longint'(dma_regs_ring_drops[r]), 0);
      expect_eq($sformatf("ring %0d stopped after rst_n", r), longint'(dma_regs_ring_stopped[r]),
                0);
    end
  endtask

  // caller holds every ring lock
  task automatic hard_reset(input int cycles_low, input bit offer);
    @(posedge clk);
    #2;
    hard_resets++;
    $display(
        "%0d: rst_n asserted (in flight %0d, outstanding bursts %0d, source word %0d)", cycle,
        m_inflight[0].size() + m_inflight[1].size() + m_inflight[2].size() + m_inflight[3].size(),
        b_active.size() + aw_q.size(), src_active ? src_word : -1);
    rst_n = 1'b0;
    regs_dp_drain = 1'b0;
    regs_dp_clear = 1'b0;
    drive_reset_values();
    repeat (cycles_low) @(posedge clk);
    release_reset(offer);
  endtask

  // caller holds every ring lock
  task automatic soft_reset(input string why, input bit offer);
    int waited;
    int hold;
    logic [NumRings-1:0][16:0] head_before;
    logic [NumRings-1:0][31:0] drops_before;
    logic [NumRings-1:0] stopped_before;
    longint oldest;
    int candidates;
    int excess;
    @(negedge clk);
    regs_dp_drain = 1'b1;
    soft_resets++;
    $display("%0d: soft reset, %s", cycle, why);

    // Records taken after this point may still be undecided in the DMA when it is idle.
    oldest = cycle - PulseMargin;
    for (int r = 0; r < int'(NumRings); r++)
      foreach (m_inflight[r][i])
        if (rec_accept[m_inflight[r][i]] < oldest) oldest = rec_accept[m_inflight[r][i]];
    waited = 0;
    do begin
      @(posedge clk);
      #1;
      waited++;
    end while (!dma_regs_idle && waited < QuietTimeout);
    checks++;
    if (!dma_regs_idle) fail("no idle during the soft reset");
    // A record whose writes have begun must be finished. One not yet begun on the bus
    // is discarded with the datapath, and its slot goes to the next record.
    for (int r = 0; r < int'(NumRings); r++) begin
      foreach (m_inflight[r][i]) begin
        checks++;
        if (write_begun(m_inflight[r][i]))
          fail($sformatf(
               "idle while record %0d of ring %0d, already being written, is unfinished%s",
               m_inflight[r][i],
               r,
               (src_active && src_id == m_inflight[r][i]) ? $sformatf(
                   " (taken up to word %0d)", src_word
               ) : ""
               ));
      end
      if (m_inflight[r].size() > 0) begin
        $display("%0d: ring %0d: %0d records not begun are discarded, first %0d at position %0d",
                 cycle, r, m_inflight[r].size(), m_inflight[r][0], rec_pos[m_inflight[r][0]]);
        abandon_record(m_inflight[r][0]);
      end
    end
    checks++;
    if (aw_q.size() != 0 || w_burst_q.size() != 0 || w_cur_beats != 0 || b_active.size() != 0)
      fail($sformatf(
           "idle with writes outstanding: %0d addresses, %0d data bursts, %0d responses",
           aw_q.size(),
           w_burst_q.size(),
           b_active.size()
           ));
    hold = rnd_range(1, 20);
    repeat (hold) begin
      @(posedge clk);
      #1;
      checks++;
      if (!dma_regs_idle) fail("idle fell before the clear");
    end
    head_before = dma_regs_ring_head;
    drops_before = dma_regs_ring_drops;
    stopped_before = dma_regs_ring_stopped;

    // A record offered and never taken, or left half taken before any write of it, is
    // discarded here as the clear would discard it in the demapper.
    @(negedge clk);
    if (src_active) begin
      if (src_word == 0) begin
        rec_fate[src_id] = FATE_DISCARDED;
        records_discarded++;
      end
      src_active = 1'b0;
      src_presenting = 1'b0;
      demap_dma_rec_valid = 1'b0;
    end
    regs_dp_clear = 1'b1;
    repeat (2) @(negedge clk);
    regs_dp_clear = 1'b0;
    // Heads, tails, counts, the stop (a register) and the ring sequence are kept. The
    // sequence must run on with the head, because software polls it in the next slot.
    @(posedge clk);
    #1;

    // Dropped records that were still undecided in the DMA may be discarded uncounted.
    for (int r = 0; r < int'(NumRings); r++) begin
      candidates = 0;
      for (
          int id = num_records - 1;
          id >= 0 && (rec_accept[id] >= oldest || rec_accept[id] < 0);
          id--
      )
      if (rec_ring[id] == r && rec_fate[id] == FATE_DROPPED) begin
        candidates++;
        rec_full_uncertain[id] = 1'b1;
      end
      excess = model_drops(r) - int'(dma_regs_ring_drops[r]);
      checks++;
      if (excess < 0 || excess > candidates) begin
        fail($sformatf(
             "ring %0d drops after the soft reset: got %0d, expected %0d less at most %0d discarded",
             r,
             dma_regs_ring_drops[r],
             model_drops(
                 r
             ),
             candidates
             ));
      end else if (excess > 0) begin
        $display("%0d: ring %0d: %0d dropped records discarded uncounted by the soft reset", cycle,
                 r, excess);
        m_unrep[r] -= excess;
      end
    end
    for (int r = 0; r < int'(NumRings); r++) begin
      expect_eq($sformatf("ring %0d head kept", r), longint'(dma_regs_ring_head[r]),
                longint'(head_before[r]));
      expect_eq($sformatf("ring %0d drops kept", r), longint'(dma_regs_ring_drops[r]),
                longint'(drops_before[r]));
      expect_eq($sformatf("ring %0d stop kept", r), longint'(dma_regs_ring_stopped[r]),
                longint'(stopped_before[r]));
    end
    @(negedge clk);
    regs_dp_drain = 1'b0;
    if (offer) src_step(1'b1);
  endtask

  // RESET AGENT
  typedef enum int {
    RESET_RELEASE,
    RESET_SOFT,
    RESET_HARD,
    RESET_SOFT_CUT
  } reset_op_e;

  reset_op_e reset_kind;
  string reset_why;
  bit reset_offer;
  int reset_arg;
  bit reset_req = 1'b0;

  // RESET_SOFT_CUT starts a soft reset and asserts rst_n reset_arg cycles into the drain.
  task automatic reset_op(input reset_op_e kind, input string why, input bit offer, input int arg);
    while (reset_req) @(posedge clk);
    reset_kind  = kind;
    reset_why   = why;
    reset_offer = offer;
    reset_arg   = arg;
    reset_req   = 1'b1;
    while (reset_req) @(posedge clk);
    #1;
  endtask

  initial
    forever begin
      @(posedge clk);
      #1;
      if (reset_req) begin
        if (reset_kind == RESET_RELEASE) begin
          release_reset(reset_offer);
        end else begin
          lock_all();
          case (reset_kind)
            RESET_SOFT: soft_reset(reset_why, reset_offer);
            RESET_HARD: hard_reset(reset_arg, reset_offer);
            RESET_SOFT_CUT: begin
              @(negedge clk);
              regs_dp_drain = 1'b1;
              soft_resets++;
              $display("%0d: soft reset, %s", cycle, reset_why);
              settle(reset_arg);
              hard_reset(4, reset_offer);
            end
            default: ;
          endcase
          unlock_all();
        end
        reset_req = 1'b0;
      end
    end

  // FINAL CHECKS
  task automatic finish_test(input string summary);
    int unresolved;
    err_rate  = 0;
    src_pause = 1'b0;
    wait_source_idle();
    for (int r = 0; r < int'(NumRings); r++) ring_op(r, OP_FINISH, 0);
    settle(PulseMargin);
    unresolved = 0;
    for (int id = 0; id < num_records; id++) if (rec_fate[id] == FATE_INFLIGHT) unresolved++;
    expect_eq("records still in flight", unresolved, 0);
    expect_eq("records left in the source", src_queue.size(), 0);
    checks++;
    if (aw_q.size() != 0 || w_burst_q.size() != 0 || w_cur_beats != 0 || b_active.size() != 0)
      fail($sformatf(
           "writes left over: %0d addresses, %0d data bursts, %0d beats, %0d responses",
           aw_q.size(),
           w_burst_q.size(),
           w_cur_beats,
           b_active.size()
           ));
    foreach (first_offers[i]) begin
      checks++;
      if (rec_fate[first_offers[i]] == FATE_NONE || rec_fate[first_offers[i]] == FATE_DISCARDED) begin
        fail($sformatf(
             "record %0d offered in the first cycle after a reset was never taken", first_offers[i]
             ));
      end
    end
    close_pulse_epoch(1'b1);
    checks++;
    if (full_pulses < full_lower || full_pulses > full_upper)
      fail($sformatf(
           "%0d RING_FULL pulses, expected %0d to %0d", full_pulses, full_lower, full_upper));
    checks++;
    if (error_pulses < err_lower || error_pulses > err_upper)
      fail($sformatf("%0d DMA_ERROR pulses, expected %0d to %0d", error_pulses, err_lower, err_upper
           ));
    expect_eq("records read by software", records_read + records_unread, records_written);

    $display(
        "records %0d: written %0d, dropped full %0d disabled %0d stopped %0d error %0d, discarded by resets %0d",
        num_records, records_written, drops_full, drops_disabled, drops_stopped, drops_error,
        records_discarded);
    $display(
        "errors injected %0d, soft resets %0d, rst_n %0d, first-cycle offers %0d, longest input wait %0d cycles",
        errors_injected, soft_resets, hard_resets, first_offers.size(), input_wait_max);
    $display(
        "most records in flight on one ring %0d, bursts with data before address %0d, first-cycle record taken after at most %0d cycles",
        max_inflight, data_first, first_take_max);
    if (summary != "") $display("%s", summary);
    if (checks == 0) $fatal(1, "no checks made");
    if (errors != 0) $fatal(1, "%0d mismatches in %0d checks", errors, checks);
    $display("TEST PASSED %s: %0d checks, %0d records written", test_name, checks, records_written);
    $finish;
  endtask

  // TEST: BASIC
  task automatic test_basic();
    int id;
    setup_ring(0, 64'h0000_0000_4000_0000, 3, 1'b1);
    setup_ring(1, 64'h0000_0001_0000_0000, 2, 1'b1);
    setup_ring(2, 64'h0000_0000_4010_0000, 5, 1'b1);
    setup_ring(3, 64'hFFFF_FFF0_0000_0000, 16, 1'b1);
    set_memory(100, 100, 100, 2, 10, 0, 0, 0);
    id = add_record(0, 3, int'(MinWords));
    reset_op(RESET_RELEASE, "", 1'b1, 0);

    // one record at a time, every length on every ring
    for (int words = int'(MinWords); words <= int'(MaxWords); words++) begin
      for (int r = 0; r < int'(NumRings); r++) begin
        id = add_record(r, int'(rnd(NumCarriers)), words);
        wait_source_idle();
        ring_op(r, OP_SETTLE, 0);
        checks++;
        if (rec_fate[id] != FATE_DONE)
          fail($sformatf("record %0d (%0d words, ring %0d) not written", id, words, r));
        if (m_done[r].size() >= slots(r) / 2) consume(r, slots(r));
      end
    end
    consume_all();

    // streaming with gaps and a slower memory, software keeping up
    set_memory(60, 50, 70, 5, 60, 0, 0, 0);
    src_gap_pct = 20;
    src_rec_gap_min = 0;
    src_rec_gap_max = 40;
    for (int i = 0; i < 240; i++) begin
      id = add_record(int'(rnd(NumRings)), int'(rnd(NumCarriers)),
                      rnd_range(int'(MinWords), int'(MaxWords)));
      if (i % 8 == 7) begin
        wait_source_idle();
        for (int r = 0; r < int'(NumRings); r++) consume(r, 1 << 20);
      end
    end
  endtask

  // TEST: FULL RING
  task automatic test_full();
    int id;
    int first;
    int full_before;
    setup_ring(0, 64'h0000_0000_1000_0000, 2, 1'b1);
    setup_ring(1, 64'h0000_0000_1000_4000, 1, 1'b1);
    setup_ring(2, 64'h0000_0003_0000_0000, 3, 1'b1);
    setup_ring(3, 64'h0000_0000_2000_0000, 2, 1'b0);
    set_memory(100, 100, 100, 2, 8, 0, 0, 0);
    id = add_record(1, 0, 6);
    reset_op(RESET_RELEASE, "", 1'b1, 0);
    consume_all();

    // ten records into four free slots
    full_before = full_pulses;
    for (int i = 0; i < 10; i++) id = add_record(0, 1, rnd_range(int'(MinWords), int'(MaxWords)));
    settle_all();
    settle(PulseMargin);
    expect_eq("ring 0 drops after filling", dma_regs_ring_drops[0], 6);
    expect_eq("ring 0 head after filling", dma_regs_ring_head[0], 4);
    expect_eq("ring 0 full flag", dma_regs_ring_full_now[0], 1);
    expect_eq("RING_FULL pulses for six drops", full_pulses - full_before, 6);

    // one slot freed, three records: one written with the count, two dropped
    consume(0, 1);
    first = add_record(0, 1, int'(MaxWords));
    id = add_record(0, 1, 5);
    id = add_record(0, 1, 7);
    settle_all();
    expect_eq("first record after the freed slot written", rec_fate[first], FATE_DONE);
    expect_eq("its overrun count", rec_latch[first], 6);
    expect_eq("ring 0 drops after refill", dma_regs_ring_drops[0], 2);
    consume(0, 1 << 20);
    first = add_record(0, 1, 9);
    id = add_record(0, 1, 10);
    settle_all();
    expect_eq("overruns carried into the next descriptor", rec_latch[first], 2);
    expect_eq("the record after it reports none", rec_latch[id], 0);
    consume_all();

    // a ring filling while its writes are still in flight
    set_memory(40, 40, 40, 150, 400, 0, 0, 0);
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 7; i++) begin
        id = add_record(1, 2, rnd_range(int'(MinWords), int'(MaxWords)));
        id = add_record(2, 3, rnd_range(int'(MinWords), int'(MaxWords)));
      end
      settle_all();
      consume(1, rnd_range(1, 2));
      consume(2, rnd_range(2, 8));
    end
    consume_all();

    // the two-slot ring wrapping its head many times, one slot freed at a time
    set_memory(80, 80, 80, 5, 40, 0, 0, 0);
    src_gap_pct = 10;
    src_rec_gap_max = 300;
    for (int i = 0; i < 80; i++) begin
      id = add_record(1, 4, rnd_range(int'(MinWords), int'(MaxWords)));
      if (rnd(3) == 0) consume(1, 1);
    end
    consume_all();

    // a disabled ring counts its records, and the first record after enabling reports them
    full_before = full_pulses;
    for (int i = 0; i < 3; i++) id = add_record(3, 5, int'(MinWords));
    settle_all();
    expect_eq("disabled ring drops", dma_regs_ring_drops[3], 3);
    expect_eq("disabled ring head", dma_regs_ring_head[3], 0);
    set_enable(3, 1'b1);
    first = add_record(3, 5, 12);
    settle_all();
    expect_eq("record after enabling written", rec_fate[first], FATE_DONE);
    expect_eq("record after enabling reports the disabled drops", rec_latch[first], 3);

    // exactly full without a drop, then one more
    consume_all();
    src_gap_pct = 0;
    src_rec_gap_max = 0;
    for (int i = 0; i < 8; i++) id = add_record(2, 6, int'(MaxWords));
    settle_all();
    expect_eq("ring 2 full with eight records", dma_regs_ring_full_now[2], 1);
    expect_eq("ring 2 drops with eight records", dma_regs_ring_drops[2], 0);
    id = add_record(2, 6, int'(MinWords));
    settle_all();
    expect_eq("ninth record dropped", rec_fate[id], FATE_DROPPED);
    expect_eq("ring 2 drops", dma_regs_ring_drops[2], 1);
  endtask

  // TEST: ERROR RESPONSES
  task automatic test_error();
    int id;
    int target;
    int reuse;
    int failed_pos;
    int others[$];
    int stopped_recs[$];
    longint start;
    setup_ring(0, 64'h0000_0000_8000_0000, 3, 1'b1);
    setup_ring(1, 64'h0000_0002_0000_0000, 3, 1'b1);
    setup_ring(2, 64'h0000_0000_8010_0000, 3, 1'b1);
    setup_ring(3, 64'h0000_0000_9000_0000, 4, 1'b1);
    set_memory(70, 70, 70, 5, 60, 0, 0, 0);
    src_gap_pct = 10;
    src_rec_gap_max = 20;
    id = add_record(2, 0, 8);
    reset_op(RESET_RELEASE, "", 1'b1, 0);
    consume_all();

    // SLVERR on the second body burst of a long record
    for (int r = 0; r < int'(NumRings); r++) id = add_record(r, 1, 10);
    id = add_record(0, 1, 20);
    target = add_record(0, 2, int'(MaxWords));
    plan_error(target, KIND_BODY, 20, RespSlverr);
    for (int i = 0; i < 6; i++) begin
      stopped_recs.push_back(add_record(0, 2, rnd_range(int'(MinWords), int'(MaxWords))));
      others.push_back(add_record(1, 3, rnd_range(int'(MinWords), int'(MaxWords))));
      others.push_back(add_record(2 + i % 2, 4, rnd_range(int'(MinWords), int'(MaxWords))));
    end
    wait_source_idle();
    settle(20000);

    // no clear yet: the other rings must have finished everything
    expect_eq("record with the body error", rec_fate[target], FATE_FAILED);
    foreach (others[i])
      expect_eq($sformatf("record %0d on another ring", others[i]), rec_fate[others[i]], FATE_DONE);
    foreach (stopped_recs[i]) begin
      checks++;
      if (rec_fate[stopped_recs[i]] != FATE_DROPPED && rec_fate[stopped_recs[i]] != FATE_FAILED)
        fail($sformatf("record %0d on the stopped ring not dropped", stopped_recs[i]));
    end
    ring_op(0, OP_SETTLE, 0);
    expect_eq("ring 0 stopped", dma_regs_ring_stopped[0], 1);
    expect_eq("ring 0 drops: failed record and six more", dma_regs_ring_drops[0], 7);
    expect_eq("ring 0 head at the failed slot", dma_regs_ring_head[0], 2);
    for (int r = 1; r < int'(NumRings); r++) consume(r, 1 << 20);
    settle_all();

    // a stopped ring takes its records with the memory frozen
    mem_hold = 1'b1;
    src_gap_pct = 0;
    src_rec_gap_max = 0;
    start = cycle;
    for (int i = 0; i < 4; i++) id = add_record(0, 5, int'(MaxWords));
    wait_source_idle();
    checks++;
    if (cycle - start > 4 * MaxWords + 400)
      fail($sformatf(
           "four records for the stopped ring took %0d cycles with the memory frozen", cycle - start
           ));
    ring_op(0, OP_SETTLE, 0);
    expect_eq("ring 0 drops with the memory frozen", dma_regs_ring_drops[0], 11);
    mem_hold = 1'b0;

    // clear, then the failed slot is reused and carries the count
    clear_error(0);
    reuse = add_record(0, 6, 13);
    settle_all();
    expect_eq("record after the clear written", rec_fate[reuse], FATE_DONE);
    expect_eq("record after the clear reuses the failed slot", rec_pos[reuse], 2);
    expect_eq("record after the clear carries the count", rec_latch[reuse], 11);
    expect_eq("sequence of the reused slot", rec_seq[reuse], 3);
    consume(0, 1 << 20);
    checks++;
    if (mem_read(cfg_base[0] + 2 * SlotBytes) !== make_desc(3, 13 * 16, 11))
      fail("descriptor of the reused slot not found in memory");

    // DECERR on a descriptor
    src_gap_pct = 10;
    src_rec_gap_max = 30;
    id = add_record(1, 7, 6);
    target = add_record(1, 7, 17);
    plan_error(target, KIND_DESC, 0, RespDecerr);
    for (int i = 0; i < 3; i++) begin
      id = add_record(1, 7, rnd_range(int'(MinWords), int'(MaxWords)));
      id = add_record(3, 8, rnd_range(int'(MinWords), int'(MaxWords)));
    end
    settle_all();
    expect_eq("record with the descriptor error", rec_fate[target], FATE_FAILED);
    expect_eq("ring 1 stopped", dma_regs_ring_stopped[1], 1);
    expect_eq("ring 1 drops", dma_regs_ring_drops[1], 4);
    failed_pos = rec_pos[target];
    clear_error(1);
    reuse = add_record(1, 7, int'(MaxWords));
    settle_all();
    expect_eq("record after the descriptor error reuses its slot", rec_pos[reuse], failed_pos);
    expect_eq("and carries the count", rec_latch[reuse], 4);
    consume_all();

    // descriptor error while the next record of the ring is already in flight
    set_memory(90, 90, 90, 150, 300, 0, 0, 0);
    src_gap_pct = 0;
    src_rec_gap_max = 0;
    target = add_record(3, 9, int'(MaxWords));
    plan_error(target, KIND_DESC, 0, RespSlverr);
    id = add_record(3, 9, int'(MaxWords));
    id = add_record(3, 9, 8);
    id = add_record(2, 10, 8);
    settle_all();
    expect_eq("ring 3 stopped", dma_regs_ring_stopped[3], 1);
    expect_eq("ring 3 drops: failed record and both behind it", dma_regs_ring_drops[3], 3);
    failed_pos = rec_pos[target];
    clear_error(3);
    reuse = add_record(3, 9, 5);
    settle_all();
    expect_eq("ring 3 slot reused", rec_pos[reuse], failed_pos);
    expect_eq("ring 3 count carried", rec_latch[reuse], 3);
    consume_all();

    // DECERR on the first body beat of a short record, and SLVERR on the last beat of a long one
    set_memory(70, 70, 70, 5, 60, 0, 0, 0);
    target = add_record(2, 11, int'(MinWords));
    plan_error(target, KIND_BODY, 0, RespDecerr);
    id = add_record(2, 11, 6);
    settle_all();
    expect_eq("ring 2 drops after the first-beat error", dma_regs_ring_drops[2], 2);
    clear_error(2);
    reuse = add_record(2, 11, 9);
    settle_all();
    expect_eq("ring 2 count carried", rec_latch[reuse], 2);
    target = add_record(2, 12, int'(MaxWords));
    plan_error(target, KIND_BODY, int'(MaxWords) - 1, RespSlverr);
    settle_all();
    expect_eq("record with the last-beat error", rec_fate[target], FATE_FAILED);
    clear_error(2);
    reuse = add_record(2, 12, int'(MaxWords));
    settle_all();
    expect_eq("ring 2 count after the last-beat error", rec_latch[reuse], 1);
  endtask

  // TEST: BACKPRESSURE AND THROUGHPUT
  task automatic test_backpressure();
    int id;
    int batch[$];
    longint start;
    longint last_done;
    longint worst;
    for (int r = 0; r < int'(NumRings); r++)
      setup_ring(r, 64'h0000_0000_5000_0000 + 64'(r) * 64'h0010_0000, 6, 1'b1);
    set_memory(30, 40, 50, 20, 400, 20, 500, 3000);
    id = add_record(0, 0, int'(MaxWords));
    reset_op(RESET_RELEASE, "", 1'b1, 0);
    worst = 0;
    for (int b = 0; b < 4; b++) begin
      consume_all();
      settle(1000);
      batch.delete();
      src_pause = 1'b1;
      for (int c = 0; c < int'(NumCarriers); c++)
      batch.push_back(add_record(c % 4, c, int'(MaxWords)));
      start = cycle;
      src_pause = 1'b0;

      // the third batch meets a long stall on each channel in turn
      if (b == 2) begin
        settle(300);
        freeze_left[2] = 20000;
        settle(21000);
        freeze_left[0] = 10000;
        settle(11000);
        freeze_left[1] = 10000;
      end
      wait_source_idle();
      settle_all();
      last_done = start;
      foreach (batch[i]) begin
        expect_eq($sformatf("batch %0d record %0d", b, batch[i]), rec_fate[batch[i]], FATE_DONE);
        if (rec_done[batch[i]] > last_done) last_done = rec_done[batch[i]];
      end
      $display("batch %0d: 35 records of 416 bytes in %0d cycles", b, last_done - start);
      if (last_done - start > worst) worst = last_done - start;
      checks++;
      if (last_done - start > longint'(NumCarriers) * RecordPeriod)
        fail($sformatf(
             "batch %0d took %0d cycles, more than %0d",
             b,
             last_done - start,
             longint'(NumCarriers) * RecordPeriod
             ));
    end

    // random records with random stalls, software lagging
    set_memory(25, 25, 30, 10, 600, 30, 200, 2000);
    src_gap_pct = 5;
    src_rec_gap_max = 100;
    for (int i = 0; i < 200; i++) begin
      id = add_record(int'(rnd(NumRings)), int'(rnd(NumCarriers)),
                      rnd_range(int'(MinWords), int'(MaxWords)));
      if (i % 25 == 24) consume_all();
    end
    test_summary = $sformatf("slowest batch %0d cycles, budget %0d", worst,
                             longint'(NumCarriers) * RecordPeriod);
  endtask

  // TEST: RESETS
  task automatic wait_for(input string what, input int id, input int which);
    int waited;
    waited = 0;
    forever begin
      @(posedge clk);
      #1;
      waited++;
      if (waited > QuietTimeout) begin
        fail($sformatf("waiting for %s never happened", what));
        return;
      end
      case (which)
        0: if (rec_acked[id] != '0 && !rec_desc_seen[id]) return;
        1: if (src_active && src_id == id && src_word >= 10) return;
        2: if (aw_q.size() + b_active.size() > 0 && w_cur_beats > 0) return;
        3: if (src_active && src_id == id && src_word >= 5 && b_active.size() > 0) return;
        default: return;
      endcase
    end
  endtask

  task automatic test_reset();
    int id;
    int target;
    int next;
    int failed_pos;
    setup_ring(0, 64'h0000_0000_6000_0000, 3, 1'b1);
    setup_ring(1, 64'h0000_0000_6010_0000, 1, 1'b1);
    setup_ring(2, 64'h0000_0004_0000_0000, 2, 1'b1);
    setup_ring(3, 64'h0000_0000_7000_0000, 4, 1'b0);
    set_memory(60, 60, 60, 60, 150, 0, 0, 0);
    id = add_record(0, 0, int'(MinWords));
    reset_op(RESET_RELEASE, "", 1'b1, 0);
    consume_all();

    // drops on ring 1 that must survive the soft resets
    for (int i = 0; i < 4; i++) id = add_record(1, 1, 5);
    id = add_record(3, 2, 5);
    settle_all();
    expect_eq("ring 1 drops before the resets", dma_regs_ring_drops[1], 2);
    expect_eq("ring 3 drops before the resets", dma_regs_ring_drops[3], 1);

    // soft reset between the bursts of one record
    target = add_record(0, 3, int'(MaxWords));
    wait_for("first body response", target, 0);
    src_pause = 1'b1;
    next = add_record(0, 3, 7);
    reset_op(RESET_SOFT, "between the bursts of one record", 1'b1, 0);
    src_pause = 1'b0;
    expect_eq("record cut between its bursts finished", rec_fate[target], FATE_DONE);
    settle_all();
    expect_eq("first record after the soft reset written", rec_fate[next], FATE_DONE);
    expect_eq("it takes the next slot", rec_pos[next], (rec_pos[target] + 1) & pos_mask(0));
    expect_eq("its sequence runs on", rec_seq[next], rec_seq[target] + 1);
    expect_eq("ring 1 drops kept", dma_regs_ring_drops[1], 2);
    consume_all();

    // soft reset in the middle of the input of a record
    src_gap_pct = 30;
    target = add_record(0, 4, int'(MaxWords));
    wait_for("word 10 of the record", target, 1);
    src_pause = 1'b1;
    next = add_record(1, 4, 8);
    reset_op(RESET_SOFT, "in the middle of a record body", 1'b1, 0);
    src_pause = 1'b0;
    checks++;
    if (rec_fate[target] != FATE_DONE && !(rec_fate[target] == FATE_DISCARDED && !write_begun(
            target
        )))
      fail($sformatf(
           "record %0d cut in the body neither finished nor discarded before its writes", target));
    $display("record cut in the body: %s",
             rec_fate[target] == FATE_DONE ? "finished" : "discarded, slot reused");
    settle_all();
    expect_eq("ring 1 record after the soft reset written", rec_fate[next], FATE_DONE);
    expect_eq("and reports the kept drops", rec_latch[next], 2);
    consume_all();

    // soft reset with a stopped ring, then the clear and the reused slot
    src_gap_pct = 0;
    target = add_record(2, 5, 20);
    plan_error(target, KIND_DESC, 0, RespSlverr);
    id = add_record(2, 5, 6);
    settle_all();
    failed_pos = rec_pos[target];
    src_pause = 1'b1;
    next = add_record(2, 5, 9);
    reset_op(RESET_SOFT, "with ring 2 stopped", 1'b1, 0);
    src_pause = 1'b0;
    settle_all();
    expect_eq("ring 2 still stopped after the soft reset", dma_regs_ring_stopped[2], 1);
    expect_eq("record for the stopped ring dropped", rec_fate[next], FATE_DROPPED);
    expect_eq("ring 2 drops kept and counted", dma_regs_ring_drops[2], 3);
    clear_error(2);
    next = add_record(2, 5, 11);
    settle_all();
    expect_eq("slot reused after the clear", rec_pos[next], failed_pos);
    expect_eq("count carried", rec_latch[next], 3);
    consume_all();

    // soft resets under streaming traffic, at random points
    src_gap_pct = 15;
    src_rec_gap_max = 30;
    for (int k = 0; k < 6; k++) begin
      for (int i = 0; i < 12; i++)
      id = add_record(int'(rnd(3)), int'(rnd(NumCarriers)),
                      rnd_range(int'(MinWords), int'(MaxWords)));
      settle(rnd_range(100, 1500));
      reset_op(RESET_SOFT, "under traffic", 1'b1, 0);
      consume_all();
    end

    // rst_n with bursts in flight
    set_memory(50, 30, 50, 80, 200, 0, 0, 0);
    for (int i = 0; i < 6; i++) id = add_record(int'(rnd(3)), 6, int'(MaxWords));
    settle(200);
    wait_for("a burst in flight", 0, 2);
    src_pause = 1'b1;
    id = add_record(0, 6, 10);
    reset_op(RESET_HARD, "", 1'b1, 5);
    next = first_offers[first_offers.size()-1];
    src_pause = 1'b0;
    settle_all();
    expect_eq("first record after rst_n written", rec_fate[next], FATE_DONE);
    expect_eq("it takes slot 0", rec_pos[next], 0);
    expect_eq("with sequence 1", rec_seq[next], 1);
    consume_all();

    // rst_n in the middle of the input of a record with responses outstanding
    src_gap_pct = 30;
    for (int i = 0; i < 3; i++) id = add_record(1, 7, int'(MaxWords));
    target = add_record(0, 7, int'(MaxWords));
    wait_for("word 5 with responses outstanding", target, 3);
    src_pause = 1'b1;
    next = add_record(3, 7, 4);
    reset_op(RESET_HARD, "", 1'b1, 3);
    src_pause = 1'b0;
    settle_all();
    expect_eq("record cut by rst_n discarded", rec_fate[target], FATE_DISCARDED);
    expect_eq("ring 3 disabled again: record dropped", rec_fate[next], FATE_DROPPED);
    consume_all();

    // rst_n during the drain of a soft reset
    set_memory(40, 40, 40, 300, 600, 0, 0, 0);
    src_gap_pct = 0;
    for (int i = 0; i < 4; i++) id = add_record(i % 3, 8, int'(MaxWords));
    settle(150);
    src_pause = 1'b1;
    id = add_record(2, 8, 6);
    reset_op(RESET_SOFT_CUT, "cut short by rst_n", 1'b1, rnd_range(20, 120));
    next = first_offers[first_offers.size()-1];
    src_pause = 1'b0;
    settle_all();
    expect_eq("first record after rst_n in the drain written", rec_fate[next], FATE_DONE);
  endtask

  // TEST: TAIL AHEAD OF THE HEAD
  // Software may write any tail at any time. A tail ahead of the head makes a quiet ring full
  // until it is corrected, and with records in flight the ring holds free exactly the slots
  // that the written tail leaves it. Software reads from its own pointer throughout.
  task automatic tail_records(input int r, input int count, output int ids[$]);
    ids.delete();
    for (int i = 0; i < count; i++)
      ids.push_back(add_record(r, int'(rnd(NumCarriers)), rnd_range(int'(MinWords), int'(MaxWords))
                    ));
    wait_source_idle();
  endtask

  task automatic expect_fates(input string what, input int ids[$], input fate_e fate);
    foreach (ids[i]) expect_eq($sformatf("%s, record %0d", what, ids[i]), rec_fate[ids[i]], fate);
  endtask

  task automatic expect_in_flight(input string what, input int r);
    checks++;
    if (m_inflight[r].size() == 0) fail($sformatf("%s: no record of ring %0d in flight", what, r));
  endtask

  task automatic test_tail();
    int ids[$];
    int others[$];
    int full_before;
    int head;
    setup_ring(0, 64'h0000_0000_6000_0000, 3, 1'b1);
    setup_ring(1, 64'h0000_0000_6000_8000, 1, 1'b1);
    setup_ring(2, 64'h0000_0000_8000_0000, 2, 1'b1);
    setup_ring(3, 64'h0000_0000_6001_0000, 2, 1'b0);
    set_memory(100, 100, 100, 2, 10, 0, 0, 0);
    reset_op(RESET_RELEASE, "", 1'b0, 0);

    // no traffic: the tail one ahead of the head, and back 50 cycles later
    ring_op(2, OP_SETTLE, 0);
    write_tail(2, 1);
    expect_eq("ring 2 RING_STATUS with the tail ahead", {
              dma_regs_ring_full_now[2], dma_regs_ring_stopped[2]}, 2);
    settle(50);
    write_tail(2, 0);
    expect_eq("ring 2 RING_STATUS with the tail corrected", {
              dma_regs_ring_full_now[2], dma_regs_ring_stopped[2]}, 0);

    // every tail against a head of 0, then records dropped while the tail is ahead
    for (int t = 1; t <= pos_mask(2); t++) write_tail(2, t);
    write_tail(2, 2);
    full_before = full_pulses;
    tail_records(2, 3, ids);
    ring_op(2, OP_SETTLE, 0);
    expect_fates("dropped with the tail ahead", ids, FATE_DROPPED);
    expect_eq("ring 2 drops with the tail ahead", dma_regs_ring_drops[2], 3);
    settle(PulseMargin);
    expect_eq("RING_FULL pulses with the tail ahead", full_pulses - full_before, 3);
    write_tail(2, cfg_tail[2]);
    tail_records(2, 2, ids);
    ring_op(2, OP_SETTLE, 0);
    expect_fates("written after the correction", ids, FATE_DONE);
    expect_eq("overruns carried after the correction", rec_latch[ids[0]], 3);
    consume_all();

    // traffic: records in flight behind a slow response, the tail moved past all of them
    set_memory(100, 100, 100, 300, 600, 0, 0, 0);
    tail_records(2, 2, ids);
    expect_in_flight("tail past the records in flight", 2);
    write_tail(2, (m_alloc[2] + 1) & pos_mask(2));
    tail_records(0, 3, others);
    tail_records(2, 2, ids);
    expect_fates("dropped with the tail past the records in flight", ids, FATE_DROPPED);
    ring_op(2, OP_SETTLE, 0);
    write_tail(2, cfg_tail[2]);
    consume(2, 1 << 20);
    tail_records(2, 1, ids);
    ring_op(2, OP_SETTLE, 0);
    expect_fates("written after the correction in traffic", ids, FATE_DONE);
    expect_eq("overruns carried after the correction in traffic", rec_latch[ids[0]], 2);
    consume_all();

    // traffic: the tail between the head and the records in flight, which leaves room
    tail_records(2, 2, ids);
    expect_in_flight("tail among the records in flight", 2);
    head = m_head[2];
    write_tail(2, (head + 1) & pos_mask(2));
    tail_records(1, 1, others);
    tail_records(2, 1, ids);
    expect_fates("given a slot with the tail among the records in flight", ids, FATE_INFLIGHT);
    ring_op(2, OP_SETTLE, 0);
    expect_fates("written with the tail among the records in flight", ids, FATE_DONE);
    write_tail(2, cfg_tail[2]);
    consume_all();

    // traffic again, with the tail ahead and corrected while the writes are under way
    set_memory(70, 60, 80, 20, 200, 0, 0, 0);
    src_gap_pct = 10;
    src_rec_gap_max = 50;
    // At most four records follow the head, so none lands on a slot software has not read.
    for (int round = 0; round < 12; round++) begin
      tail_records(2, int'(rnd(2)) + 1, ids);
      tail_records(int'(rnd(2)), 2, others);
      write_tail(2, (m_head[2] + int'(rnd(slots(2))) + 1) & pos_mask(2));
      tail_records(2, int'(rnd(3)), ids);
      write_tail(2, cfg_tail[2]);
      consume_all();
    end
  endtask

  // TEST: RANDOM
  bit running = 1'b0;
  int threads = 0;

  task automatic software_thread(input int r);
    threads++;
    while (running) begin
      repeat (rnd_range(50, 2500)) @(posedge clk);
      if (!running) break;
      ring_op(r, OP_RANDOM, 0);
    end
    threads--;
  endtask

  task automatic reset_thread();
    threads++;
    while (running) begin
      repeat (rnd_range(20000, 60000)) @(posedge clk);
      if (!running) break;
      if (rnd(4) == 0) reset_op(RESET_HARD, "", 1'b1, rnd_range(1, 6));
      else reset_op(RESET_SOFT, "random", 1'b1, 0);
    end
    threads--;
  endtask

  task automatic memory_thread();
    threads++;
    while (running) begin
      case (rnd(
          4
      ))
        0: set_memory(100, 100, 100, 1, 10, 0, 0, 0);
        1: set_memory(50, 50, 50, 10, 100, 0, 0, 0);
        2: set_memory(20, 30, 30, 50, 500, 20, 100, 1500);
        default: set_memory(80, 60, 70, 0, 40, 10, 50, 400);
      endcase
      repeat (rnd_range(5000, 25000)) @(posedge clk);
    end
    threads--;
  endtask

  task automatic test_random();
    int id;
    int ring;
    setup_ring(0, 64'h0000_0000_3000_0000, 2, 1'b1);
    setup_ring(1, 64'h0000_0000_3000_8000, 4, 1'b1);
    setup_ring(2, 64'h0000_0005_0000_0000, 1, 1'b1);
    setup_ring(3, 64'h0000_0000_3400_0000, 16, 1'b1);
    set_memory(80, 80, 80, 5, 50, 0, 0, 0);
    err_rate = 4;
    id = add_record(1, 0, int'(MaxWords));
    reset_op(RESET_RELEASE, "", 1'b1, 0);
    running = 1'b1;
    fork
      software_thread(0);
      software_thread(1);
      software_thread(2);
      software_thread(3);
      reset_thread();
      memory_thread();
    join_none
    for (int i = 0; i < 8000; i++) begin
      while (src_queue.size() > 30) @(posedge clk);
      if (rnd(40) == 0) begin
        src_gap_pct = 0;
        src_rec_gap_max = 0;
        for (int c = 0; c < int'(NumCarriers); c++)
        id = add_record(c % 4, c, rnd_range(int'(MinWords), int'(MaxWords)));
      end else begin
        src_gap_pct = int'(rnd(40));
        src_rec_gap_max = int'(rnd(300));
      end
      ring = (rnd(5) == 0) ? 2 : int'(rnd(NumRings));
      id   = add_record(ring, int'(rnd(NumCarriers)), rnd_range(int'(MinWords), int'(MaxWords)));
    end
    wait_source_idle();
    running = 1'b0;
    while (threads > 0) @(posedge clk);
    for (int r = 0; r < int'(NumRings); r++) if (!cfg_enable[r]) set_enable(r, 1'b1);
  endtask

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) * 64'hBF58_476D_1CE4_E5B9);
    for (int r = 0; r < int'(NumRings); r++) begin
      setup_ring(r, 64'h0, 1, 1'b0);
      m_head[r] = 0;
      m_alloc[r] = 0;
      m_seq_ok[r] = 0;
      m_unrep[r] = 0;
      m_stopped[r] = 1'b0;
      err_pending[r] = 1'b0;
      outstanding[r] = 0;
      aw_ring_pending[r] = 0;
      ring_lock[r] = 1'b0;
    end
    for (int ch = 0; ch < 3; ch++) freeze_left[ch] = 0;
    drive_reset_values();
    // a falling edge, so that the asynchronous reset acts before the first clock
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    case (test_name)
      "basic": test_basic();
      "full": test_full();
      "error": test_error();
      "backpressure": test_backpressure();
      "reset": test_reset();
      "random": test_random();
      "tail": test_tail();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    finish_test(test_summary);
  end

  initial begin
    longint limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 20_000_000;
    while (cycle < limit) @(posedge clk);
    $fatal(1, "time-out after %0d cycles, %0d checks, %0d mismatches", limit, checks, errors);
  end

endmodule
