// Load pipeline of an AGU port: tracker slot, outcome, fill, write and completion.
module rn_agu_load
  import rn_pkg::*;
  import rn_agu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,
    input thread_vec_t rob_agu_flush_now,
    input br_mask_t    rcv_all_kill_mask,
    input br_mask_t    rcv_all_clear_mask,
    input shadow_t     rpl_all_cancel,

    input logic      load_valid_a1,  // a load in A+1, killed or not
    input agu_load_t load_a1,

    input  lsu_rsp_t     lsu_agu_rsp,
    input  fill_notice_t lsu_agu_fill_notice,
    output logic         agu_lsu_fill_ready,
    input  fill_data_t   lsu_agu_fill_data,
    input  logic         prf_agu_init_done,

    input logic wbs_agu_fill_open,
    input logic [2:0] wbs_agu_a1_busy,  // bit k: A+1 taken k+1 cycles on
    input logic rpl_agu_load_open,
    output logic agu_rpl_reserve,  // budget charge for the reissue of a squashed load
    output logic agu_rpl_slot_req,
    output thread_t agu_rpl_slot_thread,
    input ld_slot_grant_t rpl_agu_slot_grant,
    output ld_resolve_t agu_rpl_resolve,

    output bus_t                            agu_all_bus,
    output bus_t       [NUM_BUS_COPIES-1:1] agu_all_bus_copy,  // copies of the bus for other loads
    output tag_valid_t                      agu_all_wb_ex,
    output wb_t                             agu_all_wb_r1,
    output wb_t                             agu_all_wb_r2,
    output cmp_t                            agu_rob_ld_cmp,

    output port_open_t   agu_prt_open,
    output ent_release_t agu_prt_release,
    output ent_revert_t  agu_prt_revert
);

  typedef struct packed {
    ent_idx_t idx;
    preg_t    dest_tag;
    rob_idx_t rob_idx;
    logic     part;
    br_mask_t br_mask;
    logic     mcheck;    // answered here, never sent
    ld_slot_t slot;
    thread_t  thread;
  } load_rec_t;

  typedef struct packed {
    preg_t    dest_tag;
    rob_idx_t rob_idx;
    br_mask_t br_mask;
    thread_t  thread;
  } fill_rec_t;

  typedef struct packed {
    logic        from_fill;
    ld_outcome_e outcome;
    logic        mcheck;
    ent_idx_t    idx;
    preg_t       dest_tag;
    rob_idx_t    rob_idx;
    logic        part;
    br_mask_t    br_mask;
    shadow_t     shadow;     // own slot bit of a load
    xdata_t      data;
    thread_t     thread;
  } result_rec_t;

  function automatic shadow_t slot_bit(ld_slot_t slot);
    return shadow_t'(1) << slot;
  endfunction

  // A+1: SLOT
  // A load with a plain single-bit base error was never sent and takes no slot. A load killed
  // in this cycle still takes one and launches its tag, so that the kill stays off the slot
  // pick. Rename cannot give the tag out again before the next cycle.
  logic      load1_killed;
  logic      load1_flushed;
  load_rec_t load_next;

  assign load1_killed = br_killed(load_a1.br_mask, rcv_all_kill_mask);
  assign load1_flushed = thread_flushed(rob_all_flush, load_a1.thread);
  assign agu_rpl_slot_req = load_valid_a1 && !load_a1.replay && !load1_flushed;

  // The squashed load is charged once more, so that the budget of the next cycle holds a slot
  // for its corrected reissue, which the partition then grants without the budget.
  assign agu_rpl_reserve = load_valid_a1 && load_a1.replay && !load1_flushed;
  assign agu_rpl_slot_thread = load_a1.thread;

  always_comb begin
    load_next          = '0;
    load_next.idx      = load_a1.idx;
    load_next.dest_tag = load_a1.dest_tag;
    load_next.rob_idx  = load_a1.rob_idx;
    load_next.part     = load_a1.part;
    load_next.br_mask  = br_cleared(load_a1.br_mask, rcv_all_clear_mask);
    load_next.mcheck   = load_a1.mcheck;
    load_next.slot     = rpl_agu_slot_grant.slot;
    load_next.thread   = load_a1.thread;
  end

  // A+2 AND A+3 LOAD RECORDS
  // A slot stays owed after its load is killed, so slot_valid is kept apart from valid.
  logic      load2_valid_q;
  logic      load2_slot_q;
  load_rec_t load2_q;
  logic      load2_killed;
  logic      load2_flushed;
  logic      load2_live;
  logic      load3_valid_q;
  logic      load3_slot_q;
  load_rec_t load3_q;
  load_rec_t load3_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load2_valid_q <= 1'b0;
      load2_slot_q  <= 1'b0;
    end else begin
      load2_valid_q <= agu_rpl_slot_req && !load1_killed;
      load2_slot_q  <= agu_rpl_slot_req && rpl_agu_slot_grant.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (agu_rpl_slot_req) begin
      load2_q <= load_next;
    end
  end

  assign load2_killed = br_killed(load2_q.br_mask, rcv_all_kill_mask);
  assign load2_flushed = thread_flushed(rob_all_flush, load2_q.thread);
  assign load2_live    = load2_valid_q && !load2_killed && !load2_flushed;

  always_comb begin
    load3_next         = load2_q;
    load3_next.br_mask = br_cleared(load2_q.br_mask, rcv_all_clear_mask);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load3_valid_q <= 1'b0;
      load3_slot_q  <= 1'b0;
    end else begin
      load3_valid_q <= load2_live;
      load3_slot_q  <= load2_slot_q && !load2_flushed;
    end
  end

  always_ff @(posedge clk) begin
    if (load2_slot_q || load2_valid_q) begin
      load3_q <= load3_next;
    end
  end

  // A+3: OUTCOME
  logic        load3_killed;
  logic        load3_flushed;
  logic        load3_live;
  ld_outcome_e load3_outcome;
  logic        load3_hit;

  assign load3_killed = br_killed(load3_q.br_mask, rcv_all_kill_mask);
  assign load3_flushed = thread_flushed(rob_all_flush, load3_q.thread);
  assign load3_live = load3_valid_q && !load3_killed && !load3_flushed;

  // A load removed before this cycle, or one answered here, reports a hit so that its slot is
  // confirmed. The kill of this cycle stays off the outcome. The LSU answers a load killed now,
  // and a miss cancels only the slot bit of killed work.
  assign load3_outcome = (load3_valid_q && !load3_flushed && !load3_q.mcheck) ?
      lsu_agu_rsp.outcome : LD_HIT;
  assign load3_hit = load3_outcome == LD_HIT;

  assign agu_rpl_resolve.valid = load3_slot_q;
  assign agu_rpl_resolve.slot = load3_q.slot;
  assign agu_rpl_resolve.outcome = load3_outcome;

  // FILL NOTICE
  thread_t   notice_thread;
  logic      fill_take;
  logic      fill_live;
  logic      fill1_valid_q;
  fill_rec_t fill1_q;
  logic      fill1_killed;
  logic      fill1_live;
  logic      fill2_valid_q;
  fill_rec_t fill2_q;
  logic      fill2_killed;
  logic      fill2_live;
  fill_rec_t fill_next;
  fill_rec_t fill2_next;

  // Ready looks at the notice's own thread, so a notice of the other thread goes on through
  // both flush cycles.
  assign notice_thread = thread_of(lsu_agu_fill_notice.thread);
  assign agu_lsu_fill_ready = prf_agu_init_done && wbs_agu_fill_open && !thread_flushed(
      rob_all_flush, notice_thread
  ) && !thread_flushed(
      rob_agu_flush_now, notice_thread
  );
  assign fill_take = lsu_agu_fill_notice.valid && agu_lsu_fill_ready;
  assign fill_live = fill_take && !br_killed(lsu_agu_fill_notice.br_mask, rcv_all_kill_mask);

  always_comb begin
    fill_next.dest_tag = lsu_agu_fill_notice.dest_tag;
    fill_next.rob_idx  = lsu_agu_fill_notice.rob_idx;
    fill_next.br_mask  = br_cleared(lsu_agu_fill_notice.br_mask, rcv_all_clear_mask);
    fill_next.thread   = notice_thread;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill1_valid_q <= 1'b0;
      fill2_valid_q <= 1'b0;
    end else begin
      fill1_valid_q <= fill_live;
      fill2_valid_q <= fill1_live;
    end
  end

  assign fill1_killed = br_killed(fill1_q.br_mask, rcv_all_kill_mask);
  assign fill1_live = fill1_valid_q && !fill1_killed && !thread_flushed(
      rob_all_flush, fill1_q.thread
  );
  assign fill2_killed = br_killed(fill2_q.br_mask, rcv_all_kill_mask);
  assign fill2_live = fill2_valid_q && !fill2_killed && !thread_flushed(
      rob_all_flush, fill2_q.thread
  );

  always_comb begin
    fill2_next         = fill1_q;
    fill2_next.br_mask = br_cleared(fill1_q.br_mask, rcv_all_clear_mask);
  end

  always_ff @(posedge clk) begin
    if (fill_live) begin
      fill1_q <= fill_next;
    end
    if (fill1_valid_q) begin
      fill2_q <= fill2_next;
    end
  end

  // LD BUS
  logic load_launch;
  logic fill_launch;
  bus_t bus_next;

  // One copy of the bus per partition, one for dispatch and one for rn_regstat
  (* keep *) bus_t [NUM_BUS_COPIES-1:0] bus_q;

  assign load_launch = agu_rpl_slot_req && rpl_agu_slot_grant.valid && (load_a1.dest_tag != '0);
  assign fill_launch = fill_live && (lsu_agu_fill_notice.dest_tag != '0);

  always_comb begin
    bus_next = '0;
    if (load_launch) begin
      bus_next.valid  = 1'b1;
      bus_next.tag    = load_a1.dest_tag;
      bus_next.shadow = slot_bit(rpl_agu_slot_grant.slot);
    end else if (fill_launch) begin
      bus_next.valid = 1'b1;
      bus_next.tag   = lsu_agu_fill_notice.dest_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_q <= '0;
    end else begin
      bus_q <= {NUM_BUS_COPIES{bus_next}};
    end
  end

  assign agu_all_bus      = bus_q[0];
  assign agu_all_bus_copy = bus_q[NUM_BUS_COPIES-1:1];

  // A+3 / Y+2: DATA AT THE PORT
  logic        result_load_next;
  result_rec_t result_next;

  // A load in A+3 and a fill in Y+2 never meet, because a notice waits while a load is in A+1.
  assign result_load_next = load3_valid_q;

  always_comb begin
    agu_all_wb_ex = '0;
    if (load3_live) begin
      agu_all_wb_ex.valid = load3_hit && (load3_q.dest_tag != '0);
      agu_all_wb_ex.tag   = load3_q.dest_tag;
    end else if (fill2_live) begin
      agu_all_wb_ex.valid = fill2_q.dest_tag != '0;
      agu_all_wb_ex.tag   = fill2_q.dest_tag;
    end
  end

  always_comb begin
    result_next = '0;
    if (result_load_next) begin
      result_next.outcome  = load3_outcome;
      result_next.mcheck   = load3_q.mcheck;
      result_next.idx      = load3_q.idx;
      result_next.dest_tag = load3_q.dest_tag;
      result_next.rob_idx  = load3_q.rob_idx;
      result_next.part     = load3_q.part;
      result_next.br_mask  = br_cleared(load3_q.br_mask, rcv_all_clear_mask);
      result_next.shadow   = load3_slot_q ? slot_bit(load3_q.slot) : '0;
      result_next.data     = load3_q.mcheck ? '0 : lsu_agu_rsp.data;
      result_next.thread   = load3_q.thread;
    end else begin
      result_next.from_fill = 1'b1;
      result_next.outcome   = LD_HIT;
      result_next.dest_tag  = fill2_q.dest_tag;
      result_next.rob_idx   = fill2_q.rob_idx;
      result_next.br_mask   = br_cleared(fill2_q.br_mask, rcv_all_clear_mask);
      result_next.data      = lsu_agu_fill_data.data;
      result_next.thread    = fill2_q.thread;
    end
  end

  logic        result_valid_q;
  result_rec_t result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= load3_live || fill2_live;
    end
  end

  always_ff @(posedge clk) begin
    if (load3_valid_q || fill2_valid_q) begin
      result_q <= result_next;
    end
  end

  // A+4 / Y+3: WRITE, COMPLETION, RELEASE
  logic result_killed;
  logic result_flushed;
  logic result_cancelled;
  logic result_live;
  logic result_write;
  logic result_done;
  logic result_load;

  assign result_killed = br_killed(result_q.br_mask, rcv_all_kill_mask);
  assign result_flushed = thread_flushed(rob_all_flush, result_q.thread);
  assign result_live = result_valid_q && !result_killed && !result_flushed;
  assign result_cancelled = shadow_hit(result_q.shadow, rpl_all_cancel);
  assign result_done = result_live && (result_q.outcome == LD_HIT) && !result_cancelled;
  assign result_load = result_live && !result_q.from_fill;

  // The write enable takes neither the kill nor the flush of its own cycle. Rename cannot give
  // the register out again before the next cycle, so the write of a removed load is never
  // read. A hit is never cancelled on its own slot bit, so the write needs no cancel either.
  assign result_write = result_valid_q && (result_q.outcome == LD_HIT) && (result_q.dest_tag != '0);

  always_comb begin
    agu_all_wb_r1.valid = result_write;
    agu_all_wb_r1.tag   = result_q.dest_tag;
    agu_all_wb_r1.data  = result_q.data;
  end

  always_comb begin
    agu_rob_ld_cmp          = '0;
    agu_rob_ld_cmp.valid    = result_done;
    agu_rob_ld_cmp.rob_idx  = result_q.rob_idx;
    agu_rob_ld_cmp.part     = result_q.part;
    agu_rob_ld_cmp.mcheck   = result_q.mcheck;
    agu_rob_ld_cmp.dest_tag = result_q.dest_tag;
    agu_rob_ld_cmp.data     = result_q.data;
    agu_rob_ld_cmp.thread   = result_q.thread;
  end

  // Release follows the registered outcome, never the cancel.
  always_comb begin
    agu_prt_release.valid = result_load && (result_done || result_q.outcome == LD_MISS);
    agu_prt_release.idx = result_q.idx;

    agu_prt_revert.valid = result_load && (result_q.outcome == LD_REPLAY);
    agu_prt_revert.idx = result_q.idx;
    agu_prt_revert.fix = '0;
  end

  // R2
  // A write that went ahead under a kill or flush is not kept for the bypass.
  logic   r2_valid_q;
  preg_t  r2_tag_q;
  xdata_t r2_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2_valid_q <= 1'b0;
    end else begin
      r2_valid_q <= result_write && !result_killed && !result_flushed;
    end
  end

  always_ff @(posedge clk) begin
    if (result_write) begin
      r2_tag_q  <= result_q.dest_tag;
      r2_data_q <= result_q.data;
    end
  end

  assign agu_all_wb_r2.valid = r2_valid_q;
  assign agu_all_wb_r2.tag   = r2_tag_q;
  assign agu_all_wb_r2.data  = r2_data_q;

  // SELECT CONDITIONS
  // A fill notice that is offered and not taken holds off new loads, so it is taken
  // within four cycles. A notice taken this cycle no longer blocks.
  logic notice_pending;

  assign notice_pending = lsu_agu_fill_notice.valid && !agu_lsu_fill_ready;

  // NOTICE AGE
  // Cycles the offered notice has been refused, up to two. A notice refused for a flush of
  // its thread or killed by this cycle's mask is withdrawn, so the next one is a first offer.
  logic [1:0] notice_age_q;
  logic       notice_withdrawn;

  assign notice_withdrawn = thread_flushed(
      rob_all_flush, notice_thread
  ) || thread_flushed(
      rob_agu_flush_now, notice_thread
  ) || br_killed(
      lsu_agu_fill_notice.br_mask, rcv_all_kill_mask
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notice_age_q <= '0;
    end else if (!notice_pending || notice_withdrawn) begin
      notice_age_q <= '0;
    end else if (notice_age_q != 2'd2) begin
      notice_age_q <= notice_age_q + 2'd1;
    end
  end

  // URGENT PASSES
  // The notice is taken in the first cycle with A+1 free, and the loads already selected
  // always leave one such cycle by four cycles after its first offer. An urgent load may pass
  // it when another free cycle by then remains beside its own A+1, which is four cycles on
  // for a corrected load and three for a plain one. A corrected load passes after the first
  // offer cycle, or when A+1 is free in one of the next three cycles. A plain urgent load is
  // held only one cycle after the first offer, when A+1 is taken in both of the next two.
  always_comb begin
    agu_prt_open = '0;
    agu_prt_open.any_open = 1'b1;
    agu_prt_open.load_open = rpl_agu_load_open && !notice_pending;
    agu_prt_open.load_budget_open = rpl_agu_load_open;
    agu_prt_open.load_fix_pass = !notice_pending || (notice_age_q != 2'd0) || !(&wbs_agu_a1_busy);
    agu_prt_open.load_urgent_pass = !notice_pending || (notice_age_q != 2'd1) ||
        !(&wbs_agu_a1_busy[1:0]);
  end

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = ^{lsu_agu_rsp.valid, lsu_agu_rsp.thread, lsu_agu_fill_data.valid};

endmodule
