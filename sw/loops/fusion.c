#include <stdint.h>

#define COUNT 700

uint64_t fusion_loop(long count);
extern const uint64_t fusion_table[8];

static uint64_t zero_extend_word(uint64_t value)
{
	return value & 0xffffffffu;
}

static uint64_t reference(long count)
{
	uint64_t sum = 0;

	for (uint64_t n = count; n != 0; n--) {
		sum += 0x12345678;
		sum ^= zero_extend_word(sum);
		sum += n;
		sum ^= (uint64_t)-0x0abcdef1;
		sum -= n;
		sum ^= sum >> 7;
		sum += fusion_table[n & 7];
		sum ^= 0x00c0ffee;
		sum += zero_extend_word(sum);
		sum += 3;
		sum += 0x5001;
		sum += (sum << 32) >> 31;
		sum += n;
		sum ^= 0xffffffff7ffff801ull;
		sum += zero_extend_word(sum);
		sum += 0x12005;
	}
	return sum;
}

int main(void)
{
	return fusion_loop(COUNT) != reference(COUNT);
}
