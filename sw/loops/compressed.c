#include <stdint.h>

#define COUNT 64
#define ROUNDS 16

uint64_t compressed_loop(const uint64_t *data, long count, long rounds);

static uint64_t data[COUNT];

static uint64_t sign_extend_word(uint64_t value)
{
	return (uint64_t)(int64_t)(int32_t)(uint32_t)value;
}

static uint64_t reference(const uint64_t *values, long count, long rounds)
{
	uint64_t sum = 0;

	for (long round = 0; round < rounds; round++) {
		for (long i = 0; i < count; i++) {
			uint64_t x = values[i];
			uint64_t y = (x << 13) ^ x;
			y ^= y >> 7;
			sum += y;

			uint64_t z = (uint64_t)((int64_t)((sum << 17) | y) >> 3) & x;
			sum -= z;
			y = sign_extend_word(y + 5);
			x = sign_extend_word(x - y);
			sum += x;
			sum += (x & ~(uint64_t)15) >> 1;
			sum ^= (uint64_t)(count - i - 1);
			sum += 7;
		}
	}
	return sum;
}

int main(void)
{
	uint64_t seed = 17;

	for (int i = 0; i < COUNT; i++) {
		seed = seed * 6364136223846793005ull + 1442695040888963407ull;
		data[i] = seed;
	}
	return compressed_loop(data, COUNT, ROUNDS) != reference(data, COUNT, ROUNDS);
}
