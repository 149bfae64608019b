// Address-generation port with its load write port.
module rn_agu
  import rn_pkg::*;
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
    input  xdata_t             prf_agu_fixed_data,
    input  scrub_notice_pair_t prf_agu_scrub_notice,
    input  logic               prf_agu_init_done,

    output lsu_req_t     agu_lsu_req,
    input  lsu_rsp_t     lsu_agu_rsp,
    input  fill_notice_t lsu_agu_fill_notice,
    output logic         agu_lsu_fill_ready,
    input  fill_data_t   lsu_agu_fill_data,

    input  logic           wbs_agu_fill_open,
    input  logic           rpl_agu_load_open,
    output logic           agu_rpl_slot_req,
    output thread_t        agu_rpl_slot_thread,
    input  ld_slot_grant_t rpl_agu_slot_grant,
    output ld_resolve_t    agu_rpl_resolve,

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
  localparam logic [1:0] FixBase = 2'b01;  // the base is source 1

  // STAGE RECORDS
  // Branch mask and shadow close the issue record, where rn_port_stage finds them.
  typedef struct packed {
    ent_idx_t idx;
    preg_t    base_tag;
    preg_t    dest_tag;
    rob_idx_t rob_idx;
    logic     part;
    logic     is_load;
    logic     fix;       // corrected path, through RC
    logic     base_fix;  // the base flip that sent it there, already counted
    thread_t  thread;
    br_mask_t br_mask;
    shadow_t  shadow;
  } issue_rec_t;

  typedef struct packed {
    logic [IMM_W-1:0] imm;
    mem_size_e        size;
    logic             is_unsigned;
    logic             perr;
  } exec_rec_t;

  // Base of a corrected op and its read flags, registered at the end of RC
  typedef struct packed {
    logic   single_bit;
    logic   double_bit;
    ecc_t   syndrome;
    xdata_t base;
  } fixed_rec_t;

  typedef struct packed {
    ent_idx_t  idx;
    preg_t     base_tag;
    preg_t     dest_tag;
    rob_idx_t  rob_idx;
    logic      part;
    br_mask_t  br_mask;
    logic      is_load;
    err_kind_e err;       // logged kind
    logic      replay;    // plain single-bit base error, the op reverts
    logic      single;    // base named as a single-bit error
    ecc_t      syndrome;
    xdata_t    addr;
    thread_t   thread;
  } addr_rec_t;

  typedef struct packed {
    ent_idx_t idx;
    preg_t    dest_tag;
    rob_idx_t rob_idx;
    logic     part;
    br_mask_t br_mask;
    logic     mcheck;    // answered here, never sent
    ld_slot_t slot;
    thread_t  thread;
  } load_rec_t;

  typedef struct packed {
    preg_t    dest_tag;
    rob_idx_t rob_idx;
    br_mask_t br_mask;
    thread_t  thread;
  } fill_rec_t;

  typedef struct packed {
    logic        from_fill;
    ld_outcome_e outcome;
    logic        mcheck;
    ent_idx_t    idx;
    preg_t       dest_tag;
    rob_idx_t    rob_idx;
    logic        part;
    br_mask_t    br_mask;
    shadow_t     shadow;     // own slot bit of a load
    xdata_t      data;
    thread_t     thread;
  } result_rec_t;

  function automatic mem_size_e uop_size(uop_e uop);
    unique case (uop)
      UOP_LB, UOP_LBU, UOP_SB: return MEM_BYTE;
      UOP_LH, UOP_LHU, UOP_SH: return MEM_HALF;
      UOP_LW, UOP_LWU, UOP_SW: return MEM_WORD;
      default: return MEM_DOUBLE;
    endcase
  endfunction

  function automatic shadow_t slot_bit(ld_slot_t slot);
    return shadow_t'(1) << slot;
  endfunction

  // SC TO RR
  logic       sel_live;
  issue_rec_t sel_rec;
  logic       rr_valid_q;
  issue_rec_t rr_q;

  always_comb begin
    sel_rec.idx      = prt_agu_sel.idx;
    sel_rec.base_tag = prt_agu_sel.src1_tag;
    sel_rec.dest_tag = prt_agu_sel.dest_tag;
    sel_rec.rob_idx  = prt_agu_sel.rob_idx;
    sel_rec.part     = prt_agu_sel.part;
    sel_rec.is_load  = prt_agu_sel.kind.is_load;
    sel_rec.fix      = prt_agu_sel.fix;
    sel_rec.base_fix = prt_agu_sel.src_fix[0];
    sel_rec.thread   = thread_of(prt_agu_sel.thread);
    sel_rec.br_mask  = prt_agu_sel.br_mask;
    sel_rec.shadow   = prt_agu_sel.shadow;
  end

  // Select does not wait for the kill of its own cycle, so RR drops a grant killed in SC.
  // The flush and cancel of the select cycle need no test here, because the partition
  // grants no entry of a flushed thread, no entry whose shadow meets the cancel, and
  // wakes no source from a bus whose shadow does. Leaving them out keeps both off the
  // end of the wakeup-select loop.
  rn_port_stage #(
      .REC_W       ($bits(issue_rec_t)),
      .LATE_KILL   (1'b1),
      .SQUASH_AHEAD(1'b1),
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
      .prev_squash       (1'b0),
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

  always_comb begin
    rr_next.imm         = pld_agu_rd_data.imm;
    rr_next.size        = uop_size(pld_agu_rd_data.uop);
    rr_next.is_unsigned = pld_agu_rd_data.uop inside {UOP_LBU, UOP_LHU, UOP_LWU};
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
      .prev_squash       (1'b0),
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

  // RC: CORRECTED BASE
  // The bypass choice made in RR applies here, with the R1 and R2 data of this cycle.
  fixed_rec_t rc_fixed;

  always_comb begin
    rc_fixed.single_bit = byp_agu_use_rf && prf_agu_ecc.single_bit;
    rc_fixed.double_bit = byp_agu_use_rf && prf_agu_ecc.double_bit;
    rc_fixed.syndrome   = prf_agu_syndrome;
    rc_fixed.base       = byp_agu_use_rf ? prf_agu_fixed_data : byp_agu_operand;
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
      .prev_squash       (1'b0),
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

  // EX: ADDRESS AND LSU REQUEST
  logic      ex_killed;
  logic      ex_cancelled;
  logic      ex_live;
  logic      ex_single;
  logic      ex_double;
  logic      ex_replay;
  logic      ex_named;
  ecc_t      ex_syndrome;
  xdata_t    ex_base;
  err_kind_e ex_err;
  xdata_t    ex_addr;
  br_mask_t  ex_br_mask;
  addr_rec_t ex_next;

  assign ex_killed = br_killed(ex_issue_q.br_mask, rcv_all_kill_mask);
  assign ex_cancelled = shadow_hit(ex_issue_q.shadow, rpl_all_cancel);
  assign ex_live = ex_valid_q && !ex_killed && !ex_cancelled && !thread_flushed(
      rob_all_flush, ex_issue_q.thread
  );

  // A corrected op takes its base and flags from RC.
  assign ex_base = ex_issue_q.fix ? ex_fixed_q.base : byp_agu_operand;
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
      .a        (ex_base),
      .b        ({{(XLEN - IMM_W) {ex_q.imm[IMM_W-1]}}, ex_q.imm}),
      .carry_in (1'b0),
      .sum      (ex_addr),
      .carry_out(ex_addr_carry_unused)
  );

  assign ex_br_mask = br_cleared(ex_issue_q.br_mask, rcv_all_clear_mask);

  always_comb begin
    agu_lsu_req             = '0;
    agu_lsu_req.valid       = ex_live && !ex_double && !ex_q.perr && !ex_replay;
    agu_lsu_req.is_load     = ex_issue_q.is_load;
    agu_lsu_req.rob_idx     = ex_issue_q.rob_idx;
    agu_lsu_req.dest_tag    = ex_issue_q.dest_tag;
    agu_lsu_req.br_mask     = ex_br_mask;
    agu_lsu_req.size        = ex_q.size;
    agu_lsu_req.is_unsigned = ex_q.is_unsigned;
    agu_lsu_req.addr        = ex_addr;
    agu_lsu_req.thread      = ex_issue_q.thread;
  end

  // Inherited shadow bits are all resolved by the end of EX, so the record drops its shadow here.
  always_comb begin
    ex_next          = '0;
    ex_next.idx      = ex_issue_q.idx;
    ex_next.base_tag = ex_issue_q.base_tag;
    ex_next.dest_tag = ex_issue_q.dest_tag;
    ex_next.rob_idx  = ex_issue_q.rob_idx;
    ex_next.part     = ex_issue_q.part;
    ex_next.br_mask  = ex_br_mask;
    ex_next.is_load  = ex_issue_q.is_load;
    ex_next.err      = ex_err;
    ex_next.replay   = ex_replay;
    ex_next.single   = ex_named;
    ex_next.syndrome = ex_syndrome;
    ex_next.addr     = ex_addr;
    ex_next.thread   = ex_issue_q.thread;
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

  // A+1: STORE COMPLETION, ECC REPLAY, SLOT
  logic      addr_killed;
  logic      addr_flushed;
  logic      addr_live;
  logic      addr_mcheck;
  logic      sta_done;
  load_rec_t load_next;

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

  // A load with a plain single-bit base error was never sent and takes no slot. A load killed
  // in this cycle still takes one and launches its tag, so that the kill stays off the slot
  // pick. Rename cannot give the tag out again before the next cycle.
  assign agu_rpl_slot_req = addr_valid_q && addr_q.is_load && !addr_q.replay && !addr_flushed;
  assign agu_rpl_slot_thread = addr_q.thread;

  always_comb begin
    load_next          = '0;
    load_next.idx      = addr_q.idx;
    load_next.dest_tag = addr_q.dest_tag;
    load_next.rob_idx  = addr_q.rob_idx;
    load_next.part     = addr_q.part;
    load_next.br_mask  = br_cleared(addr_q.br_mask, rcv_all_clear_mask);
    load_next.mcheck   = addr_mcheck;
    load_next.slot     = rpl_agu_slot_grant.slot;
    load_next.thread   = addr_q.thread;
  end

  // A+2 AND A+3 LOAD RECORDS
  // A slot stays owed after its load is killed, so slot_valid is kept apart from valid.
  logic      load2_valid_q;
  logic      load2_slot_q;
  load_rec_t load2_q;
  logic      load2_killed;
  logic      load2_flushed;
  logic      load2_live;
  logic      load3_valid_q;
  logic      load3_slot_q;
  load_rec_t load3_q;
  load_rec_t load3_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load2_valid_q <= 1'b0;
      load2_slot_q  <= 1'b0;
    end else begin
      load2_valid_q <= agu_rpl_slot_req && !addr_killed;
      load2_slot_q  <= agu_rpl_slot_req && rpl_agu_slot_grant.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (agu_rpl_slot_req) begin
      load2_q <= load_next;
    end
  end

  assign load2_killed = br_killed(load2_q.br_mask, rcv_all_kill_mask);
  assign load2_flushed = thread_flushed(rob_all_flush, load2_q.thread);
  assign load2_live    = load2_valid_q && !load2_killed && !load2_flushed;

  always_comb begin
    load3_next         = load2_q;
    load3_next.br_mask = br_cleared(load2_q.br_mask, rcv_all_clear_mask);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load3_valid_q <= 1'b0;
      load3_slot_q  <= 1'b0;
    end else begin
      load3_valid_q <= load2_live;
      load3_slot_q  <= load2_slot_q && !load2_flushed;
    end
  end

  always_ff @(posedge clk) begin
    if (load2_slot_q || load2_valid_q) begin
      load3_q <= load3_next;
    end
  end

  // A+3: OUTCOME
  logic        load3_killed;
  logic        load3_flushed;
  logic        load3_live;
  ld_outcome_e load3_outcome;
  logic        load3_hit;

  assign load3_killed = br_killed(load3_q.br_mask, rcv_all_kill_mask);
  assign load3_flushed = thread_flushed(rob_all_flush, load3_q.thread);
  assign load3_live = load3_valid_q && !load3_killed && !load3_flushed;

  // A load removed before this cycle, or one answered here, reports a hit so that its slot is
  // confirmed. The kill of this cycle stays off the outcome. The LSU answers a load killed now,
  // and a miss cancels only the slot bit of killed work.
  assign load3_outcome = (load3_valid_q && !load3_flushed && !load3_q.mcheck) ?
      lsu_agu_rsp.outcome : LD_HIT;
  assign load3_hit = load3_outcome == LD_HIT;

  assign agu_rpl_resolve.valid = load3_slot_q;
  assign agu_rpl_resolve.slot = load3_q.slot;
  assign agu_rpl_resolve.outcome = load3_outcome;

  // FILL NOTICE
  thread_t   notice_thread;
  logic      fill_take;
  logic      fill_live;
  logic      fill1_valid_q;
  fill_rec_t fill1_q;
  logic      fill1_killed;
  logic      fill1_live;
  logic      fill2_valid_q;
  fill_rec_t fill2_q;
  logic      fill2_killed;
  logic      fill2_live;
  fill_rec_t fill_next;
  fill_rec_t fill2_next;

  // Ready looks at the notice's own thread, so a notice of the other thread goes on through
  // both flush cycles.
  assign notice_thread = thread_of(lsu_agu_fill_notice.thread);
  assign agu_lsu_fill_ready = prf_agu_init_done && wbs_agu_fill_open && !thread_flushed(
      rob_all_flush, notice_thread
  ) && !thread_flushed(
      rob_agu_flush_now, notice_thread
  );
  assign fill_take = lsu_agu_fill_notice.valid && agu_lsu_fill_ready;
  assign fill_live = fill_take && !br_killed(lsu_agu_fill_notice.br_mask, rcv_all_kill_mask);

  always_comb begin
    fill_next.dest_tag = lsu_agu_fill_notice.dest_tag;
    fill_next.rob_idx  = lsu_agu_fill_notice.rob_idx;
    fill_next.br_mask  = br_cleared(lsu_agu_fill_notice.br_mask, rcv_all_clear_mask);
    fill_next.thread   = notice_thread;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill1_valid_q <= 1'b0;
      fill2_valid_q <= 1'b0;
    end else begin
      fill1_valid_q <= fill_live;
      fill2_valid_q <= fill1_live;
    end
  end

  assign fill1_killed = br_killed(fill1_q.br_mask, rcv_all_kill_mask);
  assign fill1_live = fill1_valid_q && !fill1_killed && !thread_flushed(
      rob_all_flush, fill1_q.thread
  );
  assign fill2_killed = br_killed(fill2_q.br_mask, rcv_all_kill_mask);
  assign fill2_live = fill2_valid_q && !fill2_killed && !thread_flushed(
      rob_all_flush, fill2_q.thread
  );

  always_comb begin
    fill2_next         = fill1_q;
    fill2_next.br_mask = br_cleared(fill1_q.br_mask, rcv_all_clear_mask);
  end

  always_ff @(posedge clk) begin
    if (fill_live) begin
      fill1_q <= fill_next;
    end
    if (fill1_valid_q) begin
      fill2_q <= fill2_next;
    end
  end

  // LD BUS
  logic load_launch;
  logic fill_launch;
  bus_t bus_next;

  // One copy of the bus per partition, one for dispatch and one for rn_regstat
  (* keep *) bus_t [NUM_BUS_COPIES-1:0] bus_q;

  assign load_launch = agu_rpl_slot_req && rpl_agu_slot_grant.valid && (addr_q.dest_tag != '0);
  assign fill_launch = fill_live && (lsu_agu_fill_notice.dest_tag != '0);

  always_comb begin
    bus_next = '0;
    if (load_launch) begin
      bus_next.valid  = 1'b1;
      bus_next.tag    = addr_q.dest_tag;
      bus_next.shadow = slot_bit(rpl_agu_slot_grant.slot);
    end else if (fill_launch) begin
      bus_next.valid = 1'b1;
      bus_next.tag   = lsu_agu_fill_notice.dest_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_q <= '0;
    end else begin
      bus_q <= {NUM_BUS_COPIES{bus_next}};
    end
  end

  assign agu_all_bus      = bus_q[0];
  assign agu_all_bus_copy = bus_q[NUM_BUS_COPIES-1:1];

  // A+3 / Y+2: DATA AT THE PORT
  logic        result_load_next;
  result_rec_t result_next;

  // A load in A+3 and a fill in Y+2 never meet, because a notice waits while a load is in A+1.
  assign result_load_next = load3_valid_q;

  always_comb begin
    agu_all_wb_ex = '0;
    if (load3_live) begin
      agu_all_wb_ex.valid = load3_hit && (load3_q.dest_tag != '0);
      agu_all_wb_ex.tag   = load3_q.dest_tag;
    end else if (fill2_live) begin
      agu_all_wb_ex.valid = fill2_q.dest_tag != '0;
      agu_all_wb_ex.tag   = fill2_q.dest_tag;
    end
  end

  always_comb begin
    result_next = '0;
    if (result_load_next) begin
      result_next.outcome  = load3_outcome;
      result_next.mcheck   = load3_q.mcheck;
      result_next.idx      = load3_q.idx;
      result_next.dest_tag = load3_q.dest_tag;
      result_next.rob_idx  = load3_q.rob_idx;
      result_next.part     = load3_q.part;
      result_next.br_mask  = br_cleared(load3_q.br_mask, rcv_all_clear_mask);
      result_next.shadow   = load3_slot_q ? slot_bit(load3_q.slot) : '0;
      result_next.data     = load3_q.mcheck ? '0 : lsu_agu_rsp.data;
      result_next.thread   = load3_q.thread;
    end else begin
      result_next.from_fill = 1'b1;
      result_next.outcome   = LD_HIT;
      result_next.dest_tag  = fill2_q.dest_tag;
      result_next.rob_idx   = fill2_q.rob_idx;
      result_next.br_mask   = br_cleared(fill2_q.br_mask, rcv_all_clear_mask);
      result_next.data      = lsu_agu_fill_data.data;
      result_next.thread    = fill2_q.thread;
    end
  end

  logic        result_valid_q;
  result_rec_t result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= load3_live || fill2_live;
    end
  end

  always_ff @(posedge clk) begin
    if (load3_valid_q || fill2_valid_q) begin
      result_q <= result_next;
    end
  end

  // A+4 / Y+3: WRITE, COMPLETION, RELEASE
  logic result_killed;
  logic result_flushed;
  logic result_cancelled;
  logic result_live;
  logic result_write;
  logic result_done;
  logic result_load;

  assign result_killed = br_killed(result_q.br_mask, rcv_all_kill_mask);
  assign result_flushed = thread_flushed(rob_all_flush, result_q.thread);
  assign result_live = result_valid_q && !result_killed && !result_flushed;
  assign result_cancelled = shadow_hit(result_q.shadow, rpl_all_cancel);
  assign result_done = result_live && (result_q.outcome == LD_HIT) && !result_cancelled;
  assign result_load = result_live && !result_q.from_fill;

  // The write enable takes neither the kill nor the flush of its own cycle. Rename cannot give
  // the register out again before the next cycle, so the write of a removed load is never
  // read. A hit is never cancelled on its own slot bit, so the write needs no cancel either.
  assign result_write = result_valid_q && (result_q.outcome == LD_HIT) && (result_q.dest_tag != '0);

  always_comb begin
    agu_all_wb_r1.valid = result_write;
    agu_all_wb_r1.tag   = result_q.dest_tag;
    agu_all_wb_r1.data  = result_q.data;
  end

  always_comb begin
    agu_rob_ld_cmp          = '0;
    agu_rob_ld_cmp.valid    = result_done;
    agu_rob_ld_cmp.rob_idx  = result_q.rob_idx;
    agu_rob_ld_cmp.part     = result_q.part;
    agu_rob_ld_cmp.mcheck   = result_q.mcheck;
    agu_rob_ld_cmp.dest_tag = result_q.dest_tag;
    agu_rob_ld_cmp.data     = result_q.data;
    agu_rob_ld_cmp.thread   = result_q.thread;
  end

  // Release follows the registered outcome, never the cancel. A base flip read in the two
  // cycles before the scrub's write of its register is the one that the scrub corrected, so
  // the load reissues on the normal path.
  always_comb begin
    agu_prt_release[0].valid = result_load && (result_done || result_q.outcome == LD_MISS);
    agu_prt_release[0].idx = result_q.idx;
    agu_prt_release[1].valid = sta_done;
    agu_prt_release[1].idx = addr_q.idx;

    agu_prt_revert[0].valid = result_load && (result_q.outcome == LD_REPLAY);
    agu_prt_revert[0].idx = result_q.idx;
    agu_prt_revert[0].fix = '0;
    agu_prt_revert[1].valid = addr_live && addr_q.replay;
    agu_prt_revert[1].idx = addr_q.idx;
    agu_prt_revert[1].fix = scrub_wrote(prf_agu_scrub_notice, addr_q.base_tag) ? 2'b00 : FixBase;
  end

  // R2
  // A write that went ahead under a kill or flush is not kept for the bypass.
  logic   r2_valid_q;
  preg_t  r2_tag_q;
  xdata_t r2_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2_valid_q <= 1'b0;
    end else begin
      r2_valid_q <= result_write && !result_killed && !result_flushed;
    end
  end

  always_ff @(posedge clk) begin
    if (result_write) begin
      r2_tag_q  <= result_q.dest_tag;
      r2_data_q <= result_q.data;
    end
  end

  assign agu_all_wb_r2.valid = r2_valid_q;
  assign agu_all_wb_r2.tag   = r2_tag_q;
  assign agu_all_wb_r2.data  = r2_data_q;

  // SELECT CONDITIONS
  // A fill notice that is offered and not taken holds off new loads, so the port drains
  // within three cycles. A notice taken this cycle no longer blocks.
  always_comb begin
    agu_prt_open = '0;
    agu_prt_open.any_open = 1'b1;
    agu_prt_open.load_open = rpl_agu_load_open && !(lsu_agu_fill_notice.valid && !agu_lsu_fill_ready);
  end

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = ^{
    prt_agu_sel.src2_tag,
    prt_agu_sel.src_fix[1],
    prt_agu_sel.kind.is_mul,
    prt_agu_sel.kind.is_div,
    prt_agu_sel.kind.is_pc,
    prt_agu_sel.mul_fix_kept,
    pld_agu_rd_data.use_imm,
    pld_agu_rd_data.br_owner,
    pld_agu_rd_data.br_tag,
    lsu_agu_rsp.valid,
    lsu_agu_rsp.thread,
    lsu_agu_fill_data.valid
  };

  assign agu_prt_hold = '0;

endmodule
