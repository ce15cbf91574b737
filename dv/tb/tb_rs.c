// Reed-Solomon code of the FEC option for the lane monitor

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

enum { FLIT_BYTES = 256, PARITY_FIRST = 236, PARITY_BYTES = 16, CODEWORDS = 8, SYMBOLS = 32 };

static uint8_t gf_exp[512];
static int gf_log[256];
static int gf_ready = 0;

static void gf_init(void) {
  int value = 1;
  if (gf_ready) return;
  for (int i = 0; i < 255; i++) {
    gf_exp[i] = (uint8_t)value;
    gf_log[value] = i;
    value <<= 1;
    if (value & 0x100) value ^= 0x11d;
  }
  for (int i = 255; i < 512; i++) gf_exp[i] = gf_exp[i - 255];
  gf_log[0] = -1;
  gf_ready = 1;
}

static uint8_t gf_mul(uint8_t a, uint8_t b) {
  if (a == 0 || b == 0) return 0;
  return gf_exp[gf_log[a] + gf_log[b]];
}

static uint8_t gf_div(uint8_t a, uint8_t b) {
  if (a == 0) return 0;
  return gf_exp[(gf_log[a] - gf_log[b] + 255) % 255];
}

// Wire byte of symbol j of codeword i: data bytes in wire order, then the two parity bytes
static int symbol_byte(int codeword, int symbol) {
  int data_seen = 0;
  int parity_seen = 0;
  for (int b = codeword; b < FLIT_BYTES; b += CODEWORDS) {
    int parity = b >= PARITY_FIRST && b < PARITY_FIRST + PARITY_BYTES;
    if (!parity && data_seen++ == symbol) return b;
    if (parity && parity_seen++ == symbol - (SYMBOLS - 2)) return b;
  }
  return -1;
}

static int symbol_map[CODEWORDS][SYMBOLS];
static int map_ready = 0;

static void map_init(void) {
  if (map_ready) return;
  for (int i = 0; i < CODEWORDS; i++)
    for (int j = 0; j < SYMBOLS; j++) symbol_map[i][j] = symbol_byte(i, j);
  map_ready = 1;
}

static void unpack(const svBitVecVal* flit, uint8_t* bytes) {
  for (int k = 0; k < FLIT_BYTES; k++) bytes[k] = (uint8_t)((flit[k / 4] >> (8 * (k % 4))) & 0xffu);
}

static void pack(const uint8_t* bytes, int count, svBitVecVal* out) {
  for (int w = 0; w < (count + 3) / 4; w++) out[w] = 0;
  for (int k = 0; k < count; k++) out[k / 4] |= (svBitVecVal)bytes[k] << (8 * (k % 4));
}

// r(alpha^power) of codeword i, symbol j being the coefficient of x^(31-j)
static uint8_t syndrome(const uint8_t* bytes, int codeword, int power) {
  uint8_t sum = 0;
  uint8_t root = gf_exp[power];
  for (int j = 0; j < SYMBOLS; j++) sum = (uint8_t)(gf_mul(sum, root) ^ bytes[symbol_map[codeword][j]]);
  return sum;
}

// Parity of every codeword into the 16 parity bytes; the bytes there on entry are ignored
static void encode(uint8_t* bytes) {
  for (int b = PARITY_FIRST; b < PARITY_FIRST + PARITY_BYTES; b++) bytes[b] = 0;
  for (int i = 0; i < CODEWORDS; i++) {
    // Long division of m(x) x^2 by g(x) = x^2 + g1 x + g0
    uint8_t g1 = gf_exp[1] ^ gf_exp[2];
    uint8_t g0 = gf_exp[3];
    uint8_t r1 = 0;
    uint8_t r0 = 0;
    for (int j = 0; j < SYMBOLS - 2; j++) {
      uint8_t feedback = (uint8_t)(bytes[symbol_map[i][j]] ^ r1);
      r1 = (uint8_t)(r0 ^ gf_mul(feedback, g1));
      r0 = gf_mul(feedback, g0);
    }
    bytes[symbol_map[i][SYMBOLS - 2]] = r1;
    bytes[symbol_map[i][SYMBOLS - 1]] = r0;
  }
}

void tb_rs_parity(const svBitVecVal* flit, svBitVecVal* parity) {
  uint8_t bytes[FLIT_BYTES];
  gf_init();
  map_init();
  unpack(flit, bytes);
  encode(bytes);
  pack(bytes + PARITY_FIRST, PARITY_BYTES, parity);
}

// Decoder as the specification gives it: a codeword with both syndromes non-zero and an error
// degree of 31 or less is corrected, one with exactly one syndrome zero is uncorrectable. The
// result is the number of codewords corrected, or -1 when any codeword is uncorrectable, in
// which case the flit is returned unchanged. bad_codewords gets one bit per uncorrectable one.
int tb_rs_decode(const svBitVecVal* flit, svBitVecVal* fixed, int* bad_codewords) {
  uint8_t bytes[FLIT_BYTES];
  uint8_t out[FLIT_BYTES];
  int corrected = 0;
  int bad = 0;
  gf_init();
  map_init();
  unpack(flit, bytes);
  memcpy(out, bytes, sizeof out);
  for (int i = 0; i < CODEWORDS; i++) {
    uint8_t s1 = syndrome(bytes, i, 1);
    uint8_t s2 = syndrome(bytes, i, 2);
    int degree;
    if (s1 == 0 && s2 == 0) continue;
    if (s1 == 0 || s2 == 0) {
      bad |= 1 << i;
      continue;
    }
    degree = gf_log[gf_div(s2, s1)];
    if (degree > SYMBOLS - 1) {
      bad |= 1 << i;
      continue;
    }
    out[symbol_map[i][SYMBOLS - 1 - degree]] ^= gf_div(gf_mul(s1, s1), s2);
    corrected++;
  }
  *bad_codewords = bad;
  if (bad) memcpy(out, bytes, sizeof out);
  pack(out, FLIT_BYTES, fixed);
  return bad ? -1 : corrected;
}

// Wire byte of symbol j of codeword i
int tb_rs_byte(int codeword, int symbol) {
  map_init();
  return symbol_map[codeword][symbol];
}

// Error value at symbol b that cancels an error of value_a at symbol a in S1, so the codeword
// has two symbol errors, a zero S1 and a non-zero S2
int tb_rs_cancel(int symbol_a, int symbol_b, int value_a) {
  int degree_a = SYMBOLS - 1 - symbol_a;
  int degree_b = SYMBOLS - 1 - symbol_b;
  gf_init();
  return gf_mul((uint8_t)value_a, gf_exp[(degree_a - degree_b + 255) % 255]);
}

static int hex_bytes(const char* text, uint8_t* bytes, int count) {
  for (int k = 0; k < count; k++) {
    unsigned value;
    if (sscanf(text + 2 * k, "%2x", &value) != 1) return 0;
    bytes[k] = (uint8_t)value;
  }
  return 1;
}

// Runs the galois script and compares every flit it encodes and decodes with the code here.
// Returns the number of flits compared, or -1 with a message when the script fails or differs.
int tb_rs_galois_check(const char* command) {
  static char line[4096];
  int flits = 0;
  int failed = 0;
  FILE* pipe;
  gf_init();
  map_init();
  pipe = popen(command, "r");
  if (!pipe) {
    printf("ERROR FEC code check: cannot run %s\n", command);
    return -1;
  }
  while (fgets(line, sizeof line, pipe)) {
    // Clear flit, its parity, a received flit and galois's count of symbols corrected
    uint8_t clear[FLIT_BYTES];
    uint8_t parity[PARITY_BYTES];
    uint8_t received[FLIT_BYTES];
    uint8_t ours[FLIT_BYTES];
    uint8_t fixed[FLIT_BYTES];
    svBitVecVal packed[FLIT_BYTES / 4];
    svBitVecVal packed_fixed[FLIT_BYTES / 4];
    int galois_corrected;
    int corrected;
    int bad;
    char* field[4];
    int fields = 0;
    for (char* token = strtok(line, " \n"); token && fields < 4; token = strtok(NULL, " \n"))
      field[fields++] = token;
    if (fields != 4 || strlen(field[0]) != 2 * FLIT_BYTES || strlen(field[1]) != 2 * PARITY_BYTES ||
        !hex_bytes(field[0], clear, FLIT_BYTES) || !hex_bytes(field[1], parity, PARITY_BYTES) ||
        !hex_bytes(field[2], received, FLIT_BYTES) || sscanf(field[3], "%d", &galois_corrected) != 1) {
      printf("ERROR FEC code check: unreadable line %d from the galois script\n", flits + 1);
      failed = 1;
      break;
    }
    memcpy(ours, clear, sizeof ours);
    encode(ours);
    if (memcmp(ours + PARITY_FIRST, parity, PARITY_BYTES) != 0) {
      printf("ERROR FEC code check: flit %d parity differs from galois\n", flits);
      failed = 1;
    }
    pack(received, FLIT_BYTES, packed);
    corrected = tb_rs_decode(packed, packed_fixed, &bad);
    for (int k = 0; k < FLIT_BYTES; k++)
      fixed[k] = (uint8_t)((packed_fixed[k / 4] >> (8 * (k % 4))) & 0xffu);
    memcpy(ours + PARITY_FIRST, parity, PARITY_BYTES);
    if (corrected != galois_corrected || (corrected >= 0 && memcmp(fixed, ours, FLIT_BYTES) != 0)) {
      printf("ERROR FEC code check: flit %d decodes to %d corrections, galois %d\n", flits, corrected,
             galois_corrected);
      failed = 1;
    }
    flits++;
  }
  if (pclose(pipe) != 0) {
    printf("ERROR FEC code check: %s failed\n", command);
    failed = 1;
  }
  if (flits == 0) failed = 1;
  return failed ? -1 : flits;
}

#ifdef __cplusplus
}
#endif
