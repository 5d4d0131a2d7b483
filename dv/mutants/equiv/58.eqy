# Both designs start in their own reset state, so a reset value is compared
# as the unit shows it after reset rather than as a free initial value.
[gold]
read_slang -D SYNTHESIS --top lmj_crc32 {gold}/rtl/lmj_pkg.sv {gold}/rtl/ctrl/lmj_crc32.sv
prep -top lmj_crc32
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w lmj_crc32
opt -full

[gate]
read_slang -D SYNTHESIS --top lmj_crc32 {gate}/rtl/lmj_pkg.sv {gate}/rtl/ctrl/lmj_crc32.sv
prep -top lmj_crc32
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w lmj_crc32
opt -full

# the short-word flag, the word-valid flag, the share choice and the next state stay in one partition
[match *]
gold-nomatch term_valid_q
gate-nomatch term_valid_q
gold-nomatch term_short_q
gate-nomatch term_short_q
gold-nomatch keep_full
gate-nomatch keep_full
gold-nomatch keep_short
gate-nomatch keep_short
gold-nomatch state_d
gate-nomatch state_d

[strategy sby]
use sby
depth 2
engine abc pdr
