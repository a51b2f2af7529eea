// Bound assertions for the burst memory: read handshakes, fixed latency and port sharing.
module pyr_burst_memory_chk
  import pyr_pkg::*;
  import pyr_sched_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        regs_dp_clear,
    input logic       [NumBuffers-1:0] sched_bmem_wr_valid,
    input logic                        sync_bmem_rd_valid,
    input logic                        sync_bmem_rd_ready,
    input bmem_read_t                  sync_bmem_rd_req,
    input logic                        bmem_sync_rd_valid,
    input logic                        est_bmem_rd_valid,
    input logic                        est_bmem_rd_ready,
    input bmem_read_t                  est_bmem_rd_req,
    input logic                        bmem_est_rd_valid,
    input logic                        load_bmem_rd_valid,
    input logic                        load_bmem_rd_ready,
    input bmem_read_t                  load_bmem_rd_req,
    input logic                        bmem_load_rd_valid,
    input logic       [NumClients-1:0] grant,
    input logic                        read_q,
    input logic                        read_buffer_q,
    input logic       [NumBuffers-1:0] write_q
);

  localparam int unsigned ReadLatency = 3;

  logic sync_fire;
  logic est_fire;
  logic load_fire;

  assign sync_fire = sync_bmem_rd_valid && sync_bmem_rd_ready;
  assign est_fire  = est_bmem_rd_valid && est_bmem_rd_ready;
  assign load_fire = load_bmem_rd_valid && load_bmem_rd_ready;

  // ARBITRATION
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("pyr_burst_memory: more than one read granted");

  a_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!sync_bmem_rd_ready || sync_bmem_rd_valid)
                   && (!est_bmem_rd_ready || est_bmem_rd_valid)
                   && (!load_bmem_rd_ready || load_bmem_rd_valid))
  else $error("pyr_burst_memory: ready without a request");

  a_no_ready_in_clear :
  assert property (@(posedge clk) regs_dp_clear |-> (grant == '0))
  else $error("pyr_burst_memory: read accepted during the soft reset");

  // The writer has priority: no read is granted on a buffer written in the same access cycle.
  a_writer_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(sync_fire && sched_bmem_wr_valid[sync_bmem_rd_req.region.buffer])
                   && !(est_fire && sched_bmem_wr_valid[est_bmem_rd_req.region.buffer])
                   && !(load_fire && sched_bmem_wr_valid[load_bmem_rd_req.region.buffer]))
  else $error("pyr_burst_memory: read granted against a write");

  a_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_q && write_q[read_buffer_q]))
  else $error("pyr_burst_memory: read and write on one single-port buffer");

  // Round robin: a client that can be served in consecutive cycles is passed over at most once
  // by each other client.
  logic [NumClients-1:0][1:0] passed_q;
  logic [NumClients-1:0]      eligible_now;

  assign eligible_now = {
    load_bmem_rd_valid && !sched_bmem_wr_valid[load_bmem_rd_req.region.buffer],
    est_bmem_rd_valid && !sched_bmem_wr_valid[est_bmem_rd_req.region.buffer],
    sync_bmem_rd_valid && !sched_bmem_wr_valid[sync_bmem_rd_req.region.buffer]
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumClients; i++) begin
        if (grant[i] || !eligible_now[i] || regs_dp_clear) begin
          passed_q[i] <= '0;
        end else if (passed_q[i] != 2'd3) begin
          passed_q[i] <= passed_q[i] + 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < NumClients; i++) begin : g_fair
    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                     passed_q[i] <= 2'(NumClients - 1))
    else $error("pyr_burst_memory: client %0d passed over more than %0d times", i, NumClients - 1);

    a_no_idle_grant :
    assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                     eligible_now[i] |-> (grant != '0))
    else $error("pyr_burst_memory: no read granted while client %0d could be served", i);
  end

  // REQUESTS HOLD UNTIL ACCEPTED
  a_sync_hold :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   sync_bmem_rd_valid && !sync_bmem_rd_ready |=> sync_bmem_rd_valid
                   && $stable(
      sync_bmem_rd_req
  ))
  else $error("pyr_burst_memory: sync request withdrawn");

  a_est_hold :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   est_bmem_rd_valid && !est_bmem_rd_ready |=> est_bmem_rd_valid
                   && $stable(
      est_bmem_rd_req
  ))
  else $error("pyr_burst_memory: estimator request withdrawn");

  a_load_hold :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   load_bmem_rd_valid && !load_bmem_rd_ready |=> load_bmem_rd_valid
                   && $stable(
      load_bmem_rd_req
  ))
  else $error("pyr_burst_memory: loader request withdrawn");

  // FIXED LATENCY
  a_sync_latency :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   sync_fire |-> ##ReadLatency bmem_sync_rd_valid)
  else $error("pyr_burst_memory: sync response late");

  a_est_latency :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   est_fire |-> ##ReadLatency bmem_est_rd_valid)
  else $error("pyr_burst_memory: estimator response late");

  a_load_latency :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   load_fire |-> ##ReadLatency bmem_load_rd_valid)
  else $error("pyr_burst_memory: loader response late");

  a_sync_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   bmem_sync_rd_valid |-> $past(
      sync_fire, ReadLatency
  ))
  else $error("pyr_burst_memory: sync response without a request");

  a_est_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear) bmem_est_rd_valid |-> $past(
      est_fire, ReadLatency
  ))
  else $error("pyr_burst_memory: estimator response without a request");

  a_load_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n || regs_dp_clear)
                   bmem_load_rd_valid |-> $past(
      load_fire, ReadLatency
  ))
  else $error("pyr_burst_memory: loader response without a request");

endmodule

bind pyr_burst_memory pyr_burst_memory_chk u_burst_memory_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .regs_dp_clear      (regs_dp_clear),
    .sched_bmem_wr_valid(sched_bmem_wr_valid),
    .sync_bmem_rd_valid (sync_bmem_rd_valid),
    .sync_bmem_rd_ready (sync_bmem_rd_ready),
    .sync_bmem_rd_req   (sync_bmem_rd_req),
    .bmem_sync_rd_valid (bmem_sync_rd_valid),
    .est_bmem_rd_valid  (est_bmem_rd_valid),
    .est_bmem_rd_ready  (est_bmem_rd_ready),
    .est_bmem_rd_req    (est_bmem_rd_req),
    .bmem_est_rd_valid  (bmem_est_rd_valid),
    .load_bmem_rd_valid (load_bmem_rd_valid),
    .load_bmem_rd_ready (load_bmem_rd_ready),
    .load_bmem_rd_req   (load_bmem_rd_req),
    .bmem_load_rd_valid (bmem_load_rd_valid),
    .grant              (grant),
    .read_q             (read_q),
    .read_buffer_q      (read_buffer_q),
    .write_q            (write_q)
);
