// CORRECTED REISSUE AGAINST A BUSY PORT
// Y's corrected reissue wants S + 4. In the ALU case an older op of its
// partition becomes eligible in that cycle, and in the load case a fill notice
// refused in that cycle holds the corrected load off its port.
class rn_test_ecc_contend extends rn_test_corr_base;
  localparam int ROUNDS = 4;
  localparam int LOAD_GAP = 3;  // empty cycles between the groups of M and L
  localparam int FIRST_LATENCY = 4;
  localparam int LAST_LATENCY = 10;
  localparam string ALU_NAMES[3] = '{"plain", "branch", "corrected"};

  bit load_case;
  int worst = -1;
  int grant_log[int][$];  // select cycles by sequence number, from the partition grants
  bit fix_log[int][$];
  int notice_log[int][$];  // cycles a fill notice is offered, by sequence number
  bit refused_log[int][$];
  string results[$];
  int over[string];  // worst delay outside its range, by case and item, reported at the end
  string over_range[string];

  function new(rn_env env, bit load_case);
    super.new(env);
    this.load_case = load_case;
    figure_name = "";
    if (load_case) begin
      must_reach("notice just offered in L's corrected select cycle");
      must_reach("notice refused in L's corrected select cycle");
    end else begin
      foreach (ALU_NAMES[v]) must_reach(alu_case(v));
    end
  endfunction

  static function string alu_case(int variant);
    case (variant)
      0: return "older ALU op eligible in the corrected select cycle";
      1: return "older branch eligible in the corrected select cycle";
      default: return "older corrected reissue in the corrected select cycle";
    endcase
  endfunction

  // GRANT AND NOTICE LOG
  virtual function void cycle_hook(int cycle);
    super.cycle_hook(cycle);
    if (env.in_reset) return;
    for (int part = 0; part < NUM_PARTS; part++) begin
      sel_t grant = env.probe_grant[part];
      rn_uop uop;
      if (grant.valid !== 1'b1) continue;
      uop = book.lookup(grant.rob_idx, grant.part, int'(grant.thread));
      if (uop == null) continue;
      grant_log[uop.seq].push_back(cycle);
      fix_log[uop.seq].push_back(grant.fix);
    end
    for (int port = 0; port < 2; port++) begin
      rn_uop uop;
      if (!env.lsu.notice_drive[port].valid) continue;
      uop = book.lookup(env.lsu.notice_drive[port].rob_idx, 1'b0,
                        int'(env.lsu.notice_drive[port].thread));
      if (uop == null) continue;
      notice_log[uop.seq].push_back(cycle);
      refused_log[uop.seq].push_back(!env.sample_fill_ready[port]);
    end
  endfunction

  function string grants_of(rn_uop uop, int origin);
    string text = "";
    if (uop == null || !grant_log.exists(uop.seq)) return "none";
    foreach (grant_log[uop.seq][i])
      text = {text, $sformatf("%s%0d%s", i > 0 ? " " : "", grant_log[uop.seq][i] - origin,
                              fix_log[uop.seq][i] ? "c" : "")};
    return text;
  endfunction

  function string notices_of(rn_uop uop, int origin);
    string text = "";
    if (uop == null || !notice_log.exists(uop.seq)) return "none";
    foreach (notice_log[uop.seq][i])
      text = {text, $sformatf("%s%0d%s", i > 0 ? " " : "", notice_log[uop.seq][i] - origin,
                              refused_log[uop.seq][i] ? "r" : "t")};
    return text;
  endfunction

  function bit refused_at(rn_uop uop, int cycle);
    if (uop == null || !notice_log.exists(uop.seq)) return 1'b0;
    foreach (notice_log[uop.seq][i])
    if (notice_log[uop.seq][i] == cycle) return refused_log[uop.seq][i];
    return 1'b0;
  endfunction

  function int first_notice(rn_uop uop);
    if (uop == null || !notice_log.exists(uop.seq)) return -1;
    return notice_log[uop.seq][0];
  endfunction

  // Completion against the clean run, both taken from the round's first item
  function int late_of(rn_instr clean, rn_instr dirty, int clean_origin, int dirty_origin);
    if (!done(clean) || !done(dirty)) return -100;
    return uop_of(dirty).complete_cycle - dirty_origin
        - (uop_of(clean).complete_cycle - clean_origin);
  endfunction

  // Every round runs to the end, so a miss is kept and reported once per
  // case and item in the final check
  function void judge(string what, string item, int late, int low, int high);
    string key = {what, ", ", item};
    book.note($sformatf("%s: %0d cycles late", key, late));
    if (late >= low && late <= high) return;
    if (!over.exists(key) || late > over[key]) over[key] = late;
    over_range[key] = low == high ? $sformatf("%0d", low) : $sformatf("%0d to %0d", low, high);
  endfunction

  // ALU CASES
  // R roots the stream in one ALU partition and every ALU op follows it.
  // Y reads flipped register 5 in S = R + 1. P waits on a multiply and is
  // selected in S + 3, so X, or branch X, becomes eligible in S + 4. In the
  // corrected variant X reads flipped register 6 in S - 1 = R + 1, Y follows
  // in S, and O, older than both, waits on a multiply woken by R and takes
  // S + 3, where X's corrected reissue would go.
  function void alu_round(int variant, bit flipped, ref rn_instr items[string]);
    items.delete();
    wait_idle();
    group_end();
    items["r"] = op_imm(UOP_ADD, 17, 8, 32'd9);
    if (variant < 2) begin
      items["m"] = op(UOP_MUL, 9, 3, 4);
      items["p"] = op(UOP_ADD, 20, 17, 9);
      items["x"] = variant == 0 ? op_imm(UOP_ADD, 21, 20, 32'd1) : branch(UOP_BNE, 20, 17, 1'b0);
    end else begin
      items["m"] = op(UOP_MUL, 9, 17, 4);
      items["p"] = op(UOP_ADD, 20, 17, 9);
      items["x"] = op(UOP_ADD, 21, 17, 6);
    end
    items["y"] = op(UOP_ADD, 22, 17, 5);
    items["w"] = op_imm(UOP_ADD, 23, 22, 32'd1);
    group_end();
    if (!flipped) return;
    void'(flip_on(items["y"], 2, single_mask()));
    if (variant == 2) void'(flip_on(items["x"], 2, single_mask()));
  endfunction

  task run_alu(int variant, int round);
    string what = $sformatf("%s, round %0d", alu_case(variant), round);
    rn_instr clean[string];
    rn_instr dirty[string];
    int clean_origin;
    int dirty_origin;
    int select;
    bit shape;
    int late_x;
    int late_y;
    int late_w;
    int late_p;
    rn_uop y;

    load_values(5, 8);
    alu_round(variant, 1'b0, clean);
    settle();
    foreach (clean[name]) if (!done(clean[name])) return;
    y = uop_of(clean["y"]);
    select = select_cycle(y);
    shape = select_cycle(uop_of(clean["r"])) == select - (variant == 2 ? 2 : 1)
        && select_cycle(uop_of(clean["p"])) == select + 3
        && select_cycle(uop_of(clean["x"])) == (variant == 2 ? select - 1 : select + 4);
    foreach (clean[name])
    if (name != "m" && uop_of(clean[name]).complete_channel != y.complete_channel) shape = 1'b0;
    clean_origin = uop_of(clean["r"]).dispatch_cycle;
    book.note($sformatf("%s: clean selects R %0d P %0d X %0d Y %0d on %s, shape %0d", what,
                        select_cycle(uop_of(clean["r"])) - clean_origin,
                        select_cycle(uop_of(clean["p"])) - clean_origin,
                        select_cycle(uop_of(clean["x"])) - clean_origin, select - clean_origin,
                        rn_rob::channel_name(y.complete_channel), shape));
    if (!shape) return;

    zero_count();
    alu_round(variant, 1'b1, dirty);
    settle();
    foreach (dirty[name]) if (!done(dirty[name])) return;
    dirty_origin = uop_of(dirty["r"]).dispatch_cycle;
    corrected += variant == 2 ? 2 : 1;
    check_counters(what);
    note_reached(alu_case(variant));

    late_x = late_of(clean["x"], dirty["x"], clean_origin, dirty_origin);
    late_y = late_of(clean["y"], dirty["y"], clean_origin, dirty_origin);
    late_w = late_of(clean["w"], dirty["w"], clean_origin, dirty_origin);
    late_p = late_of(clean["p"], dirty["p"], clean_origin, dirty_origin);
    results.push_back($sformatf(
                      "%s: S %0d (cycle %0d, flipped run %0d), late X %0d Y %0d W %0d P %0d, grants X %s Y %s P %s (c corrected)",
                      what, select - clean_origin, select, select - clean_origin + dirty_origin, late_x, late_y, late_w, late_p,
                      grants_of(uop_of(dirty["x"]), dirty_origin),
                      grants_of(uop_of(dirty["y"]), dirty_origin),
                      grants_of(uop_of(dirty["p"]), dirty_origin)));

    // X is older and reads nothing flipped unless it is corrected itself
    judge(alu_case(variant), "Y", late_y, DELAY_BOUND - 1, DELAY_BOUND);
    judge(alu_case(variant), "W", late_w, DELAY_BOUND - 1, DELAY_BOUND);
    if (variant == 2) judge(alu_case(variant), "X", late_x, DELAY_BOUND - 1, DELAY_BOUND);
    else judge(alu_case(variant), "X", late_x, 0, 0);
    judge(alu_case(variant), "P", late_p, 0, 0);
    if (late_y > worst) worst = late_y;
    if (variant == 2 && late_x > worst) worst = late_x;
    if (variant == 1) begin
      rn_uop clean_branch = uop_of(clean["x"]);
      rn_uop dirty_branch = uop_of(dirty["x"]);
      if (!clean_branch.resolved || !dirty_branch.resolved
          || dirty_branch.resolve_cycle - dirty_origin != clean_branch.resolve_cycle - clean_origin)
        book.error({what, ": the branch does not resolve as in the clean run"});
    end
  endtask

  // LOAD CASES
  // M misses and its notice comes on L's port, latency cycles after its
  // request. L reads flipped register 5. With H set, a store address
  // between L and H keeps H on L's port, and H, woken by B in S, is in its
  // A + 1 in S + 4.
  function void load_round(int latency, bit with_hit, int fill_other, bit flipped,
                           ref rn_instr items[string]);
    items.delete();
    wait_idle();
    group_end();
    items["m"] = op_imm(UOP_LD, 9, 1, 32'd64);
    items["m"].outcome = OUTCOME_MISS;
    items["m"].fill_latency = latency;
    items["m"].fill_other = fill_other;
    group_end();
    wait_cycles(LOAD_GAP);
    items["l"] = op_imm(UOP_LD, 10, 5, 32'd40);
    items["l"].outcome = OUTCOME_HIT;
    if (with_hit) begin
      items["s"] = store(UOP_SD, 1, 2, 32'd512);
      items["b"] = op_imm(UOP_ADD, 12, 1, 32'd8);
      items["h"] = op_imm(UOP_LD, 13, 12, 32'd16);
      items["h"].outcome = OUTCOME_HIT;
    end
    items["c"] = op_imm(UOP_ADD, 11, 10, 32'd1);
    group_end();
    if (flipped) void'(flip_on(items["l"], 1, single_mask()));
  endfunction

  task start_on(int parity);
    env.run_until_idle();
    while (env.cycle % 2 != parity) env.step();
  endtask

  task run_load(int latency, bit with_hit, int round);
    string what = $sformatf("load, latency %0d%s, round %0d", latency, with_hit ? ", H" : "", round);
    rn_instr probe[string];
    rn_instr clean[string];
    rn_instr dirty[string];
    rn_uop m;
    rn_uop l;
    int parity;
    int fill_other;
    int clean_origin;
    int dirty_origin;
    int select;
    int offset;
    int late_request;
    int late_l;
    int late_c;
    int late_m;
    bit pending;
    bit offered;
    string kind;

    set_register(1, 64'h0000_0000_7000_0000 + 64'(1024 * round));
    load_values(5, 5);
    env.run_until_idle();
    settle();
    parity = env.cycle % 2;

    // The probe run finds the ports of M and L
    start_on(parity);
    load_round(latency, with_hit, 0, 1'b0, probe);
    settle();
    foreach (probe[name]) if (!done(probe[name])) return;
    fill_other = uop_of(probe["m"]).lsu_port != uop_of(probe["l"]).lsu_port;

    start_on(parity);
    load_round(latency, with_hit, fill_other, 1'b0, clean);
    settle();
    foreach (clean[name]) if (!done(clean[name])) return;
    m = uop_of(clean["m"]);
    l = uop_of(clean["l"]);
    clean_origin = m.dispatch_cycle;
    select = request_at(l, 0) - 2;
    offset = first_notice(m) - select;
    book.note($sformatf("%s: clean S %0d, notices %s, M on LD%0d, L on AGU%0d%s", what,
                        select - clean_origin, notices_of(m, select), m.complete_channel - CMP_LD0,
                        l.lsu_port, with_hit ? $sformatf(", H on AGU%0d request %0d", uop_of(
                        clean["h"]).lsu_port, request_at(uop_of(clean["h"]), 0) - select) : ""));
    if (m.complete_channel != CMP_LD0 + l.lsu_port || request_count(l) != 1) return;
    if (with_hit && (uop_of(clean["h"]).lsu_port != l.lsu_port
                     || request_at(uop_of(clean["h"]), 0) != select + 3))
      return;
    pending = refused_at(m, select + 4);
    offered = offset == 4 && !pending;

    start_on(parity);
    zero_count();
    load_round(latency, with_hit, fill_other, 1'b1, dirty);
    settle();
    foreach (dirty[name]) if (!done(dirty[name])) return;
    dirty_origin = uop_of(dirty["m"]).dispatch_cycle;
    if (uop_of(dirty["m"]).complete_channel != CMP_LD0 + uop_of(dirty["l"]).lsu_port
        || first_notice(uop_of(dirty["m"])) - dirty_origin != first_notice(m) - clean_origin) begin
      book.note({what, ": the flipped run's notice moved to another port or cycle"});
      return;
    end
    corrected++;
    check_counters(what);
    kind = $sformatf("notice at S + %0d%s", offset, with_hit ? ", H" : "");
    note_reached("notice refused in L's corrected select cycle", pending);
    note_reached("notice just offered in L's corrected select cycle", offered);

    late_request = request_at(uop_of(dirty["l"]), 0) - dirty_origin - (request_at(l, 0) - clean_origin);
    late_l = late_of(clean["l"], dirty["l"], clean_origin, dirty_origin);
    late_c = late_of(clean["c"], dirty["c"], clean_origin, dirty_origin);
    late_m = late_of(clean["m"], dirty["m"], clean_origin, dirty_origin);
    results.push_back($sformatf(
                      "%s: S cycle %0d (flipped run %0d), notice at S + %0d (clean %s, flipped %s), late request %0d L %0d C %0d M %0d%s, L grants %s",
                      what, select, select - clean_origin + dirty_origin, offset, notices_of(m, select),
                      notices_of(uop_of(dirty["m"]), select - clean_origin + dirty_origin),
                      late_request, late_l, late_c, late_m,
                      with_hit ? $sformatf(" H %0d", late_of(clean["h"], dirty["h"], clean_origin,
                                                              dirty_origin)) : "",
                      grants_of(uop_of(dirty["l"]), select - clean_origin + dirty_origin)));
    judge(kind, "L's request", late_request, DELAY_BOUND - 1, DELAY_BOUND);
    judge(kind, "L", late_l, DELAY_BOUND - 1, DELAY_BOUND);
    judge(kind, "C", late_c, DELAY_BOUND - 1, DELAY_BOUND);
    if (with_hit) judge(kind, "H", late_of(clean["h"], dirty["h"], clean_origin, dirty_origin), 0, 0);
    if (late_l > worst) worst = late_l;
    if (late_request > worst) worst = late_request;
  endtask

  virtual task body();
    set_register(2, random_value());
    set_register(3, random_value());
    set_register(4, random_value());
    wait_idle();
    if (load_case) begin
      for (int round = 0; round < 2; round++)
        for (int with_hit = 0; with_hit <= 1; with_hit++)
          for (int latency = FIRST_LATENCY; latency <= LAST_LATENCY && !env.stopped(); latency++)
            run_load(latency, with_hit, round);
    end else begin
      for (int round = 0; round < ROUNDS; round++)
        foreach (ALU_NAMES[variant]) if (!env.stopped()) run_alu(variant, round);
    end
    require_flips_done();
  endtask

  virtual function void final_check();
    super.final_check();
    foreach (results[i]) $display("RN_INFO %s", results[i]);
    foreach (over[key])
      book.error($sformatf("%s: up to %0d cycles later than in the clean run, expected %s", key,
                           over[key], over_range[key]));
    if (worst < 0) book.error("no delay measured");
    else env.figure(load_case ? "ecc_contend_load_delay_cycles" : "ecc_contend_alu_delay_cycles",
                    real'(worst), "cycles");
  endfunction
endclass

function automatic rn_test create_contend_test(string name, rn_env env);
  case (name)
    "ecc_contend_alu", "ecc_contend_load": begin
      rn_test_ecc_contend test = new(env, name == "ecc_contend_load");
      return test;
    end
    default: return null;
  endcase
endfunction
