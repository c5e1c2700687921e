#include <stdint.h>

#define WORDS 512
#define BYTES 2000
#define OFFSET 3

static uint64_t source[WORDS];
static uint64_t target[WORDS];

static void copy_words(uint64_t *to, const uint64_t *from, long count)
{
	for (long i = 0; i < count; i += 4) {
		uint64_t a = from[i];
		uint64_t b = from[i + 1];
		uint64_t c = from[i + 2];
		uint64_t d = from[i + 3];
		to[i] = a;
		to[i + 1] = b;
		to[i + 2] = c;
		to[i + 3] = d;
	}
}

static void copy_bytes(uint8_t *to, const uint8_t *from, long count)
{
	while (count-- > 0)
		*to++ = *from++;
}

static long compare_bytes(const uint8_t *left, const uint8_t *right, long count)
{
	long differences = 0;

	for (long i = 0; i < count; i++)
		differences += left[i] != right[i];
	return differences;
}

int main(void)
{
	uint64_t seed = 7;

	for (int i = 0; i < WORDS; i++) {
		seed = seed * 6364136223846793005ull + 1442695040888963407ull;
		source[i] = seed;
	}

	copy_words(target, source, WORDS);
	long differences = compare_bytes((uint8_t *)target, (uint8_t *)source, sizeof target);

	// misaligned byte copy into the cleared buffer
	for (int i = 0; i < WORDS; i++)
		target[i] = 0;
	copy_bytes((uint8_t *)target + OFFSET, (uint8_t *)source + 1, BYTES);
	differences += compare_bytes((uint8_t *)target + OFFSET, (uint8_t *)source + 1, BYTES);
	differences += ((uint8_t *)target)[OFFSET - 1] != 0 || ((uint8_t *)target)[OFFSET + BYTES] != 0;

	return differences != 0;
}
