// Assertions on the store-data port.
module rn_std_chk
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               rob_all_flush,
    input logic               byp_std_use_rf,
    input ecc_flag_t          prf_std_ecc,
    input std_data_t          std_lsu_data,
    input cmp_t               std_rob_cmp,
    input ent_release_t [1:0] std_prt_release,
    input ent_revert_t  [1:0] std_prt_revert,
    input err_event_t         std_all_err
);

  // Data from a register with an error never leaves
  a_no_send_on_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    std_lsu_data.valid |-> !(byp_std_use_rf && (prf_std_ecc.single_bit || prf_std_ecc.double_bit)));

  // An entry is either released with its completion or reverted, never both
  a_release_with_cmp :
  assert property (@(posedge clk) disable iff (!rst_n)
    std_rob_cmp.valid == std_prt_release[0].valid);
  a_release_or_revert :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(std_prt_release[0].valid && std_prt_revert[0].valid));

  // A revert is always an ECC replay of source 1 and reports its error
  a_revert_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    std_prt_revert[0].valid |-> std_prt_revert[0].fix == 2'b01 && std_all_err.valid &&
      std_all_err.kind == ERR_ECC_SINGLE);
  a_mcheck_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    std_rob_cmp.valid && std_rob_cmp.mcheck |-> std_all_err.valid);

  // Flush wins over a completion, release or revert in its cycle
  a_nothing_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    rob_all_flush |-> !std_rob_cmp.valid && !std_prt_release[0].valid && !std_prt_revert[0].valid);

  // Channel 1 is never used
  a_channel_one_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !std_prt_release[1].valid && !std_prt_revert[1].valid);

endmodule

bind rn_std rn_std_chk u_std_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rob_all_flush  (rob_all_flush),
    .byp_std_use_rf (byp_std_use_rf),
    .prf_std_ecc    (prf_std_ecc),
    .std_lsu_data   (std_lsu_data),
    .std_rob_cmp    (std_rob_cmp),
    .std_prt_release(std_prt_release),
    .std_prt_revert (std_prt_revert),
    .std_all_err    (std_all_err)
);
