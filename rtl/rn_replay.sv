// Load tracker, read epochs, cancel and confirm vectors, scrub requests.
module rn_replay
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,

    input  sel_t           [1:0] prt_rpl_agu_sel,
    input  logic           [1:0] agu_rpl_slot_req,
    input  thread_t        [1:0] agu_rpl_slot_thread,
    output ld_slot_grant_t [1:0] rpl_agu_slot_grant,
    input  ld_resolve_t    [1:0] agu_rpl_resolve,
    output logic           [1:0] rpl_agu_load_open,

    input  err_event_t [NUM_PARTS-1:0] port_rpl_err,
    output scrub_req_t                 rpl_prf_scrub_req,
    input  logic                       prf_rpl_scrub_ready,

    output epoch_t  rpl_prt_epoch,
    output shadow_t rpl_all_cancel,
    output shadow_t rpl_all_confirm
);

  localparam int NUM_CAND = 2 * NUM_PARTS;
  localparam int GroupSize = 16;
  localparam int NumGroups = (NUM_PREGS + GroupSize - 1) / GroupSize;

  typedef logic [NUM_LD_TRACK-1:0] slot_vec_t;
  typedef logic [NUM_PREGS-1:0] preg_vec_t;
  typedef logic [NumGroups-1:0] group_t;
  typedef logic [GroupSize-1:0] member_t;
  typedef member_t [NumGroups-1:0] group_vec_t;

  typedef struct packed {
    logic      valid;
    preg_vec_t first;
    preg_vec_t later;  // every register above the first
    preg_t     tag;
  } pick_t;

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

  // Each bit is set when it or any bit below it is set.
  function automatic group_t prefix_or_group(group_t bits);
    group_t seen;
    seen[0] = bits[0];
    for (int g = 1; g < NumGroups; g++) seen[g] = seen[g-1] | bits[g];
    return seen;
  endfunction

  function automatic member_t prefix_or_member(member_t bits);
    member_t seen;
    seen[0] = bits[0];
    for (int m = 1; m < GroupSize; m++) seen[m] = seen[m-1] | bits[m];
    return seen;
  endfunction

  // First pending register, by group and then by register inside the group
  function automatic pick_t first_pending(group_vec_t pending);
    pick_t   pick;
    group_t  groups;
    group_t  group_first;
    group_t  group_later;
    member_t members;
    member_t member_first;
    member_t member_later;

    for (int g = 0; g < NumGroups; g++) groups[g] = |pending[g];
    group_first = groups & ~(prefix_or_group(groups) << 1);
    group_later = prefix_or_group(groups) & ~group_first;

    members = '0;
    for (int g = 0; g < NumGroups; g++) begin
      if (group_first[g]) members = members | pending[g];
    end
    member_first = members & ~(prefix_or_member(members) << 1);
    member_later = prefix_or_member(members) & ~member_first;

    pick.valid = |groups;
    pick.first = '0;
    pick.later = '0;
    pick.tag = '0;
    for (int r = 0; r < NUM_PREGS; r++) begin
      pick.first[r] = group_first[r/GroupSize] && member_first[r%GroupSize];
      pick.later[r] = group_later[r/GroupSize] ||
          (group_first[r/GroupSize] && member_later[r%GroupSize]);
    end
    for (int g = 0; g < NumGroups; g++) begin
      if (group_first[g]) pick.tag = pick.tag | preg_t'(g * GroupSize);
    end
    for (int m = 0; m < GroupSize; m++) begin
      if (member_first[m]) pick.tag = pick.tag | preg_t'(m);
    end
    return pick;
  endfunction

  function automatic preg_vec_t preg_bit(preg_t tag);
    preg_vec_t bits;
    bits = '0;
    bits[tag] = 1'b1;
    return bits;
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
        $countones(fix_kept[0]) - $countones(fix_kept[1]) - $countones(fix_kept[2]);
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
  // cannot keep the other port below its threshold.
  assign rpl_agu_load_open[0] = swap_q ? budget_two_q : budget_one_q;
  assign rpl_agu_load_open[1] = swap_q ? budget_one_q : budget_two_q;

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
  // Every source named with a single-bit error, whatever the kind of its event
  logic      [NUM_CAND-1:0] cand_valid;
  preg_t     [NUM_CAND-1:0] cand_tag;
  preg_vec_t                found_bits;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int s = 0; s < 2; s++) begin
        cand_valid[2*p+s] = port_rpl_err[p].valid && port_rpl_err[p].single_valid[s] &&
            (port_rpl_err[p].single_tag[s] != '0);
        cand_tag[2*p+s] = port_rpl_err[p].single_tag[s];
      end
    end
  end

  always_comb begin
    found_bits = '0;
    for (int k = 0; k < NUM_CAND; k++) begin
      if (cand_valid[k]) found_bits = found_bits | preg_bit(cand_tag[k]);
    end
  end

  // ROTATING PICK
  // The first pending register above the last one sent, else the first one of all. A mask
  // of the registers above the last one sent stands in for a pointer. Both picks run side
  // by side in two levels of sixteen, and the choice between them comes last.
  //
  // The register in the request register is masked out of the pick and leaves the pending
  // vector one cycle after it was picked, so the pick result only loads the request
  // register and never feeds the pending vector in its own cycle.
  preg_vec_t  pending_q;
  preg_vec_t  above_q;
  preg_vec_t  request_bit_q;  // one-hot copy of the request register
  scrub_req_t scrub_q;

  preg_vec_t  avail;
  group_vec_t pending_above;
  group_vec_t pending_all;
  pick_t      pick_upper;
  pick_t      pick_lower;
  logic       pick_valid;
  preg_vec_t  pick_bit;
  preg_vec_t  above_next;
  preg_t      pick_tag;

  assign avail = pending_q & ~request_bit_q;

  always_comb begin
    pending_all   = '0;
    pending_above = '0;
    for (int r = 0; r < NUM_PREGS; r++) begin
      pending_all[r/GroupSize][r%GroupSize]   = avail[r];
      pending_above[r/GroupSize][r%GroupSize] = avail[r] && above_q[r];
    end
  end

  assign pick_upper = first_pending(pending_above);
  assign pick_lower = first_pending(pending_all);
  assign pick_valid = pick_lower.valid;
  assign pick_bit   = pick_upper.valid ? pick_upper.first : pick_lower.first;
  assign above_next = pick_upper.valid ? pick_upper.later : pick_lower.later;
  assign pick_tag   = pick_upper.valid ? pick_upper.tag : pick_lower.tag;

  // DIRECT REQUEST
  // A register found while nothing else waits goes straight into the request register, one
  // cycle ahead of the queue. A reader held back behind the corrected issue in its partition
  // then reads the register after the scrub has written it. Only a lone register takes this
  // path, so the rotating order of a batch stays as it is, and the event reaches no pick.
  logic      lone_valid;  // every candidate names the same register
  preg_t     lone_tag;
  logic      lone_held;
  logic      direct;
  preg_vec_t above_lone;

  always_comb begin
    lone_tag = '0;
    for (int k = NUM_CAND - 1; k >= 0; k--) begin
      if (cand_valid[k]) lone_tag = cand_tag[k];
    end
    lone_valid = |cand_valid;
    for (int k = 0; k < NUM_CAND; k++) begin
      if (cand_valid[k] && (cand_tag[k] != lone_tag)) lone_valid = 1'b0;
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_PREGS; r++) above_lone[r] = PREG_W'(r) > lone_tag;
  end

  assign lone_held = scrub_q.valid && (scrub_q.tag == lone_tag);

  // SCRUB REQUEST
  // A register found again while it waits in the queue or the request register is not
  // queued twice. The queue names array words, not speculative state, so a flush leaves it.
  // A direct register also enters the queue and leaves it a cycle later, like a picked one.
  logic      scrub_free;
  logic      scrub_load;
  preg_vec_t pending_next;

  assign rpl_prf_scrub_req = scrub_q;
  assign scrub_free        = !scrub_q.valid || prf_rpl_scrub_ready;
  assign scrub_load        = scrub_free && pick_valid;
  assign direct            = scrub_free && !pick_valid && lone_valid && !lone_held;
  assign pending_next      = (pending_q | found_bits) & ~request_bit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q     <= '0;
      above_q       <= '0;
      request_bit_q <= '0;
      scrub_q       <= '0;
    end else begin
      pending_q <= pending_next;
      if (scrub_load) above_q <= above_next;
      else if (direct) above_q <= above_lone;
      if (scrub_free) begin
        if (pick_valid) begin
          request_bit_q <= pick_bit;
          scrub_q.valid <= 1'b1;
          scrub_q.tag   <= pick_tag;
        end else begin
          request_bit_q <= direct ? found_bits : '0;
          scrub_q.valid <= direct;
          scrub_q.tag   <= lone_tag;
        end
      end
    end
  end

endmodule
