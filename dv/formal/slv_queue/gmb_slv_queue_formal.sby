# Solver job queue, sequencer and scalar result, arithmetic cut off
[tasks]
queue
seq
scalar

[options]
queue: mode prove
seq: mode prove
seq: depth 4
scalar: mode prove
scalar: depth 2

[engines]
queue: abc pdr
seq: smtbmc bitwuzla
scalar: smtbmc bitwuzla

[script]
queue: read_slang --top gmb_slv_queue_formal gmb_slv_pkg.sv gmb_slv_queue.sv gmb_slv_queue_formal.sv
queue: prep -top gmb_slv_queue_formal
seq: read_slang --top gmb_slv_seq_formal gmb_slv_pkg.sv gmb_slv_seq.sv gmb_slv_seq_formal.sv
seq: prep -top gmb_slv_seq_formal
scalar: read_slang --top gmb_slv_scalar_formal gmb_slv_pkg.sv gmb_slv_scalar.sv gmb_slv_scalar_formal.sv
scalar: prep -top gmb_slv_scalar_formal

[files]
../../../rtl/slv/gmb_slv_pkg.sv
../../../rtl/slv/gmb_slv_queue.sv
../../../rtl/slv/gmb_slv_seq.sv
../../../rtl/slv/gmb_slv_scalar.sv
gmb_slv_queue_formal.sv
gmb_slv_seq_formal.sv
gmb_slv_scalar_formal.sv
