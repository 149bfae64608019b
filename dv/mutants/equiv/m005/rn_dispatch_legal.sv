// Dispatch with every register tag of the rename group inside its file.
module rn_dispatch_legal
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        ren_dsp_valid,
    input  dsp_group_t  ren_dsp_group,
    output thread_vec_t dsp_ren_ready,

    input logic                      prf_dsp_init_done,
    input thread_vec_t               rob_all_flush,
    input br_mask_t                  rcv_all_kill_mask,
    input br_mask_t                  rcv_all_clear_mask,
    input shadow_t                   rpl_all_cancel,
    input shadow_t                   rpl_all_confirm,
    input bus_t        [NUM_BUS-1:0] wkup_bus,

    input logic       [NUM_PARTS-1:0][MAX_ENTRIES-1:0] prt_dsp_valid_vec,
    input logic       [NUM_PARTS-1:0][    ENT_IDX_W:0] prt_dsp_free_count,
    input ent_count_t [NUM_PARTS-1:0][NUM_THREADS-1:0] prt_dsp_thread_count,
    input reserve_t                                    rcv_dsp_reserve,

    output preg_t      [2*DISPATCH_WIDTH-1:0] dsp_rgs_ds1_tag,
    input  part_idx_t  [2*DISPATCH_WIDTH-1:0] rgs_dsp_ds1_part,
    output preg_t      [2*DISPATCH_WIDTH-1:0] dsp_rgs_ds2_tag,
    input  reg_state_t [2*DISPATCH_WIDTH-1:0] rgs_dsp_ds2_state,
    output preg_t      [                 1:0] dsp_rgs_ds2_src3_tag,
    input  reg_state_t [                 1:0] rgs_dsp_ds2_src3_state,
    output reg_alloc_t [  DISPATCH_WIDTH-1:0] dsp_rgs_alloc,

    output ent_write_t [NUM_PARTS-1:0][DISPATCH_WIDTH-1:0] dsp_prt_write,
    output pld_write_t [NUM_PARTS-1:0][DISPATCH_WIDTH-1:0] dsp_pld_write
);

  // A tag past the end of its file is not a register, and rename never sends one
  function automatic preg_t legal(preg_t tag);
    int limit = tag_is_fp(tag) ? NUM_FP_PREGS : NUM_PREGS;
    return (int'(tag_idx(tag)) < limit) ? tag : '0;
  endfunction

  dsp_group_t group_legal;

  always_comb begin
    group_legal = ren_dsp_group;
    for (int i = 0; i < DISPATCH_WIDTH; i++) begin
      group_legal[i].src1_tag = legal(ren_dsp_group[i].src1_tag);
      group_legal[i].src2_tag = legal(ren_dsp_group[i].src2_tag);
      group_legal[i].src3_tag = legal(ren_dsp_group[i].src3_tag);
      group_legal[i].dest_tag = legal(ren_dsp_group[i].dest_tag);
    end
  end

  rn_dispatch u_dispatch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ren_dsp_valid         (ren_dsp_valid),
      .ren_dsp_group         (group_legal),
      .dsp_ren_ready         (dsp_ren_ready),
      .prf_dsp_init_done     (prf_dsp_init_done),
      .rob_all_flush         (rob_all_flush),
      .rcv_all_kill_mask     (rcv_all_kill_mask),
      .rcv_all_clear_mask    (rcv_all_clear_mask),
      .rpl_all_cancel        (rpl_all_cancel),
      .rpl_all_confirm       (rpl_all_confirm),
      .wkup_bus              (wkup_bus),
      .prt_dsp_valid_vec     (prt_dsp_valid_vec),
      .prt_dsp_free_count    (prt_dsp_free_count),
      .prt_dsp_thread_count  (prt_dsp_thread_count),
      .rcv_dsp_reserve       (rcv_dsp_reserve),
      .dsp_rgs_ds1_tag       (dsp_rgs_ds1_tag),
      .rgs_dsp_ds1_part      (rgs_dsp_ds1_part),
      .dsp_rgs_ds2_tag       (dsp_rgs_ds2_tag),
      .rgs_dsp_ds2_state     (rgs_dsp_ds2_state),
      .dsp_rgs_ds2_src3_tag  (dsp_rgs_ds2_src3_tag),
      .rgs_dsp_ds2_src3_state(rgs_dsp_ds2_src3_state),
      .dsp_rgs_alloc         (dsp_rgs_alloc),
      .dsp_prt_write         (dsp_prt_write),
      .dsp_pld_write         (dsp_pld_write)
  );

endmodule
