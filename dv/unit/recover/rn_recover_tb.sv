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
  localparam logic [11:0] REG_CNT_FP_CORR = 12'h024;
  localparam logic [11:0] REG_CNT_FP_UNCORR = 12'h028;
  localparam logic [31:0] ID_VALUE = 32'h524e_0101;
  localparam int STATUS_LOGGED = 8;
  localparam int CTRL_RESERVE = 8;  // reserve field, RESERVE_W bits from here
  localparam int LOG_THREAD = 24;
  localparam int LOG_FP = 16;  // LOG_DATA: the register is in the FP file

  logic                          clk;
  logic                          rst_n;
  int                            cycle;
  int                            errors;
  string                         first_failure;

  // DUT SIGNALS
  thread_vec_t                   rob_all_flush;
  br_result_t  [ NUM_BR_ALU-1:0] result;
  shadow_t                       cancel;
  err_event_t  [  NUM_PARTS-1:0] err;
  scrub_done_t                   scrub_done;
  scrub_done_t                   fp_scrub_done;
  br_mask_t                      kill_mask;
  br_mask_t                      clear_mask;
  br_mask_t    [NUM_THREADS-1:0] thread_kill_mask;
  br_mask_t    [NUM_THREADS-1:0] thread_clear_mask;
  br_resolve_t [ NUM_BR_ALU-1:0] resolve;
  reserve_t                      reserve;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic        [ APB_ADDR_W-1:0] paddr;
  logic        [ APB_DATA_W-1:0] pwdata;
  logic        [ APB_DATA_W-1:0] prdata;
  logic                          pready;
  logic                          pslverr;
  logic                          irq;

  rn_recover u_recover (
      .clk               (clk),
      .rst_n             (rst_n),
      .rob_all_flush     (rob_all_flush),
      .alu_rcv_result    (result),
      .rpl_all_cancel    (cancel),
      .port_rcv_err      (err),
      .prf_rcv_scrub_done(scrub_done),
      .fprf_rcv_scrub_done(fp_scrub_done),
      .rcv_all_kill_mask (kill_mask),
      .rcv_all_clear_mask(clear_mask),
      .rcv_fls_kill_mask (thread_kill_mask),
      .rcv_fls_clear_mask(thread_clear_mask),
      .rcv_fe_resolve    (resolve),
      .rcv_dsp_reserve   (reserve),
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
    rob_all_flush = '0;
    result        = '0;
    cancel        = '0;
    err           = '0;
    scrub_done    = '0;
    fp_scrub_done = '0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
  endtask

  // BRANCH MODEL
  // With one thread every record belongs to thread 0, whatever its thread bit says.
  function automatic int model_thread(logic thread);
    return (NUM_THREADS > 1) ? int'(thread) : 0;
  endfunction

  // A resolution is dropped when its own thread is flushed or it is cancelled, or when the
  // other surviving resolution of the same thread mispredicted and this one's mask holds its
  // tag. Kill and clear bits go to the thread of the branch.
  task automatic branch_expect(string what);
    br_mask_t exp_kill           [NUM_THREADS];
    br_mask_t exp_clear          [NUM_THREADS];
    br_mask_t exp_all_kill = '0;
    br_mask_t exp_all_clear = '0;
    int       thread             [ NUM_BR_ALU];
    logic     survives           [ NUM_BR_ALU];
    logic     reported           [ NUM_BR_ALU];
    for (int t = 0; t < NUM_THREADS; t++) begin
      exp_kill[t]  = '0;
      exp_clear[t] = '0;
    end
    for (int b = 0; b < NUM_BR_ALU; b++) begin
      thread[b] = model_thread(result[b].thread);
      survives[b] = result[b].valid && !rob_all_flush[thread[b]] &&
          ((result[b].shadow & cancel) == '0);
    end
    for (int b = 0; b < NUM_BR_ALU; b++) begin
      int other = 1 - b;
      logic wrong_path = survives[other] && result[other].mispredict &&
          thread[other] == thread[b] && result[b].br_mask[result[other].br_tag];
      reported[b] = survives[b] && !wrong_path;
      if (reported[b] && result[b].mispredict) exp_kill[thread[b]][result[b].br_tag] = 1'b1;
      if (reported[b] && !result[b].mispredict) exp_clear[thread[b]][result[b].br_tag] = 1'b1;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      exp_all_kill  = exp_all_kill | exp_kill[t];
      exp_all_clear = exp_all_clear | exp_clear[t];
    end
    #1;
    if (kill_mask !== exp_all_kill || clear_mask !== exp_all_clear) begin
      fail($sformatf(
           "%s: kill %h clear %h, expected %h %h",
           what,
           kill_mask,
           clear_mask,
           exp_all_kill,
           exp_all_clear
           ));
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (thread_kill_mask[t] !== exp_kill[t] || thread_clear_mask[t] !== exp_clear[t]) begin
        fail($sformatf(
             "%s: thread %0d kill %h clear %h, expected %h %h",
             what,
             t,
             thread_kill_mask[t],
             thread_clear_mask[t],
             exp_kill[t],
             exp_clear[t]
             ));
      end
    end
    for (int b = 0; b < NUM_BR_ALU; b++) begin
      if (resolve[b].valid !== reported[b]) fail($sformatf("%s: resolve %0d valid", what, b));
      if (reported[b] && (resolve[b].rob_idx !== result[b].rob_idx ||
                          resolve[b].br_tag !== result[b].br_tag ||
                          resolve[b].mispredict !== result[b].mispredict ||
                          resolve[b].taken !== result[b].taken ||
                          resolve[b].next_pc !== result[b].next_pc ||
                          resolve[b].thread !== 1'(thread[b]))) begin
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
    value.thread     = 1'b0;
    return value;
  endfunction

  thread_vec_t last_flush;

  function automatic br_result_t thread_result(int thread, int tag, logic mispredict,
                                               br_mask_t mask);
    br_result_t value = make_result(tag, mispredict, mask);
    value.thread = 1'(thread);
    return value;
  endfunction

  function automatic void mask_expect(int thread, br_mask_t kill, br_mask_t clear, string what);
    if (NUM_THREADS < 2) return;
    if (thread_kill_mask[thread] !== kill || thread_clear_mask[thread] !== clear) begin
      fail($sformatf(
           "%s: thread %0d masks %h %h",
           what,
           thread,
           thread_kill_mask[thread],
           thread_clear_mask[thread]
           ));
    end
  endfunction

  // Two threads in one cycle, and a flush of one thread beside the other's kill and clear.
  // The explicit values below stand beside the model for the two-thread build.
  task automatic test_threads();
    @(negedge clk);
    idle_inputs();
    result[0] = thread_result(0, 2, 1'b1, 16'h0000);
    result[1] = thread_result(1, 5, 1'b1, 16'h0000);
    branch_expect("two threads mispredict");
    mask_expect(0, 16'h0004, 16'h0000, "two threads mispredict");
    mask_expect(1, 16'h0020, 16'h0000, "two threads mispredict");

    // The ordering rule never crosses threads, even where a mask names the other's tag
    @(negedge clk);
    idle_inputs();
    result[0] = thread_result(0, 2, 1'b1, 16'h0000);
    result[1] = thread_result(1, 5, 1'b1, 16'h0004);
    branch_expect("two threads mispredict, one mask names the other tag");
    if (NUM_THREADS > 1 && (resolve[0].valid !== 1'b1 || resolve[1].valid !== 1'b1)) begin
      fail("two threads' mispredicts not both reported");
    end

    @(negedge clk);
    idle_inputs();
    result[0] = thread_result(1, 12, 1'b1, 16'h0000);
    result[1] = thread_result(0, 13, 1'b0, 16'h1000);
    branch_expect("one mispredict each");
    mask_expect(0, 16'h0000, 16'h2000, "one mispredict each");
    mask_expect(1, 16'h1000, 16'h0000, "one mispredict each");

    @(negedge clk);
    idle_inputs();
    result[0] = thread_result(1, 3, 1'b1, 16'h0000);
    result[1] = thread_result(1, 8, 1'b1, 16'h0008);
    branch_expect("same thread, younger on the older's wrong path");
    mask_expect(1, 16'h0008, 16'h0000, "same thread, younger on the older's wrong path");

    // With one thread there is no other thread to keep
    for (int flushed = 0; flushed < NUM_THREADS && NUM_THREADS > 1; flushed++) begin
      int other = 1 - flushed;

      // Request cycle f: the flush is not yet registered here, so both threads' bits stand.
      // The cluster mutes the flushed thread's own bits in f.
      @(negedge clk);
      idle_inputs();
      result[0] = thread_result(other, 6, 1'b1, 16'h0000);
      result[1] = thread_result(flushed, 1, 1'b0, 16'h0000);
      branch_expect($sformatf("thread %0d flush, cycle f", flushed));
      mask_expect(other, 16'h0040, 16'h0000, "flush, cycle f");
      mask_expect(flushed, 16'h0000, 16'h0002, "flush, cycle f");

      // f+1: the flushed thread's branch is dropped, the other's kill and clear stand
      @(negedge clk);
      idle_inputs();
      rob_all_flush[flushed] = 1'b1;
      result[0] = thread_result(flushed, 4, 1'b1, 16'h0000);
      result[1] = thread_result(other, 7, 1'b0, 16'h0000);
      branch_expect($sformatf("thread %0d flush, cycle f+1, one each", flushed));
      mask_expect(flushed, 16'h0000, 16'h0000, "flush, cycle f+1");
      mask_expect(other, 16'h0000, 16'h0080, "flush, cycle f+1");

      // f+2: only the other thread resolves
      @(negedge clk);
      idle_inputs();
      result[0] = thread_result(other, 10, 1'b1, 16'h0000);
      result[1] = thread_result(other, 11, 1'b0, 16'h0000);
      branch_expect($sformatf("thread %0d flush, cycle f+2", flushed));
      mask_expect(other, 16'h0400, 16'h0800, "flush, cycle f+2");
      mask_expect(flushed, 16'h0000, 16'h0000, "flush, cycle f+2");

      // A second flush of the same thread, with the other thread's kill and clear in f+1
      @(negedge clk);
      idle_inputs();
      rob_all_flush[flushed] = 1'b1;
      result[0] = thread_result(other, 14, 1'b1, 16'h0000);
      result[1] = thread_result(other, 15, 1'b0, 16'h0000);
      branch_expect($sformatf("thread %0d flush, other thread kills and clears", flushed));
      mask_expect(other, 16'h4000, 16'h8000, "flush, other thread kills and clears");

      @(negedge clk);
      idle_inputs();
      branch_expect("idle after a flush");
    end

    // A flush of both threads drops everything
    @(negedge clk);
    idle_inputs();
    rob_all_flush = '1;
    result[0] = thread_result(0, 9, 1'b1, 16'h0000);
    result[1] = thread_result(NUM_THREADS - 1, 2, 1'b0, 16'h0000);
    branch_expect("both threads flushed");
    if (kill_mask !== '0 || clear_mask !== '0) fail("full flush did not win");
    @(negedge clk);
    idle_inputs();
  endtask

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
    rob_all_flush = '1;
    branch_expect("flush");
    if (kill_mask !== '0 || clear_mask !== '0) fail("flush did not win");
    last_flush = rob_all_flush;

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
      // A flushed thread has no branch left in EX in the cycle after its flush
      for (int b = 0; b < NUM_BR_ALU; b++) begin
        result[b].thread = 1'($urandom());
        if (last_flush[model_thread(result[b].thread)]) result[b].valid = 1'b0;
      end
      cancel = ($urandom_range(3) == 0) ? shadow_t'($urandom()) : '0;
      for (int t = 0; t < NUM_THREADS; t++) rob_all_flush[t] = ($urandom_range(9) == 0);
      last_flush = rob_all_flush;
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
  // Counters, sticky status and the first-error log as the register document describes
  // them. The model runs on every clock edge from the inputs of that cycle. An event is held
  // for one cycle and applied at the end of the next, together with that cycle's APB write.
  int                exp_corr;
  int                exp_uncorr;
  int                exp_parity;
  int                exp_fp_corr;
  int                exp_fp_uncorr;
  logic       [ 3:0] exp_status;
  logic       [ 3:0] exp_ctrl;
  reserve_t          exp_reserve;
  logic              exp_logged;
  logic       [31:0] exp_log_info;
  logic       [31:0] exp_log_data;
  err_event_t        staged_events[NUM_PARTS+2];
  logic              irq_checking;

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

  function automatic void model_reset();
    exp_corr     = 0;
    exp_fp_corr  = 0;
    exp_fp_uncorr = 0;
    exp_uncorr   = 0;
    exp_parity   = 0;
    exp_status   = '0;
    exp_ctrl     = '0;
    exp_reserve  = '0;
    exp_logged   = 1'b0;
    exp_log_info = '0;
    exp_log_data = '0;
    foreach (staged_events[e]) staged_events[e] = '0;
  endfunction

  // The APB write of the cycle, applied before the events of the same edge
  function automatic void model_write();
    if (!(psel && penable && pwrite && pready)) return;
    case (paddr)
      REG_CTRL: begin
        exp_ctrl = pwdata[3:0];
        if (NUM_THREADS > 1) exp_reserve = pwdata[CTRL_RESERVE+:RESERVE_W];
      end
      REG_STATUS: begin
        exp_status = exp_status & ~pwdata[3:0];
        if (pwdata[STATUS_LOGGED]) exp_logged = 1'b0;
      end
      REG_CNT_CORR: exp_corr = 0;
      REG_CNT_UNCORR: exp_uncorr = 0;
      REG_CNT_PARITY: exp_parity = 0;
      REG_CNT_FP_CORR: exp_fp_corr = 0;
      REG_CNT_FP_UNCORR: exp_fp_uncorr = 0;
      REG_LOG_CLEAR: if (pwdata[0]) exp_logged = 1'b0;
      default: ;
    endcase
  endfunction

  // Every single-bit source counts as corrected whatever the event's kind, in the counter
  // of its register's file. The kind counts double-bit and parity errors, an uncorrectable
  // one in the file of the logged register, and the lowest port is logged ahead of the
  // scrubs, the integer file's scrub first.
  function automatic void model_events(err_event_t events[NUM_PARTS+2]);
    logic logged_now = 1'b0;
    for (int e = 0; e < NUM_PARTS + 2; e++) begin
      err_event_t event_now = events[e];
      if (!event_now.valid) continue;
      exp_status[kind_bit(event_now.kind)] = 1'b1;
      case (event_now.kind)
        ERR_ECC_DOUBLE, ERR_SCRUB_DOUBLE: begin
          if (tag_is_fp(event_now.tag)) exp_fp_uncorr = saturate(exp_fp_uncorr + 1);
          else exp_uncorr = saturate(exp_uncorr + 1);
        end
        ERR_PARITY: exp_parity = saturate(exp_parity + 1);
        default: ;
      endcase
      for (int source = 0; source < MAX_SRC; source++) begin
        if (event_now.single_valid[source]) begin
          if (tag_is_fp(event_now.single_tag[source])) exp_fp_corr = saturate(exp_fp_corr + 1);
          else exp_corr = saturate(exp_corr + 1);
          exp_status[kind_bit(ERR_ECC_SINGLE)] = 1'b1;
        end
      end
      if (!exp_logged && !logged_now) begin
        logged_now = 1'b1;
        exp_log_info = {
          1'b1,
          6'd0,
          1'(model_thread(event_now.thread)),
          8'(event_now.rob_idx),
          3'd0,
          5'(event_now.idx),
          4'(event_now.part),
          1'b0,
          3'(event_now.kind)
        };
        exp_log_data = {
          15'd0, tag_is_fp(event_now.tag), 8'(event_now.syndrome), 8'(tag_idx(event_now.tag))
        };
      end
    end
    if (logged_now) exp_logged = 1'b1;
  endfunction

  function automatic void stage_inputs();
    for (int e = 0; e < NUM_PARTS; e++) staged_events[e] = err[e];
    staged_events[NUM_PARTS] = '0;
    staged_events[NUM_PARTS].valid = scrub_done.valid && scrub_done.result == SCRUB_DOUBLE;
    staged_events[NUM_PARTS].kind = ERR_SCRUB_DOUBLE;
    staged_events[NUM_PARTS].tag = scrub_done.tag;
    staged_events[NUM_PARTS].syndrome = scrub_done.syndrome;
    staged_events[NUM_PARTS+1] = '0;
    staged_events[NUM_PARTS+1].valid = fp_scrub_done.valid && fp_scrub_done.result == SCRUB_DOUBLE;
    staged_events[NUM_PARTS+1].kind = ERR_SCRUB_DOUBLE;
    staged_events[NUM_PARTS+1].tag = fp_scrub_done.tag;
    staged_events[NUM_PARTS+1].syndrome = fp_scrub_done.syndrome;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      model_write();
      model_events(staged_events);
      stage_inputs();
    end
  end

  // The interrupt and the reserve follow the registers in every cycle
  always @(negedge clk) begin
    if (rst_n && irq_checking && irq !== |(exp_status & exp_ctrl)) begin
      fail($sformatf("irq %b, expected %b", irq, |(exp_status & exp_ctrl)));
    end
    if (rst_n && reserve !== exp_reserve) begin
      fail($sformatf("reserve %h, expected %h", reserve, exp_reserve));
    end
  end

  task automatic check_registers(string what);
    read_expect(REG_ID, ID_VALUE, what);
    read_expect(REG_CTRL, 32'(exp_ctrl) | (32'(exp_reserve) << CTRL_RESERVE), what);
    read_expect(REG_STATUS, 32'(exp_status) | (32'(exp_logged) << STATUS_LOGGED), what);
    read_expect(REG_CNT_CORR, 32'(exp_corr), what);
    read_expect(REG_CNT_UNCORR, 32'(exp_uncorr), what);
    read_expect(REG_CNT_PARITY, 32'(exp_parity), what);
    read_expect(REG_CNT_FP_CORR, 32'(exp_fp_corr), what);
    read_expect(REG_CNT_FP_UNCORR, 32'(exp_fp_uncorr), what);
    read_expect(REG_LOG_CLEAR, 32'h0, what);
    read_expect(REG_LOG_INFO, exp_logged ? exp_log_info : 32'h0, what);
    read_expect(REG_LOG_DATA, exp_logged ? exp_log_data : 32'h0, what);
  endtask

  // Register sources of a port, each of which can be named as a single-bit register
  function automatic int port_sources(int port);
    if (port == PART_FP) return 3;
    return (port < NUM_ALU || port == PART_MDU) ? 2 : 1;
  endfunction

  // A register of either file, never integer register 0. Ports other than the
  // store-data and FP ports read only integer registers.
  function automatic preg_t random_tag(int port);
    logic fp;
    fp = (port == PART_FP || port == PART_STD || port < 0) && $urandom_range(1);
    return fp ? fp_tag(preg_idx_t'($urandom_range(NUM_FP_PREGS - 1))) :
        int_tag(preg_idx_t'($urandom_range(1, NUM_PREGS - 1)));
  endfunction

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
    value.tag = (value.kind == ERR_PARITY) ? '0 : random_tag(port);
    value.syndrome = (value.kind == ERR_PARITY) ? '0 : ecc_t'($urandom());
    value.rob_idx = rob_idx_t'($urandom());
    value.thread = 1'($urandom());
    value.single_valid = MAX_SRC'($urandom());
    for (int source = port_sources(port); source < MAX_SRC; source++) begin
      value.single_valid[source] = 1'b0;
    end
    if (value.kind == ERR_ECC_SINGLE && value.single_valid == '0) value.single_valid[0] = 1'b1;
    value.replay = (value.kind == ERR_ECC_SINGLE) && $urandom_range(1);
    for (int source = 0; source < MAX_SRC; source++) begin
      value.single_tag[source] = random_tag(port);
      value.single_syndrome[source] = ecc_t'($urandom());
    end
    return value;
  endfunction

  // Gives an event another kind, with the fields that kind must have
  function automatic err_event_t with_kind(err_event_t value, err_kind_e kind);
    value.kind = kind;
    if (kind == ERR_PARITY) begin
      value.tag = '0;
      value.syndrome = '0;
    end else if (value.tag == '0) begin
      value.tag = random_tag(int'(value.part));
    end
    if (kind == ERR_ECC_SINGLE && value.single_valid == '0) value.single_valid[0] = 1'b1;
    value.replay = value.replay && kind == ERR_ECC_SINGLE;
    return value;
  endfunction

  // Drives one cycle of events
  task automatic inject(err_event_t events[NUM_PARTS], scrub_done_t scrub,
                        scrub_done_t fp_scrub = '0);
    @(negedge clk);
    for (int e = 0; e < NUM_PARTS; e++) err[e] = events[e];
    scrub_done = scrub;
    fp_scrub_done = fp_scrub;
    @(negedge clk);
    err = '0;
    scrub_done = '0;
    fp_scrub_done = '0;
  endtask

  // An APB write whose access cycle meets the registered copy of the events given, which
  // are driven in the setup cycle
  task automatic write_meets_events(logic [11:0] addr, logic [31:0] data,
                                    err_event_t events[NUM_PARTS]);
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = addr;
    pwdata = data;
    for (int e = 0; e < NUM_PARTS; e++) err[e] = events[e];
    @(negedge clk);
    penable = 1'b1;
    err = '0;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  // TIMING
  // An event driven in cycle X (the cycle after the execute cycle E of its micro-op, or the
  // write cycle of a scrub) updates the registers at the end of X + 1. A read whose access
  // cycle is X + 1 still sees the old value, one in X + 2 the new one, and cls_irq rises in
  // X + 2. Each case runs twice, once for each read.
  task automatic lag_case(err_event_t event_now, int port, scrub_done_t scrub, logic [11:0] addr,
                          int status_bit, string what);
    logic [31:0] data;
    logic [31:0] old_value;
    logic [31:0] new_value;
    for (int access = 1; access <= 2; access ++) begin
      apb_write(REG_STATUS, 32'h0000_010f);
      apb_write(REG_CNT_CORR, 32'h0);
      apb_write(REG_CNT_UNCORR, 32'h0);
      apb_write(REG_CNT_PARITY, 32'h0);
      apb_write(REG_CTRL, 32'h1 << status_bit);
      repeat (2) @(negedge clk);
      old_value = 32'h0;  // every register of the case was cleared above
      @(negedge clk);
      if (port >= 0) err[port] = event_now;
      scrub_done = scrub;
      if (access == 1) begin
        psel  = 1'b1;
        paddr = addr;
      end
      #1;
      if (irq !== 1'b0) fail($sformatf("%s: irq in the event cycle", what));
      @(negedge clk);
      err = '0;
      scrub_done = '0;
      if (access == 1) penable = 1'b1;
      else begin
        psel  = 1'b1;
        paddr = addr;
      end
      #1;
      if (irq !== 1'b0) fail($sformatf("%s: irq in the cycle after the event", what));
      if (access == 1) data = prdata;
      @(negedge clk);
      if (access == 2) penable = 1'b1;
      #1;
      if (irq !== 1'b1) fail($sformatf("%s: no irq two cycles after the event", what));
      if (access == 2) data = prdata;
      new_value = (addr == REG_STATUS) ? (32'(exp_status) | (32'(exp_logged) << STATUS_LOGGED)) :
          (addr == REG_CNT_CORR) ? 32'(exp_corr) : (addr == REG_CNT_UNCORR) ? 32'(exp_uncorr) :
          32'(exp_parity);
      if (new_value == old_value)
        fail($sformatf("%s: the event changed nothing in the model", what));
      if (data !== ((access == 1) ? old_value : new_value)) begin
        fail($sformatf(
             "%s: read with access in X + %0d gives %h, expected %h",
             what,
             access,
             data,
             (access == 1) ? old_value : new_value
             ));
      end
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
    end
    apb_write(REG_CTRL, 32'h0);
  endtask

  task automatic test_timing();
    err_event_t  event_now;
    scrub_done_t scrub;
    scrub = '0;

    event_now = random_event(1);
    event_now = with_kind(event_now, ERR_ECC_SINGLE);
    event_now.single_valid = 2'b01;
    lag_case(event_now, 1, scrub, REG_CNT_CORR, 0, "single-bit, counter");
    lag_case(event_now, 1, scrub, REG_STATUS, 0, "single-bit, status");

    event_now = random_event(PART_MDU);
    event_now = with_kind(event_now, ERR_ECC_DOUBLE);
    event_now.single_valid = 2'b00;
    lag_case(event_now, PART_MDU, scrub, REG_CNT_UNCORR, 1, "double-bit, counter");
    lag_case(event_now, PART_MDU, scrub, REG_STATUS, 1, "double-bit, status");

    event_now = random_event(PART_STD);
    event_now = with_kind(event_now, ERR_PARITY);
    event_now.single_valid = 2'b00;
    lag_case(event_now, PART_STD, scrub, REG_CNT_PARITY, 2, "parity, counter");
    lag_case(event_now, PART_STD, scrub, REG_STATUS, 2, "parity, status");

    event_now = '0;
    scrub = '{valid: 1'b1, tag: preg_t'(91), result: SCRUB_DOUBLE, syndrome: 8'h5a};
    lag_case(event_now, -1, scrub, REG_CNT_UNCORR, 3, "scrub double, counter");
    lag_case(event_now, -1, scrub, REG_STATUS, 3, "scrub double, status");
  endtask

  // Reserve field of CTRL beside the interrupt enables
  task automatic test_reserve();
    logic [31:0] data;
    check_registers("reserve after reset");
    if (reserve !== '0) fail("reserve not zero after reset");

    apb_write(REG_CTRL, 32'h0000_1f05);
    check_registers("reserve all ones");
    if (NUM_THREADS > 1 && reserve !== reserve_t'(5'h1f)) fail("reserve port after write");

    apb_write(REG_CTRL, 32'hffff_e0ff);
    check_registers("reserve zero beside set neighbours");

    for (int value = 1; value < (1 << RESERVE_W); value = value * 2 + 1) begin
      apb_write(REG_CTRL, 32'(value) << CTRL_RESERVE);
      apb_read(REG_CTRL, data);
      if (data !== ((NUM_THREADS > 1) ? 32'(value) << CTRL_RESERVE : 32'h0)) begin
        fail($sformatf("reserve %0d reads back %h", value, data));
      end
    end
    apb_write(REG_CTRL, 32'h0);
    check_registers("reserve off");
  endtask

  // The log keeps the thread of the first error, and a scrub logs thread 0
  task automatic test_log_thread();
    err_event_t events[NUM_PARTS];
    scrub_done_t scrub;
    logic [31:0] data;

    for (int e = 0; e < NUM_PARTS; e++) events[e] = '0;
    scrub = '0;
    apb_write(REG_LOG_CLEAR, 32'h1);
    events[3] = random_event(3);
    events[3].thread = 1'b1;
    inject(events, scrub);
    check_registers("thread 1 logged");
    apb_read(REG_LOG_INFO, data);
    if (data[LOG_THREAD] !== ((NUM_THREADS > 1) ? 1'b1 : 1'b0)) fail("logged thread of port 3");

    apb_write(REG_LOG_CLEAR, 32'h1);
    events[3] = '0;
    events[1] = random_event(1);
    events[1].thread = 1'b0;
    events[4] = random_event(4);
    events[4].thread = 1'b1;
    inject(events, scrub);
    check_registers("thread of the lower port logged");
    apb_read(REG_LOG_INFO, data);
    if (data[LOG_THREAD] !== 1'b0) fail("logged thread of port 1");

    apb_write(REG_LOG_CLEAR, 32'h1);
    for (int e = 0; e < NUM_PARTS; e++) events[e] = '0;
    scrub = '{valid: 1'b1, tag: preg_t'(40), result: SCRUB_DOUBLE, syndrome: 8'h66};
    inject(events, scrub);
    check_registers("scrub logs thread 0");
    apb_read(REG_LOG_INFO, data);
    if (data[LOG_THREAD] !== 1'b0) fail("logged thread of a scrub");
    apb_write(REG_LOG_CLEAR, 32'h1);
  endtask

  task automatic test_registers();
    err_event_t events[NUM_PARTS];
    scrub_done_t scrub;
    logic [31:0] data;

    check_registers("after reset");

    // Writes to read-only registers change nothing
    apb_write(REG_ID, 32'hffff_ffff);
    apb_write(REG_LOG_INFO, 32'hffff_ffff);
    apb_write(REG_LOG_DATA, 32'hffff_ffff);

    // Control keeps only its enable bits
    apb_write(REG_CTRL, 32'hffff_fff5);
    check_registers("control");

    // One error of each kind, the first one logged
    for (int e = 0; e < NUM_PARTS; e++) events[e] = '0;
    scrub = '0;
    events[5] = random_event(5);
    events[5] = with_kind(events[5], ERR_ECC_SINGLE);
    inject(events, scrub);
    check_registers("single");
    events[5] = '0;
    events[2] = random_event(2);
    events[2] = with_kind(events[2], ERR_ECC_DOUBLE);
    inject(events, scrub);
    events[2] = '0;
    events[PART_STD] = random_event(PART_STD);
    events[PART_STD] = with_kind(events[PART_STD], ERR_PARITY);
    inject(events, scrub);
    events[PART_STD] = '0;
    scrub = '{valid: 1'b1, tag: preg_t'(77), result: SCRUB_DOUBLE, syndrome: 8'h3c};
    inject(events, scrub);
    scrub = '{valid: 1'b1, tag: preg_t'(78), result: SCRUB_CORRECTED, syndrome: 8'h07};
    inject(events, scrub);
    scrub = '0;
    check_registers("every kind");

    // W1C on one status bit, then on the log
    apb_write(REG_STATUS, 32'h0000_0002);
    check_registers("status clear");
    apb_write(REG_STATUS, 32'h1 << STATUS_LOGGED);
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
    for (int e = 0; e < NUM_PARTS; e++) events[e] = '0;
    inject(events, scrub);
    check_registers("scrub double logged");
    if (exp_log_info[2:0] != 3'(ERR_SCRUB_DOUBLE)) fail("scrub double not the one logged");

    // Two registers on each of two ports: four counted, the lower port logged
    apb_write(REG_LOG_CLEAR, 32'h1);
    apb_write(REG_CNT_CORR, 32'h0);
    for (int e = 0; e < NUM_PARTS; e++) events[e] = '0;
    scrub = '0;
    foreach (events[e]) begin
      if (e == 1 || e == PART_MDU) begin
        events[e] = random_event(e);
        events[e] = with_kind(events[e], ERR_ECC_SINGLE);
        events[e].single_valid = 2'b11;
      end
    end
    inject(events, scrub);
    check_registers("two registers on two ports");
    if (exp_corr != 4) fail("two registers on two ports: model count");

    // Single-bit registers beside a double-bit or a parity error count as corrected and set
    // the correctable status bit beside the event's own kind. A parity error with two
    // single-bit sources adds two.
    apb_write(REG_STATUS, 32'h0000_010f);
    apb_write(REG_CNT_CORR, 32'h0);
    for (int e = 0; e < NUM_PARTS; e++) events[e] = '0;
    events[0] = random_event(0);
    events[0] = with_kind(events[0], ERR_ECC_DOUBLE);
    events[0].single_valid = 2'b10;
    inject(events, scrub);
    check_registers("single-bit register beside a double-bit error");
    if (exp_status != 4'b0011 || exp_corr != 1) fail("beside a double-bit error: model");
    apb_write(REG_STATUS, 32'h0000_010f);
    apb_write(REG_CNT_CORR, 32'h0);
    events[0] = random_event(0);
    events[0] = with_kind(events[0], ERR_PARITY);
    events[0].single_valid = 2'b11;
    inject(events, scrub);
    check_registers("parity with two single-bit sources");
    if (exp_status != 4'b0101 || exp_corr != 2) fail("parity with two sources: model");
    events[0] = '0;
    events[PART_STD] = random_event(PART_STD);
    events[PART_STD] = with_kind(events[PART_STD], ERR_PARITY);
    events[PART_STD].single_valid = 2'b01;
    events[PART_MDU] = random_event(PART_MDU);
    events[PART_MDU] = with_kind(events[PART_MDU], ERR_ECC_DOUBLE);
    events[PART_MDU].single_valid = 2'b01;
    inject(events, scrub);
    check_registers("single-bit registers beside a parity and a double-bit error");

    // A corrected-path flip without replay is counted like any other
    apb_write(REG_CNT_CORR, 32'h0);
    for (int e = 0; e < NUM_PARTS; e++) events[e] = '0;
    events[2] = random_event(2);
    events[2] = with_kind(events[2], ERR_ECC_SINGLE);
    events[2].replay = 1'b0;
    events[2].single_valid = 2'b10;
    inject(events, scrub);
    check_registers("corrected-path flip");
    if (exp_corr != 1) fail("corrected-path flip: model count");

    // Clearing writes in the cycle the registered errors land: the new errors stand
    apb_write(REG_LOG_CLEAR, 32'h0);
    check_registers("log clear with bit 0 low");
    for (int e = 0; e < NUM_PARTS; e++) events[e] = '0;
    events[PART_AGU1] = random_event(PART_AGU1);
    events[PART_AGU1] = with_kind(events[PART_AGU1], ERR_ECC_SINGLE);
    write_meets_events(REG_STATUS, 32'h0000_010f, events);
    check_registers("status clear meets a new error");
    if (!exp_status[0] || !exp_logged) fail("status clear meets a new error: model");

    events[PART_AGU1] = '0;
    events[1] = random_event(1);
    events[1] = with_kind(events[1], ERR_ECC_SINGLE);
    events[1].single_valid = 2'b11;
    events[4] = random_event(4);
    events[4] = with_kind(events[4], ERR_ECC_SINGLE);
    events[4].single_valid = 2'b01;
    write_meets_events(REG_CNT_CORR, 32'h1234_5678, events);
    check_registers("counter clear meets new errors");
    if (exp_corr != 3) fail("counter clear meets new errors: model");

    write_meets_events(REG_LOG_CLEAR, 32'h1, events);
    check_registers("log clear meets new errors");

    // Any write clears a counter
    apb_write(REG_CNT_UNCORR, 32'h0);
    apb_write(REG_CNT_PARITY, 32'hdead_beef);
    check_registers("counter clear");

    // Interrupt follows status and control
    apb_write(REG_CTRL, 32'h0);
    check_registers("interrupt off");
    apb_write(REG_CTRL, 32'h8);
    check_registers("interrupt on");
    apb_write(REG_STATUS, 32'h8);
    check_registers("interrupt cleared");

    // Unmapped and unaligned addresses answer with an error and change nothing
    for (int n = 0; n < 6; n++) begin
      logic [11:0] addr;
      case (n)
        0: addr = 12'h02c;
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

    // Saturation: events every cycle until every counter is full
    for (int e = 0; e < NUM_PARTS; e++) events[e] = random_event(e);
    scrub = '{valid: 1'b1, tag: preg_t'(3), result: SCRUB_DOUBLE, syndrome: 8'h11};
    @(negedge clk);
    for (int n = 0; n < 3 * COUNT_MAX / NUM_PARTS + 400; n++) begin
      for (int e = 0; e < NUM_PARTS; e++) begin
        err_kind_e kind;
        kind = (n % 3 == 0) ? ERR_ECC_SINGLE : (n % 3 == 1) ? ERR_PARITY : ERR_ECC_DOUBLE;
        err[e] = with_kind(events[e], kind);
        err[e].single_valid[0] = 1'b1;
      end
      scrub_done = scrub;
      @(negedge clk);
    end
    err = '0;
    scrub_done = '0;
    @(negedge clk);
    if (exp_corr != COUNT_MAX || exp_uncorr != COUNT_MAX || exp_parity != COUNT_MAX) begin
      fail("saturation run too short");
    end
    check_registers("saturated");

    // One more event at saturation leaves the counters full
    for (int e = 0; e < NUM_PARTS; e++) events[e] = '0;
    events[0] = random_event(0);
    events[0] = with_kind(events[0], ERR_PARITY);
    events[0].single_valid = 2'b11;
    events[PART_MDU] = random_event(PART_MDU);
    events[PART_MDU] = with_kind(events[PART_MDU], ERR_ECC_DOUBLE);
    inject(events, '0);
    check_registers("event at saturation");
    if (exp_corr != COUNT_MAX || exp_uncorr != COUNT_MAX || exp_parity != COUNT_MAX) begin
      fail("event at saturation: model");
    end
    write_meets_events(REG_CNT_PARITY, 32'h0, events);
    check_registers("clear at saturation meets an event");
    if (exp_parity != 1) fail("clear at saturation meets an event: model");
    apb_write(REG_CNT_CORR, 32'h0);
    check_registers("cleared after saturation");
  endtask

  // Errors of the FP file count in its own counters, and the log names the file
  task automatic test_fp_file();
    err_event_t  events[NUM_PARTS];
    scrub_done_t scrub;
    scrub_done_t fp_scrub;
    logic [31:0] data;

    apb_write(REG_LOG_CLEAR, 32'h1);
    apb_write(REG_STATUS, 32'h0000_010f);
    apb_write(REG_CNT_CORR, 32'h0);
    apb_write(REG_CNT_FP_CORR, 32'h0);
    for (int e = 0; e < NUM_PARTS; e++) events[e] = '0;
    scrub = '0;
    fp_scrub = '0;

    // Three single-bit sources of one FP op, the first an integer register
    events[PART_FP] = random_event(PART_FP);
    events[PART_FP] = with_kind(events[PART_FP], ERR_ECC_SINGLE);
    events[PART_FP].single_valid = 3'b111;
    events[PART_FP].single_tag[0] = int_tag(preg_idx_t'(5));
    events[PART_FP].single_tag[1] = fp_tag(preg_idx_t'(5));
    events[PART_FP].single_tag[2] = fp_tag(preg_idx_t'(0));
    events[PART_FP].tag = fp_tag(preg_idx_t'(5));
    inject(events, scrub);
    check_registers("three sources of an FP op");
    if (exp_fp_corr != 2 || exp_corr != 1) fail("three sources of an FP op: model count");
    apb_read(REG_LOG_INFO, data);
    if (data[7:4] !== 4'(PART_FP)) fail("FP port not logged as its partition");
    apb_read(REG_LOG_DATA, data);
    if (data[LOG_FP] !== 1'b1 || data[7:0] !== 8'd5) fail("FP register not named in the log");

    // A double-bit error of each file, and both scrub engines in one cycle
    apb_write(REG_LOG_CLEAR, 32'h1);
    events[PART_FP] = with_kind(random_event(PART_FP), ERR_ECC_DOUBLE);
    events[PART_FP].single_valid = '0;
    events[PART_FP].tag = fp_tag(preg_idx_t'(NUM_FP_PREGS - 1));
    events[0] = with_kind(random_event(0), ERR_ECC_DOUBLE);
    events[0].single_valid = '0;
    inject(events, scrub);
    check_registers("double-bit error in each file");
    for (int e = 0; e < NUM_PARTS; e++) events[e] = '0;
    scrub = '{valid: 1'b1, tag: int_tag(preg_idx_t'(9)), result: SCRUB_DOUBLE, syndrome: 8'h21};
    fp_scrub = '{valid: 1'b1, tag: fp_tag(preg_idx_t'(9)), result: SCRUB_DOUBLE, syndrome: 8'h42};
    apb_write(REG_LOG_CLEAR, 32'h1);
    inject(events, scrub, fp_scrub);
    check_registers("both scrub engines");
    apb_read(REG_LOG_DATA, data);
    if (data[LOG_FP] !== 1'b0) fail("integer scrub not logged ahead of the FP scrub");

    // The FP scrub alone
    apb_write(REG_LOG_CLEAR, 32'h1);
    inject(events, '0, fp_scrub);
    check_registers("FP scrub alone");
    apb_read(REG_LOG_DATA, data);
    if (data !== 32'h0001_4209) fail($sformatf("FP scrub log data %h", data));

    // Clears of the FP counters
    apb_write(REG_CNT_FP_CORR, 32'h0);
    apb_write(REG_CNT_FP_UNCORR, 32'h5);
    check_registers("FP counters cleared");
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
  endtask

  // Reset lands while an event sits in the register stage, so nothing of it may survive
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
    @(negedge clk);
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
    irq_checking = 1'b1;
    apply_reset(3);

    test_branches();
    test_threads();
    test_reserve();
    test_log_thread();
    test_registers();
    test_fp_file();
    test_timing();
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
