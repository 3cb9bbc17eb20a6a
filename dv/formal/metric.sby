[tasks]
nu1_2 default
steps1 induct default
steps2_nu1_inputs lemma nu1 inputs default
steps2_nu1_mu lemma nu1 mu default
steps2_nu1_first lemma nu1 first default
steps2_nu1_middle lemma nu1 middle default
steps2_nu1_survivors lemma nu1 survivors default
steps2_nu1 nu1 state default
steps2_nu2_inputs lemma nu2 inputs default
steps2_nu2_first lemma nu2 first default
steps2_nu2_middle lemma nu2 middle default
steps2_nu2_survivors lemma nu2 survivors default
steps2_nu2 nu2 state default
radix4 unit
steps2_nu2_mu lemma nu2 mu
steps2_nu1_minimum bounded nu1 minimum
steps2_nu2_minimum bounded nu2 minimum

[options]
~bounded: mode prove
bounded: mode bmc
steps1: depth 4
state: depth 4
lemma: depth 3
bounded: depth 6

[engines]
nu1_2: abc pdr
bounded: smtbmc yices
steps1: smtbmc yices
lemma: smtbmc yices
state: smtbmc yices
unit: abc pdr

[script]
nu1_2: read_slang -DFORMAL rsc_pkg.sv rsc_min_tree.sv rsc_acs.sv rsc_acs_radix4.sv rsc_metric_manager.sv rsc_metric_manager_fchk.sv rsc_metric_manager_fh.sv --top rsc_metric_manager_fh -G NU_LOW=1 -G NU_HIGH=2
steps1: read_slang -DFORMAL rsc_pkg.sv rsc_min_tree.sv rsc_acs.sv rsc_acs_radix4.sv rsc_metric_manager.sv rsc_acs_radix4_spec.sv rsc_metric_steps_fchk.sv rsc_metric_manager_fh.sv --top rsc_metric_manager_fh -G NU_LOW=1 -G NU_HIGH=2 -G STEPS=1
nu1: read_slang -DFORMAL rsc_pkg.sv rsc_min_tree.sv rsc_acs.sv rsc_acs_radix4.sv rsc_metric_manager.sv rsc_acs_radix4_spec.sv rsc_metric_steps_fchk.sv rsc_metric_manager_fh.sv --top rsc_metric_manager_fh -G NU_LOW=1 -G NU_HIGH=1 -G STEPS=2
nu2: read_slang -DFORMAL rsc_pkg.sv rsc_min_tree.sv rsc_acs.sv rsc_acs_radix4.sv rsc_metric_manager.sv rsc_acs_radix4_spec.sv rsc_metric_steps_fchk.sv rsc_metric_manager_fh.sv --top rsc_metric_manager_fh -G NU_LOW=2 -G NU_HIGH=2 -G STEPS=2
radix4: read_slang -DFORMAL rsc_pkg.sv rsc_acs_radix4.sv rsc_acs_radix4_spec.sv rsc_acs_radix4_fh.sv --top rsc_acs_radix4_fh
radix4: prep -top rsc_acs_radix4_fh
~radix4: prep -top rsc_metric_manager_fh
~nu1_2: opt -purge
inputs: chformal -remove c:*f_win_equal* c:*f_delta_equal* c:*f_best_equal* c:*f_steps_taken* c:*f_lemma_compare* c:*f_lemma_middle* c:*f_lemma_mu* c:*f_lemma_minimum* c:*f_lemma_survivor* c:*f_lemma_decision* c:*f_lemma_first*
inputs: chformal -assert2assume c:*f_metric_equal* c:*f_loop_above* c:*f_loop_minimum*
mu: chformal -remove c:*f_win_equal* c:*f_delta_equal* c:*f_best_equal* c:*f_steps_taken* c:*f_lemma_compare* c:*f_lemma_inputs* c:*f_lemma_middle* c:*f_lemma_minimum* c:*f_lemma_survivor* c:*f_lemma_decision* c:*f_lemma_first*
mu: chformal -assert2assume c:*f_metric_equal* c:*f_loop_above* c:*f_loop_minimum*
first: chformal -remove c:*f_win_equal* c:*f_delta_equal* c:*f_best_equal* c:*f_steps_taken* c:*f_lemma_compare* c:*f_lemma_inputs* c:*f_lemma_middle* c:*f_lemma_minimum* c:*f_lemma_survivor* c:*f_lemma_decision*
first: chformal -assert2assume c:*f_metric_equal* c:*f_loop_above* c:*f_loop_minimum* c:*f_lemma_mu*
middle: chformal -remove c:*f_win_equal* c:*f_delta_equal* c:*f_best_equal* c:*f_steps_taken* c:*f_lemma_compare* c:*f_lemma_minimum* c:*f_lemma_survivor* c:*f_lemma_decision* c:*f_lemma_first*
middle: chformal -assert2assume c:*f_metric_equal* c:*f_loop_above* c:*f_loop_minimum* c:*f_lemma_inputs* c:*f_lemma_mu*
survivors: chformal -remove c:*f_win_equal* c:*f_delta_equal* c:*f_best_equal* c:*f_steps_taken* c:*f_lemma_minimum* c:*f_lemma_first*
survivors: chformal -assert2assume c:*f_metric_equal* c:*f_loop_above* c:*f_loop_minimum* c:*f_lemma_compare* c:*f_lemma_inputs* c:*f_lemma_middle* c:*f_lemma_mu*
minimum: chformal -remove c:*f_win_equal* c:*f_delta_equal* c:*f_best_equal* c:*f_steps_taken*
minimum: chformal -assert2assume c:*f_metric_equal* c:*f_loop_above* c:*f_loop_minimum* c:*f_lemma_compare* c:*f_lemma_inputs* c:*f_lemma_middle* c:*f_lemma_mu* c:*f_lemma_first* c:*f_lemma_survivor* c:*f_lemma_decision*
state: chformal -assert2assume c:*f_lemma_*

[files]
rtl/rsc_pkg.sv
rtl/rsc_min_tree.sv
rtl/rsc_acs.sv
rtl/rsc_acs_radix4.sv
rtl/rsc_metric_manager.sv
dv/formal/rsc_acs_radix4_spec.sv
dv/formal/rsc_acs_radix4_fh.sv
dv/formal/rsc_metric_manager_fchk.sv
dv/formal/rsc_metric_steps_fchk.sv
dv/formal/rsc_metric_manager_fh.sv
