module tb_rst_sync;

  logic clk = 1'b0;
  logic rst_async_n = 1'b1;
  logic rst_n_2;
  logic rst_n_3;

  // Rising edges fall at 5 modulo 10.
  always #5 clk = ~clk;

  pyr_rst_sync #(
      .STAGES(2)
  ) u_dut_2 (
      .clk        (clk),
      .rst_async_n(rst_async_n),
      .rst_n      (rst_n_2)
  );

  pyr_rst_sync #(
      .STAGES(3)
  ) u_dut_3 (
      .clk        (clk),
      .rst_async_n(rst_async_n),
      .rst_n      (rst_n_3)
  );

  int checks = 0;
  int errors = 0;

  task automatic expect_outputs(input logic want_2, input logic want_3, input string where);
    checks++;
    if (rst_n_2 !== want_2 || rst_n_3 !== want_3) begin
      errors++;
      $error("%s: rst_n %b %b, expected %b %b", where, rst_n_2, rst_n_3, want_2, want_3);
    end
  endtask

  // After a release, count rising edges. A synchronizer of n stages releases on the n-th edge.
  task automatic follow_release(input int event_index);
    for (int edge_count = 1; edge_count <= 4; edge_count++) begin
      @(posedge clk);
      #1;
      expect_outputs(edge_count >= 2, edge_count >= 3, $sformatf(
                     "event %0d, edge %0d after release", event_index, edge_count));
    end
  endtask

  initial begin
    string casedir;
    int fd;
    int got;
    int num_events;
    int assert_at;
    int edges;
    int release_at;
    int idle;
    if (!$value$plusargs("casedir=%s", casedir)) $fatal(1, "no +casedir");
    fd = $fopen({casedir, "/meta.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open meta.txt");
    got = $fscanf(fd, "%d", num_events);
    $fclose(fd);
    fd = $fopen({casedir, "/events.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open events.txt");

    // POWER-ON
    #1 rst_async_n = 1'b0;
    #1 expect_outputs(1'b0, 1'b0, "power-on");
    repeat (3) @(posedge clk);
    #3 rst_async_n = 1'b1;
    follow_release(-1);

    // EVENTS
    for (int k = 0; k < num_events; k++) begin
      got = $fscanf(fd, "%d %d %d %d", assert_at, edges, release_at, idle);
      if (got != 4) $fatal(1, "events.txt line %0d: read %0d fields", k + 1, got);
      @(posedge clk);
      #(assert_at) rst_async_n = 1'b0;
      #1 expect_outputs(1'b0, 1'b0, $sformatf("event %0d, just after assertion", k));
      for (int e = 0; e < edges; e++) begin
        @(posedge clk);
        #1 expect_outputs(1'b0, 1'b0, $sformatf("event %0d, edge %0d in reset", k, e + 1));
      end
      #(release_at - 1) rst_async_n = 1'b1;
      #0;
      expect_outputs(1'b0, 1'b0, $sformatf("event %0d, at release", k));
      follow_release(k);
      repeat (idle) begin
        @(posedge clk);
        #1 expect_outputs(1'b1, 1'b1, $sformatf("event %0d, idle", k));
      end
    end
    $fclose(fd);
    if (checks == 0) $fatal(1, "no checks ran");
    if (errors == 0) begin
      $display("TEST PASSED %0d checks over %0d reset events", checks, num_events);
    end else begin
      $display("TEST FAILED %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
