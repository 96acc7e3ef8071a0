# Framer buffer write side, regions of four words
[tasks]
cpe
lc

[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
cpe: read_slang -G NUM_LINES=1 -G SAMPLES_PER_BEAT=2 --top gmb_frm_write_formal gmb_pkg.sv gmb_frm_buffer_pkg.sv gmb_frm_buffer_write.sv gmb_frm_write_formal.sv
lc: read_slang -G NUM_LINES=2 -G SAMPLES_PER_BEAT=1 --top gmb_frm_write_formal gmb_pkg.sv gmb_frm_buffer_pkg.sv gmb_frm_buffer_write.sv gmb_frm_write_formal.sv
prep -top gmb_frm_write_formal

[files]
../../../rtl/pkg/gmb_pkg.sv
../../../rtl/frm/gmb_frm_buffer_pkg.sv
../../../rtl/frm/gmb_frm_buffer_write.sv
gmb_frm_write_formal.sv
