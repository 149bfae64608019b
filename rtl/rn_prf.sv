// Physical register file with SECDED, scrub engine and initialization.
module rn_prf
  import rn_pkg::*;
#(
    parameter bit FP_FILE   = 1'b0,       // class of the registers held here
    parameter int NUM_REGS  = NUM_PREGS,
    parameter int NUM_READ  = NUM_RD,
    parameter int NUM_WRITE = NUM_WR
) (
    input logic clk,
    input logic rst_n,

    input thread_vec_t rob_all_flush,

    input  rd_req_t   [NUM_READ-1:0] port_prf_rd_req,
    output xdata_t    [NUM_READ-1:0] prf_byp_rd_data,
    output ecc_flag_t [NUM_READ-1:0] prf_port_ecc,
    output ecc_t      [NUM_READ-1:0] prf_port_syndrome,
    output xdata_t    [NUM_READ-1:0] prf_port_fixed_data,

    input wb_t [NUM_WRITE-1:0] port_prf_wr,

    input  scrub_req_t         rpl_prf_scrub_req,
    output logic               prf_rpl_scrub_ready,
    output scrub_done_t        prf_all_scrub_done,
    output scrub_notice_pair_t prf_all_scrub_notice,

    input  logic prf_prf_init_done,  // the other file is cleared
    output logic prf_dsp_init_done
);

  localparam int NUM_ARRAY_WR = NUM_WRITE + 1;  // scrub port last
  localparam int NUM_ARRAY_RD = NUM_READ + 1;  // scrub port last
  localparam int SCRUB_PORT_WR = NUM_WRITE;
  localparam int SCRUB_PORT_RD = NUM_READ;
  localparam int ADDR_W = $clog2(NUM_REGS);
  localparam int INIT_BASE_W = $clog2(NUM_REGS + NUM_WRITE) + 1;
  localparam int WR_SLICES = 3;
  localparam int WR_GROUP = 16;
  localparam int MEMBER_W = $clog2(WR_GROUP);
  localparam int WR_GROUPS = (NUM_REGS + WR_GROUP - 1) / WR_GROUP;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [ADDR_W-1:0] addr_t;

  if (NUM_REGS > (1 << PREG_IDX_W) || ADDR_W <= MEMBER_W) begin : g_size_check
    $error("rn_prf: NUM_REGS must fit the register index and exceed one write group");
  end

  // Word of a tag in this file
  function automatic addr_t word_of(preg_t tag);
    return addr_t'(tag_idx(tag));
  endfunction

  // A tag of the other class never names a word here, and integer register 0
  // is the hardwired zero.
  function automatic logic reads_zero(preg_t tag);
    return (tag_is_fp(tag) != FP_FILE) || (!FP_FILE && (tag == '0));
  endfunction

  logic [NUM_ARRAY_WR-1:0] array_wr_live;  // late valid of each write
  addr_t [NUM_ARRAY_WR-1:0] array_wr_addr;
  word_t [NUM_ARRAY_WR-1:0] array_wr_data;
  logic [NUM_ARRAY_WR-1:0][NUM_REGS-1:0][WR_SLICES-1:0] array_wr_sel;
  addr_t [NUM_ARRAY_RD-1:0] array_rd_addr;
  word_t [NUM_ARRAY_RD-1:0] array_rd_data;

  // INITIALIZATION
  logic init_done_q;
  logic [INIT_BASE_W-1:0] init_base_q;  // first word cleared this cycle
  logic init_last;

  assign init_last = (init_base_q + INIT_BASE_W'(NUM_WRITE)) >= INIT_BASE_W'(NUM_REGS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      init_base_q <= '0;
    end else if (!init_done_q) begin
      init_base_q <= init_base_q + INIT_BASE_W'(NUM_WRITE);
      if (init_last) init_done_q <= 1'b1;
    end
  end

  assign prf_dsp_init_done = init_done_q && prf_prf_init_done;

  // WRITE PORTS
  xdata_t [NUM_WRITE-1:0] enc_data;
  ecc_t   [NUM_WRITE-1:0] enc_check;

  for (genvar w = 0; w < NUM_WRITE; w++) begin : g_wr
    logic [INIT_BASE_W-1:0] init_addr;

    assign init_addr   = init_base_q + INIT_BASE_W'(w);
    assign enc_data[w] = init_done_q ? port_prf_wr[w].data : '0;

    rn_secded_enc u_enc (
        .data (enc_data[w]),
        .check(enc_check[w])
    );

    always_comb begin
      if (init_done_q) begin
        array_wr_live[w] = port_prf_wr[w].valid && !reads_zero(port_prf_wr[w].tag);
        array_wr_addr[w] = word_of(port_prf_wr[w].tag);
      end else begin
        array_wr_live[w] = init_addr < INIT_BASE_W'(NUM_REGS);
        array_wr_addr[w] = init_addr[ADDR_W-1:0];
      end
      array_wr_data[w] = {enc_check[w], enc_data[w]};
    end
  end

  // READ PORTS
  word_t         [NUM_READ-1:0] rd_word_ex;
  logic          [NUM_READ-1:0] rd_valid_ex;
  ecc_t          [NUM_READ-1:0] rd_check_fixed_unused;
  scrub_notice_t                forward_notice;  // scrub write of this cycle, from flops
  word_t                        forward_word;

  for (genvar r = 0; r < NUM_READ; r++) begin : g_rd
    logic rd_zero;
    logic err_single;
    logic err_double;
    logic rd_forward;

    assign array_rd_addr[r] = word_of(port_prf_rd_req[r].tag);
    assign rd_zero = reads_zero(port_prf_rd_req[r].tag);
    assign rd_forward = forward_notice.valid && (port_prf_rd_req[r].tag == forward_notice.tag);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) rd_valid_ex[r] <= 1'b0;
      else rd_valid_ex[r] <= port_prf_rd_req[r].valid;
    end

    // Integer register 0 is forced to zero so that flipped bits in its word stay invisible, and
    // so is a register of the other file. A read of the register that the scrub writes in this
    // cycle takes the scrub's word.
    always_ff @(posedge clk) begin
      if (port_prf_rd_req[r].valid) begin
        rd_word_ex[r] <= rd_zero ? '0 : (rd_forward ? forward_word : array_rd_data[r]);
      end
    end

    rn_secded_dec u_dec (
        .data       (rd_word_ex[r][XLEN-1:0]),
        .check      (rd_word_ex[r][WORD_W-1:XLEN]),
        .syndrome   (prf_port_syndrome[r]),
        .err_single (err_single),
        .err_double (err_double),
        .data_fixed (prf_port_fixed_data[r]),
        .check_fixed(rd_check_fixed_unused[r])
    );

    assign prf_byp_rd_data[r]         = rd_word_ex[r][XLEN-1:0];
    assign prf_port_ecc[r].single_bit = rd_valid_ex[r] & err_single;
    assign prf_port_ecc[r].double_bit = rd_valid_ex[r] & err_double;
  end

  // SCRUB ENGINE
  // Three cycles: read, check and write. The check result is registered so that the write
  // enable of the scrub port comes from flops and the write-port compare alone. A normal
  // write to the register in any of the three cycles drops the scrub, because the register
  // may have been freed and given to a new producer meanwhile.
  function automatic logic normal_write_hit(wb_t [NUM_WRITE-1:0] writes, preg_t tag);
    logic hit;
    hit = 1'b0;
    for (int w = 0; w < NUM_WRITE; w++) hit |= writes[w].valid && (writes[w].tag == tag);
    return hit;
  endfunction

  // SCRUB READ
  // The port pauses in the cycle of a flush of both threads, while the request waits in the
  // queue. A flush of one thread leaves it open.
  logic scrub_accept_rd;
  logic scrub_hit_rd;
  logic scrub_forward_rd;

  assign prf_rpl_scrub_ready = prf_dsp_init_done && !all_flushed(rob_all_flush);
  assign scrub_accept_rd = rpl_prf_scrub_req.valid && prf_rpl_scrub_ready;
  assign array_rd_addr[SCRUB_PORT_RD] = word_of(rpl_prf_scrub_req.tag);
  assign scrub_hit_rd = normal_write_hit(port_prf_wr, rpl_prf_scrub_req.tag);
  assign scrub_forward_rd = forward_notice.valid && (rpl_prf_scrub_req.tag == forward_notice.tag);

  // SCRUB CHECK
  logic   scrub_valid_ck;
  preg_t  scrub_tag_ck;
  logic   scrub_hit_ck;  // a normal write met the scrub before this cycle
  word_t  scrub_word_ck;
  ecc_t   scrub_syndrome_ck;
  logic   scrub_single_ck;
  logic   scrub_double_ck;
  xdata_t scrub_data_fixed_ck;
  ecc_t   scrub_check_fixed_ck;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scrub_valid_ck <= 1'b0;
    else scrub_valid_ck <= scrub_accept_rd;
  end

  // Register 0 reads as zero here too, like at the read ports.
  always_ff @(posedge clk) begin
    if (scrub_accept_rd) begin
      scrub_tag_ck <= rpl_prf_scrub_req.tag;
      scrub_hit_ck <= scrub_hit_rd;
      if (reads_zero(rpl_prf_scrub_req.tag)) scrub_word_ck <= '0;
      else scrub_word_ck <= scrub_forward_rd ? forward_word : array_rd_data[SCRUB_PORT_RD];
    end
  end

  rn_secded_dec u_scrub_dec (
      .data       (scrub_word_ck[XLEN-1:0]),
      .check      (scrub_word_ck[WORD_W-1:XLEN]),
      .syndrome   (scrub_syndrome_ck),
      .err_single (scrub_single_ck),
      .err_double (scrub_double_ck),
      .data_fixed (scrub_data_fixed_ck),
      .check_fixed(scrub_check_fixed_ck)
  );

  // SCRUB WRITE
  logic  scrub_valid_wr;
  preg_t scrub_tag_wr;
  logic  scrub_hit_wr;
  ecc_t  scrub_syndrome_wr;
  logic  scrub_single_wr;
  logic  scrub_double_wr;
  word_t scrub_word_wr;
  logic  scrub_dropped;
  logic  scrub_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scrub_valid_wr <= 1'b0;
    else scrub_valid_wr <= scrub_valid_ck;
  end

  always_ff @(posedge clk) begin
    if (scrub_valid_ck) begin
      scrub_tag_wr      <= scrub_tag_ck;
      scrub_hit_wr      <= scrub_hit_ck || normal_write_hit(port_prf_wr, scrub_tag_ck);
      scrub_syndrome_wr <= scrub_syndrome_ck;
      scrub_single_wr   <= scrub_single_ck;
      scrub_double_wr   <= scrub_double_ck;
      scrub_word_wr     <= {scrub_check_fixed_ck, scrub_data_fixed_ck};
    end
  end

  assign scrub_dropped = scrub_hit_wr || normal_write_hit(port_prf_wr, scrub_tag_wr);
  assign scrub_write = scrub_valid_wr && !scrub_dropped && scrub_single_wr;

  assign array_wr_live[SCRUB_PORT_WR] = scrub_write;
  assign array_wr_addr[SCRUB_PORT_WR] = word_of(scrub_tag_wr);
  assign array_wr_data[SCRUB_PORT_WR] = scrub_word_wr;

  // SCRUB NOTICE AND FORWARD
  // The notice and the read forward leave out a normal write in the write cycle itself, so
  // that both come from flops. Such a write means that the register went to a new producer,
  // whose readers take the bypass, and that no live entry holds a fix bit on the old word.
  scrub_notice_t notice_last_q;

  assign forward_notice.valid = scrub_valid_wr && scrub_single_wr && !scrub_hit_wr;
  assign forward_notice.tag   = scrub_tag_wr;
  assign forward_word         = scrub_word_wr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) notice_last_q <= '0;
    else notice_last_q <= forward_notice;
  end

  assign prf_all_scrub_notice[0] = forward_notice;
  assign prf_all_scrub_notice[1] = notice_last_q;

  // SCRUB END
  always_comb begin
    prf_all_scrub_done.valid    = scrub_valid_wr;
    prf_all_scrub_done.tag      = scrub_tag_wr;
    prf_all_scrub_done.syndrome = scrub_syndrome_wr;
    if (scrub_dropped) prf_all_scrub_done.result = SCRUB_DROPPED;
    else if (scrub_single_wr) prf_all_scrub_done.result = SCRUB_CORRECTED;
    else if (scrub_double_wr) prf_all_scrub_done.result = SCRUB_DOUBLE;
    else prf_all_scrub_done.result = SCRUB_CLEAN;
  end

  // WORD SELECT
  // The valid of a write arrives late and drives every word of the array. It is ANDed with
  // the group decode of the early tag first, once per group and slice, and the copies are
  // kept so that each valid drives a few dozen gates and each copy sixteen words.
  for (genvar p = 0; p < NUM_ARRAY_WR; p++) begin : g_sel
    logic [WR_GROUPS-1:0] group_hit;
    logic [WR_GROUP-1:0] member_hit;
    (* keep *) logic [WR_GROUPS-1:0][WR_SLICES-1:0] group_sel;

    always_comb begin
      for (int g = 0; g < WR_GROUPS; g++) begin
        group_hit[g] = array_wr_addr[p][ADDR_W-1:MEMBER_W] == (ADDR_W - MEMBER_W)'(g);
      end
      for (int m = 0; m < WR_GROUP; m++) begin
        member_hit[m] = array_wr_addr[p][MEMBER_W-1:0] == MEMBER_W'(m);
      end
      for (int g = 0; g < WR_GROUPS; g++) begin
        for (int s = 0; s < WR_SLICES; s++) group_sel[g][s] = array_wr_live[p] && group_hit[g];
      end
      for (int r = 0; r < NUM_REGS; r++) begin
        for (int s = 0; s < WR_SLICES; s++) begin
          array_wr_sel[p][r][s] = group_sel[r/WR_GROUP][s] && member_hit[r%WR_GROUP];
        end
      end
    end
  end

  // STORAGE
  rn_prf_array #(
      .NUM_WORDS (NUM_REGS),
      .WIDTH     (WORD_W),
      .NUM_WRITE (NUM_ARRAY_WR),
      .NUM_READ  (NUM_ARRAY_RD),
      .NUM_SLICES(WR_SLICES)
  ) u_array (
      .clk    (clk),
      .wr_sel (array_wr_sel),
      .wr_data(array_wr_data),
      .rd_addr(array_rd_addr),
      .rd_data(array_rd_data)
  );

endmodule
