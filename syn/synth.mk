# ============================================================================
# synth.mk : synthesis settings for ASAP7 at the slow corner
# ============================================================================

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

SYN_TOP       := cist_top
SYN_CLUSTERS  ?= 16
SYN_WRAPPER   ?= 1
SYN_FILE_LIST := rtl/cist_top.f
SYN_SDC       := syn/cist_top.sdc
SYN_RESETS    := sys_rst_ni mgr_rst_ni
SYN_THREADS   ?= $(shell nproc)

# Reduced sizes and the build without the wrapper report into folders of
# their own
SYN_DIR ?= build/synth$(if $(filter-out 16,$(SYN_CLUSTERS)),/clusters$(SYN_CLUSTERS))$(if $(filter 0,$(SYN_WRAPPER)),-nowrapper)

# Units whose cell counts are listed
SYN_UNITS := cist_core_slice cist_cluster_tester cist_regfile cist_sequencer \
             cist_lib_fetch cist_ring_head cist_fault_mgr cist_wrapper

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------

# Slow corner, regular threshold, as in the platform's WC list. The macros
# are the PDK's fakeram shapes that the RAM wrappers map to.
SYN_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR  := $(SYN_PLATFORM)/lib/NLDM

SYN_CELL_LIBS := $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 $(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                 $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

SYN_MACRO_LIBS := $(SYN_LIB_DIR)/fakeram7_64x256.lib \
                  $(SYN_LIB_DIR)/fakeram7_128x64.lib \
                  $(SYN_LIB_DIR)/fakeram_256x128.lib \
                  $(SYN_LIB_DIR)/fakeram_256x64.lib \
                  $(SYN_LIB_DIR)/fakeregfile_64x64.lib

# The platform's DONT_USE_CELLS
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# ----------------------------------------------------------------------------
# Settings handed to the synthesis script
# ----------------------------------------------------------------------------

SYN_SETTINGS = 'top=$(SYN_TOP)' \
               'params=NUM_CLUSTERS=$(SYN_CLUSTERS) WRAPPER_EN=$(SYN_WRAPPER)' \
               'file_list=$(SYN_FILE_LIST)' \
               'sdc=$(SYN_SDC)' \
               'cell_libs=$(SYN_CELL_LIBS)' \
               'macro_libs=$(SYN_MACRO_LIBS)' \
               'dont_use=$(SYN_DONT_USE)' \
               'resets=$(SYN_RESETS)' \
               'units=$(SYN_UNITS)' \
               'threads=$(SYN_THREADS)' \
               'out=$(SYN_DIR)' \
               'log=$(SYN_DIR)/synth.log'
