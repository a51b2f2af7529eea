module tb_ram_1r1w;

  localparam int unsigned NumCfg = 5;
  localparam int unsigned MaxW = 128;

  function automatic int unsigned cfg_depth(input int unsigned index);
    case (index)
      0: return 32;
      1: return 300;
      2: return 128;
      3: return 192;
      default: return 100;
    endcase
  endfunction

  function automatic int unsigned cfg_width(input int unsigned index);
    case (index)
      0: return 16;
      1: return 32;
      2: return 64;
      3: return 100;
      default: return 90;
    endcase
  endfunction

  logic clk = 1'b0;
  logic wr_en[NumCfg];
  logic [8:0] wr_addr[NumCfg];
  logic [MaxW-1:0] wr_data[NumCfg];
  logic rd_en[NumCfg];
  logic [8:0] rd_addr[NumCfg];
  logic [MaxW-1:0] rd_data[NumCfg];
  int shape[NumCfg];

  always #5 clk = ~clk;

  for (genvar k = 0; k < NumCfg; k++) begin : g_cfg
    localparam int unsigned Depth = cfg_depth(k);
    localparam int unsigned Width = cfg_width(k);
    localparam int unsigned AddrW = $clog2(Depth);

    logic [Width-1:0] rd;

    pyr_ram_1r1w #(
        .DEPTH(Depth),
        .WIDTH(Width)
    ) u_dut (
        .clk    (clk),
        .wr_en  (wr_en[k]),
        .wr_addr(wr_addr[k][AddrW-1:0]),
        .wr_data(wr_data[k][Width-1:0]),
        .rd_en  (rd_en[k]),
        .rd_addr(rd_addr[k][AddrW-1:0]),
        .rd_data(rd)
    );

    assign rd_data[k] = MaxW'(rd);
    assign shape[k]   = u_dut.UseFlops ? -1 : int'(u_dut.Shape);
  end

  // CASE FILES
  int checks = 0;
  int errors = 0;
  int collisions = 0;
  string casedir;

  task automatic run_config(input int index, input int num_ops, input int shape_expected);
    int fd;
    int got;
    int op_we;
    int op_waddr;
    int op_re;
    int op_raddr;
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
      if (last_check != 0) begin
        checks++;
        if (rd_data[index] !== last_expect) begin
          errors++;
          $error("config %0d op %0d: read address %0d gave %h, expected %h", index, n - 1,
                 last_addr, rd_data[index], last_expect);
        end
      end
      if (n == num_ops) begin
        wr_en[index] = 1'b0;
        rd_en[index] = 1'b0;
        break;
      end
      got = $fscanf(
          fd,
          "%d %d %h %d %d %d %h",
          op_we,
          op_waddr,
          op_wdata,
          op_re,
          op_raddr,
          op_check,
          op_expect
      );
      if (got != 7) $fatal(1, "ops_%0d.txt line %0d: read %0d fields", index, n + 1, got);
      wr_en[index]   = op_we[0];
      wr_addr[index] = 9'(op_waddr);
      wr_data[index] = op_wdata;
      rd_en[index]   = op_re[0];
      rd_addr[index] = 9'(op_raddr);
      if (op_we != 0 && op_re != 0 && op_waddr == op_raddr) collisions++;
      last_check  = op_check;
      last_expect = op_expect;
      last_addr   = op_raddr;
    end
    $fclose(fd);
  endtask

  initial begin
    int fd;
    int got;
    int num_ops[NumCfg];
    int shape_expected[NumCfg];
    for (int k = 0; k < NumCfg; k++) begin
      wr_en[k]   = 1'b0;
      rd_en[k]   = 1'b0;
      wr_addr[k] = '0;
      rd_addr[k] = '0;
      wr_data[k] = '0;
    end
    if (!$value$plusargs("casedir=%s", casedir)) $fatal(1, "no +casedir");
    fd = $fopen({casedir, "/meta.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open meta.txt");
    for (int k = 0; k < NumCfg; k++) begin
      got = $fscanf(fd, "%d %d", num_ops[k], shape_expected[k]);
      if (got != 2) $fatal(1, "meta.txt line %0d: read %0d fields", k + 1, got);
    end
    $fclose(fd);
    for (int k = 0; k < NumCfg; k++) begin
      run_config(k, num_ops[k], shape_expected[k]);
    end
    if (checks == 0) $fatal(1, "no checks ran");
    if (errors == 0) begin
      $display("TEST PASSED %0d checks over %0d configurations, %0d same-address read and write",
               checks, NumCfg, collisions);
    end else begin
      $display("TEST FAILED %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
