module tb_cmult;

  localparam int unsigned Latency = 3;
  localparam int unsigned MaxItems = 30000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic in_valid = 1'b0;
  logic signed [15:0] a_re = '0;
  logic signed [15:0] a_im = '0;
  logic signed [15:0] b_re = '0;
  logic signed [15:0] b_im = '0;
  logic signed [11:0] c_re = '0;
  logic signed [11:0] c_im = '0;
  logic signed [17:0] d_re = '0;
  logic signed [17:0] d_im = '0;
  logic out_valid_a;
  logic out_valid_b;
  logic signed [32:0] out_re_a;
  logic signed [32:0] out_im_a;
  logic signed [30:0] out_re_b;
  logic signed [30:0] out_im_b;

  always #5 clk = ~clk;

  pyr_cmult #(
      .A_W(16),
      .B_W(16)
  ) u_dut_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_a_re  (a_re),
      .in_a_im  (a_im),
      .in_b_re  (b_re),
      .in_b_im  (b_im),
      .out_valid(out_valid_a),
      .out_re   (out_re_a),
      .out_im   (out_im_a)
  );

  pyr_cmult #(
      .A_W(12),
      .B_W(18)
  ) u_dut_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_a_re  (c_re),
      .in_a_im  (c_im),
      .in_b_re  (d_re),
      .in_b_im  (d_im),
      .out_valid(out_valid_b),
      .out_re   (out_re_b),
      .out_im   (out_im_b)
  );

  // STIMULUS AND EXPECTED VALUES
  typedef struct {
    longint a_re;
    longint a_im;
    longint b_re;
    longint b_im;
    longint re;
    longint im;
  } item_t;

  item_t ia[MaxItems];
  item_t ib[MaxItems];
  int op[MaxItems];
  int hold[MaxItems];
  int num_items;

  // SCOREBOARD
  int pending[$];
  longint issue_cycle[MaxItems];
  longint cycle = 0;
  int checks = 0;
  int errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (out_valid_a != out_valid_b) begin
      errors++;
      $error("output valids differ between the two instances");
    end
    if (out_valid_a) begin
      int item;
      if (pending.size() == 0) begin
        errors++;
        $error("output with nothing pending");
      end else begin
        item = pending.pop_front();
        checks += 3;
        if (cycle - issue_cycle[item] != Latency) begin
          errors++;
          $error("item %0d: latency %0d", item, cycle - issue_cycle[item]);
        end
        if (longint'(out_re_a) != ia[item].re || longint'(out_im_a) != ia[item].im) begin
          errors++;
          $error("A item %0d: (%0d, %0d) x (%0d, %0d) gave (%0d, %0d), expected (%0d, %0d)", item,
                 ia[item].a_re, ia[item].a_im, ia[item].b_re, ia[item].b_im, out_re_a, out_im_a,
                 ia[item].re, ia[item].im);
        end
        if (longint'(out_re_b) != ib[item].re || longint'(out_im_b) != ib[item].im) begin
          errors++;
          $error("B item %0d: (%0d, %0d) x (%0d, %0d) gave (%0d, %0d), expected (%0d, %0d)", item,
                 ib[item].a_re, ib[item].a_im, ib[item].b_re, ib[item].b_im, out_re_b, out_im_b,
                 ib[item].re, ib[item].im);
        end
      end
    end
  end

  // DRIVER
  task automatic read_case();
    string casedir;
    int fd;
    int got;
    if (!$value$plusargs("casedir=%s", casedir)) $fatal(1, "no +casedir");
    fd = $fopen({casedir, "/meta.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open meta.txt");
    got = $fscanf(fd, "%d", num_items);
    $fclose(fd);
    fd = $fopen({casedir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open stim.txt");
    for (int k = 0; k < num_items; k++) begin
      got = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          op[k],
          hold[k],
          ia[k].a_re,
          ia[k].a_im,
          ia[k].b_re,
          ia[k].b_im,
          ia[k].re,
          ia[k].im,
          ib[k].a_re,
          ib[k].a_im,
          ib[k].b_re,
          ib[k].b_im,
          ib[k].re,
          ib[k].im
      );
      if (got != 14) $fatal(1, "stim.txt line %0d: read %0d fields", k + 1, got);
    end
    $fclose(fd);
  endtask

  initial begin
    int resets = 0;
    read_case();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int k = 0; k < num_items; k++) begin
      if (op[k] == 1) begin
        // Reset inside a cycle, drop what is in flight, offer the next item at once.
        @(posedge clk);
        #3 rst_n = 1'b0;
        in_valid = 1'b0;
        pending.delete();
        repeat (hold[k]) @(posedge clk);
        #1 rst_n = 1'b1;
        resets++;
      end else begin
        repeat (hold[k]) begin
          @(posedge clk);
          #1 in_valid = 1'b0;
        end
        @(posedge clk);
      end
      #1;
      in_valid = 1'b1;
      a_re = 16'(ia[k].a_re);
      a_im = 16'(ia[k].a_im);
      b_re = 16'(ia[k].b_re);
      b_im = 16'(ia[k].b_im);
      c_re = 12'(ib[k].a_re);
      c_im = 12'(ib[k].a_im);
      d_re = 18'(ib[k].b_re);
      d_im = 18'(ib[k].b_im);
      issue_cycle[k] = cycle;
      pending.push_back(k);
    end
    @(posedge clk);
    #1 in_valid = 1'b0;
    repeat (Latency + 5) @(posedge clk);
    if (pending.size() != 0) begin
      errors++;
      $error("%0d items never came out", pending.size());
    end
    if (checks == 0) $fatal(1, "no checks ran");
    if (errors == 0) begin
      $display("TEST PASSED %0d checks, %0d resets", checks, resets);
    end else begin
      $display("TEST FAILED %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
