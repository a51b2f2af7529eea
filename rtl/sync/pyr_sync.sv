// Sync and detection: midamble search, modulation and TSC detection, timing and no-burst decision.
module pyr_sync
  import pyr_pkg::*;
  import pyr_sync_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      regs_dp_clear,
    // SETTINGS AND TABLES
    input  global_config_t                                            regs_sync_cfg,
    input  logic             [1:0][      NumTsc-1:0][MidambleLen-1:0] regs_sync_midambles,
    input  logic             [1:0][LayoutFields-1:0][            7:0] regs_sync_layout,
    input  logic             [1:0][       TapsW-1:0]                  regs_sync_num_taps,
    // JOBS IN
    input  logic                                                      sched_sync_job_valid,
    output logic                                                      sched_sync_job_ready,
    input  job_desc_t                                                 sched_sync_job_desc,
    // BURST MEMORY
    output logic                                                      sync_bmem_rd_valid,
    input  logic                                                      sync_bmem_rd_ready,
    output bmem_read_t                                                sync_bmem_rd_req,
    input  logic                                                      bmem_sync_rd_valid,
    input  ant_iq_t                                                   bmem_sync_rd_data,
    // JOBS OUT
    output logic                                                      sync_est_job_valid,
    input  logic                                                      sync_est_job_ready,
    output job_desc_t                                                 sync_est_job_desc,
    output sync_result_t                                              sync_est_job_result,
    output starts_t                                                   sync_est_job_starts,
    // RELEASE AND TIMING
    output logic                                                      sync_est_release_valid,
    output region_t                                                   sync_est_release_region,
    output logic                                                      sync_resamp_timing_valid,
    output timing_estimate_t                                          sync_resamp_timing
);

  localparam int unsigned RamW = NumRot * NumAnt * 2 * XW;
  localparam int unsigned RamDepth = 256;
  localparam int unsigned TrainingField = 2;

  if (NumAnt != 1 && NumAnt != 4) begin : g_bad_ant
    $fatal(1, "pyr_sync: NumAnt must be 1 or 4");
  end

  // TABLES
  logic [1:0][7:0] training_start;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign training_start[b] = regs_sync_layout[b][TrainingField];
  end

  // LOAD
  logic                                    load_ram_wr_en;
  logic      [     7:0]                    load_ram_wr_addr;
  logic      [RamW-1:0]                    load_ram_wr_data;
  logic                                    corr_load_release;
  logic      [     1:0]                    load_bank_full;
  job_desc_t [     1:0]                    load_bank_desc;
  logic      [     1:0][RegionEnergyW-1:0] load_bank_energy;

  pyr_sync_load #(
      .NumAnt(NumAnt)
  ) u_load (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_dp_clear           (regs_dp_clear),
      .sched_sync_job_valid    (sched_sync_job_valid),
      .sched_sync_job_ready    (sched_sync_job_ready),
      .sched_sync_job_desc     (sched_sync_job_desc),
      .sync_load_training_start(training_start),
      .sync_bmem_rd_valid      (sync_bmem_rd_valid),
      .sync_bmem_rd_ready      (sync_bmem_rd_ready),
      .sync_bmem_rd_req        (sync_bmem_rd_req),
      .bmem_sync_rd_valid      (bmem_sync_rd_valid),
      .bmem_sync_rd_data       (bmem_sync_rd_data),
      .load_ram_wr_en          (load_ram_wr_en),
      .load_ram_wr_addr        (load_ram_wr_addr),
      .load_ram_wr_data        (load_ram_wr_data),
      .corr_load_release       (corr_load_release),
      .load_bank_full          (load_bank_full),
      .load_bank_desc          (load_bank_desc),
      .load_bank_energy        (load_bank_energy)
  );

  // PING-PONG BUFFER
  logic            corr_ram_rd_en;
  logic [     7:0] corr_ram_rd_addr;
  logic [RamW-1:0] ram_corr_rd_data;

  pyr_ram_1r1w #(
      .DEPTH(RamDepth),
      .WIDTH(RamW)
  ) u_region_ram (
      .clk    (clk),
      .wr_en  (load_ram_wr_en),
      .wr_addr(load_ram_wr_addr),
      .wr_data(load_ram_wr_data),
      .rd_en  (corr_ram_rd_en),
      .rd_addr(corr_ram_rd_addr),
      .rd_data(ram_corr_rd_data)
  );

  // JOB CONTROL
  // One job is searched at a time, from the start of its passes until its result is taken.
  logic                     comp_bank_q;
  logic                     comp_busy_q;
  logic                     sync_start;
  logic                     result_take;
  job_desc_t                comp_desc;
  logic         [TapsW-1:0] comp_taps;
  logic         [SpanW-1:0] comp_span;
  logic                     decide_sync_valid;
  logic                     decide_sync_ready;
  sync_result_t             decide_sync_result;
  starts_t                  decide_sync_starts;

  assign sync_start = !comp_busy_q && load_bank_full[comp_bank_q] && !regs_dp_clear;
  assign comp_desc  = load_bank_desc[comp_bank_q];
  assign comp_taps  = regs_sync_num_taps[comp_desc.table_bank];
  assign comp_span  = (comp_taps == '0) ? SpanW'(MaxSpan) : {comp_taps, 1'b0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_bank_q <= 1'b0;
      comp_busy_q <= 1'b0;
    end else if (regs_dp_clear) begin
      comp_bank_q <= 1'b0;
      comp_busy_q <= 1'b0;
    end else if (sync_start) begin
      comp_busy_q <= 1'b1;
    end else if (result_take) begin
      comp_busy_q <= 1'b0;
      comp_bank_q <= !comp_bank_q;
    end
  end

  assign corr_load_release = result_take;

  // CORRELATOR
  logic                  corr_decide_valid;
  logic [     PassW-1:0] corr_decide_pass;
  logic [      LagW-1:0] corr_decide_lag;
  logic [LagEnergyW-1:0] corr_decide_energy;

  pyr_sync_corr #(
      .NumAnt(NumAnt)
  ) u_corr (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_dp_clear      (regs_dp_clear),
      .sync_corr_start    (sync_start),
      .sync_corr_bank     (comp_bank_q),
      .sync_corr_midambles(regs_sync_midambles[comp_desc.table_bank]),
      .corr_ram_rd_en     (corr_ram_rd_en),
      .corr_ram_rd_addr   (corr_ram_rd_addr),
      .ram_corr_rd_data   (ram_corr_rd_data),
      .corr_decide_valid  (corr_decide_valid),
      .corr_decide_pass   (corr_decide_pass),
      .corr_decide_lag    (corr_decide_lag),
      .corr_decide_energy (corr_decide_energy)
  );

  // DECISIONS
  logic [WinAddrW-1:0] comp_mid_nominal;

  assign comp_mid_nominal = comp_desc.nominal + {training_start[comp_desc.table_bank], 1'b0};

  pyr_sync_decide #(
      .NumAnt(NumAnt)
  ) u_decide (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .regs_dp_clear              (regs_dp_clear),
      .sync_decide_start          (sync_start),
      .sync_decide_span           (comp_span),
      .sync_decide_mid_nominal    (comp_mid_nominal),
      .sync_decide_half_sample    (comp_desc.half_sample),
      .sync_decide_region_energy  (load_bank_energy[comp_bank_q]),
      .sync_decide_noburst_ratio  (regs_sync_cfg.noburst_ratio),
      .sync_decide_ambiguity_ratio(regs_sync_cfg.ambiguity_ratio),
      .sync_decide_midambles      (regs_sync_midambles[comp_desc.table_bank]),
      .corr_decide_valid          (corr_decide_valid),
      .corr_decide_pass           (corr_decide_pass),
      .corr_decide_lag            (corr_decide_lag),
      .corr_decide_energy         (corr_decide_energy),
      .decide_sync_valid          (decide_sync_valid),
      .decide_sync_ready          (decide_sync_ready),
      .decide_sync_result         (decide_sync_result),
      .decide_sync_starts         (decide_sync_starts)
  );

  // OUTPUT REGISTER
  logic         est_valid_q;
  job_desc_t    est_desc_q;
  sync_result_t est_result_q;
  starts_t      est_starts_q;

  assign decide_sync_ready = !est_valid_q || sync_est_job_ready;
  assign result_take = decide_sync_valid && decide_sync_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_valid_q <= 1'b0;
    end else if (regs_dp_clear) begin
      est_valid_q <= 1'b0;
    end else if (result_take) begin
      est_valid_q <= 1'b1;
    end else if (sync_est_job_ready) begin
      est_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (result_take) begin
      est_desc_q   <= comp_desc;
      est_result_q <= decide_sync_result;
      est_starts_q <= decide_sync_starts;
    end
  end

  assign sync_est_job_valid  = est_valid_q;
  assign sync_est_job_desc   = est_desc_q;
  assign sync_est_job_result = est_result_q;
  assign sync_est_job_starts = est_starts_q;

  // RELEASE AND TIMING
  // Both are sent as the result enters the output register, ahead of the job itself.
  logic             release_valid_q;
  logic             timing_valid_q;
  region_t          release_region_q;
  timing_estimate_t timing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      timing_valid_q  <= 1'b0;
    end else if (regs_dp_clear) begin
      release_valid_q <= 1'b0;
      timing_valid_q  <= 1'b0;
    end else begin
      release_valid_q <= result_take && decide_sync_result.no_burst;
      timing_valid_q  <= result_take && !decide_sync_result.no_burst
          && !decide_sync_result.ambiguous;
    end
  end

  always_ff @(posedge clk) begin
    if (result_take) begin
      release_region_q <= comp_desc.region;
      timing_q.carrier <= comp_desc.carrier;
      timing_q.frame   <= comp_desc.frame;
      timing_q.slot    <= comp_desc.slot;
      timing_q.error   <= decide_sync_result.timing;
    end
  end

  assign sync_est_release_valid   = release_valid_q;
  assign sync_est_release_region  = release_region_q;
  assign sync_resamp_timing_valid = timing_valid_q;
  assign sync_resamp_timing       = timing_q;

  // Settings and layout fields that belong to other units.
  logic unused_cfg;
  assign unused_cfg = ^{regs_sync_cfg, regs_sync_layout};

endmodule
