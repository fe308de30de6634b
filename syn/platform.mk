# ASAP7 SLOW CORNER
# Cells are read from the installed OpenROAD-flow-scripts platform, never copied.
# FLOW_HOME is needed only by the targets that read the platform, which start
# with platform-check, so lint, elaboration and tests run without it.
FLOW_HOME ?=
ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM

# The sequential library goes first because the first library sets the time unit.
ASAP7_WC_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz

ASAP7_BC_LIBS = $(subst _SS_,_FF_,$(ASAP7_WC_LIBS))

ASAP7_LEFS = \
  $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
  $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef

ASAP7_WIRE_RC = $(ASAP7_DIR)/setRC.tcl

# RAM MACROS
# The RAM wrappers tile these; each has one timing view for every corner.
ASAP7_MACROS = \
  fakeram7_2048x39 \
  fakeram7_256x256 \
  fakeram7_128x64 \
  fakeregfile_128x64 \
  fakeregfile_32x46
ASAP7_MACRO_LIBS = $(foreach macro,$(ASAP7_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)
ASAP7_MACRO_LEFS = $(foreach macro,$(ASAP7_MACROS),$(ASAP7_DIR)/lef/$(macro).lef)

# Same cell bars as the platform's layout flow, so synthesis picks nothing it would remove.
ASAP7_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# PLATFORM CHECK
PLATFORM_FILES = $(FLOW_HOME)/Makefile $(ASAP7_WC_LIBS) $(ASAP7_BC_LIBS) $(ASAP7_LEFS) $(ASAP7_WIRE_RC) \
  $(ASAP7_MACRO_LIBS) $(ASAP7_MACRO_LEFS)

.PHONY: platform-check
platform-check:
	@test -n "$(FLOW_HOME)" || \
	  { echo "FLOW_HOME is not set. Set it to the OpenROAD-flow-scripts flow folder."; exit 1; }
	@test -d $(ASAP7_DIR) || { echo "FLOW_HOME=$(FLOW_HOME): no platforms/asap7 folder"; exit 1; }
	@missing=0; \
	for file in $(PLATFORM_FILES); do \
	  test -f $$file || { echo "FLOW_HOME=$(FLOW_HOME): no $${file#$(FLOW_HOME)/}"; missing=1; }; \
	done; \
	exit $$missing
