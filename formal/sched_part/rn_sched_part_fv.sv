module rn_sched_part_fv
  import rn_pkg::*;
#(
    parameter int CLASS_ID = 0  // op_class_e value, set from the proof script
) (
    input logic clk,

    input logic                              rob_all_flush,
    input br_mask_t                          rcv_all_kill_mask,
    input br_mask_t                          rcv_all_clear_mask,
    input shadow_t                           rpl_all_cancel,
    input shadow_t                           rpl_all_confirm,
    input epoch_t                            rpl_prt_epoch,
    input bus_t         [       NUM_BUS-1:0] wkup_bus,
    input ent_write_t   [DISPATCH_WIDTH-1:0] dsp_prt_write,
    input port_open_t                        port_prt_open,
    input ent_release_t [               1:0] port_prt_release,
    input ent_revert_t  [               1:0] port_prt_revert,
    input scrub_done_t                       prf_prt_scrub_done
);

  localparam op_class_e PART_CLASS = op_class_e'(CLASS_ID);
  localparam int NUM_ENTRIES = 4;
  localparam int TAG_BITS = 4;  // registers 0 to 15 only

  // RESET
  // Reset is asserted in the first cycle and released for good afterwards.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // DESIGN
  sel_t                   prt_port_sel;
  bus_t                   prt_bus_launch;
  logic [MAX_ENTRIES-1:0] prt_dsp_valid_vec;
  logic [    ENT_IDX_W:0] prt_dsp_free_count;

  rn_sched_part #(
      .PART_ID    (0),
      .PART_CLASS (PART_CLASS),
      .NUM_ENTRIES(NUM_ENTRIES)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .rob_all_flush     (rob_all_flush),
      .rcv_all_kill_mask (rcv_all_kill_mask),
      .rcv_all_clear_mask(rcv_all_clear_mask),
      .rpl_all_cancel    (rpl_all_cancel),
      .rpl_all_confirm   (rpl_all_confirm),
      .rpl_prt_epoch     (rpl_prt_epoch),
      .wkup_bus          (wkup_bus),
      .dsp_prt_write     (dsp_prt_write),
      .port_prt_open     (port_prt_open),
      .port_prt_release  (port_prt_release),
      .port_prt_revert   (port_prt_revert),
      .prf_prt_scrub_done(prf_prt_scrub_done),
      .prt_port_sel      (prt_port_sel),
      .prt_bus_launch    (prt_bus_launch),
      .prt_dsp_valid_vec (prt_dsp_valid_vec),
      .prt_dsp_free_count(prt_dsp_free_count)
  );

  // ENVIRONMENT
  // Tags keep the package width, so 4-bit tags are modelled by keeping every
  // tag below 16. Dispatch writes only free entries, each at most once a cycle.
  function automatic logic small_tag(preg_t tag);
    return (tag >> TAG_BITS) == '0;
  endfunction

  always_comb begin
    for (int b = 0; b < NUM_BUS; b++) begin
      assume (small_tag(wkup_bus[b].tag));
    end
    assume (small_tag(prf_prt_scrub_done.tag));
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      assume (small_tag(dsp_prt_write[k].ent.src1.tag));
      assume (small_tag(dsp_prt_write[k].ent.src2.tag));
      assume (small_tag(dsp_prt_write[k].ent.dest_tag));
      assume (!dsp_prt_write[k].valid ||
              (int'(dsp_prt_write[k].idx) < NUM_ENTRIES &&
               !prt_dsp_valid_vec[dsp_prt_write[k].idx]));
      for (int m = k + 1; m < DISPATCH_WIDTH; m++) begin
        assume (!(dsp_prt_write[k].valid && dsp_prt_write[m].valid) ||
                dsp_prt_write[k].idx != dsp_prt_write[m].idx);
      end
    end
  end

  // OCCUPANCY
  function automatic int valid_count(logic [MAX_ENTRIES-1:0] vec);
    int count;
    count = 0;
    for (int i = 0; i < MAX_ENTRIES; i++) count += int'(vec[i]);
    return count;
  endfunction

  a_free_count :
  assert property (@(posedge clk) !rst_n || int'(prt_dsp_free_count) + valid_count(
      prt_dsp_valid_vec
  ) == NUM_ENTRIES);

endmodule

// Issue bound, bound into the partition for its internal state.
module rn_sched_part_fv_bound
  import rn_pkg::*;
#(
    parameter op_class_e PART_CLASS  = CLASS_ALU,
    parameter int        NUM_ENTRIES = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                            rob_all_flush,
    input br_mask_t                        rcv_all_kill_mask,
    input shadow_t                         rpl_all_cancel,
    input bus_t       [       NUM_BUS-1:0] wkup_bus,
    input ent_write_t [DISPATCH_WIDTH-1:0] dsp_prt_write,
    input port_open_t                      port_prt_open,
    input scrub_done_t                     prf_prt_scrub_done,
    input sel_t                            prt_port_sel,

    input logic     [NUM_ENTRIES-1:0]      ent_valid_q,
    input logic     [NUM_ENTRIES-1:0]      ent_issued_q,
    input epoch_t   [NUM_ENTRIES-1:0]      ent_own_epoch_q,
    input br_mask_t [NUM_ENTRIES-1:0]      ent_br_mask_q,
    input preg_t    [NUM_ENTRIES-1:0][1:0] src_tag_q,
    input logic     [NUM_ENTRIES-1:0][1:0] src_ready_q,
    input logic     [NUM_ENTRIES-1:0][1:0] src_hold_q,
    input shadow_t  [NUM_ENTRIES-1:0][1:0] src_shadow_q
);

  localparam int COUNT_W = 4;
  localparam int COUNT_MAX = (1 << COUNT_W) - 1;

  // OWN AGE ORDER AND KIND
  // older_q[i][j] is set when entry j was written before entry i.
  logic     [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] older_q;
  op_kind_t [NUM_ENTRIES-1:0]                  kind_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older_q <= '0;
      kind_q  <= '0;
    end else begin
      logic [NUM_ENTRIES-1:0] earlier;
      earlier = '0;
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (dsp_prt_write[k].valid) begin
          for (int i = 0; i < NUM_ENTRIES; i++) older_q[i][dsp_prt_write[k].idx] <= 1'b0;
        end
      end
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (dsp_prt_write[k].valid) begin
          older_q[dsp_prt_write[k].idx] <= (ent_valid_q | earlier) &
              ~(NUM_ENTRIES'(1) << dsp_prt_write[k].idx);
          kind_q[dsp_prt_write[k].idx] <= dsp_prt_write[k].ent.kind;
          earlier[dsp_prt_write[k].idx] = 1'b1;
        end
      end
    end
  end

  // ELIGIBILITY
  logic [NUM_ENTRIES-1:0] eligible;
  logic [NUM_ENTRIES-1:0] candidate;
  logic [NUM_ENTRIES-1:0] grant;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      logic    ready_now [2];
      logic    hold_now  [2];
      logic    port_open;
      shadow_t start_shadow;
      for (int s = 0; s < 2; s++) begin
        logic woken;
        woken = 1'b0;
        for (int b = 0; b < NUM_BUS; b++) begin
          if (wkup_bus[b].valid && ((wkup_bus[b].shadow & rpl_all_cancel) == '0) &&
              wkup_bus[b].tag == src_tag_q[i][s]) begin
            woken = 1'b1;
          end
        end
        ready_now[s] = woken || (src_ready_q[i][s] && ((src_shadow_q[i][s] & rpl_all_cancel) == '0));
      end
      start_shadow = src_shadow_q[i][0] | src_shadow_q[i][1] |
          (shadow_t'(ent_own_epoch_q[i]) << EPOCH_LSB);
      if (PART_CLASS == CLASS_MDU && kind_q[i].is_mul) port_open = port_prt_open.mul_open;
      else if (PART_CLASS == CLASS_MDU && kind_q[i].is_div) port_open = port_prt_open.div_open;
      else if (PART_CLASS == CLASS_AGU && kind_q[i].is_load) port_open = port_prt_open.load_open;
      else port_open = port_prt_open.any_open;
      // A scrub that ends this cycle releases its holds at once
      for (int s = 0; s < 2; s++) begin
        hold_now[s] = src_hold_q[i][s] &&
            !(prf_prt_scrub_done.valid && prf_prt_scrub_done.tag == src_tag_q[i][s]);
      end
      candidate[i] = ent_valid_q[i] && !ent_issued_q[i] && !hold_now[0] && !hold_now[1];
      eligible[i] = candidate[i] && ready_now[0] && ready_now[1] &&
          ((start_shadow & rpl_all_cancel) == '0) &&
          ((ent_br_mask_q[i] & rcv_all_kill_mask) == '0) && !rob_all_flush && port_open;
      grant[i] = prt_port_sel.valid && int'(prt_port_sel.idx) == i;
    end
  end

  // WAITING CYCLES AGAINST OLDER ELIGIBLE RUNS
  logic [NUM_ENTRIES-1:0]              candidate_q;
  logic [NUM_ENTRIES-1:0]              eligible_q;
  logic [NUM_ENTRIES-1:0][COUNT_W-1:0] wait_q;
  logic [NUM_ENTRIES-1:0][COUNT_W-1:0] token_q;

  function automatic logic [COUNT_W-1:0] add_sat(logic [COUNT_W-1:0] base, int step);
    return (int'(base) + step > COUNT_MAX) ? COUNT_W'(COUNT_MAX) : COUNT_W'(int'(base) + step);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidate_q <= '0;
      eligible_q  <= '0;
      wait_q      <= '0;
      token_q     <= '0;
    end else begin
      candidate_q <= candidate;
      eligible_q  <= eligible;
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        int tokens;
        tokens = 0;
        for (int j = 0; j < NUM_ENTRIES; j++) begin
          if (j != i && eligible[j] && older_q[i][j] && (!candidate_q[i] || !eligible_q[j])) begin
            tokens++;
          end
        end
        if (!candidate[i]) begin
          wait_q[i]  <= '0;
          token_q[i] <= '0;
        end else begin
          wait_q[i]  <= add_sat(candidate_q[i] ? wait_q[i] : '0, int'(eligible[i] && !grant[i]));
          token_q[i] <= add_sat(candidate_q[i] ? token_q[i] : '0, tokens);
        end
      end
    end
  end

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_bound
    a_issue_bound :
    assert property (@(posedge clk) !rst_n || wait_q[i] <= token_q[i]);
  end

endmodule

bind rn_sched_part rn_sched_part_fv_bound #(
    .PART_CLASS (PART_CLASS),
    .NUM_ENTRIES(NUM_ENTRIES)
) u_fv_bound (
    .clk              (clk),
    .rst_n            (rst_n),
    .rob_all_flush    (rob_all_flush),
    .rcv_all_kill_mask(rcv_all_kill_mask),
    .rpl_all_cancel   (rpl_all_cancel),
    .wkup_bus         (wkup_bus),
    .dsp_prt_write    (dsp_prt_write),
    .port_prt_open    (port_prt_open),
    .prf_prt_scrub_done(prf_prt_scrub_done),
    .prt_port_sel     (prt_port_sel),
    .ent_valid_q      (ent_valid_q),
    .ent_issued_q     (ent_issued_q),
    .ent_own_epoch_q  (ent_own_epoch_q),
    .ent_br_mask_q    (ent_br_mask_q),
    .src_tag_q        (src_tag_q),
    .src_ready_q      (src_ready_q),
    .src_hold_q       (src_hold_q),
    .src_shadow_q     (src_shadow_q)
);
