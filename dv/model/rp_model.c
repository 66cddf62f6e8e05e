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

/* SELF-TEST SIGNATURE */
static int crc16(const unsigned char *bytes, int count) {
  unsigned crc = 0xFFFF;

  for (int n = 0; n < count; n++) {
    crc ^= (unsigned)bytes[n] << 8;
    for (int b = 0; b < 8; b++) crc = crc & 0x8000 ? (crc << 1) ^ 0x1021 : crc << 1;
    crc &= 0xFFFF;
  }
  return (int)crc;
}

int rp_model_signature(const int *latents) {
  unsigned char bytes[RP_MODEL_LATENTS];

  for (int n = 0; n < RP_MODEL_LATENTS; n++) bytes[n] = (unsigned char)latents[n];
  return crc16(bytes, RP_MODEL_LATENTS);
}

/* TRIGGER SCORER */
typedef struct {
  int mean[RP_MODEL_LATENTS];
  int weight[RP_MODEL_LATENTS];
  int shift;
  int threshold;
  int prescale;
  int latent_signed;
  int count; /* prescale counter */
} scorer_t;

static scorer_t scorer;

static int latent_value(int byte) {
  byte &= 0xFF;
  return scorer.latent_signed && byte > 127 ? byte - 256 : byte;
}

void rp_model_trig_config(const int *means, const int *weights, int shift, int threshold, int prescale,
                          int latent_signed) {
  for (int n = 0; n < RP_MODEL_LATENTS; n++) {
    scorer.mean[n] = means[n] & 0xFF;
    scorer.weight[n] = weights[n] & 0xFF;
  }
  scorer.shift = shift & 31;
  scorer.threshold = threshold & 0xFF;
  scorer.prescale = prescale & 0xFF;
  scorer.latent_signed = latent_signed != 0;
}

long long rp_model_score_sum(const int *latents) {
  long long sum = 0;

  for (int n = 0; n < RP_MODEL_LATENTS; n++) {
    long long d = latent_value(latents[n]) - latent_value(scorer.mean[n]);
    sum += scorer.weight[n] * d * d;
  }
  return sum;
}

int rp_model_score(const int *latents) {
  long long score = rp_model_score_sum(latents) >> scorer.shift;
  return score > 255 ? 255 : (int)score;
}

int rp_model_trig_decide(const int *latents, int flags, int *score, int *pass, int *phase) {
  int keep;

  *score = rp_model_score(latents);
  *pass = *score > scorer.threshold;
  *phase = scorer.count;
  if (flags & RP_MODEL_FLAG_SELFTEST) return 0;

  keep = *pass && scorer.count == 0 && !(flags & RP_MODEL_FLAG_INVALID);
  scorer.count = scorer.prescale <= 1 || scorer.count + 1 >= scorer.prescale ? 0 : scorer.count + 1;
  return keep;
}

int rp_model_trig_phase(void) { return scorer.count; }

/* RAW STORE AND DERANDOMIZER */
#define NEVER (1LL << 62)

typedef struct {
  int tag;
  long long arrive;
  long long decide;
  int flags;
  int trig;
  int stored;
  int queued;
  int queue_index; /* packet number among queued records */
  int words[RP_MODEL_RAW_WORDS];
} record_t;

typedef struct {
  record_t *record;
  int records;
  int capacity;
  int decided; /* records before this one have their decision */
  int queued;
  int packets; /* packets handed out by rp_model_raw_packet */
  long long *header;
  int headers;
  int header_capacity;
  long long *trailer;
  int trailers;
  int trailer_capacity;
} raw_t;

static raw_t raw;

static int grow(void **array, int *capacity, int needed, size_t size) {
  void *bigger;
  int target = *capacity ? *capacity : 64;

  if (needed <= *capacity) return 0;
  while (target < needed) target *= 2;
  bigger = realloc(*array, (size_t)target * size);
  if (!bigger) return -1;
  *array = bigger;
  *capacity = target;
  return 0;
}

void rp_model_trig_reset(void) {
  free(raw.record);
  free(raw.header);
  free(raw.trailer);
  memset(&raw, 0, sizeof raw);
  scorer.count = 0;
}

void rp_model_raw_arrive(int tag, long long strobe_cycle, const int *cells) {
  record_t *r;

  if (grow((void **)&raw.record, &raw.capacity, raw.records + 1, sizeof(record_t))) {
    fprintf(stderr, "rp_model: out of memory\n");
    abort();
  }
  r = &raw.record[raw.records++];
  memset(r, 0, sizeof *r);
  r->tag = tag & 0xFF;
  r->arrive = strobe_cycle;
  r->decide = NEVER;
  r->queue_index = -1;

  /* Cell j is bits [10j+9:10j] of the frame and word n is bits [16n+15:16n] */
  for (int j = 0; j < RP_MODEL_CELLS; j++)
    for (int b = 0; b < 10; b++)
      if ((cells[j] >> b) & 1) {
        int bit = 10 * j + b;
        r->words[bit / 16] |= 1 << (bit % 16);
      }
}

void rp_model_raw_header(long long cycle) {
  if (grow((void **)&raw.header, &raw.header_capacity, raw.headers + 1, sizeof(long long))) abort();
  raw.header[raw.headers++] = cycle;
}

void rp_model_raw_trailer(long long cycle) {
  if (grow((void **)&raw.trailer, &raw.trailer_capacity, raw.trailers + 1, sizeof(long long))) abort();
  raw.trailer[raw.trailers++] = cycle;
}

static long long header_of(const record_t *r) {
  return r->queue_index >= 0 && r->queue_index < raw.headers ? raw.header[r->queue_index] : NEVER;
}

static long long trailer_of(const record_t *r) {
  return r->queue_index >= 0 && r->queue_index < raw.trailers ? raw.trailer[r->queue_index] : NEVER;
}

/* First cycle in which record R's slot is free again: its trailer, or its decision */
static long long release_of(const record_t *r) {
  return r->queued ? trailer_of(r) : r->decide;
}

/* No slot for record G: every slot taken in the cycle its word 0 reaches the store, two after
   the strobe */
static int no_slot(const record_t *g) {
  long long arrive = g->arrive + 2;
  int held = 0;

  for (int i = 0; i < raw.decided; i++) {
    const record_t *f = &raw.record[i];

    if (f->stored && f->arrive + 2 < arrive && release_of(f) > arrive) held++;
  }
  return held >= RP_MODEL_RAW_SLOTS;
}

/* Derandomizer full for a decision: frames counted from their trigger output to the cycle
   before their header, seen in the cycle before the decision */
static int derand_full(long long decision_cycle) {
  int depth = 0;

  for (int i = 0; i < raw.decided; i++) {
    const record_t *f = &raw.record[i];

    if (f->queued && f->decide <= decision_cycle - 1 && header_of(f) >= decision_cycle) depth++;
  }
  return depth >= RP_MODEL_RAW_DEPTH;
}

int rp_model_raw_overflow(long long decision_cycle, int trigger_bit) {
  const record_t *g;

  if (raw.decided >= raw.records) return -2;
  g = &raw.record[raw.decided];
  if (no_slot(g)) return 1;
  return trigger_bit && derand_full(decision_cycle);
}

void rp_model_raw_apply(long long decision_cycle, int flags, int trigger_bit) {
  record_t *r;

  if (raw.decided >= raw.records) return;
  r = &raw.record[raw.decided];
  r->stored = !no_slot(r);
  r->queued = r->stored && trigger_bit && !derand_full(decision_cycle);
  r->decide = decision_cycle;
  r->flags = flags & 0x1F;
  r->trig = trigger_bit != 0;
  raw.decided++;
  if (r->queued) r->queue_index = raw.queued++;
}

void rp_model_raw_drop(void) {
  if (raw.decided >= raw.records) return;
  raw.record[raw.decided].decide = NEVER;
  raw.decided++;
}

int rp_model_raw_packet(int *words) {
  for (int i = 0; i < raw.decided; i++) {
    const record_t *r = &raw.record[i];

    if (r->queue_index != raw.packets) continue;
    words[0] = (r->tag << 8) | r->flags;
    for (int n = 0; n < RP_MODEL_RAW_WORDS; n++) words[1 + n] = r->words[n];
    raw.packets++;
    return 1;
  }
  return 0;
}

int rp_model_raw_records(void) { return raw.records - raw.decided; }

int rp_model_raw_queued(void) { return raw.queued - raw.packets; }

/* CONFIGURATION TABLE ERRORS */
typedef struct {
  int errors[2][RP_MODEL_TABLE_WORDS];
  int corrected;
  int uncorrected;
} tables_t;

static tables_t tables;

static int table_word_ok(int table, int word) {
  return (table == RP_MODEL_TABLE_GAIN || table == RP_MODEL_TABLE_GOLDEN) && word >= 0 && word < RP_MODEL_TABLE_WORDS;
}

void rp_model_table_reset(void) { memset(&tables, 0, sizeof tables); }

void rp_model_table_plant(int table, int word, int bits) {
  if (table_word_ok(table, word)) tables.errors[table][word] = bits < 0 ? 0 : bits > 2 ? 2 : bits;
}

int rp_model_table_read(int table, int word) {
  int *errors;

  if (!table_word_ok(table, word)) return RP_MODEL_READ_CLEAN;
  errors = &tables.errors[table][word];
  if (*errors == 1) {
    *errors = 0;
    tables.corrected++;
    return RP_MODEL_READ_CORRECTED;
  }
  if (*errors == 2) {
    tables.uncorrected++;
    return RP_MODEL_READ_UNCORRECTABLE;
  }
  return RP_MODEL_READ_CLEAN;
}

int rp_model_table_errors(int table, int word) { return table_word_ok(table, word) ? tables.errors[table][word] : 0; }

int rp_model_table_corrected(void) { return tables.corrected; }

int rp_model_table_uncorrected(void) { return tables.uncorrected; }

int rp_model_golden_reads(void) {
  int pass = 1;

  for (int k = 0; k < RP_MODEL_TABLE_WORDS; k++) {
    if (rp_model_table_read(RP_MODEL_TABLE_GOLDEN, k) == RP_MODEL_READ_UNCORRECTABLE) pass = 0;
    (void)rp_model_table_read(RP_MODEL_TABLE_GAIN, k);
  }
  return pass;
}

long long rp_model_scrub_due(int n) { return (long long)RP_MODEL_SCRUB_PERIOD * (n + 1); }

int rp_model_scrub_word(int n) { return n % RP_MODEL_TABLE_WORDS; }

/* KNOWN ANSWERS */
static int expect(int ok, const char *what) {
  if (!ok) fprintf(stderr, "rp_model: self-check failed: %s\n", what);
  return ok ? 0 : 1;
}

int rp_model_self_check(void) {
  static const unsigned char text[] = "123456789";
  int latents[RP_MODEL_LATENTS];
  int means[RP_MODEL_LATENTS];
  int weights[RP_MODEL_LATENTS];
  int cells[RP_MODEL_CELLS];
  int words[1 + RP_MODEL_RAW_WORDS];
  int score, pass, phase;
  int trig[8];
  int failures = 0;
  scorer_t saved = scorer;

  /* Signature */
  failures += expect(crc16(text, 9) == 0x29B1, "CRC-16 check value of 123456789");
  for (int n = 0; n < RP_MODEL_LATENTS; n++) latents[n] = 0;
  failures += expect(rp_model_signature(latents) == 0x6A0A, "signature of zero latents");
  for (int n = 0; n < RP_MODEL_LATENTS; n++) latents[n] = n;
  failures += expect(rp_model_signature(latents) == 0x3B37, "signature of latents 0 to 15");

  /* Largest sum, unsigned and signed */
  for (int n = 0; n < RP_MODEL_LATENTS; n++) {
    latents[n] = 255;
    means[n] = 0;
    weights[n] = 255;
  }
  rp_model_trig_config(means, weights, 0, 254, 0, 0);
  failures += expect(rp_model_score_sum(latents) == 265302000LL, "largest unsigned sum");
  failures += expect(rp_model_score(latents) == 255, "saturated score");
  rp_model_trig_config(means, weights, 20, 254, 0, 0);
  failures += expect(rp_model_score(latents) == 253, "sum shifted by 20 truncates");
  for (int n = 0; n < RP_MODEL_LATENTS; n++) {
    latents[n] = 0x80;
    means[n] = 0x7F;
  }
  rp_model_trig_config(means, weights, 20, 254, 0, 1);
  failures += expect(rp_model_score_sum(latents) == 265302000LL, "largest signed sum");
  rp_model_trig_config(means, weights, 0, 254, 0, 0);
  failures += expect(rp_model_score_sum(latents) == 16 * 255, "unsigned difference of one");

  /* Threshold is exclusive */
  rp_model_trig_config(means, weights, 4, 254, 0, 0);
  failures += expect(rp_model_score(latents) == 255, "score 255 before the threshold test");
  failures += expect(rp_model_trig_decide(latents, 0, &score, &pass, &phase) == 1, "255 passes 254");
  rp_model_trig_config(means, weights, 4, 255, 0, 0);
  failures += expect(rp_model_trig_decide(latents, 0, &score, &pass, &phase) == 0, "255 does not pass 255");

  /* Prescale 3 with a self-test slot and invalid frames */
  rp_model_trig_reset();
  rp_model_trig_config(means, weights, 4, 0, 3, 0);
  trig[0] = rp_model_trig_decide(latents, 0, &score, &pass, &phase);
  trig[1] = rp_model_trig_decide(latents, RP_MODEL_FLAG_SELFTEST, &score, &pass, &phase);
  trig[2] = rp_model_trig_decide(latents, 0, &score, &pass, &phase);
  trig[3] = rp_model_trig_decide(latents, RP_MODEL_FLAG_INVALID, &score, &pass, &phase);
  trig[4] = rp_model_trig_decide(latents, RP_MODEL_FLAG_INVALID, &score, &pass, &phase);
  trig[5] = rp_model_trig_decide(latents, RP_MODEL_FLAG_ECC, &score, &pass, &phase);
  trig[6] = rp_model_trig_decide(latents, 0, &score, &pass, &phase);
  trig[7] = rp_model_trig_decide(latents, RP_MODEL_FLAG_ECC, &score, &pass, &phase);
  failures += expect(trig[0] && !trig[1] && !trig[2] && !trig[3] && !trig[4] && !trig[5] && !trig[6] && trig[7],
                     "prescale 3 sequence");
  rp_model_trig_reset();
  rp_model_trig_config(means, weights, 4, 0, 1, 0);
  failures += expect(rp_model_trig_decide(latents, 0, &score, &pass, &phase) &&
                         rp_model_trig_decide(latents, 0, &score, &pass, &phase),
                     "prescale 1 keeps every passing frame");

  /* Derandomizer with the readout idle */
  rp_model_trig_reset();
  for (int j = 0; j < RP_MODEL_CELLS; j++) cells[j] = j == 1 ? 0x3FF : 0;
  for (int f = 0; f < 18; f++) {
    long long decision = 100 + 32 * f;
    int expected = f >= 16;
    int flags;

    rp_model_raw_arrive(f, 32 * f, cells);
    flags = rp_model_raw_overflow(decision, 1) == 1 ? RP_MODEL_FLAG_OVERFLOW : 0;
    failures += expect((flags != 0) == expected, "overflow with the readout idle");
    rp_model_raw_apply(decision, flags, 1);
  }
  failures += expect(rp_model_raw_packet(words) && words[0] == 0 && words[1] == 0xFC00 && words[2] == 0x000F,
                     "packet of the first frame");

  /* Derandomizer with the first packet in readout */
  rp_model_trig_reset();
  for (int f = 0; f < 18; f++) {
    long long decision = 100 + 32 * f;
    int flags;
    int answer;

    rp_model_raw_arrive(f, 32 * f, cells);
    answer = rp_model_raw_overflow(decision, 1);
    failures += expect(answer == (f >= 17), "overflow with one packet in readout");
    flags = answer == 1 ? RP_MODEL_FLAG_OVERFLOW : 0;
    rp_model_raw_apply(decision, flags, 1);
    if (f == 0) rp_model_raw_header(decision + 3);
  }
  failures += expect(rp_model_raw_overflow(0, 1) == -2, "no record left");

  /* A header in the cycle before the decision frees a place, one in the decision cycle does not */
  for (int late = 0; late < 2; late++) {
    rp_model_trig_reset();
    for (int f = 0; f < 17; f++) {
      rp_model_raw_arrive(f, 32 * f, cells);
      if (f == 16) {
        rp_model_raw_header(100 + 32 * f - 1 + late);
        failures += expect(rp_model_raw_overflow(100 + 32 * f, 1) == late, "header next to the decision");
      }
      rp_model_raw_apply(100 + 32 * f, 0, 1);
    }
  }

  /* A trailer in the cycle word 0 reaches the store frees the slot for that frame, one a cycle
     later does not */
  for (int late = 0; late < 2; late++) {
    rp_model_trig_reset();
    for (int f = 0; f < 32; f++) {
      rp_model_raw_arrive(f, 32 * f, cells);
      rp_model_raw_apply(100 + 32 * f, 0, 1);
      rp_model_raw_header(100 + 32 * f + 3);
    }
    rp_model_raw_arrive(32, 32 * 32, cells);
    rp_model_raw_trailer(32 * 32 + 2 + late);
    failures += expect(rp_model_raw_overflow(100 + 32 * 32, 0) == late, "trailer next to the arrival");
  }

  /* Table errors: a single error counts once and is gone, a double error counts on every read */
  rp_model_table_reset();
  rp_model_table_plant(RP_MODEL_TABLE_GOLDEN, 0, 1);
  rp_model_table_plant(RP_MODEL_TABLE_GAIN, 0, 1);
  failures += expect(rp_model_golden_reads() == 1 && rp_model_table_corrected() == 2 &&
                         rp_model_table_uncorrected() == 0 && rp_model_table_errors(RP_MODEL_TABLE_GOLDEN, 0) == 0,
                     "golden frame with single errors in golden and gain word 0");
  failures += expect(rp_model_golden_reads() == 1 && rp_model_table_corrected() == 2, "clean golden frame after the write-back");
  rp_model_table_plant(RP_MODEL_TABLE_GOLDEN, 3, 2);
  failures += expect(rp_model_golden_reads() == 0 && rp_model_table_uncorrected() == 1 &&
                         rp_model_table_read(RP_MODEL_TABLE_GOLDEN, 3) == RP_MODEL_READ_UNCORRECTABLE &&
                         rp_model_table_uncorrected() == 2 && rp_model_table_errors(RP_MODEL_TABLE_GOLDEN, 3) == 2,
                     "double error in golden word 3 is kept");
  rp_model_table_plant(RP_MODEL_TABLE_GOLDEN, 3, 0);
  failures += expect(rp_model_golden_reads() == 1 && rp_model_table_uncorrected() == 2, "golden word 3 written again");
  failures += expect(rp_model_scrub_due(0) == 256 && rp_model_scrub_word(0) == 0 && rp_model_scrub_due(6) == 1792 &&
                         rp_model_scrub_word(6) == 2,
                     "scrub schedule");
  rp_model_table_reset();

  rp_model_trig_reset();
  scorer = saved;
  scorer.count = 0;
  return failures;
}
