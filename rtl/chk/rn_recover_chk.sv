// Assertions on branch kill and clear and on the APB slave.
module rn_recover_chk
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t                   rob_all_flush,
    input br_result_t  [ NUM_BR_ALU-1:0] alu_rcv_result,
    input shadow_t                       rpl_all_cancel,
    input br_mask_t                      rcv_all_kill_mask,
    input br_mask_t                      rcv_all_clear_mask,
    input br_mask_t    [NUM_THREADS-1:0] rcv_fls_kill_mask,
    input br_mask_t    [NUM_THREADS-1:0] rcv_fls_clear_mask,
    input br_resolve_t [ NUM_BR_ALU-1:0] rcv_fe_resolve,
    input err_event_t  [  NUM_PARTS-1:0] port_rcv_err,

    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pready,
    input logic apb_pslverr
);

  // KILL AND CLEAR
  br_mask_t any_kill;
  br_mask_t any_clear;

  always_comb begin
    any_kill  = '0;
    any_clear = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      any_kill  = any_kill | rcv_fls_kill_mask[t];
      any_clear = any_clear | rcv_fls_clear_mask[t];
    end
  end

  a_kill_clear_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rcv_all_kill_mask & rcv_all_clear_mask) == '0);

  a_masks_or :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcv_all_kill_mask == any_kill && rcv_all_clear_mask == any_clear);

  // Rename keeps the tags unique across threads, so one bit belongs to one thread
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    for (genvar u = t + 1; u < NUM_THREADS; u++) begin : g_other
      a_threads_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
        ((rcv_fls_kill_mask[t] | rcv_fls_clear_mask[t]) &
         (rcv_fls_kill_mask[u] | rcv_fls_clear_mask[u])) == '0);
    end

    // A flushed thread's last branch in EX is cleared in f+1, so none of its bits follow in
    // f+1 or f+2.
    a_flushed_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
      rob_all_flush[t] |-> rcv_fls_kill_mask[t] == '0 && rcv_fls_clear_mask[t] == '0);

    a_flushed_quiet_next :
    assert property (@(posedge clk) disable iff (!rst_n)
      rob_all_flush[t] |=> rcv_fls_kill_mask[t] == '0 && rcv_fls_clear_mask[t] == '0);
  end

  // RESOLUTIONS
  thread_t [NUM_BR_ALU-1:0] result_thread;
  logic    [NUM_BR_ALU-1:0] result_live;
  logic    [NUM_BR_ALU-1:0] resolve_flushed;
  logic    [NUM_BR_ALU-1:0] resolve_in_mask;

  always_comb begin
    for (int b = 0; b < NUM_BR_ALU; b++) begin
      thread_t thread;
      result_thread[b] = thread_of(alu_rcv_result[b].thread);
      result_live[b] = alu_rcv_result[b].valid && !thread_flushed(rob_all_flush, result_thread[b])
          && !shadow_hit(alu_rcv_result[b].shadow, rpl_all_cancel);
      thread = thread_of(rcv_fe_resolve[b].thread);
      resolve_flushed[b] = thread_flushed(rob_all_flush, thread);
      resolve_in_mask[b] = rcv_fe_resolve[b].mispredict ?
          rcv_fls_kill_mask[thread][rcv_fe_resolve[b].br_tag] :
          rcv_fls_clear_mask[thread][rcv_fe_resolve[b].br_tag];
    end
  end

  for (genvar b = 0; b < NUM_BR_ALU; b++) begin : g_branch
    localparam int Other = NUM_BR_ALU - 1 - b;

    a_flush_no_resolve :
    assert property (@(posedge clk) disable iff (!rst_n)
      rcv_fe_resolve[b].valid |-> !resolve_flushed[b]);

    // A reported resolution shows up in exactly one mask, its own thread's
    a_resolve_masked :
    assert property (@(posedge clk) disable iff (!rst_n)
      rcv_fe_resolve[b].valid |-> resolve_in_mask[b]);

    a_resolve_thread :
    assert property (@(posedge clk) disable iff (!rst_n)
      rcv_fe_resolve[b].valid |-> rcv_fe_resolve[b].thread == result_thread[b]);

    // The other thread's mispredict never drops a live resolution
    a_other_thread_reported :
    assert property (@(posedge clk) disable iff (!rst_n)
      result_live[b] && alu_rcv_result[Other].valid &&
        result_thread[b] != result_thread[Other] |-> rcv_fe_resolve[b].valid);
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
    .alu_rcv_result    (alu_rcv_result),
    .rpl_all_cancel    (rpl_all_cancel),
    .rcv_all_kill_mask (rcv_all_kill_mask),
    .rcv_all_clear_mask(rcv_all_clear_mask),
    .rcv_fls_kill_mask (rcv_fls_kill_mask),
    .rcv_fls_clear_mask(rcv_fls_clear_mask),
    .rcv_fe_resolve    (rcv_fe_resolve),
    .port_rcv_err      (port_rcv_err),
    .apb_psel          (apb_psel),
    .apb_penable       (apb_penable),
    .apb_pready        (apb_pready),
    .apb_pslverr       (apb_pslverr)
);
