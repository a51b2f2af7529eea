module tb_cordic_vec;

  localparam int unsigned InWA = 16;
  localparam int unsigned AngleWA = 16;
  localparam int unsigned InWB = 24;
  localparam int unsigned AngleWB = 20;
  localparam int unsigned LatencyA = AngleWA + 4;
  localparam int unsigned LatencyB = AngleWB + 4;
  localparam int unsigned MaxItems = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic in_valid = 1'b0;
  logic signed [InWA-1:0] in_i_a = '0;
  logic signed [InWA-1:0] in_q_a = '0;
  logic signed [InWB-1:0] in_i_b = '0;
  logic signed [InWB-1:0] in_q_b = '0;
  logic out_valid_a;
  logic out_valid_b;
  logic signed [AngleWA-1:0] out_angle_a;
  logic signed [AngleWB-1:0] out_angle_b;
  logic [InWA-1:0] out_mag_a;
  logic [InWB-1:0] out_mag_b;

  always #5 clk = ~clk;

  pyr_cordic_vec #(
      .IN_W   (InWA),
      .ANGLE_W(AngleWA)
  ) u_dut_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_i     (in_i_a),
      .in_q     (in_q_a),
      .out_valid(out_valid_a),
      .out_angle(out_angle_a),
      .out_mag  (out_mag_a)
  );

  pyr_cordic_vec #(
      .IN_W   (InWB),
      .ANGLE_W(AngleWB)
  ) u_dut_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_i     (in_i_b),
      .in_q     (in_q_b),
      .out_valid(out_valid_b),
      .out_angle(out_angle_b),
      .out_mag  (out_mag_b)
  );

  // STIMULUS AND EXPECTED VALUES
  typedef struct {
    int  i;
    int  q;
    real angle;
    real angle_tol;
    real mag;
    real mag_tol;
  } point_t;

  point_t pa[MaxItems];
  point_t pb[MaxItems];
  int op[MaxItems];
  int hold[MaxItems];
  int num_items;

  // SCOREBOARD
  int pending_a[$];
  int pending_b[$];
  longint issue_cycle[MaxItems];
  longint cycle = 0;
  int checks = 0;
  int errors = 0;
  real worst_angle_a = 0.0;
  real worst_angle_b = 0.0;
  real worst_mag_a = 0.0;
  real worst_mag_b = 0.0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check_one(input string name, input int item, input point_t p, input real angle,
                           input real mag, input int angle_w, inout real worst_angle,
                           inout real worst_mag);
    real turn;
    real err;
    turn = 2.0 ** angle_w;
    checks++;
    err = mag - p.mag;
    if (err < 0) err = -err;
    if (err / p.mag_tol > worst_mag) worst_mag = err / p.mag_tol;
    if (err > p.mag_tol) begin
      errors++;
      $error("%s item %0d (%0d, %0d): magnitude %.1f expected %.3f", name, item, p.i, p.q, mag,
             p.mag);
    end
    // The angle of a zero vector is not defined.
    if (p.angle_tol < 0) return;
    checks++;
    err = angle - p.angle;
    while (err > turn / 2) err -= turn;
    while (err < -turn / 2) err += turn;
    if (err < 0) err = -err;
    if (err / p.angle_tol > worst_angle) worst_angle = err / p.angle_tol;
    if (err > p.angle_tol) begin
      errors++;
      $error("%s item %0d (%0d, %0d): angle %.1f expected %.3f, tolerance %.3f", name, item, p.i,
             p.q, angle, p.angle, p.angle_tol);
    end
  endtask

  always @(negedge clk) begin
    if (out_valid_a) begin
      int item;
      if (pending_a.size() == 0) begin
        errors++;
        $error("A: output with nothing pending");
      end else begin
        item = pending_a.pop_front();
        checks++;
        if (cycle - issue_cycle[item] != LatencyA) begin
          errors++;
          $error("A item %0d: latency %0d", item, cycle - issue_cycle[item]);
        end
        check_one("A", item, pa[item], real'(out_angle_a), real'(out_mag_a), AngleWA, worst_angle_a,
                  worst_mag_a);
      end
    end
    if (out_valid_b) begin
      int item;
      if (pending_b.size() == 0) begin
        errors++;
        $error("B: output with nothing pending");
      end else begin
        item = pending_b.pop_front();
        checks++;
        if (cycle - issue_cycle[item] != LatencyB) begin
          errors++;
          $error("B item %0d: latency %0d", item, cycle - issue_cycle[item]);
        end
        check_one("B", item, pb[item], real'(out_angle_b), real'(out_mag_b), AngleWB, worst_angle_b,
                  worst_mag_b);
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
          "%d %d %d %d %f %f %f %f %d %d %f %f %f %f",
          op[k],
          hold[k],
          pa[k].i,
          pa[k].q,
          pa[k].angle,
          pa[k].angle_tol,
          pa[k].mag,
          pa[k].mag_tol,
          pb[k].i,
          pb[k].q,
          pb[k].angle,
          pb[k].angle_tol,
          pb[k].mag,
          pb[k].mag_tol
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
        pending_a.delete();
        pending_b.delete();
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
      in_i_a = InWA'(pa[k].i);
      in_q_a = InWA'(pa[k].q);
      in_i_b = InWB'(pb[k].i);
      in_q_b = InWB'(pb[k].q);
      issue_cycle[k] = cycle;
      pending_a.push_back(k);
      pending_b.push_back(k);
    end
    @(posedge clk);
    #1 in_valid = 1'b0;
    repeat (LatencyB + 5) @(posedge clk);
    if (pending_a.size() != 0 || pending_b.size() != 0) begin
      errors++;
      $error("%0d items never came out", pending_a.size() + pending_b.size());
    end
    if (checks == 0) $fatal(1, "no checks ran");
    if (errors == 0) begin
      $display(
          "TEST PASSED %0d checks, %0d resets, worst error as a share of its bound: angle %.2f %.2f, magnitude %.2f %.2f",
          checks, resets, worst_angle_a, worst_angle_b, worst_mag_a, worst_mag_b);
    end else begin
      $display("TEST FAILED %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
