#include <stdint.h>

#define LENGTH 256
#define ROUNDS 8

static int64_t x_int[LENGTH];
static int64_t y_int[LENGTH];
static double x_fp[LENGTH];
static double y_fp[LENGTH];

static int64_t dot_int(const int64_t *x, const int64_t *y, int length)
{
	int64_t sum = 0;

	for (int i = 0; i < length; i++)
		sum += x[i] * y[i];
	return sum;
}

static void saxpy_int(int64_t a, const int64_t *x, int64_t *y, int length)
{
	for (int i = 0; i < length; i++)
		y[i] = a * x[i] + y[i];
}

static double dot_fp(const double *x, const double *y, int length)
{
	double sum = 0.0;

	for (int i = 0; i < length; i++)
		sum += x[i] * y[i];
	return sum;
}

static void saxpy_fp(double a, const double *x, double *y, int length)
{
	for (int i = 0; i < length; i++)
		y[i] = a * x[i] + y[i];
}

int main(void)
{
	uint32_t seed = 3;
	int mismatches = 0;

	// small integers keep every double result exact
	for (int i = 0; i < LENGTH; i++) {
		seed = seed * 1664525u + 1013904223u;
		x_int[i] = (int64_t)(seed >> 24) - 128;
		y_int[i] = (int64_t)((seed >> 8) & 0xff) - 128;
		x_fp[i] = (double)x_int[i];
		y_fp[i] = (double)y_int[i];
	}

	for (int round = 0; round < ROUNDS; round++) {
		int64_t a = round - 3;
		saxpy_int(a, x_int, y_int, LENGTH);
		saxpy_fp((double)a, x_fp, y_fp, LENGTH);
		mismatches += dot_fp(x_fp, y_fp, LENGTH) != (double)dot_int(x_int, y_int, LENGTH);
	}
	return mismatches;
}
