// Dispatch: DS1 capture, holding registers, credits, source readiness and entry writes.
module rn_dispatch
  import rn_pkg::*;
  import rn_dispatch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        ren_dsp_valid,
    input  dsp_group_t  ren_dsp_group,
    output thread_vec_t dsp_ren_ready,

    input logic                      prf_dsp_init_done,
    input thread_vec_t               rob_all_flush,
    input br_mask_t                  rcv_all_kill_mask,
    input br_mask_t                  rcv_all_clear_mask,
    input shadow_t                   rpl_all_cancel,
    input shadow_t                   rpl_all_confirm,
    input bus_t        [NUM_BUS-1:0] wkup_bus,

    input logic       [NUM_PARTS-1:0][MAX_ENTRIES-1:0] prt_dsp_valid_vec,
    input logic       [NUM_PARTS-1:0][    ENT_IDX_W:0] prt_dsp_free_count,
    input ent_count_t [NUM_PARTS-1:0][NUM_THREADS-1:0] prt_dsp_thread_count,
    input reserve_t                                    rcv_dsp_reserve,

    output preg_t      [2*DISPATCH_WIDTH-1:0] dsp_rgs_ds1_tag,
    input  part_idx_t  [2*DISPATCH_WIDTH-1:0] rgs_dsp_ds1_part,
    output preg_t      [2*DISPATCH_WIDTH-1:0] dsp_rgs_ds2_tag,
    input  reg_state_t [2*DISPATCH_WIDTH-1:0] rgs_dsp_ds2_state,
    output preg_t      [                 1:0] dsp_rgs_ds2_src3_tag,
    input  reg_state_t [                 1:0] rgs_dsp_ds2_src3_state,
    output reg_alloc_t [  DISPATCH_WIDTH-1:0] dsp_rgs_alloc,

    output ent_write_t [NUM_PARTS-1:0][DISPATCH_WIDTH-1:0] dsp_prt_write,
    output pld_write_t [NUM_PARTS-1:0][DISPATCH_WIDTH-1:0] dsp_pld_write
);

  localparam int Width = DISPATCH_WIDTH;
  localparam int CreditW = ENT_IDX_W + 1;
  localparam bit TwoThreads = NUM_THREADS > 1;
  localparam int Src3Ports = 2;  // third sources read per group

  typedef logic [CreditW-1:0] credit_t;

  // A tag that names a register of its file
  function automatic logic tag_exists(preg_t tag);
    return tag_is_fp(tag) ? (int'(tag_idx(tag)) < NUM_FP_PREGS) : (int'(tag_idx(tag)) < NUM_PREGS);
  endfunction

  // STAGE REGISTERS AND THEIR VIEWS
  dsp_group_t             ds1_slot_q;
  dsp_group_t             ds2_slot_q;
  logic                   recirc_q;  // the DS2 slot holds the stalled DS1 group
  logic       [Width-1:0] recirc_op_q;  // the same for each valid op, to select its data
  logic                   ds2_idle_q;  // the DS2 slot holds a group that did not move
  part_idx_t  [Width-1:0] ds2_part_q;
  dsp_group_t             ds1_group;
  dsp_group_t             ds2_group;

  // A copy of the recirculation bit per op selects the fields that steering
  // does not read, which keeps the fan-out of each small. The keep attribute
  // stops synthesis from merging the copies.
  (* keep *)logic       [Width-1:0] recirc_data_q;

  // Steering reads a recirculating group from a copy of the fields it needs.
  // The DS2 slot itself drives the writes into every partition and payload,
  // and that load would sit on the steering path.
  typedef struct packed {
    logic  valid;
    uop_e  uop;
    preg_t src1_tag;
    preg_t src2_tag;
    preg_t dest_tag;
  } steer_fields_t;

  (* keep *)steer_fields_t [Width-1:0] ds2_steer_q;

  // The steering class of each op is decoded ahead of the DS1 slot and kept
  // beside the group, so that no op decode sits on the steering path.
  dsp_kind_t     [Width-1:0] ds1_kind_q;
  dsp_kind_t     [Width-1:0] ds2_kind_q;  // copy beside the DS2 steering fields
  dsp_kind_t     [Width-1:0] ds1_kind;

  logic          [Width-1:0] ds1_valid;
  logic          [Width-1:0] ds2_valid;
  logic                      ds1_occupied;
  logic                      ds1_credit_ok;
  part_idx_t     [Width-1:0] ds1_part;
  logic                      ren_capture;
  logic                      any_flush;

  assign any_flush = |rob_all_flush;

  // GROUP THREADS
  // The turn flop holds the thread of the DS1 group, or of the last group that
  // entered DS1 when it is empty.
  thread_t ren_thread;
  thread_t turn_q;
  thread_t ds2_slot_thread_q;
  thread_t ds1_thread;
  thread_t other_thread;
  logic    ds1_flushed;
  logic    ds2_flushed;

  always_comb begin
    ren_thread = 1'b0;
    for (int i = 0; i < Width; i++) begin
      ren_thread = ren_thread | (ren_dsp_group[i].valid && thread_of(ren_dsp_group[i].thread));
    end
  end

  assign ds1_thread   = thread_of(turn_q);
  assign other_thread = thread_of(!turn_q);
  assign ds1_flushed  = thread_flushed(rob_all_flush, ds1_thread);
  assign ds2_flushed  = thread_flushed(rob_all_flush, ds2_slot_thread_q);

  always_comb begin
    ds2_group = ds2_slot_q;
    for (int i = 0; i < Width; i++) begin
      ds1_group[i]          = recirc_data_q[i] ? ds2_slot_q[i] : ds1_slot_q[i];
      ds1_group[i].uop      = recirc_op_q[i] ? ds2_steer_q[i].uop : ds1_slot_q[i].uop;
      ds1_kind[i]           = recirc_op_q[i] ? ds2_kind_q[i] : ds1_kind_q[i];
      ds1_group[i].src1_tag = recirc_op_q[i] ? ds2_steer_q[i].src1_tag : ds1_slot_q[i].src1_tag;
      ds1_group[i].src2_tag = recirc_op_q[i] ? ds2_steer_q[i].src2_tag : ds1_slot_q[i].src2_tag;
      ds1_group[i].dest_tag = recirc_op_q[i] ? ds2_steer_q[i].dest_tag : ds1_slot_q[i].dest_tag;
      ds1_group[i].valid    = recirc_q ? ds2_steer_q[i].valid : ds1_slot_q[i].valid;
      ds2_group[i].valid    = ds2_slot_q[i].valid && !ds2_idle_q;
      ds1_valid[i]          = ds1_group[i].valid;
      ds2_valid[i]          = ds2_group[i].valid;
    end
  end

  assign ds1_occupied = |ds1_valid;

  // WAITING GROUPS
  // Each thread has a holding register for a group taken while it could not
  // enter DS1. The park register of the pick module takes a failed DS1 group
  // so that the other thread can have DS1.
  dsp_group_t [NUM_THREADS-1:0] hold_q;
  logic       [NUM_THREADS-1:0] hold_present;
  logic       [NUM_THREADS-1:0] hold_here;  // present and not flushed
  logic       [NUM_THREADS-1:0] offer_here;  // rename's group of the thread is taken
  dsp_group_t                   park_q;
  thread_t                      park_thread_q;
  dsp_count_t [  NUM_PARTS-1:0] park_need_q;
  logic                         park_present;
  logic                         park_here;  // present and not flushed
  logic                         park_ready;  // the parked group would pass now

  // Ready for a thread is a function of flops only, so rename knows before it
  // offers which thread may be sent.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      hold_present[t]  = group_present(hold_q[t]);
      hold_here[t]     = hold_present[t] && !rob_all_flush[t];
      dsp_ren_ready[t] = prf_dsp_init_done && !any_flush && !hold_present[t];
    end
  end

  assign ren_capture = ren_dsp_valid && dsp_ren_ready[thread_index(ren_thread)];

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      offer_here[t] = ren_capture && (thread_index(ren_thread) == t);
    end
  end

  // CREDITS
  // A partition's credit is its free entries less those promised to the DS2
  // group, both from flops. The reserve and claim thresholds come from the
  // pick module.
  dsp_promise_t [NUM_PARTS-1:0]            ds2_promise;
  credit_t      [NUM_PARTS-1:0]            part_credit;
  logic         [NUM_PARTS-1:0][Width-1:0] reserve_covers;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      part_credit[p] = prt_dsp_free_count[p];
      if (!ds2_promise[p].idle) begin
        part_credit[p] = prt_dsp_free_count[p] - credit_t'(ds2_promise[p].count);
      end
    end
  end

  // NEXT DS1 GROUP
  // The choice is made from flops and rename's offer, and the late check result
  // only decides whether DS1 takes it. The other thread's oldest group goes
  // first, except a parked group that would not pass while this thread still
  // has a group to send. When the DS1 group fails, it parks if the other thread
  // may go, and stays in DS1 otherwise.
  dsp_group_t ren_group_taken;
  dsp_group_t own_group;
  dsp_group_t other_group;
  dsp_group_t choice_group;
  logic       own_waiting;
  logic       other_park;
  logic       other_waiting;
  logic       other_first;
  logic       park_possible;
  logic       choice_valid;
  thread_t    choice_thread;
  logic       choice_park;
  logic       choice_hold;
  logic       choice_offer;

  always_comb begin
    ren_group_taken = ren_dsp_group;
    for (int i = 0; i < Width; i++) begin
      ren_group_taken[i].valid = ren_dsp_group[i].valid && ren_capture;
    end
  end

  assign own_waiting = bit_pick(hold_here, ds1_thread) || bit_pick(offer_here, ds1_thread);
  assign other_park = park_present && (park_thread_q == other_thread);
  assign other_waiting = TwoThreads && ((other_park && park_here) || bit_pick(
      hold_here, other_thread
  ) || bit_pick(
      offer_here, other_thread
  ));
  assign other_first = other_waiting && (!other_park || park_ready || !own_waiting);
  assign park_possible = other_waiting && (!other_park || park_ready);
  assign choice_valid = other_waiting || own_waiting;
  assign choice_thread = other_first ? other_thread : ds1_thread;

  assign own_group = bit_pick(
      hold_present, ds1_thread
  ) ? group_pick(
      hold_q, ds1_thread
  ) : ren_group_taken;
  assign other_group = other_park ? park_q : bit_pick(
      hold_present, other_thread
  ) ? group_pick(
      hold_q, other_thread
  ) : ren_group_taken;
  assign choice_group = other_first ? other_group : own_group;

  assign choice_park = other_first && other_park;
  assign choice_hold = other_first ? !other_park && bit_pick(
      hold_present, other_thread
  ) : bit_pick(
      hold_present, ds1_thread
  );
  assign choice_offer = !choice_park && !choice_hold;

  // REGISTER STATUS READS
  // The producer partitions are read for the chosen group and registered, which
  // keeps the register status read off the steering path.
  always_comb begin
    for (int i = 0; i < Width; i++) begin
      dsp_rgs_ds1_tag[2*i]   = choice_group[i].src1_tag;
      dsp_rgs_ds1_tag[2*i+1] = choice_group[i].src2_tag;
      dsp_rgs_ds2_tag[2*i]   = ds2_group[i].src1_tag;
      dsp_rgs_ds2_tag[2*i+1] = ds2_group[i].src2_tag;
    end
  end

  // DS1 PRODUCER PARTITIONS
  // A registered read misses the allocations made at the end of its cycle by the
  // group then in DS2. A copy of those allocations (DS3) is compared here, and the
  // group now in DS2 is compared in steering, as with a read in DS1 itself. A
  // stalled group keeps its partitions with the DS3 allocations folded in.
  logic      [Width-1:0]      ds3_valid_q;
  preg_t     [Width-1:0]      ds3_dest_q;
  part_idx_t [Width-1:0]      ds3_part_q;
  part_idx_t [Width-1:0][1:0] ds1_read_part_q;
  part_idx_t [Width-1:0][1:0] ds1_kept_part_q;  // partitions of the group in the DS2 slot
  part_idx_t [Width-1:0][1:0] ds1_src_part;

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      for (int s = 0; s < 2; s++) begin
        preg_t     tag;
        logic      in_ds3;
        part_idx_t ds3_part;
        tag = (s == 0) ? ds1_group[i].src1_tag : ds1_group[i].src2_tag;
        in_ds3 = 1'b0;
        ds3_part = '0;
        for (int j = 0; j < Width; j++) begin
          if (ds3_valid_q[j] && (ds3_dest_q[j] == tag)) begin
            in_ds3   = 1'b1;
            ds3_part = ds3_part | ds3_part_q[j];
          end
        end
        if (in_ds3) begin
          ds1_src_part[i][s] = ds3_part;
        end else if (recirc_op_q[i]) begin
          ds1_src_part[i][s] = ds1_kept_part_q[i][s];
        end else begin
          ds1_src_part[i][s] = ds1_read_part_q[i][s];
        end
      end
    end
  end

  // DS1 STEERING
  // Besides the partitions and the check, steering counts the ops of each
  // partition that survive this cycle's kill and flush, as a thermometer code,
  // and ranks each among them.
  logic  [    Width-1:0]                       ds1_live;
  logic  [NUM_PARTS-1:0][Width-1:0]            ds1_live_need;
  logic  [NUM_PARTS-1:0][Width-1:0][Width-1:0] ds1_rank_sel;
  preg_t [    Width-1:0][      1:0]            ds1_src_tag;
  preg_t [    Width-1:0]                       ds1_dest_tag;
  preg_t [    Width-1:0]                       ds2_dest_tag;

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      ds1_src_tag[i][0] = ds1_group[i].src1_tag;
      ds1_src_tag[i][1] = ds1_group[i].src2_tag;
      ds1_dest_tag[i] = ds1_group[i].dest_tag;
      ds2_dest_tag[i] = ds2_group[i].dest_tag;
      ds1_live[i] = ds1_valid[i] && !ds1_flushed &&
          !br_killed(ds1_group[i].br_mask, rcv_all_kill_mask);
    end
  end

  rn_dispatch_steer u_steer (
      .ds1_valid     (ds1_valid),
      .ds1_kind      (ds1_kind),
      .ds1_src_tag   (ds1_src_tag),
      .ds1_dest_tag  (ds1_dest_tag),
      .rgs_ds1_part  (ds1_src_part),
      .ds2_valid     (ds2_valid),
      .ds2_dest_tag  (ds2_dest_tag),
      .ds2_part      (ds2_part_q),
      .part_credit   (part_credit),
      .reserve_covers(reserve_covers),
      .ds1_live      (ds1_live),
      .ds1_part      (ds1_part),
      .ds1_credit_ok (ds1_credit_ok),
      .ds1_live_need (ds1_live_need),
      .ds1_rank_sel  (ds1_rank_sel)
  );


  // STAGE SLOTS
  // The move decision settles late and would fan out to every DS1 flop, so no
  // data flop waits on it. The DS2 slot takes the DS1 group in every cycle, and
  // the DS1 slot, the holding registers and the park register take their data
  // from flops and rename's offer alone. The check result only sets valid bits.
  // A group that fails and does not park stays in the DS2 slot, marked by the
  // recirculation bit, and is read back as the DS1 group in the next cycle.
  // The check result is formed once per group of loads, so that no copy
  // drives more than about eight flops. Synthesis merged plain copies of one
  // expression, so each copy reads the flush through a turn flop of its own,
  // which is loaded under that same copy.
  localparam int FailSlot = 0;  // DS1 slot valid bits and turn
  localparam int FailTurn = 1;  // turn copy of the credits, park release
  localparam int FailRecirc = 2;  // recirculation and idle bits
  localparam int FailPark = 3;  // park valid bits
  localparam int FailPick = 4;  // idle copies of the picks
  localparam int FailCredit = 5;  // idle copies of the credits
  localparam int FailWrite = 6;  // idle copies of the writes
  localparam int FailHold = 7;  // holding registers, one copy per thread
  localparam int FailCopies = FailHold + NUM_THREADS;

  (* keep *)thread_t    [FailCopies-1:0] turn_fail_q;
  logic       [FailCopies-1:0] ds1_fail_copy;
  logic       [FailCopies-1:0] ds1_load_copy;  // the DS1 slot takes the chosen group
  logic                        ds1_slot_load;
  logic                        recirc_d;
  dsp_group_t                  ds1_slot_d;
  dsp_group_t                  ds2_slot_d;
  thread_t                     turn_d;

  for (genvar c = 0; c < FailCopies; c++) begin : g_fail
    assign ds1_fail_copy[c] = ds1_occupied && !ds1_credit_ok && !thread_flushed(
        rob_all_flush, turn_fail_q[c]
    );
    assign ds1_load_copy[c] = !ds1_fail_copy[c] || park_possible;
  end

  assign ds1_slot_load = ds1_load_copy[FailSlot];
  assign recirc_d      = ds1_fail_copy[FailRecirc] && !park_possible;
  assign turn_d        = (ds1_slot_load && choice_valid) ? choice_thread : turn_q;

  always_comb begin
    ds1_slot_d = group_masked(choice_group, rcv_all_kill_mask, rcv_all_clear_mask);
    ds2_slot_d = group_masked(ds1_group, rcv_all_kill_mask, rcv_all_clear_mask);
    for (int i = 0; i < Width; i++) begin
      ds1_slot_d[i].valid = ds1_slot_d[i].valid && ds1_slot_load && choice_valid;
      if (ds1_flushed) ds2_slot_d[i].valid = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds1_slot_q <= '0;
      ds1_kind_q <= '0;
      ds2_slot_q <= '0;
      recirc_q <= 1'b0;
      recirc_op_q <= '0;
      ds2_idle_q <= 1'b0;
      turn_q <= 1'b0;
      turn_fail_q <= '0;
      ds2_slot_thread_q <= 1'b0;
    end else begin
      ds1_slot_q <= ds1_slot_d;
      for (int i = 0; i < Width; i++) ds1_kind_q[i] <= steer_kind(ds1_slot_d[i].uop);
      ds2_slot_q <= ds2_slot_d;
      recirc_q <= recirc_d;
      ds2_idle_q <= ds1_fail_copy[FailRecirc];
      turn_q <= thread_of(turn_d);
      for (int c = 0; c < FailCopies; c++) begin
        if (ds1_load_copy[c] && choice_valid) begin
          turn_fail_q[c] <= thread_of(choice_thread);
        end
      end
      ds2_slot_thread_q <= ds1_thread;
      for (int i = 0; i < Width; i++) begin
        recirc_op_q[i] <= recirc_d && ds2_slot_d[i].valid;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recirc_data_q <= '0;
      ds2_steer_q   <= '0;
      ds2_kind_q    <= '0;
    end else begin
      for (int i = 0; i < Width; i++) begin
        ds2_steer_q[i].valid    <= ds2_slot_d[i].valid;
        ds2_steer_q[i].uop      <= ds2_slot_d[i].uop;
        ds2_steer_q[i].src1_tag <= ds2_slot_d[i].src1_tag;
        ds2_steer_q[i].src2_tag <= ds2_slot_d[i].src2_tag;
        ds2_steer_q[i].dest_tag <= ds2_slot_d[i].dest_tag;
        ds2_kind_q[i]           <= ds1_kind[i];
        recirc_data_q[i]        <= recirc_d && ds2_slot_d[i].valid;
      end
    end
  end

  // HOLDING REGISTERS
  // An empty holding register takes rename's offer as data in every cycle, and
  // keeps it when the offer was taken and did not go to the DS1 slot.
  dsp_group_t [NUM_THREADS-1:0] hold_d;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic moves;
      moves = ds1_load_copy[FailHold+t] && choice_valid && (thread_index(choice_thread) == t);
      if (hold_present[t]) begin
        hold_d[t] = group_masked(hold_q[t], rcv_all_kill_mask, rcv_all_clear_mask);
        for (int i = 0; i < Width; i++) begin
          hold_d[t][i].valid = hold_d[t][i].valid && !(moves && choice_hold);
        end
      end else begin
        hold_d[t] = group_masked(ren_group_taken, rcv_all_kill_mask, rcv_all_clear_mask);
        for (int i = 0; i < Width; i++) begin
          hold_d[t][i].valid = hold_d[t][i].valid && offer_here[t] && !(moves && choice_offer);
        end
      end
      if (rob_all_flush[t]) begin
        for (int i = 0; i < Width; i++) hold_d[t][i].valid = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else begin
      hold_q <= hold_d;
    end
  end

  // PICKS, RESERVE AND PARK
  dsp_check_t                  ds1_check;
  dsp_choice_t                 ds1_choice;
  dsp_select_t [NUM_PARTS-1:0] ds2_select;
  logic        [    Width-1:0] ds2_pick_ok;

  assign ds1_check.fail_pick   = ds1_fail_copy[FailPick];
  assign ds1_check.fail_credit = ds1_fail_copy[FailCredit];
  assign ds1_check.fail_write  = ds1_fail_copy[FailWrite];
  assign ds1_check.fail_park   = ds1_fail_copy[FailPark];
  assign ds1_check.load_turn   = ds1_load_copy[FailTurn];
  assign ds1_choice.valid      = choice_valid;
  assign ds1_choice.thread     = choice_thread;
  assign ds1_choice.park       = choice_park;

  rn_dispatch_pick u_pick (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rob_all_flush       (rob_all_flush),
      .rcv_all_kill_mask   (rcv_all_kill_mask),
      .rcv_all_clear_mask  (rcv_all_clear_mask),
      .prt_dsp_valid_vec   (prt_dsp_valid_vec),
      .prt_dsp_free_count  (prt_dsp_free_count),
      .prt_dsp_thread_count(prt_dsp_thread_count),
      .rcv_dsp_reserve     (rcv_dsp_reserve),
      .ds1_thread          (ds1_thread),
      .ds1_live_need       (ds1_live_need),
      .ds1_rank_sel        (ds1_rank_sel),
      .ds1_check           (ds1_check),
      .ds1_choice          (ds1_choice),
      .park_possible       (park_possible),
      .ds2_slot_d          (ds2_slot_d),
      .reserve_covers      (reserve_covers),
      .ds2_promise         (ds2_promise),
      .ds2_select          (ds2_select),
      .ds2_pick_ok         (ds2_pick_ok),
      .park_q              (park_q),
      .park_thread_q       (park_thread_q),
      .park_need_q         (park_need_q),
      .park_present        (park_present),
      .park_here           (park_here),
      .park_ready          (park_ready)
  );

  // DS1 PARTITION AND DS3 REGISTERS
  // Like the group itself, its partitions are kept beside the new read in every
  // cycle, with the DS3 allocations folded in, and chosen by the recirculation bit.
  always_ff @(posedge clk) begin
    for (int i = 0; i < Width; i++) begin
      for (int s = 0; s < 2; s++) begin
        ds1_read_part_q[i][s] <= rgs_dsp_ds1_part[2*i+s];
      end
    end
    ds1_kept_part_q <= ds1_src_part;
    for (int i = 0; i < Width; i++) begin
      ds3_dest_q[i] <= ds2_group[i].dest_tag;
    end
    ds3_part_q <= ds2_part_q;
  end

  // Integer register 0 and tags past the last register of a file are never allocated.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds3_valid_q <= '0;
    end else begin
      for (int i = 0; i < Width; i++) begin
        ds3_valid_q[i] <= dsp_rgs_alloc[i].valid && tag_exists(ds2_group[i].dest_tag);
      end
    end
  end

  // DS2 PARTITIONS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds2_part_q <= '0;
    end else begin
      ds2_part_q <= ds1_part;
    end
  end

  // THIRD-SOURCE READ PORTS
  // The first and second op of a group with a third source each own one read
  // port. Ports and tags are chosen from the DS1 group and registered beside
  // the DS2 slot, which takes that group in every cycle, so the reads start
  // from flops.
  logic  [    Width-1:0][Src3Ports-1:0] ds2_src3_port_d;
  logic  [    Width-1:0][Src3Ports-1:0] ds2_src3_port_q;
  preg_t [Src3Ports-1:0]                ds2_src3_tag_d;
  preg_t [Src3Ports-1:0]                ds2_src3_tag_q;

  always_comb begin
    int older;
    older = 0;
    ds2_src3_port_d = '0;
    ds2_src3_tag_d = '0;
    for (int i = 0; i < Width; i++) begin
      if (ds1_valid[i] && (ds1_group[i].src3_tag != '0)) begin
        for (int k = 0; k < Src3Ports; k++) begin
          if (older == k) begin
            ds2_src3_port_d[i][k] = 1'b1;
            ds2_src3_tag_d[k] = ds1_group[i].src3_tag;
          end
        end
        older++;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds2_src3_port_q <= '0;
      ds2_src3_tag_q  <= '0;
    end else begin
      ds2_src3_port_q <= ds2_src3_port_d;
      ds2_src3_tag_q  <= ds2_src3_tag_d;
    end
  end

  assign dsp_rgs_ds2_src3_tag = ds2_src3_tag_q;

  // DS2 SOURCE READINESS
  // A bus of this cycle that misses the cancel wins over the register status,
  // and an older writer in the group wins over both. The third source of an
  // op takes the status of its read port.
  logic       [NUM_BUS-1:0]              bus_live;
  src_state_t [  Width-1:0][MAX_SRC-1:0] ds2_src;

  always_comb begin
    for (int b = 0; b < NUM_BUS; b++) begin
      bus_live[b] = wkup_bus[b].valid && !shadow_hit(wkup_bus[b].shadow, rpl_all_cancel);
    end
  end

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      for (int s = 0; s < MAX_SRC; s++) begin
        preg_t      tag;
        reg_state_t status;
        logic       in_group;
        logic       bus_hit;
        shadow_t    bus_shadow;

        if (s < 2) begin
          tag = dsp_rgs_ds2_tag[2*i+s];
          status = rgs_dsp_ds2_state[2*i+s];
        end else begin
          tag = ds2_group[i].src3_tag;
          status = '0;
          for (int k = 0; k < Src3Ports; k++) begin
            if (ds2_src3_port_q[i][k]) status = status | rgs_dsp_ds2_src3_state[k];
          end
        end

        in_group = 1'b0;
        for (int j = 0; j < i; j++) begin
          in_group = in_group
                     || (ds2_valid[j] && (ds2_group[j].dest_tag != '0)
                         && (ds2_group[j].dest_tag == tag));
        end

        bus_hit = 1'b0;
        bus_shadow = '0;
        for (int b = 0; b < NUM_BUS; b++) begin
          if (bus_live[b] && (wkup_bus[b].tag == tag)) begin
            bus_hit = 1'b1;
            bus_shadow = bus_shadow | wkup_bus[b].shadow;
          end
        end

        ds2_src[i][s].tag = tag;
        if (tag == '0) begin
          ds2_src[i][s].ready  = 1'b1;
          ds2_src[i][s].shadow = '0;
        end else if (in_group) begin
          ds2_src[i][s].ready  = 1'b0;
          ds2_src[i][s].shadow = '0;
        end else if (bus_hit) begin
          ds2_src[i][s].ready  = 1'b1;
          ds2_src[i][s].shadow = shadow_confirmed(bus_shadow, rpl_all_confirm);
        end else if (status.ready && !shadow_hit(status.shadow, rpl_all_cancel)) begin
          ds2_src[i][s].ready  = 1'b1;
          ds2_src[i][s].shadow = shadow_confirmed(status.shadow, rpl_all_confirm);
        end else begin
          ds2_src[i][s].ready  = 1'b0;
          ds2_src[i][s].shadow = '0;
        end
      end
    end
  end

  // DS2 WRITES
  // The kill of this cycle is formed too late for the write enables. An op killed
  // now is written as data, its register is marked, and the partition leaves its
  // valid bit clear. Its consumers are younger and killed with it, and rename
  // cannot hand out its registers again before the next cycle.
  logic      [Width-1:0] ds2_write;
  ent_init_t [Width-1:0] ds2_entry;
  payload_t  [Width-1:0] ds2_payload;

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      ds2_write[i] = ds2_valid[i] && !ds2_flushed;

      ds2_entry[i].src1 = ds2_src[i][0];
      ds2_entry[i].src2 = ds2_src[i][1];
      ds2_entry[i].src3 = ds2_src[i][2];
      ds2_entry[i].dest_tag = ds2_group[i].dest_tag;
      ds2_entry[i].rob_idx = ds2_group[i].rob_idx;
      ds2_entry[i].part = ds2_group[i].part;
      ds2_entry[i].br_mask = br_cleared(ds2_group[i].br_mask, rcv_all_clear_mask);
      ds2_entry[i].kind.is_load = uop_is_load(ds2_group[i].uop);
      // Every pipelined FP op books a write slot like a multiply, and the FP
      // divide and square root take the port's iterative unit like a divide.
      ds2_entry[i].kind.is_mul = uop_is_mul(ds2_group[i].uop) ||
          (uop_is_fp(ds2_group[i].uop) && !uop_is_fp_long(ds2_group[i].uop));
      ds2_entry[i].kind.is_div = uop_is_div(ds2_group[i].uop) || uop_is_fp_long(ds2_group[i].uop);
      ds2_entry[i].kind.is_pc = uop_is_pc(ds2_group[i].uop);
      ds2_entry[i].thread = ds2_slot_thread_q;

      ds2_payload[i].uop = ds2_group[i].uop;
      ds2_payload[i].use_imm = ds2_group[i].use_imm;
      ds2_payload[i].imm = ds2_group[i].imm;
      ds2_payload[i].br_owner = ds2_group[i].br_owner;
      ds2_payload[i].br_tag = ds2_group[i].br_tag;
      ds2_payload[i].fmt = ds2_group[i].fmt;
      ds2_payload[i].rm = ds2_group[i].rm;

      dsp_rgs_alloc[i].valid = ds2_write[i] && (ds2_group[i].dest_tag != '0);
      dsp_rgs_alloc[i].tag = ds2_group[i].dest_tag;
      dsp_rgs_alloc[i].part = ds2_part_q[i];
    end

    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int i = 0; i < Width; i++) begin
        dsp_prt_write[p][i].valid = ds2_select[p].write[i];
        dsp_prt_write[p][i].idx = ds2_select[p].idx[i];
        dsp_prt_write[p][i].ent = ds2_entry[i];
        dsp_prt_write[p][i].ent.thread = thread_of(ds2_select[p].thread);
        dsp_pld_write[p][i].valid = dsp_prt_write[p][i].valid;
        dsp_pld_write[p][i].idx = ds2_select[p].idx[i];
        dsp_pld_write[p][i].data = ds2_payload[i];
      end
    end
  end

endmodule
