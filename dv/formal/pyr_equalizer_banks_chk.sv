// Ping-pong bank bookkeeping of the equalizer: fill, release, job order and buffer sharing.
module pyr_equalizer_banks_chk
  import pyr_pkg::*;
#(
    parameter int unsigned BufAddrW   = 9,
    parameter int unsigned BankOffset = 152
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        regs_dp_clear,
    input logic                        pre_eq_wr_en,
    input logic         [  ZAddrW-1:0] pre_eq_wr_addr,
    input logic                        pre_eq_job_valid,
    input logic                        pre_eq_job_ready,
    input job_desc_t                   pre_eq_job_desc,
    input sync_result_t                pre_eq_job_sync,
    input burst_meas_t                 pre_eq_job_meas,
    input pre_result_t                 pre_eq_job_pre,
    input logic                        eq_demap_job_valid,
    input logic                        eq_demap_job_ready,
    input job_desc_t                   eq_demap_job_desc,
    input sync_result_t                eq_demap_job_sync,
    input burst_meas_t                 eq_demap_job_meas,
    input logic         [ Sigma2W-1:0] eq_demap_job_sigma2,
    input logic         [         1:0] full_q,
    input logic                        wr_bank_q,
    input logic                        rd_bank_q,
    input logic                        release_bank,
    input logic         [         2:0] state_q,
    input logic                        buf_wr_en_q,
    input logic         [BufAddrW-1:0] buf_wr_addr_q,
    input logic                        buf_rd_en,
    input logic         [BufAddrW-1:0] buf_rd_addr
);

  localparam logic [2:0] StateRun = 3'd2;
  localparam int unsigned TagW = $bits(region_t) + 1 + TscW + 8;

  // JOB TAGS
  // A few bits of each stored structure ride with the job. The solver chooses them freely, so a
  // lost, repeated or reordered job shows as a tag mismatch at the output.
  typedef logic [TagW-1:0] tag_t;

  tag_t in_tag;
  tag_t out_tag;
  logic job_in_fire;
  logic job_out_fire;

  assign in_tag = {
    pre_eq_job_desc.region,
    pre_eq_job_sync.no_burst,
    pre_eq_job_sync.tsc,
    pre_eq_job_meas[3:0],
    pre_eq_job_pre.sigma2[3:0]
  };
  assign out_tag = {
    eq_demap_job_desc.region,
    eq_demap_job_sync.no_burst,
    eq_demap_job_sync.tsc,
    eq_demap_job_meas[3:0],
    eq_demap_job_sigma2[3:0]
  };
  assign job_in_fire = pre_eq_job_valid && pre_eq_job_ready;
  assign job_out_fire = eq_demap_job_valid && eq_demap_job_ready;

  // REFERENCE QUEUE
  // Jobs accepted and not yet handed on, oldest first. A third entry would be an overflow, so
  // the count has room to show it.
  tag_t [1:0] queue_q;
  logic [1:0] count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (regs_dp_clear) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 2'(job_in_fire) - 2'(job_out_fire && (count_q != '0));
    end
  end

  always_ff @(posedge clk) begin
    if (job_out_fire) begin
      queue_q[0] <= queue_q[1];
    end
    if (job_in_fire) begin
      if (job_out_fire && (count_q != '0)) begin
        queue_q[count_q-1'b1] <= in_tag;
      end else begin
        queue_q[count_q[0]] <= in_tag;
      end
    end
  end

  // CONTRACTS OF THE NEIGHBOURS
  // The prefilter writes inside one burst, and the trellis reads only while the job runs and
  // only from the running job's bank. The proof cuts the trellis out and leaves the prefilter side
  // free, so there these are assumptions. In simulation the real blocks are checked against them.
`ifdef FORMAL
  a_write_in_burst :
  assume property (@(posedge clk) !rst_n || !pre_eq_wr_en || (pre_eq_wr_addr < ZAddrW'(BankOffset)));

  a_read_while_running :
  assume property (@(posedge clk) !rst_n || regs_dp_clear || !buf_rd_en
                   || ((state_q == StateRun) && ((buf_rd_addr >= BufAddrW'(BankOffset)) == rd_bank_q)));
`else
  a_write_in_burst :
  assert property (@(posedge clk) !rst_n || !pre_eq_wr_en || (pre_eq_wr_addr < ZAddrW'(BankOffset)))
  else $error("pyr_equalizer: burst write past the bank");

  a_read_while_running :
  assert property (@(posedge clk) !rst_n || regs_dp_clear || !buf_rd_en
                   || ((state_q == StateRun) && ((buf_rd_addr >= BufAddrW'(BankOffset)) == rd_bank_q)))
  else $error("pyr_equalizer: burst buffer read outside the running job's bank");
`endif

  // BANK PROPERTIES
  p_fill_not_full :
  assert property (@(posedge clk) !rst_n || regs_dp_clear || !job_in_fire || !full_q[wr_bank_q])
  else $error("pyr_equalizer: job accepted into a full bank");

  p_ready_while_bank_free :
  assert property (@(posedge clk) !rst_n || regs_dp_clear
                   || (pre_eq_job_ready == !(full_q[0] && full_q[1])))
  else $error("pyr_equalizer: job ready %0d with banks %b", pre_eq_job_ready, full_q);

  p_release_full :
  assert property (@(posedge clk) !rst_n || regs_dp_clear || !release_bank || full_q[rd_bank_q])
  else $error("pyr_equalizer: an empty bank released");

  p_jobs_held :
  assert property (@(posedge clk) !rst_n || regs_dp_clear
                   || (2'(full_q[0]) + 2'(full_q[1]) >= count_q))
  else
    $error(
        "pyr_equalizer: %0d jobs not handed on but %0d banks full",
        count_q,
        2'(full_q[0]) + 2'(full_q[1])
    );

  p_at_most_two :
  assert property (@(posedge clk) !rst_n || (count_q <= 2'd2))
  else $error("pyr_equalizer: a third job accepted");

  p_out_has_job :
  assert property (@(posedge clk) !rst_n || regs_dp_clear || !eq_demap_job_valid || (count_q != '0))
  else $error("pyr_equalizer: job output without a job");

  p_out_in_order :
  assert property (@(posedge clk) !rst_n || regs_dp_clear || !job_out_fire
                   || (count_q == '0) || (out_tag == queue_q[0]))
  else $error("pyr_equalizer: job handed on out of order");

  p_write_other_bank :
  assert property (@(posedge clk) !rst_n || regs_dp_clear || !buf_wr_en_q || !buf_rd_en
                   || ((buf_wr_addr_q >= BufAddrW'(BankOffset))
                       != (buf_rd_addr >= BufAddrW'(BankOffset))))
  else $error("pyr_equalizer: burst buffer written in the bank under read");

  // REACHABILITY
  c_both_full :
  cover property (@(posedge clk) rst_n && !regs_dp_clear && (full_q == 2'b11));

  c_fill_while_running :
  cover property (@(posedge clk) rst_n && !regs_dp_clear && job_in_fire && (state_q == StateRun));

  c_two_out_in_order :
  cover property (@(posedge clk) rst_n && !regs_dp_clear && job_out_fire && (count_q == 2'd2));

  c_clear_with_jobs :
  cover property (@(posedge clk) rst_n && regs_dp_clear && (count_q == 2'd2));

endmodule

bind pyr_equalizer pyr_equalizer_banks_chk #(
    .BufAddrW  (BufAddrW),
    .BankOffset(ZLen)
) u_equalizer_banks_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .regs_dp_clear      (regs_dp_clear),
    .pre_eq_wr_en       (pre_eq_wr_en),
    .pre_eq_wr_addr     (pre_eq_wr_addr),
    .pre_eq_job_valid   (pre_eq_job_valid),
    .pre_eq_job_ready   (pre_eq_job_ready),
    .pre_eq_job_desc    (pre_eq_job_desc),
    .pre_eq_job_sync    (pre_eq_job_sync),
    .pre_eq_job_meas    (pre_eq_job_meas),
    .pre_eq_job_pre     (pre_eq_job_pre),
    .eq_demap_job_valid (eq_demap_job_valid),
    .eq_demap_job_ready (eq_demap_job_ready),
    .eq_demap_job_desc  (eq_demap_job_desc),
    .eq_demap_job_sync  (eq_demap_job_sync),
    .eq_demap_job_meas  (eq_demap_job_meas),
    .eq_demap_job_sigma2(eq_demap_job_sigma2),
    .full_q             (full_q),
    .wr_bank_q          (wr_bank_q),
    .rd_bank_q          (rd_bank_q),
    .release_bank       (release_bank),
    .state_q            (state_q),
    .buf_wr_en_q        (buf_wr_en_q),
    .buf_wr_addr_q      (buf_wr_addr_q),
    .buf_rd_en          (buf_rd_en),
    .buf_rd_addr        (buf_rd_addr)
);
