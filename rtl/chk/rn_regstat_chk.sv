// Bound checker of the register status.
module rn_regstat_chk
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t                        rob_all_flush,
    input shadow_t                            rpl_all_cancel,
    input shadow_t                            rpl_all_confirm,
    input bus_t        [         NUM_BUS-1:0] wkup_bus,
    input reg_alloc_t  [  DISPATCH_WIDTH-1:0] dsp_rgs_alloc,
    input preg_t       [2*DISPATCH_WIDTH-1:0] dsp_rgs_ds2_tag,
    input reg_state_t  [2*DISPATCH_WIDTH-1:0] rgs_dsp_ds2_state,
    input preg_t       [                 1:0] dsp_rgs_ds2_src3_tag,
    input reg_state_t  [                 1:0] rgs_dsp_ds2_src3_state,
    input logic        [     (1<<PREG_W)-1:0] reg_ready,
    input shadow_t     [     (1<<PREG_W)-1:0] reg_shadow,
    input part_idx_t   [     (1<<PREG_W)-1:0] reg_part
);

  localparam int TagSpace = 1 << PREG_W;

  // REGISTER 0
  a_zero_ready :
  assert property (@(posedge clk) disable iff (!rst_n) reg_ready[0] && (reg_shadow[0] == '0));

  for (genvar k = 0; k < 2 * DISPATCH_WIDTH; k++) begin : g_read
    a_zero_reads_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      (dsp_rgs_ds2_tag[k] == '0) |-> rgs_dsp_ds2_state[k].ready
                                     && (rgs_dsp_ds2_state[k].shadow == '0));
  end

  for (genvar k = 0; k < 2; k++) begin : g_read_src3
    a_zero_reads_ready_src3 :
    assert property (@(posedge clk) disable iff (!rst_n)
      (dsp_rgs_ds2_src3_tag[k] == '0) |-> rgs_dsp_ds2_src3_state[k].ready
                                          && (rgs_dsp_ds2_src3_state[k].shadow == '0));

    a_src3_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      rgs_dsp_ds2_src3_state[k].ready == reg_ready[dsp_rgs_ds2_src3_tag[k]]
      && rgs_dsp_ds2_src3_state[k].shadow == reg_shadow[dsp_rgs_ds2_src3_tag[k]]);
  end

  // The two files are kept apart: the registers of one index in both files are
  // separate rows, and integer register 0 alone is hardwired.
  c_fp_zero_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) !reg_ready[fp_tag('0)]);

  // FLUSH AND ALLOCATION
  a_flush_all_ready :
  assert property (@(posedge clk) disable iff (!rst_n) all_flushed(
      rob_all_flush
  ) |=> (&reg_ready) && (reg_shadow == '0));

  for (genvar k = 0; k < DISPATCH_WIDTH; k++) begin : g_alloc
    a_alloc_not_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      dsp_rgs_alloc[k].valid && (dsp_rgs_alloc[k].tag != '0) && !all_flushed(
        rob_all_flush
    ) |=> !reg_ready[$past(
        dsp_rgs_alloc[k].tag
    )]);
  end

  // ONE-THREAD FLUSH
  // Short of a full flush, a register that no allocation, bus, cancel or
  // confirm touched keeps its state, whatever thread was flushed.
  logic      [TagSpace-1:0] touched;
  logic      [TagSpace-1:0] untouched_q;
  logic      [TagSpace-1:0] changed;
  logic                     ready_q     [TagSpace];
  shadow_t                  shadow_q    [TagSpace];
  part_idx_t                part_q      [TagSpace];

  always_comb begin
    for (int r = 0; r < TagSpace; r++) begin
      touched[r] = shadow_hit(reg_shadow[r], rpl_all_cancel | rpl_all_confirm);
      for (int b = 0; b < NUM_BUS; b++) begin
        if (wkup_bus[b].valid && (int'(wkup_bus[b].tag) == r)) touched[r] = 1'b1;
      end
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (dsp_rgs_alloc[k].valid && (int'(dsp_rgs_alloc[k].tag) == r)) touched[r] = 1'b1;
      end
      changed[r] = (reg_ready[r] != ready_q[r]) || (reg_shadow[r] != shadow_q[r])
                   || (reg_part[r] != part_q[r]);
    end
  end

  always_ff @(posedge clk) begin
    untouched_q <= all_flushed(rob_all_flush) ? '0 : ~touched;
    for (int r = 0; r < TagSpace; r++) begin
      ready_q[r]  <= reg_ready[r];
      shadow_q[r] <= reg_shadow[r];
      part_q[r]   <= reg_part[r];
    end
  end

  a_untouched_kept :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) |-> (changed & untouched_q) == '0);

endmodule

bind rn_regstat rn_regstat_chk u_regstat_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .rob_all_flush         (rob_all_flush[0]),
    .rpl_all_cancel        (rpl_all_cancel),
    .rpl_all_confirm       (rpl_all_confirm),
    .wkup_bus              (wkup_bus),
    .dsp_rgs_alloc         (dsp_rgs_alloc),
    .dsp_rgs_ds2_tag       (dsp_rgs_ds2_tag),
    .rgs_dsp_ds2_state     (rgs_dsp_ds2_state),
    .dsp_rgs_ds2_src3_tag  (dsp_rgs_ds2_src3_tag),
    .rgs_dsp_ds2_src3_state(rgs_dsp_ds2_src3_state),
    .reg_ready             (reg_ready),
    .reg_shadow            (reg_shadow),
    .reg_part              (reg_part)
);
