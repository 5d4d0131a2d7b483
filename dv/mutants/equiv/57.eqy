[gold]
read_slang -D SYNTHESIS --top lmj_crc32 {gold}/rtl/lmj_pkg.sv {gold}/rtl/ctrl/lmj_crc32.sv
prep -top lmj_crc32
opt -full

[gate]
read_slang -D SYNTHESIS --top lmj_crc32 {gate}/rtl/lmj_pkg.sv {gate}/rtl/ctrl/lmj_crc32.sv
prep -top lmj_crc32
opt -full

[strategy sby]
use sby
depth 2
engine abc pdr
