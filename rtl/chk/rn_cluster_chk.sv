// Assertions on the cluster ports around a flush and on the load broadcasts.
module rn_cluster_chk
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t                        rob_cls_flush,
    input thread_vec_t [NUM_FLUSH_COPIES-1:0] fls_all_flush,

    input thread_vec_t                   dsp_ren_ready,
    input cmp_t         [   NUM_CMP-1:0] cls_rob_cmp,
    input br_mask_t                      cls_all_kill_mask,
    input br_mask_t                      cls_all_clear_mask,
    input br_resolve_t  [NUM_BR_ALU-1:0] cls_fe_resolve,
    input lsu_req_t     [           1:0] cls_lsu_req,
    input std_data_t                     cls_lsu_std,
    input fill_notice_t [           1:0] lsu_cls_fill_notice,
    input logic         [           1:0] cls_lsu_fill_ready,

    input bus_t       [  NUM_BUS-1:0]                  wkup_bus,
    input logic       [NUM_PARTS-1:0][MAX_ENTRIES-1:0] prt_dsp_valid_vec,
    input logic       [NUM_PARTS-1:0][    ENT_IDX_W:0] prt_dsp_free_count,
    input ent_count_t [NUM_PARTS-1:0][NUM_THREADS-1:0] prt_dsp_thread_count,

    input logic           [1:0] agu_rpl_slot_req,
    input ld_slot_grant_t [1:0] rpl_agu_slot_grant,

    input wb_t  [   NUM_WR-1:0] wb_r1,
    input wb_t  [NUM_FP_WR-1:0] fwb_r1,
    input logic                 prf_dsp_init_done
);

  // FLUSH CYCLES
  // F is the request cycle, F+1 the cycle of the registered copies, and F+2 the first
  // cycle after the state was cleared. Each thread has its own three cycles.
  thread_vec_t flush_next;
  thread_vec_t flush_after;
  thread_vec_t mute;
  thread_vec_t ports_quiet;  // per thread, no record of it on any port

  assign flush_next = fls_all_flush[FLUSH_RCV];
  assign mute = rob_cls_flush | flush_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_after <= '0;
    else flush_after <= flush_next;
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ports_quiet[t] = !(cls_lsu_std.valid && (thread_of(cls_lsu_std.thread) == t));
      for (int c = 0; c < NUM_CMP; c++) begin
        ports_quiet[t] &= !(cls_rob_cmp[c].valid && (thread_of(cls_rob_cmp[c].thread) == t));
      end
      for (int b = 0; b < NUM_BR_ALU; b++) begin
        ports_quiet[t] &= !(cls_fe_resolve[b].valid && (thread_of(cls_fe_resolve[b].thread) == t));
      end
      for (int g = 0; g < 2; g++) begin
        ports_quiet[t] &= !(cls_lsu_req[g].valid && (thread_of(cls_lsu_req[g].thread) == t));
      end
    end
  end

  for (genvar k = 1; k < NUM_FLUSH_COPIES; k++) begin : g_copy
    a_flush_copies_equal :
    assert property (@(posedge clk) disable iff (!rst_n) fls_all_flush[k] == fls_all_flush[0]);
  end

  // With one thread every valid output record names thread 0.
  if (NUM_THREADS == 1) begin : g_one_thread
    logic other_thread_seen;

    always_comb begin
      other_thread_seen = cls_lsu_std.valid && cls_lsu_std.thread;
      for (int c = 0; c < NUM_CMP; c++) begin
        other_thread_seen |= cls_rob_cmp[c].valid && cls_rob_cmp[c].thread;
      end
      for (int b = 0; b < NUM_BR_ALU; b++) begin
        other_thread_seen |= cls_fe_resolve[b].valid && cls_fe_resolve[b].thread;
      end
      for (int g = 0; g < 2; g++) begin
        other_thread_seen |= cls_lsu_req[g].valid && cls_lsu_req[g].thread;
      end
    end

    a_thread_zero :
    assert property (@(posedge clk) disable iff (!rst_n) !other_thread_seen);
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    a_quiet_in_flush :
    assert property (@(posedge clk) disable iff (!rst_n) mute[t] |-> ports_quiet[t]);

    // Nothing of the thread that was in flight before the flush reaches a port once its
    // state is cleared, and its entries are gone.
    a_quiet_after_flush :
    assert property (@(posedge clk) disable iff (!rst_n) flush_after[t] |-> ports_quiet[t]);

    for (genvar p = 0; p < NUM_PARTS; p++) begin : g_part
      a_thread_empty_after_flush :
      assert property (@(posedge clk) disable iff (!rst_n)
          flush_after[t] |-> (prt_dsp_thread_count[p][t] == '0));
    end
  end

  for (genvar g = 0; g < 2; g++) begin : g_fill
    a_fill_refused_in_flush :
    assert property (@(posedge clk) disable iff (!rst_n)
        lsu_cls_fill_notice[g].valid && thread_flushed(
        mute, lsu_cls_fill_notice[g].thread
    ) |-> !cls_lsu_fill_ready[g]);
  end

  // Kill and clear masks carry no thread, so only a flush of every thread clears them.
  a_masks_quiet_in_full_flush :
  assert property (@(posedge clk) disable iff (!rst_n) all_flushed(
      mute
  ) |-> (cls_all_kill_mask == '0) && (cls_all_clear_mask == '0));

  a_ready_low_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) (flush_next != '0) |-> (dsp_ren_ready == '0));

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_part
    a_part_empty_after_full_flush :
    assert property (@(posedge clk) disable iff (!rst_n) all_flushed(
        flush_after
    ) |-> (prt_dsp_valid_vec[p] == '0) && (32'(prt_dsp_free_count[p]) == part_entries(
        p
    )));
  end

  // A bus shows the launch of the cycle before, and nothing is launched in F+1 of a full
  // flush. Buses carry no thread, so a one-thread flush is checked at the ports only.
  for (genvar b = 0; b < NUM_BUS; b++) begin : g_bus
    a_bus_quiet_after_flush :
    assert property (@(posedge clk) disable iff (!rst_n) all_flushed(
        flush_after
    ) |-> !wkup_bus[b].valid);
  end

  // LOAD BROADCASTS
  // A load bus carries the broadcast launched in the cycle before. Unless that was a fill,
  // it is a load in A+1, which holds a tracker slot and carries that slot's bit.
  for (genvar g = 0; g < 2; g++) begin : g_agu
    logic fill_take;

    assign fill_take = lsu_cls_fill_notice[g].valid && cls_lsu_fill_ready[g];

    a_load_slot_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
        agu_rpl_slot_req[g] |-> rpl_agu_slot_grant[g].valid);

    a_load_bus_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        !fill_take ##1 wkup_bus[BUS_LD0+g].valid |->
        $past(
        agu_rpl_slot_req[g]
    ) && wkup_bus[BUS_LD0+g].shadow[$past(
        rpl_agu_slot_grant[g].slot
    )]);
  end

  // FP RESULTS AND LOADS
  // Only the FP port reports flags, never beside a machine check and never
  // on a muted or idle channel.
  for (genvar c = 0; c < NUM_CMP; c++) begin : g_flags
    if (c == CMP_FPU) begin : g_fpu
      a_no_flags_on_mcheck :
      assert property (@(posedge clk) disable iff (!rst_n)
          cls_rob_cmp[c].valid && cls_rob_cmp[c].mcheck |-> cls_rob_cmp[c].fflags == '0);
      a_flags_live_only :
      assert property (@(posedge clk) disable iff (!rst_n)
          cls_rob_cmp[c].fflags != '0 |-> cls_rob_cmp[c].valid);
    end else begin : g_other
      a_no_flags :
      assert property (@(posedge clk) disable iff (!rst_n)
          cls_rob_cmp[c].valid |-> cls_rob_cmp[c].fflags == '0);
    end
  end

  // A boxed word is asked for by a word load into the FP file only.
  for (genvar g = 0; g < 2; g++) begin : g_fp_load
    a_fp_single_load :
    assert property (@(posedge clk) disable iff (!rst_n)
        cls_lsu_req[g].valid && cls_lsu_req[g].fp_single |->
        cls_lsu_req[g].is_load && tag_is_fp(
        cls_lsu_req[g].dest_tag
    ) && cls_lsu_req[g].size == MEM_WORD);
  end

  // Only the load ports and the FP port write FP registers, and the FP file
  // takes exactly their records.
  for (genvar w = 0; w < NUM_WR; w++) begin : g_write_class
    if (w != BUS_FPU && w != BUS_LD0 && w != BUS_LD1) begin : g_int_only
      a_int_port_class :
      assert property (@(posedge clk) disable iff (!rst_n) wb_r1[w].valid |-> !tag_is_fp(
          wb_r1[w].tag
      ));
    end
  end

  // A record with its valid low may carry unknown data, so tag and data are
  // compared only under the valid.
  function automatic logic same_write(wb_t taken, wb_t record);
    return (taken.valid === record.valid) &&
        (!record.valid || (taken.tag === record.tag && taken.data === record.data));
  endfunction

  a_fp_writes :
  assert property (@(posedge clk) disable iff (!rst_n) same_write(
      fwb_r1[FWR_FPU], wb_r1[BUS_FPU]
  ) && same_write(
      fwb_r1[FWR_LD0], wb_r1[BUS_LD0]
  ) && same_write(
      fwb_r1[FWR_LD1], wb_r1[BUS_LD1]
  ));

  // Dispatch opens only once both files are cleared.
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) dsp_ren_ready != '0 |-> prf_dsp_init_done);

endmodule

bind rn_cluster rn_cluster_chk u_cluster_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .rob_cls_flush       (rob_cls_flush),
    .fls_all_flush       (fls_all_flush),
    .dsp_ren_ready       (dsp_ren_ready),
    .cls_rob_cmp         (cls_rob_cmp),
    .cls_all_kill_mask   (cls_all_kill_mask),
    .cls_all_clear_mask  (cls_all_clear_mask),
    .cls_fe_resolve      (cls_fe_resolve),
    .cls_lsu_req         (cls_lsu_req),
    .cls_lsu_std         (cls_lsu_std),
    .lsu_cls_fill_notice (lsu_cls_fill_notice),
    .cls_lsu_fill_ready  (cls_lsu_fill_ready),
    .wkup_bus            (wkup_bus),
    .prt_dsp_valid_vec   (prt_dsp_valid_vec),
    .prt_dsp_free_count  (prt_dsp_free_count),
    .prt_dsp_thread_count(prt_dsp_thread_count),
    .agu_rpl_slot_req    (agu_rpl_slot_req),
    .rpl_agu_slot_grant  (rpl_agu_slot_grant),
    .wb_r1               (wb_r1),
    .fwb_r1              (fwb_r1),
    .prf_dsp_init_done   (prf_dsp_init_done)
);
