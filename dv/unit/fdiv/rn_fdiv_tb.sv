// Unit testbench of the FP divider with a write-slot table of its own, against the reference model.
module rn_fdiv_tb;
  import rn_pkg::*;

`ifndef RN_FDIV_OPS
  `define RN_FDIV_OPS 1500
`endif
`ifndef RN_FDIV_MIN_COMPARED
  `define RN_FDIV_MIN_COMPARED 0
`endif

  localparam int DivideOps = `RN_FDIV_OPS;
  localparam int MinCompared = `RN_FDIV_MIN_COMPARED;  // killed divides are never compared
  localparam int SelectToEx1 = 2;
  localparam int DivLimitS = 18;  // select to R1 with the slot free
  localparam int DivLimitD = 32;
  localparam int DivEarliest = 6;  // select to R1 of a special operand
  localparam int DivBusySlack = 24;  // extra cycles a busy slot table may cost
  localparam int WatchdogCycles = 100 * DivideOps + 1000;
  localparam int OwnerPipe = 1;
  localparam int OwnerFix = 2;
  localparam int OwnerDivide = 3;

  typedef enum int {
    PH_QUIET,   // no other slot reservations, strict cycle bound
    PH_BUSY,    // random pipelined and corrected reservations
    PH_STREAM,  // a pipelined op every cycle and frequent take-backs
    PH_KILL     // kills and flushes of divides in flight
  } div_phase_e;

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
    bit       far;          // claimed beyond the corrected op's slot
    bit       launched;
    int       takes;
    bit       quiet;        // no other reservation during its life
  } divide_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   seed = 1;
  int   seen [string];

  `include "rn_fp_exec_common.svh"

  always #5 clk = !clk;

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
  divide_t    divide;
  div_phase_e div_phase = PH_QUIET;
  int         issued = 0;
  int         compared = 0;  // divides checked against the model
  int         reserved [int];  // absolute R1 cycle to its owner
  int         last_other_reservation = -100;
  int         idle_busy_cycles;
  bit         start_now;  // a divide in the first cycle after reset

  uop_e div_uops[$] = '{UOP_FDIV, UOP_FSQRT};

  // Flags by bit: 4 NV, 3 DZ, 2 OF, 1 UF, 0 NX
  string required_cases[$] = '{
      "fdiv flag 4", "fdiv flag 3", "fdiv flag 2", "fdiv flag 1", "fdiv flag 0", "fdiv killed in EX1",
      "fdiv killed in flight", "fdiv slot given back", "fdiv near claim", "fdiv far claim",
      "fdiv slot taken back", "fdiv bound UOP_FDIV S", "fdiv bound UOP_FDIV D", "fdiv bound UOP_FSQRT S",
      "fdiv bound UOP_FSQRT D", "reset"
  };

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
      count("fdiv", op, a, b, 0, expected.flags);
      issued++;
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
    br_mask_t mask = divide.br_mask & ~rcv_all_clear_mask;  // clears of the last cycle included
    compared++;
    if (div_result.data !== divide.data || div_result.flags !== divide.flags)
      fail($sformatf("@fdiv: %s a %h b %h mcheck %0b: expected %h flags %b, seen %h flags %b",
                     op_text(divide.op), divide.a, divide.b, divide.mcheck, divide.data, divide.flags,
                     div_result.data, div_result.flags));
    if (out_dest_tag !== divide.dest_tag || out_rob_idx !== divide.rob_idx || out_idx !== divide.idx ||
        out_part !== divide.part || out_thread !== divide.thread || out_br_mask !== mask ||
        out_mcheck !== divide.mcheck)
      fail($sformatf("@fdiv: %s record: expected tag %h rob %h idx %h part %0b thread %0b mask %h mcheck %0b, seen %h %h %h %0b %0b %h %0b",
                     op_text(divide.op), divide.dest_tag, divide.rob_idx, divide.idx, divide.part,
                     divide.thread, mask, divide.mcheck, out_dest_tag, out_rob_idx, out_idx,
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
      else if (offset < 3 || offset == FP_SLOT_OFS || offset == FP_FIX_SLOT_OFS)
        fail($sformatf("@fdiv: %s claims slot +%0d, too near or open to an op selected now", name,
                       offset));
      else if (slot_busy[offset])
        fail($sformatf("@fdiv: %s claims slot +%0d, which is busy", name, offset));
      else begin
        reserved[cycle+offset] = OwnerDivide;
        divide.holding = 1'b1;
        divide.slot = cycle + offset;
        divide.claim_cycle = cycle;
        divide.far = offset > FP_FIX_SLOT_OFS;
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

  task automatic run_cycle(bit divides);
    @(posedge clk);
    cycle++;
    #1;
    quiet_inputs();
    drive_divider_controls();
    if (divides && !divide.active && !div_busy && issued < DivideOps && ($urandom_range(0, 3) != 0 || start_now))
      start_divide();
    else if (!divide.active && !div_busy && $urandom_range(0, 19) == 0)
      div_valid = 1'b1;  // a divide in EX1 that is not live loads the data flops only

    start_now = 1'b0;

    @(negedge clk);
    check_divider();
    other_reservations();
    foreach (reserved[slot]) if (slot < cycle) reserved.delete(slot);
  endtask

  // Reset in mid-traffic: the divider drops its work, and a divide goes in
  // again in the first cycle after the release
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
    @(negedge clk);
    rst_n = 1'b1;
    start_now = 1'b1;
    note("reset");
  endtask

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("RN_TEST FAIL fdiv watchdog expired after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  // MAIN
  initial begin
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    divide = '{active: 1'b0, default: 0};
    quiet_inputs();
    rob_all_flush = '0;
    rcv_all_kill_mask = '0;
    rcv_all_clear_mask = '0;
    slot_taken = 1'b0;
    slot_busy = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Quiet, busy, streaming and killing phases by quarters, with a reset in
    // mid-traffic halfway
    while (issued < DivideOps || divide.active) begin
      automatic int share = issued * 4 / DivideOps;
      div_phase = div_phase_e'((share > 3) ? 3 : share);
      if (issued == DivideOps / 2 && divide.active && !seen.exists("reset")) reset_all();
      run_cycle(1'b1);
    end
    repeat (DivLimitD) run_cycle(1'b0);

    check_drawn("fdiv", div_uops);
    check_reached(required_cases);
    $display("  divides: %0d, results compared: %0d", issued, compared);
    if (compared < MinCompared)
      fail($sformatf("%0d results compared, under the %0d of this build", compared, MinCompared));

    if (errors == 0) $display("RN_TEST PASS fdiv");
    else $display("RN_TEST FAIL fdiv %0d mismatches", errors);
    if (errors != 0) $error("fdiv unit test failed");
    $finish;
  end

endmodule
