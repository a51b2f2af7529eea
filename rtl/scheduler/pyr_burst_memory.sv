// Double-buffered burst memory: one single-port buffer per slot parity, writer first, three readers.
module pyr_burst_memory
  import pyr_pkg::*;
  import pyr_sched_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      regs_dp_clear,
    // WRITER
    input  logic       [NumBuffers-1:0]               sched_bmem_wr_valid,
    input  logic       [  CarrierW-1:0]               sched_bmem_wr_carrier,
    input  logic       [NumBuffers-1:0][WinAddrW-1:0] sched_bmem_wr_addr,
    input  ant_iq_t                                   sched_bmem_wr_data,
    // SYNC READS
    input  logic                                      sync_bmem_rd_valid,
    output logic                                      sync_bmem_rd_ready,
    input  bmem_read_t                                sync_bmem_rd_req,
    output logic                                      bmem_sync_rd_valid,
    output ant_iq_t                                   bmem_sync_rd_data,
    // CHANNEL ESTIMATOR READS
    input  logic                                      est_bmem_rd_valid,
    output logic                                      est_bmem_rd_ready,
    input  bmem_read_t                                est_bmem_rd_req,
    output logic                                      bmem_est_rd_valid,
    output ant_iq_t                                   bmem_est_rd_data,
    // LOADER READS
    input  logic                                      load_bmem_rd_valid,
    output logic                                      load_bmem_rd_ready,
    input  bmem_read_t                                load_bmem_rd_req,
    output logic                                      bmem_load_rd_valid,
    output ant_iq_t                                   bmem_load_rd_data
);

  localparam int unsigned WordW = NumAnt * SampleW;
  localparam int unsigned ClientW = 2;

  typedef enum logic [ClientW-1:0] {
    CLIENT_SYNC = 2'd0,
    CLIENT_EST  = 2'd1,
    CLIENT_LOAD = 2'd2
  } client_e;

  function automatic logic [BufAddrW-1:0] flat_addr(input logic [CarrierW-1:0] carrier,
                                                    input logic [WinAddrW-1:0] addr);
    return BufAddrW'(carrier) * BufAddrW'(WinMaxSamples) + BufAddrW'(addr);
  endfunction

  // REQUESTS
  logic       [NumClients-1:0] req_valid;
  bmem_read_t [NumClients-1:0] req;
  logic       [NumClients-1:0] eligible;
  logic       [NumClients-1:0] grant;
  logic       [   ClientW-1:0] last_grant_q;
  logic                        accepting;

  assign req_valid = {load_bmem_rd_valid, est_bmem_rd_valid, sync_bmem_rd_valid};
  assign req       = {load_bmem_rd_req, est_bmem_rd_req, sync_bmem_rd_req};
  assign accepting = rst_n && !regs_dp_clear;

  // A read is granted only if its buffer is not written in the cycle the read is performed.
  always_comb begin
    for (int unsigned i = 0; i < NumClients; i++) begin
      eligible[i] = accepting && req_valid[i] && !sched_bmem_wr_valid[req[i].region.buffer];
    end
  end

  // ROUND ROBIN
  always_comb begin
    grant = '0;
    for (int unsigned k = 1; k <= NumClients; k++) begin
      logic [  ClientW:0] sum;
      logic [ClientW-1:0] candidate;
      sum = {1'b0, last_grant_q} + (ClientW + 1)'(k);
      candidate = (sum >= (ClientW + 1)'(NumClients)) ? ClientW'(sum - (ClientW + 1)'(NumClients))
                                                      : ClientW'(sum);
      for (int unsigned i = 0; i < NumClients; i++) begin
        if ((grant == '0) && (candidate == ClientW'(i)) && eligible[i]) begin
          grant[i] = 1'b1;
        end
      end
    end
  end

  assign sync_bmem_rd_ready = grant[CLIENT_SYNC];
  assign est_bmem_rd_ready  = grant[CLIENT_EST];
  assign load_bmem_rd_ready = grant[CLIENT_LOAD];

  // S1 REGISTERED ACCESSES
  logic                                      read_q;
  client_e                                   read_client_q;
  logic                                      read_buffer_q;
  logic       [  BufAddrW-1:0]               read_addr_q;
  logic       [NumBuffers-1:0]               write_q;
  logic       [NumBuffers-1:0][BufAddrW-1:0] write_addr_q;
  logic       [     WordW-1:0]               write_data_q;
  client_e                                   grant_client;
  bmem_read_t                                grant_req;

  always_comb begin
    grant_client = CLIENT_SYNC;
    grant_req    = sync_bmem_rd_req;
    if (grant[CLIENT_EST]) begin
      grant_client = CLIENT_EST;
      grant_req    = est_bmem_rd_req;
    end else if (grant[CLIENT_LOAD]) begin
      grant_client = CLIENT_LOAD;
      grant_req    = load_bmem_rd_req;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q       <= 1'b0;
      write_q      <= '0;
      last_grant_q <= ClientW'(NumClients - 1);
    end else if (regs_dp_clear) begin
      read_q       <= 1'b0;
      write_q      <= '0;
      last_grant_q <= ClientW'(NumClients - 1);
    end else begin
      read_q  <= (grant != '0);
      write_q <= sched_bmem_wr_valid;
      if (grant != '0) begin
        last_grant_q <= grant_client;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant != '0) begin
      read_client_q <= grant_client;
      read_buffer_q <= grant_req.region.buffer;
      read_addr_q   <= flat_addr(grant_req.region.carrier, grant_req.addr);
    end
    for (int unsigned b = 0; b < NumBuffers; b++) begin
      if (sched_bmem_wr_valid[b]) begin
        write_addr_q[b] <= flat_addr(sched_bmem_wr_carrier, sched_bmem_wr_addr[b]);
      end
    end
    if (sched_bmem_wr_valid != '0) begin
      write_data_q <= WordW'(sched_bmem_wr_data);
    end
  end

  // BUFFERS
  logic [NumBuffers-1:0][WordW-1:0] ram_rdata;

  for (genvar b = 0; b < NumBuffers; b++) begin : g_buffer
    logic                read_here;
    logic [BufAddrW-1:0] ram_addr;

    assign read_here = read_q && (read_buffer_q == 1'(b));
    assign ram_addr  = write_q[b] ? write_addr_q[b] : read_addr_q;

    pyr_ram_1p #(
        .DEPTH(RegionWords),
        .WIDTH(WordW)
    ) u_ram (
        .clk  (clk),
        .en   (write_q[b] || read_here),
        .we   (write_q[b]),
        .addr (ram_addr),
        .wdata(write_data_q),
        .rdata(ram_rdata[b])
    );
  end

  // S2 READ DATA
  logic    data_valid_q;
  client_e data_client_q;
  logic    data_buffer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q <= 1'b0;
    end else if (regs_dp_clear) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      data_client_q <= read_client_q;
      data_buffer_q <= read_buffer_q;
    end
  end

  // S3 RESPONSES
  ant_iq_t response_data_q;
  ant_iq_t response_next;

  always_comb begin
    response_next = '0;
    for (int unsigned a = 0; a < NumAnt; a++) begin
      response_next[a] = ram_rdata[data_buffer_q][a*SampleW+:SampleW];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bmem_sync_rd_valid <= 1'b0;
      bmem_est_rd_valid  <= 1'b0;
      bmem_load_rd_valid <= 1'b0;
    end else if (regs_dp_clear) begin
      bmem_sync_rd_valid <= 1'b0;
      bmem_est_rd_valid  <= 1'b0;
      bmem_load_rd_valid <= 1'b0;
    end else begin
      bmem_sync_rd_valid <= data_valid_q && (data_client_q == CLIENT_SYNC);
      bmem_est_rd_valid  <= data_valid_q && (data_client_q == CLIENT_EST);
      bmem_load_rd_valid <= data_valid_q && (data_client_q == CLIENT_LOAD);
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid_q) begin
      response_data_q <= response_next;
    end
  end

  assign bmem_sync_rd_data = response_data_q;
  assign bmem_est_rd_data  = response_data_q;
  assign bmem_load_rd_data = response_data_q;

  if (NumAnt != 1 && NumAnt != 4) begin : g_bad_ant
    $fatal(1, "pyr_burst_memory: NumAnt must be 1 or 4");
  end

  // Antennas above the build's count carry zero
  if (NumAnt < MaxAnt) begin : g_unused_antennas
    logic unused_antennas;
    assign unused_antennas = ^sched_bmem_wr_data[MaxAnt-1:NumAnt];
  end

endmodule
