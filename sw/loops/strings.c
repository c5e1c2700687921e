#define ROUNDS 8

static const char *const words[] = {
	"instruction", "instructions", "instance", "micro-op cache", "micro-op queue",
	"decoder", "decode", "fetch target queue", "fetch", "aligner",
	"predecoder", "window", "windows", "", "a", "path controller",
};

#define WORD_COUNT (int)(sizeof words / sizeof words[0])

static long string_length(const char *text)
{
	const char *end = text;

	while (*end)
		end++;
	return end - text;
}

static int string_compare(const char *left, const char *right)
{
	while (*left && *left == *right) {
		left++;
		right++;
	}
	return (unsigned char)*left - (unsigned char)*right;
}

int main(void)
{
	long total_length = 0;
	int less = 0;
	int greater = 0;
	int equal = 0;

	for (int round = 0; round < ROUNDS; round++) {
		for (int i = 0; i < WORD_COUNT; i++) {
			total_length += string_length(words[i]);
			for (int j = 0; j < WORD_COUNT; j++) {
				int order = string_compare(words[i], words[j]);
				less += order < 0;
				greater += order > 0;
				equal += order == 0;
			}
		}
	}

	// every word is distinct, so the order is strict and antisymmetric
	long expected_length = 0;
	for (int i = 0; i < WORD_COUNT; i++)
		for (const char *c = words[i]; *c; c++)
			expected_length++;
	return less != greater || equal != ROUNDS * WORD_COUNT || total_length != ROUNDS * expected_length;
}
