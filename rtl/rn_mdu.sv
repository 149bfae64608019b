// Multiply and divide port: pipelined multiplier and radix-4 divider.
module rn_mdu
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input br_mask_t    rcv_all_kill_mask,
    input br_mask_t rcv_all_clear_mask,
    input shadow_t  rpl_all_cancel,
    input shadow_t  rpl_all_confirm,

    input  sel_t     prt_mdu_sel,
    output ent_idx_t mdu_pld_rd_idx,
    input  payload_t pld_mdu_rd_data,
    input  logic     pld_mdu_rd_perr,

    output rd_req_t            [1:0] mdu_prf_rd_req,
    input  xdata_t             [1:0] byp_mdu_operand,
    input  logic               [1:0] byp_mdu_use_rf,
    input  ecc_flag_t          [1:0] prf_mdu_ecc,
    input  ecc_t               [1:0] prf_mdu_syndrome,
    input  xdata_t             [1:0] prf_mdu_fixed_data,
    input  scrub_notice_pair_t       prf_mdu_scrub_notice,

    input  logic        [WBS_SLOTS-1:0] wbs_mdu_slot_busy,
    output slot_claim_t                 mdu_wbs_div_claim,
    output logic        [WBS_SLOTS-1:0] mdu_wbs_slot_free,

    output bus_t                            mdu_all_bus,
    output bus_t       [NUM_BUS_COPIES-1:1] mdu_all_bus_copy,  // copies of the bus for other loads
    output tag_valid_t                      mdu_all_wb_ex,
    output wb_t                             mdu_all_wb_r1,
    output wb_t                             mdu_all_wb_r2,
    output cmp_t                            mdu_rob_cmp,

    output port_open_t         mdu_prt_open,
    output ent_release_t [1:0] mdu_prt_release,
    output ent_revert_t  [1:0] mdu_prt_revert,
    output ent_hold_t          mdu_prt_hold,
    output err_event_t         mdu_all_err
);

  localparam int WordW = 32;
  localparam part_idx_t PortIdx = part_idx_t'(PART_MDU);

  // STAGE RECORDS
  // Branch mask and shadow close the RR, RC and EX records, where rn_port_stage finds them.
  typedef struct packed {
    ent_idx_t   idx;
    preg_t      src1_tag;
    preg_t      src2_tag;
    preg_t      dest_tag;
    rob_idx_t   rob_idx;
    logic       part;
    logic       is_div;
    logic       fix;       // corrected path
    logic [1:0] src_fix;   // flipped sources already counted
    thread_t    thread;
    br_mask_t   br_mask;
    shadow_t    shadow;
  } op_rec_t;

  // Payload fields, decoded in RR so that EX starts from flops
  typedef struct packed {
    uop_e uop;
    logic perr;
    logic mul_high;     // upper product half
    logic mul_word;     // MULW
    logic src1_signed;  // multiply operand signs
    logic src2_signed;
    logic div_word;
    logic div_signed;
  } ex_rec_t;

  // Corrected operands and their uncorrectable flags, registered at the end of RC
  typedef struct packed {
    xdata_t [1:0] operand;
    logic [1:0]   single_bit;
    logic [1:0]   double_bit;
    ecc_t [1:0]   syndrome;
  } fix_rec_t;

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

  typedef struct packed {
    ent_idx_t   idx;
    thread_t    thread;
    br_mask_t   br_mask;
    logic [1:0] hold;
    preg_t [1:0] src_tag;
  } revert_rec_t;

  localparam int MulStages = 3;  // EX2, EX3, EX4

  // Offset of a multiply's R1 slot from each stage it can be given back in
  localparam int RrSlotOfs = MUL_SLOT_OFS - 1;
  localparam int RrFixSlotOfs = MUL_FIX_SLOT_OFS - 1;
  localparam int RcSlotOfs = MUL_FIX_SLOT_OFS - 2;
  localparam int ExSlotOfs = MUL_SLOT_OFS - 2;

  function automatic ex_rec_t ex_decode(uop_e uop, logic perr);
    ex_rec_t rec;
    rec.uop         = uop;
    rec.perr        = perr;
    rec.mul_high    = uop inside {UOP_MULH, UOP_MULHSU, UOP_MULHU};
    rec.mul_word    = uop == UOP_MULW;
    rec.src1_signed = uop inside {UOP_MULH, UOP_MULHSU};
    rec.src2_signed = uop == UOP_MULH;
    rec.div_word    = uop inside {UOP_DIVW, UOP_DIVUW, UOP_REMW, UOP_REMUW};
    rec.div_signed  = uop inside {UOP_DIV, UOP_REM, UOP_DIVW, UOP_REMW};
    return rec;
  endfunction

  op_rec_t                          rr_d;
  logic                             rr_valid_q;
  op_rec_t                          rr_q;
  logic                             rr_load;
  logic                             rr_fix;
  logic                             rr_plain;
  logic                             rr_mul;
  logic                             rr_dead;
  logic                             rr_flushed;
  logic                             rr_taken_q;
  logic                             rr_dropped;
  logic                             rr_dropped_mul;

  logic                             rc_valid_q;
  op_rec_t                          rc_q;
  logic                             unused_rc_load;  // data enables do not wait for the kill
  ex_rec_t                          rc_pld_q;
  logic                             rc_mul;
  logic                             rc_dead;
  logic                             rc_flushed;
  logic        [               1:0] rc_src_rf;
  ex_rec_t                          rr_pld;
  fix_rec_t                         rc_fix_d;

  logic                             ex_in_valid;
  op_rec_t                          ex_in_rec;
  logic                             ex_valid_q;
  op_rec_t                          ex_ctl_q;
  ex_rec_t                          ex_q;
  fix_rec_t                         ex_fix_q;
  logic                             unused_ex_load;
  logic                             ex_flushed;
  logic                             ex_run;
  logic                             ex_killed;
  logic                             ex_live;
  logic                             ex_fix;
  logic        [               1:0] ex_src_fix;
  xdata_t      [               1:0] ex_operand;
  ecc_t        [               1:0] ex_syndrome;
  logic        [               1:0] ex_src_rf;
  logic        [               1:0] ex_src_single;
  logic        [               1:0] ex_src_double;
  logic                             ex_mcheck;
  logic                             ex_replay;
  logic        [               1:0] ex_single_named;
  logic                             ex_err_src;
  logic                             ex_err_found;
  logic                             ex_err_load;
  logic                             ex_is_mul;
  logic                             ex_is_div;
  logic                             mul_take;
  logic                             mul_start;
  logic                             div_take;
  logic                             div_start;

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
  logic                             div_slot_taken;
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

  logic                             div_fix_slot;
  logic        [     WBS_SLOTS-1:0] slot_free;

  logic                             revert_valid_q;
  revert_rec_t                      revert_q;
  err_event_t                       err_d;
  logic                             err_valid_q;
  err_event_t                       err_data_q;

  // SELECT INTO RR
  assign rr_d = '{
          idx: prt_mdu_sel.idx,
          src1_tag: prt_mdu_sel.src1_tag,
          src2_tag: prt_mdu_sel.src2_tag,
          dest_tag: prt_mdu_sel.dest_tag,
          rob_idx: prt_mdu_sel.rob_idx,
          part: prt_mdu_sel.part,
          is_div: prt_mdu_sel.kind.is_div,
          fix: prt_mdu_sel.fix,
          src_fix: prt_mdu_sel.src_fix,
          thread: thread_of(prt_mdu_sel.thread),
          br_mask: prt_mdu_sel.br_mask,
          shadow: prt_mdu_sel.shadow
      };

  // The grant stage takes the kill of the select cycle one cycle late, so
  // that the kill compare stays off the partition's pick. The partition
  // grants no entry of a flushed thread or with a cancelled shadow, so the
  // grant needs no squash of its own.
  rn_port_stage #(
      .REC_W    ($bits(op_rec_t)),
      .LATE_KILL(1'b1)
  ) u_rr_stage (
      .clk               (clk),
      .rst_n             (rst_n),
      .rob_all_flush     (rob_all_flush),
      .rcv_all_kill_mask (rcv_all_kill_mask),
      .rcv_all_clear_mask(rcv_all_clear_mask),
      .rpl_all_cancel    (rpl_all_cancel),
      .rpl_all_confirm   (rpl_all_confirm),
      .prev_valid        (prt_mdu_sel.valid),
      .prev_thread       (rr_d.thread),
      .prev_rec          (rr_d),
      .stage_load        (rr_load),
      .stage_valid_q     (rr_valid_q),
      .stage_rec_q       (rr_q)
  );

  // A grant that entered RR and was then dropped by the late kill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rr_taken_q <= 1'b0;
    else rr_taken_q <= rr_load;
  end

  assign rr_dropped = rr_taken_q && !rr_valid_q;
  assign rr_dropped_mul = rr_dropped && !rr_q.is_div;

  // RR READS
  assign mdu_pld_rd_idx = rr_q.idx;
  assign mdu_prf_rd_req[0].valid = rr_valid_q;
  assign mdu_prf_rd_req[0].tag = rr_q.src1_tag;
  assign mdu_prf_rd_req[1].valid = rr_valid_q;
  assign mdu_prf_rd_req[1].tag = rr_q.src2_tag;

  // RR INTO RC
  // A corrected op spends one cycle in RC, where its register-file words are
  // replaced by the corrected ones and checked for uncorrectable errors.
  assign rr_fix = rr_q.fix;
  assign rr_plain = rr_valid_q && !rr_fix;

  rn_port_stage #(
      .REC_W($bits(op_rec_t))
  ) u_rc_stage (
      .clk               (clk),
      .rst_n             (rst_n),
      .rob_all_flush     (rob_all_flush),
      .rcv_all_kill_mask (rcv_all_kill_mask),
      .rcv_all_clear_mask(rcv_all_clear_mask),
      .rpl_all_cancel    (rpl_all_cancel),
      .rpl_all_confirm   (rpl_all_confirm),
      .prev_valid        (rr_valid_q && rr_fix),
      .prev_thread       (rr_q.thread),
      .prev_rec          (rr_q),
      .stage_load        (unused_rc_load),
      .stage_valid_q     (rc_valid_q),
      .stage_rec_q       (rc_q)
  );

  // Data enables follow the valid of the record before, never the kill of this cycle.
  assign rr_pld = ex_decode(pld_mdu_rd_data.uop, pld_mdu_rd_perr);

  always_ff @(posedge clk) begin
    if (rr_valid_q && rr_fix) rc_pld_q <= rr_pld;
  end

  // RC OPERANDS
  // The bypass choice made in RR applies here with this cycle's R1 and R2,
  // so a register-file operand takes the corrected word and a bypassed one
  // keeps the bypass data.
  assign rc_src_rf[0] = byp_mdu_use_rf[0] && (rc_q.src1_tag != '0);
  assign rc_src_rf[1] = byp_mdu_use_rf[1] && (rc_q.src2_tag != '0);

  always_comb begin
    for (int src = 0; src < 2; src++) begin
      rc_fix_d.operand[src] = byp_mdu_use_rf[src] ? prf_mdu_fixed_data[src] : byp_mdu_operand[src];
      rc_fix_d.single_bit[src] = rc_src_rf[src] && prf_mdu_ecc[src].single_bit;
      rc_fix_d.double_bit[src] = rc_src_rf[src] && prf_mdu_ecc[src].double_bit;
      rc_fix_d.syndrome[src] = prf_mdu_syndrome[src];
    end
  end

  // INTO EX
  // EX takes a plain op from RR or a corrected op from RC. The partition
  // selects only corrected ops in the cycle after a corrected grant, so the
  // two never arrive together.
  assign ex_in_valid = rr_plain || rc_valid_q;
  assign ex_in_rec   = rc_valid_q ? rc_q : rr_q;

  rn_port_stage #(
      .REC_W($bits(op_rec_t))
  ) u_ex_stage (
      .clk               (clk),
      .rst_n             (rst_n),
      .rob_all_flush     (rob_all_flush),
      .rcv_all_kill_mask (rcv_all_kill_mask),
      .rcv_all_clear_mask(rcv_all_clear_mask),
      .rpl_all_cancel    (rpl_all_cancel),
      .rpl_all_confirm   (rpl_all_confirm),
      .prev_valid        (ex_in_valid),
      .prev_thread       (ex_in_rec.thread),
      .prev_rec          (ex_in_rec),
      .stage_load        (unused_ex_load),
      .stage_valid_q     (ex_valid_q),
      .stage_rec_q       (ex_ctl_q)
  );

  always_ff @(posedge clk) begin
    if (ex_in_valid) ex_q <= rc_valid_q ? rc_pld_q : rr_pld;
  end

  always_ff @(posedge clk) begin
    if (rc_valid_q) ex_fix_q <= rc_fix_d;
  end

  // EX AND OPERAND CHECK
  // A plain op checks its register-file operands here. A corrected op uses
  // the operands registered in RC and only their uncorrectable flags, so a
  // single-bit error never replays it.
  assign ex_flushed = thread_flushed(rob_all_flush, ex_ctl_q.thread);
  assign ex_run = ex_valid_q && !ex_flushed && !shadow_hit(ex_ctl_q.shadow, rpl_all_cancel);
  assign ex_killed = br_killed(ex_ctl_q.br_mask, rcv_all_kill_mask);
  assign ex_live = ex_run && !ex_killed;

  assign ex_fix = ex_ctl_q.fix;
  assign ex_src_fix = ex_ctl_q.src_fix;
  assign ex_operand[0] = ex_fix ? ex_fix_q.operand[0] : byp_mdu_operand[0];
  assign ex_operand[1] = ex_fix ? ex_fix_q.operand[1] : byp_mdu_operand[1];
  assign ex_syndrome = ex_fix ? ex_fix_q.syndrome : prf_mdu_syndrome;

  assign ex_src_rf[0] = !ex_fix && byp_mdu_use_rf[0] && (ex_ctl_q.src1_tag != '0);
  assign ex_src_rf[1] = !ex_fix && byp_mdu_use_rf[1] && (ex_ctl_q.src2_tag != '0);
  assign ex_src_single = ex_src_rf & {prf_mdu_ecc[1].single_bit, prf_mdu_ecc[0].single_bit};
  assign ex_src_double = (ex_src_rf & {prf_mdu_ecc[1].double_bit, prf_mdu_ecc[0].double_bit}) |
      (ex_fix ? ex_fix_q.double_bit : 2'b00);
  assign ex_mcheck = ex_q.perr || (|ex_src_double);
  assign ex_replay = !ex_mcheck && (|ex_src_single);

  // SINGLE-BIT SOURCES
  // Every flipped source is named, on the corrected path only those that did
  // not send the op there. A register read on both sources is named once.
  always_comb begin
    ex_single_named = ex_fix ? (ex_fix_q.single_bit & ~ex_src_fix) : ex_src_single;
    ex_single_named &= ~ex_src_double;
    if (ex_single_named[0] && (ex_ctl_q.src1_tag == ex_ctl_q.src2_tag)) ex_single_named[1] = 1'b0;
  end

  assign ex_err_src = ex_mcheck ? !ex_src_double[0] : !ex_single_named[0];
  assign ex_err_found = ex_mcheck || (|ex_single_named);
  assign ex_err_load = ex_valid_q && ex_err_found;

  // The payload may be corrupt under a parity error, so the op kind comes
  // from the CAM-side kind bit and the payload only picks the variant.
  assign ex_is_div = ex_ctl_q.is_div;
  assign ex_is_mul = !ex_is_div;

  assign mul_take = ex_valid_q && ex_is_mul;
  assign mul_start = ex_live && ex_is_mul && !ex_replay;
  assign div_take = ex_valid_q && ex_is_div;
  assign div_start = ex_run && ex_is_div && !ex_replay;

  // MULTIPLIER
  rn_mul u_mul (
      .clk            (clk),
      .ex1_valid      (mul_take),
      .src1_ex1       (ex_operand[0]),
      .src2_ex1       (ex_operand[1]),
      .src1_signed_ex1(ex_q.src1_signed),
      .src2_signed_ex1(ex_q.src2_signed),
      .ex2_valid      (mul_valid_q[0]),
      .ex3_valid      (mul_valid_q[1]),
      .product_ex4    (mul_product)
  );

  always_comb begin
    mul_ex1.idx      = ex_ctl_q.idx;
    mul_ex1.dest_tag = ex_ctl_q.dest_tag;
    mul_ex1.rob_idx  = ex_ctl_q.rob_idx;
    mul_ex1.part     = ex_ctl_q.part;
    mul_ex1.thread   = ex_ctl_q.thread;
    mul_ex1.br_mask  = br_cleared(ex_ctl_q.br_mask, rcv_all_clear_mask);
    mul_ex1.mcheck   = ex_mcheck;
    mul_ex1.high     = ex_q.mul_high;
    mul_ex1.word     = ex_q.mul_word;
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
        else mul_valid_q[stage] <= mul_start;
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
      .mdu_div_start_ex   (div_start),
      .mdu_div_kill_ex    (ex_killed),
      .mdu_div_thread_ex  (ex_ctl_q.thread),
      .mdu_div_uop_ex     (ex_q.uop),
      .mdu_div_word_ex    (ex_q.div_word),
      .mdu_div_signed_ex  (ex_q.div_signed),
      .mdu_div_src1_ex    (ex_operand[0]),
      .mdu_div_src2_ex    (ex_operand[1]),
      .mdu_div_dest_tag_ex(ex_ctl_q.dest_tag),
      .mdu_div_rob_idx_ex (ex_ctl_q.rob_idx),
      .mdu_div_idx_ex     (ex_ctl_q.idx),
      .mdu_div_part_ex    (ex_ctl_q.part),
      .mdu_div_br_mask_ex (ex_ctl_q.br_mask),
      .mdu_div_mcheck_ex  (ex_mcheck),
      .wbs_div_slot_busy  (wbs_mdu_slot_busy),
      .div_wbs_claim      (mdu_wbs_div_claim),
      .mdu_div_slot_taken (div_slot_taken),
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

  // REVERT ON A SINGLE-BIT ERROR
  // Only a plain op replays, and each flipped source gets its fix bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) revert_valid_q <= 1'b0;
    else revert_valid_q <= ex_live && ex_replay;
  end

  always_ff @(posedge clk) begin
    if (ex_valid_q) begin
      revert_q.idx     <= ex_ctl_q.idx;
      revert_q.thread  <= ex_ctl_q.thread;
      revert_q.br_mask <= br_cleared(ex_ctl_q.br_mask, rcv_all_clear_mask);
      revert_q.hold    <= ex_src_single;
      revert_q.src_tag <= {ex_ctl_q.src2_tag, ex_ctl_q.src1_tag};
    end
  end

  // A flip read in the two cycles before the scrub's write of its register is the one that
  // the scrub corrected, so that source reissues on the normal path.
  logic [1:0] revert_fix;

  for (genvar s = 0; s < 2; s++) begin : g_revert_fix
    assign revert_fix[s] = revert_q.hold[s] && !scrub_wrote(
        prf_mdu_scrub_notice, revert_q.src_tag[s]
    );
  end

  assign mdu_prt_revert[0].valid = revert_valid_q && !thread_flushed(
      rob_all_flush, revert_q.thread
  ) && !br_killed(
      revert_q.br_mask, rcv_all_kill_mask
  );
  assign mdu_prt_revert[0].idx = revert_q.idx;
  assign mdu_prt_revert[0].fix = revert_fix;
  assign mdu_prt_revert[1] = '0;

  // ERROR EVENT
  // The logged register is the uncorrectable one, or else the first single-bit
  // source named. A parity error logs no register.
  always_comb begin
    err_d = '0;
    err_d.valid = ex_run && ex_err_found && !ex_killed;
    err_d.kind = ex_q.perr ? ERR_PARITY : (ex_mcheck ? ERR_ECC_DOUBLE : ERR_ECC_SINGLE);
    err_d.replay = ex_replay;
    err_d.part = PortIdx;
    err_d.idx = ex_ctl_q.idx;
    err_d.rob_idx = ex_ctl_q.rob_idx;
    err_d.tag = ex_q.perr ? '0 : (ex_err_src ? ex_ctl_q.src2_tag : ex_ctl_q.src1_tag);
    err_d.syndrome = ex_q.perr ? '0 : ex_syndrome[ex_err_src];
    err_d.single_valid = ex_single_named;
    err_d.single_tag[0] = ex_ctl_q.src1_tag;
    err_d.single_tag[1] = ex_ctl_q.src2_tag;
    err_d.single_syndrome[0] = ex_syndrome[0];
    err_d.single_syndrome[1] = ex_syndrome[1];
    err_d.thread = ex_ctl_q.thread;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) err_valid_q <= 1'b0;
    else err_valid_q <= err_d.valid;
  end

  always_ff @(posedge clk) begin
    if (ex_err_load) err_data_q <= err_d;
  end

  always_comb begin
    mdu_all_err       = err_data_q;
    mdu_all_err.valid = err_valid_q;
  end

  // WRITE-SLOT GIVE-BACK
  // A multiply that dies before R1 and a killed divide free their reserved
  // slot, by its offset in this cycle. A grant dropped in RR by the kill of
  // its select cycle frees it one cycle after the reservation.
  assign rr_mul = rr_valid_q && !rr_q.is_div;
  assign rc_mul = rc_valid_q && !rc_q.is_div;

  assign rr_flushed = thread_flushed(rob_all_flush, rr_q.thread);
  assign rc_flushed = thread_flushed(rob_all_flush, rc_q.thread);

  assign rr_dead = rr_flushed || br_killed(
      rr_q.br_mask, rcv_all_kill_mask
  ) || shadow_hit(
      rr_q.shadow, rpl_all_cancel
  );
  assign rc_dead = rc_flushed || br_killed(
      rc_q.br_mask, rcv_all_kill_mask
  ) || shadow_hit(
      rc_q.shadow, rpl_all_cancel
  );

  always_comb begin
    slot_free = '0;
    slot_free[RrSlotOfs] |= rr_mul && !rr_fix && rr_dead;
    slot_free[RrFixSlotOfs] |= rr_mul && rr_fix && rr_dead;
    slot_free[RrSlotOfs] |= rr_dropped_mul && !rr_fix;
    slot_free[RrFixSlotOfs] |= rr_dropped_mul && rr_fix;
    slot_free[RcSlotOfs] |= rc_mul && rc_dead;
    slot_free[ExSlotOfs] |= ex_valid_q && ex_is_mul && !mul_start;
    for (int stage = 0; stage < MulStages; stage++) begin
      slot_free[ExSlotOfs-1-stage] |= mul_valid_q[stage] && !mul_live[stage];
    end
    if (div_slot_free.valid) slot_free[div_slot_free.offset] = 1'b1;
  end

  assign mdu_wbs_slot_free = slot_free;

  // PORT CONDITIONS
  // A corrected multiply may take the slot seven cycles ahead from the
  // divider, which holds it only through a far claim.
  assign div_fix_slot = div_slot_held.valid &&
      (div_slot_held.offset == WBS_OFS_W'(MUL_FIX_SLOT_OFS));
  assign div_slot_taken = prt_mdu_sel.mul_fix_kept && div_fix_slot;

  assign mdu_prt_open.mul_open = !wbs_mdu_slot_busy[MUL_SLOT_OFS];
  assign mdu_prt_open.mul_fix_open = !wbs_mdu_slot_busy[MUL_FIX_SLOT_OFS] || div_fix_slot;
  assign mdu_prt_open.div_open = !div_busy && !(rr_valid_q && rr_q.is_div) &&
      !(rc_valid_q && rc_q.is_div) && !(ex_valid_q && ex_is_div);
  assign mdu_prt_open.load_open = 1'b0;
  assign mdu_prt_open.any_open = 1'b0;

  assign mdu_prt_hold = '0;

  // UNUSED INPUTS
  // The speculative-source bits of a grant are not read yet.
  logic unused_sel;
  assign unused_sel = ^prt_mdu_sel.src_spec;

endmodule
