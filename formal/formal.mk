# =============================================================================
# formal.mk : proofs of the buffer, FIFO, FFT and report
# =============================================================================

# Each proof runs in build/formal and passes only when its status file says
# PASS. FAIL, UNKNOWN, ERROR, a timeout or a missing status file fail it.

PYTHON         ?= python3
FORMAL_BUILD   := build/formal
FORMAL_TIMEOUT ?= 420
FORMAL_MAKE    := $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))
FORMAL_PROOFS  := obuf_port obuf_hdr obuf_symbols obuf_whole obuf_whole_cover \
                  obuf_drop obuf_drop_cover fifo fifo6 fifo_ram report_order \
                  report_fields fft_order fft_cover

# proof: sby file, task and work folder
FORMAL_SBY_obuf_port         := formal/obuf.sby port
FORMAL_SBY_obuf_hdr          := formal/obuf.sby hdr
FORMAL_SBY_obuf_symbols      := formal/obuf.sby symbols
FORMAL_SBY_obuf_whole        := formal/obuf.sby whole
FORMAL_SBY_obuf_whole_cover  := formal/obuf.sby whole_cover
FORMAL_SBY_obuf_drop         := formal/obuf.sby drop
FORMAL_SBY_obuf_drop_cover   := formal/obuf.sby drop_cover
FORMAL_SBY_fifo              := formal/fifo.sby flops
FORMAL_SBY_fifo6             := formal/fifo.sby flops6
FORMAL_SBY_fifo_ram          := formal/fifo.sby ram
FORMAL_SBY_report_order      := formal/report.sby order
FORMAL_SBY_report_fields     := formal/report.sby fields
FORMAL_SBY_fft_order         := formal/fft.sby order
FORMAL_SBY_fft_cover         := formal/fft.sby cover

FORMAL_DIR_obuf_port         := $(FORMAL_BUILD)/obuf_port
FORMAL_DIR_obuf_hdr          := $(FORMAL_BUILD)/obuf_hdr
FORMAL_DIR_obuf_symbols      := $(FORMAL_BUILD)/obuf_symbols
FORMAL_DIR_obuf_whole        := $(FORMAL_BUILD)/obuf_whole
FORMAL_DIR_obuf_whole_cover  := $(FORMAL_BUILD)/obuf_whole_cover
FORMAL_DIR_obuf_drop         := $(FORMAL_BUILD)/obuf_drop
FORMAL_DIR_obuf_drop_cover   := $(FORMAL_BUILD)/obuf_drop_cover
FORMAL_DIR_fifo              := $(FORMAL_BUILD)/fifo_flops
FORMAL_DIR_fifo6             := $(FORMAL_BUILD)/fifo_flops6
FORMAL_DIR_fifo_ram          := $(FORMAL_BUILD)/fifo_ram
FORMAL_DIR_report_order      := $(FORMAL_BUILD)/report_order
FORMAL_DIR_report_fields     := $(FORMAL_BUILD)/report_fields
FORMAL_DIR_fft_order         := $(FORMAL_BUILD)/fft_order
FORMAL_DIR_fft_cover         := $(FORMAL_BUILD)/fft_cover

.PHONY: formal formal-faults $(addprefix formal-,$(FORMAL_PROOFS))

formal:
	$(FORMAL_MAKE) -k $(addprefix formal-,$(FORMAL_PROOFS))

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_DIR_$*)
	-TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f \
	  --prefix $(FORMAL_BUILD)/$(basename $(notdir $(word 1,$(FORMAL_SBY_$*)))) \
	  $(FORMAL_SBY_$*) > $(FORMAL_BUILD)/$*.log 2>&1
	@status=$$(cut -d' ' -f1 $(FORMAL_DIR_$*)/status 2>/dev/null); \
	  echo "formal $*: $${status:-NO STATUS}"; \
	  if [ "$$status" != PASS ]; then tail -n 20 $(FORMAL_BUILD)/$*.log; exit 1; fi

# every proof must fail on a copy of the RTL with one fault
formal-faults:
	@mkdir -p $(FORMAL_BUILD)
	TMPDIR=/tmp $(PYTHON) formal/fault_check.py --root . --build $(FORMAL_BUILD)/faults
