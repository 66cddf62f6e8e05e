  // MODEL BANKS FOR THE SWAP TESTS
  // Imported under names of their own, so that other imports of the same model functions in the
  // bench or its packages cannot clash with these.
  import "DPI-C" rp_model_bank_load = function int reload_model_load(input int bank, input string path);
  import "DPI-C" rp_model_bank_select = function void reload_model_select(input int bank);
  import "DPI-C" rp_model_bank_frame = function void reload_model_frame(input int bank, input int cells[CELLS],
                                                                      output int latents[LATENTS]);
  import "DPI-C" rp_model_bank_trig_config = function void reload_model_scorer(input int bank, input int means[LATENTS],
                                                                             input int weights[LATENTS],
                                                                             input int shift, input int threshold,
                                                                             input int prescale,
                                                                             input int latent_signed);
  import "DPI-C" rp_model_bank_score_sum = function longint reload_model_sum(input int bank, input int latents[LATENTS]);
  import "DPI-C" rp_model_bank_score = function int reload_model_score(input int bank, input int latents[LATENTS]);
  import "DPI-C" rp_model_bank_egress = function void reload_model_egress(input int bank, input int periods,
                                                                        input int step);
  import "DPI-C" rp_model_bank_golden = function void reload_model_golden(input int bank, input int signature);
