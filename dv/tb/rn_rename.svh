// SHARED REGISTERS AND BRANCH TAGS
// Both threads draw from one free list per register file, and branch tags
// are unique across both, so the cluster applies kill and clear without a
// thread. Integer tags have the class bit clear and FP tags have it set.
class rn_rename_pool;
  rn_knobs knobs;
  preg_t free_list[$];
  preg_t fp_free_list[$];
  br_mask_t tags_busy;
  int tag_thread[BR_MASK_W];

  function new(rn_knobs knobs);
    this.knobs = knobs;
  endfunction

  function void reset();
    free_list.delete();
    fp_free_list.delete();
    for (int index = 1; index < NUM_PREGS; index++) free_list.push_back(int_tag(preg_idx_t'(index)));
    for (int index = 0; index < NUM_FP_PREGS; index++)
      fp_free_list.push_back(fp_tag(preg_idx_t'(index)));
    free_list.shuffle();
    fp_free_list.shuffle();
    tags_busy = '0;
    foreach (tag_thread[i]) tag_thread[i] = -1;
  endfunction

  function void free_preg(preg_t tag);
    if (tag == '0) return;
    if (tag_is_fp(tag)) begin
      if (knobs.preg_lifo) fp_free_list.push_front(tag);
      else fp_free_list.push_back(tag);
    end else if (knobs.preg_lifo) free_list.push_front(tag);
    else free_list.push_back(tag);
  endfunction

  function int free_count(bit fp);
    return fp ? fp_free_list.size() : free_list.size();
  endfunction

  function int alloc_tag(int thread);
    int choices[$];
    int tag;
    for (int i = 0; i < BR_MASK_W; i++) if (!tags_busy[i]) choices.push_back(i);
    if (choices.size() == 0) return -1;
    tag = knobs.tag_lowest ? choices[0] : choices[$urandom_range(choices.size()-1)];
    tags_busy[tag] = 1'b1;
    tag_thread[tag] = thread;
    return tag;
  endfunction

  function void free_tags(br_mask_t mask);
    for (int tag = 0; tag < BR_MASK_W; tag++)
    if (mask[tag]) begin
      tags_busy[tag]  = 1'b0;
      tag_thread[tag] = -1;
    end
  endfunction

  function br_mask_t tags_of(int thread);
    br_mask_t mask = '0;
    for (int tag = 0; tag < BR_MASK_W; tag++)
    mask[tag] = tags_busy[tag] && tag_thread[tag] == thread;
    return mask;
  endfunction
endclass

// INTERLEAVE
// With two threads each rename keeps a formed group, and every cycle one of
// them is offered, drawn among the threads whose ready bit was high.
class rn_interleave;
  int thread1_pct = 50;
  int unsigned state = 1;  // own generator, so a test can repeat a run's choices
  int order[$];  // threads of the next groups taken, set by a test

  function void randomize_weight();
    thread1_pct = $urandom_range(90, 10);
    reseed($urandom());
  endfunction

  function void reseed(int unsigned seed);
    state = seed;
  endfunction

  function string describe();
    return $sformatf("random among ready threads, thread 1 %0d%%", thread1_pct);
  endfunction

  // While a test has given an order, only the thread at its head is offered,
  // and no group at all while that thread holds none. A flush does not clear
  // the order, so a test must not give one across a flush.
  function int pick(int threads[$]);
    if (order.size() > 0) begin
      foreach (threads[i]) if (threads[i] == order[0]) return threads[i];
      return -1;
    end
    if (threads.size() == 1) return threads[0];
    state = state * 32'd1664525 + 32'd1013904223;
    return (state >> 16) % 100 < thread1_pct ? threads[1] : threads[0];
  endfunction

  function void taken(int thread);
    if (order.size() > 0 && order[0] == thread) void'(order.pop_front());
  endfunction
endclass

// RENAME MODEL
// One per thread: its own map, ROB indices and branch tags
class rn_rename;
  localparam int ROB_ENTRIES_TB = 1 << ROB_IDX_W;

  int thread;
  rn_book book;
  rn_knobs knobs;
  rn_ref_model ref_model;
  rn_generator generator;
  rn_rename_pool pool;

  preg_t map[NUM_ARCH];  // x0 to x31, then f0 to f31
  rn_uop producer[NUM_ARCH];
  br_mask_t tags_busy;  // this thread's unresolved branches
  int rob_head;
  int rob_count;
  bit mapped;  // holds its 31 integer and 32 FP architectural registers

  rn_uop held[$];
  dsp_group_t group;
  bit offering;
  bit paused;
  int wait_until;
  int last_take = -1;
  int take_history[$];  // cycles of the last two takes, newest first
  int takes;
  int kill_takes;
  preg_t prefer_dest[$];  // free registers a test wants handed out first

  function new(int thread, rn_book book, rn_knobs knobs, rn_ref_model ref_model,
               rn_generator generator, rn_rename_pool pool);
    this.thread = thread;
    this.book = book;
    this.knobs = knobs;
    this.ref_model = ref_model;
    this.generator = generator;
    this.pool = pool;
  endfunction

  // The starting map is taken from the shuffled free lists, so the first
  // groups after reset read registers all over both files. Every register
  // reads zero then, which the reference model assumes.
  function void reset(bit take_map);
    map[0] = '0;
    producer[0] = null;
    for (int arch = 1; arch < NUM_ARCH; arch++) begin
      if (!take_map) map[arch] = '0;
      else if (arch < FP_ARCH_BASE) map[arch] = pool.free_list.pop_front();
      else map[arch] = pool.fp_free_list.pop_front();
      producer[arch] = null;
    end
    mapped = take_map;
    tags_busy = '0;
    // A thread that is off draws nothing, so one-thread runs keep their seeds
    rob_head = take_map ? $urandom_range(ROB_ENTRIES_TB - 1) : 0;
    rob_count = 0;
    held.delete();
    prefer_dest.delete();
    group = '0;
    offering = 1'b0;
    wait_until = 0;
    ref_model.reset();
    generator.reset();
  endfunction

  function void free_preg(preg_t tag);
    pool.free_preg(tag);
  endfunction

  // A preferred register of the other class stays in the queue
  function preg_t take_dest(bit fp);
    foreach (prefer_dest[j])
    if (tag_is_fp(prefer_dest[j]) == fp) begin
      preg_t tag = prefer_dest[j];
      prefer_dest.delete(j);
      if (fp) begin
        foreach (pool.fp_free_list[i])
        if (pool.fp_free_list[i] == tag) begin
          pool.fp_free_list.delete(i);
          return tag;
        end
      end else begin
        foreach (pool.free_list[i])
        if (pool.free_list[i] == tag) begin
          pool.free_list.delete(i);
          return tag;
        end
      end
      break;
    end
    return fp ? pool.fp_free_list.pop_front() : pool.free_list.pop_front();
  endfunction

  function bit writes_dest(rn_instr instr);
    return instr.dest_reg() != 0;
  endfunction

  function bit fits(rn_instr instr);
    if (rob_count >= int'(knobs.rob_size)) return 1'b0;
    if (writes_dest(instr) && pool.free_count(uop_writes_fp(instr.uop)) == 0) return 1'b0;
    if ((uop_is_branch(instr.uop) || uop_is_jump(instr.uop)) && pool.tags_busy == '1) return 1'b0;
    return 1'b1;
  endfunction

  function bit can_offer(int next_cycle);
    return mapped && held.size() == 0 && !paused && next_cycle >= wait_until;
  endfunction

  // GROUP FORMING
  function void form_group(int next_cycle);
    int slot = 0;
    int third_sources = 0;  // at most two ops of a group have one
    bit from_random;
    if (!can_offer(next_cycle)) return;
    if (generator.directed.size() == 0 && $urandom_range(99) >= knobs.offer_pct) return;
    group = '0;
    while (slot < DISPATCH_WIDTH) begin
      rn_instr item = generator.peek();
      if (item == null) break;
      from_random = generator.directed.size() == 0;
      if (item.kind == ITEM_GROUP_END) begin
        generator.pop();
        if (slot > 0) break;
      end else if (item.kind == ITEM_HOLE) begin
        generator.pop();
        slot++;
      end else if (item.kind == ITEM_WAIT_CYCLES) begin
        if (slot > 0) break;
        generator.pop();
        wait_until = next_cycle + item.wait_cycles;
        break;
      end else if (item.kind == ITEM_WAIT_IDLE) begin
        if (slot > 0 || book.first_index(thread) >= 0) break;
        generator.pop();
      end else if (item.kind == ITEM_WAIT_BRANCHES) begin
        if (slot > 0 || tags_busy != '0) break;
        generator.pop();
      end else begin
        int need = uop_is_store(item.uop) ? 2 : 1;
        bit third = item.source_reg(2) != 0;
        if (from_random && slot > 0 && $urandom_range(99) < knobs.hole_pct) slot++;
        if (slot + need > DISPATCH_WIDTH || !fits(item)) break;
        if (third && third_sources == 2) break;
        third_sources += third;
        generator.pop();
        rename_instr(item, slot);
        slot += need;
      end
    end
    offering = held.size() > 0;
  endfunction

  function void rename_instr(rn_instr instr, int slot);
    rn_uop uops[$];
    int rob_idx = (rob_head + rob_count) % ROB_ENTRIES_TB;
    ref_model.execute(instr, uops);
    generator.note_renamed(instr);
    rob_count++;
    foreach (uops[i]) begin
      rn_uop uop = uops[i];
      int sources[MAX_SRC] = '{0, 0, 0};
      uop.seq = book.next_seq++;
      uop.thread = thread;
      uop.fields.thread = thread_t'(thread);
      uop.fields.rob_idx = rob_idx_t'(rob_idx);
      uop.fields.br_mask = tags_busy;

      // Sources. Store data reads the instruction's second source.
      if (uop.is_std()) begin
        sources[0] = instr.source_reg(1);
      end else if (uop.is_sta()) begin
        sources[0] = instr.source_reg(0);
      end else begin
        foreach (sources[k]) sources[k] = instr.source_reg(k);
      end
      uop.fields.src1_tag = map[sources[0]];
      uop.fields.src2_tag = map[sources[1]];
      uop.fields.src3_tag = map[sources[2]];
      foreach (sources[k]) uop.producers[k] = sources[k] != 0 ? producer[sources[k]] : null;

      // Destination
      if (uop.arch_dest != 0) begin
        uop.old_preg = map[uop.arch_dest];
        uop.old_producer = producer[uop.arch_dest];
        uop.fields.dest_tag = take_dest(uop.dest_fp);
        map[uop.arch_dest] = uop.fields.dest_tag;
        producer[uop.arch_dest] = uop;
      end

      // Branch tag
      if (uop_is_branch(instr.uop) || uop_is_jump(instr.uop)) begin
        int tag = pool.alloc_tag(thread);
        uop.fields.br_owner = 1'b1;
        uop.fields.br_tag = br_tag_t'(tag);
        uop.tag_live = 1'b1;
        tags_busy[tag] = 1'b1;
      end

      instr.uops.push_back(uop);
      group[slot+i] = uop.fields;
      held.push_back(uop);
      book.window.push_back(uop);
      book.enter(uop);
    end
  endfunction

  function void refresh_group();
    dsp_group_t fresh = '0;
    int slot;
    foreach (held[i]) begin
      for (slot = 0; slot < DISPATCH_WIDTH; slot++)
      if (group[slot].valid && group[slot].rob_idx == held[i].fields.rob_idx
            && group[slot].part == held[i].fields.part)
        break;
      if (slot < DISPATCH_WIDTH) fresh[slot] = held[i].fields;
    end
    group = fresh;
    offering = held.size() > 0;
  endfunction

  // HANDSHAKE
  function void take(int cycle, br_mask_t kill, br_mask_t clear);
    foreach (held[i]) begin
      book.note($sformatf(
                "dispatch %s src %0d %0d",
                held[i].describe(),
                held[i].fields.src1_tag,
                held[i].fields.src2_tag
                ));
      held[i].dispatched = 1'b1;
      held[i].dispatch_cycle = cycle;
      book.dispatched++;
      book.thread_dispatched[thread]++;
    end
    if (kill != '0) book.kill_cycle_takes++;
    if (clear != '0) book.clear_cycle_takes++;
    book.thread_groups[thread]++;
    held.delete();
    group = '0;
    offering = 1'b0;
    last_take = cycle;
    take_history.push_front(cycle);
    if (take_history.size() > 2) void'(take_history.pop_back());
    takes++;
  endfunction

  // RECOVERY
  // The masks given here hold only this thread's tags.
  function void apply_clear(br_mask_t clear);
    if (clear == '0) return;
    foreach (book.window[i]) begin
      if (book.window[i].thread != thread) continue;
      book.window[i].fields.br_mask &= ~clear;
      if (book.window[i].tag_live && clear[book.window[i].fields.br_tag])
        book.window[i].tag_live = 1'b0;
    end
    tags_busy &= ~clear;
    pool.free_tags(clear);
    refresh_group();
  endfunction

  // A held group is younger than the killed branch, so it is withdrawn and
  // the correct path is offered from the next cycle.
  function void apply_kill(br_mask_t kill);
    rn_uop owner = null;
    int first = -1;
    if (kill == '0) return;
    foreach (book.window[i]) begin
      if (book.window[i].thread != thread) continue;
      if (owner == null && book.window[i].tag_live && kill[book.window[i].fields.br_tag])
        owner = book.window[i];
      if (first < 0 && (book.window[i].fields.br_mask & kill) != '0) first = i;
    end
    if (owner == null) begin
      book.error($sformatf("kill mask %h names no unresolved branch of thread %0d", kill, thread));
      return;
    end
    if (first >= 0) begin
      for (int i = first; i < book.window.size(); i++)
      if (book.window[i].thread == thread && (book.window[i].fields.br_mask & kill) == '0)
        book.error($sformatf(
                   "testbench: %s is younger than a killed branch but keeps its mask",
                   book.window[i].describe()
                   ));
      rollback(first, 1'b0);
    end
    foreach (book.window[i])
    if (book.window[i].thread == thread && book.window[i].tag_live
        && kill[book.window[i].fields.br_tag])
      book.window[i].tag_live = 1'b0;
    tags_busy &= ~kill;
    pool.free_tags(kill);
    ref_model.pc = owner.next_pc;
    generator.drop_shadow();
    refresh_group();
  endfunction

  // Back to the retired state. Registers and tags freed here go to groups
  // formed from now on, which the cluster takes from F + 2 at the earliest.
  function void flush();
    xdata_t restart = ref_model.pc;
    rn_uop oldest = book.oldest(thread);
    if (oldest != null) restart = oldest.pc;
    rollback(0, 1'b1);
    generator.drop_shadow();
    pool.free_tags(tags_busy);
    tags_busy = '0;
    ref_model.pc = restart;
    held.delete();
    group = '0;
    offering = 1'b0;
  endfunction

  function void rollback(int first, bit by_flush);
    for (int index = book.window.size() - 1; index >= first; index--) begin
      rn_uop uop = book.window[index];
      if (uop.thread != thread) continue;
      book.window.delete(index);
      ref_model.undo(uop);
      if (uop.arch_dest != 0) begin
        map[uop.arch_dest] = uop.old_preg;
        producer[uop.arch_dest] = uop.old_producer;
        free_preg(uop.fields.dest_tag);
      end
      if (uop.tag_live) begin
        tags_busy[uop.fields.br_tag] = 1'b0;
        pool.free_tags(br_mask_t'(1) << uop.fields.br_tag);
        uop.tag_live = 1'b0;
      end
      if (uop.fields.part == 1'b0) rob_count--;
      if (by_flush) begin
        uop.flushed = 1'b1;
        book.flushed++;
        book.thread_flushed[thread]++;
      end else begin
        uop.killed = 1'b1;
        book.killed++;
        book.thread_killed[thread]++;
      end
      book.leave(uop);
      foreach (held[i])
      if (held[i] == uop) begin
        held.delete(i);
        break;
      end
    end
  endfunction

  function void retire(rn_uop uop);
    if (uop.arch_dest != 0) free_preg(uop.old_preg);
    if (uop.fields.part == 1'b0) begin
      rob_head = (rob_head + 1) % ROB_ENTRIES_TB;
      rob_count--;
    end
    uop.retired = 1'b1;
    book.leave(uop);
  endfunction
endclass
