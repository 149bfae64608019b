// Fused multiply-add pipeline of the FP port, single and double.
module rn_fma
  import rn_pkg::*;
  import rn_fma_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             ex1_valid,    // an FMA-class op in EX1; loads the stage flops
    input  fp_op_t           ex1_op,       // uop, fmt, rm (rm already resolved)
    input  xdata_t     [2:0] ex1_operand,  // rs1, rs2, rs3 words as read, singles still boxed
    output fp_result_t       ex4_result    // end of the last EX stage
);

  localparam int Stages = FP_EX_STAGES;

  if (Stages != 4 && Stages != 5) begin : g_bad_stages
    $error("rn_fma: %0d execute stages, built for 4 or 5", Stages);
  end

  logic [Stages-3:0] valid_q;  // EX2 upward; the last stage needs none

  fma_ex2_t stage_ex1;
  fma_ex2_t stage_ex2_q;
  fma_ex3_t tree_ex2;
  fma_ex3_t stage_ex3_q;
  fma_sum_t sum_ex3;
  fma_sum_t sum_norm;
  fma_ex4_t norm_ex3;
  fma_ex4_t stage_ex4_q;

  // VALID PIPE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-4:0], ex1_valid};
    end
  end

  // EX1 UNPACK AND ENCODE
  rn_fma_unpack u_unpack (
      .op_ex1     (ex1_op),
      .operand_ex1(ex1_operand),
      .stage_ex1  (stage_ex1)
  );

  always_ff @(posedge clk) begin
    if (ex1_valid) stage_ex2_q <= stage_ex1;
  end

  // EX2 PRODUCT TREE AND ALIGNMENT
  rn_fma_tree u_tree (
      .stage_ex2(stage_ex2_q),
      .tree_ex2 (tree_ex2)
  );

  always_ff @(posedge clk) begin
    if (valid_q[0]) stage_ex3_q <= tree_ex2;
  end

  // EX3 WIDE ADD AND LEADING ZEROS
  rn_fma_sum u_sum (
      .stage_ex3(stage_ex3_q),
      .sum_ex3  (sum_ex3)
  );

  // A fifth stage registers the sum ahead of the leading-zero count.
  if (Stages == 5) begin : g_sum_stage
    fma_sum_t sum_q;

    always_ff @(posedge clk) begin
      if (valid_q[1]) sum_q <= sum_ex3;
    end

    assign sum_norm = sum_q;
  end else begin : g_sum_direct
    assign sum_norm = sum_ex3;
  end

  rn_fma_norm u_norm (
      .sum_ex3 (sum_norm),
      .norm_ex3(norm_ex3)
  );

  always_ff @(posedge clk) begin
    if (valid_q[Stages-3]) stage_ex4_q <= norm_ex3;
  end

  // LAST STAGE ROUND AND PACK
  rn_fma_round u_round (
      .stage_ex4 (stage_ex4_q),
      .result_ex4(ex4_result)
  );

endmodule
