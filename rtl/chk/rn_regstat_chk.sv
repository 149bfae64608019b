// Bound checker of the register status.
module rn_regstat_chk
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t                       rob_all_flush,
    input reg_alloc_t [  DISPATCH_WIDTH-1:0] dsp_rgs_alloc,
    input preg_t      [2*DISPATCH_WIDTH-1:0] dsp_rgs_ds2_tag,
    input reg_state_t [2*DISPATCH_WIDTH-1:0] rgs_dsp_ds2_state,
    input logic       [     (1<<PREG_W)-1:0] reg_ready,
    input shadow_t    [     (1<<PREG_W)-1:0] reg_shadow
);

  // REGISTER 0
  a_zero_ready :
  assert property (@(posedge clk) disable iff (!rst_n) reg_ready[0] && (reg_shadow[0] == '0));

  for (genvar k = 0; k < 2 * DISPATCH_WIDTH; k++) begin : g_read
    a_zero_reads_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      (dsp_rgs_ds2_tag[k] == '0) |-> rgs_dsp_ds2_state[k].ready
                                     && (rgs_dsp_ds2_state[k].shadow == '0));
  end

  // FLUSH AND ALLOCATION
  a_flush_all_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    all_flushed(rob_all_flush) |=> (&reg_ready) && (reg_shadow == '0));

  for (genvar k = 0; k < DISPATCH_WIDTH; k++) begin : g_alloc
    a_alloc_not_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      dsp_rgs_alloc[k].valid && (dsp_rgs_alloc[k].tag != '0) && !all_flushed(rob_all_flush)
      |=> !reg_ready[$past(
        dsp_rgs_alloc[k].tag
    )]);
  end

endmodule

bind rn_regstat rn_regstat_chk u_regstat_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .rob_all_flush    (rob_all_flush),
    .dsp_rgs_alloc    (dsp_rgs_alloc),
    .dsp_rgs_ds2_tag  (dsp_rgs_ds2_tag),
    .rgs_dsp_ds2_state(rgs_dsp_ds2_state),
    .reg_ready        (reg_ready),
    .reg_shadow       (reg_shadow)
);
