// Payload RAM of one partition with parity.
module rn_payload
  import rn_pkg::*;
#(
    parameter int NUM_ENTRIES = 24
) (
    input logic clk,
    input logic rst_n,

    input pld_write_t [DISPATCH_WIDTH-1:0] dsp_pld_write,

    input  ent_idx_t port_pld_rd_idx,
    output payload_t pld_port_rd_data,
    output logic     pld_port_rd_perr
);

  localparam int PLD_WORD_W = PAYLOAD_W + 1;  // parity on top

  // The layout flow maps larger arrays to RAM macros, which have one port. The
  // payload needs six write ports, so it must stay in flops.
  localparam int FLOP_RAM_MAX_BITS = 4096;

  if (NUM_ENTRIES * PLD_WORD_W >= FLOP_RAM_MAX_BITS) begin : g_too_large
    $error("rn_payload: %0d words of %0d bits reach the macro threshold", NUM_ENTRIES, PLD_WORD_W);
  end

  typedef struct packed {
    logic     parity;
    payload_t data;
  } pld_word_t;

  // WRITE PORTS
  logic      [DISPATCH_WIDTH-1:0]                 ram_wr_en;
  ent_idx_t  [DISPATCH_WIDTH-1:0]                 ram_wr_addr;
  pld_word_t [DISPATCH_WIDTH-1:0]                 ram_wr_word;
  logic      [DISPATCH_WIDTH-1:0][PLD_WORD_W-1:0] ram_wr_data;

  always_comb begin
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      ram_wr_en[k]          = dsp_pld_write[k].valid;
      ram_wr_addr[k]        = dsp_pld_write[k].idx;
      ram_wr_word[k].parity = payload_parity(dsp_pld_write[k].data);
      ram_wr_word[k].data   = dsp_pld_write[k].data;
      ram_wr_data[k]        = ram_wr_word[k];
    end
  end

  // STORAGE
  logic      [PLD_WORD_W-1:0] ram_rd_data;
  pld_word_t                  rd_word_rr;

  rn_ram_flop #(
      .DEPTH (NUM_ENTRIES),
      .WIDTH (PLD_WORD_W),
      .NUM_WR(DISPATCH_WIDTH),
      .ADDR_W(ENT_IDX_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_addr(port_pld_rd_idx),
      .rd_data(ram_rd_data)
  );

  // READ AND CHECK
  assign rd_word_rr       = ram_rd_data;
  assign pld_port_rd_data = rd_word_rr.data;
  assign pld_port_rd_perr = payload_parity(rd_word_rr.data) ^ rd_word_rr.parity;

endmodule
