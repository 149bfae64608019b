// Assertions on operand selection.
module rn_bypass_chk
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input tag_valid_t [NUM_WR-1:0]                         wb_ex,
    input logic       [NUM_RD-1:0][2*NUM_WR:0]             choice_ex,
    input logic       [NUM_RD-1:0][2*NUM_WR:0]             choice_rc,
    input logic       [NUM_RD-1:0][       3:0][2*NUM_WR:0] choice_ex_q,
    input logic       [NUM_RD-1:0][       3:0]             fix_ex_copy_q
);

  for (genvar r = 0; r < NUM_RD; r++) begin : g_operand
    // Each operand takes at most one source, also with the corrected operand
    a_one_source :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {choice_ex[r], fix_ex_copy_q[r][0]}
    ));

    a_one_source_rc :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(choice_rc[r]));

    // The slice copies of the EX choice always agree
    for (genvar s = 1; s < 4; s++) begin : g_copy
      a_copies_agree :
      assert property (@(posedge clk) disable iff (!rst_n)
        choice_ex_q[r][s] == choice_ex_q[r][0] && fix_ex_copy_q[r][s] == fix_ex_copy_q[r][0]);
    end
  end

  // Two producers never finish into one register in the same cycle
  for (genvar w = 0; w < NUM_WR; w++) begin : g_port
    for (genvar v = w + 1; v < NUM_WR; v++) begin : g_other
      a_distinct_tags :
      assert property (@(posedge clk) disable iff (!rst_n)
        wb_ex[w].valid && wb_ex[v].valid && wb_ex[w].tag != '0 |-> wb_ex[w].tag != wb_ex[v].tag);
    end
  end

endmodule

bind rn_bypass rn_bypass_chk u_bypass_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .wb_ex        (wb_ex),
    .choice_ex    (choice_ex),
    .choice_rc    (choice_rc),
    .choice_ex_q  (choice_ex_q),
    .fix_ex_copy_q(fix_ex_copy_q)
);
