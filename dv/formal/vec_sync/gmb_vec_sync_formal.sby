# Sync tracker reference against a step-by-step shadow, period up to 5
[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang --top gmb_vec_sync_formal --blackboxed-module gmb_ram_sp gmb_vec_pkg.sv fakeram7_2048x39.sv fakeram7_256x32.sv fakeram7_256x34.sv gmb_ram_sp.sv gmb_vec_sync.sv gmb_vec_sync_formal.sv
hierarchy -top gmb_vec_sync_formal
cutpoint -blackbox
prep -top gmb_vec_sync_formal

[files]
../../../rtl/vec/gmb_vec_pkg.sv
../../../rtl/mem/fakeram7_2048x39.sv
../../../rtl/mem/fakeram7_256x32.sv
../../../rtl/mem/fakeram7_256x34.sv
../../../rtl/common/gmb_ram_sp.sv
../../../rtl/vec/gmb_vec_sync.sv
gmb_vec_sync_formal.sv
