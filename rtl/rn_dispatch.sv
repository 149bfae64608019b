// Dispatch: steering, credits, free-entry pick, source readiness and entry write.
module rn_dispatch
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic       ren_dsp_valid,
    input  dsp_group_t ren_dsp_group,
    output logic       dsp_ren_ready,

    input logic                   prf_dsp_init_done,
    input logic                   rob_all_flush,
    input br_mask_t               rcv_all_kill_mask,
    input br_mask_t               rcv_all_clear_mask,
    input shadow_t                rpl_all_cancel,
    input shadow_t                rpl_all_confirm,
    input bus_t     [NUM_BUS-1:0] wkup_bus,

    input logic [NUM_PARTS-1:0][MAX_ENTRIES-1:0] prt_dsp_valid_vec,
    input logic [NUM_PARTS-1:0][    ENT_IDX_W:0] prt_dsp_free_count,

    output preg_t      [2*DISPATCH_WIDTH-1:0] dsp_rgs_ds1_tag,
    input  part_idx_t  [2*DISPATCH_WIDTH-1:0] rgs_dsp_ds1_part,
    output preg_t      [2*DISPATCH_WIDTH-1:0] dsp_rgs_ds2_tag,
    input  reg_state_t [2*DISPATCH_WIDTH-1:0] rgs_dsp_ds2_state,
    output reg_alloc_t [  DISPATCH_WIDTH-1:0] dsp_rgs_alloc,

    output ent_write_t [NUM_PARTS-1:0][DISPATCH_WIDTH-1:0] dsp_prt_write,
    output pld_write_t [NUM_PARTS-1:0][DISPATCH_WIDTH-1:0] dsp_pld_write
);

  localparam int Width = DISPATCH_WIDTH;
  localparam int CountW = $clog2(DISPATCH_WIDTH + 1);
  localparam int CreditW = ENT_IDX_W + 1;

  typedef logic [CountW-1:0] count_t;
  typedef logic [CreditW-1:0] credit_t;

  // Kill drops slots and clear drops mask bits, in every cycle a group is seen.
  function automatic dsp_group_t group_masked(dsp_group_t group, br_mask_t kill, br_mask_t clear);
    dsp_group_t result;
    result = group;
    for (int i = 0; i < Width; i++) begin
      result[i].valid   = group[i].valid && !br_killed(group[i].br_mask, kill);
      result[i].br_mask = br_cleared(group[i].br_mask, clear);
    end
    return result;
  endfunction

  // STAGE REGISTERS
  dsp_group_t             hold_group_q;  // group taken while DS1 was stuck
  dsp_group_t             ds1_group_q;
  dsp_group_t             ds2_group_q;
  part_idx_t  [Width-1:0] ds2_part_q;

  logic       [Width-1:0] hold_valid;
  logic       [Width-1:0] ds1_valid;
  logic       [Width-1:0] ds2_valid;
  logic                   hold_occupied;
  logic                   ds1_occupied;
  logic                   ds2_occupied;
  logic                   ds1_move;
  logic                   ds1_credit_ok;
  part_idx_t  [Width-1:0] ds1_part;
  logic                   ren_capture;

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      hold_valid[i] = hold_group_q[i].valid;
      ds1_valid[i]  = ds1_group_q[i].valid;
      ds2_valid[i]  = ds2_group_q[i].valid;
    end
  end

  assign hold_occupied = |hold_valid;
  assign ds1_occupied = |ds1_valid;
  assign ds2_occupied = |ds2_valid;

  // HANDSHAKE
  // The credit check only looks at the start-of-cycle state, so the DS2 group
  // always drains and DS1 moves whenever its credit holds. Ready does not wait
  // for the credit check. A group taken while DS1 is stuck goes to the holding
  // register instead, and ready stays low until that register has emptied.
  assign ds1_move = ds1_occupied && ds1_credit_ok;
  assign dsp_ren_ready = prf_dsp_init_done && !rob_all_flush && !hold_occupied;
  assign ren_capture = ren_dsp_valid && dsp_ren_ready;

  // CREDITS
  credit_t [NUM_PARTS-1:0] part_credit;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      count_t promised;
      promised = '0;
      for (int i = 0; i < Width; i++) begin
        promised = promised + count_t'(ds2_valid[i] && (ds2_part_q[i] == part_idx_t'(p)));
      end
      part_credit[p] = prt_dsp_free_count[p] - credit_t'(promised);
    end
  end

  // REGISTER STATUS READS
  always_comb begin
    for (int i = 0; i < Width; i++) begin
      dsp_rgs_ds1_tag[2*i]   = ds1_group_q[i].src1_tag;
      dsp_rgs_ds1_tag[2*i+1] = ds1_group_q[i].src2_tag;
      dsp_rgs_ds2_tag[2*i]   = ds2_group_q[i].src1_tag;
      dsp_rgs_ds2_tag[2*i+1] = ds2_group_q[i].src2_tag;
    end
  end

  // DS1 STEERING
  uop_e      [Width-1:0]      ds1_uop;
  preg_t     [Width-1:0][1:0] ds1_src_tag;
  preg_t     [Width-1:0]      ds1_dest_tag;
  part_idx_t [Width-1:0][1:0] ds1_src_part;
  preg_t     [Width-1:0]      ds2_dest_tag;

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      ds1_uop[i]         = ds1_group_q[i].uop;
      ds1_src_tag[i][0]  = ds1_group_q[i].src1_tag;
      ds1_src_tag[i][1]  = ds1_group_q[i].src2_tag;
      ds1_dest_tag[i]    = ds1_group_q[i].dest_tag;
      ds1_src_part[i][0] = rgs_dsp_ds1_part[2*i];
      ds1_src_part[i][1] = rgs_dsp_ds1_part[2*i+1];
      ds2_dest_tag[i]    = ds2_group_q[i].dest_tag;
    end
  end

  rn_dispatch_steer u_steer (
      .ds1_valid    (ds1_valid),
      .ds1_uop      (ds1_uop),
      .ds1_src_tag  (ds1_src_tag),
      .ds1_dest_tag (ds1_dest_tag),
      .rgs_ds1_part (ds1_src_part),
      .ds2_valid    (ds2_valid),
      .ds2_dest_tag (ds2_dest_tag),
      .ds2_part     (ds2_part_q),
      .part_credit  (part_credit),
      .ds1_part     (ds1_part),
      .ds1_credit_ok(ds1_credit_ok)
  );

  // HOLDING REGISTER
  logic       ds1_stuck;
  dsp_group_t hold_group_d;
  logic       hold_enable;

  assign ds1_stuck = ds1_occupied && !ds1_move;

  always_comb begin
    if (hold_occupied) begin
      hold_group_d = group_masked(hold_group_q, rcv_all_kill_mask, rcv_all_clear_mask);
    end else begin
      hold_group_d = group_masked(ren_dsp_group, rcv_all_kill_mask, rcv_all_clear_mask);
    end
    if (rob_all_flush || !ds1_stuck || (!hold_occupied && !ren_capture)) begin
      for (int i = 0; i < Width; i++) begin
        hold_group_d[i].valid = 1'b0;
      end
    end
  end

  assign hold_enable = rob_all_flush || ren_capture || hold_occupied;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_group_q <= '0;
    end else if (hold_enable) begin
      hold_group_q <= hold_group_d;
    end
  end

  // DS1 REGISTER
  dsp_group_t ds1_group_d;
  logic       ds1_enable;

  always_comb begin
    if (ds1_stuck) begin
      ds1_group_d = group_masked(ds1_group_q, rcv_all_kill_mask, rcv_all_clear_mask);
    end else if (hold_occupied) begin
      ds1_group_d = group_masked(hold_group_q, rcv_all_kill_mask, rcv_all_clear_mask);
    end else begin
      ds1_group_d = group_masked(ren_dsp_group, rcv_all_kill_mask, rcv_all_clear_mask);
      if (!ren_capture) begin
        for (int i = 0; i < Width; i++) begin
          ds1_group_d[i].valid = 1'b0;
        end
      end
    end
    if (rob_all_flush) begin
      for (int i = 0; i < Width; i++) begin
        ds1_group_d[i].valid = 1'b0;
      end
    end
  end

  assign ds1_enable = rob_all_flush || ren_capture || ds1_occupied || hold_occupied;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds1_group_q <= '0;
    end else if (ds1_enable) begin
      ds1_group_q <= ds1_group_d;
    end
  end

  // DS1 FREE-ENTRY PICK
  // The picks are made one stage early, from the valid vectors at the start of
  // the cycle less the entries that the DS2 group writes at its end. Entries
  // freed at the end of this cycle are left to the next group, which the credit
  // check already assumes.
  logic     [NUM_PARTS-1:0][      Width-1:0]                  part_pick_valid;
  ent_idx_t [NUM_PARTS-1:0][      Width-1:0]                  part_pick_idx;
  logic     [NUM_PARTS-1:0][      Width-1:0][MAX_ENTRIES-1:0] part_pick_onehot;
  logic     [NUM_PARTS-1:0][      Width-1:0]                  ds2_pick_valid_q;
  ent_idx_t [NUM_PARTS-1:0][      Width-1:0]                  ds2_pick_idx_q;
  logic     [NUM_PARTS-1:0][      Width-1:0]                  ds2_rank_used;
  logic     [NUM_PARTS-1:0][MAX_ENTRIES-1:0]                  ds2_taken;

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      ds2_rank_used[p] = '0;
      for (int i = 0; i < Width; i++) begin
        if (ds2_valid[i] && (ds2_part_q[i] == part_idx_t'(p))) begin
          ds2_rank_used[p] = {ds2_rank_used[p][Width-2:0], 1'b1};
        end
      end
      ds2_taken[p] = '0;
      for (int k = 0; k < Width; k++) begin
        for (int e = 0; e < MAX_ENTRIES; e++) begin
          if (ds2_rank_used[p][k] && (ds2_pick_idx_q[p][k] == ent_idx_t'(e))) begin
            ds2_taken[p][e] = 1'b1;
          end
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_pick
    localparam int Entries = part_entries(p);

    logic [Entries-1:0] part_free;
    logic [Width-1:0][Entries-1:0] pick_onehot;

    assign part_free = ~prt_dsp_valid_vec[p][Entries-1:0] & ~ds2_taken[p][Entries-1:0];

    rn_prefix_pick #(
        .NUM_ENTRIES(Entries),
        .NUM_PICKS  (Width),
        .IDX_W      (ENT_IDX_W)
    ) u_pick (
        .free_vec   (part_free),
        .pick_valid (part_pick_valid[p]),
        .pick_onehot(pick_onehot),
        .pick_idx   (part_pick_idx[p])
    );

    for (genvar k = 0; k < Width; k++) begin : g_onehot
      if (Entries < MAX_ENTRIES) begin : g_pad
        assign part_pick_onehot[p][k] = {{(MAX_ENTRIES - Entries) {1'b0}}, pick_onehot[k]};
      end else begin : g_full
        assign part_pick_onehot[p][k] = pick_onehot[k];
      end
    end
  end

  // DS2 REGISTER
  dsp_group_t ds2_group_d;
  logic       ds2_enable;

  always_comb begin
    ds2_group_d = group_masked(ds1_group_q, rcv_all_kill_mask, rcv_all_clear_mask);
    if (!ds1_move || rob_all_flush) begin
      for (int i = 0; i < Width; i++) begin
        ds2_group_d[i].valid = 1'b0;
      end
    end
  end

  assign ds2_enable = rob_all_flush || ds1_move || ds2_occupied;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds2_group_q <= '0;
      ds2_part_q  <= '0;
    end else if (ds2_enable) begin
      ds2_group_q <= ds2_group_d;
      ds2_part_q  <= ds1_part;
    end
  end

  // Picks are data qualified by the DS2 valid bits, so they need no reset.
  always_ff @(posedge clk) begin
    if (ds2_enable) begin
      ds2_pick_valid_q <= part_pick_valid;
      ds2_pick_idx_q   <= part_pick_idx;
    end
  end

  // DS2 ENTRY INDEX
  // Each op takes the pick of its rank among the group's ops of its partition.
  count_t   [    Width-1:0]            ds2_rank;
  ent_idx_t [NUM_PARTS-1:0][Width-1:0] ds2_entry_idx;
  logic     [    Width-1:0]            ds2_pick_ok;

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      ds2_rank[i] = '0;
      for (int j = 0; j < i; j++) begin
        ds2_rank[i] = ds2_rank[i] + count_t'(ds2_valid[j] && (ds2_part_q[j] == ds2_part_q[i]));
      end
      ds2_pick_ok[i] = 1'b0;
      for (int p = 0; p < NUM_PARTS; p++) begin
        ds2_entry_idx[p][i] = '0;
        for (int k = 0; k < Width; k++) begin
          if (ds2_rank[i] == count_t'(k)) begin
            ds2_entry_idx[p][i] = ds2_pick_idx_q[p][k];
            if (ds2_part_q[i] == part_idx_t'(p)) begin
              ds2_pick_ok[i] = ds2_pick_valid_q[p][k];
            end
          end
        end
      end
    end
  end

  // DS2 SOURCE READINESS
  // A bus of this cycle that misses the cancel wins over the register status,
  // and an older writer in the group wins over both.
  logic       [NUM_BUS-1:0]      bus_live;
  src_state_t [  Width-1:0][1:0] ds2_src;

  always_comb begin
    for (int b = 0; b < NUM_BUS; b++) begin
      bus_live[b] = wkup_bus[b].valid && !shadow_hit(wkup_bus[b].shadow, rpl_all_cancel);
    end
  end

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      for (int s = 0; s < 2; s++) begin
        preg_t      tag;
        reg_state_t status;
        logic       in_group;
        logic       bus_hit;
        shadow_t    bus_shadow;

        tag = dsp_rgs_ds2_tag[2*i+s];
        status = rgs_dsp_ds2_state[2*i+s];

        in_group = 1'b0;
        for (int j = 0; j < i; j++) begin
          in_group = in_group
                     || (ds2_valid[j] && (ds2_group_q[j].dest_tag != '0)
                         && (ds2_group_q[j].dest_tag == tag));
        end

        bus_hit = 1'b0;
        bus_shadow = '0;
        for (int b = 0; b < NUM_BUS; b++) begin
          if (bus_live[b] && (wkup_bus[b].tag == tag)) begin
            bus_hit = 1'b1;
            bus_shadow = bus_shadow | wkup_bus[b].shadow;
          end
        end

        ds2_src[i][s].tag = tag;
        if (tag == '0) begin
          ds2_src[i][s].ready  = 1'b1;
          ds2_src[i][s].shadow = '0;
        end else if (in_group) begin
          ds2_src[i][s].ready  = 1'b0;
          ds2_src[i][s].shadow = '0;
        end else if (bus_hit) begin
          ds2_src[i][s].ready  = 1'b1;
          ds2_src[i][s].shadow = shadow_confirmed(bus_shadow, rpl_all_confirm);
        end else if (status.ready && !shadow_hit(status.shadow, rpl_all_cancel)) begin
          ds2_src[i][s].ready  = 1'b1;
          ds2_src[i][s].shadow = shadow_confirmed(status.shadow, rpl_all_confirm);
        end else begin
          ds2_src[i][s].ready  = 1'b0;
          ds2_src[i][s].shadow = '0;
        end
      end
    end
  end

  // DS2 WRITES
  logic      [Width-1:0] ds2_write;
  ent_init_t [Width-1:0] ds2_entry;
  payload_t  [Width-1:0] ds2_payload;

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      ds2_write[i] = ds2_valid[i] && !br_killed(ds2_group_q[i].br_mask, rcv_all_kill_mask) &&
          !rob_all_flush;

      ds2_entry[i].src1 = ds2_src[i][0];
      ds2_entry[i].src2 = ds2_src[i][1];
      ds2_entry[i].dest_tag = ds2_group_q[i].dest_tag;
      ds2_entry[i].rob_idx = ds2_group_q[i].rob_idx;
      ds2_entry[i].part = ds2_group_q[i].part;
      ds2_entry[i].br_mask = br_cleared(ds2_group_q[i].br_mask, rcv_all_clear_mask);
      ds2_entry[i].kind.is_load = uop_is_load(ds2_group_q[i].uop);
      ds2_entry[i].kind.is_mul = uop_is_mul(ds2_group_q[i].uop);
      ds2_entry[i].kind.is_div = uop_is_div(ds2_group_q[i].uop);
      ds2_entry[i].kind.is_pc = uop_is_pc(ds2_group_q[i].uop);

      ds2_payload[i].uop = ds2_group_q[i].uop;
      ds2_payload[i].use_imm = ds2_group_q[i].use_imm;
      ds2_payload[i].imm = ds2_group_q[i].imm;
      ds2_payload[i].br_owner = ds2_group_q[i].br_owner;
      ds2_payload[i].br_tag = ds2_group_q[i].br_tag;

      dsp_rgs_alloc[i].valid = ds2_write[i] && (ds2_group_q[i].dest_tag != '0);
      dsp_rgs_alloc[i].tag = ds2_group_q[i].dest_tag;
      dsp_rgs_alloc[i].part = ds2_part_q[i];
    end

    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int i = 0; i < Width; i++) begin
        dsp_prt_write[p][i].valid = ds2_write[i] && (ds2_part_q[i] == part_idx_t'(p));
        dsp_prt_write[p][i].idx   = ds2_entry_idx[p][i];
        dsp_prt_write[p][i].ent   = ds2_entry[i];
        dsp_pld_write[p][i].valid = dsp_prt_write[p][i].valid;
        dsp_pld_write[p][i].idx   = ds2_entry_idx[p][i];
        dsp_pld_write[p][i].data  = ds2_payload[i];
      end
    end
  end

endmodule
