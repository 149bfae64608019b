// Unit testbench of the branch and plain ALU ports with the operand bypass.
module rn_alu_tb;
  import rn_pkg::*;

  localparam int NumDut = 2;  // 0: branch ALU, 1: plain ALU
  localparam int Cycles = 20000;
  localparam int ResetCycle = 9000;
  localparam int WatchdogCycles = Cycles + 1000;
  localparam int NumR1Copies = NUM_ALU + 2;
  localparam int Stages = 6;  // SC, RR, RC, EX, R1, R2
  localparam int StSc = 0;
  localparam int StRr = 1;
  localparam int StRc = 2;
  localparam int StEx = 3;
  localparam int StR1 = 4;
  localparam int StR2 = 5;

  localparam int AluId[NumDut] = '{0, NUM_ALU - 1};

  // Write ports that carry the producers of each source, and ports with
  // unrelated results. With seven write ports the sources come from ports that
  // no DUT owns. With five, each DUT's own write port carries its first
  // source, so that the bypass selects its own R1 term as well.
  localparam int NumNoise = NUM_WR - 2 * NumDut;

  function automatic int src_port(int d, int s);
    if (NUM_WR >= 7) return (d == 0) ? 1 + s : 4 + s;
    return (s == 0) ? AluId[d] : 2 + d;
  endfunction

  function automatic int noise_port(int n);
    int found = 0;
    for (int w = 0; w < NUM_WR; w++) begin
      bit source = 1'b0;
      for (int d = 0; d < NumDut; d++) begin
        for (int s = 0; s < 2; s++) if (src_port(d, s) == w) source = 1'b1;
      end
      if (!source) begin
        if (found == n) return w;
        found++;
      end
    end
    return -1;
  endfunction

  // Register tags by use, so that a register-file source never meets a bypass hit
  localparam int RfTagLast = NUM_PREGS / 3 - 1;
  localparam int BypTagFirst = NUM_PREGS / 3;
  localparam int BypTagCount = NUM_PREGS / 2;
  localparam int NoiseTagFirst = BypTagFirst + BypTagCount;
  localparam int NoiseTagCount = 8;

  if (NUM_WR < 2 * NumDut + 1 || NoiseTagFirst + NumNoise * NoiseTagCount > NUM_PREGS) begin : g_fit
    $error("rn_alu_tb: the build has too few write ports or registers");
  end

  // Where a source comes from
  localparam bit [1:0] KindNone = 2'd0;  // tag 0
  localparam bit [1:0] KindRf = 2'd1;
  localparam bit [1:0] KindR1 = 2'd2;  // producer in its last execute cycle during RR
  localparam bit [1:0] KindR2 = 2'd3;  // producer in R1 during RR

  // MODEL RECORD
  typedef struct {
    bit            valid;
    bit            alive;
    bit            check;       // plain op removed by a cancel after its read, still checked
    bit            check_in_rr;  // removed in RR, else in EX
    bit            fix;
    bit [1:0]      src_fix;     // sources whose flip sent the op to the corrected path
    bit [1:0]      src_spec;    // sources woken under an unresolved shadow, left out of a check
    bit [1:0]      src_once;    // sources whose scrub notice the partition has spent
    uop_e          uop;
    bit            use_imm;
    bit [31:0]     imm;
    xdata_t [1:0]  src;         // producer values
    xdata_t [1:0]  raw;         // register-file data as read
    xdata_t [1:0]  fixed;       // register-file data after correction
    bit [1:0][1:0] kind;
    preg_t [1:0]   tag;
    bit            mirror;      // source 2 reads the register of source 1
    preg_t         dest_tag;
    ent_idx_t      idx;
    rob_idx_t      rob_idx;
    bit            part;
    thread_t       thread;
    int            sel_cycle;
    br_mask_t      br_mask;
    shadow_t       shadow;
    bit            br_owner;
    br_tag_t       br_tag;
    xdata_t        pc;
    xdata_t        pred;
    bit            perr;
    bit [1:0]      single_bit;
    bit [1:0]      double_bit;
    ecc_t [1:0]    syndrome;
    bit            wrote;
    xdata_t        wdata;
  } op_t;

  // Result of a foreign write port in one stage
  typedef struct packed {
    logic   valid;
    preg_t  tag;
    xdata_t data;
  } slot_t;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  int                        cycle = 0;
  int                        errors = 0;

  // DUT SIGNALS
  thread_vec_t               rob_all_flush;
  br_mask_t                  rcv_all_kill_mask;
  br_mask_t                  rcv_all_clear_mask;
  shadow_t                   rpl_all_cancel;
  shadow_t                   rpl_all_confirm;
  scrub_notice_pair_t        scrub_notice;

  sel_t                      sel                [NumDut];
  ent_idx_t                  pld_idx            [NumDut];
  payload_t                  pld_data           [NumDut];
  logic                      pld_perr           [NumDut];
  rd_req_t      [       1:0] rd_req             [NumDut];
  logic         [       1:0] byp_fix            [NumDut];
  xdata_t       [       1:0] operand            [NumDut];
  logic         [       1:0] use_rf             [NumDut];
  ecc_flag_t    [       1:0] ecc                [NumDut];
  ecc_t         [       1:0] syndrome           [NumDut];
  pc_req_t                   pc_req             [NumDut];
  pc_rsp_t                   pc_rsp             [NumDut];
  br_result_t                br_result          [NumDut];
  tag_valid_t                wb_ex              [NumDut];
  wb_t                       wb_r1              [NumDut];
  wb_t          [NumR1Copies-1:0] r1_copy         [NumDut];
  wb_t                       wb_r2              [NumDut];
  cmp_t                      cmp                [NumDut];
  port_open_t                port_open          [NumDut];
  ent_release_t [       1:0] release_ch         [NumDut];
  ent_revert_t  [       1:0] revert_ch          [NumDut];
  ent_hold_t                 hold_ch            [NumDut];
  err_event_t                err                [NumDut];

  // Bypass ports
  rd_req_t      [NUM_RD-1:0] byp_rd_req;
  logic         [NUM_RD-1:0] byp_rd_fix;
  tag_valid_t   [NUM_WR-1:0] byp_wb_ex;
  wb_t          [NUM_WR-1:0] byp_wb_r1;
  wb_t          [NUM_ALU-1:0][NumR1Copies-1:0] byp_r1_copy;
  wb_t          [NUM_WR-1:0] byp_wb_r2;
  xdata_t       [NUM_RD-1:0] prf_rd_data;
  xdata_t       [NUM_RD-1:0] prf_fixed_data;
  xdata_t       [RD_FPU-1:0] byp_operand;
  logic         [RD_FPU-1:0] byp_use_rf;
  xdata_t       [MAX_SRC-1:0] byp_fpu_operand_unused;
  logic         [MAX_SRC-1:0] byp_fpu_use_rf_unused;

  always #5 clk = !clk;

  for (genvar d = 0; d < NumDut; d++) begin : g_dut
    rn_alu #(
        .ALU_ID       (AluId[d]),
        .HAS_BRANCH   (d == 0),
        .NUM_R1_COPIES(NumR1Copies)
    ) u_alu (
        .clk               (clk),
        .rst_n             (rst_n),
        .rob_all_flush     (rob_all_flush),
        .rcv_all_kill_mask (rcv_all_kill_mask),
        .rcv_all_clear_mask(rcv_all_clear_mask),
        .rpl_all_cancel    (rpl_all_cancel),
        .rpl_all_confirm   (rpl_all_confirm),
        .prt_alu_sel       (sel[d]),
        .alu_pld_rd_idx    (pld_idx[d]),
        .pld_alu_rd_data   (pld_data[d]),
        .pld_alu_rd_perr   (pld_perr[d]),
        .alu_prf_rd_req    (rd_req[d]),
        .alu_byp_fix       (byp_fix[d]),
        .byp_alu_operand   (operand[d]),
        .byp_alu_use_rf    (use_rf[d]),
        .prf_alu_ecc       (ecc[d]),
        .prf_alu_syndrome  (syndrome[d]),
        .prf_alu_scrub_notice(scrub_notice),
        .alu_fe_pc_req     (pc_req[d]),
        .fe_alu_pc_rsp     (pc_rsp[d]),
        .alu_rcv_result    (br_result[d]),
        .alu_all_wb_ex     (wb_ex[d]),
        .alu_all_wb_r1     (wb_r1[d]),
        .alu_byp_r1_copy   (r1_copy[d]),
        .alu_all_wb_r2     (wb_r2[d]),
        .alu_rob_cmp       (cmp[d]),
        .alu_prt_open      (port_open[d]),
        .alu_prt_release   (release_ch[d]),
        .alu_prt_revert    (revert_ch[d]),
        .alu_prt_hold      (hold_ch[d]),
        .alu_all_err       (err[d])
    );

    for (genvar s = 0; s < 2; s++) begin : g_src
      assign operand[d][s] = byp_operand[2*AluId[d]+s];
      assign use_rf[d][s]  = byp_use_rf[2*AluId[d]+s];
    end
  end

  // Only the two ports under test read; the other read ports stay idle.
  always_comb begin
    byp_rd_req = '0;
    byp_rd_fix = '0;
    for (int d = 0; d < NumDut; d++) begin
      for (int s = 0; s < 2; s++) begin
        byp_rd_req[2*AluId[d]+s] = rd_req[d][s];
        byp_rd_fix[2*AluId[d]+s] = byp_fix[d][s];
      end
    end
  end

  // The ALU write ports bring their R1 copies as in the cluster. The model
  // drives every copy of a port with that port's R1.
  rn_bypass #(
      .ALU_R1_COPIES(1'b1),
      .NUM_R1_COPIES(NumR1Copies)
  ) u_bypass (
      .clk               (clk),
      .rst_n             (rst_n),
      .port_byp_rd_req   (byp_rd_req),
      .port_byp_frd_req  ('0),
      .port_byp_fix      (byp_rd_fix),
      .wb_ex             (byp_wb_ex),
      .wb_r1             (byp_wb_r1),
      .alu_byp_r1_copy   (byp_r1_copy),
      .wb_r2             (byp_wb_r2),
      .prf_byp_rd_data   (prf_rd_data),
      .prf_byp_fixed_data(prf_fixed_data),
      .fprf_byp_rd_data  ('0),
      .byp_port_operand  (byp_operand),
      .byp_port_use_rf   (byp_use_rf),
      .byp_fpu_operand   (byp_fpu_operand_unused),
      .byp_fpu_use_rf    (byp_fpu_use_rf_unused)
  );

  // REFERENCE SEMANTICS
  function automatic xdata_t sext32(bit [31:0] value);
    return {{32{value[31]}}, value};
  endfunction

  function automatic xdata_t shift_left(xdata_t value, int amount);
    for (int step = 0; step < amount; step++) value = {value[62:0], 1'b0};
    return value;
  endfunction

  function automatic xdata_t shift_right(xdata_t value, int amount, bit fill);
    for (int step = 0; step < amount; step++) value = {fill, value[63:1]};
    return value;
  endfunction

  function automatic bit less_signed(xdata_t a, xdata_t b);
    if (a[63] != b[63]) return a[63];
    return a < b;
  endfunction

  function automatic xdata_t operand2(op_t op);
    return op.use_imm ? sext32(op.imm) : op.src[1];
  endfunction

  function automatic xdata_t ref_result(op_t op);
    xdata_t a = op.src[0];
    xdata_t b = operand2(op);
    bit [31:0] word;
    case (op.uop)
      UOP_ADD:   return a + b;
      UOP_SUB:   return a + ~b + 1;
      UOP_SLL:   return shift_left(a, b[5:0]);
      UOP_SLT:   return less_signed(a, b) ? 64'd1 : 64'd0;
      UOP_SLTU:  return (a < b) ? 64'd1 : 64'd0;
      UOP_XOR:   return a ^ b;
      UOP_SRL:   return shift_right(a, b[5:0], 1'b0);
      UOP_SRA:   return shift_right(a, b[5:0], a[63]);
      UOP_OR:    return a | b;
      UOP_AND:   return a & b;
      UOP_ADDW: begin
        word = a[31:0] + b[31:0];
        return sext32(word);
      end
      UOP_SUBW: begin
        word = a[31:0] - b[31:0];
        return sext32(word);
      end
      UOP_SLLW: begin
        word = 32'(shift_left({32'd0, a[31:0]}, b[4:0]));
        return sext32(word);
      end
      UOP_SRLW: begin
        word = 32'(shift_right({32'd0, a[31:0]}, b[4:0], 1'b0));
        return sext32(word);
      end
      UOP_SRAW: begin
        word = 32'(shift_right(sext32(a[31:0]), b[4:0], a[31]));
        return sext32(word);
      end
      UOP_AUIPC: return op.pc + sext32(op.imm);
      UOP_JAL, UOP_JALR: return op.pc + 64'd4;
      default:   return '0;
    endcase
  endfunction

  function automatic bit ref_taken(op_t op);
    case (op.uop)
      UOP_BEQ: return op.src[0] == op.src[1];
      UOP_BNE: return op.src[0] != op.src[1];
      UOP_BLT: return less_signed(op.src[0], op.src[1]);
      UOP_BGE: return !less_signed(op.src[0], op.src[1]);
      UOP_BLTU: return op.src[0] < op.src[1];
      UOP_BGEU: return op.src[0] >= op.src[1];
      UOP_JAL, UOP_JALR: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic xdata_t ref_next_pc(op_t op);
    xdata_t target;
    if (op.uop == UOP_JALR) begin
      target = op.src[0] + sext32(op.imm);
      target[0] = 1'b0;
    end else begin
      target = op.pc + sext32(op.imm);
    end
    return ref_taken(op) ? target : op.pc + 64'd4;
  endfunction

  function automatic bit is_branch(uop_e uop);
    return uop inside {UOP_BEQ, UOP_BNE, UOP_BLT, UOP_BGE, UOP_BLTU, UOP_BGEU};
  endfunction

  // ERROR RULES
  // Only a source read from the register file is checked.
  function automatic bit [1:0] checked_sources(op_t op);
    bit [1:0] checked;
    checked[0] = op.kind[0] == KindRf && op.tag[0] != 0;
    checked[1] = op.kind[1] == KindRf && op.tag[1] != 0 && !op.use_imm;
    return checked;
  endfunction

  function automatic bit op_mcheck(op_t op);
    return op.perr || |(checked_sources(op) & op.double_bit);
  endfunction

  // A corrected op never replays.
  function automatic bit op_replay(op_t op);
    return !op.fix && !op_mcheck(op) && |(checked_sources(op) & op.single_bit & ~op.double_bit);
  endfunction

  // Single-bit registers an event must name: every one on the normal path,
  // and on the corrected path only those without a fix bit. A register read
  // by both sources is named once.
  function automatic bit [1:0] named_sources(op_t op);
    bit [1:0] single = checked_sources(op) & op.single_bit & ~op.double_bit;
    bit [1:0] fresh = single & ~(op.fix ? op.src_fix : 2'b00);
    bit [1:0] named;
    named[0] = fresh[0];
    named[1] = fresh[1] && !(single[0] && op.tag[0] == op.tag[1]);
    return named;
  endfunction

  function automatic bit op_event(op_t op);
    return op_mcheck(op) || |named_sources(op);
  endfunction

  // The logged register is the first source with a double-bit error, else the
  // first named single-bit source. A parity event logs none.
  function automatic err_event_t expected_event(op_t op);
    err_event_t event_d = '0;
    bit [1:0] double = checked_sources(op) & op.double_bit;
    bit [1:0] named = named_sources(op);
    int logged = -1;
    if (op.perr) event_d.kind = ERR_PARITY;
    else if (|double) event_d.kind = ERR_ECC_DOUBLE;
    else event_d.kind = ERR_ECC_SINGLE;
    if (!op.perr) begin
      if (|double) logged = double[0] ? 0 : 1;
      else if (|named) logged = named[0] ? 0 : 1;
    end
    if (logged >= 0) begin
      event_d.tag      = op.tag[logged];
      event_d.syndrome = op.syndrome[logged];
    end
    event_d.replay       = op_replay(op);
    event_d.single_valid = named;
    for (int s = 0; s < 2; s++) begin
      event_d.single_tag[s]      = op.tag[s];
      event_d.single_syndrome[s] = op.syndrome[s];
    end
    return event_d;
  endfunction

  // A check-only record acts on its single-bit sources alone, logs the first
  // of them and cancels no read epoch.
  // A revert leaves out the fix bit of a source whose register the scrub wrote in this
  // cycle or the one before, unless the grant marked its notice as spent.
  function automatic bit [1:0] scrub_named(op_t op);
    bit [1:0] named = '0;
    for (int s = 0; s < 2; s++) begin
      for (int k = 0; k < 2; k++) named[s] |= scrub_notice[k].valid && scrub_notice[k].tag == op.tag[s];
    end
    return named;
  endfunction

  function automatic bit [1:0] scrub_dropped(op_t op);
    return scrub_named(op) & ~op.src_once;
  endfunction

  function automatic bit [1:0] check_found(op_t op);
    return checked_sources(op) & ~op.src_spec & op.single_bit & ~op.double_bit;
  endfunction

  function automatic err_event_t expected_check_event(op_t op);
    err_event_t event_d = '0;
    bit [1:0] found = check_found(op);
    bit [1:0] named = {found[1] && !(found[0] && op.tag[0] == op.tag[1]), found[0]};
    int logged = named[0] ? 0 : 1;
    event_d.kind         = ERR_ECC_SINGLE;
    event_d.tag          = op.tag[logged];
    event_d.syndrome     = op.syndrome[logged];
    event_d.single_valid = named;
    for (int s = 0; s < 2; s++) begin
      event_d.single_tag[s]      = op.tag[s];
      event_d.single_syndrome[s] = op.syndrome[s];
    end
    return event_d;
  endfunction

  // STIMULUS
  localparam xdata_t Edge[12] = '{
      64'd0,
      64'hffff_ffff_ffff_ffff,
      64'h8000_0000_0000_0000,
      64'h7fff_ffff_ffff_ffff,
      64'd1,
      64'd31,
      64'd32,
      64'd63,
      64'h0000_0000_8000_0000,
      64'h0000_0000_ffff_ffff,
      64'hffff_ffff_7fff_ffff,
      64'h0000_0000_7fff_ffff
  };

  uop_e alu_uops[$];
  uop_e pc_uops[$];
  int byp_tag_next;

  function automatic xdata_t pick_value();
    int choice = $urandom_range(0, 3);
    if (choice == 0) return {$urandom, $urandom};
    if (choice == 1) return 64'($urandom_range(0, 70));
    return Edge[$urandom_range(0, 11)];
  endfunction

  function automatic xdata_t random_word();
    return {$urandom, $urandom};
  endfunction

  // Bypassed registers rotate through their range, so no two in flight share a tag.
  function automatic preg_t next_byp_tag();
    preg_t tag = preg_t'(BypTagFirst + byp_tag_next);
    byp_tag_next = (byp_tag_next + 1) % BypTagCount;
    return tag;
  endfunction

  function automatic op_t empty_op();
    op_t op = '{uop: UOP_ADD, default: 0};
    return op;
  endfunction

  // Register-file word of one source: the flip model gives the data as read
  // and as corrected. A flip in a check bit leaves the data as it is.
  function automatic op_t flip_source(op_t op, int s, bit fix, bit force_single, bit force_double);
    int position;
    int other;
    op.single_bit[s] = 1'b0;
    op.double_bit[s] = 1'b0;
    op.syndrome[s]   = ecc_t'($urandom);
    op.raw[s]        = op.src[s];
    op.fixed[s]      = op.src[s];
    if (!force_double && (force_single || $urandom_range(0, fix ? 1 : 5) == 0)) begin
      op.single_bit[s] = 1'b1;
      position = $urandom_range(0, WORD_W - 1);
      if (position < XLEN) op.raw[s][position] = !op.raw[s][position];
    end else if (force_double || $urandom_range(0, 29) == 0) begin
      op.double_bit[s] = 1'b1;
      position = $urandom_range(0, XLEN - 1);
      do other = $urandom_range(0, XLEN - 1); while (other == position);
      op.raw[s][position] = !op.raw[s][position];
      op.raw[s][other] = !op.raw[s][other];
      op.fixed[s] = op.raw[s];
    end
    return op;
  endfunction

  // Sources that are not read from the register file see stale words and
  // random flags, which the port must ignore.
  function automatic op_t stale_source(op_t op, int s);
    op.single_bit[s] = ($urandom_range(0, 5) == 0);
    op.double_bit[s] = ($urandom_range(0, 29) == 0);
    op.syndrome[s]   = ecc_t'($urandom);
    op.raw[s]        = random_word();
    op.fixed[s]      = random_word();
    return op;
  endfunction

  // MODEL STATE
  op_t   pipe        [     NumDut]                                                      [Stages];
  int    flush_cycle [NUM_THREADS];  // last flush of each thread
  op_t   last_rd     [     NumDut];  // op whose registers were read in the cycle before
  bit    sel_fix_q   [     NumDut];  // the last select took the corrected path
  slot_t slot_pending[     NUM_WR];  // enters the EX slot in the next cycle
  slot_t slot_ex     [     NUM_WR];
  slot_t slot_r1     [     NUM_WR];
  slot_t slot_r2     [     NUM_WR];

  function automatic op_t new_op(int d, bit fix);
    op_t op;
    bit  pc_op = (d == 0) && ($urandom_range(0, 2) == 0);
    bit  two_singles = ($urandom_range(0, 39) == 0);  // both sources flipped, often with parity
    bit  double_first = !two_singles && ($urandom_range(0, 39) == 0);  // double, then single
    bit  two_flips = two_singles || double_first;
    op = empty_op();
    op.valid = 1'b1;
    op.alive = 1'b1;
    op.fix = fix;
    op.src_fix = fix ? 2'($urandom_range(1, 3)) : 2'b00;
    op.uop = pc_op ? pc_uops[$urandom_range(0, pc_uops.size()-1)] :
        alu_uops[$urandom_range(0, alu_uops.size()-1)];
    op.use_imm = $urandom_range(0, 1);
    op.imm = ($urandom_range(0, 1) == 0) ? 32'(Edge[$urandom_range(0, 11)]) : $urandom;
    if (op.uop == UOP_JALR) op.use_imm = 1'b1;
    if (is_branch(op.uop) || (two_flips && op.uop != UOP_JALR)) op.use_imm = 1'b0;

    // Source kinds and tags
    for (int s = 0; s < 2; s++) begin
      int w = src_port(d, s);
      int choice = two_flips ? 1 : $urandom_range(0, 7);
      if (choice == 0 || (op.uop inside {UOP_AUIPC, UOP_JAL}) || (s == 1 && op.use_imm)) begin
        op.kind[s] = KindNone;
      end else if (choice < 5) begin
        op.kind[s] = KindRf;
      end else if (choice < 7 || slot_ex[w].valid) begin
        op.kind[s] = KindR1;
      end else begin
        op.kind[s] = KindR2;
      end
      case (op.kind[s])
        KindNone: op.tag[s] = '0;
        KindRf:   op.tag[s] = preg_t'($urandom_range(1, RfTagLast));
        default:  op.tag[s] = next_byp_tag();
      endcase
      op.src[s] = (op.kind[s] == KindNone) ? '0 : pick_value();
    end
    if (is_branch(op.uop) && op.kind[1] != KindNone && $urandom_range(0, 3) == 0) begin
      op.src[1] = op.src[0];
    end

    for (int s = 0; s < 2; s++) begin
      if (op.kind[s] == KindRf)
        op = flip_source(op, s, fix && op.src_fix[s], two_flips, double_first && s == 0);
      else op = stale_source(op, s);
    end

    // Now and then both sources read one register
    if (op.kind[0] != KindNone && op.kind[1] != KindNone && $urandom_range(0, 11) == 0) begin
      op.mirror        = 1'b1;
      op.kind[1]       = op.kind[0];
      op.tag[1]        = op.tag[0];
      op.src[1]        = op.src[0];
      op.raw[1]        = op.raw[0];
      op.fixed[1]      = op.fixed[0];
      op.single_bit[1] = op.single_bit[0];
      op.double_bit[1] = op.double_bit[0];
      op.syndrome[1]   = op.syndrome[0];
    end

    op.dest_tag  = is_branch(op.uop) ? '0 : preg_t'($urandom_range(0, NUM_PREGS - 1));
    op.idx       = ent_idx_t'($urandom_range(0, ALU_ENTRIES - 1));
    op.rob_idx   = rob_idx_t'($urandom);
    op.part      = $urandom_range(0, 1);
    op.thread    = thread_t'($urandom_range(0, NUM_THREADS - 1));
    op.sel_cycle = cycle;
    op.br_mask   = br_mask_t'($urandom) & br_mask_t'($urandom);
    op.shadow    = shadow_t'($urandom) & shadow_t'($urandom) & shadow_t'($urandom);
    op.br_owner  = pc_op && (is_branch(op.uop) || $urandom_range(0, 1) == 0);
    op.br_tag    = br_tag_t'($urandom);
    op.pc        = {$urandom, $urandom} & ~64'd1;
    op.pred      = ($urandom_range(0, 1) == 0) ? ref_next_pc(op) : {$urandom, $urandom};
    if ($urandom_range(0, 5) == 0) op.pred = op.pc + 64'd4;
    op.perr = ($urandom_range(0, two_singles ? 1 : 39) == 0);
    for (int s = 0; s < 2; s++) op.src_spec[s] = op.kind[s] != KindNone && $urandom_range(0, 3) == 0;
    if (op.mirror) op.src_spec[1] = op.src_spec[0];
    for (int s = 0; s < 2; s++) op.src_once[s] = $urandom_range(0, 2) == 0;
    if (op.mirror) op.src_once[1] = op.src_once[0];
    return op;
  endfunction

  // Coverage of the required cases, each must be seen at least once.
  int uop_done[uop_e];
  int fix_uop_done[uop_e];
  int seen[string];
  string required_cases[$] = '{
      "SC kill",
      "RR flush",
      "RR kill",
      "RR cancel",
      "RC flush",
      "RC kill",
      "RC cancel",
      "EX flush",
      "EX kill",
      "EX cancel",
      "R1 flush",
      "R1 kill",
      "R1 cancel",
      "revert",
      "revert both sources",
      "mispredict",
      "predicted",
      "ERR_ECC_SINGLE",
      "ERR_ECC_DOUBLE",
      "ERR_PARITY",
      "two registers named",
      "single beside double",
      "parity with two singles",
      "fix new single named",
      "fix flipped source not named",
      "fix new single beside flipped source",
      "SC kill of a branch owner",
      "SC kill of a corrected op",
      "R1 kill write",
      "R1 flush write",
      "R1 cancel no write",
      "operand R1",
      "operand R2",
      "fix completed",
      "fix single ignored",
      "fix R1 beside corrected",
      "fix R2 beside corrected",
      "fix back to back",
      "fix mispredict",
      "fix predicted",
      "fix branch killed in RC",
      "fix ERR_ECC_DOUBLE",
      "fix ERR_PARITY",
      "check squashed in RR",
      "check squashed in EX",
      "check entry granted again",
      "check killed or flushed in R1",
      "check two sources",
      "check beside double or parity",
      "check leaves out a speculative source",
      "revert drops a fix bit after its scrub",
      "revert keeps a spent fix bit in the scrub write cycle",
      "revert keeps a spent fix bit after the scrub write",
      "check drops a fix bit after its scrub",
      "reset"
  };

  string stage_names[4] = '{"RR", "RC", "EX", "R1"};
  string other_cases[$] = '{
      "completes",
      "writes",
      "resolves",
      "error event",
      "reverts",
      "killed",
      "cancelled",
      "cleared",
      "confirmed"
  };

  function automatic bit flushed(op_t op);
    return rob_all_flush[op.thread];
  endfunction

  function automatic bit dies(op_t op);
    return flushed(op) || |(op.br_mask & rcv_all_kill_mask) || |(op.shadow & rpl_all_cancel);
  endfunction

  // A write is stopped only by the cancel of its own read epoch
  function automatic bit r1_writes(op_t op);
    return op.valid && op.alive && !(|(op.shadow & rpl_all_cancel)) && !op_replay(op) &&
        op.dest_tag != 0;
  endfunction

  function automatic string death_cause(op_t op);
    if (flushed(op)) return "flush";
    if (|(op.br_mask & rcv_all_kill_mask)) return "kill";
    return "cancel";
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("cycle %0d: %s", cycle, what);
  endtask

  // CONTROLS
  task automatic drive_controls();
    br_mask_t kill = '0;
    br_mask_t clear = '0;
    shadow_t  cancel = '0;
    shadow_t  confirm = '0;
    if ($urandom_range(0, 14) == 0) kill[$urandom_range(0, BR_MASK_W-1)] = 1'b1;
    // Now and then a check-only record in R1 is killed
    for (int d = 0; d < NumDut; d++) begin
      op_t r1 = pipe[d][StR1];
      if (r1.valid && r1.check && r1.br_mask != '0 && $urandom_range(0, 3) == 0) begin
        int bit_index;
        do bit_index = $urandom_range(0, BR_MASK_W - 1); while (!r1.br_mask[bit_index]);
        kill[bit_index] = 1'b1;
      end
    end
    if ($urandom_range(0, 5) == 0) clear = br_mask_t'($urandom) & ~kill;
    if ($urandom_range(0, 9) == 0) cancel[$urandom_range(0, SHADOW_W-1)] = 1'b1;
    // Now and then a plain op that read a flipped register is cancelled in RR or EX
    for (int d = 0; d < NumDut; d++) begin
      for (int stage = StRr; stage <= StEx; stage += StEx - StRr) begin
        op_t op = pipe[d][stage];
        if (op.valid && op.alive && !op.fix && op.shadow != '0 &&
            (checked_sources(op) & op.single_bit) != 2'b00 && $urandom_range(0, 5) == 0) begin
          int bit_index;
          do bit_index = $urandom_range(0, SHADOW_W - 1); while (!op.shadow[bit_index]);
          cancel[bit_index] = 1'b1;
        end
      end
    end
    if ($urandom_range(0, 3) == 0) confirm = shadow_t'($urandom) & ~cancel;

    // Scrub writes of this cycle and the one before, now and then of a flipped source in R1
    scrub_notice = '0;
    for (int k = 0; k < 2; k++) begin
      if ($urandom_range(0, 5) == 0) begin
        scrub_notice[k].valid = 1'b1;
        scrub_notice[k].tag   = preg_t'($urandom_range(1, RfTagLast));
      end
    end
    for (int d = 0; d < NumDut; d++) begin
      op_t r1 = pipe[d][StR1];
      bit [1:0] flipped = checked_sources(r1) & r1.single_bit;
      if (r1.valid && flipped != 2'b00 && $urandom_range(0, 1) == 0) begin
        int s = flipped[0] && (!flipped[1] || $urandom_range(0, 1) == 0) ? 0 : 1;
        int k = $urandom_range(0, 1);
        scrub_notice[k].valid = 1'b1;
        scrub_notice[k].tag   = r1.tag[s];
      end
    end
    rob_all_flush = '0;
    if ($urandom_range(0, 79) == 0) rob_all_flush = '1;
    else if (NUM_THREADS > 1 && $urandom_range(0, 29) == 0)
      rob_all_flush[$urandom_range(0, NUM_THREADS-1)] = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) if (rob_all_flush[t]) flush_cycle[t] = cycle;
    rcv_all_kill_mask  = kill;
    rcv_all_clear_mask = clear;
    rpl_all_cancel     = cancel;
    rpl_all_confirm    = confirm;
  endtask

  task automatic quiet_controls();
    rob_all_flush      = '0;
    rcv_all_kill_mask  = '0;
    rcv_all_clear_mask = '0;
    rpl_all_cancel     = '0;
    rpl_all_confirm    = '0;
    scrub_notice       = '0;
  endtask

  // PORT INPUTS
  // Each input comes from the model record of the stage that reads it. After
  // a corrected select the port takes only another corrected op or none.
  task automatic drive_ports(bit issue);
    // Producers booked in the cycle before take the EX slot first
    for (int w = 0; w < NUM_WR; w++) begin
      slot_ex[w] = slot_pending[w];
      slot_pending[w] = '0;
    end

    for (int d = 0; d < NumDut; d++) begin
      op_t rr = pipe[d][StRr];
      op_t rd = last_rd[d];
      bit  take;
      bit  fix;

      if (sel_fix_q[d]) begin
        take = issue && ($urandom_range(0, 1) == 0);
        fix  = 1'b1;
      end else begin
        take = issue && ($urandom_range(0, 9) < 8);
        fix  = ($urandom_range(0, 3) == 0);
      end
      pipe[d][StSc] = empty_op();
      if (take) pipe[d][StSc] = new_op(d, fix);

      // Now and then the entry of a check-only record in EX is granted again
      if (take && !fix && pipe[d][StEx].check && $urandom_range(0, 1) == 0)
        pipe[d][StSc].idx = pipe[d][StEx].idx;

      // A partition never grants an entry of a flushed thread or one whose
      // shadow meets the cancel of the select cycle.
      if (take && (flushed(pipe[d][StSc]) || |(pipe[d][StSc].shadow & rpl_all_cancel))) begin
        pipe[d][StSc] = empty_op();
        take = 1'b0;
      end
      sel_fix_q[d] = take && fix;

      // Producers of the new op: R2 results enter EX now, R1 results next cycle
      for (int s = 0; s < 2; s++) begin
        op_t sc = pipe[d][StSc];
        int  w = src_port(d, s);
        if (!sc.valid || (s == 1 && sc.mirror)) continue;
        if (sc.kind[s] == KindR2) slot_ex[w] = '{valid: 1'b1, tag: sc.tag[s], data: sc.src[s]};
        if (sc.kind[s] == KindR1)
          slot_pending[w] = '{valid: 1'b1, tag: sc.tag[s], data: sc.src[s]};
      end

      sel[d]            = '0;
      sel[d].valid      = pipe[d][StSc].valid;
      sel[d].idx        = pipe[d][StSc].idx;
      sel[d].src1_tag   = pipe[d][StSc].tag[0];
      sel[d].src2_tag   = pipe[d][StSc].tag[1];
      sel[d].dest_tag   = pipe[d][StSc].dest_tag;
      sel[d].rob_idx    = pipe[d][StSc].rob_idx;
      sel[d].part       = pipe[d][StSc].part;
      sel[d].br_mask    = pipe[d][StSc].br_mask;
      sel[d].shadow     = pipe[d][StSc].shadow;
      sel[d].kind.is_pc = uop_is_pc(pipe[d][StSc].uop);
      sel[d].fix        = pipe[d][StSc].fix;
      sel[d].src_fix    = pipe[d][StSc].src_fix;
      sel[d].src_spec   = pipe[d][StSc].src_spec;
      sel[d].src_scrubbed_once = pipe[d][StSc].src_once;
      sel[d].thread     = pipe[d][StSc].thread;

      // Payload and PC answer in RR, random when RR is empty
      if (rr.valid && rr.alive) begin
        pld_data[d]            = '0;
        pld_data[d].uop        = rr.uop;
        pld_data[d].use_imm    = rr.use_imm;
        pld_data[d].imm        = rr.imm;
        pld_data[d].br_owner   = rr.br_owner;
        pld_data[d].br_tag     = rr.br_tag;
        pld_perr[d]            = rr.perr;
        pc_rsp[d].pc           = rr.pc;
        pc_rsp[d].pred_next_pc = rr.pred;
      end else begin
        pld_data[d]            = payload_t'(PAYLOAD_W'({$urandom, $urandom}));
        pld_data[d].uop        = alu_uops[$urandom_range(0, alu_uops.size()-1)];
        pld_perr[d]            = $urandom_range(0, 1);
        pc_rsp[d].pc           = random_word();
        pc_rsp[d].pred_next_pc = random_word();
      end

      // Register-file words and flags in the cycle after the read
      for (int s = 0; s < 2; s++) begin
        int port = 2 * AluId[d] + s;
        if (rd.valid) begin
          prf_rd_data[port]    = rd.raw[s];
          prf_fixed_data[port] = rd.fixed[s];
          ecc[d][s].single_bit = rd.single_bit[s];
          ecc[d][s].double_bit = rd.double_bit[s];
          syndrome[d][s]       = rd.syndrome[s];
        end else begin
          prf_rd_data[port]    = random_word();
          prf_fixed_data[port] = random_word();
          ecc[d][s].single_bit = $urandom_range(0, 1);
          ecc[d][s].double_bit = $urandom_range(0, 1);
          syndrome[d][s]       = ecc_t'($urandom);
        end
      end
    end

    // Unrelated results on the other write ports
    for (int n = 0; n < NumNoise; n++) begin
      int w = noise_port(n);
      slot_ex[w] = '0;
      if ($urandom_range(0, 1) == 0) begin
        slot_ex[w].valid = 1'b1;
        slot_ex[w].tag =
            preg_t'(NoiseTagFirst + n * NoiseTagCount + $urandom_range(0, NoiseTagCount - 1));
        slot_ex[w].data = random_word();
        // Ports that can write the FP file also carry FP registers whose
        // index can equal that of an integer source, which no operand may take.
        if ((w == BUS_FPU || w == BUS_LD0 || w == BUS_LD1) && $urandom_range(0, 1) == 0) begin
          slot_ex[w].tag = fp_tag(preg_idx_t'(1 + n * 16 + $urandom_range(0, 15)));
        end
      end
    end

    for (int w = 0; w < NUM_WR; w++) begin
      byp_wb_ex[w].valid = slot_ex[w].valid;
      byp_wb_ex[w].tag   = slot_ex[w].tag;
      byp_wb_r1[w]       = '{valid: slot_r1[w].valid, tag: slot_r1[w].tag, data: slot_r1[w].data};
      byp_wb_r2[w]       = '{valid: slot_r2[w].valid, tag: slot_r2[w].tag, data: slot_r2[w].data};
      if (w < NUM_ALU) byp_r1_copy[w] = {NumR1Copies{byp_wb_r1[w]}};
    end
    for (int r = 0; r < NUM_RD; r++) begin
      if (r / 2 != AluId[0] && r / 2 != AluId[1]) begin
        prf_rd_data[r]    = random_word();
        prf_fixed_data[r] = random_word();
      end
    end
  endtask

  // EXPECTED OUTPUTS
  task automatic check_outputs();
    for (int d = 0; d < NumDut; d++) begin
      op_t sc = pipe[d][StSc];
      op_t rr = pipe[d][StRr];
      op_t rc = pipe[d][StRc];
      op_t ex = pipe[d][StEx];
      op_t r1 = pipe[d][StR1];
      op_t r2 = pipe[d][StR2];
      bit ex_live = ex.valid && ex.alive && !dies(ex);
      bit ex_in = ex.valid && ex.alive;
      bit r1_in = r1.valid && r1.alive;
      bit r1_done = r1_in && !dies(r1) && !op_replay(r1);
      bit r1_revert = r1_in && op_replay(
          r1
      ) && !flushed(
          r1
      ) && !(|(r1.br_mask & rcv_all_kill_mask));
      bit r1_check = r1.valid && r1.check && (check_found(r1) != 2'b00);
      bit r1_regrant = rr.valid && (rr.idx == r1.idx);
      bit r1_check_due = r1_check && !r1_regrant;
      bit r1_check_revert = r1_check_due && !flushed(r1) && !(|(r1.br_mask & rcv_all_kill_mask));
      bit exp_br;
      bit exp_err;
      err_event_t exp_event;

      // SC and RR
      if (pc_req[d].valid !== (d == 0 && sc.valid && uop_is_pc(sc.uop)))
        fail($sformatf("alu%0d pc request valid", d));
      if (pc_req[d].valid && pc_req[d].rob_idx !== sc.rob_idx)
        fail($sformatf("alu%0d pc request rob index", d));
      if (rr.valid && rr.alive) begin
        if (pld_idx[d] !== rr.idx) fail($sformatf("alu%0d payload index", d));
        if (!rd_req[d][0].valid || rd_req[d][0].tag !== rr.tag[0] ||
            !rd_req[d][1].valid || rd_req[d][1].tag !== rr.tag[1])
          fail($sformatf("alu%0d register read request", d));
        if (byp_fix[d] !== {2{rr.fix}}) fail($sformatf("alu%0d corrected read to the bypass", d));
      end else if (rd_req[d][0].valid || rd_req[d][1].valid || byp_fix[d] !== 2'b00) begin
        fail($sformatf("alu%0d read request without an op", d));
      end

      // EX
      // The early tag ignores kill, flush and cancel of its own cycle
      if (wb_ex[d].valid !== (ex_in && ex.dest_tag != 0)) fail($sformatf("alu%0d wb_ex valid", d));
      if (wb_ex[d].valid && wb_ex[d].tag !== ex.dest_tag) fail($sformatf("alu%0d wb_ex tag", d));
      if (ex_live && ex.fix && rc.valid && rc.alive && rc.fix) seen["fix back to back"]++;

      // R1
      if (cmp[d].valid !== r1_done) begin
        fail($sformatf(
             "alu%0d completion valid %0b, expected %0b (%s fix %0b)",
             d,
             cmp[d].valid,
             r1_done,
             r1.uop.name(),
             r1.fix
             ));
      end else if (r1_done) begin
        xdata_t expect_data = op_mcheck(r1) ? '0 : ref_result(r1);
        if (cmp[d].rob_idx !== r1.rob_idx || cmp[d].part !== r1.part ||
            cmp[d].dest_tag !== r1.dest_tag || cmp[d].mcheck !== op_mcheck(
                r1
            ))
          fail($sformatf("alu%0d completion fields", d));
        if (cmp[d].data !== expect_data)
          fail($sformatf(
               "alu%0d %s fix %0b %h %h imm %h: got %h, expected %h",
               d,
               r1.uop.name(),
               r1.fix,
               r1.src[0],
               r1.src[1],
               r1.imm,
               cmp[d].data,
               expect_data
               ));
        if (!op_mcheck(r1)) begin
          bit [1:0] single = checked_sources(r1) & r1.single_bit;
          if (r1.fix) fix_uop_done[r1.uop]++;
          else uop_done[r1.uop]++;
          for (int s = 0; s < 2; s++) begin
            if (r1.kind[s] == KindR1) seen["operand R1"]++;
            if (r1.kind[s] == KindR2) seen["operand R2"]++;
          end
          if (r1.fix) begin
            seen["fix completed"]++;
            if (|single) seen["fix single ignored"]++;
            for (int s = 0; s < 2; s++) begin
              if (single[1-s] && r1.kind[s] == KindR1) seen["fix R1 beside corrected"]++;
              if (single[1-s] && r1.kind[s] == KindR2) seen["fix R2 beside corrected"]++;
            end
          end
        end
      end
      // The write ignores kill and flush of its own cycle, but not a cancel
      if (wb_r1[d].valid !== r1_writes(r1)) fail($sformatf("alu%0d wb_r1 valid", d));
      if (wb_r1[d].valid && (wb_r1[d].tag !== r1.dest_tag || wb_r1[d].data !== (op_mcheck(
              r1
          ) ? '0 : ref_result(
              r1
          ))))
        fail($sformatf("alu%0d wb_r1 fields", d));
      for (int k = 0; k < NumR1Copies; k++) begin
        if (r1_copy[d][k].valid !== r1_writes(r1)) fail($sformatf("alu%0d R1 copy %0d valid", d, k));
        if (r1_copy[d][k].valid && (r1_copy[d][k].tag !== r1.dest_tag ||
                                    r1_copy[d][k].data !== (op_mcheck(r1) ? '0 : ref_result(r1))))
          fail($sformatf("alu%0d R1 copy %0d fields", d, k));
      end
      if (r1_writes(r1) && !r1_done) seen[{"R1 ", death_cause(r1), " write"}]++;
      if (r1_in && r1.dest_tag != 0 && !op_replay(r1) && |(r1.shadow & rpl_all_cancel))
        seen["R1 cancel no write"]++;
      if (release_ch[d][0].valid !== r1_done || (r1_done && release_ch[d][0].idx !== r1.idx))
        fail($sformatf("alu%0d release", d));
      if (revert_ch[d][0].valid !== r1_revert) fail($sformatf("alu%0d revert valid", d));
      if (r1_revert) begin
        bit [1:0] flipped = (checked_sources(r1) & r1.single_bit);
        bit [1:0] kept = flipped & ~scrub_dropped(r1);
        if (revert_ch[d][0].idx !== r1.idx || revert_ch[d][0].fix !== kept)
          fail($sformatf("alu%0d revert fields: fix %b, expected %b (flipped %b, spent %b)", d,
                         revert_ch[d][0].fix, kept, flipped, r1.src_once));
        seen["revert"]++;
        if (flipped == 2'b11) seen["revert both sources"]++;
        if (kept != flipped) seen["revert drops a fix bit after its scrub"]++;
        for (int s = 0; s < 2; s++) begin
          if (flipped[s] && r1.src_once[s] && scrub_notice[0].valid &&
              scrub_notice[0].tag == r1.tag[s])
            seen["revert keeps a spent fix bit in the scrub write cycle"]++;
          if (flipped[s] && r1.src_once[s] && scrub_notice[1].valid &&
              scrub_notice[1].tag == r1.tag[s])
            seen["revert keeps a spent fix bit after the scrub write"]++;
        end
      end
      if (release_ch[d][1].valid) fail($sformatf("alu%0d release channel 1", d));

      // Check-only record, dropped when RR holds a new grant of its entry
      if (r1_check_due !== hold_ch[d].valid || (r1_check_due && hold_ch[d].idx !== r1.idx))
        fail($sformatf("alu%0d hold of a check", d));
      if (revert_ch[d][1].valid !== r1_check_revert) fail($sformatf("alu%0d check revert valid", d));
      if (r1_check_revert && (revert_ch[d][1].idx !== r1.idx ||
                              revert_ch[d][1].fix !== (check_found(r1) & ~scrub_dropped(r1))))
        fail($sformatf("alu%0d check revert fields", d));
      if (r1_check_revert && (check_found(r1) & scrub_dropped(r1)) != 2'b00)
        seen["check drops a fix bit after its scrub"]++;
      if (r1_check_revert && (check_found(r1) & r1.src_once & scrub_named(r1)) != 2'b00)
        seen["check keeps a spent fix bit after its scrub"]++;
      if (r1_check) begin
        seen[r1.check_in_rr ? "check squashed in RR" : "check squashed in EX"]++;
        if (r1_regrant) seen["check entry granted again"]++;
        if (r1_check_due && !r1_check_revert) seen["check killed or flushed in R1"]++;
        if (check_found(r1) == 2'b11) seen["check two sources"]++;
        if (op_mcheck(r1)) seen["check beside double or parity"]++;
      end
      if (r1.valid && r1.check && (checked_sources(r1) & r1.src_spec & r1.single_bit) != 2'b00) begin
        seen["check leaves out a speculative source"]++;
      end
      if (r1_in && dies(r1)) seen[{"R1 ", death_cause(r1)}]++;

      exp_br = d == 0 && r1_in && r1.br_owner && !op_mcheck(r1) && !op_replay(r1);
      if (br_result[d].valid !== exp_br) begin
        fail($sformatf("alu%0d branch result valid (fix %0b)", d, r1.fix));
      end else if (exp_br) begin
        bit     taken = ref_taken(r1);
        xdata_t next_pc = ref_next_pc(r1);
        string  name = (next_pc != r1.pred) ? "mispredict" : "predicted";
        if (br_result[d].taken !== taken || br_result[d].next_pc !== next_pc ||
            br_result[d].mispredict !== (next_pc != r1.pred) ||
            br_result[d].rob_idx !== r1.rob_idx || br_result[d].br_tag !== r1.br_tag ||
            br_result[d].br_mask !== r1.br_mask || br_result[d].shadow !== r1.shadow)
          fail($sformatf(
               "alu%0d branch %s fix %0b pc %h imm %h: taken %0b next %h, expected %0b %h",
               d,
               r1.uop.name(),
               r1.fix,
               r1.pc,
               r1.imm,
               br_result[d].taken,
               br_result[d].next_pc,
               taken,
               next_pc
               ));
        seen[name]++;
        if (r1.fix) seen[{"fix ", name}]++;
      end

      exp_err = (r1_in && op_event(r1)) || r1_check_due;
      if (err[d].valid !== exp_err) begin
        fail($sformatf("alu%0d error event valid (fix %0b check %0b)", d, r1.fix, r1.check));
      end else if (exp_err) begin
        exp_event = r1_check_due ? expected_check_event(r1) : expected_event(r1);
        if (err[d].kind !== exp_event.kind || err[d].idx !== r1.idx ||
            err[d].rob_idx !== r1.rob_idx || err[d].part !== part_idx_t'(AluId[d]))
          fail($sformatf("alu%0d error event fields", d));
        if ((!r1.perr || r1_check_due) &&
            (err[d].tag !== exp_event.tag || err[d].syndrome !== exp_event.syndrome))
          fail($sformatf("alu%0d error event register", d));
        if (r1.perr && !r1_check_due && (err[d].tag !== '0 || err[d].syndrome !== '0))
          fail($sformatf("alu%0d parity event names a register", d));
        if (err[d].replay !== exp_event.replay)
          fail($sformatf("alu%0d error event replay (fix %0b)", d, r1.fix));
        if (err[d].single_valid !== exp_event.single_valid)
          fail($sformatf(
               "alu%0d error event names %b, expected %b (fix %0b src_fix %b)",
               d,
               err[d].single_valid,
               exp_event.single_valid,
               r1.fix,
               r1.src_fix
               ));
        for (int s = 0; s < 2; s++) begin
          if (exp_event.single_valid[s] && (err[d].single_tag[s] !== exp_event.single_tag[s] ||
                                            err[d].single_syndrome[s] !==
                                            exp_event.single_syndrome[s]))
            fail($sformatf("alu%0d error event single register %0d", d, s));
        end
        if (exp_event.single_valid == 2'b11) begin
          seen["two registers named"]++;
          if (exp_event.kind == ERR_PARITY) seen["parity with two singles"]++;
        end
        if (|exp_event.single_valid && exp_event.kind == ERR_ECC_DOUBLE)
          seen["single beside double"]++;
        if (r1.fix) begin
          bit [1:0] single = checked_sources(r1) & r1.single_bit & ~r1.double_bit;
          if (|(exp_event.single_valid & ~r1.src_fix)) seen["fix new single named"]++;
          if (|(single & r1.src_fix)) seen["fix flipped source not named"]++;
          if (|(exp_event.single_valid & ~r1.src_fix) && |(single & r1.src_fix))
            seen["fix new single beside flipped source"]++;
        end
        seen[exp_event.kind.name()]++;
        if (r1.fix) seen[{"fix ", exp_event.kind.name()}]++;
      end

      // R2
      if (wb_r2[d].valid !== (r2.valid && r2.wrote)) fail($sformatf("alu%0d wb_r2 valid", d));
      if (wb_r2[d].valid && (wb_r2[d].tag !== r2.dest_tag || wb_r2[d].data !== r2.wdata))
        fail($sformatf("alu%0d wb_r2 fields", d));

      if (!port_open[d].any_open || port_open[d].mul_open || port_open[d].mul_fix_open ||
          port_open[d].div_open || port_open[d].load_open)
        fail($sformatf("alu%0d port conditions", d));

      // Squashes seen in the earlier stages
      if (sc.valid && dies(sc)) seen[{"SC ", death_cause(sc)}]++;
      if (sc.valid && !flushed(sc) && |(sc.br_mask & rcv_all_kill_mask)) begin
        if (sc.br_owner) seen["SC kill of a branch owner"]++;
        if (sc.fix) seen["SC kill of a corrected op"]++;
      end
      if (rr.valid && rr.alive && dies(rr)) seen[{"RR ", death_cause(rr)}]++;
      if (rc.valid && rc.alive && dies(rc)) begin
        seen[{"RC ", death_cause(rc)}]++;
        if (rc.br_owner && death_cause(rc) == "kill") seen["fix branch killed in RC"]++;
      end
      if (ex.valid && ex.alive && dies(ex)) seen[{"EX ", death_cause(ex)}]++;
    end
  endtask

  // THREADS
  // An op selected no later than a flush of its own thread must never be seen
  // after that cycle, except as the R2 copy of a write made in the flush cycle.
  function automatic bit gone(op_t op);
    return op.valid && flush_cycle[op.thread] >= op.sel_cycle && flush_cycle[op.thread] < cycle;
  endfunction

  function automatic bit one_thread_flush();
    return NUM_THREADS > 1 && rob_all_flush != '0 && rob_all_flush != '1;
  endfunction

  task automatic check_threads();
    string stage_name[Stages] = '{"SC", "RR", "RC", "EX", "R1", "R2"};
    bit flushed_in[Stages];
    bit other_in[Stages];

    for (int d = 0; d < NumDut; d++) begin
      op_t sc = pipe[d][StSc];
      op_t rr = pipe[d][StRr];
      op_t ex = pipe[d][StEx];
      op_t r1 = pipe[d][StR1];

      // Thread of every record that leaves
      if (pc_req[d].valid && pc_req[d].thread !== sc.thread)
        fail($sformatf("alu%0d pc request thread", d));
      if (cmp[d].valid && cmp[d].thread !== r1.thread)
        fail($sformatf("alu%0d completion thread", d));
      if (br_result[d].valid && br_result[d].thread !== r1.thread)
        fail($sformatf("alu%0d branch result thread", d));
      if (err[d].valid && err[d].thread !== r1.thread)
        fail($sformatf("alu%0d error event thread", d));

      // Nothing of a flushed thread after its flush
      if ((cmp[d].valid || wb_r1[d].valid || br_result[d].valid || err[d].valid ||
           release_ch[d][0].valid || revert_ch[d][0].valid || revert_ch[d][1].valid ||
           hold_ch[d].valid) && gone(
              r1
          ))
        fail($sformatf("alu%0d R1 output of thread %0d after its flush", d, r1.thread));
      if (wb_ex[d].valid && gone(ex))
        fail($sformatf("alu%0d early tag of thread %0d after its flush", d, ex.thread));
      if ((rd_req[d][0].valid || rd_req[d][1].valid) && gone(rr))
        fail($sformatf("alu%0d register read of thread %0d after its flush", d, rr.thread));
      if (gone(r1) && r1.alive) fail($sformatf("alu%0d model kept a flushed op", d));
    end

    if (!one_thread_flush()) return;

    // The other thread beside a one-thread flush
    for (int stage = StSc; stage <= StR1; stage++) begin
      flushed_in[stage] = 1'b0;
      other_in[stage]   = 1'b0;
      for (int d = 0; d < NumDut; d++) begin
        op_t op = pipe[d][stage];
        if (op.valid && op.alive) begin
          if (flushed(op)) flushed_in[stage] = 1'b1;
          else other_in[stage] = 1'b1;
        end
      end
      if (flushed_in[stage] && other_in[stage])
        seen[{stage_name[stage], " one-thread flush beside the other thread"}]++;
    end

    for (int d = 0; d < NumDut; d++) begin
      op_t r1 = pipe[d][StR1];
      if (!r1.valid || !r1.alive || flushed(r1)) continue;
      if (cmp[d].valid) seen["other thread completes in a flush cycle"]++;
      if (wb_r1[d].valid) seen["other thread writes in a flush cycle"]++;
      if (br_result[d].valid) seen["other thread resolves in a flush cycle"]++;
      if (err[d].valid) seen["other thread error event in a flush cycle"]++;
      if (revert_ch[d][0].valid) seen["other thread reverts in a flush cycle"]++;
    end
    for (int d = 0; d < NumDut; d++) begin
      for (int stage = StSc; stage <= StR1; stage++) begin
        op_t op = pipe[d][stage];
        if (!op.valid || !op.alive || flushed(op)) continue;
        if (|(op.br_mask & rcv_all_kill_mask)) seen["other thread killed in a flush cycle"]++;
        else if (|(op.shadow & rpl_all_cancel)) seen["other thread cancelled in a flush cycle"]++;
        if (|(op.br_mask & rcv_all_clear_mask)) seen["other thread cleared in a flush cycle"]++;
        if (|(op.shadow & rpl_all_confirm)) seen["other thread confirmed in a flush cycle"]++;
      end
    end
  endtask

  // MODEL ADVANCE
  function automatic op_t pass_stage(op_t op);
    if (op.valid && op.alive && dies(op)) op.alive = 1'b0;
    op.br_mask &= ~rcv_all_clear_mask;
    op.shadow &= ~rpl_all_confirm;
    return op;
  endfunction

  // Out of RR and EX a plain op that a cancel alone removes goes on as a
  // check-only record, and a check-only record goes on unless it is killed or flushed.
  function automatic op_t pass_checked(op_t op, bit in_rr);
    bit kept = op.valid && !op.fix && !flushed(op) && !(|(op.br_mask & rcv_all_kill_mask));
    bit removed = kept && op.alive && |(op.shadow & rpl_all_cancel);
    bit check = kept && (op.check || removed);
    op = pass_stage(op);
    if (removed) op.check_in_rr = in_rr;
    op.check = check;
    return op;
  endfunction

  task automatic advance();
    for (int d = 0; d < NumDut; d++) begin
      op_t sc = pipe[d][StSc];
      op_t rr = pipe[d][StRr];
      op_t rc = pipe[d][StRc];
      op_t ex = pipe[d][StEx];
      op_t r1 = pipe[d][StR1];

      last_rd[d] = (rr.valid && rr.alive) ? rr : empty_op();

      r1.wrote = r1_writes(r1);
      r1.wdata = op_mcheck(r1) ? '0 : ref_result(r1);
      pipe[d][StR2] = r1;
      pipe[d][StR1] = pass_checked(ex, 1'b0);
      if (rc.valid) pipe[d][StEx] = pass_stage(rc);
      else if (rr.valid && !rr.fix) pipe[d][StEx] = pass_checked(rr, 1'b1);
      else pipe[d][StEx] = empty_op();
      pipe[d][StRc] = (rr.valid && rr.fix) ? pass_stage(rr) : empty_op();
      pipe[d][StRr] = pass_stage(sc);
      pipe[d][StSc] = empty_op();
    end
    for (int w = 0; w < NUM_WR; w++) begin
      slot_r2[w] = slot_r1[w];
      slot_r1[w] = slot_ex[w];
    end
  endtask

  task automatic clear_model();
    for (int d = 0; d < NumDut; d++) begin
      for (int stage = 0; stage < Stages; stage++) pipe[d][stage] = empty_op();
      last_rd[d]   = empty_op();
      sel_fix_q[d] = 1'b0;
    end
    for (int t = 0; t < NUM_THREADS; t++) flush_cycle[t] = -1;
    for (int w = 0; w < NUM_WR; w++) begin
      slot_pending[w] = '0;
      slot_ex[w]      = '0;
      slot_r1[w]      = '0;
      slot_r2[w]      = '0;
    end
  endtask

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("RN_TEST FAIL alu watchdog expired after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  // MAIN LOOP
  initial begin
    for (int value = UOP_ADD; value <= UOP_BGEU; value++) begin
      if (uop_is_pc(uop_e'(value))) pc_uops.push_back(uop_e'(value));
      else alu_uops.push_back(uop_e'(value));
    end
    byp_tag_next = 0;
    clear_model();
    quiet_controls();
    drive_ports(1'b0);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      #1;
      if (cycle == ResetCycle) begin
        // Reset in mid-traffic, then an op in the first cycle after it ends
        rst_n = 1'b0;
        clear_model();
        quiet_controls();
        drive_ports(1'b0);
        #1;
        for (int d = 0; d < NumDut; d++) begin
          if (cmp[d].valid || wb_r1[d].valid || wb_r2[d].valid || br_result[d].valid ||
              err[d].valid || revert_ch[d][0].valid || release_ch[d][0].valid || wb_ex[d].valid ||
              rd_req[d][0].valid || rd_req[d][1].valid || byp_fix[d] != 2'b00)
            fail($sformatf("alu%0d output valid during reset", d));
        end
        repeat (2) @(posedge clk);
        #1 rst_n = 1'b1;
        clear_model();
        seen["reset"]++;
      end
      drive_controls();
      drive_ports(1'b1);
      @(negedge clk);
      check_outputs();
      check_threads();
      advance();
    end

    foreach (alu_uops[i]) begin
      if (uop_done[alu_uops[i]] == 0) fail({"never completed: ", alu_uops[i].name()});
      if (fix_uop_done[alu_uops[i]] == 0) fail({"never completed corrected: ", alu_uops[i].name()});
    end
    foreach (pc_uops[i]) begin
      if (uop_done[pc_uops[i]] == 0) fail({"never completed: ", pc_uops[i].name()});
      if (fix_uop_done[pc_uops[i]] == 0) fail({"never completed corrected: ", pc_uops[i].name()});
    end
    if (NUM_THREADS > 1) begin
      foreach (stage_names[i])
      required_cases.push_back({stage_names[i], " one-thread flush beside the other thread"});
      foreach (other_cases[i])
      required_cases.push_back({"other thread ", other_cases[i], " in a flush cycle"});
    end
    foreach (seen[name]) $display("  %s: %0d", name, seen[name]);
    foreach (required_cases[i]) begin
      if (!seen.exists(required_cases[i])) fail({"case not reached: ", required_cases[i]});
    end

    if (errors == 0) $display("RN_TEST PASS alu");
    else $display("RN_TEST FAIL alu %0d mismatches", errors);
    if (errors != 0) $error("alu unit test failed");
    $finish;
  end

endmodule
