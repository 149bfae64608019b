// ENVIRONMENT
// Every model runs from one thread at the clock edge, so their order is
// fixed and never depends on the simulator.
typedef class rn_test;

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

  int cycle = -1;
  bit in_reset = 1'b1;
  int release_cycle = -1;
  int first_ready_cycle = -1;
  int resets;
  int last_completion_cycle = -1;
  int stall_run;  // consecutive cycles in which the offered group waits
  bit releasing;  // the reset ends after this cycle, so a flush may follow it
  bit ready_late;  // dispatch ready missed its deadline after this reset
  bit flush_prev;  // a flush was requested in the previous cycle
  int last_flush_cycle = -100;  // cycle of the last flush request

  // Port values of the cycle being checked
  bit sample_rst_n;
  bit sample_ready;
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
    knobs = new();
    book.knobs = knobs;
    ref_model = new();
    generator = new(book);
    rename = new(book, ref_model, generator);
    rob = new(book, rename);
    frontend = new(book);
    lsu = new(book);
    rename.reset();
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
    rename.reset();
    rob.reset();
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
    bit any = sample_ready || sample_kill != '0 || sample_clear != '0 || sample_std.valid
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
    if (any_valid_out() || any_unknown_out())
      book.error("an output valid, ready or mask is not low during reset");
    if (sample_pready) book.error("apb_pready is high during reset");
    rob.flush_driven   = 1'b0;
    book.last_progress = cycle;
    apb_step();
  endfunction

  // Outputs that the flush suppresses in its own cycle and the next
  function void check_suppressed(string when);
    foreach (sample_cmp[i])
    if (sample_cmp[i].valid)
      book.error($sformatf(
                 "%s completion of ROB index %0d part %0d in %s",
                 rn_rob::channel_name(
                     i
                 ),
                 sample_cmp[i].rob_idx,
                 sample_cmp[i].part,
                 when
                 ));
    if (sample_kill != '0 || sample_clear != '0)
      book.error($sformatf("kill mask %h, clear mask %h in %s", sample_kill, sample_clear, when));
    foreach (sample_resolve[i])
    if (sample_resolve[i].valid)
      book.error($sformatf(
                 "ALU%0d resolution of ROB index %0d in %s", i, sample_resolve[i].rob_idx, when));
    foreach (sample_lsu_req[i])
    if (sample_lsu_req[i].valid)
      book.error($sformatf(
                 "AGU%0d request for ROB index %0d in %s", i, sample_lsu_req[i].rob_idx, when));
    if (sample_std.valid)
      book.error($sformatf("store data for ROB index %0d in %s", sample_std.rob_idx, when));
    if (sample_fill_ready != '0)
      book.error($sformatf("fill ready %b in %s", sample_fill_ready, when));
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
    bit flushing = rob.flush_driven;
    bit after_flush = flush_prev;
    bit taken;
    if (in_reset) begin
      in_reset = 1'b0;
      release_cycle = cycle;
    end

    if (any_unknown_out()) book.error("an output valid, ready or mask is unknown");

    // Register-file initialization
    if (cycle - release_cycle < PRF_INIT_CYCLES && (sample_ready || sample_fill_ready != '0))
      book.error($sformatf(
                 "ready in cycle %0d after reset, before register-file initialization",
                 cycle - release_cycle
                 ));
    if (first_ready_cycle < 0 && sample_ready) begin
      first_ready_cycle = cycle;
      figure("reset_to_ready_cycles", real'(cycle - release_cycle), "cycles");
    end
    // Ready may follow the initialization by two cycles, or come in the
    // second cycle after a flush, before this fails.
    if (first_ready_cycle < 0 && !ready_late && !flushing && !after_flush
        && cycle - release_cycle >= PRF_INIT_CYCLES + 3) begin
      book.error($sformatf("dsp_ren_ready still low %0d cycles after reset", cycle - release_cycle
                 ));
      ready_late = 1'b1;
    end

    // Dispatch. A group taken in the flush cycle is discarded with the rest.
    if (after_flush && sample_ready) book.error("dsp_ren_ready is high in the cycle after a flush");
    taken = rename.offering && sample_ready;
    if (taken) begin
      rename.take(cycle, sample_kill, sample_clear);
      stall_run = 0;
      if (flushing) book.flush_cycle_takes++;
    end else if (rename.offering) begin
      book.stall_cycles++;
      stall_run++;
    end

    // Results, requests and recovery
    if (flushing) frontend.remember_doomed(cycle);
    if (flushing || after_flush) begin
      check_suppressed(flushing ? "the flush cycle" : "the cycle after a flush");
      frontend.observe_pc(sample_pc_req, cycle, 1'b1);
      lsu.handshake(sample_fill_ready, sample_kill, cycle, 1'b1);
    end else begin
      frontend.check_resolutions(sample_resolve, sample_kill, sample_clear, cycle);
      rob.check_completions(sample_cmp, sample_kill, cycle);
      frontend.check_resolved_completed(cycle);
      frontend.observe_pc(sample_pc_req, cycle, 1'b0);
      lsu.observe(sample_lsu_req, sample_std, sample_kill, sample_clear, cycle, 1'b0);
      lsu.handshake(sample_fill_ready, sample_kill, cycle, 1'b0);
      rename.apply_clear(sample_clear);
      rename.apply_kill(sample_kill);
    end
    if (flushing) begin
      count_flushed_kill();
      rename.flush();
      rob.flushed();
      lsu.flushed();
      last_flush_cycle = cycle;
    end
    lsu.purge();
    rob.retire(cycle);
    apb_step();
    if (sample_irq && !knobs.allow_irq) book.error("cls_irq raised without an error injected");

    foreach (sample_cmp[i]) if (sample_cmp[i].valid) last_completion_cycle = cycle;
    if (taken) book.last_progress = cycle;
    flush_prev = flushing;
  endfunction

  // Progress is a completion or a taken group. A run with nothing renamed
  // and nothing offered is idle and cannot hang.
  function void watchdog();
    if (book.window.size() == 0 && !rename.offering) begin
      if (!generator.done() && rename.wait_until <= cycle
          && cycle - int'(book.last_progress) > int'(knobs.watchdog_cycles))
        book.fatal($sformatf(
                   "testbench: rename offers nothing with %0d free registers, tags %h, ROB %0d",
                   rename.free_list.size(),
                   rename.tags_busy,
                   rename.rob_count
                   ));
      if (generator.done() || rename.wait_until > cycle) book.last_progress = cycle;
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
    bit flush = 1'b0;
    int next_cycle = cycle + 1;
    if (!in_reset || releasing) begin
      rob.decide_flush(next_cycle);
      flush = rob.flush_next;
      rob.flush_next = 1'b0;
    end
    rob.flush_driven = flush;
    rename.form_group(next_cycle);
    lsu.prepare(next_cycle);
    vif.cb.ren_dsp_valid <= rename.offering;
    vif.cb.ren_dsp_group <= rename.group;
    vif.cb.rob_cls_flush <= flush;
    vif.cb.fe_cls_pc_rsp <= frontend.response;
    vif.cb.lsu_cls_rsp <= lsu.rsp_drive;
    vif.cb.lsu_cls_fill_notice <= lsu.notice_drive;
    vif.cb.lsu_cls_fill_data <= lsu.data_drive;
    if (!in_reset) watchdog();
  endfunction

  // RUNNING
  function bit idle();
    return generator.done() && book.window.size() == 0 && !rename.offering && lsu.idle();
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
        rename.takes, book.stall_cycles, book.kill_cycle_takes, book.clear_cycle_takes,
        book.same_cycle_resolutions);
    $display(
        "RN_STATS loads hit %0d miss %0d replay %0d fills %0d store addresses %0d store data %0d",
        lsu.hits, lsu.misses, lsu.replays, lsu.fills_taken, lsu.store_addresses, lsu.store_data);
    $display("RN_STATS cycles %0d resets %0d", cycle, resets);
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
