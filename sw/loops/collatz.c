#include <stdint.h>

#define COLLATZ_LIMIT 120
#define FIBONACCI_INDEX 90
#define FIBONACCI_ROUNDS 40

static int collatz_steps(uint64_t n)
{
	int steps = 0;

	while (n != 1) {
		n = n & 1 ? 3 * n + 1 : n >> 1;
		steps++;
	}
	return steps;
}

static uint64_t fibonacci_iterative(int index)
{
	uint64_t previous = 0;
	uint64_t current = 1;

	for (int i = 0; i < index; i++) {
		uint64_t next = previous + current;
		previous = current;
		current = next;
	}
	return previous;
}

// fast doubling: F(2k) = F(k) (2 F(k+1) - F(k)), F(2k+1) = F(k)^2 + F(k+1)^2
static uint64_t fibonacci_doubling(int index)
{
	uint64_t f = 0;
	uint64_t g = 1;

	for (int bit = 6; bit >= 0; bit--) {
		uint64_t even = f * (2 * g - f);
		uint64_t odd = f * f + g * g;
		if ((index >> bit) & 1) {
			f = odd;
			g = even + odd;
		} else {
			f = even;
			g = odd;
		}
	}
	return f;
}

int main(void)
{
	int longest = 0;
	uint64_t longest_start = 0;

	for (uint64_t n = 1; n <= COLLATZ_LIMIT; n++) {
		int steps = collatz_steps(n);
		if (steps > longest) {
			longest = steps;
			longest_start = n;
		}
	}

	uint64_t sum = 0;
	for (int round = 0; round < FIBONACCI_ROUNDS; round++)
		sum += fibonacci_iterative(FIBONACCI_INDEX - round) - fibonacci_doubling(FIBONACCI_INDEX - round);

	// 97 has the longest trajectory below 120, at 118 steps
	return sum != 0 || collatz_steps(27) != 111 || longest_start != 97 || longest != 118;
}
