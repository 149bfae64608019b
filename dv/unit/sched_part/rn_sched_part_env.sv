module rn_sched_part_env
  import rn_pkg::*;
  import rn_sched_part_tb_pkg::*;
#(
    parameter int        ENV_ID      = 0,
    parameter int        PART_ID     = 0,
    parameter op_class_e PART_CLASS  = CLASS_ALU,
    parameter int        NUM_ENTRIES = 24,
    parameter int        NUM_SRC     = 2
) (
    input  logic clk,
    input  logic rst_n,
    input  int   seed,
    input  int   num_cycles,
    output logic done,
    output int   errors
);

  localparam bit IS_ALU = (PART_CLASS == CLASS_ALU);
  localparam int TAG_POOL = 7;  // random tags stay in 1..TAG_POOL of each class so that buses hit often
  localparam preg_t DIRECTED_TAG = preg_t'(2 * TAG_POOL);  // directed tags sit above the pool

  // DUT
  part_in_t                   stim;
  part_in_t                   dut_in;
  sel_t                       prt_port_sel;
  bus_t                       prt_bus_launch;
  bus_t [NUM_BUS_COPIES-1:1]  prt_bus_launch_copy;
  logic     [MAX_ENTRIES-1:0] prt_dsp_valid_vec;
  logic     [    ENT_IDX_W:0] prt_dsp_free_count;
  ent_count_t [NUM_THREADS-1:0] prt_dsp_thread_count;
  ent_count_t prt_rpl_kept_count;
  logic prt_rpl_fresh;

  always_comb begin
    dut_in = stim;
    if (IS_ALU) dut_in.bus[IS_ALU?PART_ID : 0] = prt_bus_launch;
  end

  rn_sched_part #(
      .PART_ID    (PART_ID),
      .PART_CLASS (PART_CLASS),
      .NUM_ENTRIES(NUM_ENTRIES),
      .NUM_SRC    (NUM_SRC)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .rob_all_flush     (dut_in.flush),
      .rob_ent_flush     ({((NUM_ENTRIES + FLUSH_GROUP - 1) / FLUSH_GROUP){dut_in.flush}}),
      .rcv_all_kill_mask (dut_in.kill),
      .rcv_all_clear_mask(dut_in.clear),
      .rpl_all_cancel    (dut_in.cancel),
      .rpl_all_confirm   (dut_in.confirm),
      .rpl_prt_epoch     (dut_in.epoch),
      .wkup_bus          (dut_in.bus),
      .dsp_prt_write     (dut_in.write),
      .port_prt_open     (dut_in.open),
      .port_prt_release  (dut_in.rel),
      .port_prt_revert   (dut_in.revert),
      .port_prt_hold     (dut_in.hold),
      .prf_prt_scrub_notice(dut_in.scrub),
      .prf_prt_fp_scrub_notice(dut_in.fp_scrub),
      .prt_port_sel      (prt_port_sel),
      .prt_bus_launch    (prt_bus_launch),
      .prt_bus_launch_copy(prt_bus_launch_copy),
      .prt_dsp_valid_vec (prt_dsp_valid_vec),
      .prt_dsp_free_count(prt_dsp_free_count),
      .prt_dsp_thread_count(prt_dsp_thread_count),
      .prt_rpl_kept_count(prt_rpl_kept_count),
      .prt_rpl_fresh(prt_rpl_fresh)
  );

  // MODEL AND COMPARISON
  rn_sched_part_model model;
  int                 cycle;
  sel_t               last_sel;  // grant seen in the last compared cycle

  initial begin
    model  = new(NUM_ENTRIES, PART_CLASS, PART_ID, NUM_SRC);
    errors = 0;
    cycle  = 0;
  end

  task automatic fail(string what);
    errors++;
    $error("env %0d (class %0d, %0d entries, %0d sources) cycle %0d: %s", ENV_ID, PART_CLASS,
           NUM_ENTRIES, NUM_SRC, cycle, what);
  endtask

  always @(negedge clk) begin
    cycle++;
    if (!rst_n) begin
      model.reset();
      last_sel = '0;
    end else begin
      if (prt_dsp_valid_vec !== model.valid_vec()) begin
        fail($sformatf("valid vector %h, model %h", prt_dsp_valid_vec, model.valid_vec()));
      end
      if (int'(prt_dsp_free_count) != model.free_count()) begin
        fail($sformatf("free count %0d, model %0d", prt_dsp_free_count, model.free_count()));
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (int'(prt_dsp_thread_count[t]) != model.thread_count(t)) begin
          fail($sformatf("thread %0d count %0d, model %0d", t, prt_dsp_thread_count[t],
                         model.thread_count(t)));
        end
      end
      if (int'(prt_rpl_kept_count) != model.kept_count()) begin
        fail($sformatf("kept count %0d, model %0d", prt_rpl_kept_count, model.kept_count()));
      end
      if (prt_rpl_fresh !== model.any_fresh()) begin
        fail($sformatf("fresh output %b, model %b", prt_rpl_fresh, model.any_fresh()));
      end
      // tag and shadow of an idle bus are free
      if (prt_bus_launch.valid !== model.launch.valid ||
          (model.launch.valid && prt_bus_launch !== model.launch)) begin
        fail($sformatf("bus launch %h, model %h", prt_bus_launch, model.launch));
      end
      model.evaluate(dut_in);
      if (prt_port_sel.valid !== model.expected.valid) begin
        fail($sformatf(
             "grant valid %b, model %b (model entry %0d)",
             prt_port_sel.valid,
             model.expected.valid,
             model.expected.idx
             ));
      end else if (model.expected.valid && prt_port_sel !== model.expected) begin
        fail($sformatf("grant %p, model %p", prt_port_sel, model.expected));
      end
      last_sel = prt_port_sel;
      model.advance(dut_in);
    end
  end

  // STIMULUS HELPERS
  int cycle_count;

  function automatic epoch_t epoch_now();
    return epoch_t'(1 << (cycle_count % NUM_EPOCHS));
  endfunction

  function automatic part_in_t idle_in();
    part_in_t in;
    in       = '0;
    in.epoch = epoch_now();
    in.open  = '1;
    return in;
  endfunction

  function automatic int chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // Both classes, with indices that meet, so that a compare without the class bit would
  // wake the wrong source
  function automatic preg_t pool_tag();
    if (chance(50)) return fp_tag(preg_idx_t'($urandom % TAG_POOL));
    return int_tag(preg_idx_t'(1 + ($urandom % TAG_POOL)));
  endfunction

  function automatic shadow_t random_shadow();
    if (chance(60)) return '0;
    return shadow_t'(1) << ($urandom % SHADOW_W);
  endfunction

  function automatic br_mask_t random_mask();
    br_mask_t mask;
    mask = '0;
    for (int b = 0; b < 4; b++) if (chance(20)) mask[b] = 1'b1;
    return mask;
  endfunction

  function automatic op_kind_t random_kind();
    op_kind_t kind;
    kind = '0;
    unique case (PART_CLASS)
      // A few multiplies go to the ALU class too, which steering never does,
      // because the grant's multiply term is formed in every class.
      CLASS_ALU: begin
        kind.is_pc  = 1'(chance(30));
        kind.is_mul = !kind.is_pc && 1'(chance(10));
      end
      CLASS_MDU, CLASS_FP: begin
        int pick;
        pick = $urandom % 3;
        kind.is_mul = (pick == 0);
        kind.is_div = (pick == 1);
      end
      CLASS_AGU: kind.is_load = 1'(chance(60));
      default:   kind = '0;
    endcase
    return kind;
  endfunction

  function automatic ent_init_t random_entry();
    ent_init_t e;
    e = '0;
    e.src1.tag = chance(20) ? '0 : pool_tag();
    e.src2.tag = chance(35) ? '0 : pool_tag();
    e.src1.ready = (e.src1.tag == '0) || chance(40);
    e.src2.ready = (e.src2.tag == '0) || chance(40);
    e.src1.shadow = (e.src1.ready && e.src1.tag != '0) ? random_shadow() : '0;
    e.src2.shadow = (e.src2.ready && e.src2.tag != '0) ? random_shadow() : '0;
    // a two-source partition is sent third sources too, and must ignore them
    e.src3.tag = chance(40) ? '0 : pool_tag();
    e.src3.ready = (e.src3.tag == '0) || chance(40);
    e.src3.shadow = (e.src3.ready && e.src3.tag != '0) ? random_shadow() : '0;
    e.dest_tag = chance(15) ? '0 : pool_tag();
    e.rob_idx = rob_idx_t'($urandom);
    e.part = 1'($urandom);
    e.br_mask = random_mask();
    e.kind = random_kind();
    e.thread = thread_of(thread_t'($urandom));
    return e;
  endfunction

  // One cycle of random traffic, shaped by the model state at the start of the cycle
  function automatic part_in_t random_in(int write_rate, int cancel_rate);
    part_in_t in;
    int       free_list   [$];
    int       issued_list [$];
    int       waiting_list[$];
    int       writes;
    in = idle_in();

    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (!model.valid[i]) free_list.push_back(i);
      else if (model.issued[i]) issued_list.push_back(i);
      else waiting_list.push_back(i);
    end
    free_list.shuffle();
    issued_list.shuffle();
    waiting_list.shuffle();

    // dispatch
    writes = chance(write_rate) ? 1 + ($urandom % DISPATCH_WIDTH) : 0;
    for (int k = 0; k < DISPATCH_WIDTH && writes > 0 && free_list.size() > 0; k++) begin
      if (chance(75)) begin
        in.write[k].valid = 1'b1;
        in.write[k].idx   = ent_idx_t'(free_list.pop_front());
        in.write[k].ent   = random_entry();
        writes--;
      end
    end

    // buses; an ALU partition gets its own bus back from the design
    for (int b = 0; b < NUM_BUS; b++) begin
      if (chance(25)) begin
        in.bus[b].valid  = 1'b1;
        in.bus[b].tag    = pool_tag();
        in.bus[b].shadow = random_shadow();
      end
    end

    // speculation
    // The tracker cancels the epoch of a select cycle three cycles later, so a cancel
    // never names the current epoch. A draw of that bit takes the epoch due instead.
    if (chance(cancel_rate)) begin
      in.cancel = shadow_t'(1) << ($urandom % SHADOW_W);
      if ((in.cancel & (shadow_t'(in.epoch) << EPOCH_LSB)) != '0) begin
        in.cancel = shadow_t'(epoch_t'(1 << ((cycle_count + 1) % NUM_EPOCHS))) << EPOCH_LSB;
      end
    end
    if (chance(40)) in.confirm = shadow_t'($urandom) & ~in.cancel;

    // branches and flush
    if (chance(3)) in.kill = br_mask_t'(1) << ($urandom % 4);
    if (chance(6)) in.clear = (br_mask_t'(1) << ($urandom % 4)) & ~in.kill;
    // a flush of one thread is more frequent than a flush of both
    if (chance(2) && chance(70)) begin
      in.flush = (NUM_THREADS > 1 && chance(85)) ? thread_vec_t'(1 << ($urandom % NUM_THREADS)) :
          '1;
    end

    // port conditions
    in.open.any_open = 1'(chance(90));
    in.open.mul_open = 1'(chance(70));
    in.open.mul_fix_open = 1'(chance(70));
    in.open.div_open = 1'(chance(50));
    in.open.load_open = 1'(chance(70));
    in.open.load_budget_open = 1'(chance(70));
    in.open.load_fix_pass = 1'(chance(75));
    in.open.load_urgent_pass = 1'(chance(65));

    // completion and revert of issued entries
    for (int c = 0; c < 2 && issued_list.size() > 0; c++) begin
      if (chance(30)) begin
        in.rel[c].valid = 1'b1;
        in.rel[c].idx   = ent_idx_t'(issued_list.pop_front());
      end
    end
    for (int c = 0; c < 2 && issued_list.size() > 0; c++) begin
      if (chance(c == 0 ? 10 : 4)) begin
        int victim;
        victim = issued_list.pop_front();
        in.revert[c].valid = 1'b1;
        in.revert[c].idx = ent_idx_t'(victim);
        for (int s = 0; s < NUM_SRC; s++) begin
          in.revert[c].fix[s] = model.tag[victim][s] != '0 && chance(40);
        end
      end
    end

    // A port holds a waiting entry in the cycle it writes the fix bits of a squashed
    // check, and the hold may also come alone when that revert is dropped.
    if (waiting_list.size() > 0 && chance(8)) begin
      int held;
      held = waiting_list.pop_front();
      in.hold.valid = 1'b1;
      in.hold.idx = ent_idx_t'(held);
      if (!in.revert[1].valid && chance(60)) begin
        in.revert[1].valid = 1'b1;
        in.revert[1].idx = ent_idx_t'(held);
        for (int s = 0; s < NUM_SRC; s++) begin
          in.revert[1].fix[s] = model.tag[held][s] != '0 && chance(70);
        end
      end
    end

    // scrub writes of registers, never register zero, often one that a fix bit names; each
    // file has its own notice, and a notice now and then names the other class's index
    for (int file = 0; file < 2; file++) begin
      if (chance(8)) begin
        int fixed_tags[$];
        scrub_notice_t notice;
        for (int i = 0; i < NUM_ENTRIES; i++) begin
          for (int s = 0; s < NUM_SRC; s++) begin
            if (model.valid[i] && model.fix[i][s] && tag_is_fp(model.tag[i][s]) == 1'(file)) begin
              fixed_tags.push_back(int'(model.tag[i][s]));
            end
          end
        end
        notice.valid = 1'b1;
        notice.tag   = file ? fp_tag(preg_idx_t'($urandom % TAG_POOL)) :
            int_tag(preg_idx_t'(1 + ($urandom % TAG_POOL)));
        if (fixed_tags.size() > 0 && chance(60)) begin
          notice.tag = preg_t'(fixed_tags[$urandom % fixed_tags.size()]);
        end
        if (file == 0) in.scrub = notice;
        else in.fp_scrub = notice;
      end
    end
    return in;
  endfunction

  task automatic step(part_in_t in);
    stim = in;
    @(posedge clk);
    #1;
    cycle_count++;
  endtask

  // Checks the grant of the current cycle, corrected path included
  task automatic expect_grant(string what, logic want_valid, int want_idx, logic want_fix);
    @(negedge clk);
    #1;
    if (last_sel.valid !== want_valid ||
        (want_valid && (int'(last_sel.idx) != want_idx || last_sel.fix !== want_fix))) begin
      fail($sformatf(
           "%s: grant %b/%0d fix %b, expected %b/%0d fix %b",
           what,
           last_sel.valid,
           last_sel.idx,
           last_sel.fix,
           want_valid,
           want_idx,
           want_fix
           ));
    end
  endtask

  // Applies stim for one cycle, checks its grant, and leaves the clock after the edge
  task automatic cycle_expect(part_in_t in, string what, logic want_valid, int want_idx,
                              logic want_fix = 1'b0);
    stim = in;
    expect_grant(what, want_valid, want_idx, want_fix);
    @(posedge clk);
    #1;
    cycle_count++;
  endtask

  // Checks the bus launched at the last edge
  task automatic expect_launch(string what, logic want_valid, preg_t want_tag,
                               shadow_t want_shadow);
    if (prt_bus_launch.valid !== want_valid ||
        (want_valid && (prt_bus_launch.tag !== want_tag || prt_bus_launch.shadow !== want_shadow)))
        begin
      fail($sformatf(
           "%s: bus %b/%0d/%h, expected %b/%0d/%h",
           what,
           prt_bus_launch.valid,
           prt_bus_launch.tag,
           prt_bus_launch.shadow,
           want_valid,
           want_tag,
           want_shadow
           ));
    end
  endtask

  function automatic ent_init_t ready_entry(preg_t dest);
    ent_init_t e;
    e = '0;
    e.src1.ready = 1'b1;
    e.src2.ready = 1'b1;
    e.src3.ready = 1'b1;
    e.dest_tag = dest;
    return e;
  endfunction

  task automatic empty_partition();
    part_in_t in;
    in       = idle_in();
    in.flush = '1;
    step(in);
    step(idle_in());
  endtask

  // DIRECTED CASES
  // Dependent chain: every op issues in the cycle after its producer
  task automatic directed_chain();
    part_in_t in;
    empty_partition();
    in = idle_in();
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      in.write[k].valid = 1'b1;
      in.write[k].idx   = ent_idx_t'(NUM_ENTRIES - 1 - k);
      in.write[k].ent   = ready_entry(DIRECTED_TAG + preg_t'(k + 1));
      if (k > 0) begin
        in.write[k].ent.src1.tag   = DIRECTED_TAG + preg_t'(k);
        in.write[k].ent.src1.ready = 1'b0;
      end
    end
    step(in);
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      cycle_expect(idle_in(), $sformatf("chain op %0d", k), 1'b1, NUM_ENTRIES - 1 - k);
    end
    cycle_expect(idle_in(), "chain end", 1'b0, 0);
  endtask

  // A wakeup whose bus shadow misses the cancel still sets ready
  task automatic directed_wake_under_cancel();
    part_in_t in;
    empty_partition();
    in = idle_in();
    in.open.any_open = 1'b0;
    for (int k = 0; k < 3; k++) begin
      in.write[k].valid = 1'b1;
      in.write[k].idx   = ent_idx_t'(k);
      in.write[k].ent   = ready_entry('0);
    end
    // entry 0: ready under load slot 2, woken again by a clean bus in the cancel cycle
    in.write[0].ent.src1.tag    = DIRECTED_TAG + 10;
    in.write[0].ent.src1.shadow = shadow_t'(1) << 2;
    // entry 1: ready under load slot 2, no new wakeup
    in.write[1].ent.src1.tag    = DIRECTED_TAG + 11;
    in.write[1].ent.src1.shadow = shadow_t'(1) << 2;
    // entry 2: waiting, woken only by a bus that the cancel suppresses
    in.write[2].ent.src1.tag    = DIRECTED_TAG + 12;
    in.write[2].ent.src1.ready  = 1'b0;
    step(in);

    in = idle_in();
    in.cancel = shadow_t'(1) << 2;
    in.bus[BUS_LD0] = '{valid: 1'b1, tag: DIRECTED_TAG + 10, shadow: '0};
    in.bus[BUS_LD1] = '{valid: 1'b1, tag: DIRECTED_TAG + 12, shadow: shadow_t'(1) << 2};
    cycle_expect(in, "cancel cycle", 1'b0, 0);
    cycle_expect(idle_in(), "woken under cancel", 1'b1, 0);
    cycle_expect(idle_in(), "cancelled source stays waiting", 1'b0, 0);
    cycle_expect(idle_in(), "cancelled source stays waiting", 1'b0, 0);

    in = idle_in();
    in.bus[BUS_MDU] = '{valid: 1'b1, tag: DIRECTED_TAG + 11, shadow: '0};
    in.bus[BUS_LD0] = '{valid: 1'b1, tag: DIRECTED_TAG + 12, shadow: '0};
    cycle_expect(in, "rewake", 1'b1, 1);
    cycle_expect(idle_in(), "rewake", 1'b1, 2);
  endtask

  // Cancel of an ALU op's own epoch reverts it and its dependent, which reissue
  task automatic directed_epoch_cancel();
    part_in_t in;
    int       epoch_bit;
    empty_partition();
    in = idle_in();
    in.write[0].valid = 1'b1;
    in.write[0].idx = ent_idx_t'(3);
    in.write[0].ent = ready_entry(DIRECTED_TAG + 20);
    in.write[1].valid = 1'b1;
    in.write[1].idx = ent_idx_t'(5);
    in.write[1].ent = ready_entry(DIRECTED_TAG + 21);
    in.write[1].ent.src2.tag = DIRECTED_TAG + 20;
    in.write[1].ent.src2.ready = 1'b0;
    step(in);

    epoch_bit = cycle_count % NUM_EPOCHS;
    cycle_expect(idle_in(), "producer", 1'b1, 3);
    cycle_expect(idle_in(), "dependent", 1'b1, 5);
    cycle_expect(idle_in(), "in flight", 1'b0, 0);
    in = idle_in();
    in.cancel = shadow_t'(1) << (EPOCH_LSB + epoch_bit);
    cycle_expect(in, "epoch cancel", 1'b0, 0);
    cycle_expect(idle_in(), "producer reissues", 1'b1, 3);
    cycle_expect(idle_in(), "dependent reissues", 1'b1, 5);
    in = idle_in();
    in.rel[0] = '{valid: 1'b1, idx: ent_idx_t'(3)};
    in.rel[1] = '{valid: 1'b1, idx: ent_idx_t'(5)};
    cycle_expect(in, "release", 1'b0, 0);
  endtask

  // A revert with fix bits makes the entry eligible at once on the corrected
  // path. The cycle after a corrected grant takes only corrected ops, and the fix
  // bits outlive a cancel and a plain revert.
  task automatic directed_fix();
    part_in_t in;
    empty_partition();
    in = idle_in();
    in.write[0].valid = 1'b1;
    in.write[0].idx = ent_idx_t'(1);
    in.write[0].ent = ready_entry(DIRECTED_TAG + 30);
    in.write[0].ent.src1.tag = DIRECTED_TAG + 31;
    in.write[0].ent.src1.shadow = shadow_t'(1) << 1;
    in.write[0].ent.src2.tag = DIRECTED_TAG + 32;
    in.write[1].valid = 1'b1;
    in.write[1].idx = ent_idx_t'(4);
    in.write[1].ent = ready_entry(DIRECTED_TAG + 33);
    in.write[1].ent.src1.tag = DIRECTED_TAG + 34;
    in.write[1].ent.src1.ready = 1'b0;
    step(in);
    cycle_expect(idle_in(), "first issue", 1'b1, 1);
    in = idle_in();
    in.revert[1] = '{valid: 1'b1, idx: ent_idx_t'(1), fix: 2'b10};
    cycle_expect(in, "revert with fix", 1'b0, 0);
    in = idle_in();
    in.bus[BUS_LD0] = '{valid: 1'b1, tag: DIRECTED_TAG + 34, shadow: '0};
    cycle_expect(in, "corrected reissue at once", 1'b1, 1, 1'b1);
    cycle_expect(idle_in(), "closed to the plain entry", 1'b0, 0);
    cycle_expect(idle_in(), "plain entry after the closed cycle", 1'b1, 4);
    in = idle_in();
    in.cancel = shadow_t'(1) << 1;
    cycle_expect(in, "cancel of the corrected op", 1'b0, 0);
    in = idle_in();
    in.bus[BUS_MDU] = '{valid: 1'b1, tag: DIRECTED_TAG + 31, shadow: '0};
    cycle_expect(in, "fix bits kept after a cancel", 1'b1, 1, 1'b1);
    in = idle_in();
    in.revert[0] = '{valid: 1'b1, idx: ent_idx_t'(1), fix: 2'b00};
    cycle_expect(in, "plain revert", 1'b0, 0);
    cycle_expect(idle_in(), "fix bits kept after a plain revert", 1'b1, 1, 1'b1);
    in = idle_in();
    in.rel[0] = '{valid: 1'b1, idx: ent_idx_t'(1)};
    in.rel[1] = '{valid: 1'b1, idx: ent_idx_t'(4)};
    cycle_expect(in, "release", 1'b0, 0);
    in = idle_in();
    in.write[0].valid = 1'b1;
    in.write[0].idx = ent_idx_t'(1);
    in.write[0].ent = ready_entry(DIRECTED_TAG + 35);
    cycle_expect(in, "rewrite", 1'b0, 0);
    cycle_expect(idle_in(), "rewritten entry is plain", 1'b1, 1);

    // two corrected grants in a row keep the plain entry out for two cycles
    empty_partition();
    in = idle_in();
    for (int k = 0; k < 3; k++) begin
      in.write[k].valid = 1'b1;
      in.write[k].ent = ready_entry(DIRECTED_TAG + preg_t'(36 + k));
      in.write[k].ent.src1.tag = DIRECTED_TAG + preg_t'(40 + k);
    end
    in.write[0].idx = ent_idx_t'(2);
    in.write[1].idx = ent_idx_t'(5);
    in.write[1].ent.src1.shadow = shadow_t'(1) << 2;
    in.write[2].idx = ent_idx_t'(3);
    step(in);
    cycle_expect(idle_in(), "plain C", 1'b1, 2);
    cycle_expect(idle_in(), "plain E", 1'b1, 5);
    cycle_expect(idle_in(), "plain D", 1'b1, 3);
    in = idle_in();
    in.revert[0] = '{valid: 1'b1, idx: ent_idx_t'(2), fix: 2'b01};
    in.revert[1] = '{valid: 1'b1, idx: ent_idx_t'(3), fix: 2'b10};
    in.cancel = shadow_t'(1) << 2;
    cycle_expect(in, "revert C and D, cancel E", 1'b0, 0);
    in = idle_in();
    in.bus[BUS_LD1] = '{valid: 1'b1, tag: DIRECTED_TAG + 41, shadow: '0};
    cycle_expect(in, "corrected C", 1'b1, 2, 1'b1);
    cycle_expect(idle_in(), "corrected D in the closed cycle", 1'b1, 3, 1'b1);
    cycle_expect(idle_in(), "closed again", 1'b0, 0);
    cycle_expect(idle_in(), "plain E", 1'b1, 5);
  endtask

  // An urgent entry goes ahead of an older plain one, first by its fix bit and then by
  // the epoch flag alone, which its grant clears
  task automatic directed_urgent();
    part_in_t in;
    int       epoch_bit;
    empty_partition();
    in = idle_in();
    in.open.any_open = 1'b0;
    in.write[0].valid = 1'b1;
    in.write[0].idx = ent_idx_t'(4);
    in.write[0].ent = ready_entry(DIRECTED_TAG + 100);
    in.write[0].ent.src1.tag = DIRECTED_TAG + 101;
    in.write[0].ent.src1.ready = 1'b0;
    in.write[1].valid = 1'b1;
    in.write[1].idx = ent_idx_t'(1);
    in.write[1].ent = ready_entry(DIRECTED_TAG + 102);
    in.write[1].ent.src2.tag = DIRECTED_TAG + 103;
    step(in);
    cycle_expect(idle_in(), "younger entry alone", 1'b1, 1);
    in = idle_in();
    in.open.any_open = 1'b0;
    in.revert[1] = '{valid: 1'b1, idx: ent_idx_t'(1), fix: 3'b010};
    in.bus[BUS_LD0] = '{valid: 1'b1, tag: DIRECTED_TAG + 101, shadow: '0};
    cycle_expect(in, "revert with fix, older entry woken", 1'b0, 0);
    cycle_expect(idle_in(), "corrected entry ahead of the older one", 1'b1, 1, 1'b1);
    cycle_expect(idle_in(), "closed to the older entry", 1'b0, 0);
    cycle_expect(idle_in(), "older entry", 1'b1, 4);
    in = idle_in();
    in.rel[0] = '{valid: 1'b1, idx: ent_idx_t'(1)};
    in.rel[1] = '{valid: 1'b1, idx: ent_idx_t'(4)};
    cycle_expect(in, "release", 1'b0, 0);

    // entry 6 is older and ready, entry 2 is woken under a read epoch that is then
    // cancelled, which the tracker does for the epoch due, one ahead of the current one
    in = idle_in();
    in.open.any_open = 1'b0;
    in.write[0].valid = 1'b1;
    in.write[0].idx = ent_idx_t'(6);
    in.write[0].ent = ready_entry(DIRECTED_TAG + 104);
    in.write[1].valid = 1'b1;
    in.write[1].idx = ent_idx_t'(2);
    in.write[1].ent = ready_entry(DIRECTED_TAG + 105);
    in.write[1].ent.src1.tag = DIRECTED_TAG + 106;
    in.write[1].ent.src1.ready = 1'b0;
    step(in);
    epoch_bit = (cycle_count + 2 + 1) % NUM_EPOCHS;
    in = idle_in();
    in.open.any_open = 1'b0;
    in.bus[BUS_MDU] = '{
        valid: 1'b1,
        tag: DIRECTED_TAG + 106,
        shadow: shadow_t'(1) << (EPOCH_LSB + epoch_bit)
    };
    cycle_expect(in, "woken under a read epoch", 1'b0, 0);
    in = idle_in();
    in.open.any_open = 1'b0;
    cycle_expect(in, "port closed", 1'b0, 0);
    in = idle_in();
    in.open.any_open = 1'b0;
    in.cancel = shadow_t'(1) << (EPOCH_LSB + epoch_bit);
    cycle_expect(in, "epoch cancel", 1'b0, 0);
    in = idle_in();
    in.bus[BUS_MDU] = '{valid: 1'b1, tag: DIRECTED_TAG + 106, shadow: '0};
    cycle_expect(in, "epoch-cancelled entry ahead of the older one", 1'b1, 2);
    in = idle_in();
    in.open.any_open = 1'b0;
    in.revert[0] = '{valid: 1'b1, idx: ent_idx_t'(2), fix: '0};
    cycle_expect(in, "plain revert", 1'b0, 0);
    cycle_expect(idle_in(), "flag spent, older entry first", 1'b1, 6);
    cycle_expect(idle_in(), "younger entry", 1'b1, 2);
    in = idle_in();
    in.rel[0] = '{valid: 1'b1, idx: ent_idx_t'(2)};
    in.rel[1] = '{valid: 1'b1, idx: ent_idx_t'(6)};
    cycle_expect(in, "release", 1'b0, 0);
  endtask

  // A load reverted with a fix bit passes the budget in the next cycle only, and
  // needs its own pass then and later. A load urgent by the epoch flag alone needs
  // the budget and its own pass, and not load_open.
  task automatic directed_due_load();
    part_in_t in;
    int       epoch_bit;
    empty_partition();
    in = idle_in();
    in.open.load_open = 1'b0;
    in.open.load_budget_open = 1'b0;
    for (int k = 0; k < 3; k++) begin
      in.write[k].valid = 1'b1;
      in.write[k].ent = ready_entry('0);
      in.write[k].ent.kind.is_load = 1'b1;
    end
    in.write[0].idx = ent_idx_t'(3);
    in.write[0].ent.src1.tag = DIRECTED_TAG + 110;
    in.write[0].ent.src1.ready = 1'b0;
    in.write[1].idx = ent_idx_t'(0);
    in.write[1].ent.src1.tag = DIRECTED_TAG + 111;
    in.write[2].idx = ent_idx_t'(5);
    in.write[2].ent.src1.tag = DIRECTED_TAG + 112;
    in.write[2].ent.src1.ready = 1'b0;
    step(in);
    cycle_expect(idle_in(), "younger load alone", 1'b1, 0);
    in = idle_in();
    in.open.load_open = 1'b0;
    in.open.load_budget_open = 1'b0;
    in.revert[1] = '{valid: 1'b1, idx: ent_idx_t'(0), fix: 3'b001};
    cycle_expect(in, "squashed with its fix bit", 1'b0, 0);
    in = idle_in();
    in.open.load_open = 1'b0;
    in.open.load_budget_open = 1'b0;
    in.bus[BUS_LD1] = '{valid: 1'b1, tag: DIRECTED_TAG + 110, shadow: '0};
    cycle_expect(in, "due load without the budget", 1'b1, 0, 1'b1);
    in = idle_in();
    in.rel[0] = '{valid: 1'b1, idx: ent_idx_t'(0)};
    cycle_expect(in, "closed cycle", 1'b0, 0);
    cycle_expect(idle_in(), "older plain load", 1'b1, 3);
    in = idle_in();
    in.rel[0] = '{valid: 1'b1, idx: ent_idx_t'(3)};
    cycle_expect(in, "release", 1'b0, 0);

    // rewritten as entry 0, squashed again, and not taken in the due cycle
    in = idle_in();
    in.write[0].valid = 1'b1;
    in.write[0].idx = ent_idx_t'(0);
    in.write[0].ent = ready_entry('0);
    in.write[0].ent.kind.is_load = 1'b1;
    in.write[0].ent.src1.tag = DIRECTED_TAG + 113;
    in.open.load_open = 1'b0;
    in.open.load_budget_open = 1'b0;
    cycle_expect(in, "rewrite", 1'b0, 0);
    cycle_expect(idle_in(), "plain load", 1'b1, 0);
    in = idle_in();
    in.revert[1] = '{valid: 1'b1, idx: ent_idx_t'(0), fix: 3'b001};
    cycle_expect(in, "squashed with its fix bit", 1'b0, 0);
    in = idle_in();
    in.open.load_fix_pass = 1'b0;
    cycle_expect(in, "due, held by its pass", 1'b0, 0);
    in = idle_in();
    in.open.load_budget_open = 1'b0;
    cycle_expect(in, "no longer due, held by the budget", 1'b0, 0);
    in = idle_in();
    in.open.load_open = 1'b0;
    cycle_expect(in, "budget and pass without load_open", 1'b1, 0, 1'b1);
    in = idle_in();
    in.rel[0] = '{valid: 1'b1, idx: ent_idx_t'(0)};
    cycle_expect(in, "release", 1'b0, 0);

    // entry 5 woken under a read epoch that is then cancelled
    epoch_bit = (cycle_count + 1 + 1) % NUM_EPOCHS;
    in = idle_in();
    in.open.load_open = 1'b0;
    in.open.load_budget_open = 1'b0;
    in.bus[BUS_MDU] = '{
        valid: 1'b1,
        tag: DIRECTED_TAG + 112,
        shadow: shadow_t'(1) << (EPOCH_LSB + epoch_bit)
    };
    cycle_expect(in, "woken under a read epoch", 1'b0, 0);
    in = idle_in();
    in.open.load_open = 1'b0;
    in.open.load_budget_open = 1'b0;
    in.cancel = shadow_t'(1) << (EPOCH_LSB + epoch_bit);
    cycle_expect(in, "epoch cancel", 1'b0, 0);
    in = idle_in();
    in.bus[BUS_MDU] = '{valid: 1'b1, tag: DIRECTED_TAG + 112, shadow: '0};
    in.open.load_urgent_pass = 1'b0;
    cycle_expect(in, "urgent load held by its pass", 1'b0, 0);
    in = idle_in();
    in.open.load_budget_open = 1'b0;
    cycle_expect(in, "urgent load held by the budget", 1'b0, 0);
    in = idle_in();
    in.open.load_open = 1'b0;
    cycle_expect(in, "urgent load on budget and pass", 1'b1, 5);
    in = idle_in();
    in.revert[0] = '{valid: 1'b1, idx: ent_idx_t'(5), fix: '0};
    cycle_expect(in, "plain revert", 1'b0, 0);
    in = idle_in();
    in.open.load_open = 1'b0;
    cycle_expect(in, "flag spent, a plain load waits for load_open", 1'b0, 0);
    cycle_expect(idle_in(), "plain load", 1'b1, 5);
  endtask

  // Checks the kept count after the last edge
  task automatic expect_kept(string what, int want);
    if (int'(prt_rpl_kept_count) != want) begin
      fail($sformatf("%s: kept count %0d, expected %0d", what, prt_rpl_kept_count, want));
    end
  endtask

  // The read epoch that may be cancelled the given number of cycles from now, which is
  // never the current epoch of that cycle
  function automatic shadow_t cancel_bit(int ahead);
    return shadow_t'(1) << (EPOCH_LSB + (cycle_count + ahead + 1) % NUM_EPOCHS);
  endfunction

  function automatic part_in_t budget_closed_in();
    part_in_t in;
    in = idle_in();
    in.open.load_open = 1'b0;
    in.open.load_budget_open = 1'b0;
    return in;
  endfunction

  // An issued load that a read-epoch cancel sends back keeps its charge and is granted on
  // it with the budget closed, on the plain path and on the corrected one, and the grant
  // spends the charge. A store keeps nothing, and a kill drops the charge.
  task automatic directed_kept_load();
    part_in_t in;
    empty_partition();

    // load A (entry 2) and store S (entry 9) are ready under a read epoch, plain load B
    // (entry 6) is younger
    in = idle_in();
    for (int k = 0; k < 3; k++) begin
      in.write[k].valid = 1'b1;
      in.write[k].ent = ready_entry(DIRECTED_TAG + preg_t'(120 + k));
      in.write[k].ent.kind.is_load = 1'b1;
    end
    in.write[0].idx = ent_idx_t'(2);
    in.write[0].ent.src1.tag = DIRECTED_TAG + 123;
    in.write[0].ent.src1.shadow = cancel_bit(4);
    in.write[1].idx = ent_idx_t'(9);
    in.write[1].ent.kind.is_load = 1'b0;
    in.write[1].ent.src1.tag = DIRECTED_TAG + 123;
    in.write[1].ent.src1.shadow = cancel_bit(4);
    in.write[2].idx = ent_idx_t'(6);
    step(in);
    cycle_expect(idle_in(), "A issues on the budget", 1'b1, 2);
    cycle_expect(idle_in(), "S issues", 1'b1, 9);
    cycle_expect(budget_closed_in(), "B held by the budget", 1'b0, 0);
    expect_kept("before the cancel", 0);

    in = budget_closed_in();
    in.cancel = cancel_bit(0);
    cycle_expect(in, "epoch cancel of A and S", 1'b0, 0);
    expect_kept("A keeps its charge, S does not", 1);
    cycle_expect(budget_closed_in(), "A waits for its producer", 1'b0, 0);
    expect_kept("A still kept", 1);

    // the reissued producer brings a read epoch that is cancelled later
    in = budget_closed_in();
    in.open.load_urgent_pass = 1'b0;
    in.bus[BUS_MDU] = '{valid: 1'b1, tag: DIRECTED_TAG + 123, shadow: cancel_bit(6)};
    cycle_expect(in, "A held by its pass, S alone", 1'b1, 9);
    expect_kept("A kept while held by its pass", 1);
    cycle_expect(budget_closed_in(), "A on its kept charge with the budget closed", 1'b1, 2);
    expect_kept("grant spends the charge", 0);
    in = budget_closed_in();
    in.revert[0] = '{valid: 1'b1, idx: ent_idx_t'(2), fix: '0};
    cycle_expect(in, "plain revert of A", 1'b0, 0);
    cycle_expect(budget_closed_in(), "A without a charge waits for the budget", 1'b0, 0);
    cycle_expect(idle_in(), "A on the budget", 1'b1, 2);

    // A is sent back again and squashed with a fix bit, and takes the corrected path on its
    // kept charge after its due cycle. C (entry 11) waits behind the closed budget.
    in = idle_in();
    in.open.load_open = 1'b0;
    in.rel[0] = '{valid: 1'b1, idx: ent_idx_t'(9)};
    in.write[0].valid = 1'b1;
    in.write[0].idx = ent_idx_t'(11);
    in.write[0].ent = ready_entry(DIRECTED_TAG + 124);
    in.write[0].ent.kind.is_load = 1'b1;
    in.write[0].ent.src1.tag = DIRECTED_TAG + 125;
    in.write[0].ent.src1.shadow = cancel_bit(10);
    in.write[0].ent.br_mask = 16'h0002;
    cycle_expect(in, "release S and write C", 1'b0, 0);
    in = idle_in();
    in.open.load_open = 1'b0;
    in.cancel = cancel_bit(0);
    cycle_expect(in, "A is cancelled again", 1'b0, 0);
    expect_kept("A kept again", 1);
    in = budget_closed_in();
    in.hold = '{valid: 1'b1, idx: ent_idx_t'(2)};
    in.revert[1] = '{valid: 1'b1, idx: ent_idx_t'(2), fix: 2'b01};
    in.bus[BUS_LD0] = '{valid: 1'b1, tag: DIRECTED_TAG + 123, shadow: '0};
    cycle_expect(in, "fix bit of A written under its hold", 1'b0, 0);
    in = budget_closed_in();
    in.open.load_fix_pass = 1'b0;
    cycle_expect(in, "A due, held by its pass", 1'b0, 0);
    cycle_expect(budget_closed_in(), "corrected A on its kept charge", 1'b1, 2, 1'b1);
    expect_kept("corrected grant spends the charge", 0);
    in = idle_in();
    in.rel[0] = '{valid: 1'b1, idx: ent_idx_t'(2)};
    cycle_expect(in, "release A in the closed cycle", 1'b0, 0);

    // C issues and is sent back, then a kill drops its charge
    cycle_expect(idle_in(), "B", 1'b1, 6);
    cycle_expect(idle_in(), "C", 1'b1, 11);
    cycle_expect(idle_in(), "both in flight", 1'b0, 0);
    cycle_expect(idle_in(), "both in flight", 1'b0, 0);
    in = idle_in();
    in.cancel = cancel_bit(0);
    if (in.cancel != model.shadow[11][0]) fail("stimulus: C does not hold the epoch due");
    cycle_expect(in, "C is cancelled", 1'b0, 0);
    expect_kept("C kept", 1);
    in = idle_in();
    in.kill = 16'h0002;
    cycle_expect(in, "C killed", 1'b0, 0);
    expect_kept("kill drops the charge", 0);
    in = idle_in();
    in.rel[0] = '{valid: 1'b1, idx: ent_idx_t'(6)};
    cycle_expect(in, "release B", 1'b0, 0);
  endtask

  // Checks the fresh output after the last edge
  task automatic expect_fresh(string what, logic want);
    if (prt_rpl_fresh !== want) begin
      fail($sformatf("%s: fresh output %b, expected %b", what, prt_rpl_fresh, want));
    end
  endtask

  function automatic part_in_t plain_closed_in();
    part_in_t in;
    in = idle_in();
    in.open.load_open = 1'b0;
    in.open.any_open  = 1'b0;
    return in;
  endfunction

  // A load that a read-epoch cancel finds waiting or sends back is fresh for the five cycles
  // after the cancel, and one sent back after its grant keeps its charge as long. Plain loads
  // and stores go on beside a fresh load. The window starts again on a new hit and ends at
  // the load's grant, a kill or a flush. An issued load that only a stopped wakeup names
  // stays issued and is not fresh.
  task automatic directed_returned_load();
    part_in_t in;
    empty_partition();

    // load A (entry 2) is ready under a read epoch, plain load P (entry 5) and store S
    // (entry 8) are younger
    in = idle_in();
    for (int k = 0; k < 3; k++) begin
      in.write[k].valid = 1'b1;
      in.write[k].ent = ready_entry(DIRECTED_TAG + preg_t'(130 + k));
      in.write[k].ent.kind.is_load = 1'b1;
    end
    in.write[0].idx = ent_idx_t'(2);
    in.write[0].ent.src1.tag = DIRECTED_TAG + 133;
    in.write[0].ent.src1.shadow = cancel_bit(2);
    in.write[1].idx = ent_idx_t'(5);
    in.write[2].idx = ent_idx_t'(8);
    in.write[2].ent.kind.is_load = 1'b0;
    step(in);
    cycle_expect(idle_in(), "A issues", 1'b1, 2);
    in = plain_closed_in();
    in.cancel = cancel_bit(0);
    cycle_expect(in, "epoch cancel returns A", 1'b0, 0);
    expect_kept("A keeps its charge", 1);
    expect_fresh("A is fresh", 1'b1);

    // P and S go in the window, which lasts five cycles, and then the charge lapses
    cycle_expect(idle_in(), "plain load P beside the fresh load", 1'b1, 5);
    cycle_expect(idle_in(), "store S beside the fresh load", 1'b1, 8);
    cycle_expect(idle_in(), "A waits, third cycle", 1'b0, 0);
    cycle_expect(idle_in(), "A waits, fourth cycle", 1'b0, 0);
    expect_kept("A still kept in the fifth cycle", 1);
    expect_fresh("A still fresh in the fifth cycle", 1'b1);
    cycle_expect(idle_in(), "A waits, fifth cycle", 1'b0, 0);
    expect_kept("charge lapses with the window", 0);
    expect_fresh("window over", 1'b0);

    // A wakes after its window and now needs the budget
    in = budget_closed_in();
    in.bus[BUS_MDU] = '{valid: 1'b1, tag: DIRECTED_TAG + 133, shadow: '0};
    cycle_expect(in, "A without its charge waits for the budget", 1'b0, 0);
    cycle_expect(idle_in(), "A on the budget", 1'b1, 2);
    in = idle_in();
    in.rel[0] = '{valid: 1'b1, idx: ent_idx_t'(2)};
    in.rel[1] = '{valid: 1'b1, idx: ent_idx_t'(5)};
    cycle_expect(in, "release A and P", 1'b0, 0);
    in = idle_in();
    in.rel[0] = '{valid: 1'b1, idx: ent_idx_t'(8)};
    cycle_expect(in, "release S", 1'b0, 0);

    // load B (entry 3) is returned, hit again by a stopped wakeup two cycles later, and
    // granted on its charge with the budget closed in the last cycle of its new window,
    // two cycles after its first window would have ended. Plain load Q (entry 6) goes first.
    in = idle_in();
    for (int k = 0; k < 2; k++) begin
      in.write[k].valid = 1'b1;
      in.write[k].ent = ready_entry(DIRECTED_TAG + preg_t'(134 + k));
      in.write[k].ent.kind.is_load = 1'b1;
    end
    in.write[0].idx = ent_idx_t'(3);
    in.write[0].ent.src1.tag = DIRECTED_TAG + 136;
    in.write[0].ent.src1.shadow = cancel_bit(2);
    in.write[1].idx = ent_idx_t'(6);
    step(in);
    cycle_expect(idle_in(), "B issues", 1'b1, 3);
    in = plain_closed_in();
    in.cancel = cancel_bit(0);
    cycle_expect(in, "epoch cancel returns B", 1'b0, 0);
    cycle_expect(idle_in(), "plain load Q beside the fresh load", 1'b1, 6);
    in = idle_in();
    in.cancel = cancel_bit(0);
    in.bus[BUS_LD0] = '{valid: 1'b1, tag: DIRECTED_TAG + 136, shadow: cancel_bit(0)};
    cycle_expect(in, "stopped wakeup hits B again", 1'b0, 0);
    cycle_expect(idle_in(), "B waits, first cycle of the new window", 1'b0, 0);
    cycle_expect(idle_in(), "B waits, second cycle", 1'b0, 0);
    cycle_expect(idle_in(), "B waits, third cycle", 1'b0, 0);
    expect_kept("B kept past its first window", 1);
    cycle_expect(idle_in(), "B waits, fourth cycle", 1'b0, 0);
    in = budget_closed_in();
    in.bus[BUS_MDU] = '{valid: 1'b1, tag: DIRECTED_TAG + 136, shadow: '0};
    cycle_expect(in, "B on its charge in the fifth cycle", 1'b1, 3);
    expect_kept("grant spends the charge", 0);
    expect_fresh("grant ends the window", 1'b0);
    in = idle_in();
    in.rel[0] = '{valid: 1'b1, idx: ent_idx_t'(3)};
    in.rel[1] = '{valid: 1'b1, idx: ent_idx_t'(6)};
    cycle_expect(in, "release B and Q", 1'b0, 0);

    // a kill of fresh load C (entry 1) in the cycle that plain load R (entry 7) goes
    in = idle_in();
    for (int k = 0; k < 2; k++) begin
      in.write[k].valid = 1'b1;
      in.write[k].ent = ready_entry(DIRECTED_TAG + preg_t'(137 + k));
      in.write[k].ent.kind.is_load = 1'b1;
    end
    in.write[0].idx = ent_idx_t'(1);
    in.write[0].ent.src1.tag = DIRECTED_TAG + 139;
    in.write[0].ent.src1.shadow = cancel_bit(2);
    in.write[0].ent.br_mask = 16'h0002;
    in.write[1].idx = ent_idx_t'(7);
    step(in);
    cycle_expect(idle_in(), "C issues", 1'b1, 1);
    in = plain_closed_in();
    in.cancel = cancel_bit(0);
    cycle_expect(in, "epoch cancel returns C", 1'b0, 0);
    in = idle_in();
    in.kill = 16'h0002;
    cycle_expect(in, "C killed while R goes", 1'b1, 7);
    expect_kept("kill drops the charge", 0);
    expect_fresh("kill ends the window", 1'b0);
    in = idle_in();
    in.rel[0] = '{valid: 1'b1, idx: ent_idx_t'(7)};
    cycle_expect(in, "release R", 1'b0, 0);

    // issued load E (entry 9) has a plain source that a stopped wakeup names, so E stays
    // issued and is neither fresh nor charged. Its epoch flag still counts after a revert.
    in = idle_in();
    in.write[0].valid = 1'b1;
    in.write[0].idx = ent_idx_t'(9);
    in.write[0].ent = ready_entry(DIRECTED_TAG + 140);
    in.write[0].ent.kind.is_load = 1'b1;
    in.write[0].ent.src1.tag = DIRECTED_TAG + 141;
    step(in);
    cycle_expect(idle_in(), "E issues", 1'b1, 9);
    in = idle_in();
    in.cancel = cancel_bit(0);
    in.bus[BUS_LD1] = '{valid: 1'b1, tag: DIRECTED_TAG + 141, shadow: cancel_bit(0)};
    cycle_expect(in, "stopped wakeup names a source of issued E", 1'b0, 0);
    expect_fresh("E stays issued and is not fresh", 1'b0);
    expect_kept("E keeps no charge", 0);
    in = budget_closed_in();
    in.revert[0] = '{valid: 1'b1, idx: ent_idx_t'(9), fix: '0};
    cycle_expect(in, "plain revert of E", 1'b0, 0);
    cycle_expect(budget_closed_in(), "urgent E has no charge to pass the budget", 1'b0, 0);
    cycle_expect(idle_in(), "E on the budget", 1'b1, 9);

    // issued load F (entry 4) waits on a tracked load, and one cancel sends it back by that
    // load while a stopped wakeup names its source, so F is fresh without a charge. A flush
    // ends the window.
    in = idle_in();
    in.rel[0] = '{valid: 1'b1, idx: ent_idx_t'(9)};
    in.write[0].valid = 1'b1;
    in.write[0].idx = ent_idx_t'(4);
    in.write[0].ent = ready_entry(DIRECTED_TAG + 142);
    in.write[0].ent.kind.is_load = 1'b1;
    in.write[0].ent.src1.tag = DIRECTED_TAG + 143;
    in.write[0].ent.src1.shadow = shadow_t'(1);
    cycle_expect(in, "release E and write F", 1'b0, 0);
    cycle_expect(idle_in(), "F issues", 1'b1, 4);
    in = idle_in();
    in.cancel = shadow_t'(1) | cancel_bit(0);
    in.bus[BUS_LD1] = '{valid: 1'b1, tag: DIRECTED_TAG + 143, shadow: cancel_bit(0)};
    cycle_expect(in, "load cancel sends F back beside a stopped wakeup", 1'b0, 0);
    expect_fresh("F is fresh", 1'b1);
    expect_kept("F holds no read epoch and keeps no charge", 0);
    in = idle_in();
    in.flush = '1;
    cycle_expect(in, "F flushed", 1'b0, 0);
    expect_fresh("flush ends the window", 1'b0);
  endtask

  // A held entry sits out its cycle while a younger one is granted. The hold of an
  // entry that a cancel sent back to waiting comes with the revert that writes its
  // fix bits, and the entry takes the corrected path in the next cycle.
  task automatic directed_hold();
    part_in_t in;
    empty_partition();
    in = idle_in();
    in.open.any_open = 1'b0;
    in.write[0].valid = 1'b1;
    in.write[0].idx = ent_idx_t'(2);
    in.write[0].ent = ready_entry(DIRECTED_TAG + 90);
    in.write[0].ent.src1.tag = DIRECTED_TAG + 91;
    in.write[0].ent.src1.shadow = shadow_t'(1) << 3;
    in.write[1].valid = 1'b1;
    in.write[1].idx = ent_idx_t'(6);
    in.write[1].ent = ready_entry(DIRECTED_TAG + 92);
    step(in);
    in = idle_in();
    in.hold = '{valid: 1'b1, idx: ent_idx_t'(2)};
    cycle_expect(in, "held older entry passed over", 1'b1, 6);
    cycle_expect(idle_in(), "older entry after its hold", 1'b1, 2);
    in = idle_in();
    in.cancel = shadow_t'(1) << 3;
    cycle_expect(in, "cancel sends it back", 1'b0, 0);
    in = idle_in();
    in.bus[BUS_LD1] = '{valid: 1'b1, tag: DIRECTED_TAG + 91, shadow: '0};
    in.hold = '{valid: 1'b1, idx: ent_idx_t'(2)};
    in.revert[0] = '{valid: 1'b1, idx: ent_idx_t'(2), fix: 2'b01};
    cycle_expect(in, "ready and held while its fix bit is written", 1'b0, 0);
    cycle_expect(idle_in(), "corrected after the hold", 1'b1, 2, 1'b1);
    if (last_sel.src_fix !== 2'b01) fail($sformatf("source fix %b after the hold", last_sel.src_fix));
  endtask

  // A scrub write of a source's register makes the source plain in the pick of the
  // write cycle, and clears its fix bit at the end of it.
  task automatic directed_scrub();
    part_in_t in;
    empty_partition();
    in = idle_in();
    in.write[0].valid = 1'b1;
    in.write[0].idx = ent_idx_t'(3);
    in.write[0].ent = ready_entry(DIRECTED_TAG + 100);
    in.write[0].ent.src1.tag = DIRECTED_TAG + 101;
    in.write[0].ent.src2.tag = DIRECTED_TAG + 102;
    step(in);
    cycle_expect(idle_in(), "plain issue", 1'b1, 3);
    in = idle_in();
    in.revert[0] = '{valid: 1'b1, idx: ent_idx_t'(3), fix: 2'b11};
    cycle_expect(in, "revert with two fix bits", 1'b0, 0);
    in = idle_in();
    in.scrub = '{valid: 1'b1, tag: DIRECTED_TAG + 101};
    cycle_expect(in, "one source scrubbed in the grant cycle", 1'b1, 3, 1'b1);
    if (last_sel.src_fix !== 2'b10) fail($sformatf("source fix %b, expected 10", last_sel.src_fix));
    in = idle_in();
    in.revert[0] = '{valid: 1'b1, idx: ent_idx_t'(3), fix: 2'b00};
    cycle_expect(in, "plain revert", 1'b0, 0);
    in = idle_in();
    in.scrub = '{valid: 1'b1, tag: DIRECTED_TAG + 102};
    cycle_expect(in, "last fixed source scrubbed in the grant cycle", 1'b1, 3, 1'b0);
    if (last_sel.src_fix !== 2'b00) fail($sformatf("source fix %b, expected 00", last_sel.src_fix));
    if (IS_ALU && last_sel.shadow !==
        shadow_t'(epoch_t'(1 << ((cycle_count - 1) % NUM_EPOCHS))) << EPOCH_LSB) begin
      fail($sformatf("plain grant after the scrub has shadow %h, not the read epoch",
                     last_sel.shadow));
    end
    in = idle_in();
    in.revert[0] = '{valid: 1'b1, idx: ent_idx_t'(3), fix: 2'b00};
    cycle_expect(in, "plain revert", 1'b0, 0);
    cycle_expect(idle_in(), "fix bits gone after the scrub", 1'b1, 3, 1'b0);

    // Both registers flip again after their scrubs. Each source has lost its fix bit to a
    // scrub once, so later notices on its register leave the new fix bit alone.
    in = idle_in();
    in.revert[0] = '{valid: 1'b1, idx: ent_idx_t'(3), fix: 2'b11};
    cycle_expect(in, "revert with both fix bits again", 1'b0, 0);
    in = idle_in();
    in.scrub = '{valid: 1'b1, tag: DIRECTED_TAG + 101};
    cycle_expect(in, "second scrub in the grant cycle keeps the fix bit", 1'b1, 3, 1'b1);
    if (last_sel.src_fix !== 2'b11) fail($sformatf("source fix %b, expected 11", last_sel.src_fix));
    in = idle_in();
    in.revert[0] = '{valid: 1'b1, idx: ent_idx_t'(3), fix: 2'b00};
    in.scrub = '{valid: 1'b1, tag: DIRECTED_TAG + 102};
    cycle_expect(in, "plain revert beside a second scrub", 1'b0, 0);
    cycle_expect(idle_in(), "fix bits kept after the second scrubs", 1'b1, 3, 1'b1);
    if (last_sel.src_fix !== 2'b11) fail($sformatf("source fix %b, expected 11", last_sel.src_fix));
    in = idle_in();
    in.rel[0] = '{valid: 1'b1, idx: ent_idx_t'(3)};
    cycle_expect(in, "release", 1'b0, 0);

    // A notice in the revert cycle takes the new fix bit at once and counts as the one
    // use. A rewrite of the entry starts again.
    for (int round = 0; round < 2; round++) begin
      in = idle_in();
      in.write[0].valid = 1'b1;
      in.write[0].idx = ent_idx_t'(3);
      in.write[0].ent = ready_entry(DIRECTED_TAG + 103);
      in.write[0].ent.src1.tag = DIRECTED_TAG + 104;
      cycle_expect(in, "write", 1'b0, 0);
      cycle_expect(idle_in(), "plain issue", 1'b1, 3);
      in = idle_in();
      in.revert[1] = '{valid: 1'b1, idx: ent_idx_t'(3), fix: 2'b01};
      in.scrub = '{valid: 1'b1, tag: DIRECTED_TAG + 104};
      cycle_expect(in, "revert beside the scrub", 1'b0, 0);
      cycle_expect(idle_in(), "plain after the scrub won", 1'b1, 3, 1'b0);
      in = idle_in();
      in.revert[1] = '{valid: 1'b1, idx: ent_idx_t'(3), fix: 2'b01};
      cycle_expect(in, "revert with the fix bit again", 1'b0, 0);
      in = idle_in();
      in.scrub = '{valid: 1'b1, tag: DIRECTED_TAG + 104};
      cycle_expect(in, "corrected beside a second scrub", 1'b1, 3, 1'b1);
      in = idle_in();
      in.rel[0] = '{valid: 1'b1, idx: ent_idx_t'(3)};
      cycle_expect(in, "release", 1'b0, 0);
    end
  endtask

  // A corrected ALU grant launches its tag one cycle late, with that cycle's
  // confirm, and not at all when that cycle cancels, kills or flushes it
  task automatic directed_late_launch();
    part_in_t in;
    shadow_t  load_bit;
    load_bit = shadow_t'(1) << 0;
    empty_partition();
    in = idle_in();
    in.write[0].valid = 1'b1;
    in.write[0].idx = ent_idx_t'(0);
    in.write[0].ent = ready_entry(DIRECTED_TAG + 50);
    in.write[0].ent.src1.tag = DIRECTED_TAG + 51;
    in.write[0].ent.src1.shadow = load_bit;
    step(in);
    cycle_expect(idle_in(), "plain producer", 1'b1, 0);
    in = idle_in();
    in.revert[0] = '{valid: 1'b1, idx: ent_idx_t'(0), fix: 2'b01};
    cycle_expect(in, "revert with fix", 1'b0, 0);
    in = idle_in();
    in.write[0].valid = 1'b1;
    in.write[0].idx = ent_idx_t'(6);
    in.write[0].ent = ready_entry(DIRECTED_TAG + 52);
    in.write[0].ent.src1.tag = DIRECTED_TAG + 50;
    in.write[0].ent.src1.ready = 1'b0;
    cycle_expect(in, "corrected producer", 1'b1, 0, 1'b1);
    if (last_sel.shadow !== load_bit) begin
      fail($sformatf(
           "corrected grant shadow %h, expected %h without an epoch", last_sel.shadow, load_bit));
    end
    expect_launch("no launch in the corrected select cycle", 1'b0, '0, '0);
    in = idle_in();
    in.confirm = load_bit;
    cycle_expect(in, "held cycle", 1'b0, 0);
    expect_launch("late launch", 1'b1, DIRECTED_TAG + 50, '0);
    cycle_expect(idle_in(), "dependent of the late launch", 1'b1, 6);
    expect_launch("dependent launch", 1'b1, DIRECTED_TAG + 52,
                  shadow_t'(epoch_t'(1 << ((cycle_count - 1) % NUM_EPOCHS))) << EPOCH_LSB);

    // cancel, kill and flush in the held cycle, a kill of a bit that the select
    // cycle cleared, a kill in the select cycle itself, and with two threads a
    // flush of the other thread and of its own thread alone in the held cycle
    for (int mode = 0; mode < (NUM_THREADS > 1 ? 7 : 5); mode++) begin
      empty_partition();
      in = idle_in();
      in.write[0].valid = 1'b1;
      in.write[0].idx = ent_idx_t'(2);
      in.write[0].ent = ready_entry(DIRECTED_TAG + 53);
      in.write[0].ent.src1.tag = DIRECTED_TAG + 54;
      in.write[0].ent.src1.shadow = shadow_t'(1) << 1;
      in.write[0].ent.br_mask = 16'h0004;
      in.write[0].ent.thread = thread_of(1'(mode == 6));
      step(in);
      cycle_expect(idle_in(), "plain", 1'b1, 2);
      in = idle_in();
      in.revert[1] = '{valid: 1'b1, idx: ent_idx_t'(2), fix: 2'b01};
      cycle_expect(in, "revert with fix", 1'b0, 0);
      in = idle_in();
      if (mode == 3) in.clear = 16'h0004;
      if (mode == 4) in.kill = 16'h0004;
      cycle_expect(in, "corrected", 1'b1, 2, 1'b1);
      in = idle_in();
      unique case (mode)
        0: in.cancel = shadow_t'(1) << 1;
        1, 3: in.kill = 16'h0004;
        2: in.flush = '1;
        5: in.flush = thread_vec_t'(2);
        6: in.flush = thread_vec_t'(2);
        default: ;
      endcase
      cycle_expect(in, "held cycle", 1'b0, 0);
      if (mode == 3)
        expect_launch("late launch after a clear", 1'b1, DIRECTED_TAG + 53, shadow_t'(1) << 1);
      else if (mode == 5)
        expect_launch("late launch beside a flush of the other thread", 1'b1, DIRECTED_TAG + 53,
                      shadow_t'(1) << 1);
      else expect_launch("late launch dropped", 1'b0, '0, '0);
    end
  endtask

  // A corrected multiply takes its own write-slot gate
  task automatic directed_mul_fix();
    part_in_t in;
    empty_partition();
    in = idle_in();
    in.write[0].valid = 1'b1;
    in.write[0].idx = ent_idx_t'(3);
    in.write[0].ent = ready_entry('0);
    in.write[0].ent.src1.tag = DIRECTED_TAG + 60;
    in.write[0].ent.kind.is_mul = 1'b1;
    step(in);
    in = idle_in();
    in.open.mul_open = 1'b0;
    cycle_expect(in, "plain multiply ignores the corrected gate", 1'b0, 0);
    cycle_expect(idle_in(), "plain multiply", 1'b1, 3);
    in = idle_in();
    in.revert[0] = '{valid: 1'b1, idx: ent_idx_t'(3), fix: 2'b01};
    cycle_expect(in, "revert with fix", 1'b0, 0);
    in = idle_in();
    in.open.mul_fix_open = 1'b0;
    cycle_expect(in, "corrected multiply held by its gate", 1'b0, 0);
    in = idle_in();
    in.open.mul_open = 1'b0;
    cycle_expect(in, "corrected multiply", 1'b1, 3, 1'b1);
  endtask

  // Kill, clear and cancel meet on the same entries in one cycle
  task automatic directed_kill_clear();
    part_in_t in;
    empty_partition();
    in = idle_in();
    for (int k = 0; k < 3; k++) begin
      in.write[k].valid = 1'b1;
      in.write[k].idx   = ent_idx_t'(k);
      in.write[k].ent   = ready_entry('0);
      in.write[k].ent.src1.tag    = DIRECTED_TAG + 40;
      in.write[k].ent.src1.shadow = shadow_t'(1) << 1;
    end
    in.write[0].ent.br_mask = 16'h0001;
    in.write[1].ent.br_mask = 16'h0002;
    in.write[2].ent.br_mask = 16'h0003;
    in.open.any_open = 1'b0;
    step(in);
    in = idle_in();
    in.kill = 16'h0001;
    in.clear = 16'h0002;
    in.cancel = shadow_t'(1) << 1;
    cycle_expect(in, "kill cycle", 1'b0, 0);
    if (int'(prt_dsp_free_count) != NUM_ENTRIES - 1) begin
      fail($sformatf("free count %0d after kill, expected %0d", prt_dsp_free_count, NUM_ENTRIES - 1
           ));
    end
    in = idle_in();
    in.kill = 16'h0002;
    in.bus[BUS_LD0] = '{valid: 1'b1, tag: DIRECTED_TAG + 40, shadow: '0};
    cycle_expect(in, "cleared bit no longer kills", 1'b1, 1);
    if (last_sel.br_mask != '0) fail("cleared mask bit still set");
  endtask

  // A killed entry can be granted in its kill cycle and is freed at its end. A
  // dispatch write killed in its write cycle leaves its data and a free entry.
  // A kill and a cancel on the same entries in one cycle free them both.
  task automatic directed_kill_grant();
    part_in_t in;
    empty_partition();
    in = idle_in();
    for (int k = 0; k < 2; k++) begin
      in.write[k].valid = 1'b1;
      in.write[k].idx   = ent_idx_t'(4 + k);
      in.write[k].ent   = ready_entry('0);
    end
    in.write[0].ent.br_mask = 16'h0008;
    in.open.any_open = 1'b0;
    step(in);
    in = idle_in();
    in.kill = 16'h0008;
    cycle_expect(in, "grant in its own kill cycle", 1'b1, 4);
    if (last_sel.br_mask !== 16'h0008) fail("killed grant lost its branch mask");
    if (prt_dsp_valid_vec[4] !== 1'b0 || int'(prt_dsp_free_count) != NUM_ENTRIES - 1) begin
      fail($sformatf("killed grant not freed: valid %b, free count %0d", prt_dsp_valid_vec[4],
                     prt_dsp_free_count));
    end
    cycle_expect(idle_in(), "next entry after the killed grant", 1'b1, 5);

    empty_partition();
    in = idle_in();
    in.write[0].valid = 1'b1;
    in.write[0].idx = ent_idx_t'(7);
    in.write[0].ent = ready_entry(DIRECTED_TAG + 70);
    in.write[0].ent.src1.tag = DIRECTED_TAG + 71;
    in.write[0].ent.br_mask = 16'h0004;
    in.kill = 16'h0004;
    cycle_expect(in, "write killed in its write cycle", 1'b0, 0);
    if (prt_dsp_valid_vec[7] !== 1'b0 || int'(prt_dsp_free_count) != NUM_ENTRIES) begin
      fail($sformatf("killed write took its entry: valid %b, free count %0d", prt_dsp_valid_vec[7],
                     prt_dsp_free_count));
    end
    if (u_dut.ent_fixed_q[7].dest_tag !== preg_t'(DIRECTED_TAG + 70) ||
        u_dut.src_tag_q[7][0] !== preg_t'(DIRECTED_TAG + 71)) begin
      fail("killed write did not write its data");
    end
    cycle_expect(idle_in(), "no grant of a killed write", 1'b0, 0);

    empty_partition();
    in = idle_in();
    for (int k = 0; k < 3; k++) begin
      in.write[k].valid = 1'b1;
      in.write[k].idx   = ent_idx_t'(k);
      in.write[k].ent   = ready_entry('0);
      in.write[k].ent.src1.tag    = DIRECTED_TAG + 72;
      in.write[k].ent.src1.shadow = shadow_t'(1) << 2;
    end
    in.write[0].ent.br_mask = 16'h0010;
    in.write[1].ent.br_mask = 16'h0010;
    step(in);
    cycle_expect(idle_in(), "issue before the kill", 1'b1, 0);
    in = idle_in();
    in.kill = 16'h0010;
    in.cancel = shadow_t'(1) << 2;
    cycle_expect(in, "kill and cancel on the same entries", 1'b0, 0);
    if (prt_dsp_valid_vec[2:0] !== 3'b100 || int'(prt_dsp_free_count) != NUM_ENTRIES - 1) begin
      fail($sformatf("kill with cancel: valid %b, free count %0d", prt_dsp_valid_vec[2:0],
                     prt_dsp_free_count));
    end
    in = idle_in();
    in.bus[BUS_LD0] = '{valid: 1'b1, tag: DIRECTED_TAG + 72, shadow: '0};
    cycle_expect(in, "survivor woken again", 1'b1, 2);
  endtask

  // A flush of one thread frees its entries only. In the same cycle the other
  // thread's entries take a kill, a clear, a cancel, a wakeup, a release and a
  // revert, and the grant goes to the oldest eligible entry of the other thread.
  task automatic directed_thread_flush(int flushed);
    part_in_t in;
    thread_t  gone;
    thread_t  kept;
    gone = thread_t'(flushed);
    kept = ~gone;
    empty_partition();

    // E F B A C D, oldest first, and G H in the next cycle
    in = idle_in();
    in.open.any_open = 1'b0;
    for (int k = 0; k < 6; k++) begin
      in.write[k].valid = 1'b1;
      in.write[k].idx   = ent_idx_t'(k);
      in.write[k].ent   = ready_entry('0);
      in.write[k].ent.thread = kept;
    end
    in.write[2].ent.thread = gone;
    in.write[3].ent.br_mask = 16'h0020;
    in.write[4].ent.src1.tag = DIRECTED_TAG + 80;
    in.write[4].ent.src1.shadow = shadow_t'(1) << 1;
    in.write[5].ent.src1.tag = DIRECTED_TAG + 81;
    in.write[5].ent.src1.ready = 1'b0;
    step(in);
    in = idle_in();
    in.open.any_open = 1'b0;
    for (int k = 0; k < 2; k++) begin
      in.write[k].valid = 1'b1;
      in.write[k].idx   = ent_idx_t'(6 + k);
      in.write[k].ent   = ready_entry('0);
    end
    in.write[0].ent.thread = gone;
    in.write[1].ent.thread = kept;
    in.write[1].ent.br_mask = 16'h0040;
    step(in);
    cycle_expect(idle_in(), "E", 1'b1, 0);
    cycle_expect(idle_in(), "F", 1'b1, 1);
    if (prt_dsp_thread_count[gone] != 2 || prt_dsp_thread_count[kept] != 6) begin
      fail($sformatf("thread counts %0d/%0d before the flush, expected 2/6",
                     prt_dsp_thread_count[gone], prt_dsp_thread_count[kept]));
    end

    in = idle_in();
    in.flush = thread_vec_t'(1 << flushed);
    in.kill = 16'h0020;
    in.clear = 16'h0040;
    in.cancel = shadow_t'(1) << 1;
    in.confirm = shadow_t'(1) << 2;
    in.bus[BUS_LD0] = '{valid: 1'b1, tag: DIRECTED_TAG + 81, shadow: '0};
    in.rel[0] = '{valid: 1'b1, idx: ent_idx_t'(0)};
    in.revert[1] = '{valid: 1'b1, idx: ent_idx_t'(1), fix: 2'b00};
    cycle_expect(in, "flush cycle grants the killed entry A of the other thread", 1'b1, 3);
    if (last_sel.thread !== kept) fail("grant in the flush cycle has the flushed thread");
    if (prt_dsp_valid_vec[7:0] !== 8'b1011_0010) begin
      fail($sformatf("valid %b after a one-thread flush, expected 10110010",
                     prt_dsp_valid_vec[7:0]));
    end
    if (prt_dsp_thread_count[gone] != 0 || prt_dsp_thread_count[kept] != 4 ||
        int'(prt_dsp_free_count) != NUM_ENTRIES - 4) begin
      fail($sformatf("counts %0d/%0d free %0d after a one-thread flush, expected 0/4/%0d",
                     prt_dsp_thread_count[gone], prt_dsp_thread_count[kept], prt_dsp_free_count,
                     NUM_ENTRIES - 4));
    end

    cycle_expect(idle_in(), "reverted F", 1'b1, 1);
    cycle_expect(idle_in(), "woken D", 1'b1, 5);
    cycle_expect(idle_in(), "cleared H", 1'b1, 7);
    if (last_sel.br_mask != '0) fail("clear in the flush cycle was lost");
    cycle_expect(idle_in(), "cancelled C waits", 1'b0, 0);
    in = idle_in();
    in.bus[BUS_LD1] = '{valid: 1'b1, tag: DIRECTED_TAG + 80, shadow: '0};
    cycle_expect(in, "C woken again", 1'b1, 4);
  endtask

  // Three sources woken by three buses in one cycle make the entry eligible in that cycle,
  // the one after the broadcasts. A bus with an integer tag leaves the FP register of the
  // same index waiting, and a fix bit on the third source takes the corrected path.
  task automatic directed_three_sources();
    part_in_t in;
    preg_idx_t base;
    base = preg_idx_t'(TAG_POOL + 1);
    empty_partition();
    in = idle_in();
    in.write[0].valid = 1'b1;
    in.write[0].idx = ent_idx_t'(5);
    in.write[0].ent = ready_entry(fp_tag(base + 9));
    in.write[0].ent.src1.tag = int_tag(base);
    in.write[0].ent.src1.ready = 1'b0;
    in.write[0].ent.kind.is_mul = 1'b1;
    in.write[1].valid = 1'b1;
    in.write[1].idx = ent_idx_t'(2);
    in.write[1].ent = ready_entry(fp_tag(base + 3));
    in.write[1].ent.src1 = '{tag: fp_tag(base), ready: 1'b0, shadow: '0};
    in.write[1].ent.src2 = '{tag: fp_tag(base + 1), ready: 1'b0, shadow: '0};
    in.write[1].ent.src3 = '{tag: fp_tag(base + 2), ready: 1'b0, shadow: '0};
    in.write[1].ent.kind.is_mul = 1'b1;
    step(in);
    cycle_expect(idle_in(), "three sources waiting", 1'b0, 0);

    in = idle_in();
    in.bus[BUS_LD0] = '{valid: 1'b1, tag: fp_tag(base), shadow: '0};
    in.bus[BUS_MDU] = '{valid: 1'b1, tag: fp_tag(base + 1), shadow: '0};
    in.bus[BUS_FPU] = '{valid: 1'b1, tag: fp_tag(base + 2), shadow: shadow_t'(1) << 3};
    cycle_expect(in, "three buses in one cycle", 1'b1, 2);
    if (last_sel.src1_tag !== fp_tag(base) || last_sel.src2_tag !== fp_tag(base + 1) ||
        last_sel.src3_tag !== fp_tag(base + 2) || last_sel.shadow !== shadow_t'(1) << 3 ||
        last_sel.src_spec !== 3'b100) begin
      fail($sformatf("three-source grant %p", last_sel));
    end
    cycle_expect(idle_in(), "integer tag of the same index is still waiting", 1'b0, 0);
    in = idle_in();
    in.bus[0] = '{valid: 1'b1, tag: int_tag(base), shadow: '0};
    cycle_expect(in, "integer source woken by its own class", 1'b1, 5);

    in = idle_in();
    in.revert[0] = '{valid: 1'b1, idx: ent_idx_t'(2), fix: 3'b100};
    cycle_expect(in, "revert with a fix bit on the third source", 1'b0, 0);
    in = idle_in();
    in.open.mul_fix_open = 1'b0;
    cycle_expect(in, "corrected op waits for its slot", 1'b0, 0);
    cycle_expect(idle_in(), "corrected on the third source", 1'b1, 2, 1'b1);
    if (last_sel.src_fix !== 3'b100) fail($sformatf("source fix %b, expected 100", last_sel.src_fix));
    in = idle_in();
    in.revert[0] = '{valid: 1'b1, idx: ent_idx_t'(2), fix: 3'b000};
    cycle_expect(in, "plain revert", 1'b0, 0);
    in = idle_in();
    in.scrub = '{valid: 1'b1, tag: int_tag(base + 2)};
    cycle_expect(in, "integer notice leaves the FP fix bit", 1'b1, 2, 1'b1);
    in = idle_in();
    in.revert[0] = '{valid: 1'b1, idx: ent_idx_t'(2), fix: 3'b000};
    cycle_expect(in, "plain revert", 1'b0, 0);
    in = idle_in();
    in.fp_scrub = '{valid: 1'b1, tag: fp_tag(base + 2)};
    cycle_expect(in, "FP notice makes it plain", 1'b1, 2, 1'b0);

    // two of three woken leave the entry waiting until the third comes
    in = idle_in();
    in.rel[0] = '{valid: 1'b1, idx: ent_idx_t'(2)};
    in.rel[1] = '{valid: 1'b1, idx: ent_idx_t'(5)};
    in.write[0].valid = 1'b1;
    in.write[0].idx = ent_idx_t'(7);
    in.write[0].ent = ready_entry(fp_tag(base + 8));
    in.write[0].ent.src1 = '{tag: fp_tag(base + 4), ready: 1'b0, shadow: '0};
    in.write[0].ent.src2 = '{tag: fp_tag(base + 5), ready: 1'b0, shadow: '0};
    in.write[0].ent.src3 = '{tag: fp_tag(base + 6), ready: 1'b0, shadow: '0};
    cycle_expect(in, "release and write", 1'b0, 0);
    in = idle_in();
    in.bus[BUS_LD1] = '{valid: 1'b1, tag: fp_tag(base + 4), shadow: '0};
    in.bus[BUS_FPU] = '{valid: 1'b1, tag: fp_tag(base + 6), shadow: '0};
    cycle_expect(in, "two of three", 1'b0, 0);
    in = idle_in();
    in.bus[BUS_LD0] = '{valid: 1'b1, tag: fp_tag(base + 5), shadow: shadow_t'(1) << 1};
    in.cancel = shadow_t'(1) << 1;
    cycle_expect(in, "third under cancel", 1'b0, 0);
    in = idle_in();
    in.bus[BUS_LD0] = '{valid: 1'b1, tag: fp_tag(base + 5), shadow: '0};
    cycle_expect(in, "third", 1'b1, 7);
  endtask

  // MAIN SEQUENCE
  initial begin
    done        = 1'b0;
    cycle_count = 0;
    stim        = '0;
    void'($urandom(seed * 16 + ENV_ID));
    @(posedge rst_n);
    @(posedge clk);
    #1;
    if (IS_ALU) begin
      directed_chain();
      directed_wake_under_cancel();
      directed_epoch_cancel();
      directed_late_launch();
      directed_kill_clear();
    end
    directed_kill_grant();
    if (PART_CLASS inside {CLASS_MDU, CLASS_FP}) directed_mul_fix();
    if (NUM_SRC > 2) directed_three_sources();
    directed_fix();
    directed_urgent();
    if (PART_CLASS == CLASS_AGU) begin
      directed_due_load();
      directed_kept_load();
      directed_returned_load();
    end
    directed_hold();
    directed_scrub();
    if (NUM_THREADS > 1) begin
      directed_thread_flush(0);
      directed_thread_flush(1);
    end
    empty_partition();

    // random traffic in three moods: busy, cancel-heavy, and sparse
    for (int n = 0; n < num_cycles; n++) begin
      int mood;
      mood = (n / 500) % 3;
      if (!rst_n) begin
        step(idle_in());
      end else if (mood == 0) begin
        step(random_in(70, 5));
      end else if (mood == 1) begin
        step(random_in(50, 25));
      end else begin
        step(random_in(20, 3));
      end
    end
    step(idle_in());
    done = 1'b1;
  end

endmodule
