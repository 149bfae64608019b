// Assertions on one ALU port.
module rn_alu_chk
  import rn_pkg::*;
#(
    parameter logic HAS_BRANCH = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic     rob_all_flush,
    input br_mask_t rcv_all_kill_mask,
    input br_mask_t rcv_all_clear_mask,
    input shadow_t  rpl_all_cancel,
    input shadow_t  rpl_all_confirm,

    input sel_t               prt_alu_sel,
    input wb_t                alu_all_wb_r1,
    input cmp_t               alu_rob_cmp,
    input br_result_t         alu_rcv_result,
    input ent_release_t [1:0] alu_prt_release,
    input ent_revert_t  [1:0] alu_prt_revert,
    input err_event_t         alu_all_err
);

  localparam int Depth = 3;  // SC to R1

  // GRANT TRACKING
  // Each grant is followed on its own, with every kill, clear, cancel,
  // confirm and flush applied, to know whether it must reach R1.
  logic     [Depth-1:0] track_valid_q;
  br_mask_t [Depth-1:0] track_mask_q;
  shadow_t  [Depth-1:0] track_shadow_q;
  logic     [Depth-1:0] track_live;
  logic                 r1_live;

  for (genvar stage = 0; stage < Depth; stage++) begin : g_track
    logic     in_valid;
    br_mask_t in_mask;
    shadow_t  in_shadow;

    if (stage == 0) begin : g_first
      assign in_valid  = prt_alu_sel.valid;
      assign in_mask   = prt_alu_sel.br_mask;
      assign in_shadow = prt_alu_sel.shadow;
    end else begin : g_next
      assign in_valid  = track_valid_q[stage-1];
      assign in_mask   = track_mask_q[stage-1];
      assign in_shadow = track_shadow_q[stage-1];
    end

    assign track_live[stage] = in_valid && !rob_all_flush && !(|(in_mask & rcv_all_kill_mask)) &&
        !(|(in_shadow & rpl_all_cancel));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) track_valid_q[stage] <= 1'b0;
      else track_valid_q[stage] <= track_live[stage];
    end

    always_ff @(posedge clk) begin
      track_mask_q[stage]   <= in_mask & ~rcv_all_clear_mask;
      track_shadow_q[stage] <= in_shadow & ~rpl_all_confirm;
    end
  end

  assign r1_live = track_valid_q[Depth-1] && !rob_all_flush &&
      !(|(track_mask_q[Depth-1] & rcv_all_kill_mask)) &&
      !(|(track_shadow_q[Depth-1] & rpl_all_cancel));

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
    alu_prt_revert[0].valid |-> track_valid_q[Depth-1]);

  a_revert_after_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prt_revert[0].valid |-> alu_all_err.valid && alu_all_err.kind == ERR_ECC_SINGLE);

  // RELEASE AND WRITE FOLLOW COMPLETION
  a_release_with_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_prt_release[0].valid == alu_rob_cmp.valid);

  a_write_with_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_all_wb_r1.valid |-> alu_rob_cmp.valid && alu_all_wb_r1.tag == alu_rob_cmp.dest_tag &&
        alu_all_wb_r1.tag != '0);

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
  end

  a_branch_has_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_rcv_result.valid |-> track_valid_q[Depth-1] && !alu_all_err.valid);

  // KNOWN CONTROL
  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        alu_rob_cmp.valid,
        alu_all_wb_r1.valid,
        alu_rcv_result.valid,
        alu_all_err.valid,
        alu_prt_release[0].valid,
        alu_prt_revert[0].valid
      }
  ));

endmodule

bind rn_alu rn_alu_chk #(.HAS_BRANCH(HAS_BRANCH)) u_alu_chk (.*);
