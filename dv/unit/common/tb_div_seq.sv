module tb_div_seq;

  localparam int unsigned MaxItems = 90000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic in_valid_a = 1'b0;
  logic in_valid_b = 1'b0;
  logic in_ready_a;
  logic in_ready_b;
  logic [7:0] num_a = '0;
  logic [7:0] den_a = '0;
  logic [31:0] num_b = '0;
  logic [31:0] den_b = '0;
  logic out_valid_a;
  logic out_valid_b;
  logic [7:0] quot_a;
  logic [7:0] rem_a;
  logic [31:0] quot_b;
  logic [31:0] rem_b;
  logic zero_a;
  logic zero_b;

  always #5 clk = ~clk;

  pyr_div_seq #(
      .WIDTH(8)
  ) u_dut_a (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid_a),
      .in_ready    (in_ready_a),
      .in_num      (num_a),
      .in_den      (den_a),
      .out_valid   (out_valid_a),
      .out_quot    (quot_a),
      .out_rem     (rem_a),
      .out_div_zero(zero_a)
  );

  pyr_div_seq #(
      .WIDTH(32)
  ) u_dut_b (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid_b),
      .in_ready    (in_ready_b),
      .in_num      (num_b),
      .in_den      (den_b),
      .out_valid   (out_valid_b),
      .out_quot    (quot_b),
      .out_rem     (rem_b),
      .out_div_zero(zero_b)
  );

  // STIMULUS AND EXPECTED VALUES
  int width[MaxItems];
  int gap[MaxItems];
  int abort_after[MaxItems];
  logic [31:0] num[MaxItems];
  logic [31:0] den[MaxItems];
  logic [31:0] quot[MaxItems];
  logic [31:0] rem[MaxItems];
  int zero[MaxItems];
  int num_items;

  // SCOREBOARD
  int pending_a[$];
  int pending_b[$];
  longint accept_cycle[MaxItems];
  longint cycle = 0;
  int checks = 0;
  int errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check_one(input string name, input int item, input int latency,
                           input logic [31:0] q, input logic [31:0] r, input logic z);
    checks++;
    if (cycle - accept_cycle[item] != latency) begin
      errors++;
      $error("%s item %0d: latency %0d, expected %0d", name, item, cycle - accept_cycle[item],
             latency);
    end
    if (q != quot[item] || r != rem[item] || z != zero[item][0]) begin
      errors++;
      $error("%s item %0d: %0d / %0d gave %0d rem %0d zero %0b, expected %0d rem %0d zero %0d",
             name, item, num[item], den[item], q, r, z, quot[item], rem[item], zero[item]);
    end
  endtask

  always @(negedge clk) begin
    if (out_valid_a) begin
      if (pending_a.size() == 0) begin
        errors++;
        $error("A: result with nothing pending");
      end else begin
        check_one("A", pending_a.pop_front(), 9, 32'(quot_a), 32'(rem_a), zero_a);
      end
    end
    if (out_valid_b) begin
      if (pending_b.size() == 0) begin
        errors++;
        $error("B: result with nothing pending");
      end else begin
        check_one("B", pending_b.pop_front(), 33, quot_b, rem_b, zero_b);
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
          "%d %d %d %h %h %h %h %d",
          width[k],
          gap[k],
          abort_after[k],
          num[k],
          den[k],
          quot[k],
          rem[k],
          zero[k]
      );
      if (got != 8) $fatal(1, "stim.txt line %0d: read %0d fields", k + 1, got);
    end
    $fclose(fd);
  endtask

  // A request is held until it is taken, so a request that arrives while the divider is busy
  // waits on in_ready.
  task automatic request(input int item);
    logic ready;
    if (width[item] == 8) begin
      in_valid_a = 1'b1;
      num_a = num[item][7:0];
      den_a = den[item][7:0];
    end else begin
      in_valid_b = 1'b1;
      num_b = num[item];
      den_b = den[item];
    end
    do begin
      @(negedge clk);
      ready = (width[item] == 8) ? in_ready_a : in_ready_b;
    end while (!ready);
    accept_cycle[item] = cycle;
    if (width[item] == 8) pending_a.push_back(item);
    else pending_b.push_back(item);
    @(posedge clk);
    #1;
    in_valid_a = 1'b0;
    in_valid_b = 1'b0;
  endtask

  initial begin
    int resets = 0;
    read_case();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int k = 0; k < num_items; k++) begin
      repeat (gap[k]) @(posedge clk);
      if (gap[k] != 0) #1;
      request(k);
      if (abort_after[k] >= 0) begin
        // Reset part way through this division. Its result must never appear, and the next
        // request is offered in the first cycle after release.
        repeat (abort_after[k]) @(posedge clk);
        #3 rst_n = 1'b0;
        pending_a.delete();
        pending_b.delete();
        repeat (2) @(posedge clk);
        #1 rst_n = 1'b1;
        resets++;
        gap[k+1] = 0;
      end
    end
    repeat (40) @(posedge clk);
    if (pending_a.size() != 0 || pending_b.size() != 0) begin
      errors++;
      $error("%0d results never came", pending_a.size() + pending_b.size());
    end
    if (checks == 0) $fatal(1, "no checks ran");
    if (errors == 0) begin
      $display("TEST PASSED %0d checks, %0d resets in mid-division", checks, resets);
    end else begin
      $display("TEST FAILED %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
