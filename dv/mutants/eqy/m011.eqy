# Mutant m011 equivalence
# Run from the repository root: eqy -f -j 8 -d build/eqy/m011/work dv/mutants/eqy/m011.eqy
# The mutant saturates the ACS difference at gap >= REL_MAX instead of gap > REL_MAX. Both give
# REL_MAX (63) when the gap equals REL_MAX, so rsc_acs must not change.

[gold]
read_slang rtl/rsc_pkg.sv rtl/rsc_acs.sv --top rsc_acs
prep -top rsc_acs
memory_map
opt_clean

[gate]
# Make the mutated copy and stop when the fault line is not found, to avoid comparing the RTL with itself
! mkdir -p build/eqy/m011/rtl
! sed 's/(gap > pm_t.(REL_MAX))/(gap >= pm_t'"'"'(REL_MAX))/' rtl/rsc_acs.sv > build/eqy/m011/rtl/rsc_acs.sv
! grep -q "(gap >= pm_t'(REL_MAX))" build/eqy/m011/rtl/rsc_acs.sv
read_slang rtl/rsc_pkg.sv build/eqy/m011/rtl/rsc_acs.sv --top rsc_acs
prep -top rsc_acs
memory_map
opt_clean

# Try the quick SAT check on every partition, then the model checker on what is left
[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
