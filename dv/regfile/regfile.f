dv/common/rsc_tb_util_pkg.sv
dv/regfile/rsc_regfile_ref_pkg.sv
dv/regfile/tb_regfile.sv
