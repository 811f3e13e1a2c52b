rtl/common/cnk_pkg.sv
rtl/common/cnk_secded_pkg.sv
rtl/common/cnk_ram_1p.sv
rtl/common/cnk_ram_2p.sv
rtl/common/cnk_secded_enc.sv
rtl/common/cnk_secded_dec.sv
rtl/common/cnk_ecc_ram.sv
rtl/common/cnk_ecc_ram_2p.sv
rtl/common/cnk_fifo.sv
rtl/common/cnk_skid.sv
rtl/common/cnk_crc32_step.sv
rtl/common/cnk_beat_sig.sv
rtl/common/cnk_held_job_check.sv
