// Assertions on operand selection.
module rn_bypass_chk
  import rn_pkg::*;
#(
    parameter bit ALU_R1_COPIES = 1'b0,
    parameter int NUM_R1_COPIES = NUM_ALU + 2,
    localparam int Lanes = NUM_RD + NUM_FP_RD  // integer read ports, then the FP file's
) (
    input logic clk,
    input logic rst_n,

    input rd_req_t    [   NUM_RD-1:0]                                port_byp_rd_req,
    input rd_req_t    [NUM_FP_RD-1:0]                                port_byp_frd_req,
    input tag_valid_t [   NUM_WR-1:0]                                wb_ex,
    input wb_t        [   NUM_WR-1:0]                                wb_r1,
    input wb_t        [  NUM_ALU-1:0][NUM_R1_COPIES-1:0]             alu_byp_r1_copy,
    input wb_t        [   NUM_WR-1:0]                                wb_r2,
    input xdata_t     [    Lanes-1:0]                                lane_rf_data,
    input xdata_t     [    Lanes-1:0]                                fix_operand_q,
    input xdata_t     [    Lanes-1:0]                                lane_operand,
    input logic       [    Lanes-1:0][       2*NUM_WR:0]             choice_ex,
    input logic       [    Lanes-1:0][       2*NUM_WR:0]             choice_rc,
    input logic       [    Lanes-1:0][              3:0][2*NUM_WR:0] choice_ex_q,
    input logic       [    Lanes-1:0][              3:0]             fix_ex_copy_q
);

  // Choice fields, in the order of the bypass's choice record
  function automatic logic from_r1(logic [2*NUM_WR:0] choice, int w);
    return choice[NUM_WR+1+w];
  endfunction

  function automatic logic from_r2(logic [2*NUM_WR:0] choice, int w);
    return choice[1+w];
  endfunction

  // EX operand rebuilt from the choice and the write records themselves, not
  // from their copies
  xdata_t [Lanes-1:0] operand_expected;

  always_comb begin
    for (int r = 0; r < Lanes; r++) begin
      operand_expected[r] = choice_ex[r][0] ? lane_rf_data[r] : '0;
      for (int w = 0; w < NUM_WR; w++) begin
        if (from_r1(choice_ex[r], w)) operand_expected[r] |= wb_r1[w].data;
        if (from_r2(choice_ex[r], w)) operand_expected[r] |= wb_r2[w].data;
      end
      if (fix_ex_copy_q[r][0]) operand_expected[r] |= fix_operand_q[r];
    end
  end

  for (genvar r = 0; r < Lanes; r++) begin : g_operand
    // Each operand takes at most one source, also with the corrected operand
    a_one_source :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {choice_ex[r], fix_ex_copy_q[r][0]}
    ));

    a_one_source_rc :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(choice_rc[r]));

    // The copies and the own R1 term at the last level give the operand of the write records
    a_operand_as_chosen :
    assert property (@(posedge clk) disable iff (!rst_n) lane_operand[r] == operand_expected[r]);

    // The slice copies of the EX choice always agree
    for (genvar s = 1; s < 4; s++) begin : g_copy
      a_copies_agree :
      assert property (@(posedge clk) disable iff (!rst_n)
        choice_ex_q[r][s] == choice_ex_q[r][0] && fix_ex_copy_q[r][s] == fix_ex_copy_q[r][0]);
    end
  end

  // Every ALU copy equals the write record it was taken from. The data is
  // compared while the record is valid, which is when a choice can take it.
  if (ALU_R1_COPIES) begin : g_copies
    for (genvar a = 0; a < NUM_ALU; a++) begin : g_alu
      for (genvar k = 0; k < NUM_R1_COPIES; k++) begin : g_copy
        a_copy_equal :
        assert property (@(posedge clk) disable iff (!rst_n)
          alu_byp_r1_copy[a][k].valid == wb_r1[a].valid && (!wb_r1[a].valid ||
            alu_byp_r1_copy[a][k].tag == wb_r1[a].tag && alu_byp_r1_copy[a][k].data == wb_r1[a].data));
      end
    end
  end

  // Each file is asked only for its own registers, so an operand that may come
  // from either file is read from one of them at a time
  for (genvar r = 0; r < NUM_RD; r++) begin : g_int_class
    a_int_read_class :
    assert property (@(posedge clk) disable iff (!rst_n) port_byp_rd_req[r].valid |-> !tag_is_fp(
        port_byp_rd_req[r].tag
    ));
  end

  for (genvar r = 0; r < NUM_FP_RD; r++) begin : g_fp_class
    a_fp_read_class :
    assert property (@(posedge clk) disable iff (!rst_n) port_byp_frd_req[r].valid |-> tag_is_fp(
        port_byp_frd_req[r].tag
    ));
  end

  // An FP read never takes an integer-only port's record
  for (genvar r = NUM_RD; r < Lanes; r++) begin : g_fp_sources
    for (genvar w = 0; w < NUM_WR; w++) begin : g_port
      if (w != BUS_FPU && w != BUS_LD0 && w != BUS_LD1) begin : g_int_only
        a_fp_lane_source :
        assert property (@(posedge clk) disable iff (!rst_n)
          !choice_ex[r][NUM_WR+1+w] && !choice_ex[r][1+w]);
      end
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

bind rn_bypass rn_bypass_chk #(
    .ALU_R1_COPIES(ALU_R1_COPIES),
    .NUM_R1_COPIES(NUM_R1_COPIES)
) u_bypass_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .wb_ex           (wb_ex),
    .wb_r1           (wb_r1),
    .alu_byp_r1_copy (alu_byp_r1_copy),
    .wb_r2           (wb_r2),
    .port_byp_rd_req (port_byp_rd_req),
    .port_byp_frd_req(port_byp_frd_req),
    .lane_rf_data    (lane_rf_data),
    .fix_operand_q   (fix_operand_q),
    .lane_operand    (lane_operand),
    .choice_ex       (choice_ex),
    .choice_rc       (choice_rc),
    .choice_ex_q     (choice_ex_q),
    .fix_ex_copy_q   (fix_ex_copy_q)
);
