# gmb_fifo: fill bounds and a tracked token, proved for every depth of run
[tasks]
entries3
entries4

[options]
mode prove

[engines]
abc pdr

[script]
entries3: read_slang -G DEPTH=3 --top gmb_fifo_formal gmb_fifo.sv gmb_fifo_formal.sv
entries4: read_slang -G DEPTH=4 --top gmb_fifo_formal gmb_fifo.sv gmb_fifo_formal.sv
prep -top gmb_fifo_formal

[files]
../../../rtl/common/gmb_fifo.sv
gmb_fifo_formal.sv
