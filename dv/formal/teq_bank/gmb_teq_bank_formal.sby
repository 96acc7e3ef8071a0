# TEQ bank in use, CPE and two-line line-card shapes
[tasks]
cpe bank
lc bank
cpe_done done
lc_done done_bounded

[options]
bank: mode prove
bank: depth 24
done: mode prove
done_bounded: mode bmc
done_bounded: depth 32

[engines]
bank: smtbmc bitwuzla
done: abc pdr
done_bounded: smtbmc bitwuzla

[script]
cpe: read_slang -G NUM_LINES=1 -G SAMPLES_PER_BEAT=2 -G MULTS=8 -G CHECK_DONE=0 --top gmb_teq_bank_formal gmb_pkg.sv gmb_fifo.sv gmb_teq_coef.sv gmb_teq_mac.sv gmb_teq.sv gmb_teq_bank_formal.sv
lc: read_slang -G NUM_LINES=2 -G SAMPLES_PER_BEAT=1 -G MULTS=16 -G CHECK_DONE=0 --top gmb_teq_bank_formal gmb_pkg.sv gmb_fifo.sv gmb_teq_coef.sv gmb_teq_mac.sv gmb_teq.sv gmb_teq_bank_formal.sv
cpe_done: read_slang -G NUM_LINES=1 -G SAMPLES_PER_BEAT=2 -G MULTS=8 -G CHECK_DONE=1 --top gmb_teq_bank_formal gmb_pkg.sv gmb_fifo.sv gmb_teq_coef.sv gmb_teq_mac.sv gmb_teq.sv gmb_teq_bank_formal.sv
lc_done: read_slang -G NUM_LINES=1 -G SAMPLES_PER_BEAT=1 -G MULTS=16 -G CHECK_DONE=1 --top gmb_teq_bank_formal gmb_pkg.sv gmb_fifo.sv gmb_teq_coef.sv gmb_teq_mac.sv gmb_teq.sv gmb_teq_bank_formal.sv
prep -top gmb_teq_bank_formal

[files]
../../../rtl/pkg/gmb_pkg.sv
../../../rtl/common/gmb_fifo.sv
../../../rtl/teq/gmb_teq_coef.sv
../../../rtl/teq/gmb_teq_mac.sv
../../../rtl/teq/gmb_teq.sv
gmb_teq_bank_formal.sv
