#include <stdint.h>

#define SIZE_INT 14
#define SIZE_FP 8

static int32_t a_int[SIZE_INT][SIZE_INT], b_int[SIZE_INT][SIZE_INT], c_int[SIZE_INT][SIZE_INT];
static double a_fp[SIZE_FP][SIZE_FP], b_fp[SIZE_FP][SIZE_FP], c_fp[SIZE_FP][SIZE_FP];

static void multiply_int(void)
{
	for (int i = 0; i < SIZE_INT; i++)
		for (int j = 0; j < SIZE_INT; j++) {
			int32_t sum = 0;
			for (int k = 0; k < SIZE_INT; k++)
				sum += a_int[i][k] * b_int[k][j];
			c_int[i][j] = sum;
		}
}

static void multiply_fp(void)
{
	for (int i = 0; i < SIZE_FP; i++)
		for (int j = 0; j < SIZE_FP; j++) {
			double sum = 0.0;
			for (int k = 0; k < SIZE_FP; k++)
				sum += a_fp[i][k] * b_fp[k][j];
			c_fp[i][j] = sum;
		}
}

int main(void)
{
	uint32_t seed = 5;

	for (int i = 0; i < SIZE_INT; i++)
		for (int j = 0; j < SIZE_INT; j++) {
			seed = seed * 1664525u + 1013904223u;
			a_int[i][j] = (int32_t)(seed >> 26) - 32;
			b_int[i][j] = (int32_t)((seed >> 10) & 0x3f) - 32;
		}
	for (int i = 0; i < SIZE_FP; i++)
		for (int j = 0; j < SIZE_FP; j++) {
			a_fp[i][j] = a_int[i][j];
			b_fp[i][j] = b_int[i][j];
		}

	multiply_int();
	multiply_fp();

	// sum of all products equals the column sums of a dotted with the row sums of b
	int64_t total = 0;
	int64_t expected = 0;
	for (int k = 0; k < SIZE_INT; k++) {
		int64_t column = 0;
		int64_t row = 0;
		for (int i = 0; i < SIZE_INT; i++) {
			column += a_int[i][k];
			row += b_int[k][i];
			total += c_int[k][i];
		}
		expected += column * row;
	}

	int mismatches = total != expected;
	for (int i = 0; i < SIZE_FP; i++)
		for (int j = 0; j < SIZE_FP; j++) {
			int32_t sum = 0;
			for (int k = 0; k < SIZE_FP; k++)
				sum += a_int[i][k] * b_int[k][j];
			mismatches += c_fp[i][j] != (double)sum;
		}
	return mismatches;
}
