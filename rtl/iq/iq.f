rtl/iq/hbf_iq_pkg.sv
rtl/iq/hbf_iq_cos_rom.sv
rtl/iq/hbf_iq_mixer.sv
rtl/iq/hbf_iq_coef.sv
rtl/iq/hbf_iq_hist.sv
rtl/iq/hbf_iq_mac.sv
rtl/iq/hbf_iq.sv
