// Flop-based RAM with several write ports and one asynchronous read port.
module rn_ram_flop #(
    parameter int DEPTH  = 32,
    parameter int WIDTH  = 32,
    parameter int NUM_WR = 1,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input logic clk,

    input logic [NUM_WR-1:0]             wr_en,
    input logic [NUM_WR-1:0][ADDR_W-1:0] wr_addr,
    input logic [NUM_WR-1:0][ WIDTH-1:0] wr_data,

    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // STORAGE
  logic [WIDTH-1:0]            mem        [DEPTH];  // data only, never reset

  // WRITE DECODE
  // Two ports naming one word in a cycle is not expected; the higher port wins.
  logic [DEPTH-1:0]            word_we;
  logic [DEPTH-1:0][WIDTH-1:0] word_wdata;

  always_comb begin
    word_we    = '0;
    word_wdata = '0;
    for (int w = 0; w < DEPTH; w++) begin
      for (int p = 0; p < NUM_WR; p++) begin
        if (wr_en[p] && (int'(wr_addr[p]) == w)) begin
          word_we[w]    = 1'b1;
          word_wdata[w] = wr_data[p];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < DEPTH; w++) begin
      if (word_we[w]) begin
        mem[w] <= word_wdata[w];
      end
    end
  end

  // READ
  // An address past the last word reads zero.
  always_comb begin
    rd_data = '0;
    for (int w = 0; w < DEPTH; w++) begin
      if (int'(rd_addr) == w) begin
        rd_data = mem[w];
      end
    end
  end

endmodule
