// Bound checker of the per-thread flush and occupancy of the scheduler partition.
module rn_sched_part_thread_chk
  import rn_pkg::*;
#(
    parameter int PART_ID     = 0,
    parameter int NUM_ENTRIES = 24
) (
    input logic clk,
    input logic rst_n,

    input thread_vec_t                       rob_all_flush,
    input br_mask_t                          rcv_all_kill_mask,
    input ent_write_t   [DISPATCH_WIDTH-1:0] dsp_prt_write,
    input ent_release_t [               1:0] port_prt_release,

    input sel_t                         prt_port_sel,
    input logic       [MAX_ENTRIES-1:0] prt_dsp_valid_vec,
    input logic       [    ENT_IDX_W:0] prt_dsp_free_count,
    input ent_count_t [NUM_THREADS-1:0] prt_dsp_thread_count,

    input logic [NUM_ENTRIES-1:0] ent_valid_q,
    input br_mask_t [NUM_ENTRIES-1:0] ent_br_mask_q
);

  // THREAD OF EACH ENTRY, TRACKED FROM THE WRITES
  thread_t [NUM_ENTRIES-1:0] thread_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thread_q <= '0;
    end else begin
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (dsp_prt_write[k].valid && int'(dsp_prt_write[k].idx) < NUM_ENTRIES) begin
          thread_q[dsp_prt_write[k].idx] <= thread_of(dsp_prt_write[k].ent.thread);
        end
      end
    end
  end

  // EVENTS OF THIS CYCLE
  // valid_without_flush is the valid bit that the entry would get from the writes,
  // kills and releases of the cycle alone.
  logic [NUM_ENTRIES-1:0] flushed;
  logic [NUM_ENTRIES-1:0] write_flushed;
  logic [NUM_ENTRIES-1:0] valid_without_flush;
  int                     valid_count         [NUM_THREADS];

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      logic written;
      logic write_killed;
      logic released;
      written          = 1'b0;
      write_killed     = 1'b0;
      write_flushed[i] = 1'b0;
      released         = 1'b0;
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (dsp_prt_write[k].valid && int'(dsp_prt_write[k].idx) == i) begin
          written          = 1'b1;
          write_killed     = br_killed(dsp_prt_write[k].ent.br_mask, rcv_all_kill_mask);
          write_flushed[i] = thread_flushed(rob_all_flush, dsp_prt_write[k].ent.thread);
        end
      end
      for (int c = 0; c < 2; c++) begin
        if (port_prt_release[c].valid && int'(port_prt_release[c].idx) == i) released = 1'b1;
      end
      flushed[i] = ent_valid_q[i] && thread_flushed(rob_all_flush, thread_q[i]);
      if (written) begin
        valid_without_flush[i] = !write_killed;
      end else begin
        valid_without_flush[i] = ent_valid_q[i] && !released &&
            !br_killed(ent_br_mask_q[i], rcv_all_kill_mask);
      end
    end

    for (int t = 0; t < NUM_THREADS; t++) begin
      valid_count[t] = 0;
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        valid_count[t] += int'(ent_valid_q[i] && int'(thread_q[i]) == t);
      end
    end
  end

  // FLUSH OF ONE THREAD
  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_entry
    a_flush_frees :
    assert property (@(posedge clk) disable iff (!rst_n) flushed[i] |=> !ent_valid_q[i])
    else $error("partition %0d: entry %0d of a flushed thread still valid", PART_ID, i);

    a_flush_drops_write :
    assert property (@(posedge clk) disable iff (!rst_n) write_flushed[i] |=> !ent_valid_q[i])
    else $error("partition %0d: write of entry %0d in a flush of its thread taken", PART_ID, i);

    a_flush_spares_other :
    assert property (@(posedge clk) disable iff (!rst_n)
        (|rob_all_flush) && !flushed[i] && !write_flushed[i] |=>
        ent_valid_q[i] == $past(
        valid_without_flush[i]
    ))
    else
      $error(
          "partition %0d: entry %0d of a thread not flushed changed valid in a flush", PART_ID, i
      );
  end

  // OCCUPANCY PER THREAD
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    a_thread_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(prt_dsp_thread_count[t]) == valid_count[t])
    else
      $error(
          "partition %0d: thread %0d count %0d with %0d valid entries",
          PART_ID,
          t,
          prt_dsp_thread_count[t],
          valid_count[t]
      );

    a_flush_empties_thread :
    assert property (@(posedge clk) disable iff (!rst_n)
        rob_all_flush[t] |=> prt_dsp_thread_count[t] == '0)
    else $error("partition %0d: thread %0d holds entries after its flush", PART_ID, t);

    c_flush_alone :
    cover property (@(posedge clk) disable iff (!rst_n)
        rob_all_flush == thread_vec_t'(1 << t) && valid_count[t] > 0 &&
        $countones(
        prt_dsp_valid_vec
    ) > valid_count[t]);
  end

  // SELECT
  a_grant_thread :
  assert property (@(posedge clk) disable iff (!rst_n)
      prt_port_sel.valid |-> int'(prt_port_sel.idx) < NUM_ENTRIES &&
      prt_port_sel.thread == thread_q[prt_port_sel.idx])
  else $error("partition %0d: grant of entry %0d has the wrong thread", PART_ID, prt_port_sel.idx);

  a_grant_not_flushed :
  assert property (@(posedge clk) disable iff (!rst_n) prt_port_sel.valid |-> !thread_flushed(
      rob_all_flush, thread_q[prt_port_sel.idx]
  ))
  else $error("partition %0d: grant of entry %0d of a flushed thread", PART_ID, prt_port_sel.idx);

endmodule

bind rn_sched_part rn_sched_part_thread_chk #(
    .PART_ID    (PART_ID),
    .NUM_ENTRIES(NUM_ENTRIES)
) u_thread_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .rob_all_flush       (rob_all_flush),
    .rcv_all_kill_mask   (rcv_all_kill_mask),
    .dsp_prt_write       (dsp_prt_write),
    .port_prt_release    (port_prt_release),
    .prt_port_sel        (prt_port_sel),
    .prt_dsp_valid_vec   (prt_dsp_valid_vec),
    .prt_dsp_free_count  (prt_dsp_free_count),
    .prt_dsp_thread_count(prt_dsp_thread_count),
    .ent_valid_q         (ent_valid_q),
    .ent_br_mask_q       (ent_br_mask_q)
);
