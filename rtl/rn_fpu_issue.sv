// FP port register read, correction stage and operand check, with revert and error event.
module rn_fpu_issue
  import rn_pkg::*;
  import rn_fpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input br_mask_t    rcv_all_kill_mask,
    input br_mask_t    rcv_all_clear_mask,
    input shadow_t     rpl_all_cancel,
    input shadow_t     rpl_all_confirm,

    input  sel_t     prt_fpu_sel,
    output ent_idx_t fpu_pld_rd_idx,
    input  payload_t pld_fpu_rd_data,
    input  logic     pld_fpu_rd_perr,

    output rd_req_t                          fpu_prf_rd_req,
    output rd_req_t            [MAX_SRC-1:0] fpu_fprf_rd_req,
    input  xdata_t             [MAX_SRC-1:0] byp_fpu_operand,
    input  logic               [MAX_SRC-1:0] byp_fpu_use_rf,
    input  ecc_flag_t                        prf_fpu_ecc,
    input  ecc_t                             prf_fpu_syndrome,
    input  xdata_t                           prf_fpu_fixed_data,
    input  ecc_flag_t          [MAX_SRC-1:0] fprf_fpu_ecc,
    input  ecc_t               [MAX_SRC-1:0] fprf_fpu_syndrome,
    input  xdata_t             [MAX_SRC-1:0] fprf_fpu_fixed_data,
    input  scrub_notice_pair_t               prf_fpu_scrub_notice,
    input  scrub_notice_pair_t               fprf_fpu_scrub_notice,

    output fpu_ex_t                 iss_exe_op_ex,
    output logic    [WBS_SLOTS-1:0] iss_fpu_slot_free,
    output logic                    iss_fpu_div_pending, // a divide in RR, RC or EX

    output ent_revert_t [1:0] fpu_prt_revert,
    output ent_hold_t         fpu_prt_hold,
    output err_event_t        fpu_all_err
);

  localparam part_idx_t PortIdx = part_idx_t'(PART_FP);

  // STAGE RECORDS
  // Branch mask and shadow close the RR, RC and EX records, where rn_port_stage finds them.
  typedef struct packed {
    ent_idx_t            idx;
    preg_t [MAX_SRC-1:0] src_tag;
    preg_t               dest_tag;
    rob_idx_t            rob_idx;
    logic                part;
    logic                is_div;
    logic                fix;                // corrected path
    logic [MAX_SRC-1:0]  src_fix;            // flipped sources already counted
    logic [MAX_SRC-1:0]  src_spec;           // woken under a shadow not yet resolved
    logic [MAX_SRC-1:0]  src_scrubbed_once;  // keep the fix bit past a scrub
    thread_t             thread;
    br_mask_t            br_mask;
    shadow_t             shadow;
  } op_rec_t;

  typedef struct packed {
    fp_op_t    op;
    fpu_unit_e unit;
    logic      perr;
  } ex_rec_t;

  // Corrected operands and their flags, registered at the end of RC
  typedef struct packed {
    xdata_t [MAX_SRC-1:0] operand;
    logic [MAX_SRC-1:0]   single_bit;
    logic [MAX_SRC-1:0]   double_bit;
    ecc_t [MAX_SRC-1:0]   syndrome;
  } fix_rec_t;

  typedef struct packed {
    ent_idx_t            idx;
    thread_t             thread;
    br_mask_t            br_mask;
    logic [MAX_SRC-1:0]  hold;
    logic [MAX_SRC-1:0]  src_scrubbed_once;
    preg_t [MAX_SRC-1:0] src_tag;
  } revert_rec_t;

  // Offset of a pipelined op's R1 slot from each stage it can be given back in
  localparam int RrSlotOfs = FP_SLOT_OFS - 1;
  localparam int RrFixSlotOfs = FP_FIX_SLOT_OFS - 1;
  localparam int RcSlotOfs = FP_FIX_SLOT_OFS - 2;
  localparam int ExSlotOfs = FP_SLOT_OFS - 2;

  // A payload with a parity error can hold any op and rounding mode. The units
  // see only ops and modes of their own, so a corrupt field is replaced here
  // and the machine check decides the result.
  function automatic ex_rec_t ex_decode(uop_e uop, fp_fmt_e fmt, fp_rm_e rm, logic is_div,
                                        logic perr);
    ex_rec_t rec;
    rec.perr   = perr;
    rec.op.uop = uop;
    rec.op.fmt = fmt;
    rec.op.rm  = (rm > RM_RMM) ? RM_RNE : rm;
    if (is_div) begin
      rec.op.uop = (uop == UOP_FSQRT) ? UOP_FSQRT : UOP_FDIV;
    end else if (!uop_is_fp(uop) || uop_is_fp_long(uop)) begin
      rec.op.uop = UOP_FSGNJ;
    end
    rec.unit = fpu_unit_of(rec.op.uop);
    return rec;
  endfunction

  // A scrub notice names a word of one file, and a source reads the file its class names.
  function automatic logic source_scrubbed(scrub_notice_pair_t int_notice,
                                           scrub_notice_pair_t fp_notice, preg_t tag);
    scrub_notice_pair_t notice;
    logic [1:0] hit;
    notice = tag_is_fp(tag) ? fp_notice : int_notice;
    for (int n = 0; n < 2; n++) begin
      hit[n] = notice[n].valid && (tag_idx(notice[n].tag) == tag_idx(tag));
    end
    return |hit;
  endfunction

  op_rec_t                     rr_d;
  logic                        rr_valid_q;
  op_rec_t                     rr_q;
  logic                        rr_load;
  logic                        rr_fix;
  logic                        rr_plain;
  logic                        rr_pipe;
  logic                        rr_dead;
  logic                        rr_flushed;
  logic                        rr_taken_q;
  logic                        rr_dropped;
  logic                        rr_dropped_pipe;

  logic                        rc_valid_q;
  op_rec_t                     rc_q;
  logic                        unused_rc_load;  // data enables do not wait for the kill
  ex_rec_t                     rc_pld_q;
  logic                        rc_pipe;
  logic                        rc_dead;
  logic                        rc_flushed;
  logic        [  MAX_SRC-1:0] rc_src_rf;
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
  logic        [  MAX_SRC-1:0] ex_src_fix;
  xdata_t      [  MAX_SRC-1:0] ex_operand;
  ecc_t        [  MAX_SRC-1:0] ex_syndrome;
  ecc_flag_t   [  MAX_SRC-1:0] ex_read_ecc;
  ecc_t        [  MAX_SRC-1:0] ex_read_syndrome;
  logic        [  MAX_SRC-1:0] ex_src_rf;
  logic        [  MAX_SRC-1:0] ex_src_single;
  logic        [  MAX_SRC-1:0] ex_src_double;
  logic                        ex_mcheck;
  logic                        ex_replay;
  logic        [  MAX_SRC-1:0] ex_single_named;
  logic        [  MAX_SRC-1:0] ex_logged;
  logic                        ex_err_found;
  logic                        ex_err_load;
  logic                        ex_is_div;
  logic                        pipe_start;
  logic                        div_start;

  ecc_flag_t   [  MAX_SRC-1:0] rc_read_ecc;
  ecc_t        [  MAX_SRC-1:0] rc_read_syndrome;
  xdata_t      [  MAX_SRC-1:0] rc_read_fixed;

  logic                        rr_cancelled;
  logic                        check_load;
  logic                        check_valid_q;  // check-only record in EX
  logic                        ex_cancelled;
  logic                        ex_check_mode;
  logic                        ex_check;
  logic        [  MAX_SRC-1:0] check_single;
  logic        [  MAX_SRC-1:0] check_named;
  logic        [  MAX_SRC-1:0] check_logged;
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
  always_comb begin
    rr_d.idx               = prt_fpu_sel.idx;
    rr_d.src_tag[0]        = prt_fpu_sel.src1_tag;
    rr_d.src_tag[1]        = prt_fpu_sel.src2_tag;
    rr_d.src_tag[2]        = prt_fpu_sel.src3_tag;
    rr_d.dest_tag          = prt_fpu_sel.dest_tag;
    rr_d.rob_idx           = prt_fpu_sel.rob_idx;
    rr_d.part              = prt_fpu_sel.part;
    rr_d.is_div            = prt_fpu_sel.kind.is_div;
    rr_d.fix               = prt_fpu_sel.fix;
    rr_d.src_fix           = prt_fpu_sel.src_fix;
    rr_d.src_spec          = prt_fpu_sel.src_spec;
    rr_d.src_scrubbed_once = prt_fpu_sel.src_scrubbed_once;
    rr_d.thread            = thread_of(prt_fpu_sel.thread);
    rr_d.br_mask           = prt_fpu_sel.br_mask;
    rr_d.shadow            = prt_fpu_sel.shadow;
  end

  // The grant stage takes the kill of the select cycle one cycle late, so
  // that the kill compare stays off the partition's pick.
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
      .prev_valid        (prt_fpu_sel.valid),
      .prev_thread       (rr_d.thread),
      .prev_rec          (rr_d),
      .stage_load        (rr_load),
      .stage_valid_q     (rr_valid_q),
      .stage_rec_q       (rr_q)
  );

  // Grant dropped by the late kill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rr_taken_q <= 1'b0;
    else rr_taken_q <= rr_load;
  end

  assign rr_dropped = rr_taken_q && !rr_valid_q;
  assign rr_dropped_pipe = rr_dropped && !rr_q.is_div;

  // CHECK-ONLY RECORD
  // A plain op that a cancel removes in RR still moves into EX, where its
  // register-file words are checked and nothing else is done.
  assign rr_cancelled = shadow_hit(rr_q.shadow, rpl_all_cancel);
  assign check_load = rr_plain && rr_cancelled && !rr_flushed && !br_killed(
      rr_q.br_mask, rcv_all_kill_mask
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) check_valid_q <= 1'b0;
    else check_valid_q <= check_load;
  end

  // RR READS
  // Source 0 of a conversion or move from integer names an integer register,
  // every other used source an FP one. An unused source names integer zero.
  assign fpu_pld_rd_idx = rr_q.idx;
  assign fpu_prf_rd_req.valid = rr_valid_q && !tag_is_fp(rr_q.src_tag[0]);
  assign fpu_prf_rd_req.tag = rr_q.src_tag[0];

  for (genvar s = 0; s < MAX_SRC; s++) begin : g_read
    assign fpu_fprf_rd_req[s].valid = rr_valid_q && tag_is_fp(rr_q.src_tag[s]);
    assign fpu_fprf_rd_req[s].tag   = rr_q.src_tag[s];
  end

  // RR INTO RC
  assign rr_fix   = rr_q.fix;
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

  assign rr_pld = ex_decode(
      pld_fpu_rd_data.uop, pld_fpu_rd_data.fmt, pld_fpu_rd_data.rm, rr_q.is_div, pld_fpu_rd_perr
  );

  always_ff @(posedge clk) begin
    if (rr_valid_q && rr_fix) rc_pld_q <= rr_pld;
  end

  // READ RESULTS BY FILE
  // The file of source 0 follows the class bit of its tag in the stage that
  // takes the read, RC for a corrected op and EX for a plain one.
  always_comb begin
    rc_read_ecc      = fprf_fpu_ecc;
    rc_read_syndrome = fprf_fpu_syndrome;
    rc_read_fixed    = fprf_fpu_fixed_data;
    if (!tag_is_fp(rc_q.src_tag[0])) begin
      rc_read_ecc[0]      = prf_fpu_ecc;
      rc_read_syndrome[0] = prf_fpu_syndrome;
      rc_read_fixed[0]    = prf_fpu_fixed_data;
    end
    ex_read_ecc      = fprf_fpu_ecc;
    ex_read_syndrome = fprf_fpu_syndrome;
    if (!tag_is_fp(ex_ctl_q.src_tag[0])) begin
      ex_read_ecc[0]      = prf_fpu_ecc;
      ex_read_syndrome[0] = prf_fpu_syndrome;
    end
  end

  // RC OPERANDS
  // The bypass choice made in RR applies here with this cycle's R1 and R2,
  // so a register-file operand takes the corrected word and a bypassed one
  // keeps the bypass data.
  always_comb begin
    for (int s = 0; s < MAX_SRC; s++) begin
      rc_src_rf[s] = byp_fpu_use_rf[s] && (rc_q.src_tag[s] != '0);
      rc_fix_d.operand[s] = byp_fpu_use_rf[s] ? rc_read_fixed[s] : byp_fpu_operand[s];
      rc_fix_d.single_bit[s] = rc_src_rf[s] && rc_read_ecc[s].single_bit;
      rc_fix_d.double_bit[s] = rc_src_rf[s] && rc_read_ecc[s].double_bit;
      rc_fix_d.syndrome[s] = rc_read_syndrome[s];
    end
  end

  // INTO EX
  // The partition selects only corrected ops in the cycle after a corrected
  // grant, so a plain op in RR and a corrected op in RC never meet here.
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
  // A corrected op takes only the uncorrectable flags of its RC words, so a
  // single-bit error never replays it.
  assign ex_flushed = thread_flushed(rob_all_flush, ex_ctl_q.thread);
  assign ex_run = ex_valid_q && !ex_flushed && !shadow_hit(ex_ctl_q.shadow, rpl_all_cancel);
  assign ex_killed = br_killed(ex_ctl_q.br_mask, rcv_all_kill_mask);
  assign ex_live = ex_run && !ex_killed;

  assign ex_fix = ex_ctl_q.fix;
  assign ex_src_fix = ex_ctl_q.src_fix;
  assign ex_syndrome = ex_fix ? ex_fix_q.syndrome : ex_read_syndrome;

  always_comb begin
    for (int s = 0; s < MAX_SRC; s++) begin
      ex_operand[s] = ex_fix ? ex_fix_q.operand[s] : byp_fpu_operand[s];
      ex_src_rf[s] = !ex_fix && byp_fpu_use_rf[s] && (ex_ctl_q.src_tag[s] != '0);
      ex_src_single[s] = ex_src_rf[s] && ex_read_ecc[s].single_bit;
      ex_src_double[s] = (ex_src_rf[s] && ex_read_ecc[s].double_bit) ||
          (ex_fix && ex_fix_q.double_bit[s]);
    end
  end

  assign ex_mcheck = ex_q.perr || (|ex_src_double);
  assign ex_replay = !ex_mcheck && (|ex_src_single);

  // SINGLE-BIT SOURCES
  // Every flipped source is named, on the corrected path only those that did
  // not send the op there. A register read by several sources is named once.
  always_comb begin
    ex_single_named = ex_fix ? (ex_fix_q.single_bit & ~ex_src_fix) : ex_src_single;
    ex_single_named &= ~ex_src_double;
    check_single = ex_src_single & ~ex_ctl_q.src_spec;
    check_named  = check_single;
    for (int s = 1; s < MAX_SRC; s++) begin
      for (int t = 0; t < s; t++) begin
        if (ex_ctl_q.src_tag[t] == ex_ctl_q.src_tag[s]) begin
          if (ex_single_named[t]) ex_single_named[s] = 1'b0;
          if (check_named[t]) check_named[s] = 1'b0;
        end
      end
    end
  end

  // Logged source
  always_comb begin
    ex_logged = '0;
    check_logged = '0;
    for (int s = MAX_SRC - 1; s >= 0; s--) begin
      if (ex_mcheck ? ex_src_double[s] : ex_single_named[s]) ex_logged = MAX_SRC'(1) << s;
      if (check_named[s]) check_logged = MAX_SRC'(1) << s;
    end
  end

  assign ex_err_found = ex_mcheck || (|ex_single_named);
  assign ex_err_load = (ex_valid_q || check_valid_q) && ex_err_found;

  // The payload may be corrupt under a parity error, so the op kind comes
  // from the CAM-side kind bit and the payload only picks the unit and variant.
  assign ex_is_div = ex_ctl_q.is_div;

  assign pipe_start = ex_live && !ex_is_div && !ex_replay;
  assign div_start = ex_run && ex_is_div && !ex_replay;

  // CHECK OF A SQUASHED OP
  // A check-only record, or a plain op that a cancel removes in EX, checks
  // only the sources that were final at its select. A speculative source is
  // bypassed or reads a word that its producer has not written yet.
  assign ex_cancelled = ex_valid_q && shadow_hit(ex_ctl_q.shadow, rpl_all_cancel);
  assign ex_check_mode = check_valid_q || ex_cancelled;
  assign ex_check = ex_check_mode && !ex_fix && !ex_flushed && !ex_killed;

  // The entry can be granted again in the cycle after an RR squash, when the
  // fill notice of its load came with the cancel. That reissue reads the
  // register again and finds the flip itself, so the check is dropped here,
  // ahead of the flops, and its revert, hold and event leave from flops.
  assign check_regrant = prt_fpu_sel.valid && (prt_fpu_sel.idx == ex_ctl_q.idx);
  assign check_found = ex_check && (|check_single) && !check_regrant;

  // TO THE EXECUTE UNITS
  always_comb begin
    iss_exe_op_ex.valid      = ex_valid_q;
    iss_exe_op_ex.killed     = ex_killed;
    iss_exe_op_ex.pipe_start = pipe_start;
    iss_exe_op_ex.div_start  = div_start;
    iss_exe_op_ex.is_div     = ex_is_div;
    iss_exe_op_ex.unit       = ex_q.unit;
    iss_exe_op_ex.idx        = ex_ctl_q.idx;
    iss_exe_op_ex.dest_tag   = ex_ctl_q.dest_tag;
    iss_exe_op_ex.rob_idx    = ex_ctl_q.rob_idx;
    iss_exe_op_ex.part       = ex_ctl_q.part;
    iss_exe_op_ex.thread     = ex_ctl_q.thread;
    iss_exe_op_ex.br_mask    = ex_ctl_q.br_mask;
    iss_exe_op_ex.mcheck     = ex_mcheck;
    iss_exe_op_ex.op         = ex_q.op;
    iss_exe_op_ex.operand    = ex_operand;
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
      revert_q.src_tag           <= ex_ctl_q.src_tag;
    end
  end

  // A flip read in the two cycles before the scrub's write of its register is the one that
  // the scrub corrected, so that source reissues on the normal path. A source whose notice
  // was spent keeps its fix bit, because a bit that flips back would bring the op here again.
  logic [MAX_SRC-1:0] revert_fix;

  for (genvar s = 0; s < MAX_SRC; s++) begin : g_revert_fix
    assign revert_fix[s] = revert_q.hold[s] && (revert_q.src_scrubbed_once[s] || !source_scrubbed(
        prf_fpu_scrub_notice, fprf_fpu_scrub_notice, revert_q.src_tag[s]
    ));
  end

  assign fpu_prt_revert[0].valid = revert_valid_q && !thread_flushed(
      rob_all_flush, revert_q.thread
  ) && !br_killed(
      revert_q.br_mask, rcv_all_kill_mask
  );
  assign fpu_prt_revert[0].idx = revert_q.idx;
  assign fpu_prt_revert[0].fix = revert_fix;
  assign fpu_prt_revert[1] = '0;

  assign fpu_prt_hold.valid = hold_valid_q;
  assign fpu_prt_hold.idx = revert_q.idx;

  // ERROR EVENT
  // The logged register is the uncorrectable one, or else the first single-bit
  // source named. A parity error logs no register. A check names its flipped
  // final sources and no uncorrectable finding, which the reissue finds again,
  // and cancels no epoch. The class bit of every tag names the file.
  always_comb begin
    err_d = '0;
    if (ex_check_mode) begin
      err_d.valid = check_found;
      err_d.kind = ERR_ECC_SINGLE;
      err_d.replay = 1'b0;
      err_d.single_valid = check_named;
      for (int s = 0; s < MAX_SRC; s++) begin
        if (check_logged[s]) begin
          err_d.tag = ex_ctl_q.src_tag[s];
          err_d.syndrome = ex_syndrome[s];
        end
      end
    end else begin
      err_d.valid = ex_run && ex_err_found && !ex_killed;
      err_d.kind = ex_q.perr ? ERR_PARITY : (ex_mcheck ? ERR_ECC_DOUBLE : ERR_ECC_SINGLE);
      err_d.replay = ex_replay;
      err_d.single_valid = ex_single_named;
      for (int s = 0; s < MAX_SRC; s++) begin
        if (ex_logged[s] && !ex_q.perr) begin
          err_d.tag = ex_ctl_q.src_tag[s];
          err_d.syndrome = ex_syndrome[s];
        end
      end
    end
    err_d.part = PortIdx;
    err_d.idx = ex_ctl_q.idx;
    err_d.rob_idx = ex_ctl_q.rob_idx;
    err_d.single_tag = ex_ctl_q.src_tag;
    err_d.single_syndrome = ex_syndrome;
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
    fpu_all_err       = err_data_q;
    fpu_all_err.valid = err_valid_q;
  end

  // WRITE-SLOT GIVE-BACK
  // A pipelined op squashed in RR, RC or EX frees its reserved slot, by its
  // offset in this cycle. A grant dropped in RR by the kill of its select
  // cycle frees it one cycle after the reservation.
  assign rr_pipe = rr_valid_q && !rr_q.is_div;
  assign rc_pipe = rc_valid_q && !rc_q.is_div;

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
    slot_free[RrSlotOfs] |= rr_pipe && !rr_fix && rr_dead;
    slot_free[RrFixSlotOfs] |= rr_pipe && rr_fix && rr_dead;
    slot_free[RrSlotOfs] |= rr_dropped_pipe && !rr_fix;
    slot_free[RrFixSlotOfs] |= rr_dropped_pipe && rr_fix;
    slot_free[RcSlotOfs] |= rc_pipe && rc_dead;
    slot_free[ExSlotOfs] |= ex_valid_q && !ex_is_div && !pipe_start;
  end

  assign iss_fpu_slot_free = slot_free;

  // DIVIDES AHEAD OF THE DIVIDER
  assign iss_fpu_div_pending = (rr_valid_q && rr_q.is_div) || (rc_valid_q && rc_q.is_div) ||
      (ex_valid_q && ex_is_div);

  // UNUSED INPUTS
  // rn_fpu forms the take of the divider's claim, and the port uses only the
  // op of its payload.
  logic unused_inputs;
  assign unused_inputs = ^{
    prt_fpu_sel.mul_fix_kept,
    prt_fpu_sel.kind.is_mul,
    prt_fpu_sel.kind.is_load,
    prt_fpu_sel.kind.is_pc,
    pld_fpu_rd_data.use_imm,
    pld_fpu_rd_data.imm,
    pld_fpu_rd_data.br_owner,
    pld_fpu_rd_data.br_tag
  };

endmodule
