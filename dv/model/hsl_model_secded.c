/* SECDED code of the reference model */
#include <stdio.h>

#include "hsl_model.h"

/*
 * Extended Hamming code. Codeword positions count from 1; positions that are
 * powers of two hold the Hamming check bits and the others hold the data bits
 * in order from bit 0. One more bit holds the parity of the whole codeword.
 */

int hm_secded_check_bits(int data_bits) {
  int hamming = 0;
  while ((1 << hamming) < data_bits + hamming + 1) hamming++;
  return hamming + 1;
}

/* Position in the codeword of each data bit */
static int data_position(int data_index) {
  int position = 0;
  int seen = -1;
  while (seen < data_index) {
    position++;
    if (position & (position - 1)) seen++;
  }
  return position;
}

static int parity64(unsigned long long value) { return __builtin_popcountll(value) & 1; }

/* Check bits: Hamming bits 0..k-1, then the overall parity at bit k */
unsigned int hm_secded_encode(unsigned long long data, int data_bits) {
  int hamming = hm_secded_check_bits(data_bits) - 1;
  unsigned int check = 0;
  int overall = 0;
  for (int index = 0; index < data_bits; index++) {
    if ((data >> index) & 1) {
      check ^= (unsigned)data_position(index);
      overall ^= 1;
    }
  }
  check &= (1u << hamming) - 1;
  overall ^= __builtin_popcount(check) & 1;
  return check | ((unsigned)overall << hamming);
}

/* Returns 0 clean, 1 single error corrected, 2 double error detected */
int hm_secded_decode(unsigned long long data, unsigned int check, int data_bits,
                     unsigned long long *corrected) {
  int hamming = hm_secded_check_bits(data_bits) - 1;
  unsigned int expected = hm_secded_encode(data, data_bits);
  unsigned int syndrome = (expected ^ check) & ((1u << hamming) - 1);
  int overall = parity64(data) ^ (__builtin_popcount(check) & 1);
  *corrected = data;
  if (syndrome == 0 && !overall) return 0;
  if (!overall) return 2;
  if (syndrome == 0) return 1; /* the overall parity bit itself */
  if ((syndrome & (syndrome - 1)) == 0) return 1; /* a Hamming check bit */
  for (int index = 0; index < data_bits; index++) {
    if ((unsigned)data_position(index) == syndrome) {
      *corrected = data ^ (1ull << index);
      return 1;
    }
  }
  return 2; /* syndrome points past the codeword */
}

/* Every single error corrected and every double error detected on random words */
int hm_secded_selftest(int data_bits, int seed) {
  int check_bits = hm_secded_check_bits(data_bits);
  int total = data_bits + check_bits;
  int failures = 0;
  unsigned long long state = (unsigned long long)seed * 6364136223846793005ull + 1;
  for (int trial = 0; trial < 16; trial++) {
    state = state * 6364136223846793005ull + 1442695040888963407ull;
    unsigned long long mask = data_bits == 64 ? ~0ull : ((1ull << data_bits) - 1);
    unsigned long long data = state & mask;
    unsigned int check = hm_secded_encode(data, data_bits);
    for (int first = 0; first < total; first++) {
      for (int second = first; second < total; second++) {
        unsigned long long bad_data = data;
        unsigned int bad_check = check;
        unsigned long long out;
        if (first < data_bits) bad_data ^= 1ull << first;
        else bad_check ^= 1u << (first - data_bits);
        if (second != first) {
          if (second < data_bits) bad_data ^= 1ull << second;
          else bad_check ^= 1u << (second - data_bits);
        }
        int status = hm_secded_decode(bad_data, bad_check, data_bits, &out);
        if (second == first && (status != 1 || out != data)) failures++;
        if (second != first && status != 2) failures++;
      }
    }
  }
  if (failures) printf("model: SECDED self-test at %d bits: %d failures\n", data_bits, failures);
  return failures;
}
