// Unit testbench of dispatch with the register status and the free-entry pickers, on one or two threads.
module rn_dispatch_tb;
  import rn_pkg::*;

  localparam int Width = DISPATCH_WIDTH;
  localparam bit TwoThreads = NUM_THREADS > 1;
  localparam int Cycles = 20000;
  localparam int WatchdogCycles = Cycles + 2000;
  localparam int StallLimit = 3000;
  localparam int StarveLimit = 100;
  localparam int BlockLimit = 40;
  localparam int MaxErrors = 20;
  localparam int RecentTags = 24;
  localparam int PartNone = PART_STD;  // producer partition after reset and flush
  localparam int TagSpace = 1 << PREG_W;  // both classes

  // A tag that names a register of its file; integer register 0 is the hardwired zero
  function automatic bit tag_exists(preg_t tag);
    return tag_is_fp(tag) ? int'(tag_idx(tag)) < NUM_FP_PREGS : int'(tag_idx(tag)) < NUM_PREGS;
  endfunction

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT SIGNALS
  logic                                         ren_dsp_valid;
  dsp_group_t                                   ren_dsp_group;
  thread_vec_t                                  dsp_ren_ready;
  logic                                         prf_dsp_init_done;
  thread_vec_t                                  rob_all_flush;  // registered copy, high in F+1
  br_mask_t                                     rcv_all_kill_mask;
  br_mask_t                                     rcv_all_clear_mask;
  shadow_t                                      rpl_all_cancel;
  shadow_t                                      rpl_all_confirm;
  bus_t        [  NUM_BUS-1:0]                  wkup_bus;
  logic        [NUM_PARTS-1:0][MAX_ENTRIES-1:0] prt_dsp_valid_vec;
  logic        [NUM_PARTS-1:0][    ENT_IDX_W:0] prt_dsp_free_count;
  ent_count_t  [NUM_PARTS-1:0][NUM_THREADS-1:0] prt_dsp_thread_count;
  reserve_t                                     rcv_dsp_reserve;
  preg_t       [  2*Width-1:0]                  dsp_rgs_ds1_tag;
  part_idx_t   [  2*Width-1:0]                  rgs_dsp_ds1_part;
  preg_t       [  2*Width-1:0]                  dsp_rgs_ds2_tag;
  reg_state_t  [  2*Width-1:0]                  rgs_dsp_ds2_state;
  preg_t       [          1:0]                  dsp_rgs_ds2_src3_tag;
  reg_state_t  [          1:0]                  rgs_dsp_ds2_src3_state;
  reg_alloc_t  [    Width-1:0]                  dsp_rgs_alloc;
  ent_write_t  [NUM_PARTS-1:0][      Width-1:0] dsp_prt_write;
  pld_write_t  [NUM_PARTS-1:0][      Width-1:0] dsp_pld_write;

  rn_dispatch u_dispatch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ren_dsp_valid       (ren_dsp_valid),
      .ren_dsp_group       (ren_dsp_group),
      .dsp_ren_ready       (dsp_ren_ready),
      .prf_dsp_init_done   (prf_dsp_init_done),
      .rob_all_flush       (rob_all_flush),
      .rcv_all_kill_mask   (rcv_all_kill_mask),
      .rcv_all_clear_mask  (rcv_all_clear_mask),
      .rpl_all_cancel      (rpl_all_cancel),
      .rpl_all_confirm     (rpl_all_confirm),
      .wkup_bus            (wkup_bus),
      .prt_dsp_valid_vec   (prt_dsp_valid_vec),
      .prt_dsp_free_count  (prt_dsp_free_count),
      .prt_dsp_thread_count(prt_dsp_thread_count),
      .rcv_dsp_reserve     (rcv_dsp_reserve),
      .dsp_rgs_ds1_tag     (dsp_rgs_ds1_tag),
      .rgs_dsp_ds1_part    (rgs_dsp_ds1_part),
      .dsp_rgs_ds2_tag     (dsp_rgs_ds2_tag),
      .rgs_dsp_ds2_state   (rgs_dsp_ds2_state),
      .dsp_rgs_ds2_src3_tag(dsp_rgs_ds2_src3_tag),
      .rgs_dsp_ds2_src3_state(rgs_dsp_ds2_src3_state),
      .dsp_rgs_alloc       (dsp_rgs_alloc),
      .dsp_prt_write       (dsp_prt_write),
      .dsp_pld_write       (dsp_pld_write)
  );

  rn_regstat u_regstat (
      .clk              (clk),
      .rst_n            (rst_n),
      .rob_all_flush    (rob_all_flush),
      .rpl_all_cancel   (rpl_all_cancel),
      .rpl_all_confirm  (rpl_all_confirm),
      .wkup_bus         (wkup_bus),
      .dsp_rgs_alloc    (dsp_rgs_alloc),
      .dsp_rgs_ds1_tag  (dsp_rgs_ds1_tag),
      .rgs_dsp_ds1_part (rgs_dsp_ds1_part),
      .dsp_rgs_ds2_tag  (dsp_rgs_ds2_tag),
      .rgs_dsp_ds2_state(rgs_dsp_ds2_state),
      .dsp_rgs_ds2_src3_tag(dsp_rgs_ds2_src3_tag),
      .rgs_dsp_ds2_src3_state(rgs_dsp_ds2_src3_state)
  );

  // ERRORS AND COVERAGE
  int errors = 0;
  string first_error = "";

  function automatic void fail(string text);
    errors++;
    if (first_error == "") first_error = text;
    if (errors <= MaxErrors) $error("%0t %s", $time, text);
  endfunction

  typedef enum int {
    COV_MOVE,
    COV_STALL,
    COV_STALL_FULL_PART,
    COV_AFFINITY_FOLLOW,
    COV_AFFINITY_OUTSIDE,
    COV_AFFINITY_DS2,
    COV_AFFINITY_DS2_TOP_TAG,
    COV_ROTATION,
    COV_BRANCH_ROTATION,
    COV_SRC_BUS,
    COV_SRC_BUS_CANCELLED,
    COV_SRC_IN_GROUP,
    COV_SRC_REG_CANCELLED,
    COV_SRC_CONFIRMED,
    COV_KILL_CAPTURE,
    COV_KILL_DS1,
    COV_KILL_DS2,
    COV_FLUSH_BUSY,
    COV_RESET_BUSY,
    COV_FIRST_CYCLE_TAKE,
    COV_REG_WAKE_OVER_CANCEL,
    COV_REG_ALLOC_OVER_WAKE,
    COV_SIX_WRITES,
    COV_HOLD_TAKE,
    COV_HOLD_BOTH,
    COV_HOLD_KILL,
    COV_HOLD_FLUSH,
    COV_TAKE_IN_REQUEST,
    COV_REFUSED,
    COV_OFFER_SWITCHED,
    COV_THREAD1_WRITE,
    COV_THREAD_SWITCH,
    COV_TURN_EMPTY,
    COV_FLUSH_ONE,
    COV_FLUSH_BOTH,
    COV_FLUSH_OTHER_WRITES,
    COV_FLUSH_OTHER_MOVES,
    COV_FLUSH_OTHER_STUCK,
    COV_FLUSH_HOLD_KEPT,
    COV_FLUSH_ONE_KILL,
    COV_FLUSH_ONE_CANCEL,
    COV_FLUSH_REN_KEPT,
    COV_PARK,
    COV_PARK_SWAP,
    COV_PARK_RETURN_PASS,
    COV_PARK_RETURN_ALONE,
    COV_PARK_WAITS,
    COV_PARK_KILLED,
    COV_PARK_KILL_PART,
    COV_PARK_CLEAR,
    COV_PARK_FLUSH,
    COV_PARK_OTHER_FLUSH,
    COV_PARK_FLUSH_REQUEST,
    COV_PARK_FAILS_AGAIN,
    COV_CLAIM_STALL,
    COV_OTHER_STREAMS,
    COV_RESERVE_STALL,
    COV_RESERVE_CLAMPED,
    COV_RESERVE_HELD_OFFSET,
    COV_RESERVE_DS2_HELD,
    COV_RESERVE_ZERO_FULL,
    COV_STARVE_PASS,
    COV_RESERVE_IGNORED,
    COV_THREAD_BIT_IGNORED,
    COV_FP_WRITE,
    COV_FP_STALL,
    COV_FP_LOAD,
    COV_FP_STORE_DATA,
    COV_SRC3_TWO,
    COV_SRC3_BUS,
    COV_SRC3_IN_GROUP,
    COV_SRC3_REG,
    COV_SRC3_WAITING,
    COV_FP_ZERO_WAITING,
    COV_CLASS_APART,
    COV_LAST
  } cover_e;

  // Cover points that only one of the builds can reach. The second thread
  // brings the park register, the turn rule, the reserve and the flush of one
  // thread. With one thread the reserve field and the thread bits of rename
  // are ignored instead.
  function automatic bit cover_applies(cover_e point);
    case (point)
      COV_HOLD_BOTH, COV_OFFER_SWITCHED, COV_THREAD1_WRITE, COV_THREAD_SWITCH, COV_TURN_EMPTY,
      COV_FLUSH_ONE, COV_FLUSH_OTHER_WRITES, COV_FLUSH_OTHER_MOVES, COV_FLUSH_OTHER_STUCK,
      COV_FLUSH_HOLD_KEPT, COV_FLUSH_ONE_KILL, COV_FLUSH_ONE_CANCEL, COV_FLUSH_REN_KEPT, COV_PARK,
      COV_PARK_SWAP, COV_PARK_RETURN_PASS, COV_PARK_RETURN_ALONE, COV_PARK_WAITS, COV_PARK_KILLED,
      COV_PARK_KILL_PART, COV_PARK_CLEAR, COV_PARK_FLUSH, COV_PARK_OTHER_FLUSH,
      COV_PARK_FLUSH_REQUEST, COV_PARK_FAILS_AGAIN, COV_CLAIM_STALL, COV_OTHER_STREAMS,
      COV_RESERVE_STALL, COV_RESERVE_CLAMPED, COV_RESERVE_HELD_OFFSET, COV_RESERVE_DS2_HELD,
      COV_STARVE_PASS:
      return TwoThreads;
      COV_RESERVE_IGNORED, COV_THREAD_BIT_IGNORED: return !TwoThreads;
      default: return 1'b1;
    endcase
  endfunction

  int                         cover_count     [ COV_LAST];

  // PARTITION MODEL
  // Valid vectors and free counts of the partitions, as their registers would
  // hold them. Entries are released at random.
  bit       [MAX_ENTRIES-1:0] part_valid      [NUM_PARTS];
  thread_t                    part_thread     [NUM_PARTS] [MAX_ENTRIES];
  br_mask_t                   part_mask       [NUM_PARTS] [MAX_ENTRIES];
  int                         part_free       [NUM_PARTS];
  int                         release_percent;

  function automatic int part_held(int p, int thread);
    int count = 0;
    for (int e = 0; e < part_entries(p); e++) begin
      if (part_valid[p][e] && int'(part_thread[p][e]) == thread) count++;
    end
    return count;
  endfunction

  function automatic void partitions_reset();
    for (int p = 0; p < NUM_PARTS; p++) begin
      part_valid[p] = '0;
      part_free[p]  = part_entries(p);
      for (int e = 0; e < MAX_ENTRIES; e++) begin
        part_mask[p][e]   = '0;
        part_thread[p][e] = 1'b0;
      end
    end
  endfunction

  // REFERENCE MODEL STATE
  // Indexed by the whole tag. Tags past the last register of a file stay
  // ready with no producer.
  bit ref_ready[TagSpace];
  shadow_t ref_shadow[TagSpace];
  int ref_part[TagSpace];
  dsp_group_t ref_hold[2];
  dsp_group_t ref_park;
  dsp_group_t ref_ds1;
  dsp_group_t ref_ds2;
  int ref_park_thread;
  int ref_park_need[NUM_PARTS];
  int ref_turn;  // thread of the last group to enter DS1
  bit ref_ds1_from_park;
  int ref_ds1_thread;
  int ref_ds2_thread;
  int ref_ds2_part[Width];
  int ref_ds2_pick[NUM_PARTS][Width];  // entry picked in DS1 for each rank, or -1

  function automatic void model_reset();
    for (int r = 0; r < TagSpace; r++) begin
      ref_ready[r]  = 1'b1;
      ref_shadow[r] = '0;
      ref_part[r]   = PartNone;
    end
    ref_hold[0] = '0;
    ref_hold[1] = '0;
    ref_park = '0;
    ref_ds1 = '0;
    ref_ds2 = '0;
    ref_park_thread = 0;
    for (int p = 0; p < NUM_PARTS; p++) ref_park_need[p] = 0;
    ref_turn = 0;
    ref_ds1_from_park = 0;
    ref_ds1_thread = 0;
    ref_ds2_thread = 0;
    for (int i = 0; i < Width; i++) ref_ds2_part[i] = 0;
    for (int p = 0; p < NUM_PARTS; p++) for (int k = 0; k < Width; k++) ref_ds2_pick[p][k] = -1;
  endfunction

  function automatic bit group_busy(dsp_group_t group);
    for (int i = 0; i < Width; i++) if (group[i].valid) return 1'b1;
    return 1'b0;
  endfunction

  // A flush bit per thread, as the ROB gives it. The model keeps two thread
  // slots, and the second is never used in the one-thread build.
  function automatic bit flushed(thread_vec_t flush, int thread);
    return (thread < NUM_THREADS) && (flush[thread] == 1'b1);
  endfunction

  function automatic dsp_group_t apply_masks(dsp_group_t group, br_mask_t kill, br_mask_t clear);
    dsp_group_t result = group;
    for (int i = 0; i < Width; i++) begin
      if ((group[i].br_mask & kill) != '0) result[i].valid = 1'b0;
      result[i].br_mask = group[i].br_mask & ~clear;
    end
    return result;
  endfunction

  // STEERING MODEL
  // Written as the rules read: rank once, then walk the group in order.
  int steer_part[Width];
  bit steer_ok;
  bit park_pass;  // the parked group would pass now
  int reserve_value;  // the APB field, as rn_recover drives it

  // A partition's reserve: the field, capped so that two reserves fit in the
  // partition and one thread can still take a whole group into it. With one
  // thread there is no reserve, whatever the field holds.
  function automatic int reserve_of(int p);
    int reserve = reserve_value;
    if (!TwoThreads) return 0;
    if (reserve > part_entries(p) / 2) reserve = part_entries(p) / 2;
    if (reserve > part_entries(p) - Width) reserve = part_entries(p) - Width;
    return reserve;
  endfunction

  function automatic void steer_model();
    int credit[NUM_PARTS];
    int ranked[NUM_ALU];
    int best;
    int branch_first;
    int branch_best;
    int agu_first;
    int general_count;
    int branch_count;
    int agu_count;
    int need[NUM_PARTS];

    for (int p = 0; p < NUM_PARTS; p++) begin
      credit[p] = part_free[p];
      for (int i = 0; i < Width; i++) begin
        if (ref_ds2[i].valid && (ref_ds2_part[i] == p)) credit[p]--;
      end
    end

    // rank by credit, highest first, lower index first on a tie
    for (int a = 0; a < NUM_ALU; a++) ranked[a] = a;
    for (int a = 1; a < NUM_ALU; a++) begin
      for (int b = a; b > 0; b--) begin
        if (credit[ranked[b]] > credit[ranked[b-1]]) begin
          int swap = ranked[b];
          ranked[b]   = ranked[b-1];
          ranked[b-1] = swap;
        end
      end
    end
    best = credit[ranked[0]];
    branch_first = (credit[1] > credit[0]) ? 1 : 0;
    branch_best = (credit[1] > credit[0]) ? credit[1] : credit[0];
    agu_first = (credit[PART_AGU1] > credit[PART_AGU0]) ? PART_AGU1 : PART_AGU0;

    general_count = 0;
    branch_count = 0;
    agu_count = 0;
    for (int j = 0; j < Width; j++) begin
      op_class_e op_class;
      steer_part[j] = 0;
      if (!ref_ds1[j].valid) continue;
      op_class = uop_class(ref_ds1[j].uop);
      if (op_class == CLASS_ALU) begin
        bit branch = uop_is_pc(ref_ds1[j].uop);
        int target = -1;
        for (int s = 0; s < 2; s++) begin
          preg_t tag = (s == 0) ? ref_ds1[j].src1_tag : ref_ds1[j].src2_tag;
          int writer = -1;
          int producer;
          bit from_ds2 = 1'b0;
          if (tag == 0) continue;
          for (int i = 0; i < j; i++) begin
            if (ref_ds1[i].valid && ref_ds1[i].dest_tag != 0 && ref_ds1[i].dest_tag == tag)
              writer = i;
          end
          if (writer >= 0) begin
            if (uop_class(
                    ref_ds1[writer].uop
                ) == CLASS_ALU && (!branch || uop_is_pc(
                    ref_ds1[writer].uop
                ))) begin
              target = steer_part[writer];
              cover_count[COV_AFFINITY_FOLLOW]++;
              break;
            end
            continue;
          end
          producer = ref_part[tag];
          for (int i = Width - 1; i >= 0; i--) begin
            if (ref_ds2[i].valid && ref_ds2[i].dest_tag != 0 && ref_ds2[i].dest_tag == tag) begin
              producer = ref_ds2_part[i];
              from_ds2 = 1'b1;
            end
          end
          if (branch ? (producer < NUM_BR_ALU && credit[producer] + 2 >= branch_best)
                     : (producer < NUM_ALU && credit[producer] + 2 >= best)) begin
            target = producer;
            cover_count[from_ds2?COV_AFFINITY_DS2 : COV_AFFINITY_OUTSIDE]++;
            if (from_ds2 && tag == preg_t'(NUM_PREGS - 1)) cover_count[COV_AFFINITY_DS2_TOP_TAG]++;
            break;
          end
        end
        if (target >= 0) begin
          steer_part[j] = target;
        end else if (branch) begin
          steer_part[j] = (branch_count % 2 == 0) ? branch_first : 1 - branch_first;
          branch_count++;
          cover_count[COV_BRANCH_ROTATION]++;
        end else begin
          steer_part[j] = ranked[general_count%NUM_ALU];
          general_count++;
          cover_count[COV_ROTATION]++;
        end
      end else if (op_class == CLASS_AGU) begin
        steer_part[j] = (agu_count % 2 == 0) ? agu_first : (PART_AGU0 + PART_AGU1 - agu_first);
        agu_count++;
      end else if (op_class == CLASS_MDU) begin
        steer_part[j] = PART_MDU;
      end else if (op_class == CLASS_FP) begin
        steer_part[j] = PART_FP;
      end else begin
        steer_part[j] = PART_STD;
      end
    end

    steer_ok = 1'b1;
    for (int p = 0; p < NUM_PARTS; p++) need[p] = 0;
    for (int j = 0; j < Width; j++) if (ref_ds1[j].valid) need[steer_part[j]]++;
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (need[p] > credit[p]) begin
        steer_ok = 1'b0;
        if (p == PART_FP) cover_count[COV_FP_STALL]++;
        if (credit[p] == 0) cover_count[COV_STALL_FULL_PART]++;
      end
    end

    // A thread holds its entries and those promised to its group in DS2. The
    // other thread keeps what its reserve still owes it. While the other
    // thread's parked group would fit beside that thread's own entries, it also
    // keeps what the parked group needs.
    begin
      bit credit_ok = steer_ok;
      int own = ref_ds1_thread;
      int other = 1 - ref_ds1_thread;
      bit park_here = group_busy(ref_park) && !flushed(rob_all_flush, ref_park_thread);
      park_pass = 1'b1;
      for (int p = 0; p < NUM_PARTS; p++) begin
        int reserve = reserve_of(p);
        int held[2];
        int keep_other;
        int keep_park;
        int keep_park_other;
        bit claim;
        for (int t = 0; t < 2; t++) begin
          held[t] = part_held(p, t);
          for (int i = 0; i < Width; i++) begin
            if (ref_ds2_thread == t && ref_ds2[i].valid && ref_ds2_part[i] == p) held[t]++;
          end
        end
        keep_other = (reserve - held[other] > 0) ? reserve - held[other] : 0;
        claim = park_here && ref_park_thread == other && ref_park_need[p] > 0 && part_entries(p) -
            held[other] - ref_park_need[p] >= ((reserve - held[own] > 0) ? reserve - held[own] : 0);
        if (need[p] > 0 && credit[p] - need[p] < keep_other) begin
          steer_ok = 1'b0;
          if (credit_ok) cover_count[COV_RESERVE_STALL]++;
          if (credit_ok && reserve_value > reserve) cover_count[COV_RESERVE_CLAMPED]++;
          if (credit_ok && held[other] > 0) cover_count[COV_RESERVE_HELD_OFFSET]++;
        end
        // the other thread's DS2 group counts toward what it holds
        if (need[p] > 0 && credit[p] - need[p] >= keep_other
            && credit[p] - need[p] < reserve - part_held(
                p, other
            )) begin
          cover_count[COV_RESERVE_DS2_HELD]++;
        end
        if (need[p] > 0 && claim && credit[p] - need[p] < ref_park_need[p]) begin
          if (steer_ok) cover_count[COV_CLAIM_STALL]++;
          steer_ok = 1'b0;
        end
        if (need[p] > 0 && reserve_value == 0 && credit[p] == need[p]) begin
          cover_count[COV_RESERVE_ZERO_FULL]++;
        end
        if (!TwoThreads && need[p] > 0 && reserve_value > 0 && credit[p] == need[p]) begin
          cover_count[COV_RESERVE_IGNORED]++;
        end

        // the parked group against its own reserve rule, from the same state
        keep_park_other = reserve - held[1-ref_park_thread];
        keep_park = (keep_park_other > 0) ? keep_park_other : 0;
        if (ref_park_need[p] > 0 && credit[p] - ref_park_need[p] < keep_park) park_pass = 1'b0;
      end
    end
  endfunction

  // SOURCE READINESS MODEL
  // The path that decided the last source: zero tag, older op in the group,
  // bus, register status ready, or waiting
  typedef enum int {
    PATH_ZERO,
    PATH_GROUP,
    PATH_BUS,
    PATH_STATUS,
    PATH_WAITING
  } path_e;
  path_e source_path;

  function automatic src_state_t source_model(int slot, preg_t tag);
    src_state_t result;
    bit bus_hit = 1'b0;
    bit bus_cancelled = 1'b0;
    shadow_t bus_shadow = '0;
    result.tag = tag;
    result.ready = 1'b0;
    result.shadow = '0;
    source_path = PATH_WAITING;
    if (tag == 0) begin
      result.ready = 1'b1;
      source_path = PATH_ZERO;
      return result;
    end
    if (tag == fp_tag('0)) cover_count[COV_FP_ZERO_WAITING] += int'(!ref_ready[tag]);
    for (int b = 0; b < NUM_BUS; b++) begin
      if (wkup_bus[b].valid && wkup_bus[b].tag == (tag ^ (preg_t'(1) << (PREG_W - 1)))) begin
        cover_count[COV_CLASS_APART]++;
      end
    end
    for (int j = 0; j < slot; j++) begin
      if (ref_ds2[j].valid && ref_ds2[j].dest_tag == tag) begin
        cover_count[COV_SRC_IN_GROUP]++;
        source_path = PATH_GROUP;
        return result;
      end
    end
    for (int b = 0; b < NUM_BUS; b++) begin
      if (wkup_bus[b].valid && wkup_bus[b].tag == tag) begin
        if ((wkup_bus[b].shadow & rpl_all_cancel) == '0) begin
          bus_hit = 1'b1;
          bus_shadow |= wkup_bus[b].shadow;
        end else begin
          bus_cancelled = 1'b1;
        end
      end
    end
    if (bus_hit) begin
      result.ready  = 1'b1;
      result.shadow = bus_shadow & ~rpl_all_confirm;
      cover_count[COV_SRC_BUS]++;
      source_path = PATH_BUS;
      return result;
    end
    if (bus_cancelled) cover_count[COV_SRC_BUS_CANCELLED]++;
    if (ref_ready[tag]) begin
      if ((ref_shadow[tag] & rpl_all_cancel) != '0) begin
        cover_count[COV_SRC_REG_CANCELLED]++;
        return result;
      end
      if ((ref_shadow[tag] & rpl_all_confirm) != '0) cover_count[COV_SRC_CONFIRMED]++;
      result.ready  = 1'b1;
      result.shadow = ref_shadow[tag] & ~rpl_all_confirm;
      source_path   = PATH_STATUS;
    end
    return result;
  endfunction

  // RENAME MODEL
  typedef enum int {
    MIX_ANY,
    MIX_SIX_MUL,  // six multiplies
    MIX_FEW_MUL,  // one or two multiplies alone
    MIX_NO_MDU
  } mix_e;

  dsp_group_t ren_pending[2];  // next group of each thread
  bit ren_has[2];
  mix_e ren_mix[2];
  dsp_group_t ren_group;
  int ren_group_thread;
  int ren_refused_thread;  // thread of a refused offer last cycle, or -1
  int thread_bias;  // percent of offers from thread 1
  bit ren_offer;
  bit ren_taken;
  int next_tag = 1;
  int next_fp_tag = 0;
  int next_rob[2];
  preg_t recent[$];
  preg_t recent_fp[$];

  function automatic preg_t fresh_tag();
    preg_t tag = preg_t'(next_tag);
    next_tag = (next_tag == NUM_PREGS - 1) ? 1 : next_tag + 1;
    recent.push_back(tag);
    if (recent.size() > RecentTags) void'(recent.pop_front());
    return tag;
  endfunction

  // FP destinations take every FP register, register 0 included
  function automatic preg_t fresh_fp_tag();
    preg_t tag = fp_tag(preg_idx_t'(next_fp_tag));
    next_fp_tag = (next_fp_tag == NUM_FP_PREGS - 1) ? 0 : next_fp_tag + 1;
    recent_fp.push_back(tag);
    if (recent_fp.size() > RecentTags) void'(recent_fp.pop_front());
    return tag;
  endfunction

  function automatic preg_t fp_source_tag();
    int roll = $urandom_range(99);
    int newest = (recent_fp.size() < Width) ? recent_fp.size() - 1 : Width - 1;
    if (roll < 5 || recent_fp.size() == 0) return fp_tag(preg_idx_t'($urandom_range(NUM_FP_PREGS - 1)));
    if (roll < 60) return recent_fp[$urandom_range(recent_fp.size()-1)];
    if (roll < 80) return recent_fp[recent_fp.size()-1-$urandom_range(newest)];
    return fp_tag(preg_idx_t'($urandom_range(NUM_FP_PREGS - 1)));
  endfunction

  // An FP op of every kind of operands. An FMA takes a third source while the
  // group has fewer than two.
  function automatic dsp_uop_t random_fp_op(dsp_uop_t op, inout int src3_count);
    int kind = $urandom_range(9);
    op.fmt = fp_fmt_e'($urandom_range(1));
    op.rm = fp_rm_e'($urandom_range(4));
    op.use_imm = 1'b0;
    if (kind < 4 && src3_count >= 2) kind = 4;
    unique case (kind)
      0, 1, 2, 3: begin
        op.uop = uop_e'($urandom_range(int'(UOP_FNMADD), int'(UOP_FMADD)));
        op.src1_tag = fp_source_tag();
        op.src2_tag = fp_source_tag();
        op.src3_tag = fp_source_tag();
        op.dest_tag = fresh_fp_tag();
        src3_count++;
      end
      4: begin
        op.uop = ($urandom_range(1) == 0) ? uop_e'($urandom_range(int'(UOP_FMUL), int'(UOP_FADD))) :
            uop_e'($urandom_range(int'(UOP_FMAX), int'(UOP_FSGNJ)));
        op.src1_tag = fp_source_tag();
        op.src2_tag = fp_source_tag();
        op.dest_tag = fresh_fp_tag();
      end
      5: begin
        op.uop = ($urandom_range(1) == 0) ? UOP_FDIV : UOP_FSQRT;
        op.src1_tag = fp_source_tag();
        op.src2_tag = (op.uop == UOP_FDIV) ? fp_source_tag() : '0;
        op.dest_tag = fresh_fp_tag();
      end
      6: begin
        op.uop = uop_e'($urandom_range(int'(UOP_FLE), int'(UOP_FEQ)));
        op.src1_tag = fp_source_tag();
        op.src2_tag = fp_source_tag();
        op.dest_tag = fresh_tag();
      end
      7: begin
        op.uop = ($urandom_range(1) == 0) ? UOP_FCLASS :
            ($urandom_range(1) == 0) ? UOP_FMV_X_F :
            uop_e'($urandom_range(int'(UOP_FCVT_LU_F), int'(UOP_FCVT_W_F)));
        op.src1_tag = fp_source_tag();
        op.dest_tag = fresh_tag();
      end
      8: begin
        op.uop = ($urandom_range(1) == 0) ? UOP_FMV_F_X :
            uop_e'($urandom_range(int'(UOP_FCVT_F_LU), int'(UOP_FCVT_F_W)));
        op.src1_tag = source_tag();
        op.dest_tag = fresh_fp_tag();
      end
      default: begin
        op.uop = UOP_FCVT_F_F;
        op.src1_tag = fp_source_tag();
        op.dest_tag = fresh_fp_tag();
      end
    endcase
    return op;
  endfunction

  function automatic preg_t source_tag();
    int roll = $urandom_range(99);
    int newest = (recent.size() < Width) ? recent.size() - 1 : Width - 1;
    if (roll < 15 || recent.size() == 0) return '0;
    if (roll < 65) return recent[$urandom_range(recent.size()-1)];

    // The destinations of the group ahead, which is usually in DS2 by then
    if (roll < 75) return recent[recent.size()-1-$urandom_range(newest)];
    return preg_t'($urandom_range(NUM_PREGS - 1, 1));
  endfunction

  function automatic br_mask_t random_mask();
    br_mask_t mask = '0;
    for (int b = 0; b < BR_MASK_W; b++) if ($urandom_range(99) < 8) mask[b] = 1'b1;
    return mask;
  endfunction

  // The thread bit of a valid slot. With one thread rename may drive either
  // value, which dispatch ignores.
  function automatic thread_t slot_thread(int thread);
    return TwoThreads ? thread_t'(thread) : thread_t'($urandom_range(1));
  endfunction

  // The thread bits of empty slots are random, because only valid slots name
  // the thread of a group.
  function automatic dsp_group_t random_group(int thread, mix_e mix);
    dsp_group_t group = '0;
    int muls = $urandom_range(2, 1);
    // Some groups sit wholly behind one older branch, so that one kill can
    // take the whole group.
    br_mask_t shadow = ($urandom_range(
        99
    ) < 20) ? br_mask_t'(1) << $urandom_range(
        BR_MASK_W - 1
    ) : '0;
    int src3_count = 0;
    for (int i = 0; i < Width; i++) group[i].thread = 1'($urandom_range(1));
    if (mix == MIX_SIX_MUL || mix == MIX_FEW_MUL) begin
      for (int i = 0; i < Width; i++) begin
        if (mix == MIX_FEW_MUL && i >= muls) break;
        group[i].valid = 1'b1;
        group[i].thread = slot_thread(thread);
        group[i].uop = UOP_MUL;
        group[i].br_mask = random_mask() | shadow;
        group[i].rob_idx = rob_idx_t'(next_rob[thread]);
        next_rob[thread]++;
        group[i].src1_tag = source_tag();
        group[i].src2_tag = source_tag();
        group[i].dest_tag = fresh_tag();
      end
      return group;
    end
    for (int i = 0; i < Width; i++) begin
      int roll;
      if (i > 0 && group[i-1].valid && uop_class(
              group[i-1].uop
          ) == CLASS_AGU && !uop_is_load(
              group[i-1].uop
          )) begin
        group[i] = group[i-1];
        group[i].uop = UOP_STD;
        group[i].part = 1'b1;
        group[i].use_imm = 1'b0;
        // FSW and FSD send FP store data
        group[i].src1_tag = ($urandom_range(99) < 30) ? fp_source_tag() : source_tag();
        if (tag_is_fp(group[i].src1_tag)) cover_count[COV_FP_STORE_DATA]++;
        group[i].src2_tag = '0;
        continue;
      end
      if ($urandom_range(99) < 10) continue;
      group[i].valid = 1'b1;
      group[i].thread = slot_thread(thread);
      group[i].imm = $urandom();
      group[i].br_mask = random_mask() | shadow;
      group[i].rob_idx = rob_idx_t'(next_rob[thread]);
      next_rob[thread]++;
      group[i].src1_tag = source_tag();
      roll = $urandom_range(99);
      if (mix == MIX_NO_MDU && roll >= 58 && roll < 68) roll = 0;
      // A share of the groups is mostly FP, so that the FP partition fills
      if ($urandom_range(99) < ((next_rob[thread] / 64) % 4 == 0 ? 60 : 8)) begin
        group[i] = random_fp_op(group[i], src3_count);
        continue;
      end
      if (roll < 45) begin
        group[i].uop = uop_e'($urandom_range(int'(UOP_SRAW), int'(UOP_ADD)));
        group[i].use_imm = 1'($urandom_range(1));
        group[i].src2_tag = group[i].use_imm ? '0 : source_tag();
        group[i].dest_tag = ($urandom_range(99) < 5) ? '0 : fresh_tag();
      end else if (roll < 58) begin
        group[i].uop = uop_e'($urandom_range(int'(UOP_BGEU), int'(UOP_AUIPC)));
        group[i].br_owner = (group[i].uop != UOP_AUIPC);
        group[i].br_tag = br_tag_t'($urandom());
        group[i].src2_tag = (group[i].uop >= UOP_BEQ) ? source_tag() : '0;
        group[i].dest_tag = (group[i].uop >= UOP_BEQ) ? '0 : fresh_tag();
      end else if (roll < 68) begin
        group[i].uop = uop_e'($urandom_range(int'(UOP_REMUW), int'(UOP_MUL)));
        group[i].src2_tag = source_tag();
        group[i].dest_tag = fresh_tag();
      end else if (roll < 84 || i == Width - 1) begin
        group[i].uop = uop_e'($urandom_range(int'(UOP_LWU), int'(UOP_LB)));
        group[i].use_imm = 1'b1;
        group[i].dest_tag = fresh_tag();
        if ($urandom_range(99) < 25) begin
          group[i].uop = ($urandom_range(1) == 0) ? UOP_FLW : UOP_FLD;
          group[i].dest_tag = fresh_fp_tag();
        end
      end else begin
        group[i].uop = uop_e'($urandom_range(int'(UOP_SD), int'(UOP_SB)));
        group[i].use_imm = 1'b1;
      end
    end
    return group;
  endfunction

  // STIMULUS
  typedef enum int {
    MODE_MIXED,
    MODE_STARVE,
    MODE_BLOCK
  } mode_e;

  mode_e mode;
  bit mdu_frozen;  // MDU entries are not released
  bit block_flush;  // flush thread 1 as the block mix starts, to drop its multiplies
  int thread_idle[2];  // cycles a thread has had work but no write
  int thread_idle_max[2][3];  // longest such run per mode
  int init_delay;
  int init_count;
  int cycles_since_reset;
  int reset_hold;
  int stall_run;
  thread_vec_t flush_request;  // the ROB's request in F, which dispatch sees in F+1

  function automatic shadow_t random_shadow();
    shadow_t shadow = '0;
    if ($urandom_range(1) != 0) shadow[$urandom_range(SHADOW_W-1)] = 1'b1;
    if ($urandom_range(3) == 0) shadow[$urandom_range(SHADOW_W-1)] = 1'b1;
    return shadow;
  endfunction

  task automatic drive_inputs(int cycle);
    int kill_percent;
    // reset in the middle of traffic
    if (reset_hold > 0) begin
      reset_hold--;
      if (reset_hold == 0) rst_n = 1'b1;
    end else if (cycle > 200 && mode == MODE_MIXED && $urandom_range(1499) == 0) begin
      rst_n = 1'b0;
      reset_hold = $urandom_range(3, 1);
      if (group_busy(ref_ds1) || group_busy(ref_ds2)) cover_count[COV_RESET_BUSY]++;
    end

    if (!rst_n) begin
      model_reset();
      partitions_reset();
      init_count = 0;
      init_delay = ($urandom_range(1) == 0) ? 0 : $urandom_range(30, 1);
      cycles_since_reset = 0;
    end

    // Every window of 500 cycles draws its release rate, reserve and thread
    // mix. Some windows run the two stress mixes without flushes or resets:
    // six-multiply groups of thread 0 against one- or two-multiply groups of
    // thread 1, and thread 0 stuck on a full MDU partition beside thread 1
    // without MDU ops.
    if (cycle % 500 == 0) begin
      int choice = $urandom_range(3);
      release_percent = (choice == 0) ? 1 : (choice == 1) ? 4 : (choice == 2) ? 12 : 35;
      choice = $urandom_range(7);
      reserve_value = (choice < 3) ?
          0 : (choice < 4) ? $urandom_range(4, 1) : (choice == 4) ? reserve_of(0) : (choice == 5) ?
          $urandom_range(part_entries(0) - Width, 5) : (1 << RESERVE_W) - 1;
      choice = $urandom_range(3);
      thread_bias = (choice == 0) ? 50 : (choice == 1) ? 10 : (choice == 2) ? 90 : 0;
      choice = $urandom_range(19);
      mode = (cycle < 1000 || choice < 14) ? MODE_MIXED : (choice < 17) ? MODE_STARVE : MODE_BLOCK;
      // Both stress mixes set one thread against the other.
      if (!TwoThreads) mode = MODE_MIXED;
      ren_mix[0] = MIX_ANY;
      ren_mix[1] = MIX_ANY;
      mdu_frozen = 1'b0;
      if (mode == MODE_STARVE) begin
        release_percent = 6;
        reserve_value = 0;
        thread_bias = 50;
        ren_mix[0] = MIX_SIX_MUL;
        ren_mix[1] = MIX_FEW_MUL;
      end else if (mode == MODE_BLOCK) begin
        release_percent = 12;
        thread_bias = 50;
        ren_mix[0] = MIX_SIX_MUL;
        ren_mix[1] = MIX_NO_MDU;
        mdu_frozen = 1'b1;
        block_flush = 1'b1;
      end
      thread_idle[0] = 0;
      thread_idle[1] = 0;
    end

    prf_dsp_init_done = rst_n && (init_count >= init_delay);

    // RENAME
    // Each thread keeps its next group, with last cycle's masks applied. A
    // refused group stays its thread's next one, and rename may offer the other
    // thread's group instead. A group of a flushed thread is dropped in F+1.
    if (ren_offer && ren_taken) ren_has[ren_group_thread] = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!ren_has[t]) continue;
      if (flushed(flush_request, t)) begin
        ren_has[t] = 1'b0;
        continue;
      end
      if (flush_request != '0) cover_count[COV_FLUSH_REN_KEPT]++;
      ren_pending[t] = apply_masks(ren_pending[t], rcv_all_kill_mask, rcv_all_clear_mask);
      if (!group_busy(ren_pending[t])) ren_has[t] = 1'b0;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!ren_has[t] && $urandom_range(99) < 85) begin
        ren_pending[t] = random_group(t, ren_mix[t]);
        ren_has[t] = group_busy(ren_pending[t]);
      end
    end
    begin
      bit ready_now[2];
      int pick;
      for (int t = 0; t < 2; t++) begin
        ready_now[t] = prf_dsp_init_done && (rst_n ? flush_request : '0) == '0 &&
            !group_busy(ref_hold[t]);
      end
      pick = 0;
      if (TwoThreads) begin
        pick = ($urandom_range(99) < thread_bias) ? 1 : 0;
        if (!ren_has[pick]) pick = 1 - pick;
        if (ren_has[1-pick] && !ready_now[pick] && ready_now[1-pick]
            && $urandom_range(99) < 80) begin
          pick = 1 - pick;
        end
      end
      ren_offer = ren_has[pick] && $urandom_range(99) < 92;
      if (ren_offer) begin
        if (ren_refused_thread == 1 - pick) cover_count[COV_OFFER_SWITCHED]++;
        ren_group_thread = pick;
        ren_group = ren_pending[pick];
      end
    end
    ren_dsp_valid = ren_offer;
    ren_dsp_group = ren_offer ? ren_group : '0;

    // kill, clear and flush
    rcv_all_kill_mask = '0;
    rcv_all_clear_mask = '0;
    // Kills and cancels are drawn more often beside a flush of one thread.
    kill_percent = (flush_request != '0 && flush_request != '1) ? 40 : 4;
    if ($urandom_range(99) < kill_percent) rcv_all_kill_mask[$urandom_range(BR_MASK_W-1)] = 1'b1;
    // Aim some kills at the whole of a waiting group or of a DS1 group that
    // may be stuck beside one.
    if (rst_n && $urandom_range(99) < 4) begin
      int target = $urandom_range(3);
      dsp_group_t aimed = (target == 0) ? ref_park : (target == 1) ? ref_ds1 : ref_hold[target-2];
      br_mask_t common = '1;
      for (int i = 0; i < Width; i++) if (aimed[i].valid) common &= aimed[i].br_mask;
      if (group_busy(aimed) && common != '0) begin
        for (int b = 0; b < BR_MASK_W; b++) begin
          if (common[b]) begin
            rcv_all_kill_mask[b] = 1'b1;
            break;
          end
        end
      end
    end
    if ($urandom_range(99) < 6) begin
      rcv_all_clear_mask[$urandom_range(BR_MASK_W-1)] = 1'b1;
      rcv_all_clear_mask &= ~rcv_all_kill_mask;
    end
    rob_all_flush = rst_n ? flush_request : '0;
    flush_request = '0;
    if (rst_n && mode == MODE_MIXED && $urandom_range(149) == 0) begin
      int choice = $urandom_range(3);
      flush_request = thread_vec_t'((choice == 0) ? 2'b11 : (choice == 1) ? 2'b10 : 2'b01);
      if (!TwoThreads) flush_request = '1;
    end

    if (block_flush && rst_n) begin
      flush_request = flush_request | thread_vec_t'(2'b10);
      block_flush = 1'b0;
    end

    // Aim some flushes at a parked group, at the group in DS1 beside it, and at
    // a DS1 group with the other thread's group held behind it.
    if (rst_n && mode == MODE_MIXED && group_busy(ref_park) && $urandom_range(19) == 0) begin
      flush_request[($urandom_range(1)==0)?ref_park_thread : 1-ref_park_thread] = 1'b1;
    end
    if (rst_n && mode == MODE_MIXED && group_busy(
            ref_ds1
        ) && group_busy(
            ref_hold[1-ref_ds1_thread]
        ) && $urandom_range(
            39
        ) == 0) begin
      flush_request[ref_ds1_thread] = 1'b1;
    end

    // buses, some aimed at the sources in DS2
    for (int b = 0; b < NUM_BUS; b++) begin
      int roll = $urandom_range(99);
      wkup_bus[b] = '0;
      if ($urandom_range(99) < 35) begin
        wkup_bus[b].valid = 1'b1;
        if (roll < 35 && recent.size() > 0) begin
          wkup_bus[b].tag = recent[$urandom_range(recent.size()-1)];
        end else if (roll < 45 && recent_fp.size() > 0) begin
          wkup_bus[b].tag = recent_fp[$urandom_range(recent_fp.size()-1)];
        end else if (roll < 62) begin
          wkup_bus[b].tag = dsp_rgs_ds2_tag[$urandom_range(2*Width-1)];
        end else if (roll < 72) begin
          wkup_bus[b].tag = dsp_rgs_ds2_src3_tag[$urandom_range(1)];
        end else if (roll < 80) begin
          // the other class of a DS2 source, which must wake nothing
          wkup_bus[b].tag = dsp_rgs_ds2_tag[$urandom_range(2*Width-1)] ^
              (preg_t'(1) << (PREG_W - 1));
          if (!tag_exists(wkup_bus[b].tag)) wkup_bus[b].valid = 1'b0;
        end else if (roll < 90) begin
          wkup_bus[b].tag = fp_tag(preg_idx_t'($urandom_range(NUM_FP_PREGS - 1)));
        end else begin
          wkup_bus[b].tag = preg_t'($urandom_range(NUM_PREGS - 1, 1));
        end
        if (wkup_bus[b].tag == '0) wkup_bus[b].valid = 1'b0;
        wkup_bus[b].shadow = ($urandom_range(1) != 0) ? '0 : random_shadow();
      end
    end

    // cancel and confirm, sometimes aimed at a bus of this cycle
    rpl_all_cancel  = '0;
    rpl_all_confirm = '0;
    if ($urandom_range(99) < kill_percent + 6) begin
      int b = $urandom_range(NUM_BUS - 1);
      if (wkup_bus[b].valid && wkup_bus[b].shadow != '0 && $urandom_range(1) != 0) begin
        rpl_all_cancel = wkup_bus[b].shadow;
      end else begin
        rpl_all_cancel[$urandom_range(SHADOW_W-1)] = 1'b1;
      end
    end
    if ($urandom_range(99) < 20) rpl_all_confirm = random_shadow() & ~rpl_all_cancel;

    for (int p = 0; p < NUM_PARTS; p++) begin
      prt_dsp_valid_vec[p]  = part_valid[p];
      prt_dsp_free_count[p] = (ENT_IDX_W + 1)'(part_free[p]);
      for (int t = 0; t < NUM_THREADS; t++)
      prt_dsp_thread_count[p][t] = ent_count_t'(part_held(p, t));
    end
    rcv_dsp_reserve = reserve_t'(reserve_value);
  endtask

  // CHECK AND PREDICT
  // Runs after the inputs have settled, compares every output with the model
  // and computes the state of the next cycle.
  ent_write_t expect_write[NUM_PARTS][Width];
  pld_write_t expect_pld[NUM_PARTS][Width];
  reg_alloc_t expect_alloc[Width];

  // Where the next DS1 group comes from
  typedef enum int {
    FROM_NONE,
    FROM_PARK,
    FROM_HOLD,
    FROM_OFFER
  } source_e;

  // Oldest waiting group of a thread outside DS1: the parked group, then the
  // holding register, then rename's group taken in this cycle. Groups of a
  // thread flushed in this cycle are absent.
  function automatic source_e oldest(int thread, bit taken);
    if (flushed(rob_all_flush, thread)) return FROM_NONE;
    if (group_busy(ref_park) && ref_park_thread == thread) return FROM_PARK;
    if (group_busy(ref_hold[thread])) return FROM_HOLD;
    if (taken && ren_group_thread == thread) return FROM_OFFER;
    return FROM_NONE;
  endfunction

  task automatic check_cycle();
    bit expect_ready[2];
    bit busy1;
    bit ds1_here;
    bit pass;
    bit fail_here;
    bit taken;
    int own;
    int other;
    source_e own_next;
    source_e other_next;
    source_e chosen;
    int chosen_thread;
    bit park_now;
    dsp_group_t chosen_group;
    dsp_group_t next_hold[2];
    dsp_group_t next_park;
    dsp_group_t next_ds1;
    dsp_group_t next_ds2;
    int next_park_thread;
    int next_ds1_thread;
    int next_ds2_thread;
    bit [MAX_ENTRIES-1:0] reserved[NUM_PARTS];
    int writes = 0;

    if (!rst_n) begin
      if (dsp_ren_ready !== '0) fail("dsp_ren_ready high during reset");
      ren_taken = 1'b0;
      return;
    end

    // register status read ports, against the model state
    for (int k = 0; k < 2 * Width; k++) begin
      preg_t tag1 = dsp_rgs_ds1_tag[k];
      preg_t tag2 = dsp_rgs_ds2_tag[k];
      if (32'(rgs_dsp_ds1_part[k]) != ref_part[tag1]) begin
        fail($sformatf(
             "DS1 read %0d of p%0d gave partition %0d, expected %0d",
             k,
             tag1,
             rgs_dsp_ds1_part[k],
             ref_part[tag1]
             ));
      end
      if (rgs_dsp_ds2_state[k].ready !== ref_ready[tag2]
          || rgs_dsp_ds2_state[k].shadow !== ref_shadow[tag2]) begin
        fail($sformatf(
             "DS2 read %0d of p%0d gave %b/%h, expected %b/%h",
             k,
             tag2,
             rgs_dsp_ds2_state[k].ready,
             rgs_dsp_ds2_state[k].shadow,
             ref_ready[tag2],
             ref_shadow[tag2]
             ));
      end
    end
    for (int k = 0; k < 2; k++) begin
      preg_t tag3 = dsp_rgs_ds2_src3_tag[k];
      if (rgs_dsp_ds2_src3_state[k].ready !== ref_ready[tag3]
          || rgs_dsp_ds2_src3_state[k].shadow !== ref_shadow[tag3]) begin
        fail($sformatf("DS2 third-source read %0d of %h gave %b/%h, expected %b/%h", k, tag3,
                       rgs_dsp_ds2_src3_state[k].ready, rgs_dsp_ds2_src3_state[k].shadow,
                       ref_ready[tag3], ref_shadow[tag3]));
      end
    end
    // steering, credit and the handshake
    busy1 = group_busy(ref_ds1);
    steer_model();
    for (int t = 0; t < NUM_THREADS; t++) begin
      expect_ready[t] = prf_dsp_init_done && (rob_all_flush == '0) && !group_busy(ref_hold[t]);
      if (dsp_ren_ready[t] !== expect_ready[t]) begin
        fail($sformatf("dsp_ren_ready[%0d] %b, expected %b", t, dsp_ren_ready[t], expect_ready[t]));
      end
    end
    taken = ren_dsp_valid && expect_ready[ren_group_thread];
    if (ren_dsp_valid && !taken) cover_count[COV_REFUSED]++;
    ren_refused_thread = (ren_dsp_valid && !taken) ? ren_group_thread : -1;

    // NEXT DS1 GROUP
    // A DS1 group of a flushed thread counts as absent. When the DS1 group
    // moves or DS1 is empty, the other thread's oldest group goes first, except
    // a parked group that would not pass while this thread has another group.
    // A failing group parks when the other thread's oldest group may take DS1,
    // and stays in DS1 otherwise.
    ds1_here = busy1 && !flushed(rob_all_flush, ref_ds1_thread);
    pass = ds1_here && steer_ok;
    fail_here = ds1_here && !steer_ok;
    own = ds1_here ? ref_ds1_thread : ref_turn;
    other = 1 - own;
    own_next = oldest(own, taken);
    other_next = oldest(other, taken);
    park_now = 1'b0;
    chosen = FROM_NONE;
    chosen_thread = own;
    if (fail_here) begin
      if (other_next != FROM_NONE && (other_next != FROM_PARK || park_pass)) begin
        park_now = 1'b1;
        chosen = other_next;
        chosen_thread = other;
      end
    end else if (other_next != FROM_NONE
                 && (other_next != FROM_PARK || park_pass || own_next == FROM_NONE)) begin
      chosen = other_next;
      chosen_thread = other;
    end else begin
      chosen = own_next;
    end
    case (chosen)
      FROM_PARK: chosen_group = ref_park;
      FROM_HOLD: chosen_group = ref_hold[chosen_thread];
      FROM_OFFER: chosen_group = ren_dsp_group;
      default: chosen_group = '0;
    endcase

    if (busy1) cover_count[steer_ok?COV_MOVE : COV_STALL]++;
    if (taken && fail_here && !park_now) cover_count[COV_HOLD_TAKE]++;
    if (group_busy(ref_hold[0]) && group_busy(ref_hold[1])) cover_count[COV_HOLD_BOTH]++;
    if (!ds1_here && own_next != FROM_NONE && other_next != FROM_NONE) begin
      cover_count[COV_TURN_EMPTY]++;
    end
    if (park_now) cover_count[(chosen==FROM_PARK)?COV_PARK_SWAP : COV_PARK]++;
    if (chosen == FROM_PARK) cover_count[park_pass?COV_PARK_RETURN_PASS : COV_PARK_RETURN_ALONE]++;
    if (group_busy(
            ref_park
        ) && !flushed(
            rob_all_flush, ref_park_thread
        ) && chosen != FROM_PARK) begin
      cover_count[COV_PARK_WAITS]++;
      if (pass && ref_ds1_thread != ref_park_thread) cover_count[COV_OTHER_STREAMS]++;
    end
    if (fail_here && ref_ds1_from_park) cover_count[COV_PARK_FAILS_AGAIN]++;
    if (group_busy(ref_park)) begin
      bit any_killed = 1'b0;
      bit all_killed = 1'b1;
      for (int i = 0; i < Width; i++) begin
        if (ref_park[i].valid && (ref_park[i].br_mask & rcv_all_kill_mask) != '0) any_killed = 1;
        if (ref_park[i].valid && (ref_park[i].br_mask & rcv_all_kill_mask) == '0) all_killed = 0;
        if (ref_park[i].valid && (ref_park[i].br_mask & rcv_all_clear_mask) != '0) begin
          cover_count[COV_PARK_CLEAR]++;
        end
      end
      if (any_killed) cover_count[all_killed?COV_PARK_KILLED : COV_PARK_KILL_PART]++;
      if (flushed(rob_all_flush, ref_park_thread)) cover_count[COV_PARK_FLUSH]++;
      if (rob_all_flush != '0 && !flushed(rob_all_flush, ref_park_thread)) begin
        cover_count[COV_PARK_OTHER_FLUSH]++;
      end
      if (flush_request != '0) cover_count[COV_PARK_FLUSH_REQUEST]++;
    end
    for (int t = 0; t < 2; t++) begin
      if (group_busy(ref_hold[t])) begin
        for (int i = 0; i < Width; i++) begin
          if (ref_hold[t][i].valid && (ref_hold[t][i].br_mask & rcv_all_kill_mask) != '0) begin
            cover_count[COV_HOLD_KILL]++;
          end
        end
        if (flushed(rob_all_flush, t)) cover_count[COV_HOLD_FLUSH]++;
        if (rob_all_flush != '0 && !flushed(rob_all_flush, t)) cover_count[COV_FLUSH_HOLD_KEPT]++;
      end
    end

    // The DS1 read ports serve the chosen group whenever DS1 takes it.
    if (chosen != FROM_NONE && (!fail_here || park_now)) begin
      for (int i = 0; i < Width; i++) begin
        if (chosen_group[i].valid && (dsp_rgs_ds1_tag[2*i] !== chosen_group[i].src1_tag
                                      || dsp_rgs_ds1_tag[2*i+1] !== chosen_group[i].src2_tag)) begin
          fail($sformatf("DS1 slot %0d reads the wrong source tags", i));
        end
      end
    end

    if (taken && cycles_since_reset == 0) cover_count[COV_FIRST_CYCLE_TAKE]++;
    if (taken && flush_request != '0) cover_count[COV_TAKE_IN_REQUEST]++;
    if (rob_all_flush == '1) cover_count[COV_FLUSH_BOTH]++;
    if (rob_all_flush != '0 && rob_all_flush != '1) begin
      cover_count[COV_FLUSH_ONE]++;
      if (rcv_all_kill_mask != '0 && (busy1 && !flushed(
              rob_all_flush, ref_ds1_thread
          ) || group_busy(
              ref_ds2
          ) && !flushed(
              rob_all_flush, ref_ds2_thread
          )))
        cover_count[COV_FLUSH_ONE_KILL]++;
      if (rpl_all_cancel != '0 && group_busy(ref_ds2) && !flushed(rob_all_flush, ref_ds2_thread))
        cover_count[COV_FLUSH_ONE_CANCEL]++;
      if (busy1 && !flushed(rob_all_flush, ref_ds1_thread))
        cover_count[steer_ok?COV_FLUSH_OTHER_MOVES : COV_FLUSH_OTHER_STUCK]++;
    end

    // DS2 writes
    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int i = 0; i < Width; i++) begin
        expect_write[p][i] = '0;
        expect_pld[p][i]   = '0;
      end
    end
    for (int p = 0; p < NUM_PARTS; p++) reserved[p] = '0;
    for (int i = 0; i < Width; i++) begin
      expect_alloc[i] = '0;
      if (!ref_ds2[i].valid) continue;
      begin
        int p = ref_ds2_part[i];
        int rank = 0;
        int found;
        ent_init_t entry;
        payload_t payload;
        for (int j = 0; j < i; j++) if (ref_ds2[j].valid && ref_ds2_part[j] == p) rank++;
        found = ref_ds2_pick[p][rank];
        if (found >= 0) reserved[p][found] = 1'b1;
        // An op killed in its DS2 cycle is still written: the entry, its payload
        // and its register allocation. Only the partition leaves the entry free.
        if (flushed(rob_all_flush, ref_ds2_thread)) continue;
        if ((ref_ds2[i].br_mask & rcv_all_kill_mask) != '0) cover_count[COV_KILL_DS2]++;
        if (!TwoThreads && ref_ds2[i].thread == 1'b1) cover_count[COV_THREAD_BIT_IGNORED]++;
        if (found < 0) begin
          fail($sformatf("model: no free entry in partition %0d for DS2 slot %0d", p, i));
          continue;
        end
        entry.src1 = source_model(i, ref_ds2[i].src1_tag);
        entry.src2 = source_model(i, ref_ds2[i].src2_tag);
        entry.src3 = source_model(i, ref_ds2[i].src3_tag);
        unique case (source_path)
          PATH_GROUP: cover_count[COV_SRC3_IN_GROUP]++;
          PATH_BUS: cover_count[COV_SRC3_BUS]++;
          PATH_STATUS: cover_count[COV_SRC3_REG]++;
          PATH_WAITING: cover_count[COV_SRC3_WAITING]++;
          default: ;
        endcase
        if (p == PART_FP) cover_count[COV_FP_WRITE]++;
        if (uop_is_load(ref_ds2[i].uop) && tag_is_fp(ref_ds2[i].dest_tag)) begin
          cover_count[COV_FP_LOAD]++;
        end
        entry.dest_tag = ref_ds2[i].dest_tag;
        entry.rob_idx = ref_ds2[i].rob_idx;
        entry.part = ref_ds2[i].part;
        entry.br_mask = ref_ds2[i].br_mask & ~rcv_all_clear_mask;
        entry.kind.is_load = uop_is_load(ref_ds2[i].uop);
        entry.kind.is_mul = uop_is_mul(ref_ds2[i].uop) ||
            (uop_class(ref_ds2[i].uop) == CLASS_FP && !uop_is_fp_long(ref_ds2[i].uop));
        entry.kind.is_div = uop_is_div(ref_ds2[i].uop) || uop_is_fp_long(ref_ds2[i].uop);
        entry.kind.is_pc = uop_is_pc(ref_ds2[i].uop);
        entry.thread = thread_t'(ref_ds2_thread);
        payload.uop = ref_ds2[i].uop;
        payload.use_imm = ref_ds2[i].use_imm;
        payload.imm = ref_ds2[i].imm;
        payload.br_owner = ref_ds2[i].br_owner;
        payload.br_tag = ref_ds2[i].br_tag;
        payload.fmt = ref_ds2[i].fmt;
        payload.rm = ref_ds2[i].rm;
        expect_write[p][i] = '{valid: 1'b1, idx: ent_idx_t'(found), ent: entry};
        expect_pld[p][i] = '{valid: 1'b1, idx: ent_idx_t'(found), data: payload};
        expect_alloc[i] = '{
            valid: ref_ds2[i].dest_tag != 0,
            tag: ref_ds2[i].dest_tag,
            part: part_idx_t'(p)
        };
        writes++;
      end
    end
    if (writes == Width) cover_count[COV_SIX_WRITES]++;
    begin
      int third = 0;
      for (int i = 0; i < Width; i++) begin
        if (ref_ds2[i].valid && ref_ds2[i].src3_tag != '0 && !flushed(rob_all_flush, ref_ds2_thread))
          third++;
      end
      if (third == 2) cover_count[COV_SRC3_TWO]++;
      if (third > 2) fail($sformatf("model: DS2 group with %0d third sources", third));
    end
    if (writes > 0 && ref_ds2_thread == 1) cover_count[COV_THREAD1_WRITE]++;
    if (writes > 0 && rob_all_flush != '0) cover_count[COV_FLUSH_OTHER_WRITES]++;

    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int i = 0; i < Width; i++) begin
        if (dsp_prt_write[p][i].valid !== expect_write[p][i].valid) begin
          fail($sformatf(
               "partition %0d slot %0d write valid %b, expected %b",
               p,
               i,
               dsp_prt_write[p][i].valid,
               expect_write[p][i].valid
               ));
        end else if (expect_write[p][i].valid) begin
          if (dsp_prt_write[p][i] !== expect_write[p][i]) begin
            fail($sformatf(
                 "partition %0d slot %0d entry write %h, expected %h",
                 p,
                 i,
                 dsp_prt_write[p][i],
                 expect_write[p][i]
                 ));
          end
          if (dsp_pld_write[p][i] !== expect_pld[p][i]) begin
            fail($sformatf(
                 "partition %0d slot %0d payload write %h, expected %h",
                 p,
                 i,
                 dsp_pld_write[p][i],
                 expect_pld[p][i]
                 ));
          end
        end
        if (dsp_pld_write[p][i].valid !== expect_pld[p][i].valid) begin
          fail($sformatf("partition %0d slot %0d payload valid wrong", p, i));
        end
      end
    end
    for (int i = 0; i < Width; i++) begin
      if (dsp_rgs_alloc[i].valid !== expect_alloc[i].valid
          || (expect_alloc[i].valid && dsp_rgs_alloc[i] !== expect_alloc[i])) begin
        fail($sformatf("allocation %0d is %h, expected %h", i, dsp_rgs_alloc[i], expect_alloc[i]));
      end
    end

    // next state of the register status
    for (int r = 1; r < TagSpace; r++) begin
      bit woken = 1'b0;
      bit claimed = 1'b0;
      bit cancelled = (ref_shadow[r] & rpl_all_cancel) != '0;
      shadow_t wake_shadow = '0;
      int claim_part = 0;
      if (!tag_exists(preg_t'(r))) continue;
      for (int b = 0; b < NUM_BUS; b++) begin
        if (wkup_bus[b].valid && int'(wkup_bus[b].tag) == r
            && (wkup_bus[b].shadow & rpl_all_cancel) == '0) begin
          woken = 1'b1;
          wake_shadow |= wkup_bus[b].shadow & ~rpl_all_confirm;
        end
      end
      for (int i = 0; i < Width; i++) begin
        if (expect_alloc[i].valid && int'(expect_alloc[i].tag) == r) begin
          claimed = 1'b1;
          claim_part = int'(expect_alloc[i].part);
        end
      end
      if (rob_all_flush == '1) begin
        ref_ready[r]  = 1'b1;
        ref_shadow[r] = '0;
        ref_part[r]   = PartNone;
      end else if (claimed) begin
        if (woken) cover_count[COV_REG_ALLOC_OVER_WAKE]++;
        ref_ready[r]  = 1'b0;
        ref_shadow[r] = '0;
        ref_part[r]   = claim_part;
      end else if (woken) begin
        if (cancelled && ref_ready[r]) cover_count[COV_REG_WAKE_OVER_CANCEL]++;
        ref_ready[r]  = 1'b1;
        ref_shadow[r] = wake_shadow;
      end else if (cancelled) begin
        ref_ready[r]  = 1'b0;
        ref_shadow[r] = '0;
      end else begin
        ref_shadow[r] &= ~rpl_all_confirm;
      end
    end

    // next state of the dispatch stages
    // A moving DS1 group picks the lowest free entries of each partition,
    // leaving out those that the DS2 group writes or was given in this cycle.
    next_ds2 = '0;
    next_ds2_thread = ref_ds1_thread;
    if (pass) begin
      next_ds2 = apply_masks(ref_ds1, rcv_all_kill_mask, rcv_all_clear_mask);
      if (group_busy(ref_ds2) && ref_ds2_thread != ref_ds1_thread) cover_count[COV_THREAD_SWITCH]++;
      for (int i = 0; i < Width; i++) ref_ds2_part[i] = steer_part[i];
      for (int i = 0; i < Width; i++) begin
        if (ref_ds1[i].valid && !next_ds2[i].valid) cover_count[COV_KILL_DS1]++;
      end
      for (int p = 0; p < NUM_PARTS; p++) begin
        int k = 0;
        for (int i = 0; i < Width; i++) ref_ds2_pick[p][i] = -1;
        for (int e = 0; e < part_entries(p) && k < Width; e++) begin
          if (!part_valid[p][e] && !reserved[p][e]) begin
            ref_ds2_pick[p][k] = e;
            k++;
          end
        end
      end
    end

    // Every waiting group keeps its place unless it moves, with this cycle's
    // masks applied. A group with no op left is gone.
    next_park = apply_masks(ref_park, rcv_all_kill_mask, rcv_all_clear_mask);
    next_park_thread = ref_park_thread;
    for (int t = 0; t < 2; t++) begin
      next_hold[t] = apply_masks(ref_hold[t], rcv_all_kill_mask, rcv_all_clear_mask);
    end
    next_ds1 = '0;
    next_ds1_thread = ref_ds1_thread;
    if (fail_here && !park_now) begin
      next_ds1 = apply_masks(ref_ds1, rcv_all_kill_mask, rcv_all_clear_mask);
      for (int i = 0; i < Width; i++) begin
        if (ref_ds1[i].valid && !next_ds1[i].valid) cover_count[COV_KILL_DS1]++;
      end
    end else if (chosen != FROM_NONE) begin
      next_ds1 = apply_masks(chosen_group, rcv_all_kill_mask, rcv_all_clear_mask);
      next_ds1_thread = chosen_thread;
      ref_turn = chosen_thread;
      ref_ds1_from_park = chosen == FROM_PARK;
      if (chosen == FROM_PARK) next_park = '0;
      if (chosen == FROM_HOLD) next_hold[chosen_thread] = '0;
      if (chosen == FROM_OFFER) begin
        for (int i = 0; i < Width; i++) begin
          if (ren_dsp_group[i].valid && !next_ds1[i].valid) cover_count[COV_KILL_CAPTURE]++;
        end
      end
    end
    if (taken && !(chosen == FROM_OFFER && (!fail_here || park_now))) begin
      next_hold[ren_group_thread] =
          apply_masks(ren_dsp_group, rcv_all_kill_mask, rcv_all_clear_mask);
    end
    if (park_now) begin
      next_park = apply_masks(ref_ds1, rcv_all_kill_mask, rcv_all_clear_mask);
      next_park_thread = ref_ds1_thread;
      for (int p = 0; p < NUM_PARTS; p++) ref_park_need[p] = 0;
      for (int i = 0; i < Width; i++) begin
        if (next_park[i].valid) ref_park_need[steer_part[i]]++;
      end
    end

    // A flush drops every group of its threads.
    if (rob_all_flush != '0) begin
      if (busy1 || group_busy(ref_ds2)) cover_count[COV_FLUSH_BUSY]++;
      if (flushed(rob_all_flush, next_ds2_thread)) next_ds2 = '0;
      if (flushed(rob_all_flush, next_ds1_thread)) next_ds1 = '0;
      if (flushed(rob_all_flush, next_park_thread)) next_park = '0;
      for (int t = 0; t < 2; t++) if (flushed(rob_all_flush, t)) next_hold[t] = '0;
    end
    ref_hold = next_hold;
    ref_park = next_park;
    ref_park_thread = next_park_thread;
    ref_ds1 = next_ds1;
    ref_ds2 = next_ds2;
    ref_ds1_thread = next_ds1_thread;
    ref_ds2_thread = next_ds2_thread;
    ren_taken = taken;

    // next state of the partitions
    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int e = 0; e < part_entries(p); e++) begin
        if (flushed(rob_all_flush, int'(part_thread[p][e]))) begin
          part_valid[p][e] = 1'b0;
        end else if (part_valid[p][e]) begin
          if ((part_mask[p][e] & rcv_all_kill_mask) != '0
              || (!(mdu_frozen && p == PART_MDU) && $urandom_range(
                  99
              ) < release_percent)) begin
            part_valid[p][e] = 1'b0;
          end
          part_mask[p][e] &= ~rcv_all_clear_mask;
        end
      end
      for (int i = 0; i < Width; i++) begin
        if (expect_write[p][i].valid) begin
          part_valid[p][expect_write[p][i].idx] =
              (expect_write[p][i].ent.br_mask & rcv_all_kill_mask) == '0;
          part_mask[p][expect_write[p][i].idx] = expect_write[p][i].ent.br_mask;
          part_thread[p][expect_write[p][i].idx] = expect_write[p][i].ent.thread;
        end
      end
      part_free[p] = part_entries(p) - $countones(part_valid[p]);
    end

    // progress
    if (taken || !ren_dsp_valid || !prf_dsp_init_done) stall_run = 0;
    else stall_run++;
    if (stall_run > StallLimit) fail("no group taken for too long");

    // In the stress mixes, thread 0's six-multiply groups must get through
    // against thread 1's small ones, and thread 1 must keep writing while
    // thread 0 is stuck on a full MDU partition. The writes are taken from the
    // design's outputs.
    for (int t = 0; t < 2; t++) begin
      bit has_work = ren_has[t] || group_busy(
          ref_hold[t]
      ) || (group_busy(
          ref_park
      ) && ref_park_thread == t) || (group_busy(
          ref_ds1
      ) && ref_ds1_thread == t);
      bit written = 1'b0;
      for (int p = 0; p < NUM_PARTS; p++) begin
        for (int i = 0; i < Width; i++) begin
          if (dsp_prt_write[p][i].valid && int'(dsp_prt_write[p][i].ent.thread) == t)
            written = 1'b1;
        end
      end
      if (written) begin
        if (mode == MODE_STARVE && t == 0) cover_count[COV_STARVE_PASS]++;
        thread_idle[t] = 0;
      end else if (has_work) begin
        thread_idle[t]++;
      end else begin
        thread_idle[t] = 0;
      end
      if (thread_idle[t] > thread_idle_max[t][mode]) thread_idle_max[t][mode] = thread_idle[t];
    end
    if (mode == MODE_STARVE && thread_idle[0] > StarveLimit) begin
      fail($sformatf("thread 0 waited over %0d cycles against thread 1", StarveLimit));
    end
    if (mode == MODE_BLOCK && thread_idle[1] > BlockLimit) begin
      fail($sformatf("thread 1 waited over %0d cycles behind a stuck thread 0", BlockLimit));
    end

    if (init_count < init_delay) init_count++;
    cycles_since_reset++;
  endtask

  // WATCHDOG
  int watchdog;

  initial watchdog = 0;

  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > WatchdogCycles) begin
      $display("RN_TEST FAIL dispatch cycle watchdog expired");
      $fatal(1, "watchdog");
    end
  end

  // MAIN
  initial begin
    int seed;
    string missing;

    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));

    // The model has two thread slots, and the one-thread build uses the first.
    if (NUM_THREADS > 2) begin
      $display("RN_TEST FAIL dispatch built with %0d threads, expected 1 or 2", NUM_THREADS);
      $fatal(1, "thread count");
    end

    ren_offer = 1'b0;
    ren_taken = 1'b0;
    ren_refused_thread = -1;
    for (int t = 0; t < 2; t++) begin
      ren_has[t] = 1'b0;
      ren_mix[t] = MIX_ANY;
      next_rob[t] = 0;
      thread_idle[t] = 0;
      for (int m = 0; m < 3; m++) thread_idle_max[t][m] = 0;
    end
    mode = MODE_MIXED;
    mdu_frozen = 1'b0;
    block_flush = 1'b0;
    reset_hold = 0;
    stall_run = 0;
    flush_request = '0;
    release_percent = 12;
    reserve_value = 0;
    thread_bias = 50;
    ren_group_thread = 0;
    init_count = 0;
    init_delay = 0;
    cycles_since_reset = 0;
    foreach (cover_count[c]) cover_count[c] = 0;
    model_reset();
    partitions_reset();

    // power-on reset, with rename already offering a group
    rst_n = 1'b0;
    drive_inputs(0);
    rst_n = 1'b0;
    reset_hold = 3;
    repeat (3) @(posedge clk);

    for (int cycle = 1; cycle <= Cycles; cycle++) begin
      @(posedge clk);
      #1;
      drive_inputs(cycle);
      #4;
      check_cycle();
    end

    for (int m = 0; m < 3; m++) begin
      mode_e shown;
      shown = mode_e'(m);
      if (TwoThreads) begin
        $display("longest wait with work %s: thread 0 %0d, thread 1 %0d cycles", shown.name(),
                 thread_idle_max[0][m], thread_idle_max[1][m]);
      end else if (shown == MODE_MIXED) begin
        $display("longest wait with work %s: %0d cycles", shown.name(), thread_idle_max[0][m]);
      end
    end

    missing = "";
    for (int c = 0; c < COV_LAST; c++) begin
      cover_e point;
      point = cover_e'(c);
      if (!cover_applies(point)) begin
        $display("cover %s %0d, not required with %0d threads", point.name(), cover_count[c],
                 NUM_THREADS);
      end else begin
        $display("cover %s %0d", point.name(), cover_count[c]);
        if (cover_count[c] == 0) missing = {missing, " ", point.name()};
      end
    end

    if (errors != 0) begin
      $display("RN_TEST FAIL dispatch %0d errors, first: %s", errors, first_error);
    end else if (missing != "") begin
      $display("RN_TEST FAIL dispatch cover points not reached:%s", missing);
    end else begin
      $display("RN_TEST PASS dispatch");
    end
    $finish;
  end

endmodule
