// Integer ALU port from RR to R2, with branch resolution on ALU0 and ALU1.
module rn_alu
  import rn_pkg::*;
#(
    parameter int   ALU_ID        = 0,
    parameter logic HAS_BRANCH    = 1'b1,
    parameter int   NUM_R1_COPIES = NUM_ALU + 2  // R1 copies for the readers of the bypass
) (
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input br_mask_t rcv_all_kill_mask,
    input br_mask_t rcv_all_clear_mask,
    input shadow_t rpl_all_cancel,
    input shadow_t rpl_all_confirm,

    input  sel_t     prt_alu_sel,
    output ent_idx_t alu_pld_rd_idx,
    input  payload_t pld_alu_rd_data,
    input  logic     pld_alu_rd_perr,

    output rd_req_t            [1:0] alu_prf_rd_req,
    output logic               [1:0] alu_byp_fix,
    input  xdata_t             [1:0] byp_alu_operand,
    input  logic               [1:0] byp_alu_use_rf,
    input  ecc_flag_t          [1:0] prf_alu_ecc,
    input  ecc_t               [1:0] prf_alu_syndrome,
    input  scrub_notice_pair_t       prf_alu_scrub_notice,

    output pc_req_t    alu_fe_pc_req,
    input  pc_rsp_t    fe_alu_pc_rsp,
    output br_result_t alu_rcv_result,

    output tag_valid_t                     alu_all_wb_ex,
    output wb_t                            alu_all_wb_r1,
    output wb_t        [NUM_R1_COPIES-1:0] alu_byp_r1_copy,
    output wb_t                            alu_all_wb_r2,
    output cmp_t                           alu_rob_cmp,

    output port_open_t         alu_prt_open,
    output ent_release_t [1:0] alu_prt_release,
    output ent_revert_t  [1:0] alu_prt_revert,
    output ent_hold_t          alu_prt_hold,
    output err_event_t         alu_all_err
);

  // STAGE RECORDS
  // Branch mask and shadow close every control record, where rn_port_stage finds them.
  typedef struct packed {
    ent_idx_t   idx;
    preg_t      src1_tag;
    preg_t      src2_tag;
    preg_t      dest_tag;
    rob_idx_t   rob_idx;
    logic       part;
    logic       fix;                // corrected path, through RC
    logic [1:0] src_fix;            // sources whose flip sent the op to the corrected path
    logic [1:0] src_spec;           // sources woken under a shadow not yet resolved
    logic [1:0] src_scrubbed_once;  // sources that keep their fix bit past a scrub
    thread_t    thread;
    br_mask_t   br_mask;
    shadow_t    shadow;
  } op_rec_t;

  // Taken in RR, carried through RC by a corrected op
  typedef struct packed {
    payload_t payload;
    logic     perr;
    pc_rsp_t  pc;
  } rc_rec_t;

  // The read flags of a corrected op belong to RC and are carried into EX.
  typedef struct packed {
    payload_t   payload;
    logic       perr;
    pc_rsp_t    pc;
    xdata_t     link;        // PC plus 4
    logic [1:0] single_bit;
    logic [1:0] double_bit;
    ecc_t [1:0] syndrome;
  } ex_rec_t;

  typedef struct packed {
    ent_idx_t idx;
    preg_t    dest_tag;
    rob_idx_t rob_idx;
    logic     part;
    thread_t  thread;
    br_mask_t br_mask;
    shadow_t  shadow;
  } r1_ctl_t;

  // Error event as registered at the end of EX. The logged register is taken
  // from the two sources behind the flops, so that the late flags select one
  // bit here and not the whole tag and syndrome.
  typedef struct packed {
    err_kind_e   kind;
    logic        replay;
    logic        log_src;       // source of the logged register
    ent_idx_t    idx;
    rob_idx_t    rob_idx;
    logic [1:0]  single_valid;
    preg_t [1:0] src_tag;
    ecc_t [1:0]  syndrome;
    thread_t     thread;
  } err_field_t;

  typedef struct packed {
    logic        replay;             // single-bit operand error, reverted instead of completed
    logic [1:0]  fix;                // sources with a single-bit error alone
    logic [1:0]  src_scrubbed_once;
    preg_t [1:0] src_tag;
    logic        mcheck;
    xdata_t      result;
  } r1_rec_t;

  localparam part_idx_t PortIdx = part_idx_t'(ALU_ID);

  op_rec_t          rr_d;
  logic             rr_valid_q;
  op_rec_t          rr_q;
  logic             rr_load;
  logic             rc_load;

  logic             rc_valid_q;
  op_rec_t          rc_ctl_q;
  rc_rec_t          rc_q;
  logic       [1:0] rc_src_rf;

  logic             ex_from_rr;
  logic             ex_from_rc;
  logic             ex_in_valid;
  op_rec_t          ex_in_rec;
  logic             ex_valid_q;
  op_rec_t          ex_ctl_q;
  ex_rec_t          ex_q;
  logic             ex_live;

  logic       [1:0] ex_src_rf;
  logic       [1:0] ex_src_single;
  logic       [1:0] ex_src_double;
  ecc_t       [1:0] ex_src_syndrome;
  logic       [1:0] ex_single_only;
  logic       [1:0] ex_single_new;
  logic       [1:0] ex_single_named;
  logic             ex_same_reg;
  logic             ex_mcheck;
  logic             ex_replay;
  logic             ex_err_src;  // source of the logged register
  pc_rsp_t          ex_pc_next;
  xdata_t           ex_link_next;
  xdata_t           ex_imm;
  // The immediate is extended ahead of the EX flops, so that its sign bit
  // does not drive the upper half of both adders from one flop. keep stops
  // synthesis from joining the copies.
  (* keep *)xdata_t           ex_imm_q;
  xdata_t           ex_alu_result;

  r1_ctl_t          r1_d;
  logic             r1_valid_q;
  r1_ctl_t          r1_ctl_q;
  r1_rec_t          r1_q;
  logic             r1_load;
  logic             ex_load;
  xdata_t           r1_result_next;
  logic             r1_write_next;
  logic             r1_cancelled;
  logic             r1_flushed;
  logic             r1_squash;
  logic             r1_complete;
  logic             r1_revert;
  logic       [1:0] r1_revert_fix;

  logic             r2_valid_q;
  preg_t            r2_tag_q;
  xdata_t           r2_data_q;
  logic             err_valid_d;
  err_field_t       err_d;
  logic             err_valid_q;
  err_field_t       err_q;

  // Check-only records of plain ops that a cancel removed after their read
  logic             ex_check_q;  // check-only record in EX, squashed in RR
  logic             ex_cancelled;
  logic             ex_check;
  logic             r1_check_q;  // check-only record in R1 that found a single-bit error
  ent_idx_t         r1_check_idx_q;
  thread_t          r1_check_thread_q;
  br_mask_t         r1_check_mask_q;
  logic             ex_regrant;
  logic       [1:0] ex_check_single;
  logic       [1:0] ex_check_named;
  logic       [1:0] r1_check_fix_q;

  // SELECT INTO RR
  assign rr_d = '{
          idx: prt_alu_sel.idx,
          src1_tag: prt_alu_sel.src1_tag,
          src2_tag: prt_alu_sel.src2_tag,
          dest_tag: prt_alu_sel.dest_tag,
          rob_idx: prt_alu_sel.rob_idx,
          part: prt_alu_sel.part,
          fix: prt_alu_sel.fix,
          src_fix: prt_alu_sel.fix ? prt_alu_sel.src_fix[1:0] : 2'b00,
          src_spec: prt_alu_sel.src_spec[1:0],
          src_scrubbed_once: prt_alu_sel.src_scrubbed_once[1:0],
          thread: thread_of(prt_alu_sel.thread),
          br_mask: prt_alu_sel.br_mask,
          shadow: prt_alu_sel.shadow
      };

  // The grant may be killed in its own select cycle. RR drops it one cycle
  // later, so that the kill compare stays off the partition's pick. A
  // partition never grants an entry of a flushed thread or one whose shadow
  // meets the cancel of the select cycle, so RR tests neither.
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
      .prev_valid        (prt_alu_sel.valid),
      .prev_thread       (rr_d.thread),
      .prev_rec          (rr_d),
      .stage_load        (rr_load),
      .stage_valid_q     (rr_valid_q),
      .stage_rec_q       (rr_q)
  );

  // The multiply field and the third source of a grant are low on the ALU partitions.
  logic sel_unused;
  assign sel_unused = prt_alu_sel.mul_fix_kept ^ (^prt_alu_sel.src3_tag) ^ prt_alu_sel.src_fix[2] ^
      prt_alu_sel.src_spec[2] ^ prt_alu_sel.src_scrubbed_once[2];

  // PC READ
  // A grant killed in its select cycle still asks, and its answer is not used.
  assign alu_fe_pc_req.valid = HAS_BRANCH && prt_alu_sel.valid && prt_alu_sel.kind.is_pc;
  assign alu_fe_pc_req.rob_idx = prt_alu_sel.rob_idx;
  assign alu_fe_pc_req.thread = rr_d.thread;

  // RR READS
  assign alu_pld_rd_idx = rr_q.idx;
  assign alu_prf_rd_req[0].valid = rr_valid_q;
  assign alu_prf_rd_req[0].tag = rr_q.src1_tag;
  assign alu_prf_rd_req[1].valid = rr_valid_q;
  assign alu_prf_rd_req[1].tag = rr_q.src2_tag;
  assign alu_byp_fix = {2{rr_valid_q && rr_q.fix}};

  // RR INTO RC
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
      .prev_valid        (rr_valid_q && rr_q.fix),
      .prev_thread       (rr_q.thread),
      .prev_rec          (rr_q),
      .stage_load        (rc_load),
      .stage_valid_q     (rc_valid_q),
      .stage_rec_q       (rc_ctl_q)
  );

  always_ff @(posedge clk) begin
    if (rr_valid_q && rr_q.fix) begin
      rc_q.payload <= pld_alu_rd_data;
      rc_q.perr    <= pld_alu_rd_perr;
      rc_q.pc      <= HAS_BRANCH ? fe_alu_pc_rsp : '0;
    end
  end

  // RC OPERAND CHECK
  // The corrected operand itself is formed and registered in rn_bypass. The
  // flags go on to EX, where they are reported but never replay.
  assign rc_src_rf[0] = byp_alu_use_rf[0] && (rc_ctl_q.src1_tag != '0);
  assign rc_src_rf[1] = byp_alu_use_rf[1] && (rc_ctl_q.src2_tag != '0) && !rc_q.payload.use_imm;

  // RR OR RC INTO EX
  // The partition never selects a plain op in the cycle after a corrected one,
  // so at most one of the two is valid.
  assign ex_from_rc = rc_valid_q;
  assign ex_from_rr = rr_valid_q && !rr_q.fix;
  assign ex_in_valid = ex_from_rc || ex_from_rr;
  assign ex_in_rec = ex_from_rc ? rc_ctl_q : rr_q;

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
      .stage_load        (ex_load),
      .stage_valid_q     (ex_valid_q),
      .stage_rec_q       (ex_ctl_q)
  );

  // SQUASHED CHECK
  // A plain RR record that a cancel squashes still takes its register-file
  // words through the check. It enters EX as a check-only record, which
  // executes nothing (ex_valid_q stays low). Kill and flush drop it as they
  // drop any record. A corrected op takes no check record.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ex_check_q <= 1'b0;
    else
      ex_check_q <= ex_from_rr && shadow_hit(
          rr_q.shadow, rpl_all_cancel
      ) && !thread_flushed(
          rob_all_flush, rr_q.thread
      ) && !br_killed(
          rr_q.br_mask, rcv_all_kill_mask
      );
  end

  // PC plus 4 is formed on the way into EX, because the adder would otherwise
  // lengthen EX for no operand.
  assign ex_pc_next = ex_from_rc ? rc_q.pc : (HAS_BRANCH ? fe_alu_pc_rsp : '0);

  // The carries of the increment are a prefix AND over the word address,
  // written out and kept, because synthesis was seen to turn a constant add
  // into a ripple chain that misses the clock.
  localparam int WordAddrW = XLEN - 2;
  localparam int IncLevels = $clog2(WordAddrW);

  (* keep *) logic [IncLevels:0][WordAddrW-1:0] ex_inc_all_ones;

  assign ex_inc_all_ones[0] = ex_pc_next.pc[XLEN-1:2];
  for (genvar l = 0; l < IncLevels; l++) begin : g_inc_level
    localparam int Span = 1 << l;
    for (genvar i = 0; i < WordAddrW; i++) begin : g_bit
      if (i >= Span) begin : g_merge
        assign ex_inc_all_ones[l+1][i] = ex_inc_all_ones[l][i] && ex_inc_all_ones[l][i-Span];
      end else begin : g_pass
        assign ex_inc_all_ones[l+1][i] = ex_inc_all_ones[l][i];
      end
    end
  end

  assign ex_link_next = {
    ex_pc_next.pc[XLEN-1:2] ^ {ex_inc_all_ones[IncLevels][WordAddrW-2:0], 1'b1}, ex_pc_next.pc[1:0]
  };

  // The RC flags are read in EX only for a corrected op.
  always_ff @(posedge clk) begin
    if (ex_in_valid) begin
      ex_q.payload    <= ex_from_rc ? rc_q.payload : pld_alu_rd_data;
      ex_q.perr       <= ex_from_rc ? rc_q.perr : pld_alu_rd_perr;
      ex_q.pc         <= ex_pc_next;
      ex_q.link       <= ex_link_next;
      ex_q.single_bit <= rc_src_rf & {prf_alu_ecc[1].single_bit, prf_alu_ecc[0].single_bit};
      ex_q.double_bit <= rc_src_rf & {prf_alu_ecc[1].double_bit, prf_alu_ecc[0].double_bit};
      ex_q.syndrome   <= prf_alu_syndrome;
      ex_imm_q        <= XLEN'($signed(ex_from_rc ? rc_q.payload.imm : pld_alu_rd_data.imm));
    end
  end

  // EXECUTE
  // The R1 stage register loads exactly the live EX record.
  assign ex_live = r1_load;

  assign ex_imm  = ex_imm_q;

  rn_alu_exec u_exec (
      .clk           (clk),
      .op_load       (ex_in_valid),
      .uop_next      (ex_from_rc ? rc_q.payload.uop : pld_alu_rd_data.uop),
      .use_imm_next  (ex_from_rc ? rc_q.payload.use_imm : pld_alu_rd_data.use_imm),
      .shamt_imm_next(ex_from_rc ? rc_q.payload.imm[5:0] : pld_alu_rd_data.imm[5:0]),
      .src1_ex       (byp_alu_operand[0]),
      .src2_ex       (byp_alu_operand[1]),
      .pc_ex         (ex_q.pc.pc),
      .link_ex       (ex_q.link),
      .imm_ex        (ex_imm),
      .result_ex     (ex_alu_result)
  );

  // OPERAND CHECK
  // Only a register-file operand with a real tag is checked. A corrected op
  // brings its flags from RC, and a flip on a source that sent it there was
  // counted when first found, so that source is not named again.
  assign ex_src_rf[0] = byp_alu_use_rf[0] && (ex_ctl_q.src1_tag != '0);
  assign ex_src_rf[1] = byp_alu_use_rf[1] && (ex_ctl_q.src2_tag != '0) && !ex_q.payload.use_imm;

  always_comb begin
    if (ex_ctl_q.fix) begin
      ex_src_single   = ex_q.single_bit;
      ex_src_double   = ex_q.double_bit;
      ex_src_syndrome = ex_q.syndrome;
    end else begin
      ex_src_single   = ex_src_rf & {prf_alu_ecc[1].single_bit, prf_alu_ecc[0].single_bit};
      ex_src_double   = ex_src_rf & {prf_alu_ecc[1].double_bit, prf_alu_ecc[0].double_bit};
      ex_src_syndrome = prf_alu_syndrome;
    end
  end

  assign ex_mcheck = ex_q.perr || (|ex_src_double);
  assign ex_single_only = ex_src_single & ~ex_src_double;
  assign ex_replay = !ex_ctl_q.fix && !ex_mcheck && (|ex_single_only);

  // Both sources on one register name it once.
  assign ex_same_reg = ex_ctl_q.src1_tag == ex_ctl_q.src2_tag;
  assign ex_single_new = ex_single_only & ~ex_ctl_q.src_fix;
  assign ex_single_named[0] = ex_single_new[0];
  assign ex_single_named[1] = ex_single_new[1] && !(ex_single_only[0] && ex_same_reg);

  // A check-only record logs its first named single-bit source, since its
  // double-bit and parity findings are left to the reissue.
  assign ex_err_src = ex_check ? !ex_check_named[0] :
      ((|ex_src_double) ? !ex_src_double[0] : !ex_single_named[0]);

  // CHECK-ONLY RECORD
  // A plain EX record that a cancel squashes keeps its check and becomes a
  // check-only record on the way into R1, as does one that came in from RR.
  // It checks only the sources that were final at its grant. A source woken
  // under a shadow not yet resolved is on the bypass, or it read a word that
  // its producer has not written, whose flip is of no use to the reissue.
  assign ex_check_single = ex_single_only & ~ex_ctl_q.src_spec;
  assign ex_check_named[0] = ex_check_single[0];
  assign ex_check_named[1] = ex_check_single[1] && !(ex_check_single[0] && ex_same_reg);

  assign ex_cancelled = shadow_hit(ex_ctl_q.shadow, rpl_all_cancel);
  assign ex_check = (ex_check_q || (ex_valid_q && !ex_ctl_q.fix && ex_cancelled)) &&
      !thread_flushed(
      rob_all_flush, ex_ctl_q.thread
  ) && !br_killed(
      ex_ctl_q.br_mask, rcv_all_kill_mask
  );

  // Only a record that found a single-bit error moves on, and it drops when
  // its entry is granted again in this cycle, which a fill notice taken in the
  // cancel cycle allows. The reissue then reads the register and finds the
  // error itself. The compare sits behind the pick, so that the revert, the
  // hold and the error event all leave R1 straight from flops.
  assign ex_regrant = prt_alu_sel.valid && (prt_alu_sel.idx == ex_ctl_q.idx);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) r1_check_q <= 1'b0;
    else r1_check_q <= ex_check && (|ex_check_single) && !ex_regrant;
  end

  always_ff @(posedge clk) begin
    r1_check_idx_q    <= ex_ctl_q.idx;
    r1_check_thread_q <= ex_ctl_q.thread;
    r1_check_mask_q   <= br_cleared(ex_ctl_q.br_mask, rcv_all_clear_mask);
    r1_check_fix_q    <= ex_check_single;
  end

  // EARLY TAG FOR THE BYPASS
  // Kill, flush and cancel stay off this tag. A consumer that matches a dying
  // producer is younger or in its shadow, so it dies in the same cycle.
  assign alu_all_wb_ex.valid = ex_valid_q && (ex_ctl_q.dest_tag != '0);
  assign alu_all_wb_ex.tag = ex_ctl_q.dest_tag;

  // EX INTO R1
  assign r1_d = '{
          idx: ex_ctl_q.idx,
          dest_tag: ex_ctl_q.dest_tag,
          rob_idx: ex_ctl_q.rob_idx,
          part: ex_ctl_q.part,
          thread: ex_ctl_q.thread,
          br_mask: ex_ctl_q.br_mask,
          shadow: ex_ctl_q.shadow
      };

  rn_port_stage #(
      .REC_W($bits(r1_ctl_t))
  ) u_r1_stage (
      .clk               (clk),
      .rst_n             (rst_n),
      .rob_all_flush     (rob_all_flush),
      .rcv_all_kill_mask (rcv_all_kill_mask),
      .rcv_all_clear_mask(rcv_all_clear_mask),
      .rpl_all_cancel    (rpl_all_cancel),
      .rpl_all_confirm   (rpl_all_confirm),
      .prev_valid        (ex_valid_q),
      .prev_thread       (r1_d.thread),
      .prev_rec          (r1_d),
      .stage_load        (r1_load),
      .stage_valid_q     (r1_valid_q),
      .stage_rec_q       (r1_ctl_q)
  );

  assign r1_result_next = ex_mcheck ? '0 : ex_alu_result;

  // The R1 data flops load in every cycle and are read only beside a valid R1
  // record, so that the late cancel and kill reach only the valid flops of R1,
  // the branch result and the error event, and no enable spans the result and
  // its copies. The fix bits and source tags serve a check-only record too.
  always_ff @(posedge clk) begin
    r1_q.replay            <= ex_replay;
    r1_q.mcheck            <= ex_mcheck;
    r1_q.result            <= r1_result_next;
    r1_q.fix               <= ex_single_only;
    r1_q.src_scrubbed_once <= ex_ctl_q.src_scrubbed_once;
    r1_q.src_tag           <= {ex_ctl_q.src2_tag, ex_ctl_q.src1_tag};
  end

  // R1 COPIES FOR THE BYPASS
  // Each reader group of the bypass takes its own copy of the R1 record, so
  // that the copy feeding this port's own operands drives nothing else. keep
  // stops synthesis from merging the copies. Each copy equals the write record
  // below, and the cancel of the R1 cycle is applied behind the flops as there.
  (* keep *)logic   [NUM_R1_COPIES-1:0] r1_copy_write_q;  // write before the cancel
  (* keep *)preg_t  [NUM_R1_COPIES-1:0] r1_copy_tag_q;
  (* keep *)xdata_t [NUM_R1_COPIES-1:0] r1_copy_data_q;

  assign r1_write_next = r1_load && !ex_replay && (ex_ctl_q.dest_tag != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) r1_copy_write_q <= '0;
    else r1_copy_write_q <= {NUM_R1_COPIES{r1_write_next}};
  end

  // The tag copies load with the R1 record, which holds the write tag.
  always_ff @(posedge clk) begin
    if (ex_valid_q) r1_copy_tag_q <= {NUM_R1_COPIES{ex_ctl_q.dest_tag}};
  end

  always_ff @(posedge clk) begin
    r1_copy_data_q <= {NUM_R1_COPIES{r1_result_next}};
  end

  for (genvar k = 0; k < NUM_R1_COPIES; k++) begin : g_r1_copy
    assign alu_byp_r1_copy[k].valid = r1_copy_write_q[k] && !r1_cancelled;
    assign alu_byp_r1_copy[k].tag   = r1_copy_tag_q[k];
    assign alu_byp_r1_copy[k].data  = r1_copy_data_q[k];
  end

  // BRANCH OUTCOME
  if (HAS_BRANCH) begin : g_branch
    logic       taken_ex;
    xdata_t     next_pc_ex;
    logic       mispredict_ex;
    br_result_t result_d;
    logic       result_valid_q;
    br_result_t result_q;

    // A compare never takes the immediate, so the unit reads the register operand.
    rn_branch_unit u_branch (
        .clk            (clk),
        .op_load        (ex_in_valid),
        .uop_next       (ex_from_rc ? rc_q.payload.uop : pld_alu_rd_data.uop),
        .src1_ex        (byp_alu_operand[0]),
        .src2_ex        (byp_alu_operand[1]),
        .pc_ex          (ex_q.pc.pc),
        .fall_through_ex(ex_q.link),
        .imm_ex         (ex_imm),
        .pred_next_pc_ex(ex_q.pc.pred_next_pc),
        .taken_ex       (taken_ex),
        .next_pc_ex     (next_pc_ex),
        .mispredict_ex  (mispredict_ex)
    );

    always_comb begin
      result_d            = '0;
      result_d.valid      = ex_live && ex_q.payload.br_owner && !ex_mcheck && !ex_replay;
      result_d.rob_idx    = ex_ctl_q.rob_idx;
      result_d.br_tag     = ex_q.payload.br_tag;
      result_d.br_mask    = br_cleared(ex_ctl_q.br_mask, rcv_all_clear_mask);
      result_d.shadow     = shadow_confirmed(ex_ctl_q.shadow, rpl_all_confirm);
      result_d.mispredict = mispredict_ex;
      result_d.taken      = taken_ex;
      result_d.next_pc    = next_pc_ex;
      result_d.thread     = ex_ctl_q.thread;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) result_valid_q <= 1'b0;
      else result_valid_q <= result_d.valid;
    end

    always_ff @(posedge clk) begin
      if (ex_valid_q) result_q <= result_d;
    end

    always_comb begin
      alu_rcv_result       = result_q;
      alu_rcv_result.valid = result_valid_q;
    end
  end else begin : g_no_branch
    assign alu_rcv_result = '0;
  end

  // ERROR EVENT
  assign err_valid_d = (ex_live && (ex_mcheck || (|ex_single_named))) ||
      (ex_check && (|ex_check_single) && !ex_regrant);

  // The event of a check-only record reports its single-bit sources alone and
  // cancels no read epoch, because every consumer of the op's broadcast is in
  // the same cancel.
  always_comb begin
    if (ex_check) err_d.kind = ERR_ECC_SINGLE;
    else if (ex_q.perr) err_d.kind = ERR_PARITY;
    else if (|ex_src_double) err_d.kind = ERR_ECC_DOUBLE;
    else err_d.kind = ERR_ECC_SINGLE;
    err_d.replay       = ex_replay && !ex_check;
    err_d.log_src      = ex_err_src;
    err_d.idx          = ex_ctl_q.idx;
    err_d.rob_idx      = ex_ctl_q.rob_idx;
    err_d.single_valid = ex_check ? ex_check_named : ex_single_named;
    err_d.src_tag      = {ex_ctl_q.src2_tag, ex_ctl_q.src1_tag};
    err_d.syndrome     = ex_src_syndrome;
    err_d.thread       = ex_ctl_q.thread;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) err_valid_q <= 1'b0;
    else err_valid_q <= err_valid_d;
  end

  always_ff @(posedge clk) begin
    err_q <= err_d;
  end

  // A parity event logs no register.
  always_comb begin
    alu_all_err                      = '0;
    alu_all_err.valid                = err_valid_q;
    alu_all_err.kind                 = err_q.kind;
    alu_all_err.replay               = err_q.replay;
    alu_all_err.part                 = PortIdx;
    alu_all_err.idx                  = err_q.idx;
    alu_all_err.rob_idx              = err_q.rob_idx;
    alu_all_err.single_valid[1:0]    = err_q.single_valid;
    alu_all_err.single_tag[1:0]      = err_q.src_tag;
    alu_all_err.single_syndrome[1:0] = err_q.syndrome;
    alu_all_err.thread               = err_q.thread;
    if (err_q.kind != ERR_PARITY) begin
      alu_all_err.tag      = err_q.src_tag[err_q.log_src];
      alu_all_err.syndrome = err_q.syndrome[err_q.log_src];
    end
  end

  // R1 WRITE, COMPLETION AND RELEASE
  assign r1_flushed = thread_flushed(rob_all_flush, r1_ctl_q.thread);
  assign r1_cancelled = shadow_hit(r1_ctl_q.shadow, rpl_all_cancel);
  assign r1_squash = r1_flushed || br_killed(r1_ctl_q.br_mask, rcv_all_kill_mask) || r1_cancelled;
  assign r1_complete = r1_valid_q && !r1_squash && !r1_q.replay;

  // The replayed op sees the cancel of its own epoch in this cycle, so the
  // revert is gated only by kill and flush.
  assign r1_revert = r1_valid_q && r1_q.replay && !r1_flushed && !br_killed(
      r1_ctl_q.br_mask, rcv_all_kill_mask
  );

  // The write of an op killed or flushed in this cycle still lands, so that
  // the kill stays off the register-file write enables. Rename cannot hand
  // its register out again before the next cycle. A cancelled read epoch
  // still stops the write, because the op reissues and writes again.
  assign alu_all_wb_r1.valid = r1_valid_q && !r1_q.replay && !r1_cancelled &&
      (r1_ctl_q.dest_tag != '0);
  assign alu_all_wb_r1.tag = r1_ctl_q.dest_tag;
  assign alu_all_wb_r1.data = r1_q.result;

  assign alu_rob_cmp.valid = r1_complete;
  assign alu_rob_cmp.rob_idx = r1_ctl_q.rob_idx;
  assign alu_rob_cmp.part = r1_ctl_q.part;
  assign alu_rob_cmp.mcheck = r1_q.mcheck;
  assign alu_rob_cmp.dest_tag = r1_ctl_q.dest_tag;
  assign alu_rob_cmp.data = r1_q.result;
  assign alu_rob_cmp.fflags = '0;
  assign alu_rob_cmp.thread = r1_ctl_q.thread;

  assign alu_prt_release[0].valid = r1_complete;
  assign alu_prt_release[0].idx = r1_ctl_q.idx;
  assign alu_prt_release[1] = '0;

  // A flip read in the two cycles before the scrub wrote its register is the one the scrub
  // corrected, so that source reissues on the normal path. A source whose notice was spent
  // keeps its fix bit, because a bit that flips back would bring the op here again.
  logic [1:0] r1_scrub_drop;

  for (genvar s = 0; s < 2; s++) begin : g_revert_fix
    assign r1_scrub_drop[s] = !r1_q.src_scrubbed_once[s] && scrub_wrote(
        prf_alu_scrub_notice, r1_q.src_tag[s]
    );
    assign r1_revert_fix[s] = r1_q.fix[s] && !r1_scrub_drop[s];
  end

  assign alu_prt_revert[0].valid = r1_revert;
  assign alu_prt_revert[0].idx = r1_ctl_q.idx;
  assign alu_prt_revert[0].fix = {1'b0, r1_revert_fix};

  // CHECK-ONLY RECORD IN R1
  // The hold keeps the entry out of this cycle's pick, so that it is not
  // selected before the revert writes its fix bits at the end of the cycle.
  // Kill and flush stay off it, because a killed entry's grant is harmless.
  assign alu_prt_hold.valid = r1_check_q;
  assign alu_prt_hold.idx = r1_check_idx_q;

  for (genvar s = 0; s < 2; s++) begin : g_check_fix
    assign alu_prt_revert[1].fix[s] = r1_check_fix_q[s] && !r1_scrub_drop[s];
  end
  assign alu_prt_revert[1].fix[2] = 1'b0;

  assign alu_prt_revert[1].valid = r1_check_q && !thread_flushed(
      rob_all_flush, r1_check_thread_q
  ) && !br_killed(
      r1_check_mask_q, rcv_all_kill_mask
  );
  assign alu_prt_revert[1].idx = r1_check_idx_q;

  // R2 BYPASS STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) r2_valid_q <= 1'b0;
    else r2_valid_q <= alu_all_wb_r1.valid;
  end

  always_ff @(posedge clk) begin
    if (r1_valid_q) begin
      r2_tag_q  <= alu_all_wb_r1.tag;
      r2_data_q <= alu_all_wb_r1.data;
    end
  end

  assign alu_all_wb_r2.valid = r2_valid_q;
  assign alu_all_wb_r2.tag = r2_tag_q;
  assign alu_all_wb_r2.data = r2_data_q;

  // PORT CONDITIONS
  assign alu_prt_open = '{
          mul_open: 1'b0,
          mul_fix_open: 1'b0,
          div_open: 1'b0,
          load_open: 1'b0,
          load_budget_open: 1'b0,
          load_fix_pass: 1'b0,
          load_urgent_pass: 1'b0,
          any_open: 1'b1
      };


endmodule
