module tb_fifo;

  localparam int unsigned NumCfg = 4;
  localparam int unsigned MaxW = 32;

  function automatic int unsigned cfg_width(input int unsigned index);
    case (index)
      0: return 8;
      1: return 32;
      2: return 4;
      default: return 16;
    endcase
  endfunction

  function automatic int unsigned cfg_depth(input int unsigned index);
    case (index)
      0: return 5;
      1: return 300;
      2: return 1;
      default: return 2;
    endcase
  endfunction

  logic clk = 1'b0;
  logic rst_n[NumCfg];
  logic clear[NumCfg];
  logic in_valid[NumCfg];
  logic in_ready[NumCfg];
  logic [MaxW-1:0] in_data[NumCfg];
  logic out_valid[NumCfg];
  logic out_ready[NumCfg];
  logic [MaxW-1:0] out_data[NumCfg];
  int count[NumCfg];

  always #5 clk = ~clk;

  for (genvar k = 0; k < NumCfg; k++) begin : g_cfg
    localparam int unsigned Width = cfg_width(k);
    localparam int unsigned Depth = cfg_depth(k);
    localparam int unsigned CountW = $clog2(Depth + 1);

    logic [ Width-1:0] data;
    logic [CountW-1:0] fill;

    pyr_fifo #(
        .WIDTH(Width),
        .DEPTH(Depth)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n[k]),
        .clear    (clear[k]),
        .in_valid (in_valid[k]),
        .in_ready (in_ready[k]),
        .in_data  (in_data[k][Width-1:0]),
        .out_valid(out_valid[k]),
        .out_ready(out_ready[k]),
        .out_data (data),
        .count    (fill)
    );

    assign out_data[k] = MaxW'(data);
    assign count[k]    = int'(fill);
  end

  int checks = 0;
  int errors = 0;
  int transfers = 0;
  int resets = 0;
  int clears = 0;
  string casedir;

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  // One configuration at a time. Rules are checked in the middle of each cycle against a
  // queue that holds what the FIFO should hold.
  task automatic run_config(input int index);
    int fd;
    int got;
    int op_rst;
    int op_valid;
    int op_ready;
    int op_stream;
    int op_clear;
    logic [MaxW-1:0] op_data;
    logic [MaxW-1:0] queue[$];
    int pushed_at[$];
    int depth;
    bit flops;
    int line;
    depth = int'(cfg_depth(index));
    flops = (cfg_depth(index) * cfg_width(index) <= 4096);
    fd = $fopen($sformatf("%s/cycles_%0d.txt", casedir, index), "r");
    if (fd == 0) $fatal(1, "cannot open cycles_%0d.txt", index);
    rst_n[index] = 1'b0;
    repeat (2) @(posedge clk);
    #1 rst_n[index] = 1'b1;
    line = 0;
    while (1) begin
      got = $fscanf(fd, "%d %d %h %d %d %d", op_rst, op_valid, op_data, op_ready, op_stream,
                    op_clear);
      if (got != 6) break;
      line++;
      if (op_rst != 0) begin
        // Reset inside the cycle. Everything held is lost.
        #2 rst_n[index] = 1'b0;
        in_valid[index] = 1'b0;
        queue.delete();
        pushed_at.delete();
        @(negedge clk);
        checks++;
        if (in_ready[index] || out_valid[index] || count[index] != 0) begin
          fail($sformatf("config %0d line %0d: ready, valid or count nonzero in reset", index, line
               ));
        end
        repeat (2) @(posedge clk);
        #1 rst_n[index] = 1'b1;
        resets++;
        continue;
      end
      in_valid[index]  = op_valid[0];
      in_data[index]   = op_data;
      out_ready[index] = op_ready[0];
      clear[index]     = op_clear[0];
      @(negedge clk);

      // CLEAR
      // Nothing is offered or accepted in a clear cycle, and the FIFO is empty after it.
      if (op_clear != 0) begin
        checks++;
        if (in_ready[index] || out_valid[index]) begin
          fail($sformatf(
               "config %0d line %0d: in_ready %0b, out_valid %0b in a clear",
               index,
               line,
               in_ready[index],
               out_valid[index]
               ));
        end
        queue.delete();
        pushed_at.delete();
        clears++;
        @(posedge clk);
        #1 clear[index] = 1'b0;
        continue;
      end

      // STATE RULES
      checks += 3;
      if (count[index] != queue.size()) begin
        fail($sformatf(
             "config %0d line %0d: count %0d, expected %0d", index, line, count[index], queue.size()
             ));
      end
      if (in_ready[index] != (queue.size() < depth)) begin
        fail($sformatf(
             "config %0d line %0d: in_ready %0b with %0d of %0d held",
             index,
             line,
             in_ready[index],
             queue.size(),
             depth
             ));
      end
      if (flops && out_valid[index] != (queue.size() != 0)) begin
        fail($sformatf(
             "config %0d line %0d: out_valid %0b with %0d held",
             index,
             line,
             out_valid[index],
             queue.size()
             ));
      end
      if (!flops && out_valid[index] && queue.size() == 0) begin
        fail($sformatf("config %0d line %0d: out_valid while empty", index, line));
      end
      // The oldest word is on offer one cycle after it was written in flops, and three cycles
      // after it was written in RAM.
      if (queue.size() != 0 && line - pushed_at[0] >= (flops ? 1 : 3) && !out_valid[index]) begin
        fail($sformatf(
             "config %0d line %0d: word written at line %0d not offered", index, line, pushed_at[0]
             ));
      end
      if (op_stream != 0 && depth >= 2 && !(in_ready[index] && out_valid[index])) begin
        fail($sformatf("config %0d line %0d: streaming stalled", index, line));
      end

      // TRANSFERS
      if (out_valid[index] && out_ready[index]) begin
        logic [MaxW-1:0] expect_data;
        checks++;
        transfers++;
        expect_data = queue.pop_front();
        void'(pushed_at.pop_front());
        if (out_data[index] !== expect_data) begin
          fail($sformatf(
               "config %0d line %0d: out %h, expected %h", index, line, out_data[index], expect_data
               ));
        end
      end
      if (in_valid[index] && in_ready[index]) begin
        queue.push_back(in_data[index] & ((MaxW'(1) << cfg_width(index)) - 1));
        pushed_at.push_back(line);
      end
      @(posedge clk);
      #1;
    end
    $fclose(fd);
    in_valid[index]  = 1'b0;
    out_ready[index] = 1'b0;
    if (line == 0) $fatal(1, "cycles_%0d.txt is empty", index);
  endtask

  initial begin
    for (int k = 0; k < NumCfg; k++) begin
      rst_n[k] = 1'b1;
      clear[k] = 1'b0;
      in_valid[k] = 1'b0;
      in_data[k] = '0;
      out_ready[k] = 1'b0;
    end
    if (!$value$plusargs("casedir=%s", casedir)) $fatal(1, "no +casedir");
    #1;
    for (int k = 0; k < NumCfg; k++) begin
      rst_n[k] = 1'b0;
    end
    for (int k = 0; k < NumCfg; k++) begin
      run_config(k);
    end
    if (checks == 0) $fatal(1, "no checks ran");
    if (errors == 0) begin
      if (clears == 0) $fatal(1, "no clear was applied");
      $display(
          "TEST PASSED %0d checks, %0d transfers, %0d resets and %0d clear cycles in mid-traffic",
          checks, transfers, resets, clears);
    end else begin
      $display("TEST FAILED %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
