// Two burst-table banks with in-use tracking and the pseudo-inverse RAM.
module pyr_regs_tables
  import pyr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // REGISTER ACCESS
    input logic bus_wr_en,  // decoded, bank not in use
    input logic bus_wr_bank,
    input logic [13:0] bus_wr_offset,  // byte offset in the bank
    input logic [31:0] bus_wr_data,
    input logic bus_rd_en,
    input logic bus_rd_bank,
    input logic [13:0] bus_rd_offset,
    output logic bus_rd_mapped,  // same cycle as bus_rd_en
    output logic [31:0] bus_rd_data,  // one cycle after bus_rd_en
    input logic bus_wr_probe_bank,
    input logic [13:0] bus_wr_probe_offset,
    output logic bus_wr_probe_mapped,
    output logic bus_wr_probe_in_use,
    // BANK USE
    input logic active_bank,
    input logic sched_regs_bank_acquire,
    input logic sched_regs_bank_acquire_bank,
    input logic demap_regs_bank_release,
    input logic demap_regs_bank_release_bank,
    input logic sched_regs_bank_release,
    input logic sched_regs_bank_release_bank,
    input logic regs_dp_clear,
    output logic [1:0] bank_idle,
    // TABLES TO THE DATAPATH
    output logic [1:0][NumTsc-1:0][MidambleLen-1:0] regs_midambles,
    output logic [1:0][LayoutFields-1:0][7:0] regs_layout,
    output logic [1:0][MaxStates-1:0][2:0] regs_labels,
    output logic [1:0][TapsW-1:0] regs_num_taps,
    input logic est_regs_pinv_rd_en,
    input logic [PinvAddrW-1:0] est_regs_pinv_rd_addr,
    output logic [PinvW-1:0] regs_est_pinv_rd_data
);

  // AREA DECODE
  localparam int unsigned InflightW = 8;

  typedef enum logic [2:0] {
    AREA_MIDAMBLE,
    AREA_LAYOUT,
    AREA_LABEL,
    AREA_TAPS,
    AREA_PINV,
    AREA_NONE
  } area_e;

  function automatic area_e decode(input logic [13:0] offset);
    // Pseudo-inverse words exist for taps 0 to 6 and indices 0 to 25 only.
    if (offset[13]) begin
      return ((offset[9:7] != 3'd7) && (offset[6:2] < 5'(MidambleLen))) ? AREA_PINV : AREA_NONE;
    end
    if (offset[12:5] == 8'h00) return AREA_MIDAMBLE;
    else if ((offset[12:5] == 8'h02) && (offset[4:2] < 3'(LayoutFields))) return AREA_LAYOUT;
    else if (offset[12:5] == 8'h04) return AREA_LABEL;
    else if (offset[12:2] == 11'h030) return AREA_TAPS;
    else return AREA_NONE;
  endfunction

  area_e wr_area;
  area_e rd_area;
  area_e probe_area;

  assign wr_area             = decode(bus_wr_offset);
  assign rd_area             = decode(bus_rd_offset);
  assign probe_area          = decode(bus_wr_probe_offset);
  assign bus_wr_probe_mapped = probe_area != AREA_NONE;
  assign bus_rd_mapped       = rd_area != AREA_NONE;

  // BANK USE
  logic [1:0][InflightW-1:0] inflight;

  for (genvar b = 0; b < 2; b++) begin : g_bank_use
    logic acquire_hit;
    logic release_hit;
    logic close_hit;

    assign acquire_hit = sched_regs_bank_acquire && (sched_regs_bank_acquire_bank == 1'(b));
    assign release_hit = demap_regs_bank_release && (demap_regs_bank_release_bank == 1'(b));
    assign close_hit   = sched_regs_bank_release && (sched_regs_bank_release_bank == 1'(b));

    // A window closed without a job returns its hold from the scheduler, so one cycle can see
    // an acquire and two releases.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inflight[b] <= '0;
      end else if (regs_dp_clear) begin
        inflight[b] <= '0;
      end else if (acquire_hit || release_hit || close_hit) begin
        inflight[b] <= inflight[b] + InflightW'(acquire_hit) - InflightW'(release_hit)
                     - InflightW'(close_hit);
      end
    end

    assign bank_idle[b] = (active_bank != 1'(b)) && (inflight[b] == '0);
  end

  assign bus_wr_probe_in_use = !bank_idle[bus_wr_probe_bank];

  // SMALL TABLES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_midambles <= '0;
      regs_layout    <= '0;
      regs_labels    <= '0;
      regs_num_taps  <= '0;
    end else if (bus_wr_en) begin
      unique case (wr_area)
        AREA_MIDAMBLE:
        regs_midambles[bus_wr_bank][bus_wr_offset[4:2]] <= bus_wr_data[MidambleLen-1:0];
        AREA_LAYOUT: regs_layout[bus_wr_bank][bus_wr_offset[4:2]] <= bus_wr_data[7:0];
        AREA_LABEL: regs_labels[bus_wr_bank][bus_wr_offset[4:2]] <= bus_wr_data[2:0];
        AREA_TAPS: regs_num_taps[bus_wr_bank] <= bus_wr_data[TapsW-1:0];
        default: ;
      endcase
    end
  end

  // PSEUDO-INVERSE RAM
  // The datapath read has priority. A bus read that meets it is held for one cycle
  // by the bus side, which only reads the RAM when the estimator does not.
  logic                 pinv_wr_en;
  logic [PinvAddrW-1:0] pinv_wr_addr;
  logic                 pinv_rd_en;
  logic [PinvAddrW-1:0] pinv_rd_addr;
  logic [    PinvW-1:0] pinv_rd_data;
  logic                 bus_pinv_rd_s1;
  logic [         31:0] bus_small_rd_s1;

  assign pinv_wr_en = bus_wr_en && (wr_area == AREA_PINV);
  assign pinv_wr_addr = {bus_wr_bank, bus_wr_offset[12:2]};
  assign pinv_rd_en = est_regs_pinv_rd_en || (bus_rd_en && (rd_area == AREA_PINV));
  assign pinv_rd_addr = est_regs_pinv_rd_en ? est_regs_pinv_rd_addr
                                            : {bus_rd_bank, bus_rd_offset[12:2]};

  pyr_ram_1r1w #(
      .DEPTH(1 << PinvAddrW),
      .WIDTH(PinvW)
  ) u_pinv_ram (
      .clk(clk),
      .wr_en(pinv_wr_en),
      .wr_addr(pinv_wr_addr),
      .wr_data(bus_wr_data[PinvW-1:0]),
      .rd_en(pinv_rd_en),
      .rd_addr(pinv_rd_addr),
      .rd_data(pinv_rd_data)
  );

  assign regs_est_pinv_rd_data = pinv_rd_data;

  // BUS READ DATA
  // The read is decoded over the 6 fields, so every 3-bit offset has a defined value.
  logic [7:0] layout_rd;

  always_comb begin
    layout_rd = '0;
    for (int unsigned f = 0; f < LayoutFields; f++) begin
      if (bus_rd_offset[4:2] == 3'(f)) begin
        layout_rd = regs_layout[bus_rd_bank][f];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bus_rd_en) begin
      bus_pinv_rd_s1  <= rd_area == AREA_PINV;
      bus_small_rd_s1 <= '0;
      unique case (rd_area)
        AREA_MIDAMBLE:
        bus_small_rd_s1[MidambleLen-1:0] <= regs_midambles[bus_rd_bank][bus_rd_offset[4:2]];
        AREA_LAYOUT: bus_small_rd_s1[7:0] <= layout_rd;
        AREA_LABEL: bus_small_rd_s1[2:0] <= regs_labels[bus_rd_bank][bus_rd_offset[4:2]];
        AREA_TAPS: bus_small_rd_s1[TapsW-1:0] <= regs_num_taps[bus_rd_bank];
        default: ;
      endcase
    end
  end

  assign bus_rd_data = bus_pinv_rd_s1 ? {{(32 - PinvW) {pinv_rd_data[PinvW-1]}}, pinv_rd_data}
                                      : bus_small_rd_s1;

endmodule
