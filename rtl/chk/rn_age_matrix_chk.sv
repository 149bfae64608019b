// Bound checker of the age matrix.
module rn_age_matrix_chk #(
    parameter int NUM_ENTRIES = 24
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_ENTRIES-1:0]                  valid_vec,
    input logic [NUM_ENTRIES-1:0]                  urgent,
    input logic [NUM_ENTRIES-1:0]                  request,
    input logic [NUM_ENTRIES-1:0]                  grant,
    input logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] older_q
);

  // Every pair of valid entries is ordered exactly one way
  logic order_broken;

  always_comb begin
    order_broken = 1'b0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (valid_vec[i] && older_q[i][i]) order_broken = 1'b1;
      for (int j = i + 1; j < NUM_ENTRIES; j++) begin
        if (valid_vec[i] && valid_vec[j] && (older_q[i][j] == older_q[j][i])) begin
          order_broken = 1'b1;
        end
      end
    end
  end

  a_total_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_broken)
  else $error("age matrix: two valid entries are not ordered");

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("age matrix: more than one grant");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0)
  else $error("age matrix: grant without request");

  a_grant_any :
  assert property (@(posedge clk) disable iff (!rst_n) (|(request & valid_vec)) |-> (|grant))
  else $error("age matrix: requests but no grant");

  a_urgent_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|(request & valid_vec & urgent)) |-> (|(grant & urgent)))
  else $error("age matrix: plain grant beside an urgent request");

endmodule

bind rn_age_matrix rn_age_matrix_chk #(
    .NUM_ENTRIES(NUM_ENTRIES)
) u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid_vec(valid_vec),
    .urgent   (urgent),
    .request  (request),
    .grant    (grant),
    .older_q  (older_q)
);
