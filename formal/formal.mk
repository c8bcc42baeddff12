# =============================================================================
# formal.mk : proofs of the buffer, FIFO, FFT and report
# =============================================================================

# Each proof runs in build/formal and passes only when its status file says
# PASS. FAIL, UNKNOWN, ERROR, a timeout or a missing status file fail it.

PYTHON         ?= python3
FORMAL_BUILD   := build/formal
FORMAL_TIMEOUT ?= 900
FORMAL_MAKE    := $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

# Longest first, as measured by make formal
FORMAL_PROOFS  := obuf_symbols obuf_drop obuf_whole fft_order report_fields fifo_ram \
                  fifo6 fft_cover obuf_port obuf_whole_cover obuf_drop_cover obuf_hdr \
                  report_order fifo obuf_srst obuf_srst_beats obuf_srst_cover

# proof: sby file and task
FORMAL_SBY_obuf_port         := formal/obuf.sby port
FORMAL_SBY_obuf_hdr          := formal/obuf.sby hdr
FORMAL_SBY_obuf_symbols      := formal/obuf.sby symbols
FORMAL_SBY_obuf_whole        := formal/obuf.sby whole
FORMAL_SBY_obuf_whole_cover  := formal/obuf.sby whole_cover
FORMAL_SBY_obuf_drop         := formal/obuf.sby drop
FORMAL_SBY_obuf_drop_cover   := formal/obuf.sby drop_cover
FORMAL_SBY_obuf_srst         := formal/obuf.sby srst
FORMAL_SBY_obuf_srst_beats   := formal/obuf.sby srst_beats
FORMAL_SBY_obuf_srst_cover   := formal/obuf.sby srst_cover
FORMAL_SBY_fifo              := formal/fifo.sby flops
FORMAL_SBY_fifo6             := formal/fifo.sby flops6
FORMAL_SBY_fifo_ram          := formal/fifo.sby ram
FORMAL_SBY_report_order      := formal/report.sby order
FORMAL_SBY_report_fields     := formal/report.sby fields
FORMAL_SBY_fft_order         := formal/fft.sby order
FORMAL_SBY_fft_cover         := formal/fft.sby cover

# Every proof has its own folder, because the tasks of one sby file share
# a status database under one prefix and collide when run in parallel.
formal_sby  = $(word 1,$(FORMAL_SBY_$(1)))
formal_task = $(word 2,$(FORMAL_SBY_$(1)))
formal_dir  = $(FORMAL_BUILD)/$(1)/$(basename $(notdir $(call formal_sby,$(1))))_$(call formal_task,$(1))

.PHONY: formal formal-faults $(addprefix formal-,$(FORMAL_PROOFS))

formal:
	$(FORMAL_MAKE) -k $(addprefix formal-,$(FORMAL_PROOFS))

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@rm -rf $(FORMAL_BUILD)/$* $(FORMAL_BUILD)/$*.log
	@mkdir -p $(FORMAL_BUILD)/$*
	@begin=$$(date +%s); \
	  TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f \
	    --prefix $(FORMAL_BUILD)/$*/$(basename $(notdir $(call formal_sby,$*))) \
	    $(FORMAL_SBY_$*) > $(FORMAL_BUILD)/$*.log 2>&1; \
	  rc=$$?; \
	  status=$$(cut -d' ' -f1 $(call formal_dir,$*)/status 2>/dev/null); \
	  test $$rc -ne 124 || status="TIMEOUT after $(FORMAL_TIMEOUT) s"; \
	  echo "formal $*: $${status:-NO STATUS} ($$(( $$(date +%s) - begin )) s)"; \
	  if [ "$$status" != PASS ]; then tail -n 20 $(FORMAL_BUILD)/$*.log; exit 1; fi

# every proof must fail on a copy of the RTL with one fault
formal-faults:
	@mkdir -p $(FORMAL_BUILD)
	TMPDIR=/tmp $(PYTHON) formal/fault_check.py --root . --build $(FORMAL_BUILD)/faults
