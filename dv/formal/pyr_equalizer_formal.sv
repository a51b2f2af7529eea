// Formal harness for the equalizer's bank bookkeeping, with the datapath blocks cut out.
module pyr_equalizer_formal
  import pyr_pkg::*;
(
    input logic                                                         clk,
    input logic                                                         rst_n,
    input logic                                                         regs_dp_clear,
    input logic         [       1:0][LayoutFields-1:0][            7:0] regs_eq_layout,
    input logic         [       1:0][      NumTsc-1:0][MidambleLen-1:0] regs_eq_midambles,
    input logic                                                         pre_eq_wr_en,
    input logic         [ZAddrW-1:0]                                    pre_eq_wr_addr,
    input ch_iq_t                                                       pre_eq_wr_data,
    input logic                                                         pre_eq_job_valid,
    input job_desc_t                                                    pre_eq_job_desc,
    input sync_result_t                                                 pre_eq_job_sync,
    input burst_meas_t                                                  pre_eq_job_meas,
    input pre_result_t                                                  pre_eq_job_pre,
    input logic                                                         eq_demap_job_ready,
    input logic                                                         eq_demap_sym_ready
);

  // DESIGN UNDER PROOF
  logic                       pre_eq_free;
  logic                       pre_eq_job_ready;
  logic                       eq_demap_job_valid;
  job_desc_t                  eq_demap_job_desc;
  sync_result_t               eq_demap_job_sync;
  burst_meas_t                eq_demap_job_meas;
  logic         [Sigma2W-1:0] eq_demap_job_sigma2;
  logic                       eq_demap_sym_valid;
  eq_symbol_t                 eq_demap_sym;
  logic                       eq_demap_sym_last;

  pyr_equalizer u_equalizer (.*);

  // RESET AT THE START
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  a_start_in_reset :
  assume property (@(posedge clk) started_q || !rst_n);

endmodule
