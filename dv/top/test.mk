# top-level testbench: the engine against the reference model, run from the repository root

BUILD ?= build
VERILATOR ?= verilator
TOP_BUILD ?= $(BUILD)/top
TOP_SEED ?= 1
TOP_JOBS ?= $(shell nproc)
TOP_FILELIST := rtl/lmj_engine.f
TOP_RTL := $(wildcard rtl/*.sv rtl/*/*.sv rtl/*/*.f)
# the engine's list leaves out the macro models, which synthesis takes as black boxes
TOP_MACROS := rtl/macros/macros.f
TOP_TB_FILES := $(shell cat dv/top/tb.f)
# the include files of the testbench, the model and the register header that the C++ side reads
TOP_TB_INCLUDES := $(wildcard dv/top/*.svh dv/model/*.h) include/lmj_regs.h
TOP_WAIVERS := dv/top/tb.vlt $(wildcard rtl/lint.vlt rtl/*/*.vlt)
TOP_MODEL_SOURCES := $(addprefix dv/model/,transform.cpp cube.cpp coder.cpp packet.cpp scene.cpp api.cpp)
TOP_CXX_SOURCES := $(TOP_MODEL_SOURCES) dv/top/tb_top_dpi.cpp dv/top/tb_flush_dpi.cpp \
  dv/top/tb_header_dpi.cpp
TOP_BUILD_JOBS ?= 0
TOP_OBJECT_RULES := dv/top/engine_objects.mk
# one build for every test: random_start picks random initial values at run time.
# The engine's clocked and combinational logic comes out as functions of over a
# megabyte each, which the compiler takes many minutes over, so they are split.
# The files are compiled one by one at -O2, not in groups, so that the testbench's
# largest file can take flags of its own from $(TOP_OBJECT_RULES).
TOP_VERILATOR_FLAGS := --binary --timing --assert -j $(TOP_BUILD_JOBS) --top-module tb \
  --coverage-line --coverage-user --x-assign unique --x-initial unique \
  --output-split-cfuncs 1000 --output-groups 0 -CFLAGS -std=c++17 \
  -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_GLOBAL=-O2 -MAKEFLAGS -f -MAKEFLAGS $(abspath $(TOP_OBJECT_RULES)) -o tb

# The long runs have a build of their own, without coverage, compiled at -O2 and on one
# thread. Several threads of one run spin on each other once the machine is loaded, and a
# single-threaded run at -O2 took about 11,000 clocks a second, so runs go side by side.
# Its files are compiled one by one, as in the CI build, so that the testbench's main
# coroutine also takes -O0 from $(TOP_OBJECT_RULES). At -O2 that one file was still in
# the compiler after 40 minutes, and the engine's files stay at -O2.
TOP_LONG_FLAGS := --binary --timing --assert -j $(TOP_BUILD_JOBS) \
  --top-module tb --x-assign unique --x-initial unique --output-split-cfuncs 1000 \
  --output-groups 0 -CFLAGS -std=c++17 -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_GLOBAL=-O2 \
  -MAKEFLAGS -f -MAKEFLAGS $(abspath $(TOP_OBJECT_RULES)) -o tb

TOP_CI_TESTS := registers main16_lossless main16_rate main64_lossless zero_region hot_pixel \
  tiny_budget back_to_back random_start slow_response payload_error descriptor_error ring_full \
  ring_drop short_line long_line missing_bands quality_top quality_middle quality_zero \
  reset_ingest reset_transform reset_coding reset_packetizing reset_descriptor \
  abort_ingest abort_transform abort_coding abort_packetizing abort_loading_rate overlap_layout \
  abort_lanes_busy abort_read_backpressure abort_write_backpressure abort_write_backpressure_lpddr \
  ecc_single ecc_double_line_store ecc_double_cube_store ecc_double_pixel_list \
  lpddr_error_cube_writer lpddr_error_stream_writer lpddr_error_cube_loader lpddr_error_packetizer \
  ecc_ingest_fifo ecc_column_store ecc_tail_store ecc_line_store_level2 ecc_line_store_level3 \
  ecc_row_buffer ecc_staging_buffer ecc_octree_store ecc_set_queue ecc_point_ram ecc_point_data \
  ecc_read_buffer ecc_packet_buffer ecc_report_store ecc_spectral_levels ecc_histogram \
  lpddr_error_cube_writer_decerr lpddr_error_stream_writer_decerr lpddr_error_cube_loader_decerr \
  lpddr_error_packetizer_decerr payload_error_decerr descriptor_error_decerr \
  lpddr_error_later_stripes \
  main16_97_rate main16_97_quality filter_switch flush_cut overflow_last_stripe header_job \
  last_stripe_dropped_pending stats_truncated_overlong \
  badpix_edges badpix_fill badpix_random badpix_random64 badpix_back_to_back badpix_access \
  badpix_reset badpix_random_start ecc_badpix_map \
  roi_mixed roi_all_top roi_single roi_clamp roi_quality_zero roi_back_to_back roi_budget_edges \
  roi_small_slot
TOP_LONG_TESTS := main192_lossless main192_rate quality192_middle missing96_192 missing191_192 \
  main192_97_rate quality192_97 badpix_random256
TOP_RATE_TESTS := rate_fixed_half rate_fixed_one rate_fixed_two rate_lossless \
  rate_badpix_fixed_half rate_badpix_fixed_one rate_badpix_fixed_two rate_badpix_lossless \
  rate_roi_mixed_half rate_roi_mixed_one rate_roi_mixed_two rate_roi_top_half rate_roi_top_one \
  rate_roi_top_two
TOP_RATE192_TESTS := rate192_fixed_one rate192_lossless rate192_fixed_half rate192_fixed_two
TOP_SIM_TESTS := registers

.PHONY: test-top test-top-verilator test-top-sim test-top-counts test-top-long test-top-rate test-top-rate192 test-top-random-sim \
  test-top-random

$(TOP_BUILD)/engine/tb: $(TOP_TB_FILES) $(TOP_TB_INCLUDES) $(TOP_CXX_SOURCES) $(TOP_WAIVERS) $(TOP_FILELIST) $(TOP_RTL) \
  $(TOP_OBJECT_RULES)
	@mkdir -p $(@D)
	$(VERILATOR) $(TOP_VERILATOR_FLAGS) $(TOP_WAIVERS) \
	  -f $(TOP_FILELIST) -f $(TOP_MACROS) -f dv/top/tb.f $(TOP_CXX_SOURCES) -Mdir $(@D)

$(TOP_BUILD)/long-engine/tb: $(TOP_TB_FILES) $(TOP_TB_INCLUDES) $(TOP_CXX_SOURCES) $(TOP_WAIVERS) $(TOP_FILELIST) $(TOP_RTL) \
  $(TOP_OBJECT_RULES)
	@mkdir -p $(@D)
	$(VERILATOR) $(TOP_LONG_FLAGS) $(TOP_WAIVERS) \
	  -f $(TOP_FILELIST) -f $(TOP_MACROS) -f dv/top/tb.f $(TOP_CXX_SOURCES) -Mdir $(@D)

$(TOP_BUILD)/files.f: $(TOP_FILELIST) $(TOP_MACROS) dv/top/tb.f
	@mkdir -p $(@D)
	{ cat $(TOP_FILELIST) $(TOP_MACROS) dv/top/tb.f; } > $@

# the runner starts tests in list order, so the longest go first and the short ones fill the
# end; tests not named here start before them. The order is that of the run times in a
# full CI run.
TOP_LONGEST_FIRST := filter_switch back_to_back roi_mixed badpix_random64 badpix_back_to_back \
  reset_packetizing abort_packetizing reset_descriptor main64_lossless roi_back_to_back \
  roi_budget_edges badpix_random reset_coding reset_transform abort_coding abort_ingest \
  ring_drop abort_transform reset_ingest main16_lossless quality_zero roi_quality_zero \
  ecc_packet_buffer quality_top quality_middle main16_97_quality roi_single roi_clamp \
  roi_small_slot roi_all_top lpddr_error_later_stripes ecc_point_data \
  badpix_access badpix_fill badpix_edges ecc_badpix_map abort_lanes_busy long_line missing_bands \
  short_line badpix_reset \
  ecc_read_buffer overflow_last_stripe last_stripe_dropped_pending stats_truncated_overlong \
  ecc_set_queue ecc_column_store ecc_double_cube_store \
  ecc_double_pixel_list lpddr_error_packetizer ecc_line_store_level3 ecc_double_line_store \
  ecc_line_store_level2 ecc_staging_buffer ecc_octree_store lpddr_error_cube_writer_decerr \
  lpddr_error_cube_writer lpddr_error_stream_writer lpddr_error_cube_loader \
  lpddr_error_stream_writer_decerr ecc_ingest_fifo ecc_row_buffer lpddr_error_packetizer_decerr \
  ecc_single ecc_tail_store lpddr_error_cube_loader_decerr zero_region slow_response \
  ecc_report_store ecc_point_ram abort_write_backpressure main16_97_rate \
  abort_read_backpressure abort_write_backpressure_lpddr main16_rate ring_full random_start \
  badpix_random_start \
  descriptor_error payload_error descriptor_error_decerr payload_error_decerr flush_cut \
  tiny_budget hot_pixel registers
top_longest_first = $(filter-out $(TOP_LONGEST_FIRST),$(1)) $(filter $(1),$(TOP_LONGEST_FIRST))

test-top: test-top-verilator test-top-sim test-top-counts

test-top-verilator: $(TOP_BUILD)/engine/tb
	dv/top/run_tests.sh $(TOP_BUILD)/engine/tb $(TOP_BUILD)/ci $(TOP_SEED) $(TOP_JOBS) \
	  "$(call top_longest_first,$(TOP_CI_TESTS))"

# the simulator runs beside the Verilator tests, from its own build
test-top-sim: $(addprefix test-top-sim-,$(TOP_SIM_TESTS))

test-top-sim-%: $(TOP_BUILD)/files.f
	$(call run_check,top-sim-$*,$(call sim_command,$<,tb,$(TOP_SEED),$(TOP_CXX_SOURCES) +test=$*))

# the same test closes with the same number of checks in both simulators
test-top-counts: test-top-verilator test-top-sim
	$(call count_match,top-counts,$(foreach test,$(TOP_SIM_TESTS),$(TOP_BUILD)/ci/$(test).log:$(RESULTS)/top-sim-$(test)))

test-top-long: $(TOP_BUILD)/long-engine/tb
	dv/top/run_tests.sh $(TOP_BUILD)/long-engine/tb $(TOP_BUILD)/long $(TOP_SEED) $(TOP_JOBS) \
	  "$(TOP_LONG_TESTS)" +max_cycles=400000000

# 16 stripes of 16 bands at the target input rates, budget use checked
test-top-rate: $(TOP_BUILD)/long-engine/tb
	dv/top/run_tests.sh $(TOP_BUILD)/long-engine/tb $(TOP_BUILD)/rate $(TOP_SEED) $(TOP_JOBS) \
	  "$(TOP_RATE_TESTS)" +max_cycles=400000000

# the flight configuration, 192 bands: 4 stripes at 1.0 bit per sample, 2 for the others
test-top-rate192: $(TOP_BUILD)/long-engine/tb
	dv/top/run_tests.sh $(TOP_BUILD)/long-engine/tb $(TOP_BUILD)/rate192 $(TOP_SEED) $(TOP_JOBS) \
	  "$(TOP_RATE192_TESTS)" +max_cycles=2000000000

# random job sequences, seeds 1 to 10 by name
TOP_RANDOM_TESTS ?= $(foreach seed,1 2 3 4 5 6 7 8 9 10,random_jobs_$(seed))
test-top-random: $(TOP_BUILD)/engine/tb
	dv/top/run_tests.sh $(TOP_BUILD)/engine/tb $(TOP_BUILD)/random $(TOP_SEED) $(TOP_JOBS) \
	  "$(TOP_RANDOM_TESTS)"

# the engine from a random start state in the simulator
test-top-random-sim: $(TOP_BUILD)/files.f
	$(call sim_run_random,$(TOP_BUILD)/files.f,tb,$(TOP_SEED),lmj_engine,\
	  $(TOP_CXX_SOURCES) +test=random_start)
