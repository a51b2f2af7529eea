// MON4 build: four antennas, space-time combiner, DMA record output.
module pyr_mon4_top
  import pyr_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    output logic         irq,
    // ANTENNA STREAMS
    input  logic         s_axis_ant0_tvalid,
    output logic         s_axis_ant0_tready,
    input  logic [ 31:0] s_axis_ant0_tdata,
    input  logic         s_axis_ant1_tvalid,
    output logic         s_axis_ant1_tready,
    input  logic [ 31:0] s_axis_ant1_tdata,
    input  logic         s_axis_ant2_tvalid,
    output logic         s_axis_ant2_tready,
    input  logic [ 31:0] s_axis_ant2_tdata,
    input  logic         s_axis_ant3_tvalid,
    output logic         s_axis_ant3_tready,
    input  logic [ 31:0] s_axis_ant3_tdata,
    // REGISTER BUS
    input  logic         s_axil_awvalid,
    output logic         s_axil_awready,
    input  logic [ 15:0] s_axil_awaddr,
    input  logic [  2:0] s_axil_awprot,
    input  logic         s_axil_wvalid,
    output logic         s_axil_wready,
    input  logic [ 31:0] s_axil_wdata,
    input  logic [  3:0] s_axil_wstrb,
    output logic         s_axil_bvalid,
    input  logic         s_axil_bready,
    output logic [  1:0] s_axil_bresp,
    input  logic         s_axil_arvalid,
    output logic         s_axil_arready,
    input  logic [ 15:0] s_axil_araddr,
    input  logic [  2:0] s_axil_arprot,
    output logic         s_axil_rvalid,
    input  logic         s_axil_rready,
    output logic [ 31:0] s_axil_rdata,
    output logic [  1:0] s_axil_rresp,
    // RECORD DMA
    output logic [  3:0] m_axi_awid,
    output logic [ 63:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic [  3:0] m_axi_awcache,
    output logic [  2:0] m_axi_awprot,
    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [127:0] m_axi_wdata,
    output logic [ 15:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    input  logic [  3:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready
);

  // RESET RELEASE
  logic core_rst_n;

  pyr_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_n      (core_rst_n)
  );

  // The core's record stream is idle in this build.
  logic stream_tvalid;
  logic [63:0] stream_tdata;
  logic [7:0] stream_tkeep;
  logic stream_tlast;
  logic unused_stream;

  assign unused_stream = ^{stream_tvalid, stream_tdata, stream_tkeep, stream_tlast};

  // CORE
  in_iq_t [3:0] ant_data;
  logic   [3:0] ant_valid;
  logic   [3:0] ant_ready;

  assign ant_valid = {
    s_axis_ant3_tvalid, s_axis_ant2_tvalid, s_axis_ant1_tvalid, s_axis_ant0_tvalid
  };
  assign ant_data[0] = in_iq_t'(s_axis_ant0_tdata);
  assign ant_data[1] = in_iq_t'(s_axis_ant1_tdata);
  assign ant_data[2] = in_iq_t'(s_axis_ant2_tdata);
  assign ant_data[3] = in_iq_t'(s_axis_ant3_tdata);

  assign s_axis_ant0_tready = ant_ready[0];
  assign s_axis_ant1_tready = ant_ready[1];
  assign s_axis_ant2_tready = ant_ready[2];
  assign s_axis_ant3_tready = ant_ready[3];

  pyr_rx_core #(
      .NumAnt     (4),
      .HasCombiner(1'b1),
      .HasDma     (1'b1)
  ) u_core (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .irq              (irq),
      .s_axis_ant_tvalid(ant_valid),
      .s_axis_ant_tready(ant_ready),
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
      .m_axis_rec_tvalid(stream_tvalid),
      .m_axis_rec_tready(1'b1),
      .m_axis_rec_tdata (stream_tdata),
      .m_axis_rec_tkeep (stream_tkeep),
      .m_axis_rec_tlast (stream_tlast),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready)
  );

endmodule
