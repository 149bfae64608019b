// Unit testbench of the SECDED codec and the register file.
module rn_prf_tb;
  import rn_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int SINGLE_DATA_WORDS = 24;
  localparam int DOUBLE_EXHAUSTIVE_WORDS = 2;
  localparam int DOUBLE_RANDOM_FLIPS = 4000;
  localparam int TRAFFIC_CYCLES = 600;

  typedef logic [WORD_W-1:0] word_t;

  logic                     clk;
  logic                     rst_n;
  int                       cycle;
  int                       errors;
  string                    first_failure;

  // DUT SIGNALS
  logic                     rob_all_flush;
  rd_req_t     [NUM_RD-1:0] rd_req;
  xdata_t      [NUM_RD-1:0] rd_data;
  ecc_flag_t   [NUM_RD-1:0] rd_ecc;
  ecc_t        [NUM_RD-1:0] rd_syndrome;
  xdata_t      [NUM_RD-1:0] rd_fixed;
  wb_t         [NUM_WR-1:0] wr;
  scrub_req_t               scrub_req;
  logic                     scrub_ready;
  scrub_done_t              scrub_done;
  logic                     init_done;

  rn_prf u_prf (
      .clk                (clk),
      .rst_n              (rst_n),
      .rob_all_flush      (rob_all_flush),
      .port_prf_rd_req    (rd_req),
      .prf_byp_rd_data    (rd_data),
      .prf_port_ecc       (rd_ecc),
      .prf_port_syndrome  (rd_syndrome),
      .prf_port_fixed_data(rd_fixed),
      .port_prf_wr        (wr),
      .rpl_prf_scrub_req  (scrub_req),
      .prf_rpl_scrub_ready(scrub_ready),
      .prf_all_scrub_done (scrub_done),
      .prf_dsp_init_done  (init_done)
  );

  // Standalone codec
  xdata_t codec_data;
  ecc_t   codec_check;
  ecc_t   codec_enc_check;
  ecc_t   codec_syndrome;
  logic   codec_single;
  logic   codec_double;
  xdata_t codec_data_fixed;
  ecc_t   codec_check_fixed;

  rn_secded_enc u_codec_enc (
      .data (codec_data),
      .check(codec_enc_check)
  );

  rn_secded_dec u_codec_dec (
      .data       (codec_data),
      .check      (codec_check),
      .syndrome   (codec_syndrome),
      .err_single (codec_single),
      .err_double (codec_double),
      .data_fixed (codec_data_fixed),
      .check_fixed(codec_check_fixed)
  );

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("RN_TEST FAIL prf watchdog expired after %0d cycles", cycle);
      $error("watchdog");
      $finish;
    end
  end

  function automatic void fail(string what);
    errors++;
    if (errors == 1) first_failure = what;
    if (errors <= 20) $display("[%0d] mismatch: %s", cycle, what);
  endfunction

  // REFERENCE CODE
  // Hsiao columns built here from their definition: data bits 0 to 55 take the
  // three-row sets in lexicographic order, 56 to 63 five cyclically adjacent
  // rows, and check bit i its own row.
  ecc_t model_column[WORD_W];

  function automatic void build_model();
    int bit_idx = 0;
    for (int a = 0; a < ECC_W; a++) begin
      for (int b = a + 1; b < ECC_W; b++) begin
        for (int c = b + 1; c < ECC_W; c++) begin
          model_column[bit_idx] = ecc_t'((1 << a) | (1 << b) | (1 << c));
          bit_idx++;
        end
      end
    end
    for (int start = 0; start < ECC_W; start++) begin
      ecc_t column = '0;
      for (int step = 0; step < 5; step++) column[(start+step)%ECC_W] = 1'b1;
      model_column[bit_idx] = column;
      bit_idx++;
    end
    for (int row = 0; row < ECC_W; row++) model_column[XLEN+row] = ecc_t'(1 << row);
  endfunction

  function automatic ecc_t model_check(xdata_t data);
    ecc_t check = '0;
    for (int bit_idx = 0; bit_idx < XLEN; bit_idx++) begin
      if (data[bit_idx]) check ^= model_column[bit_idx];
    end
    return check;
  endfunction

  function automatic word_t model_word(xdata_t data);
    return {model_check(data), data};
  endfunction

  function automatic ecc_t model_syndrome(word_t word);
    return model_check(word[XLEN-1:0]) ^ word[WORD_W-1:XLEN];
  endfunction

  // Single when the syndrome equals exactly one column
  function automatic int model_position(ecc_t syndrome);
    for (int bit_idx = 0; bit_idx < WORD_W; bit_idx++) begin
      if (model_column[bit_idx] == syndrome) return bit_idx;
    end
    return -1;
  endfunction

  // Properties of the code itself
  task automatic check_code_shape();
    int total = 0;
    int row_weight[ECC_W];
    for (int row = 0; row < ECC_W; row++) row_weight[row] = 0;
    for (int bit_idx = 0; bit_idx < WORD_W; bit_idx++) begin
      if ($countones(model_column[bit_idx]) % 2 != 1) fail($sformatf("column %0d even", bit_idx));
      for (int other = 0; other < bit_idx; other++) begin
        if (model_column[other] == model_column[bit_idx]) begin
          fail($sformatf("columns %0d and %0d equal", other, bit_idx));
        end
      end
      if (bit_idx < XLEN) begin
        total += $countones(model_column[bit_idx]);
        for (int row = 0; row < ECC_W; row++) row_weight[row] += model_column[bit_idx][row];
      end
    end
    if (total != 56 * 3 + 8 * 5) fail($sformatf("data column weight %0d, not minimal", total));
    for (int row = 0; row < ECC_W; row++) begin
      if (row_weight[row] != 26) fail($sformatf("row %0d weight %0d", row, row_weight[row]));
    end
  endtask

  // CODEC
  task automatic codec_apply(word_t word);
    codec_data  = word[XLEN-1:0];
    codec_check = word[WORD_W-1:XLEN];
    #1;
  endtask

  task automatic codec_expect(word_t word, word_t good, string what);
    ecc_t syndrome = model_syndrome(word);
    int   position = model_position(syndrome);
    logic single = (position >= 0);
    logic double = (syndrome != '0) && !single;
    codec_apply(word);
    if (codec_syndrome !== syndrome) begin
      fail($sformatf("%s: syndrome %h, expected %h", what, codec_syndrome, syndrome));
    end
    if (codec_single !== single || codec_double !== double) begin
      fail($sformatf(
           "%s: flags %b%b, expected %b%b", what, codec_single, codec_double, single, double));
    end
    if (syndrome == '0 || single) begin
      if ({codec_check_fixed, codec_data_fixed} !== good) begin
        fail($sformatf(
             "%s: corrected %h, expected %h", what, {codec_check_fixed, codec_data_fixed}, good));
      end
    end
  endtask

  function automatic xdata_t random_data();
    return {$urandom(), $urandom()};
  endfunction

  task automatic test_codec();
    xdata_t data;
    word_t  good;
    int     flip_a;
    int     flip_b;

    // Encoder against the model, and clean words
    for (int n = 0; n < 300; n++) begin
      case (n)
        0: data = '0;
        1: data = '1;
        default: data = (n < 2 + XLEN) ? xdata_t'(1) << (n - 2) : random_data();
      endcase
      codec_apply({8'h00, data});
      if (codec_enc_check !== model_check(data)) begin
        fail($sformatf("encode %h: %h, expected %h", data, codec_enc_check, model_check(data)));
      end
      codec_expect(model_word(data), model_word(data), "clean");
    end

    // Every single-bit flip
    for (int n = 0; n < SINGLE_DATA_WORDS; n++) begin
      data = (n == 0) ? '0 : (n == 1) ? '1 : random_data();
      good = model_word(data);
      for (int position = 0; position < WORD_W; position++) begin
        word_t word = good;
        word[position] = ~word[position];
        codec_expect(word, good, $sformatf("single flip %0d", position));
        if (!codec_single || codec_syndrome !== model_column[position]) begin
          fail($sformatf("single flip %0d not seen as that column", position));
        end
      end
    end

    // Every double-bit flip on a few words, then a random sample
    for (int n = 0; n < DOUBLE_EXHAUSTIVE_WORDS; n++) begin
      good = model_word(random_data());
      for (int a = 0; a < WORD_W; a++) begin
        for (int b = a + 1; b < WORD_W; b++) begin
          word_t word = good;
          word[a] = ~word[a];
          word[b] = ~word[b];
          codec_expect(word, good, $sformatf("double flip %0d %0d", a, b));
          if (!codec_double) fail($sformatf("double flip %0d %0d missed", a, b));
        end
      end
    end
    for (int n = 0; n < DOUBLE_RANDOM_FLIPS; n++) begin
      word_t word;
      good   = model_word(random_data());
      flip_a = $urandom_range(WORD_W - 1);
      do flip_b = $urandom_range(WORD_W - 1); while (flip_b == flip_a);
      word = good;
      word[flip_a] = ~word[flip_a];
      word[flip_b] = ~word[flip_b];
      codec_expect(word, good, $sformatf("random double flip %0d %0d", flip_a, flip_b));
      if (!codec_double) fail($sformatf("random double flip %0d %0d missed", flip_a, flip_b));
    end
  endtask

  // REGISTER FILE MODEL
  xdata_t model_mem[NUM_PREGS];

  task automatic idle_inputs();
    rob_all_flush = 1'b0;
    rd_req        = '0;
    wr            = '0;
    scrub_req     = '0;
  endtask

  function automatic word_t array_word(int tag);
    return u_prf.u_array.mem[tag];
  endfunction

  task automatic flip_bit(int tag, int position);
    u_prf.u_array.mem[tag][position] = ~u_prf.u_array.mem[tag][position];
  endtask

  task automatic restore(int tag);
    u_prf.u_array.mem[tag] = model_word(model_mem[tag]);
  endtask

  task automatic expect_word(int tag, word_t expected, string what);
    if (array_word(tag) !== expected) begin
      fail($sformatf("%s: register %0d holds %h, expected %h", what, tag, array_word(tag), expected
           ));
    end
  endtask

  // Reset, then count the cycles until initialization ends
  task automatic reset_and_init(int hold_cycles);
    int waited = 0;
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    repeat (hold_cycles) @(negedge clk);
    if (init_done !== 1'b0 || scrub_ready !== 1'b0 || scrub_done.valid !== 1'b0) begin
      fail("outputs not quiet in reset");
    end
    rst_n = 1'b1;
    while (init_done !== 1'b1) begin
      if (scrub_ready !== 1'b0) fail("scrub ready during init");
      @(negedge clk);
      waited++;
      if (waited > 4 * PRF_INIT_CYCLES) break;
    end
    if (waited != PRF_INIT_CYCLES) begin
      fail($sformatf("init took %0d cycles, expected %0d", waited, PRF_INIT_CYCLES));
    end
    for (int tag = 0; tag < NUM_PREGS; tag++) begin
      model_mem[tag] = '0;
      expect_word(tag, '0, "after init");
    end
  endtask

  // READ AND WRITE TRAFFIC
  // Each cycle drives random writes on distinct registers and random reads,
  // then checks the reads one cycle later against the values before the writes.
  task automatic test_traffic();
    xdata_t expected[NUM_RD];
    logic expected_valid[NUM_RD];
    for (int n = 0; n < TRAFFIC_CYCLES; n++) begin
      int used[$];
      @(negedge clk);
      for (int r = 0; r < NUM_RD; r++) begin
        if (expected_valid[r]) begin
          if (rd_data[r] !== expected[r]) begin
            fail($sformatf("port %0d read %h, expected %h", r, rd_data[r], expected[r]));
          end
          if (rd_ecc[r] !== 2'b00 || rd_syndrome[r] !== '0) fail($sformatf("port %0d flags", r));
          if (rd_fixed[r] !== expected[r]) begin
            fail($sformatf("port %0d corrected %h, expected %h", r, rd_fixed[r], expected[r]));
          end
        end
      end
      for (int r = 0; r < NUM_RD; r++) begin
        rd_req[r].valid = ($urandom_range(3) != 0);
        rd_req[r].tag = preg_t'(($urandom_range(7) == 0) ? 0 : $urandom_range(NUM_PREGS - 1));
        expected_valid[r] = rd_req[r].valid;
        expected[r] = model_mem[rd_req[r].tag];
      end
      for (int w = 0; w < NUM_WR; w++) begin
        int tag;
        wr[w] = '0;
        if ($urandom_range(1) == 0) continue;
        do tag = $urandom_range(1, NUM_PREGS - 1); while (tag inside {used});
        used.push_back(tag);
        wr[w].valid = 1'b1;
        wr[w].tag   = preg_t'(tag);
        wr[w].data  = random_data();
      end
      @(posedge clk);
      #1;
      for (int w = 0; w < NUM_WR; w++) begin
        if (wr[w].valid) begin
          model_mem[wr[w].tag] = wr[w].data;
          expect_word(wr[w].tag, model_word(wr[w].data), "write");
        end
      end
    end
    @(negedge clk);
    idle_inputs();
  endtask

  // One read on a given port, checked one cycle later. The corrected data is
  // checked only where the word holds at most one flip.
  task automatic read_check(int port, int tag, word_t word, xdata_t fixed, string what);
    ecc_t syndrome = model_syndrome(word);
    int   position = model_position(syndrome);
    @(negedge clk);
    rd_req[port].valid = 1'b1;
    rd_req[port].tag   = preg_t'(tag);
    @(negedge clk);
    rd_req[port] = '0;
    if (rd_data[port] !== word[XLEN-1:0]) fail($sformatf("%s: data %h", what, rd_data[port]));
    if (rd_syndrome[port] !== syndrome) fail($sformatf("%s: syndrome %h", what, rd_syndrome[port]));
    if (rd_ecc[port].single_bit !== (position >= 0) ||
        rd_ecc[port].double_bit !== (syndrome != '0 && position < 0)) begin
      fail($sformatf("%s: flags %b", what, rd_ecc[port]));
    end
    if ((syndrome == '0 || position >= 0) && rd_fixed[port] !== fixed) begin
      fail($sformatf("%s: corrected %h, expected %h", what, rd_fixed[port], fixed));
    end
  endtask

  task automatic test_read_errors();
    for (int n = 0; n < 60; n++) begin
      int tag = $urandom_range(1, NUM_PREGS - 1);
      int port = $urandom_range(NUM_RD - 1);
      int a = $urandom_range(WORD_W - 1);
      int b;
      word_t word = model_word(model_mem[tag]);
      do b = $urandom_range(WORD_W - 1); while (b == a);
      flip_bit(tag, a);
      word[a] = ~word[a];
      read_check(port, tag, word, model_mem[tag], $sformatf("single read r%0d bit %0d", tag, a));
      flip_bit(tag, b);
      word[b] = ~word[b];
      read_check(port, tag, word, model_mem[tag], $sformatf(
                 "double read r%0d bits %0d %0d", tag, a, b));
      restore(tag);
    end

    // Flags stay low when the port did not read
    flip_bit(5, 3);
    @(negedge clk);
    rd_req[0] = '{valid: 1'b0, tag: preg_t'(5)};
    @(negedge clk);
    if (rd_ecc[0] !== 2'b00) fail("flags without a read");
    restore(5);

    // Register 0 reads zero whatever its word holds
    flip_bit(0, 7);
    flip_bit(0, 70);
    read_check(1, 0, '0, '0, "register 0");
    u_prf.u_array.mem[0] = '0;
  endtask

  // Every read port corrects its own word in the same cycle
  task automatic test_fixed_all_ports();
    for (int n = 0; n < 20; n++) begin
      int     tags     [NUM_RD];
      int     positions[NUM_RD];
      xdata_t expected [NUM_RD];
      @(negedge clk);
      for (int r = 0; r < NUM_RD; r++) begin
        tags[r] = 1 + r * ((NUM_PREGS - 1) / NUM_RD) + n % ((NUM_PREGS - 1) / NUM_RD);
        positions[r] = $urandom_range(WORD_W - 1);
        expected[r] = model_mem[tags[r]];
        flip_bit(tags[r], positions[r]);
        rd_req[r] = '{valid: 1'b1, tag: preg_t'(tags[r])};
      end
      @(negedge clk);
      rd_req = '0;
      for (int r = 0; r < NUM_RD; r++) begin
        xdata_t flipped = expected[r];
        if (positions[r] < XLEN) flipped[positions[r]] = !flipped[positions[r]];
        if (rd_ecc[r] !== 2'b10) fail($sformatf("all ports %0d: flags %b", r, rd_ecc[r]));
        if (rd_data[r] !== flipped) fail($sformatf("all ports %0d: data %h", r, rd_data[r]));
        if (rd_fixed[r] !== expected[r]) begin
          fail($sformatf(
               "all ports %0d bit %0d: corrected %h, expected %h",
               r,
               positions[r],
               rd_fixed[r],
               expected[r]
               ));
        end
        restore(tags[r]);
      end
    end
  endtask

  // SCRUB
  // Presents a scrub and returns once it has been taken
  task automatic scrub_start(int tag);
    @(negedge clk);
    scrub_req = '{valid: 1'b1, tag: preg_t'(tag)};
    while (scrub_ready !== 1'b1) @(negedge clk);
  endtask

  // Checks the end of a scrub, sampled in the cycle after it was taken
  task automatic scrub_expect(int tag, scrub_result_e result, ecc_t syndrome, string what);
    if (scrub_done.valid !== 1'b1) begin
      fail($sformatf("%s: no scrub end", what));
      return;
    end
    if (scrub_done.tag !== preg_t'(tag) || scrub_done.result !== result) begin
      fail($sformatf(
           "%s: end tag %0d result %s, expected %0d %s",
           what,
           scrub_done.tag,
           scrub_done.result.name(),
           tag,
           result.name()
           ));
    end
    if (result != SCRUB_DROPPED && scrub_done.syndrome !== syndrome) begin
      fail($sformatf("%s: end syndrome %h, expected %h", what, scrub_done.syndrome, syndrome));
    end
  endtask

  task automatic expect_no_scrub_end(string what);
    if (scrub_done.valid !== 1'b0) fail($sformatf("%s: unexpected scrub end", what));
  endtask

  task automatic test_scrub();
    int    tag;
    int    position;
    int    other;
    word_t good;
    word_t bad;
    xdata_t fresh;

    // Corrected, on data and check bits
    for (int n = 0; n < 40; n++) begin
      tag      = $urandom_range(1, NUM_PREGS - 1);
      position = (n < 8) ? XLEN + n : $urandom_range(WORD_W - 1);
      good     = model_word(model_mem[tag]);
      flip_bit(tag, position);
      scrub_start(tag);
      expect_no_scrub_end("corrected, read cycle");
      @(negedge clk);
      scrub_req = '0;
      scrub_expect(tag, SCRUB_CORRECTED, model_column[position], "corrected");
      @(negedge clk);
      expect_no_scrub_end("corrected, after end");
      expect_word(tag, good, "corrected");
    end

    // Clean: a flip after the read must survive, which shows nothing was written
    tag = 17;
    scrub_start(tag);
    @(negedge clk);
    scrub_req = '0;
    scrub_expect(tag, SCRUB_CLEAN, '0, "clean");
    flip_bit(tag, 9);
    bad = model_word(model_mem[tag]);
    bad[9] = ~bad[9];
    @(negedge clk);
    expect_word(tag, bad, "clean not written");
    restore(tag);

    // Double: left as it is
    tag = 33;
    position = 4;
    other = 66;
    flip_bit(tag, position);
    flip_bit(tag, other);
    bad = array_word(tag);
    scrub_start(tag);
    @(negedge clk);
    scrub_req = '0;
    scrub_expect(tag, SCRUB_DOUBLE, model_column[position] ^ model_column[other], "double");
    @(negedge clk);
    expect_word(tag, bad, "double not written");
    restore(tag);

    // Dropped by a normal write in the read cycle
    tag   = 45;
    fresh = random_data();
    flip_bit(tag, 12);
    scrub_start(tag);
    wr[3] = '{valid: 1'b1, tag: preg_t'(tag), data: fresh};
    @(negedge clk);
    wr[3] = '0;
    scrub_req = '0;
    model_mem[tag] = fresh;
    #1;
    scrub_expect(tag, SCRUB_DROPPED, '0, "dropped in read cycle");
    @(negedge clk);
    expect_word(tag, model_word(fresh), "dropped in read cycle");

    // Dropped by a normal write in the write cycle
    tag   = 46;
    fresh = random_data();
    flip_bit(tag, 40);
    scrub_start(tag);
    @(negedge clk);
    scrub_req = '0;
    wr[NUM_WR-1] = '{valid: 1'b1, tag: preg_t'(tag), data: fresh};
    #1;
    scrub_expect(tag, SCRUB_DROPPED, '0, "dropped in write cycle");
    model_mem[tag] = fresh;
    @(negedge clk);
    wr[NUM_WR-1] = '0;
    expect_word(tag, model_word(fresh), "dropped in write cycle");

    // Flush in the write cycle drops it, and the word keeps its error
    tag = 50;
    flip_bit(tag, 20);
    bad = array_word(tag);
    scrub_start(tag);
    @(negedge clk);
    scrub_req = '0;
    rob_all_flush = 1'b1;
    #1;
    scrub_expect(tag, SCRUB_DROPPED, '0, "flush");
    @(negedge clk);
    rob_all_flush = 1'b0;
    expect_word(tag, bad, "flushed scrub not written");
    restore(tag);

    // No scrub is taken in a flush cycle
    @(negedge clk);
    scrub_req = '{valid: 1'b1, tag: preg_t'(51)};
    rob_all_flush = 1'b1;
    #1;
    if (scrub_ready !== 1'b0) fail("scrub ready in a flush cycle");
    @(negedge clk);
    scrub_req = '0;
    rob_all_flush = 1'b0;
    expect_no_scrub_end("scrub offered in a flush cycle");

    // Register 0 is clean and never written
    scrub_start(0);
    @(negedge clk);
    scrub_req = '0;
    scrub_expect(0, SCRUB_CLEAN, '0, "register 0");

    // Three errors queued back to back end in three consecutive cycles
    begin
      int tags[3] = '{60, 61, 62};
      int positions[3] = '{1, 65, 63};
      for (int k = 0; k < 3; k++) flip_bit(tags[k], positions[k]);
      scrub_start(tags[0]);
      for (int k = 1; k < 3; k++) begin
        @(negedge clk);
        scrub_req = '{valid: 1'b1, tag: preg_t'(tags[k])};
        if (scrub_ready !== 1'b1) fail("scrub not taken back to back");
        scrub_expect(tags[k-1], SCRUB_CORRECTED, model_column[positions[k-1]], "back to back");
      end
      @(negedge clk);
      scrub_req = '0;
      scrub_expect(tags[2], SCRUB_CORRECTED, model_column[positions[2]], "back to back");
      @(negedge clk);
      for (int k = 0; k < 3; k++)
      expect_word(tags[k], model_word(model_mem[tags[k]]), "back to back");
    end
  endtask

  // RESET IN MID-TRAFFIC
  task automatic test_reset_mid_traffic();
    flip_bit(70, 2);
    scrub_start(70);
    for (int w = 0; w < NUM_WR; w++) wr[w] = '{valid: 1'b1, tag: preg_t'(80 + w), data: '1};
    @(posedge clk);
    #1;
    scrub_req = '0;
    if (scrub_done.valid !== 1'b1) fail("scrub not in flight before reset");
    rst_n = 1'b0;
    #1;
    if (scrub_done.valid !== 1'b0 || init_done !== 1'b0) fail("reset did not clear state");
    reset_and_init(2);

    // First access after initialization
    read_check(2, 70, '0, '0, "read after reset");
  endtask

  // MAIN
  initial begin
    int seed;
    cycle  = 0;
    errors = 0;
    rst_n  = 1'b0;
    idle_inputs();
    codec_data  = '0;
    codec_check = '0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    build_model();
    check_code_shape();
    test_codec();

    reset_and_init(3);
    test_traffic();
    test_read_errors();
    test_fixed_all_ports();
    test_scrub();
    test_reset_mid_traffic();
    test_traffic();

    repeat (3) @(negedge clk);
    if (errors == 0) begin
      $display("RN_TEST PASS prf");
    end else begin
      $display("RN_TEST FAIL prf %0d mismatches, first: %s", errors, first_failure);
      $error("prf unit test failed");
    end
    $finish;
  end

endmodule
