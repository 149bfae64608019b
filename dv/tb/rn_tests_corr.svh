// CORRECTED-PATH TESTS
// One directed stream run twice, clean and with flips, and how late each
// item of the flipped run must be against the clean one
class rn_corr_pair;
  string what;
  rn_instr clean[$];
  rn_instr dirty[$];
  int late[$];  // cycles, first micro-op of the item
  int late_data[$];  // cycles, store-data half of a store
  rn_instr gap_from[$];  // back-to-back checks in the flipped run
  rn_instr gap_to[$];
  int gap[$];
endclass

// A second bit flipped into a flipped register for a few cycles, so that
// the scrub's read finds two bits and leaves the word as it is
class rn_scrub_block;
  rn_flip flip;
  rn_instr load;  // cycles count from this load's first request
  int from;  // first cycle the word holds both bits
  int to;  // first cycle it holds one again
  logic [WORD_W-1:0] mask;
  bit added;
  bit removed;
endclass

class rn_test_corr_base extends rn_test_ecc_base;
  localparam int LATE_ANY = -1;  // completes, no timing check
  localparam int LATE_SAME = -2;  // store data as late as its address
  localparam logic [APB_ADDR_W-1:0] CNT_CORR = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] CNT_UNCORR = 12'h010;

  int lsu_log[int][$];  // request cycles by sequence number
  int grant_log[int][$];  // select cycles by sequence number, from the partition grants
  bit fix_log[int][$];
  int load_window[$];  // load request cycles of the last four cycles
  int corrected;  // expected counter values
  int uncorrected;
  int reached[string];
  string targets[$];  // cases the test must reach
  int worst_late = -1;
  string figure_name = "ecc_corrected_delay_cycles";
  rn_count_model counts = new();
  rn_scrub_block blocks[$];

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

  // PORT LOG
  virtual function void cycle_hook(int cycle);
    super.cycle_hook(cycle);
    if (env.in_reset) return;
    for (int part = 0; part < NUM_PARTS; part++) begin
      sel_t grant = env.probe_grant[part];
      rn_uop uop;
      if (grant.valid !== 1'b1) continue;
      uop = book.lookup(grant.rob_idx, grant.part, int'(grant.thread));
      if (uop == null) continue;
      grant_log[uop.seq].push_back(cycle);
      fix_log[uop.seq].push_back(grant.fix);
    end
    if (env.rob.flush_driven) return;
    while (load_window.size() > 0 && load_window[0] < cycle - 3) void'(load_window.pop_front());
    for (int port = 0; port < 2; port++) begin
      lsu_req_t request = env.sample_lsu_req[port];
      rn_uop uop;
      if (!request.valid) continue;
      uop = book.lookup(request.rob_idx, 1'b0);
      if (uop != null) lsu_log[uop.seq].push_back(cycle);
      if (request.is_load) load_window.push_back(cycle);
    end
    if (load_window.size() > NUM_LD_TRACK)
      book.error($sformatf("%0d load requests in four cycles, more than the %0d tracker slots",
                           load_window.size(), NUM_LD_TRACK));
    foreach (blocks[i]) step_block(blocks[i], cycle);
  endfunction

  // A backdoor change made in the hook of a cycle is read from the next one
  function void step_block(rn_scrub_block block, int cycle);
    int request = request_at(uop_of(block.load), 0);
    if (request < 0 || !block.flip.done) return;
    if (!block.added && cycle == request + block.from - 1) begin
      env.backdoor.flip_prf_bits(block.flip.tag, block.mask);
      block.added = 1'b1;
      book.note($sformatf("second bit in register %0d mask %h", block.flip.tag, block.mask));
    end else if (block.added && !block.removed && cycle == request + block.to - 1) begin
      env.backdoor.flip_prf_bits(block.flip.tag, block.mask);
      block.removed = 1'b1;
    end
  endfunction

  function rn_scrub_block block_scrub(rn_flip flip, rn_instr load, int from, int to);
    rn_scrub_block block = new();
    block.flip = flip;
    block.load = load;
    block.from = from;
    block.to = to;
    do block.mask = single_mask(); while (block.mask == flip.mask);
    flip.restore_check = 1'b0;
    blocks.push_back(block);
    return block;
  endfunction

  // The scrub that read both bits wrote nothing and counts one uncorrectable
  // error, and the word keeps its first bit
  function bit scrub_blocked(rn_scrub_block block);
    return block.added && block.removed && !restored_at.exists(block.flip);
  endfunction

  function rn_uop uop_of(rn_instr item, int index = 0);
    if (item == null || item.uops.size() <= index) return null;
    return item.uops[index];
  endfunction

  function int request_count(rn_uop uop);
    if (uop == null || !lsu_log.exists(uop.seq)) return 0;
    return lsu_log[uop.seq].size();
  endfunction

  function int request_at(rn_uop uop, int index);
    if (request_count(uop) <= index) return -1;
    return lsu_log[uop.seq][index];
  endfunction

  task start_on(int parity);
    env.run_until_idle();
    while (env.cycle % 2 != parity) env.step();
  endtask

  function int first_grant(rn_uop uop);
    if (uop == null || !grant_log.exists(uop.seq)) return -1;
    return grant_log[uop.seq][0];
  endfunction

  function bit corrected_grant_at(rn_uop uop, int cycle);
    if (uop == null || !grant_log.exists(uop.seq)) return 1'b0;
    foreach (grant_log[uop.seq][i]) if (grant_log[uop.seq][i] == cycle) return fix_log[uop.seq][i];
    return 1'b0;
  endfunction

  // Select cycle of the first issue, from the visible events of a clean run
  function int select_cycle(rn_uop uop);
    if (uop == null) return -1;
    if (uop.op_class == CLASS_AGU) return request_at(uop, 0) - 2;
    if (uop.is_std()) return uop.std_cycle - 2;
    if (!uop.completed) return -1;
    if (uop.op_class == CLASS_MDU && uop_is_mul(uop.fields.uop)) return uop.complete_cycle - 6;
    if (uop.is_fp()) return uop.complete_cycle - FP_SLOT_OFS;
    return uop.complete_cycle - 3;
  endfunction

  function void note_reached(string what, bit condition = 1'b1);
    if (!reached.exists(what)) reached[what] = 0;
    if (condition) reached[what]++;
  endfunction

  function void must_reach(string what);
    targets.push_back(what);
    if (!reached.exists(what)) reached[what] = 0;
  endfunction

  // PAIRS
  function rn_corr_pair new_pair(string what);
    rn_corr_pair pair = new();
    pair.what = what;
    return pair;
  endfunction

  function void add_item(rn_corr_pair pair, bit flipped, rn_instr item, int late,
                         int late_data = LATE_SAME);
    if (flipped) pair.dirty.push_back(item);
    else begin
      pair.clean.push_back(item);
      pair.late.push_back(late);
      pair.late_data.push_back(late_data == LATE_SAME ? late : late_data);
    end
  endfunction

  function void add_gap(rn_corr_pair pair, rn_instr from, rn_instr to, int gap);
    pair.gap_from.push_back(from);
    pair.gap_to.push_back(to);
    pair.gap.push_back(gap);
  endfunction

  // One micro-op against its clean copy. Every visible event moves by the
  // same number of cycles.
  function void compare_uop(string what, rn_uop clean, rn_uop dirty, int clean_origin,
                            int dirty_origin, int late);
    int clean_at;
    int dirty_at;
    if (clean == null || dirty == null || !clean.completed || !dirty.completed) begin
      book.error({what, ": did not complete in both runs"});
      return;
    end
    if (late == LATE_ANY) return;
    clean_at = clean.complete_cycle - clean_origin;
    dirty_at = dirty.complete_cycle - dirty_origin;
    if (late == DELAY_BOUND && dirty_at - clean_at > worst_late) worst_late = dirty_at - clean_at;
    // The interface allows four instead of five when the scrub has written the
    // register by the end of the second cycle after the error was found.
    if (late == DELAY_BOUND) begin
      if (!(dirty_at - clean_at inside {DELAY_BOUND - 1, DELAY_BOUND}))
        book.error($sformatf("%s: completes %0d cycles later than in the clean run, expected %0d or %0d",
                             what, dirty_at - clean_at, DELAY_BOUND - 1, DELAY_BOUND));
    end else if (dirty_at - clean_at != late) begin
      book.error($sformatf("%s: completes %0d cycles later than in the clean run, expected %0d",
                           what, dirty_at - clean_at, late));
    end
    if (dirty.complete_channel != clean.complete_channel)
      book.error($sformatf("%s: completes on %s, on %s in the clean run", what,
                           rn_rob::channel_name(dirty.complete_channel),
                           rn_rob::channel_name(clean.complete_channel)));
    if (request_count(dirty) != request_count(clean))
      book.error($sformatf("%s: %0d LSU requests, %0d in the clean run", what,
                           request_count(dirty), request_count(clean)));
    else
      for (int i = 0; i < request_count(dirty); i++)
      if (request_at(dirty, i) - dirty_origin - (request_at(clean, i) - clean_origin) != late)
        book.error($sformatf("%s: LSU request %0d %0d cycles later than in the clean run, not %0d",
                             what, i, request_at(dirty, i) - dirty_origin
                             - (request_at(clean, i) - clean_origin), late));
    if (dirty.is_std() && dirty.std_cycle - dirty_origin - (clean.std_cycle - clean_origin) != late)
      book.error($sformatf("%s: store data %0d cycles later than in the clean run, expected %0d",
                           what, dirty.std_cycle - dirty_origin - (clean.std_cycle - clean_origin),
                           late));
    if (dirty.fields.br_owner) begin
      if (!dirty.resolved || !clean.resolved)
        book.error({what, ": not resolved in both runs"});
      else if (dirty.resolve_cycle - dirty_origin - (clean.resolve_cycle - clean_origin) != late)
        book.error($sformatf("%s: resolves %0d cycles later than in the clean run, expected %0d",
                             what, dirty.resolve_cycle - dirty_origin
                             - (clean.resolve_cycle - clean_origin), late));
    end
  endfunction

  function void compare_pair(rn_corr_pair pair);
    int clean_origin;
    int dirty_origin;
    if (pair.clean.size() != pair.dirty.size() || pair.clean.size() == 0) begin
      book.error({"testbench: unmatched runs in ", pair.what});
      return;
    end
    if (uop_of(pair.clean[0]) == null || uop_of(pair.dirty[0]) == null) begin
      book.error({pair.what, ": the stream was not renamed"});
      return;
    end
    clean_origin = uop_of(pair.clean[0]).dispatch_cycle;
    dirty_origin = uop_of(pair.dirty[0]).dispatch_cycle;
    foreach (pair.clean[i]) begin
      string what = $sformatf("%s, item %0d (%s)", pair.what, i, pair.clean[i].uop.name());
      if (pair.clean[i].shadow) continue;
      if (pair.clean[i].uops.size() != pair.dirty[i].uops.size()) begin
        book.error({what, ": renamed differently in the two runs"});
        continue;
      end
      foreach (pair.clean[i].uops[j])
        compare_uop(j == 0 ? what : {what, " store data"}, pair.clean[i].uops[j],
                    pair.dirty[i].uops[j], clean_origin, dirty_origin,
                    j == 0 ? pair.late[i] : pair.late_data[i]);
    end
    foreach (pair.gap_from[i]) begin
      rn_uop from = uop_of(pair.gap_from[i]);
      rn_uop to = uop_of(pair.gap_to[i]);
      if (from == null || to == null || !from.completed || !to.completed) continue;
      if (to.complete_cycle - from.complete_cycle != pair.gap[i])
        book.error($sformatf("%s: %s completes %0d cycles after its producer %s, expected %0d",
                             pair.what, to.fields.uop.name(),
                             to.complete_cycle - from.complete_cycle, from.fields.uop.name(),
                             pair.gap[i]));
    end
  endfunction

  // VALUES
  // Loaded values have an AGU partition as producer, so they pull no ALU op
  // to a partition of their own.
  function void load_values(int first, int last, int base = 31);
    set_register(base, 64'h0000_0000_4000_0000 + 64'(64 * $urandom_range(4095)));
    for (int reg_index = first; reg_index <= last; reg_index++) begin
      rn_instr item = op_imm(UOP_LD, reg_index, base, 32'(8 * reg_index));
      item.outcome = OUTCOME_HIT;
    end
    wait_idle();
  endfunction

  // COUNTERS
  task zero_count();
    apb_write(CNT_CORR, '0);
    apb_write(CNT_UNCORR, '0);
    counts.clear();
    corrected = 0;
    uncorrected = 0;
  endtask

  task check_counters(string what);
    logic [APB_DATA_W-1:0] data;
    apb_read(CNT_CORR, data);
    if (data != APB_DATA_W'(corrected))
      book.error($sformatf("%s: CNT_CORR %0d, expected %0d", what, data, corrected));
    apb_read(CNT_UNCORR, data);
    if (data != APB_DATA_W'(uncorrected))
      book.error($sformatf("%s: CNT_UNCORR %0d, expected %0d", what, data, uncorrected));
  endtask

  virtual function void final_check();
    string seen = "";
    foreach (blocks[i])
    if (!blocks[i].added || !blocks[i].removed) book.error("a second bit was never flipped and restored");
    foreach (reached[what]) seen = {seen, $sformatf(" [%s: %0d]", what, reached[what])};
    $display("RN_INFO cases reached%s", seen);
    foreach (targets[i]) require(reached[targets[i]] > 0, targets[i]);
    if (worst_late >= 0) env.figure(figure_name, real'(worst_late), "cycles");
  endfunction
endclass

// EVERY READ PORT IN ONE CYCLE
// A multiply wakes one blocker in every ALU partition, so the ALU consumers
// of the next group lose select for one cycle and meet the group after it.
class rn_test_ecc_all_ports extends rn_test_corr_base;
  localparam int ROUNDS = 6;
  localparam uop_e ALU_OPS[4] = '{UOP_ADD, UOP_XOR, UOP_SUB, UOP_OR};

  function new(rn_env env);
    super.new(env);
    figure_name = "ecc_all_ports_delay_cycles";
    must_reach("every read port in one cycle");
  endfunction

  function void port_round(bit flipped, rn_corr_pair pair, logic [IMM_W-1:0] offset,
                           ref rn_instr consumers[$]);
    rn_instr gate;
    rn_instr load;
    rn_instr data_store;
    rn_instr move;
    consumers.delete();
    wait_idle();
    group_end();
    gate = op(UOP_MUL, 20, 14, 15);
    add_item(pair, flipped, gate, 0);
    group_end();
    for (int k = 0; k < NUM_ALU; k++)
      add_item(pair, flipped, op_imm(UOP_ADD, 21 + k, 20, 32'(k + 1)), 0);
    group_end();
    wait_cycles(2);
    for (int k = 0; k < NUM_ALU; k++)
      consumers.push_back(op(ALU_OPS[k], 25 + k, 1 + 2 * k, 2 + 2 * k));
    group_end();
    consumers.push_back(op(UOP_MULHU, 29, 9, 10));
    load = op_imm(UOP_LD, 30, 11, offset);
    load.outcome = OUTCOME_HIT;
    consumers.push_back(load);
    data_store = store(UOP_SD, 12, 13, offset + 32'd8);
    consumers.push_back(data_store);
    move = op(UOP_FMV_F_X, 1, 16);
    move.fmt = FMT_D;
    consumers.push_back(move);
    add_item(pair, flipped, op(UOP_ADD, 19, 25, 29), DELAY_BOUND);
    group_end();
    foreach (consumers[i]) add_item(pair, flipped, consumers[i], DELAY_BOUND);
    if (!flipped) return;
    for (int i = 0; i <= NUM_ALU; i++) begin
      void'(flip_on(consumers[i], 1, single_mask()));
      void'(flip_on(consumers[i], 2, single_mask()));
    end
    void'(flip_on(load, 1, single_mask()));
    void'(flip_on(data_store, 1, single_mask()));
    void'(flip_on(data_store, 1, single_mask(), 0, 1));
    void'(flip_on(move, 1, single_mask()));
  endfunction

  // In the clean run every consumer must have been selected in one cycle
  function bit same_cycle(rn_instr consumers[$]);
    rn_uop alu = uop_of(consumers[0]);
    rn_uop load = uop_of(consumers[NUM_ALU+1]);
    rn_uop address = uop_of(consumers[NUM_ALU+2]);
    rn_uop data = uop_of(consumers[NUM_ALU+2], 1);
    rn_uop move = uop_of(consumers[NUM_ALU+3]);
    bit channels[int];
    int select;
    if (alu == null || !alu.completed || load == null || address == null || data == null
        || move == null)
      return 0;
    select = alu.complete_cycle - 3;
    for (int k = 0; k < NUM_ALU; k++) begin
      rn_uop uop = uop_of(consumers[k]);
      if (select_cycle(uop) != select) return 0;
      channels[uop.complete_channel] = 1'b1;
    end
    return channels.num() == NUM_ALU && select_cycle(uop_of(consumers[NUM_ALU])) == select
        && select_cycle(load) == select && select_cycle(address) == select
        && select_cycle(data) == select && select_cycle(move) == select
        && load.lsu_port != address.lsu_port;
  endfunction

  virtual task body();
    for (int round = 0; round < ROUNDS; round++) begin
      rn_corr_pair pair = new_pair($sformatf("round %0d", round));
      rn_instr clean_consumers[$];
      rn_instr dirty_consumers[$];
      logic [IMM_W-1:0] offset = 32'(16 * $urandom_range(255));
      load_values(1, 16);
      port_round(1'b0, pair, offset, clean_consumers);
      port_round(1'b1, pair, offset, dirty_consumers);
      settle();
      compare_pair(pair);
      note_reached("every read port in one cycle", same_cycle(clean_consumers));
      corrected += NUM_RD;
      check_counters(pair.what);
    end
    require_flips_done();
  endtask

  virtual function void final_check();
    super.final_check();
    require(reached["every read port in one cycle"] == ROUNDS,
            "every read port in one cycle in every round");
  endfunction
endclass

// SEVERAL READERS OF ONE FLIPPED REGISTER IN ONE PARTITION
// The readers share a source produced by an ALU op, so they all follow it
// to its partition, and are selected in consecutive cycles. The multiplies
// race a long divide whose write slot is swept across theirs.
class rn_test_ecc_readers extends rn_test_corr_base;
  localparam int DIVIDE_LEADS = 12;
  localparam uop_e ALU_OPS[3] = '{UOP_ADD, UOP_XOR, UOP_SUB};

  function new(rn_env env);
    super.new(env);
    figure_name = "ecc_readers_delay_cycles";
    for (int count = 2; count <= 3; count++) begin
      must_reach($sformatf("%0d ALU readers selected back to back in one partition", count));
      must_reach($sformatf("%0d multiply readers selected back to back", count));
      must_reach($sformatf("divide ending among %0d corrected multiplies", count));
    end
    must_reach("divide moved by a corrected multiply");
  endfunction

  function void readers_round(bit mdu, int count, int lead, bit flipped, rn_corr_pair pair,
                              ref rn_instr readers[$], ref rn_instr divide);
    readers.delete();
    divide = null;
    wait_idle();
    group_end();
    if (lead >= 0) begin
      divide = op(UOP_DIVU, 20, 3, 4);
      add_item(pair, flipped, divide, LATE_ANY);
      group_end();
      if (lead > 0) wait_cycles(lead);
    end
    for (int i = 0; i < count; i++)
      readers.push_back(mdu ? op(rn_generator::MUL_OPS[i], 10 + i, 5, 6 + i)
                            : op(ALU_OPS[i], 10 + i, 5, 6 + i));
    foreach (readers[i]) add_item(pair, flipped, readers[i], DELAY_BOUND);
    add_item(pair, flipped, op_imm(UOP_ADD, 14, 10 + count - 1, 32'd1), DELAY_BOUND);
    group_end();
    if (flipped) void'(flip_on(readers[0], 1, single_mask()));
  endfunction

  function bit back_to_back(rn_instr readers[$]);
    rn_uop first = uop_of(readers[0]);
    if (first == null || !first.completed) return 1'b0;
    foreach (readers[i]) begin
      rn_uop uop = uop_of(readers[i]);
      if (uop == null || !uop.completed || uop.complete_channel != first.complete_channel
          || uop.complete_cycle != first.complete_cycle + i)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  task run_round(bit mdu, int count, int lead);
    string ahead = lead >= 0 ? $sformatf(", divide %0d cycles ahead", lead) : "";
    rn_corr_pair pair = new_pair($sformatf("%0d %s readers%s", count, mdu ? "multiply" : "ALU",
                                           ahead));
    rn_instr clean_readers[$];
    rn_instr dirty_readers[$];
    rn_instr clean_divide;
    rn_instr dirty_divide;
    set_register(3, 64'h7fff_ffff_ffff_fff1);
    set_register(4, 64'd3);
    set_register(5, random_value());
    load_values(6, 8);
    readers_round(mdu, count, lead, 1'b0, pair, clean_readers, clean_divide);
    readers_round(mdu, count, lead, 1'b1, pair, dirty_readers, dirty_divide);
    settle();
    compare_pair(pair);
    corrected += count;
    if (mdu) note_reached($sformatf("%0d multiply readers selected back to back", count),
                          back_to_back(clean_readers));
    else note_reached($sformatf("%0d ALU readers selected back to back in one partition", count),
                      back_to_back(clean_readers));
    if (dirty_divide != null && done(dirty_divide) && done(dirty_readers[0])) begin
      int divide_end = uop_of(dirty_divide).complete_cycle;
      bit near = 1'b0;
      foreach (dirty_readers[i])
      if (uop_of(dirty_readers[i]).completed
          && divide_end >= uop_of(dirty_readers[i]).complete_cycle - 2
          && divide_end <= uop_of(dirty_readers[i]).complete_cycle + 2)
        near = 1'b1;
      note_reached($sformatf("divide ending among %0d corrected multiplies", count), near);
      // A corrected multiply that takes the divider's slot makes it claim again
      note_reached("divide moved by a corrected multiply",
                   divide_end - uop_of(pair.dirty[0]).dispatch_cycle
                   > uop_of(clean_divide).complete_cycle - uop_of(pair.clean[0]).dispatch_cycle);
    end
  endtask

  virtual task body();
    for (int count = 2; count <= 3; count++) begin
      for (int round = 0; round < 3; round++) run_round(1'b0, count, -1);
      for (int step = 0; step < DIVIDE_LEADS; step++) run_round(1'b1, count, 8 + 3 * step);
    end
    check_counters("after every round");
    require_flips_done();
  endtask
endclass

// CORRECTED PATH ON EVERY PORT KIND
class rn_test_ecc_corr_ports extends rn_test_corr_base;
  localparam int KINDS = 10;
  localparam string KIND_NAMES[KINDS] = '{
      "ALU op with dependents",
      "mispredicted branch",
      "multiply beside a divide",
      "divide",
      "load hit",
      "load miss",
      "load with a forwarding replay",
      "store address",
      "store data",
      "ALU op beside a plain error in its corrected select"
  };
  int replay_gaps[$];

  function new(rn_env env);
    super.new(env);
    figure_name = "ecc_corr_ports_delay_cycles";
    must_reach("mispredicted branch on ALU0");
    must_reach("mispredicted branch on ALU1");
    must_reach("divide ending next to the corrected multiply");
    must_reach("divisor reading zero through the flip");
    must_reach("plain error in another partition in the corrected select cycle");
  endfunction

  // Each kind reads a flipped register at the port under test
  function void kind_round(int kind, int variant, bit flipped, rn_corr_pair pair,
                           ref rn_instr target);
    rn_instr item;
    wait_idle();
    group_end();
    case (kind)
      0: begin
        target = op(UOP_ADD, 10, 5, 2);
        item = op_imm(UOP_ADD, 11, 10, 32'd7);
        add_item(pair, flipped, target, DELAY_BOUND);
        add_item(pair, flipped, item, DELAY_BOUND);
        add_item(pair, flipped, op(UOP_XOR, 12, 11, 10), DELAY_BOUND);
        if (flipped) add_gap(pair, target, item, 1);
      end
      1: begin
        // Ops waiting on a divide in the lightest partitions steer the branch
        // to ALU0 or ALU1. Steering reads the occupancy at the start of the
        // cycle, so they come in a group of their own.
        if (variant % 4 > 0) begin
          add_item(pair, flipped, op(UOP_DIVU, 20, 3, 4), LATE_ANY);
          for (int i = 0; i < variant % 4; i++)
            add_item(pair, flipped, op_imm(UOP_ADD, 13 + i, 20, 32'(i)), LATE_ANY);
          group_end();
        end
        target = branch(variant % 2 ? UOP_BEQ : UOP_BNE, 5, 2, 1'b1);
        add_item(pair, flipped, target, DELAY_BOUND);
        for (int i = 0; i < 4; i++) void'(shadow(op_imm(UOP_ADD, 17 + i, 6, 32'(i))));
        wait_branches();
        add_item(pair, flipped, op_imm(UOP_ADD, 21, 6, 32'd3), DELAY_BOUND);
      end
      2: begin
        add_item(pair, flipped, op(UOP_DIVU, 20, 3, 4), LATE_ANY);
        group_end();
        wait_cycles(10 + 2 * variant);
        target = op(UOP_MUL, 10, 5, 2);
        item = op_imm(UOP_ADD, 11, 10, 32'd1);
        add_item(pair, flipped, target, DELAY_BOUND);
        add_item(pair, flipped, item, DELAY_BOUND);
        if (flipped) add_gap(pair, target, item, 1);
      end
      3: begin
        target = variant % 2 ? op(UOP_REMU, 10, 7, 5) : op(UOP_DIV, 10, 5, 7);
        item = op_imm(UOP_ADD, 11, 10, 32'd1);
        add_item(pair, flipped, target, DELAY_BOUND);
        add_item(pair, flipped, item, DELAY_BOUND);
        if (flipped) add_gap(pair, target, item, 1);
      end
      4, 5, 6: begin
        target = op_imm(UOP_LD, 10, 5, 32'(8 * variant));
        target.fill_other = 0;
        case (kind)
          4: target.outcome = OUTCOME_HIT;
          5: begin
            target.outcome = OUTCOME_MISS;
            target.fill_latency = 4 + 3 * variant;
          end
          default: begin
            target.outcomes.push_back(OUTCOME_REPLAY);
            target.outcomes.push_back(OUTCOME_HIT);
          end
        endcase
        item = op_imm(UOP_ADD, 11, 10, 32'd1);
        add_item(pair, flipped, target, kind == 6 ? LATE_ANY : DELAY_BOUND);
        add_item(pair, flipped, item, kind == 6 ? LATE_ANY : DELAY_BOUND);
        if (flipped) add_gap(pair, target, item, 1);
        if (kind == 4) begin
          item = op_imm(UOP_LBU, 12, 10, 32'd0);
          item.outcome = OUTCOME_HIT;
          add_item(pair, flipped, item, DELAY_BOUND);
        end
      end
      7: begin
        target = store(UOP_SD, 5, 2, 32'(8 * variant));
        add_item(pair, flipped, target, DELAY_BOUND, 0);
      end
      8: begin
        target = store(UOP_SW, 1, 5, 32'(8 * variant));
        add_item(pair, flipped, target, 0, DELAY_BOUND);
      end
      default: begin
        // The second op is selected in the first one's S' in the next
        // partition and cancels that epoch, which the corrected op never
        // joined.
        target = op(UOP_ADD, 10, 5, 2);
        add_item(pair, flipped, target, DELAY_BOUND);
        group_end();
        wait_cycles(3);
        item = op(UOP_XOR, 11, 6, 2);
        add_item(pair, flipped, item, DELAY_BOUND);
        if (flipped) void'(flip_on(item, 1, single_mask()));
      end
    endcase
    group_end();
    if (!flipped) return;
    case (kind)
      3: begin
        // A divisor of one bit reads as zero when that bit flips
        if (variant % 2) void'(flip_on(target, 1, single_mask()));
        else void'(flip_on(target, 2, WORD_W'(1) << (variant / 2 % 8 * 7)));
      end
      8: void'(flip_on(target, 1, single_mask(), 0, 1));
      default: void'(flip_on(target, 1, single_mask()));
    endcase
  endfunction

  // The scrub of the flipped base has written long before a forwarding replay
  // of the corrected load, and its fix bit is cleared, so the load reissues on
  // the normal path and its second request follows the first by seven cycles,
  // as in the clean run.
  function void check_replay(rn_corr_pair pair, rn_instr clean, rn_instr dirty);
    rn_uop clean_load = uop_of(clean);
    rn_uop dirty_load = uop_of(dirty);
    int clean_origin = uop_of(pair.clean[0]).dispatch_cycle;
    int dirty_origin = uop_of(pair.dirty[0]).dispatch_cycle;
    int late;
    if (request_count(clean_load) != 2 || request_count(dirty_load) != 2) begin
      book.error($sformatf("%s: %0d and %0d requests in the clean and flipped runs, expected two",
                           pair.what, request_count(clean_load), request_count(dirty_load)));
      return;
    end
    late = request_at(dirty_load, 0) - dirty_origin - (request_at(clean_load, 0) - clean_origin);
    if (late != DELAY_BOUND)
      book.error($sformatf("%s: first request %0d cycles later than in the clean run, expected %0d",
                           pair.what, late, DELAY_BOUND));
    if (request_at(clean_load, 1) - request_at(clean_load, 0) != 7)
      book.error($sformatf("%s: clean reissue %0d cycles after the replayed request, expected 7",
                           pair.what, request_at(clean_load, 1) - request_at(clean_load, 0)));
    if (request_at(dirty_load, 1) - request_at(dirty_load, 0) != 7)
      book.error($sformatf("%s: reissue %0d cycles after the replayed request, expected 7",
                           pair.what, request_at(dirty_load, 1) - request_at(dirty_load, 0)));
    replay_gaps.push_back(dirty_load.complete_cycle - dirty_origin
                          - (clean_load.complete_cycle - clean_origin));
  endfunction

  task run_round(int kind, int variant);
    rn_corr_pair pair = new_pair($sformatf("%s, variant %0d", KIND_NAMES[kind], variant));
    rn_instr clean;
    rn_instr dirty;
    set_register(1, 64'h0000_0000_6000_0000 + 64'(256 * variant));
    set_register(3, 64'h7fff_ffff_ffff_fff1);
    set_register(4, 64'd3);
    if (kind == 3 && variant % 2 == 0) set_register(7, xdata_t'(1) << (variant / 2 % 8 * 7));
    else set_register(7, random_value());
    load_values(2, 2);
    load_values(5, 6);
    kind_round(kind, variant, 1'b0, pair, clean);
    kind_round(kind, variant, 1'b1, pair, dirty);
    settle();
    compare_pair(pair);
    corrected += kind == 9 ? 2 : 1;
    check_counters(pair.what);
    if (!done(clean) || !done(dirty)) return;
    case (kind)
      1: begin
        rn_uop owner = uop_of(dirty);
        if (!owner.resolved || !owner.mispredict)
          book.error({pair.what, ": the corrected branch did not resolve as mispredicted"});
        else note_reached($sformatf("mispredicted branch on ALU%0d", owner.resolve_port));
      end
      2: begin
        rn_uop divide = uop_of(pair.dirty[0]);
        int gap = divide.complete_cycle - uop_of(dirty).complete_cycle;
        note_reached("divide ending next to the corrected multiply", gap >= -2 && gap <= 2);
      end
      3: note_reached("divisor reading zero through the flip", variant % 2 == 0);
      6: check_replay(pair, clean, dirty);
      9: begin
        rn_uop first = uop_of(pair.clean[0]);
        rn_uop second = uop_of(pair.clean[1]);
        note_reached("plain error in another partition in the corrected select cycle",
                     second.completed && second.complete_cycle == first.complete_cycle + 4
                     && second.complete_channel != first.complete_channel);
      end
      default: ;
    endcase
  endtask

  virtual task body();
    for (int kind = 0; kind < KINDS; kind++)
      for (int variant = 0; variant < (kind == 1 || kind == 2 ? 8 : 4); variant++)
        run_round(kind, variant);
    check_counters("after every kind");
    require_flips_done();
  endtask

  virtual function void final_check();
    int worst = 0;
    super.final_check();
    foreach (replay_gaps[i]) if (replay_gaps[i] > worst) worst = replay_gaps[i];
    if (replay_gaps.size() > 0)
      env.figure("ecc_replayed_corrected_load_delay_cycles", real'(worst), "cycles");
    require(replay_gaps.size() == 4, "every corrected load with a forwarding replay checked");
  endfunction
endclass

// CASES OF THE REVIEW OF THE CORRECTED PATH
// A corrected load on one AGU beside a stream of loads on the other, and
// corrected store data, load and branch that read a register still waiting
// for its scrub behind others.
class rn_test_ecc_corr_review extends rn_test_corr_base;
  localparam string BUDGET = "corrected load beside a load stream on the other AGU";
  localparam string LATE_SCRUB = "corrected reads of a register still waiting for its scrub";
  localparam int STREAM = 12;

  rn_flip watch_flip;  // register read by the corrected ops of the scrub case
  rn_instr watch_trigger;
  int watch_offset = -1;  // from the store data's dispatch to its corrected RR
  int watch_cycle = -1;
  int still_flipped;
  int budget_late[$];

  function new(rn_env env);
    super.new(env);
    figure_name = "ecc_corr_review_delay_cycles";
    must_reach(BUDGET);
    must_reach(LATE_SCRUB);
  endfunction

  virtual function void cycle_hook(int cycle);
    super.cycle_hook(cycle);
    if (watch_trigger != null && watch_offset >= 0 && uop_of(watch_trigger, 1) != null
        && uop_of(watch_trigger, 1).dispatch_cycle == cycle)
      watch_cycle = cycle + watch_offset;
    // Only the scrub changes the word back, so a word still flipped in the
    // hook of the RR cycle was read flipped
    if (cycle == watch_cycle) begin
      if (env.backdoor.read_prf(watch_flip.tag) === (watch_flip.old_word ^ watch_flip.mask))
        still_flipped++;
      watch_cycle = -1;
    end
  endfunction

  // Loads alternate between the AGU partitions, so with a store address
  // after every load of the stream the target takes the stores' side.
  function void budget_round(int position, bit flipped, rn_corr_pair pair, ref rn_instr target);
    wait_idle();
    group_end();
    for (int i = 0; i < STREAM; i++) begin
      rn_instr load = op_imm(UOP_LD, 16 + i % 8, 1, 32'(8 * i));
      load.outcome = OUTCOME_HIT;
      add_item(pair, flipped, load, LATE_ANY);
      if (i == position) begin
        target = op_imm(UOP_LD, 24, 5, 32'd40);
        target.outcome = OUTCOME_HIT;
        add_item(pair, flipped, target, LATE_ANY);
      end else begin
        add_item(pair, flipped, store(UOP_SD, 1, 2, 32'(8 * i + 256)), LATE_ANY);
      end
      if (i % 2 == 1) group_end();
    end
    add_item(pair, flipped, op_imm(UOP_ADD, 25, 24, 32'd1), LATE_ANY);
    group_end();
    if (flipped) void'(flip_on(target, 1, single_mask()));
  endfunction

  task run_budget(int position);
    rn_corr_pair pair = new_pair($sformatf("budget, corrected load at %0d", position));
    rn_instr clean_target;
    rn_instr dirty_target;
    rn_uop clean_load;
    rn_uop dirty_load;
    int late;
    int busy = 0;
    int parity;
    load_values(5, 5);
    env.run_until_idle();
    parity = env.cycle % 2;
    budget_round(position, 1'b0, pair, clean_target);
    env.run_until_idle();
    // The AGU thresholds swap every cycle, so both runs start on one parity
    while (env.cycle % 2 != parity) env.step();
    budget_round(position, 1'b1, pair, dirty_target);
    settle();
    compare_pair(pair);
    corrected++;
    if (!done(clean_target) || !done(dirty_target)) return;
    clean_load = uop_of(clean_target);
    dirty_load = uop_of(dirty_target);
    if (request_count(dirty_load) != 1 || request_count(clean_load) != 1) begin
      book.error($sformatf("%s: %0d requests of the corrected load", pair.what,
                           request_count(dirty_load)));
      return;
    end
    late = request_at(dirty_load, 0) - uop_of(pair.dirty[0]).dispatch_cycle
         - (request_at(clean_load, 0) - uop_of(pair.clean[0]).dispatch_cycle);
    budget_late.push_back(late);
    // Below eight slots the budget may hold the corrected load for a few
    // cycles, like any load, while the stream takes the slots.
    if (late < DELAY_BOUND || late > (NUM_LD_TRACK < 8 ? DELAY_BOUND + 3 : DELAY_BOUND))
      book.error($sformatf("%s: request %0d cycles later than in the clean run", pair.what, late));
    foreach (pair.dirty[i]) begin
      rn_uop uop = uop_of(pair.dirty[i]);
      if (uop != null && uop.is_load() && uop != dirty_load && uop.lsu_port != dirty_load.lsu_port
          && request_at(uop, 0) >= request_at(dirty_load, 0) - 2
          && request_at(uop, 0) <= request_at(dirty_load, 0) + 2)
        busy++;
    end
    note_reached(BUDGET, busy >= 2);
  endtask

  // Pressure ops read two flipped registers each in one cycle, and the
  // targets read register 11 one cycle later, so that its scrub queues
  // behind theirs.
  function void scrub_round(bit flipped, rn_corr_pair pair, logic [IMM_W-1:0] offset,
                            ref rn_instr targets[$]);
    rn_instr pressure[$];
    rn_instr load;
    targets.delete();
    wait_idle();
    group_end();
    for (int k = 0; k < NUM_ALU; k++) pressure.push_back(op(UOP_ADD, 20 + k, 1 + 2 * k, 2 + 2 * k));
    pressure.push_back(op(UOP_MUL, 25, 9, 10));
    group_end();
    targets.push_back(store(UOP_SD, 12, 11, offset));
    load = op_imm(UOP_LD, 26, 11, offset + 32'd8);
    load.outcome = OUTCOME_HIT;
    targets.push_back(load);
    targets.push_back(branch(UOP_BNE, 11, 13, 1'b1));
    foreach (pressure[i]) add_item(pair, flipped, pressure[i], DELAY_BOUND);
    add_item(pair, flipped, targets[0], 0, DELAY_BOUND);
    add_item(pair, flipped, targets[1], DELAY_BOUND);
    add_item(pair, flipped, targets[2], DELAY_BOUND);
    for (int i = 0; i < 3; i++) void'(shadow(op_imm(UOP_ADD, 27 + i, 13, 32'(i))));
    wait_branches();
    add_item(pair, flipped, op_imm(UOP_ADD, 30, 12, 32'd1), DELAY_BOUND);
    group_end();
    if (!flipped) return;
    foreach (pressure[i]) begin
      void'(flip_on(pressure[i], 1, single_mask()));
      void'(flip_on(pressure[i], 2, single_mask()));
    end
    watch_flip = flip_on(targets[0], 1, single_mask(), 0, 1);
    watch_trigger = targets[0];
  endfunction

  task run_scrub(int round);
    rn_corr_pair pair = new_pair($sformatf("late scrub, round %0d", round));
    rn_instr clean_targets[$];
    rn_instr dirty_targets[$];
    logic [IMM_W-1:0] offset = 32'(16 * $urandom_range(255));
    load_values(1, 13);
    scrub_round(1'b0, pair, offset, clean_targets);
    env.run_until_idle();
    // The corrected RR is five cycles after the first select
    if (uop_of(clean_targets[0], 1) != null && uop_of(clean_targets[0], 1).std_count == 1)
      watch_offset = select_cycle(uop_of(clean_targets[0], 1)) + 5
                   - uop_of(clean_targets[0], 1).dispatch_cycle;
    begin
      int seen = still_flipped;
      int select = select_cycle(uop_of(clean_targets[0], 1));
      scrub_round(1'b1, pair, offset, dirty_targets);
      settle();
      // The load and the branch read in the same cycle as the store data
      note_reached(LATE_SCRUB, still_flipped > seen
                   && select_cycle(uop_of(clean_targets[1])) == select
                   && select_cycle(uop_of(clean_targets[2])) == select);
    end
    watch_trigger = null;
    watch_offset = -1;
    compare_pair(pair);
    corrected += 2 * NUM_ALU + 5;
    check_counters(pair.what);
  endtask

  virtual task body();
    set_register(1, 64'h0000_0000_3000_0000);
    set_register(2, random_value());
    wait_idle();
    for (int position = 2; position < STREAM - 2; position++) run_budget(position);
    for (int round = 0; round < 6; round++) run_scrub(round);
    check_counters("after every round");
    require_flips_done();
  endtask

  virtual function void final_check();
    int worst = 0;
    super.final_check();
    foreach (budget_late[i]) if (budget_late[i] > worst) worst = budget_late[i];
    env.figure("ecc_corrected_load_beside_stream_delay_cycles", real'(worst), "cycles");
  endfunction
endclass

// KILL AND FLUSH ON THE CORRECTED PATH
// A twin run with a correctly predicted branch gives the corrected select
// S' of the victim and the branch's resolution cycle. The same stream then
// runs with the branch mispredicted, or with a flush requested at S' + j.
class rn_test_ecc_corr_recover extends rn_test_corr_base;
  localparam int KINDS = 4;
  localparam string KIND_NAMES[KINDS] = '{"ALU op", "multiply", "load", "store data"};
  localparam int LAST_STAGE[KINDS] = '{4, 7, 4, 4};  // R1 of the corrected op, from S'
  localparam int MAX_CHAIN = 3;
  localparam int MAX_GAP = 7;

  rn_instr watch_item;  // victim whose register must stay as it was
  int watch_from_offset;  // from the victim's dispatch
  int watch_until_offset;
  int watch_from = -1;
  int watch_until = -1;
  logic [WORD_W-1:0] watch_word;
  preg_t watch_tag;
  int watched;
  rn_instr flush_item;
  int flush_offset = -1;
  int kill_hits[KINDS][8];
  int latest_select = -1;  // corrected select after dispatch, worst of the twin runs

  function new(rn_env env);
    super.new(env);
    for (int kind = 0; kind < KINDS; kind++)
      for (int stage = 0; stage <= LAST_STAGE[kind]; stage++) begin
        must_reach(case_name("kill", kind, stage));
        must_reach(case_name("flush", kind, stage));
      end
    must_reach("flush in the kill cycle of a branch with a corrected op on its wrong path");
    must_reach("flush in the cycle before that kill");
  endfunction

  virtual function void configure();
    if (!knobs.randomize() with {
          retire_width == 8;
          rob_size == 256;
          preg_lifo == 1;
        })
      book.fatal("knobs do not randomize");
  endfunction

  static function string case_name(string what, int kind, int stage);
    return $sformatf("%s in S' + %0d of a corrected %s", what, stage, KIND_NAMES[kind]);
  endfunction

  virtual function void cycle_hook(int cycle);
    rn_uop victim;
    super.cycle_hook(cycle);
    victim = uop_of(watch_item);
    if (victim != null && victim.dispatch_cycle == cycle) begin
      watch_from = cycle + watch_from_offset;
      watch_until = cycle + watch_until_offset;
      watch_tag = victim.fields.dest_tag;
    end
    victim = uop_of(flush_item);
    if (victim != null && victim.dispatch_cycle == cycle && flush_offset >= 0)
      env.rob.flush_at.push_back(cycle + flush_offset);
    if (cycle == watch_from) watch_word = env.backdoor.read_prf(watch_tag);
    if (cycle == watch_until) begin
      logic [WORD_W-1:0] word = env.backdoor.read_prf(watch_tag);
      watched++;
      if (word !== watch_word)
        book.error($sformatf("register %0d of a removed corrected op written, %h then %h",
                             watch_tag, watch_word, word));
      watch_item = null;
    end
  endfunction

  function rn_instr victim_of(int kind);
    rn_instr item;
    case (kind)
      0: item = op(UOP_ADD, 10, 5, 2);
      1: item = op(UOP_MUL, 10, 5, 2);
      2: begin
        item = op_imm(UOP_LD, 10, 5, 32'd24);
        item.outcome = OUTCOME_HIT;
      end
      default: item = store(UOP_SD, 1, 5, 32'd32);
    endcase
    return item;
  endfunction

  // The branch waits on a chain, and the victim reads the flipped register 5
  // in a group that follows the chain by a gap. An ALU victim waits behind
  // multiplies, because a chain of ALU ops would lose its op selected with
  // the victim to the epoch cancel and move the kill. A multiply victim
  // waits behind ALU ops, which leave the MDU partition to it. The branch
  // and an ALU victim follow registers 13 and 5 to two partitions, so that
  // the victim's corrected select does not hold the branch back.
  function void recover_round(int kind, int chain, int gap, bit mispredict, bit restore,
                              ref rn_instr owner, ref rn_instr victim);
    rn_flip flip;
    wait_idle();
    group_end();
    for (int i = 0; i < chain; i++) begin
      if (kind == 1) void'(op_imm(UOP_ADD, 12, i == 0 ? 6 : 12, 32'd1));
      else void'(op(UOP_MUL, 12, i == 0 ? 6 : 12, 2));
      if (i % DISPATCH_WIDTH == DISPATCH_WIDTH - 1) group_end();
    end
    group_end();
    if (gap > 0) wait_cycles(gap);
    owner = branch(UOP_BEQ, 12, 13, mispredict);
    victim = victim_of(kind);
    if (kind < 3) void'(op_imm(UOP_ADD, 11, 10, 32'd1));
    if (mispredict) begin
      victim.shadow = 1'b1;
      if (kind < 3) void'(shadow(env.generator.directed[$]));
    end
    group_end();
    wait_branches();
    void'(op_imm(UOP_ADD, 10, 2, 32'd9));
    void'(op(UOP_XOR, 14, 10, 2));
    group_end();
    flip = flip_on(victim, 1, single_mask(), 0, kind == 3 ? 1 : 0);
    flip.restore_check = restore;
  endfunction

  // Corrected select of the victim in a twin run, from its dispatch
  function int corrected_select(int kind, rn_instr victim);
    rn_uop uop = uop_of(victim, kind == 3 ? 1 : 0);
    case (kind)
      0: return uop.complete_cycle - 4 - uop.dispatch_cycle;
      1: return uop.complete_cycle - 7 - uop.dispatch_cycle;
      2: return request_at(uop, 0) - 3 - uop.dispatch_cycle;
      default: return uop.std_cycle - 3 - uop.dispatch_cycle;
    endcase
  endfunction

  task twin(int kind, int chain, int gap, output int select_offset, output int kill_offset);
    rn_instr owner;
    rn_instr victim;
    select_offset = -1;
    kill_offset = -1;
    recover_round(kind, chain, gap, 1'b0, 1'b1, owner, victim);
    settle();
    if (!done(owner) || !done(victim)) return;
    if (kind == 3 && uop_of(victim, 1).std_count != 1) return;
    select_offset = corrected_select(kind, victim);
    kill_offset = uop_of(owner).resolve_cycle - uop_of(victim).dispatch_cycle;
    if (select_offset > latest_select) latest_select = select_offset;
    book.note($sformatf("twin %s chain %0d gap %0d: corrected select %0d, kill %0d after dispatch",
                        KIND_NAMES[kind], chain, gap, select_offset, kill_offset));
  endtask

  function void check_removed(string what, rn_instr victim, bit by_kill);
    rn_uop uop = uop_of(victim, victim.uops.size() - 1);
    if (uop == null || !uop.dispatched) begin
      book.error({what, ": the victim was never taken"});
      return;
    end
    if (by_kill ? !uop.killed : !uop.flushed) book.error({what, ": the victim was not removed"});
    if (uop.completed) book.error({what, ": the removed victim completed"});
  endfunction

  task kill_run(int kind, int chain, int gap, int select_offset, int kill_offset);
    rn_instr owner;
    rn_instr victim;
    int stage = kill_offset - select_offset;
    string what = case_name("kill", kind, stage);
    recover_round(kind, chain, gap, 1'b1, 1'b1, owner, victim);
    // A victim selected in the kill cycle may still write in it
    if (kind < 3) begin
      watch_item = victim;
      watch_from_offset = kill_offset;
      watch_until_offset = kill_offset + 6;
    end
    settle();
    if (!done(owner)) return;
    check_removed(what, victim, 1'b1);
    if (uop_of(owner).resolve_cycle - uop_of(victim).dispatch_cycle != kill_offset)
      book.error($sformatf("%s: the kill moved from its twin run by %0d cycles", what,
                           uop_of(owner).resolve_cycle - uop_of(victim).dispatch_cycle
                           - kill_offset));
    if (stage >= 0 && stage <= LAST_STAGE[kind]) begin
      note_reached(what);
      kill_hits[kind][stage]++;
    end
  endtask

  task flush_run(int kind, int chain, int gap, bit mispredict, int offset, string what);
    rn_instr owner;
    rn_instr victim;
    recover_round(kind, chain, gap, mispredict, 1'b0, owner, victim);
    flush_item = victim;
    flush_offset = offset;
    if (kind < 3) begin
      watch_item = victim;
      watch_from_offset = offset + 1;
      watch_until_offset = offset + 7;
    end
    settle();
    flush_item = null;
    flush_offset = -1;
    check_removed(what, victim, 1'b0);
    if (mispredict && uop_of(owner) != null && uop_of(owner).resolved)
      book.error({what, ": the branch resolved although flushed"});
    note_reached(what);
  endtask

  // Registers 5 and 13 are set in one group, so their producers take two
  // partitions
  function void source_values();
    set_register(5, random_value());
    set_register(13, random_value());
    group_end();
    wait_idle();
  endfunction

  virtual task body();
    load_values(2, 2);
    load_values(6, 6);
    for (int kind = 0; kind < KINDS; kind++) begin
      int select_offset;
      int kill_offset;
      // Kills swept over the corrected path
      for (int chain = 1; chain <= (kind == 1 ? 2 * DISPATCH_WIDTH - 1 : MAX_CHAIN); chain++)
        for (int gap = 0; gap <= (kind == 1 ? 3 : MAX_GAP); gap++) begin
          bit needed = 1'b0;
          source_values();
          twin(kind, chain, gap, select_offset, kill_offset);
          if (select_offset < 0) continue;
          if (kill_offset - select_offset >= 0 && kill_offset - select_offset <= LAST_STAGE[kind])
            needed = kill_hits[kind][kill_offset-select_offset] < 2;
          if (needed) kill_run(kind, chain, gap, select_offset, kill_offset);
        end

      // Flushes in every stage, and against the kill of the branch
      source_values();
      twin(kind, 1, 0, select_offset, kill_offset);
      if (select_offset < 0) continue;
      for (int stage = 0; stage <= LAST_STAGE[kind]; stage++) begin
        source_values();
        flush_run(kind, 1, 0, 1'b0, select_offset + stage, case_name("flush", kind, stage));
      end
      source_values();
      flush_run(kind, 1, 0, 1'b1, kill_offset,
                "flush in the kill cycle of a branch with a corrected op on its wrong path");
      source_values();
      flush_run(kind, 1, 0, 1'b1, kill_offset - 1, "flush in the cycle before that kill");
    end
    require_flips_done();
  endtask

  virtual function void final_check();
    super.final_check();
    require(watched > 0, "a removed corrected op's register watched");
    env.figure("ecc_corr_recover_corrected_select_cycles", real'(latest_select), "cycles");
  endfunction
endclass

// SCRUB QUEUE
// A single-bit and a double-bit error on one op, steady errors on low
// registers beside one high register, and a flush with the queue full,
// which every waiting register outlives.
class rn_test_ecc_scrub extends rn_test_corr_base;
  localparam string MIXED = "single-bit and double-bit error on one op";
  localparam string ROTATION = "high register scrubbed while low ones keep failing";
  localparam string FLUSHED = "registers waiting for the scrub port at a flush";
  localparam int LOWS = 6;
  localparam int STREAM = 240;
  // Cycles from the high register's error to its scrub. In rotating order at
  // most one scrub of each low register comes first.
  localparam int HIGH_BOUND = 40;

  // Rotation round
  bit steady;  // flip a low register again whenever the scrub has corrected it
  preg_t low_tags[LOWS];
  logic [WORD_W-1:0] low_words[LOWS];
  int refreshes;
  rn_flip high_flip;
  int high_restored = -1;
  int low_scrubs_while_high;
  int high_waits[$];

  // Flush round
  rn_instr flush_item;
  int flush_offset = -1;
  rn_flip flush_flips[$];
  int waiting_at_flush = -1;

  function new(rn_env env);
    super.new(env);
    must_reach(MIXED);
    must_reach(ROTATION);
    must_reach(FLUSHED);
  endfunction

  virtual function void configure();
    super.configure();
    knobs.allow_mcheck = 1'b1;
  endfunction

  virtual function void cycle_hook(int cycle);
    rn_uop uop;
    super.cycle_hook(cycle);
    if (steady)
      for (int i = 0; i < LOWS; i++)
      if (env.backdoor.read_prf(low_tags[i]) === low_words[i]) begin
        env.backdoor.flip_prf_bits(low_tags[i], single_mask());
        refreshes++;
        if (high_flip != null && high_flip.done && high_restored < 0) low_scrubs_while_high++;
      end
    if (high_flip != null && high_flip.done && high_restored < 0
        && env.backdoor.read_prf(high_flip.tag) === high_flip.old_word)
      high_restored = cycle;
    uop = uop_of(flush_item);
    if (uop != null && uop.dispatch_cycle == cycle && flush_offset >= 0)
      env.rob.flush_at.push_back(cycle + flush_offset);
    if (env.rob.flush_driven && flush_flips.size() > 0 && waiting_at_flush < 0) begin
      waiting_at_flush = 0;
      foreach (flush_flips[i])
      if (flush_flips[i].done
          && env.backdoor.read_prf(flush_flips[i].tag) === (flush_flips[i].old_word ^ flush_flips[i].mask))
        waiting_at_flush++;
    end
  endfunction

  // MIXED ERRORS
  // With an older divide ahead the machine-check flush comes some thirty
  // cycles after the error, so the scrub cannot lose the race with it.
  task run_mixed(int kind, int single_source, bit late_flush);
    rn_instr item;
    rn_flip single;
    rn_flip double;
    rn_uop uop;
    int flushes_before;
    string what = $sformatf("%s, single-bit error on source %0d%s", kind == 0 ? "ALU op"
                            : (kind == 1 ? "multiply" : "branch"), single_source,
                            late_flush ? ", divide ahead" : "");
    set_register(3, 64'h7fff_ffff_ffff_fff1);
    set_register(4, 64'd3);
    load_values(5, 7);
    settle();
    flushes_before = env.rob.mcheck_flushes;
    if (late_flush) begin
      void'(op(UOP_DIVU, 20, 3, 4));
      group_end();
    end
    case (kind)
      0: item = op(UOP_ADD, 10, 5, 6);
      1: item = op(UOP_MUL, 10, 5, 6);
      default: item = branch(UOP_BNE, 5, 6, 1'b1);
    endcase
    if (kind < 2) void'(op_imm(UOP_ADD, 11, 10, 32'd1));
    else for (int i = 0; i < 3; i++) void'(shadow(op_imm(UOP_ADD, 11 + i, 7, 32'(i))));
    group_end();
    single = flip_on(item, single_source, single_mask());
    double = flip_on(item, 3 - single_source, double_mask());
    settle();
    uop = uop_of(item);
    if (uop == null || !uop.completed || !uop.mcheck) begin
      book.error({what, ": no completion with the machine-check flag"});
      return;
    end
    if (uop.fields.br_owner && uop.resolved) book.error({what, ": resolved a branch"});
    if (env.rob.mcheck_flushes <= flushes_before || !uop.flushed)
      book.error({what, ": no machine-check flush at the head of the ROB"});
    // The double-bit register is never queued, so the scrub leaves it alone
    if (env.backdoor.read_prf(double.tag) !== (double.old_word ^ double.mask))
      book.error($sformatf("%s: register %0d with two flipped bits reads %h, expected %h", what,
                           double.tag, env.backdoor.read_prf(double.tag),
                           double.old_word ^ double.mask));
    corrected++;
    uncorrected++;
    check_counters(what);
    note_reached(MIXED, single.checked);
  endtask

  // ROTATION
  // The six lowest registers of the map are read over and over by a stream
  // and flipped again after each scrub, while one read of the highest
  // register queues it once.
  task run_rotation(int round);
    int arch_of[int];
    int tags[$];
    int lows[$];
    int high;
    rn_instr reader;
    rn_uop uop;
    load_values(1, 20);
    settle();
    for (int arch = 1; arch <= 20; arch++) begin
      arch_of[env.rename.map[arch]] = arch;
      tags.push_back(env.rename.map[arch]);
    end
    tags.sort();
    for (int i = 0; i < LOWS; i++) begin
      lows.push_back(arch_of[tags[i]]);
      low_tags[i] = preg_t'(tags[i]);
      low_words[i] = env.backdoor.read_prf(low_tags[i]);
    end
    high = arch_of[tags[$]];
    high_restored = -1;
    low_scrubs_while_high = 0;
    steady = 1'b1;
    for (int i = 0; i < STREAM; i++) begin
      void'(op(i % 2 ? UOP_XOR : UOP_ADD, 21 + i % 8, lows[i % LOWS], lows[(i + 1) % LOWS]));
      if (i == STREAM / 4) begin
        reader = op_imm(UOP_ADD, 29, high, 32'd1);
        high_flip = flip_on(reader, 1, single_mask());
      end
    end
    group_end();
    env.run_until_idle();
    steady = 1'b0;
    settle();
    uop = uop_of(reader);
    if (uop == null || !uop.completed) return;
    if (high_restored < 0) begin
      book.error($sformatf("round %0d: register %0d was never scrubbed", round, high_flip.tag));
      return;
    end
    // The reader found the error in EX, six cycles before its corrected completion
    high_waits.push_back(high_restored - (uop.complete_cycle - 6));
    if (high_waits[$] > HIGH_BOUND)
      book.error($sformatf("round %0d: register %0d scrubbed %0d cycles after its error, over %0d",
                           round, high_flip.tag, high_waits[$], HIGH_BOUND));
    note_reached(ROTATION, low_scrubs_while_high >= 2 && high_restored < env.last_completion_cycle);
    high_flip = null;
    // The stream's errors are not counted here
    apb_write(CNT_CORR, '0);
    corrected = 0;
  endtask

  // FLUSH
  // Pressure ops read two flipped registers each in one cycle, and a flush
  // is requested as their errors are queued.
  function void flush_round(bit flush, ref rn_instr first, ref rn_flip flips_made[$]);
    flips_made.delete();
    wait_idle();
    group_end();
    for (int k = 0; k < NUM_ALU; k++) begin
      rn_instr item = op(UOP_ADD, 20 + k, 1 + 2 * k, 2 + 2 * k);
      if (k == 0) first = item;
      flips_made.push_back(flip_on(item, 1, single_mask()));
      flips_made.push_back(flip_on(item, 2, single_mask()));
    end
    begin
      rn_instr item = op(UOP_MUL, 25, 9, 10);
      flips_made.push_back(flip_on(item, 1, single_mask()));
      flips_made.push_back(flip_on(item, 2, single_mask()));
    end
    group_end();
    foreach (flips_made[i]) flips_made[i].restore_check = 1'b0;
  endfunction

  task run_flush(int round);
    rn_instr first;
    rn_flip made[$];
    int select;
    load_values(1, 10);
    flush_round(1'b0, first, made);
    settle();
    if (!done(first)) return;
    select = uop_of(first).complete_cycle - DELAY_BOUND - 3 - uop_of(first).dispatch_cycle;
    load_values(1, 10);
    flush_round(1'b1, first, made);
    flush_item = first;
    flush_offset = select + 3 + round % 2;
    flush_flips = made;
    waiting_at_flush = -1;
    env.run_until_idle();
    env.run_cycles(SCRUB_DRAIN + 64);
    flush_item = null;
    flush_flips.delete();
    foreach (made[i]) begin
      logic [WORD_W-1:0] word = env.backdoor.read_prf(made[i].tag);
      if (word !== made[i].old_word)
        book.error($sformatf("flush round %0d: register %0d reads %h after the flush, expected %h",
                             round, made[i].tag, word, made[i].old_word));
    end
    note_reached(FLUSHED, waiting_at_flush > 0);
    apb_write(CNT_CORR, '0);
    apb_write(CNT_UNCORR, '0);
    corrected = 0;
    uncorrected = 0;
  endtask

  virtual task body();
    for (int late_flush = 0; late_flush < 2; late_flush++)
      for (int kind = 0; kind < 3; kind++)
        for (int source = 1; source <= 2; source++) run_mixed(kind, source, late_flush);
    for (int round = 0; round < 4; round++) run_rotation(round);
    for (int round = 0; round < 4; round++) run_flush(round);
    check_counters("at the end");
    require_flips_done();
  endtask

  virtual function void final_check();
    int worst = 0;
    super.final_check();
    foreach (high_waits[i]) if (high_waits[i] > worst) worst = high_waits[i];
    env.figure("ecc_scrub_high_register_wait_cycles", real'(worst), "cycles");
    require(refreshes > 0, "low registers flipped again after their scrub");
  endfunction
endclass

// CORRECTED OPS WITH A SPECULATIVE SOURCE
// After its first error a consumer's sources are final, so an entry holds a
// fix bit while it waits on a speculative source only when its check found
// the error in the cycle a cancel removed it. Each case below arranges that
// cycle and tells from the visible timing whether the second issue ran on
// the corrected path.
class rn_test_ecc_corr_shadow extends rn_test_corr_base;
  localparam string MISS_RC = "corrected op cancelled in RC by its load's miss";
  localparam string MISS_LAUNCH = "corrected ALU op selected in the cycle before its load's miss";
  localparam string BYPASS_R1 = "corrected op with its other source from R1";
  localparam string BYPASS_R2 = "corrected op with its other source from R2";

  int latest_after_fill = -1;  // consumer completion after the fill notice

  function new(rn_env env);
    super.new(env);
    must_reach(MISS_RC);
    must_reach(MISS_LAUNCH);
    must_reach(BYPASS_R1);
    must_reach(BYPASS_R2);
  endfunction

  // Tracker slots are reused by a stream of hits right after the miss
  function void slot_reuse(rn_corr_pair pair, bit flipped);
    for (int i = 0; i < 2 * NUM_LD_TRACK; i++) begin
      rn_instr load = op_imm(UOP_LD, 24 + i % 4, 1, 32'(8 * i + 512));
      load.outcome = OUTCOME_HIT;
      add_item(pair, flipped, load, LATE_ANY);
      add_item(pair, flipped, op_imm(UOP_ADD, 28 + i % 2, 24 + i % 4, 32'(i)), LATE_ANY);
    end
  endfunction

  // Load L misses on its last request. C reads the flipped register 5 and
  // L. P writes register 5 in L's group and P2 copies it, so C follows P's
  // partition and the blocker Z, older than C, follows it through P2. When
  // the clean run selects Z in A - 2 of L's last request, the flipped run
  // also flips a bit in P2's register. Z's corrected reissue then takes C's
  // partition in A + 2, the cycle the reissued L wakes C, so C is selected
  // one cycle later, in the cycle before the miss. A second bit in register
  // 5 from A + 4 to A + 7 of L's first request makes the scrub of that
  // register read two bits and leave it, so C's fix bit stands until its
  // reissues, which read one bit again.
  function void miss_round(int replays, int multiplies, int wait_count, bit flipped,
                           bit flip_blocker, logic [IMM_W-1:0] value, rn_corr_pair pair,
                           ref rn_instr load, ref rn_instr consumer, ref rn_instr blocker,
                           ref rn_scrub_block block);
    rn_instr item;
    wait_idle();
    group_end();
    blocker = null;
    if (multiplies > 0) begin
      add_item(pair, flipped, op(UOP_MUL, 21, 6, 2), LATE_ANY);
      for (int i = 1; i < multiplies; i++)
        add_item(pair, flipped, op(UOP_MUL, 21, 21, 2), LATE_ANY);
      group_end();
      if (wait_count > 0) wait_cycles(wait_count);
    end
    load = op_imm(UOP_LD, 9, 1, 32'd64);
    repeat (replays) load.outcomes.push_back(OUTCOME_REPLAY);
    load.outcomes.push_back(OUTCOME_MISS);
    load.fill_latency = 6;
    load.fill_other = 0;
    add_item(pair, flipped, load, LATE_ANY);
    add_item(pair, flipped, op_imm(UOP_ADD, 5, 0, value), LATE_ANY);
    if (multiplies > 0) begin
      add_item(pair, flipped, op_imm(UOP_ADD, 4, 5, 32'd0), LATE_ANY);
      blocker = op(UOP_ADD, 13, 4, 21);
      add_item(pair, flipped, blocker, LATE_ANY);
    end
    consumer = op(UOP_ADD, 10, 5, 9);
    add_item(pair, flipped, consumer, LATE_ANY);
    item = op_imm(UOP_ADD, 11, 10, 32'd1);
    add_item(pair, flipped, item, LATE_ANY);
    add_item(pair, flipped, op(UOP_XOR, 12, 11, 9), LATE_ANY);
    if (flipped) add_gap(pair, consumer, item, 1);
    group_end();
    slot_reuse(pair, flipped);
    group_end();
    if (!flipped) return;
    block = block_scrub(flip_on(consumer, 1, single_mask()), load, 4, 8);
    if (flip_blocker) void'(flip_on(blocker, 1, single_mask()));
  endfunction

  task run_miss(int replays, int multiplies, int wait_count, int parity = -1);
    rn_corr_pair pair = new_pair($sformatf("load miss after %0d replays, %0d multiplies, wait %0d%s",
                                           replays, multiplies, wait_count,
                                           parity < 0 ? "" : $sformatf(", parity %0d", parity)));
    rn_instr clean_load, clean_consumer, clean_blocker;
    rn_instr dirty_load, dirty_consumer, dirty_blocker;
    rn_scrub_block block;
    int fill;
    int last_request;
    bit had_fix;
    bit flip_blocker = 1'b0;
    logic [IMM_W-1:0] value = $urandom();
    load_values(6, 6);
    if (parity >= 0) start_on(parity);
    miss_round(replays, multiplies, wait_count, 1'b0, 1'b0, value, pair, clean_load,
               clean_consumer, clean_blocker, block);
    if (clean_blocker != null) begin
      settle();
      flip_blocker = first_grant(uop_of(clean_blocker)) == request_at(uop_of(clean_load), replays) - 2;
      if (parity >= 0) start_on(parity);
    end
    miss_round(replays, multiplies, wait_count, 1'b1, flip_blocker, value, pair, dirty_load,
               dirty_consumer, dirty_blocker, block);
    settle();
    compare_pair(pair);
    if (!done(clean_consumer) || !done(dirty_consumer) || !done(dirty_load)) return;
    fill = uop_of(dirty_load).fill_taken_cycle;
    last_request = request_at(uop_of(dirty_load), replays);
    if (fill < 0 || last_request < 0 || request_count(uop_of(dirty_load)) != replays + 1) begin
      book.error($sformatf("%s: load requests %0d, fill %0d", pair.what,
                           request_count(uop_of(dirty_load)), fill));
      return;
    end
    // On the corrected path after the fill the consumer completes in Y + 5,
    // after a plain issue that finds the error in Y + 9. Either way the
    // consumer ends at most five cycles after the clean run's Y + 4.
    if (uop_of(clean_consumer).complete_cycle != uop_of(clean_load).fill_taken_cycle + 4)
      book.error($sformatf("%s: clean consumer completes %0d cycles after the fill notice, not 4",
                           pair.what, uop_of(clean_consumer).complete_cycle
                           - uop_of(clean_load).fill_taken_cycle));
    if (uop_of(dirty_consumer).complete_cycle - fill > latest_after_fill)
      latest_after_fill = uop_of(dirty_consumer).complete_cycle - fill;
    case (uop_of(dirty_consumer).complete_cycle - fill)
      5: had_fix = 1'b1;
      9: had_fix = 1'b0;
      default:
      book.error($sformatf("%s: consumer completes %0d cycles after the fill notice, not 5 or 9",
                           pair.what, uop_of(dirty_consumer).complete_cycle - fill));
    endcase
    corrected += flip_blocker ? 2 : 1;
    uncorrected += int'(scrub_blocked(block));
    if (replays > 0 && multiplies == 0) note_reached(MISS_RC, had_fix);
    if (dirty_blocker != null)
      note_reached(MISS_LAUNCH, had_fix && corrected_grant_at(uop_of(dirty_consumer), last_request + 3));
  endtask

  // P reads the flipped register 5 and C reads P and the flipped register
  // 7. P's error cancels its epoch in the cycle C finds its own error, and
  // P's late launch wakes C. Alone, C is in EX at the cancel and takes P
  // from R1 in RC. With the blocker Z, an older dependent of P, C is in RR
  // at the cancel, and Z takes the cycle P's late launch wakes both, so C
  // takes P from R2.
  function void bypass_round(bit second_stage, bit flipped, rn_corr_pair pair,
                             ref rn_instr producer, ref rn_instr consumer, ref rn_instr blocker);
    rn_instr item;
    wait_idle();
    group_end();
    blocker = null;
    producer = op(UOP_ADD, 10, 5, 8);
    add_item(pair, flipped, producer, LATE_ANY);
    if (second_stage) begin
      blocker = op_imm(UOP_ADD, 13, 10, 32'd7);
      add_item(pair, flipped, blocker, LATE_ANY);
    end
    consumer = op(UOP_ADD, 11, 10, 7);
    add_item(pair, flipped, consumer, LATE_ANY);
    item = op_imm(UOP_XOR, 12, 11, 32'd5);
    add_item(pair, flipped, item, LATE_ANY);
    if (flipped) add_gap(pair, consumer, item, 1);
    group_end();
    if (!flipped) return;
    void'(flip_on(producer, 1, single_mask()));
    void'(flip_on(consumer, 2, single_mask()));
  endfunction

  task run_bypass(bit second_stage);
    rn_corr_pair pair = new_pair($sformatf("other source from %s", second_stage ? "R2" : "R1"));
    rn_instr clean_producer, clean_consumer, clean_blocker;
    rn_instr dirty_producer, dirty_consumer, dirty_blocker;
    int gap;
    set_register(8, random_value());
    wait_idle();
    load_values(5, 7);
    bypass_round(second_stage, 1'b0, pair, clean_producer, clean_consumer, clean_blocker);
    bypass_round(second_stage, 1'b1, pair, dirty_producer, dirty_consumer, dirty_blocker);
    settle();
    compare_pair(pair);
    if (!done(dirty_producer) || !done(dirty_consumer) || !done(clean_consumer)) return;
    // The producer completes five cycles late. The consumer follows it by two
    // (R1) or three (R2) cycles on the corrected path, or by six after a
    // plain issue that finds its error again.
    gap = uop_of(dirty_consumer).complete_cycle - uop_of(dirty_producer).complete_cycle;
    if (!(gap inside {2, 3, 6, 7}))
      book.error($sformatf("%s: consumer completes %0d cycles after its corrected producer",
                           pair.what, gap));
    corrected += 2;
    if (!second_stage) note_reached(BYPASS_R1, gap == 2);
    else if (dirty_blocker != null && done(dirty_blocker)) begin
      rn_uop blocker = uop_of(dirty_blocker);
      rn_uop consumer = uop_of(dirty_consumer);
      note_reached(BYPASS_R2, gap == 3 && blocker.complete_cycle == consumer.complete_cycle - 2
                   && blocker.complete_channel == consumer.complete_channel);
    end
  endtask

  virtual task body();
    set_register(1, 64'h0000_0000_5000_0000);
    set_register(2, random_value());
    wait_idle();
    for (int round = 0; round < 3; round++) begin
      run_miss(0, 0, 0);
      run_miss(1, 0, 0);
      run_miss(2, 0, 0);
    end
    for (int parity = 0; parity < 2; parity++)
      for (int multiplies = 2; multiplies <= 4; multiplies++)
        for (int wait_count = 0; wait_count <= 4; wait_count++)
          run_miss(1, multiplies, wait_count, parity);
    for (int round = 0; round < 3; round++) begin
      run_bypass(1'b0);
      run_bypass(1'b1);
    end
    check_counters("after every round");
    require_flips_done();
  endtask

  virtual function void final_check();
    super.final_check();
    env.figure("ecc_corr_shadow_consumer_after_fill_cycles", real'(latest_after_fill), "cycles");
  endfunction
endclass

// CORRECTED-ERROR BOUND
// Consumers whose wait on a corrected error is not covered by the corrected
// path of one op. Each kind measures one consumer against a clean twin run
// and fails past the bound.
class rn_test_ecc_corr_bound extends rn_test_corr_base;
  localparam string SIBLING = "dependent of a clean epoch sibling reading the flipped register";
  localparam string QUEUED = "held-back reader of a register served from the scrub queue";
  localparam string REPLAY = "corrected load replayed by forwarding";
  localparam string MISS = "corrected op cancelled by a miss after its corrected issue";
  localparam string DEPENDENT = "dependent of the erring op reading its flipped register";
  localparam string DEPENDENT_QUEUED =
      "dependent of the erring op reading its flipped register, %0d registers found";

  string kind;
  int worst = -1;
  int worst_own = -1;  // against the run with only the reader's register clean

  function new(rn_env env, string kind);
    super.new(env);
    this.kind = kind;
    case (kind)
      "sibling": must_reach(SIBLING);
      "queued": must_reach(QUEUED);
      "replay": must_reach(REPLAY);
      "dependent": must_reach(DEPENDENT);
      "dependent_queued": begin
        must_reach($sformatf(DEPENDENT_QUEUED, 2));
        must_reach($sformatf(DEPENDENT_QUEUED, 3));
      end
      default: must_reach(MISS);
    endcase
  endfunction

  function void measure(rn_instr clean, rn_instr dirty, string what);
    int delay = delay_of(clean, dirty, what, DELAY_BOUND);
    if (delay > worst) worst = delay;
  endfunction

  // SIBLING AND QUEUED READERS
  // X reads the flipped registers and Q, on another ALU port, is selected in
  // the same cycle, so X's error cancels Q's epoch. Every source is loaded,
  // so no op follows an ALU producer's partition. D waits on Q and reads
  // the register given by reader. With queued set, X reads two flipped
  // registers and a multiply M reads a third one in the same cycle. The run
  // is clean (0), has every flip but D's register (1), or every flip (2).
  function void reader_round(bit queued, int reader, int run, ref rn_instr x, ref rn_instr q,
                             ref rn_instr m, ref rn_instr d, ref rn_flip reader_flip);
    reader_flip = null;
    wait_idle();
    group_end();
    x = queued ? op(UOP_ADD, 10, 5, 6) : op_imm(UOP_ADD, 10, 5, 32'd1);
    q = op_imm(UOP_XOR, 11, 8, 32'd3);
    m = queued ? op(UOP_MUL, 14, 7, 8) : null;
    d = op(UOP_ADD, 12, 11, reader);
    void'(op_imm(UOP_ADD, 13, 12, 32'd1));
    group_end();
    if (run == 0) return;
    for (int register = 5; register <= (queued ? 7 : 5); register++) begin
      rn_flip flip;
      if (run == 1 && register == reader) continue;
      if (register == 7) flip = flip_on(m, 1, single_mask());
      else flip = flip_on(x, register - 4, single_mask());
      if (register == reader) reader_flip = flip;
    end
  endfunction

  // The delay of D is taken against the clean run, and it is also shown
  // against the run in which only its own register is clean.
  task run_reader(bit queued, int reader, int round);
    rn_instr clean_x, clean_q, clean_m, clean_d;
    rn_instr base_x, base_q, base_m, base_d;
    rn_instr dirty_x, dirty_q, dirty_m, dirty_d;
    rn_flip unused;
    rn_flip reader_flip;
    string what = $sformatf("%s, round %0d, reader of register %0d", queued ? QUEUED : SIBLING,
                            round, reader);
    rn_uop x;
    rn_uop q;
    bit shape;
    int select;
    int write;
    bit read_before;
    load_values(5, 8);
    reader_round(queued, reader, 0, clean_x, clean_q, clean_m, clean_d, unused);
    settle();
    if (!done(clean_x) || !done(clean_q) || !done(clean_d)) return;

    // The shape holds when the clean run selects X and Q together on two
    // ALU ports, M with them, and D right after Q, so that D is in EX at
    // the epoch cancel
    x = uop_of(clean_x);
    q = uop_of(clean_q);
    select = select_cycle(x) - x.dispatch_cycle;
    shape = select_cycle(x) == select_cycle(q) && x.complete_channel != q.complete_channel
        && uop_of(clean_d).complete_cycle == q.complete_cycle + 1;
    if (queued) shape &= done(clean_m) && select_cycle(uop_of(clean_m)) == select_cycle(x);
    book.note($sformatf("%s: shape %0d, X on %s, Q on %s", what, shape,
                        rn_rob::channel_name(x.complete_channel),
                        rn_rob::channel_name(q.complete_channel)));
    if (!shape) return;
    if (queued) begin
      reader_round(queued, reader, 1, base_x, base_q, base_m, base_d, unused);
      settle();
    end else begin
      base_x = clean_x;
      base_q = clean_q;
      base_d = clean_d;
    end

    zero_count();
    reader_round(queued, reader, 2, dirty_x, dirty_q, dirty_m, dirty_d, reader_flip);
    settle();
    if (!done(dirty_x) || !done(dirty_d) || reader_flip == null || !reader_flip.done) return;
    write = restored_at.exists(reader_flip) ? restored_at[reader_flip]
                                             - uop_of(dirty_x).dispatch_cycle : -1;
    read_before = rn_count_model::finds(select + 2, write);

    // X and M count in their EX, and D's check, removed by the cancel in its
    // EX, counts its register once
    counts.check(select + 2, queued ? 2 : 1, CHECK_LIVE, "X");
    if (queued) counts.check(select + 2, 1, CHECK_LIVE, "M");
    counts.check(select + 3, int'(read_before), CHECK_REMOVED, "D");
    corrected = counts.total();
    check_counters(what);

    note_reached(queued ? QUEUED : SIBLING, read_before);
    void'(delay_of(clean_x, dirty_x, {what, ", erring op X"}, DELAY_BOUND));
    void'(delay_of(clean_q, dirty_q, {what, ", sibling Q"}, DELAY_BOUND));
    measure(clean_d, dirty_d, {what, ", dependent D"});
    if (queued && finish_cycle(dirty_d) - finish_cycle(base_d) > worst_own)
      worst_own = finish_cycle(dirty_d) - finish_cycle(base_d);
  endtask

  // DEPENDENT OF THE ERRING OP
  // X reads the flipped register 5 and W, which follows X to its partition,
  // reads X and register 5. X's epoch cancel removes W in EX, and W waits
  // for X's corrected late launch, which wakes it in S + 6. With found set
  // to 2 or 3, a multiply M reads one or two more flipped registers in X's
  // EX, so the scrub of register 5 comes later. The run is clean (0) or has
  // every flip (2).
  function void dependent_round(int found, int run, ref rn_instr x, ref rn_instr w,
                                ref rn_instr m, ref rn_flip reader_flip);
    reader_flip = null;
    wait_idle();
    group_end();
    x = op(UOP_ADD, 10, 5, 6);
    w = op(UOP_ADD, 11, 10, 5);
    m = found > 1 ? op(UOP_MUL, 14, 7, 8) : null;
    void'(op_imm(UOP_ADD, 12, 11, 32'd1));
    group_end();
    if (run == 0) return;
    reader_flip = flip_on(x, 1, single_mask());
    if (found > 1) void'(flip_on(m, 1, single_mask()));
    if (found > 2) void'(flip_on(m, 2, single_mask()));
  endfunction

  task run_dependent(int found, int round);
    rn_instr clean_x, clean_w, clean_m;
    rn_instr dirty_x, dirty_w, dirty_m;
    rn_flip unused;
    rn_flip reader_flip;
    string what = found > 1 ? $sformatf(DEPENDENT_QUEUED, found) : DEPENDENT;
    int select;
    int write;
    int expected;
    load_values(5, 8);
    dependent_round(found, 0, clean_x, clean_w, clean_m, unused);
    settle();
    if (!done(clean_x) || !done(clean_w)) return;

    // W is granted right after X on X's port, and M with X
    select = select_cycle(uop_of(clean_x)) - uop_of(clean_x).dispatch_cycle;
    if (select_cycle(uop_of(clean_w)) != select_cycle(uop_of(clean_x)) + 1
        || uop_of(clean_w).complete_channel != uop_of(clean_x).complete_channel
        || found > 1 && (!done(clean_m) || select_cycle(uop_of(clean_m)) != select_cycle(uop_of(
        clean_x)))) begin
      book.note($sformatf("%s, round %0d: shape not reached", what, round));
      return;
    end
    zero_count();
    dependent_round(found, 2, dirty_x, dirty_w, dirty_m, reader_flip);
    settle();
    if (!done(dirty_x) || !done(dirty_w) || reader_flip == null || !reader_flip.done) return;
    write = restored_at.exists(reader_flip) ? restored_at[reader_flip]
                                             - uop_of(dirty_x).dispatch_cycle : -1;

    // X counts register 5 in its EX and W's check counts it again. M counts
    // its own registers.
    counts.check(select + 2, 1, CHECK_LIVE, "X");
    counts.check(select + 3, int'(rn_count_model::finds(select + 2, write)), CHECK_REMOVED, "W");
    if (found > 1) counts.check(select + 2, found - 1, CHECK_LIVE, "M");
    corrected = counts.total();
    check_counters({what, $sformatf(", round %0d", round)});

    // W reissues in S + 6, on the normal path when the scrub has written
    // register 5 by then and on the corrected path when it comes later
    note_reached(what, write >= 0);
    expected = write >= 0 && write <= select + 6 ? DELAY_BOUND : DELAY_BOUND + 1;
    void'(delay_of(clean_w, dirty_w, $sformatf("%s, round %0d, W", what, round), 2 * DELAY_BOUND,
                   1'b0, expected));
    measure(clean_w, dirty_w, $sformatf("%s, round %0d, W", what, round));
    book.note($sformatf("%s, round %0d: scrub writes in X's select plus %0d", what, round,
                        write - select));
  endtask

  // FORWARDING REPLAY
  // The load reads the flipped base, and its first request is replayed
  function void replay_round(int variant, bit flipped, ref rn_instr load, ref rn_instr consumer);
    wait_idle();
    group_end();
    load = op_imm(UOP_LD, 10, 5, 32'(8 * variant));
    load.fill_other = 0;
    load.outcomes.push_back(OUTCOME_REPLAY);
    load.outcomes.push_back(OUTCOME_HIT);
    consumer = op_imm(UOP_ADD, 11, 10, 32'd1);
    group_end();
    if (flipped) void'(flip_on(load, 1, single_mask()));
  endfunction

  task run_replay(int variant);
    rn_instr clean_load, clean_consumer, dirty_load, dirty_consumer;
    string what = $sformatf("%s, variant %0d", REPLAY, variant);
    int parity;
    set_register(1, 64'h0000_0000_6000_0000 + 64'(256 * variant));
    load_values(5, 5);
    env.run_until_idle();
    parity = env.cycle % 2;
    replay_round(variant, 1'b0, clean_load, clean_consumer);
    env.run_until_idle();
    // The AGU thresholds swap every cycle, so both runs start on one parity
    while (env.cycle % 2 != parity) env.step();
    replay_round(variant, 1'b1, dirty_load, dirty_consumer);
    settle();
    if (!done(dirty_load) || !done(clean_load)) return;
    if (request_count(uop_of(dirty_load)) != 2 || request_count(uop_of(clean_load)) != 2) begin
      book.error($sformatf("%s: %0d and %0d requests in the clean and flipped runs, expected two",
                           what, request_count(uop_of(clean_load)),
                           request_count(uop_of(dirty_load))));
      return;
    end
    note_reached(REPLAY);
    measure(clean_load, dirty_load, {what, ", load"});
    measure(clean_consumer, dirty_consumer, {what, ", consumer"});
  endtask

  // MISS AFTER THE CORRECTED ISSUE
  // C reads the flipped register 5 and load L, which replays and then
  // misses. C is in EX at the first cancel, so its check sets the fix bit.
  // A lone register's scrub would write it back before L's reissue wakes C
  // again, so a second bit is held in the word over the scrub's read, in
  // A + 4 to A + 7, and C's next read, in A + 8 after a fill or in A + 10
  // after L's reissue, finds one bit again. The case is reached when C
  // reissues on the corrected path after the fill, five cycles after the
  // fill notice, since a corrected issue in between leaves its fix bit set.
  function void miss_round(int replays, bit flipped, ref rn_instr load, ref rn_instr consumer,
                           ref rn_scrub_block block);
    wait_idle();
    group_end();
    load = op_imm(UOP_LD, 9, 1, 32'd64);
    repeat (replays) load.outcomes.push_back(OUTCOME_REPLAY);
    load.outcomes.push_back(OUTCOME_MISS);
    load.fill_latency = 6;
    load.fill_other = 0;
    consumer = op(UOP_ADD, 10, 5, 9);
    void'(op_imm(UOP_ADD, 11, 10, 32'd1));
    group_end();
    if (flipped) block = block_scrub(flip_on(consumer, 1, single_mask()), load, 4, 8);
  endfunction

  task run_miss(int replays);
    rn_instr clean_load, clean_consumer, dirty_load, dirty_consumer;
    rn_scrub_block block;
    string what = $sformatf("%s, %0d replays", MISS, replays);
    int fill;
    int parity;
    set_register(1, 64'h0000_0000_5000_0000);
    load_values(5, 5);
    env.run_until_idle();
    parity = env.cycle % 2;
    miss_round(replays, 1'b0, clean_load, clean_consumer, block);
    settle();
    zero_count();
    while (env.cycle % 2 != parity) env.step();
    miss_round(replays, 1'b1, dirty_load, dirty_consumer, block);
    settle();
    if (!done(dirty_load) || !done(dirty_consumer) || !done(clean_consumer)) return;

    // C's check at the first cancel counts register 5 once, and the scrub
    // that read both bits counts one uncorrectable error
    counts.check(request_at(uop_of(dirty_load), 0) + 4, 1, CHECK_REMOVED, "C");
    corrected = counts.total();
    uncorrected = int'(scrub_blocked(block));
    check_counters(what);

    fill = uop_of(dirty_load).fill_taken_cycle;
    book.note($sformatf("%s: consumer completes %0d cycles after the fill notice", what,
                        uop_of(dirty_consumer).complete_cycle - fill));
    note_reached(MISS, replays > 0 && fill >= 0
                 && uop_of(dirty_consumer).complete_cycle == fill + 5);
    measure(clean_consumer, dirty_consumer, {what, ", consumer"});
  endtask

  virtual task body();
    set_register(2, random_value());
    wait_idle();
    case (kind)
      "sibling": for (int round = 0; round < 8; round++) run_reader(1'b0, 5, round);
      "queued":
      for (int round = 0; round < 4; round++)
      for (int reader = 5; reader <= 7; reader++) run_reader(1'b1, reader, round);
      "replay": for (int variant = 0; variant < 4; variant++) run_replay(variant);
      "dependent": for (int round = 0; round < 8; round++) run_dependent(1, round);
      "dependent_queued":
      for (int round = 0; round < 4; round++)
      for (int found = 2; found <= 3; found++) run_dependent(found, round);
      default: for (int round = 0; round < 6; round++) run_miss(round % 3);
    endcase
    require_flips_done();
  endtask

  virtual function void final_check();
    super.final_check();
    if (worst >= 0) env.figure($sformatf("ecc_bound_%s_delay_cycles", kind), real'(worst), "cycles");
    else book.error("no delay measured");
    if (worst_own >= 0)
      env.figure($sformatf("ecc_bound_%s_own_delay_cycles", kind), real'(worst_own), "cycles");
  endfunction
endclass

function automatic rn_test create_corr_test(string name, rn_env env);
  case (name)
    "ecc_all_ports": begin
      rn_test_ecc_all_ports test = new(env);
      return test;
    end
    "ecc_readers": begin
      rn_test_ecc_readers test = new(env);
      return test;
    end
    "ecc_corr_ports": begin
      rn_test_ecc_corr_ports test = new(env);
      return test;
    end
    "ecc_corr_review": begin
      rn_test_ecc_corr_review test = new(env);
      return test;
    end
    "ecc_corr_recover": begin
      rn_test_ecc_corr_recover test = new(env);
      return test;
    end
    "ecc_scrub": begin
      rn_test_ecc_scrub test = new(env);
      return test;
    end
    "ecc_corr_shadow": begin
      rn_test_ecc_corr_shadow test = new(env);
      return test;
    end
    "ecc_bound_sibling", "ecc_bound_queued", "ecc_bound_replay", "ecc_bound_miss",
        "ecc_bound_dependent", "ecc_bound_dependent_queued": begin
      rn_test_ecc_corr_bound test = new(env, name.substr(10, name.len() - 1));
      return test;
    end
    default: return create_stress_test(name, env);
  endcase
endfunction
