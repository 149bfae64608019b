// Assertions on the results of the FP short-op unit.
module rn_fp_short_chk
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
  logic    out_nan;

  assign out_valid = valid_q[FP_EX_STAGES];
  assign out_uop = op_q[FP_EX_STAGES].uop;
  assign out_double = op_q[FP_EX_STAGES].fmt == FMT_D;
  assign out_data = ex4_result.data;
  assign out_flags = ex4_result.flags;
  // A single result has bits 63 to 32 all ones
  function automatic logic boxed(xdata_t word);
    return &word[63:32];
  endfunction

  assign out_nan = out_double ? (&out_data[D_MAN_W+:D_EXP_W] && |out_data[D_MAN_W-1:0]) :
      (&out_data[S_MAN_W+:S_EXP_W] && |out_data[S_MAN_W-1:0]);

  a_valid_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid == valid_q[FP_EX_STAGES-1]);

  // FP RESULTS
  a_single_boxed :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_double &&
        out_uop inside {UOP_FSGNJ, UOP_FSGNJN, UOP_FSGNJX, UOP_FMIN, UOP_FMAX, UOP_FMV_F_X}
        |-> boxed(
      out_data
  ));

  a_min_max_canonical_nan :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_uop inside {UOP_FMIN, UOP_FMAX} && out_nan
        |-> out_data == canonical_nan(
      op_q[FP_EX_STAGES].fmt
  ));

  // INTEGER RESULTS
  a_compare_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_uop inside {UOP_FEQ, UOP_FLT, UOP_FLE} |-> out_data[XLEN-1:1] == '0);

  a_class_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_uop == UOP_FCLASS
        |-> $onehot(
      out_data[CLASS_QNAN:0]
  ) && out_data[XLEN-1:CLASS_QNAN+1] == '0);

  a_move_sign_extended :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_uop == UOP_FMV_X_F && !out_double |-> out_data[63:32] == {32{out_data[31]}});

  // FLAGS
  a_only_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> (out_flags & ~(fflags_t'(1) << FFLAG_NV)) == '0);

  a_no_flags_on_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid &&
        out_uop inside {UOP_FSGNJ, UOP_FSGNJN, UOP_FSGNJX, UOP_FCLASS, UOP_FMV_X_F, UOP_FMV_F_X}
        |-> out_flags == '0);

  a_known_result :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(ex4_result));

endmodule

bind rn_fp_short rn_fp_short_chk u_fp_short_chk (
    .*,
    .result_valid(valid_q[FP_EX_STAGES-1])
);
