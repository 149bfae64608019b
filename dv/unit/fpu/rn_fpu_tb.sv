// Unit testbench of the FP port with its write-slot table.
`ifndef RN_FPU_TB_SCALE
`define RN_FPU_TB_SCALE 1
`endif
`ifndef RN_FPU_MIN_OPS
`define RN_FPU_MIN_OPS 0
`endif

module rn_fpu_tb;
  import rn_pkg::*;

  import "DPI-C" function void rn_fp_ref(
    input int uop,
    input int fmt,
    input int rm,
    input longint unsigned a,
    input longint unsigned b,
    input longint unsigned c,
    output longint unsigned result,
    output int flags
  );

  localparam int Scale = `RN_FPU_TB_SCALE;  // longer runs repeat every phase this many times
  localparam int MinOps = `RN_FPU_MIN_OPS;  // checked completions the run must reach
  localparam int RandomCycles = 8000;
  localparam int FixCycles = 5000;
  localparam int WatchdogCycles = 100000 * Scale;
  localparam int DivLimit = 80;  // select to R1 of any divide
  localparam int DivBoundDouble = 32;  // select to R1 of a divide whose first slot was free
  localparam int DivBoundSingle = 18;
  localparam int FarClaimOfs = FP_FIX_SLOT_OFS + 1;

  typedef enum int {
    PH_RANDOM,
    PH_FIX,
    PH_PIPE_STREAM,
    PH_GIVE_BACK,
    PH_TAKE_BACK,
    PH_FAR_KILL,
    PH_DIV_KILL,
    PH_DIV_FLUSH,
    PH_SELECT_KILL,
    PH_ERROR_MIX,
    PH_CHECK,
    PH_THREAD_FLUSH
  } phase_e;

  // Where a source operand comes from
  typedef enum int {
    SRC_NONE,  // integer register 0, or a source the op does not use
    SRC_RF,
    SRC_R1,
    SRC_R2
  } src_e;

  typedef bit [MAX_SRC-1:0] src_bits_t;

  // MODEL RECORD
  typedef struct {
    bit                  valid;
    bit                  alive;
    int                  id;
    bit                  is_div;
    bit                  fix;
    src_bits_t           src_fix;            // corrected op: sources whose flip sent it there
    uop_e                uop;
    fp_fmt_e             fmt;
    fp_rm_e              rm;
    xdata_t              value[MAX_SRC];
    xdata_t              raw[MAX_SRC];       // register-file word as read, flipped bits included
    xdata_t              stale[MAX_SRC];     // unrelated data on the inputs the op must not use
    src_e from[MAX_SRC];
    preg_t               tag[MAX_SRC];
    preg_t               dest_tag;
    ent_idx_t            idx;
    rob_idx_t            rob_idx;
    bit                  part;
    br_mask_t            br_mask;
    shadow_t             shadow;
    bit                  perr;
    src_bits_t           single_bit;
    src_bits_t           double_bit;
    ecc_t                syndrome[MAX_SRC];
    int                  sel_cycle;
    int                  claim_slot;         // absolute R1 cycle claimed by a divide
    int                  claim_offset;
    bit                  reclaimed;          // a corrected op took the divide's first claim
    thread_t             thread;
    src_bits_t           src_spec;           // woken under a shadow not yet resolved
    src_bits_t           scrubbed_once;      // a scrub notice has acted on the source before
    int                  check_cycle;        // cycle of the revert, hold and event of a check
    bit                  check_from_rr;
    xdata_t              result;             // reference result and flags
    fflags_t             flags;
  } op_t;

  logic                                    clk = 1'b0;
  logic                                    rst_n = 1'b0;
  int                                      cycle = 0;
  int                                      errors = 0;
  phase_e                                  phase = PH_RANDOM;

  // DUT SIGNALS
  thread_vec_t                             rob_all_flush;
  br_mask_t                                rcv_all_kill_mask;
  br_mask_t                                rcv_all_clear_mask;
  shadow_t                                 rpl_all_cancel;
  shadow_t                                 rpl_all_confirm;
  sel_t                                    sel;
  sel_t                                    sel_in;  // grant as the partition marks it
  ent_idx_t                                pld_idx;
  payload_t                                pld_data;
  logic                                    pld_perr;
  rd_req_t                                 int_rd_req;
  rd_req_t            [       MAX_SRC-1:0] fp_rd_req;
  xdata_t             [       MAX_SRC-1:0] operand;
  logic               [       MAX_SRC-1:0] use_rf;
  ecc_flag_t                               int_ecc;
  ecc_t                                    int_syndrome;
  xdata_t                                  int_fixed_data;
  ecc_flag_t          [       MAX_SRC-1:0] fp_ecc;
  ecc_t               [       MAX_SRC-1:0] fp_syndrome;
  xdata_t             [       MAX_SRC-1:0] fp_fixed_data;
  logic               [     WBS_SLOTS-1:0] slot_busy;
  slot_claim_t                             div_claim;
  logic               [     WBS_SLOTS-1:0] slot_free;
  bus_t                                    bus;
  bus_t               [NUM_BUS_COPIES-1:1] bus_copy;
  tag_valid_t                              wb_ex;
  wb_t                                     wb_r1;
  wb_t                                     wb_r2;
  cmp_t                                    cmp;
  port_open_t                              port_open;
  ent_release_t       [               1:0] release_ch;
  ent_revert_t        [               1:0] revert_ch;
  ent_hold_t                               hold;
  err_event_t                              err;
  logic               [     WBS_SLOTS-1:0] mdu_slot_busy;
  logic               [               1:0] fill_open;
  scrub_notice_pair_t                      int_notice;
  scrub_notice_pair_t                      fp_notice;

  always #5 clk = !clk;

  rn_fpu u_fpu (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rob_all_flush        (rob_all_flush),
      .rcv_all_kill_mask    (rcv_all_kill_mask),
      .rcv_all_clear_mask   (rcv_all_clear_mask),
      .rpl_all_cancel       (rpl_all_cancel),
      .rpl_all_confirm      (rpl_all_confirm),
      .prt_fpu_sel          (sel_in),
      .fpu_pld_rd_idx       (pld_idx),
      .pld_fpu_rd_data      (pld_data),
      .pld_fpu_rd_perr      (pld_perr),
      .fpu_prf_rd_req       (int_rd_req),
      .fpu_fprf_rd_req      (fp_rd_req),
      .byp_fpu_operand      (operand),
      .byp_fpu_use_rf       (use_rf),
      .prf_fpu_ecc          (int_ecc),
      .prf_fpu_syndrome     (int_syndrome),
      .prf_fpu_fixed_data   (int_fixed_data),
      .fprf_fpu_ecc         (fp_ecc),
      .fprf_fpu_syndrome    (fp_syndrome),
      .fprf_fpu_fixed_data  (fp_fixed_data),
      .prf_fpu_scrub_notice (int_notice),
      .fprf_fpu_scrub_notice(fp_notice),
      .wbs_fpu_slot_busy    (slot_busy),
      .fpu_wbs_div_claim    (div_claim),
      .fpu_wbs_slot_free    (slot_free),
      .fpu_all_bus          (bus),
      .fpu_all_bus_copy     (bus_copy),
      .fpu_all_wb_ex        (wb_ex),
      .fpu_all_wb_r1        (wb_r1),
      .fpu_all_wb_r2        (wb_r2),
      .fpu_rob_cmp          (cmp),
      .fpu_prt_open         (port_open),
      .fpu_prt_release      (release_ch),
      .fpu_prt_revert       (revert_ch),
      .fpu_prt_hold         (hold),
      .fpu_all_err          (err)
  );

  rn_wbsched u_wbsched (
      .clk              (clk),
      .rst_n            (rst_n),
      .rob_all_flush    (rob_all_flush),
      .prt_wbs_mdu_sel  ('0),
      .mdu_wbs_div_claim('0),
      .mdu_wbs_slot_free('0),
      .wbs_mdu_slot_busy(mdu_slot_busy),
      .prt_wbs_fpu_sel  (sel_in),
      .fpu_wbs_div_claim(div_claim),
      .fpu_wbs_slot_free(slot_free),
      .wbs_fpu_slot_busy(slot_busy),
      .prt_wbs_agu_sel  ('0),
      .wbs_agu_fill_open(fill_open),
      .wbs_agu_a1_busy  ()
  );

  // The partition grants no entry of a flushed thread or with a cancelled shadow, and
  // the stimulus keeps to that, so a grant carries only the corrected-path term beside
  // its record.
  function automatic sel_t marked(sel_t grant);
    sel_t result = grant;
    result.mul_fix_kept = grant.valid && grant.kind.is_mul && grant.fix;
    return result;
  endfunction

  assign sel_in = marked(sel);

  // OPS
  uop_e pipe_uops[$] = '{
      UOP_FMADD,
      UOP_FMSUB,
      UOP_FNMSUB,
      UOP_FNMADD,
      UOP_FADD,
      UOP_FSUB,
      UOP_FMUL,
      UOP_FSGNJ,
      UOP_FSGNJN,
      UOP_FSGNJX,
      UOP_FMIN,
      UOP_FMAX,
      UOP_FEQ,
      UOP_FLT,
      UOP_FLE,
      UOP_FCLASS,
      UOP_FMV_X_F,
      UOP_FMV_F_X,
      UOP_FCVT_W_F,
      UOP_FCVT_WU_F,
      UOP_FCVT_L_F,
      UOP_FCVT_LU_F,
      UOP_FCVT_F_W,
      UOP_FCVT_F_WU,
      UOP_FCVT_F_L,
      UOP_FCVT_F_LU,
      UOP_FCVT_F_F
  };
  uop_e div_uops[$] = '{UOP_FDIV, UOP_FSQRT};

  function automatic int used_sources(uop_e uop);
    if (uop inside {[UOP_FMADD : UOP_FNMADD]}) return 3;
    if (uop inside {UOP_FSQRT, UOP_FCLASS, UOP_FMV_X_F, UOP_FMV_F_X} ||
        uop inside {[UOP_FCVT_W_F : UOP_FCVT_F_F]})
      return 1;
    return 2;
  endfunction

  // Format of the FP source words: FCVT_F_F names its destination
  function automatic bit source_double(uop_e uop, fp_fmt_e fmt);
    if (uop == UOP_FCVT_F_F) return fmt == FMT_S;
    return fmt == FMT_D;
  endfunction

  // STIMULUS VALUES
  function automatic xdata_t random_word();
    return {$urandom, $urandom};
  endfunction

  function automatic int pick(int count);
    return $urandom_range(count - 1, 0);
  endfunction

  // A fraction with a pattern that stresses rounding
  function automatic xdata_t fraction(int width);
    xdata_t value = random_word();
    xdata_t mask = (xdata_t'(1) << width) - 1;
    case (pick(
        6
    ))
      0: value = '0;
      1: value = mask;
      2: value = value & ~((xdata_t'(1) << pick(width)) - 1);
      3: value = value | ((xdata_t'(1) << pick(width)) - 1);
      4: value = xdata_t'(1) << pick(width);
      default: ;
    endcase
    return value & mask;
  endfunction

  function automatic xdata_t fp_value(bit is_double);
    int exp_w = is_double ? 11 : 8;
    int man_w = is_double ? 52 : 23;
    int bias = is_double ? 1023 : 127;
    xdata_t sign = xdata_t'(pick(2));
    xdata_t exponent;
    xdata_t man = fraction(man_w);
    case (pick(
        8
    ))
      0: return is_double ? random_word() : {32'hffff_ffff, $urandom};
      1: begin
        exponent = (1 << exp_w) - 1;
        if (pick(2) == 0) man = '0;
        else if (pick(2) == 0) man[man_w-1] = 1'b0;
        if (man == '0 && pick(2) == 0) exponent = 0;
      end
      2: exponent = 0;
      3, 4: exponent = xdata_t'(bias - 4 + pick(72));
      5: exponent = xdata_t'(bias - 30 + pick(60));
      default: exponent = xdata_t'(pick(1 << exp_w));
    endcase
    if (is_double) return (sign << 63) | (exponent << 52) | man;
    // Now and then a single is not properly boxed
    return {(pick(24) == 0) ? $urandom : 32'hffff_ffff, sign[0], exponent[7:0], man[22:0]};
  endfunction

  function automatic xdata_t int_value();
    xdata_t value;
    case (pick(
        6
    ))
      0: value = random_word();
      1: value = random_word() >> pick(64);
      2: value = (xdata_t'(1) << pick(64)) + xdata_t'(pick(3)) - 1;
      3: value = {{32{pick(2) == 1}}, $urandom};
      4: value = fraction(25) << pick(40);
      default: value = ((xdata_t'(1) << 53) + xdata_t'(pick(8)) - 4) << pick(11);
    endcase
    return (pick(4) == 0) ? -value : value;
  endfunction

  function automatic xdata_t flip_bits(xdata_t value, int count);
    xdata_t result = value;
    int first = $urandom_range(0, XLEN - 1);
    result[first] = !result[first];
    if (count > 1) result[(first+1+$urandom_range(0, XLEN-2))%XLEN] ^= 1'b1;
    return result;
  endfunction

  int seen[string];  // cases reached, by name

  // ERROR RULES
  // A plain op checks its operands in EX1 (S+2). A corrected op takes them
  // corrected in RC (S+2) and starts in S+3, where only an uncorrectable
  // error counts.
  function automatic int ex_age(op_t op);
    return op.fix ? 3 : 2;
  endfunction

  function automatic int pipe_r1_age(op_t op);
    return ex_age(op) + FP_EX_STAGES;
  endfunction

  function automatic src_bits_t rf_sources(op_t op);
    src_bits_t rf;
    for (int src = 0; src < MAX_SRC; src++) rf[src] = op.from[src] == SRC_RF;
    return rf;
  endfunction

  function automatic bit op_mcheck(op_t op);
    return op.perr || |(rf_sources(op) & op.double_bit);
  endfunction

  function automatic src_bits_t single_sources(op_t op);
    return rf_sources(op) & op.single_bit;
  endfunction

  function automatic bit op_replay(op_t op);
    return !op.fix && !op_mcheck(op) && |single_sources(op);
  endfunction

  // A register read by several sources is named once, by the first of them
  function automatic src_bits_t once_each(op_t op, src_bits_t sources);
    src_bits_t named = sources;
    for (int src = 1; src < MAX_SRC; src++) begin
      for (int earlier = 0; earlier < src; earlier++) begin
        if (named[earlier] && op.tag[earlier] == op.tag[src]) named[src] = 1'b0;
      end
    end
    return named;
  endfunction

  // Single-bit sources an error event must name: on the corrected path only
  // those without a fix bit
  function automatic src_bits_t named_sources(op_t op);
    src_bits_t named = single_sources(op) & ~(rf_sources(op) & op.double_bit);
    if (op.fix) named &= ~op.src_fix;
    return once_each(op, named);
  endfunction

  function automatic bit event_expected(op_t op);
    return op_mcheck(op) || |named_sources(op);
  endfunction

  function automatic xdata_t expected_data(op_t op);
    return op_mcheck(op) ? '0 : op.result;
  endfunction

  function automatic fflags_t expected_flags(op_t op);
    return op_mcheck(op) ? '0 : op.flags;
  endfunction

  // A flip read just before the scrub wrote its register reissues on the
  // normal path, unless a notice already acted on that source once.
  function automatic src_bits_t revert_fix(op_t op, src_bits_t flipped);
    src_bits_t fix = flipped;
    for (int src = 0; src < MAX_SRC; src++) begin
      scrub_notice_pair_t notice = tag_is_fp(op.tag[src]) ? fp_notice : int_notice;
      if (fix[src] && scrub_wrote(notice, op.tag[src])) begin
        if (op.scrubbed_once[src]) begin
          seen["fix bit kept past a spent scrub notice"]++;
        end else begin
          fix[src] = 1'b0;
          seen["fix bit dropped by a scrub"]++;
        end
      end
    end
    return fix;
  endfunction

  function automatic int first_of(src_bits_t sources);
    for (int src = 0; src < MAX_SRC; src++) if (sources[src]) return src;
    return 0;
  endfunction

  // STIMULUS
  int error_rate = 1;  // errors injected in this many ops of ten
  int fix_rate = 20;  // percent of grants on the corrected path, where allowed
  int kill_rate = 25;  // one kill in this many cycles
  int cancel_rate = 10;  // one cancel in this many cycles
  int flush_rate = 200;  // one flush in this many cycles
  int thread_flush_rate = 0;  // one flush of a single thread in this many cycles, 0 for none
  int next_id = 1;

  // A source is speculative when it was woken under a shadow still open at
  // select, so an op with a shadow has at least one such source. Sources that
  // name one register were woken together.
  function automatic src_bits_t pick_spec(op_t op);
    src_bits_t spec = '0;
    int first = -1;
    if (op.shadow == '0) return '0;
    for (int src = 0; src < MAX_SRC; src++) begin
      if (op.tag[src] == '0) continue;
      if (first < 0) first = src;
      spec[src] = pick(2);
      for (int earlier = 0; earlier < src; earlier++) begin
        if (op.tag[earlier] == op.tag[src]) spec[src] = spec[earlier];
      end
    end
    if (spec == '0 && first >= 0) begin
      for (int src = 0; src < MAX_SRC; src++) spec[src] = op.tag[src] == op.tag[first];
    end
    return spec;
  endfunction

  function automatic preg_t random_fp_tag();
    return fp_tag(preg_idx_t'($urandom_range(0, NUM_FP_PREGS - 1)));
  endfunction

  function automatic preg_t random_int_tag();
    return int_tag(preg_idx_t'($urandom_range(1, NUM_PREGS - 1)));
  endfunction

  // Sources that name one register see the same word, kind and errors
  function automatic void share_reads(ref op_t op);
    for (int src = 1; src < MAX_SRC; src++) begin
      for (int earlier = 0; earlier < src; earlier++) begin
        if (op.tag[earlier] == op.tag[src] && op.tag[src] != '0) begin
          op.value[src] = op.value[earlier];
          op.from[src] = op.from[earlier];
          op.raw[src] = op.raw[earlier];
          op.single_bit[src] = op.single_bit[earlier];
          op.double_bit[src] = op.double_bit[earlier];
          op.syndrome[src] = op.syndrome[earlier];
        end
      end
    end
  endfunction

  function automatic void draw_sources(ref op_t op);
    int used = used_sources(op.uop);
    for (int src = 0; src < MAX_SRC; src++) begin
      int kind = $urandom_range(0, 9);
      op.stale[src] = random_word();
      op.syndrome[src] = ecc_t'($urandom);
      op.single_bit[src] = 1'b0;
      op.double_bit[src] = 1'b0;
      if (src >= used) begin
        op.tag[src]   = '0;
        op.value[src] = '0;
        op.from[src]  = SRC_NONE;
      end else if (src == 0 && uop_fp_int_src(op.uop)) begin
        op.tag[src]   = (pick(10) == 0) ? '0 : random_int_tag();
        op.value[src] = (op.tag[src] == '0) ? '0 : int_value();
      end else begin
        op.tag[src]   = random_fp_tag();
        op.value[src] = fp_value(source_double(op.uop, op.fmt));
      end
      if (src < used && op.tag[src] != '0) begin
        if (kind < 6) op.from[src] = SRC_RF;
        else if (kind < 8) op.from[src] = SRC_R1;
        else op.from[src] = SRC_R2;
      end else begin
        op.from[src] = SRC_NONE;
      end
      op.raw[src] = op.value[src];
      if (op.from[src] == SRC_RF && $urandom_range(0, 9) < error_rate) begin
        int flips = $urandom_range(0, 2);
        op.single_bit[src] = flips != 2;
        op.double_bit[src] = flips == 2;
        op.raw[src] = flip_bits(op.value[src], op.single_bit[src] ? 1 : 2);
      end
    end
  endfunction

  function automatic void reference(ref op_t op);
    longint unsigned result;
    int flags;
    rn_fp_ref(op.uop, op.fmt, op.rm, op.value[0], op.value[1], op.value[2], result, flags);
    if (flags < 0) $fatal(1, "reference refused %s", op.uop.name());
    op.result = result;
    op.flags  = fflags_t'(flags);
  endfunction

  function automatic op_t new_op(bit is_div, bit fix, int now);
    op_t op;
    int  used;
    op.valid = 1'b1;
    op.alive = 1'b1;
    op.id = next_id++;
    op.is_div = is_div;
    op.fix = fix;
    op.uop = is_div ? div_uops[pick(div_uops.size())] : pipe_uops[pick(pipe_uops.size())];
    op.fmt = fp_fmt_e'(pick(2));
    op.rm = fp_rm_e'(pick(5));
    op.perr = ($urandom_range(0, 9) < error_rate) && ($urandom_range(0, 3) == 0);
    draw_sources(op);
    used = used_sources(op.uop);

    // Two or three sources sometimes read one FP register
    if (used > 1 && !uop_fp_int_src(op.uop) && pick(12) == 0) begin
      op.tag[1] = op.tag[0];
      if (used > 2 && pick(2) == 0) op.tag[2] = op.tag[0];
    end
    if (used > 2 && pick(12) == 0) op.tag[2] = op.tag[1];
    share_reads(op);

    if (uop_fp_int_dest(op.uop)) op.dest_tag = (pick(10) == 0) ? '0 : random_int_tag();
    else op.dest_tag = random_fp_tag();
    op.idx = ent_idx_t'($urandom_range(0, FP_ENTRIES - 1));
    op.rob_idx = rob_idx_t'($urandom);
    op.part = pick(2);
    op.br_mask = br_mask_t'($urandom) & br_mask_t'($urandom) & br_mask_t'($urandom);
    op.shadow = shadow_t'($urandom) & shadow_t'($urandom) & shadow_t'($urandom);
    op.sel_cycle = now;
    op.claim_slot = -1;
    op.claim_offset = -1;
    op.thread = thread_t'((NUM_THREADS > 1) ? pick(2) : 0);
    op.scrubbed_once = (pick(4) == 0) ? src_bits_t'($urandom) : '0;

    // A corrected op was sent there by a flip on one or more sources
    if (fix) begin
      src_bits_t real_tag;
      for (int src = 0; src < MAX_SRC; src++) real_tag[src] = op.tag[src] != '0;
      op.src_fix = src_bits_t'($urandom) & real_tag;
      if (op.src_fix == '0) op.src_fix = real_tag & ~(real_tag - 1);
    end

    // Directed error mixes: parity beside flipped registers, and a corrected
    // op that finds a new flip beside the one it was sent for
    if (phase == PH_ERROR_MIX && used > 1 && pick(2) == 0) begin
      int fixed_src = pick(used);
      op.perr = !fix;
      op.src_fix = fix ? src_bits_t'(1) << fixed_src : '0;
      for (int src = 0; src < used; src++) begin
        if (op.tag[src] == '0) continue;
        op.from[src] = SRC_RF;
        op.double_bit[src] = 1'b0;
        op.single_bit[src] = !fix || src != fixed_src || pick(2) == 0;
        op.raw[src] = op.single_bit[src] ? flip_bits(op.value[src], 1) : op.value[src];
      end
      share_reads(op);
    end
    reference(op);
    return op;
  endfunction

  // MODEL STATE
  op_t flight[$];
  op_t checks[$];  // plain ops removed by a cancel in RR or EX1, whose check is still to come
  sel_t prev_sel;
  int reserved[int];  // owner id of each absolute R1 cycle held in the write-slot table
  bit div_ids[int];
  bit pipe_given_back[int];  // slots given back by a pipelined op
  bit div_given_back[int];  // slots given back by a killed divide
  bit drop_given_back[int];  // slots given back by a pipelined op dropped in RR
  op_t late_give_back[$];  // grants killed in their select cycle, dropped in RR now
  int drop_cycle = -100;  // last select cycle of a dropped pipelined op
  bit last_grant_fix;
  int fix_run;  // corrected grants in a row
  op_t r2_expect;
  bit div_pending;  // a divide selected and not yet finished or dead
  int claim_owner;
  bit take_back_wanted;

  function automatic op_t empty_op();
    op_t op;
    op.valid = 1'b0;
    op.alive = 1'b0;
    op.id = 0;
    op.uop = UOP_FADD;
    op.fix = 1'b0;
    op.is_div = 1'b0;
    op.perr = 1'b0;
    op.dest_tag = '0;
    op.sel_cycle = -100;
    for (int src = 0; src < MAX_SRC; src++) begin
      op.from[src] = SRC_NONE;
      op.tag[src]  = '0;
    end
    return op;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("cycle %0d, %s: %s", cycle, phase.name(), what);
      foreach (flight[i]) begin
        $display("   %s.%s rm %0d id %0d fix %0b sel %0d alive %0b claim %0d mask %h replay %0b",
                 flight[i].uop.name(), flight[i].fmt.name(), flight[i].rm, flight[i].id,
                 flight[i].fix, flight[i].sel_cycle, flight[i].alive, flight[i].claim_slot,
                 flight[i].br_mask, op_replay(flight[i]));
      end
    end
  endtask

  function automatic bit op_flushed(thread_t thread);
    return thread_flushed(rob_all_flush, thread);
  endfunction

  function automatic bit killed_now(op_t op);
    return op_flushed(op.thread) || |(op.br_mask & rcv_all_kill_mask);
  endfunction

  // Records up to EX1 carry a shadow, the later ones do not
  function automatic bit dies_now(op_t op, int now);
    int age = now - op.sel_cycle;
    return killed_now(op) || (age <= ex_age(op) && |(op.shadow & rpl_all_cancel));
  endfunction

  function automatic string stage_name(op_t op, int age);
    if (age == 0) return "SC";
    if (age == 1) return "RR";
    if (op.fix && age == 2) return "RC";
    if (age == ex_age(op)) return "EX1";
    if (!op.is_div)
      return (age == pipe_r1_age(op)) ? "R1" : $sformatf("EX%0d", age - ex_age(op) + 1);
    return (op.claim_slot >= 0) ? "the divider holding a slot" : "the divider";
  endfunction

  // A flush request names one thread, sometimes both
  function automatic thread_vec_t pick_flush();
    if (NUM_THREADS == 1 || pick(3) == 0) return '1;
    return thread_vec_t'(1) << $urandom_range(0, NUM_THREADS - 1);
  endfunction

  function automatic bit owned_by_divide(int slot);
    return reserved.exists(slot) && div_ids.exists(reserved[slot]);
  endfunction

  function automatic br_mask_t one_bit_of(br_mask_t mask);
    br_mask_t result = '0;
    for (int bit_index = 0; bit_index < BR_MASK_W; bit_index++) begin
      if (mask[bit_index]) result = br_mask_t'(1) << bit_index;
    end
    return result;
  endfunction

  // CONTROLS
  br_mask_t kill_next = '0;
  thread_vec_t flush_next = '0;

  task automatic drive_controls(int now);
    br_mask_t kill = kill_next;
    br_mask_t clear = '0;
    shadow_t cancel = '0;
    shadow_t confirm = '0;
    bit random_kills = phase inside {
        PH_RANDOM, PH_FIX, PH_GIVE_BACK, PH_ERROR_MIX, PH_CHECK, PH_THREAD_FLUSH
    };
    if (random_kills && $urandom_range(1, kill_rate) == 1) kill[pick(BR_MASK_W)] = 1'b1;
    if (phase == PH_SELECT_KILL && pick(2) == 0) kill[pick(BR_MASK_W)] = 1'b1;
    if (pick(6) == 0) clear = br_mask_t'($urandom) & ~kill;
    if ($urandom_range(1, cancel_rate) == 1) cancel[pick(SHADOW_W)] = 1'b1;

    // Cancel plain ops in RR and EX1 on purpose, so that their checks run
    if (phase == PH_CHECK && pick(2) == 0) begin
      foreach (flight[i]) begin
        int age = now - flight[i].sel_cycle;
        if (flight[i].alive && !flight[i].fix && age inside {1, 2} && flight[i].shadow != '0 &&
            pick(
                2
            ) == 0) begin
          for (int bit_index = 0; bit_index < SHADOW_W; bit_index++) begin
            if (flight[i].shadow[bit_index]) cancel = shadow_t'(1) << bit_index;
          end
        end
      end
    end

    // Sometimes kill a check record in EX1, or in the cycle of its revert
    if (phase == PH_CHECK && pick(3) == 0) begin
      foreach (checks[i]) begin
        if ((checks[i].check_cycle == now || checks[i].check_cycle == now + 1) && checks[i].br_mask != '0)
          kill = one_bit_of(checks[i].br_mask);
      end
    end
    if (pick(4) == 0) confirm = shadow_t'($urandom) & ~cancel;

    // Sometimes kill a divide in the cycle a corrected op takes its slot
    if (phase == PH_TAKE_BACK && owned_by_divide(now + FP_FIX_SLOT_OFS) && pick(3) == 0) begin
      foreach (flight[i]) begin
        if (flight[i].id == reserved[now+FP_FIX_SLOT_OFS] && flight[i].br_mask != '0)
          kill = one_bit_of(flight[i].br_mask);
      end
    end

    // Recovery never kills and clears one tag in the same cycle.
    clear &= ~kill;
    rob_all_flush = flush_next;

    // Sometimes flush the other thread as a corrected op may take a divide's slot
    if (phase == PH_TAKE_BACK && NUM_THREADS > 1 && owned_by_divide(
            now + FP_FIX_SLOT_OFS
        ) && pick(
            4
        ) == 0) begin
      foreach (flight[i]) begin
        if (flight[i].id == reserved[now+FP_FIX_SLOT_OFS])
          rob_all_flush |= thread_vec_t'(1) << !flight[i].thread;
      end
    end
    if (phase inside {PH_RANDOM, PH_FIX} && $urandom_range(1, flush_rate) == 1)
      rob_all_flush |= pick_flush();
    if (thread_flush_rate != 0 && $urandom_range(1, thread_flush_rate) == 1)
      rob_all_flush |= thread_vec_t'(1) << pick(NUM_THREADS);
    drive_notices(now);
    rcv_all_kill_mask = kill;
    rcv_all_clear_mask = clear;
    rpl_all_cancel = cancel;
    rpl_all_confirm = confirm;
    kill_next = '0;
    flush_next = '0;
  endtask

  // SCRUB NOTICES
  // The files' scrub writes, this cycle's and the one before, now and then on
  // a register that an op about to revert found flipped. Some name the same
  // index in the other file, which must not match.
  task automatic drive_notices(int now);
    preg_t candidates[$];
    int_notice[1] = int_notice[0];
    fp_notice[1]  = fp_notice[0];
    int_notice[0] = '0;
    fp_notice[0]  = '0;
    foreach (flight[i]) begin
      int age = now - flight[i].sel_cycle;
      if (!flight[i].alive || !(age == ex_age(flight[i]) || age == ex_age(flight[i]) + 1)) continue;
      for (int src = 0; src < MAX_SRC; src++) begin
        if (single_sources(flight[i]) [src]) candidates.push_back(flight[i].tag[src]);
      end
    end
    foreach (checks[i]) begin
      if (!((checks[i].check_cycle == now || checks[i].check_cycle == now + 1))) continue;
      for (int src = 0; src < MAX_SRC; src++) begin
        if (check_sources(checks[i]) [src]) candidates.push_back(checks[i].tag[src]);
      end
    end
    if (candidates.size() != 0 && pick(3) == 0) begin
      preg_t tag = candidates[pick(candidates.size())];
      bit other_file = pick(5) == 0;
      bit fp_file = tag_is_fp(tag) ^ other_file;
      preg_t named = fp_file ? fp_tag(tag_idx(tag)) : int_tag(tag_idx(tag));
      if (fp_file) fp_notice[0] = '{valid: 1'b1, tag: named};
      else int_notice[0] = '{valid: 1'b1, tag: named};
    end else if (pick(20) == 0) begin
      int_notice[0] = '{valid: 1'b1, tag: random_int_tag()};
    end else if (pick(20) == 0) begin
      fp_notice[0] = '{valid: 1'b1, tag: random_fp_tag()};
    end
  endtask

  task automatic quiet_controls();
    int_notice         = '0;
    fp_notice          = '0;
    rob_all_flush      = '0;
    rcv_all_kill_mask  = '0;
    rcv_all_clear_mask = '0;
    rpl_all_cancel     = '0;
    rpl_all_confirm    = '0;
  endtask

  // SELECT AND PORT INPUTS
  // The select follows the port conditions the way the partition does, and
  // after a corrected grant it takes only another corrected op.
  task automatic drive_ports(int now, int want_pipe, int want_div);
    op_t rr = empty_op();
    op_t op2 = empty_op();
    op_t op = empty_op();
    bit pipe_pick = 1'b0;
    bit div_pick = 1'b0;
    bit fix_pick;
    bit [FP_ENTRIES-1:0] entry_busy = '0;

    prev_sel = sel;
    take_back_wanted = owned_by_divide(now + FP_FIX_SLOT_OFS);
    fix_pick = ($urandom_range(0, 99) < fix_rate) || (phase == PH_TAKE_BACK && take_back_wanted);
    if (last_grant_fix && (!fix_pick || fix_run >= FP_ENTRIES)) begin
      want_pipe = 0;
      want_div  = 0;
    end
    if ($urandom_range(0, 99) < want_div && port_open.div_open) div_pick = 1'b1;
    else if ($urandom_range(
            0, 99
        ) < want_pipe && (fix_pick ? port_open.mul_fix_open : port_open.mul_open))
      pipe_pick = 1'b1;
    if (phase == PH_TAKE_BACK && take_back_wanted && port_open.mul_fix_open && want_pipe != 0) begin
      div_pick  = 1'b0;
      pipe_pick = 1'b1;
    end

    // An entry in flight is issued, so the grant takes another one
    foreach (flight[i]) if (flight[i].alive) entry_busy[flight[i].idx] = 1'b1;
    if (all_flushed(rob_all_flush) || &entry_busy) begin
      div_pick  = 1'b0;
      pipe_pick = 1'b0;
    end
    if (div_pick || pipe_pick) begin
      op = new_op(div_pick, fix_pick, now);
      while (entry_busy[op.idx]) op.idx = ent_idx_t'((int'(op.idx) + 1) % FP_ENTRIES);
      // Like the partition, grant only an op of a thread not flushed now and
      // whose shadow misses this cycle's cancel.
      if (op_flushed(op.thread)) op.thread = !op.thread;
      op.shadow &= ~rpl_all_cancel;
      op.src_spec = pick_spec(op);
      // Sometimes grant again the entry of a check-only record now in EX1
      if (phase == PH_CHECK && !op.fix && pick(2) == 0) begin
        foreach (checks[i]) if (checks[i].sel_cycle == now - 2) op.idx = checks[i].idx;
      end
      if (phase == PH_TAKE_BACK) op.br_mask &= ~rcv_all_kill_mask;
      if (phase == PH_SELECT_KILL && pick(2) == 0) op.br_mask |= rcv_all_kill_mask;
      flight.push_back(op);
    end
    last_grant_fix        = op.valid && op.fix;
    fix_run               = last_grant_fix ? fix_run + 1 : 0;

    sel                   = '0;
    sel.valid             = op.valid;
    sel.idx               = op.idx;
    sel.src1_tag          = op.tag[0];
    sel.src2_tag          = op.tag[1];
    sel.src3_tag          = op.tag[2];
    sel.dest_tag          = op.dest_tag;
    sel.rob_idx           = op.rob_idx;
    sel.part              = op.part;
    sel.br_mask           = op.br_mask;
    sel.shadow            = op.shadow;
    sel.kind.is_mul       = op.valid && !op.is_div;
    sel.kind.is_div       = op.valid && op.is_div;
    sel.fix               = op.valid && op.fix;
    sel.src_fix           = op.valid ? op.src_fix : '0;
    sel.src_spec          = op.valid ? op.src_spec : '0;
    sel.src_scrubbed_once = op.valid ? op.scrubbed_once : '0;
    sel.thread            = op.thread;

    // Payload of the op in RR, anything otherwise. Under a parity error the
    // word is corrupt and may name any op and rounding mode.
    foreach (flight[i]) begin
      if (flight[i].sel_cycle == now - 1) rr = flight[i];
      if (flight[i].sel_cycle == now - 2) op2 = flight[i];
    end
    foreach (checks[i]) if (checks[i].sel_cycle == now - 2) op2 = checks[i];
    pld_data     = payload_t'({$urandom, $urandom});
    pld_data.uop = uop_e'(UOP_FMADD + pick(29));
    pld_perr     = pick(2);
    if (rr.valid) begin
      pld_perr = rr.perr;
      if (!rr.perr) begin
        pld_data.uop = rr.uop;
        pld_data.fmt = rr.fmt;
        pld_data.rm  = rr.rm;
      end
    end

    // Bypass and register-file outputs belong to the op read in the cycle
    // before: a plain op in EX1 or a corrected op in RC. The file that a
    // source's class does not name shows random flags.
    int_ecc        = ecc_flag_t'($urandom);
    int_syndrome   = ecc_t'($urandom);
    int_fixed_data = random_word();
    for (int src = 0; src < MAX_SRC; src++) begin
      operand[src]       = random_word();
      use_rf[src]        = pick(2);
      fp_fixed_data[src] = random_word();
      fp_ecc[src]        = ecc_flag_t'($urandom);
      fp_syndrome[src]   = ecc_t'($urandom);
      if (op2.valid) begin
        use_rf[src] = op2.from[src] == SRC_RF;
        unique case (op2.from[src])
          SRC_NONE: operand[src] = '0;
          SRC_RF: begin
            ecc_flag_t flags;
            operand[src] = op2.raw[src];
            flags.single_bit = op2.single_bit[src];
            flags.double_bit = op2.double_bit[src];
            if (tag_is_fp(op2.tag[src])) begin
              fp_fixed_data[src] = op2.value[src];
              fp_ecc[src] = flags;
              fp_syndrome[src] = op2.syndrome[src];
            end else begin
              int_fixed_data = op2.value[src];
              int_ecc = flags;
              int_syndrome = op2.syndrome[src];
            end
          end
          default: begin
            operand[src] = op2.value[src];
            if (tag_is_fp(op2.tag[src])) fp_fixed_data[src] = op2.stale[src];
            else int_fixed_data = op2.stale[src];
          end
        endcase
      end
    end
  endtask

  // CHECKS
  task automatic check_event(op_t op);
    src_bits_t rf = rf_sources(op);
    src_bits_t double = rf & op.double_bit;
    src_bits_t named = named_sources(op);
    bit mcheck = op_mcheck(op);
    err_kind_e kind = op.perr ? ERR_PARITY : (mcheck ? ERR_ECC_DOUBLE : ERR_ECC_SINGLE);
    int first = mcheck ? first_of(double) : first_of(named);

    if (!err.valid || err.kind !== kind || err.idx !== op.idx || err.rob_idx !== op.rob_idx ||
        err.part !== part_idx_t'(PART_FP) || err.replay !== op_replay(
            op
        ) || err.thread !== op.thread)
      fail($sformatf("error event of %s", op.uop.name()));
    else if (op.perr && (err.tag !== '0 || err.syndrome !== '0))
      fail("parity event names a register");
    else if (!op.perr && (err.tag !== op.tag[first] || err.syndrome !== op.syndrome[first]))
      fail("error event register");
    if (err.single_valid !== named) begin
      fail($sformatf("error event single sources %b, expected %b", err.single_valid, named));
    end else begin
      for (int src = 0; src < MAX_SRC; src++) begin
        if (named[src] && (err.single_tag[src] !== op.tag[src] ||
                           err.single_syndrome[src] !== op.syndrome[src]))
          fail($sformatf("error event single source %0d", src + 1));
      end
    end

    if (op.perr && $countones(named) > 1) seen["parity with two single-bit registers"]++;
    else if (op.perr && |named) seen["single beside parity"]++;
    else if (mcheck && |named) seen["single beside double"]++;
    else if ($countones(named) > 1) seen["two single-bit registers"]++;
    if ($countones(single_sources(op)) > $countones(once_each(op, single_sources(op))))
      seen["flipped register read by two sources"]++;
    if (|(named & ~3'b001) && !tag_is_fp(op.tag[0]) && |(named & 3'b001))
      seen["integer and FP registers in one event"]++;
    if (named[0] && !tag_is_fp(op.tag[0])) seen["single-bit error on the integer source"]++;
    if (named[2]) seen["single-bit error on source 3"]++;
    if (op.fix && |named) seen["corrected single-bit error on a new source"]++;
    if (op.fix) seen[{"corrected ", kind.name()}]++;
    else seen[kind.name()]++;
  endtask

  // Final register-file sources that a check record finds flipped
  function automatic src_bits_t check_sources(op_t op);
    return rf_sources(op) & op.single_bit & ~op.src_spec;
  endfunction

  task automatic check_check_event(op_t op, src_bits_t found);
    src_bits_t named = once_each(op, found);
    int first = first_of(named);
    if (!err.valid || err.kind !== ERR_ECC_SINGLE || err.replay !== 1'b0 || err.idx !== op.idx ||
        err.rob_idx !== op.rob_idx || err.part !== part_idx_t'(PART_FP) ||
        err.thread !== op.thread)
      fail($sformatf("check event of %s", op.uop.name()));
    else if (err.tag !== op.tag[first] || err.syndrome !== op.syndrome[first])
      fail("check event register");
    if (err.single_valid !== named) begin
      fail($sformatf("check event single sources %b, expected %b", err.single_valid, named));
    end else begin
      for (int src = 0; src < MAX_SRC; src++) begin
        if (named[src] && (err.single_tag[src] !== op.tag[src] ||
                           err.single_syndrome[src] !== op.syndrome[src]))
          fail($sformatf("check event single source %0d", src + 1));
      end
    end
    if (op.perr) seen["check finds a flip beside a parity error"]++;
  endtask

  task automatic check_completion(op_t op, string what);
    if (!cmp.valid || cmp.rob_idx !== op.rob_idx || cmp.dest_tag !== op.dest_tag ||
        cmp.part !== op.part || cmp.thread !== op.thread || cmp.mcheck !== op_mcheck(
            op
        ))
      fail($sformatf("%s completion of %s", what, op.uop.name()));
    else if (cmp.data !== expected_data(op) || cmp.fflags !== expected_flags(op))
      fail($sformatf(
           "%s%s.%s rm %0d %h %h %h: got %h/%h, expected %h/%h",
           op.fix ? "corrected " : "",
           op.uop.name(),
           op.fmt.name(),
           op.rm,
           op.value[0],
           op.value[1],
           op.value[2],
           cmp.data,
           cmp.fflags,
           expected_data(
               op
           ),
           expected_flags(
               op
           )
           ));
    else count_completion(op);
  endtask

  task automatic check_outputs(int now);
    bit bus_expected = 1'b0;
    bit wb_ex_expected = 1'b0;
    bit cmp_expected = 1'b0;
    bit write_expected = 1'b0;
    preg_t write_tag = '0;
    xdata_t write_data = '0;
    ent_idx_t release_idx = '0;
    bit revert_expected = 1'b0;
    bit err_expected = 1'b0;
    bit hold_expected = 1'b0;
    ent_idx_t hold_idx = '0;
    bit fix_open_expected;
    claim_owner = -1;

    // Checks of ops removed by a cancel, due where a live op's revert would be
    foreach (checks[i]) begin
      op_t op = checks[i];
      src_bits_t found = check_sources(op);
      bit regrant = prev_sel.valid && prev_sel.idx == op.idx;
      string name = {
        op.is_div ? "divide" : "pipelined op", " check from ", op.check_from_rr ? "RR" : "EX1"
      };
      if (op.check_cycle != now) continue;
      if (|(rf_sources(op) & op.single_bit & op.src_spec))
        seen["check leaves a flipped speculative source alone"]++;
      if (|(rf_sources(op) & op.double_bit & ~op.src_spec))
        seen["check ignores a double-bit final source"]++;
      if (found == '0) continue;
      if (regrant) begin
        seen["check dropped for the entry granted again"]++;
        continue;
      end
      seen[{name, " finds a flip"}]++;
      hold_expected = 1'b1;
      hold_idx = op.idx;
      err_expected = 1'b1;
      check_check_event(op, found);
      if (killed_now(op)) begin
        seen["check revert killed in its cycle"]++;
      end else begin
        revert_expected = 1'b1;
        if (!revert_ch[0].valid || revert_ch[0].idx !== op.idx || revert_ch[0].fix !== revert_fix(
                op, found
            ))
          fail("check revert");
      end
    end

    // Write-slot table against its own model
    for (int ofs = 0; ofs < WBS_SLOTS; ofs++) begin
      if (slot_busy[ofs] !== reserved.exists(now + ofs)) begin
        fail($sformatf("slot table bit %0d is %0b", ofs, slot_busy[ofs]));
        break;
      end
    end
    if (port_open.mul_open !== !reserved.exists(now + FP_SLOT_OFS)) fail("mul_open");
    fix_open_expected = !reserved.exists(now + FP_FIX_SLOT_OFS) ||
        owned_by_divide(now + FP_FIX_SLOT_OFS);
    if (port_open.mul_fix_open !== fix_open_expected) fail("mul_fix_open");

    foreach (flight[i]) begin
      op_t op = flight[i];
      int  age = now - op.sel_cycle;
      int  r1_age = pipe_r1_age(op);
      if (!op.alive) continue;
      if (age == 1) begin
        if (pld_idx !== op.idx) fail("payload index");
        if (int_rd_req.valid !== !tag_is_fp(
                op.tag[0]
            ) || (int_rd_req.valid && int_rd_req.tag !== op.tag[0]))
          fail("integer register read request");
        for (int src = 0; src < MAX_SRC; src++) begin
          if (fp_rd_req[src].valid !== tag_is_fp(
                  op.tag[src]
              ) || (fp_rd_req[src].valid && fp_rd_req[src].tag !== op.tag[src]))
            fail($sformatf("FP register read request %0d", src + 1));
        end
      end
      if (age == ex_age(op) + 1) begin
        if (event_expected(op)) begin
          err_expected = 1'b1;
          check_event(op);
        end
        if (op_replay(op) && !killed_now(op)) begin
          revert_expected = 1'b1;
          if (!revert_ch[0].valid || revert_ch[0].idx !== op.idx || revert_ch[0].fix !== revert_fix(
                  op, single_sources(op)
              ))
            fail("revert");
          seen[op.is_div?"divide replay" : "pipelined op replay"]++;
        end
        if (op.fix && |(single_sources(op) & op.src_fix))
          seen["corrected single-bit error on a fixed source"]++;
      end
      if (op.is_div || op_replay(op)) continue;
      if (age == r1_age - 2 && op.dest_tag != 0) begin
        bus_expected = 1'b1;
        if (!bus.valid || bus.tag !== op.dest_tag || bus.shadow !== '0) fail("broadcast");
      end
      if (age == r1_age - 1 && !op_flushed(op.thread) && op.dest_tag != 0) begin
        wb_ex_expected = 1'b1;
        if (!wb_ex.valid || wb_ex.tag !== op.dest_tag) fail("wb_ex");
      end
      if (age == r1_age && op.dest_tag != 0) begin
        write_expected = 1'b1;
        write_tag = op.dest_tag;
        write_data = expected_data(op);
        if (killed_now(op)) seen["killed R1 record writes"]++;
        if (op_flushed(op.thread)) seen["flushed R1 record writes"]++;
      end
      if (age == r1_age && !killed_now(op)) begin
        cmp_expected = 1'b1;
        release_idx  = op.idx;
        if (rob_all_flush != '0) seen["op of the other thread completes in a flush cycle"]++;
        check_completion(op, "pipelined");
      end
    end

    // Divides in flight: claim, broadcast, wb_ex and R1 follow the claimed slot.
    foreach (flight[i]) begin
      op_t div_op = flight[i];
      int  age = now - div_op.sel_cycle;
      int  div_slot = div_op.claim_slot;
      if (!div_op.is_div || !div_op.alive || op_replay(div_op) || age < ex_age(div_op)) continue;
      if (div_slot >= 0 && now == div_slot - 2 && div_op.dest_tag != 0) begin
        bus_expected = 1'b1;
        if (!bus.valid || bus.tag !== div_op.dest_tag || bus.shadow !== '0)
          fail("divide broadcast");
      end
      if (div_slot >= 0 && now == div_slot - 1 && div_op.dest_tag != 0 && !op_flushed(
              div_op.thread
          )) begin
        wb_ex_expected = 1'b1;
        if (!wb_ex.valid || wb_ex.tag !== div_op.dest_tag) fail("divide wb_ex");
      end
      if (div_slot >= 0 && now == div_slot && div_op.dest_tag != 0) begin
        write_expected = 1'b1;
        write_tag = div_op.dest_tag;
        write_data = expected_data(div_op);
        if (killed_now(div_op)) seen["killed R1 divide writes"]++;
      end
      if (div_slot >= 0 && now == div_slot && !killed_now(div_op)) begin
        int bound = (div_op.fmt == FMT_D) ? DivBoundDouble : DivBoundSingle;
        cmp_expected = 1'b1;
        release_idx  = div_op.idx;
        if (rob_all_flush != '0) seen["divide of the other thread completes in a flush cycle"]++;
        if (now - div_op.sel_cycle > DivLimit) fail("divide completed past its limit");
        // The bound holds for a divide whose first claim took the nearest slot
        if (div_op.claim_offset == 3 && !div_op.reclaimed && !div_op.perr) begin
          if (now - div_op.sel_cycle > bound + ex_age(div_op) - 2)
            fail($sformatf(
                 "%s.%s completed %0d cycles after select",
                 div_op.uop.name(),
                 div_op.fmt.name(),
                 now - div_op.sel_cycle
                 ));
          else seen["divide within its bound"]++;
        end
        check_completion(div_op, "divide");
        // The launch, three cycles before R1, is never before S+3, or S'+4 on
        // the corrected path
        if (div_slot < div_op.sel_cycle + ex_age(div_op) + 4) fail("divide launched too early");
      end
      if (div_slot < 0) begin
        if (age > DivLimit) fail("divide never claimed a slot");
        if (div_claim.valid) begin
          int slot = now + div_claim.offset;
          claim_owner = i;
          if (age <= ex_age(div_op)) fail("claim before the divider has the divide");
          if (div_claim.offset < 3 || div_claim.offset == FP_SLOT_OFS ||
              div_claim.offset == FP_FIX_SLOT_OFS)
            fail($sformatf("claim offset %0d", div_claim.offset));
          if (reserved.exists(slot)) fail("claim of a busy slot");
          for (int ofs = 3; ofs < div_claim.offset; ofs++) begin
            if (reserved.exists(now + ofs)) seen["divide past a reserved slot"]++;
          end
          if (phase == PH_PIPE_STREAM) seen["divide claim under a pipelined stream"]++;
        end
      end
    end
    if (div_claim.valid && claim_owner < 0) fail("claim without a divide");

    if (bus.valid !== bus_expected) fail("broadcast valid");
    for (int copy = 1; copy < NUM_BUS_COPIES; copy++) begin
      if (bus_copy[copy].valid !== bus.valid ||
          (bus.valid && (bus_copy[copy].tag !== bus.tag || bus_copy[copy].shadow !== bus.shadow)))
        fail($sformatf("bus copy %0d", copy));
    end
    if (wb_ex.valid !== wb_ex_expected) fail("wb_ex valid");
    if (cmp.valid !== cmp_expected) fail("completion valid");
    if (!cmp.valid && cmp.fflags !== '0) fail("flags without a completion");
    if (release_ch[0].valid !== cmp_expected || (cmp_expected && release_ch[0].idx !== release_idx))
      fail("release");
    if (wb_r1.valid !== write_expected ||
        (wb_r1.valid && (wb_r1.tag !== write_tag || wb_r1.data !== write_data)))
      fail("wb_r1");
    if (wb_r2.valid !== r2_expect.valid ||
        (wb_r2.valid && (wb_r2.tag !== r2_expect.dest_tag ||
                         wb_r2.data !== expected_data(
            r2_expect
        ))))
      fail("wb_r2");
    if (revert_ch[0].valid !== revert_expected) fail("revert valid");
    if (hold.valid !== hold_expected || (hold_expected && hold.idx !== hold_idx)) fail("hold");
    if (err.valid !== err_expected) fail("error event valid");
    if (release_ch[1].valid || revert_ch[1].valid) fail("channel 1");
    if (port_open.any_open || port_open.load_open) fail("port conditions");
    if (port_open.div_open !== !div_pending) fail("div_open");
  endtask

  task automatic count_completion(op_t op);
    seen[op.uop.name()]++;
    if (op_mcheck(op)) seen["machine check completion"]++;
    else if (op.flags != '0) seen["completion with flags"]++;
    if (tag_is_fp(op.dest_tag)) seen["FP destination"]++;
    else seen["integer destination"]++;
    if (op.fmt == FMT_S && !op.is_div) seen["single pipelined op"]++;
    if (!op.fix) return;
    seen[op.is_div?"corrected divide" : "corrected pipelined op"]++;
    if (used_sources(op.uop) == 3 && $countones(op.src_fix) == 3)
      seen["corrected op with three fixed sources"]++;
    if (uop_fp_int_src(op.uop) && op.from[0] == SRC_RF) seen["corrected integer source"]++;
    for (int src = 0; src < MAX_SRC; src++) begin
      if (op.from[src] == SRC_R1) seen["corrected op with an R1 bypass"]++;
      if (op.from[src] == SRC_R2) seen["corrected op with an R2 bypass"]++;
    end
  endtask

  // MODEL ADVANCE
  task automatic give_back(op_t op, int now);
    int slots[$];
    foreach (reserved[slot]) if (reserved[slot] == op.id && slot > now) slots.push_back(slot);
    foreach (slots[i]) begin
      reserved.delete(slots[i]);
      if (op.is_div) div_given_back[slots[i]] = 1'b1;
      else pipe_given_back[slots[i]] = 1'b1;
    end
  endtask

  task automatic advance(int now);
    op_t kept[$];
    op_t kept_checks[$];
    op_t new_checks[$];
    int old[$];
    r2_expect = empty_op();

    // A check-only record is dropped in EX1 by a kill or flush, like any record
    foreach (checks[i]) begin
      op_t op = checks[i];
      if (op.check_cycle <= now) continue;
      if (killed_now(op)) begin
        seen["check record killed in EX1"]++;
        continue;
      end
      op.br_mask &= ~rcv_all_clear_mask;
      kept_checks.push_back(op);
    end

    // Grants killed in their select cycle give their slot back from RR
    foreach (late_give_back[i]) begin
      foreach (reserved[slot]) begin
        if (reserved[slot] == late_give_back[i].id && slot > now) drop_given_back[slot] = 1'b1;
      end
      give_back(late_give_back[i], now);
    end
    late_give_back.delete();

    // New claims and reservations
    if (div_claim.valid && claim_owner >= 0) begin
      int slot = now + div_claim.offset;
      reserved[slot] = flight[claim_owner].id;
      flight[claim_owner].claim_slot = slot;
      if (flight[claim_owner].claim_offset < 0) flight[claim_owner].claim_offset = div_claim.offset;
      if (pipe_given_back.exists(slot)) seen["divider claims a pipelined op's given-back slot"]++;
      if (drop_given_back.exists(slot))
        seen["divider claims the slot of a pipelined op dropped in RR"]++;
      if (div_claim.offset >= FarClaimOfs) begin
        seen["divider far claim"]++;
        if (phase == PH_FAR_KILL && flight[claim_owner].br_mask != '0)
          kill_next = one_bit_of(flight[claim_owner].br_mask);
      end
    end
    if (sel.valid && sel.kind.is_mul) begin
      int slot = now + (sel.fix ? FP_FIX_SLOT_OFS : FP_SLOT_OFS);
      int id = flight[$].id;
      if (sel.fix && owned_by_divide(slot)) begin
        foreach (flight[i]) begin
          if (flight[i].id == reserved[slot]) begin
            flight[i].claim_slot = -1;
            flight[i].reclaimed  = 1'b1;
            if (killed_now(flight[i])) seen["divide killed as its slot is taken"]++;
          end
        end
        seen["corrected op takes a divider slot"]++;
        if (rob_all_flush != '0)
          seen["corrected op takes a divider slot as the other thread is flushed"]++;
      end
      if (div_given_back.exists(slot)) seen["pipelined op takes a killed divide's slot"]++;
      if (drop_cycle == now - 1) seen["pipelined op granted after a dropped one"]++;
      reserved[slot] = id;
    end
    if (sel.valid && sel.kind.is_div) div_ids[flight[$].id] = 1'b1;
    if (all_flushed(rob_all_flush)) reserved.delete();

    foreach (flight[i]) begin
      op_t op = flight[i];
      int  age = now - op.sel_cycle;
      bit  finished;
      if (!op.alive) continue;
      if (op.is_div) finished = op_replay(op) ? age == ex_age(op) + 1 : (op.claim_slot == now);
      else finished = op_replay(op) ? age == ex_age(op) + 1 : age == pipe_r1_age(op);
      if (dies_now(op, now)) begin
        string cause = !op_flushed(
            op.thread
        ) ? (killed_now(
            op
        ) ? "killed" : "cancelled") : (all_flushed(
            rob_all_flush
        ) ? "flushed" : "thread flushed");
        string path = op.fix ? "corrected" : "plain";
        op.alive = 1'b0;
        // The grant stage drops a grant killed in its select cycle one cycle
        // later, and only then gives its slot back.
        if (age == 0 && !op_flushed(
                op.thread
            ) && killed_now(
                op
            ) && !(|(op.shadow & rpl_all_cancel))) begin
          late_give_back.push_back(op);
          seen[op.is_div ? "divide killed in its select cycle" :
              "pipelined op killed in its select cycle"]++;
          if (!op.is_div) drop_cycle = now;
        end else begin
          give_back(op, now);
        end
        if (age <= ex_age(op) || cause == "thread flushed")
          seen[$sformatf("%s %s in %s", path, cause, stage_name(op, age))]++;
        if (op.is_div) seen[age>ex_age(op)+1?"divide killed in flight" : "divide squashed early"]++;
        else if (age > ex_age(op)) seen["pipelined op killed in its unit"]++;
        if (op.is_div) div_pending = 1'b0;
        // A plain op removed by a cancel in RR or EX1 keeps its check
        if (cause == "cancelled" && !op.fix && age inside {1, ex_age(op)}) begin
          op.check_cycle   = op.sel_cycle + ex_age(op) + 1;
          op.check_from_rr = age == 1;
          op.br_mask &= ~rcv_all_clear_mask;
          new_checks.push_back(op);
          seen[{op.is_div?"divide" : "pipelined op", " check from ", stage_name(op, age)}]++;
        end
        if (cause == "cancelled" && op.fix && age == ex_age(op) && |single_sources(op))
          seen["corrected op cancelled in EX1 beside a flip"]++;
        continue;
      end
      // A replayed op gives its slot back in EX1 and leaves the divider free
      if (op_replay(op) && age == ex_age(op)) begin
        give_back(op, now);
        if (op.is_div) div_pending = 1'b0;
      end
      if (finished) begin
        if (!op_replay(op) && op.dest_tag != 0) r2_expect = op;
        if (op.is_div) div_pending = 1'b0;
        continue;
      end
      if (op.is_div && age == 0) div_pending = 1'b1;
      // The divider is free again once its result moves to R1.
      if (op.is_div && op.claim_slot == now + 1) div_pending = 1'b0;
      op.br_mask &= ~rcv_all_clear_mask;
      op.shadow &= ~rpl_all_confirm;
      kept.push_back(op);
    end
    flight = kept;
    checks = {kept_checks, new_checks};

    foreach (reserved[slot]) if (slot <= now) old.push_back(slot);
    foreach (old[i]) reserved.delete(old[i]);
  endtask

  string required_cases[$] = '{
      "divide killed in flight",
      "divide past a reserved slot",
      "divide claim under a pipelined stream",
      "divide within its bound",
      "divide replay",
      "pipelined op replay",
      "pipelined op killed in its unit",
      "ERR_ECC_SINGLE",
      "ERR_ECC_DOUBLE",
      "ERR_PARITY",
      "corrected ERR_ECC_DOUBLE",
      "corrected ERR_PARITY",
      "two single-bit registers",
      "single beside double",
      "single beside parity",
      "flipped register read by two sources",
      "single-bit error on the integer source",
      "single-bit error on source 3",
      "corrected pipelined op",
      "corrected divide",
      "corrected op with three fixed sources",
      "corrected integer source",
      "corrected op with an R1 bypass",
      "corrected op with an R2 bypass",
      "corrected single-bit error on a fixed source",
      "corrected single-bit error on a new source",
      "corrected ERR_ECC_SINGLE",
      "parity with two single-bit registers",
      "pipelined op killed in its select cycle",
      "divide killed in its select cycle",
      "pipelined op granted after a dropped one",
      "killed R1 record writes",
      "divider far claim",
      "divider claims a pipelined op's given-back slot",
      "pipelined op takes a killed divide's slot",
      "corrected op takes a divider slot",
      "plain killed in RR",
      "plain killed in EX1",
      "plain cancelled in RR",
      "plain cancelled in EX1",
      "plain flushed in RR",
      "plain flushed in EX1",
      "corrected killed in RR",
      "corrected killed in RC",
      "corrected killed in EX1",
      "corrected cancelled in RR",
      "corrected cancelled in RC",
      "corrected cancelled in EX1",
      "corrected flushed in RR",
      "corrected flushed in RC",
      "corrected flushed in EX1",
      "flushed R1 record writes",
      "pipelined op check from RR",
      "pipelined op check from EX1",
      "divide check from RR",
      "divide check from EX1",
      "pipelined op check from RR finds a flip",
      "pipelined op check from EX1 finds a flip",
      "check dropped for the entry granted again",
      "check revert killed in its cycle",
      "check record killed in EX1",
      "check leaves a flipped speculative source alone",
      "check ignores a double-bit final source",
      "machine check completion",
      "completion with flags",
      "FP destination",
      "integer destination",
      "single pipelined op",
      "fix bit dropped by a scrub",
      "fix bit kept past a spent scrub notice",
      "reset"
  };

  // Cases of a flush of one thread beside the other, which need two threads
  string thread_cases[$] = '{
      "plain thread flushed in RR",
      "plain thread flushed in EX1",
      "plain thread flushed in EX2",
      "plain thread flushed in R1",
      "plain thread flushed in the divider",
      "corrected thread flushed in RR",
      "corrected thread flushed in RC",
      "corrected thread flushed in EX1",
      "op of the other thread completes in a flush cycle",
      "divide of the other thread completes in a flush cycle"
  };

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("RN_TEST FAIL fpu watchdog expired after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  task automatic run_cycle(int want_pipe, int want_div);
    @(posedge clk);
    #1;
    drive_controls(cycle);
    drive_ports(cycle, want_pipe, want_div);
    @(negedge clk);
    check_outputs(cycle);
    advance(cycle);
    cycle++;
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    quiet_controls();
    sel = '0;
    flight.delete();
    checks.delete();
    prev_sel = '0;
    reserved.delete();
    late_give_back.delete();
    last_grant_fix = 1'b0;
    fix_run = 0;
    r2_expect = empty_op();
    div_pending = 1'b0;
    #1;
    if (cmp.valid || wb_r1.valid || wb_r2.valid || bus.valid || wb_ex.valid || err.valid ||
        revert_ch[0].valid || hold.valid || div_claim.valid || slot_busy != '0)
      fail("output valid during reset");
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // Let the port drain so that the next directed step starts clean
  task automatic drain();
    repeat (DivLimit) run_cycle(0, 0);
  endtask

  // One divide while pipelined ops take every cycle they can
  task automatic divide_under_stream();
    while (!port_open.div_open) run_cycle(0, 0);
    run_cycle(0, 100);
    for (int step = 0; step < DivBoundDouble + 10; step++) run_cycle(100, 0);
  endtask

  // MAIN
  initial begin
    r2_expect = empty_op();
    quiet_controls();
    sel = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int round = 0; round < Scale; round++) begin
      error_rate = 1;
      fix_rate = 20;
      kill_rate = 25;
      cancel_rate = 10;
      flush_rate = 200;

      // Random mix
      phase = PH_RANDOM;
      for (int step = 0; step < RandomCycles; step++) begin
        if (step == RandomCycles / 2) begin
          reset_all();
          run_cycle(100, 0);
          seen["reset"]++;
        end
        run_cycle(60, 15);
      end

      // Corrected path with frequent cancel, kill and flush
      phase       = PH_FIX;
      fix_rate    = 60;
      error_rate  = 2;
      kill_rate   = 8;
      cancel_rate = 3;
      flush_rate  = 40;
      for (int step = 0; step < FixCycles; step++) run_cycle(60, 15);
      kill_rate   = 25;
      cancel_rate = 10;
      flush_rate  = 200;
      drain();

      // Pipelined ops every cycle with a divide in flight
      phase = PH_PIPE_STREAM;
      error_rate = 0;
      fix_rate = 0;
      repeat (30) divide_under_stream();

      // Squashed and killed pipelined ops give their slots to the divider
      phase = PH_GIVE_BACK;
      cancel_rate = 2;
      kill_rate = 6;
      repeat (30) divide_under_stream();
      cancel_rate = 10;
      kill_rate   = 25;
      drain();

      // Corrected ops take far divider claims back
      phase = PH_TAKE_BACK;
      repeat (25) divide_under_stream();

      // A divide killed just after a far claim gives the slot to a pipelined op
      phase = PH_FAR_KILL;
      repeat (25) divide_under_stream();
      drain();

      // Kills in the select cycle, dropped in RR
      phase = PH_SELECT_KILL;
      repeat (30) divide_under_stream();
      drain();

      // Parity beside flipped registers, and new flips on the corrected path
      phase = PH_ERROR_MIX;
      fix_rate = 50;
      error_rate = 1;
      for (int step = 0; step < 2000; step++) run_cycle(60, 15);
      drain();

      // Plain ops removed by a cancel in RR and EX1 with flipped registers
      phase = PH_CHECK;
      fix_rate = 20;
      error_rate = 6;
      for (int step = 0; step < 3000; step++) run_cycle(60, 30);
      for (int step = 0; step < 2000; step++) run_cycle(20, 100);
      error_rate = 1;
      drain();

      // Kill and flush of a divide in flight
      fix_rate = 20;
      for (int trial = 0; trial < 30; trial++) begin
        automatic int delay = $urandom_range(2, 24);
        phase = (trial % 2 == 0) ? PH_DIV_KILL : PH_DIV_FLUSH;
        while (!port_open.div_open) run_cycle(0, 0);
        run_cycle(0, 100);
        repeat (delay) run_cycle(30, 0);
        foreach (flight[i]) begin
          if (flight[i].is_div && flight[i].alive) begin
            if (phase == PH_DIV_KILL && flight[i].br_mask != 0) begin
              kill_next = one_bit_of(flight[i].br_mask);
            end else if (phase == PH_DIV_FLUSH) begin
              // The divide's own thread, the other thread or both
              unique case (trial % 3)
                0: flush_next = thread_vec_t'(1) << flight[i].thread;
                1: flush_next = (NUM_THREADS > 1) ? thread_vec_t'(1) << !flight[i].thread : '1;
                default: flush_next = '1;
              endcase
            end
          end
        end
        repeat (DivBoundDouble + 10) run_cycle(30, 0);
      end

      // Both threads stream pipelined ops and divides while single threads are flushed
      phase = PH_THREAD_FLUSH;
      thread_flush_rate = 6;
      for (int step = 0; step < 4000; step++) run_cycle(60, 30);
      thread_flush_rate = 0;
      drain();
    end

    foreach (pipe_uops[i])
    if (!seen.exists(pipe_uops[i].name())) fail({"never completed: ", pipe_uops[i].name()});
    foreach (div_uops[i])
    if (!seen.exists(div_uops[i].name())) fail({"never completed: ", div_uops[i].name()});
    foreach (required_cases[i]) begin
      if (!seen.exists(required_cases[i])) fail({"case not reached: ", required_cases[i]});
    end
    if (NUM_THREADS > 1) begin
      foreach (thread_cases[i]) begin
        if (!seen.exists(thread_cases[i])) fail({"case not reached: ", thread_cases[i]});
      end
    end
    foreach (seen[name]) $display("  %s: %0d", name, seen[name]);

    // Checked completions
    begin
      automatic int pipe_ops = 0;
      automatic int div_ops = 0;
      foreach (pipe_uops[i])
      if (seen.exists(pipe_uops[i].name())) pipe_ops += seen[pipe_uops[i].name()];
      foreach (div_uops[i])
      if (seen.exists(div_uops[i].name())) div_ops += seen[div_uops[i].name()];
      $display("  ops: pipelined %0d, divides %0d, total %0d", pipe_ops, div_ops,
               pipe_ops + div_ops);
      if (pipe_ops + div_ops < MinOps)
        fail($sformatf(
             "%0d checked completions, under the %0d of this build", pipe_ops + div_ops, MinOps));
    end

    if (errors == 0) $display("RN_TEST PASS fpu");
    else $display("RN_TEST FAIL fpu %0d mismatches", errors);
    if (errors != 0) $error("fpu unit test failed");
    $finish;
  end

endmodule
