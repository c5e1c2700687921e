#include <stdint.h>

#define LENGTH 384
#define TABLE_ROUNDS 4
#define POLYNOMIAL 0xedb88320u

static uint8_t message[LENGTH];
static uint32_t table[256];

static uint32_t crc32_bitwise(const uint8_t *data, int length)
{
	uint32_t crc = ~0u;

	for (int i = 0; i < length; i++) {
		crc ^= data[i];
		for (int bit = 0; bit < 8; bit++)
			crc = (crc >> 1) ^ (POLYNOMIAL & -(crc & 1));
	}
	return ~crc;
}

static void build_table(void)
{
	for (uint32_t i = 0; i < 256; i++) {
		uint32_t crc = i;
		for (int bit = 0; bit < 8; bit++)
			crc = crc & 1 ? (crc >> 1) ^ POLYNOMIAL : crc >> 1;
		table[i] = crc;
	}
}

static uint32_t crc32_table(const uint8_t *data, int length)
{
	uint32_t crc = ~0u;

	for (int i = 0; i < length; i++)
		crc = (crc >> 8) ^ table[(crc ^ data[i]) & 0xff];
	return ~crc;
}

int main(void)
{
	static const uint8_t digits[] = "123456789";
	uint32_t seed = 1;

	for (int i = 0; i < LENGTH; i++) {
		seed = seed * 1103515245u + 12345u;
		message[i] = seed >> 24;
	}

	uint32_t bitwise = crc32_bitwise(message, LENGTH);
	build_table();
	uint32_t tabled = 0;
	for (int round = 0; round < TABLE_ROUNDS; round++)
		tabled |= crc32_table(message, LENGTH) ^ bitwise;

	// CRC-32 check value of the nine ASCII digits
	if (crc32_bitwise(digits, 9) != 0xcbf43926u || crc32_table(digits, 9) != 0xcbf43926u)
		return 1;
	return tabled != 0;
}
