// THREADS
// Testbench arrays hold two threads in every build, so a test can name
// thread 1 and still compile in the one-thread build.
localparam int MAX_THREADS = 2;

// ARCHITECTURAL REGISTERS
// One numbering for both classes: x0 to x31, then f0 to f31. Only x0 is
// the hardwired zero, so 0 still means no register.
localparam int FP_ARCH_BASE = 32;
localparam int NUM_ARCH = 64;

// PROGRAM ITEMS
typedef enum int {
  ITEM_INSTR,
  ITEM_GROUP_END,     // close the group being formed
  ITEM_HOLE,          // leave one slot empty
  ITEM_WAIT_CYCLES,   // offer nothing for a number of cycles
  ITEM_WAIT_IDLE,     // offer nothing until every micro-op has retired
  ITEM_WAIT_BRANCHES  // offer nothing until no branch is unresolved
} item_kind_e;

typedef enum int {
  OUTCOME_KNOBS = -1,
  OUTCOME_HIT = 0,
  OUTCOME_MISS = 1,
  OUTCOME_REPLAY = 2
} outcome_choice_e;

typedef class rn_uop;

class rn_instr;
  item_kind_e kind = ITEM_INSTR;
  int wait_cycles;
  uop_e uop = UOP_ADD;
  int rs1;
  int rs2;
  int rs3;  // FMA addend
  int rd;
  bit fp_data;  // store of an FP register (FSW, FSD)
  fp_fmt_e fmt = FMT_D;
  fp_rm_e rm = RM_RNE;
  bit has_pattern;  // FP load: memory at its address holds pattern
  xdata_t pattern;
  bit use_imm;
  logic [IMM_W-1:0] imm;
  bit mispredict;
  bit shadow;  // wrong path of a mispredicted directed branch, dropped at its kill
  outcome_choice_e outcome = OUTCOME_KNOBS;
  int fill_latency = -1;
  outcome_choice_e outcomes[$];  // per request, ahead of outcome
  int fill_other = -1;  // fill on the other load port (1) or its own (0)
  string label;
  rn_uop uops[$];  // the micro-ops it became, when renamed

  function new(uop_e uop = UOP_ADD, int rd = 0, int rs1 = 0, int rs2 = 0, bit use_imm = 0,
               logic [IMM_W-1:0] imm = '0);
    this.uop = uop;
    this.rd = rd;
    this.rs1 = rs1;
    this.rs2 = rs2;
    this.use_imm = use_imm;
    this.imm = imm;
  endfunction

  static function rn_instr make(uop_e uop, int rd = 0, int rs1 = 0, int rs2 = 0, bit use_imm = 0,
                                logic [IMM_W-1:0] imm = '0);
    rn_instr item = new(uop, rd, rs1, rs2, use_imm, imm);
    return item;
  endfunction

  static function rn_instr marker(item_kind_e kind, int wait_cycles = 0);
    rn_instr item = new();
    item.kind = kind;
    item.wait_cycles = wait_cycles;
    return item;
  endfunction

  function rn_uop first();
    return uops.size() > 0 ? uops[0] : null;
  endfunction

  function bit reads_fp(int source);
    if (uop_is_store(uop)) return source == 1 && fp_data;
    return uop_reads_fp(uop, source);
  endfunction

  function bit reads(int source);
    if (uop_is_fp(uop)) return source < fp_source_count(uop);
    if (source == 2 || uop inside {UOP_JAL, UOP_AUIPC}) return 1'b0;
    if (source == 0 || uop_is_store(uop)) return 1'b1;
    return !use_imm && !uop_is_load(uop) && uop != UOP_JALR;
  endfunction

  // Register read by a source, in the numbering of both classes, 0 if none
  function int source_reg(int source);
    int number = source == 0 ? rs1 : source == 1 ? rs2 : rs3;
    if (!reads(source)) return 0;
    return reads_fp(source) ? FP_ARCH_BASE + number : number;
  endfunction

  function int dest_reg();
    if (uop_writes_fp(uop)) return FP_ARCH_BASE + rd;
    if (uop_is_branch(uop) || uop_is_store(uop)) return 0;
    return rd;
  endfunction
endclass

// MICRO-OP RECORD
class rn_uop;
  int unsigned seq;
  int thread;
  rn_instr instr;
  dsp_uop_t fields;
  op_class_e op_class;
  rn_uop partner;  // the other half of a store

  // Reference values
  xdata_t pc;
  xdata_t pred_next_pc;
  xdata_t next_pc;
  bit taken;
  bit mispredict;
  xdata_t result;
  fflags_t flags = '0;  // FP exception flags, zero for every other op
  xdata_t address;

  // Rename and undo
  int arch_dest;
  bit dest_fp;  // arch_dest names an FP register
  preg_t old_preg;
  rn_uop old_producer;
  xdata_t old_value;
  rn_uop producers[MAX_SRC];
  xdata_t memory_address;
  bit [7:0] memory_had;
  byte unsigned memory_old[8];
  int memory_count;

  // Seen at the ports
  bit dispatched;
  int dispatch_cycle = -1;
  bit completed;
  int complete_cycle = -1;
  int complete_channel = -1;
  bit mcheck;
  bit resolved;
  int resolve_cycle = -1;
  int resolve_port = -1;
  int pc_requests;
  int last_pc_request = -1;
  int lsu_requests;
  int last_lsu_request = -1;
  int lsu_port = -1;
  bit lsu_owned;  // missed, the LSU holds it until its fill
  bit hit_pending;
  int std_count;
  int std_cycle = -1;
  int fill_taken_cycle = -1;
  int fp_grants;  // grants of the FP partition, read from its select
  int fp_grant_cycle = -1;
  bit fp_grant_fix;
  int fp_grant_cycles[$];
  bit fp_grant_fixes[$];
  int expected_channel = -1;
  int expected_cycle = -1;
  bit tag_live;  // owns a branch tag that is not yet freed
  bit killed;
  bit flushed;
  bit retired;

  // Errors the test put in its way
  bit expect_mcheck;
  bit expect_fix;  // reissues on the corrected path after a single-bit error

  function bit is_load();
    return uop_is_load(fields.uop);
  endfunction

  function bit is_sta();
    return uop_is_store(fields.uop);
  endfunction

  function bit is_std();
    return fields.uop == UOP_STD;
  endfunction

  function bit is_fp();
    return op_class == CLASS_FP;
  endfunction

  function bit is_pc_op();
    return uop_is_pc(fields.uop);
  endfunction

  function bit dead();
    return killed || flushed;
  endfunction

  function string describe();
    return $sformatf(
        "seq %0d thread %0d rob %0d.%0d %s dest %0d mask %h",
        seq,
        thread,
        fields.rob_idx,
        fields.part,
        fields.uop.name(),
        fields.dest_tag,
        fields.br_mask
    );
  endfunction
endclass
