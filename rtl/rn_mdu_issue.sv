// MDU port register read, correction stage and operand check, with revert and error event.
module rn_mdu_issue
  import rn_pkg::*;
  import rn_mdu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input br_mask_t    rcv_all_kill_mask,
    input br_mask_t    rcv_all_clear_mask,
    input shadow_t     rpl_all_cancel,
    input shadow_t     rpl_all_confirm,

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

    output mdu_ex_t                 iss_exe_op_ex,
    output logic    [WBS_SLOTS-1:0] iss_mdu_slot_free,
    output logic                    iss_mdu_div_pending, // a divide in RR, RC or EX

    output ent_revert_t [1:0] mdu_prt_revert,
    output ent_hold_t         mdu_prt_hold,
    output err_event_t        mdu_all_err
);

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
    logic       fix;                // corrected path
    logic [1:0] src_fix;            // flipped sources already counted
    logic [1:0] src_spec;           // woken under a shadow not yet resolved
    logic [1:0] src_scrubbed_once;  // keep the fix bit past a scrub
    thread_t    thread;
    br_mask_t   br_mask;
    shadow_t    shadow;
  } op_rec_t;

  typedef struct packed {
    mdu_op_t op;
    logic    perr;
  } ex_rec_t;

  // Corrected operands and their uncorrectable flags, registered at the end of RC
  typedef struct packed {
    xdata_t [1:0] operand;
    logic [1:0]   single_bit;
    logic [1:0]   double_bit;
    ecc_t [1:0]   syndrome;
  } fix_rec_t;

  typedef struct packed {
    ent_idx_t   idx;
    thread_t    thread;
    br_mask_t   br_mask;
    logic [1:0] hold;
    logic [1:0] src_scrubbed_once;
    preg_t [1:0] src_tag;
  } revert_rec_t;

  // Offset of a multiply's R1 slot from each stage it can be given back in
  localparam int RrSlotOfs = MUL_SLOT_OFS - 1;
  localparam int RrFixSlotOfs = MUL_FIX_SLOT_OFS - 1;
  localparam int RcSlotOfs = MUL_FIX_SLOT_OFS - 2;
  localparam int ExSlotOfs = MUL_SLOT_OFS - 2;

  function automatic ex_rec_t ex_decode(uop_e uop, logic perr);
    ex_rec_t rec;
    rec.perr           = perr;
    rec.op.uop         = uop;
    rec.op.mul_high    = uop inside {UOP_MULH, UOP_MULHSU, UOP_MULHU};
    rec.op.mul_word    = uop == UOP_MULW;
    rec.op.src1_signed = uop inside {UOP_MULH, UOP_MULHSU};
    rec.op.src2_signed = uop == UOP_MULH;
    rec.op.div_word    = uop inside {UOP_DIVW, UOP_DIVUW, UOP_REMW, UOP_REMUW};
    rec.op.div_signed  = uop inside {UOP_DIV, UOP_REM, UOP_DIVW, UOP_REMW};
    return rec;
  endfunction

  op_rec_t                     rr_d;
  logic                        rr_valid_q;
  op_rec_t                     rr_q;
  logic                        rr_load;
  logic                        rr_fix;
  logic                        rr_plain;
  logic                        rr_mul;
  logic                        rr_dead;
  logic                        rr_flushed;
  logic                        rr_taken_q;
  logic                        rr_dropped;
  logic                        rr_dropped_mul;

  logic                        rc_valid_q;
  op_rec_t                     rc_q;
  logic                        unused_rc_load;  // data enables do not wait for the kill
  ex_rec_t                     rc_pld_q;
  logic                        rc_mul;
  logic                        rc_dead;
  logic                        rc_flushed;
  logic        [          1:0] rc_src_rf;
  ex_rec_t                     rr_pld;
  fix_rec_t                    rc_fix_d;

  logic                        ex_in_valid;
  op_rec_t                     ex_in_rec;
  logic                        ex_valid_q;
  op_rec_t                     ex_ctl_q;
  ex_rec_t                     ex_q;
  fix_rec_t                    ex_fix_q;
  logic                        unused_ex_load;
  logic                        ex_flushed;
  logic                        ex_run;
  logic                        ex_killed;
  logic                        ex_live;
  logic                        ex_fix;
  logic        [          1:0] ex_src_fix;
  xdata_t      [          1:0] ex_operand;
  ecc_t        [          1:0] ex_syndrome;
  logic        [          1:0] ex_src_rf;
  logic        [          1:0] ex_src_single;
  logic        [          1:0] ex_src_double;
  logic                        ex_mcheck;
  logic                        ex_replay;
  logic        [          1:0] ex_single_named;
  logic                        ex_err_src;
  logic                        ex_err_found;
  logic                        ex_err_load;
  logic                        ex_is_mul;
  logic                        ex_is_div;
  logic                        mul_start;
  logic                        div_start;

  logic                        rr_cancelled;
  logic                        check_load;
  logic                        check_valid_q;  // check-only record in EX
  logic                        ex_cancelled;
  logic                        ex_check_mode;
  logic                        ex_check;
  logic        [          1:0] check_single;
  logic                        check_regrant;
  logic                        check_found;

  logic                        revert_valid_q;
  logic                        hold_valid_q;
  revert_rec_t                 revert_q;
  err_event_t                  err_d;
  logic                        err_valid_q;
  err_event_t                  err_data_q;
  logic        [WBS_SLOTS-1:0] slot_free;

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
          src_fix: prt_mdu_sel.src_fix[1:0],
          src_spec: prt_mdu_sel.src_spec[1:0],
          src_scrubbed_once: prt_mdu_sel.src_scrubbed_once[1:0],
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

  // CHECK-ONLY RECORD
  // A plain op that a cancel removes in RR still moves into EX, where its
  // register-file words are checked and nothing else is done. Kill and flush
  // drop it like any record. The EX fields load from RR as for a live op.
  assign rr_cancelled = shadow_hit(rr_q.shadow, rpl_all_cancel);
  assign check_load = rr_plain && rr_cancelled && !rr_flushed && !br_killed(
      rr_q.br_mask, rcv_all_kill_mask
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) check_valid_q <= 1'b0;
    else check_valid_q <= check_load;
  end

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
  assign ex_err_load = (ex_valid_q || check_valid_q) && ex_err_found;

  // The payload may be corrupt under a parity error, so the op kind comes
  // from the CAM-side kind bit and the payload only picks the variant.
  assign ex_is_div = ex_ctl_q.is_div;
  assign ex_is_mul = !ex_is_div;

  assign mul_start = ex_live && ex_is_mul && !ex_replay;
  assign div_start = ex_run && ex_is_div && !ex_replay;

  // CHECK OF A SQUASHED OP
  // A check-only record, or a plain op that a cancel removes in EX, checks
  // only the sources that were final at its select. A speculative source is
  // bypassed or reads a word that its producer has not written yet.
  assign ex_cancelled = ex_valid_q && shadow_hit(ex_ctl_q.shadow, rpl_all_cancel);
  assign ex_check_mode = check_valid_q || ex_cancelled;
  assign ex_check = ex_check_mode && !ex_fix && !ex_flushed && !ex_killed;
  // A removed op has a speculative source, and two sources that name one
  // register are woken together, so at most one source is checked.
  assign check_single = ex_src_single & ~ex_ctl_q.src_spec;

  // The entry can be granted again in the cycle after an RR squash, when the
  // fill notice of its load came with the cancel. That reissue reads the
  // register again and finds the flip itself, so the check is dropped here,
  // ahead of the flops, and its revert, hold and event leave from flops.
  assign check_regrant = prt_mdu_sel.valid && (prt_mdu_sel.idx == ex_ctl_q.idx);
  assign check_found = ex_check && (|check_single) && !check_regrant;

  // TO THE EXECUTE UNITS
  always_comb begin
    iss_exe_op_ex.valid     = ex_valid_q;
    iss_exe_op_ex.killed    = ex_killed;
    iss_exe_op_ex.mul_start = mul_start;
    iss_exe_op_ex.div_start = div_start;
    iss_exe_op_ex.is_div    = ex_is_div;
    iss_exe_op_ex.idx       = ex_ctl_q.idx;
    iss_exe_op_ex.dest_tag  = ex_ctl_q.dest_tag;
    iss_exe_op_ex.rob_idx   = ex_ctl_q.rob_idx;
    iss_exe_op_ex.part      = ex_ctl_q.part;
    iss_exe_op_ex.thread    = ex_ctl_q.thread;
    iss_exe_op_ex.br_mask   = ex_ctl_q.br_mask;
    iss_exe_op_ex.mcheck    = ex_mcheck;
    iss_exe_op_ex.op        = ex_q.op;
    iss_exe_op_ex.operand   = ex_operand;
  end

  // REVERT ON A SINGLE-BIT ERROR
  // Only a plain op replays, and each flipped source gets its fix bit. The
  // check of a squashed op reverts its entry, which the cancel has already
  // sent back to waiting, and holds it out of this cycle's pick so that the
  // fix bits are written before it can be granted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      revert_valid_q <= 1'b0;
      hold_valid_q   <= 1'b0;
    end else begin
      revert_valid_q <= (ex_live && ex_replay) || check_found;
      hold_valid_q   <= check_found;
    end
  end

  always_ff @(posedge clk) begin
    if (ex_valid_q || check_valid_q) begin
      revert_q.idx               <= ex_ctl_q.idx;
      revert_q.thread            <= ex_ctl_q.thread;
      revert_q.br_mask           <= br_cleared(ex_ctl_q.br_mask, rcv_all_clear_mask);
      revert_q.hold              <= ex_check_mode ? check_single : ex_src_single;
      revert_q.src_scrubbed_once <= ex_ctl_q.src_scrubbed_once;
      revert_q.src_tag           <= {ex_ctl_q.src2_tag, ex_ctl_q.src1_tag};
    end
  end

  // A flip read in the two cycles before the scrub's write of its register is the one that
  // the scrub corrected, so that source reissues on the normal path. A source whose notice
  // was spent keeps its fix bit, because a bit that flips back would bring the op here again.
  logic [1:0] revert_fix;

  for (genvar s = 0; s < 2; s++) begin : g_revert_fix
    assign revert_fix[s] = revert_q.hold[s] && (revert_q.src_scrubbed_once[s] || !scrub_wrote(
        prf_mdu_scrub_notice, revert_q.src_tag[s]
    ));
  end

  assign mdu_prt_revert[0].valid = revert_valid_q && !thread_flushed(
      rob_all_flush, revert_q.thread
  ) && !br_killed(
      revert_q.br_mask, rcv_all_kill_mask
  );
  assign mdu_prt_revert[0].idx = revert_q.idx;
  assign mdu_prt_revert[0].fix = MAX_SRC'(revert_fix);
  assign mdu_prt_revert[1] = '0;

  assign mdu_prt_hold.valid = hold_valid_q;
  assign mdu_prt_hold.idx = revert_q.idx;

  // ERROR EVENT
  // The logged register is the uncorrectable one, or else the first single-bit
  // source named. A parity error logs no register. A check names its flipped
  // final sources and no uncorrectable finding, which the reissue finds again,
  // and cancels no epoch, because every consumer of the op is in the same cancel.
  always_comb begin
    err_d = '0;
    if (ex_check_mode) begin
      err_d.valid = check_found;
      err_d.kind = ERR_ECC_SINGLE;
      err_d.replay = 1'b0;
      err_d.tag = check_single[0] ? ex_ctl_q.src1_tag : ex_ctl_q.src2_tag;
      err_d.syndrome = ex_syndrome[!check_single[0]];
      err_d.single_valid = MAX_SRC'(check_single);
    end else begin
      err_d.valid = ex_run && ex_err_found && !ex_killed;
      err_d.kind = ex_q.perr ? ERR_PARITY : (ex_mcheck ? ERR_ECC_DOUBLE : ERR_ECC_SINGLE);
      err_d.replay = ex_replay;
      err_d.tag = ex_q.perr ? '0 : (ex_err_src ? ex_ctl_q.src2_tag : ex_ctl_q.src1_tag);
      err_d.syndrome = ex_q.perr ? '0 : ex_syndrome[ex_err_src];
      err_d.single_valid = MAX_SRC'(ex_single_named);
    end
    err_d.part = PortIdx;
    err_d.idx = ex_ctl_q.idx;
    err_d.rob_idx = ex_ctl_q.rob_idx;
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
  // A multiply squashed in RR, RC or EX frees its reserved slot, by its offset
  // in this cycle. A grant dropped in RR by the kill of its select cycle frees
  // it one cycle after the reservation.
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
  end

  assign iss_mdu_slot_free = slot_free;

  // DIVIDES AHEAD OF THE DIVIDER
  assign iss_mdu_div_pending = (rr_valid_q && rr_q.is_div) || (rc_valid_q && rc_q.is_div) ||
      (ex_valid_q && ex_is_div);

  // UNUSED INPUTS
  // rn_mdu forms the take of the divider's claim, the port uses only the op
  // of its payload, and an MDU entry has no third source.
  logic unused_inputs;
  assign unused_inputs = ^{
    prt_mdu_sel.mul_fix_kept,
    prt_mdu_sel.src3_tag,
    prt_mdu_sel.src_fix[MAX_SRC-1:2],
    prt_mdu_sel.src_spec[MAX_SRC-1:2],
    prt_mdu_sel.src_scrubbed_once[MAX_SRC-1:2],
    pld_mdu_rd_data.use_imm,
    pld_mdu_rd_data.imm,
    pld_mdu_rd_data.br_owner,
    pld_mdu_rd_data.br_tag,
    pld_mdu_rd_data.fmt,
    pld_mdu_rd_data.rm
  };

endmodule
