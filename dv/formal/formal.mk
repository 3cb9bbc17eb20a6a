# Formal proofs

OUT ?= build
FORMAL_OUT ?= $(OUT)/formal
FORMAL_JOBS := qpp metric map job
FORMAL_SVA_OUT ?= $(FORMAL_OUT)/sva

.PHONY: formal formal-sva

# Run every proof in turn and list each property's verdict
formal:
	@command -v sby > /dev/null || { echo "FAIL: sby not found"; exit 1; }
	@mkdir -p $(FORMAL_OUT)
	@failed=""; \
	for job in $(FORMAL_JOBS); do \
		rm -rf $(FORMAL_OUT)/$$job $(FORMAL_OUT)/$$job"_"*; \
		echo "formal: $$job, log $(FORMAL_OUT)/$$job.log"; \
		TMPDIR=/tmp sby -f --sequential --prefix $(FORMAL_OUT)/$$job dv/formal/$$job.sby \
			> $(FORMAL_OUT)/$$job.log 2>&1 || failed="$$failed $$job"; \
		grep -E "summary: Elapsed clock|DONE" $(FORMAL_OUT)/$$job.log | sed 's/^SBY [0-9:]* /formal:   /' || true; \
		workdir=$$(ls -d $(FORMAL_OUT)/$$job"_"* 2> /dev/null | head -n 1 || true); \
		verdicts=$$(sby --statusfmt csv --latest $$workdir 2> /dev/null | awk -F, -v job=$$job ' \
			NR > 1 && $$7 == "ASSERT" { \
				name = $$5; sub(/.*_fchk\./, "", name); sub(/^[^.]*_fh\./, "", name); \
				how = ($$3 == "prove") ? "unbounded" : "depth " $$10; \
				printf "%s %s/%s %s (%s)\n", ($$8 == "PASS" ? "proved" : "FAIL"), job, $$2, name, how; \
				rows++ } \
			END { if (rows == 0) print "FAIL " job ": no property verdicts" }' || true); \
		echo "$$verdicts"; \
		if echo "$$verdicts" | grep -q "^FAIL"; then failed="$$failed $$job"; fi; \
	done; \
	if [ -n "$$failed" ]; then echo "formal: FAIL [$$failed ]"; exit 1; fi; \
	echo "formal: PASS"

# Compile unit testbenches with the checkers bound and run one test of each
FORMAL_SVA_TESTS := rsc_qpp_tb:dv/dp/qpp_tb.f: \
	rsc_siso_tb:dv/siso/siso_tb.f:+smoke:+reset:+idle=30 \
	rsc_map_tb:dv/map/map_tb.f:+suite=kill:+idle=20 \
	rsc_ctrl_tb:dv/ctrl/ctrl_tb.f:+test=basic,desc_checks,slot_latch,cq_full \
	rsc_ctrl_tb:dv/ctrl/ctrl_tb.f:+test=abort,bus_errors,slow_cpl,parity,bound

formal-sva:
	@command -v verilator > /dev/null || { echo "FAIL: verilator not found"; exit 1; }
	@mkdir -p $(FORMAL_SVA_OUT)
	@failed=""; count=0; built=""; \
	for test in $(FORMAL_SVA_TESTS); do \
		top=$${test%%:*}; rest=$${test#*:}; list=$${rest%%:*}; args=$$(echo $${rest#*:} | tr ':' ' '); \
		count=$$((count + 1)); folder=$(FORMAL_SVA_OUT)/$$top; run=$(FORMAL_SVA_OUT)/run$$count; \
		mkdir -p $$run; \
		if ! echo "$$built" | grep -qw $$top; then \
			built="$$built $$top"; rm -rf $$folder; \
			echo "formal-sva: compiling $$top with the formal checkers"; \
			verilator --binary --timing --assert -Wno-fatal -Mdir $$folder --top-module $$top -GS=8 \
				-f rtl/rsc_large.f -f dv/models/models.f -f dv/chk.f -f $$list > $$folder.log 2>&1 \
				|| { echo "FAIL $$top: compile, see $$folder.log"; failed="$$failed $$top"; continue; }; \
		fi; \
		echo "formal-sva: running $$top $$args"; \
		code=0; timeout 600 $$folder/V$$top +seed=1 +out=$$(realpath $$run) $$args > $$run/run.log 2>&1 || code=$$?; \
		if [ $$code -ne 0 ] || grep -qE "FAIL|%Error|%Fatal" $$run/run.log || ! grep -q "^PASS" $$run/run.log; then \
			echo "FAIL $$top $$args, see $$run/run.log"; failed="$$failed $$top"; \
		else \
			echo "PASS $$top $$args"; \
		fi; \
	done; \
	if [ -n "$$failed" ]; then echo "formal-sva: FAIL [$$failed ]"; exit 1; fi; \
	echo "formal-sva: PASS"
