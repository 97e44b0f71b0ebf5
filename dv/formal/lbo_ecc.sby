[tasks]
ecc_wide
ecc_narrow

[options]
mode bmc
depth 1
multiclock off

[engines]
smtbmc yices

[script]
ecc_wide: read_slang -D FORMAL -D SYNTHESIS -G DATA_W=64 -G FREE_BASE=0 lbo_cfg_pkg.sv lbo_pkg.sv lbo_ecc_ref_pkg.sv lbo_ecc_enc.sv lbo_ecc_dec.sv lbo_ecc_formal.sv --top lbo_ecc_formal
ecc_narrow: read_slang -D FORMAL -D SYNTHESIS -G DATA_W=60 -G FREE_BASE=0 lbo_cfg_pkg.sv lbo_pkg.sv lbo_ecc_ref_pkg.sv lbo_ecc_enc.sv lbo_ecc_dec.sv lbo_ecc_formal.sv --top lbo_ecc_formal
prep -top lbo_ecc_formal
flatten

[files]
../../rtl/cfg/small/lbo_cfg_pkg.sv
../../rtl/lbo_pkg.sv
../unit/ecc/lbo_ecc_ref_pkg.sv
../../rtl/lbo_ecc_enc.sv
../../rtl/lbo_ecc_dec.sv
lbo_ecc_formal.sv
