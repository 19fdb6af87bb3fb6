# ============================================================================
# ref.mk : snippet images, golden signatures and reference self-test
# ============================================================================

REF_DIR      := dv/ref
SNIPPET_DIR  := dv/tests/cases/snippets
IMAGE_DIR    := build/images
REF_SIM_DIR  := $(IMAGE_DIR)/sim

# Library order sets each snippet number
SNIPPETS     := alu_shift branch_jump load_store mul_div mixed_loop image_end

RV_PREFIX    ?= riscv64-unknown-elf-
RV_FLAGS     := -march=rv64im -mabi=lp64 -mno-relax -nostdlib -nostartfiles -static
PYTHON       ?= python3
ISS          ?= $(shell $(PYTHON) -c 'import sysconfig; print(sysconfig.get_path("scripts"))')/spike

# The instruction cap stays above the largest header retire count (2^20 - 1)
# and the boot code, so only a snippet that never reaches its end hits it.
ISS_FLAGS    := --isa=rv64im --log-commits --instructions=1100000
REF_VLT      := verilator --binary --timing --assert -Wno-fatal --quiet

REF_TRACES   := $(SNIPPETS:%=$(IMAGE_DIR)/%.trace)
REF_GOLDENS  := $(SNIPPETS:%=$(IMAGE_DIR)/%.golden)
REF_IMAGES   := $(SNIPPETS:%=$(IMAGE_DIR)/%.img.hex)
REF_METAS    := $(SNIPPETS:%=$(IMAGE_DIR)/%.meta)
REF_LIBRARY  := $(IMAGE_DIR)/library.lst
REF_PKG      := $(REF_DIR)/cist_ref_pkg.sv

# ============================================================================
# Images
# ============================================================================

images: $(REF_IMAGES) $(REF_METAS) $(REF_TRACES) $(REF_LIBRARY)

$(IMAGE_DIR) $(REF_SIM_DIR):
	@mkdir -p $@

$(REF_LIBRARY): $(REF_DIR)/ref.mk | $(IMAGE_DIR)
	@rm -f $@
	@index=0; for name in $(SNIPPETS); do echo "$$index $$name" >>$@; index=$$((index + 1)); done

# Compile and split
$(IMAGE_DIR)/%.elf: $(SNIPPET_DIR)/%.S $(SNIPPET_DIR)/snippet.inc $(SNIPPET_DIR)/snippet.ld | $(IMAGE_DIR)
	$(RV_PREFIX)gcc $(RV_FLAGS) -T $(SNIPPET_DIR)/snippet.ld -Wa,-I$(SNIPPET_DIR) -o $@ $<

$(IMAGE_DIR)/%.sym: $(IMAGE_DIR)/%.elf
	$(RV_PREFIX)nm $< >$@

$(IMAGE_DIR)/%.bin: $(IMAGE_DIR)/%.elf
	$(RV_PREFIX)objcopy -O binary -j .text $< $@

$(IMAGE_DIR)/%.tmpl: $(IMAGE_DIR)/%.elf
	$(RV_PREFIX)objcopy -O binary -j .data $< $@

# Commit log to trace
$(IMAGE_DIR)/%.trace: $(IMAGE_DIR)/%.elf $(IMAGE_DIR)/%.sym $(REF_DIR)/normalise_trace.py
	$(PYTHON) $(REF_DIR)/normalise_trace.py --symbols $(IMAGE_DIR)/$*.sym --out $@ -- \
	  $(ISS) $(ISS_FLAGS) $<

# Goldens from the reference model, one simulator run for all traces
$(IMAGE_DIR)/goldens.lst: $(REF_DIR)/ref.mk | $(IMAGE_DIR)
	@rm -f $@
	@for name in $(SNIPPETS); do echo "$(IMAGE_DIR)/$$name.trace $(IMAGE_DIR)/$$name.golden" >>$@; done

$(REF_GOLDENS) &: $(REF_TRACES) $(IMAGE_DIR)/goldens.lst $(REF_PKG) $(REF_DIR)/cist_goldgen.sv
	$(SIM_RUN) -f $(REF_DIR)/cist_goldgen.f $(SIM_TOP) cist_goldgen $(SIM_SEED) 1 \
	  +list=$(IMAGE_DIR)/goldens.lst

# Header, CRC and metadata
$(IMAGE_DIR)/%.img.hex $(IMAGE_DIR)/%.meta: $(IMAGE_DIR)/%.bin $(IMAGE_DIR)/%.tmpl $(IMAGE_DIR)/%.sym \
    $(IMAGE_DIR)/%.trace $(IMAGE_DIR)/%.golden $(REF_LIBRARY) $(REF_DIR)/build_image.py
	$(PYTHON) $(REF_DIR)/build_image.py --name $* --library $(REF_LIBRARY) \
	  --symbols $(IMAGE_DIR)/$*.sym --code $(IMAGE_DIR)/$*.bin --template $(IMAGE_DIR)/$*.tmpl \
	  --trace $(IMAGE_DIR)/$*.trace --golden $(IMAGE_DIR)/$*.golden \
	  --hex $(IMAGE_DIR)/$*.img.hex --meta $(IMAGE_DIR)/$*.meta

# ============================================================================
# Reference model self-test
# ============================================================================

REF_CHECKS := ref-signature-cross ref-selftest-sim ref-selftest-vlt

ref-selftest: $(REF_CHECKS)

ref-signature-cross: images
	@$(CHECK) $@ $(PYTHON) $(REF_DIR)/check_signature.py \
	  $(foreach name,$(SNIPPETS),$(IMAGE_DIR)/$(name).trace $(IMAGE_DIR)/$(name).golden)

ref-selftest-sim: images
	@$(CHECK) $@ $(SIM_RUN) -f $(REF_DIR)/cist_ref_selftest.f $(SIM_TOP) cist_ref_selftest \
	  $(SIM_SEED) 1 +images=$(IMAGE_DIR)

ref-selftest-vlt: images | $(REF_SIM_DIR)
	@$(CHECK) $@ bash -c '$(REF_VLT) -f $(REF_DIR)/cist_ref_selftest.f --top-module cist_ref_selftest \
	  -Mdir $(REF_SIM_DIR)/selftest && $(REF_SIM_DIR)/selftest/Vcist_ref_selftest +images=$(IMAGE_DIR)'

UNIT_TESTS += ref-selftest

.PHONY: images ref-selftest $(REF_CHECKS)
.SECONDARY: $(foreach name,$(SNIPPETS),$(addprefix $(IMAGE_DIR)/$(name),.elf .sym .bin .tmpl))
