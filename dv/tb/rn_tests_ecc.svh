// REGISTER-FILE AND PAYLOAD ERRORS
// A register bit flip, made when its trigger micro-op has been taken
class rn_flip;
  rn_instr trigger;
  int uop_index;
  int source;  // 1 to 3
  int delay;  // cycles after the trigger is taken
  logic [WORD_W-1:0] mask;
  bit restore_check = 1'b1;
  bit value_check = 1'b1;
  bit done;
  bit checked;
  preg_t tag;
  logic [WORD_W-1:0] old_word;
endclass

// A bit flip in every payload entry of some partitions
class rn_payload_flip;
  rn_instr trigger;
  int delay;
  int parts[$];
  bit done;
  int cycle = -1;
endclass

class rn_test_ecc_base extends rn_test;
  localparam int DELAY_BOUND = 5;
  localparam int APB_LIMIT = 40;
  localparam int SCRUB_DRAIN = 4 * NUM_RD + 16;  // cycles the scrub may trail the last completion

  rn_flip flips[$];
  rn_payload_flip payload_flips[$];
  int restored_at[rn_flip];  // first cycle a flipped word is back to its clean value
  rn_instr replay_once[$];  // replayed on the first request, hit afterwards
  int worst_delay = -1;
  int mcheck_seen[NUM_CMP];

  // Reads whose access cycle is fixed, and the PC op whose first request
  // places those given as offsets
  rn_apb_access timed_reads[$];
  int timed_cycles[$];
  rn_instr anchor_item;
  logic [APB_ADDR_W-1:0] anchor_addrs[$];
  int anchor_offsets[$];
  rn_apb_access anchor_reads[$];
  int anchor_cycle = -1;
  rn_payload_flip anchor_flip;  // only a request after this flip places the reads

  function new(rn_env env);
    super.new(env);
    env.rob.corrected_ops = 1'b1;
  endfunction

  // FLIPS
  static function logic [WORD_W-1:0] single_mask();
    return WORD_W'(1) << $urandom_range(WORD_W - 1);
  endfunction

  static function logic [WORD_W-1:0] double_mask();
    int first = $urandom_range(WORD_W - 1);
    int second = (first + $urandom_range(WORD_W - 1, 1)) % WORD_W;
    return (WORD_W'(1) << first) | (WORD_W'(1) << second);
  endfunction

  function rn_flip flip_on(rn_instr trigger, int source, logic [WORD_W-1:0] mask, int delay = 0,
                           int uop_index = 0);
    rn_flip flip = new();
    flip.trigger = trigger;
    flip.source = source;
    flip.mask = mask;
    flip.delay = delay;
    flip.uop_index = uop_index;
    flip.restore_check = $countones(mask) == 1;
    flips.push_back(flip);
    return flip;
  endfunction

  function rn_payload_flip payload_flip_on(rn_instr trigger, int delay, int first_part,
                                           int last_part);
    rn_payload_flip flip = new();
    flip.trigger = trigger;
    flip.delay = delay;
    for (int part = first_part; part <= last_part; part++) flip.parts.push_back(part);
    payload_flips.push_back(flip);
    return flip;
  endfunction

  // A flip waits for the producer's write, which would otherwise undo it
  function bit producer_written(rn_uop producer, int cycle);
    return producer == null || (producer.completed && producer.complete_cycle < cycle);
  endfunction

  // Two flips of one register, the second a given number of cycles later
  function void double_flip_on(rn_instr trigger, logic [WORD_W-1:0] first_mask,
                               logic [WORD_W-1:0] second_mask, int second_delay,
                               int source = 1, int uop_index = 0);
    rn_flip first = flip_on(trigger, source, first_mask, 0, uop_index);
    rn_flip second = flip_on(trigger, source, second_mask, second_delay, uop_index);
    first.restore_check = 1'b0;
    second.restore_check = 1'b0;
    second.value_check = 1'b0;
  endfunction

  function xdata_t source_value(rn_uop uop, int source);
    rn_uop producer = uop.producers[source-1];
    return producer != null ? producer.result : '0;
  endfunction

  function void make_flip(rn_flip flip, int cycle);
    rn_uop uop = flip.trigger.uops[flip.uop_index];
    xdata_t expected = source_value(uop, flip.source);
    flip.tag = flip.source == 1 ? uop.fields.src1_tag
             : flip.source == 2 ? uop.fields.src2_tag : uop.fields.src3_tag;
    flip.old_word = env.backdoor.read_prf(flip.tag);
    if (flip.value_check && flip.old_word[XLEN-1:0] !== expected)
      book.error($sformatf(
                 "register %0d holds %h before the flip, expected %h",
                 flip.tag,
                 flip.old_word[XLEN-1:0],
                 expected
                 ));
    env.backdoor.flip_prf_bits(flip.tag, flip.mask);
    flip.done = 1'b1;
    book.note($sformatf("flip register %0d mask %h", flip.tag, flip.mask));
  endfunction

  virtual function void cycle_hook(int cycle);
    foreach (flips[i]) begin
      rn_flip flip = flips[i];
      rn_uop  uop;
      if (flip.done || flip.trigger.uops.size() <= flip.uop_index) continue;
      uop = flip.trigger.uops[flip.uop_index];
      if (uop.dispatched && cycle >= uop.dispatch_cycle + flip.delay
          && producer_written(uop.producers[flip.source-1], cycle))
        make_flip(flip, cycle);
    end
    foreach (payload_flips[i]) begin
      rn_payload_flip flip = payload_flips[i];
      rn_uop uop = flip.trigger.first();
      if (flip.done || uop == null || !uop.dispatched || cycle != uop.dispatch_cycle + flip.delay)
        continue;
      foreach (flip.parts[j]) env.backdoor.flip_payload_bit(flip.parts[j], $urandom_range(PAYLOAD_W - 1));
      flip.done = 1'b1;
      flip.cycle = cycle;
    end
    foreach (replay_once[i]) begin
      rn_uop uop = replay_once[i].first();
      if (uop != null && uop.lsu_requests > 0) replay_once[i].outcome = OUTCOME_HIT;
    end
    for (int channel = 0; channel < NUM_CMP; channel++)
    if (env.sample_cmp[channel].valid && env.sample_cmp[channel].mcheck) mcheck_seen[channel]++;

    // The word read in the hook of a cycle holds the writes of that cycle
    foreach (flips[i])
    if (!env.in_reset && flips[i].done && !flips[i].checked && !restored_at.exists(flips[i])
        && env.backdoor.read_prf(flips[i].tag) === flips[i].old_word)
      restored_at[flips[i]] = cycle;
    start_timed_reads(cycle);
  endfunction

  // TIMED READS
  // A read started in the hook of cycle c has its access cycle in c + 2
  function rn_apb_access read_at(logic [APB_ADDR_W-1:0] addr, int access_cycle);
    rn_apb_access access = new();
    access.addr = addr;
    timed_reads.push_back(access);
    timed_cycles.push_back(access_cycle);
    return access;
  endfunction

  // Reads at offsets from the first PC request of a PC op, which is its
  // select cycle S, so that its execute cycle is S + 2
  function void anchor_on(rn_instr item, logic [APB_ADDR_W-1:0] addrs[$], int offsets[$]);
    anchor_item = item;
    anchor_addrs = addrs;
    anchor_offsets = offsets;
    anchor_reads.delete();
    anchor_cycle = -1;
    anchor_flip = null;
  endfunction

  function void start_timed_reads(int cycle);
    rn_uop uop = anchor_item != null ? anchor_item.first() : null;
    if (uop != null && anchor_cycle < 0 && uop.pc_requests > 0 && uop.last_pc_request == cycle
        && (anchor_flip == null || anchor_flip.done && cycle > anchor_flip.cycle)) begin
      anchor_cycle = uop.last_pc_request;
      foreach (anchor_addrs[i])
        anchor_reads.push_back(read_at(anchor_addrs[i], anchor_cycle + anchor_offsets[i]));
    end
    for (int i = timed_reads.size() - 1; i >= 0; i--) begin
      if (timed_cycles[i] - 2 > cycle) continue;
      if (timed_cycles[i] - 2 < cycle)
        book.error($sformatf("testbench: read of %h for cycle %0d placed too late",
                             timed_reads[i].addr, timed_cycles[i]));
      else if (env.apb_current != null || env.apb_queue.size() > 0)
        book.error($sformatf("testbench: APB busy for the read of %h in cycle %0d",
                             timed_reads[i].addr, timed_cycles[i]));
      else env.apb_start_now(timed_reads[i]);
      timed_reads.delete(i);
      timed_cycles.delete(i);
    end
  endfunction

  function bit restore_pending();
    foreach (flips[i])
    if (flips[i].done && !flips[i].checked && flips[i].restore_check
        && env.backdoor.read_prf(flips[i].tag) !== flips[i].old_word)
      return 1'b1;
    return 1'b0;
  endfunction

  // A scrubbed register holds its word from before the flip
  function void check_restored();
    foreach (flips[i]) begin
      rn_flip flip = flips[i];
      logic [WORD_W-1:0] word;
      if (!flip.done || flip.checked || !flip.restore_check) continue;
      flip.checked = 1'b1;
      word = env.backdoor.read_prf(flip.tag);
      if (word !== flip.old_word)
        book.error($sformatf(
                   "register %0d reads %h after the scrub, expected %h (flip mask %h)",
                   flip.tag,
                   word,
                   flip.old_word,
                   flip.mask
                   ));
    end
  endfunction

  // A branch that finds an error of one kind in its first execute cycle: a
  // single-bit (1) or double-bit (2) flip of source 1, or a payload parity
  // error (3) made while it waits on a missed load
  task timed_branch_error(int kind, logic [APB_ADDR_W-1:0] addrs[$], int offsets[$],
                          output rn_uop uop, output rn_flip flip);
    rn_instr item;
    rn_instr blocker;
    flip = null;
    set_register(1, 64'h0000_0000_6000_0000);
    set_register(5, random_value());
    wait_idle();
    settle();
    if (kind == 3) begin
      blocker = op_imm(UOP_LD, 5, 1, 32'd0);
      blocker.outcome = OUTCOME_MISS;
      blocker.fill_latency = 24;
      group_end();
    end
    item = branch(UOP_BNE, 5, 1, 1'b0);
    group_end();
    if (kind != 3) flip = flip_on(item, 1, kind == 1 ? single_mask() : double_mask());
    anchor_on(item, addrs, offsets);
    if (kind == 3) anchor_flip = payload_flip_on(item, 12, 0, NUM_ALU - 1);
    settle();
    wait_timed_reads();
    anchor_item = null;
    uop = item.first();
  endtask

  task wait_timed_reads();
    for (int i = 0; i < APB_LIMIT && (timed_reads.size() > 0 || env.apb_current != null)
         && !env.stopped(); i++)
      env.step();
  endtask

  function void require_flips_done();
    foreach (flips[i]) if (!flips[i].done) book.error("a directed flip was never made");
    foreach (payload_flips[i])
    if (!payload_flips[i].done) book.error("a directed payload flip was never made");
  endfunction

  // Nothing waits for the scrub, so it may still run when the cluster is idle
  task settle();
    env.run_until_idle();
    for (int i = 0; i < SCRUB_DRAIN && restore_pending() && !env.stopped(); i++) env.step();
    check_restored();
  endtask

  // DELAY AGAINST THE CLEAN RUN
  function int finish_cycle(rn_instr item);
    int last = -1;
    if (item.first() == null) return -1;
    foreach (item.uops[i]) if (item.uops[i].complete_cycle > last) last = item.uops[i].complete_cycle;
    return last - item.first().dispatch_cycle;
  endfunction

  // With exactly set, the delay must be that number of cycles
  function int delay_of(rn_instr clean, rn_instr flipped, string what, int bound,
                        bit must_delay = 1'b0, int exactly = -1);
    int delay;
    if (!done(clean) || !done(flipped)) return -1;
    foreach (flipped.uops[i])
    if (!flipped.uops[i].completed) begin
      book.error({what, ": a micro-op did not complete"});
      return -1;
    end
    delay = finish_cycle(flipped) - finish_cycle(clean);
    book.note($sformatf("%s: delay %0d", what, delay));
    if (delay > worst_delay) worst_delay = delay;
    if (delay > bound)
      book.error($sformatf(
                 "%s: completes %0d cycles later than without the error, the bound is %0d",
                 what,
                 delay,
                 bound
                 ));
    if (must_delay && delay < 1)
      book.error($sformatf("%s: no reissue seen, delay %0d against the clean run", what, delay));
    if (exactly >= 0 && delay != exactly)
      book.error($sformatf("%s: completes %0d cycles later than without the error, expected %0d",
                           what, delay, exactly));
    return delay;
  endfunction

  // APB
  task apb(bit write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata,
           output rn_apb_access access);
    access = new();
    access.write = write;
    access.addr = addr;
    access.wdata = wdata;
    env.apb_queue.push_back(access);
    for (int i = 0; i < APB_LIMIT && !access.done && !env.stopped(); i++) env.step();
    if (!access.done) book.error($sformatf("APB access to %h never completed", addr));
  endtask

  task apb_write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data, bit slverr = 1'b0);
    rn_apb_access access;
    apb(1'b1, addr, data, access);
    if (access.done && access.slverr != slverr)
      book.error($sformatf("APB write to %h: pslverr %0d, expected %0d", addr, access.slverr, slverr
                 ));
  endtask

  task apb_read(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                input bit slverr = 1'b0);
    rn_apb_access access;
    apb(1'b0, addr, '0, access);
    data = access.rdata;
    if (access.done && access.slverr != slverr)
      book.error($sformatf("APB read of %h: pslverr %0d, expected %0d", addr, access.slverr, slverr));
  endtask

  task apb_expect(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] expected, string what);
    logic [APB_DATA_W-1:0] data;
    apb_read(addr, data);
    if (data !== expected)
      book.error($sformatf("%s: register %h reads %h, expected %h", what, addr, data, expected));
  endtask
endclass

// SINGLE-BIT ERRORS
class rn_test_ecc_single extends rn_test_ecc_base;
  localparam string SIBLING_ORDERS[5] = '{"BQXQDD", "QBXQDD", "XBQQDD", "BQXQ", "QXBQ"};

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    if (!knobs.randomize() with {
          retire_width == 8;
          rob_size == 256;
          preg_lifo == 1;
          mispredict_pct <= 20;
        })
      book.fatal("knobs do not randomize");
  endfunction

  function void fresh_values();
    for (int reg_index = 1; reg_index <= 9; reg_index++) set_register(reg_index, random_value());
    wait_idle();
  endfunction

  // One port kind. Returns the flipped consumer.
  function rn_instr port_case(int kind, bit flipped);
    rn_instr consumer;
    wait_idle();
    group_end();
    case (kind)
      0: consumer = op(UOP_ADD, 10, 5, 1);
      1: consumer = op(UOP_SUB, 10, 1, 5);
      2: consumer = op(UOP_MUL, 10, 5, 1);
      3: consumer = op(UOP_MULHU, 10, 1, 5);
      4: begin
        consumer = op_imm(UOP_LD, 10, 5, 32'd16);
        consumer.outcome = OUTCOME_HIT;
      end
      5: consumer = store(UOP_SD, 5, 1, 32'd8);
      6: consumer = store(UOP_SW, 1, 5, 32'd4);
      7: consumer = branch(UOP_BNE, 5, 1, 1'b0);
      default: consumer = op(UOP_ADD, 10, 5, 6);
    endcase
    if (kind < 5 || kind == 8) void'(op_imm(UOP_XOR, 11, 10, 32'd7));
    group_end();
    if (flipped) begin
      case (kind)
        1, 3: void'(flip_on(consumer, 2, single_mask()));
        6: void'(flip_on(consumer, 1, single_mask(), 0, 1));
        8: begin
          void'(flip_on(consumer, 1, single_mask()));
          void'(flip_on(consumer, 2, single_mask()));
        end
        default: void'(flip_on(consumer, 1, single_mask()));
      endcase
    end
    return consumer;
  endfunction

  // A divide whose flipped divisor reads as zero, or a flipped dividend
  function rn_instr divide_case(int kind, int bit_index, bit flipped);
    rn_instr consumer;
    wait_idle();
    group_end();
    case (kind)
      0: consumer = op(UOP_DIVU, 10, 4, 7);
      1: consumer = op(UOP_REM, 10, 4, 7);
      default: consumer = op(UOP_DIV, 10, 7, 3);
    endcase
    void'(op_imm(UOP_ADD, 11, 10, 32'd1));
    group_end();
    if (flipped) begin
      if (kind < 2) void'(flip_on(consumer, 2, WORD_W'(1) << bit_index));
      else void'(flip_on(consumer, 1, single_mask()));
    end
    return consumer;
  endfunction

  // Two readers of one flipped register. The second waits on a chain of
  // single-cycle ops and is selected that many cycles after the first.
  function void two_readers_case(bit first_on_mdu, int chain, bit flipped, ref rn_instr first,
                                 ref rn_instr second);
    wait_idle();
    group_end();
    first = first_on_mdu ? op(UOP_MUL, 10, 5, 2) : op(UOP_ADD, 10, 5, 2);
    void'(op_imm(UOP_ADD, 12, 1, 32'd3));
    for (int i = 1; i < chain; i++) void'(op_imm(UOP_XOR, 12, 12, 32'(i)));
    second = op(UOP_ADD, 13, 5, 12);
    group_end();
    if (flipped) void'(flip_on(first, 1, single_mask()));
  endfunction

  // Clean siblings selected with the erring ALU op X, one of them a branch.
  // Each order is a string of B (branch), X, Q (clean) and D (dependent).
  // With a mispredicted branch everything after it is wrong path.
  function int sibling_case(string order, int source, bit mispredict, bit flipped,
                           ref rn_instr members[$]);
    int erring = -1;
    int clean_count = 0;
    bit wrong_path = 1'b0;
    members.delete();
    wait_idle();
    group_end();
    for (int slot = 0; slot < order.len(); slot++) begin
      rn_instr item;
      case (order[slot])
        "B": item = branch(mispredict ? UOP_BEQ : UOP_BNE, 1, 2, mispredict);
        "X": begin
          item = op_imm(UOP_ADD, 10, source, 32'd1);
          erring = members.size();
        end
        "Q": begin
          item = op_imm(clean_count == 0 ? UOP_ADD : UOP_XOR, 11 + clean_count, 2 + clean_count,
                        32'(3 + clean_count));
          clean_count++;
        end
        default: item = op(UOP_ADD, 13 + slot % 3, 11, 12);
      endcase
      if (wrong_path) void'(shadow(item));
      if (order[slot] == "B" && mispredict) wrong_path = 1'b1;
      members.push_back(item);
    end
    group_end();
    if (mispredict) wait_branches();
    else members.push_back(op_imm(UOP_SUB, 15, 13, 32'd1));
    group_end();
    if (flipped) begin
      rn_flip flip = flip_on(members[erring], 1, single_mask());
      flip.restore_check = !members[erring].shadow;
    end
    return erring;
  endfunction

  // A load replayed once by forwarding, whose register is flipped before
  // its consumer reads it from the register file
  function void replayed_load_case(bit flipped, ref rn_instr load, ref rn_instr consumer);
    wait_idle();
    group_end();
    load = op_imm(UOP_LD, 6, 1, 32'd24);
    load.outcome = OUTCOME_REPLAY;
    replay_once.push_back(load);
    group_end();
    wait_cycles(30);
    consumer = op(UOP_ADD, 10, 6, 2);
    void'(op_imm(UOP_ADD, 11, 10, 32'd9));
    group_end();
    if (flipped) void'(flip_on(consumer, 1, single_mask()));
  endfunction

  // A register written on the wrong path and read there by many consumers
  // from the register file, flipped, then freed by the kill and given at
  // once to a correct-path producer
  function void wrong_path_case(int chain, ref rn_instr producer, ref rn_instr reuse,
                                ref rn_instr reader);
    rn_instr wrong;
    rn_instr first_reader;
    wait_idle();
    group_end();
    void'(op_imm(UOP_ADD, 12, 1, 32'd1));
    for (int i = 1; i < chain; i++) void'(op_imm(UOP_ADD, 12, 12, 32'd1));
    void'(branch(UOP_BEQ, 12, 0, 1'b1));
    group_end();
    wrong = shadow(op_imm(UOP_ADD, 20, 1, 32'd77));
    void'(shadow(add(rn_instr::marker(ITEM_GROUP_END))));
    void'(shadow(add(rn_instr::marker(ITEM_WAIT_CYCLES, 6))));
    for (int i = 0; i < 10; i++) begin
      rn_instr item = shadow(op(UOP_XOR, 21 + i % 8, 20, 2));
      if (i == 0) first_reader = item;
    end
    wait_branches();
    reuse = op_imm(UOP_ADD, 20, 2, 32'd5);
    group_end();
    wait_cycles(12);
    reader = op(UOP_ADD, 22, 20, 1);
    group_end();
    producer = wrong;
    begin
      rn_flip flip = flip_on(first_reader, 1, single_mask());
      flip.restore_check = 1'b0;
    end
  endfunction

  virtual task body();
    rn_instr clean[$];
    rn_instr dirty[$];
    string what[$];
    bit must[$];
    int exact[$];
    rn_instr first;
    rn_instr second;
    rn_instr members[$];
    rn_instr members_clean[$];
    int same_cycle_siblings = 0;
    int branch_siblings = 0;
    int reused = 0;
    int split_readers = 0;
    int replays = 0;

    // Port kinds
    fresh_values();
    for (int kind = 0; kind <= 8; kind++) begin
      clean.push_back(port_case(kind, 1'b0));
      dirty.push_back(port_case(kind, 1'b1));
      what.push_back($sformatf("port case %0d (%s)", kind, dirty[$].uop.name()));
      must.push_back(1'b1);
      exact.push_back(DELAY_BOUND);
    end
    settle();

    // Divides
    for (int kind = 0; kind < 3; kind++) begin
      int bit_index = $urandom_range(62);
      set_register(7, xdata_t'(1) << bit_index);
      wait_idle();
      clean.push_back(divide_case(kind, bit_index, 1'b0));
      dirty.push_back(divide_case(kind, bit_index, 1'b1));
      what.push_back($sformatf("divide case %0d", kind));
      must.push_back(1'b1);
      exact.push_back(DELAY_BOUND);
      settle();
    end

    // Two readers in different partitions
    fresh_values();
    for (int mdu = 0; mdu < 2; mdu++)
    for (int chain = 1; chain <= 4; chain++) begin
      two_readers_case(mdu, chain, 1'b0, first, second);
      clean.push_back(first);
      clean.push_back(second);
      two_readers_case(mdu, chain, 1'b1, first, second);
      dirty.push_back(first);
      dirty.push_back(second);
      what.push_back($sformatf("two readers, first on %s, chain %0d: first", mdu ? "MDU" : "ALU", chain));
      what.push_back($sformatf("two readers, first on %s, chain %0d: second", mdu ? "MDU" : "ALU", chain));
      must.push_back(1'b1);
      must.push_back(1'b0);
      exact.push_back(DELAY_BOUND);
      exact.push_back(-1);
      settle();
      if (first.first().complete_channel != second.first().complete_channel) split_readers++;
    end
    require(split_readers > 0, "two readers of one flipped register in different partitions");
    // A second reader that finds the word already scrubbed may still wait
    // behind the first one's corrected issue in its partition.
    foreach (clean[i]) void'(delay_of(clean[i], dirty[i], what[i], DELAY_BOUND, must[i], exact[i]));
    clean.delete();
    dirty.delete();

    // Epoch siblings. A member selected with the erring op in the clean
    // run must be squashed and reissued in the other.
    for (int round = 0; round < 5 * $size(SIBLING_ORDERS); round++) begin
      string order = SIBLING_ORDERS[round%$size(SIBLING_ORDERS)];
      bit mispredict = order.len() == 4;
      int source = 5 + round / $size(SIBLING_ORDERS);
      int erring;
      rn_uop x;
      fresh_values();
      erring = sibling_case(order, source, mispredict, 1'b0, members_clean);
      void'(sibling_case(order, source, mispredict, 1'b1, members));
      settle();
      x = members_clean[erring].first();
      foreach (members[i]) begin
        rn_uop q = members_clean[i].first();
        bit sibling = i != erring && q != null && x != null && q.completed && x.completed
            && q.complete_cycle == x.complete_cycle && q.complete_channel != x.complete_channel;
        string what = $sformatf("sibling order %s x%0d member %0d (%s)%s", order, source, i,
                                members[i].uop.name(), sibling ? " selected with the erring op" : "");
        if (members[i].shadow) continue;
        void'(delay_of(members_clean[i], members[i], what, DELAY_BOUND, i == erring || sibling,
                       i == erring ? DELAY_BOUND : -1));
        if (sibling) same_cycle_siblings++;
        if (sibling && q.fields.br_owner) branch_siblings++;
      end
    end
    require(same_cycle_siblings > 0, "a clean sibling selected with the erring ALU op");
    require(branch_siblings > 0, "a branch selected with the erring ALU op");

    // Replayed load
    for (int round = 0; round < 3; round++) begin
      rn_instr load_clean, load_dirty, consumer_clean, consumer_dirty;
      fresh_values();
      replayed_load_case(1'b0, load_clean, consumer_clean);
      replayed_load_case(1'b1, load_dirty, consumer_dirty);
      settle();
      void'(delay_of(consumer_clean, consumer_dirty, "consumer of a replayed load", DELAY_BOUND,
                     1'b1, DELAY_BOUND));
      if (load_dirty.first() != null && load_dirty.first().lsu_requests == 2) replays++;
    end
    require(replays == 3, "a load replayed once by forwarding, then its register flipped");

    // Wrong-path readers and quick reuse
    for (int chain = 4; chain <= 12; chain++) begin
      rn_instr producer, reuse, reader;
      fresh_values();
      wrong_path_case(chain, producer, reuse, reader);
      settle();
      if (producer.first() != null && reuse.first() != null
          && reuse.first().fields.dest_tag == producer.first().fields.dest_tag) begin
        logic [WORD_W-1:0] word = env.backdoor.read_prf(reuse.first().fields.dest_tag);
        reused++;
        if (word[XLEN-1:0] !== reuse.first().result)
          book.error($sformatf(
                     "reused register %0d holds %h, expected %h from its new producer",
                     reuse.first().fields.dest_tag,
                     word[XLEN-1:0],
                     reuse.first().result
                     ));
      end
      void'(done(reader));
    end
    require(reused > 0, "a flipped wrong-path register reused at once after the kill");
    require_flips_done();
  endtask

  virtual function void final_check();
    env.figure("ecc_replay_delay_cycles", real'(worst_delay), "cycles");
  endfunction
endclass

// THREE REGISTERS IN ONE CYCLE
class rn_test_ecc_three_regs extends rn_test_ecc_base;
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

  function void three_case(bit flipped, ref rn_instr pair, ref rn_instr single, ref rn_instr sum);
    wait_idle();
    group_end();
    pair = op(UOP_ADD, 10, 5, 6);
    single = op(UOP_XOR, 11, 7, 1);
    sum = op(UOP_ADD, 12, 10, 11);
    group_end();
    if (flipped) begin
      void'(flip_on(pair, 1, single_mask()));
      void'(flip_on(pair, 2, single_mask()));
      void'(flip_on(single, 1, single_mask()));
    end
  endfunction

  virtual task body();
    int same_cycle = 0;
    for (int round = 0; round < 4; round++) begin
      rn_instr pair_clean, single_clean, sum_clean, pair_dirty, single_dirty, sum_dirty;
      // Loaded values pull neither op to the partition of their producer
      set_register(31, 64'h0000_0000_4000_0000 + 64'(64 * $urandom_range(4095)));
      for (int reg_index = 1; reg_index <= 7; reg_index++) begin
        rn_instr item = op_imm(UOP_LD, reg_index, 31, 32'(8 * reg_index));
        item.outcome = OUTCOME_HIT;
      end
      wait_idle();
      three_case(1'b0, pair_clean, single_clean, sum_clean);
      three_case(1'b1, pair_dirty, single_dirty, sum_dirty);
      settle();
      if (!done(pair_clean) || !done(single_clean)) break;
      if (pair_clean.first().complete_cycle == single_clean.first().complete_cycle) same_cycle++;
      void'(delay_of(pair_clean, pair_dirty, "op with two flipped sources", DELAY_BOUND, 1'b1,
                     DELAY_BOUND));
      void'(delay_of(single_clean, single_dirty, "op with one flipped source", DELAY_BOUND, 1'b1,
                     DELAY_BOUND));
      void'(delay_of(sum_clean, sum_dirty, "dependent of both", DELAY_BOUND, 1'b1, DELAY_BOUND));
    end
    require(same_cycle > 0, "the two ops selected in one cycle");
    require_flips_done();
  endtask

  virtual function void final_check();
    env.figure("ecc_three_regs_delay_cycles", real'(worst_delay), "cycles");
  endfunction
endclass

// DOUBLE-BIT ERRORS
class rn_test_ecc_double extends rn_test_ecc_base;
  int cases;
  int flushes_seen;

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    if (!knobs.randomize() with {
          retire_width == 8;
          rob_size == 256;
        })
      book.fatal("knobs do not randomize");
    knobs.allow_mcheck = 1'b1;
  endfunction

  // The erring micro-op completes once with the machine-check flag and
  // the ROB flushes when it reaches the head
  function void expect_mcheck(rn_instr item, int uop_index, string what, int flushes_before);
    rn_uop uop;
    cases++;
    if (item.uops.size() <= uop_index) begin
      book.error({what, ": never renamed"});
      return;
    end
    uop = item.uops[uop_index];
    if (!uop.completed || !uop.mcheck) begin
      book.error($sformatf("%s: completed %0d, machine check %0d, %s", what, uop.completed,
                           uop.mcheck, uop.describe()));
      return;
    end
    if (uop.op_class == CLASS_AGU && uop.lsu_requests != 0)
      book.error($sformatf("%s: %0d LSU requests", what, uop.lsu_requests));
    if (uop.is_std() && uop.std_count != 0)
      book.error($sformatf("%s: store data sent %0d times", what, uop.std_count));
    if (uop.fields.br_owner && uop.resolved) book.error({what, ": resolved a branch"});
    if (uop.retired) book.error({what, ": retired"});
    if (env.rob.mcheck_flushes <= flushes_before || !uop.flushed)
      book.error({what, ": no machine-check flush at the head of the ROB"});
  endfunction

  function rn_instr target(int kind);
    rn_instr item;
    case (kind)
      0: item = op(UOP_ADD, 10, 5, 1);
      1: item = op(UOP_MUL, 10, 1, 5);
      2: begin
        item = op_imm(UOP_LD, 10, 5, 32'd8);
        item.outcome = OUTCOME_HIT;
      end
      3: item = store(UOP_SD, 5, 1, 32'd0);
      4: item = store(UOP_SD, 1, 5, 32'd0);
      5: begin
        item = branch(UOP_BEQ, 5, 1, 1'b1);
      end
      default: item = op(UOP_DIVU, 10, 1, 5);
    endcase
    return item;
  endfunction

  virtual task body();
    int flushes_before;
    rn_instr item;

    // Double-bit flips on every port kind
    for (int kind = 0; kind <= 6; kind++) begin
      set_register(1, random_value());
      set_register(5, random_value());
      wait_idle();
      settle();
      flushes_before = env.rob.mcheck_flushes;
      item = target(kind);
      if (kind == 5) for (int i = 0; i < 4; i++) void'(shadow(op_imm(UOP_ADD, 11 + i, 1, 32'(i))));
      else begin
        void'(op_imm(UOP_ADD, 11, 10, 32'd1));
        void'(op_imm(UOP_ADD, 12, 11, 32'd1));
      end
      group_end();
      void'(flip_on(item, kind == 1 || kind == 6 ? 2 : 1, double_mask(), 0, kind == 4 ? 1 : 0));
      settle();
      expect_mcheck(item, kind == 4 ? 1 : 0, $sformatf("double-bit case %0d (%s)", kind, item.uop.name()),
                    flushes_before);
    end

    // A second flip of the same register after the first read found one
    // flipped bit, so that the reissue on the corrected path and the scrub
    // read both find two. In an idle cluster the first read is in RR four
    // cycles after dispatch, and a flip made in the hook of cycle c is seen
    // from c + 1.
    for (int round = 0; round < 12; round++) begin
      int kind = round % 6;
      logic [WORD_W-1:0] first_mask = single_mask();
      logic [WORD_W-1:0] second_mask;
      do second_mask = single_mask(); while (second_mask == first_mask);
      set_register(1, random_value());
      set_register(5, random_value());
      wait_idle();
      settle();
      flushes_before = env.rob.mcheck_flushes;
      item = target(kind);
      if (kind == 5) for (int i = 0; i < 4; i++) void'(shadow(op_imm(UOP_ADD, 11 + i, 1, 32'(i))));
      else void'(op_imm(UOP_ADD, 11, 10, 32'd1));
      group_end();
      double_flip_on(item, first_mask, second_mask, 4 + round / 6, kind == 1 ? 2 : 1,
                     kind == 4 ? 1 : 0);
      settle();
      expect_mcheck(item, kind == 4 ? 1 : 0,
                    $sformatf("second flip before the corrected read, %s, round %0d",
                              item.uop.name(), round), flushes_before);
      // Found on the corrected path, so at least five cycles after the
      // earliest plain completion
      begin
        rn_uop uop = item.uops.size() > (kind == 4 ? 1 : 0) ? item.uops[kind == 4 ? 1 : 0] : null;
        if (uop != null && uop.completed
            && uop.complete_cycle - uop.dispatch_cycle < env.rob.min_latency(uop) + DELAY_BOUND)
          book.error($sformatf("second flip %0d: machine check %0d cycles after dispatch, %s",
                               round, uop.complete_cycle - uop.dispatch_cycle,
                               "before the corrected issue"));
      end
    end

    // A load with a double-bit base or a payload parity error, with
    // dependents in flight. More rounds than tracker slots, then a burst
    // of loads that would hang on a leaked slot.
    for (int round = 0; round < 2 * NUM_LD_TRACK + 2; round++) begin
      rn_instr blocker;
      set_register(1, 64'h0000_0000_4000_0000);
      set_register(5, 64'h0000_0000_4000_1000);
      wait_idle();
      settle();
      flushes_before = env.rob.mcheck_flushes;
      if (round % 2 == 0) begin
        item = op_imm(UOP_LD, 10, 5, 32'd8);
        item.outcome = OUTCOME_HIT;
        void'(flip_on(item, 1, double_mask()));
      end else begin
        blocker = op_imm(UOP_LD, 6, 1, 32'd0);
        blocker.outcome = OUTCOME_MISS;
        blocker.fill_latency = 30;
        item = op_imm(UOP_LD, 10, 6, 32'd8);
        item.outcome = OUTCOME_HIT;
        void'(payload_flip_on(blocker, 14, PART_AGU0, PART_AGU1));
      end
      void'(op_imm(UOP_ADD, 11, 10, 32'd1));
      begin
        rn_instr dependent = op_imm(UOP_LD, 12, 11, 32'd0);
        dependent.outcome = OUTCOME_HIT;
      end
      void'(op(UOP_ADD, 13, 12, 11));
      group_end();
      settle();
      expect_mcheck(item, 0, $sformatf("load round %0d (%s)", round, round % 2 ? "payload parity" : "double-bit base"),
                    flushes_before);
    end
    set_register(1, 64'h0000_0000_4000_0000);
    wait_idle();
    for (int i = 0; i < 4 * NUM_LD_TRACK; i++) begin
      rn_instr load = op_imm(UOP_LD, 10 + i % 8, 1, 32'(8 * i));
      load.outcome = OUTCOME_HIT;
      if (i % 2 == 1) group_end();
    end
    settle();
    require_flips_done();
  endtask

  virtual function void final_check();
    require(cases == 19 + 2 * NUM_LD_TRACK + 2, "every machine-check case checked");
  endfunction
endclass

// PAYLOAD PARITY
class rn_test_parity extends rn_test_ecc_base;
  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    if (!knobs.randomize() with {
          retire_width == 8;
          rob_size == 256;
        })
      book.fatal("knobs do not randomize");
    knobs.allow_mcheck = 1'b1;
  endfunction

  // Every target waits on a missing load while a bit of every entry of
  // its partitions flips, so only the target reads a bad entry
  virtual task body();
    int kinds_hit[5];
    for (int round = 0; round < 10; round++) begin
      int kind = round % 5;
      rn_instr blocker;
      rn_instr targets[$];
      set_register(1, 64'h0000_0000_5000_0000);
      set_register(2, random_value());
      wait_idle();
      settle();
      blocker = op_imm(UOP_LD, 5, 1, 32'd0);
      blocker.outcome = OUTCOME_MISS;
      blocker.fill_latency = 30;
      group_end();
      case (kind)
        0: for (int i = 0; i < NUM_ALU; i++) targets.push_back(op_imm(UOP_ADD, 10 + i, 5, 32'(i)));
        1: targets.push_back(op(UOP_MUL, 10, 5, 2));
        2: begin
          targets.push_back(op_imm(UOP_LD, 10, 5, 32'd0));
          targets.push_back(op_imm(UOP_LD, 11, 5, 32'd8));
          foreach (targets[i]) targets[i].outcome = OUTCOME_HIT;
        end
        // Store addresses are shared out over both AGU partitions
        3:
        for (int i = 0; i < 2 + round / 5; i++) targets.push_back(store(UOP_SD, 5, 2, 32'(8 * i)));
        default: targets.push_back(store(UOP_SD, 1, 5, 32'd16));
      endcase
      void'(op_imm(UOP_ADD, 20, 10, 32'd1));
      group_end();
      case (kind)
        0: void'(payload_flip_on(targets[0], 12, 0, NUM_ALU - 1));
        1: void'(payload_flip_on(targets[0], 12, PART_MDU, PART_MDU));
        2, 3: void'(payload_flip_on(targets[0], 12, PART_AGU0, PART_AGU1));
        default: void'(payload_flip_on(targets[0], 12, PART_STD, PART_STD));
      endcase
      settle();
      begin
        rn_uop first = targets[0].uops[kind==4?1 : 0];
        if (!first.completed || !first.mcheck)
          book.error($sformatf(
                     "parity kind %0d: %s completed %0d machine check %0d",
                     kind,
                     first.describe(),
                     first.completed,
                     first.mcheck
                     ));
        else kinds_hit[kind]++;
        if (kind == 4 && first.std_count != 0) book.error("store data sent after a parity error");
        foreach (targets[i])
        if (targets[i].first().mcheck && targets[i].first().op_class == CLASS_AGU
            && targets[i].first().lsu_requests != 0)
          book.error($sformatf("parity kind %0d: LSU request from a machine-check micro-op", kind));
        if (!first.flushed) book.error($sformatf("parity kind %0d: no machine-check flush", kind));
      end
    end
    foreach (kinds_hit[kind])
      require(kinds_hit[kind] > 0, $sformatf("parity on partition kind %0d", kind));
    require(mcheck_seen[CMP_STA0] > 0 && mcheck_seen[CMP_STA1] > 0,
            "parity on a store address in AGU0 and in AGU1");
    require_flips_done();
  endtask

  virtual function void final_check();
    string seen = "";
    for (int channel = 0; channel < NUM_CMP; channel++)
    seen = {seen, $sformatf(" %s:%0d", rn_rob::channel_name(channel), mcheck_seen[channel])};
    $display("RN_INFO machine-check completions by channel%s", seen);
  endfunction
endclass

// APB REGISTERS
class rn_test_apb_regs extends rn_test_ecc_base;
  localparam logic [APB_ADDR_W-1:0] ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] CNT_CORR = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] CNT_UNCORR = 12'h010;
  localparam logic [APB_ADDR_W-1:0] CNT_PARITY = 12'h014;
  localparam logic [APB_ADDR_W-1:0] LOG_CLEAR = 12'h018;
  localparam logic [APB_ADDR_W-1:0] LOG_INFO = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] LOG_DATA = 12'h020;
  localparam logic [APB_ADDR_W-1:0] CNT_FP_CORR = 12'h024;
  localparam logic [APB_ADDR_W-1:0] CNT_FP_UNCORR = 12'h028;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h524E_0101;
  localparam logic [APB_ADDR_W-1:0] UNMAPPED[9] = '{
      12'h02C,
      12'h030,
      12'h100,
      12'h7FC,
      12'hFFC,
      12'h001,
      12'h002,
      12'h006,
      12'h00F
  };

  localparam int KIND_SINGLE = 1;
  localparam int KIND_DOUBLE = 2;
  localparam int KIND_PARITY = 3;
  localparam int KIND_SCRUB = 4;

  localparam int COUNT_MAX = 'hFFFF;
  localparam int PAST_MAX = 200;  // errors counted on top of a saturated counter
  localparam int ROUND_UOPS = 232;  // machine-check micro-ops behind one missed load
  localparam int STALE_SCRUB_CYCLES = 4 * NUM_PREGS;

  int corrected;
  int uncorrected;
  int parity;
  int scrub_logged;
  rn_apb_access timed_clear;
  int timed_clear_delay = -1;
  rn_instr timed_trigger;

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    if (!knobs.randomize() with {
          retire_width == 8;
          rob_size == 256;
        })
      book.fatal("knobs do not randomize");
    knobs.allow_mcheck = 1'b1;
    knobs.allow_irq = 1'b1;
  endfunction

  // Start an access at a fixed distance from a dispatch
  virtual function void cycle_hook(int cycle);
    rn_uop uop;
    super.cycle_hook(cycle);
    if (timed_clear == null || timed_trigger == null) return;
    uop = timed_trigger.first();
    if (uop != null && uop.dispatched && cycle == uop.dispatch_cycle + timed_clear_delay
        && env.apb_current == null)
      env.apb_start_now(timed_clear);
  endfunction

  function int port_of(rn_uop uop);
    case (uop.op_class)
      CLASS_ALU: return uop.complete_channel;
      CLASS_MDU: return PART_MDU;
      CLASS_STD: return PART_STD;
      CLASS_FP:  return PART_FP;
      default:
      return uop.is_load() ? PART_AGU0 + uop.complete_channel - CMP_LD0
                           : PART_AGU0 + uop.complete_channel - CMP_STA0;
    endcase
  endfunction

  task check_reset_values(string what);
    apb_expect(ID, ID_VALUE, what);
    apb_expect(CTRL, '0, what);
    apb_expect(STATUS, '0, what);
    apb_expect(CNT_CORR, '0, what);
    apb_expect(CNT_UNCORR, '0, what);
    apb_expect(CNT_PARITY, '0, what);
    apb_expect(LOG_CLEAR, '0, what);
    apb_expect(LOG_INFO, '0, what);
    apb_expect(LOG_DATA, '0, what);
    apb_expect(CNT_FP_CORR, '0, what);
    apb_expect(CNT_FP_UNCORR, '0, what);
    if (env.sample_irq) book.error({what, ": cls_irq high"});
  endtask

  task check_counters(string what);
    apb_expect(CNT_CORR, saturated(corrected), what);
    apb_expect(CNT_UNCORR, saturated(uncorrected), what);
    apb_expect(CNT_PARITY, saturated(parity), what);
    apb_expect(CNT_FP_CORR, '0, what);
    apb_expect(CNT_FP_UNCORR, '0, what);
  endtask

  static function logic [APB_DATA_W-1:0] saturated(int count);
    return count > COUNT_MAX ? COUNT_MAX : count;
  endfunction

  // The log must hold exactly the fields of the given micro-op's error
  task check_log(int kind, rn_uop uop, preg_t tag, logic [WORD_W-1:0] mask, string what);
    logic [APB_DATA_W-1:0] info;
    logic [APB_DATA_W-1:0] data;
    logic [7:0] syndrome;
    int entries;
    apb_read(LOG_INFO, info);
    apb_read(LOG_DATA, data);
    syndrome = data[15:8];
    if (info[31] !== 1'b1 || info[2:0] != kind[2:0]) begin
      book.error($sformatf("%s: LOG_INFO %h, expected valid and kind %0d", what, info, kind));
      return;
    end
    if (kind != KIND_SCRUB && uop == null) begin
      book.error({what, ": the erring micro-op was never renamed"});
      return;
    end
    if (kind == KIND_SCRUB) begin
      if (info[30:3] != '0)
        book.error($sformatf("%s: scrub LOG_INFO %h has port, entry or ROB index", what, info));
    end else begin
      entries = part_entries(port_of(uop));
      if (info[7:4] != port_of(uop))
        book.error($sformatf("%s: LOG_INFO port %0d, expected %0d", what, info[7:4], port_of(uop)));
      if (info[12:8] >= entries)
        book.error($sformatf(
                   "%s: LOG_INFO entry %0d, the partition has %0d", what, info[12:8], entries));
      if (info[23:16] != uop.fields.rob_idx)
        book.error($sformatf(
                   "%s: LOG_INFO ROB index %0d, expected %0d", what, info[23:16], uop.fields.rob_idx
                   ));
    end
    if (info[30:24] != '0 || info[15:13] != '0 || info[3])
      book.error($sformatf("%s: reserved bits set in LOG_INFO %h", what, info));
    if (data[31:17] != '0)
      book.error($sformatf("%s: reserved bits set in LOG_DATA %h", what, data));
    if (kind == KIND_PARITY) begin
      if (data != '0) book.error($sformatf("%s: LOG_DATA %h for a parity error", what, data));
      return;
    end
    if (data[7:0] != 8'(tag_idx(tag)) || data[16] != tag_is_fp(tag))
      book.error($sformatf("%s: LOG_DATA register %0d file %0d, expected %0d file %0d", what,
                           data[7:0], data[16], tag_idx(tag), tag_is_fp(tag)));
    // A flipped check bit gives its own syndrome bit, a data bit an odd
    // syndrome and two bits an even nonzero one
    if ($countones(mask) == 1 && mask[WORD_W-1:XLEN] != '0) begin
      if (syndrome != mask[WORD_W-1:XLEN])
        book.error(
            $sformatf(
            "%s: syndrome %h, expected %h for check bit flip", what, syndrome, mask[WORD_W-1:XLEN]
            ));
    end else if ($countones(mask) == 1) begin
      if ($countones(syndrome) % 2 != 1)
        book.error($sformatf("%s: syndrome %h of a single-bit error is not odd", what, syndrome));
    end else if (syndrome == '0 || $countones(syndrome) % 2 != 0) begin
      book.error($sformatf(
                 "%s: syndrome %h of a double-bit error is not even and nonzero", what, syndrome));
    end
  endtask

  // One error and its consumer, run to idle
  task error_case(int kind, int port_kind, ref rn_uop uop, ref preg_t tag,
                  ref logic [WORD_W-1:0] mask);
    rn_instr item;
    rn_instr blocker;
    rn_flip  flip;
    set_register(1, 64'h0000_0000_6000_0000);
    set_register(5, random_value());
    wait_idle();
    settle();
    if (kind == KIND_PARITY) begin
      blocker = op_imm(UOP_LD, 5, 1, 32'd0);
      blocker.outcome = OUTCOME_MISS;
      blocker.fill_latency = 24;
      group_end();
    end
    case (port_kind)
      0: item = op(UOP_ADD, 10, 5, 1);
      1: item = op(UOP_MUL, 10, 5, 1);
      default: begin
        item = op_imm(UOP_LD, 10, 5, 32'd0);
        item.outcome = OUTCOME_HIT;
      end
    endcase
    group_end();
    mask = kind == KIND_SINGLE ? single_mask() : double_mask();
    if (kind == KIND_PARITY) begin
      case (port_kind)
        0: void'(payload_flip_on(item, 12, 0, NUM_ALU - 1));
        1: void'(payload_flip_on(item, 12, PART_MDU, PART_MDU));
        default: void'(payload_flip_on(item, 12, PART_AGU0, PART_AGU1));
      endcase
    end else begin
      flip = flip_on(item, 1, mask);
    end
    settle();
    uop = item.first();
    tag = flip != null ? flip.tag : '0;
    if (uop == null || !uop.completed) book.error("the erring micro-op did not complete");
    case (kind)
      KIND_SINGLE: corrected++;
      KIND_DOUBLE: uncorrected++;
      default: parity++;
    endcase
  endtask

  task irq_check(bit expected, string what);
    repeat (2) env.step();
    if (env.sample_irq !== expected)
      book.error($sformatf("%s: cls_irq %0d, expected %0d", what, env.sample_irq, expected));
  endtask

  task reset_with_access(int hold_cycles, bit asynchronous, rn_apb_access access);
    if (asynchronous) begin
      @(negedge env.vif.clk);
      env.vif.rst_n = 1'b0;
    end else begin
      env.vif.rst_n <= 1'b0;
    end
    flips.delete();
    payload_flips.delete();
    repeat (hold_cycles) env.step();
    env.apb_start_now(access);
    env.vif.rst_n <= 1'b1;
    for (int i = 0; i < APB_LIMIT && !access.done; i++) env.step();
    if (!access.done) book.error("the access in the first cycle after reset never completed");
  endtask

  // Random traffic with single-bit flips on registers not flipped before
  // The first flip also gets a reader of its own on the correct path, so
  // that at least one error is counted
  task error_traffic(int cycles);
    bit flipped[NUM_PREGS];
    bit read = 1'b0;
    random_traffic(600);
    for (int i = 0; i < cycles && !env.stopped(); i++) begin
      env.step();
      if (i % 23 == 5) begin
        int arch = $urandom_range(31, 1);
        preg_t tag = env.rename.map[arch];
        rn_uop producer = env.rename.producer[arch];
        if (!flipped[tag] && producer_written(producer, env.cycle)) begin
          flipped[tag] = 1'b1;
          env.backdoor.flip_prf_bits(tag, single_mask());
          if (!read && (producer == null || producer.retired)) begin
            void'(add(rn_instr::marker(ITEM_WAIT_BRANCHES)));
            void'(op(UOP_XOR, 0, arch, 0));
            read = 1'b1;
          end
        end
      end
    end
  endtask

  virtual task run();
    rn_apb_access first_access = new();
    logic [APB_DATA_W-1:0] data;
    rn_uop uop;
    preg_t tag;
    logic [WORD_W-1:0] mask;

    // An access in the first cycle after the first reset ends
    #1 env.vif.rst_n = 1'b0;
    first_access.addr = ID;
    reset_with_access($urandom_range(8, 3), 1'b0, first_access);
    if (first_access.rdata !== ID_VALUE || first_access.slverr)
      book.error($sformatf("first access after reset reads %h", first_access.rdata));
    check_reset_values("after reset");

    // Writable and read-only registers
    apb_write(CTRL, '1);
    // The reserve field reads zero with one thread
    apb_expect(CTRL, NUM_THREADS > 1 ? 32'h1F0F : 32'hF, "CTRL after writing ones");
    apb_write(CTRL, 32'h5);
    apb_expect(CTRL, 32'h5, "CTRL");
    apb_write(CTRL, 32'hA);
    apb_expect(CTRL, 32'hA, "CTRL");
    apb_write(CTRL, '0);
    apb_write(ID, '0);
    apb_write(LOG_INFO, '1);
    apb_write(LOG_DATA, '1);
    apb_write(STATUS, '1);
    check_reset_values("after writes to read-only and clear bits");

    // Unmapped and unaligned addresses
    foreach (UNMAPPED[i]) begin
      apb_read(UNMAPPED[i], data, 1'b1);
      apb_write(UNMAPPED[i], '1, 1'b1);
    end
    check_reset_values("after unmapped accesses");

    // Correctable error on each port kind, log and interrupt
    for (int port_kind = 0; port_kind < 3; port_kind++) begin
      error_case(KIND_SINGLE, port_kind, uop, tag, mask);
      apb_expect(STATUS, 32'h101, "STATUS after a corrected error");
      check_counters("after a corrected error");
      check_log(KIND_SINGLE, uop, tag, mask, $sformatf("corrected error on port kind %0d", port_kind
                ));
      irq_check(1'b0, "corrected error with the interrupt disabled");
      apb_write(CTRL, 32'h1);
      irq_check(1'b1, "corrected error with its interrupt enabled");
      apb_write(CTRL, 32'hE);
      irq_check(1'b0, "corrected error with other interrupts enabled");
      apb_write(CTRL, 32'h1);
      apb_write(STATUS, 32'h1);
      irq_check(1'b0, "ECC_SINGLE cleared");
      apb_expect(STATUS, 32'h100, "STATUS after clearing ECC_SINGLE");
      if (port_kind == 0) apb_write(LOG_CLEAR, 32'h1);
      else apb_write(STATUS, 32'h100);
      apb_expect(STATUS, 32'h0, "STATUS after clearing the log");
      apb_expect(LOG_INFO, 32'h0, "LOG_INFO after clearing the log");
      apb_expect(LOG_DATA, 32'h0, "LOG_DATA after clearing the log");
      apb_write(CTRL, 32'h0);
    end

    // The log keeps the first error
    begin
      rn_uop first_uop;
      preg_t first_tag;
      logic [WORD_W-1:0] first_mask;
      error_case(KIND_SINGLE, 1, first_uop, first_tag, first_mask);
      error_case(KIND_SINGLE, 0, uop, tag, mask);
      check_log(KIND_SINGLE, first_uop, first_tag, first_mask, "log after two errors");
      check_counters("after two corrected errors");
      apb_write(LOG_CLEAR, 32'h1);
      apb_write(STATUS, 32'h1);
    end

    // Uncorrectable error
    for (int port_kind = 0; port_kind < 3; port_kind++) begin
      error_case(KIND_DOUBLE, port_kind, uop, tag, mask);
      if (uop == null || !uop.mcheck) book.error("double-bit error without machine check");
      apb_expect(STATUS, 32'h102, "STATUS after an uncorrectable error");
      check_counters("after an uncorrectable error");
      check_log(KIND_DOUBLE, uop, tag, mask, $sformatf(
                "uncorrectable error on port kind %0d", port_kind));
      apb_write(CTRL, 32'h2);
      irq_check(1'b1, "uncorrectable error with its interrupt enabled");
      apb_write(STATUS, 32'h102);
      irq_check(1'b0, "ECC_DOUBLE cleared");
      apb_write(CTRL, 32'h0);
      // The register keeps its two flipped bits until it is written again
      set_register(5, random_value());
      wait_idle();
      settle();
    end

    // Payload parity
    for (int port_kind = 0; port_kind < 3; port_kind++) begin
      error_case(KIND_PARITY, port_kind, uop, tag, mask);
      if (uop == null || !uop.mcheck) book.error("parity error without machine check");
      apb_expect(STATUS, 32'h104, "STATUS after a parity error");
      check_counters("after a parity error");
      check_log(KIND_PARITY, uop, tag, mask, $sformatf("parity error on port kind %0d", port_kind));
      apb_write(CTRL, 32'h4);
      irq_check(1'b1, "parity error with its interrupt enabled");
      apb_write(STATUS, 32'h104);
      irq_check(1'b0, "PARITY cleared");
      apb_write(CTRL, 32'h0);
    end

    // Uncorrectable scrub read. The operand read is counted as corrected,
    // the scrub read and the reissued read as uncorrectable. The log is
    // cleared at a swept distance from dispatch so that the scrub event
    // can be the first one after the clear.
    for (int delay = 3; delay <= 10; delay++) begin
      rn_instr item;
      logic [WORD_W-1:0] second;
      logic [APB_DATA_W-1:0] status;
      logic [APB_DATA_W-1:0] info;
      set_register(5, random_value());
      wait_idle();
      settle();
      item = op(UOP_ADD, 10, 5, 1);
      group_end();
      mask = single_mask();
      do second = single_mask(); while (second == mask);
      double_flip_on(item, mask, second, 5);
      mask |= second;
      timed_clear = new();
      timed_clear.write = 1'b1;
      timed_clear.addr = LOG_CLEAR;
      timed_clear.wdata = 32'h1;
      timed_clear_delay = delay;
      timed_trigger = item;
      settle();
      timed_trigger = null;
      if (!timed_clear.done) book.error("the timed log clear was not made");
      corrected++;
      uncorrected += 2;
      if (!item.first().mcheck)
        book.error("a register with a failed scrub read without machine check");
      apb_read(STATUS, status);
      if (status[3:0] != 4'b1011)
        book.error($sformatf("STATUS %h after a failed scrub read, expected kinds 1011", status));
      check_counters("after a failed scrub read");
      apb_read(LOG_INFO, info);
      if (info[2:0] == KIND_SCRUB) begin
        scrub_logged++;
        check_log(KIND_SCRUB, null, flips[$].tag, mask, "scrub read");
        apb_write(CTRL, 32'h8);
        irq_check(1'b1, "failed scrub read with its interrupt enabled");
        apb_write(STATUS, 32'h8);
        irq_check(1'b0, "SCRUB_DOUBLE cleared");
        apb_write(CTRL, 32'h0);
      end
      apb_write(STATUS, 32'h10F);
      apb_expect(STATUS, 32'h0, "STATUS after clearing every bit");
      set_register(5, random_value());
      wait_idle();
      settle();
    end
    require(scrub_logged > 0, "a failed scrub read in the log");

    saturate_counters();

    // Writes clear the counters
    apb_write(CNT_CORR, 32'h1234);
    apb_write(CNT_UNCORR, 32'h0);
    apb_write(CNT_PARITY, '1);
    corrected = 0;
    uncorrected = 0;
    parity = 0;
    check_counters("after writes to the counters");

    // Reset alone, then in mid-traffic with errors, each followed by an
    // access in the first cycle after it ends
    apb_write(CTRL, 32'hF);
    for (int round = 0; round < 3; round++) begin
      rn_apb_access access = new();
      if (round > 0) error_traffic($urandom_range(400, 150));
      if (round == 2) begin
        apb_read(CNT_CORR, data);
        require(data != '0, "corrected errors counted before a reset in mid-traffic");
      end
      access.addr = round == 1 ? CTRL : STATUS;
      reset_with_access($urandom_range(5, 1), round != 1, access);
      if (access.rdata !== '0 || access.slverr)
        book.error($sformatf("reset round %0d: first access reads %h", round, access.rdata));
      check_reset_values($sformatf("reset round %0d", round));
      apb_write(CTRL, 32'hF);
    end
    apb_write(CTRL, 32'h0);

    // Counting goes on from zero after the reset
    corrected = 0;
    uncorrected = 0;
    parity = 0;
    error_case(KIND_SINGLE, 0, uop, tag, mask);
    check_counters("first error after the resets");
    env.run_until_idle();
    require_flips_done();
    final_check();
  endtask

  // COUNTER SATURATION
  // A counter is driven past 0xFFFF by errors whose number is known exactly,
  // and must then read 0xFFFF however many more come. This takes 35,000 to
  // 110,000 cycles a counter, so each run saturates one of them, chosen by
  // its seed, and the three rows of the test list cover all three.
  task saturate_counters();
    int seed = 1;
    int start = env.cycle;
    string name;
    void'($value$plusargs("SEED=%d", seed));
    apb_write(CNT_CORR, '0);
    apb_write(CNT_UNCORR, '0);
    apb_write(CNT_PARITY, '0);
    corrected = 0;
    uncorrected = 0;
    parity = 0;
    case (seed % 3)
      0: begin
        saturate_uncorrected();
        require(uncorrected > COUNT_MAX, "CNT_UNCORR driven past 0xFFFF");
        name = "CNT_UNCORR";
      end
      1: begin
        saturate_parity();
        require(parity > COUNT_MAX, "CNT_PARITY driven past 0xFFFF");
        name = "CNT_PARITY";
      end
      default: begin
        saturate_corrected();
        require(corrected > COUNT_MAX, "CNT_CORR driven past 0xFFFF");
        name = "CNT_CORR";
      end
    endcase
    $display("RN_INFO %s saturated in %0d cycles", name, env.cycle - start);
    check_counters("after saturation");
    saturated_timing(seed % 3 == 0 ? KIND_DOUBLE : (seed % 3 == 1 ? KIND_PARITY : KIND_SINGLE),
                     name);
    apb_write(STATUS, 32'h10F);
  endtask

  // One more error of the saturated kind, with the counter read in the
  // cycle before the error shows and in the cycle it shows
  task saturated_timing(int kind, string name);
    logic [APB_ADDR_W-1:0] counter = kind == KIND_SINGLE ? CNT_CORR
                                   : (kind == KIND_DOUBLE ? CNT_UNCORR : CNT_PARITY);
    for (int offset = 4; offset <= 5; offset++) begin
      rn_uop uop;
      rn_flip flip;
      timed_branch_error(kind, '{counter}, '{offset}, uop, flip);
      case (kind)
        KIND_SINGLE: corrected++;
        KIND_DOUBLE: uncorrected++;
        default: parity++;
      endcase
      if (uop == null || !uop.completed || uop.mcheck != (kind != KIND_SINGLE))
        book.error($sformatf("%s timing at saturation: the erring branch did not complete as expected",
                             name));
      if (anchor_reads.size() != 1 || !anchor_reads[0].done
          || anchor_reads[0].done_cycle != anchor_cycle + offset)
        book.error($sformatf("%s timing at saturation: the read at S + %0d was not made", name,
                             offset));
      else if (anchor_reads[0].rdata != COUNT_MAX)
        book.error($sformatf("%s reads %h in the cycle %s the error shows, expected ffff", name,
                             anchor_reads[0].rdata, offset == 4 ? "before" : "in which"));
    end
  endtask

  task settle_or_stop();
    settle();
    if (env.stopped()) book.fatal("saturation stopped");
  endtask

  // A missed load at the head of the ROB holds back the machine-check flush
  // until every reader has completed, so each is counted exactly once
  function rn_instr head_load(int rd, int base, int latency);
    rn_instr item = op_imm(UOP_LD, rd, base, 32'd0);
    item.outcome = OUTCOME_MISS;
    item.fill_latency = latency;
    return item;
  endfunction

  function void count_mcheck(rn_instr items[$], int uop_index, ref int count, input string what);
    foreach (items[i])
    foreach (items[i].uops[j]) begin
      rn_uop uop = items[i].uops[j];
      if (uop_index >= 0 && j != uop_index) continue;
      if (!uop.completed || !uop.mcheck) begin
        book.error($sformatf(
                   "%s: %s completed %0d machine check %0d",
                   what,
                   uop.describe(),
                   uop.completed,
                   uop.mcheck
                   ));
        return;
      end
      count++;
    end
  endfunction

  // Readers of one register with a double-bit flip on every port kind
  task saturate_uncorrected();
    int loads = NUM_PREGS / 4;
    set_register(1, random_value());
    set_register(2, 64'h0000_0000_6100_0000);
    wait_idle();
    settle_or_stop();
    env.backdoor.flip_prf_bits(env.rename.map[1], double_mask());
    while (uncorrected <= COUNT_MAX + PAST_MAX && !env.stopped()) begin
      rn_instr readers[$];
      int uops = 0;
      void'(head_load(3, 2, 30 + ROUND_UOPS / 3));
      while (uops < ROUND_UOPS) begin
        rn_instr item;
        case (uops % 5)
          0, 1: item = op_imm(UOP_XOR, 0, 1, 32'(uops));
          2: item = op(UOP_MUL, 0, 1, 2);
          // Loads keep a destination, so their number stays within the free registers
          3: begin
            if (loads > 0) begin
              item = op_imm(UOP_LD, 4 + uops % 28, 1, 32'(8 * uops));
              item.outcome = OUTCOME_HIT;
              loads--;
            end else item = op_imm(UOP_AND, 0, 1, 32'(uops));
          end
          default: item = store(UOP_SD, 1, 1, 32'(8 * uops));
        endcase
        uops += uop_is_store(item.uop) ? 2 : 1;
        readers.push_back(item);
      end
      loads = NUM_PREGS / 4;
      settle_or_stop();
      count_mcheck(readers, -1, uncorrected, "reader of a double-bit register");
      apb_expect(CNT_UNCORR, saturated(uncorrected), "CNT_UNCORR on the way to saturation");
    end
    set_register(1, 64'h0000_0000_6000_0000);
    wait_idle();
    settle_or_stop();
  endtask

  // Every partition filled with micro-ops that wait on a missed load while
  // a bit of every payload entry flips. A load after them shows, once it is
  // selected, that they are all written. The fill latencies follow what the
  // earlier rounds needed, so that a round takes little more than its work.
  task saturate_parity();
    int alu_count = NUM_ALU * (ALU_ENTRIES - 2);
    int load_count = AGU_ENTRIES - 4;
    int store_count = STD_ENTRIES - 1;
    int uops = 3 + alu_count + MDU_ENTRIES - 1 + load_count + 2 * store_count;
    int blocker_latency = 20 + uops / 4;
    int drain = ALU_ENTRIES + MDU_ENTRIES + 16;
    int rounds = 0;
    int missed_rounds = 0;
    while (parity <= COUNT_MAX + PAST_MAX && !env.stopped()) begin
      rn_instr head, blocker, marker;
      rn_instr targets[$];
      rn_instr stores[$];
      int flip_cycle = -1;
      int fill_cycle = -1;
      int last_done = -1;
      head = head_load(2, 1, blocker_latency + drain + 12);
      blocker = head_load(3, 1, blocker_latency);
      group_end();
      for (int i = 0; i < alu_count; i++) targets.push_back(op_imm(UOP_ADD, 0, 3, 32'(i)));
      for (int i = 0; i < MDU_ENTRIES - 1; i++) targets.push_back(op(UOP_MUL, 0, 3, 3));
      for (int i = 0; i < load_count; i++) begin
        rn_instr item = op_imm(UOP_LD, 5 + i % 27, 3, 32'(8 * i));
        item.outcome = OUTCOME_HIT;
        targets.push_back(item);
      end
      for (int i = 0; i < store_count; i++) stores.push_back(store(UOP_SD, 1, 3, 32'(8 * i)));
      group_end();
      marker = op_imm(UOP_LD, 4, 1, 32'd64);
      marker.outcome = OUTCOME_HIT;
      group_end();

      // Flip once the marker is selected, the store addresses are done and
      // both missed loads have left their partitions, while the fill of the
      // blocking load is still at least three cycles away
      while (flip_cycle < 0 && fill_cycle < 0 && !env.stopped()) begin
        bit ready = marker.first() != null && marker.first().lsu_requests > 0 && missed(
            head
        ) && missed(
            blocker
        );
        foreach (stores[i]) ready &= stores[i].first() != null && stores[i].first().completed;
        foreach (env.lsu.fills[i])
        if (env.lsu.fills[i].uop == blocker.first() && blocker.first() != null) begin
          if (env.lsu.fills[i].ready_cycle < env.cycle + 3)
            fill_cycle = env.lsu.fills[i].ready_cycle;
          else if (ready) begin
            for (int part = 0; part < NUM_PARTS; part++)
            env.backdoor.flip_payload_bit(part, $urandom_range(PAYLOAD_W - 1));
            flip_cycle = env.cycle;
            fill_cycle = env.lsu.fills[i].ready_cycle;
          end
        end
        if (blocker.first() != null && blocker.first().fill_taken_cycle >= 0 && fill_cycle < 0)
          fill_cycle = blocker.first().fill_taken_cycle;
        if (flip_cycle < 0 && fill_cycle < 0) env.step();
      end
      settle_or_stop();
      rounds++;

      // A round whose blocker filled too early has clean targets
      if (flip_cycle < 0) begin
        missed_rounds++;
        blocker_latency += 8;
        foreach (targets[i])
        if (targets[i].first() == null || !targets[i].first().completed || targets[i].first().mcheck)
          book.error("a target of a payload round without a flip did not complete cleanly");
        continue;
      end
      count_mcheck(targets, -1, parity, "target of a payload flip");
      count_mcheck(stores, 1, parity, "store data with a payload flip");
      apb_expect(CNT_PARITY, saturated(parity), "CNT_PARITY on the way to saturation");

      // Next latencies from this round
      foreach (targets[i])
      if (targets[i].first().complete_cycle > last_done)
        last_done = targets[i].first().complete_cycle;
      foreach (stores[i])
      if (stores[i].uops[1].complete_cycle > last_done)
        last_done = stores[i].uops[1].complete_cycle;
      if (last_done - fill_cycle > drain) drain = last_done - fill_cycle;
      if (fill_cycle - flip_cycle > 8) blocker_latency -= (fill_cycle - flip_cycle - 8 + 1) / 2;
    end
    $display("RN_INFO %0d payload rounds, %0d without a flip, blocking latency %0d, drain %0d",
             rounds, missed_rounds, blocker_latency, drain);
    require(missed_rounds * 10 <= rounds, "payload flips in nine rounds of ten");
  endtask

  function bit missed(rn_instr item);
    rn_uop uop = item.first();
    return uop != null && uop.lsu_owned && uop.last_lsu_request + 5 <= env.cycle;
  endfunction

  // Every architectural register written anew, then a single-bit flip in
  // each new word and one reader for every two of them. A register whose
  // scrub from an earlier life is not yet seen is left clean, because that
  // scrub could correct the new flip before its reader.
  task saturate_corrected();
    logic [WORD_W-1:0] clean[NUM_PREGS];
    int pending_until[NUM_PREGS];
    rn_instr writers[$];
    rn_instr readers[$];
    int found[$];
    int generation = 0;
    foreach (pending_until[i]) pending_until[i] = -1;
    for (int arch = 1; arch < 32; arch++) writers.push_back(op_imm(UOP_ADD, arch, 0, 32'(arch)));
    while (corrected <= COUNT_MAX + PAST_MAX && !env.stopped()) begin
      bit flipped[32];
      bit ready = 1'b0;
      while (!ready && !env.stopped()) begin
        ready = 1'b1;
        foreach (writers[i])
        ready &= writers[i].first() != null && writers[i].first().completed
            && writers[i].first().complete_cycle < env.cycle;
        if (!ready) begin
          env.step();
          watch_scrubs(clean, pending_until);
        end
      end
      foreach (writers[i]) begin
        rn_uop writer = writers[i].first();
        preg_t tag = writer.fields.dest_tag;
        logic [WORD_W-1:0] word = env.backdoor.read_prf(tag);
        flipped[writers[i].rd] = 1'b0;
        if (word[XLEN-1:0] !== writer.result)
          book.error($sformatf(
                     "register %0d holds %h, expected %h", tag, word[XLEN-1:0], writer.result));
        if (pending_until[tag] >= 0) continue;
        clean[tag] = word;
        pending_until[tag] = env.cycle + STALE_SCRUB_CYCLES;
        env.backdoor.flip_prf_bits(tag, single_mask());
        flipped[writers[i].rd] = 1'b1;
      end
      // Branches read them, because the two PC requests of a branch show
      // its corrected reissue. They also keep the errors within the rate of
      // the one scrub port, so that a scrub from an earlier life is seen.
      for (int arch = 1; arch < 32; arch += 2) begin
        int second = arch < 31 ? arch + 1 : 0;
        readers.push_back(branch(UOP_BNE, arch, second, 1'b0));
        found.push_back(int'(flipped[arch]) + int'(second != 0 && flipped[second]));
        corrected += found[$];
      end
      writers.delete();
      for (int arch = 1; arch < 32; arch++)
      writers.push_back(op_imm(UOP_ADD, arch, 0, 32'($urandom_range(4095))));
      if (++generation % 64 == 0) begin
        wait_idle();
        settle_or_stop();
        apb_expect(CNT_CORR, saturated(corrected), "CNT_CORR on the way to saturation");
        check_corrected(readers, found);
      end
    end
    $display(
        "RN_INFO %0d generations of flipped registers, %0d scrubs seen, %0d rewritten first, longest %0d cycles",
        generation, scrubs_seen, scrubs_unseen, scrub_worst);
    wait_idle();
    settle_or_stop();
    check_corrected(readers, found);
  endtask

  // A scrub is seen when the word is back to its value before the flip
  int scrubs_seen;
  int scrubs_unseen;
  int scrub_worst;

  function void watch_scrubs(ref logic [WORD_W-1:0] clean[NUM_PREGS],
                             ref int pending_until[NUM_PREGS]);
    foreach (pending_until[tag]) begin
      int latency = env.cycle - (pending_until[tag] - STALE_SCRUB_CYCLES);
      if (pending_until[tag] < 0) continue;
      if (env.backdoor.read_prf(preg_t'(tag)) === clean[tag]) begin
        scrubs_seen++;
        if (latency > scrub_worst) scrub_worst = latency;
      end else if (env.cycle > pending_until[tag]) begin
        scrubs_unseen++;
      end else continue;
      pending_until[tag] = -1;
    end
  endfunction

  // A branch reader that found a flipped word is selected again on the
  // corrected path, so it makes at least two PC requests and completes four
  // cycles after the last. A clean reader completes three cycles after its
  // last request, and it makes more than one when a read epoch it shared with
  // an erring ALU op was cancelled.
  function void check_corrected(ref rn_instr readers[$], ref int found[$]);
    foreach (readers[i]) begin
      rn_uop uop = readers[i].first();
      int requests = found[i] > 0 ? 2 : 1;
      int gap = found[i] > 0 ? 4 : 3;
      if (uop == null || !uop.completed || uop.mcheck) begin
        book.error("a reader of flipped registers did not complete cleanly");
        continue;
      end
      if (uop.pc_requests < requests || uop.complete_cycle != uop.last_pc_request + gap)
        book.error($sformatf(
                   "%s with %0d flipped sources: %0d PC requests, completes %0d cycles after the last, expected at least %0d and %0d",
                   uop.describe(),
                   found[i],
                   uop.pc_requests,
                   uop.complete_cycle - uop.last_pc_request,
                   requests,
                   gap
                   ));
    end
    readers.delete();
    found.delete();
  endfunction

  virtual function void final_check();
  endfunction
endclass

function automatic rn_test create_ecc_test(string name, rn_env env);
  case (name)
    "ecc_single": begin
      rn_test_ecc_single test = new(env);
      return test;
    end
    "ecc_three_regs": begin
      rn_test_ecc_three_regs test = new(env);
      return test;
    end
    "ecc_double": begin
      rn_test_ecc_double test = new(env);
      return test;
    end
    "parity": begin
      rn_test_parity test = new(env);
      return test;
    end
    "apb_regs": begin
      rn_test_apb_regs test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
