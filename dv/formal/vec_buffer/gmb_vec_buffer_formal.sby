# Vectoring buffer: symbols of 2 to 8 tones leave once, in arrival order, unchanged
[tasks]
order
progress

[options]
mode bmc
order: depth 12
progress: depth 12

[engines]
abc bmc3

[script]
order: read_slang --top gmb_vec_buffer_formal -G ORDER=1 --blackboxed-module gmb_ram_sp gmb_vec_pkg.sv fakeram7_2048x39.sv fakeram7_256x32.sv fakeram7_256x34.sv gmb_ram_sp.sv gmb_fifo.sv gmb_vec_buffer_banks.sv gmb_vec_buffer_sets.sv gmb_vec_buffer.sv gmb_vec_buffer_formal.sv
progress: read_slang --top gmb_vec_buffer_formal -G ORDER=0 --blackboxed-module gmb_ram_sp gmb_vec_pkg.sv fakeram7_2048x39.sv fakeram7_256x32.sv fakeram7_256x34.sv gmb_ram_sp.sv gmb_fifo.sv gmb_vec_buffer_banks.sv gmb_vec_buffer_sets.sv gmb_vec_buffer.sv gmb_vec_buffer_formal.sv
hierarchy -top gmb_vec_buffer_formal
cutpoint -blackbox
prep -top gmb_vec_buffer_formal

[files]
../../../rtl/vec/gmb_vec_pkg.sv
../../../rtl/mem/fakeram7_2048x39.sv
../../../rtl/mem/fakeram7_256x32.sv
../../../rtl/mem/fakeram7_256x34.sv
../../../rtl/common/gmb_ram_sp.sv
../../../rtl/common/gmb_fifo.sv
../../../rtl/vec/gmb_vec_buffer_banks.sv
../../../rtl/vec/gmb_vec_buffer_sets.sv
../../../rtl/vec/gmb_vec_buffer.sv
gmb_vec_buffer_formal.sv
