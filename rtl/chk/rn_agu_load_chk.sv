// Assertions on the load pipeline of an address-generation port.
module rn_agu_load_chk
  import rn_pkg::*;
  import rn_agu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input thread_vec_t rob_agu_flush_now,
    input br_mask_t    rcv_all_kill_mask,
    input shadow_t     rpl_all_cancel,

    input logic load_valid_a1,


    input lsu_rsp_t             lsu_agu_rsp,
    input fill_notice_t         lsu_agu_fill_notice,
    input logic                 agu_lsu_fill_ready,
    input fill_data_t           lsu_agu_fill_data,
    input logic                 wbs_agu_fill_open,
    input logic           [2:0] wbs_agu_a1_busy,
    input logic                 rpl_agu_load_open,
    input port_open_t           agu_prt_open,
    input logic                 prf_agu_init_done,
    input logic                 agu_rpl_slot_req,
    input ld_slot_grant_t       rpl_agu_slot_grant,
    input bus_t                 agu_all_bus,
    input wb_t                  agu_all_wb_r1,
    input cmp_t                 agu_rob_ld_cmp,
    input ent_revert_t          agu_prt_revert,

    input logic     load3_valid,
    input logic     load3_mcheck,
    input thread_t  load3_thread,
    input logic     fill_take,
    input logic     fill2_valid,
    input thread_t  fill2_thread,
    input logic     result_valid,
    input logic     result_from_fill,
    input br_mask_t result_br_mask,
    input shadow_t  result_shadow,
    input logic     result_hit,
    input thread_t  result_thread
);

  thread_t notice_thread;
  logic    notice_flushed;

  assign notice_thread  = thread_of(lsu_agu_fill_notice.thread);
  assign notice_flushed = thread_flushed(rob_all_flush | rob_agu_flush_now, notice_thread);

  // The flush history and the quiet-after-flush checks of this pipeline stand in the
  // port's checker, beside those of the address path.

  // LSU OUTCOMES
  // The LSU answers a load killed after its request, and the port uses that answer.
  a_outcome_consumed :
  assert property (@(posedge clk) disable iff (!rst_n) load3_valid && !thread_flushed(
      rob_all_flush, load3_thread
  ) && !load3_mcheck |-> lsu_agu_rsp.valid);

  a_outcome_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_agu_rsp.valid |-> lsu_agu_rsp.outcome inside {LD_HIT, LD_MISS, LD_REPLAY});

  // SHADOW AND SLOT
  a_slot_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_rpl_slot_req |-> rpl_agu_slot_grant.valid);

  a_own_cancel_matches_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !result_from_fill && !thread_flushed(
      rob_all_flush, result_thread
  ) && (result_shadow != '0) |-> shadow_hit(
      result_shadow, rpl_all_cancel
  ) == !result_hit);

  a_bus_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_all_bus.valid |-> agu_all_bus.tag != '0 && $onehot0(
      agu_all_bus.shadow
  ));

  a_forward_replay_keeps_fix :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_prt_revert.valid |-> agu_prt_revert.fix == 2'b00);

  // FILL NOTICE
  a_fill_taken_when_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_take |-> wbs_agu_fill_open && prf_agu_init_done && !notice_flushed);

  // A load in A+1 owns the bus, plain or corrected, live or not.
  a_fill_not_with_load :
  assert property (@(posedge clk) disable iff (!rst_n) fill_take |-> !load_valid_a1);

  a_fill_ready_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) notice_flushed |-> !agu_lsu_fill_ready);

  // Ready of a notice whose thread is not flushed does not see the flush.
  a_fill_ready_other_thread :
  assert property (@(posedge clk) disable iff (!rst_n)
      !notice_flushed |-> agu_lsu_fill_ready == (wbs_agu_fill_open && prf_agu_init_done));

  a_port_results_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(load3_valid && fill2_valid));

  a_fill_data_present :
  assert property (@(posedge clk) disable iff (!rst_n) fill2_valid && !thread_flushed(
      rob_all_flush, fill2_thread
  ) |-> lsu_agu_fill_data.valid);

  a_notice_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_agu_fill_notice.valid && !agu_lsu_fill_ready && !notice_flushed && !br_killed(
      lsu_agu_fill_notice.br_mask, rcv_all_kill_mask
  ) |=> lsu_agu_fill_notice.valid && $stable(
      lsu_agu_fill_notice.dest_tag
  ) && $stable(
      lsu_agu_fill_notice.rob_idx
  ));

  // NOTICE AGE
  // Cycles the offered notice has been refused, up to two. A notice refused for a flush of
  // its thread or killed is withdrawn, so an offer in the next cycle starts again from zero.
  logic       notice_refused;
  logic [1:0] refused_age_q;

  assign notice_refused = lsu_agu_fill_notice.valid && !agu_lsu_fill_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_age_q <= '0;
    end else if (notice_refused && !notice_flushed && !br_killed(
            lsu_agu_fill_notice.br_mask, rcv_all_kill_mask
        )) begin
      refused_age_q <= (refused_age_q == 2'd0) ? 2'd1 : 2'd2;
    end else begin
      refused_age_q <= '0;
    end
  end

  // SELECT CONDITIONS
  a_load_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_prt_open.load_open == (rpl_agu_load_open && !notice_refused) &&
      agu_prt_open.load_budget_open == rpl_agu_load_open);

  a_fix_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_prt_open.load_fix_pass == (!notice_refused || (refused_age_q != 2'd0) ||
                                     (wbs_agu_a1_busy != 3'b111)));

  a_urgent_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_prt_open.load_urgent_pass == (!notice_refused || (refused_age_q != 2'd1) ||
                                        (wbs_agu_a1_busy[1:0] != 2'b11)));

  // NOTICE DEADLINE
  // Cycles since the first offer of the notice now offered. The LSU drops a notice refused
  // under a kill of its branch, as it withdraws one refused for a flush, so an offer after
  // either is a first offer.
  logic [2:0] offer_wait_q;
  logic       notice_offered_again;

  assign notice_offered_again = notice_refused && !notice_flushed && prf_agu_init_done &&
      !br_killed(
      lsu_agu_fill_notice.br_mask, rcv_all_kill_mask
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_wait_q <= '0;
    end else if (notice_offered_again) begin
      offer_wait_q <= (offer_wait_q == 3'd7) ? 3'd7 : offer_wait_q + 3'd1;
    end else begin
      offer_wait_q <= '0;
    end
  end

  // A+1 is free in some cycle from the next one to four cycles after the first offer,
  // counting the loads already selected.
  function automatic logic deadline_free(logic [2:0] busy, logic [2:0] waited);
    case (waited)
      3'd1: return busy != 3'b111;
      3'd2: return busy[1:0] != 2'b11;
      3'd3: return !busy[0];
      default: return 1'b1;
    endcase
  endfunction

  // These hold only while every load selected on the port obeys the pass outputs, as the
  // partition's select does. A refused notice keeps a free cycle by its deadline.
  a_notice_deadline_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      notice_refused && !notice_flushed && prf_agu_init_done |-> deadline_free(
      wbs_agu_a1_busy, offer_wait_q
  ));

  a_notice_taken_in_four :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_agu_fill_notice.valid && !notice_flushed && prf_agu_init_done && (offer_wait_q >= 3'd4) |->
      agu_lsu_fill_ready);

  // COMPLETIONS
  a_no_squashed_load_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_rob_ld_cmp.valid |-> result_valid && !thread_flushed(
      rob_all_flush, result_thread
  ) && !br_killed(
      result_br_mask, rcv_all_kill_mask
  ) && !shadow_hit(
      result_shadow, rpl_all_cancel
  ));

  // A write may go ahead in the cycle its load is killed or flushed, and then only completes
  // when neither happens.
  a_write_from_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_all_wb_r1.valid |-> result_valid && result_hit && agu_all_wb_r1.tag != '0);

  a_write_completes :
  assert property (@(posedge clk) disable iff (!rst_n) agu_all_wb_r1.valid && !thread_flushed(
      rob_all_flush, result_thread
  ) && !br_killed(
      result_br_mask, rcv_all_kill_mask
  ) |-> agu_rob_ld_cmp.valid);

  a_completion_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_rob_ld_cmp.valid && agu_rob_ld_cmp.dest_tag != '0 |-> agu_all_wb_r1.valid);

endmodule

bind rn_agu_load rn_agu_load_chk u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .rob_all_flush      (rob_all_flush),
    .rob_agu_flush_now  (rob_agu_flush_now),
    .rcv_all_kill_mask  (rcv_all_kill_mask),
    .rpl_all_cancel     (rpl_all_cancel),
    .load_valid_a1      (load_valid_a1),
    .lsu_agu_rsp        (lsu_agu_rsp),
    .lsu_agu_fill_notice(lsu_agu_fill_notice),
    .agu_lsu_fill_ready (agu_lsu_fill_ready),
    .lsu_agu_fill_data  (lsu_agu_fill_data),
    .wbs_agu_fill_open  (wbs_agu_fill_open),
    .wbs_agu_a1_busy    (wbs_agu_a1_busy),
    .rpl_agu_load_open  (rpl_agu_load_open),
    .agu_prt_open       (agu_prt_open),
    .prf_agu_init_done  (prf_agu_init_done),
    .agu_rpl_slot_req   (agu_rpl_slot_req),
    .rpl_agu_slot_grant (rpl_agu_slot_grant),
    .agu_all_bus        (agu_all_bus),
    .agu_all_wb_r1      (agu_all_wb_r1),
    .agu_rob_ld_cmp     (agu_rob_ld_cmp),
    .agu_prt_revert     (agu_prt_revert),
    .load3_valid        (load3_valid_q),
    .load3_mcheck       (load3_q.mcheck),
    .load3_thread       (load3_q.thread),
    .fill_take          (fill_take),
    .fill2_valid        (fill2_valid_q),
    .fill2_thread       (fill2_q.thread),
    .result_valid       (result_valid_q),
    .result_from_fill   (result_q.from_fill),
    .result_br_mask     (result_q.br_mask),
    .result_shadow      (result_q.shadow),
    .result_hit         (result_q.outcome == LD_HIT),
    .result_thread      (result_q.thread)
);
