// RENAME MODEL
class rn_rename;
  localparam int ROB_ENTRIES_TB = 1 << ROB_IDX_W;

  rn_book book;
  rn_ref_model ref_model;
  rn_generator generator;

  preg_t map[32];
  rn_uop producer[32];
  preg_t free_list[$];
  br_mask_t tags_busy;
  int rob_head;
  int rob_count;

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

  function new(rn_book book, rn_ref_model ref_model, rn_generator generator);
    this.book = book;
    this.ref_model = ref_model;
    this.generator = generator;
  endfunction

  // The starting map is a random permutation, so the first groups after
  // reset read registers all over the file.
  function void reset();
    preg_t pool[$];
    for (int tag = 1; tag < NUM_PREGS; tag++) pool.push_back(preg_t'(tag));
    pool.shuffle();
    map[0] = '0;
    producer[0] = null;
    for (int arch = 1; arch < 32; arch++) begin
      map[arch] = pool.pop_front();
      producer[arch] = null;
    end
    free_list = pool;
    tags_busy = '0;
    rob_head  = $urandom_range(ROB_ENTRIES_TB - 1);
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
    if (tag == '0) return;
    if (book.knobs.preg_lifo) free_list.push_front(tag);
    else free_list.push_back(tag);
  endfunction

  function preg_t take_dest();
    while (prefer_dest.size() > 0) begin
      preg_t tag = prefer_dest.pop_front();
      foreach (free_list[i])
      if (free_list[i] == tag) begin
        free_list.delete(i);
        return tag;
      end
    end
    return free_list.pop_front();
  endfunction

  function int alloc_tag();
    int choices[$];
    for (int tag = 0; tag < BR_MASK_W; tag++) if (!tags_busy[tag]) choices.push_back(tag);
    if (choices.size() == 0) return -1;
    if (book.knobs.tag_lowest) return choices[0];
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  function bit writes_dest(rn_instr instr);
    return instr.rd != 0 && !uop_is_branch(instr.uop) && !uop_is_store(instr.uop);
  endfunction

  function bit fits(rn_instr instr);
    if (rob_count >= int'(book.knobs.rob_size)) return 1'b0;
    if (writes_dest(instr) && free_list.size() == 0) return 1'b0;
    if ((uop_is_branch(instr.uop) || uop_is_jump(instr.uop)) && tags_busy == '1) return 1'b0;
    return 1'b1;
  endfunction

  // GROUP FORMING
  function void form_group(int next_cycle);
    int slot = 0;
    bit from_random;
    if (held.size() > 0 || paused || next_cycle < wait_until) return;
    if (generator.directed.size() == 0 && $urandom_range(99) >= book.knobs.offer_pct) return;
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
        if (slot > 0 || book.window.size() > 0) break;
        generator.pop();
      end else if (item.kind == ITEM_WAIT_BRANCHES) begin
        if (slot > 0 || tags_busy != '0) break;
        generator.pop();
      end else begin
        int need = uop_is_store(item.uop) ? 2 : 1;
        if (from_random && slot > 0 && $urandom_range(99) < book.knobs.hole_pct) slot++;
        if (slot + need > DISPATCH_WIDTH || !fits(item)) break;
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
      int source1 = 0;
      int source2 = 0;
      uop.seq = book.next_seq++;
      uop.fields.rob_idx = rob_idx_t'(rob_idx);
      uop.fields.br_mask = tags_busy;

      // Sources
      if (uop.is_std()) begin
        source1 = instr.rs2;
      end else if (instr.uop inside {UOP_JAL, UOP_AUIPC}) begin
        source1 = 0;
      end else begin
        source1 = instr.rs1;
        if (!instr.use_imm && !uop.is_sta() && !uop_is_load(instr.uop) && instr.uop != UOP_JALR)
          source2 = instr.rs2;
      end
      uop.fields.src1_tag = map[source1];
      uop.fields.src2_tag = map[source2];
      uop.producers[0] = source1 != 0 ? producer[source1] : null;
      uop.producers[1] = source2 != 0 ? producer[source2] : null;

      // Destination
      if (uop.arch_dest != 0) begin
        uop.old_preg = map[uop.arch_dest];
        uop.old_producer = producer[uop.arch_dest];
        uop.fields.dest_tag = take_dest();
        map[uop.arch_dest] = uop.fields.dest_tag;
        producer[uop.arch_dest] = uop;
      end

      // Branch tag
      if (uop_is_branch(instr.uop) || uop_is_jump(instr.uop)) begin
        int tag = alloc_tag();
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
    end
    if (kill != '0) book.kill_cycle_takes++;
    if (clear != '0) book.clear_cycle_takes++;
    held.delete();
    group = '0;
    offering = 1'b0;
    last_take = cycle;
    take_history.push_front(cycle);
    if (take_history.size() > 2) void'(take_history.pop_back());
    takes++;
  endfunction

  // RECOVERY
  function void apply_clear(br_mask_t clear);
    if (clear == '0) return;
    foreach (book.window[i]) begin
      book.window[i].fields.br_mask &= ~clear;
      if (book.window[i].tag_live && clear[book.window[i].fields.br_tag])
        book.window[i].tag_live = 1'b0;
    end
    tags_busy &= ~clear;
    refresh_group();
  endfunction

  // A held group is younger than the killed branch, so it is withdrawn and
  // the correct path is offered from the next cycle.
  function void apply_kill(br_mask_t kill);
    rn_uop owner = null;
    int first = -1;
    if (kill == '0) return;
    foreach (book.window[i]) begin
      if (owner == null && book.window[i].tag_live && kill[book.window[i].fields.br_tag])
        owner = book.window[i];
      if (first < 0 && (book.window[i].fields.br_mask & kill) != '0) first = i;
    end
    if (owner == null) begin
      book.error($sformatf("kill mask %h names no unresolved branch", kill));
      return;
    end
    if (first >= 0) begin
      for (int i = first; i < book.window.size(); i++)
      if ((book.window[i].fields.br_mask & kill) == '0)
        book.error($sformatf(
                   "testbench: %s is younger than a killed branch but keeps its mask",
                   book.window[i].describe()
                   ));
      rollback(first, 1'b0);
    end
    foreach (book.window[i])
    if (book.window[i].tag_live && kill[book.window[i].fields.br_tag])
      book.window[i].tag_live = 1'b0;
    tags_busy &= ~kill;
    ref_model.pc = owner.next_pc;
    generator.drop_shadow();
    refresh_group();
  endfunction

  function void flush();
    xdata_t restart = ref_model.pc;
    if (book.window.size() > 0) restart = book.window[0].pc;
    rollback(0, 1'b1);
    generator.drop_shadow();
    tags_busy = '0;
    ref_model.pc = restart;
    held.delete();
    group = '0;
    offering = 1'b0;
  endfunction

  function void rollback(int first, bit by_flush);
    while (book.window.size() > first) begin
      rn_uop uop = book.window.pop_back();
      ref_model.undo(uop);
      if (uop.arch_dest != 0) begin
        map[uop.arch_dest] = uop.old_preg;
        producer[uop.arch_dest] = uop.old_producer;
        free_preg(uop.fields.dest_tag);
      end
      if (uop.tag_live) begin
        tags_busy[uop.fields.br_tag] = 1'b0;
        uop.tag_live = 1'b0;
      end
      if (uop.fields.part == 1'b0) rob_count--;
      if (by_flush) begin
        uop.flushed = 1'b1;
        book.flushed++;
      end else begin
        uop.killed = 1'b1;
        book.killed++;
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
