#ifndef RP_MODEL_H
#define RP_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

#define RP_MODEL_CELLS 64
#define RP_MODEL_LATENTS 16
#define RP_MODEL_MAX_LAYERS 8
#define RP_MODEL_BANKS 2

/* Returns 0 on success, -1 with a message on stderr otherwise */
int rp_model_load(const char *path);

/* Latents as byte values 0..255 */
void rp_model_frame(const int *cells, int *latents);

/* PLAIN C API */
int rp_model_layers(void);
int rp_model_layer_inputs(int layer);
int rp_model_layer_outputs(int layer);
int rp_model_gain_stage(int cell, int value);

/* Results of the last rp_model_frame call */
int rp_model_activation(int layer, int index);
int rp_model_acc(int layer, int channel);
long long rp_model_rounded(int layer, int channel);
int rp_model_output(int layer, int channel);

/* Coefficients of the loaded network */
int rp_model_mult(int layer, int channel);
int rp_model_shift(int layer, int channel);
int rp_model_relu(int layer, int channel);

/* NETWORK BANKS */
/* Every function above acts on the active bank, bank 0 after start-up. Each bank keeps the
   results of the last frame it computed. A bank number other than 0 or 1 is refused by the
   loaders and setters and stands for the active bank elsewhere. */
/* Network of a file into one bank. The gain and mask table stays as it is */
int rp_model_bank_load(int bank, const char *path);
void rp_model_bank_select(int bank);
int rp_model_bank_active(void);
/* Frame computed by the bank's network, leaving its results in that bank */
void rp_model_bank_frame(int bank, const int *cells, int *latents);

/* Shared arithmetic, exposed for unit checks */
long long rp_model_round_half_even(long long product, int shift);
int rp_model_wrap24(long long value);

/* SELF-TEST SIGNATURE */
/* CRC-16 with polynomial 0x1021 and initial value 0xFFFF, no final XOR, over latent bytes 0 to 15, MSB first */
int rp_model_signature(const int *latents);

/* TRIGGER SCORER */
#define RP_MODEL_FLAG_INVALID 0x01
#define RP_MODEL_FLAG_ECC 0x02
#define RP_MODEL_FLAG_TAG_GAP 0x04
#define RP_MODEL_FLAG_SELFTEST 0x08
#define RP_MODEL_FLAG_OVERFLOW 0x10

void rp_model_trig_config(const int *means, const int *weights, int shift, int threshold, int prescale,
                          int latent_signed);
long long rp_model_score_sum(const int *latents);
int rp_model_score(const int *latents);

/* Decides the next frame in frame order and advances the prescale count for front-end frames.
   Returns the trigger bit and gives the score, the pass bit and the count used. */
int rp_model_trig_decide(const int *latents, int flags, int *score, int *pass, int *phase);
int rp_model_trig_phase(void);

/* Scorer settings, egress timing and golden signature of one bank. The functions above use the
   active bank. The prescale counter is shared by both banks, and every decision reads it and
   advances it with the prescale of the frame's own bank. */
void rp_model_bank_trig_config(int bank, const int *means, const int *weights, int shift, int threshold, int prescale,
                               int latent_signed);
void rp_model_bank_egress(int bank, int periods, int step);
void rp_model_bank_golden(int bank, int signature);
long long rp_model_bank_score_sum(int bank, const int *latents);
int rp_model_bank_score(int bank, const int *latents);
int rp_model_bank_trig_decide(int bank, const int *latents, int flags, int *score, int *pass, int *phase);

/* SWAP SCHEDULE */
/* Frames are numbered from 0 in the order the array accepts them, golden frames included. */
/* Empties the schedule at reset, with every frame in BANK and frame 0 next to decide */
int rp_model_swap_reset(int bank);
/* Frames from FRAME on run in BANK. A frame already decided or before an earlier swap is
   refused with -1. A second swap at the same frame replaces the first */
int rp_model_swap_at(long long frame, int bank);
int rp_model_swap_bank(long long frame);
/* Latents of a frame by its bank's network; returns the bank */
int rp_model_swap_frame(long long frame, const int *cells, int *latents);
/* Decides the next frame by the settings of its bank, as rp_model_trig_decide does */
int rp_model_swap_decide(const int *latents, int flags, int *score, int *pass, int *phase);
long long rp_model_swap_next(void);
/* Self-test of the golden frame at FRAME, 1 when it matches the golden signature of its bank */
int rp_model_swap_golden(long long frame, const int *cells, int *signature);
/* II * EGRESS_PERIODS + EGRESS_STEP of the frame's bank */
int rp_model_swap_egress_time(long long frame, int ii);

/* RAW STORE AND DERANDOMIZER */
/* Events carry the cycle in which they are seen at the pins: the strobe, the trigger output,
   and the first cycle in which a header or a trailer is presented. */
#define RP_MODEL_RAW_SLOTS 32
#define RP_MODEL_RAW_DEPTH 16
#define RP_MODEL_RAW_WORDS 40

/* Hard or soft reset clears the prescale count, the records and the readout */
void rp_model_trig_reset(void);
void rp_model_raw_arrive(int tag, long long strobe_cycle, const int *cells);
void rp_model_raw_header(long long cycle);
void rp_model_raw_trailer(long long cycle);
/* Expected overflow flag of the oldest undecided record, or -2 when there is none */
int rp_model_raw_overflow(long long decision_cycle, int trigger_bit);
/* Commits the decision of the oldest record; FLAGS (the output flags, the bank in bit 5) go into
   its packet header */
void rp_model_raw_apply(long long decision_cycle, int flags, int trigger_bit);
/* The oldest record was displaced by the golden frame, which is neither stored nor queued */
void rp_model_raw_drop(void);
/* Next expected packet: header and 40 raw words; returns 0 when none is queued */
int rp_model_raw_packet(int *words);
int rp_model_raw_records(void);
int rp_model_raw_queued(void);

/* CONFIGURATION TABLE ERRORS */
/* Error bookkeeping of the gain table and the golden frame table: what a read of a word finds,
   what it leaves in the word and what it counts, and when the background scrub reads a word.
   Cycles of the scrub are counted from the first cycle in which the block runs after reset. */
#define RP_MODEL_TABLE_GAIN 0
#define RP_MODEL_TABLE_GOLDEN 1
#define RP_MODEL_TABLE_WORDS 4
#define RP_MODEL_SCRUB_PERIOD 256
#define RP_MODEL_READ_CLEAN 0
#define RP_MODEL_READ_CORRECTED 1
#define RP_MODEL_READ_UNCORRECTABLE 2

/* Hard reset: every word of both tables clean, both counts zero */
void rp_model_table_reset(void);
/* BITS wrong bits planted in a clean word; 0 stands for a host write, which leaves it clean */
void rp_model_table_plant(int table, int word, int bits);
/* One read of a word: a single error is corrected, written back and counted; a double error is
   counted and kept. Returns RP_MODEL_READ_* */
int rp_model_table_read(int table, int word);
int rp_model_table_errors(int table, int word);
int rp_model_table_corrected(void);
int rp_model_table_uncorrected(void);
/* The reads of one golden frame: every golden word and every gain word once. Returns 1 when no
   golden word was uncorrectable, so the self-test passes on a matching signature */
int rp_model_golden_reads(void);
/* Due cycle of scrub N (0, 1, ...) and the word it reads; both tables keep the same schedule */
long long rp_model_scrub_due(int n);
int rp_model_scrub_word(int n);

/* Known-answer checks of the additions; returns the number of failures */
int rp_model_self_check(void);

#ifdef __cplusplus
}
#endif

#endif
