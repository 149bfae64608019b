// Carry-save reduction of a set of rows by layers of 3:2 compressors.
module rn_csa_tree #(
    parameter int ROWS_IN  = 3,
    parameter int LEVELS   = 1,
    parameter int ROWS_OUT = 2,
    parameter int WIDTH    = 8
) (
    input  logic [ ROWS_IN-1:0][WIDTH-1:0] rows_in,
    output logic [ROWS_OUT-1:0][WIDTH-1:0] rows_out
);

  // Rows left after one layer: every full group of three becomes two.
  function automatic int rows_after_layer(int rows);
    int groups;
    groups = 0;
    for (int left = rows; left >= 3; left -= 3) groups++;
    return rows - groups;
  endfunction

  function automatic int rows_at_level(int level);
    int rows;
    rows = ROWS_IN;
    for (int step = 0; step < level; step++) rows = rows_after_layer(rows);
    return rows;
  endfunction

  if (rows_at_level(LEVELS) != ROWS_OUT) begin : g_bad_shape
    $error(
        "rn_csa_tree: %0d rows after %0d levels, not %0d", rows_at_level(LEVELS), LEVELS, ROWS_OUT
    );
  end

  // LAYERS
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int Rows = rows_at_level(level);
    logic [Rows-1:0][WIDTH-1:0] rows;

    if (level == 0) begin : g_input
      assign rows = rows_in;
    end else begin : g_layer
      localparam int RowsPrev = rows_at_level(level - 1);
      localparam int Groups = RowsPrev - Rows;

      for (genvar group = 0; group < Groups; group++) begin : g_group
        logic [WIDTH-1:0] a;
        logic [WIDTH-1:0] b;
        logic [WIDTH-1:0] c;

        assign a = g_level[level-1].rows[3*group];
        assign b = g_level[level-1].rows[3*group+1];
        assign c = g_level[level-1].rows[3*group+2];
        assign rows[2*group] = a ^ b ^ c;
        assign rows[2*group+1] = {
          ((a[WIDTH-2:0] & b[WIDTH-2:0]) | (a[WIDTH-2:0] & c[WIDTH-2:0]) |
                                       (b[WIDTH-2:0] & c[WIDTH-2:0])),
          1'b0
        };
      end

      for (genvar pass = 0; pass < RowsPrev - 3 * Groups; pass++) begin : g_pass
        assign rows[2*Groups+pass] = g_level[level-1].rows[3*Groups+pass];
      end
    end
  end

  assign rows_out = g_level[LEVELS].rows;

endmodule
