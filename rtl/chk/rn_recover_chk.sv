// Assertions on branch kill and clear and on the APB slave.
module rn_recover_chk
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                         rob_all_flush,
    input br_mask_t                     rcv_all_kill_mask,
    input br_mask_t                     rcv_all_clear_mask,
    input br_resolve_t [NUM_BR_ALU-1:0] rcv_fe_resolve,

    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pready,
    input logic apb_pslverr
);

  // KILL AND CLEAR
  a_kill_clear_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rcv_all_kill_mask & rcv_all_clear_mask) == '0);

  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    rob_all_flush |-> rcv_all_kill_mask == '0 && rcv_all_clear_mask == '0);

  for (genvar b = 0; b < NUM_BR_ALU; b++) begin : g_branch
    a_flush_no_resolve :
    assert property (@(posedge clk) disable iff (!rst_n)
      rob_all_flush |-> !rcv_fe_resolve[b].valid);

    // A reported resolution shows up in exactly one mask
    a_resolve_masked :
    assert property (@(posedge clk) disable iff (!rst_n)
      rcv_fe_resolve[b].valid |->
        (rcv_fe_resolve[b].mispredict ? rcv_all_kill_mask[rcv_fe_resolve[b].br_tag] :
                                        rcv_all_clear_mask[rcv_fe_resolve[b].br_tag]));
  end

  // APB
  a_no_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 apb_pready);

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_psel && apb_penable);

endmodule

bind rn_recover rn_recover_chk u_recover_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .rob_all_flush     (rob_all_flush),
    .rcv_all_kill_mask (rcv_all_kill_mask),
    .rcv_all_clear_mask(rcv_all_clear_mask),
    .rcv_fe_resolve    (rcv_fe_resolve),
    .apb_psel          (apb_psel),
    .apb_penable       (apb_penable),
    .apb_pready        (apb_pready),
    .apb_pslverr       (apb_pslverr)
);
