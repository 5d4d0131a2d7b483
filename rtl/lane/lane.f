rtl/lane/lmj_tables_pkg.sv
rtl/lane/lmj_ac_pkg.sv
rtl/lane/lmj_seq_pkg.sv
rtl/lane/lmj_ac_coder.sv
rtl/lane/lmj_pass_slope.sv
rtl/lane/lmj_pass_recorder.sv
rtl/lane/lmj_stream_writer.sv
rtl/lane/lmj_lane_coder.sv
rtl/lane/lmj_seq_queue.sv
rtl/lane/lmj_seq_fetch.sv
rtl/lane/lmj_seq_walk.sv
rtl/lane/lmj_sequencer.sv
rtl/lane/lmj_lane_store.sv
rtl/lane/lmj_lane.sv
rtl/lane/lmj_stream_arbiter.sv
