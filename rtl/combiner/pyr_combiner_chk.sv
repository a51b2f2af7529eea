// Assertions of the combiner stage, bound into every pyr_combiner.
module pyr_combiner_chk
  import pyr_pkg::*;
  import pyr_comb_pkg::*;
  import pyr_comb_stage_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      regs_dp_clear,
    input logic                      buf_load_free,
    input logic                      buf_load_job_ready,
    input logic                      load_buf_wr_en,
    input logic                      comb_pre_free,
    input logic                      comb_pre_wr_en,
    input logic         [ZAddrW-1:0] comb_pre_wr_addr,
    input logic                      comb_pre_job_valid,
    input logic                      comb_pre_job_ready,
    input job_desc_t                 comb_pre_job_desc,
    input comb_result_t              comb_pre_job_comb,
    input burst_meas_t               comb_pre_job_meas,
    input logic                      rls_upd_valid,
    input logic                      rls_upd_ready,
    input comb_vec_t                 rls_upd_x,
    input ch_iq_t                    rls_upd_d,
    input logic                      rls_upd_done,
    input logic                      rls_init_valid,
    input logic                      rls_init_ready,
    input logic                      ref_in_valid,
    input logic                      ref_in_ready,
    input logic                      sol_in_valid,
    input logic                      sol_in_ready,
    input logic                      rel_valid,
    input logic                      rel_ready,
    input logic                      front_bank,
    input logic                      back_bank,
    input logic         [       1:0] bank_full,
    input logic                      seq_idle,
    input logic                      seq_pass,
    input logic                      seq_updating,
    input logic         [       7:0] seq_copy_count,
    input logic         [       7:0] seq_done_count,
    input logic         [       7:0] seq_fire_count,
    input logic         [       7:0] seq_z_next,
    input logic         [       7:0] seq_decision_next,
    input logic                      seq_sol_ok,
    input logic                      seq_yhi_issue,
    input logic                      recomb_idle,
    input logic         [       3:0] out_count,
    input logic                      out_push,
    input logic                      slicer_in_valid,
    input logic         [       7:0] slicer_busy
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || regs_dp_clear);

  // LOADER SIDE
  a_ready_is_free :
  assert property (buf_load_job_ready == buf_load_free);
  a_load_write_free :
  assert property (load_buf_wr_en |-> buf_load_free);

  // PREFILTER SIDE
  a_job_held :
  assert property (comb_pre_job_valid && !comb_pre_job_ready |=> comb_pre_job_valid);
  a_job_stable :
  assert property (comb_pre_job_valid && !comb_pre_job_ready |=> $stable(
      comb_pre_job_desc
  ) && $stable(
      comb_pre_job_comb
  ) && $stable(
      comb_pre_job_meas
  ));
  a_write_free :
  assert property (comb_pre_wr_en |-> comb_pre_free);
  a_write_range :
  assert property (comb_pre_wr_en |-> comb_pre_wr_addr < ZAddrW'(ZLen));
  a_no_write_on_offer :
  assert property (comb_pre_job_valid |-> !comb_pre_wr_en);

  // OUTPUT BUFFER
  a_out_bound :
  assert property (out_count <= 4'(OutDepth));
  a_out_no_overflow :
  assert property (out_count == 4'(OutDepth) |-> !out_push || comb_pre_wr_en);

  // BANKS
  // The two sides never hold the same bank, and the recursion hands over only to an idle side.
  a_banks_apart :
  assert property (!seq_idle && !recomb_idle |-> front_bank != back_bank);
  a_front_full :
  assert property (!seq_idle |-> bank_full[front_bank]);
  a_release_idle :
  assert property (rel_valid && rel_ready |-> recomb_idle);
  a_release_held :
  assert property (rel_valid && !rel_ready |=> rel_valid);

  // PARTS
  a_upd_held :
  assert property (rls_upd_valid && !rls_upd_ready |=> rls_upd_valid && $stable(
      rls_upd_x
  ) && $stable(
      rls_upd_d
  ));
  a_done_expected :
  assert property (rls_upd_done |-> seq_updating && (seq_done_count < seq_fire_count));
  a_init_held :
  assert property (rls_init_valid && !rls_init_ready |=> rls_init_valid);
  a_ref_held :
  assert property (ref_in_valid && !ref_in_ready |=> ref_in_valid);
  a_sol_held :
  assert property (sol_in_valid && !sol_in_ready |=> sol_in_valid);

  // DECISION-DIRECTED PASS
  // The weight copy may trail the recursion by one update only, or the weights it needs next
  // have left the recursion's output.
  a_copy_window :
  assert property (seq_updating |-> seq_done_count <= seq_copy_count + 8'd1);
  a_ring_room :
  assert property (seq_pass |-> seq_z_next <= seq_decision_next + 8'(ZRingDepth));
  a_decide_with_filter :
  assert property (seq_yhi_issue |-> seq_sol_ok);
  a_slicer_serial :
  assert property (slicer_in_valid |-> slicer_busy == '0);

  // COVERAGE
  c_pre_wait :
  cover property (comb_pre_job_valid && !comb_pre_job_ready);
  c_upd_wait :
  cover property (rls_upd_valid && !rls_upd_ready);
  c_out_full :
  cover property (out_count == 4'(OutDepth));
  c_overlap :
  cover property (seq_pass && !recomb_idle);

endmodule

bind pyr_combiner pyr_combiner_chk u_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .regs_dp_clear     (regs_dp_clear),
    .buf_load_free     (buf_load_free),
    .buf_load_job_ready(buf_load_job_ready),
    .load_buf_wr_en    (load_buf_wr_en),
    .comb_pre_free     (comb_pre_free),
    .comb_pre_wr_en    (comb_pre_wr_en),
    .comb_pre_wr_addr  (comb_pre_wr_addr),
    .comb_pre_job_valid(comb_pre_job_valid),
    .comb_pre_job_ready(comb_pre_job_ready),
    .comb_pre_job_desc (comb_pre_job_desc),
    .comb_pre_job_comb (comb_pre_job_comb),
    .comb_pre_job_meas (comb_pre_job_meas),
    .rls_upd_valid     (rls_upd_valid),
    .rls_upd_ready     (rls_upd_ready),
    .rls_upd_x         (rls_upd_x),
    .rls_upd_d         (rls_upd_d),
    .rls_upd_done      (rls_upd_done),
    .rls_init_valid    (rls_init_valid),
    .rls_init_ready    (rls_init_ready),
    .ref_in_valid      (ref_in_valid),
    .ref_in_ready      (ref_in_ready),
    .sol_in_valid      (sol_in_valid),
    .sol_in_ready      (sol_in_ready),
    .rel_valid         (rel_valid),
    .rel_ready         (rel_ready),
    .front_bank        (front_bank),
    .back_bank         (back_bank),
    .bank_full         (bank_full),
    .seq_idle          (u_seq.state == u_seq.ST_IDLE),
    .seq_pass          (u_seq.pass_active),
    .seq_updating      ((u_seq.state == u_seq.ST_TRAIN) || u_seq.pass_active),
    .seq_copy_count    (u_seq.copy_count),
    .seq_done_count    (u_seq.done_count),
    .seq_fire_count    (u_seq.fire_count),
    .seq_z_next        (u_seq.z_next),
    .seq_decision_next (u_seq.decision_next),
    .seq_sol_ok        (u_seq.sol_ok),
    .seq_yhi_issue     (seq_grant && (seq_req.kind == pyr_comb_stage_pkg::OP_YHI)),
    .recomb_idle       (u_recomb.state == u_recomb.ST_IDLE),
    .out_count         (u_recomb.out_count),
    .out_push          (u_recomb.out_push),
    .slicer_in_valid   (u_seq.slicer_start),
    .slicer_busy       (u_seq.u_slicer.valid_pipe[7:0])
);
