/* Far atomic operations on a whole line, called over DPI by the unit testbench */
#include <stdint.h>
#include <string.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define LINE_BYTES 64

enum { OPCODE_STORE = 0x20, OPCODE_LOAD = 0x28, OPCODE_SWAP = 0x30, OPCODE_COMPARE = 0x31 };
enum { OP_ADD, OP_CLR, OP_EOR, OP_SET, OP_SMAX, OP_SMIN, OP_UMAX, OP_UMIN };

static void unpack(const svBitVecVal *bits, uint8_t *bytes, int count) {
  for (int i = 0; i < count; i++) bytes[i] = (uint8_t)(bits[i / 4] >> (8 * (i % 4)));
}

static void pack(const uint8_t *bytes, svBitVecVal *bits, int count) {
  for (int i = 0; i < count / 4; i++) bits[i] = 0;
  for (int i = 0; i < count; i++) bits[i / 4] |= (svBitVecVal)bytes[i] << (8 * (i % 4));
}

static void pack_mask(const uint8_t *flags, svBitVecVal *bits) {
  bits[0] = 0;
  bits[1] = 0;
  for (int i = 0; i < LINE_BYTES; i++)
    if (flags[i]) bits[i / 32] |= 1u << (i % 32);
}

/* Little-endian value of n bytes */
static uint64_t get(const uint8_t *p, int n) {
  uint64_t value = 0;
  for (int i = n - 1; i >= 0; i--) value = (value << 8) | p[i];
  return value;
}

static void put(uint8_t *p, int n, uint64_t value) {
  for (int i = 0; i < n; i++) p[i] = (uint8_t)(value >> (8 * i));
}

static int64_t to_signed(uint64_t value, int n) {
  int shift = 64 - 8 * n;
  return (int64_t)(value << shift) >> shift;
}

static uint64_t alu(int op, uint64_t mem, uint64_t opnd, int n) {
  uint64_t mask = n == 8 ? ~0ull : (1ull << (8 * n)) - 1;
  switch (op) {
    case OP_ADD: return (mem + opnd) & mask;
    case OP_CLR: return mem & ~opnd;
    case OP_EOR: return mem ^ opnd;
    case OP_SET: return mem | opnd;
    case OP_SMAX: return to_signed(mem, n) > to_signed(opnd, n) ? mem : opnd;
    case OP_SMIN: return to_signed(mem, n) < to_signed(opnd, n) ? mem : opnd;
    case OP_UMAX: return mem > opnd ? mem : opnd;
    default: return mem < opnd ? mem : opnd;
  }
}

/*
 * line: the 64-byte line before the operation. operand: the 64 bytes of the
 * NonCopyBackWrData transfer, operand at Addr[5:0] upward. Returns the line
 * after the operation, the bytes written, the CompData line (original target
 * bytes, zero elsewhere) and its byte enables.
 */
void atomic_ref(int opcode, int size, int offset, const svBitVecVal *line_bits,
                const svBitVecVal *operand_bits, svBit line_err, svBit operand_err,
                svBitVecVal *data_bits, svBitVecVal *write_be_bits, svBitVecVal *old_bits,
                svBitVecVal *target_be_bits) {
  uint8_t line[LINE_BYTES], operand[LINE_BYTES], data[LINE_BYTES], old[LINE_BYTES];
  uint8_t written[LINE_BYTES], target[LINE_BYTES];
  uint8_t value[16];
  int bytes = 1 << size;
  int target_bytes = opcode == OPCODE_COMPARE ? bytes / 2 : bytes;
  int apply = !line_err && !operand_err;

  unpack(line_bits, line, LINE_BYTES);
  unpack(operand_bits, operand, LINE_BYTES);
  memcpy(data, line, LINE_BYTES);
  memset(old, 0, LINE_BYTES);
  memset(written, 0, LINE_BYTES);
  memset(target, 0, LINE_BYTES);

  if (opcode == OPCODE_COMPARE) {
    memcpy(value, operand + offset + target_bytes, target_bytes);
    if (memcmp(line + offset, operand + offset, target_bytes) != 0) apply = 0;
  } else if (opcode == OPCODE_SWAP) {
    memcpy(value, operand + offset, bytes);
  } else {
    uint64_t result = alu(opcode & 7, get(line + offset, bytes), get(operand + offset, bytes), bytes);
    put(value, bytes, result);
  }

  for (int i = 0; i < target_bytes; i++) {
    target[offset + i] = 1;
    if (!line_err && !operand_err) old[offset + i] = line[offset + i];
    if (apply) {
      data[offset + i] = value[i];
      written[offset + i] = 1;
    }
  }

  pack(data, data_bits, LINE_BYTES);
  pack(old, old_bits, LINE_BYTES);
  pack_mask(written, write_be_bits);
  pack_mask(target, target_be_bits);
}

#ifdef __cplusplus
}
#endif
