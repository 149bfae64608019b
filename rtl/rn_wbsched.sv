// Write-slot reservation tables of the MDU, FP and load write ports.
module rn_wbsched
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,

    input  sel_t                        prt_wbs_mdu_sel,
    input  slot_claim_t                 mdu_wbs_div_claim,
    input  logic        [WBS_SLOTS-1:0] mdu_wbs_slot_free,
    output logic        [WBS_SLOTS-1:0] wbs_mdu_slot_busy,

    input  sel_t                        prt_wbs_fpu_sel,
    input  slot_claim_t                 fpu_wbs_div_claim,
    input  logic        [WBS_SLOTS-1:0] fpu_wbs_slot_free,
    output logic        [WBS_SLOTS-1:0] wbs_fpu_slot_busy,

    input  sel_t [1:0]      prt_wbs_agu_sel,
    output logic [1:0]      wbs_agu_fill_open,
    output logic [1:0][2:0] wbs_agu_a1_busy     // bit k: a selected load is in A+1 k+1 cycles on
);

  localparam int LoadBusDelay = 4;  // corrected select to A+1, one more than a plain select

  logic    [WBS_SLOTS-1:0]                   slot_busy_q;
  logic    [WBS_SLOTS-1:0]                   slot_busy_d;
  logic                                      mul_reserve;
  logic                                      mul_fix_reserve;
  logic    [          1:0][LoadBusDelay-1:0] load_age_q;
  thread_t [          1:0][LoadBusDelay-1:0] load_thread_q;

  // MDU TABLE
  // Bit k stands for the R1 slot k cycles ahead, so the table moves down by
  // one every cycle and new reservations land one bit below their offset.
  assign mul_reserve = prt_wbs_mdu_sel.valid && prt_wbs_mdu_sel.kind.is_mul && !prt_wbs_mdu_sel.fix;
  assign mul_fix_reserve = prt_wbs_mdu_sel.valid && prt_wbs_mdu_sel.kind.is_mul &&
      prt_wbs_mdu_sel.fix;

  // The give-back is applied after the new reservations. The only slot it can
  // name that is reserved in this cycle is that of a grant which did not enter RR.
  // A flush of one thread leaves the table to the give-backs of the port,
  // which frees exactly the slots of that thread's multiplies and divide.
  always_comb begin
    slot_busy_d = {1'b0, slot_busy_q[WBS_SLOTS-1:1]};
    if (mul_reserve) slot_busy_d[MUL_SLOT_OFS-1] = 1'b1;
    if (mul_fix_reserve) slot_busy_d[MUL_FIX_SLOT_OFS-1] = 1'b1;
    if (mdu_wbs_div_claim.valid && mdu_wbs_div_claim.offset != '0) begin
      slot_busy_d[mdu_wbs_div_claim.offset-WBS_OFS_W'(1)] = 1'b1;
    end
    slot_busy_d = slot_busy_d & ~{1'b0, mdu_wbs_slot_free[WBS_SLOTS-1:1]};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_busy_q <= '0;
    else if (all_flushed(rob_all_flush)) slot_busy_q <= '0;
    else slot_busy_q <= slot_busy_d;
  end

  assign wbs_mdu_slot_busy = slot_busy_q;

  // FP TABLE
  // The same rules with the FP port's offsets. One table covers both of the
  // port's write ports, because its one R1 record writes one file or the other.
  logic [WBS_SLOTS-1:0] fp_busy_q;
  logic [WBS_SLOTS-1:0] fp_busy_d;
  logic                 fp_reserve;
  logic                 fp_fix_reserve;

  assign fp_reserve = prt_wbs_fpu_sel.valid && prt_wbs_fpu_sel.kind.is_mul && !prt_wbs_fpu_sel.fix;
  assign fp_fix_reserve = prt_wbs_fpu_sel.valid && prt_wbs_fpu_sel.kind.is_mul &&
      prt_wbs_fpu_sel.fix;

  always_comb begin
    fp_busy_d = {1'b0, fp_busy_q[WBS_SLOTS-1:1]};
    if (fp_reserve) fp_busy_d[FP_SLOT_OFS-1] = 1'b1;
    if (fp_fix_reserve) fp_busy_d[FP_FIX_SLOT_OFS-1] = 1'b1;
    if (fpu_wbs_div_claim.valid && fpu_wbs_div_claim.offset != '0) begin
      fp_busy_d[fpu_wbs_div_claim.offset-WBS_OFS_W'(1)] = 1'b1;
    end
    fp_busy_d = fp_busy_d & ~{1'b0, fpu_wbs_slot_free[WBS_SLOTS-1:1]};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fp_busy_q <= '0;
    else if (all_flushed(rob_all_flush)) fp_busy_q <= '0;
    else fp_busy_q <= fp_busy_d;
  end

  assign wbs_fpu_slot_busy = fp_busy_q;

  // Bit 0 of the give-back names the slot in R1 now, which leaves the table anyway.
  logic unused_fp_free_now;
  assign unused_fp_free_now = fpu_wbs_slot_free[0];

  // LOAD PORTS
  // Step k of the chain holds a load that is in A+1 in 3 - k cycles, so the
  // last step owns the bus and the write port that a fill notice taken now
  // would use. A corrected load enters at step 0 and a plain load at step 1.
  // The partition selects no plain load in the cycle after a corrected grant,
  // so the two never meet in one step. Each step keeps the thread of its load,
  // so that a flush of one thread opens the fill slots of that thread's loads
  // only.
  for (genvar port = 0; port < 2; port++) begin : g_load
    logic                       plain_load;
    logic                       fix_load;
    thread_t                    sel_thread;
    logic    [LoadBusDelay-1:0] age_d;
    thread_t [LoadBusDelay-1:0] thread_d;

    assign plain_load = prt_wbs_agu_sel[port].valid && prt_wbs_agu_sel[port].kind.is_load &&
        !prt_wbs_agu_sel[port].fix;
    assign fix_load = prt_wbs_agu_sel[port].valid && prt_wbs_agu_sel[port].kind.is_load &&
        prt_wbs_agu_sel[port].fix;
    assign sel_thread = thread_of(prt_wbs_agu_sel[port].thread);

    always_comb begin
      age_d = {load_age_q[port][LoadBusDelay-2:1], load_age_q[port][0] || plain_load, fix_load};
      thread_d = {
        load_thread_q[port][LoadBusDelay-2:1],
        plain_load ? sel_thread : load_thread_q[port][0],
        sel_thread
      };
      // The partition grants no entry of a thread in its flush cycle, so only
      // the loads already in the chain take the flush.
      if (!plain_load && thread_flushed(rob_all_flush, load_thread_q[port][0])) age_d[1] = 1'b0;
      for (int step = 2; step < LoadBusDelay; step++) begin
        if (thread_flushed(rob_all_flush, thread_d[step])) age_d[step] = 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        load_age_q[port]    <= '0;
        load_thread_q[port] <= '0;
      end else begin
        load_age_q[port]    <= age_d;
        load_thread_q[port] <= thread_d;
      end
    end

    assign wbs_agu_fill_open[port] = !load_age_q[port][LoadBusDelay-1];

    // The look-ahead ignores this cycle's flush, which only frees steps.
    for (genvar ahead = 0; ahead < LoadBusDelay - 1; ahead++) begin : g_ahead
      assign wbs_agu_a1_busy[port][ahead] = load_age_q[port][LoadBusDelay-2-ahead];
    end
  end

endmodule
