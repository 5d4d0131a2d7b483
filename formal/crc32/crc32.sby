[tasks]
steps
unit

[options]
steps: mode bmc
steps: depth 1
unit: mode prove
unit: depth 6

[engines]
smtbmc yices

[script]
steps: read_slang -D FORMAL -D SYNTHESIS --top lmj_crc32_chain lmj_pkg.sv lmj_crc32_ref_pkg.sv lmj_crc32_chain.sv
steps: prep -top lmj_crc32_chain
unit: read_slang -D FORMAL -D SYNTHESIS --top lmj_crc32_formal lmj_pkg.sv lmj_crc32.sv lmj_crc32_ref_pkg.sv lmj_crc32_formal.sv
unit: prep -top lmj_crc32_formal
flatten
techmap
opt
extract_reduce -allow-off-chain
opt -full

[files]
rtl/lmj_pkg.sv
rtl/ctrl/lmj_crc32.sv
formal/crc32/lmj_crc32_ref_pkg.sv
formal/crc32/lmj_crc32_chain.sv
formal/crc32/lmj_crc32_formal.sv
