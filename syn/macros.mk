MXL_ASAP7_DIR := $(FLOW_HOME)/platforms/asap7

MXL_SP_MACROS := fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 \
                 fakeram7_256x32 fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 \
                 fakeram7_64x28 fakeram_256x128 fakeram_256x64 fakeram_32x46 \
                 fakeram_512x8 fakeram_64x20 fakeram_64x22
MXL_RF_MACROS := fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
MXL_MACROS    := $(MXL_SP_MACROS) $(MXL_RF_MACROS)

MXL_MACRO_LIBS := $(foreach macro,$(MXL_MACROS),$(MXL_ASAP7_DIR)/lib/NLDM/$(macro).lib)

export ADDITIONAL_LEFS += $(foreach macro,$(MXL_MACROS),$(MXL_ASAP7_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS += $(MXL_MACRO_LIBS)
