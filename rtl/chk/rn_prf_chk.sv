// Assertions on the register file and its scrub engine.
module rn_prf_chk
  import rn_pkg::*;
#(
    parameter bit FP_FILE   = 1'b0,
    parameter int NUM_READ  = NUM_RD,
    parameter int NUM_WRITE = NUM_WR
) (
    input logic clk,
    input logic rst_n,

    input thread_vec_t                 rob_all_flush,
    input wb_t         [NUM_WRITE-1:0] port_prf_wr,
    input scrub_req_t                  rpl_prf_scrub_req,
    input logic                        prf_rpl_scrub_ready,
    input scrub_done_t                 prf_all_scrub_done,
    input logic                        prf_dsp_init_done,
    input logic                        scrub_write,

    input rd_req_t            [NUM_READ-1:0] port_prf_rd_req,
    input xdata_t             [NUM_READ-1:0] prf_byp_rd_data,
    input ecc_flag_t          [NUM_READ-1:0] prf_port_ecc,
    input scrub_notice_pair_t                prf_all_scrub_notice,
    input logic               [  WORD_W-1:0] scrub_word_wr
);

  logic scrub_accept;
  assign scrub_accept = rpl_prf_scrub_req.valid && prf_rpl_scrub_ready;

  function automatic logic normal_write_hit(wb_t [NUM_WRITE-1:0] writes, preg_t tag);
    logic hit;
    hit = 1'b0;
    for (int w = 0; w < NUM_WRITE; w++) hit |= writes[w].valid && (writes[w].tag == tag);
    return hit;
  endfunction

  // A held scrub request keeps its register until it is taken
  property p_req_stable;
    @(posedge clk) disable iff (!rst_n)
    rpl_prf_scrub_req.valid && !prf_rpl_scrub_ready |=>
      rpl_prf_scrub_req.valid && $stable(
        rpl_prf_scrub_req.tag
    );
  endproperty
  a_req_stable :
  assert property (p_req_stable);

  // Every taken scrub ends exactly two cycles later, with its register
  a_end_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_accept |=> ##1 prf_all_scrub_done.valid &&
      (prf_all_scrub_done.tag == $past(
      rpl_prf_scrub_req.tag, 2
  )));
  a_end_has_start :
  assert property (@(posedge clk) disable iff (!rst_n) prf_all_scrub_done.valid |-> $past(
      scrub_accept, 2
  ));

  // Nothing is taken before the array is initialized
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) prf_rpl_scrub_ready |-> prf_dsp_init_done);
  a_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n) prf_dsp_init_done |=> prf_dsp_init_done);

  // A scrub writes only a corrected word, and never when a normal port wrote its register
  // in its read, check or write cycle
  a_write_corrected :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_write |-> prf_all_scrub_done.valid && prf_all_scrub_done.result == SCRUB_CORRECTED);
  a_write_guarded :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_write |-> !normal_write_hit(
      port_prf_wr, prf_all_scrub_done.tag
  ) && !normal_write_hit(
      $past(port_prf_wr), prf_all_scrub_done.tag
  ) && !normal_write_hit(
      $past(port_prf_wr, 2), prf_all_scrub_done.tag
  ));

  // The notice names every scrub write, and also one that a normal write drops in the
  // write cycle itself, but never a scrub dropped earlier or one that corrected nothing.
  a_notice_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_write |-> prf_all_scrub_notice[0].valid &&
      prf_all_scrub_notice[0].tag == prf_all_scrub_done.tag);
  a_notice_corrected :
  assert property (@(posedge clk) disable iff (!rst_n)
    prf_all_scrub_notice[0].valid |-> prf_all_scrub_done.valid &&
      prf_all_scrub_done.tag == prf_all_scrub_notice[0].tag &&
      prf_all_scrub_done.syndrome != '0 && prf_all_scrub_done.result != SCRUB_DOUBLE &&
      !normal_write_hit(
      $past(port_prf_wr), prf_all_scrub_done.tag
  ) && !normal_write_hit(
      $past(port_prf_wr, 2), prf_all_scrub_done.tag
  ));
  a_notice_last :
  assert property (@(posedge clk) disable iff (!rst_n) prf_all_scrub_notice[1].valid == $past(
      prf_all_scrub_notice[0].valid
  ) && (!prf_all_scrub_notice[1].valid || prf_all_scrub_notice[1].tag == $past(
      prf_all_scrub_notice[0].tag
  )));

  // A read of the register that the scrub writes in the same cycle returns the scrub's
  // corrected word, with no error flagged
  for (genvar r = 0; r < NUM_READ; r++) begin : g_forward
    a_forward_word :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_prf_rd_req[r].valid && port_prf_rd_req[r].tag != '0 &&
        tag_is_fp(
        port_prf_rd_req[r].tag
    ) == FP_FILE && prf_all_scrub_notice[0].valid &&
        port_prf_rd_req[r].tag == prf_all_scrub_notice[0].tag |=> prf_byp_rd_data[r] == $past(
        scrub_word_wr[XLEN-1:0]
    ) && !prf_port_ecc[r].single_bit && !prf_port_ecc[r].double_bit);
  end

  // A clean word has a zero syndrome and a corrected one does not
  a_syndrome_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    prf_all_scrub_done.valid && prf_all_scrub_done.result != SCRUB_DROPPED |->
      (prf_all_scrub_done.syndrome == '0) == (prf_all_scrub_done.result == SCRUB_CLEAN));

  // The port pauses in the cycle of a full flush, and a flush of one thread leaves it open.
  a_pause_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) all_flushed(
      rob_all_flush
  ) |-> !prf_rpl_scrub_ready);

  a_open_beside_flush :
  assert property (@(posedge clk) disable iff (!rst_n) prf_dsp_init_done && !all_flushed(
      rob_all_flush
  ) |-> prf_rpl_scrub_ready);

  // Every scrub names a register of this file
  a_scrub_class :
  assert property (@(posedge clk) disable iff (!rst_n) rpl_prf_scrub_req.valid |-> tag_is_fp(
      rpl_prf_scrub_req.tag
  ) == FP_FILE);

  // Integer register 0 is never a write target
  for (genvar w = 0; w < NUM_WRITE; w++) begin : g_wr
    a_no_write_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      port_prf_wr[w].valid |-> port_prf_wr[w].tag != '0);
  end

endmodule

bind rn_prf rn_prf_chk #(
    .FP_FILE  (FP_FILE),
    .NUM_READ (NUM_READ),
    .NUM_WRITE(NUM_WRITE)
) u_prf_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .rob_all_flush       (rob_all_flush),
    .port_prf_wr         (port_prf_wr),
    .rpl_prf_scrub_req   (rpl_prf_scrub_req),
    .prf_rpl_scrub_ready (prf_rpl_scrub_ready),
    .prf_all_scrub_done  (prf_all_scrub_done),
    .prf_dsp_init_done   (prf_dsp_init_done),
    .scrub_write         (scrub_write),
    .port_prf_rd_req     (port_prf_rd_req),
    .prf_byp_rd_data     (prf_byp_rd_data),
    .prf_port_ecc        (prf_port_ecc),
    .prf_all_scrub_notice(prf_all_scrub_notice),
    .scrub_word_wr       (scrub_word_wr)
);
