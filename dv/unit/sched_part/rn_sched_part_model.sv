package rn_sched_part_tb_pkg;
  import rn_pkg::*;

  // Inputs of one cycle, as the partition sees them
  typedef struct packed {
    logic                            flush;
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
    scrub_done_t                     scrub;
  } part_in_t;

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
    int holds_released;
    int port_blocked;
    int flushes;
    int waits_behind_older;
  } part_events_t;

  class rn_sched_part_model;
    int           num_entries;
    op_class_e    part_class;

    // entry state
    bit           valid       [MAX_ENTRIES];
    bit           issued      [MAX_ENTRIES];
    epoch_t       own         [MAX_ENTRIES];
    br_mask_t     mask        [MAX_ENTRIES];
    preg_t        tag         [MAX_ENTRIES] [2];
    bit           ready       [MAX_ENTRIES] [2];
    bit           hold        [MAX_ENTRIES] [2];
    shadow_t      shadow      [MAX_ENTRIES] [2];
    preg_t        dest        [MAX_ENTRIES];
    rob_idx_t     rob         [MAX_ENTRIES];
    bit           part        [MAX_ENTRIES];
    op_kind_t     kind        [MAX_ENTRIES];
    longint       age         [MAX_ENTRIES];
    longint       next_age;
    bus_t         launch;

    // results of evaluate()
    bit           eligible    [MAX_ENTRIES];
    bit           ready_now   [MAX_ENTRIES] [2];
    shadow_t      shadow_now  [MAX_ENTRIES] [2];
    bit           hit         [MAX_ENTRIES];
    sel_t         expected;

    part_events_t events;

    function new(int num_entries, op_class_e part_class);
      this.num_entries = num_entries;
      this.part_class  = part_class;
      events           = '{default: 0};
      reset();
    endfunction

    function void reset();
      for (int i = 0; i < MAX_ENTRIES; i++) begin
        valid[i]  = 0;
        issued[i] = 0;
        own[i]    = '0;
        for (int s = 0; s < 2; s++) begin
          ready[i][s]  = 0;
          hold[i][s]   = 0;
          shadow[i][s] = '0;
        end
      end
      launch   = '0;
      next_age = 0;
    endfunction

    function bit port_ok(int i, port_open_t open);
      if (part_class == CLASS_MDU && kind[i].is_mul) return open.mul_open;
      if (part_class == CLASS_MDU && kind[i].is_div) return open.div_open;
      if (part_class == CLASS_AGU && kind[i].is_load) return open.load_open;
      return open.any_open;
    endfunction

    // Wakeup, cancel and the oldest eligible entry of this cycle
    function void evaluate(part_in_t in);
      int pick;
      pick = -1;
      for (int i = 0; i < num_entries; i++) begin
        shadow_t start;
        bit      held_now[2];
        for (int s = 0; s < 2; s++) begin
          bit      woken;
          shadow_t bus_shadow;
          bit      src_hit;
          woken      = 0;
          bus_shadow = '0;
          for (int b = 0; b < NUM_BUS; b++) begin
            if (in.bus[b].valid && in.bus[b].tag == tag[i][s]) begin
              if ((in.bus[b].shadow & in.cancel) == '0) begin
                woken      = 1;
                bus_shadow = bus_shadow | in.bus[b].shadow;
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
        end
        // A scrub end releases its holds for this cycle's select already
        for (int s = 0; s < 2; s++) begin
          held_now[s] = hold[i][s] && !(in.scrub.valid && in.scrub.tag == tag[i][s]);
        end
        start = shadow[i][0] | shadow[i][1] | (shadow_t'(own[i]) << EPOCH_LSB);
        hit[i] = (start & in.cancel) != '0;
        eligible[i] = valid[i] && !issued[i] && ready_now[i][0] && ready_now[i][1] &&
            !held_now[0] && !held_now[1] && !hit[i] && (mask[i] & in.kill) == '0 &&
            !in.flush && port_ok(i, in.open);
        if (valid[i] && !issued[i] && ready_now[i][0] && ready_now[i][1] && !held_now[0] &&
            !held_now[1] && !port_ok(
                i, in.open
            )) begin
          events.port_blocked++;
        end
        if (eligible[i] && (pick < 0 || age[i] < age[pick])) pick = i;
      end

      expected = '0;
      if (pick >= 0) begin
        expected.valid    = 1'b1;
        expected.idx      = ent_idx_t'(pick);
        expected.src1_tag = tag[pick][0];
        expected.src2_tag = tag[pick][1];
        expected.dest_tag = dest[pick];
        expected.rob_idx  = rob[pick];
        expected.part     = part[pick];
        expected.br_mask  = mask[pick];
        expected.shadow   = shadow_now[pick][0] | shadow_now[pick][1];
        if (part_class == CLASS_ALU) expected.shadow |= shadow_t'(in.epoch) << EPOCH_LSB;
        expected.kind = kind[pick];
        for (int i = 0; i < num_entries; i++) begin
          if (eligible[i] && i != pick) events.waits_behind_older++;
        end
      end
    endfunction

    // State at the end of the cycle
    function void advance(part_in_t in);
      int writes;
      writes = 0;
      if (in.flush) events.flushes++;
      for (int i = 0; i < num_entries; i++) begin
        bit granted;
        bit reverted;
        bit released;
        bit [1:0] hold_set;
        int slot;
        granted  = expected.valid && int'(expected.idx) == i;
        reverted = 0;
        released = 0;
        hold_set = '0;
        slot     = -1;
        for (int c = 0; c < 2; c++) begin
          if (in.rel[c].valid && int'(in.rel[c].idx) == i) released = 1;
          if (in.revert[c].valid && int'(in.revert[c].idx) == i) begin
            reverted = 1;
            hold_set |= in.revert[c].fix;
          end
        end
        for (int k = 0; k < DISPATCH_WIDTH; k++) begin
          if (in.write[k].valid && int'(in.write[k].idx) == i) slot = k;
        end

        if (in.flush) begin
          valid[i]  = 0;
          issued[i] = 0;
          own[i]    = '0;
          for (int s = 0; s < 2; s++) begin
            ready[i][s]  = 0;
            shadow[i][s] = '0;
            hold[i][s]   = hold[i][s] && !(in.scrub.valid && in.scrub.tag == tag[i][s]);
          end
        end else if (slot >= 0) begin
          ent_init_t e;
          e            = in.write[slot].ent;
          valid[i]     = 1;
          issued[i]    = 0;
          own[i]       = '0;
          mask[i]      = e.br_mask;
          tag[i][0]    = e.src1.tag;
          tag[i][1]    = e.src2.tag;
          ready[i][0]  = e.src1.ready;
          ready[i][1]  = e.src2.ready;
          shadow[i][0] = e.src1.ready ? e.src1.shadow : '0;
          shadow[i][1] = e.src2.ready ? e.src2.shadow : '0;
          hold[i][0]   = 0;
          hold[i][1]   = 0;
          dest[i]      = e.dest_tag;
          rob[i]       = e.rob_idx;
          part[i]      = e.part;
          kind[i]      = e.kind;
          age[i]       = next_age + slot;
          writes++;
        end else begin
          if (valid[i] && (mask[i] & in.kill) != '0) events.kills++;
          if (valid[i] && (mask[i] & in.clear) != '0) events.clears_used++;
          if (valid[i] && issued[i] && hit[i]) begin
            events.cancel_issued++;
            if (((shadow_t'(own[i]) << EPOCH_LSB) & in.cancel) != '0) events.cancel_own_epoch++;
          end
          for (int s = 0; s < 2; s++) begin
            if (valid[i] && ready[i][s] && !ready_now[i][s]) events.cancel_ready++;
          end
          if (valid[i] && reverted) events.reverts++;

          valid[i] = valid[i] && (mask[i] & in.kill) == '0 && !released;
          if (granted) begin
            issued[i] = 1;
            own[i]    = part_class == CLASS_ALU ? in.epoch : '0;
          end else if (hit[i] || reverted) begin
            issued[i] = 0;
            own[i]    = '0;
          end else begin
            own[i] = own[i] & ~in.confirm[EPOCH_LSB+:NUM_EPOCHS];
          end
          mask[i] = mask[i] & ~in.clear;
          for (int s = 0; s < 2; s++) begin
            bit scrub_match;
            scrub_match = in.scrub.valid && in.scrub.tag == tag[i][s];
            if (valid[i] && hold[i][s] && scrub_match) events.holds_released++;
            hold[i][s]   = (hold[i][s] || hold_set[s]) && !scrub_match;
            ready[i][s]  = ready_now[i][s];
            shadow[i][s] = shadow_now[i][s];
          end
        end
      end
      next_age += DISPATCH_WIDTH;
      events.writes += writes;
      if (expected.valid) events.grants++;
      if (free_count() == 0) events.full_cycles++;

      if (part_class == CLASS_ALU && expected.valid && expected.dest_tag != '0) begin
        launch.valid  = 1'b1;
        launch.tag    = expected.dest_tag;
        launch.shadow = expected.shadow;
      end else begin
        launch = '0;
      end
    endfunction

    function int free_count();
      int count;
      count = 0;
      for (int i = 0; i < num_entries; i++) count += int'(!valid[i]);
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
