// BACKDOOR
// Hierarchical access to the design, implemented in the top module
virtual class rn_backdoor;
  pure virtual function logic [WORD_W-1:0] read_prf(preg_t tag);
  pure virtual function void flip_prf_bits(preg_t tag, logic [WORD_W-1:0] flip);
  pure virtual function void flip_payload_bit(int part, int bit_index);
  pure virtual function logic [WBS_SLOTS-1:0] mdu_slot_busy();
  pure virtual function slot_claim_t mdu_div_claim();
  pure virtual function logic [WBS_SLOTS-1:0] mdu_slot_free();

  // Scrub port, register-file writes and port error events, seen on the
  // wiring of the top. A testbench without them answers no to
  // has_scrub_probes.
  virtual function bit has_scrub_probes();
    return 1'b0;
  endfunction

  virtual function scrub_req_t scrub_taken();
    return '0;
  endfunction

  virtual function scrub_done_t scrub_done();
    return '0;
  endfunction

  virtual function wb_t prf_write(int port);
    return '0;
  endfunction

  virtual function err_event_t err_event(int port);
    return '0;
  endfunction
endclass

// SHARED BOOKKEEPING
class rn_book;
  localparam int ROB_ENTRIES = 1 << ROB_IDX_W;

  int cycle;
  rn_knobs knobs;
  rn_uop window[$];  // program order, renamed and not yet retired
  rn_uop live[MAX_THREADS][ROB_ENTRIES][2];  // by thread, ROB index and part
  int unsigned next_seq;

  int errors;
  string first_error;
  int max_errors = 8;
  bit stop;
  bit verbose;

  // Counters
  int unsigned dispatched;
  int unsigned completions;
  int unsigned retired;
  int unsigned killed;
  int unsigned flushed;
  int unsigned kills;
  int unsigned clears;
  int unsigned flushes;
  int unsigned stall_cycles;
  int unsigned last_progress;
  int unsigned resolutions[NUM_BR_ALU];
  int unsigned mispredicts[NUM_BR_ALU];
  int unsigned kill_cycle_takes;
  int unsigned clear_cycle_takes;
  int unsigned same_cycle_resolutions;
  int unsigned flush_with_kill;  // a mispredict due to resolve in F or F + 1
  int unsigned flush_cycle_takes;  // groups taken in F and discarded

  // Per thread
  int unsigned thread_dispatched[MAX_THREADS];
  int unsigned thread_groups[MAX_THREADS];
  int unsigned thread_completions[MAX_THREADS];
  int unsigned thread_retired[MAX_THREADS];
  int unsigned thread_killed[MAX_THREADS];
  int unsigned thread_flushed[MAX_THREADS];  // micro-ops removed by a flush
  int unsigned thread_flushes[MAX_THREADS];  // flush requests that name the thread
  int unsigned thread_mispredicts[MAX_THREADS];
  int unsigned one_thread_flushes;
  int unsigned full_flushes;

  function void error(string text);
    errors++;
    if (errors == 1) first_error = $sformatf("cycle %0d: %s", cycle, text);
    if (errors <= max_errors) $display("RN_ERROR cycle %0d: %s", cycle, text);
  endfunction

  // An error after which the run cannot go on meaningfully
  function void fatal(string text);
    error(text);
    stop = 1'b1;
  endfunction

  function void note(string text);
    if (verbose) $display("cycle %0d: %s", cycle, text);
  endfunction

  function rn_uop lookup(rob_idx_t rob_idx, logic part, int thread = 0);
    if (thread < 0 || thread >= MAX_THREADS) return null;
    return live[thread][rob_idx][part];
  endfunction

  function void enter(rn_uop uop);
    live[uop.thread][uop.fields.rob_idx][uop.fields.part] = uop;
  endfunction

  function void leave(rn_uop uop);
    if (live[uop.thread][uop.fields.rob_idx][uop.fields.part] == uop)
      live[uop.thread][uop.fields.rob_idx][uop.fields.part] = null;
  endfunction

  // One thread's part of the window, oldest first
  function void thread_window(int thread, ref rn_uop uops[$]);
    uops.delete();
    foreach (window[i]) if (window[i].thread == thread) uops.push_back(window[i]);
  endfunction

  function rn_uop oldest(int thread);
    foreach (window[i]) if (window[i].thread == thread) return window[i];
    return null;
  endfunction

  function int first_index(int thread);
    foreach (window[i]) if (window[i].thread == thread) return i;
    return -1;
  endfunction

  function int outstanding();
    int count = 0;
    foreach (window[i]) if (window[i].dispatched && !window[i].completed) count++;
    return count;
  endfunction

  function rn_uop oldest_outstanding();
    foreach (window[i]) if (window[i].dispatched && !window[i].completed) return window[i];
    return null;
  endfunction
endclass
