rtl/core/rp_scorer.sv
rtl/core/rp_raw_queue.sv
rtl/core/rp_raw_store.sv
rtl/core/rp_raw_readout.sv
rtl/core/rp_raw_pipe.sv
rtl/top/rp_trigger_top.sv
