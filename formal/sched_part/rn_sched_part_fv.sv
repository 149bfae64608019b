module rn_sched_part_fv
  import rn_pkg::*;
#(
    parameter int CLASS_ID = 0,  // op_class_e value, set from the proof script
    parameter int NUM_SRC  = 2
) (
    input logic clk,

    input thread_vec_t                       rob_all_flush,
    input br_mask_t                          rcv_all_kill_mask,
    input br_mask_t                          rcv_all_clear_mask,
    input shadow_t                           rpl_all_cancel,
    input shadow_t                           rpl_all_confirm,
    input epoch_t                            rpl_prt_epoch,
    input bus_t         [       NUM_BUS-1:0] wkup_bus,
    input ent_write_t   [DISPATCH_WIDTH-1:0] dsp_prt_write,
    input port_open_t                        port_prt_open,
    input ent_release_t [               1:0] port_prt_release,
    input ent_revert_t  [               1:0] port_prt_revert,
    input ent_hold_t                         port_prt_hold,
    input scrub_notice_t                     prf_prt_scrub_notice,
    input scrub_notice_t                     prf_prt_fp_scrub_notice
);

  localparam op_class_e PART_CLASS = op_class_e'(CLASS_ID);
  localparam int NUM_ENTRIES = 4;

  // RESET
  // Reset is asserted in the first cycle and released for good afterwards.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // DESIGN
  sel_t                   prt_port_sel;
  bus_t                   prt_bus_launch;
  bus_t [NUM_BUS_COPIES-1:1] prt_bus_launch_copy;
  logic [MAX_ENTRIES-1:0] prt_dsp_valid_vec;
  logic [    ENT_IDX_W:0] prt_dsp_free_count;
  ent_count_t [NUM_THREADS-1:0] prt_dsp_thread_count;
  ent_count_t prt_rpl_kept_count;
  logic prt_rpl_fresh;

  rn_sched_part #(
      .PART_ID    (0),
      .PART_CLASS (PART_CLASS),
      .NUM_ENTRIES(NUM_ENTRIES),
      .NUM_SRC    (NUM_SRC)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .rob_all_flush     (rob_all_flush),
      .rob_ent_flush     (rob_all_flush),
      .rcv_all_kill_mask (rcv_all_kill_mask),
      .rcv_all_clear_mask(rcv_all_clear_mask),
      .rpl_all_cancel    (rpl_all_cancel),
      .rpl_all_confirm   (rpl_all_confirm),
      .rpl_prt_epoch     (rpl_prt_epoch),
      .wkup_bus          (wkup_bus),
      .dsp_prt_write     (dsp_prt_write),
      .port_prt_open     (port_prt_open),
      .port_prt_release  (port_prt_release),
      .port_prt_revert   (port_prt_revert),
      .port_prt_hold     (port_prt_hold),
      .prf_prt_scrub_notice(prf_prt_scrub_notice),
      .prf_prt_fp_scrub_notice(prf_prt_fp_scrub_notice),
      .prt_port_sel      (prt_port_sel),
      .prt_bus_launch    (prt_bus_launch),
      .prt_bus_launch_copy(prt_bus_launch_copy),
      .prt_dsp_valid_vec (prt_dsp_valid_vec),
      .prt_dsp_free_count(prt_dsp_free_count),
      .prt_dsp_thread_count(prt_dsp_thread_count),
      .prt_rpl_kept_count(prt_rpl_kept_count),
      .prt_rpl_fresh(prt_rpl_fresh)
  );

  // ENVIRONMENT
  // Dispatch writes only free entries, each at most once a cycle. The ports
  // release and revert only valid entries, and two ports never release one
  // entry in the same cycle. The hold is free: it only takes eligibility away.
  always_comb begin
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      assume (!dsp_prt_write[k].valid ||
              (int'(dsp_prt_write[k].idx) < NUM_ENTRIES &&
               !prt_dsp_valid_vec[dsp_prt_write[k].idx]));
      for (int m = k + 1; m < DISPATCH_WIDTH; m++) begin
        assume (!(dsp_prt_write[k].valid && dsp_prt_write[m].valid) ||
                dsp_prt_write[k].idx != dsp_prt_write[m].idx);
      end
    end
    for (int c = 0; c < 2; c++) begin
      assume (!port_prt_release[c].valid ||
              (int'(port_prt_release[c].idx) < NUM_ENTRIES &&
               prt_dsp_valid_vec[port_prt_release[c].idx]));
      assume (!port_prt_revert[c].valid ||
              (int'(port_prt_revert[c].idx) < NUM_ENTRIES &&
               prt_dsp_valid_vec[port_prt_revert[c].idx]));
    end
    assume (!(port_prt_release[0].valid && port_prt_release[1].valid) ||
            port_prt_release[0].idx != port_prt_release[1].idx);
  end

  // OCCUPANCY
  function automatic int valid_count(logic [MAX_ENTRIES-1:0] vec);
    int count;
    count = 0;
    for (int i = 0; i < MAX_ENTRIES; i++) count += int'(vec[i]);
    return count;
  endfunction

  a_free_count :
  assert property (@(posedge clk) !rst_n || int'(prt_dsp_free_count) + valid_count(
      prt_dsp_valid_vec
  ) == NUM_ENTRIES);

endmodule

// Exactly-once, per-thread flush, corrected-path and issue-bound properties,
// bound into the partition for its shadows.
module rn_sched_part_fv_props
  import rn_pkg::*;
#(
    parameter op_class_e PART_CLASS  = CLASS_ALU,
    parameter int        NUM_ENTRIES = 4,
    parameter int        NUM_SRC     = 2
) (
    input logic clk,
    input logic rst_n,

    input thread_vec_t                       rob_all_flush,
    input br_mask_t                          rcv_all_kill_mask,
    input br_mask_t                          rcv_all_clear_mask,
    input shadow_t                           rpl_all_cancel,
    input shadow_t                           rpl_all_confirm,
    input epoch_t                            rpl_prt_epoch,
    input bus_t         [       NUM_BUS-1:0] wkup_bus,
    input ent_write_t   [DISPATCH_WIDTH-1:0] dsp_prt_write,
    input port_open_t                        port_prt_open,
    input ent_release_t [               1:0] port_prt_release,
    input ent_revert_t  [               1:0] port_prt_revert,
    input ent_hold_t                         port_prt_hold,
    input scrub_notice_t                     prf_prt_scrub_notice,
    input scrub_notice_t                     prf_prt_fp_scrub_notice,
    input sel_t                              prt_port_sel,
    input bus_t                              prt_bus_launch,
    input logic         [   MAX_ENTRIES-1:0] prt_dsp_valid_vec,
    input ent_count_t   [   NUM_THREADS-1:0] prt_dsp_thread_count,
    input ent_count_t                        prt_rpl_kept_count,
    input logic                              prt_rpl_fresh,

    input logic     [NUM_ENTRIES-1:0]      ent_issued_q,
    input epoch_t   [NUM_ENTRIES-1:0]      ent_own_epoch_q,
    input logic     [NUM_ENTRIES-1:0]      ent_epoch_hit_q,
    input logic     [NUM_ENTRIES-1:0]      ent_kept_q,
    input br_mask_t [NUM_ENTRIES-1:0]      ent_br_mask_q,
    input preg_t    [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_tag_q,
    input logic     [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_ready_q,
    input shadow_t  [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_shadow_q
);

  localparam int COUNT_W = 4;
  localparam int COUNT_MAX = (1 << COUNT_W) - 1;
  localparam bit IS_ALU = (PART_CLASS == CLASS_ALU);
  localparam bit HAS_SLOTS = (PART_CLASS == CLASS_MDU) || (PART_CLASS == CLASS_FP);
  localparam bit IS_AGU = (PART_CLASS == CLASS_AGU);
  localparam shadow_t EPOCH_MASK = shadow_t'({NUM_EPOCHS{1'b1}}) << EPOCH_LSB;

  logic [NUM_ENTRIES-1:0] valid;

  assign valid = prt_dsp_valid_vec[NUM_ENTRIES-1:0];

  // THREAD OF EACH ENTRY, FROM THE WRITES
  thread_t [NUM_ENTRIES-1:0] thread_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      thread_q <= '0;
    end else begin
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (dsp_prt_write[k].valid) begin
          thread_q[dsp_prt_write[k].idx] <= thread_of(dsp_prt_write[k].ent.thread);
        end
      end
    end
  end

  // EVENTS OF THIS CYCLE
  logic [NUM_ENTRIES-1:0]      written;
  logic [NUM_ENTRIES-1:0]      write_killed;  // written and killed in the same cycle
  logic [NUM_ENTRIES-1:0]      write_flushed;  // written in a flush of its thread
  logic [NUM_ENTRIES-1:0]      flushed;  // valid and its thread flushed
  logic [NUM_ENTRIES-1:0]      released;
  logic [NUM_ENTRIES-1:0]      reverted;
  logic [NUM_ENTRIES-1:0][NUM_SRC-1:0] revert_fix;
  logic [NUM_ENTRIES-1:0][NUM_SRC-1:0] scrubbed;
  logic [NUM_ENTRIES-1:0]      held;
  logic [NUM_ENTRIES-1:0]      killed;
  logic [NUM_ENTRIES-1:0]      cancel_hit;
  logic [NUM_ENTRIES-1:0]      epoch_hit;  // the cancel names a read epoch it holds
  logic [NUM_ENTRIES-1:0]      epoch_held;  // the same, by the shadow alone
  logic [NUM_ENTRIES-1:0]      grant;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      written[i]      = 1'b0;
      write_killed[i] = 1'b0;
      write_flushed[i] = 1'b0;
      released[i]     = 1'b0;
      reverted[i]     = 1'b0;
      revert_fix[i]   = '0;
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (dsp_prt_write[k].valid && int'(dsp_prt_write[k].idx) == i) begin
          written[i]      = 1'b1;
          write_killed[i] = (dsp_prt_write[k].ent.br_mask & rcv_all_kill_mask) != '0;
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
      killed[i] = (ent_br_mask_q[i] & rcv_all_kill_mask) != '0;
      flushed[i] = valid[i] && thread_flushed(rob_all_flush, thread_q[i]);
      cancel_hit[i] = ((src_shadow_q[i][0] | src_shadow_q[i][1] | src_shadow_q[i][NUM_SRC-1] |
                        (shadow_t'(ent_own_epoch_q[i]) << EPOCH_LSB)) & rpl_all_cancel) != '0;
      epoch_held[i] = ((src_shadow_q[i][0] | src_shadow_q[i][1] | src_shadow_q[i][NUM_SRC-1] |
                        (shadow_t'(ent_own_epoch_q[i]) << EPOCH_LSB)) & rpl_all_cancel &
                       EPOCH_MASK) != '0;
      epoch_hit[i] = epoch_held[i];
      for (int s = 0; s < NUM_SRC; s++) begin
        for (int b = 0; b < NUM_BUS; b++) begin
          if (wkup_bus[b].valid && ((wkup_bus[b].shadow & rpl_all_cancel & EPOCH_MASK) != '0) &&
              wkup_bus[b].tag == src_tag_q[i][s]) begin
            epoch_hit[i] = 1'b1;
          end
        end
      end
      grant[i] = prt_port_sel.valid && int'(prt_port_sel.idx) == i;
      held[i] = port_prt_hold.valid && int'(port_prt_hold.idx) == i;
    end
  end

  // OWN AGE ORDER, KIND, FIX BITS AND GRANT STATE
  // older_q[i][j] is set when entry j was written before entry i. A grant is
  // outstanding until a revert or a cancel hit.
  logic     [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] older_q;
  op_kind_t [NUM_ENTRIES-1:0]                  kind_q;
  logic     [NUM_ENTRIES-1:0][NUM_SRC-1:0]             fix_q;
  logic     [NUM_ENTRIES-1:0][NUM_SRC-1:0]             fix_now;  // as this cycle's pick sees them
  logic     [NUM_ENTRIES-1:0][NUM_SRC-1:0]             once_q;  // a notice has acted on it
  logic     [NUM_ENTRIES-1:0][NUM_SRC-1:0]             notice_takes;  // the notice applies to the source
  logic     [NUM_ENTRIES-1:0]                  outstanding_q;
  logic     [NUM_ENTRIES-1:0]                  released_q;
  logic     [NUM_ENTRIES-1:0]                  keep_q;  // valid and not leaving
  logic     [NUM_ENTRIES-1:0]                  absent_q;  // free and not written
  logic     [NUM_ENTRIES-1:0]                  taken_q;  // written, not killed or flushed
  logic     [NUM_ENTRIES-1:0]                  dropped_q;  // written and killed or flushed
  logic     [NUM_ENTRIES-1:0]                  corrected_q;  // granted on the corrected path
  logic                                        closed_q;
  logic                                        late_q;
  logic     [NUM_ENTRIES-1:0]                  epoch_flag_q;  // epoch cancel since the last grant
  logic     [NUM_ENTRIES-1:0]                  due_q;  // reverted with fix bits in the last cycle
  logic     [NUM_ENTRIES-1:0]                  fresh_q;  // load returned by a read-epoch cancel
  logic     [NUM_ENTRIES-1:0][2:0]             fresh_left_q;  // cycles of the window to come
  logic     [NUM_ENTRIES-1:0]                  kept_q;  // returned after its grant, charged
  logic     [NUM_ENTRIES-1:0]                  granted_q;  // granted in the last cycle
  logic     [NUM_ENTRIES-1:0]                  urgent;
  logic     [NUM_ENTRIES-1:0]                  returned;  // the epoch cancel leaves it waiting

  // A scrub write of a source's register makes the source plain in the write cycle's pick,
  // once per source and write
  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      notice_takes[i] = scrubbed[i] & ~once_q[i];
      fix_now[i] = fix_q[i] & ~notice_takes[i];
      urgent[i] = (|fix_now[i]) || epoch_flag_q[i];
      returned[i] = IS_AGU && kind_q[i].is_load && epoch_hit[i] &&
          (!outstanding_q[i] || cancel_hit[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older_q       <= '0;
      kind_q        <= '0;
      fix_q         <= '0;
      once_q        <= '0;
      outstanding_q <= '0;
      released_q    <= '0;
      keep_q        <= '0;
      absent_q      <= '0;
      taken_q       <= '0;
      dropped_q     <= '0;
      corrected_q   <= '0;
      closed_q      <= 1'b0;
      late_q        <= 1'b0;
      epoch_flag_q  <= '0;
      due_q         <= '0;
      fresh_q       <= '0;
      fresh_left_q  <= '0;
      kept_q        <= '0;
      granted_q     <= '0;
    end else begin
      logic [NUM_ENTRIES-1:0] earlier;
      earlier = '0;
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (dsp_prt_write[k].valid) begin
          for (int i = 0; i < NUM_ENTRIES; i++) older_q[i][dsp_prt_write[k].idx] <= 1'b0;
        end
      end
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (dsp_prt_write[k].valid) begin
          older_q[dsp_prt_write[k].idx] <= (valid | earlier) &
              ~(NUM_ENTRIES'(1) << dsp_prt_write[k].idx);
          kind_q[dsp_prt_write[k].idx] <= dsp_prt_write[k].ent.kind;
          earlier[dsp_prt_write[k].idx] = 1'b1;
        end
      end
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        due_q[i] <= |revert_fix[i];
        if (written[i] || grant[i]) epoch_flag_q[i] <= 1'b0;
        else if (epoch_hit[i]) epoch_flag_q[i] <= 1'b1;
        if (written[i] || (valid[i] && (flushed[i] || killed[i] || released[i]))) begin
          fix_q[i]         <= 1'b0;
          once_q[i]        <= 1'b0;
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
        // that charge as long. An issued load that only a stopped wakeup names stays issued
        // and is not fresh.
        if (!IS_AGU || written[i] || grant[i] || !valid[i] || flushed[i] || killed[i] ||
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
      granted_q <= grant;
      keep_q <= valid & ~released & ~killed & ~flushed;
      absent_q <= ~valid & ~written;
      taken_q <= written & ~write_killed & ~write_flushed;
      dropped_q <= written & (write_killed | write_flushed);
      corrected_q <= grant & {NUM_ENTRIES{prt_port_sel.fix}};
      closed_q <= prt_port_sel.valid && prt_port_sel.fix;
      late_q <= prt_port_sel.valid && prt_port_sel.fix && prt_port_sel.dest_tag != '0;
    end
  end

  // ELIGIBILITY AND SELECT SHADOW
  logic    [NUM_ENTRIES-1:0] eligible;
  logic    [NUM_ENTRIES-1:0] candidate;
  shadow_t [NUM_ENTRIES-1:0] entry_shadow;
  logic    [NUM_ENTRIES-1:0][NUM_SRC-1:0] source_ready;  // after this cycle's wakeup and cancel
  shadow_t [NUM_ENTRIES-1:0][NUM_SRC-1:0] source_shadow;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      logic ready_now [NUM_SRC];
      logic all_ready;
      logic port_open;
      entry_shadow[i] = '0;
      all_ready = 1'b1;
      for (int s = 0; s < NUM_SRC; s++) begin
        logic    woken;
        shadow_t woken_shadow;
        logic    source_hit;
        woken        = 1'b0;
        woken_shadow = '0;
        for (int b = 0; b < NUM_BUS; b++) begin
          if (wkup_bus[b].valid && ((wkup_bus[b].shadow & rpl_all_cancel) == '0) &&
              wkup_bus[b].tag == src_tag_q[i][s]) begin
            woken        = 1'b1;
            woken_shadow = woken_shadow | wkup_bus[b].shadow;
          end
        end
        source_hit   = (src_shadow_q[i][s] & rpl_all_cancel) != '0;
        ready_now[s] = woken || (src_ready_q[i][s] && !source_hit);
        source_ready[i][s] = ready_now[s];
        if (woken) source_shadow[i][s] = woken_shadow & ~rpl_all_confirm;
        else if (!source_hit) source_shadow[i][s] = src_shadow_q[i][s] & ~rpl_all_confirm;
        else source_shadow[i][s] = '0;
        entry_shadow[i] = entry_shadow[i] | source_shadow[i][s];
        all_ready = all_ready && ready_now[s];
      end
      if (HAS_SLOTS && kind_q[i].is_mul) begin
        port_open = (|fix_now[i]) ? port_prt_open.mul_fix_open : port_prt_open.mul_open;
      end else if (HAS_SLOTS && kind_q[i].is_div) begin
        port_open = port_prt_open.div_open;
      end else if (PART_CLASS == CLASS_AGU && kind_q[i].is_load && (|fix_now[i])) begin
        port_open = (port_prt_open.load_budget_open || due_q[i] || kept_q[i]) &&
            port_prt_open.load_fix_pass;
      end else if (PART_CLASS == CLASS_AGU && kind_q[i].is_load && urgent[i]) begin
        port_open = (port_prt_open.load_budget_open || kept_q[i]) &&
            port_prt_open.load_urgent_pass;
      end else if (PART_CLASS == CLASS_AGU && kind_q[i].is_load) begin
        port_open = port_prt_open.load_open;
      end else begin
        port_open = port_prt_open.any_open;
      end
      candidate[i] = valid[i] && !outstanding_q[i];
      // The kill of the cycle does not gate select. A held entry is not eligible.
      eligible[i] = candidate[i] && all_ready &&
          ((|fix_now[i]) || !closed_q) && !cancel_hit[i] && !flushed[i] && port_open && !held[i];
    end
  end

  // EXACTLY ONCE
  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_once
    a_grant_once :
    assert property (@(posedge clk) !rst_n || !(grant[i] && outstanding_q[i]));

    a_release_once :
    assert property (@(posedge clk) !rst_n || !(released[i] && released_q[i]));

    a_never_dropped :
    assert property (@(posedge clk) !rst_n || !keep_q[i] || valid[i]);

    a_valid_by_write :
    assert property (@(posedge clk) !rst_n || !absent_q[i] || !valid[i]);

    a_write_taken :
    assert property (@(posedge clk) !rst_n || !taken_q[i] || valid[i]);

    a_write_dropped :
    assert property (@(posedge clk) !rst_n || !dropped_q[i] || !valid[i]);
  end

  // OCCUPANCY PER THREAD
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    logic [NUM_ENTRIES-1:0] of_thread;

    always_comb begin
      for (int i = 0; i < NUM_ENTRIES; i++) of_thread[i] = valid[i] && int'(thread_q[i]) == t;
    end

    a_thread_count :
    assert property (@(posedge clk) !rst_n || int'(prt_dsp_thread_count[t]) == $countones(
        of_thread
    ));
  end

  // FLUSH OF THE OTHER THREAD
  // An entry that stays while another thread is flushed must take the cycle's
  // grant, revert, cancel, wakeup, confirm and clear exactly as without the flush.
  logic     [NUM_ENTRIES-1:0]      spared_q;
  logic     [NUM_ENTRIES-1:0]      next_issued_q;
  epoch_t   [NUM_ENTRIES-1:0]      next_epoch_q;
  br_mask_t [NUM_ENTRIES-1:0]      next_br_mask_q;
  preg_t    [NUM_ENTRIES-1:0][NUM_SRC-1:0] next_tag_q;
  logic     [NUM_ENTRIES-1:0][NUM_SRC-1:0] next_ready_q;
  shadow_t  [NUM_ENTRIES-1:0][NUM_SRC-1:0] next_shadow_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spared_q <= '0;
    end else begin
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        spared_q[i] <= (rob_all_flush != '0) && valid[i] && !flushed[i] && !killed[i] &&
            !released[i];
        if (grant[i]) begin
          next_issued_q[i] <= 1'b1;
          next_epoch_q[i]  <= (IS_ALU && !(|fix_now[i])) ? rpl_prt_epoch : '0;
        end else if (cancel_hit[i] || reverted[i]) begin
          next_issued_q[i] <= 1'b0;
          next_epoch_q[i]  <= '0;
        end else begin
          next_issued_q[i] <= ent_issued_q[i];
          next_epoch_q[i]  <= ent_own_epoch_q[i] & ~rpl_all_confirm[EPOCH_LSB+:NUM_EPOCHS];
        end
        next_br_mask_q[i] <= ent_br_mask_q[i] & ~rcv_all_clear_mask;
        next_tag_q[i]     <= src_tag_q[i];
        next_ready_q[i]   <= source_ready[i];
        next_shadow_q[i]  <= source_shadow[i];
      end
    end
  end

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_spared
    a_flush_spares_other :
    assert property (@(posedge clk) !rst_n || !spared_q[i] ||
                     (valid[i] && ent_issued_q[i] == next_issued_q[i] &&
                      ent_own_epoch_q[i] == next_epoch_q[i] &&
                      ent_br_mask_q[i] == next_br_mask_q[i] && src_tag_q[i] == next_tag_q[i] &&
                      src_ready_q[i] == next_ready_q[i] && src_shadow_q[i] == next_shadow_q[i]));
  end

  // CORRECTED PATH
  a_grant_eligible :
  assert property (@(posedge clk) !rst_n || !prt_port_sel.valid ||
                   (int'(prt_port_sel.idx) < NUM_ENTRIES && eligible[prt_port_sel.idx]));

  a_fix_flag :
  assert property (@(posedge clk) !rst_n || !prt_port_sel.valid ||
                   prt_port_sel.fix == (|fix_now[prt_port_sel.idx]));

  a_src_fix :
  assert property (@(posedge clk) !rst_n || !prt_port_sel.valid ||
                   prt_port_sel.src_fix == MAX_SRC'(fix_now[prt_port_sel.idx]));

  a_hold_not_granted :
  assert property (@(posedge clk) !rst_n || !port_prt_hold.valid || !prt_port_sel.valid ||
                   prt_port_sel.idx != port_prt_hold.idx);

  a_closed_cycle :
  assert property (@(posedge clk) !rst_n || !closed_q || !prt_port_sel.valid || prt_port_sel.fix);

  // URGENT FIRST
  // A plain entry is never granted while an urgent one is eligible, and of the
  // eligible entries of the grant's urgency the oldest is granted.
  logic [NUM_ENTRIES-1:0] passed;  // an older eligible entry of its urgency

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      passed[i] = 1'b0;
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        if (j != i && eligible[j] && older_q[i][j] && urgent[j] == urgent[i]) passed[i] = 1'b1;
      end
    end
  end

  a_urgent_first :
  assert property (@(posedge clk) !rst_n || !prt_port_sel.valid || urgent[prt_port_sel.idx] ||
                   (eligible & urgent) == '0);

  a_grant_oldest :
  assert property (@(posedge clk) !rst_n || !prt_port_sel.valid || !passed[prt_port_sel.idx]);

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_epoch_flag
    a_epoch_flag_state :
    assert property (@(posedge clk) !rst_n || !valid[i] || ent_epoch_hit_q[i] == epoch_flag_q[i]);
  end

  // RETURNED LOADS
  // The window and the kept flag follow the rules above. Only a waiting AGU load with the
  // epoch flag holds them, a kept flag only inside its window, and a grant ends both.
  logic [NUM_ENTRIES-1:0] restarts;  // returned and staying

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      restarts[i] = valid[i] && returned[i] && !written[i] && !grant[i] && !flushed[i] &&
          !killed[i] && !released[i];
    end
  end

  a_fresh_output :
  assert property (@(posedge clk) !rst_n || prt_rpl_fresh == (|fresh_q));

  a_kept_count :
  assert property (@(posedge clk) !rst_n || int'(prt_rpl_kept_count) == $countones(kept_q));

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_kept
    a_kept_state :
    assert property (@(posedge clk) !rst_n || ent_kept_q[i] == kept_q[i]);

    a_kept_waiting_load :
    assert property (@(posedge clk) !rst_n || !ent_kept_q[i] ||
                     (IS_AGU && valid[i] && !ent_issued_q[i] && kind_q[i].is_load &&
                      ent_epoch_hit_q[i]));

    a_kept_grant_clears :
    assert property (@(posedge clk) !rst_n || !granted_q[i] || !ent_kept_q[i]);
  end

  if (IS_AGU) begin : g_returned_agu
    // The window state sits in a generate block of the partition, reached by name
    logic [NUM_ENTRIES-1:0]      design_fresh;
    logic [NUM_ENTRIES-1:0][2:0] design_age;
    logic [NUM_ENTRIES-1:0][4:0] restart_history_q;
    logic [NUM_ENTRIES-1:0][4:0] fresh_history_q;

    assign design_fresh = g_returned.ent_fresh_q;
    assign design_age   = g_returned.ent_fresh_age_q;

    always_ff @(posedge clk) begin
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
      assert property (@(posedge clk) !rst_n || (design_fresh[i] == fresh_q[i] &&
                       design_age[i] == (fresh_q[i] ? 3'd5 - fresh_left_q[i] : 3'd0)));

      a_fresh_waiting_load :
      assert property (@(posedge clk) !rst_n || !design_fresh[i] ||
                       (valid[i] && !ent_issued_q[i] && kind_q[i].is_load && ent_epoch_hit_q[i]));

      a_kept_fresh :
      assert property (@(posedge clk) !rst_n || !ent_kept_q[i] || design_fresh[i]);

      a_fresh_grant_clears :
      assert property (@(posedge clk) !rst_n || !granted_q[i] || !design_fresh[i]);

      // Six fresh cycles in a row need a new hit in one of the first five
      a_fresh_window :
      assert property (@(posedge clk) !rst_n || !design_fresh[i] || !(&fresh_history_q[i]) ||
                       (|restart_history_q[i]));
    end
  end

  // A plain ALU op adds the read epoch to its select shadow and its entry, a
  // corrected op adds it to neither.
  a_sel_shadow :
  assert property (@(posedge clk) !rst_n || !prt_port_sel.valid ||
                   prt_port_sel.shadow == (entry_shadow[prt_port_sel.idx] |
                   ((IS_ALU && !prt_port_sel.fix) ? (shadow_t'(rpl_prt_epoch) << EPOCH_LSB) : '0)));

  // GRANT FLAGS
  // A grant is never of a flushed thread, and only the read epoch that a plain ALU
  // grant adds can meet the cancel. The cluster never cancels the current epoch.
  logic epoch_cancelled;

  assign epoch_cancelled = IS_ALU &&
      (((shadow_t'(rpl_prt_epoch) << EPOCH_LSB) & rpl_all_cancel) != '0);

  a_grant_thread_live :
  assert property (@(posedge clk) !rst_n || !prt_port_sel.valid ||
                   !thread_flushed(rob_all_flush, prt_port_sel.thread));

  a_grant_shadow_live :
  assert property (@(posedge clk) !rst_n || !prt_port_sel.valid || epoch_cancelled ||
                   ((prt_port_sel.shadow & rpl_all_cancel) == '0));

  logic [MAX_SRC-1:0] spec_expected;

  always_comb begin
    spec_expected = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      spec_expected[s] = source_shadow[prt_port_sel.idx][s] != '0;
    end
  end

  a_grant_src_spec :
  assert property (@(posedge clk) !rst_n || !prt_port_sel.valid ||
                   prt_port_sel.src_spec == spec_expected);

  // A two-source partition grants no third source
  a_grant_src3_tag :
  assert property (@(posedge clk) !rst_n || !prt_port_sel.valid ||
                   prt_port_sel.src3_tag == ((NUM_SRC > 2) ?
                   src_tag_q[prt_port_sel.idx][NUM_SRC-1] : '0));

  a_grant_scrubbed_once :
  assert property (@(posedge clk) !rst_n || !prt_port_sel.valid ||
                   prt_port_sel.src_scrubbed_once == MAX_SRC'(once_q[prt_port_sel.idx]));

  a_grant_mul_fix_kept :
  assert property (@(posedge clk) !rst_n || !prt_port_sel.valid ||
                   prt_port_sel.mul_fix_kept == (prt_port_sel.kind.is_mul && prt_port_sel.fix));

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_epoch
    a_corrected_no_epoch :
    assert property (@(posedge clk) !rst_n || !corrected_q[i] || ent_own_epoch_q[i] == '0);
  end

  // A plain grant launches its tag in the next cycle. A corrected grant is held
  // a cycle, takes that cycle's flush, kill, cancel and confirm and the kill of
  // its grant cycle, and launches in the cycle after, never beside a plain grant.
  if (IS_ALU) begin : g_alu
    preg_t    late_tag_q;
    thread_t  late_thread_q;
    br_mask_t late_br_mask_q;
    br_mask_t late_grant_mask_q;  // before the clear of the grant cycle
    br_mask_t late_kill_q;
    shadow_t  late_shadow_q;
    logic     late_live;
    bus_t     launch_d;
    bus_t     launch_q;

    assign late_live = late_q && !thread_flushed(rob_all_flush, late_thread_q) &&
        ((late_br_mask_q & rcv_all_kill_mask) == '0) && ((late_grant_mask_q & late_kill_q) == '0) &&
        ((late_shadow_q & rpl_all_cancel) == '0);

    always_comb begin
      launch_d = '0;
      if (late_live) begin
        launch_d.valid  = 1'b1;
        launch_d.tag    = late_tag_q;
        launch_d.shadow = late_shadow_q & ~rpl_all_confirm;
      end else if (prt_port_sel.valid && !prt_port_sel.fix && prt_port_sel.dest_tag != '0) begin
        launch_d.valid  = 1'b1;
        launch_d.tag    = prt_port_sel.dest_tag;
        launch_d.shadow = prt_port_sel.shadow;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        late_tag_q     <= '0;
        late_thread_q  <= '0;
        late_br_mask_q <= '0;
        late_grant_mask_q <= '0;
        late_kill_q    <= '0;
        late_shadow_q  <= '0;
        launch_q       <= '0;
      end else begin
        late_tag_q     <= prt_port_sel.dest_tag;
        late_thread_q  <= prt_port_sel.thread;
        late_br_mask_q <= prt_port_sel.br_mask & ~rcv_all_clear_mask;
        late_grant_mask_q <= prt_port_sel.br_mask;
        late_kill_q    <= rcv_all_kill_mask;
        late_shadow_q  <= prt_port_sel.shadow;
        launch_q       <= launch_d;
      end
    end

    a_late_alone :
    assert property (@(posedge clk) !rst_n || !late_q ||
                     !(prt_port_sel.valid && !prt_port_sel.fix));

    a_launch :
    assert property (@(posedge clk) !rst_n || (prt_bus_launch.valid == launch_q.valid &&
                     (!launch_q.valid || prt_bus_launch == launch_q)));
  end

  // WAITING CYCLES AGAINST OLDER ELIGIBLE RUNS OF THE SAME URGENCY
  // A run is counted again when the entry or its rival changes urgency. For a plain
  // entry a cycle with an urgent grant counts like a closed cycle.
  logic [NUM_ENTRIES-1:0]              candidate_q;
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] rival;
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] rival_q;
  logic                                urgent_granted;
  logic [NUM_ENTRIES-1:0][COUNT_W-1:0] wait_q;
  logic [NUM_ENTRIES-1:0][COUNT_W-1:0] token_q;

  function automatic logic [COUNT_W-1:0] add_sat(logic [COUNT_W-1:0] base, int step);
    return (int'(base) + step > COUNT_MAX) ? COUNT_W'(COUNT_MAX) : COUNT_W'(int'(base) + step);
  endfunction

  always_comb begin
    urgent_granted = prt_port_sel.valid && urgent[prt_port_sel.idx];
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        rival[i][j] = j != i && eligible[j] && older_q[i][j] && urgent[j] == urgent[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidate_q <= '0;
      rival_q     <= '0;
      wait_q      <= '0;
      token_q     <= '0;
    end else begin
      candidate_q <= candidate;
      rival_q     <= rival;
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        int tokens;
        tokens = 0;
        for (int j = 0; j < NUM_ENTRIES; j++) begin
          if (rival[i][j] && (!candidate_q[i] || !rival_q[i][j])) tokens++;
        end
        if (!candidate[i]) begin
          wait_q[i]  <= '0;
          token_q[i] <= '0;
        end else begin
          wait_q[i] <= add_sat(candidate_q[i] ? wait_q[i] : '0,
                               int'(eligible[i] && !grant[i] && (urgent[i] || !urgent_granted)));
          token_q[i] <= add_sat(candidate_q[i] ? token_q[i] : '0, tokens);
        end
      end
    end
  end

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_bound
    a_issue_bound :
    assert property (@(posedge clk) !rst_n || wait_q[i] <= token_q[i]);
  end

endmodule

bind rn_sched_part rn_sched_part_fv_props #(
    .PART_CLASS (PART_CLASS),
    .NUM_ENTRIES(NUM_ENTRIES),
    .NUM_SRC    (NUM_SRC)
) u_fv_props (
    .clk               (clk),
    .rst_n             (rst_n),
    .rob_all_flush     (rob_all_flush),
    .rcv_all_kill_mask (rcv_all_kill_mask),
    .rcv_all_clear_mask(rcv_all_clear_mask),
    .rpl_all_cancel    (rpl_all_cancel),
    .rpl_all_confirm   (rpl_all_confirm),
    .rpl_prt_epoch     (rpl_prt_epoch),
    .wkup_bus          (wkup_bus),
    .dsp_prt_write     (dsp_prt_write),
    .port_prt_open     (port_prt_open),
    .port_prt_release  (port_prt_release),
    .port_prt_revert   (port_prt_revert),
    .port_prt_hold     (port_prt_hold),
    .prf_prt_scrub_notice(prf_prt_scrub_notice),
    .prf_prt_fp_scrub_notice(prf_prt_fp_scrub_notice),
    .prt_port_sel      (prt_port_sel),
    .prt_bus_launch    (prt_bus_launch),
    .prt_dsp_valid_vec (prt_dsp_valid_vec),
    .prt_dsp_thread_count(prt_dsp_thread_count),
    .prt_rpl_kept_count(prt_rpl_kept_count),
    .prt_rpl_fresh     (prt_rpl_fresh),
    .ent_issued_q      (ent_issued_q),
    .ent_own_epoch_q   (ent_own_epoch_q),
    .ent_epoch_hit_q   (ent_epoch_hit_q),
    .ent_kept_q        (ent_kept_q),
    .ent_br_mask_q     (ent_br_mask_q),
    .src_tag_q         (src_tag_q),
    .src_ready_q       (src_ready_q),
    .src_shadow_q      (src_shadow_q)
);
