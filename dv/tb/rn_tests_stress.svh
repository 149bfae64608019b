// MIXED RANDOM STRESS
// A register word flipped through the backdoor
class rn_stress_flip;
  preg_t tag;
  int arch;
  logic [WORD_W-1:0] mask;
  logic [WORD_W-1:0] clean_word;
  bit double_bit;
  bit in_flight;  // its producer has not written yet, so the write overwrites the flip
  rn_uop producer;
  int flip_cycle;
  bit has_reader;
  bit read;  // a reader may have found it, so a scrub may follow
  int found_cycle = -1;  // first error event that names it
  int found_pauses;  // scrub port pauses counted up to that event
  bit late;
  bit released;
  int thread;
  int reader_count;  // micro-ops added to read it
  int scrub_seen = -1;  // first cycle the array held the clean word again
endclass

// A micro-op whose error the model predicts
class rn_stress_reader;
  rn_instr instr;
  int uop_index;
  rn_stress_flip sources[2];
  bit parity;
  bit armed = 1'b1;  // a parity target counts only once its partition is flipped
  bit dropped;  // a parity target whose flip was given up
  bit settled;
  int thread;
  string what;

  function rn_uop uop();
    return instr.uops.size() > uop_index ? instr.uops[uop_index] : null;
  endfunction

  function bit mcheck();
    return parity && armed || sources[0] != null && sources[0].double_bit
        || sources[1] != null && sources[1].double_bit;
  endfunction

  // Single-bit registers it counts, each register once
  function int corrected();
    int count = 0;
    if (sources[0] != null && !sources[0].double_bit) count++;
    if (sources[1] != null && !sources[1].double_bit
        && (sources[0] == null || sources[0].tag != sources[1].tag))
      count++;
    return count;
  endfunction
endclass

// The model's rules, from the interface and register specifications:
// - A register is flipped only when its producer has retired and no renamed
//   micro-op that has not completed reads it, or while its producer has not
//   written it yet. In the second case the write overwrites the flip, so it
//   counts nothing and nothing reads it.
// - A flipped register is read only by the micro-ops added for it, at most
//   one for each single-bit register. Random code does not name it as a
//   source until it is written again or its scrub is seen in the array. A
//   flip that no micro-op reads counts nothing and is never scrubbed.
// - Every other source of such a reader has a retired producer, so only a
//   kill or a flush can remove it before its execute cycle. If it completes,
//   it has counted one CNT_CORR for each distinct single-bit register (also
//   beside a double-bit one), one CNT_UNCORR when a source has a double-bit
//   error, and one CNT_PARITY when its payload was flipped, and it completes
//   with mcheck exactly when it had a double-bit or parity error. A single-bit
//   error alone costs it five cycles and no machine check.
// - A read from the scrub's write cycle on finds the clean word. When one flip
//   has several readers (the two halves of a store), a reader that completes
//   after the scrub is seen in the array may have read it clean, so its count
//   of that register is a range and its delay is not checked.
// - A reader with a double-bit error gets no fix bit, so it runs on the plain
//   path every time, and each run counts its double-bit error and any
//   single-bit register not yet scrubbed. It runs again when another ALU op
//   selected in its cycle finds a single-bit error and cancels their read
//   epoch. An ALU reader of a double-bit register therefore runs once per PC
//   request if it is a PC op, and otherwise once plus at most once for each
//   single-bit ALU reader of its episode. A run that a cancel in its shadow
//   removes after its read counts its single-bit registers and not its
//   double-bit one, and one removed before its read counts nothing, so
//   every run past the first may count either or not. Its single-bit
//   registers count on the first run and may count on the others.
// - A reader removed after dispatch may have counted or not, so the model
//   takes a range, and the log may hold it or not.
// - An error of execute cycle E is counted at the end of E + 2, which is
//   no later than one cycle after the reader's completion and three after
//   it is removed. Every check reads after that.
// - Payload flips hit every entry of a partition. They are made only while
//   that partition holds nothing but the targets, which wait on a missed load.
// - The log holds one of the events since its clear, and none that certainly
//   came earlier. STATUS holds every kind certainly seen, and cls_irq follows
//   STATUS and CTRL.
class rn_test_stress extends rn_test;
  localparam int RETIRE_TARGET = 20000;
  localparam int SETTLE_AFTER_FLUSH = 4;
  localparam int STALE_SCRUB_CYCLES = 4 * NUM_PREGS;  // a queued scrub of a rewritten register
  localparam int SCRUB_BOUND = NUM_PREGS + 2;  // error event to scrub write, port pauses aside
  localparam logic [APB_ADDR_W-1:0] CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] CNT_CORR = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] CNT_UNCORR = 12'h010;
  localparam logic [APB_ADDR_W-1:0] CNT_PARITY = 12'h014;
  localparam logic [APB_ADDR_W-1:0] LOG_CLEAR = 12'h018;
  localparam logic [APB_ADDR_W-1:0] LOG_INFO = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] LOG_DATA = 12'h020;

  typedef enum int {
    STRESS_IDLE,
    STRESS_HOLD,    // a partition class drains for a payload flip
    STRESS_ARMED,   // the targets wait for the flip
    STRESS_SETTLE,  // the readers complete or are removed
    STRESS_CHECK    // APB reads against the model
  } stress_state_e;

  typedef enum int {
    READ_ALU_REG,
    READ_ALU_IMM,
    READ_BRANCH,
    READ_JALR,
    READ_MUL,
    READ_DIV,
    READ_LOAD,
    READ_STORE
  } read_kind_e;

  rn_error_model model;
  stress_state_e state = STRESS_IDLE;
  int state_since;
  int next_episode;
  bit stopping;

  rn_stress_flip flips[$];  // not yet released
  rn_stress_reader readers[$];  // of the episode in progress
  rn_stress_reader poisoners[$];  // their destinations end in a machine check
  bit hot[NUM_PREGS];
  int scrub_quiet[NUM_PREGS];

  op_class_e parity_class;
  int parity_turn = $urandom_range(3);  // payload flips take the partition classes in turn
  int address_turn;  // and the address partitions take a load and a store address in turn
  rn_instr parity_head;
  rn_instr parity_blocker;
  rn_instr parity_marker;
  int parity_deadline;

  rn_apb_access accesses[$];
  rn_uop in_flight[$];  // taken and not completed, as of the cycle before
  int cases[string];
  int worst_scrub = -1;
  int scrub_pauses;  // cycles of a flush of every thread, in which the scrub port takes nothing
  int double_turn = $urandom_range(7);
  int single_turn;
  int fill_refusals;
  int flip_thread;  // thread whose registers the flip helpers pick

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    if (!knobs.randomize() with {
          weight_branch inside {[5 : 25]};
          weight_jump <= 8;
          mispredict_pct inside {[5 : 25]};
          weight_mul inside {[3 : 20]};
          weight_div inside {[1 : 4]};
          weight_load inside {[15 : 40]};
          weight_store inside {[5 : 25]};
          miss_pct inside {[5 : 15]};
          replay_pct inside {[4 : 10]};
          fill_latency_min == 4;
          fill_other_port_pct inside {[10 : 50]};
          flush_per_10k inside {[10 : 40]};
          dep_pct >= 30;
          chain_depth >= 2;
          rob_size >= 64;
        })
      book.fatal("knobs do not randomize");
    knobs.fill_min_pct = $urandom_range(40, 15);
    knobs.fill_long_pct = $urandom_range(15, 5);
    knobs.fill_long_max = $urandom_range(200, 80);
    knobs.error_gap_min = $urandom_range(40, 10);
    knobs.error_gap_max = knobs.error_gap_min + $urandom_range(150, 20);
    knobs.single_weight = $urandom_range(5, 2);
    knobs.double_weight = $urandom_range(4, 2);
    knobs.parity_weight = $urandom_range(3, 1);
    knobs.stray_per_1k = $urandom_range(12, 3);
    knobs.allow_mcheck = 1'b1;
    knobs.allow_irq = 1'b1;
    // A smaller FP share than the random tests leaves integer loads enough
    // to place every error case
    knobs.draw_fp(5, 20);
    env.rob.corrected_ops = 1'b1;
    model = new(book);
    if (!env.backdoor.has_scrub_probes())
      book.error("this testbench has no error-event probes to measure the scrub latency");
  endfunction

  // RUN
  virtual task run();
    env.start($urandom_range(8, 3));
    random_traffic(32'h4000_0000);
    while (!env.stopped() && book.retired < RETIRE_TARGET) step_checked();
    stopping = 1'b1;
    env.generator.random_limit = env.generator.random_count;
    while (!env.stopped() && state != STRESS_IDLE) step_checked();
    env.run_until_idle();
    if (!env.stopped()) start_check();
    while (!env.stopped() && accesses.size() > 0) step_checked();
    if (!book.stop) final_check();
  endtask

  task step_checked();
    env.step();
    if (env.cycle >= int'(knobs.max_cycles))
      book.fatal($sformatf(
                 "cycle limit %0d reached in %s with %0d readers, %0d retired",
                 knobs.max_cycles,
                 state.name(),
                 readers.size(),
                 book.retired
                 ));
  endtask

  // EVERY CYCLE
  virtual function void cycle_hook(int cycle);
    // The register file is written with zeros after reset
    if (env.in_reset || env.first_ready_cycle < 0) return;
    observe_completions(cycle);
    settle_readers(cycle);
    killed_writes(cycle);
    found_flips(cycle);
    watch_flips(cycle);
    run_accesses(cycle);
    advance(cycle);
    if (!stopping && state != STRESS_HOLD && $urandom_range(999) < knobs.stray_per_1k)
      stray_flip(cycle);
    update_blocked();
  endfunction

  function void observe_completions(int cycle);
    foreach (env.sample_cmp[channel]) begin
      cmp_t  entry = env.sample_cmp[channel];
      rn_uop uop;
      if (!entry.valid || env.flush_now[entry.thread] || env.flush_last[entry.thread]) continue;
      uop = book.lookup(entry.rob_idx, entry.part, entry.thread);

      // A completion writes its destination, which ends any flip on it
      if (entry.dest_tag != '0)
        foreach (flips[i])
        if (!flips[i].in_flight && !flips[i].released && flips[i].tag == entry.dest_tag)
          release_flip(flips[i], cycle, 1'b0);

      if (entry.mcheck && (uop == null || !uop.expect_mcheck))
        book.error($sformatf(
                   "%s completion of ROB index %0d: machine check without an error",
                   rn_rob::channel_name(
                       channel
                   ),
                   entry.rob_idx
                   ));
      if (uop == null || !uop.is_pc_op() || entry.mcheck || uop.pc_requests == 0) continue;
      // A reissue after the scrub has written its register takes the plain path
      if (uop.expect_fix && !(cycle - uop.last_pc_request inside {3, 4}))
        book.error($sformatf(
                   "%s: corrected PC op completes %0d cycles after its last PC request, expected 3 or 4",
                   uop.describe(),
                   cycle - uop.last_pc_request
                   ));
      if (!uop.expect_fix && cycle == uop.last_pc_request + 4)
        book.error({"PC op takes the corrected path without an error: ", uop.describe()});
    end

    // Fill refusals and fill latencies
    for (int port = 0; port < 2; port++)
    if (env.lsu.notice_drive[port].valid && !env.sample_fill_ready[port] && !env.rob.flush_driven
        && !env.flush_prev)
      fill_refusals++;
    for (int channel = CMP_LD0; channel <= CMP_LD1; channel++) begin
      rn_uop uop;
      if (!env.sample_cmp[channel].valid || env.rob.flush_driven || env.flush_prev
          || env.sample_cmp[channel].thread != 1'b0)
        continue;
      uop = book.lookup(env.sample_cmp[channel].rob_idx, 1'b0);
      if (uop == null || uop.fill_taken_cycle < 0) continue;
      if (uop.fill_taken_cycle - uop.last_lsu_request == 4) cases["fill at the earliest notice"]++;
      if (uop.fill_taken_cycle - uop.last_lsu_request >= 60)
        cases["fill after 60 cycles or more"]++;
    end
  endfunction

  // READERS
  function int port_of(rn_uop uop);
    case (uop.op_class)
      CLASS_ALU: return uop.complete_channel;
      CLASS_MDU: return PART_MDU;
      CLASS_STD: return PART_STD;
      CLASS_FP:  return PART_FP;
      default:
      if (uop.is_load())
        return uop.lsu_requests > 0 ? PART_AGU0 + uop.lsu_port
                                    : PART_AGU0 + uop.complete_channel - CMP_LD0;
      else return PART_AGU0 + uop.complete_channel - CMP_STA0;
    endcase
  endfunction

  function void settle_readers(int cycle);
    foreach (readers[i]) begin
      rn_stress_reader reader = readers[i];
      rn_uop uop = reader.uop();
      if (reader.settled || uop == null) continue;
      if (reader.armed) begin
        uop.expect_mcheck = reader.mcheck();
        uop.expect_fix = !reader.mcheck() && reader.corrected() > 0;
      end
      if (uop.completed) begin
        reader.settled = 1'b1;
        if (!reader.armed) continue;
        if (uop.mcheck != reader.mcheck())
          book.error($sformatf(
                     "%s: machine check %0d, expected %0d (%s)",
                     uop.describe(),
                     uop.mcheck,
                     reader.mcheck(),
                     reader.what
                     ));
        if (!reader.mcheck()) check_delay(reader, uop);
        record(reader, uop, 1'b1, uop.complete_cycle + 1);
        count_case(reader, uop);
      end else if (uop.dead()) begin
        reader.settled = 1'b1;
        if (!reader.armed) continue;
        cases["reader removed by a kill or flush"]++;
        if (uop.dispatched) record(reader, uop, 1'b0, cycle + 3);
      end
    end
  endfunction

  // A single-bit error costs five cycles, so every visible event comes at
  // least five cycles after its earliest time without one
  function void check_delay(rn_stress_reader reader, rn_uop uop);
    int earliest;
    int seen;
    if (reader.corrected() == 0 || unsure_flips(reader, uop.complete_cycle + 1) == reader.corrected())
      return;
    if (uop.is_load() || uop.is_sta()) begin
      earliest = uop.dispatch_cycle + 10;
      seen = uop.last_lsu_request;
    end else if (uop.is_std()) begin
      earliest = uop.dispatch_cycle + 10;
      seen = uop.std_cycle;
    end else begin
      earliest = uop.dispatch_cycle + env.rob.min_latency(uop) + 5;
      seen = uop.complete_cycle;
    end
    if (seen < earliest)
      book.error($sformatf(
                 "%s: event in cycle %0d after a single-bit error, earliest %0d (%s)",
                 uop.describe(),
                 seen,
                 earliest,
                 reader.what
                 ));
  endfunction

  // A flip read by several micro-ops, such as both halves of a store, is
  // scrubbed after the first of them finds it. A reader that may have read
  // it from the scrub's write cycle on finds the clean word and counts
  // nothing, so the model gives that register a range for this reader.
  function int unsure_flips(rn_stress_reader reader, int latest);
    int count = 0;
    foreach (reader.sources[s]) begin
      rn_stress_flip flip = reader.sources[s];
      if (flip == null || flip.double_bit || s == 1 && reader.sources[0] == flip) continue;
      if (flip.reader_count > 1 && flip.scrub_seen >= 0 && flip.scrub_seen <= latest) count++;
    end
    return count;
  endfunction

  function void record(rn_stress_reader reader, rn_uop uop, bit definite, int latest);
    rn_error_event event_record = new();
    int earliest = uop.dispatch_cycle + 4;
    int unsure = unsure_flips(reader, latest);
    bit same_kind;
    event_record.definite = definite;
    event_record.latest = latest;
    event_record.rob_idx = uop.fields.rob_idx;
    event_record.thread = uop.thread;
    event_record.what = reader.what;
    event_record.corrected = reader.corrected();
    event_record.uncorrected = reader.mcheck() && !reader.parity ? 1 : 0;
    if (event_record.uncorrected > 0 && uop.op_class == CLASS_ALU) begin
      int reruns = 0;
      if (uop.is_pc_op() && uop.completed) reruns = uop.pc_requests - 1;
      else
        foreach (readers[i]) begin
          rn_uop other = readers[i].uop();
          if (readers[i] != reader && other != null && other.op_class == CLASS_ALU
              && !readers[i].mcheck() && readers[i].corrected() > 0)
            reruns++;
        end
      // A run cancelled by a load miss or a read epoch in its shadow reports
      // no double-bit error, and its single-bit registers only when it had
      // read them, so every run past the first may count or not.
      event_record.uncorrected_extra = reruns;
      event_record.corrected_extra = event_record.corrected * reruns;
    end
    event_record.corrected -= unsure;
    event_record.corrected_extra += unsure;
    event_record.parity = reader.parity ? 1 : 0;
    event_record.kind = reader.parity ? ERR_PARITY : event_record.uncorrected > 0 ? ERR_ECC_DOUBLE
                                                                                : ERR_ECC_SINGLE;
    if (uop.completed) begin
      event_record.port_low  = port_of(uop);
      event_record.port_high = event_record.port_low;
    end else begin
      case (uop.op_class)
        CLASS_ALU: begin
          event_record.port_low  = 0;
          event_record.port_high = uop.is_pc_op() ? NUM_BR_ALU - 1 : NUM_ALU - 1;
        end
        CLASS_MDU: begin
          event_record.port_low  = PART_MDU;
          event_record.port_high = PART_MDU;
        end
        CLASS_STD: begin
          event_record.port_low  = PART_STD;
          event_record.port_high = PART_STD;
        end
        default: begin
          event_record.port_low  = PART_AGU0;
          event_record.port_high = PART_AGU1;
        end
      endcase
    end

    // The log names source 1 when both sources have an error of one kind
    same_kind = reader.sources[0] != null && reader.sources[1] != null
        && reader.sources[0].double_bit == reader.sources[1].double_bit;
    foreach (reader.sources[s]) begin
      rn_stress_flip flip = reader.sources[s];
      if (flip == null) continue;
      if (flip.flip_cycle + 1 > earliest) earliest = flip.flip_cycle + 1;
      flip.read = 1'b1;
      if (s == 1 && same_kind) continue;
      event_record.tags.push_back(flip.tag);
      event_record.masks.push_back(flip.mask);
    end
    event_record.earliest = earliest;
    if (unsure > 0) cases["second reader of a flip after its scrub"]++;
    if (event_record.corrected + event_record.uncorrected + event_record.parity == 0)
      event_record.definite = 1'b0;
    if (event_record.corrected + event_record.uncorrected + event_record.parity
        + event_record.corrected_extra > 0)
      model.add(event_record);
  endfunction

  function void count_case(rn_stress_reader reader, rn_uop uop);
    string where;
    string kind;
    // The kind is worked out apart, because the coverage build mishandles the
    // calls of a nested conditional inside the index.
    if (env.active_threads() > 1) begin
      if (reader.parity) kind = "parity";
      else if (reader.mcheck()) kind = "double-bit";
      else kind = "single-bit";
      cases[$sformatf("%s error of thread %0d", kind, uop.thread)]++;
    end
    if (uop.fields.br_owner) where = "a branch";
    else if (uop.op_class == CLASS_ALU) where = "ALU";
    else if (uop.op_class == CLASS_MDU)
      where = uop_is_div(uop.fields.uop) ? "a divide" : "a multiply";
    else if (uop.is_load()) where = "a load base";
    else if (uop.is_sta()) where = "a store address";
    else where = "store data";
    if (reader.parity) begin
      cases[{"parity error on ", where}]++;
      if (uop.is_sta() && uop.complete_channel == CMP_STA0)
        cases["parity error on a store address in AGU0"]++;
      return;
    end
    if (reader.mcheck()) cases[{"double-bit error on ", where}]++;
    else cases[{"single-bit error on ", where}]++;
    if (reader.corrected() == 2) cases["single-bit errors in two registers of one micro-op"]++;
    if (reader.mcheck() && reader.corrected() > 0)
      cases["single-bit error beside a double-bit one"]++;
    if (reader.sources[0] != null && reader.sources[0] == reader.sources[1])
      cases["one flipped register on both sources"]++;
    foreach (reader.sources[s])
    if (reader.sources[s] != null && reader.sources[s].producer != null
        && reader.sources[s].producer.is_load() && !reader.sources[s].double_bit
        && reader.sources[s].producer.lsu_requests > 1)
      cases["single-bit error on a value written by a replayed load"]++;
  endfunction

  // FLIPPED REGISTERS
  function void release_flip(rn_stress_flip flip, int cycle, bit scrubbed);
    flip.released = 1'b1;
    if (!flip.in_flight) hot[flip.tag] = 1'b0;
    if (scrubbed) begin
      flip.scrub_seen = cycle;
      return;
    end
    if (!flip.in_flight && flip.read) scrub_quiet[flip.tag] = cycle + STALE_SCRUB_CYCLES;
  endfunction

  // A micro-op killed in the cycle it is selected may still write its
  // destination in that cycle, which may be a flipped register freed and
  // handed out again
  function void killed_writes(int cycle);
    if (env.sample_kill != '0 && !env.rob.flush_driven && !env.flush_prev)
      foreach (in_flight[i])
      if (in_flight[i].killed && in_flight[i].fields.dest_tag != '0)
        foreach (flips[j])
        if (!flips[j].released && !flips[j].in_flight && flips[j].tag == in_flight[i].fields.dest_tag)
        begin
          cases["flipped register reused by a micro-op killed in the kill cycle"]++;
          release_flip(flips[j], cycle, 1'b0);
        end
    in_flight.delete();
    foreach (book.window[i])
    if (book.window[i].dispatched && !book.window[i].completed) in_flight.push_back(book.window[i]);
  endfunction

  function void watch_flips(int cycle);
    for (int i = flips.size() - 1; i >= 0; i--) begin
      rn_stress_flip flip = flips[i];
      logic [WORD_W-1:0] word;
      bit flush_window;
      if (flip.released) begin
        flips.delete(i);
        continue;
      end
      word = env.backdoor.read_prf(flip.tag);

      if (flip.in_flight) begin
        rn_uop producer = flip.producer;
        if (producer.dead()) release_flip(flip, cycle, 1'b0);
        else if (producer.completed && producer.complete_cycle < cycle) begin
          if (!producer.mcheck && !env.robs[producer.thread].mcheck_pending
              && word[XLEN-1:0] !== producer.result)
            book.error($sformatf(
                       "register %0d holds %h after its producer's write over a flip, expected %h",
                       flip.tag,
                       word[XLEN-1:0],
                       producer.result
                       ));
          cases["flip on a register in flight"]++;
          release_flip(flip, cycle, 1'b0);
        end
        continue;
      end

      // A micro-op removed by a flush may still write in the flush cycle and
      // the next, maybe the same value as before the flip. A word that comes
      // back clean after its error event counts as scrubbed even then.
      flush_window = cycle - env.last_flush_cycle <= 3;
      if (word === flip.clean_word && (flip.found_cycle >= 0 || !flush_window)) begin
        if (flip.double_bit)
          book.error($sformatf("register %0d lost its double-bit flip without a write", flip.tag));
        else if (!flip.has_reader)
          book.error($sformatf("register %0d was scrubbed although no micro-op read it", flip.tag));
        else if (flip.found_cycle < 0)
          book.error($sformatf("register %0d was scrubbed with no error event since its flip",
                               flip.tag));
        else begin
          cases["scrub seen in the register file"]++;
          if (cycle - flip.found_cycle > worst_scrub) worst_scrub = cycle - flip.found_cycle;
        end
        release_flip(flip, cycle, 1'b1);
      end else if (word !== (flip.clean_word ^ flip.mask) && flush_window) begin
        release_flip(flip, cycle, 1'b0);
      end else if (word !== (flip.clean_word ^ flip.mask)) begin
        book.error($sformatf(
                   "register %0d changed from %h to %h without a write",
                   flip.tag,
                   flip.clean_word ^ flip.mask,
                   word
                   ));
        release_flip(flip, cycle, 1'b0);
      end else if (flip.found_cycle >= 0 && !flip.late
                   && cycle - flip.found_cycle > scrub_limit(flip)) begin
        book.error($sformatf(
                   "register %0d named by an error event in cycle %0d is not scrubbed by %0d, over %0d",
                   flip.tag,
                   flip.found_cycle,
                   cycle,
                   scrub_limit(flip)
                   ));
        flip.late = 1'b1;
      end
    end
  endfunction

  // SCRUB LATENCY
  // A flip is queued by the first error event that names it as a single-bit
  // source. The scrub port takes nothing while every thread is flushed, so
  // those cycles are added to the bound.
  function int scrub_limit(rn_stress_flip flip);
    return SCRUB_BOUND + scrub_pauses - flip.found_pauses;
  endfunction

  function void found_flips(int cycle);
    bit every = 1'b1;
    for (int thread = 0; thread < NUM_THREADS; thread++) every &= env.flush_now[thread];
    if (every) scrub_pauses++;
    for (int port = 0; port < NUM_PARTS; port++) begin
      err_event_t found = env.backdoor.err_event(port);
      if (found.valid !== 1'b1) continue;
      for (int s = 0; s < 2; s++) begin
        if (found.single_valid[s] !== 1'b1 || found.single_tag[s] == '0) continue;
        foreach (flips[i]) begin
          rn_stress_flip flip = flips[i];
          if (flip.released || flip.in_flight || flip.found_cycle >= 0
              || flip.tag != found.single_tag[s] || flip.flip_cycle >= cycle)
            continue;
          flip.found_cycle  = cycle;
          flip.found_pauses = scrub_pauses;
        end
      end
    end
  endfunction

  function logic [WORD_W-1:0] flip_mask(bit double_bit);
    logic [WORD_W-1:0] mask = WORD_W'(1) << $urandom_range(WORD_W - 1);
    if (double_bit) begin
      int other;
      do other = $urandom_range(WORD_W - 1); while (mask[other]);
      mask[other] = 1'b1;
    end
    return mask;
  endfunction

  // A register whose value stands and is read by nobody in flight
  function bit settled_source(int arch);
    preg_t tag = env.renames[flip_thread].map[arch];
    rn_uop producer = env.renames[flip_thread].producer[arch];
    if (arch == 0) return 1'b1;
    if (tag == '0 || hot[tag] || blocked(arch)) return 1'b0;
    return producer == null || producer.retired && producer.complete_cycle < env.cycle;
  endfunction

  function bit pending_read(int arch);
    rn_generator generator = env.generators[flip_thread];
    foreach (generator.edge_sequence[i])
    if (generator.edge_sequence[i].rs1 == arch || generator.edge_sequence[i].rs2 == arch)
      return 1'b1;
    foreach (generator.directed[i])
    if (generator.directed[i].rs1 == arch || generator.directed[i].rs2 == arch) return 1'b1;
    return 1'b0;
  endfunction

  function bit flip_candidate(int arch);
    preg_t tag;
    if (arch == 0 || !settled_source(arch) || pending_read(arch)) return 1'b0;
    tag = env.renames[flip_thread].map[arch];
    if (scrub_quiet[tag] > env.cycle) return 1'b0;
    foreach (book.window[i]) begin
      rn_uop uop = book.window[i];
      if (!uop.completed && !uop.dead() && (uop.fields.src1_tag == tag || uop.fields.src2_tag == tag))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function rn_stress_flip flip_arch(int arch, bit double_bit, int cycle);
    rn_stress_flip flip = new();
    xdata_t expected = '0;
    flip.arch = arch;
    flip.thread = flip_thread;
    flip.tag = env.renames[flip_thread].map[arch];
    flip.producer = env.renames[flip_thread].producer[arch];
    flip.double_bit = double_bit;
    flip.mask = flip_mask(double_bit);
    flip.flip_cycle = cycle;
    flip.clean_word = env.backdoor.read_prf(flip.tag);
    if (flip.producer != null) expected = flip.producer.mcheck ? '0 : flip.producer.result;
    else expected = env.ref_models[flip_thread].regs[arch];
    if (flip.clean_word[XLEN-1:0] !== expected)
      book.error($sformatf(
                 "register %0d (x%0d) holds %h before a flip, expected %h",
                 flip.tag,
                 arch,
                 flip.clean_word[XLEN-1:0],
                 expected
                 ));
    env.backdoor.flip_prf_bits(flip.tag, flip.mask);
    hot[flip.tag] = 1'b1;
    flips.push_back(flip);
    book.note($sformatf("flip register %0d (x%0d of thread %0d) mask %h", flip.tag, arch, flip_thread,
                        flip.mask));
    return flip;
  endfunction

  function int pick_flip_arch(int avoid[$]);
    int choices [$];
    int replayed[$];
    for (int arch = 1; arch < 32; arch++) begin
      rn_uop producer;
      bit taken = 1'b0;
      foreach (avoid[i]) taken |= avoid[i] == arch;
      if (taken || !flip_candidate(arch)) continue;
      choices.push_back(arch);
      producer = env.renames[flip_thread].producer[arch];
      if (producer != null && producer.is_load() && producer.lsu_requests > 1)
        replayed.push_back(arch);
    end
    if (replayed.size() > 0
        && ($urandom_range(3) > 0 || !cases.exists("single-bit error on a value written by a replayed load")))
      return replayed[$urandom_range(replayed.size()-1)];
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  // A flip that no micro-op will read: a register in flight, or one left
  // unread until it is written again
  function void stray_flip(int cycle);
    flip_thread = env.active_threads() > 1 ? $urandom_range(1) : 0;
    if ($urandom_range(1)) begin
      rn_uop choices[$];
      foreach (book.window[i]) begin
        rn_uop uop = book.window[i];
        bit taken = 1'b0;
        if (uop.thread != flip_thread || uop.completed || uop.dead() || uop.fields.dest_tag == '0
            || uop.expect_mcheck || hot[uop.fields.dest_tag] || scrub_quiet[uop.fields.dest_tag] > cycle)
          continue;
        foreach (flips[j]) taken |= flips[j].tag == uop.fields.dest_tag;
        if (!taken) choices.push_back(uop);
      end
      if (choices.size() > 0) begin
        rn_stress_flip flip = new();
        flip.producer = choices[$urandom_range(choices.size()-1)];
        flip.thread = flip_thread;
        flip.tag = flip.producer.fields.dest_tag;
        flip.in_flight = 1'b1;
        flip.double_bit = $urandom_range(1);
        flip.mask = flip_mask(flip.double_bit);
        flip.flip_cycle = cycle;
        env.backdoor.flip_prf_bits(flip.tag, flip.mask);
        flips.push_back(flip);
      end
    end else begin
      int avoid[$];
      int arch = pick_flip_arch(avoid);
      if (arch > 0) begin
        void'(flip_arch(arch, $urandom_range(1), cycle));
        cases["flip that no micro-op reads"]++;
      end
    end
  endfunction

  // BLOCKED SOURCES
  function bit blocked(int arch);
    return env.generators[flip_thread].blocked_source[arch];
  endfunction

  // Random code reads no flipped register and no destination of a micro-op
  // that ends in a machine check, whose value is wrong
  function void update_blocked();
    for (int i = poisoners.size() - 1; i >= 0; i--) begin
      rn_uop uop = poisoners[i].uop();
      if (poisoners[i].dropped || uop != null && (uop.dead() || uop.retired)) poisoners.delete(i);
    end
    for (int thread = 0; thread < env.num_threads; thread++)
    if (env.thread_on(thread)) block_thread(thread);
  endfunction

  function void block_thread(int thread);
    bit block[NUM_ARCH];
    rn_rename rename = env.renames[thread];
    rn_generator generator = env.generators[thread];
    for (int arch = 1; arch < 32; arch++) block[arch] = hot[rename.map[arch]];
    foreach (poisoners[i]) begin
      rn_stress_reader reader = poisoners[i];
      rn_uop uop = reader.uop();
      if (reader.thread != thread) continue;
      if (uop == null) begin
        if (reader.instr.dest_reg() != 0) block[reader.instr.dest_reg()] = 1'b1;
        continue;
      end
      if (uop.fields.dest_tag != '0)
        for (int arch = 1; arch < 32; arch++)
        if (rename.map[arch] == uop.fields.dest_tag) block[arch] = 1'b1;
    end
    generator.blocked_source = block;

    // Random code made before a kill or flush brought a flipped mapping back
    for (int i = generator.edge_sequence.size() - 1; i >= 0; i--) begin
      rn_instr item = generator.edge_sequence[i];
      if (item.kind == ITEM_INSTR
          && (block[item.source_reg(0)] || block[item.source_reg(1)] || block[item.source_reg(2)]))
        generator.edge_sequence.delete(i);
    end
  endfunction

  // EPISODES
  function void advance(int cycle);
    case (state)
      STRESS_IDLE: begin
        if (stopping || cycle < next_episode || live_poisoners()) return;
        if (env.active_threads() > 1) flip_thread = $urandom_range(1);
        else flip_thread = 0;
        use_thread(flip_thread);
        begin
          int total = knobs.single_weight + knobs.double_weight + knobs.parity_weight;
          int pick = $urandom_range(total - 1);
          if (pick < int'(knobs.parity_weight)) begin
            parity_class = op_class_e'(parity_turn % 4);
            parity_turn++;
            foreach (env.generators[thread]) env.generators[thread].hold_class[parity_class] = 1'b1;
            goto_state(STRESS_HOLD, cycle);
          end else if (start_ecc(pick < int'(knobs.parity_weight + knobs.double_weight), cycle))
            goto_state(STRESS_SETTLE, cycle);
        end
      end
      STRESS_HOLD: begin
        if (parity_drained(cycle)) begin
          push_parity(cycle);
          goto_state(STRESS_ARMED, cycle);
        end else if (cycle - state_since > 3000) begin
          book.error($sformatf(
                     "partition class %s did not drain for a payload flip", parity_class.name()));
          end_hold();
          goto_state(STRESS_IDLE, cycle);
        end
      end
      STRESS_ARMED: arm_parity(cycle);
      STRESS_SETTLE: begin
        foreach (readers[i]) if (!readers[i].settled) return;
        if (cycle - env.last_flush_cycle < SETTLE_AFTER_FLUSH || env.flush_driven != '0) return;
        readers.delete();
        start_check();
        goto_state(STRESS_CHECK, cycle);
      end
      default: begin
        if (accesses.size() == 0) begin
          next_episode = cycle + $urandom_range(knobs.error_gap_max, knobs.error_gap_min);
          goto_state(STRESS_IDLE, cycle);
        end
      end
    endcase
  endfunction

  function void goto_state(stress_state_e next, int cycle);
    state = next;
    state_since = cycle;
  endfunction

  function bit live_poisoners();
    foreach (poisoners[i]) begin
      rn_uop uop = poisoners[i].uop();
      if (uop == null || !uop.dead() && !uop.retired) return 1'b1;
    end
    return 1'b0;
  endfunction

  // No reader may be killed, so none starts behind a branch that will
  // mispredict
  function bit wrong_path_pending();
    foreach (book.window[i])
    if (book.window[i].thread == flip_thread && book.window[i].fields.br_owner && book.window[i].mispredict
        && !book.window[i].resolved && !book.window[i].dead())
      return 1'b1;
    return 1'b0;
  endfunction

  function int other_source(int avoid[$]);
    int choices[$];
    for (int arch = 1; arch < 32; arch++) begin
      bit taken = 1'b0;
      foreach (avoid[i]) taken |= avoid[i] == arch;
      if (!taken && settled_source(arch) && !pending_read(arch)) choices.push_back(arch);
    end
    if (choices.size() == 0 || $urandom_range(4) == 0) return 0;
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  // A required single-bit case on source 1 that no reader has reached
  function int missing_single_kind();
    if (!cases.exists("single-bit error on a load base")) return READ_LOAD;
    if (!cases.exists("single-bit error on a store address")) return READ_STORE;
    if (!cases.exists("single-bit error on a multiply")) return READ_MUL;
    if (!cases.exists("single-bit error on a branch")) return READ_BRANCH;
    if (!cases.exists("single-bit error on ALU")) return READ_ALU_REG;
    return -1;
  endfunction

  function bit two_sources(read_kind_e kind);
    return !(kind inside {READ_ALU_IMM, READ_JALR, READ_LOAD});
  endfunction

  function rn_instr reader_instr(read_kind_e kind, int rs1, int rs2, int rd, bit mispredict);
    rn_instr item = new();
    case (kind)
      READ_ALU_REG: begin
        item.uop = rn_generator::ALU_OPS[$urandom_range(14)];
        item.rs2 = rs2;
      end
      READ_ALU_IMM: begin
        item.uop = rn_generator::ALU_OPS[$urandom_range(9)];
        if (item.uop inside {UOP_SUB}) item.uop = UOP_ADD;
        item.use_imm = 1'b1;
        item.imm = item.uop inside {UOP_SLL, UOP_SRL, UOP_SRA} ? 32'($urandom_range(63)) :
            rn_generator::imm_value_12($urandom_range(4095));
      end
      READ_BRANCH: begin
        item.uop = rn_generator::BRANCH_OPS[$urandom_range(5)];
        item.rs2 = rs2;
        item.imm = rn_generator::imm_value_12($urandom_range(4095)) << 1;
        if (item.imm == 4) item.imm = 8;
        item.mispredict = mispredict;
      end
      READ_JALR: begin
        item.uop = UOP_JALR;
        item.use_imm = 1'b1;
        item.imm = rn_generator::imm_value_12($urandom_range(4095));
        item.mispredict = mispredict;
      end
      READ_MUL: begin
        item.uop = rn_generator::MUL_OPS[$urandom_range(4)];
        item.rs2 = rs2;
      end
      READ_DIV: begin
        item.uop = rn_generator::DIV_OPS[$urandom_range(7)];
        item.rs2 = rs2;
      end
      READ_LOAD: begin
        item.uop = rn_generator::LOAD_OPS[$urandom_range(6)];
        item.use_imm = 1'b1;
        item.imm = rn_generator::imm_value_12($urandom_range(4095));
      end
      default: begin
        item.uop = rn_generator::STORE_OPS[$urandom_range(3)];
        item.rs2 = rs2;
        item.use_imm = 1'b1;
        item.imm = rn_generator::imm_value_12($urandom_range(4095));
      end
    endcase
    item.rs1 = rs1;
    if (!(kind inside {READ_BRANCH, READ_STORE})) item.rd = rd;
    if (kind == READ_LOAD && item.rd == 0) item.rd = 1;
    return item;
  endfunction

  function rn_stress_reader add_reader(rn_instr item, int uop_index, rn_stress_flip first,
                                       rn_stress_flip second, string what);
    rn_stress_reader reader = new();
    reader.instr = item;
    reader.uop_index = uop_index;
    reader.sources[0] = first;
    reader.sources[1] = second;
    reader.thread = program_thread;
    reader.what = what;
    foreach (reader.sources[s])
    if (reader.sources[s] != null) begin
      reader.sources[s].has_reader = 1'b1;
      reader.sources[s].read = 1'b1;
    end
    if (first != null) first.reader_count++;
    if (second != null && second != first) second.reader_count++;
    readers.push_back(reader);
    if (reader.mcheck()) poisoners.push_back(reader);
    return reader;
  endfunction

  // Flips on settled registers and one reader per single-bit register. A
  // reader that ends in a machine check goes last, so that its flush at
  // the head of the ROB removes nothing the model still waits for.
  function bit start_ecc(bit with_double, int cycle);
    int archs[$];
    rn_stress_flip chosen[$];
    int singles = with_double ? $urandom_range(2) : $urandom_range(3, 1);
    int count = singles + (with_double ? 1 : 0);
    rn_instr items[$];
    int sources[$][2];
    read_kind_e kinds[$];
    int next = 0;
    if (wrong_path_pending() || env.generators[flip_thread].directed.size() > 0) return 1'b0;
    for (int i = 0; i < count; i++) begin
      int arch = pick_flip_arch(archs);
      if (arch < 0) break;
      archs.push_back(arch);
    end
    if (archs.size() < count) return 1'b0;
    for (int i = 0; i < count; i++)
    chosen.push_back(flip_arch(archs[i], with_double && i == count - 1, cycle));

    // Sources of each reader, as flip indices or -1
    while (next < count) begin
      read_kind_e kind = read_kind_e'($urandom_range(7));
      int pair[2] = '{next, -1};
      bit last_two = next == count - 2;
      // The reader of the double-bit register takes every kind in turn. Until
      // a load has completed on a double-bit base, every other turn is a load,
      // because a kill or flush can take the one load turn of a run away.
      if (with_double && next >= count - 2) begin
        kind = read_kind_e'(double_turn % 8);
        if (!cases.exists("double-bit error on a load base") && double_turn % 2 == 1)
          kind = READ_LOAD;
        if (next == count - 2 && !two_sources(kind)) kind = read_kind_e'($urandom_range(7));
        else double_turn++;
      end else if (single_turn++ % 2 == 1) begin
        // Every other single-bit reader takes a kind whose case no reader
        // has reached yet, so that no seed misses one by chance
        int wanted = missing_single_kind();
        if (wanted >= 0) kind = read_kind_e'(wanted);
      end
      next++;
      if (two_sources(kind) && next < count && (last_two && with_double || $urandom_range(1))) begin
        pair[1] = next;
        next++;
      end else if (two_sources(kind) && $urandom_range(5) == 0) begin
        pair[1] = pair[0];
      end
      if (two_sources(kind) && pair[1] >= 0 && pair[1] != pair[0] && $urandom_range(1)) begin
        int swap = pair[0];
        pair[0] = pair[1];
        pair[1] = swap;
      end
      kinds.push_back(kind);
      sources.push_back(pair);
    end

    // Instructions, with the destinations chosen so that no later reader
    // reads them
    foreach (kinds[r]) begin
      int rs[2];
      int avoid[$];
      int rd;
      bit last = r == kinds.size() - 1;
      bit ends_in_mcheck = with_double && last;
      foreach (rs[s]) rs[s] = sources[r][s] >= 0 ? archs[sources[r][s]] : other_source(archs);
      for (int later = r + 1; later < kinds.size(); later++)
      for (int s = 0; s < 2; s++)
      if (sources[later][s] >= 0) avoid.push_back(archs[sources[later][s]]);
      do
      rd = $urandom_range(31, 1);
      while (rd inside {avoid} || ends_in_mcheck && pending_read(
          rd
      ));
      items.push_back(reader_instr(kinds[r], rs[0], rs[1], rd, last && $urandom_range(3) == 0));
    end

    foreach (items[r]) begin
      rn_stress_flip first = sources[r][0] >= 0 ? chosen[sources[r][0]] : null;
      rn_stress_flip second = sources[r][1] >= 0 ? chosen[sources[r][1]] : null;
      string what = $sformatf(
          "%s reading x%0d and x%0d", items[r].uop.name(), items[r].rs1, items[r].rs2
      );
      void'(add(items[r]));
      if (kinds[r] == READ_STORE) begin
        void'(add_reader(items[r], 0, first, null, {what, ", address half"}));
        void'(add_reader(items[r], 1, second, null, {what, ", data half"}));
      end else if (two_sources(kinds[r])) begin
        void'(add_reader(items[r], 0, first, second, what));
      end else begin
        void'(add_reader(items[r], 0, first, null, what));
      end
      if ($urandom_range(2) == 0) group_end();
    end
    return 1'b1;
  endfunction

  // PAYLOAD EPISODE
  // The partition class holds only micro-ops that are gone or out of the
  // partition: completed, removed, or a missed load that the LSU owns
  function bit parity_drained(int cycle);
    foreach (env.generators[thread]) begin
      rn_generator generator = env.generators[thread];
      if (generator.directed.size() > 0) return 1'b0;
      foreach (generator.edge_sequence[i]) begin
        uop_e uop = generator.edge_sequence[i].uop;
        if (uop_class(uop) == parity_class || parity_class == CLASS_STD && uop_is_store(uop))
          return 1'b0;
      end
    end
    foreach (book.window[i]) begin
      rn_uop uop = book.window[i];
      if (uop.op_class != parity_class || uop.completed || uop.dead()) continue;
      if (uop.lsu_owned && uop.last_lsu_request + 5 <= cycle) continue;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function void end_hold();
    foreach (env.generators[thread])
    foreach (env.generators[thread].hold_class[i]) env.generators[thread].hold_class[i] = 1'b0;
  endfunction

  function rn_instr missed_load(int rd, int base, int latency);
    rn_instr item = rn_instr::make(UOP_LD, rd, base, 0, 1'b1, 32'(8 * $urandom_range(255)));
    item.outcome = OUTCOME_MISS;
    item.fill_latency = latency;
    return item;
  endfunction

  // An old missed load holds the ROB head, so every target completes before
  // the first machine-check flush. The targets wait on a second missed load,
  // and a marker selected after them shows that they are written.
  function void push_parity(int cycle);
    int avoid[$];
    int blocker_latency = $urandom_range(90, 50);
    int count = $urandom_range(4, 1);
    int head_dest, blocker_dest;
    void'(add(rn_instr::marker(ITEM_WAIT_BRANCHES)));
    head_dest = other_source(avoid);
    if (head_dest == 0) head_dest = 1;
    avoid.push_back(head_dest);
    do blocker_dest = $urandom_range(31, 1); while (blocker_dest inside {avoid});
    avoid.push_back(blocker_dest);
    parity_head =
        add(missed_load(head_dest, other_source(avoid), blocker_latency + 60 + 10 * count));
    parity_blocker = add(missed_load(blocker_dest, other_source(avoid), blocker_latency));
    group_end();
    for (int i = 0; i < count; i++) begin
      rn_instr item;
      int rd;
      int other = other_source(avoid);
      read_kind_e kind;
      int uop_index = 0;
      do rd = $urandom_range(31, 1); while (rd inside {avoid} || pending_read(rd));
      avoid.push_back(rd);
      case (parity_class)
        CLASS_ALU: kind = read_kind_e'($urandom_range(READ_JALR, READ_ALU_REG));
        CLASS_MDU: kind = $urandom_range(3) == 0 ? READ_DIV : READ_MUL;
        CLASS_AGU: begin
          if (i == 0) begin
            kind = (address_turn % 2 == 0) ? READ_LOAD : READ_STORE;
            address_turn++;
          end else begin
            kind = $urandom_range(1) ? READ_LOAD : READ_STORE;
          end
        end
        default: begin
          kind = READ_STORE;
          uop_index = 1;
        end
      endcase
      if (kind == READ_STORE && uop_index == 1)
        item = reader_instr(kind, other, blocker_dest, rd, 1'b0);
      else item = reader_instr(kind, blocker_dest, other, rd, 1'b0);
      void'(add(item));
      begin
        rn_stress_reader reader = add_reader(
            item, uop_index, null, null, $sformatf("%s target of a payload flip", item.uop.name())
        );
        reader.parity = 1'b1;
        reader.armed  = 1'b0;
        poisoners.push_back(reader);
      end
    end
    group_end();
    if (parity_class == CLASS_ALU) begin
      parity_marker = add(rn_instr::make(UOP_LD, 0, other_source(avoid), 0, 1'b1, 32'd64));
      parity_marker.outcome = OUTCOME_HIT;
      parity_marker.rd = blocker_dest == 1 ? 2 : 1;
      while (parity_marker.rd inside {avoid}) parity_marker.rd++;
    end else begin
      parity_marker = add(rn_instr::make(UOP_AUIPC, 0, 0, 0, 1'b1, 32'h0000_1000));
    end
    group_end();
    parity_deadline = cycle + blocker_latency + 20;
  endfunction

  function bit load_missed(rn_instr item, int cycle);
    rn_uop uop = item.first();
    return uop != null && uop.lsu_owned && uop.last_lsu_request + 5 <= cycle;
  endfunction

  function void arm_parity(int cycle);
    rn_uop blocker = parity_blocker.first();
    rn_uop marker = parity_marker.first();
    bit ready = load_missed(
        parity_head, cycle
    ) && load_missed(
        parity_blocker, cycle
    ) && marker != null && (marker.pc_requests > 0 || marker.lsu_requests > 0);
    bit lost = cycle > parity_deadline || parity_head.first() != null && parity_head.first().dead()
        || blocker != null && (blocker.dead() || blocker.fill_taken_cycle >= 0);
    foreach (readers[i]) begin
      rn_uop uop = readers[i].uop();
      ready &= uop != null && uop.dispatched;
      lost |= uop != null && uop.dead();
    end

    // The fill of the blocker must not be offered before the flip lands
    if (ready) begin
      bit later = 1'b0;
      foreach (env.lsu.fills[i])
      if (env.lsu.fills[i].uop == blocker && env.lsu.fills[i].ready_cycle >= cycle + 3)
        later = 1'b1;
      ready = later;
    end

    if (ready && !lost) begin
      case (parity_class)
        CLASS_ALU: for (int part = 0; part < NUM_ALU; part++) flip_payload(part);
        CLASS_MDU: flip_payload(PART_MDU);
        CLASS_AGU: begin
          flip_payload(PART_AGU0);
          flip_payload(PART_AGU1);
        end
        default:   flip_payload(PART_STD);
      endcase
      foreach (readers[i]) readers[i].armed = 1'b1;
      end_hold();
      goto_state(STRESS_SETTLE, cycle);
    end else if (lost) begin
      foreach (readers[i]) readers[i].dropped = 1'b1;
      cases["payload flip given up"]++;
      end_hold();
      goto_state(STRESS_SETTLE, cycle);
    end
  endfunction

  function void flip_payload(int part);
    env.backdoor.flip_payload_bit(part, $urandom_range(PAYLOAD_W - 1));
  endfunction

  // APB CHECKS
  function rn_apb_access queue_access(bit write, logic [APB_ADDR_W-1:0] addr,
                                      logic [APB_DATA_W-1:0] wdata = '0);
    rn_apb_access access = new();
    access.write = write;
    access.addr  = addr;
    access.wdata = wdata;
    env.apb_queue.push_back(access);
    accesses.push_back(access);
    return access;
  endfunction

  function void start_check();
    bit wrote = 1'b0;
    void'(queue_access(1'b0, CNT_CORR));
    void'(queue_access(1'b0, CNT_UNCORR));
    void'(queue_access(1'b0, CNT_PARITY));
    void'(queue_access(1'b0, STATUS));
    void'(queue_access(1'b0, LOG_INFO));
    void'(queue_access(1'b0, LOG_DATA));
    if ($urandom_range(1)) begin
      void'(queue_access(
          1'b1, $urandom_range(1) ? LOG_CLEAR : STATUS, 32'h100 >> ($urandom_range(1) * 8)
      ));
      wrote = 1'b1;
    end
    if ($urandom_range(3) == 0) begin
      void'(queue_access(1'b1, STATUS, 32'($urandom_range(15))));
      wrote = 1'b1;
    end
    // A counter known only as a range is cleared more often
    for (int counter = 0; counter < 3; counter++)
    if ($urandom_range(
            5
        ) == 0 || model.count_low[counter] != model.count_high[counter] && $urandom_range(
            1
        )) begin
      void'(queue_access(1'b1, CNT_CORR + 12'(4 * counter), $urandom()));
      wrote = 1'b1;
    end
    if ($urandom_range(7) == 0) void'(queue_access(1'b1, CTRL, 32'($urandom_range(15))));
    if (wrote) void'(queue_access(1'b0, STATUS));
  endfunction

  function void run_accesses(int cycle);
    while (accesses.size() > 0 && accesses[0].done) begin
      rn_apb_access access = accesses.pop_front();
      book.note($sformatf(
                "APB %s %h data %h",
                access.write ? "write" : "read",
                access.addr,
                access.write ? access.wdata : access.rdata
                ));
      if (access.slverr) book.error($sformatf("APB access to %h ends with pslverr", access.addr));
      if (access.write) begin
        case (access.addr)
          CTRL: model.ctrl = access.wdata[3:0];
          STATUS: model.write_status(access.wdata);
          LOG_CLEAR: if (access.wdata[0]) model.clear_log();
          default: model.clear_counter((access.addr - CNT_CORR) / 4);
        endcase
        continue;
      end
      case (access.addr)
        CNT_CORR: model.check_counter(0, access.rdata, "CNT_CORR");
        CNT_UNCORR: model.check_counter(1, access.rdata, "CNT_UNCORR");
        CNT_PARITY: model.check_counter(2, access.rdata, "CNT_PARITY");
        STATUS: begin
          if (access.done_cycle != cycle) book.error("testbench: STATUS read checked late");
          model.check_status(access.rdata, env.sample_irq);
        end
        LOG_INFO: model.check_log_info(access.rdata);
        default: model.check_log_data(access.rdata);
      endcase
    end
  endfunction

  // END OF TEST
  virtual function void final_check();
    string required[$] = '{
        "single-bit error on ALU",
        "single-bit error on a branch",
        "single-bit error on a multiply",
        "single-bit error on a load base",
        "single-bit error on a store address",
        "single-bit error on store data",
        "double-bit error on ALU",
        "double-bit error on a load base",
        "single-bit errors in two registers of one micro-op",
        "single-bit error beside a double-bit one",
        "single-bit error on a value written by a replayed load",
        "parity error on ALU",
        "parity error on a multiply",
        "parity error on a load base",
        "parity error on store data",
        "flip on a register in flight",
        "flip that no micro-op reads",
        "scrub seen in the register file",
        "fill at the earliest notice",
        "fill after 60 cycles or more"
    };
    foreach (cases[name]) $display("RN_INFO case %s: %0d", name, cases[name]);
    $display(
        "RN_INFO APB counter reads exact %0d, as a range %0d; log reads with one candidate %0d",
        model.exact_counter_reads, model.range_counter_reads, model.exact_log_reads);
    $display("RN_INFO fill notices refused %0d", fill_refusals);
    foreach (required[i]) require(cases.exists(required[i]), required[i]);
    require(book.retired >= RETIRE_TARGET, $sformatf("%0d retired micro-ops", RETIRE_TARGET));
    require(env.lsu.misses > 0 && env.lsu.replays > 0, "load misses and forwarding replays");
    require(book.mispredicts[0] > 0 && book.mispredicts[1] > 0, "mispredicts on both branch ALUs");
    require(book.flushes > env.rob.mcheck_flushes, "a flush requested by the ROB model at random");
    require(env.rob.mcheck_flushes > 0, "a machine-check flush");
    require(book.stall_cycles > 0, "a group that waits for dispatch");
    require(fill_refusals > 0, "a fill notice refused");
    require(model.exact_counter_reads > 0 && model.exact_log_reads > 0,
            "counter and log reads with exact expectations");
    require_fp_traffic();
    env.figure("stress_scrub_latency_cycles", real'(worst_scrub), "cycles");
  endfunction
endclass

function automatic rn_test create_stress_test(string name, rn_env env);
  case (name)
    "stress": begin
      rn_test_stress test = new(env);
      return test;
    end
    default: return create_scrub_test(name, env);
  endcase
endfunction
