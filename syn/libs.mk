# ============================================================================
# libs.mk : ASAP7 cell libraries and RAM macros
# ============================================================================

ASAP7_DIR     = $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM
ASAP7_LEF_DIR = $(ASAP7_DIR)/lef

# ----------------------------------------------------------------------------
# Standard cells
# ----------------------------------------------------------------------------
# RVT at the slow corner, the platform's WC set
SYN_CELL_LIBS = $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# The platform's own exclusions
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# ----------------------------------------------------------------------------
# RAM macros
# ----------------------------------------------------------------------------
# The macros that synthesis and layout read. ms_ram_1rw_macro and
# ms_ram_1r1w_macro choose among them, but for fakeregfile_128x64, which the
# one-read one-write wrapper never takes. Their Liberty files are in
# nanoseconds, so they are read after the cells.
SYN_MACROS     = fakeram7_256x32 \
                 fakeram7_128x64 \
                 fakeram7_64x256 \
                 fakeram7_256x256 \
                 fakeram7_2048x39 \
                 fakeregfile_32x46 \
                 fakeregfile_64x64 \
                 fakeregfile_128x64
SYN_MACRO_LIBS = $(SYN_MACROS:%=$(ASAP7_LIB_DIR)/%.lib)
SYN_MACRO_LEFS = $(SYN_MACROS:%=$(ASAP7_LEF_DIR)/%.lef)

SYNTH_LIBS     = $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)
