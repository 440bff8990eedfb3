/* CRC-16 reference, table driven, one byte at a time */

#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

static uint16_t crc_table[256];
static int crc_table_ready;

/* Fill the table: the remainder of each byte value shifted into the top */
static void build_table(void) {
  for (unsigned value = 0; value < 256; value++) {
    uint16_t remainder = (uint16_t)(value << 8);
    for (int bit = 0; bit < 8; bit++) {
      remainder = (remainder & 0x8000u) ? (uint16_t)((remainder << 1) ^ 0x1021u)
                                        : (uint16_t)(remainder << 1);
    }
    crc_table[value] = remainder;
  }
  crc_table_ready = 1;
}

static uint16_t crc_byte(uint16_t crc, uint8_t byte) {
  if (!crc_table_ready) {
    build_table();
  }
  return (uint16_t)((crc << 8) ^ crc_table[((crc >> 8) ^ byte) & 0xFFu]);
}

/* Advance the CRC over one 32-bit word, most significant byte first */
int crc16_ref_word(int crc, int word) {
  uint32_t value = (uint32_t)word;
  uint16_t result = (uint16_t)crc;
  for (int shift = 24; shift >= 0; shift -= 8) {
    result = crc_byte(result, (uint8_t)(value >> shift));
  }
  return result;
}

/* Advance the CRC over one 16-bit half word, most significant byte first */
int crc16_ref_half(int crc, int half) {
  uint16_t result = crc_byte((uint16_t)crc, (uint8_t)((unsigned)half >> 8));
  return crc_byte(result, (uint8_t)half);
}

/* Published check value of this CRC (init 0xFFFF, no reflection) over "123456789" */
int crc16_ref_check(void) {
  const char *text = "123456789";
  uint16_t crc = 0xFFFFu;
  for (size_t index = 0; index < strlen(text); index++) {
    crc = crc_byte(crc, (uint8_t)text[index]);
  }
  return crc == 0x29B1u;
}

#ifdef __cplusplus
}
#endif
