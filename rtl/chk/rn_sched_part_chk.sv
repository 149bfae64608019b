// Bound checker of the scheduler partition.
module rn_sched_part_chk
  import rn_pkg::*;
#(
    parameter int        PART_ID     = 0,
    parameter op_class_e PART_CLASS  = CLASS_ALU,
    parameter int        NUM_ENTRIES = 24
) (
    input logic clk,
    input logic rst_n,

    input logic                            rob_all_flush,
    input br_mask_t                        rcv_all_kill_mask,
    input shadow_t                         rpl_all_cancel,
    input epoch_t                          rpl_prt_epoch,
    input bus_t       [       NUM_BUS-1:0] wkup_bus,
    input ent_write_t [DISPATCH_WIDTH-1:0] dsp_prt_write,
    input port_open_t                      port_prt_open,

    input sel_t                   prt_port_sel,
    input bus_t                   prt_bus_launch,
    input logic [MAX_ENTRIES-1:0] prt_dsp_valid_vec,
    input logic [    ENT_IDX_W:0] prt_dsp_free_count,

    // start-of-cycle entry state
    input logic     [NUM_ENTRIES-1:0]      ent_valid_q,
    input logic     [NUM_ENTRIES-1:0]      ent_issued_q,
    input epoch_t   [NUM_ENTRIES-1:0]      ent_own_epoch_q,
    input br_mask_t [NUM_ENTRIES-1:0]      ent_br_mask_q,
    input preg_t    [NUM_ENTRIES-1:0][1:0] src_tag_q,
    input logic     [NUM_ENTRIES-1:0][1:0] src_ready_q,
    input logic     [NUM_ENTRIES-1:0][1:0] src_hold_sc,      // after this cycle's scrub end
    input shadow_t  [NUM_ENTRIES-1:0][1:0] src_shadow_q
);

  localparam bit IS_ALU = (PART_CLASS == CLASS_ALU);

  // KIND AND AGE, TRACKED FROM THE WRITES
  // Age is a dispatch sequence number here, independent of the age matrix.
  op_kind_t        [NUM_ENTRIES-1:0] kind_q;
  longint unsigned                   age_seq_q     [NUM_ENTRIES];
  longint unsigned                   write_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q        <= '0;
      write_count_q <= 0;
      for (int i = 0; i < NUM_ENTRIES; i++) age_seq_q[i] <= 0;
    end else begin
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (dsp_prt_write[k].valid && int'(dsp_prt_write[k].idx) < NUM_ENTRIES) begin
          kind_q[dsp_prt_write[k].idx]    <= dsp_prt_write[k].ent.kind;
          age_seq_q[dsp_prt_write[k].idx] <= write_count_q + longint'(unsigned'(k));
        end
      end
      write_count_q <= write_count_q + longint'(unsigned'(DISPATCH_WIDTH));
    end
  end

  function automatic logic older(int a, int b);  // entry a is older than entry b
    return age_seq_q[a] < age_seq_q[b];
  endfunction

  // ELIGIBILITY, RECOMPUTED
  logic [NUM_ENTRIES-1:0] eligible;
  logic [NUM_ENTRIES-1:0] grant;
  int                     older_eligible_count[NUM_ENTRIES];

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      logic    ready_now [2];
      logic    port_open;
      shadow_t start_shadow;
      for (int s = 0; s < 2; s++) begin
        logic woken;
        woken = 1'b0;
        for (int b = 0; b < NUM_BUS; b++) begin
          if (wkup_bus[b].valid && !shadow_hit(
                  wkup_bus[b].shadow, rpl_all_cancel
              ) && wkup_bus[b].tag == src_tag_q[i][s]) begin
            woken = 1'b1;
          end
        end
        ready_now[s] = woken ||
            (src_ready_q[i][s] && !shadow_hit(src_shadow_q[i][s], rpl_all_cancel));
      end
      start_shadow = src_shadow_q[i][0] | src_shadow_q[i][1] |
          (shadow_t'(ent_own_epoch_q[i]) << EPOCH_LSB);
      if (PART_CLASS == CLASS_MDU && kind_q[i].is_mul) port_open = port_prt_open.mul_open;
      else if (PART_CLASS == CLASS_MDU && kind_q[i].is_div) port_open = port_prt_open.div_open;
      else if (PART_CLASS == CLASS_AGU && kind_q[i].is_load) port_open = port_prt_open.load_open;
      else port_open = port_prt_open.any_open;
      eligible[i] = ent_valid_q[i] && !ent_issued_q[i] && ready_now[0] && ready_now[1] &&
          !src_hold_sc[i][0] && !src_hold_sc[i][1] && !shadow_hit(start_shadow, rpl_all_cancel) &&
          !br_killed(ent_br_mask_q[i], rcv_all_kill_mask) && !rob_all_flush && port_open;
      grant[i] = prt_port_sel.valid && int'(prt_port_sel.idx) == i;
    end
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      older_eligible_count[i] = 0;
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        if (j != i && ent_valid_q[j] && eligible[j] && older(j, i)) older_eligible_count[i]++;
      end
    end
  end

  // OCCUPANCY
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(prt_dsp_free_count) + $countones(
      prt_dsp_valid_vec
  ) == NUM_ENTRIES)
  else
    $error(
        "partition %0d: free count %0d with %0d valid entries",
        PART_ID,
        prt_dsp_free_count,
        $countones(
            prt_dsp_valid_vec
        )
    );

  a_valid_vec :
  assert property (@(posedge clk) disable iff (!rst_n)
      prt_dsp_valid_vec == MAX_ENTRIES'(ent_valid_q))
  else $error("partition %0d: valid vector differs from the entries", PART_ID);

  // DISPATCH WRITES
  for (genvar k = 0; k < DISPATCH_WIDTH; k++) begin : g_write
    a_write_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        dsp_prt_write[k].valid |->
        int'(dsp_prt_write[k].idx) < NUM_ENTRIES && !ent_valid_q[dsp_prt_write[k].idx])
    else $error("partition %0d: slot %0d writes valid entry %0d", PART_ID, k, dsp_prt_write[k].idx);

    for (genvar m = k + 1; m < DISPATCH_WIDTH; m++) begin : g_pair
      a_write_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
          dsp_prt_write[k].valid && dsp_prt_write[m].valid |->
          dsp_prt_write[k].idx != dsp_prt_write[m].idx)
      else $error("partition %0d: slots %0d and %0d write one entry", PART_ID, k, m);
    end
  end

  // SELECT
  a_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      prt_port_sel.valid |-> int'(prt_port_sel.idx) < NUM_ENTRIES && eligible[prt_port_sel.idx])
  else $error("partition %0d: grant of entry %0d that is not eligible", PART_ID, prt_port_sel.idx);

  a_grant_not_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      prt_port_sel.valid |-> !ent_issued_q[prt_port_sel.idx])
  else $error("partition %0d: issued entry %0d selected again", PART_ID, prt_port_sel.idx);

  a_grant_when_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) (|eligible) |-> prt_port_sel.valid)
  else $error("partition %0d: eligible entries but no grant", PART_ID);

  a_grant_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      prt_port_sel.valid |-> older_eligible_count[prt_port_sel.idx] == 0)
  else
    $error(
        "partition %0d: entry %0d granted over an older eligible entry", PART_ID, prt_port_sel.idx
    );

  // SHADOWS
  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_entry
    for (genvar s = 0; s < 2; s++) begin : g_src
      a_shadow_needs_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
          !src_ready_q[i][s] |-> src_shadow_q[i][s] == '0)
      else
        $error("partition %0d: entry %0d source %0d keeps a shadow while waiting", PART_ID, i, s);
    end

    a_own_epoch_needs_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ent_issued_q[i] |-> ent_own_epoch_q[i] == '0)
    else $error("partition %0d: entry %0d keeps an epoch while not issued", PART_ID, i);
  end

  // BUS LAUNCH
  if (IS_ALU) begin : g_launch
    a_launch :
    assert property (@(posedge clk) disable iff (!rst_n)
        prt_port_sel.valid && prt_port_sel.dest_tag != '0 |=>
        prt_bus_launch.valid && prt_bus_launch.tag == $past(
        prt_port_sel.dest_tag
    ) && prt_bus_launch.shadow == $past(
        prt_port_sel.shadow
    ))
    else $error("partition %0d: grant did not launch its bus", PART_ID);

    a_no_launch :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(prt_port_sel.valid && prt_port_sel.dest_tag != '0) |=> !prt_bus_launch.valid)
    else $error("partition %0d: bus launched without a grant", PART_ID);

    a_sel_epoch :
    assert property (@(posedge clk) disable iff (!rst_n)
        prt_port_sel.valid |->
        (prt_port_sel.shadow[EPOCH_LSB+:NUM_EPOCHS] & rpl_prt_epoch) == rpl_prt_epoch)
    else $error("partition %0d: grant without the read epoch", PART_ID);
  end else begin : g_no_launch
    a_no_launch :
    assert property (@(posedge clk) disable iff (!rst_n) !prt_bus_launch.valid)
    else $error("partition %0d: bus launched by a partition without a bus", PART_ID);
  end

  // ISSUE BOUND
  // While an entry stays ready, every cycle it is eligible and not granted must
  // be matched by a distinct eligibility run of an older entry. Runs are counted
  // when they are under way as the wait starts and when they begin later, so an
  // older entry that is reverted and becomes eligible again counts again. Port
  // closures, kills and cancels only remove cycles from the wait.
  logic [NUM_ENTRIES-1:0] candidate;
  logic [NUM_ENTRIES-1:0] candidate_q;
  logic [NUM_ENTRIES-1:0] eligible_q;
  int                     wait_count_q [NUM_ENTRIES];
  int                     wait_count_d [NUM_ENTRIES];
  int                     token_count_q[NUM_ENTRIES];
  int                     token_count_d[NUM_ENTRIES];

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      int tokens;
      candidate[i] = ent_valid_q[i] && !ent_issued_q[i] && !src_hold_sc[i][0] && !src_hold_sc[i][1];
      tokens = 0;
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        if (j != i && ent_valid_q[j] && eligible[j] && older(
                j, i
            ) && (!candidate_q[i] || !eligible_q[j])) begin
          tokens++;
        end
      end
      if (!candidate[i]) begin
        wait_count_d[i]  = 0;
        token_count_d[i] = 0;
      end else begin
        wait_count_d[i]  = (candidate_q[i] ? wait_count_q[i] : 0) + int'(eligible[i] && !grant[i]);
        token_count_d[i] = (candidate_q[i] ? token_count_q[i] : 0) + tokens;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_q <= '0;
      eligible_q  <= '0;
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        wait_count_q[i]  <= 0;
        token_count_q[i] <= 0;
      end
    end else begin
      candidate_q <= candidate;
      eligible_q  <= eligible;
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        wait_count_q[i]  <= wait_count_d[i];
        token_count_q[i] <= token_count_d[i];
      end
    end
  end

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_bound
    a_issue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_count_d[i] <= token_count_d[i])
    else
      $error(
          "partition %0d: entry %0d waited %0d eligible cycles behind %0d older runs",
          PART_ID,
          i,
          wait_count_d[i],
          token_count_d[i]
      );
  end

endmodule

bind rn_sched_part rn_sched_part_chk #(
    .PART_ID    (PART_ID),
    .PART_CLASS (PART_CLASS),
    .NUM_ENTRIES(NUM_ENTRIES)
) u_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .rob_all_flush     (rob_all_flush),
    .rcv_all_kill_mask (rcv_all_kill_mask),
    .rpl_all_cancel    (rpl_all_cancel),
    .rpl_prt_epoch     (rpl_prt_epoch),
    .wkup_bus          (wkup_bus),
    .dsp_prt_write     (dsp_prt_write),
    .port_prt_open     (port_prt_open),
    .prt_port_sel      (prt_port_sel),
    .prt_bus_launch    (prt_bus_launch),
    .prt_dsp_valid_vec (prt_dsp_valid_vec),
    .prt_dsp_free_count(prt_dsp_free_count),
    .ent_valid_q       (ent_valid_q),
    .ent_issued_q      (ent_issued_q),
    .ent_own_epoch_q   (ent_own_epoch_q),
    .ent_br_mask_q     (ent_br_mask_q),
    .src_tag_q         (src_tag_q),
    .src_ready_q       (src_ready_q),
    .src_hold_sc       (src_hold_sc),
    .src_shadow_q      (src_shadow_q)
);
