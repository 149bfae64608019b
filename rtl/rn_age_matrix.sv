// Age matrix that grants the oldest requesting entry.
module rn_age_matrix #(
    parameter int NUM_ENTRIES = 24,
    parameter int NUM_WRITES  = 6,
    parameter int IDX_W       = 5
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_ENTRIES-1:0]            valid_vec,  // valid at the start of the cycle
    input logic [ NUM_WRITES-1:0]            wr_valid,   // lower write slots are older
    input logic [ NUM_WRITES-1:0][IDX_W-1:0] wr_idx,

    input  logic [NUM_ENTRIES-1:0] urgent,   // goes ahead of every plain entry
    input  logic [NUM_ENTRIES-1:0] request,
    output logic [NUM_ENTRIES-1:0] grant
);

  // Row i holds the entries that are older than entry i. Bits of free entries
  // go stale and are cleared when that entry is written again.
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] older_q;
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] older_d;
  logic                                    older_en;

  // WRITE DECODE
  logic [ NUM_WRITES-1:0][NUM_ENTRIES-1:0] slot_onehot;
  logic [ NUM_WRITES-1:0][NUM_ENTRIES-1:0] slot_older;  // written by lower slots
  logic [NUM_ENTRIES-1:0]                  written;

  always_comb begin
    written = '0;
    for (int k = 0; k < NUM_WRITES; k++) begin
      slot_onehot[k] = '0;
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        slot_onehot[k][i] = wr_valid[k] && (int'(wr_idx[k]) == i);
      end
      slot_older[k] = written;
      written       = written | slot_onehot[k];
    end
  end

  // ROW AND COLUMN UPDATE
  always_comb begin
    older_en = |wr_valid;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      older_d[i] = older_q[i] & ~written;
      for (int k = 0; k < NUM_WRITES; k++) begin
        if (slot_onehot[k][i]) begin
          older_d[i] = valid_vec | slot_older[k];
        end
      end
      older_d[i][i] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
    end else if (older_en) begin
      older_q <= older_d;
    end
  end

  // BLOCKER ROWS
  // An urgent entry yields to older urgent entries only, and a plain entry to every
  // urgent entry and to older plain ones. The urgent vector comes from flops and from
  // the scrub compare beside the CAM, so the rows settle before the request vector.
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] blocker;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      blocker[i] = urgent[i] ? (older_q[i] & urgent) : (older_q[i] | urgent);
    end
  end

  // PICK
  // An entry wins when no blocker requests, which keeps the loop two gates deep
  // after the request vector.
  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      grant[i] = request[i] & ~|(request & blocker[i]);
    end
  end

endmodule
