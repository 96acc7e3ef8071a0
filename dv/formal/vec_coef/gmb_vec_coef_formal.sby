# Coefficient row store: changes from three sources on two rows, none lost, in acceptance order
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top gmb_vec_coef_formal --blackboxed-module gmb_ram_sp gmb_vec_pkg.sv fakeram7_2048x39.sv fakeram7_256x32.sv fakeram7_256x34.sv gmb_ram_sp.sv gmb_vec_coef_pend.sv gmb_vec_coef_store.sv gmb_vec_coef_formal.sv
hierarchy -top gmb_vec_coef_formal
cutpoint -blackbox
prep -top gmb_vec_coef_formal

[files]
../../../rtl/vec/gmb_vec_pkg.sv
../../../rtl/mem/fakeram7_2048x39.sv
../../../rtl/mem/fakeram7_256x32.sv
../../../rtl/mem/fakeram7_256x34.sv
../../../rtl/common/gmb_ram_sp.sv
../../../rtl/vec/gmb_vec_coef_pend.sv
../../../rtl/vec/gmb_vec_coef_store.sv
gmb_vec_coef_formal.sv
