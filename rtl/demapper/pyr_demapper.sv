// Demapper stage: soft bits, burst measurements and the assembled record.
module pyr_demapper
  import pyr_pkg::*;
  import pyr_demap_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic regs_dp_clear,
    input logic [1:0][LayoutFields-1:0][7:0] regs_demap_layout,
    input logic [1:0][MaxStates-1:0][2:0] regs_demap_labels,
    input logic [1:0][NumTsc-1:0][MidambleLen-1:0] regs_demap_midambles,
    input logic [7:0] regs_demap_soft_scale,
    input logic eq_demap_job_valid,
    output logic eq_demap_job_ready,
    input job_desc_t eq_demap_job_desc,
    input sync_result_t eq_demap_job_sync,
    input burst_meas_t eq_demap_job_meas,
    input logic [Sigma2W-1:0] eq_demap_job_sigma2,
    input logic eq_demap_sym_valid,
    output logic eq_demap_sym_ready,
    input eq_symbol_t eq_demap_sym,
    input logic eq_demap_sym_last,
    output logic demap_out_rec_valid,
    input logic demap_out_rec_ready,
    output rec_word_t demap_out_rec_word,
    output logic demap_regs_record,
    output logic demap_regs_bank_release,
    output logic demap_regs_bank_release_bank
);

  localparam logic [PosW-1:0] MidLen = PosW'(MidambleLen);
  localparam logic [PosW-1:0] DsymMax = PosW'(MaxDataSymbols);
  localparam int unsigned WordIndexW = 2;
  localparam int unsigned SeqW = 32;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_PREP   = 3'd1,
    ST_SYMS   = 3'd2,
    ST_DRAIN  = 3'd3,
    ST_FINAL  = 3'd4,
    ST_HEADER = 3'd5,
    ST_BODY   = 3'd6
  } state_e;

  // SOFT RESET
  // The clear is registered so that the port drives one flop, so every clear cycle takes effect
  // here one cycle after the port. A transfer in the first cycle of the clear is undone by the
  // next one.
  logic clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= regs_dp_clear;
    end
  end

  // JOB SEQUENCE
  state_e                  state_q;
  logic                    job_fire;
  logic                    job_fire_q;
  logic                    sym_fire;
  logic                    recip_valid;
  logic                    soft_busy;
  logic                    final_valid;
  logic                    final_start;
  logic                    header_load;
  logic                    header_done;
  logic   [WordIndexW-1:0] word_index_q;
  logic                    body_start_q;
  logic                    body_done;
  logic   [BodyWordsW-1:0] body_words_q;
  logic                    no_burst_q;
  logic                    out_valid_q;
  logic                    out_load_ok;

  assign eq_demap_job_ready = rst_n && !clear_q && (state_q == ST_IDLE);
  assign eq_demap_sym_ready = rst_n && !clear_q && (state_q == ST_SYMS);
  assign job_fire           = eq_demap_job_valid && eq_demap_job_ready;
  assign sym_fire           = eq_demap_sym_valid && eq_demap_sym_ready;
  assign final_start        = (state_q == ST_DRAIN) && !soft_busy;
  assign out_load_ok        = !out_valid_q || demap_out_rec_ready;
  assign header_load        = (state_q == ST_HEADER) && out_load_ok;
  assign header_done        = header_load && (word_index_q == WordIndexW'(HeaderWords - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      job_fire_q   <= 1'b0;
      word_index_q <= '0;
      body_start_q <= 1'b0;
    end else if (clear_q) begin
      state_q      <= ST_IDLE;
      job_fire_q   <= 1'b0;
      word_index_q <= '0;
      body_start_q <= 1'b0;
    end else begin
      job_fire_q   <= job_fire;
      body_start_q <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (job_fire) begin
            state_q <= ST_PREP;
          end
        end
        ST_PREP: begin
          if (recip_valid) begin
            state_q <= no_burst_q ? ST_DRAIN : ST_SYMS;
          end
        end
        ST_SYMS: begin
          if (sym_fire && eq_demap_sym_last) begin
            state_q <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (final_start) begin
            state_q <= ST_FINAL;
          end
        end
        ST_FINAL: begin
          if (final_valid) begin
            state_q      <= ST_HEADER;
            word_index_q <= '0;
          end
        end
        ST_HEADER: begin
          if (header_load) begin
            word_index_q <= word_index_q + 1'b1;
          end
          if (header_done) begin
            if (body_words_q == '0) begin
              state_q <= ST_IDLE;
            end else begin
              state_q      <= ST_BODY;
              body_start_q <= 1'b1;
            end
          end
        end
        ST_BODY: begin
          if (body_done) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // JOB REGISTERS
  job_desc_t                           desc_q;
  sync_result_t                        sync_q;
  burst_meas_t                         meas_q;
  layout_t                             layout_q;
  logic         [  MaxStates-1:0][2:0] labels_q;
  logic         [MidambleLen-1:0]      training_q;

  always_ff @(posedge clk) begin
    if (job_fire) begin
      desc_q     <= eq_demap_job_desc;
      sync_q     <= eq_demap_job_sync;
      meas_q     <= eq_demap_job_meas;
      layout_q   <= layout_t'(regs_demap_layout[eq_demap_job_desc.table_bank]);
      labels_q   <= regs_demap_labels[eq_demap_job_desc.table_bank];
      training_q <= regs_demap_midambles[eq_demap_job_desc.table_bank][eq_demap_job_sync.tsc];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      no_burst_q <= 1'b0;
    end else if (clear_q) begin
      no_burst_q <= 1'b0;
    end else if (job_fire) begin
      no_burst_q <= eq_demap_job_sync.no_burst;
    end
  end

  // SYMBOL SETTINGS
  // Derived from the job registers in the cycle after the job transfer, well before the first
  // symbol, which waits for the scale.
  sym_cfg_t                 cfg_q;
  logic     [     PosW-1:0] data_total;
  logic     [    DsymW-1:0] data_slots;
  logic     [SoftBitsW-1:0] soft_bits;
  logic     [SoftBitsW-1:0] soft_bits_q;
  logic     [    DsymW-1:0] data_slots_q;
  logic                     psk;

  assign psk = sync_q.modulation == MOD_8PSK;
  assign data_total = PosW'(layout_q.left_len) + PosW'(layout_q.right_len);
  assign data_slots = (data_total > DsymMax) ? DsymW'(MaxDataSymbols) : data_total[DsymW-1:0];
  assign soft_bits  = psk ? (SoftBitsW'(data_slots) + (SoftBitsW'(data_slots) << 1)) : SoftBitsW'(data_slots);

  always_ff @(posedge clk) begin
    if (job_fire_q) begin
      cfg_q.modulation <= sync_q.modulation;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        for (int unsigned point = 0; point < MaxStates; point++) begin
          if (psk) begin
            cfg_q.mask_one[lane][point]  <= labels_q[point][2-lane];
            cfg_q.mask_zero[lane][point] <= !labels_q[point][2-lane];
          end else begin
            cfg_q.mask_one[lane][point]  <= (lane == 0) && (point == 1);
            cfg_q.mask_zero[lane][point] <= (lane == 0) && (point == 0);
          end
        end
      end
      cfg_q.mask_hyp    <= psk ? '1 : MaxStates'(2'b11);
      cfg_q.left_start  <= layout_q.left_start;
      cfg_q.left_end    <= PosW'(layout_q.left_start) + PosW'(layout_q.left_len);
      cfg_q.right_start <= layout_q.right_start;
      cfg_q.right_end   <= PosW'(layout_q.right_start) + PosW'(layout_q.right_len);
      cfg_q.right_base  <= PosW'(layout_q.left_len) - PosW'(layout_q.right_start);
      cfg_q.train_start <= layout_q.train_start;
      cfg_q.train_end   <= PosW'(layout_q.train_start) + MidLen;
      cfg_q.training    <= training_q;
      data_slots_q      <= data_slots;
      soft_bits_q       <= no_burst_q ? '0 : soft_bits;
      body_words_q      <= no_burst_q ? '0 : BodyWordsW'((soft_bits + SoftBitsW'(15)) >> 4);
    end
  end

  // SCALE
  logic [GainMantW-1:0] recip_gain;
  logic [   ShiftW-1:0] recip_shift;
  logic [    ProdW-1:0] recip_half;
  logic [GainMantW-1:0] gain_q;
  logic [   ShiftW-1:0] shift_q;
  logic [    ProdW-1:0] half_q;

  pyr_demap_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear_q),
      .in_valid (job_fire),
      .in_sigma2(eq_demap_job_sigma2),
      .in_scale (regs_demap_soft_scale),
      .out_valid(recip_valid),
      .out_gain (recip_gain),
      .out_shift(recip_shift),
      .out_half (recip_half)
  );

  always_ff @(posedge clk) begin
    if (recip_valid) begin
      gain_q  <= recip_gain;
      shift_q <= recip_shift;
      half_q  <= recip_half;
    end
  end

  // SYMBOLS
  logic                    meas_valid;
  sym_meas_t               sym_meas;
  logic                    slot_wr_en;
  logic        [DsymW-1:0] slot_wr_addr;
  soft_lanes_t             slot_wr_data;

  pyr_demap_soft u_soft (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear_q),
      .in_valid    (sym_fire),
      .in_sym      (eq_demap_sym),
      .cfg         (cfg_q),
      .gain        (gain_q),
      .shift       (shift_q),
      .half        (half_q),
      .meas_valid  (meas_valid),
      .meas        (sym_meas),
      .slot_wr_en  (slot_wr_en),
      .slot_wr_addr(slot_wr_addr),
      .slot_wr_data(slot_wr_data),
      .busy        (soft_busy)
  );

  // MEASUREMENTS
  logic        [    7:0] train_errors;
  logic signed [DbW-1:0] evm_db;
  logic signed [DbW-1:0] power_db;

  pyr_demap_meas u_meas (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear_q),
      .job_start   (job_fire),
      .sym_valid   (meas_valid),
      .sym_meas    (sym_meas),
      .final_start (final_start),
      .modulation  (sync_q.modulation),
      .power       (desc_q.power),
      .gain        (desc_q.gain),
      .final_valid (final_valid),
      .train_errors(train_errors),
      .evm_db      (evm_db),
      .power_db    (power_db)
  );

  // SEQUENCE NUMBERS
  logic [NumCarriers-1:0][SeqW-1:0] seq_q;
  logic [       SeqW-1:0]           seq_value;

  // Select by comparison, so that carrier numbers above 34 read 0 and index nothing.
  always_comb begin
    seq_value = '0;
    for (int unsigned carrier = 0; carrier < NumCarriers; carrier++) begin
      if (desc_q.carrier == CarrierW'(carrier)) begin
        seq_value = seq_q[carrier];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (clear_q) begin
      seq_q <= '0;
    end else if (final_valid && (state_q == ST_FINAL)) begin
      for (int unsigned carrier = 0; carrier < NumCarriers; carrier++) begin
        if (desc_q.carrier == CarrierW'(carrier)) begin
          seq_q[carrier] <= seq_value + 1'b1;
        end
      end
    end
  end

  // HEADER
  record_header_t header;
  record_header_t header_q;
  logic loops_updated;

  assign loops_updated = !sync_q.no_burst && !sync_q.ambiguous && !meas_q.low_quality;

  always_comb begin
    header = '0;
    header.length = 16'(RecordHeaderBytes) + {7'b0, body_words_q, 4'b0};
    header.version = RecordVersion;
    header.carrier = 8'(desc_q.carrier);
    header.frame = 32'(desc_q.frame);
    header.slot = 8'(desc_q.slot);
    header.num_taps = 8'(desc_q.num_taps);
    header.tsc_modulation = {1'b0, desc_q.ring, sync_q.modulation == MOD_8PSK, 1'b0, sync_q.tsc};
    header.flags[FlagNoBurst] = sync_q.no_burst;
    header.flags[FlagAmbiguous] = sync_q.ambiguous;
    header.flags[FlagClipped] = desc_q.clip_count != '0;
    header.flags[FlagSettingsChanged] = desc_q.settings_changed;
    header.flags[FlagLoopUpdated] = loops_updated;
    header.flags[FlagLowQuality] = meas_q.low_quality;
    header.flags[FlagStall] = desc_q.stall;
    header.gain = 8'(desc_q.gain);
    header.training_errors = train_errors;
    header.clip_count = 16'(desc_q.clip_count);
    header.seq_number = seq_value;
    header.timestamp = desc_q.timestamp;
    header.nco_freq = desc_q.nco_freq;
    header.freq_error = meas_q.freq_error;
    header.timing = sync_q.timing;
    header.snr_db = meas_q.snr_db;
    header.cir_db = meas_q.cir_db;
    header.evm_db = evm_db;
    header.power_db = power_db;
    header.noise_db = meas_q.noise_db;
    header.soft_bits = 16'(soft_bits_q);
  end

  always_ff @(posedge clk) begin
    if (final_valid) begin
      header_q <= header;
    end
  end

  // BODY
  logic                body_word_valid;
  logic [RecWordW-1:0] body_word_data;
  logic                body_word_last;

  pyr_demap_body u_body (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear_q),
      .job_start (job_fire),
      .wr_en     (slot_wr_en),
      .wr_addr   (slot_wr_addr),
      .wr_data   (slot_wr_data),
      .rd_start  (body_start_q),
      .rd_slots  (data_slots_q),
      .modulation(sync_q.modulation),
      .out_busy  (out_valid_q),
      .word_valid(body_word_valid),
      .word_data (body_word_data),
      .word_last (body_word_last),
      .done      (body_done)
  );

  // OUTPUT REGISTER
  rec_word_t out_word_q;
  logic      out_bank_q;
  logic      out_load;
  logic      out_fire;

  assign out_load = header_load || body_word_valid;
  assign out_fire = out_valid_q && demap_out_rec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (clear_q) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
    end else if (out_fire) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_word_q.data <= header_load ? header_q[RecWordW*word_index_q+:RecWordW] : body_word_data;
      out_word_q.last <= header_load ? (header_done && (body_words_q == '0)) : body_word_last;
      out_word_q.ring <= desc_q.ring;
      out_word_q.carrier <= desc_q.carrier;
      out_bank_q <= desc_q.table_bank;
    end
  end

  assign demap_out_rec_valid = out_valid_q;
  assign demap_out_rec_word  = out_word_q;

  // EVENTS
  logic record_q;
  logic release_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q       <= 1'b0;
      release_bank_q <= 1'b0;
    end else if (clear_q) begin
      record_q       <= 1'b0;
      release_bank_q <= 1'b0;
    end else begin
      record_q <= out_fire && out_word_q.last;
      if (out_fire && out_word_q.last) begin
        release_bank_q <= out_bank_q;
      end
    end
  end

  assign demap_regs_record            = record_q;
  assign demap_regs_bank_release      = record_q;
  assign demap_regs_bank_release_bank = release_bank_q;

  // Fields the record does not carry.
  logic unused_bits;

  assign unused_bits = ^{desc_q.region, desc_q.length, desc_q.nominal, desc_q.half_sample,
                         desc_q.guard_open, desc_q.guard_close, sync_q.mid_start,
                         sync_q.peak_energy, sync_q.region_energy, layout_q.burst_len};

endmodule
