// Bound assertions for the register block.
module pyr_regs_chk
  import pyr_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_axil_awvalid,
    input logic                  s_axil_awready,
    input logic                  s_axil_bvalid,
    input logic                  s_axil_bready,
    input logic           [ 1:0] s_axil_bresp,
    input logic                  s_axil_arvalid,
    input logic                  s_axil_arready,
    input logic                  s_axil_rvalid,
    input logic                  s_axil_rready,
    input logic           [31:0] s_axil_rdata,
    input logic           [ 1:0] s_axil_rresp,
    input logic                  regs_dp_drain,
    input logic                  regs_dp_clear,
    input logic                  out_regs_idle,
    input logic                  chan_regs_join_idle,
    input logic                  ctrl_bank,
    input logic           [ 1:0] bank_idle,
    input global_config_t        regs_cfg
);

  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  logic b_fire;
  logic r_fire;

  assign b_fire = s_axil_bvalid && s_axil_bready;
  assign r_fire = s_axil_rvalid && s_axil_rready;

  // RESPONSE CHANNELS HOLD UNTIL TAKEN
  property p_hold_b;
    @(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
        s_axil_bresp
    );
  endproperty
  a_hold_b :
  assert property (p_hold_b);

  property p_hold_r;
    @(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
        s_axil_rdata
    ) && $stable(
        s_axil_rresp
    );
  endproperty
  a_hold_r :
  assert property (p_hold_r);

  // NO RESPONSE WITHOUT A REQUEST
  int unsigned writes_open;
  int unsigned reads_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open <= 0;
      reads_open  <= 0;
    end else begin
      writes_open <= writes_open + 32'(s_axil_awvalid && s_axil_awready)
                   - 32'(s_axil_bvalid && s_axil_bready);
      reads_open  <= reads_open + 32'(s_axil_arvalid && s_axil_arready)
                   - 32'(s_axil_rvalid && s_axil_rready);
    end
  end

  a_b_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> writes_open > 0);
  a_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> reads_open > 0);
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= 1);
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= 1);

  // SOFT RESET ORDER
  a_clear_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) regs_dp_clear |-> regs_dp_drain);

  a_clear_after_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      regs_dp_clear
  ) |-> $past(
      out_regs_idle && chan_regs_join_idle
  ))
  else $error("pyr_regs: clear started before the output and the join were idle");

  // The ports are held through the drain, so a join that went idle stays idle.
  a_clear_join_idle :
  assert property (@(posedge clk) disable iff (!rst_n) regs_dp_clear |-> chan_regs_join_idle)
  else $error("pyr_regs: clear with a complete set of samples in the antenna FIFOs");

  // QUIET IN RESET
  a_reset_quiet :
  assert property (@(posedge clk)
                                   !rst_n |-> !s_axil_awready 
                                              && !s_axil_arready && !s_axil_bvalid
                                              && !s_axil_rvalid);

  // FORGETTING FACTOR
  localparam logic [15:0] LambdaMin = 16'hE000;

  a_lambda_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_cfg.forget_lambda == '0 || regs_cfg.forget_lambda >= LambdaMin)
  else $error("pyr_regs: forgetting factor 0x%h below 0x%h", regs_cfg.forget_lambda, LambdaMin);

  logic unused_cfg;

  assign unused_cfg = ^regs_cfg;

  // COVER
  c_lambda_held :
  cover property (@(posedge clk) disable iff (!rst_n) regs_cfg.forget_lambda == LambdaMin);

  c_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
                  (b_fire && s_axil_bresp == RespSlverr) || (r_fire && s_axil_rresp == RespSlverr));

  c_decerr :
  cover property (@(posedge clk) disable iff (!rst_n)
                  (b_fire && s_axil_bresp == RespDecerr) || (r_fire && s_axil_rresp == RespDecerr));

  // The bank just left is idle only once its jobs have all released it.
  c_bank_switch_busy :
  cover property (@(posedge clk) disable iff (!rst_n) (ctrl_bank != $past(
      ctrl_bank
  )) && !bank_idle[!ctrl_bank]);

endmodule

bind pyr_regs pyr_regs_chk u_pyr_regs_chk (.*);
