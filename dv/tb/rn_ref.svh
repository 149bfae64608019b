// FP results come from the C reference through DPI-C. Singles are NaN-boxed
// in the 64-bit word and flags are in fflags order.
import "DPI-C" function void rn_fp_ref(
  input int uop,
  input int fmt,
  input int rm,
  input longint unsigned a,
  input longint unsigned b,
  input longint unsigned c,
  output longint unsigned result,
  output int flags
);

// RISC-V SEMANTICS
function automatic xdata_t sext32(logic [31:0] value);
  return {{32{value[31]}}, value};
endfunction

function automatic xdata_t imm_value(logic [IMM_W-1:0] imm);
  return {{(XLEN - IMM_W) {imm[IMM_W-1]}}, imm};
endfunction

function automatic bit uop_is_branch(uop_e uop);
  return uop inside {UOP_BEQ, UOP_BNE, UOP_BLT, UOP_BGE, UOP_BLTU, UOP_BGEU};
endfunction

function automatic bit uop_is_jump(uop_e uop);
  return uop inside {UOP_JAL, UOP_JALR};
endfunction

function automatic bit uop_is_store(uop_e uop);
  return uop inside {UOP_SB, UOP_SH, UOP_SW, UOP_SD};
endfunction

function automatic mem_size_e uop_mem_size(uop_e uop);
  case (uop)
    UOP_LB, UOP_LBU, UOP_SB: return MEM_BYTE;
    UOP_LH, UOP_LHU, UOP_SH: return MEM_HALF;
    UOP_LW, UOP_LWU, UOP_SW, UOP_FLW: return MEM_WORD;
    default: return MEM_DOUBLE;
  endcase
endfunction

// FP REGISTER CLASSES
// Which registers of an instruction are FP registers. A store's data source
// is an FP register when the instruction says so (FSW, FSD).
function automatic bit uop_writes_fp(uop_e uop);
  return uop inside {UOP_FLW, UOP_FLD} || (uop_is_fp(uop) && !uop_fp_int_dest(uop));
endfunction

function automatic int fp_source_count(uop_e uop);
  if (uop_is_fma(uop)) return 3;
  if (uop inside {UOP_FADD, UOP_FSUB, UOP_FMUL, UOP_FDIV, UOP_FSGNJ, UOP_FSGNJN, UOP_FSGNJX,
                  UOP_FMIN, UOP_FMAX, UOP_FEQ, UOP_FLT, UOP_FLE})
    return 2;
  return 1;
endfunction

function automatic bit uop_reads_fp(uop_e uop, int source);
  if (!uop_is_fp(uop)) return 1'b0;
  if (source == 0) return !uop_fp_int_src(uop);
  return source < fp_source_count(uop);
endfunction

function automatic bit uop_mem_unsigned(uop_e uop);
  return uop inside {UOP_LBU, UOP_LHU, UOP_LWU};
endfunction

function automatic int mem_bytes(mem_size_e size);
  return 1 << int'(size);
endfunction

function automatic xdata_t ref_alu(uop_e uop, xdata_t a, xdata_t b);
  case (uop)
    UOP_ADD:  return a + b;
    UOP_SUB:  return a - b;
    UOP_SLL:  return a << b[5:0];
    UOP_SLT:  return xdata_t'($signed(a) < $signed(b));
    UOP_SLTU: return xdata_t'(a < b);
    UOP_XOR:  return a ^ b;
    UOP_SRL:  return a >> b[5:0];
    UOP_SRA:  return $signed(a) >>> b[5:0];
    UOP_OR:   return a | b;
    UOP_AND:  return a & b;
    UOP_ADDW: return sext32(a[31:0] + b[31:0]);
    UOP_SUBW: return sext32(a[31:0] - b[31:0]);
    UOP_SLLW: return sext32(a[31:0] << b[4:0]);
    UOP_SRLW: return sext32(a[31:0] >> b[4:0]);
    UOP_SRAW: return sext32($signed(a[31:0]) >>> b[4:0]);
    default:  return '0;
  endcase
endfunction

function automatic bit ref_branch_taken(uop_e uop, xdata_t a, xdata_t b);
  case (uop)
    UOP_BEQ:  return a == b;
    UOP_BNE:  return a != b;
    UOP_BLT:  return $signed(a) < $signed(b);
    UOP_BGE:  return $signed(a) >= $signed(b);
    UOP_BLTU: return a < b;
    UOP_BGEU: return a >= b;
    default:  return 1'b1;
  endcase
endfunction

// Division overflow and division by zero are decided before any divide
// is evaluated, because a C++ model traps on the most negative quotient.
function automatic xdata_t ref_mdu(uop_e uop, xdata_t a, xdata_t b);
  logic [127:0] product;
  logic [31:0] a32, b32;
  logic signed [63:0] sa, sb;
  logic signed [31:0] sa32, sb32;
  a32  = a[31:0];
  b32  = b[31:0];
  sa   = a;
  sb   = b;
  sa32 = a32;
  sb32 = b32;
  case (uop)
    UOP_MUL:   return a * b;
    UOP_MULH: begin
      product = {{64{a[63]}}, a} * {{64{b[63]}}, b};
      return product[127:64];
    end
    UOP_MULHSU: begin
      product = {{64{a[63]}}, a} * {64'd0, b};
      return product[127:64];
    end
    UOP_MULHU: begin
      product = {64'd0, a} * {64'd0, b};
      return product[127:64];
    end
    UOP_MULW:  return sext32(a32 * b32);
    UOP_DIV: begin
      if (b == '0) return '1;
      if (a == 64'h8000_0000_0000_0000 && b == '1) return a;
      return sa / sb;
    end
    UOP_DIVU:  return (b == '0) ? '1 : a / b;
    UOP_REM: begin
      if (b == '0) return a;
      if (a == 64'h8000_0000_0000_0000 && b == '1) return '0;
      return sa % sb;
    end
    UOP_REMU:  return (b == '0) ? a : a % b;
    UOP_DIVW: begin
      if (b32 == '0) return '1;
      if (a32 == 32'h8000_0000 && b32 == '1) return sext32(a32);
      return sext32(sa32 / sb32);
    end
    UOP_DIVUW: return (b32 == '0) ? '1 : sext32(a32 / b32);
    UOP_REMW: begin
      if (b32 == '0) return sext32(a32);
      if (a32 == 32'h8000_0000 && b32 == '1) return '0;
      return sext32(sa32 % sb32);
    end
    UOP_REMUW: return (b32 == '0) ? sext32(a32) : sext32(a32 % b32);
    default:   return '0;
  endcase
endfunction

function automatic xdata_t ref_load_extend(uop_e uop, xdata_t raw);
  case (uop)
    UOP_LB:  return {{56{raw[7]}}, raw[7:0]};
    UOP_LH:  return {{48{raw[15]}}, raw[15:0]};
    UOP_LW:  return {{32{raw[31]}}, raw[31:0]};
    UOP_LBU: return {56'd0, raw[7:0]};
    UOP_LHU: return {48'd0, raw[15:0]};
    UOP_LWU: return {32'd0, raw[31:0]};
    UOP_FLW: return {32'hffff_ffff, raw[31:0]};
    default: return raw;
  endcase
endfunction

// Memory that was never written reads as a hash of its address
function automatic byte unsigned memory_default(xdata_t addr);
  xdata_t mixed;
  mixed = (addr ^ 64'h5bd1_e995_3c6e_f372) * 64'h9e37_79b9_7f4a_7c15;
  return mixed[63:56];
endfunction
