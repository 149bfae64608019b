// Address-generation port with its load write port.
module rn_agu
  import rn_pkg::*;
  import rn_agu_pkg::*;
#(
    parameter int AGU_ID = 0
) (
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input thread_vec_t rob_agu_flush_now,
    input br_mask_t rcv_all_kill_mask,
    input br_mask_t rcv_all_clear_mask,
    input shadow_t rpl_all_cancel,
    input shadow_t rpl_all_confirm,

    input  sel_t     prt_agu_sel,
    output ent_idx_t agu_pld_rd_idx,
    input  payload_t pld_agu_rd_data,
    input  logic     pld_agu_rd_perr,

    output rd_req_t            agu_prf_rd_req,
    input  xdata_t             byp_agu_operand,
    input  logic               byp_agu_use_rf,
    input  ecc_flag_t          prf_agu_ecc,
    input  ecc_t               prf_agu_syndrome,
    output logic               agu_byp_fix,           // the read in RR is for a corrected op
    input  scrub_notice_pair_t prf_agu_scrub_notice,
    input  logic               prf_agu_init_done,

    output lsu_req_t     agu_lsu_req,
    input  lsu_rsp_t     lsu_agu_rsp,
    input  fill_notice_t lsu_agu_fill_notice,
    output logic         agu_lsu_fill_ready,
    input  fill_data_t   lsu_agu_fill_data,

    input  logic                 wbs_agu_fill_open,
    input  logic           [2:0] wbs_agu_a1_busy,
    input  logic                 rpl_agu_load_open,
    output logic                 agu_rpl_reserve,
    output logic                 agu_rpl_slot_req,
    output thread_t              agu_rpl_slot_thread,
    input  ld_slot_grant_t       rpl_agu_slot_grant,
    output ld_resolve_t          agu_rpl_resolve,

    output bus_t                            agu_all_bus,
    output bus_t       [NUM_BUS_COPIES-1:1] agu_all_bus_copy,  // copies of the bus for other loads
    output tag_valid_t                      agu_all_wb_ex,
    output wb_t                             agu_all_wb_r1,
    output wb_t                             agu_all_wb_r2,
    output cmp_t                            agu_rob_ld_cmp,
    output cmp_t                            agu_rob_sta_cmp,

    output port_open_t         agu_prt_open,
    output ent_release_t [1:0] agu_prt_release,
    output ent_revert_t  [1:0] agu_prt_revert,
    output ent_hold_t          agu_prt_hold,
    output err_event_t         agu_all_err
);

  localparam part_idx_t PortId = part_idx_t'(PART_AGU0 + AGU_ID);
  localparam logic [MAX_SRC-1:0] FixBase = MAX_SRC'(1);  // the base is source 1

  // STAGE RECORDS
  // Branch mask and shadow close the issue record, where rn_port_stage finds them.
  typedef struct packed {
    ent_idx_t idx;
    preg_t    base_tag;
    preg_t    dest_tag;
    rob_idx_t rob_idx;
    logic     part;
    logic     is_load;
    logic     fix;                 // corrected path, through RC
    logic     base_fix;            // the base flip that sent it there, already counted
    logic     base_scrubbed_once;  // keeps its fix bit past a scrub
    thread_t  thread;
    br_mask_t br_mask;
    shadow_t  shadow;
  } issue_rec_t;

  typedef struct packed {
    logic [IMM_W-1:0] imm;
    mem_size_e        size;
    logic             is_unsigned;
    logic             fp_single;    // FLW, returned NaN-boxed
    logic             perr;
  } exec_rec_t;

  // Read flags of a corrected op, registered at the end of RC
  typedef struct packed {
    logic single_bit;
    logic double_bit;
    ecc_t syndrome;
  } fixed_rec_t;

  typedef struct packed {
    ent_idx_t  idx;
    preg_t     base_tag;
    preg_t     dest_tag;
    rob_idx_t  rob_idx;
    logic      part;
    br_mask_t  br_mask;
    logic      is_load;
    err_kind_e err;                 // logged kind
    logic      replay;              // plain single-bit base error, the op reverts
    logic      single;              // base named as a single-bit error
    logic      base_scrubbed_once;
    ecc_t      syndrome;
    xdata_t    addr;
    thread_t   thread;
  } addr_rec_t;

  function automatic mem_size_e uop_size(uop_e uop);
    unique case (uop)
      UOP_LB, UOP_LBU, UOP_SB: return MEM_BYTE;
      UOP_LH, UOP_LHU, UOP_SH: return MEM_HALF;
      UOP_LW, UOP_LWU, UOP_SW, UOP_FLW: return MEM_WORD;
      default: return MEM_DOUBLE;
    endcase
  endfunction

  // SC TO RR
  logic       sel_live;
  issue_rec_t sel_rec;
  logic       rr_valid_q;
  issue_rec_t rr_q;

  always_comb begin
    sel_rec.idx                = prt_agu_sel.idx;
    sel_rec.base_tag           = prt_agu_sel.src1_tag;
    sel_rec.dest_tag           = prt_agu_sel.dest_tag;
    sel_rec.rob_idx            = prt_agu_sel.rob_idx;
    sel_rec.part               = prt_agu_sel.part;
    sel_rec.is_load            = prt_agu_sel.kind.is_load;
    sel_rec.fix                = prt_agu_sel.fix;
    sel_rec.base_fix           = prt_agu_sel.src_fix[0];
    sel_rec.base_scrubbed_once = prt_agu_sel.src_scrubbed_once[0];
    sel_rec.thread             = thread_of(prt_agu_sel.thread);
    sel_rec.br_mask            = prt_agu_sel.br_mask;
    sel_rec.shadow             = prt_agu_sel.shadow;
  end

  // Select does not wait for the kill of its own cycle, so RR drops a grant killed in SC.
  // The flush and cancel of the select cycle need no test here, because the partition
  // grants no entry of a flushed thread, no entry whose shadow meets the cancel, and
  // wakes no source from a bus whose shadow does. Leaving them out keeps both off the
  // end of the wakeup-select loop.
  rn_port_stage #(
      .REC_W       ($bits(issue_rec_t)),
      .LATE_KILL   (1'b1),
      .ENTRY_CANCEL(1'b0)
  ) u_rr_stage (
      .clk               (clk),
      .rst_n             (rst_n),
      .rob_all_flush     (rob_all_flush),
      .rcv_all_kill_mask (rcv_all_kill_mask),
      .rcv_all_clear_mask(rcv_all_clear_mask),
      .rpl_all_cancel    (rpl_all_cancel),
      .rpl_all_confirm   (rpl_all_confirm),
      .prev_valid        (prt_agu_sel.valid),
      .prev_thread       (sel_rec.thread),
      .prev_rec          (sel_rec),
      .stage_load        (sel_live),
      .stage_valid_q     (rr_valid_q),
      .stage_rec_q       (rr_q)
  );

  // RR: PAYLOAD AND BASE READ
  exec_rec_t rr_next;

  assign agu_pld_rd_idx       = rr_q.idx;
  assign agu_prf_rd_req.valid = rr_valid_q;
  assign agu_prf_rd_req.tag   = rr_q.base_tag;
  assign agu_byp_fix          = rr_valid_q && rr_q.fix;

  always_comb begin
    rr_next.imm         = pld_agu_rd_data.imm;
    rr_next.size        = uop_size(pld_agu_rd_data.uop);
    rr_next.is_unsigned = pld_agu_rd_data.uop inside {UOP_LBU, UOP_LHU, UOP_LWU};
    rr_next.fp_single   = pld_agu_rd_data.uop == UOP_FLW;
    rr_next.perr        = pld_agu_rd_perr;
  end

  // RR TO RC
  logic       rc_load;
  logic       rc_valid_q;
  issue_rec_t rc_q;
  exec_rec_t  rc_exec_q;

  rn_port_stage #(
      .REC_W($bits(issue_rec_t))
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
      .stage_rec_q       (rc_q)
  );

  always_ff @(posedge clk) begin
    if (rr_valid_q && rr_q.fix) begin
      rc_exec_q <= rr_next;
    end
  end

  // RC: READ FLAGS
  // The bypass corrects the base of a corrected op in RC and registers it for EX.
  fixed_rec_t rc_fixed;

  always_comb begin
    rc_fixed.single_bit = byp_agu_use_rf && prf_agu_ecc.single_bit;
    rc_fixed.double_bit = byp_agu_use_rf && prf_agu_ecc.double_bit;
    rc_fixed.syndrome   = prf_agu_syndrome;
  end

  // RR OR RC TO EX
  // No plain op is granted in the cycle after a corrected one, so RR and RC never hand
  // over to EX in the same cycle.
  logic       ex_prev_valid;
  issue_rec_t ex_prev_rec;
  logic       ex_load;
  logic       ex_valid_q;
  issue_rec_t ex_issue_q;
  exec_rec_t  ex_q;
  fixed_rec_t ex_fixed_q;

  assign ex_prev_valid = rc_valid_q || (rr_valid_q && !rr_q.fix);
  assign ex_prev_rec   = rc_valid_q ? rc_q : rr_q;

  rn_port_stage #(
      .REC_W($bits(issue_rec_t))
  ) u_ex_stage (
      .clk               (clk),
      .rst_n             (rst_n),
      .rob_all_flush     (rob_all_flush),
      .rcv_all_kill_mask (rcv_all_kill_mask),
      .rcv_all_clear_mask(rcv_all_clear_mask),
      .rpl_all_cancel    (rpl_all_cancel),
      .rpl_all_confirm   (rpl_all_confirm),
      .prev_valid        (ex_prev_valid),
      .prev_thread       (ex_prev_rec.thread),
      .prev_rec          (ex_prev_rec),
      .stage_load        (ex_load),
      .stage_valid_q     (ex_valid_q),
      .stage_rec_q       (ex_issue_q)
  );

  always_ff @(posedge clk) begin
    if (ex_prev_valid) begin
      ex_q <= rc_valid_q ? rc_exec_q : rr_next;
    end
    if (rc_valid_q) begin
      ex_fixed_q <= rc_fixed;
    end
  end

  // EX: ADDRESS
  logic      ex_killed;
  logic      ex_cancelled;
  logic      ex_live;
  logic      ex_send_ready;
  logic      ex_plain_flagged;
  logic      ex_single;
  logic      ex_double;
  logic      ex_replay;
  logic      ex_named;
  ecc_t      ex_syndrome;
  err_kind_e ex_err;
  xdata_t    ex_addr;
  br_mask_t  ex_br_mask;
  addr_rec_t ex_next;

  assign ex_killed = br_killed(ex_issue_q.br_mask, rcv_all_kill_mask);
  assign ex_cancelled = shadow_hit(ex_issue_q.shadow, rpl_all_cancel);
  assign ex_live = ex_valid_q && !ex_killed && !ex_cancelled && !thread_flushed(
      rob_all_flush, ex_issue_q.thread
  );

  // A corrected op takes its flags from RC, and the bypass gives it the corrected base.
  assign ex_syndrome = ex_issue_q.fix ? ex_fixed_q.syndrome : prf_agu_syndrome;
  assign ex_single = ex_issue_q.fix ? ex_fixed_q.single_bit :
      (byp_agu_use_rf && prf_agu_ecc.single_bit);
  assign ex_double = ex_issue_q.fix ? ex_fixed_q.double_bit :
      (byp_agu_use_rf && prf_agu_ecc.double_bit);

  // Only a plain op reverts on a single-bit base error. A corrected op names one unless it is
  // the flip that sent the op there, which was counted when it was first found.
  assign ex_replay = !ex_issue_q.fix && ex_single && !ex_double && !ex_q.perr;
  assign ex_named = ex_single && !ex_double && !(ex_issue_q.fix && ex_issue_q.base_fix);

  // A parity error outranks a single-bit error because a replay would read the same bad payload.
  always_comb begin
    if (ex_double) begin
      ex_err = ERR_ECC_DOUBLE;
    end else if (ex_q.perr) begin
      ex_err = ERR_PARITY;
    end else if (ex_named) begin
      ex_err = ERR_ECC_SINGLE;
    end else begin
      ex_err = ERR_NONE;
    end
  end

  logic ex_addr_carry_unused;

  rn_adder #(
      .WIDTH(XLEN)
  ) u_addr (
      .a        (byp_agu_operand),
      .b        ({{(XLEN - IMM_W) {ex_q.imm[IMM_W-1]}}, ex_q.imm}),
      .carry_in (1'b0),
      .sum      (ex_addr),
      .carry_out(ex_addr_carry_unused)
  );

  assign ex_br_mask = br_cleared(ex_issue_q.br_mask, rcv_all_clear_mask);

  // LSU REQUEST
  // The register-file flags of a plain op arrive last, so they meet the terms formed from
  // flops only at the final gate. The request output follows the adder with nothing between.
  assign ex_send_ready = ex_live && !ex_q.perr && !(ex_issue_q.fix && ex_fixed_q.double_bit);
  assign ex_plain_flagged = !ex_issue_q.fix && byp_agu_use_rf &&
      (prf_agu_ecc.single_bit || prf_agu_ecc.double_bit);

  always_comb begin
    agu_lsu_req             = '0;
    agu_lsu_req.valid       = ex_send_ready && !ex_plain_flagged;
    agu_lsu_req.is_load     = ex_issue_q.is_load;
    agu_lsu_req.rob_idx     = ex_issue_q.rob_idx;
    agu_lsu_req.dest_tag    = ex_issue_q.dest_tag;
    agu_lsu_req.br_mask     = ex_br_mask;
    agu_lsu_req.size        = ex_q.size;
    agu_lsu_req.is_unsigned = ex_q.is_unsigned;
    agu_lsu_req.fp_single   = ex_q.fp_single;
    agu_lsu_req.addr        = ex_addr;
    agu_lsu_req.thread      = ex_issue_q.thread;
  end

  // Inherited shadow bits are all resolved by the end of EX, so the record drops its shadow here.
  always_comb begin
    ex_next                    = '0;
    ex_next.idx                = ex_issue_q.idx;
    ex_next.base_tag           = ex_issue_q.base_tag;
    ex_next.dest_tag           = ex_issue_q.dest_tag;
    ex_next.rob_idx            = ex_issue_q.rob_idx;
    ex_next.part               = ex_issue_q.part;
    ex_next.br_mask            = ex_br_mask;
    ex_next.is_load            = ex_issue_q.is_load;
    ex_next.err                = ex_err;
    ex_next.replay             = ex_replay;
    ex_next.single             = ex_named;
    ex_next.base_scrubbed_once = ex_issue_q.base_scrubbed_once;
    ex_next.syndrome           = ex_syndrome;
    ex_next.addr               = ex_addr;
    ex_next.thread             = ex_issue_q.thread;
  end

  logic      addr_valid_q;
  addr_rec_t addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_valid_q <= 1'b0;
    end else begin
      addr_valid_q <= ex_live;
    end
  end

  always_ff @(posedge clk) begin
    if (ex_valid_q) begin
      addr_q <= ex_next;
    end
  end

  // A+1: STORE COMPLETION AND ECC REPLAY
  logic addr_killed;
  logic addr_flushed;
  logic addr_live;
  logic addr_mcheck;
  logic sta_done;

  assign addr_killed = br_killed(addr_q.br_mask, rcv_all_kill_mask);
  assign addr_flushed = thread_flushed(rob_all_flush, addr_q.thread);
  assign addr_live = addr_valid_q && !addr_killed && !addr_flushed;
  assign addr_mcheck = addr_q.err inside {ERR_ECC_DOUBLE, ERR_PARITY};
  assign sta_done = addr_live && !addr_q.is_load && !addr_q.replay;

  always_comb begin
    agu_rob_sta_cmp          = '0;
    agu_rob_sta_cmp.valid    = sta_done;
    agu_rob_sta_cmp.rob_idx  = addr_q.rob_idx;
    agu_rob_sta_cmp.part     = addr_q.part;
    agu_rob_sta_cmp.mcheck   = addr_mcheck;
    agu_rob_sta_cmp.dest_tag = addr_q.dest_tag;
    agu_rob_sta_cmp.data     = addr_mcheck ? '0 : addr_q.addr;
    agu_rob_sta_cmp.thread   = addr_q.thread;
  end

  // ERROR EVENT
  // An error found in EX is reported whatever the kill or flush of this cycle, so that its
  // register is still counted and scrubbed. One event at most is due per cycle.
  always_comb begin
    agu_all_err                    = '0;
    agu_all_err.valid              = addr_valid_q && (addr_q.err != ERR_NONE);
    agu_all_err.kind               = addr_q.err;
    agu_all_err.replay             = addr_q.replay;
    agu_all_err.part               = PortId;
    agu_all_err.idx                = addr_q.idx;
    agu_all_err.tag                = (addr_q.err == ERR_PARITY) ? '0 : addr_q.base_tag;
    agu_all_err.syndrome           = (addr_q.err == ERR_PARITY) ? '0 : addr_q.syndrome;
    agu_all_err.rob_idx            = addr_q.rob_idx;
    agu_all_err.single_valid[0]    = addr_q.single;
    agu_all_err.single_tag[0]      = addr_q.base_tag;
    agu_all_err.single_syndrome[0] = addr_q.syndrome;
    agu_all_err.thread             = addr_q.thread;
  end

  // LOAD PIPELINE
  logic         load_valid_a1;
  agu_load_t    load_a1;
  ent_release_t load_release;
  ent_revert_t  load_revert;

  assign load_valid_a1 = addr_valid_q && addr_q.is_load;

  always_comb begin
    load_a1          = '0;
    load_a1.idx      = addr_q.idx;
    load_a1.dest_tag = addr_q.dest_tag;
    load_a1.rob_idx  = addr_q.rob_idx;
    load_a1.part     = addr_q.part;
    load_a1.br_mask  = addr_q.br_mask;
    load_a1.replay   = addr_q.replay;
    load_a1.mcheck   = addr_mcheck;
    load_a1.thread   = addr_q.thread;
  end

  rn_agu_load u_load (
      .clk                (clk),
      .rst_n              (rst_n),
      .rob_all_flush      (rob_all_flush),
      .rob_agu_flush_now  (rob_agu_flush_now),
      .rcv_all_kill_mask  (rcv_all_kill_mask),
      .rcv_all_clear_mask (rcv_all_clear_mask),
      .rpl_all_cancel     (rpl_all_cancel),
      .load_valid_a1      (load_valid_a1),
      .load_a1            (load_a1),
      .lsu_agu_rsp        (lsu_agu_rsp),
      .lsu_agu_fill_notice(lsu_agu_fill_notice),
      .agu_lsu_fill_ready (agu_lsu_fill_ready),
      .lsu_agu_fill_data  (lsu_agu_fill_data),
      .prf_agu_init_done  (prf_agu_init_done),
      .wbs_agu_fill_open  (wbs_agu_fill_open),
      .wbs_agu_a1_busy    (wbs_agu_a1_busy),
      .rpl_agu_load_open  (rpl_agu_load_open),
      .agu_rpl_reserve    (agu_rpl_reserve),
      .agu_rpl_slot_req   (agu_rpl_slot_req),
      .agu_rpl_slot_thread(agu_rpl_slot_thread),
      .rpl_agu_slot_grant (rpl_agu_slot_grant),
      .agu_rpl_resolve    (agu_rpl_resolve),
      .agu_all_bus        (agu_all_bus),
      .agu_all_bus_copy   (agu_all_bus_copy),
      .agu_all_wb_ex      (agu_all_wb_ex),
      .agu_all_wb_r1      (agu_all_wb_r1),
      .agu_all_wb_r2      (agu_all_wb_r2),
      .agu_rob_ld_cmp     (agu_rob_ld_cmp),
      .agu_prt_open       (agu_prt_open),
      .agu_prt_release    (load_release),
      .agu_prt_revert     (load_revert)
  );

  // RELEASE AND REVERT
  // A base flip read in the two cycles before the scrub's write of its register is the one
  // that the scrub corrected, so the op reissues on the normal path. A base whose notice was
  // spent keeps its fix bit, because a bit that flips back would bring the op here again.
  logic addr_scrub_drop;

  assign addr_scrub_drop = !addr_q.base_scrubbed_once && scrub_wrote(
      prf_agu_scrub_notice, addr_q.base_tag
  );

  always_comb begin
    agu_prt_release[0] = load_release;
    agu_prt_release[1].valid = sta_done;
    agu_prt_release[1].idx = addr_q.idx;

    agu_prt_revert[0] = load_revert;
    agu_prt_revert[1].valid = addr_live && addr_q.replay;
    agu_prt_revert[1].idx = addr_q.idx;
    agu_prt_revert[1].fix = addr_scrub_drop ? '0 : FixBase;
  end

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = ^{
    prt_agu_sel.src2_tag,
    prt_agu_sel.src3_tag,
    prt_agu_sel.src_fix[MAX_SRC-1:1],
    prt_agu_sel.kind.is_mul,
    prt_agu_sel.kind.is_div,
    prt_agu_sel.kind.is_pc,
    prt_agu_sel.mul_fix_kept,
    prt_agu_sel.src_spec,
    prt_agu_sel.src_scrubbed_once[MAX_SRC-1:1],
    pld_agu_rd_data.use_imm,
    pld_agu_rd_data.fmt,
    pld_agu_rd_data.rm,
    pld_agu_rd_data.br_owner,
    pld_agu_rd_data.br_tag
  };

  // A squashed record's base is bypassed or read before its producer's write, so none is held
  assign agu_prt_hold = '0;

endmodule
