// Reads the aligned burst of a job through the derotator into the stage buffer.
module pyr_burst_loader
  import pyr_pkg::*;
  import pyr_sync_pkg::PhaseW;
#(
    parameter int unsigned NumAnt = 4
) (
    input logic clk,
    input logic rst_n,
    input logic regs_dp_clear,
    input logic [1:0][LayoutFields-1:0][7:0] regs_load_layout,
    // JOB IN
    input logic est_load_job_valid,
    output logic est_load_job_ready,
    input job_desc_t est_load_job_desc,
    input sync_result_t est_load_job_sync,
    input chan_result_t est_load_job_chan,
    // BURST MEMORY
    output logic load_bmem_rd_valid,
    input logic load_bmem_rd_ready,
    output bmem_read_t load_bmem_rd_req,
    input logic bmem_load_rd_valid,
    input ant_iq_t bmem_load_rd_data,
    output logic load_sched_release_valid,
    output region_t load_sched_release_region,
    // STAGE BUFFER
    input logic buf_load_free,
    output logic load_buf_wr_en,
    output logic [ZAddrW:0] load_buf_wr_addr,  // {phase, entry}
    output ch_iq_t [NumAnt-1:0] load_buf_wr_data,
    output logic load_buf_job_valid,
    input logic buf_load_job_ready,
    output job_desc_t load_buf_job_desc,
    output sync_result_t load_buf_job_sync,
    output chan_result_t load_buf_job_chan
);

  // SIZES
  localparam int unsigned Samples = 2 * ZLen;
  localparam int unsigned SampleW = $clog2(Samples + 1);
  localparam int unsigned PosW = WinAddrW + 2;  // signed window position
  localparam int unsigned TrainField = 2;

  typedef struct packed {
    logic              zero;
    logic [ZAddrW:0]   addr;
    logic [PhaseW-1:0] index;
  } tag_t;

  typedef enum logic [1:0] {
    LOAD_IDLE,
    LOAD_READ,
    LOAD_DRAIN,
    LOAD_HAND
  } load_state_e;

  // JOB HOLD
  load_state_e  state;
  job_desc_t    job_desc_q;
  sync_result_t job_sync_q;
  chan_result_t job_chan_q;
  logic         job_take;

  assign est_load_job_ready = (state == LOAD_IDLE) && rst_n;
  assign job_take           = est_load_job_valid && est_load_job_ready;

  always_ff @(posedge clk) begin
    if (job_take) begin
      job_desc_q <= est_load_job_desc;
      job_sync_q <= est_load_job_sync;
      job_chan_q <= est_load_job_chan;
    end
  end

  assign load_buf_job_desc = job_desc_q;
  assign load_buf_job_sync = job_sync_q;
  assign load_buf_job_chan = job_chan_q;

  // ISSUE
  // mid_start is the window sample of training symbol L - 1, so burst symbol n, phase p
  // sits at window sample mid_start - 2 (L - 1) + 2 (n - training start) + p.
  // Entry e of the buffer is burst symbol e - ZPad. Positions outside the window or the
  // slot's guard strobes are read from address 0 and replaced by zero.
  logic        [SampleW-1:0] issue_count;
  logic        [ ZAddrW-1:0] issue_entry;
  logic                      issue_phase;
  logic signed [   PosW-1:0] issue_pos;
  logic                      issue_zero;
  logic                      issue_go;
  logic                      issue_fire;
  logic                      issue_done;
  logic        [        7:0] train_start;
  logic signed [   PosW-1:0] first_pos;
  logic        [  TapsW-1:0] job_taps;

  assign train_start = est_load_job_desc.table_bank ? regs_load_layout[1][TrainField]
                                                    : regs_load_layout[0][TrainField];
  assign job_taps = (est_load_job_desc.num_taps == '0) ? TapsW'(MaxTaps)
                                                      : est_load_job_desc.num_taps;
  assign first_pos = $signed(
      {2'b00, est_load_job_sync.mid_start}
  ) - $signed(
      PosW'({job_taps - 1'b1, 1'b0})
  ) - $signed(
      PosW'({train_start, 1'b0})
  ) - $signed(
      PosW'(2 * ZPad)
  );
  assign issue_done = issue_count == SampleW'(Samples);
  assign issue_zero = (issue_pos < 0) || (issue_pos >= $signed(
      {2'b00, job_desc_q.length}
  )) || (issue_pos < $signed(
      {2'b00, job_desc_q.guard_open}
  )) || (issue_pos >= $signed(
      {2'b00, job_desc_q.guard_close}
  ));

  // TAG QUEUE
  // Responses come back in order, so a short queue pairs each with its tag. Four entries
  // cover the memory's read latency at one read per cycle.
  localparam int unsigned TagDepth = 4;
  localparam int unsigned TagPtrW = $clog2(TagDepth);

  logic [TagPtrW:0] tag_count;
  logic             resp_take;
  tag_t             resp_tag;
  tag_t             issue_tag;
  logic             tag_in_ready;
  logic             tag_out_valid;

  assign issue_go = (state == LOAD_READ) && !issue_done && buf_load_free && tag_in_ready;
  assign issue_fire = issue_go && load_bmem_rd_ready;
  assign resp_take = bmem_load_rd_valid && tag_out_valid;

  assign load_bmem_rd_valid = issue_go;
  assign load_bmem_rd_req = '{
          region: job_desc_q.region,
          addr: issue_zero ? '0 : issue_pos[WinAddrW-1:0]
      };

  assign issue_tag = '{
          zero: issue_zero,
          addr: {issue_phase, issue_entry},
          index: issue_pos[PhaseW-1:0]
      };

  // The issue stops while TagDepth reads are outstanding.
  pyr_fifo #(
      .WIDTH($bits(tag_t)),
      .DEPTH(TagDepth)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (regs_dp_clear),
      .in_valid (issue_fire),
      .in_ready (tag_in_ready),
      .in_data  (issue_tag),
      .out_valid(tag_out_valid),
      .out_ready(resp_take),
      .out_data (resp_tag),
      .count    (tag_count)
  );

  logic unused_tag_count;
  assign unused_tag_count = ^tag_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_count <= '0;
      issue_entry <= '0;
      issue_phase <= 1'b0;
      issue_pos   <= '0;
    end else if (regs_dp_clear) begin
      issue_count <= '0;
      issue_entry <= '0;
      issue_phase <= 1'b0;
      issue_pos   <= '0;
    end else if (job_take) begin
      issue_count <= '0;
      issue_entry <= '0;
      issue_phase <= 1'b0;
      issue_pos   <= first_pos;
    end else if (issue_fire) begin
      issue_count <= issue_count + 1'b1;
      issue_phase <= !issue_phase;
      if (issue_phase) issue_entry <= issue_entry + 1'b1;
      issue_pos <= issue_pos + 1'b1;
    end
  end

  // DEROTATION
  logic   derot_valid [NumAnt];
  ch_iq_t derot_sample[NumAnt];
  tag_t   derot_tag   [NumAnt];

  for (genvar a = 0; a < NumAnt; a++) begin : g_derot
    pyr_derotator #(
        .TagW($bits(tag_t))
    ) u_derotator (
        .clk          (clk),
        .rst_n        (rst_n),
        .regs_dp_clear(regs_dp_clear),
        .in_valid     (resp_take),
        .in_modulation(job_sync_q.modulation),
        .in_index     (resp_tag.index),
        .in_sample    (resp_tag.zero ? iq_t'('0) : bmem_load_rd_data[a]),
        .in_tag       (resp_tag),
        .out_valid    (derot_valid[a]),
        .out_sample   (derot_sample[a]),
        .out_tag      (derot_tag[a])
    );
    assign load_buf_wr_data[a] = derot_sample[a];
  end

  // Antennas above the build's count are always zero in the memory word.
  if (NumAnt < MaxAnt) begin : g_unused_antennas
    logic unused_antennas;
    assign unused_antennas = ^bmem_load_rd_data[MaxAnt-1:NumAnt];
  end

  assign load_buf_wr_en   = derot_valid[0];
  assign load_buf_wr_addr = derot_tag[0].addr;

  // WRITES DONE
  logic [SampleW-1:0] written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else if (regs_dp_clear || job_take) begin
      written <= '0;
    end else if (load_buf_wr_en) begin
      written <= written + 1'b1;
    end
  end

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= LOAD_IDLE;
    end else if (regs_dp_clear) begin
      state <= LOAD_IDLE;
    end else begin
      unique case (state)
        LOAD_IDLE: begin
          if (job_take) state <= est_load_job_sync.no_burst ? LOAD_HAND : LOAD_READ;
        end
        LOAD_READ:  if (issue_done) state <= LOAD_DRAIN;
        LOAD_DRAIN: if (written == SampleW'(Samples)) state <= LOAD_HAND;
        LOAD_HAND:  if (buf_load_job_ready) state <= LOAD_IDLE;
        default:    state <= LOAD_IDLE;
      endcase
    end
  end

  assign load_buf_job_valid = state == LOAD_HAND;

  // RELEASE
  // The region is returned once every memory read of the job has been answered. A no-burst
  // job was released at sync and is not released again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_sched_release_valid <= 1'b0;
    end else begin
      load_sched_release_valid <= (state == LOAD_DRAIN) && (written == SampleW'(Samples))
                               && !regs_dp_clear;
    end
  end

  assign load_sched_release_region = job_desc_q.region;

endmodule
