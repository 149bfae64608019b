// Configuration and interface types of the Renown-IQ cluster.
package rn_pkg;

  // CONFIGURATION
  // A build that names no configuration gets the default one.
`ifndef RN_CFG_MIN
`ifndef RN_CFG_MAX
`ifndef RN_CFG_PNR
`ifndef RN_CFG_FORMAL
`ifndef RN_CFG_FORMAL_SMT
`ifndef RN_CFG_DEFAULT
  `define RN_CFG_DEFAULT
`endif
`endif
`endif
`endif
`endif
`endif

`ifdef RN_CFG_MIN
  localparam int NUM_ALU = 2;
  localparam int ALU_ENTRIES = 8;
  localparam int MDU_ENTRIES = 8;
  localparam int AGU_ENTRIES = 8;
  localparam int STD_ENTRIES = 8;
  localparam int NUM_PREGS = 128;
  localparam int NUM_LD_TRACK = 4;
  localparam int NUM_THREADS = 1;
`elsif RN_CFG_MAX
  localparam int NUM_ALU = 4;
  localparam int ALU_ENTRIES = 32;
  localparam int MDU_ENTRIES = 32;
  localparam int AGU_ENTRIES = 32;
  localparam int STD_ENTRIES = 32;
  localparam int NUM_PREGS = 256;
  localparam int NUM_LD_TRACK = 8;
  localparam int NUM_THREADS = 2;
`elsif RN_CFG_PNR
  localparam int NUM_ALU = 2;
  localparam int ALU_ENTRIES = 8;
  localparam int MDU_ENTRIES = 8;
  localparam int AGU_ENTRIES = 8;
  localparam int STD_ENTRIES = 8;
  localparam int NUM_PREGS = 96;
  localparam int NUM_LD_TRACK = 8;
  localparam int NUM_THREADS = 2;
`elsif RN_CFG_FORMAL
  // Proofs only: the min build with 4-bit register tags
  localparam int NUM_ALU = 2;
  localparam int ALU_ENTRIES = 8;
  localparam int MDU_ENTRIES = 8;
  localparam int AGU_ENTRIES = 8;
  localparam int STD_ENTRIES = 8;
  localparam int NUM_PREGS = 16;
  localparam int NUM_LD_TRACK = 4;
  localparam int NUM_THREADS = 1;
`elsif RN_CFG_FORMAL_SMT
  // Proofs only: the formal configuration with two threads
  localparam int NUM_ALU = 2;
  localparam int ALU_ENTRIES = 8;
  localparam int MDU_ENTRIES = 8;
  localparam int AGU_ENTRIES = 8;
  localparam int STD_ENTRIES = 8;
  localparam int NUM_PREGS = 16;
  localparam int NUM_LD_TRACK = 4;
  localparam int NUM_THREADS = 2;
`elsif RN_CFG_DEFAULT
  localparam int NUM_ALU = 4;
  localparam int ALU_ENTRIES = 24;
  localparam int MDU_ENTRIES = 16;
  localparam int AGU_ENTRIES = 20;
  localparam int STD_ENTRIES = 16;
  localparam int NUM_PREGS = 192;
  localparam int NUM_LD_TRACK = 8;
  localparam int NUM_THREADS = 2;
`endif

  localparam int DISPATCH_WIDTH = 6;
  localparam int NUM_EPOCHS = 4;
  localparam int BR_MASK_W = 16;
  localparam int BR_TAG_W = 4;
  localparam int ROB_IDX_W = 8;
  localparam int XLEN = 64;
  localparam int ECC_W = 8;
  localparam int WORD_W = XLEN + ECC_W;
  localparam int IMM_W = 32;

  // Partitions, issue ports, buses and register-file ports
  localparam int NUM_PARTS = NUM_ALU + 4;
  localparam int PART_MDU = NUM_ALU;
  localparam int PART_AGU0 = NUM_ALU + 1;
  localparam int PART_AGU1 = NUM_ALU + 2;
  localparam int PART_STD = NUM_ALU + 3;
  localparam int NUM_BR_ALU = 2;  // ALU0 and ALU1 resolve branches

  localparam int NUM_BUS = NUM_ALU + 3;  // ALU0.., MDU, LD0, LD1
  localparam int BUS_MDU = NUM_ALU;
  localparam int BUS_LD0 = NUM_ALU + 1;
  localparam int BUS_LD1 = NUM_ALU + 2;
  localparam int NUM_WR = NUM_BUS;  // write ports follow the bus order

  // Registered copies of every bus: one per partition, one for dispatch and
  // one for rn_regstat
  localparam int BUS_COPY_DSP = NUM_PARTS;
  localparam int BUS_COPY_RGS = BUS_COPY_DSP + 1;
  localparam int NUM_BUS_COPIES = BUS_COPY_DSP + 2;

  // Operand read ports: two per ALU and the MDU, one per AGU and for STD
  localparam int NUM_RD = 2 * NUM_ALU + 5;
  localparam int RD_MDU = 2 * NUM_ALU;
  localparam int RD_AGU0 = 2 * NUM_ALU + 2;
  localparam int RD_AGU1 = 2 * NUM_ALU + 3;
  localparam int RD_STD = 2 * NUM_ALU + 4;

  // Completion channels to the ROB
  localparam int NUM_CMP = NUM_ALU + 6;  // ALU0.., MDU, LD0, LD1, STA0, STA1, STD
  localparam int CMP_MDU = NUM_ALU;
  localparam int CMP_LD0 = NUM_ALU + 1;
  localparam int CMP_LD1 = NUM_ALU + 2;
  localparam int CMP_STA0 = NUM_ALU + 3;
  localparam int CMP_STA1 = NUM_ALU + 4;
  localparam int CMP_STD = NUM_ALU + 5;

  localparam int MAX_ENTRIES = 32;
  localparam int ENT_IDX_W = 5;
  localparam int PART_IDX_W = 3;
  localparam int PREG_W = $clog2(NUM_PREGS);
  localparam int LD_SLOT_W = $clog2(NUM_LD_TRACK);
  localparam int SHADOW_W = NUM_LD_TRACK + NUM_EPOCHS;  // load slots low, epochs high
  localparam int EPOCH_LSB = NUM_LD_TRACK;

  // Registered copies of the flush request, one per partition, one per port and
  // one for each other unit that holds state
  localparam int FLUSH_PART = 0;
  localparam int FLUSH_PORT = NUM_PARTS;
  localparam int FLUSH_DSP = 2 * NUM_PARTS;
  localparam int FLUSH_RGS = 2 * NUM_PARTS + 1;
  localparam int FLUSH_PRF = 2 * NUM_PARTS + 2;
  localparam int FLUSH_RPL = 2 * NUM_PARTS + 3;
  localparam int FLUSH_WBS = 2 * NUM_PARTS + 4;
  localparam int FLUSH_RCV = 2 * NUM_PARTS + 5;
  localparam int FLUSH_OUT = 2 * NUM_PARTS + 6;
  localparam int NUM_FLUSH_COPIES = 2 * NUM_PARTS + 7;

  // Register-file initialization after reset, one word per write port per cycle
  localparam int PRF_INIT_CYCLES = (NUM_PREGS + NUM_WR - 1) / NUM_WR;

  // Dispatch reserve per thread and partition, from the APB control register.
  // A partition never reserves more than it can spare beside one whole group.
  localparam int RESERVE_W = 5;

  // APB
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  typedef logic [PREG_W-1:0] preg_t;
  typedef logic [ROB_IDX_W-1:0] rob_idx_t;
  typedef logic [BR_MASK_W-1:0] br_mask_t;
  typedef logic [BR_TAG_W-1:0] br_tag_t;
  typedef logic [SHADOW_W-1:0] shadow_t;
  typedef logic [ENT_IDX_W-1:0] ent_idx_t;
  typedef logic [PART_IDX_W-1:0] part_idx_t;
  typedef logic [XLEN-1:0] xdata_t;
  typedef logic [ECC_W-1:0] ecc_t;
  typedef logic [LD_SLOT_W-1:0] ld_slot_t;
  typedef logic [NUM_EPOCHS-1:0] epoch_t;
  typedef logic [RESERVE_W-1:0] reserve_t;

  // The thread bit is one wide in every build. With one thread it is zero on
  // every record, and inputs take it through thread_of().
  typedef logic thread_t;
  typedef logic [NUM_THREADS-1:0] thread_vec_t;
  typedef logic [ENT_IDX_W:0] ent_count_t;

  // MICRO-OPS
  typedef enum logic [5:0] {
    UOP_ADD    = 6'd0,
    UOP_SUB    = 6'd1,
    UOP_SLL    = 6'd2,
    UOP_SLT    = 6'd3,
    UOP_SLTU   = 6'd4,
    UOP_XOR    = 6'd5,
    UOP_SRL    = 6'd6,
    UOP_SRA    = 6'd7,
    UOP_OR     = 6'd8,
    UOP_AND    = 6'd9,
    UOP_ADDW   = 6'd10,
    UOP_SUBW   = 6'd11,
    UOP_SLLW   = 6'd12,
    UOP_SRLW   = 6'd13,
    UOP_SRAW   = 6'd14,
    UOP_AUIPC  = 6'd15,
    UOP_JAL    = 6'd16,
    UOP_JALR   = 6'd17,
    UOP_BEQ    = 6'd18,
    UOP_BNE    = 6'd19,
    UOP_BLT    = 6'd20,
    UOP_BGE    = 6'd21,
    UOP_BLTU   = 6'd22,
    UOP_BGEU   = 6'd23,
    UOP_MUL    = 6'd24,
    UOP_MULH   = 6'd25,
    UOP_MULHSU = 6'd26,
    UOP_MULHU  = 6'd27,
    UOP_MULW   = 6'd28,
    UOP_DIV    = 6'd29,
    UOP_DIVU   = 6'd30,
    UOP_REM    = 6'd31,
    UOP_REMU   = 6'd32,
    UOP_DIVW   = 6'd33,
    UOP_DIVUW  = 6'd34,
    UOP_REMW   = 6'd35,
    UOP_REMUW  = 6'd36,
    UOP_LB     = 6'd37,
    UOP_LH     = 6'd38,
    UOP_LW     = 6'd39,
    UOP_LD     = 6'd40,
    UOP_LBU    = 6'd41,
    UOP_LHU    = 6'd42,
    UOP_LWU    = 6'd43,
    UOP_SB     = 6'd44,
    UOP_SH     = 6'd45,
    UOP_SW     = 6'd46,
    UOP_SD     = 6'd47,
    UOP_STD    = 6'd48
  } uop_e;

  // Which partition class takes an op
  typedef enum logic [1:0] {
    CLASS_ALU = 2'd0,
    CLASS_MDU = 2'd1,
    CLASS_AGU = 2'd2,
    CLASS_STD = 2'd3
  } op_class_e;

  // Memory access size
  typedef enum logic [1:0] {
    MEM_BYTE   = 2'd0,
    MEM_HALF   = 2'd1,
    MEM_WORD   = 2'd2,
    MEM_DOUBLE = 2'd3
  } mem_size_e;

  // Select-side op kind bits kept in the CAM entry
  typedef struct packed {
    logic is_load;  // AGU: load, else store address
    logic is_mul;   // MDU: multiply
    logic is_div;   // MDU: divide
    logic is_pc;    // ALU0/1: reads the PC (branch, JAL, JALR, AUIPC)
  } op_kind_t;

  // RENAME TO DISPATCH
  typedef struct packed {
    logic valid;
    uop_e uop;
    logic use_imm;  // second operand is the immediate
    logic [IMM_W-1:0] imm;  // sign-extended, already shifted for LUI and AUIPC
    preg_t src1_tag;  // zero when unused
    preg_t src2_tag;  // zero when unused
    preg_t dest_tag;  // zero when no destination
    rob_idx_t rob_idx;
    logic part;  // store data half of a store
    br_mask_t br_mask;  // older unresolved branches
    logic br_owner;  // resolves a branch tag
    br_tag_t br_tag;
    thread_t thread;  // the same on every valid slot of a group
  } dsp_uop_t;

  typedef dsp_uop_t [DISPATCH_WIDTH-1:0] dsp_group_t;

  // SCHEDULER ENTRY
  typedef struct packed {
    preg_t tag;
    logic ready;
    shadow_t shadow;
  } src_state_t;

  // Written by dispatch into the CAM side of an entry
  typedef struct packed {
    src_state_t src1;
    src_state_t src2;
    preg_t dest_tag;
    rob_idx_t rob_idx;
    logic part;
    br_mask_t br_mask;
    op_kind_t kind;
    thread_t thread;
  } ent_init_t;

  typedef struct packed {
    logic valid;
    ent_idx_t idx;
    ent_init_t ent;
  } ent_write_t;

  // Payload word, read in RR
  typedef struct packed {
    uop_e uop;
    logic use_imm;
    logic [IMM_W-1:0] imm;
    logic br_owner;
    br_tag_t br_tag;
  } payload_t;

  localparam int PAYLOAD_W = $bits(payload_t);

  typedef struct packed {
    logic valid;
    ent_idx_t idx;
    payload_t data;
  } pld_write_t;

  // Grant of a partition in SC, registered into RR by its port
  typedef struct packed {
    logic valid;
    ent_idx_t idx;
    preg_t src1_tag;
    preg_t src2_tag;
    preg_t dest_tag;
    rob_idx_t rob_idx;
    logic part;
    br_mask_t br_mask;
    shadow_t shadow;  // entry shadow plus the read epoch of a plain ALU op
    op_kind_t kind;
    logic fix;  // corrected path, RC stage between RR and EX
    logic [1:0] src_fix;  // per source, the flip that sent it there, already counted
    logic [1:0] src_spec;  // per source, woken under a shadow not yet resolved
    logic [1:0] src_scrubbed_once;  // per source, a scrub notice has acted on it
    thread_t thread;
    logic mul_fix_kept;  // corrected multiply
  } sel_t;

  // Port conditions that gate select
  typedef struct packed {
    logic mul_open;      // MDU: R1 slot of a multiply selected now is free
    logic mul_fix_open;  // MDU: R1 slot of a corrected multiply selected now can be taken
    logic div_open;      // MDU: divider can take a divide
    logic load_open;     // AGU: tracker budget and no pending fill
    logic any_open;      // every other op
  } port_open_t;

  // Release of an entry at completion, and revert to waiting
  typedef struct packed {
    logic valid;
    ent_idx_t idx;
  } ent_release_t;

  typedef struct packed {
    logic valid;
    ent_idx_t idx;
    logic [1:0] fix;  // per source, reissue on the corrected path
  } ent_revert_t;

  // Entry whose squashed check sets fix bits in this cycle, kept out of select
  // until they are written. Driven from the port's R1 flops.
  typedef struct packed {
    logic valid;
    ent_idx_t idx;
  } ent_hold_t;

  // REGISTER STATUS
  typedef struct packed {
    logic ready;
    shadow_t shadow;
  } reg_state_t;

  // Destination claimed by a micro-op written in DS2
  typedef struct packed {
    logic valid;
    preg_t tag;
    part_idx_t part;
  } reg_alloc_t;

  // BROADCAST AND RESULTS
  typedef struct packed {
    logic valid;
    preg_t tag;
    shadow_t shadow;
  } bus_t;

  typedef struct packed {
    logic  valid;
    preg_t tag;
  } tag_valid_t;

  // Write-port record in R1, and the same in R2 for the bypass
  typedef struct packed {
    logic   valid;
    preg_t  tag;
    xdata_t data;
  } wb_t;

  // Register-file read request in RR
  typedef struct packed {
    logic  valid;
    preg_t tag;
  } rd_req_t;

  // Syndrome result of a register-file read, in EX
  typedef struct packed {
    logic single_bit;  // correctable
    logic double_bit;  // uncorrectable
  } ecc_flag_t;

  // COMPLETION TO THE ROB
  typedef struct packed {
    logic valid;
    rob_idx_t rob_idx;
    logic part;
    logic mcheck;  // uncorrectable error, precise machine-check flush at the head
    preg_t dest_tag;
    xdata_t data;  // result, store address or store data
    thread_t thread;  // selects the ROB
  } cmp_t;

  // BRANCHES
  typedef struct packed {
    logic valid;
    rob_idx_t rob_idx;
    br_tag_t br_tag;
    logic mispredict;
    logic taken;
    xdata_t next_pc;  // resolved next PC
    thread_t thread;
  } br_resolve_t;

  // Branch outcome registered at the end of EX, reported in the next cycle
  typedef struct packed {
    logic valid;
    rob_idx_t rob_idx;
    br_tag_t br_tag;
    br_mask_t br_mask;  // the branch's own mask, to order two resolutions
    shadow_t shadow;  // read epoch, drops the resolution when cancelled
    logic mispredict;
    logic taken;
    xdata_t next_pc;
    thread_t thread;
  } br_result_t;

  // Front-end PC read: request at the end of SC, response in RR
  typedef struct packed {
    logic valid;
    rob_idx_t rob_idx;
    thread_t thread;
  } pc_req_t;

  typedef struct packed {
    xdata_t pc;
    xdata_t pred_next_pc;
  } pc_rsp_t;

  // LSU
  typedef enum logic [1:0] {
    LD_HIT = 2'd0,
    LD_MISS = 2'd1,
    LD_REPLAY = 2'd2  // store-forwarding replay
  } ld_outcome_e;

  typedef struct packed {
    logic valid;
    logic is_load;
    rob_idx_t rob_idx;
    preg_t dest_tag;
    br_mask_t br_mask;
    mem_size_e size;
    logic is_unsigned;
    xdata_t addr;
    thread_t thread;
  } lsu_req_t;

  // Outcome of a load, exactly three cycles after its request
  typedef struct packed {
    logic valid;
    ld_outcome_e outcome;
    xdata_t data;  // hit data, already extended
    thread_t thread;  // thread of the request three cycles earlier
  } lsu_rsp_t;

  // Fill notice of a missed load, with valid/ready
  typedef struct packed {
    logic valid;
    preg_t dest_tag;
    rob_idx_t rob_idx;
    br_mask_t br_mask;
    thread_t thread;
  } fill_notice_t;

  // Fill data, two cycles after the notice transfer
  typedef struct packed {
    logic   valid;
    xdata_t data;
  } fill_data_t;

  typedef struct packed {
    logic valid;
    rob_idx_t rob_idx;
    xdata_t data;
    thread_t thread;
  } std_data_t;

  // ERRORS
  typedef enum logic [2:0] {
    ERR_NONE         = 3'd0,
    ERR_ECC_SINGLE   = 3'd1,  // corrected
    ERR_ECC_DOUBLE   = 3'd2,  // machine check
    ERR_PARITY       = 3'd3,  // payload parity, machine check
    ERR_SCRUB_DOUBLE = 3'd4   // found uncorrectable by the scrub read
  } err_kind_e;

  // An event names every source register with a single-bit error, whatever its kind,
  // and each one named is counted and queued for the scrub.
  typedef struct packed {
    logic valid;
    err_kind_e kind;  // logged kind
    logic replay;  // normal-path single-bit error: the op reverts and its read epoch is cancelled
    part_idx_t part;  // issue port
    ent_idx_t idx;
    preg_t tag;  // register of the logged ECC error, source 1 when both have one, zero for parity
    ecc_t syndrome;
    rob_idx_t rob_idx;
    logic [1:0] single_valid;  // per source, a single-bit error to count and scrub
    preg_t [1:0] single_tag;
    ecc_t [1:0] single_syndrome;
    thread_t thread;  // zero for a scrub
  } err_event_t;

  // Scrub request and its end
  typedef struct packed {
    logic  valid;
    preg_t tag;
  } scrub_req_t;

  typedef enum logic [1:0] {
    SCRUB_CORRECTED = 2'd0,
    SCRUB_CLEAN = 2'd1,
    SCRUB_DOUBLE = 2'd2,
    SCRUB_DROPPED = 2'd3
  } scrub_result_e;

  typedef struct packed {
    logic valid;
    preg_t tag;
    scrub_result_e result;
    ecc_t syndrome;
  } scrub_done_t;

  // Scrub write of a corrected word, taken from flops in its write cycle
  typedef struct packed {
    logic  valid;
    preg_t tag;
  } scrub_notice_t;

  // Notices of this cycle (0) and the cycle before (1)
  typedef scrub_notice_t [1:0] scrub_notice_pair_t;

  // MDU write-slot table: bit k stands for the R1 slot k cycles ahead
  localparam int WBS_SLOTS = 16;
  localparam int WBS_OFS_W = $clog2(WBS_SLOTS);
  localparam int MUL_SLOT_OFS = 6;  // R1 of a multiply selected now
  localparam int MUL_FIX_SLOT_OFS = 7;  // R1 of a corrected multiply selected now

  typedef struct packed {
    logic valid;
    logic [WBS_OFS_W-1:0] offset;
  } slot_claim_t;

  // Load tracker
  typedef struct packed {
    logic valid;
    ld_slot_t slot;
  } ld_slot_grant_t;

  typedef struct packed {
    logic valid;
    ld_slot_t slot;
    ld_outcome_e outcome;  // hit also stands for a load answered by its own AGU
  } ld_resolve_t;

  // HELPERS
  function automatic op_class_e uop_class(uop_e uop);
    unique case (uop)
      UOP_MUL, UOP_MULH, UOP_MULHSU, UOP_MULHU, UOP_MULW,
      UOP_DIV, UOP_DIVU, UOP_REM, UOP_REMU,
      UOP_DIVW, UOP_DIVUW, UOP_REMW, UOP_REMUW:
      return CLASS_MDU;
      UOP_LB, UOP_LH, UOP_LW, UOP_LD, UOP_LBU, UOP_LHU, UOP_LWU, UOP_SB, UOP_SH, UOP_SW, UOP_SD:
      return CLASS_AGU;
      UOP_STD: return CLASS_STD;
      default: return CLASS_ALU;
    endcase
  endfunction

  function automatic logic uop_is_pc(uop_e uop);
    return uop inside {UOP_AUIPC, UOP_JAL, UOP_JALR, UOP_BEQ, UOP_BNE, UOP_BLT, UOP_BGE,
                       UOP_BLTU, UOP_BGEU};
  endfunction

  function automatic logic uop_is_load(uop_e uop);
    return uop inside {UOP_LB, UOP_LH, UOP_LW, UOP_LD, UOP_LBU, UOP_LHU, UOP_LWU};
  endfunction

  function automatic logic uop_is_div(uop_e uop);
    return uop inside {UOP_DIV, UOP_DIVU, UOP_REM, UOP_REMU, UOP_DIVW, UOP_DIVUW, UOP_REMW,
                       UOP_REMUW};
  endfunction

  function automatic logic uop_is_mul(uop_e uop);
    return uop inside {UOP_MUL, UOP_MULH, UOP_MULHSU, UOP_MULHU, UOP_MULW};
  endfunction

  // A record dies when any of its branches is killed
  function automatic logic br_killed(br_mask_t mask, br_mask_t kill);
    return |(mask & kill);
  endfunction

  function automatic br_mask_t br_cleared(br_mask_t mask, br_mask_t clear);
    return mask & ~clear;
  endfunction

  // THREADS
  function automatic thread_t thread_of(thread_t thread);
    return (NUM_THREADS > 1) ? thread : 1'b0;
  endfunction

  // A record dies in a flush of its own thread
  function automatic logic thread_flushed(thread_vec_t flush, thread_t thread);
    return |(flush & (thread_vec_t'(1) << thread_of(thread)));
  endfunction

  // Every thread flushed at once: the full flush
  function automatic logic all_flushed(thread_vec_t flush);
    return &flush;
  endfunction

  // A record is squashed when its shadow meets the cancel vector
  function automatic logic shadow_hit(shadow_t shadow, shadow_t cancel);
    return |(shadow & cancel);
  endfunction

  function automatic shadow_t shadow_confirmed(shadow_t shadow, shadow_t confirm);
    return shadow & ~confirm;
  endfunction

  function automatic logic payload_parity(payload_t data);
    return ^data;
  endfunction

  // A source read the word that a scrub wrote in this cycle or the one before
  function automatic logic scrub_wrote(scrub_notice_pair_t notice, preg_t tag);
    return (notice[0].valid && notice[0].tag == tag) || (notice[1].valid && notice[1].tag == tag);
  endfunction

  // Partition shape, by partition index
  function automatic op_class_e part_class(int part);
    if (part < NUM_ALU) return CLASS_ALU;
    if (part == PART_MDU) return CLASS_MDU;
    if (part == PART_STD) return CLASS_STD;
    return CLASS_AGU;
  endfunction

  function automatic int part_entries(int part);
    if (part < NUM_ALU) return ALU_ENTRIES;
    if (part == PART_MDU) return MDU_ENTRIES;
    if (part == PART_STD) return STD_ENTRIES;
    return AGU_ENTRIES;
  endfunction

  // Flush copies of the entries, one per group of eight entries of a partition
  localparam int FLUSH_GROUP = 8;

  function automatic int part_flush_groups(int part);
    return (part_entries(part) + FLUSH_GROUP - 1) / FLUSH_GROUP;
  endfunction

  function automatic int part_flush_base(int part);
    int base = 0;
    for (int q = 0; q < part; q++) base += part_flush_groups(q);
    return base;
  endfunction

  localparam int NUM_ENT_FLUSH = part_flush_base(NUM_PARTS);

  // Further flush copies of the register status, so that each copy drives
  // about sixteen registers
  localparam int REG_FLUSH_GROUP = 16;
  localparam int NUM_REG_FLUSH = (NUM_PREGS + REG_FLUSH_GROUP - 1) / REG_FLUSH_GROUP;

  // Largest reserve a partition grants: two reserves fit in it, and one thread
  // alone can still take a whole group into it
  function automatic int part_reserve_max(int part);
    int half = part_entries(part) / 2;
    int spare = part_entries(part) - DISPATCH_WIDTH;
    return (half < spare) ? half : spare;
  endfunction

endpackage
