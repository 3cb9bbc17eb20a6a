[tasks]
backward_equal
backward_state0
backward_acquired
forward

[options]
mode prove

[engines]
abc pdr

[script]
backward_equal: read_slang -DFORMAL rsc_pkg.sv rsc_min_tree.sv rsc_acs.sv rsc_acs_radix4.sv rsc_map_recursion.sv rsc_map_recursion_fchk.sv rsc_map_recursion_fh.sv --top rsc_map_recursion_fh -G BACKWARD=1 -G EQUAL=1 -G STATE0=0 -G ACQUIRED=0
backward_state0: read_slang -DFORMAL rsc_pkg.sv rsc_min_tree.sv rsc_acs.sv rsc_acs_radix4.sv rsc_map_recursion.sv rsc_map_recursion_fchk.sv rsc_map_recursion_fh.sv --top rsc_map_recursion_fh -G BACKWARD=1 -G EQUAL=0 -G STATE0=1 -G ACQUIRED=0
backward_acquired: read_slang -DFORMAL rsc_pkg.sv rsc_min_tree.sv rsc_acs.sv rsc_acs_radix4.sv rsc_map_recursion.sv rsc_map_recursion_fchk.sv rsc_map_recursion_fh.sv --top rsc_map_recursion_fh -G BACKWARD=1 -G EQUAL=1 -G STATE0=1 -G ACQUIRED=1
forward: read_slang -DFORMAL rsc_pkg.sv rsc_min_tree.sv rsc_acs.sv rsc_acs_radix4.sv rsc_map_recursion.sv rsc_map_recursion_fchk.sv rsc_map_recursion_fh.sv --top rsc_map_recursion_fh -G BACKWARD=0 -G EQUAL=1 -G STATE0=1 -G ACQUIRED=0
prep -top rsc_map_recursion_fh

[files]
rtl/rsc_pkg.sv
rtl/rsc_min_tree.sv
rtl/rsc_acs.sv
rtl/rsc_acs_radix4.sv
rtl/rsc_map_recursion.sv
dv/formal/rsc_map_recursion_fchk.sv
dv/formal/rsc_map_recursion_fh.sv
