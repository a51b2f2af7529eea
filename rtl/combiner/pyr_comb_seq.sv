// Recursion side of the combiner: training, prefilter solve and both decision-directed halves.
module pyr_comb_seq
  import pyr_pkg::*;
  import pyr_comb_pkg::*;
  import pyr_comb_stage_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  logic         [    LambdaW-1:0] cfg_lambda,
    // JOB OF THE FRONT BANK
    input  logic                           job_valid,
    input  job_desc_t                      job_desc,
    input  sync_result_t                   job_sync,
    input  chan_result_t                   job_chan,
    input  logic         [            7:0] job_train_start,
    input  logic         [            7:0] job_burst_len,
    input  logic         [MidambleLen-1:0] job_midamble,
    input  logic                           job_power_ok,
    input  logic         [    Sigma2W-1:0] job_power,
    // REFERENCE CHANNEL
    input  logic                           ref_out_valid,
    output logic                           ref_out_ready,
    input  taps_t                          ref_h_ref,
    input  logic         [            2:0] ref_stream,
    // RECURSION
    output logic                           rls_init_valid,
    input  logic                           rls_init_ready,
    output logic         [    LambdaW-1:0] rls_init_lambda,
    output logic         [    Sigma2W-1:0] rls_init_power,
    output logic                           rls_upd_valid,
    input  logic                           rls_upd_ready,
    output comb_vec_t                      rls_upd_x,
    output ch_iq_t                         rls_upd_d,
    input  logic                           rls_upd_done,
    input  weights_t                       rls_weights,
    // PREFILTER SOLVER
    output logic                           sol_in_valid,
    input  logic                           sol_in_ready,
    output taps_t                          sol_in_taps,
    output logic         [      TapsW-1:0] sol_in_num_taps,
    output logic         [    Sigma2W-1:0] sol_in_sigma2,
    input  logic                           sol_out_valid,
    output logic                           sol_out_ready,
    input  ch_iq_t       [     FfTaps-1:0] sol_ff_right,
    input  logic signed  [     ShiftW-1:0] sol_shift_right,
    input  ch_iq_t       [     FfTaps-1:0] sol_ff_left,
    input  logic signed  [     ShiftW-1:0] sol_shift_left,
    input  taps_t                          sol_b_right,
    input  taps_t                          sol_b_left,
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
    // FINAL WEIGHTS TO THE RECOMBINATION
    output logic                           rel_valid,
    input  logic                           rel_ready,
    output weights_t                       rel_weights,
    output logic         [            2:0] rel_stream
);

  localparam int unsigned NumStreams = 2 * NumAnt;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_INIT,
    ST_TRAIN,
    ST_TAPS,
    ST_SOLVE,
    ST_PASS,
    ST_RELEASE
  } seq_state_e;

  seq_state_e             state;

  // JOB GEOMETRY
  logic       [TapsW-1:0] num_taps;
  logic       [      4:0] train_count;
  logic       [      7:0] burst_len;
  logic       [      7:0] first_entry;
  logic       [      7:0] right_steps;
  logic       [      7:0] left_steps;

  assign num_taps = taps_of(job_desc.num_taps);
  assign train_count = train_count_of(num_taps);
  assign burst_len = (job_burst_len > 8'(BurstSymbols)) ? 8'(BurstSymbols) : job_burst_len;
  assign first_entry = first_train_entry_of(job_train_start, num_taps);
  assign right_steps       = (burst_len > job_train_start + 8'(MidambleLen))
                           ? burst_len - job_train_start - 8'(MidambleLen) : 8'd0;
  assign left_steps = job_train_start;

  // Decision entries: z[m] of the right half is burst symbol t + 26 + m, of the left half
  // symbol t + L - 2 - m, whose newest sample lines up with the reversed channel.
  function automatic logic [ZAddrW-1:0] pass_entry(input logic left, input logic [7:0] start,
                                                   input logic [TapsW-1:0] taps,
                                                   input logic [CountW-1:0] step);
    if (left) return start + 8'(taps) + 8'(ZPad) - 8'd2 - step;
    return start + 8'(MidambleLen + ZPad) + step;
  endfunction

  // COUNTERS
  // Updates are counted over the training, then over both halves together, so the weight copy
  // and the staging slots carry on from the right half into the left one.
  logic [CountW-1:0] fire_count;
  logic [CountW-1:0] done_count;
  logic [CountW-1:0] copy_count;  // updates held in weights_q
  logic [CountW-1:0] fetch_count;  // of the training or of the current half
  logic [CountW-1:0] update_total;
  logic [CountW-1:0] tap_issued;
  logic [CountW-1:0] tap_returned;
  logic [CountW-1:0] rz_issued;
  logic [CountW-1:0] rc_issued;

  // DECISION-DIRECTED STATE
  logic pass_left;
  logic [CountW-1:0] pass_base;  // updates of the halves before this one
  logic [CountW-1:0] pass_steps;
  logic [CountW-1:0] z_total;
  logic [CountW-1:0] z_next;
  logic [CountW-1:0] z_written;
  logic [CountW-1:0] z_ready;
  logic [CountW-1:0] z_need;
  logic [CountW-1:0] decision_next;
  logic fb_issued;
  logic dpart_issued;
  logic ylo_issued;
  logic yhi_issued;
  logic c0_p1_issued;
  logic [2:0] history[MaxTaps];  // most recent decision first
  ch_iq_t z_ring[ZRingDepth];
  dot_sum_t y_lo_q;
  dot_sum_t fb_q;
  dot_sum_t dpart_q;
  dot_sum_t c0_p1_q;
  logic slicer_slot;
  logic point_valid;
  logic [2:0] point;
  logic slicer_d_valid;
  ch_iq_t slicer_d;
  logic slicer_start;
  logic pass_active;
  logic pass_switch;
  logic pass_finished;

  assign pass_active = state == ST_PASS;
  assign z_total = (pass_steps == '0) ? '0 : pass_steps + CountW'(FfTaps - 1);
  assign z_need = pass_base + ((z_next > CountW'(ZLag)) ? z_next - CountW'(ZLag) : '0);
  assign z_ready = z_written + CountW'(result_valid && (result_tag.kind == OP_Z));

  // WEIGHT COPY
  // z[m] reads the copy one cycle after its issue, so the copy may move on only once every z
  // that needs the held weights has been issued. The recursion's weights of one update stay on
  // its output for at least 19 cycles, which leaves room for that wait.
  weights_t              weights_q;
  logic                  weights_avail;
  logic                  latch_ok;
  logic                  latch_now;
  logic     [CountW-1:0] copy_next;

  assign weights_avail = rls_upd_done ? (done_count == copy_count)
                                      : (done_count == copy_count + 1'b1);
  assign latch_ok = (state == ST_TRAIN)
                 || (pass_active && ((z_next == z_total) || (z_need > copy_count)));
  assign latch_now = latch_ok && weights_avail;
  assign copy_next = copy_count + CountW'(latch_now);

  always_ff @(posedge clk) begin
    if (latch_now) weights_q <= rls_weights;
  end

  // UPDATE STAGING
  // Two slots, indexed by the update number, so the next input and reference gather while the
  // recursion takes the current update.
  comb_vec_t              stage_x        [2];
  ch_iq_t                 stage_d        [2];
  logic      [       1:0] stage_x_ok;
  logic      [       1:0] stage_d_ok;
  logic                   fire_slot;
  logic                   op_stage_fetch;
  logic                   upd_fire;
  logic                   fetch_ok;
  logic      [CountW-1:0] fetch_global;

  assign fire_slot = fire_count[0];
  assign rls_upd_x = stage_x[fire_slot];
  assign rls_upd_d = stage_d[fire_slot];
  assign rls_upd_valid = ((state == ST_TRAIN) || pass_active) && (fire_count < update_total)
                      && stage_x_ok[fire_slot] && stage_d_ok[fire_slot];
  assign upd_fire = rls_upd_valid && rls_upd_ready;
  assign fetch_global = pass_base + fetch_count;
  assign fetch_ok = fetch_global < fire_count + CountW'(2);

  // DIRECTION DATA
  taps_t                    c_train;
  taps_t                    h_ref_q;
  taps_t                    c_dir;
  taps_t                    b_dir;
  ch_iq_t      [FfTaps-1:0] ff_dir;
  logic signed [ShiftW-1:0] shift_dir;
  logic                     sol_ok;

  assign sol_ok = sol_out_valid;

  always_comb begin
    c_dir = '0;
    for (int k = 0; k < MaxTaps; k++) begin
      if (TapsW'(k) < num_taps) begin
        c_dir[k] = pass_left ? tap_reversed(c_train, num_taps, TapsW'(k)) : c_train[k];
      end
    end
    b_dir     = pass_left ? sol_b_left : sol_b_right;
    ff_dir    = pass_left ? sol_ff_left : sol_ff_right;
    shift_dir = pass_left ? sol_shift_left : sol_shift_right;
  end

  // ISSUE
  // The taps are issued from the cycle of the last training update's done, whose weights reach
  // the copy at the end of that cycle.
  logic trained_soon;
  logic taps_ready;
  logic yhi_ok;
  logic z_ok;

  assign trained_soon = (state == ST_TRAIN) && ((done_count == CountW'(train_count))
                     || (rls_upd_done && (done_count + 1'b1 == CountW'(train_count))));
  assign taps_ready = (tap_returned == CountW'(num_taps))
                   || ((tap_returned + 1'b1 == CountW'(num_taps))
                       && result_valid && (result_tag.kind == OP_CTAP));
  assign yhi_ok = sol_ok && fb_issued && dpart_issued && ylo_issued && !yhi_issued
               && c0_p1_issued && (decision_next < pass_steps)
               && (z_ready >= decision_next + CountW'(FfTaps))
               && (pass_base + decision_next < fire_count + CountW'(2));
  assign z_ok = (z_next < z_total) && (z_next < decision_next + CountW'(ZRingDepth))
             && (z_need == copy_next);

  always_comb begin
    req       = '0;
    req.index = '0;
    unique case (state)
      ST_INIT, ST_TRAIN, ST_TAPS: begin
        if ((state != ST_TAPS) && !trained_soon) begin
          if ((fetch_count < CountW'(train_count)) && fetch_ok) begin
            req.valid = 1'b1;
            req.kind  = OP_DTRAIN;
            req.index = fetch_count;
            req.read  = 1'b1;
            req.entry = first_entry + fetch_count;
          end
        end else if (tap_issued < CountW'(num_taps)) begin
          req.valid = 1'b1;
          req.kind  = OP_CTAP;
          req.index = tap_issued;
        end else if ((rc_issued < rz_issued) && taps_ready) begin
          req.valid = 1'b1;
          req.kind  = OP_RC;
          req.index = rc_issued;
        end else if ((rz_issued < CountW'(train_count))
                     && (rz_issued < rc_issued + CountW'(ZAhead))) begin
          req.valid = 1'b1;
          req.kind  = OP_RZ;
          req.index = rz_issued;
          req.read  = 1'b1;
          req.entry = first_entry + rz_issued;
        end
      end
      ST_PASS: begin
        if (pass_active && yhi_ok) begin
          req.valid = 1'b1;
          req.kind  = OP_YHI;
          req.index = decision_next;
        end else if (z_ok) begin
          req.valid = 1'b1;
          req.kind  = OP_Z;
          req.index = z_next;
          req.read  = 1'b1;
          req.entry = pass_entry(pass_left, job_train_start, num_taps, z_next);
        end else if (sol_ok && !fb_issued && (decision_next < pass_steps)) begin
          req.valid = 1'b1;
          req.kind  = OP_FB;
          req.index = decision_next;
        end else if (!dpart_issued && (decision_next < pass_steps)) begin
          req.valid = 1'b1;
          req.kind  = OP_DPART;
          req.index = decision_next;
        end else if (sol_ok && !ylo_issued && (decision_next < pass_steps)
                     && (z_ready >= decision_next + CountW'(FfTaps / 2))) begin
          req.valid = 1'b1;
          req.kind  = OP_YLO;
          req.index = decision_next;
        end else if (!c0_p1_issued) begin
          req.valid = 1'b1;
          req.kind  = OP_C0P1;
        end else if ((fetch_count < pass_steps) && fetch_ok) begin
          req.valid = 1'b1;
          req.kind  = OP_FETCH;
          req.index = fetch_global;
          req.read  = 1'b1;
          req.entry = pass_entry(pass_left, job_train_start, num_taps, fetch_count);
        end
      end
      default: ;
    endcase
  end

  // OPERANDS
  always_comb begin
    op_a = '0;
    op_b = '0;
    unique case (op_kind)
      OP_DTRAIN, OP_RC: begin
        for (int k = 0; k < MaxTaps; k++) begin
          if (TapsW'(k) < num_taps) begin
            op_a[k] = point_q16(
                train_point(job_midamble, 5'(op_index) + 5'(num_taps) - 5'd1 - 5'(k)), 1'b1);
            op_b[k] = (op_kind == OP_RC) ? c_train[k] : h_ref_q[k];
          end
        end
      end
      OP_CTAP: begin
        for (int s = 0; s < NumStreams; s++) begin
          op_a[s] = weights_q[s];
          op_b[s] = tap_at(job_chan.h[s], op_index[TapsW-1:0]);
        end
      end
      OP_YLO, OP_YHI: begin
        for (int l = 0; l < FfTaps / 2; l++) begin
          op_a[l] = widen(ff_dir[(op_kind==OP_YHI?FfTaps/2 : 0)+l]);
          op_b[l] = z_ring[ZRingW'(op_index)+ZRingW'(l)+((op_kind==OP_YHI)?ZRingW'(FfTaps/2) : '0)];
        end
      end
      OP_FB, OP_DPART: begin
        for (int k = 1; k < MaxTaps; k++) begin
          if (TapsW'(k) < num_taps) begin
            op_a[k] = point_q16(history[k-1], 1'b1);
            op_b[k] = (op_kind == OP_FB) ? b_dir[k] : c_dir[k];
          end
        end
      end
      OP_C0P1: begin
        op_a[0] = point_q16(3'd1, 1'b1);
        op_b[0] = c_dir[0];
      end
      default: begin
        op_a = weights_q;
        op_b = op_x;
      end
    endcase
  end

  // RESULTS
  ch_iq_t result_round;

  assign result_round = round_dot(result_sum);
  assign slicer_start = result_valid && (result_tag.kind == OP_YHI);

  always_ff @(posedge clk) begin
    if (result_valid && (result_tag.kind == OP_YLO)) y_lo_q <= result_sum;
    if (result_valid && (result_tag.kind == OP_FB)) fb_q <= result_sum;
    if (result_valid && (result_tag.kind == OP_DPART)) dpart_q <= result_sum;
    if (result_valid && (result_tag.kind == OP_C0P1)) c0_p1_q <= result_sum;
    if (result_valid && (result_tag.kind == OP_Z))
      z_ring[ZRingW'(result_tag.index)] <= result_round;
    if (slicer_start) slicer_slot <= pass_base[0] ^ result_tag.index[0];
    if (state == ST_IDLE) begin
      c_train <= '0;
    end else if (result_valid && (result_tag.kind == OP_CTAP)) begin
      c_train[result_tag.index[TapsW-1:0]] <= result_round;
    end
    if (ref_out_valid && ref_out_ready) begin
      h_ref_q    <= ref_h_ref;
      rel_stream <= ref_stream;
    end
  end

  // STAGING WRITES
  always_ff @(posedge clk) begin
    if (op_stage_fetch) stage_x[op_index[0]] <= op_x;
    if (result_valid && (result_tag.kind == OP_DTRAIN))
      stage_d[result_tag.index[0]] <= result_round;
    if (slicer_d_valid) stage_d[slicer_slot] <= slicer_d;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_stage_fetch <= 1'b0;
    end else if (clear) begin
      op_stage_fetch <= 1'b0;
    end else begin
      op_stage_fetch <= grant && ((req.kind == OP_DTRAIN) || (req.kind == OP_FETCH));
    end
  end

  // SLICER
  pyr_comb_slicer u_slicer (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .in_valid       (slicer_start),
      .in_y_lo        (y_lo_q),
      .in_y_hi        (result_sum),
      .in_fb          (fb_q),
      .in_dpart       (dpart_q),
      .in_c0_p1       (c0_p1_q),
      .in_c0          (c_dir[0]),
      .in_b0          (b_dir[0]),
      .in_shift       (shift_dir),
      .in_modulation  (job_sync.modulation),
      .out_point_valid(point_valid),
      .out_point      (point),
      .out_d_valid    (slicer_d_valid),
      .out_d          (slicer_d)
  );

  // TRAINING RESIDUAL
  logic               resid_done;
  logic [Sigma2W-1:0] sigma2_train;
  logic               resid_start;

  assign resid_start = (state == ST_TRAIN) && (done_count == CountW'(train_count));

  pyr_comb_resid u_resid (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .start  (resid_start),
      .pairs  (train_count),
      .dof    (5'(MidambleLen + 1) - 5'(2 * num_taps)),
      .z_valid(result_valid && (result_tag.kind == OP_RZ)),
      .z      (result_round),
      .c_valid(result_valid && (result_tag.kind == OP_RC)),
      .c_sum  (result_round),
      .done   (resid_done),
      .sigma2 (sigma2_train)
  );

  // SEQUENCE
  logic start_job;

  assign start_job = (state == ST_IDLE) && job_valid && !job_sync.no_burst && job_power_ok
                  && ref_out_valid;
  assign pass_switch = pass_active && !pass_left && (decision_next == pass_steps)
                    && (fetch_count == pass_steps);
  assign pass_finished = pass_active && pass_left && (decision_next == pass_steps)
                      && (fire_count == update_total) && (done_count == update_total)
                      && (copy_count == update_total) && sol_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      fire_count    <= '0;
      done_count    <= '0;
      copy_count    <= '0;
      fetch_count   <= '0;
      update_total  <= '0;
      tap_issued    <= '0;
      tap_returned  <= '0;
      rz_issued     <= '0;
      rc_issued     <= '0;
      stage_x_ok    <= '0;
      stage_d_ok    <= '0;
      pass_left     <= 1'b0;
      pass_base     <= '0;
      pass_steps    <= '0;
      z_next        <= '0;
      z_written     <= '0;
      decision_next <= '0;
      fb_issued     <= 1'b0;
      dpart_issued  <= 1'b0;
      ylo_issued    <= 1'b0;
      yhi_issued    <= 1'b0;
      c0_p1_issued  <= 1'b0;
      for (int k = 0; k < MaxTaps; k++) history[k] <= '0;
    end else if (clear) begin
      state         <= ST_IDLE;
      fire_count    <= '0;
      done_count    <= '0;
      copy_count    <= '0;
      fetch_count   <= '0;
      update_total  <= '0;
      tap_issued    <= '0;
      tap_returned  <= '0;
      rz_issued     <= '0;
      rc_issued     <= '0;
      stage_x_ok    <= '0;
      stage_d_ok    <= '0;
      pass_left     <= 1'b0;
      pass_base     <= '0;
      pass_steps    <= '0;
      z_next        <= '0;
      z_written     <= '0;
      decision_next <= '0;
      fb_issued     <= 1'b0;
      dpart_issued  <= 1'b0;
      ylo_issued    <= 1'b0;
      yhi_issued    <= 1'b0;
      c0_p1_issued  <= 1'b0;
      for (int k = 0; k < MaxTaps; k++) history[k] <= '0;
    end else begin
      // issues
      if (grant) begin
        unique case (req.kind)
          OP_DTRAIN, OP_FETCH: fetch_count <= fetch_count + 1'b1;
          OP_CTAP: tap_issued <= tap_issued + 1'b1;
          OP_RZ: rz_issued <= rz_issued + 1'b1;
          OP_RC: rc_issued <= rc_issued + 1'b1;
          OP_Z: z_next <= z_next + 1'b1;
          OP_FB: fb_issued <= 1'b1;
          OP_DPART: dpart_issued <= 1'b1;
          OP_YLO: ylo_issued <= 1'b1;
          OP_YHI: yhi_issued <= 1'b1;
          OP_C0P1: c0_p1_issued <= 1'b1;
          default: ;
        endcase
      end
      if (result_valid && (result_tag.kind == OP_CTAP)) tap_returned <= tap_returned + 1'b1;
      if (result_valid && (result_tag.kind == OP_Z)) z_written <= z_written + 1'b1;

      // updates
      if (op_stage_fetch) stage_x_ok[op_index[0]] <= 1'b1;
      if (result_valid && (result_tag.kind == OP_DTRAIN)) stage_d_ok[result_tag.index[0]] <= 1'b1;
      if (slicer_d_valid) stage_d_ok[slicer_slot] <= 1'b1;
      if (upd_fire) begin
        stage_x_ok[fire_slot] <= 1'b0;
        stage_d_ok[fire_slot] <= 1'b0;
        fire_count            <= fire_count + 1'b1;
      end
      if (rls_upd_done) done_count <= done_count + 1'b1;
      if (latch_now) copy_count <= copy_count + 1'b1;

      // decisions
      if (point_valid) begin
        decision_next <= decision_next + 1'b1;
        fb_issued     <= 1'b0;
        dpart_issued  <= 1'b0;
        ylo_issued    <= 1'b0;
        yhi_issued    <= 1'b0;
        history[0]    <= point;
        for (int k = 1; k < MaxTaps; k++) history[k] <= history[k-1];
      end

      unique case (state)
        ST_IDLE: begin
          fire_count   <= '0;
          done_count   <= '0;
          copy_count   <= '0;
          fetch_count  <= '0;
          stage_x_ok   <= '0;
          stage_d_ok   <= '0;
          pass_base    <= '0;
          update_total <= CountW'(train_count);
          tap_issued   <= '0;
          tap_returned <= '0;
          rz_issued    <= '0;
          rc_issued    <= '0;
          if (job_valid && job_sync.no_burst) state <= ST_RELEASE;
          else if (start_job) state <= ST_INIT;
        end
        ST_INIT: begin
          if (rls_init_ready) state <= ST_TRAIN;
        end
        ST_TRAIN: begin
          if (resid_start) state <= ST_TAPS;
        end
        ST_TAPS: begin
          if (resid_done) state <= ST_SOLVE;
        end
        ST_SOLVE: begin
          if (sol_in_ready) begin
            state         <= ST_PASS;
            fire_count    <= '0;
            done_count    <= '0;
            copy_count    <= '0;
            fetch_count   <= '0;
            stage_x_ok    <= '0;
            stage_d_ok    <= '0;
            update_total  <= right_steps + left_steps;
            pass_left     <= right_steps == '0;
            pass_base     <= '0;
            pass_steps    <= (right_steps == '0) ? left_steps : right_steps;
            z_next        <= '0;
            z_written     <= '0;
            decision_next <= '0;
            fb_issued     <= 1'b0;
            dpart_issued  <= 1'b0;
            ylo_issued    <= 1'b0;
            yhi_issued    <= 1'b0;
            c0_p1_issued  <= 1'b0;
            for (int k = 0; k < MaxTaps; k++) begin
              history[k] <=
                  train_point(job_midamble, (right_steps == '0) ? 5'(k) : 5'(MidambleLen - 1 - k));
            end
          end
        end
        ST_PASS: begin
          if (pass_switch) begin
            pass_left     <= 1'b1;
            pass_base     <= right_steps;
            pass_steps    <= left_steps;
            fetch_count   <= '0;
            z_next        <= '0;
            z_written     <= '0;
            decision_next <= '0;
            fb_issued     <= 1'b0;
            dpart_issued  <= 1'b0;
            ylo_issued    <= 1'b0;
            yhi_issued    <= 1'b0;
            c0_p1_issued  <= 1'b0;
            for (int k = 0; k < MaxTaps; k++) history[k] <= train_point(job_midamble, 5'(k));
          end else if (pass_finished) begin
            state <= rel_ready ? ST_IDLE : ST_RELEASE;
          end
        end
        ST_RELEASE: begin
          if (rel_ready) state <= ST_IDLE;
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // Only L, the modulation and the taps matter here, the rest travels with the job.
  logic unused_job;
  assign unused_job      = ^{job_desc, job_sync, job_chan, op_index[ZAddrW-1:5]};

  // HANDSHAKES TO THE PARTS
  assign ref_out_ready   = start_job;
  assign rls_init_valid  = state == ST_INIT;
  assign rls_init_lambda = cfg_lambda;
  assign rls_init_power  = job_power;
  assign sol_in_valid    = state == ST_SOLVE;
  assign sol_in_taps     = c_train;
  assign sol_in_num_taps = num_taps;
  assign sol_in_sigma2   = sigma2_train;
  assign sol_out_ready   = rel_valid && rel_ready && !job_sync.no_burst;
  assign rel_valid       = (state == ST_RELEASE) || pass_finished;
  assign rel_weights     = weights_q;

endmodule
