module rn_sched_part_tb;
  import rn_pkg::*;

  localparam int NUM_ENVS = 7;
  localparam int CLOCK_HALF = 5;

  logic clk;
  logic rst_n;
  int seed;
  int num_cycles;
  int watchdog_limit;
  int cycle;
  logic [NUM_ENVS-1:0] env_done;
  int env_errors[NUM_ENVS];
  logic [1:0] payload_done;
  int payload_errors[2];

  // PARTITIONS UNDER TEST
  rn_sched_part_env #(
      .ENV_ID     (0),
      .PART_ID    (0),
      .PART_CLASS (CLASS_ALU),
      .NUM_ENTRIES(24)
  ) u_alu24 (
      .clk       (clk),
      .rst_n     (rst_n),
      .seed      (seed),
      .num_cycles(num_cycles),
      .done      (env_done[0]),
      .errors    (env_errors[0])
  );

  rn_sched_part_env #(
      .ENV_ID     (1),
      .PART_ID    (1),
      .PART_CLASS (CLASS_ALU),
      .NUM_ENTRIES(8)
  ) u_alu8 (
      .clk       (clk),
      .rst_n     (rst_n),
      .seed      (seed),
      .num_cycles(num_cycles),
      .done      (env_done[1]),
      .errors    (env_errors[1])
  );

  rn_sched_part_env #(
      .ENV_ID     (2),
      .PART_ID    (NUM_ALU - 1),
      .PART_CLASS (CLASS_ALU),
      .NUM_ENTRIES(32)
  ) u_alu32 (
      .clk       (clk),
      .rst_n     (rst_n),
      .seed      (seed),
      .num_cycles(num_cycles),
      .done      (env_done[2]),
      .errors    (env_errors[2])
  );

  rn_sched_part_env #(
      .ENV_ID     (3),
      .PART_ID    (PART_MDU),
      .PART_CLASS (CLASS_MDU),
      .NUM_ENTRIES(16)
  ) u_mdu16 (
      .clk       (clk),
      .rst_n     (rst_n),
      .seed      (seed),
      .num_cycles(num_cycles),
      .done      (env_done[3]),
      .errors    (env_errors[3])
  );

  rn_sched_part_env #(
      .ENV_ID     (4),
      .PART_ID    (PART_AGU0),
      .PART_CLASS (CLASS_AGU),
      .NUM_ENTRIES(32)
  ) u_agu32 (
      .clk       (clk),
      .rst_n     (rst_n),
      .seed      (seed),
      .num_cycles(num_cycles),
      .done      (env_done[4]),
      .errors    (env_errors[4])
  );

  rn_sched_part_env #(
      .ENV_ID     (5),
      .PART_ID    (PART_STD),
      .PART_CLASS (CLASS_STD),
      .NUM_ENTRIES(8)
  ) u_std8 (
      .clk       (clk),
      .rst_n     (rst_n),
      .seed      (seed),
      .num_cycles(num_cycles),
      .done      (env_done[5]),
      .errors    (env_errors[5])
  );

  rn_sched_part_env #(
      .ENV_ID     (6),
      .PART_ID    (PART_FP),
      .PART_CLASS (CLASS_FP),
      .NUM_ENTRIES(FP_ENTRIES),
      .NUM_SRC    (part_sources(PART_FP))
  ) u_fp (
      .clk       (clk),
      .rst_n     (rst_n),
      .seed      (seed),
      .num_cycles(num_cycles),
      .done      (env_done[6]),
      .errors    (env_errors[6])
  );

  // PAYLOAD RAMS
  rn_payload_env #(
      .ENV_ID     (NUM_ENVS),
      .NUM_ENTRIES(24)
  ) u_payload24 (
      .clk       (clk),
      .rst_n     (rst_n),
      .seed      (seed),
      .num_cycles(num_cycles),
      .done      (payload_done[0]),
      .errors    (payload_errors[0])
  );

  rn_payload_env #(
      .ENV_ID     (NUM_ENVS + 1),
      .NUM_ENTRIES(MAX_ENTRIES)
  ) u_payload32 (
      .clk       (clk),
      .rst_n     (rst_n),
      .seed      (seed),
      .num_cycles(num_cycles),
      .done      (payload_done[1]),
      .errors    (payload_errors[1])
  );

  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    forever #CLOCK_HALF clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Reset is asserted once more in mid-traffic, between clock edges.
  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", num_cycles)) num_cycles = 6000;
    watchdog_limit = num_cycles + 2000;
    cycle = 0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    #2 rst_n = 1'b1;
    wait (cycle > 800 + (seed % 7) * 50);
    @(negedge clk);
    #2 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    #2 rst_n = 1'b1;
  end

  // RESULT
  task automatic report_events(string name, rn_sched_part_tb_pkg::part_events_t ev);
    $display(
        "%s: %0d grants, %0d writes, %0d full cycles, %0d wake under cancel, %0d wake blocked,",
        name, ev.grants, ev.writes, ev.full_cycles, ev.wake_under_cancel, ev.wake_blocked);
    $display(
        "  %0d ready cancelled, %0d issued cancelled (%0d by own epoch), %0d kills, %0d clears,",
        ev.cancel_ready, ev.cancel_issued, ev.cancel_own_epoch, ev.kills, ev.clears_used);
    $display("  %0d reverts, %0d port blocked, %0d flushes, %0d waits behind older", ev.reverts,
             ev.port_blocked, ev.flushes, ev.waits_behind_older);
    $display(
        "  %0d corrected grants (%0d back to back, %0d again), %0d plain closed out, %0d fix kept,",
        ev.fix_grants, ev.fix_back_to_back, ev.fix_reissue, ev.closed_blocked, ev.fix_kept);
    $display("  %0d late launches (%0d woke), %0d late cancelled, %0d killed, %0d flushed,",
             ev.late_launches, ev.late_wakes, ev.late_cancelled, ev.late_killed, ev.late_flushed);
    $display("  %0d corrected multiplies gated, %0d taken with mul_open clear", ev.mul_fix_blocked,
             ev.mul_fix_taken);
    $display("  %0d grants in their kill cycle, %0d writes killed, %0d kills with a cancel",
             ev.killed_grants, ev.writes_killed, ev.kill_with_cancel);
    $display("  %0d/%0d writes of thread 0/1, %0d one-thread flushes freeing %0d entries in all,",
             ev.thread_writes[0], ev.thread_writes[1], ev.flushes_one, ev.flushed_entries);
    $display("  %0d writes dropped and %0d kept by a flush, grants over the other thread %0d/%0d,",
             ev.flush_write_dropped, ev.flush_write_kept, ev.grant_over_other[0],
             ev.grant_over_other[1]);
    $display(
        "  other thread in a one-thread flush: %0d kills, %0d clears, %0d cancels, %0d confirms,",
        ev.flush_other_kill, ev.flush_other_clear, ev.flush_other_cancel, ev.flush_other_confirm);
    $display("  %0d wakeups, %0d grants, %0d releases, %0d reverts, %0d late launches",
             ev.flush_other_wake, ev.flush_other_grant, ev.flush_other_release,
             ev.flush_other_revert, ev.flush_other_late);
    $display("  %0d holds that blocked (%0d beside a revert with fix, %0d granted next),",
             ev.hold_blocked, ev.hold_revert, ev.hold_granted_next);
    $display("  %0d scrub notices clearing a fix bit, %0d grants made plain, %0d made partly plain",
             ev.scrub_cleared, ev.scrub_plain, ev.scrub_partial);
    $display("  %0d reverts with a fix bit already taken by a scrub, %0d later notices left it",
             ev.scrub_once_revert, ev.scrub_once_left);
    $display("  %0d notices spent on an issued source without a fix bit", ev.scrub_in_flight);
    $display("  %0d FP notices clearing a fix bit, %0d tags of the other class met,",
             ev.fp_scrub_cleared, ev.class_apart);
    $display("  %0d grants with three sources woken by three buses in their cycle", ev.three_wake);
    $display(
        "  %0d epoch flags set, %0d urgent grants over an older entry (%0d by the flag alone),",
        ev.epoch_flags, ev.urgent_over_older, ev.epoch_over_older);
    $display("  %0d urgent grants over a younger urgent entry", ev.urgent_contend);
    $display(
        "  loads: %0d due granted with the budget closed, %0d with fix bits held by their pass,",
        ev.due_granted, ev.fix_load_held);
    $display("  %0d urgent by the flag granted without load_open, %0d held with load_open set",
             ev.urgent_load_taken, ev.urgent_load_held);
    $display(
        "  %0d kept charges set, %0d granted on them with the budget closed (%0d corrected),",
        ev.kept_set, ev.kept_taken, ev.kept_fix_taken);
    $display("  %0d dropped by a kill, flush or release, at most %0d at once", ev.kept_dropped,
             ev.kept_most);
    $display("  %0d loads made fresh (%0d again while fresh), %0d windows ended waiting,",
             ev.fresh_set, ev.fresh_restart, ev.fresh_ended);
    $display("  %0d charges lapsed with their window (%0d granted later on the budget),",
             ev.kept_lapsed, ev.lapsed_on_budget);
    $display("  %0d fresh loads killed, %0d flushed, %0d plain loads and %0d stores beside,",
             ev.fresh_killed, ev.fresh_flushed, ev.plain_beside_fresh, ev.store_beside_fresh);
    $display("  %0d stopped wakeups of an issued load that stays issued", ev.stopped_issued);
  endtask

  // Every case the stimulus must reach in a run, checked by name at the end
  function automatic string missing_events(string name, rn_sched_part_tb_pkg::part_events_t ev,
                                           bit is_alu, bit has_port_kinds, bit is_mdu,
                                           bit three_sources = 0, bit is_agu = 0);
    string missing;
    missing = "";
    if (ev.grants == 0) missing = {missing, " grants"};
    if (ev.full_cycles == 0) missing = {missing, " full"};
    if (ev.wake_under_cancel == 0) missing = {missing, " wake_under_cancel"};
    if (ev.wake_blocked == 0) missing = {missing, " wake_blocked"};
    if (ev.cancel_ready == 0) missing = {missing, " cancel_ready"};
    if (ev.cancel_issued == 0) missing = {missing, " cancel_issued"};
    if (is_alu && ev.cancel_own_epoch == 0) missing = {missing, " cancel_own_epoch"};
    if (ev.kills == 0) missing = {missing, " kills"};
    if (ev.clears_used == 0) missing = {missing, " clears"};
    if (ev.reverts == 0) missing = {missing, " reverts"};
    if (has_port_kinds && ev.port_blocked == 0) missing = {missing, " port_blocked"};
    if (ev.waits_behind_older == 0) missing = {missing, " waits_behind_older"};
    if (ev.fix_grants == 0) missing = {missing, " fix_grants"};
    if (ev.fix_back_to_back == 0) missing = {missing, " fix_back_to_back"};
    if (ev.fix_reissue == 0) missing = {missing, " fix_reissue"};
    if (ev.closed_blocked == 0) missing = {missing, " closed_blocked"};
    if (ev.fix_kept == 0) missing = {missing, " fix_kept"};
    if (is_alu && ev.late_launches == 0) missing = {missing, " late_launches"};
    if (is_alu && ev.late_wakes == 0) missing = {missing, " late_wakes"};
    if (is_alu && ev.late_cancelled == 0) missing = {missing, " late_cancelled"};
    if (is_alu && ev.late_killed == 0) missing = {missing, " late_killed"};
    if (is_alu && ev.late_flushed == 0) missing = {missing, " late_flushed"};
    if (is_mdu && ev.mul_fix_blocked == 0) missing = {missing, " mul_fix_blocked"};
    if (is_mdu && ev.mul_fix_taken == 0) missing = {missing, " mul_fix_taken"};
    if (ev.killed_grants == 0) missing = {missing, " killed_grants"};
    if (ev.writes_killed == 0) missing = {missing, " writes_killed"};
    if (ev.kill_with_cancel == 0) missing = {missing, " kill_with_cancel"};
    if (ev.hold_blocked == 0) missing = {missing, " hold_blocked"};
    if (ev.hold_revert == 0) missing = {missing, " hold_revert"};
    if (ev.hold_granted_next == 0) missing = {missing, " hold_granted_next"};
    if (ev.scrub_cleared == 0) missing = {missing, " scrub_cleared"};
    if (ev.scrub_plain == 0) missing = {missing, " scrub_plain"};
    if (ev.scrub_partial == 0) missing = {missing, " scrub_partial"};
    if (ev.scrub_once_revert == 0) missing = {missing, " scrub_once_revert"};
    if (ev.scrub_once_left == 0) missing = {missing, " scrub_once_left"};
    if (ev.scrub_in_flight == 0) missing = {missing, " scrub_in_flight"};
    if (ev.fp_scrub_cleared == 0) missing = {missing, " fp_scrub_cleared"};
    if (ev.class_apart == 0) missing = {missing, " class_apart"};
    if (three_sources && ev.three_wake == 0) missing = {missing, " three_wake"};
    if (ev.epoch_flags == 0) missing = {missing, " epoch_flags"};
    if (ev.urgent_over_older == 0) missing = {missing, " urgent_over_older"};
    if (ev.epoch_over_older == 0) missing = {missing, " epoch_over_older"};
    if (ev.urgent_contend == 0) missing = {missing, " urgent_contend"};
    if (is_agu) begin
      if (ev.due_granted == 0) missing = {missing, " due_granted"};
      if (ev.fix_load_held == 0) missing = {missing, " fix_load_held"};
      if (ev.urgent_load_taken == 0) missing = {missing, " urgent_load_taken"};
      if (ev.urgent_load_held == 0) missing = {missing, " urgent_load_held"};
      if (ev.kept_set == 0) missing = {missing, " kept_set"};
      if (ev.kept_taken == 0) missing = {missing, " kept_taken"};
      if (ev.kept_fix_taken == 0) missing = {missing, " kept_fix_taken"};
      if (ev.kept_dropped == 0) missing = {missing, " kept_dropped"};
      if (ev.kept_most < 2) missing = {missing, " kept_most"};
      if (ev.fresh_set == 0) missing = {missing, " fresh_set"};
      if (ev.fresh_restart == 0) missing = {missing, " fresh_restart"};
      if (ev.fresh_ended == 0) missing = {missing, " fresh_ended"};
      if (ev.kept_lapsed == 0) missing = {missing, " kept_lapsed"};
      if (ev.lapsed_on_budget == 0) missing = {missing, " lapsed_on_budget"};
      if (ev.fresh_killed == 0) missing = {missing, " fresh_killed"};
      if (ev.fresh_flushed == 0) missing = {missing, " fresh_flushed"};
      if (ev.plain_beside_fresh == 0) missing = {missing, " plain_beside_fresh"};
      if (ev.stopped_issued == 0) missing = {missing, " stopped_issued"};
      if (ev.store_beside_fresh == 0) missing = {missing, " store_beside_fresh"};
    end
    if (NUM_THREADS > 1) begin
      if (ev.thread_writes[0] == 0 || ev.thread_writes[1] == 0) begin
        missing = {missing, " thread_writes"};
      end
      if (ev.flushes_one == 0) missing = {missing, " flushes_one"};
      if (ev.flushed_entries == 0) missing = {missing, " flushed_entries"};
      if (ev.flush_write_dropped == 0) missing = {missing, " flush_write_dropped"};
      if (ev.flush_write_kept == 0) missing = {missing, " flush_write_kept"};
      if (ev.grant_over_other[0] == 0) missing = {missing, " grant_over_other_0"};
      if (ev.grant_over_other[1] == 0) missing = {missing, " grant_over_other_1"};
      if (ev.flush_other_kill == 0) missing = {missing, " flush_other_kill"};
      if (ev.flush_other_clear == 0) missing = {missing, " flush_other_clear"};
      if (ev.flush_other_cancel == 0) missing = {missing, " flush_other_cancel"};
      if (ev.flush_other_confirm == 0) missing = {missing, " flush_other_confirm"};
      if (ev.flush_other_wake == 0) missing = {missing, " flush_other_wake"};
      if (ev.flush_other_grant == 0) missing = {missing, " flush_other_grant"};
      if (ev.flush_other_release == 0) missing = {missing, " flush_other_release"};
      if (ev.flush_other_revert == 0) missing = {missing, " flush_other_revert"};
      if (is_alu && ev.flush_other_late == 0) missing = {missing, " flush_other_late"};
    end
    return missing == "" ? "" : {name, ":", missing};
  endfunction

  initial begin
    string missing;
    int    total_errors;
    wait (cycle > 2);
    fork
      wait (&env_done && &payload_done);
      begin
        wait (cycle >= watchdog_limit);
        $display("RN_TEST FAIL sched_part watchdog at cycle %0d", cycle);
        $fatal(1, "watchdog");
      end
    join_any
    repeat (2) @(posedge clk);

    report_events("alu24", u_alu24.model.events);
    report_events("alu8", u_alu8.model.events);
    report_events("alu32", u_alu32.model.events);
    report_events("mdu16", u_mdu16.model.events);
    report_events("agu32", u_agu32.model.events);
    report_events("std8", u_std8.model.events);
    report_events("fp", u_fp.model.events);

    missing = {
      missing_events("alu24", u_alu24.model.events, 1, 1, 0),
      missing_events("alu8", u_alu8.model.events, 1, 1, 0),
      missing_events("alu32", u_alu32.model.events, 1, 1, 0),
      missing_events("mdu16", u_mdu16.model.events, 0, 1, 1),
      missing_events("agu32", u_agu32.model.events, 0, 1, 0, 0, 1),
      missing_events("std8", u_std8.model.events, 0, 1, 0),
      missing_events("fp", u_fp.model.events, 0, 1, 1, 1)
    };

    total_errors = 0;
    foreach (env_errors[e]) total_errors += env_errors[e];
    foreach (payload_errors[e]) total_errors += payload_errors[e];
    if (total_errors != 0) begin
      $display("RN_TEST FAIL sched_part %0d mismatches against the model", total_errors);
      $fatal(1, "mismatches");
    end else if (missing != "") begin
      $display("RN_TEST FAIL sched_part cases not reached:%s", missing);
      $fatal(1, "cases not reached");
    end else begin
      $display("RN_TEST PASS sched_part");
    end
    $finish;
  end

endmodule
