// Assertions on the scrub queue of one register file.
module rn_scrub_queue_chk
  import rn_pkg::*;
#(
    parameter bit FP_FILE  = 1'b0,
    parameter int NUM_REGS = NUM_PREGS
) (
    input logic clk,
    input logic rst_n,

    input scrub_req_t que_prf_scrub_req,
    input logic       prf_que_scrub_ready,

    input logic [NUM_REGS-1:0] found,
    input logic [NUM_REGS-1:0] held,
    input logic [NUM_REGS-1:0] pending
);

  localparam int WaitW = $clog2(NUM_REGS + 2);
  localparam int IndexW = $clog2(NUM_REGS);

  function automatic logic [IndexW-1:0] index_of(preg_t tag);
    preg_idx_t index;
    index = tag_idx(tag);
    return index[IndexW-1:0];
  endfunction

  logic [NUM_REGS-1:0]            request_bit;
  logic [NUM_REGS-1:0][WaitW-1:0] wait_q;
  logic                           overdue;

  always_comb begin
    request_bit = '0;
    if (que_prf_scrub_req.valid) request_bit[index_of(que_prf_scrub_req.tag)] = 1'b1;
  end

  // A pending register is sent within as many open cycles of the port as there are
  // registers, flushes or not.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int r = 0; r < NUM_REGS; r++) begin
        if (!pending[r] || held[r]) wait_q[r] <= '0;
        else if (prf_que_scrub_ready && wait_q[r] != '1) wait_q[r] <= wait_q[r] + 1'b1;
      end
    end
  end

  always_comb begin
    overdue = 1'b0;
    for (int r = 0; r < NUM_REGS; r++) overdue |= 32'(wait_q[r]) > NUM_REGS;
  end

  a_scrub_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n) !overdue);

  a_scrub_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      que_prf_scrub_req.valid && !prf_que_scrub_ready |=>
      que_prf_scrub_req.valid && $stable(
      que_prf_scrub_req.tag
  ));

  // The one-hot copy names the register of the request and nothing else.
  a_scrub_held_copy :
  assert property (@(posedge clk) disable iff (!rst_n) held == request_bit);

  // Every request names a register of this file, and never integer register 0
  a_scrub_class :
  assert property (@(posedge clk) disable iff (!rst_n) que_prf_scrub_req.valid |-> tag_is_fp(
      que_prf_scrub_req.tag
  ) == FP_FILE && (FP_FILE || que_prf_scrub_req.tag != '0));

  // A new request takes a register that was waiting in the queue or was found in the cycle
  // before, and not already held, so no register is sent twice for one finding.
  logic [NUM_REGS-1:0] avail_q;
  logic                request_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_q     <= '0;
      request_new <= 1'b1;
    end else begin
      avail_q     <= (pending | found) & ~held;
      request_new <= !que_prf_scrub_req.valid || prf_que_scrub_ready;
    end
  end

  a_scrub_from_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      que_prf_scrub_req.valid && request_new |-> avail_q[index_of(
      que_prf_scrub_req.tag
  )]);

  // A register leaves the queue only into the request register, flush or not.
  a_scrub_kept :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (($past(
      pending
  ) & ~$past(
      held
  ) & ~pending) == '0));

  // A lone register found while nothing but the register sent last waits, and while the
  // request register is free, goes straight into the request register. Lone registers found
  // in consecutive cycles therefore both go direct.
  logic found_lone;

  assign found_lone = (found != '0) && ((found & (found - 1'b1)) == '0);

  a_scrub_direct :
  assert property (@(posedge clk) disable iff (!rst_n)
      found_lone && ((pending & ~held) == '0) && ((found & held) == '0) &&
      (!que_prf_scrub_req.valid || prf_que_scrub_ready) |=>
      que_prf_scrub_req.valid && request_bit == $past(
      found
  ));

  // Every register found with a single-bit error is queued, unless it already waits for
  // the scrub port.
  a_scrub_queued :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (($past(
      found & ~held
  ) & ~(pending | request_bit)) == '0));

endmodule

bind rn_scrub_queue rn_scrub_queue_chk #(
    .FP_FILE (FP_FILE),
    .NUM_REGS(NUM_REGS)
) u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .que_prf_scrub_req  (que_prf_scrub_req),
    .prf_que_scrub_ready(prf_que_scrub_ready),
    .found              (found_bits),
    .held               (request_bit_q),
    .pending            (pending_q)
);
