// Scheduler partition: CAM wakeup, age-matrix select, issued state and release.
module rn_sched_part
  import rn_pkg::*;
#(
    parameter int        PART_ID          = 0,
    parameter op_class_e PART_CLASS       = CLASS_ALU,
    parameter int        NUM_ENTRIES      = 24,
    parameter int        NUM_SRC          = 2,
    parameter int        NUM_FLUSH_GROUPS = (NUM_ENTRIES + FLUSH_GROUP - 1) / FLUSH_GROUP
) (
    input logic clk,
    input logic rst_n,

    input thread_vec_t                        rob_all_flush,
    input thread_vec_t [NUM_FLUSH_GROUPS-1:0] rob_ent_flush,       // one copy per group of entries
    input br_mask_t                           rcv_all_kill_mask,
    input br_mask_t                           rcv_all_clear_mask,
    input shadow_t                            rpl_all_cancel,
    input shadow_t                            rpl_all_confirm,
    input epoch_t                             rpl_prt_epoch,
    input bus_t        [         NUM_BUS-1:0] wkup_bus,

    input ent_write_t [DISPATCH_WIDTH-1:0] dsp_prt_write,

    input port_open_t          port_prt_open,
    input ent_release_t  [1:0] port_prt_release,
    input ent_revert_t   [1:0] port_prt_revert,
    input ent_hold_t           port_prt_hold,
    input scrub_notice_t       prf_prt_scrub_notice,
    input scrub_notice_t       prf_prt_fp_scrub_notice,

    output sel_t prt_port_sel,
    output bus_t prt_bus_launch,
    output bus_t [NUM_BUS_COPIES-1:1] prt_bus_launch_copy,  // copies of the launch for other loads
    output logic [MAX_ENTRIES-1:0] prt_dsp_valid_vec,
    output logic [ENT_IDX_W:0] prt_dsp_free_count,
    output ent_count_t [NUM_THREADS-1:0] prt_dsp_thread_count,
    output ent_count_t prt_rpl_kept_count,  // waiting loads that keep their budget charge
    output logic prt_rpl_fresh  // a load returned by an epoch cancel waits
);

  localparam bit IS_ALU = (PART_CLASS == CLASS_ALU);
  localparam shadow_t EPOCH_MASK = shadow_t'({NUM_EPOCHS{1'b1}}) << EPOCH_LSB;

  if (NUM_SRC < 2 || NUM_SRC > MAX_SRC) begin : g_bad_sources
    $error("rn_sched_part: NUM_SRC must be 2 or 3");
  end

  // Fields written once by dispatch and only read afterwards
  typedef struct packed {
    preg_t    dest_tag;
    rob_idx_t rob_idx;
    logic     part;
    op_kind_t kind;
  } ent_fixed_t;

  // ENTRY STATE
  logic [NUM_ENTRIES-1:0] ent_valid_q;
  logic [NUM_ENTRIES-1:0] ent_issued_q;
  thread_t [NUM_ENTRIES-1:0] ent_thread_q;
  epoch_t [NUM_ENTRIES-1:0] ent_own_epoch_q;  // epoch of an issued ALU op
  logic [NUM_ENTRIES-1:0] ent_epoch_hit_q;  // read-epoch cancel since the last grant or write
  logic [NUM_ENTRIES-1:0] ent_kept_q;  // load returned to waiting by an epoch cancel, still charged
  br_mask_t [NUM_ENTRIES-1:0] ent_br_mask_q;
  ent_fixed_t [NUM_ENTRIES-1:0] ent_fixed_q;
  preg_t [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_tag_q;
  logic [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_ready_q;
  logic [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_fix_q;  // reissue on the corrected path
  logic [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_scrubbed_once_q;  // a scrub notice has acted on it
  shadow_t [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_shadow_q;  // zero while not ready
  logic fix_only_q;  // last grant took the corrected path

  logic [NUM_ENTRIES-1:0] ent_valid_d;
  logic [NUM_ENTRIES-1:0] ent_issued_d;
  epoch_t [NUM_ENTRIES-1:0] ent_own_epoch_d;
  logic [NUM_ENTRIES-1:0] ent_epoch_hit_d;
  br_mask_t [NUM_ENTRIES-1:0] ent_br_mask_d;
  logic [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_ready_d;
  logic [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_fix_d;
  logic [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_scrubbed_once_d;
  shadow_t [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_shadow_d;
  logic [NUM_ENTRIES-1:0] ent_state_en;
  logic [NUM_ENTRIES-1:0] ent_thread_flush;  // its thread flushed
  logic [NUM_ENTRIES-1:0] ent_flush;  // valid and its thread flushed

  // DISPATCH WRITE DECODE
  logic [NUM_ENTRIES-1:0] dsp_write_en;
  ent_init_t [NUM_ENTRIES-1:0] dsp_write_data;
  logic [NUM_ENTRIES-1:0] dsp_write_live;
  logic [DISPATCH_WIDTH-1:0] dsp_write_valid;
  logic [DISPATCH_WIDTH-1:0] dsp_write_killed;
  logic [DISPATCH_WIDTH-1:0] dsp_write_flushed;
  logic [DISPATCH_WIDTH-1:0] dsp_write_kept;
  thread_t [DISPATCH_WIDTH-1:0] dsp_write_thread;
  ent_idx_t [DISPATCH_WIDTH-1:0] dsp_write_idx;

  // Dispatch writes the data of an op killed or flushed in its write cycle, and
  // only the valid bit takes the kill or flush, so that no write enable waits on them.
  // No two slots name one entry, so the slots are merged by AND-OR rather than
  // by a chain of muxes in slot order.
  logic [DISPATCH_WIDTH-1:0][NUM_ENTRIES-1:0] dsp_write_hit;

  always_comb begin
    dsp_write_en   = '0;
    dsp_write_live = '0;
    dsp_write_data = '0;
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      dsp_write_valid[k]  = dsp_prt_write[k].valid;
      dsp_write_idx[k]    = dsp_prt_write[k].idx;
      dsp_write_killed[k] = br_killed(dsp_prt_write[k].ent.br_mask, rcv_all_kill_mask);
      dsp_write_thread[k] = thread_of(dsp_prt_write[k].ent.thread);
      dsp_write_flushed[k] = thread_flushed(rob_all_flush, dsp_write_thread[k]);
      dsp_write_kept[k] = dsp_write_valid[k] & ~dsp_write_killed[k] & ~dsp_write_flushed[k];
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        dsp_write_hit[k][i] = dsp_prt_write[k].valid && (int'(dsp_prt_write[k].idx) == i);
        dsp_write_en[i] = dsp_write_en[i] | dsp_write_hit[k][i];
        dsp_write_live[i] = dsp_write_live[i] | (dsp_write_hit[k][i] & dsp_write_kept[k]);
        dsp_write_data[i] = dsp_write_data[i] |
            (dsp_prt_write[k].ent & {$bits(ent_init_t) {dsp_write_hit[k][i]}});
      end
    end
  end

  // Sources of a write by position
  src_state_t [NUM_ENTRIES-1:0][NUM_SRC-1:0] dsp_write_src;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      dsp_write_src[i][0] = dsp_write_data[i].src1;
      dsp_write_src[i][1] = dsp_write_data[i].src2;
      if (NUM_SRC > 2) dsp_write_src[i][NUM_SRC-1] = dsp_write_data[i].src3;
    end
  end

  // RELEASE AND REVERT DECODE
  logic [NUM_ENTRIES-1:0]              release_hit;
  logic [NUM_ENTRIES-1:0]              revert_hit;
  logic [NUM_ENTRIES-1:0][NUM_SRC-1:0] revert_fix;

  always_comb begin
    release_hit = '0;
    revert_hit  = '0;
    revert_fix  = '0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      for (int c = 0; c < 2; c++) begin
        if (port_prt_release[c].valid && (int'(port_prt_release[c].idx) == i)) begin
          release_hit[i] = 1'b1;
        end
        if (port_prt_revert[c].valid && (int'(port_prt_revert[c].idx) == i)) begin
          revert_hit[i] = 1'b1;
          revert_fix[i] = revert_fix[i] | port_prt_revert[c].fix[NUM_SRC-1:0];
        end
      end
    end
  end

  // DUE LOADS
  // A load squashed in A + 1 for a single-bit base error is reverted with its fix bit,
  // and in the next cycle it is selected without the budget, because the tracker charged
  // it once more in the squash cycle. Only that revert carries fix bits on a load port.
  logic [NUM_ENTRIES-1:0] ent_due_q;

  if (PART_CLASS == CLASS_AGU) begin : g_due
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ent_due_q <= '0;
      end else begin
        for (int i = 0; i < NUM_ENTRIES; i++) ent_due_q[i] <= |revert_fix[i];
      end
    end
  end else begin : g_no_due
    assign ent_due_q = '0;
  end

  // SCRUB NOTICE AND HOLD
  // A scrub write of a source's register clears its fix bit at the end of the cycle, and
  // the source counts as plain in this cycle's pick already, because its read in the next
  // cycle finds the written word. The notice and the hold come from flops, so their
  // compares sit beside the CAM compare and add no depth to the wakeup-select loop.
  // A notice acts on a source only once per dispatch write, by taking its fix bit or by
  // meeting it in flight, where its port may drop that fix bit at the revert. A bit that
  // flips again after every scrub would otherwise send the entry back to the plain path
  // each time, and it would never complete. Each file has its own scrub engine, and the
  // class bit in the tags keeps the two notices apart.
  logic [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_scrubbed;
  logic [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_fix_sc;  // fix bits that this cycle's pick sees
  logic [NUM_ENTRIES-1:0]              ent_held;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        src_scrubbed[i][s] = ((prf_prt_scrub_notice.valid &&
            (prf_prt_scrub_notice.tag == src_tag_q[i][s])) || (prf_prt_fp_scrub_notice.valid &&
            (prf_prt_fp_scrub_notice.tag == src_tag_q[i][s]))) && !src_scrubbed_once_q[i][s];
      end
      src_fix_sc[i] = src_fix_q[i] & ~src_scrubbed[i];
      ent_held[i]   = port_prt_hold.valid && (int'(port_prt_hold.idx) == i);
    end
  end

  // WAKEUP
  // A bus whose shadow meets this cycle's cancel wakes nobody. When that cancel is a
  // read epoch's, the sources it names still mark their entries urgent, because they
  // are dependents the error returned to waiting before their first grant.
  logic [NUM_BUS-1:0] bus_live;
  logic [NUM_BUS-1:0] bus_epoch_dead;

  always_comb begin
    for (int b = 0; b < NUM_BUS; b++) begin
      bus_live[b] = wkup_bus[b].valid & ~shadow_hit(wkup_bus[b].shadow, rpl_all_cancel);
      bus_epoch_dead[b] = wkup_bus[b].valid &
          shadow_hit(wkup_bus[b].shadow & EPOCH_MASK, rpl_all_cancel);
    end
  end

  logic    [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_wake;
  logic    [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_epoch_dead;  // named by a bus the epoch cancel stops
  shadow_t [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_wake_shadow;
  logic    [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_cancel;
  logic    [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_ready_sc;
  shadow_t [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_shadow_sc;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        src_wake[i][s]        = 1'b0;
        src_epoch_dead[i][s]  = 1'b0;
        src_wake_shadow[i][s] = '0;
        for (int b = 0; b < NUM_BUS; b++) begin
          if (bus_live[b] && (wkup_bus[b].tag == src_tag_q[i][s])) begin
            src_wake[i][s]        = 1'b1;
            src_wake_shadow[i][s] = src_wake_shadow[i][s] | wkup_bus[b].shadow;
          end
          if (bus_epoch_dead[b] && (wkup_bus[b].tag == src_tag_q[i][s])) begin
            src_epoch_dead[i][s] = 1'b1;
          end
        end

        src_cancel[i][s]   = shadow_hit(src_shadow_q[i][s], rpl_all_cancel);
        src_ready_sc[i][s] = src_wake[i][s] | (src_ready_q[i][s] & ~src_cancel[i][s]);
        if (src_wake[i][s]) begin
          src_shadow_sc[i][s] = shadow_confirmed(src_wake_shadow[i][s], rpl_all_confirm);
        end else if (src_cancel[i][s]) begin
          src_shadow_sc[i][s] = '0;
        end else begin
          src_shadow_sc[i][s] = shadow_confirmed(src_shadow_q[i][s], rpl_all_confirm);
        end
      end
    end
  end

  // ELIGIBILITY AND URGENCY
  // The cancel test takes the shadows held at the start of the cycle, own epoch included.
  // The fix bits, the closed cycle after a corrected grant and the hold of an entry whose
  // fix bits are written in this cycle add one AND term each and no depth to the
  // wakeup-select loop. The kill of this cycle is left out because it arrives too late
  // for the pick. A killed entry can still be granted, and its port drops it in RR.
  // An entry is urgent while it has fix bits or a read-epoch cancel has hit it since its
  // last grant. Both come from flops and the scrub compare, so the urgent vector settles
  // beside the CAM.
  logic    [NUM_ENTRIES-1:0] ent_fix;
  logic    [NUM_ENTRIES-1:0] ent_urgent;
  logic    [NUM_ENTRIES-1:0] ent_cancel;
  logic    [NUM_ENTRIES-1:0] ent_epoch_cancel;
  logic    [NUM_ENTRIES-1:0] ent_killed;
  logic    [NUM_ENTRIES-1:0] ent_port_open;
  logic    [NUM_ENTRIES-1:0] ent_path_open;
  logic    [NUM_ENTRIES-1:0] ent_eligible_sc;
  shadow_t [NUM_ENTRIES-1:0] ent_shadow_start;
  shadow_t [NUM_ENTRIES-1:0] ent_shadow_sc;
  shadow_t [NUM_ENTRIES-1:0] ent_shadow_sel;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      ent_fix[i] = |src_fix_sc[i];
      ent_path_open[i] = ent_fix[i] | ~fix_only_q;
      ent_shadow_start[i] = '0;
      for (int s = 0; s < NUM_SRC; s++)
      ent_shadow_start[i] = ent_shadow_start[i] | src_shadow_q[i][s];
      ent_shadow_start[i][EPOCH_LSB+:NUM_EPOCHS] =
          ent_shadow_start[i][EPOCH_LSB+:NUM_EPOCHS] | ent_own_epoch_q[i];
      ent_cancel[i] = shadow_hit(ent_shadow_start[i], rpl_all_cancel);
      ent_epoch_cancel[i] = shadow_hit(ent_shadow_start[i] & EPOCH_MASK, rpl_all_cancel) |
          (|src_epoch_dead[i]);
      ent_urgent[i] = ent_fix[i] | ent_epoch_hit_q[i];
      ent_killed[i] = br_killed(ent_br_mask_q[i], rcv_all_kill_mask);
      ent_thread_flush[i] = thread_flushed(rob_ent_flush[i/FLUSH_GROUP], ent_thread_q[i]);
      ent_flush[i] = ent_valid_q[i] & ent_thread_flush[i];

      unique case (PART_CLASS)
        CLASS_MDU, CLASS_FP: begin
          if (ent_fixed_q[i].kind.is_mul) begin
            ent_port_open[i] = ent_fix[i] ? port_prt_open.mul_fix_open : port_prt_open.mul_open;
          end else if (ent_fixed_q[i].kind.is_div) begin
            ent_port_open[i] = port_prt_open.div_open;
          end else begin
            ent_port_open[i] = port_prt_open.any_open;
          end
        end
        CLASS_AGU: begin
          if (!ent_fixed_q[i].kind.is_load) begin
            ent_port_open[i] = port_prt_open.any_open;
          end else if (ent_fix[i]) begin
            ent_port_open[i] = (port_prt_open.load_budget_open | ent_due_q[i] | ent_kept_q[i]) &
                port_prt_open.load_fix_pass;
          end else if (ent_epoch_hit_q[i]) begin
            ent_port_open[i] = (port_prt_open.load_budget_open | ent_kept_q[i]) &
                port_prt_open.load_urgent_pass;
          end else begin
            ent_port_open[i] = port_prt_open.load_open;
          end
        end
        default: ent_port_open[i] = port_prt_open.any_open;
      endcase

      ent_eligible_sc[i] = ent_valid_q[i] & ~ent_issued_q[i] & (&src_ready_sc[i]) &
          ent_path_open[i] & ~ent_cancel[i] & ~ent_flush[i] & ent_port_open[i] & ~ent_held[i];

      // A plain ALU op adds this cycle's read epoch, a corrected one adds none
      ent_shadow_sc[i] = '0;
      for (int s = 0; s < NUM_SRC; s++) ent_shadow_sc[i] = ent_shadow_sc[i] | src_shadow_sc[i][s];
      ent_shadow_sel[i] = ent_shadow_sc[i];
      if (IS_ALU && !ent_fix[i]) begin
        ent_shadow_sel[i][EPOCH_LSB+:NUM_EPOCHS] = ent_shadow_sc[i][EPOCH_LSB+:NUM_EPOCHS] |
            rpl_prt_epoch;
      end
    end
  end

  // AGE-MATRIX SELECT
  // The oldest eligible urgent entry wins, and the oldest eligible entry when none is urgent
  logic [NUM_ENTRIES-1:0] ent_grant_sc;

  rn_age_matrix #(
      .NUM_ENTRIES(NUM_ENTRIES),
      .NUM_WRITES (DISPATCH_WIDTH),
      .IDX_W      (ENT_IDX_W)
  ) u_age (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid_vec(ent_valid_q),
      .wr_valid (dsp_write_valid),
      .wr_idx   (dsp_write_idx),
      .urgent   (ent_urgent),
      .request  (ent_eligible_sc),
      .grant    (ent_grant_sc)
  );

  // GRANT MUX
  // The launch kind of an ALU grant is a mux of flop bits like the fix flag, so the
  // bus valid needs no tag compare after the mux. A grant is never of a flushed thread
  // and its select shadow never meets the cancel, because eligibility and wakeup rule
  // both out, so the ports need no test of either after the grant. The read epoch of a
  // plain ALU grant is the current one, which the tracker never cancels. A source whose
  // shadow is not yet resolved is marked, because a squashed check must leave its word.
  // The spent notice bits go with the grant from their flops.
  sel_t                                sel_sc;
  logic [NUM_ENTRIES-1:0]              ent_has_dest;
  logic [NUM_ENTRIES-1:0][NUM_SRC-1:0] src_spec_sc;  // shadow left after this cycle's confirm
  logic                                sel_launch_plain;
  logic                                sel_launch_late;

  always_comb begin
    sel_sc           = '0;
    sel_sc.valid     = |ent_grant_sc;
    sel_launch_plain = 1'b0;
    sel_launch_late  = 1'b0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      ent_has_dest[i] = ent_fixed_q[i].dest_tag != '0;
      for (int s = 0; s < NUM_SRC; s++) src_spec_sc[i][s] = src_shadow_sc[i][s] != '0;
      if (ent_grant_sc[i]) begin
        sel_sc.idx = sel_sc.idx | ENT_IDX_W'(i);
        sel_sc.src1_tag = sel_sc.src1_tag | src_tag_q[i][0];
        sel_sc.src2_tag = sel_sc.src2_tag | src_tag_q[i][1];
        if (NUM_SRC > 2) sel_sc.src3_tag = sel_sc.src3_tag | src_tag_q[i][NUM_SRC-1];
        sel_sc.dest_tag = sel_sc.dest_tag | ent_fixed_q[i].dest_tag;
        sel_sc.rob_idx = sel_sc.rob_idx | ent_fixed_q[i].rob_idx;
        sel_sc.part = sel_sc.part | ent_fixed_q[i].part;
        sel_sc.br_mask = sel_sc.br_mask | ent_br_mask_q[i];
        sel_sc.shadow = sel_sc.shadow | ent_shadow_sel[i];
        sel_sc.kind = sel_sc.kind | ent_fixed_q[i].kind;
        sel_sc.fix = sel_sc.fix | ent_fix[i];
        sel_sc.src_fix = sel_sc.src_fix | MAX_SRC'(src_fix_sc[i]);
        sel_sc.src_spec = sel_sc.src_spec | MAX_SRC'(src_spec_sc[i]);
        sel_sc.src_scrubbed_once = sel_sc.src_scrubbed_once | MAX_SRC'(src_scrubbed_once_q[i]);
        sel_sc.thread = sel_sc.thread | ent_thread_q[i];
        sel_sc.mul_fix_kept = sel_sc.mul_fix_kept | (ent_fixed_q[i].kind.is_mul & ent_fix[i]);
        sel_launch_plain = sel_launch_plain | (ent_has_dest[i] & ~ent_fix[i]);
        sel_launch_late = sel_launch_late | (ent_has_dest[i] & ent_fix[i]);
      end
    end
  end

  assign prt_port_sel = sel_sc;

  // CLOSED CYCLE
  // The cycle after a corrected grant belongs to its late EX slot, so only another
  // corrected op can be selected in it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_only_q <= 1'b0;
    end else begin
      fix_only_q <= sel_sc.fix;
    end
  end

  // NEXT ENTRY STATE
  // A flush of its own thread beats everything on a valid entry, then comes a
  // dispatch write, then the grant. Dispatch writes free entries only, so the
  // write takes the flush from its own thread field. A killed entry granted in
  // its kill cycle is freed at the end of it like any killed entry.
  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      ent_state_en[i] = ent_valid_q[i] | dsp_write_en[i];

      // valid
      if (ent_flush[i]) begin
        ent_valid_d[i] = 1'b0;
      end else if (dsp_write_en[i]) begin
        ent_valid_d[i] = dsp_write_live[i];
      end else begin
        ent_valid_d[i] = ent_valid_q[i] & ~ent_killed[i] & ~release_hit[i];
      end

      // issued and own epoch
      if (ent_flush[i] || dsp_write_en[i]) begin
        ent_issued_d[i]    = 1'b0;
        ent_own_epoch_d[i] = '0;
      end else if (ent_grant_sc[i]) begin
        ent_issued_d[i]    = 1'b1;
        ent_own_epoch_d[i] = (IS_ALU && !ent_fix[i]) ? rpl_prt_epoch : '0;
      end else if (ent_cancel[i] || revert_hit[i]) begin
        ent_issued_d[i]    = 1'b0;
        ent_own_epoch_d[i] = '0;
      end else begin
        ent_issued_d[i]    = ent_issued_q[i];
        ent_own_epoch_d[i] = ent_own_epoch_q[i] & ~rpl_all_confirm[EPOCH_LSB+:NUM_EPOCHS];
      end

      // The epoch flag lasts for one reissue
      if (ent_flush[i] || dsp_write_en[i] || ent_grant_sc[i]) begin
        ent_epoch_hit_d[i] = 1'b0;
      end else begin
        ent_epoch_hit_d[i] = ent_epoch_hit_q[i] | ent_epoch_cancel[i];
      end

      // branch mask
      if (dsp_write_en[i]) begin
        ent_br_mask_d[i] = dsp_write_data[i].br_mask;
      end else begin
        ent_br_mask_d[i] = br_cleared(ent_br_mask_q[i], rcv_all_clear_mask);
      end

      // Fix bits of a freed entry go stale and are cleared by its next write. The scrub
      // notice that still applies wins over a revert of the same cycle, whose op read the
      // word before it. A notice that meets an issued entry is spent as well, because the
      // port leaves out the fix bit of a source whose scrub wrote in its revert cycle or
      // the one before, and the grant tells the port that it may do so once only.
      if (dsp_write_en[i]) begin
        src_fix_d[i]           = '0;
        src_scrubbed_once_d[i] = '0;
      end else begin
        src_fix_d[i] = (src_fix_q[i] | revert_fix[i]) & ~src_scrubbed[i];
        src_scrubbed_once_d[i] = src_scrubbed_once_q[i] |
            ((src_fix_q[i] | revert_fix[i] | {NUM_SRC{ent_issued_q[i]}}) & src_scrubbed[i]);
      end

      // sources
      if (ent_flush[i]) begin
        src_ready_d[i]  = '0;
        src_shadow_d[i] = '0;
      end else if (dsp_write_en[i]) begin
        for (int s = 0; s < NUM_SRC; s++) begin
          src_ready_d[i][s]  = dsp_write_src[i][s].ready;
          src_shadow_d[i][s] = dsp_write_src[i][s].ready ? dsp_write_src[i][s].shadow : '0;
        end
      end else begin
        src_ready_d[i]  = src_ready_sc[i];
        src_shadow_d[i] = src_shadow_sc[i];
      end
    end
  end

  // RETURNED LOADS
  // A read-epoch cancel reaches a load at most in A, before it takes a tracker slot. The load
  // is fresh for five cycles after the cancel, through the wake cycle of a third-level
  // dependent, and while a load of the partition is fresh the port gets the lower budget
  // threshold. A load that the cancel took back after its grant also keeps that grant's
  // charge while fresh and passes the budget on it. The first charge lasts through the
  // budget of the cycle after the cancel and the kept one enters the next, so the count must
  // not be registered. Both end with the window, because a returned load can also wait for a
  // load that a forwarding replay sent back, which needs the budget.
  if (PART_CLASS == CLASS_AGU) begin : g_returned
    logic [NUM_ENTRIES-1:0]      ent_fresh_q;
    logic [NUM_ENTRIES-1:0][2:0] ent_fresh_age_q;
    logic [NUM_ENTRIES-1:0]      ent_fresh_d;
    logic [NUM_ENTRIES-1:0][2:0] ent_fresh_age_d;
    logic [NUM_ENTRIES-1:0]      ent_kept_d;
    logic [NUM_ENTRIES-1:0]      ent_returned;

    always_comb begin
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        ent_returned[i] = ent_fixed_q[i].kind.is_load & ent_epoch_cancel[i] &
            (~ent_issued_q[i] | ent_cancel[i]);
        if (!ent_valid_d[i] || dsp_write_en[i] || ent_grant_sc[i]) begin
          ent_fresh_d[i]     = 1'b0;
          ent_fresh_age_d[i] = '0;
          ent_kept_d[i]      = 1'b0;
        end else if (ent_returned[i]) begin
          ent_fresh_d[i] = 1'b1;
          ent_fresh_age_d[i] = '0;
          ent_kept_d[i] = ent_kept_q[i] |
              (ent_issued_q[i] & shadow_hit(ent_shadow_start[i] & EPOCH_MASK, rpl_all_cancel));
        end else if (ent_fresh_age_q[i] == 3'd4) begin
          ent_fresh_d[i]     = 1'b0;
          ent_fresh_age_d[i] = '0;
          ent_kept_d[i]      = 1'b0;
        end else begin
          ent_fresh_d[i]     = ent_fresh_q[i];
          ent_fresh_age_d[i] = ent_fresh_age_q[i] + 3'(ent_fresh_q[i]);
          ent_kept_d[i]      = ent_kept_q[i];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ent_fresh_q     <= '0;
        ent_fresh_age_q <= '0;
        ent_kept_q      <= '0;
      end else begin
        ent_fresh_q     <= ent_fresh_d;
        ent_fresh_age_q <= ent_fresh_age_d;
        ent_kept_q      <= ent_kept_d;
      end
    end

    assign prt_rpl_fresh = |ent_fresh_q;
    assign prt_rpl_kept_count = ent_count_t'($countones(ent_kept_q));
  end else begin : g_no_returned
    assign ent_kept_q = '0;
    assign prt_rpl_fresh = 1'b0;
    assign prt_rpl_kept_count = '0;
  end

  // ENTRY REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid_q         <= '0;
      ent_issued_q        <= '0;
      ent_own_epoch_q     <= '0;
      ent_epoch_hit_q     <= '0;
      src_ready_q         <= '0;
      src_fix_q           <= '0;
      src_scrubbed_once_q <= '0;
      src_shadow_q        <= '0;
    end else begin
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        if (ent_state_en[i]) begin
          ent_valid_q[i]         <= ent_valid_d[i];
          ent_issued_q[i]        <= ent_issued_d[i];
          ent_own_epoch_q[i]     <= ent_own_epoch_d[i];
          ent_epoch_hit_q[i]     <= ent_epoch_hit_d[i];
          src_ready_q[i]         <= src_ready_d[i];
          src_fix_q[i]           <= src_fix_d[i];
          src_scrubbed_once_q[i] <= src_scrubbed_once_d[i];
          src_shadow_q[i]        <= src_shadow_d[i];
        end
      end
    end
  end

  // The branch mask needs no reset because kill is gated by valid.
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (ent_state_en[i]) begin
        ent_br_mask_q[i] <= ent_br_mask_d[i];
      end
    end
  end

  // Tags, thread and fixed fields are data, written only by dispatch. The
  // thread needs no reset because every use is gated by valid.
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (dsp_write_en[i]) begin
        ent_thread_q[i] <= thread_of(dsp_write_data[i].thread);
        for (int s = 0; s < NUM_SRC; s++) src_tag_q[i][s] <= dsp_write_src[i][s].tag;
        ent_fixed_q[i].dest_tag <= dsp_write_data[i].dest_tag;
        ent_fixed_q[i].rob_idx  <= dsp_write_data[i].rob_idx;
        ent_fixed_q[i].part     <= dsp_write_data[i].part;
        ent_fixed_q[i].kind     <= dsp_write_data[i].kind;
      end
    end
  end

  // BUS LAUNCH
  // A corrected op launches one cycle late, as if selected then. Its held record
  // takes that cycle's flush of its thread, kill, cancel and confirm like a grant would. The
  // record is loaded every cycle and the clear of its select cycle applied late,
  // to keep enables and gates off the select path.
  if (IS_ALU) begin : g_launch
    logic     late_valid_q;
    preg_t    late_tag_q;
    thread_t  late_thread_q;
    br_mask_t late_br_mask_q;
    br_mask_t late_clear_q;
    br_mask_t late_kill_q;
    shadow_t  late_shadow_q;
    logic     late_live;
    bus_t     launch_d;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        late_valid_q <= 1'b0;
      end else begin
        late_valid_q <= sel_launch_late;
      end
    end

    always_ff @(posedge clk) begin
      late_tag_q     <= sel_sc.dest_tag;
      late_thread_q  <= sel_sc.thread;
      late_br_mask_q <= sel_sc.br_mask;
      late_clear_q   <= rcv_all_clear_mask;
      late_kill_q    <= rcv_all_kill_mask;
      late_shadow_q  <= sel_sc.shadow;
    end

    // The op may have been granted in its own kill cycle, so the kill of the
    // grant cycle is applied here from its flop copy as well.
    assign late_live = late_valid_q & ~thread_flushed(
        rob_all_flush, late_thread_q
    ) & ~br_killed(
        late_br_mask_q, late_kill_q
    ) & ~br_killed(
        br_cleared(late_br_mask_q, late_clear_q), rcv_all_kill_mask
    ) & ~shadow_hit(
        late_shadow_q, rpl_all_cancel
    );

    // The cycle of a late launch has no plain grant
    always_comb begin
      if (late_valid_q) begin
        launch_d.valid  = late_live;
        launch_d.tag    = late_tag_q;
        launch_d.shadow = shadow_confirmed(late_shadow_q, rpl_all_confirm);
      end else begin
        launch_d.valid  = sel_launch_plain;
        launch_d.tag    = sel_sc.dest_tag;
        launch_d.shadow = sel_sc.shadow;
      end
    end

    // Every bus flop has one copy per partition and one each for dispatch and
    // rn_regstat, so that no tag bit drives the CAMs of more than one partition.
    (* keep *) bus_t [NUM_BUS_COPIES-1:0] launch_copy_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        launch_copy_q <= '0;
      end else begin
        launch_copy_q <= {NUM_BUS_COPIES{launch_d}};
      end
    end

    assign prt_bus_launch      = launch_copy_q[0];
    assign prt_bus_launch_copy = launch_copy_q[NUM_BUS_COPIES-1:1];
  end else begin : g_no_launch
    assign prt_bus_launch      = '0;
    assign prt_bus_launch_copy = '0;
  end

  // OCCUPANCY TO DISPATCH
  // The counts are taken per thread from the entries and writes that survive the
  // kill. The two releases then take off at most two from precomputed sums, and
  // the flush of a thread comes last as a mux, because the release and flush
  // arrive late and a popcount behind them was the deepest path of the partition.
  // Dispatch writes free entries only, so entries and writes are counted apart.
  logic       [NUM_ENTRIES-1:0]                  ent_hold;  // valid and not killed
  logic       [NUM_THREADS-1:0][NUM_ENTRIES-1:0] ent_hold_thread;
  logic       [NUM_THREADS-1:0]                  thread_release_one;
  logic       [NUM_THREADS-1:0]                  thread_release_two;
  logic                                          release_one;
  logic                                          release_two;
  ent_count_t [NUM_THREADS-1:0]                  hold_count;
  ent_count_t [NUM_THREADS-1:0]                  kept_count;  // before the flush
  ent_count_t                                    hold_free;
  ent_count_t                                    kept_free;  // free when no thread flushes
  ent_count_t                                    free_count_d;
  ent_count_t                                    free_count_q;
  ent_count_t [NUM_THREADS-1:0]                  thread_count_d;
  ent_count_t [NUM_THREADS-1:0]                  thread_count_q;

  // per-thread counts before release and flush
  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      ent_hold[i] = ent_valid_q[i] & ~ent_killed[i];
    end

    hold_free = ent_count_t'(NUM_ENTRIES);
    for (int t = 0; t < NUM_THREADS; t++) begin
      hold_count[t] = '0;
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        ent_hold_thread[t][i] = ent_hold[i] & (int'(ent_thread_q[i]) == t);
        hold_count[t] = hold_count[t] + ent_count_t'(ent_hold_thread[t][i]);
      end
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        hold_count[t] = hold_count[t] + ent_count_t'(dsp_write_valid[k] && !dsp_write_killed[k] &&
            (int'(dsp_write_thread[k]) == t));
      end
      hold_free = hold_free - hold_count[t];
    end
  end

  // release
  // The second release is counted only when it names another entry than the first.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      thread_release_one[t] = 1'b0;
      thread_release_two[t] = 1'b0;
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        thread_release_one[t] = thread_release_one[t] | (ent_hold_thread[t][i] &
            port_prt_release[0].valid & (int'(port_prt_release[0].idx) == i));
        thread_release_two[t] = thread_release_two[t] | (ent_hold_thread[t][i] &
            port_prt_release[1].valid & (int'(port_prt_release[1].idx) == i) &
            ~(port_prt_release[0].valid & (port_prt_release[0].idx == port_prt_release[1].idx)));
      end
    end
    release_one = |thread_release_one;
    release_two = |thread_release_two;

    for (int t = 0; t < NUM_THREADS; t++) begin
      unique case ({
        thread_release_two[t], thread_release_one[t]
      })
        2'b00:   kept_count[t] = hold_count[t];
        2'b11:   kept_count[t] = hold_count[t] - ent_count_t'(2);
        default: kept_count[t] = hold_count[t] - ent_count_t'(1);
      endcase
    end

    unique case ({
      release_two, release_one
    })
      2'b00:   kept_free = hold_free;
      2'b11:   kept_free = hold_free + ent_count_t'(2);
      default: kept_free = hold_free + ent_count_t'(1);
    endcase
  end

  // flush
  // A flushed thread holds nothing, so the free count follows from the threads
  // that stay.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      thread_count_d[t] = rob_all_flush[t] ? '0 : kept_count[t];
    end
  end

  if (NUM_THREADS == 1) begin : g_free_one
    assign free_count_d = rob_all_flush[0] ? ent_count_t'(NUM_ENTRIES) : kept_free;
  end else begin : g_free_two
    ent_count_t [NUM_THREADS-1:0] alone_free;  // free when only this thread stays

    always_comb begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        unique case ({
          thread_release_two[t], thread_release_one[t]
        })
          2'b00:   alone_free[t] = ent_count_t'(NUM_ENTRIES) - hold_count[t];
          2'b11:   alone_free[t] = ent_count_t'(NUM_ENTRIES + 2) - hold_count[t];
          default: alone_free[t] = ent_count_t'(NUM_ENTRIES + 1) - hold_count[t];
        endcase
      end

      unique case (rob_all_flush[1:0])
        2'b00:   free_count_d = kept_free;
        2'b01:   free_count_d = alone_free[1];
        2'b10:   free_count_d = alone_free[0];
        default: free_count_d = ent_count_t'(NUM_ENTRIES);
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q   <= ent_count_t'(NUM_ENTRIES);
      thread_count_q <= '0;
    end else begin
      free_count_q   <= free_count_d;
      thread_count_q <= thread_count_d;
    end
  end

  assign prt_dsp_free_count   = free_count_q;
  assign prt_dsp_thread_count = thread_count_q;
  assign prt_dsp_valid_vec    = MAX_ENTRIES'(ent_valid_q);

endmodule
