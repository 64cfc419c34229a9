# SymbiYosys proofs of cgf_bch, cgf_csr and cgf_rxa (dv/formal/bch, csr, rxa)
FORMAL_TARGETS += formal-bch formal-csr formal-rxa

SBY ?= sby
FORMAL_OUT := $(BUILD)/formal

.PHONY: formal-bch formal-csr formal-rxa

# Run one task of an sby file. A task passes only when its status file says PASS, so a failed,
# undecided or timed-out proof stops the target.
define sby_task
	@rm -rf $(FORMAL_OUT)/$(2)
	@mkdir -p $(FORMAL_OUT)
	@echo "sby $(1) $(3)"
	@$(SBY) -f -d $(FORMAL_OUT)/$(2) $(1) $(3) > $(FORMAL_OUT)/$(2).log 2>&1; true
	@grep -h 'summary: Elapsed\|failed assertion\|DONE' $(FORMAL_OUT)/$(2).log | sed 's/^SBY *[0-9:]* //'
	@grep -q '^PASS' $(FORMAL_OUT)/$(2)/status 2>/dev/null || \
	  { echo "$(2): FAIL (see $(FORMAL_OUT)/$(2).log)"; exit 1; }
endef

formal-bch:
	$(call sby_task,dv/formal/bch/cgf_bch.sby,bch_control,control)
	$(call sby_task,dv/formal/bch/cgf_bch.sby,bch_locate,locate)
	$(call sby_task,dv/formal/bch/cgf_bch.sby,bch_explain,explain)
	@echo "formal-bch: PASS"

# The pulse task drops the main task's minimum reset width, so rst_n may pulse for any number of clocks
formal-csr:
	$(call sby_task,dv/formal/csr/cgf_csr.sby,csr_main,main)
	$(call sby_task,dv/formal/csr/cgf_csr.sby,csr_pulse,pulse)
	@echo "formal-csr: PASS"

formal-rxa:
	$(call sby_task,dv/formal/rxa/cgf_rxa.sby,rxa_frame,frame)
	$(call sby_task,dv/formal/rxa/cgf_rxa.sby,rxa_mode,mode)
	@echo "formal-rxa: PASS"
