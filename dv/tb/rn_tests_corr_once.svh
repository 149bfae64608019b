// CORRECTED LAUNCH AND A REUSED TRACKER SLOT
// A corrected ALU op is in RR when its load's miss cancels the load's
// tracker slot, and a stream of hitting loads on both AGU ports keeps every
// other slot held, so a hit takes the freed slot at once and broadcasts with
// that slot's bit while the corrected op's late launch is still in the
// window of the cancel.
class rn_test_ecc_corr_slot_reuse extends rn_test_corr_base;
  localparam string MISS_LAUNCH = "corrected ALU op selected in the cycle before its load's miss";
  localparam string SLOT_REUSE = "hit taking the slot of that miss in the next cycle";

  function new(rn_env env);
    super.new(env);
    must_reach(MISS_LAUNCH);
    must_reach(SLOT_REUSE);
  endfunction

  // Hits without a dependent, enough to cover both ports from before the
  // load's first request until well after its miss
  function void hit_stream(rn_corr_pair pair, bit flipped);
    for (int i = 0; i < 6 * NUM_LD_TRACK; i++) begin
      rn_instr load = op_imm(UOP_LD, 24 + i % 4, 1, 32'(8 * i + 512));
      load.outcome = OUTCOME_HIT;
      add_item(pair, flipped, load, LATE_ANY);
    end
  endfunction

  // The round of the shadow test: load L misses on its last request, C reads
  // the flipped register 5 and L, and the older blocker Z, flipped when the
  // clean run selects it in A - 2, takes A + 2 with its corrected reissue and
  // so delays C by one select, which puts C in RR in the miss cycle. The hits
  // follow in the same group.
  function void miss_round(int multiplies, int wait_count, bit flipped, bit flip_blocker,
                           logic [IMM_W-1:0] value, rn_corr_pair pair, ref rn_instr load,
                           ref rn_instr consumer, ref rn_instr blocker, ref rn_scrub_block block);
    rn_instr item;
    wait_idle();
    group_end();
    add_item(pair, flipped, op(UOP_MUL, 21, 6, 2), LATE_ANY);
    for (int i = 1; i < multiplies; i++) add_item(pair, flipped, op(UOP_MUL, 21, 21, 2), LATE_ANY);
    group_end();
    if (wait_count > 0) wait_cycles(wait_count);
    load = op_imm(UOP_LD, 9, 1, 32'd64);
    load.outcomes.push_back(OUTCOME_REPLAY);
    load.outcomes.push_back(OUTCOME_MISS);
    load.fill_latency = 6;
    load.fill_other = 0;
    add_item(pair, flipped, load, LATE_ANY);
    add_item(pair, flipped, op_imm(UOP_ADD, 5, 0, value), LATE_ANY);
    add_item(pair, flipped, op_imm(UOP_ADD, 4, 5, 32'd0), LATE_ANY);
    blocker = op(UOP_ADD, 13, 4, 21);
    add_item(pair, flipped, blocker, LATE_ANY);
    consumer = op(UOP_ADD, 10, 5, 9);
    add_item(pair, flipped, consumer, LATE_ANY);
    item = op_imm(UOP_ADD, 11, 10, 32'd1);
    add_item(pair, flipped, item, LATE_ANY);
    add_item(pair, flipped, op(UOP_XOR, 12, 11, 9), LATE_ANY);
    if (flipped) add_gap(pair, consumer, item, 1);
    group_end();
    hit_stream(pair, flipped);
    group_end();
    if (!flipped) return;
    block = block_scrub(flip_on(consumer, 1, single_mask()), load, 4, 8);
    if (flip_blocker) void'(flip_on(blocker, 1, single_mask()));
  endfunction

  // Load requests in the four cycles that end in cycle last, the slots held
  // in last + 1
  function int requests_held(int last);
    int count = 0;
    foreach (lsu_log[seq, i]) if (lsu_log[seq][i] inside {[last - 3 : last]}) count++;
    return count;
  endfunction

  task run_miss(int multiplies, int wait_count, int parity);
    rn_corr_pair pair = new_pair($sformatf("slot reuse after %0d multiplies, wait %0d, parity %0d",
                                           multiplies, wait_count, parity));
    rn_instr clean_load, clean_consumer, clean_blocker, dirty_load, dirty_consumer, dirty_blocker;
    rn_scrub_block block;
    int fill, last_request, miss;
    bit had_fix, launch_in_miss, flip_blocker;
    logic [IMM_W-1:0] value = $urandom();
    load_values(6, 6);
    start_on(parity);
    miss_round(multiplies, wait_count, 1'b0, 1'b0, value, pair, clean_load, clean_consumer,
               clean_blocker, block);
    settle();
    flip_blocker = first_grant(uop_of(clean_blocker)) == request_at(uop_of(clean_load), 1) - 2;
    start_on(parity);
    miss_round(multiplies, wait_count, 1'b1, flip_blocker, value, pair, dirty_load, dirty_consumer,
               dirty_blocker, block);
    settle();
    compare_pair(pair);
    if (!done(clean_consumer) || !done(dirty_consumer) || !done(dirty_load) || !done(dirty_blocker))
      return;
    fill = uop_of(dirty_load).fill_taken_cycle;
    last_request = request_at(uop_of(dirty_load), 1);
    if (fill < 0 || last_request < 0 || request_count(uop_of(dirty_load)) != 2) begin
      book.error($sformatf("%s: load requests %0d, fill %0d", pair.what,
                           request_count(uop_of(dirty_load)), fill));
      return;
    end

    // The clean dependent completes in Y + 4 and the corrected one at most
    // five cycles later: Y + 5 on the corrected path, Y + 9 after a plain
    // issue that finds the error, Y + 4 when the scrub wrote the register
    // before its last read
    if (uop_of(clean_consumer).complete_cycle != uop_of(clean_load).fill_taken_cycle + 4)
      book.error($sformatf("%s: clean consumer completes %0d cycles after the fill notice, not 4",
                           pair.what, uop_of(clean_consumer).complete_cycle
                           - uop_of(clean_load).fill_taken_cycle));
    if (!(uop_of(dirty_consumer).complete_cycle - fill inside {[4 : 9]}))
      book.error($sformatf("%s: consumer completes %0d cycles after the fill notice, over the bound",
                           pair.what, uop_of(dirty_consumer).complete_cycle - fill));
    had_fix = uop_of(dirty_consumer).complete_cycle - fill == 5;
    corrected += flip_blocker ? 2 : 1;
    uncorrected += int'(scrub_blocked(block));
    launch_in_miss = had_fix && corrected_grant_at(uop_of(dirty_consumer), last_request + 3);
    note_reached(MISS_LAUNCH, launch_in_miss);

    // The miss cancels and frees its slot in A + 4. When every slot is held
    // in the next cycle, by loads requested in A + 1 to A + 4, one of them
    // took the freed slot and broadcast with its bit in A + 4 or A + 5.
    miss = last_request + 4;
    note_reached(SLOT_REUSE, launch_in_miss && requests_held(miss) == NUM_LD_TRACK);
  endtask

  virtual task body();
    set_register(1, 64'h0000_0000_5000_0000);
    set_register(2, random_value());
    wait_idle();
    for (int parity = 0; parity < 2; parity++)
      for (int multiplies = 2; multiplies <= 4; multiplies++)
        for (int wait_count = 0; wait_count <= 4; wait_count++) run_miss(multiplies, wait_count, parity);
    check_counters("after every round");
    require_flips_done();
  endtask
endclass

// A STUCK BIT IN A READER REMOVED AGAIN AND AGAIN
// Reader R reads register P and load L. L replays on its first requests
// and then misses, so every speculative wakeup of R by L is cancelled after
// R has read P, and R is removed that many times in a row before the fill
// wakes it for good. A new bit flips in P whenever a scrub writes it back,
// until R completes. A scrub sends a source back to the normal path at most
// once, so R must complete with its right value, at most nine cycles after
// the clean run with the same load outcomes.
class rn_test_ecc_stuck_removed extends rn_test_scrub_base;
  localparam int MOST_REPLAYS = 3;
  localparam int ROUNDS = 1;
  localparam int REFLIP_LIMIT = 12;  // new bits per round
  localparam int REFLIP_BOUND = 2 * DELAY_BOUND - 1;

  rn_flip watched;
  int reflips;
  int most_reflips;
  rn_instr reader_item;
  int worst = -1;

  function new(rn_env env);
    super.new(env);
    figure_name = "";
  endfunction

  virtual function void cycle_hook(int cycle);
    super.cycle_hook(cycle);
    if (watched == null || reader_item == null || uop_of(reader_item) == null ||
        uop_of(reader_item).completed)
      return;
    if (watched.done && reflips < REFLIP_LIMIT &&
        env.backdoor.read_prf(watched.tag) === watched.old_word) begin
      env.backdoor.flip_prf_bits(watched.tag, single_mask());
      reflips++;
    end
  endfunction

  function void stuck_round(int replays, int gap, bit flipped, rn_corr_pair pair, ref rn_instr load,
                            ref rn_instr reader);
    rn_instr item;
    wait_idle();
    group_end();
    load = op_imm(UOP_LD, 9, 1, 32'd64);
    repeat (replays) load.outcomes.push_back(OUTCOME_REPLAY);
    load.outcomes.push_back(OUTCOME_MISS);
    load.fill_latency = 6 + gap;
    load.fill_other = 0;
    add_item(pair, flipped, load, LATE_ANY);
    if (gap > 0) begin
      group_end();
      wait_cycles(gap);
    end
    reader = op(UOP_ADD, 12, 5, 9);
    add_item(pair, flipped, reader, LATE_ANY);
    item = op_imm(UOP_XOR, 13, 12, 32'd3);
    add_item(pair, flipped, item, LATE_ANY);
    group_end();
    if (!flipped) return;
    watched = flip_on(reader, 1, single_mask());
    watched.restore_check = 1'b0;
    reflips = 0;
    reader_item = reader;
  endfunction

  task run_round(int replays, int gap, int round);
    rn_corr_pair pair = new_pair($sformatf("%0d replays and a miss, gap %0d, round %0d", replays, gap,
                                           round));
    rn_instr clean_load, clean_reader, dirty_load, dirty_reader;
    int delay;
    load_values(5, 5);
    stuck_round(replays, gap, 1'b0, pair, clean_load, clean_reader);
    stuck_round(replays, gap, 1'b1, pair, dirty_load, dirty_reader);
    settle();
    reader_item = null;
    compare_pair(pair);
    if (!done(dirty_load) || request_count(uop_of(dirty_load)) != replays + 1)
      book.error($sformatf("%s: load requests %0d, expected %0d", pair.what,
                           request_count(uop_of(dirty_load)), replays + 1));
    delay = delay_of(clean_reader, dirty_reader, {pair.what, ", reader R"}, REFLIP_BOUND);
    if (delay > worst) worst = delay;
    if (reflips > most_reflips) most_reflips = reflips;
  endtask

  virtual task body();
    set_register(1, 64'h0000_0000_5000_0000);
    wait_idle();
    for (int round = 0; round < ROUNDS && !env.stopped(); round++)
      for (int replays = 1; replays <= MOST_REPLAYS && !env.stopped(); replays++)
        for (int gap = 0; gap <= 2 && !env.stopped(); gap++) run_round(replays, gap, round);
    require_flips_done();
  endtask

  virtual function void final_check();
    super.final_check();
    if (worst < 0) book.error("no round measured the reader");
    if (most_reflips < 2) book.error("the stuck bit never flipped again after a scrub");
    env.figure("ecc_stuck_removed_delay_cycles", real'(worst), "cycles");
    $display("RN_INFO at most %0d new bits in one round", most_reflips);
  endfunction
endclass

function automatic rn_test create_corr_once_test(string name, rn_env env);
  case (name)
    "ecc_corr_slot_reuse": begin
      rn_test_ecc_corr_slot_reuse test = new(env);
      return test;
    end
    "ecc_stuck_removed": begin
      rn_test_ecc_stuck_removed test = new(env);
      return test;
    end
    default: return create_contend_test(name, env);
  endcase
endfunction
