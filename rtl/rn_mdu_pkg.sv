// Records passed between the operand check and the execute units of the MDU port.
package rn_mdu_pkg;
  import rn_pkg::*;

  // Op variant, decoded from the payload in RR so that EX starts from flops
  typedef struct packed {
    uop_e uop;
    logic mul_high;     // upper product half
    logic mul_word;     // MULW
    logic src1_signed;  // multiply operand signs
    logic src2_signed;
    logic div_word;
    logic div_signed;
  } mdu_op_t;

  // An op in EX, after its operand check
  typedef struct packed {
    logic         valid;      // live or not, loads the data flops of the unit
    logic         killed;     // by this cycle's kill, which reaches no data enable
    logic         mul_start;
    logic         div_start;
    logic         is_div;
    ent_idx_t     idx;
    preg_t        dest_tag;
    rob_idx_t     rob_idx;
    logic         part;
    thread_t      thread;
    br_mask_t     br_mask;
    logic         mcheck;
    mdu_op_t      op;
    xdata_t [1:0] operand;
  } mdu_ex_t;

endpackage
