# Control unit APB slave at one and two lines, proved for every depth of run
[tasks]
lines1
lines2

[options]
mode prove

[engines]
abc pdr

[script]
lines1: read_slang -G NUM_LINES=1 --top gmb_ctl_apb_formal gmb_pkg.sv gmb_slv_pkg.sv gmb_trk_pkg.sv gmb_ctl_pkg.sv gmb_ctl_counter.sv gmb_ctl_irq.sv gmb_ctl_pending.sv gmb_ctl_train.sv gmb_ctl_tseq.sv gmb_ctl_seq.sv gmb_ctl_slv.sv gmb_ctl_slv_port.sv gmb_ctl_apb.sv gmb_ctl_line.sv gmb_ctl_global.sv gmb_ctl_tbl.sv gmb_ctl_rec.sv gmb_ctl.sv gmb_ctl_apb_formal.sv
lines2: read_slang -G NUM_LINES=2 -G HOLD_WAIT=0 --top gmb_ctl_apb_formal gmb_pkg.sv gmb_slv_pkg.sv gmb_trk_pkg.sv gmb_ctl_pkg.sv gmb_ctl_counter.sv gmb_ctl_irq.sv gmb_ctl_pending.sv gmb_ctl_train.sv gmb_ctl_tseq.sv gmb_ctl_seq.sv gmb_ctl_slv.sv gmb_ctl_slv_port.sv gmb_ctl_apb.sv gmb_ctl_line.sv gmb_ctl_global.sv gmb_ctl_tbl.sv gmb_ctl_rec.sv gmb_ctl.sv gmb_ctl_apb_formal.sv
prep -top gmb_ctl_apb_formal

[files]
../../../rtl/pkg/gmb_pkg.sv
../../../rtl/slv/gmb_slv_pkg.sv
../../../rtl/trk/gmb_trk_pkg.sv
../../../rtl/ctl/gmb_ctl_pkg.sv
../../../rtl/ctl/gmb_ctl_counter.sv
../../../rtl/ctl/gmb_ctl_irq.sv
../../../rtl/ctl/gmb_ctl_pending.sv
../../../rtl/ctl/gmb_ctl_train.sv
../../../rtl/ctl/gmb_ctl_tseq.sv
../../../rtl/ctl/gmb_ctl_seq.sv
../../../rtl/ctl/gmb_ctl_slv.sv
../../../rtl/ctl/gmb_ctl_slv_port.sv
../../../rtl/ctl/gmb_ctl_apb.sv
../../../rtl/ctl/gmb_ctl_line.sv
../../../rtl/ctl/gmb_ctl_global.sv
../../../rtl/ctl/gmb_ctl_tbl.sv
../../../rtl/ctl/gmb_ctl_rec.sv
../../../rtl/ctl/gmb_ctl.sv
gmb_ctl_apb_formal.sv
