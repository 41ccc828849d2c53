# ASAP7 libraries of the slow corner, with the scratchpad macros last

PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR      ?= $(PLATFORM_DIR)/lib/NLDM
VT           ?= R

WC_LIB_FILES  = $(LIB_DIR)/asap7sc7p5t_AO_$(VT)VT_SS_nldm_211120.lib.gz \
                $(LIB_DIR)/asap7sc7p5t_INVBUF_$(VT)VT_SS_nldm_220122.lib.gz \
                $(LIB_DIR)/asap7sc7p5t_OA_$(VT)VT_SS_nldm_211120.lib.gz \
                $(LIB_DIR)/asap7sc7p5t_SEQ_$(VT)VT_SS_nldm_220123.lib \
                $(LIB_DIR)/asap7sc7p5t_SIMPLE_$(VT)VT_SS_nldm_211120.lib.gz
MACRO_LIBS    = $(LIB_DIR)/fakeram7_256x256.lib \
                $(LIB_DIR)/fakeram7_256x32.lib
DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SDC_FILE      = syn/cmb_top.sdc
PRELAYOUT_SDC = syn/cmb_top_prelayout.sdc
SYNTH_UNITS   = syn/units.txt
