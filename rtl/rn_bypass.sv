// Operand select from R1, R2 and the register file.
module rn_bypass
  import rn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input rd_req_t    [NUM_RD-1:0] port_byp_rd_req,
    input tag_valid_t [NUM_WR-1:0] wb_ex,
    input wb_t        [NUM_WR-1:0] wb_r1,
    input wb_t        [NUM_WR-1:0] wb_r2,
    input xdata_t     [NUM_RD-1:0] prf_byp_rd_data,

    output xdata_t [NUM_RD-1:0] byp_port_operand,
    output logic   [NUM_RD-1:0] byp_port_use_rf
);

  // Source choice of one operand, registered at the end of RR
  typedef struct packed {
    logic [NUM_WR-1:0] from_r1;
    logic [NUM_WR-1:0] from_r2;
    logic              from_rf;
  } byp_choice_t;

  byp_choice_t [NUM_RD-1:0] choice_rr;
  byp_choice_t [NUM_RD-1:0] choice_ex;

  for (genvar r = 0; r < NUM_RD; r++) begin : g_operand
    logic [NUM_WR-1:0] hit_ex;
    logic [NUM_WR-1:0] hit_r1;
    logic              live;

    // RR COMPARE
    // A producer in its last execute cycle is newer than one in R1, so it wins.
    assign live = port_byp_rd_req[r].valid && (port_byp_rd_req[r].tag != '0);

    for (genvar w = 0; w < NUM_WR; w++) begin : g_port
      assign hit_ex[w] = wb_ex[w].valid && (wb_ex[w].tag == port_byp_rd_req[r].tag);
      assign hit_r1[w] = wb_r1[w].valid && (wb_r1[w].tag == port_byp_rd_req[r].tag);
    end

    always_comb begin
      choice_rr[r].from_r1 = live ? hit_ex : '0;
      choice_rr[r].from_r2 = (live && !(|hit_ex)) ? hit_r1 : '0;
      choice_rr[r].from_rf = live && !(|hit_ex) && !(|hit_r1);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) choice_ex[r] <= '0;
      else choice_ex[r] <= choice_rr[r];
    end

    // EX MUX
    always_comb begin
      byp_port_operand[r] = choice_ex[r].from_rf ? prf_byp_rd_data[r] : '0;
      for (int w = 0; w < NUM_WR; w++) begin
        if (choice_ex[r].from_r1[w]) byp_port_operand[r] = byp_port_operand[r] | wb_r1[w].data;
        if (choice_ex[r].from_r2[w]) byp_port_operand[r] = byp_port_operand[r] | wb_r2[w].data;
      end
    end

    assign byp_port_use_rf[r] = choice_ex[r].from_rf;
  end

endmodule
