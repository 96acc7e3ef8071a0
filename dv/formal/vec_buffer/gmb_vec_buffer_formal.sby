# Vectoring buffer: symbols of up to 8 tones leave once, in arrival order, unchanged, and the head is offered in time
[tasks]
order
progress
queue

[options]
order: mode bmc
progress: mode bmc
queue: mode prove
order: depth 12
progress: depth 12

[engines]
order: abc bmc3
progress: abc bmc3
queue: abc pdr

[script]
order: read_slang --top gmb_vec_buffer_formal -G ORDER=1 --blackboxed-module gmb_ram_sp gmb_vec_pkg.sv fakeram7_2048x39.sv fakeram7_256x32.sv fakeram7_256x34.sv gmb_ram_sp.sv gmb_fifo.sv gmb_vec_buffer_banks.sv gmb_vec_buffer_sets.sv gmb_vec_buffer.sv gmb_vec_buffer_formal.sv
progress: read_slang --top gmb_vec_buffer_formal -G ORDER=0 --blackboxed-module gmb_ram_sp gmb_vec_pkg.sv fakeram7_2048x39.sv fakeram7_256x32.sv fakeram7_256x34.sv gmb_ram_sp.sv gmb_fifo.sv gmb_vec_buffer_banks.sv gmb_vec_buffer_sets.sv gmb_vec_buffer.sv gmb_vec_buffer_formal.sv
queue: read_slang --top gmb_vec_buffer_banks_formal --blackboxed-module gmb_ram_sp gmb_vec_pkg.sv fakeram7_2048x39.sv fakeram7_256x32.sv fakeram7_256x34.sv gmb_ram_sp.sv gmb_fifo.sv gmb_vec_buffer_banks.sv gmb_vec_buffer_banks_formal.sv
order: hierarchy -top gmb_vec_buffer_formal
progress: hierarchy -top gmb_vec_buffer_formal
queue: hierarchy -top gmb_vec_buffer_banks_formal
cutpoint -blackbox
order: prep -top gmb_vec_buffer_formal
progress: prep -top gmb_vec_buffer_formal
queue: prep -top gmb_vec_buffer_banks_formal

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
gmb_vec_buffer_banks_formal.sv
