// top: thb_ecc_tb
rtl/thb_pkg.sv
rtl/thb_ecc_pkg.sv
rtl/thb_ecc_secded_enc.sv
rtl/thb_ecc_secded_dec.sv
rtl/thb_ecc.sv
dv/unit/ecc/thb_ecc_tb.sv
