module tb_log2db;

  localparam int unsigned Latency = 6;
  localparam int unsigned WidthA = 48;
  localparam int unsigned WidthB = 32;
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
  logic signed [15:0] out_db_a;
  logic signed [15:0] out_db_b;

  always #5 clk = ~clk;

  pyr_log2db #(
      .IN_W    (WidthA),
      .IN_FRAC (0),
      .OUT_W   (16),
      .OUT_FRAC(6)
  ) u_dut_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_x     (in_x_a),
      .out_valid(out_valid_a),
      .out_zero (out_zero_a),
      .out_db   (out_db_a)
  );

  pyr_log2db #(
      .IN_W    (WidthB),
      .IN_FRAC (16),
      .OUT_W   (16),
      .OUT_FRAC(6)
  ) u_dut_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_x     (in_x_b),
      .out_valid(out_valid_b),
      .out_zero (out_zero_b),
      .out_db   (out_db_b)
  );

  // STIMULUS AND EXPECTED VALUES
  logic [WidthA-1:0] x_a[MaxItems];
  logic [WidthB-1:0] x_b[MaxItems];
  int op[MaxItems];
  int hold[MaxItems];
  real ref_a[MaxItems];
  real ref_b[MaxItems];
  int num_items;
  real bound;

  // SCOREBOARD
  int pending[$];
  int issue_cycle[MaxItems];
  longint cycle = 0;
  int checks = 0;
  int errors = 0;
  int outputs = 0;
  real worst = 0.0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check_one(input string name, input int item, input logic zero,
                           input logic signed [15:0] db, input logic [WidthA-1:0] x,
                           input real db_ref);
    real err;
    checks++;
    if (x == 0) begin
      if (!zero || db != -16'sd32768) begin
        errors++;
        $error("%s item %0d: zero input gave zero=%0b db=%0d", name, item, zero, db);
      end
      return;
    end
    err = real'(db) - db_ref;
    if (err < 0) err = -err;
    if (err > worst) worst = err;
    if (zero || err > bound) begin
      errors++;
      $error("%s item %0d x=%0h: got %0d expected %.4f (zero=%0b)", name, item, x, db, db_ref,
             zero);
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
        check_one("A", item, out_zero_a, out_db_a, x_a[item], ref_a[item]);
        check_one("B", item, out_zero_b, out_db_b, WidthA'(x_b[item]), ref_b[item]);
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
    got = $fscanf(fd, "%d %f", num_items, bound);
    $fclose(fd);
    fd = $fopen({casedir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open stim.txt");
    for (int i = 0; i < num_items; i++) begin
      got = $fscanf(fd, "%d %d %h %f %h %f", op[i], hold[i], x_a[i], ref_a[i], x_b[i], ref_b[i]);
      if (got != 6) $fatal(1, "stim.txt line %0d: read %0d fields", i + 1, got);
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
        // Reset inside a cycle, drop what is in flight, offer the next item at once.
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
        @(posedge clk);
      end
      #1;
      in_valid = 1'b1;
      in_x_a = x_a[i];
      in_x_b = x_b[i];
      issue_cycle[i] = int'(cycle);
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
      $display("TEST PASSED %0d checks, %0d outputs, %0d resets, worst error %.4f steps", checks,
               outputs, resets, worst);
    end else begin
      $display("TEST FAILED %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
