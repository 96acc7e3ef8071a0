# FEQ framing of the return stream, symbols of 256 and 512 tones
[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --top gmb_feq_frame_formal gmb_pkg.sv gmb_feq_pkg.sv gmb_feq_framing.sv gmb_feq_frame_formal.sv
prep -top gmb_feq_frame_formal

[files]
../../../rtl/pkg/gmb_pkg.sv
../../../rtl/feq/gmb_feq_pkg.sv
../../../rtl/feq/gmb_feq_framing.sv
gmb_feq_frame_formal.sv
