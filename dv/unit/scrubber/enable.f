rtl/mcc_pkg.sv
rtl/mcc_scrubber.sv
dv/unit/scrubber/tb_scrubber_enable.sv
