module ber_core_tap
  import pyr_pkg::*;
#(
    parameter int unsigned NumAnt = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      load_buf_wr_en,
    input logic         [  ZAddrW:0] load_buf_wr_addr,
    input ch_iq_t       [NumAnt-1:0] load_buf_wr_data,
    input logic                      load_buf_job_valid,
    input logic                      buf_load_job_ready,
    input job_desc_t                 load_buf_job_desc,
    input sync_result_t              load_buf_job_sync,
    input chan_result_t              load_buf_job_chan,
    input logic                      sel_pre_wr_en,
    input logic         [ZAddrW-1:0] sel_pre_wr_addr,
    input ch_iq_t                    sel_pre_wr_data,
    input logic                      sel_pre_job_valid,
    input logic                      sel_pre_job_ready,
    input comb_result_t              sel_pre_job_comb,
    input logic                      pre_eq_wr_en,
    input logic         [ZAddrW-1:0] pre_eq_wr_addr,
    input ch_iq_t                    pre_eq_wr_data,
    input logic                      pre_eq_job_valid,
    input logic                      pre_eq_job_ready,
    input pre_result_t               pre_eq_job_pre,
    input logic                      eq_demap_sym_valid,
    input logic                      eq_demap_sym_ready,
    input eq_symbol_t                eq_demap_sym,
    input logic                      eq_demap_sym_last
);

  int fd = 0;
  int unsigned load_jobs = 0;
  int unsigned comb_jobs = 0;
  int unsigned pre_jobs = 0;
  int unsigned eq_jobs = 0;
  string casedir;

  initial begin
    if ($value$plusargs("casedir=%s", casedir)) fd = $fopen({casedir, "/tap.txt"}, "w");
  end

  function automatic string iq_text(input ch_iq_t value);
    int i_value;
    int q_value;
    i_value = value.i;
    q_value = value.q;
    return $sformatf("%0d %0d", i_value, q_value);
  endfunction

  function automatic string taps_text(input taps_t taps);
    string text;
    text = "";
    for (int k = 0; k < MaxTaps; k++) text = {text, " ", iq_text(taps[k])};
    return text;
  endfunction

  // STAGE DUMPS
  always @(posedge clk) begin
    if (rst_n && fd != 0) begin
      if (load_buf_wr_en) begin
        $fwrite(fd, "w %0d %0d", load_jobs, load_buf_wr_addr);
        for (int a = 0; a < NumAnt; a++) $fwrite(fd, " %s", iq_text(load_buf_wr_data[a]));
        $fwrite(fd, "\n");
      end
      if (load_buf_job_valid && buf_load_job_ready) begin
        $fwrite(fd, "j %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", load_jobs,
                load_buf_job_desc.carrier, load_buf_job_desc.frame, load_buf_job_desc.slot,
                load_buf_job_sync.no_burst, load_buf_job_sync.modulation, load_buf_job_sync.tsc,
                load_buf_job_sync.mid_start, load_buf_job_desc.table_bank,
                load_buf_job_desc.num_taps);
        $fwrite(fd, "h %0d %h\n", load_jobs, load_buf_job_chan);
        load_jobs <= load_jobs + 1;
      end
      if (sel_pre_wr_en)
        $fwrite(fd, "z %0d %0d %s\n", comb_jobs, sel_pre_wr_addr, iq_text(sel_pre_wr_data));
      if (sel_pre_job_valid && sel_pre_job_ready) begin
        $fwrite(fd, "c %0d %0d %0d%s\n", comb_jobs, sel_pre_job_comb.sigma2,
                sel_pre_job_comb.stream, taps_text(sel_pre_job_comb.c));
        comb_jobs <= comb_jobs + 1;
      end
      if (pre_eq_wr_en)
        $fwrite(fd, "y %0d %0d %s\n", pre_jobs, pre_eq_wr_addr, iq_text(pre_eq_wr_data));
      if (pre_eq_job_valid && pre_eq_job_ready) begin
        $fwrite(fd, "b %0d %0d%s%s\n", pre_jobs, pre_eq_job_pre.sigma2, taps_text(
                pre_eq_job_pre.b_right), taps_text(pre_eq_job_pre.b_left));
        pre_jobs <= pre_jobs + 1;
      end
      if (eq_demap_sym_valid && eq_demap_sym_ready) begin
        $fwrite(fd, "d %0d %0d %0d %0d", eq_jobs, eq_demap_sym.index, eq_demap_sym.decision,
                eq_demap_sym.error);
        for (int x = 0; x < MaxStates; x++) $fwrite(fd, " %0d", eq_demap_sym.metric[x]);
        $fwrite(fd, "\n");
        if (eq_demap_sym_last) eq_jobs <= eq_jobs + 1;
      end
    end
  end

  final begin
    if (fd != 0) $fclose(fd);
  end

endmodule

bind pyr_rx_core ber_core_tap #(.NumAnt(NumAnt)) u_ber_tap (.*);
