// Unit testbench of the branch and plain ALU ports.
module rn_alu_tb;
  import rn_pkg::*;

  localparam int NumDut = 2;  // 0: branch ALU, 1: plain ALU
  localparam int Cycles = 20000;
  localparam int ResetCycle = 9000;
  localparam int WatchdogCycles = Cycles + 1000;
  localparam int Stages = 5;  // SC, RR, EX, R1, R2
  localparam int StSc = 0;
  localparam int StRr = 1;
  localparam int StEx = 2;
  localparam int StR1 = 3;
  localparam int StR2 = 4;

  // MODEL RECORD
  typedef struct {
    bit        valid;
    bit        alive;
    uop_e      uop;
    bit        use_imm;
    bit [31:0] imm;
    xdata_t    src1;
    xdata_t    src2;
    preg_t     src1_tag;
    preg_t     src2_tag;
    preg_t     dest_tag;
    ent_idx_t  idx;
    rob_idx_t  rob_idx;
    bit        part;
    br_mask_t  br_mask;
    shadow_t   shadow;
    bit        br_owner;
    br_tag_t   br_tag;
    xdata_t    pc;
    xdata_t    pred;
    bit        perr;
    bit [1:0]  use_rf;
    bit [1:0]  single_bit;
    bit [1:0]  double_bit;
    ecc_t      syndrome[2];
    bit        wrote;
    xdata_t    wdata;
  } op_t;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  int                 cycle = 0;
  int                 errors = 0;

  // DUT SIGNALS
  logic               rob_all_flush;
  br_mask_t           rcv_all_kill_mask;
  br_mask_t           rcv_all_clear_mask;
  shadow_t            rpl_all_cancel;
  shadow_t            rpl_all_confirm;

  sel_t               sel                [NumDut];
  ent_idx_t           pld_idx            [NumDut];
  payload_t           pld_data           [NumDut];
  logic               pld_perr           [NumDut];
  rd_req_t      [1:0] rd_req             [NumDut];
  xdata_t       [1:0] operand            [NumDut];
  logic         [1:0] use_rf             [NumDut];
  ecc_flag_t    [1:0] ecc                [NumDut];
  ecc_t         [1:0] syndrome           [NumDut];
  pc_req_t            pc_req             [NumDut];
  pc_rsp_t            pc_rsp             [NumDut];
  br_result_t         br_result          [NumDut];
  tag_valid_t         wb_ex              [NumDut];
  wb_t                wb_r1              [NumDut];
  wb_t                wb_r2              [NumDut];
  cmp_t               cmp                [NumDut];
  port_open_t         port_open          [NumDut];
  ent_release_t [1:0] release_ch         [NumDut];
  ent_revert_t  [1:0] revert_ch          [NumDut];
  err_event_t         err                [NumDut];

  always #5 clk = !clk;

  for (genvar d = 0; d < NumDut; d++) begin : g_dut
    rn_alu #(
        .ALU_ID    (d == 0 ? 0 : 3),
        .HAS_BRANCH(d == 0)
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
        .byp_alu_operand   (operand[d]),
        .byp_alu_use_rf    (use_rf[d]),
        .prf_alu_ecc       (ecc[d]),
        .prf_alu_syndrome  (syndrome[d]),
        .alu_fe_pc_req     (pc_req[d]),
        .fe_alu_pc_rsp     (pc_rsp[d]),
        .alu_rcv_result    (br_result[d]),
        .alu_all_wb_ex     (wb_ex[d]),
        .alu_all_wb_r1     (wb_r1[d]),
        .alu_all_wb_r2     (wb_r2[d]),
        .alu_rob_cmp       (cmp[d]),
        .alu_prt_open      (port_open[d]),
        .alu_prt_release   (release_ch[d]),
        .alu_prt_revert    (revert_ch[d]),
        .alu_all_err       (err[d])
    );
  end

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
    return op.use_imm ? sext32(op.imm) : op.src2;
  endfunction

  function automatic xdata_t ref_result(op_t op);
    xdata_t a = op.src1;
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
      UOP_BEQ: return op.src1 == op.src2;
      UOP_BNE: return op.src1 != op.src2;
      UOP_BLT: return less_signed(op.src1, op.src2);
      UOP_BGE: return !less_signed(op.src1, op.src2);
      UOP_BLTU: return op.src1 < op.src2;
      UOP_BGEU: return op.src1 >= op.src2;
      UOP_JAL, UOP_JALR: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic xdata_t ref_next_pc(op_t op);
    xdata_t target;
    if (op.uop == UOP_JALR) begin
      target = op.src1 + sext32(op.imm);
      target[0] = 1'b0;
    end else begin
      target = op.pc + sext32(op.imm);
    end
    return ref_taken(op) ? target : op.pc + 64'd4;
  endfunction

  function automatic bit is_branch(uop_e uop);
    return uop inside {UOP_BEQ, UOP_BNE, UOP_BLT, UOP_BGE, UOP_BLTU, UOP_BGEU};
  endfunction

  // Machine check and replay follow the operand rules of the port.
  function automatic bit [1:0] checked_sources(op_t op);
    bit [1:0] checked;
    checked[0] = op.use_rf[0] && op.src1_tag != 0;
    checked[1] = op.use_rf[1] && op.src2_tag != 0 && !op.use_imm;
    return checked;
  endfunction

  function automatic bit op_mcheck(op_t op);
    return op.perr || |(checked_sources(op) & op.double_bit);
  endfunction

  function automatic bit op_replay(op_t op);
    return !op_mcheck(op) && |(checked_sources(op) & op.single_bit);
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
  uop_e pc_uops [$];

  function automatic xdata_t pick_value();
    int choice = $urandom_range(0, 3);
    if (choice == 0) return {$urandom, $urandom};
    if (choice == 1) return 64'($urandom_range(0, 70));
    return Edge[$urandom_range(0, 11)];
  endfunction

  function automatic preg_t pick_tag();
    if ($urandom_range(0, 7) == 0) return '0;
    return preg_t'($urandom_range(1, NUM_PREGS - 1));
  endfunction

  function automatic op_t new_op(bit allow_pc);
    op_t op;
    bit  pc_op = allow_pc && ($urandom_range(0, 2) == 0);
    op = '{uop: UOP_ADD, default: 0};
    op.valid = 1'b1;
    op.alive = 1'b1;
    op.uop = pc_op ? pc_uops[$urandom_range(0, pc_uops.size()-1)] :
        alu_uops[$urandom_range(0, alu_uops.size()-1)];
    op.src1_tag = pick_tag();
    op.src2_tag = pick_tag();
    op.use_imm = $urandom_range(0, 1);
    op.imm = ($urandom_range(0, 1) == 0) ? 32'(Edge[$urandom_range(0, 11)]) : $urandom;
    if (op.uop inside {UOP_AUIPC, UOP_JAL}) begin
      op.src1_tag = '0;
      op.src2_tag = '0;
    end
    if (op.uop == UOP_JALR) op.use_imm = 1'b1;
    if (is_branch(op.uop)) op.use_imm = 1'b0;
    if (op.use_imm) op.src2_tag = '0;
    op.src1 = (op.src1_tag == 0) ? '0 : pick_value();
    op.src2 = (op.src2_tag == 0) ? '0 : pick_value();
    if (is_branch(op.uop) && $urandom_range(0, 3) == 0) op.src2 = op.src1;
    op.dest_tag = is_branch(op.uop) ? '0 : pick_tag();
    op.idx      = ent_idx_t'($urandom_range(0, ALU_ENTRIES - 1));
    op.rob_idx  = rob_idx_t'($urandom);
    op.part     = $urandom_range(0, 1);
    op.br_mask  = br_mask_t'($urandom) & br_mask_t'($urandom);
    op.shadow   = shadow_t'($urandom) & shadow_t'($urandom) & shadow_t'($urandom);
    op.br_owner = pc_op && (is_branch(op.uop) || $urandom_range(0, 1) == 0);
    op.br_tag   = br_tag_t'($urandom);
    op.pc       = {$urandom, $urandom} & ~64'd1;
    op.pred     = ($urandom_range(0, 1) == 0) ? ref_next_pc(op) : {$urandom, $urandom};
    if ($urandom_range(0, 5) == 0) op.pred = op.pc + 64'd4;
    op.perr = ($urandom_range(0, 39) == 0);
    for (int src = 0; src < 2; src++) begin
      op.use_rf[src] = $urandom_range(0, 1);
      op.single_bit[src] = ($urandom_range(0, 11) == 0);
      op.double_bit[src] = ($urandom_range(0, 29) == 0);
      op.syndrome[src] = ecc_t'($urandom);
    end
    return op;
  endfunction

  // MODEL STATE
  op_t pipe[NumDut][Stages];

  // Coverage of the required cases, each must be seen at least once.
  int uop_done[uop_e];
  int squash_seen[string];
  string required_cases[$] = '{
      "SC flush",
      "SC kill",
      "SC cancel",
      "RR flush",
      "RR kill",
      "RR cancel",
      "EX flush",
      "EX kill",
      "EX cancel",
      "R1 flush",
      "R1 kill",
      "R1 cancel",
      "revert",
      "mispredict",
      "predicted",
      "ERR_ECC_SINGLE",
      "ERR_ECC_DOUBLE",
      "ERR_PARITY",
      "reset"
  };

  function automatic bit dies(op_t op);
    return rob_all_flush || |(op.br_mask & rcv_all_kill_mask) || |(op.shadow & rpl_all_cancel);
  endfunction

  function automatic string death_cause(op_t op);
    if (rob_all_flush) return "flush";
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
    if ($urandom_range(0, 5) == 0) clear = br_mask_t'($urandom) & ~kill;
    if ($urandom_range(0, 9) == 0) cancel[$urandom_range(0, SHADOW_W-1)] = 1'b1;
    if ($urandom_range(0, 3) == 0) confirm = shadow_t'($urandom) & ~cancel;
    rob_all_flush      = ($urandom_range(0, 79) == 0);
    rcv_all_kill_mask  = kill;
    rcv_all_clear_mask = clear;
    rpl_all_cancel     = cancel;
    rpl_all_confirm    = confirm;
  endtask

  task automatic quiet_controls();
    rob_all_flush      = 1'b0;
    rcv_all_kill_mask  = '0;
    rcv_all_clear_mask = '0;
    rpl_all_cancel     = '0;
    rpl_all_confirm    = '0;
  endtask

  // Inputs of each stage come from the model record in that stage.
  task automatic drive_ports(bit issue);
    for (int d = 0; d < NumDut; d++) begin
      op_t rr = pipe[d][StRr];
      op_t ex = pipe[d][StEx];
      pipe[d][StSc] = '{uop: UOP_ADD, default: 0};
      if (issue && $urandom_range(0, 9) < 8) pipe[d][StSc] = new_op(d == 0);
      sel[d]                 = '0;
      sel[d].valid           = pipe[d][StSc].valid;
      sel[d].idx             = pipe[d][StSc].idx;
      sel[d].src1_tag        = pipe[d][StSc].src1_tag;
      sel[d].src2_tag        = pipe[d][StSc].src2_tag;
      sel[d].dest_tag        = pipe[d][StSc].dest_tag;
      sel[d].rob_idx         = pipe[d][StSc].rob_idx;
      sel[d].part            = pipe[d][StSc].part;
      sel[d].br_mask         = pipe[d][StSc].br_mask;
      sel[d].shadow          = pipe[d][StSc].shadow;
      sel[d].kind.is_pc      = uop_is_pc(pipe[d][StSc].uop);

      pld_data[d]            = '0;
      pld_data[d].uop        = rr.uop;
      pld_data[d].use_imm    = rr.use_imm;
      pld_data[d].imm        = rr.imm;
      pld_data[d].br_owner   = rr.br_owner;
      pld_data[d].br_tag     = rr.br_tag;
      pld_perr[d]            = rr.perr;
      pc_rsp[d].pc           = rr.pc;
      pc_rsp[d].pred_next_pc = rr.pred;

      for (int src = 0; src < 2; src++) begin
        operand[d][src]        = (src == 0) ? ex.src1 : ex.src2;
        use_rf[d][src]         = ex.use_rf[src];
        ecc[d][src].single_bit = ex.single_bit[src];
        ecc[d][src].double_bit = ex.double_bit[src];
        syndrome[d][src]       = ex.syndrome[src];
      end
    end
  endtask

  // EXPECTED OUTPUTS
  task automatic check_outputs();
    for (int d = 0; d < NumDut; d++) begin
      op_t sc = pipe[d][StSc];
      op_t rr = pipe[d][StRr];
      op_t ex = pipe[d][StEx];
      op_t r1 = pipe[d][StR1];
      op_t r2 = pipe[d][StR2];
      bit ex_live = ex.valid && ex.alive && !dies(ex);
      bit r1_in = r1.valid && r1.alive;
      bit r1_done = r1_in && !dies(r1) && !op_replay(r1);
      bit r1_revert = r1_in && op_replay(
          r1
      ) && !rob_all_flush && !(|(r1.br_mask & rcv_all_kill_mask));
      bit exp_br;
      bit exp_err;
      err_kind_e kind;
      bit err_src;
      bit exp_second;

      // SC and RR
      if (pc_req[d].valid !== (d == 0 && sc.valid && uop_is_pc(sc.uop)))
        fail($sformatf("alu%0d pc request valid", d));
      if (pc_req[d].valid && pc_req[d].rob_idx !== sc.rob_idx)
        fail($sformatf("alu%0d pc request rob index", d));
      if (rr.valid && rr.alive) begin
        if (pld_idx[d] !== rr.idx) fail($sformatf("alu%0d payload index", d));
        if (!rd_req[d][0].valid || rd_req[d][0].tag !== rr.src1_tag ||
            !rd_req[d][1].valid || rd_req[d][1].tag !== rr.src2_tag)
          fail($sformatf("alu%0d register read request", d));
      end else if (rd_req[d][0].valid || rd_req[d][1].valid) begin
        fail($sformatf("alu%0d read request without an op", d));
      end

      // EX
      if (wb_ex[d].valid !== (ex_live && ex.dest_tag != 0))
        fail($sformatf("alu%0d wb_ex valid", d));
      if (wb_ex[d].valid && wb_ex[d].tag !== ex.dest_tag) fail($sformatf("alu%0d wb_ex tag", d));

      // R1
      if (cmp[d].valid !== r1_done) begin
        fail($sformatf(
             "alu%0d completion valid %0b, expected %0b (%s)",
             d,
             cmp[d].valid,
             r1_done,
             r1.uop.name()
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
               "alu%0d %s %h %h imm %h: got %h, expected %h",
               d,
               r1.uop.name(),
               r1.src1,
               r1.src2,
               r1.imm,
               cmp[d].data,
               expect_data
               ));
        if (!op_mcheck(r1)) uop_done[r1.uop]++;
      end
      if (wb_r1[d].valid !== (r1_done && r1.dest_tag != 0))
        fail($sformatf("alu%0d wb_r1 valid", d));
      if (wb_r1[d].valid && (wb_r1[d].tag !== r1.dest_tag || wb_r1[d].data !== cmp[d].data))
        fail($sformatf("alu%0d wb_r1 fields", d));
      if (release_ch[d][0].valid !== r1_done || (r1_done && release_ch[d][0].idx !== r1.idx))
        fail($sformatf("alu%0d release", d));
      if (revert_ch[d][0].valid !== r1_revert) fail($sformatf("alu%0d revert valid", d));
      if (r1_revert) begin
        bit [1:0] hold = (checked_sources(r1) & r1.single_bit);
        if (revert_ch[d][0].idx !== r1.idx || revert_ch[d][0].fix !== hold)
          fail($sformatf("alu%0d revert fields", d));
        squash_seen["revert"]++;
        if (hold == 2'b11) squash_seen["revert both sources"]++;
      end
      if (release_ch[d][1].valid || revert_ch[d][1].valid) fail($sformatf("alu%0d channel 1", d));
      if (r1_in && dies(r1)) squash_seen[{"R1 ", death_cause(r1)}]++;

      exp_br = d == 0 && r1_in && r1.br_owner && !op_mcheck(r1) && !op_replay(r1);
      if (br_result[d].valid !== exp_br) begin
        fail($sformatf("alu%0d branch result valid", d));
      end else if (exp_br) begin
        bit     taken = ref_taken(r1);
        xdata_t next_pc = ref_next_pc(r1);
        if (br_result[d].taken !== taken || br_result[d].next_pc !== next_pc ||
            br_result[d].mispredict !== (next_pc != r1.pred) ||
            br_result[d].rob_idx !== r1.rob_idx || br_result[d].br_tag !== r1.br_tag ||
            br_result[d].br_mask !== r1.br_mask || br_result[d].shadow !== r1.shadow)
          fail($sformatf(
               "alu%0d branch %s pc %h imm %h: taken %0b next %h",
               d,
               r1.uop.name(),
               r1.pc,
               r1.imm,
               br_result[d].taken,
               br_result[d].next_pc
               ));
        squash_seen[(next_pc!=r1.pred)?"mispredict" : "predicted"]++;
      end

      exp_err = r1_in && (op_mcheck(r1) || op_replay(r1));
      if (err[d].valid !== exp_err) begin
        fail($sformatf("alu%0d error event valid", d));
      end else if (exp_err) begin
        bit [1:0] checked = checked_sources(r1);
        kind = r1.perr ? ERR_PARITY : (op_mcheck(r1) ? ERR_ECC_DOUBLE : ERR_ECC_SINGLE);
        err_src = op_mcheck(r1) ? !(checked[0] && r1.double_bit[0]) :
            !(checked[0] && r1.single_bit[0]);
        if (err[d].kind !== kind || err[d].idx !== r1.idx || err[d].rob_idx !== r1.rob_idx ||
            err[d].part !== part_idx_t'(d == 0 ? 0 : 3))
          fail($sformatf("alu%0d error event fields", d));
        if (!r1.perr && (err[d].tag !== (err_src ? r1.src2_tag : r1.src1_tag) ||
                         err[d].syndrome !== r1.syndrome[err_src]))
          fail($sformatf("alu%0d error event register", d));
        // Two single-bit errors in different registers name source 2 as well
        exp_second = op_replay(r1) && (&(checked & r1.single_bit)) && r1.src1_tag != r1.src2_tag;
        if (err[d].second_valid !== exp_second)
          fail($sformatf("alu%0d error event second valid", d));
        else if (exp_second && (err[d].second_tag !== r1.src2_tag ||
                                err[d].second_syndrome !== r1.syndrome[1]))
          fail($sformatf("alu%0d error event second register", d));
        if (exp_second) squash_seen["second register"]++;
        squash_seen[kind.name()]++;
      end

      // R2
      if (wb_r2[d].valid !== (r2.valid && r2.wrote)) fail($sformatf("alu%0d wb_r2 valid", d));
      if (wb_r2[d].valid && (wb_r2[d].tag !== r2.dest_tag || wb_r2[d].data !== r2.wdata))
        fail($sformatf("alu%0d wb_r2 fields", d));

      if (!port_open[d].any_open || port_open[d].mul_open || port_open[d].div_open ||
          port_open[d].load_open)
        fail($sformatf("alu%0d port conditions", d));

      // Record squashes seen in the earlier stages
      if (sc.valid && dies(sc)) squash_seen[{"SC ", death_cause(sc)}]++;
      if (rr.valid && rr.alive && dies(rr)) squash_seen[{"RR ", death_cause(rr)}]++;
      if (ex.valid && ex.alive && dies(ex)) squash_seen[{"EX ", death_cause(ex)}]++;
    end
  endtask

  // MODEL ADVANCE
  task automatic advance();
    for (int d = 0; d < NumDut; d++) begin
      op_t r1 = pipe[d][StR1];
      r1.wrote = r1.valid && r1.alive && !dies(r1) && !op_replay(r1) && r1.dest_tag != 0;
      r1.wdata = op_mcheck(r1) ? '0 : ref_result(r1);
      pipe[d][StR2] = r1;
      for (int stage = StR1; stage > StSc; stage--) begin
        op_t op = pipe[d][stage-1];
        if (op.valid && op.alive && dies(op)) op.alive = 1'b0;
        op.br_mask &= ~rcv_all_clear_mask;
        op.shadow &= ~rpl_all_confirm;
        pipe[d][stage] = op;
      end
      pipe[d][StSc] = '{uop: UOP_ADD, default: 0};
    end
  endtask

  task automatic clear_model();
    for (int d = 0; d < NumDut; d++) begin
      for (int stage = 0; stage < Stages; stage++) pipe[d][stage] = '{uop: UOP_ADD, default: 0};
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
              err[d].valid || revert_ch[d][0].valid || release_ch[d][0].valid || wb_ex[d].valid)
            fail($sformatf("alu%0d output valid during reset", d));
        end
        repeat (2) @(posedge clk);
        #1 rst_n = 1'b1;
        squash_seen["reset"]++;
      end
      drive_controls();
      drive_ports(1'b1);
      @(negedge clk);
      check_outputs();
      advance();
    end

    foreach (alu_uops[i])
    if (uop_done[alu_uops[i]] == 0) fail({"never completed: ", alu_uops[i].name()});
    foreach (pc_uops[i])
    if (uop_done[pc_uops[i]] == 0) fail({"never completed: ", pc_uops[i].name()});
    foreach (squash_seen[name]) $display("  %s: %0d", name, squash_seen[name]);
    foreach (required_cases[i]) begin
      if (!squash_seen.exists(required_cases[i])) fail({"case not reached: ", required_cases[i]});
    end

    if (errors == 0) $display("RN_TEST PASS alu");
    else $display("RN_TEST FAIL alu %0d mismatches", errors);
    if (errors != 0) $error("alu unit test failed");
    $finish;
  end

endmodule
