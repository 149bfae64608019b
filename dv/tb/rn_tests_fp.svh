// FLOATING-POINT TESTS
// Grants of the FP partition are read from u_dut.prt_port_sel[PART_FP]
// (probe_grant), which the environment records on each micro-op. Every
// other figure comes from the ports.
class rn_test_fp extends rn_test_ecc_base;
  localparam int FP_SELECT_TO_EX1 = 2;  // RR between select and the first execute stage
  localparam logic [APB_ADDR_W-1:0] CNT_CORR = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] CNT_UNCORR = 12'h010;
  localparam logic [APB_ADDR_W-1:0] CNT_PARITY = 12'h014;
  localparam logic [APB_ADDR_W-1:0] LOG_CLEAR = 12'h018;
  localparam logic [APB_ADDR_W-1:0] LOG_INFO = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] LOG_DATA = 12'h020;
  localparam logic [APB_ADDR_W-1:0] CNT_FP_CORR = 12'h024;
  localparam logic [APB_ADDR_W-1:0] CNT_FP_UNCORR = 12'h028;

  int grant_thread[int];  // cycle of each grant, thread granted
  int reached[string];

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    if (!knobs.randomize() with {
          retire_width == 8;
          rob_size == 256;
          mispredict_pct <= 20;
        })
      book.fatal("knobs do not randomize");
  endfunction

  virtual function void cycle_hook(int cycle);
    sel_t grant = env.probe_grant[PART_FP];
    super.cycle_hook(cycle);
    if (!env.in_reset && grant.valid === 1'b1) grant_thread[cycle] = grant.thread;
  endfunction

  // PROGRAM HELPERS
  function rn_instr fp(uop_e uop, fp_fmt_e fmt, int rd, int rs1, int rs2 = 0, int rs3 = 0);
    rn_instr item = rn_instr::make(uop, rd, rs1, rs2);
    item.rs3 = rs3;
    item.fmt = fmt;
    item.rm  = rn_generator::random_rm();
    return add(item);
  endfunction

  function rn_instr fma(fp_fmt_e fmt, int rd, int rs1, int rs2, int rs3);
    return fp(rn_generator::FMA_OPS[$urandom_range(3)], fmt, rd, rs1, rs2, rs3);
  endfunction

  // The whole 64-bit word through an integer register, so that a single
  // keeps the box it was given
  function void fp_set(int fd, xdata_t value, int scratch = 31);
    set_register(scratch, value);
    void'(fp(UOP_FMV_F_X, FMT_D, fd, scratch));
  endfunction

  function rn_instr fp_load(int fd, int base, fp_fmt_e fmt, outcome_choice_e outcome,
                            int latency = -1, int other_port = -1);
    rn_instr item = op_imm(fmt == FMT_S ? UOP_FLW : UOP_FLD, fd, base, 32'(8 * $urandom_range(255)));
    item.outcome = outcome;
    item.fill_latency = latency;
    item.fill_other = other_port;
    item.has_pattern = 1'b1;
    item.pattern = rn_fp_values::draw(fmt, $urandom_range(3) == 0 ? FPV_UNIT : FPV_NORMAL);
    return item;
  endfunction

  // A value near one, so that long chains stay finite
  static function xdata_t near_one(fp_fmt_e fmt);
    xdata_t mantissa = xdata_t'($urandom_range(15)) << (rn_fp_values::man_width(fmt) - 8);
    return rn_fp_values::pack(fmt, 1'b0, rn_fp_values::bias(fmt), mantissa);
  endfunction

  // QUERIES
  function rn_uop uop_of(rn_instr item, int index = 0);
    if (item == null || item.uops.size() <= index) return null;
    return item.uops[index];
  endfunction

  function int grant_count(rn_uop uop);
    return uop != null ? uop.fp_grant_cycles.size() : 0;
  endfunction

  function int first_grant(rn_uop uop);
    return grant_count(uop) > 0 ? uop.fp_grant_cycles[0] : -1;
  endfunction

  function int last_grant(rn_uop uop);
    return grant_count(uop) > 0 ? uop.fp_grant_cycles[$] : -1;
  endfunction

  // First execute cycle of the issue that completed, seen from the port:
  // a pipelined FP op completes in R1, FP_EX_STAGES cycles after it
  static function int execute_of(rn_uop uop);
    return uop.complete_cycle - FP_EX_STAGES;
  endfunction

  // Broadcast cycle of a producer, from its port events
  function int broadcast_of(rn_uop uop);
    if (uop.is_load()) return uop.fill_taken_cycle >= 0 ? uop.fill_taken_cycle : uop.last_lsu_request + 1;
    if (uop.is_fp()) return uop.complete_cycle - (FP_SLOT_OFS - FP_BCAST_OFS);
    return uop.complete_cycle - 3;
  endfunction

  function void expect_cycle(string what, int seen, int expected);
    if (seen != expected) book.error($sformatf("%s: cycle %0d, expected %0d", what, seen, expected));
  endfunction

  function void note_reached(string what, bit condition = 1'b1);
    if (!reached.exists(what)) reached[what] = 0;
    if (condition) reached[what]++;
  endfunction

  function void require_reached(string what);
    require(reached.exists(what) && reached[what] > 0, what);
  endfunction

  function bit all_done(rn_instr items[$]);
    foreach (items[i]) if (!done(items[i])) return 1'b0;
    return 1'b1;
  endfunction
endclass

// FMA CHAINS
// The result as addend, then as multiplicand, each 1,000 FMAs long
class rn_test_fp_fma_chain extends rn_test_fp;
  localparam int LENGTH = 1000;
  rn_instr addend_chain[$];
  rn_instr multiplicand_chain[$];

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual task body();
    fp_fmt_e addend_fmt = fp_fmt_e'($urandom_range(1));
    fp_fmt_e multiplicand_fmt = fp_fmt_e'($urandom_range(1));
    fp_set(1, rn_fp_values::draw(addend_fmt, FPV_UNIT));
    fp_set(2, rn_fp_values::draw(addend_fmt, FPV_UNIT));
    fp_set(3, rn_fp_values::draw(addend_fmt, FPV_NORMAL));
    fp_set(4, rn_fp_values::draw(multiplicand_fmt, FPV_NORMAL));
    fp_set(5, near_one(multiplicand_fmt));
    fp_set(6, rn_fp_values::draw(multiplicand_fmt, FPV_UNIT));
    wait_idle();
    for (int i = 0; i < LENGTH; i++) addend_chain.push_back(fma(addend_fmt, 3, 1, 2, 3));
    wait_idle();
    for (int i = 0; i < LENGTH; i++)
      if ($urandom_range(1)) multiplicand_chain.push_back(fma(multiplicand_fmt, 4, 4, 5, 6));
      else multiplicand_chain.push_back(fma(multiplicand_fmt, 4, 5, 4, 6));
  endtask

  function void check_chain(rn_instr chain[$], string name);
    int late = 0;
    int first_late = -1;
    if (!all_done(chain)) return;
    for (int i = 1; i < chain.size(); i++)
    if (chain[i].first().complete_cycle - chain[i-1].first().complete_cycle != FP_EX_STAGES) begin
      if (first_late < 0) first_late = i;
      late++;
    end
    env.figure($sformatf("fp_fma_chain_%s_cycles_per_op", name),
               real'(chain[$].first().complete_cycle - chain[0].first().complete_cycle)
               / real'(chain.size() - 1), "cycles");
    if (late > 0)
      book.error($sformatf(
                 "%0d of %0d FMAs with the result as %s did not complete %0d cycles after their producer, first op %0d (gap %0d)",
                 late, chain.size() - 1, name, FP_EX_STAGES, first_late,
                 chain[first_late].first().complete_cycle - chain[first_late-1].first().complete_cycle));
  endfunction

  virtual function void final_check();
    check_chain(addend_chain, "addend");
    check_chain(multiplicand_chain, "multiplicand");
  endfunction
endclass

// FMA THROUGHPUT
class rn_test_fp_throughput extends rn_test_fp;
  localparam int WARMUP = 300;
  localparam int WINDOW = 10000;
  localparam real TARGET = 0.95;
  int first_cycle = -1;
  int counted;
  int last_cycle = -1;
  rn_instr first_op;

  function new(rn_env env);
    super.new(env);
  endfunction

  // Doubles in f1 to f3 and singles in f4 to f6, never written again
  virtual task body();
    int total = WARMUP + WINDOW + 600;
    for (int i = 1; i <= 3; i++) fp_set(i, rn_fp_values::draw(FMT_D, FPV_NORMAL));
    for (int i = 4; i <= 6; i++) fp_set(i, rn_fp_values::draw(FMT_S, FPV_NORMAL));
    wait_idle();
    for (int i = 0; i < total; i++) begin
      fp_fmt_e fmt = fp_fmt_e'($urandom_range(1));
      int low = fmt == FMT_D ? 1 : 4;
      rn_instr item = fma(fmt, 8 + i % 24, low + $urandom_range(2), low + $urandom_range(2),
                          low + $urandom_range(2));
      if (i == 0) first_op = item;
    end
  endtask

  virtual function void cycle_hook(int cycle);
    super.cycle_hook(cycle);
    if (!env.sample_cmp[CMP_FPU].valid) return;
    last_cycle = cycle;
    if (first_cycle < 0 && first_op != null && first_op.first() != null && first_op.first().completed)
      first_cycle = first_op.first().complete_cycle;
    if (first_cycle >= 0 && cycle >= first_cycle + WARMUP && cycle < first_cycle + WARMUP + WINDOW)
      counted++;
  endfunction

  virtual function void final_check();
    real rate = real'(counted) / real'(WINDOW);
    if (first_cycle < 0 || last_cycle < first_cycle + WARMUP + WINDOW) begin
      book.error("FMA traffic ended before the measurement window closed");
      return;
    end
    env.figure("fp_fma_issue_rate", rate, "ops_per_cycle");
    if (rate < TARGET)
      book.error($sformatf("FMA issue rate %0.3f per cycle on the FP port, the target is %0.2f", rate,
                           TARGET));
  endfunction
endclass

// THREE WAKEUPS IN ONE CYCLE
// An FP op, a load on LD0 and a load on LD1 produce the three sources of an
// FMA. The FMA is offered at a range of distances, so that it waits in its
// entry, meets the broadcasts in the second dispatch stage or finds its
// sources ready.
class rn_wake_round;
  rn_instr producers[$];
  rn_instr consumer;
  int variant;
  int gap;
endclass

class rn_test_fp_three_wake extends rn_test_fp;
  localparam int GAPS = 7;
  rn_wake_round rounds[$];
  int worst = -1;

  function new(rn_env env);
    super.new(env);
  endfunction

  task round(int variant, int gap);
    rn_wake_round entry = new();
    fp_fmt_e fmt = fp_fmt_e'($urandom_range(1));
    int order[3] = '{10, 11, 12};
    entry.variant = variant;
    entry.gap = gap;
    fp_set(1, rn_fp_values::draw(fmt, FPV_UNIT));
    fp_set(2, rn_fp_values::draw(fmt, FPV_NORMAL));
    wait_idle();
    entry.producers.push_back(fp(UOP_FMUL, fmt, 10, 1, 2));
    entry.producers.push_back(fp_load(11, 3, fmt, OUTCOME_HIT));
    if (variant == 1) begin
      group_end();
      wait_cycles(2);
    end
    entry.producers.push_back(fp_load(12, 3, fmt, OUTCOME_HIT));
    group_end();
    wait_cycles(gap);
    order.shuffle();
    entry.consumer = fma(fmt, 13, order[0], order[1], order[2]);
    group_end();
    wait_idle();
    rounds.push_back(entry);
  endtask

  virtual task body();
    set_register(3, 64'h0000_0000_2000_0000 + 64'(8 * $urandom_range(4095)));
    wait_idle();
    for (int repeat_index = 0; repeat_index < 3; repeat_index++)
      for (int variant = 0; variant < 2; variant++)
        for (int gap = 0; gap < GAPS; gap++) round(variant, gap);
  endtask

  virtual function void final_check();
    foreach (rounds[i]) begin
      rn_wake_round entry = rounds[i];
      string where = $sformatf("round %0d (variant %0d gap %0d)", i, entry.variant, entry.gap);
      rn_uop consumer;
      int broadcast[3];
      int last = -1;
      int at_last = 0;
      int expected;
      bit load_ports_differ;
      if (!all_done(entry.producers) || !done(entry.consumer)) return;
      consumer = entry.consumer.first();
      foreach (entry.producers[j]) begin
        broadcast[j] = broadcast_of(entry.producers[j].first());
        if (broadcast[j] > last) last = broadcast[j];
      end
      foreach (broadcast[j]) at_last += broadcast[j] == last;
      load_ports_differ = entry.producers[1].first().lsu_port != entry.producers[2].first().lsu_port;

      // Selected in the cycle after the last broadcast, or as soon as
      // dispatch allows
      expected = last + 1 > consumer.dispatch_cycle + 3 ? last + 1 : consumer.dispatch_cycle + 3;
      if (grant_count(consumer) != 1)
        book.error($sformatf("%s: FMA granted %0d times", where, grant_count(consumer)));
      expect_cycle({where, ": FMA select"}, first_grant(consumer), expected);
      expect_cycle({where, ": FMA completion"}, consumer.complete_cycle, expected + FP_SLOT_OFS);
      if (first_grant(consumer) - last > worst && last + 1 >= consumer.dispatch_cycle + 3)
        worst = first_grant(consumer) - last;

      // The bus is a register, so tags launched in the last cycle are
      // compared in the next. An FMA written by the second dispatch stage
      // (dispatch + 2) up to the launch cycle compares them in its entry, and
      // one written in the cycle after has that stage compare them.
      if (at_last == 3 && load_ports_differ) begin
        note_reached("three buses in one cycle, woken in the entry",
                     consumer.dispatch_cycle + 2 <= last);
        note_reached("three buses in one cycle, closed in the second dispatch stage",
                     consumer.dispatch_cycle + 2 == last + 1);
      end
      if (at_last == 1)
        note_reached("last source closed in the second dispatch stage",
                     consumer.dispatch_cycle + 2 == last + 1);
    end
    env.figure("fp_three_wake_select_cycles", real'(worst), "cycles");
    require_reached("three buses in one cycle, woken in the entry");
    require_reached("three buses in one cycle, closed in the second dispatch stage");
    require_reached("last source closed in the second dispatch stage");
  endfunction
endclass

// FP LOAD HIT TO USE
class rn_test_fp_load_hit_use extends rn_test_fp;
  localparam int PAIRS = 60;
  rn_instr loads[$];
  rn_instr users[$];

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual task body();
    set_register(3, 64'h0000_0000_1000_0000 + 64'(8 * $urandom_range(4095)));
    wait_idle();
    for (int i = 0; i < PAIRS; i++) begin
      fp_fmt_e fmt = fp_fmt_e'($urandom_range(1));
      int sources[3] = '{1, 2, 3};
      fp_set(1, rn_fp_values::draw(fmt, FPV_UNIT));
      fp_set(2, rn_fp_values::draw(fmt, FPV_UNIT));
      fp_set(3, rn_fp_values::draw(fmt, FPV_NORMAL), 30);
      wait_idle();
      sources[i%3] = 5;
      loads.push_back(fp_load(5, 3, fmt, OUTCOME_HIT));
      users.push_back(fma(fmt, 6, sources[0], sources[1], sources[2]));
      group_end();
      wait_idle();
    end
  endtask

  virtual function void final_check();
    int worst = 0;
    foreach (loads[i]) begin
      rn_uop load = uop_of(loads[i]);
      rn_uop user = uop_of(users[i]);
      int execute;
      if (!done(loads[i]) || !done(users[i])) return;
      execute = execute_of(user);
      if (execute - load.last_lsu_request > worst) worst = execute - load.last_lsu_request;
      if (execute != load.last_lsu_request + 4)
        book.error($sformatf(
                   "pair %0d: FMA (load as source %0d) executes %0d cycles after the load's address cycle %0d, expected 4",
                   i, i % 3 + 1, execute - load.last_lsu_request, load.last_lsu_request));
      expect_cycle($sformatf("pair %0d: FMA select", i), first_grant(user),
                   load.last_lsu_request + 4 - FP_SELECT_TO_EX1);
    end
    env.figure("fp_load_hit_use_cycles", real'(worst), "cycles");
  endfunction
endclass

// FP LOAD MISS
// The missed value is the addend or a multiplicand of an FMA, which has a
// dependent FMA of its own. The FMA rides with the load, follows it closely
// or comes after its fill.
class rn_fp_miss_round;
  rn_instr loads[$];
  rn_instr first;
  rn_instr second;
  int latency;
  int placement;
  int role;  // 0 addend, 1 multiplicand, 2 both multiplicands from two misses
endclass

class rn_test_fp_load_miss_chain extends rn_test_fp;
  localparam int ROUNDS = 48;
  rn_fp_miss_round rounds[$];

  function new(rn_env env);
    super.new(env);
  endfunction

  function void miss_round(int index);
    rn_fp_miss_round entry = new();
    fp_fmt_e fmt = fp_fmt_e'($urandom_range(1));
    entry.latency = index % 4 == 0 ? 4 : (index % 4 == 1 ? $urandom_range(8, 5) : $urandom_range(40, 9));
    entry.placement = $urandom_range(3) == 0 ? $urandom_range(2, 1) : 0;
    entry.role = index % 3;
    fp_set(1, rn_fp_values::draw(fmt, FPV_UNIT));
    fp_set(2, rn_fp_values::draw(fmt, FPV_NORMAL), 30);
    wait_idle();
    entry.loads.push_back(fp_load(5, 3, fmt, OUTCOME_MISS, entry.latency, $urandom_range(1)));
    if (entry.role == 2)
      entry.loads.push_back(fp_load(6, 3, fmt, OUTCOME_MISS, $urandom_range(12, 4), $urandom_range(1)));
    if (entry.placement == 1) begin
      group_end();
      wait_cycles($urandom_range(6));
    end else if (entry.placement == 2) begin
      group_end();
      wait_cycles(entry.latency + 12);
    end
    case (entry.role)
      0: entry.first = fma(fmt, 7, 1, 2, 5);
      1: entry.first = fma(fmt, 7, 5, 1, 2);
      default: entry.first = fma(fmt, 7, 5, 6, 2);
    endcase
    entry.second = fma(fmt, 8, 1, 7, 2);
    group_end();
    wait_idle();
    rounds.push_back(entry);
  endfunction

  virtual task body();
    set_register(3, 64'h0000_0000_3000_0000 + 64'(8 * $urandom_range(4095)));
    wait_idle();
    for (int i = 0; i < ROUNDS; i++) miss_round(i);
  endtask

  virtual function void final_check();
    int worst = -1;
    foreach (rounds[i]) begin
      rn_fp_miss_round entry = rounds[i];
      string where = $sformatf("round %0d (latency %0d placement %0d role %0d)", i, entry.latency,
                               entry.placement, entry.role);
      rn_uop first;
      rn_uop second;
      int fill_at = -1;
      int address = -1;
      int expected;
      if (!all_done(entry.loads) || !done(entry.first) || !done(entry.second)) return;
      foreach (entry.loads[j]) begin
        rn_uop load = uop_of(entry.loads[j]);
        if (load.lsu_requests != 1)
          book.error($sformatf("%s: load %0d sent %0d requests", where, j, load.lsu_requests));
        if (load.fill_taken_cycle < 0) begin
          book.error($sformatf("%s: load %0d completed without a fill", where, j));
          return;
        end
        if (load.fill_taken_cycle > fill_at) fill_at = load.fill_taken_cycle;
        if (j == 0) address = load.last_lsu_request;
      end
      first  = uop_of(entry.first);
      second = uop_of(entry.second);

      // The fill data is at the port in Y + 2 and in R1 in Y + 3, where the
      // FMA executes
      expected = fill_at + 3 + FP_EX_STAGES;
      if (first.dispatch_cycle + 3 + FP_SLOT_OFS > expected)
        expected = first.dispatch_cycle + 3 + FP_SLOT_OFS;
      else if (execute_of(first) - (fill_at + 2) > worst) worst = execute_of(first) - (fill_at + 2);
      expect_cycle({where, ": first FMA completes"}, first.complete_cycle, expected);
      expected = first.complete_cycle + FP_EX_STAGES;
      if (second.dispatch_cycle + 3 + FP_SLOT_OFS > expected)
        expected = second.dispatch_cycle + 3 + FP_SLOT_OFS;
      expect_cycle({where, ": second FMA completes"}, second.complete_cycle, expected);

      // Selected on the load's speculative broadcast in A + 1, reverted by
      // the miss. The two names are cast to strings, because a choice
      // between literals of unequal length pads the shorter one with
      // zero bytes in some simulators, and the key would then not match.
      if (grant_count(first) >= 2 && first_grant(first) == address + 2)
        note_reached($sformatf("FMA with a missed %s reverted and reissued",
                               entry.role == 0 ? string'("addend") : string'("multiplicand")));
      if (grant_count(first) > 2)
        book.error($sformatf("%s: first FMA granted %0d times", where, grant_count(first)));
    end
    env.figure("fp_load_miss_use_cycles", real'(worst), "cycles");
    if (worst > 1)
      book.error($sformatf("an FMA executed %0d cycles after its fill data reached the port, the bound is 1",
                           worst));
    require(worst >= 0, "an FMA timed by its fill");
    require_reached("FMA with a missed addend reverted and reissued");
    require_reached("FMA with a missed multiplicand reverted and reissued");
  endfunction
endclass

// ERRORS ON FP OPERANDS
// Each case runs once clean and once with the error. Single-bit errors on
// each FMA source, on all three at once and on the integer source of a
// move, double-bit errors and a payload parity error in the FP partition.
class rn_test_fp_ecc extends rn_test_fp;
  int corrected;
  int uncorrected;
  int fp_corrected;
  int fp_uncorrected;
  int parity;

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    knobs.allow_mcheck = 1'b1;
    knobs.allow_irq = 1'b1;
  endfunction

  function void fresh_values(fp_fmt_e fmt);
    set_register(5, random_value());
    set_register(6, 64'h0000_0000_4000_0000 + 64'(64 * $urandom_range(4095)));
    for (int i = 1; i <= 3; i++)
      fp_set(i, rn_fp_values::draw(fmt, $urandom_range(1) ? FPV_UNIT : FPV_NORMAL));
    wait_idle();
  endfunction

  // kind 0 to 2 reads source kind + 1 of an FMA, 3 the integer source of a
  // move or conversion, 4 all three FMA sources
  function rn_instr reader(int kind, fp_fmt_e fmt);
    wait_idle();
    group_end();
    if (kind == 3)
      return fp($urandom_range(1) ? UOP_FMV_F_X : UOP_FCVT_F_L, fmt, 9, 5);
    return fma(fmt, 9, 1, 2, 3);
  endfunction

  task single_case(int kind);
    fp_fmt_e fmt = fp_fmt_e'($urandom_range(1));
    rn_instr clean;
    rn_instr dirty;
    string what = kind == 3 ? "integer source" : kind == 4 ? "all three sources"
                : $sformatf("source %0d", kind + 1);
    fresh_values(fmt);
    clean = reader(kind, fmt);
    dirty = reader(kind, fmt);
    if (kind == 4) for (int source = 1; source <= 3; source++) void'(flip_on(dirty, source, single_mask()));
    else void'(flip_on(dirty, kind == 3 ? 1 : kind + 1, single_mask()));
    group_end();
    settle();
    if (kind == 3) corrected++;
    else fp_corrected += kind == 4 ? 3 : 1;
    void'(delay_of(clean, dirty, {"FP op with a single-bit error on its ", what}, DELAY_BOUND, 1'b1,
                   DELAY_BOUND));
    if (grant_count(uop_of(dirty)) != 2 || uop_of(dirty).fp_grant_fixes[$] !== 1'b1)
      book.error($sformatf("FP op with an error on its %s: %0d grants, the last not on the corrected path",
                           what, grant_count(uop_of(dirty))));
    check_counts({"single-bit error on the ", what});
    // With several flipped sources the log names source 1
    check_log_fields(1, uop_of(dirty), kind == 3 ? uop_of(dirty).fields.src1_tag
                     : flips[kind == 4 ? flips.size() - 3 : flips.size() - 1].tag,
                     {"single-bit error on the ", what});
    note_reached(what);
  endtask

  task double_case(int source);
    fp_fmt_e fmt = fp_fmt_e'($urandom_range(1));
    rn_instr dirty;
    rn_flip flip;
    fresh_values(fmt);
    dirty = reader(source - 1, fmt);
    flip = flip_on(dirty, source, double_mask());
    group_end();
    settle();
    fp_uncorrected++;
    if (done(dirty) && !uop_of(dirty).mcheck)
      book.error($sformatf("FP op with a double-bit error on source %0d completes without a machine check",
                           source));
    check_counts($sformatf("double-bit error on source %0d", source));
    check_log_fields(2, uop_of(dirty), flip.tag, $sformatf("double-bit error on source %0d", source));
    // The register is written again before anything else reads it
    fp_set(source, rn_fp_values::draw(fmt, FPV_NORMAL));
    wait_idle();
    env.run_until_idle();
  endtask

  // The reader waits on a missed load while every FP payload entry takes a
  // flipped bit
  task parity_case();
    fp_fmt_e fmt = fp_fmt_e'($urandom_range(1));
    rn_instr load;
    rn_instr dirty;
    fresh_values(fmt);
    load = fp_load(4, 6, fmt, OUTCOME_MISS, 30);
    dirty = fma(fmt, 9, 1, 4, 2);
    group_end();
    void'(payload_flip_on(dirty, 8, PART_FP, PART_FP));
    settle();
    parity++;
    if (done(dirty) && !uop_of(dirty).mcheck)
      book.error("FP op with a payload parity error completes without a machine check");
    check_counts("payload parity error");
    check_log_fields(3, uop_of(dirty), '0, "payload parity error");
  endtask

  task check_counts(string what);
    apb_expect(CNT_CORR, corrected, what);
    apb_expect(CNT_UNCORR, uncorrected, what);
    apb_expect(CNT_FP_CORR, fp_corrected, what);
    apb_expect(CNT_FP_UNCORR, fp_uncorrected, what);
    apb_expect(CNT_PARITY, parity, what);
  endtask

  // The log names the FP port, the micro-op and the register with its file
  task check_log_fields(int kind, rn_uop uop, preg_t tag, string what);
    logic [APB_DATA_W-1:0] info;
    logic [APB_DATA_W-1:0] data;
    apb_read(LOG_INFO, info);
    apb_read(LOG_DATA, data);
    if (uop == null) return;
    if (info[31] !== 1'b1 || info[2:0] != 3'(kind) || int'(info[7:4]) != PART_FP
        || info[23:16] != 8'(uop.fields.rob_idx) || int'(info[12:8]) >= FP_ENTRIES)
      book.error($sformatf("%s: LOG_INFO %h, expected kind %0d, port %0d, ROB index %0d", what, info,
                           kind, PART_FP, uop.fields.rob_idx));
    if (kind == 3) begin
      if (data != '0) book.error($sformatf("%s: LOG_DATA %h for a parity error", what, data));
    end else if (data[7:0] != 8'(tag_idx(tag)) || data[16] != tag_is_fp(tag) || data[15:8] == '0)
      book.error($sformatf("%s: LOG_DATA %h, expected register %0d of the %s file", what, data,
                           tag_idx(tag), tag_is_fp(tag) ? "FP" : "integer"));
    apb_write(LOG_CLEAR, 32'd1);
  endtask

  virtual task body();
    for (int kind = 0; kind < 5; kind++) single_case(kind);
    for (int source = 1; source <= 3; source++) double_case(source);
    parity_case();
  endtask

  virtual function void final_check();
    require_flips_done();
    env.figure("fp_ecc_delay_cycles", real'(worst_delay), "cycles");
    foreach (mcheck_seen[i])
    if (i != CMP_FPU && mcheck_seen[i] > 0)
      book.error($sformatf("machine check on %s", rn_rob::channel_name(i)));
    require(mcheck_seen[CMP_FPU] == 4, $sformatf("four machine checks on the FP port (%0d)",
                                                 mcheck_seen[CMP_FPU]));
  endfunction
endclass

// WRITE SLOTS AND THE ISSUE BOUND
// A divide beside a stream of FMAs, some of them corrected, and short ops of
// one thread among FMAs of the other. Short ops take the FMA's latency, so
// none waits on a slot and each meets the issue bound.
class rn_test_fp_slots extends rn_test_fp;
  localparam int STREAM = 160;
  rn_instr divides[$];
  rn_instr stream[$];
  rn_instr short_ops[$];
  rn_instr others[$];

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    if (env.num_threads > 1) begin
      env.widen_flush = 1'b0;
      env.enable_thread(1);
    end
  endfunction

  function void values(int thread);
    use_thread(thread);
    for (int i = 1; i <= 3; i++) fp_set(i, rn_fp_values::draw(FMT_D, FPV_NORMAL));
    for (int i = 6; i <= 8; i++) fp_set(i, rn_fp_values::draw(FMT_D, FPV_NORMAL));
    fp_set(4, rn_fp_values::draw(FMT_S, FPV_NORMAL));
    fp_set(5, rn_fp_values::draw(FMT_S, FPV_NORMAL));
    wait_idle();
  endfunction

  // A divide or square root, then the stream with a corrected FMA now and
  // then. The corrected FMAs read f6 to f8 in turn, each flipped register
  // long scrubbed before it is flipped again.
  task divide_round(int index);
    fp_fmt_e fmt = fp_fmt_e'(index % 2);
    int low = fmt == FMT_D ? 1 : 4;
    rn_instr divide;
    use_thread(0);
    divide = fp(index % 3 == 2 ? UOP_FSQRT : UOP_FDIV, fmt, 9, low, low + 1);
    divides.push_back(divide);
    for (int i = 0; i < STREAM; i++) begin
      rn_instr item;
      if (i % 23 == 7) begin
        item = fma(FMT_D, 10 + i % 20, 6, 7, 8);
        void'(flip_on(item, 1 + i / 23 % 3, single_mask()));
      end else begin
        item = fma(FMT_D, 10 + i % 20, 1 + $urandom_range(2), 1 + $urandom_range(2),
                   1 + $urandom_range(2));
      end
      stream.push_back(item);
    end
    settle();
  endtask

  // Short ops of thread 0 among FMAs of thread 1, or of the same thread in
  // a one-thread build. The stream comes at about one FMA a cycle, so that
  // dispatch never waits for FP entries and an op is ready three cycles
  // after it is taken.
  task short_round();
    int stream_thread = env.num_threads > 1 ? 1 : 0;
    use_thread(stream_thread);
    for (int i = 0; i < STREAM; i++) begin
      others.push_back(fma(FMT_D, 10 + i % 10, 1 + $urandom_range(2), 1 + $urandom_range(2),
                           1 + $urandom_range(2)));
      if (i % 2 == 1) begin
        group_end();
        wait_cycles(1);
      end
    end
    use_thread(0);
    for (int i = 0; i < 12; i++) begin
      uop_e uop = i % 3 == 0 ? UOP_FEQ : i % 3 == 1 ? UOP_FMV_X_F : UOP_FSGNJX;
      if (stream_thread == 0)
        for (int j = 0; j < 10; j++) begin
          others.push_back(fma(FMT_D, 10 + j, 1 + $urandom_range(2), 1, 2));
          if (j % 2 == 1) begin
            group_end();
            wait_cycles(2);
          end
        end
      short_ops.push_back(fp(uop, FMT_D, uop == UOP_FSGNJX ? 21 : 6 + i % 4, 1 + i % 3, 2));
      group_end();
      if (stream_thread == 1) wait_cycles($urandom_range(12, 4));
    end
    use_thread(0);
    wait_idle();
    if (stream_thread == 1) begin
      use_thread(1);
      wait_idle();
    end
    settle();
  endtask

  virtual task body();
    values(0);
    if (env.num_threads > 1) values(1);
    use_thread(0);
    settle();
    for (int i = 0; i < 6; i++) divide_round(i);
    for (int i = 0; i < 3; i++) short_round();
  endtask

  // Select to completion of the divide and square-root unit
  static function int divide_bound(fp_fmt_e fmt);
    return fmt == FMT_D ? 32 : 18;
  endfunction

  // Older entries that were ready and not yet granted when the op became
  // ready, in dispatch order across both threads
  function int older_ready(rn_uop uop, int ready);
    int count = 0;
    foreach (stream[i]) count += waits_before(uop_of(stream[i]), uop, ready);
    foreach (others[i]) count += waits_before(uop_of(others[i]), uop, ready);
    foreach (short_ops[i]) count += waits_before(uop_of(short_ops[i]), uop, ready);
    return count;
  endfunction

  function bit waits_before(rn_uop other, rn_uop uop, int ready);
    if (other == null || other == uop || !other.dispatched) return 1'b0;
    if (other.dispatch_cycle > uop.dispatch_cycle) return 1'b0;
    if (other.dispatch_cycle == uop.dispatch_cycle && (other.thread != uop.thread || other.seq > uop.seq))
      return 1'b0;
    return other.dispatch_cycle + 3 <= ready && last_grant(other) >= ready;
  endfunction

  virtual function void final_check();
    int worst_divide = 0;
    int worst_wait = 0;
    require_flips_done();
    foreach (divides[i]) begin
      rn_uop divide = uop_of(divides[i]);
      int last = -1;
      if (!done(divides[i])) return;
      for (int j = i * STREAM; j < (i + 1) * STREAM; j++)
      if (done(stream[j]) && uop_of(stream[j]).complete_cycle > last)
        last = uop_of(stream[j]).complete_cycle;
      if (divide.complete_cycle > last)
        book.error($sformatf("%s completes in cycle %0d, after the whole FMA stream (%0d)",
                             divide.fields.uop.name(), divide.complete_cycle, last));
      if (divide.complete_cycle - first_grant(divide) > divide_bound(divide.fields.fmt))
        book.error($sformatf("%s.%s completes %0d cycles after its select, the bound is %0d",
                             divide.fields.uop.name(), divide.fields.fmt.name(),
                             divide.complete_cycle - first_grant(divide),
                             divide_bound(divide.fields.fmt)));
      if (divide.complete_cycle - first_grant(divide) > worst_divide)
        worst_divide = divide.complete_cycle - first_grant(divide);
    end
    // The corrected FMAs take their slot one cycle after a plain op, so the
    // case of the write-slot rule is a corrected grant right after another
    foreach (stream[i]) begin
      rn_uop uop = uop_of(stream[i]);
      if (uop == null) continue;
      foreach (uop.fp_grant_cycles[j])
      if (uop.fp_grant_fixes[j])
        note_reached("corrected FMA selected in the cycle after an FMA",
                     grant_thread.exists(uop.fp_grant_cycles[j] - 1));
    end
    foreach (short_ops[i]) begin
      rn_uop uop = uop_of(short_ops[i]);
      int ready;
      int bound;
      if (!done(short_ops[i])) return;
      ready = uop.dispatch_cycle + 3;
      bound = older_ready(uop, ready);
      if (first_grant(uop) - ready > worst_wait) worst_wait = first_grant(uop) - ready;
      if (first_grant(uop) - ready > bound)
        book.error($sformatf("%s of thread %0d granted %0d cycles after it was ready, with %0d older ready entries",
                             uop.fields.uop.name(), uop.thread, first_grant(uop) - ready, bound));
      note_reached("short op behind older FMAs", bound > 0);
      expect_cycle($sformatf("%s completion", uop.fields.uop.name()), uop.complete_cycle,
                   last_grant(uop) + FP_SLOT_OFS);
    end
    env.figure("fp_divide_under_fma_stream_cycles", real'(worst_divide), "cycles");
    env.figure("fp_short_op_select_wait_cycles", real'(worst_wait), "cycles");
    require_reached("short op behind older FMAs");
    require_reached("corrected FMA selected in the cycle after an FMA");
  endfunction
endclass

// KILL AND FLUSH
// Wrong-path FP ops behind a mispredicted branch at a range of distances, so
// that some are granted in the kill cycle, and one-thread flushes with FP
// ops of the flushed thread in every stage of the port and in the divider.
class rn_fp_kill_round;
  rn_instr branch_item;
  rn_instr victims[$];
  rn_instr after;
endclass

class rn_test_fp_kill_flush extends rn_test_fp;
  localparam int FLUSH_ROUNDS = 6;
  localparam int KEPT = 4;  // FMAs of the other thread in each flush round
  rn_fp_kill_round kill_rounds[$];
  rn_instr flushed_stream[$];
  rn_instr kept_stream[$];
  int kill_cycles[int];  // kill cycles seen
  int flush_cycles[$];
  bit flush_armed;
  int flush_round;
  int flush_thread_grants[$];  // last cycles with a grant of the flushed thread
  int flushed_divide_seq = -1;

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    if (env.num_threads > 1) begin
      env.widen_flush = 1'b0;
      env.enable_thread(1);
    end
  endfunction

  task kill_round(int chain, int gap);
    rn_fp_kill_round entry = new();
    rn_instr root;
    root = op_imm(UOP_ADD, 7, 1, 32'd1);
    for (int i = 0; i < chain; i++) void'(op_imm(UOP_XOR, 7, 7, 32'(i + 3)));
    entry.branch_item = branch(UOP_BEQ, 7, 7, 1'b1);
    group_end();
    void'(shadow(add(rn_instr::marker(ITEM_WAIT_CYCLES, gap))));
    for (int i = 0; i < 2; i++) entry.victims.push_back(shadow(fma(FMT_D, 12 + i, 1, 2, 3)));
    entry.victims.push_back(shadow(fp(UOP_FLT, FMT_D, 8, 1, 2)));
    group_end();
    wait_branches();
    entry.after = fma(FMT_D, 14, 1, 2, 3);
    group_end();
    wait_idle();
    kill_rounds.push_back(entry);
  endtask

  virtual function void cycle_hook(int cycle);
    super.cycle_hook(cycle);
    if (env.sample_kill != '0) kill_cycles[cycle] = 1;
    if (!flush_armed) return;

    // Thread 0 granted in each of the last cycles fills every FP stage from
    // select to R1
    if (grant_thread.exists(cycle) && grant_thread[cycle] == 0) flush_thread_grants.push_back(cycle);
    while (flush_thread_grants.size() > 0 && flush_thread_grants[0] < cycle - FP_SLOT_OFS)
      void'(flush_thread_grants.pop_front());
    if (flush_thread_grants.size() == FP_SLOT_OFS + 1 && divide_busy(0)) begin
      env.request_flush(thread_set_t'(1));
      flush_cycles.push_back(cycle + 1);
      flush_armed = 1'b0;
      note_reached("flush with FP ops of the thread in every stage and in the divider");
    end
  endfunction

  // A divide of the thread granted and not yet completed
  function bit divide_busy(int thread);
    foreach (flushed_stream[i]) begin
      rn_uop uop = uop_of(flushed_stream[i]);
      if (uop != null && uop.thread == thread && uop_is_fp_long(uop.fields.uop) && grant_count(uop) > 0
          && !uop.completed && !uop.dead())
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // The other thread's FMAs wait in their entries on a long miss while the
  // flushed thread fills the port, and run after the flush
  task flush_round_run();
    int other = env.num_threads > 1 ? 1 : -1;
    if (other > 0) begin
      use_thread(other);
      void'(fp_load(4, 5, FMT_D, OUTCOME_MISS, 80));
      for (int i = 0; i < KEPT; i++) kept_stream.push_back(fma(FMT_D, 10 + i, i == 0 ? 4 : 9 + i, 2, 3));
      group_end();
    end
    use_thread(0);
    flushed_stream.push_back(fp(UOP_FDIV, FMT_D, 9, 1, 2));
    for (int i = 0; i < 50; i++) flushed_stream.push_back(fma(FMT_D, 10 + i % 10, 1, 2, 3));
    use_thread(0);
    flush_armed = 1'b1;
    flush_thread_grants.delete();
    for (int i = 0; i < 400 && flush_armed && !env.stopped(); i++) env.step();
    flush_armed = 1'b0;
    env.run_until_idle();
  endtask

  virtual task body();
    set_register(1, 64'd5);
    for (int i = 1; i <= 3; i++) fp_set(i, rn_fp_values::draw(FMT_D, FPV_NORMAL));
    wait_idle();
    if (env.num_threads > 1) begin
      use_thread(1);
      set_register(5, 64'h0000_0000_5000_0000 + 64'(8 * $urandom_range(4095)));
      for (int i = 1; i <= 3; i++) fp_set(i, rn_fp_values::draw(FMT_D, FPV_NORMAL));
      wait_idle();
      use_thread(0);
    end
    for (int chain = 0; chain < 3; chain++)
      for (int gap = 0; gap < 7; gap++) kill_round(chain, gap);
    env.run_until_idle();
    for (int i = 0; i < FLUSH_ROUNDS; i++) flush_round_run();
  endtask

  virtual function void final_check();
    foreach (kill_rounds[i]) begin
      rn_fp_kill_round entry = kill_rounds[i];
      rn_uop owner = uop_of(entry.branch_item);
      int kill = owner != null && owner.resolved ? owner.resolve_cycle : -1;
      if (!done(entry.branch_item) || !done(entry.after)) return;
      foreach (entry.victims[j]) begin
        rn_uop victim = uop_of(entry.victims[j]);
        if (victim == null || !victim.killed) continue;
        note_reached("FP op granted in its kill cycle", grant_count(victim) > 0 && last_grant(victim) == kill);
      end
      expect_cycle($sformatf("kill round %0d: FMA after the kill", i), uop_of(entry.after).complete_cycle,
                   last_grant(uop_of(entry.after)) + FP_SLOT_OFS);
    end
    foreach (kept_stream[i]) begin
      rn_uop uop = uop_of(kept_stream[i]);
      // Only the direct reader of the missed load reissues, once
      int allowed = i % KEPT == 0 ? 2 : 1;
      if (!done(kept_stream[i])) return;
      if (grant_count(uop) > allowed)
        book.error($sformatf("thread %0d FMA %0d granted %0d times beside the other thread's flush",
                             uop.thread, i, grant_count(uop)));
      expect_cycle($sformatf("thread %0d FMA %0d completion", uop.thread, i), uop.complete_cycle,
                   last_grant(uop) + FP_SLOT_OFS);
    end
    env.figure("fp_flushes_with_full_port", real'(flush_cycles.size()), "flushes");
    require_reached("FP op granted in its kill cycle");
    require_reached("flush with FP ops of the thread in every stage and in the divider");
  endfunction
endclass

function automatic rn_test create_fp_test(string name, rn_env env);
  case (name)
    "fp_fma_chain": begin
      rn_test_fp_fma_chain test = new(env);
      return test;
    end
    "fp_throughput": begin
      rn_test_fp_throughput test = new(env);
      return test;
    end
    "fp_three_wake": begin
      rn_test_fp_three_wake test = new(env);
      return test;
    end
    "fp_load_hit_use": begin
      rn_test_fp_load_hit_use test = new(env);
      return test;
    end
    "fp_load_miss_chain": begin
      rn_test_fp_load_miss_chain test = new(env);
      return test;
    end
    "fp_ecc": begin
      rn_test_fp_ecc test = new(env);
      return test;
    end
    "fp_slots": begin
      rn_test_fp_slots test = new(env);
      return test;
    end
    "fp_kill_flush": begin
      rn_test_fp_kill_flush test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
