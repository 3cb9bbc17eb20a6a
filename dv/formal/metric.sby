[tasks]
nu1_2

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL rsc_pkg.sv rsc_min_tree.sv rsc_acs.sv rsc_acs_radix4.sv rsc_metric_manager.sv rsc_metric_manager_fchk.sv rsc_metric_manager_fh.sv --top rsc_metric_manager_fh -G NU_LOW=1 -G NU_HIGH=2
prep -top rsc_metric_manager_fh

[files]
rtl/rsc_pkg.sv
rtl/rsc_min_tree.sv
rtl/rsc_acs.sv
rtl/rsc_acs_radix4.sv
rtl/rsc_metric_manager.sv
dv/formal/rsc_metric_manager_fchk.sv
dv/formal/rsc_metric_manager_fh.sv
