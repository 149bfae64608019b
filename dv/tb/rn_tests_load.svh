// LOAD SPECULATION TESTS
typedef int cycle_q[$];

class rn_test_load extends rn_test;
  int pc_log[int][$];  // PC request cycles by micro-op sequence number
  int lsu_log[int][$];  // load request cycles by micro-op sequence number
  int port_requests[int];  // by cycle, bit 0 a load on AGU0, bit 1 on AGU1, bits 2 and 3 stores
  int window_requests[$];  // cycles of the load requests of the last four cycles
  int blocked[2][$];  // cycles in which a port must send no load
  int last_load_request[2] = '{-100, -100};
  int granted_a1[2][$];  // A + 1 cycles of the loads granted on each port, sent or not
  bit last_flush;
  int refusals;
  int offered_notices;
  int flush_cycle_refusals;
  bit dispatch_ready[int];  // dsp_ren_ready by cycle

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    if (!knobs.randomize() with {
          preg_lifo == 0;
          retire_width >= 4;
          rob_size >= 128;
        })
      book.fatal("knobs do not randomize");
  endfunction

  // PORT OBSERVATION
  virtual function void cycle_hook(int cycle);
    bit flushing = env.rob.flush_driven;
    bit settled = env.release_cycle >= 0 && cycle - env.release_cycle > rn_env::INIT_CYCLES + 2;
    if (env.in_reset) begin
      last_flush = 1'b0;
      window_requests.delete();
      foreach (granted_a1[port]) granted_a1[port].delete();
      return;
    end

    dispatch_ready[cycle] = env.sample_ready[0];
    for (int port = 0; port < NUM_BR_ALU; port++)
    if (env.sample_pc_req[port].valid && !flushing && !last_flush) begin
      rn_uop uop = book.lookup(env.sample_pc_req[port].rob_idx, 1'b0);
      if (uop != null) pc_log[uop.seq].push_back(cycle);
    end

    // Load grants, with A one cycle later on the corrected path
    for (int port = 0; port < 2; port++) begin
      sel_t grant = env.probe_grant[PART_AGU0+port];
      while (granted_a1[port].size() > 0 && granted_a1[port][0] < cycle)
        void'(granted_a1[port].pop_front());
      if (grant.valid === 1'b1 && grant.kind.is_load)
        granted_a1[port].push_back(cycle + 3 + int'(grant.fix));
    end

    // Fill ready follows the load in A + 1 on its port
    for (int port = 0; port < 2; port++) begin
      if (env.lsu.notice_drive[port].valid && flushing && !env.sample_fill_ready[port])
        flush_cycle_refusals++;
      if (!env.lsu.notice_drive[port].valid || !settled || flushing || last_flush) continue;
      offered_notices++;
      if (last_load_request[port] == cycle - 1 && env.sample_fill_ready[port]
          && env.sample_kill == '0)
        book.error($sformatf("LD%0d takes a fill notice while a load is in A + 1", port));
      // A load granted and then squashed or killed before its request may still hold the
      // port in its A + 1, which the specification leaves open. Such a refusal is let
      // through, and random traffic is left out here.
      if (last_load_request[port] != cycle - 1 && !env.sample_fill_ready[port]
          && !(cycle inside {granted_a1[port]}) && !env.generator.random_enable)
        book.error($sformatf("LD%0d refuses a fill notice with no load in A + 1", port));
      if (!env.sample_fill_ready[port]) begin
        refusals++;
        blocked[port].push_back(cycle + 2);
      end
    end

    // Requests
    while (window_requests.size() > 0 && window_requests[0] < cycle - 3)
      void'(window_requests.pop_front());
    for (int port = 0; port < 2; port++) begin
      lsu_req_t request = env.sample_lsu_req[port];
      rn_uop uop;
      while (blocked[port].size() > 0 && blocked[port][0] < cycle) void'(blocked[port].pop_front());
      if (!request.valid || flushing) continue;
      uop = book.lookup(request.rob_idx, 1'b0);
      if (!request.is_load) begin
        port_requests[cycle] |= 4 << port;
        continue;
      end
      port_requests[cycle] |= 1 << port;
      last_load_request[port] = cycle;
      window_requests.push_back(cycle);
      if (uop != null) lsu_log[uop.seq].push_back(cycle);
      if (blocked[port].size() > 0 && blocked[port][0] == cycle)
        book.error($sformatf(
                   "AGU%0d load request in cycle %0d, selected while a fill notice was pending",
                   port,
                   cycle
                   ));
    end
    if (window_requests.size() > NUM_LD_TRACK)
      book.error($sformatf(
                 "%0d load requests in four cycles, more than the %0d tracker slots",
                 window_requests.size(),
                 NUM_LD_TRACK
                 ));
    last_flush = flushing;
  endfunction

  // QUERIES
  function rn_uop uop_of(rn_instr item, int index = 0);
    if (item == null || item.uops.size() <= index) return null;
    return item.uops[index];
  endfunction

  function cycle_q pc_cycles(rn_instr item);
    cycle_q none;
    rn_uop uop = uop_of(item);
    if (uop == null || !pc_log.exists(uop.seq)) return none;
    return pc_log[uop.seq];
  endfunction

  function cycle_q load_cycles(rn_instr item);
    cycle_q none;
    rn_uop uop = uop_of(item);
    if (uop == null || !lsu_log.exists(uop.seq)) return none;
    return lsu_log[uop.seq];
  endfunction

  function int address_cycle(rn_instr item);
    cycle_q requests = load_cycles(item);
    return requests.size() > 0 ? requests[0] : -1;
  endfunction

  function int completion(rn_instr item, int index = 0);
    rn_uop uop = uop_of(item, index);
    return uop != null && uop.completed ? uop.complete_cycle : -1;
  endfunction

  function int fill_cycle(rn_instr item);
    rn_uop uop = uop_of(item);
    return uop != null ? uop.fill_taken_cycle : -1;
  endfunction

  static function string cycles_text(cycle_q cycles);
    string text = "";
    foreach (cycles[i]) text = {text, i > 0 ? " " : "", $sformatf("%0d", cycles[i])};
    return {"[", text, "]"};
  endfunction

  // EXPECTATIONS
  function void expect_cycle(string what, int seen, int expected);
    if (seen != expected)
      book.error($sformatf("%s: cycle %0d, expected %0d", what, seen, expected));
  endfunction

  function void expect_cycles(string what, cycle_q seen, cycle_q expected);
    if (seen != expected)
      book.error($sformatf("%s: cycles %s, expected %s", what, cycles_text(seen), cycles_text(
                 expected)));
  endfunction

  // PROGRAM HELPERS
  function rn_instr load(int rd, int base, outcome_choice_e outcome, int latency = -1,
                         int other_port = -1);
    rn_instr item = op_imm(
        rn_generator::LOAD_OPS[$urandom_range(
            6
        )],
        rd,
        base,
        32'(8 * $urandom_range(255))
    );
    item.outcome = outcome;
    item.fill_latency = latency;
    item.fill_other = other_port;
    return item;
  endfunction

  function rn_instr jump(int rd, int rs1);
    return op_imm(UOP_JALR, rd, rs1, rn_generator::imm_value_12($urandom_range(4095)));
  endfunction

  function rn_instr alu(int rd, int rs1);
    uop_e uop = rn_test_alu_chain::CHAIN_OPS[$urandom_range(12)];
    if (uop inside {UOP_SUB, UOP_SUBW}) return op(uop, rd, rs1, 2);
    if (uop inside {UOP_SLL, UOP_SRL, UOP_SRA, UOP_SLLW, UOP_SRLW, UOP_SRAW})
      return op_imm(uop, rd, rs1, 32'($urandom_range(31)));
    return op_imm(uop, rd, rs1, rn_generator::imm_value_12($urandom_range(4095)));
  endfunction

  function void base_registers();
    set_register(1, 64'h0000_0000_1000_0000 + 64'(8 * $urandom_range(4095)));
    set_register(2, random_value());
    set_register(3, 64'h7fff_ffff_ffff_fff1);
    set_register(4, 64'd3);
    wait_idle();
  endfunction

  function void require_checks_ran();
    require(offered_notices > 0 || env.lsu.misses == 0, "a fill notice offered");
  endfunction
endclass

// MISS WITH DEPENDENT CHAINS
class rn_load_chain;
  rn_instr loads[$];
  rn_instr levels[3];
  int leaf_kind;  // 0 ALU, 1 multiply, 2 store data, 3 load
  int latency;
endclass

class rn_test_load_miss_chain extends rn_test_load;
  localparam int ROUNDS = 40;
  rn_load_chain chains[$];

  function new(rn_env env);
    super.new(env);
  endfunction

  function void chain_round(int round);
    rn_load_chain chain = new();
    int placement = $urandom_range(3);
    int pair = round % 5 == 4;
    rn_instr leaf;
    chain.latency = round % 4 == 0 ? 4 : (round % 4 == 1 ? $urandom_range(8, 5) : $urandom_range(40, 9));
    chain.leaf_kind = $urandom_range(3);

    chain.loads.push_back(load(5, 1, OUTCOME_MISS, chain.latency, $urandom_range(1)));
    if (pair) chain.loads.push_back(load(9, 1, OUTCOME_MISS, $urandom_range(12, 4), $urandom_range(1)));
    // The dependents ride with the load, follow it closely, or come after its fill
    if (placement == 1) begin
      group_end();
      wait_cycles($urandom_range(8));
    end else if (placement == 2) begin
      group_end();
      wait_cycles(chain.latency + 12);
    end
    chain.levels[0] = pair ? op(UOP_ADD, 6, 5, 9) : alu(6, 5);
    chain.levels[1] = alu(7, 6);
    case (chain.leaf_kind)
      0: leaf = alu(8, 7);
      1: leaf = op(UOP_MUL, 8, 7, 2);
      2: leaf = store(UOP_SD, 1, 7, 32'(8 * $urandom_range(63)));
      default: begin
        leaf = op_imm(UOP_LBU, 8, 7, 32'd0);
        leaf.outcome = OUTCOME_HIT;
      end
    endcase
    chain.levels[2] = leaf;
    group_end();
    wait_idle();
    chains.push_back(chain);
  endfunction

  virtual task body();
    base_registers();
    for (int round = 0; round < ROUNDS; round++) chain_round(round);
  endtask

  virtual function void final_check();
    int worst = -1;
    int figures = 0;
    int minimum_latency = 0;
    foreach (chains[i]) begin
      rn_load_chain chain = chains[i];
      string where = $sformatf("chain %0d", i);
      int fill_at = -1;
      int expected;
      int produced;
      rn_uop first;
      foreach (chain.loads[j]) begin
        int address = address_cycle(chain.loads[j]);
        int filled = fill_cycle(chain.loads[j]);
        if (!done(chain.loads[j])) return;
        if (load_cycles(chain.loads[j]).size() != 1)
          book.error($sformatf("%s: load %0d sent %0d requests", where, j, load_cycles(
                     chain.loads[j]).size()));
        if (filled < 0) begin
          book.error($sformatf("%s: load %0d completed without a fill", where, j));
          return;
        end
        if (j == 0) begin
          expect_cycle({where, " fill notice taken"}, filled, address + chain.latency);
          if (chain.latency == 4 && filled == address + 4) minimum_latency++;
        end
        if (filled > fill_at) fill_at = filled;
      end
      foreach (chain.levels[j]) if (!done(chain.levels[j])) return;

      // First dependent, against the fill data in R1 in Y + 3
      first = uop_of(chain.levels[0]);
      expected = fill_at + 4;
      if (first.dispatch_cycle + 6 > expected) expected = first.dispatch_cycle + 6;
      else begin
        figures++;
        if (first.complete_cycle - (fill_at + 3) > worst) worst = first.complete_cycle - (fill_at + 3);
      end
      expect_cycle({where, " first dependent completes"}, first.complete_cycle, expected);

      // Second level, one cycle later
      produced = completion(chain.levels[1]);
      expected = first.complete_cycle + 1;
      if (uop_of(chain.levels[1]).dispatch_cycle + 6 > expected)
        expected = uop_of(chain.levels[1]).dispatch_cycle + 6;
      expect_cycle({where, " second level completes"}, produced, expected);

      // Third level
      case (chain.leaf_kind)
        0: begin
          expected = produced + 1;
          if (uop_of(chain.levels[2]).dispatch_cycle + 6 > expected)
            expected = uop_of(chain.levels[2]).dispatch_cycle + 6;
          expect_cycle({where, " ALU leaf completes"}, completion(chain.levels[2]), expected);
        end
        1: begin
          expected = produced + 4;
          if (uop_of(chain.levels[2]).dispatch_cycle + 9 > expected)
            expected = uop_of(chain.levels[2]).dispatch_cycle + 9;
          expect_cycle({where, " multiply leaf completes"}, completion(chain.levels[2]), expected);
        end
        2: begin
          expected = produced + 1;
          if (uop_of(chain.levels[2], 1).dispatch_cycle + 6 > expected)
            expected = uop_of(chain.levels[2], 1).dispatch_cycle + 6;
          expect_cycle({where, " store data completes"}, completion(chain.levels[2], 1), expected);
        end
        default: begin
          expected = produced;
          if (uop_of(chain.levels[2]).dispatch_cycle + 5 > expected)
            expected = uop_of(chain.levels[2]).dispatch_cycle + 5;
          expect_cycle({where, " load leaf address"}, address_cycle(chain.levels[2]), expected);
        end
      endcase
    end
    require(minimum_latency > 0, "a fill notice taken in A + 4");
    require(figures > 0, "a dependent waiting for its fill");
    if (figures > 0) begin
      env.figure("miss_fill_to_dependent_cycles", real'(worst), "cycles");
      if (worst > 1)
        book.error($sformatf(
                   "the first dependent completes %0d cycles after the fill data reaches R1, the target is one",
                   worst
                   ));
    end
    require_checks_ran();
  endfunction
endclass

// FORWARDING REPLAY
class rn_replay_round;
  rn_instr load;
  rn_instr child;
  rn_instr grandchild;
  rn_instr leaf;
  rn_instr user;
  int replays;
  bit misses;
endclass

class rn_test_load_replay extends rn_test_load;
  localparam int ROUNDS = 24;
  rn_replay_round rounds[$];

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual task body();
    base_registers();
    for (int round = 0; round < ROUNDS; round++) begin
      rn_replay_round entry = new();
      entry.replays = 1 + round % 3;
      entry.misses = round % 4 == 3;
      entry.load = load(5, 1, OUTCOME_HIT, $urandom_range(9, 4), $urandom_range(1));
      repeat (entry.replays) entry.load.outcomes.push_back(OUTCOME_REPLAY);
      entry.load.outcomes.push_back(entry.misses ? OUTCOME_MISS : OUTCOME_HIT);
      entry.child = jump(6, 5);
      entry.grandchild = jump(7, 6);
      entry.leaf = alu(8, 7);
      entry.user = op(UOP_XOR, 9, 5, 2);
      group_end();
      wait_idle();
      rounds.push_back(entry);
    end

    // Replays on both ports with random dependents
    knobs.replay_pct = 30;
    knobs.miss_pct = 10;
    random_traffic(1500);
  endtask

  virtual function void final_check();
    foreach (rounds[i]) begin
      rn_replay_round entry = rounds[i];
      string where = $sformatf("replay round %0d", i);
      cycle_q requests = load_cycles(entry.load);
      cycle_q child_expected;
      cycle_q grandchild_expected;
      int last;
      int wake;
      if (!done(entry.load) || !done(entry.child) || !done(entry.grandchild) || !done(entry.leaf)
          || !done(entry.user))
        return;
      if (requests.size() != entry.replays + 1) begin
        book.error($sformatf("%s: %0d load requests, expected %0d", where, requests.size(),
                             entry.replays + 1));
        continue;
      end
      // Each reissue is selected in A + 5 and sends in A + 7
      for (int j = 1; j < requests.size(); j++)
        expect_cycle($sformatf("%s: request %0d", where, j), requests[j], requests[j-1] + 7);
      last = requests[requests.size()-1];
      foreach (requests[j]) begin
        child_expected.push_back(requests[j] + 2);
        grandchild_expected.push_back(requests[j] + 3);
      end
      if (entry.misses) begin
        wake = fill_cycle(entry.load);
        child_expected.push_back(wake + 1);
        grandchild_expected.push_back(wake + 2);
        expect_cycle({where, " load completes"}, completion(entry.load), wake + 3);
        expect_cycle({where, " child completes"}, completion(entry.child), wake + 4);
      end else begin
        expect_cycle({where, " load completes"}, completion(entry.load), last + 4);
        expect_cycle({where, " child completes"}, completion(entry.child), last + 5);
      end
      expect_cycles({where, " child PC requests"}, pc_cycles(entry.child), child_expected);
      expect_cycles({where, " grandchild PC requests"}, pc_cycles(entry.grandchild),
                    grandchild_expected);
      expect_cycle({where, " grandchild completes"}, completion(entry.grandchild),
                   completion(entry.child) + 1);
      expect_cycle({where, " leaf completes"}, completion(entry.leaf),
                   completion(entry.grandchild) + 1);
    end
    require(env.lsu.replays > 2 * ROUNDS, "forwarding replays in random traffic");
    require_checks_ran();
  endfunction
endclass

// PROTOCOL MODEL CASES: WAKEUP, FILL AND DISPATCH
class rn_case_round;
  string name;
  int variant;
  rn_instr items[string];
endclass

class rn_test_load_cases extends rn_test_load;
  rn_case_round rounds[$];

  function new(rn_env env);
    super.new(env);
  endfunction

  function rn_case_round start_round(string name, int variant);
    rn_case_round round = new();
    round.name = name;
    round.variant = variant;
    rounds.push_back(round);
    return round;
  endfunction

  // L -> C -> G -> K, all in flight when L misses
  function void miss_grandchild_selected(int variant);
    rn_case_round round = start_round("miss_grandchild_selected", variant);
    round.items["L"] = load(5, 1, OUTCOME_MISS, variant == 0 ? 4 : 9, variant % 2);
    round.items["C"] = jump(6, 5);
    round.items["G"] = jump(7, 6);
    round.items["K"] = jump(8, 7);
    round.items["V"] = op(UOP_XOR, 9, 5, 2);
    group_end();
    wait_idle();
  endfunction

  function void fill_notice_in_cancel_cycle(int variant);
    rn_case_round round = start_round("fill_notice_in_cancel_cycle", variant);
    round.items["L"] = load(5, 1, OUTCOME_MISS, 4, variant);
    round.items["C"] = jump(6, 5);
    round.items["V"] = alu(7, 6);
    group_end();
    wait_idle();
  endfunction

  // L0, L1 and L2 alternate with store addresses, so all three share an AGU
  function void fill_notice_blocked_by_load();
    rn_case_round round = start_round("fill_notice_blocked_by_load", 0);
    round.items["L0"] = load(5, 1, OUTCOME_MISS, 4, 0);
    round.items["S0"] = store(UOP_SD, 1, 2, 32'd512);
    round.items["X1"] = op_imm(UOP_ADD, 10, 1, 32'd8);
    round.items["X2"] = op_imm(UOP_ADD, 11, 10, 32'd8);
    round.items["X3"] = op_imm(UOP_ADD, 12, 11, 32'd8);
    group_end();
    round.items["L1"] = load(13, 12, OUTCOME_HIT);
    round.items["M"] = op(UOP_MUL, 14, 11, 0);
    round.items["S1"] = store(UOP_SD, 1, 2, 32'd1024);
    round.items["L2"] = load(15, 14, OUTCOME_HIT);
    round.items["C"] = jump(6, 5);
    group_end();
    wait_idle();
  endfunction

  // Offset 4 puts the consumer in DS2 in L's broadcast cycle A + 1
  function void dispatch_in_cancel_cycle(int offset, int latency);
    rn_case_round round = start_round("dispatch_in_cancel_cycle", offset);
    round.items["L"] = load(5, 1, OUTCOME_MISS, latency, $urandom_range(1));
    group_end();
    wait_cycles(offset - 1);
    round.items["C"] = jump(6, 5);
    group_end();
    wait_idle();
  endfunction

  function void pointer_chase_load(int variant);
    rn_case_round round = start_round("pointer_chase_load", variant);
    round.items["L0"] = load(5, 1, variant == 0 ? OUTCOME_MISS : OUTCOME_HIT, $urandom_range(9, 4),
                             $urandom_range(1));
    round.items["L1"] = op_imm(UOP_LD, 6, 5, 32'($urandom_range(255)));
    round.items["L1"].outcome = variant == 2 ? OUTCOME_MISS : OUTCOME_HIT;
    round.items["C"] = alu(7, 6);
    group_end();
    wait_idle();
  endfunction

  // L1 broadcasts in A0 + 3, so its wakeup is compared in L0's cancel cycle
  function void wakeup_wins_other_source();
    rn_case_round round = start_round("wakeup_wins_other_source", 0);
    round.items["L0"] = load(5, 1, OUTCOME_MISS, $urandom_range(8, 4), $urandom_range(1));
    round.items["X1"] = op_imm(UOP_ADD, 10, 1, 32'd16);
    round.items["X2"] = op_imm(UOP_ADD, 11, 10, 32'd16);
    round.items["L1"] = load(6, 11, OUTCOME_HIT);
    round.items["C"] = branch(UOP_BNE, 5, 6, 1'b0);
    round.items["D"] = op(UOP_XOR, 7, 5, 6);
    group_end();
    wait_idle();
  endfunction

  virtual task body();
    base_registers();
    for (int variant = 0; variant < 4; variant++) miss_grandchild_selected(variant);
    for (int variant = 0; variant < 2; variant++) fill_notice_in_cancel_cycle(variant);
    for (int i = 0; i < 3; i++) fill_notice_blocked_by_load();
    for (int offset = 4; offset <= 8; offset++) begin
      dispatch_in_cancel_cycle(offset, 4);
      dispatch_in_cancel_cycle(offset, $urandom_range(10, 5));
    end
    for (int variant = 0; variant < 3; variant++) pointer_chase_load(variant);
    for (int i = 0; i < 3; i++) wakeup_wins_other_source();
  endtask

  function bit ran(rn_case_round round);
    foreach (round.items[name])
    if (!(round.items[name].first() != null && round.items[name].first().completed)) begin
      book.error($sformatf("%s %0d: %s did not complete", round.name, round.variant, name));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function void check_round(rn_case_round round);
    string where = $sformatf("%s %0d", round.name, round.variant);
    int a;
    int y;
    cycle_q expected;
    if (!ran(round)) return;
    case (round.name)
      "miss_grandchild_selected": begin
        a = address_cycle(round.items["L"]);
        y = fill_cycle(round.items["L"]);
        expected = '{a + 2, y + 1};
        expect_cycles({where, " C selected"}, pc_cycles(round.items["C"]), expected);
        expected = '{a + 3, y + 2};
        expect_cycles({where, " G selected"}, pc_cycles(round.items["G"]), expected);
        expected = '{y + 3};
        expect_cycles({where, " K selected"}, pc_cycles(round.items["K"]), expected);
        expect_cycle({where, " C completes"}, completion(round.items["C"]), y + 4);
        expect_cycle({where, " G completes"}, completion(round.items["G"]), y + 5);
        expect_cycle({where, " K completes"}, completion(round.items["K"]), y + 6);
      end
      "fill_notice_in_cancel_cycle": begin
        a = address_cycle(round.items["L"]);
        expect_cycle({where, " notice taken"}, fill_cycle(round.items["L"]), a + 4);
        expected = '{a + 2, a + 5};
        expect_cycles({where, " C selected"}, pc_cycles(round.items["C"]), expected);
        expect_cycle({where, " L completes"}, completion(round.items["L"]), a + 7);
        expect_cycle({where, " C completes"}, completion(round.items["C"]), a + 8);
        expect_cycle({where, " C's consumer completes"}, completion(round.items["V"]), a + 9);
        if (round.variant == 1)
          require(uop_of(round.items["L"]).complete_channel != CMP_LD0 + uop_of(round.items["L"]
                  ).lsu_port, {where, ": the fill on the other load port"});
      end
      "fill_notice_blocked_by_load": begin
        int port = uop_of(round.items["L0"]).lsu_port;
        a = address_cycle(round.items["L0"]);
        if (uop_of(round.items["L1"]).lsu_port != port || uop_of(round.items["L2"]).lsu_port != port) begin
          book.error({where, ": case not reached, L0, L1 and L2 on different AGUs"});
          return;
        end
        expect_cycle({where, " L1 address"}, address_cycle(round.items["L1"]), a + 3);
        expect_cycle({where, " notice taken"}, fill_cycle(round.items["L0"]), a + 5);
        expect_cycle({where, " L2 address"}, address_cycle(round.items["L2"]), a + 7);
        expected = '{a + 2, a + 6};
        expect_cycles({where, " C selected"}, pc_cycles(round.items["C"]), expected);
        expect_cycle({where, " C completes"}, completion(round.items["C"]), a + 9);
      end
      "dispatch_in_cancel_cycle": begin
        int offset = round.variant;
        rn_uop consumer = uop_of(round.items["C"]);
        a = address_cycle(round.items["L"]);
        y = fill_cycle(round.items["L"]);
        if (consumer.dispatch_cycle != a - 5 + offset) begin
          book.error($sformatf("%s: case not reached, consumer taken %0d cycles after A", where,
                               consumer.dispatch_cycle - a));
          return;
        end
        expected.delete();
        if (offset <= 5) expected.push_back(a + offset - 2);
        expected.push_back(y + 1 > a + offset - 2 ? y + 1 : a + offset - 2);
        expect_cycles({where, " C selected"}, pc_cycles(round.items["C"]), expected);
        expect_cycle({where, " C completes"}, completion(round.items["C"]), expected[$] + 3);
      end
      "pointer_chase_load": begin
        a = address_cycle(round.items["L0"]);
        y = fill_cycle(round.items["L0"]);
        expected = round.variant == 0 ? '{y + 3} : '{a + 4};
        expect_cycles({where, " L1 requests"}, load_cycles(round.items["L1"]), expected);
      end
      default: begin
        rn_uop check = uop_of(round.items["C"]);
        rn_uop other = uop_of(round.items["D"]);
        a = address_cycle(round.items["L0"]);
        y = fill_cycle(round.items["L0"]);
        expect_cycle({where, " L1 address"}, address_cycle(round.items["L1"]), a + 2);
        expected = '{y + 1};
        expect_cycles({where, " branch selected"}, pc_cycles(round.items["C"]), expected);
        expect_cycle({where, " branch completes"}, check.complete_cycle, y + 4);
        expect_cycle({where, " XOR completes"}, other.complete_cycle,
                     other.complete_channel == check.complete_channel ? y + 5 : y + 4);
      end
    endcase
  endfunction

  virtual function void final_check();
    foreach (rounds[i]) check_round(rounds[i]);
    require_checks_ran();
    require(refusals > 0, "a fill notice refused");
  endfunction
endclass

// PROTOCOL MODEL CASES: KILL AND FLUSH
class rn_test_load_kill_flush extends rn_test_load;
  rn_case_round rounds[$];
  rn_instr flush_loads[$];
  int flush_offsets[$];
  int watch_tag[$];
  int watch_from[$];
  int watch_until[$];
  logic [WORD_W-1:0] watch_word[$];
  int watched;

  function new(rn_env env);
    super.new(env);
  endfunction

  // Flushes are placed by cycle, so the fill notice must be taken as offered
  virtual function void cycle_hook(int cycle);
    super.cycle_hook(cycle);
    foreach (flush_loads[i]) begin
      rn_uop uop = uop_of(flush_loads[i]);
      if (uop != null && uop.last_lsu_request == cycle && uop.lsu_requests == 1) begin
        int notice = cycle + flush_loads[i].fill_latency;
        env.rob.flush_at.push_back(notice + flush_offsets[i]);
        // Writes of removed loads are allowed until F + 1
        watch_tag.push_back(uop.fields.dest_tag);
        watch_from.push_back(notice + flush_offsets[i] + 2);
        watch_until.push_back(notice + 10);
        watch_word.push_back('x);
      end
    end
    foreach (rounds[i])
    if (rounds[i].name == "kill_load_in_cancel_cycle") begin
      rn_uop uop = uop_of(rounds[i].items["L"]);
      if (uop != null && uop.last_lsu_request == cycle && uop.lsu_requests == 1) begin
        watch_tag.push_back(uop.fields.dest_tag);
        watch_from.push_back(cycle + 4);
        watch_until.push_back(cycle + 12);
        watch_word.push_back('x);
      end
    end

    // A removed load must leave its register as it was
    foreach (watch_tag[i]) begin
      if (cycle == watch_from[i]) watch_word[i] = env.backdoor.read_prf(preg_t'(watch_tag[i]));
      if (cycle == watch_until[i]) begin
        logic [WORD_W-1:0] word = env.backdoor.read_prf(preg_t'(watch_tag[i]));
        watched++;
        if (word !== watch_word[i])
          book.error($sformatf(
                     "register %0d of a removed load written, %h then %h",
                     watch_tag[i],
                     watch_word[i],
                     word
                     ));
      end
    end
  endfunction

  function rn_case_round start_round(string name, int variant);
    rn_case_round round = new();
    round.name = name;
    round.variant = variant;
    rounds.push_back(round);
    return round;
  endfunction

  // The branch waits on three ALU ops, so it resolves in A + 4 of the load
  function void kill_in_cancel_cycle(int variant);
    rn_case_round round = start_round("kill_in_cancel_cycle", variant);
    round.items["L"] = load(5, 1, OUTCOME_MISS, variant == 0 ? 4 : $urandom_range(12, 5));
    round.items["C"] = alu(6, 5);
    round.items["X1"] = op_imm(UOP_ADD, 10, 1, 32'd4);
    round.items["X2"] = op_imm(UOP_ADD, 11, 10, 32'd4);
    round.items["X3"] = op_imm(UOP_ADD, 12, 11, 32'd4);
    round.items["B"] = branch(UOP_BEQ, 12, 12, 1'b1);
    group_end();
    round.items["G"] = shadow(alu(7, 6));
    round.items["K"] = shadow(alu(8, 7));
    wait_branches();
    round.items["V"] = op(UOP_XOR, 9, 6, 2);
    wait_idle();
  endfunction

  function void kill_load_in_cancel_cycle(int variant);
    rn_case_round round = start_round("kill_load_in_cancel_cycle", variant);
    round.items["X1"] = op_imm(UOP_ADD, 10, 1, 32'd4);
    round.items["X2"] = op_imm(UOP_ADD, 11, 10, 32'd4);
    round.items["X3"] = op_imm(UOP_ADD, 12, 11, 32'd4);
    round.items["B"] = branch(UOP_BEQ, 12, 12, 1'b1);
    round.items["L"] = shadow(load(5, 1, OUTCOME_MISS, variant == 0 ? 4 : 6));
    round.items["C"] = shadow(alu(6, 5));
    group_end();
    wait_branches();
    wait_idle();
  endfunction

  function void flush_with_fill(int offset);
    rn_case_round round = start_round("flush_with_fill", offset);
    rn_instr item = load(5, 1, OUTCOME_MISS, 6, $urandom_range(1));
    round.items["L"] = item;
    round.items["C"] = alu(6, 5);
    flush_loads.push_back(item);
    flush_offsets.push_back(offset);
    group_end();
    wait_idle();
    round.items["A"] = op_imm(UOP_ADD, 7, 5, 32'd1);
    round.items["B"] = op(UOP_XOR, 8, 6, 5);
    group_end();
    wait_idle();
  endfunction

  virtual task body();
    base_registers();
    for (int variant = 0; variant < 4; variant++) kill_in_cancel_cycle(variant % 2);
    for (int i = 0; i < NUM_LD_TRACK + 2; i++) kill_load_in_cancel_cycle(i % 2);
    for (int offset = -1; offset <= 2; offset++) flush_with_fill(offset);

    // A load on every AGU each cycle finds every tracker slot again
    for (int i = 0; i < 4 * NUM_LD_TRACK; i++) begin
      rn_instr item = load(16 + i % 8, 1, OUTCOME_HIT);
      if (i % 6 == 5) group_end();
    end
    wait_idle();
  endtask

  virtual function void final_check();
    foreach (rounds[i]) begin
      rn_case_round round = rounds[i];
      string where = $sformatf("%s %0d", round.name, round.variant);
      rn_uop load_uop = uop_of(round.items["L"]);
      int a = address_cycle(round.items["L"]);
      int y = fill_cycle(round.items["L"]);
      case (round.name)
        "kill_in_cancel_cycle": begin
          rn_uop owner = uop_of(round.items["B"]);
          if (!done(round.items["L"]) || !done(round.items["C"]) || !done(round.items["V"]))
            continue;
          expect_cycle({where, " kill"}, owner.resolve_cycle, a + 4);
          if (!uop_of(round.items["G"]).killed || !uop_of(round.items["K"]).killed)
            book.error({where, ": G and K were not killed"});
          if (!uop_of(round.items["G"]).dispatched || !uop_of(round.items["K"]).dispatched)
            book.error({where, ": case not reached, G and K not in flight"});
          if (round.variant == 0) expect_cycle({where, " notice taken"}, y, a + 4);
          expect_cycle({where, " C completes"}, completion(round.items["C"]), y + 4);
        end
        "kill_load_in_cancel_cycle": begin
          rn_uop owner = uop_of(round.items["B"]);
          if (load_uop == null || !load_uop.killed || a < 0) begin
            book.error({where, ": case not reached, the load was not sent and killed"});
            continue;
          end
          expect_cycle({where, " kill"}, owner.resolve_cycle, a + 4);
          if (round.variant == 0) expect_cycle({where, " notice taken and dropped"}, y, a + 4);
          else if (y >= 0) book.error({where, ": notice of a killed load offered after the kill"});
        end
        default: begin
          if (load_uop == null || !load_uop.flushed) begin
            book.error({where, ": case not reached, the load was not flushed"});
            continue;
          end
          // Fill ready is low in F and F + 1, and the LSU drops the load
          if (round.variant > 0) expect_cycle({where, " notice taken"}, y, a + 6);
          else if (y >= 0) book.error({where, ": notice taken in or after the flush cycle"});
          if (!done(round.items["A"]) || !done(round.items["B"])) continue;
          expect_cycle({where, " consumer after the flush completes"}, completion(round.items["A"]),
                       uop_of(round.items["A"]).dispatch_cycle + 6);
          expect_cycle({where, " consumer after the flush completes"}, completion(round.items["B"]),
                       uop_of(round.items["B"]).dispatch_cycle + 6);
        end
      endcase
    end
    require(watched == NUM_LD_TRACK + 2 + 4, "every removed load's register watched");
    $display("RN_INFO fill notices refused in a flush cycle: %0d", flush_cycle_refusals);
    require(book.flushes == 4, "four flushes");
  endfunction
endclass

// TRACKER BUDGET
class rn_test_tracker_budget extends rn_test_load;
  rn_instr stream[$];
  int stream_start;
  int stream_end;
  rn_instr old_load;
  rn_instr divide;
  rn_instr replaying[$];
  int both_ready_single;
  int full_budget_cycles;

  function new(rn_env env);
    super.new(env);
  endfunction

  function bit selected(int cycle, int port);
    return port_requests.exists(cycle + 2) && port_requests[cycle+2][port];
  endfunction

  function bit store_selected(int cycle, int port);
    return port_requests.exists(cycle + 2) && port_requests[cycle+2][2+port];
  endfunction

  function int loads_selected(int cycle);
    return int'(selected(cycle, 0)) + int'(selected(cycle, 1));
  endfunction

  // A group may wait in DS1 for credit while dsp_ren_ready stays high, so its
  // loads are known to be written only once a load of a later group is
  // selected, because groups are written in order.
  function bit load_ready(int cycle, int port);
    foreach (stream[i]) begin
      rn_uop uop = uop_of(stream[i]);
      if (uop.lsu_port != port || uop.dispatch_cycle + 3 > cycle || address_cycle(stream[i]) < cycle + 2)
        continue;
      foreach (stream[j])
      if (j != i && uop_of(stream[j]).dispatch_cycle >= uop.dispatch_cycle
          && address_cycle(stream[j]) <= cycle + 2)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  virtual task body();
    base_registers();

    // One AGU first, then both
    stream_start = -1;
    for (int i = 0; i < 6; i++) begin
      stream.push_back(load(16 + i % 8, 1, OUTCOME_HIT));
      void'(store(UOP_SD, 1, 2, 32'(8 * i)));
      if (i % 2 == 1) group_end();
    end
    // With both ports always ready the loads of three cycles are even, so
    // the budget never falls to one. A store now and then takes one port
    // for a cycle and makes the count odd.
    for (int i = 0; i < 48; i++) begin
      stream.push_back(load(16 + i % 8, 1, OUTCOME_HIT));
      if (i % 8 == 3) void'(store(UOP_SD, 1, 2, 32'(8 * i)));
      if (i % 6 == 5) group_end();
    end
    wait_idle();

    // Misses on the last loads of a stream on both ports
    for (int i = 0; i < 24; i++) begin
      rn_instr item = load(16 + i % 8, 1, i >= 18 ? OUTCOME_MISS : OUTCOME_HIT, $urandom_range(8, 4));
      void'(alu(24 + i % 4, 16 + i % 8));
      if (i % 3 == 2) group_end();
    end
    wait_idle();

    // An older load on one AGU against replaying loads on the other
    divide = op(UOP_DIVU, 20, 3, 4);
    void'(op(UOP_DIVU, 20, 20, 4));
    group_end();
    old_load = load(21, 20, OUTCOME_HIT);
    for (int i = 0; i < AGU_ENTRIES - 1; i++) begin
      rn_instr item = load(24 + i % 6, 1, OUTCOME_HIT);
      repeat (24) item.outcomes.push_back(OUTCOME_REPLAY);
      item.outcomes.push_back(OUTCOME_HIT);
      replaying.push_back(item);
      void'(store(UOP_SD, 1, 2, 32'(8 * i)));
      if (i % 2 == 1) group_end();
    end
    wait_idle();
  endtask

  virtual function void final_check();
    int first = -1;
    int last = -1;
    int parity = -1;
    int eligible;
    int sent;
    int other_port;
    int stream_requests;
    foreach (stream[i]) begin
      int sent_at = address_cycle(stream[i]);
      if (!done(stream[i])) return;
      if (first < 0 || uop_of(stream[i]).dispatch_cycle < first) first = uop_of(stream[i]).dispatch_cycle;
      if (sent_at > last) last = sent_at;
    end

    // Budget rule over the hit stream
    for (int cycle = first + 3; cycle <= last - 2; cycle++) begin
      int budget = NUM_LD_TRACK;
      bit ready[2];
      for (int back = 1; back <= 3; back++) budget -= loads_selected(cycle - back);
      for (int port = 0; port < 2; port++)
        ready[port] = load_ready(cycle, port) && !store_selected(cycle, port);
      if (budget <= 0 && loads_selected(cycle) > 0)
        book.error($sformatf("cycle %0d: a load selected with a budget of %0d", cycle, budget));
      else if (budget >= 2) begin
        full_budget_cycles++;
        for (int port = 0; port < 2; port++)
        if (ready[port] && !selected(cycle, port))
          book.error($sformatf("cycle %0d: AGU%0d has a ready load and a budget of %0d, but selects none",
                               cycle, port, budget));
      end else if (budget == 1) begin
        if (loads_selected(cycle) > 1)
          book.error($sformatf("cycle %0d: two loads selected with a budget of one", cycle));
        for (int port = 0; port < 2; port++) begin
          int one;  // the port whose threshold is one, against the cycle's parity
          if (selected(cycle, port)) one = port;
          else if (ready[port]) one = 1 - port;
          else continue;
          if (parity < 0) parity = one ^ (cycle & 1);
          else if ((one ^ (cycle & 1)) != parity)
            book.error($sformatf("cycle %0d: with a budget of one AGU%0d %s, the thresholds did not swap",
                                 cycle, port, selected(cycle, port) ? "selects" : "waits"));
        end
        if (ready[0] && ready[1]) begin
          both_ready_single++;
          if (loads_selected(cycle) != 1)
            book.error($sformatf("cycle %0d: both AGUs ready with a budget of one, %0d selected",
                                 cycle, loads_selected(cycle)));
        end
      end
    end
    $display("RN_INFO budget of one with both AGUs ready in %0d cycles", both_ready_single);
    if (NUM_LD_TRACK < 8) require(both_ready_single > 0, "both AGUs ready with a budget of one");
    require(full_budget_cycles > 0, "a budget of two or more");

    // Starvation of the older load. Two cycles of zero budget and one of the
    // wrong threshold bound its wait.
    if (!done(divide) || !done(old_load)) return;
    foreach (replaying[i]) if (!done(replaying[i])) return;
    other_port = 1 - uop_of(old_load).lsu_port;
    begin
      rn_uop base_producer = uop_of(old_load).producers[0];
      eligible = base_producer.complete_cycle - 2;
    end
    sent = address_cycle(old_load);
    stream_requests = 0;
    for (int cycle = eligible - 3; cycle <= eligible; cycle++)
    if (port_requests.exists(cycle) && port_requests[cycle][other_port]) stream_requests++;
    require(stream_requests >= 2, "replaying loads streaming when the older load becomes ready");
    if (sent > eligible + 5)
      book.error($sformatf(
                 "the older load on AGU%0d is eligible in cycle %0d but sends in %0d, expected by %0d",
                 uop_of(old_load).lsu_port,
                 eligible,
                 sent,
                 eligible + 5
                 ));
    env.figure("budget_old_load_wait_cycles", real'(sent - 2 - eligible), "cycles");
    require_checks_ran();
  endfunction
endclass

// RANDOM TRAFFIC WITH MISSES AND REPLAYS
class rn_test_random_miss extends rn_test_load;
  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    if (!knobs.randomize() with {
          weight_load inside {[20 : 40]};
          miss_pct inside {[8 : 12]};
          replay_pct inside {[4 : 6]};
          fill_latency_min inside {[4 : 6]};
          mispredict_pct inside {[10 : 30]};
          flush_per_10k inside {[20 : 40]};
          dep_pct >= 40;
          chain_depth >= 3;
        })
      book.fatal("knobs do not randomize");
  endfunction

  virtual task body();
    random_traffic(8000);
  endtask

  virtual function void final_check();
    require(env.lsu.misses > 0 && env.lsu.replays > 0 && env.lsu.fills_taken > 0,
            "misses, replays and fills");
    require(book.kills > 0, "a mispredict");
    require(book.flushes > 0, "a flush");
    require_checks_ran();
  endfunction
endclass

function automatic rn_test create_load_test(string name, rn_env env);
  case (name)
    "load_miss_chain": begin
      rn_test_load_miss_chain test = new(env);
      return test;
    end
    "load_replay": begin
      rn_test_load_replay test = new(env);
      return test;
    end
    "load_cases": begin
      rn_test_load_cases test = new(env);
      return test;
    end
    "load_kill_flush": begin
      rn_test_load_kill_flush test = new(env);
      return test;
    end
    "tracker_budget": begin
      rn_test_tracker_budget test = new(env);
      return test;
    end
    "random_miss": begin
      rn_test_random_miss test = new(env);
      return test;
    end
    default: return create_flush_test(name, env);
  endcase
endfunction
