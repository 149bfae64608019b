// Unit testbench of the FP execute units against the reference model.
module rn_fp_exec_tb;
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
  import "DPI-C" function int rn_fp_ref_selftest();

`ifndef RN_FP_EXEC_OPS
  `define RN_FP_EXEC_OPS 10000
`endif
`ifndef RN_FDIV_OPS
  `define RN_FDIV_OPS 1500
`endif

  localparam int PipeOps = `RN_FP_EXEC_OPS;  // ops of each pipelined unit
  localparam int DivideOps = `RN_FDIV_OPS;
  localparam int Latency = FP_EX_STAGES - 1;  // EX1 to the last EX stage
  localparam int SelectToEx1 = 2;
  localparam int DivLimitS = 18;  // select to R1 with the slot free
  localparam int DivLimitD = 32;
  localparam int DivEarliest = 6;  // select to R1 of a special operand
  localparam int DivBusySlack = 24;  // extra cycles a busy slot table may cost
  localparam int WatchdogCycles = 40 * (PipeOps + DivideOps) + 20000;
  localparam int Ring = 16;

  `include "rn_fp_exec_operands.svh"

  typedef enum int {
    UNIT_FMA,
    UNIT_SHORT,
    UNIT_CVT,
    UNIT_FDIV
  } unit_e;

  typedef enum int {
    PH_QUIET,     // no other slot reservations, strict cycle bound
    PH_BUSY,      // random pipelined and corrected reservations
    PH_STREAM,    // a pipelined op every cycle and frequent take-backs
    PH_KILL       // kills and flushes of divides in flight
  } div_phase_e;

  // Expected result of a pipelined op, by the cycle it is due
  typedef struct {
    bit      valid;
    fp_op_t  op;
    xdata_t  a, b, c;
    xdata_t  data;
    fflags_t flags;
  } expect_t;

  typedef struct {
    bit       active;
    bit       dead;
    int       dead_cycle;
    fp_op_t   op;
    xdata_t   a, b;
    xdata_t   data;
    fflags_t  flags;
    preg_t    dest_tag;
    rob_idx_t rob_idx;
    ent_idx_t idx;
    logic     part;
    thread_t  thread;
    br_mask_t br_mask;
    logic     mcheck;
    int       start_cycle;  // EX1
    bit       holding;
    int       slot;         // absolute R1 cycle of the held slot
    int       claim_cycle;
    bit       far;          // claimed eight or more cycles ahead
    bit       launched;
    int       takes;
    bit       quiet;        // no other reservation during its life
  } divide_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   seed = 1;

  always #5 clk = !clk;

  // PIPELINED UNITS
  logic               fma_valid;
  fp_op_t             fma_op;
  xdata_t     [2:0]   fma_operand;
  fp_result_t         fma_result;
  logic               short_valid;
  fp_op_t             short_op;
  xdata_t     [1:0]   short_operand;
  fp_result_t         short_result;
  logic               cvt_valid;
  fp_op_t             cvt_op;
  xdata_t             cvt_operand;
  fp_result_t         cvt_result;

  rn_fma u_fma (
      .clk        (clk),
      .rst_n      (rst_n),
      .ex1_valid  (fma_valid),
      .ex1_op     (fma_op),
      .ex1_operand(fma_operand),
      .ex4_result (fma_result)
  );

  rn_fp_short u_short (
      .clk        (clk),
      .rst_n      (rst_n),
      .ex1_valid  (short_valid),
      .ex1_op     (short_op),
      .ex1_operand(short_operand),
      .ex4_result (short_result)
  );

  rn_fp_cvt u_cvt (
      .clk        (clk),
      .rst_n      (rst_n),
      .ex1_valid  (cvt_valid),
      .ex1_op     (cvt_op),
      .ex1_operand(cvt_operand),
      .ex4_result (cvt_result)
  );

  // DIVIDER
  thread_vec_t                rob_all_flush;
  br_mask_t                   rcv_all_kill_mask;
  br_mask_t                   rcv_all_clear_mask;
  logic                       div_valid;
  logic                       div_start;
  logic                       div_kill;
  thread_t                    div_thread;
  fp_op_t                     div_op;
  xdata_t                     div_src1;
  xdata_t                     div_src2;
  preg_t                      div_dest_tag;
  rob_idx_t                   div_rob_idx;
  ent_idx_t                   div_idx;
  logic                       div_part;
  br_mask_t                   div_br_mask;
  logic                       div_mcheck;
  logic       [WBS_SLOTS-1:0] slot_busy;
  slot_claim_t                div_claim;
  logic                       slot_taken;
  slot_claim_t                slot_held;
  slot_claim_t                slot_free;
  logic                       div_busy;
  logic                       div_launch;
  logic                       div_last;
  logic                       div_dead;
  preg_t                      out_dest_tag;
  rob_idx_t                   out_rob_idx;
  ent_idx_t                   out_idx;
  logic                       out_part;
  thread_t                    out_thread;
  br_mask_t                   out_br_mask;
  logic                       out_mcheck;
  fp_result_t                 div_result;

  rn_fdiv u_fdiv (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rob_all_flush       (rob_all_flush),
      .rcv_all_kill_mask   (rcv_all_kill_mask),
      .rcv_all_clear_mask  (rcv_all_clear_mask),
      .fpu_fdiv_valid_ex   (div_valid),
      .fpu_fdiv_start_ex   (div_start),
      .fpu_fdiv_kill_ex    (div_kill),
      .fpu_fdiv_thread_ex  (div_thread),
      .fpu_fdiv_op_ex      (div_op),
      .fpu_fdiv_src1_ex    (div_src1),
      .fpu_fdiv_src2_ex    (div_src2),
      .fpu_fdiv_dest_tag_ex(div_dest_tag),
      .fpu_fdiv_rob_idx_ex (div_rob_idx),
      .fpu_fdiv_idx_ex     (div_idx),
      .fpu_fdiv_part_ex    (div_part),
      .fpu_fdiv_br_mask_ex (div_br_mask),
      .fpu_fdiv_mcheck_ex  (div_mcheck),
      .wbs_fdiv_slot_busy  (slot_busy),
      .fdiv_wbs_claim      (div_claim),
      .fpu_fdiv_slot_taken (slot_taken),
      .fdiv_fpu_slot_held  (slot_held),
      .fdiv_fpu_slot_free  (slot_free),
      .fdiv_fpu_busy       (div_busy),
      .fdiv_fpu_launch     (div_launch),
      .fdiv_fpu_last       (div_last),
      .fdiv_fpu_dead       (div_dead),
      .fdiv_fpu_dest_tag   (out_dest_tag),
      .fdiv_fpu_rob_idx    (out_rob_idx),
      .fdiv_fpu_idx        (out_idx),
      .fdiv_fpu_part       (out_part),
      .fdiv_fpu_thread     (out_thread),
      .fdiv_fpu_br_mask    (out_br_mask),
      .fdiv_fpu_mcheck     (out_mcheck),
      .fdiv_fpu_result     (div_result)
  );

  // BENCH STATE
  expect_t    fma_due  [Ring];
  expect_t    short_due[Ring];
  expect_t    cvt_due  [Ring];
  int         issued   [4];
  int         seen     [string];
  divide_t    divide;
  div_phase_e div_phase = PH_QUIET;
  int         reserved [int];  // absolute R1 cycle to its owner
  int         last_other_reservation = -100;
  int         idle_busy_cycles;

  localparam int OwnerPipe = 1;
  localparam int OwnerFix = 2;
  localparam int OwnerDivide = 3;

  uop_e fma_uops[$] = '{UOP_FMADD, UOP_FMSUB, UOP_FNMSUB, UOP_FNMADD, UOP_FADD, UOP_FSUB, UOP_FMUL};
  uop_e short_uops[$] = '{UOP_FSGNJ, UOP_FSGNJN, UOP_FSGNJX, UOP_FMIN, UOP_FMAX, UOP_FEQ, UOP_FLT,
                          UOP_FLE, UOP_FCLASS, UOP_FMV_X_F, UOP_FMV_F_X};
  uop_e cvt_uops[$] = '{UOP_FCVT_W_F, UOP_FCVT_WU_F, UOP_FCVT_L_F, UOP_FCVT_LU_F, UOP_FCVT_F_W,
                        UOP_FCVT_F_WU, UOP_FCVT_F_L, UOP_FCVT_F_LU, UOP_FCVT_F_F};
  uop_e div_uops[$] = '{UOP_FDIV, UOP_FSQRT};

  // Flags by bit: 4 NV, 3 DZ, 2 OF, 1 UF, 0 NX
  string required_cases[$] = '{
      "fma flag 4", "fma flag 2", "fma flag 1", "fma flag 0", "fma tie away",
      "short flag 4",
      "cvt flag 4", "cvt flag 2", "cvt flag 1", "cvt flag 0", "cvt tie away",
      "fdiv flag 4", "fdiv flag 3", "fdiv flag 2", "fdiv flag 1", "fdiv flag 0",
      "fdiv killed in EX1", "fdiv killed in flight", "fdiv slot given back", "fdiv near claim",
      "fdiv far claim", "fdiv slot taken back", "fdiv bound UOP_FDIV S", "fdiv bound UOP_FDIV D",
      "fdiv bound UOP_FSQRT S", "fdiv bound UOP_FSQRT D", "reset"
  };

  // REPORTING
  function automatic void note(string key);
    seen[key] = seen.exists(key) ? seen[key] + 1 : 1;
  endfunction

  function automatic string unit_name(unit_e unit);
    unique case (unit)
      UNIT_FMA: return "fma";
      UNIT_SHORT: return "fpops";
      UNIT_CVT: return "fpops";
      default: return "fdiv";
    endcase
  endfunction

  function automatic string op_text(fp_op_t op);
    return $sformatf("%s %s %s", op.uop.name(), (op.fmt == FMT_D) ? "D" : "S", op.rm.name());
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("cycle %0d seed %0d: %s", cycle, seed, what);
  endtask

  task automatic check_result(unit_e unit, expect_t expected, fp_result_t seen_result);
    if (seen_result.data !== expected.data || seen_result.flags !== expected.flags)
      fail($sformatf("@%s: %s a %h b %h c %h: expected %h flags %b, seen %h flags %b", unit_name(unit),
                     op_text(expected.op), expected.a, expected.b, expected.c, expected.data,
                     expected.flags, seen_result.data, seen_result.flags));
  endtask

  // Coverage of what the model says: each op in each format and mode, each
  // flag, and ties that round away from zero
  task automatic count(unit_e unit, fp_op_t op, xdata_t a, xdata_t b, xdata_t c, fflags_t flags);
    string unit_text = (unit == UNIT_SHORT) ? "short" : (unit == UNIT_CVT) ? "cvt" : unit_name(unit);
    note($sformatf("%s %s", unit_text, op_text(op)));
    for (int bit_index = 0; bit_index < 5; bit_index++)
    if (flags[bit_index]) note($sformatf("%s flag %0d", unit_text, bit_index));
    if (op.rm == RM_RMM) begin
      longint unsigned away, even;
      int away_flags, even_flags;
      rn_fp_ref(op.uop, op.fmt, RM_RMM, a, b, c, away, away_flags);
      rn_fp_ref(op.uop, op.fmt, RM_RNE, a, b, c, even, even_flags);
      if (away != even) note($sformatf("%s tie away", unit_text));
    end
  endtask

  function automatic expect_t model(fp_op_t op, xdata_t a, xdata_t b, xdata_t c);
    expect_t result;
    longint unsigned data;
    int flags;
    rn_fp_ref(op.uop, op.fmt, op.rm, a, b, c, data, flags);
    result.valid = 1'b1;
    result.op = op;
    result.a = a;
    result.b = b;
    result.c = c;
    result.data = data;
    result.flags = fflags_t'(flags);
    if (flags < 0 || flags > 31) result.flags = 'x;
    return result;
  endfunction

  function automatic fp_op_t random_op(uop_e uops[$]);
    fp_op_t op;
    op.uop = uops[$urandom_range(0, uops.size() - 1)];
    op.fmt = fp_fmt_e'($urandom_range(0, 1));
    op.rm = fp_rm_e'($urandom_range(0, 4));
    return op;
  endfunction

  // STIMULUS OF THE PIPELINED UNITS
  task automatic drive_fma();
    fp_op_t op = random_op(fma_uops);
    xdata_t a = random_fp(op.fmt);
    xdata_t b = ($urandom_range(0, 5) == 0) ? related_fp(op.fmt, a) : random_fp(op.fmt);
    xdata_t c = random_fp(op.fmt);
    int pick = $urandom_range(0, 9);
    if (op.uop inside {UOP_FMADD, UOP_FMSUB, UOP_FNMSUB, UOP_FNMADD} && pick < 3) begin
      // The addend cancels the rounded product, or sits half a unit below it
      longint unsigned product;
      int flags;
      fp_op_t mul = '{uop: UOP_FMUL, fmt: op.fmt, rm: fp_rm_e'($urandom_range(0, 4))};
      rn_fp_ref(mul.uop, mul.fmt, mul.rm, a, b, 0, product, flags);
      if (pick == 0) c = product;
      else if (pick == 1) c = negate(op.fmt, product);
      else
        c = word_of(op.fmt, scaled(op.fmt, $urandom_range(0, 1),
                                   exp_of(op.fmt, product) - man_width(op.fmt) - 1, 0));
      if (op.fmt == FMT_S && c[63:32] != '1 && $urandom_range(0, 9) != 0) c[63:32] = '1;
    end else if (pick < 6) begin
      // Operands within reach of the alignment shift of the other one
      int precision = man_width(op.fmt) + 1;
      int shift = int'($urandom_range(0, 3 * precision + 8)) - 2 * precision - 4;
      if (op.uop inside {UOP_FADD, UOP_FSUB})
        b = word_of(op.fmt, scaled(op.fmt, $urandom_range(0, 1), exp_of(op.fmt, a) + shift, random_man(op.fmt)));
      else
        c = word_of(op.fmt, scaled(op.fmt, $urandom_range(0, 1), exp_of(op.fmt, a) + exp_of(op.fmt, b) + shift,
                                   random_man(op.fmt)));
    end
    fma_valid = 1'b1;
    fma_op = op;
    fma_operand = {c, b, a};
    fma_due[(cycle+Latency)%Ring] = model(op, a, b, c);
    count(UNIT_FMA, op, a, b, c, fma_due[(cycle+Latency)%Ring].flags);
    issued[UNIT_FMA]++;
  endtask

  task automatic drive_short();
    fp_op_t op = random_op(short_uops);
    xdata_t a = (op.uop == UOP_FMV_F_X) ? random64() : random_fp(op.fmt);
    xdata_t b = ($urandom_range(0, 3) == 0) ? related_fp(op.fmt, a) : random_fp(op.fmt);
    if (op.uop == UOP_FMV_X_F && $urandom_range(0, 3) == 0) a = random64();
    short_valid = 1'b1;
    short_op = op;
    short_operand = {b, a};
    short_due[(cycle+Latency)%Ring] = model(op, a, b, 0);
    count(UNIT_SHORT, op, a, b, 0, short_due[(cycle+Latency)%Ring].flags);
    issued[UNIT_SHORT]++;
  endtask

  task automatic drive_cvt();
    fp_op_t op = random_op(cvt_uops);
    xdata_t a;
    if (op.uop inside {UOP_FCVT_F_W, UOP_FCVT_F_WU, UOP_FCVT_F_L, UOP_FCVT_F_LU}) begin
      a = random_integer((op.fmt == FMT_D) ? 53 : 24);
      if (op.uop inside {UOP_FCVT_F_W, UOP_FCVT_F_WU} && $urandom_range(0, 1) == 0)
        a[63:32] = $urandom;
    end else if (op.uop == UOP_FCVT_F_F && op.fmt == FMT_S) begin
      // Doubles near the single range and with bits past its precision
      int pick = $urandom_range(0, 2);
      if (pick == 0) a = random_fp(FMT_D);
      else
        a = scaled(FMT_D, $urandom_range(0, 1), (pick == 1) ? int'($urandom_range(0, 50)) - 150 :
                   int'($urandom_range(0, 290)) - 160, random_man(FMT_D));
    end else begin
      a = random_fp((op.uop == UOP_FCVT_F_F) ? FMT_S : op.fmt);
    end
    cvt_valid = 1'b1;
    cvt_op = op;
    cvt_operand = a;
    cvt_due[(cycle+Latency)%Ring] = model(op, a, 0, 0);
    count(UNIT_CVT, op, a, 0, 0, cvt_due[(cycle+Latency)%Ring].flags);
    issued[UNIT_CVT]++;
  endtask

  task automatic check_pipes();
    int slot = cycle % Ring;
    if (fma_due[slot].valid) check_result(UNIT_FMA, fma_due[slot], fma_result);
    if (short_due[slot].valid) check_result(UNIT_SHORT, short_due[slot], short_result);
    if (cvt_due[slot].valid) check_result(UNIT_CVT, cvt_due[slot], cvt_result);
    fma_due[slot].valid = 1'b0;
    short_due[slot].valid = 1'b0;
    cvt_due[slot].valid = 1'b0;
  endtask

  // STIMULUS OF THE DIVIDER
  function automatic logic [WBS_SLOTS-1:0] busy_vector();
    logic [WBS_SLOTS-1:0] busy = '0;
    for (int offset = 0; offset < WBS_SLOTS; offset++)
    if (reserved.exists(cycle + offset)) busy[offset] = 1'b1;
    return busy;
  endfunction

  function automatic bit killed_now(thread_t thread, br_mask_t mask);
    return thread_flushed(rob_all_flush, thread) || |(mask & rcv_all_kill_mask);
  endfunction

  // Operands of a divide or root, with exact quotients and subnormal ties
  task automatic divide_operands(fp_op_t op, output xdata_t a, output xdata_t b);
    int pick = $urandom_range(0, 9);
    a = random_fp(op.fmt);
    b = random_fp(op.fmt);
    if (op.uop == UOP_FDIV && pick == 0) begin
      a = word_of(op.fmt, class_value(op.fmt, CL_SUBNORMAL));
      b = word_of(op.fmt, scaled(op.fmt, $urandom_range(0, 1), $urandom_range(1, 3),
                                 ($urandom_range(0, 1) ? 64'd1 : 64'd0) << (man_width(op.fmt) - 1)));
    end else if (op.uop == UOP_FDIV && pick == 1) begin
      longint unsigned product;
      int flags;
      rn_fp_ref(UOP_FMUL, op.fmt, RM_RNE, a, b, 0, product, flags);
      a = product;
    end else if (op.uop == UOP_FSQRT && pick < 2) begin
      longint unsigned square;
      int flags;
      rn_fp_ref(UOP_FMUL, op.fmt, RM_RNE, a, a, 0, square, flags);
      a = square;
    end
  endtask

  task automatic start_divide();
    fp_op_t op = random_op(div_uops);
    xdata_t a, b;
    divide_operands(op, a, b);
    div_valid = 1'b1;
    div_start = 1'b1;
    div_op = op;
    div_src1 = a;
    div_src2 = b;
    div_thread = thread_t'((NUM_THREADS > 1) ? $urandom_range(0, 1) : 0);
    div_dest_tag = preg_t'($urandom);
    div_rob_idx = rob_idx_t'($urandom);
    div_idx = ent_idx_t'($urandom);
    div_part = $urandom_range(0, 1);
    div_br_mask = br_mask_t'($urandom) & br_mask_t'($urandom);
    div_mcheck = $urandom_range(0, 29) == 0;
    // The port kills a divide in EX1 for the kill or flush of that cycle, and
    // sometimes for a squash of its own
    div_kill = killed_now(div_thread, div_br_mask) || $urandom_range(0, 29) == 0;
    rcv_all_clear_mask &= ~div_br_mask;
    if (!div_kill) begin
      expect_t expected = model(op, a, b, 0);
      divide = '{active: 1'b1, op: op, a: a, b: b, data: expected.data, flags: expected.flags,
                 dest_tag: div_dest_tag, rob_idx: div_rob_idx, idx: div_idx, part: div_part,
                 thread: div_thread, br_mask: div_br_mask, mcheck: div_mcheck, start_cycle: cycle,
                 quiet: div_phase == PH_QUIET && cycle - last_other_reservation > WBS_SLOTS,
                 default: 0};
      if (div_mcheck) begin
        divide.data = '0;
        divide.flags = '0;
      end
      count(UNIT_FDIV, op, a, b, 0, expected.flags);
      issued[UNIT_FDIV]++;
    end else begin
      note("fdiv killed in EX1");
    end
  endtask

  // Controls and slot reservations of this cycle, set before the divider's
  // outputs are sampled
  task automatic drive_divider_controls();
    int kill_rate = (div_phase == PH_KILL) ? 12 : 0;
    rob_all_flush = '0;
    rcv_all_kill_mask = '0;
    rcv_all_clear_mask = br_mask_t'($urandom) & br_mask_t'($urandom) & br_mask_t'($urandom);
    if (kill_rate != 0 && $urandom_range(1, kill_rate) == 1) begin
      if ($urandom_range(0, 2) == 0) rob_all_flush = thread_vec_t'($urandom_range(1, (1 << NUM_THREADS) - 1));
      else rcv_all_kill_mask[$urandom_range(0, BR_MASK_W - 1)] = 1'b1;
    end
    rcv_all_clear_mask &= ~rcv_all_kill_mask;
    slot_taken = 1'b0;
    if (divide.active && !divide.dead && divide.holding && divide.far &&
        divide.slot - cycle == FP_FIX_SLOT_OFS && div_phase inside {PH_BUSY, PH_STREAM} &&
        $urandom_range(0, 1) == 0)
      slot_taken = 1'b1;
    slot_busy = busy_vector();
  endtask

  task automatic reserve(int offset, int owner);
    reserved[cycle+offset] = owner;
    last_other_reservation = cycle;
    divide.quiet = 1'b0;
  endtask

  // Reservations of ops selected this cycle, after the divider's claim
  task automatic other_reservations();
    int pipe_rate = (div_phase == PH_STREAM) ? 100 : (div_phase == PH_QUIET) ? 0 : 40;
    int fix_rate = (div_phase == PH_QUIET) ? 0 : 15;
    if (slot_taken) begin
      reserve(FP_FIX_SLOT_OFS, OwnerFix);
      note("fdiv slot taken back");
    end else if ($urandom_range(1, 100) <= fix_rate && !reserved.exists(cycle + FP_FIX_SLOT_OFS)) begin
      reserve(FP_FIX_SLOT_OFS, OwnerFix);
    end
    if ($urandom_range(1, 100) <= pipe_rate && !reserved.exists(cycle + FP_SLOT_OFS))
      reserve(FP_SLOT_OFS, OwnerPipe);
  endtask

  // CHECKS OF THE DIVIDER
  task automatic finish_divide();
    int select_cycle = divide.start_cycle - SelectToEx1;
    int span = divide.slot - select_cycle;
    int limit = (divide.op.fmt == FMT_D) ? DivLimitD : DivLimitS;
    if (div_result.data !== divide.data || div_result.flags !== divide.flags)
      fail($sformatf("@fdiv: %s a %h b %h mcheck %0b: expected %h flags %b, seen %h flags %b",
                     op_text(divide.op), divide.a, divide.b, divide.mcheck, divide.data, divide.flags,
                     div_result.data, div_result.flags));
    if (out_dest_tag !== divide.dest_tag || out_rob_idx !== divide.rob_idx || out_idx !== divide.idx ||
        out_part !== divide.part || out_thread !== divide.thread || out_br_mask !== divide.br_mask ||
        out_mcheck !== divide.mcheck)
      fail($sformatf("@fdiv: %s record: expected tag %h rob %h idx %h part %0b thread %0b mask %h mcheck %0b, seen %h %h %h %0b %0b %h %0b",
                     op_text(divide.op), divide.dest_tag, divide.rob_idx, divide.idx, divide.part,
                     divide.thread, divide.br_mask, divide.mcheck, out_dest_tag, out_rob_idx, out_idx,
                     out_part, out_thread, out_br_mask, out_mcheck));
    if (span < DivEarliest)
      fail($sformatf("@fdiv: %s a %h b %h: R1 %0d cycles after select, below %0d", op_text(divide.op),
                     divide.a, divide.b, span, DivEarliest));
    if (divide.quiet && divide.takes == 0 && span > limit)
      fail($sformatf("@fdiv: %s a %h b %h: R1 %0d cycles after select with every slot free, over %0d",
                     op_text(divide.op), divide.a, divide.b, span, limit));
    if (span > limit + DivBusySlack * (1 + divide.takes))
      fail($sformatf("@fdiv: %s a %h b %h: R1 %0d cycles after select with %0d take-backs",
                     op_text(divide.op), divide.a, divide.b, span, divide.takes));
    if (divide.quiet && divide.takes == 0)
      note($sformatf("fdiv bound %s %s", divide.op.uop.name(), (divide.op.fmt == FMT_D) ? "D" : "S"));
  endtask

  task automatic check_divider();
    bit killed = divide.active && !divide.dead && killed_now(divide.thread, divide.br_mask);
    bit ended = 1'b0;
    string name = divide.active ? op_text(divide.op) : "no divide";

    // A corrected op takes the far claim, and the divider claims again
    if (slot_taken) begin
      divide.holding = 1'b0;
      divide.takes++;
    end

    // Claim
    if (div_claim.valid) begin
      int offset = int'(div_claim.offset);
      if (!divide.active || divide.holding || (divide.dead && cycle > divide.dead_cycle))
        fail($sformatf("@fdiv: %s claims slot +%0d while it %s", name, offset,
                       !divide.active ? "has no divide" : divide.holding ? "holds a slot" : "is dead"));
      else if (!(offset inside {[3 : 5]}) && offset < 8)
        fail($sformatf("@fdiv: %s claims slot +%0d, which a pipelined op selected now may take", name,
                       offset));
      else if (slot_busy[offset])
        fail($sformatf("@fdiv: %s claims slot +%0d, which is busy", name, offset));
      else begin
        reserved[cycle+offset] = OwnerDivide;
        divide.holding = 1'b1;
        divide.slot = cycle + offset;
        divide.claim_cycle = cycle;
        divide.far = offset >= 8;
        note(divide.far ? "fdiv far claim" : "fdiv near claim");
      end
    end

    // Held slot
    if (divide.active && !divide.dead && divide.holding && cycle > divide.claim_cycle && divide.slot > cycle) begin
      if (!slot_held.valid || cycle + int'(slot_held.offset) != divide.slot)
        fail($sformatf("@fdiv: %s holds slot +%0d, the unit shows %s", name, divide.slot - cycle,
                       slot_held.valid ? $sformatf("+%0d", slot_held.offset) : "none"));
    end else if (slot_held.valid && !(divide.active && divide.holding) && !slot_taken && !slot_free.valid) begin
      fail($sformatf("@fdiv: %s shows slot +%0d held", name, slot_held.offset));
    end

    // Launch three cycles before R1, never before EX2
    if (div_launch && !div_dead) begin
      if (!divide.active || divide.dead || !divide.holding || divide.slot != cycle + 3 || divide.launched ||
          cycle < divide.start_cycle + 1)
        fail($sformatf("@fdiv: %s launches its tag with %s", name,
                       !divide.active ? "no divide" : !divide.holding ? "no slot" :
                       $sformatf("its slot at +%0d", divide.slot - cycle)));
      else divide.launched = 1'b1;
    end else if (divide.active && !divide.dead && !killed && divide.holding && divide.slot == cycle + 3) begin
      fail($sformatf("@fdiv: %s a %h b %h does not launch three cycles before its slot", name, divide.a,
                     divide.b));
    end

    // Last cycle, one before R1
    if (div_last && !div_dead) begin
      if (!divide.active || divide.dead || !divide.holding || divide.slot != cycle + 1 || !divide.launched) begin
        fail($sformatf("@fdiv: %s ends with %s", name, !divide.active ? "no divide" : !divide.holding ?
                       "no slot" : !divide.launched ? "no launch" :
                       $sformatf("its slot at +%0d", divide.slot - cycle)));
      end else begin
        finish_divide();
      end
      ended = divide.active;
    end else if (divide.active && !divide.dead && !killed && divide.holding && divide.slot == cycle + 1) begin
      fail($sformatf("@fdiv: %s a %h b %h does not end in the cycle before its slot", name, divide.a,
                     divide.b));
      ended = 1'b1;
    end

    // Give-back of a killed divide's slot, in its kill cycle or the next,
    // the last cycle included
    if (slot_free.valid) begin
      if (divide.active && divide.holding && (divide.dead || killed) &&
          cycle + int'(slot_free.offset) == divide.slot) begin
        if (reserved.exists(divide.slot) && reserved[divide.slot] == OwnerDivide)
          reserved.delete(divide.slot);
        divide.holding = 1'b0;
        note("fdiv slot given back");
      end else begin
        fail($sformatf("@fdiv: %s gives back slot +%0d that it does not hold", name, slot_free.offset));
      end
    end

    if (ended) divide.active = 1'b0;

    // Busy while a live divide is in the unit
    if (divide.active && !divide.dead && cycle > divide.start_cycle && !div_busy)
      fail($sformatf("@fdiv: %s in flight while the unit is not busy", name));

    // Kill and flush
    if (killed) begin
      divide.dead = 1'b1;
      divide.dead_cycle = cycle;
      note("fdiv killed in flight");
    end
    if (divide.active && divide.dead && cycle > divide.dead_cycle && divide.holding &&
        divide.slot > cycle)
      fail($sformatf("@fdiv: %s killed in cycle %0d still holds slot +%0d", name, divide.dead_cycle,
                     divide.slot - cycle));
    if (divide.active && divide.dead && cycle > divide.dead_cycle && !div_busy) divide.active = 1'b0;
    if (divide.active && divide.holding && divide.slot <= cycle) divide.holding = 1'b0;

    // The clear of this cycle leaves the record from the next
    if (divide.active) divide.br_mask &= ~rcv_all_clear_mask;

    if (div_busy && !divide.active) idle_busy_cycles++;
    else idle_busy_cycles = 0;
    if (idle_busy_cycles > DivLimitD + 8) begin
      fail("@fdiv: the unit stays busy with no divide in flight");
      idle_busy_cycles = 0;
    end
  endtask

  // CYCLE
  task automatic quiet_inputs();
    fma_valid = 1'b0;
    fma_op = '{uop: UOP_FADD, fmt: FMT_S, rm: RM_RNE};
    fma_operand = {random64(), random64(), random64()};
    short_valid = 1'b0;
    short_op = '{uop: UOP_FSGNJ, fmt: FMT_S, rm: RM_RNE};
    short_operand = {random64(), random64()};
    cvt_valid = 1'b0;
    cvt_op = '{uop: UOP_FCVT_F_F, fmt: FMT_S, rm: RM_RNE};
    cvt_operand = random64();
    div_valid = 1'b0;
    div_start = 1'b0;
    div_kill = 1'b0;
    div_thread = '0;
    div_op = '{uop: UOP_FDIV, fmt: FMT_S, rm: RM_RNE};
    div_src1 = random64();
    div_src2 = random64();
    div_dest_tag = '0;
    div_rob_idx = '0;
    div_idx = '0;
    div_part = 1'b0;
    div_br_mask = '0;
    div_mcheck = 1'b0;
  endtask

  task automatic run_cycle(int pipe_rate, bit divides);
    @(posedge clk);
    cycle++;
    #1;
    quiet_inputs();
    drive_divider_controls();
    if (issued[UNIT_FMA] < PipeOps && $urandom_range(1, 100) <= pipe_rate) drive_fma();
    if (issued[UNIT_SHORT] < PipeOps && $urandom_range(1, 100) <= pipe_rate) drive_short();
    if (issued[UNIT_CVT] < PipeOps && $urandom_range(1, 100) <= pipe_rate) drive_cvt();
    if (divides && !divide.active && !div_busy && issued[UNIT_FDIV] < DivideOps && $urandom_range(0, 3) != 0)
      start_divide();
    else if (!divide.active && !div_busy && $urandom_range(0, 19) == 0)
      div_valid = 1'b1;  // a divide in EX1 that is not live loads the data flops only

    @(negedge clk);
    check_pipes();
    check_divider();
    other_reservations();
    foreach (reserved[slot]) if (slot < cycle) reserved.delete(slot);
  endtask

  // Reset in mid-traffic: every unit drops its work, and ops go in again in
  // the first cycle after the release
  task automatic reset_all();
    @(posedge clk);
    cycle++;
    #1;
    rst_n = 1'b0;
    quiet_inputs();
    rob_all_flush = '0;
    rcv_all_kill_mask = '0;
    rcv_all_clear_mask = '0;
    slot_taken = 1'b0;
    slot_busy = '0;
    foreach (fma_due[i]) begin
      fma_due[i].valid = 1'b0;
      short_due[i].valid = 1'b0;
      cvt_due[i].valid = 1'b0;
    end
    divide.active = 1'b0;
    reserved.delete();
    repeat (3) begin
      @(negedge clk);
      if (div_busy !== 1'b0 || div_claim.valid !== 1'b0 || div_launch !== 1'b0 || div_last !== 1'b0 ||
          slot_free.valid !== 1'b0 || slot_held.valid !== 1'b0)
        fail("@fdiv: control outputs not idle in reset");
      @(posedge clk);
      cycle++;
      #1 quiet_inputs();
    end

    // Released before the next edge, so the next cycle is the first after reset
    @(negedge clk);
    rst_n = 1'b1;
    note("reset");
  endtask

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("RN_TEST FAIL fp_exec watchdog expired after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  // MAIN
  initial begin
    int model_failures;
    string required[$];
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    foreach (fma_due[i]) begin
      fma_due[i].valid = 1'b0;
      short_due[i].valid = 1'b0;
      cvt_due[i].valid = 1'b0;
    end
    divide = '{active: 1'b0, default: 0};
    issued = '{default: 0};

    model_failures = rn_fp_ref_selftest();
    if (model_failures != 0) fail($sformatf("reference model self-test: %0d failures", model_failures));

    quiet_inputs();
    rob_all_flush = '0;
    rcv_all_kill_mask = '0;
    rcv_all_clear_mask = '0;
    slot_taken = 1'b0;
    slot_busy = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Divides in quiet, busy, streaming and killing phases beside the
    // pipelined units, with a reset in mid-traffic halfway
    while (issued[UNIT_FMA] < PipeOps || issued[UNIT_SHORT] < PipeOps || issued[UNIT_CVT] < PipeOps ||
           issued[UNIT_FDIV] < DivideOps || divide.active) begin
      automatic int share = issued[UNIT_FDIV] * 4 / DivideOps;
      div_phase = div_phase_e'((share > 3) ? 3 : share);
      if (issued[UNIT_FMA] == PipeOps / 2 && !seen.exists("reset")) reset_all();
      run_cycle(95, 1'b1);
    end
    repeat (Ring) run_cycle(0, 1'b0);

    foreach (fma_uops[i]) required.push_back($sformatf("fma %s", fma_uops[i].name()));
    foreach (short_uops[i]) required.push_back($sformatf("short %s", short_uops[i].name()));
    foreach (cvt_uops[i]) required.push_back($sformatf("cvt %s", cvt_uops[i].name()));
    foreach (div_uops[i]) required.push_back($sformatf("fdiv %s", div_uops[i].name()));
    foreach (required[i]) begin
      for (int fmt = 0; fmt < 2; fmt++) begin
        for (int rm = 0; rm < 5; rm++) begin
          automatic fp_rm_e mode = fp_rm_e'(rm);
          automatic string key = $sformatf("%s %s %s", required[i], fmt ? "D" : "S", mode.name());
          if (!seen.exists(key)) fail({"never drawn: ", key});
        end
      end
    end
    foreach (required_cases[i]) begin
      if (!seen.exists(required_cases[i])) fail({"case not reached: ", required_cases[i]});
      else $display("  %s: %0d", required_cases[i], seen[required_cases[i]]);
    end
    $display("  ops: fma %0d, short %0d, cvt %0d, fdiv %0d", issued[UNIT_FMA], issued[UNIT_SHORT],
             issued[UNIT_CVT], issued[UNIT_FDIV]);

    if (errors == 0) $display("RN_TEST PASS fp_exec");
    else $display("RN_TEST FAIL fp_exec %0d mismatches", errors);
    if (errors != 0) $error("fp_exec unit test failed");
    $finish;
  end

endmodule
