// TRAFFIC KNOBS
// Weights are relative and rates are in percent.
class rn_knobs;
  rand int unsigned weight_alu;
  rand int unsigned weight_branch;
  rand int unsigned weight_jump;
  rand int unsigned weight_mul;
  rand int unsigned weight_div;
  rand int unsigned weight_load;
  rand int unsigned weight_store;
  rand int unsigned mispredict_pct;
  rand int unsigned miss_pct;
  rand int unsigned replay_pct;
  rand int unsigned fill_latency_min;
  rand int unsigned fill_latency_max;
  rand int unsigned fill_other_port_pct;
  rand int unsigned chain_depth;
  rand int unsigned dep_pct;
  rand int unsigned imm_pct;
  rand int unsigned edge_value_pct;
  rand int unsigned hole_pct;
  rand int unsigned offer_pct;
  rand int unsigned flush_per_10k;
  rand int unsigned retire_width;
  rand int unsigned rob_size;
  rand int unsigned dest_zero_pct;
  rand bit offer_full;
  rand bit preg_lifo;
  rand bit tag_lowest;

  // Error stress. Plain fields, so that the knobs of the other tests
  // randomize as before, and zero unless a test sets them.
  int unsigned fill_min_pct;  // misses whose fill comes at the earliest notice
  int unsigned fill_long_pct;  // misses whose fill comes late, up to fill_long_max
  int unsigned fill_long_max;
  int unsigned error_gap_min;  // cycles between error episodes
  int unsigned error_gap_max;
  int unsigned single_weight;
  int unsigned double_weight;
  int unsigned parity_weight;
  int unsigned stray_per_1k;  // flips that nothing may read, per 1,000 cycles

  // FP traffic, a share of the random instructions with its own op mix.
  // Plain fields like the error knobs, zero unless a test draws them.
  int unsigned fp_pct;
  int unsigned fp_weight_fma;
  int unsigned fp_weight_arith;  // FADD, FSUB, FMUL
  int unsigned fp_weight_long;  // FDIV, FSQRT
  int unsigned fp_weight_short;  // sign injection, min and max, compares, class, moves
  int unsigned fp_weight_cvt;
  int unsigned fp_weight_load;
  int unsigned fp_weight_store;
  int unsigned fp_single_pct;
  int unsigned fp_special_pct;  // FP loads of chosen values, cancelling FMAs and ties
  int unsigned fp_dep_pct;

  int unsigned watchdog_cycles = 2000;
  int unsigned max_cycles = 400000;
  bit allow_mcheck;
  bit allow_irq;
  bit timing_checks = 1;

  constraint c_weights {
    weight_alu inside {[1 : 100]};
    weight_branch <= 40;
    weight_jump <= 15;
    weight_mul <= 30;
    weight_div <= 10;
    weight_load <= 40;
    weight_store <= 30;
  }

  constraint c_rates {
    mispredict_pct <= 50;
    soft miss_pct == 0;
    soft replay_pct == 0;
    fill_latency_min inside {[4 : 12]};
    fill_latency_max inside {[fill_latency_min : fill_latency_min + 40]};
    fill_other_port_pct <= 50;
    miss_pct + replay_pct <= 100;
    chain_depth inside {[1 : 12]};
    dep_pct <= 90;
    imm_pct inside {[20 : 80]};
    edge_value_pct <= 10;
    hole_pct <= 20;
    offer_pct inside {[40 : 100]};
    soft flush_per_10k == 0;
    retire_width inside {[2 : 8]};
    rob_size inside {[32 : 256]};
    dest_zero_pct <= 5;
  }

  // The mode bit stands in for a distribution, which one of the simulators
  // cannot combine with inline constraints.
  constraint c_offer_mostly_full {offer_full -> offer_pct == 100;}

  function string describe();
    string errors = "";
    if (single_weight + double_weight + parity_weight > 0)
      errors = $sformatf(
          " errors single %0d double %0d parity %0d gap %0d..%0d stray %0d/1k fill-min %0d%% fill-long %0d%% to %0d",
          single_weight,
          double_weight,
          parity_weight,
          error_gap_min,
          error_gap_max,
          stray_per_1k,
          fill_min_pct,
          fill_long_pct,
          fill_long_max
      );
    return {describe_traffic(), errors, describe_fp()};
  endfunction

  function string describe_fp();
    if (fp_pct == 0) return "";
    return $sformatf(
        " fp %0d%% (fma %0d arith %0d div %0d short %0d cvt %0d ld %0d st %0d) single %0d%% special %0d%% fp-dep %0d%%",
        fp_pct, fp_weight_fma, fp_weight_arith, fp_weight_long, fp_weight_short, fp_weight_cvt,
        fp_weight_load, fp_weight_store, fp_single_pct, fp_special_pct, fp_dep_pct);
  endfunction

  // A plusarg FP_PCT overrides the drawn share, zero turning FP traffic off
  function void draw_fp(int unsigned low_pct = 5, int unsigned high_pct = 40);
    fp_pct = $urandom_range(high_pct, low_pct);
    fp_weight_fma = $urandom_range(40, 5);
    fp_weight_arith = $urandom_range(30, 2);
    fp_weight_long = $urandom_range(8);
    fp_weight_short = $urandom_range(20, 1);
    fp_weight_cvt = $urandom_range(15, 1);
    fp_weight_load = $urandom_range(25, 3);
    fp_weight_store = $urandom_range(15);
    fp_single_pct = $urandom_range(70, 20);
    fp_special_pct = $urandom_range(30, 5);
    fp_dep_pct = $urandom_range(80, 10);
    void'($value$plusargs("FP_PCT=%d", fp_pct));
  endfunction

  function string describe_traffic();
    return $sformatf(
        {
          "alu %0d br %0d jmp %0d mul %0d div %0d ld %0d st %0d mispredict %0d%% ",
          "miss %0d%% replay %0d%% fill %0d..%0d chain %0d dep %0d%% holes %0d%% ",
          "offer %0d%% flush %0d/10k retire %0d rob %0d lifo %0d lowest-tag %0d"
        },
        weight_alu,
        weight_branch,
        weight_jump,
        weight_mul,
        weight_div,
        weight_load,
        weight_store,
        mispredict_pct,
        miss_pct,
        replay_pct,
        fill_latency_min,
        fill_latency_max,
        chain_depth,
        dep_pct,
        hole_pct,
        offer_pct,
        flush_per_10k,
        retire_width,
        rob_size,
        preg_lifo,
        tag_lowest
    );
  endfunction

  // Copied in place, because every model of a thread holds this handle
  function void copy_from(rn_knobs other);
    weight_alu = other.weight_alu;
    weight_branch = other.weight_branch;
    weight_jump = other.weight_jump;
    weight_mul = other.weight_mul;
    weight_div = other.weight_div;
    weight_load = other.weight_load;
    weight_store = other.weight_store;
    mispredict_pct = other.mispredict_pct;
    miss_pct = other.miss_pct;
    replay_pct = other.replay_pct;
    fill_latency_min = other.fill_latency_min;
    fill_latency_max = other.fill_latency_max;
    fill_other_port_pct = other.fill_other_port_pct;
    chain_depth = other.chain_depth;
    dep_pct = other.dep_pct;
    imm_pct = other.imm_pct;
    edge_value_pct = other.edge_value_pct;
    hole_pct = other.hole_pct;
    offer_pct = other.offer_pct;
    flush_per_10k = other.flush_per_10k;
    retire_width = other.retire_width;
    rob_size = other.rob_size;
    dest_zero_pct = other.dest_zero_pct;
    offer_full = other.offer_full;
    preg_lifo = other.preg_lifo;
    tag_lowest = other.tag_lowest;
    fill_min_pct = other.fill_min_pct;
    fill_long_pct = other.fill_long_pct;
    fill_long_max = other.fill_long_max;
    error_gap_min = other.error_gap_min;
    error_gap_max = other.error_gap_max;
    single_weight = other.single_weight;
    double_weight = other.double_weight;
    parity_weight = other.parity_weight;
    stray_per_1k = other.stray_per_1k;
    fp_pct = other.fp_pct;
    fp_weight_fma = other.fp_weight_fma;
    fp_weight_arith = other.fp_weight_arith;
    fp_weight_long = other.fp_weight_long;
    fp_weight_short = other.fp_weight_short;
    fp_weight_cvt = other.fp_weight_cvt;
    fp_weight_load = other.fp_weight_load;
    fp_weight_store = other.fp_weight_store;
    fp_single_pct = other.fp_single_pct;
    fp_special_pct = other.fp_special_pct;
    fp_dep_pct = other.fp_dep_pct;
    watchdog_cycles = other.watchdog_cycles;
    max_cycles = other.max_cycles;
    allow_mcheck = other.allow_mcheck;
    allow_irq = other.allow_irq;
    timing_checks = other.timing_checks;
  endfunction
endclass
