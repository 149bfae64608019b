// Load tracker, read epochs, cancel and confirm vectors, scrub requests of both files.
module rn_replay
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,

    input  sel_t           [1:0] prt_rpl_agu_sel,
    input  logic           [1:0] agu_rpl_reserve,
    input  ent_count_t     [1:0] prt_rpl_kept_count,
    input  logic           [1:0] prt_rpl_fresh,
    input  logic           [1:0] agu_rpl_slot_req,
    input  thread_t        [1:0] agu_rpl_slot_thread,
    output ld_slot_grant_t [1:0] rpl_agu_slot_grant,
    input  ld_resolve_t    [1:0] agu_rpl_resolve,
    output logic           [1:0] rpl_agu_load_open,

    input  err_event_t [NUM_PARTS-1:0] port_rpl_err,
    output scrub_req_t                 rpl_prf_scrub_req,
    input  logic                       prf_rpl_scrub_ready,
    output scrub_req_t                 rpl_fprf_scrub_req,
    input  logic                       fprf_rpl_scrub_ready,

    output epoch_t  rpl_prt_epoch,
    output shadow_t rpl_all_cancel,
    output shadow_t rpl_all_confirm
);

  localparam int NUM_CAND = MAX_SRC * NUM_PARTS;

  typedef logic [NUM_LD_TRACK-1:0] slot_vec_t;

  function automatic slot_vec_t lowest_slot(slot_vec_t slots);
    slot_vec_t pick;
    pick = '0;
    for (int i = NUM_LD_TRACK - 1; i >= 0; i--) begin
      if (slots[i]) begin
        pick = '0;
        pick[i] = 1'b1;
      end
    end
    return pick;
  endfunction

  function automatic ld_slot_t slot_index(slot_vec_t onehot);
    ld_slot_t index;
    index = '0;
    for (int i = 0; i < NUM_LD_TRACK; i++) begin
      if (onehot[i]) begin
        index |= ld_slot_t'(i);
      end
    end
    return index;
  endfunction

  // SLOT ALLOCATION
  // held_q[0..2] are the slots granted one, two and three cycles ago. A slot granted in A+1 is
  // resolved in A+4 and can be granted again in A+5.
  slot_vec_t [2:0] held_q;
  slot_vec_t       slot_free;
  slot_vec_t       first_free;
  slot_vec_t       second_free;
  slot_vec_t       grant_vec0;
  slot_vec_t       grant_vec1;
  slot_vec_t       offer1;

  assign slot_free                   = ~(held_q[0] | held_q[1] | held_q[2]);
  assign first_free                  = lowest_slot(slot_free);
  assign second_free                 = lowest_slot(slot_free & ~first_free);
  assign offer1                      = agu_rpl_slot_req[0] ? second_free : first_free;
  assign grant_vec0                  = agu_rpl_slot_req[0] ? first_free : '0;
  assign grant_vec1                  = agu_rpl_slot_req[1] ? offer1 : '0;

  assign rpl_agu_slot_grant[0].valid = |grant_vec0;
  assign rpl_agu_slot_grant[0].slot  = slot_index(grant_vec0);
  assign rpl_agu_slot_grant[1].valid = |grant_vec1;
  assign rpl_agu_slot_grant[1].slot  = slot_index(grant_vec1);

  // SLOT THREADS
  // A flush of one thread frees that thread's slots at the end of its cycle, as if their
  // loads had been resolved. A grant in the flush cycle of its own thread is not held
  // either, as under the full flush.
  thread_t   [NUM_LD_TRACK-1:0] slot_thread_q;
  slot_vec_t                    slot_flushed;
  slot_vec_t                    grant_held;

  always_comb begin
    for (int s = 0; s < NUM_LD_TRACK; s++) begin
      slot_flushed[s] = thread_flushed(rob_all_flush, slot_thread_q[s]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_thread_q <= '0;
    end else begin
      for (int s = 0; s < NUM_LD_TRACK; s++) begin
        if (grant_vec0[s]) slot_thread_q[s] <= thread_of(agu_rpl_slot_thread[0]);
        else if (grant_vec1[s]) slot_thread_q[s] <= thread_of(agu_rpl_slot_thread[1]);
      end
    end
  end

  assign grant_held = (thread_flushed(
      rob_all_flush, agu_rpl_slot_thread[0]
  ) ? '0 : grant_vec0) | (thread_flushed(
      rob_all_flush, agu_rpl_slot_thread[1]
  ) ? '0 : grant_vec1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= {held_q[1] & ~slot_flushed, held_q[0] & ~slot_flushed, grant_held};
    end
  end

  // SLOT CONFIRM AND CANCEL
  slot_vec_t slot_cancel_next;
  slot_vec_t slot_confirm_next;
  slot_vec_t slot_cancel_q;
  slot_vec_t slot_confirm_q;

  always_comb begin
    slot_cancel_next  = '0;
    slot_confirm_next = '0;
    for (int p = 0; p < 2; p++) begin
      if (agu_rpl_resolve[p].valid) begin
        if (agu_rpl_resolve[p].outcome == LD_HIT) begin
          slot_confirm_next[agu_rpl_resolve[p].slot] = 1'b1;
        end else begin
          slot_cancel_next[agu_rpl_resolve[p].slot] = 1'b1;
        end
      end
    end
  end

  // The outcome of a flushed thread's load is dropped, because its slot is free again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_cancel_q  <= '0;
      slot_confirm_q <= '0;
    end else begin
      slot_cancel_q  <= slot_cancel_next & ~slot_flushed;
      slot_confirm_q <= slot_confirm_next & ~slot_flushed;
    end
  end

  // LOAD BUDGET
  // Every load selected in the last three cycles is charged, whether or not it takes a slot
  // later. A corrected load takes its slot one cycle late and is charged in its select cycle
  // and again in the next. This cycle's selects arrive late, so both thresholds are formed
  // for every count of them and the selects choose one pair.
  //
  // A flushed thread's loads never take a slot, so their charges are dropped in the flush
  // cycle. The partition grants no entry of a thread in its flush cycle.
  //
  // A load squashed in A+1 for a single-bit base error is charged once more there, so the
  // budget of the next cycle keeps a slot for its corrected reissue. The partition grants that
  // reissue in the next cycle without the budget. The port drops the charge of a flushed load.
  //
  // A load that a read-epoch cancel returned to waiting keeps its charge in its partition's
  // count for five cycles at most, and the partition grants it without the budget.
  logic [1:0] load_sel;  // loads selected now, corrected ones included
  logic [1:0] fix_sel;
  thread_t [1:0] sel_thread;
  logic [1:0] load_sel_q[2];  // one and two cycles ago
  logic [1:0] fix_sel_q[3];  // one to three cycles ago
  thread_t [1:0] sel_thread_q[3];
  logic [1:0] load_kept[2];
  logic [1:0] fix_kept[3];
  logic [2:0] one_left;
  logic [2:0] two_left;
  logic budget_one_q;
  logic budget_two_q;
  logic swap_q;

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      sel_thread[g] = thread_of(prt_rpl_agu_sel[g].thread);
      load_sel[g] = prt_rpl_agu_sel[g].valid && prt_rpl_agu_sel[g].kind.is_load;
      fix_sel[g] = load_sel[g] && prt_rpl_agu_sel[g].fix;
    end
  end

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      for (int k = 0; k < 2; k++) begin
        load_kept[k][g] = load_sel_q[k][g] && !thread_flushed(rob_all_flush, sel_thread_q[k][g]);
      end
      for (int k = 0; k < 3; k++) begin
        fix_kept[k][g] = fix_sel_q[k][g] && !thread_flushed(rob_all_flush, sel_thread_q[k][g]);
      end
    end
  end

  always_comb begin
    int left;
    left = NUM_LD_TRACK - $countones(load_kept[0]) - $countones(load_kept[1]) -
        $countones(fix_kept[0]) - $countones(fix_kept[1]) - $countones(fix_kept[2]) -
        $countones(agu_rpl_reserve) - int'(prt_rpl_kept_count[0]) - int'(prt_rpl_kept_count[1]);
    for (int n = 0; n < 3; n++) begin
      one_left[n] = left - n >= 1;
      two_left[n] = left - n >= 2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_sel_q   <= '{default: '0};
      fix_sel_q    <= '{default: '0};
      sel_thread_q <= '{default: '0};
      budget_one_q <= 1'b1;
      budget_two_q <= 1'b1;
      swap_q       <= 1'b0;
    end else begin
      swap_q          <= !swap_q;
      load_sel_q[0]   <= load_sel;
      load_sel_q[1]   <= load_kept[0];
      fix_sel_q[0]    <= fix_sel;
      fix_sel_q[1]    <= fix_kept[0];
      fix_sel_q[2]    <= fix_kept[1];
      sel_thread_q[0] <= sel_thread;
      sel_thread_q[1] <= sel_thread_q[0];
      sel_thread_q[2] <= sel_thread_q[1];
      unique case (load_sel)
        2'b00: begin
          budget_one_q <= one_left[0];
          budget_two_q <= two_left[0];
        end
        2'b11: begin
          budget_one_q <= one_left[2];
          budget_two_q <= two_left[2];
        end
        default: begin
          budget_one_q <= one_left[1];
          budget_two_q <= two_left[1];
        end
      endcase
    end
  end

  // The port with the lower threshold alternates every cycle, so a load stream on one port
  // cannot keep the other port below its threshold. A port whose partition holds a load that a
  // read-epoch cancel returned gets the lower threshold, for five cycles at most.
  logic port1_low;

  always_comb begin
    unique case (prt_rpl_fresh)
      2'b01:   port1_low = 1'b0;
      2'b10:   port1_low = 1'b1;
      default: port1_low = swap_q;
    endcase
  end

  assign rpl_agu_load_open[0] = port1_low ? budget_two_q : budget_one_q;
  assign rpl_agu_load_open[1] = port1_low ? budget_one_q : budget_two_q;

  // READ EPOCHS
  epoch_t epoch_q;
  epoch_t epoch_due;
  logic   alu_replay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= epoch_t'(1);
    end else begin
      epoch_q <= {epoch_q[NUM_EPOCHS-2:0], epoch_q[NUM_EPOCHS-1]};
    end
  end

  assign rpl_prt_epoch = epoch_q;

  // The epoch of S is the one after the current epoch in S+3.
  assign epoch_due = {epoch_q[NUM_EPOCHS-2:0], epoch_q[NUM_EPOCHS-1]};

  // Only a normal-path replay reverts its op, so only that cancels the epoch. An op of a
  // thread flushed on its own cancels nothing, because every op that read its result is
  // flushed with it, and the other thread's ops of that select cycle need not reissue. A
  // full flush clears every holder of the epoch and leaves the cancel as it was.
  thread_vec_t thread_only_flush;

  assign thread_only_flush = all_flushed(rob_all_flush) ? '0 : rob_all_flush;

  always_comb begin
    alu_replay = 1'b0;
    for (int a = 0; a < NUM_ALU; a++) begin
      alu_replay |= port_rpl_err[a].valid && port_rpl_err[a].replay &&
          !thread_flushed(thread_only_flush, port_rpl_err[a].thread);
    end
  end

  assign rpl_all_cancel  = {alu_replay ? epoch_due : epoch_t'(0), slot_cancel_q};
  assign rpl_all_confirm = {alu_replay ? epoch_t'(0) : epoch_due, slot_confirm_q};

  // SCRUB CANDIDATES
  // Every source named with a single-bit error, whatever the kind of its event. Each
  // file's queue takes the registers of its own class.
  logic  [NUM_CAND-1:0] cand_valid;
  preg_t [NUM_CAND-1:0] cand_tag;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int s = 0; s < MAX_SRC; s++) begin
        cand_valid[MAX_SRC*p+s] = port_rpl_err[p].valid && port_rpl_err[p].single_valid[s];
        cand_tag[MAX_SRC*p+s]   = port_rpl_err[p].single_tag[s];
      end
    end
  end

  rn_scrub_queue #(
      .FP_FILE (1'b0),
      .NUM_REGS(NUM_PREGS),
      .NUM_CAND(NUM_CAND)
  ) u_int_queue (
      .clk                (clk),
      .rst_n              (rst_n),
      .err_que_valid      (cand_valid),
      .err_que_tag        (cand_tag),
      .que_prf_scrub_req  (rpl_prf_scrub_req),
      .prf_que_scrub_ready(prf_rpl_scrub_ready)
  );

  rn_scrub_queue #(
      .FP_FILE (1'b1),
      .NUM_REGS(NUM_FP_PREGS),
      .NUM_CAND(NUM_CAND)
  ) u_fp_queue (
      .clk                (clk),
      .rst_n              (rst_n),
      .err_que_valid      (cand_valid),
      .err_que_tag        (cand_tag),
      .que_prf_scrub_req  (rpl_fprf_scrub_req),
      .prf_que_scrub_ready(fprf_rpl_scrub_ready)
  );

endmodule
