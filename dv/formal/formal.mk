# Formal proofs

OUT ?= build
FORMAL_OUT ?= $(OUT)/formal
# The jobs with the longest tasks come first
FORMAL_JOBS := metric map job qpp
FORMAL_SVA_OUT ?= $(FORMAL_OUT)/sva

.PHONY: formal formal-sva

# Run the default tasks of every proof, FORMAL_PARALLEL at a time, and list each property's
# verdict. A task still running after FORMAL_TASK_TIMEOUT seconds is stopped and fails. Each
# task runs in its own folder (-d) and so keeps its own status database. Tasks that share one
# lose verdicts, because sby -f empties the database when no other task holds it open.
FORMAL_PARALLEL ?= 4
FORMAL_TASK_TIMEOUT ?= 3600

formal:
	@command -v sby > /dev/null || { echo "FAIL: sby not found"; exit 1; }
	@mkdir -p $(FORMAL_OUT)
	@for job in $(FORMAL_JOBS); do \
		rm -rf $(FORMAL_OUT)/$$job"_"*; \
		sby --dumpdefaults dv/formal/$$job.sby | sed "s/^/$$job /"; \
	done > $(FORMAL_OUT)/tasks.txt
	@echo "formal: $$(wc -l < $(FORMAL_OUT)/tasks.txt) tasks, $(FORMAL_PARALLEL) at a time, logs in $(FORMAL_OUT)"
	@start=$$(date +%s); \
	xargs -P $(FORMAL_PARALLEL) -L 1 sh -c ' \
		log=$(FORMAL_OUT)/$$0_$$1.log; \
		TMPDIR=/tmp timeout $(FORMAL_TASK_TIMEOUT) sby -f -d $(FORMAL_OUT)/$$0_$$1 dv/formal/$$0.sby $$1 > $$log 2>&1; \
		echo "formal: $$0/$$1 ended with $$(grep -o "DONE ([A-Z]*" $$log | tail -n 1 | cut -c7-) after $$(grep -o "Elapsed clock time.*(\([0-9]*\))" $$log | grep -o "[0-9]*)$$" | tr -d ")") s"' \
		< $(FORMAL_OUT)/tasks.txt; \
	echo "formal: all tasks ended after $$(($$(date +%s) - start)) s"
	@failed=""; \
	while read job task; do \
		verdicts=$$(sby --statusfmt csv --latest $(FORMAL_OUT)/$$job"_"$$task 2> /dev/null | awk -F, -v job=$$job -v task=$$task ' \
			NR > 1 && $$2 == task && $$7 == "ASSERT" { \
				name = $$5; sub(/.*_fchk\./, "", name); sub(/^[^.]*_fh\./, "", name); \
				how = ($$3 == "prove") ? "unbounded" : "depth " $$10; \
				printf "%s %s/%s %s (%s)\n", ($$8 == "PASS" ? "proved" : "FAIL"), job, task, name, how; \
				rows++ } \
			END { if (rows == 0) print "FAIL " job "/" task ": no property verdicts" }' || true); \
		echo "$$verdicts"; \
		if ! grep -q "DONE (PASS" $(FORMAL_OUT)/$$job"_"$$task.log || echo "$$verdicts" | grep -q "^FAIL"; then \
			failed="$$failed $$job/$$task"; \
		fi; \
	done < $(FORMAL_OUT)/tasks.txt; \
	if [ -n "$$failed" ]; then echo "formal: FAIL [$$failed ]"; exit 1; fi; \
	echo "formal: PASS"

# Compile unit testbenches with the checkers bound and run one test of each. A top named
# with @2 is compiled at two steps a clock.
FORMAL_SVA_TESTS := rsc_qpp_tb:dv/dp/qpp_tb.f: \
	rsc_qpp_tb@2:dv/dp/qpp_tb.f: \
	rsc_siso_tb:dv/siso/siso_tb.f:+smoke:+reset:+idle=30 \
	rsc_siso_tb@2:dv/siso/siso_tb.f:+smoke:+reset:+idle=30 \
	rsc_metric_tb@2:dv/siso/metric_tb.f:+windows=100 \
	rsc_map_tb:dv/map/map_tb.f:+suite=kill:+idle=20 \
	rsc_ctrl_tb:dv/ctrl/ctrl_tb.f:+test=basic,desc_checks,slot_latch,cq_full \
	rsc_ctrl_tb:dv/ctrl/ctrl_tb.f:+test=abort,bus_errors,slow_cpl,parity,bound

formal-sva:
	@command -v verilator > /dev/null || { echo "FAIL: verilator not found"; exit 1; }
	@mkdir -p $(FORMAL_SVA_OUT)
	@failed=""; count=0; built=""; \
	for test in $(FORMAL_SVA_TESTS); do \
		build=$${test%%:*}; rest=$${test#*:}; list=$${rest%%:*}; args=$$(echo $${rest#*:} | tr ':' ' '); \
		top=$${build%@*}; steps=1; case $$build in *@*) steps=$${build#*@};; esac; \
		count=$$((count + 1)); folder=$(FORMAL_SVA_OUT)/$$top"_steps"$$steps; run=$(FORMAL_SVA_OUT)/run$$count; \
		mkdir -p $$run; \
		if ! echo "$$built" | grep -qw $$build; then \
			built="$$built $$build"; rm -rf $$folder; \
			echo "formal-sva: compiling $$top at STEPS=$$steps with the formal checkers"; \
			verilator --binary --timing --assert -Wno-fatal -Mdir $$folder --top-module $$top -GS=8 -GSTEPS=$$steps \
				-f rtl/rsc_large.f -f dv/models/models.f -f dv/chk.f -f $$list > $$folder.log 2>&1 \
				|| { echo "FAIL $$top: compile, see $$folder.log"; failed="$$failed $$build"; continue; }; \
		fi; \
		echo "formal-sva: running $$top at STEPS=$$steps $$args"; \
		code=0; timeout 600 $$folder/V$$top +seed=1 +out=$$(realpath $$run) $$args > $$run/run.log 2>&1 || code=$$?; \
		if [ $$code -ne 0 ] || grep -qE "FAIL|%Error|%Fatal" $$run/run.log || ! grep -q "^PASS" $$run/run.log; then \
			echo "FAIL $$top STEPS=$$steps $$args, see $$run/run.log"; failed="$$failed $$build"; \
		else \
			echo "PASS $$top STEPS=$$steps $$args"; \
		fi; \
	done; \
	if [ -n "$$failed" ]; then echo "formal-sva: FAIL [$$failed ]"; exit 1; fi; \
	echo "formal-sva: PASS"
