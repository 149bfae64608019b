// Unit testbench of the MDU port with its write-slot table.
module rn_mdu_tb;
  import rn_pkg::*;

  localparam int RandomCycles = 12000;
  localparam int FixCycles = 8000;
  localparam int WatchdogCycles = 120000;
  localparam int DivLimit = 80;  // select to R1 of any divide
  localparam int MulLatency = 4;  // first execute cycle to R1
  localparam int FarClaimOfs = 8;

  typedef enum int {
    PH_RANDOM,
    PH_FIX,
    PH_MUL_STREAM,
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
    SRC_NONE,  // tag 0
    SRC_RF,
    SRC_R1,
    SRC_R2
  } src_e;

  // MODEL RECORD
  typedef struct {
    bit            valid;
    bit            alive;
    int            id;
    bit            is_div;
    bit            fix;
    bit [1:0]      src_fix;        // corrected op: sources whose flip sent it there
    uop_e          uop;
    xdata_t        src1;
    xdata_t        src2;
    xdata_t        raw[2];         // register-file word as read, flipped bits included
    xdata_t        stale[2];       // unrelated data on the inputs the op must not use
    src_e from[2];
    preg_t         src1_tag;
    preg_t         src2_tag;
    preg_t         dest_tag;
    ent_idx_t      idx;
    rob_idx_t      rob_idx;
    bit            part;
    br_mask_t      br_mask;
    shadow_t       shadow;
    bit            perr;
    bit [1:0]      single_bit;
    bit [1:0]      double_bit;
    ecc_t          syndrome[2];
    int            sel_cycle;
    int            claim_slot;     // absolute R1 cycle claimed by a divide
    thread_t       thread;
    bit [1:0]      src_spec;       // woken under a shadow not yet resolved
    bit [1:0]      src_once;       // the grant's spent scrub notices
    int            check_cycle;    // cycle of the revert, hold and event of a check
    bit            check_from_rr;
  } op_t;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  int                           cycle = 0;
  int                           errors = 0;
  phase_e                       phase = PH_RANDOM;

  // DUT SIGNALS
  thread_vec_t                  rob_all_flush;
  br_mask_t                     rcv_all_kill_mask;
  br_mask_t                     rcv_all_clear_mask;
  shadow_t                      rpl_all_cancel;
  shadow_t                      rpl_all_confirm;
  sel_t                         sel;
  scrub_notice_pair_t           scrub_notice;  // this cycle's scrub write and the one before
  int                           notice_seed = 1;  // own stream, so the other stimulus is unchanged
  ent_idx_t                     pld_idx;
  payload_t                     pld_data;
  logic                         pld_perr;
  rd_req_t      [          1:0] rd_req;
  xdata_t       [          1:0] operand;
  logic         [          1:0] use_rf;
  ecc_flag_t    [          1:0] ecc;
  ecc_t         [          1:0] syndrome;
  xdata_t       [          1:0] fixed_data;
  logic         [WBS_SLOTS-1:0] slot_busy;
  slot_claim_t                  div_claim;
  logic         [WBS_SLOTS-1:0] slot_free;
  bus_t                         bus;
  tag_valid_t                   wb_ex;
  wb_t                          wb_r1;
  wb_t                          wb_r2;
  cmp_t                         cmp;
  port_open_t                   port_open;
  ent_release_t [          1:0] release_ch;
  ent_revert_t  [          1:0] revert_ch;
  err_event_t                   err;
  ent_hold_t                    hold;
  sel_t         [          1:0] agu_sel;
  sel_t                         sel_in;  // grants as the partition marks them
  sel_t         [          1:0] agu_sel_in;
  logic         [          1:0] fill_open;

  always #5 clk = !clk;

  rn_mdu u_mdu (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rob_all_flush       (rob_all_flush),
      .rcv_all_kill_mask   (rcv_all_kill_mask),
      .rcv_all_clear_mask  (rcv_all_clear_mask),
      .rpl_all_cancel      (rpl_all_cancel),
      .rpl_all_confirm     (rpl_all_confirm),
      .prt_mdu_sel         (sel_in),
      .mdu_pld_rd_idx      (pld_idx),
      .pld_mdu_rd_data     (pld_data),
      .pld_mdu_rd_perr     (pld_perr),
      .mdu_prf_rd_req      (rd_req),
      .byp_mdu_operand     (operand),
      .byp_mdu_use_rf      (use_rf),
      .prf_mdu_ecc         (ecc),
      .prf_mdu_syndrome    (syndrome),
      .prf_mdu_fixed_data  (fixed_data),
      .prf_mdu_scrub_notice(scrub_notice),
      .wbs_mdu_slot_busy   (slot_busy),
      .mdu_wbs_div_claim   (div_claim),
      .mdu_wbs_slot_free   (slot_free),
      .mdu_all_bus         (bus),
      .mdu_all_wb_ex       (wb_ex),
      .mdu_all_wb_r1       (wb_r1),
      .mdu_all_wb_r2       (wb_r2),
      .mdu_rob_cmp         (cmp),
      .mdu_prt_open        (port_open),
      .mdu_prt_release     (release_ch),
      .mdu_prt_revert      (revert_ch),
      .mdu_prt_hold        (hold),
      .mdu_all_err         (err)
  );

  rn_wbsched u_wbsched (
      .clk              (clk),
      .rst_n            (rst_n),
      .rob_all_flush    (rob_all_flush),
      .prt_wbs_mdu_sel  (sel_in),
      .mdu_wbs_div_claim(div_claim),
      .mdu_wbs_slot_free(slot_free),
      .wbs_mdu_slot_busy(slot_busy),
      .prt_wbs_fpu_sel  ('0),
      .fpu_wbs_div_claim('0),
      .fpu_wbs_slot_free('0),
      .wbs_fpu_slot_busy(),
      .prt_wbs_agu_sel  (agu_sel_in),
      .wbs_agu_fill_open(fill_open),
      .wbs_agu_a1_busy  ()
  );

  // STORE-DATA PORT
  sel_t               std_sel;
  sel_t               std_sel_in;
  ent_idx_t           std_pld_idx;
  payload_t           std_pld_data;
  logic               std_pld_perr;
  rd_req_t            std_rd_req;
  xdata_t             std_operand;
  logic               std_use_rf;
  ecc_flag_t          std_ecc;
  ecc_t               std_syndrome;
  xdata_t             std_fixed_data;
  std_data_t          std_data;
  cmp_t               std_cmp;
  port_open_t         std_open;
  ent_release_t [1:0] std_release;
  ent_revert_t  [1:0] std_revert;
  err_event_t         std_err;

  // The partition grants no entry of a flushed thread or with a cancelled shadow, and
  // the stimulus below keeps to that, so a grant carries only the corrected-path term of
  // a multiply beside its record.
  function automatic sel_t marked(sel_t grant);
    sel_t result = grant;
    result.mul_fix_kept = grant.valid && grant.kind.is_mul && grant.fix;
    return result;
  endfunction

  // Continuous assignments add no process, so the random sequence of the test stays as it was
  assign sel_in        = marked(sel);
  assign agu_sel_in[0] = marked(agu_sel[0]);
  assign agu_sel_in[1] = marked(agu_sel[1]);
  assign std_sel_in    = marked(std_sel);

  rn_std u_std (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rob_all_flush       (rob_all_flush),
      .rcv_all_kill_mask   (rcv_all_kill_mask),
      .rcv_all_clear_mask  (rcv_all_clear_mask),
      .rpl_all_cancel      (rpl_all_cancel),
      .rpl_all_confirm     (rpl_all_confirm),
      .prt_std_sel         (std_sel_in),
      .std_pld_rd_idx      (std_pld_idx),
      .pld_std_rd_data     (std_pld_data),
      .pld_std_rd_perr     (std_pld_perr),
      .std_prf_rd_req      (std_rd_req),
      .byp_std_operand     (std_operand),
      .byp_std_use_rf      (std_use_rf),
      .prf_std_ecc         (std_ecc),
      .prf_std_syndrome    (std_syndrome),
      .prf_std_fixed_data  (std_fixed_data),
      .prf_std_scrub_notice('0),
      .std_lsu_data        (std_data),
      .std_rob_cmp         (std_cmp),
      .std_prt_open        (std_open),
      .std_prt_release     (std_release),
      .std_prt_revert      (std_revert),
      .std_all_err         (std_err)
  );

  // REFERENCE SEMANTICS
  function automatic logic signed [127:0] signed128(xdata_t value);
    return {{64{value[63]}}, value};
  endfunction

  function automatic logic signed [127:0] unsigned128(xdata_t value);
    return {64'd0, value};
  endfunction

  function automatic xdata_t word_result(logic [31:0] value);
    return {{32{value[31]}}, value};
  endfunction

  function automatic xdata_t ref_result(op_t op);
    logic signed [127:0] a;
    logic signed [127:0] b;
    logic signed [127:0] product;
    logic        [ 31:0] a32 = op.src1[31:0];
    logic        [ 31:0] b32 = op.src2[31:0];
    logic signed [ 63:0] a32s = {{32{a32[31]}}, a32};
    logic signed [ 63:0] b32s = {{32{b32[31]}}, b32};
    case (op.uop)
      UOP_MUL: begin
        product = signed128(op.src1) * signed128(op.src2);
        return product[63:0];
      end
      UOP_MULH: begin
        product = signed128(op.src1) * signed128(op.src2);
        return product[127:64];
      end
      UOP_MULHSU: begin
        product = signed128(op.src1) * unsigned128(op.src2);
        return product[127:64];
      end
      UOP_MULHU: begin
        product = unsigned128(op.src1) * unsigned128(op.src2);
        return product[127:64];
      end
      UOP_MULW: begin
        product = signed128(op.src1) * signed128(op.src2);
        return word_result(product[31:0]);
      end
      UOP_DIV: begin
        if (op.src2 == 0) return '1;
        if (op.src1 == 64'h8000_0000_0000_0000 && op.src2 == '1) return op.src1;
        a = signed128(op.src1);
        b = signed128(op.src2);
        return 64'(a / b);
      end
      UOP_DIVU: begin
        if (op.src2 == 0) return '1;
        return 64'(unsigned128(op.src1) / unsigned128(op.src2));
      end
      UOP_REM: begin
        if (op.src2 == 0) return op.src1;
        if (op.src1 == 64'h8000_0000_0000_0000 && op.src2 == '1) return '0;
        a = signed128(op.src1);
        b = signed128(op.src2);
        return 64'(a % b);
      end
      UOP_REMU: begin
        if (op.src2 == 0) return op.src1;
        return 64'(unsigned128(op.src1) % unsigned128(op.src2));
      end
      UOP_DIVW: begin
        if (b32 == 0) return '1;
        if (a32 == 32'h8000_0000 && b32 == '1) return word_result(a32);
        return word_result(32'(signed128(a32s) / signed128(b32s)));
      end
      UOP_DIVUW: begin
        if (b32 == 0) return '1;
        return word_result(32'({96'd0, a32} / {96'd0, b32}));
      end
      UOP_REMW: begin
        if (b32 == 0) return word_result(a32);
        if (a32 == 32'h8000_0000 && b32 == '1) return '0;
        return word_result(32'(signed128(a32s) % signed128(b32s)));
      end
      UOP_REMUW: begin
        if (b32 == 0) return word_result(a32);
        return word_result(32'({96'd0, a32} % {96'd0, b32}));
      end
      default: return 'x;
    endcase
  endfunction

  // ERROR RULES
  // A plain op checks its operands in EX (S+2). A corrected op takes them
  // corrected in RC (S+2) and executes in S+3, where only an uncorrectable
  // error counts.
  function automatic int ex_age(op_t op);
    return op.fix ? 3 : 2;
  endfunction

  function automatic int mul_r1_age(op_t op);
    return ex_age(op) + MulLatency;
  endfunction

  function automatic bit [1:0] rf_sources(op_t op);
    return {op.from[1] == SRC_RF, op.from[0] == SRC_RF};
  endfunction

  function automatic bit op_mcheck(op_t op);
    return op.perr || |(rf_sources(op) & op.double_bit);
  endfunction

  function automatic bit [1:0] single_sources(op_t op);
    return rf_sources(op) & op.single_bit;
  endfunction

  function automatic bit op_replay(op_t op);
    return !op.fix && !op_mcheck(op) && |single_sources(op);
  endfunction

  // Single-bit sources an error event must name: on the corrected path only
  // those without a fix bit, and a register read twice only once.
  function automatic bit [1:0] named_sources(op_t op);
    bit [1:0] named = single_sources(op) & ~(rf_sources(op) & op.double_bit);
    if (op.fix) named &= ~op.src_fix;
    if (named[0] && op.src1_tag == op.src2_tag) named[1] = 1'b0;
    return named;
  endfunction

  function automatic bit event_expected(op_t op);
    return op_mcheck(op) || |named_sources(op);
  endfunction

  function automatic xdata_t expected_data(op_t op);
    return op_mcheck(op) ? '0 : ref_result(op);
  endfunction

  // STIMULUS
  localparam xdata_t Edge[10] = '{
      64'd0,
      64'hffff_ffff_ffff_ffff,
      64'h8000_0000_0000_0000,
      64'h7fff_ffff_ffff_ffff,
      64'd1,
      64'd3,
      64'h0000_0000_8000_0000,
      64'h0000_0000_ffff_ffff,
      64'hffff_ffff_8000_0000,
      64'h0000_0000_7fff_ffff
  };

  uop_e mul_uops[$] = '{UOP_MUL, UOP_MULH, UOP_MULHSU, UOP_MULHU, UOP_MULW};
  uop_e div_uops[$] = '{
      UOP_DIV,
      UOP_DIVU,
      UOP_REM,
      UOP_REMU,
      UOP_DIVW,
      UOP_DIVUW,
      UOP_REMW,
      UOP_REMUW
  };

  int error_rate = 1;  // errors injected in this many ops of ten
  int fix_rate = 20;  // percent of grants on the corrected path, where allowed
  int kill_rate = 25;  // one kill in this many cycles
  int cancel_rate = 10;  // one cancel in this many cycles
  int flush_rate = 200;  // one flush in this many cycles
  int thread_flush_rate = 0;  // one flush of a single thread in this many cycles, 0 for none
  int next_id = 1;

  function automatic xdata_t pick_value();
    int choice = $urandom_range(0, 4);
    if (choice == 0) return Edge[$urandom_range(0, 9)];
    if (choice == 1) return 64'($urandom_range(0, 40));
    if (choice == 2) return {32'($signed($urandom)), $urandom} >> $urandom_range(0, 63);
    return {$urandom, $urandom};
  endfunction

  function automatic xdata_t random_word();
    return {$urandom, $urandom};
  endfunction

  function automatic xdata_t flip_bits(xdata_t value, int count);
    xdata_t result = value;
    int first = $urandom_range(0, XLEN - 1);
    result[first] = !result[first];
    if (count > 1) result[(first+1+$urandom_range(0, XLEN-2))%XLEN] ^= 1'b1;
    return result;
  endfunction

  // A source is speculative when it was woken under a shadow still open at
  // select, so an op with a shadow has at least one such source. Two sources
  // that name one register were woken together.
  function automatic bit [1:0] pick_spec(op_t op);
    bit [1:0] spec;
    bit [1:0] real_tag = {op.src2_tag != '0, op.src1_tag != '0};
    if (op.shadow == '0) return 2'b00;
    spec = 2'($urandom_range(0, 3)) & real_tag;
    if (spec == 2'b00) spec = real_tag[0] ? 2'b01 : real_tag;
    if (op.src1_tag == op.src2_tag) spec = real_tag;
    return spec;
  endfunction

  function automatic op_t new_op(bit is_div, bit fix, int now);
    op_t op;
    op = '{uop: UOP_ADD, from : '{SRC_NONE, SRC_NONE}, default: 0};
    op.valid = 1'b1;
    op.alive = 1'b1;
    op.id = next_id++;
    op.is_div = is_div;
    op.fix = fix;
    op.uop = is_div ? div_uops[$urandom_range(0, div_uops.size()-1)] :
        mul_uops[$urandom_range(0, mul_uops.size()-1)];
    op.perr = ($urandom_range(0, 9) < error_rate) && ($urandom_range(0, 3) == 0);
    op.src1_tag = ($urandom_range(0, 9) == 0) ? '0 : preg_t'($urandom_range(1, NUM_PREGS - 1));
    op.src2_tag = ($urandom_range(0, 9) == 0) ? '0 : preg_t'($urandom_range(1, NUM_PREGS - 1));
    if ($urandom_range(0, 19) == 0 || (op.perr && $urandom_range(0, 2) == 0))
      op.src2_tag = op.src1_tag;
    op.src1 = (op.src1_tag == 0) ? '0 : pick_value();
    op.src2 = (op.src2_tag == 0) ? '0 : pick_value();
    // A one-digit dividend lets the divider claim four cycles ahead, where a
    // multiply granted in the cycle after the divide may just have been dropped.
    if (phase == PH_SELECT_KILL && is_div && op.src1_tag != 0 && $urandom_range(0, 1) == 0)
      op.src1 = 64'($urandom_range(1, 3));
    if (op.src2_tag == op.src1_tag) op.src2 = op.src1;
    op.dest_tag = ($urandom_range(0, 9) == 0) ? '0 : preg_t'($urandom_range(1, NUM_PREGS - 1));
    op.idx = ent_idx_t'($urandom_range(0, MDU_ENTRIES - 1));
    op.rob_idx = rob_idx_t'($urandom);
    op.part = $urandom_range(0, 1);
    op.br_mask = br_mask_t'($urandom) & br_mask_t'($urandom) & br_mask_t'($urandom);
    op.shadow = shadow_t'($urandom) & shadow_t'($urandom) & shadow_t'($urandom);
    op.sel_cycle = now;
    op.claim_slot = -1;
    op.thread = thread_t'((NUM_THREADS > 1) ? $urandom_range(0, 1) : 0);
    op.src_once = 2'($unsigned($random(notice_seed)));

    // Source kinds and register-file errors; a register read twice looks the same both times
    for (int src = 0; src < 2; src++) begin
      preg_t  tag = (src == 0) ? op.src1_tag : op.src2_tag;
      xdata_t value = (src == 0) ? op.src1 : op.src2;
      int     kind = $urandom_range(0, 9);
      op.stale[src] = random_word();
      op.syndrome[src] = ecc_t'($urandom);
      if (tag == 0) op.from[src] = SRC_NONE;
      else if (kind < 6) op.from[src] = SRC_RF;
      else if (kind < 8) op.from[src] = SRC_R1;
      else op.from[src] = SRC_R2;
      op.raw[src] = value;
      if (op.from[src] == SRC_RF && $urandom_range(0, 9) < error_rate) begin
        int flips = $urandom_range(0, 2);
        op.single_bit[src] = flips != 2;
        op.double_bit[src] = flips == 2;
        op.raw[src] = flip_bits(value, op.single_bit[src] ? 1 : 2);
      end
    end
    if (op.src2_tag == op.src1_tag) begin
      op.from[1] = op.from[0];
      op.raw[1] = op.raw[0];
      op.single_bit[1] = op.single_bit[0];
      op.double_bit[1] = op.double_bit[0];
      op.syndrome[1] = op.syndrome[0];
    end

    // A corrected op was sent there by a flip on one source or both
    if (fix) begin
      op.src_fix = 2'($urandom_range(1, 3));
      if (op.src1_tag == op.src2_tag) op.src_fix = 2'b11;
    end

    // Directed error mixes: parity beside two flipped registers, and a
    // corrected op that finds a new flip beside the one it was sent for
    if (phase == PH_ERROR_MIX && $urandom_range(0, 1) == 0) begin
      int fixed_src = $urandom_range(0, 1);
      op.src1_tag = preg_t'($urandom_range(1, NUM_PREGS - 1));
      op.src2_tag = preg_t'(int'(op.src1_tag) % (NUM_PREGS - 1) + 1);
      op.src1 = pick_value();
      op.src2 = pick_value();
      op.perr = !fix;
      op.src_fix = fix ? 2'b01 << fixed_src : 2'b00;
      for (int src = 0; src < 2; src++) begin
        xdata_t value = (src == 0) ? op.src1 : op.src2;
        op.from[src] = SRC_RF;
        op.double_bit[src] = 1'b0;
        op.single_bit[src] = !fix || src != fixed_src || $urandom_range(0, 1) == 0;
        op.raw[src] = op.single_bit[src] ? flip_bits(value, 1) : value;
      end
      // Some plain ones read one flipped register twice beside the parity error
      if (!fix && $urandom_range(0, 3) == 0) begin
        op.src2_tag = op.src1_tag;
        op.src2 = op.src1;
        op.raw[1] = op.raw[0];
        op.single_bit[1] = op.single_bit[0];
        op.syndrome[1] = op.syndrome[0];
      end
    end
    return op;
  endfunction

  // MODEL STATE
  op_t flight[$];
  op_t checks[$];  // plain ops removed by a cancel in RR or EX, whose check is still to come
  sel_t prev_sel;  // grant of the cycle before
  int reserved[int];  // owner id of each absolute R1 cycle held in the write-slot table
  bit div_ids[int];
  bit mul_given_back[int];  // slots given back by a multiply
  bit div_given_back[int];  // slots given back by a killed divide
  bit drop_given_back[int];  // slots given back by a multiply dropped in RR
  op_t late_give_back[$];  // grants killed in their select cycle, dropped in RR now
  int drop_cycle = -100;  // last select cycle of a dropped multiply
  bit load_sel_hist[2][int];
  bit fix_load_hist[2][int];
  bit agu_fix_last[2];
  bit last_grant_fix;
  int fix_run;  // corrected grants in a row
  int last_flush[NUM_THREADS] = '{default: -100};  // last cycle each thread was flushed
  bit load_thread_hist[2][int];
  op_t r2_expect;
  bit div_pending;  // a divide selected and not yet finished or dead
  int seen[string];
  int claim_owner;
  bit take_back_wanted;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("cycle %0d: %s", cycle, what);
      foreach (flight[i]) begin
        $display("   %s id %0d fix %0b sel %0d alive %0b claim %0d mask %h replay %0b",
                 flight[i].uop.name(), flight[i].id, flight[i].fix, flight[i].sel_cycle,
                 flight[i].alive, flight[i].claim_slot, flight[i].br_mask, op_replay(flight[i]));
      end
    end
  endtask

  function automatic bit op_flushed(thread_t thread);
    return thread_flushed(rob_all_flush, thread);
  endfunction

  function automatic bit killed_now(op_t op);
    return op_flushed(op.thread) || |(op.br_mask & rcv_all_kill_mask);
  endfunction

  // Records up to EX carry a shadow, the multiplier and the divider do not
  function automatic bit dies_now(op_t op, int now);
    int age = now - op.sel_cycle;
    return killed_now(op) || (age <= ex_age(op) && |(op.shadow & rpl_all_cancel));
  endfunction

  function automatic string stage_name(op_t op, int age);
    if (age == 0) return "SC";
    if (age == 1) return "RR";
    if (op.fix && age == 2) return "RC";
    if (age == ex_age(op)) return "EX";
    if (!op.is_div)
      return (age == mul_r1_age(op)) ? "R1" : $sformatf("EX%0d", age - ex_age(op) + 1);
    if (op.claim_slot == now_cycle()) return "R1";
    return (u_mdu.u_exec.u_div.state_q == u_mdu.u_exec.u_div.DIV_HOLD) ? "the divider holding" :
        "the divider busy";
  endfunction

  function automatic int now_cycle();
    return cycle;
  endfunction

  // A flush request names one thread, sometimes both
  function automatic thread_vec_t pick_flush();
    if (NUM_THREADS == 1 || $urandom_range(0, 2) == 0) return '1;
    return thread_vec_t'(1) << $urandom_range(0, NUM_THREADS - 1);
  endfunction

  function automatic bit owned_by_divide(int slot);
    return reserved.exists(slot) && div_ids.exists(reserved[slot]);
  endfunction

  // STORE-DATA MODEL
  // Store data without register errors: a plain op sends in EX (S+2) and a
  // corrected op in S+3, and each completes one cycle later unless a kill,
  // a cancel or a flush of its own thread met it on the way.
  typedef struct {
    bit       fix;
    thread_t  thread;
    ent_idx_t idx;
    rob_idx_t rob_idx;
    bit       part;
    preg_t    src_tag;
    br_mask_t br_mask;
    shadow_t  shadow;
    xdata_t   data;
    bit       from_rf;
    int       sel_cycle;
  } std_op_t;

  std_op_t std_flight[$];
  bit std_last_fix;
  int std_rate = 60;  // percent of cycles with a store-data grant

  function automatic int std_ex_age(std_op_t op);
    return op.fix ? 3 : 2;
  endfunction

  function automatic string std_stage(std_op_t op, int age);
    if (age == 0) return "SC";
    if (age == 1) return "RR";
    if (op.fix && age == 2) return "RC";
    if (age == std_ex_age(op)) return "EX";
    return "R1";
  endfunction

  task automatic std_drive(int now);
    std_op_t op;
    bit      grant = $urandom_range(0, 99) < std_rate;
    bit      fix = $urandom_range(0, 99) < fix_rate;
    std_op_t reader;
    bit      reading = 1'b0;

    // After a corrected grant the partition grants only another corrected op
    if (std_last_fix && !fix) grant = 1'b0;
    if (all_flushed(rob_all_flush)) grant = 1'b0;
    std_sel = '0;
    if (grant) begin
      op.fix = fix;
      op.thread = thread_t'((NUM_THREADS > 1) ? $urandom_range(0, 1) : 0);
      if (op_flushed(op.thread)) op.thread = !op.thread;
      op.idx = ent_idx_t'($urandom_range(0, STD_ENTRIES - 1));
      op.rob_idx = rob_idx_t'($urandom);
      op.part = $urandom_range(0, 1);
      op.src_tag = preg_t'($urandom_range(1, NUM_PREGS - 1));
      op.br_mask = br_mask_t'($urandom) & br_mask_t'($urandom) & br_mask_t'($urandom);
      op.shadow = shadow_t'($urandom) & shadow_t'($urandom) & shadow_t'($urandom);
      op.shadow &= ~rpl_all_cancel;
      op.data = pick_value();
      op.from_rf = $urandom_range(0, 1);
      op.sel_cycle = now;
      std_flight.push_back(op);
      std_sel.valid = 1'b1;
      std_sel.idx = op.idx;
      std_sel.src1_tag = op.src_tag;
      std_sel.rob_idx = op.rob_idx;
      std_sel.part = op.part;
      std_sel.br_mask = op.br_mask;
      std_sel.shadow = op.shadow;
      std_sel.fix = op.fix;
      std_sel.src_fix = op.fix ? 2'b01 : 2'b00;
      std_sel.thread = op.thread;
    end
    std_last_fix = grant && fix;

    // The read results of RR arrive in the next cycle, EX for a plain op and RC for a
    // corrected one.
    foreach (std_flight[i])
      if (now - std_flight[i].sel_cycle == 2) begin
        reader  = std_flight[i];
        reading = 1'b1;
      end
    std_pld_data = '0;
    std_pld_data.imm = $urandom;
    std_pld_perr = 1'b0;
    std_ecc = '0;
    std_syndrome = ecc_t'($urandom);
    std_use_rf = $urandom_range(0, 1);
    std_operand = random_word();
    std_fixed_data = random_word();
    if (reading) begin
      std_use_rf = reader.from_rf;
      if (reader.from_rf && !reader.fix) std_operand = reader.data;
      else if (reader.from_rf) std_fixed_data = reader.data;
      else std_operand = reader.data;
    end
  endtask

  task automatic std_check(int now);
    bit      send_expected = 1'b0;
    bit      cmp_expected = 1'b0;
    std_op_t sender;
    std_op_t completer;
    foreach (std_flight[i]) begin
      int age = now - std_flight[i].sel_cycle;
      if (age == 1 && (std_pld_idx !== std_flight[i].idx || !std_rd_req.valid ||
                       std_rd_req.tag !== std_flight[i].src_tag))
        fail("store-data read request");
      if (std_dies(std_flight[i])) continue;
      if (age == std_ex_age(std_flight[i])) begin
        send_expected = 1'b1;
        sender = std_flight[i];
      end
      if (age == std_ex_age(std_flight[i]) + 1) begin
        cmp_expected = 1'b1;
        completer = std_flight[i];
      end
    end
    if (std_data.valid !== send_expected) fail("store data valid");
    else if (send_expected && (std_data.rob_idx !== sender.rob_idx ||
                               std_data.data !== sender.data || std_data.thread !== sender.thread))
      fail("store data");
    if (std_cmp.valid !== cmp_expected) fail("store-data completion valid");
    else if (cmp_expected && (std_cmp.rob_idx !== completer.rob_idx || std_cmp.mcheck ||
                              std_cmp.part !== completer.part ||
                              std_cmp.thread !== completer.thread ||
                              std_cmp.data !== completer.data))
      fail("store-data completion");
    if (std_release[0].valid !== cmp_expected ||
        (cmp_expected && std_release[0].idx !== completer.idx))
      fail("store-data release");
    if (std_revert[0].valid || std_err.valid) fail("store-data revert or error event");
    if (rob_all_flush != '0 && !all_flushed(rob_all_flush)) begin
      if (send_expected) seen["store data of the other thread sent in a flush cycle"]++;
      if (cmp_expected) seen["store data of the other thread completes in a flush cycle"]++;
    end
  endtask

  function automatic bit std_dies(std_op_t op);
    return op_flushed(op.thread) || |(op.br_mask & rcv_all_kill_mask) ||
        |(op.shadow & rpl_all_cancel);
  endfunction

  task automatic std_advance(int now);
    std_op_t kept[$];
    foreach (std_flight[i]) begin
      std_op_t op = std_flight[i];
      int age = now - op.sel_cycle;
      if (std_dies(op)) begin
        if (op_flushed(op.thread) && !all_flushed(rob_all_flush))
          seen[{"store data thread flushed in ", std_stage(op, age)}]++;
        continue;
      end
      if (age == std_ex_age(op) + 1) continue;
      op.br_mask &= ~rcv_all_clear_mask;
      op.shadow &= ~rpl_all_confirm;
      kept.push_back(op);
    end
    std_flight = kept;
  endtask


  // CONTROLS
  br_mask_t kill_next = '0;
  thread_vec_t flush_next = '0;

  task automatic drive_controls(int now);
    br_mask_t kill = kill_next;
    br_mask_t clear = '0;
    shadow_t cancel = '0;
    shadow_t confirm = '0;
    bit       random_kills = phase inside {
        PH_RANDOM, PH_FIX, PH_GIVE_BACK, PH_ERROR_MIX, PH_CHECK, PH_THREAD_FLUSH
    };
    if (random_kills && $urandom_range(1, kill_rate) == 1)
      kill[$urandom_range(0, BR_MASK_W-1)] = 1'b1;
    if (phase == PH_SELECT_KILL && $urandom_range(0, 1) == 0)
      kill[$urandom_range(0, BR_MASK_W-1)] = 1'b1;
    if ($urandom_range(0, 5) == 0) clear = br_mask_t'($urandom) & ~kill;
    if ($urandom_range(1, cancel_rate) == 1) cancel[$urandom_range(0, SHADOW_W-1)] = 1'b1;
    // Cancel plain ops in RR and EX on purpose, so that their checks run
    if (phase == PH_CHECK && $urandom_range(0, 1) == 0) begin
      foreach (flight[i]) begin
        int age = now - flight[i].sel_cycle;
        if (flight[i].alive && !flight[i].fix && age inside {1, 2} && flight[i].shadow != '0 &&
            $urandom_range(
                0, 1
            ) == 0) begin
          for (int bit_index = 0; bit_index < SHADOW_W; bit_index++) begin
            if (flight[i].shadow[bit_index]) cancel = shadow_t'(1) << bit_index;
          end
        end
      end
    end
    // Sometimes kill a check in the cycle of its revert
    if (phase == PH_CHECK && $urandom_range(0, 2) == 0) begin
      foreach (checks[i]) begin
        if (checks[i].check_cycle == now && checks[i].br_mask != '0) begin
          for (int bit_index = 0; bit_index < BR_MASK_W; bit_index++) begin
            if (checks[i].br_mask[bit_index]) kill = br_mask_t'(1) << bit_index;
          end
        end
      end
    end
    // Every inherited bit resolves by EX, so no cancel meets store data in R1
    foreach (std_flight[i]) begin
      if (now - std_flight[i].sel_cycle == std_ex_age(std_flight[i]) + 1)
        cancel &= ~std_flight[i].shadow;
    end
    if ($urandom_range(0, 3) == 0) confirm = shadow_t'($urandom) & ~cancel;
    // Sometimes kill a divide in the cycle a corrected multiply takes its slot
    if (phase == PH_TAKE_BACK && owned_by_divide(
            now + MUL_FIX_SLOT_OFS
        ) && $urandom_range(
            0, 2
        ) == 0) begin
      foreach (flight[i]) begin
        if (flight[i].id == reserved[now+MUL_FIX_SLOT_OFS] && flight[i].br_mask != '0) begin
          for (int bit_index = 0; bit_index < BR_MASK_W; bit_index++) begin
            if (flight[i].br_mask[bit_index]) kill = br_mask_t'(1) << bit_index;
          end
        end
      end
    end
    // The kill above replaces the one the clear was drawn apart from. Recovery never
    // kills and clears one tag in the same cycle, so the clear drops that bit here.
    clear &= ~kill;
    rob_all_flush = flush_next;
    // Sometimes flush the other thread as a corrected multiply may take a divide's
    // slot, so that the multiply of the divide's own thread takes it in the flush cycle
    if (phase == PH_TAKE_BACK && NUM_THREADS > 1 && owned_by_divide(
            now + MUL_FIX_SLOT_OFS
        ) && $urandom_range(
            0, 3
        ) == 0) begin
      foreach (flight[i]) begin
        if (flight[i].id == reserved[now+MUL_FIX_SLOT_OFS])
          rob_all_flush |= thread_vec_t'(1) << !flight[i].thread;
      end
    end
    if (phase inside {PH_RANDOM, PH_FIX} && $urandom_range(1, flush_rate) == 1)
      rob_all_flush |= pick_flush();
    if (thread_flush_rate != 0 && $urandom_range(1, thread_flush_rate) == 1)
      rob_all_flush |= thread_vec_t'(1) << $urandom_range(0, NUM_THREADS - 1);
    rcv_all_kill_mask = kill;
    rcv_all_clear_mask = clear;
    rpl_all_cancel = cancel;
    rpl_all_confirm = confirm;
    kill_next = '0;
    flush_next = '0;
  endtask

  task automatic quiet_controls();
    rob_all_flush      = '0;
    rcv_all_kill_mask  = '0;
    rcv_all_clear_mask = '0;
    rpl_all_cancel     = '0;
    rpl_all_confirm    = '0;
  endtask

  // SELECT AND PORT INPUTS
  // The select follows the port conditions the way the partition does, and
  // after a corrected grant it takes only another corrected op.
  // SCRUB NOTICES
  // The file's notices name the registers of its last two scrub writes. Now
  // and then a notice names a source of an op whose revert leaves in this
  // cycle or the next, so that both notice cycles meet a revert.
  task automatic drive_scrub_notice(int now);
    preg_t candidates[$];
    scrub_notice[1] = scrub_notice[0];
    scrub_notice[0] = '0;
    if (error_rate == 0 || $unsigned($random(notice_seed)) % 4 != 0) return;
    foreach (flight[i]) begin
      int age = now - flight[i].sel_cycle;
      if (flight[i].alive && (age == ex_age(flight[i]) || age == ex_age(flight[i]) + 1)) begin
        if (flight[i].src1_tag != '0) candidates.push_back(flight[i].src1_tag);
        if (flight[i].src2_tag != '0) candidates.push_back(flight[i].src2_tag);
      end
    end
    foreach (checks[i]) begin
      if (checks[i].check_cycle == now || checks[i].check_cycle == now + 1) begin
        if (checks[i].src1_tag != '0) candidates.push_back(checks[i].src1_tag);
        if (checks[i].src2_tag != '0) candidates.push_back(checks[i].src2_tag);
      end
    end
    scrub_notice[0].valid = 1'b1;
    scrub_notice[0].tag = candidates.size() > 0 ?
        candidates[$unsigned($random(notice_seed)) % candidates.size()] :
        preg_t'(1 + $unsigned($random(notice_seed)) % (NUM_PREGS - 1));
  endtask

  // Fix bits a revert sets: a flip read in the two cycles before the scrub
  // write of its register is the one the scrub corrected, unless the grant
  // had spent that source's notice.
  function automatic bit [1:0] revert_fix(op_t op, bit [1:0] found);
    bit [1:0] fix;
    for (int src = 0; src < 2; src++) begin
      preg_t tag = (src == 0) ? op.src1_tag : op.src2_tag;
      bit scrubbed = (scrub_notice[0].valid && scrub_notice[0].tag == tag) ||
          (scrub_notice[1].valid && scrub_notice[1].tag == tag);
      fix[src] = found[src] && (op.src_once[src] || !scrubbed);
      if (found[src] && scrubbed) begin
        if (op.src_once[src]) seen["revert keeps the fix bit of a spent notice"]++;
        else seen["revert drops the fix bit of a scrubbed source"]++;
      end
    end
    return fix;
  endfunction

  task automatic drive_ports(int now, int want_mul, int want_div);
    op_t rr = '{uop: UOP_ADD, from : '{SRC_NONE, SRC_NONE}, default: 0};
    op_t op2 = '{uop: UOP_ADD, from : '{SRC_NONE, SRC_NONE}, default: 0};
    op_t op = '{uop: UOP_ADD, from : '{SRC_NONE, SRC_NONE}, default: 0};
    bit mul_pick = 1'b0;
    bit div_pick = 1'b0;
    bit fix_pick;
    bit [MDU_ENTRIES-1:0] entry_busy = '0;

    prev_sel = sel;

    // A run of corrected grants ends when the partition has no more entries with fix bits.
    take_back_wanted = owned_by_divide(now + MUL_FIX_SLOT_OFS);
    fix_pick = ($urandom_range(0, 99) < fix_rate) || (phase == PH_TAKE_BACK && take_back_wanted);
    if (last_grant_fix && (!fix_pick || fix_run >= MDU_ENTRIES)) begin
      want_mul = 0;
      want_div = 0;
    end
    if ($urandom_range(0, 99) < want_div && port_open.div_open) div_pick = 1'b1;
    else if ($urandom_range(
            0, 99
        ) < want_mul && (fix_pick ? port_open.mul_fix_open : port_open.mul_open))
      mul_pick = 1'b1;
    if (phase == PH_TAKE_BACK && take_back_wanted && port_open.mul_fix_open && want_mul != 0) begin
      div_pick = 1'b0;
      mul_pick = 1'b1;
    end
    // An entry in flight is issued, so the grant takes another one
    foreach (flight[i]) if (flight[i].alive) entry_busy[flight[i].idx] = 1'b1;
    if (all_flushed(rob_all_flush) || &entry_busy) begin
      div_pick = 1'b0;
      mul_pick = 1'b0;
    end
    if (div_pick || mul_pick) begin
      op = new_op(div_pick, fix_pick, now);
      while (entry_busy[op.idx]) op.idx = ent_idx_t'((int'(op.idx) + 1) % MDU_ENTRIES);
      // Like the partition, grant only an op of a thread not flushed now and
      // whose shadow misses this cycle's cancel.
      if (op_flushed(op.thread)) op.thread = !op.thread;
      op.shadow &= ~rpl_all_cancel;
      op.src_spec = pick_spec(op);
      // Sometimes grant again the entry of a check-only record now in EX
      if (phase == PH_CHECK && !op.fix && $urandom_range(0, 1) == 0) begin
        foreach (checks[i]) if (checks[i].sel_cycle == now - 2) op.idx = checks[i].idx;
      end
      if (phase == PH_TAKE_BACK) op.br_mask &= ~rcv_all_kill_mask;
      if (phase == PH_SELECT_KILL && $urandom_range(0, 1) == 0) op.br_mask |= rcv_all_kill_mask;
      flight.push_back(op);
    end
    last_grant_fix  = op.valid && op.fix;
    fix_run         = last_grant_fix ? fix_run + 1 : 0;

    sel             = '0;
    sel.valid       = op.valid;
    sel.idx         = op.idx;
    sel.src1_tag    = op.src1_tag;
    sel.src2_tag    = op.src2_tag;
    sel.dest_tag    = op.dest_tag;
    sel.rob_idx     = op.rob_idx;
    sel.part        = op.part;
    sel.br_mask     = op.br_mask;
    sel.shadow      = op.shadow;
    sel.kind.is_mul = op.valid && !op.is_div;
    sel.kind.is_div = op.valid && op.is_div;
    sel.fix         = op.valid && op.fix;
    sel.src_fix     = op.valid ? op.src_fix : 2'b00;
    sel.src_spec    = op.valid ? op.src_spec : 2'b00;
    sel.src_scrubbed_once = op.valid ? MAX_SRC'(op.src_once) : '0;
    sel.thread      = op.thread;

    // Payload of the op in RR, anything otherwise. A check-only record in EX
    // takes the words of its own read.
    foreach (flight[i]) begin
      if (flight[i].sel_cycle == now - 1) rr = flight[i];
      if (flight[i].sel_cycle == now - 2) op2 = flight[i];
    end
    foreach (checks[i]) if (checks[i].sel_cycle == now - 2) op2 = checks[i];
    pld_data     = '0;
    pld_data.imm = $urandom;
    if (rr.valid) begin
      pld_data.uop = rr.uop;
      pld_perr     = rr.perr;
    end else begin
      pld_data.uop = uop_e'(UOP_MUL + $urandom_range(0, 12));
      pld_perr     = $urandom_range(0, 1);
    end

    // Bypass and register-file outputs belong to the op read in the cycle
    // before: a plain op in EX or a corrected op in RC.
    for (int src = 0; src < 2; src++) begin
      operand[src]        = random_word();
      use_rf[src]         = $urandom_range(0, 1);
      fixed_data[src]     = random_word();
      ecc[src].single_bit = $urandom_range(0, 3) == 0;
      ecc[src].double_bit = !ecc[src].single_bit && $urandom_range(0, 3) == 0;
      syndrome[src]       = ecc_t'($urandom);
      if (op2.valid) begin
        xdata_t value = (src == 0) ? op2.src1 : op2.src2;
        use_rf[src] = op2.from[src] == SRC_RF;
        unique case (op2.from[src])
          SRC_NONE: operand[src] = '0;
          SRC_RF: begin
            operand[src]        = op2.raw[src];
            fixed_data[src]     = value;
            ecc[src].single_bit = op2.single_bit[src];
            ecc[src].double_bit = op2.double_bit[src];
            syndrome[src]       = op2.syndrome[src];
          end
          default: begin
            operand[src]    = value;
            fixed_data[src] = op2.stale[src];
          end
        endcase
      end
    end

    for (int port = 0; port < 2; port++) begin
      agu_sel[port] = '0;
      agu_sel[port].valid = $urandom_range(0, 1);
      agu_sel[port].kind.is_load = $urandom_range(0, 1);
      agu_sel[port].fix = agu_fix_last[port] || $urandom_range(0, 3) == 0;
      agu_sel[port].thread = thread_t'((NUM_THREADS > 1) ? $urandom_range(0, 1) : 0);
      if (all_flushed(rob_all_flush)) agu_sel[port].valid = 1'b0;
      if (op_flushed(agu_sel[port].thread)) agu_sel[port].thread = !agu_sel[port].thread;
      load_thread_hist[port][now] = agu_sel[port].thread;
      agu_fix_last[port] = agu_sel[port].valid && agu_sel[port].fix;
      load_sel_hist[port][now]   = agu_sel[port].valid && agu_sel[port].kind.is_load &&
          !agu_sel[port].fix;
      fix_load_hist[port][now]   = agu_sel[port].valid && agu_sel[port].kind.is_load &&
          agu_sel[port].fix;
    end
  endtask


  // CHECKS
  task automatic check_event(op_t op);
    bit [1:0] rf = rf_sources(op);
    bit [1:0] double = rf & op.double_bit;
    bit [1:0] named = named_sources(op);
    bit mcheck = op_mcheck(op);
    err_kind_e kind = op.perr ? ERR_PARITY : (mcheck ? ERR_ECC_DOUBLE : ERR_ECC_SINGLE);
    int first = mcheck ? (double[0] ? 0 : 1) : (named[0] ? 0 : 1);
    preg_t tags[2] = '{op.src1_tag, op.src2_tag};

    if (!err.valid || err.kind !== kind || err.idx !== op.idx || err.rob_idx !== op.rob_idx ||
        err.part !== part_idx_t'(PART_MDU) || err.replay !== op_replay(
            op
        ) || err.thread !== op.thread)
      fail($sformatf("error event of %s", op.uop.name()));
    else if (op.perr && (err.tag !== '0 || err.syndrome !== '0))
      fail("parity event names a register");
    else if (!op.perr && (err.tag !== tags[first] || err.syndrome !== op.syndrome[first]))
      fail("error event register");
    if (err.single_valid !== named) begin
      fail($sformatf("error event single sources %b, expected %b", err.single_valid, named));
    end else begin
      for (int src = 0; src < 2; src++) begin
        if (named[src] && (err.single_tag[src] !== tags[src] ||
                           err.single_syndrome[src] !== op.syndrome[src]))
          fail($sformatf("error event single source %0d", src + 1));
      end
    end

    if (op.perr && &named) seen["parity with two single-bit registers"]++;
    else if (op.perr && |named && op.src1_tag == op.src2_tag)
      seen["single read twice beside parity"]++;
    else if (op.perr && |named) seen["single beside parity"]++;
    else if (mcheck && |named) seen["single beside double"]++;
    else if (&named) seen["two single-bit registers"]++;
    if (op.fix && |named) seen["corrected single-bit error on a new source"]++;
    if (op.fix) seen[{"corrected ", kind.name()}]++;
    else seen[kind.name()]++;
  endtask

  // Final register-file sources that a check record finds flipped
  function automatic bit [1:0] check_sources(op_t op);
    return rf_sources(op) & op.single_bit & ~op.src_spec;
  endfunction

  task automatic check_check_event(op_t op, bit [1:0] found);
    bit [1:0] named = found;
    preg_t tags[2] = '{op.src1_tag, op.src2_tag};
    int first;
    if (named[0] && op.src1_tag == op.src2_tag) named[1] = 1'b0;
    first = named[0] ? 0 : 1;
    if (!err.valid || err.kind !== ERR_ECC_SINGLE || err.replay !== 1'b0 || err.idx !== op.idx ||
        err.rob_idx !== op.rob_idx || err.part !== part_idx_t'(PART_MDU) ||
        err.thread !== op.thread)
      fail($sformatf("check event of %s", op.uop.name()));
    else if (err.tag !== tags[first] || err.syndrome !== op.syndrome[first])
      fail("check event register");
    if (err.single_valid !== named) begin
      fail($sformatf("check event single sources %b, expected %b", err.single_valid, named));
    end else begin
      for (int src = 0; src < 2; src++) begin
        if (named[src] && (err.single_tag[src] !== tags[src] ||
                           err.single_syndrome[src] !== op.syndrome[src]))
          fail($sformatf("check event single source %0d", src + 1));
      end
    end
    if (op.perr) seen["check finds a flip beside a parity error"]++;
  endtask

  task automatic check_outputs(int now);
    bit       bus_expected = 1'b0;
    bit       wb_ex_expected = 1'b0;
    bit       cmp_expected = 1'b0;
    bit       write_expected = 1'b0;
    preg_t    write_tag = '0;
    xdata_t   write_data = '0;
    ent_idx_t release_idx = '0;
    bit       revert_expected = 1'b0;
    bit       err_expected = 1'b0;
    bit       hold_expected = 1'b0;
    ent_idx_t hold_idx = '0;
    bit       fix_open_expected;
    claim_owner = -1;

    // Checks of ops removed by a cancel, due where a live op's revert would be
    foreach (checks[i]) begin
      op_t op = checks[i];
      bit [1:0] found = check_sources(op);
      bit regrant = prev_sel.valid && prev_sel.idx == op.idx;
      string name = {
        op.is_div ? "divide" : "multiply", " check from ", op.check_from_rr ? "RR" : "EX"
      };
      if (op.check_cycle != now) continue;
      if (|(rf_sources(op) & op.single_bit & op.src_spec))
        seen["check leaves a flipped speculative source alone"]++;
      if (|(rf_sources(op) & op.double_bit & ~op.src_spec))
        seen["check ignores a double-bit final source"]++;
      if (found == 2'b00) continue;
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
        if (!revert_ch[0].valid || revert_ch[0].idx !== op.idx ||
            revert_ch[0].fix !== MAX_SRC'(revert_fix(op, found)))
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
    if (port_open.mul_open !== !reserved.exists(now + MUL_SLOT_OFS)) fail("mul_open");
    fix_open_expected = !reserved.exists(now + MUL_FIX_SLOT_OFS) ||
        owned_by_divide(now + MUL_FIX_SLOT_OFS);
    if (port_open.mul_fix_open !== fix_open_expected) fail("mul_fix_open");

    // A load is in A+1 three cycles after a plain select and four after a corrected one
    for (int port = 0; port < 2; port++) begin
      bit plain_a1 = load_sel_hist[port].exists(
          now - 3
      ) && load_sel_hist[port][now-3] && last_flush[load_thread_hist[port][now-3]] < now - 3;
      bit fix_a1 = fix_load_hist[port].exists(
          now - 4
      ) && fix_load_hist[port][now-4] && last_flush[load_thread_hist[port][now-4]] < now - 4;
      bit opened = (load_sel_hist[port].exists(
          now - 3
      ) && load_sel_hist[port][now-3] && !plain_a1) || (fix_load_hist[port].exists(
          now - 4
      ) && fix_load_hist[port][now-4] && !fix_a1);
      bit kept = NUM_THREADS > 1 &&
          ((plain_a1 && last_flush[!load_thread_hist[port][now-3]] >= now - 3) ||
           (fix_a1 && last_flush[!load_thread_hist[port][now-4]] >= now - 4));
      if (fill_open[port] !== !(plain_a1 || fix_a1)) fail($sformatf("fill open %0d", port));
      if (fix_a1) seen["corrected load blocks a fill"]++;
      if (kept) seen["load keeps its fill block across the other thread's flush"]++;
      if (opened && NUM_THREADS > 1 && last_flush[0] != last_flush[1])
        seen["fill opened by a one-thread flush"]++;
    end

    foreach (flight[i]) begin
      op_t op = flight[i];
      int  age = now - op.sel_cycle;
      int  r1_age = mul_r1_age(op);
      if (!op.alive) continue;
      if (age == 1) begin
        if (pld_idx !== op.idx) fail("payload index");
        if (!rd_req[0].valid || rd_req[0].tag !== op.src1_tag || !rd_req[1].valid ||
            rd_req[1].tag !== op.src2_tag)
          fail("register read request");
      end
      if (age == ex_age(op) + 1) begin
        if (event_expected(op)) begin
          err_expected = 1'b1;
          check_event(op);
        end
        if (op_replay(op) && !killed_now(op)) begin
          revert_expected = 1'b1;
          if (!revert_ch[0].valid || revert_ch[0].idx !== op.idx ||
              revert_ch[0].fix !== MAX_SRC'(revert_fix(op, single_sources(op))))
            fail("revert");
          seen[op.is_div?"divide replay" : "multiply replay"]++;
        end
        if (op.fix && |(single_sources(op) & op.src_fix))
          seen["corrected single-bit error on a fixed source"]++;
      end
      if (op.is_div || op_replay(op)) continue;
      if (age == r1_age - 2 && op.dest_tag != 0) begin
        bus_expected = 1'b1;
        if (!bus.valid || bus.tag !== op.dest_tag || bus.shadow !== '0) fail("multiply broadcast");
      end
      if (age == r1_age - 1 && !op_flushed(op.thread) && op.dest_tag != 0) begin
        wb_ex_expected = 1'b1;
        if (!wb_ex.valid || wb_ex.tag !== op.dest_tag) fail("multiply wb_ex");
      end
      if (age == r1_age && op.dest_tag != 0) begin
        write_expected = 1'b1;
        write_tag = op.dest_tag;
        write_data = expected_data(op);
        if (killed_now(op)) seen["killed R1 record writes"]++;
        if (op_flushed(op.thread)) seen["flushed R1 multiply writes"]++;
      end
      if (age == r1_age && !killed_now(op)) begin
        cmp_expected = 1'b1;
        release_idx  = op.idx;
        if (rob_all_flush != '0) seen["multiply of the other thread completes in a flush cycle"]++;
        if (!cmp.valid || cmp.rob_idx !== op.rob_idx || cmp.dest_tag !== op.dest_tag ||
            cmp.part !== op.part || cmp.thread !== op.thread || cmp.mcheck !== op_mcheck(
                op
            ))
          fail($sformatf("multiply completion of %s", op.uop.name()));
        else if (cmp.data !== expected_data(op))
          fail($sformatf(
               "%s%s %h %h: got %h, expected %h",
               op.fix ? "corrected " : "",
               op.uop.name(),
               op.src1,
               op.src2,
               cmp.data,
               expected_data(
                   op
               )
               ));
        else count_completion(op);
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
        if (!bus.valid || bus.tag !== div_op.dest_tag) fail("divide broadcast");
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
        cmp_expected = 1'b1;
        release_idx  = div_op.idx;
        if (rob_all_flush != '0) seen["divide of the other thread completes in a flush cycle"]++;
        if (now - div_op.sel_cycle > DivLimit) fail("divide completed past its bound");
        if (!cmp.valid || cmp.rob_idx !== div_op.rob_idx || cmp.dest_tag !== div_op.dest_tag ||
            cmp.thread !== div_op.thread || cmp.mcheck !== op_mcheck(
                div_op
            ))
          fail($sformatf("divide completion of %s", div_op.uop.name()));
        else if (cmp.data !== expected_data(div_op))
          fail($sformatf(
               "%s%s %h %h: got %h, expected %h",
               div_op.fix ? "corrected " : "",
               div_op.uop.name(),
               div_op.src1,
               div_op.src2,
               cmp.data,
               expected_data(
                   div_op
               )
               ));
        else count_completion(div_op);
        // The launch, two cycles before the last cycle, is never before
        // S+3, or S'+4 on the corrected path
        if (div_slot < div_op.sel_cycle + ex_age(div_op) + 4) fail("divide launched too early");
      end
      if (div_slot < 0) begin
        if (age > DivLimit) fail("divide never claimed a slot");
        if (div_claim.valid) begin
          int slot = now + div_claim.offset;
          claim_owner = i;
          if (age <= ex_age(div_op)) fail("claim before the divider has the divide");
          if (div_claim.offset < 3 || div_claim.offset == 6 || div_claim.offset == 7)
            fail($sformatf("claim offset %0d", div_claim.offset));
          if (reserved.exists(slot)) fail("claim of a busy slot");
          for (int ofs = 3; ofs < div_claim.offset; ofs++) begin
            if (reserved.exists(now + ofs)) seen["divide past a reserved slot"]++;
          end
          if (phase == PH_MUL_STREAM) seen["divide claim under a multiply stream"]++;
        end
      end
    end
    if (div_claim.valid && claim_owner < 0) fail("claim without a divide");

    if (bus.valid !== bus_expected) fail("broadcast valid");
    if (wb_ex.valid !== wb_ex_expected) fail("wb_ex valid");
    if (cmp.valid !== cmp_expected) fail("completion valid");
    if (release_ch[0].valid !== cmp_expected || (cmp_expected && release_ch[0].idx !== release_idx))
      fail("release valid");
    if (wb_r1.valid !== write_expected ||
        (wb_r1.valid && (wb_r1.tag !== write_tag || wb_r1.data !== write_data)))
      fail("wb_r1");
    if (wb_r2.valid !== r2_expect.valid ||
        (wb_r2.valid && (wb_r2.tag !== r2_expect.dest_tag || wb_r2.data !== expected_data(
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
    if (!op.fix) return;
    seen[op.is_div?"corrected divide" : "corrected multiply"]++;
    for (int src = 0; src < 2; src++) begin
      if (op.from[1-src] != SRC_RF) continue;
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
      else mul_given_back[slots[i]] = 1'b1;
    end
  endtask

  task automatic advance(int now);
    op_t kept[$];
    op_t kept_checks[$];
    op_t new_checks[$];
    int old[$];
    r2_expect = '{uop: UOP_ADD, from : '{SRC_NONE, SRC_NONE}, default: 0};

    // A check-only record is dropped in EX by a kill or flush, like any record
    foreach (checks[i]) begin
      op_t op = checks[i];
      if (op.check_cycle <= now) continue;
      if (killed_now(op)) begin
        seen["check record killed in EX"]++;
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
      if (mul_given_back.exists(slot)) seen["divider claims a multiply's given-back slot"]++;
      if (drop_given_back.exists(slot))
        seen["divider claims the slot of a multiply dropped in RR"]++;
      if (div_claim.offset >= FarClaimOfs) begin
        seen["divider far claim"]++;
        if (phase == PH_FAR_KILL && flight[claim_owner].br_mask != '0) begin
          for (int bit_index = 0; bit_index < BR_MASK_W; bit_index++) begin
            if (flight[claim_owner].br_mask[bit_index]) kill_next = br_mask_t'(1) << bit_index;
          end
        end
      end
    end
    if (sel.valid && sel.kind.is_mul) begin
      int slot = now + (sel.fix ? MUL_FIX_SLOT_OFS : MUL_SLOT_OFS);
      int id = flight[$].id;
      if (sel.fix && owned_by_divide(slot)) begin
        foreach (flight[i]) begin
          if (flight[i].id == reserved[slot]) begin
            flight[i].claim_slot = -1;
            if (killed_now(flight[i])) seen["divide killed as its slot is taken"]++;
          end
        end
        seen["corrected multiply takes a divider slot"]++;
        if (rob_all_flush != '0)
          seen["corrected multiply takes a divider slot as the other thread is flushed"]++;
      end
      if (div_given_back.exists(slot)) seen["multiply takes a killed divide's slot"]++;
      if (drop_cycle == now - 1) seen["multiply granted after a dropped multiply"]++;
      reserved[slot] = id;
    end
    if (sel.valid && sel.kind.is_div) div_ids[flight[$].id] = 1'b1;
    if (all_flushed(rob_all_flush)) reserved.delete();
    for (int t = 0; t < NUM_THREADS; t++) if (rob_all_flush[t]) last_flush[t] = now;

    foreach (flight[i]) begin
      op_t op = flight[i];
      int  age = now - op.sel_cycle;
      bit  finished;
      if (!op.alive) continue;
      if (op.is_div) finished = op_replay(op) ? age == ex_age(op) + 1 : (op.claim_slot == now);
      else finished = op_replay(op) ? age == ex_age(op) + 1 : age == mul_r1_age(op);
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
              "multiply killed in its select cycle"]++;
          if (!op.is_div) drop_cycle = now;
        end else begin
          give_back(op, now);
        end
        if (age <= ex_age(op) || cause == "thread flushed")
          seen[$sformatf("%s %s in %s", path, cause, stage_name(op, age))]++;
        if (op.is_div) seen[age>ex_age(op)+1?"divide killed in flight" : "divide squashed early"]++;
        else if (age > ex_age(op)) seen["multiply killed in the multiplier"]++;
        if (op.is_div) div_pending = 1'b0;
        // A plain op removed by a cancel in RR or EX keeps its check
        if (cause == "cancelled" && !op.fix && age inside {1, ex_age(op)}) begin
          op.check_cycle   = op.sel_cycle + ex_age(op) + 1;
          op.check_from_rr = age == 1;
          op.br_mask &= ~rcv_all_clear_mask;
          new_checks.push_back(op);
          seen[{op.is_div?"divide" : "multiply", " check from ", stage_name(op, age)}]++;
        end
        if (cause == "cancelled" && op.fix && age == ex_age(op) && |single_sources(op))
          seen["corrected op cancelled in EX beside a flip"]++;
        continue;
      end
      // A replayed op gives its slot back in EX and leaves the divider free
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
      "divide claim under a multiply stream",
      "divide replay",
      "multiply replay",
      "multiply killed in the multiplier",
      "ERR_ECC_SINGLE",
      "ERR_ECC_DOUBLE",
      "ERR_PARITY",
      "corrected ERR_ECC_DOUBLE",
      "corrected ERR_PARITY",
      "two single-bit registers",
      "single beside double",
      "single beside parity",
      "single read twice beside parity",
      "corrected multiply",
      "corrected divide",
      "corrected op with an R1 bypass",
      "corrected op with an R2 bypass",
      "corrected single-bit error on a fixed source",
      "corrected single-bit error on a new source",
      "corrected ERR_ECC_SINGLE",
      "parity with two single-bit registers",
      "multiply killed in its select cycle",
      "divide killed in its select cycle",
      "divider claims the slot of a multiply dropped in RR",
      "multiply granted after a dropped multiply",
      "killed R1 record writes",
      "corrected load blocks a fill",
      "divider far claim",
      "divider claims a multiply's given-back slot",
      "multiply takes a killed divide's slot",
      "corrected multiply takes a divider slot",
      "divide killed as its slot is taken",
      "plain killed in RR",
      "plain killed in EX",
      "plain cancelled in RR",
      "plain cancelled in EX",
      "plain flushed in RR",
      "plain flushed in EX",
      "corrected killed in RR",
      "corrected killed in RC",
      "corrected killed in EX",
      "corrected cancelled in RR",
      "corrected cancelled in RC",
      "corrected cancelled in EX",
      "corrected flushed in RR",
      "corrected flushed in RC",
      "corrected flushed in EX",
      "flushed R1 multiply writes",
      "multiply check from RR",
      "multiply check from EX",
      "divide check from RR",
      "divide check from EX",
      "multiply check from RR finds a flip",
      "multiply check from EX finds a flip",
      "divide check from RR finds a flip",
      "divide check from EX finds a flip",
      "check dropped for the entry granted again",
      "check revert killed in its cycle",
      "revert drops the fix bit of a scrubbed source",
      "revert keeps the fix bit of a spent notice",
      "check record killed in EX",
      "check leaves a flipped speculative source alone",
      "check ignores a double-bit final source",
      "check finds a flip beside a parity error",
      "corrected op cancelled in EX beside a flip",
      "reset"
  };

  // Cases of a flush of one thread beside the other, which need two threads
  string thread_cases[$] = '{
      "plain thread flushed in RR",
      "plain thread flushed in EX",
      "plain thread flushed in EX2",
      "plain thread flushed in EX3",
      "plain thread flushed in EX4",
      "plain thread flushed in R1",
      "plain thread flushed in the divider busy",
      "plain thread flushed in the divider holding",
      "corrected thread flushed in RR",
      "corrected thread flushed in RC",
      "corrected thread flushed in EX",
      "corrected thread flushed in EX2",
      "multiply of the other thread completes in a flush cycle",
      "divide of the other thread completes in a flush cycle",
      "corrected multiply takes a divider slot as the other thread is flushed",
      "load keeps its fill block across the other thread's flush",
      "fill opened by a one-thread flush",
      "store data thread flushed in RR",
      "store data thread flushed in RC",
      "store data thread flushed in EX",
      "store data thread flushed in R1",
      "store data of the other thread sent in a flush cycle",
      "store data of the other thread completes in a flush cycle"
  };

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("RN_TEST FAIL mdu watchdog expired after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  task automatic run_cycle(int want_mul, int want_div);
    @(posedge clk);
    #1;
    drive_controls(cycle);
    drive_scrub_notice(cycle);
    drive_ports(cycle, want_mul, want_div);
    std_drive(cycle);
    @(negedge clk);
    check_outputs(cycle);
    std_check(cycle);
    advance(cycle);
    std_advance(cycle);
    cycle++;
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    quiet_controls();
    scrub_notice = '0;
    if ($value$plusargs("SEED=%d", notice_seed)) notice_seed = notice_seed * 7919 + 1;
    sel = '0;
    agu_sel = '0;
    std_sel = '0;
    std_flight.delete();
    std_last_fix = 1'b0;
    last_flush   = '{default: -100};
    flight.delete();
    checks.delete();
    prev_sel = '0;
    reserved.delete();
    late_give_back.delete();
    load_sel_hist[0].delete();
    load_sel_hist[1].delete();
    fix_load_hist[0].delete();
    fix_load_hist[1].delete();
    agu_fix_last = '{1'b0, 1'b0};
    last_grant_fix = 1'b0;
    fix_run = 0;
    r2_expect = '{uop: UOP_ADD, from : '{SRC_NONE, SRC_NONE}, default: 0};
    div_pending = 1'b0;
    #1;
    if (cmp.valid || wb_r1.valid || wb_r2.valid || bus.valid || wb_ex.valid || err.valid ||
        revert_ch[0].valid || div_claim.valid || slot_busy != '0 || std_data.valid || std_cmp.valid)
      fail("output valid during reset");
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // Let the port drain so that the next directed step starts clean
  task automatic drain();
    repeat (DivLimit) run_cycle(0, 0);
  endtask

  // One divide while the multiplier takes every cycle it can
  task automatic divide_under_multiplies();
    while (!port_open.div_open) run_cycle(0, 0);
    run_cycle(0, 100);
    for (int step = 0; step < DivLimit + 10; step++) run_cycle(100, 0);
  endtask

  // MAIN
  initial begin
    r2_expect = '{uop: UOP_ADD, from : '{SRC_NONE, SRC_NONE}, default: 0};
    quiet_controls();
    scrub_notice = '0;
    sel = '0;
    agu_sel = '0;
    std_sel = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Random mix
    phase = PH_RANDOM;
    for (int step = 0; step < RandomCycles; step++) begin
      if (step == RandomCycles / 2) begin
        reset_all();
        run_cycle(100, 0);
        seen["reset"]++;
      end
      run_cycle(50, 20);
    end

    // Corrected path with frequent cancel, kill and flush
    phase       = PH_FIX;
    fix_rate    = 60;
    error_rate  = 2;
    kill_rate   = 8;
    cancel_rate = 3;
    flush_rate  = 40;
    for (int step = 0; step < FixCycles; step++) run_cycle(60, 20);
    kill_rate   = 25;
    cancel_rate = 10;
    flush_rate  = 200;
    drain();

    // Multiply every cycle with a divide in flight
    phase = PH_MUL_STREAM;
    error_rate = 0;
    fix_rate = 0;
    repeat (60) divide_under_multiplies();

    // Squashed and killed multiplies give their slots to the divider
    phase = PH_GIVE_BACK;
    cancel_rate = 2;
    kill_rate = 6;
    repeat (60) divide_under_multiplies();
    cancel_rate = 10;
    kill_rate   = 25;
    drain();

    // Corrected multiplies take far divider claims back
    phase = PH_TAKE_BACK;
    repeat (40) divide_under_multiplies();

    // A divide killed just after a far claim gives the slot to a multiply
    phase = PH_FAR_KILL;
    repeat (40) divide_under_multiplies();
    drain();

    // Kills in the select cycle, dropped in RR
    phase = PH_SELECT_KILL;
    repeat (60) divide_under_multiplies();
    drain();

    // Parity beside two flipped registers, and new flips on the corrected path
    phase = PH_ERROR_MIX;
    fix_rate = 50;
    error_rate = 1;
    for (int step = 0; step < 3000; step++) run_cycle(60, 20);
    drain();

    // Plain ops removed by a cancel in RR and EX with flipped registers
    phase = PH_CHECK;
    fix_rate = 20;
    error_rate = 6;
    for (int step = 0; step < 4000; step++) run_cycle(60, 30);
    for (int step = 0; step < 4000; step++) run_cycle(20, 100);
    error_rate = 1;
    drain();

    // Kill and flush of a divide in flight
    fix_rate = 20;
    for (int trial = 0; trial < 40; trial++) begin
      automatic int delay = $urandom_range(2, 30);
      phase = (trial % 2 == 0) ? PH_DIV_KILL : PH_DIV_FLUSH;
      while (!port_open.div_open) run_cycle(0, 0);
      run_cycle(0, 100);
      repeat (delay) run_cycle(30, 0);
      foreach (flight[i]) begin
        if (flight[i].is_div && flight[i].alive) begin
          if (phase == PH_DIV_KILL && flight[i].br_mask != 0) begin
            for (int bit_index = 0; bit_index < BR_MASK_W; bit_index++) begin
              if (flight[i].br_mask[bit_index]) begin
                kill_next = '0;
                kill_next[bit_index] = 1'b1;
              end
            end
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
      repeat (DivLimit) run_cycle(30, 0);
    end

    // Both threads stream multiplies and divides while single threads are flushed
    phase = PH_THREAD_FLUSH;
    thread_flush_rate = 6;
    for (int step = 0; step < 6000; step++) run_cycle(60, 40);
    thread_flush_rate = 0;
    drain();

    foreach (mul_uops[i])
    if (!seen.exists(mul_uops[i].name())) fail({"never completed: ", mul_uops[i].name()});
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

    if (errors == 0) $display("RN_TEST PASS mdu");
    else $display("RN_TEST FAIL mdu %0d mismatches", errors);
    if (errors != 0) $error("mdu unit test failed");
    $finish;
  end

endmodule
