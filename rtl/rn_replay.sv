// Load tracker, read epochs, cancel and confirm vectors, scrub requests.
module rn_replay
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic rob_all_flush,

    input  sel_t           [1:0] prt_rpl_agu_sel,
    input  logic           [1:0] agu_rpl_slot_req,
    output ld_slot_grant_t [1:0] rpl_agu_slot_grant,
    input  ld_resolve_t    [1:0] agu_rpl_resolve,
    output logic           [1:0] rpl_agu_load_open,

    input  err_event_t  [NUM_PARTS-1:0] port_rpl_err,
    output scrub_req_t                  rpl_prf_scrub_req,
    input  logic                        prf_rpl_scrub_ready,
    input  scrub_done_t                 prf_rpl_scrub_done,

    output epoch_t  rpl_prt_epoch,
    output shadow_t rpl_all_cancel,
    output shadow_t rpl_all_confirm
);

  localparam int BudgetW = $clog2(NUM_LD_TRACK + 1);
  localparam int PickGroup = 16;
  localparam int PickGroups = (NUM_PREGS + PickGroup - 1) / PickGroup;
  localparam int PickGroupW = (PickGroups > 1) ? $clog2(PickGroups) : 1;

  typedef logic [NUM_LD_TRACK-1:0] slot_vec_t;
  typedef logic [NUM_PREGS-1:0] preg_vec_t;
  typedef logic [BudgetW-1:0] budget_t;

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

  // Lowest pending register, in two levels of sixteen to keep the pick shallow.
  function automatic preg_t lowest_preg(preg_vec_t regs);
    logic [PickGroups-1:0] group_any;
    logic [PickGroupW-1:0] group;
    logic [PickGroup-1:0] members;
    logic [3:0] member;
    group_any = '0;
    for (int g = 0; g < PickGroups; g++) begin
      for (int m = 0; m < PickGroup; m++) begin
        if (g * PickGroup + m < NUM_PREGS) begin
          group_any[g] |= regs[g*PickGroup+m];
        end
      end
    end
    group = '0;
    for (int g = PickGroups - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        group = PickGroupW'(g);
      end
    end
    members = '0;
    for (int m = 0; m < PickGroup; m++) begin
      if (int'(group) * PickGroup + m < NUM_PREGS) begin
        members[m] = regs[int'(group)*PickGroup+m];
      end
    end
    member = '0;
    for (int m = PickGroup - 1; m >= 0; m--) begin
      if (members[m]) begin
        member = 4'(m);
      end
    end
    return preg_t'(int'(group) * PickGroup + int'(member));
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (rob_all_flush) begin
      held_q <= '0;
    end else begin
      held_q <= {held_q[1], held_q[0], grant_vec0 | grant_vec1};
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_cancel_q  <= '0;
      slot_confirm_q <= '0;
    end else if (rob_all_flush) begin
      slot_cancel_q  <= '0;
      slot_confirm_q <= '0;
    end else begin
      slot_cancel_q  <= slot_cancel_next;
      slot_confirm_q <= slot_confirm_next;
    end
  end

  // LOAD BUDGET
  // The budget counts loads granted in the last three cycles, whether or not they later take
  // a slot, so it never runs below the slots actually in use.
  logic    [1:0] load_grants;
  logic    [1:0] grants_q    [2];
  budget_t       budget_q;
  budget_t       budget_next;
  logic          swap_q;

  assign load_grants = 2'(prt_rpl_agu_sel[0].valid && prt_rpl_agu_sel[0].kind.is_load) +
      2'(prt_rpl_agu_sel[1].valid && prt_rpl_agu_sel[1].kind.is_load);
  assign budget_next = budget_t'(NUM_LD_TRACK) - budget_t'(load_grants) -
      budget_t'(grants_q[0]) - budget_t'(grants_q[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grants_q[0] <= '0;
      grants_q[1] <= '0;
      budget_q    <= budget_t'(NUM_LD_TRACK);
      swap_q      <= 1'b0;
    end else begin
      swap_q <= !swap_q;
      if (rob_all_flush) begin
        grants_q[0] <= '0;
        grants_q[1] <= '0;
        budget_q    <= budget_t'(NUM_LD_TRACK);
      end else begin
        grants_q[0] <= load_grants;
        grants_q[1] <= grants_q[0];
        budget_q    <= budget_next;
      end
    end
  end

  // The port with the lower threshold alternates every cycle, so a load stream on one port
  // cannot keep the other port below its threshold.
  assign rpl_agu_load_open[0] = swap_q ? (budget_q >= budget_t'(2)) : (budget_q >= budget_t'(1));
  assign rpl_agu_load_open[1] = swap_q ? (budget_q >= budget_t'(1)) : (budget_q >= budget_t'(2));

  // READ EPOCHS
  epoch_t epoch_q;
  epoch_t epoch_due;
  logic   alu_single;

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

  always_comb begin
    alu_single = 1'b0;
    for (int a = 0; a < NUM_ALU; a++) begin
      alu_single |= port_rpl_err[a].valid && (port_rpl_err[a].kind == ERR_ECC_SINGLE);
    end
  end

  assign rpl_all_cancel  = {alu_single ? epoch_due : epoch_t'(0), slot_cancel_q};
  assign rpl_all_confirm = {alu_single ? epoch_t'(0) : epoch_due, slot_confirm_q};

  // SCRUB QUEUE
  // Registers found this cycle, in the order of the error log: port 0 source 1, port 0
  // source 2, port 1 and so on. A candidate that repeats an earlier one is marked.
  localparam int NUM_CAND = 2 * NUM_PARTS;

  preg_vec_t                 pending_q;
  scrub_req_t                scrub_q;

  logic       [NUM_CAND-1:0] cand_valid;
  preg_t      [NUM_CAND-1:0] cand_tag;
  logic       [NUM_CAND-1:0] cand_live;
  logic       [NUM_CAND-1:0] cand_repeat;
  logic       [NUM_CAND-1:0] cand_first;
  logic       [NUM_CAND-1:0] cand_second;
  logic                      any_first;
  logic                      any_second;
  preg_t                     first_tag;
  preg_t                     second_tag;
  preg_vec_t                 cand_bits;
  preg_vec_t                 first_bit;
  preg_vec_t                 second_bit;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      cand_valid[2*p] = port_rpl_err[p].valid && (port_rpl_err[p].kind == ERR_ECC_SINGLE) &&
          (port_rpl_err[p].tag != '0);
      cand_tag[2*p] = port_rpl_err[p].tag;
      cand_valid[2*p+1] = port_rpl_err[p].valid && (port_rpl_err[p].kind == ERR_ECC_SINGLE) &&
          port_rpl_err[p].second_valid && (port_rpl_err[p].second_tag != '0);
      cand_tag[2*p+1] = port_rpl_err[p].second_tag;
    end
  end

  // A register waiting in the request register is dropped from the candidates.
  always_comb begin
    for (int k = 0; k < NUM_CAND; k++) begin
      cand_live[k] = cand_valid[k] && !(scrub_q.valid && (cand_tag[k] == scrub_q.tag));
    end
  end

  always_comb begin
    cand_repeat = '0;
    for (int k = 1; k < NUM_CAND; k++) begin
      for (int j = 0; j < k; j++) begin
        if (cand_valid[j] && (cand_tag[j] == cand_tag[k])) cand_repeat[k] = 1'b1;
      end
    end
  end

  always_comb begin
    cand_first  = '0;
    cand_second = '0;
    any_first   = 1'b0;
    any_second  = 1'b0;
    for (int k = 0; k < NUM_CAND; k++) begin
      if (cand_live[k] && !any_first) begin
        cand_first[k] = 1'b1;
        any_first     = 1'b1;
      end else if (cand_live[k] && !cand_repeat[k] && !any_second) begin
        cand_second[k] = 1'b1;
        any_second     = 1'b1;
      end
    end
  end

  always_comb begin
    first_tag  = '0;
    second_tag = '0;
    cand_bits  = '0;
    first_bit  = '0;
    second_bit = '0;
    for (int k = 0; k < NUM_CAND; k++) begin
      if (cand_first[k]) begin
        first_tag = first_tag | cand_tag[k];
        first_bit = first_bit | preg_bit(cand_tag[k]);
      end
      if (cand_second[k]) begin
        second_tag = second_tag | cand_tag[k];
        second_bit = second_bit | preg_bit(cand_tag[k]);
      end
      if (cand_live[k]) cand_bits = cand_bits | preg_bit(cand_tag[k]);
    end
  end

  // REQUEST
  // The request register goes first. When it is empty, so is the queue, and the first
  // register found this cycle is sent straight to the scrub engine. That keeps the scrub
  // read in the cycle of the error event, because a register in between would cost every
  // replay one cycle.
  preg_vec_t pending_next;
  logic      scrub_free;
  logic      scrub_direct;
  logic      scrub_accept;
  preg_vec_t scrub_req_bit;
  preg_t     scrub_pick;
  logic      load_valid;
  preg_t     load_tag;
  preg_vec_t load_bit;

  assign scrub_direct = !scrub_q.valid && any_first;
  assign rpl_prf_scrub_req.valid = scrub_q.valid || any_first;
  assign rpl_prf_scrub_req.tag = scrub_q.valid ? scrub_q.tag : first_tag;
  assign scrub_accept = rpl_prf_scrub_req.valid && prf_rpl_scrub_ready;
  assign scrub_req_bit = scrub_q.valid ? preg_bit(scrub_q.tag) : first_bit;
  assign scrub_free = !scrub_q.valid || prf_rpl_scrub_ready;
  assign scrub_pick = lowest_preg(pending_q);

  // NEXT REQUEST
  // A direct request that is not taken waits in the register. Otherwise the queue goes
  // first, then the registers found this cycle that were not sent.
  always_comb begin
    if (scrub_direct && !prf_rpl_scrub_ready) begin
      load_valid = 1'b1;
      load_tag   = first_tag;
      load_bit   = first_bit;
    end else if (|pending_q) begin
      load_valid = 1'b1;
      load_tag   = scrub_pick;
      load_bit   = preg_bit(scrub_pick);
    end else if (scrub_q.valid) begin
      load_valid = any_first;
      load_tag   = first_tag;
      load_bit   = first_bit;
    end else begin
      load_valid = any_second;
      load_tag   = second_tag;
      load_bit   = second_bit;
    end
  end

  // A register whose scrub is read now or waits in the request register is not queued
  // again. Its scrub end comes no earlier than the revert of the new reader, so it
  // releases that hold too.
  always_comb begin
    pending_next = pending_q | cand_bits;
    if (scrub_accept) pending_next = pending_next & ~scrub_req_bit;
    if (scrub_free && load_valid) pending_next = pending_next & ~load_bit;
    if (!scrub_free) pending_next = pending_next & ~preg_bit(scrub_q.tag);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      scrub_q   <= '0;
    end else if (rob_all_flush) begin
      pending_q <= '0;
      scrub_q   <= '0;
    end else begin
      pending_q <= pending_next;
      if (scrub_free) begin
        scrub_q.valid <= load_valid;
        scrub_q.tag   <= load_tag;
      end
    end
  end

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = ^{prt_rpl_agu_sel, port_rpl_err, prf_rpl_scrub_done};

endmodule
