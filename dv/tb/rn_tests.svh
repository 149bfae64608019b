// TESTS
class rn_test;
  rn_env   env;
  rn_book  book;
  rn_knobs knobs;
  int      program_thread;  // the thread that the program helpers write to

  function new(rn_env env);
    this.env = env;
    book = env.book;
    knobs = env.knobs;
  endfunction

  virtual function void configure();
    if (!knobs.randomize()) book.fatal("knobs do not randomize");
  endfunction

  virtual task run();
    env.start($urandom_range(8, 3));
    body();
    env.run_until_idle();
    if (!book.stop) final_check();
  endtask

  virtual task body();
  endtask

  virtual function void cycle_hook(int cycle);
  endfunction

  virtual function void final_check();
  endfunction

  // PROGRAM HELPERS
  function void use_thread(int thread);
    program_thread = thread;
  endfunction

  function rn_instr add(rn_instr item);
    env.generators[program_thread].directed.push_back(item);
    return item;
  endfunction

  function rn_instr op(uop_e uop, int rd, int rs1, int rs2 = 0);
    return add(rn_instr::make(uop, rd, rs1, rs2));
  endfunction

  function rn_instr op_imm(uop_e uop, int rd, int rs1, logic [IMM_W-1:0] imm);
    return add(rn_instr::make(uop, rd, rs1, 0, 1'b1, imm));
  endfunction

  function rn_instr branch(uop_e uop, int rs1, int rs2, bit mispredict, bit wrong_path = 0);
    rn_instr item = rn_instr::make(uop, 0, rs1, rs2, 1'b0, 32'd64);
    item.mispredict = mispredict;
    item.shadow = wrong_path;
    return add(item);
  endfunction

  function rn_instr store(uop_e uop, int base, int data, logic [IMM_W-1:0] imm);
    return add(rn_instr::make(uop, 0, base, data, 1'b1, imm));
  endfunction

  function rn_instr shadow(rn_instr item);
    item.shadow = 1'b1;
    return item;
  endfunction

  function void group_end();
    void'(add(rn_instr::marker(ITEM_GROUP_END)));
  endfunction

  function void wait_cycles(int count);
    void'(add(rn_instr::marker(ITEM_WAIT_CYCLES, count)));
  endfunction

  function void wait_idle();
    void'(add(rn_instr::marker(ITEM_WAIT_IDLE)));
  endfunction

  function void wait_branches();
    void'(add(rn_instr::marker(ITEM_WAIT_BRANCHES)));
  endfunction

  function void set_register(int rd, xdata_t value);
    rn_instr items[$];
    rn_generator::load_constant(items, rd, value);
    foreach (items[i]) void'(add(items[i]));
  endfunction

  function xdata_t random_value();
    return {$urandom(), $urandom()};
  endfunction

  function void random_traffic(int unsigned count);
    env.generator.random_limit += count;
    env.generator.random_enable = 1'b1;
  endfunction

  // A directed instruction that never completed is an error of its own
  function bit done(rn_instr item);
    if (item != null && item.first() != null && item.first().completed) return 1'b1;
    book.error($sformatf("directed %s did not complete", item == null ? "item" : item.uop.name()));
    return 1'b0;
  endfunction

  function void require(bit condition, string what);
    if (!condition) book.error({"case not reached: ", what});
  endfunction

  // Every thread that draws an FP share retires FP ops of the FP port
  function void require_fp_traffic();
    for (int thread = 0; thread < env.num_threads; thread++)
    if (env.thread_on(thread) && env.thread_knobs[thread].fp_pct > 0)
      require(env.robs[thread].fp_retired > 0, $sformatf("FP ops retired by thread %0d", thread));
  endfunction
endclass

// ALU CHAIN
class rn_test_alu_chain extends rn_test;
  localparam int LENGTH = 1000;
  localparam uop_e CHAIN_OPS[13] = '{
      UOP_ADD,
      UOP_SUB,
      UOP_XOR,
      UOP_OR,
      UOP_AND,
      UOP_SLL,
      UOP_SRL,
      UOP_SRA,
      UOP_ADDW,
      UOP_SUBW,
      UOP_SLLW,
      UOP_SRLW,
      UOP_SRAW
  };
  rn_instr chain[$];

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    if (!knobs.randomize() with {
          retire_width == 8;
          rob_size == 256;
        })
      book.fatal("knobs do not randomize");
  endfunction

  virtual task body();
    set_register(1, random_value());
    set_register(2, random_value() | 64'h1);
    wait_idle();
    for (int i = 0; i < LENGTH; i++) begin
      uop_e uop = CHAIN_OPS[$urandom_range(12)];
      if (!(uop inside {UOP_SUB, UOP_SUBW}) && $urandom_range(1))
        chain.push_back(op_imm(
                        uop,
                        1,
                        1,
                        uop inside {UOP_SLL, UOP_SRL, UOP_SRA, UOP_SLLW,
                                                      UOP_SRLW, UOP_SRAW}
                                              ? 32'($urandom_range(
                            3
                        )) : 32'($urandom_range(
                            4095))
                        ));
      else chain.push_back(op(uop, 1, 1, 2));
    end
  endtask

  virtual function void final_check();
    int late = 0;
    int first_late = -1;
    int first;
    int last;
    foreach (chain[i])
    if (chain[i].first() == null || !chain[i].first().completed) begin
      book.error($sformatf("chain op %0d did not complete", i));
      return;
    end
    for (int i = 1; i < LENGTH; i++)
    if (chain[i].first().complete_cycle - chain[i-1].first().complete_cycle != 1) begin
      if (first_late < 0) first_late = i;
      late++;
    end
    first = chain[0].first().complete_cycle;
    last  = chain[LENGTH-1].first().complete_cycle;
    env.figure("alu_chain_cycles_per_op", real'(last - first) / real'(LENGTH - 1), "cycles");
    if (late > 0)
      book.error($sformatf(
                 "%0d of %0d dependent ALU ops did not complete one cycle after their producer, first op %0d (gap %0d)",
                 late,
                 LENGTH - 1,
                 first_late,
                 chain[first_late].first().complete_cycle
                           - chain[first_late-1].first().complete_cycle
                 ));
  endfunction
endclass

// ALU THROUGHPUT
class rn_test_alu_throughput extends rn_test;
  localparam int WARMUP = 300;
  localparam int WINDOW = 10000;
  localparam real TARGET = 3.9;
  int first_cycle = -1;
  int counted;
  int last_alu_cycle = -1;
  rn_instr first_op;

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    if (!knobs.randomize() with {
          retire_width == 8;
          rob_size == 256;
        })
      book.fatal("knobs do not randomize");
  endfunction

  virtual task body();
    int total = NUM_ALU * (WARMUP + WINDOW) + 6 * 400;
    for (int reg_index = 1; reg_index <= 4; reg_index++) set_register(reg_index, random_value());
    wait_idle();
    for (int i = 0; i < total; i++) begin
      uop_e uop = rn_test_alu_chain::CHAIN_OPS[$urandom_range(12)];
      int rd = 5 + i % 27;
      int rs1 = $urandom_range(4, 1);
      rn_instr item;
      if (!(uop inside {UOP_SUB, UOP_SUBW}) && $urandom_range(1))
        item = op_imm(uop, rd, rs1, 32'($urandom_range(31)));
      else item = op(uop, rd, rs1, $urandom_range(4, 1));
      if (i == 0) first_op = item;
    end
  endtask

  virtual function void cycle_hook(int cycle);
    int alu_completions = 0;
    for (int channel = 0; channel < NUM_ALU; channel++)
    if (env.sample_cmp[channel].valid) alu_completions++;
    if (alu_completions == 0) return;
    last_alu_cycle = cycle;
    if (first_cycle < 0 && first_op != null && first_op.first() != null
        && first_op.first().completed)
      first_cycle = first_op.first().complete_cycle;
    if (first_cycle >= 0 && cycle >= first_cycle + WARMUP && cycle < first_cycle + WARMUP + WINDOW)
      counted += alu_completions;
  endfunction

  virtual function void final_check();
    real rate = real'(counted) / real'(WINDOW);
    if (first_cycle < 0 || last_alu_cycle < first_cycle + WARMUP + WINDOW) begin
      book.error("ALU traffic ended before the measurement window closed");
      return;
    end
    env.figure("alu_issue_rate", rate, "ops_per_cycle");
    if (NUM_ALU == 4 && rate < TARGET)
      book.error($sformatf("ALU issue rate %0.3f per cycle, the target is %0.1f", rate, TARGET));
  endfunction
endclass

// LOAD HIT TO USE
class rn_test_load_hit_use extends rn_test;
  localparam int PAIRS = 60;
  rn_instr loads[$];
  rn_instr users[$];
  int kinds[$];

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    if (!knobs.randomize()) book.fatal("knobs do not randomize");
  endfunction

  virtual task body();
    set_register(1, 64'h0000_0000_1000_0000);
    set_register(2, random_value());
    wait_idle();
    for (int i = 0; i < PAIRS; i++) begin
      int kind = i % 5;
      rn_instr load = op_imm(
          rn_generator::LOAD_OPS[$urandom_range(
              6
          )],
          5,
          1,
          rn_generator::imm_value_12(
              $urandom_range(4095))
      );
      rn_instr user;
      load.outcome = OUTCOME_HIT;
      case (kind)
        0: user = op_imm(UOP_ADD, 6, 5, 32'd1);
        1: begin
          user = op_imm(UOP_LD, 7, 5, 32'd0);
          user.outcome = OUTCOME_HIT;
        end
        2: user = store(UOP_SD, 1, 5, 32'd64);
        3: user = store(UOP_SW, 5, 2, 32'd0);
        default: user = op(UOP_MUL, 8, 5, 2);
      endcase
      group_end();
      wait_idle();
      loads.push_back(load);
      users.push_back(user);
      kinds.push_back(kind);
    end
  endtask

  virtual function void final_check();
    int worst = 0;
    foreach (loads[i]) begin
      rn_uop load = loads[i].first();
      rn_uop user = users[i].first();
      int address_cycle;
      int execute;
      if (load == null || user == null || !load.completed) begin
        book.error($sformatf("load pair %0d did not run", i));
        continue;
      end
      address_cycle = load.last_lsu_request;
      case (kinds[i])
        0: execute = user.complete_cycle - 1;
        1, 3: execute = user.last_lsu_request;
        2: execute = users[i].uops[1].std_cycle;
        default: execute = user.complete_cycle - 4;
      endcase
      if (execute - address_cycle > worst) worst = execute - address_cycle;
      if (execute != address_cycle + 4)
        book.error($sformatf(
                   "load pair %0d (%s): dependent executes %0d cycles after the address cycle %0d, expected 4",
                   i,
                   user.fields.uop.name(),
                   execute - address_cycle,
                   address_cycle
                   ));
    end
    env.figure("load_hit_use_cycles", real'(worst), "cycles");
  endfunction
endclass

// MULTIPLY AND DIVIDE
class rn_test_mdu_mix extends rn_test;
  localparam int NUM_EDGES = 10;
  // Smaller groups keep one multiply a cycle flowing through a small partition
  localparam int STREAM_GROUP = MDU_ENTRIES >= 16 ? DISPATCH_WIDTH : 1;
  localparam real STREAM_TARGET = 0.95;
  rn_instr mul_chain[$];
  rn_instr mixed_chain[$];
  rn_instr stream[$];
  rn_instr stream_divide;

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    if (!knobs.randomize() with {
          retire_width == 8;
          rob_size == 256;
        })
      book.fatal("knobs do not randomize");
  endfunction

  virtual task body();
    int count = 0;

    // Edge operands in x1 to x10
    for (int i = 0; i < NUM_EDGES; i++) set_register(1 + i, rn_generator::EDGE_VALUES[i]);
    wait_idle();
    foreach (rn_generator::MUL_OPS[k])
      for (int i = 0; i < NUM_EDGES; i++)
        for (int j = 0; j < NUM_EDGES; j++)
          void'(op(rn_generator::MUL_OPS[k], 11 + count++ % 20, 1 + i, 1 + j));
    foreach (rn_generator::DIV_OPS[k])
      for (int i = 0; i < NUM_EDGES; i++)
        for (int j = 0; j < NUM_EDGES; j++)
          if (j == 0 || (i == 3 && j == 2) || (i == 5 && j == 2) || $urandom_range(9) == 0)
            void'(op(rn_generator::DIV_OPS[k], 11 + count++ % 20, 1 + i, 1 + j));
    wait_idle();

    // Multiply chain
    set_register(12, random_value() | 64'h1);
    set_register(11, random_value());
    wait_idle();
    for (int i = 0; i < 40; i++)
      mul_chain.push_back(op(rn_generator::MUL_OPS[$urandom_range(4)], 11, 11, 12));
    wait_idle();

    // Divide chain and a mixed chain
    set_register(13, random_value());
    set_register(14, 64'd3);
    wait_idle();
    for (int i = 0; i < 8; i++) void'(op(rn_generator::DIV_OPS[$urandom_range(7)], 13, 13, 14));
    wait_idle();
    for (int i = 0; i < 24; i++) begin
      case (i % 4)
        0: mixed_chain.push_back(op(rn_generator::MUL_OPS[$urandom_range(4)], 15, 15, 12));
        1: mixed_chain.push_back(op_imm(UOP_XOR, 15, 15, 32'($urandom())));
        2: mixed_chain.push_back(op(rn_generator::DIV_OPS[$urandom_range(7)], 15, 15, 14));
        default: mixed_chain.push_back(op_imm(UOP_ADD, 15, 15, 32'($urandom_range(4095))));
      endcase
    end
    wait_idle();

    // A long divide while one multiply issues every cycle
    set_register(20, 64'h7fff_ffff_ffff_fff1);
    set_register(21, 64'd3);
    set_register(22, random_value());
    wait_idle();
    stream_divide = op(UOP_DIVU, 23, 20, 21);
    for (int i = 0; i < 120; i++) begin
      if (i % STREAM_GROUP == 0) group_end();
      stream.push_back(op(UOP_MUL, 24 + i % 8, 22, 1 + i % NUM_EDGES));
    end
    wait_idle();
  endtask

  virtual function void final_check();
    rn_uop divide;
    int last_mul = -1;
    int first_mul = -1;
    real rate;
    foreach (mul_chain[i]) if (!done(mul_chain[i])) return;
    foreach (mixed_chain[i]) if (!done(mixed_chain[i])) return;
    foreach (stream[i]) if (!done(stream[i])) return;
    if (!done(stream_divide)) return;
    for (int i = 1; i < mul_chain.size(); i++) begin
      int gap = mul_chain[i].first().complete_cycle - mul_chain[i-1].first().complete_cycle;
      if (gap != 4) begin
        book.error(
            $sformatf(
            "multiply chain op %0d completes %0d cycles after its producer, expected 4", i, gap));
        break;
      end
    end
    for (int i = 1; i < mixed_chain.size(); i++) begin
      rn_uop producer = mixed_chain[i-1].first();
      rn_uop consumer = mixed_chain[i].first();
      if (consumer.op_class == CLASS_ALU && consumer.complete_cycle != producer.complete_cycle + 1)
        book.error($sformatf(
                   "ALU op %0d of the mixed chain completes %0d cycles after its %s producer, expected 1",
                   i,
                   consumer.complete_cycle - producer.complete_cycle,
                   producer.fields.uop.name()
                   ));
    end
    divide = stream_divide.first();
    foreach (stream[i]) begin
      int finished = stream[i].first().complete_cycle;
      if (finished > last_mul) last_mul = finished;
      if (first_mul < 0 || finished < first_mul) first_mul = finished;
    end
    rate = real'(stream.size()) / real'(last_mul - first_mul + 1);
    env.figure("multiply_stream_rate", rate, "ops_per_cycle");
    // Eight MDU entries cannot carry one multiply a cycle, because the divide
    // holds one entry and each multiply holds its own for eight cycles, so
    // only the larger builds must reach the rate.
    if (MDU_ENTRIES >= 16) require(rate >= STREAM_TARGET, "one multiply a cycle around the divide");
    env.figure("divide_under_multiply_stream_cycles",
               real'(divide.complete_cycle - divide.dispatch_cycle), "cycles");
    if (divide.complete_cycle > last_mul)
      book.error($sformatf(
                 "divide completes in cycle %0d, after the whole multiply stream (%0d)",
                 divide.complete_cycle,
                 last_mul
                 ));
  endfunction
endclass

// BRANCH MISPREDICT
class rn_test_branch_mispredict extends rn_test;
  localparam int ROUNDS = 3;
  rn_instr kill_branch[$];
  rn_instr shadow_first[$];
  rn_instr correct_group[$][$];
  int worst_kill_to_dispatch;

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    if (!knobs.randomize() with {
          weight_branch inside {[20 : 40]};
          weight_jump inside {[5 : 15]};
          mispredict_pct inside {[20 : 50]};
          weight_div <= 3;
          retire_width >= 4;
          rob_size >= 128;
        })
      book.fatal("knobs do not randomize");
  endfunction

  // A branch behind two divides, with the wrong path filling every ALU
  // partition, and the correct path right after the kill.
  function void full_partition_round();
    int fill = NUM_ALU * ALU_ENTRIES + 3 * DISPATCH_WIDTH;
    rn_instr correct[$];
    set_register(3, 64'h7fff_ffff_ffff_fff1);
    set_register(4, 64'd3);
    wait_idle();
    void'(op(UOP_DIVU, 9, 3, 4));
    void'(op(UOP_DIVU, 10, 9, 4));
    kill_branch.push_back(branch(UOP_BEQ, 10, 0, 1'b1));
    group_end();
    for (int i = 0; i < fill; i++) begin
      rn_instr wrong = op_imm(UOP_ADD, 11 + i % 16, 10, 32'(i));
      wrong.shadow = 1'b1;
      if (i == 0) shadow_first.push_back(wrong);
    end
    wait_branches();
    for (int i = 0; i < DISPATCH_WIDTH; i++) correct.push_back(op_imm(UOP_ADD, 11 + i, 1, 32'(i)));
    correct_group.push_back(correct);
    group_end();
    wait_idle();
  endfunction

  // Two branches that wait on one divide and resolve together when they
  // sit in different partitions.
  function void paired_round(bit older_mispredicts);
    set_register(3, 64'h0000_7fff_ffff_fff1);
    set_register(4, 64'd5);
    wait_idle();
    void'(op(UOP_DIVU, 10, 3, 4));
    if (older_mispredicts) begin
      void'(branch(UOP_BEQ, 10, 0, 1'b1));
      void'(branch(UOP_BNE, 10, 0, 1'b0, 1'b1));
      for (int i = 0; i < 12; i++) void'(shadow(op_imm(UOP_ADD, 11 + i, 1, 32'(i))));
    end else begin
      void'(branch(UOP_BNE, 10, 0, 1'b0));
      void'(branch(UOP_BEQ, 10, 0, 1'b1));
      for (int i = 0; i < 12; i++) void'(shadow(op_imm(UOP_ADD, 11 + i, 1, 32'(i))));
    end
    wait_branches();
    for (int i = 0; i < 6; i++) void'(op_imm(UOP_ADD, 11 + i, 2, 32'(i)));
    wait_idle();
  endfunction

  virtual task body();
    for (int round = 0; round < ROUNDS; round++) begin
      full_partition_round();
      paired_round(1'b0);
      paired_round(1'b1);
    end
    random_traffic(3000);
  endtask

  virtual function void final_check();
    foreach (kill_branch[i]) begin
      rn_uop owner = kill_branch[i].first();
      rn_uop wrong = shadow_first[i].first();
      int kill_cycle;
      int taken_cycle;
      int first_completion = -1;
      if (owner == null || !owner.resolved) begin
        book.error($sformatf("round %0d: the branch did not resolve", i));
        continue;
      end
      for (int j = 0; j < correct_group[i].size(); j++) if (!done(correct_group[i][j])) return;
      kill_cycle  = owner.resolve_cycle;
      taken_cycle = correct_group[i][0].first().dispatch_cycle;
      for (int j = 0; j < correct_group[i].size(); j++) begin
        int finished = correct_group[i][j].first().complete_cycle;
        if (first_completion < 0 || finished < first_completion) first_completion = finished;
      end
      require(book.stall_cycles > 0, "the wrong path never filled the ALU partitions");
      if (wrong == null || !wrong.dispatched)
        book.error($sformatf("round %0d: no wrong-path op was taken", i));
      // A group taken in K + 1 that stalls in the dispatch stages shows up
      // as a later first completion, so the figure counts from that.
      if (first_completion - 6 - kill_cycle > worst_kill_to_dispatch)
        worst_kill_to_dispatch = first_completion - 6 - kill_cycle;
      if (taken_cycle != kill_cycle + 1 || first_completion != taken_cycle + 6)
        book.error($sformatf(
                   "round %0d: kill in cycle %0d, correct path taken in %0d, first completion in %0d (expected %0d and %0d)",
                   i,
                   kill_cycle,
                   taken_cycle,
                   first_completion,
                   kill_cycle + 1,
                   kill_cycle + 7
                   ));
    end
    env.figure("kill_to_dispatch_cycles", real'(worst_kill_to_dispatch), "cycles");
    require(book.mispredicts[0] > 0 && book.mispredicts[1] > 0, "mispredicts on both branch ALUs");
    require(book.same_cycle_resolutions > 0, "two resolutions in one cycle");
    require(book.kill_cycle_takes > 0, "a group taken in a kill cycle");
  endfunction
endclass

// DISPATCH RACES
class rn_test_dispatch_races extends rn_test;
  localparam int MAX_OFFSET = 8;
  rn_instr producers[$];
  rn_instr consumers[$];
  int offsets[$];
  rn_instr clear_branch[$];
  rn_instr survivors[$];
  rn_instr reuse_branch[$];
  rn_instr kill_branch[$];
  rn_instr kill_cycle_group[$];

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    if (!knobs.randomize() with {
          tag_lowest == 1;
          retire_width == 8;
          rob_size == 256;
          mispredict_pct inside {[20 : 40]};
        })
      book.fatal("knobs do not randomize");
  endfunction

  function void race(int producer_kind, int offset);
    rn_instr producer;
    wait_idle();
    case (producer_kind)
      0: producer = op_imm(UOP_ADD, 5, 1, 32'($urandom_range(4095)));
      1: begin
        producer = op_imm(UOP_LD, 5, 2, 32'(8 * $urandom_range(255)));
        producer.outcome = OUTCOME_HIT;
      end
      default: producer = op(UOP_MUL, 5, 1, 3);
    endcase
    if (offset > 0) group_end();
    if (offset > 1) wait_cycles(offset - 1);
    consumers.push_back(op(UOP_XOR, 6, 5, 1));
    group_end();
    producers.push_back(producer);
    offsets.push_back(offset);
  endfunction

  // A group taken in the kill cycle of a mispredicted branch
  function void kill_cycle_round();
    wait_idle();
    kill_branch.push_back(branch(UOP_BEQ, 1, 1, 1'b1));
    group_end();
    // Two independent ops a cycle keep the group flowing in every build
    for (int i = 0; i < 16; i++) begin
      rn_instr wrong = op_imm(UOP_ADD, 11 + i % 16, 1, 32'(i));
      wrong.shadow = 1'b1;
      if (i == 10) kill_cycle_group.push_back(wrong);
      if (i % 2 == 1) void'(shadow(add(rn_instr::marker(ITEM_GROUP_END))));
    end
    wait_branches();
    void'(op_imm(UOP_ADD, 11, 1, 32'd1));
    wait_idle();
  endfunction

  // A group taken in the clear cycle, whose cleared tag is handed to the
  // next branch one cycle later. That branch mispredicts while the group
  // still waits on a divide, so the group must keep running.
  function void clear_cycle_round();
    set_register(3, 64'h7fff_ffff_ffff_fff1);
    set_register(4, 64'd3);
    wait_idle();
    void'(op(UOP_DIVU, 10, 3, 4));
    group_end();
    clear_branch.push_back(branch(UOP_BNE, 1, 1, 1'b0));
    group_end();
    for (int i = 0; i < 5; i++) begin
      void'(op_imm(UOP_ADD, 12 + i, 1, 32'(i)));
      group_end();
    end
    survivors.push_back(op_imm(UOP_ADD, 18, 10, 32'd7));
    void'(op_imm(UOP_XOR, 19, 10, 32'd9));
    group_end();
    reuse_branch.push_back(branch(UOP_BNE, 1, 1, 1'b1));
    group_end();
    for (int i = 0; i < 12; i++) void'(shadow(op_imm(UOP_ADD, 20 + i % 8, 1, 32'(i))));
    wait_branches();
    wait_idle();
  endfunction

  virtual task body();
    set_register(1, random_value());
    set_register(2, 64'h0000_0000_2000_0000);
    set_register(3, random_value());
    for (int kind = 0; kind < 3; kind++)
      for (int offset = 0; offset <= MAX_OFFSET; offset++) race(kind, offset);
    for (int round = 0; round < 3; round++) begin
      kill_cycle_round();
      clear_cycle_round();
    end
    wait_idle();
    random_traffic(1500);
  endtask

  virtual function void final_check();
    foreach (producers[i]) begin
      rn_uop producer = producers[i].first();
      rn_uop consumer = consumers[i].first();
      int expected;
      if (producer == null || consumer == null || !consumer.completed) continue;
      if (consumer.dispatch_cycle - producer.dispatch_cycle != offsets[i]) begin
        book.error($sformatf(
                   "race %0d: consumer taken %0d cycles after its producer, offered %0d",
                   i,
                   consumer.dispatch_cycle - producer.dispatch_cycle,
                   offsets[i]
                   ));
        continue;
      end
      expected = producer.complete_cycle + 1;
      if (consumer.dispatch_cycle + 6 > expected) expected = consumer.dispatch_cycle + 6;
      if (consumer.complete_cycle != expected)
        book.error($sformatf(
                   "race %0d: %s producer, consumer taken %0d cycles later completes in %0d, expected %0d",
                   i,
                   producer.fields.uop.name(),
                   offsets[i],
                   consumer.complete_cycle,
                   expected
                   ));
    end
    foreach (kill_branch[i]) begin
      rn_uop owner = kill_branch[i].first();
      rn_uop wrong = kill_cycle_group[i].first();
      require(
          owner != null && owner.resolved && wrong != null && wrong.dispatched
              && wrong.dispatch_cycle == owner.resolve_cycle,
          $sformatf("round %0d: a group taken in the kill cycle", i));
    end
    foreach (clear_branch[i]) begin
      rn_uop cleared = clear_branch[i].first();
      rn_uop survivor = survivors[i].first();
      rn_uop reuse = reuse_branch[i].first();
      require(
          cleared != null && survivor != null && survivor.dispatched
              && survivor.dispatch_cycle == cleared.resolve_cycle,
          $sformatf("round %0d: a group taken in the clear cycle", i));
      require(
          reuse != null && reuse.fields.br_tag == cleared.fields.br_tag
              && reuse.dispatch_cycle == cleared.resolve_cycle + 1,
          $sformatf("round %0d: the cleared tag reused in the next cycle", i));
      require(
          reuse != null && survivor != null && reuse.resolved && survivor.completed
              && reuse.resolve_cycle < survivor.complete_cycle,
          $sformatf("round %0d: the reused tag killed while the cleared group waits", i));
    end
  endfunction
endclass

// BACKPRESSURE
class rn_test_backpressure extends rn_test;
  typedef enum int {
    FILL_ALU,
    FILL_MDU,
    FILL_LOAD,
    FILL_STD
  } fill_e;

  fill_e fill;
  bit filling;
  rn_instr blocker;
  int capacity;
  int most;
  int scenario_stalls;

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    if (!knobs.randomize() with {
          retire_width >= 4;
          rob_size == 256;
        })
      book.fatal("knobs do not randomize");
  endfunction

  function bit counts(rn_uop uop);
    case (fill)
      FILL_ALU:  return uop.op_class == CLASS_ALU;
      FILL_MDU:  return uop.op_class == CLASS_MDU;
      FILL_LOAD: return uop.is_load();
      default:   return uop.is_std();
    endcase
  endfunction

  // While the blocker runs nothing of the class completes, so every taken
  // micro-op of the class holds an entry once it is past the dispatch
  // stages. A stalled DS1 and the group waiting in front of it are the last
  // two groups taken.
  virtual function void cycle_hook(int cycle);
    int held = 0;
    int recent = 0;
    rn_uop block;
    if (!filling || blocker == null) return;
    block = blocker.first();
    if (block == null || !block.dispatched || block.completed) return;
    if (env.stall_run > 0) scenario_stalls++;
    foreach (book.window[i]) begin
      rn_uop uop = book.window[i];
      if (!uop.dispatched || uop.completed || !counts(uop)) continue;
      held++;
      if (uop.dispatch_cycle == env.rename.take_history[0]
          || (env.rename.take_history.size() > 1
              && uop.dispatch_cycle == env.rename.take_history[1]))
        recent++;
    end
    if (held - recent > capacity)
      book.error($sformatf(
                 "%s: %0d micro-ops hold entries of %0d", fill.name(), held - recent, capacity));
    if (held - recent > most) most = held - recent;
  endfunction

  task fill_round(fill_e kind);
    int chain;
    fill = kind;
    most = 0;
    scenario_stalls = 0;
    case (kind)
      FILL_ALU:  capacity = NUM_ALU * ALU_ENTRIES;
      FILL_MDU:  capacity = MDU_ENTRIES;
      FILL_LOAD: capacity = 2 * AGU_ENTRIES;
      default:   capacity = STD_ENTRIES;
    endcase
    chain = kind == FILL_MDU ? 1 : capacity / 25 + 2;

    set_register(3, 64'h7fff_ffff_ffff_fff1);
    set_register(4, 64'd3);
    set_register(5, 64'h0000_0000_3000_0000);
    wait_idle();
    env.run_until_idle();
    void'(op(UOP_DIVU, 10, 3, 4));
    for (int i = 1; i < chain; i++) void'(op(UOP_DIVU, 10, 10, 4));
    blocker = env.generator.directed[$];
    filling = 1'b1;

    // A multiply rides with the divide so that pairs fill the partition exactly
    if (kind == FILL_MDU) begin
      void'(op(UOP_MUL, 11, 10, 5));
      group_end();
    end
    for (int i = 0; i < capacity + 3 * DISPATCH_WIDTH; i++) begin
      case (kind)
        FILL_ALU:  void'(op_imm(UOP_ADD, 11 + i % 16, 10, 32'(i)));
        FILL_MDU:  void'(op(UOP_MUL, 11 + i % 16, 10, 5));
        FILL_LOAD: void'(op_imm(UOP_LBU, 11 + i % 16, 10, 32'(i)));
        default:   void'(store(UOP_SD, 5, 10, 32'(8 * i)));
      endcase
      if (kind != FILL_MDU || i % 2 == 1) group_end();
    end
    env.run_until_idle();
    filling = 1'b0;
    if (most != capacity)
      book.error($sformatf(
                 "%s: the partitions held at most %0d of %0d entries while blocked",
                 kind.name(),
                 most,
                 capacity
                 ));
    require(scenario_stalls > 0, $sformatf("%s: a stall while the partitions are full", kind.name()
            ));
  endtask

  virtual task run();
    env.start($urandom_range(8, 3));
    fill_round(FILL_ALU);
    fill_round(FILL_MDU);
    fill_round(FILL_LOAD);
    fill_round(FILL_STD);
    if (!knobs.randomize() with {
          retire_width >= 2;
          weight_div inside {[3 : 10]};
          weight_mul >= 10;
          dep_pct >= 50;
          chain_depth >= 6;
          offer_pct == 100;
        })
      book.fatal("knobs do not randomize");
    random_traffic(3000);
    env.run_until_idle();
    if (!book.stop) final_check();
  endtask
endclass

// RANDOM FLUSHES
class rn_test_flush_random extends rn_test;
  rn_instr flush_branches[$];
  rn_instr flush_stores[$];
  int flushed_at_kill;
  int flushed_at_store_data;

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    if (!knobs.randomize() with {
          flush_per_10k inside {[40 : 150]};
          mispredict_pct inside {[10 : 40]};
          weight_div inside {[2 : 8]};
        })
      book.fatal("knobs do not randomize");
  endfunction

  // A flush in the cycle a mispredicted branch kills or in the cycle
  // before, so that the kill falls into F + 1, and while a divide runs.
  // The branch reads ready registers in an idle cluster, so it resolves six
  // cycles after dispatch. Even rounds flush in that cycle, odd rounds one
  // cycle earlier.
  virtual function void cycle_hook(int cycle);
    foreach (flush_branches[i]) begin
      rn_uop owner = flush_branches[i].first();
      int offset = i % 2 == 0 ? 6 : 5;
      if (owner == null || !owner.dispatched) continue;
      if (owner.dispatch_cycle == cycle) env.rob.flush_at.push_back(cycle + offset);
      if (owner.dispatch_cycle + offset == cycle && env.rob.flush_driven && !owner.resolved)
        flushed_at_kill++;
    end

    // The store data of an idle cluster is sent five cycles after dispatch.
    // A flush six cycles after dispatch meets it in R1, and one five cycles
    // after dispatch suppresses the send itself.
    foreach (flush_stores[i]) begin
      rn_uop data = flush_stores[i].uops.size() > 1 ? flush_stores[i].uops[1] : null;
      int offset = i % 2 == 0 ? 6 : 5;
      if (data == null || !data.dispatched) continue;
      if (data.dispatch_cycle == cycle) env.rob.flush_at.push_back(cycle + offset);
      if (data.dispatch_cycle + offset == cycle && env.rob.flush_driven
          && data.std_count == (offset == 6 ? 1 : 0))
        flushed_at_store_data++;
    end
  endfunction

  virtual task body();
    random_traffic(2000);
    env.run_until_idle();
    for (int round = 0; round < 6; round++) begin
      knobs.flush_per_10k = 0;
      wait_idle();
      flush_branches.push_back(branch(UOP_BEQ, 1, 1, 1'b1));
      group_end();
      for (int i = 0; i < 24; i++) void'(shadow(op_imm(UOP_ADD, 11 + i % 16, 1, 32'(i))));
      wait_branches();
      void'(op(UOP_DIVU, 12, 3, 4));
      void'(op(UOP_MUL, 13, 3, 4));
      wait_idle();
      env.run_until_idle();
    end
    for (int round = 0; round < 4; round++) begin
      wait_idle();
      flush_stores.push_back(store(UOP_SD, 1, 2, 32'(16 * round)));
      group_end();
      wait_idle();
      env.run_until_idle();
    end
    knobs.flush_per_10k = 100;
    random_traffic(2000);
  endtask

  virtual function void final_check();
    require(book.flushes > 0, "a flush");
    require(flushed_at_kill == flush_branches.size(),
            "a flush in or just before the kill cycle of every directed branch");
    require(flushed_at_store_data == flush_stores.size(),
            "a flush while every directed store data is sent or in R1");
    require(book.flush_with_kill >= flush_branches.size(),
            "a mispredict due in every directed flush or the cycle after");
  endfunction
endclass

// RESET UNDER TRAFFIC
class rn_test_reset_traffic extends rn_test;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h524e_0101;
  rn_apb_access reads[$];
  int first_ready_takes;
  int checked_resets;
  int watch_release = -1;

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void cycle_hook(int cycle);
    if (env.first_ready_cycle == cycle && env.release_cycle >= 0) begin
      checked_resets++;
      if (env.rename.last_take == cycle) first_ready_takes++;
      else
        book.error(
            "the group offered through initialization was not taken in the first ready cycle");
    end
  endfunction

  virtual task run();
    env.start($urandom_range(8, 3));
    reads.push_back(env.apb_read(12'h000));
    body();
    env.run_until_idle();
    if (!book.stop) final_check();
  endtask

  virtual task body();
    for (int round = 0; round < 4; round++) begin
      random_traffic(400);
      env.run_cycles($urandom_range(300, 60));
      if (round == 3) begin
        // Setup phase while the reset is still asserted
        env.reset_dut(1, 1'b1);
        reads.push_back(env.apb_read(12'h000));
        env.run_cycles(1);
      end else begin
        env.reset_dut($urandom_range(5, 1), round % 2 == 0, 1'b1);
        reads.push_back(env.apb_current);
      end
    end
    random_traffic(400);
  endtask

  virtual function void final_check();
    foreach (reads[i]) begin
      if (reads[i] == null || !reads[i].done) book.error($sformatf("APB read %0d not served", i));
      else if (reads[i].slverr || reads[i].rdata != ID_VALUE)
        book.error($sformatf(
                   "APB read %0d of ID gives %h, error %0d, expected %h",
                   i,
                   reads[i].rdata,
                   reads[i].slverr,
                   ID_VALUE
                   ));
    end
    require(checked_resets >= 5 && first_ready_takes == checked_resets,
            "a dispatch in the first ready cycle after every reset");
  endfunction
endclass

// RANDOM
class rn_test_random extends rn_test;
  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    if (!knobs.randomize() with {flush_per_10k <= 30;}) book.fatal("knobs do not randomize");
    if ($urandom_range(1)) knobs.flush_per_10k = 0;
    knobs.draw_fp();
  endfunction

  virtual task body();
    random_traffic(20000);
  endtask

  virtual function void final_check();
    require_fp_traffic();
  endfunction
endclass

function automatic rn_test create_test(string name, rn_env env);
  case (name)
    "alu_chain": begin
      rn_test_alu_chain test = new(env);
      return test;
    end
    "alu_throughput": begin
      rn_test_alu_throughput test = new(env);
      return test;
    end
    "load_hit_use": begin
      rn_test_load_hit_use test = new(env);
      return test;
    end
    "mdu_mix": begin
      rn_test_mdu_mix test = new(env);
      return test;
    end
    "branch_mispredict": begin
      rn_test_branch_mispredict test = new(env);
      return test;
    end
    "dispatch_races": begin
      rn_test_dispatch_races test = new(env);
      return test;
    end
    "backpressure": begin
      rn_test_backpressure test = new(env);
      return test;
    end
    "flush_random": begin
      rn_test_flush_random test = new(env);
      return test;
    end
    "reset_traffic": begin
      rn_test_reset_traffic test = new(env);
      return test;
    end
    "random", "random_xinit": begin
      rn_test_random test = new(env);
      return test;
    end
    "ecc_single", "ecc_three_regs", "ecc_double", "parity", "apb_regs":
    return create_ecc_test(name, env);
    "smt_random", "smt_flush_random", "smt_stress": return create_smt_base_test(name, env);
    "fp_fma_chain", "fp_throughput", "fp_three_wake", "fp_load_hit_use", "fp_load_miss_chain",
        "fp_ecc", "fp_slots", "fp_kill_flush":
    return create_fp_test(name, env);
    // TWO-THREAD TESTS
    "smt_fair_select", "smt_corr_bound", "smt_div_bound", "smt_reserve_stall", "smt_reserve_zero",
        "smt_reserve_apb", "smt_chain_other", "smt_chain_flush", "smt_flush_position",
        "smt_flush_beside", "smt_reg_reuse", "smt_flush_slot":
    return create_smt_test(name, env);
    default: return create_load_test(name, env);
  endcase
endfunction
