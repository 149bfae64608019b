// Unit testbench of the SECDED codec and both register files.
module rn_prf_file_tb
  import rn_pkg::*;
#(
    parameter bit FP_FILE = 1'b0
) (
    output logic done
);

  // Shape of the file under test
  localparam int NumRegs = FP_FILE ? NUM_FP_PREGS : NUM_PREGS;
  localparam int NumRead = FP_FILE ? NUM_FP_RD : NUM_RD;
  localparam int NumWrite = FP_FILE ? NUM_FP_WR : NUM_WR;
  localparam int InitCycles = FP_FILE ? FP_PRF_INIT_CYCLES : PRF_INIT_CYCLES;

  // Register of this file by index
  function automatic preg_t reg_tag(int index);
    return FP_FILE ? fp_tag(preg_idx_t'(index)) : int_tag(preg_idx_t'(index));
  endfunction

  // The same of the other file
  function automatic preg_t other_tag(int index);
    return FP_FILE ? int_tag(preg_idx_t'(index)) : fp_tag(preg_idx_t'(index));
  endfunction

  // Register numbers of the directed cases, given for a file of 128 and
  // scaled to the FP file's size
  function automatic int at(int index);
    return FP_FILE ? index * NumRegs / 128 : index;
  endfunction

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int SINGLE_DATA_WORDS = 24;
  localparam int DOUBLE_EXHAUSTIVE_WORDS = 2;
  localparam int DOUBLE_RANDOM_FLIPS = 4000;
  localparam int TRAFFIC_CYCLES = 600;

  typedef logic [WORD_W-1:0] word_t;

  logic                           clk;
  logic                           rst_n;
  int                             cycle;
  int                             errors;
  string                          first_failure;

  // DUT SIGNALS
  thread_vec_t                    rob_all_flush;
  rd_req_t        [   NumRead-1:0] rd_req;
  xdata_t         [   NumRead-1:0] rd_data;
  ecc_flag_t      [   NumRead-1:0] rd_ecc;
  ecc_t           [   NumRead-1:0] rd_syndrome;
  xdata_t         [   NumRead-1:0] rd_fixed;
  wb_t            [   NumWrite-1:0] wr;
  scrub_req_t                     scrub_req;
  logic                           scrub_ready;
  scrub_done_t                    scrub_done;
  scrub_notice_pair_t             scrub_notice;
  logic                           init_done;

  // Scrub queue in front of the register file, used by the queue cases
  logic                           queue_mode;
  scrub_req_t                     prf_scrub_req;
  scrub_req_t                     queue_req;
  scrub_req_t                     queue_int_req;
  scrub_req_t                     queue_fp_req;
  err_event_t     [NUM_PARTS-1:0] queue_err;
  ld_slot_grant_t [          1:0] queue_slot_grant;
  logic           [          1:0] queue_load_open;
  epoch_t                         queue_epoch;
  shadow_t                        queue_cancel;
  shadow_t                        queue_confirm;

  assign prf_scrub_req = queue_mode ? queue_req : scrub_req;
  assign queue_req = FP_FILE ? queue_fp_req : queue_int_req;

  rn_replay u_replay (
      .clk                (clk),
      .rst_n              (rst_n),
      .rob_all_flush      (rob_all_flush),
      .prt_rpl_agu_sel    ('0),
      .agu_rpl_slot_req   ('0),
      .agu_rpl_slot_thread('0),
      .agu_rpl_reserve    ('0),
      .prt_rpl_kept_count ('0),
      .prt_rpl_fresh      ('0),
      .rpl_agu_slot_grant (queue_slot_grant),
      .agu_rpl_resolve    ('0),
      .rpl_agu_load_open  (queue_load_open),
      .port_rpl_err       (queue_err),
      .rpl_prf_scrub_req  (queue_int_req),
      .prf_rpl_scrub_ready(FP_FILE ? 1'b1 : scrub_ready),
      .rpl_fprf_scrub_req (queue_fp_req),
      .fprf_rpl_scrub_ready(FP_FILE ? scrub_ready : 1'b1),
      .rpl_prt_epoch      (queue_epoch),
      .rpl_all_cancel     (queue_cancel),
      .rpl_all_confirm    (queue_confirm)
  );

  rn_prf #(
      .FP_FILE  (FP_FILE),
      .NUM_REGS (NumRegs),
      .NUM_READ (NumRead),
      .NUM_WRITE(NumWrite)
  ) u_prf (
      .clk                (clk),
      .rst_n              (rst_n),
      .rob_all_flush      (rob_all_flush),
      .port_prf_rd_req    (rd_req),
      .prf_byp_rd_data    (rd_data),
      .prf_port_ecc       (rd_ecc),
      .prf_port_syndrome  (rd_syndrome),
      .prf_port_fixed_data(rd_fixed),
      .port_prf_wr        (wr),
      .rpl_prf_scrub_req  (prf_scrub_req),
      .prf_rpl_scrub_ready(scrub_ready),
      .prf_all_scrub_done (scrub_done),
      .prf_all_scrub_notice(scrub_notice),
      .prf_prf_init_done  (1'b1),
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
      $display("RN_TEST FAIL prf watchdog of the %s file expired after %0d cycles",
               FP_FILE ? "FP" : "integer", cycle);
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
  xdata_t model_mem[NumRegs];

  task automatic idle_inputs();
    rob_all_flush = '0;
    rd_req        = '0;
    wr            = '0;
    scrub_req     = '0;
    queue_mode    = 1'b0;
    queue_err     = '0;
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
      if (waited > 4 * InitCycles) break;
    end
    if (waited != InitCycles) begin
      fail($sformatf("init took %0d cycles, expected %0d", waited, InitCycles));
    end
    for (int tag = 0; tag < NumRegs; tag++) begin
      model_mem[tag] = '0;
      expect_word(tag, '0, "after init");
    end
  endtask

  // READ AND WRITE TRAFFIC
  // Each cycle drives random writes on distinct registers and random reads,
  // then checks the reads one cycle later against the values before the writes.
  task automatic test_traffic();
    xdata_t expected[NumRead];
    logic expected_valid[NumRead];
    for (int n = 0; n < TRAFFIC_CYCLES; n++) begin
      int used[$];
      @(negedge clk);
      for (int r = 0; r < NumRead; r++) begin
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
      for (int r = 0; r < NumRead; r++) begin
        rd_req[r].valid = ($urandom_range(3) != 0);
        rd_req[r].tag = reg_tag(($urandom_range(7) == 0) ? 0 : $urandom_range(NumRegs - 1));
        expected_valid[r] = rd_req[r].valid;
        expected[r] = model_mem[tag_idx(rd_req[r].tag)];
      end
      for (int w = 0; w < NumWrite; w++) begin
        int tag;
        wr[w] = '0;
        if ($urandom_range(1) == 0) continue;
        do tag = $urandom_range(FP_FILE ? 0 : 1, NumRegs - 1); while (tag inside {used});
        used.push_back(tag);
        wr[w].valid = 1'b1;
        wr[w].tag   = reg_tag(tag);
        wr[w].data  = random_data();
      end
      @(posedge clk);
      #1;
      for (int w = 0; w < NumWrite; w++) begin
        if (wr[w].valid) begin
          model_mem[tag_idx(wr[w].tag)] = wr[w].data;
          expect_word(tag_idx(wr[w].tag), model_word(wr[w].data), "write");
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
    rd_req[port].tag   = reg_tag(tag);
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
      int tag = $urandom_range(1, NumRegs - 1);
      int port = $urandom_range(NumRead - 1);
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
    rd_req[0] = '{valid: 1'b0, tag: reg_tag(5)};
    @(negedge clk);
    if (rd_ecc[0] !== 2'b00) fail("flags without a read");
    restore(5);

    // Integer register 0 reads zero whatever its word holds. FP register 0 is an
    // ordinary register and shows its flips.
    flip_bit(0, 7);
    flip_bit(0, 70);
    if (FP_FILE) begin
      word_t flipped = model_word(model_mem[0]);
      flipped[7]  = ~flipped[7];
      flipped[70] = ~flipped[70];
      read_check(1, 0, flipped, model_mem[0], "FP register 0");
      restore(0);
    end else begin
      read_check(1, 0, '0, '0, "register 0");
      u_prf.u_array.mem[0] = '0;
    end
  endtask

  // Every read port corrects its own word in the same cycle
  task automatic test_fixed_all_ports();
    for (int n = 0; n < 20; n++) begin
      int     tags     [NumRead];
      int     positions[NumRead];
      xdata_t expected [NumRead];
      @(negedge clk);
      for (int r = 0; r < NumRead; r++) begin
        tags[r] = 1 + r * ((NumRegs - 1) / NumRead) + n % ((NumRegs - 1) / NumRead);
        positions[r] = $urandom_range(WORD_W - 1);
        expected[r] = model_mem[tags[r]];
        flip_bit(tags[r], positions[r]);
        rd_req[r] = '{valid: 1'b1, tag: reg_tag(tags[r])};
      end
      @(negedge clk);
      rd_req = '0;
      for (int r = 0; r < NumRead; r++) begin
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
  // A scrub reads in the cycle it is taken (r), checks in r + 1 and writes and ends in r + 2.
  localparam int SCRUB_END_CYCLES = 2;

  // Presents a scrub and returns in its read cycle, once it has been taken
  task automatic scrub_start(int tag);
    @(negedge clk);
    scrub_req = '{valid: 1'b1, tag: reg_tag(tag)};
    #1;
    while (scrub_ready !== 1'b1) begin
      @(negedge clk);
      #1;
    end
  endtask

  // Checks the end of a scrub in its write cycle
  task automatic scrub_expect(int tag, scrub_result_e result, ecc_t syndrome, string what);
    if (scrub_done.valid !== 1'b1) begin
      fail($sformatf("%s: no scrub end", what));
      return;
    end
    if (scrub_done.tag !== reg_tag(tag) || scrub_done.result !== result) begin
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

  // Takes a scrub of a word with one flipped bit and drives a normal write of fresh data to
  // the same register in cycle r + write_at. The scrub must be dropped for a write from its
  // read to its write cycle, and the register must then read the fresh data. A write before
  // the read leaves a clean word, and one after the write lands over the corrected word.
  task automatic scrub_guard_case(int tag, int position, int write_at, int port);
    xdata_t fresh = random_data();
    string  what = $sformatf("guard, write in r%s%0d", (write_at < 0) ? "-" : "+",
                             (write_at < 0) ? -write_at : write_at);
    word_t  good = model_word(model_mem[tag]);
    flip_bit(tag, position);
    if (write_at < 0) begin
      @(negedge clk);
      wr[port] = '{valid: 1'b1, tag: reg_tag(tag), data: fresh};
      @(negedge clk);
      wr[port] = '0;
      model_mem[tag] = fresh;
      good = model_word(fresh);
    end
    scrub_start(tag);
    for (int k = 0; k <= SCRUB_END_CYCLES + 1; k++) begin
      if (k > 0) begin
        @(negedge clk);
        scrub_req = '0;
      end
      wr[port] = (k == write_at) ? '{valid: 1'b1, tag: reg_tag(tag), data: fresh} : '0;
      #1;
      if (k == SCRUB_END_CYCLES) begin
        if (write_at < 0) scrub_expect(tag, SCRUB_CLEAN, '0, what);
        else if (write_at <= SCRUB_END_CYCLES) scrub_expect(tag, SCRUB_DROPPED, '0, what);
        else scrub_expect(tag, SCRUB_CORRECTED, model_column[position], what);
      end else begin
        expect_no_scrub_end(what);
      end
    end
    @(negedge clk);
    wr[port] = '0;
    if (write_at >= 0) model_mem[tag] = fresh;
    expect_word(tag, model_word(model_mem[tag]), what);
    read_check((port + tag) % NumRead, tag, model_word(model_mem[tag]), model_mem[tag], {
               what, ", later reader"});
    if (write_at < 0 && good !== model_word(fresh)) fail({what, ": model"});
  endtask

  task automatic test_scrub();
    int    tag;
    int    position;
    int    other;
    word_t good;
    word_t bad;

    // Corrected, on data and check bits
    for (int n = 0; n < 40; n++) begin
      tag      = $urandom_range(1, NumRegs - 1);
      position = (n < 8) ? XLEN + n : $urandom_range(WORD_W - 1);
      good     = model_word(model_mem[tag]);
      flip_bit(tag, position);
      scrub_start(tag);
      expect_no_scrub_end("corrected, read cycle");
      @(negedge clk);
      scrub_req = '0;
      expect_no_scrub_end("corrected, check cycle");
      @(negedge clk);
      scrub_expect(tag, SCRUB_CORRECTED, model_column[position], "corrected");
      @(negedge clk);
      expect_no_scrub_end("corrected, after end");
      expect_word(tag, good, "corrected");
    end

    // Clean: a flip after the check must survive, which shows nothing was written
    tag = 17;
    scrub_start(tag);
    @(negedge clk);
    scrub_req = '0;
    @(negedge clk);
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
    @(negedge clk);
    scrub_expect(tag, SCRUB_DOUBLE, model_column[position] ^ model_column[other], "double");
    @(negedge clk);
    expect_word(tag, bad, "double not written");
    restore(tag);

    // A second flip between the error and the scrub read makes the word uncorrectable
    tag = 34;
    flip_bit(tag, 2);
    flip_bit(tag, 71);
    bad = array_word(tag);
    scrub_start(tag);
    @(negedge clk);
    scrub_req = '0;
    @(negedge clk);
    scrub_expect(tag, SCRUB_DOUBLE, model_column[2] ^ model_column[71], "second flip");
    @(negedge clk);
    expect_word(tag, bad, "second flip not written");
    restore(tag);

    // Guard: a normal write in each cycle from the read to the write drops the scrub, on
    // every write port, and writes just outside that window do not
    for (int write_at = -1; write_at <= SCRUB_END_CYCLES + 1; write_at++) begin
      for (int port = 0; port < NumWrite; port++) begin
        scrub_guard_case(40 + port, $urandom_range(WORD_W - 1), write_at, port);
      end
    end

    // A flush does not stop a scrub already taken, and the word is corrected
    for (int flush_at = 1; flush_at <= SCRUB_END_CYCLES; flush_at++) begin
      tag  = 50 + flush_at;
      good = model_word(model_mem[tag]);
      flip_bit(tag, 20);
      scrub_start(tag);
      for (int k = 1; k <= SCRUB_END_CYCLES; k++) begin
        @(negedge clk);
        scrub_req = '0;
        rob_all_flush = {NUM_THREADS{k == flush_at}};
      end
      #1;
      scrub_expect(tag, SCRUB_CORRECTED, model_column[20], "flush while in flight");
      @(negedge clk);
      rob_all_flush = '0;
      expect_word(tag, good, "flush while in flight");
    end

    // No scrub is taken in a flush cycle, and the held request is taken in the next one
    tag  = 55;
    good = model_word(model_mem[tag]);
    flip_bit(tag, 30);
    @(negedge clk);
    scrub_req = '{valid: 1'b1, tag: reg_tag(tag)};
    rob_all_flush = '1;
    #1;
    if (scrub_ready !== 1'b0) fail("scrub ready in a flush cycle");
    @(negedge clk);
    rob_all_flush = '0;
    #1;
    if (scrub_ready !== 1'b1) fail("scrub not ready after a flush cycle");
    expect_no_scrub_end("scrub offered in a flush cycle");
    @(negedge clk);
    scrub_req = '0;
    expect_no_scrub_end("scrub offered in a flush cycle");
    @(negedge clk);
    scrub_expect(tag, SCRUB_CORRECTED, model_column[30], "scrub held over a flush cycle");
    @(negedge clk);
    expect_word(tag, good, "scrub held over a flush cycle");

    // A flush of one thread leaves the scrub port open, so a request is taken in its cycle
    if (NUM_THREADS > 1) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        tag  = 56 + t;
        good = model_word(model_mem[tag]);
        flip_bit(tag, 31);
        @(negedge clk);
        scrub_req = '{valid: 1'b1, tag: reg_tag(tag)};
        rob_all_flush = '0;
        rob_all_flush[t] = 1'b1;
        #1;
        if (scrub_ready !== 1'b1) fail($sformatf("scrub not ready in a flush of thread %0d", t));
        @(negedge clk);
        scrub_req = '0;
        rob_all_flush = '0;
        expect_no_scrub_end("scrub taken in a flush of one thread");
        @(negedge clk);
        scrub_expect(tag, SCRUB_CORRECTED, model_column[31], "scrub taken in a flush of one thread");
        @(negedge clk);
        expect_word(tag, good, "scrub taken in a flush of one thread");
      end
    end

    // Register 0 is clean and never written
    scrub_start(0);
    @(negedge clk);
    scrub_req = '0;
    @(negedge clk);
    scrub_expect(0, SCRUB_CLEAN, '0, "register 0");

    // Three scrubs taken back to back end in three consecutive cycles
    begin
      int tags[3] = '{60, 61, 62};
      int positions[3] = '{1, 65, 63};
      for (int k = 0; k < 3; k++) flip_bit(tags[k], positions[k]);
      scrub_start(tags[0]);
      for (int k = 1; k < 3 + SCRUB_END_CYCLES; k++) begin
        @(negedge clk);
        scrub_req = (k < 3) ? '{valid: 1'b1, tag: reg_tag(tags[k])} : '0;
        #1;
        if (k < 3 && scrub_ready !== 1'b1) fail("scrub not taken back to back");
        if (k >= SCRUB_END_CYCLES) begin
          scrub_expect(tags[k-SCRUB_END_CYCLES], SCRUB_CORRECTED,
                       model_column[positions[k-SCRUB_END_CYCLES]], "back to back");
        end else begin
          expect_no_scrub_end("back to back");
        end
      end
      @(negedge clk);
      for (int k = 0; k < 3; k++)
      expect_word(tags[k], model_word(model_mem[tags[k]]), "back to back");
    end
  endtask

  // SCRUB QUEUE
  // Error events name registers with one flipped bit each. The queue must scrub every one of
  // them exactly once, in rotating order from above the last register sent, also when a
  // flush comes while they wait.
  int queue_last;  // last register the queue sent, -1 before the first

  // Spacing of the registers that every partition names in the flush cases
  localparam int QueueStep = (NumRegs >= 128) ? 3 : 1;

  function automatic err_event_t single_event(int port, int tag_a, int tag_b, err_kind_e kind,
                                              logic replay);
    err_event_t value = '0;
    value.valid = 1'b1;
    value.kind = kind;
    value.replay = replay;
    value.part = part_idx_t'(port);
    value.single_valid = {tag_b != 0, tag_a != 0};
    value.single_tag[0] = reg_tag(tag_a);
    value.single_tag[1] = reg_tag(tag_b);
    value.tag = (kind == ERR_PARITY) ? '0 : reg_tag(tag_a);
    return value;
  endfunction

  // Expected service order of a batch found together while nothing else waits
  function automatic void rotate_order(ref int tags[$]);
    int upper[$];
    int lower[$];
    tags.sort();
    foreach (tags[k]) begin
      if (tags[k] > queue_last) upper.push_back(tags[k]);
      else lower.push_back(tags[k]);
    end
    tags = {upper, lower};
  endfunction

  // Runs until every register of the batch has been scrubbed, with flushes on the cycles
  // given, and checks the order, the results and the words.
  task automatic queue_drain(int tags[$], int flush_cycles[$], string what,
                             thread_vec_t flush_value = '1);
    int order[$] = tags;
    int served[$];
    int waited = 0;
    rotate_order(order);
    while (served.size() < order.size() && waited < 4 * NumRegs) begin
      @(negedge clk);
      queue_err = '0;
      rob_all_flush = (waited inside {flush_cycles}) ? flush_value : '0;
      #1;
      if (queue_req.valid && scrub_ready) served.push_back(int'(tag_idx(queue_req.tag)));
      if (scrub_done.valid && scrub_done.result !== SCRUB_CORRECTED) begin
        fail($sformatf("%s: register %0d scrub %s", what, scrub_done.tag, scrub_done.result.name()
             ));
      end
      waited++;
    end
    // A register sent twice would show up here
    repeat (SCRUB_END_CYCLES + 4) begin
      @(negedge clk);
      rob_all_flush = '0;
      #1;
      if (queue_req.valid && scrub_ready) served.push_back(int'(tag_idx(queue_req.tag)));
    end
    if (served != order) fail($sformatf("%s: served %p, expected %p", what, served, order));
    if (queue_req.valid) fail($sformatf("%s: request left after the batch", what));
    foreach (tags[k]) expect_word(tags[k], model_word(model_mem[tags[k]]), what);
    if (served.size() > 0) queue_last = served[$];
  endtask

  task automatic test_scrub_queue();
    int tags[$];
    queue_last = -1;
    @(negedge clk);
    queue_mode = 1'b1;

    // A parity error with two single-bit sources queues both, and a corrected-path flip
    // without replay queues its source. A register named twice is scrubbed once.
    tags = '{NumRegs / 2, 12, NumRegs - NumRegs / 4, 33};
    foreach (tags[k]) flip_bit(tags[k], $urandom_range(WORD_W - 1));
    @(negedge clk);
    queue_err[PART_STD] = single_event(PART_STD, tags[0], tags[1], ERR_PARITY, 1'b0);
    queue_err[PART_MDU] = single_event(PART_MDU, tags[2], 0, ERR_ECC_SINGLE, 1'b0);
    queue_err[0] = single_event(0, tags[3], tags[0], ERR_ECC_SINGLE, 1'b1);
    #1;
    if (queue_cancel[SHADOW_W-1:EPOCH_LSB] == '0) fail("queue: ALU replay did not cancel");
    queue_drain(tags, '{}, "queue, two sources and a corrected-path flip");

    // No epoch cancel from an ALU event without replay
    @(negedge clk);
    flip_bit(7, 5);
    queue_err[1] = single_event(1, 7, 0, ERR_ECC_SINGLE, 1'b0);
    #1;
    if (queue_cancel[SHADOW_W-1:EPOCH_LSB] != '0) fail("queue: cancel without replay");
    queue_drain('{7}, '{}, "queue, corrected-path ALU flip");

    // A batch that wraps: two registers below the last one sent and two above it
    tags = '{at(55), at(60)};
    foreach (tags[k]) flip_bit(tags[k], $urandom_range(WORD_W - 1));
    @(negedge clk);
    queue_err[0] = single_event(0, at(55), at(60), ERR_ECC_SINGLE, 1'b0);
    queue_drain(tags, '{}, "queue, pointer set");
    tags = '{at(20), at(40), at(70), at(90)};
    foreach (tags[k]) flip_bit(tags[k], $urandom_range(WORD_W - 1));
    @(negedge clk);
    queue_err[0] = single_event(0, at(20), at(40), ERR_ECC_SINGLE, 1'b0);
    queue_err[1] = single_event(1, at(70), at(90), ERR_ECC_SINGLE, 1'b0);
    queue_drain(tags, '{}, "queue, wrap below the last register sent");

    // Flushes while registers wait: every one is still scrubbed afterwards. Each
    // partition names one register in the upper half of the file and one low in
    // the lower half.
    tags = '{};
    for (int k = 0; k < 2 * NUM_PARTS; k++) begin
      tags.push_back((k % 2 == 0) ? NumRegs / 2 + QueueStep * k : 10 + QueueStep * k);
    end
    foreach (tags[k]) flip_bit(tags[k], $urandom_range(WORD_W - 1));
    @(negedge clk);
    for (int p = 0; p < NUM_PARTS; p++) begin
      queue_err[p] = single_event(p, tags[2*p], tags[2*p+1],
                                  (p % 3 == 0) ? ERR_ECC_DOUBLE : ERR_ECC_SINGLE, 1'b0);
    end
    queue_drain(tags, '{0, 1, 4, 5, 9}, "queue, flushes while waiting");

    // The same with flushes of the last thread alone
    tags = '{};
    for (int k = 0; k < 2 * NUM_PARTS; k++) begin
      tags.push_back((k % 2 == 0) ? NumRegs / 2 + 1 + QueueStep * k : 11 + QueueStep * k);
    end
    foreach (tags[k]) flip_bit(tags[k], $urandom_range(WORD_W - 1));
    @(negedge clk);
    for (int p = 0; p < NUM_PARTS; p++) begin
      queue_err[p] = single_event(p, tags[2*p], tags[2*p+1], ERR_ECC_SINGLE, 1'b0);
      queue_err[p].thread = thread_t'(NUM_THREADS - 1);
    end
    queue_drain(tags, '{0, 1, 4, 5, 9}, "queue, flushes of one thread while waiting",
                thread_vec_t'(1) << (NUM_THREADS - 1));

    @(negedge clk);
    queue_mode = 1'b0;
  endtask

  // RESET IN MID-TRAFFIC
  task automatic test_reset_mid_traffic();
    flip_bit(at(70), 2);
    scrub_start(at(70));
    for (int w = 0; w < NumWrite; w++) begin
      wr[w] = '{valid: 1'b1, tag: reg_tag(at(80) + w), data: '1};
    end
    @(posedge clk);
    #1;
    scrub_req = '0;
    @(posedge clk);
    #1;
    if (scrub_done.valid !== 1'b1) fail("scrub not in flight before reset");
    rst_n = 1'b0;
    #1;
    if (scrub_done.valid !== 1'b0 || init_done !== 1'b0) fail("reset did not clear state");
    reset_and_init(2);

    // First access after initialization
    read_check(2, at(70), '0, '0, "read after reset");
  endtask

  // RECORDS OF THE OTHER FILE
  // A write whose destination is of the other class leaves the file as it is, and a read
  // of such a register returns the zero word with no error.
  task automatic test_other_class();
    for (int n = 0; n < 200; n++) begin
      int used[$];
      @(negedge clk);
      for (int w = 0; w < NumWrite; w++) begin
        int index;
        do index = $urandom_range(1, NumRegs - 1); while (index inside {used});
        used.push_back(index);
        wr[w] = '{valid: 1'b1, tag: other_tag(index), data: random_data()};
      end
      for (int r = 0; r < NumRead; r++) begin
        rd_req[r] = '{valid: 1'b1, tag: other_tag($urandom_range(NumRegs - 1))};
      end
      @(negedge clk);
      wr = '0;
      rd_req = '0;
      foreach (used[k]) begin
        expect_word(used[k], model_word(model_mem[used[k]]), "write of the other class");
      end
      for (int r = 0; r < NumRead; r++) begin
        if (rd_data[r] !== '0 || rd_ecc[r] !== 2'b00 || rd_syndrome[r] !== '0) begin
          fail($sformatf("port %0d read of the other class gave %h", r, rd_data[r]));
        end
      end
    end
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
    done   = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed + int'(FP_FILE)));

    build_model();
    check_code_shape();
    if (!FP_FILE) test_codec();

    reset_and_init(3);
    test_traffic();
    test_other_class();
    test_read_errors();
    test_fixed_all_ports();
    test_scrub();
    test_scrub_queue();
    test_reset_mid_traffic();
    test_traffic();

    repeat (3) @(negedge clk);
    done = 1'b1;
  end

endmodule

// Both files run side by side, each with its own clock and scrub queue.
module rn_prf_tb;
  logic [1:0] done;

  rn_prf_file_tb #(
      .FP_FILE(1'b0)
  ) u_int_file (
      .done(done[0])
  );

  rn_prf_file_tb #(
      .FP_FILE(1'b1)
  ) u_fp_file (
      .done(done[1])
  );

  initial begin
    wait (done === 2'b11);
    if (u_int_file.errors == 0 && u_fp_file.errors == 0) begin
      $display("RN_TEST PASS prf");
    end else begin
      if (u_int_file.errors != 0) begin
        $display("RN_TEST FAIL prf integer file %0d mismatches, first: %s", u_int_file.errors,
                 u_int_file.first_failure);
      end
      if (u_fp_file.errors != 0) begin
        $display("RN_TEST FAIL prf FP file %0d mismatches, first: %s", u_fp_file.errors,
                 u_fp_file.first_failure);
      end
      $error("prf unit test failed");
    end
    $finish;
  end

endmodule
