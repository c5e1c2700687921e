#include <stdint.h>

#define ROUNDS 12
#define CALLS 150

uint64_t patch_target(uint64_t value);

// SLOTS OF PATCH_TARGET
enum { SLOT_LUI, SLOT_ADDI, SLOT_ADD, SLOT_OPERATION, SLOT_TAIL };

// ENCODINGS
enum { OPCODE_LUI = 0x37, OPCODE_OP_IMM = 0x13 };
enum { FUNCT3_ADDI = 0, FUNCT3_SLLI = 1, FUNCT3_XORI = 4 };
enum { REGISTER_A0 = 10, REGISTER_A1 = 11 };
enum { OPERATION_ADD, OPERATION_XOR, OPERATION_SHIFT, OPERATIONS };
enum { TAIL_NOP, TAIL_INCREMENT, TAIL_SHIFT_ADD, TAILS };

static const uint32_t tail_words[TAILS] = {
	0x00000013,  // nop
	0x00010505,  // c.addi a0, 1; c.nop
	0x050d0506,  // c.slli a0, 1; c.addi a0, 3
};

struct version {
	int32_t constant;
	int operation;
	int32_t immediate;
	int tail;
};

static uint32_t encode_immediate(unsigned funct3, unsigned rd, unsigned rs1, int32_t immediate)
{
	return (uint32_t)immediate << 20 | rs1 << 15 | funct3 << 12 | rd << 7 | OPCODE_OP_IMM;
}

static void install(const struct version *version)
{
	volatile uint32_t *code = (volatile uint32_t *)(uintptr_t)patch_target;
	uint32_t upper = ((uint32_t)version->constant + 0x800) >> 12;
	int32_t lower = version->constant - (int32_t)(upper << 12);
	static const unsigned funct3[OPERATIONS] = { FUNCT3_ADDI, FUNCT3_XORI, FUNCT3_SLLI };

	code[SLOT_LUI] = upper << 12 | REGISTER_A1 << 7 | OPCODE_LUI;
	code[SLOT_ADDI] = encode_immediate(FUNCT3_ADDI, REGISTER_A1, REGISTER_A1, lower);
	code[SLOT_OPERATION] = encode_immediate(funct3[version->operation], REGISTER_A0, REGISTER_A0,
						version->immediate);
	code[SLOT_TAIL] = tail_words[version->tail];
	__asm__ volatile("fence.i" ::: "memory");
}

static uint64_t expected(const struct version *version, uint64_t value)
{
	value += (uint64_t)(int64_t)version->constant;
	if (version->operation == OPERATION_ADD)
		value += (uint64_t)(int64_t)version->immediate;
	else if (version->operation == OPERATION_XOR)
		value ^= (uint64_t)(int64_t)version->immediate;
	else
		value <<= version->immediate;
	if (version->tail == TAIL_INCREMENT)
		value += 1;
	else if (version->tail == TAIL_SHIFT_ADD)
		value = 2 * value + 3;
	return value;
}

int main(void)
{
	struct version version = { 0, OPERATION_ADD, 1, TAIL_NOP };
	uint32_t seed = 9;
	int errors = 0;

	for (int round = 0; round < ROUNDS; round++) {
		// the first round runs the code as linked
		if (round > 0) {
			seed = seed * 1664525u + 1013904223u;
			version.constant = (int32_t)seed >> 2;
			version.operation = round % OPERATIONS;
			version.immediate = version.operation == OPERATION_SHIFT ? round % 5 + 1 : round * 37 - 200;
			version.tail = (round / OPERATIONS) % TAILS;
			install(&version);
		}

		uint64_t sum = 0;
		uint64_t reference = 0;
		for (uint64_t call = 0; call < CALLS; call++) {
			sum += patch_target(call);
			reference += expected(&version, call);
		}
		errors += sum != reference;
	}
	return errors;
}
