#ifndef RP_MODEL_H
#define RP_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

#define RP_MODEL_CELLS 64
#define RP_MODEL_LATENTS 16
#define RP_MODEL_MAX_LAYERS 8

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

/* Shared arithmetic, exposed for unit checks */
long long rp_model_round_half_even(long long product, int shift);
int rp_model_wrap24(long long value);

#ifdef __cplusplus
}
#endif

#endif
