// FLUSH TESTS
typedef enum int {
  ANCHOR_TAKE,   // flush counted from the planned take of the target group
  ANCHOR_FILL,   // from the first offer of the target's fill notice
  ANCHOR_CANCEL  // from the target load's address cycle
} flush_anchor_e;

class rn_flush_round;
  string kind;
  int offset;
  int variant;
  bit second;  // a second flush in F + 1
  flush_anchor_e anchor = ANCHOR_TAKE;
  int latency = -1;  // fill latency of a missing target

  int take_cycle = -1;  // planned take of the target group
  int flush_cycle = -1;  // F
  int last_flush = -1;  // F, or F + 1 with a second flush
  int done_cycle = -1;  // completion of the target when the flush misses it
  bit post_pushed;
  rn_instr target;
  rn_instr items[string];
  rn_instr post[string];
  rn_instr late[string];
  rn_uop flushed[$];  // uops of the round removed by the flush, oldest first
endclass

class rn_test_flush extends rn_test;
  localparam int ROUND_LIMIT = 400;  // cycles from the target group to its flush

  rn_flush_round current;
  rn_flush_round rounds[$];
  bit valid_at[int];  // ren_dsp_valid by cycle
  bit ready_at[int];
  int pc_cycle[$];  // every PC request seen
  int pc_port[$];
  rob_idx_t pc_rob[$];
  int divide_latency = -1;  // take to completion of the reference divide
  int checked;
  int probe_checks;
  int worst_take_gap;  // last flush to the take of the post-flush group
  int worst_read_gap;  // last flush to the completion of its first reader

  // MDU write-slot table, divider claim and slot give-back by cycle (probe)
  logic [WBS_SLOTS-1:0] busy_log[int];
  slot_claim_t claim_log[int];
  logic [WBS_SLOTS-1:0] free_log[int];

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    if (!knobs.randomize() with {
          preg_lifo == 1;
          retire_width == 8;
          rob_size >= 128;
        })
      book.fatal("knobs do not randomize");
  endfunction

  // PORT LOG
  virtual function void cycle_hook(int cycle);
    if (env.in_reset) return;
    busy_log[cycle] = env.backdoor.mdu_slot_busy();
    claim_log[cycle] = env.backdoor.mdu_div_claim();
    free_log[cycle] = env.backdoor.mdu_slot_free();
    valid_at[cycle] = env.vif.ren_dsp_valid;
    ready_at[cycle] = env.sample_ready[0];
    for (int port = 0; port < NUM_BR_ALU; port++)
    if (env.sample_pc_req[port].valid) begin
      pc_cycle.push_back(cycle);
      pc_port.push_back(port);
      pc_rob.push_back(env.sample_pc_req[port].rob_idx);
    end
    if (current != null) round_hook(cycle);
  endfunction

  // Places flushes that count from a visible event and hands over the
  // post-flush program in the last flush cycle of the round
  function void round_hook(int cycle);
    rn_uop target = current.target != null ? current.target.first() : null;
    if (current.flush_cycle < 0 && target != null && target.lsu_requests == 1
        && target.last_lsu_request == cycle) begin
      if (current.anchor == ANCHOR_FILL)
        set_flush(current, cycle + current.latency + current.offset);
      else if (current.anchor == ANCHOR_CANCEL) set_flush(current, cycle + current.offset);
    end
    if (cycle == current.flush_cycle && env.rob.flush_driven) note_flushed();
    if (cycle == current.last_flush && env.rob.flush_driven && !current.post_pushed) begin
      push_post(current);
      current.post_pushed = 1'b1;
    end else if (cycle == current.flush_cycle && current.second && env.rob.flush_driven) begin
      // Offered in the second flush cycle and removed by it
      current.items["sacrificed"] = op_imm(UOP_ADD, 15, 1, 32'd1);
      group_end();
    end
    if (current.post_pushed && cycle >= current.last_flush + 2 && cycle <= current.last_flush + 4)
      check_slots_clear(cycle);
  endfunction

  function void set_flush(rn_flush_round round, int cycle);
    round.flush_cycle = cycle;
    round.last_flush  = round.second ? cycle + 1 : cycle;
    env.rob.flush_at.push_back(cycle);
    if (round.second) env.rob.flush_at.push_back(cycle + 1);
  endfunction

  function void note_flushed();
    foreach (current.items[name]) begin
      rn_instr item = current.items[name];
      foreach (item.uops[i]) if (item.uops[i].flushed) current.flushed.push_back(item.uops[i]);
    end
    current.flushed.sort(u) with (u.seq);
  endfunction

  // The write-slot table and the divider are empty from F + 2 until the
  // post-flush divide is selected (probe, hierarchical path in rn_tb)
  function void check_slots_clear(int cycle);
    logic [WBS_SLOTS-1:0] busy = env.backdoor.mdu_slot_busy();
    slot_claim_t claim = env.backdoor.mdu_div_claim();
    probe_checks++;
    if (busy != '0 || claim.valid)
      book.error($sformatf(
                 "%s: cycle F + %0d of the last flush, MDU write slots %b busy, divider claim %0d",
                 round_name(current),
                 cycle - current.last_flush,
                 busy,
                 claim.valid
                 ));
  endfunction

  // PROGRAM HELPERS
  task run_to(int cycle);
    while (env.cycle < cycle && !env.stopped()) env.step();
  endtask

  // Items added after this returns form a group offered two cycles later
  task settle();
    env.run_until_idle();
    env.run_cycles(2);
  endtask

  function rn_flush_round new_round(string kind, int offset, int variant = 0, bit second = 0);
    rn_flush_round round = new();
    round.kind = kind;
    round.offset = offset;
    round.variant = variant;
    round.second = second;
    return round;
  endfunction

  static function string round_name(rn_flush_round round);
    return $sformatf("%s offset %0d variant %0d%s", round.kind, round.offset, round.variant,
                     round.second ? " double" : "");
  endfunction

  function void base_registers();
    set_register(1, 64'h0000_0000_1000_0000 + 64'(8 * $urandom_range(4095)));
    set_register(2, random_value());
    set_register(3, 64'h7fff_ffff_ffff_fff1);
    set_register(4, 64'd3);
    set_register(5, random_value());
    set_register(12, random_value() | 64'h1);
  endfunction

  // The post-flush program. A slow divide takes the oldest freed
  // destination first, so a stale wakeup or write of that tag would reach
  // its consumers. The second op reads the registers as the flush left them.
  function void push_post(rn_flush_round round);
    string kind = round.kind;
    round.post["A"] = op(UOP_DIVU, 8, 3, 4);
    round.post["B"] = op_imm(UOP_ADD, 7, 5, 32'd3);
    if (kind inside {"branch", "kill_cancel"}) round.post["P"] = op_imm(UOP_JALR, 5, 8, 32'd16);
    else if (kind == "mul") round.post["P"] = op(UOP_MUL, 5, 8, 2);
    else if (kind == "div") round.post["P"] = op(UOP_DIVU, 5, 8, 4);
    else if (kind inside {"load_hit", "load_fill"}) begin
      round.post["P"] = op_imm(UOP_LD, 5, 8, 32'd8);
      round.post["P"].outcome = OUTCOME_HIT;
    end else if (kind == "store") round.post["P"] = store(UOP_SD, 8, 2, 32'd16);
    else round.post["P"] = op(UOP_XOR, 5, 8, 2);
    round.post["C"] = op(UOP_ADD, 9, 5, 7);
    round.post["M1"] = op(UOP_MUL, 13, 2, 12);
    if (kind != "store") round.post["M2"] = op(UOP_MULHU, 14, 12, 2);
    group_end();
  endfunction

  // Registers written before and after the flush, read again later
  function void push_late(rn_flush_round round);
    round.late["E"] = op(UOP_XOR, 10, 8, 9);
    round.late["G"] = op(UOP_SUB, 11, 5, 7);
    round.late["H"] = op(UOP_ADD, 6, 6, 13);
    group_end();
  endfunction

  // ROUNDS
  // The target group is taken in T = take_cycle, so the target is selected
  // in T + 3 in the idle cluster.
  task run_round(rn_flush_round round);
    int start;
    settle();
    if (env.stopped()) return;
    current = round;
    rounds.push_back(round);
    start = env.cycle;
    round.take_cycle = start + 2;
    build_target(round);
    if (round.anchor == ANCHOR_TAKE) set_flush(round, round.take_cycle + round.offset);
    while (!round.post_pushed && !env.stopped() && env.cycle < start + ROUND_LIMIT) env.step();
    if (!round.post_pushed) book.error({round_name(round), ": case not reached, no flush"});
    env.run_until_idle();
    push_late(round);
    env.run_until_idle();
    current = null;
    check_round(round);
  endtask

  function void build_target(rn_flush_round round);
    string kind = round.kind;
    case (kind)
      "alu": begin
        round.target = op_imm(UOP_ADD, 5, 2, 32'($urandom_range(4095)));
        round.items["D"] = op(UOP_XOR, 6, 5, 2);
        round.done_cycle = round.take_cycle + 6;
      end
      "branch": begin
        // PC ops without a producer to follow take the two branch partitions
        // in turn, so a leading AUIPC moves the branch to the other one
        if (round.variant % 2 == 1) round.items["filler"] = op_imm(UOP_AUIPC, 11, 0, 32'h1000);
        round.target = branch(round.variant / 2 == 1 ? UOP_BEQ : UOP_BNE, 0, 0,
                              round.variant / 2 == 1);
        round.items["D"] = shadow(op_imm(UOP_ADD, 6, 2, 32'd1));
        round.done_cycle = round.take_cycle + 6;
      end
      "mul": begin
        round.target = op(UOP_MUL, 5, 2, 12);
        round.items["D"] = op_imm(UOP_ADD, 6, 5, 32'd1);
        round.done_cycle = round.take_cycle + 9;
      end
      "div": begin
        round.target = op(UOP_DIVU, 5, 3, 4);
        round.items["D"] = op_imm(UOP_ADD, 6, 5, 32'd1);
        round.done_cycle = round.take_cycle + divide_latency;
      end
      "load_hit": begin
        round.target = op_imm(UOP_LD, 5, 1, 32'(8 * $urandom_range(255)));
        round.target.outcome = OUTCOME_HIT;
        round.items["D"] = op_imm(UOP_ADD, 6, 5, 32'd1);
        round.done_cycle = round.take_cycle + 9;
      end
      "load_fill": begin
        round.anchor  = ANCHOR_FILL;
        round.latency = 6;
        round.target  = op_imm(UOP_LD, 5, 1, 32'(8 * $urandom_range(255)));
        round.target.outcome = OUTCOME_MISS;
        round.target.fill_latency = round.latency;
        round.target.fill_other = round.variant;
        round.items["D"] = op_imm(UOP_ADD, 6, 5, 32'd1);
        round.done_cycle = round.take_cycle + 5 + round.latency + 3;
      end
      "store": begin
        round.target = store(UOP_SD, 1, 2, 32'(8 * $urandom_range(255)));
        round.items["D"] = op_imm(UOP_ADD, 6, 2, 32'd5);
        round.done_cycle = round.take_cycle + 6;
      end
      default: begin
        // A miss whose cancel meets the kill of a branch behind three ALU
        // ops, in F (offset 4) or in F + 1 (offset 3)
        round.anchor  = ANCHOR_CANCEL;
        round.latency = round.variant == 0 ? 4 : 8;
        round.target  = op_imm(UOP_LD, 5, 1, 32'(8 * $urandom_range(255)));
        round.target.outcome = OUTCOME_MISS;
        round.target.fill_latency = round.latency;
        round.items["C"]  = op_imm(UOP_ADD, 6, 5, 32'd1);
        round.items["X1"] = op_imm(UOP_ADD, 10, 1, 32'd4);
        round.items["X2"] = op_imm(UOP_ADD, 11, 10, 32'd4);
        round.items["X3"] = op_imm(UOP_ADD, 12, 11, 32'd4);
        round.items["B"]  = branch(UOP_BEQ, 12, 12, 1'b1);
        group_end();
        round.items["G"] = shadow(op_imm(UOP_ADD, 7, 6, 32'd1));
        round.done_cycle = -1;
      end
    endcase
    round.items["T"] = round.target;
    group_end();
  endfunction

  // CHECKS
  function rn_uop uop_of(rn_instr item, int index = 0);
    if (item == null || item.uops.size() <= index) return null;
    return item.uops[index];
  endfunction

  function int pc_request(rn_uop uop, int first, int last, output int port);
    port = -1;
    if (uop == null) return -1;
    foreach (pc_cycle[i])
    if (pc_rob[i] == uop.fields.rob_idx && pc_cycle[i] >= first && pc_cycle[i] <= last) begin
      port = pc_port[i];
      return pc_cycle[i];
    end
    return -1;
  endfunction

  function void expect_cycle(string what, int seen, int expected);
    if (seen != expected)
      book.error($sformatf("%s: cycle %0d, expected %0d", what, seen, expected));
  endfunction

  function bit all_done(rn_flush_round round);
    foreach (round.post[name]) if (!done(round.post[name])) return 1'b0;
    foreach (round.late[name]) if (!done(round.late[name])) return 1'b0;
    return 1'b1;
  endfunction

  virtual function void check_round(rn_flush_round round);
    string where = round_name(round);
    rn_uop target = uop_of(round.target);
    int f = round.flush_cycle;
    int last = round.last_flush;
    int taken;
    int port;
    if (!round.post_pushed || target == null) return;

    // The case is placed as planned
    if (round.anchor != ANCHOR_FILL && round.offset == 0) begin
      if (!valid_at.exists(f) || !valid_at[f])
        book.error({where, ": case not reached, the target group is not offered in F"});
      if (target.dispatched && target.dispatch_cycle != f)
        book.error({where, ": case not reached, the target group taken before F"});
    end else if (target.dispatch_cycle != round.take_cycle) begin
      book.error($sformatf("%s: case not reached, target taken in %0d, planned %0d", where,
                           target.dispatch_cycle, round.take_cycle));
      return;
    end

    // The target is removed exactly when the flush comes no later than its completion
    if (round.done_cycle >= 0 && f > round.done_cycle) begin
      if (!target.completed || target.flushed)
        book.error({where, ": the target completed before F but is gone"});
      else expect_cycle({where, " target completes"}, target.complete_cycle, round.done_cycle);
    end else if (!target.flushed || target.completed)
      book.error({where, ": the target was not removed by the flush"});
    if (round.done_cycle >= 0 && f > round.done_cycle && !target.completed) return;

    // Visible events before the flush
    case (round.kind)
      "branch": begin
        int select = round.take_cycle + 3;
        int seen = pc_request(target, round.take_cycle, last + 1, port);
        if (f >= select) begin
          expect_cycle({where, " PC request"}, seen, select);
          round.items["T"].label = $sformatf("ALU%0d", port);
        end else if (f == select - 1) begin
          if (seen >= 0) expect_cycle({where, " PC request in F + 1"}, seen, select);
          if (seen >= 0) round.items["T"].label = $sformatf("ALU%0d", port);
        end else if (seen >= 0) book.error({where, ": PC request of a branch flushed before select"});
        if (f > round.done_cycle) expect_cycle({where, " resolution"}, target.resolve_cycle,
                                               round.done_cycle);
        else if (target.resolved) book.error({where, ": the flushed branch resolved"});
      end
      "load_hit", "store": begin
        int address = round.take_cycle + 5;
        if (f > address) begin
          expect_cycle({where, " address cycle"}, target.last_lsu_request, address);
          if (round.kind == "store")
            expect_cycle({where, " store data"}, uop_of(round.target, 1).std_cycle, address);
        end else begin
          if (target.lsu_requests != 0) book.error({where, ": request made in or after F"});
          if (round.kind == "store" && uop_of(round.target, 1).std_count != 0)
            book.error({where, ": store data sent in or after F"});
        end
      end
      "load_fill": begin
        int notice = target.last_lsu_request + round.latency;
        expect_cycle({where, " address cycle"}, target.last_lsu_request, round.take_cycle + 5);
        if (f > notice) expect_cycle({where, " notice taken"}, target.fill_taken_cycle, notice);
        else if (target.fill_taken_cycle >= 0)
          book.error({where, ": fill notice taken in or after F"});
      end
      "kill_cancel": begin
        rn_uop owner = uop_of(round.items["B"]);
        int a = target.last_lsu_request;
        expect_cycle({where, " address cycle"}, a, round.take_cycle + 5);
        expect_cycle({where, " branch selected"}, pc_request(owner, a, a + 1, port), a + 1);
        if (owner.resolved || owner.killed || !owner.flushed)
          book.error({where, ": the branch was not removed by the flush"});
        if (uop_of(round.items["C"]).completed) book.error({where, ": the load's consumer completed"});
      end
      default: ;
    endcase

    // Post-flush program
    if (!all_done(round)) return;
    taken = uop_of(round.post["A"]).dispatch_cycle;
    if (!valid_at.exists(last + 1) || !valid_at[last + 1])
      book.error({where, ": no group offered in F + 1"});
    expect_cycle({where, " post-flush group taken"}, taken, last + 2);
    expect_cycle({where, " post-flush reader completes"}, uop_of(round.post["B"]).complete_cycle,
                 taken + 6);
    if (taken - last > worst_take_gap) worst_take_gap = taken - last;
    if (uop_of(round.post["B"]).complete_cycle - last > worst_read_gap)
      worst_read_gap = uop_of(round.post["B"]).complete_cycle - last;
    expect_cycle({where, " post-flush multiply completes"}, uop_of(round.post["M1"]).complete_cycle,
                 taken + 10);
    if (round.post.exists("M2"))
      expect_cycle({where, " second post-flush multiply completes"},
                   uop_of(round.post["M2"]).complete_cycle, taken + 11);
    expect_cycle({where, " post-flush divide completes"}, uop_of(round.post["A"]).complete_cycle,
                 taken + divide_latency);
    foreach (round.flushed[i])
    if (round.flushed[i].fields.dest_tag != '0) begin
      if (uop_of(round.post["A"]).fields.dest_tag != round.flushed[i].fields.dest_tag)
        book.error($sformatf("%s: case not reached, the post-flush divide got register %0d, not %0d",
                             where, uop_of(round.post["A"]).fields.dest_tag,
                             round.flushed[i].fields.dest_tag));
      break;
    end
    checked++;
  endfunction

  // Probe queries, for the R1 slot in absolute cycles
  function bit slot_busy(int cycle, int slot);
    if (!busy_log.exists(cycle) || slot < cycle || slot >= cycle + WBS_SLOTS) return 1'b0;
    return busy_log[cycle][slot-cycle];
  endfunction

  function int claim_cycle(int first, int last, int slot);
    for (int cycle = first; cycle <= last; cycle++)
    if (claim_log.exists(cycle) && claim_log[cycle].valid && cycle + claim_log[cycle].offset == slot)
      return cycle;
    return -1;
  endfunction

  function int release_cycle(int first, int last, int slot);
    for (int cycle = first; cycle <= last; cycle++)
    if (free_log.exists(cycle) && slot >= cycle && slot < cycle + WBS_SLOTS
        && free_log[cycle][slot-cycle])
      return cycle;
    return -1;
  endfunction

  // Take to completion of a divide of x3 by x4 in the idle cluster
  task measure_divide();
    rn_instr item;
    settle();
    item = op(UOP_DIVU, 8, 3, 4);
    group_end();
    env.run_until_idle();
    if (done(item)) divide_latency = item.first().complete_cycle - item.first().dispatch_cycle;
    env.figure("flush_reference_divide_cycles", real'(divide_latency), "cycles");
    if (divide_latency < 8) book.error("the reference divide is too short to place flushes in it");
  endtask

  function void require_probes(int rounds_run);
    require(probe_checks >= 3 * rounds_run, "the write-slot table probed after every flush");
  endfunction
endclass

// FLUSH IN EVERY PIPELINE POSITION
class rn_test_flush_cases extends rn_test_flush;
  int planned;

  function new(rn_env env);
    super.new(env);
  endfunction

  task run_case(string kind, int offset, int variant = 0, bit second = 0);
    rn_flush_round item = new_round(kind, offset, variant, second);
    planned++;
    run_round(item);
  endtask

  virtual task body();
    int divide_offsets[$];
    base_registers();
    measure_divide();
    if (env.stopped()) return;

    // Take, DS1, DS2, SC, RR, EX, R1 and R2 of an ALU op
    for (int offset = 0; offset <= 7; offset++) run_case("alu", offset);

    // Branches on both branch ALUs, mispredicted (kill in F at offset 6 and
    // in F + 1 at offset 5) and predicted (clear)
    for (int offset = 0; offset <= 7; offset++)
      for (int variant = 0; variant < 4; variant++) run_case("branch", offset, variant);

    // A multiply from its take through every stage to R2
    for (int offset = 0; offset <= 10; offset++) run_case("mul", offset);

    // The divider from select to its completion
    divide_offsets = '{0, 2, 3, 4, 5, 6, 8};
    for (int offset = 10; offset < divide_latency - 4; offset += 7) divide_offsets.push_back(offset);
    for (int offset = divide_latency - 4; offset <= divide_latency + 1; offset++)
      divide_offsets.push_back(offset);
    foreach (divide_offsets[i]) run_case("div", divide_offsets[i]);

    // A load from select (3) through A (5) to A + 4 (9), and after it
    for (int offset = 0; offset <= 10; offset++) run_case("load_hit", offset);

    // A missed load around its fill: notice offered in F + 1 (-1), notice
    // pending in F (0), data in F + 1 (1), data in F (2), R1 in F (3), R2 in F (4)
    for (int offset = -1; offset <= 4; offset++) run_case("load_fill", offset, offset % 2 == 0);

    // Store address and store data from take to R2
    for (int offset = 0; offset <= 7; offset++) run_case("store", offset);

    // Kill and cancel in F (offset 4) and in F + 1 (offset 3)
    for (int variant = 0; variant < 2; variant++) begin
      run_case("kill_cancel", 4, variant);
      run_case("kill_cancel", 3, variant);
    end

    // Two flushes in consecutive cycles
    run_case("alu", 0, 0, 1);
    run_case("alu", 5, 0, 1);
    run_case("mul", 6, 0, 1);
    run_case("load_hit", 7, 0, 1);
    run_case("branch", 5, 2, 1);
  endtask

  virtual function void final_check();
    bit seen[string];
    foreach (rounds[i])
    if (rounds[i].kind == "branch" && rounds[i].offset >= 3 && !rounds[i].second)
      seen[$sformatf("%0d %s", rounds[i].offset, rounds[i].target.label)] = 1'b1;
    for (int offset = 3; offset <= 7; offset++)
      for (int port = 0; port < NUM_BR_ALU; port++)
        require(seen.exists($sformatf("%0d ALU%0d", offset, port)),
                $sformatf("a branch on ALU%0d flushed at offset %0d", port, offset));
    require(checked == planned, $sformatf("%0d of %0d rounds checked", checked, planned));
    require(book.flush_with_kill >= 4 + 4 + 1, "a mispredict due in F or F + 1");
    require_probes(planned);
    $display("RN_INFO groups taken in a flush cycle %0d, PC requests of removed ops %0d",
             book.flush_cycle_takes, env.frontend.doomed_requests);
    env.figure("flush_to_dispatch_cycles", real'(worst_take_gap), "cycles");
    env.figure("flush_to_first_completion_cycles", real'(worst_read_gap), "cycles");
  endfunction
endclass

// FLUSH RIGHT AFTER RESET AND AFTER REGISTER-FILE INITIALIZATION
class rn_test_flush_reset extends rn_test_flush;
  int ready_offset = -1;
  int cases;

  function new(rn_env env);
    super.new(env);
  endfunction

  // A group offered through the reset and removed by the flush
  function void reset_program(rn_flush_round round);
    round.items["sacrificed"] = op_imm(UOP_ADD, 15, 1, 32'd1);
    group_end();
  endfunction

  task reset_round(int variant);
    rn_flush_round round = new_round("reset", variant, variant);
    int release_at;
    int hold = $urandom_range(5, 2);
    env.run_until_idle();
    current = round;
    rounds.push_back(round);
    reset_program(round);
    release_at = env.cycle + hold + 1;
    set_flush(round, variant == 0 ? release_at : release_at + ready_offset);
    env.reset_dut(hold, 1'b0);
    if (env.release_cycle >= 0 && env.release_cycle != release_at)
      book.error($sformatf("testbench: reset released in %0d, planned %0d", env.release_cycle,
                           release_at));
    while (!round.post_pushed && !env.stopped() && env.cycle < release_at + 100) env.step();
    if (!round.post_pushed) book.error({round_name(round), ": case not reached, no flush"});
    env.run_until_idle();
    push_late(round);
    env.run_until_idle();
    current = null;
    check_reset_round(round, release_at);
  endtask

  function void check_reset_round(rn_flush_round round, int release_at);
    string where = round_name(round);
    int f = round.flush_cycle;
    int taken;
    rn_uop sacrificed = uop_of(round.items["sacrificed"]);
    if (!round.post_pushed || !all_done(round)) return;
    if (sacrificed == null || !sacrificed.flushed || sacrificed.completed)
      book.error({where, ": the group offered before the flush was not removed"});
    if (!valid_at.exists(f) || !valid_at[f]) book.error({where, ": no group offered in F"});
    if (round.variant == 1 && ready_at[f] && sacrificed.dispatch_cycle != f)
      book.error({where, ": ready in F but the offered group not taken"});
    taken = uop_of(round.post["A"]).dispatch_cycle;
    // After a flush in the first cycle the group waits for the
    // initialization, which a flush must not cut short or stretch.
    expect_cycle({where, " post-flush group taken"}, taken,
                 round.variant == 0 ? release_at + ready_offset : f + 2);
    expect_cycle({where, " post-flush reader completes"}, uop_of(round.post["B"]).complete_cycle,
                 taken + 6);
    expect_cycle({where, " post-flush multiply completes"}, uop_of(round.post["M1"]).complete_cycle,
                 taken + 10);
    cases++;
  endfunction

  virtual task run();
    env.start($urandom_range(8, 3));
    run_to(env.cycle + 2);
    while (env.first_ready_cycle < 0 && !env.stopped() && env.cycle < env.release_cycle + 100)
      env.step();
    ready_offset = env.first_ready_cycle - env.release_cycle;
    base_registers();
    measure_divide();
    for (int round = 0; round < 3; round++) begin
      reset_round(0);
      reset_round(1);
    end
    env.run_until_idle();
    if (!book.stop) final_check();
  endtask

  virtual function void final_check();
    require(ready_offset >= rn_env::INIT_CYCLES, "dispatch ready measured after the first reset");
    require(cases == 6, $sformatf("%0d of 6 reset rounds checked", cases));
    require_probes(6);
  endfunction
endclass


// WRITE-SLOT GIVE-BACK
// A long divide claims its R1 slot 15 cycles ahead, and a short one three
// cycles after its select. The rounds are placed around those claims, so
// that a killed multiply's slot is wanted by a later claim and a killed
// divide's slot by a later multiply, and the ports show who took the slot.
// A squashed multiply's slot cannot be wanted by any later claim, so that
// round relies on the probe alone. The probe reads the write-slot table, the
// divider claim and the give-back through the hierarchical paths
// u_dut.u_wbsched.wbs_mdu_slot_busy, u_dut.u_mdu.mdu_wbs_div_claim and
// u_dut.u_mdu.mdu_wbs_slot_free (sampled in rn_tb).
class rn_test_write_slot_return extends rn_test_flush;
  int short_latency = -1;  // take to completion of the zero-quotient divide after a multiply
  int kill_rounds;
  int squash_rounds;
  int divide_rounds;
  int controls_delayed;

  function new(rn_env env);
    super.new(env);
  endfunction

  // The same MDU partition, a multiply in front of a divide whose quotient
  // is zero, so the divide is selected one cycle after the multiply. A
  // mispredicted branch selected with the multiply kills a second multiply
  // in RR, one cycle before the divide claims the slot of that multiply.
  // Variant 0 has no branch, variant 1 a predicted branch, variant 2 a
  // mispredicted one.
  task multiply_kill(int variant);
    rn_instr front;
    rn_instr divide;
    rn_instr owner;
    rn_instr victim;
    int take;
    int slot;
    int kill;
    string where = $sformatf("killed multiply variant %0d", variant);
    settle();
    take = env.cycle + 2;
    front = op(UOP_MUL, 17, 2, 12);
    divide = op(UOP_DIVU, 9, 4, 3);
    if (variant > 0) owner = branch(UOP_BEQ, 0, 0, variant == 2);
    group_end();
    if (variant > 0) begin
      run_to(take);
      victim = op(UOP_MUL, 10, 2, 12);
      if (variant == 2) void'(shadow(victim));
      group_end();
    end
    env.run_until_idle();
    if (!done(front)) return;

    // The victim is taken in take + 2 and selected in take + 5
    slot = take + 2 + 3 + 6;
    kill = take + 6;
    if (variant == 0) begin
      if (!done(divide)) return;
      short_latency = uop_of(divide).complete_cycle - take;
      env.figure("write_slot_short_divide_cycles", real'(short_latency), "cycles");
      require(uop_of(divide).complete_cycle == slot,
              {where, ": the divide ends in the slot of a multiply selected one cycle after it"});
      return;
    end
    expect_cycle({where, " victim taken"}, uop_of(victim).dispatch_cycle, take + 2);
    expect_cycle({where, " branch resolves"}, uop_of(owner).resolve_cycle, kill);
    if (!slot_busy(kill, slot))
      book.error({where, ": case not reached, the victim's slot is not reserved in the kill cycle"});
    if (variant == 1) begin
      if (!done(divide) || !done(victim)) return;
      expect_cycle({where, " victim completes"}, uop_of(victim).complete_cycle, slot);
      // The next free slot after the victim's
      expect_cycle({where, " divide completes"}, uop_of(divide).complete_cycle, slot + 1);
      if (uop_of(divide).complete_cycle > slot) controls_delayed++;
      return;
    end
    if (!uop_of(victim).killed || uop_of(victim).completed)
      book.error({where, ": the victim was not killed"});
    if (release_cycle(kill, kill + 1, slot) < 0)
      book.error({where, ": the victim's slot is not given back in the kill cycle or the next"});
    if (claim_cycle(kill + 1, slot - 3, slot) < 0)
      book.error({where, ": no claim of the given-back slot after the kill"});
    if (done(divide))
      expect_cycle({where, " divide completes in the freed slot"}, uop_of(divide).complete_cycle,
                   slot);
    kill_rounds++;
  endtask

  // A multiply selected in A + 2 on a load that misses reserves A + 8 and
  // is squashed by the cancel in A + 4. The only claim that could want A + 8
  // is made three cycles after a divide's select, in A + 4 at the latest,
  // so the give-back is shown through the probe alone.
  task multiply_squash(int latency);
    rn_instr load_item;
    rn_instr victim;
    int a;
    int slot;
    string where = $sformatf("squashed multiply latency %0d", latency);
    settle();
    load_item = op_imm(UOP_LD, 20, 1, 32'(8 * $urandom_range(255)));
    load_item.outcome = OUTCOME_MISS;
    load_item.fill_latency = latency;
    victim = op(UOP_MUL, 10, 20, 2);
    group_end();
    env.run_until_idle();
    if (!done(load_item) || !done(victim)) return;
    a = uop_of(load_item).last_lsu_request;
    slot = a + 8;
    if (!slot_busy(a + 3, slot))
      book.error({where, ": case not reached, no reservation by the speculative multiply"});
    if (release_cycle(a + 4, a + 5, slot) < 0)
      book.error({where, ": the squashed multiply's slot is not given back in A + 4 or A + 5"});
    for (int cycle = a + 6; cycle < slot; cycle++)
    if (slot_busy(cycle, slot)) begin
      book.error($sformatf("%s: slot A + 8 still reserved in A + %0d", where, cycle - a));
      break;
    end
    expect_cycle({where, " reissued multiply completes"}, uop_of(victim).complete_cycle,
                 uop_of(load_item).fill_taken_cycle + 7);
    squash_rounds++;
  endtask

  // A long divide claims its slot X 15 cycles ahead. A branch on a missed
  // load kills it before a multiply on the correct path is selected in
  // X - 6 for that slot. Variant 0 predicts the branch, variant 1 does not.
  task divide_kill(int variant);
    rn_instr load_item;
    rn_instr owner;
    rn_instr divide;
    rn_instr later;
    int take;
    int slot;
    int kill;
    int latency = divide_latency - 20;
    string where = $sformatf("killed divide variant %0d", variant);
    settle();
    take = env.cycle + 2;
    load_item = op_imm(UOP_LD, 20, 1, 32'(8 * $urandom_range(255)));
    load_item.outcome = OUTCOME_MISS;
    load_item.fill_latency = latency;
    owner = branch(UOP_BEQ, 20, 20, variant == 1);
    group_end();
    run_to(take - 1);
    divide = op(UOP_DIVU, 9, 3, 4);
    if (variant == 1) void'(shadow(divide));
    group_end();
    slot = take + 1 + divide_latency;
    kill = take + 5 + latency + 4;
    run_to(slot - 11);
    later = op(UOP_MUL, 10, 2, 12);
    group_end();
    env.run_until_idle();
    if (!done(later)) return;
    expect_cycle({where, " divide taken"}, uop_of(divide).dispatch_cycle, take + 1);
    expect_cycle({where, " branch resolves"}, uop_of(owner).resolve_cycle, kill);
    expect_cycle({where, " multiply taken"}, uop_of(later).dispatch_cycle, slot - 9);
    if (claim_cycle(take + 4, kill - 1, slot) < 0)
      book.error({where, ": case not reached, the divide claims its slot no earlier than the kill"});
    if (variant == 0) begin
      if (!done(divide)) return;
      expect_cycle({where, " divide completes"}, uop_of(divide).complete_cycle, slot);
      expect_cycle({where, " multiply completes one slot later"}, uop_of(later).complete_cycle,
                   slot + 1);
      if (uop_of(later).complete_cycle > slot) controls_delayed++;
      return;
    end
    if (!uop_of(divide).killed || uop_of(divide).completed)
      book.error({where, ": the divide was not killed"});
    if (release_cycle(kill, kill + 1, slot) < 0)
      book.error({where, ": the divide's slot is not given back in the kill cycle or the next"});
    for (int cycle = kill + 2; cycle < slot - 5; cycle++)
    if (slot_busy(cycle, slot)) begin
      book.error($sformatf("%s: the killed divide's slot still reserved %0d cycles after the kill",
                           where, cycle - kill));
      break;
    end
    expect_cycle({where, " multiply completes in the freed slot"}, uop_of(later).complete_cycle,
                 slot);
    divide_rounds++;
  endtask

  virtual task body();
    base_registers();
    measure_divide();
    if (env.stopped()) return;
    for (int round = 0; round < 3; round++) begin
      for (int variant = 0; variant < 3; variant++) multiply_kill(variant);
      multiply_squash(6 + 4 * round);
      for (int variant = 0; variant < 2; variant++) divide_kill(variant);
    end
  endtask

  virtual function void final_check();
    require(kill_rounds == 3, $sformatf("%0d of 3 killed-multiply rounds checked", kill_rounds));
    require(squash_rounds == 3, $sformatf("%0d of 3 squashed-multiply rounds checked",
                                          squash_rounds));
    require(divide_rounds == 3, $sformatf("%0d of 3 killed-divide rounds checked", divide_rounds));
    require(controls_delayed == 6, "every control round delayed by the slot it keeps");
  endfunction
endclass

function automatic rn_test create_flush_test(string name, rn_env env);
  case (name)
    "flush_cases": begin
      rn_test_flush_cases test = new(env);
      return test;
    end
    "flush_reset": begin
      rn_test_flush_reset test = new(env);
      return test;
    end
    "write_slot_return": begin
      rn_test_write_slot_return test = new(env);
      return test;
    end
    default: return create_corr_test(name, env);
  endcase
endfunction
