#include "rp_model.h"

#include <ctype.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define ACC_BITS 24
#define WGT_MIN (-32)
#define WGT_MAX 31
#define MULT_MAX 4095
#define SHIFT_MAX 31

typedef struct {
  int inputs;
  int outputs;
  int *weight; /* outputs x inputs, output major, convolutions expanded */
  int *mult;
  int *shift;
  int *relu;
  int *acc;
  long long *rounded;
  int *out;
} layer_t;

typedef struct {
  int gain[RP_MODEL_CELLS];
  int mask[RP_MODEL_CELLS];
  int layer_count;
  layer_t layer[RP_MODEL_MAX_LAYERS];
  int act[RP_MODEL_CELLS];
} net_t;

static net_t net;

/* TOKENIZER */
typedef struct {
  FILE *file;
  const char *path;
  int line;
  char text[64];
} reader_t;

static int next_token(reader_t *rd) {
  int ch;
  int len = 0;

  for (;;) {
    ch = fgetc(rd->file);
    if (ch == EOF) return 0;
    if (ch == '\n') {
      rd->line++;
      continue;
    }
    if (ch == '#') {
      while (ch != '\n' && ch != EOF) ch = fgetc(rd->file);
      if (ch == '\n') rd->line++;
      continue;
    }
    if (!isspace(ch)) break;
  }

  while (ch != EOF && !isspace(ch)) {
    if (len < (int)sizeof(rd->text) - 1) rd->text[len++] = (char)ch;
    ch = fgetc(rd->file);
  }
  if (ch == '\n') rd->line++;
  rd->text[len] = '\0';
  return 1;
}

static int fail(reader_t *rd, const char *what) {
  fprintf(stderr, "rp_model: %s:%d: %s\n", rd->path, rd->line, what);
  return -1;
}

static int expect_key(reader_t *rd, const char *key) {
  if (!next_token(rd)) return fail(rd, "unexpected end of file");
  if (strcmp(rd->text, key) != 0) {
    char msg[128];
    snprintf(msg, sizeof msg, "expected '%s', found '%s'", key, rd->text);
    return fail(rd, msg);
  }
  return 0;
}

static int read_int(reader_t *rd, int lo, int hi, int *value) {
  char *end;
  long v;

  if (!next_token(rd)) return fail(rd, "unexpected end of file");
  v = strtol(rd->text, &end, 10);
  if (*end != '\0') return fail(rd, "not an integer");
  if (v < lo || v > hi) return fail(rd, "value out of range");
  *value = (int)v;
  return 0;
}

static int read_ints(reader_t *rd, const char *key, int count, int lo, int hi, int *dest) {
  if (expect_key(rd, key)) return -1;
  for (int i = 0; i < count; i++)
    if (read_int(rd, lo, hi, &dest[i])) return -1;
  return 0;
}

/* NETWORK */
static void free_net(void) {
  for (int l = 0; l < net.layer_count; l++) {
    layer_t *ly = &net.layer[l];
    free(ly->weight);
    free(ly->mult);
    free(ly->shift);
    free(ly->relu);
    free(ly->acc);
    free(ly->rounded);
    free(ly->out);
  }
  memset(&net, 0, sizeof net);
}

static int alloc_layer(layer_t *ly, int inputs, int outputs) {
  ly->inputs = inputs;
  ly->outputs = outputs;
  ly->weight = (int *)calloc((size_t)inputs * outputs, sizeof(int));
  ly->mult = (int *)calloc(outputs, sizeof(int));
  ly->shift = (int *)calloc(outputs, sizeof(int));
  ly->relu = (int *)calloc(outputs, sizeof(int));
  ly->acc = (int *)calloc(outputs, sizeof(int));
  ly->rounded = (long long *)calloc(outputs, sizeof(long long));
  ly->out = (int *)calloc(outputs, sizeof(int));
  return ly->weight && ly->mult && ly->shift && ly->relu && ly->acc && ly->rounded && ly->out ? 0 : -1;
}

static int read_dense(reader_t *rd, layer_t *ly) {
  int inputs, outputs;

  if (read_int(rd, 1, 4096, &inputs) || read_int(rd, 1, 4096, &outputs)) return -1;
  if (alloc_layer(ly, inputs, outputs)) return fail(rd, "out of memory");
  return read_ints(rd, "weights", inputs * outputs, WGT_MIN, WGT_MAX, ly->weight);
}

static int read_conv(reader_t *rd, layer_t *ly) {
  int in_ch, in_h, in_w, out_ch, out_h, out_w;
  int *kernel;

  if (read_int(rd, 1, 256, &in_ch) || read_int(rd, 1, 256, &in_h) || read_int(rd, 1, 256, &in_w) ||
      read_int(rd, 1, 256, &out_ch))
    return -1;
  out_h = (in_h - 1) / 2 + 1;
  out_w = (in_w - 1) / 2 + 1;
  if (alloc_layer(ly, in_ch * in_h * in_w, out_ch * out_h * out_w)) return fail(rd, "out of memory");

  kernel = (int *)calloc((size_t)out_ch * in_ch * 9, sizeof(int));
  if (!kernel) return fail(rd, "out of memory");
  if (read_ints(rd, "weights", out_ch * in_ch * 9, WGT_MIN, WGT_MAX, kernel)) {
    free(kernel);
    return -1;
  }

  /* Expand to a dense matrix; taps in the padding have no entry */
  for (int oc = 0; oc < out_ch; oc++)
    for (int oy = 0; oy < out_h; oy++)
      for (int ox = 0; ox < out_w; ox++) {
        int o = (oc * out_h + oy) * out_w + ox;
        for (int ic = 0; ic < in_ch; ic++)
          for (int ky = 0; ky < 3; ky++)
            for (int kx = 0; kx < 3; kx++) {
              int y = 2 * oy - 1 + ky;
              int x = 2 * ox - 1 + kx;
              if (y < 0 || y >= in_h || x < 0 || x >= in_w) continue;
              ly->weight[o * ly->inputs + (ic * in_h + y) * in_w + x] = kernel[((oc * in_ch + ic) * 3 + ky) * 3 + kx];
            }
      }
  free(kernel);
  return 0;
}

static int parse(reader_t *rd) {
  int width = RP_MODEL_CELLS;

  if (read_ints(rd, "gain", RP_MODEL_CELLS, 0, 255, net.gain)) return -1;
  if (read_ints(rd, "mask", RP_MODEL_CELLS, 0, 1, net.mask)) return -1;

  while (next_token(rd)) {
    layer_t *ly;
    int rc;

    if (strcmp(rd->text, "layer") != 0) return fail(rd, "expected 'layer'");
    if (net.layer_count == RP_MODEL_MAX_LAYERS) return fail(rd, "too many layers");
    ly = &net.layer[net.layer_count++];

    if (!next_token(rd)) return fail(rd, "unexpected end of file");
    if (strcmp(rd->text, "dense") == 0)
      rc = read_dense(rd, ly);
    else if (strcmp(rd->text, "conv3x3s2") == 0)
      rc = read_conv(rd, ly);
    else
      return fail(rd, "unknown layer kind");
    if (rc) return -1;

    if (ly->inputs != width) return fail(rd, "layer input count does not match the previous layer");
    width = ly->outputs;

    if (read_ints(rd, "mult", ly->outputs, 0, MULT_MAX, ly->mult)) return -1;
    if (read_ints(rd, "shift", ly->outputs, 0, SHIFT_MAX, ly->shift)) return -1;
    if (read_ints(rd, "relu", ly->outputs, 0, 1, ly->relu)) return -1;
  }

  if (net.layer_count == 0) return fail(rd, "no layer");
  if (width != RP_MODEL_LATENTS) return fail(rd, "last layer does not have 16 outputs");

  /* A signed layer cannot feed another layer, whose inputs are unsigned */
  for (int l = 0; l + 1 < net.layer_count; l++)
    for (int o = 0; o < net.layer[l].outputs; o++)
      if (!net.layer[l].relu[o]) return fail(rd, "intermediate layer without relu");
  return 0;
}

int rp_model_load(const char *path) {
  reader_t rd = {0};
  int rc;

  free_net();
  rd.path = path;
  rd.line = 1;
  rd.file = fopen(path, "r");
  if (!rd.file) {
    fprintf(stderr, "rp_model: cannot open %s\n", path);
    return -1;
  }
  rc = parse(&rd);
  fclose(rd.file);
  if (rc) free_net();
  return rc;
}

/* ARITHMETIC */
int rp_model_wrap24(long long value) {
  long long v = value & ((1LL << ACC_BITS) - 1);
  if (v & (1LL << (ACC_BITS - 1))) v -= 1LL << ACC_BITS;
  return (int)v;
}

long long rp_model_round_half_even(long long product, int shift) {
  long long q, r, half;

  if (shift == 0) return product;
  q = product >> shift; /* floor */
  r = product - (q << shift);
  half = 1LL << (shift - 1);
  if (r > half || (r == half && (q & 1))) q++;
  return q;
}

int rp_model_gain_stage(int cell, int value) {
  int a;

  if (net.mask[cell]) return 0;
  a = (value * net.gain[cell] + 128) >> 8;
  return a > 255 ? 255 : a;
}

void rp_model_frame(const int *cells, int *latents) {
  const int *act = net.act;

  for (int i = 0; i < RP_MODEL_CELLS; i++) net.act[i] = rp_model_gain_stage(i, cells[i] & 0x3ff);

  for (int l = 0; l < net.layer_count; l++) {
    layer_t *ly = &net.layer[l];

    for (int o = 0; o < ly->outputs; o++) {
      long long sum = 0;
      long long y;

      for (int i = 0; i < ly->inputs; i++) sum = rp_model_wrap24(sum + (long long)act[i] * ly->weight[o * ly->inputs + i]);
      ly->acc[o] = (int)sum;

      y = rp_model_round_half_even((long long)ly->acc[o] * ly->mult[o], ly->shift[o]);
      ly->rounded[o] = y;
      if (ly->relu[o])
        y = y < 0 ? 0 : y > 255 ? 255 : y;
      else
        y = y < -128 ? -128 : y > 127 ? 127 : y;
      ly->out[o] = (int)y;
    }
    act = ly->out;
  }

  for (int n = 0; n < RP_MODEL_LATENTS; n++) latents[n] = net.layer_count ? act[n] & 0xff : 0;
}

/* ACCESSORS */
static const layer_t *layer_at(int layer) {
  return layer >= 0 && layer < net.layer_count ? &net.layer[layer] : NULL;
}

#define CHANNEL_GETTER(name, field, type)                                                           \
  type rp_model_##name(int layer, int channel) {                                                    \
    const layer_t *ly = layer_at(layer);                                                            \
    return ly && channel >= 0 && channel < ly->outputs ? (type)ly->field[channel] : (type)0;       \
  }

CHANNEL_GETTER(acc, acc, int)
CHANNEL_GETTER(rounded, rounded, long long)
CHANNEL_GETTER(output, out, int)
CHANNEL_GETTER(mult, mult, int)
CHANNEL_GETTER(shift, shift, int)
CHANNEL_GETTER(relu, relu, int)

int rp_model_layers(void) { return net.layer_count; }

int rp_model_layer_inputs(int layer) {
  const layer_t *ly = layer_at(layer);
  return ly ? ly->inputs : 0;
}

int rp_model_layer_outputs(int layer) {
  const layer_t *ly = layer_at(layer);
  return ly ? ly->outputs : 0;
}

int rp_model_activation(int layer, int index) {
  const layer_t *ly;

  if (layer == 0) return index >= 0 && index < RP_MODEL_CELLS ? net.act[index] : 0;
  ly = layer_at(layer - 1);
  return ly && index >= 0 && index < ly->outputs ? ly->out[index] & 0xff : 0;
}
