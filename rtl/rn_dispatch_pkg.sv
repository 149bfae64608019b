// Records and helpers shared by the dispatch stages.
package rn_dispatch_pkg;
  import rn_pkg::*;

  localparam int DSP_COUNT_W = $clog2(DISPATCH_WIDTH + 1);

  typedef logic [DSP_COUNT_W-1:0] dsp_count_t;  // ops of one group in one partition

  // RECORDS
  // Entries of one partition promised to the DS2 group
  typedef struct packed {
    logic       idle;   // the group did not move, so the promise is void
    dsp_count_t count;
  } dsp_promise_t;

  // DS2 write selects of one partition
  typedef struct packed {
    logic [DISPATCH_WIDTH-1:0]     write;
    ent_idx_t [DISPATCH_WIDTH-1:0] idx;
    thread_t                       thread;
  } dsp_select_t;

  // Copies of the DS1 check result for the flops of the picks and the park
  typedef struct packed {
    logic fail_pick;    // idle copies of the picks
    logic fail_credit;  // idle copies of the credits
    logic fail_write;   // idle copies of the writes
    logic fail_park;    // park valid bits
    logic load_turn;    // turn copy of the credits, park release
  } dsp_check_t;

  // Steering class of an op, decoded as the op enters a DS1 register
  typedef struct packed {
    logic pc;   // branch, JAL, JALR, AUIPC: ALU0 and ALU1 only
    logic alu;
    logic agu;
    logic mdu;
    logic std;
    logic fp;
  } dsp_kind_t;

  function automatic dsp_kind_t steer_kind(uop_e uop);
    dsp_kind_t kind;
    kind.pc  = uop_is_pc(uop);
    kind.alu = uop_class(uop) == CLASS_ALU;
    kind.agu = uop_class(uop) == CLASS_AGU;
    kind.mdu = uop_class(uop) == CLASS_MDU;
    kind.std = uop_class(uop) == CLASS_STD;
    kind.fp  = uop_class(uop) == CLASS_FP;
    return kind;
  endfunction

  // Group chosen to enter DS1 when the check lets it
  typedef struct packed {
    logic    valid;
    thread_t thread;
    logic    park;  // the parked group
  } dsp_choice_t;

  // THREAD PICKS
  // Index of a thread in the per-thread vectors, zero in a one-thread build
  function automatic int thread_index(thread_t thread);
    return (NUM_THREADS > 1) ? int'(thread) : 0;
  endfunction

  // Per-thread picks by a loop over constant indices, so that no read can pass
  // the end of a one-entry array in the one-thread build.
  function automatic ent_count_t count_pick(ent_count_t [NUM_THREADS-1:0] counts, thread_t thread);
    count_pick = '0;
    for (int t = 0; t < NUM_THREADS; t++) if (thread_t'(t) == thread) count_pick = counts[t];
  endfunction

  function automatic logic bit_pick(logic [NUM_THREADS-1:0] bits, thread_t thread);
    bit_pick = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) if (thread_t'(t) == thread) bit_pick = bits[t];
  endfunction

  function automatic dsp_group_t group_pick(dsp_group_t [NUM_THREADS-1:0] groups, thread_t thread);
    group_pick = '0;
    for (int t = 0; t < NUM_THREADS; t++) if (thread_t'(t) == thread) group_pick = groups[t];
  endfunction

  // GROUPS
  // Count of a thermometer code (bit n set when the count exceeds n)
  function automatic dsp_count_t therm_count(logic [DISPATCH_WIDTH-1:0] therm);
    dsp_count_t count;
    count = '0;
    for (int n = 1; n <= DISPATCH_WIDTH; n++) begin
      if (therm[n-1] && ((n == DISPATCH_WIDTH) || !therm[n])) count = count | dsp_count_t'(n);
    end
    return count;
  endfunction

  // Kill drops slots and clear drops mask bits, in every cycle a group is seen.
  function automatic dsp_group_t group_masked(dsp_group_t group, br_mask_t kill, br_mask_t clear);
    dsp_group_t result;
    result = group;
    for (int i = 0; i < DISPATCH_WIDTH; i++) begin
      result[i].valid   = group[i].valid && !br_killed(group[i].br_mask, kill);
      result[i].br_mask = br_cleared(group[i].br_mask, clear);
    end
    return result;
  endfunction

  function automatic logic group_present(dsp_group_t group);
    logic present;
    present = 1'b0;
    for (int i = 0; i < DISPATCH_WIDTH; i++) present = present | group[i].valid;
    return present;
  endfunction

  // Every valid slot of a group carries the given thread
  function automatic logic group_of_thread(dsp_group_t group, thread_t thread);
    logic same;
    same = 1'b1;
    for (int i = 0; i < DISPATCH_WIDTH; i++) begin
      same = same & !(group[i].valid && (thread_of(group[i].thread) != thread));
    end
    return same;
  endfunction

endpackage
