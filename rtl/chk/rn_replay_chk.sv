// Assertions on the load tracker, the epochs and the scrub queue.
module rn_replay_chk
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,

    input sel_t           [          1:0] prt_rpl_agu_sel,
    input logic           [          1:0] agu_rpl_slot_req,
    input ld_slot_grant_t [          1:0] rpl_agu_slot_grant,
    input ld_resolve_t    [          1:0] agu_rpl_resolve,
    input scrub_req_t                     rpl_prf_scrub_req,
    input logic                           prf_rpl_scrub_ready,
    input epoch_t                         rpl_prt_epoch,
    input err_event_t     [NUM_PARTS-1:0] port_rpl_err,
    input shadow_t                        rpl_all_cancel,
    input shadow_t                        rpl_all_confirm,

    input logic [NUM_LD_TRACK-1:0] slot_granted,
    input logic [NUM_LD_TRACK-1:0] slot_held_two,
    input logic [   NUM_PREGS-1:0] found,
    input logic [   NUM_PREGS-1:0] held,
    input logic [   NUM_PREGS-1:0] pending
);

  localparam int WaitW = $clog2(NUM_PREGS + 2);

  typedef logic [NUM_LD_TRACK-1:0] slot_vec_t;

  // LOAD WINDOW
  // A corrected load counts in the cycle after its select, where its slot is placed.
  logic      [1:0] plain_now;
  logic      [1:0] fix_now;
  logic      [1:0] fix_q;
  logic      [2:0] loads_now;
  logic      [2:0] loads_q   [3];
  logic      [1:0] req_now;
  logic      [1:0] req_q     [3];
  slot_vec_t       alloc_q   [3];
  logic      [1:0] age_q;

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      plain_now[g] = prt_rpl_agu_sel[g].valid && prt_rpl_agu_sel[g].kind.is_load &&
          !prt_rpl_agu_sel[g].fix;
      fix_now[g] = prt_rpl_agu_sel[g].valid && prt_rpl_agu_sel[g].kind.is_load &&
          prt_rpl_agu_sel[g].fix;
    end
  end

  assign loads_now = 3'(plain_now[0]) + 3'(plain_now[1]) + 3'(fix_q[0]) + 3'(fix_q[1]);
  assign req_now   = 2'(agu_rpl_slot_req[0]) + 2'(agu_rpl_slot_req[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_q   <= '0;
      loads_q <= '{default: '0};
      req_q   <= '{default: '0};
      alloc_q <= '{default: '0};
      age_q   <= '0;
    end else begin
      if (age_q != 2'd3) begin
        age_q <= age_q + 2'd1;
      end
      fix_q      <= all_flushed(rob_all_flush) ? '0 : fix_now;
      loads_q[0] <= all_flushed(rob_all_flush) ? '0 : loads_now;
      loads_q[1] <= all_flushed(rob_all_flush) ? '0 : loads_q[0];
      loads_q[2] <= all_flushed(rob_all_flush) ? '0 : loads_q[1];
      req_q[0]   <= all_flushed(rob_all_flush) ? '0 : req_now;
      req_q[1]   <= all_flushed(rob_all_flush) ? '0 : req_q[0];
      req_q[2]   <= all_flushed(rob_all_flush) ? '0 : req_q[1];
      alloc_q[0] <= all_flushed(rob_all_flush) ? '0 : slot_granted;
      alloc_q[1] <= all_flushed(rob_all_flush) ? '0 : alloc_q[0];
      alloc_q[2] <= all_flushed(rob_all_flush) ? '0 : alloc_q[1];
    end
  end

  // SLOTS
  a_loads_within_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(loads_now) + 32'(loads_q[0]) + 32'(loads_q[1]) + 32'(loads_q[2]) <= NUM_LD_TRACK);

  // Loads in A+1 to A+4 hold slots, and no more of them than there are slots.
  a_holders_within_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(req_now) + 32'(req_q[0]) + 32'(req_q[1]) + 32'(req_q[2]) <= NUM_LD_TRACK);

  a_request_granted_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_rpl_slot_req[0] |-> rpl_agu_slot_grant[0].valid);

  a_request_granted_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_rpl_slot_req[1] |-> rpl_agu_slot_grant[1].valid);

  a_grants_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpl_agu_slot_grant[0].valid && rpl_agu_slot_grant[1].valid |->
      rpl_agu_slot_grant[0].slot != rpl_agu_slot_grant[1].slot);

  a_resolve_when_owed_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_rpl_resolve[0].valid && !all_flushed(rob_all_flush) |-> slot_held_two[agu_rpl_resolve[0].slot]);

  a_resolve_when_owed_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      agu_rpl_resolve[1].valid && !all_flushed(rob_all_flush) |-> slot_held_two[agu_rpl_resolve[1].slot]);

  // A slot granted in A+1 is confirmed or cancelled in A+4, and no other is.
  a_slot_resolved :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rpl_all_cancel[NUM_LD_TRACK-1:0] | rpl_all_confirm[NUM_LD_TRACK-1:0]) == alloc_q[2]);

  a_cancel_confirm_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (rpl_all_cancel & rpl_all_confirm) == '0);

  // EPOCHS
  a_epoch_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(rpl_prt_epoch));

  a_epoch_resolved :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_q == 2'd3 |->
      (rpl_all_cancel[SHADOW_W-1:EPOCH_LSB] | rpl_all_confirm[SHADOW_W-1:EPOCH_LSB]) ==
      $past(
      rpl_prt_epoch, 3
  ));

  // EPOCH CANCEL
  logic alu_replay;

  always_comb begin
    alu_replay = 1'b0;
    for (int a = 0; a < NUM_ALU; a++) alu_replay |= port_rpl_err[a].valid && port_rpl_err[a].replay;
  end

  a_epoch_cancel_on_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rpl_all_cancel[SHADOW_W-1:EPOCH_LSB] != '0) == alu_replay);

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_event
    a_replay_is_single :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_rpl_err[p].valid && port_rpl_err[p].replay |->
        port_rpl_err[p].kind == ERR_ECC_SINGLE && port_rpl_err[p].single_valid != '0);
  end

  // SCRUB QUEUE
  logic [NUM_PREGS-1:0]            request_bit;
  logic [NUM_PREGS-1:0][WaitW-1:0] wait_q;
  logic                            overdue;

  always_comb begin
    request_bit = '0;
    if (rpl_prf_scrub_req.valid) request_bit[rpl_prf_scrub_req.tag] = 1'b1;
  end

  // A pending register is sent within as many open cycles of the port as there are
  // registers, flushes or not.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int r = 0; r < NUM_PREGS; r++) begin
        if (!pending[r] || held[r]) wait_q[r] <= '0;
        else if (prf_rpl_scrub_ready && wait_q[r] != '1) wait_q[r] <= wait_q[r] + 1'b1;
      end
    end
  end

  always_comb begin
    overdue = 1'b0;
    for (int r = 0; r < NUM_PREGS; r++) overdue |= 32'(wait_q[r]) > NUM_PREGS;
  end

  a_scrub_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n) !overdue);

  a_scrub_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpl_prf_scrub_req.valid && !prf_rpl_scrub_ready |=>
      rpl_prf_scrub_req.valid && $stable(
      rpl_prf_scrub_req.tag
  ));

  // The one-hot copy names the register of the request and nothing else.
  a_scrub_held_copy :
  assert property (@(posedge clk) disable iff (!rst_n) held == request_bit);

  a_scrub_not_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpl_prf_scrub_req.valid |-> rpl_prf_scrub_req.tag != '0);

  // A new request takes a register that was waiting in the queue or was found in the cycle
  // before, and not already held, so no register is sent twice for one finding.
  logic [NUM_PREGS-1:0] avail_q;
  logic                 request_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_q     <= '0;
      request_new <= 1'b1;
    end else begin
      avail_q     <= (pending | found) & ~held;
      request_new <= !rpl_prf_scrub_req.valid || prf_rpl_scrub_ready;
    end
  end

  a_scrub_from_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpl_prf_scrub_req.valid && request_new |-> avail_q[rpl_prf_scrub_req.tag]);

  // A register leaves the queue only into the request register, flush or not.
  a_scrub_kept :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (($past(
      pending
  ) & ~$past(
      held
  ) & ~pending) == '0));

  // Every register found with a single-bit error is queued, unless it already waits for
  // the scrub port.
  a_scrub_queued :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (($past(
      found & ~held
  ) & ~(pending | request_bit)) == '0));

endmodule

bind rn_replay rn_replay_chk u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .rob_all_flush      (rob_all_flush),
    .prt_rpl_agu_sel    (prt_rpl_agu_sel),
    .agu_rpl_slot_req   (agu_rpl_slot_req),
    .rpl_agu_slot_grant (rpl_agu_slot_grant),
    .agu_rpl_resolve    (agu_rpl_resolve),
    .rpl_prf_scrub_req  (rpl_prf_scrub_req),
    .prf_rpl_scrub_ready(prf_rpl_scrub_ready),
    .rpl_prt_epoch      (rpl_prt_epoch),
    .port_rpl_err       (port_rpl_err),
    .rpl_all_cancel     (rpl_all_cancel),
    .rpl_all_confirm    (rpl_all_confirm),
    .slot_granted       (grant_vec0 | grant_vec1),
    .slot_held_two      (held_q[1]),
    .found              (found_bits),
    .held               (request_bit_q),
    .pending            (pending_q)
);
