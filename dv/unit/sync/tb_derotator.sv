// Testbench of pyr_derotator against the model's vectors, with gaps and a clear in mid-stream.
module tb_derotator
  import pyr_pkg::*;
;

  localparam int unsigned TagW = 16;
  localparam int unsigned Latency = 3;

  string  casedir;
  logic   clk;
  logic   rst_n;
  logic   regs_dp_clear;
  longint cycle;

  initial clk = 1'b0;
  always #1 clk = !clk;
  always_ff @(posedge clk) cycle <= cycle + 1;

  logic                   in_valid;
  modulation_e            in_modulation;
  logic        [     4:0] in_index;
  iq_t                    in_sample;
  logic        [TagW-1:0] in_tag;
  logic                   out_valid;
  ch_iq_t                 out_sample;
  logic        [TagW-1:0] out_tag;

  pyr_derotator #(
      .TagW(TagW)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_dp_clear(regs_dp_clear),
      .in_valid     (in_valid),
      .in_modulation(in_modulation),
      .in_index     (in_index),
      .in_sample    (in_sample),
      .in_tag       (in_tag),
      .out_valid    (out_valid),
      .out_sample   (out_sample),
      .out_tag      (out_tag)
  );

  int num;
  int vec_mod[];
  int vec_index[];
  int vec_i[];
  int vec_q[];
  int exp_i[];
  int exp_q[];
  int checks;
  int errors;
  int sent;
  int received;
  int expect_next;
  longint sent_cycle[];
  int clear_at;

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  initial begin
    int fd;
    int n;
    if (!$value$plusargs("casedir=%s", casedir)) casedir = ".";
    fd = $fopen({casedir, "/derot.txt"}, "r");
    if (fd == 0) $fatal(1, "no derot.txt in %s", casedir);
    n = $fscanf(fd, "%d", num);
    vec_mod = new[num];
    vec_index = new[num];
    vec_i = new[num];
    vec_q = new[num];
    exp_i = new[num];
    exp_q = new[num];
    sent_cycle = new[num];
    for (int k = 0; k < num; k++) begin
      n = $fscanf(fd, "%d %d %d %d %d %d", vec_mod[k], vec_index[k], vec_i[k], vec_q[k], exp_i[k],
                  exp_q[k]);
    end
    $fclose(fd);
    checks = 0;
    errors = 0;
    sent = 0;
    received = 0;
    expect_next = 0;
    clear_at = num / 2;
    cycle = 0;
    in_valid = 1'b0;
    regs_dp_clear = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Inputs from the first cycle after reset, with random gaps
    while (sent < num) begin
      in_valid = ($urandom_range(99) < 70);
      if (in_valid) begin
        in_modulation = modulation_e'(vec_mod[sent]);
        in_index = 5'(vec_index[sent]);
        in_sample.i = 12'(vec_i[sent]);
        in_sample.q = 12'(vec_q[sent]);
        in_tag = TagW'(sent);
        sent_cycle[sent] = cycle;
      end
      @(negedge clk);
      if (in_valid) sent++;
      // A clear in mid-stream drops every sample still in the pipeline.
      if (sent == clear_at && in_valid) begin
        in_valid = 1'b0;
        regs_dp_clear = 1'b1;
        @(negedge clk);
        regs_dp_clear = 1'b0;
        expect_next   = sent;
      end
    end
    in_valid = 1'b0;
    repeat (10) @(negedge clk);
    if (received == 0 || checks == 0) fail("no output checked");
    if (expect_next != num) fail($sformatf("%0d of %0d samples out", expect_next, num));
    if (errors == 0) $display("TEST PASSED %0d checks, %0d samples", checks, received);
    else $display("TEST FAILED %0d errors", errors);
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n && out_valid && !regs_dp_clear) begin
      int k;
      k = int'(out_tag);
      checks++;
      if (k < expect_next) begin
        fail($sformatf("sample %0d came out after a clear", k));
      end else begin
        if (k != expect_next)
          fail($sformatf("sample %0d out of order, expected %0d", k, expect_next));
        if (cycle - sent_cycle[k] != Latency)
          fail($sformatf("sample %0d latency %0d", k, cycle - sent_cycle[k]));
        if (int'(out_sample.i) != exp_i[k] || int'(out_sample.q) != exp_q[k]) begin
          fail($sformatf(
               "sample %0d: (%0d, %0d), expected (%0d, %0d)",
               k,
               out_sample.i,
               out_sample.q,
               exp_i[k],
               exp_q[k]
               ));
        end
        expect_next = k + 1;
        received++;
      end
    end
  end

endmodule
