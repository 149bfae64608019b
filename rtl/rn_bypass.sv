// Operand select from R1, R2 and the register file, with the corrected operand of RC.
module rn_bypass
  import rn_pkg::*;
#(
    parameter bit ALU_R1_COPIES = 1'b0,  // ALU write ports bring a copy of R1 per reader group
    parameter int NUM_R1_COPIES = NUM_ALU + 2
) (
    input logic clk,
    input logic rst_n,

    input rd_req_t [NUM_RD-1:0] port_byp_rd_req,
    input logic [NUM_RD-1:0] port_byp_fix,  // the read in RR is for a corrected op
    input tag_valid_t [NUM_WR-1:0] wb_ex,
    input wb_t [NUM_WR-1:0] wb_r1,
    input wb_t [NUM_ALU-1:0][NUM_R1_COPIES-1:0] alu_byp_r1_copy,
    input wb_t [NUM_WR-1:0] wb_r2,
    input xdata_t [NUM_RD-1:0] prf_byp_rd_data,
    input xdata_t [NUM_RD-1:0] prf_byp_fixed_data,

    output xdata_t [NUM_RD-1:0] byp_port_operand,
    output logic   [NUM_RD-1:0] byp_port_use_rf
);

  localparam int Slices = 4;
  localparam int SliceW = XLEN / Slices;
  localparam int CopyMdu = NUM_ALU;  // copy of the MDU operands
  localparam int CopyAguStd = NUM_ALU + 1;  // copy of the AGU and store-data operands

  // R1 copy of an ALU write port that read port r takes: one per ALU port,
  // the port's own included, one for the MDU and one for the AGUs and STD
  function automatic int r1_copy_of(int r);
    if (r < RD_MDU) return r / 2;
    if (r < RD_AGU0) return CopyMdu;
    return CopyAguStd;
  endfunction

  // Write port whose R1 closes the back-to-back loop of read port r, none past the ALUs
  function automatic int own_port_of(int r);
    return (r < RD_MDU) ? r / 2 : -1;
  endfunction

  if (NUM_R1_COPIES != NUM_ALU + 2) begin : g_copy_count_check
    $error("rn_bypass: NUM_R1_COPIES must be NUM_ALU + 2");
  end

  // Source choice of one operand, registered at the end of RR
  typedef struct packed {
    logic [NUM_WR-1:0] from_r1;
    logic [NUM_WR-1:0] from_r2;
    logic              from_rf;
  } byp_choice_t;

  byp_choice_t [NUM_RD-1:0]             choice_rr;
  byp_choice_t [NUM_RD-1:0]             choice_ex;  // plain op, used in EX
  byp_choice_t [NUM_RD-1:0]             choice_rc;  // corrected op, used in RC
  logic        [NUM_RD-1:0]             fix_rc_q;

  // Each 16-bit slice of an EX operand has its own copy of the choice, so that
  // no choice flop drives the whole word. keep stops synthesis from joining them.
  (* keep *)byp_choice_t [NUM_RD-1:0][Slices-1:0] choice_ex_q;
  (* keep *)logic        [NUM_RD-1:0][Slices-1:0] fix_ex_copy_q;
  xdata_t      [NUM_RD-1:0]             fix_operand_rc;
  xdata_t      [NUM_RD-1:0]             fix_operand_q;

  for (genvar r = 0; r < NUM_RD; r++) begin : g_operand
    localparam int Own = own_port_of(r);

    wb_t  [NUM_WR-1:0] r1_ex;  // R1 of each write port as the EX mux and the compare see it
    wb_t  [NUM_WR-1:0] r1_rc;  // the same for the RC mux
    logic [NUM_WR-1:0] hit_ex;
    logic [NUM_WR-1:0] hit_r1;
    logic              live;

    // R1 SOURCES
    // RC of an ALU port takes its own port's R1 from the write record, so that
    // the own copy drives the EX mux alone.
    for (genvar w = 0; w < NUM_WR; w++) begin : g_r1_source
      if (ALU_R1_COPIES && w < NUM_ALU) begin : g_copy
        assign r1_ex[w] = alu_byp_r1_copy[w][r1_copy_of(r)];
        assign r1_rc[w] = (w == Own) ? wb_r1[w] : alu_byp_r1_copy[w][r1_copy_of(r)];
      end else begin : g_write
        assign r1_ex[w] = wb_r1[w];
        assign r1_rc[w] = wb_r1[w];
      end
    end

    // RR COMPARE
    // A producer in its last execute cycle is newer than one in R1, so it wins.
    assign live = port_byp_rd_req[r].valid && (port_byp_rd_req[r].tag != '0);

    for (genvar w = 0; w < NUM_WR; w++) begin : g_port
      assign hit_ex[w] = wb_ex[w].valid && (wb_ex[w].tag == port_byp_rd_req[r].tag);
      assign hit_r1[w] = r1_ex[w].valid && (r1_ex[w].tag == port_byp_rd_req[r].tag);
    end

    always_comb begin
      choice_rr[r].from_r1 = live ? hit_ex : '0;
      choice_rr[r].from_r2 = (live && !(|hit_ex)) ? hit_r1 : '0;
      choice_rr[r].from_rf = live && !(|hit_ex) && !(|hit_r1);
    end

    // A corrected op keeps its choice apart, so that EX of the corrected op
    // ahead of it still sees a one-hot select.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        choice_ex_q[r]   <= '0;
        choice_rc[r]     <= '0;
        fix_rc_q[r]      <= 1'b0;
        fix_ex_copy_q[r] <= '0;
      end else begin
        choice_ex_q[r]   <= {Slices{port_byp_fix[r] ? '0 : choice_rr[r]}};
        choice_rc[r]     <= port_byp_fix[r] ? choice_rr[r] : '0;
        fix_rc_q[r]      <= port_byp_rd_req[r].valid && port_byp_fix[r];
        fix_ex_copy_q[r] <= {Slices{fix_rc_q[r]}};
      end
    end

    assign choice_ex[r] = choice_ex_q[r][0];

    // RC MUX
    // The same choice as in EX, with the corrected word in place of the raw one.
    always_comb begin
      fix_operand_rc[r] = choice_rc[r].from_rf ? prf_byp_fixed_data[r] : '0;
      for (int w = 0; w < NUM_WR; w++) begin
        if (choice_rc[r].from_r1[w]) fix_operand_rc[r] = fix_operand_rc[r] | r1_rc[w].data;
        if (choice_rc[r].from_r2[w]) fix_operand_rc[r] = fix_operand_rc[r] | wb_r2[w].data;
      end
    end

    always_ff @(posedge clk) begin
      if (fix_rc_q[r]) fix_operand_q[r] <= fix_operand_rc[r];
    end

    // EX MUX
    // The corrected operand is one more AND-OR term, so that RC adds no level to EX.
    // The own port's R1 joins the OR of every other source at the last level,
    // so that the back-to-back loop passes one gate of the mux. keep holds the
    // other sources together, so that synthesis does not fold the own term
    // into their tree.
    for (genvar s = 0; s < Slices; s++) begin : g_slice
      localparam int Low = s * SliceW;
      byp_choice_t choice;
      (* keep *) logic [SliceW-1:0] others;
      logic [SliceW-1:0] operand;

      assign choice = choice_ex_q[r][s];

      always_comb begin
        others = choice.from_rf ? prf_byp_rd_data[r][Low+:SliceW] : '0;
        for (int w = 0; w < NUM_WR; w++) begin
          if (choice.from_r1[w] && w != Own) others = others | r1_ex[w].data[Low+:SliceW];
          if (choice.from_r2[w]) others = others | wb_r2[w].data[Low+:SliceW];
        end
        if (fix_ex_copy_q[r][s]) others = others | fix_operand_q[r][Low+:SliceW];
      end

      if (Own >= 0) begin : g_own
        assign operand = others | ({SliceW{choice.from_r1[Own]}} & r1_ex[Own].data[Low+:SliceW]);
      end else begin : g_no_own
        assign operand = others;
      end

      assign byp_port_operand[r][Low+:SliceW] = operand;
    end

    // Register-file source of the op read in the cycle before, plain in EX or corrected in RC
    assign byp_port_use_rf[r] = choice_ex[r].from_rf || choice_rc[r].from_rf;
  end

endmodule
