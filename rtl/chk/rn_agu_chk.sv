// Assertions on the address-generation port.
module rn_agu_chk
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input br_mask_t    rcv_all_kill_mask,
    input shadow_t     rpl_all_cancel,
    input shadow_t     rpl_all_confirm,

    input sel_t      prt_agu_sel,
    input logic      pld_agu_rd_perr,
    input logic      byp_agu_use_rf,
    input ecc_flag_t prf_agu_ecc,

    input lsu_req_t                 agu_lsu_req,
    input lsu_rsp_t                 lsu_agu_rsp,
    input logic                     agu_rpl_slot_req,
    input thread_t                  agu_rpl_slot_thread,
    input cmp_t                     agu_rob_sta_cmp,
    input ent_revert_t        [1:0] agu_prt_revert,
    input err_event_t               agu_all_err,
    input scrub_notice_pair_t       prf_agu_scrub_notice,
    input preg_t                    addr_base_tag,

    input logic     rr_valid,
    input logic     rr_fix,
    input shadow_t  rr_shadow,
    input logic     rc_valid,
    input logic     rc_fix,
    input logic     ex_valid,
    input logic     ex_live,
    input logic     ex_fix,
    input logic     ex_base_fix,
    input logic     ex_is_load,
    input shadow_t  ex_shadow,
    input logic     addr_valid,
    input logic     addr_live,
    input br_mask_t addr_br_mask,
    input thread_t  addr_thread,

    // Load pipeline, for the checks after a flush
    input fill_notice_t lsu_agu_fill_notice,
    input bus_t         agu_all_bus,
    input wb_t          agu_all_wb_r1,
    input cmp_t         agu_rob_ld_cmp,
    input logic         load_launch,
    input logic         fill_launch,
    input thread_t      load_a1_thread,
    input logic         result_from_fill,
    input thread_t      result_thread
);

  // LSU OUTCOMES
  a_outcome_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_agu_rsp.valid |-> $past(
      agu_lsu_req.valid && agu_lsu_req.is_load, 3
  ));

  a_outcome_thread :
  assert property (@(posedge clk) disable iff (!rst_n) lsu_agu_rsp.valid |-> thread_of(
      lsu_agu_rsp.thread
  ) == $past(
      agu_lsu_req.thread, 3
  ));

  // AFTER A FLUSH
  // Bit k of a thread's history is its registered flush k+1 cycles ago. The
  // earliest new work of a thread after its flush cycle f+1 is a select in f+2 and
  // a notice taken in f+2, so each output below stays quiet for that thread until
  // such work could reach it. Every later record of the flushed thread would have
  // been in flight in f+1.
  logic [NUM_THREADS-1:0][6:0] flush_hist_q;
  logic [NUM_THREADS-1:0][7:0] flush_recent;  // bit k: flushed within the last k cycles

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_hist_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        flush_hist_q[t] <= {flush_hist_q[t][5:0], rob_all_flush[t]};
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      flush_recent[t][0] = 1'b0;
      for (int k = 1; k < 8; k++) flush_recent[t][k] = flush_recent[t][k-1] || flush_hist_q[t][k-1];
    end
  end

  // Flushed between one and the given number of cycles ago. The history is an argument,
  // so that assertions sample it.
  function automatic logic flushed_within(logic [NUM_THREADS-1:0][7:0] recent, thread_t thread,
                                          int cycles);
    return recent[thread_of(thread)][cycles];
  endfunction

  a_flushed_no_request :
  assert property (@(posedge clk) disable iff (!rst_n) agu_lsu_req.valid |-> !thread_flushed(
      rob_all_flush, agu_lsu_req.thread
  ) && !flushed_within(
      flush_recent, agu_lsu_req.thread, 2
  ));

  a_flushed_no_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_rpl_slot_req |-> agu_rpl_slot_thread == addr_thread && !thread_flushed(
      rob_all_flush, addr_thread
  ) && !flushed_within(
      flush_recent, addr_thread, 3
  ));

  a_flushed_no_store_completion :
  assert property (@(posedge clk) disable iff (!rst_n) agu_rob_sta_cmp.valid |-> !flushed_within(
      flush_recent, agu_rob_sta_cmp.thread, 3
  ));

  a_flushed_no_load_completion :
  assert property (@(posedge clk) disable iff (!rst_n) agu_rob_ld_cmp.valid |-> !flushed_within(
      flush_recent, agu_rob_ld_cmp.thread, result_from_fill ? 3 : 6
  ));

  a_flushed_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) agu_all_wb_r1.valid |-> !flushed_within(
      flush_recent, result_thread, result_from_fill ? 3 : 6
  ));

  // Launch kind and thread of the load bus in the next cycle
  logic    launch_load_q;
  logic    launch_fill_q;
  thread_t launch_thread_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_load_q   <= 1'b0;
      launch_fill_q   <= 1'b0;
      launch_thread_q <= 1'b0;
    end else begin
      launch_load_q   <= load_launch;
      launch_fill_q   <= fill_launch && !load_launch;
      launch_thread_q <= load_launch ? load_a1_thread : thread_of(lsu_agu_fill_notice.thread);
    end
  end

  a_bus_launch :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_all_bus.valid == (launch_load_q || launch_fill_q));

  a_flushed_no_load_launch :
  assert property (@(posedge clk) disable iff (!rst_n) launch_load_q |-> !flushed_within(
      flush_recent, launch_thread_q, 4
  ));

  a_flushed_no_fill_launch :
  assert property (@(posedge clk) disable iff (!rst_n) launch_fill_q |-> !flushed_within(
      flush_recent, launch_thread_q, 1
  ));



  // SHADOW AND SLOT
  a_inherited_shadow_resolved :
  assert property (@(posedge clk) disable iff (!rst_n) ex_live |-> shadow_confirmed(
      ex_shadow, rpl_all_confirm
  ) == '0);




  // LATE KILL
  a_grant_killed_in_select :
  assert property (@(posedge clk) disable iff (!rst_n) prt_agu_sel.valid && br_killed(
      prt_agu_sel.br_mask, rcv_all_kill_mask
  ) |=> !rr_valid);

  // RR takes no flush or cancel of the select cycle
  a_grant_clear_of_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) prt_agu_sel.valid |-> !shadow_hit(
      prt_agu_sel.shadow, rpl_all_cancel
  ));

  a_grant_not_flushed :
  assert property (@(posedge clk) disable iff (!rst_n) prt_agu_sel.valid |-> !thread_flushed(
      rob_all_flush, prt_agu_sel.thread
  ));

  // CORRECTED PATH
  a_grant_after_fix :
  assert property (@(posedge clk) disable iff (!rst_n)
      prt_agu_sel.valid && prt_agu_sel.fix |=> !prt_agu_sel.valid || prt_agu_sel.fix);

  a_rc_only_fix :
  assert property (@(posedge clk) disable iff (!rst_n) rc_valid |-> rc_fix && $past(
      rr_valid && rr_fix
  ));

  a_one_into_ex :
  assert property (@(posedge clk) disable iff (!rst_n) !(rc_valid && rr_valid && !rr_fix));

  // The base gets no fix bit when the scrub wrote its register in the revert cycle or the
  // one before, unless its grant marked the notice of the base as spent. No grant of an
  // entry comes between its grant and its revert, so the last grant of each entry is kept.
  localparam int NumIdx = 1 << ENT_IDX_W;

  logic [NumIdx-1:0] grant_once_q;
  logic addr_base_scrubbed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) grant_once_q <= '0;
    else if (prt_agu_sel.valid) grant_once_q[prt_agu_sel.idx] <= prt_agu_sel.src_scrubbed_once[0];
  end

  assign addr_base_scrubbed =
      ((prf_agu_scrub_notice[0].valid && prf_agu_scrub_notice[0].tag == addr_base_tag) ||
      (prf_agu_scrub_notice[1].valid && prf_agu_scrub_notice[1].tag == addr_base_tag)) &&
      !grant_once_q[agu_prt_revert[1].idx];

  a_revert_once_keeps_fix :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_prt_revert[1].valid && grant_once_q[agu_prt_revert[1].idx] |->
      agu_prt_revert[1].fix == 2'b01);

  a_no_fix_replay :
  assert property (@(posedge clk) disable iff (!rst_n) agu_prt_revert[1].valid |-> !$past(
      ex_fix
  ) && agu_prt_revert[1].fix == (addr_base_scrubbed ? 2'b00 : 2'b01));

  a_no_fix_replay_event :
  assert property (@(posedge clk) disable iff (!rst_n) agu_all_err.valid && agu_all_err.replay |->
      !$past(
      ex_fix
  ) && agu_all_err.kind == ERR_ECC_SINGLE && agu_all_err.single_valid[0]);

  // The base flip that sent an op to the corrected path was named when it was first found.
  a_fix_base_named_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_all_err.valid && agu_all_err.single_valid[0] && $past(
      ex_fix
  ) |-> !$past(
      ex_base_fix
  ));

  a_single_event_names_base :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_all_err.valid && agu_all_err.kind == ERR_ECC_SINGLE |-> agu_all_err.single_valid[0] &&
      agu_all_err.single_tag[0] == agu_all_err.tag);

  a_event_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_all_err.valid |-> !agu_all_err.single_valid[1]);

  a_event_has_record :
  assert property (@(posedge clk) disable iff (!rst_n) agu_all_err.valid |-> addr_valid);


  // A corrected load takes its slot as a load selected one cycle after it.
  a_slot_after_address :
  assert property (@(posedge clk) disable iff (!rst_n) agu_rpl_slot_req |-> $past(
      ex_live && ex_is_load
  ));

  a_plain_slot_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) agu_rpl_slot_req && !$past(
      ex_fix
  ) |-> $past(
      prt_agu_sel.valid && !prt_agu_sel.fix && prt_agu_sel.kind.is_load, 3
  ));

  a_fix_slot_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) agu_rpl_slot_req && $past(
      ex_fix
  ) |-> $past(
      prt_agu_sel.valid && prt_agu_sel.fix && prt_agu_sel.kind.is_load, 4
  ));

  // A load killed in A+1 still takes its slot.
  a_fix_load_takes_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ex_live && ex_fix && ex_is_load |=> agu_rpl_slot_req || thread_flushed(
      rob_all_flush, addr_thread
  ));

  // SQUASHED RECORDS
  // The one base of a record that a cancel squashes is speculative. It is read from the
  // register file when its producer, a missed load or an op squashed by the same cancel,
  // never reached the bypass, and then the word is one that producer has not written yet.
  // The choice of a read in RR shows in the next cycle.
  c_squashed_rr_reads_rf :
  cover property (@(posedge clk) disable iff (!rst_n) rr_valid && !rr_fix && shadow_hit(
      rr_shadow, rpl_all_cancel
  ) ##1 byp_agu_use_rf);

  c_squashed_ex_reads_rf :
  cover property (@(posedge clk) disable iff (!rst_n) ex_valid && !ex_fix && shadow_hit(
      ex_shadow, rpl_all_cancel
  ) && byp_agu_use_rf);

  // ERROR GATES
  // Checked from the port inputs: a plain op reads its flags in EX and its parity in RR,
  // a corrected op its flags in RC and its parity two cycles before EX.
  a_plain_request_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_lsu_req.valid && !ex_fix |->
      !(byp_agu_use_rf && (prf_agu_ecc.single_bit || prf_agu_ecc.double_bit)) &&
      !$past(
      pld_agu_rd_perr
  ));

  a_fix_request_clean :
  assert property (@(posedge clk) disable iff (!rst_n) agu_lsu_req.valid && ex_fix |-> !$past(
      byp_agu_use_rf && prf_agu_ecc.double_bit
  ) && !$past(
      pld_agu_rd_perr, 2
  ));

  a_fix_request_sent :
  assert property (@(posedge clk) disable iff (!rst_n) ex_live && ex_fix && !$past(
      byp_agu_use_rf && prf_agu_ecc.double_bit
  ) && !$past(
      pld_agu_rd_perr, 2
  ) |-> agu_lsu_req.valid);









  a_no_squashed_store_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_rob_sta_cmp.valid |-> addr_live && !thread_flushed(
      rob_all_flush, addr_thread
  ) && !br_killed(
      addr_br_mask, rcv_all_kill_mask
  ));




endmodule

bind rn_agu rn_agu_chk u_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .rob_all_flush       (rob_all_flush),
    .rcv_all_kill_mask   (rcv_all_kill_mask),
    .rpl_all_cancel      (rpl_all_cancel),
    .rpl_all_confirm     (rpl_all_confirm),
    .prt_agu_sel         (prt_agu_sel),
    .pld_agu_rd_perr     (pld_agu_rd_perr),
    .byp_agu_use_rf      (byp_agu_use_rf),
    .prf_agu_ecc         (prf_agu_ecc),
    .agu_lsu_req         (agu_lsu_req),
    .lsu_agu_rsp         (lsu_agu_rsp),
    .agu_rpl_slot_req    (agu_rpl_slot_req),
    .agu_rpl_slot_thread (agu_rpl_slot_thread),
    .agu_rob_sta_cmp     (agu_rob_sta_cmp),
    .agu_prt_revert      (agu_prt_revert),
    .agu_all_err         (agu_all_err),
    .prf_agu_scrub_notice(prf_agu_scrub_notice),
    .addr_base_tag       (addr_q.base_tag),
    .rr_valid            (rr_valid_q),
    .rr_fix              (rr_q.fix),
    .rr_shadow           (rr_q.shadow),
    .rc_valid            (rc_valid_q),
    .rc_fix              (rc_q.fix),
    .ex_valid            (ex_valid_q),
    .ex_live             (ex_live),
    .ex_fix              (ex_issue_q.fix),
    .ex_base_fix         (ex_issue_q.base_fix),
    .ex_is_load          (ex_issue_q.is_load),
    .ex_shadow           (ex_issue_q.shadow),
    .addr_valid          (addr_valid_q),
    .addr_live           (addr_live),
    .addr_br_mask        (addr_q.br_mask),
    .addr_thread         (addr_q.thread),
    .lsu_agu_fill_notice (lsu_agu_fill_notice),
    .agu_all_bus         (agu_all_bus),
    .agu_all_wb_r1       (agu_all_wb_r1),
    .agu_rob_ld_cmp      (agu_rob_ld_cmp),
    .load_launch         (u_load.load_launch),
    .fill_launch         (u_load.fill_launch),
    .load_a1_thread      (u_load.load_a1.thread),
    .result_from_fill    (u_load.result_q.from_fill),
    .result_thread       (u_load.result_q.thread)
);
