// Job order queue, window context store and descriptor dispatch to sync.
module pyr_sched_dispatch
  import pyr_pkg::*;
  import pyr_sched_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              regs_dp_clear,
    // WINDOW OPENING AND CLOSE (S7)
    input  logic                                              win_disp_open_s7,
    input  region_t                                           win_disp_open_region_s7,
    input  window_context_t                                   win_disp_open_context_s7,
    input  logic            [NumBuffers-1:0]                  win_disp_close_s7,
    input  logic            [  CarrierW-1:0]                  win_disp_close_carrier_s7,
    input  logic            [NumBuffers-1:0][NumCarriers-1:0] win_disp_stall,
    input  logic            [ FrameTagW-1:0]                  data_frame_tag_s7,
    input  logic            [BankFrameW-1:0]                  chan_sched_frame_count,
    // FINALIZATION
    output logic                                              disp_agc_final_valid,
    output region_t                                           disp_agc_final_region,
    input  logic                                              agc_disp_final_done,
    output region_t                                           disp_agc_read_region,
    input  logic            [    PowerW-1:0]                  agc_disp_power,
    input  logic            [     ClipW-1:0]                  agc_disp_clip_count,
    input  logic            [     GainW-1:0]                  agc_disp_gain,
    input  logic            [      NcoW-1:0]                  agc_disp_nco_freq,
    // JOBS
    output logic                                              sched_sync_job_valid,
    input  logic                                              sched_sync_job_ready,
    output job_desc_t                                         sched_sync_job_desc,
    // QUEUE FILL
    output logic            [RegionIndexW:0]                  disp_queue_count
);

  localparam int unsigned QueueDepth = NumRegions;
  localparam int unsigned PtrW = RegionIndexW;
  localparam int unsigned CountW = RegionIndexW + 1;
  localparam int unsigned ContextW = $bits(window_context_t);

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(QueueDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // FRAME COUNT
  // A registered copy of the scanned-frame count, and the upper bits it had before they
  // last changed. The count steps by one at most every 128 cycles, so the upper bits
  // of a frame up to seven behind it are either its own or the ones before.
  localparam int unsigned FrameHighW = BankFrameW - FrameTagW;

  logic [BankFrameW-1:0] frame_count_q;
  logic [FrameHighW-1:0] frame_high_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_count_q       <= '0;
      frame_high_before_q <= '0;
    end else if (chan_sched_frame_count != frame_count_q) begin
      frame_count_q <= chan_sched_frame_count;
      if (chan_sched_frame_count[BankFrameW-1:FrameTagW] != frame_count_q[BankFrameW-1:FrameTagW]) begin
        frame_high_before_q <= frame_count_q[BankFrameW-1:FrameTagW];
      end
    end
  end

  // S8 CONTEXT WRITE
  // The timestamp names the newest joined sample of the bank frame that made window
  // sample 0. The frame is the word's tag under the count's upper bits, or under the
  // ones before when the count's low bits have wrapped past the tag. The count is taken
  // with the word in S7 and is at most two frames ahead of it.
  logic                             open_s8;
  region_t                          open_region_s8;
  window_context_t                  open_context_s8;
  logic            [ FrameTagW-1:0] open_frame_tag_s8;
  logic            [BankFrameW-1:0] open_frame_count_s8;
  logic            [FrameHighW-1:0] open_frame_high_before_s8;
  logic            [ FrameTagW-1:0] open_frame_lag_s8;
  logic            [BankFrameW-1:0] open_frame_s8;
  window_context_t                  context_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_s8 <= 1'b0;
    end else if (regs_dp_clear) begin
      open_s8 <= 1'b0;
    end else begin
      open_s8 <= win_disp_open_s7;
    end
  end

  always_ff @(posedge clk) begin
    if (win_disp_open_s7) begin
      open_region_s8            <= win_disp_open_region_s7;
      open_context_s8           <= win_disp_open_context_s7;
      open_frame_tag_s8         <= data_frame_tag_s7;
      open_frame_count_s8       <= frame_count_q;
      open_frame_high_before_s8 <= frame_high_before_q;
    end
  end

  assign open_frame_lag_s8 = open_frame_count_s8[FrameTagW-1:0] - open_frame_tag_s8;
  assign open_frame_s8[FrameTagW-1:0] = open_frame_tag_s8;
  assign open_frame_s8[BankFrameW-1:FrameTagW] =
      (open_frame_count_s8[FrameTagW-1:0] < open_frame_tag_s8) ?
      open_frame_high_before_s8 : open_frame_count_s8[BankFrameW-1:FrameTagW];

  always_comb begin
    context_write           = open_context_s8;
    context_write.timestamp = {open_frame_s8, {FrameSamplesW{1'b1}}};
  end

  // ORDER QUEUE
  // One entry per closed window in close order. Entries between the finalize and write
  // pointers wait for their power and gain, those between the read and finalize pointers
  // wait for dispatch.
  region_t              queue_q        [QueueDepth];
  logic    [  PtrW-1:0] write_ptr_q;
  logic    [  PtrW-1:0] final_ptr_q;
  logic    [  PtrW-1:0] read_ptr_q;
  logic    [CountW-1:0] waiting_q;
  logic    [CountW-1:0] ready_q;
  logic    [  PtrW-1:0] second_ptr;
  logic                 push_first;
  logic                 push_second;
  logic    [       1:0] push_count;
  logic                 fetch;
  logic                 fetch_q;
  region_t              fetch_region_q;
  logic                 job_fire;

  // Two windows closing on one word are queued buffer A first.
  assign push_first  = win_disp_close_s7[0] || win_disp_close_s7[1];
  assign push_second = win_disp_close_s7[0] && win_disp_close_s7[1];
  assign push_count  = {1'b0, push_first} + {1'b0, push_second};
  assign second_ptr  = next_ptr(write_ptr_q);

  always_ff @(posedge clk) begin
    if (push_first) begin
      queue_q[write_ptr_q].buffer  <= !win_disp_close_s7[0];
      queue_q[write_ptr_q].carrier <= win_disp_close_carrier_s7;
    end
    if (push_second) begin
      queue_q[second_ptr].buffer  <= 1'b1;
      queue_q[second_ptr].carrier <= win_disp_close_carrier_s7;
    end
  end

  assign disp_agc_final_valid = (waiting_q != '0);
  // Queue reads are decoded over the 70 entries, so every pointer value has a defined result.
  region_t final_entry;
  region_t read_entry;

  always_comb begin
    final_entry = '0;
    read_entry  = '0;
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      if (final_ptr_q == PtrW'(i)) begin
        final_entry = queue_q[i];
      end
      if (read_ptr_q == PtrW'(i)) begin
        read_entry = queue_q[i];
      end
    end
  end

  assign disp_agc_final_region = final_entry;

  assign fetch = (ready_q != '0) && !fetch_q && !sched_sync_job_valid && !regs_dp_clear;
  assign job_fire = sched_sync_job_valid && sched_sync_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      final_ptr_q <= '0;
      read_ptr_q  <= '0;
      waiting_q   <= '0;
      ready_q     <= '0;
    end else if (regs_dp_clear) begin
      write_ptr_q <= '0;
      final_ptr_q <= '0;
      read_ptr_q  <= '0;
      waiting_q   <= '0;
      ready_q     <= '0;
    end else begin
      if (push_second) begin
        write_ptr_q <= next_ptr(second_ptr);
      end else if (push_first) begin
        write_ptr_q <= second_ptr;
      end
      if (agc_disp_final_done) begin
        final_ptr_q <= next_ptr(final_ptr_q);
      end
      if (fetch) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      waiting_q <= waiting_q + CountW'(push_count) - CountW'(agc_disp_final_done);
      ready_q   <= ready_q + CountW'(agc_disp_final_done) - CountW'(fetch);
    end
  end

  // CONTEXT STORE
  window_context_t context_read;

  pyr_ram_1r1w #(
      .DEPTH(NumRegions),
      .WIDTH(ContextW)
  ) u_context (
      .clk    (clk),
      .wr_en  (open_s8),
      .wr_addr(region_index(open_region_s8)),
      .wr_data(context_write),
      .rd_en  (fetch),
      .rd_addr(region_index(read_entry)),
      .rd_data(context_read)
  );

  // DESCRIPTOR
  job_desc_t desc_next;
  logic      stall_read;

  always_comb begin
    stall_read = 1'b0;
    for (int unsigned b = 0; b < NumBuffers; b++) begin
      for (int unsigned c = 0; c < NumCarriers; c++) begin
        if ((fetch_region_q.buffer == 1'(b)) && (fetch_region_q.carrier == CarrierW'(c))) begin
          stall_read = win_disp_stall[b][c];
        end
      end
    end
  end

  assign disp_agc_read_region = fetch_region_q;

  always_comb begin
    desc_next                  = '0;
    desc_next.region           = fetch_region_q;
    desc_next.carrier          = fetch_region_q.carrier;
    desc_next.frame            = context_read.frame;
    desc_next.slot             = context_read.slot;
    desc_next.length           = context_read.geometry.length;
    desc_next.nominal          = context_read.geometry.nominal;
    desc_next.half_sample      = context_read.half_sample;
    desc_next.guard_open       = context_read.geometry.guard_open;
    desc_next.guard_close      = context_read.geometry.guard_close;
    desc_next.timestamp        = context_read.timestamp;
    desc_next.gain             = agc_disp_gain;
    desc_next.clip_count       = agc_disp_clip_count;
    desc_next.power            = agc_disp_power;
    desc_next.nco_freq         = agc_disp_nco_freq;
    desc_next.table_bank       = context_read.table_bank;
    desc_next.num_taps         = context_read.num_taps;
    desc_next.ring             = context_read.ring;
    desc_next.settings_changed = context_read.settings_changed;
    desc_next.stall            = stall_read;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q              <= 1'b0;
      sched_sync_job_valid <= 1'b0;
    end else if (regs_dp_clear) begin
      fetch_q              <= 1'b0;
      sched_sync_job_valid <= 1'b0;
    end else begin
      fetch_q <= fetch;
      if (fetch_q) begin
        sched_sync_job_valid <= 1'b1;
      end else if (job_fire) begin
        sched_sync_job_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch) begin
      fetch_region_q <= read_entry;
    end
    if (fetch_q) begin
      sched_sync_job_desc <= desc_next;
    end
  end

  assign disp_queue_count = waiting_q + ready_q;

endmodule
