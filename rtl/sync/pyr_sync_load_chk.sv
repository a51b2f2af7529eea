// Assertions on the region load of pyr_sync_load: request credit, FIFO, banks and counts.
module pyr_sync_load_chk
  import pyr_sync_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  regs_dp_clear,
    input logic                  job_fire,
    input logic                  req_fire,
    input logic                  resp_push,
    input logic                  resp_fifo_ready,
    input logic                  bmem_sync_rd_valid,
    input logic [RespCountW-1:0] outstanding_q,
    input logic [RespCountW-1:0] resp_count,
    input logic [   RegionW-1:0] req_count_q,
    input logic [   RegionW-1:0] write_count_q,
    input logic                  load_ram_wr_en,
    input logic                  write_last,
    input logic                  corr_load_release,
    input logic                  load_bank_q,
    input logic                  comp_bank_q,
    input logic [           1:0] full_q
);

  // CREDIT AND FIFO
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(outstanding_q) + 32'(resp_count) <= RespDepth);

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) resp_push |-> resp_fifo_ready);

  // A response with nothing outstanding can only be one left over from a clear.
  logic [3:0] since_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_clear_q <= '0;
    end else if (regs_dp_clear) begin
      since_clear_q <= 4'd15;
    end else if (since_clear_q != '0) begin
      since_clear_q <= since_clear_q - 1'b1;
    end
  end

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
    bmem_sync_rd_valid && (since_clear_q == '0) |-> outstanding_q != '0);

  // COUNTS
  a_requests :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_fire |-> req_count_q < RegionW'(RegionLen));

  a_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_ram_wr_en |-> write_count_q < RegionW'(RegionLen));

  // BANKS
  a_write_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n) load_ram_wr_en |-> !full_q[load_bank_q]);

  a_job_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n) job_fire |-> !full_q[load_bank_q]);

  a_release_full_bank :
  assert property (@(posedge clk) disable iff (!rst_n) corr_load_release |-> full_q[comp_bank_q]);

  a_no_fill_and_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_last && corr_load_release |-> load_bank_q != comp_bank_q);

endmodule

bind pyr_sync_load pyr_sync_load_chk u_pyr_sync_load_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .regs_dp_clear     (regs_dp_clear),
    .job_fire          (job_fire),
    .req_fire          (req_fire),
    .resp_push         (resp_push),
    .resp_fifo_ready   (resp_fifo_ready),
    .bmem_sync_rd_valid(bmem_sync_rd_valid),
    .outstanding_q     (outstanding_q),
    .resp_count        (resp_count),
    .req_count_q       (req_count_q),
    .write_count_q     (write_count_q),
    .load_ram_wr_en    (load_ram_wr_en),
    .write_last        (write_last),
    .corr_load_release (corr_load_release),
    .load_bank_q       (load_bank_q),
    .comp_bank_q       (comp_bank_q),
    .full_q            (full_q)
);
