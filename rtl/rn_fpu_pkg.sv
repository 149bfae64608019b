// Records passed between the operand check and the execute units of the FP port.
package rn_fpu_pkg;
  import rn_pkg::*;

  // RECORDS
  // Pipelined unit of an op, decoded from the payload in RR
  typedef enum logic [1:0] {
    FPU_FMA   = 2'd0,
    FPU_SHORT = 2'd1,
    FPU_CVT   = 2'd2
  } fpu_unit_e;

  // An op in EX1, after its operand check
  typedef struct packed {
    logic                 valid;       // live or not, loads the data flops of the units
    logic                 killed;      // by this cycle's kill, which reaches no data enable
    logic                 pipe_start;
    logic                 div_start;
    logic                 is_div;
    fpu_unit_e            unit;
    ent_idx_t             idx;
    preg_t                dest_tag;
    rob_idx_t             rob_idx;
    logic                 part;
    thread_t              thread;
    br_mask_t             br_mask;
    logic                 mcheck;
    fp_op_t               op;
    xdata_t [MAX_SRC-1:0] operand;
  } fpu_ex_t;

  // An op in the pipe past EX1, which carries no shadow
  typedef struct packed {
    ent_idx_t   idx;
    preg_t      dest_tag;
    rob_idx_t   rob_idx;
    logic       part;
    thread_t    thread;
    br_mask_t   br_mask;
    logic       mcheck;
    logic [2:0] result_sel;  // FMA, short, conversion; none under a machine check
  } fpu_pipe_t;

  // UNIT DECODE
  function automatic fpu_unit_e fpu_unit_of(uop_e uop);
    if (uop inside {UOP_FMADD, UOP_FMSUB, UOP_FNMSUB, UOP_FNMADD, UOP_FADD, UOP_FSUB, UOP_FMUL}) begin
      return FPU_FMA;
    end
    if (uop inside {[UOP_FCVT_W_F : UOP_FCVT_F_F]}) return FPU_CVT;
    return FPU_SHORT;
  endfunction

endpackage
