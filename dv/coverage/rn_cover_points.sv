// Cover points of the test plan, bound into the cluster for the coverage build only.
module rn_cover_points
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t                         rob_cls_flush,
    input bus_t        [NUM_BUS_COPIES-1:0][NUM_BUS-1:0] wkup_bus,
    input shadow_t                             rpl_all_cancel,
    input wb_t         [   NUM_WR-1:0]         wb_r1,
    input err_event_t  [NUM_PARTS-1:0]         port_all_err,
    input ld_resolve_t [          1:0]         agu_rpl_resolve,
    input preg_t       [2*DISPATCH_WIDTH-1:0]  dsp_rgs_ds2_tag,
    input reg_state_t  [2*DISPATCH_WIDTH-1:0]  rgs_dsp_ds2_state,
    input logic        [WBS_SLOTS-1:0]         wbs_mdu_slot_busy,
    input cmp_t        [  NUM_CMP-1:0]         cls_rob_cmp,
    input ecc_flag_t   [   NUM_RD-1:0]         prf_port_ecc,
    input br_mask_t                            rcv_all_kill_mask,
    input br_mask_t                            rcv_all_clear_mask,
    input br_mask_t    [NUM_THREADS-1:0]       rcv_fls_kill_mask,
    input br_mask_t    [NUM_THREADS-1:0]       rcv_fls_clear_mask,
    input shadow_t                             rpl_all_confirm,
    input lsu_rsp_t    [          1:0]         lsu_cls_rsp,
    input fill_notice_t [         1:0]         lsu_cls_fill_notice,
    input logic        [          1:0]         cls_lsu_fill_ready,
    input lsu_req_t    [          1:0]         int_lsu_req,
    input std_data_t                           int_lsu_std,
    input sel_t        [NUM_PARTS-1:0]         prt_port_sel,
    input ent_hold_t   [NUM_PARTS-1:0]         port_prt_hold
);

  localparam int Width = DISPATCH_WIDTH;
  localparam int LoadSlotMsb = NUM_LD_TRACK - 1;

  // Cluster nets come in by port, unit state by hierarchical name.
  bus_t        [NUM_BUS-1:0] bus;
  shadow_t                   cancel;
  logic                      flush;
  wb_t         [ NUM_WR-1:0] write_port;
  err_event_t  [NUM_PARTS-1:0] port_error;
  ld_resolve_t [        1:0] load_resolve;

  assign bus          = wkup_bus[0];  // every copy carries the same buses
  assign cancel       = rpl_all_cancel;
  assign flush        = |rob_cls_flush;
  assign write_port   = wb_r1;
  assign port_error   = port_all_err;
  assign load_resolve = agu_rpl_resolve;

  logic [NUM_BUS-1:0] bus_live;

  always_comb begin
    for (int b = 0; b < NUM_BUS; b++) begin
      bus_live[b] = bus[b].valid && !shadow_hit(bus[b].shadow, cancel);
    end
  end

  // DISPATCH MEETS ITS PRODUCER'S BROADCAST
  // A source counts when the register status still shows it waiting, so the
  // entry is written ready only because of the bus of this cycle.
  logic       [  Width-1:0] ds2_write;
  dsp_group_t               ds2_group;
  preg_t      [2*Width-1:0] ds2_tag;
  reg_state_t [2*Width-1:0] ds2_state;
  ent_init_t  [  Width-1:0] ds2_entry;
  logic                     dispatch_meets_broadcast;

  assign ds2_write = u_dispatch.ds2_write;
  assign ds2_group = u_dispatch.ds2_group;
  assign ds2_tag   = dsp_rgs_ds2_tag;
  assign ds2_state = rgs_dsp_ds2_state;
  assign ds2_entry = u_dispatch.ds2_entry;

  always_comb begin
    dispatch_meets_broadcast = 1'b0;
    for (int i = 0; i < Width; i++) begin
      for (int s = 0; s < 2; s++) begin
        preg_t tag;
        logic  in_group;
        logic  bus_hit;

        tag = ds2_tag[2*i+s];
        in_group = 1'b0;
        for (int j = 0; j < i; j++) begin
          in_group = in_group || (ds2_group[j].valid && (ds2_group[j].dest_tag == tag));
        end
        bus_hit = 1'b0;
        for (int b = 0; b < NUM_BUS; b++) begin
          bus_hit = bus_hit || (bus_live[b] && (bus[b].tag == tag));
        end

        if (ds2_write[i] && (tag != '0) && !in_group && bus_hit &&
            !(ds2_state[2*i+s].ready && !shadow_hit(ds2_state[2*i+s].shadow, cancel))) begin
          dispatch_meets_broadcast = 1'b1;
        end
      end
    end
  end

  // PRODUCER RECORD PER REGISTER
  // Dispatch records the sources of every destination, and a load launch
  // records the tracker slot of its destination.
  preg_t    [NUM_ALL_PREGS-1:0][1:0] producer_src_q;
  logic     [NUM_ALL_PREGS-1:0]      producer_load_q;
  shadow_t  [NUM_ALL_PREGS-1:0]      load_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      producer_src_q  <= '0;
      producer_load_q <= '0;
      load_slot_q     <= '0;
    end else begin
      for (int i = 0; i < Width; i++) begin
        if (ds2_write[i] && (ds2_group[i].dest_tag != '0)) begin
          producer_src_q[reg_row(ds2_group[i].dest_tag)][0] <= ds2_group[i].src1_tag;
          producer_src_q[reg_row(ds2_group[i].dest_tag)][1] <= ds2_group[i].src2_tag;
          producer_load_q[reg_row(ds2_group[i].dest_tag)]   <= ds2_entry[i].kind.is_load;
        end
      end
      for (int g = 0; g < 2; g++) begin
        if (bus[BUS_LD0+g].valid && (bus[BUS_LD0+g].shadow != '0)) begin
          load_slot_q[reg_row(bus[BUS_LD0+g].tag)] <= bus[BUS_LD0+g].shadow;
        end
      end
    end
  end

  // MISS SLOTS
  // The tracker turns a resolve into its cancel one cycle later.
  logic [LoadSlotMsb:0] miss_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_slot_q <= '0;
    end else begin
      miss_slot_q <= '0;
      if (!flush) begin
        for (int g = 0; g < 2; g++) begin
          if (load_resolve[g].valid && (load_resolve[g].outcome == LD_MISS)) begin
            miss_slot_q[load_resolve[g].slot] <= 1'b1;
          end
        end
      end
    end
  end

  shadow_t miss_cancel;

  always_comb begin
    miss_cancel = '0;
    miss_cancel[LoadSlotMsb:0] = cancel[LoadSlotMsb:0] & miss_slot_q;
  end

  function automatic logic is_grandchild(preg_t tag);
    logic hit;
    hit = 1'b0;
    if (tag != '0) begin
      for (int k = 0; k < 2; k++) begin
        preg_t load_tag;
        load_tag = producer_src_q[reg_row(tag)][k];
        hit = hit || ((load_tag != '0) && producer_load_q[reg_row(load_tag)] &&
                      shadow_hit(load_slot_q[reg_row(load_tag)], miss_cancel));
      end
    end
    return hit;
  endfunction

  // MISPREDICT, AND MISS WITH A SELECTED GRANDCHILD, PER PARTITION
  logic [NUM_PARTS-1:0] part_grandchild_cancel;
  logic [NUM_PARTS-1:0] part_kill_meets_cancel;

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_part_cover
    localparam int Entries = part_entries(p);

    logic  [Entries-1:0]      entry_valid;
    logic  [Entries-1:0]      entry_issued;
    logic  [Entries-1:0]      entry_cancel;
    logic  [Entries-1:0]      entry_killed;
    preg_t [Entries-1:0][1:0] entry_src;

    assign entry_valid  = g_part[p].u_part.ent_valid_q;
    assign entry_issued = g_part[p].u_part.ent_issued_q;
    assign entry_cancel = g_part[p].u_part.ent_cancel;
    assign entry_killed = g_part[p].u_part.ent_killed;
    assign entry_src    = g_part[p].u_part.src_tag_q;

    always_comb begin
      part_grandchild_cancel[p] = 1'b0;
      for (int e = 0; e < Entries; e++) begin
        if (entry_valid[e] && entry_issued[e] && entry_cancel[e] &&
            (is_grandchild(entry_src[e][0]) || is_grandchild(entry_src[e][1]))) begin
          part_grandchild_cancel[p] = 1'b1;
        end
      end
    end

    assign part_kill_meets_cancel[p] = |(entry_valid & entry_killed & entry_cancel);
  end

  // DIVIDER SLOT ALREADY RESERVED
  // The earliest slot the divider can use is held by a multiply when it is due to claim.
  logic divide_slot_taken;

  always_comb begin
    divide_slot_taken = 1'b0;
    if (u_mdu.u_exec.u_div.div_mdu_busy && !u_mdu.u_exec.u_div.claimed_q &&
        !u_mdu.u_exec.u_div.dead && (int'(u_mdu.u_exec.u_div.want_ofs) < WBS_SLOTS)) begin
      divide_slot_taken = wbs_mdu_slot_busy[u_mdu.u_exec.u_div.want_ofs];
    end
  end

  // SINGLE-BIT ERROR ON A REPLAYED LOAD'S VALUE
  // A load answered by a miss or a forwarding replay marks its register, and the
  // next write of that register tells whether the replayed load wrote it.
  logic [NUM_ALL_PREGS-1:0] replayed_load_q;
  logic [NUM_ALL_PREGS-1:0] replayed_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replayed_load_q  <= '0;
      replayed_value_q <= '0;
    end else begin
      for (int w = 0; w < NUM_WR; w++) begin
        if (write_port[w].valid) begin
          replayed_value_q[reg_row(write_port[w].tag)] <=
              ((w == BUS_LD0) || (w == BUS_LD1)) && replayed_load_q[reg_row(write_port[w].tag)];
          if ((w == BUS_LD0) || (w == BUS_LD1)) replayed_load_q[reg_row(write_port[w].tag)] <= 1'b0;
        end
      end
      if (g_agu[0].u_agu.u_load.result_live && !g_agu[0].u_agu.u_load.result_q.from_fill &&
          (g_agu[0].u_agu.u_load.result_q.outcome != LD_HIT)) begin
        replayed_load_q[reg_row(g_agu[0].u_agu.u_load.result_q.dest_tag)] <= 1'b1;
      end
      if (g_agu[1].u_agu.u_load.result_live && !g_agu[1].u_agu.u_load.result_q.from_fill &&
          (g_agu[1].u_agu.u_load.result_q.outcome != LD_HIT)) begin
        replayed_load_q[reg_row(g_agu[1].u_agu.u_load.result_q.dest_tag)] <= 1'b1;
      end
    end
  end

  logic single_error_on_replayed;

  always_comb begin
    single_error_on_replayed = 1'b0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int s = 0; s < MAX_SRC; s++) begin
        if (port_error[p].valid && port_error[p].single_valid[s]) begin
          single_error_on_replayed = single_error_on_replayed ||
              replayed_value_q[reg_row(port_error[p].single_tag[s])];
        end
      end
    end
  end

  // CORRECTED OPS ON THE ALU PORTS
  // An ALU op is in R1 in the cycle after EX, so a corrected op that left EX
  // alive completes in the next cycle unless R1 squashes it. The plain point
  // counts the ports without a branch unit (ALU2 on, default and max builds),
  // and the branch point a resolving branch on ALU0 or ALU1.
  logic [NUM_ALU-1:0] alu_fix_ex;
  logic [NUM_ALU-1:0] branch_fix_ex;
  logic [NUM_ALU-1:0] alu_fix_r1_q;
  logic [NUM_ALU-1:0] branch_fix_r1_q;
  logic [NUM_ALU-1:0] alu_fix_done;
  logic [NUM_ALU-1:0] branch_fix_done;

  for (genvar a = 0; a < NUM_ALU; a++) begin : g_alu_fix
    if (a < NUM_BR_ALU) begin : g_branch_port
      assign alu_fix_ex[a] = g_alu[a].g_branch.u_alu.r1_load &&
          g_alu[a].g_branch.u_alu.ex_ctl_q.fix;
      assign branch_fix_ex[a] = alu_fix_ex[a] &&
          g_alu[a].g_branch.u_alu.g_branch.result_d.valid;
    end else begin : g_plain_port
      assign alu_fix_ex[a] = g_alu[a].g_plain.u_alu.r1_load &&
          g_alu[a].g_plain.u_alu.ex_ctl_q.fix;
      assign branch_fix_ex[a] = 1'b0;
    end

    assign alu_fix_done[a] = alu_fix_r1_q[a] && cls_rob_cmp[a].valid && !cls_rob_cmp[a].mcheck;
    assign branch_fix_done[a] = branch_fix_r1_q[a] && cls_rob_cmp[a].valid &&
        !cls_rob_cmp[a].mcheck;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alu_fix_r1_q    <= '0;
      branch_fix_r1_q <= '0;
    end else begin
      alu_fix_r1_q    <= alu_fix_ex;
      branch_fix_r1_q <= branch_fix_ex;
    end
  end

  logic plain_alu_fix_done;
  logic branch_alu_fix_done;

  always_comb begin
    plain_alu_fix_done  = 1'b0;
    branch_alu_fix_done = 1'b0;
    for (int a = 0; a < NUM_ALU; a++) begin
      if (a >= NUM_BR_ALU) plain_alu_fix_done = plain_alu_fix_done || alu_fix_done[a];
      else branch_alu_fix_done = branch_alu_fix_done || branch_fix_done[a];
    end
  end

  // CORRECTED OPS ON THE OTHER PORTS
  // Each kind remembers the thread and ROB index of its last corrected op that
  // left EX alive, and is done when that op completes on its channel without a
  // machine check. Each thread has its own ROB indices, so the thread is
  // matched too. Kill and both cycles of a flush of either thread drop the record.
  localparam int FixMul = 0;
  localparam int FixDiv = 1;
  localparam int FixLoad = 2;  // one per AGU port
  localparam int FixStore = 4;  // one per AGU port
  localparam int FixStd = 6;
  localparam int FixKinds = 7;

  function automatic int fix_channel(int kind);
    case (kind)
      FixMul, FixDiv:       return CMP_MDU;
      FixLoad, FixLoad + 1: return CMP_LD0 + kind - FixLoad;
      FixStore, FixStore + 1: return CMP_STA0 + kind - FixStore;
      default:              return CMP_STD;
    endcase
  endfunction

  logic     [FixKinds-1:0] fix_start;
  rob_idx_t [FixKinds-1:0] fix_start_rob;
  thread_t  [FixKinds-1:0] fix_start_thread;
  br_mask_t [FixKinds-1:0] fix_start_mask;
  logic     [FixKinds-1:0] fix_pending_q;
  rob_idx_t [FixKinds-1:0] fix_rob_q;
  thread_t  [FixKinds-1:0] fix_thread_q;
  br_mask_t [FixKinds-1:0] fix_mask_q;
  logic     [FixKinds-1:0] fix_done;
  logic                    flush_q;

  assign fix_start[FixMul] = u_mdu.u_issue.mul_start && u_mdu.u_issue.ex_fix;
  assign fix_start[FixDiv] = u_mdu.u_issue.div_start && u_mdu.u_issue.ex_fix;
  assign fix_start_rob[FixMul] = u_mdu.u_issue.ex_ctl_q.rob_idx;
  assign fix_start_rob[FixDiv] = u_mdu.u_issue.ex_ctl_q.rob_idx;
  assign fix_start_thread[FixMul] = u_mdu.u_issue.ex_ctl_q.thread;
  assign fix_start_thread[FixDiv] = u_mdu.u_issue.ex_ctl_q.thread;
  assign fix_start_mask[FixMul] = u_mdu.u_issue.ex_ctl_q.br_mask;
  assign fix_start_mask[FixDiv] = u_mdu.u_issue.ex_ctl_q.br_mask;

  for (genvar g = 0; g < 2; g++) begin : g_agu_fix
    logic agu_fix;

    assign agu_fix = int_lsu_req[g].valid && g_agu[g].u_agu.ex_issue_q.fix;
    assign fix_start[FixLoad+g] = agu_fix && int_lsu_req[g].is_load;
    assign fix_start[FixStore+g] = agu_fix && !int_lsu_req[g].is_load;
    assign fix_start_rob[FixLoad+g] = int_lsu_req[g].rob_idx;
    assign fix_start_rob[FixStore+g] = int_lsu_req[g].rob_idx;
    assign fix_start_thread[FixLoad+g] = int_lsu_req[g].thread;
    assign fix_start_thread[FixStore+g] = int_lsu_req[g].thread;
    assign fix_start_mask[FixLoad+g] = int_lsu_req[g].br_mask;
    assign fix_start_mask[FixStore+g] = int_lsu_req[g].br_mask;
  end

  assign fix_start[FixStd] = int_lsu_std.valid && u_std.rec_ex_q.fix;
  assign fix_start_rob[FixStd] = int_lsu_std.rob_idx;
  assign fix_start_thread[FixStd] = int_lsu_std.thread;
  assign fix_start_mask[FixStd] = u_std.rec_ex_q.br_mask;

  always_comb begin
    for (int k = 0; k < FixKinds; k++) begin
      fix_done[k] = fix_pending_q[k] && cls_rob_cmp[fix_channel(k)].valid &&
          (cls_rob_cmp[fix_channel(k)].rob_idx == fix_rob_q[k]) &&
          (cls_rob_cmp[fix_channel(k)].thread == fix_thread_q[k]) &&
          !cls_rob_cmp[fix_channel(k)].mcheck;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q       <= 1'b0;
      fix_pending_q <= '0;
      fix_rob_q     <= '0;
      fix_thread_q  <= '0;
      fix_mask_q    <= '0;
    end else begin
      flush_q <= flush;
      for (int k = 0; k < FixKinds; k++) begin
        if (flush || flush_q) begin
          fix_pending_q[k] <= 1'b0;
        end else if (fix_start[k]) begin
          fix_pending_q[k] <= 1'b1;
          fix_rob_q[k]     <= fix_start_rob[k];
          fix_thread_q[k]  <= fix_start_thread[k];
          fix_mask_q[k]    <= br_cleared(fix_start_mask[k], rcv_all_clear_mask);
        end else if (fix_done[k] || br_killed(fix_mask_q[k], rcv_all_kill_mask)) begin
          fix_pending_q[k] <= 1'b0;
        end else begin
          fix_mask_q[k] <= br_cleared(fix_mask_q[k], rcv_all_clear_mask);
        end
      end
    end
  end

  // SINGLE-BIT ERRORS ON EVERY READ PORT IN ONE CYCLE
  logic every_port_single;

  always_comb begin
    every_port_single = 1'b1;
    for (int r = 0; r < NUM_RD; r++) begin
      every_port_single = every_port_single && prf_port_ecc[r].single_bit;
    end
  end

  // GRANTS KILLED IN THEIR SELECT CYCLE
  logic [NUM_PARTS-1:0] grant_killed;
  logic                 killed_alu;
  logic                 killed_branch;
  logic                 killed_load;
  logic                 killed_store;
  logic                 killed_fix;

  always_comb begin
    killed_alu    = 1'b0;
    killed_branch = 1'b0;
    killed_load   = 1'b0;
    killed_store  = 1'b0;
    killed_fix    = 1'b0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      grant_killed[p] = prt_port_sel[p].valid &&
          br_killed(prt_port_sel[p].br_mask, rcv_all_kill_mask);
      killed_fix = killed_fix || (grant_killed[p] && prt_port_sel[p].fix);
      if (p < NUM_ALU) begin
        killed_branch = killed_branch || (grant_killed[p] && prt_port_sel[p].kind.is_pc);
        killed_alu    = killed_alu || (grant_killed[p] && !prt_port_sel[p].kind.is_pc);
      end
      if ((p == PART_AGU0) || (p == PART_AGU1)) begin
        killed_load  = killed_load || (grant_killed[p] && prt_port_sel[p].kind.is_load);
        killed_store = killed_store || (grant_killed[p] && !prt_port_sel[p].kind.is_load);
      end
    end
  end


  // TWO THREADS
  // A flush counts here when the ROB asks for one thread alone, and an op or
  // event is placed by where it is in that request cycle.
  localparam int KindAlu = 0;
  localparam int KindMdu = 1;
  localparam int KindAgu = 2;
  localparam int KindStd = 3;
  localparam int KindFp = 4;
  localparam int NumKinds = 5;

  localparam int StageSc = 0;
  localparam int StageRr = 1;
  localparam int StageRc = 2;
  localparam int StageEx = 3;
  localparam int StageR1 = 4;
  localparam int NumStages = 5;

  localparam bit TwoThreads = NUM_THREADS > 1;

  function automatic logic flush_only(thread_vec_t request, thread_t thread);
    return TwoThreads && (request == (thread_vec_t'(1) << thread_of(thread)));
  endfunction

  function automatic int part_kind(int part);
    if (part < NUM_ALU) return KindAlu;
    if (part == PART_MDU) return KindMdu;
    if (part == PART_STD) return KindStd;
    if (part == PART_FP) return KindFp;
    return KindAgu;
  endfunction

  logic one_flush;
  logic one_flush_q;
  thread_t one_flush_thread;
  thread_t one_flush_thread_q;

  assign one_flush = flush_only(rob_cls_flush, 1'b0) || flush_only(rob_cls_flush, 1'b1);
  assign one_flush_thread = !flush_only(rob_cls_flush, 1'b0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      one_flush_q        <= 1'b0;
      one_flush_thread_q <= '0;
    end else begin
      one_flush_q        <= one_flush;
      one_flush_thread_q <= one_flush_thread;
    end
  end

  // GRANTS OF BOTH THREADS IN CONSECUTIVE CYCLES
  logic    [ NUM_PARTS-1:0] grant_valid_q;
  thread_t [ NUM_PARTS-1:0] grant_thread_q;
  logic    [ NUM_PARTS-1:0] grant_switch;
  logic    [NumKinds-1:0]   kind_grant_switch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q  <= '0;
      grant_thread_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        grant_valid_q[p]  <= prt_port_sel[p].valid;
        grant_thread_q[p] <= prt_port_sel[p].thread;
      end
    end
  end

  always_comb begin
    kind_grant_switch = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      grant_switch[p] = TwoThreads && grant_valid_q[p] && prt_port_sel[p].valid &&
          (prt_port_sel[p].thread != grant_thread_q[p]);
      kind_grant_switch[part_kind(p)] = kind_grant_switch[part_kind(p)] | grant_switch[p];
    end
  end

  // DISPATCH GROUP HELD BY THE RESERVE OR THE PARK CLAIM
  // The group fails its check although its credit covers every partition it
  // needs, so the entries kept for the other thread held it. With no group
  // parked that is the reserve alone. The claim point counts a hold in a
  // partition that the other thread's parked group needs.
  logic      [     Width-1:0]            ds1_valid;
  part_idx_t [     Width-1:0]            ds1_part;
  logic      [ NUM_PARTS-1:0][ENT_IDX_W:0] ds1_credit;
  logic      [ NUM_PARTS-1:0][ Width-1:0] ds1_covers;
  logic                                  ds1_pass;
  logic                                  park_here;
  logic      [ NUM_PARTS-1:0]            park_needs;
  logic                                  credit_short;
  logic      [ NUM_PARTS-1:0]            keep_short;
  logic                                  held_by_keep;
  logic                                  held_by_reserve;
  logic                                  held_by_claim;
  logic                                  group_parked;

  assign ds1_valid  = u_dispatch.u_steer.ds1_valid;
  assign ds1_part   = u_dispatch.u_steer.ds1_part;
  assign ds1_credit = u_dispatch.u_steer.part_credit;
  assign ds1_covers = u_dispatch.u_steer.reserve_covers;
  assign ds1_pass   = u_dispatch.u_steer.ds1_credit_ok;

  always_comb begin
    park_here = u_dispatch.park_here;
    for (int p = 0; p < NUM_PARTS; p++) park_needs[p] = u_dispatch.park_need_q[p] != '0;
  end

  always_comb begin
    credit_short = 1'b0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      int need;
      need = 0;
      for (int i = 0; i < Width; i++) need += int'(ds1_valid[i] && (int'(ds1_part[i]) == p));
      credit_short = credit_short || (need > int'(ds1_credit[p]));
      keep_short[p] = (need > 0) && (need <= int'(ds1_credit[p])) && !ds1_covers[p][need-1];
    end
    held_by_keep = TwoThreads && (|ds1_valid) && !ds1_pass && !u_dispatch.ds1_flushed &&
        !credit_short && (|keep_short);
    held_by_reserve = held_by_keep && !park_here;
    held_by_claim = held_by_keep && park_here && ((keep_short & park_needs) != '0);
  end

  // A failed group moves to the park register when the other thread may go
  assign group_parked = TwoThreads && u_dispatch.ds1_fail_copy[0] && u_dispatch.park_possible;

  // OPS OF THE FLUSHED THREAD BY PORT POSITION
  // The port stages are followed at their ports: a record loads whenever the
  // previous stage offers one, and its thread is taken then.
  logic [NumKinds-1:0][NumStages-1:0] position_hit;
  logic                               divider_hit;

  function automatic logic spot_flushed(logic valid, thread_t thread);
    return valid && flush_only(rob_cls_flush, thread);
  endfunction

  // ALU ports
  logic    [NUM_ALU-1:0][NumStages-1:0] alu_position;
  logic    [NUM_ALU-1:0]                alu_held_rc;
  thread_t [NUM_ALU-1:0]                alu_held_rc_thread;

  for (genvar a = 0; a < NUM_ALU; a++) begin : g_alu_spot
    logic    [NumStages-1:0] offer;
    thread_t [NumStages-1:0] offer_thread;
    logic    [NumStages-1:0] held;
    thread_t [NumStages-1:0] held_thread_q;

    if (a < NUM_BR_ALU) begin : g_branch_port
      assign offer[StageRr] = g_alu[a].g_branch.u_alu.u_rr_stage.prev_valid;
      assign offer[StageRc] = g_alu[a].g_branch.u_alu.u_rc_stage.prev_valid;
      assign offer[StageEx] = g_alu[a].g_branch.u_alu.u_ex_stage.prev_valid;
      assign offer[StageR1] = g_alu[a].g_branch.u_alu.u_r1_stage.prev_valid;
      assign offer_thread[StageRr] = g_alu[a].g_branch.u_alu.u_rr_stage.prev_thread;
      assign offer_thread[StageRc] = g_alu[a].g_branch.u_alu.u_rc_stage.prev_thread;
      assign offer_thread[StageEx] = g_alu[a].g_branch.u_alu.u_ex_stage.prev_thread;
      assign offer_thread[StageR1] = g_alu[a].g_branch.u_alu.u_r1_stage.prev_thread;
      assign held[StageRr] = g_alu[a].g_branch.u_alu.u_rr_stage.stage_valid_q;
      assign held[StageRc] = g_alu[a].g_branch.u_alu.u_rc_stage.stage_valid_q;
      assign held[StageEx] = g_alu[a].g_branch.u_alu.u_ex_stage.stage_valid_q;
      assign held[StageR1] = g_alu[a].g_branch.u_alu.u_r1_stage.stage_valid_q;
    end else begin : g_plain_port
      assign offer[StageRr] = g_alu[a].g_plain.u_alu.u_rr_stage.prev_valid;
      assign offer[StageRc] = g_alu[a].g_plain.u_alu.u_rc_stage.prev_valid;
      assign offer[StageEx] = g_alu[a].g_plain.u_alu.u_ex_stage.prev_valid;
      assign offer[StageR1] = g_alu[a].g_plain.u_alu.u_r1_stage.prev_valid;
      assign offer_thread[StageRr] = g_alu[a].g_plain.u_alu.u_rr_stage.prev_thread;
      assign offer_thread[StageRc] = g_alu[a].g_plain.u_alu.u_rc_stage.prev_thread;
      assign offer_thread[StageEx] = g_alu[a].g_plain.u_alu.u_ex_stage.prev_thread;
      assign offer_thread[StageR1] = g_alu[a].g_plain.u_alu.u_r1_stage.prev_thread;
      assign held[StageRr] = g_alu[a].g_plain.u_alu.u_rr_stage.stage_valid_q;
      assign held[StageRc] = g_alu[a].g_plain.u_alu.u_rc_stage.stage_valid_q;
      assign held[StageEx] = g_alu[a].g_plain.u_alu.u_ex_stage.stage_valid_q;
      assign held[StageR1] = g_alu[a].g_plain.u_alu.u_r1_stage.stage_valid_q;
    end

    assign offer[StageSc] = 1'b0;
    assign offer_thread[StageSc] = '0;
    assign held[StageSc] = prt_port_sel[a].valid;

    always_ff @(posedge clk) begin
      for (int s = StageRr; s < NumStages; s++) begin
        if (offer[s]) held_thread_q[s] <= offer_thread[s];
      end
    end

    assign alu_held_rc[a] = held[StageRc];
    assign alu_held_rc_thread[a] = held_thread_q[StageRc];

    always_comb begin
      alu_position[a][StageSc] = spot_flushed(held[StageSc], prt_port_sel[a].thread);
      for (int s = StageRr; s < NumStages; s++) begin
        alu_position[a][s] = spot_flushed(held[s], held_thread_q[s]);
      end
    end
  end

  // MDU port and divider
  logic    [NumStages-1:0] mdu_offer;
  thread_t [NumStages-1:0] mdu_offer_thread;
  logic    [NumStages-1:0] mdu_held;
  thread_t [NumStages-1:0] mdu_held_thread_q;
  logic    [NumStages-1:0] mdu_position;

  assign mdu_offer[StageRr] = u_mdu.u_issue.u_rr_stage.prev_valid;
  assign mdu_offer[StageRc] = u_mdu.u_issue.u_rc_stage.prev_valid;
  assign mdu_offer[StageEx] = u_mdu.u_issue.u_ex_stage.prev_valid;
  assign mdu_offer_thread[StageRr] = u_mdu.u_issue.u_rr_stage.prev_thread;
  assign mdu_offer_thread[StageRc] = u_mdu.u_issue.u_rc_stage.prev_thread;
  assign mdu_offer_thread[StageEx] = u_mdu.u_issue.u_ex_stage.prev_thread;
  assign mdu_held[StageRr] = u_mdu.u_issue.u_rr_stage.stage_valid_q;
  assign mdu_held[StageRc] = u_mdu.u_issue.u_rc_stage.stage_valid_q;
  assign mdu_held[StageEx] = u_mdu.u_issue.u_ex_stage.stage_valid_q;

  always_ff @(posedge clk) begin
    for (int s = StageRr; s <= StageEx; s++) begin
      if (mdu_offer[s]) mdu_held_thread_q[s] <= mdu_offer_thread[s];
    end
  end

  always_comb begin
    mdu_position[StageSc] = spot_flushed(prt_port_sel[PART_MDU].valid,
                                         prt_port_sel[PART_MDU].thread);
    for (int s = StageRr; s <= StageEx; s++) begin
      mdu_position[s] = spot_flushed(mdu_held[s], mdu_held_thread_q[s]);
    end
    mdu_position[StageR1] = spot_flushed(u_mdu.u_exec.r1_valid_q, u_mdu.u_exec.r1_q.thread);
  end

  assign divider_hit = spot_flushed(u_mdu.u_exec.u_div.div_mdu_busy,
                                    u_mdu.u_exec.u_div.div_mdu_thread);

  // AGU ports, where R1 is the load result stage
  logic    [1:0][NumStages-1:0] agu_position;
  logic    [1:0]                agu_held_rc;
  thread_t [1:0]                agu_held_rc_thread;

  for (genvar g = 0; g < 2; g++) begin : g_agu_spot
    logic    [NumStages-1:0] offer;
    thread_t [NumStages-1:0] offer_thread;
    logic    [NumStages-1:0] held;
    thread_t [NumStages-1:0] held_thread_q;

    assign offer[StageRr] = g_agu[g].u_agu.u_rr_stage.prev_valid;
    assign offer[StageRc] = g_agu[g].u_agu.u_rc_stage.prev_valid;
    assign offer[StageEx] = g_agu[g].u_agu.u_ex_stage.prev_valid;
    assign offer_thread[StageRr] = g_agu[g].u_agu.u_rr_stage.prev_thread;
    assign offer_thread[StageRc] = g_agu[g].u_agu.u_rc_stage.prev_thread;
    assign offer_thread[StageEx] = g_agu[g].u_agu.u_ex_stage.prev_thread;
    assign held[StageRr] = g_agu[g].u_agu.u_rr_stage.stage_valid_q;
    assign held[StageRc] = g_agu[g].u_agu.u_rc_stage.stage_valid_q;
    assign held[StageEx] = g_agu[g].u_agu.u_ex_stage.stage_valid_q;

    always_ff @(posedge clk) begin
      for (int s = StageRr; s <= StageEx; s++) begin
        if (offer[s]) held_thread_q[s] <= offer_thread[s];
      end
    end

    assign agu_held_rc[g] = held[StageRc];
    assign agu_held_rc_thread[g] = held_thread_q[StageRc];

    always_comb begin
      agu_position[g][StageSc] = spot_flushed(prt_port_sel[PART_AGU0+g].valid,
                                              prt_port_sel[PART_AGU0+g].thread);
      for (int s = StageRr; s <= StageEx; s++) begin
        agu_position[g][s] = spot_flushed(held[s], held_thread_q[s]);
      end
      agu_position[g][StageR1] = spot_flushed(
          g_agu[g].u_agu.u_load.result_valid_q && !g_agu[g].u_agu.u_load.result_q.from_fill,
          g_agu[g].u_agu.u_load.result_q.thread);
    end
  end

  // Store-data port
  logic    [NumStages-1:0] std_offer;
  thread_t [NumStages-1:0] std_offer_thread;
  logic    [NumStages-1:0] std_held;
  thread_t [NumStages-1:0] std_held_thread_q;
  logic    [NumStages-1:0] std_position;

  assign std_offer[StageRr] = u_std.u_rr_stage.prev_valid;
  assign std_offer[StageRc] = u_std.u_rc_stage.prev_valid;
  assign std_offer[StageEx] = u_std.u_ex_stage.prev_valid;
  assign std_offer[StageR1] = u_std.u_r1_stage.prev_valid;
  assign std_offer_thread[StageRr] = u_std.u_rr_stage.prev_thread;
  assign std_offer_thread[StageRc] = u_std.u_rc_stage.prev_thread;
  assign std_offer_thread[StageEx] = u_std.u_ex_stage.prev_thread;
  assign std_offer_thread[StageR1] = u_std.u_r1_stage.prev_thread;
  assign std_held[StageRr] = u_std.u_rr_stage.stage_valid_q;
  assign std_held[StageRc] = u_std.u_rc_stage.stage_valid_q;
  assign std_held[StageEx] = u_std.u_ex_stage.stage_valid_q;
  assign std_held[StageR1] = u_std.u_r1_stage.stage_valid_q;

  always_ff @(posedge clk) begin
    for (int s = StageRr; s < NumStages; s++) begin
      if (std_offer[s]) std_held_thread_q[s] <= std_offer_thread[s];
    end
  end

  always_comb begin
    std_position[StageSc] = spot_flushed(prt_port_sel[PART_STD].valid,
                                         prt_port_sel[PART_STD].thread);
    for (int s = StageRr; s < NumStages; s++) begin
      std_position[s] = spot_flushed(std_held[s], std_held_thread_q[s]);
    end
  end

  always_comb begin
    position_hit = '0;
    for (int a = 0; a < NUM_ALU; a++) position_hit[KindAlu] |= alu_position[a];
    position_hit[KindMdu] = mdu_position;
    position_hit[KindAgu] = agu_position[0] | agu_position[1];
    position_hit[KindStd] = std_position;
  end

  // Corrected ops by thread, from their grant through RC
  logic [NUM_THREADS-1:0] corrected_op;

  always_comb begin
    corrected_op = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        corrected_op[t] |= prt_port_sel[p].valid && prt_port_sel[p].fix &&
            (int'(thread_of(prt_port_sel[p].thread)) == t);
      end
      for (int a = 0; a < NUM_ALU; a++) begin
        corrected_op[t] |= alu_held_rc[a] && (int'(thread_of(alu_held_rc_thread[a])) == t);
      end
      for (int g = 0; g < 2; g++) begin
        corrected_op[t] |= agu_held_rc[g] && (int'(thread_of(agu_held_rc_thread[g])) == t);
      end
      corrected_op[t] |= mdu_held[StageRc] && (int'(thread_of(mdu_held_thread_q[StageRc])) == t);
      corrected_op[t] |= std_held[StageRc] && (int'(thread_of(std_held_thread_q[StageRc])) == t);
    end
  end

  // EVENTS OF THE OTHER THREAD BESIDE A FLUSH
  // An event counts in the cycle of the one-thread request, the cycle before
  // or the cycle after it. A load response that misses or replays makes the
  // cancel of the next cycle, and a hit its confirm.
  localparam int EventKill = 0;
  localparam int EventClear = 1;
  localparam int EventCancel = 2;
  localparam int EventConfirm = 3;
  localparam int EventFill = 4;
  localparam int EventCorrected = 5;
  localparam int EventDivide = 6;
  localparam int EventError = 7;
  localparam int NumEvents = 8;

  logic [NUM_THREADS-1:0]                miss_response_q;
  logic [NUM_THREADS-1:0]                hit_response_q;
  logic [NUM_THREADS-1:0][NumEvents-1:0] thread_event;
  logic [NUM_THREADS-1:0][NumEvents-1:0] thread_event_q;
  logic [NumEvents-1:0]                  event_beside_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_response_q <= '0;
      hit_response_q  <= '0;
      thread_event_q  <= '0;
    end else begin
      thread_event_q <= thread_event;
      for (int t = 0; t < NUM_THREADS; t++) begin
        miss_response_q[t] <= 1'b0;
        hit_response_q[t]  <= 1'b0;
        for (int g = 0; g < 2; g++) begin
          if (lsu_cls_rsp[g].valid && (int'(thread_of(lsu_cls_rsp[g].thread)) == t)) begin
            if (lsu_cls_rsp[g].outcome == LD_HIT) hit_response_q[t] <= 1'b1;
            else miss_response_q[t] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      thread_event[t] = '0;
      thread_event[t][EventKill] = rcv_fls_kill_mask[t] != '0;
      thread_event[t][EventClear] = rcv_fls_clear_mask[t] != '0;
      thread_event[t][EventCancel] = miss_response_q[t] && (rpl_all_cancel != '0);
      thread_event[t][EventConfirm] = hit_response_q[t] && (rpl_all_confirm != '0);
      for (int g = 0; g < 2; g++) begin
        thread_event[t][EventFill] |= lsu_cls_fill_notice[g].valid && cls_lsu_fill_ready[g] &&
            (int'(thread_of(lsu_cls_fill_notice[g].thread)) == t);
      end
      thread_event[t][EventCorrected] = corrected_op[t];
      for (int p = 0; p < NUM_PARTS; p++) begin
        thread_event[t][EventError] |= port_error[p].valid &&
            (int'(thread_of(port_error[p].thread)) == t);
      end
      thread_event[t][EventDivide] = u_mdu.u_exec.u_div.div_mdu_last &&
          !u_mdu.u_exec.u_div.div_mdu_dead &&
          (int'(thread_of(u_mdu.u_exec.u_div.div_mdu_thread)) == t);
    end
  end

  always_comb begin
    event_beside_flush = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (one_flush && (int'(one_flush_thread) != t)) begin
        event_beside_flush |= thread_event[t] | thread_event_q[t];
      end
      if (one_flush_q && (int'(one_flush_thread_q) != t)) begin
        event_beside_flush |= thread_event[t];
      end
    end
  end

  // CHECKS OF OPS REMOVED AFTER THEIR READ
  // A port holds an entry in R1 of a removed check that found an error. The
  // entry was granted three cycles before, and the cancel came one cycle
  // before the hold for a record in EX and two for one in RR. Error events
  // of the erring op come in the cancel cycle, so they tell how many
  // registers were found with it, and the erring op's own dependent is the
  // one whose source is the destination of the op that reported the error.
  localparam int GrantDepth = 4;
  localparam int CountW = $clog2(2 * NUM_PARTS + 1);

  sel_t [GrantDepth:1][NUM_PARTS-1:0] grant_q;
  logic [2:1]                         epoch_cancel_q;
  logic [2:1]                         load_miss_q;
  logic [2:1]                         fill_taken_q;
  logic [2:1][CountW-1:0]             named_q;
  logic                               epoch_cancel_now;
  logic                               load_miss_now;
  logic                               fill_taken_now;
  logic [CountW-1:0]                  named_now;

  always_comb begin
    epoch_cancel_now = |cancel[SHADOW_W-1:EPOCH_LSB];
    load_miss_now    = |miss_cancel;
    fill_taken_now   = 1'b0;
    for (int g = 0; g < 2; g++) begin
      fill_taken_now = fill_taken_now || (lsu_cls_fill_notice[g].valid && cls_lsu_fill_ready[g]);
    end
    named_now = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int s = 0; s < MAX_SRC; s++) begin
        named_now += CountW'(port_error[p].valid && port_error[p].single_valid[s]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q        <= '0;
      epoch_cancel_q <= '0;
      load_miss_q    <= '0;
      fill_taken_q   <= '0;
      named_q        <= '0;
    end else begin
      grant_q[1] <= prt_port_sel;
      for (int k = 2; k <= GrantDepth; k++) grant_q[k] <= grant_q[k-1];
      epoch_cancel_q <= {epoch_cancel_q[1], epoch_cancel_now};
      load_miss_q    <= {load_miss_q[1], load_miss_now};
      fill_taken_q   <= {fill_taken_q[1], fill_taken_now};
      named_q        <= {named_q[1], named_now};
    end
  end

  logic     [NUM_ALU-1:0] error_replay_q;
  ent_idx_t [NUM_ALU-1:0] error_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_replay_q <= '0;
      error_idx_q    <= '0;
    end else begin
      for (int e = 0; e < NUM_ALU; e++) begin
        error_replay_q[e] <= port_error[e].valid && port_error[e].replay;
        error_idx_q[e]    <= port_error[e].idx;
      end
    end
  end

  logic [NUM_PARTS-1:0] held_after_read;
  logic                 removed_epoch_ex;
  logic                 removed_epoch_rr;
  logic                 removed_epoch_two;
  logic                 removed_epoch_three;
  logic                 removed_miss_ex;
  logic                 removed_miss_rr;
  logic                 removed_miss_fill_now;
  logic                 removed_dependent;

  always_comb begin
    removed_epoch_ex      = 1'b0;
    removed_epoch_rr      = 1'b0;
    removed_epoch_two     = 1'b0;
    removed_epoch_three   = 1'b0;
    removed_miss_ex       = 1'b0;
    removed_miss_rr       = 1'b0;
    removed_miss_fill_now = 1'b0;
    removed_dependent     = 1'b0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      held_after_read[p] = port_prt_hold[p].valid && grant_q[3][p].valid && !grant_q[3][p].fix &&
          (grant_q[3][p].idx == port_prt_hold[p].idx);
      // The held entry waits on the erring op itself, granted a cycle before it
      for (int e = 0; e < NUM_ALU; e++) begin
        if (held_after_read[p] && epoch_cancel_q[1] && grant_q[4][e].valid &&
            (grant_q[4][e].dest_tag != '0) && error_replay_q[e] &&
            (error_idx_q[e] == grant_q[4][e].idx) &&
            ((grant_q[3][p].src1_tag == grant_q[4][e].dest_tag) ||
             (grant_q[3][p].src2_tag == grant_q[4][e].dest_tag))) begin
          removed_dependent = 1'b1;
        end
      end
      if (held_after_read[p] && epoch_cancel_q[1]) begin
        removed_epoch_ex    = 1'b1;
        removed_epoch_two   = removed_epoch_two || (named_q[1] == CountW'(2));
        removed_epoch_three = removed_epoch_three || (named_q[1] >= CountW'(3));
      end
      if (held_after_read[p] && epoch_cancel_q[2] && !epoch_cancel_q[1]) begin
        removed_epoch_rr    = 1'b1;
        removed_epoch_two   = removed_epoch_two || (named_q[2] == CountW'(2));
        removed_epoch_three = removed_epoch_three || (named_q[2] >= CountW'(3));
      end
      if (held_after_read[p] && load_miss_q[1]) begin
        removed_miss_ex       = 1'b1;
        removed_miss_fill_now = removed_miss_fill_now || fill_taken_q[1];
      end
      if (held_after_read[p] && load_miss_q[2] && !load_miss_q[1]) begin
        removed_miss_rr       = 1'b1;
        removed_miss_fill_now = removed_miss_fill_now || fill_taken_q[2];
      end
    end
  end

  // An entry whose RR record the miss removed is granted again in the next
  // cycle, after a fill notice taken with the cancel, and its reissue reports
  // the error itself on the normal path three cycles later.
  logic [3:1][NUM_PARTS-1:0] reselect_q;
  ent_idx_t [3:1][NUM_PARTS-1:0] reselect_idx_q;
  logic [NUM_PARTS-1:0] reselect_now;
  logic                 reselected_after_miss;

  always_comb begin
    reselected_after_miss = 1'b0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      reselect_now[p] = prt_port_sel[p].valid && !prt_port_sel[p].fix && grant_q[2][p].valid &&
          !grant_q[2][p].fix && (grant_q[2][p].idx == prt_port_sel[p].idx) && load_miss_q[1] &&
          fill_taken_q[1];
      reselected_after_miss = reselected_after_miss || (reselect_q[3][p] && port_error[p].valid &&
          port_error[p].replay && (port_error[p].idx == reselect_idx_q[3][p]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reselect_q     <= '0;
      reselect_idx_q <= '0;
    end else begin
      reselect_q[1] <= reselect_now;
      for (int p = 0; p < NUM_PARTS; p++) reselect_idx_q[1][p] <= prt_port_sel[p].idx;
      for (int k = 2; k <= 3; k++) begin
        reselect_q[k]     <= reselect_q[k-1];
        reselect_idx_q[k] <= reselect_idx_q[k-1];
      end
    end
  end

  // A reader on the normal path finds a register that an error event named
  // in an epoch cancel cycle, reading it in RR after the cancel. A normal
  // write of the register ends the watch.
  localparam int AgeW = 4;
  localparam int AgeLimit = 12;

  logic [NUM_ALL_PREGS-1:0]           named_at_cancel_q;
  logic [NUM_ALL_PREGS-1:0][AgeW-1:0] named_age_q;
  logic [NUM_ALL_PREGS-1:0]           named_next;
  logic [NUM_ALL_PREGS-1:0][AgeW-1:0] age_next;
  logic                           reader_after_revert;

  always_comb begin
    for (int r = 0; r < NUM_ALL_PREGS; r++) begin
      named_next[r] = named_at_cancel_q[r] && (int'(named_age_q[r]) < AgeLimit);
      age_next[r]   = named_next[r] ? named_age_q[r] + AgeW'(1) : '0;
    end
    for (int w = 0; w < NUM_WR; w++) begin
      if (write_port[w].valid) named_next[reg_row(write_port[w].tag)] = 1'b0;
    end
    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int s = 0; s < MAX_SRC; s++) begin
        if (epoch_cancel_now && port_error[p].valid && port_error[p].single_valid[s]) begin
          named_next[reg_row(port_error[p].single_tag[s])] = 1'b1;
          age_next[reg_row(port_error[p].single_tag[s])]   = '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      named_at_cancel_q <= '0;
      named_age_q       <= '0;
    end else begin
      named_at_cancel_q <= named_next;
      named_age_q       <= age_next;
    end
  end

  always_comb begin
    reader_after_revert = 1'b0;
    for (int p = 0; p < NUM_ALU; p++) begin
      for (int s = 0; s < MAX_SRC; s++) begin
        if (port_error[p].valid && port_error[p].replay && port_error[p].single_valid[s] &&
            named_at_cancel_q[reg_row(port_error[p].single_tag[s])] &&
            (int'(named_age_q[reg_row(port_error[p].single_tag[s])]) >= 2)) begin
          reader_after_revert = 1'b1;
        end
      end
    end
  end

  // CORRECTED ISSUES IN A LOAD'S SHADOW
  // A grant on the corrected path whose shadow the miss cancel meets in its
  // RR or RC cycle. For an ALU grant the RR cycle is the one of its late
  // launch, and a load broadcast that takes one of the cancelled slots in
  // that cycle or the three after reuses the slot. A corrected grant takes
  // a source from R1 in RC when its producer writes two cycles after the
  // grant, and from R2 when it writes one cycle after.
  shadow_t    cancel_q;
  logic       corrected_miss_rr;
  logic       corrected_miss_rc;
  logic       corrected_launch_miss;
  logic       corrected_from_r1;
  logic       corrected_from_r2;
  shadow_t    launch_slots_now;
  shadow_t    launch_slots_q;
  logic [1:0] launch_age_q;
  logic       launch_slot_reused;

  always_comb begin
    corrected_miss_rr     = 1'b0;
    corrected_miss_rc     = 1'b0;
    corrected_launch_miss = 1'b0;
    corrected_from_r1     = 1'b0;
    corrected_from_r2     = 1'b0;
    launch_slots_now      = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (grant_q[1][p].valid && grant_q[1][p].fix &&
          shadow_hit(grant_q[1][p].shadow, miss_cancel)) begin
        corrected_miss_rr = 1'b1;
        if (p < NUM_ALU) begin
          corrected_launch_miss = 1'b1;
          launch_slots_now      = launch_slots_now | (grant_q[1][p].shadow & miss_cancel);
        end
      end
      if (grant_q[2][p].valid && grant_q[2][p].fix &&
          shadow_hit(grant_q[2][p].shadow, miss_cancel) &&
          !shadow_hit(grant_q[2][p].shadow, cancel_q)) begin
        corrected_miss_rc = 1'b1;
      end
      for (int w = 0; w < NUM_WR; w++) begin
        if (write_port[w].valid && (write_port[w].tag != '0)) begin
          if (grant_q[2][p].valid && grant_q[2][p].fix &&
              ((grant_q[2][p].src1_tag == write_port[w].tag) ||
               (grant_q[2][p].src2_tag == write_port[w].tag))) begin
            corrected_from_r1 = 1'b1;
          end
          if (grant_q[1][p].valid && grant_q[1][p].fix &&
              ((grant_q[1][p].src1_tag == write_port[w].tag) ||
               (grant_q[1][p].src2_tag == write_port[w].tag))) begin
            corrected_from_r2 = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_q       <= '0;
      launch_slots_q <= '0;
      launch_age_q   <= '0;
    end else begin
      cancel_q <= cancel;
      if (launch_slots_now != '0) begin
        launch_slots_q <= launch_slots_now;
        launch_age_q   <= 2'd3;
      end else if (launch_age_q != 2'd0) begin
        launch_age_q <= launch_age_q - 2'd1;
      end else begin
        launch_slots_q <= '0;
      end
    end
  end

  always_comb begin
    launch_slot_reused = 1'b0;
    for (int g = 0; g < 2; g++) begin
      launch_slot_reused = launch_slot_reused || (bus[BUS_LD0+g].valid &&
          ((bus[BUS_LD0+g].shadow & (launch_slots_q | launch_slots_now)) != '0));
    end
  end

  // COVER POINTS
  // FP PARTITION AND PORT
  // A grant of the FP port is held against the buses of its own cycle, which
  // its entry compared, and against those of the cycle before and the FP ops
  // written by the second dispatch stage then. The divider, write slots and
  // scrub notices are read by the names the FP port gives them.
  bus_t [NUM_BUS-1:0] bus_q;
  logic [NUM_BUS-1:0] bus_live_q;
  sel_t               fp_grant;
  logic [Width-1:0]   ds2_fp_q;
  rob_idx_t [Width-1:0] ds2_fp_rob_q;
  thread_t [Width-1:0] ds2_fp_thread_q;

  assign fp_grant = prt_port_sel[PART_FP];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_q           <= '0;
      bus_live_q      <= '0;
      ds2_fp_q        <= '0;
      ds2_fp_rob_q    <= '0;
      ds2_fp_thread_q <= '0;
    end else begin
      bus_q      <= bus;
      bus_live_q <= bus_live;
      for (int i = 0; i < Width; i++) begin
        ds2_fp_q[i]        <= ds2_write[i] && uop_is_fp(ds2_group[i].uop);
        ds2_fp_rob_q[i]    <= ds2_group[i].rob_idx;
        ds2_fp_thread_q[i] <= ds2_group[i].thread;
      end
    end
  end

  function automatic int woken_by(preg_t tag, bus_t [NUM_BUS-1:0] buses, logic [NUM_BUS-1:0] live);
    for (int b = 0; b < NUM_BUS; b++) begin
      if (live[b] && (tag != '0) && (buses[b].tag == tag)) return b;
    end
    return -1;
  endfunction

  function automatic logic three_buses(sel_t grant, bus_t [NUM_BUS-1:0] buses,
                                       logic [NUM_BUS-1:0] live);
    int first_bus;
    int second_bus;
    int third_bus;
    first_bus  = woken_by(grant.src1_tag, buses, live);
    second_bus = woken_by(grant.src2_tag, buses, live);
    third_bus  = woken_by(grant.src3_tag, buses, live);
    return (first_bus >= 0) && (second_bus >= 0) && (third_bus >= 0) &&
        (first_bus != second_bus) && (first_bus != third_bus) && (second_bus != third_bus);
  endfunction

  // Three sources woken in one cycle. The bus is a register, so an entry in
  // the partition compares the buses of its grant cycle, while an entry that
  // the second dispatch stage wrote in the cycle before was closed there by
  // the buses of that cycle.
  logic fp_three_buses;
  logic fp_three_buses_ds2;
  logic fp_grant_written_q;

  always_comb begin
    fp_grant_written_q = 1'b0;
    for (int i = 0; i < Width; i++) begin
      fp_grant_written_q = fp_grant_written_q || (ds2_fp_q[i] &&
          (ds2_fp_rob_q[i] == fp_grant.rob_idx) && (ds2_fp_thread_q[i] == fp_grant.thread));
    end
    fp_three_buses = fp_grant.valid && !fp_grant.fix && three_buses(fp_grant, bus, bus_live);
    fp_three_buses_ds2 = fp_grant.valid && !fp_grant.fix && fp_grant_written_q &&
        three_buses(fp_grant, bus_q, bus_live_q);
  end

  // An FMA selected in the cycle its addend or a multiplicand is on the FP
  // port's bus, and an FP op selected on a load's speculative broadcast
  logic fp_chain_addend;
  logic fp_chain_multiplicand;
  logic fp_load_hit_use;

  always_comb begin
    logic fma;
    fma = fp_grant.valid && !fp_grant.fix && (fp_grant.src3_tag != '0);
    fp_chain_addend = fma && (woken_by(fp_grant.src3_tag, bus, bus_live) == BUS_FPU);
    fp_chain_multiplicand = fma && ((woken_by(fp_grant.src1_tag, bus, bus_live) == BUS_FPU) ||
        (woken_by(fp_grant.src2_tag, bus, bus_live) == BUS_FPU));
    fp_load_hit_use = 1'b0;
    for (int g = 0; g < 2; g++) begin
      if (fp_grant.valid && !fp_grant.fix && bus_live[BUS_LD0+g] &&
          (bus[BUS_LD0+g].shadow[LoadSlotMsb:0] != '0) && (bus[BUS_LD0+g].tag != '0) &&
          ((bus[BUS_LD0+g].tag == fp_grant.src1_tag) || (bus[BUS_LD0+g].tag == fp_grant.src2_tag) ||
           (bus[BUS_LD0+g].tag == fp_grant.src3_tag))) begin
        fp_load_hit_use = 1'b1;
      end
    end
  end

  // An FP op selected in the cycle after the fill notice of one of its
  // sources was taken, which is the first cycle the fill allows
  logic  [1:0] fp_fill_taken_q;
  preg_t [1:0] fp_fill_tag_q;
  logic        fp_woken_by_fill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_fill_taken_q <= '0;
      fp_fill_tag_q   <= '0;
    end else begin
      for (int g = 0; g < 2; g++) begin
        fp_fill_taken_q[g] <= lsu_cls_fill_notice[g].valid && cls_lsu_fill_ready[g] && !flush;
        fp_fill_tag_q[g]   <= lsu_cls_fill_notice[g].dest_tag;
      end
    end
  end

  always_comb begin
    fp_woken_by_fill = 1'b0;
    for (int g = 0; g < 2; g++) begin
      if (fp_grant.valid && !fp_grant.fix && fp_fill_taken_q[g] && (fp_fill_tag_q[g] != '0) &&
          ((fp_fill_tag_q[g] == fp_grant.src1_tag) || (fp_fill_tag_q[g] == fp_grant.src2_tag) ||
           (fp_fill_tag_q[g] == fp_grant.src3_tag))) begin
        fp_woken_by_fill = 1'b1;
      end
    end
  end

  // A grant that a cancel reverts within the three cycles of its shadow
  localparam int FpShadowCycles = 3;
  logic    [FpShadowCycles-1:0] fp_spec_q;
  logic    [FpShadowCycles-1:0] fp_spec_addend_q;
  shadow_t [FpShadowCycles-1:0] fp_spec_shadow_q;
  logic                         fp_grant_cancelled;
  logic                         fp_addend_miss_reverted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_spec_q        <= '0;
      fp_spec_addend_q <= '0;
      fp_spec_shadow_q <= '0;
    end else begin
      fp_spec_q[0]        <= fp_grant.valid && (fp_grant.shadow[NUM_LD_TRACK-1:0] != '0) &&
          !shadow_hit(fp_grant.shadow, cancel) && !flush;
      fp_spec_addend_q[0] <= (fp_grant.src3_tag != '0) && (fp_grant.src_spec == 3'b100);
      fp_spec_shadow_q[0] <= fp_grant.shadow;
      for (int k = 1; k < FpShadowCycles; k++) begin
        fp_spec_q[k] <= fp_spec_q[k-1] && !shadow_hit(fp_spec_shadow_q[k-1], cancel) && !flush;
        fp_spec_addend_q[k] <= fp_spec_addend_q[k-1];
        fp_spec_shadow_q[k] <= fp_spec_shadow_q[k-1];
      end
    end
  end

  // The addend-only case counts a miss of the addend's load while both
  // multiplicands were ready without a shadow.
  always_comb begin
    fp_grant_cancelled = 1'b0;
    fp_addend_miss_reverted = 1'b0;
    for (int k = 0; k < FpShadowCycles; k++) begin
      fp_grant_cancelled = fp_grant_cancelled ||
          (fp_spec_q[k] && shadow_hit(fp_spec_shadow_q[k], cancel & shadow_t'((1 << NUM_LD_TRACK) - 1)));
      fp_addend_miss_reverted = fp_addend_miss_reverted ||
          (fp_spec_q[k] && fp_spec_addend_q[k] && shadow_hit(fp_spec_shadow_q[k], miss_cancel));
    end
  end

  // A corrected FP op that completes without a machine check, and one that
  // corrects all three of its sources
  logic     fp_fix_pending_q;
  logic     fp_fix_three_q;
  logic     fp_fix_fma_q;
  rob_idx_t fp_fix_rob_q;
  thread_t  fp_fix_thread_q;
  logic     fp_fix_done;

  assign fp_fix_done = fp_fix_pending_q && cls_rob_cmp[CMP_FPU].valid &&
      (cls_rob_cmp[CMP_FPU].rob_idx == fp_fix_rob_q) &&
      (cls_rob_cmp[CMP_FPU].thread == fp_fix_thread_q) && !cls_rob_cmp[CMP_FPU].mcheck;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_fix_pending_q <= 1'b0;
      fp_fix_three_q   <= 1'b0;
      fp_fix_fma_q     <= 1'b0;
      fp_fix_rob_q     <= '0;
      fp_fix_thread_q  <= '0;
    end else if (flush) begin
      fp_fix_pending_q <= 1'b0;
    end else if (fp_grant.valid && fp_grant.fix) begin
      fp_fix_pending_q <= 1'b1;
      fp_fix_three_q   <= fp_grant.src_fix == '1;
      fp_fix_fma_q     <= fp_grant.src3_tag != '0;
      fp_fix_rob_q     <= fp_grant.rob_idx;
      fp_fix_thread_q  <= fp_grant.thread;
    end else if (fp_fix_done) begin
      fp_fix_pending_q <= 1'b0;
    end
  end

  // Errors found by the FP port, by file, kind and source
  logic               fp_single_int;
  logic               fp_single_fp;
  logic [MAX_SRC-1:0] fp_single_source;

  always_comb begin
    fp_single_int    = 1'b0;
    fp_single_fp     = 1'b0;
    fp_single_source = '0;
    for (int s = 0; s < MAX_SRC; s++) begin
      if (port_error[PART_FP].valid && port_error[PART_FP].single_valid[s]) begin
        if (tag_is_fp(port_error[PART_FP].single_tag[s])) begin
          fp_single_fp = 1'b1;
          fp_single_source[s] = 1'b1;
        end else begin
          fp_single_int = 1'b1;
        end
      end
    end
  end

  // Scrub write of a corrected word into the FP file
  logic fp_scrub_fp_file;

  assign fp_scrub_fp_file = u_fpu.fprf_fpu_scrub_notice[0].valid &&
      tag_is_fp(u_fpu.fprf_fpu_scrub_notice[0].tag);

  // The divider claims past the slots that pipelined ops have reserved
  logic fp_divide_past_reserved;

  assign fp_divide_past_reserved = u_fpu.fpu_wbs_div_claim.valid &&
      (int'(u_fpu.fpu_wbs_div_claim.offset) > FP_FIX_SLOT_OFS) &&
      u_wbsched.wbs_fpu_slot_busy[FP_SLOT_OFS-3] && u_wbsched.wbs_fpu_slot_busy[FP_SLOT_OFS-2] &&
      u_wbsched.wbs_fpu_slot_busy[FP_SLOT_OFS-1];

  // A one-thread flush with that thread's FP ops granted in each of the
  // cycles from R1 to select, and one with the FP divider busy
  logic    [FP_SLOT_OFS:0] fp_grant_hist_q;
  thread_t [FP_SLOT_OFS:0] fp_grant_thread_q;
  logic                    fp_flush_full_port;
  logic                    fp_flush_divider;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_grant_hist_q   <= '0;
      fp_grant_thread_q <= '0;
    end else begin
      fp_grant_hist_q   <= {fp_grant_hist_q[FP_SLOT_OFS-1:0], fp_grant.valid};
      fp_grant_thread_q <= {fp_grant_thread_q[FP_SLOT_OFS-1:0], fp_grant.thread};
    end
  end

  always_comb begin
    fp_flush_full_port = TwoThreads && one_flush;
    for (int k = 0; k <= FP_SLOT_OFS; k++) begin
      fp_flush_full_port = fp_flush_full_port && fp_grant_hist_q[k] &&
          flush_only(rob_cls_flush, fp_grant_thread_q[k]);
    end
  end

  assign fp_flush_divider = one_flush && u_fpu.exe_fpu_div_busy;

  // Every stage of the port from select to R1 holds an FP op
  logic fp_port_full;

  assign fp_port_full = fp_grant.valid && (&fp_grant_hist_q[FP_SLOT_OFS-1:0]);

  // A corrected pipelined op selected in the cycle after a pipelined op, and
  // a short op selected in the cycle after an FMA of the other thread
  logic [NUM_THREADS-1:0][(1<<ROB_IDX_W)-1:0] fp_short_q;
  logic    fp_pipe_grant_q;
  logic    fp_fma_grant_q;
  logic    fp_corrected_after_pipe;
  logic    fp_short_after_other_fma;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_short_q      <= '0;
      fp_pipe_grant_q <= 1'b0;
      fp_fma_grant_q  <= 1'b0;
    end else begin
      for (int i = 0; i < Width; i++) begin
        if (ds2_write[i] && uop_is_fp(ds2_group[i].uop)) begin
          fp_short_q[thread_of(ds2_group[i].thread)][ds2_group[i].rob_idx] <=
              ds2_group[i].uop inside {[UOP_FSGNJ : UOP_FMV_F_X]};
        end
      end
      fp_pipe_grant_q <= fp_grant.valid && fp_grant.kind.is_mul && !fp_grant.fix;
      fp_fma_grant_q  <= fp_grant.valid && !fp_grant.fix && (fp_grant.src3_tag != '0);
    end
  end

  assign fp_corrected_after_pipe = fp_grant.valid && fp_grant.fix && fp_grant.kind.is_mul &&
      fp_pipe_grant_q;
  assign fp_short_after_other_fma = TwoThreads && fp_grant.valid && !fp_grant.fix &&
      fp_short_q[thread_of(fp_grant.thread)][fp_grant.rob_idx] && fp_fma_grant_q &&
      (fp_grant.thread != fp_grant_thread_q[0]);

  c_dispatch_meets_broadcast :
  cover property (@(posedge clk) disable iff (!rst_n) dispatch_meets_broadcast);

  c_miss_with_selected_grandchild :
  cover property (@(posedge clk) disable iff (!rst_n) |part_grandchild_cancel);

  c_mispredict_meets_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) |part_kill_meets_cancel);

  c_divide_into_reserved_slot :
  cover property (@(posedge clk) disable iff (!rst_n) divide_slot_taken);

  c_single_error_on_replayed_load :
  cover property (@(posedge clk) disable iff (!rst_n) single_error_on_replayed);

  c_corrected_alu :
  cover property (@(posedge clk) disable iff (!rst_n) plain_alu_fix_done);

  c_corrected_branch :
  cover property (@(posedge clk) disable iff (!rst_n) branch_alu_fix_done);

  c_corrected_multiply :
  cover property (@(posedge clk) disable iff (!rst_n) fix_done[FixMul]);

  c_corrected_divide :
  cover property (@(posedge clk) disable iff (!rst_n) fix_done[FixDiv]);

  c_corrected_load_agu0 :
  cover property (@(posedge clk) disable iff (!rst_n) fix_done[FixLoad]);

  c_corrected_load_agu1 :
  cover property (@(posedge clk) disable iff (!rst_n) fix_done[FixLoad+1]);

  c_corrected_store_address_agu0 :
  cover property (@(posedge clk) disable iff (!rst_n) fix_done[FixStore]);

  c_corrected_store_address_agu1 :
  cover property (@(posedge clk) disable iff (!rst_n) fix_done[FixStore+1]);

  c_corrected_store_data :
  cover property (@(posedge clk) disable iff (!rst_n) fix_done[FixStd]);

  c_single_error_every_read_port :
  cover property (@(posedge clk) disable iff (!rst_n) every_port_single);

  c_killed_grant_alu :
  cover property (@(posedge clk) disable iff (!rst_n) killed_alu);

  c_killed_grant_branch :
  cover property (@(posedge clk) disable iff (!rst_n) killed_branch);

  c_killed_grant_multiply :
  cover property (@(posedge clk) disable iff (!rst_n)
      grant_killed[PART_MDU] && prt_port_sel[PART_MDU].kind.is_mul);

  c_killed_grant_divide :
  cover property (@(posedge clk) disable iff (!rst_n)
      grant_killed[PART_MDU] && prt_port_sel[PART_MDU].kind.is_div);

  c_killed_grant_load :
  cover property (@(posedge clk) disable iff (!rst_n) killed_load);

  c_killed_grant_store_address :
  cover property (@(posedge clk) disable iff (!rst_n) killed_store);

  c_killed_grant_store_data :
  cover property (@(posedge clk) disable iff (!rst_n) grant_killed[PART_STD]);

  c_killed_grant_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) killed_fix);

  c_smt_grant_switch_alu :
  cover property (@(posedge clk) disable iff (!rst_n) kind_grant_switch[KindAlu]);

  c_smt_grant_switch_mdu :
  cover property (@(posedge clk) disable iff (!rst_n) kind_grant_switch[KindMdu]);

  c_smt_grant_switch_agu :
  cover property (@(posedge clk) disable iff (!rst_n) kind_grant_switch[KindAgu]);

  c_smt_grant_switch_std :
  cover property (@(posedge clk) disable iff (!rst_n) kind_grant_switch[KindStd]);

  c_smt_held_by_reserve :
  cover property (@(posedge clk) disable iff (!rst_n) held_by_reserve);

  c_smt_group_parked :
  cover property (@(posedge clk) disable iff (!rst_n) group_parked);

  c_smt_held_by_claim :
  cover property (@(posedge clk) disable iff (!rst_n) held_by_claim);

  c_smt_flush_alu_sc :
  cover property (@(posedge clk) disable iff (!rst_n) position_hit[KindAlu][StageSc]);

  c_smt_flush_alu_rr :
  cover property (@(posedge clk) disable iff (!rst_n) position_hit[KindAlu][StageRr]);

  c_smt_flush_alu_ex :
  cover property (@(posedge clk) disable iff (!rst_n) position_hit[KindAlu][StageEx]);

  c_smt_flush_alu_r1 :
  cover property (@(posedge clk) disable iff (!rst_n) position_hit[KindAlu][StageR1]);

  c_smt_flush_mdu_sc :
  cover property (@(posedge clk) disable iff (!rst_n) position_hit[KindMdu][StageSc]);

  c_smt_flush_mdu_rr :
  cover property (@(posedge clk) disable iff (!rst_n) position_hit[KindMdu][StageRr]);

  c_smt_flush_mdu_ex :
  cover property (@(posedge clk) disable iff (!rst_n) position_hit[KindMdu][StageEx]);

  c_smt_flush_mdu_r1 :
  cover property (@(posedge clk) disable iff (!rst_n) position_hit[KindMdu][StageR1]);

  c_smt_flush_agu_sc :
  cover property (@(posedge clk) disable iff (!rst_n) position_hit[KindAgu][StageSc]);

  c_smt_flush_agu_rr :
  cover property (@(posedge clk) disable iff (!rst_n) position_hit[KindAgu][StageRr]);

  c_smt_flush_agu_ex :
  cover property (@(posedge clk) disable iff (!rst_n) position_hit[KindAgu][StageEx]);

  c_smt_flush_agu_r1 :
  cover property (@(posedge clk) disable iff (!rst_n) position_hit[KindAgu][StageR1]);

  c_smt_flush_std_sc :
  cover property (@(posedge clk) disable iff (!rst_n) position_hit[KindStd][StageSc]);

  c_smt_flush_std_rr :
  cover property (@(posedge clk) disable iff (!rst_n) position_hit[KindStd][StageRr]);

  c_smt_flush_std_ex :
  cover property (@(posedge clk) disable iff (!rst_n) position_hit[KindStd][StageEx]);

  c_smt_flush_std_r1 :
  cover property (@(posedge clk) disable iff (!rst_n) position_hit[KindStd][StageR1]);

  c_smt_flush_divider :
  cover property (@(posedge clk) disable iff (!rst_n) divider_hit);

  c_smt_flush_rc :
  cover property (@(posedge clk) disable iff (!rst_n)
      position_hit[KindAlu][StageRc] || position_hit[KindMdu][StageRc] ||
      position_hit[KindAgu][StageRc] || position_hit[KindStd][StageRc]);

  c_smt_flush_beside_kill :
  cover property (@(posedge clk) disable iff (!rst_n) event_beside_flush[EventKill]);

  c_smt_flush_beside_clear :
  cover property (@(posedge clk) disable iff (!rst_n) event_beside_flush[EventClear]);

  c_smt_flush_beside_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) event_beside_flush[EventCancel]);

  c_smt_flush_beside_confirm :
  cover property (@(posedge clk) disable iff (!rst_n) event_beside_flush[EventConfirm]);

  c_smt_flush_beside_fill :
  cover property (@(posedge clk) disable iff (!rst_n) event_beside_flush[EventFill]);

  c_smt_flush_beside_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) event_beside_flush[EventCorrected]);

  c_smt_flush_beside_divide :
  cover property (@(posedge clk) disable iff (!rst_n) event_beside_flush[EventDivide]);

  c_smt_flush_beside_error :
  cover property (@(posedge clk) disable iff (!rst_n) event_beside_flush[EventError]);

  c_removed_check_epoch_ex :
  cover property (@(posedge clk) disable iff (!rst_n) removed_epoch_ex);

  c_removed_check_epoch_rr :
  cover property (@(posedge clk) disable iff (!rst_n) removed_epoch_rr);

  c_removed_check_epoch_two_regs :
  cover property (@(posedge clk) disable iff (!rst_n) removed_epoch_two);

  c_removed_check_epoch_three_regs :
  cover property (@(posedge clk) disable iff (!rst_n) removed_epoch_three);

  c_removed_check_miss_ex :
  cover property (@(posedge clk) disable iff (!rst_n) removed_miss_ex);

  c_removed_check_miss_rr :
  cover property (@(posedge clk) disable iff (!rst_n) removed_miss_rr);

  c_removed_check_fill_in_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) removed_miss_fill_now);

  c_removed_dependent_of_erring_op :
  cover property (@(posedge clk) disable iff (!rst_n) removed_dependent);

  c_reselected_after_miss_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) reselected_after_miss);

  c_reader_after_epoch_revert :
  cover property (@(posedge clk) disable iff (!rst_n) reader_after_revert);

  c_corrected_cancelled_in_rr :
  cover property (@(posedge clk) disable iff (!rst_n) corrected_miss_rr);

  c_corrected_cancelled_in_rc :
  cover property (@(posedge clk) disable iff (!rst_n) corrected_miss_rc);

  c_corrected_launch_in_miss :
  cover property (@(posedge clk) disable iff (!rst_n) corrected_launch_miss);

  c_corrected_launch_slot_reused :
  cover property (@(posedge clk) disable iff (!rst_n) launch_slot_reused);

  c_corrected_other_source_r1 :
  cover property (@(posedge clk) disable iff (!rst_n) corrected_from_r1);

  c_corrected_other_source_r2 :
  cover property (@(posedge clk) disable iff (!rst_n) corrected_from_r2);

  c_smt_grant_switch_fp :
  cover property (@(posedge clk) disable iff (!rst_n) kind_grant_switch[KindFp]);

  c_fp_three_buses_one_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) fp_three_buses);

  c_fp_three_buses_in_ds2 :
  cover property (@(posedge clk) disable iff (!rst_n) fp_three_buses_ds2);

  c_fp_grant_cancelled_by_miss :
  cover property (@(posedge clk) disable iff (!rst_n) fp_grant_cancelled);

  c_fp_corrected_op :
  cover property (@(posedge clk) disable iff (!rst_n) fp_fix_done);

  c_fp_corrected_three_sources :
  cover property (@(posedge clk) disable iff (!rst_n) fp_fix_done && fp_fix_three_q);

  c_fp_single_error_fp_file :
  cover property (@(posedge clk) disable iff (!rst_n) fp_single_fp);

  c_fp_single_error_int_source :
  cover property (@(posedge clk) disable iff (!rst_n) fp_single_int);

  c_fp_double_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      port_error[PART_FP].valid && (port_error[PART_FP].kind == ERR_ECC_DOUBLE));

  c_fp_parity_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      port_error[PART_FP].valid && (port_error[PART_FP].kind == ERR_PARITY));

  c_fp_killed_grant :
  cover property (@(posedge clk) disable iff (!rst_n) grant_killed[PART_FP]);

  c_fp_divide_past_reserved_slot :
  cover property (@(posedge clk) disable iff (!rst_n) fp_divide_past_reserved);

  c_fp_flush_full_port :
  cover property (@(posedge clk) disable iff (!rst_n) fp_flush_full_port);

  c_fp_flush_divider :
  cover property (@(posedge clk) disable iff (!rst_n) fp_flush_divider);

  c_fp_chain_addend :
  cover property (@(posedge clk) disable iff (!rst_n) fp_chain_addend);

  c_fp_chain_multiplicand :
  cover property (@(posedge clk) disable iff (!rst_n) fp_chain_multiplicand);

  c_fp_port_full :
  cover property (@(posedge clk) disable iff (!rst_n) fp_port_full);

  c_fp_load_hit_use :
  cover property (@(posedge clk) disable iff (!rst_n) fp_load_hit_use);

  c_fp_woken_by_fill :
  cover property (@(posedge clk) disable iff (!rst_n) fp_woken_by_fill);

  c_fp_addend_miss_reverted :
  cover property (@(posedge clk) disable iff (!rst_n) fp_addend_miss_reverted);

  c_fp_single_error_source1 :
  cover property (@(posedge clk) disable iff (!rst_n) fp_single_source[0]);

  c_fp_single_error_source2 :
  cover property (@(posedge clk) disable iff (!rst_n) fp_single_source[1]);

  c_fp_single_error_source3 :
  cover property (@(posedge clk) disable iff (!rst_n) fp_single_source[2]);

  c_fp_corrected_fma :
  cover property (@(posedge clk) disable iff (!rst_n) fp_fix_done && fp_fix_fma_q);

  c_fp_scrub_fp_file :
  cover property (@(posedge clk) disable iff (!rst_n) fp_scrub_fp_file);

  c_fp_corrected_after_pipelined :
  cover property (@(posedge clk) disable iff (!rst_n) fp_corrected_after_pipe);

  c_fp_short_after_other_fma :
  cover property (@(posedge clk) disable iff (!rst_n) fp_short_after_other_fma);

endmodule

bind rn_cluster rn_cover_points u_cover_points (.*);
