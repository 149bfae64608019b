// Assertions on the address-generation port.
module rn_agu_chk
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     rob_all_flush,
    input br_mask_t rcv_all_kill_mask,
    input shadow_t  rpl_all_cancel,
    input shadow_t  rpl_all_confirm,

    input lsu_req_t       agu_lsu_req,
    input lsu_rsp_t       lsu_agu_rsp,
    input fill_notice_t   lsu_agu_fill_notice,
    input logic           agu_lsu_fill_ready,
    input fill_data_t     lsu_agu_fill_data,
    input logic           wbs_agu_fill_open,
    input logic           prf_agu_init_done,
    input logic           agu_rpl_slot_req,
    input ld_slot_grant_t rpl_agu_slot_grant,
    input bus_t           agu_all_bus,
    input wb_t            agu_all_wb_r1,
    input cmp_t           agu_rob_ld_cmp,
    input cmp_t           agu_rob_sta_cmp,

    input logic     ex_live,
    input shadow_t  ex_shadow,
    input logic     addr_live,
    input br_mask_t addr_br_mask,
    input logic     load3_live,
    input logic     load3_mcheck,
    input logic     fill_take,
    input logic     fill2_valid,
    input logic     fill2_live,
    input logic     load_launch,
    input logic     result_valid,
    input logic     result_from_fill,
    input br_mask_t result_br_mask,
    input shadow_t  result_shadow,
    input logic     result_hit
);

  // LSU OUTCOMES
  a_outcome_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_agu_rsp.valid |-> $past(
      agu_lsu_req.valid && agu_lsu_req.is_load, 3
  ));

  a_outcome_consumed :
  assert property (@(posedge clk) disable iff (!rst_n)
      load3_live && !load3_mcheck |-> lsu_agu_rsp.valid);

  a_outcome_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_agu_rsp.valid |-> lsu_agu_rsp.outcome inside {LD_HIT, LD_MISS, LD_REPLAY});

  // SHADOW AND SLOT
  a_inherited_shadow_resolved :
  assert property (@(posedge clk) disable iff (!rst_n) ex_live |-> shadow_confirmed(
      ex_shadow, rpl_all_confirm
  ) == '0);

  a_slot_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_rpl_slot_req |-> rpl_agu_slot_grant.valid);

  a_own_cancel_matches_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !result_from_fill && !rob_all_flush && (result_shadow != '0) |->
      shadow_hit(
      result_shadow, rpl_all_cancel
  ) == !result_hit);

  a_bus_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_all_bus.valid |-> agu_all_bus.tag != '0 && $onehot0(
      agu_all_bus.shadow
  ));

  // FILL NOTICE
  a_fill_taken_when_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_take |-> wbs_agu_fill_open && prf_agu_init_done && !rob_all_flush);

  a_fill_not_with_load :
  assert property (@(posedge clk) disable iff (!rst_n) fill_take |-> !load_launch);

  a_fill_ready_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) rob_all_flush |-> !agu_lsu_fill_ready);

  a_port_results_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(load3_live && fill2_live));

  a_fill_data_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill2_valid && !rob_all_flush |-> lsu_agu_fill_data.valid);

  a_notice_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_agu_fill_notice.valid && !agu_lsu_fill_ready && !rob_all_flush &&
      !br_killed(
      lsu_agu_fill_notice.br_mask, rcv_all_kill_mask
  ) |=> lsu_agu_fill_notice.valid && $stable(
      lsu_agu_fill_notice.dest_tag
  ) && $stable(
      lsu_agu_fill_notice.rob_idx
  ));

  // COMPLETIONS
  a_no_squashed_load_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_rob_ld_cmp.valid |-> result_valid && !rob_all_flush &&
      !br_killed(
      result_br_mask, rcv_all_kill_mask
  ) && !shadow_hit(
      result_shadow, rpl_all_cancel
  ));

  a_no_squashed_store_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_rob_sta_cmp.valid |-> addr_live && !rob_all_flush &&
      !br_killed(
      addr_br_mask, rcv_all_kill_mask
  ));

  a_write_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_all_wb_r1.valid |-> agu_rob_ld_cmp.valid && agu_all_wb_r1.tag != '0);

endmodule

bind rn_agu rn_agu_chk u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .rob_all_flush      (rob_all_flush),
    .rcv_all_kill_mask  (rcv_all_kill_mask),
    .rpl_all_cancel     (rpl_all_cancel),
    .rpl_all_confirm    (rpl_all_confirm),
    .agu_lsu_req        (agu_lsu_req),
    .lsu_agu_rsp        (lsu_agu_rsp),
    .lsu_agu_fill_notice(lsu_agu_fill_notice),
    .agu_lsu_fill_ready (agu_lsu_fill_ready),
    .lsu_agu_fill_data  (lsu_agu_fill_data),
    .wbs_agu_fill_open  (wbs_agu_fill_open),
    .prf_agu_init_done  (prf_agu_init_done),
    .agu_rpl_slot_req   (agu_rpl_slot_req),
    .rpl_agu_slot_grant (rpl_agu_slot_grant),
    .agu_all_bus        (agu_all_bus),
    .agu_all_wb_r1      (agu_all_wb_r1),
    .agu_rob_ld_cmp     (agu_rob_ld_cmp),
    .agu_rob_sta_cmp    (agu_rob_sta_cmp),
    .ex_live            (ex_live),
    .ex_shadow          (ex_issue_q.shadow),
    .addr_live          (addr_live),
    .addr_br_mask       (addr_q.br_mask),
    .load3_live         (load3_live),
    .load3_mcheck       (load3_q.mcheck),
    .fill_take          (fill_take),
    .fill2_valid        (fill2_valid_q),
    .fill2_live         (fill2_live),
    .load_launch        (load_launch),
    .result_valid       (result_valid_q),
    .result_from_fill   (result_q.from_fill),
    .result_br_mask     (result_q.br_mask),
    .result_shadow      (result_q.shadow),
    .result_hit         (result_q.outcome == LD_HIT)
);
