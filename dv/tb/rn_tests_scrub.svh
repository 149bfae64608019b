// ERROR REGISTER TIMING AND SCRUB TESTS
// Scrub requests and ends and register-file writes are taken from the
// wiring of the top, by register, to place and confirm the cases below.
class rn_test_scrub_base extends rn_test_corr_base;
  localparam logic [APB_ADDR_W-1:0] CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] CNT_PARITY = 12'h014;
  localparam logic [APB_ADDR_W-1:0] LOG_CLEAR = 12'h018;
  localparam logic [APB_ADDR_W-1:0] LOG_INFO = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] LOG_DATA = 12'h020;

  int taken_at[int][$];
  int done_at[int][$];
  scrub_result_e done_result[int][$];
  int written_at[int][$];
  int parity;

  function new(rn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    knobs.allow_mcheck = 1'b1;
    knobs.allow_irq = 1'b1;
  endfunction

  virtual task run();
    if (!env.backdoor.has_scrub_probes()) begin
      book.error("this testbench has no scrub or write-port probes");
      return;
    end
    super.run();
  endtask

  // PROBES
  virtual function void cycle_hook(int cycle);
    scrub_req_t  taken;
    scrub_done_t done;
    super.cycle_hook(cycle);
    if (env.in_reset) return;
    taken = env.backdoor.scrub_taken();
    done  = env.backdoor.scrub_done();
    if (taken.valid === 1'b1) taken_at[int'(taken.tag)].push_back(cycle);
    if (done.valid === 1'b1) begin
      done_at[int'(done.tag)].push_back(cycle);
      done_result[int'(done.tag)].push_back(done.result);
    end
    for (int port = 0; port < NUM_WR; port++) begin
      wb_t write = env.backdoor.prf_write(port);
      if (write.valid === 1'b1) written_at[int'(write.tag)].push_back(cycle);
    end
  endfunction

  // The word read in the hook of a cycle holds the writes of that cycle, so
  // a scrub that corrects a word ends in the cycle the word comes back
  function void check_scrub_ends(rn_flip watched[$], string what);
    foreach (watched[i]) begin
      rn_flip flip = watched[i];
      scrub_result_e result;
      int scrub_done;
      if (!restored_at.exists(flip)) continue;
      scrub_done = scrub_end(flip.tag, restored_at[flip] - 64, result);
      if (scrub_done != restored_at[flip] || result != SCRUB_CORRECTED)
        book.error($sformatf("%s: register %0d is written back in cycle %0d, the scrub ends in %0d (%s)",
                             what, flip.tag, restored_at[flip], scrub_done, result.name()));
    end
  endfunction

  // First scrub end of a register after a cycle, -1 if none
  function int scrub_end(preg_t tag, int after, output scrub_result_e result);
    int cycles[$];
    result = SCRUB_CLEAN;
    if (!done_at.exists(int'(tag))) return -1;
    cycles = done_at[int'(tag)];
    foreach (cycles[i])
    if (cycles[i] > after) begin
      result = done_result[int'(tag)][i];
      return cycles[i];
    end
    return -1;
  endfunction

  function int scrub_start(preg_t tag, int after);
    int cycles[$];
    if (!taken_at.exists(int'(tag))) return -1;
    cycles = taken_at[int'(tag)];
    foreach (cycles[i]) if (cycles[i] > after) return cycles[i];
    return -1;
  endfunction

  function int write_after(preg_t tag, int after);
    int cycles[$];
    if (!written_at.exists(int'(tag))) return -1;
    cycles = written_at[int'(tag)];
    foreach (cycles[i]) if (cycles[i] > after) return cycles[i];
    return -1;
  endfunction

  // REGISTERS
  task clear_errors(logic [3:0] ctrl);
    apb_write(CNT_CORR, '0);
    apb_write(CNT_UNCORR, '0);
    apb_write(CNT_PARITY, '0);
    apb_write(STATUS, 32'h10F);
    apb_write(CTRL, 32'(ctrl));
    corrected = 0;
    uncorrected = 0;
    parity = 0;
  endtask

  task check_parity_count(string what);
    logic [APB_DATA_W-1:0] data;
    apb_read(CNT_PARITY, data);
    if (data != APB_DATA_W'(parity))
      book.error($sformatf("%s: CNT_PARITY %0d, expected %0d", what, data, parity));
  endtask

  function bit still_flipped(rn_flip flip);
    return flip.done && env.backdoor.read_prf(flip.tag) === (flip.old_word ^ flip.mask);
  endfunction

  // A flipped bit gives an odd syndrome, a check bit its own bit and two
  // bits an even nonzero one
  function string syndrome_fault(logic [WORD_W-1:0] mask, logic [7:0] syndrome);
    if ($countones(mask) == 1 && mask[WORD_W-1:XLEN] != '0) begin
      if (syndrome != mask[WORD_W-1:XLEN])
        return $sformatf("syndrome %h, expected %h", syndrome, mask[WORD_W-1:XLEN]);
    end else if ($countones(mask) == 1) begin
      if ($countones(syndrome) % 2 != 1) return $sformatf("syndrome %h is not odd", syndrome);
    end else if (syndrome == '0 || $countones(syndrome) % 2 != 0) begin
      return $sformatf("syndrome %h is not even and nonzero", syndrome);
    end
    return "";
  endfunction

  function int port_of(rn_uop uop);
    case (uop.op_class)
      CLASS_ALU: return uop.complete_channel;
      CLASS_MDU: return PART_MDU;
      CLASS_STD: return PART_STD;
      CLASS_FP:  return PART_FP;
      default:
      return uop.is_load() ? PART_AGU0 + uop.complete_channel - CMP_LD0
                           : PART_AGU0 + uop.complete_channel - CMP_STA0;
    endcase
  endfunction

  // Every field of a logged operand or payload error
  function void check_log_info(logic [APB_DATA_W-1:0] info, int kind, rn_uop uop, string what);
    if (info[31] !== 1'b1 || info[2:0] != kind[2:0]) begin
      book.error($sformatf("%s: LOG_INFO %h, expected valid and kind %0d", what, info, kind));
      return;
    end
    if (info[30:24] != '0 || info[15:13] != '0 || info[3])
      book.error($sformatf("%s: reserved bits set in LOG_INFO %h", what, info));
    if (uop == null || !uop.completed) return;
    if (info[7:4] != port_of(uop))
      book.error($sformatf("%s: LOG_INFO port %0d, expected %0d", what, info[7:4], port_of(uop)));
    if (info[12:8] >= part_entries(port_of(uop)))
      book.error($sformatf("%s: LOG_INFO entry %0d is past the partition", what, info[12:8]));
    if (info[23:16] != uop.fields.rob_idx)
      book.error($sformatf("%s: LOG_INFO ROB index %0d, expected %0d", what, info[23:16],
                           uop.fields.rob_idx));
  endfunction

  function void check_log_data(logic [APB_DATA_W-1:0] data, int kind, rn_flip flip, string what);
    string fault;
    if (kind == 3 || flip == null) begin
      if (data != '0) book.error($sformatf("%s: LOG_DATA %h for a parity error", what, data));
      return;
    end
    if (data[31:17] != '0 || data[7:0] != 8'(tag_idx(flip.tag)) || data[16] != tag_is_fp(flip.tag)) begin
      book.error($sformatf("%s: LOG_DATA %h, expected register %0d", what, data, flip.tag));
      return;
    end
    fault = syndrome_fault(flip.mask, data[15:8]);
    if (fault != "") book.error({what, ": ", fault});
  endfunction
endclass

// COUNTERS, STATUS, LOG AND INTERRUPT IN THE CYCLE AN ERROR SHOWS
// A branch finds each kind of error in its execute cycle E, two cycles
// after its first PC request, and each register is read with its access
// cycle in E + 1 to E + 4. The uncorrectable scrub read is placed by the
// scrub's end on the wiring, found by a first run of the same case.
class rn_test_ecc_count_timing extends rn_test_scrub_base;
  localparam string KIND_NAMES[4] = '{"single-bit", "double-bit", "parity", "scrub double-bit"};

  typedef enum int {
    IRQ_OFF,
    IRQ_ANCHOR,  // high from E + 3
    IRQ_SCRUB    // high from the cycle after the scrub end plus one
  } irq_mode_e;

  localparam int EVENT_LAG = 2;  // an error of execute cycle E is counted at the end of E + 2
  localparam int SCRUB_LAG = 1;  // a scrub result the cycle after its write

  irq_mode_e irq_mode = IRQ_OFF;
  preg_t scrub_tag;
  int irq_checks;
  int irq_rises;
  rn_instr second_item;  // the second flip of the scrub case
  rn_flip second_flip;
  logic [WORD_W-1:0] second_mask;

  function new(rn_env env);
    super.new(env);
    figure_name = "";
    for (int kind = 1; kind <= 3; kind++)
      for (int offset = 1; offset <= 4; offset++)
        must_reach($sformatf("%s error read in E + %0d", KIND_NAMES[kind-1], offset));
    must_reach("STATUS read one cycle after the uncorrectable scrub end");
    must_reach("STATUS read two cycles after the uncorrectable scrub end");
    must_reach("CNT_UNCORR read one cycle after the uncorrectable scrub end");
    must_reach("CNT_UNCORR read two cycles after the uncorrectable scrub end");
    must_reach("cls_irq rises in E + 3");
    must_reach("cls_irq rises two cycles after the uncorrectable scrub end");
  endfunction

  virtual function void cycle_hook(int cycle);
    bit expected;
    scrub_result_e result;
    int scrub_done;
    super.cycle_hook(cycle);

    // Second bit of the scrub case, in E, after the first read and before the scrub's
    if (second_item != null && anchor_cycle >= 0 && cycle == anchor_cycle + 2
        && second_flip == null) begin
      second_flip = new();
      second_flip.tag = uop_of(second_item).fields.src1_tag;
      second_flip.mask = second_mask;
      second_flip.old_word = env.backdoor.read_prf(second_flip.tag);
      env.backdoor.flip_prf_bits(second_flip.tag, second_mask);
      second_flip.done = 1'b1;
      scrub_tag = second_flip.tag;
    end

    if (irq_mode == IRQ_OFF || anchor_cycle < 0 || cycle < anchor_cycle) return;
    if (irq_mode == IRQ_ANCHOR) begin
      if (cycle > anchor_cycle + 12) return;
      expected = cycle >= anchor_cycle + 3 + EVENT_LAG;
      if (expected && cycle == anchor_cycle + 3 + EVENT_LAG && env.sample_irq === 1'b1)
        note_reached("cls_irq rises in E + 3");
    end else begin
      if (cycle > anchor_cycle + 60) return;
      scrub_done = scrub_end(scrub_tag, anchor_cycle, result);
      expected = scrub_done >= 0 && cycle >= scrub_done + SCRUB_LAG + 1;
      if (expected && cycle == scrub_done + SCRUB_LAG + 1 && env.sample_irq === 1'b1)
        note_reached("cls_irq rises two cycles after the uncorrectable scrub end");
    end
    irq_checks++;
    if (env.sample_irq !== expected) begin
      book.error($sformatf("cls_irq %0d in cycle S + %0d of a %s case, expected %0d",
                           env.sample_irq, cycle - anchor_cycle,
                           irq_mode == IRQ_ANCHOR ? "operand" : "scrub", expected));
    end
  endfunction

  // One register read with its access cycle in S + first and S + first + 2
  task kind_run(int kind, logic [APB_ADDR_W-1:0] addr, int first);
    rn_uop uop;
    rn_flip flip;
    logic [APB_ADDR_W-1:0] counter = kind == 1 ? CNT_CORR : (kind == 2 ? CNT_UNCORR : CNT_PARITY);
    clear_errors(4'(1 << (kind - 1)));
    irq_mode = IRQ_ANCHOR;
    timed_branch_error(kind, '{addr, addr}, '{first, first + 2}, uop, flip);
    irq_mode = IRQ_OFF;
    if (uop == null || !uop.completed || uop.mcheck != (kind != 1)) begin
      book.error($sformatf("%s case: the branch did not complete as expected", KIND_NAMES[kind-1]));
      return;
    end
    if (anchor_reads.size() != 2) begin
      book.error($sformatf("%s case: the timed reads were not placed", KIND_NAMES[kind-1]));
      return;
    end
    foreach (anchor_reads[i]) begin
      rn_apb_access access = anchor_reads[i];
      int offset = first + 2 * i;
      bit shown = offset >= 3 + EVENT_LAG;
      string what = $sformatf("%s error, %h read in E + %0d", KIND_NAMES[kind-1], addr, offset - 2);
      if (!access.done || access.done_cycle != anchor_cycle + offset) begin
        book.error({what, ": not made in that cycle"});
        continue;
      end
      note_reached($sformatf("%s error read in E + %0d", KIND_NAMES[kind-1], offset - 2));
      if (addr == STATUS) begin
        logic [APB_DATA_W-1:0] expected = shown ? (32'h100 | (32'h1 << (kind - 1))) : '0;
        if (access.rdata != expected)
          book.error($sformatf("%s: STATUS %h, expected %h", what, access.rdata, expected));
      end else if (addr == counter) begin
        if (access.rdata != 32'(shown))
          book.error($sformatf("%s: count %0d, expected %0d", what, access.rdata, shown));
      end else if (addr == LOG_INFO) begin
        if (!shown && access.rdata != '0)
          book.error($sformatf("%s: LOG_INFO %h before the error shows", what, access.rdata));
        else if (shown) check_log_info(access.rdata, kind, uop, what);
      end else begin
        if (!shown && access.rdata != '0)
          book.error($sformatf("%s: LOG_DATA %h before the error shows", what, access.rdata));
        else if (shown) check_log_data(access.rdata, kind, flip, what);
      end
    end
  endtask

  // A branch finds one flipped bit of source 1, a second bit flips in its
  // execute cycle, and the scrub read finds two. The corrected reissue
  // then finds two as well and counts one more uncorrectable error in its
  // own execute cycle E + 5. A first run with no reads finds the scrub end.
  task scrub_run(logic [APB_ADDR_W-1:0] addr, int first, output int scrub_offset);
    rn_instr item;
    rn_flip flip;
    rn_uop uop;
    scrub_result_e result;
    int scrub_done;
    int execute;
    logic [APB_ADDR_W-1:0] addrs[$];
    int offsets[$];
    scrub_offset = -1;
    clear_errors(4'h8);
    set_register(1, 64'h0000_0000_6000_0000);
    set_register(5, random_value());
    wait_idle();
    settle();
    item = branch(UOP_BNE, 5, 1, 1'b0);
    group_end();
    flip = flip_on(item, 1, single_mask());
    flip.restore_check = 1'b0;
    do second_mask = single_mask(); while (second_mask == flip.mask);
    second_item = item;
    second_flip = null;
    if (first > 0) begin
      addrs = '{addr, addr};
      offsets = '{first, first + 2};
    end
    anchor_on(item, addrs, offsets);
    irq_mode = IRQ_SCRUB;
    scrub_tag = '0;
    settle();
    wait_timed_reads();
    for (int i = 0; i < 40; i++) env.step();
    irq_mode = IRQ_OFF;
    anchor_item = null;
    second_item = null;
    uop = uop_of(item);
    if (uop == null || !uop.completed || !uop.mcheck || second_flip == null) begin
      book.error("scrub case: the branch did not end in a machine check after the second flip");
      return;
    end
    execute = anchor_cycle + 2;
    scrub_done = scrub_end(flip.tag, execute, result);
    if (scrub_done < 0 || result != SCRUB_DOUBLE) begin
      book.error($sformatf("scrub case: no uncorrectable scrub end of register %0d (end %0d, %s)",
                           flip.tag, scrub_done, result.name()));
      return;
    end
    if (env.backdoor.read_prf(flip.tag) !== (flip.old_word ^ flip.mask ^ second_mask))
      book.error($sformatf("scrub case: register %0d with two flipped bits was written", flip.tag));
    scrub_offset = scrub_done - anchor_cycle;
    foreach (anchor_reads[i]) begin
      rn_apb_access access = anchor_reads[i];
      int cycle = anchor_cycle + offsets[i];
      bit scrub_shown = cycle >= scrub_done + SCRUB_LAG + 1;
      bit reissue_shown = cycle >= execute + DELAY_BOUND + EVENT_LAG + 1;
      string what = $sformatf("scrub case, %h read %0d cycles after the scrub end", addr,
                              cycle - scrub_done);
      if (!access.done || access.done_cycle != cycle) begin
        book.error({what, ": not made in that cycle"});
        continue;
      end
      // Names are built by if and else, because the coverage simulator pads
      // string literals of a conditional to one width
      if (cycle - scrub_done == 1 || cycle - scrub_done == 2) begin
        string register_name;
        string gap;
        if (addr == STATUS) register_name = "STATUS";
        else register_name = "CNT_UNCORR";
        if (cycle - scrub_done == 1) gap = "one cycle";
        else gap = "two cycles";
        note_reached($sformatf("%s read %s after the uncorrectable scrub end", register_name, gap));
      end
      if (addr == STATUS) begin
        logic [APB_DATA_W-1:0] expected = cycle >= execute + EVENT_LAG + 1 ? 32'h101 : 32'h0;
        if (scrub_shown) expected |= 32'h8;
        if (reissue_shown) expected |= 32'h2;
        if (access.rdata != expected)
          book.error($sformatf("%s: STATUS %h, expected %h", what, access.rdata, expected));
      end else begin
        int expected = int'(scrub_shown) + int'(reissue_shown);
        if (access.rdata != 32'(expected))
          book.error($sformatf("%s: CNT_UNCORR %0d, expected %0d", what, access.rdata, expected));
      end
    end
  endtask

  virtual task body();
    int scrub_offset;
    int offset;
    for (int kind = 1; kind <= 3; kind++) begin
      logic [APB_ADDR_W-1:0] counter = kind == 1 ? CNT_CORR
                                     : (kind == 2 ? CNT_UNCORR : CNT_PARITY);
      logic [APB_ADDR_W-1:0] addrs[4] = '{STATUS, counter, LOG_INFO, LOG_DATA};
      foreach (addrs[i]) for (int first = 3; first <= 4; first++) kind_run(kind, addrs[i], first);
    end

    // The scrub end on the wiring must be the cycle of the scrub's write
    for (int round = 0; round < 3; round++) begin
      logic [APB_ADDR_W-1:0] no_reads[$];
      int no_offsets[$];
      rn_uop uop;
      rn_flip flip;
      clear_errors(4'h0);
      timed_branch_error(1, no_reads, no_offsets, uop, flip);
      require(restored_at.exists(flip), "a plain scrub written back");
      check_scrub_ends('{flip}, "plain scrub");
    end

    // The first run finds the scrub end, the others read around it
    scrub_run(STATUS, 0, scrub_offset);
    $display("RN_INFO uncorrectable scrub end %0d cycles after the first PC request",
             scrub_offset);
    if (scrub_offset >= 0)
      for (int a = 0; a < 2; a++)
        for (int first = scrub_offset; first <= scrub_offset + 2; first++)
          scrub_run(a == 0 ? STATUS : CNT_UNCORR, first, offset);
    apb_write(CTRL, '0);
    apb_write(STATUS, 32'h10F);
  endtask

  virtual function void final_check();
    super.final_check();
    $display("RN_INFO cls_irq checked in %0d cycles", irq_checks);
  endfunction
endclass

// SCRUB QUEUE ACROSS A FLUSH
// Pressure ops read two flipped registers each in one cycle, and a flush
// comes while their registers wait for the scrub port. In the second part
// the oldest op has a single-bit error beside a double-bit one, so that its
// machine-check flush comes while the registers of the younger ops wait.
class rn_test_scrub_flush extends rn_test_scrub_base;
  localparam string WAITING = "registers waiting for the scrub port at a requested flush";
  localparam string BESIDE = "single-bit register beside a double-bit error waiting at its machine-check flush";
  localparam string OTHERS = "other registers waiting at that machine-check flush";

  rn_instr flush_item;
  int flush_offset = -1;
  int flush_cycle = -1;
  rn_flip watched[$];
  rn_flip beside;
  int waiting_at_flush;
  bit beside_waiting;

  function new(rn_env env);
    super.new(env);
    figure_name = "";
    must_reach(WAITING);
    must_reach(BESIDE);
    must_reach(OTHERS);
  endfunction

  virtual function void cycle_hook(int cycle);
    rn_uop uop;
    super.cycle_hook(cycle);
    uop = uop_of(flush_item);
    if (uop != null && uop.dispatch_cycle == cycle && flush_offset >= 0) begin
      env.rob.flush_at.push_back(cycle + flush_offset);
      flush_offset = -1;
    end
    if (env.rob.flush_driven && flush_cycle < 0 && watched.size() > 0) begin
      flush_cycle = cycle;
      waiting_at_flush = 0;
      foreach (watched[i]) if (still_flipped(watched[i])) waiting_at_flush++;
      beside_waiting = beside != null && still_flipped(beside);
    end
  endfunction

  function rn_instr pressure_ops(int count, int first_arch, bit flipped);
    rn_instr items[$];
    for (int k = 0; k < count; k++)
      items.push_back(op(k % 2 ? UOP_XOR : UOP_ADD, 20 + k, first_arch + 2 * k,
                         first_arch + 2 * k + 1));
    items.push_back(op(UOP_MUL, 26, first_arch + 2 * count, first_arch + 2 * count + 1));
    if (flipped)
      foreach (items[i]) begin
        watched.push_back(flip_on(items[i], 1, single_mask()));
        watched.push_back(flip_on(items[i], 2, single_mask()));
      end
    return items[0];
  endfunction

  // Later readers take the plain path, so a branch reading two scrubbed
  // registers completes three cycles after its only PC request and counts
  // nothing
  task later_readers(int first_arch, int last_arch, string what);
    rn_instr readers[$];
    logic [APB_DATA_W-1:0] count_before;
    logic [APB_DATA_W-1:0] count_after;
    apb_read(CNT_CORR, count_before);
    for (int arch = first_arch; arch <= last_arch; arch += 2) begin
      readers.push_back(branch(UOP_BNE, arch, arch + 1 <= last_arch ? arch + 1 : 0, 1'b0));
      group_end();
    end
    settle();
    foreach (readers[i]) begin
      rn_uop uop = uop_of(readers[i]);
      if (uop == null || !uop.completed || uop.mcheck) begin
        book.error({what, ": a later reader did not complete cleanly"});
        continue;
      end
      if (uop.pc_requests != 1 || uop.complete_cycle != uop.last_pc_request + 3)
        book.error($sformatf("%s: later reader %s takes the corrected path (%0d PC requests)", what,
                             uop.describe(), uop.pc_requests));
    end
    apb_read(CNT_CORR, count_after);
    if (count_after != count_before)
      book.error($sformatf("%s: later readers count %0d corrected errors", what,
                           count_after - count_before));
  endtask

  task run_requested(int round);
    rn_instr first;
    int select;
    load_values(1, 10);
    watched.delete();
    group_end();
    first = pressure_ops(NUM_ALU, 1, 1'b0);
    group_end();
    settle();
    if (!done(first)) return;
    select = uop_of(first).complete_cycle - 3 - uop_of(first).dispatch_cycle;
    load_values(1, 10);
    group_end();
    first = pressure_ops(NUM_ALU, 1, 1'b1);
    group_end();
    flush_item = first;
    flush_cycle = -1;
    // The errors are found in S + 2
    flush_offset = select + 3 + round % 3;
    env.run_until_idle();
    env.run_cycles(SCRUB_DRAIN + 64);
    flush_item = null;
    note_reached(WAITING, flush_cycle >= 0 && waiting_at_flush >= 2);
    $display("RN_INFO requested flush round %0d: %0d of %0d registers waiting at the flush", round,
             waiting_at_flush, watched.size());
    foreach (watched[i])
    if (env.backdoor.read_prf(watched[i].tag) !== watched[i].old_word)
      book.error($sformatf("flush round %0d: register %0d reads %h after the flush, expected %h",
                           round, watched[i].tag, env.backdoor.read_prf(watched[i].tag),
                           watched[i].old_word));
    check_scrub_ends(watched, $sformatf("flush round %0d", round));
    foreach (watched[i]) watched[i].checked = 1'b1;
    later_readers(1, 2 * NUM_ALU + 2, $sformatf("flush round %0d", round));
    watched.delete();
  endtask

  // An older wave of pressure ops fills the scrub queue a few cycles ahead
  // of the erring op, which reads its two registers beside a younger wave.
  // Its single-bit register takes the highest, the lowest or a random tag
  // of the loaded ones, so that a rotating order serves it late in some
  // rounds.
  function void wave(int count, ref int archs[$], input bit flipped);
    for (int k = 0; k <= count; k++) begin
      int first = archs.pop_front();
      int second = archs.pop_front();
      rn_instr pressure = k < count ? op(k % 2 ? UOP_XOR : UOP_ADD, 0, first, second)
                                    : op(UOP_MUL, 0, first, second);
      if (!flipped) continue;
      watched.push_back(flip_on(pressure, 1, single_mask()));
      watched.push_back(flip_on(pressure, 2, single_mask()));
    end
  endfunction

  task run_beside(int round);
    rn_instr item;
    rn_flip double;
    int single_source = 1 + round % 2;
    int last = 2 * (NUM_ALU + 1) + 2 + 2 * NUM_ALU;
    int gap = 2 * (round / 3 % 4);
    int flushes_before;
    int by_tag[$];
    int archs[$];
    int single_arch;
    int double_arch;
    string what = $sformatf("machine-check round %0d, single-bit source %0d, gap %0d", round,
                            single_source, gap);
    load_values(1, last);
    settle();
    clear_errors(4'h0);
    flushes_before = env.rob.mcheck_flushes;
    watched.delete();
    flush_cycle = -1;
    for (int arch = 1; arch <= last; arch++) by_tag.push_back(int'(env.rename.map[arch]));
    by_tag.rsort();
    for (int i = 0; i < by_tag.size(); i++)
      for (int arch = 1; arch <= last; arch++)
        if (int'(env.rename.map[arch]) == by_tag[i]) archs.push_back(arch);
    case (round % 3)
      0: single_arch = archs.pop_front();
      1: single_arch = archs.pop_back();
      default: begin
        archs.shuffle();
        single_arch = archs.pop_front();
      end
    endcase
    archs.shuffle();
    double_arch = archs.pop_front();

    group_end();
    wave(NUM_ALU, archs, 1'b1);
    group_end();
    if (gap > 0) wait_cycles(gap);
    item = single_source == 1 ? op(UOP_ADD, 30, single_arch, double_arch)
                              : op(UOP_ADD, 30, double_arch, single_arch);
    beside = flip_on(item, single_source, single_mask());
    double = flip_on(item, 3 - single_source, double_mask());
    wave(NUM_ALU - 1, archs, 1'b1);
    watched.push_back(beside);
    group_end();
    settle();
    env.run_cycles(SCRUB_DRAIN);
    if (uop_of(item) == null || !uop_of(item).mcheck || env.rob.mcheck_flushes <= flushes_before) begin
      book.error({what, ": no machine check and flush"});
      beside = null;
      return;
    end
    $display("RN_INFO %s: %0d of %0d registers waiting at the flush, its own %0d", what,
             waiting_at_flush, watched.size(), beside_waiting);
    note_reached(BESIDE, beside_waiting);
    note_reached(OTHERS, waiting_at_flush - int'(beside_waiting) > 0);
    foreach (watched[i])
    if (env.backdoor.read_prf(watched[i].tag) !== watched[i].old_word)
      book.error($sformatf("%s: register %0d reads %h, expected %h after its scrub%s", what,
                           watched[i].tag, env.backdoor.read_prf(watched[i].tag),
                           watched[i].old_word, watched[i] == beside ? " (beside the double)" : ""));
    if (env.backdoor.read_prf(double.tag) !== (double.old_word ^ double.mask))
      book.error($sformatf("%s: register %0d with two flipped bits was written", what, double.tag));
    beside = null;
    watched.delete();
  endtask

  virtual task body();
    for (int round = 0; round < 6; round++) run_requested(round);
    for (int round = 0; round < 12; round++) run_beside(round);
    require_flips_done();
  endtask
endclass

// A NEW FLIP FOUND ON THE CORRECTED PATH
// The consumer finds source 1 flipped, and source 2 flips after its first
// read and before its corrected read in S + 5. The corrected read counts
// and queues source 2 and causes no further reissue. A run with source 1
// alone counts one.
class rn_test_ecc_corr_new_flip extends rn_test_scrub_base;
  localparam string KIND_NAMES[3] = '{"ALU op", "branch", "multiply"};

  function new(rn_env env);
    super.new(env);
    figure_name = "ecc_corr_new_flip_delay_cycles";
    for (int kind = 0; kind < 3; kind++) begin
      must_reach($sformatf("%s, one flip read by one consumer", KIND_NAMES[kind]));
      for (int offset = -1; offset <= 2; offset++)
        must_reach($sformatf("%s, source 2 flipped in E %s %0d", KIND_NAMES[kind],
                             offset < 0 ? "-" : "+", offset < 0 ? -offset : offset));
    end
  endfunction

  function rn_instr consumer(int kind);
    rn_instr item;
    wait_idle();
    group_end();
    case (kind)
      0: item = op(UOP_ADD, 10, 5, 6);
      1: item = branch(UOP_BNE, 5, 6, 1'b0);
      default: item = op(UOP_MUL, 10, 5, 6);
    endcase
    if (kind != 1) void'(op_imm(UOP_XOR, 11, 10, 32'd5));
    group_end();
    return item;
  endfunction

  task run_kind(int kind);
    rn_instr clean;
    rn_instr dirty;
    int select;
    logic [APB_DATA_W-1:0] data;
    load_values(5, 6);
    settle();
    clean = consumer(kind);
    settle();
    if (!done(clean)) return;
    select = uop_of(clean).complete_cycle - (kind == 2 ? 6 : 3) - uop_of(clean).dispatch_cycle;

    // One flip, one consumer
    clear_errors(4'h0);
    dirty = consumer(kind);
    void'(flip_on(dirty, 1, single_mask()));
    settle();
    corrected = 1;
    check_counters($sformatf("%s, one flip", KIND_NAMES[kind]));
    if (delay_of(clean, dirty, $sformatf("%s, one flip", KIND_NAMES[kind]), DELAY_BOUND, 1'b1,
                 DELAY_BOUND) == DELAY_BOUND)
      note_reached($sformatf("%s, one flip read by one consumer", KIND_NAMES[kind]));

    // A second register flipped between the two reads
    for (int offset = -1; offset <= 2; offset++) begin
      string what = $sformatf("%s, source 2 flipped in E %s %0d", KIND_NAMES[kind],
                              offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
      rn_flip second;
      load_values(5, 6);
      settle();
      clear_errors(4'h0);
      dirty = consumer(kind);
      void'(flip_on(dirty, 1, single_mask()));
      second = flip_on(dirty, 2, single_mask(), select + 2 + offset);
      settle();
      corrected = 2;
      check_counters(what);
      apb_read(STATUS, data);
      if (data != 32'h101) book.error($sformatf("%s: STATUS %h, expected 101", what, data));
      if (delay_of(clean, dirty, what, DELAY_BOUND, 1'b1, DELAY_BOUND) == DELAY_BOUND
          && second.checked)
        note_reached(what);
      if (kind == 1 && uop_of(dirty) != null && uop_of(dirty).pc_requests != 2)
        book.error($sformatf("%s: %0d PC requests, expected 2", what, uop_of(dirty).pc_requests));
    end
  endtask

  virtual task body();
    for (int round = 0; round < 2; round++) for (int kind = 0; kind < 3; kind++) run_kind(kind);
    require_flips_done();
  endtask
endclass

// PAYLOAD PARITY WITH TWO SINGLE-BIT SOURCES
// The divide waits in its partition behind a long divide while every MDU
// payload entry is flipped, and then reads two registers with one flipped
// bit each.
class rn_test_parity_two_single extends rn_test_scrub_base;
  localparam string CASE = "payload parity error with single-bit errors on both sources";

  function new(rn_env env);
    super.new(env);
    figure_name = "";
    must_reach(CASE);
  endfunction

  task run_round(int round);
    rn_instr slow;
    rn_instr item;
    rn_flip first;
    rn_flip second;
    rn_uop uop;
    logic [APB_DATA_W-1:0] data;
    int flushes_before;
    string what = $sformatf("parity round %0d", round);
    set_register(3, 64'h7fff_ffff_ffff_fff1);
    set_register(4, 64'd3);
    load_values(5, 6);
    settle();
    clear_errors(4'h0);
    flushes_before = env.rob.mcheck_flushes;
    group_end();
    slow = op(UOP_DIVU, 20, 3, 4);
    item = op(round % 2 ? UOP_REMU : UOP_DIVU, 10, 5, 6);
    void'(op_imm(UOP_ADD, 11, 10, 32'd1));
    group_end();
    first = flip_on(item, 1, single_mask());
    second = flip_on(item, 2, single_mask());
    void'(payload_flip_on(slow, 10, PART_MDU, PART_MDU));
    settle();
    uop = uop_of(item);
    if (uop == null || !uop.completed) begin
      book.error({what, ": the divide did not complete"});
      return;
    end
    if (!uop.mcheck) begin
      $display("RN_INFO %s: the divide was selected before the payload flip", what);
      return;
    end
    if (env.rob.mcheck_flushes <= flushes_before || !uop.flushed)
      book.error({what, ": no machine-check flush at the head of the ROB"});
    note_reached(CASE, first.checked && second.checked);
    corrected = 2;
    parity = 1;
    check_counters(what);
    check_parity_count(what);
    apb_read(STATUS, data);
    if (data != 32'h105) book.error($sformatf("%s: STATUS %h, expected 105", what, data));
    apb_read(LOG_INFO, data);
    check_log_info(data, 3, uop, what);
    apb_read(LOG_DATA, data);
    check_log_data(data, 3, null, what);
  endtask

  virtual task body();
    for (int round = 0; round < 6; round++) run_round(round);
    require_flips_done();
  endtask
endclass

// SCRUB OF A REGISTER REWRITTEN BEFORE ITS WRITE
// Wrong-path readers find a flipped register P after waves of other
// flipped registers, so that P waits for the scrub port. The kill frees P
// and a correct-path producer W, delayed by a number of cycles, takes P at
// once and writes it. The delay of each round aims W's write at one offset
// from the scrub's start, learned from the round before, until every cycle
// from the scrub's start to its end has seen a write. A later reader must
// see W's value and no error.
class rn_test_scrub_rewrite extends rn_test_scrub_base;
  localparam int ROUNDS = 400;
  localparam int WAVES = 24 / (2 * (NUM_ALU + 1));  // pressure registers from x4 up to x27

  int chain = 8;  // grows while the finder reads P after the kill

  int reached_offsets[int];  // W's write less the scrub start, with the scrub end offset
  int window_seen = -1;  // scrub end less start, the widest seen
  scrub_result_e results[int][$];
  int valid_rounds;
  int last_scrub = -100;  // from the kill, the round before
  int last_write = -100;  // from the kill less the delay, the round before

  function new(rn_env env);
    super.new(env);
    figure_name = "";
  endfunction

  virtual function void configure();
    if (!knobs.randomize() with {
          retire_width == 8;
          rob_size == 256;
          preg_lifo == 1;
        })
      book.fatal("knobs do not randomize");
    knobs.allow_mcheck = 1'b1;
    knobs.allow_irq = 1'b1;
  endfunction

  function void pressure_wave(ref int next_arch);
    for (int k = 0; k <= NUM_ALU; k++) begin
      rn_instr item = k < NUM_ALU ? op(k % 2 ? UOP_XOR : UOP_ADD, 0, next_arch, next_arch + 1)
                                  : op(UOP_MUL, 0, next_arch, next_arch + 1);
      rn_flip first = flip_on(shadow(item), 1, single_mask());
      rn_flip second = flip_on(item, 2, single_mask());
      // A wave op killed before its execute cycle finds nothing
      first.restore_check = 1'b0;
      second.restore_check = 1'b0;
      next_arch += 2;
    end
  endfunction

  task run_round(int round, int target);
    rn_instr producer;
    rn_instr finder;
    rn_instr branch_item;
    rn_instr rewrite;
    rn_instr value_reader;
    rn_instr plain_reader;
    rn_flip flip;
    int next_arch = 4;
    int delay;
    int kill;
    int scrub_start_cycle;
    int scrub_end_cycle;
    int write_cycle;
    scrub_result_e result;
    logic [APB_DATA_W-1:0] count_before;
    logic [APB_DATA_W-1:0] count_after;
    logic [WORD_W-1:0] word;
    preg_t tag;

    delay = last_scrub > -100 ? last_scrub + target - last_write : 2 * round % 12;
    if (delay < 0) delay = 0;
    if (delay > 40) delay = 40;
    load_values(1, 4 + 2 * WAVES * (NUM_ALU + 1));
    settle();

    // Chain, the mispredicted branch and the wrong-path producer of P
    group_end();
    void'(op_imm(UOP_ADD, 30, 1, 32'd1));
    for (int i = 1; i < chain; i++) void'(op_imm(UOP_ADD, 30, 30, 32'd1));
    branch_item = branch(UOP_BEQ, 30, 0, 1'b1);
    producer = shadow(op_imm(UOP_ADD, 28, 1, 32'd77));
    void'(shadow(add(rn_instr::marker(ITEM_GROUP_END))));
    void'(shadow(add(rn_instr::marker(ITEM_WAIT_CYCLES, 4))));

    // Its finder with the last wave of pressure
    for (int wave = 0; wave < WAVES; wave++) begin
      if (wave == WAVES - 1) begin
        finder = shadow(op(UOP_XOR, 0, 28, 2));
        flip = flip_on(finder, 1, single_mask());
        flip.restore_check = 1'b0;
      end
      pressure_wave(next_arch);
      void'(shadow(add(rn_instr::marker(ITEM_GROUP_END))));
    end

    // The correct path takes P for W
    wait_branches();
    if (delay > 0) wait_cycles(delay);
    rewrite = op_imm(UOP_ADD, 28, 3, 32'd5);
    group_end();
    wait_cycles(24);
    value_reader = op(UOP_ADD, 3, 28, 3);
    group_end();
    settle();
    apb_read(CNT_CORR, count_before);
    plain_reader = branch(UOP_BNE, 28, 3, 1'b0);
    group_end();
    settle();
    apb_read(CNT_CORR, count_after);

    if (!done(rewrite) || !done(value_reader) || !done(plain_reader) || uop_of(producer) == null
        || uop_of(branch_item) == null || !uop_of(branch_item).resolved) begin
      book.error($sformatf("round %0d: the stream did not run to its end", round));
      return;
    end

    // Outcome
    tag = uop_of(rewrite).fields.dest_tag;
    word = env.backdoor.read_prf(tag);
    if (word[XLEN-1:0] !== uop_of(rewrite).result)
      book.error($sformatf("round %0d: register %0d holds %h, expected %h from its new producer",
                           round, tag, word[XLEN-1:0], uop_of(rewrite).result));
    if (uop_of(plain_reader).pc_requests != 1
        || uop_of(plain_reader).complete_cycle != uop_of(plain_reader).last_pc_request + 3
        || count_after != count_before)
      book.error($sformatf("round %0d: a later reader of register %0d finds an error", round, tag));

    // Where the write fell
    kill = uop_of(branch_item).resolve_cycle;
    if (tag != uop_of(producer).fields.dest_tag || !flip.done) begin
      $display("RN_INFO round %0d: W did not take the freed register", round);
      return;
    end
    scrub_start_cycle = scrub_start(tag, uop_of(producer).dispatch_cycle);
    scrub_end_cycle = scrub_end(tag, uop_of(producer).dispatch_cycle, result);
    write_cycle = write_after(tag, kill);
    if (scrub_start_cycle < 0 || scrub_end_cycle < 0 || write_cycle < 0) begin
      $display("RN_INFO round %0d: no scrub of register %0d seen (start %0d, end %0d, write %0d)",
               round, tag, scrub_start_cycle, scrub_end_cycle, write_cycle);
      if (scrub_start_cycle < 0 && chain < 24) chain++;
      return;
    end
    valid_rounds++;
    last_scrub = scrub_start_cycle - kill;
    last_write = write_cycle - kill - delay;
    if (scrub_end_cycle - scrub_start_cycle > window_seen)
      window_seen = scrub_end_cycle - scrub_start_cycle;
    if (!reached_offsets.exists(write_cycle - scrub_start_cycle))
      reached_offsets[write_cycle - scrub_start_cycle] = 0;
    reached_offsets[write_cycle - scrub_start_cycle]++;
    results[write_cycle - scrub_start_cycle].push_back(result);
    // W cannot come sooner, so the kill comes later
    if (delay == 0 && write_cycle - scrub_start_cycle > target && chain > 4) chain--;
    book.note($sformatf("round %0d: scrub of %0d from %0d to %0d, write in %0d, delay %0d, chain %0d, %s",
                        round, tag, scrub_start_cycle, scrub_end_cycle, write_cycle, delay, chain,
                        result.name()));
  endtask

  function bit window_done();
    if (window_seen < 0) return 1'b0;
    for (int offset = 0; offset <= window_seen; offset++)
      if (!reached_offsets.exists(offset)) return 1'b0;
    return 1'b1;
  endfunction

  virtual task body();
    for (int round = 0; round < ROUNDS && !env.stopped(); round++) begin
      int target = 0;
      // Aim at the first offset not yet hit, from one before the start to one past the end
      for (int offset = -1; offset <= window_seen + 1 && window_seen >= 0; offset++)
        if (!reached_offsets.exists(offset)) begin
          target = offset;
          break;
        end
      if (window_done() && reached_offsets.exists(-1) && reached_offsets.exists(window_seen + 1)
          && round >= 12)
        break;
      run_round(round, target);
    end
    require_flips_done();
  endtask

  virtual function void final_check();
    string seen = "";
    super.final_check();
    foreach (reached_offsets[offset]) begin
      string names = "";
      scrub_result_e ends[$] = results[offset];
      foreach (ends[i]) names = {names, " ", ends[i].name()};
      seen = {seen, $sformatf(" [%0d: %0d,%s]", offset, reached_offsets[offset], names)};
    end
    $display("RN_INFO %0d rounds placed, scrub from start to end %0d cycles, writes by offset from the start:%s",
             valid_rounds, window_seen, seen);
    require(window_done(), "a write in every cycle from the scrub's start to its end");
  endfunction
endclass

// A READ OF THE FLIP JUST BEFORE THE SCRUB WRITES IT
// A finder reads flipped register P on its own port and starts the scrub
// of P. A reader of P on the port under test follows it after a gap that
// sweeps the reader's execute cycle E across the scrub's write W. Where W
// is E, E + 1 or E + 2 the reader reissues on the normal path and moves by
// four cycles, where W is later it takes the corrected path and moves by
// five, and where W is earlier it reads the clean word. E comes from the
// clean run and W from the scrub's end.
class rn_test_scrub_revert extends rn_test_scrub_base;
  localparam int KINDS = 4;
  localparam string KIND_NAMES[KINDS] = '{"store data", "ALU op", "load base", "multiply"};
  localparam int GAPS = 8;
  localparam string BOTH_HALVES = "store data half reads the flip of its own base from W on";
  localparam int STORE_ROUNDS = 3;

  int offsets[KINDS][int];  // rounds by W less E

  function new(rn_env env);
    super.new(env);
    figure_name = "scrub_revert_delay_cycles";
    for (int kind = 0; kind < KINDS; kind++) begin
      must_reach($sformatf("%s reads the flip in W - 1", KIND_NAMES[kind]));
      must_reach($sformatf("%s reads the flip in W - 2", KIND_NAMES[kind]));
      must_reach($sformatf("%s reads the flip in W - 3", KIND_NAMES[kind]));
    end
    must_reach(BOTH_HALVES);
  endfunction

  // The store-data reader is the second micro-op of its store
  function int reader_index(int kind);
    return kind == 0 ? 1 : 0;
  endfunction

  // An ALU reader gets a store-data finder, so that the finder's corrected
  // select never holds the reader's partition back.
  function void kind_round(int kind, int gap, bit flipped, rn_corr_pair pair,
                           ref rn_instr finder, ref rn_instr reader);
    wait_idle();
    group_end();
    if (kind == 1) begin
      finder = store(UOP_SD, 1, 5, 32'd0);
      add_item(pair, flipped, finder, 0, DELAY_BOUND);
    end else begin
      finder = op(UOP_XOR, 10, 5, 2);
      add_item(pair, flipped, finder, DELAY_BOUND);
    end
    group_end();
    if (gap > 0) wait_cycles(gap);
    case (kind)
      0: reader = store(UOP_SD, 1, 5, 32'd64);
      1: reader = op_imm(UOP_ADD, 12, 5, 32'd3);
      2: begin
        reader = op_imm(UOP_LD, 12, 5, 32'd8);
        reader.outcome = OUTCOME_HIT;
        reader.fill_other = 0;
      end
      default: reader = op(UOP_MUL, 12, 5, 2);
    endcase
    add_item(pair, flipped, reader, kind == 0 ? 0 : LATE_ANY, LATE_ANY);
    group_end();
    if (flipped) void'(flip_on(finder, 1, single_mask(), 0, kind == 1 ? 1 : 0));
  endfunction

  task run_round(int kind, int gap);
    rn_corr_pair pair = new_pair($sformatf("%s, gap %0d", KIND_NAMES[kind], gap));
    rn_instr clean_finder;
    rn_instr clean_reader;
    rn_instr dirty_finder;
    rn_instr dirty_reader;
    rn_flip flip;
    rn_uop clean;
    rn_uop dirty;
    scrub_result_e result;
    int clean_origin;
    int dirty_origin;
    int execute;
    int write;
    int late;

    set_register(1, 64'h0000_0000_6000_0000 + 64'(256 * gap));
    load_values(2, 2);
    load_values(5, 5);
    kind_round(kind, gap, 1'b0, pair, clean_finder, clean_reader);
    kind_round(kind, gap, 1'b1, pair, dirty_finder, dirty_reader);
    flip = flips[$];
    settle();
    compare_pair(pair);
    if (!done(clean_reader) || !done(dirty_reader) || !flip.done) return;

    // The reader's first execute cycle in the flipped run, and the scrub's write
    clean = uop_of(clean_reader, reader_index(kind));
    dirty = uop_of(dirty_reader, reader_index(kind));
    clean_origin = uop_of(pair.clean[0]).dispatch_cycle;
    dirty_origin = uop_of(pair.dirty[0]).dispatch_cycle;
    execute = select_cycle(clean) + 2 - clean_origin + dirty_origin;
    write = scrub_end(flip.tag, dirty_origin, result);
    if (write < 0 || result != SCRUB_CORRECTED) begin
      book.error($sformatf("%s: no corrected scrub of register %0d seen (end %0d, %s)", pair.what,
                           flip.tag, write, result.name()));
      return;
    end

    // The reader reissues without the correction when W is E, E + 1 or E + 2
    if (write - execute < 0) late = 0;
    else if (write - execute <= 2) late = DELAY_BOUND - 1;
    else late = DELAY_BOUND;
    compare_uop({pair.what, ", reader"}, clean, dirty, clean_origin, dirty_origin, late);
    if (late == DELAY_BOUND && dirty.completed && clean.completed
        && dirty.complete_cycle - dirty_origin - (clean.complete_cycle - clean_origin) != late)
      book.error($sformatf("%s: reader completes %0d cycles later than in the clean run, expected %0d",
                           pair.what, dirty.complete_cycle - dirty_origin
                           - (clean.complete_cycle - clean_origin), late));
    corrected += write - execute >= 0 ? 2 : 1;
    check_counters(pair.what);
    if (!offsets[kind].exists(write - execute)) offsets[kind][write-execute] = 0;
    offsets[kind][write-execute]++;
    note_reached($sformatf("%s reads the flip in W - 1", KIND_NAMES[kind]), write - execute == 0);
    note_reached($sformatf("%s reads the flip in W - 2", KIND_NAMES[kind]), write - execute == 1);
    note_reached($sformatf("%s reads the flip in W - 3", KIND_NAMES[kind]), write - execute == 2);
    book.note($sformatf("%s: E %0d, W %0d, reader %0d cycles late", pair.what, execute, write,
                        late));
  endtask

  // One store reads one flipped register as base and as data. Older stores
  // whose bases wait for a divide fill the store-data partition, so the
  // address half finds the flip at once and the data half reads later. A
  // data half that reads from the scrub's write on counts nothing.
  task both_halves_run(bit flipped, output rn_instr first, output rn_instr item);
    wait_idle();
    group_end();
    first = op(UOP_DIVU, 3, 1, 4);
    group_end();
    for (int i = 0; i < STD_ENTRIES - 1; i++) begin
      void'(store(UOP_SD, 3, 2, 32'(8 * i)));
      if (i % 3 == 2) group_end();
    end
    item = store(UOP_SD, 5, 5, 32'd0);
    group_end();
    if (flipped) void'(flip_on(item, 1, single_mask()));
    settle();
  endtask

  task store_round(int round);
    string what = $sformatf("store with one flipped register on both halves, round %0d", round);
    rn_instr clean_first;
    rn_instr dirty_first;
    rn_instr clean_item;
    rn_instr dirty_item;
    rn_flip flip;
    scrub_result_e result;
    int clean_origin;
    int dirty_origin;
    int execute;
    int write;

    set_register(1, 64'h0000_0000_6800_0000 + 64'(1024 * round));
    set_register(4, 64'd1);
    set_register(5, 64'h0000_0000_6900_0000 + 64'(1024 * round));
    load_values(2, 2);
    both_halves_run(1'b0, clean_first, clean_item);
    both_halves_run(1'b1, dirty_first, dirty_item);
    flip = flips[$];
    if (!done(clean_item) || !done(dirty_item) || !flip.done) return;

    // The data half's execute cycle in the flipped run, placed by the clean run
    clean_origin = uop_of(clean_first).dispatch_cycle;
    dirty_origin = uop_of(dirty_first).dispatch_cycle;
    execute = select_cycle(uop_of(clean_item, 1)) + 2 - clean_origin + dirty_origin;
    write = scrub_end(flip.tag, dirty_origin, result);
    if (write < 0 || result != SCRUB_CORRECTED) begin
      book.error($sformatf("%s: no corrected scrub of register %0d seen (end %0d, %s)", what,
                           flip.tag, write, result.name()));
      return;
    end
    corrected += write - execute >= 0 ? 2 : 1;
    check_counters(what);
    note_reached(BOTH_HALVES, write - execute < 0);
    book.note($sformatf("%s: data half E %0d, W %0d", what, execute, write));
  endtask

  virtual task body();
    for (int kind = 0; kind < KINDS; kind++)
      for (int gap = 0; gap < GAPS && !env.stopped(); gap++) run_round(kind, gap);
    for (int round = 0; round < STORE_ROUNDS && !env.stopped(); round++) store_round(round);
    check_counters("after every kind");
    require_flips_done();
  endtask

  virtual function void final_check();
    for (int kind = 0; kind < KINDS; kind++) begin
      string seen = "";
      foreach (offsets[kind][offset])
        seen = {seen, $sformatf(" [%0d: %0d]", offset, offsets[kind][offset])};
      $display("RN_INFO %s rounds by W less E:%s", KIND_NAMES[kind], seen);
    end
    super.final_check();
  endfunction
endclass

// A FLIP AGAIN AFTER EVERY SCRUB
// A finder F reads the flipped registers P and Q, and a reader R of both
// follows after a gap that sweeps R's execute cycle E across their scrub
// writes. Whenever a scrub writes P or Q back, a new bit flips in it, until
// R completes. A scrub sends a source of R back to the normal path at most
// once, so R completes at most nine cycles late: four for the normal
// reissue and five for the corrected one after its second find.
class rn_test_scrub_reflip extends rn_test_scrub_base;
  localparam int GAPS = 8;
  localparam int ROUNDS = 2;
  localparam int REFLIP_LIMIT = 8;  // new bits per register and round
  localparam int REFLIP_BOUND = 2 * DELAY_BOUND - 1;
  localparam string BOTH = "reader reverted in one scrub write and granted in the next";

  rn_flip watched[$];
  int reflips[rn_flip];
  rn_instr reader_item;
  int worst = -1;
  int most_reflips;

  function new(rn_env env);
    super.new(env);
    figure_name = "";
    must_reach(BOTH);
  endfunction

  virtual function void cycle_hook(int cycle);
    super.cycle_hook(cycle);
    if (reader_item == null || uop_of(reader_item) == null || uop_of(reader_item).completed) return;
    foreach (watched[i])
    if (watched[i].done && reflips[watched[i]] < REFLIP_LIMIT
        && env.backdoor.read_prf(watched[i].tag) === watched[i].old_word) begin
      env.backdoor.flip_prf_bits(watched[i].tag, single_mask());
      reflips[watched[i]]++;
    end
  endfunction

  function void reflip_round(int gap, bit flipped, rn_corr_pair pair, ref rn_instr finder,
                             ref rn_instr reader);
    wait_idle();
    group_end();
    finder = op(UOP_XOR, 10, 5, 6);
    add_item(pair, flipped, finder, LATE_ANY);
    group_end();
    if (gap > 0) wait_cycles(gap);
    reader = op(UOP_ADD, 12, 5, 6);
    add_item(pair, flipped, reader, LATE_ANY);
    group_end();
    if (!flipped) return;
    watched.delete();
    watched.push_back(flip_on(finder, 1, single_mask()));
    watched.push_back(flip_on(finder, 2, single_mask()));
    foreach (watched[i]) begin
      watched[i].restore_check = 1'b0;
      reflips[watched[i]] = 0;
    end
    reader_item = reader;
  endfunction

  task run_round(int gap, int round);
    rn_corr_pair pair = new_pair($sformatf("gap %0d, round %0d", gap, round));
    rn_instr clean_finder, clean_reader, dirty_finder, dirty_reader;
    int execute;
    int writes[$];
    int delay;
    load_values(5, 6);
    reflip_round(gap, 1'b0, pair, clean_finder, clean_reader);
    reflip_round(gap, 1'b1, pair, dirty_finder, dirty_reader);
    settle();
    reader_item = null;
    compare_pair(pair);
    if (!done(clean_reader) || !done(dirty_reader)) return;

    // R's first execute cycle and the first scrub writes, from F's dispatch
    execute = select_cycle(uop_of(clean_reader)) + 2 - uop_of(clean_finder).dispatch_cycle;
    foreach (watched[i])
    if (restored_at.exists(watched[i]))
      writes.push_back(restored_at[watched[i]] - uop_of(dirty_finder).dispatch_cycle - execute);
    note_reached(BOTH, writes.size() == 2 && (writes[0] == 1 && writes[1] == 2
                                             || writes[0] == 2 && writes[1] == 1));
    delay = delay_of(clean_reader, dirty_reader, {pair.what, ", reader R"}, REFLIP_BOUND);
    if (delay > worst) worst = delay;
    foreach (watched[i]) if (reflips[watched[i]] > most_reflips) most_reflips = reflips[watched[i]];
    book.note($sformatf("%s: scrub writes %p after E, reader %0d cycles late", pair.what, writes,
                        delay));
  endtask

  virtual task body();
    for (int round = 0; round < ROUNDS && !env.stopped(); round++)
      for (int gap = 0; gap < GAPS && !env.stopped(); gap++) run_round(gap, round);
    require_flips_done();
  endtask

  virtual function void final_check();
    super.final_check();
    if (worst >= 0) env.figure("scrub_reflip_delay_cycles", real'(worst), "cycles");
    $display("RN_INFO at most %0d new bits in one register of a round", most_reflips);
  endfunction
endclass

// A STUCK BIT IN A LONE REGISTER
// Two readers A and B of one register P, whose other source is x0, follow
// each other after a gap that sweeps B's revert across the direct scrub
// write of A's error. A new bit flips in P whenever a scrub writes it back,
// until both complete. A completes on the corrected path. B may reissue
// once on the normal path because of its scrub window, and then keeps its
// fix bit, so it completes at most nine cycles late.
class rn_test_scrub_reflip_lone extends rn_test_scrub_base;
  localparam int FIRST_GAP = 1;
  localparam int LAST_GAP = 6;
  localparam int ROUNDS = 2;
  localparam int REFLIP_LIMIT = 8;  // new bits per round
  localparam int REFLIP_BOUND = 2 * DELAY_BOUND - 1;

  rn_flip watched;
  int reflips;
  rn_instr first_item;
  rn_instr second_item;
  int worst_first = -1;
  int worst_second = -1;

  function new(rn_env env);
    super.new(env);
    figure_name = "";
  endfunction

  function bit readers_done();
    return first_item == null || second_item == null ||
        (uop_of(first_item) != null && uop_of(first_item).completed &&
         uop_of(second_item) != null && uop_of(second_item).completed);
  endfunction

  virtual function void cycle_hook(int cycle);
    super.cycle_hook(cycle);
    if (watched == null || readers_done()) return;
    if (watched.done && reflips < REFLIP_LIMIT &&
        env.backdoor.read_prf(watched.tag) === watched.old_word) begin
      env.backdoor.flip_prf_bits(watched.tag, single_mask());
      reflips++;
    end
  endfunction

  function void lone_round(int gap, bit flipped, rn_corr_pair pair, ref rn_instr first,
                           ref rn_instr second);
    wait_idle();
    group_end();
    first = op(UOP_XOR, 10, 5);
    add_item(pair, flipped, first, LATE_ANY);
    group_end();
    if (gap > 0) wait_cycles(gap);
    second = op(UOP_ADD, 12, 5);
    add_item(pair, flipped, second, LATE_ANY);
    group_end();
    if (!flipped) return;
    watched = flip_on(first, 1, single_mask());
    watched.restore_check = 1'b0;
    reflips = 0;
    first_item = first;
    second_item = second;
  endfunction

  task run_round(int gap, int round);
    rn_corr_pair pair = new_pair($sformatf("gap %0d, round %0d", gap, round));
    rn_instr clean_first, clean_second, dirty_first, dirty_second;
    int delay;
    load_values(5, 5);
    lone_round(gap, 1'b0, pair, clean_first, clean_second);
    lone_round(gap, 1'b1, pair, dirty_first, dirty_second);
    settle();
    first_item = null;
    second_item = null;
    compare_pair(pair);
    delay = delay_of(clean_first, dirty_first, {pair.what, ", reader A"}, DELAY_BOUND);
    if (delay > worst_first) worst_first = delay;
    delay = delay_of(clean_second, dirty_second, {pair.what, ", reader B"}, REFLIP_BOUND);
    if (delay > worst_second) worst_second = delay;
  endtask

  virtual task body();
    for (int round = 0; round < ROUNDS && !env.stopped(); round++)
      for (int gap = FIRST_GAP; gap <= LAST_GAP && !env.stopped(); gap++) run_round(gap, round);
    require_flips_done();
  endtask

  virtual function void final_check();
    super.final_check();
    if (worst_first < 0 || worst_second < 0) book.error("no round measured both readers");
    env.figure("scrub_reflip_lone_first_delay_cycles", real'(worst_first), "cycles");
    env.figure("scrub_reflip_lone_second_delay_cycles", real'(worst_second), "cycles");
  endfunction
endclass

function automatic rn_test create_scrub_test(string name, rn_env env);
  case (name)
    "ecc_count_timing": begin
      rn_test_ecc_count_timing test = new(env);
      return test;
    end
    "scrub_flush": begin
      rn_test_scrub_flush test = new(env);
      return test;
    end
    "ecc_corr_new_flip": begin
      rn_test_ecc_corr_new_flip test = new(env);
      return test;
    end
    "parity_two_single": begin
      rn_test_parity_two_single test = new(env);
      return test;
    end
    "scrub_rewrite": begin
      rn_test_scrub_rewrite test = new(env);
      return test;
    end
    "scrub_revert": begin
      rn_test_scrub_revert test = new(env);
      return test;
    end
    "scrub_reflip": begin
      rn_test_scrub_reflip test = new(env);
      return test;
    end
    "scrub_reflip_lone": begin
      rn_test_scrub_reflip_lone test = new(env);
      return test;
    end
    default: return create_held_test(name, env);
  endcase
endfunction
