# Update unit report samples: each one applied or dropped exactly once, queue of 2
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top gmb_vec_update_formal gmb_vec_pkg.sv gmb_fifo.sv gmb_vec_update_ds.sv gmb_vec_update_formal.sv
prep -top gmb_vec_update_formal

[files]
../../../rtl/vec/gmb_vec_pkg.sv
../../../rtl/common/gmb_fifo.sv
../../../rtl/vec/gmb_vec_update_ds.sv
gmb_vec_update_formal.sv
