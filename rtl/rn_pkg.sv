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
  localparam int FP_ENTRIES = 8;
  localparam int NUM_FP_PREGS = 64;
`elsif RN_CFG_MAX
  localparam int NUM_ALU = 4;
  localparam int ALU_ENTRIES = 32;
  localparam int MDU_ENTRIES = 32;
  localparam int AGU_ENTRIES = 32;
  localparam int STD_ENTRIES = 32;
  localparam int NUM_PREGS = 256;
  localparam int NUM_LD_TRACK = 8;
  localparam int NUM_THREADS = 2;
  localparam int FP_ENTRIES = 32;
  localparam int NUM_FP_PREGS = 192;
`elsif RN_CFG_PNR
  localparam int NUM_ALU = 2;
  localparam int ALU_ENTRIES = 8;
  localparam int MDU_ENTRIES = 8;
  localparam int AGU_ENTRIES = 8;
  localparam int STD_ENTRIES = 8;
  localparam int NUM_PREGS = 96;
  localparam int NUM_LD_TRACK = 8;
  localparam int NUM_THREADS = 2;
  localparam int FP_ENTRIES = 8;
  localparam int NUM_FP_PREGS = 96;
`elsif RN_CFG_FORMAL
  // Proofs only: the min build with 4-bit register tags, class bit included
  localparam int NUM_ALU = 2;
  localparam int ALU_ENTRIES = 8;
  localparam int MDU_ENTRIES = 8;
  localparam int AGU_ENTRIES = 8;
  localparam int STD_ENTRIES = 8;
  localparam int NUM_PREGS = 8;
  localparam int NUM_LD_TRACK = 4;
  localparam int NUM_THREADS = 1;
  localparam int FP_ENTRIES = 8;
  localparam int NUM_FP_PREGS = 8;
`elsif RN_CFG_FORMAL_SMT
  // Proofs only: the formal configuration with two threads
  localparam int NUM_ALU = 2;
  localparam int ALU_ENTRIES = 8;
  localparam int MDU_ENTRIES = 8;
  localparam int AGU_ENTRIES = 8;
  localparam int STD_ENTRIES = 8;
  localparam int NUM_PREGS = 8;
  localparam int NUM_LD_TRACK = 4;
  localparam int NUM_THREADS = 2;
  localparam int FP_ENTRIES = 8;
  localparam int NUM_FP_PREGS = 8;
`elsif RN_CFG_DEFAULT
  localparam int NUM_ALU = 4;
  localparam int ALU_ENTRIES = 24;
  localparam int MDU_ENTRIES = 16;
  localparam int AGU_ENTRIES = 20;
  localparam int STD_ENTRIES = 16;
  localparam int NUM_PREGS = 192;
  localparam int NUM_LD_TRACK = 8;
  localparam int NUM_THREADS = 2;
  localparam int FP_ENTRIES = 16;
  localparam int NUM_FP_PREGS = 128;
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

  // FP execute stages, the FMA's, which every pipelined FP op takes
  localparam int FP_EX_STAGES = 4;

  // Partitions, issue ports, buses and register-file ports
  localparam int NUM_PARTS = NUM_ALU + 5;
  localparam int PART_MDU = NUM_ALU;
  localparam int PART_AGU0 = NUM_ALU + 1;
  localparam int PART_AGU1 = NUM_ALU + 2;
  localparam int PART_STD = NUM_ALU + 3;
  localparam int PART_FP = NUM_ALU + 4;
  localparam int NUM_BR_ALU = 2;  // ALU0 and ALU1 resolve branches
  localparam int MAX_SRC = 3;  // sources of an FP partition entry; the others use two

  localparam int NUM_BUS = NUM_ALU + 4;  // ALU0.., MDU, LD0, LD1, FPU
  localparam int BUS_MDU = NUM_ALU;
  localparam int BUS_LD0 = NUM_ALU + 1;
  localparam int BUS_LD1 = NUM_ALU + 2;
  localparam int BUS_FPU = NUM_ALU + 3;

  // Integer file write ports follow the bus order. The load and FPU records
  // write the file their destination's class names.
  localparam int NUM_WR = NUM_BUS;
  localparam int NUM_FP_WR = 3;
  localparam int FWR_FPU = 0;
  localparam int FWR_LD0 = 1;
  localparam int FWR_LD1 = 2;

  // Registered copies of every bus: one per partition, one for dispatch and
  // one for rn_regstat
  localparam int BUS_COPY_DSP = NUM_PARTS;
  localparam int BUS_COPY_RGS = BUS_COPY_DSP + 1;
  localparam int NUM_BUS_COPIES = BUS_COPY_DSP + 2;

  // Integer operand read ports: two per ALU and the MDU, one per AGU, for STD
  // and for the FP port's integer source
  localparam int NUM_RD = 2 * NUM_ALU + 6;
  localparam int RD_MDU = 2 * NUM_ALU;
  localparam int RD_AGU0 = 2 * NUM_ALU + 2;
  localparam int RD_AGU1 = 2 * NUM_ALU + 3;
  localparam int RD_STD = 2 * NUM_ALU + 4;
  localparam int RD_FPU = 2 * NUM_ALU + 5;

  // FP operand read ports: three for the FP port and one for STD
  localparam int NUM_FP_RD = 4;
  localparam int FRD_FPU = 0;  // FRD_FPU + source
  localparam int FRD_STD = 3;

  // Completion channels to the ROB
  localparam int NUM_CMP = NUM_ALU + 7;  // ALU0.., MDU, LD0, LD1, STA0, STA1, STD, FPU
  localparam int CMP_MDU = NUM_ALU;
  localparam int CMP_LD0 = NUM_ALU + 1;
  localparam int CMP_LD1 = NUM_ALU + 2;
  localparam int CMP_STA0 = NUM_ALU + 3;
  localparam int CMP_STA1 = NUM_ALU + 4;
  localparam int CMP_STD = NUM_ALU + 5;
  localparam int CMP_FPU = NUM_ALU + 6;

  localparam int MAX_ENTRIES = 32;
  localparam int ENT_IDX_W = 5;
  localparam int PART_IDX_W = 4;

  // A register tag is the class bit (1 for FP) above the index in its file
  localparam int PREG_IDX_W = $clog2((NUM_PREGS > NUM_FP_PREGS) ? NUM_PREGS : NUM_FP_PREGS);
  localparam int PREG_W = PREG_IDX_W + 1;
  localparam int NUM_ALL_PREGS = NUM_PREGS + NUM_FP_PREGS;  // register status covers both files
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
  localparam int FP_PRF_INIT_CYCLES = (NUM_FP_PREGS + NUM_FP_WR - 1) / NUM_FP_WR;

  // Dispatch reserve per thread and partition, from the APB control register.
  // A partition never reserves more than it can spare beside one whole group.
  localparam int RESERVE_W = 5;

  // APB
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  typedef logic [PREG_W-1:0] preg_t;  // class bit and index
  typedef logic [PREG_IDX_W-1:0] preg_idx_t;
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
  typedef enum logic [6:0] {
    UOP_ADD       = 7'd0,
    UOP_SUB       = 7'd1,
    UOP_SLL       = 7'd2,
    UOP_SLT       = 7'd3,
    UOP_SLTU      = 7'd4,
    UOP_XOR       = 7'd5,
    UOP_SRL       = 7'd6,
    UOP_SRA       = 7'd7,
    UOP_OR        = 7'd8,
    UOP_AND       = 7'd9,
    UOP_ADDW      = 7'd10,
    UOP_SUBW      = 7'd11,
    UOP_SLLW      = 7'd12,
    UOP_SRLW      = 7'd13,
    UOP_SRAW      = 7'd14,
    UOP_AUIPC     = 7'd15,
    UOP_JAL       = 7'd16,
    UOP_JALR      = 7'd17,
    UOP_BEQ       = 7'd18,
    UOP_BNE       = 7'd19,
    UOP_BLT       = 7'd20,
    UOP_BGE       = 7'd21,
    UOP_BLTU      = 7'd22,
    UOP_BGEU      = 7'd23,
    UOP_MUL       = 7'd24,
    UOP_MULH      = 7'd25,
    UOP_MULHSU    = 7'd26,
    UOP_MULHU     = 7'd27,
    UOP_MULW      = 7'd28,
    UOP_DIV       = 7'd29,
    UOP_DIVU      = 7'd30,
    UOP_REM       = 7'd31,
    UOP_REMU      = 7'd32,
    UOP_DIVW      = 7'd33,
    UOP_DIVUW     = 7'd34,
    UOP_REMW      = 7'd35,
    UOP_REMUW     = 7'd36,
    UOP_LB        = 7'd37,
    UOP_LH        = 7'd38,
    UOP_LW        = 7'd39,
    UOP_LD        = 7'd40,
    UOP_LBU       = 7'd41,
    UOP_LHU       = 7'd42,
    UOP_LWU       = 7'd43,
    UOP_SB        = 7'd44,
    UOP_SH        = 7'd45,
    UOP_SW        = 7'd46,
    UOP_SD        = 7'd47,
    UOP_STD       = 7'd48,
    // FP loads write the FP file; FSW and FSD are SW and SD with an FP store-data source
    UOP_FLW       = 7'd49,
    UOP_FLD       = 7'd50,
    // FP ops, format in the payload: S or D; for FCVT_F_F the destination's
    UOP_FMADD     = 7'd64,
    UOP_FMSUB     = 7'd65,
    UOP_FNMSUB    = 7'd66,
    UOP_FNMADD    = 7'd67,
    UOP_FADD      = 7'd68,
    UOP_FSUB      = 7'd69,
    UOP_FMUL      = 7'd70,
    UOP_FDIV      = 7'd71,
    UOP_FSQRT     = 7'd72,
    UOP_FSGNJ     = 7'd73,
    UOP_FSGNJN    = 7'd74,
    UOP_FSGNJX    = 7'd75,
    UOP_FMIN      = 7'd76,
    UOP_FMAX      = 7'd77,
    UOP_FEQ       = 7'd78,  // integer destination
    UOP_FLT       = 7'd79,  // integer destination
    UOP_FLE       = 7'd80,  // integer destination
    UOP_FCLASS    = 7'd81,  // integer destination
    UOP_FMV_X_F   = 7'd82,  // FMV.X.W, FMV.X.D: integer destination
    UOP_FMV_F_X   = 7'd83,  // FMV.W.X, FMV.D.X: integer source
    UOP_FCVT_W_F  = 7'd84,  // FP to integer, integer destination
    UOP_FCVT_WU_F = 7'd85,
    UOP_FCVT_L_F  = 7'd86,
    UOP_FCVT_LU_F = 7'd87,
    UOP_FCVT_F_W  = 7'd88,  // integer to FP, integer source
    UOP_FCVT_F_WU = 7'd89,
    UOP_FCVT_F_L  = 7'd90,
    UOP_FCVT_F_LU = 7'd91,
    UOP_FCVT_F_F  = 7'd92   // S to D or D to S
  } uop_e;

  // Which partition class takes an op
  typedef enum logic [2:0] {
    CLASS_ALU = 3'd0,
    CLASS_MDU = 3'd1,
    CLASS_AGU = 3'd2,
    CLASS_STD = 3'd3,
    CLASS_FP  = 3'd4
  } op_class_e;

  // FP format and rounding mode. Rename resolves the dynamic mode, so the
  // cluster never sees DYN or a reserved encoding.
  typedef enum logic {
    FMT_S = 1'b0,
    FMT_D = 1'b1
  } fp_fmt_e;

  typedef enum logic [2:0] {
    RM_RNE = 3'd0,
    RM_RTZ = 3'd1,
    RM_RDN = 3'd2,
    RM_RUP = 3'd3,
    RM_RMM = 3'd4
  } fp_rm_e;

  // Exception flags in the order of fflags: NV, DZ, OF, UF, NX
  typedef logic [4:0] fflags_t;
  localparam int FFLAG_NV = 4;
  localparam int FFLAG_DZ = 3;
  localparam int FFLAG_OF = 2;
  localparam int FFLAG_UF = 1;
  localparam int FFLAG_NX = 0;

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
    logic is_mul;   // MDU: multiply; FP: every pipelined op, which books a write slot
    logic is_div;   // MDU: divide; FP: divide or square root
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
    preg_t src3_tag;  // FMA addend; zero when unused, and on at most two ops of a group
    preg_t dest_tag;  // zero when no destination
    fp_fmt_e fmt;  // FP ops
    fp_rm_e rm;  // FP ops, resolved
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
    src_state_t src3;  // FP partition only, ready with tag zero elsewhere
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
    fp_fmt_e fmt;
    fp_rm_e rm;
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
    preg_t src3_tag;  // FP partition only
    preg_t dest_tag;
    rob_idx_t rob_idx;
    logic part;
    br_mask_t br_mask;
    shadow_t shadow;  // entry shadow plus the read epoch of a plain ALU op
    op_kind_t kind;
    logic fix;  // corrected path, RC stage between RR and EX
    logic [MAX_SRC-1:0] src_fix;  // per source, the flip that sent it there, already counted
    logic [MAX_SRC-1:0] src_spec;  // per source, woken under a shadow not yet resolved
    logic [MAX_SRC-1:0] src_scrubbed_once;  // per source, a scrub notice has acted on it
    thread_t thread;
    logic mul_fix_kept;  // corrected multiply or corrected pipelined FP op
  } sel_t;

  // Port conditions that gate select
  typedef struct packed {
    logic mul_open;  // MDU, FP: R1 slot of a multiply or pipelined FP op selected now is free
    logic mul_fix_open;  // MDU, FP: R1 slot of such an op on the corrected path can be taken
    logic div_open;  // MDU, FP: the port's divider can take a divide
    logic load_open;  // AGU: tracker budget and no pending fill
    logic load_budget_open;  // AGU: tracker budget alone
    logic load_fix_pass;  // AGU: a corrected load cannot delay a pending fill
    logic load_urgent_pass;  // AGU: a plain urgent load cannot delay a pending fill
    logic any_open;  // every other op
  } port_open_t;

  // Release of an entry at completion, and revert to waiting
  typedef struct packed {
    logic valid;
    ent_idx_t idx;
  } ent_release_t;

  typedef struct packed {
    logic valid;
    ent_idx_t idx;
    logic [MAX_SRC-1:0] fix;  // per source, reissue on the corrected path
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
    fflags_t fflags;  // FP exception flags, zero on every other completion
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
    logic fp_single;  // FLW: the LSU returns the word NaN-boxed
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
    logic [MAX_SRC-1:0] single_valid;  // per source, a single-bit error to count and scrub
    preg_t [MAX_SRC-1:0] single_tag;  // the class bit names the file
    ecc_t [MAX_SRC-1:0] single_syndrome;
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

  // FP port write slots: the same table shape, offset from the FMA's stages
  localparam int FP_SLOT_OFS = FP_EX_STAGES + 2;  // R1 of a pipelined FP op selected now
  localparam int FP_FIX_SLOT_OFS = FP_SLOT_OFS + 1;  // on the corrected path
  localparam int FP_BCAST_OFS = FP_SLOT_OFS - 3;  // broadcast cycle after select, EX2

  typedef struct packed {
    logic valid;
    logic [WBS_OFS_W-1:0] offset;
  } slot_claim_t;

  // FP EXECUTE UNITS
  // Op of an FP execute unit, decoded in RR so that EX1 starts from flops
  typedef struct packed {
    uop_e    uop;
    fp_fmt_e fmt;
    fp_rm_e  rm;
  } fp_op_t;

  typedef struct packed {
    xdata_t  data;   // a single result NaN-boxed, an integer result sign-extended
    fflags_t flags;
  } fp_result_t;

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
  function automatic logic uop_is_fp(uop_e uop);
    return uop inside {[UOP_FMADD : UOP_FCVT_F_F]};
  endfunction

  function automatic op_class_e uop_class(uop_e uop);
    if (uop_is_fp(uop)) return CLASS_FP;
    unique case (uop)
      UOP_MUL, UOP_MULH, UOP_MULHSU, UOP_MULHU, UOP_MULW,
      UOP_DIV, UOP_DIVU, UOP_REM, UOP_REMU,
      UOP_DIVW, UOP_DIVUW, UOP_REMW, UOP_REMUW:
      return CLASS_MDU;
      UOP_LB, UOP_LH, UOP_LW, UOP_LD, UOP_LBU, UOP_LHU, UOP_LWU, UOP_FLW, UOP_FLD,
      UOP_SB, UOP_SH, UOP_SW, UOP_SD:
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
    return uop inside {UOP_LB, UOP_LH, UOP_LW, UOP_LD, UOP_LBU, UOP_LHU, UOP_LWU, UOP_FLW, UOP_FLD};
  endfunction

  function automatic logic uop_is_div(uop_e uop);
    return uop inside {UOP_DIV, UOP_DIVU, UOP_REM, UOP_REMU, UOP_DIVW, UOP_DIVUW, UOP_REMW,
                       UOP_REMUW};
  endfunction

  function automatic logic uop_is_mul(uop_e uop);
    return uop inside {UOP_MUL, UOP_MULH, UOP_MULHSU, UOP_MULHU, UOP_MULW};
  endfunction

  // FP divide and square root take the FP port's iterative unit
  function automatic logic uop_is_fp_long(uop_e uop);
    return uop inside {UOP_FDIV, UOP_FSQRT};
  endfunction

  function automatic logic uop_is_fma(uop_e uop);
    return uop inside {UOP_FMADD, UOP_FMSUB, UOP_FNMSUB, UOP_FNMADD};
  endfunction

  // FP ops that write an integer register
  function automatic logic uop_fp_int_dest(uop_e uop);
    return uop inside {UOP_FEQ, UOP_FLT, UOP_FLE, UOP_FCLASS, UOP_FMV_X_F, UOP_FCVT_W_F,
                       UOP_FCVT_WU_F, UOP_FCVT_L_F, UOP_FCVT_LU_F};
  endfunction

  // FP ops whose first source is an integer register
  function automatic logic uop_fp_int_src(uop_e uop);
    return uop inside {UOP_FMV_F_X, UOP_FCVT_F_W, UOP_FCVT_F_WU, UOP_FCVT_F_L, UOP_FCVT_F_LU};
  endfunction

  // TAGS
  function automatic logic tag_is_fp(preg_t tag);
    return tag[PREG_W-1];
  endfunction

  function automatic preg_idx_t tag_idx(preg_t tag);
    return tag[PREG_IDX_W-1:0];
  endfunction

  function automatic preg_t int_tag(preg_idx_t idx);
    return {1'b0, idx};
  endfunction

  function automatic preg_t fp_tag(preg_idx_t idx);
    return {1'b1, idx};
  endfunction

  // Row of a register in the status of both files: integer registers first
  localparam int REG_ROW_W = $clog2(NUM_ALL_PREGS);
  typedef logic [REG_ROW_W-1:0] reg_row_t;

  function automatic reg_row_t reg_row(preg_t tag);
    return tag_is_fp(tag) ? reg_row_t'(NUM_PREGS + int'(tag_idx(tag))) : reg_row_t'(tag_idx(tag));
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
    if (part == PART_FP) return CLASS_FP;
    return CLASS_AGU;
  endfunction

  function automatic int part_entries(int part);
    if (part < NUM_ALU) return ALU_ENTRIES;
    if (part == PART_MDU) return MDU_ENTRIES;
    if (part == PART_STD) return STD_ENTRIES;
    if (part == PART_FP) return FP_ENTRIES;
    return AGU_ENTRIES;
  endfunction

  function automatic int part_sources(int part);
    return (part == PART_FP) ? 3 : 2;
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
  localparam int NUM_REG_FLUSH = (NUM_ALL_PREGS + REG_FLUSH_GROUP - 1) / REG_FLUSH_GROUP;

  // Largest reserve a partition grants: two reserves fit in it, and one thread
  // alone can still take a whole group into it
  function automatic int part_reserve_max(int part);
    int half = part_entries(part) / 2;
    int spare = part_entries(part) - DISPATCH_WIDTH;
    return (half < spare) ? half : spare;
  endfunction

endpackage
