package rn_sched_part_tb_pkg;
  import rn_pkg::*;

  // Inputs of one cycle, as the partition sees them
  typedef struct packed {
    thread_vec_t                     flush;
    br_mask_t                        kill;
    br_mask_t                        clear;
    shadow_t                         cancel;
    shadow_t                         confirm;
    epoch_t                          epoch;
    bus_t [NUM_BUS-1:0]              bus;
    ent_write_t [DISPATCH_WIDTH-1:0] write;
    port_open_t                      open;
    ent_release_t [1:0]              rel;
    ent_revert_t [1:0]               revert;
    ent_hold_t                       hold;
    scrub_notice_t                   scrub;
    scrub_notice_t                   fp_scrub;  // FP file
  } part_in_t;

  // Corrected grant held for its late launch
  typedef struct packed {
    logic     valid;
    preg_t    tag;
    thread_t  thread;
    br_mask_t br_mask;
    br_mask_t kill;  // bits of the grant mask killed in the grant cycle
    shadow_t  shadow;
  } late_rec_t;

  // Event counts that show what the stimulus reached
  typedef struct {
    int grants;
    int writes;
    int full_cycles;
    int wake_under_cancel;
    int wake_blocked;
    int cancel_ready;
    int cancel_issued;
    int cancel_own_epoch;
    int kills;
    int clears_used;
    int reverts;
    int port_blocked;
    int flushes;
    int waits_behind_older;
    int fix_grants;          // grants on the corrected path
    int fix_back_to_back;    // corrected grant in the cycle after another
    int closed_blocked;      // plain entry kept out of the cycle after a corrected grant
    int fix_kept;            // revert without fix bits of an entry that has them
    int fix_reissue;         // corrected op granted again after a cancel or revert
    int late_launches;
    int late_cancelled;
    int late_killed;
    int late_flushed;
    int late_wakes;          // a late launch woke a source of this partition
    int mul_fix_blocked;     // corrected multiply held by its own gate with mul_open set
    int mul_fix_taken;       // corrected multiply granted with mul_open clear
    int killed_grants;       // entry granted in its own kill cycle
    int writes_killed;       // dispatch write killed in its write cycle
    int kill_with_cancel;    // entry killed and hit by a cancel in one cycle
    int thread_writes[2];    // dispatch writes per thread
    int flushes_one;         // flush of one thread alone
    int flushed_entries;     // entries freed by a flush of their thread
    int flush_write_dropped; // write of a flushed thread in its flush cycle
    int flush_write_kept;    // write of the other thread in a one-thread flush cycle
    int flush_other_kill;    // in a one-thread flush cycle, an entry of the other thread ...
    int flush_other_clear;
    int flush_other_cancel;
    int flush_other_confirm;
    int flush_other_wake;
    int flush_other_grant;
    int flush_other_release;
    int flush_other_revert;
    int flush_other_late;    // late launch of the other thread in a one-thread flush cycle
    int grant_over_other[2]; // grant of a thread with an eligible entry of the other one waiting
    int hold_blocked;        // held entry that would have been eligible
    int hold_revert;         // hold beside the revert that writes the entry's fix bits
    int hold_granted_next;   // held entry granted in the next cycle
    int scrub_plain;         // grant on the plain path because the scrub wrote its fixed source
    int scrub_partial;       // corrected grant with one of two fix bits cleared by the scrub
    int scrub_cleared;       // fix bit cleared by a scrub notice
    int scrub_once_revert;   // revert with a fix bit that a notice took before
    int scrub_once_left;     // later notice that left such a fix bit
    int scrub_in_flight;     // notice spent on a source without a fix bit while issued
    int fp_scrub_cleared;    // fix bit cleared by a notice of the FP file
    int class_apart;         // bus or notice with a tag that differs from a source only in its class
    int three_wake;          // three sources woken by three buses in one cycle, granted in it
    int epoch_flags;         // entries marked by a read-epoch cancel
    int urgent_over_older;   // urgent grant with an older plain entry eligible
    int epoch_over_older;    // the same, urgent by the epoch flag alone
    int urgent_contend;      // urgent grant with a younger urgent entry eligible
    int due_granted;         // load with fix bits granted in its due cycle with the budget closed
    int fix_load_held;       // load with fix bits held by its own pass with load_open set
    int urgent_load_taken;   // load urgent by the epoch flag granted with load_open clear
    int urgent_load_held;    // the same held by the budget or its pass with load_open set
    int kept_set;            // issued load sent back by a read-epoch cancel, keeping its charge
    int kept_taken;          // load granted on its kept charge with the budget closed
    int kept_fix_taken;      // the same on the corrected path
    int kept_dropped;        // kept charge dropped by a kill, flush or release
    int kept_most;           // most kept charges at once
    int fresh_set;           // load made fresh by a read-epoch cancel
    int fresh_restart;       // fresh load hit again, which starts its window anew
    int fresh_ended;         // window ended with the load still waiting
    int kept_lapsed;         // kept charge ended with its window, the load still waiting
    int lapsed_on_budget;    // such a load granted later on the budget
    int fresh_killed;        // fresh load killed
    int fresh_flushed;       // fresh load flushed
    int plain_beside_fresh;  // plain load granted while a fresh load waits
    int stopped_issued;      // issued load that a stopped wakeup names and that stays issued
    int store_beside_fresh;  // store granted while a fresh load waits
  } part_events_t;

  class rn_sched_part_model;
    int num_entries;
    int num_src;
    op_class_e part_class;
    int own_bus;  // bus that carries this partition's launch

    // entry state
    bit valid[MAX_ENTRIES];
    bit issued[MAX_ENTRIES];
    epoch_t own[MAX_ENTRIES];
    br_mask_t mask[MAX_ENTRIES];
    preg_t tag[MAX_ENTRIES][MAX_SRC];
    bit ready[MAX_ENTRIES][MAX_SRC];
    bit fix[MAX_ENTRIES][MAX_SRC];
    bit scrubbed_once[MAX_ENTRIES][MAX_SRC];  // a notice has taken the fix bit since the write
    bit fix_granted[MAX_ENTRIES];  // granted on the corrected path since written
    shadow_t shadow[MAX_ENTRIES][MAX_SRC];
    preg_t dest[MAX_ENTRIES];
    thread_t thread[MAX_ENTRIES];
    rob_idx_t rob[MAX_ENTRIES];
    bit part[MAX_ENTRIES];
    op_kind_t kind[MAX_ENTRIES];
    longint age[MAX_ENTRIES];
    longint next_age;
    bus_t launch;
    bit launch_late;  // the launch on the bus is a late one
    late_rec_t late;
    bit closed;  // the last grant took the corrected path
    int held_last;  // entry held in the last cycle, -1 for none
    bit epoch_flag[MAX_ENTRIES];  // a read-epoch cancel has hit it since its last grant or write
    bit due[MAX_ENTRIES];  // reverted with fix bits in the last cycle
    bit kept[MAX_ENTRIES];  // returned after its grant, charged while fresh
    bit fresh[MAX_ENTRIES];  // load returned by a read-epoch cancel
    int fresh_left[MAX_ENTRIES];  // cycles of its window still to come
    bit lapsed[MAX_ENTRIES];  // kept charge ended with the window before the grant

    // results of evaluate()
    bit eligible[MAX_ENTRIES];
    bit ready_now[MAX_ENTRIES][MAX_SRC];
    bit fix_now[MAX_ENTRIES][MAX_SRC];  // fix bits as this cycle's pick sees them
    shadow_t shadow_now[MAX_ENTRIES][MAX_SRC];
    bit hit[MAX_ENTRIES];
    bit epoch_hit[MAX_ENTRIES];  // the cancel names a read epoch it holds
    bit epoch_held[MAX_ENTRIES];  // the same, by the shadow held at the start of the cycle
    bit urgent[MAX_ENTRIES];
    bit woken_any[MAX_ENTRIES];
    bit three_woken[MAX_ENTRIES];  // waiting on three sources, each woken by its own bus
    sel_t expected;

    part_events_t events;

    function new(int num_entries, op_class_e part_class, int part_id, int num_src = 2);
      this.num_entries = num_entries;
      this.num_src     = num_src;
      this.part_class  = part_class;
      this.own_bus     = part_id;
      events           = '{default: 0};
      reset();
    endfunction

    function void reset();
      for (int i = 0; i < MAX_ENTRIES; i++) begin
        valid[i]       = 0;
        issued[i]      = 0;
        own[i]         = '0;
        fix_granted[i] = 0;
        thread[i]      = '0;
        epoch_flag[i]  = 0;
        due[i]         = 0;
        kept[i]        = 0;
        fresh[i]       = 0;
        fresh_left[i]  = 0;
        lapsed[i]      = 0;
        for (int s = 0; s < MAX_SRC; s++) begin
          tag[i][s]    = '0;
          ready[i][s]  = 0;
          fix[i][s]    = 0;
          scrubbed_once[i][s] = 0;
          shadow[i][s] = '0;
        end
      end
      launch      = '0;
      launch_late = 0;
      late        = '0;
      closed      = 0;
      held_last   = -1;
      next_age    = 0;
    endfunction

    function bit flushed(int i, part_in_t in);
      return valid[i] && in.flush[thread[i]];
    endfunction

    // A flush of some threads but not of every thread
    function bit one_thread_flush(part_in_t in);
      return in.flush != '0 && in.flush != '1;
    endfunction

    function bit has_fix(int i);
      for (int s = 0; s < num_src; s++) if (fix[i][s]) return 1;
      return 0;
    endfunction

    function bit notice_names(part_in_t in, int i, int s);
      return (in.scrub.valid && in.scrub.tag == tag[i][s]) ||
          (in.fp_scrub.valid && in.fp_scrub.tag == tag[i][s]);
    endfunction

    // A source whose register the scrub writes in this cycle is plain for the pick, the
    // first time only
    function bit scrubbed(int i, int s, part_in_t in);
      return notice_names(in, i, s) && !scrubbed_once[i][s];
    endfunction

    function bit has_fix_now(int i);
      for (int s = 0; s < num_src; s++) if (fix_now[i][s]) return 1;
      return 0;
    endfunction

    // The tag of the other class with the same index
    function preg_t other_class(preg_t t);
      return t ^ (preg_t'(1) << (PREG_W - 1));
    endfunction

    function bit held(int i, part_in_t in);
      return in.hold.valid && int'(in.hold.idx) == i;
    endfunction

    // A load with fix bits may pass the budget in the cycle after its revert, and a load
    // urgent by the epoch flag alone has a pass of its own. A load that kept its charge
    // passes the budget while the charge lasts.
    function bit port_ok(int i, port_open_t open);
      bit slots;
      slots = part_class == CLASS_MDU || part_class == CLASS_FP;
      if (slots && kind[i].is_mul) begin
        return has_fix_now(i) ? open.mul_fix_open : open.mul_open;
      end
      if (slots && kind[i].is_div) return open.div_open;
      if (part_class == CLASS_AGU && kind[i].is_load) begin
        if (has_fix_now(i)) begin
          return (open.load_budget_open || due[i] || kept[i]) && open.load_fix_pass;
        end
        if (epoch_flag[i]) return (open.load_budget_open || kept[i]) && open.load_urgent_pass;
        return open.load_open;
      end
      return open.any_open;
    endfunction

    // Urgent entries go first, and the oldest wins within each group
    function bit goes_first(int a, int b);
      if (urgent[a] != urgent[b]) return urgent[a];
      return age[a] < age[b];
    endfunction

    // Wakeup, cancel and the oldest eligible entry of this cycle
    function void evaluate(part_in_t in);
      int pick;
      pick = -1;
      for (int i = 0; i < num_entries; i++) begin
        shadow_t start;
        bit      waiting_ready;
        bit      all_ready;
        int      wake_bus[MAX_SRC];
        woken_any[i] = 0;
        for (int s = 0; s < num_src; s++) fix_now[i][s] = fix[i][s] && !scrubbed(i, s, in);
        for (int s = 0; s < num_src; s++) begin
          bit      woken;
          shadow_t bus_shadow;
          bit      src_hit;
          woken      = 0;
          bus_shadow = '0;
          wake_bus[s] = -1;
          for (int b = 0; b < NUM_BUS; b++) begin
            if (valid[i] && tag[i][s] != '0 && in.bus[b].valid &&
                in.bus[b].tag == other_class(tag[i][s])) begin
              events.class_apart++;
            end
            if (in.bus[b].valid && in.bus[b].tag == tag[i][s]) begin
              if ((in.bus[b].shadow & in.cancel) == '0) begin
                woken      = 1;
                wake_bus[s] = b;
                bus_shadow = bus_shadow | in.bus[b].shadow;
                if (valid[i] && part_class == CLASS_ALU && b == own_bus && launch_late) begin
                  events.late_wakes++;
                end
              end else if (valid[i]) begin
                events.wake_blocked++;
              end
            end
          end
          src_hit = (shadow[i][s] & in.cancel) != '0;
          ready_now[i][s] = woken || (ready[i][s] && !src_hit);
          if (woken) shadow_now[i][s] = bus_shadow & ~in.confirm;
          else if (src_hit) shadow_now[i][s] = '0;
          else shadow_now[i][s] = shadow[i][s] & ~in.confirm;
          if (valid[i] && woken && src_hit) events.wake_under_cancel++;
          woken_any[i] |= woken;
        end
        start = shadow_t'(own[i]) << EPOCH_LSB;
        all_ready = 1;
        for (int s = 0; s < num_src; s++) begin
          start |= shadow[i][s];
          all_ready &= ready_now[i][s];
        end
        hit[i] = (start & in.cancel) != '0;
        epoch_held[i] = (start & in.cancel & (shadow_t'((1 << NUM_EPOCHS) - 1) << EPOCH_LSB)) != '0;
        epoch_hit[i] = epoch_held[i];
        // a wakeup that the epoch cancel stops marks its consumer too
        for (int s = 0; s < num_src; s++) begin
          for (int b = 0; b < NUM_BUS; b++) begin
            if (in.bus[b].valid && in.bus[b].tag == tag[i][s] &&
                (in.bus[b].shadow & in.cancel & (shadow_t'((1 << NUM_EPOCHS) - 1) << EPOCH_LSB)) != '0) begin
              epoch_hit[i] = 1;
            end
          end
        end
        urgent[i] = has_fix_now(i) || epoch_flag[i];
        // the kill of this cycle does not gate select
        waiting_ready = valid[i] && !issued[i] && all_ready && !hit[i] && !flushed(i, in);
        three_woken[i] = num_src == 3 && valid[i] && !ready[i][0] && !ready[i][1] &&
            !ready[i][2] && wake_bus[0] >= 0 && wake_bus[1] >= 0 && wake_bus[2] >= 0 &&
            wake_bus[0] != wake_bus[1] && wake_bus[1] != wake_bus[2] && wake_bus[0] != wake_bus[2];
        eligible[i] = waiting_ready && port_ok(i, in.open) && (has_fix_now(i) || !closed) &&
            !held(i, in);
        if (waiting_ready && !port_ok(i, in.open)) events.port_blocked++;
        if (waiting_ready && port_ok(i, in.open) && !has_fix_now(i) && closed) begin
          events.closed_blocked++;
        end
        if (waiting_ready && port_ok(i, in.open) && (has_fix_now(i) || !closed) && held(i, in)) begin
          events.hold_blocked++;
        end
        if (part_class inside {CLASS_MDU, CLASS_FP} && waiting_ready && kind[i].is_mul &&
            has_fix_now(i)) begin
          if (in.open.mul_open && !in.open.mul_fix_open) events.mul_fix_blocked++;
        end
        if (part_class == CLASS_AGU && waiting_ready && kind[i].is_load && !held(i, in) &&
            (has_fix_now(i) || !closed)) begin
          if (has_fix_now(i) && in.open.load_open && !port_ok(i, in.open)) events.fix_load_held++;
          if (!has_fix_now(i) && epoch_flag[i] && in.open.load_open && !port_ok(i, in.open)) begin
            events.urgent_load_held++;
          end
        end
        if (eligible[i] && (pick < 0 || goes_first(i, pick))) pick = i;
      end

      expected = '0;
      if (pick >= 0) begin
        expected.valid    = 1'b1;
        expected.idx      = ent_idx_t'(pick);
        expected.src1_tag = tag[pick][0];
        expected.src2_tag = tag[pick][1];
        if (num_src > 2) expected.src3_tag = tag[pick][2];
        expected.dest_tag = dest[pick];
        expected.rob_idx  = rob[pick];
        expected.part     = part[pick];
        expected.br_mask  = mask[pick];
        expected.fix      = has_fix_now(pick);
        for (int s = 0; s < num_src; s++) begin
          expected.shadow |= shadow_now[pick][s];
          expected.src_fix[s] = fix_now[pick][s];
          expected.src_spec[s] = shadow_now[pick][s] != '0;
          expected.src_scrubbed_once[s] = scrubbed_once[pick][s];
        end
        if (part_class == CLASS_ALU && !expected.fix) begin
          expected.shadow |= shadow_t'(in.epoch) << EPOCH_LSB;
        end
        expected.kind = kind[pick];
        expected.thread = thread[pick];
        expected.mul_fix_kept = kind[pick].is_mul && expected.fix;
        for (int i = 0; i < num_entries; i++) begin
          if (eligible[i] && i != pick && urgent[pick] && !urgent[i] && age[i] < age[pick]) begin
            events.urgent_over_older++;
            if (!expected.fix) events.epoch_over_older++;
          end
          if (eligible[i] && i != pick && urgent[i]) events.urgent_contend++;
        end
        if (part_class == CLASS_AGU && kind[pick].is_load) begin
          if (expected.fix && due[pick] && !in.open.load_budget_open) events.due_granted++;
          if (!expected.fix && epoch_flag[pick] && !in.open.load_open) events.urgent_load_taken++;
          if (kept[pick] && !in.open.load_budget_open) begin
            if (expected.fix) events.kept_fix_taken++;
            else events.kept_taken++;
          end
          if (lapsed[pick] && !kept[pick]) events.lapsed_on_budget++;
        end
        if (part_class == CLASS_AGU && !kind[pick].is_load && any_fresh()) begin
          events.store_beside_fresh++;
        end
        if (part_class == CLASS_AGU && kind[pick].is_load && !urgent[pick] && any_fresh()) begin
          events.plain_beside_fresh++;
        end
        for (int i = 0; i < num_entries; i++) begin
          if (eligible[i] && i != pick) events.waits_behind_older++;
          if (eligible[i] && i != pick && thread[i] != thread[pick]) begin
            events.grant_over_other[thread[pick]]++;
          end
        end
        if (one_thread_flush(in)) events.flush_other_grant++;
        if ((mask[pick] & in.kill) != '0) events.killed_grants++;
        if (has_fix(pick) && !expected.fix) events.scrub_plain++;
        if (three_woken[pick]) events.three_wake++;
        for (int s = 0; s < num_src; s++) begin
          if (expected.fix && fix[pick][s] && !fix_now[pick][s]) begin
            events.scrub_partial++;
            break;
          end
        end
        if (pick == held_last) events.hold_granted_next++;
        if (expected.fix) begin
          events.fix_grants++;
          if (closed) events.fix_back_to_back++;
          if (fix_granted[pick]) events.fix_reissue++;
          if (part_class inside {CLASS_MDU, CLASS_FP} && kind[pick].is_mul && !in.open.mul_open)
          begin
            events.mul_fix_taken++;
          end
        end
      end
    endfunction

    // State at the end of the cycle
    function void advance(part_in_t in);
      int writes;
      writes = 0;
      if (in.flush != '0) events.flushes++;
      if (one_thread_flush(in)) events.flushes_one++;
      held_last = in.hold.valid ? int'(in.hold.idx) : -1;
      for (int i = 0; i < num_entries; i++) begin
        bit was_flagged;
        bit granted;
        bit reverted;
        bit released;
        bit in_flight;  // issued at the start of the cycle
        bit [MAX_SRC-1:0] fix_set;
        int slot;
        was_flagged = epoch_flag[i];
        granted  = expected.valid && int'(expected.idx) == i;
        in_flight = valid[i] && issued[i];
        reverted = 0;
        released = 0;
        fix_set  = '0;
        slot     = -1;
        for (int c = 0; c < 2; c++) begin
          if (in.rel[c].valid && int'(in.rel[c].idx) == i) released = 1;
          if (in.revert[c].valid && int'(in.revert[c].idx) == i) begin
            reverted = 1;
            fix_set |= in.revert[c].fix & MAX_SRC'((1 << num_src) - 1);
          end
        end
        for (int k = 0; k < DISPATCH_WIDTH; k++) begin
          if (in.write[k].valid && int'(in.write[k].idx) == i) slot = k;
        end

        due[i] = fix_set != '0;
        if (kept[i] && (flushed(i, in) || slot < 0 && ((mask[i] & in.kill) != '0 || released)))
        begin
          events.kept_dropped++;
        end
        if (fresh[i] && flushed(i, in)) events.fresh_flushed++;
        else if (fresh[i] && slot < 0 && (mask[i] & in.kill) != '0) events.fresh_killed++;
        if (flushed(i, in) || slot >= 0) begin
          fresh[i]      = 0;
          fresh_left[i] = 0;
          lapsed[i]     = 0;
        end
        if (flushed(i, in)) begin
          events.flushed_entries++;
          kept[i]        = 0;
          epoch_flag[i]  = 0;
          valid[i]       = 0;
          issued[i]      = 0;
          own[i]         = '0;
          fix_granted[i] = 0;
          for (int s = 0; s < MAX_SRC; s++) begin
            ready[i][s]  = 0;
            shadow[i][s] = '0;
            fix[i][s]    = 0;
            scrubbed_once[i][s] = 0;
          end
        end else if (slot >= 0) begin
          ent_init_t e;
          e              = in.write[slot].ent;
          thread[i]      = thread_of(e.thread);
          // an op killed or flushed in its write cycle leaves its data and a free entry
          valid[i]       = (e.br_mask & in.kill) == '0 && !in.flush[thread[i]];
          if ((e.br_mask & in.kill) != '0) events.writes_killed++;
          if (in.flush[thread[i]]) events.flush_write_dropped++;
          else if (one_thread_flush(in)) events.flush_write_kept++;
          events.thread_writes[thread[i]]++;
          issued[i]      = 0;
          own[i]         = '0;
          fix_granted[i] = 0;
          epoch_flag[i]  = 0;
          kept[i]        = 0;
          mask[i]        = e.br_mask;
          for (int s = 0; s < MAX_SRC; s++) begin
            src_state_t src;
            src = (s == 0) ? e.src1 : (s == 1) ? e.src2 : e.src3;
            // a two-source partition keeps no third source
            if (s >= num_src) src = '{tag: '0, ready: 1'b1, shadow: '0};
            tag[i][s]    = src.tag;
            ready[i][s]  = src.ready;
            shadow[i][s] = src.ready ? src.shadow : '0;
            fix[i][s]    = 0;
            scrubbed_once[i][s] = 0;
          end
          dest[i]        = e.dest_tag;
          rob[i]         = e.rob_idx;
          part[i]        = e.part;
          kind[i]        = e.kind;
          age[i]         = next_age + slot;
          writes++;
        end else begin
          if (valid[i] && (mask[i] & in.kill) != '0) events.kills++;
          if (valid[i] && (mask[i] & in.kill) != '0 && hit[i]) events.kill_with_cancel++;
          if (valid[i] && (mask[i] & in.clear) != '0) events.clears_used++;
          if (valid[i] && issued[i] && hit[i]) begin
            events.cancel_issued++;
            if (((shadow_t'(own[i]) << EPOCH_LSB) & in.cancel) != '0) events.cancel_own_epoch++;
          end
          for (int s = 0; s < num_src; s++) begin
            if (valid[i] && ready[i][s] && !ready_now[i][s]) events.cancel_ready++;
          end
          if (valid[i] && reverted) events.reverts++;
          if (valid[i] && reverted && held(i, in) && fix_set != '0) events.hold_revert++;
          if (valid[i] && reverted && fix_set == '0 && has_fix(i)) events.fix_kept++;
          if (valid[i] && one_thread_flush(in)) begin
            if ((mask[i] & in.kill) != '0) events.flush_other_kill++;
            if ((mask[i] & in.clear) != '0) events.flush_other_clear++;
            if (hit[i]) events.flush_other_cancel++;
            if (((shadow[i][0] | shadow[i][1] | shadow[i][2]) & in.confirm) != '0) begin
              events.flush_other_confirm++;
            end
            if (woken_any[i]) events.flush_other_wake++;
            if (released) events.flush_other_release++;
            if (reverted) events.flush_other_revert++;
          end

          if (valid[i] && epoch_hit[i] && !was_flagged) events.epoch_flags++;
          epoch_flag[i] = !granted && (was_flagged || epoch_hit[i]);
          // A load that the epoch cancel finds waiting or sends back is fresh for five cycles,
          // and one sent back after its grant keeps that grant's charge as long. A stopped
          // wakeup that names a source of an issued load leaves it issued and not fresh.
          valid[i] = valid[i] && (mask[i] & in.kill) == '0 && !released;
          if (part_class == CLASS_AGU && valid[i] && issued[i] && kind[i].is_load && epoch_hit[i] &&
              !hit[i]) begin
            events.stopped_issued++;
          end
          if (part_class != CLASS_AGU || !valid[i] || granted) begin
            fresh[i]      = 0;
            fresh_left[i] = 0;
            kept[i]       = 0;
            lapsed[i]     = 0;
          end else if (kind[i].is_load && epoch_hit[i] && (!issued[i] || hit[i])) begin
            if (fresh[i]) events.fresh_restart++;
            if (issued[i] && epoch_held[i] && !kept[i]) events.kept_set++;
            events.fresh_set++;
            kept[i]       = kept[i] || (issued[i] && epoch_held[i]);
            fresh[i]      = 1;
            fresh_left[i] = 5;
            lapsed[i]     = 0;
          end else if (fresh[i] && fresh_left[i] == 1) begin
            events.fresh_ended++;
            if (kept[i]) events.kept_lapsed++;
            lapsed[i]     = kept[i];
            fresh[i]      = 0;
            fresh_left[i] = 0;
            kept[i]       = 0;
          end else if (fresh[i]) begin
            fresh_left[i]--;
          end
          if (granted) begin
            issued[i] = 1;
            own[i]    = (part_class == CLASS_ALU && !has_fix_now(i)) ? in.epoch : '0;
            if (has_fix_now(i)) fix_granted[i] = 1;
          end else if (hit[i] || reverted) begin
            issued[i] = 0;
            own[i]    = '0;
          end else begin
            own[i] = own[i] & ~in.confirm[EPOCH_LSB+:NUM_EPOCHS];
          end
          mask[i] = mask[i] & ~in.clear;
          for (int s = 0; s < num_src; s++) begin
            bit fix_old;
            bit taken;
            fix_old = fix[i][s] || fix_set[s];
            taken   = scrubbed(i, s, in);
            if (valid[i] && fix[i][s] && taken) events.scrub_cleared++;
            if (valid[i] && fix[i][s] && taken && tag_is_fp(tag[i][s])) events.fp_scrub_cleared++;
            if (valid[i] && tag[i][s] != '0 && ((in.scrub.valid &&
                in.scrub.tag == other_class(tag[i][s])) || (in.fp_scrub.valid &&
                in.fp_scrub.tag == other_class(tag[i][s])))) begin
              events.class_apart++;
            end
            if (in_flight && taken && !fix_old) events.scrub_in_flight++;
            if (valid[i] && fix_set[s] && scrubbed_once[i][s]) events.scrub_once_revert++;
            if (valid[i] && fix[i][s] && scrubbed_once[i][s] && notice_names(in, i, s)) begin
              events.scrub_once_left++;
            end
            fix[i][s] = valid[i] && fix_old && !taken;
            scrubbed_once[i][s] = valid[i] &&
                (scrubbed_once[i][s] || ((fix_old || in_flight) && taken));
            ready[i][s]  = ready_now[i][s];
            shadow[i][s] = shadow_now[i][s];
          end
        end
      end
      next_age += DISPATCH_WIDTH;
      events.writes += writes;
      if (expected.valid) events.grants++;
      if (free_count() == 0) events.full_cycles++;
      if (kept_count() > events.kept_most) events.kept_most = kept_count();

      // Bus launch: a held corrected grant goes out one cycle late unless this
      // cycle squashes it, otherwise a plain grant goes out at once.
      launch      = '0;
      launch_late = 0;
      if (late.valid) begin
        if (in.flush[late.thread]) begin
          events.late_flushed++;
        end else if ((late.br_mask & in.kill) != '0 || late.kill != '0) begin
          events.late_killed++;
        end else if ((late.shadow & in.cancel) != '0) begin
          events.late_cancelled++;
        end else begin
          events.late_launches++;
          if (one_thread_flush(in)) events.flush_other_late++;
          launch.valid  = 1'b1;
          launch.tag    = late.tag;
          launch.shadow = late.shadow & ~in.confirm;
          launch_late   = 1;
        end
      end else if (part_class == CLASS_ALU && expected.valid && !expected.fix &&
                   expected.dest_tag != '0) begin
        launch.valid  = 1'b1;
        launch.tag    = expected.dest_tag;
        launch.shadow = expected.shadow;
      end

      late = '0;
      if (part_class == CLASS_ALU && expected.valid && expected.fix && expected.dest_tag != '0) begin
        late.valid   = 1'b1;
        late.tag     = expected.dest_tag;
        late.thread  = expected.thread;
        late.br_mask = expected.br_mask & ~in.clear;
        late.kill    = expected.br_mask & in.kill;
        late.shadow  = expected.shadow;
      end
      closed = expected.valid && expected.fix;
    endfunction

    function int free_count();
      int count;
      count = 0;
      for (int i = 0; i < num_entries; i++) count += int'(!valid[i]);
      return count;
    endfunction

    function int thread_count(int t);
      int count;
      count = 0;
      for (int i = 0; i < num_entries; i++) count += int'(valid[i] && int'(thread[i]) == t);
      return count;
    endfunction

    function bit any_fresh();
      for (int i = 0; i < num_entries; i++) if (fresh[i]) return 1;
      return 0;
    endfunction

    function int kept_count();
      int count;
      count = 0;
      for (int i = 0; i < num_entries; i++) count += int'(kept[i]);
      return count;
    endfunction

    function logic [MAX_ENTRIES-1:0] valid_vec();
      logic [MAX_ENTRIES-1:0] vec;
      vec = '0;
      for (int i = 0; i < num_entries; i++) vec[i] = valid[i];
      return vec;
    endfunction

  endclass

endpackage
