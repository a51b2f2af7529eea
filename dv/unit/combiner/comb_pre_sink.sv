module comb_pre_sink
  import pyr_pkg::*;
  import comb_tb_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      regs_dp_clear,
    output logic                      comb_pre_free,
    input  logic                      comb_pre_wr_en,
    input  logic         [ZAddrW-1:0] comb_pre_wr_addr,
    input  ch_iq_t                    comb_pre_wr_data,
    input  logic                      comb_pre_job_valid,
    output logic                      comb_pre_job_ready,
    input  job_desc_t                 comb_pre_job_desc,
    input  sync_result_t              comb_pre_job_sync,
    input  burst_meas_t               comb_pre_job_meas,
    input  comb_result_t              comb_pre_job_comb
);

  // SETTINGS
  // Like the prefilter, each bank stays full for a while after its job is taken. The free gate
  // also drops at random between jobs, and at any moment with free_anytime, because the sender
  // must not write while free is low. Ready is never high while free is low, as in the prefilter.
  bit clean = 1'b1;  // free and ready always high, banks released at once
  int unsigned free_pct = 100;
  int unsigned ready_pct = 100;
  int unsigned hold_max = 0;
  bit free_anytime = 1'b0;

  // STATUS
  capture_t captures[$];
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned writes_total = 0;
  int unsigned jobs_taken = 0;
  int unsigned partial_dropped = 0;
  int unsigned free_low_in_burst = 0;  // times the gate fell while the combiner was writing
  int unsigned stalled_cycles = 0;  // valid high and ready low
  longint unsigned pressure = 0;  // cycles with free or ready held low
  longint unsigned cycle = 0;

  bit bank_full[2];
  int unsigned bank_timer[2];
  int fill = 0;
  bit gate = 1'b1;
  int unsigned gate_left = 0;
  bit ready_gate = 1'b1;
  capture_t image;
  bit valid_seen = 1'b0;
  bit hold_pending = 1'b0;
  job_desc_t held_desc;
  sync_result_t held_sync;
  burst_meas_t held_meas;
  comb_result_t held_comb;
  bit in_reset;
  bit rst_n_q = 1'b0;

  assign in_reset = !rst_n || regs_dp_clear;

  initial begin
    comb_pre_free = 1'b0;
    comb_pre_job_ready = 1'b0;
    clear_state();
  end

  function automatic void fault(input string text);
    errors++;
    $error("prefilter sink: %s", text);
  endfunction

  function automatic void clear_image();
    image.writes = 0;
    for (int e = 0; e < ZLen; e++) begin
      image.written[e] = 0;
      image.z[e] = '0;
    end
    valid_seen = 1'b0;
  endfunction

  function automatic void clear_state();
    bank_full = '{default: 1'b0};
    bank_timer = '{default: 0};
    fill = 0;
    gate = 1'b1;
    gate_left = 0;
    hold_pending = 1'b0;
    clear_image();
  endfunction

  task automatic pop(output capture_t capture, output bit found);
    found = captures.size() != 0;
    if (found) capture = captures.pop_front();
  endtask

  // MONITOR
  always @(posedge clk) begin
    cycle   <= cycle + 1;
    rst_n_q <= rst_n;
    if (in_reset) begin
      if (image.writes > 0 || valid_seen) partial_dropped++;
      clear_state();
    end else begin
      if (!comb_pre_free || (comb_pre_job_valid && !comb_pre_job_ready)) pressure++;

      if (comb_pre_wr_en === 1'b1) begin
        int entry;
        writes_total++;
        checks++;
        if (!comb_pre_free)
          fault($sformatf("write to entry %0d while free is low", comb_pre_wr_addr));
        entry = int'(comb_pre_wr_addr);
        checks++;
        if (entry >= ZLen) begin
          fault($sformatf("write to entry %0d", entry));
        end else begin
          image.z[entry] = comb_pre_wr_data;
          image.written[entry]++;
          image.writes++;
        end
        checks++;
        if (valid_seen) fault($sformatf("write to entry %0d while the job is on offer", entry));
      end

      if (hold_pending) begin
        checks++;
        if (comb_pre_job_valid !== 1'b1 || comb_pre_job_desc !== held_desc ||
            comb_pre_job_sync !== held_sync || comb_pre_job_meas !== held_meas ||
            comb_pre_job_comb !== held_comb) begin
          fault("job dropped or changed before the prefilter took it");
        end
      end
      hold_pending = comb_pre_job_valid && !comb_pre_job_ready;
      held_desc = comb_pre_job_desc;
      held_sync = comb_pre_job_sync;
      held_meas = comb_pre_job_meas;
      held_comb = comb_pre_job_comb;
      if (comb_pre_job_valid === 1'b1 && !valid_seen) begin
        valid_seen = 1'b1;
        image.valid_cycle = cycle;
        image.pressure = pressure;
      end
      if (comb_pre_job_valid && !comb_pre_job_ready) stalled_cycles++;

      if (comb_pre_job_valid === 1'b1 && comb_pre_job_ready) begin
        checks++;
        if (bank_full[fill]) fault("job taken into a full bank");
        image.desc = comb_pre_job_desc;
        image.sync = comb_pre_job_sync;
        image.meas = comb_pre_job_meas;
        image.comb = comb_pre_job_comb;
        image.take_cycle = cycle;
        captures.push_back(image);
        jobs_taken++;
        hold_pending = 1'b0;
        bank_full[fill] = 1'b1;
        bank_timer[fill] = clean ? 0 : $urandom_range(hold_max, 0);
        fill ^= 1;
        clear_image();
      end
    end
  end

  // DRIVER
  always @(negedge clk) begin
    if (in_reset) begin
      comb_pre_free = 1'b0;
      comb_pre_job_ready = 1'b0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (bank_full[b]) begin
          if (bank_timer[b] == 0) bank_full[b] = 1'b0;
          else bank_timer[b]--;
        end
      end
      if (clean) begin
        gate = 1'b1;
        ready_gate = 1'b1;
      end else begin
        if (gate_left > 0) begin
          gate_left--;
        end else if (free_anytime || image.writes == 0 || !gate) begin
          gate = ($urandom_range(99, 0) < free_pct);
          gate_left = $urandom_range(40, 1);
          if (!gate && image.writes > 0) free_low_in_burst++;
        end
        ready_gate = ($urandom_range(99, 0) < ready_pct);
      end
      comb_pre_free = !bank_full[fill] && gate;
      comb_pre_job_ready = comb_pre_free && ready_gate;
    end
  end

endmodule
