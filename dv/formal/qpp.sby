[tasks]
s2_n16_all
s4_n32_all
s8_n32_all
s2_n24
s4_n36
s4_n40
s8_n48
s8_n56
s2_n24_steps2
s4_n40_steps2
s8_n48_steps2
s8_n32_all_steps2
s2_n16_all_steps2
s4_n32_all_steps2
s2_n18_steps2
s4_n36_steps2
s8_n24_steps2
s8_n40_steps2

[options]
mode prove

[engines]
abc pdr

[script]
s2_n16_all: read_slang -DFORMAL rsc_pkg.sv rsc_qpp_gen.sv rsc_qpp_gen_fchk.sv rsc_qpp_gen_fh.sv --top rsc_qpp_gen_fh -G S=2 -G N=16 -G F1=0 -G F2=0
s4_n32_all: read_slang -DFORMAL rsc_pkg.sv rsc_qpp_gen.sv rsc_qpp_gen_fchk.sv rsc_qpp_gen_fh.sv --top rsc_qpp_gen_fh -G S=4 -G N=32 -G F1=0 -G F2=0
s8_n32_all: read_slang -DFORMAL rsc_pkg.sv rsc_qpp_gen.sv rsc_qpp_gen_fchk.sv rsc_qpp_gen_fh.sv --top rsc_qpp_gen_fh -G S=8 -G N=32 -G F1=0 -G F2=0
s2_n24: read_slang -DFORMAL rsc_pkg.sv rsc_qpp_gen.sv rsc_qpp_gen_fchk.sv rsc_qpp_gen_fh.sv --top rsc_qpp_gen_fh -G S=2 -G N=24 -G F1=5 -G F2=6
s4_n36: read_slang -DFORMAL rsc_pkg.sv rsc_qpp_gen.sv rsc_qpp_gen_fchk.sv rsc_qpp_gen_fh.sv --top rsc_qpp_gen_fh -G S=4 -G N=36 -G F1=5 -G F2=6
s4_n40: read_slang -DFORMAL rsc_pkg.sv rsc_qpp_gen.sv rsc_qpp_gen_fchk.sv rsc_qpp_gen_fh.sv --top rsc_qpp_gen_fh -G S=4 -G N=40 -G F1=3 -G F2=10
s8_n48: read_slang -DFORMAL rsc_pkg.sv rsc_qpp_gen.sv rsc_qpp_gen_fchk.sv rsc_qpp_gen_fh.sv --top rsc_qpp_gen_fh -G S=8 -G N=48 -G F1=7 -G F2=12
s8_n56: read_slang -DFORMAL rsc_pkg.sv rsc_qpp_gen.sv rsc_qpp_gen_fchk.sv rsc_qpp_gen_fh.sv --top rsc_qpp_gen_fh -G S=8 -G N=56 -G F1=3 -G F2=14
s2_n24_steps2: read_slang -DFORMAL rsc_pkg.sv rsc_qpp_gen.sv rsc_qpp_gen_fchk.sv rsc_qpp_gen_fh.sv --top rsc_qpp_gen_fh -G S=2 -G N=24 -G F1=5 -G F2=6 -G STEPS=2
s4_n40_steps2: read_slang -DFORMAL rsc_pkg.sv rsc_qpp_gen.sv rsc_qpp_gen_fchk.sv rsc_qpp_gen_fh.sv --top rsc_qpp_gen_fh -G S=4 -G N=40 -G F1=3 -G F2=10 -G STEPS=2
s8_n48_steps2: read_slang -DFORMAL rsc_pkg.sv rsc_qpp_gen.sv rsc_qpp_gen_fchk.sv rsc_qpp_gen_fh.sv --top rsc_qpp_gen_fh -G S=8 -G N=48 -G F1=7 -G F2=12 -G STEPS=2
s8_n32_all_steps2: read_slang -DFORMAL rsc_pkg.sv rsc_qpp_gen.sv rsc_qpp_gen_fchk.sv rsc_qpp_gen_fh.sv --top rsc_qpp_gen_fh -G S=8 -G N=32 -G F1=0 -G F2=0 -G STEPS=2
s2_n16_all_steps2: read_slang -DFORMAL rsc_pkg.sv rsc_qpp_gen.sv rsc_qpp_gen_fchk.sv rsc_qpp_gen_fh.sv --top rsc_qpp_gen_fh -G S=2 -G N=16 -G F1=0 -G F2=0 -G STEPS=2
s4_n32_all_steps2: read_slang -DFORMAL rsc_pkg.sv rsc_qpp_gen.sv rsc_qpp_gen_fchk.sv rsc_qpp_gen_fh.sv --top rsc_qpp_gen_fh -G S=4 -G N=32 -G F1=0 -G F2=0 -G STEPS=2
s2_n18_steps2: read_slang -DFORMAL rsc_pkg.sv rsc_qpp_gen.sv rsc_qpp_gen_fchk.sv rsc_qpp_gen_fh.sv --top rsc_qpp_gen_fh -G S=2 -G N=18 -G F1=5 -G F2=6 -G STEPS=2
s4_n36_steps2: read_slang -DFORMAL rsc_pkg.sv rsc_qpp_gen.sv rsc_qpp_gen_fchk.sv rsc_qpp_gen_fh.sv --top rsc_qpp_gen_fh -G S=4 -G N=36 -G F1=5 -G F2=6 -G STEPS=2
s8_n24_steps2: read_slang -DFORMAL rsc_pkg.sv rsc_qpp_gen.sv rsc_qpp_gen_fchk.sv rsc_qpp_gen_fh.sv --top rsc_qpp_gen_fh -G S=8 -G N=24 -G F1=5 -G F2=6 -G STEPS=2
s8_n40_steps2: read_slang -DFORMAL rsc_pkg.sv rsc_qpp_gen.sv rsc_qpp_gen_fchk.sv rsc_qpp_gen_fh.sv --top rsc_qpp_gen_fh -G S=8 -G N=40 -G F1=3 -G F2=10 -G STEPS=2
prep -top rsc_qpp_gen_fh

[files]
rtl/rsc_pkg.sv
rtl/rsc_qpp_gen.sv
dv/formal/rsc_qpp_gen_fchk.sv
dv/formal/rsc_qpp_gen_fh.sv
