// CORRECTED REISSUE AGAINST A BUSY PORT
// The reader's corrected reissue wants S + 4, and its dependents want the
// cycles five after their clean selects. Each test runs one stream clean and
// once with the flip, and measures every item against the clean run.
class rn_test_contend_base extends rn_test_corr_base;
  localparam int LOAD_GAP = 3;  // empty cycles between the groups of M and L

  int worst = -1;
  string delay_figure;
  int notice_log[int][$];  // cycles a fill notice is offered, by sequence number
  bit refused_log[int][$];
  string results[$];
  int over[string];  // worst delay outside its range, by case and item, reported at the end
  string over_range[string];

  function new(rn_env env);
    super.new(env);
    figure_name = "";
  endfunction

  // NOTICE LOG
  virtual function void cycle_hook(int cycle);
    super.cycle_hook(cycle);
    if (env.in_reset) return;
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

  // Cycles from the first offer of a notice to the cycle it is taken
  function int notice_wait(rn_uop uop);
    if (uop == null || !notice_log.exists(uop.seq)) return -1;
    foreach (notice_log[uop.seq][i])
    if (!refused_log[uop.seq][i]) return notice_log[uop.seq][i] - notice_log[uop.seq][0];
    return -1;
  endfunction

  // Cycles from first on that a plain entry with no older one ready loses
  // in a row: the reissues of the urgent entries of its partition and the
  // closed cycle after each corrected one
  function int lost_from(int first, rn_uop urgent[$], rn_uop corrected[$]);
    bit lost[int];
    int count = 0;
    foreach (urgent[i])
    if (urgent[i] != null && grant_log.exists(urgent[i].seq))
      for (int k = 1; k < grant_log[urgent[i].seq].size(); k++) lost[grant_log[urgent[i].seq][k]] = 1'b1;
    foreach (corrected[i])
    if (corrected[i] != null && grant_log.exists(corrected[i].seq))
      for (int k = 1; k < grant_log[corrected[i].seq].size(); k++)
        lost[grant_log[corrected[i].seq][k] + 1] = 1'b1;
    while (lost.exists(first + count)) count++;
    return count;
  endfunction

  // Completion against the clean run, both taken from the round's first item
  function int late_of(rn_instr clean, rn_instr dirty, int clean_origin, int dirty_origin);
    if (!done(clean) || !done(dirty)) return -100;
    return uop_of(dirty).complete_cycle - dirty_origin
        - (uop_of(clean).complete_cycle - clean_origin);
  endfunction

  function int request_late(rn_instr clean, rn_instr dirty, int clean_origin, int dirty_origin);
    if (request_count(uop_of(clean)) == 0 || request_count(uop_of(dirty)) == 0) return -100;
    return request_at(uop_of(dirty), 0) - dirty_origin - (request_at(uop_of(clean), 0) - clean_origin);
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

  // A corrected item and its measure of the figure
  function void judge_corrected(string what, string item, int late);
    judge(what, item, late, DELAY_BOUND - 1, DELAY_BOUND);
    if (late > worst) worst = late;
  endfunction

  function void judge_notice(string what, rn_uop uop, int dirty_select);
    int waited = notice_wait(uop);
    if (uop == null || !notice_log.exists(uop.seq)) return;
    book.note($sformatf("%s: notice offers %s", what, notices_of(uop, dirty_select)));
    judge(what, "notice wait", waited, 0, rn_lsu::NOTICE_WAIT_LIMIT);
  endfunction

  // A round whose clean run misses its shape is listed and not run flipped
  function bit keep_shape(string text, bit shape);
    book.note(text);
    if (!shape) results.push_back({text, ", not run flipped"});
    return shape;
  endfunction

  virtual function void final_check();
    super.final_check();
    foreach (results[i]) $display("RN_INFO %s", results[i]);
    foreach (over[key])
      book.error($sformatf("%s: up to %0d cycles later than in the clean run, expected %s", key,
                           over[key], over_range[key]));
    if (worst < 0) book.error("no delay measured");
    else env.figure(delay_figure, real'(worst), "cycles");
  endfunction
endclass

// Y's corrected reissue wants S + 4. In the ALU case an older op of its
// partition becomes eligible in that cycle, and in the load case a fill notice
// refused in that cycle holds the corrected load off its port.
class rn_test_ecc_contend extends rn_test_contend_base;
  localparam int ROUNDS = 4;
  localparam int FIRST_LATENCY = 4;
  localparam int LAST_LATENCY = 10;
  localparam string ALU_NAMES[3] = '{"plain", "branch", "corrected"};

  bit load_case;
  int displaced = -1;  // worst delay of an older plain op in the ALU cases

  function new(rn_env env, bit load_case);
    super.new(env);
    this.load_case = load_case;
    delay_figure = load_case ? "ecc_contend_load_delay_cycles" : "ecc_contend_alu_delay_cycles";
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

  // ALU CASES
  // R roots the stream in one ALU partition and every ALU op follows it.
  // Y reads flipped register 5 in S = R + 1. P waits on a multiply and is
  // selected in S + 3, so X, or branch X, becomes eligible in S + 4. In the
  // corrected variant X reads flipped register 6 in S - 1 = R + 1, Y follows
  // in S, and P, older than both, waits on a multiply woken by R and becomes
  // eligible in S + 3, where X's corrected reissue goes ahead of it.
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
    int lost_x;
    int lost_p;
    rn_uop urgent[$];
    rn_uop corrected_uops[$];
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

    // Urgent entries of the partition: Y, W issued under Y's read epoch, and
    // the corrected X
    urgent = '{uop_of(dirty["y"]), uop_of(dirty["w"])};
    corrected_uops = '{uop_of(dirty["y"])};
    if (variant == 2) begin
      urgent.push_back(uop_of(dirty["x"]));
      corrected_uops.push_back(uop_of(dirty["x"]));
    end
    lost_x = lost_from(select_cycle(uop_of(clean["x"])) - clean_origin + dirty_origin, urgent,
                       corrected_uops);
    lost_p = lost_from(select_cycle(uop_of(clean["p"])) - clean_origin + dirty_origin, urgent,
                       corrected_uops);
    results.push_back($sformatf(
                      "%s: S %0d (cycle %0d, flipped run %0d), late X %0d Y %0d W %0d P %0d, lost X %0d P %0d, grants X %s Y %s W %s P %s (c corrected)",
                      what, select - clean_origin, select, select - clean_origin + dirty_origin, late_x, late_y, late_w, late_p,
                      lost_x, lost_p,
                      grants_of(uop_of(dirty["x"]), dirty_origin),
                      grants_of(uop_of(dirty["y"]), dirty_origin),
                      grants_of(uop_of(dirty["w"]), dirty_origin),
                      grants_of(uop_of(dirty["p"]), dirty_origin)));

    // The older plain ops read nothing flipped and stay eligible from their
    // clean select on, so each is late by exactly the cycles its partition
    // spends on urgent grants and closed cycles from then on
    judge(alu_case(variant), "Y", late_y, DELAY_BOUND - 1, DELAY_BOUND);
    judge(alu_case(variant), "W", late_w, DELAY_BOUND - 1, DELAY_BOUND);
    if (variant == 2) judge(alu_case(variant), "X", late_x, DELAY_BOUND - 1, DELAY_BOUND);
    else begin
      judge(alu_case(variant), "X, against its lost cycles", late_x, lost_x, lost_x);
      if (late_x > displaced) displaced = late_x;
    end
    judge(alu_case(variant), "P, against its lost cycles", late_p, lost_p, lost_p);
    if (late_p > displaced) displaced = late_p;
    if (late_y > worst) worst = late_y;
    if (late_w > worst) worst = late_w;
    if (variant == 2 && late_x > worst) worst = late_x;
    if (variant == 1) begin
      rn_uop clean_branch = uop_of(clean["x"]);
      rn_uop dirty_branch = uop_of(dirty["x"]);
      if (!clean_branch.resolved || !dirty_branch.resolved)
        book.error({what, ": the branch does not resolve in both runs"});
      else if (dirty_branch.resolve_cycle - dirty_origin - (clean_branch.resolve_cycle - clean_origin) != late_x)
        book.error($sformatf("%s: the branch resolves %0d cycles later than in the clean run, its completion %0d",
                             what, dirty_branch.resolve_cycle - dirty_origin
                             - (clean_branch.resolve_cycle - clean_origin), late_x));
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
    if (late_c > worst) worst = late_c;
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
    if (load_case) return;
    if (displaced < 0) book.error("no older plain op measured");
    else env.figure("ecc_contend_alu_displaced_cycles", real'(displaced), "cycles");
  endfunction
endclass

// DEPENDENT CHAIN
// R roots the stream in one ALU partition. Y reads flipped register 5 in
// S = R + 1, and D, D2 and D3 follow it one a cycle. O is older than Y and
// waits on a multiply woken by R, so it becomes eligible in S + 4 and stays
// eligible while Y and its chain reissue.
class rn_test_ecc_contend_chain extends rn_test_contend_base;
  localparam int ROUNDS = 4;
  localparam string CASE_NAME = "older ALU op eligible in S + 4 beside three dependents";
  localparam string CHAIN[4] = '{"y", "d", "d2", "d3"};

  function new(rn_env env);
    super.new(env);
    delay_figure = "ecc_contend_chain_delay_cycles";
    must_reach(CASE_NAME);
  endfunction

  function void chain_round(bit flipped, ref rn_instr items[string]);
    items.delete();
    wait_idle();
    group_end();
    items["r"] = op_imm(UOP_ADD, 17, 8, 32'd9);
    items["m"] = op(UOP_MUL, 9, 17, 4);
    items["o"] = op(UOP_ADD, 20, 17, 9);
    group_end();
    items["y"] = op(UOP_ADD, 22, 17, 5);
    items["d"] = op_imm(UOP_ADD, 23, 22, 32'd1);
    items["d2"] = op_imm(UOP_XOR, 24, 23, 32'd6);
    items["d3"] = op_imm(UOP_ADD, 25, 24, 32'd3);
    group_end();
    if (flipped) void'(flip_on(items["y"], 2, single_mask()));
  endfunction

  task run_chain(int round);
    string what = $sformatf("chain, round %0d", round);
    rn_instr clean[string];
    rn_instr dirty[string];
    int late[string];
    int clean_origin;
    int dirty_origin;
    int select;
    int channel;
    bit shape;

    load_values(5, 8);
    chain_round(1'b0, clean);
    settle();
    foreach (clean[name]) if (!done(clean[name])) return;
    select = select_cycle(uop_of(clean["y"]));
    channel = uop_of(clean["y"]).complete_channel;
    shape = select_cycle(uop_of(clean["r"])) == select - 1
        && select_cycle(uop_of(clean["m"])) == select
        && select_cycle(uop_of(clean["o"])) == select + 4;
    foreach (CHAIN[k]) if (select_cycle(uop_of(clean[CHAIN[k]])) != select + k) shape = 1'b0;
    foreach (clean[name])
    if (name != "m" && uop_of(clean[name]).complete_channel != channel) shape = 1'b0;
    clean_origin = uop_of(clean["r"]).dispatch_cycle;
    if (!keep_shape($sformatf("%s: clean selects R %0d Y %0d D %0d D2 %0d D3 %0d O %0d on %s, shape %0d",
                        what, select_cycle(uop_of(clean["r"])) - clean_origin, select - clean_origin,
                        select_cycle(uop_of(clean["d"])) - clean_origin,
                        select_cycle(uop_of(clean["d2"])) - clean_origin,
                        select_cycle(uop_of(clean["d3"])) - clean_origin,
                        select_cycle(uop_of(clean["o"])) - clean_origin,
                        rn_rob::channel_name(channel), shape), shape)) return;

    zero_count();
    chain_round(1'b1, dirty);
    settle();
    foreach (dirty[name]) if (!done(dirty[name])) return;
    dirty_origin = uop_of(dirty["r"]).dispatch_cycle;
    corrected++;
    check_counters(what);
    note_reached(CASE_NAME);

    foreach (clean[name]) late[name] = late_of(clean[name], dirty[name], clean_origin, dirty_origin);
    results.push_back($sformatf(
                      "%s: S %0d (cycle %0d), late Y %0d D %0d D2 %0d D3 %0d O %0d, grants Y %s D %s D2 %s D3 %s O %s (c corrected)",
                      what, select - clean_origin, select, late["y"], late["d"], late["d2"],
                      late["d3"], late["o"],
                      grants_of(uop_of(dirty["y"]), select - clean_origin + dirty_origin),
                      grants_of(uop_of(dirty["d"]), select - clean_origin + dirty_origin),
                      grants_of(uop_of(dirty["d2"]), select - clean_origin + dirty_origin),
                      grants_of(uop_of(dirty["d3"]), select - clean_origin + dirty_origin),
                      grants_of(uop_of(dirty["o"]), select - clean_origin + dirty_origin)));

    // O reads nothing flipped, and the issue bound lets the reissues pass it
    foreach (CHAIN[k]) judge_corrected(CASE_NAME, CHAIN[k].toupper(), late[CHAIN[k]]);
    judge(CASE_NAME, "R", late["r"], 0, 0);
    judge(CASE_NAME, "M", late["m"], 0, 0);
  endtask

  virtual task body();
    set_register(2, random_value());
    set_register(3, random_value());
    set_register(4, random_value());
    wait_idle();
    for (int round = 0; round < ROUNDS && !env.stopped(); round++) run_chain(round);
    require_flips_done();
  endtask
endclass

// DEPENDENT IN ANOTHER PARTITION
// Q roots a second ALU partition, and D goes there by its first source while
// it reads Y's result. Three multiplies woken by R are selected in S, S + 1
// and S + 2, so O, older than D in Q's partition, becomes eligible in S + 6,
// the first cycle D is eligible after Y's corrected reissue.
class rn_test_ecc_contend_other extends rn_test_contend_base;
  localparam int ROUNDS = 4;
  localparam string CASE_NAME = "older ALU op eligible with the dependent in another partition";

  function new(rn_env env);
    super.new(env);
    delay_figure = "ecc_contend_other_delay_cycles";
    must_reach(CASE_NAME);
  endfunction

  function void other_round(bit flipped, ref rn_instr items[string]);
    items.delete();
    wait_idle();
    group_end();
    items["r"] = op_imm(UOP_ADD, 17, 8, 32'd9);
    items["q"] = op_imm(UOP_ADD, 18, 7, 32'd5);
    items["ma"] = op(UOP_MUL, 11, 17, 3);
    items["mb"] = op(UOP_MUL, 12, 17, 4);
    items["mc"] = op(UOP_MUL, 13, 17, 2);
    group_end();
    items["o"] = op(UOP_ADD, 20, 18, 13);
    items["y"] = op(UOP_ADD, 22, 17, 5);
    items["d"] = op(UOP_ADD, 23, 18, 22);
    group_end();
    if (flipped) void'(flip_on(items["y"], 2, single_mask()));
  endfunction

  task run_other(int round);
    string what = $sformatf("other partition, round %0d", round);
    rn_instr clean[string];
    rn_instr dirty[string];
    int late[string];
    int clean_origin;
    int dirty_origin;
    int select;
    bit shape;

    load_values(5, 8);
    other_round(1'b0, clean);
    settle();
    foreach (clean[name]) if (!done(clean[name])) return;
    select = select_cycle(uop_of(clean["y"]));
    shape = select_cycle(uop_of(clean["r"])) == select - 1
        && select_cycle(uop_of(clean["d"])) == select + 1
        && select_cycle(uop_of(clean["mc"])) == select + 2
        && select_cycle(uop_of(clean["o"])) == select + 6
        && uop_of(clean["r"]).complete_channel == uop_of(clean["y"]).complete_channel
        && uop_of(clean["d"]).complete_channel != uop_of(clean["y"]).complete_channel
        && uop_of(clean["o"]).complete_channel == uop_of(clean["d"]).complete_channel;
    clean_origin = uop_of(clean["r"]).dispatch_cycle;
    if (!keep_shape($sformatf("%s: clean selects R %0d Y %0d D %0d MC %0d O %0d, Y on %s, D on %s, O on %s, shape %0d",
                        what, select_cycle(uop_of(clean["r"])) - clean_origin, select - clean_origin,
                        select_cycle(uop_of(clean["d"])) - clean_origin,
                        select_cycle(uop_of(clean["mc"])) - clean_origin,
                        select_cycle(uop_of(clean["o"])) - clean_origin,
                        rn_rob::channel_name(uop_of(clean["y"]).complete_channel),
                        rn_rob::channel_name(uop_of(clean["d"]).complete_channel),
                        rn_rob::channel_name(uop_of(clean["o"]).complete_channel), shape), shape)) return;

    zero_count();
    other_round(1'b1, dirty);
    settle();
    foreach (dirty[name]) if (!done(dirty[name])) return;
    dirty_origin = uop_of(dirty["r"]).dispatch_cycle;
    corrected++;
    check_counters(what);
    note_reached(CASE_NAME);

    foreach (clean[name]) late[name] = late_of(clean[name], dirty[name], clean_origin, dirty_origin);
    results.push_back($sformatf(
                      "%s: S %0d (cycle %0d), late Y %0d D %0d O %0d, grants Y %s D %s O %s (c corrected)",
                      what, select - clean_origin, select, late["y"], late["d"], late["o"],
                      grants_of(uop_of(dirty["y"]), select - clean_origin + dirty_origin),
                      grants_of(uop_of(dirty["d"]), select - clean_origin + dirty_origin),
                      grants_of(uop_of(dirty["o"]), select - clean_origin + dirty_origin)));
    judge_corrected(CASE_NAME, "Y", late["y"]);
    judge_corrected(CASE_NAME, "D", late["d"]);
    foreach (clean[name])
    if (!(name inside {"y", "d", "o"})) judge(CASE_NAME, name.toupper(), late[name], 0, 0);
  endtask

  virtual task body();
    set_register(2, random_value());
    set_register(3, random_value());
    set_register(4, random_value());
    wait_idle();
    for (int round = 0; round < ROUNDS && !env.stopped(); round++) run_other(round);
    require_flips_done();
  endtask
endclass

// LOAD BUDGET
// L reads flipped register 5, and six hits behind it, three for each AGU
// port, are eligible from S + 1 and charge the budget of S + 4. M comes
// before them and either hits or misses with its fill notice on L's port at
// a swept latency.
class rn_test_ecc_contend_budget extends rn_test_contend_base;
  localparam int FLOOD = 6;
  localparam int FIRST_LATENCY = 4;
  localparam int LAST_LATENCY = 10;
  localparam string BUDGET_CASE = "loads of S + 1 to S + 3 leave at most one tracker slot";
  localparam string NOTICE_CASE = "notice first offered on L's port in S + 3 to S + 6";

  int least_left = NUM_LD_TRACK;  // tracker slots the loads of S + 1 to S + 3 left, over all rounds

  function new(rn_env env);
    super.new(env);
    delay_figure = "ecc_contend_budget_delay_cycles";
    must_reach(NOTICE_CASE);
    // Six plain loads in three cycles leave two of eight slots, so only the
    // smallest tracker closes the budget of S + 4
    if (NUM_LD_TRACK <= 4) must_reach(BUDGET_CASE);
  endfunction

  function void budget_round(int latency, int fill_other, bit flipped, ref rn_instr items[string]);
    items.delete();
    wait_idle();
    group_end();
    items["m"] = op_imm(UOP_LD, 9, 1, 32'd64);
    items["m"].outcome = latency > 0 ? OUTCOME_MISS : OUTCOME_HIT;
    items["m"].fill_latency = latency;
    items["m"].fill_other = fill_other;
    group_end();
    wait_cycles(LOAD_GAP);
    items["l"] = op_imm(UOP_LD, 10, 5, 32'd40);
    items["l"].outcome = OUTCOME_HIT;
    items["c"] = op_imm(UOP_ADD, 11, 10, 32'd1);
    group_end();
    for (int k = 0; k < FLOOD; k++) begin
      string name = $sformatf("f%0d", k);
      items[name] = op_imm(UOP_LD, 12 + k, 1, 32'(128 + 8 * k));
      items[name].outcome = OUTCOME_HIT;
    end
    group_end();
    if (flipped) void'(flip_on(items["l"], 1, single_mask()));
  endfunction

  task run_budget(int latency, int parity, int round);
    string what = $sformatf("budget, %s, parity %0d", latency > 0 ? $sformatf(
                            "latency %0d", latency) : "M hits", parity);
    rn_instr probe[string];
    rn_instr clean[string];
    rn_instr dirty[string];
    rn_uop l;
    int fill_other;
    int clean_origin;
    int dirty_origin;
    int select;
    int offset = -1;
    int charged = 0;
    int late_request;
    int late_l;
    int late_c;
    string kind;

    set_register(1, 64'h0000_0000_7000_0000 + 64'(1024 * round));
    load_values(5, 5);
    settle();

    // The probe run finds the ports of M and L
    start_on(parity);
    budget_round(latency, 0, 1'b0, probe);
    settle();
    foreach (probe[name]) if (!done(probe[name])) return;
    fill_other = uop_of(probe["m"]).lsu_port != uop_of(probe["l"]).lsu_port;

    start_on(parity);
    budget_round(latency, fill_other, 1'b0, clean);
    settle();
    foreach (clean[name]) if (!done(clean[name])) return;
    l = uop_of(clean["l"]);
    clean_origin = l.dispatch_cycle;
    select = request_at(l, 0) - 2;
    foreach (clean[name])
    if (uop_of(clean[name]).is_load() && request_count(uop_of(clean[name])) > 0
        && request_at(uop_of(clean[name]), 0) - 2 inside {[select + 1 : select + 3]})
      charged++;
    if (latency > 0) offset = first_notice(uop_of(clean["m"])) - select;
    if (!keep_shape($sformatf("%s: clean S %0d, L on AGU%0d, %0d loads in S + 1 to S + 3, notices %s",
                              what, select - clean_origin, l.lsu_port, charged,
                              notices_of(uop_of(clean["m"]), select)),
                    request_count(l) == 1 && (latency == 0
                                              || uop_of(clean["m"]).complete_channel == CMP_LD0 + l.lsu_port)))
      return;

    zero_count();
    start_on(parity);
    budget_round(latency, fill_other, 1'b1, dirty);
    settle();
    foreach (dirty[name]) if (!done(dirty[name])) return;
    dirty_origin = uop_of(dirty["l"]).dispatch_cycle;
    if (latency > 0 && first_notice(uop_of(dirty["m"])) - dirty_origin
        != first_notice(uop_of(clean["m"])) - clean_origin) begin
      results.push_back({what, ": the flipped run's notice moved to another cycle, not measured"});
      return;
    end
    corrected++;
    check_counters(what);
    note_reached(BUDGET_CASE, NUM_LD_TRACK - charged <= 1);
    note_reached(NOTICE_CASE, offset >= 3 && offset <= 6);
    if (NUM_LD_TRACK - charged < least_left) least_left = NUM_LD_TRACK - charged;

    kind = latency > 0 ? $sformatf("budget, notice at S + %0d", offset) : "budget, M hits";
    late_request = request_late(clean["l"], dirty["l"], clean_origin, dirty_origin);
    late_l = late_of(clean["l"], dirty["l"], clean_origin, dirty_origin);
    late_c = late_of(clean["c"], dirty["c"], clean_origin, dirty_origin);
    results.push_back($sformatf(
                      "%s: S cycle %0d, %0d loads in S + 1 to S + 3, notice at S + %0d (clean %s, flipped %s), late request %0d L %0d C %0d, L grants %s",
                      what, select, charged, offset, notices_of(uop_of(clean["m"]), select),
                      notices_of(uop_of(dirty["m"]), select - clean_origin + dirty_origin),
                      late_request, late_l, late_c,
                      grants_of(uop_of(dirty["l"]), select - clean_origin + dirty_origin)));
    judge_corrected(kind, "L's request", late_request);
    judge_corrected(kind, "L", late_l);
    judge_corrected(kind, "C", late_c);
    if (latency > 0) judge_notice(kind, uop_of(dirty["m"]), select - clean_origin + dirty_origin);
  endtask

  virtual task body();
    int round = 0;
    wait_idle();
    for (int parity = 0; parity < 2; parity++) begin
      run_budget(0, parity, round++);
      for (int latency = FIRST_LATENCY; latency <= LAST_LATENCY && !env.stopped(); latency++)
        run_budget(latency, parity, round++);
    end
    require_flips_done();
  endtask

  virtual function void final_check();
    super.final_check();
    env.figure("ecc_contend_budget_slots_left", real'(least_left), "slots");
  endfunction
endclass

// FOUR CORRECTED LOADS ON ONE PORT
// L1 to L4 read flipped registers 5 to 8 and are selected in S to S + 3 on
// one AGU port, with store addresses between them on the other port. M misses
// before them, and its fill notice comes on their port at a swept latency.
// With the first offer in S + 4 the notice is refused in the reserved A + 1
// cycles of the squashed L2 to L4, so it is pending in the corrected select
// cycles of L1 to L3 and can be taken in that of L4.
class rn_test_ecc_contend_notice_chain extends rn_test_contend_base;
  localparam int LOADS = 4;
  localparam int FIRST_LATENCY = 4;
  localparam int LAST_LATENCY = 10;
  localparam string CASE_NAME = "notice refused from S + 4 to S + 6 beside four corrected loads";

  int load_worst[LOADS] = '{default: -1};
  int wait_worst = -1;

  function new(rn_env env);
    super.new(env);
    delay_figure = "ecc_contend_notice_chain_delay_cycles";
    must_reach(CASE_NAME);
  endfunction

  function void chain_round(int latency, int fill_other, bit flipped, ref rn_instr items[string]);
    items.delete();
    wait_idle();
    group_end();
    items["m"] = op_imm(UOP_LD, 9, 1, 32'd64);
    items["m"].outcome = OUTCOME_MISS;
    items["m"].fill_latency = latency;
    items["m"].fill_other = fill_other;
    group_end();
    wait_cycles(LOAD_GAP);
    for (int k = 0; k < LOADS; k++) begin
      string name = $sformatf("l%0d", k + 1);
      items[name] = op_imm(UOP_LD, 12 + k, 5 + k, 32'(40 + 8 * k));
      items[name].outcome = OUTCOME_HIT;
      if (k < LOADS - 1) items[$sformatf("t%0d", k + 1)] = store(UOP_SD, 1, 2, 32'(512 + 8 * k));
    end
    group_end();
    if (!flipped) return;
    for (int k = 0; k < LOADS; k++) void'(flip_on(items[$sformatf("l%0d", k + 1)], 1, single_mask()));
  endfunction

  task run_chain(int latency, int parity, int round);
    string what = $sformatf("notice chain, latency %0d, parity %0d", latency, parity);
    rn_instr probe[string];
    rn_instr clean[string];
    rn_instr dirty[string];
    int late[LOADS];
    int fill_other;
    int clean_origin;
    int dirty_origin;
    int select;
    int offset;
    int port;
    int waited;
    bit shape;
    bit full;
    string kind;

    set_register(1, 64'h0000_0000_7000_0000 + 64'(1024 * round));
    load_values(5, 8);
    settle();

    start_on(parity);
    chain_round(latency, 0, 1'b0, probe);
    settle();
    foreach (probe[name]) if (!done(probe[name])) return;
    fill_other = uop_of(probe["m"]).lsu_port != uop_of(probe["l1"]).lsu_port;

    start_on(parity);
    chain_round(latency, fill_other, 1'b0, clean);
    settle();
    foreach (clean[name]) if (!done(clean[name])) return;
    clean_origin = uop_of(clean["m"]).dispatch_cycle;
    port = uop_of(clean["l1"]).lsu_port;
    select = request_at(uop_of(clean["l1"]), 0) - 2;
    shape = uop_of(clean["m"]).complete_channel == CMP_LD0 + port;
    for (int k = 0; k < LOADS; k++) begin
      rn_uop load = uop_of(clean[$sformatf("l%0d", k + 1)]);
      if (load.lsu_port != port || request_count(load) != 1 || request_at(load, 0) - 2 != select + k)
        shape = 1'b0;
    end
    offset = first_notice(uop_of(clean["m"])) - select;
    full = offset == 4;
    for (int c = select + 4; c <= select + 6; c++) if (!refused_at(uop_of(clean["m"]), c)) full = 1'b0;
    if (!keep_shape($sformatf("%s: clean S %0d, loads on AGU%0d, requests %0d %0d %0d %0d, notices %s, shape %0d",
                        what, select - clean_origin, port,
                        request_at(uop_of(clean["l1"]), 0) - select,
                        request_at(uop_of(clean["l2"]), 0) - select,
                        request_at(uop_of(clean["l3"]), 0) - select,
                        request_at(uop_of(clean["l4"]), 0) - select,
                        notices_of(uop_of(clean["m"]), select), shape), shape)) return;

    zero_count();
    start_on(parity);
    chain_round(latency, fill_other, 1'b1, dirty);
    settle();
    foreach (dirty[name]) if (!done(dirty[name])) return;
    dirty_origin = uop_of(dirty["m"]).dispatch_cycle;
    if (first_notice(uop_of(dirty["m"])) - dirty_origin != first_notice(uop_of(clean["m"])) - clean_origin)
    begin
      results.push_back({what, ": the flipped run's notice moved to another cycle, not measured"});
      return;
    end
    corrected += LOADS;
    check_counters(what);
    note_reached(CASE_NAME, full);

    kind = $sformatf("notice chain, notice at S + %0d", offset);
    for (int k = 0; k < LOADS; k++) begin
      string name = $sformatf("l%0d", k + 1);
      late[k] = late_of(clean[name], dirty[name], clean_origin, dirty_origin);
      judge_corrected(kind, name.toupper(), late[k]);
      judge_corrected(kind, {name.toupper(), "'s request"},
                      request_late(clean[name], dirty[name], clean_origin, dirty_origin));
      if (late[k] > load_worst[k]) load_worst[k] = late[k];
    end
    judge_notice(kind, uop_of(dirty["m"]), select - clean_origin + dirty_origin);
    waited = notice_wait(uop_of(dirty["m"]));
    if (waited > wait_worst) wait_worst = waited;
    results.push_back($sformatf(
                      "%s: S cycle %0d, notice at S + %0d (clean %s, flipped %s), late L1 %0d L2 %0d L3 %0d L4 %0d, grants L1 %s L2 %s L3 %s L4 %s",
                      what, select, offset, notices_of(uop_of(clean["m"]), select),
                      notices_of(uop_of(dirty["m"]), select - clean_origin + dirty_origin),
                      late[0], late[1], late[2], late[3],
                      grants_of(uop_of(dirty["l1"]), select - clean_origin + dirty_origin),
                      grants_of(uop_of(dirty["l2"]), select - clean_origin + dirty_origin),
                      grants_of(uop_of(dirty["l3"]), select - clean_origin + dirty_origin),
                      grants_of(uop_of(dirty["l4"]), select - clean_origin + dirty_origin)));
  endtask

  virtual task body();
    int round = 0;
    set_register(2, random_value());
    wait_idle();
    for (int parity = 0; parity < 2; parity++)
      for (int latency = FIRST_LATENCY; latency <= LAST_LATENCY && !env.stopped(); latency++)
        run_chain(latency, parity, round++);
    require_flips_done();
  endtask

  virtual function void final_check();
    super.final_check();
    for (int k = 0; k < LOADS; k++)
    if (load_worst[k] >= 0)
      env.figure($sformatf("ecc_contend_notice_chain_load%0d_delay_cycles", k + 1),
                 real'(load_worst[k]), "cycles");
    if (wait_worst < 0) book.error("no fill notice taken in a flipped run");
    else env.figure("ecc_contend_notice_chain_notice_wait_cycles", real'(wait_worst), "cycles");
  endfunction
endclass

// RETURNED LOADS
// Loads that an epoch cancel returns to waiting, against the plain loads, the
// fill notices and the load budget of their port
class rn_test_contend_epoch_base extends rn_test_contend_base;
  int a1_owner[int];  // load in A + 1 by 2 * cycle + port, its sequence number

  function new(rn_env env);
    super.new(env);
  endfunction

  // A + 1 LOG
  virtual function void cycle_hook(int cycle);
    super.cycle_hook(cycle);
    if (env.in_reset || env.rob.flush_driven) return;
    for (int port = 0; port < 2; port++) begin
      rn_uop uop;
      if (!env.sample_lsu_req[port].valid || !env.sample_lsu_req[port].is_load) continue;
      uop = book.lookup(env.sample_lsu_req[port].rob_idx, 1'b0);
      if (uop != null) a1_owner[2 * (cycle + 1) + port] = uop.seq;
    end
  endfunction

  function bit a1_taken(int port, int cycle, rn_uop except);
    int key = 2 * cycle + port;
    return a1_owner.exists(key) && (except == null || a1_owner[key] != except.seq);
  endfunction

  function bit offered_at(rn_uop uop, int cycle);
    if (uop == null || !notice_log.exists(uop.seq)) return 1'b0;
    foreach (notice_log[uop.seq][i]) if (notice_log[uop.seq][i] == cycle) return 1'b1;
    return 1'b0;
  endfunction

  function int loads_granted(rn_instr items[string], int first, int last);
    int count = 0;
    foreach (items[name]) begin
      rn_uop uop = uop_of(items[name]);
      if (uop == null || !uop.is_load() || !grant_log.exists(uop.seq)) continue;
      foreach (grant_log[uop.seq][i]) if (grant_log[uop.seq][i] inside {[first : last]}) count++;
    end
    return count;
  endfunction

  // Latency that puts a miss's first notice offer at the given cycle of the
  // clean run, from the probe run's request
  function int latency_for(rn_uop miss, int probe_origin, int cycle);
    return cycle - (request_at(miss, 0) - probe_origin);
  endfunction

  function string a1_text(int port, int first, int last, rn_uop except);
    string text = "";
    for (int c = first; c <= last; c++) text = {text, a1_taken(port, c, except) ? "1" : "0"};
    return text;
  endfunction
endclass

// EPOCH SIBLING AGAINST A PENDING NOTICE AND THE LOAD BUDGET
// R reads flipped register 5 in S, and L, woken by R, is selected back to
// back in S + 1 and returned to waiting by R's epoch cancel. R's corrected
// reissue in S + 4 wakes L again in its wake cycle W = S + 6. Six loads of a
// later group, three for each AGU port, are selected from S + gap on and, in
// the clean run, fill the A + 1 cycles of both ports around W. In the notice
// case M0 and M1 miss before the group of R, and their notices are first
// offered on port 0 and port 1 at swept offsets from S. In the budget case
// the six loads of the clean run take every tracker slot of the smallest
// build in the three cycles before W. A hit K ahead of the stream moves L to
// the other AGU port. The flipped run moves the plain loads around L, so the
// stream cases are read from the clean run.
class rn_test_ecc_contend_epoch extends rn_test_contend_epoch_base;
  localparam int FLOOD = 6;
  localparam int PROBE_LATENCY = 30;
  localparam int FIRST_OFFSET = 4;  // notice offers from S
  localparam int LAST_OFFSET = 8;
  localparam string AGE_CASE[3] = '{
      "notice on L's port first offered in W",
      "notice on L's port refused in W - 1 and pending in W",
      "notice on L's port refused in W - 2 and W - 1 and pending in W"
  };
  localparam string FULL_CASE =
      "clean run: notice first offered in W, A + 1 taken on L's port in W to W + 2";
  localparam string BUDGET_CASE =
      "clean run: loads selected in W - 3 to W - 1 leave no tracker slot beside L's";
  localparam string LISTED_CASE =
      "listed: notice first offered in W - 1, A + 1 taken on L's port in W + 1 and W + 2";

  bit notice_case;
  int wait_worst = -1;
  int listed_worst = -1;

  function new(rn_env env, bit notice_case);
    super.new(env);
    this.notice_case = notice_case;
    delay_figure = notice_case ? "ecc_contend_epoch_notice_delay_cycles"
                               : "ecc_contend_epoch_budget_delay_cycles";
    if (notice_case) begin
      foreach (AGE_CASE[age]) must_reach(AGE_CASE[age]);
      // With four tracker slots the budget spreads the six loads, and L's port
      // does not get A + 1 in all of W to W + 2
      if (NUM_LD_TRACK > 4) must_reach(FULL_CASE);
    end
    if (NUM_LD_TRACK <= 4) must_reach(BUDGET_CASE);
  endfunction

  function string notices_text(rn_instr items[string], int origin);
    if (!notice_case) return "";
    return $sformatf(", notices M0 %s M1 %s", notices_of(uop_of(items["m0"]), origin),
                     notices_of(uop_of(items["m1"]), origin));
  endfunction

  function void epoch_round(int gap, bit shift, int latency[2], int fill_other[2], bit flipped,
                            ref rn_instr items[string]);
    items.delete();
    wait_idle();
    group_end();
    if (shift) begin
      items["k"] = op_imm(UOP_LD, 21, 0, 32'h600);
      items["k"].outcome = OUTCOME_HIT;
    end
    if (notice_case)
      for (int k = 0; k < 2; k++) begin
        string name = $sformatf("m%0d", k);
        items[name] = op_imm(UOP_LD, 20 - k, 0, 32'(32'h640 + 8 * k));
        items[name].outcome = OUTCOME_MISS;
        items[name].fill_latency = latency[k];
        items[name].fill_other = fill_other[k];
      end
    if (shift || notice_case) begin
      group_end();
      wait_cycles(LOAD_GAP);
    end
    items["r"] = op(UOP_XOR, 25, 5, 5);
    items["l"] = op_imm(UOP_LD, 26, 25, 32'h720);
    items["l"].outcome = OUTCOME_HIT;
    items["d"] = op(UOP_ADD, 27, 26, 1);
    group_end();
    wait_cycles(gap - 1);
    for (int k = 0; k < FLOOD; k++) begin
      string name = $sformatf("x%0d", k);
      items[name] = op_imm(UOP_LD, 10 + k, 0, 32'(32'h780 + 8 * k));
      items[name].outcome = OUTCOME_HIT;
    end
    group_end();
    if (flipped) void'(flip_on(items["r"], 1, single_mask()));
  endfunction

  // Offsets are those of the notices on L's port and on the other port
  task run_epoch(int gap, bit shift, int own_offset, int other_offset, int parity);
    string kind = notice_case ? $sformatf("X at d + %0d, notices at S + %0d on L's port and S + %0d on the other",
                                          gap, own_offset, other_offset)
                              : $sformatf("X at d + %0d", gap);
    string what = $sformatf("%s, K %0d, parity %0d", kind, shift, parity);
    rn_instr probe[string];
    rn_instr clean[string];
    rn_instr dirty[string];
    int latency[2] = '{PROBE_LATENCY, PROBE_LATENCY};
    int fill_other[2] = '{0, 0};
    int offset[2];
    int port;
    int select;
    int clean_origin;
    int dirty_origin;
    int wake;
    int age = -1;
    int charged;
    int clean_wake;
    int clean_charged;
    int clean_offer = -1;
    string clean_busy = "";
    int late_r;
    int late_l;
    int late_request;
    int late_d;
    bit shape;
    bit fixed;
    bit listed;
    rn_uop own;
    rn_uop l;
    string busy = "";

    set_register(1, random_value());
    load_values(5, 5);
    settle();

    // The probe run finds the ports and request cycles of M0, M1 and L
    start_on(parity);
    epoch_round(gap, shift, latency, fill_other, 1'b0, probe);
    settle();
    foreach (probe[name]) if (!done(probe[name])) return;
    port = uop_of(probe["l"]).lsu_port;
    if (notice_case) begin
      int probe_origin = uop_of(probe["r"]).dispatch_cycle;
      int probe_select = first_grant(uop_of(probe["r"])) - probe_origin;
      for (int k = 0; k < 2; k++) begin
        rn_uop miss = uop_of(probe[$sformatf("m%0d", k)]);
        offset[k] = k == port ? own_offset : other_offset;
        latency[k] = latency_for(miss, probe_origin, probe_select + offset[k]);
        fill_other[k] = miss.lsu_port != k;
      end
    end

    start_on(parity);
    epoch_round(gap, shift, latency, fill_other, 1'b0, clean);
    settle();
    foreach (clean[name]) if (!done(clean[name])) return;
    clean_origin = uop_of(clean["r"]).dispatch_cycle;
    select = first_grant(uop_of(clean["r"]));
    l = uop_of(clean["l"]);
    shape = select - clean_origin == 3 && l.lsu_port == port && request_count(l) == 1
        && request_at(l, 0) - 2 == select + 1
        && uop_of(clean["x0"]).dispatch_cycle - clean_origin == gap;
    if (notice_case)
      for (int k = 0; k < 2; k++) begin
        rn_uop miss = uop_of(clean[$sformatf("m%0d", k)]);
        if (first_notice(miss) - select != offset[k] || miss.complete_channel != CMP_LD0 + k)
          shape = 1'b0;
      end
    if (!keep_shape($sformatf("%s: clean S %0d, L on AGU%0d request %0d, X taken %0d%s, shape %0d",
                              what, select - clean_origin, l.lsu_port, request_at(l, 0) - select,
                              uop_of(clean["x0"]).dispatch_cycle - clean_origin,
                              notices_text(clean, select), shape), shape))
      return;

    // Stream of the clean run around the cycle W that R's reissue will wake L in
    clean_wake = select + 1 + DELAY_BOUND;
    for (int c = clean_wake - 2; c <= clean_wake + 3; c++)
      clean_busy = {clean_busy, a1_taken(port, c, l) ? "1" : "0"};
    clean_charged = loads_granted(clean, clean_wake - 3, clean_wake - 1);
    if (notice_case)
      clean_offer = first_notice(uop_of(clean[$sformatf("m%0d", port)])) - clean_wake;

    zero_count();
    start_on(parity);
    epoch_round(gap, shift, latency, fill_other, 1'b1, dirty);
    settle();
    foreach (dirty[name]) if (!done(dirty[name])) return;
    dirty_origin = uop_of(dirty["r"]).dispatch_cycle;
    if (notice_case)
      for (int k = 0; k < 2; k++) begin
        string name = $sformatf("m%0d", k);
        if (first_notice(uop_of(dirty[name])) - dirty_origin
            != first_notice(uop_of(clean[name])) - clean_origin) begin
          results.push_back({what, ": the flipped run's notice moved to another cycle, not measured"});
          return;
        end
      end
    corrected++;
    check_counters(what);

    // Flipped run, measured from its own S
    select = select - clean_origin + dirty_origin;
    late_r = late_of(clean["r"], dirty["r"], clean_origin, dirty_origin);
    late_l = late_of(clean["l"], dirty["l"], clean_origin, dirty_origin);
    late_request = request_late(clean["l"], dirty["l"], clean_origin, dirty_origin);
    late_d = late_of(clean["d"], dirty["d"], clean_origin, dirty_origin);
    fixed = corrected_grant_at(uop_of(dirty["r"]), select + 4) && late_r == DELAY_BOUND;
    wake = select + 1 + late_r;
    l = uop_of(dirty["l"]);
    for (int c = wake - 2; c <= wake + 3; c++) busy = {busy, a1_taken(port, c, l) ? "1" : "0"};
    charged = loads_granted(dirty, wake - 3, wake - 1);
    if (notice_case) begin
      own = uop_of(dirty[$sformatf("m%0d", port)]);
      if (offered_at(own, wake)) age = wake - first_notice(own);
    end
    listed = age == 1 && a1_taken(port, wake + 1, l) && a1_taken(port, wake + 2, l);

    if (fixed) begin
      if (notice_case) begin
        if (age >= 0 && age < 3) note_reached(AGE_CASE[age]);
        note_reached(FULL_CASE, clean_offer == 0 && clean_busy.substr(2, 4) == "111");
        if (listed) note_reached(LISTED_CASE);
      end
      note_reached(BUDGET_CASE, clean_charged + 1 >= NUM_LD_TRACK);
    end
    results.push_back($sformatf(
                      "%s: S cycle %0d, W %0d, L on AGU%0d%s, A + 1 on L's port W - 2 to W + 3 %s (clean %s), %0d loads in W - 3 to W - 1 (clean %0d), late R %0d L %0d request %0d D %0d, grants R %s L %s%s%s",
                      what, select, wake - select, port,
                      notice_case ? $sformatf(", notice age in W %0d", age) : "", busy, clean_busy,
                      charged, clean_charged, late_r, late_l, late_request, late_d,
                      grants_of(uop_of(dirty["r"]), select),
                      grants_of(l, select), notices_text(dirty, select),
                      listed ? ", listed case" : ""));

    // R's corrected reissue wakes L in W, and L goes ahead of the younger
    // loads, of the budget and of the notice, so L and D move with R
    judge_corrected(kind, "R", late_r);
    if (notice_case)
      for (int k = 0; k < 2; k++) begin
        rn_uop miss = uop_of(dirty[$sformatf("m%0d", k)]);
        judge_notice($sformatf("%s, M%0d", kind, k), miss, select);
        if (notice_wait(miss) > wait_worst) wait_worst = notice_wait(miss);
      end
    if (listed) begin
      // The notice came first, and L waits for it like any load
      if (late_l > listed_worst) listed_worst = late_l;
      if (late_d > listed_worst) listed_worst = late_d;
      return;
    end
    judge(kind, "L", late_l, late_r, late_r);
    judge(kind, "L's request", late_request, late_r, late_r);
    judge(kind, "D", late_d, late_r, late_r);
    if (late_l > worst) worst = late_l;
    if (late_d > worst) worst = late_d;
  endtask

  // Notices on both ports in one cycle, then crossed
  virtual task body();
    set_register(2, random_value());
    wait_idle();
    for (int parity = 0; parity < 2; parity++)
      for (int shift = 0; shift < 2; shift++)
      if (notice_case) begin
        for (int gap = 2; gap <= 3; gap++)
          for (int own = FIRST_OFFSET; own <= LAST_OFFSET && !env.stopped(); own++) begin
            run_epoch(gap, shift, own, own, parity);
            if (own != FIRST_OFFSET + LAST_OFFSET - own)
              run_epoch(gap, shift, own, FIRST_OFFSET + LAST_OFFSET - own, parity);
          end
      end else begin
        for (int gap = 2; gap <= 5 && !env.stopped(); gap++) run_epoch(gap, shift, 0, 0, parity);
      end
    require_flips_done();
  endtask

  virtual function void final_check();
    super.final_check();
    if (listed_worst >= 0)
      $display("RN_INFO %s: L or D up to %0d cycles late, not judged", LISTED_CASE, listed_worst);
    if (!notice_case) return;
    if (wait_worst < 0) book.error("no fill notice taken in a flipped run");
    else env.figure("ecc_contend_epoch_notice_wait_cycles", real'(wait_worst), "cycles");
  endfunction
endclass

// TWO RETURNED LOADS ON ONE PORT
// R0 and R read flipped register 5 in S - 1 and S, and their loads L0 and L,
// on one AGU port, are selected in S and S + 1. The two epoch cancels return
// both, and the corrected reissues wake L0 again in S + 5 and L in S + 6. In
// the clean run Y1 to Y3, plain hits on that port, are selected in S + 2 to
// S + 4 (Y3 later in the smallest build), and a miss M offers its notice on
// that port from a swept offset around S + 5. The other port gets three plain
// hits or three stores, the stores leaving the budget to L's port.
class rn_test_ecc_contend_pair extends rn_test_contend_epoch_base;
  localparam int PROBE_LATENCY = 30;
  localparam int SPREAD = 2;  // notice offers from W0 - 2 to W0 + 2
  localparam string SHAPE_CASE =
      "clean run: Y1 to Y3 selected in S + 2 to S + 4, notice first offered in L0's wake cycle";
  localparam string BUDGET_SHAPE_CASE =
      "clean run: Y1 and Y2 selected in S + 2 and S + 3, notice first offered in L0's wake cycle";
  localparam string AGE_CASE = "notice pending in L's wake cycle with A + 1 of L0 in W + 2";

  int wait_worst = -1;

  function new(rn_env env);
    super.new(env);
    delay_figure = "ecc_contend_epoch_pair_delay_cycles";
    // With four tracker slots the budget cannot give one port five loads in
    // five cycles, so Y3 goes later there
    if (NUM_LD_TRACK > 4) must_reach(SHAPE_CASE);
    else must_reach(BUDGET_SHAPE_CASE);
  endfunction

  // The store between L0 and L keeps both on one port, and each Y follows
  // an item of the other port
  function void pair_round(bit shift, bit stores, int latency, bit fill_other, bit flipped,
                           ref rn_instr items[string]);
    items.delete();
    wait_idle();
    group_end();
    if (shift) begin
      items["k"] = op_imm(UOP_LD, 21, 0, 32'h600);
      items["k"].outcome = OUTCOME_HIT;
    end
    items["m"] = op_imm(UOP_LD, 20, 0, 32'h640);
    items["m"].outcome = OUTCOME_MISS;
    items["m"].fill_latency = latency;
    items["m"].fill_other = fill_other;
    group_end();
    wait_cycles(LOAD_GAP);
    items["r0"] = op(UOP_XOR, 24, 5, 5);
    items["l0"] = op_imm(UOP_LD, 28, 24, 32'h700);
    items["l0"].outcome = OUTCOME_HIT;
    items["d0"] = op(UOP_ADD, 29, 28, 1);
    items["s"] = store(UOP_SD, 0, 1, 32'h740);
    group_end();
    items["r"] = op(UOP_XOR, 25, 5, 5);
    items["l"] = op_imm(UOP_LD, 26, 25, 32'h720);
    items["l"].outcome = OUTCOME_HIT;
    items["d"] = op(UOP_ADD, 27, 26, 1);
    group_end();
    wait_cycles(1);
    for (int k = 1; k <= 3; k++) begin
      string other = $sformatf("o%0d", k);
      string name = $sformatf("y%0d", k);
      if (stores) items[other] = store(UOP_SD, 0, 1, 32'(32'h7c0 + 8 * k));
      else begin
        items[other] = op_imm(UOP_LD, 13 + k, 0, 32'(32'h7c0 + 8 * k));
        items[other].outcome = OUTCOME_HIT;
      end
      items[name] = op_imm(UOP_LD, 9 + k, 0, 32'(32'h780 + 8 * k));
      items[name].outcome = OUTCOME_HIT;
    end
    group_end();
    if (flipped) void'(flip_on(items["r0"], 1, single_mask()));
  endfunction

  task run_pair(bit shift, bit stores, int offset, int parity);
    string kind = $sformatf("notice at W0 %s %0d, %s on the other port", offset < 0 ? "-" : "+",
                            offset < 0 ? -offset : offset, stores ? "stores" : "loads");
    string what = $sformatf("%s, K %0d, parity %0d", kind, shift, parity);
    rn_instr probe[string];
    rn_instr clean[string];
    rn_instr dirty[string];
    rn_uop miss;
    rn_uop l0;
    rn_uop l;
    int latency;
    bit fill_other;
    int port;
    int probe_origin;
    int clean_origin;
    int dirty_origin;
    int select;
    int clean_offer;
    int age = -1;
    int late_r0;
    int late_r;
    int late_l0;
    int late_l;
    int late_request0;
    int late_request;
    int late_d0;
    int late_d;
    bit shape;
    bit stream = 1'b1;
    bit stream_two = 1'b1;
    bit fixed;
    string clean_busy;
    string busy;
    int late_of_loads[$];

    set_register(1, random_value());
    load_values(5, 5);
    settle();

    // The probe run finds L's port and M's request
    start_on(parity);
    pair_round(shift, stores, PROBE_LATENCY, 1'b0, 1'b0, probe);
    settle();
    foreach (probe[name]) if (!done(probe[name])) return;
    port = uop_of(probe["l"]).lsu_port;
    probe_origin = uop_of(probe["r"]).dispatch_cycle;
    miss = uop_of(probe["m"]);
    latency = latency_for(miss, probe_origin,
                          first_grant(uop_of(probe["r"])) - probe_origin + DELAY_BOUND + offset);
    fill_other = miss.lsu_port != port;

    start_on(parity);
    pair_round(shift, stores, latency, fill_other, 1'b0, clean);
    settle();
    foreach (clean[name]) if (!done(clean[name])) return;
    clean_origin = uop_of(clean["r"]).dispatch_cycle;
    select = first_grant(uop_of(clean["r"]));
    l0 = uop_of(clean["l0"]);
    l = uop_of(clean["l"]);
    clean_offer = first_notice(uop_of(clean["m"])) - select;
    shape = select - clean_origin == 3 && first_grant(uop_of(clean["r0"])) == select - 1
        && l0.lsu_port == port && l.lsu_port == port && request_count(l0) == 1
        && request_count(l) == 1 && request_at(l0, 0) == select + 2
        && request_at(l, 0) == select + 3 && clean_offer == DELAY_BOUND + offset
        && uop_of(clean["m"]).complete_channel == CMP_LD0 + port;
    for (int k = 1; k <= 3; k++) begin
      rn_uop y = uop_of(clean[$sformatf("y%0d", k)]);
      if (y.lsu_port != port || request_at(y, 0) != select + 3 + k) begin
        stream = 1'b0;
        if (k < 3) stream_two = 1'b0;
      end
    end
    clean_busy = a1_text(port, select + 3, select + 10, null);
    if (!keep_shape($sformatf(
                    "%s: clean S %0d, L0 and L on AGU%0d requests %0d %0d, Y on L's port %0d, A + 1 on L's port S + 3 to S + 10 %s, notice %s",
                    what, select - clean_origin, port, request_at(l0, 0) - select,
                    request_at(l, 0) - select, stream, clean_busy,
                    notices_of(uop_of(clean["m"]), select)), shape))
      return;

    zero_count();
    start_on(parity);
    pair_round(shift, stores, latency, fill_other, 1'b1, dirty);
    settle();
    foreach (dirty[name]) if (!done(dirty[name])) return;
    dirty_origin = uop_of(dirty["r"]).dispatch_cycle;
    if (first_notice(uop_of(dirty["m"])) - dirty_origin
        != first_notice(uop_of(clean["m"])) - clean_origin) begin
      results.push_back({what, ": the flipped run's notice moved to another cycle, not measured"});
      return;
    end
    corrected += 2;
    check_counters(what);

    // Flipped run, measured from its own S
    select = select - clean_origin + dirty_origin;
    late_r0 = late_of(clean["r0"], dirty["r0"], clean_origin, dirty_origin);
    late_r = late_of(clean["r"], dirty["r"], clean_origin, dirty_origin);
    late_l0 = late_of(clean["l0"], dirty["l0"], clean_origin, dirty_origin);
    late_l = late_of(clean["l"], dirty["l"], clean_origin, dirty_origin);
    late_request0 = request_late(clean["l0"], dirty["l0"], clean_origin, dirty_origin);
    late_request = request_late(clean["l"], dirty["l"], clean_origin, dirty_origin);
    late_d0 = late_of(clean["d0"], dirty["d0"], clean_origin, dirty_origin);
    late_d = late_of(clean["d"], dirty["d"], clean_origin, dirty_origin);
    fixed = corrected_grant_at(uop_of(dirty["r0"]), select + 3)
        && corrected_grant_at(uop_of(dirty["r"]), select + 4);
    l0 = uop_of(dirty["l0"]);
    l = uop_of(dirty["l"]);
    busy = a1_text(port, select + 3, select + 10, null);
    if (offered_at(uop_of(dirty["m"]), select + 6))
      age = select + 6 - first_notice(uop_of(dirty["m"]));
    if (fixed) begin
      note_reached(SHAPE_CASE, stream && offset == 0);
      note_reached(BUDGET_SHAPE_CASE, stream_two && offset == 0);
      note_reached(AGE_CASE, age >= 0 && a1_taken(port, select + 8, null));
    end
    results.push_back($sformatf(
                      "%s: S cycle %0d, A + 1 on L's port S + 3 to S + 10 %s (clean %s), notice age in W %0d, late R0 %0d R %0d L0 %0d L %0d requests %0d %0d D0 %0d D %0d, grants R0 %s R %s L0 %s L %s Y %s %s %s, notice %s",
                      what, select, busy, clean_busy, age, late_r0, late_r, late_l0, late_l,
                      late_request0, late_request, late_d0, late_d,
                      grants_of(uop_of(dirty["r0"]), select), grants_of(uop_of(dirty["r"]), select),
                      grants_of(l0, select), grants_of(l, select),
                      grants_of(uop_of(dirty["y1"]), select), grants_of(uop_of(dirty["y2"]), select),
                      grants_of(uop_of(dirty["y3"]), select), notices_of(uop_of(dirty["m"]), select)));

    // Each load's request moves with its completion, a hit completing in A + 4
    judge_corrected(kind, "R0", late_r0);
    judge_corrected(kind, "R", late_r);
    judge(kind, "L0", late_l0, late_r0, DELAY_BOUND);
    judge(kind, "L", late_l, late_r, DELAY_BOUND);
    judge(kind, "L0's request", late_request0, late_l0, late_l0);
    judge(kind, "L's request", late_request, late_l, late_l);
    judge(kind, "D0", late_d0, 0, DELAY_BOUND);
    judge(kind, "D", late_d, 0, DELAY_BOUND);
    judge_notice(kind, uop_of(dirty["m"]), select);
    late_of_loads = '{late_l0, late_l, late_d0, late_d};
    if (notice_wait(uop_of(dirty["m"])) > wait_worst) wait_worst = notice_wait(uop_of(dirty["m"]));
    foreach (late_of_loads[i]) if (late_of_loads[i] > worst) worst = late_of_loads[i];
  endtask

  virtual task body();
    set_register(2, random_value());
    wait_idle();
    for (int parity = 0; parity < 2; parity++)
      for (int shift = 0; shift < 2; shift++)
        for (int stores = 0; stores < 2; stores++)
          for (int offset = -SPREAD; offset <= SPREAD && !env.stopped(); offset++)
            run_pair(shift, stores, offset, parity);
    require_flips_done();
  endtask

  virtual function void final_check();
    super.final_check();
    if (wait_worst < 0) book.error("no fill notice taken in a flipped run");
    else env.figure("ecc_contend_epoch_pair_notice_wait_cycles", real'(wait_worst), "cycles");
  endfunction
endclass

// RETURNED LOAD NEVER GRANTED BEFORE THE CANCEL
// R reads flipped register 5 in S and wakes L, whose select is held in S + 1
// and S + 2 by O1 and O2, older plain loads of its partition taken one group
// later. They read nothing in S, so R's cancel does not return them. The
// cancel in S + 3 stops L's wakeup before its first grant, and the corrected
// reissue wakes L again in W = S + 6. Two later groups stream plain loads on
// the other AGU port from d + gap on, with stores or more plain loads on L's
// port between them, so that in the smallest build the stream takes the
// budget around W. The stores beside O1 and O2 leave the budget to L.
class rn_test_ecc_contend_late extends rn_test_contend_epoch_base;
  localparam int STREAM = 6;  // loads on the other port
  localparam string HELD_CASE = "L held by O1 and O2 in S + 1 and S + 2, first granted after the cancel";
  localparam string BUDGET_CASE =
      "clean run: loads selected in W - 3 to W - 1 leave at most one tracker slot";

  function new(rn_env env);
    super.new(env);
    delay_figure = "ecc_contend_epoch_late_delay_cycles";
    must_reach(HELD_CASE);
    if (NUM_LD_TRACK <= 4) must_reach(BUDGET_CASE);
  endfunction

  function void late_round(int gap, bit shift, bit stores, bit flipped, ref rn_instr items[string]);
    items.delete();
    wait_idle();
    group_end();
    if (shift) begin
      items["k"] = op_imm(UOP_LD, 21, 0, 32'h600);
      items["k"].outcome = OUTCOME_HIT;
      group_end();
      wait_cycles(LOAD_GAP);
    end
    items["r"] = op(UOP_XOR, 25, 5, 5);
    group_end();
    items["o1"] = op_imm(UOP_LD, 12, 0, 32'h6c0);
    items["o1"].outcome = OUTCOME_HIT;
    items["f1"] = store(UOP_SD, 0, 1, 32'h6d0);
    items["o2"] = op_imm(UOP_LD, 13, 0, 32'h6c8);
    items["o2"].outcome = OUTCOME_HIT;
    items["f2"] = store(UOP_SD, 0, 1, 32'h6d8);
    items["l"] = op_imm(UOP_LD, 26, 25, 32'h720);
    items["l"].outcome = OUTCOME_HIT;
    items["d"] = op(UOP_ADD, 27, 26, 1);
    group_end();
    wait_cycles(gap - 1);
    for (int k = 0; k < STREAM; k++) begin
      string name = $sformatf("x%0d", k);
      items[name] = op_imm(UOP_LD, 10 + k, 0, 32'(32'h780 + 8 * k));
      items[name].outcome = OUTCOME_HIT;
      name = $sformatf("y%0d", k);
      if (stores) items[name] = store(UOP_SD, 0, 1, 32'(32'h7c0 + 8 * k));
      else begin
        items[name] = op_imm(UOP_LD, 16 + k, 0, 32'(32'h800 + 8 * k));
        items[name].outcome = OUTCOME_HIT;
      end
      if (k % 3 == 2) group_end();
    end
    if (flipped) void'(flip_on(items["r"], 1, single_mask()));
  endfunction

  task run_late(int gap, bit shift, bit stores, int parity);
    string kind = $sformatf("stream at d + %0d, %s on L's port", gap, stores ? "stores" : "loads");
    string what = $sformatf("%s, K %0d, parity %0d", kind, shift, parity);
    rn_instr clean[string];
    rn_instr dirty[string];
    rn_uop l;
    int port;
    int select;
    int clean_origin;
    int dirty_origin;
    int wake;
    int charged;
    int late_r;
    int late_l;
    int late_request;
    int late_d;
    bit shape;
    bit held;

    set_register(1, random_value());
    load_values(5, 5);
    settle();

    start_on(parity);
    late_round(gap, shift, stores, 1'b0, clean);
    settle();
    foreach (clean[name]) if (!done(clean[name])) return;
    clean_origin = uop_of(clean["r"]).dispatch_cycle;
    select = first_grant(uop_of(clean["r"]));
    l = uop_of(clean["l"]);
    port = l.lsu_port;
    shape = select - clean_origin == 3 && uop_of(clean["o1"]).lsu_port == port && uop_of(clean["o2"]).lsu_port == port
        && request_at(uop_of(clean["o1"]), 0) == select + 3
        && request_at(uop_of(clean["o2"]), 0) == select + 4
        && request_count(l) == 1 && request_at(l, 0) >= select + 5;

    wake = select + 1 + DELAY_BOUND;
    charged = loads_granted(clean, wake - 3, wake - 1);
    if (!keep_shape($sformatf(
                    "%s: clean S %0d, L on AGU%0d request %0d, O1 %0d O2 %0d, %0d loads in W - 3 to W - 1, shape %0d",
                    what, select - clean_origin, port, request_at(l, 0) - select,
                    request_at(uop_of(clean["o1"]), 0) - select,
                    request_at(uop_of(clean["o2"]), 0) - select, charged, shape), shape))
      return;

    zero_count();
    start_on(parity);
    late_round(gap, shift, stores, 1'b1, dirty);
    settle();
    foreach (dirty[name]) if (!done(dirty[name])) return;
    dirty_origin = uop_of(dirty["r"]).dispatch_cycle;
    corrected++;
    check_counters(what);

    select = select - clean_origin + dirty_origin;
    late_r = late_of(clean["r"], dirty["r"], clean_origin, dirty_origin);
    late_l = late_of(clean["l"], dirty["l"], clean_origin, dirty_origin);
    late_request = request_late(clean["l"], dirty["l"], clean_origin, dirty_origin);
    late_d = late_of(clean["d"], dirty["d"], clean_origin, dirty_origin);
    l = uop_of(dirty["l"]);
    held = first_grant(l) > select + 3 && first_grant(uop_of(dirty["o1"])) == select + 1
        && first_grant(uop_of(dirty["o2"])) == select + 2;
    if (corrected_grant_at(uop_of(dirty["r"]), select + 4)) begin
      note_reached(HELD_CASE, held);
      note_reached(BUDGET_CASE, held && charged + 1 >= NUM_LD_TRACK);
    end
    results.push_back($sformatf(
                      "%s: S cycle %0d, L on AGU%0d, clean L request %0d, %0d loads in W - 3 to W - 1 in the clean run, late R %0d L %0d request %0d D %0d, grants R %s L %s O1 %s O2 %s, A + 1 on the other port W - 2 to W + 3 %s",
                      what, select, port, request_at(uop_of(clean["l"]), 0) - clean_origin - 3,
                      charged, late_r, late_l, late_request, late_d,
                      grants_of(uop_of(dirty["r"]), select), grants_of(l, select),
                      grants_of(uop_of(dirty["o1"]), select), grants_of(uop_of(dirty["o2"]), select),
                      a1_text(1 - port, select + 4, select + 9, null)));

    judge_corrected(kind, "R", late_r);
    judge(kind, "L", late_l, 0, DELAY_BOUND);
    judge(kind, "L's request", late_request, late_l, late_l);
    judge(kind, "D", late_d, 0, DELAY_BOUND);
    if (late_l > worst) worst = late_l;
    if (late_d > worst) worst = late_d;
  endtask

  virtual task body();
    set_register(2, random_value());
    wait_idle();
    for (int parity = 0; parity < 2; parity++)
      for (int shift = 0; shift < 2; shift++)
        for (int stores = 0; stores < 2; stores++)
          for (int gap = 2; gap <= 5 && !env.stopped(); gap++) run_late(gap, shift, stores, parity);
    require_flips_done();
  endtask
endclass

function automatic rn_test create_contend_test(string name, rn_env env);
  case (name)
    "ecc_contend_alu", "ecc_contend_load": begin
      rn_test_ecc_contend test = new(env, name == "ecc_contend_load");
      return test;
    end
    "ecc_contend_chain": begin
      rn_test_ecc_contend_chain test = new(env);
      return test;
    end
    "ecc_contend_other": begin
      rn_test_ecc_contend_other test = new(env);
      return test;
    end
    "ecc_contend_budget": begin
      rn_test_ecc_contend_budget test = new(env);
      return test;
    end
    "ecc_contend_notice_chain": begin
      rn_test_ecc_contend_notice_chain test = new(env);
      return test;
    end
    "ecc_contend_epoch_notice", "ecc_contend_epoch_budget": begin
      rn_test_ecc_contend_epoch test = new(env, name == "ecc_contend_epoch_notice");
      return test;
    end
    "ecc_contend_epoch_pair": begin
      rn_test_ecc_contend_pair test = new(env);
      return test;
    end
    "ecc_contend_epoch_late": begin
      rn_test_ecc_contend_late test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
