// Register status: speculative ready, shadow and producer partition of every register of both files.
module rn_regstat
  import rn_pkg::*;
#(
    parameter int NUM_COPIES = 1
) (
    input logic clk,
    input logic rst_n,

    input thread_vec_t [NUM_COPIES-1:0] rob_all_flush,  // equal copies, one per register group
    input shadow_t rpl_all_cancel,
    input shadow_t rpl_all_confirm,
    input bus_t [NUM_BUS-1:0] wkup_bus,

    input  reg_alloc_t [  DISPATCH_WIDTH-1:0] dsp_rgs_alloc,
    input  preg_t      [2*DISPATCH_WIDTH-1:0] dsp_rgs_ds1_tag,
    output part_idx_t  [2*DISPATCH_WIDTH-1:0] rgs_dsp_ds1_part,
    input  preg_t      [2*DISPATCH_WIDTH-1:0] dsp_rgs_ds2_tag,
    output reg_state_t [2*DISPATCH_WIDTH-1:0] rgs_dsp_ds2_state,
    input  preg_t      [                 1:0] dsp_rgs_ds2_src3_tag,
    output reg_state_t [                 1:0] rgs_dsp_ds2_src3_state
);

  // Reset and flush point every register at the store-data partition, which
  // gives no ALU affinity.
  localparam part_idx_t PartNone = part_idx_t'(PART_STD);

  // Integer registers take the low rows and FP registers the rows above them.
  localparam int NumRows = NUM_ALL_PREGS;

  function automatic preg_t row_tag(int row);
    return (row < NUM_PREGS) ? int_tag(preg_idx_t'(row)) : fp_tag(preg_idx_t'(row - NUM_PREGS));
  endfunction

  function automatic logic tag_exists(preg_t tag);
    return tag_is_fp(tag) ? (int'(tag_idx(tag)) < NUM_FP_PREGS) : (int'(tag_idx(tag)) < NUM_PREGS);
  endfunction

  // STATE
  // Integer register 0 has no flops: it is always ready with an empty shadow.
  // FP register 0 is an ordinary register.
  logic      [NumRows-1:1] reg_ready_q;
  shadow_t   [NumRows-1:1] reg_shadow_q;
  part_idx_t [NumRows-1:1] reg_part_q;

  // The rows are spread over the whole tag space for the read ports. Tags past
  // the last register of their file read as ready with no producer, so that
  // every read port is defined when a register count is not a power of two.
  localparam int TagSpace = 1 << PREG_W;

  logic      [TagSpace-1:0] reg_ready;
  shadow_t   [TagSpace-1:0] reg_shadow;
  part_idx_t [TagSpace-1:0] reg_part;

  always_comb begin
    reg_ready  = '1;
    reg_shadow = '0;
    reg_part   = {TagSpace{PartNone}};
    for (int t = 1; t < TagSpace; t++) begin
      if (tag_exists(preg_t'(t))) begin
        reg_ready[t]  = reg_ready_q[reg_row(preg_t'(t))];
        reg_shadow[t] = reg_shadow_q[reg_row(preg_t'(t))];
        reg_part[t]   = reg_part_q[reg_row(preg_t'(t))];
      end
    end
  end

  // WAKEUP AND ALLOCATION DECODE
  logic      [NUM_BUS-1:0] bus_live;
  logic      [NumRows-1:1] bus_wake;
  shadow_t   [NumRows-1:1] bus_shadow;
  logic      [NumRows-1:1] alloc_hit;
  part_idx_t [NumRows-1:1] alloc_part;

  always_comb begin
    for (int b = 0; b < NUM_BUS; b++) begin
      bus_live[b] = wkup_bus[b].valid && !shadow_hit(wkup_bus[b].shadow, rpl_all_cancel);
    end
  end

  always_comb begin
    for (int r = 1; r < NumRows; r++) begin
      bus_wake[r]   = 1'b0;
      bus_shadow[r] = '0;
      for (int b = 0; b < NUM_BUS; b++) begin
        if (bus_live[b] && (wkup_bus[b].tag == row_tag(r))) begin
          bus_wake[r]   = 1'b1;
          bus_shadow[r] = bus_shadow[r] | shadow_confirmed(wkup_bus[b].shadow, rpl_all_confirm);
        end
      end

      alloc_hit[r]  = 1'b0;
      alloc_part[r] = '0;
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (dsp_rgs_alloc[k].valid && (dsp_rgs_alloc[k].tag == row_tag(r))) begin
          alloc_hit[r]  = 1'b1;
          alloc_part[r] = alloc_part[r] | dsp_rgs_alloc[k].part;
        end
      end
    end
  end

  // A flush of one thread leaves the register status alone. The flush copies
  // are spread evenly over the registers, so that no copy drives them all.
  logic [NumRows-1:1] full_flush;

  always_comb begin
    for (int r = 1; r < NumRows; r++) begin
      full_flush[r] = all_flushed(rob_all_flush[(r*NUM_COPIES)/NumRows]);
    end
  end

  // NEXT STATE
  // An allocation beats a wakeup of the same tag, and a wakeup that misses the
  // cancel beats the cancel.
  logic      [NumRows-1:1] reg_update;
  logic      [NumRows-1:1] reg_ready_d;
  shadow_t   [NumRows-1:1] reg_shadow_d;
  part_idx_t [NumRows-1:1] reg_part_d;

  always_comb begin
    for (int r = 1; r < NumRows; r++) begin
      reg_ready_d[r]  = reg_ready_q[r];
      reg_shadow_d[r] = shadow_confirmed(reg_shadow_q[r], rpl_all_confirm);
      reg_part_d[r]   = reg_part_q[r];

      if (full_flush[r]) begin
        reg_ready_d[r]  = 1'b1;
        reg_shadow_d[r] = '0;
        reg_part_d[r]   = PartNone;
      end else if (alloc_hit[r]) begin
        reg_ready_d[r]  = 1'b0;
        reg_shadow_d[r] = '0;
        reg_part_d[r]   = alloc_part[r];
      end else if (bus_wake[r]) begin
        reg_ready_d[r]  = 1'b1;
        reg_shadow_d[r] = bus_shadow[r];
      end else if (shadow_hit(reg_shadow_q[r], rpl_all_cancel)) begin
        reg_ready_d[r]  = 1'b0;
        reg_shadow_d[r] = '0;
      end

      reg_update[r] = full_flush[r] || alloc_hit[r] || bus_wake[r] ||
          shadow_hit(reg_shadow_q[r], rpl_all_cancel | rpl_all_confirm);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ready_q  <= '1;
      reg_shadow_q <= '0;
      reg_part_q   <= {(NumRows - 1) {PartNone}};
    end else begin
      for (int r = 1; r < NumRows; r++) begin
        if (reg_update[r]) begin
          reg_ready_q[r]  <= reg_ready_d[r];
          reg_shadow_q[r] <= reg_shadow_d[r];
          reg_part_q[r]   <= reg_part_d[r];
        end
      end
    end
  end

  // READ PORTS
  always_comb begin
    for (int k = 0; k < 2 * DISPATCH_WIDTH; k++) begin
      rgs_dsp_ds1_part[k]         = reg_part[dsp_rgs_ds1_tag[k]];
      rgs_dsp_ds2_state[k].ready  = reg_ready[dsp_rgs_ds2_tag[k]];
      rgs_dsp_ds2_state[k].shadow = reg_shadow[dsp_rgs_ds2_tag[k]];
    end
    for (int k = 0; k < 2; k++) begin
      rgs_dsp_ds2_src3_state[k].ready  = reg_ready[dsp_rgs_ds2_src3_tag[k]];
      rgs_dsp_ds2_src3_state[k].shadow = reg_shadow[dsp_rgs_ds2_src3_tag[k]];
    end
  end

endmodule
