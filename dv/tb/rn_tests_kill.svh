// KILL IN THE SELECT CYCLE
// Each round is a branch on a short chain and a wrong-path group behind it,
// whose victim becomes eligible in the kill cycle. A twin round with the
// branch predicted finds the chain and gap that put the victim's grant
// into the resolution cycle, and the same round then runs mispredicted.
// Grants are read from the partition-to-port select (u_dut.prt_port_sel).
typedef enum int {
  KILL_ALU,
  KILL_BRANCH,
  KILL_MUL,
  KILL_DIV,
  KILL_LOAD_HIT,
  KILL_LOAD_MISS,
  KILL_STA,
  KILL_STD,
  KILL_CORR,
  KILL_CANCEL,
  KILL_FILL
} kill_kind_e;

class rn_kill_round;
  kill_kind_e kind;
  int variant;
  int chain;  // ALU ops between the root and the branch
  int gap;  // cycles without an offer before the victim's group
  int latency = -1;  // fill latency of the round's missed load
  bit mispredict;
  rn_instr owner;
  rn_instr producer;
  rn_instr victim;
  rn_instr consumers[$];  // wrong-path readers of a killed result
  rn_instr load_item;
  rn_instr links[$];  // readers of the missed load, in flight at the cancel
  rn_instr follow;
  rn_instr follow_users[$];
  int kill_cycle = -1;
  preg_t reuse_tag;

  function rn_kill_round copy();
    rn_kill_round round = new();
    round.kind = kind;
    round.variant = variant;
    round.chain = chain;
    round.gap = gap;
    round.latency = latency;
    return round;
  endfunction

  function string name();
    return $sformatf("%s variant %0d chain %0d gap %0d", kind.name(), variant, chain, gap);
  endfunction
endclass

// A removed micro-op's register, which must keep its word after the kill
class rn_kill_watch;
  rn_uop uop;
  preg_t tag;
  int kill;
  int last;
  logic [WORD_W-1:0] word;
endclass

class rn_test_kill extends rn_test_ecc_base;
  localparam int WATCH_CYCLES = 12;
  localparam int MAX_CHAIN = 4;
  localparam int MAX_GAP = 8;

  rn_uop tracked[$];
  bit known[int];
  int dead_at[int];  // by sequence number
  int grant_cycles[int][$];
  int grant_ports[int][$];
  bit grant_fixed[int][$];
  rn_kill_watch watches[$];
  int watched;
  int slot_checks;
  rn_kill_round current;
  int reached[string];
  string wanted[$];
  bit reuse_after_kill;

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    if (!knobs.randomize() with {
          retire_width == 8;
          rob_size == 256;
          preg_lifo == 0;
        })
      book.fatal("knobs do not randomize");
    knobs.allow_irq = 1'b1;
    // Every round runs even when an early one fails, so that each case reports
    book.max_errors = 64;
  endfunction

  // GRANT LOG
  function void track(int cycle);
    foreach (book.window[i]) begin
      rn_uop uop = book.window[i];
      if (uop.dispatched && !known.exists(uop.seq)) begin
        known[uop.seq] = 1'b1;
        tracked.push_back(uop);
      end
    end
    foreach (tracked[i])
    if (tracked[i].dead() && !dead_at.exists(tracked[i].seq)) dead_at[tracked[i].seq] = cycle;
  endfunction

  // A killed micro-op leaves the books in its kill cycle, and its ROB index
  // is handed out again from the next. A live micro-op wins the match, and a
  // new owner of the index cannot be granted before K + 4.
  function void log_grants(int cycle);
    for (int part = 0; part < NUM_PARTS; part++) begin
      sel_t grant = env.probe_grant[part];
      rn_uop found = null;
      if (grant.valid !== 1'b1) continue;
      foreach (tracked[i]) begin
        rn_uop uop = tracked[i];
        if (uop.retired || uop.fields.rob_idx != grant.rob_idx || uop.fields.part != grant.part)
          continue;
        if (found == null || !uop.dead()) found = uop;
      end
      if (found == null) continue;
      grant_cycles[found.seq].push_back(cycle);
      grant_ports[found.seq].push_back(part);
      grant_fixed[found.seq].push_back(grant.fix);
      if (found.dead() && dead_at[found.seq] < cycle)
        book.error($sformatf("%s granted on port %0d in K + %0d, after its kill", found.describe(),
                             part, cycle - dead_at[found.seq]));
    end
    for (int i = tracked.size() - 1; i >= 0; i--)
    if (tracked[i].retired || (tracked[i].dead() && dead_at[tracked[i].seq] < cycle - 8))
      tracked.delete(i);
  endfunction

  function int first_grant(rn_instr item, int index = 0, bit fixed = 1'b0);
    rn_uop uop = uop_at(item, index);
    int cycles[$];
    bit fixes[$];
    if (uop == null || !grant_cycles.exists(uop.seq)) return -1;
    cycles = grant_cycles[uop.seq];
    fixes = grant_fixed[uop.seq];
    foreach (cycles[i]) if (!fixed || fixes[i]) return cycles[i];
    return -1;
  endfunction

  function int grant_port(rn_instr item, int index, int cycle);
    rn_uop uop = uop_at(item, index);
    int cycles[$];
    int ports[$];
    if (uop == null || !grant_cycles.exists(uop.seq)) return -1;
    cycles = grant_cycles[uop.seq];
    ports = grant_ports[uop.seq];
    foreach (cycles[i]) if (cycles[i] == cycle) return ports[i];
    return -1;
  endfunction

  function bit fixed_at(rn_instr item, int cycle);
    rn_uop uop = uop_at(item);
    int cycles[$];
    bit fixes[$];
    if (uop == null || !grant_cycles.exists(uop.seq)) return 1'b0;
    cycles = grant_cycles[uop.seq];
    fixes = grant_fixed[uop.seq];
    foreach (cycles[i]) if (cycles[i] == cycle) return fixes[i];
    return 1'b0;
  endfunction

  function bit granted_at(rn_instr item, int index, int cycle);
    return grant_port(item, index, cycle) >= 0;
  endfunction

  function bit granted_after(rn_instr item, int cycle);
    rn_uop uop = uop_at(item);
    int cycles[$];
    if (uop == null || !grant_cycles.exists(uop.seq)) return 1'b0;
    cycles = grant_cycles[uop.seq];
    foreach (cycles[i]) if (cycles[i] > cycle) return 1'b1;
    return 1'b0;
  endfunction

  static function rn_uop uop_at(rn_instr item, int index = 0);
    if (item == null || item.uops.size() <= index) return null;
    return item.uops[index];
  endfunction

  // CASES
  function void want(string what);
    wanted.push_back(what);
    if (!reached.exists(what)) reached[what] = 0;
  endfunction

  function void hit(string what);
    if (!reached.exists(what)) reached[what] = 0;
    reached[what]++;
  endfunction

  function void require_wanted();
    foreach (wanted[i]) begin
      $display("RN_INFO %0d times: %s", reached[wanted[i]], wanted[i]);
      require(reached[wanted[i]] > 0, wanted[i]);
    end
  endfunction

  // PORT WATCH
  // Nothing of the victim may leave the cluster. A micro-op that reuses its
  // ROB index is taken in K + 1 at the earliest, so it shows nothing before
  // K + 6 on the LSU side and K + 7 on a completion channel.
  function void check_ports(rn_uop uop, int kill, int cycle);
    string what = {"killed ", uop.describe()};
    if (cycle < kill || cycle > kill + 6) return;
    for (int channel = 0; channel < NUM_CMP; channel++)
    if (env.sample_cmp[channel].valid && env.sample_cmp[channel].rob_idx == uop.fields.rob_idx
          && env.sample_cmp[channel].part == uop.fields.part)
      book.error($sformatf("%s completes on %s in K + %0d", what, rn_rob::channel_name(channel),
                           cycle - kill));
    foreach (env.sample_resolve[port])
    if (uop.fields.br_owner && env.sample_resolve[port].valid
          && env.sample_resolve[port].rob_idx == uop.fields.rob_idx)
      book.error($sformatf("%s resolves on ALU%0d in K + %0d", what, port, cycle - kill));
    if (cycle > kill + 5) return;
    foreach (env.sample_lsu_req[port])
    if (uop.op_class == CLASS_AGU && env.sample_lsu_req[port].valid
          && env.sample_lsu_req[port].rob_idx == uop.fields.rob_idx)
      book.error($sformatf("%s sends an AGU%0d request in K + %0d", what, port, cycle - kill));
    if (uop.is_std() && env.sample_std.valid && env.sample_std.rob_idx == uop.fields.rob_idx)
      book.error($sformatf("%s sends store data in K + %0d", what, cycle - kill));
  endfunction

  function void watch(rn_uop uop, int kill);
    rn_kill_watch entry;
    if (uop == null) return;
    entry = new();
    entry.uop = uop;
    entry.tag = uop.fields.dest_tag;
    entry.kill = kill;
    entry.last = kill + (uop.fields.dest_tag == '0 ? 6 : WATCH_CYCLES);
    watches.push_back(entry);
  endfunction

  // No watched micro-op is in R1 in K, where its write would be allowed, so
  // the word read in K is the reference. The watch ends before the first
  // write a new owner of the tag can make.
  function void check_watches(int cycle);
    for (int i = watches.size() - 1; i >= 0; i--) begin
      rn_kill_watch entry = watches[i];
      logic [WORD_W-1:0] word;
      check_ports(entry.uop, entry.kill, cycle);
      foreach (book.window[j])
      if (book.window[j].dispatched && book.window[j].fields.dest_tag == entry.tag
            && book.window[j].dispatch_cycle > entry.kill
            && book.window[j].dispatch_cycle + 5 < entry.last)
        entry.last = book.window[j].dispatch_cycle + 5;
      if (cycle == entry.kill) entry.word = env.backdoor.read_prf(entry.tag);
      if (cycle <= entry.kill) continue;
      word = env.backdoor.read_prf(entry.tag);
      if (entry.tag != '0 && cycle <= entry.last && word !== entry.word) begin
        book.error($sformatf("register %0d of killed %s written in K + %0d, %h then %h", entry.tag,
                             entry.uop.describe(), cycle - entry.kill, entry.word, word));
        watches.delete(i);
        continue;
      end
      if (cycle >= entry.last) begin
        if (entry.tag != '0) watched++;
        watches.delete(i);
      end
    end
  endfunction

  virtual function void cycle_hook(int cycle);
    super.cycle_hook(cycle);
    if (env.in_reset) return;
    track(cycle);
    log_grants(cycle);
    if (current != null && current.mispredict && current.kill_cycle < 0 && uop_at(
            current.owner
        ) != null && uop_at(
            current.owner
        ).resolved && uop_at(
            current.owner
        ).resolve_cycle == cycle) begin
      rn_uop victim = uop_at(current.victim, current.kind == KILL_STD ? 1 : 0);
      current.kill_cycle = cycle;
      watch(victim, cycle);
      foreach (current.consumers[i]) watch(uop_at(current.consumers[i]), cycle);
      foreach (current.links[i]) watch(uop_at(current.links[i]), cycle);
      if (reuse_after_kill && victim != null && victim.fields.dest_tag != '0) begin
        current.reuse_tag = victim.fields.dest_tag;
        env.rename.prefer_dest.push_back(victim.fields.dest_tag);
      end
    end
    check_watches(cycle);
    check_slot(cycle);
  endfunction

  // No multiply selected after K can want the killed multiply's slot K + 6,
  // and no divide runs in that round, so the slot stays free once given back.
  // The table is read through u_dut.u_wbsched.wbs_mdu_slot_busy.
  function void check_slot(int cycle);
    logic [WBS_SLOTS-1:0] busy;
    int kill;
    if (current == null || current.kind != KILL_MUL || current.kill_cycle < 0) return;
    kill = current.kill_cycle;
    if (cycle < kill + 2 || cycle > kill + 5) return;
    busy = env.backdoor.mdu_slot_busy();
    slot_checks++;
    if (busy[kill+6-cycle] !== 1'b0)
      book.error($sformatf("the killed multiply's slot K + 6 is still reserved in K + %0d",
                           cycle - kill));
  endfunction

  // PROGRAM
  function rn_instr wrong(rn_instr item);
    if (current.mispredict) item.shadow = 1'b1;
    return item;
  endfunction

  function rn_instr load(int rd, int base, outcome_choice_e outcome, int latency = -1);
    rn_instr item = op_imm(UOP_LD, rd, base, 32'(8 * $urandom_range(255)));
    item.outcome = outcome;
    item.fill_latency = latency;
    return item;
  endfunction

  function bit has_fill(kill_kind_e kind);
    return kind inside {KILL_MUL, KILL_DIV, KILL_STD};
  endfunction

  // The victim's partition is filled up to one entry with older micro-ops
  // that wait on a long miss, so that the victim's entry is the only one the
  // first correct-path group can take there.
  function void fill_partition(kill_kind_e kind);
    int count = (kind == KILL_STD ? STD_ENTRIES : MDU_ENTRIES) - 1;
    void'(load(20, 1, OUTCOME_MISS, 70));
    for (int i = 0; i < count; i++)
    if (kind == KILL_STD) void'(store(UOP_SD, 1, 20, 32'(8 * i)));
    else void'(op(UOP_MUL, 24 + i % 4, 20, 2));
    group_end();
  endfunction

  function void victim_group(rn_kill_round round);
    case (round.kind)
      // An entry under the cancel of its cycle is not eligible, so the
      // victim takes its last source from a multiply outside the shadow.
      KILL_CANCEL: begin
        round.producer = wrong(op(UOP_MUL, 16, 2, 3));
        round.victim = wrong(op(UOP_ADD, 17, 16, 1));
      end
      KILL_LOAD_MISS: begin
        round.producer = wrong(load(16, 1, OUTCOME_HIT));
        round.victim = wrong(op_imm(UOP_LD, 17, 16, 32'd0));
        round.victim.outcome = OUTCOME_MISS;
        round.victim.fill_latency = 6;
      end
      KILL_CORR: begin
        round.victim = wrong(op_imm(UOP_ADD, 17, 5, 32'd9));
        void'(flip_on(round.victim, 1, single_mask()));
      end
      default: begin
        if (round.kind inside {KILL_LOAD_HIT, KILL_STA})
          round.producer = wrong(op_imm(UOP_ADD, 16, 1, 32'(8 * $urandom_range(64))));
        else if (round.kind == KILL_BRANCH && round.variant % 2 == 1)
          round.producer = wrong(op_imm(UOP_ADD, 16, 12, 32'($urandom_range(4095))));
        else round.producer = wrong(op_imm(UOP_ADD, 16, 2, 32'($urandom_range(4095))));
        case (round.kind)
          KILL_BRANCH: round.victim = wrong(branch(UOP_BNE, 16, 0, 1'b0));
          KILL_MUL: round.victim = wrong(op(UOP_MUL, 17, 16, 2));
          KILL_DIV: round.victim = wrong(op(UOP_DIVU, 17, 16, 4));
          KILL_LOAD_HIT: round.victim = wrong(load(17, 16, OUTCOME_HIT));
          KILL_STA: round.victim = wrong(store(UOP_SD, 16, 2, 32'd16));
          KILL_STD: round.victim = wrong(store(UOP_SD, 1, 16, 32'd24));
          default: round.victim = wrong(op(UOP_ADD, 17, 16, 1));
        endcase
      end
    endcase
    if (round.kind inside {KILL_ALU, KILL_CORR, KILL_CANCEL, KILL_FILL}) begin
      round.consumers.push_back(wrong(op(UOP_XOR, 18, 17, 2)));
      round.consumers.push_back(wrong(op_imm(UOP_JALR, 0, 17, 32'd12)));
    end
    group_end();
  endfunction

  virtual function void follow_group(rn_kill_round round);
    case (round.kind)
      KILL_MUL, KILL_DIV: round.follow = op(UOP_MUL, 21, 2, 3);
      KILL_STD: round.follow = store(UOP_SD, 1, 2, 32'd40);
      KILL_CANCEL: round.follow = op(UOP_XOR, 21, 19, 2);
      default: round.follow = op_imm(UOP_ADD, 21, 2, 32'd7);
    endcase
    group_end();
  endfunction

  // The root is selected three cycles after its group is taken in d, the
  // branch after the chain, so it resolves in d + 7 + chain.
  function void build(rn_kill_round round);
    current = round;
    wait_idle();
    if (has_fill(round.kind)) fill_partition(round.kind);
    // Branch variants move the victim between the branch partitions. Bit 0
    // sends its producer to the root's partition, and bit 1 the root and the
    // branch to the partition where x28 was last written.
    if (round.kind == KILL_BRANCH && round.variant >= 2) begin
      void'(op_imm(UOP_ADD, 29, 0, 32'd1));
      void'(op_imm(UOP_ADD, 28, 0, 32'd2));
      group_end();
      wait_idle();
    end

    // An ALU op selected with the corrected victim's first issue would lose
    // its read epoch and move the branch, so that branch waits on a load.
    if (round.kind == KILL_CORR) void'(load(12, 1, OUTCOME_HIT));
    else if (round.kind == KILL_BRANCH && round.variant >= 2) void'(op_imm(UOP_ADD, 12, 28, 32'd1));
    else void'(op_imm(UOP_ADD, 12, 1, 32'd1));
    for (int i = 0; i < round.chain; i++) void'(op_imm(UOP_ADD, 12, 12, 32'd1));
    if (round.kind == KILL_CANCEL && round.variant >= 2)
      round.load_item = load(19, 1, OUTCOME_MISS, round.latency);
    round.owner = branch(UOP_BEQ, 12, 12, round.mispredict);
    if (round.kind == KILL_FILL) begin
      round.load_item = wrong(load(19, 1, OUTCOME_MISS, round.latency));
      round.consumers.push_back(wrong(op_imm(UOP_ADD, 23, 19, 32'd1)));
    end
    group_end();
    if (round.kind == KILL_CANCEL) begin
      if (round.variant < 2) round.load_item = wrong(load(19, 1, OUTCOME_MISS, round.latency));
      round.links.push_back(wrong(op_imm(UOP_ADD, 15, 19, 32'd1)));
      round.links.push_back(wrong(op_imm(UOP_ADD, 14, 15, 32'd1)));
      group_end();
    end
    if (round.gap > 0) wait_cycles(round.gap);
    if (round.kind == KILL_FILL) begin
      round.producer = wrong(op_imm(UOP_ADD, 16, 2, 32'd3));
      round.victim = wrong(op(UOP_ADD, 17, 16, 1));
      round.consumers.push_back(wrong(op(UOP_XOR, 18, 17, 2)));
      group_end();
    end else begin
      victim_group(round);
    end
    wait_branches();
    follow_group(round);
  endfunction

  task run_round(rn_kill_round round);
    build(round);
    settle();
    current = null;
  endtask

  // TIMING
  function int victim_index(rn_kill_round round);
    return round.kind == KILL_STD ? 1 : 0;
  endfunction

  // The victim's grant in K and its last source broadcast in K - 1
  function string timing_fault(rn_kill_round round);
    rn_uop owner = uop_at(round.owner);
    int kill;
    int grant;
    if (owner == null || !owner.resolved) return "the branch did not resolve";
    kill = owner.resolve_cycle;
    grant = round.mispredict ? (granted_at(round.victim, victim_index(round), kill) ? kill : -1)
                             : first_grant(round.victim, victim_index(round), round.kind == KILL_CORR);
    if (round.kind == KILL_CORR && round.mispredict && grant == kill && !fixed_at(round.victim, kill))
      return "the victim's grant in K is not on the corrected path";
    if (grant != kill)
      return $sformatf("victim granted in %0d, kill in %0d", grant, kill);
    // The dependent shares the victim's partition, seen in the twin run
    if (round.kind == KILL_ALU && !round.mispredict
        && grant_port(round.consumers[0], 0, first_grant(round.consumers[0]))
           != grant_port(round.victim, 0, grant))
      return "the dependent is in another partition";
    case (round.kind)
      KILL_CORR: ;
      KILL_LOAD_MISS: begin
        rn_uop producer = uop_at(round.producer);
        if (producer == null || producer.last_lsu_request != kill - 2)
          return "the producing load's address cycle is not K - 2";
      end
      KILL_CANCEL: begin
        rn_uop load_uop = uop_at(round.load_item);
        if (first_grant(round.producer) != kill - 4)
          return $sformatf("multiply granted in %0d, not K - 4", first_grant(round.producer));
        if (load_uop == null || load_uop.last_lsu_request + 4 != kill)
          return "the load's cancel is not in K";
        if (first_grant(round.links[0]) != kill - 2 || first_grant(round.links[1]) != kill - 1)
          return "the load's readers are not granted in K - 2 and K - 1";
      end
      default:
      if (first_grant(round.producer) != kill - 1)
        return $sformatf("producer granted in %0d, not K - 1", first_grant(round.producer));
    endcase
    return "";
  endfunction

  // Twin rounds with the branch predicted, over chains and gaps
  task find_timing(rn_kill_round proto, int first_chain, int last_chain, output bit found);
    found = 1'b0;
    for (int chain = first_chain; chain <= last_chain && !found && !env.stopped(); chain++)
      for (int gap = 0; gap <= MAX_GAP && !found && !env.stopped(); gap++) begin
        rn_kill_round twin = proto.copy();
        string fault;
        twin.chain = chain;
        twin.gap = gap;
        twin.mispredict = 1'b0;
        if (proto.kind == KILL_FILL) twin.latency = 60;
        run_round(twin);
        fault = timing_fault(twin);
        book.note($sformatf("twin %s: %s", twin.name(), fault == "" ? $sformatf(
                            "fits, branch on port %0d, producer on port %0d, victim on port %0d",
                            grant_port(twin.owner, 0, first_grant(twin.owner)),
                            grant_port(twin.producer, 0, first_grant(twin.producer)), grant_port(
                            twin.victim, victim_index(twin), first_grant(twin.victim, victim_index(twin))))
                            : fault));
        if (fault != "") continue;
        if (proto.kind == KILL_FILL) begin
          int latency = uop_at(twin.owner).resolve_cycle - uop_at(twin.load_item).last_lsu_request;
          if (latency < 4) continue;
          proto.latency = latency;
        end
        proto.chain = chain;
        proto.gap = gap;
        found = 1'b1;
      end
  endtask

  // KILL RUN CHECKS
  function bit check_kill(rn_kill_round round, string what);
    rn_uop owner = uop_at(round.owner);
    rn_uop victim = uop_at(round.victim, victim_index(round));
    string fault;
    int kill;
    foreach (round.links[i]) begin
      if (granted_after(round.links[i], owner == null ? 0 : owner.resolve_cycle))
        book.error($sformatf("%s: reader %0d of the missed load granted after K", what, i));
      if (uop_at(round.links[i]) != null && uop_at(round.links[i]).completed)
        book.error($sformatf("%s: reader %0d of the missed load completed", what, i));
    end
    if (owner == null || !owner.resolved || !owner.mispredict) begin
      book.error({what, ": the branch did not resolve as a mispredict"});
      return 1'b0;
    end
    kill = owner.resolve_cycle;
    fault = timing_fault(round);
    if (fault != "") book.error({what, ": case not reached, ", fault});
    if (victim == null || !victim.killed || victim.completed)
      book.error({what, ": the victim was not killed, or completed"});
    // A corrected victim's first issue may wake its readers before K
    foreach (round.consumers[i])
    if (granted_after(round.consumers[i], kill) || (uop_at(round.consumers[i]) != null
                                                     && uop_at(round.consumers[i]).completed))
      book.error($sformatf("%s: consumer %0d of a killed result granted after K or completed",
                           what, i));
    if (round.follow != null && uop_at(round.follow, victim_index(round)) != null) begin
      rn_uop follow = uop_at(round.follow, victim_index(round));
      if (follow.dispatch_cycle != kill + 1)
        book.error($sformatf("%s: first correct-path group taken in K + %0d", what,
                             follow.dispatch_cycle - kill));
      else if (has_fill(round.kind)) begin
        int seen = round.kind == KILL_STD ? follow.std_cycle : follow.complete_cycle;
        int expected = follow.dispatch_cycle + (round.kind == KILL_STD ? 5 : 9);
        if (seen != expected)
          book.error($sformatf(
                     "%s: the micro-op that needs the victim's entry %s in %0d, expected %0d",
                     what, round.kind == KILL_STD ? "sends its data" : "completes", seen, expected));
        else hit({"killed entry taken by the next group, ", round.kind.name()});
      end
    end
    if (fault != "") return 1'b0;
    hit({"killed in its select cycle, ", round.kind.name()});
    if (round.kind == KILL_BRANCH)
      hit($sformatf("killed branch granted on ALU%0d", grant_port(round.victim, 0, kill)));
    return 1'b1;
  endfunction

  task kill_case(kill_kind_e kind, int variant = 0, int first_chain = 0,
                 int last_chain = MAX_CHAIN, int latency = -1);
    rn_kill_round round = new();
    bit found;
    round.kind = kind;
    round.variant = variant;
    round.latency = latency;
    find_timing(round, first_chain, last_chain, found);
    if (!found) begin
      book.error($sformatf("case not reached: no chain and gap put the %s victim into K",
                           round.name()));
      return;
    end
    round.mispredict = 1'b1;
    run_round(round);
    check_round(round, check_kill(round, round.name()));
  endtask

  virtual function void check_round(rn_kill_round round, bit reached);
  endfunction

  function void registers();
    set_register(1, 64'h0000_0000_1000_0000 + 64'(8 * $urandom_range(4095)));
    set_register(2, random_value());
    set_register(3, random_value() | 64'h1);
    set_register(4, 64'd3);
    set_register(5, random_value());
    wait_idle();
  endfunction

  virtual function void final_check();
    require(watched > 0, "a killed register watched to the end");
    if (reached.exists("killed in its select cycle, KILL_MUL"))
      require(slot_checks == 4, "the killed multiply's slot probed from K + 2 to K + 5");
    require_wanted();
  endfunction
endclass

// EVERY PORT KIND
class rn_test_kill_select extends rn_test_kill;
  function new(rn_env env);
    super.new(env);
    for (int kind = KILL_ALU; kind <= KILL_CORR; kind++) begin
      kill_kind_e named = kill_kind_e'(kind);
      want({"killed in its select cycle, ", named.name()});
    end
    want("killed entry taken by the next group, KILL_MUL");
    want("killed entry taken by the next group, KILL_DIV");
    want("killed entry taken by the next group, KILL_STD");
    want("killed branch granted on ALU0");
    want("killed branch granted on ALU1");
  endfunction

  virtual task body();
    registers();
    settle();
    for (int kind = KILL_ALU; kind < KILL_CORR; kind++)
      if (kind != KILL_BRANCH) kill_case(kill_kind_e'(kind));
    kill_case(KILL_CORR, 0, 0, 0);
    for (int variant = 0; variant < 4; variant++) kill_case(KILL_BRANCH, variant);
    require_flips_done();
  endtask
endclass

// TAG REUSE AFTER A KILLED LAUNCH
// Rename hands the killed ALU op's tag to the first correct-path producer,
// whose consumers must wait for its own value.
class rn_test_kill_reuse extends rn_test_kill;
  localparam int PRODUCERS = 4;
  localparam string PRODUCER_NAMES[PRODUCERS] = '{"an ALU op", "a multiply", "a load hit", "a load miss"};
  int producer_kind;
  int reuses;

  function new(rn_env env);
    super.new(env);
    reuse_after_kill = 1'b1;
    for (int kind = 0; kind < PRODUCERS; kind++)
      want({"killed tag reused in K + 1 by ", PRODUCER_NAMES[kind]});
  endfunction

  virtual function void follow_group(rn_kill_round round);
    case (producer_kind)
      1: round.follow = op(UOP_MUL, 21, 2, 3);
      2: round.follow = load(21, 1, OUTCOME_HIT);
      3: round.follow = load(21, 1, OUTCOME_MISS, 6);
      default: round.follow = op_imm(UOP_ADD, 21, 2, 32'd7);
    endcase
    round.follow_users.push_back(op(UOP_XOR, 22, 21, 1));
    group_end();
    round.follow_users.push_back(op(UOP_ADD, 23, 21, 2));
    group_end();
  endfunction

  virtual function void check_round(rn_kill_round round, bit reached);
    rn_uop follow = uop_at(round.follow);
    string what = {"reuse by ", PRODUCER_NAMES[producer_kind]};
    if (follow == null || round.kill_cycle < 0) return;
    if (follow.fields.dest_tag != round.reuse_tag || follow.dispatch_cycle != round.kill_cycle + 1) begin
      book.error($sformatf("%s: case not reached, tag %0d taken in K + %0d, the killed tag is %0d",
                           what, follow.fields.dest_tag, follow.dispatch_cycle - round.kill_cycle,
                           round.reuse_tag));
      return;
    end
    foreach (round.follow_users[i]) begin
      rn_uop user = uop_at(round.follow_users[i]);
      if (!done(round.follow_users[i])) return;
      if (user.complete_cycle <= follow.complete_cycle)
        book.error($sformatf("%s: consumer %0d completes in %0d, its producer in %0d", what, i,
                             user.complete_cycle, follow.complete_cycle));
    end
    reuses++;
    if (reached) hit({"killed tag reused in K + 1 by ", PRODUCER_NAMES[producer_kind]});
  endfunction

  virtual task body();
    registers();
    settle();
    for (int round = 0; round < 2 * PRODUCERS; round++) begin
      producer_kind = round % PRODUCERS;
      kill_case(KILL_ALU);
    end
  endtask

  virtual function void final_check();
    super.final_check();
    require(reuses == 2 * PRODUCERS, $sformatf("%0d of %0d reuse rounds checked", reuses,
                                               2 * PRODUCERS));
  endfunction
endclass

// KILL WITH A CANCEL OR A FILL NOTICE IN THE SAME CYCLE
// Variants 0 and 1 put the missed load on the wrong path, 2 and 3 ahead of
// the branch. Even variants take the fill notice in the cancel cycle.
class rn_test_kill_cancel extends rn_test_kill;
  function new(rn_env env);
    super.new(env);
    for (int variant = 0; variant < 4; variant++)
      want($sformatf("kill and cancel in one cycle, variant %0d", variant));
    want("kill with the fill notice of a killed load");
  endfunction

  virtual function void check_round(rn_kill_round round, bit reached);
    rn_uop load_uop = uop_at(round.load_item);
    int kill = round.kill_cycle;
    string what = round.name();
    if (load_uop == null || kill < 0) return;
    if (round.kind == KILL_FILL) begin
      if (load_uop.fill_taken_cycle != kill) begin
        book.error($sformatf("%s: case not reached, notice taken in %0d, kill in %0d", what,
                             load_uop.fill_taken_cycle, kill));
        return;
      end
      if (load_uop.completed) book.error({what, ": the killed load completed after its fill"});
      if (reached) hit("kill with the fill notice of a killed load");
      return;
    end
    if (round.variant % 2 == 0 && load_uop.fill_taken_cycle != kill)
      book.error($sformatf("%s: notice taken in %0d, expected the kill cycle %0d", what,
                           load_uop.fill_taken_cycle, kill));
    if (round.variant >= 2) begin
      if (!done(round.load_item) || !done(round.follow)) return;
      if (uop_at(round.follow).complete_cycle <= load_uop.complete_cycle)
        book.error({what, ": the reader of the load completes before it"});
    end else if (load_uop.completed) book.error({what, ": the killed load completed"});
    if (reached) hit($sformatf("kill and cancel in one cycle, variant %0d", round.variant));
  endfunction

  virtual task body();
    registers();
    settle();
    for (int variant = 0; variant < 4; variant++)
      kill_case(KILL_CANCEL, variant, 0, MAX_CHAIN, variant % 2 == 0 ? 4 : 8);
    for (int chain = 2; chain <= 4; chain++) kill_case(KILL_FILL, 0, chain, chain);
  endtask
endclass

function automatic rn_test create_kill_test(string name, rn_env env);
  case (name)
    "kill_select": begin
      rn_test_kill_select test = new(env);
      return test;
    end
    "kill_reuse": begin
      rn_test_kill_reuse test = new(env);
      return test;
    end
    "kill_cancel": begin
      rn_test_kill_cancel test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
