module tb_skid;

  localparam int unsigned NumCfg = 2;
  localparam int unsigned MaxW = 64;
  localparam int unsigned Capacity = 2;

  function automatic int unsigned cfg_width(input int unsigned index);
    return (index == 0) ? 8 : 37;
  endfunction

  logic clk = 1'b0;
  logic rst_n[NumCfg];
  logic in_valid[NumCfg];
  logic in_ready[NumCfg];
  logic [MaxW-1:0] in_data[NumCfg];
  logic out_valid[NumCfg];
  logic out_ready[NumCfg];
  logic [MaxW-1:0] out_data[NumCfg];

  always #5 clk = ~clk;

  for (genvar k = 0; k < NumCfg; k++) begin : g_cfg
    localparam int unsigned Width = cfg_width(k);

    logic [Width-1:0] data;

    pyr_skid #(
        .WIDTH(Width)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n[k]),
        .in_valid (in_valid[k]),
        .in_ready (in_ready[k]),
        .in_data  (in_data[k][Width-1:0]),
        .out_valid(out_valid[k]),
        .out_ready(out_ready[k]),
        .out_data (data)
    );

    assign out_data[k] = MaxW'(data);
  end

  int checks = 0;
  int errors = 0;
  int transfers = 0;
  int resets = 0;
  string casedir;

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  task automatic run_config(input int index);
    int fd;
    int got;
    int op_rst;
    int op_valid;
    int op_ready;
    int op_stream;
    logic [MaxW-1:0] op_data;
    logic [MaxW-1:0] queue[$];
    int line;
    fd = $fopen($sformatf("%s/cycles_%0d.txt", casedir, index), "r");
    if (fd == 0) $fatal(1, "cannot open cycles_%0d.txt", index);
    rst_n[index] = 1'b0;
    repeat (2) @(posedge clk);
    #1 rst_n[index] = 1'b1;
    line = 0;
    while (1) begin
      got = $fscanf(fd, "%d %d %h %d %d", op_rst, op_valid, op_data, op_ready, op_stream);
      if (got != 5) break;
      line++;
      if (op_rst != 0) begin
        // Reset inside the cycle. Both held words are lost.
        #2 rst_n[index] = 1'b0;
        in_valid[index] = 1'b0;
        queue.delete();
        @(negedge clk);
        checks++;
        if (in_ready[index] || out_valid[index]) begin
          fail($sformatf("config %0d line %0d: ready or valid high in reset", index, line));
        end
        repeat (2) @(posedge clk);
        #1 rst_n[index] = 1'b1;
        resets++;
        continue;
      end
      in_valid[index]  = op_valid[0];
      in_data[index]   = op_data;
      out_ready[index] = op_ready[0];
      @(negedge clk);

      // STATE RULES
      checks += 2;
      if (in_ready[index] != (queue.size() < Capacity)) begin
        fail($sformatf(
             "config %0d line %0d: in_ready %0b with %0d held",
             index,
             line,
             in_ready[index],
             queue.size()
             ));
      end
      if (out_valid[index] != (queue.size() != 0)) begin
        fail($sformatf(
             "config %0d line %0d: out_valid %0b with %0d held",
             index,
             line,
             out_valid[index],
             queue.size()
             ));
      end
      if (op_stream != 0 && !(in_ready[index] && out_valid[index])) begin
        fail($sformatf("config %0d line %0d: streaming stalled", index, line));
      end

      // TRANSFERS
      if (out_valid[index] && out_ready[index]) begin
        logic [MaxW-1:0] expect_data;
        checks++;
        transfers++;
        expect_data = queue.pop_front();
        if (out_data[index] !== expect_data) begin
          fail($sformatf(
               "config %0d line %0d: out %h, expected %h", index, line, out_data[index], expect_data
               ));
        end
      end
      if (in_valid[index] && in_ready[index]) begin
        queue.push_back(in_data[index] & ((MaxW'(1) << cfg_width(index)) - 1));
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
      $display("TEST PASSED %0d checks, %0d transfers, %0d resets in mid-traffic", checks,
               transfers, resets);
    end else begin
      $display("TEST FAILED %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
