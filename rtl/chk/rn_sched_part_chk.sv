// Bound checker of the scheduler partition.
module rn_sched_part_chk
  import rn_pkg::*;
#(
    parameter int        PART_ID     = 0,
    parameter op_class_e PART_CLASS  = CLASS_ALU,
    parameter int        NUM_ENTRIES = 24,
    parameter int        NUM_SRC     = 2
) (
    input logic clk,
    input logic rst_n,

    input thread_vec_t                        rob_all_flush,
    input br_mask_t                           rcv_all_kill_mask,
    input br_mask_t                           rcv_all_clear_mask,
    input shadow_t                            rpl_all_cancel,
    input shadow_t                            rpl_all_confirm,
    input epoch_t                             rpl_prt_epoch,
    input bus_t          [       NUM_BUS-1:0] wkup_bus,
    input ent_write_t    [DISPATCH_WIDTH-1:0] dsp_prt_write,
    input port_open_t                         port_prt_open,
    input ent_release_t  [               1:0] port_prt_release,
    input ent_revert_t   [               1:0] port_prt_revert,
    input ent_hold_t                          port_prt_hold,
    input scrub_notice_t                      prf_prt_scrub_notice,
    input scrub_notice_t                      prf_prt_fp_scrub_notice,

    input sel_t                         prt_port_sel,
    input bus_t                         prt_bus_launch,
    input logic       [MAX_ENTRIES-1:0] prt_dsp_valid_vec,
    input logic       [    ENT_IDX_W:0] prt_dsp_free_count,
    input ent_count_t                   prt_rpl_kept_count,
    input logic                         prt_rpl_fresh,

    // start-of-cycle entry state
    input logic     [NUM_ENTRIES-1:0]              ent_valid_q,
    input logic     [NUM_ENTRIES-1:0]              ent_issued_q,
    input epoch_t   [NUM_ENTRIES-1:0]              ent_own_epoch_q,
    input logic     [NUM_ENTRIES-1:0]              ent_epoch_hit_q,
    input logic     [NUM_ENTRIES-1:0]              ent_kept_q,
    input br_mask_t [NUM_ENTRIES-1:0]              ent_br_mask_q,
    input preg_t    [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_tag_q,
    input logic     [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_ready_q,
    input shadow_t  [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_shadow_q,
    input logic     [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_fix_q,
    input logic     [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_scrubbed_once_q
);

  localparam bit IS_ALU = (PART_CLASS == CLASS_ALU);
  localparam bit HAS_SLOTS = (PART_CLASS == CLASS_MDU) || (PART_CLASS == CLASS_FP);
  localparam bit IS_AGU = (PART_CLASS == CLASS_AGU);
  localparam shadow_t EPOCH_MASK = shadow_t'({NUM_EPOCHS{1'b1}}) << EPOCH_LSB;

  // KIND, THREAD AND AGE, TRACKED FROM THE WRITES
  // Age is a dispatch sequence number here, independent of the age matrix.
  op_kind_t        [NUM_ENTRIES-1:0] kind_q;
  thread_t         [NUM_ENTRIES-1:0] thread_q;
  longint unsigned                   age_seq_q     [NUM_ENTRIES];
  longint unsigned                   write_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q        <= '0;
      thread_q      <= '0;
      write_count_q <= 0;
      for (int i = 0; i < NUM_ENTRIES; i++) age_seq_q[i] <= 0;
    end else begin
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (dsp_prt_write[k].valid && int'(dsp_prt_write[k].idx) < NUM_ENTRIES) begin
          kind_q[dsp_prt_write[k].idx]    <= dsp_prt_write[k].ent.kind;
          thread_q[dsp_prt_write[k].idx]  <= thread_of(dsp_prt_write[k].ent.thread);
          age_seq_q[dsp_prt_write[k].idx] <= write_count_q + longint'(unsigned'(k));
        end
      end
      write_count_q <= write_count_q + longint'(unsigned'(DISPATCH_WIDTH));
    end
  end

  function automatic logic older(int a, int b);  // entry a is older than entry b
    return age_seq_q[a] < age_seq_q[b];
  endfunction

  // PER-ENTRY EVENTS OF THIS CYCLE
  logic [NUM_ENTRIES-1:0]              written;
  logic [NUM_ENTRIES-1:0]              write_killed;  // written and killed in the same cycle
  logic [NUM_ENTRIES-1:0]              write_flushed;  // written in a flush of its thread
  logic [NUM_ENTRIES-1:0]              flushed;  // its thread flushed this cycle
  logic [NUM_ENTRIES-1:0]              released;
  logic [NUM_ENTRIES-1:0]              double_release;
  logic [NUM_ENTRIES-1:0]              reverted;
  logic [NUM_ENTRIES-1:0][NUM_SRC-1:0] revert_fix;
  logic [NUM_ENTRIES-1:0][NUM_SRC-1:0] scrubbed;  // source register written by the scrub
  logic [NUM_ENTRIES-1:0]              held;
  logic [NUM_ENTRIES-1:0]              killed;
  logic [NUM_ENTRIES-1:0]              cancel_hit;
  logic [NUM_ENTRIES-1:0]              epoch_hit;  // the cancel names a read epoch it holds
  logic [NUM_ENTRIES-1:0]              epoch_held;  // the same, by the shadow alone
  logic [NUM_ENTRIES-1:0]              grant;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      written[i]       = 1'b0;
      write_killed[i]  = 1'b0;
      write_flushed[i] = 1'b0;
      flushed[i]       = thread_flushed(rob_all_flush, thread_q[i]);
      released[i]      = 1'b0;
      reverted[i]      = 1'b0;
      revert_fix[i]    = '0;
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (dsp_prt_write[k].valid && int'(dsp_prt_write[k].idx) == i) begin
          written[i]       = 1'b1;
          write_killed[i]  = br_killed(dsp_prt_write[k].ent.br_mask, rcv_all_kill_mask);
          write_flushed[i] = thread_flushed(rob_all_flush, dsp_prt_write[k].ent.thread);
        end
      end
      for (int c = 0; c < 2; c++) begin
        if (port_prt_release[c].valid && int'(port_prt_release[c].idx) == i) released[i] = 1'b1;
        if (port_prt_revert[c].valid && int'(port_prt_revert[c].idx) == i) begin
          reverted[i]   = 1'b1;
          revert_fix[i] = revert_fix[i] | port_prt_revert[c].fix[NUM_SRC-1:0];
        end
      end
      for (int s = 0; s < NUM_SRC; s++) begin
        scrubbed[i][s] = (prf_prt_scrub_notice.valid && prf_prt_scrub_notice.tag == src_tag_q[i][s])
            || (prf_prt_fp_scrub_notice.valid && prf_prt_fp_scrub_notice.tag == src_tag_q[i][s]);
      end
      double_release[i] = port_prt_release[0].valid && port_prt_release[1].valid &&
          int'(port_prt_release[0].idx) == i && int'(port_prt_release[1].idx) == i;
      killed[i] = br_killed(ent_br_mask_q[i], rcv_all_kill_mask);
      begin
        shadow_t held_shadow;
        held_shadow = shadow_t'(ent_own_epoch_q[i]) << EPOCH_LSB;
        for (int s = 0; s < NUM_SRC; s++) held_shadow |= src_shadow_q[i][s];
        cancel_hit[i] = shadow_hit(held_shadow, rpl_all_cancel);
        epoch_held[i] = shadow_hit(held_shadow & EPOCH_MASK, rpl_all_cancel);
        epoch_hit[i]  = epoch_held[i];
        for (int s = 0; s < NUM_SRC; s++) begin
          for (int b = 0; b < NUM_BUS; b++) begin
            if (wkup_bus[b].valid && shadow_hit(
                    wkup_bus[b].shadow & EPOCH_MASK, rpl_all_cancel
                ) && wkup_bus[b].tag == src_tag_q[i][s]) begin
              epoch_hit[i] = 1'b1;
            end
          end
        end
      end
      grant[i] = prt_port_sel.valid && int'(prt_port_sel.idx) == i;
      held[i]  = port_prt_hold.valid && int'(port_prt_hold.idx) == i;
    end
  end

  // FIX BITS AND GRANTS, TRACKED FROM THE PORTS
  // A fix bit lives from its revert until the scrub writes its register or the entry is
  // freed or written. A scrub write in the revert cycle wins, and the pick of the scrub's
  // write cycle already takes the source as plain. Each source meets one notice per write
  // that takes its fix bit or finds its grant outstanding, and later notices leave it. A
  // grant is outstanding until a revert or a cancel hit sends the entry back to waiting.
  logic [NUM_ENTRIES-1:0][NUM_SRC-1:0] fix_q;
  logic [NUM_ENTRIES-1:0][NUM_SRC-1:0] fix_now;  // as this cycle's pick sees them
  logic [NUM_ENTRIES-1:0][NUM_SRC-1:0] once_q;  // a notice has acted on the source
  logic [NUM_ENTRIES-1:0][NUM_SRC-1:0] notice_takes;  // this cycle's notice applies to the source
  logic [NUM_ENTRIES-1:0]              outstanding_q;
  logic [NUM_ENTRIES-1:0]              released_q;
  logic                                closed_q;  // the last grant took the corrected path
  logic [NUM_ENTRIES-1:0]              epoch_flag_q;  // epoch cancel since the last grant
  logic [NUM_ENTRIES-1:0]              due_q;  // reverted with fix bits in the last cycle
  logic [NUM_ENTRIES-1:0]              fresh_q;  // load returned by a read-epoch cancel
  logic [NUM_ENTRIES-1:0][        2:0] fresh_left_q;  // cycles of the window still to come
  logic [NUM_ENTRIES-1:0]              kept_q;  // returned after its grant, still charged
  logic [NUM_ENTRIES-1:0]              urgent;
  logic [NUM_ENTRIES-1:0]              returned;  // load the epoch cancel leaves waiting
  logic [NUM_ENTRIES-1:0]              stopped_issued;  // issued load that a stopped wakeup names

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      notice_takes[i] = scrubbed[i] & ~once_q[i];
      fix_now[i] = fix_q[i] & ~notice_takes[i];
      urgent[i] = (|fix_now[i]) || epoch_flag_q[i];

      // An issued load becomes fresh only when the cancel itself sends it back
      returned[i] = IS_AGU && kind_q[i].is_load && epoch_hit[i] &&
          (!outstanding_q[i] || cancel_hit[i]);
      stopped_issued[i] = IS_AGU && ent_valid_q[i] && kind_q[i].is_load && epoch_hit[i] &&
          outstanding_q[i] && !cancel_hit[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_q         <= '0;
      once_q        <= '0;
      outstanding_q <= '0;
      released_q    <= '0;
      closed_q      <= 1'b0;
      epoch_flag_q  <= '0;
      due_q         <= '0;
      fresh_q       <= '0;
      fresh_left_q  <= '0;
      kept_q        <= '0;
    end else begin
      closed_q <= prt_port_sel.valid && prt_port_sel.fix;
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        due_q[i] <= |revert_fix[i];
        if (written[i] || grant[i]) epoch_flag_q[i] <= 1'b0;
        else if (epoch_hit[i]) epoch_flag_q[i] <= 1'b1;
        if (written[i] || (ent_valid_q[i] && (flushed[i] || killed[i] || released[i]))) begin
          fix_q[i]         <= '0;
          once_q[i]        <= '0;
          outstanding_q[i] <= 1'b0;
        end else begin
          fix_q[i] <= (fix_q[i] | revert_fix[i]) & ~notice_takes[i];
          once_q[i] <= once_q[i] |
              ((fix_q[i] | revert_fix[i] | {NUM_SRC{outstanding_q[i]}}) & notice_takes[i]);
          if (grant[i]) outstanding_q[i] <= 1'b1;
          else if (reverted[i] || cancel_hit[i]) outstanding_q[i] <= 1'b0;
        end
        if (written[i]) released_q[i] <= 1'b0;
        else if (released[i]) released_q[i] <= 1'b1;

        // A load that the read-epoch cancel finds waiting or sends back is fresh for the next
        // five cycles, and a new hit starts them again. One sent back after its grant keeps
        // that charge as long.
        if (!IS_AGU || written[i] || grant[i] || !ent_valid_q[i] || flushed[i] || killed[i] ||
            released[i]) begin
          fresh_q[i]      <= 1'b0;
          fresh_left_q[i] <= '0;
          kept_q[i]       <= 1'b0;
        end else if (returned[i]) begin
          fresh_q[i]      <= 1'b1;
          fresh_left_q[i] <= 3'd5;
          kept_q[i]       <= kept_q[i] || (outstanding_q[i] && epoch_held[i]);
        end else if (fresh_left_q[i] <= 3'd1) begin
          fresh_q[i]      <= 1'b0;
          fresh_left_q[i] <= '0;
          kept_q[i]       <= 1'b0;
        end else begin
          fresh_left_q[i] <= fresh_left_q[i] - 3'd1;
        end
      end
    end
  end

  // ELIGIBILITY AND SELECT SHADOW, RECOMPUTED
  // The kill of the cycle is not part of eligibility. A held entry is not eligible. A
  // load with fix bits passes the budget in the cycle after the revert that set them, and
  // a load with a kept charge passes it while the charge lasts.
  logic [NUM_ENTRIES-1:0] eligible;
  shadow_t [NUM_ENTRIES-1:0] entry_shadow;  // after this cycle's wakeup, cancel and confirm
  logic [NUM_ENTRIES-1:0][NUM_SRC-1:0] source_ready;
  shadow_t [NUM_ENTRIES-1:0][NUM_SRC-1:0] source_shadow;
  int older_eligible_count[NUM_ENTRIES];  // of its own urgency

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      logic ready_now [NUM_SRC];
      logic port_open;
      logic has_fix;
      logic all_ready;
      entry_shadow[i] = '0;
      for (int s = 0; s < NUM_SRC; s++) begin
        logic    woken;
        shadow_t woken_shadow;
        logic    source_hit;
        woken        = 1'b0;
        woken_shadow = '0;
        for (int b = 0; b < NUM_BUS; b++) begin
          if (wkup_bus[b].valid && !shadow_hit(
                  wkup_bus[b].shadow, rpl_all_cancel
              ) && wkup_bus[b].tag == src_tag_q[i][s]) begin
            woken        = 1'b1;
            woken_shadow = woken_shadow | wkup_bus[b].shadow;
          end
        end
        source_hit = shadow_hit(src_shadow_q[i][s], rpl_all_cancel);
        ready_now[s] = woken || (src_ready_q[i][s] && !source_hit);
        source_ready[i][s] = ready_now[s];
        if (woken) source_shadow[i][s] = shadow_confirmed(woken_shadow, rpl_all_confirm);
        else if (!source_hit)
          source_shadow[i][s] = shadow_confirmed(src_shadow_q[i][s], rpl_all_confirm);
        else source_shadow[i][s] = '0;
        entry_shadow[i] |= source_shadow[i][s];
      end
      has_fix = |fix_now[i];
      if (HAS_SLOTS && kind_q[i].is_mul) begin
        port_open = has_fix ? port_prt_open.mul_fix_open : port_prt_open.mul_open;
      end else if (HAS_SLOTS && kind_q[i].is_div) begin
        port_open = port_prt_open.div_open;
      end else if (PART_CLASS == CLASS_AGU && kind_q[i].is_load && has_fix) begin
        port_open = (port_prt_open.load_budget_open || due_q[i] || kept_q[i]) &&
            port_prt_open.load_fix_pass;
      end else if (PART_CLASS == CLASS_AGU && kind_q[i].is_load && urgent[i]) begin
        port_open = (port_prt_open.load_budget_open || kept_q[i]) && port_prt_open.load_urgent_pass;
      end else if (PART_CLASS == CLASS_AGU && kind_q[i].is_load) begin
        port_open = port_prt_open.load_open;
      end else begin
        port_open = port_prt_open.any_open;
      end
      all_ready = 1'b1;
      for (int s = 0; s < NUM_SRC; s++) all_ready &= ready_now[s];
      eligible[i] = ent_valid_q[i] && !outstanding_q[i] && all_ready &&
          (has_fix || !closed_q) && !cancel_hit[i] && !flushed[i] && port_open && !held[i];
    end
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      older_eligible_count[i] = 0;
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        if (j != i && ent_valid_q[j] && eligible[j] && older(j, i) && urgent[j] == urgent[i]) begin
          older_eligible_count[i]++;
        end
      end
    end
  end

  // OCCUPANCY
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(prt_dsp_free_count) + $countones(
      prt_dsp_valid_vec
  ) == NUM_ENTRIES)
  else
    $error(
        "partition %0d: free count %0d with %0d valid entries",
        PART_ID,
        prt_dsp_free_count,
        $countones(
            prt_dsp_valid_vec
        )
    );

  a_valid_vec :
  assert property (@(posedge clk) disable iff (!rst_n)
      prt_dsp_valid_vec == MAX_ENTRIES'(ent_valid_q))
  else $error("partition %0d: valid vector differs from the entries", PART_ID);

  // DISPATCH WRITES
  for (genvar k = 0; k < DISPATCH_WIDTH; k++) begin : g_write
    a_write_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        dsp_prt_write[k].valid |->
        int'(dsp_prt_write[k].idx) < NUM_ENTRIES && !ent_valid_q[dsp_prt_write[k].idx])
    else $error("partition %0d: slot %0d writes valid entry %0d", PART_ID, k, dsp_prt_write[k].idx);

    for (genvar m = k + 1; m < DISPATCH_WIDTH; m++) begin : g_pair
      a_write_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
          dsp_prt_write[k].valid && dsp_prt_write[m].valid |->
          dsp_prt_write[k].idx != dsp_prt_write[m].idx)
      else $error("partition %0d: slots %0d and %0d write one entry", PART_ID, k, m);
    end
  end

  // SELECT
  a_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      prt_port_sel.valid |-> int'(prt_port_sel.idx) < NUM_ENTRIES && eligible[prt_port_sel.idx])
  else $error("partition %0d: grant of entry %0d that is not eligible", PART_ID, prt_port_sel.idx);

  a_grant_not_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      prt_port_sel.valid |-> !ent_issued_q[prt_port_sel.idx])
  else $error("partition %0d: issued entry %0d selected again", PART_ID, prt_port_sel.idx);

  a_grant_when_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) (|eligible) |-> prt_port_sel.valid)
  else $error("partition %0d: eligible entries but no grant", PART_ID);

  a_urgent_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      prt_port_sel.valid && (|(eligible & urgent)) |-> urgent[prt_port_sel.idx])
  else
    $error(
        "partition %0d: plain entry %0d granted beside an urgent one", PART_ID, prt_port_sel.idx
    );

  a_grant_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      prt_port_sel.valid |-> older_eligible_count[prt_port_sel.idx] == 0)
  else
    $error(
        "partition %0d: entry %0d granted over an older eligible entry of its urgency",
        PART_ID,
        prt_port_sel.idx
    );

  // An urgent grant passes an older eligible plain entry, by the epoch flag alone too
  logic [NUM_ENTRIES-1:0] older_plain_eligible;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      older_plain_eligible[i] = 1'b0;
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        if (j != i && ent_valid_q[j] && eligible[j] && !urgent[j] && older(j, i)) begin
          older_plain_eligible[i] = 1'b1;
        end
      end
    end
  end

  c_urgent_over_older :
  cover property (@(posedge clk) disable iff (!rst_n)
      prt_port_sel.valid && urgent[prt_port_sel.idx] && older_plain_eligible[prt_port_sel.idx]);

  c_epoch_urgent_over_older :
  cover property (@(posedge clk) disable iff (!rst_n)
      prt_port_sel.valid && !prt_port_sel.fix && urgent[prt_port_sel.idx] &&
      older_plain_eligible[prt_port_sel.idx]);

  // A valid entry holds the epoch flag of the model
  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_epoch_flag
    a_epoch_flag_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        ent_valid_q[i] |-> ent_epoch_hit_q[i] == epoch_flag_q[i])
    else $error("partition %0d: entry %0d holds epoch flag %b", PART_ID, i, ent_epoch_hit_q[i]);
  end

  // RETURNED LOADS
  // The tracker subtracts the kept count from the load budget and the replay unit gives the
  // lower threshold to a port with a fresh load, so a window that never ends would close the
  // budget or the port for good.
  logic [NUM_ENTRIES-1:0] restarts;  // returned and staying

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      restarts[i] = ent_valid_q[i] && returned[i] && !written[i] && !grant[i] && !flushed[i] &&
          !killed[i] && !released[i];
    end
  end

  a_fresh_output :
  assert property (@(posedge clk) disable iff (!rst_n) prt_rpl_fresh == (|fresh_q))
  else $error("partition %0d: fresh output %b, expected %b", PART_ID, prt_rpl_fresh, |fresh_q);

  a_kept_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(prt_rpl_kept_count) == $countones(
      kept_q
  ))
  else
    $error(
        "partition %0d: kept count %0d, expected %0d",
        PART_ID,
        prt_rpl_kept_count,
        $countones(
            kept_q
        )
    );

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_kept
    a_kept_state :
    assert property (@(posedge clk) disable iff (!rst_n) ent_kept_q[i] == kept_q[i])
    else
      $error(
          "partition %0d: entry %0d holds kept charge %b, expected %b",
          PART_ID,
          i,
          ent_kept_q[i],
          kept_q[i]
      );
  end

  if (IS_AGU) begin : g_returned_agu
    // The window state sits in a generate block of the partition, reached by name
    logic [NUM_ENTRIES-1:0]      design_fresh;
    logic [NUM_ENTRIES-1:0][2:0] design_age;
    logic [NUM_ENTRIES-1:0][4:0] restart_history_q;  // returned in each of the last five cycles
    logic [NUM_ENTRIES-1:0][4:0] fresh_history_q;

    assign design_fresh = g_returned.ent_fresh_q;
    assign design_age   = g_returned.ent_fresh_age_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        restart_history_q <= '0;
        fresh_history_q   <= '0;
      end else begin
        for (int i = 0; i < NUM_ENTRIES; i++) begin
          restart_history_q[i] <= {restart_history_q[i][3:0], restarts[i]};
          fresh_history_q[i]   <= {fresh_history_q[i][3:0], design_fresh[i]};
        end
      end
    end

    for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_entry
      a_fresh_state :
      assert property (@(posedge clk) disable iff (!rst_n)
          design_fresh[i] == fresh_q[i] &&
          design_age[i] == (fresh_q[i] ? 3'd5 - fresh_left_q[i] : 3'd0))
      else
        $error(
            "partition %0d: entry %0d fresh %b age %0d, expected %b with %0d cycles left",
            PART_ID,
            i,
            design_fresh[i],
            design_age[i],
            fresh_q[i],
            fresh_left_q[i]
        );

      // Six fresh cycles in a row need a new hit in one of the first five
      a_fresh_window :
      assert property (@(posedge clk) disable iff (!rst_n)
          design_fresh[i] && (&fresh_history_q[i]) |-> |restart_history_q[i])
      else $error("partition %0d: entry %0d fresh for more than five cycles", PART_ID, i);

      a_fresh_waiting_load :
      assert property (@(posedge clk) disable iff (!rst_n)
          design_fresh[i] |->
          ent_valid_q[i] && !ent_issued_q[i] && kind_q[i].is_load && ent_epoch_hit_q[i])
      else $error("partition %0d: entry %0d is fresh and no waiting flagged load", PART_ID, i);

      a_kept_waiting_load :
      assert property (@(posedge clk) disable iff (!rst_n)
          ent_kept_q[i] |->
          ent_valid_q[i] && !ent_issued_q[i] && kind_q[i].is_load && ent_epoch_hit_q[i])
      else
        $error(
            "partition %0d: entry %0d keeps a charge and is no waiting flagged load", PART_ID, i
        );

      a_kept_fresh :
      assert property (@(posedge clk) disable iff (!rst_n) ent_kept_q[i] |-> design_fresh[i])
      else $error("partition %0d: entry %0d keeps a charge outside its window", PART_ID, i);

      // The load stays issued, so it must not start a window or keep a charge
      a_stopped_issued_stays :
      assert property (@(posedge clk) disable iff (!rst_n)
          stopped_issued[i] && !fresh_q[i] |=> !design_fresh[i] && !ent_kept_q[i])
      else
        $error("partition %0d: issued load %0d made fresh by a stopped wakeup alone", PART_ID, i);

      c_stopped_issued :
      cover property (@(posedge clk) disable iff (!rst_n) stopped_issued[i]);

      c_fresh_restart :
      cover property (@(posedge clk) disable iff (!rst_n) fresh_q[i] && restarts[i]);

      c_fresh_ends_waiting :
      cover property (@(posedge clk) disable iff (!rst_n)
          fresh_q[i] && fresh_left_q[i] == 3'd1 && !restarts[i] && ent_valid_q[i] && !grant[i] &&
          !killed[i] && !flushed[i] && !released[i]);

      c_kept_ends_waiting :
      cover property (@(posedge clk) disable iff (!rst_n)
          kept_q[i] && fresh_left_q[i] == 3'd1 && !restarts[i] && ent_valid_q[i] && !grant[i] &&
          !killed[i] && !flushed[i] && !released[i]);

      c_kept_grant_last :
      cover property (@(posedge clk) disable iff (!rst_n)
          grant[i] && kept_q[i] && fresh_left_q[i] == 3'd1 && !port_prt_open.load_budget_open);
    end

    c_kept_set :
    cover property (@(posedge clk) disable iff (!rst_n) |kept_q);

    c_kept_grant_budget_closed :
    cover property (@(posedge clk) disable iff (!rst_n)
        prt_port_sel.valid && kept_q[prt_port_sel.idx] && !port_prt_open.load_budget_open);

    c_plain_load_beside_fresh :
    cover property (@(posedge clk) disable iff (!rst_n)
        (|fresh_q) && prt_port_sel.valid && kind_q[prt_port_sel.idx].is_load &&
        !urgent[prt_port_sel.idx]);

    c_store_beside_fresh :
    cover property (@(posedge clk) disable iff (!rst_n)
        (|fresh_q) && prt_port_sel.valid && !kind_q[prt_port_sel.idx].is_load);
  end else begin : g_no_returned
    a_no_returned :
    assert property (@(posedge clk) disable iff (!rst_n)
        ent_kept_q == '0 && prt_rpl_kept_count == '0 && !prt_rpl_fresh)
    else $error("partition %0d: returned load state outside an AGU partition", PART_ID);
  end

  // GRANT FLAGS
  // A grant never belongs to a flushed thread and its select shadow never meets the
  // cancel, so the ports test neither after the grant. The read epoch that a plain ALU
  // grant adds is the current one, which the tracker never cancels, because it cancels
  // an epoch three cycles after its select cycle.
  a_cancel_not_read_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) !shadow_hit(
      shadow_t'(rpl_prt_epoch) << EPOCH_LSB, rpl_all_cancel
  ))
  else $error("partition %0d: cancel names the current read epoch", PART_ID);

  a_grant_thread_live :
  assert property (@(posedge clk) disable iff (!rst_n) prt_port_sel.valid |-> !thread_flushed(
      rob_all_flush, prt_port_sel.thread
  ))
  else $error("partition %0d: grant of entry %0d of a flushed thread", PART_ID, prt_port_sel.idx);

  a_grant_shadow_live :
  assert property (@(posedge clk) disable iff (!rst_n) prt_port_sel.valid |-> !shadow_hit(
      prt_port_sel.shadow, rpl_all_cancel
  ))
  else $error("partition %0d: grant of entry %0d under a cancel", PART_ID, prt_port_sel.idx);

  a_grant_scrubbed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      prt_port_sel.valid |-> prt_port_sel.src_scrubbed_once == MAX_SRC'(once_q[prt_port_sel.idx]))
  else
    $error(
        "partition %0d: grant of entry %0d marks spent notices %b",
        PART_ID,
        prt_port_sel.idx,
        prt_port_sel.src_scrubbed_once
    );

  logic [MAX_SRC-1:0] spec_expected;

  always_comb begin
    spec_expected = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      spec_expected[s] = source_shadow[prt_port_sel.idx][s] != '0;
    end
  end

  // A two-source partition grants a third source that is unused and plain, and its
  // port reverts with no fix bit for it
  if (NUM_SRC > 2) begin : g_third
    a_grant_src3_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
        prt_port_sel.valid |-> prt_port_sel.src3_tag == src_tag_q[prt_port_sel.idx][NUM_SRC-1])
    else
      $error(
          "partition %0d: grant of entry %0d has a wrong third source", PART_ID, prt_port_sel.idx
      );
  end else begin : g_no_third
    a_grant_no_src3 :
    assert property (@(posedge clk) disable iff (!rst_n)
        prt_port_sel.valid |-> prt_port_sel.src3_tag == '0 && !prt_port_sel.src_fix[MAX_SRC-1] &&
        !prt_port_sel.src_spec[MAX_SRC-1] && !prt_port_sel.src_scrubbed_once[MAX_SRC-1])
    else
      $error(
          "partition %0d: two-source grant of entry %0d names a third source",
          PART_ID,
          prt_port_sel.idx
      );

    for (genvar c = 0; c < 2; c++) begin : g_revert
      a_revert_no_src3_fix :
      assert property (@(posedge clk) disable iff (!rst_n)
          port_prt_revert[c].valid |-> port_prt_revert[c].fix[MAX_SRC-1:NUM_SRC] == '0)
      else $error("partition %0d: revert sets a fix bit of a third source", PART_ID);
    end
  end

  a_grant_src_spec :
  assert property (@(posedge clk) disable iff (!rst_n)
      prt_port_sel.valid |-> prt_port_sel.src_spec == spec_expected)
  else
    $error(
        "partition %0d: grant of entry %0d marks sources %b speculative",
        PART_ID,
        prt_port_sel.idx,
        prt_port_sel.src_spec
    );

  a_grant_mul_fix_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      prt_port_sel.valid |->
      prt_port_sel.mul_fix_kept == (prt_port_sel.kind.is_mul && prt_port_sel.fix))
  else $error("partition %0d: corrected multiply flag of entry %0d", PART_ID, prt_port_sel.idx);

  // Age alone orders the threads, so a grant may pass a younger entry of the
  // other thread and never an older one.
  logic [NUM_ENTRIES-1:0] younger_other_eligible;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      younger_other_eligible[i] = 1'b0;
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        if (j != i && ent_valid_q[j] && eligible[j] && thread_q[j] != thread_q[i] && older(
                i, j
            )) begin
          younger_other_eligible[i] = 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread_grant
    c_grant_over_other_thread :
    cover property (@(posedge clk) disable iff (!rst_n)
        prt_port_sel.valid && int'(thread_q[prt_port_sel.idx]) == t &&
        younger_other_eligible[prt_port_sel.idx]);
  end

  // CORRECTED PATH
  a_fix_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      prt_port_sel.valid |-> prt_port_sel.fix == (|fix_now[prt_port_sel.idx]))
  else
    $error(
        "partition %0d: grant of entry %0d has fix %b, fix bits %b",
        PART_ID,
        prt_port_sel.idx,
        prt_port_sel.fix,
        fix_now[prt_port_sel.idx]
    );

  a_src_fix :
  assert property (@(posedge clk) disable iff (!rst_n)
      prt_port_sel.valid |-> prt_port_sel.src_fix == MAX_SRC'(fix_now[prt_port_sel.idx]))
  else
    $error(
        "partition %0d: grant of entry %0d has source fix %b, fix bits %b",
        PART_ID,
        prt_port_sel.idx,
        prt_port_sel.src_fix,
        fix_now[prt_port_sel.idx]
    );

  // HOLD
  // The port holds an entry in the cycle it writes the fix bits of a squashed check,
  // which is a valid entry that the cancel has already sent back to waiting.
  a_hold_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_prt_hold.valid |->
      int'(port_prt_hold.idx) < NUM_ENTRIES && ent_valid_q[port_prt_hold.idx] &&
      !ent_issued_q[port_prt_hold.idx])
  else
    $error("partition %0d: hold of entry %0d, which is free or issued", PART_ID, port_prt_hold.idx);

  a_hold_not_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_prt_hold.valid |-> !(prt_port_sel.valid && prt_port_sel.idx == port_prt_hold.idx))
  else $error("partition %0d: held entry %0d granted", PART_ID, port_prt_hold.idx);

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_hold
    c_held_eligible :
    cover property (@(posedge clk) disable iff (!rst_n)
        held[i] && ent_valid_q[i] && !outstanding_q[i] && (&source_ready[i]) && !cancel_hit[i]);
  end

  // A valid entry holds the fix bits of the model, so a scrub notice clears exactly the
  // bits of the sources that name its register.
  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_fix_state
    a_fix_state :
    assert property (@(posedge clk) disable iff (!rst_n) ent_valid_q[i] |-> src_fix_q[i] == fix_q[i])
    else
      $error(
          "partition %0d: entry %0d holds fix bits %b, expected %b",
          PART_ID,
          i,
          src_fix_q[i],
          fix_q[i]
      );
  end

  // A scrub makes a source plain at most once per micro-op. A flip found again after it
  // keeps its fix bit, so the entry completes on the corrected path.
  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_scrub_once
    a_scrubbed_once_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        ent_valid_q[i] |-> src_scrubbed_once_q[i] == once_q[i])
    else
      $error(
          "partition %0d: entry %0d holds scrubbed-once bits %b, expected %b",
          PART_ID,
          i,
          src_scrubbed_once_q[i],
          once_q[i]
      );

    for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
      a_scrubbed_once_keeps_fix :
      assert property (@(posedge clk) disable iff (!rst_n)
          ent_valid_q[i] && src_scrubbed_once_q[i][s] && src_fix_q[i][s] |=>
          !ent_valid_q[i] || src_fix_q[i][s])
      else $error("partition %0d: entry %0d source %0d lost a fix bit twice", PART_ID, i, s);

      c_scrubbed_revert_fix :
      cover property (@(posedge clk) disable iff (!rst_n)
          ent_valid_q[i] && reverted[i] && revert_fix[i][s] && once_q[i][s]);

      c_scrubbed_notice_left :
      cover property (@(posedge clk) disable iff (!rst_n)
          ent_valid_q[i] && fix_q[i][s] && scrubbed[i][s] && once_q[i][s]);
    end
  end

  a_closed_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      prt_port_sel.valid && prt_port_sel.fix |=> !prt_port_sel.valid || prt_port_sel.fix)
  else $error("partition %0d: plain grant in the cycle after a corrected grant", PART_ID);

  // EXACTLY ONCE
  // An entry is granted again only after a revert or a cancel hit, released once
  // per dispatch write, and leaves only by release, kill or flush.
  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_once
    a_grant_once :
    assert property (@(posedge clk) disable iff (!rst_n) grant[i] |-> !outstanding_q[i])
    else $error("partition %0d: entry %0d granted again without a revert or cancel", PART_ID, i);

    a_release_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
        released[i] |-> ent_valid_q[i] && outstanding_q[i] && !released_q[i] && !double_release[i])
    else $error("partition %0d: entry %0d released without an outstanding grant", PART_ID, i);

    // The revert of a squashed check names an entry already back to waiting, and holds it
    a_revert_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
        reverted[i] |-> ent_valid_q[i] && (outstanding_q[i] || held[i]))
    else $error("partition %0d: entry %0d reverted without an outstanding grant", PART_ID, i);

    a_never_dropped :
    assert property (@(posedge clk) disable iff (!rst_n)
        ent_valid_q[i] && !released[i] && !killed[i] && !flushed[i] |=> ent_valid_q[i])
    else $error("partition %0d: entry %0d dropped without release, kill or flush", PART_ID, i);

    a_valid_by_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ent_valid_q[i] && !written[i] |=> !ent_valid_q[i])
    else $error("partition %0d: entry %0d became valid without a write", PART_ID, i);

    a_write_takes :
    assert property (@(posedge clk) disable iff (!rst_n)
        written[i] && !write_killed[i] && !write_flushed[i] |=> ent_valid_q[i] && !ent_issued_q[i])
    else $error("partition %0d: write of entry %0d not taken", PART_ID, i);

    a_write_killed_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        written[i] && write_killed[i] |=> !ent_valid_q[i])
    else $error("partition %0d: write of entry %0d killed in its cycle left it valid", PART_ID, i);

    a_killed_freed :
    assert property (@(posedge clk) disable iff (!rst_n)
        ent_valid_q[i] && killed[i] |=> !ent_valid_q[i])
    else $error("partition %0d: killed entry %0d still valid", PART_ID, i);

    c_killed_grant :
    cover property (@(posedge clk) disable iff (!rst_n) grant[i] && killed[i]);

    a_freed_by_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        released[i] && !written[i] |=> !ent_valid_q[i])
    else $error("partition %0d: entry %0d still valid after its release", PART_ID, i);
  end

  // FLUSH OF THE OTHER THREAD
  // An entry that stays while another thread is flushed takes the cycle's
  // grant, revert, cancel, wakeup, confirm and clear exactly as without the flush.
  logic   [NUM_ENTRIES-1:0] spared;
  logic   [NUM_ENTRIES-1:0] next_issued;
  epoch_t [NUM_ENTRIES-1:0] next_epoch;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      spared[i] = (rob_all_flush != '0) && ent_valid_q[i] && !flushed[i] && !killed[i] &&
          !released[i];
      if (grant[i]) begin
        next_issued[i] = 1'b1;
        next_epoch[i]  = (IS_ALU && !(|fix_now[i])) ? rpl_prt_epoch : '0;
      end else if (cancel_hit[i] || reverted[i]) begin
        next_issued[i] = 1'b0;
        next_epoch[i]  = '0;
      end else begin
        next_issued[i] = ent_issued_q[i];
        next_epoch[i]  = ent_own_epoch_q[i] & ~rpl_all_confirm[EPOCH_LSB+:NUM_EPOCHS];
      end
    end
  end

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_spared
    a_flush_keeps_other :
    assert property (@(posedge clk) disable iff (!rst_n)
        spared[i] |=> ent_valid_q[i] && ent_issued_q[i] == $past(
        next_issued[i]
    ) && ent_own_epoch_q[i] == $past(
        next_epoch[i]
    ) && ent_br_mask_q[i] == $past(
        br_cleared(ent_br_mask_q[i], rcv_all_clear_mask)
    ) && src_tag_q[i] == $past(
        src_tag_q[i]
    ) && src_ready_q[i] == $past(
        source_ready[i]
    ) && src_shadow_q[i] == $past(
        source_shadow[i]
    ))
    else $error("partition %0d: entry %0d of a thread not flushed changed in a flush", PART_ID, i);

    c_flush_keeps_other :
    cover property (@(posedge clk) disable iff (!rst_n) spared[i]);
  end

  // SHADOWS
  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_entry
    for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
      a_shadow_needs_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
          !src_ready_q[i][s] |-> src_shadow_q[i][s] == '0)
      else
        $error("partition %0d: entry %0d source %0d keeps a shadow while waiting", PART_ID, i, s);
    end

    a_own_epoch_needs_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ent_issued_q[i] |-> ent_own_epoch_q[i] == '0)
    else $error("partition %0d: entry %0d keeps an epoch while not issued", PART_ID, i);

    if (IS_ALU) begin : g_alu
      a_own_epoch_plain :
      assert property (@(posedge clk) disable iff (!rst_n)
          grant[i] && !prt_port_sel.fix |=> ent_own_epoch_q[i] == $past(
          rpl_prt_epoch
      ))
      else
        $error("partition %0d: plain grant of entry %0d did not take the read epoch", PART_ID, i);

      a_own_epoch_corrected :
      assert property (@(posedge clk) disable iff (!rst_n)
          grant[i] && prt_port_sel.fix |=> ent_own_epoch_q[i] == '0)
      else $error("partition %0d: corrected grant of entry %0d took a read epoch", PART_ID, i);
    end
  end

  a_sel_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      prt_port_sel.valid |-> prt_port_sel.shadow == (entry_shadow[prt_port_sel.idx] | (
      (IS_ALU && !prt_port_sel.fix) ? (shadow_t'(rpl_prt_epoch) << EPOCH_LSB) : '0)))
  else
    $error(
        "partition %0d: grant shadow %h, expected %h plus the epoch of a plain ALU op",
        PART_ID,
        prt_port_sel.shadow,
        entry_shadow[prt_port_sel.idx]
    );

  // BUS LAUNCH
  // A plain grant launches in the next cycle. A corrected grant is held a cycle,
  // takes that cycle's flush, kill, cancel and confirm and the kill of its grant
  // cycle, and launches one cycle later.
  if (IS_ALU) begin : g_launch
    logic     late_valid_q;
    preg_t    late_tag_q;
    thread_t  late_thread_q;
    br_mask_t late_br_mask_q;
    br_mask_t late_grant_mask_q;  // before the clear of the grant cycle
    br_mask_t late_kill_q;  // kill of the grant cycle
    shadow_t  late_shadow_q;
    logic     late_live;
    bus_t     launch_expected_d;
    bus_t     launch_expected_q;

    assign late_live = late_valid_q && !thread_flushed(
        rob_all_flush, late_thread_q
    ) && !br_killed(
        late_br_mask_q, rcv_all_kill_mask
    ) && !br_killed(
        late_grant_mask_q, late_kill_q
    ) && !shadow_hit(
        late_shadow_q, rpl_all_cancel
    );

    always_comb begin
      launch_expected_d = '0;
      if (late_live) begin
        launch_expected_d.valid  = 1'b1;
        launch_expected_d.tag    = late_tag_q;
        launch_expected_d.shadow = shadow_confirmed(late_shadow_q, rpl_all_confirm);
      end else if (prt_port_sel.valid && !prt_port_sel.fix && prt_port_sel.dest_tag != '0) begin
        launch_expected_d.valid  = 1'b1;
        launch_expected_d.tag    = prt_port_sel.dest_tag;
        launch_expected_d.shadow = prt_port_sel.shadow;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        late_valid_q      <= 1'b0;
        late_tag_q        <= '0;
        late_thread_q     <= '0;
        late_br_mask_q    <= '0;
        late_grant_mask_q <= '0;
        late_kill_q       <= '0;
        late_shadow_q     <= '0;
        launch_expected_q <= '0;
      end else begin
        late_valid_q      <= prt_port_sel.valid && prt_port_sel.fix && prt_port_sel.dest_tag != '0;
        late_tag_q        <= prt_port_sel.dest_tag;
        late_thread_q     <= thread_q[prt_port_sel.idx];
        late_br_mask_q    <= br_cleared(prt_port_sel.br_mask, rcv_all_clear_mask);
        late_grant_mask_q <= prt_port_sel.br_mask;
        late_kill_q       <= rcv_all_kill_mask;
        late_shadow_q     <= prt_port_sel.shadow;
        launch_expected_q <= launch_expected_d;
      end
    end

    a_launch :
    assert property (@(posedge clk) disable iff (!rst_n)
        prt_bus_launch.valid == launch_expected_q.valid &&
        (!prt_bus_launch.valid || prt_bus_launch == launch_expected_q))
    else
      $error(
          "partition %0d: bus launch %h, expected %h", PART_ID, prt_bus_launch, launch_expected_q
      );

    a_late_launch :
    assert property (@(posedge clk) disable iff (!rst_n)
        prt_port_sel.valid && prt_port_sel.fix && prt_port_sel.dest_tag != '0 ##1 late_live |=>
        prt_bus_launch.valid && prt_bus_launch.tag == $past(
        late_tag_q
    ))
    else $error("partition %0d: corrected grant did not launch one cycle late", PART_ID);

    a_late_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        late_valid_q |-> !(prt_port_sel.valid && !prt_port_sel.fix))
    else $error("partition %0d: plain grant beside a late launch", PART_ID);
  end else begin : g_no_launch
    a_no_launch :
    assert property (@(posedge clk) disable iff (!rst_n) !prt_bus_launch.valid)
    else $error("partition %0d: bus launched by a partition without a bus", PART_ID);
  end

  // ISSUE BOUND
  // While an entry stays ready, every cycle it is eligible and not granted must
  // be matched by a distinct eligibility run of an older entry of its own urgency.
  // Runs are counted when they are under way as the wait starts and when they begin
  // later, so an older entry that is reverted and becomes eligible again counts again,
  // and so does one that changes urgency. Port closures, kills and cancels only remove
  // cycles from the wait, and for a plain entry so does an urgent grant.
  logic [NUM_ENTRIES-1:0] candidate;
  logic [NUM_ENTRIES-1:0] candidate_q;
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] rival;  // older, eligible and of its urgency
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] rival_q;
  logic urgent_granted;
  int wait_count_q[NUM_ENTRIES];
  int wait_count_d[NUM_ENTRIES];
  int token_count_q[NUM_ENTRIES];
  int token_count_d[NUM_ENTRIES];

  always_comb begin
    urgent_granted = prt_port_sel.valid && urgent[prt_port_sel.idx];
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      int tokens;
      candidate[i] = ent_valid_q[i] && !outstanding_q[i];
      tokens = 0;
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        rival[i][j] = j != i && ent_valid_q[j] && eligible[j] && older(j, i) &&
            urgent[j] == urgent[i];
        if (rival[i][j] && (!candidate_q[i] || !rival_q[i][j])) tokens++;
      end
      if (!candidate[i]) begin
        wait_count_d[i]  = 0;
        token_count_d[i] = 0;
      end else begin
        wait_count_d[i] = (candidate_q[i] ? wait_count_q[i] : 0) +
            int'(eligible[i] && !grant[i] && (urgent[i] || !urgent_granted));
        token_count_d[i] = (candidate_q[i] ? token_count_q[i] : 0) + tokens;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_q <= '0;
      rival_q     <= '0;
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        wait_count_q[i]  <= 0;
        token_count_q[i] <= 0;
      end
    end else begin
      candidate_q <= candidate;
      rival_q     <= rival;
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        wait_count_q[i]  <= wait_count_d[i];
        token_count_q[i] <= token_count_d[i];
      end
    end
  end

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_bound
    a_issue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_count_d[i] <= token_count_d[i])
    else
      $error(
          "partition %0d: entry %0d waited %0d eligible cycles behind %0d older runs",
          PART_ID,
          i,
          wait_count_d[i],
          token_count_d[i]
      );
  end

endmodule

bind rn_sched_part rn_sched_part_chk #(
    .PART_ID    (PART_ID),
    .PART_CLASS (PART_CLASS),
    .NUM_ENTRIES(NUM_ENTRIES),
    .NUM_SRC    (NUM_SRC)
) u_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .rob_all_flush          (rob_all_flush),
    .rcv_all_kill_mask      (rcv_all_kill_mask),
    .rcv_all_clear_mask     (rcv_all_clear_mask),
    .rpl_all_cancel         (rpl_all_cancel),
    .rpl_all_confirm        (rpl_all_confirm),
    .rpl_prt_epoch          (rpl_prt_epoch),
    .wkup_bus               (wkup_bus),
    .dsp_prt_write          (dsp_prt_write),
    .port_prt_open          (port_prt_open),
    .port_prt_release       (port_prt_release),
    .port_prt_revert        (port_prt_revert),
    .port_prt_hold          (port_prt_hold),
    .prf_prt_scrub_notice   (prf_prt_scrub_notice),
    .prf_prt_fp_scrub_notice(prf_prt_fp_scrub_notice),
    .prt_port_sel           (prt_port_sel),
    .prt_bus_launch         (prt_bus_launch),
    .prt_dsp_valid_vec      (prt_dsp_valid_vec),
    .prt_dsp_free_count     (prt_dsp_free_count),
    .prt_rpl_kept_count     (prt_rpl_kept_count),
    .prt_rpl_fresh          (prt_rpl_fresh),
    .ent_valid_q            (ent_valid_q),
    .ent_issued_q           (ent_issued_q),
    .ent_own_epoch_q        (ent_own_epoch_q),
    .ent_epoch_hit_q        (ent_epoch_hit_q),
    .ent_kept_q             (ent_kept_q),
    .ent_br_mask_q          (ent_br_mask_q),
    .src_tag_q              (src_tag_q),
    .src_ready_q            (src_ready_q),
    .src_shadow_q           (src_shadow_q),
    .src_fix_q              (src_fix_q),
    .src_scrubbed_once_q    (src_scrubbed_once_q)
);
