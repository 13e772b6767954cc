#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gxa_ref.h"

static int hex_nibble(int c) {
  if (c >= '0' && c <= '9') return c - '0';
  if (c >= 'a' && c <= 'f') return c - 'a' + 10;
  if (c >= 'A' && c <= 'F') return c - 'A' + 10;
  return -1;
}

// CASE FILE
static int run_case(const char *path) {
  FILE *in = fopen(path, "r");
  if (!in) {
    fprintf(stderr, "gxa_ref_cli: cannot open %s\n", path);
    return 2;
  }
  gxa_ref_reset();
  uint64_t desc_addr = 0;
  int aborted = 0;
  int have_job = 0;
  char line[512];
  int line_number = 0;
  while (fgets(line, sizeof line, in)) {
    line_number++;
    char word[16];
    if (line[0] == '#' || line[0] == '\n') continue;
    if (sscanf(line, "%15s", word) != 1) continue;
    if (!strcmp(word, "build")) {
      char kind[16];
      if (sscanf(line, "%*s %15s", kind) != 1) goto bad;
      gxa_ref_set_reduced(!strcmp(kind, "reduced"));
    } else if (!strcmp(word, "job")) {
      if (sscanf(line, "%*s %" SCNx64 " %d", &desc_addr, &aborted) != 2) goto bad;
      have_job = 1;
    } else if (!strcmp(word, "fault")) {
      int kind;
      uint64_t base, size;
      if (sscanf(line, "%*s %d %" SCNx64 " %" SCNx64, &kind, &base, &size) != 3) goto bad;
      gxa_ref_fault_add(base, size, kind);
    } else if (!strcmp(word, "beat")) {
      uint64_t addr;
      char data[160];
      if (sscanf(line, "%*s %" SCNx64 " %159s", &addr, data) != 2 || strlen(data) != 128) goto bad;
      for (int w = 0; w < 16; w++) {
        uint32_t word32 = 0;
        for (int b = 3; b >= 0; b--) {
          int hi = hex_nibble(data[8 * w + 2 * b]);
          int lo = hex_nibble(data[8 * w + 2 * b + 1]);
          if (hi < 0 || lo < 0) goto bad;
          word32 = (word32 << 8) | (uint32_t)(hi << 4 | lo);
        }
        gxa_ref_mem_write32(addr + 4u * (uint64_t)w, word32);
      }
    } else {
      goto bad;
    }
  }
  fclose(in);
  if (!have_job) {
    fprintf(stderr, "gxa_ref_cli: %s has no job line\n", path);
    return 2;
  }

  gxa_ref_run(desc_addr, aborted);
  printf("status %d detail %d nbr %u rows %u nctx %x unsure %d tag %x elements %u\n",
         gxa_ref_status(), gxa_ref_detail(), gxa_ref_masked_neighbors(), gxa_ref_masked_rows(),
         gxa_ref_no_context_mask(), gxa_ref_unsure(), gxa_ref_tag(), gxa_ref_elements());
  for (uint32_t e = 0; e < gxa_ref_elements(); e++) printf("value %a\n", gxa_ref_out_value(e));
  for (uint32_t w = 0; w < gxa_ref_out_bytes() / 4; w++) printf("word %08x\n", gxa_ref_out_word(w));
  return 0;

bad:
  fprintf(stderr, "gxa_ref_cli: %s line %d not understood\n", path, line_number);
  fclose(in);
  return 2;
}

// CONVERSIONS
// Prints every BF16 and FP8 code, then the BF16 and FP32 rounding of each
// value read from standard input (one %a value a line).
static int run_conversions(void) {
  for (uint32_t c = 0; c < 65536; c++) printf("bf16 %04x %a\n", c, gxa_ref_bf16_to_double(c));
  for (uint32_t c = 0; c < 256; c++)
    printf("fp8 %02x %a %a\n", c, gxa_ref_fp8_to_double(c, 0), gxa_ref_fp8_to_double(c, 1));
  char line[128];
  while (fgets(line, sizeof line, stdin)) {
    double x = strtod(line, NULL);
    printf("round %04x %08x\n", gxa_ref_double_to_bf16(x), gxa_ref_double_to_fp32(x));
  }
  return 0;
}

int main(int argc, char **argv) {
  if (argc == 2 && !strcmp(argv[1], "--conversions")) return run_conversions();
  if (argc != 2) {
    fprintf(stderr, "usage: gxa_ref_cli CASE | --conversions\n");
    return 2;
  }
  return run_case(argv[1]);
}
