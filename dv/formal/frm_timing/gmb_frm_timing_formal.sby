# Framer timing stage, one line of two-sample beats and two lines of one
[tasks]
cpe
lc

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
cpe: read_slang -G NUM_LINES=1 -G SAMPLES_PER_BEAT=2 --top gmb_frm_timing_formal gmb_pkg.sv gmb_frm_timing.sv gmb_frm_timing_formal.sv
lc: read_slang -G NUM_LINES=2 -G SAMPLES_PER_BEAT=1 --top gmb_frm_timing_formal gmb_pkg.sv gmb_frm_timing.sv gmb_frm_timing_formal.sv
prep -top gmb_frm_timing_formal

[files]
../../../rtl/pkg/gmb_pkg.sv
../../../rtl/frm/gmb_frm_timing.sv
gmb_frm_timing_formal.sv
