// TWO-THREAD TESTS
class rn_smt_test extends rn_test;
  localparam logic [APB_ADDR_W-1:0] CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] CNT_CORR = 12'h00C;
  localparam int RESERVE_LSB = 8;  // CTRL.RESERVE
  localparam int APB_LIMIT = 64;

  int takes[$];  // cycles in which a group of either thread was taken
  int thread_takes[2][$];
  rn_uop history[$];  // every micro-op taken, in take order

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    if (!knobs.randomize() with {
          retire_width == 8;
          rob_size == 256;
          mispredict_pct == 0;
          flush_per_10k == 0;
        })
      book.fatal("knobs do not randomize");
    start_threads();
  endfunction

  // A test of two threads cannot run in a build of one
  function bit start_threads();
    if (env.num_threads < 2) begin
      book.fatal("this test needs two hardware threads");
      return 1'b0;
    end
    env.widen_flush = 1'b0;
    env.enable_thread(1);
    env.interleave.reseed($urandom());
    return 1'b1;
  endfunction

  virtual function void cycle_hook(int cycle);
    note_takes(cycle);
    note_waits();
  endfunction

  // A group that waits for credit may step aside for the other thread's
  // group, so take order is age order across threads only while no group
  // waits. A ready bit low outside reset and the flush cycles shows a wait.
  int wait_cycles_seen;

  function void note_waits();
    if (env.num_threads < 2 || env.in_reset || env.first_ready_cycle < 0) return;
    if (env.flush_now != '0 || env.flush_last != '0) return;
    if (env.sample_ready != 2'b11) wait_cycles_seen++;
  endfunction

  function void note_takes(int cycle);
    int thread = -1;
    foreach (book.window[i])
    if (book.window[i].dispatched && book.window[i].dispatch_cycle == cycle) begin
      history.push_back(book.window[i]);
      thread = book.window[i].thread;
    end
    if (thread < 0) return;
    takes.push_back(cycle);
    thread_takes[thread].push_back(cycle);
  endfunction

  function void taken_since(int from_seq, ref rn_uop uops[$]);
    foreach (history[i]) if (history[i].seq >= from_seq) uops.push_back(history[i]);
  endfunction

  // PROGRAM HELPERS
  function void both_idle();
    for (int thread = 0; thread < 2; thread++) begin
      use_thread(thread);
      wait_idle();
    end
    use_thread(0);
  endfunction

  function void both_registers(int rd, xdata_t value);
    for (int thread = 0; thread < 2; thread++) begin
      use_thread(thread);
      set_register(rd, value);
    end
    use_thread(0);
  endfunction

  function rn_instr load_miss(int rd, int base, int latency, int imm = 0);
    rn_instr item = op_imm(UOP_LD, rd, base, 32'(imm));
    item.outcome = OUTCOME_MISS;
    item.fill_latency = latency;
    return item;
  endfunction

  function rn_instr load_hit(int rd, int base, int imm = 0);
    rn_instr item = op_imm(UOP_LD, rd, base, 32'(imm));
    item.outcome = OUTCOME_HIT;
    return item;
  endfunction

  // APB
  task apb_access(bit write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata,
                  output rn_apb_access access);
    access = new();
    access.write = write;
    access.addr = addr;
    access.wdata = wdata;
    env.apb_queue.push_back(access);
    for (int i = 0; i < APB_LIMIT && !access.done && !env.stopped(); i++) env.step();
    if (!access.done) book.error($sformatf("APB access to %h never completed", addr));
    else if (access.slverr) book.error($sformatf("APB access to %h answered with pslverr", addr));
  endtask

  task write_reserve(int reserve, output int done_cycle);
    rn_apb_access access;
    apb_access(1'b1, CTRL, APB_DATA_W'(reserve) << RESERVE_LSB, access);
    done_cycle = access.done_cycle;
    apb_access(1'b0, CTRL, '0, access);
    if (access.done && access.rdata[RESERVE_LSB+:RESERVE_W] != RESERVE_W'(reserve))
      book.error($sformatf("CTRL.RESERVE reads %0d after a write of %0d",
                           access.rdata[RESERVE_LSB+:RESERVE_W], reserve));
  endtask

  task read_register(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    rn_apb_access access;
    apb_access(1'b0, addr, '0, access);
    data = access.rdata;
  endtask

  // Effective reserve of a partition, from the register map
  static function int reserve_of(int reserve, int part);
    int effective = reserve;
    if (part_entries(part) / 2 < effective) effective = part_entries(part) / 2;
    if (part_entries(part) - DISPATCH_WIDTH < effective) effective = part_entries(part) - DISPATCH_WIDTH;
    return effective;
  endfunction

  // SEEN AT THE PORTS
  // The partition of a micro-op follows from the port it left on
  static function int part_of(rn_uop uop);
    if (uop.is_load() || uop.is_sta()) return uop.lsu_requests > 0 ? PART_AGU0 + uop.lsu_port : -1;
    if (uop.op_class == CLASS_MDU) return PART_MDU;
    if (uop.is_std()) return PART_STD;
    if (!uop.completed) return -1;
    return uop.complete_channel;
  endfunction

  // Select cycle of the last grant, where a port event fixes it
  static function int select_of(rn_uop uop);
    if (uop.is_load() || uop.is_sta()) return uop.lsu_requests > 0 ? uop.last_lsu_request - 2 : -1;
    if (uop.is_std()) return uop.std_count > 0 ? uop.std_cycle - 2 : -1;
    if (!uop.completed || uop.mcheck) return -1;
    if (uop.is_pc_op()) return uop.last_pc_request;
    if (uop_is_mul(uop.fields.uop)) return uop.complete_cycle - 6;
    if (uop.op_class == CLASS_ALU) return uop.complete_cycle - 3;
    return -1;
  endfunction

  // First cycle in which a micro-op may be granted. Every consumer first
  // executes in its producer's R1, which is the completion cycle.
  static function int ready_of(rn_uop uop);
    int ready = uop.dispatch_cycle + 3;
    foreach (uop.producers[i]) begin
      rn_uop producer = uop.producers[i];
      if (producer == null) continue;
      if (!producer.completed) return -1;
      if (producer.complete_cycle - 2 > ready) ready = producer.complete_cycle - 2;
    end
    return ready;
  endfunction

  // Older by the order of entry where the ports prove it: the same thread,
  // or an entry certainly written before the other group could be
  function bit surely_older(rn_uop first, rn_uop second);
    int entry;
    if (first.thread == second.thread) return older(first, second);
    entry = entered_by(first);
    return entry >= 0 && entry <= second.dispatch_cycle + 2;
  endfunction

  static function bit older(rn_uop first, rn_uop second);
    return first.dispatch_cycle < second.dispatch_cycle
        || (first.dispatch_cycle == second.dispatch_cycle && first.seq < second.seq);
  endfunction

  // The cycle from which an entry certainly holds its micro-op. Groups of
  // one thread keep their order, and each thread has one holding register,
  // so a group is past the first dispatch stage and the park register once
  // two later groups of its thread were taken.
  function int entered_by(rn_uop uop);
    int low = 0;
    int high = thread_takes[uop.thread].size();
    while (low < high) begin
      int middle = (low + high) / 2;
      if (thread_takes[uop.thread][middle] > uop.dispatch_cycle) high = middle;
      else low = middle + 1;
    end
    return low + 1 < thread_takes[uop.thread].size() ? thread_takes[uop.thread][low+1] + 3 : -1;
  endfunction

  // The last cycle in which an entry certainly still holds its micro-op
  static function int held_until(rn_uop uop, int now);
    int last = uop.completed ? uop.complete_cycle - 1 : now;
    if (uop.is_load() && uop.lsu_requests > 0 && uop.fill_taken_cycle >= 0
        && uop.last_lsu_request + 2 < last)
      last = uop.last_lsu_request + 2;
    return last;
  endfunction

  // ISSUE ORDER
  // Every cycle in which a checked micro-op waits ready must grant an older
  // micro-op of its partition. Returns the number of micro-ops checked.
  function int check_issue_order(rn_uop checked[$], rn_uop all[$], string what, ref int worst_wait,
                                 ref int waited_on_other);
    rn_uop grant[int][int];
    int count = 0;
    foreach (all[i]) begin
      int part = part_of(all[i]);
      int select = select_of(all[i]);
      if (part < 0 || select < 0) continue;
      if (grant.exists(part) && grant[part].exists(select)) begin
        book.error($sformatf("%s: two grants of partition %0d in cycle %0d: %s and %s", what, part,
                             select, grant[part][select].describe(), all[i].describe()));
        continue;
      end
      grant[part][select] = all[i];
    end
    foreach (checked[i]) begin
      rn_uop uop = checked[i];
      int part = part_of(uop);
      int select = select_of(uop);
      int ready = ready_of(uop);
      int older_ready = 0;
      bit other = 1'b0;
      if (part < 0 || select < 0 || ready < 0) begin
        book.error($sformatf("%s: %s left no select at the ports", what, uop.describe()));
        continue;
      end
      count++;
      if (select < ready) begin
        book.error($sformatf("%s: %s granted in cycle %0d, before its operands (%0d)", what,
                             uop.describe(), select, ready));
        continue;
      end
      if (select - ready > worst_wait) worst_wait = select - ready;
      for (int cycle = ready; cycle < select; cycle++) begin
        rn_uop winner = grant.exists(part) && grant[part].exists(cycle) ? grant[part][cycle] : null;
        if (winner == null) begin
          book.error($sformatf("%s: thread %0d %s ready in cycle %0d, partition %0d grants nothing in %0d",
                               what, uop.thread, uop.describe(), ready, part, cycle));
          break;
        end
        if (!older(winner, uop)) begin
          book.error($sformatf("%s: thread %0d %s ready in cycle %0d, passed in %0d by younger thread %0d %s",
                               what, uop.thread, uop.describe(), ready, cycle, winner.thread,
                               winner.describe()));
          break;
        end
        if (winner.thread != uop.thread) other = 1'b1;
      end
      // Issue bound
      foreach (all[j]) begin
        int other_select = select_of(all[j]);
        int other_ready = ready_of(all[j]);
        if (all[j] == uop || part_of(all[j]) != part || other_select < 0 || other_ready < 0) continue;
        if (older(all[j], uop) && other_ready < select && other_select >= ready) older_ready++;
      end
      if (select - ready > older_ready)
        book.error($sformatf("%s: %s waits %0d cycles with %0d older ready micro-ops", what,
                             uop.describe(), select - ready, older_ready));
      if (other) waited_on_other++;
    end
    return count;
  endfunction

  function void collect(rn_instr items[$], ref rn_uop uops[$]);
    foreach (items[i]) foreach (items[i].uops[j]) uops.push_back(items[i].uops[j]);
  endfunction

endclass

// FAIR SELECT
// Both threads park consumers of a missed load in one partition class, and
// both fills land close together, so the consumers of both threads become
// ready in the same cycle or one apart.
class rn_test_smt_fair_select extends rn_smt_test;
  localparam uop_e ALU_IMM_OPS[4] = '{UOP_ADD, UOP_XOR, UOP_OR, UOP_AND};
  int checked_total;
  int waited_total;
  int other_total;
  int worst_wait;

  function new(rn_env env);
    super.new(env);
  endfunction

  function rn_instr consumer(op_class_e kind, int index);
    int rd = 6 + index % 20;
    case (kind)
      CLASS_ALU:
      return op_imm(ALU_IMM_OPS[$urandom_range(3)], rd, 5, 32'($urandom_range(4095)));
      CLASS_MDU: return op(UOP_MUL, rd, 5, 2);
      CLASS_AGU: return store(UOP_SD, 5, 2, 32'(8 * index));
      default:   return store(UOP_SD, 1, 5, 32'(8 * index));
    endcase
  endfunction

  function int per_thread(op_class_e kind);
    case (kind)
      CLASS_ALU: return NUM_ALU * ALU_ENTRIES / 4;
      CLASS_MDU: return MDU_ENTRIES / 2 - 1;
      CLASS_AGU: return STD_ENTRIES / 2 - 1;
      default:   return STD_ENTRIES / 2 - 1;
    endcase
  endfunction

  task round(op_class_e kind);
    rn_instr items[2][$];
    rn_instr loads[2];
    rn_uop all[$];
    rn_uop checked[$];
    int first_seq = book.next_seq;
    int waits_before = wait_cycles_seen;
    int waited = 0;
    int count = $urandom_range(per_thread(kind), per_thread(kind) * 3 / 4);
    int fill = $urandom_range(90, 40);
    int skew = $urandom_range(1);
    int first = $urandom_range(1);

    // Rename takes the two loads back to back ahead of every consumer, and
    // the first load fills later by the skew. Left to the random choice of
    // thread, one thread's consumers could all go in between the loads and
    // be granted before the other thread's become ready.
    env.run_until_idle();
    if (book.stop) return;
    env.interleave.order = '{first, 1 - first};
    for (int thread = 0; thread < 2; thread++) begin
      use_thread(thread);
      loads[thread] = load_miss(5, 1, fill + (thread == first ? skew : 0), 64 * thread);
      loads[thread].fill_other = thread;
      group_end();
      for (int i = 0; i < count; i++) items[thread].push_back(consumer(kind, i));
      wait_idle();
    end
    use_thread(0);
    env.run_until_idle();
    if (book.stop) return;
    if (env.interleave.order.size() > 0) begin
      book.error($sformatf("%s round: rename never took the loads in the order given",
                           kind.name()));
      return;
    end

    taken_since(first_seq, all);
    // Every round stays within the partitions, so no group waits and the
    // take order is the age order of both threads.
    if (wait_cycles_seen != waits_before) begin
      book.error($sformatf("%s round: a group waited %0d cycles for dispatch, so the age order is not known",
                           kind.name(), wait_cycles_seen - waits_before));
      return;
    end

    // Only consumers parked well before the fill have a ready cycle set by it
    for (int thread = 0; thread < 2; thread++) begin
      rn_uop consumers[$];
      collect(items[thread], consumers);
      foreach (consumers[i]) begin
        rn_uop uop = consumers[i];
        if (uop.producers[0] == loads[thread].first() || uop.producers[1] == loads[thread].first())
          if (uop.dispatch_cycle + 8 < ready_of(uop)) checked.push_back(uop);
      end
    end
    checked_total += check_issue_order(checked, all, $sformatf("%s round", kind.name()), worst_wait,
                                       waited);
    other_total += waited;
    require(waited > 0, $sformatf("%s round: a consumer waited on a grant of the other thread",
                                  kind.name()));
  endtask

  virtual task run();
    env.start($urandom_range(8, 3));
    if (book.stop) return;
    both_registers(1, 64'h0000_0000_1000_0000);
    both_registers(2, random_value());
    for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
      round(CLASS_ALU);
      round(CLASS_MDU);
      round(CLASS_AGU);
      round(CLASS_STD);
      if (book.stop) return;
    end
    env.figure("smt_fair_select_checked_ops", real'(checked_total), "ops");
    env.figure("smt_fair_select_worst_wait_cycles", real'(worst_wait), "cycles");
    env.figure("smt_fair_select_waits_on_other_thread", real'(other_total), "ops");
    require(checked_total > 0, "consumers of both threads checked");
  endtask
endclass

// CORRECTED OP AMONG THE OTHER THREAD
class rn_test_smt_corr_bound extends rn_smt_test;
  localparam int OTHER_OPS = 12;
  rn_instr victim;
  int flip_source = -1;  // -1 for the clean run
  logic [WORD_W-1:0] flip_mask;
  int worst_delay = -1;
  int passed_total;

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    env.robs[1].corrected_ops = 1'b1;
  endfunction

  virtual function void cycle_hook(int cycle);
    rn_uop uop;
    super.cycle_hook(cycle);
    if (victim == null || flip_source < 0) return;
    uop = victim.first();
    if (uop == null || !uop.dispatched || uop.dispatch_cycle != cycle) return;
    env.backdoor.flip_prf_bits(flip_source == 0 ? uop.fields.src1_tag : uop.fields.src2_tag,
                               flip_mask);
    flip_source = -1;
  endfunction

  // Thread 1 sends the victim into an idle cluster, so it is the oldest op of
  // its partition and is granted three cycles after dispatch. Thread 0 then
  // fills the same partition class with younger ready work.
  task round(op_class_e kind, int source);
    rn_instr other[$];
    rn_uop all[$];
    int first_seq = book.next_seq;
    int clean;
    int expected;
    int reissue;
    int count;
    int passed = 0;
    string what = $sformatf("%s victim, %s", kind.name(),
                            source < 0 ? "clean" : $sformatf("flip on source %0d", source + 1));

    // Loaded sources leave no ALU partition to follow, so the ALU ops of
    // both threads spread over every partition.
    for (int thread = 0; thread < 2; thread++) begin
      use_thread(thread);
      void'(load_hit(3, 1, 16 * $urandom_range(255)));
      void'(load_hit(4, 1, 16 * $urandom_range(255) + 8));
      wait_idle();
    end
    env.run_until_idle();
    use_thread(1);
    victim = kind == CLASS_MDU ? op(UOP_MUL, 7, 3, 4) : op(UOP_XOR, 7, 3, 4);
    group_end();
    wait_idle();
    use_thread(0);
    wait_cycles(1);
    count = $urandom_range(OTHER_OPS, OTHER_OPS - 4);
    for (int i = 0; i < (kind == CLASS_MDU ? count : 3 * count); i++)
      other.push_back(kind == CLASS_MDU ? op(UOP_MUL, 8 + i, 3, 4)
                                        : op_imm(UOP_ADD, 8 + i % 20, 3, 32'(i)));
    wait_idle();
    flip_source = source;
    flip_mask = rn_test_ecc_base::single_mask();
    env.run_until_idle();
    if (book.stop || !done(victim)) return;

    clean = kind == CLASS_MDU ? 9 : 6;
    expected = victim.first().dispatch_cycle + clean + (source < 0 ? 0 : 5);
    if (victim.first().complete_cycle != expected)
      book.error($sformatf("%s: completes %0d cycles after dispatch, expected %0d", what,
                           victim.first().complete_cycle - victim.first().dispatch_cycle,
                           expected - victim.first().dispatch_cycle));
    if (source < 0) return;
    if (victim.first().complete_cycle - victim.first().dispatch_cycle - clean > worst_delay)
      worst_delay = victim.first().complete_cycle - victim.first().dispatch_cycle - clean;

    // Younger ready ops of thread 0 in the victim's partition at its reissue
    reissue = victim.first().complete_cycle - (kind == CLASS_MDU ? 7 : 4);
    collect(other, all);
    foreach (all[i]) begin
      int ready = ready_of(all[i]);
      int select = select_of(all[i]);
      if (part_of(all[i]) == part_of(victim.first()) && ready >= 0 && ready <= reissue
          && select > reissue)
        passed++;
    end
    passed_total += passed;
    require(passed >= 2, $sformatf("%s: younger ready ops of the other thread at the reissue",
                                   what));
  endtask

  virtual task run();
    env.start($urandom_range(8, 3));
    if (book.stop) return;
    both_registers(1, 64'h0000_0000_1800_0000);
    for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
      round(CLASS_MDU, -1);
      round(CLASS_MDU, 0);
      round(CLASS_MDU, 1);
      round(CLASS_ALU, -1);
      round(CLASS_ALU, 0);
      round(CLASS_ALU, 1);
      if (book.stop) return;
    end
    env.run_until_idle();
    if (worst_delay >= 0) env.figure("smt_corr_delay_cycles", real'(worst_delay), "cycles");
    env.figure("smt_corr_younger_other_thread_ops", real'(passed_total), "ops");
  endtask
endclass

// DIVIDES OF BOTH THREADS
class rn_test_smt_div_bound extends rn_smt_test;
  // A divider that finishes in t claims t + 3 at best and t + 8 at worst
  localparam int SLOT_WAIT = 5;
  localparam int GROUPS = 4;
  localparam int MUL_GROUPS = 6;
  localparam int CHAIN = 15;  // ALU ops ahead of the divide of a slot round
  localparam int STREAM_GROUPS = 8;
  localparam int SLOT_ROUNDS = 8;
  int slot_rounds;
  int slot_waits;
  int longest_slot_wait;
  int single_latency;
  int pair_gap;
  int worst_excess = -1000;

  function new(rn_env env);
    super.new(env);
  endfunction

  task measure();
    rn_instr first;
    rn_instr second;
    both_idle();
    env.run_until_idle();
    first = op(UOP_DIVU, 10, 3, 4);
    group_end();
    wait_idle();
    env.run_until_idle();
    if (!done(first)) return;
    single_latency = first.first().complete_cycle - first.first().dispatch_cycle;

    both_idle();
    first = op(UOP_DIVU, 10, 3, 4);
    second = op(UOP_DIVU, 11, 3, 4);
    group_end();
    wait_idle();
    env.run_until_idle();
    if (!done(first) || !done(second)) return;
    pair_gap = second.first().complete_cycle - first.first().complete_cycle;
    env.figure("smt_div_single_cycles", real'(single_latency), "cycles");
    env.figure("smt_div_back_to_back_cycles", real'(pair_gap), "cycles");
  endtask

  task stream();
    rn_instr divides[$];
    rn_uop ordered[$];
    rn_uop multiplies[$];
    int other_thread_muls = 0;

    both_idle();
    for (int thread = 0; thread < 2; thread++) begin
      use_thread(thread);
      // Six groups of independent multiplies follow every divide, so the MDU
      // port selects a multiply in nearly every cycle and the divider finds
      // its nearest write slots taken.
      for (int group = 0; group < GROUPS; group++) begin
        divides.push_back(op(UOP_DIVU, 10 + group % 2, 3, 4));
        for (int i = 1; i < DISPATCH_WIDTH * MUL_GROUPS; i++) begin
          void'(op(UOP_MUL, 16 + i % 8, 5, 6));
          if (i % DISPATCH_WIDTH == DISPATCH_WIDTH - 1) group_end();
        end
      end
      wait_idle();
    end
    use_thread(0);
    env.run_until_idle();
    if (book.stop) return;
    foreach (divides[i]) if (!done(divides[i])) return;

    foreach (divides[i]) ordered.push_back(divides[i].first());
    ordered.sort() with (item.complete_cycle);
    foreach (history[i])
      if (uop_is_mul(history[i].fields.uop) && history[i].dispatch_cycle >= ordered[0].dispatch_cycle)
        multiplies.push_back(history[i]);

    for (int k = 0; k < ordered.size(); k++) begin
      rn_uop divide = ordered[k];
      int bound = divide.dispatch_cycle + single_latency;
      int entry = entered_by(divide);
      int window_start;
      int older_muls = 0;
      if (entry > divide.dispatch_cycle + 3) bound += entry - divide.dispatch_cycle - 3;
      if (k > 0) begin
        for (int j = 0; j < ordered.size(); j++)
          if (j != k && surely_older(ordered[j], divide)
              && ordered[j].complete_cycle > divide.complete_cycle)
            book.error($sformatf("thread %0d divide %s completes in %0d, before the older thread %0d divide %s (%0d)",
                                 divide.thread, divide.describe(), divide.complete_cycle,
                                 ordered[j].thread, ordered[j].describe(), ordered[j].complete_cycle));
        if (ordered[k-1].complete_cycle + pair_gap > bound)
          bound = ordered[k-1].complete_cycle + pair_gap;
      end
      window_start = k > 0 ? ordered[k-1].complete_cycle - 8 : divide.dispatch_cycle;
      foreach (multiplies[i]) begin
        int select = select_of(multiplies[i]);
        if (!surely_older(divide, multiplies[i]) && select >= window_start
            && select <= divide.complete_cycle - single_latency + 3)
          older_muls++;
        if (multiplies[i].thread != divide.thread && select >= window_start
            && select < divide.complete_cycle)
          other_thread_muls++;
      end
      bound += SLOT_WAIT + older_muls;
      if (divide.complete_cycle - bound > worst_excess) worst_excess = divide.complete_cycle - bound;
      if (divide.complete_cycle > bound)
        book.error($sformatf("thread %0d divide %s completes in %0d, bound %0d (%0d older multiplies)",
                             divide.thread, divide.describe(), divide.complete_cycle, bound,
                             older_muls));
    end
    require(other_thread_muls > 0, "multiplies of the other thread while a divide waits");
  endtask

  // DIVIDE WAITING FOR ITS WRITE SLOT
  // A short divide of one thread becomes ready at the end of a chain of its
  // own, while the other thread keeps the MDU port busy with younger
  // multiplies. Those reserve the slots right after the divide's select, so
  // the slot in which the divide would finish alone is often taken.
  function rn_instr slot_program(int thread, ref rn_instr multiplies[$], input bit with_multiplies);
    rn_instr divide;
    both_idle();
    use_thread(thread);
    void'(op_imm(UOP_ADD, 21, 20, 32'd0));
    for (int i = 1; i < CHAIN; i++) void'(op_imm(UOP_ADD, 21, 21, 32'd0));
    divide = op(UOP_DIVU, 22, 21, 23);
    group_end();
    wait_idle();
    if (with_multiplies) begin
      use_thread(1 - thread);
      // The wait keeps every multiply younger than the divide
      wait_cycles(CHAIN / DISPATCH_WIDTH + 2);
      for (int i = 0; i < DISPATCH_WIDTH * STREAM_GROUPS; i++) begin
        multiplies.push_back(op(UOP_MUL, 16 + i % 8, 5, 6));
        if (i % DISPATCH_WIDTH == DISPATCH_WIDTH - 1) group_end();
      end
      wait_idle();
    end
    use_thread(0);
    return divide;
  endfunction

  task slot_round(int thread, int bits);
    rn_instr alone;
    rn_instr divide;
    rn_instr items[$];
    rn_uop multiplies[$];
    rn_uop uop;
    int mdu_write[int];  // cycle of each multiply completion on the MDU channel, by thread
    int latency;
    int ready;
    int natural;
    int empty_slots = 0;
    string what;
    xdata_t dividend = random_value() & ((xdata_t'(1) << bits) - 1);

    if (bits > 0) dividend[bits-1] = 1'b1;
    both_idle();
    use_thread(thread);
    set_register(20, dividend);
    use_thread(0);
    env.run_until_idle();

    // Latency from select with the MDU port to itself
    alone = slot_program(thread, items, 1'b0);
    env.run_until_idle();
    if (env.stopped() || !done(alone)) return;
    latency = alone.first().complete_cycle - ready_of(alone.first());

    divide = slot_program(thread, items, 1'b1);
    env.run_until_idle();
    if (env.stopped() || !done(divide)) return;
    uop = divide.first();
    what = $sformatf("thread %0d divide of a %0d-bit dividend", thread, bits);
    collect(items, multiplies);
    foreach (multiplies[i]) begin
      if (!multiplies[i].completed) return;
      // The divide's group enters an empty cluster, so it cannot wait, and
      // every group taken after it is younger.
      if (multiplies[i].dispatch_cycle <= uop.dispatch_cycle) begin
        book.note($sformatf("%s: a multiply of the other thread entered first, round not counted",
                            what));
        return;
      end
      mdu_write[multiplies[i].complete_cycle] = multiplies[i].thread;
    end
    ready = ready_of(uop);
    natural = ready + latency;
    slot_rounds++;

    // Issue bound. The divide is the oldest MDU op and the divider is idle.
    foreach (multiplies[i])
      if (select_of(multiplies[i]) == ready)
        book.error($sformatf("%s: ready in cycle %0d, a younger multiply %s is granted then", what,
                             ready, multiplies[i].describe()));

    // Completion bound. The divider may pass over only the two slots that a
    // multiply selected in its claim cycle may be taking.
    if (uop.complete_cycle < natural || uop.complete_cycle > natural + SLOT_WAIT)
      book.error($sformatf("%s: completes in %0d, %0d cycles after its slot alone (%0d), limit %0d",
                           what, uop.complete_cycle, uop.complete_cycle - natural, natural,
                           SLOT_WAIT));
    for (int cycle = natural; cycle < uop.complete_cycle; cycle++)
      if (!mdu_write.exists(cycle)) empty_slots++;
    if (empty_slots > 2)
      book.error($sformatf("%s: completes in %0d and passes %0d free slots from %0d", what,
                           uop.complete_cycle, empty_slots, natural));

    book.note($sformatf("%s: %0d cycles from select alone, completes %0d cycles after that",
                        what, latency, uop.complete_cycle - natural));
    if (uop.complete_cycle > natural && mdu_write.exists(natural) && mdu_write[natural] != thread)
    begin
      slot_waits++;
      if (uop.complete_cycle - natural > longest_slot_wait)
        longest_slot_wait = uop.complete_cycle - natural;
    end
  endtask

  virtual task run();
    env.start($urandom_range(8, 3));
    if (book.stop) return;
    both_registers(3, 64'hf000_0000_0000_0000 | random_value());
    both_registers(4, 64'($urandom_range(1000, 3)));
    both_registers(5, random_value());
    both_registers(6, random_value());
    both_registers(23, 64'($urandom_range(7, 2)));
    measure();
    for (int repeat_index = 0; repeat_index < 3 && !book.stop; repeat_index++) stream();
    // Every other round takes a dividend of at most five bits, which the
    // divider finishes soon enough after select for a multiply to hold the slot
    for (int round_index = 0; round_index < SLOT_ROUNDS && !env.stopped(); round_index++)
      slot_round($urandom_range(1), round_index % 2 == 0 ? $urandom_range(5) : $urandom_range(12, 6));
    env.figure("smt_div_margin_to_bound_cycles", real'(-worst_excess), "cycles");
    env.figure("smt_div_slot_waits", real'(slot_waits), "divides");
    env.figure("smt_div_longest_slot_wait_cycles", real'(longest_slot_wait), "cycles");
    require(slot_rounds > 0, "a divide older than every multiply of the other thread");
    require(slot_waits > 0, "a divide waiting for a write slot held by a multiply of the other thread");
  endtask
endclass

// DISPATCH RESERVE
// Thread 0 parks dependents of a long miss in every partition class while
// thread 1 runs independent work. Entry occupancy is rebuilt from the
// ports after the run.
class rn_test_smt_reserve extends rn_smt_test;
  localparam int FILL = 500;
  localparam int STALL_GROUPS = 60;
  localparam int OTHER_OPS = 360;
  int reserve;
  int reserve_cycle;
  rn_instr miss;
  rn_instr stalled[$];
  rn_instr running[$];

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function int choose_reserve();
    return $urandom_range(10, DISPATCH_WIDTH);
  endfunction

  function void stall_program();
    use_thread(0);
    miss = load_miss(5, 1, FILL);
    group_end();
    for (int i = 0; i < STALL_GROUPS; i++) begin
      stalled.push_back(op_imm(UOP_ADD, 6 + i % 4, 5, 32'(i)));
      stalled.push_back(op(UOP_MUL, 10 + i % 4, 5, 2));
      stalled.push_back(store(UOP_SD, 5, 2, 32'(8 * i)));
      stalled.push_back(store(UOP_SD, 1, 5, 32'(8 * i)));
      group_end();
    end
    wait_idle();
  endfunction

  function void other_program();
    use_thread(1);
    wait_cycles(4);
    for (int i = 0; i < OTHER_OPS; i++)
      case (i % 6)
        0, 3: running.push_back(op_imm(UOP_XOR, 6 + i % 8, 2, 32'(i)));
        1: running.push_back(op(UOP_MUL, 14 + i % 4, 2, 3));
        2: running.push_back(load_hit(18 + i % 4, 1, 8 * i));
        default: running.push_back(store(UOP_SD, 1, 2, 32'(8 * i)));
      endcase
    wait_idle();
    use_thread(0);
  endfunction

  // Occupancy of one thread per partition and cycle, from the ports. The low
  // count takes an op only once it is certainly in its entry and only what
  // the thread took from the cycle given, so it never exceeds the true count.
  // The high count takes every op taken and not yet complete. Returns how
  // many partitions the high count pushed to the limit.
  function int check_limits(rn_uop uops[$], int thread, int from, int to, int value, string what);
    int span = to - from + 2;
    int reached = 0;
    int low_delta[NUM_PARTS][];
    int high_delta[NUM_PARTS][];
    if (to < from) return 0;
    for (int part = 0; part < NUM_PARTS; part++) begin
      low_delta[part] = new[span];
      high_delta[part] = new[span];
    end
    foreach (uops[i]) begin
      rn_uop uop = uops[i];
      int part;
      int first;
      int last;
      int entry;
      if (uop.thread != thread || uop.dead() || uop.dispatch_cycle < from || uop.dispatch_cycle >= to)
        continue;
      part = part_of(uop);
      if (part < 0) continue;
      first = uop.dispatch_cycle + 1;
      last = held_until(uop, to);
      if (last > to) last = to;
      if (first <= last) begin
        high_delta[part][first-from]++;
        high_delta[part][last-from+1]--;
      end
      entry = entered_by(uop);
      if (entry >= 0 && entry > first) first = entry;
      if (entry >= 0 && first <= last) begin
        low_delta[part][first-from]++;
        low_delta[part][last-from+1]--;
      end
    end
    for (int part = 0; part < NUM_PARTS; part++) begin
      int limit = part_entries(part) - reserve_of(value, part);
      int low = 0;
      int high = 0;
      int most_low = 0;
      int most_high = 0;
      bit reported = 1'b0;
      for (int cycle = from; cycle <= to; cycle++) begin
        low += low_delta[part][cycle-from];
        high += high_delta[part][cycle-from];
        if (low > most_low) most_low = low;
        if (high > most_high) most_high = high;
        if (low > limit && !reported) begin
          book.error($sformatf("%s: thread %0d holds %0d entries of partition %0d in cycle %0d, the limit is %0d with reserve %0d",
                               what, thread, low, part, cycle, limit, value));
          reported = 1'b1;
        end
      end
      if (most_high >= limit) reached++;
      $display("RN_INFO %s reserve %0d partition %0d thread %0d held %0d..%0d of %0d", what, value,
               part, thread, most_low, most_high, limit);
    end
    return reached;
  endfunction

  virtual task run();
    rn_uop uops[$];
    int fill_cycle;
    int last_other = -1;
    int other_during = 0;
    int longest_gap = 0;
    int previous_take = -1;
    int gap_start = -1;
    int first_seq;

    env.start($urandom_range(8, 3));
    if (book.stop) return;
    both_registers(1, 64'h0000_0000_2000_0000);
    both_registers(2, random_value());
    both_registers(3, random_value());
    both_idle();
    env.run_until_idle();
    reserve = choose_reserve();
    write_reserve(reserve, reserve_cycle);
    reserve_cycle += 3;

    first_seq = book.next_seq;
    stall_program();
    other_program();
    env.run_until_idle();
    if (book.stop || !done(miss)) return;
    foreach (stalled[i]) if (!done(stalled[i])) return;
    foreach (running[i]) if (!done(running[i])) return;

    taken_since(first_seq, uops);
    fill_cycle = miss.first().fill_taken_cycle;
    void'(check_stall(uops, fill_cycle));

    // Thread 1 during the stall
    foreach (uops[i]) begin
      if (uops[i].thread != 1) continue;
      if (uops[i].complete_cycle > last_other) last_other = uops[i].complete_cycle;
      if (uops[i].complete_cycle < fill_cycle) other_during++;
    end
    // Gaps between thread 1's takes up to its first take after the fill
    foreach (takes[i]) begin
      bit other_take = 1'b0;
      if (takes[i] < reserve_cycle) continue;
      foreach (uops[j]) if (uops[j].thread == 1 && uops[j].dispatch_cycle == takes[i]) other_take = 1'b1;
      if (!other_take) continue;
      if (previous_take >= 0 && takes[i] - previous_take > longest_gap) begin
        longest_gap = takes[i] - previous_take;
        gap_start = previous_take;
      end
      previous_take = takes[i];
      if (takes[i] >= fill_cycle) break;
    end
    $display("RN_INFO thread 1 waited %0d cycles for a group from cycle %0d, thread 0 fill taken in %0d",
             longest_gap, gap_start, fill_cycle);
    env.figure($sformatf("%s_other_thread_ops_in_stall", test_label()), real'(other_during), "ops");
    env.figure($sformatf("%s_other_thread_longest_wait_cycles", test_label()), real'(longest_gap),
               "cycles");
    env.figure($sformatf("%s_drain_cycles", test_label()), real'(last_completion(uops, 0) - fill_cycle),
               "cycles");
    judge(last_other, fill_cycle, longest_gap);
  endtask

  static function int last_completion(rn_uop uops[$], int thread);
    int last = -1;
    foreach (uops[i]) if (uops[i].thread == thread && uops[i].complete_cycle > last) last = uops[i].complete_cycle;
    return last;
  endfunction

  virtual function string test_label();
    return "smt_reserve_stall";
  endfunction

  virtual function int check_stall(rn_uop uops[$], int fill_cycle);
    int reached = check_limits(uops, 0, reserve_cycle, fill_cycle, reserve, "stall");
    require(reached > 0, "thread 0 pushed to its limit in a partition");
    return reached;
  endfunction

  // Thread 1 must finish everything while thread 0 waits for its fill
  virtual function void judge(int last_other, int fill_cycle, int longest_gap);
    if (last_other >= fill_cycle)
      book.error($sformatf("thread 1 completed its last op in cycle %0d, after thread 0's fill in %0d, with a longest wait of %0d cycles between its groups",
                           last_other, fill_cycle, longest_gap));
  endfunction
endclass

class rn_test_smt_reserve_stall extends rn_test_smt_reserve;
  function new(rn_env env);
    super.new(env);
  endfunction
endclass

// With reserve zero one thread may take every entry, so thread 1 is locked
// out of a full partition until the fill.
class rn_test_smt_reserve_zero extends rn_test_smt_reserve;
  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function int choose_reserve();
    return 0;
  endfunction

  virtual function string test_label();
    return "smt_reserve_zero";
  endfunction

  virtual function int check_stall(rn_uop uops[$], int fill_cycle);
    int full = check_limits(uops, 0, reserve_cycle, fill_cycle, 0, "stall");
    require(full > 0, "thread 0 filled a partition");
    return full;
  endfunction

  virtual function void judge(int last_other, int fill_cycle, int longest_gap);
    require(longest_gap >= FILL / 2, "thread 1 locked out until the fill");
  endfunction
endclass

// Reserve changed over APB under random traffic of both threads with long misses
class rn_test_smt_reserve_apb extends rn_test_smt_reserve;
  localparam int PHASE = 400;
  int phase_reserve[$];
  int phase_start[$];

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    if (!knobs.randomize() with {
          retire_width == 8;
          rob_size == 256;
          mispredict_pct == 0;
          flush_per_10k == 0;
          weight_load inside {[15 : 40]};
          weight_branch == 0;
          weight_jump == 0;
          offer_pct == 100;
        })
      book.fatal("knobs do not randomize");
    knobs.miss_pct = 40;
    knobs.fill_long_pct = 60;
    knobs.fill_long_max = 400;
    if (!start_threads()) return;
    env.thread_knobs[1].miss_pct = 5;
    env.thread_knobs[1].fill_long_pct = 0;
  endfunction

  virtual task run();
    int values[$] = '{0, DISPATCH_WIDTH, 31, 3, 12, 0, 9};
    int done_cycle;
    rn_uop uops[$];
    int reached = 0;
    int first_seq;

    env.start($urandom_range(8, 3));
    if (book.stop) return;
    first_seq = book.next_seq;
    for (int thread = 0; thread < 2; thread++) begin
      env.generators[thread].random_enable = 1'b1;
      env.generators[thread].random_limit = 6000;
    end
    foreach (values[i]) begin
      write_reserve(values[i], done_cycle);
      phase_reserve.push_back(values[i]);
      phase_start.push_back(done_cycle + 3);
      // Thread 0 parks dependents of a long miss in the MDU and store-data
      // partitions ahead of its random code, so each phase meets the limit.
      use_thread(0);
      void'(load_miss(5, 1, PHASE - 100));
      group_end();
      for (int k = 0; k < MDU_ENTRIES / 2 + 2; k++) begin
        void'(op(UOP_MUL, 6 + k % 4, 5, 2));
        void'(store(UOP_SD, 1, 5, 32'(8 * k)));
        group_end();
      end
      env.run_cycles(PHASE);
      if (book.stop) return;
    end
    env.run_until_idle();
    if (book.stop) return;

    taken_since(first_seq, uops);
    foreach (phase_reserve[i]) begin
      if (phase_reserve[i] == 0) continue;
      for (int thread = 0; thread < 2; thread++)
        reached += check_limits(uops, thread, phase_start[i], phase_start[i] + PHASE - 8,
                                phase_reserve[i], $sformatf("phase %0d", i));
    end
    env.figure("smt_reserve_apb_phases_at_limit", real'(reached), "partitions");
    require(reached > 0, "a thread held its limit in a partition under a reserve");
  endtask

endclass

// DEPENDENT CHAIN BESIDE THE OTHER THREAD
class rn_test_smt_chain extends rn_smt_test;
  localparam int LENGTH = 1000;
  localparam int FLUSH_GAP_MIN = 20;
  localparam int FLUSH_GAP_MAX = 60;
  rn_instr chain[$];
  bit flush_other;
  int next_flush = -1;
  int flushes;
  int other_during;

  function new(rn_env env, bit flush_other);
    super.new(env);
    this.flush_other = flush_other;
  endfunction

  virtual function void configure();
    super.configure();
    if (book.stop) return;
    env.thread_knobs[1].miss_pct = 20;
    env.thread_knobs[1].weight_alu = 1;
    env.thread_knobs[1].weight_branch = 0;
    env.thread_knobs[1].weight_jump = 0;
    env.thread_knobs[1].weight_mul = 20;
    env.thread_knobs[1].weight_div = 3;
    env.thread_knobs[1].weight_load = 30;
    env.thread_knobs[1].weight_store = 20;
    env.thread_knobs[1].offer_pct = 100;
  endfunction

  virtual function void cycle_hook(int cycle);
    rn_uop first;
    rn_uop last;
    super.cycle_hook(cycle);
    if (chain.size() == 0) return;
    first = chain[0].first();
    last  = chain[LENGTH-1].first();
    if (first == null || !first.completed || (last != null && last.completed)) return;
    foreach (env.sample_cmp[i]) if (env.sample_cmp[i].valid && env.sample_cmp[i].thread == 1) other_during++;
    if (!flush_other) return;
    if (next_flush < 0) next_flush = cycle + $urandom_range(FLUSH_GAP_MAX, FLUSH_GAP_MIN);
    if (cycle + 1 == next_flush) begin
      env.robs[1].flush_at.push_back(next_flush);
      flushes++;
      next_flush = next_flush + $urandom_range(FLUSH_GAP_MAX, FLUSH_GAP_MIN);
    end
  endfunction

  // Thread 1 sends no ALU op. An older one waiting on a fill would take the
  // chain's port when it wakes, which oldest-first select allows. The hold is
  // set here because the reset at the start of the run clears it.
  virtual task body();
    env.generators[1].hold_class[CLASS_ALU] = 1'b1;
    use_thread(0);
    set_register(1, random_value());
    set_register(2, random_value() | 64'h1);
    wait_idle();
    use_thread(1);
    set_register(1, 64'h0000_0000_3000_0000);
    wait_idle();
    use_thread(0);
    for (int i = 0; i < LENGTH; i++) begin
      uop_e uop = rn_test_alu_chain::CHAIN_OPS[$urandom_range(12)];
      if (!(uop inside {UOP_SUB, UOP_SUBW}) && $urandom_range(1))
        chain.push_back(op_imm(uop, 1, 1, uop inside {UOP_SLL, UOP_SRL, UOP_SRA, UOP_SLLW, UOP_SRLW,
                                                      UOP_SRAW} ? 32'($urandom_range(3))
                                                                : 32'($urandom_range(4095))));
      else chain.push_back(op(uop, 1, 1, 2));
    end
    env.generators[1].random_enable = 1'b1;
    env.generators[1].random_limit = 3 * LENGTH;
  endtask

  virtual function void final_check();
    int late = 0;
    int first_late = -1;
    int first_cycle;
    int last_cycle;
    string name = flush_other ? "smt_chain_flush" : "smt_chain_other";
    foreach (chain[i]) if (!done(chain[i])) return;
    first_cycle = chain[0].first().complete_cycle;
    last_cycle  = chain[LENGTH-1].first().complete_cycle;
    for (int i = 1; i < LENGTH; i++)
    if (chain[i].first().complete_cycle - chain[i-1].first().complete_cycle != 1) begin
      if (first_late < 0) first_late = i;
      late++;
    end
    env.figure({name, "_cycles_per_op"}, real'(last_cycle - first_cycle) / real'(LENGTH - 1),
               "cycles");
    env.figure({name, "_other_thread_completions"}, real'(other_during), "ops");
    if (late > 0)
      book.error($sformatf("%0d of %0d dependent ALU ops of thread 0 did not complete one cycle after their producer, first op %0d (gap %0d)",
                           late, LENGTH - 1, first_late,
                           chain[first_late].first().complete_cycle
                           - chain[first_late-1].first().complete_cycle));
    require(other_during > LENGTH / 4, "thread 1 completes work beside the chain");
    if (flush_other) begin
      env.figure("smt_chain_flush_flushes", real'(flushes), "flushes");
      require(flushes >= LENGTH / FLUSH_GAP_MAX - 2, "repeated flushes of thread 1 during the chain");
    end
    env.check_no_leaks();
  endfunction
endclass

// FLUSH IN EVERY PIPELINE POSITION
// Thread 1 streams work of one port type and thread 0 sends one younger op
// of that type with a dependent. Thread 0 is flushed at every offset from
// its dispatch through its completion. Thread 1 is older, so its timing must
// match the run without the flush exactly. Further rounds flip a source of
// thread 0's op, so that it reissues on the corrected path, and flush thread
// 0 in the RR and RC stages of that path.
class rn_test_smt_flush_position extends rn_smt_test;
  typedef enum int {
    PORT_ALU,
    PORT_MUL,
    PORT_DIV,
    PORT_LOAD,
    PORT_STORE
  } port_e;

  int flush_cycle = -1;
  rn_instr anchor;
  int anchor_offset;
  int rounds;
  int rounds_beside;  // thread 1 still in flight in the flush cycles

  // Single-bit flip on a source of thread 0's op, made when it is taken
  localparam logic [APB_ADDR_W-1:0] LOG_CLEAR = 12'h018;
  localparam logic [APB_ADDR_W-1:0] LOG_INFO = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] LOG_DATA = 12'h020;
  localparam int FIX_STAGES = 2;  // flushes in RR and RC of the corrected path
  localparam int SCRUB_LIMIT = 64;
  localparam int ATTEMPTS = 4;  // runs of one flush stage before it counts as missed
  rn_instr flip_item;
  int flip_index;
  preg_t flip_tag;
  logic [WORD_W-1:0] flip_mask;
  logic [WORD_W-1:0] flip_old_word;
  bit flip_made;
  int corrected_rounds;
  int corrected_in_rc;
  localparam int BEHIND_SELECT = 4;  // thread 0's take to its op's select
  int behind_rounds;
  int behind_divider_freed;
  int address_beside;

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void cycle_hook(int cycle);
    rn_uop uop;
    super.cycle_hook(cycle);
    uop = flip_item != null && flip_item.uops.size() > flip_index ? flip_item.uops[flip_index] : null;
    if (uop != null && !flip_made && uop.dispatched && uop.dispatch_cycle == cycle) begin
      flip_tag = uop.fields.src1_tag;
      flip_old_word = env.backdoor.read_prf(flip_tag);
      env.backdoor.flip_prf_bits(flip_tag, flip_mask);
      flip_made = 1'b1;
    end
    if (anchor == null || anchor_offset <= 0) return;
    uop = anchor.first();
    if (uop == null || !uop.dispatched || uop.dispatch_cycle != cycle) return;
    flush_cycle = cycle + anchor_offset;
    env.robs[0].flush_at.push_back(flush_cycle);
    anchor_offset = 0;
  endfunction

  function rn_instr port_op(port_e port, int rd, int index, int source = 2);
    case (port)
      PORT_ALU:  return op_imm(UOP_ADD, rd, source, 32'(index));
      PORT_MUL:  return op(UOP_MUL, rd, source, 3);
      PORT_DIV:  return op(UOP_DIVU, rd, source, 3);
      PORT_LOAD: return load_hit(rd, source == 2 ? 1 : source, 8 * index);
      default:   return store(UOP_SD, 1, source, 32'(8 * index));
    endcase
  endfunction

  // One run. An offset of zero runs without a flush. With a flip, source 1 of
  // thread 0's op (the data of a store) reads a flipped register.
  task run_once(port_e port, int offset, output rn_instr other[$], output rn_instr mine[$],
                input bit flip = 1'b0);
    other.delete();
    mine.delete();
    both_idle();
    use_thread(1);
    // A first wave is ready at once and a second wakes on a multiply chain,
    // so thread 1 issues on the port type before and around thread 0's op.
    other.push_back(op(UOP_MUL, 9, 2, 3));
    other.push_back(op(UOP_MUL, 9, 9, 3));
    for (int i = 0; i < 12; i++) begin
      port_e kind = port == PORT_DIV && i > 0 ? PORT_MUL : port;
      other.push_back(port_op(kind, 10 + i % 16, i, i < 6 ? 2 : 9));
    end
    wait_idle();
    use_thread(0);
    wait_cycles(6);
    mine.push_back(port_op(port, 6, 100));
    if (port != PORT_STORE) mine.push_back(op_imm(UOP_XOR, 7, 6, 32'd5));
    group_end();
    wait_idle();
    anchor = mine[0];
    anchor_offset = offset;
    flush_cycle = -1;
    flip_made = 1'b0;
    flip_item = flip ? mine[0] : null;
    flip_index = port == PORT_STORE ? 1 : 0;
    flip_mask = rn_test_ecc_base::single_mask();
    env.run_until_idle();
    anchor = null;
    flip_item = null;
  endtask

  static function int offset_of(rn_uop uop, rn_uop base);
    return uop.completed ? uop.complete_cycle - base.dispatch_cycle : -1000;
  endfunction

  // Nothing of thread 0 leaves from the flush cycle on
  function void check_flushed(rn_instr mine[$], string what);
    foreach (mine[i]) foreach (mine[i].uops[j]) begin
      rn_uop uop = mine[i].uops[j];
      if (uop.completed && uop.complete_cycle >= flush_cycle)
        book.error($sformatf("%s: thread 0 %s completes in %0d, flush in %0d", what,
                             uop.describe(), uop.complete_cycle, flush_cycle));
      if (uop.lsu_requests > 0 && uop.last_lsu_request >= flush_cycle)
        book.error($sformatf("%s: thread 0 %s requests in %0d", what, uop.describe(),
                             uop.last_lsu_request));
      if (uop.std_count > 0 && uop.std_cycle >= flush_cycle)
        book.error($sformatf("%s: thread 0 %s sends data in %0d", what, uop.describe(),
                             uop.std_cycle));
      if (!uop.completed && !uop.flushed)
        book.error($sformatf("%s: thread 0 %s neither completed nor flushed", what,
                             uop.describe()));
    end
  endfunction

  task position(port_e port);
    rn_instr clean_other[$];
    rn_instr clean_mine[$];
    int clean_offsets[$];
    int span;
    int offsets[$];

    run_once(port, 0, clean_other, clean_mine);
    if (env.stopped()) return;
    if (clean_mine[0].first() == null || !clean_mine[0].first().completed) begin
      book.error($sformatf("%s: thread 0's op did not complete in the run without a flush", port.name()));
      return;
    end
    foreach (clean_other[i]) foreach (clean_other[i].uops[j])
      clean_offsets.push_back(offset_of(clean_other[i].uops[j], clean_other[0].first()));
    span = clean_mine[0].first().complete_cycle - clean_mine[0].first().dispatch_cycle;
    for (int offset = 1; offset <= span + 1; offset++)
      if (offset <= 12 || offset >= span - 3) offsets.push_back(offset);

    foreach (offsets[k]) begin
      rn_instr other[$];
      rn_instr mine[$];
      int index = 0;
      string what = $sformatf("%s flush %0d cycles after dispatch", port.name(), offsets[k]);
      run_once(port, offsets[k], other, mine);
      if (env.stopped()) return;
      rounds++;
      if (flush_cycle < 0) begin
        book.error({what, ": the flush was not scheduled"});
        continue;
      end

      check_flushed(mine, what);

      // Thread 1 as without the flush
      begin
        bit beside = 1'b0;
        foreach (other[i]) foreach (other[i].uops[j])
          if (other[i].uops[j].completed && other[i].uops[j].complete_cycle >= flush_cycle
              && other[i].uops[j].complete_cycle <= flush_cycle + 4)
            beside = 1'b1;
        if (beside) rounds_beside++;
      end
      foreach (other[i]) foreach (other[i].uops[j]) begin
        int seen = offset_of(other[i].uops[j], other[0].first());
        if (index < clean_offsets.size() && seen != clean_offsets[index])
          book.error($sformatf("%s: thread 1 op %0d completes %0d cycles after the first, %0d without the flush",
                               what, index, seen, clean_offsets[index]));
        index++;
      end
    end
  endtask

  // Select of the corrected path, from thread 0's dispatch in a run with
  // the flip and no flush
  static function int corrected_select(port_e port, rn_instr item);
    rn_uop uop = item.first();
    case (port)
      PORT_ALU: return uop.completed ? uop.complete_cycle - 4 - uop.dispatch_cycle : -1;
      PORT_MUL: return uop.completed ? uop.complete_cycle - 7 - uop.dispatch_cycle : -1;
      PORT_LOAD:
      return uop.lsu_requests > 0 ? uop.last_lsu_request - 3 - uop.dispatch_cycle : -1;
      default:
      return item.uops[1].std_count > 0 ? item.uops[1].std_cycle - 3 - uop.dispatch_cycle : -1;
    endcase
  endfunction

  static function int log_port(port_e port, rn_uop uop);
    case (port)
      PORT_ALU: return -1;
      PORT_MUL: return NUM_ALU;
      PORT_LOAD: return uop.lsu_requests > 0 ? NUM_ALU + 1 + uop.lsu_port : -2;
      default: return NUM_ALU + 3;
    endcase
  endfunction

  task clear_errors();
    rn_apb_access access;
    apb_access(1'b1, CNT_CORR, '0, access);
    apb_access(1'b1, LOG_CLEAR, 1, access);
  endtask

  // One correctable error is counted and logged for the flipped op, whether
  // it completed or was flushed on its corrected path, and the scrub puts
  // the word back.
  task check_error(port_e port, rn_instr mine[$], string what);
    logic [APB_DATA_W-1:0] count;
    logic [APB_DATA_W-1:0] info;
    logic [APB_DATA_W-1:0] data;
    rn_uop uop = mine[0].uops[port == PORT_STORE ? 1 : 0];
    int expected_port = log_port(port, mine[0].first());
    if (!flip_made) begin
      book.error({what, ": the flip was not made"});
      return;
    end
    for (int i = 0; i < SCRUB_LIMIT && env.backdoor.read_prf(flip_tag) !== flip_old_word; i++)
      env.step();
    if (env.backdoor.read_prf(flip_tag) !== flip_old_word)
      book.error($sformatf("%s: register %0d not scrubbed back to %h", what, flip_tag,
                           flip_old_word));
    read_register(CNT_CORR, count);
    if (count != 1) book.error($sformatf("%s: CNT_CORR %0d after one flip", what, count));
    read_register(LOG_INFO, info);
    read_register(LOG_DATA, data);
    if (!info[31] || info[2:0] != 3'd1 || info[24] != 1'b0
        || info[23:16] != 8'(uop.fields.rob_idx))
      book.error($sformatf("%s: LOG_INFO %h, expected a correctable error of thread 0 ROB index %0d",
                           what, info, uop.fields.rob_idx));
    // A flushed load made no request, so either address port may be named
    if (expected_port == -1 ? int'(info[7:4]) >= NUM_ALU
        : expected_port == -2 ? int'(info[7:4]) != NUM_ALU + 1 && int'(info[7:4]) != NUM_ALU + 2
        : int'(info[7:4]) != expected_port)
      book.error($sformatf("%s: LOG_INFO names port %0d", what, info[7:4]));
    if (data[7:0] != 8'(tag_idx(flip_tag)) || data[16] != tag_is_fp(flip_tag) || data[15:8] == '0)
      book.error($sformatf("%s: LOG_DATA %h, expected register %0d and a syndrome", what, data,
                           flip_tag));
  endtask

  // Thread 0's op reverts with a fix bit and reissues on the corrected path,
  // and thread 0 is flushed with the request in its RR and in its RC stage.
  // Thread 1 is older and runs as in the run with the flip and no flush.
  task corrected_position(port_e port);
    rn_instr twin_other[$];
    rn_instr twin_mine[$];
    int twin_offsets[$];
    int select_offset;
    int twin_gap;
    string name = $sformatf("%s corrected", port.name());

    clear_errors();
    run_once(port, 0, twin_other, twin_mine, 1'b1);
    if (env.stopped()) return;
    check_error(port, twin_mine, {name, " without a flush"});
    clear_errors();
    select_offset = corrected_select(port, twin_mine[0]);
    if (select_offset < 0) begin
      book.error({name, ": thread 0's op did not reissue in the run without a flush"});
      return;
    end
    book.note($sformatf("%s: corrected select %0d cycles after dispatch", name, select_offset));
    foreach (twin_other[i]) foreach (twin_other[i].uops[j])
      twin_offsets.push_back(offset_of(twin_other[i].uops[j], twin_other[0].first()));

    twin_gap = twin_mine[0].first().dispatch_cycle - twin_other[0].first().dispatch_cycle;

    // Thread 0's op meets the stage only if it was taken at the same distance
    // from thread 1's work as in the run without the flush, and the take
    // order of the two threads is random, so a round that moved is run again.
    for (int attempt = 0, stage = 1; stage <= FIX_STAGES && attempt < ATTEMPTS; attempt++) begin
      rn_instr other[$];
      rn_instr mine[$];
      int index = 0;
      bit aligned;
      string what = $sformatf("%s, flush in S' + %0d", name, stage);
      run_once(port, select_offset + stage, other, mine, 1'b1);
      if (env.stopped()) return;
      if (flush_cycle < 0) begin
        book.error({what, ": the flush was not scheduled"});
        continue;
      end
      aligned = mine[0].first().dispatch_cycle - other[0].first().dispatch_cycle == twin_gap;
      foreach (mine[i]) foreach (mine[i].uops[j]) begin
        rn_uop uop = mine[i].uops[j];
        if (uop.completed && uop.complete_cycle >= flush_cycle)
          book.error($sformatf("%s: thread 0 %s completes in %0d, flush in %0d", what,
                               uop.describe(), uop.complete_cycle, flush_cycle));
        if (!uop.completed && !uop.flushed)
          book.error($sformatf("%s: thread 0 %s neither completed nor flushed", what,
                               uop.describe()));
        if (i == 0 && j == flip_index && (uop.completed || !uop.flushed))
          book.error($sformatf("%s: the corrected op %s was not removed by the flush", what,
                               uop.describe()));
        if (uop.lsu_requests > 0 && uop.last_lsu_request >= flush_cycle)
          book.error($sformatf("%s: thread 0 %s requests in %0d", what, uop.describe(),
                               uop.last_lsu_request));
        if (uop.std_count > 0 && uop.std_cycle >= flush_cycle)
          book.error($sformatf("%s: thread 0 %s sends data in %0d", what, uop.describe(),
                               uop.std_cycle));
      end
      check_error(port, mine, what);
      clear_errors();
      if (!aligned) begin
        book.note($sformatf("%s: thread 0 taken %0d cycles after thread 1, %0d in the run without the flush",
                            what, mine[0].first().dispatch_cycle - other[0].first().dispatch_cycle,
                            twin_gap));
        continue;
      end
      foreach (other[i]) foreach (other[i].uops[j]) begin
        int seen = offset_of(other[i].uops[j], other[0].first());
        if (index < twin_offsets.size() && seen != twin_offsets[index])
          book.error($sformatf("%s: thread 1 op %0d completes %0d cycles after the first, %0d without the flush",
                               what, index, seen, twin_offsets[index]));
        index++;
      end
      corrected_rounds++;
      if (stage == 2) corrected_in_rc++;
      stage++;
      attempt = -1;
    end
  endtask

  // THREAD 1 RIGHT BEHIND
  // Thread 0's op waits one cycle for an ALU producer of its own group, and
  // thread 1's op of the same kind is taken one cycle later with its sources
  // ready, so both become eligible in the same cycle. The MDU and store-data
  // partitions grant one op a cycle, so both ops are candidates in that SC
  // cycle and thread 1's follows one stage behind. In the divide rounds a
  // multiply of thread 1 follows the divide through the MDU port, and a
  // divide of thread 1 waits for the divider. Thread 1's op is granted in the
  // cycle after thread 0's op became eligible only if thread 0's op was
  // granted then, so every flushed run shows thread 0's select at the ports.
  task behind_once(port_e port, int offset, output rn_instr other[$], output rn_instr mine[$]);
    other.delete();
    mine.delete();
    both_idle();
    use_thread(0);
    mine.push_back(op_imm(UOP_ADD, 6, port == PORT_STORE ? 1 : 2, 32'd0));
    case (port)
      PORT_MUL: mine.push_back(op(UOP_MUL, 7, 6, 3));
      PORT_DIV: mine.push_back(op(UOP_DIVU, 7, 6, 3));
      default:  mine.push_back(store(UOP_SD, 6, 6, 32'd800));
    endcase
    if (port != PORT_STORE) mine.push_back(op_imm(UOP_XOR, 8, 7, 32'd5));
    group_end();
    wait_idle();
    use_thread(1);
    wait_cycles(1);
    other.push_back(port == PORT_STORE ? store(UOP_SD, 1, 2, 32'd1600) : op(UOP_MUL, 9, 2, 3));
    if (port == PORT_DIV) other.push_back(op(UOP_DIVU, 10, 2, 3));
    if (port != PORT_STORE) other.push_back(op_imm(UOP_XOR, 11, 9, 32'd5));
    group_end();
    wait_idle();
    use_thread(0);
    anchor = mine[0];
    anchor_offset = offset;
    flush_cycle = -1;
    env.run_until_idle();
    anchor = null;
  endtask

  // Select of the multiply or store data, from its completion or its send
  static function int behind_select(port_e port, rn_instr item);
    rn_uop uop = port == PORT_STORE ? item.uops[1] : item.first();
    if (port == PORT_STORE) return uop.std_count > 0 ? uop.std_cycle - 2 : -1;
    return uop.completed ? uop.complete_cycle - 6 : -1;
  endfunction

  function bit behind_aligned(port_e port, rn_instr other[$], rn_instr mine[$], string what);
    int mine_taken = mine[0].first().dispatch_cycle;
    int other_taken = other[0].first().dispatch_cycle;
    bit aligned = other_taken == mine_taken + 1
        && behind_select(port, other[0]) == mine_taken + BEHIND_SELECT + 1;
    if (!aligned)
      book.note($sformatf("%s: thread 1 taken %0d cycles after thread 0 and granted %0d cycles after it, round run again",
                          what, other_taken - mine_taken, behind_select(port, other[0]) - mine_taken));
    return aligned;
  endfunction

  static function string behind_stage(port_e port, int stage, int span);
    if (stage == 0) return "SC";
    if (stage == 1) return "RR";
    if (stage == span) return "R1";
    if (port == PORT_MUL) return $sformatf("EX%0d", stage - 1);
    if (port == PORT_STORE) return "EX";
    return $sformatf("the divider, S + %0d", stage);
  endfunction

  task behind_position(port_e port);
    rn_instr twin_other[$];
    rn_instr twin_mine[$];
    int twin_offsets[$];
    int stages[$];
    int span;
    int divide_offset = -1;
    bit aligned = 1'b0;
    string name = $sformatf("%s with thread 1 behind", port.name());

    for (int attempt = 0; attempt < ATTEMPTS && !aligned && !env.stopped(); attempt++) begin
      behind_once(port, 0, twin_other, twin_mine);
      aligned = behind_aligned(port, twin_other, twin_mine, {name, " without a flush"});
    end
    if (env.stopped()) return;
    require(aligned, {name, ": both ops eligible in one cycle in a run without a flush"});
    if (!aligned) return;
    if (!done(twin_mine[1])) return;

    // Thread 0's op granted as soon as it is eligible, and its span to R1
    span = twin_mine[1].uops[port == PORT_STORE ? 1 : 0].complete_cycle
         - twin_mine[0].first().dispatch_cycle - BEHIND_SELECT;
    if (port != PORT_DIV
        && behind_select(port, twin_mine[1]) != twin_mine[0].first().dispatch_cycle + BEHIND_SELECT)
      book.error($sformatf("%s: thread 0's op granted %0d cycles after its group, expected %0d", name,
                           behind_select(port, twin_mine[1]) - twin_mine[0].first().dispatch_cycle,
                           BEHIND_SELECT));
    foreach (twin_other[i]) foreach (twin_other[i].uops[j])
      twin_offsets.push_back(offset_of(twin_other[i].uops[j], twin_other[0].first()));
    if (port == PORT_DIV) divide_offset = offset_of(twin_other[1].first(), twin_other[0].first());
    for (int stage = 0; stage <= span; stage++)
      if (stage <= 4 || stage >= span - 3 || stage == span / 2) stages.push_back(stage);

    foreach (stages[n]) begin
      string what = $sformatf("%s, flush with thread 0's op in %s", name,
                              behind_stage(port, stages[n], span));
      aligned = 1'b0;
      for (int attempt = 0; attempt < ATTEMPTS && !aligned && !env.stopped(); attempt++) begin
        rn_instr other[$];
        rn_instr mine[$];
        int index = 0;
        behind_once(port, BEHIND_SELECT + stages[n], other, mine);
        if (env.stopped()) return;
        if (flush_cycle < 0) begin
          book.error({what, ": the flush was not scheduled"});
          break;
        end
        check_flushed(mine, what);
        foreach (mine[1].uops[j])
          if (mine[1].uops[j].completed || !mine[1].uops[j].flushed)
            book.error($sformatf("%s: thread 0 %s was not removed by the flush", what,
                                 mine[1].uops[j].describe()));
        aligned = behind_aligned(port, other, mine, what);
        if (!aligned) continue;

        // Thread 1 as without the flush, but for a divide that waited for
        // the divider and may now start once the flushed divide is gone
        foreach (other[i]) foreach (other[i].uops[j]) begin
          int seen = offset_of(other[i].uops[j], other[0].first());
          if (port == PORT_DIV && i == 1) begin
            int limit = flush_cycle + 2 + span - other[0].first().dispatch_cycle;
            if (seen > divide_offset || seen > limit)
              book.error($sformatf("%s: thread 1 divide completes %0d cycles after its group, %0d without the flush, limit %0d",
                                   what, seen, divide_offset, limit));
            if (seen < divide_offset) behind_divider_freed++;
          end else if (seen != twin_offsets[index]) begin
            book.error($sformatf("%s: thread 1 op %0d completes %0d cycles after its group, %0d without the flush",
                                 what, index, seen, twin_offsets[index]));
          end
          index++;
        end
        behind_rounds++;

        // Thread 1's store address granted when it is eligible, which is
        // thread 0's select, shows the two in one stage of the two address ports
        if (port == PORT_STORE && other[0].first().lsu_requests > 0
            && other[0].first().last_lsu_request
               == mine[0].first().dispatch_cycle + BEHIND_SELECT + 2)
          address_beside++;
      end
      require(aligned, {what, ": thread 1's op eligible in the same cycle and granted right behind"});
    end
  endtask

  virtual task run();
    env.start($urandom_range(8, 3));
    if (env.stopped()) return;
    both_registers(1, 64'h0000_0000_5000_0000);
    both_registers(2, 64'hf000_0000_0000_0000 | random_value());
    both_registers(3, 64'd7);
    position(PORT_ALU);
    position(PORT_MUL);
    position(PORT_LOAD);
    position(PORT_STORE);
    position(PORT_DIV);
    behind_position(PORT_MUL);
    behind_position(PORT_STORE);
    behind_position(PORT_DIV);
    env.robs[0].corrected_ops = 1'b1;
    corrected_position(PORT_ALU);
    corrected_position(PORT_MUL);
    corrected_position(PORT_LOAD);
    corrected_position(PORT_STORE);
    env.run_until_idle();
    env.figure("smt_flush_position_rounds", real'(rounds), "rounds");
    env.figure("smt_flush_position_rounds_beside_other_thread", real'(rounds_beside), "rounds");
    env.figure("smt_flush_position_rounds_other_thread_behind", real'(behind_rounds), "rounds");
    require(address_beside == 4,
            "the store addresses of both threads in the same stage of the two address ports, in each of SC, RR, EX and R1");
    require(behind_divider_freed > 0,
            "a divide of thread 1 completing earlier because thread 0's divide was flushed from the divider");
    require(rounds_beside > rounds / 2, "thread 1 in flight in most flush cycles");
    require(corrected_in_rc == 4, "flush request in the RC cycle of a run without the flush, for each port type");
  endtask

  virtual function void final_check();
    env.check_no_leaks();
  endfunction
endclass

// FLUSH BESIDE EVENTS OF THE OTHER THREAD
class rn_test_smt_flush_beside extends rn_smt_test;
  typedef enum int {
    EVENT_KILL,
    EVENT_CLEAR,
    EVENT_CANCEL,
    EVENT_CONFIRM,
    EVENT_FILL,
    EVENT_CORRECTED,
    EVENT_DIVIDE,
    EVENT_ERROR
  } event_e;

  rn_instr key;
  int flush_offset = -1000;  // from the key's dispatch, or none
  bit [1:0] flush_mask;
  bit flip_pending;
  int flips;
  int flush_cycle;
  int rounds;
  int both_rounds;
  int unsigned offer_seed;  // the same thread choices in every run of one event

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    if (book.stop) return;
    env.robs[1].corrected_ops = 1'b1;
  endfunction

  virtual function void cycle_hook(int cycle);
    rn_uop uop;
    super.cycle_hook(cycle);
    if (key == null) return;
    uop = key.first();
    if (uop == null || !uop.dispatched || uop.dispatch_cycle != cycle) return;
    if (flip_pending) begin
      env.backdoor.flip_prf_bits(uop.fields.src1_tag, rn_test_ecc_base::single_mask());
      flip_pending = 1'b0;
      flips++;
    end
    if (flush_offset > -1000) begin
      flush_cycle = cycle + flush_offset;
      if (flush_mask[0]) env.robs[0].flush_at.push_back(flush_cycle);
      if (flush_mask[1]) env.robs[1].flush_at.push_back(flush_cycle);
    end
  endfunction

  // Cycle of the event, counted from the key's dispatch
  function int event_offset(event_e kind, rn_uop uop);
    case (kind)
      EVENT_KILL, EVENT_CLEAR: return uop.resolved ? uop.resolve_cycle - uop.dispatch_cycle : -1;
      EVENT_CANCEL, EVENT_CONFIRM:
      return uop.lsu_requests > 0 ? uop.last_lsu_request + 4 - uop.dispatch_cycle : -1;
      EVENT_FILL:
      return uop.fill_taken_cycle >= 0 ? uop.fill_taken_cycle - uop.dispatch_cycle : -1;
      EVENT_CORRECTED: return uop.completed ? uop.complete_cycle - 2 - uop.dispatch_cycle : -1;
      EVENT_DIVIDE: return uop.completed ? uop.complete_cycle - uop.dispatch_cycle : -1;
      default: return 5;  // EX of the first issue, in an idle cluster
    endcase
  endfunction

  // Thread 1 makes the event and thread 0 has younger work in flight
  task run_once(event_e kind, int offset, bit [1:0] mask,
                output rn_instr other[$], output rn_instr mine[$]);
    other.delete();
    mine.delete();
    env.interleave.reseed(offer_seed);
    both_registers(2, random_value());
    both_registers(3, random_value() | 64'h1);
    both_idle();
    env.run_until_idle();
    use_thread(1);
    case (kind)
      EVENT_KILL, EVENT_CLEAR: begin
        key = branch(UOP_BEQ, 2, 3, kind == EVENT_KILL, 1'b0);
        other.push_back(key);
        for (int i = 0; i < 6; i++) begin
          rn_instr item = op_imm(UOP_ADD, 10 + i, 2, 32'(i));
          if (kind == EVENT_KILL) item.shadow = 1'b1;
          else other.push_back(item);
        end
      end
      EVENT_CANCEL, EVENT_FILL: begin
        key = load_miss(10, 1, kind == EVENT_FILL ? 4 : 12);
        key.fill_other = 0;
        other.push_back(key);
        other.push_back(op_imm(UOP_ADD, 11, 10, 32'd1));
        other.push_back(op(UOP_MUL, 12, 10, 2));
      end
      EVENT_CONFIRM: begin
        key = load_hit(10, 1);
        other.push_back(key);
        other.push_back(op_imm(UOP_ADD, 11, 10, 32'd1));
      end
      EVENT_CORRECTED, EVENT_ERROR: begin
        key = op(UOP_XOR, 10, 2, 3);
        other.push_back(key);
        other.push_back(op_imm(UOP_ADD, 11, 10, 32'd3));
      end
      default: begin
        key = op(UOP_DIVU, 10, 4, 3);
        other.push_back(key);
        other.push_back(op_imm(UOP_ADD, 11, 10, 32'd3));
      end
    endcase
    group_end();
    wait_idle();
    use_thread(0);
    wait_cycles(2);
    mine.push_back(load_miss(5, 1, 200, 512));
    mine.push_back(op_imm(UOP_ADD, 6, 5, 32'd1));
    mine.push_back(op(UOP_MUL, 7, 2, 3));
    mine.push_back(op_imm(UOP_ADD, 8, 2, 32'd2));
    mine.push_back(branch(UOP_BNE, 2, 2, 1'b0));
    group_end();
    wait_idle();
    flip_pending = kind inside {EVENT_CORRECTED, EVENT_ERROR};
    flush_offset = offset;
    flush_mask = mask;
    flush_cycle = -1;
    env.run_until_idle();
    key = null;
    flush_offset = -1000;
  endtask

  task beside(event_e kind);
    rn_instr other[$];
    rn_instr mine[$];
    int clean_offsets[$];
    int clean_event;

    offer_seed = $urandom();
    run_once(kind, -1000, '0, other, mine);
    if (book.stop) return;
    if (!renamed(other, kind.name())) return;
    // The key enters an idle cluster, so a flipped source puts its
    // completion five cycles after the clean ALU timing of dispatch plus six.
    if (kind inside {EVENT_CORRECTED, EVENT_ERROR} && other[0].first().completed
        && other[0].first().complete_cycle != other[0].first().dispatch_cycle + 11)
      book.error($sformatf("%s: the key completes %0d cycles after dispatch, expected 11",
                           kind.name(), other[0].first().complete_cycle - other[0].first().dispatch_cycle));
    clean_event = event_offset(kind, other[0].first());
    if (clean_event < 0) begin
      book.error($sformatf("%s: the event did not happen in the run without a flush", kind.name()));
      return;
    end
    foreach (other[i]) clean_offsets.push_back(offset_of(other[i].first(), other[0].first(), kind));

    // A full flush in the execute cycle of the op that finds the error may
    // or may not take its report back, so that pair is not run.
    for (int shift = 0; shift < (kind == EVENT_ERROR ? 2 : 3); shift++) begin
      bit [1:0] mask = shift == 2 ? 2'b11 : 2'b01;
      string what = $sformatf("%s, %s flush %s", kind.name(), shift == 2 ? "full" : "thread 0",
                              shift == 1 ? "one cycle before" : "in the same cycle");
      run_once(kind, clean_event - (shift == 1 ? 1 : 0), mask, other, mine);
      if (book.stop) return;
      if (!renamed(other, what)) return;
      rounds++;
      if (shift == 2) begin
        both_rounds++;
        check_silent(other, what, 1);
      end else begin
        if (event_offset(kind, other[0].first()) != clean_event)
          book.error($sformatf("%s: event %0d cycles after dispatch, %0d without the flush", what,
                               event_offset(kind, other[0].first()), clean_event));
        foreach (other[i]) begin
          int seen = offset_of(other[i].first(), other[0].first(), kind);
          if (seen != clean_offsets[i])
            book.error($sformatf("%s: thread 1 %s at %0d, %0d without the flush", what,
                                 other[i].uop.name(), seen, clean_offsets[i]));
        end
      end
      check_silent(mine, what, 0);
    end
  endtask

  function bit renamed(rn_instr items[$], string what);
    foreach (items[i])
    if (items[i].first() == null) begin
      book.error($sformatf("%s: thread 1 %s was never renamed", what, items[i].uop.name()));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function int offset_of(rn_uop uop, rn_uop base, event_e kind);
    if (uop == null || !uop.completed) return -1000;
    return uop.complete_cycle - base.dispatch_cycle;
  endfunction

  function void check_silent(rn_instr items[$], string what, int thread);
    foreach (items[i]) foreach (items[i].uops[j]) begin
      rn_uop uop = items[i].uops[j];
      if (uop.completed && uop.complete_cycle >= flush_cycle)
        book.error($sformatf("%s: flushed thread %0d %s completes in %0d, flush in %0d", what,
                             thread, uop.describe(), uop.complete_cycle, flush_cycle));
      if (uop.resolved && uop.resolve_cycle >= flush_cycle)
        book.error($sformatf("%s: flushed thread %0d %s resolves in %0d", what, thread,
                             uop.describe(), uop.resolve_cycle));
      if (uop.lsu_requests > 0 && uop.last_lsu_request >= flush_cycle)
        book.error($sformatf("%s: flushed thread %0d %s requests in %0d", what, thread,
                             uop.describe(), uop.last_lsu_request));
    end
  endfunction

  // Every one of the 16 tags outstanding at once, split over both threads
  task all_tags();
    rn_instr branches[$];
    both_idle();
    for (int thread = 0; thread < 2; thread++) begin
      use_thread(thread);
      void'(op(UOP_DIVU, 9, 4, 3));
      for (int i = 0; i < BR_MASK_W / 2; i++) branches.push_back(branch(UOP_BNE, 9, 9, 1'b0));
      group_end();
      wait_idle();
    end
    use_thread(0);
    env.run_until_idle();
    begin
      int last_taken = -1;
      int first_resolved = -1;
      foreach (branches[i]) begin
        rn_uop uop;
        if (!done(branches[i])) return;
        uop = branches[i].first();
        if (uop.dispatch_cycle > last_taken) last_taken = uop.dispatch_cycle;
        if (first_resolved < 0 || uop.resolve_cycle < first_resolved) first_resolved = uop.resolve_cycle;
      end
      require(last_taken < first_resolved, "all sixteen branch tags in flight at once");
    end
  endtask

  virtual task run();
    logic [APB_DATA_W-1:0] count;
    rn_apb_access access;
    env.start($urandom_range(8, 3));
    if (book.stop) return;
    both_registers(1, 64'h0000_0000_6000_0000);
    both_registers(2, random_value());
    both_registers(3, random_value() | 64'h1);
    both_registers(4, 64'hf000_0000_0000_0000 | random_value());
    env.run_until_idle();
    apb_access(1'b1, CNT_CORR, '0, access);
    for (int repeat_index = 0; repeat_index < 2 && !book.stop; repeat_index++)
      for (int kind = EVENT_KILL; kind <= EVENT_ERROR && !book.stop; kind++) beside(event_e'(kind));
    if (book.stop) return;
    all_tags();
    env.run_cycles(20);
    read_register(CNT_CORR, count);
    if (count != APB_DATA_W'(flips))
      book.error($sformatf("CNT_CORR %0d after %0d single-bit flips, each read once", count, flips));
    env.figure("smt_flush_beside_rounds", real'(rounds), "rounds");
  endtask

  virtual function void final_check();
    env.check_no_leaks();
  endfunction
endclass

// REGISTER REUSE ACROSS THREADS
// A one-thread flush frees the destinations of thread 0's ops, and the
// first group of thread 1 after it gets them with a LIFO free list.
class rn_test_smt_reg_reuse extends rn_smt_test;
  localparam int ROUNDS = 12;
  rn_instr anchor;
  int flush_offset;
  int flush_cycle;
  bit release_other;
  int reused;
  int at_once;

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    if (!knobs.randomize() with {
          retire_width == 8;
          rob_size == 256;
          mispredict_pct == 0;
          flush_per_10k == 0;
          preg_lifo == 1;
        })
      book.fatal("knobs do not randomize");
    void'(start_threads());
  endfunction

  virtual function void cycle_hook(int cycle);
    rn_uop uop;
    super.cycle_hook(cycle);
    if (anchor == null) return;
    uop = anchor.first();
    if (uop != null && uop.dispatched && uop.dispatch_cycle == cycle && flush_cycle < 0) begin
      flush_cycle = cycle + flush_offset;
      env.robs[0].flush_at.push_back(flush_cycle);
    end
    if (flush_cycle >= 0 && cycle == flush_cycle && release_other) begin
      env.renames[1].paused = 1'b0;
      release_other = 1'b0;
    end
  endfunction

  task round(int index);
    rn_instr mine[$];
    rn_instr writers[$];
    rn_instr readers[$];
    preg_t freed[$];
    int kind = index % 4;

    both_idle();
    env.run_until_idle();
    use_thread(0);
    case (kind)
      0: mine.push_back(load_miss(5, 1, 300));
      1: mine.push_back(op(UOP_DIVU, 5, 4, 3));
      2: mine.push_back(op(UOP_MUL, 5, 2, 3));
      default: mine.push_back(load_hit(5, 1));
    endcase
    for (int i = 0; i < 5; i++) mine.push_back(op_imm(UOP_ADD, 6 + i, 5, 32'(i)));
    group_end();
    wait_idle();
    use_thread(1);
    for (int i = 0; i < 3; i++) writers.push_back(op_imm(UOP_ADD, 20 + i, 2, 32'(index * 8 + i)));
    group_end();
    for (int i = 0; i < 3; i++) readers.push_back(op(UOP_XOR, 24 + i, 20 + i, 2));
    group_end();
    wait_idle();
    use_thread(0);

    env.renames[1].paused = 1'b1;
    release_other = 1'b1;
    anchor = mine[0];
    flush_offset = 2 + (index + $urandom_range(7)) % 8;
    flush_cycle = -1;
    env.run_until_idle();
    anchor = null;
    if (book.stop) return;

    foreach (mine[i]) foreach (mine[i].uops[j])
      if (mine[i].uops[j].flushed && mine[i].uops[j].fields.dest_tag != '0)
        freed.push_back(mine[i].uops[j].fields.dest_tag);
    foreach (writers[i]) begin
      rn_uop uop;
      if (!done(writers[i])) return;
      uop = writers[i].first();
      foreach (freed[k])
        if (freed[k] == uop.fields.dest_tag) begin
          reused++;
          if (uop.dispatch_cycle == flush_cycle + 2) at_once++;
        end
    end
    foreach (readers[i]) void'(done(readers[i]));
  endtask

  virtual task run();
    env.start($urandom_range(8, 3));
    if (book.stop) return;
    both_registers(1, 64'h0000_0000_7000_0000);
    both_registers(2, random_value());
    both_registers(3, random_value() | 64'h1);
    both_registers(4, random_value());
    for (int index = 0; index < ROUNDS && !book.stop; index++) round(index);
    env.run_until_idle();
    env.figure("smt_reg_reuse_registers", real'(reused), "registers");
    env.figure("smt_reg_reuse_taken_at_once", real'(at_once), "registers");
    require(at_once > 0, "a register freed by the flush handed to thread 1 in F + 2");
  endtask

  virtual function void final_check();
    env.check_no_leaks();
  endfunction
endclass

// WRITE SLOT OF A FLUSHED MULTIPLY
// Thread 0 sends one multiply after a burst of thread 1's ALU ops and is
// flushed at every offset from its dispatch to the cycle after its completion.
// No other multiply or divide is in flight, so the flushed multiply's slot
// must be given back and the MDU write-slot table must be empty from F + 2
// for as long as that slot could stay reserved. The table is read through
// u_dut.u_wbsched.wbs_mdu_slot_busy.
class rn_test_smt_flush_slot extends rn_smt_test;
  localparam int PROBE_FROM = 2;
  localparam int PROBE_TO = MUL_SLOT_OFS + 1;

  rn_instr anchor;
  int anchor_offset;
  int flush_offset;  // of the current run, from the multiply's dispatch
  int flush_cycle = -1;
  int select_offset = -1;  // from dispatch, in the run without a flush
  int rounds;
  int probes;

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void cycle_hook(int cycle);
    rn_uop uop;
    super.cycle_hook(cycle);
    if (flush_cycle >= 0 && cycle >= flush_cycle + PROBE_FROM && cycle <= flush_cycle + PROBE_TO)
      check_table(cycle);
    if (anchor == null || anchor_offset <= 0) return;
    uop = anchor.first();
    if (uop == null || !uop.dispatched || uop.dispatch_cycle != cycle) return;
    flush_cycle = cycle + anchor_offset;
    env.robs[0].flush_at.push_back(flush_cycle);
    anchor_offset = 0;
  endfunction

  function void check_table(int cycle);
    logic [WBS_SLOTS-1:0] busy = env.backdoor.mdu_slot_busy();
    probes++;
    if (busy != '0)
      book.error($sformatf("flush %0d cycles after the multiply's dispatch: MDU write slots %b busy in F + %0d",
                           flush_offset, busy, cycle - flush_cycle));
  endfunction

  // One run. An offset of zero runs without a flush.
  task run_once(int offset, output rn_instr mine);
    both_idle();
    use_thread(1);
    for (int i = 0; i < 24; i++) void'(op_imm(UOP_ADD, 10 + i % 16, 2, 32'(i)));
    wait_idle();
    use_thread(0);
    wait_cycles(4);
    mine = op(UOP_MUL, 6, 2, 3);
    group_end();
    wait_idle();
    anchor = mine;
    anchor_offset = offset;
    flush_offset = offset;
    flush_cycle = -1;
    env.run_until_idle();
    while (flush_cycle >= 0 && env.cycle <= flush_cycle + PROBE_TO && !env.stopped()) env.step();
    anchor = null;
  endtask

  virtual task run();
    rn_instr clean;
    rn_uop uop;
    int span;

    env.start($urandom_range(8, 3));
    if (book.stop) return;
    both_registers(2, random_value());
    both_registers(3, random_value());

    run_once(0, clean);
    if (book.stop || !done(clean)) return;
    uop = clean.first();
    select_offset = select_of(uop) - uop.dispatch_cycle;
    span = uop.complete_cycle - uop.dispatch_cycle;
    book.note($sformatf("multiply selected %0d cycles after dispatch", select_offset));

    for (int offset = 1; offset <= span + 1; offset++) begin
      rn_instr mine;
      int seen = probes;
      run_once(offset, mine);
      if (book.stop) return;
      rounds++;
      uop = mine.first();
      if (flush_cycle < 0) book.error($sformatf("flush %0d cycles after dispatch was not scheduled", offset));
      else if (probes - seen != PROBE_TO - PROBE_FROM + 1)
        book.error($sformatf("flush %0d cycles after dispatch: %0d probes of the table", offset, probes - seen));
      if (uop != null && uop.completed && uop.complete_cycle >= flush_cycle)
        book.error($sformatf("flush %0d cycles after dispatch: the multiply completes in %0d, flush in %0d",
                             offset, uop.complete_cycle, flush_cycle));
      if (uop != null && !uop.completed && !uop.flushed)
        book.error($sformatf("flush %0d cycles after dispatch: the multiply neither completed nor flushed",
                             offset));
    end
    env.run_until_idle();
    env.figure("smt_flush_slot_rounds", real'(rounds), "rounds");
    env.figure("smt_flush_slot_select_offset", real'(select_offset), "cycles");
    // The partitions see the flush one cycle after its request
    require(select_offset >= 2 && select_offset <= span, "a flush request in the cycle before the multiply's select");
  endtask

  virtual function void final_check();
    env.check_no_leaks();
  endfunction
endclass

function automatic rn_test create_smt_test(string name, rn_env env);
  case (name)
    "smt_fair_select": begin
      rn_test_smt_fair_select test = new(env);
      return test;
    end
    "smt_corr_bound": begin
      rn_test_smt_corr_bound test = new(env);
      return test;
    end
    "smt_div_bound": begin
      rn_test_smt_div_bound test = new(env);
      return test;
    end
    "smt_reserve_stall": begin
      rn_test_smt_reserve_stall test = new(env);
      return test;
    end
    "smt_reserve_zero": begin
      rn_test_smt_reserve_zero test = new(env);
      return test;
    end
    "smt_reserve_apb": begin
      rn_test_smt_reserve_apb test = new(env);
      return test;
    end
    "smt_chain_other": begin
      rn_test_smt_chain test = new(env, 1'b0);
      return test;
    end
    "smt_chain_flush": begin
      rn_test_smt_chain test = new(env, 1'b1);
      return test;
    end
    "smt_flush_position": begin
      rn_test_smt_flush_position test = new(env);
      return test;
    end
    "smt_flush_beside": begin
      rn_test_smt_flush_beside test = new(env);
      return test;
    end
    "smt_reg_reuse": begin
      rn_test_smt_reg_reuse test = new(env);
      return test;
    end
    "smt_flush_slot": begin
      rn_test_smt_flush_slot test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
