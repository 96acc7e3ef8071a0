// Input FIFO and timing stage, relative to this list
gmb_afe_fifo.sv
gmb_frm_timing.sv
