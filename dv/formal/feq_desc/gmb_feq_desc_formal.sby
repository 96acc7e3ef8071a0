# FEQ descriptor FIFO with tag matching: k-induction over 4 cycles
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top gmb_feq_desc_formal gmb_pkg.sv gmb_feq_pkg.sv gmb_feq_desc.sv gmb_feq_framing.sv gmb_feq_desc_formal.sv
prep -top gmb_feq_desc_formal

[files]
../../../rtl/pkg/gmb_pkg.sv
../../../rtl/feq/gmb_feq_pkg.sv
../../../rtl/feq/gmb_feq_desc.sv
../../../rtl/feq/gmb_feq_framing.sv
gmb_feq_desc_formal.sv
