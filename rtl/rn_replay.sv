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
  preg_vec_t  pending_q;
  preg_vec_t  pending_set;
  preg_vec_t  pending_keep;
  scrub_req_t scrub_q;
  logic       scrub_free;
  logic       scrub_load;
  preg_t      scrub_pick;

  always_comb begin
    pending_set = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (port_rpl_err[p].valid && (port_rpl_err[p].kind == ERR_ECC_SINGLE) &&
          (port_rpl_err[p].tag != '0)) begin
        pending_set |= preg_bit(port_rpl_err[p].tag);
      end
    end
  end

  assign scrub_free = !scrub_q.valid || prf_rpl_scrub_ready;
  assign scrub_pick = lowest_preg(pending_q);
  assign scrub_load = scrub_free && (|pending_q);

  // A register already waiting in the request register is not queued twice. Once its request
  // is taken, a new error queues it again, since the scrub may already have read the word.
  always_comb begin
    pending_keep = '1;
    if (scrub_load) begin
      pending_keep &= ~preg_bit(scrub_pick);
    end
    if (scrub_q.valid && !prf_rpl_scrub_ready) begin
      pending_keep &= ~preg_bit(scrub_q.tag);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      scrub_q   <= '0;
    end else if (rob_all_flush) begin
      pending_q <= '0;
      scrub_q   <= '0;
    end else begin
      pending_q <= (pending_q | pending_set) & pending_keep;
      if (scrub_free) begin
        scrub_q.valid <= scrub_load;
        scrub_q.tag   <= scrub_pick;
      end
    end
  end

  assign rpl_prf_scrub_req = scrub_q;

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = ^{prt_rpl_agu_sel, port_rpl_err, prf_rpl_scrub_done};

endmodule
