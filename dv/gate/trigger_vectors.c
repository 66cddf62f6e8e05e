#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rp_model.h"

#define CELL_BITS 10
#define WORD_CELLS 16
#define FRAME_WORDS 4
#define PACKET_WORDS (RP_MODEL_RAW_WORDS + 2)
#define TAG_JUMP_FRAME 5
#define TAG_JUMP 3
#define MAX_FRAMES RP_MODEL_RAW_DEPTH

static unsigned int state;

static unsigned int draw(void) {
  state ^= state << 13;
  state ^= state >> 17;
  state ^= state << 5;
  return state;
}

static FILE *open_out(const char *dir, const char *name) {
  char path[4096];
  FILE *file;

  snprintf(path, sizeof path, "%s/%s", dir, name);
  file = fopen(path, "w");
  if (!file) {
    fprintf(stderr, "trigger vectors: cannot write %s\n", path);
    exit(1);
  }
  return file;
}

/* Word K of a frame as 40 hex digits, cell j at bits [10j+9:10j] */
static void print_word(FILE *file, const int *cells, int k) {
  unsigned char bits[WORD_CELLS * CELL_BITS];

  for (int j = 0; j < WORD_CELLS; j++)
    for (int b = 0; b < CELL_BITS; b++) bits[CELL_BITS * j + b] = (cells[WORD_CELLS * k + j] >> b) & 1;
  fputc(' ', file);
  for (int nibble = WORD_CELLS * CELL_BITS / 4 - 1; nibble >= 0; nibble--) {
    int value = 0;
    for (int b = 3; b >= 0; b--) value = (value << 1) | bits[4 * nibble + b];
    fprintf(file, "%x", value);
  }
}

static int compare_long(const void *a, const void *b) {
  long long x = *(const long long *)a;
  long long y = *(const long long *)b;
  return (x > y) - (x < y);
}

int main(int argc, char **argv) {
  int frames;
  int cells[MAX_FRAMES][RP_MODEL_CELLS];
  int latents[MAX_FRAMES][RP_MODEL_LATENTS];
  int tags[MAX_FRAMES];
  int flags[MAX_FRAMES];
  int means[RP_MODEL_LATENTS];
  int weights[RP_MODEL_LATENTS];
  long long sums[MAX_FRAMES];
  long long sorted[MAX_FRAMES];
  int shift = 0;
  int threshold;
  int latent_signed;
  int passed = 0;
  int words[PACKET_WORDS];
  int packets = 0;
  FILE *out;

  if (argc != 5) {
    fprintf(stderr, "usage: %s NET SEED FRAMES DIR\n", argv[0]);
    return 1;
  }
  state = (unsigned int)strtoul(argv[2], NULL, 0);
  if (state == 0) state = 0x12345678u;
  frames = atoi(argv[3]);

  /* Every packet fits the derandomizer, so no decision can overflow */
  if (frames < 2 || frames > MAX_FRAMES) {
    fprintf(stderr, "trigger vectors: %d frames, expected 2 to %d\n", frames, MAX_FRAMES);
    return 1;
  }
  if (rp_model_self_check() != 0) {
    fprintf(stderr, "trigger vectors: model self-check failed\n");
    return 1;
  }
  if (rp_model_load(argv[1]) != 0) return 1;
  latent_signed = !rp_model_relu(rp_model_layers() - 1, 0);

  /* FRAMES */
  tags[0] = draw() & 0xFF;
  for (int f = 0; f < frames; f++) {
    if (f > 0) tags[f] = (tags[f - 1] + (f == TAG_JUMP_FRAME ? TAG_JUMP : 1)) & 0xFF;
    flags[f] = f == TAG_JUMP_FRAME ? RP_MODEL_FLAG_TAG_GAP : 0;
    for (int j = 0; j < RP_MODEL_CELLS; j++) cells[f][j] = draw() % (1 << CELL_BITS);
    rp_model_frame(cells[f], latents[f]);
  }

  /* SCORER SETTING */
  /* Means near the latents of the first frame, then the shift that keeps the largest score
     below saturation and the threshold at the median, so that about half of the frames pass */
  for (int n = 0; n < RP_MODEL_LATENTS; n++) {
    weights[n] = 1 + draw() % 255;
    means[n] = (latents[0][n] + (int)(draw() % 17) - 8) & 0xFF;
  }
  rp_model_trig_config(means, weights, 0, 0, 0, latent_signed);
  for (int f = 0; f < frames; f++) sums[f] = sorted[f] = rp_model_score_sum(latents[f]);
  qsort(sorted, frames, sizeof sorted[0], compare_long);
  while ((sorted[frames - 1] >> shift) > 250) shift++;
  threshold = (int)(sorted[(frames - 1) / 2] >> shift);
  rp_model_trig_config(means, weights, shift, threshold, 0, latent_signed);
  for (int f = 0; f < frames; f++) passed += (sums[f] >> shift) > threshold;
  if (passed == 0 || passed == frames) {
    fprintf(stderr, "trigger vectors: %d of %d frames pass, try another seed\n", passed, frames);
    return 1;
  }

  out = open_out(argv[4], "registers.txt");
  fprintf(out, "ctrl %02x\n", latent_signed ? 2 : 0);
  for (int n = 0; n < RP_MODEL_LATENTS; n++) fprintf(out, "scorer %02x\n", means[n]);
  for (int n = 0; n < RP_MODEL_LATENTS; n++) fprintf(out, "scorer %02x\n", weights[n]);
  fprintf(out, "scorer %02x\nscorer %02x\nscorer %02x\n", shift, threshold, 0);
  fclose(out);

  out = open_out(argv[4], "frames.txt");
  for (int f = 0; f < frames; f++) {
    fprintf(out, "%02x", tags[f]);
    for (int k = 0; k < FRAME_WORDS; k++) print_word(out, cells[f], k);
    fputc('\n', out);
  }
  fclose(out);

  /* EXPECTED OUTPUTS */
  /* Decision cycles are nominal. They only order the model's records, because with at most
     one derandomizer's worth of frames no slot or derandomizer limit can be reached. The
     store is never upset here, so every trailer is zero. */
  out = open_out(argv[4], "expected.txt");
  rp_model_trig_reset();
  for (int f = 0; f < frames; f++) {
    int score;
    int pass;
    int phase;
    int bit = rp_model_trig_decide(latents[f], flags[f], &score, &pass, &phase);

    rp_model_raw_arrive(tags[f], 1000LL * f, cells[f]);
    if (rp_model_raw_overflow(1000LL * f + 500, bit) != 0) {
      fprintf(stderr, "trigger vectors: frame %d overflows\n", f);
      return 1;
    }
    rp_model_raw_apply(1000LL * f + 500, flags[f], bit);
    fprintf(out, "trig %02x %d %02x %02x\n", tags[f], bit, score, flags[f]);
  }
  while (rp_model_raw_packet(words)) {
    words[PACKET_WORDS - 1] = 0;
    fprintf(out, "packet");
    for (int w = 0; w < PACKET_WORDS; w++) fprintf(out, " %04x", words[w] & 0xFFFF);
    fputc('\n', out);
    packets++;
  }
  fclose(out);
  printf("trigger vectors: %d frames, %d passing, %d packets, shift %d, threshold %d\n", frames, passed, packets,
         shift, threshold);
  return 0;
}
