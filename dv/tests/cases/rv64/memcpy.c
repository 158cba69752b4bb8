// Byte, word and overlapping copies, checked against a simple loop
#include <stdint.h>

#define BUFFER_BYTES 512

static uint8_t source[BUFFER_BYTES];
static uint8_t target[BUFFER_BYTES + 16];

static void copy_bytes(uint8_t *dst, const uint8_t *src, unsigned long count) {
  while (count--) *dst++ = *src++;
}

static void copy_fast(uint8_t *dst, const uint8_t *src, unsigned long count) {
  if ((((uintptr_t)dst ^ (uintptr_t)src) & 7) == 0) {
    while (((uintptr_t)dst & 7) && count) {
      *dst++ = *src++;
      count--;
    }
    uint64_t *dst_word = (uint64_t *)dst;
    const uint64_t *src_word = (const uint64_t *)src;
    for (; count >= 32; count -= 32) {
      uint64_t a = src_word[0];
      uint64_t b = src_word[1];
      uint64_t c = src_word[2];
      uint64_t d = src_word[3];
      dst_word[0] = a;
      dst_word[1] = b;
      dst_word[2] = c;
      dst_word[3] = d;
      dst_word += 4;
      src_word += 4;
    }
    for (; count >= 8; count -= 8) *dst_word++ = *src_word++;
    dst = (uint8_t *)dst_word;
    src = (const uint8_t *)src_word;
  }
  copy_bytes(dst, src, count);
}

static void copy_backward(uint8_t *dst, const uint8_t *src, unsigned long count) {
  while (count--) dst[count] = src[count];
}

int main(void) {
  uint64_t seed = 0x243f6a8885a308d3ull;
  for (int i = 0; i < BUFFER_BYTES; i++) {
    seed = seed * 6364136223846793005ull + 1442695040888963407ull;
    source[i] = (uint8_t)(seed >> 56);
  }

  int errors = 0;
  static const unsigned offsets[][3] = {{0, 0, 512}, {3, 3, 200}, {1, 6, 97}, {8, 0, 256}, {5, 13, 33}};
  for (unsigned t = 0; t < sizeof(offsets) / sizeof(offsets[0]); t++) {
    for (int i = 0; i < BUFFER_BYTES + 16; i++) target[i] = 0xA5;
    unsigned count = offsets[t][2];
    if (offsets[t][1] + count > BUFFER_BYTES) count = BUFFER_BYTES - offsets[t][1];
    copy_fast(target + offsets[t][0], source + offsets[t][1], count);
    for (unsigned i = 0; i < count; i++)
      if (target[offsets[t][0] + i] != source[offsets[t][1] + i]) errors++;
    if (target[offsets[t][0] + count] != 0xA5) errors++;
  }

  // Overlapping move within one buffer
  copy_bytes(target, source, 320);
  copy_backward(source + 9, source, 300);
  for (int i = 0; i < 300; i++)
    if (source[9 + i] != target[i]) errors++;
  return errors;
}
