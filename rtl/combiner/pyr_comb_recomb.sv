// Final taps, residual and recombination of a burst, and its hand-off to the prefilter.
module pyr_comb_recomb
  import pyr_pkg::*;
  import pyr_comb_pkg::*;
  import pyr_comb_stage_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  logic         [            7:0] cfg_loop_quality,
    // FINAL WEIGHTS FROM THE RECURSION
    input  logic                           rel_valid,
    output logic                           rel_ready,
    input  weights_t                       rel_weights,
    input  logic         [            2:0] rel_stream,
    // JOB OF THE BANK IN WORK HERE
    input  job_desc_t                      job_desc,
    input  sync_result_t                   job_sync,
    input  chan_result_t                   job_chan,
    input  logic         [            7:0] job_train_start,
    input  logic         [MidambleLen-1:0] job_midamble,
    output logic                           job_done,
    // SHARED ENGINE
    output op_req_t                        req,
    input  logic                           grant,
    input  op_kind_e                       op_kind,
    input  logic         [     ZAddrW-1:0] op_index,
    input  comb_vec_t                      op_x,
    output weights_t                       op_a,
    output comb_vec_t                      op_b,
    input  logic                           result_valid,
    input  op_tag_t                        result_tag,
    input  dot_sum_t                       result_sum,
    // PREFILTER
    input  logic                           comb_pre_free,
    output logic                           comb_pre_wr_en,
    output logic         [     ZAddrW-1:0] comb_pre_wr_addr,
    output ch_iq_t                         comb_pre_wr_data,
    output logic                           comb_pre_job_valid,
    input  logic                           comb_pre_job_ready,
    output job_desc_t                      comb_pre_job_desc,
    output sync_result_t                   comb_pre_job_sync,
    output burst_meas_t                    comb_pre_job_meas,
    output comb_result_t                   comb_pre_job_comb
);

  localparam int unsigned NumStreams = 2 * NumAnt;
  localparam int unsigned StreamShift = $clog2(NumStreams);
  localparam int unsigned NoiseSumW = Sigma2W + StreamShift + 1;
  localparam int unsigned OutPtrW = $clog2(OutDepth);
  localparam int unsigned OutCountW = OutPtrW + 1;
  localparam int FullScaleDb = 5394;  // 12-bit full scale with ChFrac fraction bits, 1/64 dB
  localparam int GainStepDb = 32;
  localparam logic signed [DbW-1:0] NoiseFloorDb = -16'sd8192;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_WORK,
    ST_NBWAIT,
    ST_HAND
  } recomb_state_e;

  recomb_state_e             state;

  // JOB GEOMETRY
  logic          [TapsW-1:0] num_taps;
  logic          [      4:0] pairs;
  logic          [      7:0] first_entry;

  assign num_taps    = taps_of(job_desc.num_taps);
  assign pairs       = train_count_of(num_taps);
  assign first_entry = first_train_entry_of(job_train_start, num_taps);

  // FINAL WEIGHTS AND TAPS
  weights_t       weights_f;
  taps_t          c_final;
  logic     [2:0] stream_q;
  logic           rel_fire;

  assign rel_ready = (state == ST_IDLE) && rst_n && !clear;
  assign rel_fire  = rel_valid && rel_ready;

  always_ff @(posedge clk) begin
    if (rel_fire) begin
      weights_f <= rel_weights;
      stream_q  <= rel_stream;
    end
    if (rel_fire) begin
      c_final <= '0;
    end else if (result_valid && (result_tag.kind == OP_FTAP)) begin
      c_final[result_tag.index[TapsW-1:0]] <= round_dot(result_sum);
    end
  end

  // ISSUE ORDER
  // Taps first, then z and the tap sum of the training symbols, then the burst.
  logic [   CountW-1:0] tap_issued;
  logic [   CountW-1:0] tap_returned;
  logic [   CountW-1:0] rz_issued;
  logic [   CountW-1:0] rc_issued;
  logic [   CountW-1:0] rec_issued;
  logic [   CountW-1:0] rec_inflight;
  logic [   CountW-1:0] written;
  logic [OutCountW-1:0] out_count;
  logic                 taps_ready;
  logic                 rec_room;

  assign taps_ready = (tap_returned == CountW'(num_taps))
                   || ((tap_returned + 1'b1 == CountW'(num_taps))
                       && result_valid && (result_tag.kind == OP_FTAP));
  assign rec_room = (CountW'(out_count) + rec_inflight) < CountW'(OutDepth);

  always_comb begin
    req = '0;
    if (state == ST_WORK) begin
      if (tap_issued < CountW'(num_taps)) begin
        req.valid = 1'b1;
        req.kind  = OP_FTAP;
        req.index = tap_issued;
      end else if ((rc_issued < rz_issued) && taps_ready) begin
        req.valid = 1'b1;
        req.kind  = OP_FRC;
        req.index = rc_issued;
      end else if ((rz_issued < CountW'(pairs)) && (rz_issued < rc_issued + CountW'(ZAhead))) begin
        req.valid = 1'b1;
        req.kind  = OP_FRZ;
        req.index = rz_issued;
        req.read  = 1'b1;
        req.entry = first_entry + rz_issued;
      end else if ((rc_issued == CountW'(pairs)) && (rec_issued < CountW'(ZLen))) begin
        req.valid = rec_room;
        req.kind  = OP_REC;
        req.index = rec_issued;
        req.read  = 1'b1;
        req.entry = rec_issued;
      end
    end
  end

  // OPERANDS
  always_comb begin
    op_a = '0;
    op_b = '0;
    unique case (op_kind)
      OP_FTAP: begin
        for (int s = 0; s < NumStreams; s++) begin
          op_a[s] = weights_f[s];
          op_b[s] = tap_at(job_chan.h[s], op_index[TapsW-1:0]);
        end
      end
      OP_FRC: begin
        for (int k = 0; k < MaxTaps; k++) begin
          if (TapsW'(k) < num_taps) begin
            op_a[k] = point_q16(
                train_point(job_midamble, 5'(op_index) + 5'(num_taps) - 5'd1 - 5'(k)), 1'b1);
            op_b[k] = c_final[k];
          end
        end
      end
      default: begin
        op_a = weights_f;
        op_b = op_x;
      end
    endcase
  end

  logic unused_index;
  assign unused_index = ^{op_index[ZAddrW-1:5]};

  // FINAL RESIDUAL
  logic               sigma2_done;
  logic [Sigma2W-1:0] sigma2_value;
  logic               sigma2_ok;

  pyr_comb_resid u_resid (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .start  (rel_fire && !job_sync.no_burst),
      .pairs  (pairs),
      .dof    (5'(MidambleLen + 1) - 5'(2 * num_taps)),
      .z_valid(result_valid && (result_tag.kind == OP_FRZ)),
      .z      (round_dot(result_sum)),
      .c_valid(result_valid && (result_tag.kind == OP_FRC)),
      .c_sum  (round_dot(result_sum)),
      .done   (sigma2_done),
      .sigma2 (sigma2_value)
  );

  // OUTPUT BUFFER
  // Entries wait here while the prefilter shows no free bank, so no write meets free low.
  logic   [ ZAddrW-1:0] out_addr   [OutDepth];
  ch_iq_t               out_data   [OutDepth];
  logic   [OutPtrW-1:0] out_wr_ptr;
  logic   [OutPtrW-1:0] out_rd_ptr;
  logic                 out_push;
  logic                 out_pop;

  assign out_push         = result_valid && (result_tag.kind == OP_REC);
  assign out_pop          = (out_count != '0) && comb_pre_free;
  assign comb_pre_wr_en   = out_pop;
  assign comb_pre_wr_addr = out_addr[out_rd_ptr];
  assign comb_pre_wr_data = out_data[out_rd_ptr];

  always_ff @(posedge clk) begin
    if (out_push) begin
      out_addr[out_wr_ptr] <= result_tag.index;
      out_data[out_wr_ptr] <= round_dot(result_sum);
    end
  end

  // CONTROL
  logic log_out_valid;
  logic log_pending;
  logic noise_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= ST_IDLE;
      tap_issued   <= '0;
      tap_returned <= '0;
      rz_issued    <= '0;
      rc_issued    <= '0;
      rec_issued   <= '0;
      rec_inflight <= '0;
      written      <= '0;
      out_count    <= '0;
      out_wr_ptr   <= '0;
      out_rd_ptr   <= '0;
      sigma2_ok    <= 1'b0;
    end else if (clear) begin
      state        <= ST_IDLE;
      tap_issued   <= '0;
      tap_returned <= '0;
      rz_issued    <= '0;
      rc_issued    <= '0;
      rec_issued   <= '0;
      rec_inflight <= '0;
      written      <= '0;
      out_count    <= '0;
      out_wr_ptr   <= '0;
      out_rd_ptr   <= '0;
      sigma2_ok    <= 1'b0;
    end else begin
      if (grant) begin
        unique case (req.kind)
          OP_FTAP: tap_issued <= tap_issued + 1'b1;
          OP_REC:  rec_issued <= rec_issued + 1'b1;
          OP_FRZ:  rz_issued <= rz_issued + 1'b1;
          default: rc_issued <= rc_issued + 1'b1;
        endcase
      end
      if (result_valid && (result_tag.kind == OP_FTAP)) tap_returned <= tap_returned + 1'b1;
      rec_inflight <= rec_inflight + CountW'(grant && (req.kind == OP_REC)) - CountW'(out_push);
      out_count <= out_count + OutCountW'(out_push) - OutCountW'(out_pop);
      if (out_push) out_wr_ptr <= out_wr_ptr + 1'b1;
      if (out_pop) begin
        out_rd_ptr <= out_rd_ptr + 1'b1;
        written    <= written + 1'b1;
      end
      if (sigma2_done) sigma2_ok <= 1'b1;

      unique case (state)
        ST_IDLE: begin
          tap_issued   <= '0;
          tap_returned <= '0;
          rz_issued    <= '0;
          rc_issued    <= '0;
          rec_issued   <= '0;
          written      <= '0;
          sigma2_ok    <= 1'b0;
          if (rel_fire) state <= job_sync.no_burst ? ST_NBWAIT : ST_WORK;
        end
        ST_WORK: begin
          if ((written == CountW'(ZLen)) && sigma2_ok && noise_ready) state <= ST_HAND;
        end
        ST_NBWAIT: begin
          if (comb_pre_free) state <= ST_HAND;
        end
        ST_HAND: begin
          if (comb_pre_job_ready) state <= ST_IDLE;
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // NOISE IN DB
  logic                        log_start;
  logic                        log_out_zero;
  logic signed [      DbW-1:0] log_out_db;
  logic signed [      DbW-1:0] noise_db;
  logic        [NoiseSumW-1:0] noise_sum;
  logic        [  Sigma2W-1:0] noise_mean;

  always_comb begin
    noise_sum = '0;
    for (int s = 0; s < NumStreams; s++) noise_sum = noise_sum + NoiseSumW'(job_chan.noise[s]);
    noise_mean = Sigma2W'((noise_sum + NoiseSumW'(NumStreams / 2)) >> StreamShift);
  end

  assign log_start = rel_fire && !job_sync.no_burst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_pending <= 1'b0;
      noise_ready <= 1'b0;
    end else if (clear) begin
      log_pending <= 1'b0;
      noise_ready <= 1'b0;
    end else if (log_start) begin
      log_pending <= 1'b1;
      noise_ready <= 1'b0;
    end else if (log_pending && log_out_valid) begin
      log_pending <= 1'b0;
      noise_ready <= 1'b1;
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
      .in_x     (noise_mean),
      .out_valid(log_out_valid),
      .out_zero (log_out_zero),
      .out_db   (log_out_db)
  );

  always_ff @(posedge clk) begin
    if (log_pending && log_out_valid) begin
      noise_db <= log_out_zero ? NoiseFloorDb
                : DbW'(int'(log_out_db) - FullScaleDb - GainStepDb * int'(job_desc.gain));
    end
  end

  // The covariance serves the reference unit only.
  logic unused_chan;
  assign unused_chan        = ^{job_chan.covariance, job_chan.cov_exp};

  // JOB TO THE PREFILTER
  assign comb_pre_job_valid = state == ST_HAND;
  assign comb_pre_job_desc  = job_desc;
  assign comb_pre_job_sync  = job_sync;
  assign job_done           = comb_pre_job_valid && comb_pre_job_ready;

  always_comb begin
    comb_pre_job_meas.snr_db = job_chan.snr_db;
    comb_pre_job_meas.cir_db = job_chan.cir_db;
    comb_pre_job_meas.noise_db = job_sync.no_burst ? NoiseFloorDb : noise_db;
    comb_pre_job_meas.freq_error = job_chan.freq_error;
    comb_pre_job_meas.low_quality = job_sync.no_burst
                                 || (int'(job_chan.snr_db) < 16 * int'(cfg_loop_quality));
    comb_pre_job_comb = '0;
    if (!job_sync.no_burst) begin
      comb_pre_job_comb.c      = c_final;
      comb_pre_job_comb.sigma2 = sigma2_value;
      comb_pre_job_comb.stream = stream_q;
    end
  end

endmodule
