// RISC-V AMO results, written from the ISA definitions

// Reference: memory value m and register value r of the access width
function automatic longint unsigned amo_ref64(amo_op_e op, longint unsigned m, longint unsigned r);
  longint sm;
  longint sr;
  sm = longint'(m);
  sr = longint'(r);
  case (op)
    AMO_SWAP: return r;
    AMO_ADD:  return m + r;
    AMO_XOR:  return m ^ r;
    AMO_AND:  return m & r;
    AMO_OR:   return m | r;
    AMO_MIN:  return (sm < sr) ? m : r;
    AMO_MAX:  return (sm > sr) ? m : r;
    AMO_MINU: return (m < r) ? m : r;
    AMO_MAXU: return (m > r) ? m : r;
    default:  return 64'hx;
  endcase
endfunction

function automatic int unsigned amo_ref32(amo_op_e op, int unsigned m, int unsigned r);
  int sm;
  int sr;
  sm = int'(m);
  sr = int'(r);
  case (op)
    AMO_SWAP: return r;
    AMO_ADD:  return m + r;
    AMO_XOR:  return m ^ r;
    AMO_AND:  return m & r;
    AMO_OR:   return m | r;
    AMO_MIN:  return (sm < sr) ? m : r;
    AMO_MAX:  return (sm > sr) ? m : r;
    AMO_MINU: return (m < r) ? m : r;
    AMO_MAXU: return (m > r) ? m : r;
    default:  return 32'hx;
  endcase
endfunction

// Memory word after the op. The store queue keeps a word operand at its
// byte place, so the other half of the operand is not part of the op.
function automatic longint unsigned expect_word(mem_kind_e k, amo_op_e op, mem_size_e s, bit high,
                                                longint unsigned m, longint unsigned r);
  int unsigned m32;
  int unsigned r32;
  int unsigned n32;
  longint unsigned n;
  if (k == KIND_LR) return m;
  if (s == SIZE_D) return (k == KIND_SC) ? r : amo_ref64(op, m, r);
  m32 = high ? m[63:32] : m[31:0];
  r32 = high ? r[63:32] : r[31:0];
  n32 = (k == KIND_SC) ? r32 : amo_ref32(op, m32, r32);
  n   = m;
  if (high) n[63:32] = n32;
  else n[31:0] = n32;
  return n;
endfunction
