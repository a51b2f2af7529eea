// Loads a job's search region from burst memory, derotated both ways, into the ping-pong buffer.
module pyr_sync_load
  import pyr_pkg::*;
  import pyr_sync_pkg::*;
#(
    parameter  int unsigned NumAnt = 4,
    localparam int unsigned RamW   = NumRot * NumAnt * 2 * XW
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     regs_dp_clear,
    // JOBS
    input  logic                                     sched_sync_job_valid,
    output logic                                     sched_sync_job_ready,
    input  job_desc_t                                sched_sync_job_desc,
    input  logic       [     1:0][              7:0] sync_load_training_start,
    // BURST MEMORY
    output logic                                     sync_bmem_rd_valid,
    input  logic                                     sync_bmem_rd_ready,
    output bmem_read_t                               sync_bmem_rd_req,
    input  logic                                     bmem_sync_rd_valid,
    input  ant_iq_t                                  bmem_sync_rd_data,
    // PING-PONG BUFFER
    output logic                                     load_ram_wr_en,
    output logic       [     7:0]                    load_ram_wr_addr,
    output logic       [RamW-1:0]                    load_ram_wr_data,
    // BANKS
    input  logic                                     corr_load_release,
    output logic       [     1:0]                    load_bank_full,
    output job_desc_t  [     1:0]                    load_bank_desc,
    output logic       [     1:0][RegionEnergyW-1:0] load_bank_energy
);

  localparam int unsigned AntW = (NumAnt > 1) ? $clog2(NumAnt) : 1;
  localparam int unsigned TagW = AntW + 1;
  localparam logic [RegionW-1:0] RegionLast = RegionW'(RegionLen - 1);

  typedef enum logic [1:0] {
    LD_IDLE,
    LD_WAIT_JOB,
    LD_RUN
  } load_state_e;

  load_state_e                                          state_q;
  logic                                                 load_bank_q;
  logic                                                 comp_bank_q;
  logic        [                1:0]                    full_q;
  job_desc_t   [                1:0]                    desc_q;
  logic        [                1:0][RegionEnergyW-1:0] bank_energy_q;
  logic        [       WinAddrW-1:0]                    base_q;
  region_t                                              region_q;
  logic        [        RegionW-1:0]                    req_count_q;
  logic        [        RegionW-1:0]                    sample_count_q;
  logic        [        RegionW-1:0]                    write_count_q;
  logic                                                 req_done_q;
  logic        [     RespCountW-1:0]                    outstanding_q;
  logic        [           AntW-1:0]                    ant_q;

  logic                                                 job_fire;
  logic                                                 req_fire;
  logic                                                 resp_push;
  logic                                                 resp_fifo_ready;
  logic                                                 resp_valid;
  logic                                                 resp_pop;
  ant_iq_t                                              resp_data;
  logic        [$bits(ant_iq_t)-1:0]                    resp_word;
  logic        [     RespCountW-1:0]                    resp_count;
  logic                                                 feed;
  logic                                                 feed_last;
  logic                                                 write_last;
  logic        [       WinAddrW-1:0]                    job_base;

  // JOB INTAKE
  // The region starts 18 samples before the nominal first training symbol.
  assign job_base = sched_sync_job_desc.nominal
      + {sync_load_training_start[sched_sync_job_desc.table_bank], 1'b0}
      - WinAddrW'(RegionLead);

  assign sched_sync_job_ready = (state_q == LD_WAIT_JOB) && !regs_dp_clear;
  assign job_fire = sched_sync_job_valid && sched_sync_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LD_IDLE;
    end else if (regs_dp_clear) begin
      state_q <= LD_IDLE;
    end else begin
      unique case (state_q)
        LD_IDLE: begin
          // No response may be left in the FIFO when the next job starts.
          if (!full_q[load_bank_q] && !resp_valid) begin
            state_q <= LD_WAIT_JOB;
          end
        end
        LD_WAIT_JOB: begin
          if (job_fire) begin
            state_q <= LD_RUN;
          end
        end
        LD_RUN: begin
          if (write_last) begin
            state_q <= LD_IDLE;
          end
        end
        default: state_q <= LD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (job_fire) begin
      base_q   <= job_base;
      region_q <= sched_sync_job_desc.region;
    end
  end

  // BANKS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_bank_q <= 1'b0;
      comp_bank_q <= 1'b0;
      full_q      <= '0;
    end else if (regs_dp_clear) begin
      load_bank_q <= 1'b0;
      comp_bank_q <= 1'b0;
      full_q      <= '0;
    end else begin
      if (write_last) begin
        load_bank_q <= !load_bank_q;
      end
      if (corr_load_release) begin
        comp_bank_q <= !comp_bank_q;
      end
      for (int unsigned b = 0; b < 2; b++) begin
        if (write_last && (load_bank_q == 1'(b))) begin
          full_q[b] <= 1'b1;
        end else if (corr_load_release && (comp_bank_q == 1'(b))) begin
          full_q[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < 2; b++) begin
      if (job_fire && (load_bank_q == 1'(b))) begin
        desc_q[b] <= sched_sync_job_desc;
      end
    end
  end

  assign load_bank_full = full_q;
  assign load_bank_desc = desc_q;
  assign load_bank_energy = bank_energy_q;

  // REQUESTS
  // Requests stop while the responses in flight and in the FIFO could fill it.
  assign sync_bmem_rd_valid = (state_q == LD_RUN) && !req_done_q
      && ((outstanding_q + resp_count) < RespCountW'(RespDepth));
  assign sync_bmem_rd_req.region = region_q;
  assign sync_bmem_rd_req.addr = base_q + WinAddrW'(req_count_q);
  assign req_fire = sync_bmem_rd_valid && sync_bmem_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_count_q <= '0;
      req_done_q  <= 1'b0;
    end else if (regs_dp_clear || job_fire) begin
      req_count_q <= '0;
      req_done_q  <= 1'b0;
    end else if (req_fire) begin
      req_count_q <= req_count_q + 1'b1;
      req_done_q  <= (req_count_q == RegionLast);
    end
  end

  // RESPONSES
  // A response with no request outstanding is left over from a clear and is dropped, as is one
  // in the clear cycle itself.
  assign resp_push = bmem_sync_rd_valid && (outstanding_q != '0) && !regs_dp_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (regs_dp_clear) begin
      outstanding_q <= '0;
    end else if (req_fire != resp_push) begin
      outstanding_q <= req_fire ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  pyr_fifo #(
      .WIDTH($bits(ant_iq_t)),
      .DEPTH(RespDepth)
  ) u_resp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (regs_dp_clear),
      .in_valid (resp_push),
      .in_ready (resp_fifo_ready),
      .in_data  ($bits(ant_iq_t)'(bmem_sync_rd_data)),
      .out_valid(resp_valid),
      .out_ready(resp_pop),
      .out_data (resp_word),
      .count    (resp_count)
  );

  assign resp_data = ant_iq_t'(resp_word);

  // ANTENNA SERIALIZER
  // One antenna per cycle feeds the two derotators and the region energy.
  assign feed = (state_q == LD_RUN) && resp_valid;
  assign feed_last = feed && (ant_q == AntW'(NumAnt - 1));
  assign resp_pop = feed_last || (state_q == LD_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ant_q          <= '0;
      sample_count_q <= '0;
    end else if (regs_dp_clear || job_fire) begin
      ant_q          <= '0;
      sample_count_q <= '0;
    end else if (feed) begin
      ant_q <= feed_last ? '0 : ant_q + 1'b1;
      if (feed_last) begin
        sample_count_q <= sample_count_q + 1'b1;
      end
    end
  end

  iq_t               feed_sample;
  logic [PhaseW-1:0] feed_index;
  logic [  TagW-1:0] feed_tag;

  assign feed_sample = resp_data[ant_q];
  assign feed_index  = PhaseW'(base_q + WinAddrW'(sample_count_q));
  assign feed_tag    = {feed_last, ant_q};

  // DEROTATORS
  logic   [NumRot-1:0]           derot_valid;
  ch_iq_t [NumRot-1:0]           derot_sample;
  logic   [NumRot-1:0][TagW-1:0] derot_tag;

  for (genvar r = 0; r < NumRot; r++) begin : g_rot
    pyr_derotator #(
        .TagW(TagW)
    ) u_derotator (
        .clk          (clk),
        .rst_n        (rst_n),
        .regs_dp_clear(regs_dp_clear),
        .in_valid     (feed),
        .in_modulation(modulation_e'(r)),
        .in_index     (feed_index),
        .in_sample    (feed_sample),
        .in_tag       (feed_tag),
        .out_valid    (derot_valid[r]),
        .out_sample   (derot_sample[r]),
        .out_tag      (derot_tag[r])
    );
  end

  // WORD ASSEMBLY
  // Only the integer part of each derotated sample is kept for the correlator.
  logic            out_last;
  logic [AntW-1:0] out_ant;
  logic [RamW-1:0] word_q;
  logic [RamW-1:0] word_next;

  assign {out_last, out_ant} = derot_tag[0];

  always_comb begin
    word_next = word_q;
    for (int unsigned r = 0; r < NumRot; r++) begin
      for (int unsigned a = 0; a < NumAnt; a++) begin
        if (out_ant == AntW'(a)) begin
          word_next[((r*NumAnt+a)*2+0)*XW+:XW] = derot_sample[r].i[ChW-1:ChFrac];
          word_next[((r*NumAnt+a)*2+1)*XW+:XW] = derot_sample[r].q[ChW-1:ChFrac];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (derot_valid[0]) begin
      word_q <= word_next;
    end
  end

  assign load_ram_wr_en   = derot_valid[0] && out_last && (state_q == LD_RUN);
  assign load_ram_wr_addr = {load_bank_q, write_count_q};
  assign load_ram_wr_data = word_next;
  assign write_last       = load_ram_wr_en && (write_count_q == RegionLast);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count_q <= '0;
    end else if (regs_dp_clear || job_fire) begin
      write_count_q <= '0;
    end else if (load_ram_wr_en) begin
      write_count_q <= write_count_q + 1'b1;
    end
  end

  // REGION ENERGY
  logic                            energy_valid_s1;
  logic                            energy_valid_s2;
  logic signed [          IqW-1:0] energy_i_s1;
  logic signed [          IqW-1:0] energy_q_s1;
  logic signed [        2*IqW-1:0] energy_ii_s2;
  logic signed [        2*IqW-1:0] energy_qq_s2;
  logic        [RegionEnergyW-1:0] energy_acc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_valid_s1 <= 1'b0;
      energy_valid_s2 <= 1'b0;
    end else if (regs_dp_clear) begin
      energy_valid_s1 <= 1'b0;
      energy_valid_s2 <= 1'b0;
    end else begin
      energy_valid_s1 <= feed;
      energy_valid_s2 <= energy_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (feed) begin
      energy_i_s1 <= feed_sample.i;
      energy_q_s1 <= feed_sample.q;
    end
    if (energy_valid_s1) begin
      energy_ii_s2 <= energy_i_s1 * energy_i_s1;
      energy_qq_s2 <= energy_q_s1 * energy_q_s1;
    end
  end

  // The accumulator restarts with each job and is final when the last word is written.
  always_ff @(posedge clk) begin
    if (job_fire) begin
      energy_acc_q <= '0;
    end else if (energy_valid_s2) begin
      energy_acc_q <= energy_acc_q + RegionEnergyW'($unsigned(energy_ii_s2)) +
          RegionEnergyW'($unsigned(energy_qq_s2));
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < 2; b++) begin
      if (write_last && (load_bank_q == 1'(b))) begin
        bank_energy_q[b] <= energy_acc_q;
      end
    end
  end

  // Antennas the build does not have are zero in every response.
  if (NumAnt < MaxAnt) begin : g_unused
    logic unused_resp;
    assign unused_resp = ^resp_data[MaxAnt-1:NumAnt];
  end

  // The request credit keeps room for every response, as the checker asserts.
  logic unused_fifo_ready;
  assign unused_fifo_ready = resp_fifo_ready;

  logic unused_derot;
  assign unused_derot = ^{derot_valid[NumRot-1:1], derot_tag[NumRot-1:1],
                          derot_sample[0].i[ChFrac-1:0], derot_sample[0].q[ChFrac-1:0],
                          derot_sample[1].i[ChFrac-1:0], derot_sample[1].q[ChFrac-1:0]};

endmodule
