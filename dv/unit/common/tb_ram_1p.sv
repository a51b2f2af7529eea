module tb_ram_1p;

  localparam int unsigned NumCfg = 5;
  localparam int unsigned MaxW = 256;
  localparam int unsigned MaxOps = 10000;

  function automatic int unsigned cfg_depth(input int unsigned index);
    case (index)
      0: return 64;
      1: return 600;
      2: return 2048;
      3: return 20;
      default: return 500;
    endcase
  endfunction

  function automatic int unsigned cfg_width(input int unsigned index);
    case (index)
      0: return 16;
      1: return 40;
      2: return 39;
      3: return 256;
      default: return 34;
    endcase
  endfunction

  logic clk = 1'b0;
  logic en[NumCfg];
  logic we[NumCfg];
  logic [11:0] addr[NumCfg];
  logic [MaxW-1:0] wdata[NumCfg];
  logic [MaxW-1:0] rdata[NumCfg];
  int shape[NumCfg];

  always #5 clk = ~clk;

  for (genvar k = 0; k < NumCfg; k++) begin : g_cfg
    localparam int unsigned Depth = cfg_depth(k);
    localparam int unsigned Width = cfg_width(k);
    localparam int unsigned AddrW = $clog2(Depth);

    logic [Width-1:0] rd;

    pyr_ram_1p #(
        .DEPTH(Depth),
        .WIDTH(Width)
    ) u_dut (
        .clk  (clk),
        .en   (en[k]),
        .we   (we[k]),
        .addr (addr[k][AddrW-1:0]),
        .wdata(wdata[k][Width-1:0]),
        .rdata(rd)
    );

    assign rdata[k] = MaxW'(rd);
    assign shape[k] = u_dut.UseFlops ? -1 : int'(u_dut.Shape);
  end

  // CASE FILES
  int checks = 0;
  int errors = 0;
  string casedir;

  task automatic run_config(input int index, input int num_ops, input int shape_expected);
    int fd;
    int got;
    int op_en;
    int op_we;
    int op_addr;
    int op_check;
    logic [MaxW-1:0] op_wdata;
    logic [MaxW-1:0] op_expect;
    logic [MaxW-1:0] last_expect;
    int last_check;
    int last_addr;
    checks++;
    if (shape[index] != shape_expected) begin
      errors++;
      $error("config %0d: storage %0d, expected %0d (-1 is flops)", index, shape[index],
             shape_expected);
    end
    fd = $fopen($sformatf("%s/ops_%0d.txt", casedir, index), "r");
    if (fd == 0) $fatal(1, "cannot open ops_%0d.txt", index);
    last_check  = 0;
    last_expect = '0;
    last_addr   = 0;
    for (int n = 0; n <= num_ops; n++) begin
      @(posedge clk);
      #1;
      // Data of a read is checked in the cycle after it, and only then.
      if (last_check != 0) begin
        checks++;
        if (rdata[index] !== last_expect) begin
          errors++;
          $error("config %0d op %0d: read address %0d gave %h, expected %h", index, n - 1,
                 last_addr, rdata[index], last_expect);
        end
      end
      if (n == num_ops) begin
        en[index] = 1'b0;
        break;
      end
      got = $fscanf(fd, "%d %d %d %h %d %h", op_en, op_we, op_addr, op_wdata, op_check, op_expect);
      if (got != 6) $fatal(1, "ops_%0d.txt line %0d: read %0d fields", index, n + 1, got);
      en[index] = op_en[0];
      we[index] = op_we[0];
      addr[index] = 12'(op_addr);
      wdata[index] = op_wdata;
      last_check = op_check;
      last_expect = op_expect;
      last_addr = op_addr;
    end
    $fclose(fd);
  endtask

  initial begin
    int fd;
    int got;
    int num_ops[NumCfg];
    int shape_expected[NumCfg];
    for (int k = 0; k < NumCfg; k++) begin
      en[k] = 1'b0;
      we[k] = 1'b0;
      addr[k] = '0;
      wdata[k] = '0;
    end
    if (!$value$plusargs("casedir=%s", casedir)) $fatal(1, "no +casedir");
    fd = $fopen({casedir, "/meta.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open meta.txt");
    for (int k = 0; k < NumCfg; k++) begin
      got = $fscanf(fd, "%d %d", num_ops[k], shape_expected[k]);
      if (got != 2) $fatal(1, "meta.txt line %0d: read %0d fields", k + 1, got);
    end
    $fclose(fd);
    // The first access comes in the first cycle of the run.
    for (int k = 0; k < NumCfg; k++) begin
      run_config(k, num_ops[k], shape_expected[k]);
    end
    if (checks == 0) $fatal(1, "no checks ran");
    if (errors == 0) begin
      $display("TEST PASSED %0d checks over %0d configurations", checks, NumCfg);
    end else begin
      $display("TEST FAILED %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
