# views of the memory macros that the RAM wrappers may pick
ASAP7_MACROS = \
  fakeram7_2048x39 \
  fakeram7_256x256 \
  fakeram7_256x32 \
  fakeram7_256x34 \
  fakeram7_128x64 \
  fakeram7_64x21 \
  fakeram7_64x25 \
  fakeram7_64x256 \
  fakeram7_64x28 \
  fakeregfile_128x64 \
  fakeregfile_64x64 \
  fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(ASAP7_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ASAP7_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
