[tasks]
serial

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top lmj_crc32_formal lmj_pkg.sv lmj_crc32.sv lmj_crc32_ref_pkg.sv lmj_crc32_formal.sv
prep -top lmj_crc32_formal
flatten
opt

[files]
rtl/lmj_pkg.sv
rtl/ctrl/lmj_crc32.sv
formal/crc32/lmj_crc32_ref_pkg.sv
formal/crc32/lmj_crc32_formal.sv
