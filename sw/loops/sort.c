#include <stdint.h>

#define INSERTION_LENGTH 160
#define BUBBLE_LENGTH 48

static int32_t insertion_data[INSERTION_LENGTH];
static int32_t bubble_data[BUBBLE_LENGTH];

static void insertion_sort(int32_t *data, int length)
{
	for (int i = 1; i < length; i++) {
		int32_t key = data[i];
		int j = i - 1;
		while (j >= 0 && data[j] > key) {
			data[j + 1] = data[j];
			j--;
		}
		data[j + 1] = key;
	}
}

static void bubble_sort(int32_t *data, int length)
{
	for (int end = length - 1; end > 0; end--) {
		int swapped = 0;
		for (int i = 0; i < end; i++) {
			if (data[i] > data[i + 1]) {
				int32_t value = data[i];
				data[i] = data[i + 1];
				data[i + 1] = value;
				swapped = 1;
			}
		}
		if (!swapped)
			break;
	}
}

static int64_t fill(int32_t *data, int length, uint32_t seed)
{
	int64_t sum = 0;

	for (int i = 0; i < length; i++) {
		seed = seed * 1103515245u + 12345u;
		data[i] = (int32_t)seed >> 8;
		sum += data[i];
	}
	return sum;
}

static int unsorted(const int32_t *data, int length, int64_t sum)
{
	int errors = 0;

	for (int i = 0; i < length; i++) {
		sum -= data[i];
		errors += i > 0 && data[i - 1] > data[i];
	}
	return errors + (sum != 0);
}

int main(void)
{
	int64_t insertion_sum = fill(insertion_data, INSERTION_LENGTH, 11);
	int64_t bubble_sum = fill(bubble_data, BUBBLE_LENGTH, 29);

	insertion_sort(insertion_data, INSERTION_LENGTH);
	bubble_sort(bubble_data, BUBBLE_LENGTH);

	return unsorted(insertion_data, INSERTION_LENGTH, insertion_sum) +
	       unsorted(bubble_data, BUBBLE_LENGTH, bubble_sum);
}
