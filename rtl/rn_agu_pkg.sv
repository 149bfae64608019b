// Records passed between the address stages and the load pipeline of an AGU port.
package rn_agu_pkg;
  import rn_pkg::*;

  // Load in A+1, sent to the LSU or answered by the port
  typedef struct packed {
    ent_idx_t idx;
    preg_t    dest_tag;
    rob_idx_t rob_idx;
    logic     part;
    br_mask_t br_mask;
    logic     replay;    // plain single-bit base error, not sent, takes no slot
    logic     mcheck;    // answered by the port, not sent
    thread_t  thread;
  } agu_load_t;

endpackage
