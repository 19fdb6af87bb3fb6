# ============================================================================
# lbist.mk : synthesis of the logic BIST subsystem at its default size
# ============================================================================

LBIST_SYN_DIR   := build/synth-lbist
LBIST_SYN_UNITS := cist_lbist_regfile cist_lbist_ctrl cist_lbist_occ cist_lbist_boundary \
                   cist_lbist_decomp cist_lbist_resp cist_lbist_stream

# The clock gates instantiate ICGx1 by name, so it is taken off the list
# that keeps the mapper from inferring gates of its own
LBIST_SYN_DONT_USE := $(filter-out ICG*,$(SYN_DONT_USE)) ICGx2* ICGx3* ICGx4* ICGx5* ICGx6* ICGx8*

LBIST_SYN_SETTINGS = 'top=cist_lbist_top' \
                     'params=' \
                     'file_list=rtl/cist_lbist_top.f' \
                     'sdc=syn/cist_lbist_top.sdc' \
                     'cell_libs=$(SYN_CELL_LIBS)' \
                     'macro_libs=' \
                     'dont_use=$(LBIST_SYN_DONT_USE)' \
                     'resets=sys_rst_ni rst_ni' \
                     'units=$(LBIST_SYN_UNITS)' \
                     'threads=$(SYN_THREADS)' \
                     'out=$(LBIST_SYN_DIR)' \
                     'log=$(LBIST_SYN_DIR)/synth.log'

synth-lbist:
	@test -d "$(SYN_LIB_DIR)" || { echo "synth-lbist: no ASAP7 libraries in '$(SYN_LIB_DIR)' (set FLOW_HOME)"; exit 1; }
	@mkdir -p $(LBIST_SYN_DIR)
	@$(SYNTH_RUN) $(LBIST_SYN_SETTINGS) 2>$(LBIST_SYN_DIR)/synth.log || { tail -n 20 $(LBIST_SYN_DIR)/synth.log; exit 1; }

.PHONY: synth-lbist
