// Unit testbench of the training sequencer registers and steps
../../../rtl/pkg/gmb_pkg.sv
../../../rtl/ctl/gmb_ctl_pkg.sv
../../../rtl/ctl/gmb_ctl_irq.sv
../../../rtl/ctl/gmb_ctl_tseq.sv
../../../rtl/ctl/gmb_ctl_seq.sv
tb_ctl.sv
