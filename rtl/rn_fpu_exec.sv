// FP port execute units and divider, with broadcast, write and completion.
module rn_fpu_exec
  import rn_pkg::*;
  import rn_fpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input br_mask_t    rcv_all_kill_mask,
    input br_mask_t    rcv_all_clear_mask,

    input fpu_ex_t iss_exe_op_ex,

    input  logic        [WBS_SLOTS-1:0] wbs_fpu_slot_busy,
    output slot_claim_t                 fpu_wbs_div_claim,
    input  logic                        fpu_exe_slot_taken,  // a corrected op takes the claim
    output slot_claim_t                 exe_fpu_slot_held,
    output logic                        exe_fpu_div_busy,
    output logic        [WBS_SLOTS-1:0] exe_fpu_slot_free,

    output bus_t fpu_all_bus,
    output bus_t [NUM_BUS_COPIES-1:1] fpu_all_bus_copy,  // copies of the bus for other loads
    output tag_valid_t fpu_all_wb_ex,
    output wb_t fpu_all_wb_r1,
    output wb_t fpu_all_wb_r2,
    output cmp_t fpu_rob_cmp,
    output ent_release_t [1:0] fpu_prt_release
);

  localparam int PipeStages = FP_EX_STAGES - 1;  // EX2 to the last EX stage
  localparam int LastStage = PipeStages - 1;
  localparam int BcastStage = FP_BCAST_OFS - 3;  // pipe index of the broadcast stage, EX2 is 0
  localparam int ExSlotOfs = FP_SLOT_OFS - 2;

  if (BcastStage < 0 || BcastStage > LastStage) begin : g_bcast_check
    $error("rn_fpu_exec: the broadcast must fall in EX2 or later");
  end

  // R1 RECORD
  typedef struct packed {
    ent_idx_t   idx;
    preg_t      dest_tag;
    rob_idx_t   rob_idx;
    logic       part;
    thread_t    thread;
    br_mask_t   br_mask;
    logic       mcheck;
    fp_result_t result;
  } r1_rec_t;

  fpu_ex_t                          ex_op;
  logic                             pipe_take;
  logic                             div_take;

  logic        [    PipeStages-1:0] pipe_valid_q;
  fpu_pipe_t   [    PipeStages-1:0] pipe_q;
  logic        [    PipeStages-1:0] pipe_run;
  logic        [    PipeStages-1:0] pipe_live;
  fpu_pipe_t                        pipe_ex1;
  fp_result_t                       fma_result;
  fp_result_t                       short_result;
  fp_result_t                       cvt_result;
  fp_result_t                       r1_result;

  logic                             div_busy;
  logic                             div_launch;
  logic                             div_dead;
  logic                             div_launch_live;
  logic                             div_last_live;
  slot_claim_t                      div_slot_held;
  slot_claim_t                      div_slot_free;
  logic                             div_last;
  preg_t                            div_dest_tag;
  rob_idx_t                         div_rob_idx;
  ent_idx_t                         div_idx;
  logic                             div_part;
  thread_t                          div_thread;
  logic                             div_flushed;
  br_mask_t                         div_br_mask;
  logic                             div_mcheck;
  fp_result_t                       div_result;

  // One copy of the bus per partition, one for dispatch and one for rn_regstat
  (* keep *)logic        [NUM_BUS_COPIES-1:0] bus_valid_q;
  (* keep *)preg_t       [NUM_BUS_COPIES-1:0] bus_tag_q;
  logic                             bus_load;
  logic                             bus_tag_load;
  preg_t                            bus_tag_d;

  logic                             r1_valid_q;
  r1_rec_t                          r1_q;
  logic                             r1_load;
  logic                             r1_take;
  logic                             r1_write;
  logic                             r1_killed;
  logic                             r1_flushed;
  r1_rec_t                          r1_d;
  logic                             r1_complete;

  logic                             r2_valid_q;
  preg_t                            r2_tag_q;
  xdata_t                           r2_data_q;

  logic        [     WBS_SLOTS-1:0] slot_free;

  // EX1
  assign ex_op = iss_exe_op_ex;
  assign pipe_take = ex_op.valid && !ex_op.is_div;
  assign div_take = ex_op.valid && ex_op.is_div;

  // PIPELINED UNITS
  rn_fma u_fma (
      .clk        (clk),
      .rst_n      (rst_n),
      .ex1_valid  (pipe_take && (ex_op.unit == FPU_FMA)),
      .ex1_op     (ex_op.op),
      .ex1_operand(ex_op.operand),
      .ex4_result (fma_result)
  );

  rn_fp_short u_short (
      .clk        (clk),
      .rst_n      (rst_n),
      .ex1_valid  (pipe_take && (ex_op.unit == FPU_SHORT)),
      .ex1_op     (ex_op.op),
      .ex1_operand(ex_op.operand[1:0]),
      .ex4_result (short_result)
  );

  rn_fp_cvt u_cvt (
      .clk        (clk),
      .rst_n      (rst_n),
      .ex1_valid  (pipe_take && (ex_op.unit == FPU_CVT)),
      .ex1_op     (ex_op.op),
      .ex1_operand(ex_op.operand[0]),
      .ex4_result (cvt_result)
  );

  always_comb begin
    pipe_ex1.idx           = ex_op.idx;
    pipe_ex1.dest_tag      = ex_op.dest_tag;
    pipe_ex1.rob_idx       = ex_op.rob_idx;
    pipe_ex1.part          = ex_op.part;
    pipe_ex1.thread        = ex_op.thread;
    pipe_ex1.br_mask       = br_cleared(ex_op.br_mask, rcv_all_clear_mask);
    pipe_ex1.mcheck        = ex_op.mcheck;
    pipe_ex1.result_sel[0] = (ex_op.unit == FPU_FMA) && !ex_op.mcheck;
    pipe_ex1.result_sel[1] = (ex_op.unit == FPU_SHORT) && !ex_op.mcheck;
    pipe_ex1.result_sel[2] = (ex_op.unit == FPU_CVT) && !ex_op.mcheck;
  end

  // The kill clears the valid bits only. Every data enable takes the valid
  // of the stage before, so the kill of this cycle reaches no enable.
  for (genvar stage = 0; stage < PipeStages; stage++) begin : g_pipe_stage
    assign pipe_run[stage] = pipe_valid_q[stage] && !thread_flushed(
        rob_all_flush, pipe_q[stage].thread
    );
    assign pipe_live[stage] = pipe_run[stage] && !br_killed(
        pipe_q[stage].br_mask, rcv_all_kill_mask
    );

    if (stage == 0) begin : g_first
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) pipe_valid_q[stage] <= 1'b0;
        else pipe_valid_q[stage] <= ex_op.pipe_start;
      end

      always_ff @(posedge clk) begin
        if (pipe_take) pipe_q[stage] <= pipe_ex1;
      end
    end else begin : g_next
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) pipe_valid_q[stage] <= 1'b0;
        else pipe_valid_q[stage] <= pipe_live[stage-1];
      end

      always_ff @(posedge clk) begin
        if (pipe_valid_q[stage-1]) begin
          pipe_q[stage]         <= pipe_q[stage-1];
          pipe_q[stage].br_mask <= br_cleared(pipe_q[stage-1].br_mask, rcv_all_clear_mask);
        end
      end
    end
  end

  // RESULT SELECT
  // The unit results arrive late in the last stage, so each meets one AND
  // with a select taken from flops, and a machine check selects none of them.
  // The divider zeroes its own result under a machine check.
  logic [3:0] result_sel;

  assign result_sel[2:0] = pipe_valid_q[LastStage] ? pipe_q[LastStage].result_sel : 3'b000;
  assign result_sel[3]   = !pipe_valid_q[LastStage];

  always_comb begin
    r1_result = '0;
    if (result_sel[0]) r1_result = r1_result | fma_result;
    if (result_sel[1]) r1_result = r1_result | short_result;
    if (result_sel[2]) r1_result = r1_result | cvt_result;
    if (result_sel[3]) r1_result = r1_result | div_result;
  end

  // DIVIDE AND SQUARE ROOT
  rn_fdiv u_fdiv (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rob_all_flush       (rob_all_flush),
      .rcv_all_kill_mask   (rcv_all_kill_mask),
      .rcv_all_clear_mask  (rcv_all_clear_mask),
      .fpu_fdiv_valid_ex   (div_take),
      .fpu_fdiv_start_ex   (ex_op.div_start),
      .fpu_fdiv_kill_ex    (ex_op.killed),
      .fpu_fdiv_thread_ex  (ex_op.thread),
      .fpu_fdiv_op_ex      (ex_op.op),
      .fpu_fdiv_src1_ex    (ex_op.operand[0]),
      .fpu_fdiv_src2_ex    (ex_op.operand[1]),
      .fpu_fdiv_dest_tag_ex(ex_op.dest_tag),
      .fpu_fdiv_rob_idx_ex (ex_op.rob_idx),
      .fpu_fdiv_idx_ex     (ex_op.idx),
      .fpu_fdiv_part_ex    (ex_op.part),
      .fpu_fdiv_br_mask_ex (ex_op.br_mask),
      .fpu_fdiv_mcheck_ex  (ex_op.mcheck),
      .wbs_fdiv_slot_busy  (wbs_fpu_slot_busy),
      .fdiv_wbs_claim      (fpu_wbs_div_claim),
      .fpu_fdiv_slot_taken (fpu_exe_slot_taken),
      .fdiv_fpu_slot_held  (div_slot_held),
      .fdiv_fpu_slot_free  (div_slot_free),
      .fdiv_fpu_busy       (div_busy),
      .fdiv_fpu_launch     (div_launch),
      .fdiv_fpu_last       (div_last),
      .fdiv_fpu_dead       (div_dead),
      .fdiv_fpu_dest_tag   (div_dest_tag),
      .fdiv_fpu_rob_idx    (div_rob_idx),
      .fdiv_fpu_idx        (div_idx),
      .fdiv_fpu_part       (div_part),
      .fdiv_fpu_thread     (div_thread),
      .fdiv_fpu_br_mask    (div_br_mask),
      .fdiv_fpu_mcheck     (div_mcheck),
      .fdiv_fpu_result     (div_result)
  );

  assign exe_fpu_slot_held = div_slot_held;
  assign exe_fpu_div_busy = div_busy;

  // BROADCAST
  // A pipelined op launches FP_BCAST_OFS cycles after its select and the
  // divider three cycles before its slot. Both are three cycles before R1,
  // so distinct slots never share the bus.
  assign div_flushed = thread_flushed(rob_all_flush, div_thread);
  assign div_launch_live = div_launch && !div_dead;
  assign div_last_live = div_last && !div_dead;

  assign bus_load = (pipe_live[BcastStage] && (pipe_q[BcastStage].dest_tag != '0)) ||
      (div_launch_live && (div_dest_tag != '0));
  assign bus_tag_load = pipe_valid_q[BcastStage] || div_launch;
  assign bus_tag_d = pipe_valid_q[BcastStage] ? pipe_q[BcastStage].dest_tag : div_dest_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bus_valid_q <= '0;
    else bus_valid_q <= {NUM_BUS_COPIES{bus_load}};
  end

  always_ff @(posedge clk) begin
    if (bus_tag_load) bus_tag_q <= {NUM_BUS_COPIES{bus_tag_d}};
  end

  assign fpu_all_bus.valid = bus_valid_q[0];
  assign fpu_all_bus.tag = bus_tag_q[0];
  assign fpu_all_bus.shadow = '0;

  always_comb begin
    for (int c = 1; c < NUM_BUS_COPIES; c++) begin
      fpu_all_bus_copy[c].valid  = bus_valid_q[c];
      fpu_all_bus_copy[c].tag    = bus_tag_q[c];
      fpu_all_bus_copy[c].shadow = '0;
    end
  end

  // EARLY TAG FOR THE BYPASS
  assign fpu_all_wb_ex.valid = (pipe_run[LastStage] && (pipe_q[LastStage].dest_tag != '0)) ||
      (div_last && !div_flushed && (div_dest_tag != '0));
  assign fpu_all_wb_ex.tag = pipe_valid_q[LastStage] ? pipe_q[LastStage].dest_tag : div_dest_tag;

  // INTO R1
  assign r1_load = pipe_live[LastStage] || div_last_live;
  assign r1_take = pipe_valid_q[LastStage] || div_last;

  always_comb begin
    if (pipe_valid_q[LastStage]) begin
      r1_d.idx      = pipe_q[LastStage].idx;
      r1_d.dest_tag = pipe_q[LastStage].dest_tag;
      r1_d.rob_idx  = pipe_q[LastStage].rob_idx;
      r1_d.part     = pipe_q[LastStage].part;
      r1_d.thread   = pipe_q[LastStage].thread;
      r1_d.br_mask  = br_cleared(pipe_q[LastStage].br_mask, rcv_all_clear_mask);
      r1_d.mcheck   = pipe_q[LastStage].mcheck;
    end else begin
      r1_d.idx      = div_idx;
      r1_d.dest_tag = div_dest_tag;
      r1_d.rob_idx  = div_rob_idx;
      r1_d.part     = div_part;
      r1_d.thread   = div_thread;
      r1_d.br_mask  = div_br_mask;
      r1_d.mcheck   = div_mcheck;
    end
    r1_d.result = r1_result;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) r1_valid_q <= 1'b0;
    else r1_valid_q <= r1_load;
  end

  always_ff @(posedge clk) begin
    if (r1_take) r1_q <= r1_d;
  end

  // R1 WRITE, COMPLETION AND RELEASE
  // A record killed or flushed in its R1 cycle still writes its register,
  // because neither may reach the write enable in its own cycle. The one
  // record goes to both files, and each writes it only for its own class.
  assign r1_killed = br_killed(r1_q.br_mask, rcv_all_kill_mask);
  assign r1_flushed = thread_flushed(rob_all_flush, r1_q.thread);
  assign r1_write = r1_valid_q && (r1_q.dest_tag != '0);
  assign r1_complete = r1_valid_q && !r1_flushed && !r1_killed;

  assign fpu_all_wb_r1.valid = r1_write;
  assign fpu_all_wb_r1.tag = r1_q.dest_tag;
  assign fpu_all_wb_r1.data = r1_q.result.data;

  assign fpu_rob_cmp.valid = r1_complete;
  assign fpu_rob_cmp.rob_idx = r1_q.rob_idx;
  assign fpu_rob_cmp.part = r1_q.part;
  assign fpu_rob_cmp.mcheck = r1_q.mcheck;
  assign fpu_rob_cmp.dest_tag = r1_q.dest_tag;
  assign fpu_rob_cmp.data = r1_q.result.data;
  assign fpu_rob_cmp.fflags = r1_complete ? r1_q.result.flags : '0;
  assign fpu_rob_cmp.thread = r1_q.thread;

  assign fpu_prt_release[0].valid = r1_complete;
  assign fpu_prt_release[0].idx = r1_q.idx;
  assign fpu_prt_release[1] = '0;

  // R2 BYPASS STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) r2_valid_q <= 1'b0;
    else r2_valid_q <= r1_write && !r1_killed && !r1_flushed;
  end

  always_ff @(posedge clk) begin
    if (r1_write) begin
      r2_tag_q  <= fpu_all_wb_r1.tag;
      r2_data_q <= fpu_all_wb_r1.data;
    end
  end

  assign fpu_all_wb_r2.valid = r2_valid_q;
  assign fpu_all_wb_r2.tag   = r2_tag_q;
  assign fpu_all_wb_r2.data  = r2_data_q;

  // WRITE-SLOT GIVE-BACK
  // A pipelined op that dies in the pipe and a killed divide free their
  // reserved slot, by its offset in this cycle.
  always_comb begin
    slot_free = '0;
    for (int stage = 0; stage < PipeStages; stage++) begin
      slot_free[ExSlotOfs-1-stage] |= pipe_valid_q[stage] && !pipe_live[stage];
    end
    if (div_slot_free.valid) slot_free[div_slot_free.offset] = 1'b1;
  end

  assign exe_fpu_slot_free = slot_free;

endmodule
