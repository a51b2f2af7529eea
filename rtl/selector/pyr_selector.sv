// MON1 selector: takes the stronger T/2 stream of a loaded burst to the prefilter.
module pyr_selector
  import pyr_pkg::*;
#(
    parameter int unsigned NumAnt = 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        regs_dp_clear,
    input  global_config_t              regs_sel_cfg,
    // STAGE BUFFER, WRITTEN BY THE LOADER
    output logic                        buf_load_free,
    input  logic                        load_buf_wr_en,
    input  logic           [  ZAddrW:0] load_buf_wr_addr,
    input  ch_iq_t         [NumAnt-1:0] load_buf_wr_data,
    input  logic                        load_buf_job_valid,
    output logic                        buf_load_job_ready,
    input  job_desc_t                   load_buf_job_desc,
    input  sync_result_t                load_buf_job_sync,
    input  chan_result_t                load_buf_job_chan,
    // PREFILTER
    input  logic                        sel_pre_free,
    output logic                        sel_pre_wr_en,
    output logic           [ZAddrW-1:0] sel_pre_wr_addr,
    output ch_iq_t                      sel_pre_wr_data,
    output logic                        sel_pre_job_valid,
    input  logic                        sel_pre_job_ready,
    output job_desc_t                   sel_pre_job_desc,
    output sync_result_t                sel_pre_job_sync,
    output burst_meas_t                 sel_pre_job_meas,
    output comb_result_t                sel_pre_job_comb
);

  // SIZES
  localparam int unsigned NumStreams = 2 * NumAnt;
  localparam int unsigned StreamW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned BufAddrW = ZAddrW + 2;  // {bank, phase, entry}
  localparam int unsigned SqW = 2 * ChW;
  localparam int unsigned EnergyAccW = SqW + 4;
  // Noise power full scale: a 12-bit full-scale sample with ChFrac fraction bits.
  localparam int FullScaleDb = 5394;  // 10 log10(2^(2 (IqW - 1 + ChFrac))) in 1/64 dB
  localparam int GainStepDb = 32;  // 0.5 dB
  localparam logic signed [DbW-1:0] NoiseFloorDb = -16'sd8192;

  typedef struct packed {
    job_desc_t    desc;
    sync_result_t sync;
    taps_t [NumStreams-1:0] h;
    logic [NumStreams-1:0][Sigma2W-1:0] noise;
    logic signed [DbW-1:0]  snr_db;
    logic signed [DbW-1:0]  cir_db;
    logic signed [NcoW-1:0] freq_error;
  } bank_job_t;

  // BANK BOOKKEEPING
  logic            fill_bank;
  logic            work_bank;
  logic      [1:0] bank_full;
  logic            job_in_fire;
  logic            work_done;
  bank_job_t       bank_job    [2];

  assign buf_load_free      = rst_n && !bank_full[fill_bank];
  assign buf_load_job_ready = buf_load_free;
  assign job_in_fire        = load_buf_job_valid && buf_load_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_bank <= 1'b0;
      work_bank <= 1'b0;
      bank_full <= '0;
    end else if (regs_dp_clear) begin
      fill_bank <= 1'b0;
      work_bank <= 1'b0;
      bank_full <= '0;
    end else begin
      if (job_in_fire) begin
        fill_bank <= !fill_bank;
      end
      if (work_done) begin
        work_bank <= !work_bank;
      end
      for (int b = 0; b < 2; b++) begin
        if (job_in_fire && (fill_bank == 1'(b))) bank_full[b] <= 1'b1;
        else if (work_done && (work_bank == 1'(b))) bank_full[b] <= 1'b0;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank_job
    always_ff @(posedge clk) begin
      if (job_in_fire && (fill_bank == 1'(b))) begin
        bank_job[b].desc       <= load_buf_job_desc;
        bank_job[b].sync       <= load_buf_job_sync;
        bank_job[b].snr_db     <= load_buf_job_chan.snr_db;
        bank_job[b].cir_db     <= load_buf_job_chan.cir_db;
        bank_job[b].freq_error <= load_buf_job_chan.freq_error;
        for (int s = 0; s < NumStreams; s++) begin
          bank_job[b].h[s]     <= load_buf_job_chan.h[s];
          bank_job[b].noise[s] <= load_buf_job_chan.noise[s];
        end
      end
    end
  end

  // BURST BUFFER
  logic                  buf_rd_en;
  logic   [BufAddrW-1:0] buf_rd_addr;
  ch_iq_t [  NumAnt-1:0] buf_rd_data;

  pyr_ram_1r1w #(
      .DEPTH(1 << BufAddrW),
      .WIDTH(NumAnt * ChW * 2)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (load_buf_wr_en && buf_load_free),
      .wr_addr({fill_bank, load_buf_wr_addr}),
      .wr_data(load_buf_wr_data),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data)
  );

  // WORK SEQUENCE
  typedef enum logic [2:0] {
    SEL_IDLE,
    SEL_ENERGY,
    SEL_WAIT,
    SEL_COPY,
    SEL_HAND
  } sel_state_e;

  sel_state_e               state;
  bank_job_t                job;
  logic       [  TapsW-1:0] num_taps;
  logic       [StreamW-1:0] energy_stream;
  logic       [  TapsW-1:0] energy_tap;
  logic                     energy_issue;
  logic                     energy_last;
  logic       [ ZAddrW-1:0] copy_entry;
  logic                     copy_last;
  logic       [StreamW-1:0] best_stream;
  logic                     energy_busy;
  logic                     log_busy;
  logic                     copy_issue;
  logic                     copy_issued_all;
  logic                     copy_busy;

  assign job = bank_job[work_bank];
  assign num_taps = (job.desc.num_taps == '0) ? TapsW'(MaxTaps) : job.desc.num_taps;
  assign energy_issue = state == SEL_ENERGY;
  assign energy_last  = (energy_stream == StreamW'(NumStreams - 1))
                     && (energy_tap == num_taps - 1'b1);
  assign copy_last = copy_entry == ZAddrW'(ZLen - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= SEL_IDLE;
      energy_stream   <= '0;
      energy_tap      <= '0;
      copy_entry      <= '0;
      copy_issued_all <= 1'b0;
    end else if (regs_dp_clear) begin
      state           <= SEL_IDLE;
      energy_stream   <= '0;
      energy_tap      <= '0;
      copy_entry      <= '0;
      copy_issued_all <= 1'b0;
    end else begin
      unique case (state)
        SEL_IDLE: begin
          energy_stream <= '0;
          energy_tap    <= '0;
          copy_entry    <= '0;
          copy_issued_all <= 1'b0;
          if (bank_full[work_bank]) state <= job.sync.no_burst ? SEL_WAIT : SEL_ENERGY;
        end
        SEL_ENERGY: begin
          if (energy_tap == num_taps - 1'b1) begin
            energy_tap    <= '0;
            energy_stream <= energy_stream + 1'b1;
          end else begin
            energy_tap <= energy_tap + 1'b1;
          end
          if (energy_last) state <= SEL_WAIT;
        end
        SEL_WAIT: begin
          if (sel_pre_free && !energy_busy && !log_busy) begin
            state <= job.sync.no_burst ? SEL_HAND : SEL_COPY;
          end
        end
        SEL_COPY: begin
          if (copy_issue) begin
            copy_entry <= copy_entry + 1'b1;
            if (copy_last) copy_issued_all <= 1'b1;
          end
          if (copy_issued_all && !copy_busy) state <= SEL_HAND;
        end
        SEL_HAND: if (sel_pre_job_ready) state <= SEL_IDLE;
        default:  state <= SEL_IDLE;
      endcase
    end
  end

  assign work_done = (state == SEL_HAND) && sel_pre_job_ready;

  // STREAM ENERGY
  // One tap a cycle: fetch at stage 1, square at stage 2, accumulate at stage 3, compare at
  // the last tap.
  ch_iq_t                  tap_s1;
  logic                    tap_valid_s1;
  logic                    tap_last_s1;
  logic   [   StreamW-1:0] tap_stream_s1;
  logic                    sq_valid_s2;
  logic                    sq_last_tap_s2;
  logic   [   StreamW-1:0] sq_stream_s2;
  logic   [       SqW-1:0] sq_i_s2;
  logic   [       SqW-1:0] sq_q_s2;
  logic   [EnergyAccW-1:0] energy_acc_s3;
  logic                    acc_last_tap_s3;
  logic                    acc_valid_s3;
  logic   [   StreamW-1:0] acc_stream_s3;
  logic   [EnergyAccW-1:0] best_energy;
  logic                    best_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid_s1 <= 1'b0;
      sq_valid_s2  <= 1'b0;
      acc_valid_s3 <= 1'b0;
    end else if (regs_dp_clear) begin
      tap_valid_s1 <= 1'b0;
      sq_valid_s2  <= 1'b0;
      acc_valid_s3 <= 1'b0;
    end else begin
      tap_valid_s1 <= energy_issue;
      sq_valid_s2  <= tap_valid_s1;
      acc_valid_s3 <= sq_valid_s2;
    end
  end

  ch_iq_t energy_tap_value;

  always_comb begin
    energy_tap_value = '0;
    for (int unsigned i = 0; i < MaxTaps; i++) begin
      if (energy_tap == TapsW'(i)) begin
        energy_tap_value = job.h[energy_stream][i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (energy_issue) begin
      tap_s1        <= energy_tap_value;
      tap_stream_s1 <= energy_stream;
      tap_last_s1   <= energy_tap == num_taps - 1'b1;
    end
    if (tap_valid_s1) begin
      sq_i_s2        <= SqW'($signed(tap_s1.i) * $signed(tap_s1.i));
      sq_q_s2        <= SqW'($signed(tap_s1.q) * $signed(tap_s1.q));
      sq_stream_s2   <= tap_stream_s1;
      sq_last_tap_s2 <= tap_last_s1;
    end
    if (sq_valid_s2) begin
      energy_acc_s3   <= (acc_valid_s3 && !acc_last_tap_s3 ? energy_acc_s3 : '0)
                       + EnergyAccW'(sq_i_s2) + EnergyAccW'(sq_q_s2);
      acc_stream_s3 <= sq_stream_s2;
      acc_last_tap_s3 <= sq_last_tap_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid  <= 1'b0;
      best_stream <= '0;
      best_energy <= '0;
    end else if (regs_dp_clear || (state == SEL_IDLE)) begin
      best_valid  <= 1'b0;
      best_stream <= '0;
      best_energy <= '0;
    end else if (acc_valid_s3 && acc_last_tap_s3
                 && (!best_valid || (energy_acc_s3 > best_energy))) begin
      best_valid  <= 1'b1;
      best_stream <= acc_stream_s3;
      best_energy <= energy_acc_s3;
    end
  end

  assign energy_busy = tap_valid_s1 || sq_valid_s2 || acc_valid_s3;

  // NOISE IN DB
  logic                  log_start;
  logic                  log_out_valid;
  logic                  log_out_zero;
  logic signed [DbW-1:0] log_out_db;
  logic signed [DbW-1:0] noise_db;
  logic                  log_started;
  logic                  noise_ready;

  assign log_start = (state == SEL_WAIT) && !energy_busy && !log_started && !job.sync.no_burst;
  assign log_busy  = !job.sync.no_burst && !noise_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_started <= 1'b0;
      noise_ready <= 1'b0;
    end else if (regs_dp_clear || (state == SEL_IDLE)) begin
      log_started <= 1'b0;
      noise_ready <= 1'b0;
    end else begin
      if (log_start) log_started <= 1'b1;
      if (log_out_valid && log_started) noise_ready <= 1'b1;
    end
  end

  pyr_log2db #(
      .IN_W    (Sigma2W),
      .IN_FRAC (0),
      .OUT_W   (DbW),
      .OUT_FRAC(6)
  ) u_noise_db (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (log_start),
      .in_x     (job.noise[best_stream]),
      .out_valid(log_out_valid),
      .out_zero (log_out_zero),
      .out_db   (log_out_db)
  );

  always_ff @(posedge clk) begin
    if (log_out_valid && log_started && !noise_ready) begin
      noise_db <= log_out_zero ? NoiseFloorDb
                : DbW'(int'(log_out_db) - FullScaleDb - GainStepDb * int'(job.desc.gain));
    end
  end

  // COPY TO THE PREFILTER
  // Reads run ahead of the writes by at most two entries, held in a small queue, so a
  // write waits whenever the prefilter shows its buffer is not free.
  logic                 copy_valid_s1;
  logic   [ ZAddrW-1:0] copy_entry_s1;
  logic                 copy_phase;
  logic   [StreamW-1:0] copy_stream;
  logic   [        1:0] queue_count;
  logic                 queue_push;
  logic                 queue_pop;
  logic                 queue_ready;
  logic                 queue_valid;
  ch_iq_t               copy_data_s1;

  typedef struct packed {
    logic [ZAddrW-1:0] entry;
    ch_iq_t            data;
  } copy_word_t;

  copy_word_t queue_in;
  copy_word_t queue_out;

  assign copy_stream = best_stream;
  assign copy_phase = copy_stream[0];
  assign copy_issue  = (state == SEL_COPY) && !copy_issued_all
                    && ((queue_count + 2'(copy_valid_s1)) < 2'd2);
  assign buf_rd_en = copy_issue;
  assign buf_rd_addr = {work_bank, copy_phase, copy_entry};
  assign queue_push = copy_valid_s1;
  assign queue_pop = queue_valid && sel_pre_free;
  assign queue_in = '{entry: copy_entry_s1, data: copy_data_s1};

  // The issue keeps at most two reads ahead of the writes, so the queue never refuses a word.
  pyr_fifo #(
      .WIDTH($bits(copy_word_t)),
      .DEPTH(2)
  ) u_copy_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (regs_dp_clear),
      .in_valid (queue_push),
      .in_ready (queue_ready),
      .in_data  (queue_in),
      .out_valid(queue_valid),
      .out_ready(sel_pre_free),
      .out_data (queue_out),
      .count    (queue_count)
  );

  if (NumAnt > 1) begin : g_pick_antenna
    assign copy_data_s1 = buf_rd_data[copy_stream[StreamW-1:1]];
  end else begin : g_one_antenna
    assign copy_data_s1 = buf_rd_data[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_valid_s1 <= 1'b0;
    end else if (regs_dp_clear) begin
      copy_valid_s1 <= 1'b0;
    end else begin
      copy_valid_s1 <= copy_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_issue) copy_entry_s1 <= copy_entry;
  end

  assign copy_busy       = (queue_count != '0) || copy_valid_s1;
  assign sel_pre_wr_en   = queue_pop;
  assign sel_pre_wr_addr = queue_out.entry;
  assign sel_pre_wr_data = queue_out.data;

  // The covariance and the other configuration fields serve the MON4 combiner.
  logic unused_inputs;
  assign unused_inputs = ^{regs_sel_cfg, load_buf_job_chan, queue_ready};

  // JOB TO THE PREFILTER
  assign sel_pre_job_valid = state == SEL_HAND;
  assign sel_pre_job_desc = job.desc;
  assign sel_pre_job_sync = job.sync;

  always_comb begin
    sel_pre_job_meas.snr_db = job.snr_db;
    sel_pre_job_meas.cir_db = job.cir_db;
    sel_pre_job_meas.noise_db = job.sync.no_burst ? NoiseFloorDb : noise_db;
    sel_pre_job_meas.freq_error = job.freq_error;
    sel_pre_job_meas.low_quality = job.sync.no_burst
                                || (int'(job.snr_db) < 16 * int'(regs_sel_cfg.loop_quality));
    sel_pre_job_comb = '0;
    if (!job.sync.no_burst) begin
      sel_pre_job_comb.stream = 3'(best_stream);
      sel_pre_job_comb.sigma2 = job.noise[best_stream];
      for (int k = 0; k < MaxTaps; k++) begin
        if (TapsW'(k) < num_taps) sel_pre_job_comb.c[k] = job.h[best_stream][k];
      end
    end
  end

endmodule
