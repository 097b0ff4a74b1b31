# Stimulus for the top-level testbench, regenerated from the test programs
# Include from the top Makefile, or run: make -f dv/tests/cases/cases.mk stim

CASES_DIR := dv/tests/cases
CASES_BUILD := build/swflow
CASES_CC := riscv64-unknown-elf-gcc
CASES_QEMU := qemu-riscv64
CASES_CFLAGS := -march=rv64gcv_zvfh -mabi=lp64d -nostdlib -nostartfiles -static \
  -Wl,--no-relax

CASES := $(basename $(notdir $(wildcard $(CASES_DIR)/*.S)))
CASES_STIM := $(patsubst %,$(CASES_DIR)/gen/%.stim,$(CASES))

.PHONY: stim stim-check stim-tools
.SECONDARY:
stim: $(CASES_STIM)

# Regenerate into the build tree and compare with the committed files
stim-check: $(patsubst %,$(CASES_BUILD)/%.stim,$(CASES))
	@for name in $(CASES); do \
	  cmp $(CASES_BUILD)/$$name.stim $(CASES_DIR)/gen/$$name.stim || exit 1; \
	done
	@echo "stim-check: $(words $(CASES)) files match their sources"

stim-tools:
	@command -v $(CASES_CC) >/dev/null || { echo "stim: $(CASES_CC) not found" >&2; exit 1; }
	@command -v $(CASES_QEMU) >/dev/null || { echo "stim: $(CASES_QEMU) not found" >&2; exit 1; }
	@command -v python3 >/dev/null || { echo "stim: python3 not found" >&2; exit 1; }

$(CASES_BUILD)/%.elf: $(CASES_DIR)/%.S | stim-tools
	@mkdir -p $(CASES_BUILD)
	$(CASES_CC) $(CASES_CFLAGS) -o $@ $<

# The QEMU log is several megabytes per program, so it stays in the build tree.
$(CASES_DIR)/gen/%.stim: $(CASES_BUILD)/%.elf scripts/iss_trace.py | stim-tools
	@mkdir -p $(CASES_DIR)/gen
	python3 scripts/iss_trace.py $< --qemu $(CASES_QEMU) --source $(CASES_DIR)/$*.S \
	  --log $(CASES_BUILD)/$*.qemu.log -o $@.tmp
	mv $@.tmp $@

$(CASES_BUILD)/%.stim: $(CASES_BUILD)/%.elf scripts/iss_trace.py | stim-tools
	python3 scripts/iss_trace.py $< --qemu $(CASES_QEMU) --source $(CASES_DIR)/$*.S \
	  --log $(CASES_BUILD)/$*.qemu.log -o $@
