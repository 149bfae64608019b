// Assertions on the results and stage enables of the FMA pipeline.
module rn_fma_chk
  import rn_pkg::*;
  import rn_fp_pkg::*;
  import rn_fma_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          ex1_valid,
    input fp_op_t                        ex1_op,
    input xdata_t     [             2:0] ex1_operand,
    input fp_result_t                    ex4_result,
    input logic       [FP_EX_STAGES-3:0] valid_q,
    input fma_ex2_t                      stage_ex2_q
);

  // OWN OP PIPE
  // own_valid_q[stage], own_op_q[stage] and own_known_q[stage] follow the op
  // in that EX stage. The port also sends ops that will not complete, whose
  // operands may be unknown.
  logic   [FP_EX_STAGES:2] own_valid_q;
  fp_op_t [FP_EX_STAGES:2] own_op_q;
  logic   [FP_EX_STAGES:2] own_known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) own_valid_q <= '0;
    else own_valid_q <= {own_valid_q[FP_EX_STAGES-1:2], ex1_valid};
  end

  always_ff @(posedge clk) begin
    own_op_q <= {own_op_q[FP_EX_STAGES-1:2], ex1_op};
    own_known_q <= {own_known_q[FP_EX_STAGES-1:2], !$isunknown({ex1_op, ex1_operand})};
  end

  // RESULT FIELDS
  logic out_valid;
  logic out_check;  // a valid result of known inputs
  logic out_double;
  xdata_t out_data;
  fflags_t out_flags;
  logic out_exp_ones;
  logic out_exp_zero;
  logic out_exp_one;
  logic out_exp_below_ones;
  logic out_man_zero;
  logic out_man_ones;
  logic out_nan;

  assign out_valid  = own_valid_q[FP_EX_STAGES];
  assign out_check  = out_valid && own_known_q[FP_EX_STAGES];
  assign out_double = own_op_q[FP_EX_STAGES].fmt == FMT_D;
  assign out_data   = ex4_result.data;
  assign out_flags  = ex4_result.flags;

  always_comb begin
    if (out_double) begin
      out_exp_ones = &out_data[D_MAN_W+:D_EXP_W];
      out_exp_zero = out_data[D_MAN_W+:D_EXP_W] == '0;
      out_exp_one = out_data[D_MAN_W+:D_EXP_W] == D_EXP_W'(1);
      out_exp_below_ones = out_data[D_MAN_W+:D_EXP_W] == {{(D_EXP_W - 1) {1'b1}}, 1'b0};
      out_man_zero = out_data[D_MAN_W-1:0] == '0;
      out_man_ones = &out_data[D_MAN_W-1:0];
    end else begin
      out_exp_ones = &out_data[S_MAN_W+:S_EXP_W];
      out_exp_zero = out_data[S_MAN_W+:S_EXP_W] == '0;
      out_exp_one = out_data[S_MAN_W+:S_EXP_W] == S_EXP_W'(1);
      out_exp_below_ones = out_data[S_MAN_W+:S_EXP_W] == {{(S_EXP_W - 1) {1'b1}}, 1'b0};
      out_man_zero = out_data[S_MAN_W-1:0] == '0;
      out_man_ones = &out_data[S_MAN_W-1:0];
    end
  end

  assign out_nan = out_exp_ones && !out_man_zero;

  // STAGE ENABLES
  // The EX2 flops load only behind a valid op. Every later stage takes a
  // function of the stage before it, so it holds whenever EX2 does.
  a_valid_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q == own_valid_q[FP_EX_STAGES-1:2]);

  a_ex2_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !ex1_valid && !$isunknown(
      stage_ex2_q
  ) |=> $stable(
      stage_ex2_q
  ));



  // RESULTS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_check |-> !$isunknown(ex4_result));

  a_single_boxed :
  assert property (@(posedge clk) disable iff (!rst_n) out_check && !out_double |-> &out_data[XLEN-1:32]);

  a_nan_canonical :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_check && out_nan |-> out_data == canonical_nan(
      own_op_q[FP_EX_STAGES].fmt
  ));

  // FLAGS
  a_invalid_gives_nan :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_check && out_flags[FFLAG_NV] |-> out_nan);

  a_nan_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_check && out_nan |-> !out_flags[FFLAG_OF] && !out_flags[FFLAG_UF] && !out_flags[FFLAG_NX]);

  a_no_divide_by_zero :
  assert property (@(posedge clk) disable iff (!rst_n) out_check |-> !out_flags[FFLAG_DZ]);

  a_overflow_inexact :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_check && out_flags[FFLAG_OF] |-> out_flags[FFLAG_NX]);

  a_underflow_inexact :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_check && out_flags[FFLAG_UF] |-> out_flags[FFLAG_NX]);

  // An overflow gives an infinity or the largest finite number
  a_overflow_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_check && out_flags[FFLAG_OF]
        |-> (out_exp_ones && out_man_zero) || (out_exp_below_ones && out_man_ones));

  // Tininess after rounding: an underflow gives a denormal, a zero or the
  // smallest normal, and an inexact denormal or zero always underflows.
  a_underflow_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_check && out_flags[FFLAG_UF] |-> out_exp_zero || (out_exp_one && out_man_zero));

  a_inexact_denormal_underflows :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_check && out_flags[FFLAG_NX] && out_exp_zero |-> out_flags[FFLAG_UF]);

endmodule

bind rn_fma rn_fma_chk u_fma_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .ex1_valid  (ex1_valid),
    .ex1_op     (ex1_op),
    .ex1_operand(ex1_operand),
    .ex4_result (ex4_result),
    .valid_q    (valid_q),
    .stage_ex2_q(stage_ex2_q)
);
