// Scrub queue of one register file: pending registers served in rotating order.
module rn_scrub_queue
  import rn_pkg::*;
#(
    parameter bit FP_FILE  = 1'b0,       // class of the registers queued here
    parameter int NUM_REGS = NUM_PREGS,
    parameter int NUM_CAND = 2
) (
    input logic clk,
    input logic rst_n,

    input logic  [NUM_CAND-1:0] err_que_valid,  // registers found with a single-bit error
    input preg_t [NUM_CAND-1:0] err_que_tag,

    output scrub_req_t que_prf_scrub_req,
    input  logic       prf_que_scrub_ready
);

  localparam int GroupSize = 16;
  localparam int NumGroups = (NUM_REGS + GroupSize - 1) / GroupSize;
  localparam int IndexW = $clog2(NUM_REGS);

  typedef logic [NUM_REGS-1:0] reg_vec_t;
  typedef logic [IndexW-1:0] index_t;
  typedef logic [NumGroups-1:0] group_t;
  typedef logic [GroupSize-1:0] member_t;
  typedef member_t [NumGroups-1:0] group_vec_t;

  typedef struct packed {
    logic     valid;
    reg_vec_t first;
    reg_vec_t later;  // every register above the first
    index_t   index;
  } pick_t;

  if (NUM_REGS > (1 << PREG_IDX_W) || IndexW <= $clog2(GroupSize)) begin : g_size_check
    $error("rn_scrub_queue: NUM_REGS must fit the register index and exceed one group");
  end

  function automatic index_t index_of(preg_t tag);
    return index_t'(tag_idx(tag));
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

    pick.valid   = |groups;
    pick.first   = '0;
    pick.later   = '0;
    pick.index   = '0;
    for (int r = 0; r < NUM_REGS; r++) begin
      pick.first[r] = group_first[r/GroupSize] && member_first[r%GroupSize];
      pick.later[r] = group_later[r/GroupSize] ||
          (group_first[r/GroupSize] && member_later[r%GroupSize]);
    end
    for (int g = 0; g < NumGroups; g++) begin
      if (group_first[g]) pick.index = pick.index | index_t'(g * GroupSize);
    end
    for (int m = 0; m < GroupSize; m++) begin
      if (member_first[m]) pick.index = pick.index | index_t'(m);
    end
    return pick;
  endfunction

  function automatic reg_vec_t reg_bit(index_t index);
    reg_vec_t bits;
    bits = '0;
    bits[index] = 1'b1;
    return bits;
  endfunction

  // CANDIDATES
  // Only registers of this file are taken, and integer register 0 never.
  logic     [NUM_CAND-1:0] cand_valid;
  index_t   [NUM_CAND-1:0] cand_index;
  reg_vec_t                found_bits;

  always_comb begin
    for (int k = 0; k < NUM_CAND; k++) begin
      cand_valid[k] = err_que_valid[k] && (tag_is_fp(err_que_tag[k]) == FP_FILE) &&
          (FP_FILE || (err_que_tag[k] != '0));
      cand_index[k] = index_of(err_que_tag[k]);
    end
  end

  always_comb begin
    found_bits = '0;
    for (int k = 0; k < NUM_CAND; k++) begin
      if (cand_valid[k]) found_bits = found_bits | reg_bit(cand_index[k]);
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
  reg_vec_t   pending_q;
  reg_vec_t   above_q;
  reg_vec_t   request_bit_q;  // one-hot copy of the request register
  logic       request_valid_q;
  index_t     request_index_q;

  reg_vec_t   avail;
  group_vec_t pending_above;
  group_vec_t pending_all;
  pick_t      pick_upper;
  pick_t      pick_lower;
  logic       pick_valid;
  reg_vec_t   pick_bit;
  reg_vec_t   above_next;
  index_t     pick_index;

  assign avail = pending_q & ~request_bit_q;

  always_comb begin
    pending_all   = '0;
    pending_above = '0;
    for (int r = 0; r < NUM_REGS; r++) begin
      pending_all[r/GroupSize][r%GroupSize]   = avail[r];
      pending_above[r/GroupSize][r%GroupSize] = avail[r] && above_q[r];
    end
  end

  assign pick_upper = first_pending(pending_above);
  assign pick_lower = first_pending(pending_all);
  assign pick_valid = pick_lower.valid;
  assign pick_bit   = pick_upper.valid ? pick_upper.first : pick_lower.first;
  assign above_next = pick_upper.valid ? pick_upper.later : pick_lower.later;
  assign pick_index = pick_upper.valid ? pick_upper.index : pick_lower.index;

  // DIRECT REQUEST
  // A register found while nothing else waits goes straight into the request register, one
  // cycle ahead of the queue. A reader held back behind the corrected issue in its partition
  // then reads the register after the scrub has written it. Only a lone register takes this
  // path, so the rotating order of a batch stays as it is, and the event reaches no pick.
  logic     lone_valid;  // every candidate names the same register
  index_t   lone_index;
  logic     lone_held;
  logic     direct;
  reg_vec_t above_lone;

  always_comb begin
    lone_index = '0;
    for (int k = NUM_CAND - 1; k >= 0; k--) begin
      if (cand_valid[k]) lone_index = cand_index[k];
    end
    lone_valid = |cand_valid;
    for (int k = 0; k < NUM_CAND; k++) begin
      if (cand_valid[k] && (cand_index[k] != lone_index)) lone_valid = 1'b0;
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_REGS; r++) above_lone[r] = IndexW'(r) > lone_index;
  end

  assign lone_held = request_valid_q && (request_index_q == lone_index);

  // SCRUB REQUEST
  // A register found again while it waits in the queue or the request register is not
  // queued twice. The queue names array words, not speculative state, so a flush leaves it.
  // A direct register also enters the queue and leaves it a cycle later, like a picked one.
  logic     scrub_free;
  logic     scrub_load;
  reg_vec_t pending_next;

  assign que_prf_scrub_req.valid = request_valid_q;
  assign que_prf_scrub_req.tag = {FP_FILE, PREG_IDX_W'(request_index_q)};

  assign scrub_free = !request_valid_q || prf_que_scrub_ready;
  assign scrub_load = scrub_free && pick_valid;
  assign direct = scrub_free && !pick_valid && lone_valid && !lone_held;
  assign pending_next = (pending_q | found_bits) & ~request_bit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q       <= '0;
      above_q         <= '0;
      request_bit_q   <= '0;
      request_valid_q <= 1'b0;
      request_index_q <= '0;
    end else begin
      pending_q <= pending_next;
      if (scrub_load) above_q <= above_next;
      else if (direct) above_q <= above_lone;
      if (scrub_free) begin
        if (pick_valid) begin
          request_bit_q   <= pick_bit;
          request_valid_q <= 1'b1;
          request_index_q <= pick_index;
        end else begin
          request_bit_q   <= direct ? found_bits : '0;
          request_valid_q <= direct;
          request_index_q <= lone_index;
        end
      end
    end
  end

endmodule
