rtl/engine/hbf_engine_delay.sv
rtl/engine/hbf_engine_seq.sv
rtl/engine/hbf_engine.sv
