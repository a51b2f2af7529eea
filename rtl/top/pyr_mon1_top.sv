// MON1 build: one antenna, selector, AXI4-Stream record output.
module pyr_mon1_top
  import pyr_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    output logic        irq,
    // ANTENNA STREAM
    input  logic        s_axis_ant0_tvalid,
    output logic        s_axis_ant0_tready,
    input  logic [31:0] s_axis_ant0_tdata,
    // REGISTER BUS
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [15:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [15:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    // RECORD STREAM
    output logic        m_axis_rec_tvalid,
    input  logic        m_axis_rec_tready,
    output logic [63:0] m_axis_rec_tdata,
    output logic [ 7:0] m_axis_rec_tkeep,
    output logic        m_axis_rec_tlast
);

  // RESET RELEASE
  logic core_rst_n;

  pyr_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_n      (core_rst_n)
  );

  // The core's DMA port is idle in this build.
  logic [3:0] dma_awid;
  logic [63:0] dma_awaddr;
  logic [7:0] dma_awlen;
  logic [2:0] dma_awsize;
  logic [1:0] dma_awburst;
  logic [3:0] dma_awcache;
  logic [2:0] dma_awprot;
  logic dma_awvalid;
  logic [127:0] dma_wdata;
  logic [15:0] dma_wstrb;
  logic dma_wlast;
  logic dma_wvalid;
  logic dma_bready;
  logic unused_dma;

  assign unused_dma = ^{dma_awid, dma_awaddr, dma_awlen, dma_awsize, dma_awburst, dma_awcache,
                        dma_awprot, dma_awvalid, dma_wdata, dma_wstrb, dma_wlast, dma_wvalid,
                        dma_bready};

  // CORE
  in_iq_t [0:0] ant_data;

  assign ant_data[0] = in_iq_t'(s_axis_ant0_tdata);

  pyr_rx_core #(
      .NumAnt     (1),
      .HasCombiner(1'b0),
      .HasDma     (1'b0)
  ) u_core (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .irq              (irq),
      .s_axis_ant_tvalid(s_axis_ant0_tvalid),
      .s_axis_ant_tready(s_axis_ant0_tready),
      .s_axis_ant_tdata (ant_data),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .m_axis_rec_tvalid(m_axis_rec_tvalid),
      .m_axis_rec_tready(m_axis_rec_tready),
      .m_axis_rec_tdata (m_axis_rec_tdata),
      .m_axis_rec_tkeep (m_axis_rec_tkeep),
      .m_axis_rec_tlast (m_axis_rec_tlast),
      .m_axi_awid       (dma_awid),
      .m_axi_awaddr     (dma_awaddr),
      .m_axi_awlen      (dma_awlen),
      .m_axi_awsize     (dma_awsize),
      .m_axi_awburst    (dma_awburst),
      .m_axi_awcache    (dma_awcache),
      .m_axi_awprot     (dma_awprot),
      .m_axi_awvalid    (dma_awvalid),
      .m_axi_awready    (1'b0),
      .m_axi_wdata      (dma_wdata),
      .m_axi_wstrb      (dma_wstrb),
      .m_axi_wlast      (dma_wlast),
      .m_axi_wvalid     (dma_wvalid),
      .m_axi_wready     (1'b0),
      .m_axi_bid        ('0),
      .m_axi_bresp      ('0),
      .m_axi_bvalid     (1'b0),
      .m_axi_bready     (dma_bready)
  );

endmodule
