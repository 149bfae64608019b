// Operand select from R1, R2 and both register files, with the corrected operand of RC.
module rn_bypass
  import rn_pkg::*;
#(
    parameter bit ALU_R1_COPIES = 1'b0,  // ALU write ports bring a copy of R1 per reader group
    parameter int NUM_R1_COPIES = NUM_ALU + 2
) (
    input logic clk,
    input logic rst_n,

    input rd_req_t [NUM_RD-1:0] port_byp_rd_req,
    input rd_req_t [NUM_FP_RD-1:0] port_byp_frd_req,
    input logic [NUM_RD-1:0] port_byp_fix,  // the read in RR is for a corrected op
    input tag_valid_t [NUM_WR-1:0] wb_ex,
    input wb_t [NUM_WR-1:0] wb_r1,
    input wb_t [NUM_ALU-1:0][NUM_R1_COPIES-1:0] alu_byp_r1_copy,
    input wb_t [NUM_WR-1:0] wb_r2,
    input xdata_t [NUM_RD-1:0] prf_byp_rd_data,
    input xdata_t [NUM_RD-1:0] prf_byp_fixed_data,
    input xdata_t [NUM_FP_RD-1:0] fprf_byp_rd_data,

    // Every integer port but the FP port, the store-data operand from either file
    output xdata_t [RD_FPU-1:0] byp_port_operand,
    output logic   [RD_FPU-1:0] byp_port_use_rf,

    // FP port, source 0 from either file
    output xdata_t [MAX_SRC-1:0] byp_fpu_operand,
    output logic   [MAX_SRC-1:0] byp_fpu_use_rf
);

  // Integer read ports come first among the lanes, then the FP file's.
  localparam int Lanes = NUM_RD + NUM_FP_RD;
  localparam int FpLane = NUM_RD;
  localparam int Slices = 4;
  localparam int SliceW = XLEN / Slices;
  localparam int CopyMdu = NUM_ALU;  // copy of the MDU and FP port operands
  localparam int CopyAguStd = NUM_ALU + 1;  // copy of the AGU and store-data operands

  if (NUM_R1_COPIES != NUM_ALU + 2) begin : g_copy_count_check
    $error("rn_bypass: NUM_R1_COPIES must be NUM_ALU + 2");
  end

  if (RD_FPU != NUM_RD - 1 || FRD_FPU + MAX_SRC > NUM_FP_RD) begin : g_port_order_check
    $error("rn_bypass: the FP port's integer read must be the last integer read port");
  end

  // R1 copy of an ALU write port that integer lane l takes: one per ALU port,
  // the port's own included, one for the MDU and FP port and one for the AGUs
  // and STD
  function automatic int r1_copy_of(int l);
    if (l < RD_MDU) return l / 2;
    if (l < RD_AGU0 || l == RD_FPU) return CopyMdu;
    return CopyAguStd;
  endfunction

  // Write port whose R1 closes the back-to-back loop of lane l, none past the ALUs
  function automatic int own_port_of(int l);
    return (l < RD_MDU) ? l / 2 : -1;
  endfunction

  // An FP lane compares only the write ports that can carry an FP register.
  function automatic bit lane_takes(int l, int w);
    return (l < FpLane) || (w == BUS_FPU) || (w == BUS_LD0) || (w == BUS_LD1);
  endfunction

  // Source choice of one operand, registered at the end of RR
  typedef struct packed {
    logic [NUM_WR-1:0] from_r1;
    logic [NUM_WR-1:0] from_r2;
    logic              from_rf;
  } byp_choice_t;

  rd_req_t     [Lanes-1:0]             lane_req;
  xdata_t      [Lanes-1:0]             lane_rf_data;
  xdata_t      [Lanes-1:0]             lane_operand;
  byp_choice_t [Lanes-1:0]             choice_rr;
  byp_choice_t [Lanes-1:0]             choice_ex;  // plain op, used in EX
  byp_choice_t [Lanes-1:0]             choice_rc;  // corrected op, used in RC
  logic        [Lanes-1:0]             fix_rc_q;

  // Each 16-bit slice of an EX operand has its own copy of the choice, so that
  // no choice flop drives the whole word. keep stops synthesis from joining them.
  (* keep *)byp_choice_t [Lanes-1:0][Slices-1:0] choice_ex_q;
  (* keep *)logic        [Lanes-1:0][Slices-1:0] fix_ex_copy_q;
  xdata_t      [Lanes-1:0]             fix_operand_q;

  assign lane_req     = {port_byp_frd_req, port_byp_rd_req};
  assign lane_rf_data = {fprf_byp_rd_data, prf_byp_rd_data};

  for (genvar l = 0; l < Lanes; l++) begin : g_operand
    localparam int Own = own_port_of(l);
    localparam bit IntLane = l < FpLane;

    wb_t  [NUM_WR-1:0] r1_ex;  // R1 of each write port as the EX mux and the compare see it
    logic [NUM_WR-1:0] hit_ex;
    logic [NUM_WR-1:0] hit_r1;
    logic              live;
    logic              fix;

    // R1 SOURCES
    for (genvar w = 0; w < NUM_WR; w++) begin : g_r1_source
      if (ALU_R1_COPIES && IntLane && w < NUM_ALU) begin : g_copy
        assign r1_ex[w] = alu_byp_r1_copy[w][r1_copy_of(l)];
      end else begin : g_write
        assign r1_ex[w] = wb_r1[w];
      end
    end

    // RR COMPARE
    // Tags are compared whole, class bit included. A producer in its last
    // execute cycle is newer than one in R1, so it wins. Integer register 0
    // is never bypassed.
    assign live = lane_req[l].valid && (lane_req[l].tag != '0);

    for (genvar w = 0; w < NUM_WR; w++) begin : g_port
      if (lane_takes(l, w)) begin : g_take
        assign hit_ex[w] = wb_ex[w].valid && (wb_ex[w].tag == lane_req[l].tag);
        assign hit_r1[w] = r1_ex[w].valid && (r1_ex[w].tag == lane_req[l].tag);
      end else begin : g_skip
        assign hit_ex[w] = 1'b0;
        assign hit_r1[w] = 1'b0;
      end
    end

    always_comb begin
      choice_rr[l].from_r1 = live ? hit_ex : '0;
      choice_rr[l].from_r2 = (live && !(|hit_ex)) ? hit_r1 : '0;
      choice_rr[l].from_rf = live && !(|hit_ex) && !(|hit_r1);
    end

    // Only integer lanes of the ALU and AGU ports take the corrected path here.
    if (IntLane) begin : g_fix
      assign fix = port_byp_fix[l];
    end else begin : g_no_fix
      assign fix = 1'b0;
    end

    // A corrected op keeps its choice apart, so that EX of the corrected op
    // ahead of it still sees a one-hot select.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        choice_ex_q[l]   <= '0;
        choice_rc[l]     <= '0;
        fix_rc_q[l]      <= 1'b0;
        fix_ex_copy_q[l] <= '0;
      end else begin
        choice_ex_q[l]   <= {Slices{fix ? '0 : choice_rr[l]}};
        choice_rc[l]     <= fix ? choice_rr[l] : '0;
        fix_rc_q[l]      <= lane_req[l].valid && fix;
        fix_ex_copy_q[l] <= {Slices{fix_rc_q[l]}};
      end
    end

    assign choice_ex[l] = choice_ex_q[l][0];

    // RC MUX
    // The same choice as in EX, with the corrected word in place of the raw one.
    // RC of an ALU port takes its own port's R1 from the write record, so that
    // the own copy drives the EX mux alone.
    if (IntLane) begin : g_rc
      wb_t [NUM_WR-1:0] r1_rc;
      xdata_t fix_operand_rc;

      for (genvar w = 0; w < NUM_WR; w++) begin : g_r1_source
        if (ALU_R1_COPIES && w < NUM_ALU) begin : g_copy
          assign r1_rc[w] = (w == Own) ? wb_r1[w] : alu_byp_r1_copy[w][r1_copy_of(l)];
        end else begin : g_write
          assign r1_rc[w] = wb_r1[w];
        end
      end

      always_comb begin
        fix_operand_rc = choice_rc[l].from_rf ? prf_byp_fixed_data[l] : '0;
        for (int w = 0; w < NUM_WR; w++) begin
          if (choice_rc[l].from_r1[w]) fix_operand_rc = fix_operand_rc | r1_rc[w].data;
          if (choice_rc[l].from_r2[w]) fix_operand_rc = fix_operand_rc | wb_r2[w].data;
        end
      end

      always_ff @(posedge clk) begin
        if (fix_rc_q[l]) fix_operand_q[l] <= fix_operand_rc;
      end
    end else begin : g_no_rc
      assign fix_operand_q[l] = '0;
    end

    // EX MUX
    // The corrected operand is one more AND-OR term, so that RC adds no level to EX.
    // The own port's R1 joins the OR of every other source at the last level,
    // so that the back-to-back loop passes one gate of the mux. keep holds the
    // other sources together, so that synthesis does not fold the own term
    // into their tree. The FP port's records come from flops and enter early.
    for (genvar s = 0; s < Slices; s++) begin : g_slice
      localparam int Low = s * SliceW;
      byp_choice_t choice;
      (* keep *) logic [SliceW-1:0] others;
      logic [SliceW-1:0] operand;

      assign choice = choice_ex_q[l][s];

      always_comb begin
        others = choice.from_rf ? lane_rf_data[l][Low+:SliceW] : '0;
        for (int w = 0; w < NUM_WR; w++) begin
          if (choice.from_r1[w] && w != Own) others = others | r1_ex[w].data[Low+:SliceW];
          if (choice.from_r2[w]) others = others | wb_r2[w].data[Low+:SliceW];
        end
        if (fix_ex_copy_q[l][s]) others = others | fix_operand_q[l][Low+:SliceW];
      end

      if (Own >= 0) begin : g_own
        assign operand = others | ({SliceW{choice.from_r1[Own]}} & r1_ex[Own].data[Low+:SliceW]);
      end else begin : g_no_own
        assign operand = others;
      end

      assign lane_operand[l][Low+:SliceW] = operand;
    end
  end

  // PORT OPERANDS
  // The store-data port and source 0 of the FP port read one file or the
  // other, never both, so the idle lane's choice is empty and its operand zero.
  for (genvar r = 0; r < RD_FPU; r++) begin : g_int_port
    localparam int Peer = (r == RD_STD) ? FpLane + FRD_STD : -1;

    if (Peer >= 0) begin : g_either
      assign byp_port_operand[r] = lane_operand[r] | lane_operand[Peer];
      assign byp_port_use_rf[r]  = choice_ex[r].from_rf || choice_rc[r].from_rf ||
          choice_ex[Peer].from_rf;
    end else begin : g_int
      assign byp_port_operand[r] = lane_operand[r];
      assign byp_port_use_rf[r]  = choice_ex[r].from_rf || choice_rc[r].from_rf;
    end
  end

  for (genvar s = 0; s < MAX_SRC; s++) begin : g_fpu_source
    localparam int Lane = FpLane + FRD_FPU + s;

    if (s == 0) begin : g_either
      assign byp_fpu_operand[s] = lane_operand[RD_FPU] | lane_operand[Lane];
      assign byp_fpu_use_rf[s]  = choice_ex[RD_FPU].from_rf || choice_rc[RD_FPU].from_rf ||
          choice_ex[Lane].from_rf;
    end else begin : g_fp
      assign byp_fpu_operand[s] = lane_operand[Lane];
      assign byp_fpu_use_rf[s]  = choice_ex[Lane].from_rf;
    end
  end

endmodule
