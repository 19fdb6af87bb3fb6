# ============================================================================
# eqv.mk : equivalence of each unit netlist with its RTL
# ============================================================================

EQV_UNITS := cist_core_slice cist_cluster_tester cist_regfile cist_sequencer \
             cist_lib_fetch cist_ring_head cist_fault_mgr cist_wrapper

EQV_DIR     := build/eqv
EQV_THREADS ?= 3
EQV_BUDGET  ?= 3600

# Unit constraints of the layout where they are present, else the top's
EQV_SDC ?= $(firstword $(wildcard pnr/cist_unit.sdc) $(SYN_SDC))

# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------

include syn/units.mk

EQV_CLOCKS_DEFAULT      := clk_i
EQV_CLOCKS_cist_wrapper := clk_i wrck_i

# Routed netlist and synthesis stages that the layout leaves for a unit
eqv_layout = build/pnr/$(1)/results/asap7/$(1)/base

eqv_settings = 'unit=$(1)' \
               'file_list=$(SYN_FILE_LIST)' \
               'libs=$(SYN_CELL_LIBS)' \
               'macro_libs=$(SYN_MACRO_LIBS)' \
               'clocks=$(or $(EQV_CLOCKS_$(1)),$(EQV_CLOCKS_DEFAULT))' \
               'params=$(UNIT_PARAMS_$(1))' \
               'threads=$(EQV_THREADS)' \
               'budget=$(EQV_BUDGET)'

# ----------------------------------------------------------------------------
# Routed netlists
# ----------------------------------------------------------------------------

define eqv_routed_rule
pnr-eqv-$(1):
	@rm -rf $(EQV_DIR)/routed/$(1)
	@test -s $(call eqv_layout,$(1))/6_final.v || \
	  { echo "pnr-eqv-$(1): no routed netlist at $(call eqv_layout,$(1))/6_final.v (run make pnr-$(1) first)"; exit 1; }
	@$(EQV_RUN) $(call eqv_settings,$(1)) \
	  'netlist=$(call eqv_layout,$(1))/6_final.v' \
	  'stages=$(call eqv_layout,$(1))/1_0_stages' \
	  'work=$(EQV_DIR)/routed/$(1)'

.PHONY: pnr-eqv-$(1)
endef

$(foreach unit,$(EQV_UNITS),$(eval $(call eqv_routed_rule,$(unit))))

# Every unit is checked even if one fails, then all results are listed
eqv_summary = for unit in $(EQV_UNITS); do \
                cut -c1-66 $(EQV_DIR)/$(1)/$$unit/out/result.txt 2>/dev/null || \
                printf '%-22s %s\n' $$unit "NOT RUN"; \
              done

pnr-eqv:
	@$(MAKE) --no-print-directory -k $(addprefix pnr-eqv-,$(EQV_UNITS)); status=$$?; \
	 echo; $(call eqv_summary,routed); exit $$status

# ----------------------------------------------------------------------------
# Synthesized netlists, without a layout
# ----------------------------------------------------------------------------

define eqv_synth_rule
synth-eqv-$(1):
	@rm -rf $(EQV_DIR)/synth-check/$(1)
	@test -d "$(SYN_LIB_DIR)" || { echo "synth-eqv-$(1): no ASAP7 libraries in '$(SYN_LIB_DIR)' (set FLOW_HOME)"; exit 1; }
	@mkdir -p $(EQV_DIR)/synth/$(1)
	@DESIGN_NAME=$(1) $(SYNTH_RUN) 'top=$(1)' 'params=$(UNIT_PARAMS_$(1))' 'file_list=$(SYN_FILE_LIST)' \
	  'sdc=$(EQV_SDC)' 'cell_libs=$(SYN_CELL_LIBS)' 'macro_libs=$(SYN_MACRO_LIBS)' \
	  'dont_use=$(SYN_DONT_USE)' 'resets=$(UNIT_RESETS_$(1))' 'threads=$(EQV_THREADS)' \
	  'stages=$(EQV_DIR)/synth/$(1)/stages' 'out=$(EQV_DIR)/synth/$(1)' \
	  'log=$(EQV_DIR)/synth/$(1)/synth.log' \
	  > $(EQV_DIR)/synth/$(1)/summary.log 2>$(EQV_DIR)/synth/$(1)/synth.log \
	  || { tail -n 20 $(EQV_DIR)/synth/$(1)/synth.log; exit 1; }
	@$(EQV_RUN) $(call eqv_settings,$(1)) \
	  'netlist=$(EQV_DIR)/synth/$(1)/$(1).v' \
	  'stages=$(EQV_DIR)/synth/$(1)/stages' \
	  'work=$(EQV_DIR)/synth-check/$(1)'

.PHONY: synth-eqv-$(1)
endef

$(foreach unit,$(EQV_UNITS),$(eval $(call eqv_synth_rule,$(unit))))

synth-eqv:
	@$(MAKE) --no-print-directory -k $(addprefix synth-eqv-,$(EQV_UNITS)); status=$$?; \
	 echo; $(call eqv_summary,synth-check); exit $$status

.PHONY: pnr-eqv synth-eqv

# ----------------------------------------------------------------------------
# Logic BIST subsystem
# ----------------------------------------------------------------------------

EQV_LBIST_DIR := build/eqv-lbist

# The clock gates instantiate ICGx1 by name. The cell is kept as a box in
# both designs and compared at its pins, like the manager's macros.
EQV_LBIST_BOXES := dv/macros/ICGx1_ASAP7_75t_R.sv

# An x of the RTL may take any value here. The reference holds x at the
# defaults of complete case statements and where the snapshot and output
# FIFOs index past their last slot, which their pointers never reach (the
# FIFO proofs show the pointers in range at a depth that is no power of
# two). With golden_x free the proof gave no answer, also with both resets
# named.
EQV_LBIST_SETTINGS = 'unit=cist_lbist_top' \
                     'file_list=rtl/cist_lbist_top.f' \
                     'libs=$(SYN_CELL_LIBS)' \
                     'boxes=$(EQV_LBIST_BOXES)' \
                     'clocks=clk_i' \
                     'golden_x=dont_care' \
                     'threads=$(EQV_THREADS)' \
                     'budget=$(EQV_BUDGET)'

EQV_LBIST_LAYOUT := $(call eqv_layout,cist_lbist_top)

pnr-eqv-lbist:
	@test -s $(EQV_LBIST_LAYOUT)/6_final.v || \
	  { echo "$@: no routed netlist at $(EQV_LBIST_LAYOUT)/6_final.v (run make pnr-lbist first)"; exit 1; }
	@$(EQV_RUN) $(EQV_LBIST_SETTINGS) \
	  'netlist=$(EQV_LBIST_LAYOUT)/6_final.v' \
	  'stages=$(EQV_LBIST_LAYOUT)/1_0_stages' \
	  'work=$(EQV_LBIST_DIR)/routed'

.PHONY: pnr-eqv-lbist
