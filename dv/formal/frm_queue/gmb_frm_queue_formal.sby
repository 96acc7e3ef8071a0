# Framer buffer commit queue, two lines: k-induction over 4 cycles
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top gmb_frm_queue_formal gmb_pkg.sv gmb_frm_buffer_pkg.sv gmb_fifo.sv gmb_frm_buffer_queue.sv gmb_frm_queue_formal.sv
prep -top gmb_frm_queue_formal

[files]
../../../rtl/pkg/gmb_pkg.sv
../../../rtl/frm/gmb_frm_buffer_pkg.sv
../../../rtl/common/gmb_fifo.sv
../../../rtl/frm/gmb_frm_buffer_queue.sv
gmb_frm_queue_formal.sv
