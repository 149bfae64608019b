// MDU port multiplier stages and divider, with broadcast, write and completion.
module rn_mdu_exec
  import rn_pkg::*;
  import rn_mdu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input br_mask_t    rcv_all_kill_mask,
    input br_mask_t    rcv_all_clear_mask,

    input mdu_ex_t iss_exe_op_ex,

    input  logic        [WBS_SLOTS-1:0] wbs_mdu_slot_busy,
    output slot_claim_t                 mdu_wbs_div_claim,
    input  logic                        mdu_exe_slot_taken,  // a corrected multiply takes the claim
    output slot_claim_t                 exe_mdu_slot_held,
    output logic                        exe_mdu_div_busy,
    output logic        [WBS_SLOTS-1:0] exe_mdu_slot_free,

    output bus_t mdu_all_bus,
    output bus_t [NUM_BUS_COPIES-1:1] mdu_all_bus_copy,  // copies of the bus for other loads
    output tag_valid_t mdu_all_wb_ex,
    output wb_t mdu_all_wb_r1,
    output wb_t mdu_all_wb_r2,
    output cmp_t mdu_rob_cmp,
    output ent_release_t [1:0] mdu_prt_release
);

  localparam int WordW = 32;
  localparam int MulStages = 3;  // EX2, EX3, EX4
  localparam int ExSlotOfs = MUL_SLOT_OFS - 2;

  // STAGE RECORDS
  // Multiplier records past EX1 carry no shadow.
  typedef struct packed {
    ent_idx_t idx;
    preg_t    dest_tag;
    rob_idx_t rob_idx;
    logic     part;
    thread_t  thread;
    br_mask_t br_mask;
    logic     mcheck;
    logic     high;      // upper product half
    logic     word;      // MULW
  } mul_rec_t;

  typedef struct packed {
    ent_idx_t idx;
    preg_t    dest_tag;
    rob_idx_t rob_idx;
    logic     part;
    thread_t  thread;
    br_mask_t br_mask;
    logic     mcheck;
    xdata_t   result;
  } r1_rec_t;

  mdu_ex_t                          ex_op;
  logic                             mul_take;
  logic                             div_take;

  logic        [     MulStages-1:0] mul_valid_q;
  mul_rec_t    [     MulStages-1:0] mul_q;
  logic        [     MulStages-1:0] mul_run;
  logic        [     MulStages-1:0] mul_live;
  mul_rec_t                         mul_ex1;
  logic        [        2*XLEN-1:0] mul_product;
  xdata_t                           mul_result;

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
  xdata_t                           div_result;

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

  // EX
  assign ex_op = iss_exe_op_ex;
  assign mul_take = ex_op.valid && !ex_op.is_div;
  assign div_take = ex_op.valid && ex_op.is_div;

  // MULTIPLIER
  rn_mul u_mul (
      .clk            (clk),
      .ex1_valid      (mul_take),
      .src1_ex1       (ex_op.operand[0]),
      .src2_ex1       (ex_op.operand[1]),
      .src1_signed_ex1(ex_op.op.src1_signed),
      .src2_signed_ex1(ex_op.op.src2_signed),
      .ex2_valid      (mul_valid_q[0]),
      .ex3_valid      (mul_valid_q[1]),
      .product_ex4    (mul_product)
  );

  always_comb begin
    mul_ex1.idx      = ex_op.idx;
    mul_ex1.dest_tag = ex_op.dest_tag;
    mul_ex1.rob_idx  = ex_op.rob_idx;
    mul_ex1.part     = ex_op.part;
    mul_ex1.thread   = ex_op.thread;
    mul_ex1.br_mask  = br_cleared(ex_op.br_mask, rcv_all_clear_mask);
    mul_ex1.mcheck   = ex_op.mcheck;
    mul_ex1.high     = ex_op.op.mul_high;
    mul_ex1.word     = ex_op.op.mul_word;
  end

  // The kill clears the valid bits only. Every data enable takes the valid
  // of the stage before, so the kill of this cycle reaches no enable.
  for (genvar stage = 0; stage < MulStages; stage++) begin : g_mul_stage
    assign mul_run[stage] = mul_valid_q[stage] && !thread_flushed(
        rob_all_flush, mul_q[stage].thread
    );
    assign mul_live[stage] = mul_run[stage] && !br_killed(mul_q[stage].br_mask, rcv_all_kill_mask);

    if (stage == 0) begin : g_first
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) mul_valid_q[stage] <= 1'b0;
        else mul_valid_q[stage] <= ex_op.mul_start;
      end

      always_ff @(posedge clk) begin
        if (mul_take) mul_q[stage] <= mul_ex1;
      end
    end else begin : g_next
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) mul_valid_q[stage] <= 1'b0;
        else mul_valid_q[stage] <= mul_live[stage-1];
      end

      always_ff @(posedge clk) begin
        if (mul_valid_q[stage-1]) begin
          mul_q[stage]         <= mul_q[stage-1];
          mul_q[stage].br_mask <= br_cleared(mul_q[stage-1].br_mask, rcv_all_clear_mask);
        end
      end
    end
  end

  always_comb begin
    mul_result = mul_product[XLEN-1:0];
    if (mul_q[MulStages-1].high) mul_result = mul_product[2*XLEN-1:XLEN];
    if (mul_q[MulStages-1].word) begin
      mul_result = {{(XLEN - WordW) {mul_product[WordW-1]}}, mul_product[WordW-1:0]};
    end
  end

  // DIVIDER
  rn_div u_div (
      .clk                (clk),
      .rst_n              (rst_n),
      .rob_all_flush      (rob_all_flush),
      .rcv_all_kill_mask  (rcv_all_kill_mask),
      .rcv_all_clear_mask (rcv_all_clear_mask),
      .mdu_div_valid_ex   (div_take),
      .mdu_div_start_ex   (ex_op.div_start),
      .mdu_div_kill_ex    (ex_op.killed),
      .mdu_div_thread_ex  (ex_op.thread),
      .mdu_div_uop_ex     (ex_op.op.uop),
      .mdu_div_word_ex    (ex_op.op.div_word),
      .mdu_div_signed_ex  (ex_op.op.div_signed),
      .mdu_div_src1_ex    (ex_op.operand[0]),
      .mdu_div_src2_ex    (ex_op.operand[1]),
      .mdu_div_dest_tag_ex(ex_op.dest_tag),
      .mdu_div_rob_idx_ex (ex_op.rob_idx),
      .mdu_div_idx_ex     (ex_op.idx),
      .mdu_div_part_ex    (ex_op.part),
      .mdu_div_br_mask_ex (ex_op.br_mask),
      .mdu_div_mcheck_ex  (ex_op.mcheck),
      .wbs_div_slot_busy  (wbs_mdu_slot_busy),
      .div_wbs_claim      (mdu_wbs_div_claim),
      .mdu_div_slot_taken (mdu_exe_slot_taken),
      .div_mdu_slot_held  (div_slot_held),
      .div_mdu_slot_free  (div_slot_free),
      .div_mdu_busy       (div_busy),
      .div_mdu_launch     (div_launch),
      .div_mdu_last       (div_last),
      .div_mdu_dead       (div_dead),
      .div_mdu_dest_tag   (div_dest_tag),
      .div_mdu_rob_idx    (div_rob_idx),
      .div_mdu_idx        (div_idx),
      .div_mdu_part       (div_part),
      .div_mdu_thread     (div_thread),
      .div_mdu_br_mask    (div_br_mask),
      .div_mdu_mcheck     (div_mcheck),
      .div_mdu_result     (div_result)
  );

  assign exe_mdu_slot_held = div_slot_held;
  assign exe_mdu_div_busy = div_busy;

  // BROADCAST
  // A multiply launches in EX2 and the divider three cycles before its slot.
  // Both are three cycles before R1, so distinct slots never share the bus.
  assign div_flushed = thread_flushed(rob_all_flush, div_thread);
  assign div_launch_live = div_launch && !div_dead;
  assign div_last_live = div_last && !div_dead;

  assign bus_load = (mul_live[0] && (mul_q[0].dest_tag != '0)) ||
      (div_launch_live && (div_dest_tag != '0));
  assign bus_tag_load = mul_valid_q[0] || div_launch;
  assign bus_tag_d = mul_valid_q[0] ? mul_q[0].dest_tag : div_dest_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bus_valid_q <= '0;
    else bus_valid_q <= {NUM_BUS_COPIES{bus_load}};
  end

  always_ff @(posedge clk) begin
    if (bus_tag_load) bus_tag_q <= {NUM_BUS_COPIES{bus_tag_d}};
  end

  assign mdu_all_bus.valid = bus_valid_q[0];
  assign mdu_all_bus.tag = bus_tag_q[0];
  assign mdu_all_bus.shadow = '0;

  always_comb begin
    for (int c = 1; c < NUM_BUS_COPIES; c++) begin
      mdu_all_bus_copy[c].valid  = bus_valid_q[c];
      mdu_all_bus_copy[c].tag    = bus_tag_q[c];
      mdu_all_bus_copy[c].shadow = '0;
    end
  end

  // EARLY TAG FOR THE BYPASS
  assign mdu_all_wb_ex.valid = (mul_run[MulStages-1] && (mul_q[MulStages-1].dest_tag != '0)) ||
      (div_last && !div_flushed && (div_dest_tag != '0));
  assign mdu_all_wb_ex.tag = mul_valid_q[MulStages-1] ? mul_q[MulStages-1].dest_tag : div_dest_tag;

  // INTO R1
  assign r1_load = mul_live[MulStages-1] || div_last_live;
  assign r1_take = mul_valid_q[MulStages-1] || div_last;

  always_comb begin
    if (mul_valid_q[MulStages-1]) begin
      r1_d.idx      = mul_q[MulStages-1].idx;
      r1_d.dest_tag = mul_q[MulStages-1].dest_tag;
      r1_d.rob_idx  = mul_q[MulStages-1].rob_idx;
      r1_d.part     = mul_q[MulStages-1].part;
      r1_d.thread   = mul_q[MulStages-1].thread;
      r1_d.br_mask  = br_cleared(mul_q[MulStages-1].br_mask, rcv_all_clear_mask);
      r1_d.mcheck   = mul_q[MulStages-1].mcheck;
      r1_d.result   = mul_q[MulStages-1].mcheck ? '0 : mul_result;
    end else begin
      r1_d.idx      = div_idx;
      r1_d.dest_tag = div_dest_tag;
      r1_d.rob_idx  = div_rob_idx;
      r1_d.part     = div_part;
      r1_d.thread   = div_thread;
      r1_d.br_mask  = div_br_mask;
      r1_d.mcheck   = div_mcheck;
      r1_d.result   = div_result;
    end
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
  // because neither may reach the write enable in its own cycle. Rename
  // cannot hand the register out again before the next cycle.
  assign r1_killed = br_killed(r1_q.br_mask, rcv_all_kill_mask);
  assign r1_flushed = thread_flushed(rob_all_flush, r1_q.thread);
  assign r1_write = r1_valid_q && (r1_q.dest_tag != '0);
  assign r1_complete = r1_valid_q && !r1_flushed && !r1_killed;

  assign mdu_all_wb_r1.valid = r1_write;
  assign mdu_all_wb_r1.tag = r1_q.dest_tag;
  assign mdu_all_wb_r1.data = r1_q.result;

  assign mdu_rob_cmp.valid = r1_complete;
  assign mdu_rob_cmp.rob_idx = r1_q.rob_idx;
  assign mdu_rob_cmp.part = r1_q.part;
  assign mdu_rob_cmp.mcheck = r1_q.mcheck;
  assign mdu_rob_cmp.dest_tag = r1_q.dest_tag;
  assign mdu_rob_cmp.data = r1_q.result;
  assign mdu_rob_cmp.fflags = '0;
  assign mdu_rob_cmp.thread = r1_q.thread;

  assign mdu_prt_release[0].valid = r1_complete;
  assign mdu_prt_release[0].idx = r1_q.idx;
  assign mdu_prt_release[1] = '0;

  // R2 BYPASS STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) r2_valid_q <= 1'b0;
    else r2_valid_q <= r1_write && !r1_killed && !r1_flushed;
  end

  always_ff @(posedge clk) begin
    if (r1_write) begin
      r2_tag_q  <= mdu_all_wb_r1.tag;
      r2_data_q <= mdu_all_wb_r1.data;
    end
  end

  assign mdu_all_wb_r2.valid = r2_valid_q;
  assign mdu_all_wb_r2.tag   = r2_tag_q;
  assign mdu_all_wb_r2.data  = r2_data_q;

  // WRITE-SLOT GIVE-BACK
  // A multiply that dies in the multiplier and a killed divide free their
  // reserved slot, by its offset in this cycle.
  always_comb begin
    slot_free = '0;
    for (int stage = 0; stage < MulStages; stage++) begin
      slot_free[ExSlotOfs-1-stage] |= mul_valid_q[stage] && !mul_live[stage];
    end
    if (div_slot_free.valid) slot_free[div_slot_free.offset] = 1'b1;
  end

  assign exe_mdu_slot_free = slot_free;

endmodule
