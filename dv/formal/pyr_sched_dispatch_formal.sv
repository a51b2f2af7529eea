// Formal harness for job order and release tokens of the dispatch queue.
module pyr_sched_dispatch_formal
  import pyr_pkg::*;
  import pyr_sched_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             regs_dp_clear,
    input logic                             win_disp_open_s7,
    input region_t                          win_disp_open_region_s7,
    input window_context_t                  win_disp_open_context_s7,
    input logic            [NumBuffers-1:0] win_disp_close_s7,
    input logic            [  CarrierW-1:0] win_disp_close_carrier_s7,
    input logic            [NumBuffers-1:0][NumCarriers-1:0] win_disp_stall,
    input logic            [ FrameTagW-1:0] data_frame_tag_s7,
    input logic            [BankFrameW-1:0] chan_sched_frame_count,
    input logic                             agc_disp_final_done,
    input logic            [    PowerW-1:0] agc_disp_power,
    input logic            [     ClipW-1:0] agc_disp_clip_count,
    input logic            [     GainW-1:0] agc_disp_gain,
    input logic            [      NcoW-1:0] agc_disp_nco_freq,
    input logic                             sched_sync_job_ready,
    input logic                             release_valid,
    input region_t                          release_region
);

  localparam int unsigned CountW = RegionIndexW + 1;

  // DESIGN UNDER PROOF
  logic                       disp_agc_final_valid;
  region_t                    disp_agc_final_region;
  region_t                    disp_agc_read_region;
  logic                       sched_sync_job_valid;
  job_desc_t                  sched_sync_job_desc;
  logic      [RegionIndexW:0] disp_queue_count;

  pyr_sched_dispatch u_dispatch (.*);

  // RESET AT THE START
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  a_start_in_reset :
  assume property (@(posedge clk) started_q || !rst_n);

  // REGIONS
  // A region is held from its close until its release token comes back. The window stage
  // closes only a region that it holds open, so never a held one (proved in the region proof),
  // and the back end returns a token only for a job it has taken. A soft reset drops every job.
  logic    [NumRegions-1:0] held_q;
  logic    [NumRegions-1:0] taken_q;  // the back end has the job
  logic    [NumRegions-1:0] closing;
  logic                     job_fire;
  region_t                  job_region;

  assign job_fire   = sched_sync_job_valid && sched_sync_job_ready;
  assign job_region = sched_sync_job_desc.region;

  always_comb begin
    for (int unsigned b = 0; b < NumBuffers; b++) begin
      for (int unsigned c = 0; c < NumCarriers; c++) begin
        closing[b*NumCarriers+c] = win_disp_close_s7[b]
            && (win_disp_close_carrier_s7 == CarrierW'(c));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q  <= '0;
      taken_q <= '0;
    end else if (regs_dp_clear) begin
      held_q  <= '0;
      taken_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NumRegions; r++) begin
        if (closing[r]) begin
          held_q[r] <= 1'b1;
        end else if (release_valid && (region_index(release_region) == RegionIndexW'(r))) begin
          held_q[r] <= 1'b0;
        end
        if (job_fire && (region_index(job_region) == RegionIndexW'(r))) begin
          taken_q[r] <= 1'b1;
        end else if (release_valid && (region_index(release_region) == RegionIndexW'(r))) begin
          taken_q[r] <= 1'b0;
        end
      end
    end
  end

  a_close_carrier :
  assume property (@(posedge clk) (win_disp_close_s7 == '0)
                   || (win_disp_close_carrier_s7 < CarrierW'(NumCarriers)));

  a_close_not_held :
  assume property (@(posedge clk) !rst_n || regs_dp_clear || ((closing & held_q) == '0));

  a_release_taken :
  assume property (@(posedge clk) !release_valid || (rst_n && !regs_dp_clear
                   && (release_region.carrier < CarrierW'(NumCarriers))
                   && taken_q[region_index(
      release_region
  )]));

  // The finalizer finishes only the entry it has been shown.
  a_final_has_entry :
  assume property (@(posedge clk) !agc_disp_final_done || disp_agc_final_valid);

  // REFERENCE ORDER
  // Closed windows in close order, buffer A first when both close on one word. Every job must
  // be the oldest entry, and nothing may be lost or repeated.
  region_t [NumRegions-1:0] order_q;
  logic    [    CountW-1:0] order_count_q;
  region_t                  first_close;
  logic                     push_first;
  logic                     push_second;
  logic    [    CountW-1:0] after_pop;

  assign push_first  = win_disp_close_s7 != '0;
  assign push_second = win_disp_close_s7 == 2'b11;
  assign first_close = '{buffer: !win_disp_close_s7[0], carrier: win_disp_close_carrier_s7};
  assign after_pop   = order_count_q - CountW'(job_fire && (order_count_q != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_count_q <= '0;
    end else if (regs_dp_clear) begin
      order_count_q <= '0;
    end else begin
      order_count_q <= after_pop + CountW'(push_first) + CountW'(push_second);
    end
  end

  always_ff @(posedge clk) begin
    if (job_fire) begin
      for (int unsigned i = 0; i + 1 < NumRegions; i++) begin
        order_q[i] <= order_q[i+1];
      end
    end
    if (push_first) begin
      order_q[after_pop] <= first_close;
    end
    if (push_second) begin
      order_q[after_pop+1'b1] <= '{buffer: 1'b1, carrier: win_disp_close_carrier_s7};
    end
  end

  // ORDER AND TOKEN PROPERTIES
  p_job_has_close :
  assert property (@(posedge clk) !rst_n || regs_dp_clear || !sched_sync_job_valid
                   || (order_count_q != '0));

  p_job_in_close_order :
  assert property (@(posedge clk) !rst_n || regs_dp_clear || !sched_sync_job_valid
                   || (job_region == order_q[0]));

  p_carrier_of_region :
  assert property (@(posedge clk) !rst_n || regs_dp_clear || !sched_sync_job_valid
                   || (sched_sync_job_desc.carrier == job_region.carrier));

  p_job_region_held :
  assert property (@(posedge clk) !rst_n || regs_dp_clear || !sched_sync_job_valid
                   || (held_q[region_index(
      job_region
  )] && !taken_q[region_index(
      job_region
  )]));

  p_none_lost :
  assert property (@(posedge clk) !rst_n || regs_dp_clear
                   || (order_count_q == disp_queue_count + CountW'(u_dispatch.fetch_q)
                       + CountW'(sched_sync_job_valid)));

  p_final_in_order :
  assert property (@(posedge clk) !rst_n || regs_dp_clear || !disp_agc_final_valid
                   || (disp_agc_final_region == order_q[order_count_q - u_dispatch.waiting_q]));

  // INDUCTIVE STRENGTHENING
  // The reference entries line up with the job register and then the queue from its read
  // pointer, and the queue's pointers with its counts.
  logic              in_register;
  logic [CountW-1:0] queued;

  assign in_register = u_dispatch.fetch_q || sched_sync_job_valid;
  assign queued      = u_dispatch.waiting_q + u_dispatch.ready_q;

  h_one_in_register :
  assert property (@(posedge clk) !rst_n || !(u_dispatch.fetch_q && sched_sync_job_valid));

  h_pointers :
  assert property (@(posedge clk) !rst_n
                   || ((u_dispatch.final_ptr_q == RegionIndexW'((u_dispatch.read_ptr_q
                                                                + u_dispatch.ready_q) % NumRegions))
                       && (u_dispatch.write_ptr_q == RegionIndexW'((u_dispatch.final_ptr_q
                                                                   + u_dispatch.waiting_q) % NumRegions))));

  h_counts :
  assert property (@(posedge clk) !rst_n || (32'(u_dispatch.waiting_q) + 32'(u_dispatch.ready_q)
                                             + 32'(in_register) <= NumRegions));

  h_fetched_region :
  assert property (@(posedge clk) !rst_n || !u_dispatch.fetch_q
                   || (u_dispatch.fetch_region_q == order_q[0]));

  for (genvar i = 0; i < NumRegions; i++) begin : g_entry
    region_t queue_entry;

    assign queue_entry = u_dispatch.queue_q[(u_dispatch.read_ptr_q+i)%NumRegions];

    h_queue_matches :
    assert property (@(posedge clk) !rst_n || (CountW'(i) >= queued)
                     || (queue_entry == order_q[CountW'(i) + CountW'(in_register)]));

    h_entry_held :
    assert property (@(posedge clk) !rst_n || (CountW'(i) >= order_count_q)
                     || ((order_q[i].carrier < CarrierW'(NumCarriers))
                         && held_q[region_index(
        order_q[i]
    )] && !taken_q[region_index(
        order_q[i]
    )]));

    for (genvar j = i + 1; j < NumRegions; j++) begin : g_other
      h_entries_distinct :
      assert property (@(posedge clk) !rst_n || (CountW'(j) >= order_count_q)
                       || (order_q[i] != order_q[j]));
    end
  end

  h_taken_held :
  assert property (@(posedge clk) !rst_n || ((taken_q & ~held_q) == '0));

  // REACHABILITY
  c_full_queue :
  cover property (@(posedge clk) rst_n && !regs_dp_clear && (order_count_q == CountW'(NumRegions))
                  && job_fire);

  c_both_close :
  cover property (@(posedge clk) rst_n && !regs_dp_clear && push_second && (order_count_q != '0));

  logic released_once_q;  // region B of carrier 0 has been released

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_once_q <= 1'b0;
    end else if (release_valid && (release_region == region_t'{buffer: 1'b1, carrier: '0})) begin
      released_once_q <= 1'b1;
    end
  end

  c_token_reused :
  cover property (@(posedge clk) rst_n && !regs_dp_clear && released_once_q && job_fire
                  && (job_region == region_t
'{buffer: 1'b1, carrier: '0}
  ));

  c_clear_with_jobs :
  cover property (@(posedge clk) rst_n && regs_dp_clear && (order_count_q >= CountW'(3)));

endmodule
