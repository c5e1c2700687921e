#include <stdint.h>

#define COUNT 600

uint64_t nops_loop(long count);

static uint64_t reference(long count)
{
	uint64_t sum = 0;

	for (uint64_t n = count; n != 0; n--) {
		sum += 1;
		sum ^= n;
		sum += 0x13579bdf;
		sum += (uint64_t)-0x2468ace;
		sum += n;
		sum ^= n;
		sum += sum >> 3;
		sum += sum >> 5;
		sum += 3;
		sum -= n;
		sum += n & 1;
		sum += (n & 1) << 4;
		sum ^= (n & 1) << 4;
		sum -= n;
		sum += 5;
		if (n & 1)
			sum ^= 0x55;
	}
	return sum;
}

int main(void)
{
	return nops_loop(COUNT) != reference(COUNT);
}
