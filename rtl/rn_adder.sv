// Kogge-Stone adder with carry in and carry out.
module rn_adder #(
    parameter int WIDTH = 64
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum,
    output logic             carry_out
);

  localparam int Levels = $clog2(WIDTH);

  // The carry network is written out as gates, because synthesis was seen to
  // build a 64-bit + as a ripple chain that misses the clock.
  logic [  Levels:0][WIDTH-1:0] generate_term;
  logic [Levels-1:0][WIDTH-1:0] propagate_term;
  logic [ WIDTH-1:0]            half_sum;
  logic [   WIDTH:0]            carry;

  // BIT GENERATE AND PROPAGATE
  // The carry in enters as the generate of bit 0.
  assign half_sum          = a ^ b;
  assign generate_term[0]  = (a & b) | {{(WIDTH - 1) {1'b0}}, half_sum[0] & carry_in};
  assign propagate_term[0] = half_sum;

  // PREFIX LEVELS
  for (genvar l = 0; l < Levels; l++) begin : g_level
    localparam int Span = 1 << l;
    for (genvar i = 0; i < WIDTH; i++) begin : g_bit
      if (i >= Span) begin : g_merge
        assign generate_term[l+1][i] = generate_term[l][i] |
            (propagate_term[l][i] & generate_term[l][i-Span]);
      end else begin : g_pass
        assign generate_term[l+1][i] = generate_term[l][i];
      end

      // The last level needs no group propagate
      if (l + 1 < Levels) begin : g_propagate
        if (i >= Span) begin : g_merge
          assign propagate_term[l+1][i] = propagate_term[l][i] & propagate_term[l][i-Span];
        end else begin : g_pass
          assign propagate_term[l+1][i] = propagate_term[l][i];
        end
      end
    end
  end

  // SUM
  assign carry     = {generate_term[Levels], carry_in};
  assign sum       = half_sum ^ carry[WIDTH-1:0];
  assign carry_out = carry[WIDTH];

endmodule
