// Unit testbench of the two address-generation ports and the load tracker.
module rn_agu_tb;
  import rn_pkg::*;

  localparam int MaxOps = 32768;
  localparam int Watchdog = 20000;
  localparam int DrainStart = 8200;
  localparam int EndCycle = 8500;
  localparam int ResetCycle = 4700;

  // Test phases
  localparam int PhaseBasicEnd = 400;
  localparam int PhaseStreamEnd = 700;
  localparam int PhaseStarve0End = 950;
  localparam int PhaseStarve1End = 1200;

  typedef enum int {
    OP_FREE,
    OP_WAIT,  // in the partition, not issued
    OP_PIPE,  // issued, in the port
    OP_LSU,   // missed, the LSU owns it
    OP_DONE,
    OP_DEAD
  } op_state_e;

  typedef enum int {
    LSU_NONE,
    LSU_OWNED,    // miss answered, fill notice to come
    LSU_FILLING,  // notice taken
    LSU_FILLED,
    LSU_DROPPED
  } lsu_state_e;

  typedef struct {
    op_state_e   state;
    int          port;
    bit          is_load;
    uop_e        uop;
    preg_t       base_tag;
    preg_t       dest_tag;
    rob_idx_t    rob_idx;
    ent_idx_t    idx;
    xdata_t      base;
    logic [31:0] imm;
    bit          use_rf;
    err_kind_e   err;
    ld_outcome_e outcome;
    xdata_t      data;
    br_mask_t    mask;
    shadow_t     shadow;
    bit          want_shadow;
    int          ready_cycle;
    int          sel_cycle;
    bit          live;
    bit          sent;
    bit          has_slot;
    int          slot;
    ecc_t        syndrome;
    int          notice_cycle;
    int          take_cycle;
    int          miss_cycle;
    lsu_state_e  lsu_state;
    int          create_cycle;
  } op_t;

  typedef struct {
    lsu_req_t     req;
    logic         slot_req;
    ld_resolve_t  resolve;
    tag_valid_t   wb_ex;
    wb_t          wb_r1;
    cmp_t         ld_cmp;
    cmp_t         sta_cmp;
    ent_release_t rel0;
    ent_release_t rel1;
    ent_revert_t  rev0;
    ent_revert_t  rev1;
    err_event_t   err;
    rd_req_t      rd_req;
    ent_idx_t     pld_idx;
    logic         fill_ready;
  } expect_t;

  logic                                clk;
  logic                                rst_n;
  int                                  cycle;

  // DUT SIGNALS
  logic                                rob_all_flush;
  br_mask_t                            rcv_all_kill_mask;
  br_mask_t                            rcv_all_clear_mask;
  shadow_t                             rpl_all_cancel;
  shadow_t                             rpl_all_confirm;
  epoch_t                              rpl_prt_epoch;
  sel_t           [          1:0]      prt_sel;
  ent_idx_t       [          1:0]      agu_pld_rd_idx;
  payload_t       [          1:0]      pld_rd_data;
  logic           [          1:0]      pld_rd_perr;
  rd_req_t        [          1:0]      agu_prf_rd_req;
  xdata_t         [          1:0]      byp_operand;
  logic           [          1:0]      byp_use_rf;
  ecc_flag_t      [          1:0]      prf_ecc;
  ecc_t           [          1:0]      prf_syndrome;
  logic                                prf_init_done;
  lsu_req_t       [          1:0]      agu_lsu_req;
  lsu_rsp_t       [          1:0]      lsu_rsp;
  fill_notice_t   [          1:0]      fill_notice;
  logic           [          1:0]      agu_fill_ready;
  fill_data_t     [          1:0]      fill_data;
  logic           [          1:0]      wbs_fill_open;
  logic           [          1:0]      rpl_agu_load_open;
  logic           [          1:0]      agu_rpl_slot_req;
  ld_slot_grant_t [          1:0]      rpl_agu_slot_grant;
  ld_resolve_t    [          1:0]      agu_rpl_resolve;
  bus_t           [          1:0]      agu_bus;
  tag_valid_t     [          1:0]      agu_wb_ex;
  wb_t            [          1:0]      agu_wb_r1;
  wb_t            [          1:0]      agu_wb_r2;
  cmp_t           [          1:0]      agu_ld_cmp;
  cmp_t           [          1:0]      agu_sta_cmp;
  port_open_t     [          1:0]      agu_open;
  ent_release_t   [          1:0][1:0] agu_release;
  ent_revert_t    [          1:0][1:0] agu_revert;
  err_event_t     [NUM_PARTS-1:0]      port_err;
  err_event_t     [NUM_PARTS-1:0]      tb_port_err;
  scrub_req_t                          scrub_req;
  logic                                scrub_ready;

  // PAYLOAD TABLES
  payload_t                            pld_table          [2][MAX_ENTRIES];
  logic                                perr_table         [2][MAX_ENTRIES];

  for (genvar g = 0; g < 2; g++) begin : g_port
    assign pld_rd_data[g] = pld_table[g][agu_pld_rd_idx[g]];
    assign pld_rd_perr[g] = perr_table[g][agu_pld_rd_idx[g]];

    rn_agu #(
        .AGU_ID(g)
    ) u_agu (
        .clk                (clk),
        .rst_n              (rst_n),
        .rob_all_flush      (rob_all_flush),
        .rcv_all_kill_mask  (rcv_all_kill_mask),
        .rcv_all_clear_mask (rcv_all_clear_mask),
        .rpl_all_cancel     (rpl_all_cancel),
        .rpl_all_confirm    (rpl_all_confirm),
        .prt_agu_sel        (prt_sel[g]),
        .agu_pld_rd_idx     (agu_pld_rd_idx[g]),
        .pld_agu_rd_data    (pld_rd_data[g]),
        .pld_agu_rd_perr    (pld_rd_perr[g]),
        .agu_prf_rd_req     (agu_prf_rd_req[g]),
        .byp_agu_operand    (byp_operand[g]),
        .byp_agu_use_rf     (byp_use_rf[g]),
        .prf_agu_ecc        (prf_ecc[g]),
        .prf_agu_syndrome   (prf_syndrome[g]),
        .prf_agu_init_done  (prf_init_done),
        .agu_lsu_req        (agu_lsu_req[g]),
        .lsu_agu_rsp        (lsu_rsp[g]),
        .lsu_agu_fill_notice(fill_notice[g]),
        .agu_lsu_fill_ready (agu_fill_ready[g]),
        .lsu_agu_fill_data  (fill_data[g]),
        .wbs_agu_fill_open  (wbs_fill_open[g]),
        .rpl_agu_load_open  (rpl_agu_load_open[g]),
        .agu_rpl_slot_req   (agu_rpl_slot_req[g]),
        .rpl_agu_slot_grant (rpl_agu_slot_grant[g]),
        .agu_rpl_resolve    (agu_rpl_resolve[g]),
        .agu_all_bus        (agu_bus[g]),
        .agu_all_wb_ex      (agu_wb_ex[g]),
        .agu_all_wb_r1      (agu_wb_r1[g]),
        .agu_all_wb_r2      (agu_wb_r2[g]),
        .agu_rob_ld_cmp     (agu_ld_cmp[g]),
        .agu_rob_sta_cmp    (agu_sta_cmp[g]),
        .agu_prt_open       (agu_open[g]),
        .agu_prt_release    (agu_release[g]),
        .agu_prt_revert     (agu_revert[g]),
        .agu_all_err        (port_err[PART_AGU0+g])
    );
  end

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_err
    if (p != PART_AGU0 && p != PART_AGU1) begin : g_tb
      assign port_err[p] = tb_port_err[p];
    end
  end

  rn_replay u_replay (
      .clk                (clk),
      .rst_n              (rst_n),
      .rob_all_flush      (rob_all_flush),
      .prt_rpl_agu_sel    (prt_sel),
      .agu_rpl_slot_req   (agu_rpl_slot_req),
      .rpl_agu_slot_grant (rpl_agu_slot_grant),
      .agu_rpl_resolve    (agu_rpl_resolve),
      .rpl_agu_load_open  (rpl_agu_load_open),
      .port_rpl_err       (port_err),
      .rpl_prf_scrub_req  (scrub_req),
      .prf_rpl_scrub_ready(scrub_ready),
      .prf_rpl_scrub_done ('0),
      .rpl_prt_epoch      (rpl_prt_epoch),
      .rpl_all_cancel     (rpl_all_cancel),
      .rpl_all_confirm    (rpl_all_confirm)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // MODEL STATE
  op_t ops[MaxOps];
  int num_ops;
  int active[$];
  int waitq[2][$];
  int lsu_owned[2][$];
  int fills[$];
  int rob_to_op[256];
  bit entry_busy[2][MAX_ENTRIES];
  bit tag_live[BR_MASK_W];

  int slot_hold_until[NUM_LD_TRACK];
  shadow_t m_slot_cancel_next;
  shadow_t m_slot_confirm_next;
  shadow_t m_cancel;
  shadow_t m_confirm;
  int loads_sel[4];  // loads selected at cycle-1, -2, -3 and now
  bit m_swap;
  epoch_t epoch_hist[$];
  int cycles_since_reset;

  int rsp_op[2][4];  // LSU outcomes due, by cycle modulo four
  int fill_data_op[2][4];
  bit sel_load_hist[2][4];
  bus_t exp_bus[2];
  wb_t exp_r2[2];

  int scrub_set[int];
  int errors;
  int seed;
  int max_starve_wait[2];
  int hits[string];
  bit alu_single_now;
  int requeue_step;
  int requeue_sends;
  int found_now[int];
  localparam preg_t RequeueTag = preg_t'(NUM_PREGS - 5);
  bit       in_reset;

  // STIMULUS OF THE CYCLE
  logic     flush_now;
  br_mask_t kill_now;
  br_mask_t clear_now;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, text);
    end
  endfunction

  function automatic void hit_cover(string name);
    if (hits.exists(name)) begin
      hits[name]++;
    end else begin
      hits[name] = 1;
    end
  endfunction

  function automatic mem_size_e expected_size(uop_e uop);
    case (uop)
      UOP_LB, UOP_LBU, UOP_SB: return MEM_BYTE;
      UOP_LH, UOP_LHU, UOP_SH: return MEM_HALF;
      UOP_LW, UOP_LWU, UOP_SW: return MEM_WORD;
      default: return MEM_DOUBLE;
    endcase
  endfunction

  function automatic bit expected_unsigned(uop_e uop);
    return uop == UOP_LBU || uop == UOP_LHU || uop == UOP_LWU;
  endfunction

  function automatic string phase_name();
    if (cycle < PhaseBasicEnd) return "basic";
    if (cycle < PhaseStreamEnd) return "stream";
    if (cycle < PhaseStarve0End) return "starve0";
    if (cycle < PhaseStarve1End) return "starve1";
    if (cycle < DrainStart) return "random";
    return "drain";
  endfunction

  // OP CREATION
  function automatic int free_entry(int port);
    for (int i = 0; i < AGU_ENTRIES; i++) begin
      if (!entry_busy[port][i]) return i;
    end
    return -1;
  endfunction

  function automatic br_mask_t random_mask();
    br_mask_t mask;
    mask = '0;
    for (int b = 0; b < BR_MASK_W; b++) begin
      if (tag_live[b] && $urandom_range(0, 3) == 0) mask[b] = 1'b1;
    end
    return mask;
  endfunction

  function automatic ld_outcome_e random_outcome(int miss_pct, int replay_pct);
    int roll;
    roll = $urandom_range(0, 99);
    if (roll < miss_pct) return LD_MISS;
    if (roll < miss_pct + replay_pct) return LD_REPLAY;
    return LD_HIT;
  endfunction

  function automatic void create_op(int port, bit is_load, bit errors_on, int miss_pct,
                                    int replay_pct, bit use_masks, bit shadows_on);
    int  id;
    int  entry;
    int  roll;
    op_t op;
    entry = free_entry(port);
    if (entry < 0 || num_ops >= MaxOps) return;
    id = num_ops++;
    op = ops[id];
    op.state = OP_WAIT;
    op.port = port;
    op.is_load = is_load;
    if (is_load) begin
      op.uop = uop_e'($urandom_range(UOP_LB, UOP_LWU));
      op.dest_tag = ($urandom_range(0, 9) == 0) ? '0 : preg_t'($urandom_range(1, NUM_PREGS - 1));
    end else begin
      op.uop = uop_e'($urandom_range(UOP_SB, UOP_SD));
      op.dest_tag = '0;
    end
    op.base_tag = preg_t'($urandom_range(0, NUM_PREGS - 1));
    op.rob_idx = rob_idx_t'(id);
    op.idx = ent_idx_t'(entry);
    op.base = {$urandom(), $urandom()};
    op.imm = $urandom();
    op.use_rf = $urandom_range(0, 9) < 7;
    op.err = ERR_NONE;
    if (errors_on) begin
      roll = $urandom_range(0, 99);
      if (roll < 4) op.err = ERR_ECC_SINGLE;
      else if (roll < 6) op.err = ERR_ECC_DOUBLE;
      else if (roll < 8) op.err = ERR_PARITY;
      if (op.err inside {ERR_ECC_SINGLE, ERR_ECC_DOUBLE}) op.use_rf = 1'b1;
    end
    op.outcome = random_outcome(miss_pct, replay_pct);
    op.data = {$urandom(), $urandom()};
    op.mask = use_masks ? random_mask() : '0;
    op.shadow = '0;
    op.want_shadow = shadows_on && ($urandom_range(0, 4) == 0);
    op.ready_cycle = cycle + 1;
    op.create_cycle = cycle;
    op.live = 1'b0;
    op.has_slot = 1'b0;
    op.lsu_state = LSU_NONE;
    ops[id] = op;
    rob_to_op[op.rob_idx] = id;
    entry_busy[port][entry] = 1'b1;
    pld_table[port][entry] = '{
        uop: op.uop,
        use_imm: 1'b1,
        imm: op.imm,
        br_owner: 1'b0,
        br_tag: '0
    };
    perr_table[port][entry] = op.err == ERR_PARITY;
    waitq[port].push_back(id);
  endfunction

  // PER-CYCLE GLOBAL INPUTS
  task automatic drive_globals();
    string phase;
    bit random_phase;
    phase = phase_name();
    random_phase = phase == "random";

    flush_now = 1'b0;
    kill_now = '0;
    clear_now = '0;
    if (random_phase && !in_reset) begin
      if ($urandom_range(0, 79) == 0) flush_now = 1'b1;
      if ($urandom_range(0, 7) == 0) begin
        int b;
        b = $urandom_range(0, BR_MASK_W - 1);
        if (tag_live[b]) begin
          if ($urandom_range(0, 1) == 0) kill_now[b] = 1'b1;
          else clear_now[b] = 1'b1;
        end
      end
    end
    rob_all_flush = flush_now;
    rcv_all_kill_mask = kill_now;
    rcv_all_clear_mask = clear_now;

    // Errors of the other ports
    alu_single_now = 1'b0;
    tb_port_err = '0;
    if (random_phase && !in_reset) begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (p == PART_AGU0 || p == PART_AGU1) continue;
        if ($urandom_range(0, 29) == 0) begin
          tb_port_err[p].valid = 1'b1;
          tb_port_err[p].kind  = ($urandom_range(0, 3) == 0) ? ERR_ECC_DOUBLE : ERR_ECC_SINGLE;
          tb_port_err[p].part  = part_idx_t'(p);
          // A few registers only, so that repeats meet a queued or waiting scrub
          tb_port_err[p].tag   = preg_t'($urandom_range(0, 6));
          // Ports with two sources may name a second register
          if ((p < NUM_ALU || p == PART_MDU) && tb_port_err[p].kind == ERR_ECC_SINGLE &&
              $urandom_range(
                  0, 1
              ) == 0) begin
            tb_port_err[p].second_valid = 1'b1;
            tb_port_err[p].second_tag   = preg_t'($urandom_range(0, 6));
          end
          if (p < NUM_ALU && tb_port_err[p].kind == ERR_ECC_SINGLE) alu_single_now = 1'b1;
        end
      end
    end

    scrub_ready = (phase == "drain") ? 1'b1 : ($urandom_range(0, 2) == 0);

    // Drain: new errors on a register whose scrub waits in the request register, and on the
    // same register in the cycle its scrub is read. Neither queues the register again.
    if (phase == "drain" && !in_reset) begin
      if (cycle >= DrainStart + 10 && cycle <= DrainStart + 12) begin
        tb_port_err[(cycle==DrainStart+11)?PART_STD : PART_MDU] = '{
            valid: 1'b1,
            kind: ERR_ECC_SINGLE,
            part: part_idx_t'((cycle == DrainStart + 11) ? PART_STD : PART_MDU),
            idx: '0,
            tag: RequeueTag,
            syndrome: '0,
            rob_idx: '0,
            second_valid: 1'b0,
            second_tag: '0,
            second_syndrome: '0
        };
        scrub_ready = cycle == DrainStart + 12;
        requeue_step = requeue_step + 1;
        if (cycle == DrainStart + 12) hit_cover("scrub_requeue_directed");
      end
    end
    prf_init_done = cycles_since_reset >= 12;

    for (int p = 0; p < 2; p++) begin
      int id;
      // LSU outcome three cycles after the request
      // Fields of an idle interface carry noise, which the port must ignore
      lsu_rsp[p] = '{
          valid: 1'b0,
          outcome: ld_outcome_e'($urandom_range(0, 2)),
          data: {$urandom(), $urandom()}
      };
      id = rsp_op[p][cycle%4];
      if (id >= 0) begin
        lsu_rsp[p].valid = 1'b1;
        lsu_rsp[p].outcome = ops[id].outcome;
        lsu_rsp[p].data = ops[id].data;
        // The LSU owns a miss from here and may send its notice in the next cycle, A+4.
        if (ops[id].outcome == LD_MISS && ops[id].live && !flush_now) begin
          ops[id].lsu_state = LSU_OWNED;
          ops[id].miss_cycle = cycle + 1;
          ops[id].notice_cycle = cycle + 1 +
              (($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 6));
          lsu_owned[p].push_back(id);
        end
      end

      // Fill data two cycles after the notice
      fill_data[p] = '{valid: 1'b0, data: {$urandom(), $urandom()}};
      id = fill_data_op[p][cycle%4];
      if (id >= 0 && ops[id].lsu_state == LSU_FILLING) begin
        fill_data[p].valid = 1'b1;
        fill_data[p].data  = ops[id].data;
      end

      // Oldest due fill notice
      fill_notice[p] = fill_notice_t'({$urandom(), $urandom()});
      fill_notice[p].valid = 1'b0;
      if (lsu_owned[p].size() > 0) begin
        id = lsu_owned[p][0];
        if (ops[id].notice_cycle <= cycle) begin
          fill_notice[p].valid = 1'b1;
          fill_notice[p].dest_tag = ops[id].dest_tag;
          fill_notice[p].rob_idx = ops[id].rob_idx;
          fill_notice[p].br_mask = ops[id].mask;
        end
      end

      // Write-slot model: the notice waits while a load selected three cycles ago is in A+1
      wbs_fill_open[p] = !sel_load_hist[p][(cycle+1)%4];
    end
  endtask

  // SELECT, AS THE PARTITION DOES
  function automatic shadow_t pick_shadow();
    shadow_t bits;
    bits = '0;
    for (int s = 0; s < NUM_LD_TRACK; s++) begin
      if ((slot_hold_until[s] == cycle + 2 || slot_hold_until[s] == cycle + 1) && $urandom_range(
              0, 1
          ) == 0) begin
        bits[s] = 1'b1;
      end
    end
    if (epoch_hist.size() >= 2 && $urandom_range(0, 1) == 0) begin
      bits[SHADOW_W-1:EPOCH_LSB] |= epoch_hist[epoch_hist.size()-1-$urandom_range(0, 1)];
    end
    return bits;
  endfunction

  task automatic select_ops();
    for (int p = 0; p < 2; p++) begin
      prt_sel[p] = sel_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      prt_sel[p].valid = 1'b0;
      sel_load_hist[p][cycle%4] = 1'b0;
      if (in_reset || flush_now) continue;
      for (int i = 0; i < waitq[p].size(); i++) begin
        int id;
        id = waitq[p][i];
        if (ops[id].ready_cycle > cycle) continue;
        if (br_killed(ops[id].mask, kill_now)) continue;
        if (ops[id].is_load && !agu_open[p].load_open) continue;
        if (!ops[id].is_load && !agu_open[p].any_open) continue;
        ops[id].shadow = ops[id].want_shadow ? pick_shadow() : '0;
        ops[id].want_shadow = 1'b0;
        if (ops[id].shadow != '0) hit_cover("shadowed_select");
        ops[id].state = OP_PIPE;
        ops[id].sel_cycle = cycle;
        ops[id].live = 1'b1;
        ops[id].sent = 1'b0;
        ops[id].has_slot = 1'b0;
        waitq[p].delete(i);
        active.push_back(id);
        prt_sel[p].valid = 1'b1;
        prt_sel[p].idx = ops[id].idx;
        prt_sel[p].src1_tag = ops[id].base_tag;
        prt_sel[p].src2_tag = '0;
        prt_sel[p].dest_tag = ops[id].dest_tag;
        prt_sel[p].rob_idx = ops[id].rob_idx;
        prt_sel[p].part = 1'b0;
        prt_sel[p].br_mask = ops[id].mask;
        prt_sel[p].shadow = ops[id].shadow;
        prt_sel[p].kind = '{is_load: ops[id].is_load, is_mul: 1'b0, is_div: 1'b0, is_pc: 1'b0};
        sel_load_hist[p][cycle%4] = ops[id].is_load;
        if (ops[id].is_load) loads_sel[3]++;
        if (phase_name() == "starve0" && p == 1 && ops[id].create_cycle > PhaseStreamEnd + 8 ||
            phase_name() == "starve1" && p == 0 && ops[id].create_cycle > PhaseStarve0End + 8) begin
          int waited;
          waited = cycle - ops[id].create_cycle;
          if (waited > max_starve_wait[p]) max_starve_wait[p] = waited;
        end
        break;
      end
    end
  endtask

  // OPERANDS IN EX
  task automatic drive_operands();
    for (int p = 0; p < 2; p++) begin
      int id;
      id = -1;
      foreach (active[i]) begin
        if (ops[active[i]].port == p && ops[active[i]].state == OP_PIPE &&
            ops[active[i]].sel_cycle == cycle - 2) begin
          id = active[i];
        end
      end
      prf_syndrome[p] = ecc_t'($urandom());
      if (id >= 0) begin
        byp_operand[p] = ops[id].base;
        byp_use_rf[p] = ops[id].use_rf;
        prf_ecc[p] = '0;
        if (ops[id].err == ERR_ECC_SINGLE) prf_ecc[p].single_bit = 1'b1;
        else if (ops[id].err == ERR_ECC_DOUBLE) prf_ecc[p].double_bit = 1'b1;
        else if (!ops[id].use_rf) prf_ecc[p] = ecc_flag_t'($urandom_range(0, 3));
        ops[id].syndrome = prf_syndrome[p];
      end else begin
        byp_operand[p] = {$urandom(), $urandom()};
        byp_use_rf[p] = $urandom_range(0, 1);
        prf_ecc[p] = ecc_flag_t'($urandom_range(0, 3));
      end
    end
  endtask

  // MODEL CANCEL AND CONFIRM
  task automatic model_vectors();
    epoch_t due;
    m_cancel  = m_slot_cancel_next;
    m_confirm = m_slot_confirm_next;
    if (epoch_hist.size() >= 3) begin
      due = epoch_hist[epoch_hist.size()-3];
      if (alu_single_now) m_cancel[SHADOW_W-1:EPOCH_LSB] = due;
      else m_confirm[SHADOW_W-1:EPOCH_LSB] = due;
    end
  endtask

  // EXPECTED OUTPUTS, CHECK, AND STATE UPDATE
  function automatic void requeue(int id, int delay);
    ops[id].state = OP_WAIT;
    ops[id].live = 1'b0;
    ops[id].ready_cycle = cycle + 1 + delay;
    waitq[ops[id].port].push_back(id);
  endfunction

  // A missed load gave its entry back at the miss.
  function automatic void retire(int id, op_state_e final_state);
    if (ops[id].state != OP_LSU) entry_busy[ops[id].port][ops[id].idx] = 1'b0;
    ops[id].state = final_state;
    ops[id].live  = 1'b0;
  endfunction

  function automatic void check_struct(string name, int port, logic [511:0] got,
                                       logic [511:0] want);
    if (got !== want) begin
      fail($sformatf("port %0d %s: got %h want %h", port, name, got, want));
    end
  endfunction

  task automatic check_and_update();
    expect_t exp               [           2];
    bus_t    bus_next          [           2];
    bit      slot_taken        [NUM_LD_TRACK];
    shadow_t slot_cancel_next;
    shadow_t slot_confirm_next;
    int      still_active      [           $];

    for (int p = 0; p < 2; p++) begin
      exp[p] = '{default: '0};
      exp[p].fill_ready = prf_init_done && wbs_fill_open[p] && !flush_now;
      bus_next[p] = '0;
    end
    slot_cancel_next  = '0;
    slot_confirm_next = '0;

    // Cancel and confirm vectors
    // Epoch bits due in the first three cycles after reset belong to no select and go unchecked.
    begin
      shadow_t compared;
      compared = '1;
      if (epoch_hist.size() < 3) compared[SHADOW_W-1:EPOCH_LSB] = '0;
      if ((rpl_all_cancel & compared) !== m_cancel) begin
        fail($sformatf("cancel %h want %h", rpl_all_cancel, m_cancel));
      end
      if ((rpl_all_confirm & compared) !== m_confirm) begin
        fail($sformatf("confirm %h want %h", rpl_all_confirm, m_confirm));
      end
    end

    // Budget
    begin
      int budget;
      budget = NUM_LD_TRACK - loads_sel[0] - loads_sel[1] - loads_sel[2];
      for (int p = 0; p < 2; p++) begin
        int threshold;
        threshold = ((p == 0) ^ m_swap) ? 1 : 2;
        if (rpl_agu_load_open[p] !== (budget >= threshold)) begin
          fail($sformatf(
               "load_open[%0d] %b, budget %0d threshold %0d",
               p,
               rpl_agu_load_open[p],
               budget,
               threshold
               ));
        end
        if (agu_open[p].load_open !== (rpl_agu_load_open[p] && !(fill_notice[p].valid && !exp[p].fill_ready))) begin
          fail($sformatf("port %0d load_open with notice", p));
        end
      end
      if (budget == 0) hit_cover("budget_empty");
    end

    // Loads and stores in the pipeline, port 0 first for slot order
    for (int p = 0; p < 2; p++) begin
      foreach (active[i]) begin
        int id;
        int age;
        bit killed;
        bit squashed;
        id = active[i];
        if (ops[id].port != p || ops[id].state != OP_PIPE) continue;
        age = cycle - ops[id].sel_cycle;
        killed = br_killed(ops[id].mask, kill_now);
        squashed = shadow_hit(ops[id].shadow, m_cancel);

        if (ops[id].live) begin
          case (age)
            1: begin
              exp[p].rd_req  = '{valid: 1'b1, tag: ops[id].base_tag};
              exp[p].pld_idx = ops[id].idx;
            end
            2: begin
              if (!killed && !squashed && !flush_now) begin
                if (shadow_confirmed(ops[id].shadow, m_confirm) != '0) begin
                  fail($sformatf("op %0d keeps shadow %h past EX", id, ops[id].shadow));
                end
                if (!(ops[id].err inside {ERR_ECC_SINGLE, ERR_ECC_DOUBLE} && ops[id].use_rf) &&
                    ops[id].err != ERR_PARITY) begin
                  exp[p].req = '{
                      valid: 1'b1,
                      is_load: ops[id].is_load,
                      rob_idx: ops[id].rob_idx,
                      dest_tag: ops[id].dest_tag,
                      br_mask: br_cleared(ops[id].mask, clear_now),
                      size: expected_size(ops[id].uop),
                      is_unsigned: expected_unsigned(ops[id].uop),
                      addr: ops[id].base + {{32{ops[id].imm[31]}}, ops[id].imm}
                  };
                  ops[id].sent = 1'b1;
                end
              end
            end
            3: begin
              if (!killed && !flush_now) begin
                bit mcheck;
                mcheck = ops[id].err inside {ERR_ECC_DOUBLE, ERR_PARITY};
                if (ops[id].err != ERR_NONE) begin
                  exp[p].err = '{
                      valid: 1'b1,
                      kind: ops[id].err,
                      part: part_idx_t'(PART_AGU0 + p),
                      idx: ops[id].idx,
                      tag: ops[id].err == ERR_PARITY ? '0 : ops[id].base_tag,
                      syndrome: ops[id].syndrome,
                      rob_idx: ops[id].rob_idx,
                      second_valid: 1'b0,
                      second_tag: '0,
                      second_syndrome: '0
                  };
                end
                if (ops[id].err == ERR_ECC_SINGLE) begin
                  exp[p].rev1 = '{valid: 1'b1, idx: ops[id].idx, hold: 2'b01};
                end else if (!ops[id].is_load) begin
                  exp[p].sta_cmp = '{
                      valid: 1'b1,
                      rob_idx: ops[id].rob_idx,
                      part: 1'b0,
                      mcheck: mcheck,
                      dest_tag: '0,
                      data: mcheck ? '0 : ops[id].base + {{32{ops[id].imm[31]}}, ops[id].imm}
                  };
                  exp[p].rel1 = '{valid: 1'b1, idx: ops[id].idx};
                end else begin
                  int slot;
                  exp[p].slot_req = 1'b1;
                  slot = -1;
                  for (int s = NUM_LD_TRACK - 1; s >= 0; s--) begin
                    if (slot_hold_until[s] < cycle && !slot_taken[s]) slot = s;
                  end
                  if (slot < 0) begin
                    fail($sformatf("port %0d load without a free slot", p));
                  end else begin
                    slot_taken[slot] = 1'b1;
                    ops[id].has_slot = 1'b1;
                    ops[id].slot = slot;
                    if (ops[id].dest_tag != '0) begin
                      bus_next[p] = '{
                          valid: 1'b1,
                          tag: ops[id].dest_tag,
                          shadow: shadow_t'(1) << slot
                      };
                    end
                  end
                end
              end
            end
            5: begin
              if (!killed && !flush_now) begin
                bit mcheck;
                mcheck = ops[id].err inside {ERR_ECC_DOUBLE, ERR_PARITY};
                if ((mcheck || ops[id].outcome == LD_HIT) && ops[id].dest_tag != '0) begin
                  exp[p].wb_ex = '{valid: 1'b1, tag: ops[id].dest_tag};
                end
              end
            end
            6: begin
              if (!killed && !flush_now) begin
                bit mcheck;
                mcheck = ops[id].err inside {ERR_ECC_DOUBLE, ERR_PARITY};
                if (mcheck || ops[id].outcome == LD_HIT) begin
                  exp[p].wb_r1 = '{
                      valid: ops[id].dest_tag != '0,
                      tag: ops[id].dest_tag,
                      data: mcheck ? '0 : ops[id].data
                  };
                  if (ops[id].dest_tag == '0) exp[p].wb_r1 = '0;
                  exp[p].ld_cmp = '{
                      valid: 1'b1,
                      rob_idx: ops[id].rob_idx,
                      part: 1'b0,
                      mcheck: mcheck,
                      dest_tag: ops[id].dest_tag,
                      data: mcheck ? '0 : ops[id].data
                  };
                  exp[p].rel0 = '{valid: 1'b1, idx: ops[id].idx};
                end else if (ops[id].outcome == LD_MISS) begin
                  exp[p].rel0 = '{valid: 1'b1, idx: ops[id].idx};
                end else begin
                  exp[p].rev0 = '{valid: 1'b1, idx: ops[id].idx, hold: 2'b00};
                end
              end
            end
            default: ;
          endcase
        end

        // Slot resolve in A+3, whether or not the load is still alive
        if (age == 5 && ops[id].has_slot) begin
          bit alive_now;
          ld_outcome_e outcome;
          alive_now = ops[id].live && !killed && !flush_now;
          outcome = (alive_now && ops[id].sent) ? ops[id].outcome : LD_HIT;
          exp[p].resolve = '{valid: 1'b1, slot: ld_slot_t'(ops[id].slot), outcome: outcome};
          if (!flush_now) begin
            if (outcome == LD_HIT) slot_confirm_next[ops[id].slot] = 1'b1;
            else slot_cancel_next[ops[id].slot] = 1'b1;
          end
        end
      end
    end

    // Fills
    for (int p = 0; p < 2; p++) begin
      foreach (fills[i]) begin
        int id;
        int age;
        bit killed;
        id = fills[i];
        if (ops[id].port != p) continue;
        age = cycle - ops[id].take_cycle;
        killed = br_killed(ops[id].mask, kill_now);
        if (killed || flush_now) continue;
        if (age == 2 && ops[id].dest_tag != '0) begin
          exp[p].wb_ex = '{valid: 1'b1, tag: ops[id].dest_tag};
        end
        if (age == 3) begin
          if (ops[id].dest_tag != '0) begin
            exp[p].wb_r1 = '{valid: 1'b1, tag: ops[id].dest_tag, data: ops[id].data};
          end
          exp[p].ld_cmp = '{
              valid: 1'b1,
              rob_idx: ops[id].rob_idx,
              part: 1'b0,
              mcheck: 1'b0,
              dest_tag: ops[id].dest_tag,
              data: ops[id].data
          };
        end
      end
    end

    // Fill notices taken now
    for (int p = 0; p < 2; p++) begin
      if (agu_fill_ready[p] !== exp[p].fill_ready) begin
        fail($sformatf("port %0d fill ready %b want %b", p, agu_fill_ready[p], exp[p].fill_ready));
      end
      if (fill_notice[p].valid && !exp[p].fill_ready && prf_init_done && !flush_now) begin
        hit_cover("fill_blocked_by_load");
      end
      if (fill_notice[p].valid && flush_now) hit_cover("fill_notice_in_flush");
      if (fill_notice[p].valid && exp[p].fill_ready) begin
        int id;
        id = lsu_owned[p].pop_front();
        if (br_killed(ops[id].mask, kill_now)) begin
          hit_cover("fill_killed_at_notice");
          ops[id].lsu_state = LSU_DROPPED;
        end else begin
          if (cycle == ops[id].miss_cycle) hit_cover("fill_min_latency");
          ops[id].lsu_state = LSU_FILLING;
          ops[id].take_cycle = cycle;
          fill_data_op[p][(cycle+2)%4] = id;
          fills.push_back(id);
          if (ops[id].dest_tag != '0) begin
            if (bus_next[p].valid) fail($sformatf("port %0d fill and load launch together", p));
            bus_next[p] = '{valid: 1'b1, tag: ops[id].dest_tag, shadow: '0};
          end
        end
      end
    end

    // Compare
    for (int p = 0; p < 2; p++) begin
      check_struct("lsu_req", p, agu_lsu_req[p].valid ? agu_lsu_req[p] : '0, exp[p].req);
      check_struct("slot_req", p, agu_rpl_slot_req[p], exp[p].slot_req);
      check_struct("resolve", p, agu_rpl_resolve[p].valid ? agu_rpl_resolve[p] : '0,
                   exp[p].resolve);
      check_struct("wb_ex", p, agu_wb_ex[p].valid ? agu_wb_ex[p] : '0, exp[p].wb_ex);
      check_struct("wb_r1", p, agu_wb_r1[p].valid ? agu_wb_r1[p] : '0, exp[p].wb_r1);
      check_struct("wb_r2", p, agu_wb_r2[p].valid ? agu_wb_r2[p] : '0, exp_r2[p]);
      check_struct("ld_cmp", p, agu_ld_cmp[p].valid ? agu_ld_cmp[p] : '0, exp[p].ld_cmp);
      check_struct("sta_cmp", p, agu_sta_cmp[p].valid ? agu_sta_cmp[p] : '0, exp[p].sta_cmp);
      check_struct("release0", p, agu_release[p][0].valid ? agu_release[p][0] : '0, exp[p].rel0);
      check_struct("release1", p, agu_release[p][1].valid ? agu_release[p][1] : '0, exp[p].rel1);
      check_struct("revert0", p, agu_revert[p][0].valid ? agu_revert[p][0] : '0, exp[p].rev0);
      check_struct("revert1", p, agu_revert[p][1].valid ? agu_revert[p][1] : '0, exp[p].rev1);
      check_struct("err", p, port_err[PART_AGU0+p].valid ? port_err[PART_AGU0+p] : '0, exp[p].err);
      check_struct("bus", p, agu_bus[p].valid ? agu_bus[p] : '0, exp_bus[p]);
      check_struct("rd_req", p, agu_prf_rd_req[p].valid ? agu_prf_rd_req[p] : '0, exp[p].rd_req);
      if (exp[p].rd_req.valid) check_struct("pld_idx", p, agu_pld_rd_idx[p], exp[p].pld_idx);
      if (agu_open[p].any_open !== 1'b1) fail($sformatf("port %0d any_open low", p));

      if (exp[p].ld_cmp.valid && exp[p].ld_cmp.mcheck) hit_cover("load_mcheck");
      if (exp[p].sta_cmp.valid && exp[p].sta_cmp.mcheck) hit_cover("store_mcheck");
      if (exp[p].sta_cmp.valid && !exp[p].sta_cmp.mcheck) hit_cover("store_complete");
      if (exp[p].rev1.valid) hit_cover("ecc_replay");
      if (exp[p].rev0.valid) hit_cover("forward_replay");
      if (exp[p].rel0.valid && !exp[p].ld_cmp.valid) hit_cover("miss_release");
      if (exp[p].ld_cmp.valid && !exp[p].ld_cmp.mcheck) hit_cover("load_complete");
      if (exp[p].err.valid && exp[p].err.kind == ERR_PARITY) hit_cover("parity_error");
      if (exp[p].err.valid && exp[p].err.kind == ERR_ECC_DOUBLE) hit_cover("double_error");
      exp_bus[p] = bus_next[p];
      exp_r2[p]  = exp[p].wb_r1;
    end

    // LSU: outcome three cycles after each load request
    for (int p = 0; p < 2; p++) begin
      rsp_op[p][cycle%4] = -1;
      fill_data_op[p][cycle%4] = -1;
      if (agu_lsu_req[p].valid && agu_lsu_req[p].is_load) begin
        rsp_op[p][(cycle+3)%4] = rob_to_op[agu_lsu_req[p].rob_idx];
      end
    end

    // Scrub queue
    // A register found in this cycle may be sent in the same cycle. One whose scrub is sent
    // in the cycle it is found again is not queued again.
    found_now.delete();
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (port_err[p].valid && port_err[p].kind == ERR_ECC_SINGLE) begin
        if (port_err[p].tag != '0) found_now[int'(port_err[p].tag)] = 1;
        if (port_err[p].second_valid && port_err[p].second_tag != '0) begin
          found_now[int'(port_err[p].second_tag)] = 1;
          hit_cover("scrub_second_register");
        end
      end
    end
    if (scrub_req.valid && scrub_ready) begin
      if (!scrub_set.exists(int'(scrub_req.tag)) && !found_now.exists(int'(scrub_req.tag))) begin
        fail($sformatf("scrub of register %0d that was not queued", scrub_req.tag));
      end else begin
        if (found_now.exists(int'(scrub_req.tag))) begin
          hit_cover(scrub_set.exists(int'(scrub_req.tag)) ? "scrub_requeued" : "scrub_direct");
        end
        hit_cover("scrub_sent");
      end
      if (scrub_req.tag == RequeueTag && cycle >= DrainStart + 10 && cycle <= DrainStart + 20) begin
        requeue_sends++;
      end
    end
    foreach (found_now[tag]) scrub_set[tag] = 1;
    if (scrub_req.valid && scrub_ready) scrub_set.delete(int'(scrub_req.tag));

    // Advance every op to the end of the cycle
    foreach (active[i]) begin
      int id;
      int age;
      bit killed;
      bit squashed;
      id = active[i];
      killed = br_killed(ops[id].mask, kill_now);
      squashed = shadow_hit(ops[id].shadow, m_cancel);

      if (ops[id].state == OP_PIPE) begin
        age = cycle - ops[id].sel_cycle;
        if (ops[id].live) begin
          if (flush_now) begin
            ops[id].live = 1'b0;
            hit_cover($sformatf("%s_flush_age%0d", op_kind(id), age));
          end else if (killed) begin
            ops[id].live = 1'b0;
            hit_cover($sformatf("%s_kill_age%0d", op_kind(id), age));
          end else if (age <= 2 && squashed) begin
            hit_cover($sformatf("cancel_age%0d", age));
            requeue(id, $urandom_range(0, 3));
          end else if (age == 3) begin
            if (ops[id].err == ERR_ECC_SINGLE) begin
              ops[id].err = ERR_NONE;
              requeue(id, 3);
            end else if (!ops[id].is_load) begin
              retire(id, OP_DONE);
            end
          end else if (age == 6) begin
            if (ops[id].err inside {ERR_ECC_DOUBLE, ERR_PARITY} || ops[id].outcome == LD_HIT) begin
              retire(id, OP_DONE);
            end else if (ops[id].outcome == LD_MISS) begin
              entry_busy[ops[id].port][ops[id].idx] = 1'b0;
              ops[id].state = OP_LSU;
              ops[id].live = 1'b0;
              if (ops[id].lsu_state == LSU_NONE) fail($sformatf("op %0d missed unseen", id));
            end else begin
              ops[id].outcome = random_outcome(10, 10);
              requeue(id, $urandom_range(0, 3));
            end
          end
        end
        if (ops[id].state == OP_PIPE) begin
          if (flush_now) ops[id].has_slot = 1'b0;
          if (!ops[id].live && !(ops[id].has_slot && age < 5)) begin
            // Killed or flushed ops leave once their slot is resolved
            ops[id].state = OP_DEAD;
            entry_busy[ops[id].port][ops[id].idx] = 1'b0;
          end
        end
      end

      ops[id].mask   = br_cleared(ops[id].mask, clear_now);
      ops[id].shadow = shadow_confirmed(ops[id].shadow, m_confirm);
      if (ops[id].state == OP_PIPE) still_active.push_back(id);
    end
    active = still_active;

    // Fill records apply kill and flush
    begin
      int keep[$];
      foreach (fills[i]) begin
        int id;
        int age;
        id  = fills[i];
        age = cycle - ops[id].take_cycle;
        if (flush_now) begin
          ops[id].lsu_state = LSU_DROPPED;
          hit_cover($sformatf("fill_flush_age%0d", age));
        end else if (br_killed(ops[id].mask, kill_now)) begin
          ops[id].lsu_state = LSU_DROPPED;
          hit_cover($sformatf("fill_kill_age%0d", age));
        end else if (age == 3) begin
          ops[id].lsu_state = LSU_FILLED;
        end else begin
          ops[id].mask = br_cleared(ops[id].mask, clear_now);
          keep.push_back(id);
        end
      end
      fills = keep;
    end

    // Partition and LSU apply kill, clear and flush
    for (int p = 0; p < 2; p++) begin
      int keep[$];
      for (int i = 0; i < waitq[p].size(); i++) begin
        int id;
        id = waitq[p][i];
        if (flush_now || br_killed(ops[id].mask, kill_now)) begin
          retire(id, OP_DEAD);
        end else begin
          ops[id].mask   = br_cleared(ops[id].mask, clear_now);
          ops[id].shadow = '0;
          keep.push_back(id);
        end
      end
      waitq[p] = keep;
      keep = {};
      for (int i = 0; i < lsu_owned[p].size(); i++) begin
        int id;
        id = lsu_owned[p][i];
        if (flush_now || br_killed(ops[id].mask, kill_now)) begin
          ops[id].lsu_state = LSU_DROPPED;
        end else begin
          ops[id].mask = br_cleared(ops[id].mask, clear_now);
          keep.push_back(id);
        end
      end
      lsu_owned[p] = keep;
    end

    // Branch tags free again after a kill or clear
    for (int b = 0; b < BR_MASK_W; b++) begin
      if (kill_now[b] || clear_now[b]) tag_live[b] = 1'b0;
      else if (!tag_live[b] && $urandom_range(0, 7) == 0) tag_live[b] = 1'b1;
    end

    // Tracker, budget, epochs
    for (int s = 0; s < NUM_LD_TRACK; s++) begin
      if (flush_now) slot_hold_until[s] = -1;
      else if (slot_taken[s]) slot_hold_until[s] = cycle + 3;
    end
    m_slot_cancel_next  = flush_now ? '0 : slot_cancel_next;
    m_slot_confirm_next = flush_now ? '0 : slot_confirm_next;
    if (flush_now) begin
      loads_sel = '{default: 0};
      scrub_set.delete();
    end else begin
      loads_sel[2] = loads_sel[1];
      loads_sel[1] = loads_sel[0];
      loads_sel[0] = loads_sel[3];
      loads_sel[3] = 0;
    end
    m_swap = !m_swap;
    if (epoch_hist.size() > 0) begin
      epoch_t last;
      last = epoch_hist[epoch_hist.size()-1];
      if (rpl_prt_epoch !== {last[NUM_EPOCHS-2:0], last[NUM_EPOCHS-1]}) begin
        fail($sformatf("epoch %b after %b", rpl_prt_epoch, last));
      end
    end else if (!$onehot(rpl_prt_epoch)) begin
      fail($sformatf("epoch %b not one-hot", rpl_prt_epoch));
    end
    epoch_hist.push_back(rpl_prt_epoch);
    if (epoch_hist.size() > 8) void'(epoch_hist.pop_front());
  endtask

  function automatic string op_kind(int id);
    if (ops[id].is_load) return "load";
    return "store";
  endfunction

  // RESET OF THE MODEL
  task automatic model_reset();
    for (int i = 0; i < num_ops; i++) begin
      if (ops[i].state inside {OP_WAIT, OP_PIPE}) ops[i].state = OP_DEAD;
      if (ops[i].lsu_state inside {LSU_OWNED, LSU_FILLING}) ops[i].lsu_state = LSU_DROPPED;
    end
    active = {};
    fills  = {};
    for (int p = 0; p < 2; p++) begin
      waitq[p] = {};
      lsu_owned[p] = {};
      exp_bus[p] = '0;
      exp_r2[p] = '0;
      for (int c = 0; c < 4; c++) begin
        rsp_op[p][c] = -1;
        fill_data_op[p][c] = -1;
        sel_load_hist[p][c] = 1'b0;
      end
      for (int e = 0; e < MAX_ENTRIES; e++) entry_busy[p][e] = 1'b0;
    end
    for (int s = 0; s < NUM_LD_TRACK; s++) slot_hold_until[s] = -1;
    m_slot_cancel_next = '0;
    m_slot_confirm_next = '0;
    loads_sel = '{default: 0};
    m_swap = 1'b0;
    epoch_hist = {};
    scrub_set.delete();
    cycles_since_reset = 0;
  endtask

  // TRAFFIC
  task automatic generate_traffic();
    string phase;
    phase = phase_name();
    if (in_reset) return;
    for (int p = 0; p < 2; p++) begin
      case (phase)
        "basic": begin
          if ($urandom_range(0, 3) == 0 && waitq[p].size() < 2) begin
            create_op(p, $urandom_range(0, 3) != 0, 1'b1, 20, 15, 1'b0, 1'b0);
          end
        end
        "stream": begin
          if (waitq[p].size() < 3) create_op(p, 1'b1, 1'b0, 10, 5, 1'b0, 1'b0);
        end
        "starve0": begin
          if (p == 0 && waitq[p].size() < 3) create_op(p, 1'b1, 1'b0, 0, 0, 1'b0, 1'b0);
          if (p == 1 && waitq[p].size() == 0 && $urandom_range(0, 2) == 0) begin
            create_op(p, 1'b1, 1'b0, 0, 0, 1'b0, 1'b0);
          end
        end
        "starve1": begin
          if (p == 1 && waitq[p].size() < 3) create_op(p, 1'b1, 1'b0, 0, 0, 1'b0, 1'b0);
          if (p == 0 && waitq[p].size() == 0 && $urandom_range(0, 2) == 0) begin
            create_op(p, 1'b1, 1'b0, 0, 0, 1'b0, 1'b0);
          end
        end
        "random": begin
          if ($urandom_range(0, 3) != 0 && waitq[p].size() < 4) begin
            create_op(p, $urandom_range(0, 3) != 0, 1'b1, 20, 10, 1'b1, 1'b1);
          end
        end
        default: ;
      endcase
    end
  endtask

  // MAIN LOOP
  initial begin
    string required[$];
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    requeue_step = 0;
    requeue_sends = 0;
    num_ops = 0;
    cycle = 0;
    in_reset = 1'b1;
    max_starve_wait = '{0, 0};
    for (int b = 0; b < BR_MASK_W; b++) tag_live[b] = 1'b1;
    for (int p = 0; p < 2; p++) begin
      for (int e = 0; e < MAX_ENTRIES; e++) begin
        pld_table[p][e]  = '0;
        perr_table[p][e] = 1'b0;
      end
    end
    model_reset();
    rst_n = 1'b0;
    rob_all_flush = 1'b0;
    rcv_all_kill_mask = '0;
    rcv_all_clear_mask = '0;
    prt_sel = '0;
    tb_port_err = '0;
    lsu_rsp = '0;
    fill_notice = '0;
    fill_data = '0;
    wbs_fill_open = '0;
    prf_init_done = 1'b0;
    scrub_ready = 1'b0;
    byp_operand = '0;
    byp_use_rf = '0;
    prf_ecc = '0;
    prf_syndrome = '0;

    forever begin
      @(posedge clk);
      cycle++;
      #1;
      if (cycle == 4 || cycle == ResetCycle + 4) begin
        rst_n = 1'b1;
        in_reset = 1'b0;
      end
      if (cycle == ResetCycle) begin
        rst_n = 1'b0;
        in_reset = 1'b1;
        hit_cover("reset_in_traffic");
      end
      if (in_reset) begin
        model_reset();
        prt_sel = '0;
        fill_notice = '0;
        lsu_rsp = '0;
        fill_data = '0;
        rob_all_flush = 1'b0;
        rcv_all_kill_mask = '0;
        rcv_all_clear_mask = '0;
        tb_port_err = '0;
        prf_init_done = 1'b0;
        continue;
      end

      generate_traffic();
      drive_globals();
      #1;
      model_vectors();
      select_ops();
      drive_operands();
      #1;
      check_and_update();
      cycles_since_reset++;

      if (cycle >= EndCycle) break;
      if (cycle >= Watchdog) begin
        fail("watchdog");
        break;
      end
    end

    // End state: nothing left in flight
    for (int i = 0; i < num_ops; i++) begin
      if (ops[i].state inside {OP_WAIT, OP_PIPE} || ops[i].lsu_state inside {LSU_OWNED, LSU_FILLING}) begin
        fail($sformatf("op %0d left in state %s %s", i, ops[i].state.name(), ops[i].lsu_state.name()
             ));
        break;
      end
    end
    if (scrub_set.num() != 0) fail($sformatf("%0d registers never scrubbed", scrub_set.num()));
    if (scrub_req.valid) fail("scrub request left valid");
    if (requeue_step != 3 || requeue_sends != 1)
      fail($sformatf(
           "register found again while its scrub waits or is read: %0d scrubs, step %0d",
           requeue_sends,
           requeue_step
           ));
    for (int p = 0; p < 2; p++) begin
      if (max_starve_wait[p] > 6) begin
        fail($sformatf("port %0d waited %0d cycles beside a load stream", p, max_starve_wait[p]));
      end
    end

    required = {
      "load_complete",
      "miss_release",
      "forward_replay",
      "fill_min_latency",
      "fill_blocked_by_load",
      "store_complete",
      "ecc_replay",
      "load_mcheck",
      "store_mcheck",
      "parity_error",
      "double_error",
      "scrub_sent",
      "scrub_requeued",
      "scrub_direct",
      "scrub_second_register",
      "shadowed_select",
      "cancel_age1",
      "cancel_age2",
      "fill_killed_at_notice",
      "fill_notice_in_flush",
      "reset_in_traffic",
      "scrub_requeue_directed",
      "load_kill_age1",
      "load_kill_age2",
      "load_kill_age3",
      "load_kill_age4",
      "load_kill_age5",
      "load_kill_age6",
      "load_flush_age1",
      "load_flush_age2",
      "load_flush_age3",
      "load_flush_age4",
      "load_flush_age5",
      "load_flush_age6",
      "store_kill_age1",
      "store_kill_age2",
      "store_kill_age3",
      "fill_kill_age1",
      "fill_kill_age2",
      "fill_kill_age3",
      "fill_flush_age1",
      "fill_flush_age2",
      "fill_flush_age3"
    };
    foreach (hits[name]) $display("cover %s %0d", name, hits[name]);
    $display("starvation wait: port 0 %0d, port 1 %0d cycles", max_starve_wait[0],
             max_starve_wait[1]);
    // With eight slots two ports can never empty the budget.
    if (NUM_LD_TRACK < 8) required.push_back("budget_empty");
    foreach (required[i]) begin
      if (!hits.exists(required[i])) fail($sformatf("case %s never reached", required[i]));
    end
    $display("%0d ops", num_ops);
    if (errors == 0) begin
      $display("RN_TEST PASS agu");
    end else begin
      $display("RN_TEST FAIL agu %0d errors", errors);
      $error("agu unit test failed");
    end
    $finish;
  end

endmodule
