// Assertions on the results of the FP conversion unit.
module rn_fp_cvt_chk
  import rn_pkg::*;
  import rn_fp_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       ex1_valid,
    input fp_op_t     ex1_op,
    input fp_result_t ex4_result,
    input logic       result_valid  // the unit's own valid of the stage before the last
);

  // OWN OP PIPE
  // valid_q[stage] and op_q[stage] follow the op in that EX stage.
  logic   [FP_EX_STAGES:2] valid_q;
  fp_op_t [FP_EX_STAGES:2] op_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[FP_EX_STAGES-1:2], ex1_valid};
  end

  always_ff @(posedge clk) begin
    op_q <= {op_q[FP_EX_STAGES-1:2], ex1_op};
  end

  logic    out_valid;
  uop_e    out_uop;
  logic    out_double;
  xdata_t  out_data;
  fflags_t out_flags;
  logic    to_int;
  logic    to_word;
  logic    to_fp;
  logic    out_nan;

  assign out_valid = valid_q[FP_EX_STAGES];
  assign out_uop = op_q[FP_EX_STAGES].uop;
  assign out_double = op_q[FP_EX_STAGES].fmt == FMT_D;
  assign out_data = ex4_result.data;
  assign out_flags = ex4_result.flags;
  assign to_int = out_uop inside {UOP_FCVT_W_F, UOP_FCVT_WU_F, UOP_FCVT_L_F, UOP_FCVT_LU_F};
  assign to_word = out_uop inside {UOP_FCVT_W_F, UOP_FCVT_WU_F};
  assign to_fp = !to_int;
  // A single result has bits 63 to 32 all ones
  function automatic logic boxed(xdata_t word);
    return &word[63:32];
  endfunction

  assign out_nan = out_double ? (&out_data[D_MAN_W+:D_EXP_W] && |out_data[D_MAN_W-1:0]) :
      (&out_data[S_MAN_W+:S_EXP_W] && |out_data[S_MAN_W-1:0]);

  a_valid_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid == valid_q[FP_EX_STAGES-1]);

  // INTEGER RESULTS
  a_word_sign_extended :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && to_word |-> out_data[63:32] == {32{out_data[31]}});

  a_invalid_not_inexact :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && to_int |-> !(out_flags[FFLAG_NV] && out_flags[FFLAG_NX]));

  a_int_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && to_int |-> !out_flags[FFLAG_DZ] && !out_flags[FFLAG_OF] && !out_flags[FFLAG_UF]);

  // An invalid conversion gives the largest or the smallest value of its type.
  a_invalid_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && to_int && out_flags[FFLAG_NV] |->
      (out_uop == UOP_FCVT_W_F  && out_data inside {64'h0000_0000_7fff_ffff, 64'hffff_ffff_8000_0000}) ||
      (out_uop == UOP_FCVT_WU_F && out_data inside {64'hffff_ffff_ffff_ffff, 64'h0}) ||
      (out_uop == UOP_FCVT_L_F  && out_data inside {64'h7fff_ffff_ffff_ffff, 64'h8000_0000_0000_0000}) ||
      (out_uop == UOP_FCVT_LU_F && out_data inside {64'hffff_ffff_ffff_ffff, 64'h0}));

  // FP RESULTS
  a_single_boxed :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && to_fp && !out_double |-> boxed(
      out_data
  ));

  a_canonical_nan :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && to_fp && out_nan |-> out_data == canonical_nan(
      op_q[FP_EX_STAGES].fmt
  ));

  a_from_int_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_uop inside {UOP_FCVT_F_W, UOP_FCVT_F_WU, UOP_FCVT_F_L, UOP_FCVT_F_LU}
        |-> (out_flags & ~(fflags_t'(1) << FFLAG_NX)) == '0 && !out_nan);

  // Widening is exact, narrowing raises OF and UF only with NX.
  a_widen_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_uop == UOP_FCVT_F_F && out_double
        |-> (out_flags & ~(fflags_t'(1) << FFLAG_NV)) == '0);

  a_narrow_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_uop == UOP_FCVT_F_F && !out_double |->
      !out_flags[FFLAG_DZ] && (!(out_flags[FFLAG_OF] || out_flags[FFLAG_UF]) || out_flags[FFLAG_NX]) &&
      !(out_flags[FFLAG_NV] && out_flags[FFLAG_NX]));

  a_known_result :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(ex4_result));

endmodule

bind rn_fp_cvt rn_fp_cvt_chk u_fp_cvt_chk (
    .*,
    .result_valid(valid_q[FP_EX_STAGES-1])
);
