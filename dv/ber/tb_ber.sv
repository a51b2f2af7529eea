module tb_ber
  import pyr_pkg::*;
  import comb_tb_pkg::*;
#(
    parameter int unsigned NumAnt = 4
);

  localparam int unsigned CyclesPerJob = 20000;
  localparam int unsigned RecWordsMax = RecordMaxBytes / 16;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic regs_dp_clear = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // REGISTERS
  global_config_t                                                  regs_cfg;
  logic           [        1:0][LayoutFields-1:0][            7:0] regs_layout;
  logic           [        1:0][      NumTsc-1:0][MidambleLen-1:0] regs_midambles;
  logic           [        1:0][   MaxStates-1:0][            2:0] regs_labels;

  // CHAIN SIGNALS
  logic                                                            buf_load_free;
  logic                                                            load_buf_wr_en;
  logic           [   ZAddrW:0]                                    load_buf_wr_addr;
  ch_iq_t         [ NumAnt-1:0]                                    load_buf_wr_data;
  logic                                                            load_buf_job_valid;
  logic                                                            buf_load_job_ready;
  job_desc_t                                                       load_buf_job_desc;
  sync_result_t                                                    load_buf_job_sync;
  chan_result_t                                                    load_buf_job_chan;
  logic                                                            comb_pre_free;
  logic                                                            comb_pre_wr_en;
  logic           [ ZAddrW-1:0]                                    comb_pre_wr_addr;
  ch_iq_t                                                          comb_pre_wr_data;
  logic                                                            comb_pre_job_valid;
  logic                                                            comb_pre_job_ready;
  job_desc_t                                                       comb_pre_job_desc;
  sync_result_t                                                    comb_pre_job_sync;
  burst_meas_t                                                     comb_pre_job_meas;
  comb_result_t                                                    comb_pre_job_comb;
  logic                                                            pre_eq_free;
  logic                                                            pre_eq_wr_en;
  logic           [ ZAddrW-1:0]                                    pre_eq_wr_addr;
  ch_iq_t                                                          pre_eq_wr_data;
  logic                                                            pre_eq_job_valid;
  logic                                                            pre_eq_job_ready;
  job_desc_t                                                       pre_eq_job_desc;
  sync_result_t                                                    pre_eq_job_sync;
  burst_meas_t                                                     pre_eq_job_meas;
  pre_result_t                                                     pre_eq_job_pre;
  logic                                                            eq_demap_job_valid;
  logic                                                            eq_demap_job_ready;
  job_desc_t                                                       eq_demap_job_desc;
  sync_result_t                                                    eq_demap_job_sync;
  burst_meas_t                                                     eq_demap_job_meas;
  logic           [Sigma2W-1:0]                                    eq_demap_job_sigma2;
  logic                                                            eq_demap_sym_valid;
  logic                                                            eq_demap_sym_ready;
  eq_symbol_t                                                      eq_demap_sym;
  logic                                                            eq_demap_sym_last;
  logic                                                            demap_out_rec_valid;
  logic                                                            demap_out_rec_ready;
  rec_word_t                                                       demap_out_rec_word;
  logic                                                            demap_regs_record;
  logic                                                            demap_regs_bank_release;
  logic                                                            demap_regs_bank_release_bank;

  // LOADER SIDE
  comb_load_bfm #(
      .NumAnt(NumAnt)
  ) u_load (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_dp_clear     (regs_dp_clear),
      .buf_load_free     (buf_load_free),
      .load_buf_wr_en    (load_buf_wr_en),
      .load_buf_wr_addr  (load_buf_wr_addr),
      .load_buf_wr_data  (load_buf_wr_data),
      .load_buf_job_valid(load_buf_job_valid),
      .buf_load_job_ready(buf_load_job_ready),
      .load_buf_job_desc (load_buf_job_desc),
      .load_buf_job_sync (load_buf_job_sync),
      .load_buf_job_chan (load_buf_job_chan)
  );

  // COMBINER
  pyr_combiner #(
      .NumAnt(NumAnt)
  ) u_combiner (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_dp_clear      (regs_dp_clear),
      .regs_comb_cfg      (regs_cfg),
      .regs_comb_layout   (regs_layout),
      .regs_comb_midambles(regs_midambles),
      .buf_load_free      (buf_load_free),
      .load_buf_wr_en     (load_buf_wr_en),
      .load_buf_wr_addr   (load_buf_wr_addr),
      .load_buf_wr_data   (load_buf_wr_data),
      .load_buf_job_valid (load_buf_job_valid),
      .buf_load_job_ready (buf_load_job_ready),
      .load_buf_job_desc  (load_buf_job_desc),
      .load_buf_job_sync  (load_buf_job_sync),
      .load_buf_job_chan  (load_buf_job_chan),
      .comb_pre_free      (comb_pre_free),
      .comb_pre_wr_en     (comb_pre_wr_en),
      .comb_pre_wr_addr   (comb_pre_wr_addr),
      .comb_pre_wr_data   (comb_pre_wr_data),
      .comb_pre_job_valid (comb_pre_job_valid),
      .comb_pre_job_ready (comb_pre_job_ready),
      .comb_pre_job_desc  (comb_pre_job_desc),
      .comb_pre_job_sync  (comb_pre_job_sync),
      .comb_pre_job_meas  (comb_pre_job_meas),
      .comb_pre_job_comb  (comb_pre_job_comb)
  );

  // PREFILTER
  pyr_prefilter u_prefilter (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_dp_clear    (regs_dp_clear),
      .regs_pre_layout  (regs_layout),
      .sel_pre_free     (comb_pre_free),
      .sel_pre_wr_en    (comb_pre_wr_en),
      .sel_pre_wr_addr  (comb_pre_wr_addr),
      .sel_pre_wr_data  (comb_pre_wr_data),
      .sel_pre_job_valid(comb_pre_job_valid),
      .sel_pre_job_ready(comb_pre_job_ready),
      .sel_pre_job_desc (comb_pre_job_desc),
      .sel_pre_job_sync (comb_pre_job_sync),
      .sel_pre_job_meas (comb_pre_job_meas),
      .sel_pre_job_comb (comb_pre_job_comb),
      .pre_eq_free      (pre_eq_free),
      .pre_eq_wr_en     (pre_eq_wr_en),
      .pre_eq_wr_addr   (pre_eq_wr_addr),
      .pre_eq_wr_data   (pre_eq_wr_data),
      .pre_eq_job_valid (pre_eq_job_valid),
      .pre_eq_job_ready (pre_eq_job_ready),
      .pre_eq_job_desc  (pre_eq_job_desc),
      .pre_eq_job_sync  (pre_eq_job_sync),
      .pre_eq_job_meas  (pre_eq_job_meas),
      .pre_eq_job_pre   (pre_eq_job_pre)
  );

  // EQUALIZER
  pyr_equalizer u_equalizer (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_dp_clear      (regs_dp_clear),
      .regs_eq_layout     (regs_layout),
      .regs_eq_midambles  (regs_midambles),
      .pre_eq_free        (pre_eq_free),
      .pre_eq_wr_en       (pre_eq_wr_en),
      .pre_eq_wr_addr     (pre_eq_wr_addr),
      .pre_eq_wr_data     (pre_eq_wr_data),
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
      .eq_demap_sym_valid (eq_demap_sym_valid),
      .eq_demap_sym_ready (eq_demap_sym_ready),
      .eq_demap_sym       (eq_demap_sym),
      .eq_demap_sym_last  (eq_demap_sym_last)
  );

  // DEMAPPER
  pyr_demapper u_demapper (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_dp_clear               (regs_dp_clear),
      .regs_demap_layout           (regs_layout),
      .regs_demap_labels           (regs_labels),
      .regs_demap_midambles        (regs_midambles),
      .regs_demap_soft_scale       (regs_cfg.soft_scale),
      .eq_demap_job_valid          (eq_demap_job_valid),
      .eq_demap_job_ready          (eq_demap_job_ready),
      .eq_demap_job_desc           (eq_demap_job_desc),
      .eq_demap_job_sync           (eq_demap_job_sync),
      .eq_demap_job_meas           (eq_demap_job_meas),
      .eq_demap_job_sigma2         (eq_demap_job_sigma2),
      .eq_demap_sym_valid          (eq_demap_sym_valid),
      .eq_demap_sym_ready          (eq_demap_sym_ready),
      .eq_demap_sym                (eq_demap_sym),
      .eq_demap_sym_last           (eq_demap_sym_last),
      .demap_out_rec_valid         (demap_out_rec_valid),
      .demap_out_rec_ready         (demap_out_rec_ready),
      .demap_out_rec_word          (demap_out_rec_word),
      .demap_regs_record           (demap_regs_record),
      .demap_regs_bank_release     (demap_regs_bank_release),
      .demap_regs_bank_release_bank(demap_regs_bank_release_bank)
  );

  // PLUSARGS
  int unsigned dump = 0;  // write every stage's output for the stage comparison
  int unsigned ready_pct = 100;

  // COUNTERS
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned records = 0;
  int unsigned words_in_record = 0;
  int unsigned comb_jobs = 0;
  int unsigned pre_jobs = 0;
  int unsigned eq_jobs = 0;
  int unsigned eq_symbols = 0;
  int rec_fd;
  int stage_fd;

  logic [RecWordW-1:0] record_words[RecWordsMax];

  function automatic void fail(input string message);
    errors++;
    $error("tb_ber: %s", message);
  endfunction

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

  // SETTINGS
  task automatic apply_settings(input settings_t s);
    regs_cfg = '0;
    regs_cfg.enable = 1'b1;
    regs_cfg.forget_lambda = s.forget_lambda;
    regs_cfg.num_taps_bank0 = s.taps_bank0;
    regs_cfg.num_taps_bank1 = s.taps_bank1;
    regs_cfg.loop_quality = s.loop_quality;
    regs_cfg.soft_scale = 8'd16;
    regs_cfg.ambiguity_ratio = 8'd192;
    regs_cfg.noburst_ratio = 8'd32;
    regs_cfg.win_len = 8'd188;
    regs_cfg.win_pre = 5'd20;
    regs_cfg.guard_point = QsymSlotW'(GuardPointDefault);
    for (int b = 0; b < 2; b++) begin
      for (int t = 0; t < NumTsc; t++) regs_midambles[b][t] = midamble[b][t];
      for (int f = 0; f < LayoutFields; f++) regs_layout[b][f] = layout[b][f];
      for (int p = 0; p < MaxStates; p++) regs_labels[b][p] = 3'(p ^ (p >> 1));
    end
  endtask

  // RECORD SINK
  // Every record is written as one line: the job number and its words, word 0 first.
  always @(negedge clk) begin
    demap_out_rec_ready <= rst_n && ($urandom_range(99, 0) < ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && demap_out_rec_valid && demap_out_rec_ready) begin
      if (words_in_record < RecWordsMax) record_words[words_in_record] = demap_out_rec_word.data;
      words_in_record++;
      if (demap_out_rec_word.last) begin
        checks++;
        if (records >= num_jobs) begin
          fail($sformatf("record %0d beyond the %0d jobs", records, num_jobs));
        end else if (words_in_record > RecWordsMax || words_in_record < 4) begin
          fail($sformatf("record %0d has %0d words", records, words_in_record));
        end else begin
          logic [15:0] length;
          length = record_words[0][15:0];
          if (int'(length) != 16 * words_in_record) begin
            fail($sformatf(
                 "record %0d: length %0d bytes in %0d words", records, length, words_in_record));
          end
          if (int'(record_words[0][31:24]) != int'(job_desc[records].carrier)
              || int'(record_words[0][63:32]) != int'(job_desc[records].frame)
              || int'(record_words[0][71:64]) != int'(job_desc[records].slot)) begin
            fail($sformatf("record %0d is not the record of job %0d", records, records));
          end
          $fwrite(rec_fd, "%0d", records);
          for (int w = 0; w < words_in_record; w++) $fwrite(rec_fd, " %032h", record_words[w]);
          $fwrite(rec_fd, "\n");
        end
        records++;
        words_in_record = 0;
      end
    end
  end

  // STAGE DUMPS
  always @(posedge clk) begin
    if (rst_n && dump != 0) begin
      if (comb_pre_wr_en) begin
        $fwrite(stage_fd, "z %0d %0d %s\n", comb_jobs, comb_pre_wr_addr, iq_text(comb_pre_wr_data));
      end
      if (comb_pre_job_valid && comb_pre_job_ready) begin
        $fwrite(stage_fd, "c %0d %0d %0d%s\n", comb_jobs, comb_pre_job_comb.sigma2,
                comb_pre_job_comb.stream, taps_text(comb_pre_job_comb.c));
      end
      if (pre_eq_wr_en) begin
        $fwrite(stage_fd, "y %0d %0d %s\n", pre_jobs, pre_eq_wr_addr, iq_text(pre_eq_wr_data));
      end
      if (pre_eq_job_valid && pre_eq_job_ready) begin
        $fwrite(stage_fd, "b %0d %0d%s%s\n", pre_jobs, pre_eq_job_pre.sigma2, taps_text(
                pre_eq_job_pre.b_right), taps_text(pre_eq_job_pre.b_left));
      end
      if (eq_demap_job_valid && eq_demap_job_ready) begin
        $fwrite(stage_fd, "s %0d %0d\n", eq_jobs, eq_demap_job_sigma2);
      end
      if (eq_demap_sym_valid && eq_demap_sym_ready) begin
        $fwrite(stage_fd, "d %0d %0d %0d %0d", eq_jobs, eq_demap_sym.index, eq_demap_sym.decision,
                eq_demap_sym.error);
        for (int x = 0; x < MaxStates; x++) $fwrite(stage_fd, " %0d", eq_demap_sym.metric[x]);
        $fwrite(stage_fd, "\n");
      end
    end
  end

  // Job numbers at each interface advance after the dumps of the same edge.
  always @(posedge clk) begin
    if (rst_n) begin
      if (comb_pre_job_valid && comb_pre_job_ready) comb_jobs <= comb_jobs + 1;
      if (pre_eq_job_valid && pre_eq_job_ready) pre_jobs <= pre_jobs + 1;
      if (eq_demap_sym_valid && eq_demap_sym_ready) eq_symbols <= eq_symbols + 1;
      if (eq_demap_sym_valid && eq_demap_sym_ready && eq_demap_sym_last) eq_jobs <= eq_jobs + 1;
    end
  end

  // MAIN
  initial begin
    longint unsigned limit;
    load_case();
    void'($value$plusargs("dump=%d", dump));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    for (int j = 1; j < num_jobs; j++) begin
      if (job_settings[j] != job_settings[0]) $fatal(1, "tb_ber: job %0d has other settings", j);
      if (job_sync[j].no_burst) $fatal(1, "tb_ber: job %0d is a no-burst job", j);
    end
    apply_settings(job_settings[0]);
    rec_fd = $fopen({casedir, "/records.txt"}, "w");
    if (rec_fd == 0) $fatal(1, "tb_ber: cannot write records.txt");
    if (dump != 0) begin
      stage_fd = $fopen({casedir, "/stages.txt"}, "w");
      if (stage_fd == 0) $fatal(1, "tb_ber: cannot write stages.txt");
    end

    // The reset needs a falling edge, since the flops start at random values.
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int j = 0; j < num_jobs; j++) u_load.push(j);

    limit = longint'(num_jobs) * CyclesPerJob + 10000;
    while (records < num_jobs && cycle < limit) @(posedge clk);
    repeat (20) @(posedge clk);

    if (records < num_jobs)
      fail($sformatf("%0d of %0d records after %0d cycles", records, num_jobs, cycle));
    if (u_load.errors != 0) fail($sformatf("loader BFM reported %0d errors", u_load.errors));
    $fclose(rec_fd);
    if (dump != 0) $fclose(stage_fd);
    $display("tb_ber: %0d jobs, %0d records, %0d symbols, %0d cycles (%0d per job)", num_jobs,
             records, eq_symbols, cycle, cycle / num_jobs);
    if (checks == 0) fail("no record was checked");
    if (errors == 0) $display("TEST PASSED %0d records", records);
    else $display("TEST FAILED %0d errors", errors);
    $finish;
  end

endmodule
