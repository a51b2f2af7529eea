module tb_rsqrt;

  localparam int unsigned Latency = 12;
  localparam int unsigned WidthA = 48;
  localparam int unsigned WidthB = 20;
  localparam int unsigned ExpWA = $clog2((WidthA + 1) / 2);
  localparam int unsigned ExpWB = $clog2((WidthB + 1) / 2);
  localparam int unsigned MaxItems = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic in_valid = 1'b0;
  logic [WidthA-1:0] in_x_a = '0;
  logic [WidthB-1:0] in_x_b = '0;
  logic out_valid_a;
  logic out_valid_b;
  logic out_zero_a;
  logic out_zero_b;
  logic [23:0] out_mant_a;
  logic [23:0] out_mant_b;
  logic [ExpWA-1:0] out_exp_a;
  logic [ExpWB-1:0] out_exp_b;

  always #5 clk = ~clk;

  pyr_rsqrt #(
      .IN_W(WidthA)
  ) u_dut_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_x     (in_x_a),
      .out_valid(out_valid_a),
      .out_zero (out_zero_a),
      .out_mant (out_mant_a),
      .out_exp  (out_exp_a)
  );

  pyr_rsqrt #(
      .IN_W(WidthB)
  ) u_dut_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_x     (in_x_b),
      .out_valid(out_valid_b),
      .out_zero (out_zero_b),
      .out_mant (out_mant_b),
      .out_exp  (out_exp_b)
  );

  // STIMULUS AND EXPECTED VALUES
  logic [WidthA-1:0] x_a[MaxItems];
  logic [WidthB-1:0] x_b[MaxItems];
  int op[MaxItems];
  int hold[MaxItems];
  int exp_a[MaxItems];
  int exp_b[MaxItems];
  real ref_a[MaxItems];
  real ref_b[MaxItems];
  int num_items;
  real rel_bound;

  // SCOREBOARD
  int pending[$];
  int issue_cycle[MaxItems];
  longint cycle = 0;
  int checks = 0;
  int errors = 0;
  int outputs = 0;
  real worst_a = 0.0;
  real worst_b = 0.0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check_one(input string name, input int item, input logic zero,
                           input logic [23:0] mant, input int exponent, input int exp_ref,
                           input real value_ref, input logic [WidthA-1:0] x, inout real worst);
    real value;
    real rel;
    checks++;
    if (value_ref == 0.0) begin
      if (!zero || mant != 0 || exponent != 0) begin
        errors++;
        $error("%s item %0d: zero input gave zero=%0b mant=%h exp=%0d", name, item, zero, mant,
               exponent);
      end
      return;
    end
    if (zero || exponent != exp_ref) begin
      errors++;
      $error("%s item %0d x=%0h: zero=%0b exp=%0d, expected exp %0d", name, item, x, zero,
             exponent, exp_ref);
      return;
    end
    value = real'(mant) / real'(1 << 23) / (2.0 ** exponent);
    rel   = (value - value_ref) / value_ref;
    if (rel < 0) rel = -rel;
    if (rel > worst) worst = rel;
    if (rel >= rel_bound) begin
      errors++;
      $error("%s item %0d x=%0h: got %.12e expected %.12e, relative error %.3e", name, item, x,
             value, value_ref, rel);
    end
  endtask

  always @(negedge clk) begin
    if (out_valid_a != out_valid_b) begin
      errors++;
      $error("output valids differ between the two instances");
    end
    if (out_valid_a) begin
      int item;
      outputs++;
      if (pending.size() == 0) begin
        errors++;
        $error("output with nothing pending");
      end else begin
        item = pending.pop_front();
        checks++;
        if (cycle - issue_cycle[item] != Latency) begin
          errors++;
          $error("item %0d: latency %0d, expected %0d", item, cycle - issue_cycle[item], Latency);
        end
        check_one("A", item, out_zero_a, out_mant_a, int'(out_exp_a), exp_a[item], ref_a[item],
                  x_a[item], worst_a);
        check_one("B", item, out_zero_b, out_mant_b, int'(out_exp_b), exp_b[item], ref_b[item],
                  WidthA'(x_b[item]), worst_b);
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
    got = $fscanf(fd, "%d %f", num_items, rel_bound);
    $fclose(fd);
    fd = $fopen({casedir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open stim.txt");
    for (int i = 0; i < num_items; i++) begin
      got = $fscanf(
          fd,
          "%d %d %h %d %f %h %d %f",
          op[i],
          hold[i],
          x_a[i],
          exp_a[i],
          ref_a[i],
          x_b[i],
          exp_b[i],
          ref_b[i]
      );
      if (got != 8) $fatal(1, "stim.txt line %0d: read %0d fields", i + 1, got);
    end
    $fclose(fd);
  endtask

  initial begin
    int resets = 0;
    read_case();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int i = 0; i < num_items; i++) begin
      if (op[i] == 1) begin
        // Reset at a point inside the cycle, drop whatever is in flight, and offer the next
        // item in the first cycle after release.
        @(posedge clk);
        #3 rst_n = 1'b0;
        in_valid = 1'b0;
        pending.delete();
        repeat (hold[i]) @(posedge clk);
        #1 rst_n = 1'b1;
        resets++;
      end else begin
        repeat (hold[i]) begin
          @(posedge clk);
          #1 in_valid = 1'b0;
        end
      end
      if (op[i] != 1) @(posedge clk);
      #1;
      in_valid = 1'b1;
      in_x_a = x_a[i];
      in_x_b = x_b[i];
      issue_cycle[i] = int'(cycle) + 0;
      pending.push_back(i);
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
      $display(
          "TEST PASSED %0d checks, %0d outputs, %0d resets, worst relative error 2^%.2f (A) 2^%.2f (B)",
          checks, outputs, resets, $ln(worst_a) / $ln(2.0), $ln(worst_b) / $ln(2.0));
    end else begin
      $display("TEST FAILED %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
