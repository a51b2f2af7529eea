// Midamble fetch of the channel estimator: burst memory reads, derotation and sample RAM writes.
module pyr_chanest_fetch
  import pyr_pkg::*;
  import pyr_chanest_pkg::*;
  import pyr_sync_pkg::PhaseW;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         regs_dp_clear,
    input  logic                         ctl_fetch_start,
    input  region_t                      ctl_fetch_region,
    input  logic        [  WinAddrW-1:0] ctl_fetch_base,
    input  logic        [ReadCountW-1:0] ctl_fetch_count,
    input  modulation_e                  ctl_fetch_modulation,
    output logic                         est_bmem_rd_valid,
    input  logic                         est_bmem_rd_ready,
    output bmem_read_t                   est_bmem_rd_req,
    input  logic                         bmem_est_rd_valid,
    input  ant_iq_t                      bmem_est_rd_data,
    output logic                         fetch_ram_wr_en_even,
    output logic                         fetch_ram_wr_en_odd,
    output logic        [      ObsW-1:0] fetch_ram_wr_addr,
    output ch_iq_t      [    NumAnt-1:0] fetch_ram_wr_data,
    output logic                         fetch_ctl_busy,
    output logic                         fetch_ctl_done
);

  // COUNTERS
  logic                  active_q;
  logic [ReadCountW-1:0] req_count_q;
  logic [ReadCountW-1:0] resp_count_q;
  logic [ReadCountW-1:0] write_count_q;
  logic                  req_fire;
  logic                  resp_take;
  logic                  write_take;

  assign est_bmem_rd_valid = active_q && !regs_dp_clear && (req_count_q != ctl_fetch_count);
  assign req_fire          = est_bmem_rd_valid && est_bmem_rd_ready;

  // Responses are only taken while a read of this job is outstanding. The burst memory drops
  // its read pipeline on a soft reset, so nothing older can arrive.
  assign resp_take         = bmem_est_rd_valid && active_q && (resp_count_q != req_count_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      req_count_q   <= '0;
      resp_count_q  <= '0;
      write_count_q <= '0;
    end else if (regs_dp_clear) begin
      active_q      <= 1'b0;
      req_count_q   <= '0;
      resp_count_q  <= '0;
      write_count_q <= '0;
    end else if (ctl_fetch_start) begin
      active_q      <= 1'b1;
      req_count_q   <= '0;
      resp_count_q  <= '0;
      write_count_q <= '0;
    end else begin
      if (req_fire) begin
        req_count_q <= req_count_q + 1'b1;
      end
      if (resp_take) begin
        resp_count_q <= resp_count_q + 1'b1;
      end
      if (write_take) begin
        write_count_q <= write_count_q + 1'b1;
        if (write_count_q + 1'b1 == ctl_fetch_count) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  assign est_bmem_rd_req.region = ctl_fetch_region;
  assign est_bmem_rd_req.addr = ctl_fetch_base + WinAddrW'(req_count_q);

  assign fetch_ctl_busy = active_q;
  assign fetch_ctl_done = write_take && (write_count_q + 1'b1 == ctl_fetch_count);

  // DEROTATION
  // One derotator per antenna, indexed by the window address of the sample. The read index
  // travels as the tag of antenna 0, and the derotators drop their pipeline on a soft reset.
  logic   [    PhaseW-1:0] resp_index;
  logic   [    NumAnt-1:0] derot_valid;
  ch_iq_t [    NumAnt-1:0] derot_sample;
  logic   [ReadCountW-1:0] derot_count;

  assign resp_index = PhaseW'(ctl_fetch_base + WinAddrW'(resp_count_q));

  for (genvar ant = 0; ant < NumAnt; ant++) begin : g_derot
    if (ant == 0) begin : g_tagged
      pyr_derotator #(
          .TagW(ReadCountW)
      ) u_derot (
          .clk          (clk),
          .rst_n        (rst_n),
          .regs_dp_clear(regs_dp_clear),
          .in_valid     (resp_take),
          .in_modulation(ctl_fetch_modulation),
          .in_index     (resp_index),
          .in_sample    (bmem_est_rd_data[ant]),
          .in_tag       (resp_count_q),
          .out_valid    (derot_valid[ant]),
          .out_sample   (derot_sample[ant]),
          .out_tag      (derot_count)
      );
    end else begin : g_plain
      logic unused_tag;

      pyr_derotator #(
          .TagW(1)
      ) u_derot (
          .clk          (clk),
          .rst_n        (rst_n),
          .regs_dp_clear(regs_dp_clear),
          .in_valid     (resp_take),
          .in_modulation(ctl_fetch_modulation),
          .in_index     (resp_index),
          .in_sample    (bmem_est_rd_data[ant]),
          .in_tag       (1'b0),
          .out_valid    (derot_valid[ant]),
          .out_sample   (derot_sample[ant]),
          .out_tag      (unused_tag)
      );
    end
  end

  assign write_take = derot_valid[0];

  // RAM WRITE
  // Sample j of the read goes to row j/2 of the RAM of phase j mod 2.
  assign fetch_ram_wr_en_even = write_take && !derot_count[0];
  assign fetch_ram_wr_en_odd  = write_take && derot_count[0];
  assign fetch_ram_wr_addr    = ObsW'(derot_count >> 1);
  assign fetch_ram_wr_data    = derot_sample;

  // The antennas run in step, so only antenna 0's valid is used.
  logic unused_valid;

  assign unused_valid = ^derot_valid;

  // Antennas above the build's count carry zero
  if (NumAnt < MaxAnt) begin : g_unused_antennas
    logic unused_antennas;
    assign unused_antennas = ^bmem_est_rd_data[MaxAnt-1:NumAnt];
  end

endmodule
