// Flop storage of the register file with many write and read ports.
module rn_prf_array #(
    parameter int NUM_WORDS = 192,
    parameter int WIDTH = 72,
    parameter int NUM_WRITE = 8,
    parameter int NUM_READ = 14,
    localparam int AddrW = $clog2(NUM_WORDS)
) (
    input logic clk,

    input logic [NUM_WRITE-1:0]            wr_en,
    input logic [NUM_WRITE-1:0][AddrW-1:0] wr_addr,
    input logic [NUM_WRITE-1:0][WIDTH-1:0] wr_data,

    input  logic [NUM_READ-1:0][AddrW-1:0] rd_addr,
    output logic [NUM_READ-1:0][WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] mem[NUM_WORDS];

  // WRITE
  // Ports never share an address in one cycle, so their order does not matter.
  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_WRITE; port++) begin
      if (wr_en[port]) mem[wr_addr[port]] <= wr_data[port];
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
