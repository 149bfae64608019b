// HELD-BACK READERS AND REMOVED CHECKS
// Readers of a flipped register that a cancel removes after their read, or,
// in ecc_held_back_after_revert, that the revert keeps from reading it
// before the scrub. The delay of a
// reader is taken against the clean run and must stay within the bound.
// Each case reports its worst delay as a figure, and the epoch cases also
// the delay against a run in which only the reader's register is clean,
// every other flip in place. CNT_CORR is read around each reader's check
// and compared with the count model.
class rn_test_ecc_held_back extends rn_test_scrub_base;
  typedef enum int {
    AT_EX,          // D selected in S + 1, in EX at the epoch cancel
    AT_RR,          // D selected in S + 2 behind one older op, in RR at the cancel
    AT_CONTENTION,  // two older ops take S + 1 and S + 2, so D reads after the revert
    AT_SECOND       // D's other source is a load hit broadcast after S + 2
  } position_e;

  localparam string POSITION_NAMES[4] = '{"ex", "rr", "contention", "second_source"};
  localparam string FILL_NAMES[3] = '{"fill_now", "fill_next", "fill_later"};
  localparam int REMOVED_BOUND = 2;  // a removed check's reissue, by the interface
  localparam int ROUNDS = 2;

  bit after_revert;  // the readers that read after the revert, apart from the removed checks
  int worst[string];
  int worst_own[string];  // against the run with only the reader's register clean
  int count_reads;

  // CNT_CORR reads placed from the dispatch of an item in the flipped run
  rn_instr read_anchor;
  int read_offsets[$];
  rn_apb_access read_accesses[$];
  int read_cycles[$];
  bit reads_placed;

  function new(rn_env env, bit after_revert);
    super.new(env);
    this.after_revert = after_revert;
    figure_name = "";
    for (int position = first_position(); position <= last_position(); position++)
      for (int found = 2; found <= 3; found++) must_reach(epoch_case(position_e'(position), found));
    if (!after_revert)
      for (int mdu = 0; mdu <= 1; mdu++)
        for (int rr = 0; rr <= 1; rr++)
          for (int fill = 0; fill <= 2; fill++) must_reach(miss_case(mdu, rr, fill));
  endfunction

  function position_e first_position();
    return after_revert ? AT_CONTENTION : AT_EX;
  endfunction

  function position_e last_position();
    return after_revert ? AT_SECOND : AT_RR;
  endfunction

  static function string epoch_case(position_e position, int found);
    case (position)
      AT_EX: return $sformatf("held-back reader in EX at the epoch cancel, %0d registers", found);
      AT_RR: return $sformatf("held-back reader in RR at the epoch cancel, %0d registers", found);
      AT_CONTENTION:
      return $sformatf("reader held by port contention past the revert, %0d registers", found);
      default:
      return $sformatf("reader held by a second source past the revert, %0d registers", found);
    endcase
  endfunction

  static function string miss_case(bit mdu, bit rr, int fill);
    return $sformatf("%s dependent of a missed load in %s at the cancel, %s %0d cycles after it",
                     mdu ? "multiply" : "ALU", rr ? "RR" : "EX", "fill notice", fill);
  endfunction

  static function string figure_of(string kind);
    return $sformatf("ecc_held_back_%s_delay_cycles", kind);
  endfunction

  function void keep_worst(string kind, int delay);
    if (!worst.exists(kind) || delay > worst[kind]) worst[kind] = delay;
  endfunction

  function void keep_worst_own(string kind, int delay);
    if (!worst_own.exists(kind) || delay > worst_own[kind]) worst_own[kind] = delay;
  endfunction

  // TIMED COUNTER READS
  function void reads_from(rn_instr anchor, int offsets[$]);
    read_anchor = anchor;
    read_offsets = offsets;
    read_accesses.delete();
    read_cycles.delete();
    reads_placed = 1'b0;
  endfunction

  virtual function void cycle_hook(int cycle);
    rn_uop uop;
    super.cycle_hook(cycle);
    uop = read_anchor != null ? read_anchor.first() : null;
    if (uop == null || reads_placed || !uop.dispatched) return;
    reads_placed = 1'b1;
    foreach (read_offsets[i]) begin
      read_cycles.push_back(uop.dispatch_cycle + read_offsets[i]);
      read_accesses.push_back(read_at(CNT_CORR, uop.dispatch_cycle + read_offsets[i]));
    end
  endfunction

  // Reads against the model, whose cycles count from the anchor's dispatch
  function void check_reads(string what);
    int origin;
    if (read_anchor == null || read_anchor.first() == null || !reads_placed) begin
      book.error({what, ": the timed CNT_CORR reads were not placed"});
      return;
    end
    origin = read_anchor.first().dispatch_cycle;
    foreach (read_accesses[i]) begin
      int expected = counts.seen_at(read_cycles[i] - origin);
      if (!read_accesses[i].done || read_accesses[i].done_cycle != read_cycles[i]) begin
        book.error($sformatf("%s: CNT_CORR read for cycle %0d not made in it", what,
                             read_cycles[i]));
        continue;
      end
      count_reads++;
      if (read_accesses[i].rdata != APB_DATA_W'(expected))
        book.error($sformatf("%s: CNT_CORR %0d in the dispatch cycle plus %0d, expected %0d (%s)",
                             what, read_accesses[i].rdata, read_cycles[i] - origin, expected,
                             counts.describe()));
    end
    read_anchor = null;
  endfunction

  function int scrub_write(rn_flip flip);
    return restored_at.exists(flip) ? restored_at[flip] : -1;
  endfunction

  // EPOCH CASES
  // X reads 5 and 6, Q is the clean sibling selected with it on another ALU
  // port, and M reads 7 when three registers are found. D reads the
  // register given by reader and waits on Q, except where its other source
  // is a load hit that X's select cycle sends. Under port contention Q, Z1,
  // Z2 and D follow P, and Z1 and Z2 wait on P alone, so they take S + 1 and
  // S + 2 and stay. The run is clean (0), has every flip but D's register
  // (1), or every flip (2).
  function void epoch_round(position_e position, int found, int reader, int run,
                            ref rn_instr items[string], ref rn_flip reader_flip);
    items.delete();
    reader_flip = null;
    wait_idle();
    group_end();
    if (position == AT_CONTENTION) begin
      items["p"] = op_imm(UOP_ADD, 17, 8, 32'd9);
      items["q"] = op_imm(UOP_XOR, 11, 17, 32'd3);
      items["z1"] = op_imm(UOP_ADD, 15, 17, 32'd5);
      items["z2"] = op_imm(UOP_ADD, 16, 17, 32'd6);
      items["d"] = op(UOP_ADD, 12, 11, reader);
      void'(op_imm(UOP_ADD, 13, 12, 32'd1));
      group_end();
      items["x"] = op(UOP_ADD, 10, 5, 6);
      if (found == 3) items["m"] = op(UOP_MUL, 14, 7, 8);
    end else begin
      items["x"] = op(UOP_ADD, 10, 5, 6);
      items["q"] = op_imm(UOP_XOR, 11, 8, 32'd3);
      if (found == 3) items["m"] = op(UOP_MUL, 14, 7, 8);
      if (position == AT_RR) items["z1"] = op_imm(UOP_ADD, 15, 11, 32'd5);
      if (position == AT_SECOND) begin
        items["v"] = op_imm(UOP_LD, 18, 31, 32'd256);
        items["v"].outcome = OUTCOME_HIT;
      end
      items["d"] = op(UOP_ADD, 12, position == AT_SECOND ? 18 : 11, reader);
      void'(op_imm(UOP_ADD, 13, 12, 32'd1));
    end
    group_end();
    if (run == 0) return;
    for (int register = 5; register < 5 + found; register++) begin
      rn_flip flip;
      if (run == 1 && register == reader) continue;
      if (register == 7) flip = flip_on(items["m"], 1, single_mask());
      else flip = flip_on(items["x"], register - 4, single_mask());
      if (register == reader) reader_flip = flip;
    end
  endfunction

  // Select cycles of the clean run, relative to X's dispatch
  function bit epoch_shape(position_e position, int found, rn_instr items[string],
                           output int select);
    rn_uop x = uop_of(items["x"]);
    rn_uop q = uop_of(items["q"]);
    rn_uop d = uop_of(items["d"]);
    int origin;
    select = -1;
    foreach (items[name]) if (!done(items[name])) return 1'b0;
    origin = x.dispatch_cycle;
    select = select_cycle(x) - origin;
    if (select_cycle(q) - origin != select || x.complete_channel == q.complete_channel) return 1'b0;
    if (found == 3 && select_cycle(uop_of(items["m"])) - origin != select) return 1'b0;
    case (position)
      AT_EX: return select_cycle(d) - origin == select + 1;
      AT_RR: begin
        rn_uop z1 = uop_of(items["z1"]);
        return select_cycle(z1) - origin == select + 1 && select_cycle(d) - origin == select + 2
            && z1.complete_channel == d.complete_channel;
      end
      AT_CONTENTION: begin
        rn_uop z1 = uop_of(items["z1"]);
        rn_uop z2 = uop_of(items["z2"]);
        return select_cycle(z1) - origin == select + 1 && select_cycle(z2) - origin == select + 2
            && select_cycle(d) - origin == select + 3 && z1.complete_channel == d.complete_channel
            && z2.complete_channel == d.complete_channel
            && q.complete_channel == d.complete_channel;
      end
      default: return select_cycle(d) - origin >= select + 3;
    endcase
  endfunction

  task run_epoch(position_e position, int found, int reader, int round);
    string what = $sformatf("%s, reader of register %0d, round %0d", epoch_case(position, found),
                            reader, round);
    string kind = $sformatf("%s_%s", POSITION_NAMES[position], found == 2 ? string'("two") : string'("three"));
    rn_instr clean[string];
    rn_instr base[string];
    rn_instr dirty[string];
    rn_flip unused;
    rn_flip reader_flip;
    int select;
    int base_origin;
    int dirty_origin;
    int execute;  // D's first execute cycle in the flipped run, from X's dispatch
    int delay;
    int own;
    int write;
    bit read_before;

    load_values(5, 8);
    epoch_round(position, found, reader, 0, clean, unused);
    settle();
    if (!epoch_shape(position, found, clean, select)) begin
      book.note({what, ": shape not reached"});
      return;
    end
    epoch_round(position, found, reader, 1, base, unused);
    settle();
    if (!done(base["d"])) return;
    base_origin = uop_of(base["x"]).dispatch_cycle;
    case (position)
      AT_EX: execute = select + 3;
      AT_RR: execute = select + 4;
      default: execute = select_cycle(uop_of(base["d"])) - base_origin + 2;
    endcase

    zero_count();
    epoch_round(position, found, reader, 2, dirty, reader_flip);
    reads_from(dirty["x"], round % 2 ? '{execute + 2, execute + 4} : '{execute + 1, execute + 3});
    settle();
    wait_timed_reads();
    if (!done(dirty["d"]) || reader_flip == null || !reader_flip.done) return;
    dirty_origin = uop_of(dirty["x"]).dispatch_cycle;
    write = scrub_write(reader_flip);
    if (write >= 0) write -= dirty_origin;
    read_before = rn_count_model::finds(execute - 1, write);

    // Count model
    counts.check(select + 2, 2, CHECK_LIVE, "X");
    if (found == 3) counts.check(select + 2, 1, CHECK_LIVE, "M");
    counts.check(execute, int'(read_before),
                 position inside {AT_EX, AT_RR} ? CHECK_REMOVED : CHECK_LIVE, "D");
    check_reads(what);
    corrected = counts.total();
    check_counters(what);

    // The bound holds against the clean run. A removed check's reissue is
    // at most two cycles later than the same reissue without D's own flip.
    note_reached(epoch_case(position, found));
    delay = delay_of(clean["d"], dirty["d"], {what, ", reader D"}, DELAY_BOUND);
    own = finish_cycle(dirty["d"]) - finish_cycle(base["d"]);
    if (position inside {AT_EX, AT_RR} && own > REMOVED_BOUND)
      book.error($sformatf("%s: D completes %0d cycles later than %s, more than %0d", what, own,
                           "with its own register clean", REMOVED_BOUND));

    // A removed check cancels no read epoch, so X and Q keep their timing
    if (position inside {AT_EX, AT_RR}) begin
      void'(delay_of(base["x"], dirty["x"], {what, ", erring op X"}, DELAY_BOUND, 1'b0, 0));
      void'(delay_of(base["q"], dirty["q"], {what, ", sibling Q"}, DELAY_BOUND, 1'b0, 0));
    end
    keep_worst(kind, delay);
    keep_worst_own(kind, own);
    book.note($sformatf("%s: D executes in X's dispatch plus %0d, scrub writes in %0d, %s %0d, %0d",
                        what, execute, write, "delay against the clean run and the own run", delay,
                        own));
  endtask

  // MISS CASES
  // Load L misses and C reads register 5 and L. P writes register 5 in the
  // same group, so an ALU op C follows P's partition, and the flip is made
  // after P's write. C is selected in A + 2 and is in EX at the cancel in
  // A + 4, or a hit in the same cycle as L wakes Z, which is older and sits
  // in C's partition (through P2 for an ALU op), and C is in RR. C and Z are
  // ALU ops or multiplies.
  function void miss_round(bit mdu, bit rr, int fill, bit flipped, logic [IMM_W-1:0] value,
                           ref rn_instr items[string], ref rn_flip flip);
    items.delete();
    flip = null;
    wait_idle();
    group_end();
    items["l"] = op_imm(UOP_LD, 9, 1, 32'd64);
    items["l"].outcome = OUTCOME_MISS;
    items["l"].fill_latency = 4 + fill;
    items["l"].fill_other = 0;
    if (rr) begin
      items["h"] = op_imm(UOP_LD, 19, 1, 32'd128);
      items["h"].outcome = OUTCOME_HIT;
    end
    items["p"] = op_imm(UOP_ADD, 5, 0, value);
    if (rr) begin
      items["p2"] = op_imm(UOP_ADD, 4, 5, 32'd0);
      items["z"] = op(mdu ? UOP_MUL : UOP_ADD, 13, 4, 19);
    end
    items["c"] = op(mdu ? UOP_MUL : UOP_ADD, 10, 5, 9);
    void'(op_imm(UOP_ADD, 11, 10, 32'd1));
    group_end();
    if (flipped) flip = flip_on(items["c"], 1, single_mask());
  endfunction

  task run_miss(bit mdu, bit rr, int fill, int round);
    string what = $sformatf("%s, round %0d", miss_case(mdu, rr, fill), round);
    string kind = $sformatf("miss_%s%s_%s", mdu ? string'("mdu_") : string'(""), rr ? "rr" : "ex", FILL_NAMES[fill]);
    int latency = mdu ? 6 : 3;  // select to completion
    rn_instr base[string];
    rn_instr dirty[string];
    rn_flip unused;
    rn_flip flip;
    rn_uop load;
    rn_uop consumer;
    int parity;
    int request;
    int cancel;  // cycles from L's dispatch
    int anchor;
    int write;
    int delay;
    bit reselected;
    logic [IMM_W-1:0] value = $urandom();

    set_register(1, 64'h0000_0000_5800_0000 + 64'(1024 * round));
    env.run_until_idle();
    settle();
    parity = env.cycle % 2;
    miss_round(mdu, rr, fill, 1'b0, value, base, unused);
    settle();
    foreach (base[name]) if (!done(base[name])) return;
    load = uop_of(base["l"]);
    consumer = uop_of(base["c"]);
    if (request_count(load) != 1) begin
      book.error($sformatf("%s: %0d requests of the missed load", what, request_count(load)));
      return;
    end
    request = request_at(load, 0) - load.dispatch_cycle;
    cancel = request + 4;

    // The clean run places the case: the fill notice where asked, C selected
    // in the cycle after it, and in the RR case Z on C's port in A + 2
    if (load.fill_taken_cycle - load.dispatch_cycle != cancel + fill
        || consumer.complete_cycle != load.fill_taken_cycle + 1 + latency) begin
      book.note($sformatf("%s: shape not reached, fill %0d and C %0d after the request", what,
                          load.fill_taken_cycle - request_at(load, 0),
                          consumer.complete_cycle - request_at(load, 0)));
      return;
    end
    if (rr && (select_cycle(uop_of(base["z"])) != request_at(load, 0) + 2
               || uop_of(base["z"]).complete_channel != consumer.complete_channel)) begin
      book.note({what, ": Z does not hold C back"});
      return;
    end

    // The flipped run starts on the parity of the clean one, for the AGU budget
    while (env.cycle % 2 != parity) env.step();
    zero_count();
    reselected = rr && fill == 0;
    anchor = rr ? cancel + 1 : cancel;
    miss_round(mdu, rr, fill, 1'b1, value, dirty, flip);
    reads_from(dirty["l"], round % 2 ? '{anchor + 2, anchor + 4, anchor + 6}
                                     : '{anchor + 1, anchor + 3, anchor + 5});
    settle();
    wait_timed_reads();
    if (!done(dirty["c"]) || flip == null || !flip.done) return;
    if (request_at(uop_of(dirty["l"]), 0) - uop_of(dirty["l"]).dispatch_cycle != request) begin
      book.error({what, ": the flipped run's load request moved"});
      return;
    end
    write = scrub_write(flip);
    if (write >= 0) write -= uop_of(dirty["l"]).dispatch_cycle;

    // C's check is removed at the cancel. Selected again in the next cycle,
    // it counts nothing and the reissue finds the flip in its own EX.
    if (reselected) begin
      counts.check(anchor, 1, CHECK_RESELECTED, "C removed in RR");
      counts.check(cancel + 3, int'(rn_count_model::finds(cancel + 2, write)), CHECK_LIVE,
                   "C selected after the cancel");
    end else begin
      counts.check(anchor, int'(rn_count_model::finds(anchor - 1, write)), CHECK_REMOVED,
                   rr ? "C removed in RR" : "C removed in EX");
    end
    check_reads(what);
    corrected = counts.total();
    check_counters(what);

    note_reached(miss_case(mdu, rr, fill));
    if (reselected) begin
      int execute = cancel + 3;
      int expected = !rn_count_model::finds(execute - 1, write) ? 0 :
          (write - execute inside {[0 : 2]} ? DELAY_BOUND - 1 : DELAY_BOUND);
      delay = delay_of(base["c"], dirty["c"], {what, ", consumer C"}, DELAY_BOUND, 1'b0, expected);
    end else begin
      delay = delay_of(base["c"], dirty["c"], {what, ", consumer C"}, REMOVED_BOUND);
    end
    keep_worst(kind, delay);
    book.note($sformatf("%s: scrub writes in L's dispatch plus %0d, delay %0d", what, write,
                        delay));
  endtask

  virtual task body();
    set_register(2, random_value());
    wait_idle();
    for (int round = 0; round < ROUNDS && !env.stopped(); round++) begin
      for (int position = first_position(); position <= last_position(); position++)
        for (int found = 2; found <= 3; found++)
          for (int reader = 5; reader < 5 + found && !env.stopped(); reader++)
            run_epoch(position_e'(position), found, reader, round);
      if (!after_revert)
        for (int mdu = 0; mdu <= 1; mdu++)
          for (int rr = 0; rr <= 1; rr++)
            for (int fill = 0; fill <= 2 && !env.stopped(); fill++) run_miss(mdu, rr, fill, round);
    end
    require_flips_done();
  endtask

  virtual function void final_check();
    super.final_check();
    foreach (worst[kind]) env.figure(figure_of(kind), real'(worst[kind]), "cycles");
    foreach (worst_own[kind])
      env.figure(figure_of({kind, "_own"}), real'(worst_own[kind]), "cycles");
    $display("RN_INFO CNT_CORR checked in %0d timed reads", count_reads);
  endfunction
endclass

function automatic rn_test create_held_test(string name, rn_env env);
  case (name)
    "ecc_held_back", "ecc_held_back_after_revert": begin
      rn_test_ecc_held_back test = new(env, name == "ecc_held_back_after_revert");
      return test;
    end
    default: return create_corr_once_test(name, env);
  endcase
endfunction
