// Unit testbench of the FP port's pipelined execute units against the reference model.
module rn_fp_exec_tb;
  import rn_pkg::*;

`ifndef RN_FP_EXEC_OPS
  `define RN_FP_EXEC_OPS 10000
`endif

  localparam int PipeOps = `RN_FP_EXEC_OPS;  // ops of each unit
  localparam int Latency = FP_EX_STAGES - 1;  // EX1 to the last EX stage
  localparam int WatchdogCycles = 2 * PipeOps + 1000;
  localparam int Ring = 16;
  localparam int UnitFma = 0;
  localparam int UnitShort = 1;
  localparam int UnitCvt = 2;

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  int            cycle = 0;
  int            errors = 0;
  int            seed = 1;
  int            seen [string];

  `include "rn_fp_exec_common.svh"

  always #5 clk = !clk;

  // UNITS
  logic             fma_valid;
  fp_op_t           fma_op;
  xdata_t     [2:0] fma_operand;
  fp_result_t       fma_result;
  logic             short_valid;
  fp_op_t           short_op;
  xdata_t     [1:0] short_operand;
  fp_result_t       short_result;
  logic             cvt_valid;
  fp_op_t           cvt_op;
  xdata_t           cvt_operand;
  fp_result_t       cvt_result;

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

  // BENCH STATE
  expect_t fma_due  [Ring];
  expect_t short_due[Ring];
  expect_t cvt_due  [Ring];
  int      issued   [3] = '{default: 0};
  int      checked  [3] = '{default: 0};

  uop_e fma_uops[$] = '{UOP_FMADD, UOP_FMSUB, UOP_FNMSUB, UOP_FNMADD, UOP_FADD, UOP_FSUB, UOP_FMUL};
  uop_e short_uops[$] = '{UOP_FSGNJ, UOP_FSGNJN, UOP_FSGNJX, UOP_FMIN, UOP_FMAX, UOP_FEQ, UOP_FLT,
                          UOP_FLE, UOP_FCLASS, UOP_FMV_X_F, UOP_FMV_F_X};
  uop_e cvt_uops[$] = '{UOP_FCVT_W_F, UOP_FCVT_WU_F, UOP_FCVT_L_F, UOP_FCVT_LU_F, UOP_FCVT_F_W,
                        UOP_FCVT_F_WU, UOP_FCVT_F_L, UOP_FCVT_F_LU, UOP_FCVT_F_F};

  // Flags by bit: 4 NV, 3 DZ, 2 OF, 1 UF, 0 NX
  string required_cases[$] = '{
      "fma flag 4", "fma flag 2", "fma flag 1", "fma flag 0", "fma tie away", "short flag 4",
      "cvt flag 4", "cvt flag 2", "cvt flag 1", "cvt flag 0", "cvt tie away", "reset"
  };

  task automatic check_result(string designer, expect_t expected, fp_result_t seen_result);
    if (seen_result.data !== expected.data || seen_result.flags !== expected.flags)
      fail($sformatf("@%s: %s a %h b %h c %h: expected %h flags %b, seen %h flags %b", designer,
                     op_text(expected.op), expected.a, expected.b, expected.c, expected.data,
                     expected.flags, seen_result.data, seen_result.flags));
  endtask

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
    count("fma", op, a, b, c, fma_due[(cycle+Latency)%Ring].flags);
    issued[UnitFma]++;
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
    count("short", op, a, b, 0, short_due[(cycle+Latency)%Ring].flags);
    issued[UnitShort]++;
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
    count("cvt", op, a, 0, 0, cvt_due[(cycle+Latency)%Ring].flags);
    issued[UnitCvt]++;
  endtask

  task automatic check_pipes();
    int slot = cycle % Ring;
    if (fma_due[slot].valid) begin
      check_result("fma", fma_due[slot], fma_result);
      checked[UnitFma]++;
    end
    if (short_due[slot].valid) begin
      check_result("fpops", short_due[slot], short_result);
      checked[UnitShort]++;
    end
    if (cvt_due[slot].valid) begin
      check_result("fpops", cvt_due[slot], cvt_result);
      checked[UnitCvt]++;
    end
    fma_due[slot].valid = 1'b0;
    short_due[slot].valid = 1'b0;
    cvt_due[slot].valid = 1'b0;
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
  endtask

  task automatic clear_expected();
    foreach (fma_due[i]) begin
      fma_due[i].valid = 1'b0;
      short_due[i].valid = 1'b0;
      cvt_due[i].valid = 1'b0;
    end
  endtask

  task automatic run_cycle(int rate);
    @(posedge clk);
    cycle++;
    #1;
    quiet_inputs();
    if (issued[UnitFma] < PipeOps && $urandom_range(1, 100) <= rate) drive_fma();
    if (issued[UnitShort] < PipeOps && $urandom_range(1, 100) <= rate) drive_short();
    if (issued[UnitCvt] < PipeOps && $urandom_range(1, 100) <= rate) drive_cvt();
    @(negedge clk);
    check_pipes();
  endtask

  // Reset in mid-traffic: the units drop their work, and ops go in again in
  // the first cycle after the release
  task automatic reset_all();
    @(posedge clk);
    cycle++;
    #1;
    rst_n = 1'b0;
    quiet_inputs();

    // Ops in flight are dropped unchecked, so they are drawn again
    foreach (fma_due[i]) begin
      if (fma_due[i].valid) issued[UnitFma]--;
      if (short_due[i].valid) issued[UnitShort]--;
      if (cvt_due[i].valid) issued[UnitCvt]--;
    end
    clear_expected();
    repeat (3) begin
      @(posedge clk);
      cycle++;
      #1 quiet_inputs();
    end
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
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    clear_expected();

    model_failures = rn_fp_ref_selftest();
    if (model_failures != 0) fail($sformatf("reference model self-test: %0d failures", model_failures));

    quiet_inputs();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // An op in most cycles, with a reset in mid-traffic halfway
    while (issued[UnitFma] < PipeOps || issued[UnitShort] < PipeOps || issued[UnitCvt] < PipeOps) begin
      if (issued[UnitFma] == PipeOps / 2 && !seen.exists("reset")) reset_all();
      run_cycle(95);
    end
    repeat (Ring) run_cycle(0);

    check_drawn("fma", fma_uops);
    check_drawn("short", short_uops);
    check_drawn("cvt", cvt_uops);
    check_reached(required_cases);
    $display("  ops: fma %0d, short %0d, cvt %0d", issued[UnitFma], issued[UnitShort], issued[UnitCvt]);
    $display("  checked: fma %0d, short %0d, cvt %0d", checked[UnitFma], checked[UnitShort],
             checked[UnitCvt]);
    if (checked != issued) fail("an issued op was not checked");

    if (errors == 0) $display("RN_TEST PASS fp_exec");
    else $display("RN_TEST FAIL fp_exec %0d mismatches", errors);
    if (errors != 0) $error("fp_exec unit test failed");
    $finish;
  end

endmodule
