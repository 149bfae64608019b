// Assertions on the multiplier, divider, broadcast and write of the MDU port.
module rn_mdu_exec_chk
  import rn_pkg::*;
  import rn_mdu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input br_mask_t    rcv_all_kill_mask,

    input mdu_ex_t            iss_exe_op_ex,
    input logic         [2:0] mul_valid_q,
    input thread_t      [2:0] mul_thread,
    input logic               div_busy,
    input logic               div_launch,
    input logic               div_last,
    input thread_t            div_thread,
    input logic               r1_valid_q,
    input logic               r1_killed,
    input thread_t            r1_thread,
    input bus_t               mdu_all_bus,
    input tag_valid_t         mdu_all_wb_ex,
    input wb_t                mdu_all_wb_r1,
    input wb_t                mdu_all_wb_r2,
    input cmp_t               mdu_rob_cmp,
    input ent_release_t [1:0] mdu_prt_release
);

  logic quiet;

  assign quiet = (rob_all_flush == '0) && (rcv_all_kill_mask == '0);

  // FLUSHED THREAD
  // Thread of the tag on the bus, launched in the cycle before
  thread_t bus_thread_q;
  thread_t wb_ex_thread;

  always_ff @(posedge clk) begin
    bus_thread_q <= mul_valid_q[0] ? mul_thread[0] : div_thread;
  end

  assign wb_ex_thread = mul_valid_q[2] ? mul_thread[2] : div_thread;

  // Every record of a flushed thread is gone after the cycle of the flush,
  // until an op of that thread reaches EX again.
  for (genvar thread = 0; thread < NUM_THREADS; thread++) begin : g_thread
    logic gone_q;  // flushed, and no op of this thread in EX since

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) gone_q <= 1'b0;
      else if (rob_all_flush[thread]) gone_q <= 1'b1;
      else if (iss_exe_op_ex.valid && iss_exe_op_ex.thread == thread_t'(thread)) gone_q <= 1'b0;
    end

    a_flushed_no_record :
    assert property (@(posedge clk) disable iff (!rst_n)
      gone_q |-> !(mul_valid_q[0] && mul_thread[0] == thread_t'(thread)) &&
          !(mul_valid_q[1] && mul_thread[1] == thread_t'(thread)) &&
          !(mul_valid_q[2] && mul_thread[2] == thread_t'(thread)) &&
          !(div_busy && div_thread == thread_t'(thread)) &&
          !(r1_valid_q && r1_thread == thread_t'(thread)));

    a_flushed_no_output :
    assert property (@(posedge clk) disable iff (!rst_n)
      gone_q |-> !(mdu_rob_cmp.valid && mdu_rob_cmp.thread == thread_t'(thread)) &&
          !(mdu_all_wb_r1.valid && r1_thread == thread_t'(thread)));

    a_flushed_no_broadcast :
    assert property (@(posedge clk) disable iff (!rst_n)
      gone_q |-> !(mdu_all_bus.valid && bus_thread_q == thread_t'(thread)) &&
          !(mdu_all_wb_ex.valid && wb_ex_thread == thread_t'(thread)));
  end

  // KILL AND FLUSH INSIDE THEIR CYCLE
  // Both clear valid bits and completions and leave the register-file write alone.
  a_killed_r1_still_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    r1_valid_q && (mdu_all_wb_r1.tag != '0) |-> mdu_all_wb_r1.valid);

  a_killed_r1_no_completion :
  assert property (@(posedge clk) disable iff (!rst_n) r1_killed |-> !mdu_rob_cmp.valid);

  a_killed_r1_no_later_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    r1_valid_q && r1_killed |=> !mdu_all_wb_r2.valid);

  a_killed_ex_no_launch :
  assert property (@(posedge clk) disable iff (!rst_n)
    iss_exe_op_ex.valid && iss_exe_op_ex.killed |=> !mul_valid_q[0]);

  // ONE WRITER PER R1 SLOT
  a_single_r1_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(mul_valid_q[2] && div_last));

  // DIVIDER TIMING
  // A launch needs a divide that entered the divider in an earlier cycle,
  // which puts it no earlier than S+3.
  a_divide_launch_late :
  assert property (@(posedge clk) disable iff (!rst_n) div_launch |-> div_busy);

  a_divide_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) iss_exe_op_ex.div_start |-> !div_busy);

  // BROADCAST AHEAD OF THE WRITE
  a_write_follows_bus :
  assert property (@(posedge clk) disable iff (!rst_n) mdu_all_wb_r1.valid |-> $past(
      mdu_all_bus.valid, 2
  ) && ($past(
      mdu_all_bus.tag, 2
  ) == mdu_all_wb_r1.tag));

  a_bus_reaches_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mdu_all_bus.valid && quiet) ##1 quiet ##1 quiet |->
        mdu_all_wb_r1.valid && (mdu_all_wb_r1.tag == $past(
      mdu_all_bus.tag, 2
  )));

  a_wb_ex_before_write :
  assert property (@(posedge clk) disable iff (!rst_n) mdu_all_wb_r1.valid |-> $past(
      mdu_all_wb_ex.valid
  ) && ($past(
      mdu_all_wb_ex.tag
  ) == mdu_all_wb_r1.tag));

  a_bus_shadow_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    mdu_all_bus.valid |-> mdu_all_bus.shadow == '0);

  // COMPLETION
  a_release_with_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
    mdu_prt_release[0].valid == mdu_rob_cmp.valid);

  a_release_channel_one_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !mdu_prt_release[1].valid);

  a_mcheck_writes_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    mdu_rob_cmp.valid && mdu_rob_cmp.mcheck |-> mdu_rob_cmp.data == '0);

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {mdu_rob_cmp.valid, mdu_all_wb_r1.valid, mdu_all_bus.valid, mdu_all_wb_ex.valid}
  ));

endmodule

bind rn_mdu_exec rn_mdu_exec_chk u_mdu_exec_chk (
    .*,
    .mul_thread({mul_q[2].thread, mul_q[1].thread, mul_q[0].thread}),
    .r1_thread (r1_q.thread)
);
