// ARCHITECTURAL INTERPRETER
class rn_ref_model;
  xdata_t regs[NUM_ARCH];  // x0 to x31, then f0 to f31
  xdata_t pc;
  byte unsigned memory[xdata_t];
  xdata_t reset_pc = 64'h0000_0000_8000_0000;
  xdata_t memory_salt;  // every thread has its own memory with its own contents

  function new(int thread = 0);
    reset_pc += xdata_t'(thread) << 28;
    memory_salt = xdata_t'(thread) * 64'h0123_4567_89ab_cdef;
  endfunction

  function void reset();
    foreach (regs[i]) regs[i] = '0;
    pc = reset_pc;
  endfunction

  function byte unsigned read_byte(xdata_t addr);
    if (memory.exists(addr)) return memory[addr];
    return memory_default(addr ^ memory_salt);
  endfunction

  function xdata_t read_memory(xdata_t addr, int bytes);
    xdata_t value = '0;
    for (int i = 0; i < bytes; i++) value[8*i+:8] = read_byte(addr + xdata_t'(i));
    return value;
  endfunction

  function void execute(rn_instr instr, ref rn_uop uops[$]);
    rn_uop  uop = new();
    xdata_t a = regs[instr.reads_fp(0) ? FP_ARCH_BASE + instr.rs1 : instr.rs1];
    xdata_t b = regs[instr.reads_fp(1) ? FP_ARCH_BASE + instr.rs2 : instr.rs2];
    xdata_t c = regs[FP_ARCH_BASE + instr.rs3];
    xdata_t operand = instr.use_imm ? imm_value(instr.imm) : b;
    xdata_t target;

    uop.instr = instr;
    uop.pc = pc;
    uop.fields = '0;
    uop.fields.valid = 1'b1;
    uop.fields.uop = instr.uop;
    uop.fields.use_imm = instr.use_imm;
    uop.fields.imm = instr.imm;
    uop.op_class = uop_class(instr.uop);
    uop.next_pc = pc + 64'd4;
    uop.arch_dest = instr.dest_reg();
    uop.dest_fp = uop_writes_fp(instr.uop);
    if (uop_is_fp(instr.uop)) begin
      uop.fields.fmt = instr.fmt;
      uop.fields.rm  = instr.rm;
    end

    // Value
    if (uop_is_branch(instr.uop)) begin
      uop.taken = ref_branch_taken(instr.uop, a, b);
      target = pc + imm_value(instr.imm);
      if (uop.taken) uop.next_pc = target;
      uop.result = '0;
      uop.arch_dest = 0;
    end else if (instr.uop == UOP_JAL) begin
      uop.taken   = 1'b1;
      uop.next_pc = pc + imm_value(instr.imm);
      uop.result  = pc + 64'd4;
    end else if (instr.uop == UOP_JALR) begin
      uop.taken   = 1'b1;
      uop.next_pc = (a + imm_value(instr.imm)) & ~64'd1;
      uop.result  = pc + 64'd4;
    end else if (instr.uop == UOP_AUIPC) begin
      uop.result = pc + imm_value(instr.imm);
    end else if (uop.op_class == CLASS_MDU) begin
      uop.result = ref_mdu(instr.uop, a, b);
    end else if (uop.op_class == CLASS_FP) begin
      longint unsigned result;
      int flags;
      rn_fp_ref(int'(instr.uop), int'(instr.fmt), int'(instr.rm), a, b, c, result, flags);
      uop.result = result;
      uop.flags  = fflags_t'(flags);
    end else if (uop_is_load(instr.uop)) begin
      uop.address = a + imm_value(instr.imm);
      if (instr.has_pattern) place_pattern(uop, instr.pattern);
      uop.result =
          ref_load_extend(instr.uop, read_memory(uop.address, mem_bytes(uop_mem_size(instr.uop))));
    end else if (uop_is_store(instr.uop)) begin
      uop.address = a + imm_value(instr.imm);
      uop.result = uop.address;
      uop.arch_dest = 0;
    end else begin
      uop.result = ref_alu(instr.uop, a, operand);
    end

    // Prediction
    uop.pred_next_pc = uop.next_pc;
    if ((uop_is_branch(instr.uop) || uop_is_jump(instr.uop)) && instr.mispredict) begin
      if (uop_is_branch(instr.uop)) begin
        uop.pred_next_pc = uop.taken ? pc + 64'd4 : target;
        if (uop.pred_next_pc == uop.next_pc) uop.pred_next_pc = uop.next_pc + 64'd8;
      end else begin
        uop.pred_next_pc = uop.next_pc + 64'd4 * xdata_t'($urandom_range(16, 1));
      end
    end
    uop.mispredict = uop.pred_next_pc != uop.next_pc;
    uops.push_back(uop);

    // Store data half
    if (uop_is_store(instr.uop)) begin
      rn_uop data = new();
      int bytes = mem_bytes(uop_mem_size(instr.uop));
      data.instr = instr;
      data.pc = pc;
      data.fields = '0;
      data.fields.valid = 1'b1;
      data.fields.uop = UOP_STD;
      data.fields.part = 1'b1;
      data.op_class = CLASS_STD;
      data.next_pc = uop.next_pc;
      data.pred_next_pc = uop.pred_next_pc;
      data.result = b;
      data.arch_dest = 0;
      data.memory_address = uop.address;
      data.memory_count = bytes;
      for (int i = 0; i < bytes; i++) begin
        xdata_t addr = uop.address + xdata_t'(i);
        data.memory_had[i] = memory.exists(addr);
        data.memory_old[i] = memory.exists(addr) ? memory[addr] : 8'd0;
        memory[addr] = b[8*i+:8];
      end
      uop.partner  = data;
      data.partner = uop;
      uops.push_back(data);
    end

    // Architectural update
    if (uop.arch_dest != 0) begin
      uop.old_value = regs[uop.arch_dest];
      regs[uop.arch_dest] = uop.result;
    end
    pc = uop.pred_next_pc;
  endfunction

  // A load with a chosen pattern finds it in memory, as if another agent
  // had just written it there. The old bytes come back if the load is removed.
  function void place_pattern(rn_uop uop, xdata_t pattern);
    int bytes = mem_bytes(uop_mem_size(uop.fields.uop));
    uop.memory_address = uop.address;
    uop.memory_count = bytes;
    for (int i = 0; i < bytes; i++) begin
      xdata_t addr = uop.address + xdata_t'(i);
      uop.memory_had[i] = memory.exists(addr);
      uop.memory_old[i] = memory.exists(addr) ? memory[addr] : 8'd0;
      memory[addr] = pattern[8*i+:8];
    end
  endfunction

  function void undo(rn_uop uop);
    if (uop.arch_dest != 0) regs[uop.arch_dest] = uop.old_value;
    for (int i = uop.memory_count - 1; i >= 0; i--) begin
      xdata_t addr = uop.memory_address + xdata_t'(i);
      if (uop.memory_had[i]) memory[addr] = uop.memory_old[i];
      else memory.delete(addr);
    end
  endfunction
endclass

// ERROR REGISTER MODEL
// One error event of an issue port. A definite event has been counted for
// sure; any other may or may not have been, because its micro-op was
// removed by a kill or a flush after it could have read the flipped word.
class rn_error_event;
  err_kind_e kind;
  int corrected;  // increments of CNT_CORR, CNT_UNCORR and CNT_PARITY
  int uncorrected;
  int parity;
  int corrected_extra;  // increments it may add on top
  int uncorrected_extra;
  int port_low;  // issue port in partition order, as a range when not seen
  int port_high;
  rob_idx_t rob_idx;
  int thread;  // zero for a scrub
  preg_t tags[$];  // registers the log may name, with their flips
  logic [WORD_W-1:0] masks[$];
  int earliest;  // cycles in which the event can have been counted
  int latest;
  bit definite;
  string what;
endclass

class rn_error_model;
  localparam int COUNT_MAX = 'hFFFF;
  localparam int NUM_COUNTERS = 3;
  localparam int NUM_KINDS = 4;

  rn_book book;
  int unsigned count_low[NUM_COUNTERS];  // CNT_CORR, CNT_UNCORR, CNT_PARITY
  int unsigned count_high[NUM_COUNTERS];
  bit kind_sure[NUM_KINDS];  // STATUS kind bits, by error kind minus one
  bit kind_maybe[NUM_KINDS];
  logic [3:0] ctrl;

  rn_error_event since_clear[$];  // log candidates since the last clear
  rn_error_event info_match[$];
  bit log_held;
  logic [APB_DATA_W-1:0] held_info;
  logic [APB_DATA_W-1:0] held_data;
  bit held_data_known;

  // Syndrome columns seen so far, by flipped data bit
  ecc_t column[XLEN];
  bit column_known[XLEN];

  int unsigned exact_counter_reads;
  int unsigned range_counter_reads;
  int unsigned exact_log_reads;

  function new(rn_book book);
    this.book = book;
    reset();
  endfunction

  function void reset();
    foreach (count_low[i]) begin
      count_low[i]  = 0;
      count_high[i] = 0;
    end
    foreach (kind_sure[i]) begin
      kind_sure[i]  = 1'b0;
      kind_maybe[i] = 1'b0;
    end
    ctrl = '0;
    clear_log();
  endfunction

  static function int saturate(int unsigned value);
    return value > COUNT_MAX ? COUNT_MAX : int'(value);
  endfunction

  function void add(rn_error_event event_record);
    int increments[NUM_COUNTERS];
    increments = '{event_record.corrected, event_record.uncorrected, event_record.parity};
    foreach (increments[i]) begin
      if (event_record.definite) count_low[i] += increments[i];
      count_high[i] += increments[i];
    end
    count_high[0] += event_record.corrected_extra;
    count_high[1] += event_record.uncorrected_extra;
    if (event_record.corrected > 0) note_kind(ERR_ECC_SINGLE, event_record.definite);
    else if (event_record.corrected_extra > 0) note_kind(ERR_ECC_SINGLE, 1'b0);
    if (event_record.uncorrected > 0) note_kind(ERR_ECC_DOUBLE, event_record.definite);
    if (event_record.parity > 0) note_kind(ERR_PARITY, event_record.definite);
    since_clear.push_back(event_record);
    book.note($sformatf(
              "error event %s rob %0d corrected %0d+%0d uncorrected %0d+%0d parity %0d definite %0d cycles %0d..%0d (%s)",
              event_record.kind.name(),
              event_record.rob_idx,
              event_record.corrected,
              event_record.corrected_extra,
              event_record.uncorrected,
              event_record.uncorrected_extra,
              event_record.parity,
              event_record.definite,
              event_record.earliest,
              event_record.latest,
              event_record.what
              ));
  endfunction

  function void note_kind(err_kind_e kind, bit definite);
    if (definite) kind_sure[int'(kind)-1] = 1'b1;
    kind_maybe[int'(kind)-1] = 1'b1;
  endfunction

  // APB WRITES
  function void clear_counter(int which);
    count_low[which]  = 0;
    count_high[which] = 0;
  endfunction

  function void write_status(logic [APB_DATA_W-1:0] value);
    for (int kind = 0; kind < NUM_KINDS; kind++)
    if (value[kind]) begin
      kind_sure[kind]  = 1'b0;
      kind_maybe[kind] = 1'b0;
    end
    if (value[8]) clear_log();
  endfunction

  function void clear_log();
    since_clear.delete();
    info_match.delete();
    log_held = 1'b0;
    held_data_known = 1'b0;
  endfunction

  // APB READS
  function void check_counter(int which, logic [APB_DATA_W-1:0] value, string what);
    int low = saturate(count_low[which]);
    int high = saturate(count_high[which]);
    if (value[APB_DATA_W-1:16] != '0)
      book.error($sformatf("%s reads %h, reserved bits set", what, value));
    if (int'(value[15:0]) < low || int'(value[15:0]) > high) begin
      if (low == high) book.error($sformatf("%s reads %0d, expected %0d", what, value[15:0], low));
      else book.error($sformatf("%s reads %0d, expected %0d to %0d", what, value[15:0], low, high));
    end
    if (low == high) exact_counter_reads++;
    else range_counter_reads++;
  endfunction

  function void check_status(logic [APB_DATA_W-1:0] value, bit irq);
    bit any_sure = 1'b0;
    foreach (since_clear[i]) any_sure |= since_clear[i].definite;
    for (int kind = 0; kind < NUM_KINDS; kind++) begin
      if (kind_sure[kind] && !value[kind])
        book.error($sformatf(
                   "STATUS %h: kind bit %0d is clear after an error of that kind", value, kind));
      if (!kind_maybe[kind] && value[kind])
        book.error($sformatf(
                   "STATUS %h: kind bit %0d is set with no error of that kind", value, kind));
    end
    if (value[APB_DATA_W-1:9] != '0 || value[7:4] != '0)
      book.error($sformatf("STATUS %h: reserved bits set", value));
    if (any_sure && !value[8])
      book.error($sformatf("STATUS %h: LOGGED is clear after an error", value));
    if (since_clear.size() == 0 && value[8])
      book.error($sformatf("STATUS %h: LOGGED is set with no error since the log was cleared", value
                 ));
    if (irq !== |(value[3:0] & ctrl))
      book.error($sformatf("cls_irq %0d with STATUS %h and CTRL %h", irq, value, ctrl));
  endfunction

  function bit port_fits(rn_error_event event_record, int port);
    return port >= event_record.port_low && port <= event_record.port_high;
  endfunction

  // The logged event must be one that may have happened, and no event
  // that certainly happened may lie wholly before it
  function void check_log_info(logic [APB_DATA_W-1:0] info);
    bit any_sure = 1'b0;
    info_match.delete();
    foreach (since_clear[i]) any_sure |= since_clear[i].definite;
    if (!info[31]) begin
      if (info != '0) book.error($sformatf("LOG_INFO %h: fields set while the log is empty", info));
      if (any_sure) book.error("LOG_INFO: the log is empty after an error");
      return;
    end
    if (log_held) begin
      if (info != held_info)
        book.error($sformatf("LOG_INFO %h changed from %h without a clear", info, held_info));
      return;
    end
    if (info[30:25] != '0 || info[15:13] != '0 || info[3])
      book.error($sformatf("LOG_INFO %h: reserved bits set", info));
    foreach (since_clear[i]) begin
      rn_error_event candidate = since_clear[i];
      bit earlier = 1'b0;
      if (info[2:0] != 3'(candidate.kind) || info[23:16] != candidate.rob_idx
          || int'(info[24]) != candidate.thread || !port_fits(
              candidate, info[7:4]
          ) || int'(info[12:8]) >= part_entries(
              info[7:4]
          ))
        continue;
      foreach (since_clear[j])
      if (j != i && since_clear[j].definite && since_clear[j].latest < candidate.earliest)
        earlier = 1'b1;
      if (!earlier) info_match.push_back(candidate);
    end
    if (info_match.size() == 0) begin
      book.error($sformatf(
                 "LOG_INFO %h matches none of the %0d errors since the last clear",
                 info,
                 since_clear.size()
                 ));
      return;
    end
    log_held  = 1'b1;
    held_info = info;
    if (since_clear.size() == 1) exact_log_reads++;
  endfunction

  function void check_log_data(logic [APB_DATA_W-1:0] data);
    bit found = 1'b0;
    if (!log_held) begin
      if (data != '0) book.error($sformatf("LOG_DATA %h while the log is empty", data));
      return;
    end
    if (held_data_known) begin
      if (data != held_data)
        book.error($sformatf("LOG_DATA %h changed from %h without a clear", data, held_data));
      return;
    end
    if (data[APB_DATA_W-1:17] != '0) book.error($sformatf("LOG_DATA %h: reserved bits set", data));
    foreach (info_match[i]) begin
      rn_error_event candidate = info_match[i];
      if (found) break;
      if (candidate.kind == ERR_PARITY) found = data == '0;
      else
        foreach (candidate.tags[j])
        if (!found && data[7:0] == 8'(tag_idx(candidate.tags[j]))
            && data[16] == tag_is_fp(candidate.tags[j]) && syndrome_fits(
                candidate.masks[j], data[15:8], 1'b0
            )) begin
          void'(syndrome_fits(candidate.masks[j], data[15:8], 1'b1));
          found = 1'b1;
        end
    end
    if (!found)
      book.error(
          $sformatf(
          "LOG_DATA %h names no flipped register of the logged error (%s)", data, info_match[0].what
          ));
    held_data = data;
    held_data_known = 1'b1;
  endfunction

  // SYNDROMES
  // A flipped check bit gives its own bit. A flipped data bit gives an odd
  // column, the same one every time and unlike any other bit's, and two
  // flipped bits give the sum of their columns.
  function bit syndrome_fits(logic [WORD_W-1:0] mask, ecc_t syndrome, bit learn);
    int bits[$];
    for (int i = 0; i < WORD_W; i++) if (mask[i]) bits.push_back(i);
    if (bits.size() == 1) return column_fits(bits[0], syndrome, learn);
    if (bits.size() != 2 || syndrome == '0 || $countones(syndrome) % 2 != 0) return 1'b0;
    if (known(bits[0]) && known(bits[1]))
      return syndrome == (expected(bits[0]) ^ expected(bits[1]));
    return 1'b1;
  endfunction

  function bit known(int bit_index);
    return bit_index >= XLEN || column_known[bit_index];
  endfunction

  function ecc_t expected(int bit_index);
    return bit_index >= XLEN ? ecc_t'(1) << (bit_index - XLEN) : column[bit_index];
  endfunction

  function bit column_fits(int bit_index, ecc_t syndrome, bit learn);
    if (bit_index >= XLEN) return syndrome == expected(bit_index);
    if ($countones(syndrome) % 2 != 1 || $countones(syndrome) == 1) return 1'b0;
    if (column_known[bit_index]) return syndrome == column[bit_index];
    foreach (column_known[i]) if (column_known[i] && column[i] == syndrome) return 1'b0;
    if (learn) begin
      column[bit_index] = syndrome;
      column_known[bit_index] = 1'b1;
    end
    return 1'b1;
  endfunction
endclass

// CORRECTED-ERROR COUNT OF A DIRECTED CASE
// Each operand check that found flipped registers, with how its micro-op
// left the check. Cycles are relative to any origin the test chooses.
typedef enum int {
  CHECK_LIVE,               // at the end of its execute cycle, or squashed in R1
  CHECK_REMOVED,            // plain path, removed by a cancel in RR or EX
  CHECK_RESELECTED,         // removed in RR and selected again in the cycle after the cancel
  CHECK_CORRECTED_REMOVED,  // corrected path, removed by a cancel
  CHECK_KILLED              // removed by a kill or a flush of its thread
} check_end_e;

class rn_count_check;
  int execute;
  int registers;
  check_end_e how;
  string what;
endclass

// The rules of the interface for CNT_CORR:
// - A check counts every flipped register it read before the scrub wrote it,
//   except those its entry was reissued for on the corrected path.
// - It counts at the end of its execute cycle plus two. A check removed in
//   RR executes, for this purpose, in the cycle after its read.
// - A removed plain check counts like a live one. A removed check whose
//   micro-op is selected again in the cycle after the cancel, a removed
//   corrected check and a killed or flushed one count nothing.
class rn_count_model;
  localparam int EVENT_LAG = 2;

  rn_count_check checks[$];

  function void clear();
    checks.delete();
  endfunction

  // A read finds the flip when it comes before the scrub's write
  static function bit finds(int read, int scrub_write);
    return scrub_write < 0 || read < scrub_write;
  endfunction

  static function bit counts(check_end_e how);
    return how inside {CHECK_LIVE, CHECK_REMOVED};
  endfunction

  function void check(int execute, int registers, check_end_e how, string what);
    rn_count_check entry = new();
    entry.execute = execute;
    entry.registers = registers;
    entry.how = how;
    entry.what = what;
    checks.push_back(entry);
  endfunction

  // The value an APB read with this access cycle returns
  function int seen_at(int access);
    int total = 0;
    foreach (checks[i])
    if (counts(checks[i].how) && checks[i].execute + EVENT_LAG < access)
      total += checks[i].registers;
    return total;
  endfunction

  function int total();
    int sum = 0;
    foreach (checks[i]) if (counts(checks[i].how)) sum += checks[i].registers;
    return sum;
  endfunction

  function string describe();
    string text = "";
    foreach (checks[i])
      text = {text, $sformatf(" [%s: E %0d, %0d, %s]", checks[i].what, checks[i].execute,
                              checks[i].registers, checks[i].how.name())};
    return text;
  endfunction
endclass
