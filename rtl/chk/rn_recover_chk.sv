// Assertions on branch kill and clear and on the APB slave.
module rn_recover_chk
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t                  rob_all_flush,
    input br_mask_t                     rcv_all_kill_mask,
    input br_mask_t                     rcv_all_clear_mask,
    input br_resolve_t [NUM_BR_ALU-1:0] rcv_fe_resolve,
    input err_event_t  [ NUM_PARTS-1:0] port_rcv_err,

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
    |rob_all_flush |-> rcv_all_kill_mask == '0 && rcv_all_clear_mask == '0);

  for (genvar b = 0; b < NUM_BR_ALU; b++) begin : g_branch
    a_flush_no_resolve :
    assert property (@(posedge clk) disable iff (!rst_n)
      |rob_all_flush |-> !rcv_fe_resolve[b].valid);

    // A reported resolution shows up in exactly one mask
    a_resolve_masked :
    assert property (@(posedge clk) disable iff (!rst_n)
      rcv_fe_resolve[b].valid |->
        (rcv_fe_resolve[b].mispredict ? rcv_all_kill_mask[rcv_fe_resolve[b].br_tag] :
                                        rcv_all_clear_mask[rcv_fe_resolve[b].br_tag]));
  end

  // ERROR EVENTS
  // A correctable event names the registers it counts, and a parity error names no register
  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_event
    a_single_named :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_rcv_err[p].valid && port_rcv_err[p].kind == ERR_ECC_SINGLE |->
        port_rcv_err[p].single_valid != '0);

    a_parity_no_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_rcv_err[p].valid && port_rcv_err[p].kind == ERR_PARITY |->
        port_rcv_err[p].tag == '0 && port_rcv_err[p].syndrome == '0);

    a_port_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_rcv_err[p].valid |-> port_rcv_err[p].kind inside {ERR_ECC_SINGLE, ERR_ECC_DOUBLE,
                                                              ERR_PARITY});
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
    .port_rcv_err      (port_rcv_err),
    .apb_psel          (apb_psel),
    .apb_penable       (apb_penable),
    .apb_pready        (apb_pready),
    .apb_pslverr       (apb_pslverr)
);
