// Assertions on one ALU port.
module rn_alu_chk
  import rn_pkg::*;
#(
    parameter logic HAS_BRANCH = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input br_mask_t rcv_all_kill_mask,
    input br_mask_t rcv_all_clear_mask,
    input shadow_t  rpl_all_cancel,
    input shadow_t  rpl_all_confirm,

    input sel_t               prt_alu_sel,
    input rd_req_t      [1:0] alu_prf_rd_req,
    input logic         [1:0] alu_byp_fix,
    input wb_t                alu_all_wb_r1,
    input cmp_t               alu_rob_cmp,
    input br_result_t         alu_rcv_result,
    input ent_release_t [1:0] alu_prt_release,
    input ent_revert_t  [1:0] alu_prt_revert,
    input err_event_t         alu_all_err,

    input logic ex_from_rr,
    input logic ex_from_rc,
    input logic rc_valid_q,
    input logic ex_live,
    input logic ex_fix,
    input logic ex_br_owner,
    input logic ex_perr,
    input logic [1:0] ex_double
);

  // GRANT TRACKING
  // Each grant is followed on its own, RR, RC for a corrected grant, EX and
  // R1, with every kill, clear, cancel, confirm and flush applied, to know
  // whether it must reach R1.
  typedef struct packed {
    logic       valid;
    logic       fix;
    logic [1:0] src_fix;
    thread_t    thread;
    br_mask_t   mask;
    shadow_t    shadow;
  } track_t;

  track_t track_rr_q;
  track_t track_rc_q;
  track_t track_ex_q;
  track_t track_r1_q;
  track_t track_rr_in;
  track_t track_rc_in;
  track_t track_ex_in;
  logic   r1_live;

  function automatic logic track_dies(track_t rec);
    return thread_flushed(rob_all_flush, rec.thread) || (|(rec.mask & rcv_all_kill_mask)) || (|(rec.shadow & rpl_all_cancel));
  endfunction

  function automatic track_t track_next(track_t rec);
    track_t next;
    next        = rec;
    next.valid  = rec.valid && !track_dies(rec);
    next.mask   = rec.mask & ~rcv_all_clear_mask;
    next.shadow = rec.shadow & ~rpl_all_confirm;
    return next;
  endfunction

  always_comb begin
    track_rr_in = '{
        valid: prt_alu_sel.valid,
        fix: prt_alu_sel.fix,
        src_fix: prt_alu_sel.fix ? prt_alu_sel.src_fix : 2'b00,
        thread: thread_of(prt_alu_sel.thread),
        mask: prt_alu_sel.br_mask,
        shadow: prt_alu_sel.shadow
    };
    track_rc_in = track_rr_q;
    track_rc_in.valid = track_rr_q.valid && track_rr_q.fix;
    track_ex_in = track_rc_q.valid ? track_rc_q : track_rr_q;
    track_ex_in.valid = track_rc_q.valid || (track_rr_q.valid && !track_rr_q.fix);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_rr_q <= '0;
      track_rc_q <= '0;
      track_ex_q <= '0;
      track_r1_q <= '0;
    end else begin
      track_rr_q <= track_next(track_rr_in);
      track_rc_q <= track_next(track_rc_in);
      track_ex_q <= track_next(track_ex_in);
      track_r1_q <= track_next(track_ex_q);
    end
  end

  assign r1_live = track_r1_q.valid && !track_dies(track_r1_q);

  // ONE COMPLETION PER GRANT
  a_grant_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
    r1_live |-> (alu_rob_cmp.valid || alu_prt_revert[0].valid));

  a_no_completion_without_grant :
  assert property (@(posedge clk) disable iff (!rst_n) alu_rob_cmp.valid |-> r1_live);

  a_complete_or_revert :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(alu_rob_cmp.valid && alu_prt_revert[0].valid));

  a_revert_has_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prt_revert[0].valid |-> track_r1_q.valid);

  a_revert_after_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prt_revert[0].valid |-> alu_all_err.valid && alu_all_err.replay);

  // ERROR EVENTS
  // A replay is a single-bit error alone, and it reverts the op unless the
  // op is killed or flushed.
  a_replay_is_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_all_err.valid && alu_all_err.replay |->
      alu_all_err.kind == ERR_ECC_SINGLE && alu_all_err.single_valid != 2'b00);

  a_replay_reverts :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_all_err.valid && alu_all_err.replay && !thread_flushed(rob_all_flush, track_r1_q.thread) &&
      !(|(track_r1_q.mask & rcv_all_kill_mask)) |-> alu_prt_revert[0].valid);

  a_single_kind_names :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_all_err.valid && alu_all_err.kind == ERR_ECC_SINGLE |-> alu_all_err.single_valid != 2'b00);

  a_parity_logs_no_register :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_all_err.valid && alu_all_err.kind == ERR_PARITY |->
      alu_all_err.tag == '0 && alu_all_err.syndrome == '0);

  a_event_has_grant :
  assert property (@(posedge clk) disable iff (!rst_n) alu_all_err.valid |-> track_r1_q.valid);

  // CORRECTED PATH
  // RC holds only corrected grants, and EX takes at most one op per cycle.
  a_rc_only_fix :
  assert property (@(posedge clk) disable iff (!rst_n) rc_valid_q |-> track_rc_q.valid);

  a_fix_takes_rc :
  assert property (@(posedge clk) disable iff (!rst_n) track_rc_q.valid |-> rc_valid_q);

  a_one_into_ex :
  assert property (@(posedge clk) disable iff (!rst_n) !(ex_from_rr && ex_from_rc));

  a_bypass_told_fix :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prf_rd_req[0].valid |-> alu_byp_fix == {2{track_rr_q.fix}});

  // A corrected op neither reverts nor reports a single-bit error.
  a_fix_no_revert :
  assert property (@(posedge clk) disable iff (!rst_n) alu_prt_revert[0].valid |-> !track_r1_q.fix);

  // A flip that sent the op to the corrected path is not named again.
  a_fix_no_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_all_err.valid && track_r1_q.fix |-> !alu_all_err.replay &&
      (alu_all_err.single_valid & track_r1_q.src_fix) == 2'b00);

  a_revert_names_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prt_revert[0].valid |-> alu_prt_revert[0].fix != 2'b00);

  // RELEASE AND WRITE FOLLOW COMPLETION
  a_release_with_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prt_release[0].valid == alu_rob_cmp.valid);

  // A write goes with a completion, except that an op killed or flushed in
  // R1 still writes. No op writes after the cycle it is removed in.
  a_write_with_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_rob_cmp.valid && alu_rob_cmp.dest_tag != '0 |->
      alu_all_wb_r1.valid && alu_all_wb_r1.tag == alu_rob_cmp.dest_tag);

  a_write_has_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_all_wb_r1.valid |-> track_r1_q.valid && !(|(track_r1_q.shadow & rpl_all_cancel)) &&
      alu_all_wb_r1.tag != '0 && !alu_prt_revert[0].valid);

  a_channel_one_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !alu_prt_release[1].valid && !alu_prt_revert[1].valid);

  a_mcheck_writes_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_rob_cmp.valid && alu_rob_cmp.mcheck |-> alu_rob_cmp.data == '0);

  // BRANCH RESULTS
  if (!HAS_BRANCH) begin : g_no_branch
    a_branch_only_on_branch_alu :
    assert property (@(posedge clk) disable iff (!rst_n) !alu_rcv_result.valid);
  end else begin : g_branch
    // A corrected branch resolves unless it saw a double-bit or parity error.
    a_fix_resolves_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
      ex_live && ex_fix && ex_br_owner |=> alu_rcv_result.valid == !$past(
        ex_perr || (|ex_double)
    ));
  end

  a_branch_has_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_rcv_result.valid |-> track_r1_q.valid &&
      (!alu_all_err.valid || alu_all_err.kind == ERR_ECC_SINGLE && !alu_all_err.replay));

  // KNOWN CONTROL
  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        alu_rob_cmp.valid,
        alu_all_wb_r1.valid,
        alu_rcv_result.valid,
        alu_all_err.valid,
        alu_prt_release[0].valid,
        alu_prt_revert[0].valid,
        alu_byp_fix
      }
  ));

endmodule

bind rn_alu rn_alu_chk #(
    .HAS_BRANCH(HAS_BRANCH)
) u_alu_chk (
    .*,
    .ex_fix     (ex_ctl_q.fix),
    .ex_br_owner(ex_q.payload.br_owner),
    .ex_perr    (ex_q.perr),
    .ex_double  (ex_q.double_bit)
);
