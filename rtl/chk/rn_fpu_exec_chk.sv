// Assertions on the execute units, divider, broadcast, writes and completion of the FP port.
module rn_fpu_exec_chk
  import rn_pkg::*;
  import rn_fpu_pkg::*;
#(
    parameter int PIPE_STAGES = FP_EX_STAGES - 1
) (
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input br_mask_t    rcv_all_kill_mask,

    input fpu_ex_t                        iss_exe_op_ex,
    input logic         [PIPE_STAGES-1:0] pipe_valid_q,
    input logic         [PIPE_STAGES-1:0] pipe_live,
    input fpu_pipe_t    [PIPE_STAGES-1:0] pipe_q,
    input logic                           div_busy,
    input logic                           div_launch,
    input logic                           div_last,
    input logic                           div_dead,
    input ent_idx_t                       div_idx,
    input thread_t                        div_thread,
    input logic                           r1_valid_q,
    input logic                           r1_killed,
    input logic                           r1_flushed,
    input ent_idx_t                       r1_idx,
    input logic                           r1_mcheck,
    input thread_t                        r1_thread,
    input bus_t                           fpu_all_bus,
    input tag_valid_t                     fpu_all_wb_ex,
    input wb_t                            fpu_all_wb_r1,
    input wb_t                            fpu_all_wb_r2,
    input cmp_t                           fpu_rob_cmp,
    input ent_release_t [            1:0] fpu_prt_release
);

  localparam int LastStage = PIPE_STAGES - 1;
  localparam int NumIdx = 1 << ENT_IDX_W;

  logic quiet;

  assign quiet = (rob_all_flush == '0) && (rcv_all_kill_mask == '0);

  // FLUSHED THREAD
  thread_t bus_thread_q;
  thread_t wb_ex_thread;

  always_ff @(posedge clk) begin
    bus_thread_q <= pipe_valid_q[FP_BCAST_OFS-3] ? pipe_q[FP_BCAST_OFS-3].thread : div_thread;
  end

  assign wb_ex_thread = pipe_valid_q[LastStage] ? pipe_q[LastStage].thread : div_thread;

  for (genvar thread = 0; thread < NUM_THREADS; thread++) begin : g_thread
    logic gone_q;  // flushed, and no op of this thread in EX1 since
    logic pipe_of_thread;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) gone_q <= 1'b0;
      else if (rob_all_flush[thread]) gone_q <= 1'b1;
      else if (iss_exe_op_ex.valid && iss_exe_op_ex.thread == thread_t'(thread)) gone_q <= 1'b0;
    end

    always_comb begin
      pipe_of_thread = 1'b0;
      for (int stage = 0; stage < PIPE_STAGES; stage++) begin
        pipe_of_thread |= pipe_valid_q[stage] && (pipe_q[stage].thread == thread_t'(thread));
      end
    end

    a_flushed_no_record :
    assert property (@(posedge clk) disable iff (!rst_n)
      gone_q |-> !pipe_of_thread && !(div_busy && div_thread == thread_t'(thread)) &&
          !(r1_valid_q && r1_thread == thread_t'(thread)));

    a_flushed_no_output :
    assert property (@(posedge clk) disable iff (!rst_n)
      gone_q |-> !(fpu_rob_cmp.valid && fpu_rob_cmp.thread == thread_t'(thread)) &&
          !(fpu_all_wb_r1.valid && r1_thread == thread_t'(thread)));

    a_flushed_no_broadcast :
    assert property (@(posedge clk) disable iff (!rst_n)
      gone_q |-> !(fpu_all_bus.valid && bus_thread_q == thread_t'(thread)) &&
          !(fpu_all_wb_ex.valid && wb_ex_thread == thread_t'(thread)));
  end

  // KILL AND FLUSH INSIDE THEIR CYCLE
  a_killed_r1_still_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    r1_valid_q && (fpu_all_wb_r1.tag != '0) |-> fpu_all_wb_r1.valid);

  a_killed_r1_no_completion :
  assert property (@(posedge clk) disable iff (!rst_n) r1_killed |-> !fpu_rob_cmp.valid);

  a_killed_r1_no_later_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    r1_valid_q && r1_killed |=> !fpu_all_wb_r2.valid);

  a_killed_ex_no_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    iss_exe_op_ex.valid && iss_exe_op_ex.killed |=> !pipe_valid_q[0]);

  // ONE WRITER PER R1 SLOT
  // The FP and integer write ports take the one R1 record by its class, so
  // one writer per cycle holds for both.
  a_single_r1_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(pipe_valid_q[LastStage] && div_last));

  // DIVIDER TIMING
  a_divide_launch_late :
  assert property (@(posedge clk) disable iff (!rst_n) div_launch |-> div_busy);

  a_divide_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) iss_exe_op_ex.div_start |-> !div_busy);

  // BROADCAST AHEAD OF THE WRITE, ON EITHER WRITE PORT
  a_write_follows_bus :
  assert property (@(posedge clk) disable iff (!rst_n) fpu_all_wb_r1.valid |-> $past(
      fpu_all_bus.valid, 2
  ) && ($past(
      fpu_all_bus.tag, 2
  ) == fpu_all_wb_r1.tag));

  a_bus_reaches_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fpu_all_bus.valid && quiet) ##1 quiet ##1 quiet |->
        fpu_all_wb_r1.valid && (fpu_all_wb_r1.tag == $past(
      fpu_all_bus.tag, 2
  )));

  a_wb_ex_before_write :
  assert property (@(posedge clk) disable iff (!rst_n) fpu_all_wb_r1.valid |-> $past(
      fpu_all_wb_ex.valid
  ) && ($past(
      fpu_all_wb_ex.tag
  ) == fpu_all_wb_r1.tag));

  a_bus_shadow_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpu_all_bus.valid |-> fpu_all_bus.shadow == '0);

  c_integer_write :
  cover property (@(posedge clk) disable iff (!rst_n) fpu_all_wb_r1.valid && !tag_is_fp(
      fpu_all_wb_r1.tag
  ));

  c_fp_write :
  cover property (@(posedge clk) disable iff (!rst_n) fpu_all_wb_r1.valid && tag_is_fp(
      fpu_all_wb_r1.tag
  ));

  c_int_after_fp :
  cover property (@(posedge clk) disable iff (!rst_n) fpu_all_wb_r1.valid && tag_is_fp(
      fpu_all_wb_r1.tag
  ) ##1 fpu_all_wb_r1.valid && !tag_is_fp(
      fpu_all_wb_r1.tag
  ));

  // ONE COMPLETION PER OP
  // An op is in flight from its start in EX1 until it completes or dies, and
  // an entry has at most one op in flight. Every completion ends one.
  logic [NumIdx-1:0] in_flight_q;
  logic [NumIdx-1:0] in_flight_d;
  logic              start_while_in_flight;

  always_comb begin
    in_flight_d = in_flight_q;
    for (int stage = 0; stage < PIPE_STAGES; stage++) begin
      if (pipe_valid_q[stage] && !pipe_live[stage]) in_flight_d[pipe_q[stage].idx] = 1'b0;
    end
    if (div_busy && div_dead) in_flight_d[div_idx] = 1'b0;
    if (r1_valid_q) in_flight_d[r1_idx] = 1'b0;
    start_while_in_flight = 1'b0;
    if (iss_exe_op_ex.pipe_start || (iss_exe_op_ex.div_start && !iss_exe_op_ex.killed)) begin
      start_while_in_flight = in_flight_d[iss_exe_op_ex.idx];
      in_flight_d[iss_exe_op_ex.idx] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_flight_q <= '0;
    else in_flight_q <= in_flight_d;
  end

  a_start_once :
  assert property (@(posedge clk) disable iff (!rst_n) !start_while_in_flight);

  a_complete_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) fpu_rob_cmp.valid |-> in_flight_q[r1_idx]);

  // COMPLETION AND FLAGS
  a_release_with_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpu_prt_release[0].valid == fpu_rob_cmp.valid);

  a_release_channel_one_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !fpu_prt_release[1].valid);

  a_flags_live_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpu_rob_cmp.fflags != '0 |-> fpu_rob_cmp.valid && !fpu_rob_cmp.mcheck);

  a_no_flags_dead :
  assert property (@(posedge clk) disable iff (!rst_n)
    r1_valid_q && (r1_killed || r1_flushed) |-> fpu_rob_cmp.fflags == '0);

  a_mcheck_writes_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpu_rob_cmp.valid && fpu_rob_cmp.mcheck |-> fpu_rob_cmp.data == '0 &&
        fpu_rob_cmp.fflags == '0);

  a_mcheck_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpu_rob_cmp.valid |-> fpu_rob_cmp.mcheck == r1_mcheck);

  a_completion_data_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpu_rob_cmp.valid && (fpu_rob_cmp.dest_tag != '0) |-> fpu_all_wb_r1.valid &&
        (fpu_all_wb_r1.tag == fpu_rob_cmp.dest_tag) && (fpu_all_wb_r1.data == fpu_rob_cmp.data));

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {fpu_rob_cmp.valid, fpu_all_wb_r1.valid, fpu_all_bus.valid, fpu_all_wb_ex.valid}
  ));

endmodule

bind rn_fpu_exec rn_fpu_exec_chk u_fpu_exec_chk (
    .*,
    .div_idx  (div_idx),
    .r1_idx   (r1_q.idx),
    .r1_mcheck(r1_q.mcheck),
    .r1_thread(r1_q.thread)
);
