// Testbench stand-in for the combiner: the ports and the buffer rules with the model's rounded results.
module comb_standin
  import pyr_pkg::*;
  import comb_tb_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic                                                           regs_dp_clear,
    input  global_config_t                                                 regs_comb_cfg,
    input  logic           [       1:0][LayoutFields-1:0][            7:0] regs_comb_layout,
    input  logic           [       1:0][      NumTsc-1:0][MidambleLen-1:0] regs_comb_midambles,
    output logic                                                           buf_load_free,
    input  logic                                                           load_buf_wr_en,
    input  logic           [  ZAddrW:0]                                    load_buf_wr_addr,
    input  ch_iq_t         [NumAnt-1:0]                                    load_buf_wr_data,
    input  logic                                                           load_buf_job_valid,
    output logic                                                           buf_load_job_ready,
    input  job_desc_t                                                      load_buf_job_desc,
    input  sync_result_t                                                   load_buf_job_sync,
    input  chan_result_t                                                   load_buf_job_chan,
    input  logic                                                           comb_pre_free,
    output logic                                                           comb_pre_wr_en,
    output logic           [ZAddrW-1:0]                                    comb_pre_wr_addr,
    output ch_iq_t                                                         comb_pre_wr_data,
    output logic                                                           comb_pre_job_valid,
    input  logic                                                           comb_pre_job_ready,
    output job_desc_t                                                      comb_pre_job_desc,
    output sync_result_t                                                   comb_pre_job_sync,
    output burst_meas_t                                                    comb_pre_job_meas,
    output comb_result_t                                                   comb_pre_job_comb
);

  typedef enum logic [1:0] {
    StandIdle,
    StandWait,
    StandWrite,
    StandOffer
  } stand_state_e;

  int unsigned fault_mode;
  int unsigned work_cycles;
  int faulted_job = -1;

  bit bank_full[2];
  job_desc_t bank_desc[2];
  sync_result_t bank_sync[2];
  chan_result_t bank_chan[2];
  int fill = 0;
  int proc = 0;
  int job = -1;
  int entry = 0;
  int unsigned timer = 0;
  stand_state_e state = StandIdle;

  initial begin
    if (!$value$plusargs("standin_fault=%d", fault_mode)) fault_mode = 0;
    if (!$value$plusargs("standin_cycles=%d", work_cycles)) work_cycles = 2600;
  end

  assign buf_load_free = rst_n && !regs_dp_clear && !bank_full[fill];
  assign buf_load_job_ready = buf_load_free;
  assign comb_pre_wr_en = rst_n && !regs_dp_clear && state == StandWrite && comb_pre_free;
  assign comb_pre_job_valid = rst_n && !regs_dp_clear && state == StandOffer;

  function automatic int find_job(input job_desc_t desc);
    for (int j = 0; j < num_jobs; j++) if (job_desc[j].timestamp == desc.timestamp) return j;
    return -1;
  endfunction

  function automatic logic signed [ChW-1:0] round16(input real x);
    real r;
    r = (x >= 0.0) ? x + 0.5 : x - 0.5;
    if (r > 32767.0) r = 32767.0;
    if (r < -32768.0) r = -32768.0;
    return ChW'($rtoi(r));
  endfunction

  function automatic ch_iq_t z_value(input int e);
    ch_iq_t v;
    real offset;
    offset = 0.0;
    // Fault 1 moves one strictly held burst by the root of 0.3 sigma2, past the 0.1 sigma2 tolerance.
    if (fault_mode == 1 && job == faulted_job) offset = $sqrt(0.3 * exp_sigma2[job]);
    v.i = round16(exp_z_re[job][e] + offset);
    v.q = round16(exp_z_im[job][e]);
    return v;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || regs_dp_clear) begin
      bank_full <= '{default: 1'b0};
      fill <= 0;
      proc <= 0;
      state <= StandIdle;
      job <= -1;
      entry <= 0;
      timer <= 0;
    end else begin
      if (load_buf_job_valid && buf_load_job_ready) begin
        bank_full[fill] <= 1'b1;
        bank_desc[fill] <= load_buf_job_desc;
        bank_sync[fill] <= load_buf_job_sync;
        bank_chan[fill] <= load_buf_job_chan;
        fill <= 1 - fill;
      end
      case (state)
        StandIdle: begin
          if (bank_full[proc]) begin
            job <= find_job(bank_desc[proc]);
            if (faulted_job < 0 && find_job(
                    bank_desc[proc]
                ) >= 2 && job_strict[find_job(
                    bank_desc[proc]
                )]) begin
              faulted_job <= find_job(bank_desc[proc]);
            end
            timer <= bank_sync[proc].no_burst ? 3 : work_cycles + $urandom_range(300, 0);
            entry <= 0;
            state <= StandWait;
          end
        end
        StandWait: begin
          if (timer > 0) timer <= timer - 1;
          else state <= bank_sync[proc].no_burst ? StandOffer : StandWrite;
        end
        StandWrite: begin
          if (comb_pre_free) begin
            if (entry + 1 >= exp_entries[job]) state <= StandOffer;
            entry <= entry + 1;
            // Fault 2 skips entry 5 of every burst.
            if (fault_mode == 2 && entry == 4) entry <= 6;
          end
        end
        StandOffer: begin
          if (comb_pre_job_ready) begin
            bank_full[proc] <= 1'b0;
            proc <= 1 - proc;
            state <= StandIdle;
          end
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    comb_pre_wr_addr = ZAddrW'(entry);
    comb_pre_wr_data = (job >= 0 && entry < ZLen) ? z_value(entry) : '0;
    comb_pre_job_desc = bank_desc[proc];
    comb_pre_job_sync = bank_sync[proc];
    comb_pre_job_meas = '0;
    comb_pre_job_meas.snr_db = bank_chan[proc].snr_db;
    comb_pre_job_meas.cir_db = bank_chan[proc].cir_db;
    comb_pre_job_meas.freq_error = bank_chan[proc].freq_error;
    comb_pre_job_meas.low_quality = bank_sync[proc].no_burst ||
        ($signed(bank_chan[proc].snr_db) < $signed({4'b0, regs_comb_cfg.loop_quality, 4'b0}));
    comb_pre_job_comb = '0;
    if (job >= 0 && !bank_sync[proc].no_burst) begin
      for (int k = 0; k < MaxTaps; k++) begin
        comb_pre_job_comb.c[k].i = round16(exp_c_re[job][k]);
        comb_pre_job_comb.c[k].q = round16(exp_c_im[job][k]);
      end
      comb_pre_job_comb.sigma2 = Sigma2W'($rtoi(exp_sigma2[job] + 0.5));
      comb_pre_job_comb.stream = 3'(exp_stream[job] + ((fault_mode == 3) ? 1 : 0));
    end
  end

endmodule
