// ENVIRONMENT
// Every model runs from one thread at the clock edge, so their order is
// fixed and never depends on the simulator.
typedef class rn_test;

typedef cmp_t [NUM_CMP-1:0] cmp_vector_t;
typedef bit [MAX_THREADS-1:0] thread_set_t;

class rn_apb_access;
  bit write;
  logic [APB_ADDR_W-1:0] addr;
  logic [APB_DATA_W-1:0] wdata;
  logic [APB_DATA_W-1:0] rdata;
  bit slverr;
  bit done;
  int start_cycle = -1;
  int done_cycle = -1;
endclass

class rn_env;
  localparam int APB_WAIT_LIMIT = 16;
  // Both register files are cleared before dispatch opens
  localparam int INIT_CYCLES = PRF_INIT_CYCLES > FP_PRF_INIT_CYCLES ? PRF_INIT_CYCLES : FP_PRF_INIT_CYCLES;

  virtual rn_cluster_if vif;
  rn_backdoor backdoor;
  string test_name;
  rn_test test;

  rn_book book;
  rn_knobs knobs;
  rn_ref_model ref_model;
  rn_generator generator;
  rn_rename rename;
  rn_rob rob;
  rn_frontend frontend;
  rn_lsu lsu;

  // Threads. The single names above are thread 0's.
  int num_threads = NUM_THREADS;
  thread_set_t threads_on = 1;
  rn_knobs thread_knobs[MAX_THREADS];
  rn_ref_model ref_models[MAX_THREADS];
  rn_generator generators[MAX_THREADS];
  rn_rename renames[MAX_THREADS];
  rn_rob robs[MAX_THREADS];
  rn_rename_pool pool;
  rn_interleave interleave;
  int takes_since_reset;

  // Flush requests. With widen_flush every request names every thread, the
  // full flush of release 1.0, which is what the single-thread tests ask for.
  bit widen_flush = 1'b1;
  int unsigned full_flush_per_10k;
  thread_set_t flush_request;  // asked for by a test, driven in the next cycle
  thread_set_t flush_driven;  // driven in the cycle being formed
  thread_set_t flush_now;  // on the port in the cycle being checked
  thread_set_t flush_last;  // on the port in the cycle before

  int cycle = -1;
  bit in_reset = 1'b1;
  int release_cycle = -1;
  int first_ready_cycle = -1;
  int resets;
  int last_completion_cycle = -1;
  int stall_run;  // consecutive cycles in which the offered group waits
  bit releasing;  // the reset ends after this cycle, so a flush may follow it
  bit ready_late;  // dispatch ready missed its deadline after this reset
  bit flush_prev;  // a flush of thread 0 was requested in the previous cycle
  int last_flush_cycle = -100;  // cycle of the last flush request

  // Port values of the cycle being checked
  bit sample_rst_n;
  thread_vec_t sample_ready;  // one ready bit per thread
  cmp_t [NUM_CMP-1:0] sample_cmp;
  br_mask_t sample_kill;
  br_mask_t sample_clear;
  br_resolve_t [NUM_BR_ALU-1:0] sample_resolve;
  pc_req_t [NUM_BR_ALU-1:0] sample_pc_req;
  lsu_req_t [1:0] sample_lsu_req;
  logic [1:0] sample_fill_ready;
  std_data_t sample_std;
  bit sample_pready;
  logic [APB_DATA_W-1:0] sample_prdata;
  bit sample_pslverr;
  bit sample_irq;
  sel_t [NUM_PARTS-1:0] probe_grant;  // partition grants in mid-cycle, set by the top module

  // APB master
  rn_apb_access apb_queue[$];
  rn_apb_access apb_current;
  bit apb_access_phase;

  function new(virtual rn_cluster_if vif, string test_name);
    this.vif = vif;
    this.test_name = test_name;
    book = new();
    foreach (thread_knobs[thread]) thread_knobs[thread] = new();
    knobs = thread_knobs[0];
    book.knobs = knobs;
    pool = new(knobs);
    interleave = new();
    foreach (renames[thread]) begin
      ref_models[thread] = new(thread);
      generators[thread] = new(book, thread_knobs[thread]);
      renames[thread] = new(thread, book, thread_knobs[thread], ref_models[thread],
                            generators[thread], pool);
      robs[thread] = new(thread, book, renames[thread], thread_knobs[thread]);
    end
    ref_model = ref_models[0];
    generator = generators[0];
    rename = renames[0];
    rob = robs[0];
    frontend = new(book);
    lsu = new(book);
    foreach (lsu.knobs[thread]) lsu.knobs[thread] = thread_knobs[thread];
    rename_reset();
  endfunction

  // THREADS
  function bit thread_on(int thread);
    return thread >= 0 && thread < num_threads && threads_on[thread];
  endfunction

  function int active_threads();
    int count = 0;
    for (int thread = 0; thread < num_threads; thread++) count += threads_on[thread];
    return count;
  endfunction

  function thread_set_t all_threads();
    return thread_set_t'((1 << num_threads) - 1);
  endfunction

  // A thread takes its 31 registers from a free list that nothing has
  // written since reset, so it can only be started before the first group.
  function void enable_thread(int thread, bit copy_knobs = 1'b1);
    if (thread < 0 || thread >= num_threads) begin
      book.fatal($sformatf("testbench: this build has no thread %0d", thread));
      return;
    end
    if (copy_knobs && thread != 0) thread_knobs[thread].copy_from(knobs);
    if (threads_on[thread]) return;
    if (takes_since_reset > 0) begin
      book.fatal($sformatf("testbench: thread %0d started after the first group", thread));
      return;
    end
    threads_on[thread] = 1'b1;
    renames[thread].reset(1'b1);
  endfunction

  function void request_flush(thread_set_t threads);
    flush_request |= threads;
  endfunction

  function rn_rename offering_rename();
    foreach (renames[thread]) if (renames[thread].offering) return renames[thread];
    return null;
  endfunction

  function bit generators_done();
    for (int thread = 0; thread < num_threads; thread++)
    if (threads_on[thread] && !generators[thread].done()) return 1'b0;
    return 1'b1;
  endfunction

  function bit rename_waiting();
    for (int thread = 0; thread < num_threads; thread++)
    if (threads_on[thread] && renames[thread].wait_until > cycle) return 1'b1;
    return 1'b0;
  endfunction

  function void rename_reset();
    pool.reset();
    foreach (renames[thread]) renames[thread].reset(thread_on(thread));
    interleave.order.delete();
    takes_since_reset = 0;
  endfunction

  // One thread alone offers its group until it is taken
  function void form_group(int next_cycle);
    if (active_threads() > 1) begin
      offer_ready_thread(next_cycle);
      return;
    end
    if (offering_rename() != null) return;
    for (int thread = 0; thread < num_threads; thread++)
    if (threads_on[thread]) renames[thread].form_group(next_cycle);
  endfunction

  // Each thread keeps its formed group, and the offer goes to a thread whose
  // ready bit was high in this cycle. A group whose thread's bit is low is
  // withdrawn and offered again later, which the interface allows. With
  // every bit low one of the held groups is offered all the same.
  function void offer_ready_thread(int next_cycle);
    int held[$];
    int ready[$];
    for (int thread = 0; thread < num_threads; thread++) begin
      if (!threads_on[thread]) continue;
      renames[thread].form_group(next_cycle);
      renames[thread].offering = 1'b0;
      if (renames[thread].held.size() == 0) continue;
      held.push_back(thread);
      if (sample_ready[thread]) ready.push_back(thread);
    end
    if (ready.size() == 0) ready = held;
    if (ready.size() > 0) begin
      int chosen = interleave.pick(ready);
      if (chosen >= 0) renames[chosen].offering = 1'b1;
    end
  endfunction

  // END CHECKS
  // With nothing in flight every tag is free and every register is free or
  // in exactly one map.
  function void check_no_leaks();
    int seen[int];
    if (book.window.size() > 0 || offering_rename() != null) begin
      book.error($sformatf("leak check with %0d micro-ops in flight", book.window.size()));
      return;
    end
    if (pool.tags_busy != '0)
      book.error($sformatf("branch tags %h still busy with nothing in flight", pool.tags_busy));
    foreach (pool.free_list[i]) seen[int'(pool.free_list[i])]++;
    foreach (pool.fp_free_list[i]) seen[int'(pool.fp_free_list[i])]++;
    for (int thread = 0; thread < num_threads; thread++)
    if (threads_on[thread])
      for (int arch = 1; arch < NUM_ARCH; arch++) seen[int'(renames[thread].map[arch])]++;
    if (seen.exists(0)) book.error("register 0 is free or mapped");
    for (int index = 1; index < NUM_PREGS; index++) begin
      int tag = int'(int_tag(preg_idx_t'(index)));
      if (!seen.exists(tag)) book.error($sformatf("register %0d leaked", index));
      else if (seen[tag] > 1) book.error($sformatf("register %0d held %0d times", index, seen[tag]));
    end
    for (int index = 0; index < NUM_FP_PREGS; index++) begin
      int tag = int'(fp_tag(preg_idx_t'(index)));
      if (!seen.exists(tag)) book.error($sformatf("FP register %0d leaked", index));
      else if (seen[tag] > 1) book.error($sformatf("FP register %0d held %0d times", index, seen[tag]));
    end
    if (seen.size() != NUM_PREGS - 1 + NUM_FP_PREGS)
      book.error($sformatf("%0d distinct registers free or mapped, expected %0d", seen.size(),
                           NUM_PREGS - 1 + NUM_FP_PREGS));
  endfunction

  function void thread_figures();
    for (int thread = 0; thread < num_threads; thread++) begin
      if (!threads_on[thread]) continue;
      figure($sformatf("retired_t%0d", thread), real'(book.thread_retired[thread]), "ops");
      figure($sformatf("completions_t%0d", thread), real'(book.thread_completions[thread]), "ops");
      figure($sformatf("flushes_t%0d", thread), real'(book.thread_flushes[thread]), "flushes");
      figure($sformatf("mispredicts_t%0d", thread), real'(book.thread_mispredicts[thread]),
             "branches");
    end
  endfunction

  function void figure(string name, real value, string unit);
    $display("RN_FIGURE %s %0.3f %s", name, value, unit);
  endfunction

  function bit failed();
    return book.errors > 0;
  endfunction

  // RESET
  // The reset falls after time zero, so that an asynchronous reset sees an
  // edge even when the simulator starts it low.
  task start(int hold_cycles = 4);
    #1 vif.rst_n = 1'b0;
    // The coverage simulator drops a first clocking-block drive of 1 on
    // apb_pwrite unless a drive of 0 came before it, so drive the idle value once.
    vif.cb.apb_pwrite <= 1'b0;
    hold_reset(hold_cycles);
    vif.rst_n <= 1'b1;
  endtask

  // The last reset cycle drives the inputs of the first cycle after it
  task hold_reset(int hold_cycles);
    repeat (hold_cycles - 1) step();
    releasing = 1'b1;
    step();
    releasing = 1'b0;
  endtask

  // Reset in mid-traffic. An asynchronous assertion lands between edges;
  // the release is always synchronous to the clock.
  task reset_dut(int hold_cycles, bit asynchronous, bit apb_after = 1'b0);
    if (asynchronous) begin
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
    end else begin
      vif.rst_n <= 1'b0;
    end
    hold_reset(hold_cycles);
    if (apb_after) apb_start_now(apb_read(12'h000));
    vif.rst_n <= 1'b1;
  endtask

  function void models_reset();
    foreach (book.window[i]) begin
      book.window[i].flushed = 1'b1;
      book.leave(book.window[i]);
    end
    book.window.delete();
    rename_reset();
    foreach (robs[thread]) robs[thread].reset();
    frontend.reset();
    lsu.reset();
    resets++;
  endfunction

  // APB
  function rn_apb_access apb_read(logic [APB_ADDR_W-1:0] addr);
    rn_apb_access access = new();
    access.addr = addr;
    apb_queue.push_back(access);
    return access;
  endfunction

  // Put the setup phase of an access into the cycle driven at this edge
  function void apb_start_now(rn_apb_access access);
    apb_current = access;
    apb_access_phase = 1'b0;
    foreach (apb_queue[i])
    if (apb_queue[i] == access) begin
      apb_queue.delete(i);
      break;
    end
    access.start_cycle = cycle + 1;
    vif.cb.apb_psel <= 1'b1;
    vif.cb.apb_penable <= 1'b0;
    vif.cb.apb_pwrite <= access.write;
    vif.cb.apb_paddr <= access.addr;
    vif.cb.apb_pwdata <= access.wdata;
  endfunction

  function void apb_step();
    if (apb_current != null && apb_access_phase && sample_pready) begin
      apb_current.done = 1'b1;
      apb_current.done_cycle = cycle;
      apb_current.rdata = sample_prdata;
      apb_current.slverr = sample_pslverr;
      apb_current = null;
    end else if (apb_current != null && apb_access_phase
                 && cycle - apb_current.start_cycle > APB_WAIT_LIMIT) begin
      book.error($sformatf(
                 "APB access to %h not served in %0d cycles", apb_current.addr, APB_WAIT_LIMIT));
      apb_current = null;
    end else if (apb_current != null) begin
      if (apb_access_phase && sample_rst_n && cycle != release_cycle)
        book.error($sformatf(
                   "APB access to %h waits in cycle %0d after reset",
                   apb_current.addr,
                   cycle - release_cycle
                   ));
      apb_access_phase = 1'b1;
    end
    if (apb_current == null && apb_queue.size() > 0) begin
      apb_start_now(apb_queue[0]);
      return;
    end
    vif.cb.apb_psel <= apb_current != null;
    vif.cb.apb_penable <= apb_current != null && apb_access_phase;
  endfunction

  // ONE CYCLE
  task step();
    @(vif.cb);
    cycle++;
    book.cycle = cycle;
    sample ();
    if (!sample_rst_n) reset_cycle();
    else run_cycle();
    if (test != null) test.cycle_hook(cycle);
    drive();
  endtask

  function void sample ();
    sample_rst_n = vif.cb.rst_n;
    sample_ready = vif.cb.dsp_ren_ready;
    sample_cmp = vif.cb.cls_rob_cmp;
    sample_kill = vif.cb.cls_all_kill_mask;
    sample_clear = vif.cb.cls_all_clear_mask;
    sample_resolve = vif.cb.cls_fe_resolve;
    sample_pc_req = vif.cb.cls_fe_pc_req;
    sample_lsu_req = vif.cb.cls_lsu_req;
    sample_fill_ready = vif.cb.cls_lsu_fill_ready;
    sample_std = vif.cb.cls_lsu_std;
    sample_pready = vif.cb.apb_pready;
    sample_prdata = vif.cb.apb_prdata;
    sample_pslverr = vif.cb.apb_pslverr;
    sample_irq = vif.cb.cls_irq;
  endfunction

  function bit any_valid_out();
    bit any = sample_ready != '0 || sample_kill != '0 || sample_clear != '0 || sample_std.valid
           || sample_fill_ready != '0 || sample_irq;
    foreach (sample_cmp[i]) any |= sample_cmp[i].valid;
    foreach (sample_resolve[i]) any |= sample_resolve[i].valid;
    foreach (sample_pc_req[i]) any |= sample_pc_req[i].valid;
    foreach (sample_lsu_req[i]) any |= sample_lsu_req[i].valid;
    return any;
  endfunction

  function bit any_unknown_out();
    bit unknown = $isunknown(
        sample_ready
    ) || $isunknown(
        sample_kill
    ) || $isunknown(
        sample_clear
    ) || $isunknown(
        sample_std.valid
    ) || $isunknown(
        sample_fill_ready
    ) || $isunknown(
        sample_irq
    ) || $isunknown(
        sample_pready
    );
    foreach (sample_cmp[i]) unknown |= $isunknown(sample_cmp[i].valid);
    foreach (sample_resolve[i]) unknown |= $isunknown(sample_resolve[i].valid);
    foreach (sample_pc_req[i]) unknown |= $isunknown(sample_pc_req[i].valid);
    foreach (sample_lsu_req[i]) unknown |= $isunknown(sample_lsu_req[i].valid);
    return unknown;
  endfunction

  function void reset_cycle();
    if (!in_reset || cycle == 0) begin
      if (cycle > 0) book.note("reset asserted");
      models_reset();
    end
    in_reset = 1'b1;
    release_cycle = -1;
    first_ready_cycle = -1;
    ready_late = 1'b0;
    flush_prev = 1'b0;
    flush_now = '0;
    flush_last = '0;
    if (any_valid_out() || any_unknown_out())
      book.error("an output valid, ready or mask is not low during reset");
    if (sample_pready) book.error("apb_pready is high during reset");
    foreach (robs[thread]) robs[thread].flush_driven = 1'b0;
    flush_driven = '0;
    book.last_progress = cycle;
    apb_step();
  endfunction

  // Outputs that a flush suppresses in its own cycle and the next, for the
  // threads it names. Kill and clear are zero only when every thread is
  // flushed; otherwise they must match the other thread's resolutions.
  function void check_suppressed(thread_set_t gone, string when);
    bit every = (gone & all_threads()) == all_threads();
    foreach (sample_cmp[i])
    if (sample_cmp[i].valid && gone[sample_cmp[i].thread])
      book.error($sformatf(
                 "%s completion of thread %0d ROB index %0d part %0d in %s",
                 rn_rob::channel_name(
                     i
                 ),
                 sample_cmp[i].thread,
                 sample_cmp[i].rob_idx,
                 sample_cmp[i].part,
                 when
                 ));
    if (every && (sample_kill != '0 || sample_clear != '0))
      book.error($sformatf("kill mask %h, clear mask %h in %s", sample_kill, sample_clear, when));
    foreach (sample_resolve[i])
    if (sample_resolve[i].valid && gone[sample_resolve[i].thread])
      book.error($sformatf(
                 "ALU%0d resolution of thread %0d ROB index %0d in %s",
                 i,
                 sample_resolve[i].thread,
                 sample_resolve[i].rob_idx,
                 when
                 ));
    foreach (sample_lsu_req[i])
    if (sample_lsu_req[i].valid && gone[sample_lsu_req[i].thread])
      book.error($sformatf(
                 "AGU%0d request for thread %0d ROB index %0d in %s",
                 i,
                 sample_lsu_req[i].thread,
                 sample_lsu_req[i].rob_idx,
                 when
                 ));
    if (sample_std.valid && gone[sample_std.thread])
      book.error($sformatf(
                 "store data for thread %0d ROB index %0d in %s",
                 sample_std.thread,
                 sample_std.rob_idx,
                 when
                 ));
    if (every) begin
      if (sample_fill_ready != '0)
        book.error($sformatf("fill ready %b in %s", sample_fill_ready, when));
    end else begin
      for (int port = 0; port < 2; port++)
      if (sample_fill_ready[port] && lsu.notice[port] != null
          && gone[lsu.notice[port].uop.thread])
        book.error($sformatf(
                   "fill ready on LD%0d for a notice of thread %0d in %s",
                   port,
                   lsu.notice[port].uop.thread,
                   when
                   ));
    end
  endfunction

  function cmp_vector_t thread_completions(int thread);
    cmp_vector_t cmp = sample_cmp;
    foreach (cmp[i]) if (cmp[i].thread != thread_t'(thread)) cmp[i].valid = 1'b0;
    return cmp;
  endfunction

  // FP flags travel only with a live completion, also on a record that a
  // flush mutes
  function void check_idle_flags();
    foreach (sample_cmp[i])
    if (!sample_cmp[i].valid && sample_cmp[i].fflags !== '0)
      book.error($sformatf(
                 "%s fflags %b without a completion, flush request %b",
                 rn_rob::channel_name(
                     i
                 ),
                 sample_cmp[i].fflags,
                 flush_now
                 ));
  endfunction

  // Valid records whose thread is not zero in a one-thread build. The compare
  // with !== also catches an unknown thread bit.
  function void check_thread_bits();
    if (num_threads > 1) return;
    foreach (sample_cmp[i])
    if (sample_cmp[i].valid && sample_cmp[i].thread !== '0)
      book.error($sformatf("%s completion with thread %b", rn_rob::channel_name(i),
                           sample_cmp[i].thread));
    foreach (sample_resolve[i])
    if (sample_resolve[i].valid && sample_resolve[i].thread !== '0)
      book.error($sformatf("ALU%0d resolution with thread %b", i, sample_resolve[i].thread));
    foreach (sample_pc_req[i])
    if (sample_pc_req[i].valid && sample_pc_req[i].thread !== '0)
      book.error($sformatf("ALU%0d PC request with thread %b", i, sample_pc_req[i].thread));
    foreach (sample_lsu_req[i])
    if (sample_lsu_req[i].valid && sample_lsu_req[i].thread !== '0)
      book.error($sformatf("AGU%0d request with thread %b", i, sample_lsu_req[i].thread));
    if (sample_std.valid && sample_std.thread !== '0)
      book.error($sformatf("store data with thread %b", sample_std.thread));
  endfunction

  // The FP partition's grant of this cycle, which times every FP completion.
  // It is taken before this cycle's kill and flush remove the micro-op.
  function void note_fp_grant();
    sel_t grant = probe_grant[PART_FP];
    rn_uop uop;
    if (grant.valid !== 1'b1) return;
    uop = book.lookup(grant.rob_idx, grant.part, grant.thread);
    if (uop == null || !uop.is_fp()) return;
    uop.fp_grants++;
    uop.fp_grant_cycle = cycle;
    uop.fp_grant_fix = grant.fix;
    uop.fp_grant_cycles.push_back(cycle);
    uop.fp_grant_fixes.push_back(grant.fix);
    book.note($sformatf("FP grant%s %s", grant.fix ? " corrected" : "", uop.describe()));
  endfunction

  // A mispredicted branch whose PC request puts its kill into F or F + 1
  function void count_flushed_kill();
    foreach (book.window[i]) begin
      rn_uop uop = book.window[i];
      if (uop.fields.br_owner && uop.mispredict && !uop.resolved && uop.pc_requests > 0
          && (uop.last_pc_request == cycle - 3 || uop.last_pc_request == cycle - 2)) begin
        book.flush_with_kill++;
        return;
      end
    end
  endfunction

  function void run_cycle();
    thread_set_t gone;
    bit every;
    bit flushing;
    bit after_flush;
    bit taken;
    rn_rename current;
    flush_now = flush_driven;
    gone = flush_now | flush_last;
    every = (gone & all_threads()) == all_threads();
    flushing = flush_now != '0;
    after_flush = flush_last != '0;
    if (in_reset) begin
      in_reset = 1'b0;
      release_cycle = cycle;
    end

    if (any_unknown_out()) book.error("an output valid, ready or mask is unknown");
    check_thread_bits();
    check_idle_flags();
    note_fp_grant();

    // Register-file initialization
    if (cycle - release_cycle < INIT_CYCLES && (sample_ready != '0 || sample_fill_ready != '0))
      book.error($sformatf(
                 "ready in cycle %0d after reset, before register-file initialization",
                 cycle - release_cycle
                 ));
    if (first_ready_cycle < 0 && sample_ready != '0) begin
      first_ready_cycle = cycle;
      figure("reset_to_ready_cycles", real'(cycle - release_cycle), "cycles");
    end
    // Ready may follow the initialization by two cycles, or come in the
    // second cycle after a flush, before this fails.
    if (first_ready_cycle < 0 && !ready_late && !flushing && !after_flush
        && cycle - release_cycle >= INIT_CYCLES + 3) begin
      book.error($sformatf("dsp_ren_ready still low %0d cycles after reset", cycle - release_cycle
                 ));
      ready_late = 1'b1;
    end

    // Dispatch. A group of a flushed thread taken in the flush cycle is
    // discarded with the rest of that thread.
    if (after_flush && sample_ready != '0)
      book.error($sformatf("dsp_ren_ready %b in the cycle after a flush", sample_ready));
    current = offering_rename();
    taken = current != null && sample_ready[current.thread];
    if (taken) begin
      if (flushing && flush_now[current.thread]) book.flush_cycle_takes++;
      current.take(cycle, sample_kill, sample_clear);
      interleave.taken(current.thread);
      takes_since_reset++;
      stall_run = 0;
    end else if (current != null) begin
      book.stall_cycles++;
      stall_run++;
    end

    // Results, requests and recovery
    for (int thread = 0; thread < MAX_THREADS; thread++)
    if (flush_now[thread]) frontend.remember_doomed(thread, cycle);
    if (gone != '0)
      check_suppressed(gone, flushing ? "the flush cycle" : "the cycle after a flush");
    if (!every) begin
      frontend.check_resolutions(sample_resolve, sample_kill, sample_clear, cycle, gone);
      for (int thread = 0; thread < MAX_THREADS; thread++)
      if (!gone[thread]) robs[thread].check_completions(thread_completions(thread), sample_kill, cycle);
      frontend.check_resolved_completed(cycle);
    end
    frontend.observe_pc(sample_pc_req, cycle, gone);
    if (!every) lsu.observe(sample_lsu_req, sample_std, sample_kill, sample_clear, cycle, gone);
    lsu.handshake(sample_fill_ready, sample_kill, cycle, gone);
    if (sample_kill != '0) book.note($sformatf("kill mask %h", sample_kill));
    if (!every) begin
      for (int thread = 0; thread < MAX_THREADS; thread++)
      if (!gone[thread]) renames[thread].apply_clear(sample_clear & renames[thread].tags_busy);
      for (int thread = 0; thread < MAX_THREADS; thread++)
      if (!gone[thread]) renames[thread].apply_kill(sample_kill & renames[thread].tags_busy);
    end
    if (flushing) begin
      book.note($sformatf("flush of threads %b", flush_now));
      book.flushes++;
      if ((flush_now & all_threads()) == all_threads()) begin
        book.full_flushes++;
        count_flushed_kill();
      end else begin
        book.one_thread_flushes++;
      end
      for (int thread = 0; thread < MAX_THREADS; thread++)
      if (flush_now[thread]) begin
        renames[thread].flush();
        if (thread_on(thread)) robs[thread].flushed();
      end
      lsu.flushed(flush_now);
      last_flush_cycle = cycle;
    end
    lsu.purge();
    for (int thread = 0; thread < num_threads; thread++)
    if (threads_on[thread]) robs[thread].retire(cycle);
    apb_step();
    if (sample_irq && !knobs.allow_irq) book.error("cls_irq raised without an error injected");

    foreach (sample_cmp[i]) if (sample_cmp[i].valid) last_completion_cycle = cycle;
    if (taken) book.last_progress = cycle;
    flush_prev = flush_now[0];
    flush_last = flush_now;
  endfunction

  // Progress is a completion or a taken group. A run with nothing renamed
  // and nothing offered is idle and cannot hang.
  function void watchdog();
    if (book.window.size() == 0 && offering_rename() == null) begin
      if (!generators_done() && !rename_waiting()
          && cycle - int'(book.last_progress) > int'(knobs.watchdog_cycles))
        book.fatal($sformatf(
                   "testbench: rename offers nothing with %0d free registers, tags %h, ROB %0d",
                   pool.free_list.size(),
                   pool.tags_busy,
                   rename.rob_count
                   ));
      if (generators_done() || rename_waiting()) book.last_progress = cycle;
      return;
    end
    if (cycle - int'(book.last_progress) > int'(knobs.watchdog_cycles)) begin
      rn_uop oldest = book.oldest_outstanding();
      book.fatal($sformatf(
                 "watchdog: no completion for %0d cycles, %0d micro-ops outstanding%s%s",
                 knobs.watchdog_cycles,
                 book.outstanding(),
                 oldest != null ? ", oldest " : "",
                 oldest != null ? oldest.describe() : ", a group waits"
                 ));
      book.last_progress = cycle;
    end
  endfunction

  function void drive();
    thread_set_t flush = '0;
    int next_cycle = cycle + 1;
    rn_rename current;
    if (!in_reset || releasing) begin
      for (int thread = 0; thread < num_threads; thread++) begin
        robs[thread].decide_flush(next_cycle);
        flush[thread] = robs[thread].flush_next;
        robs[thread].flush_next = 1'b0;
      end
      if (full_flush_per_10k > 0 && $urandom_range(9999) < full_flush_per_10k)
        flush = all_threads();
      flush |= flush_request & all_threads();
      flush_request = '0;
      if (widen_flush && flush != '0) flush = all_threads();
    end
    flush_driven = flush;
    foreach (robs[thread]) robs[thread].flush_driven = flush[thread];
    form_group(next_cycle);
    lsu.prepare(next_cycle);
    current = offering_rename();
    vif.cb.ren_dsp_valid <= current != null;
    vif.cb.ren_dsp_group <= current != null ? current.group : dsp_group_t'('0);
    vif.cb.rob_cls_flush <= thread_vec_t'(flush);
    vif.cb.fe_cls_pc_rsp <= frontend.response;
    vif.cb.lsu_cls_rsp <= lsu.rsp_drive;
    vif.cb.lsu_cls_fill_notice <= lsu.notice_drive;
    vif.cb.lsu_cls_fill_data <= lsu.data_drive;
    if (!in_reset) watchdog();
  endfunction

  // RUNNING
  function bit idle();
    return generators_done() && book.window.size() == 0 && offering_rename() == null && lsu.idle();
  endfunction

  function bit stopped();
    return book.stop || book.errors >= book.max_errors;
  endfunction

  task run_cycles(int count);
    repeat (count) begin
      step();
      if (stopped()) return;
    end
  endtask

  task run_until_idle();
    while (!idle() && !stopped()) begin
      step();
      if (cycle >= int'(knobs.max_cycles))
        book.fatal($sformatf("cycle limit %0d reached", knobs.max_cycles));
    end
  endtask

  // END OF TEST
  function void report();
    $display("RN_STATS dispatched %0d completed %0d retired %0d killed %0d flushed %0d",
             book.dispatched, book.completions, book.retired, book.killed, book.flushed);
    $display(
        "RN_STATS kills %0d clears %0d flushes %0d (with kill %0d, group taken %0d) resolutions %0d/%0d mispredicts %0d/%0d",
        book.kills, book.clears, book.flushes, book.flush_with_kill, book.flush_cycle_takes,
        book.resolutions[0], book.resolutions[1], book.mispredicts[0], book.mispredicts[1]);
    $display(
        "RN_STATS groups %0d stall cycles %0d taken in kill cycle %0d in clear cycle %0d same-cycle resolutions %0d",
        takes_total(), book.stall_cycles, book.kill_cycle_takes, book.clear_cycle_takes,
        book.same_cycle_resolutions);
    $display(
        "RN_STATS loads hit %0d miss %0d replay %0d fills %0d store addresses %0d store data %0d",
        lsu.hits, lsu.misses, lsu.replays, lsu.fills_taken, lsu.store_addresses, lsu.store_data);
    $display("RN_STATS cycles %0d resets %0d", cycle, resets);
    for (int thread = 0; thread < num_threads; thread++)
    if (threads_on[thread])
      $display("RN_STATS thread %0d FP ops retired %0d, flags accrued %b", thread,
               robs[thread].fp_retired, robs[thread].accrued);
    if (active_threads() > 1 || book.one_thread_flushes > 0) begin
      $display("RN_STATS flushes full %0d one-thread %0d", book.full_flushes, book.one_thread_flushes);
      for (int thread = 0; thread < num_threads; thread++)
      $display(
          "RN_STATS thread %0d groups %0d dispatched %0d completed %0d retired %0d killed %0d flushed %0d flushes %0d mispredicts %0d",
          thread, book.thread_groups[thread], book.thread_dispatched[thread],
          book.thread_completions[thread], book.thread_retired[thread],
          book.thread_killed[thread], book.thread_flushed[thread], book.thread_flushes[thread],
          book.thread_mispredicts[thread]);
    end
  endfunction

  function int takes_total();
    int total = 0;
    foreach (renames[thread]) total += renames[thread].takes;
    return total;
  endfunction

  function void finish();
    report();
    if (book.errors > 0) begin
      $display("RN_TEST FAIL %s %0d errors, first at %s", test_name, book.errors, book.first_error);
      $error("test %s failed", test_name);
    end else begin
      $display("RN_TEST PASS %s", test_name);
    end
    $finish;
  endfunction
endclass
