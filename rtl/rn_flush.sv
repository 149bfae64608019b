// Registered flush copies per thread, and output suppression in both flush cycles.
module rn_flush
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  thread_vec_t                        rob_fls_flush,
    output thread_vec_t [NUM_FLUSH_COPIES-1:0] fls_all_flush,
    output thread_vec_t [   NUM_ENT_FLUSH-1:0] fls_ent_flush,
    output thread_vec_t [   NUM_REG_FLUSH-1:0] fls_reg_flush,

    input cmp_t        [    NUM_CMP-1:0] int_rob_cmp,
    input br_mask_t    [NUM_THREADS-1:0] rcv_fls_kill_mask,
    input br_mask_t    [NUM_THREADS-1:0] rcv_fls_clear_mask,
    input br_resolve_t [ NUM_BR_ALU-1:0] int_fe_resolve,
    input lsu_req_t    [            1:0] int_lsu_req,
    input std_data_t                     int_lsu_std,

    output cmp_t        [   NUM_CMP-1:0] cls_rob_cmp,
    output br_mask_t                     cls_all_kill_mask,
    output br_mask_t                     cls_all_clear_mask,
    output br_resolve_t [NUM_BR_ALU-1:0] cls_fe_resolve,
    output lsu_req_t    [           1:0] cls_lsu_req,
    output std_data_t                    cls_lsu_std
);

  // FLUSH COPIES
  // Each copy drives the state of one unit only, and the partition entries
  // take one copy per group of eight, so that no flop drives more than a few
  // tens of loads. The keep attribute stops synthesis from merging the copies
  // back into one flop that reaches every entry and stage.
  (* keep *) thread_vec_t [NUM_FLUSH_COPIES-1:0] flush_q;
  (* keep *) thread_vec_t [   NUM_ENT_FLUSH-1:0] ent_flush_q;
  (* keep *) thread_vec_t [   NUM_REG_FLUSH-1:0] reg_flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q     <= '0;
      ent_flush_q <= '0;
      reg_flush_q <= '0;
    end else begin
      flush_q     <= {NUM_FLUSH_COPIES{rob_fls_flush}};
      ent_flush_q <= {NUM_ENT_FLUSH{rob_fls_flush}};
      reg_flush_q <= {NUM_REG_FLUSH{rob_fls_flush}};
    end
  end

  assign fls_all_flush = flush_q;
  assign fls_ent_flush = ent_flush_q;
  assign fls_reg_flush = reg_flush_q;

  // OUTPUT SUPPRESSION
  // The request cycle uses the raw input, the next cycle a registered copy.
  // Only records of a flushed thread are muted. A muted completion also drops
  // its FP flags, because the FP port sees the request only a cycle later.
  thread_vec_t mute;

  assign mute = rob_fls_flush | flush_q[FLUSH_OUT];

  always_comb begin
    cls_rob_cmp = int_rob_cmp;
    for (int c = 0; c < NUM_CMP; c++) begin
      cls_rob_cmp[c].valid = int_rob_cmp[c].valid && !thread_flushed(mute, int_rob_cmp[c].thread);
      if (!cls_rob_cmp[c].valid) cls_rob_cmp[c].fflags = '0;
    end

    cls_all_kill_mask  = '0;
    cls_all_clear_mask = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!mute[t]) begin
        cls_all_kill_mask  = cls_all_kill_mask | rcv_fls_kill_mask[t];
        cls_all_clear_mask = cls_all_clear_mask | rcv_fls_clear_mask[t];
      end
    end

    cls_fe_resolve = int_fe_resolve;
    for (int b = 0; b < NUM_BR_ALU; b++) begin
      cls_fe_resolve[b].valid = int_fe_resolve[b].valid &&
          !thread_flushed(mute, int_fe_resolve[b].thread);
    end

    cls_lsu_req = int_lsu_req;
    for (int g = 0; g < 2; g++) begin
      cls_lsu_req[g].valid = int_lsu_req[g].valid && !thread_flushed(mute, int_lsu_req[g].thread);
    end

    cls_lsu_std       = int_lsu_std;
    cls_lsu_std.valid = int_lsu_std.valid && !thread_flushed(mute, int_lsu_std.thread);
  end

endmodule
