// Unit testbench of branch kill and clear and of the APB error registers.
module rn_recover_tb;
  import rn_pkg::*;

  localparam int WATCHDOG_CYCLES = 100000;
  localparam int RANDOM_BRANCH_CASES = 4000;
  localparam int COUNT_MAX = 16'hffff;

  // Register map as the register document gives it
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_CNT_CORR = 12'h00c;
  localparam logic [11:0] REG_CNT_UNCORR = 12'h010;
  localparam logic [11:0] REG_CNT_PARITY = 12'h014;
  localparam logic [11:0] REG_LOG_CLEAR = 12'h018;
  localparam logic [11:0] REG_LOG_INFO = 12'h01c;
  localparam logic [11:0] REG_LOG_DATA = 12'h020;
  localparam logic [31:0] ID_VALUE = 32'h524e_0100;
  localparam int STATUS_LOGGED = 8;

  logic                         clk;
  logic                         rst_n;
  int                           cycle;
  int                           errors;
  string                        first_failure;

  // DUT SIGNALS
  logic                         rob_all_flush;
  br_result_t  [NUM_BR_ALU-1:0] result;
  shadow_t                      cancel;
  err_event_t  [ NUM_PARTS-1:0] err;
  scrub_done_t                  scrub_done;
  br_mask_t                     kill_mask;
  br_mask_t                     clear_mask;
  br_resolve_t [NUM_BR_ALU-1:0] resolve;
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic        [APB_ADDR_W-1:0] paddr;
  logic        [APB_DATA_W-1:0] pwdata;
  logic        [APB_DATA_W-1:0] prdata;
  logic                         pready;
  logic                         pslverr;
  logic                         irq;

  rn_recover u_recover (
      .clk               (clk),
      .rst_n             (rst_n),
      .rob_all_flush     (rob_all_flush),
      .alu_rcv_result    (result),
      .rpl_all_cancel    (cancel),
      .port_rcv_err      (err),
      .prf_rcv_scrub_done(scrub_done),
      .rcv_all_kill_mask (kill_mask),
      .rcv_all_clear_mask(clear_mask),
      .rcv_fe_resolve    (resolve),
      .apb_psel          (psel),
      .apb_penable       (penable),
      .apb_pwrite        (pwrite),
      .apb_paddr         (paddr),
      .apb_pwdata        (pwdata),
      .apb_prdata        (prdata),
      .apb_pready        (pready),
      .apb_pslverr       (pslverr),
      .rcv_irq           (irq)
  );

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("RN_TEST FAIL recover watchdog expired after %0d cycles", cycle);
      $error("watchdog");
      $finish;
    end
  end

  function automatic void fail(string what);
    errors++;
    if (errors == 1) first_failure = what;
    if (errors <= 20) $display("[%0d] mismatch: %s", cycle, what);
  endfunction

  task automatic idle_inputs();
    rob_all_flush = 1'b0;
    result        = '0;
    cancel        = '0;
    err           = '0;
    scrub_done    = '0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
  endtask

  // BRANCH MODEL
  // A resolution is dropped when flushed or cancelled, or when the other
  // surviving resolution mispredicted and this one's mask holds its tag.
  task automatic branch_expect(string what);
    br_mask_t exp_kill = '0;
    br_mask_t exp_clear = '0;
    logic     survives       [NUM_BR_ALU];
    logic     reported       [NUM_BR_ALU];
    for (int b = 0; b < NUM_BR_ALU; b++) begin
      survives[b] = result[b].valid && !rob_all_flush && ((result[b].shadow & cancel) == '0);
    end
    for (int b = 0; b < NUM_BR_ALU; b++) begin
      int other = 1 - b;
      logic wrong_path = survives[other] && result[other].mispredict &&
          result[b].br_mask[result[other].br_tag];
      reported[b] = survives[b] && !wrong_path;
      if (reported[b] && result[b].mispredict) exp_kill[result[b].br_tag] = 1'b1;
      if (reported[b] && !result[b].mispredict) exp_clear[result[b].br_tag] = 1'b1;
    end
    #1;
    if (kill_mask !== exp_kill || clear_mask !== exp_clear) begin
      fail($sformatf(
           "%s: kill %h clear %h, expected %h %h", what, kill_mask, clear_mask, exp_kill, exp_clear
           ));
    end
    for (int b = 0; b < NUM_BR_ALU; b++) begin
      if (resolve[b].valid !== reported[b]) fail($sformatf("%s: resolve %0d valid", what, b));
      if (reported[b] && (resolve[b].rob_idx !== result[b].rob_idx ||
                          resolve[b].br_tag !== result[b].br_tag ||
                          resolve[b].mispredict !== result[b].mispredict ||
                          resolve[b].taken !== result[b].taken ||
                          resolve[b].next_pc !== result[b].next_pc)) begin
        fail($sformatf("%s: resolve %0d fields", what, b));
      end
    end
  endtask

  function automatic br_result_t make_result(int tag, logic mispredict, br_mask_t mask);
    br_result_t value;
    value.valid      = 1'b1;
    value.rob_idx    = rob_idx_t'($urandom());
    value.br_tag     = br_tag_t'(tag);
    value.br_mask    = mask;
    value.shadow     = '0;
    value.mispredict = mispredict;
    value.taken      = 1'(($urandom()));
    value.next_pc    = {$urandom(), $urandom()};
    return value;
  endfunction

  task automatic test_branches();
    // Directed cases
    @(negedge clk);
    idle_inputs();
    result[0] = make_result(3, 1'b1, 16'h0001);
    branch_expect("one mispredict");

    @(negedge clk);
    idle_inputs();
    result[1] = make_result(9, 1'b0, 16'h0000);
    branch_expect("one correct");

    @(negedge clk);
    idle_inputs();
    result[0] = make_result(2, 1'b1, 16'h0000);
    result[1] = make_result(5, 1'b1, 16'h0000);
    branch_expect("two independent mispredicts");

    @(negedge clk);
    idle_inputs();
    result[0] = make_result(2, 1'b1, 16'h0000);
    result[1] = make_result(5, 1'b1, 16'h0004);
    branch_expect("younger on the older's wrong path");
    if (resolve[1].valid !== 1'b0 || kill_mask !== 16'h0004) fail("younger not dropped");

    @(negedge clk);
    idle_inputs();
    result[0] = make_result(7, 1'b0, 16'h0800);
    result[1] = make_result(11, 1'b1, 16'h0000);
    branch_expect("ALU0 branch on ALU1's wrong path");
    if (resolve[0].valid !== 1'b0 || clear_mask !== '0) fail("ALU0 branch not dropped");

    @(negedge clk);
    idle_inputs();
    result[0] = make_result(4, 1'b1, 16'h0000);
    result[0].shadow = shadow_t'(1) << EPOCH_LSB;
    cancel = shadow_t'(1) << EPOCH_LSB;
    result[1] = make_result(6, 1'b0, 16'h0010);
    branch_expect("cancelled mispredict does not drop its dependent");
    if (kill_mask !== '0 || clear_mask !== 16'h0040) fail("cancel drop");

    @(negedge clk);
    idle_inputs();
    result[0] = make_result(1, 1'b1, 16'h0000);
    result[1] = make_result(8, 1'b0, 16'h0000);
    rob_all_flush = 1'b1;
    branch_expect("flush");
    if (kill_mask !== '0 || clear_mask !== '0) fail("flush did not win");

    // Random cases
    for (int n = 0; n < RANDOM_BRANCH_CASES; n++) begin
      int tags[NUM_BR_ALU];
      @(negedge clk);
      idle_inputs();
      tags[0] = $urandom_range(BR_MASK_W - 1);
      do tags[1] = $urandom_range(BR_MASK_W - 1); while (tags[1] == tags[0]);
      for (int b = 0; b < NUM_BR_ALU; b++) begin
        br_mask_t mask = br_mask_t'($urandom());
        mask[tags[b]] = 1'b0;
        if ($urandom_range(1)) mask[tags[1-b]] = 1'b0;
        result[b] = make_result(tags[b], 1'($urandom()), mask);
        result[b].valid = ($urandom_range(3) != 0);
        result[b].shadow = ($urandom_range(2) == 0) ? shadow_t'($urandom()) : '0;
      end
      // Both branches cannot sit on each other's path
      if (result[0].br_mask[tags[1]] && result[1].br_mask[tags[0]])
        result[1].br_mask[tags[0]] = 1'b0;
      cancel = ($urandom_range(3) == 0) ? shadow_t'($urandom()) : '0;
      rob_all_flush = ($urandom_range(9) == 0);
      branch_expect($sformatf("random case %0d", n));
    end
    @(negedge clk);
    idle_inputs();
  endtask

  // APB
  task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic expect_error = 1'b0);
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (pready !== 1'b1) fail("pready low");
    if (pslverr !== expect_error) fail($sformatf("write %h: pslverr %b", addr, pslverr));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data,
                          input logic expect_error = 1'b0);
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = addr;
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (pready !== 1'b1) fail("pready low");
    if (pslverr !== expect_error) fail($sformatf("read %h: pslverr %b", addr, pslverr));
    data = prdata;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic read_expect(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    apb_read(addr, data);
    if (data !== expected)
      fail($sformatf("%s: register %h reads %h, expected %h", what, addr, data, expected));
  endtask

  // ERROR MODEL
  // Counters, sticky status and the first-error log as the register document
  // describes them, updated from the events the testbench injects.
  int          exp_corr;
  int          exp_uncorr;
  int          exp_parity;
  logic [ 3:0] exp_status;
  logic [ 3:0] exp_ctrl;
  logic        exp_logged;
  logic [31:0] exp_log_info;
  logic [31:0] exp_log_data;

  function automatic int saturate(int value);
    return (value > COUNT_MAX) ? COUNT_MAX : value;
  endfunction

  function automatic int kind_bit(err_kind_e kind);
    case (kind)
      ERR_ECC_SINGLE: return 0;
      ERR_ECC_DOUBLE: return 1;
      ERR_PARITY: return 2;
      ERR_SCRUB_DOUBLE: return 3;
      default: return -1;
    endcase
  endfunction

  task automatic model_reset();
    exp_corr     = 0;
    exp_uncorr   = 0;
    exp_parity   = 0;
    exp_status   = '0;
    exp_ctrl     = '0;
    exp_logged   = 1'b0;
    exp_log_info = '0;
    exp_log_data = '0;
  endtask

  // Applies the events now on the inputs, in the cycle that ends at the next edge
  task automatic model_events();
    logic logged_now = 1'b0;
    for (int e = 0; e <= NUM_PARTS; e++) begin
      err_event_t event_now;
      if (e < NUM_PARTS) begin
        event_now = err[e];
      end else begin
        event_now = '0;
        event_now.valid = scrub_done.valid && scrub_done.result == SCRUB_DOUBLE;
        event_now.kind = ERR_SCRUB_DOUBLE;
        event_now.tag = scrub_done.tag;
        event_now.syndrome = scrub_done.syndrome;
      end
      if (!event_now.valid) continue;
      exp_status[kind_bit(event_now.kind)] = 1'b1;
      case (event_now.kind)
        ERR_ECC_SINGLE: exp_corr = saturate(exp_corr + 1);
        ERR_PARITY: exp_parity = saturate(exp_parity + 1);
        default: exp_uncorr = saturate(exp_uncorr + 1);
      endcase
      // The second register has a single-bit error whatever the kind of the event
      if (event_now.second_valid) begin
        exp_corr = saturate(exp_corr + 1);
        exp_status[kind_bit(ERR_ECC_SINGLE)] = 1'b1;
      end
      if (!exp_logged && !logged_now) begin
        logged_now = 1'b1;
        exp_log_info = {
          1'b1,
          7'd0,
          8'(event_now.rob_idx),
          3'd0,
          5'(event_now.idx),
          1'b0,
          3'(event_now.part),
          1'b0,
          3'(event_now.kind)
        };
        exp_log_data = {16'd0, 8'(event_now.syndrome), 8'(event_now.tag)};
      end
    end
    if (logged_now) exp_logged = 1'b1;
  endtask

  task automatic check_registers(string what);
    read_expect(REG_ID, ID_VALUE, what);
    read_expect(REG_CTRL, 32'(exp_ctrl), what);
    read_expect(REG_STATUS, 32'(exp_status) | (32'(exp_logged) << STATUS_LOGGED), what);
    read_expect(REG_CNT_CORR, 32'(exp_corr), what);
    read_expect(REG_CNT_UNCORR, 32'(exp_uncorr), what);
    read_expect(REG_CNT_PARITY, 32'(exp_parity), what);
    read_expect(REG_LOG_CLEAR, 32'h0, what);
    read_expect(REG_LOG_INFO, exp_logged ? exp_log_info : 32'h0, what);
    read_expect(REG_LOG_DATA, exp_logged ? exp_log_data : 32'h0, what);
    #1;
    if (irq !== |(exp_status & exp_ctrl)) fail($sformatf("%s: irq %b", what, irq));
  endtask

  function automatic err_event_t random_event(int port);
    err_event_t value;
    value.valid = 1'b1;
    case ($urandom_range(
        2
    ))
      0: value.kind = ERR_ECC_SINGLE;
      1: value.kind = ERR_ECC_DOUBLE;
      default: value.kind = ERR_PARITY;
    endcase
    value.part = part_idx_t'(port);
    value.idx = ent_idx_t'($urandom());
    value.tag = preg_t'($urandom_range(1, NUM_PREGS - 1));
    value.syndrome = ecc_t'($urandom());
    value.rob_idx = rob_idx_t'($urandom());
    // A second register is never the one logged. Beside a single-bit error it is the other
    // source of a two-source port, beside a double-bit or parity error any source.
    value.second_valid = (port < NUM_ALU || port == PART_MDU || value.kind != ERR_ECC_SINGLE) &&
        $urandom_range(1) == 1;
    value.second_tag = preg_t'($urandom_range(1, NUM_PREGS - 1));
    value.second_syndrome = ecc_t'($urandom());
    return value;
  endfunction

  // Drives one cycle of events, applied at the next edge
  task automatic inject(err_event_t events[NUM_PARTS], scrub_done_t scrub);
    @(negedge clk);
    for (int e = 0; e < NUM_PARTS; e++) err[e] = events[e];
    scrub_done = scrub;
    model_events();
    @(negedge clk);
    err = '0;
    scrub_done = '0;
  endtask

  task automatic test_registers();
    err_event_t events[NUM_PARTS];
    scrub_done_t scrub;
    logic [31:0] data;

    model_reset();
    check_registers("after reset");

    // Writes to read-only registers change nothing
    apb_write(REG_ID, 32'hffff_ffff);
    apb_write(REG_LOG_INFO, 32'hffff_ffff);
    apb_write(REG_LOG_DATA, 32'hffff_ffff);

    // Control keeps only its enable bits
    apb_write(REG_CTRL, 32'hffff_fff5);
    exp_ctrl = 4'h5;
    check_registers("control");

    // One error of each kind, the first one logged
    for (int e = 0; e < NUM_PARTS; e++) events[e] = '0;
    scrub = '0;
    events[5] = random_event(5);
    events[5].kind = ERR_ECC_SINGLE;
    inject(events, scrub);
    check_registers("single");
    events[5] = '0;
    events[2] = random_event(2);
    events[2].kind = ERR_ECC_DOUBLE;
    inject(events, scrub);
    events[2] = '0;
    events[7] = random_event(7);
    events[7].kind = ERR_PARITY;
    inject(events, scrub);
    events[7] = '0;
    scrub = '{valid: 1'b1, tag: preg_t'(77), result: SCRUB_DOUBLE, syndrome: 8'h3c};
    inject(events, scrub);
    scrub = '{valid: 1'b1, tag: preg_t'(78), result: SCRUB_CORRECTED, syndrome: 8'h07};
    inject(events, scrub);
    scrub = '0;
    check_registers("every kind");

    // W1C on one status bit, then on the log
    apb_write(REG_STATUS, 32'h0000_0002);
    exp_status[1] = 1'b0;
    check_registers("status clear");
    apb_write(REG_STATUS, 32'h1 << STATUS_LOGGED);
    exp_logged = 1'b0;
    check_registers("log clear through status");

    // Several events in one cycle: every one counted, the lowest port logged
    for (int e = 0; e < NUM_PARTS; e++) events[e] = ($urandom_range(1) == 0) ? random_event(e) : '0;
    events[3] = random_event(3);
    scrub = '{valid: 1'b1, tag: preg_t'(12), result: SCRUB_DOUBLE, syndrome: 8'h81};
    inject(events, scrub);
    check_registers("many in one cycle");
    for (int e = 0; e < NUM_PARTS; e++) events[e] = random_event(e);
    inject(events, scrub);
    check_registers("log holds the first");

    // Scrub double alone is logged with its register and syndrome
    apb_write(REG_LOG_CLEAR, 32'h1);
    exp_logged = 1'b0;
    for (int e = 0; e < NUM_PARTS; e++) events[e] = '0;
    inject(events, scrub);
    check_registers("scrub double logged");

    // Two registers on each of two ports: four counted, source 1 of the lower port logged
    apb_write(REG_LOG_CLEAR, 32'h1);
    exp_logged = 1'b0;
    for (int e = 0; e < NUM_PARTS; e++) events[e] = '0;
    scrub = '0;
    foreach (events[e]) begin
      if (e == 1 || e == PART_MDU) begin
        events[e] = random_event(e);
        events[e].kind = ERR_ECC_SINGLE;
        events[e].second_valid = 1'b1;
      end
    end
    inject(events, scrub);
    check_registers("two registers on two ports");

    // A single-bit register beside a double-bit or a parity error counts as corrected and
    // sets the correctable status bit beside the event's own kind
    apb_write(REG_STATUS, 32'h0000_010f);
    exp_status = '0;
    exp_logged = 1'b0;
    for (int e = 0; e < NUM_PARTS; e++) events[e] = '0;
    events[0] = random_event(0);
    events[0].kind = ERR_ECC_DOUBLE;
    events[0].second_valid = 1'b1;
    inject(events, scrub);
    check_registers("single-bit register beside a double-bit error");
    events[0] = '0;
    events[PART_STD] = random_event(PART_STD);
    events[PART_STD].kind = ERR_PARITY;
    events[PART_STD].second_valid = 1'b1;
    events[PART_MDU] = random_event(PART_MDU);
    events[PART_MDU].kind = ERR_ECC_DOUBLE;
    events[PART_MDU].second_valid = 1'b1;
    inject(events, scrub);
    check_registers("single-bit registers beside a parity and a double-bit error");

    // Clearing writes in the cycle of new errors: the new errors stand
    apb_write(REG_LOG_CLEAR, 32'h0);
    check_registers("log clear with bit 0 low");
    for (int e = 0; e < NUM_PARTS; e++) events[e] = '0;
    events[6] = random_event(6);
    events[6].kind = ERR_ECC_SINGLE;
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = REG_STATUS;
    pwdata = 32'h0000_010f;
    @(negedge clk);
    penable = 1'b1;
    err[6] = events[6];
    exp_status = '0;
    exp_logged = 1'b0;
    model_events();
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    err = '0;
    check_registers("status clear meets a new error");

    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = REG_CNT_CORR;
    pwdata = 32'h1234_5678;
    @(negedge clk);
    penable = 1'b1;
    err[1] = random_event(1);
    err[1].kind = ERR_ECC_SINGLE;
    err[4] = random_event(4);
    err[4].kind = ERR_ECC_SINGLE;
    exp_corr = 0;
    model_events();
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    err = '0;
    check_registers("counter clear meets new errors");

    // Any write clears a counter
    apb_write(REG_CNT_UNCORR, 32'h0);
    apb_write(REG_CNT_PARITY, 32'hdead_beef);
    exp_uncorr = 0;
    exp_parity = 0;
    check_registers("counter clear");

    // Interrupt follows status and control
    apb_write(REG_CTRL, 32'h0);
    exp_ctrl = '0;
    check_registers("interrupt off");
    apb_write(REG_CTRL, 32'h8);
    exp_ctrl = 4'h8;
    check_registers("interrupt on");
    apb_write(REG_STATUS, 32'h8);
    exp_status[3] = 1'b0;
    check_registers("interrupt cleared");

    // Unmapped and unaligned addresses answer with an error and change nothing
    for (int n = 0; n < 6; n++) begin
      logic [11:0] addr;
      case (n)
        0: addr = 12'h024;
        1: addr = 12'h002;
        2: addr = 12'h100;
        3: addr = 12'hffc;
        4: addr = 12'h005;
        default: addr = 12'h800 | REG_CTRL;
      endcase
      apb_write(addr, 32'hffff_ffff, 1'b1);
      apb_read(addr, data, 1'b1);
    end
    check_registers("after unmapped accesses");

    // Saturation: nine events a cycle until every counter is full
    for (int e = 0; e < NUM_PARTS; e++) events[e] = random_event(e);
    scrub = '{valid: 1'b1, tag: preg_t'(3), result: SCRUB_DOUBLE, syndrome: 8'h11};
    @(negedge clk);
    for (int n = 0; n < 3 * COUNT_MAX / NUM_PARTS + 400; n++) begin
      for (int e = 0; e < NUM_PARTS; e++) begin
        err[e] = events[e];
        err[e].kind = (n % 3 == 0) ? ERR_ECC_SINGLE : (n % 3 == 1) ? ERR_PARITY : ERR_ECC_DOUBLE;
      end
      scrub_done = scrub;
      model_events();
      @(negedge clk);
    end
    err = '0;
    scrub_done = '0;
    if (exp_corr != COUNT_MAX || exp_uncorr != COUNT_MAX || exp_parity != COUNT_MAX) begin
      fail("saturation run too short");
    end
    check_registers("saturated");
    apb_write(REG_CNT_CORR, 32'h0);
    exp_corr = 0;
    check_registers("cleared after saturation");
  endtask

  // RESET
  task automatic apply_reset(int hold_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    #1;
    if (pready !== 1'b0 || irq !== 1'b0) fail("outputs not quiet in reset");
    repeat (hold_cycles) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
  endtask

  task automatic test_reset_mid_traffic();
    err_event_t  events[NUM_PARTS];
    scrub_done_t scrub;
    apb_write(REG_CTRL, 32'hf);
    for (int e = 0; e < NUM_PARTS; e++) events[e] = random_event(e);
    scrub = '0;
    inject(events, scrub);
    @(negedge clk);
    err[0] = random_event(0);
    psel   = 1'b1;
    paddr  = REG_STATUS;
    apply_reset(2);

    // Access in the first cycle after reset
    read_expect(REG_STATUS, 32'h0, "first access after reset");
    check_registers("after reset in traffic");
  endtask

  // MAIN
  initial begin
    int seed;
    cycle  = 0;
    errors = 0;
    idle_inputs();
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    model_reset();
    apply_reset(3);

    test_branches();
    test_registers();
    test_reset_mid_traffic();

    repeat (3) @(negedge clk);
    if (errors == 0) begin
      $display("RN_TEST PASS recover");
    end else begin
      $display("RN_TEST FAIL recover %0d mismatches, first: %s", errors, first_failure);
      $error("recover unit test failed");
    end
    $finish;
  end

endmodule
