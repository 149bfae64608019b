// ARCHITECTURAL INTERPRETER
class rn_ref_model;
  xdata_t regs[32];
  xdata_t pc;
  byte unsigned memory[xdata_t];
  xdata_t reset_pc = 64'h0000_0000_8000_0000;

  function void reset();
    foreach (regs[i]) regs[i] = '0;
    pc = reset_pc;
  endfunction

  function byte unsigned read_byte(xdata_t addr);
    if (memory.exists(addr)) return memory[addr];
    return memory_default(addr);
  endfunction

  function xdata_t read_memory(xdata_t addr, int bytes);
    xdata_t value = '0;
    for (int i = 0; i < bytes; i++) value[8*i+:8] = read_byte(addr + xdata_t'(i));
    return value;
  endfunction

  function void execute(rn_instr instr, ref rn_uop uops[$]);
    rn_uop  uop = new();
    xdata_t a = regs[instr.rs1];
    xdata_t b = regs[instr.rs2];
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
    uop.arch_dest = instr.rd;
    uop.check_data = 1'b1;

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
    end else if (uop_is_load(instr.uop)) begin
      uop.address = a + imm_value(instr.imm);
      uop.result =
          ref_load_extend(instr.uop, read_memory(uop.address, mem_bytes(uop_mem_size(instr.uop))));
    end else if (uop_is_store(instr.uop)) begin
      uop.address = a + imm_value(instr.imm);
      uop.result = uop.address;
      uop.arch_dest = 0;
    end else begin
      uop.result = ref_alu(instr.uop, a, operand);
    end

    // A destination of register 0 is written nowhere, so only branches and
    // stores, which define their data, are checked without one.
    if (uop.arch_dest == 0 && !uop_is_branch(instr.uop) && !uop_is_store(instr.uop))
      uop.check_data = 1'b0;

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
      data.check_data = 1'b1;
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

  function void undo(rn_uop uop);
    if (uop.arch_dest != 0) regs[uop.arch_dest] = uop.old_value;
    for (int i = uop.memory_count - 1; i >= 0; i--) begin
      xdata_t addr = uop.memory_address + xdata_t'(i);
      if (uop.memory_had[i]) memory[addr] = uop.memory_old[i];
      else memory.delete(addr);
    end
  endfunction
endclass
