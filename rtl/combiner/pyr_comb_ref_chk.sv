// Checker for pyr_comb_ref: handshakes, job length, work store hazards and the output format.
module pyr_comb_ref_chk
  import pyr_pkg::*;
  import pyr_comb_ref_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            clear,
    input logic                            in_valid,
    input logic                            in_ready,
    input logic                            out_valid,
    input logic                            out_ready,
    input taps_t                           out_h_ref,
    input logic      [      2:0]           out_stream,
    input logic                            busy_q,
    input logic      [      3:0]           num_taps_q,
    input lane_ctl_t [Lanes-1:0]           issue_ctl,
    input bcast_t                          issue_bcast,
    input logic      [Lanes-1:0][NumX-1:0] issue_a_select,
    input logic      [ NumX-1:0]           issue_bcast_select
);

  localparam int unsigned MaxJobCycles = 450;
  localparam int unsigned History = WriteLatency - 1;

  // HANDSHAKES
  // Sampling the reset as data is intended here.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) (!rst_n || clear) |-> (!in_ready && !out_valid))
  else $error("pyr_comb_ref: ready or valid high in reset");
  /* verilator lint_on SYNCASYNCNET */

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      out_valid && !out_ready |=> out_valid && $stable(
      out_h_ref
  ) && $stable(
      out_stream
  ))
  else $error("pyr_comb_ref: output not held while stalled");

  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> !in_ready)
  else $error("pyr_comb_ref: ready while a job is in flight");

  a_out_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> busy_q)
  else $error("pyr_comb_ref: output without a job");

  a_taps_known :
  assert property (@(posedge clk) disable iff (!rst_n || clear) out_valid |-> !$isunknown(
      {out_h_ref, out_stream}
  ))
  else $error("pyr_comb_ref: unknown output");

  // OUTPUT FORMAT
  logic high_taps_zero;

  always_comb begin
    high_taps_zero = 1'b1;
    for (int unsigned tap = 0; tap < MaxTaps; tap++) begin
      if ((tap >= int'(num_taps_q)) && (out_h_ref[tap] != '0)) begin
        high_taps_zero = 1'b0;
      end
    end
  end

  a_high_taps_zero :
  assert property (@(posedge clk) disable iff (!rst_n || clear) out_valid |-> high_taps_zero)
  else $error("pyr_comb_ref: tap at or above L is not zero");

  // JOB LENGTH
  int unsigned job_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_cycles <= 0;
    end else if (clear || !busy_q || out_valid) begin
      job_cycles <= 0;
    end else begin
      job_cycles <= job_cycles + 1;
    end
  end

  a_job_length :
  assert property (@(posedge clk) disable iff (!rst_n || clear) job_cycles < MaxJobCycles)
  else $error("pyr_comb_ref: job longer than %0d cycles", MaxJobCycles);

  // WORK STORE HAZARDS
  // A term's result reaches the work store WriteLatency cycles after its issue. No
  // term may read an entry that a term issued in the cycles before is still to write.
  lane_ctl_t [Lanes-1:0] history_q[History];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned age = 0; age < History; age++) begin
        history_q[age] <= '0;
      end
    end else if (clear) begin
      for (int unsigned age = 0; age < History; age++) begin
        history_q[age] <= '0;
      end
    end else begin
      history_q[0] <= issue_ctl;
      for (int unsigned age = 1; age < History; age++) begin
        history_q[age] <= history_q[age-1];
      end
    end
  end

  function automatic logic pending_write(input xaddr_t addr);
    logic hit;
    hit = 1'b0;
    for (int unsigned age = 0; age < History; age++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (history_q[age][lane].valid && history_q[age][lane].last && (history_q[age][lane].dst == D_X)
            && (history_q[age][lane].dst_addr == addr)) begin
          hit = 1'b1;
        end
      end
    end
    return hit;
  endfunction

  logic read_hazard;

  always_comb begin
    read_hazard = 1'b0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (issue_ctl[lane].valid) begin
        if ((issue_ctl[lane].amode inside {A_X, A_INIT, A_RAW4}) && pending_write(
                issue_ctl[lane].a_addr
            )) begin
          read_hazard = 1'b1;
        end
        if (!issue_ctl[lane].self_b && (issue_bcast.mode == B_X) && pending_write(
                issue_bcast.addr
            )) begin
          read_hazard = 1'b1;
        end
      end
    end
  end

  // SELF PRODUCTS
  logic self_mode_bad;

  always_comb begin
    self_mode_bad = 1'b0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (issue_ctl[lane].valid && issue_ctl[lane].self_b
          && !(issue_ctl[lane].amode inside {A_X, A_RAW4})) begin
        self_mode_bad = 1'b1;
      end
    end
  end

  a_self_mode :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !self_mode_bad)
  else $error("pyr_comb_ref: self product with a mode other than A_X or A_RAW4");

  // DECODED ADDRESSES
  logic select_bad;

  always_comb begin
    select_bad = 1'b0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (issue_ctl[lane].valid && (issue_a_select[lane] != NumX'(1) << issue_ctl[lane].a_addr)) begin
        select_bad = 1'b1;
      end
      if (issue_ctl[lane].valid && !issue_ctl[lane].self_b && (issue_bcast.mode == B_X)
          && (issue_bcast_select != NumX'(1) << issue_bcast.addr)) begin
        select_bad = 1'b1;
      end
    end
  end

  a_select_decoded :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !select_bad)
  else $error("pyr_comb_ref: decoded work store address differs from the issued one");

  a_no_read_hazard :
  assert property (@(posedge clk) disable iff (!rst_n || clear) !read_hazard)
  else $error("pyr_comb_ref: work entry read before its pending write");

  logic unused_inputs;

  assign unused_inputs = in_valid;

endmodule

bind pyr_comb_ref pyr_comb_ref_chk u_pyr_comb_ref_chk (.*);
