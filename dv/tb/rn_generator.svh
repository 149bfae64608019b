// INSTRUCTION GENERATOR
class rn_generator;
  rn_book book;
  rn_knobs knobs;
  rn_instr directed[$];
  bit random_enable;
  int unsigned random_limit;
  int unsigned random_count;

  int depth[NUM_ARCH];  // x0 to x31, then f0 to f31
  int written_at[NUM_ARCH];
  int recent[$];
  int recent_fp[$];  // FP registers, by their own number
  int unsigned instr_count;
  rn_instr edge_sequence[$];

  // Set by a test: registers random code must not read, and op classes it
  // must not produce for a while
  bit blocked_source[NUM_ARCH];
  bit hold_class[5];

  localparam uop_e ALU_OPS[15] = '{
      UOP_ADD,
      UOP_SUB,
      UOP_SLL,
      UOP_SLT,
      UOP_SLTU,
      UOP_XOR,
      UOP_SRL,
      UOP_SRA,
      UOP_OR,
      UOP_AND,
      UOP_ADDW,
      UOP_SUBW,
      UOP_SLLW,
      UOP_SRLW,
      UOP_SRAW
  };
  localparam uop_e BRANCH_OPS[6] = '{UOP_BEQ, UOP_BNE, UOP_BLT, UOP_BGE, UOP_BLTU, UOP_BGEU};
  localparam uop_e MUL_OPS[5] = '{UOP_MUL, UOP_MULH, UOP_MULHSU, UOP_MULHU, UOP_MULW};
  localparam uop_e DIV_OPS[8] = '{
      UOP_DIV,
      UOP_DIVU,
      UOP_REM,
      UOP_REMU,
      UOP_DIVW,
      UOP_DIVUW,
      UOP_REMW,
      UOP_REMUW
  };
  localparam uop_e LOAD_OPS[7] = '{UOP_LB, UOP_LH, UOP_LW, UOP_LD, UOP_LBU, UOP_LHU, UOP_LWU};
  localparam uop_e STORE_OPS[4] = '{UOP_SB, UOP_SH, UOP_SW, UOP_SD};
  localparam uop_e FMA_OPS[4] = '{UOP_FMADD, UOP_FMSUB, UOP_FNMSUB, UOP_FNMADD};
  localparam uop_e FP_ARITH_OPS[3] = '{UOP_FADD, UOP_FSUB, UOP_FMUL};
  localparam uop_e FP_SHORT_OPS[11] = '{
      UOP_FSGNJ,
      UOP_FSGNJN,
      UOP_FSGNJX,
      UOP_FMIN,
      UOP_FMAX,
      UOP_FEQ,
      UOP_FLT,
      UOP_FLE,
      UOP_FCLASS,
      UOP_FMV_X_F,
      UOP_FMV_F_X
  };
  localparam uop_e FP_CVT_OPS[9] = '{
      UOP_FCVT_W_F,
      UOP_FCVT_WU_F,
      UOP_FCVT_L_F,
      UOP_FCVT_LU_F,
      UOP_FCVT_F_W,
      UOP_FCVT_F_WU,
      UOP_FCVT_F_L,
      UOP_FCVT_F_LU,
      UOP_FCVT_F_F
  };
  localparam xdata_t EDGE_VALUES[10] = '{
      64'd0,
      64'd1,
      '1,
      64'h8000_0000_0000_0000,
      64'h7fff_ffff_ffff_ffff,
      64'hffff_ffff_8000_0000,
      64'h0000_0000_7fff_ffff,
      64'h0000_0000_8000_0000,
      64'h0000_0000_ffff_ffff,
      64'h0000_0001_0000_0000
  };

  function new(rn_book book, rn_knobs knobs);
    this.book  = book;
    this.knobs = knobs;
  endfunction

  function void reset();
    foreach (depth[i]) depth[i] = 0;
    foreach (written_at[i]) written_at[i] = -1000;
    recent.delete();
    recent_fp.delete();
    edge_sequence.delete();
    foreach (blocked_source[i]) blocked_source[i] = 1'b0;
    foreach (hold_class[i]) hold_class[i] = 1'b0;
  endfunction

  function bit done();
    return directed.size() == 0 && edge_sequence.size() == 0
        && (!random_enable || random_count >= random_limit);
  endfunction

  function rn_instr peek();
    if (directed.size() > 0) return directed[0];
    if (edge_sequence.size() > 0) return edge_sequence[0];
    if (!random_enable || random_count >= random_limit) return null;
    if (edge_sequence.size() == 0) make_random();
    return edge_sequence[0];
  endfunction

  function void drop_shadow();
    while (directed.size() > 0 && directed[0].shadow) void'(directed.pop_front());
  endfunction

  function void pop();
    if (directed.size() > 0) begin
      void'(directed.pop_front());
      return;
    end
    if (edge_sequence.size() > 0) begin
      if (edge_sequence[0].kind == ITEM_INSTR) random_count++;
      void'(edge_sequence.pop_front());
    end
  endfunction

  // Bookkeeping of dependence depth, called when an instruction is renamed
  function void note_renamed(rn_instr instr);
    int source_depth = 0;
    int dest = instr.dest_reg();
    instr_count++;
    for (int source = 0; source < MAX_SRC; source++)
    if (instr.source_reg(source) != 0 && effective_depth(instr.source_reg(source)) > source_depth)
      source_depth = effective_depth(instr.source_reg(source));
    if (dest != 0) begin
      depth[dest] = source_depth + 1;
      written_at[dest] = int'(instr_count);
      if (dest < FP_ARCH_BASE) begin
        recent.push_front(dest);
        if (recent.size() > 4) void'(recent.pop_back());
      end else begin
        recent_fp.push_front(dest - FP_ARCH_BASE);
        if (recent_fp.size() > 4) void'(recent_fp.pop_back());
      end
    end
  endfunction

  function int effective_depth(int reg_index);
    if (reg_index == 0 || int'(instr_count) - written_at[reg_index] > 64) return 0;
    return depth[reg_index];
  endfunction

  // RANDOM INSTRUCTIONS
  function int pick_source();
    int candidate;
    if (recent.size() > 0 && $urandom_range(99) < knobs.dep_pct) begin
      candidate = recent[$urandom_range(recent.size()-1)];
      if (effective_depth(candidate) < int'(knobs.chain_depth) && !blocked_source[candidate])
        return candidate;
    end
    for (int attempt = 0; attempt < 4; attempt++) begin
      candidate = $urandom_range(31);
      if (effective_depth(candidate) < int'(knobs.chain_depth) && !blocked_source[candidate])
        return candidate;
    end
    return 0;
  endfunction

  function int pick_dest();
    if ($urandom_range(99) < knobs.dest_zero_pct) return 0;
    return $urandom_range(31, 1);
  endfunction

  function logic [IMM_W-1:0] imm12();
    return imm_value_12($urandom_range(4095));
  endfunction

  static function logic [IMM_W-1:0] imm_value_12(int unsigned value);
    logic [11:0] low = value[11:0];
    return {{(IMM_W - 12) {low[11]}}, low};
  endfunction

  function void make_random();
    rn_instr instr;
    int unsigned weights[7];
    int unsigned total = 0;
    int unsigned pick;
    int kind = 0;

    if (knobs.fp_pct > 0 && $urandom_range(99) < knobs.fp_pct && make_fp_random()) return;

    if ($urandom_range(99) < knobs.edge_value_pct && !hold_class[CLASS_ALU]) begin
      load_constant(edge_sequence, $urandom_range(31, 1), EDGE_VALUES[$urandom_range(9)]);
      return;
    end

    weights = '{
        knobs.weight_alu,
        knobs.weight_branch,
        knobs.weight_jump,
        knobs.weight_mul,
        knobs.weight_div,
        knobs.weight_load,
        knobs.weight_store
    };
    if (hold_class[CLASS_ALU]) begin
      weights[0] = 0;
      weights[1] = 0;
      weights[2] = 0;
    end
    if (hold_class[CLASS_MDU]) begin
      weights[3] = 0;
      weights[4] = 0;
    end
    if (hold_class[CLASS_AGU]) begin
      weights[5] = 0;
      weights[6] = 0;
    end
    if (hold_class[CLASS_STD]) weights[6] = 0;
    foreach (weights[i]) total += weights[i];
    if (total == 0) begin
      weights[0] = 1;
      total = 1;
    end
    pick = $urandom_range(total - 1);
    for (kind = 0; kind < 6; kind++) begin
      if (pick < weights[kind]) break;
      pick -= weights[kind];
    end

    instr = new();
    case (kind)
      0: begin
        int choice = $urandom_range(99);
        if (choice < 4) begin
          instr.uop = UOP_AUIPC;
          instr.rd = pick_dest();
          instr.use_imm = 1'b1;
          instr.imm = {20'($urandom_range(20'hfffff)), 12'd0};
        end else if (choice < 8) begin
          instr.uop = UOP_ADD;
          instr.rd = pick_dest();
          instr.use_imm = 1'b1;
          instr.imm = {20'($urandom_range(20'hfffff)), 12'd0};
        end else begin
          instr.uop = ALU_OPS[$urandom_range(14)];
          instr.rd = pick_dest();
          instr.rs1 = pick_source();
          instr.use_imm = !(instr.uop inside {UOP_SUB, UOP_SUBW}) &&
              $urandom_range(99) < knobs.imm_pct;
          if (instr.use_imm) begin
            if (instr.uop inside {UOP_SLL, UOP_SRL, UOP_SRA}) instr.imm = $urandom_range(63);
            else if (instr.uop inside {UOP_SLLW, UOP_SRLW, UOP_SRAW})
              instr.imm = $urandom_range(31);
            else instr.imm = imm12();
          end else begin
            instr.rs2 = pick_source();
          end
        end
      end
      1: begin
        instr.uop = BRANCH_OPS[$urandom_range(5)];
        instr.rs1 = pick_source();
        instr.rs2 = pick_source();
        instr.imm = imm_value_12($urandom_range(4095)) << 1;
        if (instr.imm == 4) instr.imm = 8;
        instr.mispredict = $urandom_range(99) < knobs.mispredict_pct;
      end
      // Jumps and AUIPC set use_imm as a decoder would for their immediate
      // formats. Branches never do, because they compare two registers.
      2: begin
        instr.uop = $urandom_range(1) ? UOP_JAL : UOP_JALR;
        instr.rd = $urandom_range(2) == 0 ? 0 : pick_dest();
        instr.use_imm = 1'b1;
        if (instr.uop == UOP_JAL) begin
          instr.imm = {{(IMM_W - 20) {1'b0}}, 20'($urandom_range(20'hfffff))} << 1;
          instr.imm = {{(IMM_W - 21) {instr.imm[20]}}, instr.imm[20:0]};
        end else begin
          instr.rs1 = pick_source();
          instr.imm = imm12();
        end
        instr.mispredict = $urandom_range(99) < knobs.mispredict_pct;
      end
      3: begin
        instr.uop = MUL_OPS[$urandom_range(4)];
        instr.rd  = pick_dest();
        instr.rs1 = pick_source();
        instr.rs2 = pick_source();
      end
      4: begin
        instr.uop = DIV_OPS[$urandom_range(7)];
        instr.rd  = pick_dest();
        instr.rs1 = pick_source();
        instr.rs2 = pick_source();
      end
      5: begin
        instr.uop = LOAD_OPS[$urandom_range(6)];
        instr.rd = $urandom_range(31, 1);
        instr.rs1 = pick_source();
        instr.use_imm = 1'b1;
        instr.imm = imm12();
        if (knobs.fill_min_pct + knobs.fill_long_pct > 0) begin
          int unsigned roll = $urandom_range(99);
          if (roll < knobs.fill_min_pct) instr.fill_latency = 4;
          else if (roll < knobs.fill_min_pct + knobs.fill_long_pct)
            instr.fill_latency = $urandom_range(knobs.fill_long_max, 45);
        end
      end
      default: begin
        instr.uop = STORE_OPS[$urandom_range(3)];
        instr.rs1 = pick_source();
        instr.rs2 = pick_source();
        instr.use_imm = 1'b1;
        instr.imm = imm12();
      end
    endcase
    edge_sequence.push_back(instr);
  endfunction

  // RANDOM FP INSTRUCTIONS
  function int pick_fp_source();
    int candidate;
    if (recent_fp.size() > 0 && $urandom_range(99) < knobs.fp_dep_pct) begin
      candidate = recent_fp[$urandom_range(recent_fp.size()-1)];
      if (fp_source_fits(candidate)) return candidate;
    end
    for (int attempt = 0; attempt < 4; attempt++) begin
      candidate = $urandom_range(31);
      if (fp_source_fits(candidate)) return candidate;
    end
    return candidate;
  endfunction

  function bit fp_source_fits(int number);
    return effective_depth(FP_ARCH_BASE + number) < int'(knobs.chain_depth)
        && !blocked_source[FP_ARCH_BASE + number];
  endfunction

  static function fp_rm_e random_rm();
    return fp_rm_e'($urandom_range(RM_RMM));
  endfunction

  function fp_fmt_e random_fmt();
    return $urandom_range(99) < knobs.fp_single_pct ? FMT_S : FMT_D;
  endfunction

  // An FP op with its sources drawn by class
  function rn_instr fp_op(uop_e uop, fp_fmt_e fmt);
    rn_instr instr = rn_instr::make(uop);
    instr.fmt = fmt;
    instr.rm = random_rm();
    instr.rd = uop_fp_int_dest(uop) ? pick_dest() : $urandom_range(31);
    instr.rs1 = uop_fp_int_src(uop) ? pick_source() : pick_fp_source();
    if (fp_source_count(uop) > 1) instr.rs2 = pick_fp_source();
    if (fp_source_count(uop) > 2) instr.rs3 = pick_fp_source();
    return instr;
  endfunction

  // FLW or FLD, of a chosen value when pattern is set
  function rn_instr fp_load(int rd, fp_fmt_e fmt, bit has_pattern = 0, xdata_t pattern = '0);
    rn_instr instr = rn_instr::make(fmt == FMT_S ? UOP_FLW : UOP_FLD, rd, pick_source(), 0, 1'b1,
                                    imm12());
    instr.has_pattern = has_pattern;
    instr.pattern = pattern;
    return instr;
  endfunction

  // Returns 0 when the classes held by a test leave no FP kind to draw
  function bit make_fp_random();
    int unsigned weights[7];
    int unsigned total = 0;
    int unsigned pick;
    int kind;
    fp_fmt_e fmt = random_fmt();
    rn_instr instr;
    weights = '{
        knobs.fp_weight_fma,
        knobs.fp_weight_arith,
        knobs.fp_weight_long,
        knobs.fp_weight_short,
        knobs.fp_weight_cvt,
        knobs.fp_weight_load,
        knobs.fp_weight_store
    };
    if (hold_class[CLASS_FP]) for (int i = 0; i < 5; i++) weights[i] = 0;
    if (hold_class[CLASS_AGU]) begin
      weights[5] = 0;
      weights[6] = 0;
    end
    if (hold_class[CLASS_STD]) weights[6] = 0;
    foreach (weights[i]) total += weights[i];
    if (total == 0) return 1'b0;

    if (!hold_class[CLASS_FP] && !hold_class[CLASS_AGU] && $urandom_range(99) < knobs.fp_special_pct) begin
      make_fp_special(fmt);
      return 1'b1;
    end

    pick = $urandom_range(total - 1);
    for (kind = 0; kind < 6; kind++) begin
      if (pick < weights[kind]) break;
      pick -= weights[kind];
    end
    case (kind)
      0: instr = fp_op(FMA_OPS[$urandom_range(3)], fmt);
      1: instr = fp_op(FP_ARITH_OPS[$urandom_range(2)], fmt);
      2: instr = fp_op($urandom_range(2) == 0 ? UOP_FSQRT : UOP_FDIV, fmt);
      3: instr = fp_op(FP_SHORT_OPS[$urandom_range(10)], fmt);
      4: instr = fp_op(FP_CVT_OPS[$urandom_range(8)], fmt);
      5: instr = fp_load($urandom_range(31), fmt);
      default: begin
        instr = rn_instr::make(fmt == FMT_S ? UOP_SW : UOP_SD, 0, pick_source(), pick_fp_source(),
                               1'b1, imm12());
        instr.fp_data = 1'b1;
      end
    endcase
    edge_sequence.push_back(instr);
    return 1'b1;
  endfunction

  // Loads of chosen values: a value of any class, an FMA whose addend
  // cancels its product, or a sum that lies exactly between two neighbours
  function void make_fp_special(fp_fmt_e fmt);
    int unsigned choice = $urandom_range(5);
    int first = $urandom_range(31);
    int second = (first + $urandom_range(30, 1)) % 32;
    int third = (second + 1) % 32 == first ? (second + 2) % 32 : (second + 1) % 32;
    xdata_t a = rn_fp_values::draw(fmt, $urandom_range(3) == 0 ? FPV_UNIT : FPV_NORMAL);
    xdata_t b = rn_fp_values::draw(fmt, $urandom_range(3) == 0 ? FPV_UNIT : FPV_NORMAL);
    rn_instr instr;
    if (choice < 3) begin
      if (fmt == FMT_S && $urandom_range(4) == 0)
        edge_sequence.push_back(fp_load(first, FMT_D, 1'b1, rn_fp_values::draw(FMT_S, FPV_BAD_BOX)));
      else edge_sequence.push_back(fp_load(first, fmt, 1'b1, rn_fp_values::draw_any(fmt)));
      return;
    end
    edge_sequence.push_back(fp_load(first, fmt, 1'b1, a));
    if (choice < 5) begin
      edge_sequence.push_back(fp_load(second, fmt, 1'b1, b));
      edge_sequence.push_back(fp_load(third, fmt, 1'b1, rn_fp_values::cancelling_addend(fmt, a, b)));
      instr = rn_instr::make(UOP_FMADD, $urandom_range(31), first, second);
      instr.rs3 = third;
    end else begin
      edge_sequence.push_back(fp_load(second, fmt, 1'b1, rn_fp_values::half_ulp(fmt, a,
                                                                               $urandom_range(1))));
      instr = rn_instr::make(UOP_FADD, $urandom_range(31), first, second);
    end
    instr.fmt = fmt;
    instr.rm  = random_rm();
    edge_sequence.push_back(instr);
  endfunction

  // Three ALU ops that set a register to any 64-bit value
  static function void load_constant(ref rn_instr items[$], input int rd, input xdata_t value);
    logic [31:0] high = value[63:32] ^ (value[31] ? 32'hffff_ffff : 32'd0);
    items.push_back(rn_instr::make(UOP_ADD, rd, 0, 0, 1'b1, high));
    items.push_back(rn_instr::make(UOP_SLL, rd, rd, 0, 1'b1, 32'd32));
    items.push_back(rn_instr::make(UOP_XOR, rd, rd, 0, 1'b1, value[31:0]));
  endfunction
endclass
