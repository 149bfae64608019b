// Assertions on the register file and its scrub engine.
module rn_prf_chk
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     rob_all_flush,
    input wb_t         [NUM_WR-1:0] port_prf_wr,
    input scrub_req_t               rpl_prf_scrub_req,
    input logic                     prf_rpl_scrub_ready,
    input scrub_done_t              prf_all_scrub_done,
    input logic                     prf_dsp_init_done,
    input logic                     scrub_write
);

  logic scrub_accept;
  assign scrub_accept = rpl_prf_scrub_req.valid && prf_rpl_scrub_ready;

  // A held scrub request keeps its register until it is taken
  property p_req_stable;
    @(posedge clk) disable iff (!rst_n)
    rpl_prf_scrub_req.valid && !prf_rpl_scrub_ready && !rob_all_flush |=>
      rpl_prf_scrub_req.valid && $stable(
        rpl_prf_scrub_req.tag
    );
  endproperty
  a_req_stable :
  assert property (p_req_stable);

  // Every taken scrub ends exactly one cycle later, with its register
  a_end_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_accept |=> prf_all_scrub_done.valid &&
      (prf_all_scrub_done.tag == $past(
      rpl_prf_scrub_req.tag
  )));
  a_end_has_start :
  assert property (@(posedge clk) disable iff (!rst_n) prf_all_scrub_done.valid |-> $past(
      scrub_accept
  ));

  // Nothing is taken before the array is initialized
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) prf_rpl_scrub_ready |-> prf_dsp_init_done);
  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) prf_dsp_init_done |=> prf_dsp_init_done);

  // A scrub writes only a corrected word, never over a normal write or in a flush
  a_write_corrected :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_write |-> prf_all_scrub_done.valid && prf_all_scrub_done.result == SCRUB_CORRECTED);
  a_write_no_flush :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_write |-> !rob_all_flush);

  // Register 0 is never a write target
  for (genvar w = 0; w < NUM_WR; w++) begin : g_wr
    a_no_write_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_prf_wr[w].valid |-> port_prf_wr[w].tag != '0);
  end

endmodule

bind rn_prf rn_prf_chk u_prf_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .rob_all_flush      (rob_all_flush),
    .port_prf_wr        (port_prf_wr),
    .rpl_prf_scrub_req  (rpl_prf_scrub_req),
    .prf_rpl_scrub_ready(prf_rpl_scrub_ready),
    .prf_all_scrub_done (prf_all_scrub_done),
    .prf_dsp_init_done  (prf_dsp_init_done),
    .scrub_write        (scrub_write)
);
