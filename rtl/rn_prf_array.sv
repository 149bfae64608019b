// Flop storage of the register file with many write and read ports.
module rn_prf_array #(
    parameter int NUM_WORDS = 192,
    parameter int WIDTH = 72,
    parameter int NUM_WRITE = 8,
    parameter int NUM_READ = 14,
    parameter int NUM_SLICES = 3,
    localparam int AddrW = $clog2(NUM_WORDS)
) (
    input logic clk,

    input logic [NUM_WRITE-1:0][NUM_WORDS-1:0][NUM_SLICES-1:0] wr_sel,  // one-hot word of each port
    input logic [NUM_WRITE-1:0][WIDTH-1:0] wr_data,

    input  logic [NUM_READ-1:0][AddrW-1:0] rd_addr,
    output logic [NUM_READ-1:0][WIDTH-1:0] rd_data
);

  localparam int SliceW = WIDTH / NUM_SLICES;

  if (SliceW * NUM_SLICES != WIDTH) begin : g_bad_slices
    $error("WIDTH must be a multiple of NUM_SLICES");
  end

  logic [    WIDTH-1:0]                             mem         [NUM_WORDS];

  // WRITE
  // Each slice of a word has its own select from every port, so that no select net drives
  // a whole word. Ports never share a word in one cycle, so the selected data are ORed.
  logic [NUM_WORDS-1:0][NUM_SLICES-1:0]             word_enable;
  logic [NUM_WORDS-1:0][NUM_SLICES-1:0][SliceW-1:0] word_data;

  always_comb begin
    for (int w = 0; w < NUM_WORDS; w++) begin
      word_enable[w] = '0;
      word_data[w]   = '0;
      for (int port = 0; port < NUM_WRITE; port++) begin
        word_enable[w] |= wr_sel[port][w];
        for (int s = 0; s < NUM_SLICES; s++) begin
          word_data[w][s] |= {SliceW{wr_sel[port][w][s]}} & wr_data[port][s*SliceW+:SliceW];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < NUM_WORDS; w++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (word_enable[w][s]) mem[w][s*SliceW+:SliceW] <= word_data[w][s];
      end
    end
  end

  // READ
  // Addresses past the last word read zero, so that the netlist and simulation agree.
  always_comb begin
    for (int port = 0; port < NUM_READ; port++) begin
      rd_data[port] = ({1'b0, rd_addr[port]} < (AddrW + 1)'(NUM_WORDS)) ? mem[rd_addr[port]] : '0;
    end
  end

endmodule
