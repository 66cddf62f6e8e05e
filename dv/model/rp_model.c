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
  int layer_count;
  layer_t layer[RP_MODEL_MAX_LAYERS];
  int act[RP_MODEL_CELLS]; /* gain stage of the last frame computed by this bank */
} network_t;

typedef struct {
  int gain[RP_MODEL_CELLS];
  int mask[RP_MODEL_CELLS];
  network_t bank[RP_MODEL_BANKS];
  int active;
} net_t;

static net_t net;

static int bank_ok(int bank) { return bank >= 0 && bank < RP_MODEL_BANKS; }

static network_t *active_network(void) { return &net.bank[net.active]; }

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
static void free_network(network_t *nw) {
  for (int l = 0; l < nw->layer_count; l++) {
    layer_t *ly = &nw->layer[l];
    free(ly->weight);
    free(ly->mult);
    free(ly->shift);
    free(ly->relu);
    free(ly->acc);
    free(ly->rounded);
    free(ly->out);
  }
  memset(nw, 0, sizeof *nw);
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

static int parse(reader_t *rd, network_t *nw, int *gain, int *mask) {
  int width = RP_MODEL_CELLS;

  if (read_ints(rd, "gain", RP_MODEL_CELLS, 0, 255, gain)) return -1;
  if (read_ints(rd, "mask", RP_MODEL_CELLS, 0, 1, mask)) return -1;

  while (next_token(rd)) {
    layer_t *ly;
    int rc;

    if (strcmp(rd->text, "layer") != 0) return fail(rd, "expected 'layer'");
    if (nw->layer_count == RP_MODEL_MAX_LAYERS) return fail(rd, "too many layers");
    ly = &nw->layer[nw->layer_count++];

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

  if (nw->layer_count == 0) return fail(rd, "no layer");
  if (width != RP_MODEL_LATENTS) return fail(rd, "last layer does not have 16 outputs");

  /* A signed layer cannot feed another layer, whose inputs are unsigned */
  for (int l = 0; l + 1 < nw->layer_count; l++)
    for (int o = 0; o < nw->layer[l].outputs; o++)
      if (!nw->layer[l].relu[o]) return fail(rd, "intermediate layer without relu");
  return 0;
}

static int load_file(const char *path, network_t *nw, int *gain, int *mask) {
  reader_t rd = {0};
  int rc;

  rd.path = path;
  rd.line = 1;
  rd.file = fopen(path, "r");
  if (!rd.file) {
    fprintf(stderr, "rp_model: cannot open %s\n", path);
    return -1;
  }
  rc = parse(&rd, nw, gain, mask);
  fclose(rd.file);
  return rc;
}

static void clear_active(void) {
  free_network(active_network());
  memset(net.gain, 0, sizeof net.gain);
  memset(net.mask, 0, sizeof net.mask);
}

int rp_model_load(const char *path) {
  int rc;

  clear_active();
  rc = load_file(path, active_network(), net.gain, net.mask);
  if (rc) clear_active();
  return rc;
}

/* The file's gain and mask table is parsed but not taken, because one table serves both banks
   and a reload of the shadow bank must not change it under the frames of the running bank. */
int rp_model_bank_load(int bank, const char *path) {
  int gain[RP_MODEL_CELLS];
  int mask[RP_MODEL_CELLS];
  int rc;

  if (!bank_ok(bank)) return -1;
  free_network(&net.bank[bank]);
  rc = load_file(path, &net.bank[bank], gain, mask);
  if (rc) free_network(&net.bank[bank]);
  return rc;
}

void rp_model_bank_select(int bank) {
  if (bank_ok(bank)) net.active = bank;
}

int rp_model_bank_active(void) { return net.active; }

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

static void compute(network_t *nw, const int *cells, int *latents) {
  const int *act = nw->act;

  for (int i = 0; i < RP_MODEL_CELLS; i++) nw->act[i] = rp_model_gain_stage(i, cells[i] & 0x3ff);

  for (int l = 0; l < nw->layer_count; l++) {
    layer_t *ly = &nw->layer[l];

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

  for (int n = 0; n < RP_MODEL_LATENTS; n++) latents[n] = nw->layer_count ? act[n] & 0xff : 0;
}

void rp_model_frame(const int *cells, int *latents) { compute(active_network(), cells, latents); }

void rp_model_bank_frame(int bank, const int *cells, int *latents) {
  compute(&net.bank[bank_ok(bank) ? bank : net.active], cells, latents);
}

/* ACCESSORS */
static const layer_t *layer_at(int layer) {
  const network_t *nw = active_network();
  return layer >= 0 && layer < nw->layer_count ? &nw->layer[layer] : NULL;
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

int rp_model_layers(void) { return active_network()->layer_count; }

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

  if (layer == 0) return index >= 0 && index < RP_MODEL_CELLS ? active_network()->act[index] : 0;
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
  int egress_periods;
  int egress_step;
  int golden; /* expected signature of the golden frame */
} settings_t;

typedef struct {
  settings_t bank[RP_MODEL_BANKS];
  int count; /* prescale counter, shared by both banks */
} scorer_t;

static scorer_t scorer;

static const settings_t *settings_of(int bank) { return &scorer.bank[bank_ok(bank) ? bank : net.active]; }

static int latent_value(const settings_t *set, int byte) {
  byte &= 0xFF;
  return set->latent_signed && byte > 127 ? byte - 256 : byte;
}

void rp_model_bank_trig_config(int bank, const int *means, const int *weights, int shift, int threshold, int prescale,
                               int latent_signed) {
  settings_t *set;

  if (!bank_ok(bank)) return;
  set = &scorer.bank[bank];
  for (int n = 0; n < RP_MODEL_LATENTS; n++) {
    set->mean[n] = means[n] & 0xFF;
    set->weight[n] = weights[n] & 0xFF;
  }
  set->shift = shift & 31;
  set->threshold = threshold & 0xFF;
  set->prescale = prescale & 0xFF;
  set->latent_signed = latent_signed != 0;
}

void rp_model_trig_config(const int *means, const int *weights, int shift, int threshold, int prescale,
                          int latent_signed) {
  rp_model_bank_trig_config(net.active, means, weights, shift, threshold, prescale, latent_signed);
}

void rp_model_bank_egress(int bank, int periods, int step) {
  if (!bank_ok(bank)) return;
  scorer.bank[bank].egress_periods = periods;
  scorer.bank[bank].egress_step = step;
}

void rp_model_bank_golden(int bank, int signature) {
  if (bank_ok(bank)) scorer.bank[bank].golden = signature & 0xFFFF;
}

long long rp_model_bank_score_sum(int bank, const int *latents) {
  const settings_t *set = settings_of(bank);
  long long sum = 0;

  for (int n = 0; n < RP_MODEL_LATENTS; n++) {
    long long d = latent_value(set, latents[n]) - latent_value(set, set->mean[n]);
    sum += set->weight[n] * d * d;
  }
  return sum;
}

int rp_model_bank_score(int bank, const int *latents) {
  long long score = rp_model_bank_score_sum(bank, latents) >> settings_of(bank)->shift;
  return score > 255 ? 255 : (int)score;
}

long long rp_model_score_sum(const int *latents) { return rp_model_bank_score_sum(net.active, latents); }

int rp_model_score(const int *latents) { return rp_model_bank_score(net.active, latents); }

/* The counter is read and advanced with the prescale of the frame's own bank. It is not cleared
   by a swap, so a swap between banks with the same settings leaves every decision unchanged and
   a smaller prescale in the new bank takes effect at the next advance, as a register write does. */
int rp_model_bank_trig_decide(int bank, const int *latents, int flags, int *score, int *pass, int *phase) {
  const settings_t *set = settings_of(bank);
  int keep;

  *score = rp_model_bank_score(bank, latents);
  *pass = *score > set->threshold;
  *phase = scorer.count;
  if (flags & RP_MODEL_FLAG_SELFTEST) return 0;

  keep = *pass && scorer.count == 0 && !(flags & RP_MODEL_FLAG_INVALID);
  scorer.count = set->prescale <= 1 || scorer.count + 1 >= set->prescale ? 0 : scorer.count + 1;
  return keep;
}

int rp_model_trig_decide(const int *latents, int flags, int *score, int *pass, int *phase) {
  return rp_model_bank_trig_decide(net.active, latents, flags, score, pass, phase);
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
  r->flags = flags & 0x3F; /* flags of the trigger output, bank in bit 5 */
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

/* SWAP SCHEDULE */
typedef struct {
  long long frame;
  int bank;
} swap_t;

typedef struct {
  int first_bank;
  swap_t *swap; /* in frame order */
  int swaps;
  int capacity;
  long long next; /* sequence number of the next frame to decide */
} schedule_t;

static schedule_t schedule;

int rp_model_swap_reset(int bank) {
  if (!bank_ok(bank)) return -1;
  free(schedule.swap);
  memset(&schedule, 0, sizeof schedule);
  schedule.first_bank = bank;
  return 0;
}

int rp_model_swap_at(long long frame, int bank) {
  swap_t *last = schedule.swaps ? &schedule.swap[schedule.swaps - 1] : NULL;

  if (!bank_ok(bank) || frame < schedule.next || (last && frame < last->frame)) return -1;
  if (last && frame == last->frame) {
    last->bank = bank;
    return 0;
  }
  if (grow((void **)&schedule.swap, &schedule.capacity, schedule.swaps + 1, sizeof(swap_t))) return -1;
  schedule.swap[schedule.swaps].frame = frame;
  schedule.swap[schedule.swaps].bank = bank;
  schedule.swaps++;
  return 0;
}

int rp_model_swap_bank(long long frame) {
  int bank = schedule.first_bank;

  for (int k = 0; k < schedule.swaps && schedule.swap[k].frame <= frame; k++) bank = schedule.swap[k].bank;
  return bank;
}

long long rp_model_swap_next(void) { return schedule.next; }

int rp_model_swap_frame(long long frame, const int *cells, int *latents) {
  int bank = rp_model_swap_bank(frame);

  rp_model_bank_frame(bank, cells, latents);
  return bank;
}

int rp_model_swap_decide(const int *latents, int flags, int *score, int *pass, int *phase) {
  int bank = rp_model_swap_bank(schedule.next);

  schedule.next++;
  return rp_model_bank_trig_decide(bank, latents, flags, score, pass, phase);
}

int rp_model_swap_golden(long long frame, const int *cells, int *signature) {
  int latents[RP_MODEL_LATENTS];
  int bank = rp_model_swap_frame(frame, cells, latents);

  *signature = rp_model_signature(latents);
  return *signature == scorer.bank[bank].golden;
}

int rp_model_swap_egress_time(long long frame, int ii) {
  const settings_t *set = &scorer.bank[rp_model_swap_bank(frame)];
  return ii * set->egress_periods + set->egress_step;
}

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

/* Test networks of the bank check, with the gain at 128 so that a_i = (c_i + 1) / 2. Bank 0 gives
   z_n = 2 a_n - a_(n+16) with ReLU. Bank 1 sums the gain stage in eight groups of eight cells and
   gives h_n for n < 8 and -h_(n-8) for the upper eight, signed. */
static int test_layer(network_t *nw, int inputs, int outputs, int relu) {
  layer_t *ly = &nw->layer[nw->layer_count++];

  if (alloc_layer(ly, inputs, outputs)) return -1;
  for (int o = 0; o < outputs; o++) {
    ly->mult[o] = 1;
    ly->relu[o] = relu;
  }
  return 0;
}

static int test_networks(void) {
  network_t *first = &net.bank[0];
  network_t *second = &net.bank[1];
  layer_t *ly;

  if (test_layer(first, RP_MODEL_CELLS, RP_MODEL_LATENTS, 1) || test_layer(second, RP_MODEL_CELLS, 8, 1) ||
      test_layer(second, 8, RP_MODEL_LATENTS, 0))
    return -1;

  ly = &first->layer[0];
  for (int o = 0; o < RP_MODEL_LATENTS; o++) {
    ly->weight[o * RP_MODEL_CELLS + o] = 2;
    ly->weight[o * RP_MODEL_CELLS + o + 16] = -1;
  }
  ly = &second->layer[0];
  for (int h = 0; h < 8; h++)
    for (int i = 8 * h; i < 8 * h + 8; i++) ly->weight[h * RP_MODEL_CELLS + i] = 1;
  ly = &second->layer[1];
  for (int o = 0; o < RP_MODEL_LATENTS; o++) ly->weight[o * 8 + o % 8] = o < 8 ? 1 : -1;
  return 0;
}

static int clamp(int value, int lo, int hi) { return value < lo ? lo : value > hi ? hi : value; }

static void test_cells(int frame, int *cells) {
  for (int i = 0; i < RP_MODEL_CELLS; i++) cells[i] = (37 * frame + 11 * i + 19) % 32;
}

static void test_latents(int bank, const int *cells, int *latents) {
  for (int n = 0; n < RP_MODEL_LATENTS; n++) {
    int z;

    if (bank == 0) {
      z = clamp(2 * ((cells[n] + 1) / 2) - (cells[n + 16] + 1) / 2, 0, 255);
    } else {
      int sum = 0;
      for (int i = 8 * (n % 8); i < 8 * (n % 8) + 8; i++) sum += (cells[i] + 1) / 2;
      z = clamp(n < 8 ? sum : -sum, -128, 127);
    }
    latents[n] = z & 0xFF;
  }
}

/* Bank 0 scores latent 0 unsigned with shift 2, bank 1 latent 8 signed with shift 5 */
static int test_score(int bank, const int *latents) {
  int z = bank == 0 ? latents[0] : latents[8] > 127 ? latents[8] - 256 : latents[8];
  int sum = bank == 0 ? (z * z) >> 2 : (z * z) >> 5;
  return sum > 255 ? 255 : sum;
}

static int same_latents(const int *a, const int *b) {
  for (int n = 0; n < RP_MODEL_LATENTS; n++)
    if (a[n] != b[n]) return 0;
  return 1;
}

/* Swaps at frames 3, 4 and 6 and a self-test frame at 5. The networks, the gain table and the
   schedule are put back here, and the scorer by the caller. */
static int bank_check(void) {
  static const int bank_of[8] = {0, 0, 0, 1, 0, 0, 1, 1};
  static const int phase_of[8] = {0, 1, 0, 1, 2, 0, 0, 1};
  static const int trig_of[8] = {1, 0, 1, 0, 0, 0, 1, 0};
  net_t saved_net = net;
  schedule_t saved_schedule = schedule;
  int cells[RP_MODEL_CELLS];
  int expected[RP_MODEL_LATENTS];
  int latents[RP_MODEL_LATENTS];
  int single[RP_MODEL_LATENTS];
  int means[RP_MODEL_LATENTS] = {0};
  int weights[RP_MODEL_LATENTS] = {0};
  int golden[RP_MODEL_BANKS];
  int score, pass, phase, signature;
  int failures = 0;

  memset(net.bank, 0, sizeof net.bank);
  memset(&schedule, 0, sizeof schedule);
  for (int i = 0; i < RP_MODEL_CELLS; i++) {
    net.gain[i] = 128;
    net.mask[i] = 0;
  }
  net.active = 0;
  scorer.count = 0;
  failures += expect(test_networks() == 0, "test networks built");

  /* Scorer settings */
  weights[0] = 1;
  rp_model_bank_trig_config(0, means, weights, 2, 80, 2, 0);
  weights[0] = 0;
  weights[8] = 1;
  rp_model_bank_trig_config(1, means, weights, 5, 120, 3, 1);
  rp_model_bank_egress(0, 2, 5);
  rp_model_bank_egress(1, 3, 7);
  for (int n = 0; n < RP_MODEL_LATENTS; n++) latents[n] = 0;
  latents[0] = 20;
  latents[8] = 0xE0;
  failures += expect(rp_model_bank_score(0, latents) == 100 && rp_model_bank_score(1, latents) == 32,
                     "same latents scored by each bank");

  /* Schedule */
  failures += expect(rp_model_swap_reset(0) == 0 && rp_model_swap_at(3, 1) == 0 && rp_model_swap_at(4, 0) == 0 &&
                         rp_model_swap_at(6, 0) == 0 && rp_model_swap_at(6, 1) == 0 && rp_model_swap_at(5, 0) == -1 &&
                         rp_model_swap_at(7, 2) == -1,
                     "swap requests");
  for (int f = 0; f < 8; f++) failures += expect(rp_model_swap_bank(f) == bank_of[f], "bank of every frame");
  failures += expect(rp_model_swap_egress_time(2, 32) == 69 && rp_model_swap_egress_time(3, 32) == 103,
                     "egress time by bank");

  /* Frames and decisions */
  for (int f = 0; f < 8; f++) {
    int bank = bank_of[f];
    int flags = f == 1 ? RP_MODEL_FLAG_INVALID : f == 5 ? RP_MODEL_FLAG_SELFTEST : 0;
    int ok = 1;
    int expect_score, expect_pass, trig;

    test_cells(f, cells);
    test_latents(bank, cells, expected);
    ok &= rp_model_swap_frame(f, cells, latents) == bank && same_latents(latents, expected);

    rp_model_bank_select(bank);
    rp_model_frame(cells, single);
    ok &= same_latents(single, expected);
    for (int n = 0; n < RP_MODEL_LATENTS; n++) ok &= (rp_model_output(rp_model_layers() - 1, n) & 0xFF) == expected[n];
    for (int i = 0; i < RP_MODEL_CELLS; i++) ok &= rp_model_activation(0, i) == (cells[i] + 1) / 2;
    rp_model_bank_select(0);
    failures += expect(ok, "latents of every frame by its bank");

    expect_score = test_score(bank, expected);
    expect_pass = expect_score > (bank == 0 ? 80 : 120);
    trig = rp_model_swap_decide(latents, flags, &score, &pass, &phase);
    failures += expect(score == expect_score && pass == expect_pass && phase == phase_of[f] &&
                           trig == trig_of[f] && trig == (expect_pass && phase_of[f] == 0 && flags == 0),
                       "decision of every frame by its bank");
  }
  failures += expect(rp_model_swap_next() == 8 && rp_model_swap_at(7, 0) == -1 && rp_model_trig_phase() == 2,
                     "schedule after eight frames");

  /* Golden signature by bank */
  test_cells(100, cells);
  for (int bank = 0; bank < RP_MODEL_BANKS; bank++) {
    test_latents(bank, cells, expected);
    golden[bank] = rp_model_signature(expected);
    rp_model_bank_golden(bank, golden[bank]);
  }
  failures += expect(golden[0] != golden[1], "golden signatures differ");
  failures += expect(rp_model_swap_golden(5, cells, &signature) == 1 && signature == golden[0], "self-test in bank 0");
  failures += expect(rp_model_swap_golden(6, cells, &signature) == 1 && signature == golden[1], "self-test in bank 1");
  rp_model_bank_golden(1, golden[0]);
  failures += expect(rp_model_swap_golden(6, cells, &signature) == 0, "self-test against the other bank's signature");

  for (int bank = 0; bank < RP_MODEL_BANKS; bank++) free_network(&net.bank[bank]);
  net = saved_net;
  free(schedule.swap);
  schedule = saved_schedule;
  return failures;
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

  failures += bank_check();

  rp_model_trig_reset();
  scorer = saved;
  scorer.count = 0;
  return failures;
}
