// TWO THREADS
class rn_test_smt extends rn_test;
  int unsigned work[MAX_THREADS];  // random instructions per thread
  int other_thread_flush_completions;  // completions of a thread while only the other is flushed
  int other_thread_flush_resolutions;
  int switches;  // thread changes between taken groups
  int last_group_thread = -1;

  function new(rn_env env);
    super.new(env);
  endfunction

  function bit two_threads();
    return env.num_threads > 1;
  endfunction

  virtual function bit draw_knobs(rn_knobs thread_knobs);
    return thread_knobs.randomize() with {
      weight_branch inside {[5 : 30]};
      mispredict_pct inside {[5 : 40]};
      flush_per_10k == 0;
    };
  endfunction

  // Each thread draws its own knobs
  virtual function void configure();
    if (!draw_knobs(knobs)) book.fatal("knobs do not randomize");
    env.widen_flush = 1'b0;
    if (!two_threads()) return;
    env.enable_thread(1);
    if (!draw_knobs(env.thread_knobs[1])) book.fatal("thread 1 knobs do not randomize");
    env.interleave.randomize_weight();
  endfunction

  function void thread_traffic(int thread, int unsigned count);
    env.generators[thread].random_limit += count;
    env.generators[thread].random_enable = 1'b1;
    work[thread] += count;
  endfunction

  virtual task body();
    for (int thread = 0; thread < env.num_threads; thread++)
    if (env.thread_on(thread)) thread_traffic(thread, $urandom_range(8000, 5000));
  endtask

  // The other thread's records in the flush cycles of one thread
  virtual function void cycle_hook(int cycle);
    thread_set_t gone = env.flush_now | env.flush_last;
    count_switch();
    if (gone == '0 || (gone & env.all_threads()) == env.all_threads()) return;
    foreach (env.sample_cmp[i])
    if (env.sample_cmp[i].valid && !gone[env.sample_cmp[i].thread]) other_thread_flush_completions++;
    foreach (env.sample_resolve[i])
    if (env.sample_resolve[i].valid && !gone[env.sample_resolve[i].thread])
      other_thread_flush_resolutions++;
  endfunction

  virtual function void final_check();
    for (int thread = 0; thread < env.num_threads; thread++) begin
      if (!env.thread_on(thread)) continue;
      require(book.thread_retired[thread] > 0, $sformatf("retired micro-ops of thread %0d", thread));
      require(book.thread_completions[thread] >= book.thread_retired[thread]
              && book.thread_completions[thread] <= book.thread_dispatched[thread],
              $sformatf("a completion for every retired micro-op of thread %0d", thread));
      require(book.thread_mispredicts[thread] > 0, $sformatf("a mispredict of thread %0d", thread));
    end
    require_fp_traffic();
    if (two_threads()) begin
      require(book.thread_groups[0] > 0 && book.thread_groups[1] > 0, "groups of both threads");
      require(switches > 0, "groups of the two threads taken one after the other");
    end
    env.check_no_leaks();
    env.thread_figures();
  endfunction

  function void count_switch();
    for (int thread = 0; thread < MAX_THREADS; thread++)
    if (env.renames[thread].last_take == env.cycle) begin
      if (last_group_thread >= 0 && last_group_thread != thread) switches++;
      last_group_thread = thread;
    end
  endfunction
endclass

// RANDOM WORK ON BOTH THREADS
class rn_test_smt_random extends rn_test_smt;
  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    knobs.draw_fp();
    if (two_threads()) env.thread_knobs[1].draw_fp();
  endfunction

endclass

// ONE-THREAD AND FULL FLUSHES
class rn_test_smt_flush_random extends rn_test_smt;
  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function bit draw_knobs(rn_knobs thread_knobs);
    return thread_knobs.randomize() with {
      weight_branch inside {[5 : 30]};
      weight_div inside {[1 : 6]};
      mispredict_pct inside {[5 : 40]};
      miss_pct inside {[0 : 20]};
      replay_pct inside {[0 : 10]};
      flush_per_10k inside {[30 : 120]};
    };
  endfunction

  virtual function void configure();
    super.configure();
    env.full_flush_per_10k = $urandom_range(30, 10);
  endfunction


  virtual function void final_check();
    super.final_check();
    require(book.full_flushes > 0, "a flush of every thread");
    for (int thread = 0; thread < env.num_threads; thread++)
    require(book.thread_flushes[thread] > 0, $sformatf("a flush of thread %0d", thread));
    if (two_threads()) begin
      require(book.one_thread_flushes > 0, "a flush of one thread");
      require(other_thread_flush_completions > 0,
              "a completion of one thread in the flush cycles of the other");
    end
    env.figure("one_thread_flushes", real'(book.one_thread_flushes), "flushes");
    env.figure("full_flushes", real'(book.full_flushes), "flushes");
    env.figure("other_thread_flush_completions", real'(other_thread_flush_completions), "ops");
  endfunction
endclass

// STRESS ON BOTH THREADS
// Each error episode picks a thread at random and flips that thread's
// registers or payloads, with readers in its own program, while the other
// thread runs its own traffic with mispredicts, misses, replays and flushes.
class rn_test_smt_stress extends rn_test_stress;
  localparam int THREAD_RETIRE_TARGET = 20000;

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    if (env.num_threads < 2) return;
    env.widen_flush = 1'b0;
    env.enable_thread(1);
    env.robs[1].corrected_ops = 1'b1;
    env.interleave.randomize_weight();
  endfunction

  function bit targets_met();
    for (int thread = 0; thread < env.num_threads; thread++)
    if (env.thread_on(thread) && book.thread_retired[thread] < THREAD_RETIRE_TARGET) return 1'b0;
    return 1'b1;
  endfunction

  virtual task run();
    env.start($urandom_range(8, 3));
    random_traffic(32'h4000_0000);
    if (env.thread_on(1)) begin
      env.generators[1].random_limit = 32'h4000_0000;
      env.generators[1].random_enable = 1'b1;
    end
    while (!env.stopped() && !targets_met()) step_checked();
    stopping = 1'b1;
    foreach (env.generators[thread])
    env.generators[thread].random_limit = env.generators[thread].random_count;
    while (!env.stopped() && state != STRESS_IDLE) step_checked();
    env.run_until_idle();
    if (!env.stopped()) start_check();
    while (!env.stopped() && accesses.size() > 0) step_checked();
    if (!book.stop) final_check();
  endtask

  virtual function void final_check();
    super.final_check();
    for (int thread = 0; thread < env.num_threads; thread++)
    if (env.thread_on(thread))
      require(book.thread_retired[thread] >= THREAD_RETIRE_TARGET,
              $sformatf("%0d retired micro-ops of thread %0d", THREAD_RETIRE_TARGET, thread));
    if (env.thread_on(1)) begin
      for (int thread = 0; thread < 2; thread++) begin
        require(cases.exists($sformatf("single-bit error of thread %0d", thread)),
                $sformatf("a single-bit error found by thread %0d", thread));
        require(cases.exists($sformatf("double-bit error of thread %0d", thread)),
                $sformatf("a double-bit error found by thread %0d", thread));
        require(cases.exists($sformatf("parity error of thread %0d", thread)),
                $sformatf("a payload parity error found by thread %0d", thread));
        require(env.robs[thread].mcheck_flushes > 0,
                $sformatf("a machine-check flush of thread %0d", thread));
      end
      require(book.thread_flushes[1] > 0, "a flush of thread 1");
      require(book.one_thread_flushes > 0, "a flush of one thread");
      require(book.thread_mispredicts[1] > 0, "a mispredict of thread 1");
    end
    env.check_no_leaks();
    env.thread_figures();
  endfunction
endclass

function automatic rn_test create_smt_base_test(string name, rn_env env);
  case (name)
    "smt_random": begin
      rn_test_smt_random test = new(env);
      return test;
    end
    "smt_flush_random": begin
      rn_test_smt_flush_random test = new(env);
      return test;
    end
    "smt_stress": begin
      rn_test_smt_stress test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
